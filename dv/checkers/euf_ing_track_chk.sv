// Bound checker of a tracked ingress sample: its beat goes to its staging word or is counted.
`include "euf_defs.vh"

module euf_ing_track_chk #(
    parameter int TILE = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [    `EUF_AXIS_W-1:0] s_axis_tdata,
    input logic                       s_axis_tvalid,
    input logic                       s_axis_tready,
    input logic                       s_axis_tlast,
    input logic [      `EUF_TS_W-1:0] ptr_ts,
    input logic [   `EUF_GROUP_W-1:0] ptr_group,
    input logic                       ing_wr_valid,
    input logic [`EUF_STG_WORD_W-1:0] ing_wr_data,
    input logic [   `EUF_GROUP_W-1:0] ing_wr_group,
    input logic [ `EUF_STG_TAG_W-1:0] ing_wr_tag,
    input logic [`EUF_CELL_IDX_W-1:0] ing_wr_cell,
    input logic                       ing_wr_word,
    input logic                       ing_wr_abort,
    input logic                       ing_wr_late,
    input logic                       ing_nx_valid,
    input logic [   `EUF_GROUP_W-1:0] ing_nx_group,
    input logic                       ev_len_err,
    input logic                       ev_link_down,
    // The header decision of the unit, taken as given here (the stream rules)
    input logic                       hdr_accept
`ifdef EUF_FORMAL
    ,
    input logic                       fml_pick,
    input logic [                2:0] fml_antenna,
    input logic                       fml_pol,
    input logic [                2:0] fml_time,
    input logic [   `EUF_CHAN_W-1:0] fml_chan,
    input logic [                3:0] fml_sub
`endif
);

  localparam int AXIS_W = `EUF_AXIS_W;
  localparam int TS_W = `EUF_TS_W;
  localparam int GROUP_W = `EUF_GROUP_W;
  localparam int CHAN_W = `EUF_CHAN_W;
  localparam int CELL_W = `EUF_CELL_IDX_W;
  localparam int TAG_W = `EUF_STG_TAG_W;
  localparam int CBLK_W = `EUF_CBLK_W;

`ifndef EUF_FORMAL
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);
`endif

  // PORT BEATS
  // A beat taken at the port reaches the header decision three cycles later.
  wire take = s_axis_tvalid && s_axis_tready;
  logic [2:0] stage_valid_reg;
  logic [2:0] stage_last_reg;
  logic [AXIS_W-1:0] stage_data_reg[3];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= '0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[1:0], take};
    end
    stage_last_reg <= {stage_last_reg[1:0], s_axis_tlast};
    stage_data_reg[0] <= s_axis_tdata;
    stage_data_reg[1] <= stage_data_reg[0];
    stage_data_reg[2] <= stage_data_reg[1];
  end

  wire dec_valid = stage_valid_reg[2];
  wire dec_last = stage_last_reg[2];
  wire [AXIS_W-1:0] dec_data = stage_data_reg[2];

  // FRAME
  // The beats after an accepted header are the frame's data, 8 per channel, up to tlast or the
  // frame's last channel, whichever comes first.
  logic frame_reg;
  logic [TS_W-1:0] frame_ts_reg;
  logic frame_fmt_reg;
  logic [CBLK_W-1:0] frame_cblk_reg;
  logic [CHAN_W-1:0] chan_reg;
  logic [2:0] beat_reg;

  wire data_now = dec_valid && frame_reg;
  wire last_expected = ({1'b0, chan_reg} + 1'b1 == {frame_cblk_reg, 9'd0}) && (beat_reg == 3'd7);
  wire short_now = data_now && dec_last && !last_expected;
  wire long_now = data_now && !dec_last && last_expected;
  wire first_now = data_now && (beat_reg == 3'd0) && (chan_reg[CELL_W-1:0] == '0);
  wire [GROUP_W-1:0] group_now = chan_reg[CHAN_W-1:CELL_W];

  // LATENESS
  // A group is late when its frame and group are older than the pointer in the cycle in which
  // its first beat is decided. It is then dropped from its next beat on, so none of its words
  // is written, and its LATE event comes two cycles after that first beat.
  wire older_now = (frame_ts_reg < ptr_ts) || ((frame_ts_reg == ptr_ts) && (group_now < ptr_group));
  logic judge_reg;
  logic late_judged_reg;  // the group in progress is late
  logic late_event_reg;
  logic late_seen_reg;  // its LATE event has come

  wire kept_first = first_now && !short_now;
  wire dropped = late_judged_reg && !first_now;
  wire word_now = data_now && (beat_reg[1:0] == 2'b11) && !short_now && !dropped;

  // EXPECTED OUTPUTS
  logic exp_wr_reg;
  logic [GROUP_W-1:0] exp_group_reg;
  logic [TAG_W-1:0] exp_tag_reg;
  logic [CELL_W-1:0] exp_cell_reg;
  logic exp_word_reg;
  logic exp_nx_reg;
  logic [GROUP_W-1:0] exp_nx_group_reg;
  logic exp_len_reg;
  logic exp_short_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_reg <= 1'b0;
      frame_ts_reg <= '0;
      frame_fmt_reg <= 1'b0;
      frame_cblk_reg <= '0;
      chan_reg <= '0;
      beat_reg <= '0;
      judge_reg <= 1'b0;
      late_judged_reg <= 1'b0;
      late_event_reg <= 1'b0;
      late_seen_reg <= 1'b0;
      exp_wr_reg <= 1'b0;
      exp_group_reg <= '0;
      exp_tag_reg <= '0;
      exp_cell_reg <= '0;
      exp_word_reg <= 1'b0;
      exp_nx_reg <= 1'b0;
      exp_nx_group_reg <= '0;
      exp_len_reg <= 1'b0;
      exp_short_reg <= 1'b0;
    end else begin
      // Frame and position
      if (hdr_accept) begin
        frame_reg <= !dec_last;
        frame_ts_reg <= dec_data[`EUF_IH_TS_LSB+:TS_W];
        frame_fmt_reg <= dec_data[`EUF_IH_FMT_BIT];
        frame_cblk_reg <= dec_data[`EUF_IH_CBLK_LSB+:CBLK_W];
        chan_reg <= '0;
        beat_reg <= '0;
        late_judged_reg <= 1'b0;
        late_seen_reg <= 1'b0;
      end else if (data_now) begin
        beat_reg <= beat_reg + 3'd1;
        if (beat_reg == 3'd7) chan_reg <= chan_reg + 1'b1;
        if (dec_last || last_expected) frame_reg <= 1'b0;
      end
      // The link timer ends a frame with no beat in flight, so the frame ends with the event.
      if (ev_link_down) frame_reg <= 1'b0;

      // Lateness
      judge_reg <= kept_first;
      if (kept_first) begin
        late_judged_reg <= older_now;
        late_seen_reg <= 1'b0;
      end
      late_event_reg <= judge_reg && late_judged_reg;
      if (ing_wr_late && !first_now && !hdr_accept) late_seen_reg <= 1'b1;

      // Words, announcements and length errors
      exp_wr_reg <= word_now;
      if (word_now) begin
        exp_group_reg <= group_now;
        exp_tag_reg <= frame_ts_reg[TAG_W-1:0];
        exp_cell_reg <= chan_reg[CELL_W-1:0];
        exp_word_reg <= beat_reg[2];
      end
      exp_nx_reg <= kept_first;
      if (kept_first) exp_nx_group_reg <= group_now;
      exp_len_reg <= short_now || long_now || (hdr_accept && dec_last);
      exp_short_reg <= short_now;
    end
  end

  // TRACKED SAMPLE
  // Antenna a, polarization q, time t and channel c of a frame accepted while pick is high, and
  // one bit s of the sample. At 8+8 it sits in beat 2t + a / 4 of the channel at bit
  // 16((a mod 4)2 + q) + s, at 4+4 in beat t at bit 8(2a + q) + s.
  logic [2:0] trk_antenna;
  logic trk_pol;
  logic [2:0] trk_time;
  logic [CHAN_W-1:0] trk_chan;
  logic [3:0] trk_sub;
  logic pick;
`ifdef EUF_FORMAL
  assign trk_antenna = fml_antenna;
  assign trk_pol = fml_pol;
  assign trk_time = fml_time;
  assign trk_chan = fml_chan;
  assign trk_sub = fml_sub;
  assign pick = fml_pick;
`else
  always @(posedge clk) pick <= ($urandom_range(3) == 0);
`endif

  localparam logic [1:0] TRK_IDLE = 2'd0;  // no frame tracked, or the sample not yet seen
  localparam logic [1:0] TRK_OPEN = 2'd1;  // seen, its word not yet written nor dropped
  localparam logic [1:0] TRK_DONE = 2'd2;  // written or dropped with its event

  logic armed_reg;  // a frame is tracked
  logic trk_frame_reg;  // the frame in progress is the tracked one
  logic trk_fmt_reg;
  logic [1:0] trk_state_reg;
  logic trk_value_reg;
  logic trk_due_reg;  // the write in this cycle carries the tracked beat
  logic trk_due_value_reg;

  wire arm = hdr_accept && !dec_last && pick && !armed_reg;
  wire trk_4b = trk_fmt_reg;
  wire [2:0] trk_beat = trk_4b ? trk_time : {trk_time[1:0], trk_antenna[2]};
  wire [6:0] trk_pos = trk_4b ? {trk_antenna, trk_pol, trk_sub[2:0]}
      : {trk_antenna[1:0], trk_pol, trk_sub};
  wire trk_in_frame = !trk_4b ? !trk_time[2] : 1'b1;
  wire trk_beat_now = trk_frame_reg && trk_in_frame && data_now && (chan_reg == trk_chan)
      && (beat_reg == trk_beat);
  wire trk_value_next = trk_beat_now ? dec_data[trk_pos] : trk_value_reg;
  wire trk_word_now = trk_frame_reg && word_now && (chan_reg == trk_chan)
      && (beat_reg[2] == trk_beat[2]) && (trk_state_reg == TRK_OPEN || trk_beat_now);
  wire [8:0] trk_wr_bit = {trk_beat[1:0], trk_pos};

`ifndef EUF_FORMAL
  // A new sample with every tracked frame, inside the frame's format and length
  always @(posedge clk) begin
    if (arm) begin
      trk_antenna <= 3'($urandom_range(7));
      trk_pol <= 1'($urandom_range(1));
      trk_time <= dec_data[`EUF_IH_FMT_BIT] ? 3'($urandom_range(7)) : 3'($urandom_range(3));
      trk_chan <= CHAN_W'($urandom_range(
          (int'(dec_data[`EUF_IH_CBLK_LSB+:CBLK_W]) * 512 > 0)
          ? int'(dec_data[`EUF_IH_CBLK_LSB+:CBLK_W]) * 512 - 1 : 0));
      trk_sub <= dec_data[`EUF_IH_FMT_BIT] ? 4'($urandom_range(7)) : 4'($urandom_range(15));
    end
  end
`endif

  // The sample leaves the open state only with its word written, its group's LATE, or an
  // abort of its frame (short frame or link down).
  wire trk_late_drop = (trk_state_reg == TRK_OPEN) && ing_wr_late;
  wire trk_abort_drop = (trk_state_reg == TRK_OPEN) && ing_wr_abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
      trk_frame_reg <= 1'b0;
      trk_fmt_reg <= 1'b0;
      trk_state_reg <= TRK_IDLE;
      trk_value_reg <= 1'b0;
      trk_due_reg <= 1'b0;
      trk_due_value_reg <= 1'b0;
    end else begin
      trk_value_reg <= trk_value_next;
      if (trk_beat_now) begin
        // A beat of a group whose LATE has already come is dropped at once.
        trk_state_reg <= ((late_seen_reg || ing_wr_late) && !first_now) ? TRK_DONE : TRK_OPEN;
      end
      if (trk_late_drop || trk_abort_drop || (trk_due_reg && (trk_state_reg == TRK_OPEN))) begin
        trk_state_reg <= TRK_DONE;
      end
      trk_due_reg <= trk_word_now;
      trk_due_value_reg <= trk_value_next;
      if (arm) begin
        armed_reg <= 1'b1;
        trk_frame_reg <= 1'b1;
        trk_fmt_reg <= dec_data[`EUF_IH_FMT_BIT];
        trk_state_reg <= TRK_IDLE;
      end else if (hdr_accept || (data_now && (dec_last || last_expected)) || ev_link_down) begin
        trk_frame_reg <= 1'b0;
      end
`ifndef EUF_FORMAL
      // Simulation tracks the next frame once this sample is done.
      if ((trk_state_reg == TRK_DONE) || (!trk_frame_reg && (trk_state_reg == TRK_IDLE))) begin
        armed_reg <= arm;
      end
`endif
    end
  end

  // CHECKS
  wire write_bad = (ing_wr_valid != exp_wr_reg) || (exp_wr_reg && ((ing_wr_group != exp_group_reg)
      || (ing_wr_tag != exp_tag_reg) || (ing_wr_cell != exp_cell_reg)
      || (ing_wr_word != exp_word_reg)));
  wire announce_bad = (ing_nx_valid != exp_nx_reg)
      || (exp_nx_reg && (ing_nx_group != exp_nx_group_reg));
  wire late_bad = ing_wr_late != late_event_reg;
  wire length_bad = ev_len_err != exp_len_reg;
  wire abort_bad = ing_wr_abort != (exp_short_reg || (ev_link_down && frame_reg));
  wire accept_bad = hdr_accept && !(dec_valid && !frame_reg
      && (dec_data[`EUF_IH_SYNC_LSB+:32] == `EUF_IH_SYNC)
      && (dec_data[`EUF_IH_PORT_LSB+:4] == 4'(TILE)));
  wire sample_bad = trk_due_reg && (!ing_wr_valid || (ing_wr_data[trk_wr_bit] != trk_due_value_reg));
  // An open sample whose frame has ended must have been written or dropped with its event.
  wire open_bad = (trk_state_reg == TRK_OPEN) && !trk_frame_reg && !trk_due_reg
      && !trk_late_drop && !trk_abort_drop;

`ifdef EUF_FORMAL
  always @(*) begin
    if (rst_n) begin
      a_ing_write : assert (!write_bad);
      a_ing_announce : assert (!announce_bad);
      a_ing_late : assert (!late_bad);
      a_ing_length : assert (!length_bad);
      a_ing_abort : assert (!abort_bad);
      a_ing_accept : assert (!accept_bad);
      a_ing_sample : assert (!sample_bad);
      a_ing_sample_open : assert (!open_bad);
      c_ing_sample : cover (trk_due_reg);
      c_ing_sample_late : cover (trk_late_drop);
      c_ing_sample_abort : cover (trk_abort_drop);
    end
  end
`else
  a_ing_write :
  assert property (@(posedge clk) disable iff (chk_off) !write_bad);
  a_ing_announce :
  assert property (@(posedge clk) disable iff (chk_off) !announce_bad);
  a_ing_late :
  assert property (@(posedge clk) disable iff (chk_off) !late_bad);
  a_ing_length :
  assert property (@(posedge clk) disable iff (chk_off) !length_bad);
  a_ing_abort :
  assert property (@(posedge clk) disable iff (chk_off) !abort_bad);
  a_ing_accept :
  assert property (@(posedge clk) disable iff (chk_off) !accept_bad);
  a_ing_sample :
  assert property (@(posedge clk) disable iff (chk_off) !sample_bad);
  a_ing_sample_open :
  assert property (@(posedge clk) disable iff (chk_off) !open_bad);
`endif

endmodule

`ifndef EUF_FORMAL
// The checker runs on the port clock, which is never gated, and the unit keeps its own clock
// on while a beat or an event is in flight.
bind euf_ing euf_ing_track_chk #(
    .TILE(TILE)
) u_ing_track_chk (
    .clk(clk_port),
    .rst_n(rst_n),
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
    .hdr_accept(h_accept)
);
`endif
