// One-port RAM wrapper for synthesis on ASAP7, built from the platform's SRAM macros.
module euf_ram_sp #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // MACRO CHOICE
  // Arrays up to 4,096 bits stay in flops. Wider ones are built from 256-bit macros, 64 words
  // deep up to a depth of 64 and 256 words deep above it. Words of up to 39 bits go into
  // 2,048-word macros, one per 2,048 words, with the bits above the word unused. Any other shape
  // falls through to the flop model, which synthesis refuses above its memory limit.
  localparam FLOP_BITS = 4096;
  localparam MACRO_W = 256;
  localparam SHALLOW = 64;
  localparam DEEP = 256;
  localparam COLS = WIDTH / MACRO_W;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_BITS) && (WIDTH % MACRO_W == 0);
  localparam MACRO_DEPTH = (DEPTH <= SHALLOW) ? SHALLOW : DEEP;
  localparam MACRO_AW = (DEPTH <= SHALLOW) ? 6 : 8;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam LOW_W = (ADDR_W < MACRO_AW) ? ADDR_W : MACRO_AW;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam NARROW_W = 39;
  localparam NARROW_DEPTH = 2048;
  localparam NARROW_AW = 11;
  localparam USE_NARROW = (DEPTH * WIDTH > FLOP_BITS) && (WIDTH <= NARROW_W);
  localparam NARROW_ROWS = (DEPTH + NARROW_DEPTH - 1) / NARROW_DEPTH;
  localparam NARROW_LOW_W = (ADDR_W < NARROW_AW) ? ADDR_W : NARROW_AW;
  localparam NARROW_ROW_W = (NARROW_ROWS > 1) ? $clog2(NARROW_ROWS) : 1;

  genvar r;
  genvar c;
  generate
    if (USE_MACRO) begin : g_macro
      wire [MACRO_AW-1:0] macro_addr;
      wire [   ROW_W-1:0] row;
      reg  [   ROW_W-1:0] row_reg;
      wire [   WIDTH-1:0] row_rdata[0:ROWS-1];

      // ADDRESS SPLIT
      if (LOW_W < MACRO_AW) begin : g_pad
        assign macro_addr = {{(MACRO_AW - LOW_W) {1'b0}}, addr[LOW_W-1:0]};
      end else begin : g_full
        assign macro_addr = addr[MACRO_AW-1:0];
      end

      if (ROWS > 1) begin : g_rows
        assign row = addr[ADDR_W-1:MACRO_AW];
      end else begin : g_one_row
        assign row = 1'b0;
      end

      // READ ROW
      // The macros drive their output only in the cycle after a read, as every reader of this
      // wrapper expects, so the row of the last read is all that is kept.
      always @(posedge clk) begin
        if (en && !we) begin
          row_reg <= row;
        end
      end

      assign rdata = row_rdata[row_reg];

      // MACRO ARRAY
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_en = en && (row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (MACRO_DEPTH == SHALLOW) begin : g_shallow
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
            );
          end else begin : g_deep
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
            );
          end
        end
      end
    end else if (USE_NARROW) begin : g_narrow
      wire [   NARROW_AW-1:0] macro_addr;
      wire [NARROW_ROW_W-1:0] row;
      wire [    NARROW_W-1:0] macro_wdata;
      wire [    NARROW_W-1:0] row_rdata   [0:NARROW_ROWS-1];

      // WORD PAD
      if (WIDTH < NARROW_W) begin : g_word_pad
        assign macro_wdata = {{(NARROW_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_word_full
        assign macro_wdata = wdata;
      end

      // ADDRESS SPLIT
      if (NARROW_LOW_W < NARROW_AW) begin : g_pad
        assign macro_addr = {{(NARROW_AW - NARROW_LOW_W) {1'b0}}, addr[NARROW_LOW_W-1:0]};
      end else begin : g_full
        assign macro_addr = addr[NARROW_AW-1:0];
      end

      if (NARROW_ROWS > 1) begin : g_rows
        assign row = addr[ADDR_W-1:NARROW_AW];
      end else begin : g_one_row
        assign row = 1'b0;
      end

      // READ ROW
      if (NARROW_ROWS > 1) begin : g_row_select
        reg [NARROW_ROW_W-1:0] row_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            row_reg <= row;
          end
        end

        assign rdata = row_rdata[row_reg][WIDTH-1:0];
      end else begin : g_row_only
        assign rdata = row_rdata[0][WIDTH-1:0];
      end

      // MACRO ARRAY
      for (r = 0; r < NARROW_ROWS; r = r + 1) begin : g_row
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en && (row == r)),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata),
            .rd_out (row_rdata[r])
        );
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
