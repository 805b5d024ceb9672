// Clock gate wrapper with a test enable.
module euf_cg (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  // LATCH MODEL
  // Synthesis replaces this module with the PDK's integrated clock gate.
  reg en_latch;

  // The transparent-low latch is the clock gate itself.
  // verilator lint_off LATCH
  always @(*) begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end
  // verilator lint_on LATCH

  assign gclk = clk & en_latch;

endmodule
