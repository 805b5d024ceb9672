// Bound checker for the tile register target's request, response and channel table handshakes.
`include "euf_defs.vh"

module euf_tgt_chk #(
    parameter FLIT_W = 256,
    parameter HAS_BF = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [`EUF_LF_CTRL_W+FLIT_W-1:0] v1_req_flit,
    input logic                             v1_req_credit,
    input logic                             v1_rsp_valid,
    input logic [            `EUF_V1_W-1:0] v1_rsp_data,
    input logic                             v1_rsp_ready,
    input logic                             buf_ready,
    input logic [           `EUF_IRQ_W-1:0] ev_irq,
    input logic [            `EUF_EV_W-1:0] ev,
    input logic                             tbl_req_valid,
    input logic                             tbl_rsp_valid,
    input logic                             tbl_wait,
    input logic                             table_access,
    input logic [                      2:0] fork_inc,
    input logic                             ev_bf_drop,
    input logic [                     31:0] forks,
    input logic [                     31:0] bf_blocks,
    input logic [                     31:0] bf_dropped,
    input logic [                     31:0] bf_masked
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int D = `EUF_LF_DATA;
  localparam int MAX_OPEN = `EUF_VN1_DEPTH + 1;
  // The tile-window bound of the specification (section Registers) also caps one table access.
  localparam int TABLE_BOUND = 256;

  wire take = v1_req_flit[`EUF_LF_VALID];
  wire rsp_fire = v1_rsp_valid && v1_rsp_ready;

  // OUTSTANDING REQUESTS, in arrival order
  logic [3:0] src_q[$];  // source x,y of each open request
  logic [1:0] op_q[$];
  logic [7:0] addr_q[$];
  int credits_out;
  logic table_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_q.delete();
      op_q.delete();
      addr_q.delete();
      credits_out <= 0;
      table_open  <= 1'b0;
    end else begin
      if (rsp_fire && src_q.size() > 0) begin
        void'(src_q.pop_front());
        void'(op_q.pop_front());
        void'(addr_q.pop_front());
      end
      if (take) begin
        src_q.push_back(v1_req_flit[D+`EUF_HF_SX_LSB+:4]);
        op_q.push_back(v1_req_flit[D+`EUF_V1_OP_LSB+:2]);
        addr_q.push_back(v1_req_flit[D+`EUF_V1_ADDR_LSB+:8]);
      end
      credits_out <= credits_out + int'(take) - int'(v1_req_credit);
      if (tbl_req_valid) begin
        table_open <= 1'b1;
      end else if (tbl_rsp_valid) begin
        table_open <= 1'b0;
      end
    end
  end

  // REFUSAL RULES
  // Offsets 0xD8 to 0xFF are refused, and a write is refused outside the schedule window and
  // the two channel table registers.
  function automatic logic refused(input logic [1:0] op, input logic [7:0] addr);
    logic rd;
    logic wr;
    logic writable;
    rd = (op == `EUF_V1_RD);
    wr = (op == `EUF_V1_WR);
    writable = (addr >= `EUF_TA_SCHED && addr < `EUF_TA_SCHED_ACT)
        || addr == `EUF_TA_RFI_INDEX || addr == `EUF_TA_RFI_ENTRY;
    return !(rd || wr) || addr[1:0] != 2'b00 || addr > `EUF_TA_BF_MASKED || (wr && !writable);
  endfunction

  // REQUEST SIDE
  a_always_sinks :
  assert property (@(posedge clk) disable iff (chk_off) take |-> buf_ready);

  a_only_vn1_vc0 :
  assert property (@(posedge clk) disable iff (chk_off)
      take |-> (v1_req_flit[`EUF_LF_VN] && !v1_req_flit[`EUF_LF_VC]));

  a_credit_range :
  assert property (@(posedge clk) disable iff (chk_off)
      (credits_out + int'(take) - int'(v1_req_credit)) inside {[0 : `EUF_VN1_DEPTH]});

  // RESPONSE SIDE
  a_response_has_request :
  assert property (@(posedge clk) disable iff (chk_off) v1_rsp_valid |-> src_q.size() > 0);

  a_open_bound :
  assert property (@(posedge clk) disable iff (chk_off) src_q.size() <= MAX_OPEN);

  a_response_to_source :
  assert property (@(posedge clk) disable iff (chk_off)
      (v1_rsp_valid && src_q.size() > 0) |->
          (v1_rsp_data[`EUF_HF_DX_LSB+:4] == src_q[0] &&
           v1_rsp_data[`EUF_V1_OP_LSB+:2] == ((op_q[0] == `EUF_V1_WR) ?
  `EUF_V1_WRRSP
  : `EUF_V1_RDRSP)));

  a_response_held :
  assert property (@(posedge clk) disable iff (chk_off)
      (v1_rsp_valid && !v1_rsp_ready) |=> (v1_rsp_valid && $stable(
      v1_rsp_data
  )));

  a_response_error :
  assert property (@(posedge clk) disable iff (chk_off)
      (v1_rsp_valid && src_q.size() > 0) |->
          v1_rsp_data[`EUF_V1_ERR_BIT] == refused(
      op_q[0], addr_q[0]
  ));

  // A request is answered within two cycles unless it waits for the channel table.
  a_request_answered :
  assert property (@(posedge clk) disable iff (chk_off)
      (src_q.size() > 0 && !v1_rsp_valid && !tbl_wait && !table_access) |->
          ##[1:2] (v1_rsp_valid || tbl_wait));

  // CHANNEL TABLE PORT
  a_table_one_open :
  assert property (@(posedge clk) disable iff (chk_off) tbl_req_valid |-> !table_open);

  a_table_response_has_request :
  assert property (@(posedge clk) disable iff (chk_off) tbl_rsp_valid |-> table_open);

  a_table_answered :
  assert property (@(posedge clk) disable iff (chk_off)
      tbl_req_valid |-> ##[1:TABLE_BOUND] tbl_rsp_valid);

  a_table_response_sent :
  assert property (@(posedge clk) disable iff (chk_off) tbl_wait && tbl_rsp_valid |=> v1_rsp_valid);

  a_table_not_refused :
  assert property (@(posedge clk) disable iff (chk_off)
      tbl_req_valid |-> src_q.size() > 0 && !refused(
      op_q[0], addr_q[0]
  ) && (addr_q[0] == `EUF_TA_RFI_INDEX || addr_q[0] == `EUF_TA_RFI_ENTRY));

  // INTERRUPT CAUSE
  // The causes and FORKS follow the unit at the edge before, and are clear after an edge at
  // which the unit was in reset. After a reset of one cycle that edge comes right before the
  // first checked edge, and what the unit held at it was discarded by the reset.
  a_rfi_cause :
  assert property (@(posedge clk) disable iff (chk_off) ev_irq[`EUF_IRQ_RFI] == ($past(
      rst_n
  ) && $past(
      ev[`EUF_EV_DETECTED] || ev[`EUF_EV_FORCED]
  )));

  // BEAMFORMER COUNTERS AND CAUSE
  a_bf_drop_cause :
  assert property (@(posedge clk) disable iff (chk_off)
      ev_irq[`EUF_IRQ_BF_DROP] == (HAS_BF != 0 && $past(rst_n) && $past(ev_bf_drop)));

  a_forks_count :
  assert property (@(posedge clk) disable iff (chk_off)
      forks == ($past(rst_n) ? $past(forks) + 32'($past(fork_inc)) : 32'd0));

  a_bf_counters_zero :
  assert property (@(posedge clk) disable iff (chk_off)
      HAS_BF == 0 |-> (bf_blocks == 0 && bf_dropped == 0 && bf_masked == 0));

  c_table_read :
  cover property (@(posedge clk) disable iff (chk_off)
      tbl_req_valid && src_q.size() > 0 && op_q[0] == `EUF_V1_RD ##[1:$] v1_rsp_valid);

endmodule

bind euf_tgt euf_tgt_chk #(
    .FLIT_W(FLIT_W),
    .HAS_BF(HAS_BF)
) u_tgt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .v1_req_flit(v1_req_flit),
    .v1_req_credit(v1_req_credit),
    .v1_rsp_valid(v1_rsp_valid),
    .v1_rsp_data(v1_rsp_data),
    .v1_rsp_ready(v1_rsp_ready),
    .buf_ready(buf_ready),
    .ev_irq(ev_irq),
    .ev(ev),
    .tbl_req_valid(tbl_req_valid),
    .tbl_rsp_valid(tbl_rsp_valid),
    .tbl_wait(tbl_wait_reg),
    .table_access(table_access),
    .fork_inc(fork_inc),
    .ev_bf_drop(ev_bf_drop),
    .forks(forks_reg),
    .bf_blocks(bf_blocks),
    .bf_dropped(bf_dropped),
    .bf_masked(bf_masked)
);
