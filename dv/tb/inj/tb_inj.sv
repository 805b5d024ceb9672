`include "euf_defs.vh"

module tb_inj #(
    parameter int TGT_HAS_BF = 1  // the target as at BF_TILE, or as at any other tile
);

  localparam int P = 16;
  localparam int TILE = 5;
  localparam int FLIT_W = 256;
  localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam int V1_W = `EUF_V1_W;
  localparam int MESH_X = 4;
  localparam int TILE_X = TILE % MESH_X;
  localparam int TILE_Y = TILE / MESH_X;
  localparam int D = `EUF_LF_DATA;
  localparam int LAT = `EUF_STG_RD_LAT;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int NUM_CNT = 16;

  // CLOCK, RESET, SCORE
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;
  int   cyc = 0;
  int   passed = 0;
  int   failed = 0;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("t=%0d cycle %0d: %s", $time, cyc, what);
    end
  endtask

  // DUT SIGNALS
  logic [`EUF_PHASE_W-1:0] phase;
  logic rnd_run;
  logic [3:0] rnd_slot;
  logic rnd_start;
  logic rnd_end;
  logic [`EUF_RND_W-1:0] rnd_num;
  logic [`EUF_TS_W-1:0] rnd_ts;
  logic [`EUF_GROUP_W-1:0] rnd_group;
  logic [`EUF_CFG_W-1:0] rnd_cfg;
  logic bf_sel;
  logic [3:0] bf_j;
  logic cfg_activate;
  logic commit_win;
  wire done;
  wire tbl_bad;
  wire stg_rd_req;
  wire [`EUF_GROUP_W-1:0] stg_rd_group;
  wire [`EUF_TS_W-1:0] stg_rd_ts;
  wire [3:0] stg_rd_cell;
  logic stg_rsp_valid;
  logic stg_rsp_hit;
  logic stg_rsp_last;
  logic [511:0] stg_rsp_data;
  wire [LNK_W-1:0] loc_flit;
  wire [`EUF_LA_W-1:0] loc_la;
  logic [`EUF_CR_W-1:0] loc_credit;
  logic v1_req_valid;
  logic [V1_W-1:0] v1_req_data;
  wire v1_req_ready;
  wire v1_rsp_valid;
  wire [V1_W-1:0] v1_rsp_data;
  wire v1_rsp_ready;
  wire sched_wr_en;
  wire [3:0] sched_wr_idx;
  wire [3:0] sched_wr_val;
  wire [63:0] sched_shadow;
  wire [63:0] sched_active;
  wire ev_cell_sent;
  wire busy;
  wire obs_head;
  wire [15:0] obs_tag;
  logic [LNK_W-1:0] tgt_flit;
  wire tgt_credit;
  logic [`EUF_EV_W-1:0] ev;
  logic [`EUF_SAT_W-1:0] sat_inc;  // clipped components, no table behind the target here
  logic [2:0] hops;
  logic [2:0] bypass;
  logic [4:0] masked_inc;
  logic [2:0] fork_inc;
  logic ev_bf_block;
  logic ev_bf_drop;
  logic [4:0] bf_masked_inc;
  wire [`EUF_IRQ_W-1:0] ev_irq;

  euf_inj #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
  ) u_inj (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .rnd_run(rnd_run),
      .rnd_slot(rnd_slot),
      .rnd_start(rnd_start),
      .rnd_end(rnd_end),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .bf_sel(bf_sel),
      .bf_j(bf_j),
      .rnd_cfg(rnd_cfg),
      .act_cfg(rnd_cfg),
      .cfg_activate(cfg_activate),
      .commit_win(commit_win),
      .done(done),
      .tbl_bad(tbl_bad),
      .stg_rd_req(stg_rd_req),
      .stg_rd_group(stg_rd_group),
      .stg_rd_ts(stg_rd_ts),
      .stg_rd_cell(stg_rd_cell),
      .stg_rsp_valid(stg_rsp_valid),
      .stg_rsp_hit(stg_rsp_hit),
      .stg_rsp_last(stg_rsp_last),
      .stg_rsp_data(stg_rsp_data),
      .loc_flit(loc_flit),
      .loc_la(loc_la),
      .loc_credit(loc_credit),
      .v1_req_valid(v1_req_valid),
      .v1_req_data(v1_req_data),
      .v1_req_ready(v1_req_ready),
      .v1_rsp_valid(v1_rsp_valid),
      .v1_rsp_data(v1_rsp_data),
      .v1_rsp_ready(v1_rsp_ready),
      .sched_wr_en(sched_wr_en),
      .sched_wr_idx(sched_wr_idx),
      .sched_wr_val(sched_wr_val),
      .sched_shadow(sched_shadow),
      .sched_active(sched_active),
      .ev_cell_sent(ev_cell_sent),
      .busy(busy),
      .obs_head(obs_head),
      .obs_tag(obs_tag)
  );

  euf_tgt #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W),
      .HAS_BF(TGT_HAS_BF)
  ) u_tgt (
      .clk(clk),
      .rst_n(rst_n),
      .v1_req_flit(tgt_flit),
      .v1_req_credit(tgt_credit),
      .v1_rsp_valid(v1_rsp_valid),
      .v1_rsp_data(v1_rsp_data),
      .v1_rsp_ready(v1_rsp_ready),
      .ev(ev),
      .hops(hops),
      .bypass(bypass),
      .masked_inc(masked_inc),
      .sat_inc(sat_inc),
      .fork_inc(fork_inc),
      .ev_bf_block(ev_bf_block),
      .ev_bf_drop(ev_bf_drop),
      .bf_masked_inc(bf_masked_inc),
      .sched_wr_en(sched_wr_en),
      .sched_wr_idx(sched_wr_idx),
      .sched_wr_val(sched_wr_val),
      .sched_shadow(sched_shadow),
      .sched_active(sched_active),
      .tbl_req_valid(),
      .tbl_req_write(),
      .tbl_req_entry(),
      .tbl_req_wdata(),
      .tbl_rsp_valid(1'b0),
      .tbl_rsp_rdata(32'd0),
      .ev_irq(ev_irq)
  );

  // HELPERS
  // Every table leaves reset with the tile's row of the reference schedule.
  `include "euf_ref_sched.svh"

  function automatic logic [63:0] reset_table(input int tile);
    logic [63:0] t;
    for (int k = 0; k < 16; k++) t[k*4+:4] = 4'(RefSched[tile][k]);
    return t;
  endfunction

  function automatic logic [511:0] pattern(input logic [63:0] ts, input logic [8:0] grp,
                                           input logic [3:0] j, input int word);
    logic [511:0] w;
    for (int i = 0; i < 16; i++) begin
      w[i*32+:32] = {ts[7:0], grp[6:0], j, 1'(word), 4'(i), 8'hA5};
    end
    return w;
  endfunction

  function automatic logic [2:0] xy_port(input int dx, input int dy);
    if (dx > TILE_X) return `EUF_PORT_E;
    if (dx < TILE_X) return `EUF_PORT_WEST;
    if (dy > TILE_Y) return `EUF_PORT_S;
    if (dy < TILE_Y) return `EUF_PORT_N;
    return `EUF_PORT_L;
  endfunction

  // MODE MODEL
  // A scripted stand-in for the round controller. It starts a queued round in the window of
  // the last slot or any later window where done was seen in phase 0.
  typedef struct {
    logic [7:0]  num;
    logic [63:0] ts;
    logic [8:0]  group;
    logic        fmt;
    logic [1:0]  src;
    logic        egr;
    bit          activate;
    bit          bf_sel;
    logic [3:0]  bf_j;
  } round_t;

  // The selection is valid only in the rnd_start cycle. With bf_scramble set the stand-in
  // drives random values in every other cycle, so a kind taken outside rnd_start shows.
  bit bf_scramble;

  function automatic logic [1:0] cell_kind(input round_t r, input logic [3:0] j);
    return (r.bf_sel && j == r.bf_j) ? `EUF_KIND_COPY : `EUF_KIND_NORMAL;
  endfunction

  round_t round_q[$];
  round_t cur_round;
  logic done_q;
  bit open_round;
  int lost_windows;  // windows with a queued round and no done
  int rounds_started;
  int round_start_cyc;
  int start_log[$];  // cycle of every round start
  int commit_req_cnt;
  int commit_ack_cnt;
  logic [63:0] tb_shadow;
  logic [63:0] tb_pending;
  logic [63:0] tb_active;
  logic [63:0] round_tbl;
  bit cur_src_active;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      rnd_run <= 1'b0;
      rnd_slot <= '0;
      rnd_start <= 1'b0;
      rnd_end <= 1'b0;
      rnd_num <= '0;
      rnd_ts <= '0;
      rnd_group <= '0;
      rnd_cfg <= '0;
      bf_sel <= 1'b0;
      bf_j <= '0;
      cfg_activate <= 1'b0;
      commit_win <= 1'b0;
      done_q <= 1'b0;
      open_round <= 1'b0;
      tb_pending <= reset_table(TILE);
      tb_active <= reset_table(TILE);
      cur_src_active <= 1'b0;
      commit_ack_cnt <= commit_req_cnt;
    end else begin
      phase <= phase + 1'b1;
      rnd_start <= 1'b0;
      cfg_activate <= 1'b0;
      commit_win <= 1'b0;
      rnd_end <= rnd_run && rnd_slot == 15 && phase == 6;
      if (bf_scramble) begin
        bf_sel <= 1'($urandom);
        bf_j   <= 4'($urandom);
      end
      if (phase == 0) done_q <= done;
      if (phase == 7) begin
        automatic bit last = rnd_run && rnd_slot == 15;
        automatic bit deciding = last || !rnd_run;
        automatic bit start = deciding && done_q && round_q.size() > 0;
        if (rnd_run && !last) rnd_slot <= rnd_slot + 1'b1;
        if (last) open_round <= !done_q;
        else if (!rnd_run && open_round && done_q) open_round <= 1'b0;
        if (deciding && !done_q && round_q.size() > 0) lost_windows <= lost_windows + 1;
        if (start) begin
          automatic round_t r = round_q.pop_front();
          automatic logic [`EUF_CFG_W-1:0] c = '0;
          c[`EUF_CFG_RUN_BIT] = 1'b1;
          c[`EUF_CFG_FMT_BIT] = r.fmt;
          c[`EUF_CFG_SRC_LSB+:2] = r.src;
          c[`EUF_CFG_EGR_BIT] = r.egr;
          rnd_run <= 1'b1;
          rnd_slot <= '0;
          rnd_start <= 1'b1;
          rnd_num <= r.num;
          rnd_ts <= r.ts;
          rnd_group <= r.group;
          rnd_cfg <= c;
          bf_sel <= r.bf_sel;
          bf_j <= r.bf_j;
          cur_round <= r;
          cur_src_active <= TILE < (P >> r.src);
          rounds_started <= rounds_started + 1;
          round_start_cyc <= cyc + 1;
          start_log.push_back(cyc + 1);
          if (r.activate) begin
            cfg_activate <= 1'b1;
            tb_active <= tb_pending;
            round_tbl <= tb_pending;
          end else begin
            round_tbl <= tb_active;
          end
        end else if (last) begin
          rnd_run <= 1'b0;
        end
        if (commit_req_cnt != commit_ack_cnt) begin
          commit_win <= 1'b1;
          tb_pending <= tb_shadow;
          commit_ack_cnt <= commit_ack_cnt + 1;
        end
      end
    end
  end

  // STAGING MODEL
  // Answers every read after the fixed latency with a pattern cell, or a miss for the
  // channel offsets in miss_mask or at the random miss rate.
  typedef struct {
    round_t r;
    logic [3:0] j;
    logic [511:0] w0;
    logic [511:0] w1;
    int head_at;  // cycle of the head flit on a free network
  } cell_t;

  cell_t exp_cells[$];
  logic [15:0] miss_mask;
  int miss_pct;
  bit strict_timing;
  int nreq;  // reads of the current round
  int hits_total;
  int rsp_at;  // cycle of the first response beat, or -1
  int last_req_cyc;
  bit rd_hit[16];  // per read of the current round
  int rd_rsp[16];  // cycle of its first response beat
  int rd_hidx[16];  // its place among all hits since reset

  // Slot 0 carries the reads of slots 0 and 1, four cycles apart, and slot k the read of
  // slot k + 1. The first cell launches with its first word and the others at phase 0.
  function automatic int read_cycle(input int start, input int n);
    if (n == 0) return start + 1;
    if (n == 1) return start + 5;
    return start + 8 * (n - 1) + 1;
  endfunction

  function automatic int head_cycle(input int start, input int n);
    if (n == 0) return read_cycle(start, 0) + LAT + 2;
    return start + 8 * n + 2;
  endfunction
  bit rsp_hit;
  logic [511:0] rsp_w0;
  logic [511:0] rsp_w1;

  always @(posedge clk) begin
    if (!rst_n) begin
      stg_rsp_valid <= 1'b0;
      stg_rsp_hit <= 1'b0;
      stg_rsp_last <= 1'b0;
      nreq <= 0;
      hits_total <= 0;
      rsp_at <= -1;
      last_req_cyc <= -100;
      exp_cells.delete();
    end else begin
      if (rnd_start) nreq <= 0;
      if (stg_rd_req) begin
        automatic int n = rnd_start ? 0 : nreq;
        automatic bit miss = miss_mask[stg_rd_cell] || ($urandom_range(99) < miss_pct);
        automatic cell_t cl;
        check(cur_src_active, "read from an inactive source");
        check(n < 16, "more than 16 reads in a round");
        check(stg_rd_group == cur_round.group && stg_rd_ts == cur_round.ts,
              "read carries the round's group and timestamp");
        check(stg_rd_cell == round_tbl[n*4+:4], $sformatf(
              "read %0d asks for cell %0d, table says %0d", n, stg_rd_cell, round_tbl[n*4+:4]));
        check(cyc >= read_cycle(round_start_cyc, n), $sformatf(
              "read %0d at cycle %0d, earlier than %0d", n, cyc, read_cycle(round_start_cyc, n)));
        check(cyc >= last_req_cyc + 4, "reads at least four cycles apart");
        check(rsp_at < 0 || cyc > rsp_at + 1, "read behind an open response");
        if (strict_timing) begin
          check(cyc == read_cycle(round_start_cyc, n), $sformatf(
                "read %0d at cycle %0d, expected %0d", n, cyc, read_cycle(round_start_cyc, n)));
        end
        nreq <= n + 1;
        last_req_cyc <= cyc;
        rsp_at <= cyc + LAT;
        if (n < 16) begin
          rd_hit[n]  <= !miss;
          rd_rsp[n]  <= cyc + LAT;
          rd_hidx[n] <= hits_total;
        end
        rsp_hit <= !miss;
        rsp_w0  <= pattern(stg_rd_ts, stg_rd_group, stg_rd_cell, 0);
        rsp_w1  <= pattern(stg_rd_ts, stg_rd_group, stg_rd_cell, 1);
        if (!miss) begin
          cl.r = cur_round;
          cl.j = stg_rd_cell;
          cl.w0 = pattern(stg_rd_ts, stg_rd_group, stg_rd_cell, 0);
          cl.w1 = pattern(stg_rd_ts, stg_rd_group, stg_rd_cell, 1);
          cl.head_at = head_cycle(round_start_cyc, n);
          exp_cells.push_back(cl);
          hits_total <= hits_total + 1;
        end
      end
      stg_rsp_valid <= 1'b0;
      stg_rsp_hit   <= 1'b0;
      stg_rsp_last  <= 1'b0;
      stg_rsp_data  <= 'x;
      if (rsp_at >= 0 && cyc + 1 == rsp_at) begin
        stg_rsp_valid <= 1'b1;
        stg_rsp_hit   <= rsp_hit;
        stg_rsp_last  <= !rsp_hit;
        stg_rsp_data  <= rsp_hit ? rsp_w0 : 'x;
      end else if (rsp_at >= 0 && cyc + 1 == rsp_at + 1 && rsp_hit) begin
        stg_rsp_valid <= 1'b1;
        stg_rsp_hit   <= 1'b1;
        stg_rsp_last  <= 1'b1;
        stg_rsp_data  <= rsp_w1;
      end
    end
  end

  // SINK AND ROUTER MODEL
  // Flits wait in a per-VC occupancy count and leave with a credit at drain_pct per cycle,
  // with stall bursts when stall_on is set.
  logic [V1_W-1:0] exp_v1_req[$];
  logic [V1_W-1:0] exp_v1_rsp[$];
  int drain_pct;
  bit stall_on;
  int stall_left;
  int occ[4];
  int la_vn0[2];
  int cr_vn0[2];
  int heads_la;
  int heads_seen;
  int body_left;
  cell_t cur_cell;
  int done_checks;
  int v1_between_cells;
  bit hold_on;  // the router takes no VN0 flit
  int last_done_hi;  // phase 0 of a last slot at an active source
  int last_done_lo;
  int done_low_vc;  // cell held and due, no empty VC
  bit la_valid_prev;
  logic [1:0] la_kind_prev;  // kind of the lookahead one cycle ahead of this flit
  int kind_copy_heads;

  function automatic bit cell_started(input int n, input int heads_now);
    if (n >= nreq) return 1'b0;
    if (rd_hit[n]) return heads_now > rd_hidx[n];
    return rd_rsp[n] < cyc;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      loc_credit <= '0;
      for (int b = 0; b < 4; b++) occ[b] = 0;
      la_vn0[0]  = 0;
      la_vn0[1]  = 0;
      cr_vn0[0]  = 0;
      cr_vn0[1]  = 0;
      heads_la   = 0;
      heads_seen = 0;
      body_left  = 0;
      stall_left = 0;
      la_valid_prev = 1'b0;
      la_kind_prev = '0;
    end else begin
      automatic bit la_v = loc_la[`EUF_LA_VALID];
      automatic bit la_vn = loc_la[`EUF_LA_VN];
      automatic bit la_vc = loc_la[`EUF_LA_VC];
      automatic bit la_hd = loc_la[`EUF_LA_HEAD];
      automatic logic [`EUF_CR_W-1:0] cr = '0;

      // done against its definition, in phase 0
      if (phase == 0) begin
        automatic int heads_now = heads_la + ((la_v && !la_vn && la_hd) ? 1 : 0);
        automatic int out0 = la_vn0[0] + ((la_v && !la_vn && !la_vc) ? 1 : 0) - cr_vn0[0];
        automatic int out1 = la_vn0[1] + ((la_v && !la_vn && la_vc) ? 1 : 0) - cr_vn0[1];
        automatic bit vc_free = (out0 == 0 || out1 == 0);
        automatic int k = int'(rnd_slot);
        automatic bit exp;
        if (rnd_start && TILE < (P >> rnd_cfg[`EUF_CFG_SRC_LSB+:2])) begin
          // the round's first cell is only being read
          exp = 1'b0;
        end else if (rnd_run && cur_src_active && !rnd_start) begin
          automatic bit late = 1'b0;
          automatic bit held;
          for (int n = 0; n < k; n++) if (!cell_started(n, heads_now)) late = 1'b1;
          held = (k < nreq) && (rd_rsp[k] < cyc) && !cell_started(k, heads_now);
          if (k < nreq && !rd_hit[k]) held = (rd_rsp[k] < cyc);
          exp = !late && held && (!rd_hit[k] || vc_free);
          if (!late && held && rd_hit[k] && !vc_free) done_low_vc++;
          if (k == 15) begin
            if (done) last_done_hi++;
            else last_done_lo++;
          end
        end else begin
          exp = (!cur_src_active || nreq == 16) && (heads_now == hits_total) &&
              (rsp_at < cyc) && !stg_rd_req;
        end
        check(done == exp, $sformatf(
              "done %0d, expected %0d (slot %0d, reads %0d)", done, exp, rnd_slot, nreq));
        done_checks++;
      end

      // lookahead bookkeeping
      if (la_v && !la_vn) la_vn0[la_vc]++;
      if (la_v && !la_vn && la_hd) heads_la++;
      for (int b = 0; b < 2; b++) if (loc_credit[b]) cr_vn0[b]++;

      // flit contents
      if (loc_flit[`EUF_LF_VALID]) begin
        automatic bit vn = loc_flit[`EUF_LF_VN];
        automatic bit vc = loc_flit[`EUF_LF_VC];
        automatic logic [FLIT_W-1:0] data = loc_flit[D+:FLIT_W];
        occ[{vn, vc}]++;
        check(occ[{vn, vc}] <= (vn ? `EUF_VN1_DEPTH : `EUF_VN0_DEPTH), "router buffer overrun");
        check(la_valid_prev, "flit without a lookahead in the cycle before");
        if (vn) begin
          check(la_kind_prev == `EUF_KIND_NORMAL, "VN1 lookahead with a kind");
          check(body_left == 0, "VN1 flit inside a cell");
          if (body_left == 0 && heads_seen > 0) v1_between_cells++;
          if (!vc) begin
            check(exp_v1_req.size() > 0, "unexpected VN1 request flit");
            if (exp_v1_req.size() > 0) begin
              automatic logic [V1_W-1:0] e = exp_v1_req.pop_front();
              check(data == {{(FLIT_W - V1_W) {1'b0}}, e}, $sformatf(
                    "VN1 request flit %h, expected %h", data[V1_W-1:0], e));
            end
          end else begin
            check(exp_v1_rsp.size() > 0, "unexpected VN1 response flit");
            if (exp_v1_rsp.size() > 0) begin
              automatic logic [V1_W-1:0] e = exp_v1_rsp.pop_front();
              check(data == {{(FLIT_W - V1_W) {1'b0}}, e}, $sformatf(
                    "VN1 response flit %h, expected %h", data[V1_W-1:0], e));
            end
          end
        end else if (loc_flit[`EUF_LF_HEAD]) begin
          check(exp_cells.size() > 0, "head with no cell read");
          check(obs_head && ev_cell_sent, "obs_head and ev_cell_sent with the head");
          if (exp_cells.size() > 0) begin
            automatic cell_t cl = exp_cells.pop_front();
            automatic int e = (cl.r.egr ? P / 2 : P);
            automatic int dt = int'(cl.j) % e;
            automatic logic [FLIT_W-1:0] h = '0;
            if (strict_timing) begin
              check(cyc == cl.head_at, $sformatf(
                    "head of cell j=%0d at cycle %0d, expected %0d", cl.j, cyc, cl.head_at));
            end
            h[`EUF_HF_DX_LSB+:2] = 2'(dt % MESH_X);
            h[`EUF_HF_DY_LSB+:2] = 2'(dt / MESH_X);
            h[`EUF_HF_SX_LSB+:2] = 2'(TILE_X);
            h[`EUF_HF_SY_LSB+:2] = 2'(TILE_Y);
            h[`EUF_HF_RND_LSB+:8] = cl.r.num;
            h[`EUF_HF_GRP_LSB+:9] = cl.r.group;
            h[`EUF_HF_J_LSB+:4] = cl.j;
            h[`EUF_HF_FMT_BIT] = cl.r.fmt;
            h[`EUF_HF_SRC_LSB+:2] = cl.r.src;
            h[`EUF_HF_EGR_BIT] = cl.r.egr;
            h[`EUF_HF_TS_LSB+:64] = cl.r.ts;
            h[`EUF_HF_KIND_LSB+:2] = cell_kind(cl.r, cl.j);
            check(la_kind_prev == cell_kind(cl.r, cl.j), $sformatf(
                  "head lookahead kind %0d for cell j=%0d of round %0d, expected %0d",
                  la_kind_prev, cl.j, cl.r.num, cell_kind(cl.r, cl.j)));
            if (cell_kind(cl.r, cl.j) == `EUF_KIND_COPY) kind_copy_heads++;
            check(data == h, $sformatf("head flit %h, expected %h", data[127:0], h[127:0]));
            check(obs_tag == {cl.r.num, 4'(TILE), cl.j}, "obs_tag");
            cur_cell = cl;
          end
          heads_seen++;
          body_left = 4;
        end else begin
          automatic int f = 4 - body_left;
          automatic logic [511:0] w = (f < 2) ? cur_cell.w0 : cur_cell.w1;
          check(body_left > 0, "payload flit outside a cell");
          check(la_kind_prev == cell_kind(cur_cell.r, cur_cell.j), $sformatf(
                "payload lookahead kind %0d for cell j=%0d of round %0d", la_kind_prev,
                cur_cell.j, cur_cell.r.num));
          check(data == w[(f%2)*256+:256], $sformatf("payload flit %0d of cell j=%0d", f, cur_cell.j
                ));
          check(loc_flit[`EUF_LF_TAIL] == (f == 3), "tail on the fourth payload flit");
          if (body_left > 0) body_left--;
        end
      end else begin
        check(!obs_head && !ev_cell_sent, "obs_head only with a head");
      end

      la_valid_prev = la_v;
      la_kind_prev  = loc_la[`EUF_LA_KIND_LSB+:2];

      // drain with credits
      if (stall_on && stall_left == 0 && $urandom_range(99) < 3) stall_left = $urandom_range(40, 5);
      if (stall_left > 0) stall_left--;
      for (int b = 0; b < 4; b++) begin
        if (occ[b] > 0 && stall_left == 0 && !(hold_on && b < 2) && $urandom_range(
                99
            ) < drain_pct) begin
          occ[b]--;
          cr[b] = 1'b1;
        end
      end
      loc_credit <= cr;
    end
  end

  // VN1 REQUEST SOURCE
  bit v1_src_on;
  int v1_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      v1_req_valid <= 1'b0;
      v1_req_data  <= '0;
    end else begin
      if (v1_req_valid && v1_req_ready) begin
        automatic logic [V1_W-1:0] e = v1_req_data;
        e[`EUF_HF_SX_LSB+:2] = 2'(TILE_X);
        e[`EUF_HF_SY_LSB+:2] = 2'(TILE_Y);
        exp_v1_req.push_back(e);
        v1_sent++;
      end
      if (!(v1_req_valid && !v1_req_ready)) begin
        if (v1_src_on && $urandom_range(99) < 30) begin
          v1_req_valid <= 1'b1;
          v1_req_data  <= V1_W'({$urandom, $urandom});
        end else begin
          v1_req_valid <= 1'b0;
        end
      end
    end
  end

  // EVENT SOURCE AND COUNTER MODEL
  bit ev_on;
  int force_cyc;
  logic [31:0] tb_cnt[NUM_CNT];
  logic [31:0] tb_bf_cnt[4];  // FORKS, BF_BLOCKS, BF_DROPPED, BF_MASKED
  logic [`EUF_IRQ_W-1:0] exp_irq;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev <= '0;
      hops <= '0;
      bypass <= '0;
      masked_inc <= '0;
      sat_inc <= '0;
      fork_inc <= '0;
      ev_bf_block <= 1'b0;
      ev_bf_drop <= 1'b0;
      bf_masked_inc <= '0;
      exp_irq <= '0;
      for (int i = 0; i < NUM_CNT; i++) tb_cnt[i] = '0;
      for (int i = 0; i < 4; i++) tb_bf_cnt[i] = '0;
    end else begin
      automatic logic [`EUF_EV_W-1:0] e = '0;
      automatic logic [2:0] h = '0;
      automatic logic [2:0] b = '0;
      automatic logic [4:0] m = '0;
      automatic logic [`EUF_SAT_W-1:0] sat = '0;
      automatic logic [2:0] bfe = '0;
      automatic logic [2:0] forks = '0;
      automatic logic [4:0] bfm = '0;

      // count what the target saw this cycle
      check(ev_irq == exp_irq, "ev_irq follows the events");
      exp_irq <= '0;
      exp_irq[`EUF_IRQ_LATE] <= ev[`EUF_EV_LATE];
      exp_irq[`EUF_IRQ_OVERFLOW] <= ev[`EUF_EV_OVERFLOW];
      exp_irq[`EUF_IRQ_MASKED] <= |masked_inc;
      exp_irq[`EUF_IRQ_HDR_ERR] <= ev[`EUF_EV_HDR_ERR];
      exp_irq[`EUF_IRQ_LINK_DOWN] <= ev[`EUF_EV_LINK_DOWN];
      exp_irq[`EUF_IRQ_RFI] <= ev[`EUF_EV_DETECTED] | ev[`EUF_EV_FORCED];
      exp_irq[`EUF_IRQ_BF_DROP] <= TGT_HAS_BF != 0 && ev_bf_drop;
      tb_bf_cnt[0] += 32'(fork_inc);
      if (TGT_HAS_BF != 0) begin
        tb_bf_cnt[1] += 32'(ev_bf_block);
        tb_bf_cnt[2] += 32'(ev_bf_drop);
        tb_bf_cnt[3] += 32'(bf_masked_inc);
      end
      tb_cnt[0] += 32'(ev[`EUF_EV_CELL_SENT]);
      tb_cnt[1] += 32'(ev[`EUF_EV_CELL_RECV]);
      tb_cnt[2] += 32'(bypass);
      tb_cnt[3] += 32'(hops);
      tb_cnt[4] += 32'(ev[`EUF_EV_LATE]);
      tb_cnt[5] += 32'(ev[`EUF_EV_OVERFLOW]);
      tb_cnt[6] += 32'(masked_inc);
      tb_cnt[7] += 32'(ev[`EUF_EV_GAP]);
      tb_cnt[8] += 32'(ev[`EUF_EV_DUP]);
      tb_cnt[9] += 32'(ev[`EUF_EV_HDR_ERR]);
      tb_cnt[10] += 32'(ev[`EUF_EV_LINK_DOWN]);
      tb_cnt[11] += 32'(ev[`EUF_EV_LATE_CELL]);
      tb_cnt[12] += 32'(ev[`EUF_EV_LEN_ERR]);
      tb_cnt[13] += 32'(ev[`EUF_EV_DETECTED]);
      tb_cnt[14] += 32'(ev[`EUF_EV_FORCED]);
      tb_cnt[15] += 32'(sat_inc);

      // drive the next cycle
      if (ev_on) begin
        for (int i = 0; i < `EUF_EV_W; i++) e[i] = ($urandom_range(99) < 20);
        h = 3'($urandom_range(5));
        b = 3'($urandom_range(int'(h)));
        m = ($urandom_range(99) < 10) ? 5'($urandom_range(16)) : 5'd0;
        sat = ($urandom_range(99) < 10) ? `EUF_SAT_W'($urandom_range(32)) : '0;
        for (int i = 0; i < 3; i++) bfe[i] = ($urandom_range(99) < 20);
        forks = bfe[0] ? 3'($urandom_range(1, 5)) : 3'd0;
        bfm = ($urandom_range(99) < 10) ? 5'($urandom_range(16)) : 5'd0;
      end
      if (cyc + 1 == force_cyc) begin
        e = '1;
        h = 3'd5;
        b = 3'd4;
        m = 5'd16;
        sat = `EUF_SAT_W'(32);
        bfe = '1;
        forks = 3'd5;
        bfm = 5'd16;
      end
      ev <= e;
      hops <= h;
      bypass <= b;
      masked_inc <= m;
      sat_inc <= sat;
      fork_inc <= forks;
      ev_bf_block <= bfe[1];
      ev_bf_drop <= bfe[2];
      bf_masked_inc <= bfm;
    end
  end

  // TARGET REQUEST DRIVER
  // Plays the router's local output toward the target, one flit per cycle while it has credit.
  // rst_hold leads rst_n by one cycle, so a request can land in the first cycle after reset.
  logic [V1_W-1:0] tgt_req_q[$];
  int tgt_out;
  bit rst_hold;

  always @(posedge clk) begin
    if (rst_hold) begin
      tgt_flit <= '0;
      tgt_out = 0;
    end else begin
      automatic logic [LNK_W-1:0] f = '0;
      if (tgt_credit) tgt_out--;
      if (tgt_req_q.size() > 0 && tgt_out < `EUF_VN1_DEPTH) begin
        f[`EUF_LF_VALID] = 1'b1;
        f[`EUF_LF_VN] = 1'b1;
        f[`EUF_LF_HEAD] = 1'b1;
        f[`EUF_LF_TAIL] = 1'b1;
        f[D+:V1_W] = tgt_req_q.pop_front();
        tgt_out++;
      end
      tgt_flit <= f;
    end
  end

  function automatic logic [V1_W-1:0] v1_flit(input logic [1:0] op, input logic [7:0] addr,
                                              input logic [31:0] data, input int src_x,
                                              input int src_y, input bit err);
    logic [V1_W-1:0] f;
    f = '0;
    f[`EUF_HF_DX_LSB+:2] = 2'(TILE_X);
    f[`EUF_HF_DY_LSB+:2] = 2'(TILE_Y);
    f[`EUF_HF_SX_LSB+:2] = 2'(src_x);
    f[`EUF_HF_SY_LSB+:2] = 2'(src_y);
    f[`EUF_V1_OP_LSB+:2] = op;
    f[`EUF_V1_ERR_BIT] = err;
    f[`EUF_V1_ADDR_LSB+:8] = addr;
    f[`EUF_V1_DATA_LSB+:32] = data;
    return f;
  endfunction

  // Send one request and queue the response it must produce. The response's destination is
  // the requester, and the injector stamps this tile as its source.
  task automatic tgt_send(input logic [1:0] op, input logic [7:0] addr, input logic [31:0] wdata,
                          input bit exp_err, input logic [31:0] exp_data);
    logic [V1_W-1:0] rsp;
    int sx = $urandom_range(3);
    int sy = $urandom_range(3);
    rsp = '0;
    rsp[`EUF_HF_DX_LSB+:2] = 2'(sx);
    rsp[`EUF_HF_DY_LSB+:2] = 2'(sy);
    rsp[`EUF_HF_SX_LSB+:2] = 2'(TILE_X);
    rsp[`EUF_HF_SY_LSB+:2] = 2'(TILE_Y);
    rsp[`EUF_V1_OP_LSB+:2] = (op == `EUF_V1_WR) ? `EUF_V1_WRRSP : `EUF_V1_RDRSP;
    rsp[`EUF_V1_ERR_BIT] = exp_err;
    rsp[`EUF_V1_ADDR_LSB+:8] = addr;
    rsp[`EUF_V1_DATA_LSB+:32] = exp_data;
    exp_v1_rsp.push_back(rsp);
    tgt_req_q.push_back(v1_flit(op, addr, wdata, sx, sy, 1'b0));
  endtask

  task automatic wait_v1_idle(input int limit);
    int n = 0;
    while ((exp_v1_rsp.size() > 0 || exp_v1_req.size() > 0 || v1_req_valid ||
            tgt_req_q.size() > 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(exp_v1_rsp.size() == 0 && exp_v1_req.size() == 0, "VN1 traffic completes");
  endtask

  task automatic wait_rounds_idle(input int limit);
    int n = 0;
    while ((round_q.size() > 0 || rnd_run || exp_cells.size() > 0 || !done || body_left > 0)
           && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(round_q.size() == 0 && !rnd_run && exp_cells.size() == 0 && done,
          "rounds drain and done returns");
  endtask

  task automatic queue_round(input int num, input int grp, input logic [1:0] src, input bit egr,
                             input bit fmt, input bit act);
    round_t r;
    r.num = 8'(num);
    r.ts = 64'h1234_5678_0000_0000 + 64'(num * 4);
    r.group = 9'(grp);
    r.fmt = fmt;
    r.src = 2'(src);
    r.egr = egr;
    r.activate = act;
    r.bf_sel = 1'b0;
    r.bf_j = '0;
    round_q.push_back(r);
  endtask

  // A round whose selected channel, when bf_on is set, is offset bf_at of its group.
  task automatic queue_round_bf(input int num, input int grp, input logic [1:0] src,
                                input bit fmt, input bit bf_on, input int bf_at);
    queue_round(num, grp, src, 1'b0, fmt, 1'b0);
    round_q[$].bf_sel = bf_on;
    round_q[$].bf_j = 4'(bf_at);
  endtask

  task automatic wait_phase(input int ph);
    do @(posedge clk); while (phase != 3'(ph));
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // TEST SEQUENCE
  int rnd_id = 0;
  int lost_before;
  int cells_before;
  int v1_before;
  int last_lo_before;
  int starts_before;
  int vc_low_before;
  int copy_before;

  // Rounds queued together on a free network must start 128 cycles apart.
  task automatic check_back_to_back(input int first, input string what);
    for (int i = first + 1; i < start_log.size(); i++) begin
      check(start_log[i] - start_log[i-1] == 16 * `EUF_SLOT_CYCLES, $sformatf(
            "%s: round %0d starts %0d cycles after the one before",
            what,
            i - first,
            start_log[i] - start_log[i-1]
            ));
    end
  endtask

  task automatic reset_dut(input int cycles);
    rst_hold <= 1'b1;
    rst_n <= 1'b0;
    @(posedge clk);
    exp_v1_req.delete();
    exp_v1_rsp.delete();
    repeat (cycles - 1) @(posedge clk);
    rst_hold <= 1'b0;
    tgt_req_q.delete();
    tgt_send(`EUF_V1_RD, `EUF_TA_CELLS_SENT, 0, 0, 0);
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic check_reset_state(input string when);
    check(sched_shadow == reset_table(TILE) && sched_active == reset_table(TILE), {
          "tables hold the reference schedule after ", when});
    check(!tbl_bad, {"tbl_bad clear after ", when});
    check(done, {"done set after ", when});
    check(!loc_flit[`EUF_LF_VALID] && !loc_la[`EUF_LA_VALID], {"link quiet after ", when});
    check(!stg_rd_req, {"no staging read after ", when});
  endtask

  initial begin
    rst_n = 1'b0;
    rst_hold = 1'b1;
    miss_mask = '0;
    miss_pct = 0;
    strict_timing = 1'b1;
    drain_pct = 100;
    stall_on = 1'b0;
    v1_src_on = 1'b0;
    hold_on = 1'b0;
    ev_on = 1'b0;
    force_cyc = -1;
    commit_req_cnt = 0;
    tb_shadow = reset_table(TILE);
    lost_windows = 0;
    rounds_started = 0;
    v1_sent = 0;
    done_checks = 0;
    v1_between_cells = 0;
    last_done_hi = 0;
    last_done_lo = 0;
    done_low_vc = 0;
    bf_scramble = 1'b1;
    kind_copy_heads = 0;
    repeat (3) @(posedge clk);
    rst_hold <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // reset state
    check_reset_state("power-up reset");
    repeat (4) @(posedge clk);
    check(!busy, "busy low when idle");

    // full rounds, all hits, free network
    $display("test: full rounds at 16 sources");
    lost_before = lost_windows;
    last_lo_before = last_done_lo;
    starts_before = start_log.size();
    for (int i = 0; i < 4; i++) queue_round(rnd_id++, 3 + i, `EUF_SRC_FULL, 0, 0, 0);
    wait_phase(1);
    check(busy, "busy while a round runs");
    wait_rounds_idle(2000);
    check(lost_windows == lost_before, "rounds run back to back on a free network");
    check(last_done_lo == last_lo_before, "done high in every last slot on a free network");
    check(last_done_hi >= 4, $sformatf("last slots checked: %0d", last_done_hi));
    check(start_log.size() - starts_before == 4, "four rounds started");
    check_back_to_back(starts_before, "full rounds");
    check(heads_seen == 64, $sformatf("64 cells injected, saw %0d", heads_seen));

    // misses are skipped
    $display("test: staging misses");
    cells_before = heads_seen;
    miss_mask = 16'h8421;
    for (int i = 0; i < 2; i++) queue_round(rnd_id++, 40 + i, `EUF_SRC_FULL, 0, 1, 0);
    wait_rounds_idle(2000);
    check(heads_seen - cells_before == 24, "misses inject nothing");
    miss_mask = '0;

    // half egress, half sources, then a quarter where this tile is idle
    $display("test: egress and source counts");
    cells_before = heads_seen;
    queue_round(rnd_id++, 7, `EUF_SRC_HALF, 1, 0, 0);
    queue_round(rnd_id++, 8, `EUF_SRC_QUARTER, 0, 0, 0);
    queue_round(rnd_id++, 9, `EUF_SRC_QUARTER, 1, 1, 0);
    wait_rounds_idle(3000);
    check(heads_seen - cells_before == 16, "only the active-source round injects");

    // VN1 requests interleave with cells
    $display("test: VN1 between cells");
    v1_before = v1_sent;
    v1_src_on = 1'b1;
    starts_before = start_log.size();
    for (int i = 0; i < 3; i++) queue_round(rnd_id++, 20 + i, `EUF_SRC_FULL, 1'(i % 2), 0, 0);
    wait_rounds_idle(3000);
    v1_src_on = 1'b0;
    wait_v1_idle(200);
    check(v1_sent - v1_before > 20, $sformatf("VN1 requests flowed (%0d)", v1_sent - v1_before));
    check(lost_windows == lost_before, "VN1 traffic costs no round");
    check(last_done_lo == last_lo_before, "VN1 traffic leaves done high in last slots");
    check_back_to_back(starts_before, "VN1 rounds");

    // both local VCs held over the last slot: done must drop and the round close late
    $display("test: no empty VC at the last slot");
    strict_timing  = 1'b0;
    vc_low_before  = done_low_vc;
    last_lo_before = last_done_lo;
    cells_before   = heads_seen;
    for (int i = 0; i < 2; i++) queue_round(rnd_id++, 50 + i, `EUF_SRC_FULL, 0, 0, 0);
    do @(posedge clk); while (!(rnd_run && rnd_slot == 4'd13 && phase == 3'd1));
    hold_on = 1'b1;
    do @(posedge clk); while (!(rnd_slot == 4'd15 && phase == 3'd4));
    hold_on = 1'b0;
    wait_rounds_idle(2000);
    check(done_low_vc > vc_low_before, "done seen low for a held cell with no empty VC");
    check(last_done_lo > last_lo_before, "the blocked last slot held the barrier");
    check(heads_seen - cells_before == 32, "every cell of the blocked rounds injected");
    lost_before   = lost_windows;
    strict_timing = 1'b1;

    // congestion: cells slip, done holds the barrier
    $display("test: congestion and slip");
    strict_timing = 1'b0;
    stall_on = 1'b1;
    drain_pct = 40;
    miss_pct = 10;
    v1_src_on = 1'b1;
    cells_before = heads_seen;
    for (int i = 0; i < 8; i++) queue_round(rnd_id++, 60 + i, `EUF_SRC_FULL, 0, 1'(i % 2), 0);
    wait_rounds_idle(12000);
    v1_src_on = 1'b0;
    wait_v1_idle(500);
    check(lost_windows > lost_before, "congestion held the barrier at least once");
    $display("  %0d windows held, %0d cells", lost_windows - lost_before,
             heads_seen - cells_before);
    stall_on = 1'b0;
    drain_pct = 100;
    miss_pct = 0;
    strict_timing = 1'b1;

    // kind of each cell from the round's selection
    $display("test: beamformer kind");
    cells_before = heads_seen;
    copy_before = kind_copy_heads;
    for (int i = 0; i < 16; i++) queue_round_bf(rnd_id++, 70 + i, `EUF_SRC_FULL, 1'(i % 2), 1'b1, i);
    wait_rounds_idle(4000);
    check(heads_seen - cells_before == 256, "every cell of the selected rounds injected");
    check(kind_copy_heads - copy_before == 16, $sformatf(
          "one kind 1 head per selected round, saw %0d", kind_copy_heads - copy_before));

    // BF_EN clear in the configuration gives no selected channel and kind 0 only
    copy_before = kind_copy_heads;
    for (int i = 0; i < 4; i++) queue_round_bf(rnd_id++, 90 + i, `EUF_SRC_FULL, 0, 1'b0, 3 * i);
    wait_rounds_idle(2000);
    check(kind_copy_heads == copy_before, "no kind 1 head without a selected channel");

    // The last cell of a selected round is still leaving when the next round starts under
    // another selection, so its payload lookaheads follow the old round's kind.
    copy_before = kind_copy_heads;
    queue_round_bf(rnd_id++, 100, `EUF_SRC_FULL, 0, 1'b1, RefSched[TILE][15]);
    queue_round_bf(rnd_id++, 101, `EUF_SRC_FULL, 0, 1'b1, RefSched[TILE][0]);
    queue_round_bf(rnd_id++, 102, `EUF_SRC_FULL, 0, 1'b0, RefSched[TILE][15]);
    queue_round_bf(rnd_id++, 103, `EUF_SRC_FULL, 0, 1'b1, RefSched[TILE][15]);
    wait_rounds_idle(3000);
    check(kind_copy_heads - copy_before == 3, "three selected rounds back to back");

    // the same under congestion and misses, with the selection changing every round
    strict_timing = 1'b0;
    stall_on = 1'b1;
    drain_pct = 40;
    miss_pct = 10;
    v1_src_on = 1'b1;
    copy_before = kind_copy_heads;
    for (int i = 0; i < 12; i++) begin
      queue_round_bf(rnd_id++, 110 + i, `EUF_SRC_FULL, 1'(i % 2), ($urandom_range(99) < 70),
                     $urandom_range(15));
    end
    wait_rounds_idle(20000);
    v1_src_on = 1'b0;
    wait_v1_idle(500);
    check(kind_copy_heads > copy_before, "kind 1 heads under congestion");
    $display("  %0d kind 1 heads in all", kind_copy_heads);
    stall_on = 1'b0;
    drain_pct = 100;
    miss_pct = 0;
    strict_timing = 1'b1;

    // schedule window over the target
    $display("test: schedule tables");
    for (int k = 0; k < 16; k++) begin
      tgt_send(`EUF_V1_WR, 8'(`EUF_TA_SCHED + 4 * k), 32'(15 - k) | 32'hFFFF_FFF0, 0, 0);
      tb_shadow[k*4+:4] = 4'(15 - k);
    end
    wait_v1_idle(200);
    check(sched_shadow == tb_shadow, "shadow holds the written table");
    for (int k = 0; k < 16; k += 5) begin
      tgt_send(`EUF_V1_RD, 8'(`EUF_TA_SCHED + 4 * k), 0, 0, 32'(15 - k));
    end
    // a read right behind a write sees the written entry, from idle credits
    wait_v1_idle(200);
    repeat (4) @(posedge clk);
    tgt_send(`EUF_V1_WR, 8'(`EUF_TA_SCHED + 12), 32'd7, 0, 0);
    tgt_send(`EUF_V1_RD, 8'(`EUF_TA_SCHED + 12), 0, 0, 32'd7);
    tgt_send(`EUF_V1_WR, 8'(`EUF_TA_SCHED + 12), 32'd12, 0, 0);
    tgt_send(`EUF_V1_RD, 8'(`EUF_TA_SCHED + 12), 0, 0, 32'd12);
    tgt_send(`EUF_V1_WR, 8'(`EUF_TA_SCHED), 32'd14, 0, 0);
    tb_shadow[3:0] = 4'd14;
    wait_v1_idle(200);
    repeat (2) @(posedge clk);
    check(tbl_bad, "duplicate entry sets tbl_bad");
    tgt_send(`EUF_V1_WR, 8'(`EUF_TA_SCHED), 32'd15, 0, 0);
    tb_shadow[3:0] = 4'd15;
    wait_v1_idle(200);
    repeat (2) @(posedge clk);
    check(!tbl_bad, "restored permutation clears tbl_bad");
    commit_req_cnt++;
    while (commit_ack_cnt != commit_req_cnt) @(posedge clk);
    repeat (2) @(posedge clk);
    check(sched_active == reset_table(TILE), "commit alone leaves the active table");
    tgt_send(`EUF_V1_RD, 8'(`EUF_TA_SCHED_ACT + 4), 0, 0, 32'(RefSched[TILE][1]));
    tgt_send(`EUF_V1_WR, 8'(`EUF_TA_SCHED_ACT + 4), 32'd3, 1, 0);
    wait_v1_idle(200);
    queue_round(rnd_id++, 30, `EUF_SRC_FULL, 0, 0, 1);
    queue_round(rnd_id++, 31, `EUF_SRC_FULL, 0, 0, 0);
    wait_rounds_idle(2000);
    check(sched_active == tb_shadow, "activation takes the committed table");
    tgt_send(`EUF_V1_RD, 8'(`EUF_TA_SCHED_ACT + 4), 0, 0, 32'd14);
    wait_v1_idle(200);

    // target counters, errors and the same-cycle read
    $display("test: target counters and errors");
    ev_on = 1'b1;
    repeat (500) @(posedge clk);
    ev_on = 1'b0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < NUM_CNT; i++) tgt_send(`EUF_V1_RD, 8'(4 * i), 0, 0, tb_cnt[i]);
    wait_v1_idle(300);
    tgt_send(`EUF_V1_WR, `EUF_TA_CELLS_SENT, 32'd1, 1, 0);
    for (int i = 0; i < 4; i++) tgt_send(`EUF_V1_RD, 8'(`EUF_TA_FORKS + 4 * i), 0, 0, tb_bf_cnt[i]);
    wait_v1_idle(300);
    check(tb_bf_cnt[0] != 0, "FORKS moved");
    check((TGT_HAS_BF != 0) == (tb_bf_cnt[1] != 0 && tb_bf_cnt[2] != 0 && tb_bf_cnt[3] != 0),
          "the beamformer counters move at BF_TILE only");
    for (int i = 0; i < 4; i++) tgt_send(`EUF_V1_WR, 8'(`EUF_TA_FORKS + 4 * i), 32'd1, 1, 0);
    tgt_send(`EUF_V1_RD, 8'hD8, 0, 1, 0);
    tgt_send(`EUF_V1_RD, 8'hC9, 0, 1, 0);
    tgt_send(`EUF_V1_RD, 8'h41, 0, 1, 0);
    tgt_send(`EUF_V1_RD, 8'hFC, 0, 1, 0);
    tgt_send(`EUF_V1_RDRSP, `EUF_TA_HOPS, 0, 1, 0);
    wait_v1_idle(300);
    @(posedge clk);
    force_cyc = cyc + 2;
    tgt_send(`EUF_V1_RD, `EUF_TA_MASKED, 0, 0, tb_cnt[6]);
    wait_v1_idle(300);
    repeat (2) @(posedge clk);
    tgt_send(`EUF_V1_RD, `EUF_TA_MASKED, 0, 0, tb_cnt[6]);
    tgt_send(`EUF_V1_RD, `EUF_TA_HOPS, 0, 0, tb_cnt[3]);
    for (int i = 0; i < 4; i++) tgt_send(`EUF_V1_RD, 8'(`EUF_TA_FORKS + 4 * i), 0, 0, tb_bf_cnt[i]);
    wait_v1_idle(300);
    check(tb_cnt[6] != 0, "masked counter moved");

    // back-to-back requests while responses are blocked
    $display("test: target sinks while blocked");
    v1_src_on = 1'b1;
    tgt_send(`EUF_V1_RD, `EUF_TA_CELLS_SENT, 0, 0, tb_cnt[0]);
    tgt_send(`EUF_V1_RD, `EUF_TA_CELLS_RECV, 0, 0, tb_cnt[1]);
    tgt_send(`EUF_V1_RD, `EUF_TA_BYPASS, 0, 0, tb_cnt[2]);
    tgt_send(`EUF_V1_RD, `EUF_TA_LATE, 0, 0, tb_cnt[4]);
    v1_src_on = 1'b0;
    wait_v1_idle(300);

    // reset in mid-traffic, then an access in the first cycle
    $display("test: reset under traffic");
    stall_on = 1'b1;
    drain_pct = 50;
    strict_timing = 1'b0;
    v1_src_on = 1'b1;
    for (int i = 0; i < 3; i++) queue_round(rnd_id++, 90 + i, `EUF_SRC_FULL, 0, 0, 0);
    repeat (150) @(posedge clk);
    round_q.delete();
    v1_src_on = 1'b0;
    stall_on  = 1'b0;
    drain_pct = 100;
    reset_dut(3);
    tb_shadow = reset_table(TILE);
    @(posedge clk);
    check(tgt_flit[`EUF_LF_VALID], "request in the first cycle after reset");
    check_reset_state("reset under traffic");
    wait_v1_idle(200);
    for (int i = 0; i < 4; i++) tgt_send(`EUF_V1_RD, 8'(`EUF_TA_FORKS + 4 * i), 0, 0, 0);
    wait_v1_idle(200);
    strict_timing = 1'b1;
    cells_before  = heads_seen;
    queue_round(rnd_id++, 100, `EUF_SRC_FULL, 0, 0, 0);
    wait_rounds_idle(2000);
    check(heads_seen - cells_before == 16, "a full round after the reset");

    $display("done checks: %0d, last slots with done %0d and without %0d", done_checks,
             last_done_hi, last_done_lo);
    $display("VN1 flits between cells: %0d, windows with a held cell and no VC: %0d",
             v1_between_cells, done_low_vc);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
