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
    input logic              rnd_start,
    input logic [       7:0] rnd_num,
    input logic [      63:0] rnd_ts,
    input logic [       8:0] rnd_group,
    input logic [     P-1:0] ejc_tail,
    input logic [  P*16-1:0] ejc_tag,
    input logic              apb_psel,
    input logic              apb_penable,
    input logic              apb_pwrite,
    input logic [      15:0] apb_paddr,
    input logic [      31:0] apb_pwdata,
    input logic [       3:0] apb_pstrb,
    input logic              apb_pready,
    input logic              apb_pslverr
);

  import euf_tb_pkg::*;

  // RELEASES
  // Each release also names the source whose tail reached the ejector last for the block, and
  // the cycles from that tail to the release. Rounds are numbered from tile 0's round starts.
  int     round_of[bit [79:0]];       // key {ts, group}
  int     tail_source[bit [27:0]];    // key {tile, round, j}
  longint tail_cycle[bit [27:0]];
  int     last_source[bit [95:0]];    // key {tile, ts, chan}
  longint tail_to_release[bit [95:0]];
  int     gap_min;                    // shortest tail-to-release gap of any block
  bit [27:0] tail_key;
  bit [95:0] block_key;

  initial gap_min = 1 << 30;

  always @(posedge clk) begin
    if (rnd_start === 1'b1) round_of[{rnd_ts, 16'(rnd_group)}] = int'(rnd_num);
    // tiles are visited only in cycles with a tail or a release
    if ((|ejc_tail) === 1'b1) begin
      for (int t = 0; t < P; t++) begin
        if (ejc_tail[t] === 1'b1) begin
          tail_key = {8'(t), ejc_tag[t*16+8+:8], 4'(0), ejc_tag[t*16+:4], 4'(0)};
          tail_source[tail_key] = int'(ejc_tag[t*16+4+:4]);
          tail_cycle[tail_key] = cycle;
        end
      end
    end
    if ((|rel_fire) === 1'b1) begin
      for (int t = 0; t < P; t++) begin
        if (rel_fire[t] === 1'b1) begin
          euf_scoreboard::release_seen(t, rel_ts[t*64+:64], int'(rel_chan[t*13+:13]), cycle);
          block_key = {16'(t), rel_ts[t*64+:64], 16'(rel_chan[t*13+:13])};
          if (round_of.exists({rel_ts[t*64+:64], 16'(rel_chan[t*13+4+:9])})) begin
            tail_key = {8'(t), 8'(round_of[{rel_ts[t*64+:64], 16'(rel_chan[t*13+4+:9])}]), 4'(0),
                        rel_chan[t*13+:4], 4'(0)};
            if (tail_source.exists(tail_key)) begin
              last_source[block_key] = tail_source[tail_key];
              tail_to_release[block_key] = cycle - tail_cycle[tail_key];
              if (cycle - tail_cycle[tail_key] < gap_min)
                gap_min = int'(cycle - tail_cycle[tail_key]);
              tail_source.delete(tail_key);
              tail_cycle.delete(tail_key);
            end
          end
        end
      end
    end
  end

  function automatic int source_last(int tile, longint unsigned ts, int chan);
    bit [95:0] k;
    k = {16'(tile), ts, 16'(chan)};
    return last_source.exists(k) ? last_source[k] : -1;
  endfunction

  function automatic longint gap_of(int tile, longint unsigned ts, int chan);
    bit [95:0] k;
    k = {16'(tile), ts, 16'(chan)};
    return tail_to_release.exists(k) ? tail_to_release[k] : -1;
  endfunction

  // TABLE WRITES
  // The index registers are mirrored from the accepted accesses. Every RFI_ENTRY write goes to
  // the model open at its setup phase and is closed at its PREADY, or removed when refused.
  int     index[P];
  longint setup_cycle;
  int     tile;
  int     table_size;
  bit     entry_open;
  int     open_tile;

  initial begin
    entry_open = 1'b0;
    table_size = euf_ref_model::rfi_table_size(P);
    for (int t = 0; t < P; t++) index[t] = 0;
    setup_cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      for (int t = 0; t < P; t++) index[t] = 0;
      euf_ref_model::rfi_reset();
      entry_open = 1'b0;
    end else if (apb_psel === 1'b1 && apb_penable !== 1'b1) begin
      setup_cycle = cycle;
      tile = int'((apb_paddr - `EUF_RA_TILE_BASE) >> 8);
      entry_open = apb_paddr >= `EUF_RA_TILE_BASE && tile < P && apb_pwrite === 1'b1
                   && apb_paddr[7:0] == `EUF_TA_RFI_ENTRY && apb_pstrb === 4'hF;
      open_tile = tile;
      if (entry_open) euf_ref_model::rfi_write_open(tile, index[tile], apb_pwdata, cycle);
    end else if (entry_open && apb_psel === 1'b1 && apb_pready === 1'b1) begin
      euf_ref_model::rfi_write_close(open_tile, index[open_tile], setup_cycle, cycle,
                                     apb_pslverr === 1'b0);
      entry_open = 1'b0;
      if (apb_pslverr === 1'b0) index[open_tile] = (index[open_tile] + 1) % table_size;
    end else if (apb_psel === 1'b1 && apb_pready === 1'b1 && apb_pslverr === 1'b0
                 && apb_paddr >= `EUF_RA_TILE_BASE) begin
      tile = int'((apb_paddr - `EUF_RA_TILE_BASE) >> 8);
      if (tile < P && apb_paddr[7:0] == `EUF_TA_RFI_INDEX && apb_pwrite === 1'b1) begin
        index[tile] = int'(apb_pwdata) & (table_size - 1);
      end else if (tile < P && apb_paddr[7:0] == `EUF_TA_RFI_ENTRY) begin
        index[tile] = (index[tile] + 1) % table_size;
      end
    end
  end

endmodule
