`include "euf_defs.vh"

module euf_ntf_chk #(
    parameter int NV = 16 + `EUF_NV_EXTRA
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`EUF_PHASE_W-1:0] phase,
    input logic [          NV-1:0] own,
    input logic [          NV-1:0] from_n,
    input logic [          NV-1:0] from_e,
    input logic [          NV-1:0] from_s,
    input logic [          NV-1:0] from_w,
    input logic [          NV-1:0] node
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam logic [`EUF_PHASE_W-1:0] LAST_PHASE = '1;

  logic [NV-1:0] merged;
  assign merged = node | from_n | from_e | from_s | from_w;

  // Outside the load edge the node only gains the bits its neighbours hold.
  a_load :
  assert property (@(posedge clk) disable iff (chk_off)
      phase == 0 |=> node == $past(own));

  a_merge :
  assert property (@(posedge clk) disable iff (chk_off)
      phase != 0 && phase != LAST_PHASE |=> node == $past(merged));

  a_or_only :
  assert property (@(posedge clk) disable iff (chk_off)
      phase != 0 |=> (node & $past(node)) == $past(node));

  a_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      phase == LAST_PHASE |=> node == $past(node));

endmodule

bind euf_ntf euf_ntf_chk #(
    .NV(NV)
) u_ntf_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .phase (phase),
    .own   (own),
    .from_n(from_n),
    .from_e(from_e),
    .from_s(from_s),
    .from_w(from_w),
    .node  (node)
);
