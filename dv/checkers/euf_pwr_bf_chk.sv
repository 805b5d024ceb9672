// Clock enable checks of the beamformer units in one tile's power control.
`include "euf_defs.vh"

module euf_pwr_bf_chk #(
    parameter int HAS_BF = 0
) (
    input logic clk,
    input logic rst_n,
    input logic act_bf,
    input logic pend_bf,
    input logic bf_ejc_busy,
    input logic bf_seq_busy,
    input logic bf_ejc_en,
    input logic bf_seq_en,
    input logic clk_bf_ejc,
    input logic clk_bf_seq
);

  // Properties that look back one cycle skip the first cycle after reset. The guard is in the
  // antecedent, because disable iff sees the value after this edge's update.
  logic rst_n_q = 1'b0;
  always @(posedge clk) rst_n_q <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1);

  // A tile without the units keeps their enables and clocks low.
  a_no_bf_units :
  assert property (@(posedge clk) HAS_BF == 0 |->
      !bf_ejc_en && !bf_seq_en && !clk_bf_ejc && !clk_bf_seq);

  // Membership is BF_EN of the active or armed pending configuration, registered once, and
  // the busy lines keep a unit clocked beyond it. The sampled rst_n in the antecedent leaves
  // out the reset cycle of a one-cycle reset, which disable iff misses, since the enables are
  // open in reset (a_bf_open_in_reset).
  a_bf_ejc_en :
  assert property (@(posedge clk) disable iff (chk_off)
      HAS_BF != 0 && rst_n && rst_n_q |-> bf_ejc_en == ($past(act_bf || pend_bf) || bf_ejc_busy));

  a_bf_seq_en :
  assert property (@(posedge clk) disable iff (chk_off)
      HAS_BF != 0 && rst_n && rst_n_q |-> bf_seq_en == ($past(act_bf || pend_bf) || bf_seq_busy));

  a_bf_open_in_reset :
  assert property (@(posedge clk) HAS_BF != 0 && rst_n === 1'b0 |-> bf_ejc_en && bf_seq_en);

  c_bf_armed :
  cover property (@(posedge clk) disable iff (chk_off) HAS_BF != 0 && pend_bf && !act_bf ##1 bf_ejc_en);

endmodule

bind euf_pwr euf_pwr_bf_chk #(
    .HAS_BF(HAS_BF)
) u_euf_pwr_bf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .act_bf     (act_bf),
    .pend_bf    (pend_bf),
    .bf_ejc_busy(bf_ejc_busy),
    .bf_seq_busy(bf_seq_busy),
    .bf_ejc_en  (obs_en_bf_ejc),
    .bf_seq_en  (obs_en_bf_seq),
    .clk_bf_ejc (clk_bf_ejc),
    .clk_bf_seq (clk_bf_seq)
);
