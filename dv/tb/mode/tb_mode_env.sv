`include "euf_defs.vh"

module tb_mode_env #(
    parameter int MX = 2,
    parameter int MY = 2,
    parameter int RANDOM_WINDOWS = 2000
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

  localparam int P = MX * MY;
  localparam int NV = P + `EUF_NV_EXTRA;
  localparam int CFG_W = `EUF_CFG_W;
  localparam int TS_W = `EUF_TS_W;
  localparam int GROUP_W = `EUF_GROUP_W;
  localparam int STATE_W = 3 + 1 + 4 + 1 + 1 + 8 + TS_W + GROUP_W + CFG_W + 1 + 8 + TS_W + GROUP_W
      + 2 * CFG_W + 1 + 1 + 1 + 1 + 1 + 1 + 1 + 32 + 32 + NV + 1 + 4;
  localparam int ERROR_PRINT_LIMIT = 20;

  localparam int CM_IDLE = 0;
  localparam int CM_NACK = 1;
  localparam int CM_ARMED = 2;

  // STIMULUS
  logic               rst_n;
  logic [  CFG_W-1:0] cfg_shadow;
  logic               csr_commit;
  logic               csr_halt;
  logic               done_in         [P];
  logic               tbl_bad_in      [P];
  logic               have_in         [P];
  logic               wait_in         [P];
  logic               near_in         [P];
  logic               past_in         [P];
  logic               force_in        [P];
  logic               busy_in         [P];
  logic               passed_in       [P];
  logic               far_in          [P];
  logic               fatal_in        [P];

  // OBSERVED
  logic [     NV-1:0] node_w          [P];
  logic [     NV-1:0] own_w           [P];
  logic [STATE_W-1:0] state_w         [P];

  logic [        2:0] phase_0;
  logic               rnd_run_0;
  logic [        3:0] rnd_slot_0;
  logic               rnd_start_0;
  logic               rnd_end_0;
  logic [        7:0] rnd_num_0;
  logic [   TS_W-1:0] rnd_ts_0;
  logic [GROUP_W-1:0] rnd_group_0;
  logic [  CFG_W-1:0] rnd_cfg_0;
  logic               bf_sel_0;
  logic [        3:0] bf_j_0;
  logic               rnd_close_0;
  logic [        7:0] rnd_close_num_0;
  logic [   TS_W-1:0] ptr_ts_0;
  logic [GROUP_W-1:0] ptr_group_0;
  logic [  CFG_W-1:0] act_cfg_0;
  logic [  CFG_W-1:0] pend_cfg_0;
  logic               pend_armed_0;
  logic               cfg_activate_0;
  logic               commit_win_0;
  logic               st_halted_0;
  logic               st_taken_0;
  logic               st_refused_0;
  logic               st_applied_0;
  logic [       31:0] round_count_0;
  logic [       31:0] skip_count_0;
  logic [     NV-1:0] obs_vec_0;

  // TILE ARRAY
  for (genvar t = 0; t < P; t++) begin : gen_tile
    localparam int X = t % MX;
    localparam int Y = t / MX;

    logic [NV-1:0] from_n;
    logic [NV-1:0] from_e;
    logic [NV-1:0] from_s;
    logic [NV-1:0] from_w;
    logic [2:0] phase;
    logic rnd_run;
    logic [3:0] rnd_slot;
    logic rnd_start;
    logic rnd_end;
    logic [7:0] rnd_num;
    logic [TS_W-1:0] rnd_ts;
    logic [GROUP_W-1:0] rnd_group;
    logic [CFG_W-1:0] rnd_cfg;
    logic bf_sel;
    logic [3:0] bf_j;
    logic rnd_close;
    logic [7:0] rnd_close_num;
    logic [TS_W-1:0] ptr_ts;
    logic [GROUP_W-1:0] ptr_group;
    logic [CFG_W-1:0] act_cfg;
    logic [CFG_W-1:0] pend_cfg;
    logic pend_armed;
    logic cfg_activate;
    logic commit_win;
    logic st_halted;
    logic st_taken;
    logic st_refused;
    logic st_applied;
    logic [31:0] round_count;
    logic [31:0] skip_count;
    logic [NV-1:0] obs_vec;

    if (Y > 0) begin : g_n
      assign from_n = node_w[t-MX];
    end else begin : g_n_edge
      assign from_n = '0;
    end
    if (Y < MY - 1) begin : g_s
      assign from_s = node_w[t+MX];
    end else begin : g_s_edge
      assign from_s = '0;
    end
    if (X < MX - 1) begin : g_e
      assign from_e = node_w[t+1];
    end else begin : g_e_edge
      assign from_e = '0;
    end
    if (X > 0) begin : g_w
      assign from_w = node_w[t-1];
    end else begin : g_w_edge
      assign from_w = '0;
    end

    euf_ntf #(
        .NV(NV)
    ) u_ntf (
        .clk   (clk),
        .rst_n (rst_n),
        .phase (phase),
        .own   (own_w[t]),
        .from_n(from_n),
        .from_e(from_e),
        .from_s(from_s),
        .from_w(from_w),
        .node  (node_w[t])
    );

    euf_mode #(
        .P   (P),
        .TILE(t)
    ) u_mode (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_shadow       (cfg_shadow),
        .ntf_vec          (node_w[t]),
        .ntf_own          (own_w[t]),
        .phase            (phase),
        .inj_done         (done_in[t]),
        .inj_tbl_bad      (tbl_bad_in[t]),
        .stg_have         (have_in[t]),
        .stg_wait         (wait_in[t]),
        .stg_near         (near_in[t]),
        .stg_past         (past_in[t]),
        .stg_force        (force_in[t]),
        .ejc_busy         (busy_in[t]),
        .ing_start_passed (passed_in[t]),
        .ing_start_far    (far_in[t]),
        .csr_commit       (t == 0 ? csr_commit : 1'b0),
        .csr_halt         (t == 0 ? csr_halt : 1'b0),
        .tile_fatal       (fatal_in[t]),
        .rnd_run          (rnd_run),
        .rnd_slot         (rnd_slot),
        .rnd_start        (rnd_start),
        .rnd_end          (rnd_end),
        .rnd_num          (rnd_num),
        .rnd_ts           (rnd_ts),
        .rnd_group        (rnd_group),
        .rnd_cfg          (rnd_cfg),
        .bf_sel           (bf_sel),
        .bf_j             (bf_j),
        .rnd_close        (rnd_close),
        .rnd_close_num    (rnd_close_num),
        .ptr_ts           (ptr_ts),
        .ptr_group        (ptr_group),
        .act_cfg          (act_cfg),
        .pend_cfg         (pend_cfg),
        .pend_armed       (pend_armed),
        .cfg_activate     (cfg_activate),
        .commit_win       (commit_win),
        .st_halted        (st_halted),
        .st_commit_taken  (st_taken),
        .st_commit_refused(st_refused),
        .st_commit_applied(st_applied),
        .round_count      (round_count),
        .skip_count       (skip_count),
        .obs_vec_taken    (obs_vec)
    );

    assign state_w[t] = {
      phase,
      rnd_run,
      rnd_slot,
      rnd_start,
      rnd_end,
      rnd_num,
      rnd_ts,
      rnd_group,
      rnd_cfg,
      rnd_close,
      rnd_close_num,
      ptr_ts,
      ptr_group,
      act_cfg,
      pend_cfg,
      pend_armed,
      cfg_activate,
      commit_win,
      st_halted,
      st_taken,
      st_refused,
      st_applied,
      round_count,
      skip_count,
      obs_vec,
      bf_sel,
      bf_j
    };
  end

  assign phase_0 = gen_tile[0].phase;
  assign rnd_run_0 = gen_tile[0].rnd_run;
  assign rnd_slot_0 = gen_tile[0].rnd_slot;
  assign rnd_start_0 = gen_tile[0].rnd_start;
  assign rnd_end_0 = gen_tile[0].rnd_end;
  assign rnd_num_0 = gen_tile[0].rnd_num;
  assign rnd_ts_0 = gen_tile[0].rnd_ts;
  assign rnd_group_0 = gen_tile[0].rnd_group;
  assign rnd_cfg_0 = gen_tile[0].rnd_cfg;
  assign bf_sel_0 = gen_tile[0].bf_sel;
  assign bf_j_0 = gen_tile[0].bf_j;
  assign rnd_close_0 = gen_tile[0].rnd_close;
  assign rnd_close_num_0 = gen_tile[0].rnd_close_num;
  assign ptr_ts_0 = gen_tile[0].ptr_ts;
  assign ptr_group_0 = gen_tile[0].ptr_group;
  assign act_cfg_0 = gen_tile[0].act_cfg;
  assign pend_cfg_0 = gen_tile[0].pend_cfg;
  assign pend_armed_0 = gen_tile[0].pend_armed;
  assign cfg_activate_0 = gen_tile[0].cfg_activate;
  assign commit_win_0 = gen_tile[0].commit_win;
  assign st_halted_0 = gen_tile[0].st_halted;
  assign st_taken_0 = gen_tile[0].st_taken;
  assign st_refused_0 = gen_tile[0].st_refused;
  assign st_applied_0 = gen_tile[0].st_applied;
  assign round_count_0 = gen_tile[0].round_count;
  assign skip_count_0 = gen_tile[0].skip_count;
  assign obs_vec_0 = gen_tile[0].obs_vec;

  // RESULTS
  string scenario = "reset";
  int    errors_printed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (errors_printed < ERROR_PRINT_LIMIT) begin
        $error("%0dx%0d %s: %s", MX, MY, scenario, what);
        errors_printed++;
      end
    end
  endtask

  // CONFIGURATION WORDS
  function automatic logic [CFG_W-1:0] make_cfg(input bit run, input bit fmt, input int src,
                                                input bit egr, input int cblk,
                                                input longint unsigned start_ts);
    logic [CFG_W-1:0] c;
    c = '0;
    c[`EUF_CFG_RUN_BIT] = run;
    c[`EUF_CFG_FMT_BIT] = fmt;
    c[`EUF_CFG_SRC_LSB+:2] = 2'(src);
    c[`EUF_CFG_EGR_BIT] = egr;
    c[`EUF_CFG_CBLK_LSB+:5] = 5'(cblk);
    c[`EUF_CFG_DRAIN_LSB+:16] = `EUF_DRAIN_RST;
    c[`EUF_CFG_LTO_LSB+:16] = `EUF_LTO_RST;
    c[`EUF_CFG_STS_LSB+:64] = start_ts;
    c[`EUF_CFG_BF_LO_LSB+:13] = 13'd0;
    c[`EUF_CFG_BF_HI_LSB+:13] = 13'd8191;
    return c;
  endfunction

  // The beamformer selection fields of a configuration word.
  function automatic logic [CFG_W-1:0] with_bf(input logic [CFG_W-1:0] c, input bit en,
                                               input int stride, input int offset, input int lo,
                                               input int hi);
    c[`EUF_CFG_BF_EN_BIT] = en;
    c[`EUF_CFG_BF_STRIDE_LSB+:2] = 2'(stride);
    c[`EUF_CFG_BF_OFFSET_LSB+:8] = 8'(offset);
    c[`EUF_CFG_BF_LO_LSB+:13] = 13'(lo);
    c[`EUF_CFG_BF_HI_LSB+:13] = 13'(hi);
    return c;
  endfunction

  // Selected channel of group g, by the channel rule: the channel c = 16g + j of the group for
  // which BF_EN is set, BF_LO <= c <= BF_HI and c mod L = BF_OFFSET. Returns -1 for none.
  function automatic int bf_channel_of(input logic [CFG_W-1:0] c, input int group);
    int spacing;
    int found;
    spacing = 32 << int'(c[`EUF_CFG_BF_STRIDE_LSB+:2]);
    found = -1;
    for (int j = 0; j < 16; j++) begin
      int chan;
      chan = 16 * group + j;
      if (c[`EUF_CFG_BF_EN_BIT] && chan >= int'(c[`EUF_CFG_BF_LO_LSB+:13])
          && chan <= int'(c[`EUF_CFG_BF_HI_LSB+:13])
          && chan % spacing == int'(c[`EUF_CFG_BF_OFFSET_LSB+:8])) begin
        found = j;
      end
    end
    return found;
  endfunction

  function automatic bit cfg_run(input logic [CFG_W-1:0] c);
    return c[`EUF_CFG_RUN_BIT];
  endfunction

  function automatic longint unsigned cfg_start(input logic [CFG_W-1:0] c);
    return c[`EUF_CFG_STS_LSB+:64];
  endfunction

  // Groups per frame and timestamps per frame, from the channel count and format.
  function automatic int cfg_groups(input logic [CFG_W-1:0] c);
    return 32 * int'(c[`EUF_CFG_CBLK_LSB+:5]);
  endfunction

  function automatic longint unsigned cfg_tstep(input logic [CFG_W-1:0] c);
    return c[`EUF_CFG_FMT_BIT] ? 8 : 4;
  endfunction

  function automatic bit cfg_layout_differs(input logic [CFG_W-1:0] a, input logic [CFG_W-1:0] b);
    return a[`EUF_CFG_FMT_BIT] != b[`EUF_CFG_FMT_BIT]
        || a[`EUF_CFG_SRC_LSB+:2] != b[`EUF_CFG_SRC_LSB+:2]
        || a[`EUF_CFG_CBLK_LSB+:5] != b[`EUF_CFG_CBLK_LSB+:5];
  endfunction

  localparam logic [CFG_W-1:0] RESET_CFG = make_cfg(0, 0, 0, 0, 2, 0);

  // REFERENCE MODEL
  // Written from the barrier and commit rules, and fed only by the stimulus.
  int                          m_phase;
  bit                          m_in_round;
  int                          m_k;
  bit                          m_unclosed;
  int unsigned                 m_started;
  logic            [      7:0] m_round_id;
  longint unsigned             m_round_ts;
  int                          m_round_group;
  logic            [CFG_W-1:0] m_round_cfg;
  longint unsigned             m_q_ts;
  int                          m_q_group;
  logic            [CFG_W-1:0] m_active;
  logic            [CFG_W-1:0] m_pending;
  int                          m_commit;
  bit                          m_halt;
  int unsigned                 m_skipped;
  int unsigned                 m_skip_due;
  bit                          m_round_due;
  logic            [   NV-1:0] m_vec;
  logic            [   NV-1:0] m_taken_vec;
  logic            [   NV-1:0] m_own_or_dut;
  bit                          m_start_pulse;
  bit                          m_close_pulse;
  logic            [      7:0] m_close_id;
  bit                          m_activate_pulse;
  bit                          m_take_pulse;
  bit                          m_refuse_pulse;
  int                          n_boundary;
  int                          n_at_once;
  int                          n_refused;
  int                          n_halts;
  int                          n_held;
  int                          n_steps;
  int                          n_jumps;

  function automatic logic [NV-1:0] expected_own(input int t);
    logic [NV-1:0] o;
    bit idle_fabric;
    o = '0;
    idle_fabric = !cfg_run(m_active) || m_halt;
    o[t] = done_in[t];
    o[P+`EUF_NV_HAVE] = have_in[t];
    o[P+`EUF_NV_WAIT] = wait_in[t];
    o[P+`EUF_NV_NEAR] = near_in[t];
    o[P+`EUF_NV_PAST] = past_in[t];
    o[P+`EUF_NV_FORCE] = force_in[t];
    o[P+`EUF_NV_BUSY] = busy_in[t];
    o[P+`EUF_NV_COMMIT] = (t == 0) && csr_commit && (m_commit == CM_IDLE);
    o[P+`EUF_NV_NACK] = (m_commit == CM_NACK) &&
        (tbl_bad_in[t] || (cfg_layout_differs(m_pending, m_active) && passed_in[t]) ||
         (idle_fabric && far_in[t]));
    o[P+`EUF_NV_HALT] = ((t == 0) && csr_halt) || fatal_in[t];
    return o;
  endfunction

  task automatic model_reset();
    m_phase = 0;
    m_in_round = 0;
    m_k = 0;
    m_unclosed = 0;
    m_started = 0;
    m_round_id = '0;
    m_round_ts = 0;
    m_round_group = 0;
    m_round_cfg = RESET_CFG;
    m_q_ts = 0;
    m_q_group = 0;
    m_active = RESET_CFG;
    m_pending = RESET_CFG;
    m_commit = CM_IDLE;
    m_halt = 0;
    m_skipped = 0;
    m_skip_due = 0;
    m_round_due = 0;
    m_vec = '0;
    m_taken_vec = '0;
    m_own_or_dut = '0;
    m_start_pulse = 0;
    m_close_pulse = 0;
    m_close_id = '0;
    m_activate_pulse = 0;
    m_take_pulse = 0;
    m_refuse_pulse = 0;
    n_boundary = 0;
    n_at_once = 0;
    n_refused = 0;
    n_halts = 0;
    n_held = 0;
    n_steps = 0;
    n_jumps = 0;
  endtask

  // Pointer advance by one group under configuration c.
  task automatic model_advance(input logic [CFG_W-1:0] c);
    if (m_q_group + 1 >= cfg_groups(c)) begin
      m_q_ts += cfg_tstep(c);
      m_q_group = 0;
    end else begin
      m_q_group++;
    end
  endtask

  task automatic model_decide();
    bit all_done;
    bit last_or_later;
    bit was_idle;
    bit armed_before;
    bit boundary;
    bit at_once;
    bit blocked;
    bit has_q;
    all_done = &m_vec[P-1:0];
    last_or_later = !m_in_round || m_k == 15;
    armed_before = m_commit == CM_ARMED;
    was_idle = !cfg_run(m_active) || m_halt || m_vec[P+`EUF_NV_HALT];
    boundary = 0;
    at_once = 0;

    // close
    if (last_or_later && m_unclosed && all_done) begin
      m_close_pulse = 1;
      m_close_id = m_round_id;
      m_unclosed = 0;
    end

    // commit windows
    if (m_commit == CM_IDLE && m_vec[P+`EUF_NV_COMMIT]) begin
      m_pending = cfg_shadow;
      m_commit = CM_NACK;
      m_take_pulse = 1;
    end else if (m_commit == CM_NACK) begin
      if (m_vec[P+`EUF_NV_NACK]) begin
        m_commit = CM_IDLE;
        m_pending = m_active;
        m_refuse_pulse = 1;
        n_refused++;
      end else begin
        m_commit = CM_ARMED;
      end
    end

    // halt
    if (m_vec[P+`EUF_NV_HALT]) begin
      n_halts += !m_halt;
      m_halt = 1;
    end

    // activation, at once on an idle or halted fabric, else at a round boundary
    // Either way only between rounds: the running round must be at its last slot with every
    // cell started.
    if (m_commit == CM_ARMED && last_or_later && all_done) begin
      if (was_idle) begin
        at_once = 1;
      end else if (armed_before && m_q_ts >= cfg_start(m_pending)) begin
        boundary = 1;
      end
    end
    if (at_once || boundary) begin
      m_active = m_pending;
      m_commit = CM_IDLE;
      m_activate_pulse = 1;
      n_at_once += at_once;
      n_boundary += boundary;
      if (cfg_run(m_active)) begin
        m_halt = 0;
      end
      if (at_once) begin
        m_q_ts = cfg_start(m_active);
        m_q_group = 0;
      end
    end

    // round progress
    if (m_in_round) begin
      if (m_k == 15) begin
        m_in_round = 0;
      end else begin
        m_k++;
      end
    end

    // barrier rule
    if (!was_idle && cfg_run(m_active) && last_or_later && all_done && !m_vec[P+`EUF_NV_BUSY]) begin
      has_q   = m_vec[P+`EUF_NV_HAVE];
      blocked = m_vec[P+`EUF_NV_WAIT] && !(m_vec[P+`EUF_NV_FORCE] && has_q);
      if (blocked) begin
        n_held++;
      end else if (has_q) begin
        m_in_round = 1;
        m_k = 0;
        m_unclosed = 1;
        m_round_id = m_started[7:0];
        m_round_ts = m_q_ts;
        m_round_group = m_q_group;
        m_round_cfg = m_active;
        m_start_pulse = 1;
        m_round_due = 1;
        model_advance(m_active);
      end else if (m_vec[P+`EUF_NV_NEAR]) begin
        n_steps++;
        m_skip_due = 1;
        model_advance(m_active);
      end else if (m_vec[P+`EUF_NV_PAST]) begin
        n_jumps++;
        if (cfg_groups(m_active) > m_q_group) begin
          m_skip_due = cfg_groups(m_active) - m_q_group;
        end
        m_q_ts += cfg_tstep(m_active);
        m_q_group = 0;
      end
    end
    m_taken_vec = m_vec;
  endtask

  task automatic compare_tile0();
    bit ok;
    string diff;
    ok   = 1;
    diff = "";
    if (phase_0 != 3'(m_phase)) begin
      ok   = 0;
      diff = {diff, $sformatf(" phase %0d/%0d", phase_0, m_phase)};
    end
    if (rnd_run_0 != m_in_round || (m_in_round && rnd_slot_0 != 4'(m_k))) begin
      ok = 0;
      diff = {diff, $sformatf(" run %0d/%0d slot %0d/%0d", rnd_run_0, m_in_round, rnd_slot_0, m_k)};
    end
    if (rnd_start_0 != m_start_pulse || rnd_close_0 != m_close_pulse) begin
      ok = 0;
      diff = {
        diff,
        $sformatf(
            " start %0d/%0d close %0d/%0d", rnd_start_0, m_start_pulse, rnd_close_0, m_close_pulse
        )
      };
    end
    if (m_close_pulse && rnd_close_num_0 != m_close_id) begin
      ok   = 0;
      diff = {diff, $sformatf(" close num %0d/%0d", rnd_close_num_0, m_close_id)};
    end
    if (rnd_end_0 != (m_phase == 7 && m_in_round && m_k == 15)) begin
      ok   = 0;
      diff = {diff, " end pulse"};
    end
    if ((rnd_num_0 != m_round_id || rnd_ts_0 != m_round_ts
        || rnd_group_0 != GROUP_W'(m_round_group) || rnd_cfg_0 != m_round_cfg)) begin
      ok = 0;
      diff = {
        diff,
        $sformatf(
            " round num %0d/%0d ts %0d/%0d group %0d/%0d",
            rnd_num_0,
            m_round_id,
            rnd_ts_0,
            m_round_ts,
            rnd_group_0,
            m_round_group
        )
      };
    end
    begin
      int j_expect;
      j_expect = bf_channel_of(m_round_cfg, m_round_group);
      if (bf_sel_0 != (j_expect >= 0) || (j_expect >= 0 && bf_j_0 != 4'(j_expect))) begin
        ok = 0;
        diff = {
          diff, $sformatf(" selection %0d,%0d expected j %0d", bf_sel_0, bf_j_0, j_expect)
        };
      end
    end
    if (ptr_ts_0 != m_q_ts || ptr_group_0 != GROUP_W'(m_q_group)) begin
      ok = 0;
      diff = {
        diff, $sformatf(" ptr (%0d,%0d)/(%0d,%0d)", ptr_ts_0, ptr_group_0, m_q_ts, m_q_group)
      };
    end
    if (act_cfg_0 != m_active || pend_cfg_0 != m_pending || pend_armed_0 != (m_commit == CM_ARMED)) begin
      ok   = 0;
      diff = {diff, " active or pending configuration"};
    end
    if (cfg_activate_0 != m_activate_pulse || st_applied_0 != m_activate_pulse
        || commit_win_0 != m_take_pulse || st_taken_0 != m_take_pulse
        || st_refused_0 != m_refuse_pulse) begin
      ok = 0;
      diff = {
        diff,
        $sformatf(
            " pulses activate %0d/%0d take %0d/%0d refuse %0d/%0d",
            cfg_activate_0,
            m_activate_pulse,
            commit_win_0,
            m_take_pulse,
            st_refused_0,
            m_refuse_pulse
        )
      };
    end
    if (st_halted_0 != m_halt) begin
      ok   = 0;
      diff = {diff, $sformatf(" halted %0d/%0d", st_halted_0, m_halt)};
    end
    if (round_count_0 != m_started || skip_count_0 != m_skipped) begin
      ok = 0;
      diff = {
        diff,
        $sformatf(
            " rounds %0d/%0d skips %0d/%0d", round_count_0, m_started, skip_count_0, m_skipped
        )
      };
    end
    if (obs_vec_0 != m_taken_vec) begin
      ok   = 0;
      diff = {diff, " taken vector"};
    end
    check(ok, $sformatf("tile 0 differs from the model:%s", diff));
  endtask

  task automatic model_step();
    logic [NV-1:0] or_dut;

    // pulses last one cycle, counters add in phase 0
    m_start_pulse = 0;
    m_close_pulse = 0;
    m_activate_pulse = 0;
    m_take_pulse = 0;
    m_refuse_pulse = 0;
    if (m_phase == 0) begin
      m_started += m_round_due;
      m_skipped += m_skip_due;
      m_round_due = 0;
      m_skip_due = 0;

      m_vec = '0;
      or_dut = '0;
      for (int t = 0; t < P; t++) begin
        m_vec |= expected_own(t);
        or_dut |= own_w[t];
        check(own_w[t] == expected_own(t), $sformatf(
              "tile %0d own bits %h, expected %h", t, own_w[t], expected_own(t)));
      end
      m_own_or_dut = or_dut;
    end

    if (m_phase == 7) begin
      for (int t = 0; t < P; t++) begin
        check(node_w[t] == m_own_or_dut && node_w[t] == m_vec, $sformatf(
              "tile %0d vector %h, OR of own bits %h, model %h", t, node_w[t], m_own_or_dut, m_vec
              ));
      end
      model_decide();
    end
    m_phase = (m_phase + 1) % 8;
  endtask

  // Every cycle: all tiles agree, tile 0 matches the model, then the model steps.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit same;
      same = 1;
      for (int t = 1; t < P; t++) begin
        if (state_w[t] != state_w[0]) begin
          same = 0;
        end
      end
      check(same, "tiles hold different state");
      compare_tile0();
      model_step();
    end
  end

  // CONTROL REQUESTS
  // The commit level is held until taken and halt for one load edge. Both drop in phase 1,
  // one cycle after the edge that loads them, as a registered euf_csr would.
  bit commit_drop;
  bit halt_drop;

  always @(posedge clk) begin
    commit_drop <= rst_n && csr_commit && st_taken_0;
    halt_drop   <= rst_n && csr_halt && phase_0 == 0;
  end

  always @(negedge clk) begin
    if (commit_drop) begin
      csr_commit = 0;
    end
    if (halt_drop) begin
      csr_halt = 0;
    end
  end

  // STIMULUS TASKS
  task automatic quiet_inputs();
    for (int t = 0; t < P; t++) begin
      done_in[t] = 1;
      tbl_bad_in[t] = 0;
      have_in[t] = 0;
      wait_in[t] = 0;
      near_in[t] = 0;
      past_in[t] = 0;
      force_in[t] = 0;
      busy_in[t] = 0;
      passed_in[t] = 0;
      far_in[t] = 0;
      fatal_in[t] = 0;
    end
  endtask

  task automatic apply_reset(input string name);
    @(negedge clk);
    scenario = name;
    rst_n = 0;
    csr_commit = 0;
    csr_halt = 0;
    cfg_shadow = RESET_CFG;
    quiet_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1;
  endtask

  // Returns at the negedge in phase 0 of the next window; inputs set now count for it.
  task automatic next_window();
    do begin
      @(negedge clk);
    end while (phase_0 != 0);
  endtask

  task automatic windows(input int n);
    repeat (n) next_window();
  endtask

  // Commit request, from the window it is raised in. Returns whether it was applied.
  task automatic commit_and_wait(input logic [CFG_W-1:0] c, output bit applied,
                                 input int limit = 400);
    cfg_shadow = c;
    csr_commit = 1;
    applied = 0;
    for (int w = 0; w < limit; w++) begin
      next_window();
      if (st_applied_0) begin
        applied = 1;
        break;
      end
      if (st_refused_0) begin
        break;
      end
    end
  endtask

  // Brings the fabric up with run set and the pointer at (start_ts, 0).
  task automatic start_fabric(input bit fmt, input int cblk, input longint unsigned start_ts);
    bit applied;
    commit_and_wait(make_cfg(1, fmt, 0, 0, cblk, start_ts), applied);
    check(applied && ptr_ts_0 == start_ts && ptr_group_0 == 0 && cfg_run(act_cfg_0),
          "fabric start by commit");
  endtask

  task automatic wait_round_start(output longint cycle, input int limit = 2000);
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (rnd_start_0) begin
        cycle = $time;
        return;
      end
    end
    cycle = -1;
  endtask

  // SCENARIOS
  longint unsigned period;

  initial begin
    @(negedge clk);
    period = $time;
    @(negedge clk);
    period = $time - period;
  end

  task automatic scn_idle_commit();
    logic [CFG_W-1:0] c;
    apply_reset("idle commit");
    next_window();
    c = make_cfg(1, 0, 0, 0, 2, 1000);
    cfg_shadow = c;
    csr_commit = 1;
    next_window();
    check(st_taken_0 && commit_win_0 && pend_cfg_0 == c && !pend_armed_0 && act_cfg_0 == RESET_CFG,
          "commit window copies the shadow into pending");
    repeat (2) @(posedge clk);
    check(!csr_commit && phase_0 == 1, "commit request dropped in phase 1 after taken");
    next_window();
    check(cfg_activate_0 && st_applied_0 && act_cfg_0 == c && !pend_armed_0,
          "idle fabric activates at the end of the nack window");
    check(ptr_ts_0 == 1000 && ptr_group_0 == 0, "pointer loaded with (START_TS, 0)");
    windows(4);
    check(ptr_ts_0 == 1000 && ptr_group_0 == 0 && !rnd_run_0,
          "silent links leave the pointer still");
  endtask

  task automatic scn_back_to_back();
    longint first;
    longint t_now;
    int tile_late;
    apply_reset("back to back");
    next_window();
    start_fabric(0, 2, 400);
    have_in[P-1] = 1;
    wait_round_start(first);
    check(first > 0 && rnd_group_0 == 0 && rnd_ts_0 == 400 && rnd_num_0 == 0,
          "first round carries (START_TS, 0)");
    for (int r = 1; r <= 6; r++) begin
      wait_round_start(t_now);
      check(t_now - first == longint'(r) * 128 * longint'(period), $sformatf(
            "round %0d starts %0d cycles after the first", r, (t_now - first) / period));
      check(
          rnd_group_0 == GROUP_W'(r) && rnd_num_0 == 8'(r) && rnd_close_0
            && rnd_close_num_0 == 8'(r - 1),
          $sformatf("round %0d closes round %0d", r, r - 1));
      check(ptr_group_0 == GROUP_W'(r + 1), "pointer one past the running round");
    end

    // one done bit late by three windows
    tile_late = 1 % P;
    windows(14);
    check(rnd_slot_0 == 14, "at slot 14");
    done_in[tile_late] = 0;
    next_window();
    check(rnd_slot_0 == 15 && !rnd_close_0, "last slot, no close yet");
    windows(3);
    check(!rnd_run_0 && !rnd_close_0 && !rnd_start_0, "late done holds the close and the start");
    done_in[tile_late] = 1;
    next_window();
    check(rnd_close_0 && rnd_start_0 && rnd_close_num_0 == 6 && rnd_num_0 == 7,
          "close and start in the first window with every done bit");

    // busy blocks the start, never the close
    windows(15);
    busy_in[0] = 1;
    next_window();
    check(rnd_close_0 && !rnd_start_0 && rnd_close_num_0 == 7, "busy: close without a start");
    next_window();
    check(!rnd_start_0 && !rnd_run_0, "busy still blocks");
    busy_in[0] = 0;
    next_window();
    check(rnd_start_0 && !rnd_close_0 && rnd_num_0 == 8, "start once busy clears");
  endtask

  task automatic scn_skip_and_jump();
    apply_reset("skip and frame jump");
    next_window();
    start_fabric(0, 2, 800);
    near_in[0] = 1;
    for (int w = 1; w <= 70; w++) begin
      next_window();
      check(ptr_ts_0 == (w < 64 ? 800 : 804) && ptr_group_0 == GROUP_W'(w % 64), $sformatf(
            "near step %0d", w));
      check(!rnd_start_0, "near makes no round");
    end
    near_in[0]   = 0;
    past_in[P-1] = 1;
    @(negedge clk);
    check(skip_count_0 == 70, "one skip per near step");
    next_window();
    check(ptr_ts_0 == 808 && ptr_group_0 == 0, "past jumps to group 0 of the next frame");
    @(negedge clk);
    check(skip_count_0 == 70 + 64 - 6, "frame jump counts the groups it skips");
    next_window();
    check(ptr_ts_0 == 812 && ptr_group_0 == 0, "past jumps a whole frame per window");
    @(negedge clk);
    check(skip_count_0 == 70 + 58 + 64, "a jump from group 0 counts the whole frame");

    // near outranks past, have outranks both
    next_window();
    check(ptr_ts_0 == 816 && ptr_group_0 == 0, "third jump");
    near_in[1%P] = 1;
    next_window();
    check(ptr_ts_0 == 816 && ptr_group_0 == 1, "near wins over past");
    have_in[2%P] = 1;
    next_window();
    check(rnd_start_0 && rnd_group_0 == 1 && ptr_group_0 == 2, "have wins over near and past");
  endtask

  task automatic scn_silent_and_force();
    apply_reset("silent links and force");
    next_window();
    start_fabric(1, 4, 64);
    windows(12);
    check(ptr_ts_0 == 64 && ptr_group_0 == 0 && skip_count_0 == 0 && !rnd_run_0,
          "silent links: pointer still");
    wait_in[0]   = 1;
    near_in[1%P] = 1;
    past_in[2%P] = 1;
    windows(3);
    check(ptr_group_0 == 0 && !rnd_run_0, "wait holds near and past");
    force_in[3%P] = 1;
    windows(3);
    check(ptr_group_0 == 0 && !rnd_run_0, "force without have does not override wait");
    force_in[3%P] = 0;
    have_in[3%P]  = 1;
    windows(3);
    check(ptr_group_0 == 0 && !rnd_run_0, "have without force waits");
    force_in[3%P] = 1;
    next_window();
    check(rnd_start_0 && rnd_group_0 == 0 && ptr_group_0 == 1, "force with have starts the round");
  endtask

  task automatic scn_nack();
    bit applied;
    logic [CFG_W-1:0] c;
    apply_reset("commit refusals");
    next_window();
    start_fabric(0, 2, 200);
    c = make_cfg(1, 0, 0, 1, 2, 200);

    tbl_bad_in[P-1] = 1;
    commit_and_wait(c, applied);
    check(!applied && st_refused_0 && act_cfg_0 != c && pend_cfg_0 == act_cfg_0 && !pend_armed_0,
          "bad schedule table refuses the commit");
    tbl_bad_in[P-1] = 0;

    passed_in[1%P]  = 1;
    commit_and_wait(make_cfg(1, 1, 0, 0, 2, 300), applied);
    check(!applied && st_refused_0, "layout change past START_TS is refused");
    commit_and_wait(make_cfg(1, 0, 1, 0, 2, 300), applied);
    check(!applied && st_refused_0, "source count change past START_TS is refused");
    commit_and_wait(make_cfg(1, 0, 0, 0, 4, 300), applied);
    check(!applied && st_refused_0, "channel count change past START_TS is refused");

    far_in[2%P] = 1;
    cfg_shadow  = c;
    csr_commit  = 1;
    windows(2);
    check(pend_armed_0 && act_cfg_0 != c,
          "egress change past START_TS and a far stream arm on a running fabric");
    next_window();
    check(cfg_activate_0 && act_cfg_0 == c && ptr_ts_0 == 200 && ptr_group_0 == 0,
          "armed pending at or past START_TS activates at the next boundary without a reload");
    passed_in[1%P] = 0;

    commit_and_wait(make_cfg(0, 0, 0, 1, 2, 200), applied);
    check(applied && !cfg_run(act_cfg_0), "run cleared");
    commit_and_wait(make_cfg(1, 0, 0, 1, 2, 500), applied);
    check(!applied && st_refused_0 && ptr_ts_0 == 200,
          "idle fabric refuses a start its stream is far past");
    far_in[2%P] = 0;
    commit_and_wait(make_cfg(1, 0, 0, 1, 2, 500), applied);
    check(applied && ptr_ts_0 == 500, "idle fabric start once the stream is not far past");
  endtask

  task automatic scn_arm_activate();
    logic [CFG_W-1:0] c;
    longint unsigned q_ts;
    apply_reset("arm and activate");
    next_window();
    start_fabric(0, 2, 1600);

    // pointer jumps frame by frame into an armed change of format
    c = make_cfg(1, 1, 0, 0, 2, 1608);
    cfg_shadow = c;
    csr_commit = 1;
    next_window();
    check(st_taken_0, "taken");
    past_in[0] = 1;
    next_window();
    check(pend_armed_0 && ptr_ts_0 == 1604, "armed; first jump under the old format");
    next_window();
    check(pend_armed_0 && ptr_ts_0 == 1608 && !cfg_activate_0,
          "pointer reaches START_TS, still armed");
    next_window();
    check(cfg_activate_0 && act_cfg_0 == c && ptr_ts_0 == 1616 && ptr_group_0 == 0,
          "activation at the first boundary at START_TS, then the jump uses T = 8");
    past_in[0] = 0;

    // activation at the last slot of a running round
    near_in[0] = 1;
    windows(62);
    near_in[0] = 0;
    check(ptr_ts_0 == 1616 && ptr_group_0 == 62, "pointer at group 62");
    q_ts = 1624;
    c = make_cfg(1, 1, 1, 0, 2, q_ts);
    cfg_shadow = c;
    csr_commit = 1;
    windows(2);
    check(pend_armed_0, "armed while running");
    have_in[1%P] = 1;
    next_window();
    check(rnd_start_0 && rnd_group_0 == 62 && !cfg_activate_0,
          "round for group 62 under the old layout");
    windows(16);
    check(rnd_start_0 && rnd_group_0 == 63 && ptr_ts_0 == q_ts && !cfg_activate_0,
          "round for group 63, pointer at START_TS");
    check(rnd_cfg_0 != c, "group 63 still under the old layout");
    windows(16);
    check(
        rnd_start_0 && cfg_activate_0 && rnd_ts_0 == q_ts && rnd_group_0 == 0 && rnd_cfg_0 == c
          && act_cfg_0 == c && !pend_armed_0,
        "round at (START_TS, 0) starts under the new layout");
  endtask

  task automatic scn_halt_resume();
    logic [CFG_W-1:0] c;
    longint unsigned q_ts;
    int unsigned rounds;
    apply_reset("halt and resume");
    next_window();
    start_fabric(0, 2, 3000);
    have_in[0] = 1;
    windows(5);
    check(rnd_run_0 && rnd_slot_0 == 4, "round running");
    csr_halt = 1;
    next_window();
    check(st_halted_0 && rnd_run_0 && rnd_slot_0 == 5, "halted, the round goes on");
    windows(11);
    check(rnd_close_0 && !rnd_start_0 && !rnd_run_0, "the round closes, no new round");
    q_ts   = ptr_ts_0;
    rounds = round_count_0;
    windows(20);
    check(
        !rnd_run_0 && st_halted_0 && ptr_ts_0 == q_ts && ptr_group_0 == 1 && round_count_0 == rounds,
        "halted fabric stays still");

    c = make_cfg(1, 0, 0, 0, 2, 3200);
    cfg_shadow = c;
    csr_commit = 1;
    next_window();
    check(st_taken_0 && st_halted_0, "commit taken while halted");
    next_window();
    check(cfg_activate_0 && !st_halted_0 && ptr_ts_0 == 3200 && ptr_group_0 == 0,
          "resume by commit: activation at once, pointer reload, halt cleared");
    next_window();
    check(rnd_start_0 && rnd_ts_0 == 3200 && rnd_group_0 == 0 && rnd_cfg_0 == c, "rounds resume");

    // a halt in the same window as a commit
    windows(3);
    c = make_cfg(1, 1, 0, 0, 4, 3300);
    cfg_shadow = c;
    csr_commit = 1;
    csr_halt = 1;
    next_window();
    check(st_halted_0 && st_taken_0, "halt and commit in one window");
    next_window();
    check(!cfg_activate_0 && pend_armed_0 && st_halted_0, "the commit waits for the running round");
    check(rnd_run_0 && rnd_slot_0 == 5 && rnd_group_0 == 0 && rnd_ts_0 == 3200,
          "old round still runs");
    windows(11);
    check(cfg_activate_0 && act_cfg_0 == c && !st_halted_0 && ptr_ts_0 == 3300 && ptr_group_0 == 0
          && rnd_close_0 && !rnd_start_0,
          "the commit activates when the round ends and resumes");
    next_window();
    check(rnd_start_0 && rnd_ts_0 == 3300 && rnd_cfg_0 == c,
          "next round under the new configuration");

    // a commit with run clear leaves the fabric halted
    csr_halt = 1;
    next_window();
    check(st_halted_0, "halted again");
    windows(15);
    check(!rnd_run_0 && st_halted_0, "the last round has ended");
    c = make_cfg(0, 1, 0, 0, 4, 3400);
    cfg_shadow = c;
    csr_commit = 1;
    windows(2);
    check(cfg_activate_0 && st_halted_0 && !cfg_run(act_cfg_0) && ptr_ts_0 == 3400,
          "a commit without run keeps the halt");

    // a fatal tile halts like euf_csr
    c = make_cfg(1, 1, 0, 0, 4, 3500);
    cfg_shadow = c;
    csr_commit = 1;
    windows(2);
    check(cfg_activate_0 && !st_halted_0, "resume");
    fatal_in[P-1] = 1;
    next_window();
    fatal_in[P-1] = 0;
    check(st_halted_0, "fatal error halts");
  endtask

  // Reset in the middle of a round, then a commit in the first cycle after reset.
  // BEAMFORMER SELECTION
  // Closed form of the selection rule for one round: group g holds the selected channel when
  // g mod (L / 16) = BF_OFFSET div 16 and 16g + (BF_OFFSET mod 16) lies in the range.
  function automatic bit bf_round_selected(input logic [CFG_W-1:0] c, input int group);
    int spacing;
    int offset;
    int chan;
    spacing = 32 << int'(c[`EUF_CFG_BF_STRIDE_LSB+:2]);
    offset = int'(c[`EUF_CFG_BF_OFFSET_LSB+:8]);
    chan = 16 * group + offset % 16;
    return c[`EUF_CFG_BF_EN_BIT] && group % (spacing / 16) == offset / 16
        && chan >= int'(c[`EUF_CFG_BF_LO_LSB+:13]) && chan <= int'(c[`EUF_CFG_BF_HI_LSB+:13]);
  endfunction

  // Runs rounds group by group from skip_to and counts the selected ones. Every round start is
  // also checked against the closed form, and every cycle against the model.
  task automatic bf_rounds(input int rounds, output int selected);
    longint at;
    selected = 0;
    have_in[P-1] = 1;
    for (int r = 0; r < rounds; r++) begin
      wait_round_start(at);
      check(at > 0, "a round starts");
      check(bf_sel_0 == bf_round_selected(rnd_cfg_0, int'(rnd_group_0)), $sformatf(
            "group %0d: bf_sel %0d against the closed form", rnd_group_0, bf_sel_0));
      if (bf_sel_0) begin
        check(bf_j_0 == 4'(rnd_cfg_0[`EUF_CFG_BF_OFFSET_LSB+:4]), "bf_j is BF_OFFSET mod 16");
        selected++;
      end
    end
    have_in[P-1] = 0;
  endtask

  task automatic bf_case(input string name, input int cblk, input bit en, input int stride,
                         input int offset, input int lo, input int hi, input int skip_to,
                         input int rounds, input int expect_selected);
    logic [CFG_W-1:0] c;
    bit applied;
    int selected;
    apply_reset({"selection ", name});
    next_window();
    c = with_bf(make_cfg(1, 0, 0, 0, cblk, 500), en, stride, offset, lo, hi);
    commit_and_wait(c, applied);
    check(applied && act_cfg_0 == c, {name, ": the selection is active"});
    if (skip_to > 0) begin
      near_in[0] = 1;
      windows(skip_to);
      near_in[0] = 0;
      check(ptr_group_0 == GROUP_W'(skip_to), {name, ": pointer at the first group"});
    end
    bf_rounds(rounds, selected);
    check(selected == expect_selected, $sformatf("%s: %0d selected rounds, expected %0d", name,
                                                 selected, expect_selected));
  endtask

  task automatic scn_bf_select();
    logic [CFG_W-1:0] c;
    bit applied;
    int sel_before;
    int sel_after;

    // every stride from group 0, 24 rounds
    bf_case("L 32", 2, 1, 0, 5, 0, 8191, 0, 24, 12);
    bf_case("L 64", 2, 1, 1, 37, 0, 8191, 0, 24, 6);
    bf_case("L 128", 4, 1, 2, 127, 0, 8191, 0, 24, 3);
    bf_case("L 256 ending on BF_HI", 4, 1, 3, 200, 0, 200, 0, 24, 1);
    bf_case("range cut on both sides", 2, 1, 0, 0, 64, 255, 0, 24, 6);
    bf_case("BF_LO on the channel", 2, 1, 0, 16, 80, 8191, 0, 24, 10);
    bf_case("BF_EN clear", 2, 0, 0, 5, 0, 8191, 0, 16, 0);

    // A range past N - 1 at N = 1,024, across the frame's end: only group 63 of the first
    // frame holds a channel in the range.
    bf_case("range past N - 1", 2, 1, 0, 21, 1000, 8191, 56, 16, 1);

    // A commit that moves the comb from every second group to every fourth, activated at the
    // next boundary while rounds run back to back.
    apply_reset("selection commit");
    next_window();
    c = with_bf(make_cfg(1, 0, 0, 0, 4, 500), 1, 0, 5, 0, 8191);
    commit_and_wait(c, applied);
    check(applied, "first selection active");
    bf_rounds(8, sel_before);
    check(sel_before == 4, $sformatf("%0d selected rounds before the commit, expected 4",
                                     sel_before));
    have_in[P-1] = 1;
    c = with_bf(c, 1, 1, 21, 0, 8191);
    c[`EUF_CFG_STS_LSB+:64] = 500;
    commit_and_wait(c, applied);
    check(applied && act_cfg_0 == c, "second selection active");
    bf_rounds(8, sel_after);
    check(sel_after == 2, $sformatf("%0d selected rounds after the commit, expected 2",
                                    sel_after));
  endtask

  task automatic scn_reset_mid_round();
    logic [CFG_W-1:0] c;
    apply_reset("reset mid round");
    next_window();
    start_fabric(0, 2, 7000);
    have_in[0] = 1;
    windows(6);
    repeat (3) @(negedge clk);
    check(rnd_run_0 && phase_0 == 3, "round running in phase 3");
    rst_n = 0;
    @(negedge clk);
    rst_n = 1;
    c = make_cfg(1, 0, 0, 0, 2, 7100);
    cfg_shadow = c;
    csr_commit = 1;
    check(
        phase_0 == 0 && !rnd_run_0 && ptr_ts_0 == 0 && act_cfg_0 == RESET_CFG && round_count_0 == 0,
        "reset clears the time base, the round and the configuration");
    next_window();
    check(st_taken_0, "commit raised in the first cycle after reset is taken in window 0");
    next_window();
    check(cfg_activate_0 && ptr_ts_0 == 7100 && ptr_group_0 == 0, "and activated at once");
    next_window();
    check(rnd_start_0 && rnd_num_0 == 0 && rnd_ts_0 == 7100, "round numbering restarts at 0");
  endtask

  // Random bits per tile every window, with commits and halts, checked only against the model.
  task automatic scn_random();
    bit request_open;
    int unsigned ahead;
    int unsigned roll;
    int unsigned tile;
    logic [31:0] bits;
    apply_reset("random");

    // the two arrays draw from different points of the stream
    repeat (P) void'($urandom);
    next_window();
    start_fabric(0, 2, 5000);
    request_open = 0;
    for (int w = 0; w < RANDOM_WINDOWS; w++) begin
      // Each bit is raised at one random tile, at a rate per window rather than per tile. Every
      // draw is its own statement so that no simulator can merge equal $urandom expressions.
      quiet_inputs();
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 25) done_in[tile] = 0;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 35) have_in[tile] = 1;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 20) wait_in[tile] = 1;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 20) near_in[tile] = 1;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 30) past_in[tile] = 1;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 5) force_in[tile] = 1;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 5) busy_in[tile] = 1;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 5) tbl_bad_in[tile] = 1;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 15) passed_in[tile] = 1;
      roll = $urandom % 100;
      tile = $urandom % P;
      if (roll < 15) far_in[tile] = 1;
      roll = $urandom % 1000;
      tile = $urandom % P;
      if (roll < 3) fatal_in[tile] = 1;
      if (st_applied_0 || st_refused_0) begin
        request_open = 0;
      end
      roll = $urandom % 100;
      if (!request_open && !csr_commit && roll < 6) begin
        bits = $urandom;
        ahead = 4 * (32'(bits[3:2]) + 1);
        cfg_shadow = make_cfg(
            bits[15:8] < 8'd218,
            bits[4],
            32'(bits[23:16]) % 3,
            bits[5],
            2 + 32'(bits[31:24]) % 15,
            ptr_ts_0 + 64'(ahead) - 64'd8
        );
        begin
          int stride;
          int lo;
          stride = $urandom % 4;
          lo = $urandom % 8192;
          cfg_shadow = with_bf(cfg_shadow, ($urandom % 4) != 0, stride,
                               $urandom % (32 << stride), ($urandom % 2) ? 0 : lo,
                               lo + ($urandom % (8192 - lo)));
        end
        csr_commit = 1;
        request_open = 1;
      end
      roll = $urandom % 100;
      if (!csr_halt && roll < 2) begin
        csr_halt = 1;
      end
      // unit bits count only at the load edge, so they are scrambled for the rest of the window
      @(negedge clk);
      for (int t = 0; t < P; t++) begin
        bits = $urandom;
        done_in[t] = bits[0];
        have_in[t] = bits[1];
        wait_in[t] = bits[2];
        near_in[t] = bits[3];
        past_in[t] = bits[4];
        force_in[t] = bits[5];
        busy_in[t] = bits[6];
        tbl_bad_in[t] = bits[7];
        passed_in[t] = bits[8];
        far_in[t] = bits[9];
        fatal_in[t] = bits[10];
      end
      next_window();
    end
    quiet_inputs();
    windows(4);
    $display(
        "%0dx%0d random: %0d rounds, %0d near steps, %0d frame jumps, %0d held by wait, %0d halts, %0d refused, %0d activated at once, %0d at a boundary",
        MX, MY, m_started, n_steps, n_jumps, n_held, n_halts, n_refused, n_at_once, n_boundary);
    check(
        m_started >= 5 && n_steps >= 5 && n_jumps >= 5 && n_held >= 5 && n_halts >= 5
          && n_refused >= 5 && n_at_once >= 5 && n_boundary >= 5,
        "random run reached every rule");
  endtask

  // The ports restarted behind START_TS after going down, so none reports a header at or past
  // it and a commit that halves the frame arms with the pointer beyond the new frame's end.
  // The interface specification's barrier rule then wraps the pointer on its next step and
  // skips no group on a frame jump.
  task automatic scn_shrink_behind();
    logic [CFG_W-1:0] c;
    int unsigned skips;
    bit applied;
    apply_reset("shrink behind the pointer");
    next_window();
    start_fabric(0, 4, 3000);
    near_in[0] = 1;
    windows(100);
    near_in[0] = 0;
    check(ptr_ts_0 == 3000 && ptr_group_0 == 100, "pointer at group 100 of 128");
    @(negedge clk);
    skips = skip_count_0;
    check(skips == 100, "one skip per near step");
    next_window();

    c = make_cfg(1, 0, 0, 0, 2, 2996);
    cfg_shadow = c;
    csr_commit = 1;
    next_window();
    check(st_taken_0, "commit of 64 groups per frame taken");
    next_window();
    check(pend_armed_0 && !st_refused_0 && act_cfg_0 != c,
          "no port past START_TS: the change of channel count arms");
    next_window();
    check(cfg_activate_0 && act_cfg_0 == c && ptr_ts_0 == 3000 && ptr_group_0 == 100,
          "activation at the next boundary keeps the pointer beyond the new frame");
    windows(2);
    check(ptr_ts_0 == 3000 && ptr_group_0 == 100 && skip_count_0 == skips,
          "silent links leave the pointer still");

    // a frame jump from beyond the end skips nothing
    past_in[P-1] = 1;
    next_window();
    past_in[P-1] = 0;
    check(ptr_ts_0 == 3004 && ptr_group_0 == 0, "past jumps to group 0 of the next frame");
    @(negedge clk);
    check(skip_count_0 == skips, "no group left in the frame to skip");

    // a near step from beyond the end wraps to the next frame
    apply_reset("shrink behind the pointer, near step");
    next_window();
    start_fabric(0, 4, 3100);
    near_in[0] = 1;
    windows(90);
    near_in[0] = 0;
    check(ptr_ts_0 == 3100 && ptr_group_0 == 90, "pointer at group 90 of 128");
    commit_and_wait(make_cfg(1, 0, 0, 0, 2, 3096), applied);
    check(applied && ptr_ts_0 == 3100 && ptr_group_0 == 90,
          "the change applies with the pointer beyond the new frame");
    @(negedge clk);
    skips = skip_count_0;
    next_window();
    near_in[1%P] = 1;
    next_window();
    near_in[1%P] = 0;
    check(ptr_ts_0 == 3104 && ptr_group_0 == 0, "near wraps to group 0 of the next frame");
    @(negedge clk);
    check(skip_count_0 == skips + 1, "the near step counts one skip");
  endtask

  initial begin
    finished = 0;
    passed = 0;
    failed = 0;
    rst_n = 0;
    csr_commit = 0;
    csr_halt = 0;
    cfg_shadow = RESET_CFG;
    quiet_inputs();
    scn_idle_commit();
    scn_back_to_back();
    scn_skip_and_jump();
    scn_silent_and_force();
    scn_nack();
    scn_arm_activate();
    scn_halt_resume();
    scn_reset_mid_round();
    scn_bf_select();
    scn_random();
    if ($test$plusargs("SHRINK_BEHIND")) scn_shrink_behind();
    @(negedge clk);
    finished = 1;
  end

endmodule
