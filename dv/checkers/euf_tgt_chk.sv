// Bound checker for the tile register target's request and response handshakes.
`include "euf_defs.vh"

module euf_tgt_chk #(
    parameter FLIT_W = 256
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [`EUF_LF_CTRL_W+FLIT_W-1:0] v1_req_flit,
    input logic                             v1_req_credit,
    input logic                             v1_rsp_valid,
    input logic [            `EUF_V1_W-1:0] v1_rsp_data,
    input logic                             v1_rsp_ready,
    input logic                             buf_ready
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int D = `EUF_LF_DATA;
  localparam int MAX_OPEN = `EUF_VN1_DEPTH + 1;

  wire take = v1_req_flit[`EUF_LF_VALID];
  wire rsp_fire = v1_rsp_valid && v1_rsp_ready;

  // OUTSTANDING REQUESTS, in arrival order
  logic [3:0] src_q[$];  // source x,y of each open request
  logic [1:0] op_q[$];
  int credits_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_q.delete();
      op_q.delete();
      credits_out <= 0;
    end else begin
      if (rsp_fire && src_q.size() > 0) begin
        void'(src_q.pop_front());
        void'(op_q.pop_front());
      end
      if (take) begin
        src_q.push_back(v1_req_flit[D+`EUF_HF_SX_LSB+:4]);
        op_q.push_back(v1_req_flit[D+`EUF_V1_OP_LSB+:2]);
      end
      credits_out <= credits_out + int'(take) - int'(v1_req_credit);
    end
  end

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

  a_request_answered :
  assert property (@(posedge clk) disable iff (chk_off)
      (src_q.size() > 0 && !v1_rsp_valid) |-> ##[1:2] v1_rsp_valid);

endmodule

bind euf_tgt euf_tgt_chk #(
    .FLIT_W(FLIT_W)
) u_tgt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .v1_req_flit(v1_req_flit),
    .v1_req_credit(v1_req_credit),
    .v1_rsp_valid(v1_rsp_valid),
    .v1_rsp_data(v1_rsp_data),
    .v1_rsp_ready(v1_rsp_ready),
    .buf_ready(buf_ready)
);
