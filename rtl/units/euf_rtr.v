// Five-port mesh router with XY routing, two virtual networks and credit flow control.
`include "euf_defs.vh"
module euf_rtr #(
    parameter FLIT_W = 256,
    parameter X = 0,
    parameter Y = 0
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

    // STATISTICS
    output wire [2:0] stat_hops,
    output wire [2:0] stat_bypass
);

  localparam NPORT = `EUF_NPORT;
  localparam PORT_W = `EUF_PORT_W;
  localparam CR_W = `EUF_CR_W;
  localparam LA_W = `EUF_LA_W;
  localparam LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam OCC_W = $clog2(`EUF_VN0_DEPTH) + 1;
  localparam CNT_W = $clog2(`EUF_VN0_DEPTH + 1);
  localparam DEST_W = 2 * `EUF_XY_W;

  wire [NPORT*NPORT-1:0] sa_req;  // input p, output o at p * NPORT + o
  wire [NPORT-1:0] sa_vn;
  wire [NPORT-1:0] sa_ovc;
  wire [NPORT-1:0] sa_need_va;
  wire [NPORT-1:0] sa_head;
  wire [NPORT-1:0] sa_tail;
  wire [NPORT*PORT_W-1:0] sa_la_port;
  wire [NPORT*DEST_W-1:0] sa_dest;
  wire [NPORT-1:0] in_grant;
  wire [NPORT-1:0] in_grant_vc;
  wire [NPORT-1:0] la_req;
  wire [NPORT*PORT_W-1:0] la_port;
  wire [NPORT-1:0] la_vn;
  wire [NPORT-1:0] la_ovc;
  wire [NPORT-1:0] la_head;
  wire [NPORT*PORT_W-1:0] la_next_port;
  wire [NPORT*DEST_W-1:0] la_dest;
  wire [NPORT*NPORT-1:0] out_bypass_grant;  // output o, input p at o * NPORT + p
  wire [NPORT-1:0] out_bypass_grant_vc;
  wire [NPORT-1:0] in_bypass_grant;
  wire [NPORT-1:0] in_bypass_grant_vc;
  wire [NPORT*LNK_W-1:0] br_flit;
  wire [NPORT*NPORT-1:0] out_grant;  // output o, input p at o * NPORT + p
  wire [NPORT-1:0] out_grant_vc;
  wire [NPORT*CR_W-1:0] out_avail_next;
  wire [NPORT-1:0] out_free_next;
  wire [NPORT-1:0] st_vn0;
  wire [NPORT-1:0] st_bypass;

  // Observation points, and state read by the bound checker and the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NPORT*CR_W*OCC_W-1:0] in_occupancy;
  wire [NPORT*CR_W*CNT_W-1:0] out_credit_count;
  wire [NPORT*2-1:0] in_sel_vcid;
  wire [NPORT-1:0] in_arrive_bypass;
  wire [NPORT-1:0] obs_hop;
  wire [NPORT-1:0] obs_bypass;
  wire [NPORT-1:0] obs_buf_en;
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
          .OCC_W(OCC_W)
      ) u_in (
          .clk(clk),
          .rst_n(rst_n),
          .test_en(test_en),
          .in_flit(in_flit[port_i*LNK_W+:LNK_W]),
          .in_la(in_la[port_i*LA_W+:LA_W]),
          .in_credit(in_credit[port_i*CR_W+:CR_W]),
          .sa_req(sa_req[port_i*NPORT+:NPORT]),
          .sa_vn(sa_vn[port_i]),
          .sa_ovc(sa_ovc[port_i]),
          .sa_need_va(sa_need_va[port_i]),
          .sa_head(sa_head[port_i]),
          .sa_tail(sa_tail[port_i]),
          .sa_la_port(sa_la_port[port_i*PORT_W+:PORT_W]),
          .sa_dest(sa_dest[port_i*DEST_W+:DEST_W]),
          .sa_grant(in_grant[port_i]),
          .sa_grant_vc(in_grant_vc[port_i]),
          .la_req(la_req[port_i]),
          .la_port(la_port[port_i*PORT_W+:PORT_W]),
          .la_vn(la_vn[port_i]),
          .la_ovc(la_ovc[port_i]),
          .la_head(la_head[port_i]),
          .la_next_port(la_next_port[port_i*PORT_W+:PORT_W]),
          .la_dest(la_dest[port_i*DEST_W+:DEST_W]),
          .bypass_grant(in_bypass_grant[port_i]),
          .bypass_grant_vc(in_bypass_grant_vc[port_i]),
          .out_avail_next(out_avail_next),
          .out_free_next(out_free_next),
          .br_flit(br_flit[port_i*LNK_W+:LNK_W]),
          .occupancy(in_occupancy[port_i*CR_W*OCC_W+:CR_W*OCC_W]),
          .sel_vcid(in_sel_vcid[port_i*2+:2]),
          .arrive_bypass(in_arrive_bypass[port_i]),
          .buf_en(obs_buf_en[port_i])
      );
    end

    // OUTPUT PORTS
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin : gen_out
      wire [NPORT-1:0] req;

      for (port_j = 0; port_j < NPORT; port_j = port_j + 1) begin : gen_req
        assign req[port_j] = sa_req[port_j*NPORT+port_i];
      end

      euf_rtr_output #(
          .FLIT_W(FLIT_W),
          .PORT  (port_i),
          .CNT_W (CNT_W)
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .req(req),
          .req_vn(sa_vn),
          .req_ovc(sa_ovc),
          .req_need_va(sa_need_va),
          .req_head(sa_head),
          .req_tail(sa_tail),
          .req_la_port(sa_la_port),
          .req_dest(sa_dest),
          .grant(out_grant[port_i*NPORT+:NPORT]),
          .grant_vc(out_grant_vc[port_i]),
          .la_req(la_req),
          .la_port(la_port),
          .la_vn(la_vn),
          .la_ovc(la_ovc),
          .la_head(la_head),
          .la_next_port(la_next_port),
          .la_dest(la_dest),
          .bypass_grant(out_bypass_grant[port_i*NPORT+:NPORT]),
          .bypass_grant_vc(out_bypass_grant_vc[port_i]),
          .br_flit(br_flit),
          .in_flit(in_flit),
          .st_vn0(st_vn0[port_i]),
          .st_bypass(st_bypass[port_i]),
          .out_flit(out_flit[port_i*LNK_W+:LNK_W]),
          .out_la(out_la[port_i*LA_W+:LA_W]),
          .out_credit(out_credit[port_i*CR_W+:CR_W]),
          .avail_next(out_avail_next[port_i*CR_W+:CR_W]),
          .free_next(out_free_next[port_i]),
          .credit_count(out_credit_count[port_i*CR_W*CNT_W+:CR_W*CNT_W]),
          .obs_hop(obs_hop[port_i]),
          .obs_bypass(obs_bypass[port_i])
      );
    end

    // GRANTS BACK TO THE INPUTS
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin : gen_grant
      wire [NPORT-1:0] by_output;
      wire [NPORT-1:0] bypass_by_output;

      for (port_j = 0; port_j < NPORT; port_j = port_j + 1) begin : gen_by_output
        assign by_output[port_j] = out_grant[port_j*NPORT+port_i];
        assign bypass_by_output[port_j] = out_bypass_grant[port_j*NPORT+port_i];
      end

      assign in_grant[port_i] = |by_output;
      assign in_grant_vc[port_i] = |(by_output & out_grant_vc);
      assign in_bypass_grant[port_i] = |bypass_by_output;
      assign in_bypass_grant_vc[port_i] = |(bypass_by_output & out_bypass_grant_vc);
    end
  endgenerate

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
          + {2'd0, st_vn0[3]} + {2'd0, st_vn0[4]};
      stat_bypass_reg <= {2'd0, st_bypass[0]} + {2'd0, st_bypass[1]} + {2'd0, st_bypass[2]}
          + {2'd0, st_bypass[3]} + {2'd0, st_bypass[4]};
    end
  end

  assign stat_hops   = stat_hops_reg;
  assign stat_bypass = stat_bypass_reg;

endmodule
