// Small flop buffer for one virtual channel, with the head, the entry after it and one more entry
// by position visible.
`include "euf_defs.vh"
module euf_rtr_vcbuf #(
    parameter DEPTH = 2,
    parameter WIDTH = 8,
    parameter PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire [WIDTH-1:0] rd_data_next,
    input  wire [PTR_W-1:0] peek_ptr,
    output wire [WIDTH-1:0] peek_data,
    output wire [CNT_W-1:0] count
);

  localparam [CNT_W-1:0] DEPTH_C = DEPTH;
  localparam [PTR_W-1:0] LAST = DEPTH_C[PTR_W-1:0] - 1'b1;

  reg  [WIDTH-1:0] mem_reg     [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [CNT_W-1:0] count_reg;
  wire [PTR_W-1:0] rd_ptr_next;

  assign rd_ptr_next = (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (wr_en) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_reg <= rd_ptr_next;
      end
      if (wr_en & ~rd_en) begin
        count_reg <= count_reg + 1'b1;
      end else if (rd_en & ~wr_en) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (wr_en) begin
      mem_reg[wr_ptr_reg] <= wr_data;
    end
  end

  // READ MUXES
  // Each mux covers the DEPTH entries only, so a depth that is not a power of two reads no
  // undefined entry.
  reg [WIDTH-1:0] rd_mux;
  reg [WIDTH-1:0] rd_next_mux;
  reg [WIDTH-1:0] peek_mux;
  integer entry;

  always @(*) begin
    rd_mux = {WIDTH{1'b0}};
    rd_next_mux = {WIDTH{1'b0}};
    peek_mux = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (rd_ptr_reg == entry[PTR_W-1:0]) begin
        rd_mux = mem_reg[entry];
      end
      if (rd_ptr_next == entry[PTR_W-1:0]) begin
        rd_next_mux = mem_reg[entry];
      end
      if (peek_ptr == entry[PTR_W-1:0]) begin
        peek_mux = mem_reg[entry];
      end
    end
  end

  assign rd_data      = rd_mux;
  assign rd_data_next = rd_next_mux;
  assign peek_data    = peek_mux;
  assign count        = count_reg;

endmodule
