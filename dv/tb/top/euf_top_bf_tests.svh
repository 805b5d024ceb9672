  // BEAMFORMER PORT
  localparam int BfOffset = 5;  // channel 5 of every even group at L = 32
  localparam int BfStallShort = 8000;
  localparam int BfStallWrap = 36000;  // more rounds than the 8-bit round tag holds
  localparam int Target2Cycles = 64;  // head injection to last-flit ejection

  function automatic euf_ref_model::cfg_t with_bf(euf_ref_model::cfg_t c, int stride, int offset,
                                                  int lo = 0, int hi = 8191);
    c.bf_en = 1'b1;
    c.bf_stride = stride;
    c.bf_offset = offset;
    c.bf_lo = lo;
    c.bf_hi = hi;
    return c;
  endfunction

  function automatic euf_ref_model::cfg_t without_bf(euf_ref_model::cfg_t c);
    c.bf_en = 1'b0;
    return c;
  endfunction

  function automatic bit [31:0] cfg_bf_sel(euf_ref_model::cfg_t c);
    return bf_sel_word(c.bf_en, c.bf_stride, c.bf_offset);
  endfunction

  function automatic bit [31:0] cfg_bf_range(euf_ref_model::cfg_t c);
    return bf_range_word(c.bf_lo, c.bf_hi);
  endfunction

  task automatic write_bf_selection(euf_ref_model::cfg_t c);
    u_apb.write_ok(`EUF_RA_BF_SEL, cfg_bf_sel(c));
    u_apb.write_ok(`EUF_RA_BF_RANGE, cfg_bf_range(c));
  endtask

  task automatic start_bf_run(euf_ref_model::cfg_t c, int drain = 96, int lto = 65535);
    write_bf_selection(c);
    start_run(c, drain, lto);
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, cfg_bf_sel(c), "BF_SEL_ACT after commit");
    u_apb.read_expect(`EUF_RA_BF_RANGE_ACT, cfg_bf_range(c), "BF_RANGE_ACT after commit");
  endtask

  function automatic int code_of(int count);
    return (count == P) ? 0 : ((count == P / 2) ? 1 : 2);
  endfunction

  // Clears the beamformer side of the bench for a run that starts from reset.
  function automatic void bf_bench_clear(bit mask_exact);
    euf_scoreboard::bf_clear();
    euf_scoreboard::bf_mask_exact = mask_exact;
    u_bf_mon.clear();
  endfunction

  // BEAMFORMER COUNTERS
  // Once the port has drained: BF_BLOCKS equals the blocks seen and the slots taken, BF_DROPPED
  // the drops at rnd_start and the blocks that never came, and the two add up to the rounds
  // that the model gives a selected channel. FORKS of every tile follows its obs_fork pulses,
  // and with whole_forks also the fork routers of XY routing for every cell sent. Every copy
  // reaches the beamformer ejector. lossless asks for no drop.
  task automatic check_bf(bit lossless, bit whole_forks);
    bit [31:0] value;
    bit [31:0] irq_status;
    longint fork_total;
    euf_scoreboard::bf_final_check(euf_ref_model::bf_rounds > 0);
    $display("beamformer: %0d selected rounds, %0d blocks seen, %0d slots and %0d drops at rnd_start, %0d masked sources, %0d copies",
             euf_ref_model::bf_rounds, euf_scoreboard::bf_blocks_seen, u_bf_mon.slots,
             u_bf_mon.drops, euf_scoreboard::bf_masked_seen, u_bf_mon.copy_tails);
    check(u_bf.protocol_errors == 0,
          $sformatf("%0d beamformer port protocol errors", u_bf.protocol_errors));
`ifdef EUF_TB_IDEAL
    check(euf_scoreboard::bf_blocks_seen == euf_ref_model::bf_rounds,
          $sformatf("%0d beamformer blocks, %0d selected rounds", euf_scoreboard::bf_blocks_seen,
                    euf_ref_model::bf_rounds));
`else
    check(u_bf_mon.decision_errors == 0,
          $sformatf("%0d bf_slot or bf_drop pulses outside rnd_start or together",
                    u_bf_mon.decision_errors));
    check(u_bf_mon.unknown_samples == 0,
          $sformatf("%0d unknown beamformer observation samples", u_bf_mon.unknown_samples));
    check(u_bf_mon.slots + u_bf_mon.drops == longint'(euf_ref_model::bf_rounds),
          $sformatf("%0d slots and %0d drops for %0d selected rounds", u_bf_mon.slots,
                    u_bf_mon.drops, euf_ref_model::bf_rounds));
    check(longint'(euf_scoreboard::bf_blocks_seen) == u_bf_mon.slots,
          $sformatf("%0d beamformer blocks seen, %0d slots taken", euf_scoreboard::bf_blocks_seen,
                    u_bf_mon.slots));
    check(longint'(euf_scoreboard::bf_skipped) == u_bf_mon.drops,
          $sformatf("%0d blocks missing from the port, %0d drops", euf_scoreboard::bf_skipped,
                    u_bf_mon.drops));
    u_apb.read_tile(BfTile, `EUF_TA_BF_BLOCKS, value);
    check(int'(value) == euf_scoreboard::bf_blocks_seen,
          $sformatf("BF_BLOCKS %0d, blocks seen %0d", value, euf_scoreboard::bf_blocks_seen));
    u_apb.read_tile(BfTile, `EUF_TA_BF_DROPPED, value);
    check(longint'(value) == u_bf_mon.drops,
          $sformatf("BF_DROPPED %0d, drops seen %0d", value, u_bf_mon.drops));
    u_apb.read_tile(BfTile, `EUF_TA_BF_MASKED, value);
    check(int'(value) == euf_scoreboard::bf_masked_seen,
          $sformatf("BF_MASKED %0d, masked sources in the blocks seen %0d", value,
                    euf_scoreboard::bf_masked_seen));
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, irq_status);
    check(irq_status[`EUF_IRQ_BF_DROP] == (u_bf_mon.drops != 0),
          $sformatf("IRQ_STATUS 0x%08h with %0d drops", irq_status, u_bf_mon.drops));
    fork_total = 0;
    for (int t = 0; t < P; t++) begin
      if (t != BfTile) begin
        bit [7:0] offsets[3];
        offsets = '{`EUF_TA_BF_BLOCKS, `EUF_TA_BF_DROPPED, `EUF_TA_BF_MASKED};
        foreach (offsets[k]) begin
          u_apb.read_tile(t, offsets[k], value);
          check(value == 0, $sformatf("tile %0d beamformer counter 0x%02h reads %0d", t,
                                      offsets[k], value));
        end
      end
      u_apb.read_tile(t, `EUF_TA_FORKS, value);
      check(longint'(value) == u_bf_mon.forks[t],
            $sformatf("tile %0d FORKS %0d, obs_fork pulses %0d", t, value, u_bf_mon.forks[t]));
      if (whole_forks)
        check(int'(value) == euf_ref_model::bf_forks[t],
              $sformatf("tile %0d FORKS %0d, XY routing gives %0d", t, value,
                        euf_ref_model::bf_forks[t]));
      fork_total += u_bf_mon.forks[t];
    end
    check(u_bf_mon.copy_tails == fork_total,
          $sformatf("%0d copies reached the beamformer ejector, %0d cells forked",
                    u_bf_mon.copy_tails, fork_total));
    check(u_bf_mon.orphan_copies == 0,
          $sformatf("%0d copy tails without a head", u_bf_mon.orphan_copies));
    if (lossless) check(u_bf_mon.drops == 0, $sformatf("%0d beamformer blocks dropped",
                                                       u_bf_mon.drops));
`endif
    if (lossless) check(euf_scoreboard::bf_skipped == 0, "beamformer blocks missing");
  endtask

  // END TO END
  // The densest comb (L = 32 over the whole band) with a beamformer that never stalls. Every
  // block of the port matches the model with its round's full mask.
  task automatic test_bf_e2e(int frames);
    cfg = with_bf(make_cfg(arg_fmt == 44, code_of(arg_sources), code_of(arg_egress), Channels,
                           StartTs), 0, BfOffset);
    reset_dut();
    bf_bench_clear(1'b1);
    start_bf_run(cfg);
    clear_plan();
    plan_streams(cfg.sources, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    $display("model: %0d beamformer blocks predicted", euf_ref_model::bf_rounds);
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_bf(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // NO CONTENTION
  // One source, so that a single cell is in the mesh in any slot and every head meets free
  // outputs on its way. Four runs move the selected offset over every egress tile, so the cell
  // forks at the source, on the way and at BF_TILE. Every block arrives with a full mask.
  task automatic test_bf_nofork();
    int offsets[4];
    offsets = '{0, 1, 2, 3};
    if (P == 16) offsets = '{0, 6, 10, 15};
    foreach (offsets[k]) begin
      cfg = with_bf(make_cfg(1'b0, 2, 0, Channels, StartTs), 0, offsets[k]);
      reset_dut();
      euf_scoreboard::clear();
      bf_bench_clear(1'b1);
      start_bf_run(cfg);
      clear_plan();
      plan_streams(cfg.sources, StartTs, 1, cfg.fmt, Channels);
      predict_from_plan(cfg);
      $display("offset %0d: egress tile %0d, %0d beamformer blocks predicted", offsets[k],
               offsets[k] % cfg.egress, euf_ref_model::bf_rounds);
      feng_go = 1'b1;
      wait_traffic();
      check_counters(1'b1, 1'b1);
      check_bf(1'b1, 1'b1);
      check(euf_scoreboard::bf_partial == 0, "beamformer block with a partial mask");
    end
    check_monitors(1'b0);
  endtask

  // BEAMFORMER STALL
  // The beamformer stops for the given cycles while the X-engines never stall. Rounds must keep
  // their pace, ingress ready stays high, every X-engine block matches, and every beamformer
  // block either matches or is one count in BF_DROPPED.
  task automatic bf_stall_case(euf_ref_model::cfg_t c, int stalls[$], int frames);
    bit [31:0] rounds_start;
    bit [31:0] rounds_end;
    longint stall_at;
    longint stall_rounds;
    watchdog_limit = cycle + longint'(frames + 3) * 8704 + 40000;
    reset_dut();
    euf_scoreboard::clear();
    bf_bench_clear(1'b0);
    start_bf_run(c);
    clear_plan();
    plan_streams(c.sources, StartTs, frames, c.fmt, Channels);
    random_skew(32);
    predict_from_plan(c);
    u_mon.count_ready = 1'b1;
    u_mon.ready_low_cycles = 0;
    feng_go = 1'b1;
    repeat (3000) @(posedge clk);
    foreach (stalls[k]) begin
      u_apb.read_ok(`EUF_RA_ROUNDS, rounds_start);
      stall_at = u_bf.cycle + 8;
      u_bf.stall_start = stall_at;
      u_bf.stall_cycles = stalls[k];
      u_bf.mode = READY_LONG_STALL;
      while (u_bf.cycle < stall_at + longint'(stalls[k])) @(posedge clk);
      u_apb.read_ok(`EUF_RA_ROUNDS, rounds_end);
      stall_rounds = longint'(rounds_end - rounds_start);
      $display("beamformer stall of %0d cycles (S = %0d): %0d rounds over it, longest stall seen %0d cycles",
               stalls[k], c.sources, stall_rounds, u_bf.longest_stall);
      check(stall_rounds * 136 >= longint'(stalls[k]) - 2 * 136,
            $sformatf("%0d rounds in a beamformer stall of %0d cycles", stall_rounds, stalls[k]));
      check(u_bf.longest_stall >= longint'(stalls[k]) - 2000,
            $sformatf("the port offered no block through most of the stall (%0d cycles)",
                      u_bf.longest_stall));
      u_bf.mode = READY_ALWAYS;
      repeat (4000) @(posedge clk);
    end
    wait_traffic();
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    check_bf(1'b0, 1'b1);
`ifndef EUF_TB_IDEAL
    check(u_bf_mon.drops > 0, "no beamformer block dropped over the stalls");
`endif
    check_monitors(1'b0);
  endtask

  task automatic test_bf_stall();
    int stalls[$];
    if (P == 16) begin
      stalls = {6000};
      bf_stall_case(with_bf(make_cfg(1'b0, 0, 0, Channels, StartTs), 0, BfOffset), stalls, 4);
      bf_stall_case(with_bf(make_cfg(1'b0, 1, 0, Channels, StartTs), 0, BfOffset), stalls, 4);
    end else begin
      stalls = {BfStallShort, BfStallWrap};
      bf_stall_case(with_bf(make_cfg(1'b0, 0, 0, Channels, StartTs), 0, BfOffset), stalls, 8);
    end
  endtask

  // TARGET 1
  // The F-engines deliver a frame of 1 + 8N beats at 16 beats in every 17 cycles, which is one
  // group every 136 cycles and a little more for the frame header. A fabric that keeps up starts
  // its rounds at that pace. The densest comb selects a channel in every second group, so rounds
  // are taken in pairs, from the first round start of a window to the last start that closes a
  // pair. A round starts on a slot boundary, so that span may exceed the delivery time of its
  // groups by one slot.
  function automatic real delivery_cycles(int channels);
    return real'(1 + 8 * channels) * 17.0 / 16.0 / real'(channels / 16);
  endfunction

  // Round starts at tile 0 while round_measure is set, with the intervals between them by length.
  // A round is selected when BF_TILE takes a slot or drops a block at its start, and its length
  // runs to the next start.
  bit     round_measure = 1'b0;
  longint round_count = 0;
  longint round_first = 0;
  longint round_last = 0;
  longint round_pair_last = 0;  // last start that closes a pair
  bit     round_last_selected = 1'b0;
  int     round_lengths[int];
  int     selected_lengths[int];
  int     unselected_lengths[int];
  longint selected_sum = 0;
  longint selected_count = 0;
  longint unselected_sum = 0;
  longint unselected_count = 0;

  always @(posedge clk) begin
    if (round_measure && obs_rnd_start === 1'b1) begin
      if (round_count > 0) begin
        int length;
        length = int'(cycle - round_last);
        if (round_lengths.exists(length)) round_lengths[length]++;
        else round_lengths[length] = 1;
        if (round_last_selected) begin
          if (selected_lengths.exists(length)) selected_lengths[length]++;
          else selected_lengths[length] = 1;
          selected_sum += longint'(length);
          selected_count++;
        end else begin
          if (unselected_lengths.exists(length)) unselected_lengths[length]++;
          else unselected_lengths[length] = 1;
          unselected_sum += longint'(length);
          unselected_count++;
        end
      end else begin
        round_first = cycle;
      end
      if (round_count % 2 == 0) round_pair_last = cycle;
      round_last = cycle;
      round_last_selected = (bf_obs_slot === 1'b1 || bf_obs_drop === 1'b1);
      round_count++;
    end
  end

  function automatic longint round_pairs();
    return (round_count > 0) ? (round_count - 1) / 2 : 0;
  endfunction

  function automatic real round_mean();
    return (round_pairs() > 0) ? real'(round_pair_last - round_first) / real'(2 * round_pairs())
                               : 0.0;
  endfunction

  function automatic string histogram_text(int lengths[int]);
    string text;
    text = "";
    foreach (lengths[length])
      text = {text, (text == "") ? "" : ", ", $sformatf("%0d x%0d", length, lengths[length])};
    return (text == "") ? "none" : text;
  endfunction

  function automatic string round_histogram();
    return histogram_text(round_lengths);
  endfunction

  function automatic real length_mean(longint sum, longint count);
    return (count > 0) ? real'(sum) / real'(count) : 0.0;
  endfunction

  // Throughput window over the ingress, the X-engine ports, the beamformer port and the rounds
  longint bf_window_start;

  task automatic open_bf_window();
    for (int p = 0; p < P; p++) begin
      ingress_beats[p] = 0;
      egress_beats[p] = 0;
    end
    window_cycles = 0;
    bf_window_start = u_bf.beats;
    round_count = 0;
    round_lengths.delete();
    selected_lengths.delete();
    unselected_lengths.delete();
    selected_sum = 0;
    selected_count = 0;
    unselected_sum = 0;
    unselected_count = 0;
    measure_window = 1'b1;
    round_measure = 1'b1;
  endtask

  task automatic close_bf_window();
    measure_window = 1'b0;
    round_measure = 1'b0;
  endtask

  // Rates of the last window against target 1. Every X-engine port carries one block per group
  // delivered and the beamformer port one block of 1 + 8S beats per two groups, at one group per
  // 136 cycles, and the rounds keep the delivery pace.
  task automatic check_bf_window(euf_ref_model::cfg_t c, string what, bit verbose,
                                 output real xeng_worst, output real bf_rate, output real cycles);
    real in_rate, out_rate, out_expected, bf_expected, bound;
    string port_rates;
    out_expected = 128.0 * real'(euf_ref_model::block_beats(c) * (16 / c.egress)) / 136.0 /
                   (real'(ClkPeriodPs) / 1000.0);
    bf_expected = 128.0 * real'(1 + 8 * c.sources) / 272.0 / (real'(ClkPeriodPs) / 1000.0);
    xeng_worst = 1.0e9;
    port_rates = "";
    for (int p = 0; p < P; p++) begin
      in_rate = gbps(ingress_beats[p], window_cycles);
      out_rate = gbps(egress_beats[p], window_cycles);
      if (out_rate < xeng_worst) xeng_worst = out_rate;
      port_rates = {port_rates, $sformatf(" %0.2f", out_rate)};
      if (verbose)
        $display("  port %2d: ingress %6.2f Gb/s, egress %6.2f Gb/s", p, in_rate, out_rate);
      check(in_rate > 51.1, $sformatf("%s: port %0d ingress %0.2f Gb/s below 51.2", what, p,
                                      in_rate));
      check(out_rate > 0.99 * out_expected,
            $sformatf("%s: port %0d egress %0.2f Gb/s, expected %0.2f", what, p, out_rate,
                      out_expected));
    end
    bf_rate = gbps(u_bf.beats - bf_window_start, window_cycles);
    check(bf_rate > 0.98 * bf_expected,
          $sformatf("%s: beamformer egress %0.2f Gb/s, expected %0.2f", what, bf_rate,
                    bf_expected));
    cycles = round_mean();
    bound = delivery_cycles(c.channels);
    $display("%s: %0d cycles, X-engine egress %6.2f Gb/s worst port (%0.2f expected), beamformer %6.2f Gb/s (%0.2f for one %0d-beat block per two groups)",
             what, window_cycles, xeng_worst, out_expected, bf_rate, bf_expected,
             1 + 8 * c.sources);
`ifndef EUF_TB_IDEAL
    if (!verbose) $display("%s: X-engine egress by port (Gb/s)%s", what, port_rates);
    $display("%s: %0d round starts, %0.2f cycles per round over %0d pairs (a group delivered every %0.2f), intervals %s",
             what, round_count, cycles, round_pairs(), bound, round_histogram());
    $display("%s: selected rounds %0.2f cycles mean over %0d (%s), unselected rounds %0.2f cycles mean over %0d (%s)",
             what, length_mean(selected_sum, selected_count), selected_count,
             histogram_text(selected_lengths), length_mean(unselected_sum, unselected_count),
             unselected_count, histogram_text(unselected_lengths));
    check(round_pairs() > 0, $sformatf("%s: %0d round starts in the window", what, round_count));
    check(real'(round_pair_last - round_first) <=
          real'(2 * round_pairs()) * bound + real'(`EUF_SLOT_CYCLES),
          $sformatf("%s: %0d rounds in %0d cycles, %0.2f cycles per round against a group delivered every %0.2f",
                    what, 2 * round_pairs(), round_pair_last - round_first, cycles, bound));
`else
    $display("%s: round time not checked, the stand-in has no round starts", what);
`endif
  endtask

  function automatic euf_ref_model::cfg_t bf_target_cfg(bit fmt, int offset);
    euf_ref_model::cfg_t c;
    c = with_bf(make_cfg(fmt, 0, 0, Channels, StartTs), 0, offset);
    c.rq = !fmt;
    c.detect = 1'b1;
    return c;
  endfunction

  // All 16 X-engine ports and the beamformer port at full load for 50,000 cycles after warm-up,
  // with rq (8+8 only) and detect set on the X-engine ports and the densest comb at the offset
  // given by +BF_OFFSET.
  task automatic test_bf_target1(bit fmt);
    localparam int Warmup = 5000;
    localparam int Window = 50000;
    int frames;
    int offset;
    real xeng_worst, bf_rate, cycles;
    string what;
    if (!$value$plusargs("BF_OFFSET=%d", offset)) offset = BfOffset;
    frames = (Warmup + Window) / 8704 + 2;
    cfg = bf_target_cfg(fmt, offset);
    watchdog_limit = longint'(frames + 3) * 8704 + 20000;
    reset_dut();
    bf_bench_clear(1'b1);
    start_bf_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    repeat (Warmup) @(posedge clk);
    open_bf_window();
    while (window_cycles < Window) @(posedge clk);
    close_bf_window();
    what = $sformatf("target 1 (beamformer on, %s, detect, offset %0d)", fmt ? "4+4" : "8+8, rq",
                     offset);
    $display("%s: ingress tready low in %0d cycles (all ports)", what, u_mon.ready_low_cycles);
    check_bf_window(cfg, what, 1'b1, xeng_worst, bf_rate, cycles);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_bf(1'b1, 1'b1);
    check_monitors(1'b0);
    $display("target 1 (beamformer on): blocks lost %0d, beamformer blocks dropped %0d (see scoreboard lines)",
             euf_scoreboard::pending(P), euf_scoreboard::bf_skipped);
  endtask

  // TARGET 2 PERIODS
  // A run is cut into periods that follow each other without a gap. Closing a period takes the
  // cell and copy latency of the monitors and restarts their statistics, while the heads in
  // flight stay, so every tail ejected in the run falls in exactly one period.
  typedef struct {
    longint first;  // first cycle
    longint cycles;
    int     cell_max;
    longint cell_count;
    longint cell_sum;
    int     copy_max;
    longint copy_count;
    longint copy_sum;
    int     orphans;  // cell tails without a head
    int     reused;  // head tags reused in flight
  } latency_period_t;

  longint period_start;
  longint period_cells;  // cells measured in the closed periods
  longint period_copies;

  task automatic start_latency_periods();
    u_mon.clear_latency();
    u_bf_mon.clear_latency();
    period_start = cycle;
    period_cells = 0;
    period_copies = 0;
  endtask

  function automatic latency_period_t close_latency_period();
    latency_period_t r;
    r.first = period_start;
    r.cycles = cycle - period_start;
    r.cell_max = u_mon.latency_max;
    r.cell_count = u_mon.latency_count;
    r.cell_sum = u_mon.latency_sum;
    r.copy_max = u_bf_mon.copy_latency_max;
    r.copy_count = u_bf_mon.copy_latency_count;
    r.copy_sum = u_bf_mon.copy_latency_sum;
    r.orphans = u_mon.orphan_tails;
    r.reused = u_mon.reused_tags;
    period_cells += r.cell_count;
    period_copies += r.copy_count;
    u_mon.clear_latency();
    u_bf_mon.clear_latency();
    period_start = cycle;
    return r;
  endfunction

  function automatic string latency_text(latency_period_t r);
    return $sformatf("cells %0d cycles worst, %0.1f mean over %0d; copies %0d worst, %0.1f mean over %0d",
                     r.cell_max, length_mean(r.cell_sum, r.cell_count), r.cell_count, r.copy_max,
                     length_mean(r.copy_sum, r.copy_count), r.copy_count);
  endfunction

  task automatic check_latency_period(string what, latency_period_t r, bit need_copies,
                                      output int fails);
    int fails_before;
    fails_before = n_fail;
    $display("%s: target 2 over cycles %0d to %0d: %s, limit %0d", what, r.first,
             r.first + r.cycles - 1, latency_text(r), Target2Cycles);
    check(r.cell_count > 0, $sformatf("%s: no cell latency measured", what));
    if (need_copies) check(r.copy_count > 0, $sformatf("%s: no copy latency measured", what));
    check(r.cell_max <= Target2Cycles,
          $sformatf("%s: cell latency %0d cycles exceeds %0d", what, r.cell_max, Target2Cycles));
    check(r.copy_max <= Target2Cycles,
          $sformatf("%s: copy latency %0d cycles exceeds %0d", what, r.copy_max, Target2Cycles));
    check(r.orphans == 0 && r.reused == 0,
          $sformatf("%s: %0d cell tails without a head, %0d head tags reused in flight", what,
                    r.orphans, r.reused));
    fails = n_fail - fails_before;
  endtask

  // Once the run has drained, every cell sent and every copy that reached the beamformer
  // ejector was measured in one of the periods.
  task automatic check_latency_run(string what);
    longint cells_sent;
    cells_sent = 0;
    for (int t = 0; t < P; t++) cells_sent += longint'(euf_ref_model::sent_cells[t]);
    check(u_mon.head_cycle.num() == 0,
          $sformatf("%s: %0d cells injected and never ejected", what, u_mon.head_cycle.num()));
    check(period_cells == cells_sent,
          $sformatf("%s: latency measured for %0d cells, %0d cells sent", what, period_cells,
                    cells_sent));
    check(period_copies == u_bf_mon.copy_tails,
          $sformatf("%s: latency measured for %0d copies, %0d copy tails", what, period_copies,
                    u_bf_mon.copy_tails));
    $display("%s: latency measured for %0d of %0d cells sent and %0d of %0d copies, %0d cells left in flight",
             what, period_cells, cells_sent, period_copies, u_bf_mon.copy_tails,
             u_mon.head_cycle.num());
  endtask

  // TARGETS 1 AND 2 AT EVERY OFFSET
  // One frame for each offset of the densest comb, 0 to 31 in turn, each committed under
  // traffic to take effect at its frame's first group. After its activation the next commit is
  // requested, and a window of whole two-group periods is measured once the blocks of the
  // previous offset have left, for the rates and round time of target 1. Target 2 takes every
  // cell and copy ejected from one activation to the next, the rounds that settle after the
  // commit included, and the period of the last offset runs to the end of the drain. Nothing
  // may be lost or dropped over the run. Each offset ends with a verdict per target, so that a
  // target 2 miss does not hide the state of target 1.
  //
  // A period is cut when the STATUS poll first sees the commit applied, a few cycles after the
  // activation, and by tail ejection. The first tails of a period can therefore belong to cells
  // injected under the previous offset.
  function automatic string sweep_what(bit fmt, int k);
    return $sformatf("sweep (%s, detect) offset %2d", fmt ? "4+4" : "8+8, rq", k);
  endfunction

  task automatic sweep_target2(bit fmt, int k, bit last, output int cell_worst,
                               output int copy_worst, output int fails);
    latency_period_t r;
    cell_worst = 0;
    copy_worst = 0;
    fails = 0;
`ifndef EUF_TB_IDEAL
    r = close_latency_period();
    cell_worst = r.cell_max;
    copy_worst = r.copy_max;
    check_latency_period({sweep_what(fmt, k), last ? ", activation to the end of the drain"
                                                   : ", activation to the next activation"},
                         r, 1'b1, fails);
`endif
  endtask

  task automatic sweep_verdict(bit fmt, int k, int target1_fails, int target2_fails);
    $display("%s: target 1 %s, target 2 %s", sweep_what(fmt, k),
             (target1_fails == 0) ? "met" : $sformatf("FAILED (%0d checks)", target1_fails),
             (target2_fails == 0) ? "met" : $sformatf("FAILED (%0d checks)", target2_fails));
  endtask

  task automatic test_bf_sweep(bit fmt);
    localparam int Offsets = 32;
    localparam int FirstSettle = 1200;  // start to window, past the first blocks
    localparam int Settle = 800;  // activation to window, past the blocks of the last offset
    localparam int SweepWindow = 272 * 26;
    euf_ref_model::cfg_t segment[$];
    euf_ref_model::cfg_t c;
    bit [31:0] status;
    real xeng_worst[Offsets], bf_rate[Offsets], cycles[Offsets];
    int cell_latency[Offsets], copy_latency[Offsets];
    int worst_round, best_round, worst_xeng, best_xeng, worst_bf, best_bf;
    int target1_fails[Offsets], target2_fails[Offsets];
    longint ready_low_before;
    string target1_failed, target2_failed;
    for (int k = 0; k < Offsets; k++) begin
      c = bf_target_cfg(fmt, k);
      c.start_ts = StartTs + longint'(k * tsamples(fmt));
      segment.push_back(c);
    end
    watchdog_limit = cycle + longint'(Offsets + 2) * frame_cycles_of(Channels) + 80000;
    reset_dut();
    euf_scoreboard::clear();
    bf_bench_clear(1'b1);
    start_latency_periods();
    start_bf_run(segment[0]);
    clear_plan();
    for (int p = 0; p < P; p++)
      foreach (segment[k]) plan[p].push_back(normal_frame(segment[k].start_ts, fmt, Channels));
    random_skew(32);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks and %0d beamformer blocks predicted",
             euf_ref_model::predicted_blocks, euf_ref_model::bf_rounds);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    ready_low_before = 0;

    for (int k = 0; k < Offsets; k++) begin
      string what;
      int fails_before;
      if (k > 0) begin
        await_commit(1'b1, 2 * frame_cycles_of(Channels), status);
        sweep_target2(fmt, k - 1, 1'b0, cell_latency[k-1], copy_latency[k-1], target2_fails[k-1]);
        sweep_verdict(fmt, k - 1, target1_fails[k-1], target2_fails[k-1]);
        u_apb.read_expect(`EUF_RA_BF_SEL_ACT, cfg_bf_sel(segment[k]),
                          $sformatf("BF_SEL_ACT for offset %0d", k));
      end
      if (k + 1 < Offsets) begin
        c = segment[k+1];
        write_bf_selection(c);
        u_apb.configure(1'b1, c.fmt, euf_ref_model::scode(c), euf_ref_model::ecode(c),
                        c.channels, c.start_ts, 96, 65535);
        u_apb.write_ok(`EUF_RA_CTRL, cfg_ctrl(c, 1'b1));
        u_apb.request_commit();
      end
      repeat ((k == 0) ? FirstSettle : Settle) @(posedge clk);
      open_bf_window();
      while (window_cycles < SweepWindow) @(posedge clk);
      close_bf_window();
      what = sweep_what(fmt, k);

      // Target 1 over the window, with tready since the last offset
      fails_before = n_fail;
      check_bf_window(segment[k], what, 1'b0, xeng_worst[k], bf_rate[k], cycles[k]);
      $display("%s: ingress tready low in %0d cycles since the last offset", what,
               u_mon.ready_low_cycles - ready_low_before);
      check(u_mon.ready_low_cycles == ready_low_before,
            $sformatf("%s: ingress tready low in %0d cycles", what,
                      u_mon.ready_low_cycles - ready_low_before));
      ready_low_before = u_mon.ready_low_cycles;
      target1_fails[k] = n_fail - fails_before;
    end
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    wait_traffic();
    sweep_target2(fmt, Offsets - 1, 1'b1, cell_latency[Offsets-1], copy_latency[Offsets-1],
                  target2_fails[Offsets-1]);
    sweep_verdict(fmt, Offsets - 1, target1_fails[Offsets-1], target2_fails[Offsets-1]);

    worst_round = 0;
    best_round = 0;
    worst_xeng = 0;
    best_xeng = 0;
    worst_bf = 0;
    best_bf = 0;
    for (int k = 1; k < Offsets; k++) begin
      if (cycles[k] > cycles[worst_round]) worst_round = k;
      if (cycles[k] < cycles[best_round]) best_round = k;
      if (xeng_worst[k] < xeng_worst[worst_xeng]) worst_xeng = k;
      if (xeng_worst[k] > xeng_worst[best_xeng]) best_xeng = k;
      if (bf_rate[k] < bf_rate[worst_bf]) worst_bf = k;
      if (bf_rate[k] > bf_rate[best_bf]) best_bf = k;
    end
    $display("sweep (%s, detect) over offsets 0 to %0d, %0d cycles each: cycles per round %0.2f worst (offset %0d) to %0.2f best (offset %0d); X-engine egress %0.2f Gb/s worst port worst (offset %0d) to %0.2f best (offset %0d); beamformer %0.2f Gb/s worst (offset %0d) to %0.2f best (offset %0d)",
             fmt ? "4+4" : "8+8, rq", Offsets - 1, SweepWindow, cycles[worst_round],
             worst_round, cycles[best_round], best_round, xeng_worst[worst_xeng], worst_xeng,
             xeng_worst[best_xeng], best_xeng, bf_rate[worst_bf], worst_bf, bf_rate[best_bf],
             best_bf);
`ifndef EUF_TB_IDEAL
    begin
      int worst_cell, worst_copy;
      worst_cell = 0;
      worst_copy = 0;
      for (int k = 1; k < Offsets; k++) begin
        if (cell_latency[k] > cell_latency[worst_cell]) worst_cell = k;
        if (copy_latency[k] > copy_latency[worst_copy]) worst_copy = k;
      end
      $display("sweep (%s, detect) over offsets 0 to %0d, every cycle of the run: latency %0d cycles worst for cells (offset %0d), %0d for copies (offset %0d), limit %0d",
               fmt ? "4+4" : "8+8, rq", Offsets - 1, cell_latency[worst_cell], worst_cell,
               copy_latency[worst_copy], worst_copy, Target2Cycles);
    end
`endif
    target1_failed = "";
    target2_failed = "";
    for (int k = 0; k < Offsets; k++) begin
      if (target1_fails[k] != 0) target1_failed = {target1_failed, $sformatf(" %0d", k)};
      if (target2_fails[k] != 0) target2_failed = {target2_failed, $sformatf(" %0d", k)};
    end
    $display("sweep (%s, detect) by target: target 1 failed at offsets%s, target 2 failed at offsets%s",
             fmt ? "4+4" : "8+8, rq", (target1_failed == "") ? " none" : target1_failed,
             (target2_failed == "") ? " none" : target2_failed);
    check_counters(1'b1, 1'b1);
    check_bf(1'b1, 1'b1);
`ifndef EUF_TB_IDEAL
    check_latency_run("sweep");
`endif
    check_monitors(1'b0);
  endtask

  function automatic int max_of3(int a, int b, int c);
    return (a > b) ? ((a > c) ? a : c) : ((b > c) ? b : c);
  endfunction

  // TARGET 2
  // The densest comb at the offset given by +BF_OFFSET, 8+8 with rq or 4+4, detect set, at full
  // load. Every cell and every copy of the run must leave within 64 cycles of its head's
  // injection, and every tile must take the OR of the own bits of each notification window at
  // its end. The figures are given for the warm-up, for the 50,000 cycles after it, through
  // which the F-engines must still be sending, and for the drain.
  task automatic test_bf_target2(bit fmt);
    localparam int Warmup = 5000;
    localparam int Window = 50000;
    int frames;
    int offset;
    int fails;
    longint windows_before;
    longint windows_in_window;
    latency_period_t period[3];
    string period_names[3];
    string what;
    if (!$value$plusargs("BF_OFFSET=%d", offset)) offset = BfOffset;
    frames = (Warmup + Window) / frame_cycles_of(Channels) + 2;
    cfg = bf_target_cfg(fmt, offset);
    watchdog_limit = longint'(frames + 3) * 8704 + 20000;
    what = $sformatf("target 2 (beamformer on, %s, detect, offset %0d)", fmt ? "4+4" : "8+8, rq",
                     offset);
    reset_dut();
    bf_bench_clear(1'b1);
    start_latency_periods();
    start_bf_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    repeat (Warmup) @(posedge clk);
    period[0] = close_latency_period();
    windows_before = u_mon.windows_checked;
    repeat (Window) @(posedge clk);
`ifndef EUF_TB_IDEAL
    $display("%s, window of %0d cycles after warm-up:", what, Window);
    u_mon.print_latency();
    u_bf_mon.print_latency();
`endif
    period[1] = close_latency_period();
    windows_in_window = u_mon.windows_checked - windows_before;
    check(feng_done !== {P{1'b1}},
          $sformatf("%s: the F-engines ended before the end of the window", what));
    wait_traffic();
    period[2] = close_latency_period();
    check_counters(1'b1, 1'b1);
    check_bf(1'b1, 1'b1);
    check_monitors(1'b0);
`ifndef EUF_TB_IDEAL
    period_names = '{"start and warm-up", "window", "drain"};
    foreach (period[i])
      check_latency_period({what, ", ", period_names[i]}, period[i], i == 1, fails);
    check_latency_run(what);
    check(windows_in_window >= Window / 8 - 1,
          $sformatf("%s: %0d notification windows checked in %0d cycles", what,
                    windows_in_window, Window));
    $display("%s: cells %0d cycles worst, %0.1f mean over %0d in the window (%0d worst over the run), copies %0d worst, %0.1f mean over %0d (%0d over the run), limit %0d; notification: %0d windows checked, %0d in the window, %0d disagreements",
             what, period[1].cell_max, length_mean(period[1].cell_sum, period[1].cell_count),
             period[1].cell_count,
             max_of3(period[0].cell_max, period[1].cell_max, period[2].cell_max),
             period[1].copy_max, length_mean(period[1].copy_sum, period[1].copy_count),
             period[1].copy_count,
             max_of3(period[0].copy_max, period[1].copy_max, period[2].copy_max), Target2Cycles,
             u_mon.windows_checked, windows_in_window, u_mon.window_errors);
`endif
  endtask

  // TARGET 3
  // Bypass share at full load with the densest comb, the beamformer output counted with the
  // others, then the idle tiles' enables in 8-source mode with the beamformer on.
  task automatic test_bf_target3();
    int frames;
    bit [31:0] bypass_start[P];
    bit [31:0] hops_start[P];
    bit [31:0] bypass_end[P];
    bit [31:0] hops_end[P];
    bit [31:0] value;
    longint counted_bypass, counted_hops, seen_bypass, seen_hops, total;
    longint worst[3];
    int units[3];
    string unit_names[3];
    if (P != 16) $fatal(1, "bf_target3 needs the 4x4 array");
    frames = (Target3Warmup + Target3Window) / 8704 + 2;

    // Bypass share
    cfg = with_bf(make_cfg(1'b0, 0, 0, Channels, StartTs), 0, BfOffset);
    watchdog_limit = 2 * longint'(frames + 3) * 8704 + 80000;
    reset_dut();
    bf_bench_clear(1'b1);
    start_bf_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    repeat (Target3Warmup) @(posedge clk);
    for (int t = 0; t < P; t++) read_hops_bf(t, bypass_start[t], hops_start[t]);
    u_pmon.clear_window();
    u_bf_mon.hop_window = 0;
    u_bf_mon.bypass_window = 0;
    u_pmon.measure = 1'b1;
    u_bf_mon.measure_hops = 1'b1;
    while (u_pmon.window_cycles < Target3Window) @(posedge clk);
    u_pmon.measure = 1'b0;
    u_bf_mon.measure_hops = 1'b0;
    for (int t = 0; t < P; t++) read_hops_bf(t, bypass_end[t], hops_end[t]);
    counted_bypass = 0;
    counted_hops = 0;
    seen_bypass = u_bf_mon.bypass_window;
    seen_hops = u_bf_mon.hop_window;
    for (int t = 0; t < P; t++) begin
      counted_bypass += longint'(bypass_end[t] - bypass_start[t]);
      counted_hops += longint'(hops_end[t] - hops_start[t]);
      seen_bypass += u_pmon.bypass_window[t];
      seen_hops += u_pmon.hop_window[t];
    end
    $display("  beamformer output of tile %0d: %0d of %0d VN0 flit-hops bypassed (%5.1f%%)",
             BfTile, u_bf_mon.bypass_window, u_bf_mon.hop_window,
             percent(u_bf_mon.bypass_window, u_bf_mon.hop_window));
    $display("target 3 bypass (beamformer on, 8+8): %0d of %0d VN0 flit-hops took the bypass, %0.1f%% (BYPASS/HOPS over %0d cycles after warm-up; monitor %0.1f%%); limit %0d%%",
             counted_bypass, counted_hops, percent(counted_bypass, counted_hops), Target3Window,
             percent(seen_bypass, seen_hops), BypassPercent);
    check(u_bf_mon.hop_window > 0, "no flit-hop on the beamformer output in the window");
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
    check_bf(1'b1, 1'b1);

    // After the drain, HOPS and BYPASS equal the monitor's counts, and the total follows from
    // XY routing and the branches of the copies.
    total = 0;
    for (int t = 0; t < P; t++) begin
      longint hops_seen, bypass_seen;
      hops_seen = u_pmon.hop_total[t] + ((t == BfTile) ? u_bf_mon.hop_total : 0);
      bypass_seen = u_pmon.bypass_total[t] + ((t == BfTile) ? u_bf_mon.bypass_total : 0);
      u_apb.read_tile(t, `EUF_TA_HOPS, value);
      check(longint'(value) == hops_seen,
            $sformatf("tile %0d HOPS %0d after the drain, monitor %0d", t, value, hops_seen));
      u_apb.read_tile(t, `EUF_TA_BYPASS, value);
      check(longint'(value) == bypass_seen,
            $sformatf("tile %0d BYPASS %0d after the drain, monitor %0d", t, value,
                      bypass_seen));
      total += hops_seen;
    end
    check(total == longint'(euf_ref_model::predicted_rounds) * round_flit_hops(cfg) +
          euf_ref_model::bf_branch_hops,
          $sformatf("%0d VN0 flit-hops, XY routing and the copy branches give %0d", total,
                    longint'(euf_ref_model::predicted_rounds) * round_flit_hops(cfg) +
                    euf_ref_model::bf_branch_hops));
    check(u_bf_mon.hop_total == longint'(`EUF_CELL_FLITS + 1) * u_bf_mon.copy_tails,
          $sformatf("%0d flit-hops on the beamformer output for %0d copies", u_bf_mon.hop_total,
                    u_bf_mon.copy_tails));

    // Idle tiles in 8-source mode. BF_TILE is below P/2, so no copy crosses an idle tile.
    units = '{EnStg, EnEjc, EnSeq};
    unit_names = '{"staging", "ejector", "sequencer"};
    cfg = with_bf(make_cfg(1'b0, 1, 1, Channels, StartTs), 0, BfOffset);
    use_ref_sched = 1'b0;
    reset_dut();
    euf_scoreboard::clear();
    bf_bench_clear(1'b1);
    write_sched_table(RefSchedS8E8);
    start_bf_run(cfg);
    clear_plan();
    plan_streams(cfg.sources, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    u_mon.ready_low_cycles = 0;
    feng_go = 1'b1;
    repeat (Target3Warmup) @(posedge clk);
    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    while (u_pmon.window_cycles < Target3Window) @(posedge clk);
    u_pmon.measure = 1'b0;
    foreach (worst[u]) worst[u] = 0;
    for (int t = 0; t < P; t++) begin
      if (!idle_tile(cfg, t)) continue;
      for (int k = 0; k < 3; k++) begin
        if (u_pmon.enable_high[units[k]][t] > worst[k]) worst[k] = u_pmon.enable_high[units[k]][t];
        check(u_pmon.enable_high[units[k]][t] * 100 <= u_pmon.window_cycles * IdlePercent,
              $sformatf("tile %0d %s enable high in %0d of %0d cycles", t, unit_names[k],
                        u_pmon.enable_high[units[k]][t], u_pmon.window_cycles));
      end
      check(u_pmon.hop_window[t] == 0,
            $sformatf("tile %0d routed %0d VN0 flits outside the XY paths", t,
                      u_pmon.hop_window[t]));
    end
    $display("target 3 idle (beamformer on): tiles 8 to 15 over %0d cycles, worst enable high %0.2f%% staging, %0.2f%% ejector, %0.2f%% sequencer; limit %0d%%",
             u_pmon.window_cycles, percent(worst[0], u_pmon.window_cycles),
             percent(worst[1], u_pmon.window_cycles), percent(worst[2], u_pmon.window_cycles),
             IdlePercent);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_bf(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // HOPS and BYPASS of a tile read under traffic, between the monitor's counts at the request
  // and at the response. BF_TILE's counters include its beamformer output.
  task automatic read_hops_bf(int t, output bit [31:0] bypass, output bit [31:0] hops);
    longint low;
    low = u_pmon.bypass_total[t] + ((t == BfTile) ? u_bf_mon.bypass_total : 0);
    u_apb.read_tile(t, `EUF_TA_BYPASS, bypass);
    check(in_range(bypass, low, u_pmon.bypass_total[t] +
                   ((t == BfTile) ? u_bf_mon.bypass_total : 0)),
          $sformatf("tile %0d BYPASS %0d outside the monitor's counts over the read", t,
                    bypass));
    low = u_pmon.hop_total[t] + ((t == BfTile) ? u_bf_mon.hop_total : 0);
    u_apb.read_tile(t, `EUF_TA_HOPS, hops);
    check(in_range(hops, low, u_pmon.hop_total[t] + ((t == BfTile) ? u_bf_mon.hop_total : 0)),
          $sformatf("tile %0d HOPS %0d outside the monitor's counts over the read", t, hops));
  endtask

  // COMMITS UNDER TRAFFIC
  // One frame per configuration, the beamformer never stalling. The format, the source count and
  // the egress count change under the densest comb, which selects the odd groups. The comb then
  // moves to the even groups, so the last group of one frame and group 0 of the next are both
  // selected, back to back. Then the spacing changes, a commit clears BF_EN and the next sets it
  // with group 0 selected, so the first round under it carries a selected channel. No block may
  // be lost or dropped.
  task automatic test_bf_commits();
    euf_ref_model::cfg_t segment[$];
    euf_ref_model::cfg_t c;
    bit [31:0] status;
    longint total_cycles;
    c = with_bf(make_cfg(1'b0, 0, 0, Channels, StartTs), 0, 16 + BfOffset);
    segment.push_back(c);
    c.fmt = 1'b1;
    segment.push_back(c);
    c.sources = P / 2;
    segment.push_back(c);
    c.egress = P / 2;
    segment.push_back(c);
    c = with_bf(c, 0, BfOffset);
    segment.push_back(c);
    c = with_bf(c, 1, 40);  // L = 64
    segment.push_back(c);
    c = without_bf(c);
    segment.push_back(c);
    c = with_bf(c, 2, 7, 0, 511);  // L = 128 in the low half of the band
    segment.push_back(c);
    for (int i = 1; i < segment.size(); i++)
      segment[i].start_ts = segment[i-1].start_ts + longint'(tsamples(segment[i-1].fmt));
    total_cycles = longint'(segment.size()) * frame_cycles_of(Channels);
    watchdog_limit = total_cycles + 80000;

    reset_dut();
    bf_bench_clear(1'b1);
    start_bf_run(segment[0]);
    clear_plan();
    for (int p = 0; p < P; p++)
      foreach (segment[i])
        if (p < segment[i].sources)
          plan[p].push_back(normal_frame(segment[i].start_ts, segment[i].fmt, Channels));
    random_skew(32);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks and %0d beamformer blocks predicted",
             euf_ref_model::predicted_blocks, euf_ref_model::bf_rounds);
    begin
      int adjacent;
      adjacent = 0;
      for (int i = 1; i < euf_ref_model::bf_expected.size(); i++)
        if (euf_ref_model::bf_expected[i].chan / 16 == 0 &&
            euf_ref_model::bf_expected[i-1].chan / 16 == Channels / 16 - 1)
          adjacent++;
      check(adjacent > 0, "no two selected rounds back to back in the plan");
    end
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;

    for (int i = 1; i < segment.size(); i++) begin
      c = segment[i];
      write_bf_selection(c);
      u_apb.configure(1'b1, c.fmt, euf_ref_model::scode(c), euf_ref_model::ecode(c), c.channels,
                      c.start_ts, 96, 65535);
      u_apb.request_commit();
      await_commit(1'b1, 3 * frame_cycles_of(Channels), status);
      u_apb.read_expect(`EUF_RA_BF_SEL_ACT, cfg_bf_sel(c),
                        $sformatf("BF_SEL_ACT after commit %0d", i));
      u_apb.read_expect(`EUF_RA_BF_RANGE_ACT, cfg_bf_range(c),
                        $sformatf("BF_RANGE_ACT after commit %0d", i));
    end

    wait_traffic();
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    check_bf(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // RESET, DEAD SOURCE AND LATE CELLS
  // A reset lands in the middle of a beamformer block. The port's tvalid must be low from the
  // first cycle with rst_n low, the block in progress ends without tlast, and nothing is offered
  // until a commit sets BF_EN again. The first access after the reset reads BF_SEL. Then a run
  // with a dead source and a zero drain bound, so that copies and cells arrive after their
  // blocks' release, is accounted block by block.
  task automatic test_bf_reset();
    bit [31:0] value;
    bit err;
    longint unsigned restart_ts;
    cfg = with_bf(make_cfg(1'b0, 0, 0, Channels, StartTs), 0, BfOffset);
    reset_dut();
    bf_bench_clear(1'b1);
    start_bf_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    wait (euf_scoreboard::bf_blocks_seen > 2 && euf_scoreboard::bf_in_block &&
          euf_scoreboard::bf_beat_index > 4);

    @(negedge clk);
    feng_abort = 1'b1;
    rst_n = 1'b0;
    euf_ref_model::clear();
    euf_scoreboard::abandon();
    euf_scoreboard::bf_abandon();
    u_bf_mon.clear();
    euf_scoreboard::bf_blocks_seen = 0;
    euf_scoreboard::bf_blocks_ok = 0;
    euf_scoreboard::bf_masked_seen = 0;
    repeat (20) @(posedge clk);
    feng_go = 1'b0;
    wait (feng_done === {P{1'b1}});
    feng_abort = 1'b0;
    u_bf.quiet = 1'b1;

    restart_ts = StartTs + 64'h100;
    clear_plan();
    plan_streams(P, restart_ts - 4, 1, cfg.fmt, Channels);
    plan_streams(P, restart_ts, 2, cfg.fmt, Channels);
    cfg.start_ts = restart_ts;
    euf_ref_model::hold_from_plan(P);
    for (int p = 0; p < P; p++)
      for (int g = 0; g < Channels / 16; g++) euf_ref_model::set_held(p, restart_ts - 4, g, 1'b0);
    euf_ref_model::predict(cfg);

    // First cycle after release
    @(posedge clk);
    rst_n <= 1'b1;
    feng_go = 1'b1;
    u_apb.read(`EUF_RA_BF_SEL, value, err);
    check(!err && value == `EUF_BF_SEL_RST,
          $sformatf("first read after reset: BF_SEL 0x%08h err %0d", value, err));
    u_apb.read_expect(`EUF_RA_BF_RANGE, `EUF_BF_RANGE_RST, "BF_RANGE after reset");
    u_apb.read_expect(`EUF_RA_BF_SEL_ACT, `EUF_BF_SEL_RST, "BF_SEL_ACT after reset");
    u_apb.read_expect(`EUF_RA_BF_RANGE_ACT, `EUF_BF_RANGE_RST, "BF_RANGE_ACT after reset");
`ifndef EUF_TB_IDEAL
    u_apb.read_tile(BfTile, `EUF_TA_BF_BLOCKS, value);
    check(value == 0, $sformatf("BF_BLOCKS %0d after reset", value));
    u_apb.read_tile(BfTile, `EUF_TA_BF_DROPPED, value);
    check(value == 0, $sformatf("BF_DROPPED %0d after reset", value));
    u_apb.read_tile(BfTile, `EUF_TA_BF_MASKED, value);
    check(value == 0, $sformatf("BF_MASKED %0d after reset", value));
`endif
    check(u_bf.valid_while_quiet == 0,
          $sformatf("beamformer tvalid high in %0d cycles after reset, before BF_EN was set",
                    u_bf.valid_while_quiet));
    u_bf.quiet = 1'b0;
    start_bf_run(cfg);
    wait_traffic();
    check_counters(1'b0, 1'b0);
    check_bf(1'b1, 1'b1);
    check(u_bf.reset_cycles_checked >= 20, "beamformer tvalid checked during reset");

    // Dead source and a zero drain bound
    begin
      localparam int LinkTimeout = 512;
      int dead_port;
      dead_port = P - 1;
      cfg = with_bf(make_cfg(1'b0, 0, 0, Channels, StartTs), 0, BfOffset);
      reset_dut();
      euf_scoreboard::clear();
      bf_bench_clear(1'b0);
      start_bf_run(cfg, 0, LinkTimeout);
      clear_plan();
      plan_streams(P, StartTs, 3, cfg.fmt, Channels);
      plan[dead_port][1].action = FRAME_DIE;
      plan[dead_port][1].die_beat = 1 + 128 * 10;
      predict_from_plan(cfg);
      euf_scoreboard::loss_allowed = 1'b1;
      feng_go = 1'b1;
      wait_traffic(2000, 5000);
      for (int p = 0; p < P; p++)
        check(euf_ref_model::expected[p].size() == 0 && euf_scoreboard::skipped_blocks[p] == 0,
              $sformatf("egress %0d: %0d blocks never left, %0d passed over", p,
                        euf_ref_model::expected[p].size(), euf_scoreboard::skipped_blocks[p]));
      u_apb.read_expect(`EUF_RA_ROUNDS, euf_ref_model::predicted_rounds, "ROUNDS");
      check_bf(1'b0, 1'b1);
      $display("dead source and drain bound 0: %0d beamformer blocks with a mask short of their round's sources",
               euf_scoreboard::bf_partial);
`ifndef EUF_TB_IDEAL
      u_apb.read_tile(dead_port, `EUF_TA_LINK_DOWN, value);
      check(value == 1, $sformatf("tile %0d LINK_DOWN %0d, expected 1", dead_port, value));
`endif
    end
    check_monitors(1'b0);
  endtask

  `EUF_TOP_TEST("bf_e2e", test_bf_e2e(3))
  `EUF_TOP_TEST("bf_nofork", test_bf_nofork())
  `EUF_TOP_TEST("bf_stall", test_bf_stall())
  `EUF_TOP_TEST("bf_target1", test_bf_target1(arg_fmt == 44))
  `EUF_TOP_TEST("bf_sweep", test_bf_sweep(arg_fmt == 44))
  `EUF_TOP_TEST("bf_target2", test_bf_target2(arg_fmt == 44))
  `EUF_TOP_TEST("bf_target3", test_bf_target3())
  `EUF_TOP_TEST("bf_commits", test_bf_commits())
  `EUF_TOP_TEST("bf_reset", test_bf_reset())
