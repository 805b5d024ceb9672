// Slot table of the skew buffer with its selects, the writer's registered view and the scrubber.
`include "euf_defs.vh"

module euf_stg_slots #(
    parameter STG_BYTES = 65536,
    parameter SLOTS     = STG_BYTES / 2048,
    parameter SLOT_W    = $clog2(SLOTS),
    parameter GHI_W     = `EUF_GROUP_W - SLOT_W
) (
    input wire clk,
    input wire rst_n,

    // WRITER
    input wire [ `EUF_STG_TAG_W-1:0] ing_wr_tag,
    input wire [`EUF_CELL_IDX_W-1:0] ing_wr_cell,
    input wire                       ing_wr_late,
    input wire [         SLOT_W-1:0] w_slot,
    input wire [          GHI_W-1:0] w_ghi,
    input wire                       w_first,
    input wire                       w_stale,
    input wire                       w_take,
    input wire                       w_refill,
    input wire                       w_commit,
    input wire                       w_close,
    input wire                       w_abort,
    input wire                       wr_act,
    input wire                       wr_refill,
    input wire [         SLOT_W-1:0] wr_slot,

    // REFILL AND RELEASE
    input wire [                  `EUF_STG_TAG_W-1:0] rf_tag,
    input wire [                           GHI_W-1:0] rf_ghi,
    input wire [                  `EUF_STG_TAG_W-1:0] rf_tag_next,
    input wire [                           GHI_W-1:0] rf_ghi_next,
    input wire [                `EUF_GROUP_CELLS-1:0] rf_valid_next,
    input wire                                        rf_closed_next,
    input wire                                        rnd_start,
    input wire [                          SLOT_W-1:0] start_slot,
    input wire                                        do_start,
    input wire [                          SLOT_W-1:0] rel_slot,
    input wire                                        end_now,
    input wire                                        end_keep,
    input wire                                        rd_complete,
    input wire [                `EUF_GROUP_CELLS-1:0] rd_mask,
    input wire [`EUF_GROUP_CELLS*`EUF_CELL_IDX_W-1:0] freed,
    input wire [                 `EUF_CELL_IDX_W-1:0] rq_cell,
    input wire                                        rel_act,
    input wire                                        flush,

    // LOOKUPS
    input wire                       ing_nx_valid,
    input wire                       stg_rd_req,
    input wire                       rq_valid,
    input wire [         SLOT_W-1:0] rq_slot,
    input wire [         SLOT_W-1:0] nx_slot,
    input wire [   `EUF_GROUP_W-1:0] stg_rd_group,
    input wire [ `EUF_STG_TAG_W-1:0] stg_rd_tag,
    input wire [`EUF_CELL_IDX_W-1:0] stg_rd_cell,
    input wire [ `EUF_STG_TAG_W-1:0] ptr_tag,
    input wire [   `EUF_GROUP_W-1:0] ptr_group,
    input wire [    `EUF_MOVE_W-1:0] ptr_move,
    input wire [ `EUF_STG_TAG_W-1:0] pend_tag,
    input wire                       ptr_load,
    input wire [ `EUF_STG_SLOTS-1:0] rnd_group_sel,

    // RESULTS
    output wire                                        start_ready,
    output wire [                          SLOT_W-1:0] v_slot,
    output wire [                                 1:0] v_state,
    output wire [`EUF_GROUP_CELLS*`EUF_CELL_IDX_W-1:0] v_map,
    output wire                                        v_map_ok,
    output wire                                        v_older_now,
    output wire                                        v_start,
    output wire                                        v_at_ptr,
    output wire                                        scrub_free,
    output wire                                        rq_release,
    output wire                                        rq_hit,
    output wire [                 `EUF_CELL_IDX_W-1:0] rq_pos,
    output wire                                        q_match,
    output wire                                        q_fill,
    output reg  [                           SLOTS-1:0] occupied,
    output reg                                         hold_near
);

  // CONSTANTS
  localparam GROUP_W = `EUF_GROUP_W;
  localparam TAG_W = `EUF_STG_TAG_W;
  localparam CELLS = `EUF_GROUP_CELLS;
  localparam CELL_W = `EUF_CELL_IDX_W;
  localparam MAP_W = CELLS * CELL_W;

  localparam [1:0] SL_EMPTY = 2'd0;
  localparam [1:0] SL_FILL = 2'd1;
  localparam [1:0] SL_CLOSED = 2'd2;
  localparam [1:0] SL_RELEASE = 2'd3;

  localparam [MAP_W-1:0] MAP_IDENTITY = 64'hFEDC_BA98_7654_3210;
  localparam [SLOT_W:0] SLOT_COUNT = SLOTS[SLOT_W:0];
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_COUNT[SLOT_W-1:0] - 1'b1;

  // HELPERS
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

  // SLOT STATE
  reg [1:0] slot_state_reg[0:SLOTS-1];
  reg [TAG_W-1:0] slot_tag_reg[0:SLOTS-1];
  reg [GHI_W-1:0] slot_ghi_reg[0:SLOTS-1];
  reg [CELLS-1:0] slot_valid_reg[0:SLOTS-1];
  reg [MAP_W-1:0] slot_map_reg[0:SLOTS-1];
  reg [SLOTS-1:0] map_ok_reg;  // the slot map is a permutation
  reg [SLOT_W-1:0] scrub_reg;

  // WRITER VIEW
  // The ingress announces the group of its next first cell three or more cycles ahead. The
  // slot is looked up then, and its copy follows every later update of that slot, so the first
  // cell decides from flops. The copy is complete two cycles after the announcement and its
  // age one cycle later, taken against the pointer of the cycle before. The wait for the first
  // cell keeps the staging busy, so those edges are clocked.
  wire [SLOT_W-1:0] q_slot = ptr_group[SLOT_W-1:0];
  wire [TAG_W-1:0] ptr_tag_t4 = ptr_tag + 16'd4;
  wire [TAG_W-1:0] ptr_tag_t8 = ptr_tag + 16'd8;
  reg [SLOT_W-1:0] v_slot_reg;
  reg [1:0] v_state_reg;
  reg [TAG_W-1:0] v_tag_reg;
  reg [GHI_W-1:0] v_ghi_reg;
  reg [MAP_W-1:0] v_map_reg;
  reg v_map_ok_reg;
  reg v_older_reg;
  reg v_older_load_reg;  // age against the pending START_TS, used after a load
  reg v_at_ptr_reg;  // the view's group is the pointer's, so a step passes it
  reg v_older_t4_reg;  // age against the next frame at T = 4, group 0
  reg v_older_t8_reg;  // age against the next frame at T = 8, group 0

  // READ LOOKUP
  // The request is looked up in its own cycle and the outcome registered, so the RAM address
  // comes from flops. A round started on the slot in that cycle counts as made with no read
  // yet. In the next cycle the release must still be open on the same slot, which covers a
  // release ending, restarting elsewhere or flushed at the edge between.
  wire [SLOT_W-1:0] lk_slot = stg_rd_group[SLOT_W-1:0];
  wire [1:0] lk_state = slot_state_reg[lk_slot];
  wire lk_match = (slot_tag_reg[lk_slot] == stg_rd_tag)
      && (slot_ghi_reg[lk_slot] == stg_rd_group[GROUP_W-1:SLOT_W]);
  wire lk_open = (lk_state == SL_RELEASE) && !rd_mask[stg_rd_cell];
  wire lk_starting = rnd_start && (start_slot == lk_slot) && (lk_state == SL_CLOSED);
  wire lk_release = lk_match && (lk_open || lk_starting);

  reg lk_release_reg;
  reg lk_valid_reg;
  reg [CELL_W-1:0] lk_pos_reg;

  always @(posedge clk) begin
    if (stg_rd_req) begin
      lk_release_reg <= lk_release;
      lk_valid_reg   <= slot_valid_reg[lk_slot][stg_rd_cell];
      lk_pos_reg     <= slot_map_reg[lk_slot][stg_rd_cell*CELL_W+:CELL_W];
    end
  end

  assign rq_release = rq_valid && rel_act && !end_now && (rel_slot == rq_slot) && lk_release_reg;
  assign rq_hit = rq_release && lk_valid_reg;
  assign rq_pos = lk_pos_reg;

  // SCRUBBER
  // Walks the slots one per cycle and frees held groups that the pointer has passed, in three
  // steps: the slot is read, its age is taken against the pointer, and the slot is freed. A
  // slot that any other update changes between the read and the free is passed over until its
  // next visit. The free yields to any other late event in its cycle so that ev_late counts
  // each group. A stale first cell is always taken, so w_first stands for w_take below.
  // A round start in the free cycle is compared with the round's group, which the mode unit
  // holds on the free clock, so the term holds whatever the staging clock did before.
  wire [SLOTS-1:0] one_slot = {{(SLOTS - 1) {1'b0}}, 1'b1};
  wire [SLOTS-1:0] slot_changed = (w_take ? (one_slot << w_slot) : {SLOTS{1'b0}})
      | ((w_commit || w_abort) ? (one_slot << wr_slot) : {SLOTS{1'b0}})
      | (do_start ? (one_slot << start_slot) : {SLOTS{1'b0}})
      | (end_now ? (one_slot << rel_slot) : {SLOTS{1'b0}}) | {SLOTS{flush}};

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

  wire scrub_own = wr_act && (wr_slot == scrub_age_slot_reg);
  wire scrub_start = rnd_start && (start_slot == scrub_age_slot_reg);
  wire scrub_hit = scrub_age_keep_reg && ((scrub_age_state_reg == SL_CLOSED)
      || ((scrub_age_state_reg == SL_FILL) && !scrub_own)) && scrub_age_older_reg && !scrub_start;
  wire scrub_block = ing_wr_late || (w_first && w_stale)
      || (w_first && (w_slot == scrub_age_slot_reg));
  assign scrub_free = scrub_hit && !scrub_block && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_reg <= {SLOT_W{1'b0}};
    end else begin
      scrub_reg <= (scrub_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : scrub_reg + 1'b1;
    end
  end

  // SLOT SELECTS
  // One-hot copies of the slot indices that the updates below use, so that no update waits
  // for a decoder. A take lands on the view's slot, which the checker holds equal to w_slot at
  // every first cell, and a start on the slot of the round's group. The mode unit registers
  // that slot one-hot over the largest staging on the free clock, and it is folded onto the
  // slots of this staging here, so the start select holds whatever the staging clock did at
  // the edges before.
  reg [SLOTS-1:0] wr_sel_reg;
  reg [SLOTS-1:0] rel_sel_reg;
  reg [SLOTS-1:0] v_sel_reg;
  reg [SLOTS-1:0] scrub_sel_reg;
  reg [SLOTS-1:0] start_sel;
  integer fold_index;

  always @(*) begin
    start_sel = {SLOTS{1'b0}};
    for (fold_index = 0; fold_index < `EUF_STG_SLOTS; fold_index = fold_index + 1) begin
      start_sel[fold_index%SLOTS] = start_sel[fold_index%SLOTS] | rnd_group_sel[fold_index];
    end
  end

  // SLOT AT THE POINTER
  // Whether the slot at the pointer holds the pointer's group, closed, after this edge's
  // updates, so that a round started at this edge finds it in start_ready_reg in the next
  // cycle. Every slot's tag and the tag that a release end writes are compared with the
  // pointer in parallel, and the last update of the edge to that slot selects the outcome, in
  // the order of the slot update (flush, release end, scrub, start, take, abort, close).
  // The tag of every slot is compared with the pointer's once (ptr_tag_eq), for the slot at
  // the pointer here and for the barrier bits below.
  wire [GHI_W-1:0] q_ghi = ptr_group[GROUP_W-1:SLOT_W];
  reg [SLOTS-1:0] ptr_tag_eq;
  reg [SLOTS-1:0] ptr_tag_match;
  reg [SLOTS-1:0] slot_closed;
  integer match_index;

  always @(*) begin
    for (match_index = 0; match_index < SLOTS; match_index = match_index + 1) begin
      ptr_tag_eq[match_index] = slot_tag_reg[match_index] == ptr_tag;
      ptr_tag_match[match_index] = ptr_tag_eq[match_index]
          && (slot_ghi_reg[match_index] == q_ghi);
      slot_closed[match_index] = slot_state_reg[match_index] == SL_CLOSED;
    end
  end

  wire q_tag_match = ptr_tag_match[q_slot];
  wire q_writer = !wr_refill && (wr_slot == q_slot);
  wire q_end = end_now && (rel_slot == q_slot);
  wire q_clear = (scrub_free && (scrub_age_slot_reg == q_slot))
      || (do_start && (start_slot == q_slot)) || (w_take && (w_slot == q_slot))
      || (w_abort && q_writer);
  wire q_close = w_close && q_writer;
  wire rf_match_new = (ing_wr_tag == ptr_tag) && (w_ghi == q_ghi);
  wire rf_match_old = (rf_tag == ptr_tag) && (rf_ghi == q_ghi);
  wire q_end_ready = end_keep && (rf_closed_next || !rd_complete)
      && (w_refill ? rf_match_new : rf_match_old);
  reg start_ready_reg;
  reg start_ready_next;

  always @(*) begin
    if (flush) begin
      start_ready_next = 1'b0;
    end else if (q_end) begin
      start_ready_next = q_end_ready;
    end else if (q_clear) begin
      start_ready_next = 1'b0;
    end else if (q_close) begin
      start_ready_next = q_tag_match;
    end else begin
      start_ready_next = slot_closed[q_slot] && q_tag_match;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      start_ready_reg <= 1'b0;
    end else begin
      start_ready_reg <= start_ready_next;
    end
  end

  // VIEW LOOKUP
  // The announced slot is read in the cycle of the announcement, together with the updates of
  // that edge to it. The state is settled there, and the new tag and map are taken in the next
  // cycle from the registers that hold them then (the refill's tag, the freed positions).
  wire nx_take = w_take && (w_slot == nx_slot);
  wire nx_end = end_now && (rel_slot == nx_slot);
  reg [1:0] nx_state;

  always @(*) begin
    nx_state = slot_state_reg[nx_slot];
    if (w_close && !wr_refill && (wr_slot == nx_slot)) begin
      nx_state = SL_CLOSED;
    end
    if (w_abort && !wr_refill && (wr_slot == nx_slot)) begin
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
          slot_valid_reg[slot_index][rq_cell] <= 1'b0;
        end

        if (w_commit && !wr_refill && wr_sel_reg[slot_index]) begin
          slot_valid_reg[slot_index][ing_wr_cell] <= 1'b1;
          if (w_close) begin
            slot_state_reg[slot_index] <= SL_CLOSED;
          end
        end

        if (w_abort && !wr_refill && wr_sel_reg[slot_index]) begin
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

        if (do_start && start_sel[slot_index]) begin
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
          slot_map_reg[slot_index] <= freed;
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

  // VIEW UPDATE
  // The view takes the looked-up slot and then applies each update of this edge that lands on
  // its slot, in the order of the slot update above, so after every edge it equals the slot.
  // The tag changes only by a take or a release end with a refill, neither of which can meet
  // the slot before its first cell.
  wire [TAG_W-1:0] look_tag = (look_end_reg && look_keep_reg) ? rf_tag
      : (look_take_reg ? look_take_tag_reg : look_tag_reg);
  wire [GHI_W-1:0] look_ghi = (look_end_reg && look_keep_reg) ? rf_ghi
      : (look_take_reg ? look_take_ghi_reg : look_ghi_reg);
  wire [MAP_W-1:0] look_map = look_end_reg ? freed
      : ((look_take_reg && !look_map_ok_reg) ? MAP_IDENTITY : look_map_reg);
  wire look_map_ok = look_end_reg ? (look_map_ok_reg && look_complete_reg)
      : (look_take_reg || look_map_ok_reg);

  wire [SLOT_W-1:0] view_slot = look_valid_reg ? look_slot_reg : v_slot_reg;
  wire view_start = start_slot == view_slot;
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
    if (w_close && !wr_refill && (wr_slot == view_slot)) begin
      view_state = SL_CLOSED;
    end
    if (w_abort && !wr_refill && (wr_slot == view_slot)) begin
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
    if (do_start && view_start) begin
      view_state = SL_RELEASE;
    end
    if (scrub_free && (scrub_age_slot_reg == view_slot)) begin
      view_state = SL_EMPTY;
    end

    // Release end
    if (end_now && (rel_slot == view_slot)) begin
      view_map = freed;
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
      v_slot_reg <= {SLOT_W{1'b0}};
      v_state_reg <= SL_EMPTY;
      v_tag_reg <= {TAG_W{1'b0}};
      v_ghi_reg <= {GHI_W{1'b0}};
      v_map_reg <= MAP_IDENTITY;
      v_map_ok_reg <= 1'b1;
      v_older_reg <= 1'b0;
      v_older_load_reg <= 1'b0;
      v_at_ptr_reg <= 1'b0;
      v_older_t4_reg <= 1'b0;
      v_older_t8_reg <= 1'b0;
    end else begin
      v_slot_reg <= view_slot;
      v_state_reg <= view_state;
      v_tag_reg <= view_tag;
      v_ghi_reg <= view_ghi;
      v_map_reg <= view_map;
      v_map_ok_reg <= view_map_ok;
      v_older_reg <= older(v_tag_reg, v_ghi_reg, v_slot_reg, ptr_tag, ptr_group);
      v_older_load_reg <= older(v_tag_reg, v_ghi_reg, v_slot_reg, pend_tag, {GROUP_W{1'b0}});
      v_at_ptr_reg <= (v_tag_reg == ptr_tag) && ({v_ghi_reg, v_slot_reg} == ptr_group);
      v_older_t4_reg <= older(v_tag_reg, v_ghi_reg, v_slot_reg, ptr_tag_t4, {GROUP_W{1'b0}});
      v_older_t8_reg <= older(v_tag_reg, v_ghi_reg, v_slot_reg, ptr_tag_t8, {GROUP_W{1'b0}});
    end
  end

  // AGE AGAINST THE POINTER IN FORCE
  // A first cell is judged against the pointer of its own cycle. The registered ages lag one
  // cycle, which matters only in the cycle after the pointer moved, so the age against each
  // pointer that the move can bring is registered as well, and the mode unit tells which move
  // the pointer made at the last edge. A load (cfg_activate on an idle fabric) brings
  // (START_TS, 0). A step or a start moves one group on, and the pointer passes the group it
  // held. A frame jump, or a step or start at the last group, brings (ts + T, 0) with T of 4
  // or 8 spectra. No other move happens between loads.
  wire move_t4 = ptr_move == `EUF_MOVE_T4;
  wire move_t8 = ptr_move == `EUF_MOVE_T8;
  wire move_g = ptr_move == `EUF_MOVE_GROUP;
  assign v_older_now = ptr_load ? v_older_load_reg
      : (move_t4 ? v_older_t4_reg
      : (move_t8 ? v_older_t8_reg
      : (v_older_reg || (move_g && v_at_ptr_reg))));

  // SELECT UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_sel_reg <= one_slot;
      rel_sel_reg <= one_slot;
      v_sel_reg <= one_slot;
      scrub_sel_reg <= one_slot;
    end else begin
      if (w_take || w_refill) begin
        wr_sel_reg <= one_slot << w_slot;
      end
      if (do_start) begin
        rel_sel_reg <= start_sel;
      end
      v_sel_reg <= one_slot << view_slot;
      scrub_sel_reg <= one_slot << scrub_rd_slot_reg;
    end
  end

  // BARRIER LOOKUPS
  assign q_match = slot_closed[q_slot] && q_tag_match;
  assign q_fill  = (slot_state_reg[q_slot] == SL_FILL) && q_tag_match;

  integer near_index;

  always @(*) begin
    hold_near = 1'b0;
    for (near_index = 0; near_index < SLOTS; near_index = near_index + 1) begin
      occupied[near_index] = slot_state_reg[near_index] != SL_EMPTY;
      if (((slot_state_reg[near_index] == SL_FILL) || (slot_state_reg[near_index] == SL_CLOSED))
          && ptr_tag_eq[near_index]
          && ({slot_ghi_reg[near_index], near_index[SLOT_W-1:0]} >= ptr_group)) begin
        hold_near = 1'b1;
      end
    end
  end

  // RESULTS
  assign start_ready = start_ready_reg;
  assign v_slot = v_slot_reg;
  assign v_state = v_state_reg;
  assign v_map = v_map_reg;
  assign v_map_ok = v_map_ok_reg;
  assign v_start = start_slot == v_slot_reg;
  assign v_at_ptr = v_at_ptr_reg;

endmodule
