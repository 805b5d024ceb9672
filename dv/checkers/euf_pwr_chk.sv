// Clock enable checks on one tile's power control.
module euf_pwr_chk (
    input logic clk,
    input logic rst_n,
    input logic act_source,
    input logic act_egress,
    input logic pend_source,
    input logic pend_egress,
    input logic stg_busy,
    input logic inj_busy,
    input logic ejc_busy,
    input logic seq_busy,
    input logic stg_en,
    input logic inj_en,
    input logic ejc_en,
    input logic seq_en
);

  // RESET
  a_reset_open :
  assert property (@(posedge clk) rst_n === 1'b0 |=> stg_en && inj_en && ejc_en && seq_en);

  // BUSY UNITS ARE CLOCKED
  a_stg_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) stg_busy |-> stg_en);

  a_inj_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) inj_busy |-> inj_en);

  a_ejc_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ejc_busy |-> ejc_en);

  a_seq_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) seq_busy |-> seq_en);

  // MEMBERS ARE CLOCKED
  a_source_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      act_source || pend_source
  ) && $past(
      rst_n
  ) |-> stg_en && inj_en);

  a_egress_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      act_egress || pend_egress
  ) && $past(
      rst_n
  ) |-> ejc_en && seq_en);

  // IDLE UNITS ARE GATED
  a_stg_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && !$past(
      act_source || pend_source
  ) && !stg_busy |-> !stg_en);

  a_ejc_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && !$past(
      act_egress || pend_egress
  ) && !ejc_busy |-> !ejc_en);

  c_stg_gated :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) !stg_en);

  c_ejc_gated :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) !ejc_en);

endmodule

bind euf_pwr euf_pwr_chk u_euf_pwr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .act_source(act_source),
    .act_egress(act_egress),
    .pend_source(pend_source),
    .pend_egress(pend_egress),
    .stg_busy(stg_busy),
    .inj_busy(inj_busy),
    .ejc_busy(ejc_busy),
    .seq_busy(seq_busy),
    .stg_en(stg_en),
    .inj_en(inj_en),
    .ejc_en(ejc_en),
    .seq_en(seq_en)
);
