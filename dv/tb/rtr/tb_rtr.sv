// Unit testbench of the router with upstream and downstream models on all five ports.
`include "euf_defs.vh"
module tb_rtr;

  parameter int FLIT_W = 256;
  parameter int RX = 1;
  parameter int RY = 2;
  parameter int HAS_BF = 0;
  parameter int BF_X = 1;
  parameter int BF_Y = 1;

  localparam int NPORT = `EUF_NPORT;
  localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CR_W = `EUF_CR_W;
  localparam int PORT_W = `EUF_PORT_W;
  localparam int MESH = 4;
  localparam int MAXPKT = 16384;
  localparam int MAXLEN = 8;
  localparam int OCC_W = 4;
  localparam int CNT_W = 3;
  localparam int WATCHDOG = 20000;
  localparam int PLAN_MAX = 4096;
  localparam int NKEY = MAXPKT * MAXLEN;
  localparam int BUF_EN_HIST = 65536;
  localparam int MAXCYC = 262144;
  localparam int TAG_LSB = 12;  // low 21 tag bits, below the head's kind field
  localparam int TAG_HIGH_LSB = 35;  // high 11 tag bits, above it
  localparam logic [7:0] TAG_MAGIC = 8'hA5;
  localparam int PN = `EUF_PORT_N;
  localparam int PE = `EUF_PORT_E;
  localparam int PS = `EUF_PORT_S;
  localparam int PW = `EUF_PORT_WEST;
  localparam int PL = `EUF_PORT_L;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NPORT*LNK_W-1:0] in_flit;
  logic [NPORT*LA_W-1:0] in_la;
  logic [NPORT*CR_W-1:0] in_credit;
  logic [NPORT*LNK_W-1:0] out_flit;
  logic [NPORT*LA_W-1:0] out_la;
  logic [NPORT*CR_W-1:0] out_credit;
  logic test_en = 1'b0;
  logic [2:0] stat_hops;
  logic [2:0] stat_bypass;
  logic [LNK_W-1:0] out_bf_flit;
  logic [LA_W-1:0] out_bf_la;
  logic [CR_W-1:0] out_bf_credit = '0;
  logic [NPORT-1:0] obs_fork;

  always #5 clk = ~clk;

  euf_rtr #(
      .FLIT_W(FLIT_W),
      .X(RX),
      .Y(RY),
      .HAS_BF(HAS_BF),
      .BF_X(BF_X),
      .BF_Y(BF_Y)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .in_flit(in_flit),
      .in_la(in_la),
      .in_credit(in_credit),
      .out_flit(out_flit),
      .out_la(out_la),
      .out_credit(out_credit),
      .out_bf_flit(out_bf_flit),
      .out_bf_la(out_bf_la),
      .out_bf_credit(out_bf_credit),
      .stat_hops(stat_hops),
      .stat_bypass(stat_bypass),
      .obs_fork(obs_fork)
  );

  // HELPERS
  function automatic int depth(int vcid);
    return (vcid < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
  endfunction

  function automatic int xy_port(int cx, int cy, int dx, int dy);
    if (dx > cx) return PE;
    if (dx < cx) return PW;
    if (dy > cy) return PS;
    if (dy < cy) return PN;
    return PL;
  endfunction

  // Port a flit takes at the router beyond output o.
  function automatic int far_port(int o, int dx, int dy);
    case (o)
      PN: return xy_port(RX, RY - 1, dx, dy);
      PE: return xy_port(RX + 1, RY, dx, dy);
      PS: return xy_port(RX, RY + 1, dx, dy);
      PW: return xy_port(RX - 1, RY, dx, dy);
      default: return PL;
    endcase
  endfunction

  // A destination is legal for an input if XY routing could have brought it there.
  function automatic bit legal_dest(int p, int dx, int dy);
    case (p)
      PN: return dx == RX && dy >= RY;
      PS: return dx == RX && dy <= RY;
      PW: return dx >= RX;
      PE: return dx <= RX;
      default: return 1'b1;
    endcase
  endfunction

  // Random streams, one per model so the order of evaluation does not matter
  int unsigned rng[16];

  function automatic int unsigned rnd(int idx);
    int unsigned s;
    s = rng[idx];
    s = s ^ (s << 13);
    s = s ^ (s >> 17);
    s = s ^ (s << 5);
    rng[idx] = s;
    return s;
  endfunction

  function automatic int rnd_range(int idx, int lo, int hi);
    return lo + int'(rnd(idx) % (hi - lo + 1));
  endfunction

  // Payload: a tag naming the flit and a fill derived from it
  function automatic logic [FLIT_W-1:0] make_data(int src, int vn, int vc, int seq, int idx,
                                                  int dest);
    logic [FLIT_W-1:0] d;
    logic [31:0] tag;
    logic [31:0] h;
    tag = {TAG_MAGIC, 3'(src), 1'(vn), 1'(vc), 3'(idx), 16'(seq)};
    h   = tag ^ 32'h5bd1_e995;
    for (int w = 0; w < FLIT_W / 32; w++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      h = h + 32'h9e37_79b9;
      d[w*32+:32] = h;
    end
    d[TAG_LSB+:21] = tag[20:0];
    d[TAG_HIGH_LSB+:11] = tag[31:21];
    // Every head of this bench is of kind 0, so no cell forks.
    if (idx == 0 && vn == 0) d[`EUF_HF_KIND_LSB+:`EUF_KIND_W] = `EUF_KIND_NORMAL;
    if (idx == 0 || vn == 1) d[3:0] = 4'(dest);
    if (vn == 1) d[FLIT_W-1:`EUF_V1_W] = '0;
    return d;
  endfunction

  // TEST CONTROL
  string pattern;
  int seed;
  int cyc;
  int passed;
  int failed;
  int rate_pct;  // chance an upstream offers a flit in a cycle
  int vn1_pct;
  bit len_random;
  int dest_mode;  // 0 random, 1 one target output, 2 hot spot, 3 all-to-all
  int target_port;
  int hot_pct;
  int sink_pop_pct[NPORT];
  int stall_permille;
  int stall_min;
  int stall_max;
  bit draining;
  int force_vn[NPORT];  // -1 leaves the choice random
  int force_vc[NPORT];
  bit check_latency;
  bit oldest_first;  // upstream finishes its older open packet first
  bit inject_on_release;
  bit inject_pending;
  int release_seq;
  int release_cycle;

  // SCOREBOARD
  int pkt_port[NPORT][MAXPKT];
  int pkt_dest[NPORT][MAXPKT];
  int pkt_len[NPORT][MAXPKT];
  int pkt_vn[NPORT][MAXPKT];
  int pkt_vc[NPORT][MAXPKT];
  int pkt_rx[NPORT][MAXPKT];
  int pkt_out_first[NPORT][MAXPKT];
  int pkt_out_last[NPORT][MAXPKT];
  int pkt_ovc[NPORT][MAXPKT];
  int flit_time[NPORT][MAXPKT*MAXLEN];
  int next_seq[NPORT];
  int base_seq[NPORT];
  int quota[NPORT];
  int flits_sent;
  int flits_rcvd;
  int pkts_done;
  int last_progress;
  int lat_min;
  int lat_max;
  longint lat_sum;
  int lat_count;
  int deliv[NPORT][CR_W];
  int a2a_index[NPORT];

  // UPSTREAM MODEL STATE
  int up_cred[NPORT][CR_W];
  bit up_active[NPORT][2];
  int up_seq[NPORT][2];
  int up_idx[NPORT][2];
  bit pend_valid[NPORT];
  int pend_vn[NPORT];
  int pend_vc[NPORT];
  int pend_dest[NPORT];
  int pend_len[NPORT];
  logic [LNK_W-1:0] stage_flit[NPORT];
  logic [LNK_W-1:0] drv_flit[NPORT];
  logic [LA_W-1:0] drv_la[NPORT];

  // SCRIPTED UPSTREAM STATE
  bit scripted;  // upstreams send only the planned flits
  int plan_n[NPORT];
  int plan_rd[NPORT];
  int plan_seq[NPORT][PLAN_MAX];
  int plan_idx[NPORT][PLAN_MAX];
  int plan_at[NPORT][PLAN_MAX];  // earliest cycle of the flit on the input link

  // CROSSING RECORD
  int flit_out[NPORT][NKEY];  // cycle of the flit on its output link, -1 before
  int flit_prev[NPORT][NKEY];  // previous flit on the same input VC, -1 if none
  int last_key[NPORT][CR_W];
  longint hops_seen;  // VN0 flits on output links, counted by the bench
  longint bypass_seen;  // of those, flits that crossed in one cycle
  longint hops_stat;  // sums of the router's statistics outputs
  longint bypass_stat;
  int cycle_hops;
  int cycle_bypass;
  logic [NPORT-1:0] cycle_hop_ports;
  logic [NPORT-1:0] cycle_bypass_ports;
  logic [NPORT-1:0] buf_en_hist[BUF_EN_HIST];  // input buffer clock enables by cycle
  int credit_due[NPORT][CR_W][16];  // credits the link timing gives per cycle, by cycle mod 16
  bit credit_seen[NPORT][CR_W][16];
  int credit_check_from;
  shortint out_buffered[NPORT][MAXCYC];  // buffered flits that may bid for output o in cycle c
  shortint out_lookahead[NPORT][MAXCYC];  // lookaheads for output o in cycle c
  int must_bypass;  // flits the random check found free to bypass
  int vc_free_cycle[NPORT][CR_W];  // output VC empty, closed and every credit sent since then
  byte free_at_la[NPORT][NKEY];  // output VCs of its VN surely free in its lookahead cycle
  bit reset_low_prev;
  int reset_last_cycle;  // last cycle in reset; a lookahead then is not taken

  // DOWNSTREAM MODEL STATE
  int sink_occ[NPORT][CR_W];
  int sink_stall[NPORT];
  bit sink_open[NPORT][2];
  int sink_open_src[NPORT][2];
  int sink_open_seq[NPORT][2];
  logic [LA_W-1:0] sink_la_prev[NPORT];
  logic [CR_W-1:0] drv_credit[NPORT];
  bit sink_hold[NPORT][CR_W];  // the sink keeps this VC's entries
  int sink_release[NPORT][CR_W];  // entries to free first, held or not
  int sink_credit_cycle[NPORT][CR_W];  // cycle of the last credit pulse driven

  // LINK WIRING AND CONSERVATION CHECKERS
  logic [CR_W*OCC_W-1:0] up_cred_vec[NPORT];
  logic [CR_W*OCC_W-1:0] sink_occ_vec[NPORT];

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) begin
        up_cred_vec[p][k*OCC_W+:OCC_W]  = OCC_W'(up_cred[p][k]);
        sink_occ_vec[p][k*OCC_W+:OCC_W] = OCC_W'(sink_occ[p][k]);
      end
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : gen_link
    assign in_flit[p*LNK_W+:LNK_W] = drv_flit[p];
    assign in_la[p*LA_W+:LA_W] = drv_la[p];
    assign out_credit[p*CR_W+:CR_W] = drv_credit[p];

    euf_link_chk #(
        .FLIT_W(FLIT_W),
        .SEND_W(OCC_W),
        .RECV_W(OCC_W)
    ) u_in_link_chk (
        .clk(clk),
        .rst_n(rst_n),
        .flit(in_flit[p*LNK_W+:LNK_W]),
        .la(in_la[p*LA_W+:LA_W]),
        .credit(in_credit[p*CR_W+:CR_W]),
        .sender_credits(up_cred_vec[p]),
        .receiver_occupancy(dut.in_occupancy[p*CR_W*OCC_W+:CR_W*OCC_W])
    );

    euf_link_chk #(
        .FLIT_W(FLIT_W),
        .SEND_W(CNT_W),
        .RECV_W(OCC_W)
    ) u_out_link_chk (
        .clk(clk),
        .rst_n(rst_n),
        .flit(out_flit[p*LNK_W+:LNK_W]),
        .la(out_la[p*LA_W+:LA_W]),
        .credit(out_credit[p*CR_W+:CR_W]),
        .sender_credits(dut.out_credit_count[p*CR_W*CNT_W+:CR_W*CNT_W]),
        .receiver_occupancy(sink_occ_vec[p])
    );
  end

  // DESTINATIONS
  function automatic int random_dest(int p);
    int dx;
    int dy;
    for (int tries = 0; tries < 256; tries++) begin
      dx = rnd_range(p, 0, MESH - 1);
      dy = rnd_range(p, 0, MESH - 1);
      if (legal_dest(p, dx, dy)) return dy * MESH + dx;
    end
    return RY * MESH + RX;
  endfunction

  function automatic int target_dest(int p, int o);
    int dx;
    int dy;
    for (int tries = 0; tries < 256; tries++) begin
      dx = rnd_range(p, 0, MESH - 1);
      dy = rnd_range(p, 0, MESH - 1);
      if (legal_dest(p, dx, dy) && xy_port(RX, RY, dx, dy) == o) return dy * MESH + dx;
    end
    return random_dest(p);
  endfunction

  function automatic int next_dest(int p);
    int d;
    case (dest_mode)
      1: return target_dest(p, target_port);
      2: return (rnd_range(p, 0, 99) < hot_pct) ? target_dest(p, target_port) : random_dest(p);
      3: begin
        for (int step = 0; step < MESH * MESH; step++) begin
          d = a2a_index[p];
          a2a_index[p] = (a2a_index[p] + 1) % (MESH * MESH);
          if (legal_dest(p, d % MESH, d / MESH)) return d;
        end
        return RY * MESH + RX;
      end
      default: return random_dest(p);
    endcase
  endfunction

  // FLIT ASSEMBLY
  function automatic logic [LNK_W-1:0] make_flit(int p, int vn, int vc, int seq, int idx);
    logic [LNK_W-1:0] f;
    f = '0;
    f[`EUF_LF_VALID] = 1'b1;
    f[`EUF_LF_VN] = 1'(vn);
    f[`EUF_LF_VC] = 1'(vc);
    f[`EUF_LF_HEAD] = (idx == 0);
    f[`EUF_LF_TAIL] = (idx == pkt_len[p][seq] - 1);
    f[`EUF_LF_DATA+:FLIT_W] = make_data(p, vn, pkt_vc[p][seq], seq, idx, pkt_dest[p][seq]);
    return f;
  endfunction

  function automatic logic [LA_W-1:0] make_la(int p, int vn, int vc, int seq, int idx);
    logic [LA_W-1:0] l;
    l = '0;
    l[`EUF_LA_VALID] = 1'b1;
    l[`EUF_LA_VN] = 1'(vn);
    l[`EUF_LA_VC] = 1'(vc);
    l[`EUF_LA_HEAD] = (idx == 0);
    l[`EUF_LA_PORT_LSB+:PORT_W] = PORT_W'(pkt_port[p][seq]);
    l[`EUF_LA_DX_LSB+:`EUF_XY_W] = `EUF_XY_W'(pkt_dest[p][seq] % MESH);
    l[`EUF_LA_DY_LSB+:`EUF_XY_W] = `EUF_XY_W'(pkt_dest[p][seq] / MESH);
    return l;
  endfunction

  // Opens packet seq of port p and returns it.
  function automatic int open_packet(int p, int vn, int vc, int dest, int len);
    int seq;
    seq = next_seq[p];
    next_seq[p]++;
    pkt_dest[p][seq] = dest;
    pkt_port[p][seq] = xy_port(RX, RY, dest % MESH, dest / MESH);
    pkt_len[p][seq]  = len;
    pkt_vn[p][seq]   = vn;
    pkt_vc[p][seq]   = vc;
    pkt_rx[p][seq]   = 0;
    return seq;
  endfunction

  // Sends flit idx of packet seq; the lookahead goes out now and the flit in the next cycle.
  task automatic send_flit(int p, int vn, int vc, int seq, int idx);
    int key;
    key = seq * MAXLEN + idx;
    stage_flit[p] = make_flit(p, vn, vc, seq, idx);
    drv_la[p] <= make_la(p, vn, vc, seq, idx);
    up_cred[p][vn*2+vc]--;
    flit_time[p][key] = cyc + 1;
    flit_out[p][key] = -1;
    flit_prev[p][key] = last_key[p][vn*2+vc];
    last_key[p][vn*2+vc] = key;
    flits_sent++;
  endtask

  task automatic fail(string msg);
    failed++;
    $error("tb_rtr: cycle %0d: %s", cyc, msg);
  endtask

  // UPSTREAM MODELS
  // A planned flit goes out at its cycle, or later if its credit or, for a VN0 head, its whole
  // VC is not home yet.
  task automatic planned_cycle(int p);
    int seq;
    int idx;
    int k;
    bit ready;
    if (plan_rd[p] >= plan_n[p]) return;
    if (plan_at[p][plan_rd[p]] > cyc + 1) return;
    seq = plan_seq[p][plan_rd[p]];
    idx = plan_idx[p][plan_rd[p]];
    k   = pkt_vn[p][seq] * 2 + pkt_vc[p][seq];
    if (pkt_vn[p][seq] == 0 && idx == 0) ready = (up_cred[p][k] == depth(k));
    else ready = (up_cred[p][k] > 0);
    if (!ready) return;
    send_flit(p, pkt_vn[p][seq], pkt_vc[p][seq], seq, idx);
    plan_rd[p]++;
  endtask

  task automatic upstream_cycle(int p);
    int cand_kind[3];
    int cand_vc[3];
    int ncand;
    int pick;
    int vcid;
    int seq;
    int free_mask;
    drv_flit[p] <= stage_flit[p];
    stage_flit[p] = '0;
    drv_la[p] <= '0;
    for (int k = 0; k < CR_W; k++) begin
      if (in_credit[p*CR_W+k]) up_cred[p][k]++;
      credit_seen[p][k][(cyc-1)%16] = in_credit[p*CR_W+k];
    end
    if (scripted) begin
      planned_cycle(p);
      return;
    end

    // Next packet
    if (!pend_valid[p] && quota[p] > 0 && next_seq[p] >= MAXPKT) begin
      fail($sformatf("input %0d: packet table full, test too long", p));
      quota[p] = 0;
    end
    if (!pend_valid[p] && quota[p] > 0) begin
      quota[p]--;
      pend_valid[p] = 1'b1;
      pend_vn[p] = (force_vn[p] >= 0) ? force_vn[p] : int'(rnd_range(p, 0, 99) < vn1_pct);
      pend_vc[p] = (force_vc[p] >= 0) ? force_vc[p] : rnd_range(p, 0, 1);
      pend_dest[p] = next_dest(p);
      pend_len[p] = (pend_vn[p] == 1) ? 1 : (len_random ? rnd_range(p, 1, 6) : 5);
    end

    if (rnd_range(p, 0, 99) >= rate_pct) return;

    // Candidates: open VN0 packets with a credit, then the pending packet
    ncand = 0;
    for (int v = 0; v < 2; v++) begin
      if (up_active[p][v] && up_cred[p][v] > 0) begin
        cand_kind[ncand] = 0;
        cand_vc[ncand]   = v;
        ncand++;
      end
    end
    free_mask = 0;
    if (pend_valid[p]) begin
      if (pend_vn[p] == 1) begin
        // A streaming upstream takes whichever VN1 VC has a credit.
        if (oldest_first && force_vc[p] < 0 && up_cred[p][2+pend_vc[p]] == 0) begin
          pend_vc[p] = 1 - pend_vc[p];
        end
        if (up_cred[p][2+pend_vc[p]] > 0) begin
          cand_kind[ncand] = 1;
          cand_vc[ncand]   = pend_vc[p];
          ncand++;
        end
      end else begin
        for (int v = 0; v < 2; v++) begin
          if (!up_active[p][v] && up_cred[p][v] == depth(
                  v
              ) && (force_vc[p] < 0 || force_vc[p] == v))
            free_mask |= 1 << v;
        end
        if (free_mask != 0) begin
          cand_kind[ncand] = 1;
          cand_vc[ncand]   = (free_mask == 3) ? rnd_range(p, 0, 1) : (free_mask == 2 ? 1 : 0);
          ncand++;
        end
      end
    end
    if (ncand == 0) return;
    pick = rnd_range(p, 0, ncand - 1);
    if (oldest_first) begin
      pick = 0;
      if (ncand > 1 && cand_kind[1] == 0 && up_idx[p][cand_vc[1]] > up_idx[p][cand_vc[0]]) pick = 1;
    end

    if (cand_kind[pick] == 0) begin
      vcid = cand_vc[pick];
      seq  = up_seq[p][vcid];
      send_flit(p, 0, vcid, seq, up_idx[p][vcid]);
      up_idx[p][vcid]++;
      if (up_idx[p][vcid] == pkt_len[p][seq]) up_active[p][vcid] = 1'b0;
    end else begin
      seq = open_packet(p, pend_vn[p], cand_vc[pick], pend_dest[p], pend_len[p]);
      pend_valid[p] = 1'b0;
      send_flit(p, pend_vn[p], cand_vc[pick], seq, 0);
      if (pend_vn[p] == 0 && pend_len[p] > 1) begin
        up_active[p][cand_vc[pick]] = 1'b1;
        up_seq[p][cand_vc[pick]] = seq;
        up_idx[p][cand_vc[pick]] = 1;
      end
    end
  endtask

  // DOWNSTREAM MODELS
  task automatic sink_check(int o, logic [LNK_W-1:0] f);
    logic [FLIT_W-1:0] data;
    logic [31:0] tag;
    int src;
    int vn;
    int ivc;
    int idx;
    int seq;
    int ovc;
    int lat;
    int key;
    int prev;
    data = f[`EUF_LF_DATA+:FLIT_W];
    tag  = {data[TAG_HIGH_LSB+:11], data[TAG_LSB+:21]};
    src  = tag[23:21];
    vn   = tag[20];
    ivc  = tag[19];
    idx  = tag[18:16];
    seq  = tag[15:0];
    ovc  = f[`EUF_LF_VC];
    if (tag[31:24] != TAG_MAGIC || src >= NPORT) begin
      fail($sformatf("port %0d: flit with an unknown tag %h", o, tag));
      return;
    end
    if (seq < base_seq[src] || seq >= next_seq[src]) begin
      fail($sformatf("port %0d: flit of packet %0d.%0d that is not outstanding", o, src, seq));
      return;
    end
    if (pkt_rx[src][seq] != idx) begin
      fail($sformatf(
           "port %0d: packet %0d.%0d flit %0d arrived, expected flit %0d",
           o,
           src,
           seq,
           idx,
           pkt_rx[src][seq]
           ));
      return;
    end
    if (pkt_port[src][seq] != o) begin
      fail($sformatf(
           "packet %0d.%0d left on port %0d, XY gives %0d", src, seq, o, pkt_port[src][seq]));
    end
    if (int'(f[`EUF_LF_VN]) != vn || pkt_vn[src][seq] != vn || pkt_vc[src][seq] != ivc) begin
      fail($sformatf("packet %0d.%0d: VN or VC tag corrupted", src, seq));
    end
    if (vn == 1 && ovc != ivc) begin
      fail($sformatf("packet %0d.%0d: VN1 flit changed VC class", src, seq));
    end
    if (f[`EUF_LF_HEAD] != (idx == 0) || f[`EUF_LF_TAIL] != (idx == pkt_len[src][seq] - 1)) begin
      fail($sformatf("packet %0d.%0d flit %0d: head or tail bit wrong", src, seq, idx));
    end
    if (data != make_data(src, vn, ivc, seq, idx, pkt_dest[src][seq])) begin
      fail($sformatf("packet %0d.%0d flit %0d: data corrupted", src, seq, idx));
    end

    // One packet at a time per output VC
    if (vn == 0) begin
      if (idx == 0 && sink_occ[o][ovc] != 1) begin
        fail($sformatf(
             "port %0d VC %0d: head of %0d.%0d sent with %0d credits not home",
             o,
             ovc,
             src,
             seq,
             sink_occ[o][ovc] - 1
             ));
      end
      if (idx == 0) begin
        if (sink_open[o][ovc]) begin
          fail($sformatf(
               "port %0d VC %0d: head of %0d.%0d while %0d.%0d is open",
               o,
               ovc,
               src,
               seq,
               sink_open_src[o][ovc],
               sink_open_seq[o][ovc]
               ));
        end
        sink_open[o][ovc] = 1'b1;
        sink_open_src[o][ovc] = src;
        sink_open_seq[o][ovc] = seq;
      end else if (!sink_open[o][ovc] || sink_open_src[o][ovc] != src
                   || sink_open_seq[o][ovc] != seq) begin
        fail($sformatf(
             "port %0d VC %0d: flit of %0d.%0d interleaved with another packet", o, ovc, src, seq));
      end
      if (idx == pkt_len[src][seq] - 1) sink_open[o][ovc] = 1'b0;
    end

    // Lookahead of the cycle before
    if (!sink_la_prev[o][`EUF_LA_VALID]) begin
      fail($sformatf("port %0d: flit without a lookahead", o));
    end else if (int'(sink_la_prev[o][`EUF_LA_DX_LSB+:`EUF_XY_W]) != pkt_dest[src][seq] % MESH
                 || int'(sink_la_prev[o][`EUF_LA_DY_LSB+:`EUF_XY_W]) != pkt_dest[src][seq] / MESH)
        begin
      fail($sformatf("port %0d: lookahead destination wrong for packet %0d.%0d", o, src, seq));
    end else if (int'(sink_la_prev[o][`EUF_LA_PORT_LSB+:PORT_W]) != far_port(
            o, pkt_dest[src][seq] % MESH, pkt_dest[src][seq] / MESH
        )) begin
      fail($sformatf(
           "port %0d: lookahead port %0d wrong for packet %0d.%0d",
           o,
           sink_la_prev[o][`EUF_LA_PORT_LSB+:PORT_W],
           src,
           seq
           ));
    end

    // Latency from the input link to the output link
    key = seq * MAXLEN + idx;
    lat = (cyc - 1) - flit_time[src][key];
    if (lat < lat_min) lat_min = lat;
    if (lat > lat_max) lat_max = lat;
    lat_sum += lat;
    lat_count++;
    if (lat != 1 && lat < 3) begin
      fail($sformatf(
           "packet %0d.%0d flit %0d crossed in %0d cycles, neither the bypass nor the buffers",
           src,
           seq,
           idx,
           lat
           ));
    end
    if (check_latency && lat != 1) begin
      fail($sformatf("packet %0d.%0d flit %0d took %0d cycles on an idle router", src, seq, idx, lat
           ));
    end

    // A flit bypasses only behind an empty input VC, so the flit before it on that VC has
    // left already.
    prev = flit_prev[src][key];
    if (lat == 1 && prev >= 0) begin
      if (flit_out[src][prev] < 0 || flit_out[src][prev] > flit_time[src][key]) begin
        fail($sformatf(
             "packet %0d.%0d flit %0d bypassed with flit %0d of packet %0d.%0d ahead of it buffered",
             src,
             seq,
             idx,
             prev % MAXLEN,
             src,
             prev / MAXLEN
             ));
      end
    end
    // A flit that did not bypass is written in its input cycle, under an open buffer clock.
    if (lat != 1) begin
      if (lat >= BUF_EN_HIST) begin
        fail("bench: buffer clock history too short");
      end else if (!buf_en_hist[flit_time[src][key]%BUF_EN_HIST][src]) begin
        fail($sformatf(
             "packet %0d.%0d flit %0d written into input %0d with its buffer clock off",
             src,
             seq,
             idx,
             src
             ));
      end
    end

    // Output VCs free in the lookahead cycle, with a cycle of margin on the credit path
    free_at_la[src][key] = '0;
    for (int v = 0; v < 2; v++) begin
      if (vc_free_cycle[o][vn*2+v] <= flit_time[src][key] - 3) free_at_la[src][key][v] = 1'b1;
    end
    if (lat == 1 && vn == 0 && idx == 0 && ovc == 1 && free_at_la[src][key][0]) begin
      fail($sformatf("packet %0d.%0d: bypassing head took VC1 with VC0 free", src, seq));
    end
    vc_free_cycle[o][vn*2+ovc] = 1 << 30;

    // Credit upstream: a bypassed flit in the cycle it leaves, a buffered one in the cycle
    // after it is read, one cycle before it leaves
    credit_due[src][vn*2+ivc][((lat==1)?cyc-1 : cyc-2)%16]++;

    flit_out[src][key] = cyc - 1;
    if (cyc >= MAXCYC) begin
      fail("bench: test longer than the output timeline");
    end else begin
      out_lookahead[o][flit_time[src][key]-1]++;
      if (lat != 1) for (int c = flit_time[src][key] + 1; c <= cyc - 3; c++) out_buffered[o][c]++;
    end
    if (vn == 0) begin
      cycle_hops++;
      cycle_hop_ports[o] = 1'b1;
      if (lat == 1) begin
        cycle_bypass++;
        cycle_bypass_ports[o] = 1'b1;
      end
    end

    if (idx == 0) begin
      pkt_out_first[src][seq] = cyc - 1;
      pkt_ovc[src][seq] = ovc;
    end
    pkt_out_last[src][seq] = cyc - 1;
    pkt_rx[src][seq]++;
    flits_rcvd++;
    last_progress = cyc;
    deliv[o][vn*2+ovc]++;
    if (pkt_rx[src][seq] == pkt_len[src][seq]) begin
      pkts_done++;
      passed++;
    end
  endtask

  task automatic sink_cycle(int o);
    logic [LNK_W-1:0] f;
    int start;
    int k;
    logic [CR_W-1:0] credit;
    f = out_flit[o*LNK_W+:LNK_W];
    if (f[`EUF_LF_VALID]) begin
      k = {f[`EUF_LF_VN], f[`EUF_LF_VC]};
      sink_occ[o][k]++;
      if (sink_occ[o][k] > depth(k)) fail($sformatf("port %0d VC %0d: sink overflow", o, k));
      sink_check(o, f);
    end
    sink_la_prev[o] = out_la[o*LA_W+:LA_W];

    // Drain one entry a cycle, as a router input does
    credit = '0;
    if (draining) begin
      sink_stall[o] = 0;
    end else if (sink_stall[o] == 0 && rnd_range(5 + o, 0, 999) < stall_permille) begin
      sink_stall[o] = rnd_range(5 + o, stall_min, stall_max);
    end
    if (sink_stall[o] > 0) begin
      sink_stall[o]--;
    end else if (draining || rnd_range(5 + o, 0, 99) < sink_pop_pct[o]) begin
      start = rnd_range(5 + o, 0, CR_W - 1);
      for (int i = 0; i < CR_W; i++) begin
        k = (start + i) % CR_W;
        if (sink_release[o][k] > 0 && sink_occ[o][k] > 0) begin
          sink_release[o][k]--;
          sink_occ[o][k]--;
          credit[k] = 1'b1;
          break;
        end
      end
      for (int i = 0; i < CR_W && credit == '0; i++) begin
        k = (start + i) % CR_W;
        if (sink_occ[o][k] > 0 && (draining || !sink_hold[o][k])) begin
          sink_occ[o][k]--;
          credit[k] = 1'b1;
          break;
        end
      end
    end
    for (int i = 0; i < CR_W; i++) begin
      if (credit[i]) sink_credit_cycle[o][i] = cyc;
      if (credit[i] && sink_occ[o][i] == 0 && (i >= 2 || !sink_open[o][i])) begin
        vc_free_cycle[o][i] = cyc;
      end
    end
    drv_credit[o] <= credit;
  endtask

  // STATISTICS
  // The router reports the VN0 flits on its output links in the cycle they are there, and how
  // many of them took the bypass.
  task automatic stats_check();
    hops_seen += cycle_hops;
    bypass_seen += cycle_bypass;
    hops_stat += stat_hops;
    bypass_stat += stat_bypass;
    if (int'(stat_hops) != cycle_hops || int'(stat_bypass) != cycle_bypass) begin
      fail($sformatf(
           "statistics %0d hops, %0d bypassed; the output links carried %0d VN0 flits, %0d bypassed",
           stat_hops,
           stat_bypass,
           cycle_hops,
           cycle_bypass
           ));
    end
    if (dut.obs_hop !== cycle_hop_ports || dut.obs_bypass !== cycle_bypass_ports) begin
      fail($sformatf(
           "observation points hop %b bypass %b, the links show hop %b bypass %b",
           dut.obs_hop,
           dut.obs_bypass,
           cycle_hop_ports,
           cycle_bypass_ports
           ));
    end
  endtask

  // Credits of cycle c, complete once the flits that left up to cycle c + 1 are seen.
  task automatic credit_timing_check(int c);
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) begin
        if (c >= credit_check_from && credit_due[p][k][c%16] != int'(credit_seen[p][k][c%16])) begin
          fail($sformatf(
               "input %0d VC %0d: %0d credits in cycle %0d, the flits' timing gives %0d",
               p,
               k,
               credit_seen[p][k][c%16],
               c,
               credit_due[p][k][c%16]
               ));
        end
        credit_due[p][k][c%16] = 0;
      end
    end
  endtask

  // The buffer clock of an input is on while a VC holds a flit or a flit or lookahead arrives.
  task automatic buffer_clock_check();
    bit held;
    bit arriving;
    for (int p = 0; p < NPORT; p++) begin
      held = (dut.in_occupancy[p*CR_W*OCC_W+:CR_W*OCC_W] != '0);
      arriving = in_flit[p*LNK_W+`EUF_LF_VALID] || in_la[p*LA_W+`EUF_LA_VALID];
      if (dut.obs_buf_en[p] !== (held || arriving)) begin
        fail($sformatf(
             "input %0d: buffer clock enable %b with a flit held %b, arriving %b",
             p,
             dut.obs_buf_en[p],
             held,
             arriving
             ));
      end
    end
  endtask

  // From the second edge of a reset the router drives nothing on its links.
  task automatic reset_quiet_check();
    for (int p = 0; p < NPORT; p++) begin
      if (out_flit[p*LNK_W+`EUF_LF_VALID] || out_la[p*LA_W+`EUF_LA_VALID]
          || in_credit[p*CR_W+:CR_W] != '0) begin
        fail($sformatf("port %0d: flit, lookahead or credit driven during reset", p));
      end
    end
    if (stat_hops != '0 || stat_bypass != '0) fail("statistics counted during reset");
  endtask

  // Resets every model and forgets the packets in flight.
  task automatic models_reset();
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) begin
        up_cred[p][k]  = depth(k);
        sink_occ[p][k] = 0;
      end
      for (int v = 0; v < 2; v++) begin
        up_active[p][v] = 1'b0;
        sink_open[p][v] = 1'b0;
      end
      for (int k = 0; k < CR_W; k++) begin
        last_key[p][k] = -1;
        sink_hold[p][k] = 1'b0;
        sink_release[p][k] = 0;
        sink_credit_cycle[p][k] = -1;
        vc_free_cycle[p][k] = -(1 << 30);
      end
      plan_rd[p] = plan_n[p];
      pend_valid[p] = 1'b0;
      quota[p] = 0;
      base_seq[p] = next_seq[p];
      sink_stall[p] = 0;
      stage_flit[p] = '0;
      sink_la_prev[p] = '0;
      drv_flit[p] <= '0;
      drv_la[p] <= '0;
      drv_credit[p] <= '0;
    end
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) begin
        for (int c = 0; c < 16; c++) begin
          credit_due[p][k][c]  = 0;
          credit_seen[p][k][c] = 1'b0;
        end
      end
    end
    credit_check_from = cyc + 1;
    flits_sent = 0;
    flits_rcvd = 0;
  endtask

  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      // A VN1 flit is on the local input link in the first cycle after reset. Its lookahead
      // goes out on the edge before the last edge of reset and the flit on the last edge.
      if (inject_on_release) begin
        models_reset();
        inject_on_release = 1'b0;
        inject_pending = 1'b1;
        release_seq = open_packet(PL, 1, 0, (RY - 1) * MESH + RX, 1);
        flit_out[PL][release_seq*MAXLEN] = -1;
        flit_prev[PL][release_seq*MAXLEN] = -1;
        last_key[PL][2] = release_seq * MAXLEN;
        drv_la[PL] <= make_la(PL, 1, 0, release_seq, 0);
        up_cred[PL][2]--;
        flits_sent++;
      end else if (inject_pending) begin
        inject_pending = 1'b0;
        drv_flit[PL] <= make_flit(PL, 1, 0, release_seq, 0);
        drv_la[PL]   <= '0;
        flit_time[PL][release_seq*MAXLEN] = cyc;
        release_cycle = cyc;
      end else begin
        models_reset();
      end
      if (reset_low_prev) reset_quiet_check();
      reset_low_prev   = 1'b1;
      reset_last_cycle = cyc - 1;
    end else begin
      reset_low_prev = 1'b0;
      cycle_hops = 0;
      cycle_bypass = 0;
      cycle_hop_ports = '0;
      cycle_bypass_ports = '0;
      buf_en_hist[(cyc-1)%BUF_EN_HIST] = dut.obs_buf_en;
      buffer_clock_check();
      for (int o = 0; o < NPORT; o++) sink_cycle(o);
      stats_check();
      for (int p = 0; p < NPORT; p++) upstream_cycle(p);
      credit_timing_check(cyc - 2);
    end
  end

  // TEST SEQUENCES
  task automatic defaults();
    rate_pct = 100;
    vn1_pct = 25;
    len_random = 1'b0;
    dest_mode = 0;
    target_port = PL;
    hot_pct = 0;
    stall_permille = 0;
    stall_min = 0;
    stall_max = 0;
    draining = 1'b0;
    check_latency = 1'b0;
    oldest_first = 1'b0;
    scripted = 1'b0;
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) begin
        sink_hold[p][k] = 1'b0;
        sink_release[p][k] = 0;
      end
      sink_pop_pct[p] = 100;
      force_vn[p] = -1;
      force_vc[p] = -1;
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic bit quotas_done();
    for (int p = 0; p < NPORT; p++) begin
      if (quota[p] > 0 || pend_valid[p] || up_active[p][0] || up_active[p][1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic watchdog_check(string where);
    if (cyc - last_progress > WATCHDOG) begin
      fail($sformatf("watchdog: no flit delivered for %0d cycles while %s", WATCHDOG, where));
      summary();
      $fatal(1, "tb_rtr: hung");
    end
  endtask

  // Flits that nothing can stop from bypassing. A VN0 payload flit whose cell has bypassed so
  // far holds its output VC, its input VC is empty, and flit i of a cell has at least 6 - i
  // credits, two or more up to flit 4. A VN0 head or VN1 flit qualifies with a surely free
  // output VC once the flit ahead of it on its input VC left two cycles before it arrives.
  // Such a flit must bypass when its lookahead is the only one for the output and no buffered
  // flit written earlier is still waiting for that output.
  task automatic must_bypass_check(string name);
    int o;
    int t;
    int key;
    int prev;
    for (int p = 0; p < NPORT; p++) begin
      for (int s = base_seq[p]; s < next_seq[p]; s++) begin
        o = pkt_port[p][s];
        key = s * MAXLEN;
        t = flit_time[p][key];
        prev = flit_prev[p][key];
        if (t - 1 > reset_last_cycle && t < MAXCYC && lat_of(
                p, s, 0
            ) >= 0 && free_at_la[p][key] != '0 &&
                (pkt_vn[p][s] == 0 || free_at_la[p][key][pkt_vc[p][s]]) &&
                (prev < 0 || (flit_out[p][prev] >= 0 && flit_out[p][prev] <= t - 1)) &&
                out_lookahead[o][t-1] == 1 && out_buffered[o][t-1] == 0) begin
          must_bypass++;
          if (lat_of(p, s, 0) != 1) begin
            fail($sformatf(
                 "%s: %s of packet %0d.%0d crossed in %0d cycles with its output and a VC free",
                 name,
                 pkt_vn[p][s] ? "VN1 flit" : "head",
                 p,
                 s,
                 lat_of(
                     p, s, 0
                 )
                 ));
          end
        end
        if (pkt_vn[p][s] != 0) continue;
        for (int i = 1; i < pkt_len[p][s]; i++) begin
          key = s * MAXLEN + i;
          t   = flit_time[p][key];
          if (i > `EUF_VN0_DEPTH - 2) break;
          if (lat_of(p, s, i - 1) != 1 || t - 1 <= reset_last_cycle || t >= MAXCYC) continue;
          if (out_lookahead[o][t-1] != 1 || out_buffered[o][t-1] != 0) continue;
          must_bypass++;
          if (lat_of(p, s, i) != 1) begin
            fail($sformatf(
                 "%s: flit %0d of packet %0d.%0d crossed in %0d cycles with its output free",
                 name,
                 i,
                 p,
                 s,
                 lat_of(
                     p, s, i
                 )
                 ));
          end
        end
      end
    end
  endtask

  // Waits until every packet is injected and delivered, then checks the links are at rest.
  task automatic finish_phase(string name);
    last_progress = cyc;
    while (!quotas_done()) begin
      @(negedge clk);
      watchdog_check("injecting");
    end
    draining = 1'b1;
    while (flits_rcvd != flits_sent) begin
      @(negedge clk);
      watchdog_check("draining");
    end
    repeat (12) @(negedge clk);
    must_bypass_check(name);
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) begin
        if (up_cred[p][k] != depth(k))
          fail($sformatf("%s: input %0d VC %0d credits not home", name, p, k));
        if (int'(dut.out_credit_count[(p*CR_W+k)*CNT_W+:CNT_W]) != depth(k))
          fail($sformatf("%s: output %0d VC %0d credits not home", name, p, k));
        if (int'(dut.in_occupancy[(p*CR_W+k)*OCC_W+:OCC_W]) != 0)
          fail($sformatf("%s: input %0d VC %0d not empty", name, p, k));
      end
      for (int s = base_seq[p]; s < next_seq[p]; s++) begin
        if (pkt_rx[p][s] != pkt_len[p][s]) fail($sformatf("%s: packet %0d.%0d lost", name, p, s));
      end
      base_seq[p] = next_seq[p];
    end
    if (!test_en && dut.obs_buf_en !== '0) begin
      fail($sformatf("%s: input buffer clocks %b open on an idle router", name, dut.obs_buf_en));
    end
    draining = 1'b0;
    $display("tb_rtr: %s done at cycle %0d, %0d packets delivered so far, latency %0d..%0d", name,
             cyc, pkts_done, lat_min, lat_max);
  endtask

  task automatic start_phase(int pkts);
    for (int p = 0; p < NPORT; p++) quota[p] = pkts;
  endtask

  task automatic run_random();
    defaults();
    rate_pct = 60;
    vn1_pct = 30;
    len_random = 1'b1;
    stall_permille = 3;
    stall_min = 5;
    stall_max = 60;
    for (int p = 0; p < NPORT; p++) sink_pop_pct[p] = 70;
    start_phase(600);
    finish_phase("random");
  endtask

  task automatic run_adversarial();
    int order[5] = '{PL, PN, PS, PE, PW};
    defaults();
    dest_mode = 1;
    vn1_pct   = 30;
    for (int i = 0; i < 5; i++) begin
      target_port = order[i];
      start_phase(120);
      finish_phase($sformatf("adversarial to port %0d", order[i]));
    end
  endtask

  task automatic run_full();
    defaults();
    vn1_pct = 30;
    stall_permille = 4;
    stall_min = 300;
    stall_max = 2500;
    start_phase(250);
    finish_phase("full VCs and credit starvation");
  endtask

  task automatic run_hotspot();
    defaults();
    rate_pct = 80;
    dest_mode = 2;
    target_port = PL;
    hot_pct = 60;
    vn1_pct = 20;
    sink_pop_pct[PL] = 50;
    start_phase(500);
    finish_phase("hot spot");
  endtask

  task automatic run_alltoall();
    defaults();
    dest_mode = 3;
    vn1_pct   = 20;
    for (int p = 0; p < NPORT; p++) a2a_index[p] = p;
    start_phase(400);
    finish_phase("all-to-all");
  endtask

  // Single packets on an idle router; every flit must take the bypass, one cycle.
  task automatic run_latency();
    defaults();
    check_latency = 1'b1;
    for (int i = 0; i < 200; i++) begin
      int p;
      p = rnd_range(10, 0, NPORT - 1);
      quota[p] = 1;
      last_progress = cyc;
      while (!quotas_done() || flits_rcvd != flits_sent) begin
        @(negedge clk);
        watchdog_check("latency");
      end
      repeat (10) @(negedge clk);
    end
    finish_phase("latency");
    check_latency = 1'b0;
  endtask

  // One input streams to one output with sinks that never stall; reports flits per cycle.
  task automatic stream_case(string name, int vn, int vc, int expect_permille);
    int from;
    int to;
    int count;
    int window;
    int rate;
    int first_seq;
    int gaps;
    defaults();
    dest_mode = 1;
    target_port = (RX < MESH - 1) ? PE : PW;
    oldest_first = 1'b1;
    for (int p = 0; p < NPORT; p++) force_vn[p] = vn;
    if (vc >= 0) for (int p = 0; p < NPORT; p++) force_vc[p] = vc;
    first_seq = next_seq[PL];
    quota[PL] = 1200;
    repeat (100) @(negedge clk);
    from   = deliv[target_port][0] + deliv[target_port][1] + deliv[target_port][2]
        + deliv[target_port][3];
    window = 1000;
    repeat (window) @(negedge clk);
    to = deliv[target_port][0] + deliv[target_port][1] + deliv[target_port][2]
        + deliv[target_port][3];
    count = to - from;
    rate = count * 1000 / window;
    $display("tb_rtr: stream %s: %0d flits in %0d cycles, %0d.%03d flits per cycle", name, count,
             window, rate / 1000, rate % 1000);
    if (rate < expect_permille) begin
      fail(
          $sformatf(
          "stream %s: %0d flits per 1000 cycles, expected at least %0d", name, rate, expect_permille
          ));
    end
    quota[PL] = 0;
    finish_phase($sformatf("stream %s", name));

    // On one VC a cell leaves at one flit per cycle
    if (vn == 0 && vc >= 0) begin
      gaps = 0;
      for (int s = first_seq; s < next_seq[PL]; s++) begin
        if (pkt_out_last[PL][s] - pkt_out_first[PL][s] != pkt_len[PL][s] - 1) gaps++;
      end
      if (gaps != 0)
        fail($sformatf("stream %s: %0d cells did not leave one flit per cycle", name, gaps));
      $display("tb_rtr: stream %s: %0d cells, each left at one flit per cycle", name,
               next_seq[PL] - first_seq - gaps);
    end
  endtask

  task automatic run_stream();
    // Five-flit cells on one VC wait for an empty VC at each packet boundary.
    stream_case("VN0 one VC", 0, 0, 600);
    stream_case("VN0 both VCs", 0, -1, 990);
    // Two entries against a four-cycle credit loop.
    stream_case("VN1 one VC", 1, 0, 490);
    stream_case("VN1 both VCs", 1, -1, 990);
  endtask

  // Reset in mid-traffic, then a flit on the first cycle after reset.
  task automatic run_reset();
    defaults();
    rate_pct = 80;
    vn1_pct  = 30;
    for (int p = 0; p < NPORT; p++) sink_pop_pct[p] = 60;
    start_phase(300);
    repeat (400) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    inject_on_release = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    defaults();
    rate_pct = 80;
    vn1_pct  = 30;
    start_phase(100);
    finish_phase("reset in traffic");
    if (pkt_rx[PL][release_seq] != 1 || flit_time[PL][release_seq*MAXLEN] != release_cycle) begin
      fail("flit on the first cycle after reset was not delivered");
    end else if (pkt_out_first[PL][release_seq] != release_cycle + 3) begin
      // Its lookahead came in reset and was not taken, so the flit goes through the buffer.
      fail($sformatf(
           "flit on the first cycle after reset left in cycle %0d, expected %0d",
           pkt_out_first[PL][release_seq],
           release_cycle + 3
           ));
    end else begin
      $display("tb_rtr: flit on the input in cycle %0d, the first after reset, left in cycle %0d",
               release_cycle, pkt_out_first[PL][release_seq]);
    end
  endtask

  // DIRECTED CASES
  // Timings follow the interface specification (section Router bypass) and the router pipeline
  // of the microarchitecture (section Router). A buffered flit on the input link in cycle T is
  // on the output link in cycle T + 3 at the earliest, and a flit whose lookahead won the
  // output in cycle T - 1 is there in cycle T + 1.
  function automatic int dest_via(int p, int o);
    for (int dy = 0; dy < MESH; dy++) begin
      for (int dx = 0; dx < MESH; dx++) begin
        if (legal_dest(p, dx, dy) && xy_port(RX, RY, dx, dy) == o) return dy * MESH + dx;
      end
    end
    return -1;
  endfunction

  // Plans a packet from input p to output o, its flits on the input link from cycle at on.
  task automatic plan_packet(input int p, input int vn, input int vc, input int o, input int len,
                             input int at, output int seq);
    int dest;
    dest = dest_via(p, o);
    seq  = -1;
    if (dest < 0) begin
      fail($sformatf("bench: no destination from input %0d to output %0d", p, o));
      return;
    end
    if (plan_rd[p] == plan_n[p]) begin
      plan_rd[p] = 0;
      plan_n[p]  = 0;
    end
    if (plan_n[p] + len > PLAN_MAX) begin
      fail($sformatf("bench: plan of input %0d full", p));
      return;
    end
    seq = open_packet(p, vn, vc, dest, len);
    for (int i = 0; i < len; i++) begin
      plan_seq[p][plan_n[p]] = seq;
      plan_idx[p][plan_n[p]] = i;
      plan_at[p][plan_n[p]]  = at + i;
      plan_n[p]++;
    end
  endtask

  // Puts the unsent plan of input p in time order, keeping the order of flits planned together.
  task automatic plan_sort(int p);
    int seq;
    int idx;
    int at;
    int j;
    for (int i = plan_rd[p] + 1; i < plan_n[p]; i++) begin
      seq = plan_seq[p][i];
      idx = plan_idx[p][i];
      at  = plan_at[p][i];
      for (j = i; j > plan_rd[p] && plan_at[p][j-1] > at; j--) begin
        plan_seq[p][j] = plan_seq[p][j-1];
        plan_idx[p][j] = plan_idx[p][j-1];
        plan_at[p][j]  = plan_at[p][j-1];
      end
      plan_seq[p][j] = seq;
      plan_idx[p][j] = idx;
      plan_at[p][j]  = at;
    end
  endtask

  function automatic bit plans_sent();
    for (int p = 0; p < NPORT; p++) if (plan_rd[p] < plan_n[p]) return 1'b0;
    return 1'b1;
  endfunction

  // Waits until every planned flit is sent and delivered.
  task automatic wait_quiet(string where);
    last_progress = cyc;
    while (!plans_sent() || flits_rcvd != flits_sent) begin
      @(negedge clk);
      watchdog_check(where);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic wait_until(int c);
    while (cyc < c) @(negedge clk);
  endtask

  function automatic int lat_of(int p, int seq, int idx);
    int key;
    key = seq * MAXLEN + idx;
    if (seq < 0 || flit_out[p][key] < 0) return -1;
    return flit_out[p][key] - flit_time[p][key];
  endfunction

  // Checks the crossing time of one flit against lo..hi cycles (hi < 0: no upper bound).
  task automatic expect_lat(string what, int p, int seq, int idx, int lo, int hi);
    int lat;
    lat = lat_of(p, seq, idx);
    if (lat < 0) begin
      fail($sformatf("%s: flit %0d of packet %0d.%0d not delivered", what, idx, p, seq));
    end else if (lat < lo || (hi >= 0 && lat > hi)) begin
      fail($sformatf(
           "%s: flit %0d of packet %0d.%0d crossed in %0d cycles, expected %0d%s",
           what,
           idx,
           p,
           seq,
           lat,
           lo,
           (hi == lo) ? "" : (hi < 0 ? " or more" : $sformatf(
               " to %0d", hi
           ))
           ));
    end
  endtask

  // A bypassing VN0 head takes VC0 of its output unless VC0 is not free.
  task automatic expect_ovc(string what, int p, int seq, int vc);
    if (pkt_rx[p][seq] > 0 && pkt_ovc[p][seq] != vc) begin
      fail($sformatf(
           "%s: packet %0d.%0d on output VC %0d, expected %0d", what, p, seq, pkt_ovc[p][seq], vc));
    end
  endtask


  // Every flit of a packet alone on an idle router takes the bypass.
  task automatic run_la_free();
    int seq;
    int second;
    int count;
    defaults();
    scripted = 1'b1;
    count = 0;
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NPORT; o++) begin
        if (dest_via(p, o) < 0) continue;
        plan_packet(p, 0, (p + o) % 2, o, `EUF_CELL_FLITS + 1, cyc + 3, seq);
        wait_quiet("free output");
        for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
          expect_lat($sformatf("cell from %0d to %0d on a free output", p, o), p, seq, i, 1, 1);
        end
        expect_ovc($sformatf("cell from %0d to %0d on a free output", p, o), p, seq, 0);
        plan_packet(p, 1, o % 2, o, 1, cyc + 3, seq);
        wait_quiet("free output");
        expect_lat($sformatf("VN1 flit from %0d to %0d on a free output", p, o), p, seq, 0, 1, 1);
        count++;
      end
    end

    // Two cells back to back on the two VCs of one input
    plan_packet(PW, 0, 0, PE, `EUF_CELL_FLITS + 1, cyc + 3, seq);
    plan_packet(PW, 0, 1, PE, `EUF_CELL_FLITS + 1, cyc + 3 + `EUF_CELL_FLITS + 1, second);
    wait_quiet("back to back");
    for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
      expect_lat("first of two cells back to back", PW, seq, i, 1, 1);
      expect_lat("second of two cells back to back", PW, second, i, 1, 1);
    end
    expect_ovc("first of two cells back to back", PW, seq, 0);
    expect_ovc("second of two cells back to back", PW, second, 1);
    $display("tb_rtr: free output: %0d input and output pairs, every flit one cycle", count);
    finish_phase("lookahead on a free output");
  endtask

  // Two heads reach one output in the same cycle. One lookahead wins and its head and first
  // payload flit bypass. The other head is buffered and, as a buffered flit, beats the
  // lookahead of the winner's second payload flit, so the rest of both cells go through the
  // buffers. The output is busy in every cycle until both cells have left.
  int two_wins_a;  // ties won by the first input of two_case

  task automatic two_case(int pa, int pb, int o);
    int a;
    int b;
    int t;
    int la;
    int lb;
    int win_p;
    int win_s;
    int lose_p;
    int lose_s;
    int first;
    int last;
    string what;
    what = $sformatf("heads from %0d and %0d to %0d", pa, pb, o);
    t = cyc + 3;
    plan_packet(pa, 0, 0, o, `EUF_CELL_FLITS + 1, t, a);
    plan_packet(pb, 0, 1, o, `EUF_CELL_FLITS + 1, t, b);
    wait_quiet(what);
    if (flit_time[pa][a*MAXLEN] != t || flit_time[pb][b*MAXLEN] != t) begin
      fail($sformatf("bench: %s not sent in cycle %0d", what, t));
    end
    la = lat_of(pa, a, 0);
    lb = lat_of(pb, b, 0);
    if ((la == 1) == (lb == 1)) begin
      fail($sformatf(
           "%s: heads crossed in %0d and %0d cycles, exactly one must bypass", what, la, lb));
      return;
    end
    if (la == 1) two_wins_a++;
    win_p  = (la == 1) ? pa : pb;
    win_s  = (la == 1) ? a : b;
    lose_p = (la == 1) ? pb : pa;
    lose_s = (la == 1) ? b : a;
    expect_lat({what, ", winner"}, win_p, win_s, 0, 1, 1);
    expect_lat({what, ", winner"}, win_p, win_s, 1, 1, 1);
    for (int i = 2; i <= `EUF_CELL_FLITS; i++) begin
      expect_lat({what, ", winner behind the buffered head"}, win_p, win_s, i, 3, -1);
    end
    expect_lat({what, ", losing head"}, lose_p, lose_s, 0, 3, 3);
    expect_ovc({what, ", winner"}, win_p, win_s, 0);
    expect_ovc({what, ", loser"}, lose_p, lose_s, 1);
    for (int i = 1; i <= `EUF_CELL_FLITS; i++) begin
      expect_lat({what, ", loser"}, lose_p, lose_s, i, 3, -1);
    end
    first = 1 << 30;
    last  = 0;
    for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
      first = (flit_out[pa][a*MAXLEN+i] < first) ? flit_out[pa][a*MAXLEN+i] : first;
      first = (flit_out[pb][b*MAXLEN+i] < first) ? flit_out[pb][b*MAXLEN+i] : first;
      last  = (flit_out[pa][a*MAXLEN+i] > last) ? flit_out[pa][a*MAXLEN+i] : last;
      last  = (flit_out[pb][b*MAXLEN+i] > last) ? flit_out[pb][b*MAXLEN+i] : last;
    end
    if (first != t + 1 || last != t + 2 * (`EUF_CELL_FLITS + 1)) begin
      fail($sformatf(
           "%s: output busy from cycle %0d to %0d, expected %0d to %0d",
           what,
           first,
           last,
           t + 1,
           t + 2 * (`EUF_CELL_FLITS + 1)
           ));
    end

    // Two VN1 lookaheads in one cycle
    t = cyc + 3;
    plan_packet(pa, 1, 0, o, 1, t, a);
    plan_packet(pb, 1, 1, o, 1, t, b);
    wait_quiet(what);
    la = lat_of(pa, a, 0);
    lb = lat_of(pb, b, 0);
    if (la == 1) two_wins_a++;
    if (!((la == 1 && lb == 3) || (la == 3 && lb == 1))) begin
      fail($sformatf(
           "VN1 flits from %0d and %0d to %0d crossed in %0d and %0d cycles, expected 1 and 3",
           pa,
           pb,
           o,
           la,
           lb
           ));
    end
  endtask

  task automatic run_la_two();
    defaults();
    scripted = 1'b1;
    two_case(PW, PL, PE);
    two_case(PL, PW, PE);
    two_case(PN, PE, PS);
    two_case(PS, PW, PN);
    two_case(PE, PN, PL);
    two_case(PW, PE, PS);

    // Round-robin among lookaheads: of repeated ties of one pair (a VN0 and a VN1 tie each
    // round), neither input wins all
    two_wins_a = 0;
    for (int i = 0; i < 4; i++) two_case(PN, PW, PS);
    if (two_wins_a == 0 || two_wins_a == 8) begin
      fail($sformatf("input %0d won %0d of 8 ties with input %0d", PN, two_wins_a, PW));
    end
    finish_phase("two lookaheads for one output");
  endtask

  // QUEUED CELLS
  // Two inputs each send four cells to one output, on both VCs in turn, so heads queue at the
  // output behind cells in flight. The output sends one cell at a time and hides the credit loop
  // of each tail behind the other VC's cell, so its link carries a flit in every cycle from the
  // first head to the last tail (microarchitecture, section Router).
  task automatic queue_case(int pa, int pb, int o);
    int from_seq[NPORT];
    int seq;
    int t;
    string what;
    what = $sformatf("cells queued from %0d and %0d to %0d", pa, pb, o);
    for (int p = 0; p < NPORT; p++) from_seq[p] = next_seq[p];
    t = cyc + 3;
    for (int c = 0; c < 4; c++) begin
      plan_packet(pa, 0, c % 2, o, `EUF_CELL_FLITS + 1, t + c * (`EUF_CELL_FLITS + 1), seq);
      plan_packet(pb, 0, c % 2, o, `EUF_CELL_FLITS + 1, t + c * (`EUF_CELL_FLITS + 1), seq);
    end
    wait_quiet(what);
    pace_check(what, o, from_seq, 8 * (`EUF_CELL_FLITS + 1));
  endtask

  task automatic run_queue();
    defaults();
    scripted = 1'b1;
    queue_case(PW, PE, PN);
    queue_case(PE, PL, PW);
    queue_case(PS, PW, PN);
    queue_case(PN, PL, PS);
    finish_phase("cells queued at one output");
  endtask

  // CELLS FOR TWO OUTPUTS
  // Checks that output o carries the expected flits of the packets from from_seq on, one in
  // every cycle from the first to the last in which one of them could have left. A cycle counts
  // as idle when a flit for o had been on its input link for three cycles or more, long enough
  // to cross through the buffer, and had not left. A cycle in which no such flit was in the
  // router is a gap of the upstream and is only reported.
  task automatic pace_check(string what, int o, int from_seq[NPORT], int expected);
    int first;
    int last;
    int flits;
    int at;
    bit busy[int];
    bit waiting[int];
    string idle;
    int idle_n;
    int gaps;
    first = 1 << 30;
    last  = 0;
    flits = 0;
    for (int p = 0; p < NPORT; p++) begin
      for (int s = from_seq[p]; s < next_seq[p]; s++) begin
        if (pkt_port[p][s] != o) continue;
        for (int i = 0; i < pkt_len[p][s]; i++) begin
          at = flit_out[p][s*MAXLEN+i];
          if (at < 0) begin
            fail($sformatf("%s: flit %0d of packet %0d.%0d not delivered", what, i, p, s));
            continue;
          end
          busy[at] = 1'b1;
          for (int c = flit_time[p][s*MAXLEN+i] + 3; c < at; c++) waiting[c] = 1'b1;
          first = (at < first) ? at : first;
          last  = (at > last) ? at : last;
          flits++;
        end
      end
    end
    idle   = "";
    idle_n = 0;
    gaps   = 0;
    for (int c = first; c <= last; c++) begin
      if (busy.exists(c)) continue;
      if (waiting.exists(c)) begin
        idle = {idle, $sformatf(" %0d", c)};
        idle_n++;
      end else begin
        gaps++;
      end
    end
    $display(
        "tb_rtr: %s: %0d flits on output %0d from cycle %0d to %0d, %0d cycles with no flit for it in the router",
        what, flits, o, first, last, gaps);
    if (flits != expected) begin
      fail($sformatf("%s: %0d flits on output %0d, expected %0d", what, flits, o, expected));
    end
    if (idle_n != 0) begin
      fail($sformatf(
           "%s: %0d flits took %0d cycles on output %0d, idle with a flit waiting in cycle%s%s",
           what,
           flits,
           last - first + 1,
           o,
           (idle_n > 1) ? "s" : "",
           idle
           ));
    end
  endtask

  // Input pm sends four cells to output o on its VC0 and four to output other on its VC1, in
  // turn, while input ps sends four cells to o and input pw four to other, on both VCs in turn.
  // The cells of pm wait at both outputs, so both VCs of pm can hold cells that bid at once, and pm must
  // still send one cell at a time. If it sent the two in turn, the cell of ps would take the
  // cycles between at o, both cells at o would end together and both downstream VCs would wait
  // out the credit loop at once, leaving o idle.
  task automatic queue_mixed_case(int pm, int ps, int pw, int o, int other, bit both);
    int from_seq[NPORT];
    int seq;
    int t;
    string what;
    what = $sformatf(
        "cells from %0d to %0d and %0d, from %0d to %0d and from %0d to %0d",
        pm,
        o,
        other,
        ps,
        o,
        pw,
        other
    );
    for (int p = 0; p < NPORT; p++) from_seq[p] = next_seq[p];
    t = cyc + 3;
    for (int c = 0; c < 8; c++) begin
      plan_packet(pm, 0, c % 2, (c % 2) ? other : o, `EUF_CELL_FLITS + 1,
                  t + c * (`EUF_CELL_FLITS + 1), seq);
    end
    for (int c = 0; c < 4; c++) begin
      plan_packet(ps, 0, c % 2, o, `EUF_CELL_FLITS + 1, t + c * (`EUF_CELL_FLITS + 1), seq);
      plan_packet(pw, 0, c % 2, other, `EUF_CELL_FLITS + 1, t + c * (`EUF_CELL_FLITS + 1), seq);
    end
    wait_quiet(what);
    pace_check(what, o, from_seq, 8 * (`EUF_CELL_FLITS + 1));
    if (both) pace_check(what, other, from_seq, 8 * (`EUF_CELL_FLITS + 1));
  endtask

  task automatic run_queue_mixed();
    defaults();
    scripted = 1'b1;
    queue_mixed_case(PW, PN, PL, PS, PE, 1'b0);
    finish_phase("cells for two outputs");
  endtask

  // Every case on both outputs. Near the end of each case only input pm still has cells, for
  // both outputs, and its one buffer read serves one of them at a time, so on the RTL the other
  // output idles for five cycles with a flit waiting and this pattern runs as a known failure.
  task automatic run_queue_mixed_both();
    defaults();
    scripted = 1'b1;
    queue_mixed_case(PE, PS, PL, PN, PW, 1'b1);
    queue_mixed_case(PW, PN, PL, PS, PE, 1'b1);
    queue_mixed_case(PL, PW, PS, PE, PN, 1'b1);
    finish_phase("cells for two outputs, both outputs checked");
  endtask

  // CONTENDING BUFFERED FLIT
  // A VN1 flit from input cp waits in the router for a credit of output o, which the sink
  // holds. When the sink frees one entry, the flit requests the output as a buffered flit,
  // always the same number of cycles after the credit pulse (contend_base, measured alone).
  int contend_base;

  task automatic contend_fill(int cp, int o);
    int seq;
    sink_hold[o][2] = 1'b1;
    for (int i = 0; i < `EUF_VN1_DEPTH; i++) begin
      plan_packet(cp, 1, 0, o, 1, cyc + 3, seq);
      wait_quiet("contender fill");
    end
  endtask

  task automatic contend_block(int cp, int o, output int seq);
    plan_packet(cp, 1, 0, o, 1, cyc + 3, seq);
    repeat (12) @(negedge clk);
    if (pkt_rx[cp][seq] != 0) fail($sformatf("VN1 flit to %0d left with no credit", o));
  endtask

  // The sink frees one VN1 VC0 entry of output o; the credit pulse is on the link in cycle r.
  task automatic contend_release(int o, int k, int r);
    if (cyc > r - 1) fail($sformatf("bench: release for cycle %0d planned too late", r));
    wait_until(r - 1);
    sink_release[o][k] = 1;
    @(negedge clk);
    if (sink_credit_cycle[o][k] != r) begin
      fail($sformatf(
           "bench: credit of output %0d VC %0d pulsed in cycle %0d, planned %0d",
           o,
           k,
           sink_credit_cycle[o][k],
           r
           ));
    end
  endtask

  task automatic contend_calibrate(int cp, int o);
    int seq;
    int r;
    contend_block(cp, o, seq);
    r = cyc + 3;
    contend_release(o, 2, r);
    wait_quiet("contender alone");
    contend_base = flit_out[cp][seq*MAXLEN] - r;
    if (contend_base < 2) begin
      fail($sformatf("VN1 flit left %0d cycles after its credit came home", contend_base));
    end
    $display("tb_rtr: a buffered VN1 flit waiting for a credit leaves %0d cycles after the pulse",
             contend_base);
  endtask

  // The contender requests output o in the cycle in which the lookahead of flit hit of a cell
  // from input pa bids (hit < 0 or past the tail: no overlap). Flits ahead of flit hit bypass.
  // Flit hit loses to the buffered contender and, with every later flit of its cell, goes
  // through the buffer in order, each in exactly three cycles. The contender is not delayed.
  task automatic contend_case(string what, int cp, int pa, int o, int vc, int hit);
    int c;
    int a;
    int t;
    int r;
    int late;
    contend_block(cp, o, c);
    t = cyc + 16;
    r = t + hit + 1 - contend_base;
    plan_packet(pa, 0, vc, o, `EUF_CELL_FLITS + 1, t, a);
    contend_release(o, 2, r);
    wait_quiet(what);
    if (flit_time[pa][a*MAXLEN] != t)
      fail($sformatf("bench: %s: cell not sent in cycle %0d", what, t));
    if (flit_out[cp][c*MAXLEN] - r != contend_base) begin
      fail($sformatf(
           "%s, contender at flit %0d: buffered flit left %0d cycles after its credit, alone %0d",
           what,
           hit,
           flit_out[cp][c*MAXLEN] - r,
           contend_base
           ));
    end
    for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
      late = (hit >= 0 && hit <= `EUF_CELL_FLITS && i >= hit);
      expect_lat($sformatf("%s, contender at flit %0d", what, hit), pa, a, i, late ? 3 : 1,
                 late ? 3 : 1);
    end
  endtask

  // Buffered head against a lookahead head that took a VC a cycle before. Head h from input
  // ph loses its lookahead to the contender in cycle q and is written in q + 1. Head l from
  // input pl bids in q + 1, takes VC0 and bypasses. In q + 2 buffered heads of the output are
  // held, so the first payload lookahead of l wins, and h requests from q + 3 on: it leaves
  // in q + 5 on VC1 and the rest of l goes through the buffer.
  task automatic contend_hold_case(int cp, int ph, int pl, int o);
    int c;
    int h;
    int l;
    int q;
    int r;
    string what;
    what = "buffered head held after a lookahead head took a VC";
    contend_block(cp, o, c);
    q = cyc + 16;
    r = q + 2 - contend_base;
    plan_packet(ph, 0, 0, o, `EUF_CELL_FLITS + 1, q + 1, h);
    plan_packet(pl, 0, 1, o, `EUF_CELL_FLITS + 1, q + 2, l);
    contend_release(o, 2, r);
    wait_quiet(what);
    if (flit_out[cp][c*MAXLEN] != q + 2) begin
      fail($sformatf(
           "%s: contender left in cycle %0d, expected %0d", what, flit_out[cp][c*MAXLEN], q + 2));
    end
    expect_lat({what, ", lookahead head"}, pl, l, 0, 1, 1);
    expect_lat({what, ", its first payload flit"}, pl, l, 1, 1, 1);
    for (int i = 2; i <= `EUF_CELL_FLITS; i++) begin
      expect_lat({what, ", its later payload flits"}, pl, l, i, 3, -1);
    end
    expect_lat({what, ", buffered head"}, ph, h, 0, 4, 4);
    for (int i = 1; i <= `EUF_CELL_FLITS; i++) begin
      expect_lat({what, ", buffered cell"}, ph, h, i, 3, -1);
    end
    expect_ovc({what, ", lookahead head"}, pl, l, 0);
    expect_ovc({what, ", buffered head"}, ph, h, 1);
  endtask

  task automatic contend_drain(int o);
    sink_hold[o][2] = 1'b0;
    wait_quiet("contender drain");
  endtask

  task automatic run_la_vs_buf();
    defaults();
    scripted = 1'b1;
    contend_fill(PL, PE);
    contend_calibrate(PL, PE);
    contend_case("lookahead of a head against a buffered flit", PL, PW, PE, 0, 0);
    contend_case("lookahead of a head against a buffered flit", PL, PW, PE, 1, 0);
    contend_drain(PE);
    contend_fill(PW, PS);
    contend_calibrate(PW, PS);
    contend_case("lookahead of a head against a buffered flit", PW, PN, PS, 1, 0);
    contend_drain(PS);
    contend_fill(PS, PL);
    contend_calibrate(PS, PL);
    contend_case("lookahead of a head against a buffered flit", PS, PE, PL, 0, 0);
    contend_drain(PL);
    contend_fill(PL, PS);
    contend_calibrate(PL, PS);
    contend_hold_case(PL, PN, PE, PS);
    contend_hold_case(PL, PW, PN, PS);
    contend_drain(PS);
    finish_phase("lookahead against a buffered flit");
  endtask

  // Design review row 2: a bypassing cell against a buffered flit timed at each of its flits.
  task automatic run_la_swap();
    defaults();
    scripted = 1'b1;
    contend_fill(PL, PE);
    contend_calibrate(PL, PE);
    for (int hit = -2; hit <= `EUF_CELL_FLITS + 2; hit++) begin
      contend_case("bypassing cell against a buffered flit", PL, PW, PE, hit % 2 == 0 ? 0 : 1, hit);
    end
    contend_drain(PE);
    contend_fill(PE, PN);
    contend_calibrate(PE, PN);
    for (int hit = 0; hit <= `EUF_CELL_FLITS; hit++) begin
      contend_case("bypassing cell against a buffered flit", PE, PS, PN, hit % 2, hit);
    end
    contend_drain(PN);
    finish_phase("swapped-flit case");
  endtask

  // No credit and no free downstream VC
  task automatic run_la_nocredit();
    int f  [4];
    int a;
    int b;
    int c;
    int kb;
    int r;
    defaults();
    scripted = 1'b1;

    // VN1: two flits fill VC0 of output S, the second buffered because a VN1 lookahead needs
    // both credits, and the third waits for a credit
    sink_hold[PS][2] = 1'b1;
    plan_packet(PW, 1, 0, PS, 1, cyc + 3, f[0]);
    plan_packet(PW, 1, 0, PS, 1, cyc + 6, f[1]);
    wait_quiet("VN1 fill");
    expect_lat("VN1 flit into an empty output VC", PW, f[0], 0, 1, 1);
    expect_lat("VN1 flit with one credit of its output VC", PW, f[1], 0, 3, 3);
    plan_packet(PN, 1, 0, PS, 1, cyc + 3, f[2]);
    plan_packet(PE, 1, 1, PS, 1, cyc + 5, f[3]);
    repeat (30) @(negedge clk);
    if (pkt_rx[PN][f[2]] != 0) fail("VN1 flit left for output S with no credit");
    expect_lat("VN1 flit on the other VC of a blocked output", PE, f[3], 0, 1, 1);
    r = cyc + 3;
    contend_release(PS, 2, r);
    sink_hold[PS][2] = 1'b0;
    wait_quiet("VN1 credit back");
    expect_lat("VN1 flit that waited for a credit", PN, f[2], 0, 3, -1);
    if (flit_out[PN][f[2]*MAXLEN] < r + 2) begin
      fail($sformatf(
           "VN1 flit left in cycle %0d, its credit was on the link in cycle %0d",
           flit_out[PN][f[2]*MAXLEN],
           r
           ));
    end

    // VN0: both VCs of output E hold a cell, the next head waits for a VC with every credit
    sink_hold[PE][0] = 1'b1;
    sink_hold[PE][1] = 1'b1;
    plan_packet(PW, 0, 0, PE, `EUF_CELL_FLITS + 1, cyc + 3, a);
    plan_packet(PL, 0, 1, PE, `EUF_CELL_FLITS + 1, cyc + 12, b);
    wait_quiet("VN0 fill");
    kb = pkt_ovc[PL][b];
    plan_packet(PW, 0, 1, PE, `EUF_CELL_FLITS + 1, cyc + 3, c);
    repeat (30) @(negedge clk);
    if (pkt_rx[PW][c] != 0) fail("VN0 head left with no free VC at output E");
    sink_release[PE][kb] = `EUF_CELL_FLITS;
    repeat (30) @(negedge clk);
    if (pkt_rx[PW][c] != 0) fail("VN0 head took a VC with a credit not yet home");
    r = cyc + 3;
    contend_release(PE, kb, r);
    repeat (30) @(negedge clk);
    if (pkt_rx[PW][c] != `EUF_CELL_FLITS + 1) begin
      fail("VN0 cell did not leave once a VC had every credit home");
    end else begin
      if (pkt_ovc[PW][c] != kb) fail("VN0 head took the VC that was still full");
      if (pkt_out_first[PW][c] < r + 2) begin
        fail($sformatf(
             "VN0 head left in cycle %0d, the last credit was on the link in cycle %0d",
             pkt_out_first[PW][c],
             r
             ));
      end
      for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
        expect_lat("cell that waited for a VC", PW, c, i, 3, -1);
      end
    end
    sink_hold[PE][0] = 1'b0;
    sink_hold[PE][1] = 1'b0;
    wait_quiet("VN0 drain");
    finish_phase("lookahead with no credit or no free VC");
  endtask

  // Every input into the local output
  task automatic run_la_local();
    int seq;
    defaults();
    scripted = 1'b1;
    for (int p = 0; p < NPORT; p++) begin
      plan_packet(p, 0, p % 2, PL, `EUF_CELL_FLITS + 1, cyc + 3, seq);
      wait_quiet("local output");
      for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
        expect_lat($sformatf("cell from %0d into the local output", p), p, seq, i, 1, 1);
      end
      plan_packet(p, 1, 1 - p % 2, PL, 1, cyc + 3, seq);
      wait_quiet("local output");
      expect_lat($sformatf("VN1 flit from %0d into the local output", p), p, seq, 0, 1, 1);
    end
    two_case(PW, PS, PL);
    two_case(PN, PL, PL);
    finish_phase("bypass into the local output");
  endtask

  // Reset in each cycle of a cell's bypass, then a lookahead in the first cycle after reset.
  task automatic run_la_reset();
    int seq;
    int d;
    int e;
    int t;
    defaults();
    scripted = 1'b1;
    for (int k = 0; k <= `EUF_CELL_FLITS + 3; k++) begin
      t = cyc + 6;
      plan_packet(PW, 0, k % 2, PE, `EUF_CELL_FLITS + 1, t, seq);
      plan_packet(PL, 1, 0, PN, 1, t + 1, seq);
      plan_packet(PS, 0, 0, PL, `EUF_CELL_FLITS + 1, t + 2, seq);
      plan_packet(PE, 0, 1, PW, `EUF_CELL_FLITS + 1, t + 3, seq);
      wait_until(t - 2 + k);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      for (int p = 0; p < NPORT; p++) begin
        for (int j = 0; j < CR_W; j++) begin
          if (int'(dut.out_credit_count[(p*CR_W+j)*CNT_W+:CNT_W]) != depth(
                  j
              ) || int'(dut.in_occupancy[(p*CR_W+j)*OCC_W+:OCC_W]) != 0) begin
            fail($sformatf(
                 "reset %0d cycles into a bypass: port %0d VC %0d not at reset state", k, p, j));
          end
        end
      end
      plan_packet(PE, 0, 0, PW, `EUF_CELL_FLITS + 1, cyc + 2, d);
      plan_packet(PN, 1, 1, PS, 1, cyc + 2, e);
      wait_quiet("after reset");
      for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
        expect_lat($sformatf("cell after a reset %0d cycles into a bypass", k), PE, d, i, 1, 1);
      end
      expect_lat($sformatf("VN1 flit after a reset %0d cycles into a bypass", k), PN, e, 0, 1, 1);
    end
    finish_phase("reset while flits are on the bypass");
  endtask

  // GATED INPUT BUFFERS WOKEN BY VN0 FLITS
  // An idle input has its buffer clock off. In these cases a VN0 flit reaches such an input
  // when it cannot bypass, so it is written in the cycle its lookahead and its own arrival
  // open the gate, and it must leave intact and in order. Each flit checked here must find
  // the clock of its input off in the cycle before its lookahead.
  localparam int GateIdle = 12;  // idle cycles ahead of each case
  localparam int GateGap = 8;  // idle cycles between the flits of a spaced cell
  int gate_woken;  // flits seen to arrive at a gated input

  task automatic expect_woken(string what, int p, int seq, int idx);
    int t;
    t = flit_time[p][seq*MAXLEN+idx];
    if (t < 2 || buf_en_hist[(t-2)%BUF_EN_HIST][p] !== 1'b0) begin
      fail($sformatf(
           "%s: input %0d clock on ahead of flit %0d of packet %0d.%0d", what, p, idx, p, seq));
    end else begin
      gate_woken++;
    end
  endtask

  // A cell whose flits are GateGap idle cycles apart on the input link.
  task automatic plan_spaced(input int p, input int vc, input int o, input int at, output int seq);
    plan_packet(p, 0, vc, o, `EUF_CELL_FLITS + 1, at, seq);
    if (seq < 0) return;
    for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
      plan_at[p][plan_n[p]-(`EUF_CELL_FLITS+1)+i] = at + i * (GateGap + 1);
    end
  endtask

  // Both VN0 VCs of output o hold a cell in the sink, so a head from input p finds no VC. Its
  // cell goes into the gated buffer of p and waits there until the sink frees the VCs.
  task automatic gate_head_case(int p, int o);
    int fill[2];
    int c;
    string what;
    what = $sformatf("cell from %0d to %0d held in a woken buffer", p, o);
    sink_hold[o][0] = 1'b1;
    sink_hold[o][1] = 1'b1;
    plan_packet(p, 0, 0, o, `EUF_CELL_FLITS + 1, cyc + 3, fill[0]);
    plan_packet(p, 0, 1, o, `EUF_CELL_FLITS + 1, cyc + 3 + `EUF_CELL_FLITS + 1, fill[1]);
    wait_quiet("gate case fill");
    repeat (GateIdle) @(negedge clk);
    plan_packet(p, 0, p % 2, o, `EUF_CELL_FLITS + 1, cyc + 3, c);
    repeat (40) @(negedge clk);
    if (pkt_rx[p][c] != 0) fail($sformatf("%s: head left with no free VC", what));
    if (dut.obs_buf_en[p] !== 1'b1) fail($sformatf("%s: buffer clock off with a cell held", what));
    sink_hold[o][0] = 1'b0;
    sink_hold[o][1] = 1'b0;
    wait_quiet(what);
    expect_woken(what, p, c, 0);
    for (int i = 0; i <= `EUF_CELL_FLITS; i++) expect_lat(what, p, c, i, 3, -1);
  endtask

  // A spaced cell from input p bypasses until a buffered VN1 flit from input cp takes output o
  // in the cycle flit hit wants it. Flit hit is then written into the buffer, and every later
  // flit of the cell follows it through the buffer, each arriving after the clock has gone off
  // again in the gap.
  task automatic gate_spaced_case(int cp, int p, int o, int vc, int hit);
    int c;
    int a;
    int t;
    int r;
    string what;
    what = $sformatf("spaced cell from %0d to %0d, buffered from flit %0d", p, o, hit);
    contend_block(cp, o, c);
    t = cyc + 16 + GateIdle;
    r = t + hit * (GateGap + 1) + 1 - contend_base;
    plan_spaced(p, vc, o, t, a);
    contend_release(o, 2, r);
    wait_quiet(what);
    if (flit_out[cp][c*MAXLEN] - r != contend_base)
      fail($sformatf(
           "%s: contender left %0d cycles after its credit, alone %0d",
           what,
           flit_out[cp][c*MAXLEN] - r,
           contend_base
           ));
    for (int i = 0; i <= `EUF_CELL_FLITS; i++) begin
      expect_woken(what, p, a, i);
      expect_lat(what, p, a, i, (i < hit) ? 1 : 3, (i < hit) ? 1 : 3);
    end
  endtask

  task automatic run_gate_wake();
    int pairs[6][2];
    int contender[6];
    defaults();
    scripted = 1'b1;
    gate_woken = 0;
    pairs = '{'{PN, PS}, '{PS, PN}, '{PW, PE}, '{PE, PW}, '{PL, PE}, '{PW, PL}};
    contender = '{PL, PL, PL, PL, PW, PS};
    for (int n = 0; n < 6; n++) begin
      gate_head_case(pairs[n][0], pairs[n][1]);
      contend_fill(contender[n], pairs[n][1]);
      contend_calibrate(contender[n], pairs[n][1]);
      for (int hit = 1; hit <= `EUF_CELL_FLITS; hit++) begin
        gate_spaced_case(contender[n], pairs[n][0], pairs[n][1], (n + hit) % 2, hit);
      end
      contend_drain(pairs[n][1]);
    end
    $display("tb_rtr: %0d VN0 flits arrived at a gated input buffer", gate_woken);
    if (gate_woken == 0) fail("no flit arrived at a gated input buffer");
    finish_phase("gated buffers woken by VN0 flits");
  endtask

  // VC ALLOCATION ORDER
  // Input E streams a long packet to N on one output VC with its flits spaced out, so its
  // body flits win SA-O again and again. Inputs S, W and L send cells to N back to back and
  // take turns on the other output VC. A cell from E on its other input VC waits for that VC.
  // Its head comes after the first cell of each other input and ahead of their second, since
  // SA-O serves the older of two waiting heads first. The waiting head must not starve while
  // the slow packet streams: it has to leave before that packet ends, after at most four heads
  // of the other three inputs.
  localparam int TurnSpacing = 6;  // cycles between flits of the long packet
  localparam int TurnCells = 8;  // cells from each of the other inputs

  task automatic run_va_turn();
    int slow;
    int wait_seq;
    int seqs[NPORT][TurnCells];
    int senders[3];
    int t;
    int arrive;
    int leave;
    int passed_by;
    defaults();
    scripted = 1'b1;
    senders = '{PS, PW, PL};
    t = cyc + 4;
    plan_packet(PE, 0, 1, PN, MAXLEN, t, slow);
    for (int i = 0; i < MAXLEN; i++) plan_at[PE][plan_n[PE]-MAXLEN+i] = t + i * TurnSpacing;
    foreach (senders[s]) begin
      for (int k = 0; k < TurnCells; k++) begin
        plan_packet(senders[s], 0, k % 2, PN, `EUF_CELL_FLITS + 1, t + 2 + s, seqs[senders[s]][k]);
      end
    end
    plan_packet(PE, 0, 0, PN, `EUF_CELL_FLITS + 1, t + 5, wait_seq);
    plan_sort(PE);
    wait_quiet("VC allocation order");

    arrive = flit_time[PE][wait_seq*MAXLEN];
    leave = flit_out[PE][wait_seq*MAXLEN];
    passed_by = 0;
    foreach (senders[s]) begin
      for (int k = 0; k < TurnCells; k++) begin
        int out_at;
        out_at = flit_out[senders[s]][seqs[senders[s]][k]*MAXLEN];
        if (out_at > arrive && out_at < leave) passed_by++;
      end
    end
    $display(
        "tb_rtr: VC allocation order: head from E arrived in cycle %0d, left in %0d on VC %0d, %0d heads of other inputs left on N between",
        arrive, leave, pkt_ovc[PE][wait_seq], passed_by);
    if (flit_out[PE][slow*MAXLEN+MAXLEN-1] < leave) begin
      fail("VC allocation order: the long packet ended before the waiting head left");
    end
    if (passed_by > 4) begin
      fail($sformatf(
           "VC allocation order: %0d heads of other inputs took a VC of N while the head from E waited",
           passed_by
           ));
    end
    finish_phase("VC allocation order");
  endtask

  // HEAD ORDER
  // Heads that wait for a VC of one output leave in the order in which they came, where the
  // arbiters see them in that order. Both output VCs of N are first filled by cells that the
  // sink keeps, and the sink then frees them one at a time.
  //
  // One input: the head of W VC0 and an older head of S bid when a VC frees, and S wins. W VC0
  // then waits through cycles in which W picks nothing, and a head arrives in W VC1. At the next
  // free VC the W VC0 head must leave first.
  //
  // Two inputs: the head of W waits 24 cycles longer than that of E. The tails of the filling
  // cells from L leave the round-robin order of N at E first, yet the head of W must leave
  // first, because it is older by more than the coarsest age class (microarchitecture, section
  // Router). The same case runs at S in head_order_south, because SA-I registers the rank of a
  // pick for the output toward BF_TILE, which is N here, apart from the rank for the output of
  // its own route.
  task automatic order_fill(int pf, int o);
    int seq;
    while (sink_occ[o][0] != 0 || sink_occ[o][1] != 0) @(negedge clk);
    sink_hold[o][0] = 1'b1;
    sink_hold[o][1] = 1'b1;
    plan_packet(pf, 0, 0, o, `EUF_CELL_FLITS + 1, cyc + 3, seq);
    plan_packet(pf, 0, 1, o, `EUF_CELL_FLITS + 1, cyc + 3, seq);
    wait_quiet("output VCs filled");
  endtask

  // The sink frees output VC k of o and waits until the head of packet seq from p has left.
  task automatic order_release(int o, int k, int p, int seq, string what);
    sink_hold[o][k] = 1'b0;
    last_progress   = cyc;
    while (seq >= 0 && flit_out[p][seq*MAXLEN] < 0) begin
      @(negedge clk);
      watchdog_check(what);
    end
  endtask

  task automatic order_check(string what, int pa, int a, int pb, int b);
    wait_quiet(what);
    $display("tb_rtr: %s: older head from %0d left in cycle %0d, younger head from %0d in %0d",
             what, pa, flit_out[pa][a*MAXLEN], pb, flit_out[pb][b*MAXLEN]);
    if (flit_out[pa][a*MAXLEN] > flit_out[pb][b*MAXLEN]) begin
      fail($sformatf(
           "%s: the younger head from %0d left ahead of the older one from %0d", what, pb, pa));
    end
  endtask

  task automatic order_input_case();
    int d;
    int a;
    int b;
    string what;
    what = "heads of one input in order";
    order_fill(PE, PN);
    plan_packet(PS, 0, 0, PN, `EUF_CELL_FLITS + 1, cyc + 3, d);
    repeat (24) @(negedge clk);
    plan_packet(PW, 0, 0, PN, `EUF_CELL_FLITS + 1, cyc + 3, a);
    repeat (12) @(negedge clk);
    order_release(PN, 0, PS, d, what);
    plan_packet(PW, 0, 1, PN, `EUF_CELL_FLITS + 1, cyc + 1, b);
    repeat (4) @(negedge clk);
    order_release(PN, 1, -1, -1, what);
    order_check(what, PW, a, PW, b);
    if (flit_out[PS][d*MAXLEN] > flit_out[PW][a*MAXLEN]) begin
      fail($sformatf("%s: the head from %0d did not leave first", what, PS));
    end
    if (flit_time[PW][b*MAXLEN] >= pkt_out_last[PS][d]) begin
      fail($sformatf("bench: %s: the second head of %0d came after a VC could be free", what, PW));
    end
  endtask

  task automatic order_output_case(int o, string what);
    int a;
    int b;
    order_fill(PL, o);
    plan_packet(PW, 0, 0, o, `EUF_CELL_FLITS + 1, cyc + 3, a);
    repeat (24) @(negedge clk);
    plan_packet(PE, 0, 0, o, `EUF_CELL_FLITS + 1, cyc + 3, b);
    repeat (8) @(negedge clk);
    order_release(o, 0, -1, -1, what);
    last_progress = cyc;
    while (flit_out[PW][a*MAXLEN] < 0 && flit_out[PE][b*MAXLEN] < 0) begin
      @(negedge clk);
      watchdog_check(what);
    end
    order_release(o, 1, -1, -1, what);
    order_check(what, PW, a, PE, b);
  endtask

  // One cell at a time: W holds a cell for N in VC0 and one for E in VC1, both waiting. The
  // sink frees a VC of N and, offset cycles later, one of E. Once the cell for N has been
  // picked its flits, all buffered, leave in consecutive cycles, whatever the cycle in which the
  // head for E can first bid. The sweep of offsets puts that cycle right after the first pick.
  task automatic order_cell_case(int offset);
    int a;
    int b;
    string what;
    what = $sformatf("one cell at a time, VC of E free %0d cycles after one of N", offset);
    order_fill(PL, PN);
    order_fill(PL, PE);
    plan_packet(PW, 0, 0, PN, `EUF_CELL_FLITS + 1, cyc + 3, a);
    plan_packet(PW, 0, 1, PE, `EUF_CELL_FLITS + 1, cyc + 3, b);
    repeat (20) @(negedge clk);
    sink_hold[PN][0] = 1'b0;
    repeat (offset) @(negedge clk);
    sink_hold[PE][0] = 1'b0;
    last_progress = cyc;
    while (flit_out[PW][a*MAXLEN] < 0 || flit_out[PW][b*MAXLEN] < 0) begin
      @(negedge clk);
      watchdog_check(what);
    end
    sink_hold[PN][1] = 1'b0;
    sink_hold[PE][1] = 1'b0;
    wait_quiet(what);
    for (int i = 1; i <= `EUF_CELL_FLITS; i++) begin
      if (flit_out[PW][a*MAXLEN+i] != flit_out[PW][a*MAXLEN] + i) begin
        fail($sformatf(
             "%s: flit %0d of the cell for N left in cycle %0d, its head in %0d",
             what,
             i,
             flit_out[PW][a*MAXLEN+i],
             flit_out[PW][a*MAXLEN]
             ));
      end
    end
  endtask

  task automatic run_head_order();
    defaults();
    scripted = 1'b1;
    order_input_case();
    order_output_case(PN, "heads of two inputs in order");
    for (int offset = 0; offset < 8; offset++) order_cell_case(offset);
    finish_phase("head order");
  endtask

  task automatic run_head_order_south();
    defaults();
    scripted = 1'b1;
    order_output_case(PS, "heads of two inputs in order at S");
    finish_phase("head order at S");
  endtask

  // AGE CLASS OF A BID
  // Two heads wait for a VC of N, which the sink frees with the last credit of VC0 in cycle r,
  // so both are picked by SA-I in r and bid in SA-O in r + 1. Head A from pa arrived wait_a
  // cycles before r and head B from pb wait_b cycles before r. The wait is counted from the
  // head's arrival and compared in four classes of 4, 8, 16 and 32 cycles or more, and the
  // older head of a higher class goes first (microarchitecture, section Router). Each case is
  // set up so that A's class is at least B's and the round-robin order of N also puts A first,
  // or A's class is higher, so A must leave first. With stale_b set, the VC of B first held a
  // cell that waited 45 cycles for output S, which the sink kept full.
  localparam int RankW = `EUF_RANK_W;

  // Class of a wait, named by its lower bound in cycles
  function automatic int doc_class(int w);
    if (w >= 32) return 32;
    if (w >= 16) return 16;
    if (w >= 8) return 8;
    if (w >= 4) return 4;
    return 0;
  endfunction

  task automatic age_case(string what, int pa, int wait_a, int pb, int wait_b, bit stale_b);
    int a;
    int b;
    int x;
    int r;
    logic [RankW-1:0] rank_a;
    logic [RankW-1:0] rank_b;
    bit bid_a;
    bit bid_b;
    logic [NPORT-1:0] rr_mask;
    order_fill(PL, PN);
    if (stale_b) begin
      order_fill(PL, PS);
      plan_packet(pb, 0, 0, PS, `EUF_CELL_FLITS + 1, cyc + 3, x);
      repeat (45) @(negedge clk);
      sink_hold[PS][0] = 1'b0;
      last_progress = cyc;
      while (flit_out[pb][x*MAXLEN+`EUF_CELL_FLITS] < 0) begin
        @(negedge clk);
        watchdog_check(what);
      end
    end
    sink_release[PN][0] = `EUF_CELL_FLITS;
    while (sink_occ[PN][0] != 1) @(negedge clk);
    r = cyc + 40;
    plan_packet(pa, 0, 0, PN, `EUF_CELL_FLITS + 1, r - wait_a, a);
    plan_packet(pb, 0, 0, PN, `EUF_CELL_FLITS + 1, r - wait_b, b);
    contend_release(PN, 0, r);
    @(negedge clk);
    // SA-O of N in cycle r + 1. N is the output toward BF_TILE on this bench.
    bid_a = dut.sa_req[pa*`EUF_NPORT_BF+PN];
    bid_b = dut.sa_req[pb*`EUF_NPORT_BF+PN];
    rank_a = dut.sa_rank_bf[pa*RankW+:RankW];
    rank_b = dut.sa_rank_bf[pb*RankW+:RankW];
    rr_mask = dut.gen_out[PN].u_out.u_sao_arb.mask_reg;
    sink_hold[PN][0] = 1'b0;
    sink_hold[PN][1] = 1'b0;
    sink_hold[PS][0] = 1'b0;
    sink_hold[PS][1] = 1'b0;
    wait_quiet(what);
    if (r - flit_time[pa][a*MAXLEN] != wait_a || r - flit_time[pb][b*MAXLEN] != wait_b) begin
      fail($sformatf(
           "bench: %s: heads arrived %0d and %0d cycles before the free VC, planned %0d and %0d",
           what,
           r - flit_time[pa][a*MAXLEN],
           r - flit_time[pb][b*MAXLEN],
           wait_a,
           wait_b
           ));
    end
    $display(
        "tb_rtr: %s: in cycle %0d A from %0d (waited %0d, class %0d) bids %b rank %b, B from %0d (waited %0d, class %0d) bids %b rank %b, round-robin mask %b; A left in %0d, B in %0d",
        what, r + 1, pa, wait_a, doc_class(wait_a), bid_a, rank_a, pb, wait_b, doc_class(wait_b),
        bid_b, rank_b, rr_mask, flit_out[pa][a*MAXLEN], flit_out[pb][b*MAXLEN]);
    if (flit_out[pa][a*MAXLEN] > flit_out[pb][b*MAXLEN]) begin
      fail($sformatf(
           "%s: the head from %0d that waited %0d cycles left ahead of the head from %0d that waited %0d",
           what,
           pb,
           wait_b,
           pa,
           wait_a
           ));
    end
  endtask

  // A head that arrives in the cycle in which a VC of its output frees is picked by SA-I in that
  // cycle, and bids with the age class left by the previous cell of its VC.
  task automatic run_age_new_head();
    defaults();
    scripted = 1'b1;
    age_case("new head after a cell that waited, one cycle early", PE, 20, PW, 1, 1'b1);
    age_case("new head after a cell that waited, on the free cycle", PE, 20, PW, 0, 1'b1);
    finish_phase("age of a new head");
  endtask

  // The class bounds at the head's bid: A waited 32 or 33 cycles and B 20. The 32-cycle case
  // runs first, after reset, where the round-robin order of N puts B first.
  task automatic run_age_bound();
    defaults();
    scripted = 1'b1;
    age_case("head of 32 cycles against one of 20", PW, 32, PE, 20, 1'b0);
    age_case("head of 33 cycles against one of 20", PW, 33, PE, 20, 1'b0);
    finish_phase("age class bounds");
  endtask

  // HEAD THAT NEVER BIDS
  // Head H from W waits for a VC of N. W also sends cells to E on its VC1, and S sends cells to
  // N. Both VCs of N and of E are kept full by the sinks, which free them one at a time: each
  // round frees a VC of E in cycle e, so W picks its cell for E and holds it first from then
  // on, and a VC of N two cycles later, while that cell is still being read. The head of S bids
  // alone and takes the VC, every round. A waiting head reaches the top age class within 32
  // cycles and the SA-I hold ends with the held cell's tail, so H must not wait behind all of
  // the cells of S (microarchitecture, section Router, the starvation argument).
  localparam int StarveRounds = 12;
  bit starve_watch;
  int starve_bids;  // cycles in which W requested N in SA-O

  always @(posedge clk) begin
    if (starve_watch && dut.sa_req[PW*`EUF_NPORT_BF+PN]) starve_bids++;
  end

  task automatic run_head_starve();
    int h;
    int seq;
    int e;
    int k;
    int passed_by;
    int s_seq[StarveRounds];
    string what;
    defaults();
    scripted = 1'b1;
    what = "head of W for N while W feeds E and S feeds N";
    order_fill(PL, PN);
    order_fill(PL, PE);
    starve_bids  = 0;
    starve_watch = 1'b1;
    plan_packet(PW, 0, 0, PN, `EUF_CELL_FLITS + 1, cyc + 3, h);
    plan_packet(PW, 0, 1, PE, `EUF_CELL_FLITS + 1, cyc + 4, seq);
    plan_packet(PS, 0, 0, PN, `EUF_CELL_FLITS + 1, cyc + 3, s_seq[0]);
    for (int i = 0; i < StarveRounds; i++) begin
      k = i % 2;
      repeat (16) @(negedge clk);
      if (dut.in_occupancy[(PW*CR_W+1)*OCC_W+:OCC_W] != `EUF_CELL_FLITS + 1
          || dut.in_occupancy[(PS*CR_W+0)*OCC_W+:OCC_W] == 0) begin
        fail($sformatf("bench: %s: round %0d starts without both cells waiting", what, i));
      end
      sink_release[PE][k] = `EUF_CELL_FLITS;
      sink_release[PN][k] = `EUF_CELL_FLITS;
      while (sink_occ[PE][k] != 1 || sink_occ[PN][k] != 1) @(negedge clk);
      e = cyc + 3;
      contend_release(PE, k, e);
      contend_release(PN, k, e + 2);
      if (i + 1 < StarveRounds) begin
        plan_packet(PW, 0, 1, PE, `EUF_CELL_FLITS + 1, cyc + 3, seq);
        plan_packet(PS, 0, 0, PN, `EUF_CELL_FLITS + 1, cyc + 3, s_seq[i+1]);
      end
    end
    repeat (16) @(negedge clk);
    starve_watch = 1'b0;
    for (int v = 0; v < 2; v++) begin
      sink_hold[PN][v] = 1'b0;
      sink_hold[PE][v] = 1'b0;
    end
    wait_quiet(what);
    passed_by = 0;
    for (int i = 0; i < StarveRounds; i++) begin
      if (flit_out[PS][s_seq[i]*MAXLEN] > flit_time[PW][h*MAXLEN]
          && flit_out[PS][s_seq[i]*MAXLEN] < flit_out[PW][h*MAXLEN])
        passed_by++;
    end
    $display(
        "tb_rtr: %s: H arrived in cycle %0d and left in %0d, %0d heads of S took a VC of N in between, W bid for N in %0d cycles of the rounds",
        what, flit_time[PW][h*MAXLEN], flit_out[PW][h*MAXLEN], passed_by, starve_bids);
    if (passed_by >= StarveRounds) begin
      fail($sformatf(
           "%s: H waited %0d cycles while all %0d cells of S took a VC of N",
           what,
           flit_out[PW][h*MAXLEN] - flit_time[PW][h*MAXLEN],
           passed_by
           ));
    end
    finish_phase("head that never bids");
  endtask

  // VN0 HEAD AGAINST A VN1 STREAM
  // Inputs E and S stream VN1 flits to N on both VCs while head H from W waits for N, whose VN0
  // VCs are free. Every VN1 flit outranks a VN0 head at SA-O, so H leaves only in a cycle in
  // which no VN1 flit requests N. The starvation argument of the microarchitecture (section
  // Router) bounds the wait of a head by the cells that hold the VCs of its output, so H must
  // leave while the stream lasts.
  localparam int Vn1Flits = 200;  // VN1 flits from each streaming input

  task automatic run_head_vn1();
    int h;
    int seq;
    int first;
    int last;
    string what;
    defaults();
    scripted = 1'b1;
    what = "VN0 head of W for N against VN1 streams from E and S";
    first = -1;
    for (int i = 0; i < Vn1Flits; i++) begin
      plan_packet(PE, 1, i % 2, PN, 1, cyc + 3 + i, seq);
      if (i == 0) first = seq;
      plan_packet(PS, 1, i % 2, PN, 1, cyc + 3 + i, seq);
    end
    last = seq;
    plan_packet(PW, 0, 0, PN, `EUF_CELL_FLITS + 1, cyc + 40, h);
    wait_quiet(what);
    $display(
        "tb_rtr: %s: H arrived in cycle %0d and left in %0d; the last VN1 flit of S left in %0d",
        what, flit_time[PW][h*MAXLEN], flit_out[PW][h*MAXLEN], flit_out[PS][last*MAXLEN]);
    if (flit_out[PW][h*MAXLEN] > flit_out[PS][last*MAXLEN]) begin
      fail($sformatf(
           "%s: H waited %0d cycles, until the VN1 streams ended",
           what,
           flit_out[PW][h*MAXLEN] - flit_time[PW][h*MAXLEN]
           ));
    end
    finish_phase("VN0 head against VN1 streams");
  endtask

  // VN1 FLITS OF THE HEAD'S OWN INPUT
  // Output N frees a VC in about one cycle in five. E and L send cells to N on both VCs, and W
  // sends a stream of VN1 flits to N and one cell H. VN1 flits granted while no VC of N is free
  // must not keep the heads of E and L ahead of H at every free VC: once H has waited 32 cycles,
  // at most the bound of the router checker's a_top_head_passed may pass it (microarchitecture,
  // section Router).
  localparam int PointerCells = 30;
  localparam int PointerVn1 = 400;
  localparam int PointerPassed = 18;

  task automatic run_vn1_pointer();
    int h;
    int seq;
    int cells_e[PointerCells];
    int cells_l[PointerCells];
    int passed_by;
    int top_at;
    string what;
    defaults();
    scripted = 1'b1;
    what = "top-class head of W for N against cells of E and L and VN1 flits of W";
    sink_pop_pct[PN] = 20;
    for (int i = 0; i < PointerCells; i++) begin
      plan_packet(PE, 0, i % 2, PN, `EUF_CELL_FLITS + 1, cyc + 3, cells_e[i]);
      plan_packet(PL, 0, i % 2, PN, `EUF_CELL_FLITS + 1, cyc + 3, cells_l[i]);
    end
    for (int i = 0; i < PointerVn1; i++) plan_packet(PW, 1, i % 2, PN, 1, cyc + 3 + i, seq);
    plan_packet(PW, 0, 0, PN, `EUF_CELL_FLITS + 1, cyc + 20, h);
    plan_sort(PW);
    wait_quiet(what);
    top_at = flit_time[PW][h*MAXLEN] + 32;
    passed_by = 0;
    for (int i = 0; i < PointerCells; i++) begin
      if (flit_out[PE][cells_e[i]*MAXLEN] - 2 > top_at
          && flit_out[PE][cells_e[i]*MAXLEN] < flit_out[PW][h*MAXLEN])
        passed_by++;
      if (flit_out[PL][cells_l[i]*MAXLEN] - 2 > top_at
          && flit_out[PL][cells_l[i]*MAXLEN] < flit_out[PW][h*MAXLEN])
        passed_by++;
    end
    $display(
        "tb_rtr: %s: H arrived in cycle %0d and left in %0d, %0d heads of E and L left between its top class and its departure; last cell of E left in %0d, of L in %0d",
        what, flit_time[PW][h*MAXLEN], flit_out[PW][h*MAXLEN], passed_by,
        flit_out[PE][cells_e[PointerCells-1]*MAXLEN], flit_out[PL][cells_l[PointerCells-1]*MAXLEN]);
    if (passed_by > PointerPassed) begin
      fail($sformatf("%s: %0d heads passed H after it reached the top class, at most %0d allowed",
                     what, passed_by, PointerPassed));
    end
    finish_phase(what);
  endtask

  // Random traffic at three loads. The bench counts the bypassed hops from link timing and
  // the statistics outputs must agree in every cycle.
  task automatic random_load(string name, int rate, int pop);
    longint hops0;
    longint bypass0;
    longint hops;
    longint bypass;
    defaults();
    rate_pct = rate;
    vn1_pct = 20;
    len_random = 1'b1;
    stall_permille = 2;
    stall_min = 5;
    stall_max = 40;
    for (int p = 0; p < NPORT; p++) sink_pop_pct[p] = pop;
    hops0   = hops_seen;
    bypass0 = bypass_seen;
    start_phase(400);
    finish_phase(name);
    hops   = hops_seen - hops0;
    bypass = bypass_seen - bypass0;
    $display("tb_rtr: %s: %0d of %0d VN0 flit-hops bypassed (%0d%%)", name, bypass, hops,
             (hops > 0) ? int'(bypass * 100 / hops) : 0);
    if (bypass == 0 || bypass == hops) begin
      fail($sformatf("%s: %0d of %0d hops bypassed, both paths must be taken", name, bypass, hops));
    end
  endtask

  task automatic run_bypass_random();
    random_load("random light load", 15, 100);
    random_load("random medium load", 45, 90);
    random_load("random heavy load", 90, 70);
    // test_en opens the gates inside the clock gate wrapper, which the observation points do
    // not show, so this load checks only that traffic is unchanged.
    test_en = 1'b1;
    random_load("random medium load, clock gates forced open", 45, 90);
    test_en = 1'b0;
  endtask

  task automatic summary();
    $display(
        "tb_rtr: PATTERN=%s SEED=%0d: %0d passed, %0d failed (flit latency min %0d max %0d mean %0d.%02d over %0d flits)",
        pattern, seed, passed, failed, lat_min, lat_max,
        (lat_count > 0) ? int'(lat_sum / lat_count) : 0,
        (lat_count > 0) ? int'((lat_sum * 100 / lat_count) % 100) : 0, lat_count);
  endtask

  initial begin
    if (!$value$plusargs("PATTERN=%s", pattern)) pattern = "all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    for (int i = 0; i < 16; i++) rng[i] = 32'h9e37_79b9 * (i + 1) ^ (32'(seed) * 32'h85eb_ca6b) | 1;
    cyc = 0;
    passed = 0;
    failed = 0;
    pkts_done = 0;
    lat_min = 1 << 30;
    lat_max = 0;
    lat_sum = 0;
    lat_count = 0;
    inject_on_release = 1'b0;
    inject_pending = 1'b0;
    scripted = 1'b0;
    starve_watch = 1'b0;
    reset_low_prev = 1'b0;
    reset_last_cycle = 0;
    hops_seen = 0;
    bypass_seen = 0;
    hops_stat = 0;
    bypass_stat = 0;
    must_bypass = 0;
    for (int p = 0; p < NPORT; p++) begin
      plan_n[p] = 0;
      plan_rd[p] = 0;
      next_seq[p] = 0;
      base_seq[p] = 0;
      a2a_index[p] = 0;
      drv_flit[p] = '0;
      drv_la[p] = '0;
      drv_credit[p] = '0;
      for (int k = 0; k < CR_W; k++) deliv[p][k] = 0;
    end
    defaults();
    apply_reset(4);
    repeat (3) @(negedge clk);

    if (pattern == "latency" || pattern == "all") run_latency();
    if (pattern == "stream" || pattern == "all") run_stream();
    if (pattern == "random" || pattern == "all") run_random();
    if (pattern == "adversarial" || pattern == "all") run_adversarial();
    if (pattern == "hotspot" || pattern == "all") run_hotspot();
    if (pattern == "alltoall" || pattern == "all") run_alltoall();
    if (pattern == "full" || pattern == "all") run_full();
    if (pattern == "reset" || pattern == "all") run_reset();
    if (pattern == "la_free") run_la_free();
    if (pattern == "la_two") run_la_two();
    if (pattern == "queue") run_queue();
    if (pattern == "queue_mixed") run_queue_mixed();
    if (pattern == "queue_mixed_both") run_queue_mixed_both();
    if (pattern == "la_vs_buf") run_la_vs_buf();
    if (pattern == "la_nocredit") run_la_nocredit();
    if (pattern == "la_swap") run_la_swap();
    if (pattern == "la_local") run_la_local();
    if (pattern == "la_reset") run_la_reset();
    if (pattern == "bypass_random") run_bypass_random();
    if (pattern == "gate_wake") run_gate_wake();
    if (pattern == "va_turn") run_va_turn();
    if (pattern == "head_order") run_head_order();
    if (pattern == "head_order_south") run_head_order_south();
    if (pattern == "age_new_head") run_age_new_head();
    if (pattern == "age_bound") run_age_bound();
    if (pattern == "head_starve") run_head_starve();
    if (pattern == "head_vn1") run_head_vn1();
    if (pattern == "vn1_pointer") run_vn1_pointer();

    // Statistics against the bench's own count
    $display("tb_rtr: %0d of %0d VN0 flit-hops bypassed; statistics outputs %0d of %0d",
             bypass_seen, hops_seen, bypass_stat, hops_stat);
    $display("tb_rtr: %0d flits found free to bypass", must_bypass);
    if (hops_stat != hops_seen || bypass_stat != bypass_seen) begin
      fail("statistics outputs disagree with the hops seen on the links");
    end

    if (pkts_done == 0) fail($sformatf("pattern %s delivered no packet", pattern));
    summary();
    if (failed != 0) $fatal(1, "tb_rtr: %0d checks failed", failed);
    $finish;
  end

endmodule
