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
    input  wire [    `EUF_MOVE_W-1:0] ptr_move,
    input  wire                       rnd_start,
    input  wire                       rnd_end,
    // verilator lint_off UNUSEDSIGNAL
    // The start is looked up at the pointer a cycle ahead, so only the slot bits are used, and
    // the checker compares the group with that lookup.
    input  wire [      `EUF_TS_W-1:0] rnd_ts,
    input  wire [   `EUF_GROUP_W-1:0] rnd_group,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [ `EUF_STG_SLOTS-1:0] rnd_group_sel,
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
    output wire                       stg_flush,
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
  localparam FORCE_CELLS = 12;  // cells of the group being written when force is raised
  localparam JUMP_W = 12;  // a pointer move of 2**JUMP_W or more, or backward, flushes
  localparam JUMP_HI_W = `EUF_TS_W - JUMP_W;

  localparam [1:0] SL_EMPTY = 2'd0;
  localparam [1:0] SL_FILL = 2'd1;
  localparam [1:0] SL_CLOSED = 2'd2;
  localparam [1:0] SL_RELEASE = 2'd3;

  localparam [MAP_W-1:0] MAP_IDENTITY = 64'hFEDC_BA98_7654_3210;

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

  // WRITER, REFILL AND RELEASE STATE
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
  // can move the pointer backward or far: it loads (START_TS, 0), and cfg_activate is high in
  // the next cycle. Every other move is one group or one frame forward. Both the move from the
  // pointer to the pending START_TS and the idle condition are therefore registered one cycle
  // ahead, and the jump needs no comparison with the pointer that has just moved.
  // The pointer, START_TS and the idle condition move while the staging clock may be off, so
  // the unit asks for its clock (busy) in every cycle in which either register differs from
  // its next value. Each register therefore holds the value of the cycle before, as on the
  // free clock, whenever it is used, however long the clock was off.
  wire [TAG_W-1:0] ptr_tag = ptr_ts[TAG_W-1:0];
  wire [TS_W-1:0] pend_sts = pend_cfg[`EUF_CFG_STS_LSB+:TS_W];
  wire sts_borrow = pend_sts[JUMP_W-1:0] < ptr_ts[JUMP_W-1:0];
  wire sts_hi_same = pend_sts[TS_W-1:JUMP_W] == ptr_ts[TS_W-1:JUMP_W];
  wire sts_hi_next = successor(pend_sts[TS_W-1:JUMP_W], ptr_ts[TS_W-1:JUMP_W]);
  wire sts_lo_same = pend_sts[JUMP_W-1:0] == ptr_ts[JUMP_W-1:0];
  wire jump_ahead_next = sts_borrow ? !sts_hi_next : !sts_hi_same;
  wire back_ahead_next = sts_lo_same && sts_hi_same && (ptr_group != {GROUP_W{1'b0}});
  wire idle_ahead_next = !act_cfg[`EUF_CFG_RUN_BIT] || halted || vec_halt;
  reg jump_ahead_reg;
  reg back_ahead_reg;  // a load would move back within the pointer's own frame
  reg idle_ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      jump_ahead_reg <= 1'b0;
      back_ahead_reg <= 1'b0;
      idle_ahead_reg <= 1'b0;
    end else begin
      jump_ahead_reg <= jump_ahead_next;
      back_ahead_reg <= back_ahead_next;
      idle_ahead_reg <= idle_ahead_next;
    end
  end

  // The backward judgement changes with every group of the START_TS frame, so it asks for the
  // clock only on an idle fabric, where it is used. The pointer stands still there, and the
  // edge on which the fabric turns idle updates it with the rest.
  wire ahead_moving = (jump_ahead_reg != jump_ahead_next) || (idle_ahead_reg != idle_ahead_next)
      || (idle_ahead_next && (back_ahead_reg != back_ahead_next));

  wire ptr_jump = cfg_activate && idle_ahead_reg && (jump_ahead_reg || back_ahead_reg);
  wire ptr_load = cfg_activate && idle_ahead_reg;

  wire act_source = cfg_source(act_cfg[`EUF_CFG_RUN_BIT], act_cfg[`EUF_CFG_SRC_LSB+:2]);
  wire flush = ptr_jump || (cfg_activate && !act_source);

  // RELEASE START
  // A round starts for the group that the pointer held in the cycle before, so whether its
  // slot is closed and holds it is registered from the slot at the pointer (start_ready_reg,
  // in the slot table). A flush in the same cycle empties the slot and ends the release after
  // the start, so the start needs no flush term.
  wire start_ready;
  wire [SLOT_W-1:0] start_slot = rnd_group[SLOT_W-1:0];
  wire start_hit = rnd_start && start_ready;
  wire do_start = start_hit;

  // WRITER SLOT VIEW
  // The slot table keeps a registered view of the slot of the announced group (v_*), which the
  // first cell decides from.
  // verilator lint_off UNUSEDSIGNAL
  // The view's slot and its comparison with the round's slot are for the checker and the
  // bench, since a first cell tells a start on its slot from v_at_ptr.
  wire [SLOT_W-1:0] v_slot;
  wire v_start;
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] v_state;
  wire [MAP_W-1:0] v_map;
  wire v_map_ok;
  wire v_older_now;
  wire v_at_ptr;
  reg v_live_reg;  // announced, first cell not yet taken
  reg v_void_reg;  // the announced group was judged before a flush

  // WRITER
  wire [SLOT_W-1:0] w_slot = ing_wr_group[SLOT_W-1:0];
  wire [GHI_W-1:0] w_ghi = ing_wr_group[GROUP_W-1:SLOT_W];
  // The ingress judges a first beat against the pointer in force in its own cycle, so a group
  // announced up to the flush cycle had its first beat before the pointer load and belongs to
  // the stream position the flush has left. Its first cell is ignored without an event, and so
  // is the rest of the group, since the writer is then idle. Otherwise its tag could alias a
  // group of the new position. A first cell that lands in the flush cycle itself is undone by
  // the flush, and the event registers below drop its event. A group whose first beat falls in
  // the cycle after the load or later is judged against the loaded pointer and is announced
  // after the flush, so it is kept when it is on time.
  wire w_head = ing_wr_valid && !ing_wr_word && (ing_wr_cell == {CELL_W{1'b0}});
  wire w_first = w_head && !v_void_reg;
  wire w_next = ing_wr_valid && !w_head && wr_act_reg;

  // The slot a round starts on this cycle counts as releasing, so a group arriving into it
  // takes the refill path and finds read 0 not yet made. A round starts for the group that the
  // pointer held in the cycle before, and only on a slot that holds it, so it starts on the
  // view's slot exactly when the view holds that group (v_at_ptr). That bit is registered with
  // the view's ages, which are current at every first cell.
  wire w_start = start_hit && v_at_ptr;
  wire [1:0] w_state = w_start ? SL_RELEASE : v_state;
  wire w_held = (w_state == SL_FILL) || (w_state == SL_CLOSED);
  // The age is taken against the pointer in force in this cycle. The slot table registers it
  // against the pointer of the cycle before and against each pointer that a move can bring,
  // and picks by the move that the mode unit reports for the last edge (see v_older_now).
  wire w_stale = w_held && v_older_now;
  wire w_take = w_first && ((w_state == SL_EMPTY) || w_stale);
  wire w_refill_ok = rel_act_reg && (rel_slot_reg == w_slot) && !rf_act_reg && v_map_ok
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
  wire [CELL_W-1:0] map_pos = (w_first && !v_map_ok) ? ing_wr_cell
      : v_map[ing_wr_cell*CELL_W+:CELL_W];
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

  // READ REQUEST
  // The slot table looks the request up and decides in the next cycle whether the read is
  // made (rq_release) and hits.
  wire rq_release;
  wire rq_hit;
  wire [CELL_W-1:0] rq_pos;

  reg rq_valid_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The request's tag and high group bits are kept for the read owner check only.
  reg [GROUP_W-1:0] rq_group_reg;
  reg [TAG_W-1:0] rq_tag_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [CELL_W-1:0] rq_cell_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_reg <= 1'b0;
    end else begin
      rq_valid_reg <= stg_rd_req;
    end
  end

  always @(posedge clk) begin
    if (stg_rd_req) begin
      rq_group_reg <= stg_rd_group;
      rq_tag_reg   <= stg_rd_ts[TAG_W-1:0];
      rq_cell_reg  <= stg_rd_cell;
    end
  end

  wire [SLOT_W-1:0] rq_slot = rq_group_reg[SLOT_W-1:0];

  // SLOT TABLE
  wire [SLOT_W-1:0] nx_slot = ing_nx_group[SLOT_W-1:0];
  wire scrub_free;
  wire q_match;
  wire q_fill;
  wire [SLOTS-1:0] occupied;
  wire hold_near;

  euf_stg_slots #(
      .STG_BYTES(STG_BYTES)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .ing_wr_tag    (ing_wr_tag),
      .ing_wr_cell   (ing_wr_cell),
      .ing_wr_late   (ing_wr_late),
      .w_slot        (w_slot),
      .w_ghi         (w_ghi),
      .w_first       (w_first),
      .w_stale       (w_stale),
      .w_take        (w_take),
      .w_refill      (w_refill),
      .w_commit      (w_commit),
      .w_close       (w_close),
      .w_abort       (w_abort),
      .wr_act        (wr_act_reg),
      .wr_refill     (wr_refill_reg),
      .wr_slot       (wr_slot_reg),
      .rf_tag        (rf_tag_reg),
      .rf_ghi        (rf_ghi_reg),
      .rf_tag_next   (rf_tag_next),
      .rf_ghi_next   (rf_ghi_next),
      .rf_valid_next (rf_valid_next),
      .rf_closed_next(rf_closed_next),
      .rnd_start     (rnd_start),
      .start_slot    (start_slot),
      .do_start      (do_start),
      .rel_slot      (rel_slot_reg),
      .end_now       (end_now),
      .end_keep      (end_keep),
      .rd_complete   (rd_complete),
      .rd_mask       (rd_mask_reg),
      .freed         (freed_reg),
      .rq_cell       (rq_cell_reg),
      .rel_act       (rel_act_reg),
      .flush         (flush),
      .ing_nx_valid  (ing_nx_valid),
      .stg_rd_req    (stg_rd_req),
      .rq_valid      (rq_valid_reg),
      .rq_slot       (rq_slot),
      .nx_slot       (nx_slot),
      .stg_rd_group  (stg_rd_group),
      .stg_rd_tag    (stg_rd_ts[TAG_W-1:0]),
      .stg_rd_cell   (stg_rd_cell),
      .ptr_tag       (ptr_tag),
      .ptr_group     (ptr_group),
      .ptr_move      (ptr_move),
      .pend_tag      (pend_sts[TAG_W-1:0]),
      .ptr_load      (ptr_load),
      .rnd_group_sel (rnd_group_sel),
      .start_ready   (start_ready),
      .v_slot        (v_slot),
      .v_state       (v_state),
      .v_map         (v_map),
      .v_map_ok      (v_map_ok),
      .v_older_now   (v_older_now),
      .v_start       (v_start),
      .v_at_ptr      (v_at_ptr),
      .scrub_free    (scrub_free),
      .rq_release    (rq_release),
      .rq_hit        (rq_hit),
      .rq_pos        (rq_pos),
      .q_match       (q_match),
      .q_fill        (q_fill),
      .occupied      (occupied),
      .hold_near     (hold_near)
  );

  // WRITER VIEW REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      v_live_reg <= 1'b0;
      v_void_reg <= 1'b0;
    end else begin
      // Void announcements
      if (flush) begin
        v_void_reg <= 1'b1;
      end else if (ing_nx_valid) begin
        v_void_reg <= 1'b0;
      end

      // The wait also ends at a flush, because a port that the activation removes never
      // delivers the first cell or an abort, and the wait holds the staging clock on. The
      // ingress announces a group before it judges it, and the LATE event of a group judged
      // late, in the cycle after the announcement, ends the wait as well.
      if (ing_nx_valid && !flush) begin
        v_live_reg <= 1'b1;
      end else if (w_head || ing_wr_abort || ing_wr_late || flush) begin
        v_live_reg <= 1'b0;
      end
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

      if (flush) begin
        wr_act_reg <= 1'b0;
        wr_refill_reg <= 1'b0;
        rf_act_reg <= 1'b0;
        rel_act_reg <= 1'b0;
        rel_over_reg <= 1'b0;
      end
    end
  end

  // RAM PORT
  wire [ADDR_W-1:0] w_addr = {
    (in_refill ? rel_slot_reg : (w_first ? w_slot : wr_slot_reg)), w_pos, ing_wr_word
  };
  wire buf_valid;
  wire rd1_valid;
  // verilator lint_off UNUSEDSIGNAL
  wire [ADDR_W+WORD_W+1:0] obs_ram_in;
  // verilator lint_on UNUSEDSIGNAL

  euf_stg_port #(
      .STG_BYTES(STG_BYTES)
  ) u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .w_enqueue (w_enqueue),
      .w_addr    (w_addr),
      .w_data    (ing_wr_data),
      .rq_valid  (rq_valid_reg),
      .rq_hit    (rq_hit),
      .rq_slot   (rq_slot),
      .rq_pos    (rq_pos),
      .buf_valid (buf_valid),
      .rd1_valid (rd1_valid),
      .rsp_valid (stg_rsp_valid),
      .rsp_hit   (stg_rsp_hit),
      .rsp_last  (stg_rsp_last),
      .rsp_data  (stg_rsp_data),
      .obs_ram_in(obs_ram_in)
  );

  // BARRIER BITS
  localparam PART_W = TS_W / 4;

  `include "euf_ts_below.vh"

  wire q_held = q_match && !ptr_jump;
  wire q_pend = pend_armed && !split_below(ptr_ts, pend_cfg[`EUF_CFG_STS_LSB+:TS_W]);
  wire q_source = q_pend ? cfg_source(
      pend_cfg[`EUF_CFG_RUN_BIT], pend_cfg[`EUF_CFG_SRC_LSB+:2]
  ) : act_source;
  // The stream position passes a group at its last beat, a cycle before its last word closes
  // the slot, and a refill is decided only at the end of its release. The staging still
  // writing q therefore counts as expecting it, so the pointer never passes a group that is
  // about to be held. A flush empties both.
  wire q_refill = rf_act_reg && (rel_slot_reg == ptr_group[SLOT_W-1:0]) && (rf_tag_reg == ptr_tag)
      && (rf_ghi_reg == ptr_group[GROUP_W-1:SLOT_W]);
  wire q_open = (q_fill || q_refill) && !ptr_jump;
  wire q_past = !q_open && !ing_behind && !(ing_same && (ing_group <= ptr_group));
  wire q_expect = ing_behind || ing_same;

  // OCCUPANCY
  // A held slot counts all 16 positions. The releasing slot counts its unread cells and the
  // cells its refill has written, and the slot being written counts the cells written so far.
  localparam CNT_W = $clog2(SLOTS * CELLS + 1);
  localparam FORCE_CELLS_ALL = SLOTS * CELLS - (CELLS - FORCE_CELLS);
  localparam [CNT_W-1:0] FORCE_LEVEL = FORCE_CELLS_ALL[CNT_W-1:0];
  localparam PAD_W = CNT_W - CELL_W - 1;

  wire [SLOTS-1:0] one_slot = {{(SLOTS - 1) {1'b0}}, 1'b1};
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

  // In the flush cycle of a jump the held groups leave NEAR, and so does a stream behind the
  // loaded frame, which sets WAIT there anyway. A stream inside the loaded frame keeps it, or a
  // backward load within a frame would see PAST alone and move on to the next frame.
  wire near_stream = ing_up && (ptr_jump ? ing_same : q_expect);

  assign stg_have  = q_src && q_held;
  assign stg_wait  = q_live && !q_past && !q_held;
  assign stg_near  = q_src && ((hold_near && !ptr_jump) || near_stream);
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
      // A flush empties the staging without an event, so whatever the writer or a release
      // meets in the flush cycle counts nothing.
      late_reg <= ing_wr_late || (w_take && w_stale && !flush) || scrub_free;
      overflow_reg <= (w_drop_first || w_unsafe || end_lost) && !flush;
    end
  end

  assign ev_late = late_reg;
  assign ev_overflow = overflow_reg;
  assign busy = (|occupied) || buf_valid || wr_act_reg || rq_valid_reg || rd1_valid
      || stg_rsp_valid || rel_act_reg || v_live_reg || ahead_moving;

  assign stg_flush = flush;

endmodule
