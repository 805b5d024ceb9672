// Bound checks of the router: buffers, flit order, XY routes, credits, lookaheads, bypass and forks.
`include "euf_defs.vh"
module euf_rtr_chk #(
    parameter int FLIT_W = 256,
    parameter int X = 0,
    parameter int Y = 0,
    parameter int HAS_BF = 0,
    parameter int BF_X = 0,
    parameter int BF_Y = 0,
    parameter int OCC_W = 4,
    parameter int CNT_W = 3
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] in_flit,
    input logic [              `EUF_NPORT*`EUF_LA_W-1:0] in_la,
    input logic [              `EUF_NPORT*`EUF_CR_W-1:0] in_credit,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] out_flit,
    input logic [              `EUF_NPORT*`EUF_LA_W-1:0] out_la,
    input logic [              `EUF_NPORT*`EUF_CR_W-1:0] out_credit,
    input logic [             `EUF_LF_CTRL_W+FLIT_W-1:0] out_bf_flit,
    input logic [                         `EUF_LA_W-1:0] out_bf_la,
    input logic [                         `EUF_CR_W-1:0] out_bf_credit,
    input logic [                        `EUF_NPORT-1:0] obs_fork,
    input logic [                                   2:0] stat_hops,
    input logic [                                   2:0] stat_bypass,
    input logic [        `EUF_NPORT*`EUF_CR_W*OCC_W-1:0] in_occupancy,
    input logic [     `EUF_NPORT_BF*`EUF_CR_W*CNT_W-1:0] out_credit_count,
    input logic [                      `EUF_NPORT*2-1:0] in_sel_vcid,
    input logic [                        `EUF_NPORT-1:0] in_grant,
    input logic [                        `EUF_NPORT-1:0] in_arrive_bypass,
    input logic [          `EUF_NPORT_BF*`EUF_NPORT-1:0] out_grant,
    input logic [          `EUF_NPORT_BF*`EUF_NPORT-1:0] out_bypass_grant,
    input logic [                     `EUF_NPORT_BF-1:0] obs_hop,
    input logic [                     `EUF_NPORT_BF-1:0] obs_bypass,
    input logic [                        `EUF_NPORT-1:0] obs_buf_en
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int NPORT = `EUF_NPORT;
  localparam int NOUT = `EUF_NPORT_BF;
  localparam int NOUT_USED = (HAS_BF != 0) ? NOUT : NPORT;
  localparam int CR_W = `EUF_CR_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam int NCHK = NOUT * CR_W;
  localparam int KIND_W = `EUF_KIND_W;
  localparam int CTRL_W = `EUF_LF_CTRL_W;

  function automatic int depth(int vcid);
    return (vcid < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
  endfunction

  // XY route, where a beamformer-only packet leaves BF_TILE on the beamformer output
  function automatic int xy_port(int cx, int cy, int dx, int dy, int kind);
    if (dx > cx) return `EUF_PORT_E;
    if (dx < cx) return `EUF_PORT_WEST;
    if (dy > cy) return `EUF_PORT_S;
    if (dy < cy) return `EUF_PORT_N;
    if (kind == `EUF_KIND_BF) return `EUF_PORT_BF;
    return `EUF_PORT_L;
  endfunction

  // Route at the router on the far side of output o.
  function automatic int next_port(int o, int dx, int dy, int kind);
    case (o)
      `EUF_PORT_N: return xy_port(X, Y - 1, dx, dy, kind);
      `EUF_PORT_E: return xy_port(X + 1, Y, dx, dy, kind);
      `EUF_PORT_S: return xy_port(X, Y + 1, dx, dy, kind);
      `EUF_PORT_WEST: return xy_port(X - 1, Y, dx, dy, kind);
      default: return `EUF_PORT_L;
    endcase
  endfunction

  // Output toward BF_TILE
  function automatic int bf_out();
    if (HAS_BF != 0) return `EUF_PORT_BF;
    return xy_port(X, Y, BF_X, BF_Y, `EUF_KIND_NORMAL);
  endfunction

  // A head of kind 1 forks where its own route and the route toward BF_TILE differ.
  function automatic bit forks(logic [LNK_W-1:0] f);
    int kind;
    int dx;
    int dy;
    kind = f[`EUF_LF_DATA+`EUF_HF_KIND_LSB+:KIND_W];
    dx = f[`EUF_LF_DATA+`EUF_HF_DX_LSB+:`EUF_XY_W];
    dy = f[`EUF_LF_DATA+`EUF_HF_DY_LSB+:`EUF_XY_W];
    return !f[`EUF_LF_VN] && f[`EUF_LF_HEAD] && kind == `EUF_KIND_COPY
        && xy_port(X, Y, dx, dy, kind) != bf_out();
  endfunction

  // The flit as branch b of a forking cell leaves: the head of the branch toward BF_TILE as
  // kind 2 with the coordinates of BF_TILE, the other as kind 0.
  function automatic logic [LNK_W-1:0] branch_flit(logic [LNK_W-1:0] f, bit forked, int b);
    logic [LNK_W-1:0] g;
    g = f;
    if (forked && f[`EUF_LF_HEAD]) begin
      if (b == 1) begin
        g[`EUF_LF_DATA+`EUF_HF_KIND_LSB+:KIND_W] = `EUF_KIND_BF;
        g[`EUF_LF_DATA+`EUF_HF_DX_LSB+:`EUF_XY_W] = `EUF_XY_W'(BF_X);
        g[`EUF_LF_DATA+`EUF_HF_DY_LSB+:`EUF_XY_W] = `EUF_XY_W'(BF_Y);
      end else begin
        g[`EUF_LF_DATA+`EUF_HF_KIND_LSB+:KIND_W] = `EUF_KIND_NORMAL;
      end
    end
    return g;
  endfunction

  // ALL OUTPUT LINKS
  // The beamformer output is output code 5, idle where HAS_BF is 0.
  logic [NOUT*LNK_W-1:0] out_flit_all;
  logic [NOUT*LA_W-1:0] out_la_all;
  logic [NOUT*CR_W-1:0] out_credit_all;

  assign out_flit_all = {out_bf_flit, out_flit};
  assign out_la_all = {out_bf_la, out_la};
  assign out_credit_all = {out_bf_credit, out_credit};

  // LINK CONTROL VIEWS
  // The control bits and the head fields of each link, apart from its payload, so that the
  // blocks below that read no payload do not run again on a payload change.
  logic [NPORT*CTRL_W-1:0] in_ctrl;
  logic [NOUT*CTRL_W-1:0] out_ctrl;
  logic [NOUT*`EUF_XY_W-1:0] out_dx;
  logic [NOUT*`EUF_XY_W-1:0] out_dy;
  logic [NOUT*KIND_W-1:0] out_kind;
  logic [NPORT-1:0] in_fork_head;  // a VN0 head on the input link that forks here
  logic [NPORT*KIND_W-1:0] in_kind;
  logic [NPORT*2*`EUF_XY_W-1:0] in_dest;

  for (genvar p = 0; p < NPORT; p++) begin : gen_view_in
    assign in_ctrl[p*CTRL_W+:CTRL_W] = in_flit[p*LNK_W+:CTRL_W];
    assign in_fork_head[p] = in_flit[p*LNK_W+`EUF_LF_VALID] && forks(in_flit[p*LNK_W+:LNK_W]);
    assign in_kind[p*KIND_W+:KIND_W] = in_flit[p*LNK_W+`EUF_LF_DATA+`EUF_HF_KIND_LSB+:KIND_W];
    assign in_dest[p*2*`EUF_XY_W+:2*`EUF_XY_W] = in_flit[p*LNK_W+`EUF_LF_DATA+:2*`EUF_XY_W];
  end

  for (genvar p = 0; p < NOUT; p++) begin : gen_view
    assign out_ctrl[p*CTRL_W+:CTRL_W] = out_flit_all[p*LNK_W+:CTRL_W];
    assign out_dx[p*`EUF_XY_W+:`EUF_XY_W] =
        out_flit_all[p*LNK_W+`EUF_LF_DATA+`EUF_HF_DX_LSB+:`EUF_XY_W];
    assign out_dy[p*`EUF_XY_W+:`EUF_XY_W] =
        out_flit_all[p*LNK_W+`EUF_LF_DATA+`EUF_HF_DY_LSB+:`EUF_XY_W];
    assign out_kind[p*KIND_W+:KIND_W] =
        out_flit_all[p*LNK_W+`EUF_LF_DATA+`EUF_HF_KIND_LSB+:KIND_W];
  end

  // SHADOW STATE
  int in_held[NPORT][CR_W];  // flits written minus credits returned
  logic in_open[NPORT][2];  // VN0 packet between head and tail
  logic in_open_fork[NPORT][2];  // that packet forks here
  int out_cred[NOUT][CR_W];
  logic out_open[NOUT][2];
  int out_la_port_open[NOUT][2];
  int out_la_kind_open[NOUT][2];
  logic [LA_W-1:0] la_prev[NOUT];
  logic [LA_W-1:0] in_la_prev[NPORT];

  // CHECK VECTORS, one bit per port and VC
  logic [NCHK-1:0] bad_overflow;
  logic [NCHK-1:0] bad_occupancy;
  logic [NCHK-1:0] bad_credit_back;
  logic [NCHK-1:0] bad_in_order;
  logic [NCHK-1:0] bad_out_order;
  logic [NCHK-1:0] bad_vct;
  logic [NCHK-1:0] bad_out_credit;
  logic [NOUT-1:0] bad_route;
  logic [NOUT-1:0] bad_la;
  logic [NOUT-1:0] bad_vn1_single;
  logic [NPORT-1:0] bad_in_kind;
  logic [NPORT-1:0] bad_fork_pulse;
  int hops;

  always_comb begin
    bad_overflow = '0;
    bad_occupancy = '0;
    bad_credit_back = '0;
    bad_in_order = '0;
    bad_out_order = '0;
    bad_vct = '0;
    bad_out_credit = '0;
    bad_route = '0;
    bad_la = '0;
    bad_vn1_single = '0;
    bad_in_kind = '0;
    bad_fork_pulse = '0;
    hops = 0;
    for (int p = 0; p < NPORT; p++) begin
      logic [CTRL_W-1:0] fi;
      int ki;
      int kind;
      fi = in_ctrl[p*CTRL_W+:CTRL_W];
      ki = {fi[`EUF_LF_VN], fi[`EUF_LF_VC]};
      kind = in_kind[p*KIND_W+:KIND_W];
      for (int k = 0; k < CR_W; k++) begin
        int held_now;
        held_now = in_held[p][k] - int'(in_credit[p*CR_W+k]);
        // Input buffers
        if (in_credit[p*CR_W+k] && in_held[p][k] == 0) bad_credit_back[p*CR_W+k] = 1'b1;
        if (int'(in_occupancy[(p*CR_W+k)*OCC_W+:OCC_W]) != held_now || held_now > depth(k)) begin
          bad_occupancy[p*CR_W+k] = 1'b1;
        end
        if (fi[`EUF_LF_VALID] && ki == k && held_now >= depth(k)) bad_overflow[p*CR_W+k] = 1'b1;
      end
      // Input packet order
      if (fi[`EUF_LF_VALID]) begin
        if (fi[`EUF_LF_VN]) begin
          if (!(fi[`EUF_LF_HEAD] && fi[`EUF_LF_TAIL])) bad_vn1_single[p] = 1'b1;
        end else if (fi[`EUF_LF_HEAD]) begin
          if (in_open[p][ki] || in_held[p][ki] - int'(in_credit[p*CR_W+ki]) != 0) begin
            bad_in_order[p*CR_W+ki] = 1'b1;
          end
        end else if (!in_open[p][ki]) begin
          bad_in_order[p*CR_W+ki] = 1'b1;
        end
      end
      // Kind of an arriving head: its lookahead carried it, a beamformer-only packet goes to
      // BF_TILE, and kind 3 is never sent.
      if (fi[`EUF_LF_VALID] && !fi[`EUF_LF_VN] && fi[`EUF_LF_HEAD]) begin
        if (kind == 3) bad_in_kind[p] = 1'b1;
        if (kind == `EUF_KIND_BF && in_dest[p*2*`EUF_XY_W+:2*`EUF_XY_W]
            != {`EUF_XY_W'(BF_Y), `EUF_XY_W'(BF_X)}) begin
          bad_in_kind[p] = 1'b1;
        end
        if (in_la_prev[p][`EUF_LA_VALID]
            && int'(in_la_prev[p][`EUF_LA_KIND_LSB+:KIND_W]) != kind) begin
          bad_in_kind[p] = 1'b1;
        end
      end
      // Fork pulse with the head of each forking cell written
      if (obs_fork[p] != (in_fork_head[p] && !in_arrive_bypass[p])) bad_fork_pulse[p] = 1'b1;
    end
    for (int p = 0; p < NOUT_USED; p++) begin
      logic [CTRL_W-1:0] fo;
      logic [LA_W-1:0] la_now;
      int ko;
      int dx;
      int dy;
      int kind;
      fo = out_ctrl[p*CTRL_W+:CTRL_W];
      ko = {fo[`EUF_LF_VN], fo[`EUF_LF_VC]};
      dx = out_dx[p*`EUF_XY_W+:`EUF_XY_W];
      dy = out_dy[p*`EUF_XY_W+:`EUF_XY_W];
      kind = fo[`EUF_LF_VN] ? 0 : out_kind[p*KIND_W+:KIND_W];
      la_now = out_la_all[p*LA_W+:LA_W];
      for (int k = 0; k < CR_W; k++) begin
        int pipe_now;
        // Output credits. The counter takes a credit two cycles before the flit is on the link.
        pipe_now = int'(la_now[`EUF_LA_VALID] && {la_now[`EUF_LA_VN], la_now[`EUF_LA_VC]} == k)
            + int'(fo[`EUF_LF_VALID] && ko == k);
        if (out_cred[p][k] < 0 || out_cred[p][k] > depth(
                k
            ) || int'(out_credit_count[(p*CR_W+k)*CNT_W+:CNT_W]) != out_cred[p][k] - pipe_now) begin
          bad_out_credit[p*CR_W+k] = 1'b1;
        end
        if (out_credit_all[p*CR_W+k] && out_cred[p][k] >= depth(k)) begin
          bad_out_credit[p*CR_W+k] = 1'b1;
        end
      end
      if (la_prev[p][`EUF_LA_VALID] && !fo[`EUF_LF_VALID]) bad_la[p] = 1'b1;
      // Output packet order, cut-through and route
      if (fo[`EUF_LF_VALID]) begin
        if (!fo[`EUF_LF_VN]) hops++;
        if (fo[`EUF_LF_VN]) begin
          if (!(fo[`EUF_LF_HEAD] && fo[`EUF_LF_TAIL])) bad_vn1_single[p] = 1'b1;
          if (p == `EUF_PORT_BF) bad_route[p] = 1'b1;
        end else if (fo[`EUF_LF_HEAD]) begin
          if (out_open[p][ko]) bad_out_order[p*CR_W+ko] = 1'b1;
          if (out_cred[p][ko] != depth(ko)) bad_vct[p*CR_W+ko] = 1'b1;
        end else if (!out_open[p][ko]) begin
          bad_out_order[p*CR_W+ko] = 1'b1;
        end
        if (fo[`EUF_LF_HEAD] && xy_port(X, Y, dx, dy, kind) != p) bad_route[p] = 1'b1;
        // Lookahead of the cycle before
        if (!la_prev[p][`EUF_LA_VALID]) begin
          bad_la[p] = 1'b1;
        end else if (fo[`EUF_LF_HEAD]) begin
          if (int'(la_prev[p][`EUF_LA_PORT_LSB+:`EUF_PORT_W]) != next_port(p, dx, dy, kind)) begin
            bad_la[p] = 1'b1;
          end
          if (int'(la_prev[p][`EUF_LA_DX_LSB+:`EUF_XY_W]) != dx
              || int'(la_prev[p][`EUF_LA_DY_LSB+:`EUF_XY_W]) != dy) begin
            bad_la[p] = 1'b1;
          end
          if (int'(la_prev[p][`EUF_LA_KIND_LSB+:KIND_W]) != kind) bad_la[p] = 1'b1;
        end else if (!fo[`EUF_LF_VN]) begin
          if (int'(la_prev[p][`EUF_LA_PORT_LSB+:`EUF_PORT_W]) != out_la_port_open[p][ko]) begin
            bad_la[p] = 1'b1;
          end
          if (int'(la_prev[p][`EUF_LA_KIND_LSB+:KIND_W]) != out_la_kind_open[p][ko]) begin
            bad_la[p] = 1'b1;
          end
        end
      end
    end
  end

  // SHADOW UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        for (int k = 0; k < CR_W; k++) in_held[p][k] <= 0;
        for (int v = 0; v < 2; v++) begin
          in_open[p][v] <= 1'b0;
          in_open_fork[p][v] <= 1'b0;
        end
        in_la_prev[p] <= '0;
      end
      for (int p = 0; p < NOUT; p++) begin
        for (int k = 0; k < CR_W; k++) out_cred[p][k] <= depth(k);
        for (int v = 0; v < 2; v++) begin
          out_open[p][v] <= 1'b0;
          out_la_port_open[p][v] <= `EUF_PORT_L;
          out_la_kind_open[p][v] <= 0;
        end
        la_prev[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        logic [CTRL_W-1:0] fi;
        fi = in_ctrl[p*CTRL_W+:CTRL_W];
        in_la_prev[p] <= in_la[p*LA_W+:LA_W];
        for (int k = 0; k < CR_W; k++) begin
          in_held[p][k] <= in_held[p][k] - int'(in_credit[p*CR_W+k])
              + int'(fi[`EUF_LF_VALID] && {fi[`EUF_LF_VN], fi[`EUF_LF_VC]} == k);
        end
        if (fi[`EUF_LF_VALID] && !fi[`EUF_LF_VN]) begin
          in_open[p][fi[`EUF_LF_VC]] <= !fi[`EUF_LF_TAIL];
          if (fi[`EUF_LF_HEAD]) in_open_fork[p][fi[`EUF_LF_VC]] <= in_fork_head[p];
        end
      end
      for (int p = 0; p < NOUT; p++) begin
        logic [CTRL_W-1:0] fo;
        fo = out_ctrl[p*CTRL_W+:CTRL_W];
        la_prev[p] <= out_la_all[p*LA_W+:LA_W];
        for (int k = 0; k < CR_W; k++) begin
          out_cred[p][k] <= out_cred[p][k] + int'(out_credit_all[p*CR_W+k])
              - int'(fo[`EUF_LF_VALID] && {fo[`EUF_LF_VN], fo[`EUF_LF_VC]} == k);
        end
        if (fo[`EUF_LF_VALID] && !fo[`EUF_LF_VN]) begin
          out_open[p][fo[`EUF_LF_VC]] <= !fo[`EUF_LF_TAIL];
          if (fo[`EUF_LF_HEAD]) begin
            out_la_port_open[p][fo[`EUF_LF_VC]] <= int'(la_prev[p][`EUF_LA_PORT_LSB+:`EUF_PORT_W]);
            out_la_kind_open[p][fo[`EUF_LF_VC]] <= int'(la_prev[p][`EUF_LA_KIND_LSB+:KIND_W]);
          end
        end
      end
    end
  end

  // INPUT BUFFERS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (chk_off) bad_overflow == '0)
  else $error("%m: flit written into a full VC (port*4+vc mask %h)", bad_overflow);

  a_occupancy :
  assert property (@(posedge clk) disable iff (chk_off) bad_occupancy == '0)
  else $error("%m: buffer count differs from flits written minus credits (mask %h)", bad_occupancy);

  a_credit_for_entry :
  assert property (@(posedge clk) disable iff (chk_off) bad_credit_back == '0)
  else $error("%m: credit returned for an empty VC (mask %h)", bad_credit_back);

  a_in_order :
  assert property (@(posedge clk) disable iff (chk_off) bad_in_order == '0)
  else $error("%m: input VN0 packet out of order or head into a busy VC (mask %h)", bad_in_order);

  // OUTPUT LINKS
  a_out_order :
  assert property (@(posedge clk) disable iff (chk_off) bad_out_order == '0)
  else $error("%m: output VN0 flits of two packets interleave on one VC (mask %h)", bad_out_order);

  a_cut_through :
  assert property (@(posedge clk) disable iff (chk_off) bad_vct == '0)
  else $error("%m: VN0 head sent to a VC that is not empty (mask %h)", bad_vct);

  a_out_credit :
  assert property (@(posedge clk) disable iff (chk_off) bad_out_credit == '0)
  else $error("%m: output credits out of range or counter mismatch (mask %h)", bad_out_credit);

  a_xy_route :
  assert property (@(posedge clk) disable iff (chk_off) bad_route == '0)
  else $error("%m: head left on a port XY routing does not give (mask %h)", bad_route);

  a_lookahead :
  assert property (@(posedge clk) disable iff (chk_off) bad_la == '0)
  else $error("%m: lookahead missing or with a wrong next-router port (mask %h)", bad_la);

  a_vn1_single :
  assert property (@(posedge clk) disable iff (chk_off) bad_vn1_single == '0)
  else $error("%m: VN1 flit not both head and tail (mask %h)", bad_vn1_single);

  // KINDS AND FORKS
  a_in_kind :
  assert property (@(posedge clk) disable iff (chk_off) bad_in_kind == '0)
  else $error("%m: head of kind 3, of kind 2 away from BF_TILE, or its lookahead's kind differs (mask %h)",
              bad_in_kind);

  a_fork_pulse :
  assert property (@(posedge clk) disable iff (chk_off) bad_fork_pulse == '0)
  else $error("%m: obs_fork %b differs from the forking heads written (mask %h)", obs_fork,
              bad_fork_pulse);

  a_bf_placement :
  assert property (@(posedge clk) disable iff (chk_off)
      (HAS_BF == 0) || (X == BF_X && Y == BF_Y))
  else $error("%m: HAS_BF %0d at (%0d, %0d) with BF_TILE at (%0d, %0d)", HAS_BF, X, Y, BF_X, BF_Y);

  // FLIT ORDER ACROSS THE ROUTER
  // Every arriving flit joins a queue of its input VC, and a flit of a forking cell also joins
  // a second queue for the branch toward BF_TILE, each with the flit as that branch must send
  // it. The source of each departing flit is followed from the grants, and the flit must be the
  // front of its branch's queue. A flit that left one cycle after it arrived took the bypass,
  // since the buffered path takes three.
  typedef struct packed {
    logic [LNK_W-1:0] flit;
    longint arrived;
    logic forked;
  } entry_t;

  entry_t q[NPORT][CR_W][2][$];
  longint cycle;
  logic [1:0] br_vcid[NPORT];  // input VC of each input's BR register
  logic st_valid_sh[NOUT];  // output o crosses in this cycle
  logic st_bypass_sh[NOUT];
  int st_in_sh[NOUT];
  logic dep_valid_sh[NOUT];  // output o drives its link in this cycle
  int dep_in_sh[NOUT];
  int dep_vc_sh[NOUT];
  logic [NOUT-1:0] bad_order;
  logic [NOUT-1:0] bad_class;
  logic [NOUT-1:0] bad_stray;
  int bypass_hops;

  // Branch queue a departure on output o takes from. The branch toward BF_TILE of a forking
  // cell always leaves on bf_out(), where the other branch of that cell never goes.
  function automatic int dep_branch(int o, int p, int k);
    if (o == bf_out() && q[p][k][1].size() != 0
        && (q[p][k][0].size() == 0 || q[p][k][0][0].forked)) begin
      return 1;
    end
    return 0;
  endfunction

  always_comb begin
    bad_order   = '0;
    bad_class   = '0;
    bad_stray   = '0;
    bypass_hops = 0;
    for (int o = 0; o < NOUT_USED; o++) begin
      logic [CTRL_W-1:0] fo;
      int b;
      fo = out_ctrl[o*CTRL_W+:CTRL_W];
      b  = dep_branch(o, dep_in_sh[o], dep_vc_sh[o]);
      if (fo[`EUF_LF_VALID] != dep_valid_sh[o]) begin
        bad_stray[o] = 1'b1;
      end else if (fo[`EUF_LF_VALID]) begin
        if (q[dep_in_sh[o]][dep_vc_sh[o]][b].size() == 0) begin
          bad_stray[o] = 1'b1;
        end else begin
          entry_t e;
          logic [LNK_W-1:0] want;
          logic [LNK_W-1:0] got;
          e = q[dep_in_sh[o]][dep_vc_sh[o]][b][0];
          want = e.flit;
          got = out_flit_all[o*LNK_W+:LNK_W];
          want[`EUF_LF_VC] = 1'b0;
          got[`EUF_LF_VC] = 1'b0;
          if (want != got) bad_order[o] = 1'b1;
          if (!fo[`EUF_LF_VN]) begin
            if (obs_bypass[o] != (cycle - e.arrived == 1)) bad_class[o] = 1'b1;
            if (cycle - e.arrived == 1) bypass_hops++;
            // A forking cell is buffered whole.
            if (e.forked && cycle - e.arrived == 1) bad_class[o] = 1'b1;
          end
        end
      end
      if (obs_hop[o] != (fo[`EUF_LF_VALID] && !fo[`EUF_LF_VN])) bad_class[o] = 1'b1;
    end
    for (int o = NOUT_USED; o < NOUT; o++) begin
      if (obs_hop[o] || obs_bypass[o] || out_ctrl[o*CTRL_W+`EUF_LF_VALID]) bad_stray[o] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int p = 0; p < NPORT; p++) begin
        for (int k = 0; k < CR_W; k++) begin
          q[p][k][0].delete();
          q[p][k][1].delete();
        end
        br_vcid[p] <= '0;
      end
      for (int o = 0; o < NOUT; o++) begin
        st_valid_sh[o] <= 1'b0;
        st_bypass_sh[o] <= 1'b0;
        st_in_sh[o] <= 0;
        dep_valid_sh[o] <= 1'b0;
        dep_in_sh[o] <= 0;
        dep_vc_sh[o] <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      for (int o = 0; o < NOUT_USED; o++) begin
        int b;
        b = dep_branch(o, dep_in_sh[o], dep_vc_sh[o]);
        if (out_ctrl[o*CTRL_W+`EUF_LF_VALID] && dep_valid_sh[o]
            && q[dep_in_sh[o]][dep_vc_sh[o]][b].size() != 0) begin
          void'(q[dep_in_sh[o]][dep_vc_sh[o]][b].pop_front());
        end
      end
      for (int p = 0; p < NPORT; p++) begin
        if (in_ctrl[p*CTRL_W+`EUF_LF_VALID]) begin
          logic [LNK_W-1:0] f;
          logic [1:0] k;
          logic forked;
          f = in_flit[p*LNK_W+:LNK_W];
          k = {f[`EUF_LF_VN], f[`EUF_LF_VC]};
          forked = f[`EUF_LF_HEAD] ? in_fork_head[p] : (!f[`EUF_LF_VN] && in_open_fork[p][k[0]]);
          q[p][k][0].push_back('{flit: branch_flit(f, forked, 0), arrived: cycle, forked: forked});
          if (forked) begin
            q[p][k][1].push_back('{flit: branch_flit(f, forked, 1), arrived: cycle, forked: forked});
          end
        end
        if (in_grant[p]) br_vcid[p] <= in_sel_vcid[p*2+:2];
      end
      for (int o = 0; o < NOUT; o++) begin
        logic [NPORT-1:0] g;
        logic [NPORT-1:0] b;
        int src;
        g   = out_grant[o*NPORT+:NPORT];
        b   = out_bypass_grant[o*NPORT+:NPORT];
        src = 0;
        for (int p = 0; p < NPORT; p++) if (g[p] || b[p]) src = p;
        st_valid_sh[o] <= (g != '0) || (b != '0);
        st_bypass_sh[o] <= (b != '0);
        st_in_sh[o] <= src;
        dep_valid_sh[o] <= st_valid_sh[o];
        dep_in_sh[o] <= st_in_sh[o];
        dep_vc_sh[o] <= st_bypass_sh[o] ? int'({in_flit[st_in_sh[o]*LNK_W+`EUF_LF_VN],
            in_flit[st_in_sh[o]*LNK_W+`EUF_LF_VC]}) : int'(br_vcid[st_in_sh[o]]);
      end
    end
  end

  a_flit_order :
  assert property (@(posedge clk) disable iff (chk_off) bad_order == '0)
  else $error("%m: flit left out of arrival order or changed (output mask %h)", bad_order);

  a_flit_source :
  assert property (@(posedge clk) disable iff (chk_off) bad_stray == '0)
  else $error("%m: flit on an output with no granted source flit (output mask %h)", bad_stray);

  a_obs_bypass :
  assert property (@(posedge clk) disable iff (chk_off) bad_class == '0)
  else $error("%m: obs_hop or obs_bypass differs from the flit's own path, or a forking cell bypassed (mask %h)", bad_class);

  // BYPASS RULE
  // A flit bypasses only if its VC was empty and not written in the cycle of its lookahead,
  // and no earlier flit of its cell went into the buffer.
  logic [CR_W-1:0] empty_prev[NPORT];
  logic [CR_W-1:0] written_prev[NPORT];
  logic [1:0] cell_buffered[NPORT];
  logic [NPORT-1:0] bad_bypass;

  always_comb begin
    bad_bypass = '0;
    for (int p = 0; p < NPORT; p++) begin
      logic [CTRL_W-1:0] fi;
      int k;
      fi = in_ctrl[p*CTRL_W+:CTRL_W];
      k  = {fi[`EUF_LF_VN], fi[`EUF_LF_VC]};
      if (in_arrive_bypass[p]) begin
        if (!empty_prev[p][k] || written_prev[p][k]) bad_bypass[p] = 1'b1;
        if (!fi[`EUF_LF_VN] && cell_buffered[p][fi[`EUF_LF_VC]]) bad_bypass[p] = 1'b1;
        if (in_fork_head[p]) bad_bypass[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        empty_prev[p] <= '1;
        written_prev[p] <= '0;
        cell_buffered[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        logic [CTRL_W-1:0] fi;
        fi = in_ctrl[p*CTRL_W+:CTRL_W];
        for (int k = 0; k < CR_W; k++) begin
          empty_prev[p][k] <= (in_occupancy[(p*CR_W+k)*OCC_W+:OCC_W] == '0);
          written_prev[p][k] <= fi[`EUF_LF_VALID] && !in_arrive_bypass[p]
              && ({fi[`EUF_LF_VN], fi[`EUF_LF_VC]} == k);
        end
        if (fi[`EUF_LF_VALID] && !fi[`EUF_LF_VN] && !in_arrive_bypass[p]) begin
          cell_buffered[p][fi[`EUF_LF_VC]] <= !fi[`EUF_LF_TAIL];
        end
      end
    end
  end

  a_bypass_rule :
  assert property (@(posedge clk) disable iff (chk_off) bad_bypass == '0)
  else $error("%m: flit bypassed a VC that was busy or held its cell, or a forking head bypassed (input mask %h)",
              bad_bypass);

  // BUFFER CLOCK
  logic [NPORT-1:0] buf_needed;

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      buf_needed[p] = (in_occupancy[p*CR_W*OCC_W+:CR_W*OCC_W] != '0)
          || in_ctrl[p*CTRL_W+`EUF_LF_VALID] || in_la[p*LA_W+`EUF_LA_VALID];
    end
  end

  a_buffer_clock :
  assert property (@(posedge clk) disable iff (chk_off) (buf_needed & ~obs_buf_en) == '0)
  else $error("%m: buffer clock off with a flit or lookahead present (mask %h)", buf_needed);

  // OPERAND ISOLATION
  // An output link register loads only with a valid flit, so its data holds while it is idle.
  logic [NOUT*FLIT_W-1:0] out_data_prev;
  logic [NOUT-1:0] bad_held;

  always_ff @(posedge clk) begin
    for (int o = 0; o < NOUT; o++) begin
      out_data_prev[o*FLIT_W+:FLIT_W] <= out_flit_all[o*LNK_W+`EUF_LF_CTRL_W+:FLIT_W];
    end
  end

  always_comb begin
    for (int o = 0; o < NOUT; o++) begin
      bad_held[o] = !out_flit_all[o*LNK_W+`EUF_LF_VALID]
          && (out_flit_all[o*LNK_W+`EUF_LF_CTRL_W+:FLIT_W] !== out_data_prev[o*FLIT_W+:FLIT_W]);
    end
  end

  // The data register has no reset and may load at the reset edge while the valid bit clears,
  // so the comparison skips the cycle after a reset. The disable condition sees the registers
  // after the edge, hence two edges of history.
  logic [1:0] held_live_reg;
  always_ff @(posedge clk) held_live_reg <= {held_live_reg[0], rst_n === 1'b1};

  a_link_data_held :
  assert property (@(posedge clk) disable iff (chk_off || held_live_reg !== 2'b11) bad_held == '0)
  else $error("%m: output link data changed with no valid flit (mask %h)", bad_held);

  // SWITCH AND BUFFER READS
  // Twins of the router job helpers that the flit count proofs assume. Each crossbar select
  // has one source, each buffer read has one select or, for a forking cell, at most two with
  // one of them the output toward BF_TILE, each bypass flag has exactly one select, SA-I never
  // picks an empty VC, and a bypass flag has its flit on the link with the VC empty.
  for (genvar o = 0; o < NOUT_USED; o++) begin : gen_switch_out
    wire [NPORT-1:0] xbar_sel = gen_out[o].u_out.xbar_reg;
    wire [NPORT-1:0] bypass_sel = gen_out[o].u_out.bypass_reg;

    a_switch_one_source :
    assert property (@(posedge clk) disable iff (chk_off)
        $onehot0(xbar_sel) && $onehot0(bypass_sel) && !(xbar_sel != '0 && bypass_sel != '0))
    else $error("%m: output %0d crossbar %b, bypass %b", o, xbar_sel, bypass_sel);
  end

  for (genvar p = 0; p < NPORT; p++) begin : gen_switch_in
    wire [NOUT-1:0] xbar_col;
    wire [NOUT-1:0] bypass_col;
    wire br_valid = gen_in[p].u_in.br_valid_reg;
    wire br_fork = gen_in[p].u_in.br_fork_reg;
    wire bypass_in = gen_in[p].u_in.bypass_reg;
    wire sel_valid = gen_in[p].u_in.sel_valid_reg;
    wire [1:0] sel_vcid = gen_in[p].u_in.sel_vcid_reg;
    wire [CTRL_W-1:0] fi = in_ctrl[p*CTRL_W+:CTRL_W];
    wire [1:0] vcid = {fi[`EUF_LF_VN], fi[`EUF_LF_VC]};
    wire [1:0] cell_buf = {gen_in[p].u_in.gen_vn0[1].cell_buf_reg,
                           gen_in[p].u_in.gen_vn0[0].cell_buf_reg};

    for (genvar o = 0; o < NOUT; o++) begin : gen_col
      if (o < NOUT_USED) begin : gen_used
        assign xbar_col[o] = gen_out[o].u_out.xbar_reg[p];
        assign bypass_col[o] = gen_out[o].u_out.bypass_reg[p];
      end else begin : gen_unused
        assign xbar_col[o] = 1'b0;
        assign bypass_col[o] = 1'b0;
      end
    end

    a_switch_read_granted :
    assert property (@(posedge clk) disable iff (chk_off)
        br_valid == (xbar_col != '0) && ($onehot0(xbar_col)
        || (br_fork && $onehot(xbar_col & ~(NOUT'(1) << bf_out())) && xbar_col[bf_out()])))
    else $error("%m: input %0d buffer read %0d, crossbar selects %b", p, br_valid, xbar_col);

    a_switch_bypass_granted :
    assert property (@(posedge clk) disable iff (chk_off)
        bypass_in == (bypass_col != '0) && $onehot0(bypass_col))
    else $error("%m: input %0d bypass %0d, bypass selects %b", p, bypass_in, bypass_col);

    a_pick_not_empty :
    assert property (@(posedge clk) disable iff (chk_off)
        sel_valid |-> in_occupancy[(p*CR_W+sel_vcid)*OCC_W+:OCC_W] != '0)
    else $error("%m: input %0d picked empty VC %0d", p, sel_vcid);

    a_bypass_into_empty :
    assert property (@(posedge clk) disable iff (chk_off)
        bypass_in |-> fi[`EUF_LF_VALID] && in_occupancy[(p*CR_W+vcid)*OCC_W+:OCC_W] == '0
        && (vcid[1] || !cell_buf[vcid[0]]))
    else $error("%m: input %0d bypass into VC %0d, busy or without its flit", p, vcid);

    // The SA-I hold stays on a VN0 cell whose tail has not left: some flit of it is still
    // buffered, or one of its branches holds a downstream VC.
    wire hold = gen_in[p].u_in.hold_reg;
    wire [1:0] hold_vcid = gen_in[p].u_in.hold_vcid_reg;
    wire [1:0] vn0_alloc = {gen_in[p].u_in.gen_vn0[1].alloc_reg,
                            gen_in[p].u_in.gen_vn0[0].alloc_reg};
    wire [1:0] vn0_alloc1 = {gen_in[p].u_in.gen_vn0[1].alloc1_reg,
                             gen_in[p].u_in.gen_vn0[0].alloc1_reg};

    a_hold_cell_open :
    assert property (@(posedge clk) disable iff (chk_off)
        hold |-> !hold_vcid[1] && (in_occupancy[(p*CR_W+hold_vcid)*OCC_W+:OCC_W] != '0
        || vn0_alloc[hold_vcid[0]] || vn0_alloc1[hold_vcid[0]]))
    else $error("%m: input %0d holds VC %0d with no cell open in it", p, hold_vcid);
  end

  // LONE HEAD PROGRESS
  // Twin of lone_head_granted of the switch allocation job. A head of a cell that does not fork
  // waits at the front of its VN0 VC without a downstream VC while its output has a free VN0 VC
  // with all its credits. In a cycle in which nothing else competes for that output or for the
  // head's input (the input's other VCs empty with no flit arriving for them, no other input
  // buffering a flit for the output, and no lookahead other than one of the head's own VC
  // bidding for it), the wait counts, and the head is granted in the second such cycle at the
  // latest.
  localparam int PROGRESS_BOUND = 2;

  logic [NOUT-1:0] out_free;
  logic [NPORT*CR_W*NOUT-1:0] vc_wants;  // input p, VC k, output o at (p * CR_W + k) * NOUT + o
  logic [NPORT*CR_W-1:0] vc_arriving;

  for (genvar o = 0; o < NOUT; o++) begin : gen_out_free
    if (o < NOUT_USED) begin : gen_used
      wire [CNT_W-1:0] count0 = out_credit_count[(o*CR_W+0)*CNT_W+:CNT_W];
      wire [CNT_W-1:0] count1 = out_credit_count[(o*CR_W+1)*CNT_W+:CNT_W];
      wire [1:0] full = {count1 == CNT_W'(`EUF_VN0_DEPTH), count0 == CNT_W'(`EUF_VN0_DEPTH)};
      assign out_free[o] = |(full & ~gen_out[o].u_out.alloc_reg);
    end else begin : gen_unused
      assign out_free[o] = 1'b0;
    end
  end

  // A VC wants the output of its route while it holds a flit, and a forking cell the output
  // toward BF_TILE as well.
  for (genvar p = 0; p < NPORT; p++) begin : gen_vc_wants
    wire [CTRL_W-1:0] fi = in_ctrl[p*CTRL_W+:CTRL_W];

    for (genvar k = 0; k < CR_W; k++) begin : gen_vc
      wire busy = in_occupancy[(p*CR_W+k)*OCC_W+:OCC_W] != '0;
      wire [`EUF_PORT_W-1:0] route;
      wire forked;

      if (k < 2) begin : gen_vn0
        assign route = gen_in[p].u_in.gen_vn0[k].port_reg;
        assign forked = gen_in[p].u_in.gen_vn0[k].fork_reg;
      end else begin : gen_vn1
        assign route = gen_in[p].u_in.gen_vn1[k-2].entry[`EUF_V1_W+:`EUF_PORT_W];
        assign forked = 1'b0;
      end

      for (genvar o = 0; o < NOUT; o++) begin : gen_out
        assign vc_wants[(p*CR_W+k)*NOUT+o] = busy
            && (int'(route) == o || (forked && bf_out() == o));
      end

      assign vc_arriving[p*CR_W+k] = fi[`EUF_LF_VALID]
          && {fi[`EUF_LF_VN], fi[`EUF_LF_VC]} == 2'(k);
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : gen_progress
    for (genvar c = 0; c < 2; c++) begin : gen_vc
      wire [`EUF_PORT_W-1:0] route = gen_in[p].u_in.gen_vn0[c].port_reg;
      wire waiting = in_occupancy[(p*CR_W+c)*OCC_W+:OCC_W] != '0
          && !gen_in[p].u_in.gen_vn0[c].alloc_reg && !gen_in[p].u_in.gen_vn0[c].fork_reg;
      wire granted = gen_in[p].u_in.gen_vn0[c].g0;
      logic alone;
      logic [2:0] stall_reg;

      always_comb begin
        alone = 1'b1;
        for (int q = 0; q < NPORT; q++) begin
          for (int k = 0; k < CR_W; k++) begin
            if (q == p && k != c && (in_occupancy[(q*CR_W+k)*OCC_W+:OCC_W] != '0
                || vc_arriving[q*CR_W+k])) begin
              alone = 1'b0;
            end
            if (q != p && int'(route) < NOUT && vc_wants[(q*CR_W+k)*NOUT+int'(route)]) begin
              alone = 1'b0;
            end
          end
          if (in_la[q*LA_W+`EUF_LA_VALID] && in_la[q*LA_W+`EUF_LA_PORT_LSB+:`EUF_PORT_W] == route
              && !(q == p && !in_la[q*LA_W+`EUF_LA_VN] && in_la[q*LA_W+`EUF_LA_VC] == 1'(c))) begin
            alone = 1'b0;
          end
        end
      end

      wire stalled = waiting && int'(route) < NOUT && out_free[route] && alone && !granted;

      always_ff @(posedge clk) begin
        if (rst_n !== 1'b1) stall_reg <= '0;
        else stall_reg <= stalled ? stall_reg + 1'b1 : '0;
      end

      a_lone_head_granted :
      assert property (@(posedge clk) disable iff (chk_off)
          stalled |-> stall_reg < 3'(PROGRESS_BOUND - 1))
      else $error("%m: input %0d VC %0d head alone for output %0d waited %0d cycles", p, c,
                  $sampled(route), $sampled(stall_reg) + 1);
    end
  end

  // RANK OF A PICK
  // Twin of pick_rank of the switch allocation job. The checker keeps the arrival cycle of the
  // head in each VN0 VC. A VN0 branch picked by SA-I in cycle c bids from cycle c + 1 with rank
  // 11111 if the flit at its place is not a head, and otherwise with {0, class}, where the class
  // has one bit for each of 4, 8, 16 and 32 cycles that c - a reaches for a head that arrived in
  // cycle a. A VN1 flit bids 01111 at every output.
  localparam int RANK_W = `EUF_RANK_W;
  localparam int AGE_W = `EUF_AGE_W;
  localparam int TOP_WAIT = 4 << (AGE_W - 1);  // wait of the top class

  function automatic logic [RANK_W-1:0] head_rank(longint waited);
    logic [RANK_W-1:0] rank;
    rank = '0;
    for (int k = 0; k < AGE_W; k++) rank[k] = (waited >= (longint'(4) << k));
    return rank;
  endfunction

  longint head_arrived[NPORT][2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        head_arrived[p][0] <= 0;
        head_arrived[p][1] <= 0;
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        logic [CTRL_W-1:0] fi;
        fi = in_ctrl[p*CTRL_W+:CTRL_W];
        if (fi[`EUF_LF_VALID] && !fi[`EUF_LF_VN] && fi[`EUF_LF_HEAD]) begin
          head_arrived[p][fi[`EUF_LF_VC]] <= cycle;
        end
      end
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : gen_pick_rank
    wire sel_valid = gen_in[p].u_in.sel_valid_reg;
    wire [1:0] sel_vcid = gen_in[p].u_in.sel_vcid_reg;
    wire br0 = gen_in[p].u_in.sel_br0_reg;
    wire br1 = gen_in[p].u_in.sel_br1_reg;
    wire head = gen_in[p].u_in.sa_head;
    wire [RANK_W-1:0] rank = gen_in[p].u_in.sa_rank;
    wire [RANK_W-1:0] rank_bf = gen_in[p].u_in.sa_rank_bf;
    wire [1:0] forked = {gen_in[p].u_in.gen_vn0[1].fork_reg, gen_in[p].u_in.gen_vn0[0].fork_reg};
    logic [RANK_W-1:0] want;
    logic bad;

    // The pick was made in the cycle before this one.
    always_comb begin
      if (sel_vcid[1]) want = {1'b0, {AGE_W{1'b1}}};
      else if (head) want = head_rank(cycle - 1 - head_arrived[p][sel_vcid[0]]);
      else want = '1;
      bad = sel_valid && (sel_vcid[1] ? (rank != want || rank_bf != want)
          : ((br0 && rank != want) || (br1 && rank_bf != want)
          || (br0 && !forked[sel_vcid[0]] && rank_bf != rank)));
    end

    a_pick_rank :
    assert property (@(posedge clk) disable iff (chk_off) !bad)
    else $error("%m: input %0d VC %0d picked with rank %b, %b toward BF_TILE, expected %b", p,
                $sampled(sel_vcid), $sampled(rank), $sampled(rank_bf), $sampled(want));
  end

  // TOP-CLASS HEAD NOT PASSED
  // A VN0 branch waits at its head without a downstream VC, and the head has waited TOP_WAIT
  // cycles or more. From the cycle after the one in which this first holds until the branch is
  // granted, its output gives VN0 VCs to at most STARVE_BOUND heads of other cells, and to at
  // most STARVE_BOUND_INPUT of them from one input, counting both buffered and lookahead heads.
  //
  // SA-I picks the branch first whenever its output has a free VC in the next cycle, so it bids
  // in every such cycle, no lookahead wins against it, and only a top-class head ahead of it in
  // round-robin order takes the VC. An input goes ahead with at most both of its VN0 VCs before
  // its tail moves the priority past it, and the other VC of the branch's own input can take the
  // input's turn once, so the branch waits at most two turns of the other inputs, plus one
  // lookahead head that takes a VC at the start while buffered heads are held. A VN1 flit moves
  // the priority only in a cycle in which a head bids, so VN1 grants between free VCs add none.
  localparam int STARVE_BOUND_INPUT = 2 * 2 + 1;
  localparam int STARVE_BOUND = 2 * 2 * (NPORT - 1) + 2;

  logic [NOUT-1:0] take_buffered;  // a buffered head takes a VC of the output
  logic [NOUT-1:0] take_lookahead;

  for (genvar o = 0; o < NOUT; o++) begin : gen_take
    if (o < NOUT_USED) begin : gen_used
      assign take_buffered[o] = gen_out[o].u_out.grant_need_va;
      assign take_lookahead[o] = gen_out[o].u_out.any_bypass && gen_out[o].u_out.bypass_head
          && !gen_out[o].u_out.bypass_vn;
    end else begin : gen_unused
      assign take_buffered[o] = 1'b0;
      assign take_lookahead[o] = 1'b0;
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : gen_top_head
    for (genvar c = 0; c < 2; c++) begin : gen_vc
      for (genvar b = 0; b < 2; b++) begin : gen_branch
        wire waiting;
        wire [`EUF_PORT_W-1:0] route;
        logic top_reg;
        logic [NPORT-1:0] passer;  // input whose head takes a VC of the output now
        int passed_reg[NPORT];
        int passed_total;
        int passed_most;

        if (b == 0) begin : gen_own
          assign waiting = gen_in[p].u_in.gen_vn0[c].pend0_reg != '0
              && !gen_in[p].u_in.gen_vn0[c].alloc_reg;
          assign route = gen_in[p].u_in.gen_vn0[c].port_reg;
        end else begin : gen_bf
          assign waiting = gen_in[p].u_in.gen_vn0[c].fork_reg
              && gen_in[p].u_in.gen_vn0[c].pend1_reg != '0 && !gen_in[p].u_in.gen_vn0[c].alloc1_reg;
          assign route = `EUF_PORT_W'(bf_out());
        end

        wire top = waiting && (cycle - head_arrived[p][c] >= TOP_WAIT);

        // A buffered grant from this input and VC at the branch's output is the branch's own.
        always_comb begin
          passer = '0;
          for (int o = 0; o < NOUT_USED; o++) begin
            if (int'(route) == o) begin
              if (take_lookahead[o]) passer = out_bypass_grant[o*NPORT+:NPORT];
              if (take_buffered[o] && !(out_grant[o*NPORT+p] && in_sel_vcid[p*2+:2] == 2'(c))) begin
                passer = out_grant[o*NPORT+:NPORT];
              end
            end
          end
          passed_total = 0;
          passed_most  = 0;
          for (int q = 0; q < NPORT; q++) begin
            passed_total += passed_reg[q] + int'(passer[q]);
            if (passed_reg[q] + int'(passer[q]) > passed_most) begin
              passed_most = passed_reg[q] + int'(passer[q]);
            end
          end
        end

        always_ff @(posedge clk) begin
          if (rst_n !== 1'b1) begin
            top_reg <= 1'b0;
            for (int q = 0; q < NPORT; q++) passed_reg[q] <= 0;
          end else begin
            top_reg <= top;
            for (int q = 0; q < NPORT; q++) begin
              passed_reg[q] <= (top_reg && top) ? passed_reg[q] + int'(passer[q]) : 0;
            end
          end
        end

        a_top_head_passed :
        assert property (@(posedge clk) disable iff (chk_off)
            top_reg && top |-> passed_total <= STARVE_BOUND && passed_most <= STARVE_BOUND_INPUT)
        else
          $error(
              "%m: input %0d VC %0d branch %0d passed at output %0d by %0d heads, %0d of one input",
              p, c, b, $sampled(route), $sampled(passed_total), $sampled(passed_most));
      end
    end
  end

  // FLITS HELD
  // Twin of the flit count of the router jobs: per VN, the flit departures owed by the
  // buffers, the buffer read registers and the output registers are none after reset and
  // change in every cycle by the departures the arriving flits owe less the flits that left.
  // An arriving flit owes one departure, and two if its cell forks, so the flits out equal
  // the flits in plus one cell per forked. A VN0 VC owes each branch the flits that branch has
  // not read, and a read register owes one departure per output that granted it.
  logic [NPORT*2*6-1:0] owed_buf;  // input p, VN n at (p * 2 + n) * 6
  logic [NPORT*2*2-1:0] owed_read;
  logic [NPORT*2*2-1:0] owed_arrive;

  for (genvar p = 0; p < NPORT; p++) begin : gen_owed
    wire br_valid = gen_in[p].u_in.br_valid_reg;
    wire br_vn = gen_in[p].u_in.br_vn_reg;
    wire [NOUT-1:0] xbar_col = gen_switch_in[p].xbar_col;
    wire [CTRL_W-1:0] fi = in_ctrl[p*CTRL_W+:CTRL_W];
    wire forked = fi[`EUF_LF_HEAD] ? in_fork_head[p]
        : (!fi[`EUF_LF_VN] && in_open_fork[p][fi[`EUF_LF_VC]]);
    wire [5:0] pend0_vc0 = 6'(gen_in[p].u_in.gen_vn0[0].pend0_reg);
    wire [5:0] pend1_vc0 = 6'(gen_in[p].u_in.gen_vn0[0].pend1_reg);
    wire [5:0] pend0_vc1 = 6'(gen_in[p].u_in.gen_vn0[1].pend0_reg);
    wire [5:0] pend1_vc1 = 6'(gen_in[p].u_in.gen_vn0[1].pend1_reg);

    assign owed_buf[(p*2+0)*6+:6] = pend0_vc0 + pend1_vc0 + pend0_vc1 + pend1_vc1;
    assign owed_buf[(p*2+1)*6+:6] = 6'(in_occupancy[(p*CR_W+2)*OCC_W+:OCC_W])
        + 6'(in_occupancy[(p*CR_W+3)*OCC_W+:OCC_W]);
    assign owed_read[(p*2+0)*2+:2] = (br_valid && !br_vn) ? 2'($countones(xbar_col)) : 2'd0;
    assign owed_read[(p*2+1)*2+:2] = (br_valid && br_vn) ? 2'd1 : 2'd0;
    assign owed_arrive[(p*2+0)*2+:2] = (fi[`EUF_LF_VALID] && !fi[`EUF_LF_VN])
        ? (forked ? 2'd2 : 2'd1) : 2'd0;
    assign owed_arrive[(p*2+1)*2+:2] = (fi[`EUF_LF_VALID] && fi[`EUF_LF_VN]) ? 2'd1 : 2'd0;
  end

  logic [7:0] held[2];
  logic [7:0] arrived[2];
  logic [7:0] left[2];
  logic [7:0] held_next_reg[2];

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      arrived[n] = '0;
      left[n] = '0;
      held[n] = '0;
      for (int o = 0; o < NOUT_USED; o++) begin
        left[n] += 8'(out_ctrl[o*CTRL_W+`EUF_LF_VALID] && out_ctrl[o*CTRL_W+`EUF_LF_VN] == n[0]);
      end
      for (int p = 0; p < NPORT; p++) begin
        arrived[n] += 8'(owed_arrive[(p*2+n)*2+:2]);
        held[n] += 8'(owed_buf[(p*2+n)*6+:6]) + 8'(owed_read[(p*2+n)*2+:2]);
      end
      held[n] += left[n];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < 2; n++) begin
      held_next_reg[n] <= (rst_n === 1'b1) ? held[n] + arrived[n] - left[n] : 8'd0;
    end
  end

  for (genvar n = 0; n < 2; n++) begin : gen_held
    a_flits_conserved :
    assert property (@(posedge clk) disable iff (chk_off) held[n] == held_next_reg[n])
    else $error("%m: VN%0d owes %0d departures, expected %0d", n, held[n], held_next_reg[n]);
  end

  // BRANCH POSITIONS
  // A VN0 VC holds its places until the later branch has read them, so its count is the
  // larger of the flits each branch has still to read, and a cell that does not forked leaves
  // nothing to its second branch.
  for (genvar p = 0; p < NPORT; p++) begin : gen_branch
    for (genvar c = 0; c < 2; c++) begin : gen_vc
      wire [3:0] pend0 = 4'(gen_in[p].u_in.gen_vn0[c].pend0_reg);
      wire [3:0] pend1 = 4'(gen_in[p].u_in.gen_vn0[c].pend1_reg);
      wire forked = gen_in[p].u_in.gen_vn0[c].fork_reg;
      wire [3:0] count = 4'(in_occupancy[(p*CR_W+c)*OCC_W+:OCC_W]);

      a_place_held_for_both :
      assert property (@(posedge clk) disable iff (chk_off)
          count == ((pend0 > pend1) ? pend0 : pend1) && (forked || pend1 == '0))
      else $error("%m: input %0d VC %0d holds %0d places, branches owe %0d and %0d (forked %0d)",
                  p, c, count, pend0, pend1, forked);
    end
  end

  // FLITS BY INPUT
  // Twin of the per-input count of the router jobs. Each output register remembers the input
  // its flit crossed from, and every flit on an output link has exactly one. Per input and VN,
  // the departures owed by that input change in every cycle by what its arrivals owe less its
  // flits on the output links.
  wire [NOUT*NPORT-1:0] source_all;  // output o, input p at o * NPORT + p

  for (genvar o = 0; o < NOUT; o++) begin : gen_source
    logic [NPORT-1:0] source_reg;
    wire out_valid = out_ctrl[o*CTRL_W+`EUF_LF_VALID];

    if (o < NOUT_USED) begin : gen_used
      wire [NPORT-1:0] select = gen_out[o].u_out.xbar_reg | gen_out[o].u_out.bypass_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) source_reg <= '0;
        else source_reg <= gen_out[o].u_out.st_valid ? select : '0;
      end
    end else begin : gen_unused
      always_ff @(posedge clk) source_reg <= '0;
    end

    assign source_all[o*NPORT+:NPORT] = source_reg;

    a_flits_out_sourced :
    assert property (@(posedge clk) disable iff (chk_off)
        out_valid == (source_reg != '0) && $onehot0(source_reg))
    else $error("%m: output %0d valid %0d, crossed from %b", o, out_valid, source_reg);
  end

  for (genvar p = 0; p < NPORT; p++) begin : gen_input_count
    for (genvar n = 0; n < 2; n++) begin : gen_vn
      logic [4:0] input_left;
      logic [4:0] input_held;
      logic [4:0] input_next_reg;

      always_comb begin
        input_left = '0;
        for (int o = 0; o < NOUT; o++) begin
          input_left += 5'(out_ctrl[o*CTRL_W+`EUF_LF_VALID] && out_ctrl[o*CTRL_W+`EUF_LF_VN] == n
              && source_all[o*NPORT+p]);
        end
        input_held = input_left + 5'(owed_read[(p*2+n)*2+:2]) + 5'(owed_buf[(p*2+n)*6+:6]);
      end

      always_ff @(posedge clk) begin
        input_next_reg <= (rst_n === 1'b1)
            ? input_held + 5'(owed_arrive[(p*2+n)*2+:2]) - input_left : 5'd0;
      end

      a_flits_by_input :
      assert property (@(posedge clk) disable iff (chk_off) input_held == input_next_reg)
      else $error("%m: input %0d VN%0d owes %0d departures, expected %0d", p, n, input_held,
                  input_next_reg);
    end
  end

  // STATISTICS
  a_hops :
  assert property (@(posedge clk) disable iff (chk_off) int'(stat_hops) == hops)
  else $error("%m: stat_hops %0d with %0d VN0 flits on the output links", stat_hops, hops);

  a_bypass_hops :
  assert property (@(posedge clk) disable iff (chk_off) int'(stat_bypass) == bypass_hops)
  else
    $error(
        "%m: stat_bypass %0d with %0d VN0 flits one cycle after arrival", stat_bypass, bypass_hops
    );

endmodule

bind euf_rtr euf_rtr_chk #(
    .FLIT_W(FLIT_W),
    .X(X),
    .Y(Y),
    .HAS_BF(HAS_BF),
    .BF_X(BF_X),
    .BF_Y(BF_Y)
) u_rtr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_flit(in_flit),
    .in_la(in_la),
    .in_credit(in_credit),
    .out_flit(out_flit),
    .out_la(out_la),
    .out_credit(out_credit),
    .out_bf_flit(out_bf_flit),
    .out_bf_la(out_bf_la),
    .out_bf_credit(out_bf_credit),
    .obs_fork(obs_fork),
    .stat_hops(stat_hops),
    .stat_bypass(stat_bypass),
    .in_occupancy(in_occupancy),
    .out_credit_count(out_credit_count),
    .in_sel_vcid(in_sel_vcid),
    .in_grant(in_grant),
    .in_arrive_bypass(in_arrive_bypass),
    .out_grant(out_grant),
    .out_bypass_grant(out_bypass_grant),
    .obs_hop(obs_hop),
    .obs_bypass(obs_bypass),
    .obs_buf_en(obs_buf_en)
);
