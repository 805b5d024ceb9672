// Ingress adapter: frame parsing, sequence and window checks, and packing into staging words.
`include "euf_defs.vh"

module euf_ing #(
    parameter P    = 16,
    parameter TILE = 0
) (
    input  wire                       clk,
    input  wire                       clk_port,
    input  wire                       rst_n,
    input  wire [    `EUF_AXIS_W-1:0] s_axis_tdata,
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire                       s_axis_tlast,
    // verilator lint_off UNUSEDSIGNAL
    // Only the format, count, run, timeout and start fields are used here.
    input  wire [     `EUF_CFG_W-1:0] act_cfg,
    input  wire [     `EUF_CFG_W-1:0] pend_cfg,
    input  wire [     `EUF_CFG_W-1:0] cfg_shadow,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       pend_armed,
    input  wire                       cfg_activate,
    input  wire                       stg_flush,
    input  wire [      `EUF_TS_W-1:0] ptr_ts,
    input  wire [   `EUF_GROUP_W-1:0] ptr_group,
    output wire                       ing_wr_valid,
    output wire [`EUF_STG_WORD_W-1:0] ing_wr_data,
    output wire [   `EUF_GROUP_W-1:0] ing_wr_group,
    output wire [ `EUF_STG_TAG_W-1:0] ing_wr_tag,
    output wire [`EUF_CELL_IDX_W-1:0] ing_wr_cell,
    output wire                       ing_wr_word,
    output wire                       ing_wr_abort,
    output wire                       ing_wr_late,
    output wire                       ing_nx_valid,
    output wire [   `EUF_GROUP_W-1:0] ing_nx_group,
    output wire                       ing_up,
    output wire                       ing_behind,
    output wire                       ing_same,
    output wire [   `EUF_GROUP_W-1:0] ing_group,
    output wire                       ing_start_passed,
    output wire                       ing_start_far,
    output wire                       ev_gap,
    output wire                       ev_dup,
    output wire                       ev_hdr_err,
    output wire                       ev_len_err,
    output wire                       ev_link_down,
    output wire                       busy
);

  // CONSTANTS
  localparam AXIS_W = `EUF_AXIS_W;
  localparam WORD_W = `EUF_STG_WORD_W;
  localparam TS_W = `EUF_TS_W;
  localparam GROUP_W = `EUF_GROUP_W;
  localparam CHAN_W = `EUF_CHAN_W;
  localparam CBLK_W = `EUF_CBLK_W;
  localparam CELL_W = `EUF_CELL_IDX_W;
  localparam TAG_W = `EUF_STG_TAG_W;
  localparam LTO_W = 16;
  localparam DIFF_W = 6;  // sign, small and the low four bits of a difference
  localparam PART_W = TS_W / 4;
  localparam SPLIT_W = 17;  // flags of a difference taken in four parts
  localparam S_LOW_ZERO = 4;  // bits 15:4 zero, above bits 3:0
  localparam S_LOW_BORROW = 5;
  localparam S_PART1 = 6;  // borrow, zero and one of each upper part
  localparam S_PART2 = 9;
  localparam S_PART3 = 12;
  localparam S_SIGN = 15;
  localparam S_SIGN_BORROWED = 16;  // sign of the top part after a borrow into it
  localparam P_BORROW = 0;
  localparam P_ZERO = 1;
  localparam P_ONE = 2;
  localparam JOIN_W = 7;  // borrow, sign, bits 63:4 zero and bits 3:0 of a difference
  localparam J_ZERO = 4;
  localparam J_SIGN = 5;
  localparam J_BORROW = 6;
  localparam FIELD_W = 4 + CBLK_W;  // run, format, source code and channel count
  localparam FLD_RUN = 0;
  localparam FLD_FMT = 1;
  localparam FLD_SRC = 2;
  localparam FLD_CBLK = 4;
  localparam CHAN_LSB = 9;  // channels per count unit, as a shift

  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_HEAD = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;
  localparam [1:0] ST_SKIP = 2'd3;

  localparam [3:0] T_8B = 4'd4;
  localparam [3:0] T_4B = 4'd8;
  localparam TILE_BITS = 4;
  localparam [TILE_BITS-1:0] TILE_ID = TILE;

  // CONFIGURATION FIELDS
  `include "euf_cfg_source.vh"

  function [3:0] cfg_t;
    input fmt;
    begin
      cfg_t = (fmt == `EUF_FMT_4B) ? T_4B : T_8B;
    end
  endfunction

  // SPLIT DIFFERENCES
  // A 64-bit difference takes two stages, so that no stage holds a carry chain longer than 16
  // bits. The first subtracts four 16-bit parts on their own, and the second runs the borrows
  // across them. A part gives zero after a borrow into it when it was one, and its sign bit
  // then flips when bits 14:0 were zero.
  function [2:0] part_flags;
    input [PART_W:0] d;
    begin
      part_flags = {
        d[PART_W-1:0] == {{(PART_W - 1) {1'b0}}, 1'b1}, d[PART_W-1:0] == {PART_W{1'b0}}, d[PART_W]
      };
    end
  endfunction

  function [SPLIT_W-1:0] split_sub;
    input [TS_W-1:0] a;
    input [TS_W-1:0] b;
    reg [PART_W:0] d0;
    reg [PART_W:0] d1;
    reg [PART_W:0] d2;
    reg [PART_W:0] d3;
    begin
      d0 = {1'b0, a[0+:PART_W]} - {1'b0, b[0+:PART_W]};
      d1 = {1'b0, a[PART_W+:PART_W]} - {1'b0, b[PART_W+:PART_W]};
      d2 = {1'b0, a[2*PART_W+:PART_W]} - {1'b0, b[2*PART_W+:PART_W]};
      d3 = {1'b0, a[3*PART_W+:PART_W]} - {1'b0, b[3*PART_W+:PART_W]};
      split_sub = {
        d3[PART_W-1] ^ (d3[PART_W-2:0] == {(PART_W - 1) {1'b0}}),
        d3[PART_W-1],
        part_flags(d3),
        part_flags(d2),
        part_flags(d1),
        d0[PART_W],
        d0[PART_W-1:4] == {(PART_W - 4) {1'b0}},
        d0[3:0]
      };
    end
  endfunction

  function [JOIN_W-1:0] split_join;
    input [SPLIT_W-1:0] s;
    reg borrow1;
    reg borrow2;
    reg borrow3;
    reg zero;
    begin
      borrow1 = s[S_LOW_BORROW];
      borrow2 = s[S_PART1+P_BORROW] || (borrow1 && s[S_PART1+P_ZERO]);
      borrow3 = s[S_PART2+P_BORROW] || (borrow2 && s[S_PART2+P_ZERO]);
      zero = s[S_LOW_ZERO] && (borrow1 ? s[S_PART1+P_ONE] : s[S_PART1+P_ZERO])
          && (borrow2 ? s[S_PART2+P_ONE] : s[S_PART2+P_ZERO])
          && (borrow3 ? s[S_PART3+P_ONE] : s[S_PART3+P_ZERO]);
      split_join = {
        s[S_PART3+P_BORROW] || (borrow3 && s[S_PART3+P_ZERO]),
        borrow3 ? s[S_SIGN_BORROWED] : s[S_SIGN],
        zero,
        s[3:0]
      };
    end
  endfunction

  // Difference summary: d <= 0, d < 16, and d[3:0].
  function [DIFF_W-1:0] diff_sum;
    input [SPLIT_W-1:0] s;
    reg [JOIN_W-1:0] d;
    begin
      d = split_join(s);
      diff_sum = {d[J_SIGN] || (d[J_ZERO] && (d[3:0] == 4'd0)), d[J_ZERO], d[3:0]};
    end
  endfunction

  `include "euf_ts_below.vh"

  wire [TS_W-1:0] pend_sts = pend_cfg[`EUF_CFG_STS_LSB+:TS_W];
  wire [FIELD_W-1:0] act_fields = {
    act_cfg[`EUF_CFG_CBLK_LSB+:CBLK_W],
    act_cfg[`EUF_CFG_SRC_LSB+:2],
    act_cfg[`EUF_CFG_FMT_BIT],
    act_cfg[`EUF_CFG_RUN_BIT]
  };
  wire [FIELD_W-1:0] pend_fields = {
    pend_cfg[`EUF_CFG_CBLK_LSB+:CBLK_W],
    pend_cfg[`EUF_CFG_SRC_LSB+:2],
    pend_cfg[`EUF_CFG_FMT_BIT],
    pend_cfg[`EUF_CFG_RUN_BIT]
  };
  wire [LTO_W-1:0] link_timeout = act_cfg[`EUF_CFG_LTO_LSB+:LTO_W];
  wire act_source = cfg_source(act_cfg[`EUF_CFG_RUN_BIT], act_cfg[`EUF_CFG_SRC_LSB+:2]);
  wire pend_source = pend_armed && cfg_source(
      pend_cfg[`EUF_CFG_RUN_BIT], pend_cfg[`EUF_CFG_SRC_LSB+:2]
  );

  // INPUT REGISTER
  // tready follows the tile reset, which is itself registered, so a beat offered in the first
  // cycle after reset is taken and none is taken during reset. The register runs on the free
  // clock, so every input port ends at a flop and the clock gate of the unit is enabled from
  // in_valid_reg rather than from the port.
  reg in_valid_reg;
  reg in_last_reg;
  reg [AXIS_W-1:0] in_data_reg;

  wire beat = s_axis_tvalid && rst_n;

  always @(posedge clk_port) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_last_reg  <= 1'b0;
    end else begin
      in_valid_reg <= beat;
      if (beat) begin
        in_last_reg <= s_axis_tlast;
      end
    end
  end

  always @(posedge clk_port) begin
    if (beat) begin
      in_data_reg <= s_axis_tdata;
    end
  end

  // HEADER PRECHECK, FIRST STAGE
  // Every beat is checked as if it were a header, over two stages. The configuration and the
  // pointer are sampled here. The stream registers can still change under a beat in flight:
  // the decision in this cycle is folded in by taking the difference to the beat deciding
  // now, and the decision in the next cycle by the difference to the beat ahead.
  reg [TS_W-1:0] err_ts_reg;
  reg [TS_W-1:0] pos_ts_reg;
  reg [1:0] frame_state_reg;

  reg a_valid_reg;
  reg a_last_reg;
  reg [AXIS_W-1:0] a_data_reg;
  reg [FIELD_W-1:0] a_act_reg;
  reg [FIELD_W-1:0] a_pend_fields_reg;
  reg a_pend_reg;
  reg a_ptr_pend_reg;  // the pointer's frame is under the armed pending configuration
  reg [SPLIT_W-1:0] a_ptr_reg;
  reg [SPLIT_W-1:0] a_seq_reg;
  reg [SPLIT_W-1:0] a_err_reg;
  reg [SPLIT_W-1:0] a_ahead_reg;

  reg h_valid_reg;
  reg h_last_reg;
  reg [AXIS_W-1:0] h_data_reg;

  wire seq_update;
  wire err_update;

  wire [TS_W-1:0] in_ts = in_data_reg[`EUF_IH_TS_LSB+:TS_W];
  wire [TS_W-1:0] a_ts = a_data_reg[`EUF_IH_TS_LSB+:TS_W];
  wire [TS_W-1:0] h_ts = h_data_reg[`EUF_IH_TS_LSB+:TS_W];
  wire [SPLIT_W-1:0] in_held_split = split_sub(in_ts, h_ts);
  wire [SPLIT_W-1:0] in_seq_split = split_sub(in_ts, pos_ts_reg);
  wire [SPLIT_W-1:0] in_err_split = split_sub(in_ts, err_ts_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      a_last_reg <= in_last_reg;
      a_data_reg <= in_data_reg;
      a_act_reg <= act_fields;
      a_pend_fields_reg <= pend_fields;
      a_pend_reg <= pend_armed && !split_below(in_ts, pend_sts);
      a_ptr_pend_reg <= pend_armed && !split_below(ptr_ts, pend_sts);
      a_ptr_reg <= split_sub(in_ts, ptr_ts);
      a_seq_reg <= seq_update ? in_held_split : in_seq_split;
      a_err_reg <= err_update ? in_held_split : in_err_split;
      a_ahead_reg <= split_sub(in_ts, a_ts);
    end
  end

  // HEADER PRECHECK, SECOND STAGE
  wire [FIELD_W-1:0] a_cfg = a_pend_reg ? a_pend_fields_reg : a_act_reg;
  wire a_fmt = a_cfg[FLD_FMT];
  wire [CBLK_W-1:0] a_cblk = a_cfg[FLD_CBLK+:CBLK_W];
  // verilator lint_off UNUSEDSIGNAL  // the window needs no borrow out
  wire [JOIN_W-1:0] a_ptr_join = split_join(a_ptr_reg);
  // verilator lint_on UNUSEDSIGNAL
  // The window is one frame of the pointer's own format, so the first frame after a change of
  // format is not taken as two frames ahead.
  wire a_ptr_fmt = a_ptr_pend_reg ? a_pend_fields_reg[FLD_FMT] : a_act_reg[FLD_FMT];
  wire a_far = !a_ptr_join[J_SIGN] && (!a_ptr_join[J_ZERO] || (a_ptr_join[3:0] > cfg_t(a_ptr_fmt)));

  reg h_sync_reg;
  reg h_port_reg;
  reg h_source_reg;
  reg h_fmt_ok_reg;
  reg h_cblk_ok_reg;
  reg h_far_reg;
  reg h_4b_reg;
  reg [CBLK_W-1:0] h_cblk_reg;
  reg [DIFF_W-1:0] h_d_seq_reg;
  reg [DIFF_W-1:0] h_d_err_reg;
  reg [DIFF_W-1:0] h_d_ahead_reg;
  reg h_seq_fwd_reg;
  reg h_err_fwd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      h_valid_reg <= 1'b0;
    end else begin
      h_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      h_last_reg <= a_last_reg;
      h_data_reg <= a_data_reg;
      h_sync_reg <= a_data_reg[`EUF_IH_SYNC_LSB+:32] == `EUF_IH_SYNC;
      h_port_reg <= a_data_reg[`EUF_IH_PORT_LSB+:4] == TILE_ID;
      h_source_reg <= cfg_source(a_cfg[FLD_RUN], a_cfg[FLD_SRC+:2]);
      h_fmt_ok_reg <= a_data_reg[`EUF_IH_FMT_BIT] == a_fmt;
      h_cblk_ok_reg <= a_data_reg[`EUF_IH_CBLK_LSB+:CBLK_W] == a_cblk;
      h_far_reg <= a_far;
      h_4b_reg <= a_fmt == `EUF_FMT_4B;
      h_cblk_reg <= a_cblk;
      h_d_seq_reg <= diff_sum(a_seq_reg);
      h_d_err_reg <= diff_sum(a_err_reg);
      h_d_ahead_reg <= diff_sum(a_ahead_reg);
      h_seq_fwd_reg <= seq_update;
      h_err_fwd_reg <= err_update;
    end
  end

  // FRAME STATE
  reg [3:0] seq_t_reg;  // frame length of the last accepted frame, in spectra
  reg seq_valid_reg;
  reg [3:0] err_t_reg;
  reg err_valid_reg;
  reg up_reg;
  reg stream_reg;  // a header was taken since the port was last down
  reg pos_valid_reg;
  reg pos_ended_reg;  // the frame at the stream position has no more beats to take
  reg [GROUP_W-1:0] pos_group_reg;
  reg [CHAN_W-1:0] chan_reg;
  reg [2:0] beat_reg;
  reg [CBLK_W-1:0] cblk_reg;
  reg drop_group_reg;
  reg [LTO_W-1:0] idle_reg;

  wire [DIFF_W-1:0] d_seq = h_seq_fwd_reg ? h_d_ahead_reg : h_d_seq_reg;
  wire [DIFF_W-1:0] d_err = h_err_fwd_reg ? h_d_ahead_reg : h_d_err_reg;
  wire [3:0] h_t = h_4b_reg ? T_4B : T_8B;

  wire seq_next = d_seq[4] && (d_seq[3:0] == seq_t_reg);
  wire seq_back = d_seq[5] || (d_seq[4] && (d_seq[3:0] < seq_t_reg));
  wire seq_whole = (d_seq[1:0] == 2'b00) && ((seq_t_reg == T_8B) || !d_seq[2]);
  wire err_next = err_valid_reg && !d_err[5] && d_err[4] && (d_err[3:0] == err_t_reg);

  // Pointer relation of the current frame, used for the barrier.
  wire frame_behind = split_below(pos_ts_reg, ptr_ts);
  wire frame_same = pos_ts_reg == ptr_ts;

  // LATE CHECK
  // A first beat is judged against the pointer in force in its own cycle. The relations of the
  // stream position to the pointer are registered at the end of that cycle, so the judgement
  // falls in the next cycle and the wide packing enables never wait for a 64-bit order. The
  // first beat is kept and announced meanwhile. A group found late there is dropped from its
  // second beat on, before any of its words is packed, and its LATE event also ends the
  // staging's wait for its first cell. The stream position may have moved at the edge before
  // a judgement, so the relation of the header in hand is registered as well and
  // split_held_reg picks between them.
  reg split_held_reg;  // the stream position moved at the last edge
  reg judge_reg;  // a first beat was kept at the last edge and is judged in this cycle
  reg held_behind_reg;
  reg held_same_reg;
  reg pos_behind_reg;
  reg pos_same_reg;
  reg [GROUP_W-1:0] ptr_group_prev_reg;

  always @(posedge clk) begin
    held_behind_reg <= split_below(h_ts, ptr_ts);
    held_same_reg <= h_ts == ptr_ts;
    pos_behind_reg <= frame_behind;
    pos_same_reg <= frame_same;
    ptr_group_prev_reg <= ptr_group;
  end

  wire late_behind = split_held_reg ? held_behind_reg : pos_behind_reg;
  wire late_same = split_held_reg ? held_same_reg : pos_same_reg;

  // LINK TIMER
  // A source port is presumed up from reset and from every activation, so the timer also
  // restarts there. It runs only while the port is a source of the active or armed pending
  // configuration, so ports left out never report a link loss. A beat reaches the timer
  // through the input register, one cycle after it was taken.
  wire timer_on = act_source || pend_source;
  wire timeout = up_reg && timer_on && !cfg_activate && !in_valid_reg && !a_valid_reg && !h_valid_reg
      && (link_timeout != {LTO_W{1'b0}}) && (idle_reg >= link_timeout - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= {LTO_W{1'b0}};
    end else if (in_valid_reg || !up_reg || !timer_on || cfg_activate) begin
      idle_reg <= {LTO_W{1'b0}};
    end else if (idle_reg != {LTO_W{1'b0}} - 1'b1) begin
      idle_reg <= idle_reg + 1'b1;
    end
  end

  // BEAT DECODE
  // While hunting any sync word starts a header. While skipping the rest of a long frame, a
  // beat must also carry this port's id, so that the next frame's header is not lost.
  wire h_good = h_sync_reg && h_port_reg;
  wire at_header = (frame_state_reg == ST_HEAD) || ((frame_state_reg == ST_HUNT) && h_sync_reg)
      || ((frame_state_reg == ST_SKIP) && h_good);
  wire head_beat = h_valid_reg && at_header;
  wire data_beat = h_valid_reg && (frame_state_reg == ST_DATA);
  wire skip_beat = h_valid_reg && (frame_state_reg == ST_SKIP) && !h_good;

  wire h_in_window = !h_far_reg;
  wire h_checked = h_good && h_source_reg && h_fmt_ok_reg && h_cblk_ok_reg;
  wire h_start = !seq_valid_reg || err_next;
  wire h_accept = head_beat && h_checked && h_in_window
      && (h_start || seq_next || (!seq_back && seq_whole));
  wire h_gap = head_beat && h_checked && h_in_window && !h_start && !seq_next && !seq_back
      && seq_whole;
  wire h_dup = head_beat && h_checked && h_in_window && !h_start && seq_back;
  wire h_resync_far = head_beat && h_checked && !h_in_window && err_next;
  wire h_silent = h_good && !h_source_reg;
  wire h_err = head_beat && !h_silent && (!h_checked || !h_in_window
      || (!h_start && !seq_next && !seq_back && !seq_whole));

  assign seq_update = h_accept || h_resync_far;
  assign err_update = h_err;

  wire [CHAN_W:0] chan_end = {cblk_reg, {CHAN_LSB{1'b0}}};
  wire last_expected = ({1'b0, chan_reg} + 1'b1 == chan_end) && (beat_reg == 3'd7);
  wire [CELL_W-1:0] cell_index = chan_reg[CELL_W-1:0];
  wire [GROUP_W-1:0] group = chan_reg[CHAN_W-1:CELL_W];
  wire group_first = data_beat && (beat_reg == 3'd0) && (cell_index == {CELL_W{1'b0}});
  wire group_late = judge_reg && (late_behind
      || (late_same && (pos_group_reg < ptr_group_prev_reg)));
  wire short_frame = data_beat && h_last_reg && !last_expected;
  wire long_frame = data_beat && !h_last_reg && last_expected;
  wire keep_beat = data_beat && !short_frame && (group_first || !drop_group_reg);

  // FRAME CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_state_reg <= ST_HUNT;
      seq_valid_reg <= 1'b0;
      seq_t_reg <= T_8B;
      err_valid_reg <= 1'b0;
      err_ts_reg <= {TS_W{1'b0}};
      err_t_reg <= T_8B;
      up_reg <= 1'b1;
      stream_reg <= 1'b0;
      pos_valid_reg <= 1'b0;
      pos_ended_reg <= 1'b0;
      pos_ts_reg <= {TS_W{1'b0}};
      pos_group_reg <= {GROUP_W{1'b0}};
      chan_reg <= {CHAN_W{1'b0}};
      beat_reg <= 3'd0;
      cblk_reg <= {CBLK_W{1'b0}};
      drop_group_reg <= 1'b0;
      judge_reg <= 1'b0;
    end else begin
      judge_reg <= group_first && keep_beat;
      if (head_beat) begin
        if (h_accept) begin
          frame_state_reg <= h_last_reg ? ST_HEAD : ST_DATA;
          chan_reg <= {CHAN_W{1'b0}};
          beat_reg <= 3'd0;
          cblk_reg <= h_cblk_reg;
          drop_group_reg <= 1'b0;
        end else if (!h_last_reg) begin
          frame_state_reg <= ST_SKIP;
        end else begin
          frame_state_reg <= (stream_reg || seq_update) ? ST_HEAD : ST_HUNT;
        end
        if (seq_update) begin
          seq_valid_reg <= 1'b1;
          seq_t_reg <= h_t;
          up_reg <= 1'b1;
          stream_reg <= 1'b1;
          pos_valid_reg <= 1'b1;
          pos_ended_reg <= !h_accept || h_last_reg;
          pos_ts_reg <= h_ts;
          pos_group_reg <= {GROUP_W{1'b0}};
        end
        err_valid_reg <= h_err;
        if (h_err) begin
          err_ts_reg <= h_ts;
          err_t_reg  <= h_t;
        end
      end else if (data_beat) begin
        if (group_first) begin
          pos_group_reg  <= group;
          drop_group_reg <= 1'b0;
        end
        beat_reg <= beat_reg + 1'b1;
        if (beat_reg == 3'd7) begin
          chan_reg <= chan_reg + 1'b1;
        end
        if (short_frame || (h_last_reg && last_expected)) begin
          frame_state_reg <= ST_HEAD;
        end else if (long_frame) begin
          frame_state_reg <= ST_SKIP;
        end
        if (h_last_reg || last_expected) begin
          pos_ended_reg <= 1'b1;
        end
      end else if (skip_beat && h_last_reg) begin
        frame_state_reg <= stream_reg ? ST_HEAD : ST_HUNT;
      end
      if (group_late) begin
        drop_group_reg <= 1'b1;
      end

      // An activation presumes the port up and restarts the sequence, so that the first header
      // after it starts the stream.
      if (cfg_activate) begin
        seq_valid_reg <= 1'b0;
        up_reg <= 1'b1;
      end

      if (timeout) begin
        up_reg <= 1'b0;
        stream_reg <= 1'b0;
        seq_valid_reg <= 1'b0;
        err_valid_reg <= 1'b0;
        frame_state_reg <= ST_HUNT;
      end
    end
  end

  // WORD PACKING
  reg [AXIS_W*3-1:0] pack_reg;
  reg wr_valid_reg;
  reg [WORD_W-1:0] wr_data_reg;
  reg [GROUP_W-1:0] wr_group_reg;
  reg [TAG_W-1:0] wr_tag_reg;
  reg [CELL_W-1:0] wr_cell_reg;
  reg wr_word_reg;

  always @(posedge clk) begin
    if (keep_beat && (beat_reg[1:0] != 2'b11)) begin
      pack_reg[beat_reg[1:0]*AXIS_W+:AXIS_W] <= h_data_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= keep_beat && (beat_reg[1:0] == 2'b11);
    end
  end

  always @(posedge clk) begin
    if (keep_beat && (beat_reg[1:0] == 2'b11)) begin
      wr_data_reg  <= {h_data_reg, pack_reg};
      wr_group_reg <= group;
      wr_tag_reg   <= pos_ts_reg[TAG_W-1:0];
      wr_cell_reg  <= cell_index;
      wr_word_reg  <= beat_reg[2];
    end
  end

  // NEXT GROUP
  // The group of a kept first beat is announced to the staging, which looks its slot up
  // before the first word is packed three beats later. The announcement comes before the
  // judgement, and the LATE event of a group found late withdraws it.
  reg nx_valid_reg;
  reg [GROUP_W-1:0] nx_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      nx_valid_reg <= 1'b0;
    end else begin
      nx_valid_reg <= group_first && keep_beat;
    end
  end

  always @(posedge clk) begin
    if (group_first && keep_beat) begin
      nx_group_reg <= group;
    end
  end

  // EVENTS
  reg  abort_reg;
  reg  late_reg;
  reg  gap_reg;
  reg  dup_reg;
  reg  hdr_err_reg;
  reg  len_err_reg;
  reg  link_down_reg;

  wire in_group = frame_state_reg == ST_DATA;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_reg <= 1'b0;
      late_reg <= 1'b0;
      gap_reg <= 1'b0;
      dup_reg <= 1'b0;
      hdr_err_reg <= 1'b0;
      len_err_reg <= 1'b0;
      link_down_reg <= 1'b0;
    end else begin
      abort_reg <= short_frame || (timeout && in_group);
      late_reg <= group_late;
      gap_reg <= h_gap;
      dup_reg <= h_dup;
      hdr_err_reg <= h_err;
      len_err_reg <= short_frame || long_frame || (head_beat && h_accept && h_last_reg);
      link_down_reg <= timeout;
    end
  end

  // START CHECKS
  // The bits are taken in phase 0 of the nack window. They compare the stream with the shadow
  // START_TS, which the control block holds from the commit request on, so they have settled
  // a window before then. The first stage follows the header being accepted, so both bits are
  // right from the cycle after the stream position moves.
  wire [TS_W-1:0] shadow_sts = cfg_shadow[`EUF_CFG_STS_LSB+:TS_W];
  wire [3:0] shadow_t = cfg_t(cfg_shadow[`EUF_CFG_FMT_BIT]);
  wire [SPLIT_W-1:0] held_start_split = split_sub(h_ts, shadow_sts);
  wire [SPLIT_W-1:0] pos_start_split = split_sub(pos_ts_reg, shadow_sts);

  // HIGH WATER
  // The furthest header accepted since the staging was last emptied. A stream that restarts
  // behind moves its position back while the staging still holds its groups from ahead, and
  // those must refuse a layout change too. A flush keeps only the frame of a live stream, whose
  // groups can still land after it.
  reg hw_valid_reg;
  reg [TS_W-1:0] hw_ts_reg;
  reg [SPLIT_W-1:0] hw_split_reg;
  wire hw_take = h_accept && (!hw_valid_reg || split_below(hw_ts_reg, h_ts));
  wire [SPLIT_W-1:0] hw_start_split = split_sub(hw_ts_reg, shadow_sts);

  always @(posedge clk) begin
    if (!rst_n) begin
      hw_valid_reg <= 1'b0;
      hw_ts_reg <= {TS_W{1'b0}};
    end else if (stg_flush) begin
      hw_valid_reg <= h_accept || (stream_reg && pos_valid_reg);
      hw_ts_reg <= h_accept ? h_ts : pos_ts_reg;
    end else if (hw_take) begin
      hw_valid_reg <= 1'b1;
      hw_ts_reg <= h_ts;
    end
  end

  always @(posedge clk) begin
    hw_split_reg <= hw_start_split;
  end

  // verilator lint_off UNUSEDSIGNAL  // only the borrow out is needed
  wire [JOIN_W-1:0] hw_join = split_join(hw_split_reg);
  // verilator lint_on UNUSEDSIGNAL
  wire hw_reached = hw_valid_reg && !hw_join[J_BORROW];

  // Both candidates are registered and the late seq_update picks between them after the
  // register, so the header decision and the part subtraction share no cycle.
  reg [SPLIT_W-1:0] held_split_reg;
  reg [SPLIT_W-1:0] pos_split_reg;
  reg start_passed_reg;
  reg start_far_reg;

  always @(posedge clk) begin
    held_split_reg <= held_start_split;
    pos_split_reg  <= pos_start_split;
  end

  wire [SPLIT_W-1:0] start_split = split_held_reg ? held_split_reg : pos_split_reg;

  // verilator lint_off UNUSEDSIGNAL  // the order is the borrow out, the sign is not needed
  wire [JOIN_W-1:0] start_join = split_join(start_split);
  // verilator lint_on UNUSEDSIGNAL
  wire start_reached = pos_valid_reg && !start_join[J_BORROW];
  wire start_beyond = !start_join[J_ZERO] || (start_join[3:0] > shadow_t);

  // The position outlives a link loss, which the layout check needs, but a port that went down
  // has no stream and so never refuses a load.
  wire start_far_next = stream_reg && start_reached && start_beyond;

  always @(posedge clk) begin
    if (!rst_n) begin
      split_held_reg <= 1'b0;
      start_passed_reg <= 1'b0;
      start_far_reg <= 1'b0;
    end else begin
      split_held_reg <= seq_update;
      start_passed_reg <= start_reached || hw_reached;
      start_far_reg <= start_far_next;
    end
  end

  // BUSY
  // The start bits follow the shadow START_TS, which can move while the clock is off, so the
  // unit keeps its clock until they have settled. A running link timer keeps it as well.
  wire start_moving = (held_split_reg != held_start_split) || (pos_split_reg != pos_start_split)
      || (split_held_reg != seq_update) || (start_passed_reg != (start_reached || hw_reached))
      || (start_far_reg != start_far_next) || (hw_split_reg != hw_start_split);

  assign busy = in_valid_reg || a_valid_reg || h_valid_reg || wr_valid_reg || nx_valid_reg
      || judge_reg || abort_reg || late_reg || gap_reg || dup_reg || hdr_err_reg || len_err_reg
      || link_down_reg || (idle_reg != {LTO_W{1'b0}}) || start_moving;

  // OBSERVATION
  // verilator lint_off UNUSEDSIGNAL
  wire [WORD_W+AXIS_W*3-1:0] obs_wide = {wr_data_reg, pack_reg};
  // verilator lint_on UNUSEDSIGNAL

  // OUTPUTS
  assign s_axis_tready = rst_n;
  assign ing_wr_valid = wr_valid_reg;
  assign ing_wr_data = wr_data_reg;
  assign ing_wr_group = wr_group_reg;
  assign ing_wr_tag = wr_tag_reg;
  assign ing_wr_cell = wr_cell_reg;
  assign ing_wr_word = wr_word_reg;
  assign ing_wr_abort = abort_reg;
  assign ing_wr_late = late_reg;
  assign ing_nx_valid = nx_valid_reg;
  assign ing_nx_group = nx_group_reg;
  // A port presumed up without a stream expects every group, so it reports q as ahead of it. The
  // group is the next one the stream expects, which the channel count reaches at the last beat
  // of a group, and a frame that has ended is no longer the pointer's frame for the stream.
  assign ing_up = up_reg;
  assign ing_behind = frame_behind || !stream_reg;
  assign ing_same = frame_same && stream_reg && !pos_ended_reg;
  assign ing_group = group;
  assign ing_start_passed = start_passed_reg;
  assign ing_start_far = start_far_reg;
  assign ev_gap = gap_reg;
  assign ev_dup = dup_reg;
  assign ev_hdr_err = hdr_err_reg;
  assign ev_len_err = len_err_reg;
  assign ev_link_down = link_down_reg;

endmodule
