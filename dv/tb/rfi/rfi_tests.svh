// TESTS

// Block power of the kept cells, per entry and block, as the bench placed them.
function automatic longint block_power(ref cell_t cells[$], input int idx, int blk);
  longint sum = 0;
  foreach (cells[i])
  if (cells[i].keep && cells[i].idx == idx && cells[i].blk == blk) sum += cell_power(cells[i]);
  return sum;
endfunction

// ACCUMULATOR CLEAR AND ADD IN ONE CYCLE
// An allocation clears one entry in the cycle in which a cell of another entry is added; the
// sum must be kept and the cleared entry must hold only what arrives after the clear.
task automatic t_acc_clear_add();
  for (int fmt = 0; fmt < 2; fmt++) begin
    cell_t vcs[2][$];
    cell_t all[$];
    int s;
    int a;

    // Stale power in entries 3, 9 and 11 from an earlier round.
    a = next_cycle() + 2;
    u_tap.put_alloc(a, 3);
    u_tap.put_alloc(a + 1, 9);
    u_tap.put_alloc(a + 2, 11);
    u_tap.put_alloc(a + 3, 5);
    for (int b = 0; b < Blocks; b++) begin
      vcs[b%2].push_back(make_cell(1'(b % 2), 1'(fmt), 1, 1, 3, b, AmpFull));
      vcs[(b+1)%2].push_back(make_cell(1'((b + 1) % 2), 1'(fmt), 1, 1, 9, b, AmpEdge));
      vcs[b%2].push_back(make_cell(1'(b % 2), 1'(fmt), 1, 1, 11, b, AmpRandom));
    end
    if (vcs[0].size() != vcs[1].size()) begin
      vcs[1].push_back(make_cell(1, 1'(fmt), 1, 1, 11, 0, AmpRandom));
      vcs[0].push_back(make_cell(0, 1'(fmt), 1, 1, 3, 0, AmpRandom));
    end
    begin
      string pat = "";
      for (int k = 0; k < vcs[0].size() * 5; k++) pat = {pat, "01"};
      void'(play_pattern(a + 4, pat, vcs));
    end
    settle();
    check(u_model.acc[3][0] > 0 && u_model.acc[11][0] > 0, "stale power not in place");

    // Entry 5: two cells on VC0 at the minimum spacing. Entry 9: a late cell, then a new
    // round's cell. Entry 11: a cell added in the cycle after its clear. Entry 3: a new cell.
    vcs[0].delete();
    vcs[1].delete();
    vcs[0].push_back(make_cell(0, 1'(fmt), 1, 1, 5, 0, AmpRandom));
    vcs[0].push_back(make_cell(0, 1'(fmt), 1, 1, 5, 0, AmpEdge));
    vcs[0].push_back(make_cell(0, 1'(fmt), 1, 1, 3, Blocks - 1, AmpRandom));
    vcs[1].push_back(make_cell(1, 1'(fmt), 1, 0, 9, 0, AmpFull));
    vcs[1].push_back(make_cell(1, 1'(fmt), 1, 1, 11, 0, AmpRandom));
    vcs[1].push_back(make_cell(1, 1'(fmt), 1, 1, 9, 0, AmpRandom));
    s = next_cycle() + 2;
    void'(play_pattern(s, {"0000000000", "11111", "00000", "1111111111"}, vcs));
    // Clear of 3 with the add of 5's second cell, clear of 9 with its late cell, clear of 11 in
    // the cycle before its first add.
    u_tap.put_alloc(vcs[0][1].done, 3);
    u_tap.put_alloc(vcs[1][0].done, 9);
    u_tap.put_alloc(vcs[1][1].done - 1, 11);
    // Clears of unused entries one cycle before and after additions to entry 5.
    u_tap.put_alloc(vcs[0][0].done - 1, 15);
    u_tap.put_alloc(vcs[0][0].done + 1, 14);
    u_tap.put_alloc(vcs[0][1].done + 1, 13);
    check(vcs[0][2].done > vcs[0][1].done, "entry 3's new cell after its clear");
    settle();
    foreach (vcs[v, i]) all.push_back(vcs[v][i]);
    probe(5, 0, block_power(all, 5, 0), "add with a clear of another entry", 1);
    probe_zero(5, 0, "entry allocated in the cycle after its release");
    probe(3, Blocks - 1, block_power(all, 3, Blocks - 1), "cell after a clear");
    probe(9, 0, block_power(all, 9, 0), "clear with a late cell of the entry");
    probe(11, 0, block_power(all, 11, 0), "add in the cycle after the clear");
    for (int b = 0; b < Blocks; b++) begin
      if (b != Blocks - 1) probe_zero(3, b, "cleared block");
      if (b != 0) probe_zero(9, b, "cleared block");
      if (b != 0) probe_zero(11, b, "cleared block");
    end
    settle();
  end
  check(u_model.n_alloc_add >= 2, $sformatf(
        "%0d clears with an add, expected 2", u_model.n_alloc_add));
endtask

// BACK-TO-BACK CELLS
// Both formats, both VCs, interleaved flits and cells at the minimum spacing on one VC, with
// full-scale and edge values.
task automatic t_cells();
  for (int fmt = 0; fmt < 2; fmt++) begin
    cell_t vcs[2][$];
    cell_t all[$];
    cell_t extra[$];
    int a;
    int s;
    int entries[3] = '{1, 2, 4};
    int amps[5] = '{AmpFull, AmpEdge, AmpRandom, AmpSmall, AmpFull};

    a = next_cycle() + 2;
    foreach (entries[e]) u_tap.put_alloc(a + e, entries[e]);

    // Directed patterns. Entry 4 carries the other format, so the format changes from flit to
    // flit on the taps.
    for (int v = 0; v < 2; v++) begin
      for (int k = 0; k < 10; k++) begin
        int e = entries[(k+v)%3];
        bit f = (e == 4) ? 1'(!fmt) : 1'(fmt);
        vcs[v].push_back(make_cell(1'(v), f, 1, 1, e, (k / 3) % Blocks, amps[(k+v)%5]));
      end
    end
    // VC0 alone at the minimum spacing, then both alternating, then a tail, head and first
    // flit of VC0 back to back while VC1's tail follows.
    s = next_cycle() + 6;
    void'(play_pattern(
        s,
        {
          "0000000000",  // two VC0 cells back to back
          "1111111111",  // two VC1 cells back to back
          "0101010101",  // alternating, tails on adjacent cycles
          "010101010",  // VC0 tail at the end, VC1 at flit 2
          "001",  // VC0 head and flit 0, VC1 tail
          "0101010101",  // VC0 rest, VC1 next cell
          "00000",  // VC0 cell alone
          "1.1.1.1.1",  // VC1 with gaps
          "000000000000000000",  // VC0 rest
          "11111111111111111111"  // VC1 rest
        },
        vcs
    ));
    foreach (vcs[v, i]) all.push_back(vcs[v][i]);

    // Random placement of more cells with long stays on one VC.
    extra.delete();
    for (int k = 0; k < 24; k++) begin
      int e = entries[$urandom_range(2)];
      bit f = (e == 4) ? 1'(!fmt) : 1'(fmt);
      cell_t c = make_cell(
          1'($urandom_range(1)), f, 1, 1, e, $urandom_range(Blocks - 1), $urandom_range(AmpEdge)
      );
      c.earliest = s + 200;
      extra.push_back(c);
    end
    void'(place_random(extra, 5, 80));
    foreach (extra[i]) all.push_back(extra[i]);

    // Full-scale block: P cells of the negative limit in block 0 of entry 8.
    u_tap.put_alloc(a + 3, 8);
    extra.delete();
    for (int k = 0; k < P; k++) begin
      cell_t c = make_cell(1'(k % 2), 1'(fmt), 1, 1, 8, 0, AmpFull, k);
      c.earliest = s + 400;
      extra.push_back(c);
    end
    void'(place_random(extra, 0, 50));
    foreach (extra[i]) all.push_back(extra[i]);

    // Top up every block so that its lower probe is exact.
    extra.delete();
    foreach (entries[e]) begin
      for (int b = 0; b < Blocks; b++) begin
        bit f = (entries[e] == 4) ? 1'(!fmt) : 1'(fmt);
        longint pw = block_power(all, entries[e], b);
        int n = 1;
        cell_t c;
        while (n < P && (pw + 64 * P) / (64 * n) >= ThrMax) n++;
        c = top_up_cell(1'(b % 2), f, entries[e], b, pw, n);
        c.earliest = s + 600;
        extra.push_back(c);
      end
    end
    void'(place_random(extra, 0, 50));
    foreach (extra[i]) all.push_back(extra[i]);
    settle();

    foreach (entries[e])
    for (int b = 0; b < Blocks; b++)
    probe(entries[e], b, block_power(all, entries[e], b), $sformatf("cells fmt %0d", fmt));
    probe(8, 0, block_power(all, 8, 0), $sformatf("full scale fmt %0d", fmt));
    settle();
  end
  check(u_model.n_next_in_tree > 0, "no cell decision with the next cell in the tree");
  check(u_model.max_acc >= longint'(P) << 21, $sformatf(
        "largest block power %0d below full scale", u_model.max_acc));
endtask

// LATE CELLS AND ROUNDS WITHOUT DETECT
task automatic t_late();
  cell_t vcs[2][$];
  cell_t all[$];
  int a;
  int r;
  a = next_cycle() + 2;
  u_tap.put_alloc(a, 6);
  u_tap.put_alloc(a + 1, 7);
  // VC0: a late cell, then a cell without flits that is kept, then a kept cell and another
  // cell without flits: neither cell without flits may take the previous cell's power.
  vcs[0].push_back(make_cell(0, 0, 1, 1, 6, 0, AmpRandom));
  vcs[0].push_back(make_cell(0, 0, 1, 0, 6, 0, AmpFull));
  vcs[0].push_back(make_cell(0, 0, 0, 1, 6, 0, AmpFull));
  vcs[0].push_back(make_cell(0, 0, 1, 1, 6, Blocks - 1, AmpEdge));
  vcs[0].push_back(make_cell(0, 0, 0, 1, 6, Blocks - 1, AmpFull));
  // VC1: a stray cell without flits, a late 4+4 cell, a kept cell, and a round without detect.
  vcs[1].push_back(make_cell(1, 1, 0, 0, 13, 1, AmpFull));
  vcs[1].push_back(make_cell(1, 1, 1, 0, 6, 1 % Blocks, AmpFull));
  vcs[1].push_back(make_cell(1, 1, 1, 1, 6, 1 % Blocks, AmpRandom));
  vcs[1].push_back(make_cell(1, 1, 0, 1, 7, 0, AmpFull));
  vcs[1].push_back(make_cell(1, 1, 0, 1, 7, 0, AmpFull));
  void'(play_pattern(a + 3, {"0101010101", "00000000000000000000", "11111111111111111111"}, vcs));
  settle();
  foreach (vcs[v, i]) all.push_back(vcs[v][i]);
  probe(6, 0, block_power(all, 6, 0), "late cell and a kept cell without flits");
  probe(6, Blocks - 1, block_power(all, 6, Blocks - 1),
        "kept cell without flits after a kept cell");
  probe(6, 1 % Blocks, block_power(all, 6, 1 % Blocks), "late 4+4 cell");
  probe_zero(7, 0, "round without detect");

  // Release of a block, then late cells of it: its power stays.
  r = u_rel.free_from(next_cycle() + 8);
  u_rel.put_rel(r, 6, 0, chan_of(100), mask_of(2), 1'b1);
  vcs[0].delete();
  vcs[1].delete();
  vcs[0].push_back(make_cell(0, 0, 1, 0, 6, 0, AmpFull));
  vcs[1].push_back(make_cell(1, 0, 1, 0, 6, 0, AmpFull));
  void'(play_pattern(r - 3, "0101010101", vcs));
  settle();
  probe(6, 0, block_power(all, 6, 0), "late cells after the release");

  // A kept cell decided in the cycle before its block's release, and a late cell decided in the
  // release cycle: the first release must see the kept cell, and neither may see the late one.
  begin
    cell_t kept = make_cell(0, 0, 1, 1, 10, 0, AmpZero);
    if (!flits_of_power(0, 64000, kept.d)) u_tap.bench_error("cell power does not fit");
    tbl_write(70, make_entry(0, 1000, 16'h7070));
    tbl_write(71, make_entry(0, 1001, 16'h7171));
    tbl_wait();
    a = next_cycle() + 2;
    u_tap.put_alloc(a, 10);
    vcs[0].delete();
    vcs[1].delete();
    vcs[0].push_back(kept);
    vcs[1].push_back(make_cell(1, 0, 1, 0, 10, 0, AmpFull));
    void'(play_pattern(a + 2, "0101010101", vcs));
    r = vcs[1][0].done;
    check(r == vcs[0][0].done + 1, "kept cell's decision not one cycle before the release");
    u_rel.put_rel(r, 10, 0, chan_of(70), mask_of(1), 1'b1);
    u_rel.put_rel(r + 1, 10, 0, chan_of(71), mask_of(1), 1'b1);
    settle();
    check(u_model.acc[10][0] == 64000, "bench power of the kept cell");
  end

  // Releases right after additions: only the block added to may see the sum, and two additions
  // to one block on adjacent cycles both count. Entry 70 detects from 64,000 and entry 72 from
  // 128,000 at n = 1.
  tbl_write(72, make_entry(0, 2000, 16'h7272));
  tbl_write(73, make_entry(0, 2001, 16'h7373));
  tbl_wait();
  for (int variant = 0; variant < 4; variant++) begin
    cell_t kept = make_cell(0, 0, 1, 1, 12, 0, AmpZero);
    cell_t twin = make_cell(1, 0, 1, 1, 12, 0, AmpZero);
    int target_idx = (variant == 2) ? 13 : 12;
    int target_blk = (variant == 1) ? 1 : 0;
    if (!flits_of_power(0, 64000, kept.d) || !flits_of_power(0, 64000, twin.d))
      u_tap.bench_error("cell power does not fit");
    a = next_cycle() + 2;
    u_tap.put_alloc(a, 12);
    u_tap.put_alloc(a + 1, 13);
    vcs[0].delete();
    vcs[1].delete();
    vcs[0].push_back(kept);
    if (variant == 3) vcs[1].push_back(twin);
    void'(play_pattern(a + 2, (variant == 3) ? "0101010101" : "00000", vcs));
    r = ((variant == 3) ? vcs[1][0].done : vcs[0][0].done) + 1;
    if (variant == 3) begin
      u_rel.put_rel(r, 12, 0, chan_of(72), mask_of(1), 1'b1);
      u_rel.put_rel(r + 1, 12, 0, chan_of(73), mask_of(1), 1'b1);
    end else begin
      u_rel.put_rel(r, target_idx, target_blk, chan_of(70), mask_of(1), 1'b1);
      u_rel.put_rel(r + 1, 12, 0, chan_of(70), mask_of(1), 1'b1);
      u_rel.put_rel(r + 2, 12, 0, chan_of(71), mask_of(1), 1'b1);
    end
    settle();
    check(u_model.acc[12][0] == ((variant == 3) ? 128000 : 64000), "bench power of entry 12");
  end
  check(
      u_model.n_drop >= 5 && u_model.n_add_zero_cells >= 4, $sformatf(
      "%0d dropped cells and %0d kept cells without flits", u_model.n_drop, u_model.n_add_zero_cells
      ));
endtask

// DECISIONS
// Thresholds at, above and below a block's power, thr 0, an empty mask, force with and without
// detection and rel_detect low, all released back to back.
task automatic t_decisions();
  cell_t cells[$];
  int a;
  int r;
  int thr0 = 500;
  int ncell = (P < 3) ? P : 3;
  longint target = longint'(thr0) * ncell * 64;
  int entry_base = 40;
  dec_case_t cases[$];

  a = next_cycle() + 2;
  u_tap.put_alloc(a, 12);
  u_tap.put_alloc(a + 1, 14);
  // Block 0 of entry 12 at exactly thr0 x n x 64, block 1 one below it.
  for (int b = 0; b < 2 && b < Blocks; b++) begin
    for (int k = 0; k < ncell; k++) begin
      cell_t  c = make_cell(1'(k % 2), 0, 1, 1, 12, b, AmpZero, k);
      longint part = target / ncell - ((b == 1 && k == 0) ? 1 : 0);
      if (!flits_of_power(c.fmt, part, c.d)) u_tap.bench_error("cell power does not fit");
      c.earliest = a + 2;
      cells.push_back(c);
    end
  end
  // Entry 14: block 0 full scale (P cells), block 1 one cell short.
  for (int b = 0; b < 2 && b < Blocks; b++) begin
    for (int k = 0; k < P - b; k++) begin
      cell_t c = make_cell(1'(k % 2), 0, 1, 1, 14, b, AmpFull, k);
      c.earliest = a + 2;
      cells.push_back(c);
    end
  end
  void'(place_random(cells, 0, 50));

  // Table entries of the cases, each with its own gain.
  cases = '{
      '{0, 0, thr0, ncell, 1, 0},  // equal: detected
      '{0, 0, thr0 + 1, ncell, 1, 0},  // just above the power: not detected
      '{0, 0, thr0 - 1, ncell, 1, 0},  // just below: detected
      '{0, 0, thr0, ncell, 1, 1},  // one below the product: not detected
      '{0, 0, thr0 - 1, ncell, 1, 1},  // detected
      '{0, 0, 0, ncell, 1, 0},  // thr 0
      '{0, 0, 1, 0, 1, 0},  // n 0
      '{0, 1, thr0, ncell, 1, 0},  // force with detection
      '{0, 1, thr0 + 1, ncell, 1, 0},  // force without detection
      '{0, 1, 0, 0, 1, 0},  // force with thr 0 and n 0
      '{0, 0, thr0, ncell, 0, 0},  // rel_detect low
      '{0, 1, thr0, ncell, 0, 0},  // force with rel_detect low
      '{0, 0, thr0 * ncell, 1, 1, 0},  // one source
      '{0, 0, thr0 * ncell / 2 + 1, 2, 1, 0}  // two sources, just above
  };
  foreach (cases[i]) begin
    cases[i].entry = entry_base + i;
    tbl_write(cases[i].entry, make_entry(cases[i].force_flag, cases[i].thr, 16'h0100 + i * 16'h0111
              ));
  end
  tbl_wait();
  settle();
  check(u_model.acc[12][0] == target, $sformatf(
        "block power %0d, bench target %0d", u_model.acc[12][0], target));
  r = u_rel.free_from(next_cycle() + 2);
  foreach (cases[i]) begin
    if (cases[i].blk < Blocks)
      u_rel.put_rel(r + i, 12, cases[i].blk, chan_of(cases[i].entry), mask_of(cases[i].n),
                    cases[i].detect);
  end
  settle();

  // Full scale: P cells reach threshold ThrMax at n = P; one cell short meets its exact product.
  begin
    int thr_short = ((P - 1) << 15) / P;  // (P - 1) x 2^21 / (64 P)
    tbl_write(60, make_entry(0, ThrMax, 16'hABCD));
    tbl_write(61, make_entry(0, thr_short, 16'h1234));
    tbl_write(62, make_entry(0, thr_short + 1, 16'h4321));
    tbl_write(63, make_entry(1, thr_short + 1, 16'hFFFF));
    tbl_wait();
    r = u_rel.free_from(next_cycle() + 2);
    u_rel.put_rel(r, 14, 0, chan_of(60), mask_of(P), 1'b1);
    if (Blocks > 1) begin
      u_rel.put_rel(r + 1, 14, 1, chan_of(61), mask_of(P), 1'b1);
      u_rel.put_rel(r + 2, 14, 1, chan_of(62), mask_of(P), 1'b1);
      u_rel.put_rel(r + 3, 14, 1, chan_of(63), mask_of(P), 1'b1);
    end
    // Every channel of one table entry, and a channel near the end of the table, back to back.
    for (int k = 0; k < (1 << ChanShift); k++)
    u_rel.put_rel(r + 4 + k, 14, 0, (60 << ChanShift) + k, mask_of(P), 1'b1);
    u_rel.put_rel(r + 4 + (1 << ChanShift), 14, 0,
                  ((Depth - 3) << ChanShift) + (1 << ChanShift) - 1, mask_of(P), 1'b1);
    settle();
  end
  check(
      u_model.n_detected >= 8 && u_model.n_forced >= 4, $sformatf(
      "%0d detected and %0d forced, fewer than the cases give", u_model.n_detected, u_model.n_forced
      ));
endtask

// TABLE ACCESS
task automatic t_table();
  int q;
  int r;
  int pool[6];
  // Defaults right after reset, from the first entry on.
  u_tbl.put_req(-1, 1'b0, 1'b1, 0);
  u_tbl.put_req(-1, 1'b0, 1'b1, 0);
  u_tbl.put_req(-1, 1'b0, 1'b0, 0);
  tbl_read(Depth - 1);
  tbl_read($urandom_range(Depth - 1));
  // Index bits above the table size are ignored.
  u_tbl.put_req(-1, 1'b1, 1'b0, 32'hFFFF_0000 | 32'(Depth - 3));
  u_tbl.put_req(-1, 1'b0, 1'b0, 0);
  // Six writes across the wrap, the index, and the six entries read back.
  for (int k = 0; k < 6; k++)
    u_tbl.put_req(-1, 1'b1, 1'b1, make_entry(k % 2, 1000 * k + 7, 16'h0F00 + k));
  u_tbl.put_req(-1, 1'b0, 1'b0, 0);
  tbl_set_index(Depth - 3);
  for (int k = 0; k < 6; k++) u_tbl.put_req(-1, 1'b0, 1'b1, 0);
  u_tbl.put_req(-1, 1'b0, 1'b0, 0);
  tbl_wait();
  // Releases of those entries decide with their gains and force bits.
  r = u_rel.free_from(next_cycle() + 2);
  for (int k = 0; k < 6; k++)
    u_rel.put_rel(r + k, 0, 0, chan_of((Depth - 3 + k) % Depth), mask_of(1), 1'b0);
  settle();

  // A request in the cycle of a release, read and write, of another entry and of the same one.
  for (int k = 0; k < 4; k++) begin
    int entry = (k < 2) ? 20 : 21;
    tbl_set_index(20);
    tbl_wait();
    q = next_cycle() + 2;
    u_tbl.put_req(q, k % 2, 1'b1, make_entry(0, 0, 16'h5000 + k));
    u_rel.put_rel(q, 0, 0, chan_of(entry), mask_of(1), 1'b1);
    settle();
  end

  // A write against a release of its entry, the release moved from two cycles before the
  // request to sixteen after it.
  for (int k = -2; k <= 16; k++) begin
    tbl_write(30, make_entry(1, 0, 16'h6000 + 2 * (k + 2)));
    tbl_set_index(30);
    tbl_wait();
    q = next_cycle() + 4;
    u_tbl.put_req(q, 1'b1, 1'b1, make_entry(0, 0, 16'h6001 + 2 * (k + 2)));
    u_rel.put_rel(q + k, 0, 0, chan_of(30), mask_of(1), 1'b1);
    settle();
  end
  check(u_model.n_race_old >= 1 && u_model.n_race_rsp >= 1, $sformatf(
        "write against release: %0d in the request cycle, %0d in the response cycle",
        u_model.n_race_old,
        u_model.n_race_rsp
        ));

  // A request during a run of releases in every cycle: the releases go first.
  tbl_set_index(31);
  tbl_wait();
  r = u_rel.free_from(next_cycle() + 2);
  for (int k = 0; k < 24; k++) u_rel.put_rel(r + k, 0, 0, chan_of(31 + k % 3), mask_of(1), 1'b1);
  u_tbl.put_req(r + 2, 1'b1, 1'b1, make_entry(1, 3, 16'h7777));
  u_tbl.put_req(-1, 1'b0, 1'b0, 0);
  settle();

  // Random requests and releases on a few entries, with the index left where the stream puts it.
  pool = '{0, 1, Depth - 1, Depth / 2, 31, 32};
  for (int k = 0; k < 400; k++) begin
    int t = next_cycle() + 2 + k * 6;
    int e = pool[$urandom_range(5)];
    case ($urandom_range(
        5
    ))
      0: tbl_write(e, make_entry($urandom_range(1), $urandom_range(3), $urandom), t);
      1: tbl_read(e, t);
      2: u_tbl.put_req(-1, 1'b1, 1'b1, $urandom, t);
      3: u_tbl.put_req(-1, 1'b0, 1'b1, 0, t);
      4: u_tbl.put_req(-1, 1'b0, 1'b0, 0, t);
      default: u_tbl.put_req(-1, 1'b1, 1'b0, $urandom, t);
    endcase
    if ($urandom_range(2) == 0) begin
      int rc = u_rel.free_from(t + $urandom_range(8));
      u_rel.put_rel(rc, 0, 0, chan_of(pool[$urandom_range(5)]), mask_of(1), 1'b1);
    end
  end
  settle();
  tbl_wait();
  settle();
endtask

// RESET IN MID-OPERATION
task automatic t_reset();
  cell_t vcs[2][$];
  cell_t all[$];
  int a;
  int rs;
  int first;
  tbl_write(50, make_entry(1, 1, 16'h0ABC));
  tbl_write(51, make_entry(0, 1, 16'h0DEF));
  tbl_write(0, make_entry(1, 0, 16'h0123));
  tbl_wait();
  a = next_cycle() + 2;
  u_tap.put_alloc(a, 2);
  for (int k = 0; k < 4; k++) begin
    vcs[0].push_back(make_cell(0, 0, 1, 1, 2, 0, AmpFull));
    vcs[1].push_back(make_cell(1, 0, 1, 1, 2, 0, AmpFull));
  end
  void'(play_pattern(a + 1, "0101010101010101010101010101010101010101", vcs));
  // Reset while flits are in the tree, a decision is pending and a write waits for its turn.
  rs = vcs[0][1].done + 1;
  u_rel.put_rel(rs - 1, 2, Blocks - 1, chan_of(50), mask_of(1), 1'b1);
  u_tbl.put_req(rs - 1, 1'b1, 1'b1, make_entry(1, 1, 16'h0BAD));
  wait_until(rs - 2);
  rst_low_at[rs] = 1;
  rst_low_at[rs+1] = 1;
  first = rs + 2;
  u_tap.drop_from(rs);
  // First cycle after reset: a table read of entry 0, a release of an entry written before the
  // reset, and an allocation.
  u_tbl.put_req(first, 1'b0, 1'b1, 0);
  u_rel.put_rel(first, 2, 0, chan_of(50), mask_of(1), 1'b1);
  u_tap.put_alloc(first, 2);
  wait_until(first + 1);
  // Every entry reads as the default, and the index stood at zero.
  tbl_read(50);
  tbl_read(51);
  u_tbl.put_req(-1, 1'b0, 1'b0, 0);
  tbl_wait();
  // A cell without flits on each VC first, then cells with flits.
  vcs[0].delete();
  vcs[1].delete();
  vcs[0].push_back(make_cell(0, 0, 0, 1, 2, 0, AmpFull));
  vcs[1].push_back(make_cell(1, 0, 0, 1, 2, 0, AmpFull));
  vcs[0].push_back(make_cell(0, 1, 1, 1, 2, 0, AmpRandom));
  vcs[1].push_back(make_cell(1, 1, 1, 1, 2, 0, AmpEdge));
  void'(play_pattern(next_cycle() + 2, "01010101010101010101", vcs));
  settle();
  foreach (vcs[v, i]) all.push_back(vcs[v][i]);
  probe(2, 0, block_power(all, 2, 0), "cells after a reset");

  // A second reset, and a write in the first cycle after it.
  rs = next_cycle() + 3;
  rst_low_at[rs] = 1;
  rst_low_at[rs+1] = 1;
  first = rs + 2;
  u_tbl.put_req(first, 1'b1, 1'b1, make_entry(1, 2, 16'h0777));
  u_rel.put_rel(first + 1, 0, 0, chan_of(0), mask_of(1), 1'b1);
  wait_until(first + 1);
  tbl_read(0);
  tbl_read(1);
  tbl_wait();
  settle();
  check(u_model.n_rsp >= 10, $sformatf("%0d responses", u_model.n_rsp));
endtask

// THRESHOLD LADDER
// Table entries from LadderBase on hold thresholds about 3 % apart, written once, so that a
// pair of releases can bracket any block power closely with a suitable n.
localparam int LadderBase = 100;
int ladder[$];

task automatic write_ladder();
  int thr = 1;
  ladder.delete();
  while (thr <= ThrMax) begin
    ladder.push_back(thr);
    thr = (thr * 103 + 99) / 100;
  end
  tbl_set_index(LadderBase);
  foreach (ladder[j]) u_tbl.put_req(-1, 1'b1, 1'b1, make_entry(0, ladder[j], 16'h8000 + j));
  tbl_wait();
endtask

// Largest threshold product at or below power (above set: smallest product above it).
function automatic bit ladder_pick(longint power, bit above, output int entry, output int n);
  longint best = above ? 64'h7fff_ffff_ffff : -1;
  bit found = 0;
  foreach (ladder[j]) begin
    for (int k = 1; k <= P; k++) begin
      longint product = longint'(ladder[j]) * k * 64;
      if ((above && product > power && product < best) || (!above && product <= power && product > best)) begin
        best = product;
        entry = LadderBase + j;
        n = k;
        found = 1;
      end
    end
  end
  return found;
endfunction

// RANDOM STREAMS
// Rounds on random entries with cells of every kind, releases after their last cell or by the
// drain bound, and table traffic on the channels that the releases read.
task automatic t_random();
  int rounds = 0;
  int free_at[Entries];
  int pool[8];
  int t;
  int last = 0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 60;
  foreach (free_at[e]) free_at[e] = 0;
  foreach (pool[i]) pool[i] = (i == 0) ? 0 : (i == 1) ? Depth - 1 : $urandom_range(500, Depth - 1);
  write_ladder();
  foreach (pool[i]) tbl_write(pool[i], make_entry(0, $urandom_range(1, 16000), $urandom));
  tbl_wait();
  t = next_cycle() + 10;
  for (int rn = 0; rn < rounds; rn++) begin
    cell_t cells[$];
    int e = -1;
    int a;
    bit fmt = 1'($urandom_range(1));
    bit det = $urandom_range(99) < 85;
    t += $urandom_range(30, 130);
    for (int tries = 0; tries < 32 && e < 0; tries++) begin
      int c = $urandom_range(Entries - 1);
      if (free_at[c] <= t) e = c;
    end
    if (e < 0) begin
      e = 0;
      foreach (free_at[c]) if (free_at[c] < free_at[e]) e = c;
      t = free_at[e];
    end
    a = t;
    while (u_tap.alloc_at.exists(a)) a++;
    u_tap.put_alloc(a, e);
    for (int b = 0; b < Blocks; b++) begin
      int nsrc = ($urandom_range(3) == 0) ? $urandom_range(P) : P;
      for (int s = 0; s < nsrc; s++) begin
        cell_t c = make_cell(1'($urandom_range(1)), fmt, det, 1, e, b, $urandom_range(AmpEdge), s);
        c.earliest = a - 6 + $urandom_range(40);
        cells.push_back(c);
      end
    end
    for (int k = $urandom_range(2); k > 0; k--) begin
      cell_t c = make_cell(
          1'($urandom_range(
              1
          )),
          1'($urandom_range(
              1
          )),
          1'($urandom_range(
              1
          )),
          0,
          $urandom_range(
              Entries - 1
          ),
          $urandom_range(
              7
          ),
          AmpRandom
      );
      c.earliest = a + $urandom_range(40);
      cells.push_back(c);
    end
    void'(place_random(cells, 10, 50));

    // Releases: after the block's last cell, or by the drain bound at one of its cells.
    for (int b = 0; b < Blocks; b++) begin
      int rc = a + 1;
      int picks[$];
      logic [15:0] mask = '0;
      foreach (cells[i])
      if (cells[i].idx == e && cells[i].blk == b && cells[i].keep) begin
        picks.push_back(i);
        if (cells[i].done + 1 > rc) rc = cells[i].done + 1;
      end
      if (picks.size() > 0 && $urandom_range(4) == 0)
        rc = cells[picks[$urandom_range(picks.size()-1)]].done;
      else rc += ($urandom_range(1) == 0) ? 0 : $urandom_range(25);
      rc = u_rel.free_from(rc);
      foreach (picks[k]) begin
        int i = picks[k];
        if (cells[i].done >= rc) u_tap.set_keep(cells[i].done, 1'b0);
        else mask[cells[i].src] = 1'b1;
      end
      // The release reads a pool entry with the mask of its kept cells, or a ladder entry just
      // below its power. Two more releases on ladder entries bracket the power.
      begin
        longint pw = 0;
        int entry;
        int n;
        foreach (picks[k]) if (cells[picks[k]].done < rc) pw += cell_power(cells[picks[k]]);
        if (det && $urandom_range(1) == 0 && ladder_pick(pw, 1'b0, entry, n))
          u_rel.put_rel(rc, e, b, chan_of(entry), mask_of(n), det);
        else u_rel.put_rel(rc, e, b, chan_of(pool[$urandom_range(7)]), mask, det);
        if (ladder_pick(pw, 1'b0, entry, n)) begin
          rc = u_rel.free_from(rc + 1 + $urandom_range(3));
          u_rel.put_rel(rc, e, b, chan_of(entry), mask_of(n), 1'b1);
        end
        if (ladder_pick(pw, 1'b1, entry, n)) begin
          rc = u_rel.free_from(rc + 1 + $urandom_range(3));
          u_rel.put_rel(rc, e, b, chan_of(entry), mask_of(n), 1'b1);
        end
      end
      if (rc + 1 > free_at[e]) free_at[e] = rc + 1 + $urandom_range(3);
      if (rc > last) last = rc;
    end
  end

  // Table traffic over the whole stream, mostly on the entries that the releases read.
  for (int k = next_cycle() + 2; k < last; k += $urandom_range(4, 60)) begin
    int entry = ($urandom_range(4) == 0) ? $urandom_range(Depth - 1) : pool[$urandom_range(7)];
    logic [31:0] v = make_entry(
        $urandom_range(9) == 0, ($urandom_range(9) == 0) ? 0 : $urandom_range(1, 16000), $urandom
    );
    case ($urandom_range(
        3
    ))
      0: tbl_read(entry, k);
      1: u_tbl.put_req(-1, 1'b0, 1'b0, 0, k);
      default: tbl_write(entry, v, k);
    endcase
  end
  settle();
  tbl_wait();
  settle();
  check(u_model.n_detected > 0 && u_model.n_forced > 0 && u_model.n_dec > 0, $sformatf(
        "random stream gave %0d detected and %0d forced of %0d decisions",
        u_model.n_detected,
        u_model.n_forced,
        u_model.n_dec
        ));
endtask

// RELEASE OF A BLOCK PAST THE ACCUMULATORS
// A block at or past 32 / P has no accumulator and reads a power of zero, also while an add of
// the block with the same low bits of its index is pending. Each past block is released in the
// cycle after a kept cell of that other block was decided, against a threshold that the cell's
// power meets, and the other block is released in the next cycle against the same threshold.
task automatic t_past_block();
  cell_t vcs[2][$];
  int a;
  int r;
  int releases = 0;
  if (Blocks >= MaxBlocks) begin
    check(0, $sformatf("no block past the %0d accumulators of a round at P = %0d", Blocks, P));
    return;
  end
  tbl_write(80, make_entry(0, 1000, 16'h8080));
  tbl_wait();
  for (int past = Blocks; past < MaxBlocks; past++) begin
    for (int v = 0; v < 2; v++) begin
      int blk = past % Blocks;
      int idx = 4 + past;
      cell_t kept = make_cell(1'(v), 0, 1, 1, idx, blk, AmpZero);
      if (!flits_of_power(0, 64000, kept.d)) u_tap.bench_error("cell power does not fit");
      a = next_cycle() + 2;
      u_tap.put_alloc(a, idx);
      vcs[0].delete();
      vcs[1].delete();
      vcs[v].push_back(kept);
      void'(play_pattern(a + 2, (v == 1) ? "11111" : "00000", vcs));
      r = vcs[v][0].done + 1;
      u_rel.put_rel(r, idx, past, chan_of(80), mask_of(1), 1'b1);
      u_rel.put_rel(r + 1, idx, blk, chan_of(80), mask_of(1), 1'b1);
      releases++;
      settle();
      check(u_model.acc[idx][blk] == 64000, $sformatf(
            "bench power of entry %0d block %0d: %0d", idx, blk, u_model.acc[idx][blk]));
    end
  end
  check(u_model.n_rel_past_add == releases, $sformatf(
        "%0d of %0d releases past the accumulators met a pending add of their entry",
        u_model.n_rel_past_add,
        releases
        ));
endtask
