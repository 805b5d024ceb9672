// Reset pipeline of fixed depth.
module euf_rst_pipe #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg [STAGES-1:0] stage_reg;

  // Every copy of this pipeline has the same depth, so all tiles leave reset in the same cycle.
  always @(posedge clk) begin
    stage_reg <= {stage_reg[STAGES-2:0], rst_n_in};
  end

  assign rst_n_out = stage_reg[STAGES-1];

endmodule
