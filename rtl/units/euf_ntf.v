// Notification node that OR-merges the tile bits across the mesh once per slot.
`include "euf_defs.vh"

module euf_ntf #(
    parameter NV = 16 + `EUF_NV_EXTRA
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`EUF_PHASE_W-1:0] phase,
    input  wire [          NV-1:0] own,
    input  wire [          NV-1:0] from_n,
    input  wire [          NV-1:0] from_e,
    input  wire [          NV-1:0] from_s,
    input  wire [          NV-1:0] from_w,
    output wire [          NV-1:0] node
);

  localparam [`EUF_PHASE_W-1:0] LOAD_PHASE = 0;
  localparam [`EUF_PHASE_W-1:0] HOLD_PHASE = {`EUF_PHASE_W{1'b1}};

  reg [NV-1:0] node_reg;
  reg [NV-1:0] node_next;

  // LOAD, MERGE, HOLD
  always @(*) begin
    if (phase == LOAD_PHASE) begin
      node_next = own;
    end else if (phase == HOLD_PHASE) begin
      node_next = node_reg;
    end else begin
      node_next = node_reg | from_n | from_e | from_s | from_w;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      node_reg <= {NV{1'b0}};
    end else begin
      node_reg <= node_next;
    end
  end

  assign node = node_reg;

endmodule
