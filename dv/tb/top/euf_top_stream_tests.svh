  // STREAM POSITION AFTER SHORT FRAMES AND DROPPED GROUPS
  // A port that has taken the last beat of group q, or has ended its frame inside q, no longer
  // expects q (interface specification, sections Notification vector and Error cases), so the
  // pointer must leave q by NEAR or PAST once no other source holds or expects it.
  localparam int StreamGroups = Channels / 16;
  localparam int StreamGroupBeats = 128;
  localparam int StreamGroupCycles = 136;  // one group at 16 beats in every 17 cycles
  localparam int StreamHold = 2000;  // cycles the pointer is watched after it settles

  // Handshakes with tlast, per port
  longint stream_tlast_at[P];
  int     stream_tlasts[P];

  always @(posedge clk) begin : stream_tlast_watch
    if (rst_n !== 1'b1) begin
      for (int p = 0; p < P; p++) begin
        stream_tlast_at[p] = -1;
        stream_tlasts[p] = 0;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        if (s_axis_tvalid[p] === 1'b1 && s_axis_tready[p] === 1'b1
            && s_axis_tlast[p] === 1'b1) begin
          stream_tlast_at[p] = cycle;
          stream_tlasts[p]++;
        end
      end
    end
  end

  function automatic longint stream_last_tlast();
    longint last;
    last = -1;
    for (int p = 0; p < P; p++) if (stream_tlast_at[p] > last) last = stream_tlast_at[p];
    return last;
  endfunction

  // Barrier bits of the vector that tile 0 took in the last window, for the failure messages.
  function automatic string stream_vector();
    logic [NV-1:0] v;
    v = obs_vec_taken[0+:NV];
    return $sformatf("done %b HAVE %b WAIT %b NEAR %b PAST %b FORCE %b BUSY %b COMMIT %b NACK %b",
                     v[P-1:0], v[P+`EUF_NV_HAVE], v[P+`EUF_NV_WAIT], v[P+`EUF_NV_NEAR],
                     v[P+`EUF_NV_PAST], v[P+`EUF_NV_FORCE], v[P+`EUF_NV_BUSY],
                     v[P+`EUF_NV_COMMIT], v[P+`EUF_NV_NACK]);
  endfunction

  task automatic stream_state(output string text);
    longint unsigned ts;
    int group;
    bit [31:0] rounds, skips, status;
    read_pointer(ts, group);
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds);
    u_apb.read_ok(`EUF_RA_SKIPS, skips);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    text = $sformatf("pointer (%0h, %0d), ROUNDS %0d, SKIPS %0d, STATUS 0x%02h, vector at tile 0: %s",
                     ts, group, rounds, skips, status, stream_vector());
  endtask

  // Polls the pointer until it reads (ts, group) or the deadline passes. Returns the cycle of
  // the first read that saw it, or -1.
  task automatic stream_wait_pointer(longint unsigned ts, int group, longint deadline,
                                     string what, output longint seen_at);
    longint unsigned now_ts;
    int now_group;
    string text;
    seen_at = -1;
    do begin
      read_pointer(now_ts, now_group);
      if (now_ts == ts && now_group == group) seen_at = cycle;
    end while (seen_at < 0 && cycle < deadline);
    if (seen_at < 0) begin
      stream_state(text);
      note_fail($sformatf("%s: pointer not at (%0h, %0d) by cycle %0d; at cycle %0d %s", what, ts,
                          group, deadline, cycle, text));
    end
  endtask

  // The pointer stays at (ts, group), with ROUNDS and SKIPS unchanged, for StreamHold cycles.
  task automatic stream_check_held(longint unsigned ts, int group, string what);
    bit [31:0] rounds_a, skips_a, rounds_b, skips_b;
    longint unsigned now_ts;
    int now_group;
    string text;
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds_a);
    u_apb.read_ok(`EUF_RA_SKIPS, skips_a);
    repeat (StreamHold) @(posedge clk);
    read_pointer(now_ts, now_group);
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds_b);
    u_apb.read_ok(`EUF_RA_SKIPS, skips_b);
    if (now_ts != ts || now_group != group || rounds_a != rounds_b || skips_a != skips_b) begin
      stream_state(text);
      note_fail($sformatf("%s: %0d cycles after the pointer reached (%0h, %0d), ROUNDS %0d to %0d, SKIPS %0d to %0d; %s",
                          what, StreamHold, ts, group, rounds_a, rounds_b, skips_a, skips_b,
                          text));
    end else begin
      n_pass++;
    end
  endtask

  // Error counters of every tile against their expected values, -1 leaving one unchecked.
  localparam int StreamCounters = 8;

  task automatic stream_check_errors(int expected[P][StreamCounters], string what);
    bit [7:0] offsets[StreamCounters];
    string names[StreamCounters];
    bit [31:0] value;
    offsets = '{`EUF_TA_LATE, `EUF_TA_OVERFLOW, `EUF_TA_GAP, `EUF_TA_DUP, `EUF_TA_HDR_ERR,
                `EUF_TA_LINK_DOWN, `EUF_TA_LATE_CELL, `EUF_TA_LEN_ERR};
    names = '{"LATE", "OVERFLOW", "GAP", "DUP", "HDR_ERR", "LINK_DOWN", "LATE_CELL", "LEN_ERR"};
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < StreamCounters; k++) begin
        if (expected[t][k] < 0) continue;
        u_apb.read_tile(t, offsets[k], value);
        check(value == expected[t][k], $sformatf("%s: tile %0d %s %0d, expected %0d", what, t,
                                                 names[k], value, expected[t][k]));
      end
    end
`endif
  endtask

  localparam int StreamLate = 0;
  localparam int StreamOverflow = 1;
  localparam int StreamLinkDown = 5;
  localparam int StreamLenErr = 7;

  // SHORT FRAME, THEN SILENCE
  // Every F-engine sends the header of frame 0, the whole groups before ShortGroup and one beat
  // of ShortGroup with tlast, and then nothing, with the link timer off. The incomplete group is
  // not held and every port waits for the next header, so the pointer leaves (ts0, ShortGroup)
  // by PAST for (ts0 + 4, 0) and skips the rest of frame 0. There the ports expect the next
  // header, so WAIT holds the pointer for as long as the links are silent.
  task automatic test_stream_short();
    int short_group;
    int expected[P][StreamCounters];
    longint deadline;
    longint seen_at;
    frame_t f;
    short_group = (P == 16) ? 7 : 2;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = 40000;
    reset_dut();
    start_run(cfg, 96, 0);
    clear_plan();
    for (int p = 0; p < P; p++) begin
      f = normal_frame(StartTs, 1'b0, Channels);
      f.length_delta = (1 + StreamGroupBeats * short_group + 1) - (1 + 8 * Channels);
      plan[p].push_back(f);
    end
    predict_from_plan(cfg);
    check(euf_ref_model::predicted_rounds == short_group
          && euf_ref_model::skipped_groups == StreamGroups - short_group,
          $sformatf("model: %0d rounds and %0d skips, expected %0d and %0d",
                    euf_ref_model::predicted_rounds, euf_ref_model::skipped_groups, short_group,
                    StreamGroups - short_group));
    foreach (expected[t, k]) expected[t][k] = (k == StreamLenErr) ? 1 : 0;
    feng_go = 1'b1;
    wait (feng_done === {P{1'b1}});
    check(stream_last_tlast() >= 0, "no tlast taken");

    // The round of the last whole group starts within two windows of its last cell and takes
    // 16 slots, and the jump is decided at its close, so the pointer is in frame 1 within two
    // group times of the last tlast.
    deadline = stream_last_tlast() + 2 * StreamGroupCycles;
    stream_wait_pointer(StartTs + 4, 0, deadline, "short frame", seen_at);
    if (seen_at >= 0) begin
      $display("short frame: pointer at (%0h, 0) at most %0d cycles after the last tlast",
               StartTs + 4, seen_at - stream_last_tlast());
      stream_check_held(StartTs + 4, 0, "short frame");
    end
    u_apb.read_expect(`EUF_RA_ROUNDS, short_group, "ROUNDS after the short frame");
    u_apb.read_expect(`EUF_RA_SKIPS, StreamGroups - short_group, "SKIPS after the short frame");

    wait_traffic(500, 3000);
    check_counters(1'b1, 1'b0);
    stream_check_errors(expected, "short frame");
    check_monitors(1'b0);
  endtask

  // LAST GROUP SENT DROPPED
  // Every F-engine sends frame 0 whole and then LastGroups groups of frame 1 at full rate, with
  // the link timer off. X-engine port 3 holds tready low long enough that the staging
  // overflows, and group (ts0 + 4, LastGroups - 1), the last one sent, is dropped at every port.
  // Every port has taken its last beat and expects (ts0 + 4, LastGroups) next, so NEAR steps
  // the pointer there, where WAIT holds it.
  localparam int LastGroups = 5;
  localparam int LastStallFrom = 900;
  localparam int LastStallCycles = 5000;

  task automatic test_stream_last_drop();
    localparam int Sent = StreamGroups + LastGroups;
    longint unsigned ts1;
    longint go_cycle;
    longint last_beat;
    longint deadline;
    longint seen_at;
    int delivered;
    int with_source[P];
    int expected[P][StreamCounters];
    bit [79:0] k;
    bit [31:0] value, rounds, skips, overflow_sum;
    ts1 = StartTs + 4;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = 80000;
    reset_dut();
    start_run(cfg, 96, 0);
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    for (int p = 0; p < P; p++) begin
      plan[p][1].action = FRAME_DIE;
      plan[p][1].die_beat = 1 + StreamGroupBeats * LastGroups;
    end
    predict_from_plan(cfg);
    euf_scoreboard::loss_allowed = 1'b1;
    gen_port[3].u_xeng.mode = READY_LONG_STALL;
    gen_port[3].u_xeng.stall_start = gen_port[3].u_xeng.cycle + LastStallFrom;
    gen_port[3].u_xeng.stall_cycles = LastStallCycles;
    feng_go = 1'b1;
    go_cycle = cycle;
    wait (feng_done === {P{1'b1}});
    last_beat = -1;
    for (int p = 0; p < P; p++)
      if (feng_last_beat_cycle[p] > last_beat) last_beat = feng_last_beat_cycle[p];
    $display("last drop: streams ended at cycle %0d, %0d cycles after the start", last_beat,
             last_beat - go_cycle);

    // At most 32 groups are held when the streams end, each with one round within two group
    // times, and every other group is passed in one window.
    deadline = last_beat + 32 * 2 * StreamGroupCycles + Sent * 8;
    stream_wait_pointer(ts1, LastGroups, deadline, "last group dropped", seen_at);
    if (seen_at >= 0) begin
      $display("last drop: pointer at (%0h, %0d) at most %0d cycles after the last beat", ts1,
               LastGroups, seen_at - last_beat);
      stream_check_held(ts1, LastGroups, "last group dropped");
    end

    // Groups delivered, each with its 16 blocks and one mask
    delivered = 0;
    foreach (with_source[s]) with_source[s] = 0;
    for (int f = 0; f < 2; f++) begin
      for (int g = 0; g < ((f == 0) ? StreamGroups : LastGroups); g++) begin
        k = euf_scoreboard::group_key(StartTs + longint'(4 * f), 16 * g);
        if (!euf_scoreboard::group_mask.exists(k)) continue;
        delivered++;
        check(euf_scoreboard::group_blocks[k] == 16,
              $sformatf("group (%0h, %0d): %0d blocks, expected 16", StartTs + 4 * f, g,
                        euf_scoreboard::group_blocks[k]));
        check(euf_scoreboard::group_mask[k] == euf_scoreboard::group_mask_any[k],
              $sformatf("group (%0h, %0d): blocks with masks %04h and %04h", StartTs + 4 * f, g,
                        euf_scoreboard::group_mask[k], euf_scoreboard::group_mask_any[k]));
        for (int s = 0; s < P; s++) with_source[s] += euf_scoreboard::group_mask[k][s] ? 1 : 0;
      end
    end
    k = euf_scoreboard::group_key(ts1, 16 * (LastGroups - 1));
    check(!euf_scoreboard::group_mask.exists(k),
          $sformatf("stimulus: group (%0h, %0d) was delivered, the case needs it dropped at every port",
                    ts1, LastGroups - 1));
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds);
    u_apb.read_ok(`EUF_RA_SKIPS, skips);
    $display("last drop: %0d of %0d groups delivered, ROUNDS %0d, SKIPS %0d", delivered, Sent,
             rounds, skips);
    check(rounds == delivered, $sformatf("ROUNDS %0d, %0d groups delivered", rounds, delivered));
    check(skips == Sent - delivered,
          $sformatf("SKIPS %0d, expected %0d (%0d groups sent, %0d delivered)", skips,
                    Sent - delivered, Sent, delivered));

    // Every group a source sent is in a block under its mask bit or counted once as dropped.
    overflow_sum = 0;
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      bit [31:0] late, overflow;
      u_apb.read_tile(t, `EUF_TA_LATE, late);
      u_apb.read_tile(t, `EUF_TA_OVERFLOW, overflow);
      overflow_sum += overflow;
      check(with_source[t] + int'(overflow) + int'(late) == Sent,
            $sformatf("source %0d: %0d groups delivered, OVERFLOW %0d, LATE %0d, %0d sent", t,
                      with_source[t], overflow, late, Sent));
      u_apb.read_tile(t, `EUF_TA_CELLS_SENT, value);
      check(value == 16 * with_source[t],
            $sformatf("tile %0d CELLS_SENT %0d, expected %0d", t, value, 16 * with_source[t]));
    end
    $display("last drop: OVERFLOW %0d over all ports", overflow_sum);
    check(overflow_sum > 0, "stimulus: the staging never overflowed");
`endif
    // The pointer never passes a group before every port has it or has gone past it, so
    // nothing is late.
    foreach (expected[t, c]) expected[t][c] = (c == StreamOverflow) ? -1 : 0;
    stream_check_errors(expected, "last group dropped");
    check_monitors(1'b0);
  endtask

  // SHORT FRAMES INTO A COMMIT THAT DROPS SOURCES
  // The fabric runs at S = P, and software commits S = P/2 from START_TS = A + T while frame A
  // streams. Every port ends frame A with a short frame (tlast inside group CommitShort(p), 2 to
  // 9) and goes on at once with CommitGroups groups of frame A + T. Ports P/2 to P - 1 are no
  // sources for A + T, so their frames are dropped without an event, but they have ended frame
  // A and no longer expect any group of it. Once the last whole group of frame A has had its
  // round the pointer jumps to (A + T, 0), the commit applies there, and the remaining sources
  // lose nothing.
  localparam int CommitGroups = 44;

  function automatic int commit_short(int port);
    return 2 + (port * 5) % 8;
  endfunction

  // Beats of group commit_short(port) sent before the frame ends, never the whole group
  function automatic int commit_short_beats(int port);
    return 1 + (port * 37) % (StreamGroupBeats - 1);
  endfunction

  task automatic test_stream_commit(int lto);
    euf_ref_model::cfg_t next;
    longint unsigned ts_next;
    int expected[P][StreamCounters];
    int skips_a;
    int last_short;
    longint deadline;
    longint applied_at;
    longint commit_at;
    longint unsigned now_ts;
    int now_group;
    bit [31:0] status;
    string text;
    frame_t f;
    ts_next = StartTs + 4;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    next = make_cfg(1'b0, 1, 0, Channels, ts_next);
    watchdog_limit = 60000;
    reset_dut();
    start_run(cfg, 96, lto);
    clear_plan();
    last_short = 0;
    for (int p = 0; p < P; p++) begin
      f = normal_frame(StartTs, 1'b0, Channels);
      f.length_delta = (1 + StreamGroupBeats * commit_short(p) + commit_short_beats(p))
          - (1 + 8 * Channels);
      plan[p].push_back(f);
      f = normal_frame(ts_next, 1'b0, Channels);
      f.action = FRAME_DIE;
      f.die_beat = 1 + StreamGroupBeats * CommitGroups;
      plan[p].push_back(f);
      if (commit_short(p) > last_short) last_short = commit_short(p);
    end

    // Frame A by the first configuration, frame A + T by the second. The walk of the second
    // would skip the groups after the last one sent, where the streams stop, so the skips of
    // frame A alone are expected.
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict(cfg, ts_next);
    skips_a = euf_ref_model::skipped_groups;
    euf_ref_model::predict(next);
    $display("model: %0d blocks predicted, %0d rounds, %0d groups of frame A skipped",
             euf_ref_model::predicted_blocks, euf_ref_model::predicted_rounds, skips_a);
    check(skips_a == StreamGroups - last_short,
          $sformatf("model: %0d skips in frame A, expected %0d", skips_a,
                    StreamGroups - last_short));
    check(euf_ref_model::predicted_rounds == last_short + CommitGroups,
          $sformatf("model: %0d rounds, expected %0d", euf_ref_model::predicted_rounds,
                    last_short + CommitGroups));
    foreach (expected[t, k]) expected[t][k] = (k == StreamLenErr) ? 1 : 0;

    // Shadow configuration first, then the commit in the first group of frame A
    u_apb.configure(1'b1, next.fmt, euf_ref_model::scode(next), euf_ref_model::ecode(next),
                    next.channels, next.start_ts, 96, lto);
    feng_go = 1'b1;
    repeat (16) @(posedge clk);
    u_apb.write_ok(`EUF_RA_CMD, 32'h1 << `EUF_CMD_COMMIT_BIT);
    commit_at = cycle;
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_PENDING_BIT], $sformatf("STATUS 0x%02h after the commit", status));
    for (int p = 0; p < P; p++)
      check(stream_tlasts[p] == 0, $sformatf("port %0d ended frame A before the commit", p));

    // The commit waits for the pointer to reach (A + T, 0). The round of the last whole group
    // of frame A, with its start and close windows, the frame jump and the activation at the
    // next boundary take less than three group times after the last tlast of frame A.
    wait (stream_tlasts.sum() == P);
    deadline = stream_last_tlast() + 3 * StreamGroupCycles;
    applied_at = -1;
    do begin
      u_apb.read_ok(`EUF_RA_STATUS, status);
      if (!status[`EUF_ST_PENDING_BIT]) applied_at = cycle;
    end while (applied_at < 0 && cycle < deadline);
    if (applied_at < 0) begin
      stream_state(text);
      note_fail($sformatf("commit still pending at cycle %0d, %0d cycles after the last tlast of frame A (bound %0d); %s",
                          cycle, cycle - stream_last_tlast(), 3 * StreamGroupCycles, text));
    end else begin
      $display("commit applied at most %0d cycles after the last tlast of frame A, %0d after the commit",
               applied_at - stream_last_tlast(), applied_at - commit_at);
      check(status[`EUF_ST_APPLIED_BIT] && !status[`EUF_ST_REFUSED_BIT],
            $sformatf("commit not applied, STATUS 0x%02h", status));
      u_apb.read_expect(`EUF_RA_ACTIVE, cfg_ctrl(next, 1'b1), "ACTIVE after the commit");
      read_pointer(now_ts, now_group);
      check(now_ts == ts_next, $sformatf("pointer (%0h, %0d) after the commit, expected frame %0h",
                                         now_ts, now_group, ts_next));
      u_apb.read_expect(`EUF_RA_SKIPS, skips_a, "SKIPS after the commit");
      // Every port still streams here, so none is down.
      for (int t = 0; t < P; t++) begin
        bit [31:0] value;
`ifndef EUF_TB_IDEAL
        u_apb.read_tile(t, `EUF_TA_LINK_DOWN, value);
        check(value == 0, $sformatf("tile %0d LINK_DOWN %0d after the commit", t, value));
`endif
      end
    end

    // The remaining sources end at group CommitGroups of A + T, where they wait or are down.
    wait_traffic(500, 3000);
    stream_wait_pointer(ts_next, CommitGroups, cycle + 2 * StreamGroupCycles, "end of A + T",
                        applied_at);
    if (applied_at >= 0) stream_check_held(ts_next, CommitGroups, "end of A + T");
    check_counters(1'b0, 1'b0);
    u_apb.read_expect(`EUF_RA_SKIPS, skips_a, "SKIPS at the end");
    // With the timer on, the remaining sources go down after their last beat. The dropped ports
    // are no sources then, and their link state is not part of the case.
    if (lto != 0)
      for (int p = 0; p < P; p++) expected[p][StreamLinkDown] = (p < P / 2) ? 1 : -1;
    stream_check_errors(expected, "short frames into the commit");
    check_monitors(1'b0);
  endtask

  // LOAD BEHIND STREAMS THAT WENT DOWN
  // Frame A is committed on the idle fabric, which is then halted. Every F-engine sends the
  // header of A, groups 0 and 1 and NackTailBeats beats of group 2 with tlast, and stays silent
  // until every port has gone down. A commit to START_TS = A - kT then finds no stream at any
  // port, so the nack window has nothing to refuse it for: it is applied, the pointer is loaded
  // with (START_TS, 0) and the halt is cleared. Frame START_TS, sent next by every F-engine, is
  // delivered whole. Each k from 1 to NackBackMax runs after a reset of its own, and k = 1 is
  // the control, which holds even with the streams kept. A last case commits A - 2T while the
  // ports are still up, which the nack window must refuse without a change.
  localparam int NackLinkTimeout = 300;
  localparam int NackSilence = NackLinkTimeout + 150;  // from the last beat to the commit
  localparam int NackKeptSilence = 100;  // the same, with every stream kept
  localparam int NackWholeGroups = 2;
  localparam int NackTailBeats = 40;
  localparam int NackBackMax = 4;
  localparam bit [31:0] NackIrqMask = (32'h1 << `EUF_IRQ_APPLIED) | (32'h1 << `EUF_IRQ_REFUSED);

  // Link-down events per port against its last beat taken
  bit     nack_watch = 1'b0;
  longint nack_last_beat[P];
  longint nack_down_at[P][$];

`ifndef EUF_TB_IDEAL
  logic [P-1:0] nack_link_down;

  for (genvar t = 0; t < P; t++) begin : gen_nack_obs
    assign nack_link_down[t] = u_dut.gen_tile[t].u_tile.u_ing.ev_link_down;
  end
`endif

  always @(posedge clk) begin : nack_link_watch
    if (rst_n !== 1'b1 || !nack_watch) begin
      for (int p = 0; p < P; p++) begin
        nack_last_beat[p] = -1;
        nack_down_at[p].delete();
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        if (s_axis_tvalid[p] === 1'b1 && s_axis_tready[p] === 1'b1) nack_last_beat[p] = cycle;
`ifndef EUF_TB_IDEAL
        if (nack_link_down[p] === 1'b1) nack_down_at[p].push_back(cycle);
`endif
      end
    end
  end

  // Every port down exactly `downs` times so far, the last time link timeout + 2 cycles after
  // its last beat.
  task automatic nack_check_downs(int downs, string what);
`ifndef EUF_TB_IDEAL
    for (int p = 0; p < P; p++) begin
      if (nack_down_at[p].size() != downs) begin
        note_fail($sformatf("%s: port %0d went down %0d times, expected %0d", what, p,
                            nack_down_at[p].size(), downs));
      end else if (downs > 0) begin
        check(nack_down_at[p][downs-1] - nack_last_beat[p] == NackLinkTimeout + 2,
              $sformatf("%s: port %0d down %0d cycles after its last beat, expected %0d", what,
                        p, nack_down_at[p][downs-1] - nack_last_beat[p], NackLinkTimeout + 2));
      end else begin
        n_pass++;
      end
    end
`endif
  endtask

  task automatic nack_after_down_case(bit fmt, int back, bit kept);
    euf_ref_model::cfg_t next;
    longint unsigned ts_a;
    longint unsigned ts_start;
    longint unsigned ts;
    longint last_beat;
    longint deadline;
    longint applied_at;
    int group;
    int downs;
    int expected[P][StreamCounters];
    int blocks_before;
    int bad_before;
    bit refused_if_kept;
    bit expect_refused;
    bit [31:0] status;
    bit [31:0] value;
    string label;
    frame_t f;
    ts_a = StartTs;
    ts_start = ts_a - longint'(back * tsamples(fmt));
    label = $sformatf("%s START_TS = A - %0dT%s", fmt ? "4+4" : "8+8", back,
                      kept ? ", streams kept" : "");
    next = make_cfg(fmt, 0, 0, Channels, ts_start);
    downs = kept ? 0 : 1;
    reset_dut();
    nack_watch = 1'b1;

    // Frame A committed on the idle fabric, then the halt. The F-engines start at once, so that
    // no port goes down before its first header.
    u_apb.configure(1'b1, fmt, 0, 0, Channels, ts_a, 96, NackLinkTimeout);
    u_apb.commit(1'b1, status);
    gap_halt();
    clear_plan();
    for (int p = 0; p < P; p++) begin
      f = normal_frame(ts_a, fmt, Channels);
      f.length_delta = (1 + StreamGroupBeats * NackWholeGroups + NackTailBeats) - (1 + 8 * Channels);
      plan[p].push_back(f);
      port_start_delay[p] = 3 * p;
    end
    feng_go = 1'b1;
    read_pointer(ts, group);
    check(ts == ts_a && group == 0,
          $sformatf("%s: pointer (%0h, %0d) after the first commit, expected (%0h, 0)", label, ts,
                    group, ts_a));
    gap_stop_engines();

    // Silence, past the link timeout at every port unless the streams are kept
    last_beat = -1;
    for (int p = 0; p < P; p++) if (nack_last_beat[p] > last_beat) last_beat = nack_last_beat[p];
    wait_until(last_beat + (kept ? NackKeptSilence : NackSilence));
    nack_check_downs(downs, {label, ", silence"});
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_HALTED_BIT] && !status[`EUF_ST_RUNNING_BIT],
          $sformatf("%s: STATUS 0x%02h before the load, expected halted", label, status));
    read_pointer(ts, group);
    check(ts == ts_a && group == 0,
          $sformatf("%s: pointer (%0h, %0d) before the load, expected (%0h, 0)", label, ts, group,
                    ts_a));
    u_apb.read_expect(`EUF_RA_ROUNDS, 0, {label, ": ROUNDS before the load"});
    u_apb.read_expect(`EUF_RA_SKIPS, 0, {label, ": SKIPS before the load"});
    if (!kept) begin
      foreach (expected[t, k])
        expected[t][k] = (k == StreamLinkDown || k == StreamLenErr) ? 1 : 0;
      stream_check_errors(expected, {label, ", before the load"});
    end

    // Model: the ports took header A and, after a long enough silence, went down. Only a port
    // with its stream kept refuses a load more than one frame back.
    euf_ref_model::clear();
    for (int p = 0; p < P; p++) euf_ref_model::stream_header(p, ts_a, fmt);
    refused_if_kept = euf_ref_model::idle_commit_refused(P, ts_start);
    check(refused_if_kept == (back > 1),
          $sformatf("%s: model refuses the load with the streams kept: %0d", label,
                    refused_if_kept));
    for (int p = 0; p < P; p++)
      euf_ref_model::stream_silence(p, cycle - nack_last_beat[p], NackLinkTimeout);
    expect_refused = euf_ref_model::idle_commit_refused(P, ts_start);
    euf_ref_model::clear();

    // Frame START_TS on every port, predicted before the commit
    clear_plan();
    if (!expect_refused) begin
      plan_streams(P, ts_start, 1, fmt, Channels);
      euf_ref_model::hold_from_plan(P);
      euf_ref_model::predict(next);
      check(euf_ref_model::predicted_rounds == StreamGroups && euf_ref_model::skipped_groups == 0,
            $sformatf("%s: model predicts %0d rounds and %0d skips", label,
                      euf_ref_model::predicted_rounds, euf_ref_model::skipped_groups));
    end

    // Commit to START_TS, CTRL, DRAIN and LTO unchanged
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'h3FF);
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, NackIrqMask);
    u_apb.write_ok(`EUF_RA_STS_LO, ts_start[31:0]);
    u_apb.write_ok(`EUF_RA_STS_HI, ts_start[63:32]);
    u_apb.request_commit();
    deadline = cycle + 2000;
    do u_apb.read_ok(`EUF_RA_STATUS, status);
    while (status[`EUF_ST_PENDING_BIT] && cycle < deadline);
    applied_at = cycle;
    if (!status[`EUF_ST_PENDING_BIT] && status[`EUF_ST_APPLIED_BIT]) feng_go = 1'b1;
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    if (status[`EUF_ST_PENDING_BIT] || status[`EUF_ST_APPLIED_BIT] == expect_refused
        || status[`EUF_ST_REFUSED_BIT] != expect_refused) begin
      note_fail($sformatf("%s: commit %s, STATUS 0x%02h, IRQ_STATUS 0x%03h, expected %s",
                          label, status[`EUF_ST_PENDING_BIT] ? "still pending" :
                          (status[`EUF_ST_REFUSED_BIT] ? "refused" : "applied"), status, value,
                          expect_refused ? "refused" : "applied"));
    end else begin
      n_pass++;
    end

    // A refused load changes nothing
    if (expect_refused) begin
      if (feng_go) begin
        note_fail($sformatf("%s: frame START_TS sent after a load the model refuses", label));
        feng_go = 1'b0;
        return;
      end
      read_pointer(ts, group);
      check(ts == ts_a && group == 0,
            $sformatf("%s: pointer (%0h, %0d) after the refused load, expected (%0h, 0)", label,
                      ts, group, ts_a));
      check(status[`EUF_ST_HALTED_BIT] && !status[`EUF_ST_RUNNING_BIT],
            $sformatf("%s: STATUS 0x%02h after the refused load, expected halted", label,
                      status));
      check(value == (32'h1 << `EUF_IRQ_REFUSED) && irq === 1'b1,
            $sformatf("%s: IRQ_STATUS 0x%03h, irq %b after the refused load, expected REFUSED alone and irq high",
                      label, value, irq));
      nack_check_downs(0, {label, ", refused"});
      $display("%s: refused, pointer (%0h, %0d), STATUS 0x%02h", label, ts, group, status);
      return;
    end
    if (!feng_go) begin
      note_fail($sformatf("%s: frame START_TS not sent, the load was not applied", label));
      euf_ref_model::clear();
      return;
    end
    read_pointer(ts, group);
    check(ts == ts_start && group == 0,
          $sformatf("%s: pointer (%0h, %0d) after the load, expected (%0h, 0)", label, ts, group,
                    ts_start));
    check(status[`EUF_ST_RUNNING_BIT] && !status[`EUF_ST_HALTED_BIT],
          $sformatf("%s: STATUS 0x%02h after the load, expected running", label, status));
    check(value == (32'h1 << `EUF_IRQ_APPLIED) && irq === 1'b1,
          $sformatf("%s: IRQ_STATUS 0x%03h, irq %b after the load, expected APPLIED alone and irq high",
                    label, value, irq));
    u_apb.read_expect(`EUF_RA_ACTIVE, cfg_ctrl(next, 1'b1), {label, ": ACTIVE after the load"});

    // Frame START_TS whole, then every port down a second time
    blocks_before = euf_scoreboard::blocks_ok.sum();
    bad_before = euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum();
    wait_traffic(NackLinkTimeout + 200, 3000);
    check(euf_scoreboard::pending(P) == 0,
          $sformatf("%s: %0d blocks of frame START_TS missing", label, euf_scoreboard::pending(P)));
    check(euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum() == bad_before,
          $sformatf("%s: %0d blocks mismatched or unexpected", label,
                    euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum()
                    - bad_before));
    check_counters(1'b1, 1'b0);
    foreach (expected[t, k])
      expected[t][k] = (k == StreamLinkDown) ? 2 : ((k == StreamLenErr) ? 1 : 0);
    stream_check_errors(expected, {label, ", after frame START_TS"});
    nack_check_downs(2, {label, ", after frame START_TS"});
    $display("%s: applied, frame START_TS began %0d cycles after the STATUS read, %0d blocks matched, %0d rounds, no skip",
             label, feng_header_cycle[0][0] - applied_at,
             euf_scoreboard::blocks_ok.sum() - blocks_before, euf_ref_model::predicted_rounds);
    euf_ref_model::clear();
  endtask

  task automatic test_nack_after_down(bit fmt);
    if (P != 16 && P != 4) $fatal(1, "test %s runs on the 4x4 or the 2x2 array", test_name);
    watchdog_limit = longint'(NackBackMax + 1) * 40000;
    for (int back = 1; back <= NackBackMax; back++) nack_after_down_case(fmt, back, 1'b0);
    nack_after_down_case(fmt, 2, 1'b1);
    check_monitors(1'b0);
  endtask

  // LAYOUT TERM AT THE LAST STREAM POSITION
  // A commit that changes the data layout is refused when a port's last stream position is at
  // or past START_TS. The position is the timestamp of the last header that started, continued
  // or resynchronised the stream, and a down port keeps it. Three cases, each after a reset of
  // its own, with every outcome from the model's nack window.
  //
  // The COMMIT bit is loaded at the next phase 0, the commit and nack windows take a slot each,
  // and on a halted fabric the activation takes the next window, so the outcome is decided
  // within four slots of the CMD write. Four more are allowed for the register stages between
  // the control block and tile 0, which the specification does not count.
  localparam int LayoutDecision = 64;
  localparam int LayoutPoll = 2000;  // STATUS polls stop here
  localparam int LayoutHdrErr = 4;  // HDR_ERR in the counter list of stream_check_errors
  localparam int LayoutAhead = 4;  // frames from F0 to the header outside the window
  localparam bit [31:0] LayoutLateIrq = 32'h1 << `EUF_IRQ_LATE;
  localparam bit [31:0] LayoutDownIrq = 32'h1 << `EUF_IRQ_LINK_DOWN;
  localparam bit [31:0] LayoutAppliedIrq = 32'h1 << `EUF_IRQ_APPLIED;

  task automatic layout_check_pointer(longint unsigned ts, int group, string what);
    longint unsigned now_ts;
    int now_group;
    read_pointer(now_ts, now_group);
    check(now_ts == ts && now_group == group,
          $sformatf("%s: pointer (%0h, %0d), expected (%0h, %0d)", what, now_ts, now_group, ts,
                    group));
  endtask

  // Commit request for START_TS with the shadow CTRL as it stands, IRQ_STATUS cleared first
  task automatic layout_request(longint unsigned start_ts, output longint cmd_at);
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'h3FF);
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, NackIrqMask);
    u_apb.write_ok(`EUF_RA_STS_LO, start_ts[31:0]);
    u_apb.write_ok(`EUF_RA_STS_HI, start_ts[63:32]);
    u_apb.request_commit();
    cmd_at = cycle;
  endtask

  // STATUS until the commit is no longer pending or the deadline passes, then IRQ_STATUS. An
  // applied commit starts the F-engines at once when `go` is set.
  task automatic layout_poll(longint cmd_at, longint deadline, bit go, output bit [31:0] status,
                             output bit [31:0] irq_status, output longint took);
    do u_apb.read_ok(`EUF_RA_STATUS, status);
    while (status[`EUF_ST_PENDING_BIT] && cycle < deadline);
    took = cycle - cmd_at;
    if (go && !status[`EUF_ST_PENDING_BIT] && status[`EUF_ST_APPLIED_BIT]) feng_go = 1'b1;
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, irq_status);
  endtask

  // STATUS, IRQ_STATUS and irq of a decided commit, then ACTIVE. Causes in `other` may be set
  // besides the commit's own.
  task automatic layout_check_commit(string what, bit refused, bit halted, bit [31:0] status,
                                     bit [31:0] irq_status, bit [31:0] other,
                                     euf_ref_model::cfg_t active);
    bit [4:0] expect_status;
    bit [31:0] expect_irq;
    expect_status = (5'h1 << (refused ? `EUF_ST_REFUSED_BIT : `EUF_ST_APPLIED_BIT))
        | (5'h1 << (halted ? `EUF_ST_HALTED_BIT : `EUF_ST_RUNNING_BIT));
    expect_irq = 32'h1 << (refused ? `EUF_IRQ_REFUSED : `EUF_IRQ_APPLIED);
    check(status[4:0] == expect_status,
          $sformatf("%s: STATUS 0x%02h, expected 0x%02h (%s, %s)", what, status, expect_status,
                    refused ? "refused" : "applied", halted ? "halted" : "running"));
    check((irq_status & ~other) == expect_irq && irq === 1'b1,
          $sformatf("%s: IRQ_STATUS 0x%03h, irq %b, expected 0x%03h%s and irq high", what,
                    irq_status, irq, expect_irq,
                    (other != 0) ? $sformatf(" besides 0x%03h", other) : ""));
    u_apb.read_expect(`EUF_RA_ACTIVE, cfg_ctrl(active, 1'b1), {what, ": ACTIVE"});
  endtask

  // Frame A committed on the idle fabric and halted. Every F-engine sends the header of A,
  // groups 0 and 1 and NackTailBeats beats of group 2 with tlast, and is silent until its port
  // is down. The model holds the header of A at every port, then the silence.
  task automatic layout_down_at_a(bit fmt, string label);
    int expected[P][StreamCounters];
    longint last_beat;
    bit [31:0] status;
    frame_t f;
    reset_dut();
    nack_watch = 1'b1;
    u_apb.configure(1'b1, fmt, 0, 0, Channels, StartTs, 96, NackLinkTimeout);
    u_apb.commit(1'b1, status);
    gap_halt();
    clear_plan();
    for (int p = 0; p < P; p++) begin
      f = normal_frame(StartTs, fmt, Channels);
      f.length_delta = (1 + StreamGroupBeats * NackWholeGroups + NackTailBeats) - (1 + 8 * Channels);
      plan[p].push_back(f);
      port_start_delay[p] = 3 * p;
    end
    feng_go = 1'b1;
    layout_check_pointer(StartTs, 0, {label, ", first commit"});
    gap_stop_engines();

    last_beat = -1;
    for (int p = 0; p < P; p++) if (nack_last_beat[p] > last_beat) last_beat = nack_last_beat[p];
    wait_until(last_beat + NackSilence);
    nack_check_downs(1, {label, ", silence"});
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_HALTED_BIT] && !status[`EUF_ST_RUNNING_BIT],
          $sformatf("%s: STATUS 0x%02h with the ports down, expected halted", label, status));
    layout_check_pointer(StartTs, 0, {label, ", ports down"});
    u_apb.read_expect(`EUF_RA_ROUNDS, 0, {label, ": ROUNDS with the ports down"});
    u_apb.read_expect(`EUF_RA_SKIPS, 0, {label, ": SKIPS with the ports down"});
    foreach (expected[t, k])
      expected[t][k] = (k == StreamLinkDown || k == StreamLenErr) ? 1 : 0;
    stream_check_errors(expected, {label, ", ports down"});

    euf_ref_model::clear();
    for (int p = 0; p < P; p++) begin
      euf_ref_model::stream_header(p, StartTs, fmt);
      euf_ref_model::stream_silence(p, cycle - nack_last_beat[p], NackLinkTimeout);
    end
  endtask

  // CASE 1, A DOWN PORT KEEPS ITS POSITION
  // The change from A is refused by the layout term alone, since no port has a stream for the
  // idle term. From A + T it is a forward load by less than 4,096 timestamps, so the staging
  // keeps groups (A, 0) and (A, 1) of every port. The loaded pointer has passed them, so each is
  // freed once as stale and counted LATE, by the scrub or by the arrival of group 0 or 1 of
  // A + T into its slot. Frame A + T itself loses nothing.
  task automatic layout_case_down(bit fmt);
    euf_ref_model::cfg_t active;
    euf_ref_model::cfg_t next;
    longint unsigned ts_ahead;
    longint cmd_at;
    longint took;
    int expected[P][StreamCounters];
    int blocks_before;
    int bad_before;
    bit [31:0] status;
    bit [31:0] irq_status;
    string label;
    label = $sformatf("%s case 1, ports down at A", fmt ? "4+4" : "8+8");
    active = make_cfg(fmt, 0, 0, Channels, StartTs);
    next = make_cfg(fmt, 0, 0, 2 * Channels, StartTs);
    ts_ahead = StartTs + longint'(tsamples(fmt));
    layout_down_at_a(fmt, label);

    check(euf_ref_model::layout_refusers(P, StartTs) == MaxPorts'((32'h1 << P) - 1)
          && !euf_ref_model::idle_commit_refused(P, StartTs)
          && euf_ref_model::commit_refused(P, active, next, 1'b1),
          $sformatf("%s: model, the change from A is not refused by the layout term alone",
                    label));

    // Change from A
    u_apb.write_ok(`EUF_RA_CTRL, cfg_ctrl(next, 1'b1));
    layout_request(StartTs, cmd_at);
    layout_poll(cmd_at, cmd_at + LayoutPoll, 1'b0, status, irq_status, took);
    check(took <= LayoutDecision,
          $sformatf("%s: change from A decided %0d cycles after the CMD write, bound %0d", label,
                    took, LayoutDecision));
    layout_check_commit({label, ", change from A"}, 1'b1, 1'b1, status, irq_status, '0, active);
    layout_check_pointer(StartTs, 0, {label, ", change from A"});
    u_apb.read_expect(`EUF_RA_ROUNDS, 0, {label, ": ROUNDS after the change from A"});
    u_apb.read_expect(`EUF_RA_SKIPS, 0, {label, ": SKIPS after the change from A"});
    u_apb.read_expect(`EUF_RA_CTRL, cfg_ctrl(next, 1'b1), {label, ": shadow CTRL kept"});
    nack_check_downs(1, {label, ", change from A"});
    $display("%s: change from A refused, decided %0d cycles after the CMD write", label, took);
    if (status[`EUF_ST_PENDING_BIT] || !status[`EUF_ST_REFUSED_BIT]) begin
      note_fail($sformatf("%s: the change from A was not refused, case abandoned", label));
      return;
    end

    // Model: the stale groups of A, then frame A + T in the new layout
    next.start_ts = ts_ahead;
    check(!euf_ref_model::commit_refused(P, active, next, 1'b1),
          $sformatf("%s: model refuses the change from A + T", label));
    euf_ref_model::hold_from_plan(P);
    clear_plan();
    plan_streams(P, ts_ahead, 1, next.fmt, next.channels);
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::pointer_load(StartTs, 0, ts_ahead);
    euf_ref_model::predict(active, ts_ahead);
    euf_ref_model::predict(next);
    check(euf_ref_model::predicted_rounds == next.channels / 16
          && euf_ref_model::skipped_groups == 0,
          $sformatf("%s: model predicts %0d rounds and %0d skips", label,
                    euf_ref_model::predicted_rounds, euf_ref_model::skipped_groups));
    for (int p = 0; p < P; p++)
      check(euf_ref_model::lost_groups[p] == NackWholeGroups,
            $sformatf("%s: model loses %0d groups of A at port %0d, expected %0d", label,
                      euf_ref_model::lost_groups[p], p, NackWholeGroups));

    // Change from A + T
    layout_request(ts_ahead, cmd_at);
    layout_poll(cmd_at, cmd_at + LayoutPoll, 1'b1, status, irq_status, took);
    check(took <= LayoutDecision,
          $sformatf("%s: change from A + T decided %0d cycles after the CMD write, bound %0d",
                    label, took, LayoutDecision));
    layout_check_commit({label, ", change from A + T"}, 1'b0, 1'b0, status, irq_status,
                        LayoutLateIrq, next);
    if (!feng_go) begin
      note_fail($sformatf("%s: frame A + T not sent, the change was not applied", label));
      euf_ref_model::clear();
      return;
    end
    layout_check_pointer(ts_ahead, 0, {label, ", change from A + T"});

    // Frame A + T whole, then every port down a second time
    blocks_before = euf_scoreboard::blocks_ok.sum();
    bad_before = euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum();
    wait_traffic(NackLinkTimeout + 200, 3000);
    check(euf_scoreboard::pending(P) == 0,
          $sformatf("%s: %0d blocks of frame A + T missing", label, euf_scoreboard::pending(P)));
    check(euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum() == bad_before,
          $sformatf("%s: %0d blocks mismatched or unexpected", label,
                    euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum()
                    - bad_before));
    check_counters(1'b1, 1'b0);
    foreach (expected[t, k]) begin
      case (k)
        StreamLate: expected[t][k] = euf_ref_model::lost_groups[t];
        StreamLinkDown: expected[t][k] = 2;
        StreamLenErr: expected[t][k] = 1;
        default: expected[t][k] = 0;
      endcase
    end
    stream_check_errors(expected, {label, ", after frame A + T"});
    nack_check_downs(2, {label, ", after frame A + T"});
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, LayoutAppliedIrq | LayoutLateIrq | LayoutDownIrq,
                      {label, ": IRQ_STATUS after frame A + T"});
    $display("%s: change from A + T applied %0d cycles after the CMD write, %0d blocks matched, %0d rounds, no skip",
             label, took, euf_scoreboard::blocks_ok.sum() - blocks_before,
             euf_ref_model::predicted_rounds);
    euf_ref_model::clear();
  endtask

  // CASE 2, A STREAM RESTARTED BEHIND AFTER A LOAD THAT EMPTIED THE STAGING
  // The load to A - 2T changes no layout and finds no stream, so it is applied, and as a
  // backward load it empties the staging without an event. Every port restarts there and sends
  // A - 2T, A - T and then A in the new format, back to back. The format change from A is
  // committed once every port has taken the header of A - T, so the ports stand at A - T in the
  // nack window, behind START_TS, although they had reached A before the restart. It is armed
  // long before the header of A arrives, and it is applied at the boundary where the pointer
  // reaches (A, 0). The round of (A - T, G - 1) starts within two windows of its last cell and
  // takes 16 slots, and the activation comes at its close, within three group times of the
  // last tlast of frame A - T.
  task automatic layout_case_restart(bit fmt);
    euf_ref_model::cfg_t active;
    euf_ref_model::cfg_t back;
    euf_ref_model::cfg_t next;
    longint unsigned ts_back;
    longint unsigned now_ts;
    longint cmd_at;
    longint took;
    longint last_tlast;
    int now_group;
    int expected[P][StreamCounters];
    int blocks_before;
    int bad_before;
    bit [31:0] status;
    bit [31:0] irq_status;
    string label;
    label = $sformatf("%s case 2, restart behind A", fmt ? "4+4" : "8+8");
    ts_back = StartTs - longint'(2 * tsamples(fmt));
    active = make_cfg(fmt, 0, 0, Channels, StartTs);
    back = make_cfg(fmt, 0, 0, Channels, ts_back);
    next = make_cfg(!fmt, 0, 0, Channels, StartTs);
    layout_down_at_a(fmt, label);
    check(!euf_ref_model::commit_refused(P, active, back, 1'b1),
          $sformatf("%s: model refuses the load to A - 2T", label));

    // Frames A - 2T and A - T in the old format and A in the new one, predicted before the load
    clear_plan();
    plan_streams(P, ts_back, 2, fmt, Channels);
    for (int p = 0; p < P; p++) plan[p].push_back(normal_frame(StartTs, next.fmt, Channels));
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict(back, StartTs);
    euf_ref_model::predict(next);
    check(euf_ref_model::predicted_rounds == 3 * StreamGroups
          && euf_ref_model::skipped_groups == 0,
          $sformatf("%s: model predicts %0d rounds and %0d skips", label,
                    euf_ref_model::predicted_rounds, euf_ref_model::skipped_groups));

    // Load to A - 2T, CTRL unchanged
    blocks_before = euf_scoreboard::blocks_ok.sum();
    bad_before = euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum();
    layout_request(ts_back, cmd_at);
    layout_poll(cmd_at, cmd_at + LayoutPoll, 1'b1, status, irq_status, took);
    check(took <= LayoutDecision,
          $sformatf("%s: load to A - 2T decided %0d cycles after the CMD write, bound %0d",
                    label, took, LayoutDecision));
    layout_check_commit({label, ", load to A - 2T"}, 1'b0, 1'b0, status, irq_status, '0, back);
    if (!feng_go) begin
      note_fail($sformatf("%s: frames not sent, the load to A - 2T was not applied", label));
      euf_ref_model::clear();
      return;
    end
    layout_check_pointer(ts_back, 0, {label, ", load to A - 2T"});
    euf_ref_model::stream_load(StartTs, 0, ts_back);

    // Format change from A once every port has taken the header of A - T
    for (int p = 0; p < P; p++) while (feng_header_cycle[p].size() < 2) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      euf_ref_model::stream_header(p, ts_back, fmt);
      euf_ref_model::stream_header(p, ts_back + longint'(tsamples(fmt)), fmt);
    end
    check(!euf_ref_model::commit_refused(P, back, next, 1'b0),
          $sformatf("%s: model refuses the change from A", label));
    u_apb.write_ok(`EUF_RA_CTRL, cfg_ctrl(next, 1'b1));
    layout_request(StartTs, cmd_at);
    wait_until(cmd_at + LayoutDecision);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[4:0] == ((5'h1 << `EUF_ST_PENDING_BIT) | (5'h1 << `EUF_ST_RUNNING_BIT)),
          $sformatf("%s: STATUS 0x%02h %0d cycles after the change from A, expected pending and running",
                    label, status, cycle - cmd_at));
    check(stream_tlasts.sum() < 3 * P,
          $sformatf("%s: frame A - T ended at every port before the change from A was armed",
                    label));

    wait (stream_tlasts.sum() == 3 * P);
    last_tlast = stream_last_tlast();
    layout_poll(cmd_at, last_tlast + 3 * StreamGroupCycles, 1'b0, status, irq_status, took);
    layout_check_commit({label, ", change from A"}, 1'b0, 1'b0, status, irq_status, '0, next);
    read_pointer(now_ts, now_group);
    check(now_ts == StartTs,
          $sformatf("%s: pointer (%0h, %0d) after the change from A, expected frame %0h", label,
                    now_ts, now_group, StartTs));
    $display("%s: change from A applied at most %0d cycles after the last tlast of A - T (bound %0d)",
             label, cycle - last_tlast, 3 * StreamGroupCycles);

    // Frames A - 2T, A - T and A whole, then every port down a second time
    wait_traffic(NackLinkTimeout + 200, 3000);
    check(euf_scoreboard::pending(P) == 0,
          $sformatf("%s: %0d blocks of frames A - 2T to A missing", label,
                    euf_scoreboard::pending(P)));
    check(euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum() == bad_before,
          $sformatf("%s: %0d blocks mismatched or unexpected", label,
                    euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum()
                    - bad_before));
    check_counters(1'b1, 1'b0);
    foreach (expected[t, k])
      expected[t][k] = (k == StreamLinkDown) ? 2 : ((k == StreamLenErr) ? 1 : 0);
    stream_check_errors(expected, {label, ", after frame A"});
    nack_check_downs(2, {label, ", after frame A"});
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, LayoutAppliedIrq | LayoutDownIrq,
                      {label, ": IRQ_STATUS after frame A"});
    $display("%s: %0d blocks matched, %0d rounds, no skip", label,
             euf_scoreboard::blocks_ok.sum() - blocks_before, euf_ref_model::predicted_rounds);
    euf_ref_model::clear();
  endtask

  // CASE 3, A RESYNCHRONISING HEADER OUTSIDE THE WINDOW
  // The fabric runs at F0 with the link timer off. Every port sends frame F0, and port
  // LayoutBad then sends F0 + 4T and F0 + 5T whole. The pointer is in frame F0 or at (F0 + T, 0)
  // when they arrive, so both are more than one frame ahead of it: the first is a header error,
  // and the second, in sequence with it, is dropped as one too but moves the port's position
  // to F0 + 5T. The pointer stops at (F0 + T, 0), where the other ports wait. Their positions
  // are F0, so of the two format changes below only port LayoutBad can refuse them: from
  // F0 + 5T (its position, ahead of the header error, so only the resynchronisation can count)
  // and from F0 + 2T (behind it, ahead of the pointer's frame). The fabric is running, so the
  // idle term does not apply.
  task automatic layout_case_resync(bit fmt);
    localparam int Commits = 2;
    euf_ref_model::cfg_t active;
    euf_ref_model::cfg_t next;
    longint unsigned frame_step;
    longint unsigned ts_error;
    longint unsigned ts_starts[Commits];
    longint cmd_at;
    longint took;
    int bad_port;
    int expected[P][StreamCounters];
    int bad_before;
    bit [31:0] status;
    bit [31:0] irq_status;
    string label;
    string what;
    frame_t f;
    label = $sformatf("%s case 3, resynchronised port", fmt ? "4+4" : "8+8");
    bad_port = P - 2;
    frame_step = longint'(tsamples(fmt));
    ts_error = StartTs + LayoutAhead * frame_step;
    ts_starts = '{ts_error + frame_step, StartTs + 2 * frame_step};
    active = make_cfg(fmt, 0, 0, Channels, StartTs);
    next = make_cfg(!fmt, 0, 0, Channels, StartTs);
    reset_dut();
    nack_watch = 1'b1;
    start_run(active, 96, 0);
    clear_plan();
    plan_streams(P, StartTs, 1, fmt, Channels);
    for (int k = 0; k < 2; k++) begin
      f = normal_frame(ts_error + longint'(k) * frame_step, fmt, Channels);
      f.action = FRAME_REFUSED;
      plan[bad_port].push_back(f);
    end
    for (int p = 0; p < P; p++) port_start_delay[p] = 3 * p;
    predict_from_plan(active);
    check(euf_ref_model::predicted_rounds == StreamGroups && euf_ref_model::skipped_groups == 0,
          $sformatf("%s: model predicts %0d rounds and %0d skips", label,
                    euf_ref_model::predicted_rounds, euf_ref_model::skipped_groups));
    bad_before = euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum();
    // The F-engines still show done from the case before until they have seen go.
    feng_go = 1'b1;
    @(posedge clk);
    wait_traffic();
    check(feng_header_cycle[bad_port].size() == 3,
          $sformatf("%s: port %0d sent %0d headers, expected 3", label, bad_port,
                    feng_header_cycle[bad_port].size()));
    check(euf_scoreboard::pending(P) == 0,
          $sformatf("%s: %0d blocks of frame F0 missing", label, euf_scoreboard::pending(P)));
    check(euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum() == bad_before,
          $sformatf("%s: %0d blocks mismatched or unexpected", label,
                    euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum()
                    - bad_before));
    stream_check_held(StartTs + frame_step, 0, {label, ", before the commits"});
    check_counters(1'b1, 1'b0);
    foreach (expected[t, k]) expected[t][k] = (t == bad_port && k == LayoutHdrErr) ? 2 : 0;
    stream_check_errors(expected, {label, ", before the commits"});

    // Model: the header error moves nothing, and the resynchronising header moves the position
    // although its frame is dropped
    for (int p = 0; p < P; p++) euf_ref_model::stream_header(p, StartTs, fmt);
    euf_ref_model::stream_header(bad_port, ts_error + frame_step, fmt, 1'b0);
    u_apb.write_ok(`EUF_RA_CTRL, cfg_ctrl(next, 1'b1));
    for (int i = 0; i < Commits; i++) begin
      what = $sformatf("%s, change from F0 + %0dT", label,
                       (ts_starts[i] - StartTs) / frame_step);
      next.start_ts = ts_starts[i];
      check(euf_ref_model::layout_refusers(P, next.start_ts) == (MaxPorts'(1) << bad_port)
            && euf_ref_model::commit_refused(P, active, next, 1'b0),
            $sformatf("%s: model, port %0d is not the only port to refuse it", what,
                      bad_port));
      layout_request(next.start_ts, cmd_at);
      layout_poll(cmd_at, cmd_at + LayoutPoll, 1'b0, status, irq_status, took);
      check(took <= LayoutDecision,
            $sformatf("%s: decided %0d cycles after the CMD write, bound %0d", what, took,
                      LayoutDecision));
      layout_check_commit(what, 1'b1, 1'b0, status, irq_status, '0, active);
      layout_check_pointer(StartTs + frame_step, 0, what);
      u_apb.read_expect(`EUF_RA_ROUNDS, StreamGroups, {what, ": ROUNDS"});
      u_apb.read_expect(`EUF_RA_SKIPS, 0, {what, ": SKIPS"});
      $display("%s: %s, STATUS 0x%02h, decided %0d cycles after the CMD write", what,
               status[`EUF_ST_REFUSED_BIT] ? "refused" : "not refused", status, took);
      if (status[`EUF_ST_PENDING_BIT] || !status[`EUF_ST_REFUSED_BIT]) begin
        note_fail($sformatf("%s: not refused, case abandoned", what));
        euf_ref_model::clear();
        return;
      end
    end
    stream_check_errors(expected, {label, ", after the commits"});
    nack_check_downs(0, {label, ", after the commits"});
    euf_ref_model::clear();
  endtask

  task automatic test_nack_layout_position(bit fmt);
    if (P != 16 && P != 4) $fatal(1, "test %s runs on the 4x4 or the 2x2 array", test_name);
    // About twice the eight frame times of the three cases
    watchdog_limit = 20 * longint'(FrameCycles);
    layout_case_down(fmt);
    layout_case_restart(fmt);
    layout_case_resync(fmt);
    check_monitors(1'b0);
    $display("nack_layout_position: three cases in %0d cycles", cycle);
  endtask

  // LAYOUT CHANGE AFTER A STREAM RESTARTED BEHIND
  // T is that of the old format here. Frame A is committed on the idle fabric, which is then
  // halted. Every F-engine sends the header of A + T and groups 0 and 1 of that frame without
  // tlast, and stops, so the staging holds them one frame ahead of the pointer (A, 0). Once
  // every port is down, each restarts behind with the header of A alone, with tlast (LEN_ERR),
  // and its position moves back to A. A layout change from A + T is then a forward load by less
  // than 4,096 timestamps, which would keep the held groups, so the nack window must refuse it
  // although no position is at or past START_TS. The F-engines send frame A + T in the new
  // layout, which is a header error under the active configuration. Two cases, each after a
  // reset of its own:
  //
  // * the frame after 1,000 silent cycles, then a layout change from A + 4,096, which is applied
  //   and empties the staging without an event, and frame A + 4,096 in the new layout;
  // * the frame at the CMD write, then a layout change from A - T, refused by the position and
  //   the high water alike, a load to A - T in the old layout, which empties the staging, a halt,
  //   and the change from A + T again, now applied, with frame A + T in the new layout.
  //
  // Every outcome of the nack window comes from the model.
  localparam int RestartHeldGroups = 2;
  localparam int RestartSilence = 1000;  // from the refused CMD write to the new layout's frame
  localparam bit [31:0] RestartHdrIrq = 32'h1 << `EUF_IRQ_HDR_ERR;

  // Every port down exactly `downs` times so far, without the timing of the last one
  task automatic nack_check_down_count(int downs, string what);
`ifndef EUF_TB_IDEAL
    for (int p = 0; p < P; p++)
      check(nack_down_at[p].size() == downs,
            $sformatf("%s: port %0d went down %0d times, expected %0d", what, p,
                      nack_down_at[p].size(), downs));
`endif
  endtask

  function automatic longint nack_latest_beat();
    longint last;
    last = -1;
    for (int p = 0; p < P; p++) if (nack_last_beat[p] > last) last = nack_last_beat[p];
    return last;
  endfunction

  // Commit of `next` from the halted fabric with the pointer at (ptr_ts, ptr_group). Refused, it
  // keeps ACTIVE, the pointer and the halt. Applied, it loads the pointer with (START_TS, 0), the
  // fabric runs and the model takes the load. The F-engines start at the CMD write with
  // go_at_write, or once the commit is applied with go_applied.
  task automatic restart_commit(string what, euf_ref_model::cfg_t active,
                                euf_ref_model::cfg_t next, longint unsigned ptr_ts,
                                int ptr_group, bit go_at_write, bit go_applied,
                                bit [31:0] other, output bit applied, output longint cmd_at);
    bit expect_refused;
    longint took;
    bit [31:0] status;
    bit [31:0] irq_status;
    expect_refused = euf_ref_model::commit_refused(P, active, next, 1'b1);
    u_apb.write_ok(`EUF_RA_CTRL, cfg_ctrl(next, 1'b1));
    layout_request(next.start_ts, cmd_at);
    if (go_at_write) feng_go = 1'b1;
    layout_poll(cmd_at, cmd_at + LayoutPoll, go_applied, status, irq_status, took);
    applied = !status[`EUF_ST_PENDING_BIT] && status[`EUF_ST_APPLIED_BIT];
    check(took <= LayoutDecision,
          $sformatf("%s: decided %0d cycles after the CMD write, bound %0d", what, took,
                    LayoutDecision));
    layout_check_commit(what, expect_refused, expect_refused, status, irq_status, other,
                        expect_refused ? active : next);
    if (expect_refused) layout_check_pointer(ptr_ts, ptr_group, what);
    else layout_check_pointer(next.start_ts, 0, what);
    if (applied) euf_ref_model::stream_load(ptr_ts, ptr_group, next.start_ts);
    $display("%s: %s, STATUS 0x%02h, decided %0d cycles after the CMD write (model: %s)", what,
             status[`EUF_ST_PENDING_BIT] ? "pending" : (applied ? "applied" : "refused"), status,
             took, expect_refused ? "refused" : "applied");
  endtask

  task automatic layout_restart_case(bit to_fmt, bit at_once);
    euf_ref_model::cfg_t active;
    euf_ref_model::cfg_t back;
    euf_ref_model::cfg_t next;
    longint unsigned step;
    longint unsigned ts_ahead;
    longint unsigned ts_back;
    longint unsigned ts_far;
    longint unsigned ts_final;
    longint cmd_at;
    longint load_at;
    int expected[P][StreamCounters];
    int blocks_before;
    int bad_before;
    int seen_before;
    bit applied;
    bit [31:0] status;
    bit [MaxPorts-1:0] every_port;
    string label;
    frame_t f;
    label = $sformatf("%s to %s, frame in the new layout %s", to_fmt ? "8+8" : "4+4",
                      to_fmt ? "4+4" : "8+8", at_once ? "at once" : "after silence");
    step = longint'(tsamples(!to_fmt));
    ts_ahead = StartTs + step;
    ts_back = StartTs - step;
    ts_far = StartTs + euf_ref_model::LoadFlushTs;
    active = make_cfg(!to_fmt, 0, 0, Channels, StartTs);
    back = make_cfg(!to_fmt, 0, 0, Channels, ts_back);
    next = make_cfg(to_fmt, 0, 0, Channels, ts_ahead);
    every_port = MaxPorts'((32'h1 << P) - 1);
    reset_dut();
    nack_watch = 1'b1;
    euf_ref_model::clear();
    blocks_before = euf_scoreboard::blocks_ok.sum();
    bad_before = euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum();
    seen_before = euf_scoreboard::block_count.sum();

    // Frame A committed on the idle fabric, then the halt. The F-engines start at once, so that
    // no port goes down before its first header.
    u_apb.configure(1'b1, active.fmt, 0, 0, Channels, StartTs, 96, NackLinkTimeout);
    u_apb.commit(1'b1, status);
    gap_halt();

    // Header of A + T and groups 0 and 1, without tlast
    clear_plan();
    for (int p = 0; p < P; p++) begin
      f = normal_frame(ts_ahead, active.fmt, Channels);
      f.action = FRAME_DIE;
      f.die_beat = 1 + StreamGroupBeats * RestartHeldGroups;
      plan[p].push_back(f);
      port_start_delay[p] = 3 * p;
    end
    feng_go = 1'b1;
    layout_check_pointer(StartTs, 0, {label, ", first commit"});
    gap_stop_engines();
    for (int p = 0; p < P; p++) euf_ref_model::stream_header(p, ts_ahead, active.fmt);

    // Silence until every port is down
    wait_until(nack_latest_beat() + NackSilence);
    nack_check_downs(1, {label, ", silence"});
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_HALTED_BIT] && !status[`EUF_ST_RUNNING_BIT],
          $sformatf("%s: STATUS 0x%02h with the ports down, expected halted", label, status));
    layout_check_pointer(StartTs, 0, {label, ", ports down"});
    u_apb.read_expect(`EUF_RA_ROUNDS, 0, {label, ": ROUNDS with the ports down"});
    u_apb.read_expect(`EUF_RA_SKIPS, 0, {label, ": SKIPS with the ports down"});
    foreach (expected[t, k]) expected[t][k] = (k == StreamLinkDown) ? 1 : 0;
    stream_check_errors(expected, {label, ", ports down"});
    for (int p = 0; p < P; p++)
      euf_ref_model::stream_silence(p, cycle - nack_last_beat[p], NackLinkTimeout);

    // Restart behind, the header of A alone with tlast
    clear_plan();
    for (int p = 0; p < P; p++) begin
      f = normal_frame(StartTs, active.fmt, Channels);
      f.length_delta = 1 - (1 + 8 * Channels);
      plan[p].push_back(f);
      port_start_delay[p] = 3 * p;
    end
    // The F-engines still show done from the frame before until they have seen go.
    feng_go = 1'b1;
    @(posedge clk);
    gap_stop_engines();
    for (int p = 0; p < P; p++) euf_ref_model::stream_header(p, StartTs, active.fmt);

    // Change from A + T, refused by the high water alone
    check(euf_ref_model::position_refusers(P, ts_ahead) == '0
          && euf_ref_model::staging_refusers(P, ts_ahead) == every_port
          && euf_ref_model::commit_refused(P, active, next, 1'b1),
          $sformatf("%s: model, the change from A + T is not refused by the high water alone",
                    label));
    clear_plan();
    plan_streams(P, ts_ahead, 1, next.fmt, Channels);
    restart_commit({label, ", change from A + T"}, active, next, StartTs, 0, at_once, 1'b0,
                   LayoutDownIrq | RestartHdrIrq, applied, cmd_at);
    if (applied) begin
      note_fail($sformatf("%s: the change from A + T was applied, case abandoned after %0d cycles",
                          label, RestartSilence));
      repeat (RestartSilence) @(posedge clk);
      return;
    end
    u_apb.read_expect(`EUF_RA_ROUNDS, 0, {label, ": ROUNDS after the change from A + T"});
    u_apb.read_expect(`EUF_RA_SKIPS, 0, {label, ": SKIPS after the change from A + T"});
    u_apb.read_expect(`EUF_RA_CTRL, cfg_ctrl(next, 1'b1), {label, ": shadow CTRL kept"});

    // Frame A + T in the new layout, a header error at every port
    if (!at_once) begin
      // The count alone, because a port that restarts with a frame of one beat goes down later
      // than link timeout + 2 cycles after it (top_link_down_short_2x2).
      wait_until(cmd_at + RestartSilence);
      nack_check_down_count(2, {label, ", before the frame in the new layout"});
      feng_go = 1'b1;
      @(posedge clk);
    end
    gap_stop_engines();
    wait_until(nack_latest_beat() + NackSilence);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[4:0] == ((5'h1 << `EUF_ST_REFUSED_BIT) | (5'h1 << `EUF_ST_HALTED_BIT)),
          $sformatf("%s: STATUS 0x%02h after the frame in the new layout, expected refused and halted",
                    label, status));
    layout_check_pointer(StartTs, 0, {label, ", after the frame in the new layout"});
    u_apb.read_expect(`EUF_RA_ROUNDS, 0, {label, ": ROUNDS after the frame in the new layout"});
    u_apb.read_expect(`EUF_RA_SKIPS, 0, {label, ": SKIPS after the frame in the new layout"});
    u_apb.read_expect(`EUF_RA_ACTIVE, cfg_ctrl(active, 1'b1),
                      {label, ": ACTIVE after the frame in the new layout"});
    check(euf_scoreboard::block_count.sum() == seen_before,
          $sformatf("%s: %0d blocks left the halted fabric", label,
                    euf_scoreboard::block_count.sum() - seen_before));
    if (at_once) nack_check_downs(2, {label, ", after the frame in the new layout"});
    else nack_check_down_count(2, {label, ", after the frame in the new layout"});
    foreach (expected[t, k]) begin
      case (k)
        LayoutHdrErr: expected[t][k] = 1;
        StreamLinkDown: expected[t][k] = 2;
        StreamLenErr: expected[t][k] = 1;
        default: expected[t][k] = 0;
      endcase
    end
    stream_check_errors(expected, {label, ", after the frame in the new layout"});
    for (int p = 0; p < P; p++)
      euf_ref_model::stream_silence(p, cycle - nack_last_beat[p], NackLinkTimeout);

    if (!at_once) begin
      // Change from A + 4,096, a load that empties the staging
      ts_final = ts_far;
      next.start_ts = ts_far;
      check(euf_ref_model::load_empties(StartTs, 0, ts_far)
            && !euf_ref_model::commit_refused(P, active, next, 1'b1),
            $sformatf("%s: model, the change from A + 4,096 keeps the staging or is refused",
                      label));
      clear_plan();
      plan_streams(P, ts_far, 1, next.fmt, Channels);
      euf_ref_model::hold_from_plan(P);
      euf_ref_model::predict(next);
      restart_commit({label, ", change from A + 4,096"}, active, next, StartTs, 0, 1'b0, 1'b1,
                     '0, applied, cmd_at);
    end else begin
      // Change from A - T, refused by the position and the high water
      next.start_ts = ts_back;
      check(euf_ref_model::position_refusers(P, ts_back) == every_port
            && euf_ref_model::staging_refusers(P, ts_back) == every_port
            && euf_ref_model::commit_refused(P, active, next, 1'b1),
            $sformatf("%s: model, the change from A - T is not refused by both terms", label));
      restart_commit({label, ", change from A - T"}, active, next, StartTs, 0, 1'b0, 1'b0, '0,
                     applied, cmd_at);
      if (applied) begin
        note_fail($sformatf("%s: the change from A - T was applied, case abandoned", label));
        euf_ref_model::clear();
        return;
      end

      // Load to A - T in the old layout, which empties the staging
      check(euf_ref_model::load_empties(StartTs, 0, ts_back)
            && !euf_ref_model::commit_refused(P, active, back, 1'b1),
            $sformatf("%s: model, the load to A - T keeps the staging or is refused", label));
      restart_commit({label, ", load to A - T"}, active, back, StartTs, 0, 1'b0, 1'b0, '0,
                     applied, load_at);
      if (!applied) begin
        note_fail($sformatf("%s: the load to A - T was not applied, case abandoned", label));
        euf_ref_model::clear();
        return;
      end
      gap_halt();
      layout_check_pointer(ts_back, 0, {label, ", halt after the load to A - T"});

      // Change from A + T again, with nothing held ahead of it
      ts_final = ts_ahead;
      next.start_ts = ts_ahead;
      check(euf_ref_model::staging_refusers(P, ts_ahead) == '0
            && !euf_ref_model::commit_refused(P, back, next, 1'b1),
            $sformatf("%s: model refuses the change from A + T after the load to A - T", label));
      clear_plan();
      plan_streams(P, ts_ahead, 1, next.fmt, Channels);
      euf_ref_model::hold_from_plan(P);
      euf_ref_model::predict(next);
      restart_commit({label, ", change from A + T after the load to A - T"}, back, next, ts_back,
                     0, 1'b0, 1'b1, '0, applied, cmd_at);
    end
    if (!applied) begin
      note_fail($sformatf("%s: frame %0h in the new layout not sent, the change was not applied",
                          label, ts_final));
      euf_ref_model::clear();
      return;
    end
    check(euf_ref_model::predicted_rounds == StreamGroups && euf_ref_model::skipped_groups == 0,
          $sformatf("%s: model predicts %0d rounds and %0d skips", label,
                    euf_ref_model::predicted_rounds, euf_ref_model::skipped_groups));
    if (at_once) begin
      // Each activation presumes a down port up and restarts its timer, so the ports take the
      // header of the new layout's frame within the link timeout of the load to A - T, or each
      // would go down once more.
      for (int p = 0; p < P; p++) while (feng_header_cycle[p].size() == 0) @(posedge clk);
      for (int p = 0; p < P; p++)
        check(feng_header_cycle[p][0] - load_at < NackLinkTimeout,
              $sformatf("%s: stimulus, port %0d took its header %0d cycles after the load to A - T",
                        label, p, feng_header_cycle[p][0] - load_at));
    end

    // The frame whole in the new layout, then every port down a third time
    wait_traffic(NackLinkTimeout + 200, 3000);
    check(euf_scoreboard::pending(P) == 0,
          $sformatf("%s: %0d blocks of frame %0h missing", label, euf_scoreboard::pending(P),
                    ts_final));
    check(euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum() == bad_before,
          $sformatf("%s: %0d blocks mismatched or unexpected", label,
                    euf_scoreboard::blocks_bad.sum() + euf_scoreboard::unexpected.sum()
                    - bad_before));
    check_counters(1'b1, 1'b0);
    foreach (expected[t, k]) begin
      case (k)
        LayoutHdrErr: expected[t][k] = 1;
        StreamLinkDown: expected[t][k] = 3;
        StreamLenErr: expected[t][k] = 1;
        default: expected[t][k] = 0;
      endcase
    end
    stream_check_errors(expected, {label, ", after the new layout's frame"});
    nack_check_downs(3, {label, ", after the new layout's frame"});
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, LayoutAppliedIrq | LayoutDownIrq,
                      {label, ": IRQ_STATUS after the new layout's frame"});
    $display("%s: frame %0h in the new layout, %0d blocks matched, %0d rounds, no skip", label,
             ts_final, euf_scoreboard::blocks_ok.sum() - blocks_before,
             euf_ref_model::predicted_rounds);
    euf_ref_model::clear();
  endtask

  // +FMT=44 changes 8+8 to 4+4, and the default 4+4 to 8+8.
  task automatic test_nack_layout_restart(bit to_fmt);
    if (P != 16 && P != 4) $fatal(1, "test %s runs on the 4x4 or the 2x2 array", test_name);
    // About twice the four frame times of the two cases
    watchdog_limit = 8 * longint'(FrameCycles);
    layout_restart_case(to_fmt, 1'b0);
    layout_restart_case(to_fmt, 1'b1);
    check_monitors(1'b0);
  endtask

  // LINK DOWN AFTER A SHORT FRAME
  // A port goes down exactly link timeout + 2 cycles after its last beat (interface
  // specification, section Ingress stream rules), also when that beat closes a frame of a few
  // beats that restarted the stream of a down port. Every F-engine sends frame A whole and stays
  // silent until its port is down, and the fabric is halted at (A + T, 0). Each F-engine then
  // sends frame A + T cut to each length of DownShortBeats in turn, with tlast, and stays silent
  // again until its port is down.
  localparam int DownShortFrames = 4;
  localparam int DownShortBeats[DownShortFrames] = '{1, 2, 3, 9};

  task automatic test_link_down_short();
    longint unsigned ts_next;
    int expected[P][StreamCounters];
    bit [31:0] status;
    frame_t f;
    if (P != 16 && P != 4) $fatal(1, "test %s runs on the 4x4 or the 2x2 array", test_name);
    watchdog_limit = 3 * longint'(FrameCycles);
    ts_next = StartTs + 4;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    nack_watch = 1'b1;
    clear_plan();
    plan_streams(P, StartTs, 1, cfg.fmt, Channels);
    predict_from_plan(cfg);
    start_run(cfg, 96, NackLinkTimeout);
    feng_go = 1'b1;
    wait_traffic(NackSilence, 3000);
    nack_check_downs(1, "whole frame");
    gap_halt();
    layout_check_pointer(ts_next, 0, "halt after the whole frame");

    for (int k = 0; k < DownShortFrames; k++) begin
      feng_go = 1'b0;
      @(posedge clk);
      clear_plan();
      for (int p = 0; p < P; p++) begin
        f = normal_frame(ts_next, cfg.fmt, Channels);
        f.length_delta = DownShortBeats[k] - (1 + 8 * Channels);
        plan[p].push_back(f);
        port_start_delay[p] = 3 * p;
      end
      // The F-engines still show done from the frame before until they have seen go.
      feng_go = 1'b1;
      @(posedge clk);
      gap_stop_engines();
      wait_until(nack_latest_beat() + NackSilence);
      nack_check_downs(k + 2, $sformatf("frame of %0d beats", DownShortBeats[k]));
`ifndef EUF_TB_IDEAL
      for (int p = 0; p < P; p++) begin
        if (nack_down_at[p].size() == k + 2)
          $display("frame of %0d beats: port %0d down %0d cycles after its last beat",
                   DownShortBeats[k], p, nack_down_at[p][k+1] - nack_last_beat[p]);
      end
`endif
    end
    layout_check_pointer(ts_next, 0, "short frames");
    check_counters(1'b1, 1'b0);
    foreach (expected[t, c]) begin
      case (c)
        StreamLinkDown: expected[t][c] = 1 + DownShortFrames;
        StreamLenErr: expected[t][c] = DownShortFrames;
        default: expected[t][c] = 0;
      endcase
    end
    stream_check_errors(expected, "short frames");
    check_monitors(1'b0);
  endtask

  `EUF_TOP_TEST("stream_short", test_stream_short())
  `EUF_TOP_TEST("stream_last_drop", test_stream_last_drop())
  // +LTO= sets the link timeout of the commit case, 0 by default.
  function automatic int stream_lto();
    int value;
    if (!$value$plusargs("LTO=%d", value)) value = 0;
    return value;
  endfunction

  `EUF_TOP_TEST("stream_commit", test_stream_commit(stream_lto()))
  `EUF_TOP_TEST("nack_after_down", test_nack_after_down(arg_fmt == 44))
  `EUF_TOP_TEST("nack_layout_position", test_nack_layout_position(arg_fmt == 44))
  `EUF_TOP_TEST("nack_layout_restart", test_nack_layout_restart(arg_fmt == 44))
  `EUF_TOP_TEST("link_down_short", test_link_down_short())
