// Mesh router with XY routing, two virtual networks, credit flow control and beamformer forks.
`include "euf_defs.vh"
module euf_rtr #(
    parameter FLIT_W = 256,
    parameter X = 0,
    parameter Y = 0,
    parameter HAS_BF = 0,  // the router of BF_TILE, with the beamformer output
    parameter BF_X = 0,
    parameter BF_Y = 0
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // INPUT LINKS
    input  wire [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] in_flit,
    input  wire [              `EUF_NPORT*`EUF_LA_W-1:0] in_la,
    output wire [              `EUF_NPORT*`EUF_CR_W-1:0] in_credit,

    // OUTPUT LINKS
    output wire [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] out_flit,
    output wire [              `EUF_NPORT*`EUF_LA_W-1:0] out_la,
    input  wire [              `EUF_NPORT*`EUF_CR_W-1:0] out_credit,

    // BEAMFORMER OUTPUT LINK, idle where HAS_BF is 0
    output wire [`EUF_LF_CTRL_W+FLIT_W-1:0] out_bf_flit,
    output wire [            `EUF_LA_W-1:0] out_bf_la,
    input  wire [            `EUF_CR_W-1:0] out_bf_credit,

    // STATISTICS
    output wire [           2:0] stat_hops,
    output wire [           2:0] stat_bypass,
    output wire [`EUF_NPORT-1:0] obs_fork      // head of a forking cell written, by input
);

  localparam NPORT = `EUF_NPORT;
  localparam NOUT = `EUF_NPORT_BF;  // output codes, the last one at BF_TILE only
  localparam NOUT_USED = (HAS_BF != 0) ? NOUT : NPORT;
  localparam PORT_W = `EUF_PORT_W;
  localparam CR_W = `EUF_CR_W;
  localparam LA_W = `EUF_LA_W;
  localparam LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam OCC_W = $clog2(`EUF_VN0_DEPTH) + 1;
  localparam CNT_W = $clog2(`EUF_VN0_DEPTH + 1);
  localparam DEST_W = 2 * `EUF_XY_W;
  localparam KIND_W = `EUF_KIND_W;
  localparam [KIND_W-1:0] KIND_BF = `EUF_KIND_BF;
  localparam [`EUF_XY_W-1:0] BF_DX = BF_X[`EUF_XY_W-1:0];
  localparam [`EUF_XY_W-1:0] BF_DY = BF_Y[`EUF_XY_W-1:0];

  // Output toward BF_TILE and the route one router further on that side, as in the inputs
  localparam [PORT_W-1:0] PORT_N = `EUF_PORT_N;
  localparam [PORT_W-1:0] PORT_E = `EUF_PORT_E;
  localparam [PORT_W-1:0] PORT_S = `EUF_PORT_S;
  localparam [PORT_W-1:0] PORT_WEST = `EUF_PORT_WEST;
  localparam [PORT_W-1:0] PORT_L = `EUF_PORT_L;
  localparam [PORT_W-1:0] PORT_BF = `EUF_PORT_BF;
  localparam [PORT_W-1:0] BF_OUT = (HAS_BF != 0) ? PORT_BF
      : (BF_X > X) ? PORT_E : (BF_X < X) ? PORT_WEST
      : (BF_Y > Y) ? PORT_S : (BF_Y < Y) ? PORT_N : PORT_L;
  localparam integer BF_OUT_INT = {29'd0, BF_OUT};
  localparam integer BF_NEXT_X = (BF_OUT == PORT_E) ? X + 1 : (BF_OUT == PORT_WEST) ? X - 1 : X;
  localparam integer BF_NEXT_Y = (BF_OUT == PORT_S) ? Y + 1 : (BF_OUT == PORT_N) ? Y - 1 : Y;
  localparam [PORT_W-1:0] BF_LA_PORT = (HAS_BF != 0) ? PORT_L
      : (BF_X > BF_NEXT_X) ? PORT_E : (BF_X < BF_NEXT_X) ? PORT_WEST
      : (BF_Y > BF_NEXT_Y) ? PORT_S : (BF_Y < BF_NEXT_Y) ? PORT_N : PORT_BF;

  wire [NPORT*NOUT-1:0] sa_req;  // input p, output o at p * NOUT + o
  wire [NPORT-1:0] sa_vn;
  wire [NPORT-1:0] sa_ovc;
  wire [NPORT-1:0] sa_need_va;
  wire [NPORT-1:0] sa_head;
  wire [NPORT-1:0] sa_tail;
  wire [NPORT*PORT_W-1:0] sa_la_port;
  wire [NPORT*DEST_W-1:0] sa_dest;
  wire [NPORT*KIND_W-1:0] sa_kind;
  wire [NPORT*`EUF_RANK_W-1:0] sa_rank;
  wire [NPORT*`EUF_RANK_W-1:0] sa_rank_bf;
  wire [NPORT-1:0] sa_br1;
  wire [NPORT-1:0] sa_ovc1;
  wire [NPORT-1:0] sa_need_va1;
  wire [NPORT*NOUT-1:0] in_grant_out;  // input p, output o at p * NOUT + o
  wire [NPORT-1:0] la_req;
  wire [NPORT*PORT_W-1:0] la_port;
  wire [NPORT-1:0] la_vn;
  wire [NPORT-1:0] la_ovc;
  wire [NPORT-1:0] la_head;
  wire [NPORT*PORT_W-1:0] la_next_port;
  wire [NPORT*DEST_W-1:0] la_dest;
  wire [NPORT*KIND_W-1:0] la_kind;
  wire [NOUT*NPORT-1:0] out_bypass_grant;  // output o, input p at o * NPORT + p
  wire [NOUT-1:0] out_bypass_grant_vc;
  wire [NPORT-1:0] in_bypass_grant;
  wire [NPORT-1:0] in_bypass_grant_vc;
  wire [NPORT*LNK_W-1:0] br_flit;
  wire [NPORT-1:0] br_fork;
  wire [NOUT*NPORT-1:0] out_grant;  // output o, input p at o * NPORT + p
  wire [NOUT-1:0] out_grant_vc;
  wire [NOUT*CR_W-1:0] out_avail_next;
  wire [NOUT-1:0] out_free_next;
  wire [NOUT-1:0] st_vn0;
  wire [NOUT-1:0] st_bypass;
  wire [NOUT*LNK_W-1:0] out_flit_all;
  wire [NOUT*LA_W-1:0] out_la_all;
  // The beamformer credits are not read where HAS_BF is 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NOUT*CR_W-1:0] out_credit_all = {out_bf_credit, out_credit};
  /* verilator lint_on UNUSEDSIGNAL */

  // Observation points, and state read by the bound checker and the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NPORT*CR_W*OCC_W-1:0] in_occupancy;
  wire [NOUT*CR_W*CNT_W-1:0] out_credit_count;
  wire [NPORT*2-1:0] in_sel_vcid;
  wire [NPORT-1:0] in_arrive_bypass;
  wire [NOUT-1:0] obs_hop;
  wire [NOUT-1:0] obs_bypass;
  wire [NPORT-1:0] obs_buf_en;
  wire [NPORT-1:0] in_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar port_i;
  genvar port_j;
  generate
    // INPUT PORTS
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin : gen_in
      euf_rtr_input #(
          .FLIT_W(FLIT_W),
          .X(X),
          .Y(Y),
          .OCC_W(OCC_W),
          .HAS_BF(HAS_BF),
          .BF_X(BF_X),
          .BF_Y(BF_Y)
      ) u_in (
          .clk(clk),
          .rst_n(rst_n),
          .test_en(test_en),
          .in_flit(in_flit[port_i*LNK_W+:LNK_W]),
          .in_la(in_la[port_i*LA_W+:LA_W]),
          .in_credit(in_credit[port_i*CR_W+:CR_W]),
          .sa_req(sa_req[port_i*NOUT+:NOUT]),
          .sa_vn(sa_vn[port_i]),
          .sa_ovc(sa_ovc[port_i]),
          .sa_need_va(sa_need_va[port_i]),
          .sa_head(sa_head[port_i]),
          .sa_tail(sa_tail[port_i]),
          .sa_la_port(sa_la_port[port_i*PORT_W+:PORT_W]),
          .sa_dest(sa_dest[port_i*DEST_W+:DEST_W]),
          .sa_kind(sa_kind[port_i*KIND_W+:KIND_W]),
          .sa_rank(sa_rank[port_i*`EUF_RANK_W+:`EUF_RANK_W]),
          .sa_rank_bf(sa_rank_bf[port_i*`EUF_RANK_W+:`EUF_RANK_W]),
          .sa_br1(sa_br1[port_i]),
          .sa_ovc1(sa_ovc1[port_i]),
          .sa_need_va1(sa_need_va1[port_i]),
          .sa_grant(in_grant_out[port_i*NOUT+:NOUT]),
          .sa_grant_vc(out_grant_vc),
          .la_req(la_req[port_i]),
          .la_port(la_port[port_i*PORT_W+:PORT_W]),
          .la_vn(la_vn[port_i]),
          .la_ovc(la_ovc[port_i]),
          .la_head(la_head[port_i]),
          .la_next_port(la_next_port[port_i*PORT_W+:PORT_W]),
          .la_dest(la_dest[port_i*DEST_W+:DEST_W]),
          .la_kind(la_kind[port_i*KIND_W+:KIND_W]),
          .bypass_grant(in_bypass_grant[port_i]),
          .bypass_grant_vc(in_bypass_grant_vc[port_i]),
          .out_avail_next(out_avail_next),
          .out_free_next(out_free_next),
          .br_flit(br_flit[port_i*LNK_W+:LNK_W]),
          .br_fork(br_fork[port_i]),
          .occupancy(in_occupancy[port_i*CR_W*OCC_W+:CR_W*OCC_W]),
          .sel_vcid(in_sel_vcid[port_i*2+:2]),
          .arrive_bypass(in_arrive_bypass[port_i]),
          .fork_written(obs_fork[port_i]),
          .buf_en(obs_buf_en[port_i])
      );
    end

    // OUTPUT PORTS
    // The output toward BF_TILE takes the fields of the second branch from an input whose
    // request there is that branch.
    for (port_i = 0; port_i < NOUT_USED; port_i = port_i + 1) begin : gen_out
      localparam BF_DIR = (port_i == BF_OUT_INT) ? 1 : 0;
      wire [NPORT-1:0] req;
      wire [NPORT-1:0] req_ovc;
      wire [NPORT-1:0] req_need_va;
      wire [NPORT*PORT_W-1:0] req_la_port;
      wire [NPORT*DEST_W-1:0] req_dest;
      wire [NPORT*KIND_W-1:0] req_kind;
      wire [NPORT*`EUF_RANK_W-1:0] req_rank;

      for (port_j = 0; port_j < NPORT; port_j = port_j + 1) begin : gen_req
        wire br1 = (BF_DIR != 0) & sa_br1[port_j];
        assign req[port_j] = sa_req[port_j*NOUT+port_i];
        assign req_ovc[port_j] = br1 ? sa_ovc1[port_j] : sa_ovc[port_j];
        assign req_need_va[port_j] = br1 ? sa_need_va1[port_j] : sa_need_va[port_j];
        assign req_la_port[port_j*PORT_W+:PORT_W] = br1 ? BF_LA_PORT
            : sa_la_port[port_j*PORT_W+:PORT_W];
        assign req_dest[port_j*DEST_W+:DEST_W] = br1 ? {BF_DY, BF_DX}
            : sa_dest[port_j*DEST_W+:DEST_W];
        assign req_kind[port_j*KIND_W+:KIND_W] = br1 ? KIND_BF : sa_kind[port_j*KIND_W+:KIND_W];
        assign req_rank[port_j*`EUF_RANK_W+:`EUF_RANK_W] = (BF_DIR != 0)
            ? sa_rank_bf[port_j*`EUF_RANK_W+:`EUF_RANK_W] : sa_rank[port_j*`EUF_RANK_W+:`EUF_RANK_W];
      end

      euf_rtr_output #(
          .FLIT_W(FLIT_W),
          .PORT  (port_i),
          .CNT_W (CNT_W),
          .BF_DIR(BF_DIR),
          .BF_X  (BF_X),
          .BF_Y  (BF_Y)
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .req(req),
          .req_vn(sa_vn),
          .req_ovc(req_ovc),
          .req_need_va(req_need_va),
          .req_head(sa_head),
          .req_tail(sa_tail),
          .req_la_port(req_la_port),
          .req_dest(req_dest),
          .req_kind(req_kind),
          .req_rank(req_rank),
          .grant(out_grant[port_i*NPORT+:NPORT]),
          .grant_vc(out_grant_vc[port_i]),
          .la_req(la_req),
          .la_port(la_port),
          .la_vn(la_vn),
          .la_ovc(la_ovc),
          .la_head(la_head),
          .la_next_port(la_next_port),
          .la_dest(la_dest),
          .la_kind(la_kind),
          .bypass_grant(out_bypass_grant[port_i*NPORT+:NPORT]),
          .bypass_grant_vc(out_bypass_grant_vc[port_i]),
          .br_flit(br_flit),
          .br_fork(br_fork),
          .in_flit(in_flit),
          .st_vn0(st_vn0[port_i]),
          .st_bypass(st_bypass[port_i]),
          .out_flit(out_flit_all[port_i*LNK_W+:LNK_W]),
          .out_la(out_la_all[port_i*LA_W+:LA_W]),
          .out_credit(out_credit_all[port_i*CR_W+:CR_W]),
          .avail_next(out_avail_next[port_i*CR_W+:CR_W]),
          .free_next(out_free_next[port_i]),
          .credit_count(out_credit_count[port_i*CR_W*CNT_W+:CR_W*CNT_W]),
          .obs_hop(obs_hop[port_i]),
          .obs_bypass(obs_bypass[port_i])
      );
    end

    // BEAMFORMER OUTPUT TIED OFF
    // No route leads to it where HAS_BF is 0.
    if (HAS_BF == 0) begin : gen_no_bf
      assign out_grant[NPORT*NPORT+:NPORT] = {NPORT{1'b0}};
      assign out_grant_vc[NPORT] = 1'b0;
      assign out_bypass_grant[NPORT*NPORT+:NPORT] = {NPORT{1'b0}};
      assign out_bypass_grant_vc[NPORT] = 1'b0;
      assign st_vn0[NPORT] = 1'b0;
      assign st_bypass[NPORT] = 1'b0;
      assign out_flit_all[NPORT*LNK_W+:LNK_W] = {LNK_W{1'b0}};
      assign out_la_all[NPORT*LA_W+:LA_W] = {LA_W{1'b0}};
      assign out_avail_next[NPORT*CR_W+:CR_W] = {CR_W{1'b0}};
      assign out_free_next[NPORT] = 1'b0;
      assign out_credit_count[NPORT*CR_W*CNT_W+:CR_W*CNT_W] = {(CR_W * CNT_W) {1'b0}};
      assign obs_hop[NPORT] = 1'b0;
      assign obs_bypass[NPORT] = 1'b0;
    end

    // GRANTS BACK TO THE INPUTS
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin : gen_grant
      wire [NOUT-1:0] by_output;
      wire [NOUT-1:0] bypass_by_output;

      for (port_j = 0; port_j < NOUT; port_j = port_j + 1) begin : gen_by_output
        assign by_output[port_j] = out_grant[port_j*NPORT+port_i];
        assign bypass_by_output[port_j] = out_bypass_grant[port_j*NPORT+port_i];
      end

      assign in_grant_out[port_i*NOUT+:NOUT] = by_output;
      assign in_grant[port_i] = |by_output;
      assign in_bypass_grant[port_i] = |bypass_by_output;
      assign in_bypass_grant_vc[port_i] = |(bypass_by_output & out_bypass_grant_vc);
    end
  endgenerate

  assign out_flit = out_flit_all[0+:NPORT*LNK_W];
  assign out_la = out_la_all[0+:NPORT*LA_W];
  assign out_bf_flit = out_flit_all[NPORT*LNK_W+:LNK_W];
  assign out_bf_la = out_la_all[NPORT*LA_W+:LA_W];

  // STATISTICS
  // Both count the VN0 flits on the output links this cycle, as obs_hop and obs_bypass do.
  reg [2:0] stat_hops_reg;
  reg [2:0] stat_bypass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_hops_reg   <= 3'd0;
      stat_bypass_reg <= 3'd0;
    end else begin
      stat_hops_reg <= {2'd0, st_vn0[0]} + {2'd0, st_vn0[1]} + {2'd0, st_vn0[2]}
          + {2'd0, st_vn0[3]} + {2'd0, st_vn0[4]} + {2'd0, st_vn0[5]};
      stat_bypass_reg <= {2'd0, st_bypass[0]} + {2'd0, st_bypass[1]} + {2'd0, st_bypass[2]}
          + {2'd0, st_bypass[3]} + {2'd0, st_bypass[4]} + {2'd0, st_bypass[5]};
    end
  end

  assign stat_hops   = stat_hops_reg;
  assign stat_bypass = stat_bypass_reg;

endmodule
