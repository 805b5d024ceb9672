// One-port RAM model for the sample proofs that keeps only its one nonzero word.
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

  // In the sample proofs every RAM starts at zero and all data but the tracked sample is zero,
  // so a RAM holds at most one nonzero word. The model keeps that word and its address and
  // reads zero elsewhere. A second nonzero word would make the model inexact, so it fails the
  // proof rather than being dropped.
  reg              held_reg = 1'b0;
  reg [ADDR_W-1:0] held_addr_reg = {ADDR_W{1'b0}};
  reg [ WIDTH-1:0] held_data_reg = {WIDTH{1'b0}};
  reg [ WIDTH-1:0] rdata_reg = {WIDTH{1'b0}};

  wire             held_here = held_reg && (addr == held_addr_reg);
  wire             write_nonzero = wdata != {WIDTH{1'b0}};

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        if (write_nonzero) begin
          held_reg      <= 1'b1;
          held_addr_reg <= addr;
          held_data_reg <= wdata;
        end else if (held_here) begin
          held_reg <= 1'b0;
        end
      end else begin
        rdata_reg <= held_here ? held_data_reg : {WIDTH{1'b0}};
      end
    end
  end

  assign rdata = rdata_reg;

`ifdef EUF_FORMAL
  always @(*) begin
    a_ram_one_word : assert (!(en && we && write_nonzero && held_reg && !held_here));
  end
`endif

endmodule
