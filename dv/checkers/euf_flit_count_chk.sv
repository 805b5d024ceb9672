// Flit counts at both ends of one link: nothing created, lost or duplicated.
`include "euf_defs.vh"
module euf_flit_count_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic [     `EUF_CR_W-1:0] take,  // credits taken by the sender, one per flit
    input logic [     `EUF_LA_W-1:0] la,
    input logic [`EUF_LF_CTRL_W-1:0] flit
);

  localparam int CR_W = `EUF_CR_W;
  localparam int CNT_W = 16;

  // CHECKS LIVE
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  // COUNTS PER VC
  // Sent counts at the sender's credit take, received at the flit reaching the receiver, and
  // in between a flit is first a lookahead and then on the link.
  wire [1:0] la_vcid = {la[`EUF_LA_VN], la[`EUF_LA_VC]};
  wire [1:0] flit_vcid = {flit[`EUF_LF_VN], flit[`EUF_LF_VC]};
  wire [CR_W-1:0] la_on = {{(CR_W - 1) {1'b0}}, la[`EUF_LA_VALID]} << la_vcid;
  wire [CR_W-1:0] flit_on = {{(CR_W - 1) {1'b0}}, flit[`EUF_LF_VALID]} << flit_vcid;
  logic [CNT_W-1:0] sent[CR_W];
  logic [CNT_W-1:0] received[CR_W];

  always @(posedge clk) begin
    for (int k = 0; k < CR_W; k++) begin
      if (rst_n !== 1'b1) begin
        sent[k] <= '0;
        received[k] <= '0;
      end else begin
        sent[k] <= sent[k] + CNT_W'(take[k]);
        received[k] <= received[k] + CNT_W'(flit_on[k]);
      end
    end
  end

  for (genvar k = 0; k < CR_W; k++) begin : gen_vc
    a_flits_counted :
    assert property (@(posedge clk) disable iff (chk_off)
        sent[k] - received[k] == CNT_W'(la_on[k]) + CNT_W'(flit_on[k]))
    else $error("%m: VC %0d sent %0d, received %0d, on the link %0d", k, sent[k], received[k],
                la_on[k] + flit_on[k]);
  end

endmodule
