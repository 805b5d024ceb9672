`include "euf_defs.vh"

module euf_bf_mon #(
    parameter int P = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic            rnd_start,
    input logic [    63:0] rnd_ts,
    input logic [     8:0] rnd_group,
    input logic            slot,
    input logic            drop,
    input logic [P*`EUF_NPORT-1:0] fork_pulse,  // by router input
    input logic [   P-1:0] inj_head,
    input logic [P*16-1:0] inj_tag,
    input logic            tail,
    input logic [    15:0] tail_tag,
    input logic            hop,
    input logic            bypass
);

  import euf_tb_pkg::*;

  localparam int TagLife = 4096;  // cycles a head is kept for a copy, far below a tag's reuse

  // ROUND DECISIONS AT BF_TILE
  longint cycle;
  longint slots;
  longint drops;
  int     decision_errors;  // slot or drop outside rnd_start, or both at once

  // FORKS AND COPIES
  longint forks[P];
  longint copy_tails;
  longint head_cycle[bit [15:0]];
  int     copy_latency_max;
  longint copy_latency_count;
  longint copy_latency_sum;
  int     orphan_copies;
  bit [15:0] last_head_tag[256];  // latest head by source tile and channel offset
  longint last_head_cycle[256];
  bit     measure_latency;

  // BEAMFORMER OUTPUT OF THE ROUTER
  longint hop_total;
  longint bypass_total;
  longint hop_window;
  longint bypass_window;
  bit     measure_hops;
  int     unknown_samples;

  initial begin
    cycle = 0;
    measure_latency = 1'b1;
    measure_hops = 1'b0;
    clear();
  end

  function automatic void clear();
    slots = 0;
    drops = 0;
    decision_errors = 0;
    foreach (forks[t]) forks[t] = 0;
    copy_tails = 0;
    copy_latency_max = 0;
    copy_latency_count = 0;
    copy_latency_sum = 0;
    orphan_copies = 0;
    hop_total = 0;
    bypass_total = 0;
    hop_window = 0;
    bypass_window = 0;
    unknown_samples = 0;
  endfunction

  function automatic void clear_latency();
    copy_latency_max = 0;
    copy_latency_count = 0;
    copy_latency_sum = 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      head_cycle.delete();
    end else begin
      if ($isunknown({slot, drop, fork_pulse, tail, hop, bypass})) unknown_samples++;

      // SLOT OR DROP
      if (slot === 1'b1 || drop === 1'b1) begin
        if (rnd_start !== 1'b1 || (slot === 1'b1 && drop === 1'b1)) begin
          decision_errors++;
          if (decision_errors <= 5)
            $display("%0t bf_slot %b bf_drop %b with rnd_start %b", $time, slot, drop,
                     rnd_start);
        end
        if (slot === 1'b1) slots++;
        if (drop === 1'b1) drops++;
        euf_scoreboard::bf_round_decided(rnd_ts, int'(rnd_group), slot === 1'b1);
      end

      // FORKS
      // Several inputs of one router can write a forking head in the same cycle.
      for (int t = 0; t < P; t++) forks[t] += $countones(fork_pulse[t*`EUF_NPORT+:`EUF_NPORT]);

      // HEAD TO COPY TAIL
      // Every head is kept, since the tag alone does not say whether its cell forks. Heads
      // older than TagLife are dropped at each round start to bound the table.
      for (int t = 0; t < P; t++) begin
        if (inj_head[t] === 1'b1) begin
          head_cycle[inj_tag[t*16+:16]] = cycle;
          last_head_tag[inj_tag[t*16+:8]] = inj_tag[t*16+:16];
          last_head_cycle[inj_tag[t*16+:8]] = cycle;
        end
      end
      if (tail === 1'b1) begin
        copy_tails++;
        if (!head_cycle.exists(tail_tag)) begin
          orphan_copies++;
          if (orphan_copies <= 5)
            $display("%0t copy tail with tag %04h has no head; the last head of its source and offset had tag %04h, %0d cycles before",
                     $time, tail_tag, last_head_tag[tail_tag[7:0]],
                     cycle - last_head_cycle[tail_tag[7:0]]);
        end else if (measure_latency) begin
          int latency;
          latency = int'(cycle - head_cycle[tail_tag]);
          if (latency > copy_latency_max) copy_latency_max = latency;
          copy_latency_sum += longint'(latency);
          copy_latency_count++;
        end
      end
      // The list is static in this block, so it is emptied before each use.
      if (rnd_start === 1'b1) begin
        bit [15:0] old[$];
        old.delete();
        foreach (head_cycle[k]) if (cycle - head_cycle[k] > TagLife) old.push_back(k);
        foreach (old[i]) head_cycle.delete(old[i]);
      end

      // FLIT-HOPS OF THE BEAMFORMER OUTPUT
      if (hop === 1'b1) begin
        hop_total++;
        if (measure_hops) hop_window++;
      end
      if (bypass === 1'b1) begin
        bypass_total++;
        if (measure_hops) bypass_window++;
      end
    end
  end

  task automatic print_latency();
    $display("copy latency: %0d copies, max %0d cycles, mean %0.1f cycles, limit 64",
             copy_latency_count, copy_latency_max,
             (copy_latency_count != 0) ? real'(copy_latency_sum) / real'(copy_latency_count)
                                       : 0.0);
  endtask

endmodule
