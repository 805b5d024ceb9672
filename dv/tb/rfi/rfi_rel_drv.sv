// Block releases from the ejector, played from a schedule keyed by cycle.
`include "euf_defs.vh"

module rfi_rel_drv
  import rfi_tb_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                   clk,
    input  int                     cycle,
    output logic                   rel_fire,
    output logic [            3:0] rel_idx,
    output logic [            2:0] rel_blk,
    output logic [`EUF_CHAN_W-1:0] rel_chan,
    output logic [          P-1:0] rel_mask,
    output logic                   rel_detect
);

  rel_t rel_at[int];
  int n_bench_err = 0;
  bit idle_x = 1'b0;

  // SCHEDULE
  function automatic void put_rel(int c, int idx, int blk, int chan, logic [15:0] mask, bit detect);
    if (rel_at.exists(c)) begin
      n_bench_err++;
      $error("bench schedule: two releases in cycle %0d", c);
    end
    rel_at[c] = '{idx: idx, blk: blk, chan: chan, mask: mask, detect: detect};
  endfunction

  // First free release cycle at or after c.
  function automatic int free_from(int c);
    while (rel_at.exists(c)) c++;
    return c;
  endfunction

  function automatic int last_cycle();
    int c;
    if (rel_at.last(c)) return c;
    return 0;
  endfunction

  // DRIVE
  always @(posedge clk) begin
    int k;
    logic [31:0] noise;
    k = cycle + 1;
    noise = idle_x ? 'x : $urandom;
    if (rel_at.exists(k)) begin
      rel_fire   <= 1'b1;
      rel_idx    <= 4'(rel_at[k].idx);
      rel_blk    <= 3'(rel_at[k].blk);
      rel_chan   <= `EUF_CHAN_W'(rel_at[k].chan);
      rel_mask   <= P'(rel_at[k].mask);
      rel_detect <= rel_at[k].detect;
      rel_at.delete(k);
    end else begin
      rel_fire   <= 1'b0;
      rel_idx    <= noise[3:0];
      rel_blk    <= noise[6:4];
      rel_chan   <= noise[7+:`EUF_CHAN_W];
      rel_mask   <= P'(noise[20+:P/2]);
      rel_detect <= noise[31];
    end
  end

endmodule
