`include "euf_defs.vh"

module euf_rfi_mon #(
    parameter int P = 16
) (
    input logic              clk,
    input logic              rst_n,
    input longint            cycle,
    input logic [     P-1:0] rel_fire,
    input logic [  P*64-1:0] rel_ts,
    input logic [  P*13-1:0] rel_chan,
    input logic              apb_psel,
    input logic              apb_penable,
    input logic              apb_pwrite,
    input logic [      15:0] apb_paddr,
    input logic [      31:0] apb_pwdata,
    input logic              apb_pready,
    input logic              apb_pslverr
);

  import euf_tb_pkg::*;

  // RELEASES
  always @(posedge clk) begin
    for (int t = 0; t < P; t++) begin
      if (rel_fire[t] === 1'b1)
        euf_scoreboard::release_seen(t, rel_ts[t*64+:64], int'(rel_chan[t*13+:13]), cycle);
    end
  end

  // TABLE WRITES
  // The index registers are mirrored from the accepted accesses, and every accepted RFI_ENTRY
  // write goes to the model with the cycles of its setup phase and its PREADY.
  int     index[P];
  longint setup_cycle;
  int     tile;
  int     table_size;

  initial begin
    table_size = euf_ref_model::rfi_table_size(P);
    for (int t = 0; t < P; t++) index[t] = 0;
    setup_cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      for (int t = 0; t < P; t++) index[t] = 0;
      euf_ref_model::rfi_reset();
    end else if (apb_psel === 1'b1 && apb_penable !== 1'b1) begin
      setup_cycle = cycle;
    end else if (apb_psel === 1'b1 && apb_pready === 1'b1 && apb_pslverr === 1'b0
                 && apb_paddr >= `EUF_RA_TILE_BASE) begin
      tile = int'((apb_paddr - `EUF_RA_TILE_BASE) >> 8);
      if (tile < P && apb_paddr[7:0] == `EUF_TA_RFI_INDEX && apb_pwrite === 1'b1) begin
        index[tile] = int'(apb_pwdata) & (table_size - 1);
      end else if (tile < P && apb_paddr[7:0] == `EUF_TA_RFI_ENTRY) begin
        if (apb_pwrite === 1'b1)
          euf_ref_model::rfi_write(tile, index[tile], apb_pwdata, setup_cycle, cycle);
        index[tile] = (index[tile] + 1) % table_size;
      end
    end
  end

endmodule
