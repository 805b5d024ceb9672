// Clock gate wrapper for synthesis on ASAP7: the platform's integrated clock gate.
module euf_cg (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  ICGx2_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

endmodule
