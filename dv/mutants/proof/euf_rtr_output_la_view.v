// Router output port lookahead as a receiver sees it, every field masked by valid.
`include "euf_defs.vh"
module euf_rtr_output_la_view #(
    parameter FLIT_W = 256,
    parameter PORT   = 0,
    parameter CNT_W  = $clog2(`EUF_VN0_DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire [`EUF_NPORT-1:0] req,
    input wire [`EUF_NPORT-1:0] req_vn,
    input wire [`EUF_NPORT-1:0] req_ovc,
    input wire [`EUF_NPORT-1:0] req_need_va,
    input wire [`EUF_NPORT-1:0] req_head,
    input wire [`EUF_NPORT-1:0] req_tail,
    input wire [`EUF_NPORT*`EUF_PORT_W-1:0] req_la_port,
    input wire [`EUF_NPORT*2*`EUF_XY_W-1:0] req_dest,
    input wire [`EUF_NPORT-1:0] la_req,
    input wire [`EUF_NPORT*`EUF_PORT_W-1:0] la_port,
    input wire [`EUF_NPORT-1:0] la_vn,
    input wire [`EUF_NPORT-1:0] la_ovc,
    input wire [`EUF_NPORT-1:0] la_head,
    input wire [`EUF_NPORT*`EUF_PORT_W-1:0] la_next_port,
    input wire [`EUF_NPORT*2*`EUF_XY_W-1:0] la_dest,
    input wire [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] br_flit,
    input wire [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] in_flit,
    output wire [`EUF_LA_W-1:0] out_la_seen,
    input wire [`EUF_CR_W-1:0] out_credit
);

  wire [`EUF_LA_W-1:0] out_la;
  wire [`EUF_NPORT-1:0] grant;
  wire grant_vc;
  wire [`EUF_NPORT-1:0] bypass_grant;
  wire bypass_grant_vc;
  wire st_vn0;
  wire st_bypass;
  wire [`EUF_LF_CTRL_W+FLIT_W-1:0] out_flit;
  wire [`EUF_CR_W-1:0] avail_next;
  wire free_next;
  wire [`EUF_CR_W*CNT_W-1:0] credit_count;
  wire obs_hop;
  wire obs_bypass;

  euf_rtr_output #(
      .FLIT_W(FLIT_W),
      .PORT  (PORT),
      .CNT_W (CNT_W)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .req_vn(req_vn),
      .req_ovc(req_ovc),
      .req_need_va(req_need_va),
      .req_head(req_head),
      .req_tail(req_tail),
      .req_la_port(req_la_port),
      .req_dest(req_dest),
      .grant(grant),
      .grant_vc(grant_vc),
      .la_req(la_req),
      .la_port(la_port),
      .la_vn(la_vn),
      .la_ovc(la_ovc),
      .la_head(la_head),
      .la_next_port(la_next_port),
      .la_dest(la_dest),
      .bypass_grant(bypass_grant),
      .bypass_grant_vc(bypass_grant_vc),
      .br_flit(br_flit),
      .in_flit(in_flit),
      .st_vn0(st_vn0),
      .st_bypass(st_bypass),
      .out_flit(out_flit),
      .out_la(out_la),
      .out_credit(out_credit),
      .avail_next(avail_next),
      .free_next(free_next),
      .credit_count(credit_count),
      .obs_hop(obs_hop),
      .obs_bypass(obs_bypass)
  );

  assign out_la_seen = out_la & {`EUF_LA_W{out_la[`EUF_LA_VALID]}};

endmodule
