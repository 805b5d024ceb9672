// Unit testbench of the router with upstream and downstream models on all five ports.
`include "euf_defs.vh"
module tb_rtr;

  parameter int FLIT_W = 256;
  parameter int RX = 1;
  parameter int RY = 2;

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
  localparam int TAG_LSB = 12;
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
  logic [2:0] stat_hops;
  logic [2:0] stat_bypass;

  always #5 clk = ~clk;

  euf_rtr #(
      .FLIT_W(FLIT_W),
      .X(RX),
      .Y(RY)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_flit(in_flit),
      .in_la(in_la),
      .in_credit(in_credit),
      .out_flit(out_flit),
      .out_la(out_la),
      .out_credit(out_credit),
      .stat_hops(stat_hops),
      .stat_bypass(stat_bypass)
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
    d[TAG_LSB+:32] = tag;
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

  // DOWNSTREAM MODEL STATE
  int sink_occ[NPORT][CR_W];
  int sink_stall[NPORT];
  bit sink_open[NPORT][2];
  int sink_open_src[NPORT][2];
  int sink_open_seq[NPORT][2];
  logic [LA_W-1:0] sink_la_prev[NPORT];
  logic [CR_W-1:0] drv_credit[NPORT];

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
    stage_flit[p] = make_flit(p, vn, vc, seq, idx);
    drv_la[p] <= make_la(p, vn, vc, seq, idx);
    up_cred[p][vn*2+vc]--;
    flit_time[p][seq*MAXLEN+idx] = cyc + 1;
    flits_sent++;
  endtask

  task automatic fail(string msg);
    failed++;
    $error("tb_rtr: cycle %0d: %s", cyc, msg);
  endtask

  // UPSTREAM MODELS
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
    data = f[`EUF_LF_DATA+:FLIT_W];
    tag  = data[TAG_LSB+:32];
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
    lat = (cyc - 1) - flit_time[src][seq*MAXLEN+idx];
    if (lat < lat_min) lat_min = lat;
    if (lat > lat_max) lat_max = lat;
    lat_sum += lat;
    lat_count++;
    if (check_latency && lat != 3) begin
      fail($sformatf(
           "packet %0d.%0d flit %0d took %0d cycles with no contention", src, seq, idx, lat));
    end

    if (idx == 0) pkt_out_first[src][seq] = cyc - 1;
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
        if (sink_occ[o][k] > 0) begin
          sink_occ[o][k]--;
          credit[k] = 1'b1;
          break;
        end
      end
    end
    drv_credit[o] <= credit;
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
    end else begin
      for (int o = 0; o < NPORT; o++) sink_cycle(o);
      for (int p = 0; p < NPORT; p++) upstream_cycle(p);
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
    for (int p = 0; p < NPORT; p++) begin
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

  // Single packets on an idle router; every flit must take exactly three cycles.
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
    end else begin
      $display("tb_rtr: flit on the input in cycle %0d, the first after reset, left in cycle %0d",
               release_cycle, pkt_out_first[PL][release_seq]);
    end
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
    for (int p = 0; p < NPORT; p++) begin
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

    if (pkts_done == 0) fail($sformatf("pattern %s delivered no packet", pattern));
    summary();
    if (failed != 0) $fatal(1, "tb_rtr: %0d checks failed", failed);
    $finish;
  end

endmodule
