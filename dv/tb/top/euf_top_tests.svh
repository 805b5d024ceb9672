  localparam longint unsigned StartTs = 64'h0000_0012_3456_7800;
  localparam int Channels = 1024;
  localparam int ResetBfOffset = 5;  // channel that the reset test selects for the beamformer

  euf_ref_model::cfg_t cfg;
  string               cases_dir;

  // COMMON STEPS
  task automatic reset_dut(int cycles = 16);
    feng_abort = 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    feng_go = 1'b0;
    feng_abort = 1'b0;
    rst_n <= 1'b1;
    repeat (ResetPipe + 1) @(posedge clk);
  endtask

  function automatic euf_ref_model::cfg_t make_cfg(bit fmt, int scode, int ecode, int channels,
                                                   longint unsigned start_ts);
    euf_ref_model::cfg_t c;
    c.ports = P;
    c.fmt = fmt;
    c.sources = P >> scode;
    c.egress = P >> ecode;
    c.channels = channels;
    c.start_ts = start_ts;
    c.rq = 1'b0;
    c.detect = 1'b0;
    c.zero = 1'b0;
    return c;
  endfunction

  // CTRL word of a configuration, with its RFI bits.
  function automatic bit [31:0] cfg_ctrl(euf_ref_model::cfg_t c, bit run);
    bit [31:0] w;
    w = u_apb.ctrl_word(run, c.fmt, euf_ref_model::scode(c), euf_ref_model::ecode(c),
                        c.channels);
    w[`EUF_CTRL_RQ_BIT] = c.rq;
    w[`EUF_CTRL_DETECT_BIT] = c.detect;
    w[`EUF_CTRL_ZERO_BIT] = c.zero;
    return w;
  endfunction

  // SCHEDULE TABLES
  // +SCHED=ref writes the reference schedule into every tile's shadow table before the commit,
  // +SCHED=rot the rotation j = (t + k) mod 16, and each entry is read back. Without the
  // argument the tables keep their reset value. The reference exists for the 4x4 array only.
  `include "euf_ref_sched.svh"
  bit use_ref_sched = 1'b0;
  bit use_rot_sched = 1'b0;

  function automatic int sched_entry(bit reference, int tile, int slot);
    return reference ? RefSched[tile][slot] : (tile + slot) % 16;
  endfunction

  task automatic load_sched(bit reference);
    if (reference && P != 16) $fatal(1, "the reference schedule is for the 4x4 array");
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < 16; k++) begin
        u_apb.write_ok(`EUF_RA_TILE_BASE + 16'(t * 256) + 16'(`EUF_TA_SCHED + 4 * k),
                       32'(sched_entry(reference, t, k)));
      end
    end
    for (int t = 0; t < P; t++) begin
      for (int k = 0; k < 16; k++) begin
        u_apb.read_expect(`EUF_RA_TILE_BASE + 16'(t * 256) + 16'(`EUF_TA_SCHED + 4 * k),
                          32'(sched_entry(reference, t, k)), "schedule entry");
      end
    end
  endtask

  task automatic load_ref_sched();
    load_sched(1'b1);
  endtask

  task automatic start_run(euf_ref_model::cfg_t c, int drain = 96, int lto = 65535);
    bit [31:0] status;
    u_apb.read_expect(`EUF_RA_ID, `EUF_ID_VALUE, "ID");
    u_apb.configure(1'b1, c.fmt, euf_ref_model::scode(c), euf_ref_model::ecode(c), c.channels,
                    c.start_ts, drain, lto);
    if (c.rq || c.detect || c.zero) u_apb.write_ok(`EUF_RA_CTRL, cfg_ctrl(c, 1'b1));
    if (use_ref_sched) load_sched(1'b1);
    else if (use_rot_sched) load_sched(1'b0);
    u_apb.commit(1'b1, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, cfg_ctrl(c, 1'b1), "ACTIVE after commit");
  endtask

  task automatic predict_from_plan(euf_ref_model::cfg_t c);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict(c);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
  endtask

  // Waits for the F-engines, then for every predicted block, then a quiet spell for extras.
  // A run that stops delivering blocks ends here after a stall, so that the scoreboard can list
  // the missing blocks. The watchdog stays the backstop for a bench that hangs elsewhere.
  task automatic wait_traffic(int quiet = 2000, int stall = 20000);
    int seen;
    int idle;
    wait (feng_done === {P{1'b1}});
    seen = euf_scoreboard::block_count.sum();
    idle = 0;
    while (euf_scoreboard::pending(P) != 0 && idle < stall) begin
      @(posedge clk);
      if (euf_scoreboard::block_count.sum() != seen) begin
        seen = euf_scoreboard::block_count.sum();
        idle = 0;
      end else begin
        idle++;
      end
    end
    if (idle >= stall) $display("%0t no block for %0d cycles, %0d still expected", $time, stall,
                                euf_scoreboard::pending(P));
    repeat (quiet) @(posedge clk);
  endtask

  // COUNTERS
  // Expected tile counters of the error kinds, zero unless a test sets them.
  int exp_error[int];

  function automatic int error_key(int tile, bit [7:0] offset);
    return tile * 256 + int'(offset);
  endfunction

  function automatic int expected_error(int tile, bit [7:0] offset);
    return exp_error.exists(error_key(tile, offset)) ? exp_error[error_key(tile, offset)] : 0;
  endfunction

  // Rounds, skips and cells from the model's prediction, error counters from exp_error.
  task automatic check_counters(bit check_skips, bit check_errors);
    bit [31:0] value;
    bit [7:0] offsets[7];
    string names[7];
    offsets = '{`EUF_TA_LATE, `EUF_TA_OVERFLOW, `EUF_TA_DUP, `EUF_TA_HDR_ERR, `EUF_TA_LINK_DOWN,
                `EUF_TA_LATE_CELL, `EUF_TA_LEN_ERR};
    names = '{"LATE", "OVERFLOW", "DUP", "HDR_ERR", "LINK_DOWN", "LATE_CELL", "LEN_ERR"};
    u_apb.read_expect(`EUF_RA_ROUNDS, euf_ref_model::predicted_rounds, "ROUNDS");
    if (check_skips) u_apb.read_expect(`EUF_RA_SKIPS, euf_ref_model::skipped_groups, "SKIPS");
`ifndef EUF_TB_IDEAL
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_CELLS_SENT, value);
      check(value == euf_ref_model::sent_cells[t],
            $sformatf("tile %0d CELLS_SENT %0d, expected %0d", t, value,
                      euf_ref_model::sent_cells[t]));
      u_apb.read_tile(t, `EUF_TA_CELLS_RECV, value);
      check(value == euf_ref_model::recv_cells[t],
            $sformatf("tile %0d CELLS_RECV %0d, expected %0d", t, value,
                      euf_ref_model::recv_cells[t]));
      u_apb.read_tile(t, `EUF_TA_MASKED, value);
      check(value == euf_ref_model::masked_cells[t],
            $sformatf("tile %0d MASKED %0d, expected %0d", t, value,
                      euf_ref_model::masked_cells[t]));
      if (check_errors) begin
        for (int k = 0; k < 7; k++) begin
          u_apb.read_tile(t, offsets[k], value);
          check(value == expected_error(t, offsets[k]),
                $sformatf("tile %0d %s %0d, expected %0d", t, names[k], value,
                          expected_error(t, offsets[k])));
        end
      end
    end
`endif
  endtask

  task automatic check_monitors(bit full);
    check(reset_port_errors == 0,
          $sformatf("%0d cycles with ready high in reset or unknown after it", reset_port_errors));
`ifndef EUF_TB_IDEAL
    check(u_mon.orphan_tails == 0, $sformatf("%0d tails without a head", u_mon.orphan_tails));
    check(u_mon.reused_tags == 0, $sformatf("%0d head tags reused in flight", u_mon.reused_tags));
    check(u_mon.windows_checked > 0, "no notification window checked");
    check(u_mon.window_errors == 0,
          $sformatf("%0d windows where a tile took a vector other than the OR of the own bits",
                    u_mon.window_errors));
    if (full) u_mon.print_latency();
`endif
  endtask

  task automatic finish_test();
    euf_scoreboard::final_check(P, test_name != "model" && test_name != "rfi_model"
                                && test_name != "bf_regs");
    if (!euf_scoreboard::bf_checked) euf_scoreboard::bf_final_check(1'b0);
    report_totals(test_name);
    if (n_fail != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  function automatic void random_skew(int max_cycles);
    for (int p = 0; p < P; p++) port_start_delay[p] = $urandom % (max_cycles + 1);
  endfunction

  // TESTS

  // Mapping of the model, no traffic.
  task automatic test_model();
    int errors;
    for (int fmt = 0; fmt < 2; fmt++)
    for (int sc = 0; sc < 3; sc++)
    for (int ec = 0; ec < 2; ec++) begin
      errors = euf_ref_model::mapping_errors(make_cfg(fmt[0], sc, ec, Channels, 0));
      check(errors == 0, $sformatf("mapping fmt %0d scode %0d ecode %0d: %0d errors", fmt, sc, ec,
                                   errors));
    end
    // A block beat taken straight from an ingress beat, as the specification states.
    begin
      euf_ref_model::block_t b;
      b.cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
      b.port = 3;
      b.ts = StartTs;
      b.chan = 16 * 5 + 3;
      b.mask = '1;
      for (int t = 0; t < 4; t++)
      for (int s = 0; s < P; s++)
      for (int h = 0; h < 2; h++)
        check(euf_ref_model::block_beat(b, 1 + t * P * 2 + s * 2 + h) ==
              data_beat(s, StartTs, 1'b0, 1 + 8 * b.chan + 2 * t + h), "8+8 beat copy");
      b.cfg = make_cfg(1'b1, 1, 1, Channels, StartTs);
      b.mask = 16'h0005;
      for (int t = 0; t < 8; t++)
      for (int s = 0; s < P / 2; s++)
        check(euf_ref_model::block_beat(b, 1 + t * (P / 2) + s) ==
              ((s == 0 || s == 2) ? data_beat(s, StartTs, 1'b1, 1 + 8 * b.chan + t) : '0),
              "4+4 beat copy with mask");
    end
    euf_scoreboard::lenient = 1'b1;
  endtask

  // End to end, 16 sources, 8+8, reset schedule, random spectra.
  task automatic test_e2e(int frames, int skew);
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, frames, cfg.fmt, Channels);
    random_skew(skew);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b1);
  endtask

  // NumPy spectra, checked against the NumPy blocks and the model.
  task automatic test_numpy();
    int fd, ports, frames, fmt, channels, sources, egress, n;
    longint unsigned start_ts;
    string meta;
    meta = {cases_dir, "/numpy_e2e_a.meta"};
    fd = $fopen(meta, "r");
    if (fd == 0) $fatal(1, "cannot open %s (run dv/scripts/gen_vectors.py first)", meta);
    n = $fscanf(fd, "%d %d %d %d %d %d %h", ports, frames, fmt, channels, sources, egress,
                start_ts);
    $fclose(fd);
    if (n != 7) $fatal(1, "%s: expected 7 fields, read %0d", meta, n);
    if (ports != P) $fatal(1, "%s is for %0d ports, the bench has %0d", meta, ports, P);
    cfg = make_cfg(fmt[0], (sources == P) ? 0 : ((sources == P / 2) ? 1 : 2),
                   (egress == P) ? 0 : 1, channels, start_ts);
    use_file_data = 1'b1;
    file_start_ts = start_ts;
    file_frames = frames;
    file_beats = 1 + 8 * channels;
    file_data.delete();
    $readmemh({cases_dir, "/numpy_e2e_a_ingress.hex"}, file_data);
    euf_scoreboard::use_alt = 1'b1;
    euf_scoreboard::alt_beats = 1 + 8 * cfg.sources;
    euf_scoreboard::alt_blocks = frames * (channels / 16) * (16 / cfg.egress);
    euf_scoreboard::alt_data.delete();
    $readmemh({cases_dir, "/numpy_e2e_a_egress.hex"}, euf_scoreboard::alt_data);
    check(file_data.num() == cfg.sources * frames * file_beats,
          $sformatf("numpy ingress vectors: %0d beats loaded", file_data.num()));
    check(euf_scoreboard::alt_data.num() ==
          cfg.egress * euf_scoreboard::alt_blocks * euf_scoreboard::alt_beats,
          $sformatf("numpy egress vectors: %0d beats loaded", euf_scoreboard::alt_data.num()));
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(cfg.sources, start_ts, frames, cfg.fmt, channels);
    random_skew(32);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // Target 1: every port at 51.2 Gb/s for 50,000 cycles after warm-up, X-engines never stall.
  task automatic test_target1(bit fmt);
    localparam int Warmup = 5000;
    localparam int Window = 50000;
    int frames;
    bit [31:0] rounds_start, rounds_end;
    real in_rate, out_rate, out_expected;
    frames = (Warmup + Window) / 8704 + 2;
    cfg = make_cfg(fmt, 0, 0, Channels, StartTs);
    watchdog_limit = longint'(frames + 3) * 8704 + 20000;
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    repeat (Warmup) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      ingress_beats[p] = 0;
      egress_beats[p] = 0;
    end
    window_cycles = 0;
    measure_window = 1'b1;
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds_start);
    while (window_cycles < Window) @(posedge clk);
    measure_window = 1'b0;
    u_apb.read_ok(`EUF_RA_ROUNDS, rounds_end);
    @(posedge clk);
    $display("target 1: %0d rounds in about %0d cycles, %0.1f cycles per round, the ingress delivers a group every 136",
             rounds_end - rounds_start, Window,
             real'(Window) / real'((rounds_end - rounds_start) == 0 ? 1 : rounds_end - rounds_start));
    $display("target 1: %0d cycles measured, ingress tready low in %0d cycles (all ports)",
             window_cycles, u_mon.ready_low_cycles);
    // One group of 128 data beats per 136 cycles gives 129 egress beats at S = P.
    out_expected = 128.0 * real'((1 + 8 * cfg.sources) * (16 / cfg.egress)) / 136.0 /
                   (real'(ClkPeriodPs) / 1000.0);
    for (int p = 0; p < P; p++) begin
      in_rate = gbps(ingress_beats[p], window_cycles);
      out_rate = gbps(egress_beats[p], window_cycles);
      $display("  port %2d: ingress %6.2f Gb/s, egress %6.2f Gb/s", p, in_rate, out_rate);
      check(in_rate > 51.1, $sformatf("port %0d ingress %0.2f Gb/s below 51.2", p, in_rate));
      check(out_rate > 0.99 * out_expected,
            $sformatf("port %0d egress %0.2f Gb/s, expected %0.2f", p, out_rate, out_expected));
    end
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
    $display("target 1: blocks lost %0d, unexpected %0d (see scoreboard line)",
             euf_scoreboard::pending(P), euf_scoreboard::unexpected.sum());
  endtask

  // Target 2: cell latency at full load and notification agreement.
  task automatic test_target2();
    localparam int Warmup = 3000;
    int frames;
    frames = 3;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    repeat (Warmup) @(posedge clk);
`ifndef EUF_TB_IDEAL
    u_mon.clear_latency();
`endif
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b1);
`ifndef EUF_TB_IDEAL
    check(u_mon.latency_count > 0, "no cell latency measured");
    check(u_mon.latency_max <= 64,
          $sformatf("cell latency %0d cycles exceeds 64", u_mon.latency_max));
    check(u_mon.head_cycle.num() == 0,
          $sformatf("%0d cells injected and never ejected", u_mon.head_cycle.num()));
    $display("notification: %0d windows checked, %0d disagreements", u_mon.windows_checked,
             u_mon.window_errors);
`endif
  endtask

  // Reset in mid-traffic, then an access and a beat in the first cycle after release.
  // RESET IN TRAFFIC
  // Every X-engine stops taking beats while egress_hold is set.
  bit egress_hold = 1'b0;

  for (genvar g = 0; g < P; g++) begin : g_egress_hold
    always @(egress_hold) begin
      gen_port[g].u_xeng.stall_start = 0;
      gen_port[g].u_xeng.stall_cycles = egress_hold ? 64'h7fff_ffff_ffff_ffff : 0;
      gen_port[g].u_xeng.mode = egress_hold ? READY_LONG_STALL : READY_ALWAYS;
    end
  end

  // Plans a new stream from restart_ts, whose first frame (restart_ts - 4) is only partly held.
  task automatic plan_restart(longint unsigned restart_ts);
    clear_plan();
    plan_streams(P, restart_ts - 4, 1, cfg.fmt, Channels);
    plan_streams(P, restart_ts, 2, cfg.fmt, Channels);
    for (int p = 0; p < P; p++) port_start_delay[p] = 0;
    cfg.start_ts = restart_ts;
    euf_ref_model::hold_from_plan(P);
    for (int p = 0; p < P; p++)
      for (int g = 0; g < Channels / 16; g++) euf_ref_model::set_held(p, restart_ts - 4, g, 1'b0);
    euf_ref_model::predict(cfg);
  endtask

  // First APB access after a reset
  typedef enum int {
    FIRST_CTRL,
    FIRST_RFI_INDEX,
    FIRST_SCHED
  } first_access_t;

  // Holds rst_n low for low_edges edges from the next negative edge and releases it. In cycle H
  // every F-engine offers the header of a new stream and an APB read of CTRL, or of RFI_INDEX or
  // SCHED[1] at the last tile, is set up. The F-engines stop at the reset, or one cycle before a
  // reset of one cycle, which leaves them no time to stop inside it.
  task automatic reset_and_offer(string what, int low_edges, first_access_t first,
                                 longint unsigned restart_ts);
    bit [31:0] value;
    bit err;
    int sched_reset;
    @(negedge clk);
    feng_abort = 1'b1;
    if (low_edges == 1) begin
      @(negedge clk);
      check(feng_done === {P{1'b1}}, $sformatf("%s: F-engines still sending", what));
    end
    rst_n = 1'b0;
    euf_ref_model::clear();
    euf_scoreboard::abandon();
    if (low_edges > 1) begin
      repeat (low_edges - 1) @(posedge clk);
      feng_go = 1'b0;
      check(feng_done === {P{1'b1}}, $sformatf("%s: F-engines still sending", what));
    end
    plan_restart(restart_ts);

    @(posedge clk);
    rst_n <= 1'b1;
    feng_abort = 1'b0;
    feng_go = 1'b1;
    if (first == FIRST_RFI_INDEX) begin
      u_apb.read(u_apb.tile_addr(P - 1, `EUF_TA_RFI_INDEX), value, err);
      check(!err && value == 0, $sformatf("%s: first read RFI_INDEX 0x%08h err %0d, expected 0",
                                          what, value, err));
    end else if (first == FIRST_SCHED) begin
      sched_reset = sched_entry(P == 16, P - 1, 1);
      u_apb.read(u_apb.tile_addr(P - 1, `EUF_TA_SCHED + 8'd4), value, err);
      check(!err && value == 32'(sched_reset),
            $sformatf("%s: first read SCHED[1] 0x%08h err %0d, expected %0d", what, value, err,
                      sched_reset));
      check(u_apb.last_cycles <= 256,
            $sformatf("%s: first read from setup in cycle H to PREADY took %0d cycles, bound 256",
                      what, u_apb.last_cycles));
    end else begin
      u_apb.read(`EUF_RA_CTRL, value, err);
      check(!err && value == `EUF_CTRL_RST,
            $sformatf("%s: first read CTRL 0x%08h err %0d, expected 0x%08h", what, value, err,
                      `EUF_CTRL_RST));
      check(u_apb.last_cycles == 4,
            $sformatf("%s: first read from setup in cycle H to PREADY took %0d cycles, expected 4",
                      what, u_apb.last_cycles));
    end
    for (int p = 0; p < P; p++) begin
      check(reset_first_take[p] == 2,
            $sformatf("%s: port %0d took the header offered in cycle H at H+%0d, expected H+2", what,
                      p, reset_first_take[p]));
    end
    $display("%s: reset of %0d cycles (edge L at cycle %0d, H at %0d), headers taken at H+2, first read %0d cycles",
             what, low_edges, reset_low_edge, reset_high_edge, u_apb.last_cycles);
  endtask

  // Holds rst_n low for exactly one edge, with the F-engines idle, and sets up an APB transfer
  // in cycle H + delay.
  task automatic reset_one_cycle_access(int delay, bit write, bit [15:0] addr, bit [31:0] wdata,
                                        output bit [31:0] rdata, output bit err);
    @(negedge clk);
    rst_n = 1'b0;
    euf_ref_model::clear();
    euf_scoreboard::abandon();
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (delay) @(posedge clk);
    u_apb.transfer(write, addr, wdata, write ? 4'hF : 4'h0, rdata, err);
  endtask

  // Waits for a commit to leave STATUS.pending and returns STATUS.
  task automatic commit_status(output bit [31:0] status);
    int polls = 0;
    do begin
      u_apb.read_ok(`EUF_RA_STATUS, status);
      polls++;
    end while (status[`EUF_ST_PENDING_BIT] && polls < 500);
  endtask

  // Resets of one cycle with the F-engines idle and a central access set up in cycle H or H+1.
  // The control block takes an access set up in cycle H at edge H, is reset at edge H+1 and
  // takes it again at edge H+2. Before each reset the shadow and the active registers read in
  // it hold other than their reset values.
  task automatic reset_central_accesses();
    bit [31:0] value;
    bit [31:0] status;
    bit err;
    bit [31:0] detect_ctrl = `EUF_CTRL_RST | (32'h1 << `EUF_CTRL_DETECT_BIT);

    // Commit written in cycle H
    u_apb.write_ok(`EUF_RA_CTRL, detect_ctrl);
    u_apb.write_ok(`EUF_RA_BF_SEL, 32'h1 << `EUF_BF_OFFSET_LSB);
    reset_one_cycle_access(0, 1'b1, `EUF_RA_CMD, 32'h1 << `EUF_CMD_COMMIT_BIT, value, err);
    check(!err && u_apb.last_cycles == 4,
          $sformatf("commit in cycle H: err %0d, %0d cycles from setup to PREADY, expected 4", err,
                    u_apb.last_cycles));
    commit_status(status);
    check(!status[`EUF_ST_PENDING_BIT] && status[`EUF_ST_APPLIED_BIT],
          $sformatf("commit in cycle H: STATUS 0x%08h, expected applied", status));
    u_apb.read_expect(`EUF_RA_CTRL, `EUF_CTRL_RST, "CTRL after a reset of one cycle");
    u_apb.read_expect(`EUF_RA_BF_SEL, `EUF_BF_SEL_RST, "BF_SEL after a reset of one cycle");
    u_apb.read_expect(`EUF_RA_ACTIVE, `EUF_CTRL_RST, "ACTIVE after a commit in cycle H");

    // ACTIVE read set up in cycle H+1, with the detect bit active before the reset
    u_apb.write_ok(`EUF_RA_CTRL, detect_ctrl);
    u_apb.commit(1'b1, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, detect_ctrl, "ACTIVE with the detect bit");
    reset_one_cycle_access(1, 1'b0, `EUF_RA_ACTIVE, 32'd0, value, err);
    check(!err && value == `EUF_CTRL_RST && u_apb.last_cycles == 3,
          $sformatf("ACTIVE read in cycle H+1: 0x%08h err %0d, %0d cycles, expected 0x%08h in 3",
                    value, err, u_apb.last_cycles, `EUF_CTRL_RST));

    // BF_RANGE_ACT read set up in cycle H+1
    reset_one_cycle_access(1, 1'b0, `EUF_RA_BF_RANGE_ACT, 32'd0, value, err);
    check(!err && value == `EUF_BF_RANGE_RST && u_apb.last_cycles == 3,
          $sformatf("BF_RANGE_ACT read in cycle H+1: 0x%08h err %0d, %0d cycles, expected 0x%08h in 3",
                    value, err, u_apb.last_cycles, `EUF_BF_RANGE_RST));

    // BF_SEL_ACT write set up in cycle H+1, refused as at any other time
    reset_one_cycle_access(1, 1'b1, `EUF_RA_BF_SEL_ACT, 32'd1, value, err);
    check(err && u_apb.last_cycles == 3,
          $sformatf("BF_SEL_ACT write in cycle H+1: err %0d, %0d cycles, expected refused in 3",
                    err, u_apb.last_cycles));

    // Halt written in cycle H
    reset_one_cycle_access(0, 1'b1, `EUF_RA_CMD, 32'h1 << `EUF_CMD_HALT_BIT, value, err);
    check(!err && u_apb.last_cycles == 4,
          $sformatf("halt in cycle H: err %0d, %0d cycles from setup to PREADY, expected 4", err,
                    u_apb.last_cycles));
    repeat (64) @(posedge clk);
    u_apb.read_ok(`EUF_RA_STATUS, status);
    check(status[`EUF_ST_HALTED_BIT], $sformatf("halt in cycle H: STATUS 0x%08h, not halted", status));
    $display("reset of one cycle: commit and halt in cycle H, ACTIVE, BF_RANGE_ACT and BF_SEL_ACT in cycle H+1");
  endtask

  // A read of SCHED[1] at the last tile with a reset of one cycle at each edge from its setup
  // to its completion, with the F-engines idle. A read that completes by edge L returns the
  // written entry, and one that the reset cuts is taken again after it and returns the reset
  // value. Returns the number of resets.
  task automatic reset_tile_read_sweep(output int resets);
    bit [15:0] addr = u_apb.tile_addr(P - 1, `EUF_TA_SCHED + 8'd4);
    int reset_value = sched_entry(P == 16, P - 1, 1);
    int written = (reset_value + 1) % 16;
    int quiet_cycles;
    int cut = 0;
    bit [31:0] value;
    bit err;
    u_apb.write_ok(addr, 32'(written));
    u_apb.read(addr, value, err);
    quiet_cycles = u_apb.last_cycles;
    for (int offset = 0; offset < quiet_cycles; offset++) begin
      u_apb.write_ok(addr, 32'(written));
      @(posedge clk);
      fork
        u_apb.read(addr, value, err);
        begin
          repeat (offset + 1) @(negedge clk);
          rst_n = 1'b0;
          euf_ref_model::clear();
          euf_scoreboard::abandon();
          @(posedge clk);
          rst_n <= 1'b1;
        end
      join
      if (u_apb.last_cycles != quiet_cycles) cut++;
      check(!err && value == 32'((u_apb.last_cycles == quiet_cycles) ? written : reset_value),
            $sformatf("SCHED[1] read with edge L at setup + %0d: 0x%08h err %0d in %0d cycles", offset,
                      value, err, u_apb.last_cycles));
      repeat (8) @(posedge clk);
    end
    check(cut == quiet_cycles - 1,
          $sformatf("%0d of %0d reads cut by the reset, expected all but the last", cut,
                    quiet_cycles));
    resets = quiet_cycles;
    $display("reset of one cycle at each edge of a SCHED[1] read of %0d cycles: %0d cut", quiet_cycles,
             cut);
  endtask

  // Resets in traffic and alone, each followed by a beat on every port and an APB read in its
  // first cycle, against the port cycles of the interface specification (section Reset) that
  // the reset monitor and the bound checker hold.
  task automatic test_reset();
    longint unsigned restart_ts;
    longint forks;
    int swept;
    int held;
    int resets;
    int blocks;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    repeat (12000) @(posedge clk);
    check(euf_scoreboard::blocks_ok.sum() > 0, "blocks before the reset");

    // Reset of 20 cycles in traffic, with the X-engines stalled until an egress holds a beat, so
    // that the beat is seen held to cycle L+2.
    egress_hold = 1'b1;
    repeat (400) begin
      @(posedge clk);
      if ((m_axis_tvalid & ~m_axis_tready) != '0) break;
    end
    resets = reset_count;
    restart_ts = StartTs + 64'h100;
    reset_and_offer("reset in traffic", 20, FIRST_CTRL, restart_ts);
    egress_hold = 1'b0;
    check(reset_count == resets + 1, "reset in traffic not seen by the monitor");
    held = 0;
    for (int p = 0; p < P; p++) begin
      if (reset_stalled[p]) begin
        held++;
        check(reset_valid_trace[p] == 4'b0111,
              $sformatf("egress %0d tvalid in cycles L+3 to L %b, expected 0111", p,
                        reset_valid_trace[p]));
      end
    end
    check(held > 0, "no egress held a stalled beat at the reset");
    $display("reset in traffic: %0d egress ports held a stalled beat to cycle L+2", held);
    u_apb.read_expect(`EUF_RA_STS_LO, 0, "START_TS_LO after reset");
    u_apb.read_expect(`EUF_RA_STS_HI, 0, "START_TS_HI after reset");
    u_apb.read_expect(`EUF_RA_DRAIN, 96, "DRAIN after reset");
    u_apb.read_expect(`EUF_RA_LTO, 8192, "LTO after reset");
    u_apb.read_expect(`EUF_RA_STATUS, 0, "STATUS after reset");
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    u_apb.read_expect(`EUF_RA_ROUNDS, 0, "ROUNDS after reset");
    u_apb.read_expect(`EUF_RA_ACTIVE, `EUF_CTRL_RST, "ACTIVE after reset");
    blocks = euf_scoreboard::blocks_ok.sum();
    start_run(cfg);
    repeat (12000) @(posedge clk);
    check(euf_scoreboard::blocks_ok.sum() > blocks, "no block after the reset in traffic");

    // Reset of one cycle in traffic
    restart_ts = restart_ts + 64'h100;
    reset_and_offer("reset of one cycle", 1, FIRST_CTRL, restart_ts);
    start_run(cfg);
    wait_traffic();
    check_counters(1'b0, 1'b0);

    // Reset alone, with the traffic drained and RFI_INDEX of the last tile written before it
    u_apb.write_ok(u_apb.tile_addr(P - 1, `EUF_TA_RFI_INDEX), 32'd5);
    u_apb.read_expect(u_apb.tile_addr(P - 1, `EUF_TA_RFI_INDEX), 32'd5, "RFI_INDEX before reset");
    restart_ts = restart_ts + 64'h100;
    reset_and_offer("reset alone", 16, FIRST_RFI_INDEX, restart_ts);
    start_run(cfg);
    wait_traffic();
    check_counters(1'b0, 1'b0);

    // Reset of one cycle alone, with SCHED[1] of the last tile written before it. The control
    // block still runs in cycle H, so the read set up there is forwarded and then cut by the
    // reset of the control block, and must start again at edge H+2. The run after it has the
    // beamformer on, so that the resets of one cycle below find FORKS counted in every tile.
    u_apb.write_ok(u_apb.tile_addr(P - 1, `EUF_TA_SCHED + 8'd4),
                   32'((sched_entry(P == 16, P - 1, 1) + 1) % 16));
    u_apb.read_expect(u_apb.tile_addr(P - 1, `EUF_TA_SCHED + 8'd4),
                      32'((sched_entry(P == 16, P - 1, 1) + 1) % 16), "SCHED[1] before reset");
    restart_ts = restart_ts + 64'h100;
    cfg = with_bf(cfg, 0, ResetBfOffset);
    bf_bench_clear(1'b1);
    reset_and_offer("reset of one cycle alone", 1, FIRST_SCHED, restart_ts);
    start_bf_run(cfg);
    wait_traffic();
    check_counters(1'b0, 1'b0);
    check_bf(1'b1, 1'b1);
    forks = 0;
    for (int t = 0; t < P; t++) begin
      bit [31:0] value;
      u_apb.read_tile(t, `EUF_TA_FORKS, value);
      forks += value;
    end
    check(forks > 0, "no fork counted before the resets of one cycle");
    reset_tile_read_sweep(swept);
    for (int t = 0; t < P; t++) begin
      bit [31:0] value;
      u_apb.read_tile(t, `EUF_TA_FORKS, value);
      check(value == 0, $sformatf("tile %0d FORKS %0d after a reset of one cycle", t, value));
    end
    reset_central_accesses();
    check_monitors(1'b0);
    check(reset_count == resets + 4 + swept + 5,
          $sformatf("%0d resets seen, expected %0d", reset_count, resets + 4 + swept + 5));
    check(reset_cycles_checked >= 20 + 1 + 16 + 1 + swept + 5, "ready checked during reset");
  endtask

  // Header errors and duplicates on every port, so the ports stay aligned: frame 1 has a
  // flipped sync bit and is dropped, and frame 3 is sent twice.
  task automatic test_errors();
    frame_t f;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 5, cfg.fmt, Channels);
    for (int p = 0; p < P; p++) begin
      plan[p][1].action = FRAME_CORRUPT;
      plan[p][1].flip_bit = 100;
      plan[p][3].action = FRAME_DUPLICATE;
      exp_error[error_key(p, `EUF_TA_HDR_ERR)] = 1;
      exp_error[error_key(p, `EUF_TA_DUP)] = 1;
    end
    random_skew(32);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // Port 1 starts late by less than the staging window, so nothing may be lost.
  task automatic test_skew(int skew);
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    watchdog_limit = 200000 + longint'(skew);
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    port_start_delay[1] = skew;
    predict_from_plan(cfg);
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // The last source stops for good at a group boundary in frame 1 and goes down after the
  // link timeout, so its later cells are masked.
  task automatic test_dead();
    localparam int LinkTimeout = 512;
    int dead_port;
    dead_port = P - 1;
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg, 96, LinkTimeout);
    clear_plan();
    plan_streams(P, StartTs, 3, cfg.fmt, Channels);
    plan[dead_port][1].action = FRAME_DIE;
    plan[dead_port][1].die_beat = 1 + 128 * 10;
    predict_from_plan(cfg);
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b0);
    begin
      bit [31:0] value;
`ifndef EUF_TB_IDEAL
      u_apb.read_tile(dead_port, `EUF_TA_LINK_DOWN, value);
      check(value == 1, $sformatf("tile %0d LINK_DOWN %0d, expected 1", dead_port, value));
`endif
    end
    check_monitors(1'b0);
  endtask

  // F-engines below full rate, X-engines with random, burst and long-stall backpressure.
  task automatic test_backpressure();
    cfg = make_cfg(1'b0, 0, 0, Channels, StartTs);
    reset_dut();
    start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    for (int p = 0; p < P; p++) port_idle_pct[p] = 30;
    gen_port[0].u_xeng.mode = READY_LONG_STALL;
    gen_port[0].u_xeng.stall_start = gen_port[0].u_xeng.cycle + 3000;
    gen_port[0].u_xeng.stall_cycles = 2000;
    gen_port[1].u_xeng.mode = READY_RANDOM;
    gen_port[1].u_xeng.random_pct = 10;
    if (P > 2) begin
      gen_port[2].u_xeng.mode = READY_BURST;
      gen_port[2].u_xeng.burst_on = 40;
      gen_port[2].u_xeng.burst_off = 4;
    end
    random_skew(32);
    predict_from_plan(cfg);
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // TEST SELECTION
  // Every test runs from an initial block of its own once the plusargs are read. Verilator
  // inlines all tasks that an initial block calls into one coroutine, and a single block that
  // called every test gave a function too large to compile.
  bit    test_selected = 1'b0;
  bit    test_claimed = 1'b0;
  int    arg_fmt;
  int    arg_sources;
  int    arg_egress;
  int    arg_channels;
  int    arg_frames;
  string arg_walk;

  function automatic string walk_name(string fallback);
    return (arg_walk == "") ? fallback : arg_walk;
  endfunction

`define EUF_TOP_TEST(NAME, BODY) \
  initial begin \
    wait (test_selected); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      BODY; \
      finish_test(); \
    end \
  end

  initial begin
    n_pass = 0;
    n_fail = 0;
    n_fail_printed = 0;
    data_seed = seed_of_name("e2e_spectra_a");
    use_file_data = 1'b0;
    euf_scoreboard::clear();
    euf_ref_model::clear();
    clear_plan();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "e2e";
    begin
      string sched_arg;
      if ($value$plusargs("SCHED=%s", sched_arg)) begin
        use_ref_sched = (sched_arg == "ref");
        use_rot_sched = (sched_arg == "rot");
        if (!use_ref_sched && !use_rot_sched) $fatal(1, "unknown schedule %s", sched_arg);
      end
    end
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("FMT=%d", arg_fmt)) arg_fmt = 88;
    if (!$value$plusargs("SOURCES=%d", arg_sources)) arg_sources = P;
    if (!$value$plusargs("EGRESS=%d", arg_egress)) arg_egress = P;
    if (!$value$plusargs("CHANNELS=%d", arg_channels)) arg_channels = Channels;
    if (!$value$plusargs("FRAMES=%d", arg_frames)) arg_frames = 2;
    if (!$value$plusargs("WALK=%s", arg_walk)) arg_walk = "";
    $display("TEST %s on a %0dx%0d mesh", test_name, MeshX, MeshY);
    test_selected = 1'b1;
    #1;
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
  end

  `EUF_TOP_TEST("model", test_model())
  `EUF_TOP_TEST("e2e", test_e2e(3, 32))
  `EUF_TOP_TEST("numpy", test_numpy())
  `EUF_TOP_TEST("target1", test_target1(arg_fmt == 44))
  `EUF_TOP_TEST("target2", test_target2())
  `EUF_TOP_TEST("reset", test_reset())
  `EUF_TOP_TEST("errors", test_errors())
  `EUF_TOP_TEST("skew", test_skew(3000))
  `EUF_TOP_TEST("dead", test_dead())
  `EUF_TOP_TEST("backpressure", test_backpressure())

  `include "euf_top_corner_tests.svh"
  `include "euf_top_review_tests.svh"
  `include "euf_top_mode_tests.svh"
  `include "euf_top_case_tests.svh"
  `include "euf_top_power_tests.svh"
  `include "euf_top_weak_tests.svh"
  `include "euf_top_fcov_tests.svh"
  `include "euf_top_gap_tests.svh"
  `include "euf_top_stream_tests.svh"
  `include "euf_top_rfi_ctl_tests.svh"
  `include "euf_top_rfi_tests.svh"
  `include "euf_top_rfi_rand_tests.svh"
  `include "euf_top_bf_regs_tests.svh"
  `include "euf_top_bf_tests.svh"

`undef EUF_TOP_TEST
