// Unit testbench for the beamformer ejector and sequencer at BF_TILE under one round model.
`include "euf_defs.vh"

module tb_ejc_bf;
  import ejc_tb_pkg::*;

  localparam int P = 16;
  localparam int FlitW = 256;
  localparam int MeshX = 4;
  localparam int BfTile = 5;
  localparam int LinkW = `EUF_LF_CTRL_W + FlitW;
  localparam int VnDepth = `EUF_VN0_DEPTH;
  localparam int RingCells = 64;
  localparam int Entries = 16;
  localparam int WatchdogCycles = 2000000;
  localparam int IdleCycles = 200000;
  localparam int ReadAheadCycles = 12;
  // A copy must reach the ejector within 256 rounds of its round's start (Beamformer port,
  // section Slots and drops), so a late copy further behind than this is never sent.
  localparam int LateRoundLimit = 200;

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
  logic                    bf_sel = 1'b0;
  logic [             3:0] bf_j = '0;

  // DUT
  logic [       LinkW-1:0] ej_flit;
  logic [             1:0] ej_credit;
  logic                    busy_ntf;
  logic                    ejc_busy;
  logic                    seq_busy;
  logic                    rel_valid;
  logic                    rel_ready;
  logic [             5:0] rel_base;
  logic                    rel_fmt;
  logic [             1:0] rel_src_code;
  logic                    rel_egr_code;
  logic [           P-1:0] rel_mask;
  logic [   `EUF_TS_W-1:0] rel_ts;
  logic [ `EUF_CHAN_W-1:0] rel_chan;
  logic                    rel_rq;
  logic                    rel_zero;
  logic                    rd_valid;
  logic                    rd_ready;
  logic [             5:0] rd_cell;
  logic [             1:0] rd_flit;
  logic [       FlitW-1:0] rd_data;
  logic                    free_valid;
  logic [             4:0] free_cells;
  logic                    ev_cell_recv;
  logic                    ev_late_cell;
  logic [             4:0] masked_inc;
  logic                    bf_slot;
  logic                    bf_drop;
  logic                    bf_block;
  logic [ `EUF_AXIS_W-1:0] m_axis_tdata;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic                    m_axis_tlast;

  euf_ejc #(
      .P(P),
      .TILE(BfTile),
      .FLIT_W(FlitW),
      .BF_MODE(1)
  ) u_ejc (
      .clk(clk),
      .rst_n(rst_n),
      .ej_flit(ej_flit),
      .ej_credit(ej_credit),
      .rnd_start(rnd_start),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .rnd_close(rnd_close),
      .rnd_close_num(rnd_close_num),
      .act_cfg(act_cfg),
      .pend_cfg(act_cfg),
      .pend_armed(1'b0),
      .bf_sel(bf_sel),
      .bf_j(bf_j),
      .busy_ntf(busy_ntf),
      .busy(ejc_busy),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_base(rel_base),
      .rel_fmt(rel_fmt),
      .rel_src_code(rel_src_code),
      .rel_egr_code(rel_egr_code),
      .rel_mask(rel_mask),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .rel_idx(),
      .rel_blk(),
      .rel_rq(rel_rq),
      .rel_detect(),
      .rel_zero(rel_zero),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .pd_valid(),
      .pd_vc(),
      .pd_first(),
      .pd_fmt(),
      .pd_data(),
      .pd_done(),
      .pd_keep(),
      .pd_done_vc(),
      .pd_idx(),
      .pd_blk(),
      .pd_alloc(),
      .pd_alloc_idx(),
      .ev_cell_recv(ev_cell_recv),
      .ev_late_cell(ev_late_cell),
      .masked_inc(masked_inc),
      .bf_slot(bf_slot),
      .bf_drop(bf_drop),
      .obs_tail(),
      .obs_tag()
  );

  euf_seq #(
      .P(P),
      .FLIT_W(FlitW),
      .BF_MODE(1)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_base(rel_base),
      .rel_fmt(rel_fmt),
      .rel_src_code(rel_src_code),
      .rel_egr_code(rel_egr_code),
      .rel_mask(rel_mask),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .rel_rq(rel_rq),
      .rel_zero(rel_zero),
      .dec_valid(1'b0),
      .dec_flag(1'b0),
      .dec_gain('0),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .eg_valid(),
      .eg_ready(1'b0),
      .eg_data(),
      .eg_last(),
      .eg_rq(),
      .eg_zero(),
      .eg_gain(),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .bf_block(bf_block),
      .busy(seq_busy)
  );

  // RESULTS
  int cycle = 0;
  int n_pass = 0;
  int n_fail = 0;
  int n_printed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_printed < 40) begin
        $error("%s", what);
        n_printed++;
      end
    end
  endfunction

  // CYCLE WATCHDOG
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

  // rq, detect and zero act on the X-engine ports only
  function automatic logic [`EUF_CFG_W-1:0] with_rfi(logic [`EUF_CFG_W-1:0] c);
    c[`EUF_CFG_RQ_BIT] = ~c[`EUF_CFG_FMT_BIT];
    c[`EUF_CFG_DETECT_BIT] = 1'b1;
    c[`EUF_CFG_ZERO_BIT] = 1'b1;
    return c;
  endfunction

  function automatic int src_count(logic [`EUF_CFG_W-1:0] cfg);
    int code = int'(cfg[`EUF_CFG_SRC_LSB+:2]);
    return P >> ((code > 2) ? 2 : code);
  endfunction

  // SCENARIO KNOBS
  int pct_missing = 0;
  int pct_late = 0;
  int pct_stray = 0;
  int pct_flit_idle = 0;
  int dead_src = -1;
  int pick_window = 0;  // 0 picks from the whole pool, N from its N oldest cells
  int ready_mode = ReadyAlways;
  int ready_pct = 50;
  int round_gap = 136;
  int close_delay_max = 10;

  // COPIES
  typedef struct {
    int rabs;
    int src;
    int kind;
    logic [4:0][FlitW-1:0] flit;
  } cell_t;

  typedef struct {
    int rabs;
    logic [15:0] mask;
    int srcs;
  } block_t;

  cell_t pool[$];
  cell_t late_store[$];

  function automatic logic [FlitW-1:0] random_flit();
    logic [FlitW-1:0] f;
    for (int w = 0; w < FlitW / 32; w++) begin
      f[32*w+:32] = $urandom;
    end
    return f;
  endfunction

  function automatic cell_t make_copy(int rabs, int src, int j, int kind,
                                      logic [`EUF_CFG_W-1:0] cfg, logic [`EUF_TS_W-1:0] ts,
                                      logic [`EUF_GROUP_W-1:0] grp);
    cell_t c;
    logic [FlitW-1:0] h;
    c.rabs = rabs;
    c.src = src;
    c.kind = kind;
    h = '0;
    h[`EUF_HF_DX_LSB+:2] = 2'(BfTile % MeshX);
    h[`EUF_HF_DY_LSB+:2] = 2'(BfTile / MeshX);
    h[`EUF_HF_SX_LSB+:2] = 2'(src % MeshX);
    h[`EUF_HF_SY_LSB+:2] = 2'(src / MeshX);
    h[`EUF_HF_RND_LSB+:8] = 8'(rabs);
    h[`EUF_HF_GRP_LSB+:9] = grp;
    h[`EUF_HF_J_LSB+:4] = 4'(j);
    h[`EUF_HF_FMT_BIT] = cfg[`EUF_CFG_FMT_BIT];
    h[`EUF_HF_SRC_LSB+:2] = cfg[`EUF_CFG_SRC_LSB+:2];
    h[`EUF_HF_EGR_BIT] = cfg[`EUF_CFG_EGR_BIT];
    h[`EUF_HF_KIND_LSB+:2] = `EUF_KIND_BF;
    h[`EUF_HF_TS_LSB+:64] = ts;
    c.flit[0] = h;
    for (int f = 1; f < 5; f++) begin
      c.flit[f] = random_flit();
    end
    return c;
  endfunction

  // EXPECTED STREAM
  logic [`EUF_AXIS_W:0] exp_q[$];  // {tlast, tdata}
  int exp_is_header[$];
  block_t blk_q[$];
  int ontime_left[int];
  int delivered_at[int];
  int close_q[$];
  int rounds_started = 0;
  int rounds_selected = 0;
  int exp_drops = 0;
  int exp_masked = 0;
  int got_drops = 0;
  int got_slots = 0;
  int got_masked = 0;
  int got_blocks = 0;
  int got_headers = 0;
  int decisions_free = 0;  // round starts where either outcome was correct
  int alias_drops = 0;  // drops on an entry held by a round with the same 8-bit number

  // A beamformer block has the layout of an X-engine block without rq, the round's format and
  // S, and the bf bit set (Beamformer port, section Block format).
  task automatic expect_block(int rabs, int j, logic [`EUF_CFG_W-1:0] cfg, logic [`EUF_TS_W-1:0] ts,
                              logic [`EUF_GROUP_W-1:0] grp, logic [15:0] mask, cell_t cells[16]);
    logic [`EUF_AXIS_W-1:0] hdr;
    logic [`EUF_AXIS_W-1:0] beat;
    int s_count = src_count(cfg);
    bit fmt4 = cfg[`EUF_CFG_FMT_BIT];
    int times = fmt4 ? 8 : 4;
    hdr = '0;
    hdr[`EUF_EH_TS_LSB+:64] = ts;
    hdr[`EUF_EH_CHAN_LSB+:13] = 13'(16 * int'(grp) + j);
    hdr[`EUF_EH_MASK_LSB+:16] = mask;
    hdr[`EUF_EH_FMT_BIT] = fmt4;
    hdr[`EUF_EH_SRC_LSB+:2] = cfg[`EUF_CFG_SRC_LSB+:2];
    hdr[`EUF_EH_EGR_BIT] = cfg[`EUF_CFG_EGR_BIT];
    hdr[`EUF_EH_BF_BIT] = 1'b1;
    hdr[`EUF_EH_SYNC_LSB+:16] = `EUF_EH_SYNC;
    exp_q.push_back({1'b0, hdr});
    exp_is_header.push_back(1);
    blk_q.push_back('{rabs: rabs, mask: mask, srcs: s_count});
    for (int t = 0; t < times; t++) begin
      for (int s = 0; s < s_count; s++) begin
        for (int half = 0; half < (fmt4 ? 1 : 2); half++) begin
          int beat_idx = fmt4 ? t : 2 * t + half;
          logic [FlitW-1:0] fl = cells[s].flit[1+beat_idx/2];
          beat = mask[s] ? fl[(beat_idx%2)*128+:128] : '0;
          exp_q.push_back({(t == times - 1) && (s == s_count - 1) && (fmt4 || half == 1), beat});
          exp_is_header.push_back(0);
        end
      end
    end
  endtask

  // Plans the copies of one round. A round with a slot expects its block. The copies of a
  // dropped round are sent all the same and must leave no trace.
  task automatic plan_round(int rabs, logic [`EUF_CFG_W-1:0] cfg, logic [`EUF_TS_W-1:0] ts,
                            logic [`EUF_GROUP_W-1:0] grp, bit sel, int j, bit slot);
    int s_count = src_count(cfg);
    logic [15:0] mask = '0;
    cell_t cells[16];
    ontime_left[rabs]  = 0;
    delivered_at[rabs] = cycle;
    close_q.push_back(rabs);
    if (!sel) return;
    for (int s = 0; s < s_count; s++) begin
      int roll = $urandom_range(99);
      int kind = (roll < pct_missing || s == dead_src) ? KindMissing :
          (roll < pct_missing + pct_late) ? KindLate : KindOnTime;
      cells[s] = make_copy(rabs, s, j, kind, cfg, ts, grp);
      if (!slot) begin
        cells[s].kind = KindStray;
        if (kind != KindMissing) pool.push_back(cells[s]);
      end else if (kind == KindOnTime) begin
        mask[s] = 1'b1;
        pool.push_back(cells[s]);
        ontime_left[rabs]++;
      end else if (kind == KindLate) begin
        late_store.push_back(cells[s]);
      end
    end
    if (slot) begin
      exp_masked += s_count - $countones(mask);
      expect_block(rabs, j, cfg, ts, grp, mask, cells);
    end

    // stray copies: an inactive source, or a round number no entry holds
    if ($urandom_range(99) < pct_stray) begin
      if (s_count < P) begin
        pool.push_back(make_copy(rabs, P - 1, j, KindStray, cfg, ts, grp));
      end else begin
        pool.push_back(make_copy(rabs + 128, 0, j, KindStray, cfg, ts, grp));
      end
    end
  endtask

  // SLOT MODEL
  // The ring and round table as the specification states them: a selected round takes S cells
  // when S are free and its entry holds no unreleased block. Cells come back when the sequencer
  // frees them and entries when the block is released. Events of the start cycle itself may
  // count or not, and only there the bench takes the unit's choice.
  int m_used = 0;
  bit m_held[Entries];
  int m_order[$];  // rounds with a slot, oldest first, not yet released
  int rabs_last = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_used = 0;
      for (int e = 0; e < Entries; e++) m_held[e] = 0;
      m_order.delete();
      rabs_last = -1;
    end else begin
      automatic int freed = free_valid ? int'(free_cells) : 0;
      automatic int rel_entry = -1;
      check(!busy_ntf, "the beamformer ejector raised BUSY");
      check(!ev_cell_recv && !ev_late_cell, "a copy counted as an X-engine cell");
      check(!(bf_slot && bf_drop), "slot and drop in one cycle");
      if (rel_valid && rel_ready) begin
        if (m_order.size() == 0) begin
          check(0, "release without a block held");
        end else begin
          rel_entry = m_order[0] % Entries;
        end
      end

      if (rnd_start) begin
        automatic int rabs = (rabs_last < 0) ? int'(rnd_num) : rabs_last + 1;
        automatic int need = src_count(rnd_cfg);
        automatic int idx = rabs % Entries;
        automatic bit strict = bf_sel && (RingCells - m_used >= need) && !m_held[idx];
        automatic
        bit
        loose = bf_sel && (RingCells - m_used + freed >= need) &&
            (!m_held[idx] || rel_entry == idx);
        automatic bit slot;
        check(8'(rabs) == rnd_num, "round numbers do not step by one");
        rabs_last = rabs;
        if (strict == loose) begin
          slot = strict;
          check(bf_slot == slot && bf_drop == (bf_sel && !slot), $sformatf(
                "round %0d: slot %0d drop %0d, expected a %s",
                rabs,
                bf_slot,
                bf_drop,
                !bf_sel ? "round without a block" : (slot ? "slot" : "drop")
                ));
        end else begin
          slot = bf_slot;
          decisions_free++;
          check(bf_slot != bf_drop, $sformatf("round %0d: neither slot nor drop", rabs));
        end
        rounds_started++;
        if (bf_sel) rounds_selected++;
        if (bf_sel && !slot && m_held[idx]) begin
          foreach (m_order[k]) begin
            if (m_order[k] % Entries == idx && 8'(m_order[k]) == 8'(rabs)) alias_drops++;
          end
        end
        if (bf_sel && !slot) exp_drops++;
        plan_round(rabs, rnd_cfg, rnd_ts, rnd_group, bf_sel, int'(bf_j), slot);
        if (slot) begin
          m_used += need;
          m_order.push_back(rabs);
        end
      end else begin
        check(!bf_slot && !bf_drop, "slot or drop outside a round start");
      end

      if (rel_entry >= 0) begin
        automatic int rabs_rel = m_order.pop_front();
        m_held[rel_entry] = 0;
        // its late copies go out now, as long as they stay within reach of their round
        for (int k = late_store.size() - 1; k >= 0; k--) begin
          if (late_store[k].rabs == rabs_rel) begin
            if (rabs_last - rabs_rel < LateRoundLimit) pool.push_back(late_store[k]);
            late_store.delete(k);
          end
        end
      end
      if (rnd_start && bf_slot) m_held[rabs_last%Entries] = 1;
      m_used -= freed;
      check(m_used >= 0, "more cells freed than taken");

      if (bf_slot) got_slots++;
      if (bf_drop) got_drops++;
      got_masked += int'(masked_inc);
    end
  end

  // ROUND CLOSE
  // Rounds close in order once their on-time copies are in, as the barrier would close them.
  function automatic bit round_delivered(int rabs);
    return !ontime_left.exists(rabs) || (ontime_left[rabs] == 0 && cycle - delivered_at[rabs] >= 7);
  endfunction

  always @(posedge clk) begin
    rnd_close <= 1'b0;
    if (rst_n && close_q.size() > 0 && round_delivered(
            close_q[0]
        ) && $urandom_range(
            close_delay_max
        ) == 0) begin
      rnd_close <= 1'b1;
      rnd_close_num <= 8'(close_q.pop_front());
    end
  end

  // COPY SENDER
  // Two VCs, one flit per cycle, a new copy only into an empty VC as the router does.
  int credits[2];
  bit vc_busy[2];
  cell_t vc_cell[2];
  int vc_pos[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      ej_flit <= '0;
      credits[0] = VnDepth;
      credits[1] = VnDepth;
      vc_busy[0] = 0;
      vc_busy[1] = 0;
    end else begin
      automatic int pick;
      automatic int n_ready;
      for (int v = 0; v < 2; v++) begin
        if (ej_credit[v]) credits[v]++;
        if (!vc_busy[v] && credits[v] == VnDepth && pool.size() > 0 && $urandom_range(
                99
            ) < 70) begin
          automatic
          int
          span = (pick_window > 0 && pick_window < pool.size()) ? pick_window : pool.size();
          automatic int k = $urandom_range(span - 1);
          vc_cell[v] = pool[k];
          pool.delete(k);
          vc_busy[v] = 1;
          vc_pos[v]  = 0;
        end
      end
      n_ready = int'(vc_busy[0] && credits[0] > 0) + int'(vc_busy[1] && credits[1] > 0);
      if (n_ready == 0 || $urandom_range(99) < pct_flit_idle) begin
        ej_flit <= '0;
      end else begin
        automatic logic [LinkW-1:0] f = '0;
        pick = (n_ready == 2) ? $urandom_range(1) : ((vc_busy[0] && credits[0] > 0) ? 0 : 1);
        f[`EUF_LF_VALID] = 1'b1;
        f[`EUF_LF_VC] = 1'(pick);
        f[`EUF_LF_HEAD] = (vc_pos[pick] == 0);
        f[`EUF_LF_TAIL] = (vc_pos[pick] == 4);
        f[LinkW-1:`EUF_LF_DATA] = vc_cell[pick].flit[vc_pos[pick]];
        ej_flit <= f;
        credits[pick]--;
        if (vc_pos[pick] == 4) begin
          vc_busy[pick] = 0;
          if (vc_cell[pick].kind == KindOnTime && ontime_left.exists(vc_cell[pick].rabs)) begin
            ontime_left[vc_cell[pick].rabs]--;
            delivered_at[vc_cell[pick].rabs] = cycle;
          end
        end else begin
          vc_pos[pick]++;
        end
      end
    end
  end

  // BEAMFORMER
  int ready_run = 0;
  bit ready_level = 1;
  int stall_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
    end else begin
      case (ready_mode)
        ReadyRandom: m_axis_tready <= ($urandom_range(99) < ready_pct);
        ReadyBursts: begin
          if (ready_run == 0) begin
            ready_level = !ready_level;
            ready_run   = ready_level ? $urandom_range(200, 1) : $urandom_range(60, 1);
          end
          ready_run--;
          m_axis_tready <= ready_level;
        end
        ReadyStall: begin
          if (stall_left > 0) stall_left--;
          m_axis_tready <= (stall_left == 0);
        end
        default: m_axis_tready <= 1'b1;
      endcase
    end
  end

  // SCOREBOARD
  int beats = 0;
  int in_block = 0;
  int rel_cycles[$];
  int hdr_release = -1;
  int hdr_delay = 0;
  bit hdr_ready = 0;
  int hdr_timed = 0;
  int blocks_seen = 0;
  int masked_blocks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // RELEASE TO HEADER
      // As for an X-engine block of the same format without rq (Beamformer port, section
      // Release and masking), for a block released into an empty sequencer with the port ready.
      if (hdr_release >= 0) begin
        hdr_ready = hdr_ready && m_axis_tready;
        if (m_axis_tvalid) begin
          if (hdr_ready) begin
            hdr_timed++;
            check(cycle - hdr_release == hdr_delay, $sformatf(
                  "header valid %0d cycles after its release at cycle %0d, expected %0d",
                  cycle - hdr_release,
                  hdr_release,
                  hdr_delay
                  ));
          end
          hdr_release = -1;
        end
      end
      if (rel_valid && rel_ready && hdr_release < 0 && in_block == 0 && rel_cycles.size() == 0 &&
          !m_axis_tvalid) begin
        automatic int srcs = P >> ((rel_src_code > 2) ? 2 : int'(rel_src_code));
        hdr_release = cycle;
        hdr_ready   = m_axis_tready;
        hdr_delay   = rel_fmt ? 5 + ((srcs < 6) ? srcs : 6) : 6;
      end
      if (rel_valid && rel_ready) rel_cycles.push_back(cycle);

      // Inside a block the port never waits for a beat while the beamformer is ready.
      if (m_axis_tready && !m_axis_tvalid && in_block != 0) begin
        check(0, $sformatf("port bubble inside a block at cycle %0d", cycle));
      end

      check(bf_block == (m_axis_tvalid && m_axis_tready && m_axis_tlast),
            "bf_block is not the handshake of a last beat");
      if (bf_block) got_blocks++;

      if (m_axis_tvalid && m_axis_tready) begin
        beats++;
        if (exp_q.size() == 0) begin
          check(0, $sformatf("unexpected beat %h", m_axis_tdata));
        end else begin
          automatic logic [`EUF_AXIS_W:0] e = exp_q.pop_front();
          automatic bit is_hdr = exp_is_header.pop_front() != 0;
          check(e[`EUF_AXIS_W-1:0] === m_axis_tdata, $sformatf(
                "beat data got %h exp %h (header %0d)", m_axis_tdata, e[`EUF_AXIS_W-1:0], is_hdr));
          check(e[`EUF_AXIS_W] === m_axis_tlast, "tlast position");
          if (is_hdr) begin
            automatic block_t b = blk_q.pop_front();
            if (rel_cycles.size() > 0) void'(rel_cycles.pop_front());
            blocks_seen++;
            got_headers++;
            if (b.mask != ((1 << b.srcs) - 1)) masked_blocks++;
            in_block = 1;
          end
          if (m_axis_tlast) in_block = 0;
        end
      end
    end else begin
      in_block = 0;
      rel_cycles.delete();
      hdr_release = -1;
    end
  end

  // ROUNDS
  // The selection of a round: every round, every other round, or one in N.
  int sel_every = 1;
  int sel_phase = 0;
  int next_round = 0;
  logic [`EUF_TS_W-1:0] ts_base = 64'h0000_0200_0000_0000;

  task automatic start_round(logic [`EUF_CFG_W-1:0] cfg, bit sel, int j);
    repeat (round_gap) @(posedge clk);
    rnd_start <= 1'b1;
    rnd_num <= 8'(next_round);
    rnd_ts <= ts_base + 64'(next_round / 8) * 8;
    rnd_group <= 9'(next_round % 8);
    rnd_cfg <= cfg;
    act_cfg <= cfg;
    bf_sel <= sel;
    bf_j <= 4'(j);
    @(posedge clk);
    rnd_start <= 1'b0;
    bf_sel <= 1'b0;
    next_round++;
    // the start is planned at the edge just passed, before the test moves its knobs
    @(posedge clk);
  endtask

  task automatic run_rounds(int n, logic [`EUF_CFG_W-1:0] cfg);
    for (int i = 0; i < n; i++) begin
      start_round(cfg, (next_round % sel_every) == sel_phase, $urandom_range(15));
    end
  endtask

  function automatic bit idle();
    return exp_q.size() == 0 && pool.size() == 0 && !vc_busy[0] && !vc_busy[1] && !ejc_busy &&
        !seq_busy && close_q.size() == 0;
  endfunction

  int last_slots = 0;
  int last_drops = 0;

  task automatic wait_idle(string name);
    int waited = 0;
    $display("%0d: %s, %0d rounds started, %0d selected, waiting for the port", cycle, name,
             rounds_started, rounds_selected);
    while (!idle()) begin
      @(posedge clk);
      waited++;
      if (waited > IdleCycles) begin
        check(0, $sformatf(
              "%s: not idle after %0d cycles, %0d beats, %0d copies, %0d closes left, busy %0d %0d",
              name,
              waited,
              exp_q.size(),
              pool.size(),
              close_q.size(),
              ejc_busy,
              seq_busy
              ));
        break;
      end
    end
    repeat (5) @(posedge clk);
    check(late_store.size() == 0, $sformatf(
          "%s: late copies of %0d blocks never released", name, late_store.size()));
    $display(
        "%s: %0d blocks, %0d dropped, %0d masked sources, %0d headers timed, %0d free decisions",
        name, got_blocks, got_drops, got_masked, hdr_timed, decisions_free);
    check(exp_q.size() == 0, $sformatf("%s: %0d expected beats never came", name, exp_q.size()));
    check(got_drops == exp_drops, $sformatf(
          "%s: %0d drops, expected %0d", name, got_drops, exp_drops));
    check(got_masked == exp_masked, $sformatf(
          "%s: %0d masked sources, expected %0d", name, got_masked, exp_masked));
    check(got_blocks == got_headers, $sformatf(
          "%s: %0d bf_block pulses for %0d blocks", name, got_blocks, got_headers));
    // every selected round ends as one block on the port or one drop
    check(got_blocks + got_drops == rounds_selected, $sformatf(
          "%s: %0d blocks and %0d drops for %0d selected rounds",
          name,
          got_blocks,
          got_drops,
          rounds_selected
          ));
    last_slots = got_slots;
    last_drops = got_drops;
  endtask

  task automatic knobs(int missing, int late, int stray, int idle_pct, int mode);
    pct_missing = missing;
    pct_late = late;
    pct_stray = stray;
    pct_flit_idle = idle_pct;
    ready_mode = mode;
  endtask

  // TESTS
  // Full rate with a beamformer that never stalls: every selected round leaves as a whole
  // block, in every format and source count, whatever the channel offset.
  task automatic t_basic();
    int drops_before = got_drops;
    knobs(0, 0, 0, 0, ReadyAlways);
    round_gap = 136;
    sel_every = 1;
    for (int fmt = 0; fmt < 2; fmt++) begin
      for (int src = 0; src < 3; src++) begin
        run_rounds(4, make_cfg(fmt[0], src, 0, 96));
      end
    end
    wait_idle("basic");
    check(got_drops == drops_before, "basic: a block was dropped with the port ready");
  endtask

  // rq, detect and zero and both egress counts leave the beamformer blocks as they are.
  task automatic t_rfi_bits();
    knobs(0, 0, 0, 10, ReadyAlways);
    round_gap = 136;
    for (int i = 0; i < 12; i++) begin
      start_round(with_rfi(make_cfg(i[1], i % 3, i[0], 96)), (i % 2) == 0, $urandom_range(15));
    end
    wait_idle("rfi_bits");
    check(got_drops == last_drops, "rfi_bits: a block was dropped with the port ready");
  endtask

  // Copies missing, late and stray, a busy port and short drain bounds.
  task automatic t_mixed(int drain);
    knobs(15, 10, 30, 15, ReadyBursts);
    round_gap = 60;
    sel_every = 1;
    for (int i = 0; i < 40; i++) begin
      start_round(make_cfg(1'($urandom_range(1)), $urandom_range(2), $urandom_range(1), drain),
                  $urandom_range(99) < 70, $urandom_range(15));
    end
    wait_idle($sformatf("mixed_%0d", drain));
  endtask

  // A dead source: every block waits for the drain bound and leaves with that source masked.
  task automatic t_dead_source();
    int masked_before = got_masked;
    knobs(0, 0, 0, 0, ReadyAlways);
    dead_src  = 2;
    round_gap = 136;
    sel_every = 1;
    run_rounds(6, make_cfg(0, 0, 0, 96));
    run_rounds(6, make_cfg(1, 1, 0, 40));
    wait_idle("dead_source");
    dead_src = -1;
    check(got_masked - masked_before == 12, $sformatf(
          "dead_source: %0d masked sources, expected 12", got_masked - masked_before));
  endtask

  // Copies after their block's release are discarded and leave the source masked.
  task automatic t_after_release();
    int masked_before = got_masked;
    knobs(0, 100, 0, 0, ReadyAlways);
    round_gap = 136;
    sel_every = 1;
    run_rounds(4, make_cfg(0, 2, 0, 30));
    run_rounds(4, make_cfg(1, 1, 1, 30));
    wait_idle("after_release");
    check(got_masked - masked_before == 4 * 4 + 4 * 8, $sformatf(
          "after_release: %0d masked sources, expected %0d", got_masked - masked_before, 48));
  endtask

  // A round held by a missing source and a long drain bound keeps its entry. The round 16 later
  // maps to the same entry and finds the ring with room, so only the held entry refuses it. Its
  // copies must be discarded, not written into the held block.
  task automatic t_entry_held();
    int drops_before = got_drops;
    knobs(0, 0, 0, 0, ReadyAlways);
    round_gap = 40;
    dead_src  = 1;
    start_round(make_cfg(0, 2, 0, 3000), 1'b1, 7);
    dead_src = -1;
    for (int i = 0; i < 15; i++) start_round(make_cfg(0, 2, 0, 3000), 1'b0, 0);
    start_round(make_cfg(0, 2, 0, 3000), 1'b1, 7);
    check(got_drops == drops_before + 1, "entry_held: the round on the held entry was not dropped");
    wait_idle("entry_held");
  endtask

  // B-1: a stalled beamformer. Rounds keep starting, every one selected, so the ring and the
  // table fill and later rounds are dropped. After the stall every block that leaves must match
  // its round, and every missing one is one drop.
  task automatic t_stall(int src_code, int stall, bit fmt4);
    int drops_before = got_drops;
    knobs(0, 0, 0, 0, ReadyStall);
    stall_left = stall;
    // about half the copy link's rate
    round_gap  = 10 * (P >> src_code);
    sel_every  = 1;
    run_rounds(stall / round_gap + 20, make_cfg(fmt4, src_code, 0, 96));
    wait_idle($sformatf("stall S code %0d, %0d cycles", src_code, stall));
    check(got_drops > drops_before, "stall: no block dropped");
  endtask

  // A layout change between rounds drops nothing with a beamformer that never stalls (B-4).
  task automatic t_layout();
    int drops_before = got_drops;
    knobs(0, 0, 0, 0, ReadyAlways);
    round_gap = 136;
    sel_every = 1;
    for (int i = 0; i < 24; i++) begin
      start_round(make_cfg(1'($urandom_range(1)), $urandom_range(2), $urandom_range(1), 96), 1'b1,
                  $urandom_range(15));
    end
    wait_idle("layout");
    check(got_drops == drops_before, "layout: a block was dropped at a layout change");
  endtask

  // Blocks leave in round order while the copies of several rounds arrive mixed.
  task automatic t_order();
    knobs(0, 0, 0, 0, ReadyRandom);
    round_gap   = 1;
    pick_window = 0;
    sel_every   = 1;
    run_rounds(6, make_cfg(0, 2, 0, 400));
    wait_idle("order");
  endtask

  // Reset in mid-traffic, then a selected round start in the first cycle after reset.
  task automatic t_reset();
    knobs(0, 0, 0, 10, ReadyRandom);
    round_gap = 40;
    sel_every = 1;
    run_rounds(6, make_cfg(1, 0, 0, 96));
    repeat (150) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    check(!m_axis_tvalid, "port valid in reset");
    repeat (2) @(posedge clk);
    flush();
    rst_n <= 1'b1;
    rnd_start <= 1'b1;
    rnd_num <= 8'(next_round);
    rnd_ts <= ts_base + 64'h1000;
    rnd_group <= 9'd3;
    rnd_cfg <= make_cfg(0, 1, 0, 96);
    act_cfg <= make_cfg(0, 1, 0, 96);
    bf_sel <= 1'b1;
    bf_j <= 4'd9;
    @(posedge clk);
    rnd_start <= 1'b0;
    bf_sel <= 1'b0;
    next_round++;
    @(posedge clk);
    run_rounds(3, make_cfg(0, 0, 0, 96));
    wait_idle("reset");
  endtask

  task automatic flush();
    exp_q.delete();
    exp_is_header.delete();
    blk_q.delete();
    pool.delete();
    late_store.delete();
    ontime_left.delete();
    delivered_at.delete();
    close_q.delete();
    vc_busy[0] = 0;
    vc_busy[1] = 0;
    exp_drops = got_drops;
    exp_masked = got_masked;
    got_headers = got_blocks;
    rounds_selected = got_blocks + got_drops;
  endtask

  task automatic report();
    $display("rounds %0d, selected %0d, blocks %0d, dropped %0d, beats %0d", rounds_started,
             rounds_selected, got_blocks, got_drops, beats);
    $display("tb_ejc_bf: %0d passed, %0d failed", n_pass, n_fail);
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    t_basic();
    t_rfi_bits();
    t_layout();
    t_dead_source();
    t_after_release();
    t_entry_held();
    t_mixed(96);
    t_mixed(10);
    t_order();
    t_stall(2, 4000, 0);
    t_stall(1, 4000, 1);
    t_stall(0, 6000, 0);
    // more than 256 rounds, so held entries meet rounds with the same round bits
    t_stall(2, 12000, 1);
    $display("rounds dropped on an entry held by a round with the same number: %0d", alias_drops);
    check(alias_drops > 0, "no round met a held entry with its own round number");
    t_reset();
    report();
    $finish;
  end

endmodule
