// Credit counter for one virtual channel.
module euf_credit_cnt #(
    parameter DEPTH = 6,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             ret,
    input  wire             take,
    output wire [CNT_W-1:0] count,
    output wire             avail,
    output wire             full
);

  reg [CNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= DEPTH[CNT_W-1:0];
    end else if (ret & ~take) begin
      count_reg <= count_reg + 1'b1;
    end else if (take & ~ret) begin
      count_reg <= count_reg - 1'b1;
    end
  end

  assign count = count_reg;
  assign avail = (count_reg != {CNT_W{1'b0}});
  assign full  = (count_reg == DEPTH[CNT_W-1:0]);

endmodule
