  // RANDOM X-ENGINES AT EVERY PORT
  bit weak_xeng_go = 1'b0;
  int weak_xeng_low_pct;

  for (genvar p = 0; p < P; p++) begin : gen_weak_xeng
    initial begin
      wait (weak_xeng_go);
      gen_port[p].u_xeng.random_pct = weak_xeng_low_pct;
      gen_port[p].u_xeng.mode = READY_RANDOM;
    end
  end

  // Cells whose tail reached each tile's ejector, for counter reads in flight.
  int tile_tails[P];

  always @(posedge clk) begin : tail_count
    if (rst_n !== 1'b1) begin
      for (int t = 0; t < P; t++) tile_tails[t] = 0;
    end else begin
      for (int t = 0; t < P; t++) if (obs_ejc_tail[t] === 1'b1) tile_tails[t]++;
    end
  end

  // TILE-WINDOW READS AT FULL LOAD
  // Every port at full rate on the reference schedule, every X-engine dropping tready at
  // random in 2% of cycles, which still leaves each port above the 129 beats per 136 cycles
  // that a block of 16 sources needs. Counters are read over VN1 until the F-engines are done,
  // every second access at the far corner and the rest at each tile in turn. Each read must
  // complete within the tile-window bound, and its value must lie within what the monitors
  // counted between the request and the response.
  localparam int WindowFrames = 4;
  localparam int WindowXengLowPercent = 2;
  localparam int WindowBound = 256;

  int window_reads[P];
  int window_slowest[P];
  longint window_cycle_sum[P];
  bit [31:0] window_last_recv[P];
  int window_next_offset[P];

  task automatic window_read(int t);
    bit [7:0] offset;
    bit [31:0] value;
    longint heads_low;
    longint bypass_low;
    longint hops_low;
    int cycles;
    offset = 8'(4 * window_next_offset[t]);
    window_next_offset[t] = (window_next_offset[t] + 1) % CounterOffsets;
    heads_low = tile_heads[t];
    bypass_low = u_pmon.bypass_total[t];
    hops_low = u_pmon.hop_total[t];
    u_apb.read_tile(t, offset, value);
    cycles = u_apb.last_cycles;
    window_reads[t]++;
    window_cycle_sum[t] += cycles;
    if (cycles > window_slowest[t]) window_slowest[t] = cycles;
    check(cycles <= WindowBound,
          $sformatf("tile %0d offset 0x%02h took %0d cycles from setup to PREADY, bound %0d", t,
                    offset, cycles, WindowBound));
    case (offset)
      `EUF_TA_CELLS_SENT:
      check(in_range(value, heads_low, tile_heads[t]),
            $sformatf("tile %0d CELLS_SENT %0d, cells injected %0d to %0d over the read", t,
                      value, heads_low, tile_heads[t]));
      `EUF_TA_CELLS_RECV: begin
        check(value >= window_last_recv[t] && longint'(value) <= longint'(tile_tails[t]),
              $sformatf("tile %0d CELLS_RECV %0d, last read %0d, tails ejected %0d", t, value,
                        window_last_recv[t], tile_tails[t]));
        window_last_recv[t] = value;
      end
      `EUF_TA_BYPASS:
      check(in_range(value, bypass_low, u_pmon.bypass_total[t]),
            $sformatf("tile %0d BYPASS %0d, monitor counted %0d to %0d over the read", t, value,
                      bypass_low, u_pmon.bypass_total[t]));
      `EUF_TA_HOPS:
      check(in_range(value, hops_low, u_pmon.hop_total[t]),
            $sformatf("tile %0d HOPS %0d, monitor counted %0d to %0d over the read", t, value,
                      hops_low, u_pmon.hop_total[t]));
      default:
      check(value == 0, $sformatf("tile %0d counter 0x%02h reads %0d in a run without loss", t,
                                  offset, value));
    endcase
  endtask

  task automatic test_window_reads(bit fmt);
    localparam int Warmup = 2000;
    int far_tile;
    int next_tile;
    int accesses;
    longint first_cycle;
    if (P != 16) $fatal(1, "the window reads run on the 4x4 array");
    far_tile = P - 1;
    cfg = make_cfg(fmt, 0, 0, Channels, StartTs);
    watchdog_limit = longint'(WindowFrames + 3) * FrameCycles + 60000;
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, WindowFrames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    for (int t = 0; t < P; t++) begin
      window_reads[t] = 0;
      window_slowest[t] = 0;
      window_cycle_sum[t] = 0;
      window_last_recv[t] = 0;
      window_next_offset[t] = t % CounterOffsets;
    end
    weak_xeng_low_pct = WindowXengLowPercent;
    weak_xeng_go = 1'b1;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    repeat (Warmup) @(posedge clk);

    // Reads until the F-engines are done
    first_cycle = cycle;
    accesses = 0;
    next_tile = 0;
    while (feng_done !== {P{1'b1}}) begin
      if (accesses % 2 == 0) begin
        window_read(far_tile);
      end else begin
        window_read(next_tile);
        next_tile = (next_tile + 1) % (P - 1);
      end
      accesses++;
    end
    $display("window reads (%s, X-engines low in %0d%% of cycles): %0d accesses in %0d cycles",
             fmt ? "4+4" : "8+8", WindowXengLowPercent, accesses, cycle - first_cycle);
    for (int t = 0; t < P; t++) begin
      $display("  tile %2d: %4d reads, slowest %3d cycles, mean %5.1f cycles", t, window_reads[t],
               window_slowest[t],
               (window_reads[t] == 0) ? 0.0 : real'(window_cycle_sum[t]) / real'(window_reads[t]));
      check(window_reads[t] > 0, $sformatf("tile %0d never read", t));
      if (t != far_tile)
        check(window_reads[far_tile] > window_reads[t],
              $sformatf("tile %0d read %0d times, the far tile %0d", t, window_reads[t],
                        window_reads[far_tile]));
    end
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));

    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // STAGING WOKEN AFTER A POINTER JUMP
  // Eight sources and eight egress ports leave the staging of tiles 8 to 15 gated. With the
  // fabric halted, a commit loads the pointer 16,384 spectra ahead, far past the 4,096 at which
  // the staging must empty itself, so the pointer those tiles last saw is stale. The pointer
  // then moves on under traffic while they stay gated. Ports 8 to 15 run ahead of the others
  // and are dropped, until a commit back to all sources is written just before they send the
  // header of its START_TS frame, so their staging takes groups within a few slots of being
  // woken. Every group must reach the egress, with no LATE, OVERFLOW or mask.
  task automatic test_staging_wake();
    localparam int FramesBefore = 2;
    localparam longint unsigned Jump = 64'h4000;
    localparam int Gap = 5000;  // idle cycles between the two runs, for the halt and the load
    localparam int Lead = 2000;  // cycles ports 8 to 15 run ahead of ports 0 to 7
    localparam int FramesAfter = 4;  // two before the last commit's START_TS, two after
    localparam int CommitAhead = 56;  // CMD write to the header, cycles
    localparam int ArmCycles = 24;  // CMD write to armed pending at the latest, three slots
    euf_ref_model::cfg_t first;
    euf_ref_model::cfg_t resumed;
    euf_ref_model::cfg_t full;
    euf_ref_model::cfg_t segment[$];
    logic [CfgW-1:0] expected_cfgs[$];
    longint unsigned ts;
    int group;
    int moved;
    longint go_cycle;
    longint deadline;
    longint commit_cycle;
    longint header_cycle;
    int watched;
    bit [31:0] status;
    frame_t f;
    if (P != 16) $fatal(1, "the staging wake test runs on the 4x4 array");
    first = make_cfg(1'b0, 1, 1, Channels, StartTs);
    resumed = make_cfg(1'b0, 1, 1, Channels, frame_ts(FramesBefore) + Jump);
    full = make_cfg(1'b0, 0, 0, Channels, resumed.start_ts + 64'd8);
    segment = '{first, resumed, full};
    watched = P / 2;
    watchdog_limit = longint'(FramesBefore + FramesAfter + 3) * FrameCycles + Gap + 60000;
    mode_watch = 1'b1;
    use_ref_sched = 1'b0;
    reset_dut();
    shadow_copy = reference_table();
    write_shadow_table(variant_table());
    start_run(first, 96, 65535);
    expected_cfgs.push_back(cfg_word(first, 96, 65535));

    // Ports 0 to 7 send two frames, pause, and go on from the loaded pointer. Ports 8 to 15
    // start with the second run, Lead cycles ahead and all in step, and are dropped until
    // START_TS of the last commit.
    clear_plan();
    plan_streams(P / 2, StartTs, FramesBefore, 1'b0, Channels);
    random_skew(32);
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < FramesAfter; k++) begin
        f = normal_frame(resumed.start_ts + longint'(4 * k), 1'b0, Channels);
        if (p < P / 2 && k == 0) f.idle_before = Gap;
        plan[p].push_back(f);
      end
      if (p >= P / 2) port_start_delay[p] = FramesBefore * FrameCycles + Gap - Lead;
    end
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::pointer_load(frame_ts(FramesBefore), 0, resumed.start_ts);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    // Halt once the first run has drained, then load the pointer
    wait_until(go_cycle + FramesBefore * FrameCycles + 1500);
    read_pointer(ts, group);
    check(ts == frame_ts(FramesBefore) && group == 0,
          $sformatf("pointer (%0h, %0d) after the first run, expected (%0h, 0)", ts, group,
                    frame_ts(FramesBefore)));
    u_apb.halt();
    deadline = cycle + 200;
    do u_apb.read_ok(`EUF_RA_STATUS, status);
    while (!status[`EUF_ST_HALTED_BIT] && cycle < deadline);
    check(status[`EUF_ST_HALTED_BIT], $sformatf("STATUS 0x%08h after the halt", status));
    commit_change(resumed, 96, 65535, 2000);
    expected_cfgs.push_back(cfg_word(resumed, 96, 65535));
    read_pointer(ts, group);
    check(ts == resumed.start_ts && group == 0,
          $sformatf("pointer (%0h, %0d) after the load, expected (%0h, 0)", ts, group,
                    resumed.start_ts));
    check(cycle < go_cycle + FramesBefore * FrameCycles + Gap - Lead,
          $sformatf("pointer loaded at cycle %0d of the run, after ports 8 to 15 started",
                    cycle - go_cycle));

    // Gated while the pointer moves on from the load. The last commit is prepared meanwhile.
    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    write_shadow_table(reference_table());
    u_apb.configure(1'b1, full.fmt, 0, 0, full.channels, full.start_ts, 96, 65535);
    while (feng_group_cycle[watched].size() < 2 * (Channels / 16) - 1) @(posedge clk);
    header_cycle = feng_group_cycle[watched][$] + CaseGroupCycles;
    read_pointer(ts, group);
    u_pmon.measure = 1'b0;
    moved = int'((ts - resumed.start_ts) / 4) * (Channels / 16) + group;
    $display("%0t pointer moved %0d groups from the load, to (%0h, %0d), with tiles 8 to 15 gated",
             $time, moved, ts, group);
    check(moved >= Channels / 16,
          $sformatf("pointer moved only %0d groups from the load", moved));
    for (int t = P / 2; t < P; t++) begin
      $display("  tile %2d: staging enable high in %0d of %0d cycles after the load", t,
               u_pmon.enable_high[EnStg][t], u_pmon.window_cycles);
      check(u_pmon.enable_high[EnStg][t] * 100 <= u_pmon.window_cycles * IdlePercent,
            $sformatf("tile %0d staging enable high in %0d of %0d cycles", t,
                      u_pmon.enable_high[EnStg][t], u_pmon.window_cycles));
    end

    // Back to all sources, written just ahead of the header of the START_TS frame
    wait_until(header_cycle - CommitAhead);
    commit_cycle = cycle;
    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    u_apb.request_commit();
    await_commit(1'b1, 3 * FrameCycles, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, u_apb.ctrl_word(1'b1, full.fmt, 0, 0, full.channels),
                      "ACTIVE after the last commit");
    expected_cfgs.push_back(cfg_word(full, 96, 65535));
    check(feng_header_cycle[watched].size() >= FramesAfter - 1,
          $sformatf("port %0d sent %0d headers", watched, feng_header_cycle[watched].size()));
    if (feng_header_cycle[watched].size() >= 3) begin
      $display("%0t CMD write of the last commit at cycle %0d, header of port %0d at START_TS in cycle %0d",
               $time, commit_cycle, watched, feng_header_cycle[watched][2]);
      check(feng_header_cycle[watched][2] > commit_cycle + ArmCycles,
            $sformatf("header of port %0d %0d cycles after the CMD write, before the commit arms",
                      watched, feng_header_cycle[watched][2] - commit_cycle));
      check(feng_header_cycle[watched][2] < commit_cycle + 2 * CommitAhead,
            $sformatf("header of port %0d %0d cycles after the CMD write, expected about %0d",
                      watched, feng_header_cycle[watched][2] - commit_cycle, CommitAhead));
    end
    wait_traffic();
    u_pmon.measure = 1'b0;
    for (int t = P / 2; t < P; t++)
      check(u_pmon.enable_high[EnStg][t] > 0,
            $sformatf("tile %0d staging never clocked after the last commit", t));
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    expect_no_events();
    expect_table(reference_table(), 1'b1, "active tables after the last commit");
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  // COMMIT WALK WITH FRAMES OF 8,192 CHANNELS
  // The walk of the mode tests, in which two commits in a row select 8,192 channels, so the
  // pointer wraps at group 511 once inside that channel count and once into the next commit.
  // Both take the smallest source count (P/4), and the commit before them and the one after
  // them change the channel count as well, so the walk has narrow frames on both sides. At
  // 2x2 every table starts from the rotation, the reset schedule there.
  function automatic sched_table_t walk_base_table(euf_ref_model::cfg_t c);
    sched_table_t layout;
    if (P == 16) return mode_table(c);
    for (int t = 0; t < 16; t++) for (int k = 0; k < 16; k++) layout[t][k] = (t + k) % 16;
    return layout;
  endfunction

  task automatic test_mode_walk_wide(string seed_name, int commits);
    localparam int NarrowChoices[2] = '{1024, 1536};
    localparam int Wide = 8192;
    euf_ref_model::cfg_t segment[$];
    sched_table_t tables[$];
    euf_ref_model::cfg_t c;
    sched_table_t layout;
    bit [4:0] change;
    bit [4:0] changed_fields;
    int wide_first;
    int swap_a, swap_b, entry, attempt, pick;
    int order[16];
    bit [2:0] source_codes;  // source counts visited, by code
    bit [1:0] egress_codes;
    longint traffic_cycles;
    walk_state = seed_of_name(seed_name);
    attempt = 0;
    do begin
      segment.delete();
      tables.delete();
      changed_fields = '0;
      source_codes = 3'b001;
      egress_codes = 2'b01;
      c = make_cfg(1'b0, 0, 0, 1024, StartTs);
      layout = walk_base_table(c);
      for (int k = 0; k < 16; k++) order[k] = k;
      segment.push_back(c);
      tables.push_back(layout);
      wide_first = 2 + walk_draw(commits - 4);
      for (int i = 1; i <= commits; i++) begin
        do begin
          change = 5'(walk_draw(32));
          c = segment[i-1];
          if (i == wide_first + 1) begin
            change[1] = 1'b0;
            change[3] = 1'b0;
          end
          if (i == wide_first || i == wide_first + 2) change[3] = 1'b1;
          if (change[0]) c.fmt = !c.fmt;
          if (change[1]) c.sources = P >> ((euf_ref_model::scode(c) + 1 + walk_draw(2)) % 3);
          if (change[2]) c.egress = (c.egress == P) ? P / 2 : P;
          if (change[3]) begin
            if (i == wide_first) begin
              c.channels = Wide;
            end else begin
              do pick = NarrowChoices[walk_draw(2)]; while (pick == c.channels);
              c.channels = pick;
            end
          end
          if (i == wide_first) begin
            c.sources = P / 4;
            change[1] = (c.sources != segment[i-1].sources);
          end
        end while (change == '0 || (c.sources == P && c.egress < P));
        if (change[4]) begin
          swap_a = walk_draw(16);
          swap_b = (swap_a + 1 + walk_draw(15)) % 16;
          entry = order[swap_a];
          order[swap_a] = order[swap_b];
          order[swap_b] = entry;
        end
        layout = slots_permuted(walk_base_table(c), order);
        c.start_ts = segment[i-1].start_ts + longint'(tsamples(segment[i-1].fmt));
        segment.push_back(c);
        tables.push_back(layout);
        changed_fields |= change;
        source_codes[euf_ref_model::scode(c)] = 1'b1;
        egress_codes[euf_ref_model::ecode(c)] = 1'b1;
      end
      attempt++;
    end while ((changed_fields != 5'h1F || source_codes != 3'b111 || egress_codes != 2'b11)
               && attempt < 100);
    check(changed_fields == 5'h1F && source_codes == 3'b111 && egress_codes == 2'b11,
          $sformatf("walk %s changes only fields %b, source codes %b, egress codes %b", seed_name,
                    changed_fields, source_codes, egress_codes));
    check(segment[wide_first].channels == Wide && segment[wide_first+1].channels == Wide,
          $sformatf("walk %s: commits %0d and %0d not at %0d channels", seed_name, wide_first,
                    wide_first + 1, Wide));
    traffic_cycles = 0;
    foreach (segment[i]) traffic_cycles += frame_cycles_of(segment[i].channels);
    $display("walk %s: commits %0d and %0d select %0d channels, %0d cycles of traffic after %0d draws",
             seed_name, wide_first, wide_first + 1, Wide, traffic_cycles, attempt);
    run_mode_walk(seed_name, segment, tables);
  endtask

  // TEST SELECTION
  `EUF_TOP_TEST("window_reads", test_window_reads(arg_fmt == 44))
  `EUF_TOP_TEST("staging_wake", test_staging_wake())
  `EUF_TOP_TEST("mode_walk_wide", test_mode_walk_wide(walk_name("mode_walk_wide_a"), 8))
