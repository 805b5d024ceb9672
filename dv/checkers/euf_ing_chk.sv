// Bound checker for the ingress adapter.
`include "euf_defs.vh"

module euf_ing_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axis_tready,
    input logic                       ing_wr_valid,
    input logic [   `EUF_GROUP_W-1:0] ing_wr_group,
    input logic [`EUF_CELL_IDX_W-1:0] ing_wr_cell,
    input logic                       ing_wr_word,
    input logic                       ing_wr_abort,
    input logic                       ing_nx_valid,
    input logic                       ing_up,
    input logic                       ing_same,
    input logic [   `EUF_GROUP_W-1:0] ing_group,
    input logic                       pos_ended,
    input logic                       cfg_activate,
    input logic                       ev_gap,
    input logic                       ev_dup,
    input logic                       ev_hdr_err,
    input logic                       ev_len_err,
    input logic                       ev_link_down,
    input logic [     `EUF_CFG_W-1:0] cfg_shadow,
    input logic [      `EUF_TS_W-1:0] pos_ts,
    input logic                       pos_valid,
    input logic                       pos_update,
    input logic                       hdr_accept,
    input logic [      `EUF_TS_W-1:0] hdr_ts,
    input logic                       stg_flush,
    input logic                       ing_start_passed,
    input logic                       ing_start_far
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire                        chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  int                         errors = 0;

  // WORD ORDER
  // A word 1 follows word 0 of the same cell, and a cell start other than cell 0 follows
  // word 1 of the previous cell of the same group.
  logic                       last_valid;
  logic [   `EUF_GROUP_W-1:0] last_group;
  logic [`EUF_CELL_IDX_W-1:0] last_cell;
  logic                       last_word;
  logic                       down_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      down_seen  <= 1'b0;
    end else begin
      if (ing_wr_valid) begin
        last_valid <= 1'b1;
        last_group <= ing_wr_group;
        last_cell  <= ing_wr_cell;
        last_word  <= ing_wr_word;
      end
      if (ing_wr_abort) last_valid <= 1'b0;
      if (ev_link_down) down_seen <= 1'b1;
      else if (ing_up) down_seen <= 1'b0;
    end
  end

  wire word1_ok = last_valid && !last_word && (last_group == ing_wr_group)
      && (last_cell == ing_wr_cell);
  wire cell_ok = (ing_wr_cell == '0) || (last_valid && last_word && (last_group == ing_wr_group)
      && (last_cell + 1'b1 == ing_wr_cell));

  // STREAM POSITION
  // The position expects the next group from the last beat of a group on, one cycle before the
  // last word of the group reaches the staging, and no earlier.
  wire group_last_word = ing_wr_valid && ing_wr_word && (ing_wr_cell == '1);

  // STREAM
  // A port has no stream from reset and from its link loss on, and a header taken as the stream
  // position starts one. It ends at the edge that raises LINK_DOWN.
  logic ref_stream_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) ref_stream_reg <= 1'b0;
    else if (pos_update) ref_stream_reg <= 1'b1;
    else if (ev_link_down) ref_stream_reg <= 1'b0;
  end

  wire ref_stream = ref_stream_reg && !ev_link_down;

  // HIGH WATER
  // The furthest header accepted since the staging was last emptied. A flush keeps the header
  // accepted in its own cycle, or else the position of a live stream, whose later groups are
  // still written after it.
  localparam int TS_W = `EUF_TS_W;
  logic ref_hw_valid_reg;
  logic [TS_W-1:0] ref_hw_ts_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_hw_valid_reg <= 1'b0;
      ref_hw_ts_reg <= '0;
    end else if (stg_flush) begin
      ref_hw_valid_reg <= hdr_accept || (ref_stream && pos_valid);
      ref_hw_ts_reg <= hdr_accept ? hdr_ts : pos_ts;
    end else if (hdr_accept && (!ref_hw_valid_reg || (hdr_ts > ref_hw_ts_reg))) begin
      ref_hw_valid_reg <= 1'b1;
      ref_hw_ts_reg <= hdr_ts;
    end
  end

  // START BIT REFERENCE
  // The bits are registered from a split compare, so they are checked once the stream and its
  // position have held for a cycle and the shadow START_TS and format for two. The high water
  // has no bypass around its compare and must hold for two cycles as well. The passed bit is
  // history and keeps the last position after a link loss, while the far bit needs a stream.
  wire [TS_W-1:0] shadow_sts = cfg_shadow[`EUF_CFG_STS_LSB+:TS_W];
  wire shadow_fmt = cfg_shadow[`EUF_CFG_FMT_BIT];
  wire [TS_W-1:0] start_t = (shadow_fmt == `EUF_FMT_4B) ? TS_W'(8) : TS_W'(4);
  wire ref_pos_passed = pos_valid && (pos_ts >= shadow_sts);
  wire ref_hw_passed = ref_hw_valid_reg && (ref_hw_ts_reg >= shadow_sts);
  wire ref_passed = ref_pos_passed || ref_hw_passed;
  wire ref_far = ref_stream && ref_pos_passed && (pos_ts - shadow_sts > start_t);

  logic [TS_W-1:0] sts_d1;
  logic [TS_W-1:0] sts_d2;
  logic [TS_W-1:0] pos_d1;
  logic fmt_d1;
  logic fmt_d2;
  logic valid_d1;
  logic ref_stream_d1;
  logic hw_valid_d1;
  logic [TS_W-1:0] hw_d1;
  logic [TS_W-1:0] hw_d2;
  logic [1:0] history;

  always_ff @(posedge clk) begin
    sts_d1 <= shadow_sts;
    sts_d2 <= sts_d1;
    fmt_d1 <= shadow_fmt;
    fmt_d2 <= fmt_d1;
    pos_d1 <= pos_ts;
    valid_d1 <= pos_valid;
    ref_stream_d1 <= ref_stream;
    hw_valid_d1 <= ref_hw_valid_reg;
    hw_d1 <= ref_hw_ts_reg;
    hw_d2 <= hw_d1;
    if (!rst_n) history <= '0;
    else if (history != 2'd2) history <= history + 1'b1;
  end

  wire hw_settled = (hw_valid_d1 == ref_hw_valid_reg)
      && (!ref_hw_valid_reg || ((hw_d1 == ref_hw_ts_reg) && (hw_d2 == ref_hw_ts_reg)));
  wire start_settled = (history == 2'd2) && (sts_d1 == shadow_sts) && (sts_d2 == shadow_sts)
      && (fmt_d1 == shadow_fmt) && (fmt_d2 == shadow_fmt) && (pos_d1 == pos_ts)
      && (valid_d1 == pos_valid) && (ref_stream_d1 == ref_stream) && hw_settled;

  // READY
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else begin
    errors++;
    $error("a_ready_in_reset");
  end

  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> s_axis_tready)
  else begin
    errors++;
    $error("a_ready_out_of_reset");
  end

  // WORDS
  a_word1_order :
  assert property (@(posedge clk) disable iff (chk_off) ing_wr_valid && ing_wr_word |-> word1_ok)
  else begin
    errors++;
    $error("a_word1_order");
  end

  a_cell_order :
  assert property (@(posedge clk) disable iff (chk_off) ing_wr_valid && !ing_wr_word |-> cell_ok)
  else begin
    errors++;
    $error("a_cell_order");
  end

  a_word_spacing :
  assert property (@(posedge clk) disable iff (chk_off)
      ing_wr_valid |-> ##1 !ing_wr_valid ##1 !ing_wr_valid ##1 !ing_wr_valid)
  else begin
    errors++;
    $error("a_word_spacing");
  end

  // A first word never shares a cycle with an announcement, so the take path of the staging's
  // slot view (look_take_reg) stays unused from reset.
  a_announce_apart :
  assert property (@(posedge clk) disable iff (chk_off)
      ing_nx_valid |-> !(ing_wr_valid && !ing_wr_word && (ing_wr_cell == '0)))
  else begin
    errors++;
    $error("a_announce_apart");
  end

  a_abort_alone :
  assert property (@(posedge clk) disable iff (chk_off) ing_wr_abort |-> !ing_wr_valid)
  else begin
    errors++;
    $error("a_abort_alone");
  end

  a_words_when_up :
  assert property (@(posedge clk) disable iff (chk_off) ing_wr_valid |-> ing_up)
  else begin
    errors++;
    $error("a_words_when_up");
  end

  // STREAM POSITION
  a_pos_past_group :
  assert property (@(posedge clk) disable iff (chk_off)
      group_last_word |-> pos_ended || (ing_group == ing_wr_group + 1'b1))
  else begin
    errors++;
    $error("a_pos_past_group");
  end

  a_pos_in_group :
  assert property (@(posedge clk) disable iff (chk_off)
      ing_wr_valid && !group_last_word |-> !pos_ended && (ing_group == ing_wr_group))
  else begin
    errors++;
    $error("a_pos_in_group");
  end

  // A length error and a group cut short both end the frame for the position.
  a_pos_frame_ended :
  assert property (@(posedge clk) disable iff (chk_off)
      ev_len_err || (ing_wr_abort && ing_up) |-> pos_ended)
  else begin
    errors++;
    $error("a_pos_frame_ended");
  end

  a_pos_ended_not_same :
  assert property (@(posedge clk) disable iff (chk_off) pos_ended |-> !ing_same)
  else begin
    errors++;
    $error("a_pos_ended_not_same");
  end

  // EVENTS
  a_header_events :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0({ev_gap, ev_dup, ev_hdr_err}))
  else begin
    errors++;
    $error("a_header_events");
  end

  // START BITS
  a_start_far_passed :
  assert property (@(posedge clk) disable iff (chk_off) ing_start_far |-> ing_start_passed)
  else begin
    errors++;
    $error("a_start_far_passed");
  end

  a_start_bits :
  assert property (@(posedge clk) disable iff (chk_off)
      start_settled |-> (ing_start_passed == ref_passed) && (ing_start_far == ref_far))
  else begin
    errors++;
    $error("a_start_bits");
  end

  // LINK STATE
  a_up_after_activate :
  assert property (@(posedge clk) disable iff (chk_off) cfg_activate |=> ing_up && !ev_link_down)
  else begin
    errors++;
    $error("a_up_after_activate");
  end

  a_link_down_once :
  assert property (@(posedge clk) disable iff (chk_off) ev_link_down |-> !down_seen && !ing_up)
  else begin
    errors++;
    $error("a_link_down_once");
  end

endmodule

bind euf_ing euf_ing_chk u_ing_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tready   (s_axis_tready),
    .ing_wr_valid    (ing_wr_valid),
    .ing_wr_group    (ing_wr_group),
    .ing_wr_cell     (ing_wr_cell),
    .ing_wr_word     (ing_wr_word),
    .ing_wr_abort    (ing_wr_abort),
    .ing_nx_valid    (ing_nx_valid),
    .ing_up          (ing_up),
    .ing_same        (ing_same),
    .ing_group       (ing_group),
    .pos_ended       (pos_ended_reg),
    .cfg_activate    (cfg_activate),
    .ev_gap          (ev_gap),
    .ev_dup          (ev_dup),
    .ev_hdr_err      (ev_hdr_err),
    .ev_len_err      (ev_len_err),
    .ev_link_down    (ev_link_down),
    .cfg_shadow      (cfg_shadow),
    .pos_ts          (pos_ts_reg),
    .pos_valid       (pos_valid_reg),
    .pos_update      (seq_update),
    .hdr_accept      (h_accept),
    .hdr_ts          (h_ts),
    .stg_flush       (stg_flush),
    .ing_start_passed(ing_start_passed),
    .ing_start_far   (ing_start_far)
);
