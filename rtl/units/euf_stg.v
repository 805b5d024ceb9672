// Skew buffer: group slots in a one-port SRAM with release, position recycling and barrier bits.
`include "euf_defs.vh"

module euf_stg #(
    parameter P         = 16,
    parameter TILE      = 0,
    parameter STG_BYTES = 65536
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       ing_wr_valid,
    input  wire [`EUF_STG_WORD_W-1:0] ing_wr_data,
    input  wire [   `EUF_GROUP_W-1:0] ing_wr_group,
    input  wire [ `EUF_STG_TAG_W-1:0] ing_wr_tag,
    input  wire [`EUF_CELL_IDX_W-1:0] ing_wr_cell,
    input  wire                       ing_wr_word,
    input  wire                       ing_wr_abort,
    input  wire                       ing_wr_late,
    input  wire                       ing_nx_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The slot bits are looked up, and the checker compares the whole group with the first cell.
    input  wire [   `EUF_GROUP_W-1:0] ing_nx_group,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       ing_up,
    input  wire                       ing_behind,
    input  wire                       ing_same,
    input  wire [   `EUF_GROUP_W-1:0] ing_group,
    // verilator lint_off UNUSEDSIGNAL
    // Only the run, source count and start fields are used here.
    input  wire [     `EUF_CFG_W-1:0] act_cfg,
    input  wire [     `EUF_CFG_W-1:0] pend_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       pend_armed,
    input  wire                       cfg_activate,
    input  wire                       halted,
    input  wire                       vec_halt,
    input  wire [      `EUF_TS_W-1:0] ptr_ts,
    input  wire [   `EUF_GROUP_W-1:0] ptr_group,
    input  wire                       rnd_start,
    input  wire                       rnd_end,
    // verilator lint_off UNUSEDSIGNAL
    // The start is looked up at the pointer a cycle ahead, so only the slot bits are used, and
    // the checker compares the group with that lookup.
    input  wire [      `EUF_TS_W-1:0] rnd_ts,
    input  wire [   `EUF_GROUP_W-1:0] rnd_group,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       stg_rd_req,
    input  wire [   `EUF_GROUP_W-1:0] stg_rd_group,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [      `EUF_TS_W-1:0] stg_rd_ts,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`EUF_CELL_IDX_W-1:0] stg_rd_cell,
    output wire                       stg_rsp_valid,
    output wire                       stg_rsp_hit,
    output wire                       stg_rsp_last,
    output wire [`EUF_STG_WORD_W-1:0] stg_rsp_data,
    output wire                       stg_have,
    output wire                       stg_wait,
    output wire                       stg_near,
    output wire                       stg_past,
    output wire                       stg_force,
    output wire                       ev_late,
    output wire                       ev_overflow,
    output wire                       busy
);

  // CONSTANTS
  localparam SLOTS = STG_BYTES / 2048;
  localparam SLOT_W = $clog2(SLOTS);
  localparam DEPTH = STG_BYTES / 64;
  localparam ADDR_W = $clog2(DEPTH);
  localparam WORD_W = `EUF_STG_WORD_W;
  localparam TS_W = `EUF_TS_W;
  localparam GROUP_W = `EUF_GROUP_W;
  localparam GHI_W = GROUP_W - SLOT_W;
  localparam TAG_W = `EUF_STG_TAG_W;
  localparam CELLS = `EUF_GROUP_CELLS;
  localparam CELL_W = `EUF_CELL_IDX_W;
  localparam MAP_W = CELLS * CELL_W;
  localparam BUF_W = ADDR_W + WORD_W;
  localparam BUF_DEPTH = 2;
  localparam FORCE_CELLS = 12;  // cells of the group being written when force is raised
  localparam JUMP_W = 12;  // a pointer move of 2**JUMP_W or more, or backward, flushes
  localparam JUMP_HI_W = `EUF_TS_W - JUMP_W;

  localparam [1:0] SL_EMPTY = 2'd0;
  localparam [1:0] SL_FILL = 2'd1;
  localparam [1:0] SL_CLOSED = 2'd2;
  localparam [1:0] SL_RELEASE = 2'd3;

  localparam [MAP_W-1:0] MAP_IDENTITY = 64'hFEDC_BA98_7654_3210;
  localparam [SLOT_W:0] SLOT_COUNT = SLOTS[SLOT_W:0];
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_COUNT[SLOT_W-1:0] - 1'b1;

  // HELPERS
  `include "euf_cfg_source.vh"

  // Balanced adder tree, halving the operands at each level. Inputs are zero-padded to POP_N,
  // twice the larger of the two counts, so no padding is empty.
  localparam POP_N = 2 * ((SLOTS > CELLS) ? SLOTS : CELLS);
  localparam POP_W = $clog2(POP_N) + 1;

  function [POP_W-1:0] count_ones;
    input [POP_N-1:0] bits;
    reg [POP_N*POP_W-1:0] sums;
    integer level;
    integer index;
    begin
      for (index = 0; index < POP_N; index = index + 1) begin
        sums[index*POP_W+:POP_W] = {{(POP_W - 1) {1'b0}}, bits[index]};
      end
      for (level = 1; level < POP_W; level = level + 1) begin
        for (index = 0; index < (POP_N >> level); index = index + 1) begin
          sums[index*POP_W+:POP_W] = sums[(2*index)*POP_W+:POP_W] + sums[(2*index+1)*POP_W+:POP_W];
        end
      end
      count_ones = sums[POP_W-1:0];
    end
  endfunction

  function [CELLS-1:0] cell_bit;
    input [CELL_W-1:0] index;
    begin
      cell_bit = {{(CELLS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // SLOT STATE
  reg [1:0] slot_state_reg[0:SLOTS-1];
  reg [TAG_W-1:0] slot_tag_reg[0:SLOTS-1];
  reg [GHI_W-1:0] slot_ghi_reg[0:SLOTS-1];
  reg [CELLS-1:0] slot_valid_reg[0:SLOTS-1];
  reg [MAP_W-1:0] slot_map_reg[0:SLOTS-1];
  reg [SLOTS-1:0] map_ok_reg;  // the slot map is a permutation

  // Writer, refill and release state.
  reg wr_act_reg;
  reg wr_refill_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg [CELL_W-1:0] wr_pos_reg;
  reg [CELL_W:0] wr_cells_reg;
  reg rf_act_reg;
  reg rf_closed_reg;
  reg [TAG_W-1:0] rf_tag_reg;
  reg [GHI_W-1:0] rf_ghi_reg;
  reg [CELLS-1:0] rf_valid_reg;
  reg rel_act_reg;
  reg [SLOT_W-1:0] rel_slot_reg;
  reg [CELLS-1:0] rd_mask_reg;
  reg [CELL_W:0] rd_count_reg;
  reg [MAP_W-1:0] freed_reg;
  reg [SLOT_W-1:0] scrub_reg;

  // POINTER RELATION
  // The move is below 2**JUMP_W exactly when the high part is unchanged, or one up with a
  // borrow from the low part. One up is tested without an incrementer, whose 52-bit carry
  // missed the clock: the bits that differ must be a run of ones from bit 0, the old value must
  // hold ones below the top of the run, and a zero at its top unless the run covers the whole
  // word.
  function successor;
    input [JUMP_HI_W-1:0] next;
    input [JUMP_HI_W-1:0] prev;
    reg [JUMP_HI_W-1:0] diff;
    reg [JUMP_HI_W-1:0] bit_ok;
    integer index;
    begin
      diff = next ^ prev;
      for (index = 0; index < JUMP_HI_W; index = index + 1) begin
        if (index == 0) begin
          bit_ok[index] = diff[0];
        end else begin
          bit_ok[index] = !diff[index] || (diff[index-1] && prev[index-1]);
        end
        if ((index < JUMP_HI_W - 1) && diff[index] && !diff[index+1] && prev[index]) begin
          bit_ok[index] = 1'b0;
        end
      end
      successor = &bit_ok;
    end
  endfunction

  // Only an activation on a fabric that is idle (stopped or halted, or halted by this window)
  // can move the pointer backward or far: it loads START_TS, and cfg_activate is high in the
  // next cycle. Every other move is one group or one frame forward. Both the move from the
  // pointer to the pending START_TS and the idle condition are therefore registered one cycle
  // ahead, and the jump needs no comparison with the pointer that has just moved.
  wire [TAG_W-1:0] ptr_tag = ptr_ts[TAG_W-1:0];
  wire [TS_W-1:0] pend_sts = pend_cfg[`EUF_CFG_STS_LSB+:TS_W];
  wire sts_borrow = pend_sts[JUMP_W-1:0] < ptr_ts[JUMP_W-1:0];
  wire sts_hi_same = pend_sts[TS_W-1:JUMP_W] == ptr_ts[TS_W-1:JUMP_W];
  wire sts_hi_next = successor(pend_sts[TS_W-1:JUMP_W], ptr_ts[TS_W-1:JUMP_W]);
  reg jump_ahead_reg;
  reg idle_ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      jump_ahead_reg <= 1'b0;
      idle_ahead_reg <= 1'b0;
    end else begin
      jump_ahead_reg <= sts_borrow ? !sts_hi_next : !sts_hi_same;
      idle_ahead_reg <= !act_cfg[`EUF_CFG_RUN_BIT] || halted || vec_halt;
    end
  end

  wire ptr_jump = cfg_activate && idle_ahead_reg && jump_ahead_reg;
  wire ptr_load = cfg_activate && idle_ahead_reg;

  // A slot's group is older than the pointer when its tag is behind the pointer's, or equal
  // with a lower group. Tags are exact because older groups are scrubbed long before the
  // pointer can move half the tag range.
  function older;
    input [TAG_W-1:0] tag;
    input [GHI_W-1:0] ghi;
    input [SLOT_W-1:0] slot;
    input [TAG_W-1:0] ref_tag;
    input [GROUP_W-1:0] ref_group;
    reg [TAG_W-1:0] diff;
    begin
      diff  = tag - ref_tag;
      older = diff[TAG_W-1] || ((diff == {TAG_W{1'b0}}) && ({ghi, slot} < ref_group));
    end
  endfunction

  wire act_source = cfg_source(act_cfg[`EUF_CFG_RUN_BIT], act_cfg[`EUF_CFG_SRC_LSB+:2]);
  wire flush = ptr_jump || (cfg_activate && !act_source);

  // RELEASE START
  // A round starts for the group that the pointer held in the cycle before, so whether its
  // slot is closed and holds it is registered from the slot at the pointer (start_ready_reg,
  // below the slot update). A flush in the same cycle empties the slot and ends the release
  // after the start, so the start needs no flush term.
  reg start_ready_reg;
  wire [SLOT_W-1:0] start_slot = rnd_group[SLOT_W-1:0];
  wire start_hit = rnd_start && start_ready_reg;
  wire do_start = start_hit;

  // WRITER SLOT VIEW
  // The ingress announces the group of its next first cell three or more cycles ahead. The
  // slot is looked up then, and its copy follows every later update of that slot, so the first
  // cell decides from flops. The copy is complete two cycles after the announcement and its
  // age one cycle later, taken against the pointer of the cycle before.
  reg v_live_reg;  // announced, first cell not yet taken
  reg [SLOT_W-1:0] v_slot_reg;
  reg [1:0] v_state_reg;
  reg [TAG_W-1:0] v_tag_reg;
  reg [GHI_W-1:0] v_ghi_reg;
  reg [MAP_W-1:0] v_map_reg;
  reg v_map_ok_reg;
  reg v_older_reg;
  reg v_older_load_reg;  // age against the pending START_TS, used after a load
  reg v_void_reg;  // the announced group was judged before a flush
  reg flush_last_reg;

  // WRITER
  wire [SLOT_W-1:0] w_slot = ing_wr_group[SLOT_W-1:0];
  wire [GHI_W-1:0] w_ghi = ing_wr_group[GROUP_W-1:SLOT_W];
  // The ingress judges a first beat against the pointer of the cycle before, so a group
  // announced up to the cycle after a flush may belong to the stream position the flush has
  // left. Its first cell is ignored without an event, and so is the rest of the group, since
  // the writer is then idle. Otherwise its tag could alias a group of the new position.
  wire w_head = ing_wr_valid && !ing_wr_word && (ing_wr_cell == {CELL_W{1'b0}});
  wire w_first = w_head && !v_void_reg;
  wire w_next = ing_wr_valid && !w_head && wr_act_reg;

  // The slot a round starts on this cycle counts as releasing, so a group arriving into it
  // takes the refill path and finds read 0 not yet made.
  wire w_start = start_hit && (start_slot == v_slot_reg);
  wire [1:0] w_state = w_start ? SL_RELEASE : v_state_reg;
  wire w_held = (w_state == SL_FILL) || (w_state == SL_CLOSED);
  // The age is registered against the pointer of the cycle before. In the cycle after a load
  // that pointer is the old one, so the age against the loaded (START_TS, 0) is used instead.
  wire w_stale = w_held && (ptr_load ? v_older_load_reg : v_older_reg);
  wire w_take = w_first && ((w_state == SL_EMPTY) || w_stale);
  wire w_refill_ok = rel_act_reg && (rel_slot_reg == w_slot) && !rf_act_reg && v_map_ok_reg
      && (rd_count_reg != {(CELL_W + 1) {1'b0}}) && !w_start;
  wire w_refill = w_first && (w_state == SL_RELEASE) && w_refill_ok;
  wire w_drop_first = w_first && !w_take && !w_refill;

  // A refilling cell may take position j only after read j of the old group.
  wire w_cell_start = w_next && !ing_wr_word;
  wire w_unsafe = w_cell_start && wr_refill_reg && ({1'b0, ing_wr_cell} >= rd_count_reg);
  // A slot whose map was left partial by an incomplete release restarts from the identity. A
  // first cell is enqueued only when taken or refilled, and the refill has its own position and
  // slot, so w_first stands for w_take in the position and address below. The rest of the
  // group reads the view's map, which stays on its slot until the next announcement.
  wire [CELL_W-1:0] map_pos = (w_first && !v_map_ok_reg) ? ing_wr_cell
      : v_map_reg[ing_wr_cell*CELL_W+:CELL_W];
  wire [CELL_W-1:0] freed_pos = freed_reg[ing_wr_cell*CELL_W+:CELL_W];
  wire in_refill = w_refill || (w_next && wr_refill_reg);
  wire [CELL_W-1:0] w_pos = ing_wr_word ? wr_pos_reg : (in_refill ? freed_pos : map_pos);
  wire w_enqueue = (w_take || w_refill || w_next) && !w_unsafe;
  wire w_commit = w_next && ing_wr_word;
  wire w_close = w_commit && (ing_wr_cell == {CELL_W{1'b1}});
  wire w_abort = ing_wr_abort && wr_act_reg;

  // Refill state as it stands after this cycle's writer step, for the release end below.
  wire rf_set = w_commit && wr_refill_reg;
  wire rf_drop = w_abort && wr_refill_reg;
  wire [CELLS-1:0] rf_valid_next = rf_drop ? {CELLS{1'b0}} :
      (w_refill ? {CELLS{1'b0}} : rf_valid_reg) | (rf_set ? cell_bit(
      ing_wr_cell
  ) : {CELLS{1'b0}});
  wire rf_closed_next = !w_refill && (rf_closed_reg || (rf_set && w_close) || w_unsafe);
  wire rf_act_next = (rf_act_reg || w_refill) && !rf_drop;
  wire [TAG_W-1:0] rf_tag_next = w_refill ? ing_wr_tag : rf_tag_reg;
  wire [GHI_W-1:0] rf_ghi_next = w_refill ? w_ghi : rf_ghi_reg;

  // RELEASE END
  // A release ends at rnd_end once all 16 reads are made. Reads that slip past rnd_end keep it
  // open, and the next round start closes it whatever the reads.
  reg rel_over_reg;
  wire rd_complete = rd_mask_reg == {CELLS{1'b1}};
  wire end_now = rel_act_reg && (((rnd_end || rel_over_reg) && rd_complete) || rnd_start);
  wire end_keep = end_now && rf_act_next;
  wire end_lost = end_keep && !rd_complete && !rf_closed_next;

  // READ LOOKUP
  // The request is looked up in its own cycle and the outcome registered, so the RAM address
  // comes from flops. A round started on the slot in that cycle counts as made with no read
  // yet. In the next cycle the release must still be open on the same slot, which covers a
  // release ending, restarting elsewhere or flushed at the edge between.
  wire [SLOT_W-1:0] lk_slot = stg_rd_group[SLOT_W-1:0];
  wire [1:0] lk_state = slot_state_reg[lk_slot];
  wire lk_match = (slot_tag_reg[lk_slot] == stg_rd_ts[TAG_W-1:0])
      && (slot_ghi_reg[lk_slot] == stg_rd_group[GROUP_W-1:SLOT_W]);
  wire lk_open = (lk_state == SL_RELEASE) && !rd_mask_reg[stg_rd_cell];
  wire lk_starting = rnd_start && (start_slot == lk_slot) && (lk_state == SL_CLOSED);
  wire lk_release = lk_match && (lk_open || lk_starting);

  reg rq_valid_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The request's tag and high group bits are kept for the read owner check only.
  reg [GROUP_W-1:0] rq_group_reg;
  reg [TAG_W-1:0] rq_tag_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [CELL_W-1:0] rq_cell_reg;
  reg lk_release_reg;
  reg lk_valid_reg;
  reg [CELL_W-1:0] lk_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_reg <= 1'b0;
    end else begin
      rq_valid_reg <= stg_rd_req;
    end
  end

  always @(posedge clk) begin
    if (stg_rd_req) begin
      rq_group_reg   <= stg_rd_group;
      rq_tag_reg     <= stg_rd_ts[TAG_W-1:0];
      rq_cell_reg    <= stg_rd_cell;
      lk_release_reg <= lk_release;
      lk_valid_reg   <= slot_valid_reg[lk_slot][stg_rd_cell];
      lk_pos_reg     <= slot_map_reg[lk_slot][stg_rd_cell*CELL_W+:CELL_W];
    end
  end

  wire [SLOT_W-1:0] rq_slot = rq_group_reg[SLOT_W-1:0];
  wire rq_release = rq_valid_reg && rel_act_reg && !end_now && (rel_slot_reg == rq_slot)
      && lk_release_reg;
  wire rq_hit = rq_release && lk_valid_reg;
  wire [CELL_W-1:0] rq_pos = lk_pos_reg;

  // SCRUBBER
  // Walks the slots one per cycle and frees held groups that the pointer has passed, in three
  // steps: the slot is read, its age is taken against the pointer, and the slot is freed. A
  // slot that any other update changes between the read and the free is passed over until its
  // next visit. The free yields to any other late event in its cycle so that ev_late counts
  // each group. A stale first cell is always taken, so w_first stands for w_take below.
  wire [SLOTS-1:0] one_slot = {{(SLOTS - 1) {1'b0}}, 1'b1};
  wire [SLOTS-1:0] slot_changed = (w_take ? (one_slot << w_slot) : {SLOTS{1'b0}})
      | ((w_commit || w_abort) ? (one_slot << wr_slot_reg) : {SLOTS{1'b0}})
      | (do_start ? (one_slot << start_slot) : {SLOTS{1'b0}})
      | (end_now ? (one_slot << rel_slot_reg) : {SLOTS{1'b0}}) | {SLOTS{flush}};

  reg [SLOT_W-1:0] scrub_rd_slot_reg;
  reg [1:0] scrub_rd_state_reg;
  reg [TAG_W-1:0] scrub_rd_tag_reg;
  reg [GHI_W-1:0] scrub_rd_ghi_reg;
  reg scrub_rd_keep_reg;
  reg [SLOT_W-1:0] scrub_age_slot_reg;
  reg [1:0] scrub_age_state_reg;
  reg scrub_age_older_reg;
  reg scrub_age_keep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_rd_keep_reg  <= 1'b0;
      scrub_age_keep_reg <= 1'b0;
      scrub_rd_slot_reg  <= {SLOT_W{1'b0}};
      scrub_age_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      scrub_rd_keep_reg  <= !slot_changed[scrub_reg];
      scrub_age_keep_reg <= scrub_rd_keep_reg && !slot_changed[scrub_rd_slot_reg];
      scrub_rd_slot_reg  <= scrub_reg;
      scrub_age_slot_reg <= scrub_rd_slot_reg;
    end
  end

  always @(posedge clk) begin
    scrub_rd_state_reg <= slot_state_reg[scrub_reg];
    scrub_rd_tag_reg <= slot_tag_reg[scrub_reg];
    scrub_rd_ghi_reg <= slot_ghi_reg[scrub_reg];
    scrub_age_state_reg <= scrub_rd_state_reg;
    scrub_age_older_reg <= older(
        scrub_rd_tag_reg, scrub_rd_ghi_reg, scrub_rd_slot_reg, ptr_tag, ptr_group
    );
  end

  wire scrub_own = wr_act_reg && (wr_slot_reg == scrub_age_slot_reg);
  wire scrub_start = rnd_start && (start_slot == scrub_age_slot_reg);
  wire scrub_hit = scrub_age_keep_reg && ((scrub_age_state_reg == SL_CLOSED)
      || ((scrub_age_state_reg == SL_FILL) && !scrub_own)) && scrub_age_older_reg && !scrub_start;
  wire scrub_block = ing_wr_late || (w_first && w_stale)
      || (w_first && (w_slot == scrub_age_slot_reg));
  wire scrub_free = scrub_hit && !scrub_block && !flush;

  // SLOT SELECTS
  // One-hot copies of the slot indices that the updates below use, so that no update waits
  // for a decoder. A take lands on the view's slot, which the checker holds equal to w_slot at
  // every first cell, and a start on the slot that the pointer held in the cycle before.
  // The start select follows the pointer only while the staging is clocked, so after the clock
  // has been off it names an old slot. No start uses it then, because start_ready_reg is set
  // from the same edge and only for a closed slot, which keeps busy and the clock on.
  reg [SLOTS-1:0] wr_sel_reg;
  reg [SLOTS-1:0] rel_sel_reg;
  reg [SLOTS-1:0] v_sel_reg;
  reg [SLOTS-1:0] start_sel_reg;
  reg [SLOTS-1:0] scrub_sel_reg;

  // SLOT UPDATE
  integer slot_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        slot_state_reg[slot_index] <= SL_EMPTY;
        slot_tag_reg[slot_index]   <= {TAG_W{1'b0}};
        slot_ghi_reg[slot_index]   <= {GHI_W{1'b0}};
        slot_valid_reg[slot_index] <= {CELLS{1'b0}};
        slot_map_reg[slot_index]   <= MAP_IDENTITY;
      end
      map_ok_reg <= {SLOTS{1'b1}};
    end else begin
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        if (rq_release && rel_sel_reg[slot_index]) begin
          slot_valid_reg[slot_index][rq_cell_reg] <= 1'b0;
        end

        if (w_commit && !wr_refill_reg && wr_sel_reg[slot_index]) begin
          slot_valid_reg[slot_index][ing_wr_cell] <= 1'b1;
          if (w_close) begin
            slot_state_reg[slot_index] <= SL_CLOSED;
          end
        end

        if (w_abort && !wr_refill_reg && wr_sel_reg[slot_index]) begin
          slot_state_reg[slot_index] <= SL_EMPTY;
          slot_valid_reg[slot_index] <= {CELLS{1'b0}};
        end

        if (w_take && v_sel_reg[slot_index]) begin
          if (!v_map_ok_reg) begin
            slot_map_reg[slot_index] <= MAP_IDENTITY;
            map_ok_reg[slot_index]   <= 1'b1;
          end
          slot_state_reg[slot_index] <= SL_FILL;
          slot_tag_reg[slot_index]   <= ing_wr_tag;
          slot_ghi_reg[slot_index]   <= w_ghi;
          slot_valid_reg[slot_index] <= {CELLS{1'b0}};
        end

        if (do_start && start_sel_reg[slot_index]) begin
          slot_state_reg[slot_index] <= SL_RELEASE;
        end

        if (scrub_free && scrub_sel_reg[slot_index]) begin
          slot_state_reg[slot_index] <= SL_EMPTY;
          slot_valid_reg[slot_index] <= {CELLS{1'b0}};
        end

        // Unread cells of the released group are dropped here. After an incomplete set of
        // reads only the refill's own positions are known, so the refill is closed and the map
        // is marked partial until the slot is next taken empty.
        if (end_now && rel_sel_reg[slot_index]) begin
          slot_map_reg[slot_index] <= freed_reg;
          map_ok_reg[slot_index]   <= map_ok_reg[slot_index] && rd_complete;
          if (end_keep) begin
            slot_state_reg[slot_index] <= (rf_closed_next || !rd_complete) ? SL_CLOSED : SL_FILL;
            slot_tag_reg[slot_index]   <= rf_tag_next;
            slot_ghi_reg[slot_index]   <= rf_ghi_next;
            slot_valid_reg[slot_index] <= rf_valid_next;
          end else begin
            slot_state_reg[slot_index] <= SL_EMPTY;
            slot_valid_reg[slot_index] <= {CELLS{1'b0}};
          end
        end
      end

      if (flush) begin
        for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
          slot_state_reg[slot_index] <= SL_EMPTY;
          slot_valid_reg[slot_index] <= {CELLS{1'b0}};
        end
      end
    end
  end

  // SLOT AT THE POINTER
  // The slot at the pointer after this edge's updates, so that a round started at this edge
  // finds its slot's state in start_ready_reg in the next cycle.
  wire [SLOT_W-1:0] q_slot = ptr_group[SLOT_W-1:0];
  reg [1:0] q_state_next;
  reg [TAG_W-1:0] q_tag_next;
  reg [GHI_W-1:0] q_ghi_next;

  always @(*) begin
    q_state_next = slot_state_reg[q_slot];
    q_tag_next   = slot_tag_reg[q_slot];
    q_ghi_next   = slot_ghi_reg[q_slot];
    if (w_close && !wr_refill_reg && (wr_slot_reg == q_slot)) begin
      q_state_next = SL_CLOSED;
    end
    if (w_abort && !wr_refill_reg && (wr_slot_reg == q_slot)) begin
      q_state_next = SL_EMPTY;
    end
    if (w_take && (w_slot == q_slot)) begin
      q_state_next = SL_FILL;
      q_tag_next   = ing_wr_tag;
      q_ghi_next   = w_ghi;
    end
    if (do_start && (start_slot == q_slot)) begin
      q_state_next = SL_RELEASE;
    end
    if (scrub_free && (scrub_age_slot_reg == q_slot)) begin
      q_state_next = SL_EMPTY;
    end
    if (end_now && (rel_slot_reg == q_slot)) begin
      q_state_next = end_keep ? ((rf_closed_next || !rd_complete) ? SL_CLOSED : SL_FILL) : SL_EMPTY;
      if (end_keep) begin
        q_tag_next = rf_tag_next;
        q_ghi_next = rf_ghi_next;
      end
    end
    if (flush) begin
      q_state_next = SL_EMPTY;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      start_ready_reg <= 1'b0;
    end else begin
      start_ready_reg <= (q_state_next == SL_CLOSED) && (q_tag_next == ptr_tag)
          && (q_ghi_next == ptr_group[GROUP_W-1:SLOT_W]);
    end
  end

  // VIEW LOOKUP
  // The announced slot is read in the cycle of the announcement, together with the updates of
  // that edge to it. The state is settled there, and the new tag and map are taken in the next
  // cycle from the registers that hold them then (the refill's tag, the freed positions).
  wire [SLOT_W-1:0] nx_slot = ing_nx_group[SLOT_W-1:0];
  wire nx_take = w_take && (w_slot == nx_slot);
  wire nx_end = end_now && (rel_slot_reg == nx_slot);
  reg [1:0] nx_state;

  always @(*) begin
    nx_state = slot_state_reg[nx_slot];
    if (w_close && !wr_refill_reg && (wr_slot_reg == nx_slot)) begin
      nx_state = SL_CLOSED;
    end
    if (w_abort && !wr_refill_reg && (wr_slot_reg == nx_slot)) begin
      nx_state = SL_EMPTY;
    end
    if (nx_take) begin
      nx_state = SL_FILL;
    end
    if (do_start && (start_slot == nx_slot)) begin
      nx_state = SL_RELEASE;
    end
    if (scrub_free && (scrub_age_slot_reg == nx_slot)) begin
      nx_state = SL_EMPTY;
    end
    if (nx_end) begin
      nx_state = end_keep ? ((rf_closed_next || !rd_complete) ? SL_CLOSED : SL_FILL) : SL_EMPTY;
    end
    if (flush) begin
      nx_state = SL_EMPTY;
    end
  end

  reg look_valid_reg;
  reg [SLOT_W-1:0] look_slot_reg;
  reg [1:0] look_state_reg;
  reg [TAG_W-1:0] look_tag_reg;
  reg [GHI_W-1:0] look_ghi_reg;
  reg [MAP_W-1:0] look_map_reg;
  reg look_map_ok_reg;
  reg look_take_reg;
  reg [TAG_W-1:0] look_take_tag_reg;
  reg [GHI_W-1:0] look_take_ghi_reg;
  reg look_end_reg;
  reg look_keep_reg;
  reg look_complete_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= ing_nx_valid;
    end
  end

  always @(posedge clk) begin
    if (ing_nx_valid) begin
      look_slot_reg <= nx_slot;
      look_state_reg <= nx_state;
      look_tag_reg <= slot_tag_reg[nx_slot];
      look_ghi_reg <= slot_ghi_reg[nx_slot];
      look_map_reg <= slot_map_reg[nx_slot];
      look_map_ok_reg <= map_ok_reg[nx_slot];
      look_take_reg <= nx_take;
      look_take_tag_reg <= ing_wr_tag;
      look_take_ghi_reg <= w_ghi;
      look_end_reg <= nx_end;
      look_keep_reg <= end_keep;
      look_complete_reg <= rd_complete;
    end
  end

  // VIEW UPDATE
  // The view takes the looked-up slot and then applies each update of this edge that lands on
  // its slot, in the order of the slot update above, so after every edge it equals the slot.
  // The tag changes only by a take or a release end with a refill, neither of which can meet
  // the slot before its first cell.
  wire [TAG_W-1:0] look_tag = (look_end_reg && look_keep_reg) ? rf_tag_reg
      : (look_take_reg ? look_take_tag_reg : look_tag_reg);
  wire [GHI_W-1:0] look_ghi = (look_end_reg && look_keep_reg) ? rf_ghi_reg
      : (look_take_reg ? look_take_ghi_reg : look_ghi_reg);
  wire [MAP_W-1:0] look_map = look_end_reg ? freed_reg
      : ((look_take_reg && !look_map_ok_reg) ? MAP_IDENTITY : look_map_reg);
  wire look_map_ok = look_end_reg ? (look_map_ok_reg && look_complete_reg)
      : (look_take_reg || look_map_ok_reg);

  wire [SLOT_W-1:0] view_slot = look_valid_reg ? look_slot_reg : v_slot_reg;
  reg [1:0] view_state;
  reg [TAG_W-1:0] view_tag;
  reg [GHI_W-1:0] view_ghi;
  reg [MAP_W-1:0] view_map;
  reg view_map_ok;
  reg view_map_ok_held;

  always @(*) begin
    if (look_valid_reg) begin
      view_state = look_state_reg;
      view_tag = look_tag;
      view_ghi = look_ghi;
      view_map = look_map;
      view_map_ok = look_map_ok;
    end else begin
      view_state = v_state_reg;
      view_tag = v_tag_reg;
      view_ghi = v_ghi_reg;
      view_map = v_map_reg;
      view_map_ok = v_map_ok_reg;
    end
    view_map_ok_held = view_map_ok;

    // Close and abort
    if (w_close && !wr_refill_reg && (wr_slot_reg == view_slot)) begin
      view_state = SL_CLOSED;
    end
    if (w_abort && !wr_refill_reg && (wr_slot_reg == view_slot)) begin
      view_state = SL_EMPTY;
    end

    // Take
    if (w_take && (w_slot == view_slot)) begin
      if (!view_map_ok_held) begin
        view_map = MAP_IDENTITY;
        view_map_ok = 1'b1;
      end
      view_state = SL_FILL;
      view_tag   = ing_wr_tag;
      view_ghi   = w_ghi;
    end

    // Start and scrub
    if (do_start && (start_slot == view_slot)) begin
      view_state = SL_RELEASE;
    end
    if (scrub_free && (scrub_age_slot_reg == view_slot)) begin
      view_state = SL_EMPTY;
    end

    // Release end
    if (end_now && (rel_slot_reg == view_slot)) begin
      view_map = freed_reg;
      view_map_ok = view_map_ok_held && rd_complete;
      if (end_keep) begin
        view_state = (rf_closed_next || !rd_complete) ? SL_CLOSED : SL_FILL;
        view_tag   = rf_tag_next;
        view_ghi   = rf_ghi_next;
      end else begin
        view_state = SL_EMPTY;
      end
    end

    // Flush
    if (flush) begin
      view_state = SL_EMPTY;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      v_live_reg <= 1'b0;
      v_slot_reg <= {SLOT_W{1'b0}};
      v_state_reg <= SL_EMPTY;
      v_tag_reg <= {TAG_W{1'b0}};
      v_ghi_reg <= {GHI_W{1'b0}};
      v_map_reg <= MAP_IDENTITY;
      v_map_ok_reg <= 1'b1;
      v_older_reg <= 1'b0;
      v_older_load_reg <= 1'b0;
      v_void_reg <= 1'b0;
      flush_last_reg <= 1'b0;
    end else begin
      v_slot_reg <= view_slot;
      v_state_reg <= view_state;
      v_tag_reg <= view_tag;
      v_ghi_reg <= view_ghi;
      v_map_reg <= view_map;
      v_map_ok_reg <= view_map_ok;
      v_older_reg <= older(v_tag_reg, v_ghi_reg, v_slot_reg, ptr_tag, ptr_group);
      v_older_load_reg <= older(
          v_tag_reg, v_ghi_reg, v_slot_reg, pend_sts[TAG_W-1:0], {GROUP_W{1'b0}}
      );
      flush_last_reg <= flush;

      // Void announcements
      if (flush || (flush_last_reg && ing_nx_valid)) begin
        v_void_reg <= 1'b1;
      end else if (ing_nx_valid) begin
        v_void_reg <= 1'b0;
      end

      // The wait also ends at a flush, because a port that the activation removes never
      // delivers the first cell or an abort, and the wait holds the staging clock on.
      if (ing_nx_valid && !flush && !flush_last_reg) begin
        v_live_reg <= 1'b1;
      end else if (w_head || ing_wr_abort || flush) begin
        v_live_reg <= 1'b0;
      end
    end
  end

  // SELECT UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_sel_reg <= one_slot;
      rel_sel_reg <= one_slot;
      v_sel_reg <= one_slot;
      start_sel_reg <= one_slot;
      scrub_sel_reg <= one_slot;
    end else begin
      if (w_take || w_refill) begin
        wr_sel_reg <= one_slot << w_slot;
      end
      if (do_start) begin
        rel_sel_reg <= start_sel_reg;
      end
      v_sel_reg <= one_slot << view_slot;
      start_sel_reg <= one_slot << q_slot;
      scrub_sel_reg <= one_slot << scrub_rd_slot_reg;
    end
  end

  // WRITER, REFILL AND RELEASE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_act_reg <= 1'b0;
      wr_refill_reg <= 1'b0;
      wr_slot_reg <= {SLOT_W{1'b0}};
      wr_pos_reg <= {CELL_W{1'b0}};
      wr_cells_reg <= {(CELL_W + 1) {1'b0}};
      rf_act_reg <= 1'b0;
      rf_closed_reg <= 1'b0;
      rf_tag_reg <= {TAG_W{1'b0}};
      rf_ghi_reg <= {GHI_W{1'b0}};
      rf_valid_reg <= {CELLS{1'b0}};
      rel_act_reg <= 1'b0;
      rel_over_reg <= 1'b0;
      rel_slot_reg <= {SLOT_W{1'b0}};
      rd_mask_reg <= {CELLS{1'b0}};
      rd_count_reg <= {(CELL_W + 1) {1'b0}};
      freed_reg <= MAP_IDENTITY;
      scrub_reg <= {SLOT_W{1'b0}};
    end else begin
      // Writer
      if (w_take || w_refill) begin
        wr_act_reg <= 1'b1;
        wr_refill_reg <= w_refill;
        wr_slot_reg <= w_slot;
        wr_cells_reg <= {(CELL_W + 1) {1'b0}};
      end else if (w_drop_first) begin
        wr_act_reg <= 1'b0;
      end else if (w_close || w_unsafe || w_abort) begin
        wr_act_reg <= 1'b0;
      end else if (w_commit) begin
        wr_cells_reg <= wr_cells_reg + 1'b1;
      end
      if (w_enqueue && !ing_wr_word) begin
        wr_pos_reg <= w_pos;
      end
      if (end_now) begin
        wr_refill_reg <= 1'b0;
        if (end_lost && (wr_refill_reg || w_refill)) begin
          wr_act_reg <= 1'b0;
        end
      end

      // Refill
      rf_valid_reg <= rf_valid_next;
      rf_closed_reg <= rf_closed_next;
      rf_tag_reg <= rf_tag_next;
      rf_ghi_reg <= rf_ghi_next;
      rf_act_reg <= rf_act_next && !end_now;

      // Release
      if (rnd_end && rel_act_reg) begin
        rel_over_reg <= 1'b1;
      end
      if (end_now) begin
        rel_over_reg <= 1'b0;
      end
      if (do_start) begin
        rel_act_reg  <= 1'b1;
        rel_slot_reg <= start_slot;
        rd_mask_reg  <= {CELLS{1'b0}};
        rd_count_reg <= {(CELL_W + 1) {1'b0}};
        rf_act_reg   <= 1'b0;
      end else if (end_now) begin
        rel_act_reg <= 1'b0;
      end else if (rq_release) begin
        rd_mask_reg[rq_cell_reg] <= 1'b1;
        rd_count_reg <= rd_count_reg + 1'b1;
        freed_reg[rd_count_reg[CELL_W-1:0]*CELL_W+:CELL_W] <= rq_pos;
      end

      scrub_reg <= (scrub_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : scrub_reg + 1'b1;

      if (flush) begin
        wr_act_reg <= 1'b0;
        wr_refill_reg <= 1'b0;
        rf_act_reg <= 1'b0;
        rel_act_reg <= 1'b0;
        rel_over_reg <= 1'b0;
      end
    end
  end

  // WRITE BUFFER
  // verilator lint_off UNUSEDSIGNAL
  // Ready and count are watched by the bound checker only.
  wire buf_ready;
  wire [$clog2(BUF_DEPTH):0] buf_count;
  // verilator lint_on UNUSEDSIGNAL
  wire buf_valid;
  wire [BUF_W-1:0] buf_data;
  wire buf_pop;

  wire [ADDR_W-1:0] w_addr = {
    (in_refill ? rel_slot_reg : (w_first ? w_slot : wr_slot_reg)), w_pos, ing_wr_word
  };

  euf_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(BUF_DEPTH)
  ) u_wbuf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(w_enqueue),
      .wr_ready(buf_ready),
      .wr_data ({w_addr, ing_wr_data}),
      .rd_valid(buf_valid),
      .rd_ready(buf_pop),
      .rd_data (buf_data),
      .count   (buf_count)
  );

  // RAM PORT
  // Reads take the port and a buffered write waits. Each read occupies two cycles.
  reg rd1_valid_reg;
  reg [ADDR_W-1:0] rd1_addr_reg;
  reg rsp_valid_reg;
  reg rsp_hit_reg;
  reg rsp_last_reg;

  wire [ADDR_W-1:0] rd0_addr = {rq_slot, rq_pos, 1'b0};
  wire ram_read = rq_hit || rd1_valid_reg;
  assign buf_pop = buf_valid && !ram_read;
  wire [ADDR_W-1:0] ram_addr_sel = rq_hit ? rd0_addr :
      (rd1_valid_reg ? rd1_addr_reg : buf_data[WORD_W+:ADDR_W]);
  wire [WORD_W-1:0] ram_rdata;

  // The address and write data sit at zero between accesses, so the macro inputs move only
  // for a real access.
  wire ram_en = ram_read || buf_pop;
  wire ram_we = buf_pop;
  wire [ADDR_W-1:0] ram_addr = ram_en ? ram_addr_sel : {ADDR_W{1'b0}};
  wire [WORD_W-1:0] ram_wdata = ram_we ? buf_data[WORD_W-1:0] : {WORD_W{1'b0}};

  euf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // verilator lint_off UNUSEDSIGNAL
  wire [ADDR_W+WORD_W+1:0] obs_ram_in = {ram_en, ram_we, ram_addr, ram_wdata};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (!rst_n) begin
      rd1_valid_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
      rsp_hit_reg   <= 1'b0;
      rsp_last_reg  <= 1'b0;
    end else begin
      rd1_valid_reg <= rq_hit;
      rsp_valid_reg <= rq_valid_reg || rd1_valid_reg;
      rsp_hit_reg   <= rq_hit || rd1_valid_reg;
      rsp_last_reg  <= !rq_hit;
    end
  end

  always @(posedge clk) begin
    if (rq_hit) begin
      rd1_addr_reg <= {rq_slot, rq_pos, 1'b1};
    end
  end

  // BARRIER BITS
  localparam PART_W = TS_W / 4;

  `include "euf_ts_below.vh"

  wire q_held = (slot_state_reg[q_slot] == SL_CLOSED) && (slot_tag_reg[q_slot] == ptr_tag)
      && (slot_ghi_reg[q_slot] == ptr_group[GROUP_W-1:SLOT_W]) && !ptr_jump;
  wire q_pend = pend_armed && !split_below(ptr_ts, pend_cfg[`EUF_CFG_STS_LSB+:TS_W]);
  wire q_source = q_pend ? cfg_source(
      pend_cfg[`EUF_CFG_RUN_BIT], pend_cfg[`EUF_CFG_SRC_LSB+:2]
  ) : act_source;
  wire q_past = !ing_behind && !(ing_same && (ing_group <= ptr_group));
  wire q_expect = ing_behind || ing_same;

  reg [SLOTS-1:0] occupied;
  reg hold_near;
  integer near_index;

  always @(*) begin
    hold_near = 1'b0;
    for (near_index = 0; near_index < SLOTS; near_index = near_index + 1) begin
      occupied[near_index] = slot_state_reg[near_index] != SL_EMPTY;
      if (((slot_state_reg[near_index] == SL_FILL) || (slot_state_reg[near_index] == SL_CLOSED))
          && (slot_tag_reg[near_index] == ptr_tag)
          && ({slot_ghi_reg[near_index], near_index[SLOT_W-1:0]} >= ptr_group)) begin
        hold_near = 1'b1;
      end
    end
  end

  // OCCUPANCY
  // A held slot counts all 16 positions. The releasing slot counts its unread cells and the
  // cells its refill has written, and the slot being written counts the cells written so far.
  localparam CNT_W = $clog2(SLOTS * CELLS + 1);
  localparam FORCE_CELLS_ALL = SLOTS * CELLS - (CELLS - FORCE_CELLS);
  localparam [CNT_W-1:0] FORCE_LEVEL = FORCE_CELLS_ALL[CNT_W-1:0];
  localparam PAD_W = CNT_W - CELL_W - 1;

  wire [SLOTS-1:0] partial_slots = (wr_act_reg ? (one_slot << wr_slot_reg) : {SLOTS{1'b0}})
      | (rel_act_reg ? (one_slot << rel_slot_reg) : {SLOTS{1'b0}});
  wire [SLOTS-1:0] whole_slots = occupied & ~partial_slots;
  wire [CELLS-1:0] refill_cells = rf_act_reg ? rf_valid_reg : {CELLS{1'b0}};
  wire [POP_W-1:0] whole_sum = count_ones({{(POP_N - SLOTS) {1'b0}}, whole_slots});
  wire [POP_W-1:0] refill_sum = count_ones({{(POP_N - CELLS) {1'b0}}, refill_cells});
  localparam SUM_PAD_W = CNT_W - POP_W;

  wire [CELL_W:0] unread_count = rel_act_reg ? (CELLS[CELL_W:0] - rd_count_reg)
      : {(CELL_W + 1) {1'b0}};
  wire [CELL_W:0] writer_count = (wr_act_reg && !wr_refill_reg) ? wr_cells_reg
      : {(CELL_W + 1) {1'b0}};
  wire [CNT_W-1:0] held_cells = ({{SUM_PAD_W{1'b0}}, whole_sum} << CELL_W)
      + {{SUM_PAD_W{1'b0}}, refill_sum} + {{PAD_W{1'b0}}, unread_count}
      + {{PAD_W{1'b0}}, writer_count};

  // The level is registered so that FORCE reads a flop. It lags the staging by one cycle, which
  // is less than one word write.
  reg full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg <= 1'b0;
    end else begin
      full_reg <= held_cells >= FORCE_LEVEL;
    end
  end

  // A source reports nothing while the active configuration is stopped. A port that is down
  // still offers the groups it holds, so they are sent, but it never waits and has no stream
  // position to report.
  wire q_src = act_cfg[`EUF_CFG_RUN_BIT] && q_source;
  wire q_live = q_src && ing_up;

  assign stg_have  = q_src && q_held;
  assign stg_wait  = q_live && !q_past && !q_held;
  assign stg_near  = q_src && !ptr_jump && (hold_near || (ing_up && q_expect));
  assign stg_past  = q_live && q_past;
  assign stg_force = q_src && q_held && full_reg;

  // EVENTS AND OUTPUTS
  reg late_reg;
  reg overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      late_reg <= ing_wr_late || (w_take && w_stale) || scrub_free;
      overflow_reg <= w_drop_first || w_unsafe || end_lost;
    end
  end

  assign stg_rsp_valid = rsp_valid_reg;
  assign stg_rsp_hit = rsp_hit_reg;
  assign stg_rsp_last = rsp_last_reg;
  assign stg_rsp_data = ram_rdata;
  assign ev_late = late_reg;
  assign ev_overflow = overflow_reg;
  assign busy = (|occupied) || buf_valid || wr_act_reg || rq_valid_reg || rd1_valid_reg
      || rsp_valid_reg || rel_act_reg || v_live_reg;

endmodule
