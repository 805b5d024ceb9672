// Synchronous FIFO with valid/ready on both sides.
module euf_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data,
    output wire [  PTR_W:0] count
);

  localparam [PTR_W:0] DEPTH_C = DEPTH;
  localparam [PTR_W-1:0] LAST = DEPTH_C[PTR_W-1:0] - 1'b1;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W:0] count_reg;

  wire push = wr_valid & wr_ready;
  wire pop = rd_valid & rd_ready;

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push & ~pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop & ~push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // READ MUX
  // The mux covers the DEPTH entries only, so a depth that is not a power of two reads no
  // undefined entry.
  reg [WIDTH-1:0] rd_data_mux;
  integer entry;

  always @(*) begin
    rd_data_mux = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (rd_ptr_reg == entry[PTR_W-1:0]) begin
        rd_data_mux = mem_reg[entry];
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= wr_data;
    end
  end

  assign wr_ready = (count_reg != DEPTH_C);
  assign rd_valid = (count_reg != {(PTR_W + 1) {1'b0}});
  assign rd_data  = rd_data_mux;
  assign count    = count_reg;

endmodule
