// Five-port mesh router with XY routing, two virtual networks and credit flow control.
`include "euf_defs.vh"
module euf_rtr #(
    parameter FLIT_W = 256,
    parameter X = 0,
    parameter Y = 0
) (
    input wire clk,
    input wire rst_n,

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

  wire [NPORT-1:0] sa_valid;
  wire [NPORT*PORT_W-1:0] sa_port;
  wire [NPORT-1:0] sa_vn;
  wire [NPORT-1:0] sa_ovc;
  wire [NPORT-1:0] sa_need_va;
  wire [NPORT-1:0] sa_head;
  wire [NPORT-1:0] sa_tail;
  wire [NPORT*PORT_W-1:0] sa_la_port;
  wire [NPORT-1:0] in_grant;
  wire [NPORT-1:0] in_grant_vc;
  wire [NPORT*LNK_W-1:0] br_flit;
  wire [NPORT*NPORT-1:0] out_grant;  // output o, input p at o * NPORT + p
  wire [NPORT-1:0] out_grant_vc;
  wire [NPORT*CR_W-1:0] out_avail_next;
  wire [NPORT-1:0] out_free_next;
  wire [NPORT-1:0] st_valid;

  // Buffer occupancy and credit counts, read by the bound checker and the testbench.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NPORT*CR_W*OCC_W-1:0] in_occupancy;
  wire [NPORT*CR_W*CNT_W-1:0] out_credit_count;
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
          .in_flit(in_flit[port_i*LNK_W+:LNK_W]),
          .in_la(in_la[port_i*LA_W+:LA_W]),
          .in_credit(in_credit[port_i*CR_W+:CR_W]),
          .sa_valid(sa_valid[port_i]),
          .sa_port(sa_port[port_i*PORT_W+:PORT_W]),
          .sa_vn(sa_vn[port_i]),
          .sa_ovc(sa_ovc[port_i]),
          .sa_need_va(sa_need_va[port_i]),
          .sa_head(sa_head[port_i]),
          .sa_tail(sa_tail[port_i]),
          .sa_la_port(sa_la_port[port_i*PORT_W+:PORT_W]),
          .sa_grant(in_grant[port_i]),
          .sa_grant_vc(in_grant_vc[port_i]),
          .out_avail_next(out_avail_next),
          .out_free_next(out_free_next),
          .br_flit(br_flit[port_i*LNK_W+:LNK_W]),
          .occupancy(in_occupancy[port_i*CR_W*OCC_W+:CR_W*OCC_W])
      );
    end

    // OUTPUT PORTS
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin : gen_out
      localparam [PORT_W-1:0] PORT_ID = port_i;
      wire [NPORT-1:0] req;

      for (port_j = 0; port_j < NPORT; port_j = port_j + 1) begin : gen_req
        assign req[port_j] = sa_valid[port_j] & (sa_port[port_j*PORT_W+:PORT_W] == PORT_ID);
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
          .grant(out_grant[port_i*NPORT+:NPORT]),
          .grant_vc(out_grant_vc[port_i]),
          .br_flit(br_flit),
          .st_valid(st_valid[port_i]),
          .out_flit(out_flit[port_i*LNK_W+:LNK_W]),
          .out_la(out_la[port_i*LA_W+:LA_W]),
          .out_credit(out_credit[port_i*CR_W+:CR_W]),
          .avail_next(out_avail_next[port_i*CR_W+:CR_W]),
          .free_next(out_free_next[port_i]),
          .credit_count(out_credit_count[port_i*CR_W*CNT_W+:CR_W*CNT_W])
      );
    end

    // GRANTS BACK TO THE INPUTS
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin : gen_grant
      wire [NPORT-1:0] by_output;

      for (port_j = 0; port_j < NPORT; port_j = port_j + 1) begin : gen_by_output
        assign by_output[port_j] = out_grant[port_j*NPORT+port_i];
      end

      assign in_grant[port_i] = |by_output;
      assign in_grant_vc[port_i] = |(by_output & out_grant_vc);
    end
  endgenerate

  // STATISTICS
  // Hops count the flits on the output links this cycle.
  reg [2:0] stat_hops_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_hops_reg <= 3'd0;
    end else begin
      stat_hops_reg <= {2'd0, st_valid[0]} + {2'd0, st_valid[1]} + {2'd0, st_valid[2]}
          + {2'd0, st_valid[3]} + {2'd0, st_valid[4]};
    end
  end

  assign stat_hops   = stat_hops_reg;

  // No flit bypasses until the bypass path is built.
  assign stat_bypass = 3'd0;

endmodule
