  // FRAME TIMING
  localparam int FrameCycles = (1 + 8 * Channels) * 17 / 16;  // one 8+8 frame at full rate

  function automatic longint unsigned frame_ts(int frame);
    return StartTs + longint'(frame * tsamples(1'b0));
  endfunction

  // The first configuration up to the second's START_TS, then the second.
  task automatic predict_change(euf_ref_model::cfg_t first, euf_ref_model::cfg_t second);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict(first, second.start_ts);
    euf_ref_model::predict(second);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
  endtask

  // A commit whose START_TS lies ahead stays pending until the pointer gets there, so STATUS is
  // polled against a cycle limit rather than a count of reads.
  task automatic commit_change(euf_ref_model::cfg_t c, int drain, int lto, int max_cycles = 40000);
    bit [31:0] status;
    longint deadline;
    u_apb.configure(1'b1, c.fmt, euf_ref_model::scode(c), euf_ref_model::ecode(c), c.channels,
                    c.start_ts, drain, lto);
    u_apb.write_ok(`EUF_RA_CMD, 32'h1 << `EUF_CMD_COMMIT_BIT);
    deadline = cycle + longint'(max_cycles);
    do begin
      u_apb.read_ok(`EUF_RA_STATUS, status);
    end while (status[`EUF_ST_PENDING_BIT] && cycle < deadline);
    check(!status[`EUF_ST_PENDING_BIT],
          $sformatf("commit still pending after %0d cycles", max_cycles));
    check(status[`EUF_ST_APPLIED_BIT] && !status[`EUF_ST_REFUSED_BIT],
          $sformatf("commit not applied, STATUS 0x%08h", status));
    $display("%0t commit to START_TS %0h applied, STATUS 0x%08h", $time, c.start_ts, status);
    u_apb.read_expect(`EUF_RA_ACTIVE,
                      u_apb.ctrl_word(1'b1, c.fmt, euf_ref_model::scode(c),
                                      euf_ref_model::ecode(c), c.channels),
                      "ACTIVE after the change");
  endtask

  // Low word first, so the pair is consistent.
  task automatic read_pointer(output longint unsigned ts, output int group);
    bit [31:0] low, high, value;
    u_apb.read_ok(`EUF_RA_PTR_TS_LO, low);
    u_apb.read_ok(`EUF_RA_PTR_TS_HI, high);
    u_apb.read_ok(`EUF_RA_PTR_GROUP, value);
    ts = {high, low};
    group = int'(value[8:0]);
  endtask

  task automatic wait_until(longint at);
    while (cycle < at) @(posedge clk);
  endtask

  // TESTS OF CORNER CASES

  // A source dies in mid-group and goes down. Software then halves the sources from a frame
  // ahead. Up to START_TS the dead source is masked, and from START_TS on the blocks carry the
  // new sources only. The dropped live ports keep sending, and their frames are dropped quietly.
  task automatic test_commit_dead();
    localparam int LinkTimeout = 512;
    euf_ref_model::cfg_t next;
    int dead_port;
    longint go_cycle;
    dead_port = (P == 16) ? 12 : 3;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    next = make_cfg(1'b0, 1, 0, Channels, frame_ts(2));
    reset_dut();
    start_run(cfg, 96, LinkTimeout);
    clear_plan();
    plan_streams(P, StartTs, 4, cfg.fmt, Channels);
    plan[dead_port][1].action = FRAME_DIE;
    plan[dead_port][1].die_beat = 1 + 128 * 10 + 37;
    random_skew(32);
    predict_change(cfg, next);
    exp_error[error_key(dead_port, `EUF_TA_LINK_DOWN)] = 1;
    feng_go = 1'b1;
    go_cycle = cycle;

    // Commit once the port is down, about 5,000 cycles ahead of START_TS.
    wait_until(go_cycle + FrameCycles + 1400 + LinkTimeout + 1500);
    check(gen_port[0].u_feng.frames_sent == 1, "commit lands in frame 1");
    commit_change(next, 96, 65535);
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // Every active link is silent for five link timeouts after the commit. The ports go down,
  // the pointer stays at (START_TS, 0), and the stream that starts later loses nothing.
  task automatic test_silent();
    localparam int LinkTimeout = 1024;
    localparam int Silence = 5 * LinkTimeout;
    longint unsigned ts;
    int group;
    longint go_cycle;
    bit [31:0] value;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg, 96, LinkTimeout);
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    for (int p = 0; p < P; p++) port_start_delay[p] = Silence + int'($urandom % 33);
    predict_from_plan(cfg);
    // One LINK_DOWN in the silence and one after the last frame.
    for (int p = 0; p < P; p++) exp_error[error_key(p, `EUF_TA_LINK_DOWN)] = 2;
    feng_go = 1'b1;
    go_cycle = cycle;

    for (int k = 0; k < 5; k++) begin
      wait_until(go_cycle + 200 + longint'(k * (Silence - 600) / 4));
      read_pointer(ts, group);
      check(ts == StartTs && group == 0,
            $sformatf("pointer (%0h, %0d) at cycle %0d of the silence, expected (%0h, 0)", ts,
                      group, cycle - go_cycle, StartTs));
      u_apb.read_expect(`EUF_RA_ROUNDS, 0, "ROUNDS in the silence");
      u_apb.read_expect(`EUF_RA_SKIPS, 0, "SKIPS in the silence");
      if (k == 2) begin
`ifndef EUF_TB_IDEAL
        for (int t = 0; t < P; t++) begin
          u_apb.read_tile(t, `EUF_TA_LINK_DOWN, value);
          check(value == 1,
                $sformatf("tile %0d LINK_DOWN %0d in the silence, expected 1", t, value));
        end
`endif
      end
    end
    check(cycle < go_cycle + Silence, "pointer reads ended before the F-engines start");
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // One F-engine restarts 1,000 frames ahead and sends two frames in sequence. Both are header
  // errors outside the window, and the second moves its stream on, so it reports PAST. While
  // the first is arriving the port still waits for the pointer, so port 0, which leads the
  // others by 1,000 cycles, fills its staging and forces the rounds. Only the bad port is lost.
  task automatic test_bad_ts();
    localparam int Ahead = 1000;  // frames
    int bad_port;
    bad_port = P - 1;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 4, cfg.fmt, Channels);
    for (int k = 1; k < 3; k++) begin
      plan[bad_port][k] = normal_frame(frame_ts(Ahead + k), cfg.fmt, Channels);
      plan[bad_port][k].action = FRAME_REFUSED;
    end
    plan[bad_port].delete(3);
    for (int p = 1; p < P; p++) port_start_delay[p] = 1000;
    predict_from_plan(cfg);
    exp_error[error_key(bad_port, `EUF_TA_HDR_ERR)] = 2;
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // The last port lags the others by 4,096 cycles (a stall ahead of its group 1). Software
  // halves the egress ports at a START_TS that the leading ports have passed and the pointer
  // has not. From START_TS on, the F-engines run at about 40% of the beat rate, a group every
  // 340 cycles or so, because a round at E = P/2 takes about 270 cycles at 2x2. Nothing may be
  // lost.
  task automatic test_commit_skew();
    euf_ref_model::cfg_t next;
    int lag_port;
    longint go_cycle;
    longint unsigned ts;
    int group;
    lag_port = P - 1;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    next = make_cfg(1'b0, 0, 1, Channels, frame_ts(2));
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 4, cfg.fmt, Channels);
    plan[lag_port][0].stall_group = 1;
    plan[lag_port][0].stall_cycles = 4096;
    for (int p = 0; p < P; p++) plan[p][2].idle_pct = 60;
    random_skew(32);
    predict_change(cfg, next);
    feng_go = 1'b1;
    go_cycle = cycle;

    wait_until(go_cycle + 2 * FrameCycles + 1000);
    check(gen_port[0].u_feng.frames_sent == 2 && gen_port[P-1].u_feng.frames_sent == 1,
          "port 0 in frame 2 and the lagging port in frame 1 at the commit");
    read_pointer(ts, group);
    check(ts < next.start_ts,
          $sformatf("pointer (%0h, %0d) already at START_TS %0h before the commit", ts, group,
                    next.start_ts));
    commit_change(next, 96, 65535);
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // The fabric runs with P/2 sources. Software commits P sources from two frames ahead, and the
  // added ports start with the frame at START_TS, which must be delivered whole.
  task automatic test_commit_add();
    euf_ref_model::cfg_t next;
    longint go_cycle;
    cfg = make_cfg(1'b0, 1, 0, Channels, StartTs);
    next = make_cfg(1'b0, 0, 0, Channels, frame_ts(2));
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P / 2, StartTs, 4, cfg.fmt, Channels);
    random_skew(32);
    for (int p = P / 2; p < P; p++) begin
      plan[p].push_back(normal_frame(frame_ts(2), cfg.fmt, Channels));
      plan[p].push_back(normal_frame(frame_ts(3), cfg.fmt, Channels));
      port_start_delay[p] = 2 * FrameCycles + int'($urandom % 33);
    end
    predict_change(cfg, next);
    feng_go = 1'b1;
    go_cycle = cycle;

    wait_until(go_cycle + 3000);
    commit_change(next, 96, 65535);
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // Sixteen sources to eight egress ports at full rate overload the egress, so the staging
  // fills and recycles slots under release. Tiles 8 to 15 read their cells in the order 0, 8,
  // 4, 12 and then the rest, so an arriving cell often finds its position not yet read. Every
  // block that arrives is checked beat by beat under its own mask, and every lost group must
  // be counted as OVERFLOW or LATE at its source.
  task automatic test_recycle();
    localparam int Frames = 2;
    localparam int Order[16] = '{0, 8, 4, 12, 1, 2, 3, 5, 6, 7, 9, 10, 11, 13, 14, 15};
    int groups;
    int passed;
    int seen;
    int last_seen;
    int lost[MaxPorts];
    int overflow_total;
    int late_total;
    int lost_total;
    int partial;
    bit [31:0] status;
    bit [31:0] value;
    bit [79:0] k;
    if (P != 16) $fatal(1, "recycle needs the 4x4 array");
    cfg = make_cfg(1'b0, 0, 1, Channels, StartTs);
    groups = Channels / 16;
    reset_dut();
    u_apb.configure(1'b1, cfg.fmt, 0, 1, cfg.channels, cfg.start_ts, 96, 65535);
    for (int t = 8; t < 16; t++)
      for (int s = 0; s < 16; s++)
        u_apb.write_ok(`EUF_RA_TILE_BASE + 16'(t * 256) + 16'(`EUF_TA_SCHED + 4 * s),
                       32'(Order[s]));
    u_apb.commit(1'b1, status);
    for (int t = 7; t < 16; t++)
      for (int s = 0; s < 16; s++)
        u_apb.read_expect(`EUF_RA_TILE_BASE + 16'(t * 256) + 16'(`EUF_TA_SCHED_ACT + 4 * s),
                          32'((t < 8) ? RefSched[t][s] : Order[s]), "active schedule entry");
    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    euf_scoreboard::loss_allowed = 1'b1;
    feng_go = 1'b1;
    wait_traffic(2000, 5000);

    // Groups seen, each with all its blocks.
    seen = 0;
    last_seen = -1;
    partial = 0;
    for (int p = 0; p < P; p++) lost[p] = 0;
    for (int f = 0; f < Frames; f++) begin
      for (int g = 0; g < groups; g++) begin
        k = euf_scoreboard::group_key(frame_ts(f), 16 * g);
        if (euf_scoreboard::group_mask.exists(k)) begin
          seen++;
          last_seen = f * groups + g;
          check(euf_scoreboard::group_blocks[k] == 16,
                $sformatf("group (%0h, %0d): %0d blocks, expected 16", frame_ts(f), g,
                          euf_scoreboard::group_blocks[k]));
          for (int p = 0; p < P; p++) begin
            lost[p] += euf_scoreboard::group_mask[k][p] ? 0 : 1;
            partial += (euf_scoreboard::group_mask_any[k][p] && !euf_scoreboard::group_mask[k][p])
                ? 1 : 0;
          end
        end else begin
          for (int p = 0; p < P; p++) lost[p]++;
        end
      end
    end
    // Every group the pointer passed without a round is a skip.
    begin
      longint unsigned ts;
      int group;
      read_pointer(ts, group);
      passed = int'((ts - StartTs) / longint'(tsamples(cfg.fmt))) * groups + group;
      check(passed > last_seen, $sformatf("pointer (%0h, %0d) behind the last group released",
                                          ts, group));
      $display("recycle: pointer at (%0h, %0d) after the run", ts, group);
    end
    u_apb.read_expect(`EUF_RA_ROUNDS, seen, "ROUNDS against the groups delivered");
    u_apb.read_expect(`EUF_RA_SKIPS, passed - seen, "SKIPS against the groups the pointer passed");

    // Every lost group counted at its source, every cell and mask counted at its egress.
    overflow_total = 0;
    late_total = 0;
    lost_total = 0;
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      int overflow, late;
      u_apb.read_tile(t, `EUF_TA_OVERFLOW, value);
      overflow = int'(value);
      u_apb.read_tile(t, `EUF_TA_LATE, value);
      late = int'(value);
      overflow_total += overflow;
      late_total += late;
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
      u_apb.read_tile(t, `EUF_TA_LATE_CELL, value);
      check(value == 0, $sformatf("tile %0d LATE_CELL %0d, expected 0", t, value));
      u_apb.read_tile(t, `EUF_TA_HDR_ERR, value);
      check(value == 0, $sformatf("tile %0d HDR_ERR %0d, expected 0", t, value));
      u_apb.read_tile(t, `EUF_TA_DUP, value);
      check(value == 0, $sformatf("tile %0d DUP %0d, expected 0", t, value));
    end
`endif
    // At E = P/2 and full rate the staging must overflow, so the recycling path is exercised.
    check(overflow_total > 0, "no OVERFLOW at E = P/2 and full rate");
    $display("recycle: %0d of %0d groups delivered, %0d source groups lost, OVERFLOW %0d, LATE %0d",
             seen, Frames * groups, lost_total, overflow_total, late_total);
    $display("recycle: %0d source groups delivered in part (cut short while recycling)", partial);
    check_monitors(1'b0);
  endtask

  // TEST SELECTION
  `EUF_TOP_TEST("commit_dead", test_commit_dead())
  `EUF_TOP_TEST("silent", test_silent())
  `EUF_TOP_TEST("bad_ts", test_bad_ts())
  `EUF_TOP_TEST("commit_skew", test_commit_skew())
  `EUF_TOP_TEST("commit_add", test_commit_add())
  `EUF_TOP_TEST("recycle", test_recycle())
