  // POWER AND BYPASS MEASUREMENT
  localparam int Target3Warmup = 5000;
  localparam int Target3Window = 50000;
  localparam int BypassPercent = 70;  // target 3, share of VN0 flit-hops on the bypass
  localparam int IdlePercent = 1;  // target 3, share of cycles an idle tile's enable may be high
  localparam int CounterOffsets = 13;  // CELLS_SENT to LEN_ERR

  // Unit order of the power monitor's enable table
  localparam int EnIng = 0;
  localparam int EnStg = 1;
  localparam int EnInj = 2;
  localparam int EnEjc = 3;
  localparam int EnSeq = 4;

  function automatic int tile_distance(int a, int b);
    int dx, dy;
    dx = (a % MeshX) - (b % MeshX);
    dy = (a / MeshX) - (b / MeshX);
    return ((dx < 0) ? -dx : dx) + ((dy < 0) ? -dy : dy);
  endfunction

  // VN0 flit-hops of one round. Every flit of a cell crosses each router on its XY path, the
  // source's and the destination's included, and source s sends offset j to egress j mod E.
  function automatic longint round_flit_hops(euf_ref_model::cfg_t c);
    longint n;
    n = 0;
    for (int s = 0; s < c.sources; s++) begin
      for (int j = 0; j < `EUF_GROUP_CELLS; j++) begin
        n += longint'((`EUF_CELL_FLITS + 1) * (tile_distance(s, j % c.egress) + 1));
      end
    end
    return n;
  endfunction

  // Counts are compared as 64-bit values, and no run here comes near a wrap of 32 bits.
  function automatic bit in_range(bit [31:0] value, longint low, longint high);
    return longint'(value) >= low && longint'(value) <= high;
  endfunction

  // The tile samples its counters between the request and the response, so a value read under
  // traffic must lie between the monitor's counts since reset at those two moments.
  task automatic read_hops(int t, output bit [31:0] bypass, output bit [31:0] hops);
    longint low;
    low = u_pmon.bypass_total[t];
    u_apb.read_tile(t, `EUF_TA_BYPASS, bypass);
    check(in_range(bypass, low, u_pmon.bypass_total[t]),
          $sformatf("tile %0d BYPASS %0d, monitor counted %0d to %0d over the read", t, bypass,
                    low, u_pmon.bypass_total[t]));
    low = u_pmon.hop_total[t];
    u_apb.read_tile(t, `EUF_TA_HOPS, hops);
    check(in_range(hops, low, u_pmon.hop_total[t]),
          $sformatf("tile %0d HOPS %0d, monitor counted %0d to %0d over the read", t, hops, low,
                    u_pmon.hop_total[t]));
  endtask

  // After the traffic has drained the counters are still, so they must equal the monitor's
  // counts exactly. The local output of a tile carries the five flits of every cell it
  // receives. Where every round carried every cell, the total follows from XY routing alone.
  task automatic check_hop_totals(euf_ref_model::cfg_t c, bit whole_rounds);
    bit [31:0] value;
    longint total;
    longint cells;
    longint expected;
    total = 0;
    cells = 0;
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_BYPASS, value);
      check(longint'(value) == u_pmon.bypass_total[t],
            $sformatf("tile %0d BYPASS %0d after the drain, monitor %0d", t, value,
                      u_pmon.bypass_total[t]));
      u_apb.read_tile(t, `EUF_TA_HOPS, value);
      check(longint'(value) == u_pmon.hop_total[t],
            $sformatf("tile %0d HOPS %0d after the drain, monitor %0d", t, value,
                      u_pmon.hop_total[t]));
      check(u_pmon.port_hop_total[t][`EUF_PORT_L] ==
            longint'((`EUF_CELL_FLITS + 1) * euf_ref_model::recv_cells[t]),
            $sformatf("tile %0d local output carried %0d VN0 flits, %0d cells received", t,
                      u_pmon.port_hop_total[t][`EUF_PORT_L], euf_ref_model::recv_cells[t]));
      total += u_pmon.hop_total[t];
      cells += longint'(euf_ref_model::sent_cells[t]);
    end
    if (whole_rounds) begin
      expected = longint'(euf_ref_model::predicted_rounds) * round_flit_hops(c);
      check(cells == longint'(euf_ref_model::predicted_rounds) * c.sources * `EUF_GROUP_CELLS,
            $sformatf("%0d cells sent in %0d rounds of %0d sources", cells,
                      euf_ref_model::predicted_rounds, c.sources));
      check(total == expected,
            $sformatf("%0d VN0 flit-hops in %0d rounds, XY routing gives %0d", total,
                      euf_ref_model::predicted_rounds, expected));
    end
    check(u_pmon.bypass_without_hop == 0,
          $sformatf("%0d outputs flagged a bypass without a hop", u_pmon.bypass_without_hop));
    check(u_pmon.unknown_samples == 0,
          $sformatf("%0d unknown hop or bypass samples", u_pmon.unknown_samples));
  endtask

  function automatic real percent(longint part, longint whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  // Tiles that are neither a source nor an egress port.
  function automatic bit idle_tile(euf_ref_model::cfg_t c, int t);
    return t >= c.sources && t >= c.egress;
  endfunction

  // Shadow schedule of every tile. The mode of 8 sources and 8 egress ports runs on its own
  // variant of the reference schedule, written before the commit that selects the mode.
  task automatic write_sched_table(input int sched[16][16]);
    if (P != 16) $fatal(1, "the schedule tables are for the 4x4 array");
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < 16; k++) begin
        u_apb.write_ok(`EUF_RA_TILE_BASE + 16'(t * 256) + 16'(`EUF_TA_SCHED + 4 * k),
                       32'(sched[t][k]));
      end
    end
  endtask

  task automatic check_active_sched(input int sched[16][16], string what);
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < 16; k++) begin
        u_apb.read_expect(`EUF_RA_TILE_BASE + 16'(t * 256) + 16'(`EUF_TA_SCHED_ACT + 4 * k),
                          32'(sched[t][k]), what);
      end
    end
  endtask

  // A tile-window read that must complete within the bound of the interface specification,
  // counted from the setup phase to the cycle with PREADY high.
  localparam int TileAccessBound = 256;
  int slowest_access = 0;

  task automatic bounded_read_tile(int t, bit [7:0] offset, output bit [31:0] value);
    int waited;
    waited = u_apb.wait_states;
    u_apb.read_tile(t, offset, value);
    waited = u_apb.wait_states - waited;
    if (waited + 1 > slowest_access) slowest_access = waited + 1;
    check(waited + 1 <= TileAccessBound,
          $sformatf("tile %0d offset 0x%02h took %0d cycles from setup to PREADY", t, offset,
                    waited + 1));
  endtask

  // TESTS OF TARGET 3 AND THE CLOCK GATES

  // Full load, all sources and egress ports. BYPASS and HOPS of every tile are read around a
  // 50,000-cycle window after warm-up, and the share of VN0 flit-hops on the bypass must reach
  // 70% both in the counters and in the monitor's own count of the window.
  task automatic test_target3_bypass(bit fmt);
    int frames;
    bit [31:0] bypass_start[P];
    bit [31:0] hops_start[P];
    bit [31:0] bypass_end[P];
    bit [31:0] hops_end[P];
    longint counted_bypass;
    longint counted_hops;
    longint seen_bypass;
    longint seen_hops;
    longint first_read;
    longint last_read;
    frames = (Target3Warmup + Target3Window) / 8704 + 2;
    cfg = make_cfg(fmt, 0, 0, Channels, StartTs);
    watchdog_limit = longint'(frames + 3) * 8704 + 40000;
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    repeat (Target3Warmup) @(posedge clk);

    // Window between two sets of counter reads
    first_read = cycle;
    for (int t = 0; t < P; t++) read_hops(t, bypass_start[t], hops_start[t]);
    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    while (u_pmon.window_cycles < Target3Window) @(posedge clk);
    u_pmon.measure = 1'b0;
    for (int t = 0; t < P; t++) read_hops(t, bypass_end[t], hops_end[t]);
    last_read = cycle;

    counted_bypass = 0;
    counted_hops = 0;
    seen_bypass = 0;
    seen_hops = 0;
    for (int t = 0; t < P; t++) begin
      counted_bypass += longint'(bypass_end[t] - bypass_start[t]);
      counted_hops += longint'(hops_end[t] - hops_start[t]);
      seen_bypass += u_pmon.bypass_window[t];
      seen_hops += u_pmon.hop_window[t];
      $display("  tile %2d: %6d of %6d VN0 flit-hops bypassed (%5.1f%%)", t,
               u_pmon.bypass_window[t], u_pmon.hop_window[t],
               percent(u_pmon.bypass_window[t], u_pmon.hop_window[t]));
    end
    $display("target 3 bypass (%s): %0d of %0d VN0 flit-hops took the bypass, %0.1f%% (BYPASS/HOPS over %0d cycles after warm-up; monitor %0.1f%%); limit %0d%%",
             fmt ? "4+4" : "8+8", counted_bypass, counted_hops,
             percent(counted_bypass, counted_hops), Target3Window,
             percent(seen_bypass, seen_hops), BypassPercent);
    $display("target 3 bypass: counter window %0d cycles from the first read to the last",
             last_read - first_read);
    check(seen_hops > 0, "no VN0 flit-hop in the window");
    check(counted_bypass * 100 >= counted_hops * BypassPercent,
          $sformatf("BYPASS/HOPS %0.1f%% below %0d%%", percent(counted_bypass, counted_hops),
                    BypassPercent));
    check(seen_bypass * 100 >= seen_hops * BypassPercent,
          $sformatf("monitor bypass share %0.1f%% below %0d%%", percent(seen_bypass, seen_hops),
                    BypassPercent));
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));

    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_hop_totals(cfg, 1'b1);
    check_monitors(1'b0);
  endtask

  // Eight sources and eight egress ports at full load. Over 50,000 cycles after warm-up the
  // staging, ejector and sequencer enables of tiles 8 to 15 may be high in at most 1% of
  // cycles, and their RAM inputs and wide registers may not move at all. Their F-engines are
  // silent. XY routing keeps every cell in rows 0 and 1, so their routers see no VN0 flit.
  task automatic test_target3_idle();
    int frames;
    longint worst[3];
    longint moving;
    int units[3];
    string unit_names[3];
    string wide_names[4];
    if (P != 16) $fatal(1, "target3_idle needs the 4x4 array");
    units = '{EnStg, EnEjc, EnSeq};
    unit_names = '{"staging", "ejector", "sequencer"};
    wide_names = '{"staging RAM inputs", "ejector RAM inputs", "sequencer wide registers",
                   "ingress packing registers"};
    frames = (Target3Warmup + Target3Window) / 8704 + 2;
    cfg = make_cfg(1'b0, 1, 1, Channels, StartTs);
    watchdog_limit = longint'(frames + 3) * 8704 + 40000;
    use_ref_sched = 1'b0;
    reset_dut();
    write_sched_table(RefSchedS8E8);
    start_run(cfg);
    check_active_sched(RefSchedS8E8, "active schedule of the 8-source mode");
    clear_plan();
    plan_streams(cfg.sources, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    // Tile 0 is watched as a control, to show that the observation points move under work.
    for (int t = 0; t < P; t++) u_pmon.watch_wide[t] = idle_tile(cfg, t) || t == 0;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    repeat (Target3Warmup) @(posedge clk);

    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    while (u_pmon.window_cycles < Target3Window) @(posedge clk);
    u_pmon.measure = 1'b0;

    // Enables and still buses of the idle tiles
    foreach (worst[u]) worst[u] = 0;
    moving = 0;
    for (int t = 0; t < P; t++) begin
      if (!idle_tile(cfg, t)) begin
        check(u_pmon.hop_window[t] > 0, $sformatf("tile %0d routed no VN0 flit", t));
        for (int k = 0; k < 3; k++) begin
          check(u_pmon.enable_high[units[k]][t] > 0,
                $sformatf("working tile %0d %s enable never high", t, unit_names[k]));
        end
        if (u_pmon.watch_wide[t]) begin
          for (int w = 0; w < 4; w++) begin
            check(u_pmon.wide_changes[w][t] > 0,
                  $sformatf("working tile %0d %s never changed", t, wide_names[w]));
          end
        end
        continue;
      end
      $display("  tile %2d: enables high in %0d / %0d / %0d / %0d / %0d cycles (ingress, staging, injector, ejector, sequencer), router buffers %0d %0d %0d %0d %0d",
               t, u_pmon.enable_high[EnIng][t], u_pmon.enable_high[EnStg][t],
               u_pmon.enable_high[EnInj][t], u_pmon.enable_high[EnEjc][t],
               u_pmon.enable_high[EnSeq][t],
               u_pmon.buf_enable_high[t][0], u_pmon.buf_enable_high[t][1],
               u_pmon.buf_enable_high[t][2], u_pmon.buf_enable_high[t][3],
               u_pmon.buf_enable_high[t][4]);
      for (int k = 0; k < 3; k++) begin
        if (u_pmon.enable_high[units[k]][t] > worst[k]) worst[k] = u_pmon.enable_high[units[k]][t];
        check(u_pmon.enable_high[units[k]][t] * 100 <= u_pmon.window_cycles * IdlePercent,
              $sformatf("tile %0d %s enable high in %0d of %0d cycles", t, unit_names[k],
                        u_pmon.enable_high[units[k]][t], u_pmon.window_cycles));
      end
      for (int w = 0; w < 4; w++) begin
        moving += u_pmon.wide_changes[w][t];
        check(u_pmon.wide_changes[w][t] == 0,
              $sformatf("tile %0d %s changed in %0d cycles (%0d bit toggles)", t, wide_names[w],
                        u_pmon.wide_changes[w][t], u_pmon.wide_bits[w][t]));
      end
      check(u_pmon.hop_window[t] == 0,
            $sformatf("tile %0d routed %0d VN0 flits outside the XY paths", t,
                      u_pmon.hop_window[t]));
    end
    $display("target 3 idle: tiles 8 to 15 over %0d cycles, worst enable high %0.2f%% staging, %0.2f%% ejector, %0.2f%% sequencer; limit %0d%%; %0d cycles with a RAM input or wide register moving",
             u_pmon.window_cycles, percent(worst[0], u_pmon.window_cycles),
             percent(worst[1], u_pmon.window_cycles), percent(worst[2], u_pmon.window_cycles),
             IdlePercent, moving);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));

    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_hop_totals(cfg, 1'b1);
    check_monitors(1'b0);
  endtask

  // Every idle tile gated at once: staging, ejector and sequencer enables and every router
  // buffer enable low in the same cycle.
  function automatic bit idle_tiles_gated(euf_ref_model::cfg_t c);
    for (int t = 0; t < P; t++) begin
      if (!idle_tile(c, t)) continue;
      if (obs_en_stg[t] !== 1'b0 || obs_en_ejc[t] !== 1'b0 || obs_en_seq[t] !== 1'b0) return 0;
      if (obs_buf_en[t*`EUF_NPORT+:`EUF_NPORT] !== '0) return 0;
    end
    return 1;
  endfunction

  // Eight sources and eight egress ports at full load on the mode's schedule. Once tiles 8 to
  // 15 are gated, every counter of every tile is read over VN1, each within the tile-window
  // bound. Software then writes the reference schedule into every shadow table, gated tiles
  // included, and commits all sources and egress ports under traffic. The added F-engines start
  // at START_TS. Nothing may be lost.
  task automatic test_power_wake();
    localparam int Frames = 6;
    localparam int AddFrame = 4;
    localparam int GateWait = 4000;
    euf_ref_model::cfg_t next;
    longint go_cycle;
    longint read_start;
    bit [31:0] value;
    bit [31:0] bypass;
    bit [31:0] hops;
    bit gated;
    if (P != 16) $fatal(1, "power_wake needs the 4x4 array");
    cfg = make_cfg(1'b0, 1, 1, Channels, StartTs);
    next = make_cfg(1'b0, 0, 0, Channels, frame_ts(AddFrame));
    watchdog_limit = longint'(Frames + 3) * 8704 + 40000;
    use_ref_sched = 1'b0;
    reset_dut();
    write_sched_table(RefSchedS8E8);
    start_run(cfg);
    clear_plan();
    plan_streams(cfg.sources, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    for (int p = cfg.sources; p < P; p++) begin
      for (int k = AddFrame; k < Frames; k++) begin
        plan[p].push_back(normal_frame(frame_ts(k), cfg.fmt, Channels));
      end
      port_start_delay[p] = AddFrame * FrameCycles + int'($urandom % 33);
    end
    predict_change(cfg, next);
    feng_go = 1'b1;
    go_cycle = cycle;

    // Idle tiles gated under traffic
    repeat (Target3Warmup) @(posedge clk);
    gated = 1'b0;
    for (int k = 0; k < GateWait && !gated; k++) begin
      @(posedge clk);
      gated = idle_tiles_gated(cfg);
    end
    check(gated, $sformatf("tiles %0d to %0d not all gated within %0d cycles", cfg.sources, P - 1,
                           GateWait));

    // Every counter of every tile, idle tiles first
    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    read_start = cycle;
    slowest_access = 0;
    for (int n = 0; n < P; n++) begin
      int t;
      t = (n + cfg.sources) % P;
      for (int k = 0; k < CounterOffsets; k++) begin
        bit [7:0] offset;
        bit expect_zero;
        offset = 8'(4 * k);
        if (offset == `EUF_TA_BYPASS || offset == `EUF_TA_HOPS) continue;
        bounded_read_tile(t, offset, value);
        expect_zero = idle_tile(cfg, t)
            || (offset != `EUF_TA_CELLS_SENT && offset != `EUF_TA_CELLS_RECV);
        if (expect_zero)
          check(value == 0, $sformatf("tile %0d counter 0x%02h reads %0d under traffic, expected 0",
                                      t, offset, value));
        else
          check(value > 0, $sformatf("tile %0d counter 0x%02h reads 0 under traffic", t, offset));
      end
      read_hops(t, bypass, hops);
      if (idle_tile(cfg, t)) check(hops == 0, $sformatf("idle tile %0d HOPS %0d", t, hops));
    end
    u_pmon.measure = 1'b0;
    $display("power wake: %0d counters of %0d tiles read in %0d cycles, slowest %0d cycles from setup to PREADY",
             CounterOffsets, P, cycle - read_start, slowest_access);
    for (int t = cfg.sources; t < P; t++) begin
      $display("  idle tile %2d during the reads: staging %0d, ejector %0d, sequencer %0d cycles enabled",
               t, u_pmon.enable_high[EnStg][t], u_pmon.enable_high[EnEjc][t],
               u_pmon.enable_high[EnSeq][t]);
    end

    // Back to all sources and egress ports on the reference schedule
    write_sched_table(RefSched);
    check(cycle < go_cycle + longint'(AddFrame * FrameCycles) - 2000,
          $sformatf("commit issued at cycle %0d of the run, too close to START_TS",
                    cycle - go_cycle));
    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    commit_change(next, 96, 65535);
    wait_traffic();
    u_pmon.measure = 1'b0;
    for (int t = cfg.sources; t < P; t++) begin
      check(u_pmon.enable_high[EnStg][t] > 0 && u_pmon.enable_high[EnEjc][t] > 0
            && u_pmon.enable_high[EnSeq][t] > 0,
            $sformatf("tile %0d not woken by the commit: staging %0d, ejector %0d, sequencer %0d",
                      t, u_pmon.enable_high[EnStg][t], u_pmon.enable_high[EnEjc][t],
                      u_pmon.enable_high[EnSeq][t]));
    end
    check_counters(1'b1, 1'b1);
    check_hop_totals(next, 1'b0);
    check_active_sched(RefSched, "active schedule after the commit");
    check_monitors(1'b0);
  endtask

  // TEST SELECTION
  `EUF_TOP_TEST("target3_bypass", test_target3_bypass(arg_fmt == 44))
  `EUF_TOP_TEST("target3_idle", test_target3_idle())
  `EUF_TOP_TEST("power_wake", test_power_wake())
