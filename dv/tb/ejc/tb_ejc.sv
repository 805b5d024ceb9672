// Unit testbench for the ejector and sequencer at two egress tiles under one round model.
`include "euf_defs.vh"

module tb_ejc;
  import ejc_tb_pkg::*;

  localparam int P = 16;
  localparam int FlitW = 256;
  localparam int WatchdogCycles = 400000;
  localparam int TestCycles = 60000;

  // One tile that is an egress in every layout and one that drops out at eight egress ports.
  localparam int TileLow = 5;
  localparam int TileHigh = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.1765 clk = ~clk;

  // ROUND MODEL SIGNALS
  logic                    rnd_start = 1'b0;
  logic [  `EUF_RND_W-1:0] rnd_num = '0;
  logic [   `EUF_TS_W-1:0] rnd_ts = '0;
  logic [`EUF_GROUP_W-1:0] rnd_group = '0;
  logic [  `EUF_CFG_W-1:0] rnd_cfg = '0;
  logic                    rnd_close = 1'b0;
  logic [  `EUF_RND_W-1:0] rnd_close_num = '0;
  logic [  `EUF_CFG_W-1:0] act_cfg = '0;
  logic [  `EUF_CFG_W-1:0] pend_cfg = '0;
  logic                    pend_armed = 1'b0;
  logic                    busy_low;
  logic                    busy_high;

  ejc_harness #(
      .P(P),
      .TILE(TileLow),
      .FLIT_W(FlitW)
  ) u_low (
      .clk(clk),
      .rst_n(rst_n),
      .rnd_start(rnd_start),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .rnd_close(rnd_close),
      .rnd_close_num(rnd_close_num),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .pend_armed(pend_armed),
      .busy_ntf(busy_low)
  );

  ejc_harness #(
      .P(P),
      .TILE(TileHigh),
      .FLIT_W(FlitW)
  ) u_high (
      .clk(clk),
      .rst_n(rst_n),
      .rnd_start(rnd_start),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .rnd_close(rnd_close),
      .rnd_close_num(rnd_close_num),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .pend_armed(pend_armed),
      .busy_ntf(busy_high)
  );

  // CYCLE WATCHDOG
  int cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      report();
      $finish;
    end
  end

  // CONFIGURATION WORDS
  function automatic logic [`EUF_CFG_W-1:0] make_cfg(bit fmt4, int src_code, int egr_code,
                                                     int drain);
    logic [`EUF_CFG_W-1:0] c = '0;
    c[`EUF_CFG_RUN_BIT] = 1'b1;
    c[`EUF_CFG_FMT_BIT] = fmt4;
    c[`EUF_CFG_SRC_LSB+:2] = 2'(src_code);
    c[`EUF_CFG_EGR_BIT] = 1'(egr_code);
    c[`EUF_CFG_CBLK_LSB+:5] = 5'd2;
    c[`EUF_CFG_DRAIN_LSB+:16] = 16'(drain);
    c[`EUF_CFG_LTO_LSB+:16] = `EUF_LTO_RST;
    return c;
  endfunction

  // ROUND MODEL
  // Rounds start only while no tile raises BUSY, and close in order once their on-time cells
  // are in, as the barrier would close them after the last injection.
  int next_round = 0;
  int rounds_started = 0;
  int rounds_closed = 0;
  int round_gap = 128;
  int close_delay_max = 10;
  logic [`EUF_TS_W-1:0] ts_base = 64'h0000_0100_0000_0000;
  int close_q[$];
  int busy_cycles = 0;
  int busy_high_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && busy_high) busy_high_cycles++;
  end

  task automatic start_round(logic [`EUF_CFG_W-1:0] cfg);
    int gap;
    if (cfg != act_cfg) begin
      pend_cfg   <= cfg;
      pend_armed <= 1'b1;
      repeat (2) @(posedge clk);
    end
    gap = 0;
    while (gap < round_gap || busy_low || busy_high) begin
      if (busy_low || busy_high) busy_cycles++;
      @(posedge clk);
      gap++;
    end
    rnd_start <= 1'b1;
    rnd_num <= 8'(next_round);
    rnd_ts <= ts_base + 64'(next_round / 8) * 4;
    rnd_group <= 9'(next_round % 8);
    rnd_cfg <= cfg;
    act_cfg <= cfg;
    pend_armed <= 1'b0;
    @(posedge clk);
    rnd_start <= 1'b0;
    u_low.plan_round(next_round, cfg, ts_base + 64'(next_round / 8) * 4, 9'(next_round % 8));
    u_high.plan_round(next_round, cfg, ts_base + 64'(next_round / 8) * 4, 9'(next_round % 8));
    close_q.push_back(next_round);
    next_round++;
    rounds_started++;
  endtask

  always @(posedge clk) begin
    rnd_close <= 1'b0;
    if (rst_n && close_q.size() > 0 && u_low.round_delivered(
            close_q[0]
        ) && u_high.round_delivered(
            close_q[0]
        ) && $urandom_range(
            close_delay_max
        ) == 0) begin
      rnd_close <= 1'b1;
      rnd_close_num <= 8'(close_q.pop_front());
      rounds_closed++;
    end
  end

  task automatic wait_idle(string name);
    int waited = 0;
    $display("%0d: %s, %0d rounds started, waiting for the stream", cycle, name, rounds_started);
    while (!(close_q.size() == 0 && u_low.idle() && u_high.idle())) begin
      @(posedge clk);
      waited++;
      if (waited > TestCycles) begin
        $error("%s: not idle after %0d cycles (low %0d beats left, high %0d)", name, waited,
               u_low.exp_q.size(), u_high.exp_q.size());
        u_low.n_fail++;
        break;
      end
    end
    repeat (5) @(posedge clk);
    u_low.final_checks(name);
    u_high.final_checks(name);
  endtask

  task automatic knobs(int missing, int late, int stray, int idle, int mode);
    u_low.pct_missing = missing;
    u_high.pct_missing = missing;
    u_low.pct_late = late;
    u_high.pct_late = late;
    u_low.pct_stray = stray;
    u_high.pct_stray = stray;
    u_low.pct_flit_idle = idle;
    u_high.pct_flit_idle = idle;
    u_low.ready_mode = mode;
    u_high.ready_mode = mode;
  endtask

  task automatic run_rounds(int n, logic [`EUF_CFG_W-1:0] cfg);
    for (int i = 0; i < n; i++) begin
      start_round(cfg);
    end
  endtask

  // TESTS
  task automatic t_basic(bit fmt4);
    string name = fmt4 ? "basic_4b" : "basic_8b";
    knobs(0, 0, 0, 0, ReadyAlways);
    round_gap = 128;
    run_rounds(6, make_cfg(fmt4, 0, 0, 96));
    wait_idle(name);
  endtask

  task automatic t_sources();
    knobs(0, 0, 0, 20, ReadyRandom);
    round_gap = 60;
    for (int fmt = 0; fmt < 2; fmt++) begin
      for (int src = 0; src < 3; src++) begin
        run_rounds(3, make_cfg(fmt[0], src, 0, 96));
      end
    end
    wait_idle("sources");
  endtask

  task automatic t_egress_half();
    knobs(0, 0, 0, 10, ReadyBursts);
    round_gap = 100;
    for (int fmt = 0; fmt < 2; fmt++) begin
      for (int src = 0; src < 3; src++) begin
        run_rounds(3, make_cfg(fmt[0], src, 1, 96));
      end
    end
    wait_idle("egress_half");
  endtask

  task automatic t_drain(int drain);
    knobs(20, 10, 0, 10, ReadyBursts);
    round_gap = 128;
    for (int i = 0; i < 10; i++) begin
      start_round(make_cfg(1'($urandom_range(1)), $urandom_range(2), $urandom_range(1), drain));
    end
    wait_idle($sformatf("drain_%0d", drain));
  endtask

  task automatic t_dead_source();
    // one source never delivers, so every block waits for the drain bound
    knobs(0, 0, 0, 0, ReadyAlways);
    u_low.dead_src = 3;
    u_high.dead_src = 3;
    round_gap = 128;
    run_rounds(8, make_cfg(0, 0, 0, 96));
    wait_idle("dead_source");
    u_low.dead_src  = -1;
    u_high.dead_src = -1;
  endtask

  // A held cell's head meets its block's forced release. Every round holds one source back
  // and sends its head at offsets around the first expired cycle, so one round lands exactly on
  // the release. The cell must be dropped and counted late, the block must leave with that
  // source masked, and later rounds that reuse the cells must see no stale fill.
  task automatic t_head_at_release();
    knobs(0, 0, 0, 0, ReadyAlways);
    u_low.at_release_src = 3;
    u_high.at_release_src = 3;
    round_gap = 1;
    for (int i = 0; i < 10; i++) begin
      u_low.at_release_offset  = (i % 5) - 2;
      u_high.at_release_offset = (i % 5) - 2;
      start_round(make_cfg(i[0], 0, 0, 48));
      wait_idle($sformatf("head_at_release offset %0d", (i % 5) - 2));
    end
    u_low.at_release_src  = -1;
    u_high.at_release_src = -1;
    $display("head_at_release: heads in a release cycle, low %0d of %0d, high %0d of %0d",
             u_low.release_hits, u_low.release_heads, u_high.release_hits, u_high.release_heads);
    u_low.check(u_low.release_heads == 10 && u_high.release_heads == 10,
                "head_at_release: held heads not all sent");
    u_low.check(u_low.release_hits > 0, "head_at_release: no head met a release (low)");
    u_high.check(u_high.release_hits > 0, "head_at_release: no head met a release (high)");
  endtask

  // A round is held at the high tile by a missing source and a long drain bound while the next
  // 15 rounds run at eight egress ports, where that tile takes no cells. The round after them
  // maps to the held round's table entry, and the ring still has room for it, so only the table
  // clash can raise BUSY. That round must wait until the held round is released.
  task automatic t_held_round();
    int rel_before;
    int busy_before;
    knobs(0, 0, 0, 0, ReadyAlways);
    round_gap = 40;
    u_high.dead_src = 3;
    start_round(make_cfg(0, 0, 0, 2000));
    u_high.dead_src = -1;
    rel_before = u_high.rel_count;
    for (int i = 0; i < 15; i++) begin
      start_round(make_cfg(0, 2, 1, 2000));
    end
    u_high.check(u_high.rel_count == rel_before,
                 "held_round: held round released before the clash was reached");
    busy_before = busy_high_cycles;
    start_round(make_cfg(0, 0, 0, 2000));
    u_high.check(u_high.rel_count == rel_before + 1,
                 "held_round: round started on the held round's table entry");
    u_high.check(busy_high_cycles > busy_before, "held_round: BUSY never held the round back");
    $display("held_round: BUSY held the round back for %0d cycles", busy_high_cycles - busy_before);
    wait_idle("held_round");
  endtask

  task automatic t_stray();
    knobs(5, 10, 100, 20, ReadyRandom);
    round_gap = 80;
    for (int i = 0; i < 12; i++) begin
      start_round(make_cfg(1'($urandom_range(1)), $urandom_range(2), $urandom_range(1), 64));
    end
    wait_idle("stray");
  endtask

  task automatic t_mixed();
    knobs(8, 5, 20, 15, ReadyRandom);
    round_gap = 40;
    for (int i = 0; i < 40; i++) begin
      if (i % 10 == 0) begin
        u_low.ready_mode  = $urandom_range(2);
        u_high.ready_mode = $urandom_range(2);
      end
      start_round(make_cfg(
                  1'($urandom_range(1)), $urandom_range(2), $urandom_range(1), $urandom_range(200)
                  ));
    end
    wait_idle("mixed");
  endtask

  task automatic t_long_stall();
    int busy_before = busy_cycles;
    knobs(0, 0, 0, 0, ReadyStall);
    u_low.start_stall(3000);
    u_high.start_stall(3000);
    round_gap = 40;
    for (int i = 0; i < 24; i++) begin
      start_round(make_cfg(i >= 12, (i / 4) % 3, 0, 96));
    end
    wait_idle("long_stall");
    u_low.check(busy_cycles > busy_before, "long_stall: BUSY never held a round back");
  endtask

  // A round held at the high tile by a missing source and a long drain bound shares its 8-bit
  // number with the round 256 later, which that tile takes no cells of. The later close must
  // leave the held round's drain timer alone, so the held round leaves one drain bound after
  // its own close, not one after the later close.
  task automatic t_alias_close();
    int closed_at;
    int rel_before;
    knobs(0, 0, 0, 0, ReadyAlways);
    round_gap = 40;
    rel_before = u_high.rel_count;
    u_high.dead_src = 3;
    start_round(make_cfg(0, 0, 0, 60000));
    u_high.dead_src = -1;
    for (int i = 0; i < 256; i++) begin
      start_round(make_cfg(0, 2, 1, 60000));
    end
    while (close_q.size() > 0) @(posedge clk);
    closed_at = cycle;
    u_high.check(u_high.rel_count == rel_before,
                 "alias_close: the held round left before the later close");
    while (u_high.rel_count == rel_before && (cycle - closed_at) < 70000) @(posedge clk);
    $display("alias_close: the held round left %0d cycles after the later close",
             cycle - closed_at);
    u_high.check((cycle - closed_at) < 55000,
                 "alias_close: the later close restarted the held round's drain bound");
    wait_idle("alias_close");
  endtask

  // Sustained rate: rounds as fast as BUSY allows. The X-engine holds off until the ring is
  // full of blocks and never stalls after that, so every cycle from the first beat on has a
  // block ready unless the sequencer falls behind.
  task automatic t_rate(bit fmt4, int src_code, int egr_code);
    int  beats0 = u_low.beats;
    int  first;
    int  last;
    real rate;
    knobs(0, 0, 0, 0, ReadyStall);
    u_low.start_stall(800);
    u_high.start_stall(800);
    round_gap = 1;
    u_low.first_beat_cycle = -1;
    u_low.pick_window = 8;
    u_high.pick_window = 8;
    run_rounds(20, make_cfg(fmt4, src_code, egr_code, 96));
    wait_idle("rate");
    u_low.pick_window = 0;
    u_high.pick_window = 0;
    first = u_low.first_beat_cycle;
    last = u_low.last_beat_cycle;
    rate = real'(u_low.beats - beats0) / real'(last - first + 1);
    $display("rate %s S code %0d E code %0d: %0d beats in %0d cycles, %.4f beats per cycle",
             fmt4 ? "4+4" : "8+8", src_code, egr_code, u_low.beats - beats0, last - first + 1,
             rate);
    u_low.check(rate > 0.99, $sformatf("rate %.4f below one beat per cycle", rate));
  endtask

  // Reset in mid-traffic, then a round start in the first cycle after reset.
  task automatic t_reset();
    knobs(0, 0, 0, 10, ReadyRandom);
    round_gap = 40;
    run_rounds(4, make_cfg(1, 0, 0, 96));
    repeat (150) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    u_low.check(!u_low.m_axis_tvalid && !u_high.m_axis_tvalid, "stream valid in reset");
    repeat (2) @(posedge clk);
    close_q.delete();
    u_low.flush();
    u_high.flush();
    rst_n <= 1'b1;
    rnd_start <= 1'b1;
    rnd_num <= 8'(next_round);
    rnd_ts <= ts_base + 64'h1000;
    rnd_group <= 9'd3;
    rnd_cfg <= make_cfg(0, 0, 0, 96);
    act_cfg <= make_cfg(0, 0, 0, 96);
    @(posedge clk);
    rnd_start <= 1'b0;
    u_low.plan_round(next_round, make_cfg(0, 0, 0, 96), ts_base + 64'h1000, 9'd3);
    u_high.plan_round(next_round, make_cfg(0, 0, 0, 96), ts_base + 64'h1000, 9'd3);
    close_q.push_back(next_round);
    next_round++;
    run_rounds(3, make_cfg(0, 0, 0, 96));
    wait_idle("reset");
  endtask

  task automatic report();
    int n_pass = u_low.n_pass + u_high.n_pass;
    int n_fail = u_low.n_fail + u_high.n_fail;
    $display("rounds %0d, blocks %0d + %0d, BUSY cycles %0d", rounds_started, u_low.blocks_seen,
             u_high.blocks_seen, busy_cycles);
    $display("tb_ejc: %0d passed, %0d failed", n_pass, n_fail);
  endtask

  initial begin
    act_cfg = make_cfg(0, 0, 0, 96);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    t_basic(0);
    t_basic(1);
    t_sources();
    t_egress_half();
    t_drain(96);
    t_drain(20);
    t_drain(0);
    t_dead_source();
    t_head_at_release();
    t_held_round();
    t_stray();
    t_mixed();
    t_long_stall();
    t_alias_close();
    t_rate(0, 0, 0);
    t_rate(1, 0, 0);
    t_rate(1, 1, 1);
    t_reset();
    report();
    $finish;
  end

endmodule
