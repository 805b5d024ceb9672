// Bound checker of a tracked cell flit through the ejector: ring word, release and count.
`include "euf_defs.vh"

module euf_ejc_track_chk #(
    parameter int P = 16,
    parameter int TILE = 0,
    parameter int FLIT_W = 256,
    parameter int CELL_W = 6,
    parameter int BF_MODE = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [`EUF_LF_CTRL_W+FLIT_W-1:0] ej_flit,
    input logic                             rnd_start,
    input logic [          `EUF_RND_W-1:0] rnd_num,
    input logic [           `EUF_TS_W-1:0] rnd_ts,
    input logic [        `EUF_GROUP_W-1:0] rnd_group,
    input logic [          `EUF_CFG_W-1:0] rnd_cfg,
    input logic                             rel_valid,
    input logic                             rel_ready,
    input logic [              CELL_W-1:0] rel_base,
    input logic                             rel_fmt,
    input logic [                     1:0] rel_src_code,
    input logic                             rel_egr_code,
    input logic [                   P-1:0] rel_mask,
    input logic [           `EUF_TS_W-1:0] rel_ts,
    input logic [         `EUF_CHAN_W-1:0] rel_chan,
    input logic                             rd_valid,
    input logic                             rd_ready,
    input logic [              CELL_W-1:0] rd_cell,
    input logic [                     1:0] rd_flit,
    input logic [              FLIT_W-1:0] rd_data,
    input logic                             free_valid,
    input logic [                     4:0] free_cells,
    input logic                             ev_cell_recv,
    input logic                             ev_late_cell,
    input logic                             bf_slot,
    input logic [                     3:0] bf_j
`ifdef EUF_FORMAL
    ,
    input logic                      fml_pick,
    input logic [               3:0] fml_src,
    input logic [               3:0] fml_j,
    input logic [               1:0] fml_flit,
    input logic [$clog2(FLIT_W)-1:0] fml_bit
`endif
);

  localparam int BIT_W = $clog2(FLIT_W);
  localparam int LOG2P = $clog2(P);
  localparam int LOG2X = LOG2P / 2;
  localparam int USED_W = CELL_W + 1;
  localparam int EV_STAGE = `EUF_PD_DEPTH + 1;  // cycles from the tail's write stage to its event

`ifndef EUF_FORMAL
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);
`endif

  // CONFIGURATION DECODE
  function automatic logic [2:0] src_log2(input logic [1:0] code);
    return code[1] ? 3'(LOG2P - 2) : 3'(LOG2P - code[0]);
  endfunction

  function automatic logic [2:0] egr_log2(input logic code);
    return 3'(LOG2P - code);
  endfunction

  // cells a round takes at this tile, as the interface specification gives them
  function automatic logic [USED_W-1:0] round_cells(input logic [1:0] code, input logic egr);
    if (TILE < (1 << egr_log2(egr))) begin
      return USED_W'(1) << (3'd4 + src_log2(code) - egr_log2(egr));
    end
    return '0;
  endfunction

  // TRACKED CELL
  // Source, channel j within the group, payload flit and bit are fixed for a run. The round is
  // picked at its start, and a new one can be picked once the tracked cell is freed.
  logic [3:0] trk_src;
  logic [3:0] trk_j;
  logic [1:0] trk_flit;
  logic [BIT_W-1:0] trk_bit;
  logic pick;
`ifdef EUF_FORMAL
  assign trk_src = fml_src;
  assign trk_j = fml_j;
  assign trk_flit = fml_flit;
  assign trk_bit = fml_bit;
  assign pick = fml_pick;
`else
  initial begin
    trk_src = 4'($urandom_range(P - 1));
    trk_j = 4'($urandom_range(15));
    trk_flit = 2'($urandom_range(3));
    trk_bit = BIT_W'($urandom_range(FLIT_W - 1));
  end
  always @(posedge clk) pick <= ($urandom_range(1) == 0);
`endif

  // RING MODEL
  // Rounds take their cells in start order, and blocks leave in the same order, so a count of
  // cells gives every position.
  wire [1:0] start_code = rnd_cfg[`EUF_CFG_SRC_LSB+:2];
  wire start_egr = rnd_cfg[`EUF_CFG_EGR_BIT];
  // The beamformer ejector takes S cells as block 0 for the rounds it gives a slot, whatever
  // the channel offset.
  wire [USED_W-1:0] start_cells = (BF_MODE != 0) ? (bf_slot ? (USED_W'(1) << src_log2(start_code)) : '0)
      : round_cells(start_code, start_egr);
  wire rel_fire = rel_valid && rel_ready;
  wire [4:0] rel_srcs = 5'd1 << src_log2(rel_src_code);
  logic [CELL_W-1:0] ring_head_reg;
  logic [CELL_W-1:0] next_base_reg;
  logic [7:0] held_cells_reg;  // cells released and not yet freed
  wire [7:0] held_after_free = held_cells_reg - (free_valid ? {3'd0, free_cells} : 8'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_head_reg <= '0;
      next_base_reg <= '0;
      held_cells_reg <= '0;
    end else begin
      if (rnd_start) begin
        ring_head_reg <= ring_head_reg + start_cells[CELL_W-1:0];
      end
      if (rel_fire) begin
        next_base_reg <= rel_base + CELL_W'(rel_srcs);
      end
      held_cells_reg <= held_after_free + (rel_fire ? {3'd0, rel_srcs} : 8'd0);
    end
  end

  // LINK FLITS
  wire in_valid = ej_flit[`EUF_LF_VALID] && !ej_flit[`EUF_LF_VN];
  wire in_vc = ej_flit[`EUF_LF_VC];
  wire in_head = ej_flit[`EUF_LF_HEAD];
  wire in_tail = ej_flit[`EUF_LF_TAIL];
  // Head fields and the tracked bit are read from the link in place, without a payload copy.
  wire [3:0] head_src = ({2'b00, ej_flit[`EUF_LF_DATA+`EUF_HF_SY_LSB+:`EUF_XY_W]} << LOG2X)
      | {2'b00, ej_flit[`EUF_LF_DATA+`EUF_HF_SX_LSB+:`EUF_XY_W]};
  wire [`EUF_RND_W-1:0] head_rnd = ej_flit[`EUF_LF_DATA+`EUF_HF_RND_LSB+:`EUF_RND_W];
  wire [3:0] head_j = ej_flit[`EUF_LF_DATA+`EUF_HF_J_LSB+:4];

  // TRACKED STATE
  logic armed_reg;
  logic [`EUF_RND_W-1:0] trk_rnd_reg;
  logic [`EUF_TS_W-1:0] trk_ts_reg;
  logic [`EUF_GROUP_W-1:0] trk_group_reg;
  logic trk_fmt_reg;
  logic [1:0] trk_code_reg;
  logic trk_egr_reg;
  logic [CELL_W-1:0] trk_pos_reg;  // ring cell of the tracked cell
  logic head_seen_reg;  // the tracked cell's head has arrived
  logic [1:0] vc_trk_reg;  // VC carrying the tracked cell, until its next head
  logic [1:0] vc_count_reg[0:1];  // payload flits of the cell on each VC
  logic seen_reg;  // tracked flit has arrived
  logic value_reg;
  logic [EV_STAGE:0] tail_pipe_reg;  // tracked tail from its write stage to its event
  logic counted_reg;  // its receive or late event has come
  logic recv_reg;
  logic released_reg;
  logic rel_mask_reg;  // mask bit of the tracked source in its release
  logic [7:0] ahead_reg;  // cells to be freed before the tracked one
  logic rd_hit_reg;

  wire [2:0] start_l2s = src_log2(start_code);
  wire [2:0] start_l2e = egr_log2(start_egr);
  wire [3:0] start_egr_mask = (4'd1 << start_l2e) - 4'd1;
  wire start_own = (BF_MODE != 0) ? (trk_j == bf_j)
      : ((trk_j & start_egr_mask) == (4'(TILE) & start_egr_mask));
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] start_blk = (BF_MODE != 0) ? 4'd0 : (trk_j >> start_l2e);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CELL_W-1:0] arm_pos = ring_head_reg + (CELL_W'(start_blk) << start_l2s) + CELL_W'(trk_src);
  wire arm = rnd_start && !armed_reg && pick && (tail_pipe_reg == '0) && (start_cells != '0) && start_own
      && ({1'b0, trk_src} < (5'd1 << start_l2s));

  // A beamformer copy of a round 256 rounds later, dropped while the tracked block is held, has
  // the same round bits, so there the head's timestamp tells the two apart.
  wire head_same_ts;
  if (BF_MODE != 0 && FLIT_W >= 128) begin : g_head_ts
    assign head_same_ts = (ej_flit[`EUF_LF_DATA+`EUF_HF_TS_LSB+:`EUF_TS_W] == trk_ts_reg);
  end else begin : g_head_no_ts
    assign head_same_ts = 1'b1;
  end
  wire trk_head = armed_reg && in_valid && in_head && (head_rnd == trk_rnd_reg)
      && (head_src == trk_src) && (head_j == trk_j) && head_same_ts;
  wire trk_payload = in_valid && !in_head && vc_trk_reg[in_vc];
  wire tail_now = trk_payload && in_tail;
  // The tracked block is known by its ring position, which no other block held has, so a
  // wrong timestamp or channel in its release is seen as such.
  wire [CELL_W-1:0] trk_base = trk_pos_reg - CELL_W'(trk_src);
  wire trk_release = armed_reg && !released_reg && rel_fire && (rel_base == trk_base);
  wire trk_again = armed_reg && released_reg && rel_fire && (rel_ts == trk_ts_reg)
      && (rel_chan == {trk_group_reg, trk_j});
  wire trk_freed = armed_reg && released_reg && free_valid && ({3'd0, free_cells} > ahead_reg);
  wire [1:0] trk_bank = trk_pos_reg[1:0] + trk_flit;
  wire rd_hit = armed_reg && released_reg && rel_mask_reg && rd_valid && rd_ready
      && (rd_cell == trk_pos_reg) && (rd_flit == trk_flit) && !trk_freed;

  integer v;
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
      trk_rnd_reg <= '0;
      trk_ts_reg <= '0;
      trk_group_reg <= '0;
      trk_fmt_reg <= 1'b0;
      trk_code_reg <= '0;
      trk_egr_reg <= 1'b0;
      trk_pos_reg <= '0;
      head_seen_reg <= 1'b0;
      vc_trk_reg <= '0;
      vc_count_reg[0] <= '0;
      vc_count_reg[1] <= '0;
      seen_reg <= 1'b0;
      value_reg <= 1'b0;
      tail_pipe_reg <= '0;
      counted_reg <= 1'b0;
      recv_reg <= 1'b0;
      released_reg <= 1'b0;
      rel_mask_reg <= 1'b0;
      ahead_reg <= '0;
      rd_hit_reg <= 1'b0;
    end else begin
      rd_hit_reg <= rd_hit;
      if (arm) begin
        armed_reg <= 1'b1;
        trk_rnd_reg <= rnd_num;
        trk_ts_reg <= rnd_ts;
        trk_group_reg <= rnd_group;
        trk_fmt_reg <= rnd_cfg[`EUF_CFG_FMT_BIT];
        trk_code_reg <= start_code;
        trk_egr_reg <= start_egr;
        trk_pos_reg <= arm_pos;
        head_seen_reg <= 1'b0;
        vc_trk_reg <= '0;
        seen_reg <= 1'b0;
        counted_reg <= 1'b0;
        recv_reg <= 1'b0;
        released_reg <= 1'b0;
        rel_mask_reg <= 1'b0;
      end

      // tracked cell on the link
      if (in_valid) begin
        if (in_head) begin
          vc_trk_reg[in_vc] <= trk_head;
          vc_count_reg[in_vc] <= '0;
          if (trk_head) begin
            head_seen_reg <= 1'b1;
          end
        end else begin
          vc_count_reg[in_vc] <= vc_count_reg[in_vc] + 1'b1;
          if (trk_payload && (vc_count_reg[in_vc] == trk_flit)) begin
            seen_reg <= 1'b1;
            value_reg <= ej_flit[`EUF_LF_DATA+trk_bit];
          end
        end
      end
      tail_pipe_reg <= {tail_pipe_reg[EV_STAGE-1:0], tail_now};
      if (tail_pipe_reg[EV_STAGE]) begin
        counted_reg <= 1'b1;
        recv_reg <= ev_cell_recv;
      end

      // release and free
      if (trk_release) begin
        released_reg <= 1'b1;
        rel_mask_reg <= rel_mask[trk_src];
        ahead_reg <= held_after_free + {4'd0, trk_src};
      end else if (armed_reg && released_reg && free_valid) begin
        ahead_reg <= ahead_reg - {3'd0, free_cells};
      end
      if (trk_freed) begin
        armed_reg <= 1'b0;
        vc_trk_reg <= '0;
      end
    end
  end

  // CHECKS
  wire [2:0] trk_l2s = src_log2(trk_code_reg);
  wire [2:0] trk_l2e = egr_log2(trk_egr_reg);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] trk_blk = trk_j >> trk_l2e;
  /* verilator lint_on UNUSEDSIGNAL */
  wire place_bad = (trk_release && ((rel_ts != trk_ts_reg) || (rel_chan != {trk_group_reg, trk_j})
      || (rel_fmt != trk_fmt_reg) || (rel_src_code != trk_code_reg) || (rel_egr_code != trk_egr_reg)))
      || trk_again;
  // The mask bit must match the cell's event, whichever of the two comes first. A tail still
  // on its way to the fill decision at the release is judged when its event comes.
  wire mask_at_release = counted_reg ? (rel_mask[trk_src] != recv_reg)
      : tail_pipe_reg[EV_STAGE] ? (rel_mask[trk_src] != ev_cell_recv)
      : ((tail_pipe_reg[EV_STAGE-1:0] != '0) || tail_now) ? 1'b0 : rel_mask[trk_src];
  wire mask_bad = (trk_release && mask_at_release)
      || (armed_reg && tail_pipe_reg[EV_STAGE] && released_reg && (ev_cell_recv != rel_mask_reg));
  wire count_bad = armed_reg && tail_pipe_reg[EV_STAGE] && (ev_cell_recv == ev_late_cell);
  wire word_bad = rd_hit_reg && (!seen_reg || (rd_data[trk_bit] != value_reg));
  wire base_bad = rel_fire && (rel_base != next_base_reg);

  // ENVIRONMENT
  // The tracked cell arrives once, and the sequencer frees only cells it was given.
  wire env_cell_twice = trk_head && head_seen_reg;
  wire env_free_bad = free_valid && ({3'd0, free_cells} > held_cells_reg);

`ifdef EUF_FORMAL
  // Immediate in the proofs, so that an induction of depth 1 sees them in their own cycle.
  always @(*) begin
    if (rst_n) begin
      a_env_cell_once : assert (!env_cell_twice);
      a_env_free_bound : assert (!env_free_bad);
      a_ejc_place : assert (!place_bad);
      a_ejc_mask : assert (!mask_bad);
      a_ejc_counted : assert (!count_bad);
      a_ejc_ring_word : assert (!word_bad);
      a_ejc_rel_contiguous : assert (!base_bad);
      c_ejc_word_read : cover (rd_hit_reg && seen_reg);
    end
  end
`else
  a_env_cell_once :
  assert property (@(posedge clk) disable iff (chk_off) !env_cell_twice);
  a_env_free_bound :
  assert property (@(posedge clk) disable iff (chk_off) !env_free_bad);
  a_ejc_place :
  assert property (@(posedge clk) disable iff (chk_off) !place_bad);
  a_ejc_mask :
  assert property (@(posedge clk) disable iff (chk_off) !mask_bad);
  a_ejc_counted :
  assert property (@(posedge clk) disable iff (chk_off) !count_bad);
  a_ejc_ring_word :
  assert property (@(posedge clk) disable iff (chk_off) !word_bad);
  a_ejc_rel_contiguous :
  assert property (@(posedge clk) disable iff (chk_off) !base_bad);
`endif

endmodule

`ifndef EUF_FORMAL
bind euf_ejc euf_ejc_track_chk #(
    .P(P),
    .TILE(TILE),
    .FLIT_W(FLIT_W),
    .CELL_W(CELL_W),
    .BF_MODE(BF_MODE)
) u_ejc_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ej_flit(ej_flit),
    .rnd_start(rnd_start),
    .rnd_num(rnd_num),
    .rnd_ts(rnd_ts),
    .rnd_group(rnd_group),
    .rnd_cfg(rnd_cfg),
    .rel_valid(rel_valid),
    .rel_ready(rel_ready),
    .rel_base(rel_base),
    .rel_fmt(rel_fmt),
    .rel_src_code(rel_src_code),
    .rel_egr_code(rel_egr_code),
    .rel_mask(rel_mask),
    .rel_ts(rel_ts),
    .rel_chan(rel_chan),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_cell(rd_cell),
    .rd_flit(rd_flit),
    .rd_data(rd_data),
    .free_valid(free_valid),
    .free_cells(free_cells),
    .ev_cell_recv(ev_cell_recv_reg),
    .ev_late_cell(ev_late_cell_reg),
    .bf_slot(bf_slot),
    .bf_j(bf_j)
);
`endif
