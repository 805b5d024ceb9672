  // POINTER CHANGES AT THE PORTS
  // Cycles are labelled as the F-engine labels its beats: a value sampled at an edge belongs to
  // the cycle whose label the counter held before that edge. A pointer change is decided at the
  // end of phase 7 and is in force from phase 0. Lateness is judged at the first beat of a
  // group and the state of its slot at its first cell, which is complete with the eighth beat.
  // Each is judged against the pointer in force in that cycle, so in phase 0 the new pointer
  // already holds. The tests place first beats or first cells in phase 0 and the cycles after.
  localparam int GapGroupCycles = 136;  // one group at 16 beats in every 17 cycles
  localparam int GapGroupBeats = 128;
  localparam int GapGroups = Channels / 16;

  typedef enum int {
    GAP_ROUND,
    GAP_SKIP,
    GAP_JUMP
  } gap_kind_e;

  typedef struct {
    longint          at;
    gap_kind_e       kind;
    longint unsigned ts;  // rounds only
    int              group;
  } gap_event_t;

  bit              gap_watch = 1'b0;
  int              gap_frame_beat[P];  // beat of the current frame, 0 for the header
  longint unsigned gap_frame_ts[P];
  longint          gap_first_beat[bit [79:0]];  // key {port, ts, group}
  longint          gap_first_cell[bit [79:0]];  // its eighth beat, which completes cell 0
  longint          gap_fourth_beat[bit [83:0]];  // key {port, ts, group, cell}
  gap_event_t      gap_events[$];  // pointer changes seen at tile 0
  bit              gap_round_open = 1'b0;
  int              gap_have_decisions = 0;
  bit              gap_head_watch = 1'b0;
  int              gap_heads = 0;  // VN0 heads injected at every tile
  int              gap_heads_late = 0;  // of those, outside their own slot

  function automatic void gap_restart_ports();
    for (int p = 0; p < P; p++) gap_frame_beat[p] = 0;
  endfunction

  function automatic longint gap_beat_at(int port, longint unsigned ts, int group);
    bit [79:0] k;
    k = euf_ref_model::key(port, ts, group);
    return gap_first_beat.exists(k) ? gap_first_beat[k] : -1;
  endfunction

  function automatic longint gap_cell_at(int port, longint unsigned ts, int group);
    bit [79:0] k;
    k = euf_ref_model::key(port, ts, group);
    return gap_first_cell.exists(k) ? gap_first_cell[k] : -1;
  endfunction

  // The first word of a cell reaches the staging 4 cycles after the cell's fourth beat.
  localparam int GapPortToStaging = 4;

  function automatic longint gap_word_at(int port, longint unsigned ts, int group, int cell_index);
    bit [83:0] k;
    k = {euf_ref_model::key(port, ts, group), 4'(cell_index)};
    return gap_fourth_beat.exists(k) ? gap_fourth_beat[k] + GapPortToStaging : -1;
  endfunction

  // Earliest cycle in which read j of a round started in cycle start is made.
  function automatic longint gap_read_at(longint start, int j);
    if (j == 0) return start + 2;
    if (j == 1) return start + 6;
    return start + 8 * j - 6;
  endfunction

`ifndef EUF_TB_IDEAL
  logic [P-1:0] gap_rnd_start;
  logic [P-1:0] gap_rnd_close;
  logic [P-1:0] gap_rel_valid;
  logic [P-1:0] gap_rel_ready;
  logic [`EUF_RND_W-1:0] gap_rnd_num[P];
  logic [`EUF_RND_W-1:0] gap_rnd_close_num[P];
  logic [`EUF_TS_W-1:0] gap_rnd_ts[P];
  logic [`EUF_GROUP_W-1:0] gap_rnd_group[P];
  logic [`EUF_TS_W-1:0] gap_rel_ts[P];
  logic [`EUF_CHAN_W-1:0] gap_rel_chan[P];

  for (genvar t = 0; t < P; t++) begin : gen_gap_obs
    assign gap_rnd_start[t] = u_dut.gen_tile[t].u_tile.rnd_start;
    assign gap_rnd_close[t] = u_dut.gen_tile[t].u_tile.rnd_close;
    assign gap_rel_valid[t] = u_dut.gen_tile[t].u_tile.rel_valid;
    assign gap_rel_ready[t] = u_dut.gen_tile[t].u_tile.rel_ready;
    assign gap_rnd_num[t] = u_dut.gen_tile[t].u_tile.rnd_num;
    assign gap_rnd_close_num[t] = u_dut.gen_tile[t].u_tile.rnd_close_num;
    assign gap_rnd_ts[t] = u_dut.gen_tile[t].u_tile.rnd_ts;
    assign gap_rnd_group[t] = u_dut.gen_tile[t].u_tile.rnd_group;
    assign gap_rel_ts[t] = u_dut.gen_tile[t].u_tile.rel_ts;
    assign gap_rel_chan[t] = u_dut.gen_tile[t].u_tile.rel_chan;
  end

  // First beats at the ports, and the barrier rule applied to the vector tile 0 took, so that
  // skips and frame jumps are seen as well as rounds. A window decides only with no round
  // running or when it closes the running one.
  always @(posedge clk) begin : gap_monitor
    logic [NV-1:0] vec;
    bit decides;
    if (rst_n !== 1'b1 || !gap_watch) begin
      gap_restart_ports();
      gap_round_open = 1'b0;
    end else begin
      for (int p = 0; p < P; p++) begin
        if (s_axis_tvalid[p] === 1'b1 && s_axis_tready[p] === 1'b1) begin
          if (gap_frame_beat[p] == 0) begin
            gap_frame_ts[p] = s_axis_tdata[p*128+:64];
          end else if ((gap_frame_beat[p] - 1) % GapGroupBeats == 0) begin
            gap_first_beat[euf_ref_model::key(p, gap_frame_ts[p],
                                              (gap_frame_beat[p] - 1) / GapGroupBeats)] = cycle;
          end else if ((gap_frame_beat[p] - 1) % GapGroupBeats == `EUF_CELL_BEATS - 1) begin
            gap_first_cell[euf_ref_model::key(p, gap_frame_ts[p],
                                              (gap_frame_beat[p] - 1) / GapGroupBeats)] = cycle;
          end
          if (gap_frame_beat[p] != 0 && (gap_frame_beat[p] - 1) % `EUF_CELL_BEATS == 3) begin
            gap_fourth_beat[{euf_ref_model::key(p, gap_frame_ts[p],
                                                (gap_frame_beat[p] - 1) / GapGroupBeats),
                             4'(((gap_frame_beat[p] - 1) % GapGroupBeats) / `EUF_CELL_BEATS)}] =
                cycle;
          end
          gap_frame_beat[p] = (s_axis_tlast[p] === 1'b1) ? 0 : gap_frame_beat[p] + 1;
        end
      end

      if (obs_phase[2:0] === 3'd0) begin
        vec = obs_vec_taken[0+:NV];
        decides = !gap_round_open || gap_rnd_close[0] === 1'b1;
        if (decides && vec[P-1:0] === {P{1'b1}} && !vec[P+`EUF_NV_BUSY] && !vec[P+`EUF_NV_HALT]
            && !(vec[P+`EUF_NV_WAIT] && !vec[P+`EUF_NV_FORCE])) begin
          if (vec[P+`EUF_NV_HAVE]) gap_have_decisions++;
          else if (vec[P+`EUF_NV_NEAR]) gap_events.push_back('{cycle, GAP_SKIP, 0, -1});
          else if (vec[P+`EUF_NV_PAST]) gap_events.push_back('{cycle, GAP_JUMP, 0, -1});
        end
      end
      if (gap_rnd_start[0] === 1'b1)
        gap_events.push_back('{cycle, GAP_ROUND, gap_rnd_ts[0], int'(gap_rnd_group[0])});
      if (gap_rnd_close[0] === 1'b1) gap_round_open = 1'b0;
      if (gap_rnd_start[0] === 1'b1) gap_round_open = 1'b1;
    end
  end

  // Every VN0 head a source tile injects must enter the router in slot k of its round, where
  // j = sched_t[k] (the 2x2 reset rotation, k = j - t mod 16). A cell that waits past its slot
  // shows link backpressure, under which the reads of a release may be late.
  longint gap_tile_round_at[P][256];

  always @(posedge clk) begin : gap_head_monitor
    int round;
    int j;
    longint offset;
    if (rst_n === 1'b1 && gap_head_watch) begin
      for (int t = 0; t < P; t++) begin
        if (gap_rnd_start[t] === 1'b1) gap_tile_round_at[t][int'(gap_rnd_num[t][7:0])] = cycle;
        if (obs_inj_head[t] === 1'b1) begin
          round = int'(obs_inj_tag[t*16+8+:8]);
          j = int'(obs_inj_tag[t*16+:4]);
          offset = cycle - gap_tile_round_at[t][round] - 8 * ((j - t + 16) % 16);
          gap_heads++;
          if (offset < 0 || offset > 7) begin
            gap_heads_late++;
            if (gap_heads_late <= 10)
              $display("%0t tile %0d: head of round %0d cell %0d enters %0d cycles into its slot",
                       $time, t, round, j, offset);
          end
        end
      end
    end
  end
`endif

  // Pointer changes of one kind, in order.
  function automatic int gap_count(gap_kind_e kind);
    int n;
    n = 0;
    foreach (gap_events[i]) if (gap_events[i].kind == kind) n++;
    return n;
  endfunction

  // DRAIN BOUND AT EVERY EGRESS TILE
  // The rule of the interface specification, section Ejection and the drain bound, with rounds
  // released in round order. A round's bound is the one in force when it closes. At a commit
  // that changes the bound in the window of a close, the bench takes the lower value for the
  // earliest release and the higher one for the latest, because both are in force around that
  // window end. Only the round at the head of the order is due, so a newer round that expires
  // while an older one is still held waits for it, and the four cycles count from the head's
  // expiry or the last release, whichever is later, in cycles with room in the sequencer.
  localparam int GapReleaseCycles = 4;

  typedef struct {
    bit [`EUF_RND_W-1:0] num;
    longint unsigned     ts;
    int                  group;
    int                  blocks;
    int                  released;
    bit                  complete;
    bit                  closed;
    longint              close_at;
    int                  drain_low;
    int                  drain_high;
    bit                  held_back;
  } gap_round_t;

  bit           gap_drain_watch = 1'b0;
  gap_round_t   gap_tile_rounds[P][$];
  logic [15:0]  gap_drain_last[P];
  int           gap_wait[P];
  int           gap_full[P];
  int           gap_drain_errors = 0;
  int           gap_releases = 0;
  int           gap_incomplete_releases = 0;
  int           gap_held_back = 0;
  int           gap_pending_at_change = 0;
  int           gap_drain_changes = 0;
  longint       gap_slack_min = 64'h7FFF_FFFF;
  int           gap_full_max = 0;

  function automatic void gap_drain_fail(string what);
    gap_drain_errors++;
    if (gap_drain_errors <= 10) $display("%0t drain rule: %s", $time, what);
  endfunction

  function automatic int gap_egress_blocks(logic [CfgW-1:0] c, int tile);
    if (c[`EUF_CFG_EGR_BIT]) return (tile < P / 2) ? 32 / P : 0;
    return 16 / P;
  endfunction

  function automatic bit gap_round_complete(logic [CfgW-1:0] c, longint unsigned ts, int group);
    int sources;
    sources = P >> c[`EUF_CFG_SRC_LSB+:2];
    for (int s = 0; s < sources; s++) if (!euf_ref_model::is_held(s, ts, group)) return 1'b0;
    return 1'b1;
  endfunction

`ifndef EUF_TB_IDEAL
  logic [CfgW-1:0] gap_rnd_cfg[P];

  for (genvar t = 0; t < P; t++) begin : gen_gap_cfg
    assign gap_rnd_cfg[t] = u_dut.gen_tile[t].u_tile.rnd_cfg;
  end

  always @(posedge clk) begin : gap_drain_monitor
    gap_round_t r;
    logic [15:0] drain_now;
    int head;
    bit expired;
    if (rst_n !== 1'b1 || !gap_drain_watch) begin
      for (int t = 0; t < P; t++) begin
        gap_tile_rounds[t].delete();
        gap_drain_last[t] = obs_act_cfg[t*CfgW+`EUF_CFG_DRAIN_LSB+:16];
        gap_wait[t] = 0;
        gap_full[t] = 0;
      end
    end else begin
      for (int t = 0; t < P; t++) begin
        drain_now = obs_act_cfg[t*CfgW+`EUF_CFG_DRAIN_LSB+:16];

        // A change of the bound with rounds closed under the old one still held
        if (drain_now != gap_drain_last[t]) begin
          gap_drain_changes++;
          for (int i = 0; i < gap_tile_rounds[t].size(); i++)
            if (gap_tile_rounds[t][i].closed) gap_pending_at_change++;
        end

        if (gap_rnd_start[t] === 1'b1 && gap_egress_blocks(gap_rnd_cfg[t], t) != 0) begin
          r.num = gap_rnd_num[t];
          r.ts = gap_rnd_ts[t];
          r.group = int'(gap_rnd_group[t]);
          r.blocks = gap_egress_blocks(gap_rnd_cfg[t], t);
          r.released = 0;
          r.complete = gap_round_complete(gap_rnd_cfg[t], gap_rnd_ts[t], int'(gap_rnd_group[t]));
          r.closed = 1'b0;
          r.close_at = -1;
          r.drain_low = 0;
          r.drain_high = 0;
          r.held_back = 1'b0;
          gap_tile_rounds[t].push_back(r);
        end
        if (gap_rnd_close[t] === 1'b1) begin
          for (int i = 0; i < gap_tile_rounds[t].size(); i++) begin
            if (!gap_tile_rounds[t][i].closed && gap_tile_rounds[t][i].num == gap_rnd_close_num[t]) begin
              gap_tile_rounds[t][i].closed = 1'b1;
              gap_tile_rounds[t][i].close_at = cycle;
              gap_tile_rounds[t][i].drain_low = int'((drain_now < gap_drain_last[t]) ? drain_now : gap_drain_last[t]);
              gap_tile_rounds[t][i].drain_high = int'((drain_now > gap_drain_last[t]) ? drain_now : gap_drain_last[t]);
            end
          end
        end
        gap_drain_last[t] = drain_now;

        // Release: the head of the round order, not before an incomplete block may go
        if (gap_rel_valid[t] === 1'b1 && gap_rel_ready[t] === 1'b1) begin
          gap_releases++;
          if (gap_tile_rounds[t].size() == 0) begin
            gap_drain_fail($sformatf("tile %0d released (%0h, %0d) with no round open", t,
                                     gap_rel_ts[t], gap_rel_chan[t]));
          end else begin
            r = gap_tile_rounds[t][0];
            if (gap_rel_ts[t] != r.ts || int'(gap_rel_chan[t] / 16) != r.group)
              gap_drain_fail($sformatf("tile %0d released (%0h, %0d) ahead of round (%0h, %0d)", t,
                                       gap_rel_ts[t], gap_rel_chan[t], r.ts, r.group));
            if (r.drain_low != r.drain_high && r.released == 0)
              $display("%0t tile %0d: round (%0h, %0d) closed with the bound change, first block out %0d cycles after the close",
                       $time, t, r.ts, r.group, cycle - r.close_at);
            if (!r.complete) begin
              gap_incomplete_releases++;
              if (!r.closed || cycle < r.close_at + r.drain_low + 1)
                gap_drain_fail($sformatf("tile %0d released incomplete (%0h, %0d) in cycle %0d, closed %0d with bound %0d",
                                         t, r.ts, r.group, cycle, r.close_at, r.drain_low));
              else if (cycle - r.close_at - r.drain_low < gap_slack_min)
                gap_slack_min = cycle - r.close_at - r.drain_low;
            end
            gap_tile_rounds[t][0].released++;
            if (gap_tile_rounds[t][0].released == r.blocks) void'(gap_tile_rounds[t].pop_front());
          end
          gap_wait[t] = 0;
        end else if (gap_tile_rounds[t].size() != 0) begin
          r = gap_tile_rounds[t][0];
          expired = r.closed && cycle >= r.close_at + r.drain_high + 2;
          if (!expired) gap_wait[t] = 0;
          else if (gap_rel_ready[t] === 1'b1) gap_wait[t]++;
          if (gap_wait[t] > GapReleaseCycles)
            gap_drain_fail($sformatf("tile %0d: round (%0h, %0d) past its bound and %0d cycles with room without a release",
                                     t, r.ts, r.group, gap_wait[t]));
          // Newer rounds past their bound behind one that is not, under either bound
          if (!r.closed || cycle < r.close_at + r.drain_low + 2) begin
            for (int i = 1; i < gap_tile_rounds[t].size(); i++) begin
              if (gap_tile_rounds[t][i].closed && !gap_tile_rounds[t][i].held_back &&
                  cycle >= gap_tile_rounds[t][i].close_at + gap_tile_rounds[t][i].drain_high + 2) begin
                gap_tile_rounds[t][i].held_back = 1'b1;
                gap_held_back++;
              end
            end
          end
        end else begin
          gap_wait[t] = 0;
        end

        // A full sequencer has room again within one block and eight cycles of X-engine ready
        if (gap_rel_ready[t] === 1'b1) gap_full[t] = 0;
        else if (m_axis_tready[t] === 1'b1) gap_full[t]++;
        if (gap_full[t] > gap_full_max) gap_full_max = gap_full[t];
        if (gap_full[t] > 1 + 8 * P + 8)
          gap_drain_fail($sformatf("tile %0d sequencer without room for %0d ready cycles", t,
                                   gap_full[t]));
      end
    end
  end
`endif

  // Pointer as a group index counted from first_ts, after every change up to cycle at. A round
  // sets it past its own group, a skip moves it one group and a jump to the next frame.
  function automatic int gap_pointer_at(longint at, longint unsigned first_ts, int start_index,
                                        int groups);
    int index;
    index = start_index;
    foreach (gap_events[i]) begin
      if (gap_events[i].at > at) break;
      case (gap_events[i].kind)
        GAP_ROUND:
        index = int'((gap_events[i].ts - first_ts) / 4) * groups + gap_events[i].group + 1;
        GAP_SKIP: index++;
        default: index = (index / groups + 1) * groups;
      endcase
    end
    return index;
  endfunction

  // Phase of a future cycle, from the phase of the cycle just sampled.
  function automatic int gap_phase_of(longint at, longint now, int phase_now);
    return int'((longint'(phase_now) + at - now) % 8);
  endfunction

  // X-ENGINE STALL AT EVERY PORT
  // Copied on the falling edge, so a test can move the end of the stall while it runs.
  bit     gap_xeng_ctl = 1'b0;
  longint gap_xeng_from;
  longint gap_xeng_len;

  for (genvar p = 0; p < P; p++) begin : gen_gap_xeng
    always @(negedge clk) begin
      if (gap_xeng_ctl) begin
        gen_port[p].u_xeng.stall_start = gap_xeng_from;
        gen_port[p].u_xeng.stall_cycles = gap_xeng_len;
        gen_port[p].u_xeng.mode = READY_LONG_STALL;
      end
    end
  end

  // Start delay that puts a port's first beats of its first frame's groups in the given phase,
  // for F-engines started in the cycle after now with their rate pattern restarted. The header
  // goes out in cycle now + 1 + delay and the first beat of group g 1 + 136 g cycles later.
  function automatic int gap_delay_for_phase(int phase, longint now, int phase_now, int least);
    int delay;
    delay = least;
    while (gap_phase_of(now + 2 + longint'(delay), now, phase_now) != phase) delay++;
    return delay;
  endfunction

  // F-engines back to their plan runner before a new plan is started.
  task automatic gap_stop_engines();
    wait (feng_done === {P{1'b1}});
    feng_go = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic gap_halt();
    bit [31:0] status;
    longint deadline;
    u_apb.halt();
    deadline = cycle + 200;
    do u_apb.read_ok(`EUF_RA_STATUS, status);
    while (!status[`EUF_ST_HALTED_BIT] && cycle < deadline);
    check(status[`EUF_ST_HALTED_BIT] && !status[`EUF_ST_RUNNING_BIT],
          $sformatf("STATUS 0x%08h after the halt, expected halted", status));
  endtask

  // Commit issued in phase 0. Returns the cycle of the CMD write's phase 0 and the first cycle
  // with the new configuration at tile 0, or -1.
  task automatic gap_commit_at_phase0(output longint cmd_cycle, output longint act_cycle);
    logic [CfgW-1:0] prior_cfg;
    prior_cfg = obs_act_cfg[0+:CfgW];
    while (obs_phase[2:0] != 3'd0) @(posedge clk);
    cmd_cycle = cycle;
    u_apb.request_commit();
    while (obs_act_cfg[0+:CfgW] === prior_cfg && cycle < cmd_cycle + 400) @(posedge clk);
    act_cycle = (obs_act_cfg[0+:CfgW] === prior_cfg) ? -1 : cycle;
  endtask

  // Every error counter of every tile against exp_error, GAP included.
  task automatic gap_check_errors();
    bit [31:0] value;
    bit [7:0] offsets[8];
    string names[8];
    offsets = '{`EUF_TA_LATE, `EUF_TA_OVERFLOW, `EUF_TA_GAP, `EUF_TA_DUP, `EUF_TA_HDR_ERR,
                `EUF_TA_LINK_DOWN, `EUF_TA_LATE_CELL, `EUF_TA_LEN_ERR};
    names = '{"LATE", "OVERFLOW", "GAP", "DUP", "HDR_ERR", "LINK_DOWN", "LATE_CELL", "LEN_ERR"};
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < 8; k++) begin
        u_apb.read_tile(t, offsets[k], value);
        check(value == expected_error(t, offsets[k]),
              $sformatf("tile %0d %s %0d, expected %0d", t, names[k], value,
                        expected_error(t, offsets[k])));
      end
    end
`endif
  endtask

  // TESTS OF POINTER CHANGES

  // Backward pointer load. Every port sends frame 0, and the fabric halts once the round of
  // group 39 has started, so the pointer stays at (frame 0, 40) while the ports go on into the
  // staging up to group 59 and then stop and go down. With the fabric halted the ports send
  // frame 0 again, and a commit with START_TS at frame 0 loads the pointer with (frame 0, 0),
  // which empties the staging. Port p begins group 25 p cycles after the load takes effect, so
  // port 0 begins it in the first cycle with the loaded pointer and port 1 in the cycle after.
  // Groups 0 to 24 arrive behind the halted pointer and are late, and group 25 on is on time
  // for the loaded pointer and must be kept. The pointer then skips groups 0 to 24.
  task automatic test_gap_load_back();
    localparam int LinkTimeout = 512;
    localparam int HaltGroup = 40;
    localparam int StopGroup = 60;
    localparam int FirstKept = 25;
    euf_ref_model::cfg_t first;
    longint cmd_cycle;
    longint act_cycle;
    longint act_latency;
    longint now;
    longint load_cycle;
    longint header;
    int phase_now;
    longint unsigned ts;
    int group;
    bit [31:0] status;
    bit [31:0] value;
    frame_t f;
    if (P != 4) $fatal(1, "test %s runs on the 2x2 array", test_name);
    first = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = 80000;
    reset_dut();

    // Activation latency of a commit issued in phase 0 on a stopped fabric
    u_apb.configure(1'b1, first.fmt, 0, 0, Channels, StartTs, 96, LinkTimeout);
    gap_commit_at_phase0(cmd_cycle, act_cycle);
    check(act_cycle >= 0, "no activation of the first commit");
    act_latency = act_cycle - cmd_cycle;
    $display("activation %0d cycles after a commit issued in phase 0", act_latency);

    // Model: the first run delivers groups 0 to 39 and holds 40 to 59 until the load empties the
    // staging. The halted pointer skips nothing. The second run loses groups 0 to 24 as late.
    euf_ref_model::clear();
    for (int p = 0; p < P; p++)
      for (int g = 0; g < HaltGroup; g++) euf_ref_model::set_held(p, StartTs, g, 1'b1);
    euf_ref_model::predict(first, frame_ts(1));
    euf_ref_model::skipped_groups = 0;
    for (int p = 0; p < P; p++) begin
      for (int g = 0; g < GapGroups; g++) begin
        euf_ref_model::set_held(p, StartTs, g, g >= FirstKept);
        euf_ref_model::set_held(p, frame_ts(1), g, 1'b1);
      end
      exp_error[error_key(p, `EUF_TA_LATE)] = FirstKept;
      exp_error[error_key(p, `EUF_TA_LINK_DOWN)] = 2;  // after each run
    end
    euf_ref_model::predict(first);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);

    // First run, halted with the pointer at group 40
    clear_plan();
    for (int p = 0; p < P; p++) begin
      f = normal_frame(StartTs, 1'b0, Channels);
      f.action = FRAME_DIE;
      f.die_beat = 1 + GapGroupBeats * StopGroup;
      plan[p].push_back(f);
      port_rate_restart[p] = 1'b1;
      port_start_delay[p] = 3 * p;
    end
    gap_watch = 1'b1;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    while (gap_count(GAP_ROUND) < HaltGroup && cycle < 20000) @(posedge clk);
    gap_halt();
    gap_stop_engines();
    wait_until(cycle + LinkTimeout + 1000);
    read_pointer(ts, group);
    check(ts == StartTs && group == HaltGroup,
          $sformatf("pointer (%0h, %0d) after the halt, expected (%0h, %0d)", ts, group,
                    StartTs, HaltGroup));
    u_apb.read_expect(`EUF_RA_ROUNDS, HaltGroup, "ROUNDS at the halt");
    u_apb.read_expect(`EUF_RA_SKIPS, 0, "SKIPS at the halt");
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_LINK_DOWN, value);
      check(value == 1, $sformatf("tile %0d LINK_DOWN %0d after the first run", t, value));
    end
    // DRAIN goes from 96 to 97 only so that the load shows in the active configuration.
    u_apb.configure(1'b1, first.fmt, 0, 0, Channels, StartTs, 97, LinkTimeout);

    // Second run. The commit goes out in the phase 0 that puts the load 3,400 cycles or more
    // ahead, and each port's start delay puts its group 25 at the load, one port a cycle later
    // than the one before.
    clear_plan();
    plan_streams(P, StartTs, 2, 1'b0, Channels);
    @(posedge clk);
    now = cycle;
    phase_now = int'(obs_phase[2:0]);
    cmd_cycle = now + 1 + FirstKept * GapGroupCycles + 200;
    while (gap_phase_of(cmd_cycle, now, phase_now) != 0) cmd_cycle++;
    load_cycle = cmd_cycle + act_latency;
    for (int p = 0; p < P; p++) begin
      // Header in cycle now + 1 + delay, first beat of group g 1 + 136 g cycles later
      header = load_cycle + p - (1 + FirstKept * GapGroupCycles);
      port_rate_restart[p] = 1'b1;
      port_start_delay[p] = int'(header - now - 1);
    end
    gap_restart_ports();
    feng_go = 1'b1;
    wait_until(cmd_cycle);
    check(obs_phase[2:0] == 3'd0, "commit not issued in phase 0");
    u_apb.request_commit();
    begin
      logic [CfgW-1:0] prior_cfg;
      prior_cfg = cfg_word(first, 96, LinkTimeout);
      while (obs_act_cfg[0+:CfgW] === prior_cfg && cycle < cmd_cycle + 400) @(posedge clk);
      act_cycle = (obs_act_cfg[0+:CfgW] === prior_cfg) ? -1 : cycle;
    end
    $display("load active in cycle %0d, planned %0d", act_cycle, load_cycle);
    check(act_cycle == load_cycle,
          $sformatf("load active in cycle %0d, the ports were placed for %0d", act_cycle,
                    load_cycle));
    await_commit(1'b1, 2000, status);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_RUNNING_BIT] && !status[`EUF_ST_HALTED_BIT],
          $sformatf("STATUS 0x%08h after the load, expected running", status));

    wait_traffic();
    for (int p = 0; p < P; p++) begin
      longint at;
      at = gap_beat_at(p, StartTs, FirstKept);
      $display("port %0d: group %0d begins in cycle %0d, %0d after the load", p, FirstKept, at,
               at - act_cycle);
      check(at == act_cycle + p,
            $sformatf("port %0d group %0d begins in cycle %0d, planned %0d", p, FirstKept, at,
                      act_cycle + p));
      check(gap_beat_at(p, StartTs, FirstKept - 1) < act_cycle,
            $sformatf("port %0d group %0d begins after the load", p, FirstKept - 1));
    end
    check_counters(1'b1, 1'b0);
    gap_check_errors();
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
  endtask

  // Pointer step into a full staging. Sources 0 and 1 send two frames at the strict rate, and
  // every X-engine is stopped from the start. Once the rings are full the pointer waits at group
  // q0, and the stall ends just after group q0 + 32 has begun, so that group overflows. From then
  // on the rounds run every 128 cycles and the groups arrive every 136, so each first cell into
  // the slot of the group that the last round carried comes 8 cycles later against that round
  // than the one before. Source p's first words are placed so that the first one at or after the
  // start t of its slot's round reaches the staging in t + offset[p]. The outcome of that group
  // follows from the read timing of a slot under release (interface specification, section
  // Staging and lateness): read 0 is made in t + 2, so a first word in t + 2 or earlier drops the
  // group with one OVERFLOW, and one in t + 3 or later keeps it, provided no link backpressure
  // delays the reads. Every other group follows from the same rules and the pointer changes seen
  // at tile 0, and every drop must be counted once.
  task automatic gap_step_run(int offset[2]);
    localparam int Frames = 2;
    localparam int Sources = P / 2;
    localparam int Slots = `EUF_STG_SLOTS;
    localparam int Read0Made = 2;
    euf_ref_model::cfg_t c;
    longint now;
    int phase_now;
    int delay[MaxPorts];
    int q0;
    longint target;
    int occupant[MaxPorts][Slots];
    longint round_at[int];  // start of the round of each group, by index from StartTs
    bit kept[MaxPorts][int];
    int lost_overflow[MaxPorts];
    int lost_late[MaxPorts];
    int placed_group[MaxPorts];
    int placed_count[MaxPorts];
    longint placed_offset[MaxPorts];
    int delivered;
    int zero_groups;
    int recv_expected;
    int masked_expected;
    int sent_total;
    bit [31:0] value;
    if (P != 4) $fatal(1, "test %s runs on the 2x2 array", test_name);
    c = make_cfg(1'b0, 1, 0, Channels, StartTs);
    watchdog_limit = 100000;
    reset_dut();
    start_run(c, 96, 65535);
    clear_plan();
    plan_streams(Sources, StartTs, Frames, c.fmt, Channels);
    predict_from_plan(c);
    euf_scoreboard::loss_allowed = 1'b1;

    // At the strict rate cell 0 of every group is sent back to back, so its first word reaches
    // the staging with its eighth beat, 7 cycles after the group's first beat.
    @(posedge clk);
    now = cycle;
    phase_now = int'(obs_phase[2:0]);
    for (int p = 0; p < Sources; p++) begin
      delay[p] = gap_delay_for_phase((offset[p] + 1) % 8, now, phase_now, 8);
      port_rate_restart[p] = 1'b1;
      port_start_delay[p] = delay[p];
    end
    gap_xeng_from = now + 1;
    gap_xeng_len = 64'd1_000_000;
    gap_xeng_ctl = 1'b1;
    gap_watch = 1'b1;
    gap_head_watch = 1'b1;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;

    // Rings full, pointer waiting
    wait_until(now + 20 * GapGroupCycles);
    q0 = gap_count(GAP_ROUND);
    check(gap_events.size() > 0 && gap_events[$].at < cycle - 500,
          "rounds still starting 20 groups into the X-engine stall");
    target = now + 2 + longint'(delay[0]) + longint'(GapGroupCycles * (q0 + Slots));
    $display("pointer waits at group %0d, group %0d of source 0 begins in cycle %0d", q0,
             q0 + Slots, target);
    check(target > cycle + 100, "the stall ends before the staging is full");
    gap_xeng_len = target + 8 - gap_xeng_from;

    wait_traffic();
    check(gap_beat_at(0, StartTs, q0 + Slots) == target &&
          gap_cell_at(0, StartTs, q0 + Slots) == target + `EUF_CELL_BEATS - 1,
          $sformatf("group %0d of source 0 began in cycle %0d, planned %0d", q0 + Slots,
                    gap_beat_at(0, StartTs, q0 + Slots), target));
    foreach (gap_events[e])
      if (gap_events[e].kind == GAP_ROUND)
        round_at[int'((gap_events[e].ts - StartTs) / 4) * GapGroups + gap_events[e].group] =
            gap_events[e].at;

    // Staging rules against the pointer in force at each first beat and first word
    for (int p = 0; p < Sources; p++) begin
      lost_overflow[p] = 0;
      lost_late[p] = 0;
      placed_group[p] = -1;
      placed_count[p] = 0;
      placed_offset[p] = -1;
      for (int s = 0; s < Slots; s++) occupant[p][s] = -1;
      for (int i = 0; i < Frames * GapGroups; i++) begin
        longint at;
        longint word;
        longint since;
        int pointer;
        int old;
        longint unsigned ts;
        ts = StartTs + longint'(4 * (i / GapGroups));
        at = gap_beat_at(p, ts, i % GapGroups);
        check(at >= 0, $sformatf("source %0d group %0d never began", p, i));
        pointer = gap_pointer_at(at, StartTs, 0, GapGroups);
        kept[p][i] = 1'b0;
        if (i < pointer) begin
          lost_late[p]++;
          continue;
        end
        word = gap_word_at(p, ts, i % GapGroups, 0);
        check(word >= 0, $sformatf("source %0d group %0d: no fourth beat of cell 0", p, i));
        pointer = gap_pointer_at(word, StartTs, 0, GapGroups);
        old = occupant[p][i%Slots];
        if (old >= pointer) begin
          lost_overflow[p]++;
          continue;
        end
        since = (old >= 0 && round_at.exists(old)) ? word - round_at[old] : -1;
        check(old < 0 || since >= 0,
              $sformatf("source %0d group %0d: slot's group %0d passed without a round", p, i,
                        old));
        if (since >= 0 && since < 8) begin
          placed_count[p]++;
          placed_group[p] = i;
          placed_offset[p] = since;
          $display("source %0d group %0d: first word at the staging in cycle %0d, t + %0d after the round of group %0d in its slot started in t",
                   p, i, word, since, old);
        end
        if (since >= 0 && since <= Read0Made) begin
          lost_overflow[p]++;
          continue;
        end
        // Every later cell must find its read made, which this case does not vary
        if (since >= 0 && since < 8 * 16) begin
          for (int j = 1; j < 16; j++) begin
            longint cell_word;
            cell_word = gap_word_at(p, ts, i % GapGroups, j);
            check(cell_word > gap_read_at(round_at[old], j),
                  $sformatf("source %0d group %0d: cell %0d reaches the staging in cycle %0d, read %0d earliest in %0d",
                            p, i, j, cell_word, j, gap_read_at(round_at[old], j)));
          end
        end
        kept[p][i] = 1'b1;
        occupant[p][i%Slots] = i;
      end
      $display("source %0d: %0d groups overflow, %0d late, by the staging rules", p,
               lost_overflow[p], lost_late[p]);
      exp_error[error_key(p, `EUF_TA_OVERFLOW)] = lost_overflow[p];
      exp_error[error_key(p, `EUF_TA_LATE)] = lost_late[p];
      check(lost_overflow[p] > 0, $sformatf("source %0d never overflowed", p));

      // The placement: one first word in the first slot of its slot's release, on its cycle
      check(placed_count[p] == 1 && placed_offset[p] == offset[p],
            $sformatf("source %0d: %0d first words in the first slot of a release, the last at t + %0d, planned one at t + %0d",
                      p, placed_count[p], placed_offset[p], offset[p]));
      if (placed_group[p] >= 0) begin
        longint unsigned placed_ts;
        placed_ts = StartTs + longint'(4 * (placed_group[p] / GapGroups));
        check(gap_word_at(p, placed_ts, placed_group[p] % GapGroups, 0) ==
              gap_cell_at(p, placed_ts, placed_group[p] % GapGroups),
              $sformatf("source %0d group %0d: cell 0 not sent back to back", p,
                        placed_group[p]));
        check(kept[p][placed_group[p]] == (offset[p] > Read0Made),
              $sformatf("source %0d group %0d at t + %0d: model %s it", p, placed_group[p],
                        offset[p], kept[p][placed_group[p]] ? "keeps" : "drops"));
      end
    end
    check(placed_group[0] >= 0 && placed_group[0] == placed_group[1],
          $sformatf("placed groups %0d and %0d, expected one group at both sources",
                    placed_group[0], placed_group[1]));

    // Reads of a release are late only under link backpressure, which a cell waiting past its
    // slot would show
    sent_total = 0;
    for (int p = 0; p < Sources; p++)
      for (int i = 0; i < Frames * GapGroups; i++) sent_total += kept[p][i] ? 16 : 0;
    $display("step: %0d heads injected, %0d outside their slot", gap_heads, gap_heads_late);
`ifndef EUF_TB_IDEAL
    check(gap_heads == sent_total,
          $sformatf("%0d heads injected, %0d cells kept", gap_heads, sent_total));
    check(gap_heads_late == 0,
          $sformatf("%0d heads outside their slot (link backpressure)", gap_heads_late));
`endif

    // Blocks and counters against those groups
    delivered = 0;
    zero_groups = 0;
    recv_expected = 0;
    masked_expected = 0;
    for (int i = 0; i < Frames * GapGroups; i++) begin
      bit [15:0] mask;
      bit [79:0] k;
      mask = '0;
      for (int p = 0; p < Sources; p++) mask[p] = kept[p][i];
      k = euf_scoreboard::group_key(StartTs + longint'(4 * (i / GapGroups)), 16 * (i % GapGroups));
      if (mask == '0) begin
        zero_groups++;
        check(!euf_scoreboard::group_mask.exists(k),
              $sformatf("group %0d lost at every source has blocks", i));
      end else begin
        delivered++;
        recv_expected += $countones(mask);
        masked_expected += Sources - $countones(mask);
        check(euf_scoreboard::group_mask.exists(k) && euf_scoreboard::group_blocks[k] == 16 &&
              euf_scoreboard::group_mask[k] == mask && euf_scoreboard::group_mask_any[k] == mask,
              $sformatf("group %0d: %0d blocks with mask %h to %h, expected 16 with %h", i,
                        euf_scoreboard::group_blocks.exists(k) ? euf_scoreboard::group_blocks[k] : 0,
                        euf_scoreboard::group_mask.exists(k) ? euf_scoreboard::group_mask[k] : 16'h0,
                        euf_scoreboard::group_mask_any.exists(k) ? euf_scoreboard::group_mask_any[k] : 16'h0,
                        mask));
      end
    end
    $display("step: %0d groups delivered, %0d lost at every source, %0d skips seen", delivered,
             zero_groups, gap_count(GAP_SKIP));
    u_apb.read_expect(`EUF_RA_ROUNDS, delivered, "ROUNDS against the groups kept");
    u_apb.read_expect(`EUF_RA_SKIPS, zero_groups, "SKIPS against the groups lost at every source");
    check(gap_count(GAP_ROUND) == delivered && gap_have_decisions == delivered,
          $sformatf("%0d rounds and %0d HAVE decisions seen at tile 0, %0d groups kept",
                    gap_count(GAP_ROUND), gap_have_decisions, delivered));
    check(gap_count(GAP_SKIP) == zero_groups,
          $sformatf("%0d skips seen at tile 0, %0d groups lost at every source",
                    gap_count(GAP_SKIP), zero_groups));
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      int sent;
      sent = 0;
      if (t < Sources) for (int i = 0; i < Frames * GapGroups; i++) sent += kept[t][i] ? 16 : 0;
      u_apb.read_tile(t, `EUF_TA_CELLS_SENT, value);
      check(value == sent, $sformatf("tile %0d CELLS_SENT %0d, expected %0d", t, value, sent));
      // Four blocks of each group reach every egress port
      u_apb.read_tile(t, `EUF_TA_CELLS_RECV, value);
      check(value == 4 * recv_expected && value == euf_scoreboard::mask_set[t],
            $sformatf("tile %0d CELLS_RECV %0d, expected %0d", t, value, 4 * recv_expected));
      u_apb.read_tile(t, `EUF_TA_MASKED, value);
      check(value == 4 * masked_expected && value == euf_scoreboard::mask_clear[t],
            $sformatf("tile %0d MASKED %0d, expected %0d", t, value, 4 * masked_expected));
    end
`endif
    gap_check_errors();
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
  endtask

  // First words at the round start and the cycle after, before read 0: dropped at both sources.
  task automatic test_gap_step();
    gap_step_run('{0, 1});
  endtask

  // First words in t + 3, the first cycle after read 0 is made, and in t + 4: kept.
  task automatic test_gap_step_after();
    gap_step_run('{3, 4});
  endtask

  // Frame jump. Every port ends frames 0 and 1 with tlast on the first beat of group 40, so
  // groups 0 to 39 are delivered and the rest of each frame is skipped. A port that has ended
  // its frame inside group 40 no longer expects it, so the pointer jumps to group 0 of the next
  // frame at the close of the round of group 39, ahead of the next header. The jump into frame 1
  // gives its distance from the start of that round. The header of frame 2 comes early in the
  // last round of frame 1, whose jump comes at the same distance, and each port holds back
  // group 0. Ports 0, 1 and 2 complete its first cell
  // in the last cycle of the old pointer, the first cycle of the new one and the cycle after,
  // and port 3 sends its first beat in the cycle after. That group is on time and must be kept.
  // Run 3 sends at the line rate, one beat in every cycle, so that the hold-back is exact.
  task automatic test_gap_jump();
    localparam int ShortGroups = 40;
    localparam int FullFrames = 2;
    localparam int HeaderAfter = 300;  // cycles from the start of the last round of a frame
    localparam int HeaderLead = 24;  // frame 2 header after the start of the last round of frame 1
    euf_ref_model::cfg_t c;
    longint now;
    longint round_at;
    longint round_first;  // start of the last round of frame 0
    longint planned_jump;
    longint header[2];
    longint jump_at[2];
    longint distance;
    int jumps;
    frame_t f;
    if (P != 4) $fatal(1, "test %s runs on the 2x2 array", test_name);
    c = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = 100000;
    reset_dut();
    start_run(c, 96, 65535);
    euf_ref_model::clear();
    for (int p = 0; p < P; p++) begin
      for (int g = 0; g < GapGroups; g++) begin
        euf_ref_model::set_held(p, frame_ts(0), g, g < ShortGroups);
        euf_ref_model::set_held(p, frame_ts(1), g, g < ShortGroups);
        for (int k = 0; k < FullFrames; k++) euf_ref_model::set_held(p, frame_ts(2 + k), g, 1'b1);
      end
      exp_error[error_key(p, `EUF_TA_LEN_ERR)] = 2;
    end
    euf_ref_model::predict(c);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
    gap_watch = 1'b1;
    u_mon.count_ready = 1'b1;
    round_at = 0;

    // Frames 0 and 1, short, one run each, every port in step
    for (int k = 0; k < 2; k++) begin
      @(posedge clk);
      now = cycle;
      header[k] = (k == 0) ? now + 16 : round_at + HeaderAfter;
      clear_plan();
      for (int p = 0; p < P; p++) begin
        f = normal_frame(frame_ts(k), 1'b0, Channels);
        f.length_delta = (2 + GapGroupBeats * ShortGroups) - (1 + 8 * Channels);
        plan[p].push_back(f);
        port_rate_restart[p] = 1'b1;
        port_start_delay[p] = int'(header[k] - now - 1);
      end
      check(header[k] > now, "short frame planned too late");
      gap_restart_ports();
      feng_go = 1'b1;
      while (gap_count(GAP_ROUND) < (k + 1) * ShortGroups && cycle < 60000) @(posedge clk);
      round_at = gap_events[$].at;
      if (k == 0) round_first = round_at;
      check(gap_events[$].ts == frame_ts(k) && gap_events[$].group == ShortGroups - 1,
            $sformatf("round %0d carries (%0h, %0d), expected group %0d of frame %0d",
                      gap_count(GAP_ROUND), gap_events[$].ts, gap_events[$].group,
                      ShortGroups - 1, k));
      gap_stop_engines();
      check(feng_header_cycle[0].size() == 1 && feng_header_cycle[0][0] == header[k],
            $sformatf("frame %0d header not in cycle %0d", k, header[k]));
    end
    jump_at[0] = -1;
    foreach (gap_events[i]) if (gap_events[i].kind == GAP_JUMP && jump_at[0] < 0) jump_at[0] = gap_events[i].at;
    distance = jump_at[0] - round_first;
    $display("jump into frame 1 in cycle %0d, %0d cycles after the last round of frame 0 began and %0d before the header of frame 1",
             jump_at[0], distance, header[1] - jump_at[0]);
    check(jump_at[0] > round_first && jump_at[0] < header[1],
          "no jump into frame 1 between the last round of frame 0 and the header of frame 1");

    // Frames 2 and 3, header in the last round of frame 1, group 0 held back to the jump
    @(posedge clk);
    now = cycle;
    planned_jump = round_at + distance;
    header[1] = round_at + HeaderLead;
    clear_plan();
    plan_streams(P, frame_ts(2), FullFrames, 1'b0, Channels);
    for (int p = 0; p < P; p++) begin
      plan[p][0].stall_group = 0;
      plan[p][0].stall_cycles = (p == P - 1) ? int'(planned_jump - header[1]) :
          int'(planned_jump - header[1]) + p - 1 - `EUF_CELL_BEATS;
      port_strict_rate[p] = 1'b0;
      port_start_delay[p] = int'(header[1] - now - 1);
    end
    check(header[1] > now, "frame 2 planned too late");
    gap_restart_ports();
    feng_go = 1'b1;

    wait_traffic();
    jumps = 0;
    jump_at[1] = -1;
    foreach (gap_events[i]) begin
      if (gap_events[i].kind == GAP_JUMP) begin
        jumps++;
        if (jumps == 2) jump_at[1] = gap_events[i].at;
      end
    end
    check(jumps == 2, $sformatf("%0d frame jumps seen, expected 2", jumps));
    $display("jump into frame 2 in cycle %0d, %0d cycles after its header", jump_at[1],
             jump_at[1] - header[1]);
    check(jump_at[1] == planned_jump,
          $sformatf("jump into frame 2 in cycle %0d, planned %0d", jump_at[1], planned_jump));
    for (int p = 0; p < P; p++) begin
      $display("port %0d: group 0 of frame 2 begins %0d cycles and has its first cell %0d cycles after the jump",
               p, gap_beat_at(p, frame_ts(2), 0) - jump_at[1],
               gap_cell_at(p, frame_ts(2), 0) - jump_at[1]);
      if (p == P - 1)
        check(gap_beat_at(p, frame_ts(2), 0) == jump_at[1] + 1,
              $sformatf("port %0d group 0 of frame 2 begins in cycle %0d, planned %0d", p,
                        gap_beat_at(p, frame_ts(2), 0), jump_at[1] + 1));
      else
        check(gap_cell_at(p, frame_ts(2), 0) == jump_at[1] + p - 1,
              $sformatf("port %0d first cell of frame 2 complete in cycle %0d, planned %0d", p,
                        gap_cell_at(p, frame_ts(2), 0), jump_at[1] + p - 1));
    end
    check_counters(1'b1, 1'b0);
    gap_check_errors();
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
  endtask

  // Staging woken after a pointer jump. At two sources and two egress ports tiles 2 and 3 are
  // idle and their staging clock is off, and ports 2 and 3 stay silent. With the fabric halted
  // after two frames a commit loads the pointer 16,384 spectra ahead, which empties every
  // staging, and the pointer moves on under traffic while tiles 2 and 3 stay gated. A commit
  // back to all sources and egress ports is written 60 cycles before the header of its START_TS
  // frame, which is the first beat that ports 2 and 3 ever send. Every group they send must be
  // kept, with no LATE, OVERFLOW or masked cell.
  task automatic test_gap_wake();
    localparam int FramesBefore = 2;
    localparam longint unsigned Jump = 64'h4000;
    localparam int Gap = 5000;  // idle cycles of ports 0 and 1 for the halt and the load
    localparam int FramesAfter = 4;  // two before the last commit's START_TS, two after
    localparam int CommitAhead = 60;  // CMD write to the header of ports 2 and 3
    localparam int ArmCycles = 24;  // CMD write to armed pending at the latest
    euf_ref_model::cfg_t first;
    euf_ref_model::cfg_t resumed;
    euf_ref_model::cfg_t full;
    euf_ref_model::cfg_t segment[$];
    logic [CfgW-1:0] expected_cfgs[$];
    longint unsigned ts;
    int group;
    int moved;
    longint go_cycle;
    longint header_cycle;
    longint commit_cycle;
    bit [31:0] status;
    frame_t f;
    if (P != 4) $fatal(1, "test %s runs on the 2x2 array", test_name);
    first = make_cfg(1'b0, 1, 1, Channels, StartTs);
    resumed = make_cfg(1'b0, 1, 1, Channels, frame_ts(FramesBefore) + Jump);
    full = make_cfg(1'b0, 0, 0, Channels, resumed.start_ts + 64'd8);
    segment = '{first, resumed, full};
    watchdog_limit = longint'(FramesBefore + FramesAfter + 3) * FrameCycles + Gap + 40000;
    mode_watch = 1'b1;
    reset_dut();
    start_run(first, 96, 65535);
    expected_cfgs.push_back(cfg_word(first, 96, 65535));

    // Ports 0 and 1 send two frames, pause and go on from the loaded pointer. Ports 2 and 3
    // start at START_TS of the last commit, in step with port 0.
    clear_plan();
    plan_streams(P / 2, StartTs, FramesBefore, 1'b0, Channels);
    for (int p = 0; p < P; p++) begin
      port_rate_restart[p] = 1'b1;
      for (int k = (p < P / 2) ? 0 : 2; k < FramesAfter; k++) begin
        f = normal_frame(resumed.start_ts + longint'(4 * k), 1'b0, Channels);
        if (p < P / 2 && k == 0) f.idle_before = Gap;
        plan[p].push_back(f);
      end
    end
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::pointer_load(frame_ts(FramesBefore), 0, resumed.start_ts);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);

    // Both port groups start from the same cycle. The header of frame k of port 0 after the
    // pause comes (2 + k) frames and the pause after its first header.
    @(posedge clk);
    go_cycle = cycle;
    header_cycle = go_cycle + 1 + longint'(FramesBefore + 2) * FrameCycles + Gap;
    for (int p = P / 2; p < P; p++) port_start_delay[p] = int'(header_cycle - go_cycle - 1);
    u_mon.count_ready = 1'b1;
    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    feng_go = 1'b1;

    // Halt once the first run has drained, then load the pointer
    wait_until(go_cycle + FramesBefore * FrameCycles + 1500);
    read_pointer(ts, group);
    check(ts == frame_ts(FramesBefore) && group == 0,
          $sformatf("pointer (%0h, %0d) after the first run, expected (%0h, 0)", ts, group,
                    frame_ts(FramesBefore)));
    gap_halt();
    commit_change(resumed, 96, 65535, 2000);
    expected_cfgs.push_back(cfg_word(resumed, 96, 65535));
    read_pointer(ts, group);
    check(ts == resumed.start_ts && group == 0,
          $sformatf("pointer (%0h, %0d) after the load, expected (%0h, 0)", ts, group,
                    resumed.start_ts));
    check(cycle < go_cycle + FramesBefore * FrameCycles + Gap,
          "pointer loaded after ports 0 and 1 resumed");

    // Last commit prepared, then written just ahead of the first header of ports 2 and 3
    u_apb.configure(1'b1, full.fmt, 0, 0, full.channels, full.start_ts, 96, 65535);
    wait_until(header_cycle - CommitAhead - 200);
    read_pointer(ts, group);
    moved = int'((ts - resumed.start_ts) / 4) * GapGroups + group;
    u_pmon.measure = 1'b0;
    $display("%0t pointer moved %0d groups from the load, to (%0h, %0d), with tiles 2 and 3 gated",
             $time, moved, ts, group);
    check(moved >= GapGroups, $sformatf("pointer moved only %0d groups from the load", moved));
    for (int t = P / 2; t < P; t++) begin
      $display("  tile %0d: staging enable high in %0d of %0d cycles before the last commit", t,
               u_pmon.enable_high[EnStg][t], u_pmon.window_cycles);
      check(u_pmon.enable_high[EnStg][t] * 100 <= u_pmon.window_cycles * IdlePercent,
            $sformatf("tile %0d staging enable high in %0d of %0d cycles", t,
                      u_pmon.enable_high[EnStg][t], u_pmon.window_cycles));
    end
    wait_until(header_cycle - CommitAhead);
    commit_cycle = cycle;
    u_apb.request_commit();
    await_commit(1'b1, 3 * FrameCycles, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, u_apb.ctrl_word(1'b1, full.fmt, 0, 0, full.channels),
                      "ACTIVE after the last commit");
    expected_cfgs.push_back(cfg_word(full, 96, 65535));
    for (int p = P / 2; p < P; p++) begin
      check(feng_header_cycle[p].size() > 0 && feng_header_cycle[p][0] == header_cycle,
            $sformatf("port %0d first header not in cycle %0d", p, header_cycle));
    end
    check(header_cycle > commit_cycle + ArmCycles,
          $sformatf("first header of ports 2 and 3 %0d cycles after the CMD write",
                    header_cycle - commit_cycle));
    $display("CMD write of the last commit in cycle %0d, first header of ports 2 and 3 in cycle %0d",
             commit_cycle, header_cycle);

    wait_traffic();
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    expect_no_events();
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  // Lower drain bound under traffic. Sources 0 and 1 send, and source 1 stops for good three
  // beats into group 20 of frame 0 and goes down after the link timeout, so every later block
  // waits for the drain bound with source 1 masked. The bound is 400 cycles, and a commit under
  // traffic lowers it to 96 from frame 1. Rounds closed under the old bound are still held when
  // the new one takes effect, and the difference exceeds two round times, so the first round
  // closed after the change passes its bound while the round closed before the change is still
  // held. With two sources a round takes eight cells of an egress ring, so the ring keeps the
  // rounds back to back at the old bound. 1,000 cycles after the change every X-engine stops
  // for 1,500 cycles. Every sample is checked against the model and every release against the
  // drain rule above.
  task automatic test_gap_drain_lower();
    localparam int Frames = 3;
    localparam int LinkTimeout = 512;
    localparam int Sources = P / 2;
    localparam int DeadPort = 1;
    localparam int DrainHigh = 400;
    localparam int DrainLow = 96;
    euf_ref_model::cfg_t next;
    longint go_cycle;
    longint change_cycle;
    bit [31:0] value;
    if (P != 4) $fatal(1, "test %s runs on the 2x2 array", test_name);
    cfg = make_cfg(1'b0, 1, 0, Channels, StartTs);
    next = make_cfg(1'b0, 1, 0, Channels, frame_ts(1));
    watchdog_limit = longint'(Frames + 3) * FrameCycles + 40000;
    reset_dut();
    start_run(cfg, DrainHigh, LinkTimeout);
    clear_plan();
    plan_streams(Sources, StartTs, Frames, cfg.fmt, Channels);
    plan[DeadPort][0].action = FRAME_DIE;
    plan[DeadPort][0].die_beat = 1 + GapGroupBeats * 20 + 3;
    random_skew(32);
    predict_from_plan(cfg);
    // The live source goes down once after its last frame. The dead one goes down once after it
    // stops and once more after the commit, which presumes every active source up again.
    for (int p = 0; p < Sources; p++)
      exp_error[error_key(p, `EUF_TA_LINK_DOWN)] = (p == DeadPort) ? 2 : 1;
    gap_drain_watch = 1'b1;
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    go_cycle = cycle;

    // Lower the bound from frame 1, once port 3 is down
    wait_until(go_cycle + 25 * GapGroupCycles + LinkTimeout);
`ifndef EUF_TB_IDEAL
    u_apb.read_tile(DeadPort, `EUF_TA_LINK_DOWN, value);
    check(value == 1, $sformatf("tile %0d LINK_DOWN %0d before the commit", DeadPort, value));
`endif
    commit_change(next, DrainLow, LinkTimeout);
    change_cycle = cycle;
    gap_xeng_from = change_cycle + 1000;
    gap_xeng_len = 1500;
    gap_xeng_ctl = 1'b1;
    $display("%0t bound lowered to %0d, X-engines stop from cycle %0d for %0d cycles", $time,
             DrainLow, gap_xeng_from, gap_xeng_len);

    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    $display("drain rule: %0d releases, %0d of incomplete blocks, earliest %0d cycles past the bound",
             gap_releases, gap_incomplete_releases, gap_slack_min);
    $display("drain rule: %0d changes of the bound seen at the tiles, %0d closed rounds held then, %0d rounds held back past their bound, sequencer full for at most %0d ready cycles",
             gap_drain_changes, gap_pending_at_change, gap_held_back, gap_full_max);
    check(gap_drain_errors == 0,
          $sformatf("%0d releases against the drain rule", gap_drain_errors));
    check(gap_drain_changes == P, $sformatf("bound changed %0d times at the tiles, expected %0d",
                                            gap_drain_changes, P));
    check(gap_pending_at_change > 0, "no closed round held when the bound was lowered");
    check(gap_held_back > 0, "no round past its bound held back by an older one");
    check(gap_incomplete_releases > 0, "no incomplete block released");
    check(gap_releases == euf_ref_model::predicted_blocks,
          $sformatf("%0d releases, %0d blocks predicted", gap_releases,
                    euf_ref_model::predicted_blocks));
  endtask

  // Staging woken after a walk of the pointer. As in test_gap_wake tiles 2 and 3 are idle and
  // ports 2 and 3 silent, but the pointer now moves 1,030 frames (4,120 spectra) under traffic
  // rather than by a load. After two frames ports 0 and 1 restart 1,030 frames ahead. Their
  // first frame there is a header error, the next one in sequence is one too but moves their
  // streams on, so the pointer jumps frame by frame, one per window, and the third is taken.
  // The commit back to all ports is written while the pointer still waits at frame 2, so it is
  // armed more than 4,096 spectra before its START_TS, and ports 2 and 3 begin at START_TS.
  // Every group they send must be kept.
  task automatic test_gap_wake_walk();
    localparam int Ahead = 1030;  // frames
    localparam int FramesFar = 5;  // frames of ports 0 and 1 from Ahead on
    euf_ref_model::cfg_t first;
    euf_ref_model::cfg_t full;
    euf_ref_model::cfg_t segment[$];
    logic [CfgW-1:0] expected_cfgs[$];
    longint go_cycle;
    longint header_cycle;
    longint commit_cycle;
    longint unsigned ts;
    int group;
    bit [31:0] status;
    frame_t f;
    if (P != 4) $fatal(1, "test %s runs on the 2x2 array", test_name);
    first = make_cfg(1'b0, 1, 1, Channels, StartTs);
    full = make_cfg(1'b0, 0, 0, Channels, frame_ts(Ahead + 3));
    segment = '{first, full};
    watchdog_limit = longint'(2 + FramesFar + 4) * FrameCycles;
    mode_watch = 1'b1;
    reset_dut();
    start_run(first, 96, 65535);
    expected_cfgs.push_back(cfg_word(first, 96, 65535));

    clear_plan();
    plan_streams(P / 2, StartTs, 2, 1'b0, Channels);
    for (int p = 0; p < P; p++) begin
      port_rate_restart[p] = 1'b1;
      for (int k = (p < P / 2) ? 0 : 3; k < FramesFar; k++) begin
        f = normal_frame(frame_ts(Ahead + k), 1'b0, Channels);
        if (p < P / 2 && k < 2) f.action = FRAME_REFUSED;
        plan[p].push_back(f);
      end
      if (p < P / 2) exp_error[error_key(p, `EUF_TA_HDR_ERR)] = 2;
    end
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);

    // Ports 2 and 3 send their first header with port 0's header at START_TS
    @(posedge clk);
    go_cycle = cycle;
    header_cycle = go_cycle + 1 + longint'(5) * FrameCycles;
    for (int p = P / 2; p < P; p++) port_start_delay[p] = int'(header_cycle - go_cycle - 1);
    u_mon.count_ready = 1'b1;
    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    feng_go = 1'b1;

    // Commit written while the pointer waits at frame 2
    wait_until(go_cycle + 2 * FrameCycles + 2000);
    read_pointer(ts, group);
    check(ts == frame_ts(2) && group == 0,
          $sformatf("pointer (%0h, %0d) at the commit, expected (%0h, 0)", ts, group,
                    frame_ts(2)));
    u_pmon.measure = 1'b0;
    for (int t = P / 2; t < P; t++) begin
      $display("  tile %0d: staging enable high in %0d of %0d cycles before the commit", t,
               u_pmon.enable_high[EnStg][t], u_pmon.window_cycles);
      check(u_pmon.enable_high[EnStg][t] * 100 <= u_pmon.window_cycles * IdlePercent,
            $sformatf("tile %0d staging enable high in %0d of %0d cycles", t,
                      u_pmon.enable_high[EnStg][t], u_pmon.window_cycles));
    end
    u_apb.configure(1'b1, full.fmt, 0, 0, full.channels, full.start_ts, 96, 65535);
    commit_cycle = cycle;
    u_apb.request_commit();
    await_commit(1'b1, 5 * FrameCycles, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, u_apb.ctrl_word(1'b1, full.fmt, 0, 0, full.channels),
                      "ACTIVE after the commit");
    expected_cfgs.push_back(cfg_word(full, 96, 65535));
    $display("%0t commit written in cycle %0d, applied, first header of ports 2 and 3 in cycle %0d",
             $time, commit_cycle, header_cycle);
    for (int p = P / 2; p < P; p++)
      check(feng_header_cycle[p].size() > 0 && feng_header_cycle[p][0] == header_cycle,
            $sformatf("port %0d first header not in cycle %0d", p, header_cycle));

    wait_traffic();
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b0);
    gap_check_errors();
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  `EUF_TOP_TEST("gap_load_back", test_gap_load_back())
  `EUF_TOP_TEST("gap_step", test_gap_step())
  `EUF_TOP_TEST("gap_step_after", test_gap_step_after())
  `EUF_TOP_TEST("gap_jump", test_gap_jump())
  `EUF_TOP_TEST("gap_wake", test_gap_wake())
  `EUF_TOP_TEST("gap_wake_walk", test_gap_wake_walk())
  `EUF_TOP_TEST("gap_drain_lower", test_gap_drain_lower())
