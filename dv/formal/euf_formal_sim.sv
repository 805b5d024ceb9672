// Credits proof helpers bound into the top-level testbench, to run them in simulation.
`include "euf_defs.vh"
module euf_formal_sim #(
    parameter int MESH_X = 2,
    parameter int MESH_Y = 2
) (
    input logic clk
);

  localparam int P = MESH_X * MESH_Y;
  localparam int FLIT_W = 256;

  // CHECKS LIVE
  wire tile_rst_n = u_dut.tile_rst_n[0];
  logic reset_seen_reg = 1'b0;
  logic tile_rst_n_last_reg = 1'b0;

  always @(posedge clk) begin
    if (!tile_rst_n) reset_seen_reg <= 1'b1;
    tile_rst_n_last_reg <= tile_rst_n;
  end

  wire live = tile_rst_n && tile_rst_n_last_reg && reset_seen_reg;

`include "euf_formal_credits.svh"

endmodule

`ifndef EUF_TB_MESH_X
`define EUF_TB_MESH_X 4
`endif
`ifndef EUF_TB_MESH_Y
`define EUF_TB_MESH_Y 4
`endif

bind tb_top euf_formal_sim #(
    .MESH_X(`EUF_TB_MESH_X),
    .MESH_Y(`EUF_TB_MESH_Y)
) u_formal_sim (
    .clk(clk)
);
