// Credit balance and flit counts of one link, as immediate assertions for the proofs.
`include "euf_defs.vh"
module euf_formal_link #(
    parameter int SEND_W = 3,
    parameter int RECV_W = 4
) (
    input logic                          clk,
    input logic                          live,
    input logic                          clear,
    input logic [`EUF_CR_W*SEND_W-1:0]   sender_credits,
    input logic [       `EUF_CR_W-1:0]   take,
    input logic [       `EUF_LA_W-1:0]   la,
    input logic [  `EUF_LF_CTRL_W-1:0]   flit,
    input logic [       `EUF_CR_W-1:0]   credit,
    input logic [`EUF_CR_W*RECV_W-1:0]   receiver_occupancy
);

  localparam int CR_W = `EUF_CR_W;
  localparam int FLIT_CNT_W = 8;

  // IN FLIGHT PER VC
  wire [1:0] la_vcid = {la[`EUF_LA_VN], la[`EUF_LA_VC]};
  wire [1:0] flit_vcid = {flit[`EUF_LF_VN], flit[`EUF_LF_VC]};
  wire [CR_W-1:0] la_on = {{(CR_W - 1) {1'b0}}, la[`EUF_LA_VALID]} << la_vcid;
  wire [CR_W-1:0] flit_on = {{(CR_W - 1) {1'b0}}, flit[`EUF_LF_VALID]} << flit_vcid;

  // FLIT COUNTS
  // Sent counts the credit takes at the sender, received the flits that reach the receiver.
  logic [FLIT_CNT_W-1:0] sent_reg[CR_W];
  logic [FLIT_CNT_W-1:0] received_reg[CR_W];
  logic [`EUF_LA_W-1:0] la_last_reg;

  always @(posedge clk) begin
    for (int k = 0; k < CR_W; k++) begin
      if (clear) begin
        sent_reg[k] <= '0;
        received_reg[k] <= '0;
      end else begin
        sent_reg[k] <= sent_reg[k] + FLIT_CNT_W'(take[k]);
        received_reg[k] <= received_reg[k] + FLIT_CNT_W'(flit_on[k]);
      end
    end
    la_last_reg <= clear ? '0 : la;
  end

  // PROPERTIES
  for (genvar k = 0; k < CR_W; k++) begin : gen_vc
    localparam int DEPTH = (k < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
    wire [5:0] total = 6'(sender_credits[k*SEND_W+:SEND_W]) + 6'(la_on[k]) + 6'(flit_on[k])
        + 6'(credit[k]) + 6'(receiver_occupancy[k*RECV_W+:RECV_W]);
    wire [FLIT_CNT_W-1:0] on_link = FLIT_CNT_W'(la_on[k]) + FLIT_CNT_W'(flit_on[k]);

    always @(posedge clk) begin
      if (live) begin
        credits_balanced : assert (total == 6'(DEPTH));
        flits_counted : assert (sent_reg[k] - received_reg[k] == on_link);
        // Helper for the induction: a credit is taken only from a counter that holds one,
        // even in a cycle in which another comes back.
        if (take[k]) begin
          credit_taken_from_count : assert (sender_credits[k*SEND_W+:SEND_W] != '0);
        end
      end
    end
  end

  // Every flit follows its lookahead by one cycle on the same VC.
  always @(posedge clk) begin
    if (live) begin
      flit_after_la : assert (flit[`EUF_LF_VALID] == la_last_reg[`EUF_LA_VALID]);
      if (flit[`EUF_LF_VALID]) begin
        flit_vc_of_la : assert (flit_vcid == {la_last_reg[`EUF_LA_VN], la_last_reg[`EUF_LA_VC]});
        // Helper for the induction: the head flag matches too.
        flit_head_of_la : assert (flit[`EUF_LF_HEAD] == la_last_reg[`EUF_LA_HEAD]);
      end
    end
  end

endmodule
