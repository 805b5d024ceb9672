// RAM port of the skew buffer: write buffer, one-port SRAM and the two-word read responses.
`include "euf_defs.vh"

module euf_stg_port #(
    parameter STG_BYTES = 65536,
    parameter ADDR_W    = $clog2(STG_BYTES / 64),
    parameter SLOT_W    = $clog2(STG_BYTES / 2048)
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              w_enqueue,
    input  wire [                ADDR_W-1:0] w_addr,
    input  wire [       `EUF_STG_WORD_W-1:0] w_data,
    input  wire                              rq_valid,
    input  wire                              rq_hit,
    input  wire [                SLOT_W-1:0] rq_slot,
    input  wire [       `EUF_CELL_IDX_W-1:0] rq_pos,
    output wire                              buf_valid,
    output wire                              rd1_valid,
    output wire                              rsp_valid,
    output wire                              rsp_hit,
    output wire                              rsp_last,
    output wire [       `EUF_STG_WORD_W-1:0] rsp_data,
    output wire [ADDR_W+`EUF_STG_WORD_W+1:0] obs_ram_in
);

  // CONSTANTS
  localparam DEPTH = STG_BYTES / 64;
  localparam WORD_W = `EUF_STG_WORD_W;
  localparam BUF_W = ADDR_W + WORD_W;
  localparam BUF_DEPTH = 2;

  // WRITE BUFFER
  // verilator lint_off UNUSEDSIGNAL
  // Ready and count are watched by the bound checker only.
  wire buf_ready;
  wire [$clog2(BUF_DEPTH):0] buf_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [BUF_W-1:0] buf_data;
  wire buf_pop;

  euf_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(BUF_DEPTH)
  ) u_wbuf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(w_enqueue),
      .wr_ready(buf_ready),
      .wr_data ({w_addr, w_data}),
      .rd_valid(buf_valid),
      .rd_ready(buf_pop),
      .rd_data (buf_data),
      .count   (buf_count)
  );

  // RAM PORT
  // Reads take the port and a buffered write waits. Each read occupies two cycles.
  reg rd1_valid_reg;
  reg [ADDR_W-1:0] rd1_addr_reg;
  reg rsp_valid_reg;
  reg rsp_hit_reg;
  reg rsp_last_reg;

  wire [ADDR_W-1:0] rd0_addr = {rq_slot, rq_pos, 1'b0};
  wire ram_read = rq_hit || rd1_valid_reg;
  assign buf_pop = buf_valid && !ram_read;
  wire [ADDR_W-1:0] ram_addr_sel = rq_hit ? rd0_addr :
      (rd1_valid_reg ? rd1_addr_reg : buf_data[WORD_W+:ADDR_W]);
  wire [WORD_W-1:0] ram_rdata;

  // The address and write data sit at zero between accesses, so the macro inputs move only
  // for a real access. The write data is gated by the buffer's valid flop, not by the write
  // enable, because the enable waits for the read decision and that path missed the clock at
  // the fan-out of the write data. A write held back by a read therefore shows its data during
  // that read, which the macro ignores.
  wire ram_en = ram_read || buf_pop;
  wire ram_we = buf_pop;
  wire [ADDR_W-1:0] ram_addr = ram_en ? ram_addr_sel : {ADDR_W{1'b0}};
  wire [WORD_W-1:0] ram_wdata = buf_valid ? buf_data[WORD_W-1:0] : {WORD_W{1'b0}};

  euf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign obs_ram_in = {ram_en, ram_we, ram_addr, ram_wdata};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd1_valid_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
      rsp_hit_reg   <= 1'b0;
      rsp_last_reg  <= 1'b0;
    end else begin
      rd1_valid_reg <= rq_hit;
      rsp_valid_reg <= rq_valid || rd1_valid_reg;
      rsp_hit_reg   <= rq_hit || rd1_valid_reg;
      rsp_last_reg  <= !rq_hit;
    end
  end

  always @(posedge clk) begin
    if (rq_hit) begin
      rd1_addr_reg <= {rq_slot, rq_pos, 1'b1};
    end
  end

  // RESPONSES
  assign rd1_valid = rd1_valid_reg;
  assign rsp_valid = rsp_valid_reg;
  assign rsp_hit   = rsp_hit_reg;
  assign rsp_last  = rsp_last_reg;
  assign rsp_data  = ram_rdata;

endmodule
