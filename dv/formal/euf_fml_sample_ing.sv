// Sample proof harness of the ingress: a tracked sample's beat goes to its staging word.
`include "euf_defs.vh"
module euf_fml_sample_ing (
    input logic clk,
    input logic rst_n_free,
    input logic [`EUF_AXIS_W-1:0] s_axis_tdata,
    input logic s_axis_tvalid,
    input logic s_axis_tlast,
    input logic [`EUF_CFG_W-1:0] act_cfg,
    input logic [`EUF_CFG_W-1:0] pend_cfg,
    input logic [`EUF_CFG_W-1:0] cfg_shadow,
    input logic pend_armed,
    input logic cfg_activate,
    input logic stg_flush,
    input logic [`EUF_TS_W-1:0] ptr_ts,
    input logic [`EUF_GROUP_W-1:0] ptr_group,
    input logic trk_pick
);

  localparam int P = 4;
  localparam int AXIS_W = `EUF_AXIS_W;
  localparam int CELL_W = `EUF_CELL_IDX_W;
  localparam logic [1:0] ST_DATA = 2'd2;

  // RESET
  // The ingress starts in reset, and the reset input is free afterwards.
  logic rst_n_reg = 1'b0;

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // DESIGN
  // The port clock and the unit clock are one clock here, as with the unit's gate open.
  wire s_axis_tready;
  wire ing_wr_valid;
  wire [`EUF_STG_WORD_W-1:0] ing_wr_data;
  wire [`EUF_GROUP_W-1:0] ing_wr_group;
  wire [`EUF_STG_TAG_W-1:0] ing_wr_tag;
  wire [`EUF_CELL_IDX_W-1:0] ing_wr_cell;
  wire ing_wr_word;
  wire ing_wr_abort;
  wire ing_wr_late;
  wire ing_nx_valid;
  wire [`EUF_GROUP_W-1:0] ing_nx_group;
  wire ing_up;
  wire ing_behind;
  wire ing_same;
  wire [`EUF_GROUP_W-1:0] ing_group;
  wire ing_start_passed;
  wire ing_start_far;
  wire ev_gap;
  wire ev_dup;
  wire ev_hdr_err;
  wire ev_len_err;
  wire ev_link_down;
  wire busy;

  euf_ing #(
      .P(P),
      .TILE(0)
  ) u_ing (
      .clk(clk),
      .clk_port(clk),
      .rst_n(rst_n_reg),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .cfg_shadow(cfg_shadow),
      .pend_armed(pend_armed),
      .cfg_activate(cfg_activate),
      .stg_flush(stg_flush),
      .ptr_ts(ptr_ts),
      .ptr_group(ptr_group),
      .ing_wr_valid(ing_wr_valid),
      .ing_wr_data(ing_wr_data),
      .ing_wr_group(ing_wr_group),
      .ing_wr_tag(ing_wr_tag),
      .ing_wr_cell(ing_wr_cell),
      .ing_wr_word(ing_wr_word),
      .ing_wr_abort(ing_wr_abort),
      .ing_wr_late(ing_wr_late),
      .ing_nx_valid(ing_nx_valid),
      .ing_nx_group(ing_nx_group),
      .ing_up(ing_up),
      .ing_behind(ing_behind),
      .ing_same(ing_same),
      .ing_group(ing_group),
      .ing_start_passed(ing_start_passed),
      .ing_start_far(ing_start_far),
      .ev_gap(ev_gap),
      .ev_dup(ev_dup),
      .ev_hdr_err(ev_hdr_err),
      .ev_len_err(ev_len_err),
      .ev_link_down(ev_link_down),
      .busy(busy)
  );

  // CHECKS LIVE
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_reg) reset_seen_reg <= 1'b1;
  end

  wire live = reset_seen_reg && rst_n_reg;

  always @(posedge clk) begin
    if (!reset_seen_reg) begin
      boot_in_reset : assert (!rst_n_reg);
    end
  end

  // TRACKED SAMPLE CHECKER
  wire [2:0] trk_antenna;
  wire trk_pol;
  wire [2:0] trk_time;
  wire [`EUF_CHAN_W-1:0] trk_chan;
  wire [3:0] trk_sub;

  euf_ing_track_chk #(
      .TILE(0)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n_reg),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .ptr_ts(ptr_ts),
      .ptr_group(ptr_group),
      .ing_wr_valid(ing_wr_valid),
      .ing_wr_data(ing_wr_data),
      .ing_wr_group(ing_wr_group),
      .ing_wr_tag(ing_wr_tag),
      .ing_wr_cell(ing_wr_cell),
      .ing_wr_word(ing_wr_word),
      .ing_wr_abort(ing_wr_abort),
      .ing_wr_late(ing_wr_late),
      .ing_nx_valid(ing_nx_valid),
      .ing_nx_group(ing_nx_group),
      .ev_len_err(ev_len_err),
      .ev_link_down(ev_link_down),
      .hdr_accept(u_ing.h_accept),
      .fml_pick(trk_pick),
      .fml_antenna(trk_antenna),
      .fml_pol(trk_pol),
      .fml_time(trk_time),
      .fml_chan(trk_chan),
      .fml_sub(trk_sub)
  );

  // STAGING WORD STREAM
  // The word stream that the staging cell job assumes, asserted here on the unit's outputs.
  // The checker's reads and round starts are tied off, so it tracks nothing.
  euf_stg_track_chk #(
      .ENV_ASSERT(1'b1)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n_reg),
      .ing_wr_valid(ing_wr_valid),
      .ing_wr_data(ing_wr_data),
      .ing_wr_group(ing_wr_group),
      .ing_wr_tag(ing_wr_tag),
      .ing_wr_cell(ing_wr_cell),
      .ing_wr_word(ing_wr_word),
      .ing_wr_abort(ing_wr_abort),
      .ing_nx_valid(ing_nx_valid),
      .ing_nx_group(ing_nx_group),
      .ptr_ts(ptr_ts),
      .ptr_group(ptr_group),
      .rnd_start(1'b0),
      .rnd_ts('0),
      .rnd_group('0),
      .stg_rd_req(1'b0),
      .stg_rd_group('0),
      .stg_rd_ts('0),
      .stg_rd_cell('0),
      .stg_rsp_valid(1'b0),
      .stg_rsp_hit(1'b0),
      .stg_rsp_last(1'b0),
      .stg_rsp_data('0),
      .taken(1'b0),
      .fml_pick(1'b0),
      .fml_bit('0)
  );

  // HELPERS
  // Each is an assertion of this job. The checker's beats and frame follow the unit's input
  // stages and frame state, and the tracked bit waits in the packing register for its word.
  wire [2:0] unit_valid = {u_ing.h_valid_reg, u_ing.a_valid_reg, u_ing.in_valid_reg};
  wire [2:0] unit_last = {u_ing.h_last_reg, u_ing.a_last_reg, u_ing.in_last_reg};
  wire [AXIS_W-1:0] unit_data[3];
  assign unit_data[0] = u_ing.in_data_reg;
  assign unit_data[1] = u_ing.a_data_reg;
  assign unit_data[2] = u_ing.h_data_reg;

  wire chk_frame = u_chk.frame_reg && !ev_link_down;
  wire unit_data_state = u_ing.frame_state_reg == ST_DATA;
  wire unit_late = u_ing.pos_behind_reg
      || (u_ing.pos_same_reg && (u_ing.pos_group_reg < u_ing.ptr_group_prev_reg));
  wire past_first = (u_chk.beat_reg != 3'd0) || (u_chk.chan_reg[CELL_W-1:0] != '0);
  wire trk_waiting = u_chk.trk_frame_reg && (u_chk.trk_state_reg == 2'd1)
      && (u_chk.chan_reg == trk_chan) && (u_chk.beat_reg[2] == u_chk.trk_beat[2])
      && (u_chk.beat_reg[1:0] > u_chk.trk_beat[1:0]);

  // The word stream follows the checker's position: the last word written is the word before
  // the one in progress, a group boundary follows the last word of a group, and the first word
  // of a group waits for its announcement to age.
  wire [CELL_W:0] cur_word = {u_chk.chan_reg[CELL_W-1:0], u_chk.beat_reg[2]};
  wire [`EUF_GROUP_W-1:0] cur_group = u_chk.chan_reg[`EUF_CHAN_W-1:CELL_W];
  wire in_group = chk_frame && !u_chk.late_judged_reg && (cur_word != '0);
  wire [CELL_W:0] exp_word = {u_chk.exp_cell_reg, u_chk.exp_word_reg};
  wire [CELL_W:0] last_word = {u_stream.last_cell_reg, u_stream.last_word_reg};
  wire first_wait = chk_frame && !u_chk.late_judged_reg && (cur_word == '0)
      && (u_chk.beat_reg[1:0] != 2'd0);

  always @(*) begin
    if (live) begin
      h_stream_hist : assert ((!u_chk.exp_wr_reg || u_chk.beat_reg[1:0] == 2'd0)
          && (!u_stream.wr_hist_reg[0] || u_chk.beat_reg[1:0] <= 2'd1)
          && (!u_stream.wr_hist_reg[1] || u_chk.beat_reg[1:0] <= 2'd2));
      h_stream_age : assert (!u_stream.nx_open_reg || u_stream.nx_age_reg != 2'd0);
      if (u_stream.last_valid_reg && !u_chk.exp_wr_reg) begin
        h_stream_last : assert (u_stream.last_group_reg == u_chk.exp_group_reg
            && u_stream.last_tag_reg == u_chk.exp_tag_reg && last_word == exp_word);
      end
      if (in_group) begin
        h_stream_pos : assert (u_chk.exp_group_reg == cur_group
            && u_chk.exp_tag_reg == u_chk.frame_ts_reg[`EUF_STG_TAG_W-1:0]
            && exp_word == cur_word - 1'b1 && (u_stream.last_valid_reg || u_chk.exp_wr_reg));
      end
      if (u_stream.last_valid_reg && !u_chk.exp_wr_reg && !in_group && !ing_wr_abort) begin
        h_stream_boundary : assert (last_word == '1);
      end
      if (first_wait) begin
        h_stream_announce : assert (ing_nx_valid ? (u_chk.beat_reg[1:0] <= 2'd2
            && ing_nx_group == cur_group) : (u_stream.nx_open_reg
            && u_stream.nx_group_reg == cur_group
            && {1'b0, u_stream.nx_age_reg} + 3'd1 >= {1'b0, u_chk.beat_reg[1:0]}));
      end
    end
  end

  for (genvar k = 0; k < 3; k++) begin : gen_stage
    always @(*) begin
      if (live) begin
        h_stage : assert (u_chk.stage_valid_reg[k] == unit_valid[k] && (!unit_valid[k]
            || (u_chk.stage_last_reg[k] == unit_last[k] && u_chk.stage_data_reg[k] == unit_data[k])));
      end
    end
  end

  always @(*) begin
    if (live) begin
      h_frame : assert (chk_frame == unit_data_state);
      h_link_quiet : assert (!u_ing.link_down_reg || (!u_ing.a_valid_reg && !u_ing.h_valid_reg));
      h_trk_frame : assert (!u_chk.trk_frame_reg || u_chk.frame_reg);
      h_judge : assert (u_chk.judge_reg == u_ing.judge_reg);
      if (chk_frame) begin
        h_position : assert (u_chk.chan_reg == u_ing.chan_reg && u_chk.beat_reg == u_ing.beat_reg
            && u_chk.frame_cblk_reg == u_ing.cblk_reg && u_chk.frame_ts_reg == u_ing.pos_ts_reg);
        h_drop : assert (u_ing.drop_group_reg == (u_chk.late_judged_reg && !u_chk.judge_reg));
        h_late_seen : assert (u_chk.late_seen_reg
            == (u_chk.late_judged_reg && !u_chk.judge_reg && !u_chk.late_event_reg));
        if (past_first) begin
          h_group : assert (u_ing.pos_group_reg == u_chk.chan_reg[`EUF_CHAN_W-1:CELL_W]);
        end
      end
      if (u_ing.judge_reg) begin
        h_judged : assert (!u_ing.split_held_reg && (u_chk.late_judged_reg == unit_late));
      end
      if (u_chk.trk_state_reg == 2'd1) begin
        h_trk_open : assert ((trk_waiting && !u_chk.late_seen_reg) || u_chk.trk_due_reg || u_chk.exp_short_reg
            || (u_chk.judge_reg && u_chk.late_judged_reg) || u_chk.late_event_reg);
      end
      if (trk_waiting) begin
        h_trk_packed : assert (u_ing.pack_reg[{u_chk.trk_beat[1:0], u_chk.trk_pos}]
            == u_chk.trk_value_reg);
      end
    end
  end

endmodule
