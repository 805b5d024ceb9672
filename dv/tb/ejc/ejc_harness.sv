// One egress tile's ejector, sequencer and requantizer with its cell sender, X-engine model and scoreboard.
`include "euf_defs.vh"

module ejc_harness
  import ejc_tb_pkg::*;
#(
    parameter int P = 16,
    parameter int TILE = 0,
    parameter int FLIT_W = 256
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    rnd_start,
    input  logic [  `EUF_RND_W-1:0] rnd_num,
    input  logic [   `EUF_TS_W-1:0] rnd_ts,
    input  logic [`EUF_GROUP_W-1:0] rnd_group,
    input  logic [  `EUF_CFG_W-1:0] rnd_cfg,
    input  logic                    rnd_close,
    input  logic [  `EUF_RND_W-1:0] rnd_close_num,
    input  logic [  `EUF_CFG_W-1:0] act_cfg,
    input  logic [  `EUF_CFG_W-1:0] pend_cfg,
    input  logic                    pend_armed,
    output logic                    busy_ntf
);

  localparam int LinkW = `EUF_LF_CTRL_W + FLIT_W;
  localparam int VnDepth = `EUF_VN0_DEPTH;
  localparam int MeshX = (P == 4) ? 2 : 4;
  localparam int ReadAheadCycles = 12;
  localparam logic [31:0] EntryDefault = `EUF_RT_DEFAULT;
  localparam int DecLineW = 4;

  int dec_delay = `EUF_DEC_DELAY;  // cycles from a release to its decision
  initial begin
    void'($value$plusargs("DEC_DELAY=%d", dec_delay));
    if (dec_delay < 1 || dec_delay > DecLineW) $fatal(1, "DEC_DELAY %0d out of 1 to %0d", dec_delay, DecLineW);
  end

  typedef struct {
    int rabs;
    int src;
    int j;
    int kind;
    logic [4:0][FLIT_W-1:0] flit;
  } cell_t;

  typedef struct {
    int rabs;
    int j;
  } block_t;

  // DUT
  logic [LinkW-1:0] ej_flit;
  logic [1:0] ej_credit;
  logic ejc_busy;
  logic seq_busy;
  logic rel_valid;
  logic rel_ready;
  logic [5:0] rel_base;
  logic rel_fmt;
  logic [1:0] rel_src_code;
  logic rel_egr_code;
  logic [P-1:0] rel_mask;
  logic [`EUF_TS_W-1:0] rel_ts;
  logic [`EUF_CHAN_W-1:0] rel_chan;
  logic rd_valid;
  logic rd_ready;
  logic [5:0] rd_cell;
  logic [1:0] rd_flit;
  logic [FLIT_W-1:0] rd_data;
  logic free_valid;
  logic [4:0] free_cells;
  logic ev_cell_recv;
  logic ev_late_cell;
  logic [4:0] masked_inc;
  logic obs_tail;
  logic [15:0] obs_tag;
  logic [`EUF_AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;
  logic [DecLineW-1:0] dec_line;
  logic eg_valid;
  logic eg_ready;
  logic [FLIT_W-1:0] eg_data;
  logic eg_last;
  logic eg_rq;
  logic eg_zero;
  logic [`EUF_RT_GAIN_W-1:0] eg_gain;
  logic [`EUF_SAT_W-1:0] sat_inc;
  logic requant_busy;

  euf_ejc #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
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
      .pend_cfg(pend_cfg),
      .pend_armed(pend_armed),
      .bf_sel(1'b0),
      .bf_j(4'd0),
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
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .ev_cell_recv(ev_cell_recv),
      .ev_late_cell(ev_late_cell),
      .masked_inc(masked_inc),
      .bf_slot(),
      .bf_drop(),
      .obs_tail(obs_tail),
      .obs_tag(obs_tag)
  );

  euf_seq #(
      .P(P),
      .FLIT_W(FLIT_W)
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
      .rel_rq(1'b0),
      .rel_zero(1'b0),
      .dec_valid(dec_line[dec_delay-1]),
      .dec_flag(1'b0),
      .dec_gain(EntryDefault[`EUF_RT_GAIN_LSB+:`EUF_RT_GAIN_W]),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .eg_valid(eg_valid),
      .eg_ready(eg_ready),
      .eg_data(eg_data),
      .eg_last(eg_last),
      .eg_rq(eg_rq),
      .eg_zero(eg_zero),
      .eg_gain(eg_gain),
      .m_axis_tdata(),
      .m_axis_tvalid(),
      .m_axis_tready(1'b0),
      .m_axis_tlast(),
      .bf_block(),
      .busy(seq_busy)
  );

  // Decisions of unflagged blocks at unity gain, at the decision delay of the channel table.
  // +DEC_DELAY=1 brings them a cycle early, ahead of the block's first flit, which the
  // sequencer's contract allows and which leaves the header waiting for that flit alone.
  always_ff @(posedge clk) begin
    if (!rst_n) dec_line <= '0;
    else dec_line <= {dec_line[DecLineW-2:0], rel_valid && rel_ready};
  end

  euf_requant #(
      .FLIT_W(FLIT_W)
  ) u_requant (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(eg_valid),
      .s_ready(eg_ready),
      .s_data(eg_data),
      .s_last(eg_last),
      .s_rq(eg_rq),
      .s_zero(eg_zero),
      .s_gain(eg_gain),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .sat_inc(sat_inc),
      .busy(requant_busy)
  );

  int cycle = 0;

  // SCENARIO KNOBS, set by the test
  int pct_missing = 0;
  int pct_late = 0;
  int pct_stray = 0;
  int pct_flit_idle = 0;
  int dead_src = -1;
  int at_release_src = -1;  // this source's cell is held for its block's forced release
  int at_release_offset = 0;  // head cycle relative to the first expired cycle
  int pick_window = 0;  // 0 picks from the whole pool, N from its N oldest cells
  int ready_mode = ReadyAlways;
  int ready_pct = 50;

  // RESULTS
  int n_pass = 0;
  int n_fail = 0;
  int n_printed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_printed < 40) begin
        $error("tile %0d: %s", TILE, what);
        n_printed++;
      end
    end
  endfunction

  // EXPECTED STREAM
  logic [`EUF_AXIS_W:0] exp_q[$];  // {tlast, tdata}
  int exp_is_header[$];
  block_t blk_q[$];
  cell_t pool[$];
  cell_t late_store[$];
  cell_t release_store[$];
  int ontime_left[int];
  int delivered_at[int];
  int exp_recv = 0;
  int exp_late = 0;
  int exp_masked = 0;
  int got_recv = 0;
  int got_late = 0;
  int got_masked = 0;
  int blocks_seen = 0;
  int rel_count = 0;
  int release_heads = 0;
  int release_hits = 0;

  function automatic int src_count(logic [`EUF_CFG_W-1:0] cfg);
    int code = int'(cfg[`EUF_CFG_SRC_LSB+:2]);
    return P >> ((code > 2) ? 2 : code);
  endfunction

  function automatic int egr_count(logic [`EUF_CFG_W-1:0] cfg);
    return P >> cfg[`EUF_CFG_EGR_BIT];
  endfunction

  function automatic logic [FLIT_W-1:0] random_flit();
    logic [FLIT_W-1:0] f;
    for (int w = 0; w < FLIT_W / 32; w++) begin
      f[32*w+:32] = $urandom;
    end
    return f;
  endfunction

  function automatic cell_t make_cell(int rabs, int src, int j, int kind,
                                      logic [`EUF_CFG_W-1:0] cfg, logic [`EUF_TS_W-1:0] ts,
                                      logic [`EUF_GROUP_W-1:0] grp);
    cell_t c;
    logic [FLIT_W-1:0] h;
    c.rabs = rabs;
    c.src = src;
    c.j = j;
    c.kind = kind;
    h = '0;
    h[`EUF_HF_DX_LSB+:2] = 2'(TILE % MeshX);
    h[`EUF_HF_DY_LSB+:2] = 2'(TILE / MeshX);
    h[`EUF_HF_SX_LSB+:2] = 2'(src % MeshX);
    h[`EUF_HF_SY_LSB+:2] = 2'(src / MeshX);
    h[`EUF_HF_RND_LSB+:8] = 8'(rabs);
    h[`EUF_HF_GRP_LSB+:9] = grp;
    h[`EUF_HF_J_LSB+:4] = 4'(j);
    h[`EUF_HF_FMT_BIT] = cfg[`EUF_CFG_FMT_BIT];
    h[`EUF_HF_SRC_LSB+:2] = cfg[`EUF_CFG_SRC_LSB+:2];
    h[`EUF_HF_EGR_BIT] = cfg[`EUF_CFG_EGR_BIT];
    h[`EUF_HF_TS_LSB+:64] = ts;
    c.flit[0] = h;
    for (int f = 1; f < 5; f++) begin
      c.flit[f] = random_flit();
    end
    return c;
  endfunction

  // Egress block as the data formats define it: a header beat, then for every time sample the
  // active sources in ascending order (8+8 beats 2t and 2t+1, 4+4 beat t, of the source's cell).
  task automatic expect_block(int rabs, int j, logic [`EUF_CFG_W-1:0] cfg, logic [`EUF_TS_W-1:0] ts,
                              logic [`EUF_GROUP_W-1:0] grp, logic [15:0] mask, cell_t cells[16]);
    logic [`EUF_AXIS_W-1:0] hdr;
    logic [`EUF_AXIS_W-1:0] beat;
    int s_count = src_count(cfg);
    bit fmt4 = cfg[`EUF_CFG_FMT_BIT];
    int times = fmt4 ? 8 : 4;
    int chan = 16 * int'(grp) + j;
    hdr = '0;
    hdr[`EUF_EH_TS_LSB+:64] = ts;
    hdr[`EUF_EH_CHAN_LSB+:13] = 13'(chan);
    hdr[`EUF_EH_MASK_LSB+:16] = mask;
    hdr[`EUF_EH_FMT_BIT] = fmt4;
    hdr[`EUF_EH_SRC_LSB+:2] = cfg[`EUF_CFG_SRC_LSB+:2];
    hdr[`EUF_EH_EGR_BIT] = cfg[`EUF_CFG_EGR_BIT];
    hdr[`EUF_EH_SYNC_LSB+:16] = `EUF_EH_SYNC;
    exp_q.push_back({1'b0, hdr});
    exp_is_header.push_back(1);
    blk_q.push_back('{rabs: rabs, j: j});
    for (int t = 0; t < times; t++) begin
      for (int s = 0; s < s_count; s++) begin
        for (int half = 0; half < (fmt4 ? 1 : 2); half++) begin
          int beat_idx = fmt4 ? t : 2 * t + half;
          logic [FLIT_W-1:0] fl = cells[s].flit[1+beat_idx/2];
          beat = mask[s] ? fl[(beat_idx%2)*128+:128] : '0;
          exp_q.push_back({(t == times - 1) && (s == s_count - 1) && (fmt4 || half == 1), beat});
          exp_is_header.push_back(0);
        end
      end
    end
  endtask

  // Plans one round at this tile: block expectations, cells to send and late or stray cells.
  task automatic plan_round(int rabs, logic [`EUF_CFG_W-1:0] cfg, logic [`EUF_TS_W-1:0] ts,
                            logic [`EUF_GROUP_W-1:0] grp);
    int s_count = src_count(cfg);
    int e_count = egr_count(cfg);
    cell_t cells[16];
    ontime_left[rabs]  = 0;
    delivered_at[rabs] = cycle;
    if (TILE < e_count) begin
      for (int b = 0; b < 16 / e_count; b++) begin
        int j = TILE + b * e_count;
        logic [15:0] mask = '0;
        for (int s = 0; s < s_count; s++) begin
          int roll = $urandom_range(99);
          int kind = (s == at_release_src) ? KindAtRelease :
              (roll < pct_missing || s == dead_src) ? KindMissing :
              (roll < pct_missing + pct_late) ? KindLate : KindOnTime;
          cells[s] = make_cell(rabs, s, j, kind, cfg, ts, grp);
          if (kind == KindOnTime) begin
            mask[s] = 1'b1;
            pool.push_back(cells[s]);
            ontime_left[rabs]++;
            exp_recv++;
          end else if (kind == KindLate) begin
            late_store.push_back(cells[s]);
            exp_late++;
          end else if (kind == KindAtRelease) begin
            release_store.push_back(cells[s]);
            exp_late++;
          end
        end
        exp_masked += s_count - $countones(mask);
        expect_block(rabs, j, cfg, ts, grp, mask, cells);
      end
    end

    // stray cells: a foreign round number, an inactive source or another tile's channel
    if ($urandom_range(99) < pct_stray) begin
      int pick = $urandom_range(2);
      cell_t c;
      if (pick == 0 || TILE >= e_count) begin
        c = make_cell(rabs + 128, 0, TILE % e_count, KindStray, cfg, ts, grp);
      end else if (pick == 1 && s_count < P) begin
        c = make_cell(rabs, P - 1, TILE, KindStray, cfg, ts, grp);
      end else begin
        c = make_cell(rabs, 0, (TILE + 1) % e_count, KindStray, cfg, ts, grp);
      end
      pool.push_back(c);
      exp_late++;
    end
  endtask

  // CELL SENDER
  // Two VCs, one flit per cycle, a new cell only into an empty VC as the router does.
  int credits[2];
  bit vc_busy[2];
  cell_t vc_cell[2];
  int vc_pos[2];
  int cells_sent = 0;

  // cells timed against the drain bound, sent on VC0 at a set tick
  cell_t timed_cell[$];
  int timed_due[$];
  int send_tick = 0;
  bit timed_head_out = 0;

  task automatic flush();
    exp_q.delete();
    exp_is_header.delete();
    blk_q.delete();
    pool.delete();
    late_store.delete();
    release_store.delete();
    timed_cell.delete();
    timed_due.delete();
    timed_head_out = 0;
    ontime_left.delete();
    delivered_at.delete();
    vc_busy[0] = 0;
    vc_busy[1] = 0;
    credits[0] = VnDepth;
    credits[1] = VnDepth;
    exp_recv   = got_recv;
    exp_late   = got_late;
    exp_masked = got_masked;
  endtask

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
      automatic bit timed_go;

      // The head of a held cell went out last cycle: note whether its block was released in
      // the same cycle, which is the case the head kill exists for.
      if (timed_head_out) begin
        release_heads++;
        if (rel_valid && rel_ready) release_hits++;
        timed_head_out = 0;
      end

      // A close starts the held cell's count: its block expires drain + 1 cycles after the
      // close cycle, which is the edge drain cycles from now.
      if (rnd_close) begin
        for (int k = release_store.size() - 1; k >= 0; k--) begin
          if (8'(release_store[k].rabs) == rnd_close_num) begin
            timed_due.push_back(
                send_tick + int'(act_cfg[`EUF_CFG_DRAIN_LSB+:16]) + at_release_offset);
            timed_cell.push_back(release_store[k]);
            release_store.delete(k);
          end
        end
      end
      timed_go = (timed_cell.size() > 0) && (timed_due[0] <= send_tick);
      if (timed_go) begin
        check(timed_due[0] == send_tick, "held cell due on a past tick");
        check(!vc_busy[0] && credits[0] == VnDepth, "VC0 not free for a held cell");
      end

      for (int v = 0; v < 2; v++) begin
        if (ej_credit[v]) begin
          credits[v]++;
        end
        if (timed_go && v == 0) begin
          continue;
        end
        if (!vc_busy[v] && credits[v] == VnDepth && pool.size() > 0 && $urandom_range(
                99
            ) < 70) begin
          automatic int span;
          automatic int k;
          span = (pick_window > 0 && pick_window < pool.size()) ? pick_window : pool.size();
          k = $urandom_range(span - 1);
          vc_cell[v] = pool[k];
          pool.delete(k);
          vc_busy[v] = 1;
          vc_pos[v]  = 0;
        end
      end
      n_ready = int'(vc_busy[0] && credits[0] > 0) + int'(vc_busy[1] && credits[1] > 0);
      if (timed_go) begin
        automatic logic [LinkW-1:0] f;
        f = '0;
        f[`EUF_LF_VALID] = 1'b1;
        f[`EUF_LF_HEAD] = 1'b1;
        f[LinkW-1:`EUF_LF_DATA] = timed_cell[0].flit[0];
        ej_flit <= f;
        credits[0]--;
        vc_cell[0] = timed_cell[0];
        vc_busy[0] = 1;
        vc_pos[0]  = 1;
        timed_cell.delete(0);
        timed_due.delete(0);
        timed_head_out = 1;
      end else if (n_ready == 0 || $urandom_range(99) < pct_flit_idle) begin
        ej_flit <= '0;
      end else begin
        automatic logic [LinkW-1:0] f;
        if (n_ready == 2) begin
          pick = $urandom_range(1);
        end else begin
          pick = (vc_busy[0] && credits[0] > 0) ? 0 : 1;
        end
        f = '0;
        f[`EUF_LF_VALID] = 1'b1;
        f[`EUF_LF_VN] = 1'b0;
        f[`EUF_LF_VC] = 1'(pick);
        f[`EUF_LF_HEAD] = (vc_pos[pick] == 0);
        f[`EUF_LF_TAIL] = (vc_pos[pick] == 4);
        f[LinkW-1:`EUF_LF_DATA] = vc_cell[pick].flit[vc_pos[pick]];
        ej_flit <= f;
        credits[pick]--;
        if (vc_pos[pick] == 4) begin
          vc_busy[pick] = 0;
          cells_sent++;
          if (vc_cell[pick].kind == KindOnTime) begin
            ontime_left[vc_cell[pick].rabs]--;
            delivered_at[vc_cell[pick].rabs] = cycle;
          end
        end else begin
          vc_pos[pick]++;
        end
      end
      send_tick++;
    end
  end

  // X-ENGINE
  int ready_run = 0;
  bit ready_level = 1;
  int stall_left = 0;

  task automatic start_stall(int cycles);
    stall_left = cycles;
  endtask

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
          if (stall_left > 0) begin
            stall_left--;
          end
          m_axis_tready <= (stall_left == 0);
        end
        default: m_axis_tready <= 1'b1;
      endcase
    end
  end

  // SCOREBOARD
  int beats = 0;
  int in_block = 0;
  int bubbles = 0;
  int first_beat_cycle = -1;
  int last_beat_cycle = -1;
  bit next_queued = 0;
  int rel_cycles[$];

  // A block released into an empty sequencer, timed while the X-engine stays ready
  int hdr_release = -1;
  int hdr_delay = 0;
  bit hdr_ready = 0;
  int hdr_timed = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (ev_cell_recv) got_recv++;
      if (ev_late_cell) got_late++;
      got_masked += int'(masked_inc);

      // A bubble is a cycle the X-engine would take a beat but none is offered, inside a block
      // or right after one when the next block was already queued.
      if (m_axis_tready && !m_axis_tvalid && (in_block != 0 || next_queued)) begin
        bubbles++;
        check(0, $sformatf("output bubble at cycle %0d", cycle));
      end
      next_queued = 0;

      // RELEASE TO HEADER
      // The interface specification fixes the time from a release to the header valid when no
      // earlier block is being sent and the X-engine is ready.
      if (hdr_release >= 0) begin
        hdr_ready = hdr_ready && m_axis_tready;
        if (m_axis_tvalid) begin
          if (hdr_ready) begin
            hdr_timed++;
            check(cycle - hdr_release == hdr_delay, $sformatf(
                  "header valid %0d cycles after its release at cycle %0d, expected %0d",
                  cycle - hdr_release, hdr_release, hdr_delay));
          end
          hdr_release = -1;
        end
      end
      if (rel_valid && rel_ready && hdr_release < 0 && in_block == 0 && rel_cycles.size() == 0 &&
          !m_axis_tvalid) begin
        automatic int srcs = P >> ((rel_src_code > 2) ? 2 : int'(rel_src_code));
        hdr_release = cycle;
        hdr_ready = m_axis_tready;
        hdr_delay = rel_fmt ? 5 + ((srcs < 6) ? srcs : 6) : 6;
      end

      if (rel_valid && rel_ready) begin
        rel_cycles.push_back(cycle);
        rel_count++;
      end

      if (m_axis_tvalid && m_axis_tready) begin
        beats++;
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        if (exp_q.size() == 0) begin
          check(0, $sformatf("unexpected beat %h", m_axis_tdata));
        end else begin
          automatic logic [`EUF_AXIS_W:0] e;
          automatic bit is_hdr;
          e = exp_q.pop_front();
          is_hdr = exp_is_header.pop_front() != 0;
          check(e[`EUF_AXIS_W-1:0] === m_axis_tdata, $sformatf(
                "beat data got %h exp %h (header %0d)", m_axis_tdata, e[`EUF_AXIS_W-1:0], is_hdr));
          check(e[`EUF_AXIS_W] === m_axis_tlast, "tlast position");
          if (is_hdr) begin
            automatic block_t b;
            b = blk_q.pop_front();
            if (rel_cycles.size() > 0) void'(rel_cycles.pop_front());
            blocks_seen++;
            in_block = 1;
            // its block is released, so its late cells may now be sent
            for (int k = late_store.size() - 1; k >= 0; k--) begin
              if (late_store[k].rabs == b.rabs && late_store[k].j == b.j) begin
                pool.push_back(late_store[k]);
                late_store.delete(k);
              end
            end
          end
          if (m_axis_tlast) begin
            in_block = 0;
            // a block released this far ahead has its first flits read by now
            next_queued = (rel_cycles.size() > 0) && (cycle - rel_cycles[0] >= ReadAheadCycles);
          end
        end
      end
    end else begin
      in_block = 0;
      next_queued = 0;
      rel_cycles.delete();
      hdr_release = -1;
    end
  end

  function automatic bit idle();
    return exp_q.size() == 0 && pool.size() == 0 && late_store.size() == 0 &&
        release_store.size() == 0 && timed_cell.size() == 0 && !vc_busy[0] &&
        !vc_busy[1] && !ejc_busy && !seq_busy && !requant_busy;
  endfunction

  // The tail is still a few cycles from the fill bitmap when it leaves the sender, three more
  // than the write stage because the fill waits for the power tree.
  function automatic bit round_delivered(int rabs);
    return !ontime_left.exists(rabs) || (ontime_left[rabs] == 0 && cycle - delivered_at[rabs] >= 7);
  endfunction

  task automatic final_checks(string name);
    $display("%s: %0d headers timed from their release", name, hdr_timed);
    check(exp_q.size() == 0, $sformatf("%s: %0d expected beats never came", name, exp_q.size()));
    check(got_recv == exp_recv, $sformatf(
          "%s: cells received %0d, expected %0d", name, got_recv, exp_recv));
    check(got_late == exp_late, $sformatf(
          "%s: late cells %0d, expected %0d", name, got_late, exp_late));
    check(got_masked == exp_masked, $sformatf(
          "%s: masked %0d, expected %0d", name, got_masked, exp_masked));
  endtask

endmodule
