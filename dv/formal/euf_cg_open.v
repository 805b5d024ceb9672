// Clock gate model for the proofs: the gate is always open, as under test_en.
module euf_cg (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  // The proofs have one implicit clock, so a gated clock cannot be modelled. The harness holds
  // test_en high, which opens every gate in the design as well.
  assign gclk = clk;

`ifdef EUF_FORMAL
  always @(*) begin
    a_gate_open : assert (test_en);
  end
`endif

endmodule
