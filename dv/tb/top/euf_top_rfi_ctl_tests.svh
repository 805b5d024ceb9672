  // RFI CONFIGURATION AND CHANNEL TABLE
  localparam int RfiEntries = 16384 / P;  // channel table entries per tile
  localparam int RfiThr88 = 10923;  // mean power per source of random 8+8 spectra, in units of 64
  localparam int RfiThr44 = 86;  // the same at 4+4
  localparam int RfiHeaderDelay = 6;  // release to header valid, sequencer empty, 8+8
  localparam int RfiStartFlits = 6;  // flits a 4+4 header waits for, at most
  localparam int RfiTailToRelease = 5;  // earliest release after the completing tail
  localparam int EnRfi = 5;  // units of the power monitor's enable table
  localparam int EnRq = 6;

  function automatic euf_ref_model::cfg_t ctl_cfg(bit fmt, int scode, int ecode, bit rq,
                                                  bit detect, bit zero,
                                                  longint unsigned start_ts = StartTs);
    euf_ref_model::cfg_t c;
    c = make_cfg(fmt, scode, ecode, Channels, start_ts);
    c.rq = rq;
    c.detect = detect;
    c.zero = zero;
    return c;
  endfunction

  function automatic bit [31:0] ctl_ctrl(bit run, euf_ref_model::cfg_t c);
    bit [31:0] w;
    w = u_apb.ctrl_word(run, c.fmt, euf_ref_model::scode(c), euf_ref_model::ecode(c), c.channels);
    w[`EUF_CTRL_RQ_BIT] = c.rq;
    w[`EUF_CTRL_DETECT_BIT] = c.detect;
    w[`EUF_CTRL_ZERO_BIT] = c.zero;
    return w;
  endfunction

  function automatic bit [CfgW-1:0] ctl_cfg_word(euf_ref_model::cfg_t c, int drain, int lto);
    bit [CfgW-1:0] w;
    w = cfg_word(c, drain, lto);
    w[`EUF_CFG_RQ_BIT] = c.rq;
    w[`EUF_CFG_DETECT_BIT] = c.detect;
    w[`EUF_CFG_ZERO_BIT] = c.zero;
    return w;
  endfunction

  function automatic string ctl_name(euf_ref_model::cfg_t c);
    return $sformatf("%s, rq %0d, detect %0d, zero %0d", cfg_name(c), c.rq, c.detect, c.zero);
  endfunction

  task automatic ctl_configure(euf_ref_model::cfg_t c, int drain, int lto);
    u_apb.write_ok(`EUF_RA_CTRL, ctl_ctrl(1'b1, c));
    u_apb.write_ok(`EUF_RA_STS_LO, c.start_ts[31:0]);
    u_apb.write_ok(`EUF_RA_STS_HI, c.start_ts[63:32]);
    u_apb.write_ok(`EUF_RA_DRAIN, 32'(drain));
    u_apb.write_ok(`EUF_RA_LTO, 32'(lto));
  endtask

  task automatic ctl_start_run(euf_ref_model::cfg_t c, int drain = 96, int lto = 65535);
    bit [31:0] status;
    u_apb.read_expect(`EUF_RA_ID, `EUF_ID_VALUE, "ID");
    ctl_configure(c, drain, lto);
    u_apb.commit(1'b1, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, ctl_ctrl(1'b1, c), "ACTIVE after commit");
  endtask

  // Commit under traffic, START_TS ahead of the pointer.
  task automatic ctl_commit(euf_ref_model::cfg_t c, longint max_cycles);
    bit [31:0] status;
    ctl_configure(c, 96, 65535);
    u_apb.request_commit();
    await_commit(1'b1, max_cycles, status);
    u_apb.read_expect(`EUF_RA_ACTIVE, ctl_ctrl(1'b1, c), "ACTIVE after the change");
    $display("%0t commit applied: %s", $time, ctl_name(c));
  endtask

  // Setup and PREADY cycles of the last APB transfer, labelled like every monitor here: by the
  // cycle count at the edge that samples them.
  longint ctl_setup_cycle = -1;
  longint ctl_done_cycle = -1;

  always @(posedge clk) begin : ctl_apb_monitor
    if (apb_psel === 1'b1 && apb_penable !== 1'b1) ctl_setup_cycle <= cycle;
    if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) ctl_done_cycle <= cycle;
  end

  // Bench copy of the tables and of every tile's RFI_INDEX since the last reset, and the writes
  // in order with their cycles, which ctl_replay gives the model again after a prediction.
  typedef struct {
    int        tile;
    int        index;
    bit [31:0] value;
    longint    setup;
    longint    done;
  } ctl_log_t;

  bit [31:0] ctl_shadow[int];
  int        ctl_index[P];
  int        ctl_table_writes = 0;
  ctl_log_t  ctl_log[$];

  function automatic int ctl_key(int tile, int index);
    return tile * 4096 + index;
  endfunction

  function automatic void ctl_forget();
    ctl_shadow.delete();
    ctl_log.delete();
    for (int t = 0; t < P; t++) ctl_index[t] = 0;
    euf_ref_model::rfi_reset();
  endfunction

  function automatic void ctl_record(int tile, int index, bit [31:0] value, longint setup,
                                     longint done);
    ctl_log_t w;
    w.tile = tile;
    w.index = index;
    w.value = value;
    w.setup = setup;
    w.done = done;
    ctl_log.push_back(w);
    euf_ref_model::rfi_write(tile, index, value, setup, done);
  endfunction

  // The model forgets its table when it predicts.
  function automatic void ctl_replay();
    foreach (ctl_log[i])
      euf_ref_model::rfi_write(ctl_log[i].tile, ctl_log[i].index, ctl_log[i].value,
                               ctl_log[i].setup, ctl_log[i].done);
  endfunction

  function automatic bit [31:0] ctl_expected(int tile, int index);
    return ctl_shadow.exists(ctl_key(tile, index)) ? ctl_shadow[ctl_key(tile, index)] :
        `EUF_RT_DEFAULT;
  endfunction

  function automatic bit [31:0] ctl_word(bit forced, int thr, int gain);
    bit [31:0] v;
    v = '0;
    v[`EUF_RT_FORCE_BIT] = forced;
    v[`EUF_RT_THR_LSB+:`EUF_RT_THR_W] = thr[`EUF_RT_THR_W-1:0];
    v[`EUF_RT_GAIN_LSB+:`EUF_RT_GAIN_W] = gain[`EUF_RT_GAIN_W-1:0];
    return v;
  endfunction

  task automatic ctl_set_index(int tile, int index);
    u_apb.write_tile(tile, `EUF_TA_RFI_INDEX, 32'(index));
    ctl_index[tile] = index % RfiEntries;
  endtask

  // Every table write is reported to the model with its setup and PREADY cycles.
  task automatic ctl_write_next(int tile, bit [31:0] value);
    bit err;
    bit [31:0] unused;
    u_apb.transfer(1'b1, u_apb.tile_addr(tile, `EUF_TA_RFI_ENTRY), value, 4'hF, unused, err);
    check(!err, $sformatf("tile %0d RFI_ENTRY write of entry %0d refused", tile, ctl_index[tile]));
    if (err) return;
    ctl_record(tile, ctl_index[tile], value, ctl_setup_cycle, ctl_done_cycle);
    ctl_shadow[ctl_key(tile, ctl_index[tile])] = value;
    ctl_index[tile] = (ctl_index[tile] + 1) % RfiEntries;
    ctl_table_writes++;
  endtask

  task automatic ctl_read_next(int tile, string what);
    bit [31:0] value;
    u_apb.read_tile(tile, `EUF_TA_RFI_ENTRY, value);
    check(value == ctl_expected(tile, ctl_index[tile]),
          $sformatf("%s: tile %0d entry %0d reads 0x%08h, expected 0x%08h", what, tile,
                    ctl_index[tile], value, ctl_expected(tile, ctl_index[tile])));
    ctl_index[tile] = (ctl_index[tile] + 1) % RfiEntries;
  endtask

  task automatic ctl_expect_index(int tile, string what);
    u_apb.read_expect(u_apb.tile_addr(tile, `EUF_TA_RFI_INDEX), 32'(ctl_index[tile]),
                      $sformatf("%s: tile %0d RFI_INDEX", what, tile));
  endtask

  // TABLE CONTENTS FROM A NAMED SEED
  longint unsigned ctl_state;

  function automatic int ctl_draw(int range);
    ctl_state = euf_tb_pkg::mix64(ctl_state);
    return int'(ctl_state % longint'(range));
  endfunction

  // Forced, thresholded near the mean power of either format, and gains that keep, halve or
  // clip the 8+8 range.
  function automatic bit [31:0] ctl_draw_entry();
    int thr;
    int gain;
    case (ctl_draw(5))
      0: thr = 0;
      1, 2: thr = RfiThr88 - 300 + ctl_draw(600);
      3: thr = RfiThr44 - 4 + ctl_draw(8);
      default: thr = ctl_draw(32768);
    endcase
    case (ctl_draw(6))
      0: gain = 16'h1000;
      1: gain = 16'h00E0;
      2: gain = 16'h0100;
      3: gain = 16'h0000;
      default: gain = ctl_draw(65536);
    endcase
    return ctl_word(ctl_draw(6) == 0, thr, gain);
  endfunction

  // Entries first to first + count - 1 at every tile. Tiles e and e + P/2 get the same value, as
  // software does for a channel that either can emit. The first two entries are forced at every
  // tile, so every egress tile flags a block in every frame. The model forgets its table when it
  // predicts, so a test fills the table after its prediction.
  task automatic ctl_fill(string seed_name, int first, int count);
    bit [31:0] values[P/2][$];
    ctl_state = seed_of_name(seed_name);
    for (int e = 0; e < P / 2; e++) begin
      for (int k = 0; k < count; k++) begin
        bit [31:0] v;
        v = ctl_draw_entry();
        if (k < 2) v[`EUF_RT_FORCE_BIT] = 1'b1;
        values[e].push_back(v);
      end
    end
    for (int t = 0; t < P; t++) begin
      ctl_set_index(t, first);
      for (int k = 0; k < count; k++) ctl_write_next(t, values[t%(P/2)][k]);
    end
  endtask

  // EGRESS HEADERS
  // Flagged, requantized and zeroed blocks per egress port, from the header and data beats.
  bit     ctl_in_block[P];
  bit     ctl_block_flag[P];
  bit     ctl_block_zero[P];
  longint ctl_headers[P];
  longint ctl_flagged[P];
  longint ctl_requant[P];
  longint ctl_zeroed[P];

  function automatic void ctl_egress_clear();
    for (int p = 0; p < P; p++) begin
      ctl_in_block[p] = 1'b0;
      ctl_headers[p] = 0;
      ctl_flagged[p] = 0;
      ctl_requant[p] = 0;
      ctl_zeroed[p] = 0;
    end
  endfunction

  always @(posedge clk) begin : ctl_egress_monitor
    if (rst_n !== 1'b1) begin
      for (int p = 0; p < P; p++) ctl_in_block[p] = 1'b0;
    end else begin
      for (int p = 0; p < P; p++) begin
        if (m_axis_tvalid[p] === 1'b1 && m_axis_tready[p] === 1'b1) begin
          if (!ctl_in_block[p]) begin
            ctl_headers[p]++;
            ctl_block_flag[p] = m_axis_tdata[p*128+`EUF_EH_FLAG_BIT];
            ctl_block_zero[p] = 1'b1;
            if (ctl_block_flag[p]) ctl_flagged[p]++;
            if (m_axis_tdata[p*128+`EUF_EH_RQ_BIT]) ctl_requant[p]++;
          end else if (m_axis_tdata[p*128+:128] != '0) begin
            ctl_block_zero[p] = 1'b0;
          end
          if (m_axis_tlast[p] === 1'b1) begin
            if (ctl_in_block[p] && ctl_block_flag[p] && ctl_block_zero[p]) ctl_zeroed[p]++;
            ctl_in_block[p] = 1'b0;
          end else begin
            ctl_in_block[p] = 1'b1;
          end
        end
      end
    end
  end

  // COUNTERS
  // DETECTED, FORCED and SATURATED against the model. Each tile flags only the blocks of its own
  // port, so DETECTED + FORCED must also equal the flagged headers seen there.
  task automatic ctl_check_counters(bit require_flags, bit require_saturation);
    bit [31:0] detected, forced, saturated;
    longint total_detected, total_forced, total_saturated;
    total_detected = 0;
    total_forced = 0;
    total_saturated = 0;
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_DETECTED, detected);
      u_apb.read_tile(t, `EUF_TA_FORCED, forced);
      u_apb.read_tile(t, `EUF_TA_SATURATED, saturated);
      check(detected == euf_ref_model::exp_detected[t],
            $sformatf("tile %0d DETECTED %0d, model %0d", t, detected,
                      euf_ref_model::exp_detected[t]));
      check(forced == euf_ref_model::exp_forced[t],
            $sformatf("tile %0d FORCED %0d, model %0d", t, forced, euf_ref_model::exp_forced[t]));
      check(saturated == euf_ref_model::exp_saturated[t],
            $sformatf("tile %0d SATURATED %0d, model %0d", t, saturated,
                      euf_ref_model::exp_saturated[t]));
      check(longint'(detected) + longint'(forced) == ctl_flagged[t],
            $sformatf("tile %0d DETECTED %0d + FORCED %0d, %0d flagged headers at its port", t,
                      detected, forced, ctl_flagged[t]));
      total_detected += detected;
      total_forced += forced;
      total_saturated += saturated;
    end
    $display("rfi: %0d headers, %0d flagged (%0d detected, %0d forced), %0d requantized, %0d zeroed, %0d components clipped",
             ctl_headers.sum(), ctl_flagged.sum(), total_detected, total_forced,
             ctl_requant.sum(), ctl_zeroed.sum(), total_saturated);
    if (require_flags) begin
      check(total_detected > 0, "no block detected");
      check(total_forced > 0, "no block flagged by force alone");
    end
    if (require_saturation) check(total_saturated > 0, "no component clipped");
  endtask

  // The longest tile-window access of the test against the bound of the specification.
  task automatic ctl_check_access_bound();
    $display("tile-window accesses: longest %0d cycles from setup to PREADY, bound %0d",
             u_apb.max_tile_cycles, TileAccessBound);
    check(u_apb.max_tile_cycles <= TileAccessBound,
          $sformatf("a tile-window access took %0d cycles, bound %0d", u_apb.max_tile_cycles,
                    TileAccessBound));
  endtask

  // RELEASES AND TAILS AT THE EGRESS TILES
`ifndef EUF_TB_IDEAL
  logic [P-1:0] ctl_rel_valid;
  logic [P-1:0] ctl_rel_ready;
  logic [P-1:0] ctl_rnd_start;
  logic [`EUF_RND_W-1:0] ctl_rnd_num[P];
  logic [`EUF_TS_W-1:0] ctl_rnd_ts[P];
  logic [`EUF_GROUP_W-1:0] ctl_rnd_group[P];
  logic [`EUF_TS_W-1:0] ctl_rel_ts[P];
  logic [`EUF_CHAN_W-1:0] ctl_rel_chan[P];

  for (genvar t = 0; t < P; t++) begin : gen_rfi_obs
    assign ctl_rel_valid[t] = u_dut.gen_tile[t].u_tile.rel_valid;
    assign ctl_rel_ready[t] = u_dut.gen_tile[t].u_tile.rel_ready;
    assign ctl_rnd_start[t] = u_dut.gen_tile[t].u_tile.rnd_start;
    assign ctl_rnd_num[t] = u_dut.gen_tile[t].u_tile.rnd_num;
    assign ctl_rnd_ts[t] = u_dut.gen_tile[t].u_tile.rnd_ts;
    assign ctl_rnd_group[t] = u_dut.gen_tile[t].u_tile.rnd_group;
    assign ctl_rel_ts[t] = u_dut.gen_tile[t].u_tile.rel_ts;
    assign ctl_rel_chan[t] = u_dut.gen_tile[t].u_tile.rel_chan;
  end
`endif

  // Release cycles per tile in order, with their table entry
  bit     ctl_watch = 1'b0;
  longint ctl_rel_cycle[P][$];
  int     ctl_rel_entry[P][$];

  // Release to header: blocks released and not yet ended at each port, and per release whether
  // the sequencer was empty and the X-engine ready.
  longint ctl_pending_rel[P][$];
  bit     ctl_pending_empty[P][$];
  int     ctl_outstanding[P];
  bit     ctl_lat_in_block[P];
  int     ctl_hdr_hist[int];  // latency of releases into an empty sequencer
  int     ctl_hdr_busy_min = 1 << 30;  // shortest latency of the other releases
  int     ctl_hdr_busy_count = 0;

  // Completing tail to release: tails per (round, channel offset) at each tile and the cycle
  // of the last one, and the round of each (ts, group) at each tile.
  int     ctl_tails[P][bit [11:0]];
  longint ctl_last_tail[P][bit [11:0]];
  int     ctl_round_of[P][bit [79:0]];
  int     ctl_tail_hist[int];
  int     ctl_tail_sources = 0;  // cells that complete a block
  int     ctl_tail_unmatched = 0;

  function automatic void ctl_latency_clear();
    ctl_hdr_hist.delete();
    ctl_tail_hist.delete();
    ctl_hdr_busy_min = 1 << 30;
    ctl_hdr_busy_count = 0;
    ctl_tail_unmatched = 0;
    for (int t = 0; t < P; t++) begin
      ctl_rel_cycle[t].delete();
      ctl_rel_entry[t].delete();
      ctl_pending_rel[t].delete();
      ctl_pending_empty[t].delete();
      ctl_outstanding[t] = 0;
      ctl_lat_in_block[t] = 1'b0;
      ctl_tails[t].delete();
      ctl_last_tail[t].delete();
      ctl_round_of[t].delete();
    end
  endfunction

`ifndef EUF_TB_IDEAL
  always @(posedge clk) begin : ctl_release_monitor
    if (rst_n !== 1'b1 || !ctl_watch) begin
      for (int t = 0; t < P; t++) begin
        ctl_pending_rel[t].delete();
        ctl_pending_empty[t].delete();
        ctl_outstanding[t] = 0;
        ctl_lat_in_block[t] = 1'b0;
      end
    end else begin
      for (int t = 0; t < P; t++) begin
        bit empty;
        // Header and end of block at port t. A block that ends in this cycle still holds the
        // sequencer in it, so emptiness is taken before the end is counted.
        empty = (ctl_outstanding[t] == 0) && (m_axis_tvalid[t] !== 1'b1);
        if (m_axis_tvalid[t] === 1'b1 && !ctl_lat_in_block[t]) begin
          if (ctl_pending_rel[t].size() == 0) begin
            note_fail($sformatf("port %0d header without a release", t));
          end else begin
            int latency;
            bit was_empty;
            latency = int'(cycle - ctl_pending_rel[t].pop_front());
            was_empty = ctl_pending_empty[t].pop_front();
            if (was_empty)
              ctl_hdr_hist[latency] = ctl_hdr_hist.exists(latency) ? ctl_hdr_hist[latency] + 1 : 1;
            else begin
              ctl_hdr_busy_count++;
              if (latency < ctl_hdr_busy_min) ctl_hdr_busy_min = latency;
            end
          end
          ctl_lat_in_block[t] = 1'b1;
        end
        if (m_axis_tvalid[t] === 1'b1 && m_axis_tready[t] === 1'b1 && m_axis_tlast[t] === 1'b1) begin
          ctl_lat_in_block[t] = 1'b0;
          ctl_outstanding[t]--;
        end

        // Rounds and tails
        if (ctl_rnd_start[t] === 1'b1)
          ctl_round_of[t][{ctl_rnd_ts[t], 16'(ctl_rnd_group[t])}] = int'(ctl_rnd_num[t][7:0]);
        if (obs_ejc_tail[t] === 1'b1) begin
          bit [11:0] k;
          k = {obs_ejc_tag[t*16+8+:8], obs_ejc_tag[t*16+:4]};
          ctl_tails[t][k] = ctl_tails[t].exists(k) ? ctl_tails[t][k] + 1 : 1;
          ctl_last_tail[t][k] = cycle;
        end

        // Release
        if (ctl_rel_valid[t] === 1'b1 && ctl_rel_ready[t] === 1'b1) begin
          bit [79:0] rk;
          bit [11:0] k;
          ctl_rel_cycle[t].push_back(cycle);
          ctl_rel_entry[t].push_back(int'(ctl_rel_chan[t]) / (P / 2));
          ctl_pending_rel[t].push_back(cycle);
          ctl_pending_empty[t].push_back(empty);
          ctl_outstanding[t]++;
          rk = {ctl_rel_ts[t], 16'(int'(ctl_rel_chan[t]) / 16)};
          if (ctl_round_of[t].exists(rk)) begin
            k = {8'(ctl_round_of[t][rk]), 4'(int'(ctl_rel_chan[t]) % 16)};
            if (ctl_tails[t].exists(k) && ctl_tails[t][k] == ctl_tail_sources) begin
              int d;
              d = int'(cycle - ctl_last_tail[t][k]);
              ctl_tail_hist[d] = ctl_tail_hist.exists(d) ? ctl_tail_hist[d] + 1 : 1;
            end else begin
              ctl_tail_unmatched++;
            end
            if (ctl_tails[t].exists(k)) begin
              ctl_tails[t].delete(k);
              ctl_last_tail[t].delete(k);
            end
          end else begin
            ctl_tail_unmatched++;
          end
        end
      end
    end
  end
`endif

  // TARGETS WITH THE RFI UNITS ON

  // Target 1 at 4x4 with the RFI bits given: every port at 51.2 Gb/s into the fabric for 50,000
  // cycles after warm-up, tready never low, every block delivered and checked. A requantized
  // block is 1 + 4S beats, so the egress rate expected is scaled by the block length.
  task automatic test_rfi_target1(bit fmt, bit rq, bit detect, bit zero);
    localparam int Warmup = 5000;
    localparam int Window = 50000;
    int frames;
    int block_len;
    real in_rate, out_rate, out_expected, in_min, out_min;
    if (P != 16) $fatal(1, "test %s needs the 4x4 array", test_name);
    frames = (Warmup + Window) / 8704 + 2;
    cfg = ctl_cfg(fmt, 0, 0, rq, detect, zero);
    $display("rfi target 1: %s", ctl_name(cfg));
    watchdog_limit = longint'(frames + 3) * 8704 + 60000;
    reset_dut();
    ctl_forget();
    ctl_start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    ctl_fill({test_name, "_table"}, 0, 32);
    ctl_egress_clear();
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    repeat (Warmup) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      ingress_beats[p] = 0;
      egress_beats[p] = 0;
    end
    window_cycles = 0;
    measure_window = 1'b1;
    while (window_cycles < Window) @(posedge clk);
    measure_window = 1'b0;
    block_len = cfg.rq ? 1 + 4 * cfg.sources : 1 + 8 * cfg.sources;
    out_expected = 128.0 * real'(block_len * (16 / cfg.egress)) / 136.0 /
                   (real'(ClkPeriodPs) / 1000.0);
    in_min = 1.0e9;
    out_min = 1.0e9;
    for (int p = 0; p < P; p++) begin
      in_rate = gbps(ingress_beats[p], window_cycles);
      out_rate = gbps(egress_beats[p], window_cycles);
      if (in_rate < in_min) in_min = in_rate;
      if (out_rate < out_min) out_min = out_rate;
      $display("  port %2d: ingress %6.2f Gb/s, egress %6.2f Gb/s", p, in_rate, out_rate);
      check(in_rate > 51.1, $sformatf("port %0d ingress %0.2f Gb/s below 51.2", p, in_rate));
      check(out_rate > 0.99 * out_expected,
            $sformatf("port %0d egress %0.2f Gb/s, expected %0.2f", p, out_rate, out_expected));
    end
    $display("rfi target 1: %0d cycles after %0d of warm-up, ingress tready low in %0d cycles, slowest port in %0.2f Gb/s, out %0.2f Gb/s (%0.2f expected for blocks of %0d beats)",
             window_cycles, Warmup, u_mon.ready_low_cycles, in_min, out_min, out_expected,
             block_len);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    wait_traffic();
    check_counters(1'b1, 1'b1);
    ctl_check_counters(cfg.detect, cfg.rq);
    if (cfg.rq) check(ctl_requant.sum() == ctl_headers.sum(), "a block left without rq");
    if (cfg.zero) check(ctl_zeroed.sum() == ctl_flagged.sum(), "a flagged block left with data");
    ctl_check_access_bound();
    check_monitors(1'b0);
    $display("rfi target 1: blocks lost %0d, unexpected %0d", euf_scoreboard::pending(P),
             euf_scoreboard::unexpected.sum());
  endtask

  // Target 2 twice on the same skew, first without and then with rq and detect: the cell
  // latency stays within 64 cycles and its maximum is that of the run without.
  task automatic test_rfi_target2();
    localparam int Warmup = 3000;
    int skew[P];
    int max_plain;
    real mean_plain;
    if (P != 16) $fatal(1, "test %s needs the 4x4 array", test_name);
    for (int p = 0; p < P; p++) skew[p] = $urandom % 33;
    max_plain = 0;
    mean_plain = 0.0;
    for (int run = 0; run < 2; run++) begin
      cfg = ctl_cfg(1'b0, 0, 0, run == 1, run == 1, 1'b0);
      $display("rfi target 2, run %0d: %s", run, ctl_name(cfg));
      reset_dut();
      ctl_forget();
      euf_scoreboard::clear();
      ctl_start_run(cfg);
      clear_plan();
      plan_streams(P, StartTs, 3, cfg.fmt, Channels);
      for (int p = 0; p < P; p++) port_start_delay[p] = skew[p];
      predict_from_plan(cfg);
      if (run == 1) ctl_fill("rfi_target2_table", 0, 32);
      ctl_egress_clear();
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
      if (run == 0) begin
        max_plain = u_mon.latency_max;
        mean_plain = real'(u_mon.latency_sum) / real'(u_mon.latency_count);
      end else begin
        ctl_check_counters(1'b1, 1'b1);
        $display("rfi target 2: cell latency max %0d, mean %0.2f cycles with rq and detect; max %0d, mean %0.2f without",
                 u_mon.latency_max,
                 real'(u_mon.latency_sum) / real'(u_mon.latency_count), max_plain, mean_plain);
        check(u_mon.latency_max == max_plain,
              $sformatf("cell latency max %0d with rq and detect, %0d without", u_mon.latency_max,
                        max_plain));
      end
`endif
      euf_scoreboard::final_check(P, 1'b1);
      feng_go = 1'b0;
    end
  endtask

  // Target 3 idle tiles with rq and detect: eight sources and eight egress ports at full load,
  // tiles 8 to 15 idle. The enables of their power detector and requantizer are held to the
  // same 1% as the staging, ejector and sequencer, and those of the working egress tiles must
  // move.
  task automatic test_rfi_target3_idle();
    int frames;
    int units[5];
    string unit_names[5];
    longint worst[5];
    if (P != 16) $fatal(1, "test %s needs the 4x4 array", test_name);
    units = '{EnStg, EnEjc, EnSeq, EnRfi, EnRq};
    unit_names = '{"staging", "ejector", "sequencer", "power detector", "requantizer"};
    frames = (Target3Warmup + Target3Window) / 8704 + 2;
    cfg = ctl_cfg(1'b0, 1, 1, 1'b1, 1'b1, 1'b0);
    watchdog_limit = longint'(frames + 3) * 8704 + 60000;
    use_ref_sched = 1'b0;
    reset_dut();
    ctl_forget();
    write_sched_table(RefSchedS8E8);
    ctl_start_run(cfg);
    check_active_sched(RefSchedS8E8, "active schedule of the 8-source mode");
    clear_plan();
    plan_streams(cfg.sources, StartTs, frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    ctl_fill("rfi_target3_table", 0, 32);
    ctl_egress_clear();
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;
    repeat (Target3Warmup) @(posedge clk);

    u_pmon.clear_window();
    u_pmon.measure = 1'b1;
    while (u_pmon.window_cycles < Target3Window) @(posedge clk);
    u_pmon.measure = 1'b0;

    foreach (worst[u]) worst[u] = 0;
    for (int t = 0; t < P; t++) begin
      if (!idle_tile(cfg, t)) begin
        for (int k = 0; k < 5; k++)
          check(u_pmon.enable_high[units[k]][t] > 0,
                $sformatf("working tile %0d %s enable never high", t, unit_names[k]));
        continue;
      end
      $display("  tile %2d: enables high in %0d / %0d / %0d / %0d / %0d cycles (staging, ejector, sequencer, power detector, requantizer)",
               t, u_pmon.enable_high[units[0]][t], u_pmon.enable_high[units[1]][t],
               u_pmon.enable_high[units[2]][t], u_pmon.enable_high[units[3]][t],
               u_pmon.enable_high[units[4]][t]);
      for (int k = 0; k < 5; k++) begin
        if (u_pmon.enable_high[units[k]][t] > worst[k]) worst[k] = u_pmon.enable_high[units[k]][t];
        check(u_pmon.enable_high[units[k]][t] * 100 <= u_pmon.window_cycles * IdlePercent,
              $sformatf("tile %0d %s enable high in %0d of %0d cycles", t, unit_names[k],
                        u_pmon.enable_high[units[k]][t], u_pmon.window_cycles));
      end
    end
    $display("rfi target 3 idle: tiles 8 to 15 over %0d cycles, worst enable high %0.2f%% staging, %0.2f%% ejector, %0.2f%% sequencer, %0.2f%% power detector, %0.2f%% requantizer; limit %0d%%",
             u_pmon.window_cycles, percent(worst[0], u_pmon.window_cycles),
             percent(worst[1], u_pmon.window_cycles), percent(worst[2], u_pmon.window_cycles),
             percent(worst[3], u_pmon.window_cycles), percent(worst[4], u_pmon.window_cycles),
             IdlePercent);
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    wait_traffic();
    check_counters(1'b1, 1'b1);
    ctl_check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
  endtask

  // EGRESS LATENCY
  // Four sources into every egress port, so that every release finds the sequencer empty, in
  // five runs on the same skew: 8+8 without RFI bits, with rq and detect, and with detect and
  // zero, then 4+4 without RFI bits and with detect and zero. A header released into an empty
  // sequencer is valid exactly 6 cycles after its release at 8+8 and 5 + min(S, 6) cycles at
  // 4+4, and a block that a cell completes is released no earlier than 5 cycles after that
  // cell's tail, with 5 reached.
  task automatic test_rfi_latency();
    localparam int Frames = 2;
    int skew[P];
    int total;
    int at_limit;
    int shortest;
    int header_delay;
    string names[5];
    if (P != 16) $fatal(1, "test %s needs the 4x4 array", test_name);
    names = '{"8+8, no RFI bits", "8+8, rq and detect", "8+8, detect and zero",
              "4+4, no RFI bits", "4+4, detect and zero"};
    for (int p = 0; p < P; p++) skew[p] = $urandom % 33;
    watchdog_limit = 5 * (longint'(Frames + 2) * 8704 + 30000);
    for (int run = 0; run < 5; run++) begin
      case (run)
        0: cfg = ctl_cfg(1'b0, 2, 0, 1'b0, 1'b0, 1'b0);
        1: cfg = ctl_cfg(1'b0, 2, 0, 1'b1, 1'b1, 1'b0);
        2: cfg = ctl_cfg(1'b0, 2, 0, 1'b0, 1'b1, 1'b1);
        3: cfg = ctl_cfg(1'b1, 2, 0, 1'b0, 1'b0, 1'b0);
        default: cfg = ctl_cfg(1'b1, 2, 0, 1'b0, 1'b1, 1'b1);
      endcase
      $display("rfi latency, run %0d: %s", run, ctl_name(cfg));
      reset_dut();
      ctl_forget();
      euf_scoreboard::clear();
      ctl_start_run(cfg);
      clear_plan();
      plan_streams(cfg.sources, StartTs, Frames, cfg.fmt, Channels);
      for (int p = 0; p < P; p++) port_start_delay[p] = skew[p];
      predict_from_plan(cfg);
      if (cfg.detect) ctl_fill({"rfi_latency_table_", names[run]}, 0, 32);
      ctl_egress_clear();
      ctl_latency_clear();
      ctl_tail_sources = cfg.sources;
      ctl_watch = 1'b1;
      feng_go = 1'b1;
      wait_traffic();
      ctl_watch = 1'b0;
      check_counters(1'b1, 1'b1);
      if (cfg.detect) ctl_check_counters(1'b1, cfg.rq);

      header_delay = cfg.fmt ? 5 + ((cfg.sources < RfiStartFlits) ? cfg.sources : RfiStartFlits) :
          RfiHeaderDelay;
      total = 0;
      at_limit = 0;
      foreach (ctl_hdr_hist[d]) begin
        $display("  release to header %0d cycles: %0d blocks (sequencer empty)", d, ctl_hdr_hist[d]);
        total += ctl_hdr_hist[d];
        if (d == header_delay) at_limit += ctl_hdr_hist[d];
      end
      $display("rfi latency (%s): %0d of %0d releases into an empty sequencer had the header %0d cycles later; %0d other releases, shortest %0d",
               names[run], at_limit, total, header_delay, ctl_hdr_busy_count,
               ctl_hdr_busy_count ? ctl_hdr_busy_min : 0);
      check(total >= 100, $sformatf("%s: only %0d releases into an empty sequencer", names[run],
                                    total));
      check(at_limit == total,
            $sformatf("%s: %0d of %0d headers not %0d cycles after their release", names[run],
                      total - at_limit, total, header_delay));
      check(ctl_hdr_busy_count == 0 || ctl_hdr_busy_min >= header_delay,
            $sformatf("%s: a header %0d cycles after its release", names[run], ctl_hdr_busy_min));

      total = 0;
      at_limit = 0;
      shortest = 1 << 30;
      foreach (ctl_tail_hist[d]) begin
        $display("  tail to release %0d cycles: %0d blocks", d, ctl_tail_hist[d]);
        total += ctl_tail_hist[d];
        if (d == RfiTailToRelease) at_limit += ctl_tail_hist[d];
        if (d < shortest) shortest = d;
      end
      $display("rfi latency (%s): %0d blocks completed by a tail, the earliest released %0d cycles after it, %0d at the limit of %0d; %0d releases not matched to their tails",
               names[run], total, shortest, at_limit, RfiTailToRelease, ctl_tail_unmatched);
      check(total >= 100, $sformatf("%s: only %0d blocks matched to their tails", names[run], total));
      check(shortest == RfiTailToRelease,
            $sformatf("%s: earliest release %0d cycles after the completing tail, expected %0d",
                      names[run], shortest, RfiTailToRelease));
      check(ctl_tail_unmatched == 0,
            $sformatf("%s: %0d releases without their round's tails", names[run],
                      ctl_tail_unmatched));
      euf_scoreboard::final_check(P, 1'b1);
      feng_go = 1'b0;
    end
    check_monitors(1'b0);
  endtask

  // COMMITS UNDER TRAFFIC
  // Eight sources, one frame per configuration, each commit written once the one before it has
  // taken effect, so blocks of the old round are in the ejector and the sequencer when the new
  // one starts. Every step changes some of rq, detect and zero, and the walk changes the format
  // and the egress count too. The table holds forced, thresholded and gained entries for
  // channels 0 to 255, written at tiles e and e + 8, which emit the channel at E = 8 and 16.
  task automatic test_rfi_commit_modes();
    euf_ref_model::cfg_t segment[$];
    logic [CfgW-1:0] expected_cfgs[$];
    longint total_cycles;
    bit [31:0] status;
    if (P != 16 && P != 4) $fatal(1, "test %s runs on the 4x4 or the 2x2 array", test_name);
    segment.push_back(ctl_cfg(1'b0, 1, 0, 1'b0, 1'b1, 1'b0));
    segment.push_back(ctl_cfg(1'b0, 1, 1, 1'b1, 1'b1, 1'b1));
    segment.push_back(ctl_cfg(1'b1, 1, 1, 1'b0, 1'b1, 1'b1));
    segment.push_back(ctl_cfg(1'b1, 1, 0, 1'b0, 1'b0, 1'b1));
    segment.push_back(ctl_cfg(1'b0, 1, 0, 1'b1, 1'b0, 1'b0));
    segment.push_back(ctl_cfg(1'b0, 1, 1, 1'b1, 1'b1, 1'b0));
    segment.push_back(ctl_cfg(1'b0, 1, 0, 1'b0, 1'b1, 1'b1));
    for (int i = 1; i < segment.size(); i++)
      segment[i].start_ts = segment[i-1].start_ts + longint'(tsamples(segment[i-1].fmt));
    total_cycles = 0;
    foreach (segment[i]) begin
      $display("rfi walk step %0d: %s", i, ctl_name(segment[i]));
      total_cycles += frame_cycles_of(segment[i].channels);
    end
    watchdog_limit = total_cycles + 80000;
    mode_watch = 1'b1;
    reset_dut();
    ctl_forget();
    shadow_copy = reset_table();
    write_shadow_table(array_mode_table(segment[0]));
    ctl_start_run(segment[0]);
    expected_cfgs.push_back(ctl_cfg_word(segment[0], 96, 65535));
    clear_plan();
    for (int p = 0; p < segment[0].sources; p++)
      foreach (segment[i])
        plan[p].push_back(normal_frame(segment[i].start_ts, segment[i].fmt, segment[i].channels));
    random_skew(32);
    euf_ref_model::clear();
    euf_ref_model::hold_from_plan(P);
    euf_ref_model::predict_sequence(segment);
    $display("model: %0d blocks predicted, %0d groups skipped", euf_ref_model::predicted_blocks,
             euf_ref_model::skipped_groups);
    ctl_fill("rfi_commit_modes_table", 0, 32);
    ctl_egress_clear();
    u_mon.count_ready = 1'b1;
    feng_go = 1'b1;

    for (int i = 1; i < segment.size(); i++) begin
      for (int p = 0; p < segment[0].sources; p++)
        check(feng_frames[p] < i,
              $sformatf("port %0d finished frame %0d before commit %0d was written", p, i - 1, i));
      write_shadow_table(array_mode_table(segment[i]));
      ctl_commit(segment[i], 3 * frame_cycles_of(segment[i-1].channels));
      expected_cfgs.push_back(ctl_cfg_word(segment[i], 96, 65535));
    end

    wait_traffic();
    check(u_mon.ready_low_cycles == 0,
          $sformatf("ingress tready low in %0d cycles", u_mon.ready_low_cycles));
    check_counters(1'b1, 1'b1);
    expect_no_events();
    ctl_check_counters(1'b1, 1'b1);
    check_monitors(1'b0);
    check_activations(expected_cfgs);
  endtask

  // RESETS
  // A table access offered in the first cycle after a reset is served within the tile-window
  // bound and reads the default. After a reset in mid-traffic the entries written before it
  // read the default, and the first blocks released use it: their headers carry no flag.
  int  ctl_reset_flag_errors = 0;
  int  ctl_reset_headers = 0;
  bit  ctl_reset_watch = 1'b0;
  bit  ctl_reset_in_block[P];

  always @(posedge clk) begin : ctl_reset_monitor
    if (rst_n !== 1'b1 || !ctl_reset_watch) begin
      for (int p = 0; p < P; p++) ctl_reset_in_block[p] = 1'b0;
    end else begin
      for (int p = 0; p < P; p++) begin
        if (m_axis_tvalid[p] === 1'b1 && m_axis_tready[p] === 1'b1) begin
          if (!ctl_reset_in_block[p] && int'(m_axis_tdata[p*128+64+:13]) < 16 * 8) begin
            ctl_reset_headers++;
            if (m_axis_tdata[p*128+`EUF_EH_FLAG_BIT] !== 1'b0) begin
              ctl_reset_flag_errors++;
              if (ctl_reset_flag_errors <= 5)
                $display("%0t port %0d channel %0d flagged after the reset", $time, p,
                         m_axis_tdata[p*128+64+:13]);
            end
          end
          ctl_reset_in_block[p] = (m_axis_tlast[p] !== 1'b1);
        end
      end
    end
  end

  // Offers an access in the cycle after rst_n rises, with the F-engines started in the same
  // cycle when go is set.
  task automatic ctl_release_reset(bit go, bit write, int tile, bit [31:0] wdata,
                                   output bit [31:0] rdata, output bit err, output int cycles);
    @(posedge clk);
    rst_n <= 1'b1;
    if (go) feng_go = 1'b1;
    u_apb.transfer(write, u_apb.tile_addr(tile, `EUF_TA_RFI_ENTRY), wdata, 4'hF, rdata, err);
    cycles = u_apb.last_cycles;
  endtask

  task automatic test_rfi_reset();
    bit [31:0] value;
    bit err;
    int cycles;
    longint unsigned restart_ts;
    if (P != 16) $fatal(1, "test %s needs the 4x4 array", test_name);
    cfg = ctl_cfg(1'b0, 0, 0, 1'b1, 1'b1, 1'b1);
    watchdog_limit = 200000;

    // Reset alone, then a read of entry 0 at the farthest tile in the first cycle
    reset_dut();
    ctl_forget();
    for (int t = 0; t < P; t += P - 1) begin
      ctl_set_index(t, 0);
      for (int k = 0; k < 4; k++) ctl_write_next(t, ctl_word(1'b1, 100 + k, 16'h0200 + k));
      ctl_set_index(t, 0);
      for (int k = 0; k < 4; k++) ctl_read_next(t, "written before the reset");
    end
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    ctl_forget();
    ctl_release_reset(1'b0, 1'b0, P - 1, '0, value, err, cycles);
    check(!err && value == `EUF_RT_DEFAULT,
          $sformatf("first access after reset: tile %0d RFI_ENTRY 0x%08h err %0d, expected 0x%08h",
                    P - 1, value, err, `EUF_RT_DEFAULT));
    check(cycles <= TileAccessBound,
          $sformatf("first access after reset took %0d cycles, bound %0d", cycles,
                    TileAccessBound));
    $display("rfi reset: read of entry 0 at tile %0d from the first cycle after reset took %0d cycles",
             P - 1, cycles);
    ctl_index[P-1] = 1;
    ctl_expect_index(P - 1, "after the first read");
    for (int k = 1; k < 4; k++) ctl_read_next(P - 1, "after the reset");
    ctl_set_index(0, 0);
    for (int k = 0; k < 4; k++) ctl_read_next(0, "after the reset");

    // Reset alone, then a write at tile 0 in the first cycle
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    ctl_forget();
    ctl_release_reset(1'b0, 1'b1, 0, 32'h8123_1234, value, err, cycles);
    check(!err, "first write after reset refused");
    check(cycles <= TileAccessBound,
          $sformatf("first write after reset took %0d cycles, bound %0d", cycles, TileAccessBound));
    $display("rfi reset: write of entry 0 at tile 0 from the first cycle after reset took %0d cycles",
             cycles);
    if (!err) ctl_record(0, 0, 32'h8123_1234, ctl_setup_cycle, ctl_done_cycle);
    ctl_shadow[ctl_key(0, 0)] = 32'h8123_1234;
    ctl_index[0] = 1;
    ctl_expect_index(0, "after the first write");
    ctl_set_index(0, 0);
    for (int k = 0; k < 4; k++) ctl_read_next(0, "after the first write");

    // Traffic with forced, gained entries for groups 0 to 7 at every tile
    reset_dut();
    ctl_forget();
    ctl_start_run(cfg);
    clear_plan();
    plan_streams(P, StartTs, 2, cfg.fmt, Channels);
    predict_from_plan(cfg);
    for (int t = 0; t < P; t++) begin
      ctl_set_index(t, 0);
      for (int k = 0; k < 16; k++) ctl_write_next(t, ctl_word(1'b1, 0, 16'h0180 + 16 * k + t));
    end
    ctl_egress_clear();
    feng_go = 1'b1;
    repeat (12000) @(posedge clk);
    check(euf_scoreboard::blocks_ok.sum() > 0, "blocks before the reset");
    check(ctl_flagged.sum() > 0, "no flagged block before the reset");

    // Reset with beats, blocks and decisions in flight
    @(negedge clk);
    feng_abort = 1'b1;
    rst_n = 1'b0;
    euf_ref_model::clear();
    euf_scoreboard::abandon();
    ctl_forget();
    repeat (20) @(posedge clk);
    feng_go = 1'b0;
    wait (feng_done === {P{1'b1}});
    feng_abort = 1'b0;

    restart_ts = StartTs + 64'h100;
    clear_plan();
    plan_streams(P, restart_ts - 4, 1, cfg.fmt, Channels);
    plan_streams(P, restart_ts, 2, cfg.fmt, Channels);
    cfg.start_ts = restart_ts;
    euf_ref_model::hold_from_plan(P);
    for (int p = 0; p < P; p++)
      for (int g = 0; g < Channels / 16; g++) euf_ref_model::set_held(p, restart_ts - 4, g, 1'b0);
    euf_ref_model::predict(cfg);

    // First cycle after release: the F-engines start and tile 5 reads its entry 0
    ctl_release_reset(1'b1, 1'b0, 5, '0, value, err, cycles);
    check(!err && value == `EUF_RT_DEFAULT,
          $sformatf("first access after the reset in traffic: RFI_ENTRY 0x%08h err %0d", value,
                    err));
    check(cycles <= TileAccessBound,
          $sformatf("first access after the reset in traffic took %0d cycles", cycles));
    $display("rfi reset: read of entry 0 at tile 5 from the first cycle after the reset in traffic took %0d cycles",
             cycles);
    ctl_index[5] = 1;
    ctl_reset_flag_errors = 0;
    ctl_reset_headers = 0;
    ctl_reset_watch = 1'b1;
    ctl_egress_clear();
    ctl_start_run(cfg);
    for (int t = 0; t < P; t++) begin
      u_apb.read_expect(u_apb.tile_addr(t, `EUF_TA_DETECTED), 0, "DETECTED after reset");
      u_apb.read_expect(u_apb.tile_addr(t, `EUF_TA_FORCED), 0, "FORCED after reset");
      u_apb.read_expect(u_apb.tile_addr(t, `EUF_TA_SATURATED), 0, "SATURATED after reset");
    end
    // Table traffic after the reset, under traffic: a forced entry of group 50 at tile 3.
    ctl_set_index(3, 100);
    ctl_write_next(3, ctl_word(1'b1, 0, 16'h0300));
    ctl_set_index(3, 100);
    ctl_read_next(3, "written after the reset");
    wait_traffic();
    ctl_reset_watch = 1'b0;
    $display("rfi reset: %0d headers of groups 0 to 7 after the reset, %0d flagged", ctl_reset_headers,
             ctl_reset_flag_errors);
    check(ctl_reset_headers == 2 * 8 * 16,
          $sformatf("%0d headers of groups 0 to 7 after the reset, expected %0d", ctl_reset_headers,
                    2 * 8 * 16));
    check(ctl_reset_flag_errors == 0,
          $sformatf("%0d blocks flagged by entries written before the reset",
                    ctl_reset_flag_errors));
    check_counters(1'b0, 1'b0);
    ctl_check_counters(1'b0, 1'b1);
    ctl_check_access_bound();
    check_monitors(1'b0);
  endtask

  // TABLE WRITE AGAINST RELEASE
  // Four sources into eight egress ports: tile 0 releases the blocks of channel offsets 0 and 8
  // of every group, which use table entries 2g and 2g + 1 in that order, so one pass of
  // RFI_ENTRY writes follows the releases. Each write is aimed at the release of its own entry,
  // predicted from the release of the same offset one round earlier, and shifted by a sweep so
  // that releases fall before the setup phase, during the access and at or after PREADY. Every
  // write flips the entry between forced with zeroing and plain with another gain, so the
  // scoreboard sees which value each block used.
  task automatic test_rfi_table_race();
    localparam int Frames = 3;
    localparam int Tile = 0;
    localparam int PerFrame = 2 * (Channels / 16);
    localparam int Round = 136;
    longint w_setup[$];
    longint w_done[$];
    int w_entry[$];
    int early, during, late, near_before, near_after, duration, longest;
    int took_new, order_bad, new_before_done;
    longint target;
    if (P != 16) $fatal(1, "test %s needs the 4x4 array", test_name);
    cfg = ctl_cfg(1'b0, 2, 1, 1'b1, 1'b1, 1'b1);
    watchdog_limit = longint'(Frames + 3) * 8704 + 40000;
    reset_dut();
    ctl_forget();
    ctl_start_run(cfg);
    clear_plan();
    plan_streams(cfg.sources, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    ctl_egress_clear();
    ctl_latency_clear();
    ctl_tail_sources = cfg.sources;
    ctl_watch = 1'b1;
    ctl_set_index(Tile, 0);
    feng_go = 1'b1;
    duration = 20;
    for (int k = 0; k < Frames * PerFrame; k++) begin
      int entry;
      bit [31:0] value;
      entry = k % PerFrame;
      if (entry == 0 && k != 0) ctl_set_index(Tile, 0);
      if (k >= 2) begin
        while (ctl_rel_cycle[Tile].size() < k - 1 && cycle < watchdog_limit) @(posedge clk);
        // The release of the same offset one round earlier, one round on, less half an access
        // and a sweep of -32 to +31 cycles.
        target = ctl_rel_cycle[Tile][k-2] + Round - duration / 2
                 + ((k * 37 + (k / PerFrame) * 23) % 64) - 32;
        wait_until(target);
      end
      value = ((k / PerFrame) % 2 == 0) ? ctl_word(1'b1, 0, 16'h00E0 + entry) :
          ctl_word(1'b0, 0, 16'h0100 + entry);
      ctl_write_next(Tile, value);
      w_setup.push_back(ctl_setup_cycle);
      w_done.push_back(ctl_done_cycle);
      w_entry.push_back(entry);
      duration = int'(ctl_done_cycle - ctl_setup_cycle);
    end
    wait_traffic();
    ctl_watch = 1'b0;

    // Release n at the tile is entry n mod 128 of frame n / 128, the one write n aimed at. The
    // flag of its header shows which value it used, since detection is off at threshold 0 and
    // the write of frame f sets force for even f and clears it for odd f.
    took_new = 0;
    order_bad = 0;
    new_before_done = 0;
    early = 0;
    during = 0;
    late = 0;
    near_before = 0;
    near_after = 0;
    longest = 0;
    check(ctl_rel_cycle[Tile].size() == w_setup.size(),
          $sformatf("%0d releases at tile %0d for %0d writes", ctl_rel_cycle[Tile].size(), Tile,
                    w_setup.size()));
    foreach (w_setup[i]) begin
      longint r;
      if (w_done[i] - w_setup[i] + 1 > longest) longest = int'(w_done[i] - w_setup[i] + 1);
      if (i >= ctl_rel_cycle[Tile].size()) break;
      check(ctl_rel_entry[Tile][i] == w_entry[i],
            $sformatf("release %0d used entry %0d, write %0d aimed at entry %0d", i,
                      ctl_rel_entry[Tile][i], i, w_entry[i]));
      r = ctl_rel_cycle[Tile][i];
      begin
        int frame, seen;
        bit used_new;
        frame = i / PerFrame;
        seen = euf_scoreboard::seen_flag(Tile, StartTs + longint'(4 * frame), 8 * w_entry[i]);
        used_new = (seen == ((frame % 2 == 0) ? 1 : 0));
        if (seen < 0) note_fail($sformatf("write %0d: block of entry %0d never checked", i,
                                          w_entry[i]));
        if (r < w_setup[i]) begin
          early++;
          if (w_setup[i] - r <= 16) near_before++;
          if (used_new) order_bad++;
        end else if (r < w_done[i]) begin
          during++;
          if (used_new) begin
            took_new++;
            if (r + RfiHeaderDelay < w_done[i]) begin
              new_before_done++;
              $display("write %0d to entry %0d: setup %0d, PREADY %0d, release %0d took the new value, header %0d cycles before PREADY",
                       i, w_entry[i], w_setup[i], w_done[i], r, w_done[i] - r - RfiHeaderDelay);
            end
          end
        end else begin
          late++;
          if (r - w_done[i] <= 16) near_after++;
          if (!used_new) order_bad++;
        end
      end
    end
    $display("rfi table race: %0d writes at tile %0d; release before the setup phase %0d (%0d within 16 cycles), during the access %0d, at or after PREADY %0d (%0d within 16 cycles); longest write %0d cycles",
             w_setup.size(), Tile, early, near_before, during, late, near_after, longest);
    $display("rfi table race: of the releases during a write %0d took the new value, %0d of them with the header before PREADY; %0d releases broke the ordering rule by their header flag",
             took_new, new_before_done, order_bad);
    check(order_bad == 0, $sformatf("%0d releases used the value the ordering rule forbids",
                                    order_bad));
    check(during >= 20, $sformatf("only %0d releases during a write to their entry", during));
    check(near_before >= 10, $sformatf("only %0d releases just before a write", near_before));
    check(near_after >= 10, $sformatf("only %0d releases just after a write", near_after));
    check_counters(1'b1, 1'b1);
    ctl_check_counters(1'b0, 1'b1);
    check(ctl_flagged[Tile] > 0, "no block flagged at the tile under test");
    ctl_check_access_bound();
    check_monitors(1'b0);
  endtask

  // TABLE WRITE WINDOWS
  // One RFI_ENTRY write per round at the last tile, each aimed at the release of the tile's first
  // block of that round, predicted from the releases of earlier rounds. The release is swept
  // across the access one cycle per write, from 3 cycles before the setup phase to 9 cycles past
  // the PREADY of an access that meets no traffic, so that some release falls in every cycle of
  // the access, the request's arrival at the table and the PREADY cycle among them. The delay
  // from the start of a transfer to its setup cycle is measured on each write and taken off the
  // next target.
  // The last tile is used because at tile 0, beside the control block, a write whose release fell
  // late in the access always ended 3 cycles after that release, so no release came in the
  // PREADY cycle there.
  task automatic test_rfi_write_windows();
    localparam int Frames = 3;
    localparam int Tile = P - 1;
    localparam int Blocks = 16 / P;  // blocks of a round at the tile, E = P
    localparam int Groups = Channels / 16;
    longint w_setup[$];
    longint w_done[$];
    longint projections[$];
    int w_round[$];
    int w_entry[$];
    bit w_flip[$];
    bit w_new_force[$];
    int seen_offset[int];
    int early, at_setup, between, at_pready, late, order_bad, skipped, unchecked;
    int span, sweep, lag, shortest;
    if (!(P inside {4, 16})) $fatal(1, "test %s needs the 2x2 or the 4x4 array", test_name);
    cfg = ctl_cfg(1'b0, 1, 0, 1'b1, 1'b1, 1'b1);
    watchdog_limit = longint'(Frames + 3) * 8704 + 40000;
    reset_dut();
    ctl_forget();
    ctl_start_run(cfg);
    clear_plan();
    plan_streams(cfg.sources, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    predict_from_plan(cfg);
    ctl_egress_clear();
    ctl_latency_clear();
    ctl_tail_sources = cfg.sources;
    ctl_watch = 1'b1;

    // Sweep width from one tile-window access
    ctl_set_index(Tile, 0);
    span = int'(ctl_done_cycle - ctl_setup_cycle);
    sweep = span + 13;
    lag = 0;
    skipped = 0;
    feng_go = 1'b1;

    for (int n = 2; n < Frames * Groups; n++) begin
      longint previous, period, predicted, target;
      int offset, entry;
      bit [31:0] value, old;
      while (ctl_rel_cycle[Tile].size() <= Blocks * (n - 1) && cycle < watchdog_limit)
        @(posedge clk);
      if (ctl_rel_cycle[Tile].size() <= Blocks * (n - 1)) break;
      // A release lands up to two cycles off the round's grid, so the target is the median of
      // the last five releases of block 0, each carried on at the mean period.
      previous = ctl_rel_cycle[Tile][Blocks*(n-1)];
      period = (previous - ctl_rel_cycle[Tile][0]) / (n - 1);
      projections.delete();
      for (int m = (n > 5) ? n - 5 : 0; m < n; m++) begin
        projections.push_back(ctl_rel_cycle[Tile][Blocks*m] + longint'(n - m) * period);
      end
      projections.sort();
      predicted = projections[projections.size()/2];
      entry = (16 * (n % Groups) + Tile) / (P / 2);
      ctl_set_index(Tile, entry);
      offset = (n - 2) % sweep - 3;
      target = predicted - offset - lag;
      if (target <= cycle) begin
        skipped++;
        continue;
      end
      wait_until(target);
      old = ctl_expected(Tile, entry);
      value = ((n / Groups) % 2 == 0) ? ctl_word(1'b1, 0, 16'h00E0 + entry % 32) :
          ctl_word(1'b0, 0, 16'h0100 + entry % 32);
      ctl_write_next(Tile, value);
      lag = int'(ctl_setup_cycle - target);
      w_setup.push_back(ctl_setup_cycle);
      w_done.push_back(ctl_done_cycle);
      w_round.push_back(n);
      w_entry.push_back(entry);
      w_flip.push_back(old[`EUF_RT_FORCE_BIT] != value[`EUF_RT_FORCE_BIT]);
      w_new_force.push_back(value[`EUF_RT_FORCE_BIT]);
    end
    wait_traffic();
    ctl_watch = 1'b0;

    // Each write against the release it was aimed at. The header flag shows the value used,
    // since threshold 0 never detects and each write flips force where its old value differs.
    early = 0;
    at_setup = 0;
    between = 0;
    at_pready = 0;
    late = 0;
    order_bad = 0;
    unchecked = 0;
    shortest = 1 << 30;
    foreach (w_setup[i]) begin
      longint r;
      int k, seen;
      bit used_new;
      k = Blocks * w_round[i];
      if (k >= ctl_rel_cycle[Tile].size()) begin
        note_fail($sformatf("write %0d: no release of round %0d at tile %0d", i, w_round[i], Tile));
        continue;
      end
      check(ctl_rel_entry[Tile][k] == w_entry[i],
            $sformatf("release %0d used entry %0d, write %0d aimed at entry %0d", k,
                      ctl_rel_entry[Tile][k], i, w_entry[i]));
      r = ctl_rel_cycle[Tile][k];
      if (w_done[i] - w_setup[i] < shortest) shortest = int'(w_done[i] - w_setup[i]);
      seen = euf_scoreboard::seen_flag(Tile, StartTs + longint'(4 * (w_round[i] / Groups)),
                                       16 * (w_round[i] % Groups) + Tile);
      if (seen < 0) note_fail($sformatf("write %0d: block of entry %0d never checked", i,
                                        w_entry[i]));
      used_new = (seen == int'(w_new_force[i]));
      if (!w_flip[i]) unchecked++;
      if (r < w_setup[i]) begin
        early++;
        if (w_flip[i] && used_new) order_bad++;
      end else if (r >= w_done[i]) begin
        if (r == w_done[i]) at_pready++;
        else late++;
        if (w_flip[i] && !used_new) order_bad++;
      end else begin
        int o;
        o = int'(r - w_setup[i]);
        if (o == 0) at_setup++;
        else between++;
        seen_offset[o] = seen_offset.exists(o) ? seen_offset[o] + 1 : 1;
      end
    end
    $display("rfi write windows: %0d writes at tile %0d (%0d targets already past), access %0d to PREADY; release before the setup phase %0d, in the setup cycle %0d, between %0d, in the PREADY cycle %0d, after %0d; %0d writes left the force bit unchanged",
             w_setup.size(), Tile, skipped, span, early, at_setup, between, at_pready, late,
             unchecked);
    check(w_setup.size() >= 2 * sweep,
          $sformatf("%0d writes, fewer than two sweeps of %0d", w_setup.size(), sweep));
    check(order_bad == 0, $sformatf("%0d releases used the value the ordering rule forbids",
                                    order_bad));
    check(early > 0, "no release just before a write's setup phase");
    check(at_setup > 0, "no release in a write's setup cycle");
    check(at_pready > 0, "no release in a write's PREADY cycle");
    check(late > 0, "no release just after a write's PREADY");
    for (int o = 1; o < shortest; o++) begin
      check(seen_offset.exists(o), $sformatf("no release %0d cycles after a write's setup", o));
    end
    check_counters(1'b1, 1'b1);
    ctl_check_counters(1'b0, 1'b1);
    check(ctl_flagged[Tile] > 0, "no block flagged at the tile under test");
    ctl_check_access_bound();
    check_monitors(1'b0);
  endtask

  // REGISTERS
  // CTRL legality with rq, ACTIVE read-back, ID, RFI_INDEX and RFI_ENTRY with a full pass and
  // its wrap, unwritten entries, refusals in the tile window, and counters that take no write.
  task automatic test_rfi_regs();
    bit [31:0] value;
    bit [31:0] ctrl;
    bit [31:0] unused;
    bit err;
    bit [31:0] status;
    int full_tile;
    euf_ref_model::cfg_t c;
    reset_dut();
    ctl_forget();

    // ID, release 1.2
    u_apb.read_expect(`EUF_RA_ID, 32'h4555_4612, "ID");
    u_apb.read_ok(`EUF_RA_ID, value);
    check(value[7:4] == 1 && value[3:0] == 2,
          $sformatf("ID release %0d.%0d, expected 1.2", value[7:4], value[3:0]));

    // CTRL: rq with 4+4 refused whole and by a merged byte, everything else taken
    u_apb.read_expect(`EUF_RA_CTRL, `EUF_CTRL_RST, "CTRL after reset");
    c = ctl_cfg(1'b1, 0, 0, 1'b1, 1'b1, 1'b1);
    u_apb.write_refused(`EUF_RA_CTRL, ctl_ctrl(1'b1, c), "CTRL with rq and 4+4");
    u_apb.read_expect(`EUF_RA_CTRL, `EUF_CTRL_RST, "CTRL after the refused write");
    c = ctl_cfg(1'b1, 0, 0, 1'b1, 1'b0, 1'b0);
    u_apb.write_refused(`EUF_RA_CTRL, ctl_ctrl(1'b0, c), "CTRL with rq alone and 4+4");
    u_apb.read_expect(`EUF_RA_CTRL, `EUF_CTRL_RST, "CTRL after the second refused write");
    c = ctl_cfg(1'b0, 1, 1, 1'b1, 1'b0, 1'b1);
    u_apb.write_ok(`EUF_RA_CTRL, ctl_ctrl(1'b0, c));
    u_apb.read_expect(`EUF_RA_CTRL, ctl_ctrl(1'b0, c), "CTRL with rq and 8+8");
    ctrl = ctl_ctrl(1'b0, c);
    u_apb.transfer(1'b1, `EUF_RA_CTRL, ctrl | (32'h1 << `EUF_CTRL_FMT_BIT), 4'b0001, unused, err);
    check(err, "CTRL byte 0 write that sets 4+4 beside rq not refused");
    u_apb.read_expect(`EUF_RA_CTRL, ctrl, "CTRL after the refused byte write");
    u_apb.transfer(1'b1, `EUF_RA_CTRL, 32'h0000_0200 | (32'h1 << `EUF_CTRL_FMT_BIT)
                   | (32'h1 << `EUF_CTRL_DETECT_BIT), 4'b0001, unused, err);
    check(!err, "CTRL byte 0 write of 4+4 with detect refused");
    ctrl[7:0] = 8'((32'h1 << `EUF_CTRL_FMT_BIT) | (32'h1 << `EUF_CTRL_DETECT_BIT));
    u_apb.read_expect(`EUF_RA_CTRL, ctrl, "CTRL after the byte write");
    u_apb.transfer(1'b1, `EUF_RA_CTRL, ctrl | (32'h1 << `EUF_CTRL_RQ_BIT), 4'b0001, unused, err);
    check(err, "CTRL byte 0 write that sets rq beside 4+4 not refused");
    u_apb.read_expect(`EUF_RA_CTRL, ctrl, "CTRL after the second refused byte write");
    u_apb.transfer(1'b1, `EUF_RA_CTRL, 32'h0000_0800, 4'b0010, unused, err);
    check(!err, "CTRL byte 1 write refused");
    ctrl[15:8] = 8'h08;
    u_apb.read_expect(`EUF_RA_CTRL, ctrl, "CTRL after the byte 1 write");
    u_apb.read_expect(`EUF_RA_ACTIVE, `EUF_CTRL_RST, "ACTIVE before any commit");
    u_apb.read_expect(`EUF_RA_STATUS, 0, "STATUS after CTRL writes");

    // ACTIVE after commits of each bit
    for (int k = 0; k < 4; k++) begin
      case (k)
        0: c = ctl_cfg(1'b0, 0, 0, 1'b1, 1'b1, 1'b1);
        1: c = ctl_cfg(1'b1, 1, 1, 1'b0, 1'b1, 1'b0);
        2: c = ctl_cfg(1'b0, 2, 0, 1'b1, 1'b0, 1'b1);
        default: c = ctl_cfg(1'b1, 0, 1, 1'b0, 1'b0, 1'b1);
      endcase
      u_apb.write_ok(`EUF_RA_CTRL, ctl_ctrl(1'b0, c));
      u_apb.commit(1'b1, status);
      u_apb.read_expect(`EUF_RA_ACTIVE, ctl_ctrl(1'b0, c), $sformatf("ACTIVE after commit %0d", k));
      u_apb.read_expect(`EUF_RA_CTRL, ctl_ctrl(1'b0, c), $sformatf("CTRL after commit %0d", k));
    end

    // RFI_INDEX at every tile: width of the table, bits above it ignored
    for (int t = 0; t < P; t++) begin
      ctl_expect_index(t, "after reset");
      ctl_set_index(t, 5);
      ctl_expect_index(t, "written 5");
      ctl_set_index(t, RfiEntries + 3);
      ctl_expect_index(t, "written beyond the table");
      u_apb.write_tile(t, `EUF_TA_RFI_INDEX, 32'hFFFF_FFFF);
      ctl_index[t] = RfiEntries - 1;
      ctl_expect_index(t, "written all ones");
      u_apb.read_ok(u_apb.tile_addr(t, `EUF_TA_RFI_INDEX), value);
      check(value == RfiEntries - 1,
            $sformatf("tile %0d RFI_INDEX 0x%08h, expected %0d entries", t, value, RfiEntries));
    end

    // A wrap at every tile, values of its own, then unwritten entries
    for (int t = 0; t < P; t++) begin
      ctl_set_index(t, RfiEntries - 2);
      for (int k = 0; k < 4; k++) ctl_write_next(t, 32'hA500_0000 | 32'(t << 12) | 32'(k));
      ctl_expect_index(t, "after a write pass over the wrap");
      ctl_set_index(t, RfiEntries - 2);
      for (int k = 0; k < 8; k++) ctl_read_next(t, "read pass over the wrap");
      ctl_expect_index(t, "after a read pass over the wrap");
      ctl_set_index(t, RfiEntries / 2);
      for (int k = 0; k < 4; k++) ctl_read_next(t, "unwritten entry");
    end

    // A full pass of writes and then of reads at the last tile, back to index 0
    full_tile = P - 1;
    ctl_state = seed_of_name("rfi_regs_full_pass");
    ctl_set_index(full_tile, 0);
    for (int k = 0; k < RfiEntries; k++) ctl_write_next(full_tile, 32'(ctl_draw(1 << 30)) ^ 32'(k << 30));
    ctl_expect_index(full_tile, "after a full write pass");
    check(ctl_index[full_tile] == 0, "bench index not back at 0");
    for (int k = 0; k < RfiEntries; k++) ctl_read_next(full_tile, "full read pass");
    ctl_expect_index(full_tile, "after a full read pass");
    for (int t = 0; t < P - 1; t++) begin
      ctl_set_index(t, 7);
      ctl_read_next(t, "entry 7 beside the full pass");
    end

    // Refusals in the tile window: 0xD8 to 0xFC, writes to the counters and to SCHED_ACT, and a
    // write to the table registers without all four strobes. None of them moves the index.
    for (int t = 0; t < P; t += P - 1) begin
      ctl_set_index(t, 9);
      for (int offset = 'hD8; offset <= 'hFC; offset += 4) begin
        u_apb.read(u_apb.tile_addr(t, 8'(offset)), value, err);
        check(err && value == 0, $sformatf("tile %0d read of 0x%02h: err %0d data 0x%08h", t,
                                           offset, err, value));
        u_apb.write_refused(u_apb.tile_addr(t, 8'(offset)), 32'h8000_0000, "reserved tile offset");
      end
      for (int offset = 0; offset <= 'h3C; offset += 4)
        u_apb.write_refused(u_apb.tile_addr(t, 8'(offset)), 32'h1234, "counter");
      for (int offset = `EUF_TA_FORKS; offset <= `EUF_TA_BF_MASKED; offset += 4)
        u_apb.write_refused(u_apb.tile_addr(t, 8'(offset)), 32'h1234, "beamformer counter");
      u_apb.write_refused(u_apb.tile_addr(t, `EUF_TA_SCHED_ACT), 32'h1, "SCHED_ACT");
      u_apb.transfer(1'b1, u_apb.tile_addr(t, `EUF_TA_RFI_ENTRY), 32'hFFFF_FFFF, 4'b0001, unused,
                     err);
      check(err, $sformatf("tile %0d RFI_ENTRY write with PSTRB 0x1 not refused", t));
      u_apb.transfer(1'b1, u_apb.tile_addr(t, `EUF_TA_RFI_INDEX), 32'h3, 4'b0011, unused, err);
      check(err, $sformatf("tile %0d RFI_INDEX write with PSTRB 0x3 not refused", t));
      ctl_expect_index(t, "after the refused accesses");
      ctl_read_next(t, "entry 9 after the refused accesses");
      for (int offset = 0; offset <= 'h3C; offset += 4) begin
        u_apb.read_tile(t, 8'(offset), value);
        if (offset != `EUF_TA_BYPASS && offset != `EUF_TA_HOPS)
          check(value == 0, $sformatf("tile %0d counter 0x%02h reads %0d after refused writes", t,
                                      offset, value));
      end
    end

    // One frame from P/4 sources with rq and detect, so that the last tile's releases use the
    // entries of the full pass.
    cfg = ctl_cfg(1'b0, 2, 0, 1'b1, 1'b1, 1'b0);
    ctl_start_run(cfg);
    clear_plan();
    plan_streams(cfg.sources, StartTs, 1, cfg.fmt, Channels);
    predict_from_plan(cfg);
    ctl_replay();
    ctl_egress_clear();
    feng_go = 1'b1;
    wait_traffic();
    check_counters(1'b1, 1'b1);
    ctl_check_counters(1'b0, 1'b1);
    check(ctl_flagged[full_tile] > 0,
          $sformatf("no block flagged at tile %0d, whose every entry was written", full_tile));
    ctl_check_access_bound();
    check_monitors(1'b0);
  endtask

  // Counters and the RFI interrupt. Nothing is flagged while the table holds the default. Then
  // entries are written at every tile under traffic, the interrupt rises, and after the drain
  // every tile's DETECTED, FORCED and SATURATED match the model. The cause is then masked,
  // cleared by W1C and left clear.
  task automatic test_rfi_counters_irq();
    localparam int Frames = 2;
    bit [31:0] value;
    longint deadline;
    longint flag_seen;
    cfg = ctl_cfg(1'b0, 0, 0, 1'b1, 1'b1, 1'b0);
    watchdog_limit = longint'(Frames + 3) * 8704 + 60000;
    reset_dut();
    ctl_forget();
    ctl_start_run(cfg);
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'h1FF);
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, 32'h1 << `EUF_IRQ_RFI);
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 0, "IRQ_STATUS after the clear");
    clear_plan();
    plan_streams(P, StartTs, Frames, cfg.fmt, Channels);
    random_skew(32);
    euf_tb_pkg::rfi_tone(3, 16 * 20 + 3, 100);
    // Source 12 has no port at 2x2, so the second tone moves to source 1 there.
    euf_tb_pkg::rfi_tone((P == 16) ? 12 : 1, 16 * 21 + ((P == 16) ? 12 : 1), 100);
    predict_from_plan(cfg);
    ctl_egress_clear();
    feng_go = 1'b1;

    // Default table: blocks leave and nothing is flagged
    repeat (1500) @(posedge clk);
    check(ctl_headers.sum() > 0, "no block in the first 1,500 cycles");
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value == 0 && irq === 1'b0,
          $sformatf("IRQ_STATUS 0x%08h, irq %b before any entry was written", value, irq));
    check(ctl_flagged.sum() == 0, "a block flagged under the default table");

    // Entries of groups 56 to 59 at every tile under traffic, written while the pointer is in
    // the first half of frame 0, so that no release meets a write here.
    ctl_fill("rfi_counters_irq_table", 112, 8);
    deadline = cycle + 4 * 8704;
    while (irq !== 1'b1 && cycle < deadline) @(posedge clk);
    flag_seen = cycle;
    check(irq === 1'b1, "irq never rose with flagged blocks");
    u_apb.read_ok(`EUF_RA_IRQ_STATUS, value);
    check(value == (32'h1 << `EUF_IRQ_RFI),
          $sformatf("IRQ_STATUS 0x%08h under flagged traffic, expected the RFI cause alone", value));
    for (int t = 0; t < P; t++) begin
      u_apb.read_tile(t, `EUF_TA_DETECTED, value);
      u_apb.read_tile(t, `EUF_TA_FORCED, value);
      u_apb.read_tile(t, `EUF_TA_SATURATED, value);
    end
    wait_traffic();
    check_counters(1'b1, 1'b1);
    ctl_check_counters(1'b1, 1'b1);

    // Mask, W1C of the other causes, W1C of RFI
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 32'h1 << `EUF_IRQ_RFI, "IRQ_STATUS after the traffic");
    check(irq === 1'b1, "irq low with the RFI cause set and enabled");
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, 32'h0FF);
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq high with the RFI cause masked");
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'hFFFF_FEFF);
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 32'h1 << `EUF_IRQ_RFI, "IRQ_STATUS after clearing the other causes");
    u_apb.write_ok(`EUF_RA_IRQ_ENABLE, 32'h1 << `EUF_IRQ_RFI);
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "irq low after the RFI cause was enabled again");
    u_apb.write_ok(`EUF_RA_IRQ_STATUS, 32'h1 << `EUF_IRQ_RFI);
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 0, "IRQ_STATUS after W1C of RFI");
    repeat (2) @(posedge clk);
    check(irq === 1'b0, "irq high after W1C of RFI");
    repeat (200) @(posedge clk);
    u_apb.read_expect(`EUF_RA_IRQ_STATUS, 0, "IRQ_STATUS 200 cycles after the clear");
    ctl_check_access_bound();
    check_monitors(1'b0);
  endtask

  // TEST SELECTION
  `EUF_TOP_TEST("rfi_target1", test_rfi_target1(1'b0, 1'b1, 1'b1, 1'b1))
  `EUF_TOP_TEST("rfi_target1_detect", test_rfi_target1(arg_fmt == 44, 1'b0, 1'b1, 1'b0))
  `EUF_TOP_TEST("rfi_target2", test_rfi_target2())
  `EUF_TOP_TEST("rfi_target3_idle", test_rfi_target3_idle())
  `EUF_TOP_TEST("rfi_latency", test_rfi_latency())
  `EUF_TOP_TEST("rfi_commit_modes", test_rfi_commit_modes())
  `EUF_TOP_TEST("rfi_reset", test_rfi_reset())
  `EUF_TOP_TEST("rfi_table_race", test_rfi_table_race())
  `EUF_TOP_TEST("rfi_write_windows", test_rfi_write_windows())
  `EUF_TOP_TEST("rfi_regs", test_rfi_regs())
  `EUF_TOP_TEST("rfi_counters_irq", test_rfi_counters_irq())
