// Round-robin arbiter with a one-hot grant and optional rank classes.
module euf_rr_arb #(
    parameter N = 4,
    parameter RANK_W = 1
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [       N-1:0] req,
    input  wire [N*RANK_W-1:0] rank,     // thermometer code per requester, tie to zero if unused
    input  wire                advance,
    output wire [       N-1:0] grant
);

  // The priority mask holds the requesters after the last grant. A requester of higher rank wins
  // first, then among equal ranks a masked request, then the plain request vector. The order of
  // every pair is decoded from the mask register and the ranks, which are registers in the
  // requesting units, so a request passes one AND-OR level to its grant.
  reg [N-1:0] mask_reg;
  reg [N*N-1:0] ahead;  // bit j of group i: requester j goes before requester i
  reg [N-1:0] grant_comb;
  reg above_ji;
  reg above_ij;
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        above_ji = |(rank[j*RANK_W+:RANK_W] & ~rank[i*RANK_W+:RANK_W]);
        above_ij = |(rank[i*RANK_W+:RANK_W] & ~rank[j*RANK_W+:RANK_W]);
        ahead[i*N+j] = above_ji | (~above_ij & ((mask_reg[j] & ~mask_reg[i])
            | ((mask_reg[j] == mask_reg[i]) & (j < i))));
      end
      grant_comb[i] = req[i] & ~(|(req & ahead[i*N+:N]));
    end
  end

  assign grant = grant_comb;

  // PRIORITY UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance & (|grant)) begin
      mask_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
