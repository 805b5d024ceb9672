  // TESTS OF COVER POINTS

  // A drain bound of zero releases the blocks of a round one cycle after it closes, which can be
  // before the cells of its last slot arrive. Every block must still leave, each checked under
  // its own mask, and every masked cell must reach its egress tile afterwards as a late cell.
  task automatic test_drain_short(int scode);
    localparam int Frames = 2;
    int masked_total;
    int late_total;
    int present_total;
    int sent_total;
    bit [31:0] value;
    cfg = make_cfg(1'b0, scode, 0, Channels, StartTs);
    watchdog_limit = longint'(Frames + 4) * FrameCycles + 60000;
    reset_dut();
    start_run(cfg, 0, 65535);
    u_apb.read_expect(`EUF_RA_DRAIN, 0, "DRAIN");
    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    euf_scoreboard::loss_allowed = 1'b1;
    feng_go = 1'b1;
    wait_traffic(2000, 5000);

    // Every group was delivered, so every block must have left.
    for (int p = 0; p < P; p++) begin
      check(euf_ref_model::expected[p].size() == 0 && euf_scoreboard::skipped_blocks[p] == 0,
            $sformatf("egress %0d: %0d blocks never left, %0d passed over", p,
                      euf_ref_model::expected[p].size(), euf_scoreboard::skipped_blocks[p]));
    end
    u_apb.read_expect(`EUF_RA_ROUNDS, euf_ref_model::predicted_rounds, "ROUNDS");
    u_apb.read_expect(`EUF_RA_SKIPS, 0, "SKIPS");

`ifndef EUF_TB_IDEAL
    masked_total = 0;
    late_total = 0;
    present_total = 0;
    sent_total = 0;
    for (int t = 0; t < P; t++) begin
      int masked;
      u_apb.read_tile(t, `EUF_TA_MASKED, value);
      masked = int'(value);
      check(masked == euf_scoreboard::mask_clear[t],
            $sformatf("tile %0d MASKED %0d, masked cells in its blocks %0d", t, masked,
                      euf_scoreboard::mask_clear[t]));
      u_apb.read_tile(t, `EUF_TA_LATE_CELL, value);
      check(int'(value) == masked,
            $sformatf("tile %0d LATE_CELL %0d, masked cells %0d", t, value, masked));
      late_total += int'(value);
      masked_total += masked;
      u_apb.read_tile(t, `EUF_TA_CELLS_RECV, value);
      check(value == euf_scoreboard::mask_set[t],
            $sformatf("tile %0d CELLS_RECV %0d, cells in its blocks %0d", t, value,
                      euf_scoreboard::mask_set[t]));
      present_total += euf_scoreboard::mask_set[t];
      u_apb.read_tile(t, `EUF_TA_CELLS_SENT, value);
      sent_total += int'(value);
      begin
        bit [7:0] offsets[7];
        string names[7];
        offsets = '{`EUF_TA_LATE, `EUF_TA_OVERFLOW, `EUF_TA_GAP, `EUF_TA_DUP, `EUF_TA_HDR_ERR,
                    `EUF_TA_LINK_DOWN, `EUF_TA_LEN_ERR};
        names = '{"LATE", "OVERFLOW", "GAP", "DUP", "HDR_ERR", "LINK_DOWN", "LEN_ERR"};
        for (int i = 0; i < 7; i++) begin
          u_apb.read_tile(t, offsets[i], value);
          check(value == 0, $sformatf("tile %0d %s %0d, expected 0", t, names[i], value));
        end
      end
    end
    check(sent_total == present_total + late_total,
          $sformatf("%0d cells sent, %0d in blocks and %0d late", sent_total, present_total,
                    late_total));
    $display("drain bound 0: %0d cells in blocks, %0d masked and late", present_total,
             masked_total);
`endif
    check_monitors(1'b0);
  endtask

  // Two sources stop for good in frame 1, at groups 10 and 20. Blocks between the two lack one
  // source and later blocks lack both, each masked as the model predicts.
  task automatic test_dead_two();
    localparam int LinkTimeout = 512;
    bit [31:0] value;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = 7 * FrameCycles + 60000;
    reset_dut();
    start_run(cfg, 96, LinkTimeout);
    clear_plan();
    plan_streams(P, StartTs, 3, cfg.fmt, Channels);
    plan[P-1][1].action = FRAME_DIE;
    plan[P-1][1].die_beat = 1 + 128 * 10 + 5;
    plan[P-2][1].action = FRAME_DIE;
    plan[P-2][1].die_beat = 1 + 128 * 20 + 37;
    predict_from_plan(cfg);
    feng_go = 1'b1;

    // In frame 2 both dead ports are down and the live ones still send.
    while (feng_frames[0] < 2) @(posedge clk);
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_LINK_DOWN, value);
      check(value == ((t >= P - 2) ? 1 : 0),
            $sformatf("tile %0d LINK_DOWN %0d in frame 2, expected %0d", t, value,
                      (t >= P - 2) ? 1 : 0));
    end
`endif
    wait_traffic();
    check_counters(1'b1, 1'b0);
    check_monitors(1'b0);
  endtask

  // COMMIT OF EVERY FIELD IN AN X-ENGINE STALL
  // At 2x2, 8+8 with all sources into all egress ports, then a commit to 4+4, one source, half
  // the egress ports, 1,536 channels and the rotation with slots 3 and 11 swapped. Every
  // X-engine stops for 3,000 cycles once the pointer reaches the last group of frame 0, so the
  // change lands in the stall while the staging takes the backlog. Nothing may be lost.
  task automatic test_commit_stall_small();
    localparam int StallGroup = 63;
    localparam int Pause = 3000;
    localparam int NextChannels = 1536;
    logic [CfgW-1:0] expected_cfgs[$];
    euf_ref_model::cfg_t segment[$];
    euf_ref_model::cfg_t next;
    sched_table_t rotation;
    sched_table_t swapped;
    int order[16];
    bit [31:0] status;
    bit [31:0] value;
    longint go_cycle;
    longint change_cycle;
    if (P != 4) $fatal(1, "test %s runs on the 2x2 array", test_name);
    for (int t = 0; t < 16; t++) for (int k = 0; k < 16; k++) rotation[t][k] = (t + k) % 16;
    for (int k = 0; k < 16; k++) order[k] = k;
    order[3] = 11;
    order[11] = 3;
    swapped = slots_permuted(rotation, order);
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    next = make_cfg(1'b1, 2, 1, NextChannels, frame_ts(1));
    segment.push_back(cfg);
    segment.push_back(next);
    watchdog_limit = FrameCycles + 2 * frame_cycles_of(NextChannels) + 80000;
    mode_watch = 1'b1;
    reset_dut();
    start_run(cfg, 96, 65535);
    shadow_copy = rotation;
    expected_cfgs.push_back(cfg_word(cfg, 96, 65535));
    clear_plan();
    for (int p = 0; p < P; p++) begin
      plan[p].push_back(normal_frame(StartTs, 1'b0, Channels));
      plan[p].push_back(normal_frame(next.start_ts, 1'b1, NextChannels));
      plan[p].push_back(normal_frame(next.start_ts + 64'd8, 1'b1, NextChannels));
    end
    random_skew(32);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted", euf_ref_model::predicted_blocks);
    sched_old = rotation;
    sched_new = swapped;
    sched_monitor_clear();
    sched_watch = 1'b1;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    wait_until(go_cycle + 1000);
    write_shadow_table(swapped);
    u_apb.configure(1'b1, next.fmt, 2, 1, next.channels, next.start_ts, 96, 65535);
    u_apb.request_commit();

    // Stop the X-engines one round before the pointer reaches START_TS.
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
    check_table_switch(1, next, rotation, swapped);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    expect_no_events();
    expect_table(swapped, 1'b1, "active tables after the change");
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  // EVERY MODE AT 2x2
  // Twelve frames, one in each combination of format, source count and egress count, each
  // committed for the next frame once the one before has taken effect. The F-engines idle in
  // 60% of cycles, because all or half the sources into half the egress ports is more than an
  // egress port carries at the full rate. One frame of 8,192 channels with one source into all
  // egress ports runs at the full rate.
  task automatic test_mode_steps_small();
    localparam int Steps = 12;
    localparam int IdlePct = 60;
    localparam int WideStep = 8;
    localparam bit StepFmt[Steps] = '{0, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0};
    localparam int StepScode[Steps] = '{0, 0, 0, 1, 1, 2, 2, 2, 2, 1, 1, 0};
    localparam int StepEcode[Steps] = '{0, 0, 1, 1, 0, 0, 1, 1, 0, 0, 1, 1};
    euf_ref_model::cfg_t segment[$];
    logic [CfgW-1:0] expected_cfgs[$];
    euf_ref_model::cfg_t c;
    longint total_cycles;
    bit [31:0] status;
    if (P != 4) $fatal(1, "test %s runs on the 2x2 array", test_name);
    total_cycles = 0;
    for (int i = 0; i < Steps; i++) begin
      int channels;
      channels = (i == WideStep) ? 8192 : Channels;
      c = make_cfg(StepFmt[i], StepScode[i], StepEcode[i], channels,
                   (i == 0) ? StartTs : segment[i-1].start_ts + longint'(tsamples(segment[i-1].fmt)));
      segment.push_back(c);
      total_cycles += longint'(frame_cycles_of(channels)) * ((i == WideStep) ? 1 : 3);
      $display("step %0d: %s", i, cfg_name(c));
    end
    watchdog_limit = total_cycles + 80000;
    mode_watch = 1'b1;
    reset_dut();
    start_run(segment[0], 96, 65535);
    expected_cfgs.push_back(cfg_word(segment[0], 96, 65535));
    clear_plan();
    for (int p = 0; p < P; p++) begin
      port_idle_pct[p] = IdlePct;
      foreach (segment[i]) begin
        frame_t f;
        f = normal_frame(segment[i].start_ts, segment[i].fmt, segment[i].channels);
        if (i == WideStep) f.idle_pct = 0;
        if (i == WideStep + 1) f.idle_pct = IdlePct;
        plan[p].push_back(f);
      end
    end
    random_skew(32);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;

    for (int i = 1; i < Steps; i++) begin
      c = segment[i];
      for (int p = 0; p < P; p++)
        check(feng_frames[p] < i,
              $sformatf("port %0d finished frame %0d before commit %0d was written", p, i - 1, i));
      u_apb.configure(1'b1, c.fmt, euf_ref_model::scode(c), euf_ref_model::ecode(c), c.channels,
                      c.start_ts, 96, 65535);
      u_apb.request_commit();
      await_commit(1'b1, 3 * frame_cycles_of(segment[i-1].channels) * 100 / (100 - IdlePct),
                   status);
      expected_cfgs.push_back(cfg_word(c, 96, 65535));
      u_apb.read_expect(`EUF_RA_ACTIVE,
                        u_apb.ctrl_word(1'b1, c.fmt, euf_ref_model::scode(c),
                                        euf_ref_model::ecode(c), c.channels),
                        $sformatf("ACTIVE after commit %0d", i));
    end

    wait_traffic();
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    expect_no_events();
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  // STALE SLOT FREED BY AN ARRIVAL
  // The fabric halts in frame 1 while the F-engines send, so every staging slot holds a group
  // of frame 1. A commit with run set then loads the pointer with the start of frame 2, the
  // frame the ports are sending, and all those groups go stale at once. The ports start 8
  // cycles apart, and the commit is timed so that the activation falls 12 to 19 cycles after
  // port 0 begins a group, so that groups begin on either side of it and one of them can free
  // a stale slot ahead of the scrubber. Every block is checked under its own mask, and every
  // group a source lost is counted once as LATE or OVERFLOW.
  task automatic test_stale_arrival();
    localparam int Frames = 4;
    localparam int HaltCycles = 9000;
    localparam int GroupCycles = 136;
    bit [31:0] status;
    bit [31:0] value;
    longint act_latency;
    longint group_start;
    longint cmd_cycle;
    longint act_cycle;
    logic [CfgW-1:0] act_before;
    int lost[MaxPorts];
    int seen;
    bit [79:0] k;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = longint'(Frames + 4) * FrameCycles + HaltCycles + 60000;
    reset_dut();

    // Activation latency of a commit issued in phase 0 on a stopped fabric
    u_apb.configure(1'b1, cfg.fmt, 0, 0, Channels, StartTs, 96, 65535);
    act_before = obs_act_cfg[0+:CfgW];
    while (obs_phase[2:0] != 3'd0) @(posedge clk);
    cmd_cycle = cycle;
    u_apb.request_commit();
    while (obs_act_cfg[0+:CfgW] === act_before && cycle < cmd_cycle + 200) @(posedge clk);
    check(obs_act_cfg[0+:CfgW] !== act_before, "no activation of the first commit");
    act_latency = cycle - cmd_cycle;
    $display("activation %0d cycles after a commit issued in phase 0", act_latency);
    u_apb.read_expect(`EUF_RA_ACTIVE, u_apb.ctrl_word(1'b1, cfg.fmt, 0, 0, Channels), "ACTIVE");

    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    for (int p = 0; p < P; p++) port_start_delay[p] = 8 * p;
    predict_from_plan(cfg);
    euf_scoreboard::loss_allowed = 1'b1;
    feng_go = 1'b1;

    // Halt in frame 1, and wait until the ports send frame 2
    wait_until(cycle + FrameCycles + 2000);
    u_apb.halt();
    wait_until(cycle + HaltCycles);
    check(feng_frames[0] == 2, $sformatf("port 0 in frame %0d at the resume, expected 2",
                                         feng_frames[0]));

    // Resume from the start of frame 2, the activation just ahead of a group of port 0
    u_apb.configure(1'b1, cfg.fmt, 0, 0, Channels, frame_ts(2), 96, 65535);
    act_before = obs_act_cfg[0+:CfgW];
    begin
      int groups;
      groups = feng_group_cycle[0].size();
      while (feng_group_cycle[0].size() == groups) @(posedge clk);
      group_start = feng_group_cycle[0][$] + 1;
    end
    while (obs_phase[2:0] != 3'd0
           || ((cycle + act_latency - group_start) % GroupCycles) < 12
           || ((cycle + act_latency - group_start) % GroupCycles) >= 20) begin
      @(posedge clk);
    end
    cmd_cycle = cycle;
    u_apb.request_commit();
    while (obs_act_cfg[0+:CfgW] === act_before && cycle < cmd_cycle + 200) @(posedge clk);
    act_cycle = cycle;
    check(obs_act_cfg[0+:CfgW] !== act_before, "no activation of the resume");
    $display("resume active at cycle %0d, %0d cycles after a group of port 0 began", act_cycle,
             (act_cycle - group_start) % GroupCycles);
    await_commit(1'b1, 2000, status);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_RUNNING_BIT] && !status[`EUF_ST_HALTED_BIT],
          $sformatf("STATUS 0x%08h after the resume, expected running", status));

    wait_traffic(2000, 5000);

    // Groups lost per source, from the masks of the blocks that left
    seen = 0;
    for (int p = 0; p < P; p++) lost[p] = 0;
    for (int f = 0; f < Frames; f++) begin
      for (int g = 0; g < Channels / 16; g++) begin
        k = euf_scoreboard::group_key(frame_ts(f), 16 * g);
        if (euf_scoreboard::group_mask.exists(k)) begin
          seen++;
          check(euf_scoreboard::group_blocks[k] == 16,
                $sformatf("group (%0d, %0d): %0d blocks, expected 16", f, g,
                          euf_scoreboard::group_blocks[k]));
          for (int p = 0; p < P; p++) lost[p] += euf_scoreboard::group_mask[k][p] ? 0 : 1;
        end else begin
          for (int p = 0; p < P; p++) lost[p]++;
        end
      end
    end
    u_apb.read_expect(`EUF_RA_ROUNDS, seen, "ROUNDS against the groups delivered");
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      int late;
      int overflow;
      u_apb.read_tile(t, `EUF_TA_LATE, value);
      late = int'(value);
      u_apb.read_tile(t, `EUF_TA_OVERFLOW, value);
      overflow = int'(value);
      $display("tile %0d: LATE %0d, OVERFLOW %0d, groups lost %0d", t, late, overflow, lost[t]);
      check(late + overflow == lost[t],
            $sformatf("tile %0d LATE %0d + OVERFLOW %0d, expected %0d groups lost", t, late,
                      overflow, lost[t]));
      u_apb.read_tile(t, `EUF_TA_CELLS_SENT, value);
      check(value == euf_scoreboard::source_cells[t],
            $sformatf("tile %0d CELLS_SENT %0d, cells seen at the egress %0d", t, value,
                      euf_scoreboard::source_cells[t]));
      u_apb.read_tile(t, `EUF_TA_MASKED, value);
      check(value == euf_scoreboard::mask_clear[t],
            $sformatf("tile %0d MASKED %0d, masked cells in its blocks %0d", t, value,
                      euf_scoreboard::mask_clear[t]));
    end
`endif
    check_monitors(1'b0);
  endtask

  // REFUSED REGISTER ACCESSES
  task automatic read_refused(bit [15:0] addr, string what);
    bit [31:0] data;
    bit err;
    u_apb.read(addr, data, err);
    check(err && data == 0,
          $sformatf("%s: read of 0x%04h gave PSLVERR %0d and 0x%08h, expected 1 and 0", what, addr,
                    err, data));
  endtask

  task automatic write_strobed_refused(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe,
                                       string what);
    bit [31:0] unused;
    bit err;
    u_apb.transfer(1'b1, addr, data, strobe, unused, err);
    check(err, $sformatf("%s: write 0x%08h to 0x%04h with strobes %b not refused", what, data,
                         addr, strobe));
  endtask

  // Every refusal of the register map at least once while the fabric carries traffic: bad
  // addresses, read-only registers, an illegal CTRL, a tile write without all strobes, a
  // schedule that is not a permutation, writes and a second commit while a commit is pending,
  // and a layout change for frames that the ports already take. Every refused access reads
  // zero or leaves its register as it was, and the traffic loses nothing. Port 1's X-engine
  // stops once for 500 cycles.
  task automatic test_apb_refusals();
    localparam int Frames = 3;
    euf_ref_model::cfg_t next;
    bit [31:0] ctrl;
    bit [31:0] value;
    bit [31:0] status;
    bit [15:0] bad_addresses[6];
    bit [15:0] read_only[6];
    int entry;
    int first_entry;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = longint'(Frames + 4) * FrameCycles + 60000;
    reset_dut();
    start_run(cfg);
    ctrl = u_apb.ctrl_word(1'b1, cfg.fmt, 0, 0, Channels);
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'hFF);
    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    gen_port[1].u_xeng.mode = READY_LONG_STALL;
    gen_port[1].u_xeng.stall_start = gen_port[1].u_xeng.cycle + 3000;
    gen_port[1].u_xeng.stall_cycles = 500;
    feng_go = 1'b1;
    wait_until(cycle + 2000);

    // Bad addresses
    bad_addresses = '{16'h0002, 16'h0050, 16'h0FFC, u_apb.tile_addr(P, 8'h00),
                      u_apb.tile_addr(0, 8'hD8), u_apb.tile_addr(P - 1, 8'hFC)};
    foreach (bad_addresses[i]) begin
      read_refused(bad_addresses[i], "bad address");
      u_apb.write_refused(bad_addresses[i], 32'hFFFF_FFFF, "bad address");
    end

    // Read-only registers
    read_only = '{`EUF_RA_ID, `EUF_RA_STATUS, `EUF_RA_ROUNDS, `EUF_RA_ACTIVE,
                  u_apb.tile_addr(0, `EUF_TA_CELLS_SENT), u_apb.tile_addr(1, `EUF_TA_SCHED_ACT)};
    u_apb.read_sched(1, 0, 1'b1, first_entry);
    foreach (read_only[i]) u_apb.write_refused(read_only[i], 32'h0000_0005, "read-only register");
    u_apb.read_expect(`EUF_RA_ID, `EUF_ID_VALUE, "ID after a refused write");
    u_apb.read_expect(`EUF_RA_ACTIVE, ctrl, "ACTIVE after a refused write");
    u_apb.read_sched(1, 0, 1'b1, entry);
    check(entry == first_entry, $sformatf("SCHED_ACT entry 0 of tile 1 reads %0d after a refused write, was %0d",
                                          entry, first_entry));

    // Illegal CTRL and a tile write without every strobe
    u_apb.write_refused(`EUF_RA_CTRL, ctrl | (32'h3 << `EUF_CTRL_SRC_LSB), "CTRL with scode 3");
    u_apb.write_refused(`EUF_RA_CTRL, (ctrl & ~(32'h1F << `EUF_CTRL_CBLK_LSB))
                        | (32'h1 << `EUF_CTRL_CBLK_LSB), "CTRL with cblk 1");
    u_apb.read_expect(`EUF_RA_CTRL, ctrl, "CTRL after the illegal writes");
    u_apb.read_sched(0, 0, 1'b0, first_entry);
    write_strobed_refused(u_apb.tile_addr(0, `EUF_TA_SCHED), 32'((first_entry + 1) % 16), 4'h1,
                          "tile write with one strobe");
    u_apb.read_sched(0, 0, 1'b0, entry);
    check(entry == first_entry, $sformatf("SCHED entry 0 of tile 0 reads %0d after a refused write, was %0d",
                                          entry, first_entry));

    // A table that is not a permutation, refused by NACK and then mended
    u_apb.read_sched(1, 0, 1'b1, first_entry);
    u_apb.read_sched(1, 1, 1'b0, entry);
    u_apb.write_sched(1, 0, entry);
    u_apb.commit(1'b0, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, ctrl, "ACTIVE after the refused commit");
    u_apb.read_sched(1, 0, 1'b1, entry);
    check(entry == first_entry,
          $sformatf("SCHED_ACT entry 0 of tile 1 reads %0d after a refused commit, was %0d",
                    entry, first_entry));
    u_apb.write_sched(1, 0, first_entry);

    // Writes and a second commit while a commit waits for frame 1
    next = cfg;
    next.start_ts = frame_ts(1);
    u_apb.write_ok(`EUF_RA_STS_LO, next.start_ts[31:0]);
    u_apb.write_ok(`EUF_RA_STS_HI, next.start_ts[63:32]);
    u_apb.request_commit();
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_PENDING_BIT], $sformatf("STATUS 0x%08h after the commit, not pending", status));
    u_apb.write_refused(`EUF_RA_CTRL, ctrl | (32'h1 << `EUF_CTRL_FMT_BIT), "CTRL while pending");
    u_apb.write_refused(`EUF_RA_STS_LO, 32'h0, "START_TS_LO while pending");
    u_apb.write_refused(`EUF_RA_DRAIN, 32'd200, "DRAIN while pending");
    u_apb.write_refused(`EUF_RA_LTO, 32'd100, "LTO while pending");
    u_apb.read_sched(P - 1, 1, 1'b0, first_entry);
    u_apb.write_refused(u_apb.tile_addr(P - 1, `EUF_TA_SCHED + 8'd4), 32'((first_entry + 1) % 16),
                        "SCHED while pending");
    u_apb.write_refused(`EUF_RA_CMD, 32'h1 << `EUF_CMD_COMMIT_BIT, "second commit");
    u_apb.write_refused(`EUF_RA_CMD, (32'h1 << `EUF_CMD_COMMIT_BIT) | (32'h1 << `EUF_CMD_HALT_BIT),
                        "commit and halt while pending");
    u_apb.read_expect(`EUF_RA_CTRL, ctrl, "CTRL after the refused write");
    u_apb.read_expect(`EUF_RA_STS_LO, next.start_ts[31:0], "START_TS_LO after the refused write");
    u_apb.read_expect(`EUF_RA_DRAIN, 96, "DRAIN after the refused write");
    u_apb.read_expect(`EUF_RA_LTO, 65535, "LTO after the refused write");
    u_apb.read_sched(P - 1, 1, 1'b0, entry);
    check(entry == first_entry,
          $sformatf("SCHED entry 1 of tile %0d reads %0d after the refused write, was %0d", P - 1,
                    entry, first_entry));
    await_commit(1'b1, 2 * FrameCycles, status);
    check(!status[`EUF_ST_HALTED_BIT], $sformatf("halted by a refused CMD write, STATUS 0x%08h",
                                                 status));

    // 4+4 from frame 1, which every port has already begun
    for (int p = 0; p < P; p++) begin
      check(feng_frames[p] >= 1,
            $sformatf("port %0d still in frame 0 at the layout change", p));
    end
    u_apb.write_ok(`EUF_RA_CTRL, ctrl | (32'h1 << `EUF_CTRL_FMT_BIT));
    u_apb.commit(1'b0, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, ctrl, "ACTIVE after the refused layout change");

    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // TEST SELECTION
  `EUF_TOP_TEST("drain_short",
                test_drain_short((arg_sources == P) ? 0 : ((arg_sources == P / 2) ? 1 : 2)))
  `EUF_TOP_TEST("apb_refusals", test_apb_refusals())
  `EUF_TOP_TEST("dead_two", test_dead_two())
  `EUF_TOP_TEST("commit_stall_small", test_commit_stall_small())
  `EUF_TOP_TEST("mode_steps_small", test_mode_steps_small())
  `EUF_TOP_TEST("stale_arrival", test_stale_arrival())
