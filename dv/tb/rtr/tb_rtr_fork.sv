// Router testbench for beamformer forks, with scripted and random upstreams and six sinks.
`include "euf_defs.vh"
module tb_rtr_fork;

  parameter int FLIT_W = 256;
  parameter int RX = 1;
  parameter int RY = 1;
  parameter int HAS_BF = 1;
  parameter int BF_X = 1;
  parameter int BF_Y = 1;

  localparam int NPORT = `EUF_NPORT;
  localparam int NOUT = `EUF_NPORT_BF;
  localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CR_W = `EUF_CR_W;
  localparam int PORT_W = `EUF_PORT_W;
  localparam int KIND_W = `EUF_KIND_W;
  localparam int CELL = `EUF_CELL_FLITS + 1;
  localparam int MESH = 4;
  localparam int MAXPKT = 4096;
  localparam int MAXLEN = 8;
  localparam int PLAN_MAX = 8192;
  localparam int WATCHDOG = 4000;
  localparam int RING = 32;
  localparam int TAG_LSB = 12;  // low 21 tag bits, below the head's kind field
  localparam int TAG_HIGH_LSB = 35;  // high 11 tag bits, above it
  localparam logic [7:0] TAG_MAGIC = 8'h5A;
  localparam int PN = `EUF_PORT_N;
  localparam int PE = `EUF_PORT_E;
  localparam int PS = `EUF_PORT_S;
  localparam int PW = `EUF_PORT_WEST;
  localparam int PL = `EUF_PORT_L;
  localparam int PB = `EUF_PORT_BF;
  localparam int OCC_W = 4;
  localparam int CNT_W = 3;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NPORT*LNK_W-1:0] in_flit;
  logic [NPORT*LA_W-1:0] in_la;
  logic [NPORT*CR_W-1:0] in_credit;
  logic [NPORT*LNK_W-1:0] out_flit;
  logic [NPORT*LA_W-1:0] out_la;
  logic [NPORT*CR_W-1:0] out_credit;
  logic [LNK_W-1:0] out_bf_flit;
  logic [LA_W-1:0] out_bf_la;
  logic [CR_W-1:0] out_bf_credit;
  logic [2:0] stat_hops;
  logic [2:0] stat_bypass;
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
      .test_en(1'b0),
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

  // ROUTES
  // XY routing, where a beamformer-only packet leaves BF_TILE on the beamformer output.
  function automatic int xy_port(int cx, int cy, int dx, int dy, int kind);
    if (dx > cx) return PE;
    if (dx < cx) return PW;
    if (dy > cy) return PS;
    if (dy < cy) return PN;
    if (kind == `EUF_KIND_BF) return PB;
    return PL;
  endfunction

  // Port a packet takes at the router beyond output o.
  function automatic int far_port(int o, int dx, int dy, int kind);
    case (o)
      PN: return xy_port(RX, RY - 1, dx, dy, kind);
      PE: return xy_port(RX + 1, RY, dx, dy, kind);
      PS: return xy_port(RX, RY + 1, dx, dy, kind);
      PW: return xy_port(RX - 1, RY, dx, dy, kind);
      default: return PL;
    endcase
  endfunction

  function automatic int bf_out();
    return (HAS_BF != 0) ? PB : xy_port(RX, RY, BF_X, BF_Y, `EUF_KIND_NORMAL);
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

  // A cell of kind 1 still shares its path to BF_TILE, so BF_TILE must be legal too, and a
  // cell of kind 2 is on its way to BF_TILE.
  function automatic bit legal_packet(int p, int dest, int kind);
    if (!legal_dest(p, dest % MESH, dest / MESH)) return 1'b0;
    if (kind == `EUF_KIND_BF) return dest == BF_Y * MESH + BF_X;
    if (kind == `EUF_KIND_COPY) return legal_dest(p, BF_X, BF_Y);
    return 1'b1;
  endfunction

  // Random streams, one per model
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

  // TEST CONTROL
  string pattern;
  int seed;
  int cyc;
  int passed;
  int failed;

  task automatic fail(string msg);
    failed++;
    $error("tb_rtr_fork: cycle %0d: %s", cyc, msg);
  endtask

  // PACKETS
  // Branch 0 goes toward the packet's own destination, branch 1 toward BF_TILE.
  int pkt_vn[NPORT][MAXPKT];
  int pkt_vc[NPORT][MAXPKT];
  int pkt_dest[NPORT][MAXPKT];
  int pkt_kind[NPORT][MAXPKT];
  int pkt_len[NPORT][MAXPKT];
  bit pkt_fork[NPORT][MAXPKT];
  int pkt_port[NPORT][MAXPKT][2];
  int pkt_rx[NPORT][MAXPKT][2];
  int pkt_ovc[NPORT][MAXPKT][2];
  int flit_arr[NPORT][MAXPKT*MAXLEN];  // cycle on the input link
  int flit_dep[NPORT][MAXPKT*MAXLEN][2];  // cycle on the output link, -1 before
  int next_seq[NPORT];
  int base_seq[NPORT];
  int flits_sent;
  int departures_due;
  int departures_seen;
  int forks_seen;
  int last_progress;

  function automatic int open_packet(int p, int vn, int vc, int dest, int kind, int len);
    int seq;
    seq = next_seq[p];
    next_seq[p]++;
    pkt_vn[p][seq] = vn;
    pkt_vc[p][seq] = vc;
    pkt_dest[p][seq] = dest;
    pkt_kind[p][seq] = (vn == 1) ? 0 : kind;
    pkt_len[p][seq] = len;
    pkt_port[p][seq][0] = xy_port(RX, RY, dest % MESH, dest / MESH, pkt_kind[p][seq]);
    pkt_fork[p][seq] = (pkt_kind[p][seq] == `EUF_KIND_COPY) && (pkt_port[p][seq][0] != bf_out());
    pkt_port[p][seq][1] = bf_out();
    pkt_rx[p][seq][0] = 0;
    pkt_rx[p][seq][1] = 0;
    departures_due += pkt_fork[p][seq] ? 2 * len : len;
    return seq;
  endfunction

  // Destination and kind of a branch
  function automatic int branch_dest(int p, int seq, int b);
    return (b == 1) ? BF_Y * MESH + BF_X : pkt_dest[p][seq];
  endfunction

  function automatic int branch_kind(int p, int seq, int b);
    if (b == 1) return `EUF_KIND_BF;
    return pkt_fork[p][seq] ? `EUF_KIND_NORMAL : pkt_kind[p][seq];
  endfunction

  // Payload: a tag naming the flit and a fill derived from it. VN1 flits keep fill in the
  // bits where a VN0 head has its kind, which the router must not read.
  function automatic logic [FLIT_W-1:0] make_data(int src, int seq, int idx, int dest, int kind);
    logic [FLIT_W-1:0] d;
    logic [31:0] tag;
    logic [31:0] h;
    int vn;
    vn  = pkt_vn[src][seq];
    tag = {TAG_MAGIC, 3'(src), 1'(vn), 1'(pkt_vc[src][seq]), 3'(idx), 16'(seq)};
    h   = tag ^ 32'h2545_f491;
    for (int w = 0; w < FLIT_W / 32; w++) begin
      h = h ^ (h << 13);
      h = h ^ (h >> 17);
      h = h ^ (h << 5);
      h = h + 32'h9e37_79b9;
      d[w*32+:32] = h;
    end
    d[TAG_LSB+:21] = tag[20:0];
    d[TAG_HIGH_LSB+:11] = tag[31:21];
    if (idx == 0 || vn == 1) d[3:0] = 4'(dest);
    if (idx == 0 && vn == 0) d[`EUF_HF_KIND_LSB+:KIND_W] = KIND_W'(kind);
    if (vn == 1) d[FLIT_W-1:`EUF_V1_W] = '0;
    return d;
  endfunction

  function automatic logic [LNK_W-1:0] make_flit(int p, int seq, int idx, int b, int vc);
    logic [LNK_W-1:0] f;
    f = '0;
    f[`EUF_LF_VALID] = 1'b1;
    f[`EUF_LF_VN] = 1'(pkt_vn[p][seq]);
    f[`EUF_LF_VC] = 1'(vc);
    f[`EUF_LF_HEAD] = (idx == 0);
    f[`EUF_LF_TAIL] = (idx == pkt_len[p][seq] - 1);
    f[`EUF_LF_DATA+:FLIT_W] =
        make_data(p, seq, idx, branch_dest(p, seq, b), branch_kind(p, seq, b));
    return f;
  endfunction

  function automatic logic [LA_W-1:0] make_la(int p, int seq, int idx);
    logic [LA_W-1:0] l;
    l = '0;
    l[`EUF_LA_VALID] = 1'b1;
    l[`EUF_LA_VN] = 1'(pkt_vn[p][seq]);
    l[`EUF_LA_VC] = 1'(pkt_vc[p][seq]);
    l[`EUF_LA_HEAD] = (idx == 0);
    l[`EUF_LA_PORT_LSB+:PORT_W] = PORT_W'(pkt_port[p][seq][0]);
    l[`EUF_LA_DX_LSB+:`EUF_XY_W] = `EUF_XY_W'(pkt_dest[p][seq] % MESH);
    l[`EUF_LA_DY_LSB+:`EUF_XY_W] = `EUF_XY_W'(pkt_dest[p][seq] / MESH);
    l[`EUF_LA_KIND_LSB+:KIND_W] = KIND_W'(pkt_kind[p][seq]);
    return l;
  endfunction

  // UPSTREAM MODELS
  // Each input sends its planned flits in order, a flit at its cycle or later if its credit
  // or, for a VN0 head, its whole VC is not home yet. The lookahead goes out one cycle ahead.
  int plan_n[NPORT];
  int plan_rd[NPORT];
  int plan_seq[NPORT][PLAN_MAX];
  int plan_idx[NPORT][PLAN_MAX];
  int plan_at[NPORT][PLAN_MAX];
  int up_cred[NPORT][CR_W];
  logic [LNK_W-1:0] stage_flit[NPORT];
  logic [LNK_W-1:0] drv_flit[NPORT];
  logic [LA_W-1:0] drv_la[NPORT];

  // Random traffic
  int quota[NPORT];
  int rate_pct;
  int kind_pct[3];  // chance of each kind among VN0 cells
  int vn1_pct;
  int gap_pct;  // chance of a gap before each payload flit

  function automatic int depth(int k);
    return (k < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
  endfunction

  task automatic plan_flit(int p, int seq, int idx, int at);
    if (plan_n[p] >= PLAN_MAX) begin
      fail($sformatf("bench: plan of input %0d full", p));
      return;
    end
    plan_seq[p][plan_n[p]] = seq;
    plan_idx[p][plan_n[p]] = idx;
    plan_at[p][plan_n[p]]  = at;
    plan_n[p]++;
  endtask

  task automatic random_packet(int p);
    int vn;
    int kind;
    int dest;
    int seq;
    int at;
    int pick;
    vn   = int'(rnd_range(p, 0, 99) < vn1_pct);
    pick = rnd_range(p, 0, 99);
    kind = (pick < kind_pct[0]) ? 0 : (pick < kind_pct[0] + kind_pct[1]) ? 1 : 2;
    if (vn == 1) kind = 0;
    for (int tries = 0; tries < 64; tries++) begin
      dest = (kind == 2) ? BF_Y * MESH + BF_X : rnd_range(p, 0, MESH * MESH - 1);
      if (legal_packet(p, dest, kind)) break;
      kind = 0;
    end
    if (!legal_packet(p, dest, kind)) dest = RY * MESH + RX;
    seq = open_packet(p, vn, rnd_range(p, 0, 1), dest, kind, (vn == 1) ? 1 : CELL);
    at  = cyc + 1;
    for (int i = 0; i < pkt_len[p][seq]; i++) begin
      if (i > 0 && rnd_range(p, 0, 99) < gap_pct) at += rnd_range(p, 1, 4);
      plan_flit(p, seq, i, at);
      at++;
    end
  endtask

  task automatic upstream_cycle(int p);
    int seq;
    int idx;
    int k;
    int key;
    bit ready;
    drv_flit[p] <= stage_flit[p];
    stage_flit[p] = '0;
    drv_la[p] <= '0;
    for (int c = 0; c < CR_W; c++) if (in_credit[p*CR_W+c]) up_cred[p][c]++;
    if (plan_rd[p] >= plan_n[p] && quota[p] > 0 && rnd_range(p, 0, 99) < rate_pct) begin
      quota[p]--;
      random_packet(p);
    end
    if (plan_rd[p] >= plan_n[p]) return;
    if (plan_at[p][plan_rd[p]] > cyc + 2) return;
    seq = plan_seq[p][plan_rd[p]];
    idx = plan_idx[p][plan_rd[p]];
    k   = pkt_vn[p][seq] * 2 + pkt_vc[p][seq];
    if (pkt_vn[p][seq] == 0 && idx == 0) ready = (up_cred[p][k] == depth(k));
    else ready = (up_cred[p][k] > 0);
    if (!ready) return;
    up_cred[p][k]--;
    key = seq * MAXLEN + idx;
    stage_flit[p] = make_flit(p, seq, idx, 0, pkt_vc[p][seq]);
    if (pkt_fork[p][seq] && idx == 0) begin
      stage_flit[p][`EUF_LF_DATA+`EUF_HF_KIND_LSB+:KIND_W] = `EUF_KIND_COPY;
    end
    drv_la[p] <= make_la(p, seq, idx);
    flit_arr[p][key] = cyc + 2;
    flit_dep[p][key][0] = -1;
    flit_dep[p][key][1] = -1;
    flits_sent++;
    plan_rd[p]++;
  endtask

  // DOWNSTREAM MODELS
  // A sink takes one flit per cycle from a VC it does not hold, and returns its credit in the
  // next cycle. A held VC keeps its flits until it is released.
  int sink_occ[NOUT][CR_W];
  bit sink_hold[NOUT][CR_W];
  int sink_pop_pct[NOUT];
  bit sink_open[NOUT][2];
  int sink_open_src[NOUT][2];
  int sink_open_seq[NOUT][2];
  logic [LA_W-1:0] sink_la_prev[NOUT];
  logic [CR_W-1:0] drv_credit[NOUT];
  int credit_due[NPORT][CR_W][RING];
  int credit_seen[NPORT][CR_W][RING];

  function automatic logic [LNK_W-1:0] out_link(int o);
    return (o < NPORT) ? out_flit[o*LNK_W+:LNK_W] : out_bf_flit;
  endfunction

  function automatic logic [LA_W-1:0] out_la_of(int o);
    return (o < NPORT) ? out_la[o*LA_W+:LA_W] : out_bf_la;
  endfunction

  task automatic sink_check(int o, logic [LNK_W-1:0] f, output bit bypassed);
    logic [FLIT_W-1:0] data;
    logic [31:0] tag;
    logic [LNK_W-1:0] want;
    int src;
    int idx;
    int seq;
    int ovc;
    int b;
    int key;
    int lat;
    int last;
    int bdest;
    int bkind;
    bypassed = 1'b0;
    data = f[`EUF_LF_DATA+:FLIT_W];
    tag = {data[TAG_HIGH_LSB+:11], data[TAG_LSB+:21]};
    src = tag[23:21];
    idx = tag[18:16];
    seq = tag[15:0];
    ovc = f[`EUF_LF_VC];
    if (tag[31:24] != TAG_MAGIC || src >= NPORT || seq < base_seq[src] || seq >= next_seq[src]) begin
      fail($sformatf("output %0d: flit with an unknown tag %h", o, tag));
      return;
    end
    b = (pkt_fork[src][seq] && o == bf_out()) ? 1 : 0;
    key = seq * MAXLEN + idx;
    bdest = branch_dest(src, seq, b);
    bkind = branch_kind(src, seq, b);
    if (pkt_port[src][seq][b] != o) begin
      fail($sformatf(
           "packet %0d.%0d branch %0d left on output %0d, expected %0d",
           src,
           seq,
           b,
           o,
           pkt_port[src][seq][b]
           ));
    end
    if (pkt_rx[src][seq][b] != idx) begin
      fail($sformatf(
           "output %0d: packet %0d.%0d branch %0d flit %0d, expected flit %0d",
           o,
           src,
           seq,
           b,
           idx,
           pkt_rx[src][seq][b]
           ));
      return;
    end
    want = make_flit(src, seq, idx, b, ovc);
    if (f != want) begin
      fail($sformatf("output %0d: packet %0d.%0d branch %0d flit %0d changed", o, src, seq, b, idx
           ));
    end
    if (pkt_vn[src][seq] == 1 && ovc != pkt_vc[src][seq]) begin
      fail($sformatf("packet %0d.%0d: VN1 flit changed VC", src, seq));
    end

    // Cut-through: a head only into an empty VC, and no interleaving within a VC
    if (pkt_vn[src][seq] == 0) begin
      if (idx == 0) begin
        if (sink_occ[o][ovc] != 1 || sink_open[o][ovc]) begin
          fail($sformatf(
               "output %0d VC %0d: head of %0d.%0d into a VC that is not free", o, ovc, src, seq));
        end
        sink_open[o][ovc] = 1'b1;
        sink_open_src[o][ovc] = src;
        sink_open_seq[o][ovc] = seq;
        pkt_ovc[src][seq][b] = ovc;
      end else if (!sink_open[o][ovc] || sink_open_src[o][ovc] != src
                   || sink_open_seq[o][ovc] != seq) begin
        fail($sformatf("output %0d VC %0d: flit of %0d.%0d interleaved", o, ovc, src, seq));
      end
      if (idx == pkt_len[src][seq] - 1) sink_open[o][ovc] = 1'b0;
    end

    // Lookahead of the cycle before, with the branch's own destination and kind
    if (!sink_la_prev[o][`EUF_LA_VALID]) begin
      fail($sformatf("output %0d: flit without a lookahead", o));
    end else if (int'(sink_la_prev[o][`EUF_LA_DX_LSB+:`EUF_XY_W]) != bdest % MESH
                 || int'(sink_la_prev[o][`EUF_LA_DY_LSB+:`EUF_XY_W]) != bdest / MESH
                 || int'(sink_la_prev[o][`EUF_LA_KIND_LSB+:KIND_W]) != bkind
                 || int'(sink_la_prev[o][`EUF_LA_PORT_LSB+:PORT_W])
                 != far_port(
            o, bdest % MESH, bdest / MESH, bkind
        ) || sink_la_prev[o][`EUF_LA_HEAD] != (idx == 0) ||
            sink_la_prev[o][`EUF_LA_VC] != ovc) begin
      fail($sformatf(
           "output %0d: lookahead %h wrong for packet %0d.%0d branch %0d flit %0d",
           o,
           sink_la_prev[o],
           src,
           seq,
           b,
           idx
           ));
    end

    // Crossing time. A forking cell is buffered whole, so none of its flits crosses in one
    // cycle.
    lat = cyc - flit_arr[src][key];
    bypassed = (lat == 1);
    if (lat != 1 && lat < 3) begin
      fail($sformatf("packet %0d.%0d flit %0d crossed in %0d cycles", src, seq, idx, lat));
    end
    if (pkt_fork[src][seq] && lat == 1) begin
      fail($sformatf("flit %0d of forking cell %0d.%0d took the bypass", idx, src, seq));
    end
    flit_dep[src][key][b] = cyc;

    // Credit upstream: a bypassed flit in the cycle it leaves, a buffered one in the cycle
    // after its last read, which is one cycle before the later branch leaves.
    if (!pkt_fork[src][seq] || flit_dep[src][key][1-b] >= 0) begin
      last = cyc;
      credit_due[src][pkt_vn[src][seq]*2+pkt_vc[src][seq]][((lat==1)?last : last-1)%RING]++;
    end

    pkt_rx[src][seq][b]++;
    departures_seen++;
    last_progress = cyc;
    if (pkt_rx[src][seq][b] == pkt_len[src][seq]) passed++;
  endtask

  task automatic sink_cycle(int o, inout int hops, inout int bypasses, inout logic [NOUT-1:0] hop,
                            inout logic [NOUT-1:0] byp);
    logic [LNK_W-1:0] f;
    logic [CR_W-1:0] credit;
    bit bypassed;
    int k;
    int start;
    f = out_link(o);
    if (f[`EUF_LF_VALID]) begin
      k = {f[`EUF_LF_VN], f[`EUF_LF_VC]};
      sink_occ[o][k]++;
      if (sink_occ[o][k] > depth(k)) fail($sformatf("output %0d VC %0d: sink overflow", o, k));
      sink_check(o, f, bypassed);
      if (!f[`EUF_LF_VN]) begin
        hops++;
        hop[o] = 1'b1;
        if (bypassed) begin
          bypasses++;
          byp[o] = 1'b1;
        end
      end
    end
    sink_la_prev[o] = out_la_of(o);

    credit = '0;
    if (rnd_range(8 + o % 8, 0, 99) < sink_pop_pct[o]) begin
      start = rnd_range(8 + o % 8, 0, CR_W - 1);
      for (int i = 0; i < CR_W && credit == '0; i++) begin
        k = (start + i) % CR_W;
        if (sink_occ[o][k] > 0 && !sink_hold[o][k]) begin
          sink_occ[o][k]--;
          credit[k] = 1'b1;
        end
      end
    end
    drv_credit[o] <= credit;
  endtask

  // CYCLE CHECKS
  // Fork pulses, observation points, statistics and the credits of the cycle before, which are
  // complete once the flits on the output links of this cycle are seen.
  task automatic cycle_checks(int hops, int bypasses, logic [NOUT-1:0] hop, logic [NOUT-1:0] byp);
    int src;
    int seq;
    bit want;
    logic [31:0] tag;
    logic [LNK_W-1:0] f;
    for (int p = 0; p < NPORT; p++) begin
      f = in_flit[p*LNK_W+:LNK_W];
      want = 1'b0;
      if (f[`EUF_LF_VALID] && !f[`EUF_LF_VN] && f[`EUF_LF_HEAD]) begin
        tag  = {f[`EUF_LF_DATA+TAG_HIGH_LSB+:11], f[`EUF_LF_DATA+TAG_LSB+:21]};
        src  = tag[23:21];
        seq  = tag[15:0];
        want = pkt_fork[src][seq];
      end
      if (obs_fork[p] !== want) begin
        fail($sformatf("input %0d: obs_fork %b, forking head written %b", p, obs_fork[p], want));
      end
      if (obs_fork[p] === 1'b1) forks_seen++;
    end
    if (dut.obs_hop !== hop || dut.obs_bypass !== byp) begin
      fail($sformatf(
           "obs_hop %b obs_bypass %b, the links show %b and %b",
           dut.obs_hop,
           dut.obs_bypass,
           hop,
           byp
           ));
    end
    if (int'(stat_hops) != hops || int'(stat_bypass) != bypasses) begin
      fail($sformatf(
           "statistics %0d hops %0d bypassed, the links show %0d and %0d",
           stat_hops,
           stat_bypass,
           hops,
           bypasses
           ));
    end
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) begin
        credit_seen[p][k][cyc%RING] = int'(in_credit[p*CR_W+k]);
        if (credit_due[p][k][(cyc-1)%RING] != credit_seen[p][k][(cyc-1)%RING]) begin
          fail($sformatf(
               "input %0d VC %0d: %0d credits in cycle %0d, the flits give %0d",
               p,
               k,
               credit_seen[p][k][(cyc-1)%RING],
               cyc - 1,
               credit_due[p][k][(cyc-1)%RING]
               ));
        end
        credit_due[p][k][(cyc-1)%RING] = 0;
      end
    end
  endtask

  always @(posedge clk) begin
    int hops;
    int bypasses;
    logic [NOUT-1:0] hop;
    logic [NOUT-1:0] byp;
    if (rst_n) begin
      hops = 0;
      bypasses = 0;
      hop = '0;
      byp = '0;
      for (int o = 0; o < NOUT; o++) sink_cycle(o, hops, bypasses, hop, byp);
      cycle_checks(hops, bypasses, hop, byp);
      for (int p = 0; p < NPORT; p++) upstream_cycle(p);
    end
    cyc++;
  end

  // LINK WIRING AND CREDIT CHECKERS
  logic [CR_W*OCC_W-1:0] up_cred_vec [NPORT];
  logic [CR_W*OCC_W-1:0] sink_occ_vec[ NOUT];

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) up_cred_vec[p][k*OCC_W+:OCC_W] = OCC_W'(up_cred[p][k]);
    end
    for (int o = 0; o < NOUT; o++) begin
      for (int k = 0; k < CR_W; k++) sink_occ_vec[o][k*OCC_W+:OCC_W] = OCC_W'(sink_occ[o][k]);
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
  end
  assign out_bf_credit = drv_credit[PB];

  for (genvar o = 0; o < NOUT; o++) begin : gen_out_link
    if (o < NPORT || HAS_BF != 0) begin : gen_chk
      euf_link_chk #(
          .FLIT_W(FLIT_W),
          .SEND_W(CNT_W),
          .RECV_W(OCC_W)
      ) u_out_link_chk (
          .clk(clk),
          .rst_n(rst_n),
          .flit((o < NPORT) ? out_flit[o*LNK_W+:LNK_W] : out_bf_flit),
          .la((o < NPORT) ? out_la[o*LA_W+:LA_W] : out_bf_la),
          .credit(drv_credit[o]),
          .sender_credits(dut.out_credit_count[o*CR_W*CNT_W+:CR_W*CNT_W]),
          .receiver_occupancy(sink_occ_vec[o])
      );
    end
  end

  // PHASES
  task automatic defaults();
    rate_pct = 0;
    vn1_pct  = 0;
    gap_pct  = 0;
    kind_pct = '{0, 100, 0};
    for (int o = 0; o < NOUT; o++) begin
      sink_pop_pct[o] = 100;
      for (int k = 0; k < CR_W; k++) sink_hold[o][k] = 1'b0;
    end
    for (int p = 0; p < NPORT; p++) quota[p] = 0;
  endtask

  function automatic bit all_sent();
    for (int p = 0; p < NPORT; p++) if (plan_rd[p] < plan_n[p] || quota[p] > 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic watchdog(string where);
    if (cyc - last_progress > WATCHDOG) begin
      fail($sformatf("watchdog: nothing delivered for %0d cycles while %s", WATCHDOG, where));
      $fatal(1, "tb_rtr_fork: hung");
    end
  endtask

  // Waits until every planned flit is sent and every branch delivered.
  task automatic wait_quiet(string where);
    last_progress = cyc;
    while (!all_sent() || departures_seen != departures_due) begin
      @(negedge clk);
      watchdog(where);
    end
    repeat (4) @(negedge clk);
  endtask

  // Checks the router at rest: every branch whole, credits home, buffers empty.
  task automatic finish_phase(string name);
    for (int o = 0; o < NOUT; o++) for (int k = 0; k < CR_W; k++) sink_hold[o][k] = 1'b0;
    wait_quiet(name);
    repeat (8) @(negedge clk);
    for (int p = 0; p < NPORT; p++) begin
      for (int k = 0; k < CR_W; k++) begin
        if (up_cred[p][k] != depth(k))
          fail($sformatf("%s: input %0d VC %0d credits not home", name, p, k));
        if (int'(dut.in_occupancy[(p*CR_W+k)*OCC_W+:OCC_W]) != 0) begin
          fail($sformatf("%s: input %0d VC %0d not empty", name, p, k));
        end
      end
      for (int s = base_seq[p]; s < next_seq[p]; s++) begin
        if (pkt_rx[p][s][0] != pkt_len[p][s] || (pkt_fork[p][s] && pkt_rx[p][s][1] != pkt_len[p][s]))
        begin
          fail($sformatf("%s: packet %0d.%0d not delivered whole on every branch", name, p, s));
        end
      end
      base_seq[p] = next_seq[p];
    end
    for (int o = 0; o < NOUT; o++) begin
      for (int k = 0; k < CR_W; k++) begin
        if ((o < NPORT || HAS_BF != 0)
            && int'(dut.out_credit_count[(o*CR_W+k)*CNT_W+:CNT_W]) != depth(
                k
            )) begin
          fail($sformatf("%s: output %0d VC %0d credits not home", name, o, k));
        end
      end
    end
    $display("tb_rtr_fork: %s done at cycle %0d, %0d departures for %0d flits in, %0d forks", name,
             cyc, departures_seen, flits_sent, forks_seen);
  endtask

  // DIRECTED HELPERS
  // A destination from input p whose own route is output o, legal for the kind.
  function automatic int dest_via(int p, int o, int kind);
    for (int d = 0; d < MESH * MESH; d++) begin
      if (legal_packet(p, d, kind) && xy_port(RX, RY, d % MESH, d / MESH, kind) == o) return d;
    end
    return -1;
  endfunction

  // Plans a cell of the kind from input p to output o, flit i on the input link in cycle
  // at + i + gap[i] (gaps add up).
  task automatic plan_cell(input int p, input int vc, input int o, input int kind, input int at,
                           input int gap_after_head, output int seq);
    int dest;
    int t;
    dest = dest_via(p, o, kind);
    seq  = -1;
    if (dest < 0) return;
    seq = open_packet(p, 0, vc, dest, kind, CELL);
    t   = at;
    for (int i = 0; i < CELL; i++) begin
      plan_flit(p, seq, i, t);
      t += (i == 0) ? 1 + gap_after_head : 1;
    end
  endtask

  function automatic int dep(int p, int seq, int idx, int b);
    return flit_dep[p][seq*MAXLEN+idx][b];
  endfunction

  function automatic int arr(int p, int seq, int idx);
    return flit_arr[p][seq*MAXLEN+idx];
  endfunction

  // Kind of an ordinary cell to output o, which is kind 2 for the beamformer output
  function automatic int plain_kind(int o);
    return (o == PB) ? `EUF_KIND_BF : `EUF_KIND_NORMAL;
  endfunction

  // Outputs a fork can reach from input p, besides the one toward BF_TILE
  function automatic bit fork_pair(int p, int o);
    return o != bf_out() && o < NPORT && dest_via(p, o, `EUF_KIND_COPY) >= 0;
  endfunction

  // TESTS
  // Every input and every pair of outputs, on both VCs, with the outputs free: the cell is
  // buffered and both branches leave whole, the head three cycles after it arrived. A cell of
  // kind 1 whose two routes agree and a cell of kind 2 cross as ordinary cells on the bypass.
  task automatic run_pairs();
    int seq;
    int pairs;
    defaults();
    pairs = 0;
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NPORT; o++) begin
        for (int vc = 0; vc < 2; vc++) begin
          if (fork_pair(p, o)) begin
            plan_cell(p, vc, o, `EUF_KIND_COPY, cyc + 3, 0, seq);
            wait_quiet("fork on free outputs");
            for (int b = 0; b < 2; b++) begin
              if (dep(p, seq, 0, b) != arr(p, seq, 0) + 3) begin
                fail($sformatf(
                     "fork %0d to %0d and %0d: branch %0d head left after %0d cycles",
                     p,
                     o,
                     bf_out(),
                     b,
                     dep(
                         p, seq, 0, b
                     ) - arr(
                         p, seq, 0
                     )
                     ));
              end
            end
            pairs++;
          end
          if (o == bf_out()) begin
            plan_cell(p, vc, o, `EUF_KIND_COPY, cyc + 3, 0, seq);
            if (seq >= 0) begin
              wait_quiet("kind 1 without a fork");
              if (pkt_fork[p][seq]) fail("bench: cell expected not to fork");
              for (int i = 0; i < CELL; i++) begin
                if (dep(p, seq, i, 0) != arr(p, seq, i) + 1) begin
                  fail($sformatf(
                       "kind 1 cell %0d to %0d without a fork: flit %0d not bypassed", p, o, i));
                end
              end
            end
          end
        end
      end
      if (legal_packet(p, BF_Y * MESH + BF_X, `EUF_KIND_BF)) begin
        plan_cell(p, p % 2, (HAS_BF != 0) ? PB : bf_out(), `EUF_KIND_BF, cyc + 3, 0, seq);
        wait_quiet("kind 2");
        for (int i = 0; i < CELL; i++) begin
          if (dep(p, seq, i, 0) != arr(p, seq, i) + 1) begin
            fail($sformatf("kind 2 cell from %0d: flit %0d not bypassed on a free output", p, i));
          end
        end
      end
    end
    $display("tb_rtr_fork: %0d forking input and output pairs on both VCs", pairs / 2);
    if (pairs == 0) fail("no fork pair reachable");
    finish_phase("fork pairs");
  endtask

  // A forking cell against free outputs in every cycle of its approach, with gaps of 0 to 6
  // cycles after its head. No flit of it bypasses and both branches are whole (review row
  // B-2, counterexample router_fork_bypass).
  task automatic run_free_path();
    int seq;
    int cases;
    defaults();
    cases = 0;
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NPORT; o++) begin
        if (!fork_pair(p, o)) continue;
        for (int gap = 0; gap <= 6; gap++) begin
          plan_cell(p, gap % 2, o, `EUF_KIND_COPY, cyc + 3, gap, seq);
          wait_quiet("forking cell on free outputs");
          cases++;
        end
      end
    end
    $display("tb_rtr_fork: %0d forking cells on free outputs, none bypassed", cases);
    finish_phase("fork on a free path");
  endtask

  // A forking cell with a gap after its head long enough that the head is read by both
  // branches and freed before the first payload lookahead arrives. Every payload flit is
  // buffered and reaches both outputs (counterexample router_fork_weak).
  task automatic run_payload_la();
    int seq;
    int freed;
    defaults();
    freed = 0;
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NPORT; o++) begin
        if (!fork_pair(p, o)) continue;
        for (int gap = 3; gap <= 6; gap++) begin
          plan_cell(p, (p + gap) % 2, o, `EUF_KIND_COPY, cyc + 3, gap, seq);
          wait_quiet("gap after a forking head");
          // Both branches read the head in one cycle, two before it leaves, and its place is
          // free when the first payload lookahead arrives, one cycle before the flit.
          if (dep(p, seq, 0, 0) == dep(p, seq, 0, 1) && dep(p, seq, 0, 0) - 1 < arr(p, seq, 1) - 1)
            freed++;
        end
      end
    end
    $display("tb_rtr_fork: %0d forking cells with their head freed before the next lookahead",
             freed);
    if (freed == 0) fail("no forking head was freed before its first payload lookahead");
    finish_phase("payload lookaheads of a forking cell");
  endtask

  // Traffic from other inputs keeps the output toward BF_TILE busy with buffered flits while
  // forking cells arrive, so the branch toward BF_TILE loses payload flits to them while the
  // other branch reads on. The late branch delivers every flit in order, and each credit
  // waits for the second read (counterexample router_fork_free_one).
  task automatic run_free_late();
    int seq;
    int other;
    int late;
    int t;
    int src_c;
    int o;
    defaults();
    late = 0;
    for (int p = 0; p < NPORT; p++) begin
      for (o = 0; o < NPORT; o++) begin
        if (!fork_pair(p, o)) continue;
        src_c = -1;
        for (int c = 0; c < NPORT; c++) begin
          if (c != p && dest_via(c, bf_out(), plain_kind(bf_out())) >= 0) src_c = c;
        end
        if (src_c < 0) continue;
        for (int off = 0; off < 8; off++) begin
          t = cyc + 4;
          // Four contending cells, on alternate VCs, keep that output busy.
          for (int n = 0; n < 4; n++) begin
            plan_cell(src_c, n % 2, bf_out(), plain_kind(bf_out()), t + n * CELL, 0, other);
          end
          plan_cell(p, off % 2, o, `EUF_KIND_COPY, t + off, 0, seq);
          wait_quiet("forking cell against a busy output");
          // Both branches read the head together, and branch 1 then fell behind.
          if (dep(
                  p, seq, 0, 0
              ) == dep(
                  p, seq, 0, 1
              ) && dep(
                  p, seq, CELL - 1, 1
              ) > dep(
                  p, seq, CELL - 1, 0
              )) begin
            late++;
          end
        end
      end
    end
    $display(
        "tb_rtr_fork: %0d forking cells whose branch toward BF_TILE fell behind at a payload flit",
        late);
    if (late == 0) fail("no branch toward BF_TILE fell behind the other at a payload flit");
    finish_phase("late branch toward BF_TILE");
  endtask

  // The head of a forking cell is picked for both outputs in the cycle in which a lookahead
  // head of another input takes the last free VC of the output toward BF_TILE, whose other VC
  // the sink holds. The branch there waits for a free VC, and the other branch leaves
  // (counterexample router_fork_no_hold, extended to a fork).
  task automatic run_hold();
    int seq;
    int other;
    int park;
    int hits;
    int t;
    int src_c;
    defaults();
    hits = 0;
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NPORT; o++) begin
        if (!fork_pair(p, o)) continue;
        src_c = -1;
        for (int c = 0; c < NPORT; c++) begin
          if (c != p && dest_via(c, bf_out(), plain_kind(bf_out())) >= 0) src_c = c;
        end
        if (src_c < 0) continue;
        for (int off = -1; off <= 4; off++) begin
          // Park a cell in VC1 downstream of the output toward BF_TILE
          sink_hold[bf_out()][1] = 1'b1;
          sink_hold[bf_out()][0] = 1'b1;
          plan_cell(src_c, 1, bf_out(), plain_kind(bf_out()), cyc + 3, 0, park);
          plan_cell(src_c, 0, bf_out(), plain_kind(bf_out()), cyc + 3 + CELL, 0, park);
          repeat (2 * CELL + 10) @(negedge clk);
          sink_hold[bf_out()][0] = 1'b0;
          repeat (CELL + 10) @(negedge clk);
          t = cyc + 4;
          plan_cell(p, 0, o, `EUF_KIND_COPY, t, 0, seq);
          plan_cell(src_c, 0, bf_out(), plain_kind(bf_out()), t + 1 + off, 0, other);
          repeat (4 * CELL + 20) @(negedge clk);
          if (dep(
                  src_c, other, 0, 0
              ) == arr(
                  src_c, other, 0
              ) + 1 && dep(
                  p, seq, 0, 0
              ) >= 0 && (dep(
                  p, seq, 0, 1
              ) < 0 || dep(
                  p, seq, 0, 1
              ) > dep(
                  src_c, other, CELL - 1, 0
              )))
            hits++;
          sink_hold[bf_out()][1] = 1'b0;
          wait_quiet("forking head against a lookahead head");
        end
      end
    end
    $display(
        "tb_rtr_fork: %0d forking heads waited at the output toward BF_TILE behind a lookahead head",
        hits);
    if (hits == 0) fail("no forking head met a lookahead head taking the last free VC");
    finish_phase("hold of a forking head");
  endtask

  // The sink behind the output toward BF_TILE stops while forking cells arrive on one input.
  // Once its VCs hold a cell each, the next forking cell holds the input VC while its other
  // branch leaves, and once the sink drains every cell leaves whole and in order on both
  // outputs (counterexample router_fork_bf_stall).
  task automatic run_bf_stall();
    int seq[5];
    int held_cycles;
    defaults();
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NPORT; o++) begin
        if (!fork_pair(p, o)) continue;
        for (int k = 0; k < 2; k++) sink_hold[bf_out()][k] = 1'b1;
        for (int n = 0; n < 5; n++)
        plan_cell(p, n % 2, o, `EUF_KIND_COPY, cyc + 3 + n * CELL, 0, seq[n]);
        held_cycles = 0;
        repeat (12 * CELL) begin
          @(negedge clk);
          if (dut.in_occupancy[(p*CR_W+0)*OCC_W+:OCC_W] != '0
              && dut.in_occupancy[(p*CR_W+1)*OCC_W+:OCC_W] != '0)
            held_cycles++;
        end
        for (int n = 2; n < 4; n++) begin
          if (pkt_rx[p][seq[n]][0] != CELL || pkt_rx[p][seq[n]][1] != 0) begin
            fail($sformatf(
                 "stalled output toward BF_TILE: cell %0d from %0d sent %0d and %0d flits",
                 n,
                 p,
                 pkt_rx[p][seq[n]][0],
                 pkt_rx[p][seq[n]][1]
                 ));
          end
        end
        if (pkt_rx[p][seq[4]][0] != 0) begin
          fail($sformatf("stalled output toward BF_TILE: fifth cell from %0d entered a held VC", p
               ));
        end
        if (held_cycles == 0) fail("stalled output toward BF_TILE: input VCs not held");
        for (int k = 0; k < 2; k++) sink_hold[bf_out()][k] = 1'b0;
        wait_quiet("stalled output toward BF_TILE released");
      end
    end
    finish_phase("stalled output toward BF_TILE");
  endtask

  // One branch a whole cell ahead of the other, both ways round: the output of one branch is
  // held until the other branch has sent the whole cell.
  task automatic run_ahead();
    int seq;
    int ob;
    int cases;
    defaults();
    cases = 0;
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NPORT; o++) begin
        if (!fork_pair(p, o)) continue;
        for (int b = 0; b < 2; b++) begin
          ob = (b == 0) ? bf_out() : o;  // output held, so branch b runs ahead
          for (int k = 0; k < 2; k++) sink_hold[ob][k] = 1'b1;
          // A cell parked in each VC of the held output leaves no VC free there.
          plan_cell(p, 0, ob, plain_kind(ob), cyc + 3, 0, seq);
          plan_cell(p, 1, ob, plain_kind(ob), cyc + 3 + CELL, 0, seq);
          repeat (2 * CELL + 10) @(negedge clk);
          plan_cell(p, b, o, `EUF_KIND_COPY, cyc + 3, 0, seq);
          repeat (3 * CELL + 10) @(negedge clk);
          if (pkt_rx[p][seq][b] != CELL || pkt_rx[p][seq][1-b] != 0) begin
            fail($sformatf(
                 "input %0d: branch %0d sent %0d flits while the other sent %0d",
                 p,
                 b,
                 pkt_rx[p][seq][b],
                 pkt_rx[p][seq][1-b]
                 ));
          end
          for (int k = 0; k < 2; k++) sink_hold[ob][k] = 1'b0;
          wait_quiet("branch a whole cell ahead");
          if (dep(p, seq, CELL - 1, b) >= dep(p, seq, 0, 1 - b)) begin
            fail($sformatf("input %0d: branch %0d not a whole cell ahead", p, b));
          end
          cases++;
        end
      end
    end
    $display("tb_rtr_fork: %0d forks with one branch a whole cell ahead", cases);
    finish_phase("branch a whole cell ahead");
  endtask

  // Forking cells on both VCs of one input at once, flits interleaved on the link: the input
  // reads one flit per cycle for the four branches.
  task automatic run_vcs();
    int a;
    int b;
    int t;
    int dest_a;
    defaults();
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NPORT; o++) begin
        if (!fork_pair(p, o)) continue;
        dest_a = dest_via(p, o, `EUF_KIND_COPY);
        a = open_packet(p, 0, 0, dest_a, `EUF_KIND_COPY, CELL);
        b = open_packet(p, 0, 1, dest_a, `EUF_KIND_COPY, CELL);
        t = cyc + 3;
        for (int i = 0; i < CELL; i++) begin
          plan_flit(p, a, i, t + 2 * i);
          plan_flit(p, b, i, t + 2 * i + 1);
        end
        wait_quiet("two VCs of one input");
      end
    end
    finish_phase("two VCs of one input");
  endtask

  // Random traffic on every input, kinds 0, 1 and 2 and VN1, gaps within cells, and sinks that
  // drain at random, so forks meet contention on both outputs and every bypass timing.
  task automatic run_random(string name, int rate, int pop, int cells);
    defaults();
    rate_pct = rate;
    vn1_pct  = 15;
    gap_pct  = 20;
    kind_pct = '{40, 45, 15};
    for (int o = 0; o < NOUT; o++) sink_pop_pct[o] = pop;
    for (int p = 0; p < NPORT; p++) quota[p] = cells;
    wait_quiet(name);
    finish_phase(name);
  endtask

  // HOLD OF A FORKING CELL
  // Forking cell A in VC0 of W has branches to E and toward BF_TILE, whose VCs the sinks keep
  // full. When a VC toward BF_TILE frees, the branch of A bids there and loses to an older head
  // D of S. Then E frees, the branch of A to E is read whole and its tail is granted. Cell C,
  // which arrives later in VC1 of W and goes toward BF_TILE only, waits with the branch of A.
  // SA-I keeps a VN0 cell first from its first pick until its tail is granted, so that a later
  // cell in the other VC never takes a downstream VC ahead of a head that had already bid
  // (microarchitecture, section Router, and design review row B-7). The branch of A must
  // therefore take the next free VC toward BF_TILE, ahead of C.
  bit branch_watch;
  bit branch_bid;  // W requested the output toward BF_TILE

  always @(posedge clk) begin
    if (branch_watch && dut.sa_req[PW*NOUT+bf_out()]) branch_bid = 1'b1;
  end

  task automatic hold_branch_case(string what, int gap);
    int park;
    int freed;
    int picked;
    int a;
    int c;
    int d;
    defaults();
    for (int k = 0; k < 2; k++) begin
      sink_hold[PE][k] = 1'b1;
      sink_hold[bf_out()][k] = 1'b1;
    end
    plan_cell(PL, 0, PE, `EUF_KIND_NORMAL, cyc + 3, 0, park);
    plan_cell(PL, 1, PE, `EUF_KIND_NORMAL, cyc + 3 + CELL, 0, park);
    plan_cell(PL, 0, bf_out(), plain_kind(bf_out()), cyc + 3 + 2 * CELL, 0, park);
    plan_cell(PL, 1, bf_out(), plain_kind(bf_out()), cyc + 3 + 3 * CELL, 0, park);
    repeat (4 * CELL + 10) @(negedge clk);
    plan_cell(PS, 0, bf_out(), plain_kind(bf_out()), cyc + 3, 0, d);
    repeat (12) @(negedge clk);
    branch_bid   = 1'b0;
    branch_watch = 1'b1;
    plan_cell(PW, 0, PE, `EUF_KIND_COPY, cyc + 3, 0, a);
    repeat (gap) @(negedge clk);
    if (!pkt_fork[PW][a]) fail("bench: cell A does not fork");

    // A VC toward BF_TILE frees, and D takes it.
    sink_hold[bf_out()][0] = 1'b0;
    last_progress = cyc;
    while (dep(
        PS, d, 0, 0
    ) < 0) begin
      @(negedge clk);
      watchdog(what);
    end
    sink_hold[bf_out()][0] = 1'b1;
    repeat (gap < 4 ? gap : 4) @(negedge clk);
    branch_watch = 1'b0;
    if (!branch_bid) fail($sformatf("bench: %s: the branch of A did not bid against D", what));

    // E frees, and the branch of A to E leaves whole.
    sink_hold[PE][0] = 1'b0;
    last_progress = cyc;
    while (dep(
        PW, a, CELL - 1, 0
    ) < 0) begin
      @(negedge clk);
      watchdog(what);
    end
    plan_cell(PW, 1, bf_out(), plain_kind(bf_out()), cyc + 3, 0, c);
    repeat (gap < 4 ? 0 : gap) @(negedge clk);

    // The other VC toward BF_TILE frees.
    sink_hold[bf_out()][1] = 1'b0;
    freed = cyc;
    last_progress = cyc;
    while (dep(
        PW, a, 0, 1
    ) < 0 && dep(
        PW, c, 0, 0
    ) < 0) begin
      @(negedge clk);
      watchdog(what);
    end
    for (int k = 0; k < 2; k++) begin
      sink_hold[PE][k] = 1'b0;
      sink_hold[bf_out()][k] = 1'b0;
    end
    wait_quiet(what);
    $display(
        "tb_rtr_fork: %s: A arrived in cycle %0d, its branch to E left from %0d to %0d, its branch toward BF_TILE in %0d; C arrived in %0d and left in %0d",
        what, arr(PW, a, 0), dep(PW, a, 0, 0), dep(PW, a, CELL - 1, 0), dep(PW, a, 0, 1), arr(
        PW, c, 0), dep(PW, c, 0, 0));
    // A flit leaves three cycles after its pick, so the pick that decided came that long before
    // the first of the two heads left.
    picked = ((dep(PW, a, 0, 1) < dep(PW, c, 0, 0)) ? dep(PW, a, 0, 1) : dep(PW, c, 0, 0)) - 3;
    $display("tb_rtr_fork: %s: released the second VC toward BF_TILE in cycle %0d, the first head picked in %0d, %0d cycles after A arrived",
             what, freed, picked, picked - arr(PW, a, 0));
    if (gap < 4 && picked - arr(PW, a, 0) >= 32) begin
      fail($sformatf("bench: %s: A reached the top class before the pick", what));
    end
    if (dep(PW, c, 0, 0) < dep(PW, a, 0, 1)) begin
      fail($sformatf(
           "%s: C took a VC toward BF_TILE ahead of the branch of A, which bid before C arrived",
           what
           ));
    end
  endtask

  // The branch of A competes with C after 12 cycles of each wait, when A is of the top class,
  // and with shorter waits, when it is not, so that only the SA-I hold keeps A ahead of C.
  task automatic run_hold_branch();
    hold_branch_case("forking cell of W against a later cell of its other VC", 12);
    finish_phase("hold of a forking cell");
  endtask

  task automatic run_hold_branch_young();
    hold_branch_case("forking cell of W below the top class against a later cell", 2);
    finish_phase("hold of a forking cell below the top class");
  endtask

  task automatic summary();
    $display("tb_rtr_fork: PATTERN=%s SEED=%0d: %0d passed, %0d failed", pattern, seed, passed,
             failed);
  endtask

  initial begin
    if (!$value$plusargs("PATTERN=%s", pattern)) pattern = "all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    for (int i = 0; i < 16; i++) rng[i] = 32'h6a09_e667 * (i + 3) ^ (32'(seed) * 32'hbb67_ae85) | 1;
    cyc = 0;
    passed = 0;
    failed = 0;
    flits_sent = 0;
    departures_due = 0;
    departures_seen = 0;
    forks_seen = 0;
    last_progress = 0;
    branch_watch = 1'b0;
    branch_bid = 1'b0;
    for (int p = 0; p < NPORT; p++) begin
      plan_n[p] = 0;
      plan_rd[p] = 0;
      next_seq[p] = 0;
      base_seq[p] = 0;
      stage_flit[p] = '0;
      drv_flit[p] = '0;
      drv_la[p] = '0;
      for (int k = 0; k < CR_W; k++) begin
        up_cred[p][k] = depth(k);
        for (int c = 0; c < RING; c++) begin
          credit_due[p][k][c]  = 0;
          credit_seen[p][k][c] = 0;
        end
      end
    end
    for (int o = 0; o < NOUT; o++) begin
      drv_credit[o]   = '0;
      sink_la_prev[o] = '0;
      for (int k = 0; k < CR_W; k++) sink_occ[o][k] = 0;
      for (int v = 0; v < 2; v++) sink_open[o][v] = 1'b0;
    end
    defaults();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    if (pattern == "pairs" || pattern == "all") run_pairs();
    if (pattern == "free_path" || pattern == "all") run_free_path();
    if (pattern == "payload_la" || pattern == "all") run_payload_la();
    if (pattern == "free_late" || pattern == "all") run_free_late();
    if (pattern == "hold" || pattern == "all") run_hold();
    if (pattern == "bf_stall" || pattern == "all") run_bf_stall();
    if (pattern == "ahead" || pattern == "all") run_ahead();
    if (pattern == "vcs" || pattern == "all") run_vcs();
    if (pattern == "hold_branch") run_hold_branch();
    if (pattern == "hold_branch_young") run_hold_branch_young();
    if (pattern == "random" || pattern == "all") begin
      run_random("random light load", 20, 100, 300);
      run_random("random heavy load", 90, 60, 400);
    end

    $display("tb_rtr_fork: %0d flits in, %0d departures, %0d forks", flits_sent, departures_seen,
             forks_seen);
    if (departures_seen != departures_due) fail("departures differ from the flits in and forks");
    if (passed == 0) fail("no packet delivered");
    summary();
    $finish;
  end

endmodule
