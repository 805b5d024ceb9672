// One-port RAM model for the sample proofs that keeps one tracked word exactly.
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

  // The job script ties track_addr to a free constant of the harness and leaves other_data
  // free in every cycle. The word at track_addr behaves as in the wrapper's model, and a read
  // of any other address returns any value, which only adds behaviour.
  wire [ADDR_W-1:0] track_addr;
  wire [ WIDTH-1:0] other_data;
  reg  [ WIDTH-1:0] word_reg;
  reg  [ WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        if (addr == track_addr) begin
          word_reg <= wdata;
        end
      end else begin
        rdata_reg <= (addr == track_addr) ? word_reg : other_data;
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
