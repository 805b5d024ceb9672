`include "euf_defs.vh"

module euf_mode_chk #(
    parameter int P    = 16,
    parameter int TILE = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [   `EUF_PHASE_W-1:0] phase,
    input logic                       rnd_run,
    input logic [   `EUF_KSLOT_W-1:0] rnd_slot,
    input logic                       rnd_start,
    input logic                       rnd_end,
    input logic [     `EUF_RND_W-1:0] rnd_num,
    input logic [      `EUF_TS_W-1:0] rnd_ts,
    input logic [   `EUF_GROUP_W-1:0] rnd_group,
    input logic [     `EUF_CFG_W-1:0] rnd_cfg,
    input logic                       rnd_close,
    input logic [     `EUF_RND_W-1:0] rnd_close_num,
    input logic [      `EUF_TS_W-1:0] ptr_ts,
    input logic [   `EUF_GROUP_W-1:0] ptr_group,
    input logic [    `EUF_MOVE_W-1:0] ptr_move,
    input logic [ `EUF_STG_SLOTS-1:0] rnd_group_sel,
    input logic                       cfg_activate,
    input logic                       st_commit_taken,
    input logic                       csr_commit,
    input logic [                1:0] cm_state,
    input logic [P+`EUF_NV_EXTRA-1:0] ntf_vec
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam logic [1:0] CM_IDLE = 2'd0;
  localparam logic [`EUF_PHASE_W-1:0] LAST_PHASE = '1;
  localparam logic [`EUF_KSLOT_W-1:0] LAST_SLOT = '1;
  localparam int ROUND_CYCLES = `EUF_SLOT_CYCLES * `EUF_ROUND_SLOTS;

  logic [`EUF_TS_W+`EUF_GROUP_W-1:0] ptr;
  assign ptr = {ptr_ts, ptr_group};

  // ROUND LAST SLOT TRACKING
  logic                  ended_q;
  logic [`EUF_RND_W-1:0] ended_num_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
      ended_num_q <= '0;
    end else if (rnd_end) begin
      ended_q <= 1'b1;
      ended_num_q <= rnd_num;
    end else if (rnd_close) begin
      ended_q <= 1'b0;
    end
  end

  // Properties that look back one cycle skip the first cycle after reset. The guard is in the
  // antecedent, because disable iff sees the value after this edge's update.
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  initial begin
    assert (TILE < P)
    else $error("euf_mode TILE %0d out of range for P %0d", TILE, P);
  end

  // TIME BASE
  a_phase_step :
  assert property (@(posedge clk) disable iff (chk_off)
      1'b1 |=> phase == $past(phase) + 1'b1);

  a_slot_step :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && rnd_run && $past(rnd_run) && phase == 0 && !rnd_start |-> rnd_slot == $past(rnd_slot) + 1'b1);

  a_slot_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && phase != 0 |-> $stable(rnd_slot) && $stable(rnd_run));

  a_start_slot :
  assert property (@(posedge clk) disable iff (chk_off)
      rnd_start |-> rnd_run && rnd_slot == 0 && phase == 0);

  a_run_ends_last :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && $fell(rnd_run) |-> $past(rnd_slot) == LAST_SLOT && $past(phase) == LAST_PHASE);

  a_end_pulse :
  assert property (@(posedge clk) disable iff (chk_off)
      rnd_end == (rnd_run && rnd_slot == LAST_SLOT && phase == LAST_PHASE));

  // ROUNDS NEVER OVERLAP
  a_start_after_last :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && rnd_start |-> $past(!rnd_run || rnd_slot == LAST_SLOT));

  a_no_overlap :
  assert property (@(posedge clk) disable iff (chk_off)
      rnd_start |=> !rnd_start [* ROUND_CYCLES - 1]);

  a_start_closes_previous :
  assert property (@(posedge clk) disable iff (chk_off)
      rnd_start && ended_q |-> rnd_close);

  a_round_fields_held :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && rnd_run && !rnd_start |-> $stable(rnd_num) && $stable(rnd_ts) && $stable(rnd_group)
      && $stable(rnd_cfg));

  // NO CLOSE BEFORE THE LAST SLOT
  a_close_after_last :
  assert property (@(posedge clk) disable iff (chk_off)
      rnd_close |-> ended_q && rnd_close_num == ended_num_q && phase == 0);

  // POINTER
  // The staging releases the slot that the pointer named in the cycle before a start.
  a_round_at_pointer :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && rnd_start |-> rnd_ts == $past(ptr_ts) && rnd_group == $past(ptr_group));

  a_ptr_at_decision :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && !$stable(ptr) |-> $past(phase) == LAST_PHASE);

  a_ptr_forward :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && !$stable(ptr) && !cfg_activate |-> ptr > $past(ptr));

  // The move reported to the staging is the one the pointer made at the last edge. Every move
  // that is not a load is one group or one frame on, and a load reports no move.
  logic [`EUF_TS_W-1:0] ptr_ts_prev;
  logic [`EUF_GROUP_W-1:0] ptr_group_prev;
  logic [`EUF_MOVE_W-1:0] move_seen;

  always_ff @(posedge clk) begin
    ptr_ts_prev <= ptr_ts;
    ptr_group_prev <= ptr_group;
  end

  always_comb begin
    if ((ptr_ts == ptr_ts_prev) && (ptr_group == ptr_group_prev + 1'b1)) begin
      move_seen = `EUF_MOVE_GROUP;
    end else if ((ptr_group == '0) && (ptr_ts == ptr_ts_prev + 64'd4)) begin
      move_seen = `EUF_MOVE_T4;
    end else if ((ptr_group == '0) && (ptr_ts == ptr_ts_prev + 64'd8)) begin
      move_seen = `EUF_MOVE_T8;
    end else begin
      move_seen = `EUF_MOVE_STAY;
    end
  end

  a_ptr_move :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && (ptr_move != `EUF_MOVE_STAY) |-> ptr_move == move_seen);

  a_ptr_move_known :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && !$stable(ptr) && !cfg_activate |-> (ptr_move != `EUF_MOVE_STAY)
      && (ptr_move == move_seen));

  a_ptr_move_stay :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && $stable(ptr) |-> ptr_move == `EUF_MOVE_STAY);

  // The staging's cell proof assumes these. The pointer holds while a round runs, a start
  // moves it one group on or from the last group of a frame to the next frame, and every move
  // is made at a decision with every done bit set.
  a_ptr_round_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && rnd_run && !rnd_start |-> $stable(ptr));

  a_ptr_start_move :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && rnd_start |-> (ptr_move != `EUF_MOVE_STAY) && (ptr_move == move_seen));

  a_ptr_frame_last :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && rnd_start && (ptr_move == `EUF_MOVE_T4 || ptr_move == `EUF_MOVE_T8)
      |-> $past(ptr_group[4:0]) == 5'h1F);

  a_ptr_move_done :
  assert property (@(posedge clk) disable iff (chk_off)
      rst_n_q && !$stable(ptr) |-> $past(phase == LAST_PHASE && (&ntf_vec[P-1:0])));

  a_group_sel :
  assert property (@(posedge clk) disable iff (chk_off)
      rnd_group_sel == (`EUF_STG_SLOTS'(1) << rnd_group[`EUF_STG_SLOT_W-1:0]));

  // COMMIT REQUESTS
  a_commit_idle :
  assert property (@(posedge clk) disable iff (chk_off)
      csr_commit && cm_state != CM_IDLE |-> st_commit_taken);

  a_commit_vec_idle :
  assert property (@(posedge clk) disable iff (chk_off)
      phase == LAST_PHASE && ntf_vec[P+`EUF_NV_COMMIT] |-> cm_state == CM_IDLE);

endmodule

bind euf_mode euf_mode_chk #(
    .P   (P),
    .TILE(TILE)
) u_mode_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .rnd_run        (rnd_run),
    .rnd_slot       (rnd_slot),
    .rnd_start      (rnd_start),
    .rnd_end        (rnd_end),
    .rnd_num        (rnd_num),
    .rnd_ts         (rnd_ts),
    .rnd_group      (rnd_group),
    .rnd_cfg        (rnd_cfg),
    .rnd_close      (rnd_close),
    .rnd_close_num  (rnd_close_num),
    .ptr_ts         (ptr_ts),
    .ptr_group      (ptr_group),
    .ptr_move       (ptr_move),
    .rnd_group_sel  (rnd_group_sel),
    .cfg_activate   (cfg_activate),
    .st_commit_taken(st_commit_taken),
    .csr_commit     (csr_commit),
    .cm_state       (cm_state_reg),
    .ntf_vec        (ntf_vec)
);
