module euf_top_mon #(
    parameter int P = 16,
    parameter int NV = 25,
    parameter int CFG_W = 106
) (
    input logic              clk,
    input logic              rst_n,
    input logic [     P-1:0] s_axis_tready,
    input logic [     P-1:0] inj_head,
    input logic [  P*16-1:0] inj_tag,
    input logic [     P-1:0] ejc_tail,
    input logic [  P*16-1:0] ejc_tag,
    input logic [  P*NV-1:0] ntf_own,
    input logic [  P*NV-1:0] vec_taken,
    input logic [   P*3-1:0] phase
);

  import euf_tb_pkg::*;

  localparam int Buckets = 10;  // 8 cycles each, the last one open

  // CELL LATENCY
  longint          cycle;
  longint          head_cycle[bit [15:0]];
  int              latency_max;
  longint          latency_sum;
  longint          latency_count;
  longint          histogram[Buckets];
  int              orphan_tails;
  int              reused_tags;
  bit              measure_latency;

  // NOTIFICATION
  logic [NV-1:0]   expected_vec;
  bit              expected_valid;
  logic [2:0]      last_phase;
  longint          windows_checked;
  int              window_errors;

  // INGRESS READY
  int              ready_run;      // cycles since reset release
  longint          ready_low_cycles;
  bit              count_ready;

  initial begin
    cycle = 0;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    orphan_tails = 0;
    reused_tags = 0;
    measure_latency = 1'b1;
    expected_valid = 1'b0;
    windows_checked = 0;
    window_errors = 0;
    ready_run = 0;
    ready_low_cycles = 0;
    count_ready = 1'b0;
    foreach (histogram[b]) histogram[b] = 0;
  end

  // Cells in flight keep their head times, so only the statistics restart.
  function automatic void clear_latency();
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    orphan_tails = 0;
    reused_tags = 0;
    foreach (histogram[b]) histogram[b] = 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      head_cycle.delete();
      expected_valid = 1'b0;
      ready_run = 0;
    end else begin
      // HEAD TO TAIL
      if ((|inj_head) === 1'b1) begin
        for (int t = 0; t < P; t++) begin
          if (inj_head[t] === 1'b1) begin
            if (head_cycle.exists(inj_tag[t*16+:16])) reused_tags++;
            head_cycle[inj_tag[t*16+:16]] = cycle;
          end
        end
      end
      if ((|ejc_tail) === 1'b1) begin
        for (int t = 0; t < P; t++) begin
          if (ejc_tail[t] === 1'b1) begin
            bit [15:0] tag;
            int latency;
            tag = ejc_tag[t*16+:16];
            if (!head_cycle.exists(tag)) begin
              orphan_tails++;
              if (orphan_tails <= 5) $display("%0t tail with tag %04h at tile %0d has no head", $time, tag, t);
            end else begin
              latency = int'(cycle - head_cycle[tag]);
              head_cycle.delete(tag);
              if (measure_latency) begin
                if (latency > latency_max) latency_max = latency;
                latency_sum += longint'(latency);
                latency_count++;
                histogram[(latency / 8 < Buckets - 1) ? latency / 8 : Buckets - 1]++;
              end
            end
          end
        end
      end

      // WINDOW AGREEMENT
      // Phase 0 repeats while the tiles are still in the reset pipeline, so a window is only
      // checked at a phase 0 that follows phase 7.
      last_phase <= phase[2:0];
      if (phase[2:0] == 3'd0) begin
        if (expected_valid && last_phase == 3'd7) begin
          windows_checked++;
          for (int t = 0; t < P; t++) begin
            if (vec_taken[t*NV+:NV] !== expected_vec) begin
              window_errors++;
              if (window_errors <= 5)
                $display("%0t tile %0d took vector %h, the OR of the own bits was %h", $time, t,
                         vec_taken[t*NV+:NV], expected_vec);
            end
          end
        end
        expected_vec = '0;
        for (int t = 0; t < P; t++) expected_vec |= ntf_own[t*NV+:NV];
        expected_valid = 1'b1;
      end

      // READY AFTER RESET
      if (ready_run < 1000000) ready_run++;
      if (count_ready && ready_run > 3 && s_axis_tready !== {P{1'b1}}) ready_low_cycles++;
    end
  end

  task automatic print_latency();
    $display("cell latency: %0d cells, max %0d cycles, mean %0.1f cycles, limit 64", latency_count,
             latency_max, (latency_count != 0) ? real'(latency_sum) / real'(latency_count) : 0.0);
    for (int b = 0; b < Buckets; b++) begin
      if (b < Buckets - 1) $display("  %3d..%3d cycles: %0d", 8 * b, 8 * b + 7, histogram[b]);
      else $display("  %3d+     cycles: %0d", 8 * b, histogram[b]);
    end
  endtask

endmodule
