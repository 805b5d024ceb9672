  // X-ENGINE PAUSE AT EVERY PORT
  bit     xeng_pause_go = 1'b0;
  longint xeng_pause_start;
  longint xeng_pause_cycles;

  for (genvar p = 0; p < P; p++) begin : gen_xeng_pause
    initial begin
      wait (xeng_pause_go);
      gen_port[p].u_xeng.stall_start = xeng_pause_start;
      gen_port[p].u_xeng.stall_cycles = xeng_pause_cycles;
      gen_port[p].u_xeng.mode = READY_LONG_STALL;
    end
  end

  // ROUND STARTS AT TILE 0
  // Tile 0 sends one cell in every slot of a round it is a source in, so the first head of each
  // new round number marks the start of that round.
  bit       track_rounds = 1'b0;
  bit       tracked_valid = 1'b0;
  bit [7:0] tracked_round;
  longint   round_start[$];

  always @(posedge clk) begin
    if (track_rounds && obs_inj_head[0] === 1'b1) begin
      if (!tracked_valid || obs_inj_tag[15:8] != tracked_round) round_start.push_back(cycle);
      tracked_round = obs_inj_tag[15:8];
      tracked_valid = 1'b1;
    end
  end

  // Rounds seen at tile 0 that started in [from, to).
  function automatic int rounds_between(longint from, longint to);
    int n;
    n = 0;
    foreach (round_start[i]) if (round_start[i] >= from && round_start[i] < to) n++;
    return n;
  endfunction

  // Spacing of the rounds that started in [from, to), as a histogram.
  function automatic void print_spacing(string what, longint from, longint to);
    int hist[longint];
    longint sum;
    int n;
    sum = 0;
    n = 0;
    for (int i = 0; i + 1 < round_start.size(); i++) begin
      if (round_start[i] >= from && round_start[i + 1] < to) begin
        longint d;
        d = round_start[i + 1] - round_start[i];
        hist[d] = hist.exists(d) ? hist[d] + 1 : 1;
        sum += d;
        n++;
      end
    end
    $display("%s: %0d round intervals, mean %0.2f cycles", what, n,
             (n != 0) ? real'(sum) / real'(n) : 0.0);
    foreach (hist[d]) $display("    %4d cycles: %0d", d, hist[d]);
  endfunction

  // Groups port 0 has delivered whole, from its beat count.
  function automatic int groups_delivered(longint beats);
    longint frame_beats;
    longint in_frame;
    frame_beats = 1 + 8 * Channels;
    in_frame = beats % frame_beats;
    return int'(beats / frame_beats) * (Channels / 16) +
           ((in_frame == 0) ? 0 : int'((in_frame - 1) / 128));
  endfunction

  function automatic int pointer_index(longint unsigned ts, int group);
    return int'((ts - StartTs) / longint'(tsamples(1'b0))) * (Channels / 16) + group;
  endfunction

  task automatic check_rates(euf_ref_model::cfg_t c);
    real in_rate, out_rate, out_expected;
    out_expected = 128.0 * real'((1 + 8 * c.sources) * (16 / c.egress)) / 136.0 /
                   (real'(ClkPeriodPs) / 1000.0);
    for (int p = 0; p < P; p++) begin
      in_rate = gbps(ingress_beats[p], window_cycles);
      out_rate = gbps(egress_beats[p], window_cycles);
      $display("  port %2d: ingress %6.2f Gb/s, egress %6.2f Gb/s", p, in_rate, out_rate);
      check(out_rate > 0.99 * out_expected,
            $sformatf("port %0d egress %0.2f Gb/s, expected %0.2f", p, out_rate, out_expected));
    end
  endtask

  // TESTS OF THE REVIEW CASES

  // Full load with the reference schedule. Every X-engine stops for 2,000 cycles after warm-up.
  // The ejector ring fills, BUSY holds the rounds back and the staging takes the backlog. After
  // the pause rounds run at the shortest spacing until the backlog is gone, then at the data
  // rate. At S = 16 each egress port needs 129 cycles for a round's block, one more than the
  // 16 slots, so the shortest spacing is 129 cycles on average and the backlog drains at
  // 7 cycles per round.
  task automatic test_xeng_pause();
    localparam int Frames = 7;
    localparam int Warmup = 6000;
    localparam int Pause = 2000;
    localparam int Sample = 1024;
    longint go_cycle;
    longint pause_start;
    longint pause_end;
    longint sample_at;
    longint sample_cycle[$];
    bit [31:0] sample_rounds[$];
    bit [31:0] value;
    longint unsigned ts;
    int group;
    int backlog;
    int bound;
    longint predicted_drain;
    int first;
    int last_short;
    int n_drain, n_short, n_settled, n_settled_off, n_slipped, slip_allowed;
    longint drain_sum;
    longint drain_end;
    longint min_gap;
    if (P != 16) $fatal(1, "xeng_pause needs the 4x4 array");
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    bound = euf_ref_model::min_round_cycles(cfg);
    watchdog_limit = longint'(Frames + 3) * 8704 + 20000;
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    u_mon.count_ready = 1'b1;
    track_rounds = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    // Pause, with ROUNDS sampled every 1,024 cycles until the F-engines are done
    wait_until(go_cycle + Warmup);
    pause_start = cycle + 16;
    pause_end = pause_start + Pause;
    xeng_pause_start = pause_start;
    xeng_pause_cycles = Pause;
    xeng_pause_go = 1'b1;
    wait_until(pause_end);
    read_pointer(ts, group);
    backlog = groups_delivered(gen_port[0].u_feng.beats_sent) - pointer_index(ts, group);
    predicted_drain = euf_ref_model::drain_cycles(cfg, backlog);
    $display("%0t pause over: pointer (%0h, %0d), backlog %0d groups, model drain %0d cycles at %0d cycles per round",
             $time, ts, group, backlog, predicted_drain, bound);
    sample_at = cycle;
    while (feng_done !== {P{1'b1}}) begin
      u_apb.read_ok(`EUF_RA_ROUNDS, value);
      sample_cycle.push_back(cycle);
      sample_rounds.push_back(value);
      sample_at += Sample;
      wait_until(sample_at);
    end
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));

    // ROUNDS over time, against the rounds seen at tile 0
    $display("ROUNDS sampled every %0d cycles from the end of the pause:", Sample);
    for (int i = 0; i + 1 < sample_cycle.size(); i++) begin
      int delta;
      int seen;
      delta = int'(sample_rounds[i + 1] - sample_rounds[i]);
      seen = rounds_between(sample_cycle[i] - 32, sample_cycle[i + 1] - 32);
      $display("  cycle %6d: %3d rounds, %6.1f cycles per round, %3d seen at tile 0",
               sample_cycle[i] - go_cycle, delta,
               (delta != 0) ? real'(sample_cycle[i + 1] - sample_cycle[i]) / real'(delta) : 0.0,
               seen);
      check(seen >= delta - 1 && seen <= delta + 1,
            $sformatf("ROUNDS moved by %0d, tile 0 started %0d rounds", delta, seen));
    end

    // Spacing after the pause, up to the last interval under the data rate
    first = -1;
    foreach (round_start[i]) if (first < 0 && round_start[i] >= pause_end) first = i;
    check(first >= 0, "no round after the pause");
    if (first < 0) return;
    last_short = -1;
    for (int i = first; i + 1 < round_start.size(); i++)
      if (round_start[i + 1] - round_start[i] < 136) last_short = i;
    check(last_short >= first, "no round after the pause ran faster than the data rate");
    if (last_short < first) return;
    drain_end = round_start[last_short + 1];
    n_drain = 0;
    n_short = 0;
    drain_sum = 0;
    min_gap = 1000000;
    for (int i = first; i <= last_short; i++) begin
      longint d;
      d = round_start[i + 1] - round_start[i];
      n_drain++;
      drain_sum += d;
      if (d == 128) n_short++;
      if (d < min_gap) min_gap = d;
    end
    // Each frame's header beat makes a frame 8,705 cycles against 64 groups of 136, so the
    // arrivals drift one cycle a frame against the 8-cycle windows. A round may therefore wait
    // one extra window once per 8 frames of drift, and every other interval must be 136.
    n_settled = 0;
    n_settled_off = 0;
    n_slipped = 0;
    for (int i = last_short + 1; i + 1 < round_start.size(); i++) begin
      n_settled++;
      if (round_start[i + 1] - round_start[i] == 144) n_slipped++;
      else if (round_start[i + 1] - round_start[i] != 136) n_settled_off++;
    end
    slip_allowed = 1 + (n_settled * 136) / (8 * 8704);
    print_spacing("before the pause", go_cycle + 3000, pause_start);
    print_spacing("drain after the pause", round_start[first], drain_end + 1);
    print_spacing("after the drain", drain_end, cycle);
    $display("xeng_pause: first round %0d cycles after the pause, backlog drained %0d cycles after the pause (model %0d)",
             round_start[first] - pause_end, drain_end - pause_end, predicted_drain);
    $display("xeng_pause: %0d of %0d drain intervals at 128 cycles, mean %0.2f, bound %0d",
             n_short, n_drain, real'(drain_sum) / real'(n_drain), bound);
    check(min_gap == 128, $sformatf("shortest round interval after the pause %0d cycles", min_gap));
    check(real'(drain_sum) / real'(n_drain) < real'(bound) + 1.0,
          $sformatf("mean round interval in the drain %0.2f cycles, bound %0d",
                    real'(drain_sum) / real'(n_drain), bound));
    check(drain_end - pause_end > predicted_drain * 4 / 5 &&
          drain_end - pause_end < predicted_drain * 6 / 5 + 1000,
          $sformatf("backlog drained in %0d cycles, model %0d", drain_end - pause_end,
                    predicted_drain));
    check(n_settled >= 20 && n_settled_off == 0 && n_slipped <= slip_allowed,
          $sformatf("after the drain %0d intervals, %0d of them 144 cycles (at most %0d from the header drift), %0d neither 136 nor 144",
                    n_settled, n_slipped, slip_allowed, n_settled_off));
  endtask

  // Halt in mid-traffic for 10,000 cycles while the F-engines keep sending, then a commit with
  // run set and START_TS at the next frame the streams have not begun. The staging fills and
  // overflows during the halt, the load moves the pointer past every held group, and output
  // resumes at START_TS without a reset.
  task automatic test_halt_resume();
    localparam int Frames = 5;
    localparam int HaltCycles = 10000;
    localparam bit [31:0] IrqMask = (32'h1 << `EUF_IRQ_HALTED) | (32'h1 << `EUF_IRQ_APPLIED);
    euf_ref_model::cfg_t next;
    longint go_cycle;
    longint halt_cycle;
    longint deadline;
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] rounds_halt;
    longint unsigned ts_halt;
    int group_halt;
    longint unsigned ts;
    int group;
    int blocks_halt;
    int consumed;
    int late;
    int overflow;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    next = make_cfg(1'b0, 0, 0, Channels, frame_ts(3));
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'hFF);
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, IrqMask);
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 0, "IRQ_STATUS before traffic");
    check(irq === 1'b0, "irq low before traffic");
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    // Halt in frame 1
    wait_until(go_cycle + FrameCycles + 2000);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_RUNNING_BIT] && !status[`EUF_ST_HALTED_BIT],
          $sformatf("STATUS 0x%08h before the halt, expected running", status));
    check(gen_port[0].u_feng.frames_sent == 1, "halt lands in frame 1");
    u_apb.halt();
    halt_cycle = cycle;
    deadline = cycle + 200;
    do u_apb.read_ok(`EUF_RA_STATUS, status);
    while (!status[`EUF_ST_HALTED_BIT] && cycle < deadline);
    $display("%0t halted %0d cycles after the CMD write, STATUS 0x%08h", $time,
             cycle - halt_cycle, status);
    check(status[`EUF_ST_HALTED_BIT] && !status[`EUF_ST_RUNNING_BIT],
          $sformatf("STATUS 0x%08h after the halt, expected halted", status));
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value[`EUF_IRQ_HALTED] && !value[`EUF_IRQ_APPLIED],
          $sformatf("IRQ_STATUS 0x%08h after the halt, expected HALTED only of the enabled causes",
                    value));
    check(irq === 1'b1, "irq high after the halt");

    // Rounds that started drain, then nothing moves
    wait_until(halt_cycle + 1000);
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds_halt);
    read_pointer(ts_halt, group_halt);
    blocks_halt = euf_scoreboard::block_count.sum();
    $display("%0t pointer at the halt (%0h, %0d), ROUNDS %0d, port 0 has delivered %0d groups",
             $time, ts_halt, group_halt, rounds_halt,
             groups_delivered(gen_port[0].u_feng.beats_sent));
    check(ts_halt == frame_ts(1), $sformatf("pointer ts %0h at the halt, expected frame 1", ts_halt));
    check(rounds_halt == 32'(pointer_index(ts_halt, group_halt)),
          $sformatf("ROUNDS %0d at the halt, pointer index %0d", rounds_halt,
                    pointer_index(ts_halt, group_halt)));
    u_apb.read_expect(`EUF_RA_SKIPS, 0, "SKIPS at the halt");

    // The model again, with the load from the halt pointer to START_TS. Blocks already taken by
    // the scoreboard are the same in both predictions and are dropped from the new one.
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::pointer_load(ts_halt, group_halt, next.start_ts);
    euf_ref_model::predict(cfg, next.start_ts);
    euf_ref_model::predict(next);
    for (int p = 0; p < P; p++) begin
      consumed = euf_scoreboard::block_count[p] + (euf_scoreboard::in_block[p] ? 1 : 0);
      repeat (consumed) void'(euf_ref_model::expected[p].pop_front());
    end
    $display("model: %0d blocks predicted, %0d groups lost per source to the load",
             euf_ref_model::predicted_blocks, euf_ref_model::lost_groups[0]);

    // Halted while the F-engines send
    for (int k = 1; k <= 4; k++) begin
      wait_until(halt_cycle + longint'(k * (HaltCycles - 500) / 4));
      u_apb.read_ok(`EUF_RA_STATUS, status);
      check(status[`EUF_ST_HALTED_BIT] && !status[`EUF_ST_RUNNING_BIT],
            $sformatf("STATUS 0x%08h %0d cycles into the halt", status, cycle - halt_cycle));
      u_apb.read_expect(`EUF_RA_ROUNDS, rounds_halt, "ROUNDS in the halt");
      check(euf_scoreboard::block_count.sum() == blocks_halt,
            $sformatf("%0d blocks out in the halt", euf_scoreboard::block_count.sum() - blocks_halt));
    end
`ifndef EUF_TB_IDEAL
    u_apb.read_tile(0, `EUF_TA_OVERFLOW, value);
    $display("%0t tile 0 OVERFLOW %0d late in the halt", $time, value);
    check(value > 0, "no overflow while the staging is full in the halt");
`endif

    // Resume ahead of the streams
    wait_until(halt_cycle + HaltCycles);
    check(gen_port[0].u_feng.frames_sent == 2, "commit lands in frame 2, ahead of START_TS");
    commit_change(next, 96, 65535, 2000);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_RUNNING_BIT] && !status[`EUF_ST_HALTED_BIT] &&
          status[`EUF_ST_APPLIED_BIT] && !status[`EUF_ST_PENDING_BIT],
          $sformatf("STATUS 0x%08h after the resume, expected running and applied", status));
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value[`EUF_IRQ_HALTED] && value[`EUF_IRQ_APPLIED],
          $sformatf("IRQ_STATUS 0x%08h after the resume, expected HALTED and APPLIED", value));
    read_pointer(ts, group);
    check(ts == next.start_ts && group == 0,
          $sformatf("pointer (%0h, %0d) after the resume, expected (%0h, 0)", ts, group,
                    next.start_ts));
    check(gen_port[0].u_feng.frames_sent == 2, "resumed before the streams reach START_TS");
    wait_traffic();
    check_counters(1'b1, 1'b0);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value[`EUF_IRQ_LATE] && value[`EUF_IRQ_OVERFLOW] && !value[`EUF_IRQ_MASKED] &&
          !value[`EUF_IRQ_HDR_ERR] && !value[`EUF_IRQ_LINK_DOWN],
          $sformatf("IRQ_STATUS 0x%08h at the end, expected LATE and OVERFLOW set, MASKED, HDR_ERR and LINK_DOWN clear",
                    value));

    // Every group lost to the halt counted once at its source
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      bit [7:0] offsets[6];
      string names[6];
      u_apb.read_tile(t, `EUF_TA_LATE, value);
      late = int'(value);
      u_apb.read_tile(t, `EUF_TA_OVERFLOW, value);
      overflow = int'(value);
      $display("tile %0d: LATE %0d, OVERFLOW %0d, groups lost %0d", t, late, overflow,
               euf_ref_model::lost_groups[t]);
      check(late + overflow == euf_ref_model::lost_groups[t],
            $sformatf("tile %0d LATE %0d + OVERFLOW %0d, expected %0d groups lost", t, late,
                      overflow, euf_ref_model::lost_groups[t]));
      check(late >= `EUF_STG_SLOTS,
            $sformatf("tile %0d LATE %0d, the %0d held groups go stale", t, late,
                      `EUF_STG_SLOTS));
      check(overflow > 0, $sformatf("tile %0d OVERFLOW 0", t));
      offsets = '{`EUF_TA_GAP, `EUF_TA_DUP, `EUF_TA_HDR_ERR, `EUF_TA_LINK_DOWN,
                  `EUF_TA_LATE_CELL, `EUF_TA_LEN_ERR};
      names = '{"GAP", "DUP", "HDR_ERR", "LINK_DOWN", "LATE_CELL", "LEN_ERR"};
      for (int k = 0; k < 6; k++) begin
        u_apb.read_tile(t, offsets[k], value);
        check(value == 0, $sformatf("tile %0d %s %0d, expected 0", t, names[k], value));
      end
    end
`endif
  endtask

  // Full load with the reference schedule and port 5 silent from the start of frame 1. It goes
  // down after the link timeout, every later block waits for the drain bound with port 5
  // masked, and the rounds must still keep up with the data rate.
  task automatic test_dead_full();
    localparam int Frames = 5;
    localparam int LinkTimeout = 512;
    localparam int DeadPort = 5;
    longint go_cycle;
    longint window_start;
    bit [31:0] rounds_start, rounds_end;
    longint unsigned ts;
    int group;
    int lag_start, lag_end;
    int arrived;
    bit [31:0] value;
    if (P != 16) $fatal(1, "dead_full needs the 4x4 array");
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = longint'(Frames + 3) * 8704 + 20000;
    reset_dut();
    start_run(cfg, 96, LinkTimeout);
    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    plan[DeadPort][1].action = FRAME_DIE;
    plan[DeadPort][1].die_beat = 0;
    random_skew(32);
    predict_from_plan(cfg);
    // The dead port goes down once, and every live port once after its last frame.
    for (int p = 0; p < P; p++) exp_error[error_key(p, `EUF_TA_LINK_DOWN)] = 1;
    u_mon.count_ready = 1'b1;
    track_rounds = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    // Window over frames 2 to 4
    wait_until(go_cycle + 2 * FrameCycles);
    for (int p = 0; p < P; p++) begin
      ingress_beats[p] = 0;
      egress_beats[p] = 0;
    end
    window_cycles = 0;
    measure_window = 1'b1;
    window_start = cycle;
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds_start);
    read_pointer(ts, group);
    arrived = groups_delivered(gen_port[0].u_feng.beats_sent);
    lag_start = arrived - pointer_index(ts, group);
    wait_until(go_cycle + Frames * FrameCycles - 1000);
    measure_window = 1'b0;
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds_end);
    read_pointer(ts, group);
    lag_end = groups_delivered(gen_port[0].u_feng.beats_sent) - pointer_index(ts, group);
    arrived = groups_delivered(gen_port[0].u_feng.beats_sent) - arrived;
    $display("dead_full: %0d rounds in %0d cycles, %0d groups delivered, %0.1f cycles per round",
             rounds_end - rounds_start, cycle - window_start, arrived,
             real'(cycle - window_start) / real'((rounds_end == rounds_start) ? 1 : rounds_end - rounds_start));
    $display("dead_full: pointer behind port 0 by %0d groups at the window start, %0d at its end",
             lag_start, lag_end);
    check(int'(rounds_end - rounds_start) >= arrived - 1,
          $sformatf("%0d rounds for %0d groups delivered in the window", rounds_end - rounds_start,
                    arrived));
    check(lag_end <= lag_start + 1 && lag_end <= 4,
          $sformatf("pointer lag grew from %0d to %0d groups", lag_start, lag_end));
    check_rates(cfg);
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    print_spacing("rounds after the death", go_cycle + FrameCycles, cycle);
`ifndef EUF_TB_IDEAL
    u_apb.read_tile(DeadPort, `EUF_TA_MASKED, value);
    $display("dead_full: tile %0d MASKED %0d, model %0d", DeadPort, value,
             euf_ref_model::masked_cells[DeadPort]);
`endif
  endtask

  // TEST SELECTION
  `EUF_TOP_TEST("xeng_pause", test_xeng_pause())
  `EUF_TOP_TEST("halt_resume", test_halt_resume())
  `EUF_TOP_TEST("dead_full", test_dead_full())
