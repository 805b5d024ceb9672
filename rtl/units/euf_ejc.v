// Reorder buffer: a ring of cells, the round table and in-order block release.
`include "euf_defs.vh"

module euf_ejc #(
    parameter P = 16,
    parameter TILE = 0,
    parameter FLIT_W = 256,
    parameter CELL_W = 6,  // ring of 64 cells
    parameter BF_MODE = 0  // 1 for the beamformer ejector at BF_TILE
) (
    input wire clk,
    input wire rst_n,

    // router local output, VN0 only
    input  wire [`EUF_LF_CTRL_W+FLIT_W-1:0] ej_flit,
    output wire [                      1:0] ej_credit,

    // round and configuration from the mode unit
    input wire                    rnd_start,
    input wire [  `EUF_RND_W-1:0] rnd_num,
    input wire [   `EUF_TS_W-1:0] rnd_ts,
    input wire [`EUF_GROUP_W-1:0] rnd_group,
    input wire [  `EUF_CFG_W-1:0] rnd_cfg,
    input wire                    rnd_close,
    input wire [  `EUF_RND_W-1:0] rnd_close_num,
    input wire [  `EUF_CFG_W-1:0] act_cfg,
    input wire [  `EUF_CFG_W-1:0] pend_cfg,
    input wire                    pend_armed,
    /* verilator lint_off UNUSEDSIGNAL */  // read in the beamformer mode only
    input wire                    bf_sel,
    input wire [             3:0] bf_j,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire busy_ntf,
    output wire busy,

    // released blocks to the sequencer
    output wire                   rel_valid,
    input  wire                   rel_ready,
    output wire [     CELL_W-1:0] rel_base,
    output wire                   rel_fmt,
    output wire [            1:0] rel_src_code,
    output wire                   rel_egr_code,
    output wire [          P-1:0] rel_mask,
    output wire [  `EUF_TS_W-1:0] rel_ts,
    output wire [`EUF_CHAN_W-1:0] rel_chan,
    output wire [            3:0] rel_idx,
    output wire [            2:0] rel_blk,
    output wire                   rel_rq,
    output wire                   rel_detect,
    output wire                   rel_zero,

    // bank reads and cell frees from the sequencer
    input  wire              rd_valid,
    output wire              rd_ready,
    input  wire [CELL_W-1:0] rd_cell,
    input  wire [       1:0] rd_flit,
    output wire [FLIT_W-1:0] rd_data,
    input  wire              free_valid,
    input  wire [       4:0] free_cells,

    // power detector taps
    output wire              pd_valid,
    output wire              pd_vc,
    output wire              pd_first,
    output wire              pd_fmt,
    output wire [FLIT_W-1:0] pd_data,
    output wire              pd_done,
    output wire              pd_keep,
    output wire              pd_done_vc,
    output wire [       3:0] pd_idx,
    output wire [       2:0] pd_blk,
    output wire              pd_alloc,
    output wire [       3:0] pd_alloc_idx,

    // events and observation
    output wire        ev_cell_recv,
    output wire        ev_late_cell,
    output wire [ 4:0] masked_inc,
    output wire        bf_slot,
    output wire        bf_drop,
    output wire        obs_tail,
    output wire [15:0] obs_tag
);

  localparam LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam RING_CELLS = 1 << CELL_W;
  localparam USED_W = CELL_W + 1;
  localparam ROUNDS = 16;
  localparam RIDX_W = 4;
  localparam BLK_W = 3;  // up to eight blocks per round at P = 4
  localparam DRAIN_W = 16;
  localparam VCS = 2;
  localparam PD_DEPTH = `EUF_PD_DEPTH;
  localparam LOG2P = $clog2(P);
  localparam LOG2X = LOG2P / 2;
  localparam [3:0] TILE_ID = TILE;
  localparam [2:0] LOG2P_C = LOG2P[2:0];
  localparam [USED_W-1:0] RING_CELLS_C = RING_CELLS;
  localparam [0:0] IS_BF = (BF_MODE != 0);

  // CONFIGURATION DECODE
  // Source code 3 is not defined and decodes like code 2.
  function [2:0] src_log2;
    input [1:0] code;
    begin
      if (code[1]) begin
        src_log2 = LOG2P_C - 3'd2;
      end else begin
        src_log2 = LOG2P_C - {2'b0, code[0]};
      end
    end
  endfunction

  function [2:0] egr_log2;
    input code;
    begin
      egr_log2 = LOG2P_C - {2'b0, code};
    end
  endfunction

  // Cells a round takes at this tile: (16 / E) blocks of S cells, or none off the egress set.
  /* verilator lint_off UNUSEDSIGNAL */  // reads two fields of the configuration word
  function [USED_W-1:0] round_need;
    input [`EUF_CFG_W-1:0] cfg;
    reg [2:0] l2s;
    reg [2:0] l2e;
    begin
      l2s = src_log2(cfg[`EUF_CFG_SRC_LSB+:2]);
      l2e = egr_log2(cfg[`EUF_CFG_EGR_BIT]);
      if ({1'b0, TILE_ID} < (5'd1 << l2e)) begin
        round_need = {{(USED_W - 1) {1'b0}}, 1'b1} << (3'd4 + l2s - l2e);
      end else begin
        round_need = {USED_W{1'b0}};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [BLK_W-1:0] last_block;
    input [2:0] l2e;
    begin
      last_block = ~({BLK_W{1'b1}} << (3'd4 - l2e));
    end
  endfunction

  function [4:0] count_ones;
    input [P-1:0] bits;
    integer i;
    begin
      count_ones = 5'd0;
      for (i = 0; i < P; i = i + 1) begin
        count_ones = count_ones + {4'd0, bits[i]};
      end
    end
  endfunction

  // STATE
  reg [CELL_W-1:0] ring_head_reg;
  reg [USED_W-1:0] used_reg;
  reg [RIDX_W-1:0] last_idx_reg;
  reg [RING_CELLS-1:0] cell_full_reg;
  reg [BLK_W-1:0] rel_blk_reg;

  // round table, indexed by the low round bits
  reg [ROUNDS-1:0] tbl_valid_reg;
  reg [ROUNDS-1:0] tbl_closed_reg;
  reg [DRAIN_W-1:0] tbl_drain_reg[0:ROUNDS-1];
  reg [`EUF_RND_W-1:0] tbl_rnd_reg[0:ROUNDS-1];
  reg [CELL_W-1:0] tbl_base_reg[0:ROUNDS-1];
  reg [ROUNDS-1:0] tbl_fmt_reg;
  reg [1:0] tbl_src_reg[0:ROUNDS-1];
  reg [ROUNDS-1:0] tbl_egr_reg;
  reg [ROUNDS-1:0] tbl_rq_reg;
  reg [ROUNDS-1:0] tbl_detect_reg;
  reg [ROUNDS-1:0] tbl_zero_reg;
  reg [`EUF_TS_W-1:0] tbl_ts_reg[0:ROUNDS-1];
  reg [`EUF_GROUP_W-1:0] tbl_group_reg[0:ROUNDS-1];

  // cell under ejection, per VC
  reg [VCS-1:0] vc_open_reg;
  reg [VCS-1:0] vc_live_reg;
  reg [VCS-1:0] vc_detect_reg;
  reg [VCS-1:0] vc_fmt_reg;
  reg [RIDX_W-1:0] vc_idx_reg[0:VCS-1];
  reg [BLK_W-1:0] vc_blk_reg[0:VCS-1];
  reg [CELL_W-1:0] vc_cell_reg[0:VCS-1];
  reg [1:0] vc_flit_reg[0:VCS-1];
  reg [15:0] vc_tag_reg[0:VCS-1];

  // payload write stage
  reg w1_valid_reg;
  reg w1_vc_reg;
  reg w1_tail_reg;
  reg w1_first_reg;
  reg [1:0] w1_bank_reg;
  reg [CELL_W-1:0] w1_cell_reg;
  reg [FLIT_W-1:0] w1_data_reg;

  // tails on their way to the fill decision, one stage a cycle
  reg [PD_DEPTH-1:0] tail_valid_reg;
  reg [PD_DEPTH-1:0] tail_live_reg;
  reg [PD_DEPTH-1:0] tail_vc_reg;
  reg [CELL_W-1:0] tail_cell_reg[0:PD_DEPTH-1];
  reg [RIDX_W-1:0] tail_idx_reg[0:PD_DEPTH-1];
  reg [BLK_W-1:0] tail_blk_reg[0:PD_DEPTH-1];

  // pulses
  reg [VCS-1:0] ej_credit_reg;
  reg ev_cell_recv_reg;
  reg ev_late_cell_reg;
  reg [4:0] masked_inc_reg;

  // INCOMING FLIT
  wire in_valid = ej_flit[`EUF_LF_VALID] & ~ej_flit[`EUF_LF_VN];
  wire in_vc = ej_flit[`EUF_LF_VC];
  wire in_head = ej_flit[`EUF_LF_HEAD];
  wire in_tail = ej_flit[`EUF_LF_TAIL];
  wire [FLIT_W-1:0] in_data = ej_flit[LNK_W-1:`EUF_LF_DATA];

  wire [`EUF_XY_W-1:0] head_sx = in_data[`EUF_HF_SX_LSB+:`EUF_XY_W];
  wire [`EUF_XY_W-1:0] head_sy = in_data[`EUF_HF_SY_LSB+:`EUF_XY_W];
  wire [`EUF_RND_W-1:0] head_rnd = in_data[`EUF_HF_RND_LSB+:`EUF_RND_W];
  wire [3:0] head_j = in_data[`EUF_HF_J_LSB+:4];
  wire [3:0] head_src = ({2'b0, head_sy} << LOG2X) | {2'b0, head_sx};
  wire [RIDX_W-1:0] head_idx = head_rnd[RIDX_W-1:0];

  // OLDEST ROUND
  wire order_valid;
  wire [RIDX_W-1:0] order_idx;
  wire order_pop;
  wire alloc;

  // next block of the oldest round
  wire [2:0] old_l2s = src_log2(tbl_src_reg[order_idx]);
  wire [2:0] old_l2e = egr_log2(tbl_egr_reg[order_idx]);
  wire [BLK_W-1:0] old_last_blk = IS_BF ? {BLK_W{1'b0}} : last_block(old_l2e);
  wire [CELL_W-1:0] block_base = tbl_base_reg[order_idx] + ({{(CELL_W - BLK_W) {1'b0}}, rel_blk_reg} << old_l2s);
  wire [P-1:0] src_mask = ~({P{1'b1}} << (5'd1 << old_l2s));

  // HEAD BLOCK
  // The block to release sits in registers, loaded the cycle after the order head or the block
  // index moves, and its fill bits one cycle later. The release decision then reads flops only.
  // Blocks leave at most every third cycle, well inside the 33 beats of the shortest block.
  reg hd_valid_reg;  // index, base, mask and last flag loaded
  reg hd_ready_reg;  // fill bits loaded as well
  reg [RIDX_W-1:0] hd_idx_reg;
  reg [CELL_W-1:0] hd_base_reg;
  reg [P-1:0] hd_mask_reg;
  reg [4:0] hd_srcs_reg;
  reg hd_last_reg;
  reg [P-1:0] hd_fill_reg;

  // drain bound passed, per round
  reg [ROUNDS-1:0] tbl_expired;
  integer e;
  always @* begin
    for (e = 0; e < ROUNDS; e = e + 1) begin
      tbl_expired[e] = tbl_closed_reg[e] & (tbl_drain_reg[e] == {DRAIN_W{1'b0}});
    end
  end

  wire [P-1:0] block_present = hd_fill_reg & hd_mask_reg;
  wire block_complete = (block_present == hd_mask_reg);
  wire block_expired = tbl_expired[hd_idx_reg];

  assign rel_valid = hd_ready_reg & (block_complete | block_expired);
  wire release_fire = rel_valid & rel_ready;
  wire release_last = hd_last_reg;
  assign order_pop = release_fire & release_last;

  wire [2*RING_CELLS-1:0] clear_wide = {{(2 * RING_CELLS - P) {1'b0}}, hd_mask_reg} << hd_base_reg;
  wire [RING_CELLS-1:0] release_clear = clear_wide[RING_CELLS-1:0] | clear_wide[2*RING_CELLS-1:RING_CELLS];

  wire [3:0] rel_j;

  assign rel_base = hd_base_reg;
  assign rel_fmt = tbl_fmt_reg[hd_idx_reg];
  assign rel_src_code = tbl_src_reg[hd_idx_reg];
  assign rel_egr_code = tbl_egr_reg[hd_idx_reg];
  assign rel_mask = block_present;
  assign rel_ts = tbl_ts_reg[hd_idx_reg];
  assign rel_chan = {tbl_group_reg[hd_idx_reg], rel_j};
  assign rel_idx = hd_idx_reg;
  assign rel_blk = rel_blk_reg;
  assign rel_rq = IS_BF ? 1'b0 : tbl_rq_reg[hd_idx_reg];
  assign rel_detect = IS_BF ? 1'b0 : tbl_detect_reg[hd_idx_reg];
  assign rel_zero = IS_BF ? 1'b0 : tbl_zero_reg[hd_idx_reg];

  // HEAD LOOKUP
  wire [2:0] head_l2s = src_log2(tbl_src_reg[head_idx]);
  wire [2:0] head_l2e = egr_log2(tbl_egr_reg[head_idx]);
  wire [3:0] head_egr_mask = (4'd1 << head_l2e) - 4'd1;
  /* verilator lint_off UNUSEDSIGNAL */  // the top bit is zero for every egress count
  wire [3:0] head_blk_wide = head_j >> head_l2e;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BLK_W-1:0] head_blk = IS_BF ? {BLK_W{1'b0}} : head_blk_wide[BLK_W-1:0];
  wire [ROUNDS-1:0] tbl_accept;
  wire head_match = tbl_valid_reg[head_idx] & tbl_accept[head_idx] & (tbl_rnd_reg[head_idx] == head_rnd);
  wire head_own = IS_BF | ((head_j & head_egr_mask) == (TILE_ID & head_egr_mask));
  wire head_src_ok = ({1'b0, head_src} < (5'd1 << head_l2s));
  wire head_oldest = order_valid & (order_idx == head_idx);
  wire head_released = head_oldest & (head_blk < rel_blk_reg);
  wire head_kill = release_fire & head_oldest & (head_blk == rel_blk_reg);
  wire head_live = head_match & head_own & head_src_ok & ~head_released & ~head_kill;
  wire [CELL_W-1:0] head_cell = tbl_base_reg[head_idx] + ({{(CELL_W - BLK_W) {1'b0}}, head_blk} << head_l2s) + {{(CELL_W - 4) {1'b0}}, head_src};

  // A release drops the cell that a VC is still filling for that block, and a tail of that block
  // still on its way to the fill decision.
  wire [VCS-1:0] vc_kill;
  wire [PD_DEPTH-1:0] tail_kill;
  genvar k;
  generate
    for (k = 0; k < VCS; k = k + 1) begin : g_kill
      assign vc_kill[k] = release_fire & (vc_idx_reg[k] == hd_idx_reg) & (vc_blk_reg[k] == rel_blk_reg);
    end
    for (k = 0; k < PD_DEPTH; k = k + 1) begin : g_tail_kill
      assign tail_kill[k] = release_fire & (tail_idx_reg[k] == hd_idx_reg) & (tail_blk_reg[k] == rel_blk_reg);
    end
  endgenerate

  // ROUND START
  // The beamformer ejector takes one block of S cells for a round with a selected channel, and
  // only when the ring has room and the round's entry is free. Otherwise the round is dropped.
  wire [2:0] start_l2s = src_log2(rnd_cfg[`EUF_CFG_SRC_LSB+:2]);
  wire [USED_W-1:0] bf_need = {{(USED_W - 1) {1'b0}}, bf_sel} << start_l2s;
  wire [USED_W-1:0] start_need = IS_BF ? bf_need : round_need(rnd_cfg);
  wire [RIDX_W-1:0] start_idx = rnd_num[RIDX_W-1:0];
  wire [USED_W-1:0] free_now = RING_CELLS_C - used_reg;
  assign alloc = rnd_start & (start_need != {USED_W{1'b0}}) & (free_now >= start_need) & ~tbl_valid_reg[start_idx];
  assign bf_slot = IS_BF & alloc;
  assign bf_drop = IS_BF & rnd_start & bf_sel & ~alloc;

  wire [RIDX_W-1:0] close_idx = rnd_close_num[RIDX_W-1:0];
  // A close for an entry already closed is a later round with the same number, whose cells this
  // tile does not hold, so it must not restart the drain timer.
  wire close_hit = rnd_close & tbl_valid_reg[close_idx] & ~tbl_closed_reg[close_idx]
      & (tbl_rnd_reg[close_idx] == rnd_close_num);

  // The order queue has an entry per valid table entry and cannot overflow, so its room and
  // count are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire order_room;
  wire [RIDX_W:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  euf_fifo #(
      .WIDTH(RIDX_W),
      .DEPTH(ROUNDS)
  ) u_order (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(alloc),
      .wr_ready(order_room),
      .wr_data (start_idx),
      .rd_valid(order_valid),
      .rd_ready(order_pop),
      .rd_data (order_idx),
      .count   (order_count)
  );

  // ROOM FOR THE NEXT ROUND
  wire [USED_W-1:0] need_act = round_need(act_cfg);
  wire [USED_W-1:0] need_pend = pend_armed ? round_need(pend_cfg) : {USED_W{1'b0}};
  wire [USED_W-1:0] need_next = (need_pend > need_act) ? need_pend : need_act;
  wire [USED_W-1:0] used_after = used_reg + (alloc ? start_need : {USED_W{1'b0}});
  wire [USED_W-1:0] free_after = RING_CELLS_C - used_after;
  wire [RIDX_W-1:0] next_idx = (rnd_start ? start_idx : last_idx_reg) + 1'b1;
  wire table_clash = tbl_valid_reg[next_idx];
  assign busy_ntf = ~IS_BF & (need_next != {USED_W{1'b0}}) & ((free_after < need_next) | table_clash);

  // RING AND ROUND TABLE
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_head_reg  <= {CELL_W{1'b0}};
      used_reg       <= {USED_W{1'b0}};
      last_idx_reg   <= {RIDX_W{1'b1}};
      rel_blk_reg    <= {BLK_W{1'b0}};
      tbl_valid_reg  <= {ROUNDS{1'b0}};
      tbl_closed_reg <= {ROUNDS{1'b0}};
      for (r = 0; r < ROUNDS; r = r + 1) begin
        tbl_drain_reg[r] <= {DRAIN_W{1'b0}};
      end
    end else begin
      if (rnd_start) begin
        last_idx_reg <= start_idx;
      end
      if (alloc) begin
        ring_head_reg <= ring_head_reg + start_need[CELL_W-1:0];
      end
      used_reg <= used_after - (free_valid ? {{(USED_W - 5) {1'b0}}, free_cells} : {USED_W{1'b0}});

      if (release_fire) begin
        rel_blk_reg <= release_last ? {BLK_W{1'b0}} : rel_blk_reg + 1'b1;
      end

      // drain timers count down once closed
      for (r = 0; r < ROUNDS; r = r + 1) begin
        if (tbl_closed_reg[r] && (tbl_drain_reg[r] != {DRAIN_W{1'b0}})) begin
          tbl_drain_reg[r] <= tbl_drain_reg[r] - 1'b1;
        end
      end
      if (close_hit) begin
        tbl_closed_reg[close_idx] <= 1'b1;
        tbl_drain_reg[close_idx]  <= act_cfg[`EUF_CFG_DRAIN_LSB+:DRAIN_W];
      end

      if (order_pop) begin
        tbl_valid_reg[order_idx] <= 1'b0;
      end
      if (alloc) begin
        tbl_valid_reg[start_idx]  <= 1'b1;
        tbl_closed_reg[start_idx] <= 1'b0;
        tbl_drain_reg[start_idx]  <= {DRAIN_W{1'b0}};
      end
    end
  end

  // round layout, read only while the entry is valid
  always @(posedge clk) begin
    if (alloc) begin
      tbl_rnd_reg[start_idx]   <= rnd_num;
      tbl_base_reg[start_idx]  <= ring_head_reg;
      tbl_fmt_reg[start_idx]   <= rnd_cfg[`EUF_CFG_FMT_BIT];
      tbl_src_reg[start_idx]   <= rnd_cfg[`EUF_CFG_SRC_LSB+:2];
      tbl_egr_reg[start_idx]   <= rnd_cfg[`EUF_CFG_EGR_BIT];
      tbl_rq_reg[start_idx]    <= rnd_cfg[`EUF_CFG_RQ_BIT];
      tbl_detect_reg[start_idx] <= rnd_cfg[`EUF_CFG_DETECT_BIT];
      tbl_zero_reg[start_idx]  <= rnd_cfg[`EUF_CFG_ZERO_BIT];
      tbl_ts_reg[start_idx]    <= rnd_ts;
      tbl_group_reg[start_idx] <= rnd_group;
    end
  end

  // BEAMFORMER ROUND TAGS
  // The entry keeps the low 8 bits of its round and an accept bit. A round start that finds its
  // entry still held by a round with the same 8 bits (256 or more rounds older) clears the bit,
  // so no copy of the newer round is written into the older block. The X-engine ejector needs
  // neither, because BUSY keeps a round from starting on a held entry.
  generate
    if (IS_BF) begin : g_bf_tag
      reg [ROUNDS-1:0] accept_reg;
      reg [3:0] j_reg[0:ROUNDS-1];
      wire alias_start = rnd_start & tbl_valid_reg[start_idx] & (tbl_rnd_reg[start_idx] == rnd_num);

      always @(posedge clk) begin
        if (!rst_n) begin
          accept_reg <= {ROUNDS{1'b0}};
        end else if (alloc) begin
          accept_reg[start_idx] <= 1'b1;
        end else if (alias_start) begin
          accept_reg[start_idx] <= 1'b0;
        end
      end

      // read only while the entry is valid
      always @(posedge clk) begin
        if (alloc) begin
          j_reg[start_idx] <= bf_j;
        end
      end

      assign tbl_accept = accept_reg;
      assign rel_j = j_reg[hd_idx_reg];
    end else begin : g_xe_tag
      wire [2:0] rel_l2e = egr_log2(tbl_egr_reg[hd_idx_reg]);

      assign tbl_accept = {ROUNDS{1'b1}};
      assign rel_j = ({1'b0, rel_blk_reg} << rel_l2e) | TILE_ID;
    end
  endgenerate

  // CELL ASSEMBLY PER VC
  integer v;
  always @(posedge clk) begin
    if (!rst_n) begin
      vc_open_reg <= {VCS{1'b0}};
      vc_live_reg <= {VCS{1'b0}};
      vc_detect_reg <= {VCS{1'b0}};
      vc_fmt_reg <= {VCS{1'b0}};
      for (v = 0; v < VCS; v = v + 1) begin
        vc_idx_reg[v]  <= {RIDX_W{1'b0}};
        vc_blk_reg[v]  <= {BLK_W{1'b0}};
        vc_cell_reg[v] <= {CELL_W{1'b0}};
        vc_flit_reg[v] <= 2'd0;
        vc_tag_reg[v]  <= 16'd0;
      end
    end else begin
      for (v = 0; v < VCS; v = v + 1) begin
        if (in_valid && (in_vc == v[0]) && in_head) begin
          vc_open_reg[v] <= 1'b1;
          vc_live_reg[v] <= head_live;
          vc_detect_reg[v] <= tbl_detect_reg[head_idx];
          vc_fmt_reg[v] <= tbl_fmt_reg[head_idx];
          vc_idx_reg[v] <= head_idx;
          vc_blk_reg[v] <= head_blk;
          vc_cell_reg[v] <= head_cell;
          vc_flit_reg[v] <= 2'd0;
          vc_tag_reg[v] <= {head_rnd, head_src, head_j};
        end else begin
          if (vc_kill[v]) begin
            vc_live_reg[v] <= 1'b0;
          end
          if (in_valid && (in_vc == v[0])) begin
            vc_flit_reg[v] <= vc_flit_reg[v] + 1'b1;
            if (in_tail) begin
              vc_open_reg[v] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // PAYLOAD WRITE STAGE
  always @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_reg <= 1'b0;
      w1_vc_reg    <= 1'b0;
      w1_tail_reg  <= 1'b0;
      w1_first_reg <= 1'b0;
      w1_bank_reg  <= 2'd0;
      w1_cell_reg  <= {CELL_W{1'b0}};
    end else begin
      w1_valid_reg <= in_valid & ~in_head;
      if (in_valid && !in_head) begin
        w1_vc_reg <= in_vc;
        w1_tail_reg <= in_tail;
        w1_first_reg <= (vc_flit_reg[in_vc] == 2'd0);
        w1_bank_reg <= vc_cell_reg[in_vc][1:0] + vc_flit_reg[in_vc];
        w1_cell_reg <= vc_cell_reg[in_vc];
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid && !in_head) begin
      w1_data_reg <= in_data;
    end
  end

  // The bank write enable uses the registered live bit only, to keep the release logic out of
  // the RAM enable path. A write in the release cycle itself lands in a cell that the mask
  // already marks missing, so the sequencer never sends it. A write held for a read carries on
  // only if its cell survived that cycle.
  wire w1_live = w1_valid_reg & vc_live_reg[w1_vc_reg];
  wire w1_kept = w1_live & ~vc_kill[w1_vc_reg];
  wire w1_done = w1_valid_reg & w1_tail_reg;
  wire bank_busy;
  // verilator lint_off UNUSEDSIGNAL
  wire [4*(FLIT_W+CELL_W+2)-1:0] obs_ram_in;
  // verilator lint_on UNUSEDSIGNAL

  euf_ejc_bank #(
      .FLIT_W(FLIT_W),
      .CELL_W(CELL_W)
  ) u_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(w1_live),
      .wr_keep (w1_kept),
      .wr_bank (w1_bank_reg),
      .wr_cell (w1_cell_reg),
      .wr_data (w1_data_reg),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell (rd_cell),
      .rd_flit (rd_flit),
      .rd_data (rd_data),
      .busy    (bank_busy),
      .obs_ram (obs_ram_in)
  );

  // POWER DETECTOR TAPS
  // The beamformer ejector has no power detector beside it.
  assign pd_valid = ~IS_BF & w1_live & vc_detect_reg[w1_vc_reg];
  assign pd_vc = w1_vc_reg;
  assign pd_first = w1_first_reg;
  assign pd_fmt = vc_fmt_reg[w1_vc_reg];
  assign pd_data = w1_data_reg;
  assign pd_alloc = ~IS_BF & alloc;
  assign pd_alloc_idx = start_idx;

  // TAIL PIPELINE
  // A cell is judged when its power reaches the accumulator, PD_DEPTH cycles after its tail is
  // written, so the fill bit, the mask and the block power cover the same cells. The pipeline
  // keeps its own live bit, because the next head on the VC overwrites the VC's.
  integer d;
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_reg <= {PD_DEPTH{1'b0}};
      tail_live_reg  <= {PD_DEPTH{1'b0}};
      tail_vc_reg    <= {PD_DEPTH{1'b0}};
      for (d = 0; d < PD_DEPTH; d = d + 1) begin
        tail_cell_reg[d] <= {CELL_W{1'b0}};
        tail_idx_reg[d]  <= {RIDX_W{1'b0}};
        tail_blk_reg[d]  <= {BLK_W{1'b0}};
      end
    end else begin
      tail_valid_reg[0] <= w1_done;
      tail_live_reg[0]  <= w1_done & w1_kept;
      if (w1_done) begin
        tail_vc_reg[0]   <= w1_vc_reg;
        tail_cell_reg[0] <= w1_cell_reg;
        tail_idx_reg[0]  <= vc_idx_reg[w1_vc_reg];
        tail_blk_reg[0]  <= vc_blk_reg[w1_vc_reg];
      end
      for (d = 1; d < PD_DEPTH; d = d + 1) begin
        tail_valid_reg[d] <= tail_valid_reg[d-1];
        tail_live_reg[d]  <= tail_live_reg[d-1] & ~tail_kill[d-1];
        if (tail_valid_reg[d-1]) begin
          tail_vc_reg[d]   <= tail_vc_reg[d-1];
          tail_cell_reg[d] <= tail_cell_reg[d-1];
          tail_idx_reg[d]  <= tail_idx_reg[d-1];
          tail_blk_reg[d]  <= tail_blk_reg[d-1];
        end
      end
    end
  end

  wire judge_valid = tail_valid_reg[PD_DEPTH-1];
  wire judge_live = tail_live_reg[PD_DEPTH-1];
  wire judge_kept = judge_live & ~tail_kill[PD_DEPTH-1];
  wire [CELL_W-1:0] judge_cell = tail_cell_reg[PD_DEPTH-1];

  assign pd_done = ~IS_BF & judge_valid;
  assign pd_keep = ~IS_BF & judge_kept;
  assign pd_done_vc = tail_vc_reg[PD_DEPTH-1];
  assign pd_idx = tail_idx_reg[PD_DEPTH-1];
  assign pd_blk = tail_blk_reg[PD_DEPTH-1];

  // CELL FILL
  wire [RING_CELLS-1:0] fill_set = (judge_valid & judge_kept) ? ({{(RING_CELLS - 1) {1'b0}}, 1'b1} << judge_cell) : {RING_CELLS{1'b0}};
  wire [RING_CELLS-1:0] fill_clear = release_fire ? release_clear : {RING_CELLS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_full_reg <= {RING_CELLS{1'b0}};
    end else begin
      cell_full_reg <= (cell_full_reg | fill_set) & ~fill_clear;
    end
  end

  // HEAD BLOCK LOAD
  // Fill bits are gathered at the loaded base, with a tail judged this cycle. A tail of the block
  // in its own release cycle is dropped by tail_kill, and the head reloads after it.
  wire fill_live = judge_valid & judge_live;
  reg [P-1:0] block_fill;
  reg [CELL_W-1:0] fill_pos;
  integer i;
  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      fill_pos = hd_base_reg + i[CELL_W-1:0];
      block_fill[i] = cell_full_reg[fill_pos] | (fill_live & (judge_cell == fill_pos));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hd_valid_reg <= 1'b0;
      hd_ready_reg <= 1'b0;
      hd_idx_reg   <= {RIDX_W{1'b0}};
      hd_base_reg  <= {CELL_W{1'b0}};
      hd_mask_reg  <= {P{1'b0}};
      hd_srcs_reg  <= 5'd0;
      hd_last_reg  <= 1'b0;
      hd_fill_reg  <= {P{1'b0}};
    end else begin
      if (release_fire) begin
        hd_valid_reg <= 1'b0;
        hd_ready_reg <= 1'b0;
      end else if (!hd_valid_reg) begin
        hd_valid_reg <= order_valid;
        hd_idx_reg   <= order_idx;
        hd_base_reg  <= block_base;
        hd_mask_reg  <= src_mask;
        hd_srcs_reg  <= 5'd1 << old_l2s;
        hd_last_reg  <= (rel_blk_reg == old_last_blk);
      end else begin
        hd_ready_reg <= 1'b1;
      end
      hd_fill_reg <= block_fill;
    end
  end

  // CREDITS AND EVENTS
  always @(posedge clk) begin
    if (!rst_n) begin
      ej_credit_reg    <= {VCS{1'b0}};
      ev_cell_recv_reg <= 1'b0;
      ev_late_cell_reg <= 1'b0;
      masked_inc_reg   <= 5'd0;
    end else begin
      ej_credit_reg[0] <= in_valid & ~in_vc;
      ej_credit_reg[1] <= in_valid & in_vc;
      ev_cell_recv_reg <= judge_valid & judge_kept;
      ev_late_cell_reg <= judge_valid & ~judge_kept;
      masked_inc_reg   <= release_fire ? (hd_srcs_reg - count_ones(block_present)) : 5'd0;
    end
  end

  assign ej_credit = ej_credit_reg;
  // Copies count in none of the X-engine port's counters. The beamformer ejector's masked count
  // goes to BF_MASKED.
  assign ev_cell_recv = ~IS_BF & ev_cell_recv_reg;
  assign ev_late_cell = ~IS_BF & ev_late_cell_reg;
  assign masked_inc = masked_inc_reg;
  assign obs_tail = in_valid & in_tail;
  assign obs_tag = vc_tag_reg[in_vc];

  assign busy = (used_reg != {USED_W{1'b0}}) | order_valid | (|vc_open_reg) | w1_valid_reg | (|tail_valid_reg) | bank_busy |
      (|ej_credit_reg) | ev_cell_recv_reg | ev_late_cell_reg | (masked_inc_reg != 5'd0);

endmodule
