  // SCHEDULE TABLES OF THE BENCH
  typedef int sched_table_t[16][16];

  sched_table_t shadow_copy;  // what the bench last wrote into every tile's shadow

  function automatic sched_table_t reference_table();
    sched_table_t layout;
    for (int t = 0; t < 16; t++) for (int k = 0; k < 16; k++) layout[t][k] = RefSched[t][k];
    return layout;
  endfunction

  function automatic sched_table_t variant_table();
    sched_table_t layout;
    for (int t = 0; t < 16; t++) for (int k = 0; k < 16; k++) layout[t][k] = RefSchedS8E8[t][k];
    return layout;
  endfunction

  // The reset schedule, or its variant for 8 sources and 8 egress ports, which software
  // commits with that mode.
  function automatic sched_table_t mode_table(euf_ref_model::cfg_t c);
    return (c.sources == P / 2 && c.egress == P / 2) ? variant_table() : reference_table();
  endfunction

  // The reset schedule is the reference at 4x4 and the rotation at 2x2, where the mode tables
  // are the rotation as well.
  function automatic sched_table_t reset_table();
    sched_table_t layout;
    if (P == 16) return reference_table();
    for (int t = 0; t < 16; t++) for (int k = 0; k < 16; k++) layout[t][k] = (t + k) % 16;
    return layout;
  endfunction

  function automatic sched_table_t array_mode_table(euf_ref_model::cfg_t c);
    return (P == 16) ? mode_table(c) : reset_table();
  endfunction

  // The reference with its slots taken in another order. Each slot of the reference puts at
  // most one cell on a link, so any order of the slots keeps that.
  function automatic sched_table_t slots_permuted(sched_table_t layout, int order[16]);
    sched_table_t permuted;
    for (int t = 0; t < 16; t++) for (int k = 0; k < 16; k++) permuted[t][k] = layout[t][order[k]];
    return permuted;
  endfunction

  function automatic bit is_permutation(int row[16]);
    bit [15:0] seen;
    seen = '0;
    for (int k = 0; k < 16; k++) seen[row[k]] = 1'b1;
    return seen == 16'hFFFF;
  endfunction

  // Writes only the entries that differ from the shadow the bench knows.
  task automatic write_shadow_table(sched_table_t layout);
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < 16; k++) begin
        if (layout[t][k] != shadow_copy[t][k]) begin
          u_apb.write_sched(t, k, layout[t][k]);
          shadow_copy[t][k] = layout[t][k];
        end
      end
    end
  endtask

  task automatic expect_table(sched_table_t layout, bit active, string what);
    int entry;
    int errors;
    errors = 0;
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < 16; k++) begin
        u_apb.read_sched(t, k, active, entry);
        if (entry != layout[t][k]) begin
          errors++;
          if (errors <= 8)
            $display("%0t %s: tile %0d %s entry %0d reads %0d, expected %0d", $time, what, t,
                     active ? "SCHED_ACT" : "SCHED", k, entry, layout[t][k]);
        end
      end
    end
    check(errors == 0, $sformatf("%s: %0d of %0d %s entries differ", what, errors, P * 16,
                                 active ? "SCHED_ACT" : "SCHED"));
  endtask

  // CONFIGURATION WORD AT THE TILES
  function automatic bit [CfgW-1:0] cfg_word(euf_ref_model::cfg_t c, int drain, int lto);
    bit [CfgW-1:0] w;
    w = '0;
    w[`EUF_CFG_RUN_BIT] = 1'b1;
    w[`EUF_CFG_FMT_BIT] = c.fmt;
    w[`EUF_CFG_SRC_LSB+:2] = 2'(euf_ref_model::scode(c));
    w[`EUF_CFG_EGR_BIT] = 1'(euf_ref_model::ecode(c));
    w[`EUF_CFG_CBLK_LSB+:5] = 5'(c.channels / 512);
    w[`EUF_CFG_DRAIN_LSB+:16] = 16'(drain);
    w[`EUF_CFG_LTO_LSB+:16] = 16'(lto);
    w[`EUF_CFG_STS_LSB+:64] = c.start_ts;
    w = bf_cfg_fields(w, `EUF_BF_SEL_RST, `EUF_BF_RANGE_RST);
    return w;
  endfunction

  // The beamformer selection in a configuration word, from BF_SEL and BF_RANGE words. Tests
  // that leave the two registers alone carry their reset values.
  function automatic bit [CfgW-1:0] bf_cfg_fields(bit [CfgW-1:0] w, bit [31:0] sel,
                                                  bit [31:0] range);
    w[`EUF_CFG_BF_EN_BIT] = sel[`EUF_BF_EN_BIT];
    w[`EUF_CFG_BF_STRIDE_LSB+:2] = sel[`EUF_BF_STRIDE_LSB+:2];
    w[`EUF_CFG_BF_OFFSET_LSB+:8] = sel[`EUF_BF_OFFSET_LSB+:8];
    w[`EUF_CFG_BF_LO_LSB+:13] = range[`EUF_BF_LO_LSB+:13];
    w[`EUF_CFG_BF_HI_LSB+:13] = range[`EUF_BF_HI_LSB+:13];
    return w;
  endfunction

  function automatic string cfg_name(euf_ref_model::cfg_t c);
    return $sformatf("%s, %0d sources, %0d egress, %0d channels, START_TS %0h",
                     c.fmt ? "4+4" : "8+8", c.sources, c.egress, c.channels, c.start_ts);
  endfunction

  // ACTIVATION MONITOR
  // A change of the active configuration must reach every tile in the same cycle, in phase 0
  // after a window in which every tile took all done bits, and the first cells that the tiles
  // inject afterwards must all carry one round number, which no tile used before the change.
  bit              mode_watch = 1'b0;
  int              activation_count = 0;
  int              activation_errors = 0;
  longint          activation_cycle[$];
  logic [CfgW-1:0] activation_cfg[$];
  int              activation_round[$];  // first round injected after it, -1 while none
  logic [CfgW-1:0] act_seen[P];
  bit              act_seen_valid = 1'b0;
  bit [7:0]        head_round[P];
  bit              head_round_valid[P];
  bit              head_awaited[P];

  function automatic void activation_fail(string what);
    activation_errors++;
    if (activation_errors <= 10) $display("%0t activation %0d: %s", $time, activation_count, what);
  endfunction

  always @(posedge clk) begin : activation_monitor
    logic [P-1:0] changed;
    bit [7:0] round;
    if (rst_n !== 1'b1 || !mode_watch) begin
      act_seen_valid = 1'b0;
      for (int t = 0; t < P; t++) begin
        head_round_valid[t] = 1'b0;
        head_awaited[t] = 1'b0;
      end
    end else begin
      // Sampled values belong to the cycle before this edge, all of them alike.
      changed = '0;
      for (int t = 0; t < P; t++)
        changed[t] = act_seen_valid && (obs_act_cfg[t*CfgW+:CfgW] !== act_seen[t]);
      if (changed != '0) begin
        activation_count++;
        activation_cycle.push_back(cycle - 1);
        activation_cfg.push_back(obs_act_cfg[0+:CfgW]);
        activation_round.push_back(-1);
        if (changed != {P{1'b1}})
          activation_fail($sformatf("only tiles %b changed their configuration", changed));
        for (int t = 0; t < P; t++) begin
          if (obs_phase[t*3+:3] !== 3'd0)
            activation_fail($sformatf("tile %0d changed in phase %0d", t, obs_phase[t*3+:3]));
          if (obs_vec_taken[t*NV+:P] !== {P{1'b1}})
            activation_fail($sformatf("tile %0d changed after a window with done bits %b", t,
                                      obs_vec_taken[t*NV+:P]));
          if (obs_vec_taken[t*NV+:NV] !== obs_vec_taken[0+:NV])
            activation_fail($sformatf("tile %0d took vector %h, tile 0 %h", t,
                                      obs_vec_taken[t*NV+:NV], obs_vec_taken[0+:NV]));
          head_awaited[t] = 1'b1;
        end
      end

      // FIRST ROUND AFTER EACH CHANGE
      for (int t = 0; t < P; t++) begin
        if (obs_inj_head[t] === 1'b1) begin
          round = obs_inj_tag[t*16+8+:8];
          if (head_awaited[t]) begin
            head_awaited[t] = 1'b0;
            if (head_round_valid[t] && head_round[t] == round)
              activation_fail($sformatf(
                  "tile %0d injected a cell of round %0d, begun before the change", t, round));
            if (activation_round[$] < 0) activation_round[$] = int'(round);
            else if (activation_round[$] != int'(round))
              activation_fail($sformatf("tile %0d first injected round %0d, another tile round %0d",
                                        t, round, activation_round[$]));
          end
          head_round[t] = round;
          head_round_valid[t] = 1'b1;
        end
      end

      for (int t = 0; t < P; t++) act_seen[t] = obs_act_cfg[t*CfgW+:CfgW];
      act_seen_valid = 1'b1;
    end
  end

  // The activations seen against the configurations committed, in order.
  task automatic check_activations(logic [CfgW-1:0] expected[$]);
    $display("tile-window accesses: longest %0d cycles, bound 256", u_apb.max_tile_cycles);
    check(u_apb.max_tile_cycles <= 256,
          $sformatf("a tile-window access took %0d cycles, bound 256", u_apb.max_tile_cycles));
    check(activation_errors == 0,
          $sformatf("%0d faults at configuration changes", activation_errors));
    check(activation_count == expected.size(),
          $sformatf("%0d configuration changes seen, %0d commits applied", activation_count,
                    expected.size()));
    for (int i = 0; i < expected.size() && i < activation_cfg.size(); i++) begin
      check(activation_cfg[i] === expected[i],
            $sformatf("change %0d: active configuration %h, committed %h", i, activation_cfg[i],
                      expected[i]));
      $display("change %0d at cycle %0d, first round %0d", i, activation_cycle[i],
               activation_round[i]);
    end
  endtask

  // SCHEDULE MONITOR
  // Sorts the cells each source tile injects into rounds and matches each round's channel
  // offsets, in injection order, against the old and the new table of the tile.
  bit           sched_watch = 1'b0;
  sched_table_t sched_old;
  sched_table_t sched_new;
  bit [7:0]     seq_round[P];
  bit           seq_valid[P];
  int           seq_j[P][$];
  int           sched_first_new[P];  // round number, -1 before the first
  int           sched_rounds_old[P];
  int           sched_rounds_new[P];
  int           sched_rounds_bad[P];
  int           sched_rounds_short[P];
  int           sched_old_after_new[P];

  function automatic void sched_monitor_clear();
    for (int t = 0; t < P; t++) begin
      seq_valid[t] = 1'b0;
      seq_j[t].delete();
      sched_first_new[t] = -1;
      sched_rounds_old[t] = 0;
      sched_rounds_new[t] = 0;
      sched_rounds_bad[t] = 0;
      sched_rounds_short[t] = 0;
      sched_old_after_new[t] = 0;
    end
  endfunction

  function automatic bit in_table_order(int seq[$], int row[16]);
    int k;
    k = 0;
    foreach (seq[i]) begin
      while (k < 16 && row[k] != seq[i]) k++;
      if (k == 16) return 1'b0;
      k++;
    end
    return 1'b1;
  endfunction

  function automatic void sched_classify(int t);
    bit old_match;
    bit new_match;
    if (!seq_valid[t] || seq_j[t].size() == 0) return;
    old_match = in_table_order(seq_j[t], sched_old[t]);
    new_match = in_table_order(seq_j[t], sched_new[t]);
    if (seq_j[t].size() != 16) sched_rounds_short[t]++;
    if (new_match && !old_match) begin
      sched_rounds_new[t]++;
      if (sched_first_new[t] < 0) sched_first_new[t] = int'(seq_round[t]);
    end else if (old_match && !new_match) begin
      sched_rounds_old[t]++;
      if (sched_first_new[t] >= 0) sched_old_after_new[t]++;
    end else if (!old_match) begin
      sched_rounds_bad[t]++;
      if (sched_rounds_bad[t] <= 2)
        $display("%0t tile %0d round %0d injected offsets %p, in neither table", $time, t,
                 seq_round[t], seq_j[t]);
    end
    seq_j[t].delete();
  endfunction

  always @(posedge clk) begin : schedule_monitor
    if (rst_n === 1'b1 && sched_watch) begin
      for (int t = 0; t < P; t++) begin
        if (obs_inj_head[t] === 1'b1) begin
          if (seq_valid[t] && obs_inj_tag[t*16+8+:8] != seq_round[t]) sched_classify(t);
          seq_round[t] = obs_inj_tag[t*16+8+:8];
          seq_valid[t] = 1'b1;
          seq_j[t].push_back(int'(obs_inj_tag[t*16+:4]));
        end
      end
    end
  end

  // Cells injected per tile, for counter reads in flight.
  int tile_heads[P];

  always @(posedge clk) begin : head_count
    if (rst_n !== 1'b1) begin
      for (int t = 0; t < P; t++) tile_heads[t] = 0;
    end else begin
      for (int t = 0; t < P; t++) if (obs_inj_head[t] === 1'b1) tile_heads[t]++;
    end
  end

  // Frames each F-engine has finished, for checks in loops over the ports.
  int feng_frames[P];

  for (genvar p = 0; p < P; p++) begin : gen_feng_frames
    assign feng_frames[p] = gen_port[p].u_feng.frames_sent;
  end

  // Commit n of a walk: every source tile whose table changed injects its rounds by the old
  // table up to the round of the activation and by the new one from there on.
  function automatic void check_table_switch(int n, euf_ref_model::cfg_t c,
                                             sched_table_t old_layout, sched_table_t new_layout);
    int tiles;
    tiles = 0;
    for (int t = 0; t < c.sources; t++) begin
      if (old_layout[t] != new_layout[t]) begin
        tiles++;
        check(n < activation_round.size() && sched_first_new[t] == activation_round[n],
              $sformatf("commit %0d: tile %0d took the new table at round %0d, activation at %0d",
                        n, t, sched_first_new[t],
                        (n < activation_round.size()) ? activation_round[n] : -1));
        check(sched_old_after_new[t] == 0 && sched_rounds_bad[t] == 0,
              $sformatf("commit %0d: tile %0d %0d old rounds after the switch, %0d in neither",
                        n, t, sched_old_after_new[t], sched_rounds_bad[t]));
      end
    end
    if (tiles != 0)
      $display("commit %0d: new table at %0d source tiles, first round %0d", n, tiles,
               (n < activation_round.size()) ? activation_round[n] : -1);
  endfunction

  // COMMIT UNDER TRAFFIC
  // A commit whose START_TS lies ahead stays pending until the pointer gets there, so STATUS is
  // polled against a cycle limit.
  task automatic await_commit(bit expect_applied, longint max_cycles, output bit [31:0] status);
    longint deadline;
    deadline = cycle + max_cycles;
    do begin
      u_apb.read_ok(`EUF_RA_STATUS, status);
    end while (status[`EUF_ST_PENDING_BIT] && cycle < deadline);
    check(!status[`EUF_ST_PENDING_BIT],
          $sformatf("commit still pending after %0d cycles", max_cycles));
    if (expect_applied)
      check(status[`EUF_ST_APPLIED_BIT] && !status[`EUF_ST_REFUSED_BIT],
            $sformatf("commit not applied, STATUS 0x%08h", status));
    else
      check(status[`EUF_ST_REFUSED_BIT] && !status[`EUF_ST_APPLIED_BIT],
            $sformatf("commit not refused, STATUS 0x%08h", status));
  endtask

  function automatic int frame_cycles_of(int channels);
    return (1 + 8 * channels) * 17 / 16;
  endfunction

  // Counters of the error kinds that the mode tests expect at zero, GAP included.
  task automatic expect_no_events();
    bit [31:0] value;
    bit [7:0] offsets[8];
    string names[8];
    offsets = '{`EUF_TA_LATE, `EUF_TA_OVERFLOW, `EUF_TA_GAP, `EUF_TA_DUP, `EUF_TA_HDR_ERR,
                `EUF_TA_LINK_DOWN, `EUF_TA_LATE_CELL, `EUF_TA_LEN_ERR};
    names = '{"LATE", "OVERFLOW", "GAP", "DUP", "HDR_ERR", "LINK_DOWN", "LATE_CELL", "LEN_ERR"};
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < 8; k++) begin
        u_apb.read_tile(t, offsets[k], value);
        check(value == 0, $sformatf("tile %0d %s %0d, expected 0", t, names[k], value));
      end
    end
  endtask

  // LOSS ACCOUNTING
  // For a run that the specification lets lose groups: every block that arrived was checked
  // under its own mask, and here every group a source lost must be counted once at that
  // source as OVERFLOW or LATE, and every cell and mask at its tile.
  task automatic check_loss_accounting(euf_ref_model::cfg_t c, int frames);
    int groups;
    int seen;
    int last_seen;
    int passed;
    int partial;
    int lost[MaxPorts];
    int overflow_total;
    int lost_total;
    bit [31:0] value;
    bit [79:0] k;
    longint unsigned ts;
    int group;
    groups = c.channels / 16;
    seen = 0;
    last_seen = -1;
    partial = 0;
    for (int p = 0; p < P; p++) lost[p] = 0;
    for (int f = 0; f < frames; f++) begin
      for (int g = 0; g < groups; g++) begin
        k = euf_scoreboard::group_key(c.start_ts + longint'(f * tsamples(c.fmt)), 16 * g);
        if (euf_scoreboard::group_mask.exists(k)) begin
          seen++;
          last_seen = f * groups + g;
          check(euf_scoreboard::group_blocks[k] == 16,
                $sformatf("group (%0d, %0d): %0d blocks, expected 16", f, g,
                          euf_scoreboard::group_blocks[k]));
          for (int p = 0; p < c.sources; p++) begin
            lost[p] += euf_scoreboard::group_mask[k][p] ? 0 : 1;
            partial += (euf_scoreboard::group_mask_any[k][p] && !euf_scoreboard::group_mask[k][p])
                ? 1 : 0;
          end
        end else begin
          for (int p = 0; p < c.sources; p++) lost[p]++;
        end
      end
    end
    read_pointer(ts, group);
    passed = int'((ts - c.start_ts) / longint'(tsamples(c.fmt))) * groups + group;
    check(passed > last_seen,
          $sformatf("pointer (%0h, %0d) behind the last group released", ts, group));
    u_apb.read_expect(`EUF_RA_ROUNDS, seen, "ROUNDS against the groups delivered");
    u_apb.read_expect(`EUF_RA_SKIPS, passed - seen, "SKIPS against the groups the pointer passed");
    overflow_total = 0;
    lost_total = 0;
    for (int t = 0; t < P; t++) begin
      int overflow, late;
      u_apb.read_tile(t, `EUF_TA_OVERFLOW, value);
      overflow = int'(value);
      u_apb.read_tile(t, `EUF_TA_LATE, value);
      late = int'(value);
      overflow_total += overflow;
      lost_total += lost[t];
      check(lost[t] == overflow + late,
            $sformatf("source %0d: %0d groups lost, OVERFLOW %0d + LATE %0d", t, lost[t],
                      overflow, late));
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
      begin
        bit [7:0] offsets[6];
        string names[6];
        offsets = '{`EUF_TA_GAP, `EUF_TA_DUP, `EUF_TA_HDR_ERR, `EUF_TA_LINK_DOWN,
                    `EUF_TA_LATE_CELL, `EUF_TA_LEN_ERR};
        names = '{"GAP", "DUP", "HDR_ERR", "LINK_DOWN", "LATE_CELL", "LEN_ERR"};
        for (int i = 0; i < 6; i++) begin
          u_apb.read_tile(t, offsets[i], value);
          check(value == 0, $sformatf("tile %0d %s %0d, expected 0", t, names[i], value));
        end
      end
    end
    check(overflow_total > 0, "no OVERFLOW with all sources into half the egress ports");
    $display("loss: %0d of %0d groups delivered, %0d source groups lost, OVERFLOW %0d",
             seen, frames * groups, lost_total, overflow_total);
    $display("loss: %0d source groups delivered in part, pointer at (%0h, %0d)", partial, ts,
             group);
  endtask

  // TESTS OF THE RUN-TIME MODES

  // One mode at full rate with the reset schedule, or its variant at 8 sources and 8 egress
  // ports. Every port sends, so the ports above S
  // must be dropped without an event. All sources into half the egress ports is more than an
  // egress port carries, so that mode is run for its counted losses.
  task automatic test_mode_direct(bit fmt, int sources, int egress, int channels, int frames);
    localparam int Warmup = 4000;
    logic [CfgW-1:0] expected_cfgs[$];
    int frame_cycles;
    int window;
    bit lossy;
    real in_rate, out_rate, out_expected;
    if (P != 16 && P != 4) $fatal(1, "the mode tests run on the 4x4 or the 2x2 array");
    cfg = make_cfg(fmt, (sources == P) ? 0 : ((sources == P / 2) ? 1 : 2), (egress == P) ? 0 : 1,
                   channels, StartTs);
    check(cfg.sources == sources && cfg.egress == egress, "mode arguments");
    $display("mode: %s, %0d frames", cfg_name(cfg), frames);
    lossy = (cfg.sources == P && cfg.egress < P);
    frame_cycles = frame_cycles_of(channels);
    window = frames * frame_cycles - Warmup - 1000;
    watchdog_limit = longint'(frames) * frame_cycles + 60000;
    mode_watch = 1'b1;
    reset_dut();
    shadow_copy = reset_table();
    write_shadow_table(array_mode_table(cfg));
    start_run(cfg, 96, 65535);
    expected_cfgs.push_back(cfg_word(cfg, 96, 65535));
    expect_table(array_mode_table(cfg), 1'b1, "active tables of the mode");
    clear_plan();
    plan_streams(P, StartTs, frames, fmt, channels);
    random_skew(32);
    predict_from_plan(cfg);
    euf_scoreboard::loss_allowed = lossy;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;

    repeat (Warmup) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      ingress_beats[p] = 0;
      egress_beats[p] = 0;
    end
    window_cycles = 0;
    measure_window = 1'b1;
    while (window_cycles < window) @(posedge clk);
    measure_window = 1'b0;
    out_expected = 128.0 * real'((1 + 8 * cfg.sources) * (16 / cfg.egress)) / 136.0 /
                   (real'(ClkPeriodPs) / 1000.0);
    for (int p = 0; p < P; p++) begin
      in_rate = gbps(ingress_beats[p], window_cycles);
      out_rate = gbps(egress_beats[p], window_cycles);
      $display("  port %2d: ingress %6.2f Gb/s, egress %6.2f Gb/s", p, in_rate, out_rate);
      check(in_rate > 51.1, $sformatf("port %0d ingress %0.2f Gb/s below 51.2", p, in_rate));
      if (p >= cfg.egress)
        check(egress_beats[p] == 0, $sformatf("port %0d egress beats outside E", p));
      else if (!lossy)
        check(out_rate > 0.99 * out_expected,
              $sformatf("port %0d egress %0.2f Gb/s, expected %0.2f", p, out_rate, out_expected));
    end
    if (lossy)
      $display("mode: the egress would need %0.2f Gb/s for every group, above the 54.4 of a port",
               out_expected);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));

    if (lossy) begin
      wait_traffic(2000, 5000);
      check_loss_accounting(cfg, frames);
    end else begin
      wait_traffic();
      check_counters(1'b1, 1'b1);
      expect_no_events();
    end
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  // RANDOM WALK OF COMMITS
  // Draws from a named seed, so the walk is the same on every simulator and seed.
  longint unsigned walk_state;

  function automatic int walk_draw(int range);
    walk_state = euf_tb_pkg::mix64(walk_state);
    return int'(walk_state % longint'(range));
  endfunction

  // Each commit changes a random, non-empty set of the format, source count, egress count,
  // channel count and schedule, and takes effect one frame after the previous one. A schedule
  // change swaps two slots of every table, and a step into 8 sources and 8 egress ports takes
  // the variant table in the same slot order. All
  // sources into half the egress ports is left out because it overloads the egress. Every
  // port sends every frame, so a port outside the sources is dropped quietly, and a port that
  // comes back starts a new stream at START_TS.
  task automatic test_mode_walk(string seed_name, int commits);
    localparam int ChannelChoices[2] = '{1024, 1536};
    euf_ref_model::cfg_t segment[$];
    sched_table_t tables[$];
    euf_ref_model::cfg_t c;
    sched_table_t layout;
    bit [4:0] change;
    bit [4:0] changed_fields;
    int swap_a, swap_b, entry, attempt;
    int order[16];
    string fields[5];
    fields = '{"format", "sources", "egress", "channels", "schedule"};
    if (P != 16 && P != 4) $fatal(1, "the mode tests run on the 4x4 or the 2x2 array");

    // The walk, redrawn with the next state until every field changes at least once
    walk_state = seed_of_name(seed_name);
    attempt = 0;
    do begin
      segment.delete();
      tables.delete();
      changed_fields = '0;
      c = make_cfg(1'b0, 0, 0, 1024, StartTs);
      layout = reset_table();
      for (int k = 0; k < 16; k++) order[k] = k;
      segment.push_back(c);
      tables.push_back(layout);
      for (int i = 1; i <= commits; i++) begin
        do begin
          change = 5'(walk_draw(32));
          c = segment[i-1];
          if (change[0]) c.fmt = !c.fmt;
          if (change[1]) c.sources = P >> ((euf_ref_model::scode(c) + 1 + walk_draw(2)) % 3);
          if (change[2]) c.egress = (c.egress == P) ? P / 2 : P;
          if (change[3]) begin
            int pick;
            do pick = ChannelChoices[walk_draw(2)]; while (pick == c.channels);
            c.channels = pick;
          end
        end while (change == '0 || (c.sources == P && c.egress < P));
        if (change[4]) begin
          swap_a = walk_draw(16);
          swap_b = (swap_a + 1 + walk_draw(15)) % 16;
          entry = order[swap_a];
          order[swap_a] = order[swap_b];
          order[swap_b] = entry;
        end
        layout = slots_permuted(array_mode_table(c), order);
        c.start_ts = segment[i-1].start_ts + longint'(tsamples(segment[i-1].fmt));
        segment.push_back(c);
        tables.push_back(layout);
        changed_fields |= change;
      end
      attempt++;
    end while (changed_fields != 5'h1F && attempt < 100);
    check(changed_fields == 5'h1F, $sformatf("walk %s changes only fields %b", seed_name,
                                             changed_fields));
    run_mode_walk(seed_name, segment, tables);
  endtask

  // Runs a drawn walk: one frame per configuration, each commit written once the one before it
  // has taken effect.
  task automatic run_mode_walk(string seed_name, euf_ref_model::cfg_t segment[$],
                               sched_table_t tables[$]);
    logic [CfgW-1:0] expected_cfgs[$];
    euf_ref_model::cfg_t c;
    longint total_cycles;
    bit [31:0] status;
    int commits;
    commits = segment.size() - 1;
    total_cycles = 0;
    foreach (segment[i]) begin
      $display("walk %s step %0d: %s", seed_name, i, cfg_name(segment[i]));
      total_cycles += frame_cycles_of(segment[i].channels);
    end

    watchdog_limit = total_cycles + 60000;
    mode_watch = 1'b1;
    reset_dut();
    start_run(segment[0], 96, 65535);
    shadow_copy = tables[0];
    expected_cfgs.push_back(cfg_word(segment[0], 96, 65535));
    clear_plan();
    for (int p = 0; p < P; p++)
      foreach (segment[i])
        plan[p].push_back(normal_frame(segment[i].start_ts, segment[i].fmt, segment[i].channels));
    random_skew(32);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;

    // Each commit is written once the one before it has taken effect, early in its frame.
    for (int i = 1; i <= commits; i++) begin
      c = segment[i];
      for (int p = 0; p < P; p++)
        check(feng_frames[p] < i,
              $sformatf("port %0d finished frame %0d before commit %0d was written", p, i - 1, i));
      for (int t = 0; t < P; t++) sched_classify(t);
      sched_old = tables[i-1];
      sched_new = tables[i];
      sched_monitor_clear();
      sched_watch = 1'b1;
      write_shadow_table(tables[i]);
      u_apb.configure(1'b1, c.fmt, euf_ref_model::scode(c), euf_ref_model::ecode(c), c.channels,
                      c.start_ts, 96, 65535);
      u_apb.request_commit();
      await_commit(1'b1, 3 * frame_cycles_of(segment[i-1].channels), status);
      expected_cfgs.push_back(cfg_word(c, 96, 65535));
      u_apb.read_expect(`EUF_RA_ACTIVE,
                        u_apb.ctrl_word(1'b1, c.fmt, euf_ref_model::scode(c),
                                        euf_ref_model::ecode(c), c.channels),
                        $sformatf("ACTIVE after commit %0d", i));
      check(gen_port[0].u_feng.frames_sent <= i,
            $sformatf("commit %0d applied after port 0 sent %0d frames", i,
                      gen_port[0].u_feng.frames_sent));

      // Two rounds under the new table, then the switch is judged.
      wait_until(cycle + 3 * 128);
      for (int t = 0; t < P; t++) sched_classify(t);
      check_table_switch(i, segment[i], tables[i-1], tables[i]);
    end

    wait_traffic();
    sched_watch = 1'b0;
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    expect_no_events();
    expect_table(tables[commits], 1'b1, "active tables after the walk");
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  // COMMIT IN AN X-ENGINE STALL
  // Eight sources run into all egress ports. The commit to 4+4, half the egress ports and the
  // variant table is armed before the ports reach its START_TS, and every X-engine stops just
  // before the pointer gets there, so the change lands while the ejectors fill and BUSY holds
  // the rounds back. The staging takes the backlog, so nothing may be lost.
  task automatic test_mode_stall();
    localparam int StallGroup = 61;  // pointer group at which the X-engines stop
    localparam int Pause = 3000;
    logic [CfgW-1:0] expected_cfgs[$];
    euf_ref_model::cfg_t segment[$];
    euf_ref_model::cfg_t next;
    bit [31:0] status;
    bit [31:0] value;
    longint go_cycle;
    longint change_cycle;
    if (P != 16 && P != 4) $fatal(1, "the mode tests run on the 4x4 or the 2x2 array");
    cfg = make_cfg(1'b0, 1, 0, Channels, StartTs);
    next = make_cfg(1'b1, 1, 1, Channels, frame_ts(1));
    segment.push_back(cfg);
    segment.push_back(next);
    watchdog_limit = 3 * FrameCycles + 80000;
    mode_watch = 1'b1;
    reset_dut();
    start_run(cfg, 96, 65535);
    shadow_copy = reset_table();
    expected_cfgs.push_back(cfg_word(cfg, 96, 65535));
    clear_plan();
    for (int p = 0; p < P; p++) begin
      plan[p].push_back(normal_frame(StartTs, 1'b0, Channels));
      plan[p].push_back(normal_frame(next.start_ts, 1'b1, Channels));
      plan[p].push_back(normal_frame(next.start_ts + 64'd8, 1'b1, Channels));
    end
    random_skew(32);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted", euf_ref_model::predicted_blocks);
    sched_old = reset_table();
    sched_new = array_mode_table(next);
    sched_monitor_clear();
    sched_watch = 1'b1;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    wait_until(go_cycle + 1000);
    write_shadow_table(array_mode_table(next));
    u_apb.configure(1'b1, next.fmt, 1, 1, next.channels, next.start_ts, 96, 65535);
    u_apb.request_commit();

    // Stop the X-engines a few rounds before the pointer reaches START_TS.
    do u_apb.read_ok(`EUF_RA_PTR_GROUP, value); while (value[8:0] < StallGroup);
    u_apb.read_expect(`EUF_RA_STATUS, 32'h5, "STATUS with the commit armed before the stall");
    xeng_pause_start = cycle + 16;
    xeng_pause_cycles = Pause;
    xeng_pause_go = 1'b1;
    await_commit(1'b1, 3 * FrameCycles, status);
    expected_cfgs.push_back(cfg_word(next, 96, 65535));
    change_cycle = (activation_cycle.size() > 1) ? activation_cycle[1] : -1;
    $display("%0t stall from cycle %0d to %0d, configuration changed at cycle %0d", $time,
             xeng_pause_start, xeng_pause_start + Pause, change_cycle);
    check(change_cycle > xeng_pause_start && change_cycle < xeng_pause_start + Pause,
          $sformatf("configuration changed at cycle %0d, outside the stall", change_cycle));

    wait_traffic();
    sched_watch = 1'b0;
    for (int t = 0; t < P; t++) sched_classify(t);
    check_table_switch(1, next, reset_table(), array_mode_table(next));
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    expect_no_events();
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  // SCHEDULE RELOAD OVER VN1
  // Full load with the reference schedule. New tables (the reference in another slot order)
  // go into every shadow while cells flow. A commit with one tile's table broken and the egress
  // count changed is refused and changes nothing. The commit after the repair, with START_TS at
  // the next frame, stays pending while a shadow write is refused and a counter is read in its
  // commit window. The active tables then switch at one round boundary at every tile.
  task automatic test_sched_reload();
    localparam int Frames = 7;
    localparam int BrokenTile = 9;
    localparam int Order[16] = '{5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 0, 1, 2, 3, 4};
    localparam bit [31:0] IrqRefused = 32'h1 << `EUF_IRQ_REFUSED;
    localparam bit [31:0] IrqApplied = 32'h1 << `EUF_IRQ_APPLIED;
    logic [CfgW-1:0] expected_cfgs[$];
    euf_ref_model::cfg_t halved;
    euf_ref_model::cfg_t next;
    sched_table_t reloaded;
    sched_table_t broken;
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] sent_counter;
    int heads_before;
    int heads_after;
    int entry;
    int first_new;
    longint unsigned ts;
    int group;
    if (P != 16) $fatal(1, "schedule reload runs on the 4x4 array");
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    halved = make_cfg(1'b0, 0, 1, Channels, StartTs);
    next = cfg;
    reloaded = slots_permuted(reference_table(), Order);
    broken = reloaded;
    broken[BrokenTile][3] = broken[BrokenTile][4];
    watchdog_limit = longint'(Frames + 2) * FrameCycles + 60000;
    mode_watch = 1'b1;
    reset_dut();
    start_run(cfg, 96, 65535);
    shadow_copy = reference_table();
    expected_cfgs.push_back(cfg_word(cfg, 96, 65535));
    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    sched_old = reference_table();
    sched_new = reloaded;
    sched_monitor_clear();
    sched_watch = 1'b1;
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, IrqRefused | IrqApplied);
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'hFF);
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 0, "IRQ_STATUS cleared");
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    wait_until(cycle + 2000);

    // New tables into every shadow under traffic, one broken
    write_shadow_table(broken);
    check(!is_permutation(broken[BrokenTile]), "the broken table repeats an entry");
    for (int k = 0; k < 16; k++) begin
      u_apb.read_sched(BrokenTile, k, 1'b0, entry);
      check(entry == broken[BrokenTile][k],
            $sformatf("broken shadow entry %0d reads %0d, written %0d", k, entry,
                      broken[BrokenTile][k]));
    end

    // Refused commit: nothing changes
    u_apb.write_ok(`EUF_RA_CTRL, u_apb.ctrl_word(1'b1, halved.fmt, 0, 1, halved.channels));
    u_apb.request_commit();
    await_commit(1'b0, 2000, status);
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, IrqRefused, "IRQ_STATUS after the refused commit");
    check(irq === 1'b1, "irq high after the refused commit");
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, IrqRefused);
    u_apb.read_expect(`EUF_RA_ACTIVE, u_apb.ctrl_word(1'b1, cfg.fmt, 0, 0, cfg.channels),
                      "ACTIVE after the refused commit");
    expect_table(reference_table(), 1'b1, "active tables after the refused commit");
    check(activation_count == 1, "the refused commit changed the active configuration");
    u_apb.write_ok(`EUF_RA_CTRL, u_apb.ctrl_word(1'b1, cfg.fmt, 0, 0, cfg.channels));

    // Commit at the next frame, with the broken entry repaired by the write just before the CMD
    // write, which the commit must take
    read_pointer(ts, group);
    next.start_ts = ts + longint'(tsamples(cfg.fmt));
    if (next.start_ts >= frame_ts(Frames - 1))
      $fatal(1, "the reload commit at START_TS %0h leaves no frame after it", next.start_ts);
    u_apb.write_ok(`EUF_RA_STS_LO, next.start_ts[31:0]);
    u_apb.write_ok(`EUF_RA_STS_HI, next.start_ts[63:32]);
    $display("%0t reload commit with START_TS %0h, pointer (%0h, %0d)", $time, next.start_ts, ts,
             group);

    // Counter read in the commit window: the read is served, and its value lies between the
    // cells injected before it was issued and those injected by its completion.
    write_shadow_table(reloaded);
    heads_before = tile_heads[4];
    u_apb.request_commit();
    u_apb.read_tile(4, `EUF_TA_CELLS_SENT, sent_counter);
    heads_after = tile_heads[4];
    check(u_apb.last_cycles <= 256,
          $sformatf("counter read in the commit window took %0d cycles, bound 256",
                    u_apb.last_cycles));
    check(int'(sent_counter) >= heads_before && int'(sent_counter) <= heads_after,
          $sformatf("CELLS_SENT of tile 4 read %0d in the commit window, cells injected %0d to %0d",
                    sent_counter, heads_before, heads_after));

    // Shadow write while pending: refused, the entry keeps its value
    u_apb.read_ok(`EUF_RA_STATUS, value);
    check(value[`EUF_ST_PENDING_BIT], "commit pending after the counter read");
    u_apb.write_refused(u_apb.tile_addr(2, `EUF_TA_SCHED + 8'(4 * 7)),
                        32'((reloaded[2][7] + 1) % 16), "shadow write while a commit is pending");
    u_apb.read_sched(2, 7, 1'b0, entry);
    check(entry == reloaded[2][7],
          $sformatf("tile 2 shadow entry 7 reads %0d after the refused write, expected %0d",
                    entry, reloaded[2][7]));
    u_apb.read_sched(2, 7, 1'b1, entry);
    check(entry == RefSched[2][7],
          $sformatf("tile 2 active entry 7 reads %0d while the commit is pending, expected %0d",
                    entry, RefSched[2][7]));
    u_apb.read_ok(`EUF_RA_STATUS, value);
    check(value[`EUF_ST_PENDING_BIT], "commit pending after the refused shadow write");

    await_commit(1'b1, 3 * FrameCycles, status);
    expected_cfgs.push_back(cfg_word(next, 96, 65535));
    expect_table(reloaded, 1'b0, "shadow tables after the reload");
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, IrqApplied, "IRQ_STATUS after the applied commit");
    expect_table(reloaded, 1'b1, "active tables after the reload");

    wait_traffic();
    sched_watch = 1'b0;
    for (int t = 0; t < P; t++) sched_classify(t);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
    check_activations(expected_cfgs);

    // One switch, on the round that followed the activation, at every tile
    first_new = (activation_round.size() > 1) ? activation_round[1] : -2;
    for (int t = 0; t < P; t++) begin
      $display("tile %2d: %0d rounds old table, %0d new from round %0d, %0d in neither, %0d short",
               t, sched_rounds_old[t], sched_rounds_new[t], sched_first_new[t],
               sched_rounds_bad[t], sched_rounds_short[t]);
      check(sched_rounds_old[t] > 0 && sched_rounds_new[t] > 0,
            $sformatf("tile %0d: %0d rounds on the old table, %0d on the new", t,
                      sched_rounds_old[t], sched_rounds_new[t]));
      check(sched_first_new[t] == first_new,
            $sformatf("tile %0d switched tables at round %0d, the configuration at round %0d", t,
                      sched_first_new[t], first_new));
      check(sched_old_after_new[t] == 0 && sched_rounds_bad[t] == 0 && sched_rounds_short[t] == 0,
            $sformatf("tile %0d: %0d old rounds after the switch, %0d in neither table, %0d short",
                      t, sched_old_after_new[t], sched_rounds_bad[t], sched_rounds_short[t]));
    end
  endtask

  // Reset value of every table at 4x4: the reference schedule, in the active and the shadow
  // copy. A commit straight after reset keeps it, and full load then runs without a table
  // written.
  task automatic test_sched_reset();
    bit [31:0] status;
    if (P != 16) $fatal(1, "the reference schedule is for the 4x4 array");
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    expect_table(reference_table(), 1'b1, "active tables after reset");
    expect_table(reference_table(), 1'b0, "shadow tables after reset");
    u_apb.configure(1'b1, cfg.fmt, 0, 0, cfg.channels, cfg.start_ts, 96, 65535);
    u_apb.commit(1'b1, status);
    expect_table(reference_table(), 1'b1, "active tables after a commit from reset");
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    wait_traffic();
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // A reset of one cycle while no tile is a source and every gated unit is idle. The shadow
  // tables hold a written layout before it and must be back at the reset schedule after it, and
  // a run from there must be whole.
  task automatic test_sched_reset_short();
    bit [31:0] status;
    if (P != 16) $fatal(1, "the reference schedule is for the 4x4 array");
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    shadow_copy = reference_table();
    write_shadow_table(variant_table());
    expect_table(variant_table(), 1'b0, "shadow tables before the reset");
    repeat (50) @(posedge clk);
    reset_dut(1);
    shadow_copy = reference_table();
    expect_table(reference_table(), 1'b0, "shadow tables after a reset of one cycle");
    expect_table(reference_table(), 1'b1, "active tables after a reset of one cycle");
    u_apb.configure(1'b1, cfg.fmt, 0, 0, cfg.channels, cfg.start_ts, 96, 65535);
    u_apb.commit(1'b1, status);
    expect_table(reference_table(), 1'b1, "active tables after a commit from reset");
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // TEST SELECTION
  `EUF_TOP_TEST("mode",
                test_mode_direct(arg_fmt == 44, arg_sources, arg_egress, arg_channels, arg_frames))
  `EUF_TOP_TEST("mode_walk", test_mode_walk(walk_name("mode_walk_a"), 8))
  `EUF_TOP_TEST("mode_stall", test_mode_stall())
  `EUF_TOP_TEST("sched_reload", test_sched_reload())
  `EUF_TOP_TEST("sched_reset", test_sched_reset())
  `EUF_TOP_TEST("sched_reset_short", test_sched_reset_short())
