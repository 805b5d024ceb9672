// Slot timer, release barrier and configuration commit, kept identical at every tile.
`include "euf_defs.vh"

module euf_mode #(
    parameter P    = 16,
    parameter TILE = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [     `EUF_CFG_W-1:0] cfg_shadow,
    input  wire [P+`EUF_NV_EXTRA-1:0] ntf_vec,
    output wire [P+`EUF_NV_EXTRA-1:0] ntf_own,
    output wire [   `EUF_PHASE_W-1:0] phase,
    input  wire                       inj_done,
    input  wire                       inj_tbl_bad,
    input  wire                       stg_have,
    input  wire                       stg_wait,
    input  wire                       stg_near,
    input  wire                       stg_past,
    input  wire                       stg_force,
    input  wire                       ejc_busy,
    input  wire                       ing_start_passed,
    input  wire                       ing_start_far,
    input  wire                       csr_commit,
    input  wire                       csr_halt,
    input  wire                       tile_fatal,
    output wire                       rnd_run,
    output wire [   `EUF_KSLOT_W-1:0] rnd_slot,
    output wire                       rnd_start,
    output wire                       rnd_end,
    output wire [     `EUF_RND_W-1:0] rnd_num,
    output wire [      `EUF_TS_W-1:0] rnd_ts,
    output wire [   `EUF_GROUP_W-1:0] rnd_group,
    output wire [     `EUF_CFG_W-1:0] rnd_cfg,
    output wire                       rnd_close,
    output wire [     `EUF_RND_W-1:0] rnd_close_num,
    output wire [      `EUF_TS_W-1:0] ptr_ts,
    output wire [   `EUF_GROUP_W-1:0] ptr_group,
    output wire [    `EUF_MOVE_W-1:0] ptr_move,
    output wire [ `EUF_STG_SLOTS-1:0] rnd_group_sel,
    output wire [     `EUF_CFG_W-1:0] act_cfg,
    output wire [     `EUF_CFG_W-1:0] pend_cfg,
    output wire                       pend_armed,
    output wire                       cfg_activate,
    output wire                       commit_win,
    output wire                       st_halted,
    output wire                       st_commit_taken,
    output wire                       st_commit_refused,
    output wire                       st_commit_applied,
    output wire [               31:0] round_count,
    output wire [               31:0] skip_count,
    output wire [P+`EUF_NV_EXTRA-1:0] obs_vec_taken
);

  // CONSTANTS
  localparam NV = P + `EUF_NV_EXTRA;
  localparam CFG_W = `EUF_CFG_W;
  localparam TS_W = `EUF_TS_W;
  localparam HALF_TS_W = TS_W / 2;
  localparam GROUP_W = `EUF_GROUP_W;
  localparam CBLK_W = `EUF_CBLK_W;
  localparam SRC_CODE_W = 2;
  localparam DRAIN_W = 16;
  localparam LTO_W = 16;
  localparam COUNT_W = 32;
  localparam FRAME_W = GROUP_W + 1;  // group count G, up to 512
  localparam SEL_W = `EUF_STG_SLOTS;
  localparam SEL_SLOT_W = `EUF_STG_SLOT_W;
  localparam CBLK_SHIFT = 5;  // G = 32 groups per 512 channels

  localparam [`EUF_PHASE_W-1:0] DECIDE_PHASE = {`EUF_PHASE_W{1'b1}};
  localparam [`EUF_PHASE_W-1:0] END_FLAG_PHASE = DECIDE_PHASE - 1'b1;
  localparam [`EUF_KSLOT_W-1:0] LAST_SLOT = {`EUF_KSLOT_W{1'b1}};
  localparam [TS_W-1:0] T_8B = 4;
  localparam [TS_W-1:0] T_4B = 8;

  localparam [1:0] CM_IDLE = 2'd0;  // no commit in progress
  localparam [1:0] CM_NACK = 2'd1;  // pending copied, nack window running
  localparam [1:0] CM_ARMED = 2'd2;  // pending waits for the pointer

  localparam [31:0] CTRL_RST = `EUF_CTRL_RST;
  localparam [CBLK_W-1:0] CBLK_RST = CTRL_RST[`EUF_CTRL_CBLK_LSB+:CBLK_W];
  localparam [CFG_W-1:0] CFG_RST =
      ({{(CFG_W - CBLK_W) {1'b0}}, CBLK_RST} << `EUF_CFG_CBLK_LSB)
      | ({{(CFG_W - DRAIN_W) {1'b0}}, `EUF_DRAIN_RST} << `EUF_CFG_DRAIN_LSB)
      | ({{(CFG_W - LTO_W) {1'b0}}, `EUF_LTO_RST} << `EUF_CFG_LTO_LSB);

  // STATE
  reg [`EUF_PHASE_W-1:0] phase_reg;
  reg run_reg;
  reg open_reg;  // started and not yet closed
  reg [`EUF_KSLOT_W-1:0] slot_reg;
  reg [`EUF_RND_W-1:0] rnd_num_reg;
  reg [TS_W-1:0] rnd_ts_reg;
  reg [GROUP_W-1:0] rnd_group_reg;
  reg [SEL_W-1:0] rnd_group_sel_reg;  // slot bits of the round's group, one-hot
  reg [CFG_W-1:0] rnd_cfg_reg;
  reg [TS_W-1:0] ptr_ts_reg;
  reg [GROUP_W-1:0] ptr_group_reg;
  reg [CFG_W-1:0] act_cfg_reg;
  reg [CFG_W-1:0] pend_cfg_reg;
  reg [1:0] cm_state_reg;
  reg halted_reg;

  reg rnd_start_reg;
  reg rnd_end_reg;
  reg rnd_close_reg;
  reg [`EUF_RND_W-1:0] rnd_close_num_reg;
  reg activate_reg;
  reg commit_win_reg;
  reg refused_reg;
  reg [COUNT_W-1:0] round_count_reg;
  reg [COUNT_W-1:0] skip_count_reg;
  reg [FRAME_W-1:0] skip_add_reg;
  reg [NV-1:0] obs_vec_reg;

  reg reached_reg;
  reg [TS_W-1:0] next_ts_reg;
  reg [HALF_TS_W:0] next_low_reg;  // low half of the next timestamp and its carry
  reg [GROUP_W-1:0] next_group_reg;
  reg wrap_reg;
  reg [FRAME_W-1:0] frame_rest_reg;

  // VECTOR FIELDS
  wire all_done = &ntf_vec[P-1:0];
  wire v_have = ntf_vec[P+`EUF_NV_HAVE];
  wire v_wait = ntf_vec[P+`EUF_NV_WAIT];
  wire v_near = ntf_vec[P+`EUF_NV_NEAR];
  wire v_past = ntf_vec[P+`EUF_NV_PAST];
  wire v_force = ntf_vec[P+`EUF_NV_FORCE];
  wire v_busy = ntf_vec[P+`EUF_NV_BUSY];
  wire v_commit = ntf_vec[P+`EUF_NV_COMMIT];
  wire v_nack = ntf_vec[P+`EUF_NV_NACK];
  wire v_halt = ntf_vec[P+`EUF_NV_HALT];

  // CONFIGURATION FIELDS
  wire act_run = act_cfg_reg[`EUF_CFG_RUN_BIT];
  wire [TS_W-1:0] pend_start_ts = pend_cfg_reg[`EUF_CFG_STS_LSB+:TS_W];
  wire layout_change =
      (pend_cfg_reg[`EUF_CFG_FMT_BIT] != act_cfg_reg[`EUF_CFG_FMT_BIT])
      || (pend_cfg_reg[`EUF_CFG_SRC_LSB+:SRC_CODE_W] != act_cfg_reg[`EUF_CFG_SRC_LSB+:SRC_CODE_W])
      || (pend_cfg_reg[`EUF_CFG_CBLK_LSB+:CBLK_W] != act_cfg_reg[`EUF_CFG_CBLK_LSB+:CBLK_W]);
  wire fabric_idle = !act_run || halted_reg;

  // PHASE
  wire decide = phase_reg == DECIDE_PHASE;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {`EUF_PHASE_W{1'b0}};
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  // OWN BITS
  reg [NV-1:0] own;

  always @(*) begin
    own = {NV{1'b0}};
    own[TILE] = inj_done;
    own[P+`EUF_NV_HAVE] = stg_have;
    own[P+`EUF_NV_WAIT] = stg_wait;
    own[P+`EUF_NV_NEAR] = stg_near;
    own[P+`EUF_NV_PAST] = stg_past;
    own[P+`EUF_NV_FORCE] = stg_force;
    own[P+`EUF_NV_BUSY] = ejc_busy;
    own[P+`EUF_NV_COMMIT] = csr_commit && (cm_state_reg == CM_IDLE);
    own[P+`EUF_NV_NACK] = (cm_state_reg == CM_NACK)
        && (inj_tbl_bad || (layout_change && ing_start_passed) || (fabric_idle && ing_start_far));
    own[P+`EUF_NV_HALT] = csr_halt || tile_fatal;
  end

  assign ntf_own = own;

  // CANDIDATE POINTERS
  // The pointer, pending and commit state change only at the decision edge, so these
  // registers settle by phase 3 and the decision itself is a mux. The next timestamp is added
  // in two halves over two cycles to keep the 64-bit carry out of one cycle.
  wire use_pend = (cm_state_reg == CM_ARMED) && reached_reg;
  wire [CFG_W-1:0] step_cfg = use_pend ? pend_cfg_reg : act_cfg_reg;
  wire [HALF_TS_W-1:0] step_t = step_cfg[`EUF_CFG_FMT_BIT] == `EUF_FMT_4B ?
      T_4B[HALF_TS_W-1:0] : T_8B[HALF_TS_W-1:0];
  wire [FRAME_W-1:0] frame_groups = {step_cfg[`EUF_CFG_CBLK_LSB+:CBLK_W], {CBLK_SHIFT{1'b0}}};
  wire [FRAME_W-1:0] ptr_group_ext = {1'b0, ptr_group_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      reached_reg <= 1'b0;
      next_ts_reg <= {TS_W{1'b0}};
      next_low_reg <= {(HALF_TS_W + 1) {1'b0}};
      next_group_reg <= {GROUP_W{1'b0}};
      wrap_reg <= 1'b0;
      frame_rest_reg <= {FRAME_W{1'b0}};
    end else begin
      reached_reg <= ptr_ts_reg >= pend_start_ts;
      next_low_reg <= {1'b0, ptr_ts_reg[HALF_TS_W-1:0]} + {1'b0, step_t};
      next_ts_reg <= {
        ptr_ts_reg[TS_W-1:HALF_TS_W] + next_low_reg[HALF_TS_W], next_low_reg[HALF_TS_W-1:0]
      };
      next_group_reg <= ptr_group_reg + 1'b1;
      wrap_reg <= ptr_group_ext + 1'b1 >= frame_groups;
      frame_rest_reg <= frame_groups > ptr_group_ext ? frame_groups - ptr_group_ext : {FRAME_W{1'b0}};
    end
  end

  // DECISION
  wire eligible = !run_reg || (slot_reg == LAST_SLOT);
  wire take = decide && v_commit && (cm_state_reg == CM_IDLE);
  wire resolve = decide && (cm_state_reg == CM_NACK);
  wire refuse = resolve && v_nack;
  wire accept = resolve && !v_nack;
  wire idle_now = fabric_idle || v_halt;
  // A configuration changes only between rounds: a running round, or one whose cells have not
  // all started, keeps the old one even when a halt makes the fabric idle.
  wire round_over = eligible && all_done;
  wire act_now = (accept || (decide && cm_state_reg == CM_ARMED)) && idle_now && round_over;
  wire act_boundary = decide && use_pend && round_over && !idle_now;
  wire activate = act_now || act_boundary;

  wire go = decide && eligible && all_done && !v_busy && !idle_now && step_cfg[`EUF_CFG_RUN_BIT];
  wire held = v_wait && !(v_force && v_have);
  wire start = go && !held && v_have;
  wire step = go && !held && !v_have && v_near;
  wire jump = go && !held && !v_have && !v_near && v_past;
  wire close = decide && eligible && open_reg && all_done;

  // ROUND
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      open_reg <= 1'b0;
      slot_reg <= {`EUF_KSLOT_W{1'b0}};
      rnd_num_reg <= {`EUF_RND_W{1'b0}};
      rnd_ts_reg <= {TS_W{1'b0}};
      rnd_group_reg <= {GROUP_W{1'b0}};
      rnd_group_sel_reg <= {{(SEL_W - 1) {1'b0}}, 1'b1};
      rnd_cfg_reg <= CFG_RST;
    end else if (decide) begin
      if (start) begin
        run_reg <= 1'b1;
        open_reg <= 1'b1;
        slot_reg <= {`EUF_KSLOT_W{1'b0}};
        rnd_num_reg <= round_count_reg[`EUF_RND_W-1:0];
        rnd_ts_reg <= ptr_ts_reg;
        rnd_group_reg <= ptr_group_reg;
        rnd_group_sel_reg <= {{(SEL_W - 1) {1'b0}}, 1'b1} << ptr_group_reg[SEL_SLOT_W-1:0];
        rnd_cfg_reg <= step_cfg;
      end else begin
        if (run_reg && (slot_reg == LAST_SLOT)) begin
          run_reg <= 1'b0;
        end
        if (close) begin
          open_reg <= 1'b0;
        end
        if (run_reg) begin
          slot_reg <= slot_reg + 1'b1;
        end
      end
    end
  end

  // POINTER
  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_ts_reg <= {TS_W{1'b0}};
      ptr_group_reg <= {GROUP_W{1'b0}};
    end else if (act_now) begin
      ptr_ts_reg <= pend_start_ts;
      ptr_group_reg <= {GROUP_W{1'b0}};
    end else if (jump || ((start || step) && wrap_reg)) begin
      ptr_ts_reg <= next_ts_reg;
      ptr_group_reg <= {GROUP_W{1'b0}};
    end else if (start || step) begin
      ptr_group_reg <= next_group_reg;
    end
  end

  // POINTER MOVE
  // The staging judges a first cell against the pointer in force, and its own clock may have
  // been off at the edge that moved the pointer, so the move of the last edge is registered
  // here on the free clock. A load is told by cfg_activate and counts as no move.
  wire frame_move = !act_now && (jump || ((start || step) && wrap_reg));
  wire group_move = !act_now && !frame_move && (start || step);
  wire [`EUF_MOVE_W-1:0] frame_code = (step_cfg[`EUF_CFG_FMT_BIT] == `EUF_FMT_4B) ?
      `EUF_MOVE_T8 : `EUF_MOVE_T4;
  reg [`EUF_MOVE_W-1:0] ptr_move_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_move_reg <= `EUF_MOVE_STAY;
    end else if (frame_move) begin
      ptr_move_reg <= frame_code;
    end else if (group_move) begin
      ptr_move_reg <= `EUF_MOVE_GROUP;
    end else begin
      ptr_move_reg <= `EUF_MOVE_STAY;
    end
  end

  // COMMIT AND HALT
  always @(posedge clk) begin
    if (!rst_n) begin
      act_cfg_reg  <= CFG_RST;
      pend_cfg_reg <= CFG_RST;
      cm_state_reg <= CM_IDLE;
      halted_reg   <= 1'b0;
    end else begin
      if (take) begin
        pend_cfg_reg <= cfg_shadow;
        cm_state_reg <= CM_NACK;
      end else if (refuse) begin
        pend_cfg_reg <= act_cfg_reg;
        cm_state_reg <= CM_IDLE;
      end else if (activate) begin
        act_cfg_reg  <= pend_cfg_reg;
        cm_state_reg <= CM_IDLE;
      end else if (accept) begin
        cm_state_reg <= CM_ARMED;
      end

      // An activation with run set resumes, even over a halt seen in the same window.
      if (activate && pend_cfg_reg[`EUF_CFG_RUN_BIT]) begin
        halted_reg <= 1'b0;
      end else if (decide && v_halt) begin
        halted_reg <= 1'b1;
      end
    end
  end

  // PULSES AND COUNTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      rnd_start_reg <= 1'b0;
      rnd_end_reg <= 1'b0;
      rnd_close_reg <= 1'b0;
      rnd_close_num_reg <= {`EUF_RND_W{1'b0}};
      activate_reg <= 1'b0;
      commit_win_reg <= 1'b0;
      refused_reg <= 1'b0;
      skip_add_reg <= {FRAME_W{1'b0}};
      obs_vec_reg <= {NV{1'b0}};
    end else begin
      rnd_start_reg <= start;
      rnd_end_reg <= (phase_reg == END_FLAG_PHASE) && run_reg && (slot_reg == LAST_SLOT);
      rnd_close_reg <= close;
      activate_reg <= activate;
      commit_win_reg <= take;
      refused_reg <= refuse;
      if (close) begin
        rnd_close_num_reg <= rnd_num_reg;
      end
      if (decide) begin
        obs_vec_reg <= ntf_vec;
        if (step) begin
          skip_add_reg <= {{(FRAME_W - 1) {1'b0}}, 1'b1};
        end else if (jump) begin
          skip_add_reg <= frame_rest_reg;
        end else begin
          skip_add_reg <= {FRAME_W{1'b0}};
        end
      end
    end
  end

  // The counters add in phase 0 from registered increments to keep the adders off the
  // decision path.
  always @(posedge clk) begin
    if (!rst_n) begin
      round_count_reg <= {COUNT_W{1'b0}};
      skip_count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (rnd_start_reg) begin
        round_count_reg <= round_count_reg + 1'b1;
      end
      if (phase_reg == {`EUF_PHASE_W{1'b0}}) begin
        skip_count_reg <= skip_count_reg + {{(COUNT_W - FRAME_W) {1'b0}}, skip_add_reg};
      end
    end
  end

  // OUTPUTS
  assign phase = phase_reg;
  assign rnd_run = run_reg;
  assign rnd_slot = slot_reg;
  assign rnd_start = rnd_start_reg;
  assign rnd_end = rnd_end_reg;
  assign rnd_num = rnd_num_reg;
  assign rnd_ts = rnd_ts_reg;
  assign rnd_group = rnd_group_reg;
  assign rnd_cfg = rnd_cfg_reg;
  assign rnd_close = rnd_close_reg;
  assign rnd_close_num = rnd_close_num_reg;
  assign ptr_ts = ptr_ts_reg;
  assign ptr_group = ptr_group_reg;
  assign ptr_move = ptr_move_reg;
  assign rnd_group_sel = rnd_group_sel_reg;
  assign act_cfg = act_cfg_reg;
  assign pend_cfg = pend_cfg_reg;
  assign pend_armed = cm_state_reg == CM_ARMED;
  assign cfg_activate = activate_reg;
  assign commit_win = commit_win_reg;
  assign st_halted = halted_reg;
  assign st_commit_taken = commit_win_reg;
  assign st_commit_refused = refused_reg;
  assign st_commit_applied = activate_reg;
  assign round_count = round_count_reg;
  assign skip_count = skip_count_reg;
  assign obs_vec_taken = obs_vec_reg;

endmodule
