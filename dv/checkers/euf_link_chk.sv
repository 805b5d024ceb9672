// Credit conservation and lookahead pairing on one router link.
`include "euf_defs.vh"
module euf_link_chk #(
    parameter int FLIT_W = 256,
    parameter int SEND_W = 3,
    parameter int RECV_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [`EUF_LF_CTRL_W+FLIT_W-1:0] flit,
    input logic [`EUF_LA_W-1:0] la,
    input logic [`EUF_CR_W-1:0] credit,
    input logic [`EUF_CR_W*SEND_W-1:0] sender_credits,  // after the take that goes with a lookahead
    input logic [`EUF_CR_W*RECV_W-1:0] receiver_occupancy
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int CR_W = `EUF_CR_W;

  function automatic int depth(int vcid);
    return (vcid < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
  endfunction

  // CONSERVATION PER VC
  // Held by the sender, on the lookahead stage, on the link, buffered, and on the credit wire.
  logic [CR_W-1:0] balanced;
  int total[CR_W];

  always_comb begin
    for (int k = 0; k < CR_W; k++) begin
      total[k] = int'(sender_credits[k*SEND_W+:SEND_W]) + int'(receiver_occupancy[k*RECV_W+:RECV_W])
          + int'(credit[k]);
      if (la[`EUF_LA_VALID] && ({la[`EUF_LA_VN], la[`EUF_LA_VC]} == k)) total[k] = total[k] + 1;
      if (flit[`EUF_LF_VALID] && ({flit[`EUF_LF_VN], flit[`EUF_LF_VC]} == k)) begin
        total[k] = total[k] + 1;
      end
      balanced[k] = (total[k] == depth(k));
    end
  end

  a_credit_conserved :
  assert property (@(posedge clk) disable iff (chk_off) &balanced)
  else
    $error(
        "%m: credits not conserved, per VC %0d %0d %0d %0d", total[0], total[1], total[2], total[3]
    );

  // LOOKAHEAD ONE CYCLE AHEAD OF ITS FLIT
  a_la_then_flit :
  assert property (@(posedge clk) disable iff (chk_off)
      la[`EUF_LA_VALID] |=> flit[`EUF_LF_VALID]
      && flit[`EUF_LF_VN] == $past(
      la[`EUF_LA_VN]
  ) && flit[`EUF_LF_VC] == $past(
      la[`EUF_LA_VC]
  ) && flit[`EUF_LF_HEAD] == $past(
      la[`EUF_LA_HEAD]
  ))
  else $error("%m: lookahead without its flit in the next cycle");

  a_flit_after_la :
  assert property (@(posedge clk) disable iff (chk_off) flit[`EUF_LF_VALID] |-> $past(
      la[`EUF_LA_VALID]
  ))
  else $error("%m: flit without a lookahead in the cycle before");

  // The lookahead carries the kind of its packet, which a VN0 head holds, and zero for VN1.
  // A checker given the control bits alone (FLIT_W 0) sees no kind.
  if (FLIT_W > `EUF_HF_KIND_LSB + 1) begin : gen_kind
    a_la_kind :
    assert property (@(posedge clk) disable iff (chk_off)
        la[`EUF_LA_VALID] && !la[`EUF_LA_VN] && la[`EUF_LA_HEAD]
        |=> flit[`EUF_LF_DATA+`EUF_HF_KIND_LSB+:`EUF_KIND_W] == $past(
        la[`EUF_LA_KIND_LSB+:`EUF_KIND_W]
    ))
    else $error("%m: head flit of another kind than its lookahead");
  end

  // Every lookahead of a VN0 packet carries the kind of its head's lookahead.
  logic [`EUF_KIND_W-1:0] la_kind_open_reg[2];

  always @(posedge clk) begin
    if (la[`EUF_LA_VALID] && !la[`EUF_LA_VN] && la[`EUF_LA_HEAD]) begin
      la_kind_open_reg[la[`EUF_LA_VC]] <= la[`EUF_LA_KIND_LSB+:`EUF_KIND_W];
    end
  end

  a_la_kind_payload :
  assert property (@(posedge clk) disable iff (chk_off)
      la[`EUF_LA_VALID] && !la[`EUF_LA_VN] && !la[`EUF_LA_HEAD]
      |-> la[`EUF_LA_KIND_LSB+:`EUF_KIND_W] == la_kind_open_reg[la[`EUF_LA_VC]])
  else $error("%m: payload lookahead of another kind than its head's");

  a_la_kind_vn1 :
  assert property (@(posedge clk) disable iff (chk_off)
      la[`EUF_LA_VALID] && la[`EUF_LA_VN] |-> la[`EUF_LA_KIND_LSB+:`EUF_KIND_W] == '0)
  else $error("%m: VN1 lookahead with a kind");

endmodule
