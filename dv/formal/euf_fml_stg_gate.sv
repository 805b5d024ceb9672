// Staging proof harness with its clock gate free in every cycle without a wake.
`include "euf_defs.vh"
module euf_fml_stg_gate (
    input logic                       rst_n_free,
    input logic                       gate_free,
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
    input logic                       ing_up,
    input logic                       ing_behind,
    input logic                       ing_same,
    input logic [   `EUF_GROUP_W-1:0] ing_group,
    input logic [     `EUF_CFG_W-1:0] act_cfg,
    input logic [     `EUF_CFG_W-1:0] pend_cfg,
    input logic                       pend_armed,
    input logic                       halted,
    input logic                       vec_halt,
    input logic [                2:0] move_pick,
    input logic                       activate_pick,
    input logic                       rnd_end,
    input logic                       stg_rd_req,
    input logic [   `EUF_GROUP_W-1:0] stg_rd_group,
    input logic [      `EUF_TS_W-1:0] stg_rd_ts,
    input logic [`EUF_CELL_IDX_W-1:0] stg_rd_cell
);

  localparam int P = 4;
  localparam int STG_BYTES = 8192;  // smallest staging of the specification
  localparam int SLOTS = STG_BYTES / 2048;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int GHI_W = `EUF_GROUP_W - SLOT_W;
  localparam int TAG_W = `EUF_STG_TAG_W;
  localparam int TS_W = `EUF_TS_W;
  localparam int GROUP_W = `EUF_GROUP_W;
  localparam logic [1:0] SL_FILL = 2'd1;
  localparam logic [1:0] SL_CLOSED = 2'd2;

  // CLOCK
  // The clock gate needs the clock as a signal, so the proof steps on a global clock and the
  // design clock toggles on every step, two steps to a cycle.
  logic clk;

  euf_formal_clock u_clock (.clk(clk));

  // INPUT REGISTERS
  // The free inputs reach the staging through registers on the design clock, so they change
  // only at clock edges, as the outputs of the ingress, the mode unit and the injector do.
  logic rst_n_reg = 1'b0;
  logic gate_free_reg;
  logic wr_valid_reg;
  logic [`EUF_STG_WORD_W-1:0] wr_data_reg;
  logic [GROUP_W-1:0] wr_group_reg;
  logic [TAG_W-1:0] wr_tag_reg;
  logic [`EUF_CELL_IDX_W-1:0] wr_cell_reg;
  logic wr_word_reg;
  logic wr_abort_reg;
  logic wr_late_reg;
  logic nx_valid_reg;
  logic [GROUP_W-1:0] nx_group_reg;
  logic up_reg;
  logic behind_reg;
  logic same_reg;
  logic [GROUP_W-1:0] group_reg;
  logic [`EUF_CFG_W-1:0] act_cfg_reg;
  logic [`EUF_CFG_W-1:0] pend_cfg_reg;
  logic pend_armed_reg;
  logic halted_reg;
  logic vec_halt_reg;
  logic rnd_end_reg;
  logic rd_req_reg;
  logic [GROUP_W-1:0] rd_group_reg;
  logic [TS_W-1:0] rd_ts_reg;
  logic [`EUF_CELL_IDX_W-1:0] rd_cell_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n_free;
    gate_free_reg <= gate_free;
    wr_valid_reg <= ing_wr_valid;
    wr_data_reg <= ing_wr_data;
    wr_group_reg <= ing_wr_group;
    wr_tag_reg <= ing_wr_tag;
    wr_cell_reg <= ing_wr_cell;
    wr_word_reg <= ing_wr_word;
    wr_abort_reg <= ing_wr_abort;
    wr_late_reg <= ing_wr_late;
    nx_valid_reg <= ing_nx_valid;
    nx_group_reg <= ing_nx_group;
    up_reg <= ing_up;
    behind_reg <= ing_behind;
    same_reg <= ing_same;
    group_reg <= ing_group;
    act_cfg_reg <= act_cfg;
    pend_cfg_reg <= pend_cfg;
    pend_armed_reg <= pend_armed;
    halted_reg <= halted;
    vec_halt_reg <= vec_halt;
    rnd_end_reg <= rnd_end;
    rd_req_reg <= stg_rd_req;
    rd_group_reg <= stg_rd_group;
    rd_ts_reg <= stg_rd_ts;
    rd_cell_reg <= stg_rd_cell;
  end

  // CHECKS LIVE
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_reg) reset_seen_reg <= 1'b1;
  end

  wire live = reset_seen_reg && rst_n_reg;

  // MODE UNIT
  // The pointer stays, steps one group, moves to group 0 of the next frame at T = 4 or 8, or
  // loads the pending START_TS on an idle fabric, with cfg_activate in the next cycle. A round
  // start takes the group that the pointer held and steps it on. The move code and the round's
  // slot one-hot are registered with the move, as in the mode unit.
  localparam logic [2:0] PICK_STEP = 3'd1;
  localparam logic [2:0] PICK_START = 3'd2;
  localparam logic [2:0] PICK_FRAME4 = 3'd3;
  localparam logic [2:0] PICK_FRAME8 = 3'd4;
  localparam logic [2:0] PICK_START_FRAME4 = 3'd5;
  localparam logic [2:0] PICK_LOAD = 3'd6;

  logic [TS_W-1:0] ptr_ts_reg;
  logic [GROUP_W-1:0] ptr_group_reg;
  logic [`EUF_MOVE_W-1:0] ptr_move_reg;
  logic rnd_start_reg;
  logic [TS_W-1:0] rnd_ts_reg;
  logic [GROUP_W-1:0] rnd_group_reg;
  logic [`EUF_STG_SLOTS-1:0] rnd_group_sel_reg;
  logic activate_reg;

  wire idle_now = !act_cfg_reg[`EUF_CFG_RUN_BIT] || halted_reg || vec_halt_reg;
  wire pick_load = (move_pick == PICK_LOAD) && idle_now;
  wire pick_start = (move_pick == PICK_START) || (move_pick == PICK_START_FRAME4);
  wire pick_frame4 = (move_pick == PICK_FRAME4) || (move_pick == PICK_START_FRAME4);
  wire pick_frame8 = move_pick == PICK_FRAME8;
  wire pick_step = (move_pick == PICK_STEP) || (move_pick == PICK_START);

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ptr_ts_reg <= '0;
      ptr_group_reg <= '0;
      ptr_move_reg <= `EUF_MOVE_STAY;
      rnd_start_reg <= 1'b0;
      rnd_ts_reg <= '0;
      rnd_group_reg <= '0;
      rnd_group_sel_reg <= `EUF_STG_SLOTS'(1);
      activate_reg <= 1'b0;
    end else begin
      rnd_start_reg <= pick_start;
      activate_reg <= pick_load || activate_pick;
      ptr_move_reg <= `EUF_MOVE_STAY;
      if (pick_start) begin
        rnd_ts_reg <= ptr_ts_reg;
        rnd_group_reg <= ptr_group_reg;
        rnd_group_sel_reg <= `EUF_STG_SLOTS'(1) << ptr_group_reg[`EUF_STG_SLOT_W-1:0];
      end
      if (pick_load) begin
        ptr_ts_reg <= pend_cfg_reg[`EUF_CFG_STS_LSB+:TS_W];
        ptr_group_reg <= '0;
      end else if (pick_frame4 || pick_frame8) begin
        ptr_ts_reg <= ptr_ts_reg + (pick_frame8 ? 64'd8 : 64'd4);
        ptr_group_reg <= '0;
        ptr_move_reg <= pick_frame8 ? `EUF_MOVE_T8 : `EUF_MOVE_T4;
      end else if (pick_step) begin
        ptr_group_reg <= ptr_group_reg + 1'b1;
        ptr_move_reg <= `EUF_MOVE_GROUP;
      end
    end
  end

  always @(*) begin
    if (live && pick_step) begin
      a_env_step_in_frame : assume (ptr_group_reg != '1);
    end
  end

  // INGRESS PROTOCOL
  // A first cell follows the announcement of its group by three or more cycles, with no other
  // announcement between, and comes at most once. A LATE event comes only in the cycle after
  // an announcement, and it or an abort ends the wait for the first cell without one.
  logic ann_pending_reg;
  logic [1:0] ann_age_reg;
  logic [GROUP_W-1:0] ann_group_reg;

  wire wr_head = wr_valid_reg && !wr_word_reg && (wr_cell_reg == '0);

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ann_pending_reg <= 1'b0;
      ann_age_reg <= '0;
    end else if (nx_valid_reg) begin
      ann_pending_reg <= 1'b1;
      ann_age_reg <= '0;
      ann_group_reg <= nx_group_reg;
    end else begin
      if (wr_head || wr_late_reg || wr_abort_reg) begin
        ann_pending_reg <= 1'b0;
      end
      if (ann_age_reg != 2'd3) begin
        ann_age_reg <= ann_age_reg + 1'b1;
      end
    end
  end

  always @(*) begin
    if (live) begin
      a_env_head_announced : assume (!wr_head || (ann_pending_reg && (ann_age_reg >= 2'd2)
          && !nx_valid_reg && (wr_group_reg == ann_group_reg)));
      a_env_one_announcement : assume (!nx_valid_reg || !ann_pending_reg);
      a_env_late_next : assume (!wr_late_reg || (ann_pending_reg && (ann_age_reg == 2'd0)));
    end
  end

  // CLOCK GATE
  // The gate opens on the staging's wake lines as the tile forms them, in reset, and at random
  // in any other cycle.
  wire stg_rsp_valid;
  wire stg_rsp_hit;
  wire stg_rsp_last;
  wire [`EUF_STG_WORD_W-1:0] stg_rsp_data;
  wire stg_have;
  wire stg_wait;
  wire stg_near;
  wire stg_past;
  wire stg_force;
  wire ev_late;
  wire ev_overflow;
  wire busy;
  wire clk_stg;

  wire stg_wake = busy || wr_valid_reg || nx_valid_reg || wr_abort_reg || wr_late_reg || ev_late
      || ev_overflow || rd_req_reg;
  wire stg_en = !rst_n_reg || stg_wake || gate_free_reg;

  euf_cg u_cg_stg (
      .clk    (clk),
      .en     (stg_en),
      .test_en(1'b0),
      .gclk   (clk_stg)
  );

  // DESIGN
  euf_stg #(
      .P(P),
      .TILE(0),
      .STG_BYTES(STG_BYTES)
  ) u_stg (
      .clk          (clk_stg),
      .rst_n        (rst_n_reg),
      .ing_wr_valid (wr_valid_reg),
      .ing_wr_data  (wr_data_reg),
      .ing_wr_group (wr_group_reg),
      .ing_wr_tag   (wr_tag_reg),
      .ing_wr_cell  (wr_cell_reg),
      .ing_wr_word  (wr_word_reg),
      .ing_wr_abort (wr_abort_reg),
      .ing_wr_late  (wr_late_reg),
      .ing_nx_valid (nx_valid_reg),
      .ing_nx_group (nx_group_reg),
      .ing_up       (up_reg),
      .ing_behind   (behind_reg),
      .ing_same     (same_reg),
      .ing_group    (group_reg),
      .act_cfg      (act_cfg_reg),
      .pend_cfg     (pend_cfg_reg),
      .pend_armed   (pend_armed_reg),
      .cfg_activate (activate_reg),
      .halted       (halted_reg),
      .vec_halt     (vec_halt_reg),
      .ptr_ts       (ptr_ts_reg),
      .ptr_group    (ptr_group_reg),
      .ptr_move     (ptr_move_reg),
      .rnd_start    (rnd_start_reg),
      .rnd_end      (rnd_end_reg),
      .rnd_ts       (rnd_ts_reg),
      .rnd_group    (rnd_group_reg),
      .rnd_group_sel(rnd_group_sel_reg),
      .stg_rd_req   (rd_req_reg),
      .stg_rd_group (rd_group_reg),
      .stg_rd_ts    (rd_ts_reg),
      .stg_rd_cell  (rd_cell_reg),
      .stg_rsp_valid(stg_rsp_valid),
      .stg_rsp_hit  (stg_rsp_hit),
      .stg_rsp_last (stg_rsp_last),
      .stg_rsp_data (stg_rsp_data),
      .stg_have     (stg_have),
      .stg_wait     (stg_wait),
      .stg_near     (stg_near),
      .stg_past     (stg_past),
      .stg_force    (stg_force),
      .ev_late      (ev_late),
      .ev_overflow  (ev_overflow),
      .busy         (busy)
  );

  // HISTORY ON THE FREE CLOCK
  // Whether the staging clock ran at the last edge, and the pointer and the pointer-jump
  // judgement of the cycle before.
  logic edge_open_reg = 1'b0;
  logic [TS_W-1:0] ptr_ts_prev_reg;
  logic [GROUP_W-1:0] ptr_group_prev_reg;
  logic jump_prev_reg;
  logic back_prev_reg;
  logic idle_prev_reg;

  always @(posedge clk) begin
    edge_open_reg <= stg_en;
    ptr_ts_prev_reg <= ptr_ts_reg;
    ptr_group_prev_reg <= ptr_group_reg;
    jump_prev_reg <= u_stg.jump_ahead_next;
    back_prev_reg <= u_stg.back_ahead_next;
    idle_prev_reg <= u_stg.idle_ahead_next;
  end

  logic after_reset_reg = 1'b0;

  always @(posedge clk) after_reset_reg <= live;

  // PROPERTIES
  wire [SLOT_W-1:0] rnd_slot = rnd_group_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] q_prev = ptr_group_prev_reg[SLOT_W-1:0];
  wire [1:0] scrub_state = u_stg.u_slots.scrub_age_state_reg;
  wire start_fresh = (u_stg.u_slots.slot_state_reg[rnd_slot] == SL_CLOSED)
      && (u_stg.u_slots.slot_tag_reg[rnd_slot] == rnd_ts_reg[TAG_W-1:0])
      && (u_stg.u_slots.slot_ghi_reg[rnd_slot] == rnd_group_reg[GROUP_W-1:SLOT_W]);
  wire ready_fresh = (u_stg.u_slots.slot_state_reg[q_prev] == SL_CLOSED)
      && (u_stg.u_slots.slot_tag_reg[q_prev] == ptr_ts_prev_reg[TAG_W-1:0])
      && (u_stg.u_slots.slot_ghi_reg[q_prev] == ptr_group_prev_reg[GROUP_W-1:SLOT_W]);

  always @(*) begin
    if (live && after_reset_reg) begin
      // A round start meets the slot of the round's group, and it starts exactly when that
      // slot is closed and holds the group, with the staging clocked at that edge.
      a_start_slot : assert (!u_stg.start_hit
          || ((u_stg.v_start == (rnd_slot == u_stg.v_slot))
          && (u_stg.u_slots.view_start == (rnd_slot == u_stg.u_slots.view_slot))));
      a_scrub_start : assert (!(rnd_start_reg && u_stg.u_slots.scrub_age_keep_reg
          && ((scrub_state == SL_FILL) || (scrub_state == SL_CLOSED)))
          || (u_stg.u_slots.scrub_start == (rnd_slot == u_stg.u_slots.scrub_age_slot_reg)));
      a_start_fresh : assert (!rnd_start_reg
          || ((u_stg.start_hit == start_fresh) && (!start_fresh || stg_en)));
      // From an announcement that no flush voids to its first cell the staging waits busy,
      // its view names the announced slot, and the first cell decides from registers of the
      // cycle before, so the staging clock ran at the last edge. A load decides from the
      // pointer-jump judgement of the cycle before.
      a_wait : assert (!(ann_pending_reg && !u_stg.v_void_reg && !nx_valid_reg)
          || u_stg.v_live_reg);
      a_look_announced : assert (!(ann_pending_reg && !u_stg.v_void_reg && !nx_valid_reg
          && (ann_age_reg == 2'd0)) || (u_stg.u_slots.look_valid_reg
          && (u_stg.u_slots.look_slot_reg == ann_group_reg[SLOT_W-1:0])));
      a_view_announced : assert (!(ann_pending_reg && !u_stg.v_void_reg && !nx_valid_reg
          && (ann_age_reg != 2'd0)) || (u_stg.v_slot == ann_group_reg[SLOT_W-1:0]));
      a_first_clocked : assert (!u_stg.w_first || edge_open_reg);
      a_ahead_current : assert ((u_stg.jump_ahead_reg == jump_prev_reg)
          && (u_stg.idle_ahead_reg == idle_prev_reg)
          && (!idle_prev_reg || (u_stg.back_ahead_reg == back_prev_reg)));
      // helpers
      h_ready : assert (u_stg.u_slots.start_ready_reg == ready_fresh);
      h_view_sel : assert (u_stg.u_slots.v_sel_reg == (SLOTS'(1) << u_stg.v_slot));
      h_writer_sel : assert (u_stg.u_slots.wr_sel_reg == (SLOTS'(1) << u_stg.wr_slot_reg));
      h_release_sel : assert (u_stg.u_slots.rel_sel_reg == (SLOTS'(1) << u_stg.rel_slot_reg));
      h_scrub_sel : assert (u_stg.u_slots.scrub_sel_reg
          == (SLOTS'(1) << u_stg.u_slots.scrub_age_slot_reg));
      h_group_sel : assert (rnd_group_sel_reg
          == (`EUF_STG_SLOTS'(1) << rnd_group_reg[`EUF_STG_SLOT_W-1:0]));
      h_start_ptr : assert (!rnd_start_reg || ((rnd_group_reg == ptr_group_prev_reg)
          && (rnd_ts_reg == ptr_ts_prev_reg)));
    end
  end

endmodule
