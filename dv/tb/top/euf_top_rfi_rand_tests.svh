  // EGRESS LATENCY AT 8 AND 16 SOURCES
  // A 4+4 run with detect and zero and an 8+8 run with rq and detect, at S = 8 or S = 16 into
  // 16 egress ports, on one skew. A header released into an empty sequencer must be valid
  // exactly 5 + min(S, 6) = 11 cycles after its release at 4+4 and 6 cycles at 8+8, and no
  // header of a busy port earlier. At S = 16 a block of 129 beats outlasts the 136 cycles
  // between groups at the full rate, so the F-engines idle in 15% of cycles to leave the
  // sequencer empty at most releases. No release may come less than 5 cycles after the tail
  // that completed its block.
  task automatic test_rfi_latency_sources(int scode);
    localparam int Frames = 2;
    euf_ref_model::cfg_t runs[2];
    string names[2];
    int skew[P];
    int idle_pct;
    int total;
    int at_limit;
    int shortest;
    int header_delay;
    if (P != 16) $fatal(1, "test %s needs the 4x4 array", test_name);
    runs[0] = ctl_cfg(1'b1, scode, 0, 1'b0, 1'b1, 1'b1);
    runs[1] = ctl_cfg(1'b0, scode, 0, 1'b1, 1'b1, 1'b0);
    names = '{"4+4, detect and zero", "8+8, rq and detect"};
    idle_pct = (scode == 0) ? 15 : 0;
    for (int p = 0; p < P; p++) skew[p] = $urandom % 33;
    watchdog_limit = 2 * (longint'(Frames + 2) * 8704 * 100 / (100 - idle_pct) + 40000);
    for (int run = 0; run < 2; run++) begin
      cfg = runs[run];
      $display("rfi latency at %0d sources, run %0d: %s", cfg.sources, run, ctl_name(cfg));
      reset_dut();
      ctl_forget();
      euf_scoreboard::clear();
      ctl_start_run(cfg);
      clear_plan();
      plan_streams(cfg.sources, StartTs, Frames, cfg.fmt, Channels);
      for (int p = 0; p < P; p++) begin
        port_start_delay[p] = skew[p];
        port_idle_pct[p] = idle_pct;
      end
      predict_from_plan(cfg);
      ctl_fill($sformatf("rfi_latency_s%0d_table_%0d", cfg.sources, run), 0, 16);
      ctl_egress_clear();
      ctl_latency_clear();
      ctl_tail_sources = cfg.sources;
      ctl_watch = 1'b1;
      feng_go = 1'b1;
      wait_traffic();
      ctl_watch = 1'b0;
      check_counters(1'b1, 1'b1);
      ctl_check_counters(1'b1, cfg.rq);

      header_delay = cfg.fmt ? 5 + ((cfg.sources < RfiStartFlits) ? cfg.sources : RfiStartFlits) :
          RfiHeaderDelay;
      total = 0;
      at_limit = 0;
      foreach (ctl_hdr_hist[d]) begin
        $display("  release to header %0d cycles: %0d blocks (sequencer empty)", d,
                 ctl_hdr_hist[d]);
        total += ctl_hdr_hist[d];
        if (d == header_delay) at_limit += ctl_hdr_hist[d];
      end
      $display("rfi latency at S = %0d (%s): %0d of %0d releases into an empty sequencer had the header %0d cycles later; %0d other releases, shortest %0d",
               cfg.sources, names[run], at_limit, total, header_delay, ctl_hdr_busy_count,
               ctl_hdr_busy_count ? ctl_hdr_busy_min : 0);
      check(total >= 100, $sformatf("S = %0d, %s: only %0d releases into an empty sequencer",
                                    cfg.sources, names[run], total));
      check(at_limit == total,
            $sformatf("S = %0d, %s: %0d of %0d headers not %0d cycles after their release",
                      cfg.sources, names[run], total - at_limit, total, header_delay));
      check(ctl_hdr_busy_count == 0 || ctl_hdr_busy_min >= header_delay,
            $sformatf("S = %0d, %s: a header %0d cycles after its release", cfg.sources,
                      names[run], ctl_hdr_busy_min));

      total = 0;
      at_limit = 0;
      shortest = 1 << 30;
      foreach (ctl_tail_hist[d]) begin
        total += ctl_tail_hist[d];
        if (d == RfiTailToRelease) at_limit += ctl_tail_hist[d];
        if (d < shortest) shortest = d;
      end
      $display("rfi latency at S = %0d (%s): %0d blocks completed by a tail, the earliest released %0d cycles after it, %0d at %0d cycles; %0d releases not matched to their tails",
               cfg.sources, names[run], total, shortest, at_limit, RfiTailToRelease,
               ctl_tail_unmatched);
      check(total >= 100, $sformatf("S = %0d, %s: only %0d blocks matched to their tails",
                                    cfg.sources, names[run], total));
      check(shortest >= RfiTailToRelease,
            $sformatf("S = %0d, %s: a release %0d cycles after the completing tail, at least %0d expected",
                      cfg.sources, names[run], shortest, RfiTailToRelease));
      check(ctl_tail_unmatched == 0,
            $sformatf("S = %0d, %s: %0d releases without their round's tails", cfg.sources,
                      names[run], ctl_tail_unmatched));
      euf_scoreboard::final_check(P, 1'b1);
      feng_go = 1'b0;
    end
    ctl_check_access_bound();
    check_monitors(1'b0);
  endtask

  // RANDOM RFI TRAFFIC
  // Every draw of the test comes from the seed named by +SEED_NAME, except the skew and the
  // cycle-by-cycle readiness of the X-engines, which take the simulator's seed.
  longint unsigned rfi_rand_state;
  int              rfi_rand_classes[string];  // table entries written, by kind

  function automatic int rfi_rand_draw(int range);
    rfi_rand_state = euf_tb_pkg::mix64(rfi_rand_state);
    return int'(rfi_rand_state % longint'(range));
  endfunction

  function automatic void rfi_rand_note(string kind);
    rfi_rand_classes[kind] = rfi_rand_classes.exists(kind) ? rfi_rand_classes[kind] + 1 : 1;
  endfunction

  // Force in one entry of six. Thresholds are zero, near the mean power of random 8+8 spectra
  // per source, small enough to catch every block, high enough for loud tones only, or any
  // 15-bit value. Gains are zero, small, unity in 4.12, large (clipping most components) or any
  // value in between.
  function automatic bit [31:0] rfi_rand_entry();
    int thr;
    int gain;
    bit forced;
    case (rfi_rand_draw(7))
      0, 1: begin
        thr = 0;
        rfi_rand_note("thr zero");
      end
      2, 3: begin
        thr = RfiThr88 - 400 + rfi_rand_draw(800);
        rfi_rand_note("thr near the mean");
      end
      4: begin
        thr = 1 + rfi_rand_draw(2000);
        rfi_rand_note("thr small");
      end
      5: begin
        thr = 20000 + rfi_rand_draw(12768);
        rfi_rand_note("thr high");
      end
      default: begin
        thr = rfi_rand_draw(32768);
        rfi_rand_note("thr any");
      end
    endcase
    case (rfi_rand_draw(6))
      0: begin
        gain = 0;
        rfi_rand_note("gain zero");
      end
      1: begin
        gain = 1 + rfi_rand_draw(16'h00FF);
        rfi_rand_note("gain small");
      end
      2: begin
        gain = 16'h1000;
        rfi_rand_note("gain unity");
      end
      3: begin
        gain = 16'h2000 + rfi_rand_draw(16'hE000);
        rfi_rand_note("gain large");
      end
      default: begin
        gain = 16'h0100 + rfi_rand_draw(16'h1F00);
        rfi_rand_note("gain between");
      end
    endcase
    forced = (rfi_rand_draw(6) == 0);
    if (forced) rfi_rand_note("force");
    return ctl_word(forced, thr, gain);
  endfunction

  // One entry at one tile. The monitor of the table writes reports it to the model.
  task automatic rfi_rand_write(int tile, int index, bit [31:0] value);
    u_apb.write_tile(tile, `EUF_TA_RFI_INDEX, 32'(index));
    u_apb.write_tile(tile, `EUF_TA_RFI_ENTRY, value);
    ctl_table_writes++;
  endtask

  // Entries written under traffic belong to a block of a group 16 to 40 groups ahead of the
  // round that tile 0 last started. That block's release in the previous frame lies 24 groups
  // or more behind the round, and its next one at least 16 groups ahead, so no release meets
  // the write and every block has exactly one table value.
  task automatic rfi_rand_writes(euf_ref_model::cfg_t c, int count);
    int tile, group, chan;
    for (int k = 0; k < count; k++) begin
      tile = rfi_rand_draw(c.egress);
      group = (int'(obs_rnd_group) + 16 + rfi_rand_draw(25)) % (c.channels / 16);
      chan = 16 * group + tile + c.egress * rfi_rand_draw(16 / c.egress);
      rfi_rand_write(tile, euf_ref_model::rfi_index(c, chan), rfi_rand_entry());
    end
  endtask

  // X-engine backpressure per port, drawn by the test and applied at the start of traffic.
  bit          rfi_rand_xeng_go = 1'b0;
  ready_mode_e rfi_rand_xeng_mode[P];
  int          rfi_rand_xeng_pct[P];
  longint      rfi_rand_xeng_on[P];
  longint      rfi_rand_xeng_off[P];
  longint      rfi_rand_xeng_start[P];
  longint      rfi_rand_xeng_len[P];

  for (genvar p = 0; p < P; p++) begin : gen_rfi_rand_xeng
    initial begin
      wait (rfi_rand_xeng_go);
      gen_port[p].u_xeng.random_pct = rfi_rand_xeng_pct[p];
      gen_port[p].u_xeng.burst_on = rfi_rand_xeng_on[p];
      gen_port[p].u_xeng.burst_off = rfi_rand_xeng_off[p];
      gen_port[p].u_xeng.stall_start = rfi_rand_xeng_start[p];
      gen_port[p].u_xeng.stall_cycles = rfi_rand_xeng_len[p];
      gen_port[p].u_xeng.mode = rfi_rand_xeng_mode[p];
    end
  end

  // Every source into every egress port at 8+8, the F-engines idle in 25% of cycles, a frame
  // apart, so that a group takes about 181 cycles. The backpressure drawn leaves every port at
  // least 83% of cycles ready outside one stall of at most 1,200 cycles, which covers the 129
  // beats of a 16-source block (4 x 33 beats at 2x2) per group with room to work off the stall.
  // Each frame has its own rq, detect and zero, committed during the frame before, and table
  // entries are written before the traffic and in every frame. Loud tones sit on random
  // channels of random sources. Every block is checked against the model, and at the end every
  // tile's DETECTED, FORCED and SATURATED, the RFI cause and the interrupt line.
  task automatic test_rfi_random(int frames, string default_seed);
    localparam int IdlePct = 25;
    localparam int Tones = 48;
    localparam int WritesPerFrame = 24;
    int amplitudes[10];
    string seed_name;
    euf_ref_model::cfg_t segment[$];
    logic [CfgW-1:0] expected_cfgs[$];
    euf_ref_model::cfg_t c;
    int bits;
    int order[8];
    int first_mode;
    longint frame_cycles;
    if (!$value$plusargs("SEED_NAME=%s", seed_name)) seed_name = default_seed;
    $display("random RFI traffic on seed %s, %0d frames", seed_name, frames);
    rfi_rand_state = seed_of_name(seed_name);
    data_seed = seed_of_name({seed_name, "_spectra"});
    rfi_rand_classes.delete();

    // Tones
    amplitudes = '{127, -128, 100, -100, 60, -45, 20, -20, 9, -3};
    rfi_tone_clear();
    for (int k = 0; k < Tones; k++)
      rfi_tone(rfi_rand_draw(P), rfi_rand_draw(Channels), amplitudes[rfi_rand_draw(10)]);

    // One configuration per frame, the combinations of rq, detect and zero in a shuffled order,
    // so that every frame changes at least one of them
    foreach (order[k]) order[k] = k;
    for (int k = 7; k > 0; k--) begin
      int other;
      int swap;
      other = rfi_rand_draw(k + 1);
      swap = order[k];
      order[k] = order[other];
      order[other] = swap;
    end
    for (int i = 0; i < frames; i++) begin
      bits = order[i%8];
      c = ctl_cfg(1'b0, 0, 0, bits[0], bits[1], bits[2],
                  StartTs + longint'(i) * longint'(tsamples(1'b0)));
      segment.push_back(c);
      $display("frame %0d: %s", i, ctl_name(c));
    end

    frame_cycles = longint'(frame_cycles_of(Channels)) * 100 / (100 - IdlePct);
    watchdog_limit = longint'(frames + 3) * frame_cycles + 100000;
    mode_watch = 1'b1;
    reset_dut();
    ctl_forget();
    ctl_start_run(segment[0]);
    expected_cfgs.push_back(ctl_cfg_word(segment[0], 96, 65535));
    clear_plan();
    for (int p = 0; p < P; p++) begin
      port_idle_pct[p] = IdlePct;
      foreach (segment[i]) plan[p].push_back(normal_frame(segment[i].start_ts, 1'b0, Channels));
    end
    random_skew(32);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);

    // Entries of groups 0 to 3 at every tile, one run of consecutive entries each
    for (int t = 0; t < P; t++) begin
      u_apb.write_tile(t, `EUF_TA_RFI_INDEX, 32'(euf_ref_model::rfi_index(segment[0], t)));
      for (int k = 0; k < 4 * 16 / (P / 2); k++) begin
        u_apb.write_tile(t, `EUF_TA_RFI_ENTRY, rfi_rand_entry());
        ctl_table_writes++;
      end
    end

    // Backpressure, the four patterns in turn from a drawn port
    first_mode = rfi_rand_draw(4);
    for (int p = 0; p < P; p++) begin
      rfi_rand_xeng_pct[p] = 0;
      rfi_rand_xeng_on[p] = 1;
      rfi_rand_xeng_off[p] = 0;
      rfi_rand_xeng_start[p] = 0;
      rfi_rand_xeng_len[p] = 0;
      case ((p + first_mode) % 4)
        0: rfi_rand_xeng_mode[p] = READY_ALWAYS;
        1: begin
          rfi_rand_xeng_mode[p] = READY_RANDOM;
          rfi_rand_xeng_pct[p] = 5 + rfi_rand_draw(11);
        end
        2: begin
          rfi_rand_xeng_mode[p] = READY_BURST;
          rfi_rand_xeng_on[p] = 40 + rfi_rand_draw(41);
          rfi_rand_xeng_off[p] = 2 + rfi_rand_draw(7);
        end
        default: begin
          rfi_rand_xeng_mode[p] = READY_LONG_STALL;
          rfi_rand_xeng_start[p] = cycle + 2000 + rfi_rand_draw(int'(frame_cycles) * (frames - 1));
          rfi_rand_xeng_len[p] = 300 + rfi_rand_draw(901);
        end
      endcase
      $display("X-engine %0d: %s, %0d%% low, bursts %0d on %0d off, stall %0d cycles from %0d", p,
               rfi_rand_xeng_mode[p].name(), rfi_rand_xeng_pct[p], rfi_rand_xeng_on[p],
               rfi_rand_xeng_off[p], rfi_rand_xeng_len[p], rfi_rand_xeng_start[p]);
    end

    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'h1FF);
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, 32'h1 << `EUF_IRQ_RFI);
    ctl_egress_clear();
    u_mon.count_ready = 1'b1;
    rfi_rand_xeng_go = 1'b1;
    feng_go = 1'b1;

    // Each commit is written once the one before has taken effect, after the frame's table
    // writes, so it is armed a good part of a frame before its START_TS.
    for (int i = 1; i < frames; i++) begin
      rfi_rand_writes(segment[i-1], WritesPerFrame);
      for (int p = 0; p < P; p++)
        check(feng_frames[p] < i,
              $sformatf("port %0d finished frame %0d before commit %0d was written", p, i - 1, i));
      ctl_commit(segment[i], 3 * frame_cycles);
      expected_cfgs.push_back(ctl_cfg_word(segment[i], 96, 65535));
    end
    rfi_rand_writes(segment[frames-1], WritesPerFrame);

    wait_traffic();
    foreach (rfi_rand_classes[kind])
      $display("table entries written: %0d with %s", rfi_rand_classes[kind], kind);
    $display("table writes: %0d", ctl_table_writes);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    expect_no_events();
    rfi_expect_counters();
    ctl_check_counters(1'b1, 1'b1);
    check(euf_scoreboard::rq_blocks_seen.sum() > 0, "no requantized block seen");
    check(ctl_zeroed.sum() > 0, "no flagged block zeroed");
    check(ctl_flagged.sum() > ctl_zeroed.sum(), "no flagged block left with its data");
    check_activations(expected_cfgs);
    check_monitors(1'b0);
  endtask

  `EUF_TOP_TEST("rfi_latency_s8", test_rfi_latency_sources(1))
  `EUF_TOP_TEST("rfi_latency_s16", test_rfi_latency_sources(0))
  `EUF_TOP_TEST("rfi_random", test_rfi_random((P > 4) ? 6 : 8, $sformatf("top_rfi_random_%0dx%0d", MeshX, MeshY)))
