package euf_scoreboard;

  import euf_tb_pkg::*;
  import euf_ref_model::*;

  // PER EGRESS PORT STATE
  bit     in_block[MaxPorts];
  block_t current[MaxPorts];
  int     beat_index[MaxPorts];
  bit     block_bad[MaxPorts];
  int     block_count[MaxPorts];
  int     blocks_ok[MaxPorts];
  int     blocks_bad[MaxPorts];
  int     unexpected[MaxPorts];
  int     mismatches_printed;

  // RFI DECISIONS
  // Each block is checked against the entries its release may have used (two while a table
  // write is in progress) and passes when one of them gives every beat. The releases come from
  // the bench's monitor of rel_valid and rel_ready, in release order per tile.
  typedef struct {
    longint unsigned ts;
    int              chan;
    longint          cycle;
  } release_t;

  bit        release_watch = 1'b1;  // cleared by a bench without the DUT's release signals
  release_t  releases[MaxPorts][$];
  int        release_missing;
  block_t    candidate[MaxPorts][$];
  bit        candidate_alive[MaxPorts][$];
  int        header_flag[bit [95:0]];  // flag bit of every checked header, key {port, ts, chan}
  int        header_mask[bit [95:0]];  // its mask
  int        flags_seen[MaxPorts];
  int        rq_blocks_seen[MaxPorts];

  // Blocks seen against the second reference (NumPy), when loaded.
  bit          use_alt;
  bit [127:0]  alt_data[int];
  int          alt_blocks;  // blocks per port in the file
  int          alt_beats;   // beats per block
  int          alt_bad;
  int          alt_checked;

  // Blocks that may arrive but are not required, after a reset in traffic.
  bit     lenient;

  // Loss under overload. Blocks of lost groups may be missing, and each arriving block is
  // checked under the mask it carries. The groups seen and their masks are kept for the test's
  // accounting against the counters.
  bit        loss_allowed;
  int        skipped_blocks[MaxPorts];
  int        mask_set[MaxPorts];      // per egress port, source cells present
  int        mask_clear[MaxPorts];    // per egress port, source cells masked
  int        source_cells[MaxPorts];  // per source, cells present in any block
  bit [15:0] group_mask[bit [79:0]];  // AND of the masks of a group's blocks, key {ts, group}
  bit [15:0] group_mask_any[bit [79:0]];  // OR of the same masks
  int        group_blocks[bit [79:0]];

  function automatic void clear();
    for (int p = 0; p < MaxPorts; p++) begin
      in_block[p] = 1'b0;
      beat_index[p] = 0;
      block_bad[p] = 1'b0;
      block_count[p] = 0;
      blocks_ok[p] = 0;
      blocks_bad[p] = 0;
      unexpected[p] = 0;
    end
    mismatches_printed = 0;
    alt_bad = 0;
    alt_checked = 0;
    lenient = 1'b0;
    loss_allowed = 1'b0;
    for (int p = 0; p < MaxPorts; p++) begin
      skipped_blocks[p] = 0;
      mask_set[p] = 0;
      mask_clear[p] = 0;
      source_cells[p] = 0;
    end
    group_mask.delete();
    group_mask_any.delete();
    group_blocks.delete();
    // The release records stay, since a clear in traffic must not lose releases still to be
    // checked. A reset drops them in abandon().
    for (int p = 0; p < MaxPorts; p++) begin
      candidate[p].delete();
      candidate_alive[p].delete();
      flags_seen[p] = 0;
      rq_blocks_seen[p] = 0;
    end
    release_missing = 0;
    header_flag.delete();
    header_mask.delete();
    bf_clear();
  endfunction

  function automatic void release_seen(int tile, longint unsigned ts, int chan, longint cycle);
    release_t r;
    r.ts = ts;
    r.chan = chan;
    r.cycle = cycle;
    releases[tile].push_back(r);
  endfunction

  function automatic bit [95:0] flag_key(int port, longint unsigned ts, int chan);
    return {16'(port), ts, 16'(chan)};
  endfunction

  // Flag bit of the block's header as seen, -1 while the block has not been checked.
  function automatic int seen_flag(int port, longint unsigned ts, int chan);
    bit [95:0] k;
    k = flag_key(port, ts, chan);
    return header_flag.exists(k) ? header_flag[k] : -1;
  endfunction

  function automatic int seen_mask(int port, longint unsigned ts, int chan);
    bit [95:0] k;
    k = flag_key(port, ts, chan);
    return header_mask.exists(k) ? header_mask[k] : -1;
  endfunction

  // Candidate blocks for the block that starts at the port, from its release cycle.
  function automatic void take_candidates(int port);
    rfi_entry_q_t entries;
    longint cycle;
    bit known;
    int found;
    known = 1'b0;
    cycle = 0;
    if (release_watch) begin
      found = -1;
      for (int i = 0; i < releases[port].size(); i++) begin
        if (releases[port][i].ts == current[port].ts &&
            releases[port][i].chan == current[port].chan) begin
          found = i;
          break;
        end
      end
      if (found >= 0) begin
        known = 1'b1;
        cycle = releases[port][found].cycle;
        for (int i = 0; i <= found; i++) void'(releases[port].pop_front());
      end else begin
        release_missing++;
        if (release_missing <= 5)
          $display("%0t port %0d: no release seen for block ts %0h chan %0d", $time, port,
                   current[port].ts, current[port].chan);
      end
    end
    entries = rfi_candidates(port, rfi_index(current[port].cfg, current[port].chan), cycle, known);
    candidate[port].delete();
    candidate_alive[port].delete();
    foreach (entries[k]) begin
      candidate[port].push_back(rfi_decided(current[port], entries[k]));
      candidate_alive[port].push_back(1'b1);
    end
    current[port] = candidate[port][0];
  endfunction

  // Counts of the block just checked, from the first candidate that matched it.
  function automatic void count_candidates(int port);
    int winner;
    int alive;
    winner = -1;
    alive = 0;
    for (int k = 0; k < candidate[port].size(); k++) begin
      if (candidate_alive[port][k]) begin
        alive++;
        if (winner < 0) winner = k;
        else if (candidate[port][k].rfi_detected != candidate[port][winner].rfi_detected ||
                 candidate[port][k].rfi_flag != candidate[port][winner].rfi_flag ||
                 candidate[port][k].rfi_saturated != candidate[port][winner].rfi_saturated)
          rfi_ambiguous[port]++;
      end
    end
    if (winner < 0) winner = 0;
    rfi_count(port, candidate[port][winner]);
  endfunction

  function automatic bit [79:0] group_key(longint unsigned ts, int chan);
    return {ts, 16'(chan / 16)};
  endfunction

  function automatic bit header_names(block_t b, bit [127:0] data);
    return data[63:0] == b.ts && int'(data[76:64]) == b.chan;
  endfunction

  // Loss mode: predicted blocks ahead of the arriving one were lost, and the block takes the
  // mask of its header (bits at or above S are left to the header comparison).
  function automatic void take_lossy(int port, bit [127:0] data);
    bit [15:0] mask;
    bit [79:0] k;
    while (expected[port].size() != 0 && !header_names(expected[port][0], data)) begin
      void'(expected[port].pop_front());
      skipped_blocks[port]++;
    end
    if (expected[port].size() == 0) return;
    mask = data[95:80] & 16'((32'h1 << expected[port][0].cfg.sources) - 1);
    expected[port][0].mask = mask;
    k = group_key(expected[port][0].ts, expected[port][0].chan);
    group_mask[k] = group_mask.exists(k) ? (group_mask[k] & mask) : mask;
    group_mask_any[k] = group_mask_any.exists(k) ? (group_mask_any[k] | mask) : mask;
    group_blocks[k] = group_blocks.exists(k) ? group_blocks[k] + 1 : 1;
    for (int s = 0; s < expected[port][0].cfg.sources; s++) begin
      if (mask[s]) begin
        mask_set[port]++;
        source_cells[s]++;
      end else begin
        mask_clear[port]++;
      end
    end
  endfunction

  // A reset in traffic leaves a partial block behind, so the block in progress is dropped.
  function automatic void abandon();
    for (int p = 0; p < MaxPorts; p++) begin
      in_block[p] = 1'b0;
      beat_index[p] = 0;
      block_bad[p] = 1'b0;
      releases[p].delete();
      candidate[p].delete();
      candidate_alive[p].delete();
    end
  endfunction

  function automatic void mismatch(int port, string what, bit [127:0] exp, bit [127:0] seen);
    if (mismatches_printed < 20) begin
      $display("%0t MISMATCH port %0d block %0d beat %0d (ts %0h chan %0d): %s", $time, port,
               block_count[port], beat_index[port], current[port].ts, current[port].chan, what);
      $display("    expected %032h", exp);
      $display("    seen     %032h", seen);
      mismatches_printed++;
    end
  endfunction

  // One handshaked egress beat.
  function automatic void beat(int port, bit [127:0] data, bit last);
    bit [127:0] exp;
    int nbeats;
    if (!in_block[port]) begin
      if (loss_allowed) take_lossy(port, data);
      if (expected[port].size() == 0) begin
        unexpected[port]++;
        if (mismatches_printed < 20) begin
          $display("%0t MISMATCH port %0d block %0d: no block expected, header %032h", $time,
                   port, block_count[port], data);
          mismatches_printed++;
        end
        in_block[port] = 1'b1;
        block_bad[port] = 1'b1;
        current[port].cfg.sources = 0;
        beat_index[port] = 0;
        if (last) begin
          in_block[port] = 1'b0;
          blocks_bad[port]++;
          block_count[port]++;
        end
        return;
      end
      current[port] = expected[port].pop_front();
      in_block[port] = 1'b1;
      block_bad[port] = 1'b0;
      beat_index[port] = 0;
      take_candidates(port);
      header_flag[flag_key(port, current[port].ts, current[port].chan)] = int'(data[100]);
      header_mask[flag_key(port, current[port].ts, current[port].chan)] = int'(data[95:80]);
      flags_seen[port] += data[100] ? 1 : 0;
      rq_blocks_seen[port] += data[101] ? 1 : 0;
    end

    if (current[port].cfg.sources != 0) begin
      nbeats = block_beats(current[port].cfg);
      if (beat_index[port] < nbeats) begin
        bit any;
        any = 1'b0;
        for (int k = 0; k < candidate[port].size(); k++) begin
          if (candidate_alive[port][k]) begin
            if (block_beat(candidate[port][k], beat_index[port]) === data) any = 1'b1;
            else candidate_alive[port][k] = 1'b0;
          end
        end
        if (!any) begin
          exp = block_beat(candidate[port][0], beat_index[port]);
          if (!block_bad[port]) mismatch(port, beat_index[port] == 0 ? "header" : "data", exp, data);
          block_bad[port] = 1'b1;
        end
      end else if (!block_bad[port]) begin
        mismatch(port, "beat past the end of the block", '0, data);
        block_bad[port] = 1'b1;
      end
      if (last != (beat_index[port] == nbeats - 1) && !block_bad[port]) begin
        mismatch(port, last ? "tlast early" : "tlast missing", '0, data);
        block_bad[port] = 1'b1;
      end
      if (use_alt) alt_beat(port, data);
    end

    beat_index[port]++;
    if (last) begin
      if (current[port].cfg.sources != 0) count_candidates(port);
      if (block_bad[port]) blocks_bad[port]++;
      else blocks_ok[port]++;
      block_count[port]++;
      in_block[port] = 1'b0;
    end
  endfunction

  function automatic void alt_beat(int port, bit [127:0] data);
    int b;
    b = block_count[port];
    if (b >= alt_blocks || beat_index[port] >= alt_beats) return;
    alt_checked++;
    if (!alt_data.exists((port * alt_blocks + b) * alt_beats + beat_index[port]) ||
        alt_data[(port * alt_blocks + b) * alt_beats + beat_index[port]] !== data) begin
      if (alt_bad < 5)
        $display("%0t NUMPY MISMATCH port %0d block %0d beat %0d: expected %032h seen %032h",
                 $time, port, b, beat_index[port],
                 alt_data[(port * alt_blocks + b) * alt_beats + beat_index[port]], data);
      alt_bad++;
    end
  endfunction

  function automatic int pending(int ports);
    int n;
    n = 0;
    for (int p = 0; p < ports; p++) n += expected[p].size() + (in_block[p] ? 1 : 0);
    return n;
  endfunction

  // End of test: every block checked and every predicted block seen.
  function automatic void final_check(int ports, bit require_blocks);
    int ok, bad, missing, extra;
    ok = 0;
    bad = 0;
    missing = 0;
    extra = 0;
    for (int p = 0; p < ports; p++) begin
      ok += blocks_ok[p];
      bad += blocks_bad[p];
      extra += unexpected[p];
      if (loss_allowed) begin
        skipped_blocks[p] += expected[p].size();
        expected[p].delete();
      end else if (!lenient) begin
        missing += expected[p].size();
        if (expected[p].size() != 0)
          $display("port %0d: %0d predicted blocks never arrived, first ts %0h chan %0d", p,
                   expected[p].size(), expected[p][0].ts, expected[p][0].chan);
      end
    end
    $display("scoreboard: %0d blocks matched, %0d mismatched, %0d unexpected, %0d missing", ok,
             bad, extra, missing);
    if (require_blocks) check(ok > 0, "scoreboard saw at least one block");
    check(bad == 0, $sformatf("%0d blocks mismatched", bad));
    check(extra == 0, $sformatf("%0d unexpected blocks", extra));
    check(missing == 0, $sformatf("%0d predicted blocks missing", missing));
    check(release_missing == 0,
          $sformatf("%0d checked blocks without a release at their tile", release_missing));
    if (use_alt) begin
      $display("numpy: %0d beats compared, %0d mismatched", alt_checked, alt_bad);
      check(alt_checked == ports * alt_blocks * alt_beats,
            $sformatf("numpy reference compared %0d of %0d beats", alt_checked,
                      ports * alt_blocks * alt_beats));
      check(alt_bad == 0, $sformatf("%0d beats differ from the numpy blocks", alt_bad));
    end
  endfunction

  // BEAMFORMER PORT
  // Blocks leave in round order, at most one per round, so the port is checked against the
  // model's list in order. A block missing from the port must be one whose round the
  // beamformer ejector dropped at its start (bf_drop at rnd_start), and the bench records those
  // rounds in bf_round_dropped. With bf_mask_exact clear, a block may carry a subset of its
  // round's sources, because a copy can miss its block's release.
  bit        bf_in_block;
  block_t    bf_current;
  int        bf_beat_index;
  bit        bf_block_bad;
  bit        bf_mask_exact;
  bit        bf_drop_watch;           // bf_drop observed, so a drop can excuse a missing block
  bit        bf_round_dropped[bit [79:0]];  // key {ts, group}
  bit        bf_round_slotted[bit [79:0]];
  int        bf_blocks_seen;          // handshakes of a beat with tlast
  int        bf_blocks_ok;
  int        bf_blocks_bad;
  int        bf_unexpected;
  int        bf_skipped;              // predicted blocks that never came, each of a dropped round
  int        bf_lost;                 // predicted blocks that never came without a drop
  int        bf_masked_seen;          // clear mask bits below S over the blocks seen
  int        bf_partial;              // blocks seen with a mask short of the prediction
  int        bf_printed;
  bit        bf_checked;              // bf_final_check has run since the last clear

  function automatic void bf_clear();
    bf_in_block = 1'b0;
    bf_beat_index = 0;
    bf_block_bad = 1'b0;
    bf_mask_exact = 1'b1;
    bf_round_dropped.delete();
    bf_round_slotted.delete();
    bf_blocks_seen = 0;
    bf_blocks_ok = 0;
    bf_blocks_bad = 0;
    bf_unexpected = 0;
    bf_skipped = 0;
    bf_lost = 0;
    bf_masked_seen = 0;
    bf_partial = 0;
    bf_printed = 0;
    bf_checked = 1'b0;
  endfunction

  // A reset in traffic cuts the block in progress short, without tlast.
  function automatic void bf_abandon();
    bf_in_block = 1'b0;
    bf_beat_index = 0;
    bf_block_bad = 1'b0;
    bf_round_dropped.delete();
    bf_round_slotted.delete();
  endfunction

  function automatic void bf_round_decided(longint unsigned ts, int group, bit slot);
    if (slot) bf_round_slotted[{ts, 16'(group)}] = 1'b1;
    else bf_round_dropped[{ts, 16'(group)}] = 1'b1;
  endfunction

  function automatic void bf_note(string what, bit [127:0] exp, bit [127:0] seen);
    if (bf_printed < 20) begin
      $display("%0t MISMATCH beamformer block %0d beat %0d (ts %0h chan %0d): %s", $time,
               bf_blocks_seen, bf_beat_index, bf_current.ts, bf_current.chan, what);
      $display("    expected %032h", exp);
      $display("    seen     %032h", seen);
      bf_printed++;
    end
  endfunction

  // A predicted block that did not reach the port: excused only by a drop of its round.
  function automatic void bf_missing(block_t b);
    bit [79:0] k;
    k = {b.ts, 16'(b.chan / 16)};
    if (bf_drop_watch && bf_round_dropped.exists(k)) begin
      bf_skipped++;
    end else begin
      bf_lost++;
      if (bf_printed < 20) begin
        $display("%0t beamformer block ts %0h chan %0d never arrived and its round was not dropped",
                 $time, b.ts, b.chan);
        bf_printed++;
      end
    end
  endfunction

  function automatic void bf_beat(bit [127:0] data, bit last);
    bit [127:0] exp;
    bit [15:0] seen;
    bit [15:0] valid;
    if (!bf_in_block) begin
      while (bf_expected.size() != 0 && !header_names(bf_expected[0], data))
        bf_missing(bf_expected.pop_front());
      bf_in_block = 1'b1;
      bf_beat_index = 0;
      bf_block_bad = 1'b0;
      if (bf_expected.size() == 0) begin
        bf_unexpected++;
        bf_block_bad = 1'b1;
        bf_current.cfg.sources = 0;
        if (bf_printed < 20) begin
          $display("%0t MISMATCH beamformer port: no block expected, header %032h", $time, data);
          bf_printed++;
        end
      end else begin
        bf_current = bf_expected.pop_front();
        valid = 16'((32'h1 << bf_current.cfg.sources) - 1);
        seen = data[95:80];
        if (bf_drop_watch && bf_round_dropped.exists({bf_current.ts, 16'(bf_current.chan / 16)}))
          bf_note("block of a round that bf_drop marked dropped", '0, data);
        if (!bf_mask_exact && (seen & ~bf_current.mask) == 0) begin
          if (seen != bf_current.mask) bf_partial++;
          bf_current.mask = seen;
        end
        bf_masked_seen += bf_current.cfg.sources - $countones(seen & valid);
      end
    end

    if (bf_current.cfg.sources != 0) begin
      if (bf_beat_index < block_beats(bf_current.cfg)) begin
        exp = block_beat(bf_current, bf_beat_index);
        if (exp !== data && !bf_block_bad) begin
          bf_note(bf_beat_index == 0 ? "header" : "data", exp, data);
          bf_block_bad = 1'b1;
        end
      end else if (!bf_block_bad) begin
        bf_note("beat past the end of the block", '0, data);
        bf_block_bad = 1'b1;
      end
      if (last != (bf_beat_index == block_beats(bf_current.cfg) - 1) && !bf_block_bad) begin
        bf_note(last ? "tlast early" : "tlast missing", '0, data);
        bf_block_bad = 1'b1;
      end
    end

    bf_beat_index++;
    if (last) begin
      bf_blocks_seen++;
      if (bf_block_bad) bf_blocks_bad++;
      else bf_blocks_ok++;
      bf_in_block = 1'b0;
    end
  endfunction

  // End of a test: the blocks still predicted are missing, excused only by a drop.
  function automatic void bf_final_check(bit require_blocks);
    bf_checked = 1'b1;
    while (bf_expected.size() != 0) bf_missing(bf_expected.pop_front());
    $display("beamformer scoreboard: %0d blocks matched, %0d mismatched, %0d unexpected, %0d dropped at their round start, %0d lost without a drop, %0d with a partial mask",
             bf_blocks_ok, bf_blocks_bad, bf_unexpected, bf_skipped, bf_lost, bf_partial);
    if (require_blocks) check(bf_blocks_ok > 0, "beamformer scoreboard saw at least one block");
    check(bf_blocks_bad == 0, $sformatf("%0d beamformer blocks mismatched", bf_blocks_bad));
    check(bf_unexpected == 0, $sformatf("%0d unexpected beamformer blocks", bf_unexpected));
    check(bf_lost == 0, $sformatf("%0d beamformer blocks lost without a drop", bf_lost));
    check(!bf_in_block, "beamformer block still open at the end");
  endfunction

endpackage
