module tb_mode;

  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 0;
  always #1 clk = ~clk;

  logic finished_small;
  logic finished_full;
  int   passed_small;
  int   failed_small;
  int   passed_full;
  int   failed_full;

  tb_mode_env #(
      .MX(2),
      .MY(2)
  ) u_small (
      .clk     (clk),
      .finished(finished_small),
      .passed  (passed_small),
      .failed  (failed_small)
  );

  tb_mode_env #(
      .MX(4),
      .MY(4)
  ) u_full (
      .clk     (clk),
      .finished(finished_full),
      .passed  (passed_full),
      .failed  (failed_full)
  );

  // WATCHDOG
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles without both arrays finishing", WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed_small + passed_full,
               failed_small + failed_full + 1);
      $finish;
    end
  end

  initial begin
    wait (finished_small && finished_full);
    $display("2x2: %0d passed, %0d failed", passed_small, failed_small);
    $display("4x4: %0d passed, %0d failed", passed_full, failed_full);
    if (failed_small + failed_full > 0) begin
      $error("mode bench failed");
    end
    $display("%0d passed, %0d failed", passed_small + passed_full, failed_small + failed_full);
    $finish;
  end

endmodule
