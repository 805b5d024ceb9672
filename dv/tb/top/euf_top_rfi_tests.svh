  // RFI TABLE ENTRIES
  function automatic bit [31:0] rfi_word(int thr, int gain, bit forced);
    bit [31:0] w;
    w = '0;
    w[`EUF_RT_GAIN_LSB+:`EUF_RT_GAIN_W] = 16'(gain);
    w[`EUF_RT_THR_LSB+:`EUF_RT_THR_W] = 15'(thr);
    w[`EUF_RT_FORCE_BIT] = forced;
    return w;
  endfunction

  // Writes a channel's entry at the tile that emits it.
  task automatic rfi_set(euf_ref_model::cfg_t c, int chan, bit [31:0] value);
    int tile;
    tile = (chan % 16) % c.egress;
    u_apb.write_tile(tile, `EUF_TA_RFI_INDEX, 32'(euf_ref_model::rfi_index(c, chan)));
    u_apb.write_tile(tile, `EUF_TA_RFI_ENTRY, value);
  endtask

  // Threshold at which a block's power just reaches thr x n x 64.
  function automatic int thr_at(euf_ref_model::cfg_t c, longint unsigned ts, int chan,
                                bit [15:0] mask);
    longint power;
    power = euf_ref_model::power_of(c, ts, chan, mask);
    return int'(power / (longint'($countones(mask)) * 64));
  endfunction

  function automatic bit [15:0] all_sources(euf_ref_model::cfg_t c);
    return 16'((32'h1 << c.sources) - 1);
  endfunction

  // RUN STEPS
  // The model's table is cleared by the prediction, so a test predicts before it writes the
  // table, and sets its tones before either.
  task automatic rfi_begin(euf_ref_model::cfg_t c, int frames, string seed, int drain = 96,
                           int lto = 65535);
    data_seed = seed_of_name(seed);
    rfi_tone_clear();
    reset_dut();
    start_run(c, drain, lto);
    clear_plan();
    plan_streams(c.sources, c.start_ts, frames, c.fmt, c.channels);
  endtask

  task automatic rfi_go();
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, 32'h1 << `EUF_IRQ_RFI);
    feng_go = 1'b1;
    wait_traffic();
  endtask

  // DETECTED, FORCED and SATURATED of every tile, the RFI cause and the interrupt line.
  task automatic rfi_expect_counters();
    bit [31:0] value;
    int flagged;
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_DETECTED, value);
      check(value == euf_ref_model::exp_detected[t],
            $sformatf("tile %0d DETECTED %0d, expected %0d", t, value,
                      euf_ref_model::exp_detected[t]));
      u_apb.read_tile(t, `EUF_TA_FORCED, value);
      check(value == euf_ref_model::exp_forced[t],
            $sformatf("tile %0d FORCED %0d, expected %0d", t, value, euf_ref_model::exp_forced[t]));
      u_apb.read_tile(t, `EUF_TA_SATURATED, value);
      check(value == euf_ref_model::exp_saturated[t],
            $sformatf("tile %0d SATURATED %0d, expected %0d", t, value,
                      euf_ref_model::exp_saturated[t]));
    end
    flagged = euf_ref_model::exp_flag_total;
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value[`EUF_IRQ_RFI] == (flagged != 0),
          $sformatf("IRQ_STATUS 0x%08h with %0d flagged blocks", value, flagged));
    check(irq === (flagged != 0), $sformatf("irq %b with only RFI enabled and %0d flagged blocks",
                                            irq, flagged));
    check(euf_ref_model::rfi_ambiguous.sum() == 0,
          $sformatf("%0d blocks matched table entries with other counts",
                    euf_ref_model::rfi_ambiguous.sum()));
    $display("rfi: %0d blocks flagged (%0d detected, %0d forced), %0d components clipped",
             flagged, euf_ref_model::exp_detected.sum(), euf_ref_model::exp_forced.sum(),
             euf_ref_model::exp_saturated.sum());
  endtask

  task automatic rfi_end(bit check_errors);
    check_counters(1'b1, check_errors);
    rfi_expect_counters();
    check_monitors(1'b0);
  endtask

  // The header flag of a block as the scoreboard saw it.
  task automatic expect_flag(euf_ref_model::cfg_t c, longint unsigned ts, int chan, bit flag,
                             string what);
    int seen;
    seen = euf_scoreboard::seen_flag((chan % 16) % c.egress, ts, chan);
    check(seen == int'(flag), $sformatf("%s: block ts %0h chan %0d flag %0d, expected %0d", what,
                                        ts, chan, seen, flag));
  endtask

  // MODEL SELF-CHECK
  // Hand values of the requantizer, the rq mapping, the table ordering rule and the detector.
  task automatic test_rfi_model();
    int y;
    bit clipped;
    int cases[][4];
    euf_ref_model::rfi_entry_q_t list;
    euf_ref_model::block_t b;
    int errors;

    // x, gain, y, clipped
    cases = '{
      '{1, 'h0800, 1, 0}, '{-1, 'h0800, -1, 0}, '{3, 'h0800, 2, 0}, '{-3, 'h0800, -2, 0},
      '{13, 'h0800, 7, 0}, '{-13, 'h0800, -7, 0}, '{15, 'h0800, 7, 1}, '{-15, 'h0800, -7, 1},
      '{-14, 'h0800, -7, 0}, '{120, 'h0100, 7, 1}, '{119, 'h0100, 7, 0}, '{-119, 'h0100, -7, 0},
      '{-128, 'h0100, -7, 1}, '{8, 'h0100, 1, 0}, '{-8, 'h0100, -1, 0}, '{7, 'h0100, 0, 0},
      '{-7, 'h0100, 0, 0}, '{127, 'h0000, 0, 0}, '{127, 'h1000, 7, 1}, '{-7, 'h1000, -7, 0},
      '{7, 'h1000, 7, 0}, '{-8, 'h1000, -7, 1}, '{1, 'hFFFF, 7, 1}, '{-1, 'hFFFF, -7, 1},
      '{0, 'hFFFF, 0, 0}, '{2, 'h1800, 3, 0}, '{-2, 'h1800, -3, 0}, '{5, 'h1800, 7, 1},
      '{-5, 'h1800, -7, 1}, '{-128, 'hFFFF, -7, 1}
    };
    foreach (cases[i]) begin
      y = euf_ref_model::requant(cases[i][0], cases[i][1], clipped);
      check(y == cases[i][2] && clipped == cases[i][3][0],
            $sformatf("requant %0d x 0x%04h: %0d clipped %0d, expected %0d clipped %0d",
                      cases[i][0], cases[i][1], y, clipped, cases[i][2], cases[i][3]));
    end
    check(euf_ref_model::requant_sample(16'hFD05, 16'h1000) == 8'hD5, "requantized sample layout");

    for (int sc = 0; sc < 3; sc++)
    for (int ec = 0; ec < 2; ec++) begin
      euf_ref_model::cfg_t c;
      c = make_cfg(1'b0, sc, ec, Channels, 0);
      c.rq = 1'b1;
      errors = euf_ref_model::mapping_errors(c);
      check(errors == 0, $sformatf("rq mapping scode %0d ecode %0d: %0d errors", sc, ec, errors));
      check(euf_ref_model::block_beats(c) == 1 + 4 * c.sources, "rq block length");
    end

    // Table ordering: before the setup phase old, from PREADY new, either in between.
    euf_ref_model::rfi_reset();
    euf_ref_model::rfi_write(1, 5, 32'hA, 100, 110);
    euf_ref_model::rfi_write(1, 5, 32'hB, 200, 210);
    euf_ref_model::rfi_write(1, 5, 32'hA, 100, 110);
    check(euf_ref_model::rfi_writes[1*65536+5].size() == 2, "a repeated record is ignored");
    list = euf_ref_model::rfi_candidates(1, 5, 99, 1'b1);
    check(list.size() == 1 && list[0] == 32'h1000, "release before the setup phase");
    list = euf_ref_model::rfi_candidates(1, 5, 100, 1'b1);
    check(list.size() == 2 && list[0] == 32'h1000 && list[1] == 32'hA, "release at the setup");
    list = euf_ref_model::rfi_candidates(1, 5, 109, 1'b1);
    check(list.size() == 2 && list[1] == 32'hA, "release before PREADY");
    list = euf_ref_model::rfi_candidates(1, 5, 110, 1'b1);
    check(list.size() == 1 && list[0] == 32'hA, "release at PREADY");
    list = euf_ref_model::rfi_candidates(1, 5, 205, 1'b1);
    check(list.size() == 2 && list[0] == 32'hA && list[1] == 32'hB, "second write in progress");
    list = euf_ref_model::rfi_candidates(1, 5, 300, 1'b1);
    check(list.size() == 1 && list[0] == 32'hB, "after both writes");
    list = euf_ref_model::rfi_candidates(1, 6, 300, 1'b1);
    check(list.size() == 1 && list[0] == 32'h1000, "another entry keeps the default");
    list = euf_ref_model::rfi_candidates(2, 5, 300, 1'b1);
    check(list.size() == 1 && list[0] == 32'h1000, "another tile keeps the default");
    euf_ref_model::rfi_write_open(1, 5, 32'hC, 400);
    list = euf_ref_model::rfi_candidates(1, 5, 405, 1'b1);
    check(list.size() == 2 && list[1] == 32'hC, "open write, release after its setup");
    euf_ref_model::rfi_write(1, 5, 32'hC, 400, 420);
    euf_ref_model::rfi_write_close(1, 5, 400, 420, 1'b1);
    list = euf_ref_model::rfi_candidates(1, 5, 420, 1'b1);
    check(list.size() == 1 && list[0] == 32'hC, "closed write at its PREADY");
    euf_ref_model::rfi_write_open(1, 5, 32'hD, 500);
    euf_ref_model::rfi_write_close(1, 5, 500, 510, 1'b0);
    list = euf_ref_model::rfi_candidates(1, 5, 505, 1'b1);
    check(list.size() == 1 && list[0] == 32'hC, "refused write removed");
    euf_ref_model::rfi_reset();
    list = euf_ref_model::rfi_candidates(1, 5, 300, 1'b1);
    check(list.size() == 1 && list[0] == 32'h1000, "reset restores the default");

    // Detector on a toned block: every component 20, so Pw = S x 128 x 400.
    b.cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    b.cfg.detect = 1'b1;
    b.ts = StartTs;
    b.chan = 37;
    b.mask = all_sources(b.cfg);
    for (int s = 0; s < P; s++) rfi_tone(s, 37, 20);
    check(euf_ref_model::block_power(b) == longint'(P) * 128 * 400, "toned block power");
    b = euf_ref_model::rfi_decided(b, rfi_word(800, 'h1000, 1'b0));
    check(b.rfi_detected && b.rfi_flag, "power equal to thr x n x 64 is detected");
    b = euf_ref_model::rfi_decided(b, rfi_word(801, 'h1000, 1'b0));
    check(!b.rfi_detected && !b.rfi_flag, "power below thr x n x 64 is not detected");
    b = euf_ref_model::rfi_decided(b, rfi_word(0, 'h1000, 1'b0));
    check(!b.rfi_flag, "threshold zero never detects");
    b = euf_ref_model::rfi_decided(b, rfi_word(801, 'h1000, 1'b1));
    check(!b.rfi_detected && b.rfi_flag, "force alone flags");
    b.mask = '0;
    b = euf_ref_model::rfi_decided(b, rfi_word(1, 'h1000, 1'b0));
    check(!b.rfi_detected, "n = 0 never detects");
    b.mask = all_sources(b.cfg);
    b.cfg.detect = 1'b0;
    b = euf_ref_model::rfi_decided(b, rfi_word(800, 'h1000, 1'b0));
    check(!b.rfi_flag, "detect clear never detects");

    // Tone saturation and a zeroed rq block.
    rfi_tone(0, 40, 300);
    rfi_tone(1, 40, -300);
    check(data_beat(0, StartTs, 1'b0, 8 * 40 + 3) == {16{8'h7F}}, "tone saturates at +127");
    check(data_beat(1, StartTs, 1'b1, 8 * 40 + 3) == {32{4'h8}}, "tone saturates at -8");
    b.cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    b.cfg.rq = 1'b1;
    b.cfg.zero = 1'b1;
    b.chan = 40;
    b.mask = 16'h0003;
    b = euf_ref_model::rfi_decided(b, rfi_word(0, 'h1000, 1'b1));
    check(b.rfi_saturated == 2 * 128, "clipped components of the two saturated tones");
    check(euf_ref_model::block_beat(b, 1) == '0, "zeroed rq beat");
    check(euf_ref_model::block_beat(b, 0)[101:96] == 6'b110001, "header fmt, flag and rq bits");
    b.cfg.zero = 1'b0;
    check(euf_ref_model::block_beat(b, 1) == {16{8'h77}}, "requantized +127 tone");
    check(euf_ref_model::block_beat(b, 2) == {16{8'h99}}, "requantized -128 tone");
    rfi_tone_clear();

    // Scoreboard probe: a forced rq block whose header lacks the flag, one with a data beat off
    // by one bit, and a correct one. The first two must be counted bad.
    begin
      euf_ref_model::block_t probe;
      bit [127:0] beat;
      bit [31:0] forced;
      bit watch;
      watch = euf_scoreboard::release_watch;
      euf_scoreboard::release_watch = 1'b0;
      euf_ref_model::clear();
      euf_scoreboard::clear();
      forced = rfi_word(0, 'h0C00, 1'b1);
      euf_ref_model::rfi_write(0, 0, forced, 0, 0);
      probe.cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
      probe.cfg.rq = 1'b1;
      probe.port = 0;
      probe.chan = 0;
      probe.mask = all_sources(probe.cfg);
      for (int k = 0; k < 3; k++) begin
        probe.ts = StartTs + 4 * k;
        euf_ref_model::expected[0].push_back(probe);
      end
      for (int k = 0; k < 3; k++) begin
        probe.ts = StartTs + 4 * k;
        for (int d = 0; d < euf_ref_model::block_beats(probe.cfg); d++) begin
          beat = euf_ref_model::block_beat(euf_ref_model::rfi_decided(probe, forced), d);
          if (k == 0 && d == 0) beat[100] = 1'b0;
          if (k == 1 && d == 3) beat[9] = ~beat[9];
          euf_scoreboard::beat(0, beat, d == euf_ref_model::block_beats(probe.cfg) - 1);
        end
      end
      check(euf_scoreboard::blocks_bad[0] == 2 && euf_scoreboard::blocks_ok[0] == 1,
            $sformatf("scoreboard probe: %0d bad and %0d good blocks, expected 2 and 1",
                      euf_scoreboard::blocks_bad[0], euf_scoreboard::blocks_ok[0]));
      check(euf_ref_model::exp_forced[0] == 3, "forced probe blocks counted");
      euf_scoreboard::clear();
      euf_ref_model::clear();
      euf_scoreboard::release_watch = watch;
    end
    euf_scoreboard::lenient = 1'b1;
  endtask

  // DETECTION
  // Channels toned at every source sit exactly at their threshold or one step above it, and
  // channels with one toned source or random data just above or below their power in frame 0.
  task automatic test_rfi_detect(bit fmt, bit detect);
    int amplitude;
    int loud;
    int exact;
    int chans[6];
    int thr[6];
    bit want[6];
    int frames;
    // One frame at 4x4 keeps the run short, and the 2x2 runs add the second frame.
    frames = (P > 4) ? 1 : 2;
    cfg = make_cfg(fmt, 0, 0, Channels, StartTs);
    cfg.detect = detect;
    rfi_begin(cfg, frames, fmt ? "rfi_detect_44" : "rfi_detect_88");
    amplitude = fmt ? 5 : 20;
    loud = (P > 4) ? 7 : 1;
    chans = '{49, 50, 83, 84, 100, 101};
    for (int s = 0; s < cfg.sources; s++) begin
      rfi_tone(s, chans[0], amplitude);
      rfi_tone(s, chans[1], -amplitude);
    end
    rfi_tone(loud, chans[2], fmt ? 7 : 90);
    rfi_tone(loud, chans[3], fmt ? -8 : -90);
    exact = thr_at(cfg, StartTs, chans[0], all_sources(cfg));
    check(euf_ref_model::power_of(cfg, StartTs, chans[0], all_sources(cfg)) ==
          longint'(exact) * cfg.sources * 64, "toned channel sits exactly on a threshold step");
    thr = '{exact, exact + 1, 0, 0, 0, 0};
    for (int k = 2; k < 6; k++) thr[k] = thr_at(cfg, StartTs, chans[k], all_sources(cfg));
    thr[3] += 1;
    thr[5] += 1;
    want = '{detect, 1'b0, detect, 1'b0, detect, 1'b0};
    predict_from_plan(cfg);
    for (int k = 0; k < 6; k++) rfi_set(cfg, chans[k], rfi_word(thr[k], 'h1000, 1'b0));
    rfi_go();
    for (int k = 0; k < 6; k++) begin
      expect_flag(cfg, StartTs, chans[k], want[k], "frame 0");
      if (k < 2 && frames > 1)
        expect_flag(cfg, StartTs + tsamples(fmt), chans[k], want[k], "frame 1");
    end
    check(euf_ref_model::exp_detected.sum() >= (detect ? 2 + frames : 0), "detections aimed at");
    if (!detect) check(euf_ref_model::exp_flag_total == 0, "no flag with detect clear");
    rfi_end(1'b1);
  endtask

  // FORCE
  // Force alone, force with a detection (counted as detected) and a detection alone.
  task automatic test_rfi_force(bit detect);
    int chans[4];
    bit [31:0] entries[4];
    int thr;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    cfg.detect = detect;
    rfi_begin(cfg, 2, "rfi_force_a");
    chans = '{33, 34, 35, 36};
    for (int c = 1; c < 4; c++)
      for (int s = 0; s < cfg.sources; s++) rfi_tone(s, chans[c], 30);
    thr = thr_at(cfg, StartTs, chans[1], all_sources(cfg));
    entries = '{rfi_word(0, 'h1000, 1'b1), rfi_word(thr, 'h1000, 1'b1),
                rfi_word(thr + 1, 'h1000, 1'b1), rfi_word(thr, 'h1000, 1'b0)};
    predict_from_plan(cfg);
    for (int k = 0; k < 4; k++) rfi_set(cfg, chans[k], entries[k]);
    rfi_go();
    for (int f = 0; f < 2; f++) begin
      for (int k = 0; k < 3; k++)
        expect_flag(cfg, StartTs + 4 * f, chans[k], 1'b1, "forced channel");
      expect_flag(cfg, StartTs + 4 * f, chans[3], detect, "detected channel");
    end
    check(euf_ref_model::exp_forced.sum() == (detect ? 4 : 6),
          $sformatf("blocks flagged by force alone: %0d", euf_ref_model::exp_forced.sum()));
    check(euf_ref_model::exp_detected.sum() == (detect ? 4 : 0),
          $sformatf("blocks detected: %0d", euf_ref_model::exp_detected.sum()));
    rfi_end(1'b1);
  endtask

  // ZEROING
  // Flagged blocks leave with zero data and unflagged ones unchanged, with or without rq.
  task automatic test_rfi_zero(bit rq);
    int chans[4];
    int thr;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    cfg.detect = 1'b1;
    cfg.zero = 1'b1;
    cfg.rq = rq;
    rfi_begin(cfg, 2, rq ? "rfi_zero_rq" : "rfi_zero_a");
    chans = '{65, 66, 67, 68};
    for (int s = 0; s < cfg.sources; s++) begin
      rfi_tone(s, chans[0], 25);
      rfi_tone(s, chans[1], 25);
    end
    thr = thr_at(cfg, StartTs, chans[0], all_sources(cfg));
    predict_from_plan(cfg);
    rfi_set(cfg, chans[0], rfi_word(thr, 'h0C00, 1'b0));
    rfi_set(cfg, chans[1], rfi_word(thr + 1, 'h0C00, 1'b0));
    rfi_set(cfg, chans[2], rfi_word(0, 'h0800, 1'b1));
    rfi_set(cfg, chans[3], rfi_word(0, 'h0400, 1'b0));
    rfi_go();
    for (int f = 0; f < 2; f++) begin
      expect_flag(cfg, StartTs + 4 * f, chans[0], 1'b1, "detected and zeroed");
      expect_flag(cfg, StartTs + 4 * f, chans[1], 1'b0, "passed through");
      expect_flag(cfg, StartTs + 4 * f, chans[2], 1'b1, "forced and zeroed");
      expect_flag(cfg, StartTs + 4 * f, chans[3], 1'b0, "passed through");
    end
    check(euf_scoreboard::rq_blocks_seen.sum() ==
          (rq ? euf_scoreboard::blocks_ok.sum() + euf_scoreboard::blocks_bad.sum() : 0),
          $sformatf("%0d blocks with the rq bit", euf_scoreboard::rq_blocks_seen.sum()));
    if (rq) check(euf_ref_model::exp_saturated.sum() > 0, "clipped components counted");
    rfi_end(1'b1);
  endtask

  // GAIN SWEEP
  // Tones and random data through gains from zero to the largest, so that components clip at
  // both signs and products land exactly on halves.
  task automatic test_rfi_gain(int scode, int ecode);
    int gains[8];
    int tones[8];
    int chans[8];
    int halves, clip_high, clip_low;
    bit [127:0] v;
    int x;
    bit clipped;
    cfg = make_cfg(1'b0, scode, ecode, Channels, StartTs);
    cfg.rq = 1'b1;
    rfi_begin(cfg, 2, "rfi_gain_sweep");
    gains = '{'h0000, 'h0100, 'h0800, 'h1000, 'h1800, 'hFFFF, 'h0555, 'h0FFF};
    tones = '{127, 120, 13, -128, -120, -15, 5, -5};
    for (int k = 0; k < 8; k++) chans[k] = 16 * (3 + k) + k;
    // Half the sources carry a tone, the rest random data.
    for (int k = 0; k < 8; k++)
      for (int s = 0; s < cfg.sources; s += 2)
        rfi_tone(s, chans[k], (s % 4 == 0) ? tones[k] : -tones[k]);
    predict_from_plan(cfg);
    for (int k = 0; k < 8; k++) rfi_set(cfg, chans[k], rfi_word(0, gains[k], 1'b0));
    halves = 0;
    clip_high = 0;
    clip_low = 0;
    for (int k = 0; k < 8; k++)
    for (int s = 0; s < cfg.sources; s++)
    for (int b = 1; b <= 8; b++) begin
      v = data_beat(s, StartTs, 1'b0, 8 * chans[k] + b);
      for (int i = 0; i < 16; i++) begin
        x = int'($signed(v[8*i+:8]));
        if ((x * gains[k]) % 4096 == 2048 || (x * gains[k]) % 4096 == -2048) halves++;
        void'(euf_ref_model::requant(x, gains[k], clipped));
        if (clipped && x > 0) clip_high++;
        if (clipped && x < 0) clip_low++;
      end
    end
    $display("gain sweep in frame 0: %0d exact halves, %0d clipped high, %0d clipped low", halves,
             clip_high, clip_low);
    check(halves > 0 && clip_high > 0 && clip_low > 0, "gain sweep reaches halves and both clips");
    rfi_go();
    check(euf_scoreboard::rq_blocks_seen.sum() > 0, "requantized blocks seen");
    check(euf_ref_model::exp_saturated.sum() > 0, "clipped components counted");
    rfi_end(1'b1);
  endtask

  // MASKED SOURCES
  // The last source dies in frame 1, so later blocks wait for the drain bound with its mask bit
  // clear. A tone at every source keeps the power per present source fixed, and a tone on the
  // dead source alone is lost with it.
  task automatic test_rfi_masked();
    localparam int LinkTimeout = 512;
    int dead_port;
    int chans[3];
    int thr_all;
    int thr_dead;
    longint unsigned last_ts;
    bit [15:0] live;
    dead_port = P - 1;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    cfg.detect = 1'b1;
    rfi_begin(cfg, 3, "rfi_masked_a", 96, LinkTimeout);
    plan[dead_port][1].action = FRAME_DIE;
    plan[dead_port][1].die_beat = 1 + 128 * 10;
    chans = '{17, 18, 19};
    for (int s = 0; s < cfg.sources; s++) begin
      rfi_tone(s, chans[0], 20);
      rfi_tone(s, chans[1], 20);
    end
    rfi_tone(dead_port, chans[2], 127);
    thr_all = thr_at(cfg, StartTs, chans[0], all_sources(cfg));
    thr_dead = thr_at(cfg, StartTs, chans[2], all_sources(cfg));
    last_ts = StartTs + 8;
    live = all_sources(cfg) & ~(16'h1 << dead_port);
    check(thr_at(cfg, last_ts, chans[0], live) == thr_all, "power per present source is fixed");
    predict_from_plan(cfg);
    rfi_set(cfg, chans[0], rfi_word(thr_all, 'h1000, 1'b0));
    rfi_set(cfg, chans[1], rfi_word(thr_all + 1, 'h1000, 1'b0));
    rfi_set(cfg, chans[2], rfi_word(thr_dead, 'h1000, 1'b0));
    rfi_go();
    expect_flag(cfg, StartTs, chans[0], 1'b1, "full block at its threshold");
    expect_flag(cfg, last_ts, chans[0], 1'b1, "masked block at its threshold");
    expect_flag(cfg, StartTs, chans[1], 1'b0, "full block one step below");
    expect_flag(cfg, last_ts, chans[1], 1'b0, "masked block one step below");
    expect_flag(cfg, StartTs, chans[2], 1'b1, "dead source's tone before it died");
    expect_flag(cfg, last_ts, chans[2], 1'b0, "dead source's tone after it died");
    check(euf_ref_model::masked_cells.sum() > 0, "masked cells predicted");
    check_counters(1'b1, 1'b0);
    rfi_expect_counters();
    check_monitors(1'b0);
  endtask

  // NO SOURCE PRESENT
  // One source and a drain bound shorter than the cell latency, so that the blocks of the
  // round's last slots release before their only cell arrives and go out with n = 0. The scoreboard
  // takes each block's mask from its header here, and the power from the cells the mask shows.
  task automatic test_rfi_nosource(int drain);
    int n_zero_blocks;
    int n_zero_flagged;
    int n_full_flagged;
    int thr;
    cfg = make_cfg(1'b0, 2, 0, Channels, StartTs);
    cfg.detect = 1'b1;
    rfi_begin(cfg, 2, "rfi_nosource_a", drain);
    for (int c = 0; c < 64; c++) rfi_tone(0, c, 60);
    thr = thr_at(cfg, StartTs, 0, 16'h1);
    predict_from_plan(cfg);
    euf_scoreboard::loss_allowed = 1'b1;
    // Group 0 to 3 at thr, channel 15 of group 1 forced as well.
    for (int c = 0; c < 64; c++) rfi_set(cfg, c, rfi_word(thr, 'h1000, c == 31));
    rfi_go();
    n_zero_blocks = 0;
    n_zero_flagged = 0;
    n_full_flagged = 0;
    for (int f = 0; f < 2; f++)
    for (int c = 0; c < 64; c++) begin
      int seen;
      seen = euf_scoreboard::seen_flag((c % 16) % cfg.egress, StartTs + 4 * f, c);
      if (euf_scoreboard::seen_mask((c % 16) % cfg.egress, StartTs + 4 * f, c) == 0) begin
        n_zero_blocks++;
        n_zero_flagged += (seen == 1) ? 1 : 0;
      end else if (seen == 1) begin
        n_full_flagged++;
      end
    end
    $display("n = 0: %0d blocks of the table's channels, %0d flagged; %0d present blocks flagged",
             n_zero_blocks, n_zero_flagged, n_full_flagged);
    check(n_zero_blocks > 0, "blocks with no source present were seen");
    check(n_full_flagged > 0, "blocks with their source present were flagged");
    check(euf_scoreboard::blocks_ok.sum() > 0, "blocks checked");
    rfi_expect_counters();
    check_monitors(1'b0);
  endtask

  // LAST CELL WITH A STRONG TONE
  // At 4x4 the reset schedule sends channel offset j from the tile whose slot 15 holds j, last
  // in the round. One channel carries a full-scale tone at every source and sits exactly at its
  // threshold, so any cell left out of the power misses the flag, and another carries the strong
  // tone only in the slot-15 source, threshold just below the block's power. With dead set
  // another source dies in group 10 of frame 0, so the blocks of frame 1 release by the drain
  // bound, and a third channel carries the strong tone only in the dead source.
  task automatic test_rfi_last_cell(bit dead);
    localparam int LinkTimeout = 512;
    int chans[3];
    int last_src;
    int dead_port;
    int thr[3];
    int frames;
    int last_seen;
    bit [15:0] live;
    longint unsigned ts;
    if (P != 16) $fatal(1, "the last-cell case uses the 4x4 reset schedule");
    chans = '{16 * 2 + 5, 16 * 4 + 9, 16 * 6 + 11};
    last_src = -1;
    for (int s = 0; s < 16; s++) if (RefSched[s][15] == chans[1] % 16) last_src = s;
    dead_port = (last_src == 3) ? 4 : 3;
    frames = 2;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    cfg.detect = 1'b1;
    rfi_begin(cfg, frames, "rfi_last_cell", 96, dead ? LinkTimeout : 65535);
    if (dead) begin
      plan[dead_port][0].action = FRAME_DIE;
      plan[dead_port][0].die_beat = 1 + 128 * 10;
    end
    for (int s = 0; s < 16; s++) begin
      rfi_tone(s, chans[0], 127);
      rfi_tone(s, chans[1], (s == last_src) ? 127 : 3);
      rfi_tone(s, chans[2], (s == dead_port) ? 127 : 3);
    end
    live = dead ? 16'hFFFF & ~(16'h1 << dead_port) : 16'hFFFF;
    ts = StartTs + (dead ? 4 : 0);
    thr[0] = thr_at(cfg, ts, chans[0], live);
    thr[1] = thr_at(cfg, ts, chans[1], live);
    thr[2] = thr_at(cfg, StartTs, chans[2], 16'hFFFF);
    check(thr[0] == 32258, $sformatf("full-scale threshold %0d", thr[0]));
    predict_from_plan(cfg);
    for (int k = 0; k < 3; k++) rfi_set(cfg, chans[k], rfi_word(thr[k], 'h1000, 1'b0));
    rfi_go();
    // The threshold counts per present source, so with dead set the slot-15 tone is aimed at
    // the masked blocks only.
    for (int f = 0; f < frames; f++) begin
      expect_flag(cfg, StartTs + 4 * f, chans[0], 1'b1, "full-scale tone at every source");
      if (!dead) begin
        expect_flag(cfg, StartTs + 4 * f, chans[1], 1'b1, "strong tone in the slot-15 source");
        expect_flag(cfg, StartTs + 4 * f, chans[2], 1'b1, "strong tone in a live source");
      end
    end
    if (dead) begin
      expect_flag(cfg, ts, chans[1], 1'b1, "strong tone in a live source, drain-bound release");
      expect_flag(cfg, StartTs, chans[2], 1'b1, "strong tone in a source before it died");
      expect_flag(cfg, ts, chans[2], 1'b0, "strong tone in the dead source");
    end
    last_seen = 0;
    for (int f = 0; f < frames; f++)
      last_seen += (u_rfi_mon.source_last(chans[1] % 16, StartTs + 4 * f, chans[1]) == last_src);
    $display("last cell: channel %0d, slot-15 source %0d was last in %0d of %0d blocks",
             chans[1], last_src, last_seen, frames);
    $display("last cell: shortest tail to release %0d cycles", u_rfi_mon.gap_min);
    if (!dead) check(last_seen > 0, "the strong-tone cell completed its block last");
    check(u_rfi_mon.gap_min >= 5,
          $sformatf("a block released %0d cycles after its last tail", u_rfi_mon.gap_min));
    check_counters(1'b1, 1'b0);
    rfi_expect_counters();
    check_monitors(1'b0);
  endtask

  // NUMPY VECTORS
  // Spectra with tones, the channel tables and the expected blocks come from
  // dv/scripts/gen_rfi_vectors.py, independently of the model, and every beat is compared with
  // both.
  task automatic test_rfi_numpy(string name);
    int fd, n, ports, frames, fmt, channels, sources, egress, rq, detect, zero, entries;
    int tile, index;
    bit [31:0] value;
    longint unsigned start_ts;
    string meta;
    bit [31:0] table_words[int];
    meta = {cases_dir, "/", name, ".meta"};
    fd = $fopen(meta, "r");
    if (fd == 0) $fatal(1, "cannot open %s (run dv/scripts/gen_rfi_vectors.py first)", meta);
    n = $fscanf(fd, "%d %d %d %d %d %d %h %d %d %d %d", ports, frames, fmt, channels, sources,
                egress, start_ts, rq, detect, zero, entries);
    $fclose(fd);
    if (n != 11) $fatal(1, "%s: expected 11 fields, read %0d", meta, n);
    if (ports != P) $fatal(1, "%s is for %0d ports, the bench has %0d", meta, ports, P);
    cfg = make_cfg(fmt[0], (sources == P) ? 0 : ((sources == P / 2) ? 1 : 2),
                   (egress == P) ? 0 : 1, channels, start_ts);
    cfg.rq = rq[0];
    cfg.detect = detect[0];
    cfg.zero = zero[0];
    rfi_tone_clear();
    use_file_data = 1'b1;
    file_start_ts = start_ts;
    file_frames = frames;
    file_beats = 1 + 8 * channels;
    file_data.delete();
    $readmemh({cases_dir, "/", name, "_ingress.hex"}, file_data);
    euf_scoreboard::use_alt = 1'b1;
    euf_scoreboard::alt_beats = euf_ref_model::block_beats(cfg);
    euf_scoreboard::alt_blocks = frames * (channels / 16) * (16 / cfg.egress);
    euf_scoreboard::alt_data.delete();
    $readmemh({cases_dir, "/", name, "_egress.hex"}, euf_scoreboard::alt_data);
    // Table words: {tile, index, value} per line.
    $readmemh({cases_dir, "/", name, "_table.hex"}, table_words);
    check(file_data.num() == cfg.sources * frames * file_beats,
          $sformatf("numpy ingress vectors: %0d beats loaded", file_data.num()));
    check(euf_scoreboard::alt_data.num() ==
          cfg.egress * euf_scoreboard::alt_blocks * euf_scoreboard::alt_beats,
          $sformatf("numpy egress vectors: %0d beats loaded", euf_scoreboard::alt_data.num()));
    check(table_words.num() == 3 * entries,
          $sformatf("numpy table: %0d words for %0d entries", table_words.num(), entries));
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(cfg.sources, start_ts, frames, cfg.fmt, channels);
    random_skew(32);
    predict_from_plan(cfg);

    // Model against NumPy before any traffic, block by block under the file's table.
    begin
      bit [31:0] entry_of[int];
      euf_ref_model::block_t b;
      int bad_beats;
      int compared;
      bad_beats = 0;
      compared = 0;
      for (int k = 0; k < entries; k++)
        entry_of[int'(table_words[3 * k]) * 65536 + int'(table_words[3 * k + 1])] =
            table_words[3 * k + 2];
      for (int e = 0; e < cfg.egress; e++) begin
        for (int k = 0; k < euf_ref_model::expected[e].size(); k++) begin
          index = e * 65536 + euf_ref_model::rfi_index(cfg, euf_ref_model::expected[e][k].chan);
          b = euf_ref_model::rfi_decided(euf_ref_model::expected[e][k],
                                         entry_of.exists(index) ? entry_of[index] :
                                                                  euf_ref_model::RfiDefault);
          for (int d = 0; d < euf_scoreboard::alt_beats; d++) begin
            compared++;
            if (euf_ref_model::block_beat(b, d) !==
                euf_scoreboard::alt_data[(e * euf_scoreboard::alt_blocks + k) *
                                         euf_scoreboard::alt_beats + d]) begin
              if (bad_beats < 5)
                $display("model and numpy differ: port %0d block %0d beat %0d", e, k, d);
              bad_beats++;
            end
          end
        end
      end
      $display("numpy against the model: %0d beats compared, %0d differ", compared, bad_beats);
      check(compared == cfg.egress * euf_scoreboard::alt_blocks * euf_scoreboard::alt_beats,
            "model predicts every numpy block");
      check(bad_beats == 0, $sformatf("%0d beats differ between the model and numpy", bad_beats));
    end

    for (int k = 0; k < entries; k++) begin
      tile = int'(table_words[3 * k]);
      index = int'(table_words[3 * k + 1]);
      value = table_words[3 * k + 2];
      u_apb.write_tile(tile, `EUF_TA_RFI_INDEX, 32'(index));
      u_apb.write_tile(tile, `EUF_TA_RFI_ENTRY, value);
    end
    rfi_go();
    $display("numpy: %0d blocks flagged, %0d requantized", euf_scoreboard::flags_seen.sum(),
             euf_scoreboard::rq_blocks_seen.sum());
    check(euf_scoreboard::flags_seen.sum() > 0, "flagged blocks in the numpy case");
    rfi_end(1'b1);
  endtask

  `EUF_TOP_TEST("rfi_model", test_rfi_model())
  `EUF_TOP_TEST("rfi_detect", test_rfi_detect(arg_fmt == 44, 1'b1))
  `EUF_TOP_TEST("rfi_detect_off", test_rfi_detect(arg_fmt == 44, 1'b0))
  `EUF_TOP_TEST("rfi_force", test_rfi_force(1'b1))
  `EUF_TOP_TEST("rfi_force_nodetect", test_rfi_force(1'b0))
  `EUF_TOP_TEST("rfi_zero", test_rfi_zero(1'b0))
  `EUF_TOP_TEST("rfi_zero_rq", test_rfi_zero(1'b1))
  `EUF_TOP_TEST("rfi_gain", test_rfi_gain(0, 0))
  `EUF_TOP_TEST("rfi_gain_half", test_rfi_gain(1, 1))
  `EUF_TOP_TEST("rfi_masked", test_rfi_masked())
  `EUF_TOP_TEST("rfi_nosource", test_rfi_nosource(0))
  `EUF_TOP_TEST("rfi_last_cell", test_rfi_last_cell(1'b0))
  `EUF_TOP_TEST("rfi_last_cell_dead", test_rfi_last_cell(1'b1))
  `EUF_TOP_TEST("rfi_numpy", test_rfi_numpy(walk_name("numpy_rfi_a")))
