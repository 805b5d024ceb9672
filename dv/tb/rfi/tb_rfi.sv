// Unit testbench for the power detector, channel table and block decisions.
`include "euf_defs.vh"

module tb_rfi;
  import rfi_tb_pkg::*;

  parameter int P = 16;
  localparam int Depth = 16384 / P;
  localparam int Blocks = 32 / P;
  localparam int ChanShift = log2_int(P) - 1;
  localparam int PdDepth = `EUF_PD_DEPTH;
  localparam int DecDelay = `EUF_DEC_DELAY;
  localparam int WatchdogCycles = 400000;
  localparam int SettleLimit = 2000;
  localparam int ThrMax = (1 << `EUF_RT_THR_W) - 1;
  localparam int ProbeLo = Depth - 1;  // table entries that the probes rewrite
  localparam int ProbeHi = Depth - 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  always #1.1765 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // RESET SCHEDULE
  bit rst_low_at[int];
  always @(posedge clk) begin
    rst_n <= !(cycle + 1 <= 5 || rst_low_at.exists(cycle + 1));
    rst_low_at.delete(cycle);
  end

  // DUT AND DRIVERS
  logic                   pd_valid;
  logic                   pd_vc;
  logic                   pd_first;
  logic                   pd_fmt;
  logic [      FlitW-1:0] pd_data;
  logic                   pd_done;
  logic                   pd_keep;
  logic                   pd_done_vc;
  logic [            3:0] pd_idx;
  logic [            2:0] pd_blk;
  logic                   pd_alloc;
  logic [            3:0] pd_alloc_idx;
  logic                   rel_fire;
  logic [            3:0] rel_idx;
  logic [            2:0] rel_blk;
  logic [`EUF_CHAN_W-1:0] rel_chan;
  logic [          P-1:0] rel_mask;
  logic                   rel_detect;
  logic                   dec_valid;
  logic                   dec_flag;
  logic [           15:0] dec_gain;
  logic                   tbl_req_valid;
  logic                   tbl_req_write;
  logic                   tbl_req_entry;
  logic [           31:0] tbl_req_wdata;
  logic                   tbl_rsp_valid;
  logic [           31:0] tbl_rsp_rdata;
  logic                   ev_detected;
  logic                   ev_forced;
  logic                   busy;

  euf_rfi #(
      .P(P),
      .TILE(0),
      .FLIT_W(FlitW)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pd_valid(pd_valid),
      .pd_vc(pd_vc),
      .pd_first(pd_first),
      .pd_fmt(pd_fmt),
      .pd_data(pd_data),
      .pd_done(pd_done),
      .pd_keep(pd_keep),
      .pd_done_vc(pd_done_vc),
      .pd_idx(pd_idx),
      .pd_blk(pd_blk),
      .pd_alloc(pd_alloc),
      .pd_alloc_idx(pd_alloc_idx),
      .rel_fire(rel_fire),
      .rel_idx(rel_idx),
      .rel_blk(rel_blk),
      .rel_chan(rel_chan),
      .rel_mask(rel_mask),
      .rel_detect(rel_detect),
      .dec_valid(dec_valid),
      .dec_flag(dec_flag),
      .dec_gain(dec_gain),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_entry(tbl_req_entry),
      .tbl_req_wdata(tbl_req_wdata),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_rdata(tbl_rsp_rdata),
      .ev_detected(ev_detected),
      .ev_forced(ev_forced),
      .busy(busy)
  );

  rfi_tap_drv u_tap (
      .clk(clk),
      .cycle(cycle),
      .pd_valid(pd_valid),
      .pd_vc(pd_vc),
      .pd_first(pd_first),
      .pd_fmt(pd_fmt),
      .pd_data(pd_data),
      .pd_done(pd_done),
      .pd_keep(pd_keep),
      .pd_done_vc(pd_done_vc),
      .pd_idx(pd_idx),
      .pd_blk(pd_blk),
      .pd_alloc(pd_alloc),
      .pd_alloc_idx(pd_alloc_idx)
  );

  rfi_rel_drv #(
      .P(P)
  ) u_rel (
      .clk(clk),
      .cycle(cycle),
      .rel_fire(rel_fire),
      .rel_idx(rel_idx),
      .rel_blk(rel_blk),
      .rel_chan(rel_chan),
      .rel_mask(rel_mask),
      .rel_detect(rel_detect)
  );

  rfi_tbl_drv u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_entry(tbl_req_entry),
      .tbl_req_wdata(tbl_req_wdata),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_rdata(tbl_rsp_rdata)
  );

  rfi_model #(
      .P(P)
  ) u_model (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .pd_valid(pd_valid),
      .pd_vc(pd_vc),
      .pd_first(pd_first),
      .pd_fmt(pd_fmt),
      .pd_data(pd_data),
      .pd_done(pd_done),
      .pd_keep(pd_keep),
      .pd_done_vc(pd_done_vc),
      .pd_idx(pd_idx),
      .pd_blk(pd_blk),
      .pd_alloc(pd_alloc),
      .pd_alloc_idx(pd_alloc_idx),
      .rel_fire(rel_fire),
      .rel_idx(rel_idx),
      .rel_blk(rel_blk),
      .rel_chan(rel_chan),
      .rel_mask(rel_mask),
      .rel_detect(rel_detect),
      .dec_valid(dec_valid),
      .dec_flag(dec_flag),
      .dec_gain(dec_gain),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_entry(tbl_req_entry),
      .tbl_req_wdata(tbl_req_wdata),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_rdata(tbl_rsp_rdata),
      .ev_detected(ev_detected),
      .ev_forced(ev_forced),
      .busy(busy)
  );

  // RESULTS
  int n_pass = 0;
  int n_fail = 0;
  string test_name;

  task automatic report();
    int pass = n_pass + u_model.n_pass;
    int fail = n_fail + u_model.n_fail + u_tap.n_bench_err + u_rel.n_bench_err + u_tbl.n_bench_err;
    $display("decisions %0d (detected %0d, forced %0d, either value %0d), responses %0d",
             u_model.n_dec, u_model.n_detected, u_model.n_forced, u_model.n_either, u_model.n_rsp);
    $display("cells added %0d (without flits %0d), dropped %0d, clear with add %0d",
             u_model.n_adds, u_model.n_add_zero_cells, u_model.n_drop, u_model.n_alloc_add);
    $display("next cell in the tree at a decision %0d, largest block power %0d",
             u_model.n_next_in_tree, u_model.max_acc);
    $display(
        "release with a request %0d, with a write of its entry %0d, in its response cycle %0d, after it %0d",
        u_model.n_rel_with_req, u_model.n_race_old, u_model.n_race_rsp, u_model.n_race_new);
    $display("releases past the accumulators %0d (with a pending add of their entry %0d)",
             u_model.n_rel_past, u_model.n_rel_past_add);
    $display("busy checks %0d", u_model.n_busy_checks);
    $display("tb_rfi %s P=%0d: %0d passed, %0d failed", test_name, P, pass, fail);
  endtask

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      n_fail++;
      report();
      $finish;
    end
  end

  // TIME
  // Tests run at the falling edge, where cycle is the number of the current cycle, and place
  // their stimulus from the next cycle on.
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until(int c);
    while (cycle < c) @(negedge clk);
  endtask

  function automatic int next_cycle();
    return cycle + 1;
  endfunction

  function automatic int all_scheduled();
    int last = u_tap.last_cycle();
    if (u_rel.last_cycle() > last) last = u_rel.last_cycle();
    return last;
  endfunction

  // Every schedule played, every request answered and every decision out.
  task automatic settle();
    int waited = 0;
    wait_until(all_scheduled() + 1);
    while (!(u_tbl.idle() && u_model.dec_q.size() == 0 && u_model.req_pending == 0)) begin
      step();
      waited++;
      if (waited > SettleLimit) begin
        check(0, "unit not done with its requests and decisions");
        break;
      end
    end
    step(2);
  endtask

  // The unit must drop busy once nothing is in flight.
  task automatic check_idle(string where);
    settle();
    step(PdDepth + 4);
    for (int k = 0; k < 4; k++) begin
      check(busy === 1'b0, $sformatf("%s: busy with nothing in flight", where));
      step();
    end
  endtask

  // FLIT DATA
  localparam int AmpZero = 0;
  localparam int AmpSmall = 1;
  localparam int AmpRandom = 2;
  localparam int AmpFull = 3;  // every component at the negative limit
  localparam int AmpEdge = 4;  // every component at one of the two limits

  function automatic logic [FlitW-1:0] make_flit(bit fmt, int amp);
    logic [FlitW-1:0] d;
    int width = fmt ? 4 : 8;
    for (int k = 0; k < FlitW / width; k++) begin
      int x;
      case (amp)
        AmpZero:   x = 0;
        AmpSmall:  x = $urandom_range(6) - 3;
        AmpRandom: x = $urandom;
        AmpFull:   x = -(1 << (width - 1));
        default:   x = ($urandom_range(1) == 1) ? (1 << (width - 1)) - 1 : -(1 << (width - 1));
      endcase
      if (fmt) d[4*k+:4] = 4'(x);
      else d[8*k+:8] = 8'(x);
    end
    return d;
  endfunction

  // Flits whose components square and add up to exactly target, largest first.
  function automatic bit flits_of_power(bit fmt, longint target, output logic [FlitW-1:0] d[4]);
    int width = fmt ? 4 : 8;
    int per_flit = FlitW / width;
    int limit = 1 << (width - 1);
    longint rest = target;
    int slot = 0;
    for (int f = 0; f < 4; f++) d[f] = '0;
    while (rest > 0) begin
      int x = limit;
      while (longint'(x) * x > rest) x--;
      if (slot >= 4 * per_flit) return 0;
      if ($urandom_range(1) == 1 || x == limit) begin
        if (fmt) d[slot/per_flit][4*(slot%per_flit)+:4] = 4'(-x);
        else d[slot/per_flit][8*(slot%per_flit)+:8] = 8'(-x);
      end else begin
        if (fmt) d[slot/per_flit][4*(slot%per_flit)+:4] = 4'(x);
        else d[slot/per_flit][8*(slot%per_flit)+:8] = 8'(x);
      end
      rest -= longint'(x) * x;
      slot += 1 + $urandom_range(2);
    end
    return 1;
  endfunction

  // CELLS
  typedef struct {
    bit vc;
    bit fmt;
    bit det;
    bit keep;
    int idx;
    int blk;
    int src;
    logic [FlitW-1:0] d[4];
    int earliest;
    int done;
  } cell_t;

  function automatic cell_t make_cell(bit vc, bit fmt, bit det, bit keep, int idx, int blk, int amp,
                                      int src = 0);
    cell_t c;
    c.vc   = vc;
    c.fmt  = fmt;
    c.det  = det;
    c.keep = keep;
    c.idx  = idx;
    c.blk  = blk;
    c.src  = src;
    for (int f = 0; f < 4; f++) c.d[f] = make_flit(fmt, amp);
    c.earliest = 0;
    c.done = -1;
    return c;
  endfunction

  function automatic longint cell_power(cell_t c);
    longint sum = 0;
    if (c.det) for (int f = 0; f < 4; f++) sum += flit_power(c.d[f], c.fmt);
    return sum;
  endfunction

  // Last write-stage slot of each VC, so that cells placed by separate calls never interleave on
  // one VC.
  int vc_last[2] = '{0, 0};

  // One write-stage slot per character: '0' or '1' sends the next item of that VC's cells
  // (head, then four payload flits), '.' leaves the slot idle. Payload flits of a cell without
  // detect take their slot with pd_valid low.
  function automatic int play_pattern(int start, string pat, ref cell_t vc_cells[2][$]);
    int pos[2] = '{0, 0};
    int cur[2] = '{0, 0};
    int c = start;
    for (int k = 0; k < pat.len(); k++, c++) begin
      int v;
      if (pat[k] == ".") continue;
      v = (pat[k] == "1") ? 1 : 0;
      if (cur[v] >= vc_cells[v].size()) begin
        u_tap.bench_error($sformatf("pattern runs past the cells of VC%0d", v));
        continue;
      end
      begin
        cell_t cl = vc_cells[v][cur[v]];
        if (pos[v] == 0 && c <= vc_last[v]) u_tap.bench_error("pattern inside another cell");
        vc_last[v] = c;
        if (pos[v] == 0) begin
          u_tap.use_slot(c);
        end else if (cl.det) begin
          u_tap.put_flit(c, 1'(v), pos[v] == 1, cl.fmt, cl.d[pos[v]-1]);
        end else begin
          u_tap.use_slot(c);
        end
        if (pos[v] == 4) begin
          vc_cells[v][cur[v]].done = c + PdDepth;
          u_tap.put_done(c + PdDepth, 1'(v), cl.keep, cl.idx, cl.blk);
          pos[v] = 0;
          cur[v]++;
        end else begin
          pos[v]++;
        end
      end
    end
    if (cur[0] != vc_cells[0].size() || cur[1] != vc_cells[1].size() || pos[0] != 0 || pos[1] != 0)
      u_tap.bench_error("pattern ends inside a cell");
    return c;
  endfunction

  // Random placement into free slots from each cell's earliest cycle on. Cells keep their order
  // on each VC, and a VC stays on its cell with the given percentage, which gives back-to-back
  // cells at the minimum spacing.
  function automatic int place_random(ref cell_t cells[$], input int pct_idle, int pct_stay);
    int q[2][$];
    int pos[2] = '{0, 0};
    int c;
    int last_v = 0;
    int last = 0;
    if (cells.size() == 0) return 0;
    c = cells[0].earliest;
    foreach (cells[i]) begin
      q[cells[i].vc].push_back(i);
      if (cells[i].earliest < c) c = cells[i].earliest;
    end
    while (q[0].size() > 0 || q[1].size() > 0) begin
      bit ready[2];
      int v;
      for (int w = 0; w < 2; w++)
      ready[w] = q[w].size() > 0 && (pos[w] > 0 || (cells[q[w][0]].earliest <= c && c > vc_last[w]));
      if (u_tap.slot_used.exists(
              c
          ) || u_tap.done_at.exists(
              c + PdDepth
          ) || (!ready[0] && !ready[1]) || $urandom_range(
              99
          ) < pct_idle) begin
        c++;
        continue;
      end
      if (ready[0] && ready[1]) begin
        v = ($urandom_range(99) < pct_stay) ? last_v : int'($urandom_range(1));
      end else begin
        v = ready[1] ? 1 : 0;
      end
      // A slot is skipped when its decision cycle is taken, whatever the item.
      begin
        int i = q[v][0];
        vc_last[v] = c;
        if (pos[v] == 0) begin
          u_tap.use_slot(c);
        end else if (cells[i].det) begin
          u_tap.put_flit(c, 1'(v), pos[v] == 1, cells[i].fmt, cells[i].d[pos[v]-1]);
        end else begin
          u_tap.use_slot(c);
        end
        if (pos[v] == 4) begin
          cells[i].done = c + PdDepth;
          u_tap.put_done(c + PdDepth, 1'(v), cells[i].keep, cells[i].idx, cells[i].blk);
          if (cells[i].done > last) last = cells[i].done;
          pos[v] = 0;
          void'(q[v].pop_front());
        end else begin
          pos[v]++;
        end
      end
      last_v = v;
      c++;
    end
    return last;
  endfunction

  // TABLE ACCESS
  task automatic tbl_wait();
    int waited = 0;
    while (!u_tbl.idle()) begin
      step();
      waited++;
      if (waited > SettleLimit) begin
        check(0, "table driver stuck");
        break;
      end
    end
  endtask

  function automatic void tbl_set_index(int idx, int after = 0);
    u_tbl.put_req(-1, 1'b1, 1'b0, 32'(idx), after);
  endfunction

  function automatic void tbl_write(int idx, logic [31:0] value, int after = 0);
    tbl_set_index(idx, after);
    u_tbl.put_req(-1, 1'b1, 1'b1, value, after);
  endfunction

  function automatic void tbl_read(int idx, int after = 0);
    tbl_set_index(idx, after);
    u_tbl.put_req(-1, 1'b0, 1'b1, 32'h0, after);
  endfunction

  function automatic int chan_of(int entry);
    return (entry << ChanShift) | ($urandom_range((1 << ChanShift) - 1));
  endfunction

  function automatic logic [15:0] mask_of(int n);
    logic [15:0] m = '0;
    int placed = 0;
    while (placed < n) begin
      int b = $urandom_range(P - 1);
      if (!m[b]) begin
        m[b] = 1'b1;
        placed++;
      end
    end
    return m;
  endfunction

  // PROBE
  // Two releases of one block against thresholds that bracket the expected power: the first
  // must detect and the second must not, so the accumulator lies in [power - r, power + s) for
  // a step of 64 n. The model checks both decisions; the test also checks the outcome it chose.
  // With realloc set, the entry is allocated again in the cycle after the last release.
  task automatic probe(int idx, int blk, longint power, string what, bit realloc = 0);
    int n = 1;
    longint thr;
    int r0;
    check(u_model.acc[idx][blk] == power, $sformatf(
          "%s: bench power %0d differs from the model's %0d", what, power, u_model.acc[idx][blk]));
    while (n < P && power / (64 * n) >= ThrMax) n++;
    thr = power / (64 * n);
    if (thr > ThrMax) thr = ThrMax;
    tbl_write(ProbeLo, make_entry(0, int'(thr), 16'h1111));
    tbl_write(ProbeHi, make_entry(0, int'(thr) + 1, 16'h2222));
    tbl_wait();
    r0 = u_rel.free_from(next_cycle() + 1);
    u_rel.put_rel(r0, idx, blk, chan_of(ProbeLo), mask_of(n), 1'b1);
    r0 = u_rel.free_from(r0 + 1);
    if (thr < ThrMax) u_rel.put_rel(r0, idx, blk, chan_of(ProbeHi), mask_of(n), 1'b1);
    if (realloc) u_tap.put_alloc(r0 + 1, idx);
    wait_until(r0 + DecDelay + 1);
    $display("%0d: probe %s entry %0d block %0d power %0d thr %0d n %0d", cycle, what, idx, blk,
             power, thr, n);
  endtask

  // Probe against a power of zero: a threshold of one source must not detect.
  task automatic probe_zero(int idx, int blk, string what);
    int r0;
    check(u_model.acc[idx][blk] == 0, $sformatf(
          "%s: bench power 0 differs from the model's %0d", what, u_model.acc[idx][blk]));
    tbl_write(ProbeLo, make_entry(0, 1, 16'h3333));
    tbl_wait();
    r0 = u_rel.free_from(next_cycle() + 1);
    u_rel.put_rel(r0, idx, blk, chan_of(ProbeLo), mask_of(1), 1'b1);
    wait_until(r0 + DecDelay + 1);
  endtask

  // Cell whose power tops up the block to a multiple of 64 n, so the lower probe is exact.
  function automatic cell_t top_up_cell(bit vc, bit fmt, int idx, int blk, longint power, int n);
    cell_t  c = make_cell(vc, fmt, 1'b1, 1'b1, idx, blk, AmpZero);
    longint step64 = 64 * n;
    longint need = (step64 - (power % step64)) % step64;
    if (!flits_of_power(fmt, need, c.d)) u_tap.bench_error("top-up power does not fit a cell");
    return c;
  endfunction

  `include "rfi_tests.svh"

  initial begin
    string seed_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SEED_NAME=%s", seed_name)) seed_name = "rfi_default";
    process::self().srandom(seed_of_name(seed_name));
    // Fields of idle taps, releases and requests unknown rather than random.
    if ($test$plusargs("IDLE_X")) begin
      u_tap.idle_x = 1'b1;
      u_rel.idle_x = 1'b1;
      u_tbl.idle_x = 1'b1;
    end
    $display("test %s, P = %0d, seed %s (%0d)", test_name, P, seed_name, seed_of_name(seed_name));
    wait_until(8);
    case (test_name)
      "acc_clear_add": t_acc_clear_add();
      "cells": t_cells();
      "late": t_late();
      "decisions": t_decisions();
      "table": t_table();
      "reset": t_reset();
      "random": t_random();
      "past_block": t_past_block();
      default: check(0, $sformatf("unknown test %s", test_name));
    endcase
    check_idle(test_name);
    report();
    $finish;
  end

endmodule
