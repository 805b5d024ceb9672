  // CASE TEST HELPERS
  localparam int CaseGroups = Channels / 16;
  localparam int CaseGroupCycles = 136;  // one group at 16 beats in every 17 cycles
  localparam bit [7:0] CaseCounterLast = `EUF_TA_LEN_ERR;

  // Interrupt rise and the first activation seen at tile 0
  longint case_irq_rise = -1;
  bit     case_act_watch = 1'b0;
  logic [CfgW-1:0] case_act_prev;
  longint case_act_cycle = -1;
  int     case_act_in_flight = -1;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && irq === 1'b1 && case_irq_rise < 0) case_irq_rise = cycle;
    if (!case_act_watch) begin
      case_act_prev = obs_act_cfg[0+:CfgW];
    end else if (case_act_cycle < 0 && obs_act_cfg[0+:CfgW] !== case_act_prev) begin
      case_act_cycle = cycle;
`ifndef EUF_TB_IDEAL
      case_act_in_flight = u_mon.head_cycle.num();
`endif
    end
  end

  task automatic clear_irq(bit [31:0] enable);
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'hFF);
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, enable);
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 0, "IRQ_STATUS after the clear");
    case_irq_rise = -1;
  endtask

  // Causes expected from the error counters the test set and the masks the model predicts.
  function automatic bit [31:0] expected_irq_status(bit applied);
    bit [31:0] bits;
    bits = '0;
    bits[`EUF_IRQ_APPLIED] = applied;
    for (int t = 0; t < P; t++) begin
      if (expected_error(t, `EUF_TA_LATE) != 0) bits[`EUF_IRQ_LATE] = 1'b1;
      if (expected_error(t, `EUF_TA_OVERFLOW) != 0) bits[`EUF_IRQ_OVERFLOW] = 1'b1;
      if (expected_error(t, `EUF_TA_HDR_ERR) != 0) bits[`EUF_IRQ_HDR_ERR] = 1'b1;
      if (expected_error(t, `EUF_TA_LINK_DOWN) != 0) bits[`EUF_IRQ_LINK_DOWN] = 1'b1;
      if (euf_ref_model::masked_cells[t] != 0) bits[`EUF_IRQ_MASKED] = 1'b1;
    end
    return bits;
  endfunction

  task automatic check_irq_status(bit applied);
    bit [31:0] value;
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value == expected_irq_status(applied),
          $sformatf("IRQ_STATUS 0x%08h at the end, expected 0x%08h", value,
                    expected_irq_status(applied)));
  endtask

  // GAP is not among the counters of check_counters.
  task automatic check_gap_counters();
    bit [31:0] value;
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_GAP, value);
      check(value == expected_error(t, `EUF_TA_GAP),
            $sformatf("tile %0d GAP %0d, expected %0d", t, value, expected_error(t, `EUF_TA_GAP)));
    end
`endif
  endtask

  // Skew of group i: latest minus earliest last beat over the given ports.
  function automatic longint group_skew(int i, int first_port, int ports);
    longint lo, hi;
    lo = 64'h7FFF_FFFF_FFFF_FFFF;
    hi = -1;
    for (int p = first_port; p < first_port + ports; p++) begin
      if (i >= feng_group_cycle[p].size()) return -1;
      if (feng_group_cycle[p][i] < lo) lo = feng_group_cycle[p][i];
      if (feng_group_cycle[p][i] > hi) hi = feng_group_cycle[p][i];
    end
    return hi - lo;
  endfunction

  // Groups a source lost, from the masks of the blocks that arrived, in loss mode.
  function automatic int source_groups_lost(int source, int frames);
    int lost;
    bit [79:0] k;
    lost = 0;
    for (int f = 0; f < frames; f++) begin
      for (int g = 0; g < CaseGroups; g++) begin
        k = euf_scoreboard::group_key(frame_ts(f), 16 * g);
        if (!euf_scoreboard::group_mask.exists(k) || !euf_scoreboard::group_mask[k][source]) lost++;
      end
    end
    return lost;
  endfunction

  task automatic start_case(euf_ref_model::cfg_t c, int drain, int lto, bit [31:0] irq_enable,
                            int frames);
    // The 2x2 forms run on the reset schedule, since the reference exists at 4x4 only.
    if (P != 16 && P != 4) $fatal(1, "test %s runs on the 4x4 or the 2x2 array", test_name);
    if (P == 16 && !use_ref_sched) $fatal(1, "test %s runs with +SCHED=ref", test_name);
    watchdog_limit = longint'(frames + 4) * FrameCycles + 60000;
    reset_dut();
    start_run(c, drain, lto);
    clear_irq(irq_enable);
    clear_plan();
    plan_streams(P, c.start_ts, frames, c.fmt, c.channels);
  endtask

  // Round starts at tile 0, from rnd_start in phase 0 of the first slot of each round
  longint case_round_begin[$];

`ifndef EUF_TB_IDEAL
  always @(posedge clk) begin
    if (track_rounds && u_dut.gen_tile[0].u_tile.u_mode.rnd_start === 1'b1)
      case_round_begin.push_back(cycle);
  end
`endif

  // TESTS OF THE CORNER CASES AT FULL SIZE

  // Port 10 stops for good in frame 1, three beats into cell 6 of group 20, while rounds run
  // back to back. Group 20 is dropped, the port goes down exactly one link timeout later, the
  // LINK_DOWN interrupt rises, and every later block carries port 10 masked. The live ports
  // lose nothing.
  task automatic test_dead_midcell();
    localparam int Frames = 4;
    localparam int LinkTimeout = 512;
    localparam int DeadPort = (P == 16) ? 10 : 2;
    localparam int DieBeat = 1 + 128 * 20 + 8 * 6 + 3;
    longint last_beat;
    longint round_at;
    bit [31:0] value;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    start_case(cfg, 96, LinkTimeout, 32'h1 << `EUF_IRQ_LINK_DOWN, Frames);
    plan[DeadPort][1].action = FRAME_DIE;
    plan[DeadPort][1].die_beat = DieBeat;
    random_skew(32);
    predict_from_plan(cfg);
    // The dead port goes down once, and every live port once after its last frame.
    for (int p = 0; p < P; p++) exp_error[error_key(p, `EUF_TA_LINK_DOWN)] = 1;
    u_mon.count_ready = 1'b1;
    track_rounds = 1'b1;
    feng_go = 1'b1;

    // Death in mid-round
    wait (feng_done[DeadPort] === 1'b1);
    last_beat = feng_last_beat_cycle[DeadPort];
    check(feng_header_cycle[DeadPort].size() == 2 &&
          feng_group_cycle[DeadPort].size() == CaseGroups + 20,
          $sformatf("dead port sent %0d headers and %0d whole groups, expected 2 and %0d",
                    feng_header_cycle[DeadPort].size(), feng_group_cycle[DeadPort].size(),
                    CaseGroups + 20));
    // A round runs for its 16 slots from phase 0 of its first slot, so a last beat taken in
    // any of its 128 cycles, the first included, falls inside it.
    round_at = -1;
    foreach (case_round_begin[i])
      if (case_round_begin[i] <= last_beat) round_at = case_round_begin[i];
    $display("%0t port %0d last beat at cycle %0d, %0d cycles into the round that started at %0d",
             $time, DeadPort, last_beat, last_beat - round_at, round_at);
    check(round_at >= 0 && last_beat - round_at < 16 * 8, "the port dies inside a running round");

    // Link timeout: nothing before it, the counter and the interrupt after it
    wait_until(last_beat + LinkTimeout - 200);
`ifndef EUF_TB_IDEAL
    u_apb.read_tile(DeadPort, `EUF_TA_LINK_DOWN, value);
    check(value == 0, $sformatf("LINK_DOWN %0d before the link timeout", value));
`endif
    check(case_irq_rise < 0, "irq high before the link timeout");
    wait_until(last_beat + LinkTimeout + 2000);
    $display("irq rose %0d cycles after the last beat (link timeout %0d)", case_irq_rise - last_beat,
             LinkTimeout);
    check(case_irq_rise > last_beat + LinkTimeout,
          $sformatf("irq rose at cycle %0d, the port goes down at %0d", case_irq_rise,
                    last_beat + LinkTimeout + 2));
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value[`EUF_IRQ_LINK_DOWN], $sformatf("IRQ_STATUS 0x%08h, LINK_DOWN clear", value));
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_LINK_DOWN, value);
      check(value == ((t == DeadPort) ? 1 : 0),
            $sformatf("tile %0d LINK_DOWN %0d after the death", t, value));
    end
`endif

    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_irq_status(1'b0);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    $display("dead_midcell: port %0d masked in %0d cells at tile 0", DeadPort,
             euf_ref_model::masked_cells[0]);
  endtask

  // OUT-OF-SEQUENCE HEADERS
  // Port 6 breaks its stream in frame 1 of 3. Where the fault costs port 6 a frame time, the
  // other ports idle for that frame too, so the streams stay aligned and the fault alone decides
  // what is lost. Where port 6 loses data but not time, the others go on and the pointer waits
  // for port 6 until the staging forces the rounds.
  localparam int HdrPort = (P == 16) ? 6 : 1;
  localparam int HdrShortPort = (P == 16) ? 11 : 3;

  task automatic test_header(string kind);
    localparam int Frames = 3;
    int cut_a, cut_b;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    start_case(cfg, 96, 65535, '0, Frames);
    random_skew(32);
    case (kind)
      "backward": begin
        // A frame one frame older than frame 0, sent ahead of frame 1
        plan[HdrPort][1].action = FRAME_BACKWARD;
        plan[HdrPort][1].back_ts = frame_ts(0) - longint'(tsamples(1'b0));
        for (int p = 0; p < P; p++) if (p != HdrPort) plan[p][1].idle_before = FrameCycles;
        exp_error[error_key(HdrPort, `EUF_TA_DUP)] = 1;
      end
      "dup": begin
        plan[HdrPort][1].action = FRAME_DUPLICATE;
        for (int p = 0; p < P; p++) if (p != HdrPort) plan[p][2].idle_before = FrameCycles;
        exp_error[error_key(HdrPort, `EUF_TA_DUP)] = 1;
      end
      "gap": begin
        // Frame 1 is never sent, and frame 2 comes in its own time.
        plan[HdrPort][1].action = FRAME_GAP;
        plan[HdrPort][2].idle_before = FrameCycles;
        exp_error[error_key(HdrPort, `EUF_TA_GAP)] = 1;
      end
      "flip": begin
        // Timestamp bit 40 set: far ahead of the pointer, dropped; frame 2 is then a gap.
        plan[HdrPort][1].action = FRAME_CORRUPT;
        plan[HdrPort][1].flip_bit = 40;
        exp_error[error_key(HdrPort, `EUF_TA_HDR_ERR)] = 1;
        exp_error[error_key(HdrPort, `EUF_TA_GAP)] = 1;
      end
      "short": begin
        // Port 6 ends inside group 23; port 11 ends on the last beat of group 39, which is
        // dropped although complete. Both idle for the beats they left out.
        cut_a = 1 + 128 * 23 + 50;
        cut_b = 1 + 128 * 40;
        plan[HdrPort][1].length_delta = cut_a - (1 + 8 * Channels);
        plan[HdrShortPort][1].length_delta = cut_b - (1 + 8 * Channels);
        plan[HdrPort][2].idle_before = (1 + 8 * Channels - cut_a) * 17 / 16;
        plan[HdrShortPort][2].idle_before = (1 + 8 * Channels - cut_b) * 17 / 16;
        exp_error[error_key(HdrPort, `EUF_TA_LEN_ERR)] = 1;
        exp_error[error_key(HdrShortPort, `EUF_TA_LEN_ERR)] = 1;
      end
      "long": begin
        // 100 beats of noise after the last channel, the first of them a header of port 7 with
        // a valid sync word, which must be discarded too. Port 6 lags by about 106 cycles after
        // it.
        plan[HdrPort][1].length_delta = 100;
        port_noise_header[HdrPort] = HdrPort + 1;
        exp_error[error_key(HdrPort, `EUF_TA_LEN_ERR)] = 1;
      end
      default: $fatal(1, "unknown header case %s", kind);
    endcase
    predict_from_plan(cfg);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_gap_counters();
    check_irq_status(1'b0);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    $display("header %s: port %0d masked cells at tile 0 %0d, rounds %0d, skips %0d", kind,
             HdrPort, euf_ref_model::masked_cells[0], euf_ref_model::predicted_rounds,
             euf_ref_model::skipped_groups);
  endtask

  // Sixteen sources to eight at full load. Software commits in frame 0 with START_TS at frame
  // 2. Ports 8 to 15 keep sending, and their frames from START_TS on are dropped without an
  // event. The new configuration takes over at a round boundary while the last cells of the
  // 16-source rounds are still in the mesh, and those finish under their own layout.
  task automatic test_commit_halve();
    localparam int Frames = 4;
    euf_ref_model::cfg_t next;
    longint go_cycle;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    next = make_cfg(1'b0, 1, 0, Channels, frame_ts(2));
    start_case(cfg, 96, 65535, '0, Frames);
    random_skew(32);
    predict_change(cfg, next);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    wait_until(go_cycle + FrameCycles / 2);
    check(gen_port[0].u_feng.frames_sent == 0, "commit written in frame 0");
    case_act_watch = 1'b1;
    commit_change(next, 96, 65535);
    $display("activation at cycle %0d with %0d cells in flight", case_act_cycle - go_cycle,
             case_act_in_flight);
    check(case_act_cycle > 0, "no change of the active configuration seen at tile 0");
    check(case_act_in_flight > 0,
          $sformatf("%0d cells in flight at the activation", case_act_in_flight));
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_gap_counters();
    check_irq_status(1'b1);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
  endtask

  // Every X-engine stops for a long stall at full load. The ejector rings fill, BUSY stops the
  // rounds, the staging fills and then drops whole groups. Throughout the stall every counter of
  // every tile is read over VN1, and each read must complete within the tile-window bound.
  // Afterwards every block is checked under its mask, and every group a source lost is counted
  // once at it. After 8,000 cycles the pointer is back in frame 1 when the frame 2 headers
  // arrive. After 12,000 they are more than one frame ahead of the pointer, so frame 2 is
  // dropped as a header error, and frame 3, which follows it in sequence, outside the window
  // as well; the accounting counts such a frame as all its groups.
  localparam int TileReadBound = 256;  // setup phase to PREADY high, in cycles

  task automatic test_xeng_stall_reads(int stall, int frames);
    localparam int Warmup = 5000;
    localparam int Counters = int'(CaseCounterLast) / 4 + 1;
    longint go_cycle;
    longint stall_end;
    int sweeps;
    int reads;
    int wait_max;
    int wait_now;
    int over_bound;
    int non_monotonic;
    int seen;
    int passed;
    int lost[MaxPorts];
    int overflow_total;
    int overflow_in_stall;
    bit [31:0] last_value[MaxPorts][Counters];
    bit [31:0] value;
    bit [31:0] rounds_frozen_a, rounds_frozen_b;
    bit frozen_taken;
    bit sweep_cut;
    longint unsigned ts;
    int group;
    bit [79:0] k;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    start_case(cfg, 96, 65535, '0, frames);
    random_skew(32);
    predict_from_plan(cfg);
    euf_scoreboard::loss_allowed = 1'b1;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    wait_until(go_cycle + Warmup);
    xeng_pause_start = cycle + 16;
    xeng_pause_cycles = stall;
    xeng_pause_go = 1'b1;
    stall_end = xeng_pause_start + stall;

    // Counter sweeps over VN1 until the stall ends, ROUNDS from 2,000 cycles in
    foreach (last_value[t, c]) last_value[t][c] = '0;
    sweeps = 0;
    reads = 0;
    wait_max = 0;
    over_bound = 0;
    non_monotonic = 0;
    overflow_in_stall = 0;
    frozen_taken = 1'b0;
    sweep_cut = 1'b0;
    while (!sweep_cut) begin
      for (int t = 0; t < P && !sweep_cut; t++) begin
        for (int c = 0; c < Counters && !sweep_cut; c++) begin
          int waits_before;
          if (cycle >= stall_end - 300) begin
            sweep_cut = 1'b1;
            continue;
          end
          if (!frozen_taken && cycle >= xeng_pause_start + 2000) begin
            u_apb.read_ok(`EUF_RA_ROUNDS, rounds_frozen_a);
            frozen_taken = 1'b1;
          end
          waits_before = u_apb.wait_states;
          u_apb.read_tile(t, 8'(4 * c), value);
          // Setup and first access cycle, then the wait states
          wait_now = 2 + u_apb.wait_states - waits_before;
          reads++;
          if (wait_now > wait_max) wait_max = wait_now;
          if (wait_now > TileReadBound) begin
            over_bound++;
            if (over_bound <= 5)
              $display("%0t tile %0d offset 0x%02h: PREADY %0d cycles after setup", $time, t,
                       4 * c, wait_now);
          end
          if (value < last_value[t][c]) non_monotonic++;
          last_value[t][c] = value;
        end
      end
      if (!sweep_cut) sweeps++;
    end
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds_frozen_b);
    check(frozen_taken && cycle < stall_end, "ROUNDS read twice inside the stall");
    for (int t = 0; t < P; t++) overflow_in_stall += int'(last_value[t][`EUF_TA_OVERFLOW / 4]);
    $display("stall: %0d full sweeps, %0d tile reads, longest %0d cycles from setup to PREADY (bound %0d), OVERFLOW %0d by the last read",
             sweeps, reads, wait_max, TileReadBound, overflow_in_stall);
    check(sweeps >= 1, "no full counter sweep in the stall");
    check(over_bound == 0,
          $sformatf("%0d tile reads waited longer than %0d cycles", over_bound, TileReadBound));
    check(non_monotonic == 0, $sformatf("%0d counter reads went backward", non_monotonic));
    check(rounds_frozen_a == rounds_frozen_b,
          $sformatf("ROUNDS moved from %0d to %0d with the rings full", rounds_frozen_a,
                    rounds_frozen_b));
    check(overflow_in_stall > 0, "the staging dropped nothing while the counters were read");

    wait_traffic(2000, 5000);

    // Groups delivered, each with all its blocks
    seen = 0;
    for (int f = 0; f < frames; f++) begin
      for (int g = 0; g < CaseGroups; g++) begin
        k = euf_scoreboard::group_key(frame_ts(f), 16 * g);
        if (euf_scoreboard::group_mask.exists(k)) begin
          seen++;
          check(euf_scoreboard::group_blocks[k] == 16,
                $sformatf("group (%0h, %0d): %0d blocks, expected 16", frame_ts(f), g,
                          euf_scoreboard::group_blocks[k]));
        end
      end
    end
    read_pointer(ts, group);
    passed = pointer_index(ts, group);
    u_apb.read_expect(`EUF_RA_ROUNDS, seen, "ROUNDS against the groups delivered");
    u_apb.read_expect(`EUF_RA_SKIPS, passed - seen, "SKIPS against the groups the pointer passed");

    // Every lost group counted once at its source, a frame dropped as a header error as all
    // its groups
    overflow_total = 0;
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      int overflow, late, header;
      lost[t] = source_groups_lost(t, frames);
      u_apb.read_tile(t, `EUF_TA_OVERFLOW, value);
      overflow = int'(value);
      u_apb.read_tile(t, `EUF_TA_LATE, value);
      late = int'(value);
      u_apb.read_tile(t, `EUF_TA_HDR_ERR, value);
      header = int'(value);
      overflow_total += overflow;
      $display("source %2d: %0d groups lost, OVERFLOW %0d, LATE %0d, HDR_ERR %0d", t, lost[t],
               overflow, late, header);
      check(lost[t] == overflow + late + CaseGroups * header,
            $sformatf("source %0d: %0d groups lost, OVERFLOW %0d + LATE %0d + HDR_ERR %0d frames",
                      t, lost[t], overflow, late, header));
      u_apb.read_tile(t, `EUF_TA_CELLS_SENT, value);
      check(value == euf_scoreboard::source_cells[t],
            $sformatf("tile %0d CELLS_SENT %0d, cells seen at the egress %0d", t, value,
                      euf_scoreboard::source_cells[t]));
      u_apb.read_tile(t, `EUF_TA_CELLS_RECV, value);
      check(value == euf_scoreboard::mask_set[t],
            $sformatf("tile %0d CELLS_RECV %0d, cells in its blocks %0d", t, value,
                      euf_scoreboard::mask_set[t]));
      u_apb.read_tile(t, `EUF_TA_MASKED, value);
      check(value == euf_scoreboard::mask_clear[t],
            $sformatf("tile %0d MASKED %0d, masked cells in its blocks %0d", t, value,
                      euf_scoreboard::mask_clear[t]));
      for (int c = 0; c <= int'(CaseCounterLast) / 4; c++) begin
        bit [7:0] offset;
        offset = 8'(4 * c);
        if (offset inside {`EUF_TA_CELLS_SENT, `EUF_TA_CELLS_RECV, `EUF_TA_BYPASS, `EUF_TA_HOPS,
                           `EUF_TA_LATE, `EUF_TA_OVERFLOW, `EUF_TA_MASKED, `EUF_TA_HDR_ERR})
          continue;
        u_apb.read_tile(t, offset, value);
        check(value == 0, $sformatf("tile %0d counter 0x%02h is %0d, expected 0", t, offset,
                                    value));
      end
    end
`endif
    check(overflow_total > 0, "no OVERFLOW after a stall that fills the staging");
    $display("xeng_stall_reads: %0d of %0d groups delivered, OVERFLOW %0d", seen,
             frames * CaseGroups, overflow_total);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
  endtask

  // SKEW AT THE WINDOW
  // Ports 8 to 15 run exactly Lag cycles behind ports 0 to 7, beat for beat, because every
  // port's rate pattern starts after its start delay.
  task automatic plan_skew(int lag);
    for (int p = 0; p < P; p++) begin
      port_rate_restart[p] = 1'b1;
      port_start_delay[p] = (p >= P / 2) ? lag : 0;
    end
  endtask

  task automatic print_skew(string what, int from, int to, output longint skew_min,
                            output longint skew_max);
    longint s;
    skew_min = 64'h7FFF_FFFF_FFFF_FFFF;
    skew_max = -1;
    for (int i = from; i < to; i++) begin
      s = group_skew(i, 0, P);
      if (s < skew_min) skew_min = s;
      if (s > skew_max) skew_max = s;
    end
    $display("%s: groups %0d to %0d, skew between F-engines %0d to %0d cycles", what, from, to - 1,
             skew_min, skew_max);
  endtask

  // Target 4: 4,096 cycles of skew between F-engines at full rate, nothing lost.
  task automatic test_target4_skew();
    localparam int Frames = 3;
    localparam int Lag = 4096;
    longint skew_min, skew_max;
    int lost_groups;
    int dropped;
    bit [31:0] value;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    start_case(cfg, 96, 65535, '0, Frames);
    plan_skew(Lag);
    predict_from_plan(cfg);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_irq_status(1'b0);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    print_skew("target 4", 0, Frames * CaseGroups, skew_min, skew_max);
    check(skew_min == Lag && skew_max == Lag,
          $sformatf("skew %0d to %0d cycles, expected exactly %0d", skew_min, skew_max, Lag));

    // Source groups lost: dropped at the ingress or staging, or masked at the egress
    dropped = 0;
    lost_groups = 0;
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_LATE, value);
      dropped += int'(value);
      u_apb.read_tile(t, `EUF_TA_OVERFLOW, value);
      dropped += int'(value);
      u_apb.read_tile(t, `EUF_TA_MASKED, value);
      lost_groups += int'(value);
    end
`endif
    lost_groups = lost_groups / 16 + euf_scoreboard::pending(P);
    check(dropped == 0 && lost_groups == 0,
          $sformatf("%0d groups dropped and %0d lost", dropped, lost_groups));
    $display("target 4: skew %0d cycles absorbed at full rate, groups lost %0d of %0d (LATE + OVERFLOW %0d)",
             skew_max, lost_groups, P * Frames * CaseGroups, dropped);
  endtask

  // One group past the window. Ports 8 to 15 start 4,232 cycles behind, and ports 0 to 7 pause
  // 136 cycles ahead of their group 32, so the lag is 4,096 cycles from there on. Ports 0 to 7
  // fill their staging to within 4 cells of full while holding group 0 before the late ports
  // hold it, so round 0 is forced without them. For group 1 and later the fill needs group 32,
  // which comes after the pause, and the late ports are waited for. Exactly group 0 of each
  // late port is lost, counted once as LATE, and masked.
  task automatic test_skew_past();
    localparam int Frames = 3;
    localparam int Lag = 4096 + CaseGroupCycles;
    longint skew_min, skew_max;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    start_case(cfg, 96, 65535, '0, Frames);
    plan_skew(Lag);
    for (int p = 0; p < P / 2; p++) begin
      plan[p][0].stall_group = 32;
      plan[p][0].stall_cycles = CaseGroupCycles;
    end
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    for (int p = P / 2; p < P; p++) begin
      euf_ref_model::set_held(p, StartTs, 0, 1'b0);
      exp_error[error_key(p, `EUF_TA_LATE)] = 1;
    end
    euf_ref_model::predict(cfg);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_irq_status(1'b0);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    print_skew("skew past", 0, 32, skew_min, skew_max);
    check(skew_min == Lag && skew_max == Lag,
          $sformatf("skew of groups 0 to 31 %0d to %0d cycles, expected %0d", skew_min, skew_max,
                    Lag));
    print_skew("skew past", 32, Frames * CaseGroups, skew_min, skew_max);
    check(skew_min == 4096 && skew_max == 4096,
          $sformatf("skew from group 32 on %0d to %0d cycles, expected 4096", skew_min, skew_max));
    $display("skew past: %0d cycles for group 0, one group of each of %0d late ports lost",
             Lag, P / 2);
  endtask

  // Late groups. The link timeout expires on every port before the F-engines start, so no port
  // holds the pointer back. Ports other than 9 start together; port 9 starts 748 cycles
  // (5.5 groups) after them. By its first header the others have completed groups 0 to 4 and
  // their rounds have started, so port 9's groups 0 to 4 are older than the pointer when they
  // arrive: each is dropped, counted LATE once, and masked. From its header on port 9 is up,
  // the pointer waits for it at group 5, and it loses nothing more.
  task automatic test_late_groups();
    localparam int Frames = 3;
    localparam int LinkTimeout = 512;
    localparam int LatePort = (P == 16) ? 9 : 1;
    localparam int LateGroups = 5;
    localparam int Start = 1000;
    localparam int Lag = 748;
    bit [31:0] value;
    longint go_cycle;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    start_case(cfg, 96, LinkTimeout, '0, Frames);
    for (int p = 0; p < P; p++) begin
      port_rate_restart[p] = 1'b1;
      port_start_delay[p] = Start + ((p == LatePort) ? Lag : 0);
      // Down once before the start and once after the last frame
      exp_error[error_key(p, `EUF_TA_LINK_DOWN)] = 2;
    end
    exp_error[error_key(LatePort, `EUF_TA_LATE)] = LateGroups;
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    for (int g = 0; g < LateGroups; g++) euf_ref_model::set_held(LatePort, StartTs, g, 1'b0);
    euf_ref_model::predict(cfg);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    // Every port down before the first beat
    wait_until(go_cycle + Start - 300);
`ifndef EUF_TB_IDEAL
    u_apb.read_tile(LatePort, `EUF_TA_LINK_DOWN, value);
    check(value == 1, $sformatf("tile %0d LINK_DOWN %0d before the start", LatePort, value));
    u_apb.read_tile(0, `EUF_TA_LINK_DOWN, value);
    check(value == 1, $sformatf("tile 0 LINK_DOWN %0d before the start", value));
`endif
    check(cycle < go_cycle + Start, "link reads ended before the F-engines start");

    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_irq_status(1'b0);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check(feng_header_cycle[LatePort].size() > 0 && feng_header_cycle[0].size() > 0 &&
          feng_header_cycle[LatePort][0] - feng_header_cycle[0][0] == Lag,
          $sformatf("port %0d header exactly %0d cycles behind port 0", LatePort, Lag));
    $display("late groups: port %0d lost groups 0 to %0d, %0d masked cells at tile 0", LatePort,
             LateGroups - 1, euf_ref_model::masked_cells[0]);
  endtask

  // TEST SELECTION
  `EUF_TOP_TEST("dead_midcell", test_dead_midcell())
  `EUF_TOP_TEST("hdr_backward", test_header("backward"))
  `EUF_TOP_TEST("hdr_dup", test_header("dup"))
  `EUF_TOP_TEST("hdr_gap", test_header("gap"))
  `EUF_TOP_TEST("hdr_flip", test_header("flip"))
  `EUF_TOP_TEST("hdr_short", test_header("short"))
  `EUF_TOP_TEST("hdr_long", test_header("long"))
  `EUF_TOP_TEST("commit_halve", test_commit_halve())
  `EUF_TOP_TEST("xeng_stall_reads", test_xeng_stall_reads(8000, 3))
  `EUF_TOP_TEST("xeng_stall_long", test_xeng_stall_reads(12000, 4))
  `EUF_TOP_TEST("target4_skew", test_target4_skew())
  `EUF_TOP_TEST("skew_past", test_skew_past())
  `EUF_TOP_TEST("late_groups", test_late_groups())
