// Four one-port cell banks shared by ejection writes and sequencer reads.
`include "euf_defs.vh"

module euf_ejc_bank #(
    parameter FLIT_W = 256,
    parameter CELL_W = 6
) (
    input wire clk,
    input wire rst_n,

    // ejection write from the payload stage
    input wire              wr_valid,
    input wire              wr_keep,
    input wire [       1:0] wr_bank,
    input wire [CELL_W-1:0] wr_cell,
    input wire [FLIT_W-1:0] wr_data,

    // sequencer read
    input  wire              rd_valid,
    output wire              rd_ready,
    input  wire [CELL_W-1:0] rd_cell,
    input  wire [       1:0] rd_flit,
    output wire [FLIT_W-1:0] rd_data,

    output wire busy,
    output wire [4*(FLIT_W+CELL_W+2)-1:0] obs_ram
);

  localparam RING_CELLS = 1 << CELL_W;
  localparam BANKS = 4;

  // BANK ARBITRATION
  // Flit f of cell c lives in bank (c + f) % 4 at address c. A write that meets the read in its
  // bank waits one cycle in the hold register and then goes first. Without it a 4+4 read pass
  // can lock step with a cell stream on the other VC and lose every second cycle.
  reg               w2_valid_reg;
  reg  [       1:0] w2_bank_reg;
  reg  [CELL_W-1:0] w2_cell_reg;
  reg  [FLIT_W-1:0] w2_data_reg;

  wire [       1:0] rd_bank = rd_cell[1:0] + rd_flit;
  assign rd_ready = ~(w2_valid_reg & (w2_bank_reg == rd_bank));
  wire rd_go = rd_valid & rd_ready;
  wire wr_blocked = (w2_valid_reg & (w2_bank_reg == wr_bank)) | (rd_go & (rd_bank == wr_bank));
  wire wr_go = wr_valid & ~wr_blocked;
  wire wr_hold = wr_valid & wr_keep & wr_blocked;

  reg [1:0] rd_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_bank_reg  <= 2'd0;
      w2_valid_reg <= 1'b0;
    end else begin
      if (rd_go) begin
        rd_bank_reg <= rd_bank;
      end
      w2_valid_reg <= wr_hold;
    end
  end

  // The held write is read only with w2_valid_reg, so it has no reset.
  always @(posedge clk) begin
    if (wr_hold) begin
      w2_bank_reg <= wr_bank;
      w2_cell_reg <= wr_cell;
      w2_data_reg <= wr_data;
    end
  end

  // BANKS
  wire [FLIT_W-1:0] bank_rdata[0:BANKS-1];

  // A bank that is not accessed sees zero address and write data, so only the bank in use
  // moves its inputs.
  genvar k;
  generate
    for (k = 0; k < BANKS; k = k + 1) begin : g_bank
      wire held_we = w2_valid_reg & (w2_bank_reg == k);
      wire new_we = wr_go & (wr_bank == k);
      wire bank_re = rd_go & (rd_bank == k);
      wire bank_en = held_we | new_we | bank_re;
      wire bank_we = held_we | new_we;
      wire [CELL_W-1:0] bank_addr = held_we ? w2_cell_reg : (new_we ? wr_cell :
          (bank_re ? rd_cell : {CELL_W{1'b0}}));
      wire [FLIT_W-1:0] bank_wdata = held_we ? w2_data_reg : (new_we ? wr_data : {FLIT_W{1'b0}});

      euf_ram_sp #(
          .DEPTH(RING_CELLS),
          .WIDTH(FLIT_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[k])
      );

      assign obs_ram[k*(FLIT_W+CELL_W+2)+:FLIT_W+CELL_W+2] = {
        bank_en, bank_we, bank_addr, bank_wdata
      };
    end
  endgenerate

  assign rd_data = bank_rdata[rd_bank_reg];
  assign busy = w2_valid_reg;

endmodule
