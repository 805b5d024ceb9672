// Table requests on the RFI_INDEX and RFI_ENTRY path, one at a time as the tile target sends them.
module rfi_tbl_drv
  import rfi_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  int          cycle,
    output logic        tbl_req_valid,
    output logic        tbl_req_write,
    output logic        tbl_req_entry,
    output logic [31:0] tbl_req_wdata,
    input  logic        tbl_rsp_valid,
    input  logic [31:0] tbl_rsp_rdata
);

  req_t req_q[$];
  bit outstanding = 1'b0;
  int n_bench_err = 0;
  bit idle_x = 1'b0;

  // QUEUE
  function automatic void put_req(int c, bit write, bit entry, logic [31:0] wdata, int after = 0);
    req_q.push_back('{cycle: c, after: after, write: write, entry: entry, wdata: wdata});
  endfunction

  function automatic bit idle();
    return req_q.size() == 0 && !outstanding;
  endfunction

  // DRIVE
  // A request goes out in the cycle after the previous response at the earliest.
  always @(posedge clk) begin
    int k;
    k = cycle + 1;
    if (!rst_n) begin
      outstanding = 1'b0;
    end else if (tbl_rsp_valid && outstanding) begin
      outstanding = 1'b0;
    end
    tbl_req_valid <= 1'b0;
    tbl_req_write <= idle_x ? 1'bx : 1'($urandom);
    tbl_req_entry <= idle_x ? 1'bx : 1'($urandom);
    tbl_req_wdata <= idle_x ? 'x : $urandom;
    if (req_q.size() > 0 && req_q[0].cycle >= 0 && req_q[0].cycle < k) begin
      n_bench_err++;
      $error("bench schedule: table request for cycle %0d not sent (port busy)", req_q[0].cycle);
      void'(req_q.pop_front());
    end
    if (!outstanding && req_q.size() > 0 && (req_q[0].cycle < 0 ? req_q[0].after <= k : req_q[0].cycle == k)) begin
      req_t r;
      r = req_q.pop_front();
      tbl_req_valid <= 1'b1;
      tbl_req_write <= r.write;
      tbl_req_entry <= r.entry;
      tbl_req_wdata <= r.wdata;
      outstanding = 1'b1;
    end
  end

endmodule
