// Bound checker of a tracked ring word through the sequencer, and of the ejector's side of it.
`include "euf_defs.vh"

module euf_seq_track_chk #(
    parameter int P = 16,
    parameter int FLIT_W = 256,
    parameter int CELL_W = 6,
    parameter int EG_W = 256,
    parameter int GAIN_W = `EUF_RT_GAIN_W,
    parameter int BF_MODE = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rel_valid,
    input logic                   rel_ready,
    input logic [     CELL_W-1:0] rel_base,
    input logic                   rel_fmt,
    input logic [            1:0] rel_src_code,
    input logic                   rel_egr_code,
    input logic [          P-1:0] rel_mask,
    input logic [  `EUF_TS_W-1:0] rel_ts,
    input logic [`EUF_CHAN_W-1:0] rel_chan,
    input logic                   rel_rq,
    input logic                   rel_zero,
    input logic                   dec_valid,
    input logic                   dec_flag,
    input logic [     GAIN_W-1:0] dec_gain,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [     CELL_W-1:0] rd_cell,
    input logic [            1:0] rd_flit,
    input logic [     FLIT_W-1:0] rd_data,
    input logic                   free_valid,
    input logic [            4:0] free_cells,
    input logic                   eg_valid,
    input logic                   eg_ready,
    input logic [       EG_W-1:0] eg_data,
    input logic [     GAIN_W-1:0] eg_gain,
    input logic                   eg_last,
    input logic                   eg_rq,
    input logic                   eg_zero
`ifdef EUF_FORMAL
    ,
    input logic                      fml_pick,
    input logic [               3:0] fml_src,
    input logic [               1:0] fml_flit,
    input logic [$clog2(FLIT_W)-1:0] fml_bit
`endif
);

  localparam int BEAT_W = FLIT_W / 2;
  localparam int BIT_W = $clog2(FLIT_W);
  localparam int LOG2P = $clog2(P);
  localparam int BLK_BEAT_W = 9;

`ifndef EUF_FORMAL
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);
`endif

  function automatic logic [4:0] srcs_of(input logic [1:0] code);
    logic [2:0] l2s;
    l2s = code[1] ? 3'(LOG2P - 2) : 3'(LOG2P - code[0]);
    return 5'd1 << l2s;
  endfunction

  // TRACKED POSITION
  // The source, flit and bit of the tracked word are fixed for a run, and the block is picked
  // at its release. A new block can be picked once the tracked one has left.
  logic [3:0] trk_src;
  logic [1:0] trk_flit;
  logic [BIT_W-1:0] trk_bit;
  logic pick;
`ifdef EUF_FORMAL
  assign trk_src = fml_src;
  assign trk_flit = fml_flit;
  assign trk_bit = fml_bit;
  assign pick = fml_pick;
`else
  initial begin
    trk_src = 4'($urandom_range(P - 1));
    trk_flit = 2'($urandom_range(3));
    trk_bit = BIT_W'($urandom_range(FLIT_W - 1));
  end
  always @(posedge clk) pick <= ($urandom_range(3) == 0);
`endif

  // RELEASES
  wire rel_take = rel_valid && rel_ready;
  wire [4:0] rel_srcs = srcs_of(rel_src_code);
  logic [CELL_W-1:0] next_base_reg;
  logic [2:0] taken_reg;  // blocks taken, modulo 8
  logic [2:0] decided_reg;  // decisions received, modulo 8
  logic [7:0] held_cells_reg;  // cells of blocks taken and not yet freed

  // EGRESS PARSE
  wire out_fire = eg_valid && eg_ready;
  logic out_in_block_reg;
  logic [BLK_BEAT_W-1:0] out_beat_reg;
  logic [2:0] headers_reg;  // headers sent, modulo 8
  wire out_header = out_fire && !out_in_block_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_base_reg <= '0;
      taken_reg <= '0;
      decided_reg <= '0;
      held_cells_reg <= '0;
      out_in_block_reg <= 1'b0;
      out_beat_reg <= '0;
      headers_reg <= '0;
    end else begin
      if (rel_take) begin
        next_base_reg <= rel_base + CELL_W'(rel_srcs);
        taken_reg <= taken_reg + 1'b1;
      end
      if (dec_valid) begin
        decided_reg <= decided_reg + 1'b1;
      end
      held_cells_reg <= held_cells_reg + (rel_take ? {3'd0, rel_srcs} : 8'd0)
          - (free_valid ? {3'd0, free_cells} : 8'd0);
      if (out_fire) begin
        if (!out_in_block_reg) begin
          headers_reg <= headers_reg + 1'b1;
        end
        if (eg_last) begin
          out_in_block_reg <= 1'b0;
          out_beat_reg <= '0;
        end else begin
          out_in_block_reg <= 1'b1;
          out_beat_reg <= out_beat_reg + 1'b1;
        end
      end
    end
  end

  // TRACKED BLOCK
  logic armed_reg;
  logic [2:0] trk_order_reg;
  logic [CELL_W-1:0] trk_cell_reg;
  logic trk_fmt_reg;
  logic [1:0] trk_code_reg;
  logic trk_egr_reg;
  logic [P-1:0] trk_mask_reg;
  logic [`EUF_TS_W-1:0] trk_ts_reg;
  logic [`EUF_CHAN_W-1:0] trk_chan_reg;
  logic trk_rq_reg;
  logic trk_zero_reg;
  logic trk_decided_reg;
  logic trk_flag_reg;
  logic [`EUF_RT_GAIN_W-1:0] trk_gain_reg;
  logic blk_open_reg;  // header of the tracked block sent, its last beat not yet
  logic rd_hit_reg;  // tracked word read in the last cycle
  logic got_reg;  // tracked word returned by the bank
  logic value_reg;

  wire arm = rel_take && !armed_reg && pick && ({1'b0, trk_src} < rel_srcs);
  wire trk_present = trk_mask_reg[trk_src];
  wire [4:0] trk_srcs = srcs_of(trk_code_reg);
  wire rd_go = rd_valid && rd_ready;
  wire rd_hit = armed_reg && rd_go && (rd_cell == trk_cell_reg) && (rd_flit == trk_flit);
  wire trk_header = armed_reg && out_header && (headers_reg == trk_order_reg);
  wire trk_done = blk_open_reg && out_fire && eg_last;
  wire trk_decision = armed_reg && !trk_decided_reg && dec_valid && (decided_reg == trk_order_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
      trk_order_reg <= '0;
      trk_cell_reg <= '0;
      trk_fmt_reg <= 1'b0;
      trk_code_reg <= '0;
      trk_egr_reg <= 1'b0;
      trk_mask_reg <= '0;
      trk_ts_reg <= '0;
      trk_chan_reg <= '0;
      trk_rq_reg <= 1'b0;
      trk_zero_reg <= 1'b0;
      trk_decided_reg <= 1'b0;
      trk_flag_reg <= 1'b0;
      trk_gain_reg <= '0;
      blk_open_reg <= 1'b0;
      rd_hit_reg <= 1'b0;
      got_reg <= 1'b0;
      value_reg <= 1'b0;
    end else begin
      rd_hit_reg <= rd_hit;
      if (arm) begin
        armed_reg <= 1'b1;
        trk_order_reg <= taken_reg;
        trk_cell_reg <= rel_base + CELL_W'(trk_src);
        trk_fmt_reg <= rel_fmt;
        trk_code_reg <= rel_src_code;
        trk_egr_reg <= rel_egr_code;
        trk_mask_reg <= rel_mask;
        trk_ts_reg <= rel_ts;
        trk_chan_reg <= rel_chan;
        trk_rq_reg <= rel_rq && (rel_fmt == `EUF_FMT_8B);
        trk_zero_reg <= rel_zero;
        trk_decided_reg <= 1'b0;
        got_reg <= 1'b0;
      end
      // The beamformer sequencer decides a block in the cycle it takes it.
      if (arm && dec_valid && (decided_reg == taken_reg)) begin
        trk_decided_reg <= 1'b1;
        trk_flag_reg <= dec_flag;
        trk_gain_reg <= dec_gain;
      end
      if (trk_decision) begin
        trk_decided_reg <= 1'b1;
        trk_flag_reg <= dec_flag;
        trk_gain_reg <= dec_gain;
      end
      if (rd_hit_reg && !got_reg && !arm) begin
        got_reg <= 1'b1;
        value_reg <= rd_data[trk_bit];
      end
      if (trk_header) begin
        blk_open_reg <= 1'b1;
      end else if (trk_done) begin
        blk_open_reg <= 1'b0;
        armed_reg <= 1'b0;
      end
    end
  end

  // PLACE ON THE STREAM
  // 8+8 sends a flit as two beats, low half first, at time = flit; 4+4 sends the low half at
  // time 2 x flit and the high half at the next time; rq sends the whole flit at time = flit.
  wire half = (trk_bit >= BIT_W'(BEAT_W));
  wire [BIT_W-1:0] beat_bit = half ? trk_bit - BIT_W'(BEAT_W) : trk_bit;
  logic [BLK_BEAT_W-1:0] srcs9;
  logic [BLK_BEAT_W-1:0] time_index;
  logic [BLK_BEAT_W-1:0] target;
  logic [BLK_BEAT_W-1:0] last_beat;
  always @(*) begin
    srcs9 = {4'd0, trk_srcs};
    if (trk_rq_reg) begin
      time_index = {7'd0, trk_flit};
      target = 9'd1 + time_index * srcs9 + {5'd0, trk_src};
    end else if (trk_fmt_reg) begin
      time_index = {6'd0, trk_flit, half};
      target = 9'd1 + time_index * srcs9 + {5'd0, trk_src};
    end else begin
      time_index = {7'd0, trk_flit};
      target = 9'd1 + ((time_index * srcs9) << 1) + {4'd0, trk_src, 1'b0} + {8'd0, half};
    end
    last_beat = trk_rq_reg ? srcs9 << 2 : srcs9 << 3;
  end
  wire trk_beat = blk_open_reg && out_fire && (out_beat_reg == target);

  logic [EG_W-1:0] expected_header;
  always @(*) begin
    expected_header = '0;
    expected_header[`EUF_EH_TS_LSB+:`EUF_TS_W] = trk_ts_reg;
    expected_header[`EUF_EH_CHAN_LSB+:`EUF_CHAN_W] = trk_chan_reg;
    expected_header[`EUF_EH_MASK_LSB+:P] = trk_mask_reg;
    expected_header[`EUF_EH_FMT_BIT] = trk_fmt_reg | trk_rq_reg;
    expected_header[`EUF_EH_SRC_LSB+:2] = trk_code_reg;
    expected_header[`EUF_EH_EGR_BIT] = trk_egr_reg;
    expected_header[`EUF_EH_FLAG_BIT] = trk_flag_reg;
    expected_header[`EUF_EH_RQ_BIT] = trk_rq_reg;
    expected_header[`EUF_EH_BF_BIT] = (BF_MODE != 0);
    expected_header[`EUF_EH_SYNC_LSB+:16] = `EUF_EH_SYNC;
  end

  // The header leaves only after the block's decision, and the data beats carry its mode.
  wire [BIT_W-1:0] place_bit = trk_rq_reg ? trk_bit : beat_bit;
  wire header_bad = trk_header && (!trk_decided_reg || eg_data != expected_header || eg_rq || eg_zero);
  wire read_missing = trk_beat && trk_present && !got_reg;
  wire value_bad = trk_beat && (eg_data[place_bit] != (trk_present && value_reg));
  wire mode_bad = blk_open_reg && out_fire && ((eg_rq != trk_rq_reg)
      || (eg_zero != (trk_flag_reg && trk_zero_reg)) || (trk_rq_reg && eg_gain != trk_gain_reg));
  wire free_bad = free_valid && ({3'd0, free_cells} > held_cells_reg);
  wire length_bad = blk_open_reg && out_fire && (eg_last != (out_beat_reg == last_beat));

  // ENVIRONMENT FROM THE EJECTOR
  // Blocks leave the ring in allocation order, so each base follows the previous block. The
  // tracked word is not written between its release and its free.
  wire env_base_bad = rel_take && (rel_base != next_base_reg);
  wire env_word_bad = rd_hit_reg && got_reg && (rd_data[trk_bit] != value_reg);

`ifdef EUF_FORMAL
  // Immediate in the proofs, so that an induction of depth 1 sees them in their own cycle.
  always @(*) begin
    if (rst_n) begin
      a_env_rel_contiguous : assert (!env_base_bad);
      a_env_ring_word_kept : assert (!env_word_bad);
      a_seq_header : assert (!header_bad);
      a_seq_read_first : assert (!read_missing);
      a_seq_place : assert (!value_bad);
      a_seq_mode : assert (!mode_bad);
      a_seq_length : assert (!length_bad);
      a_seq_free_bound : assert (!free_bad);
      c_seq_place : cover (trk_beat && trk_present);
    end
  end
`else
  a_env_rel_contiguous :
  assert property (@(posedge clk) disable iff (chk_off) !env_base_bad);
  a_env_ring_word_kept :
  assert property (@(posedge clk) disable iff (chk_off) !env_word_bad);
  a_seq_header :
  assert property (@(posedge clk) disable iff (chk_off) !header_bad);
  a_seq_read_first :
  assert property (@(posedge clk) disable iff (chk_off) !read_missing);
  a_seq_place :
  assert property (@(posedge clk) disable iff (chk_off) !value_bad);
  a_seq_mode :
  assert property (@(posedge clk) disable iff (chk_off) !mode_bad);
  a_seq_length :
  assert property (@(posedge clk) disable iff (chk_off) !length_bad);
  a_seq_free_bound :
  assert property (@(posedge clk) disable iff (chk_off) !free_bad);
`endif

endmodule

`ifndef EUF_FORMAL
bind euf_seq euf_seq_track_chk #(
    .P(P),
    .FLIT_W(FLIT_W),
    .CELL_W(CELL_W),
    .EG_W(EG_W),
    .BF_MODE(BF_MODE)
) u_seq_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rel_valid(rel_valid),
    .rel_ready(rel_ready),
    .rel_base(rel_base),
    .rel_fmt(rel_fmt),
    .rel_src_code(rel_src_code),
    .rel_egr_code(rel_egr_code),
    .rel_mask(rel_mask),
    .rel_ts(rel_ts),
    .rel_chan(rel_chan),
    .rel_rq(rel_rq),
    .rel_zero(rel_zero),
    .dec_valid(dec_take),
    .dec_flag(dec_take_flag),
    .dec_gain(dec_take_gain),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_cell(rd_cell),
    .rd_flit(rd_flit),
    .rd_data(rd_data),
    .free_valid(free_valid),
    .free_cells(free_cells),
    .eg_valid(eg_valid),
    .eg_ready(skid_ready),
    .eg_data(eg_data),
    .eg_last(eg_last),
    .eg_rq(eg_rq),
    .eg_zero(eg_zero),
    .eg_gain(eg_gain)
);
`endif
