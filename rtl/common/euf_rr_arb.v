// Round-robin arbiter with a one-hot grant.
module euf_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // The priority mask holds the requesters after the last grant. A masked request wins first,
  // then the plain request vector, so the search is two priority encoders and no loop.
  reg  [N-1:0] mask_reg;
  wire [N-1:0] req_masked = req & mask_reg;
  wire [N-1:0] grant_masked = req_masked & ~(req_masked - 1'b1);
  wire [N-1:0] grant_plain = req & ~(req - 1'b1);

  assign grant = (|req_masked) ? grant_masked : grant_plain;

  // PRIORITY UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance & (|grant)) begin
      mask_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
