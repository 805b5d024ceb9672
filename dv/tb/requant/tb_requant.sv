`include "euf_defs.vh"

module tb_requant;

  localparam int FLIT_W = 256;
  localparam int AXIS_W = `EUF_AXIS_W;
  localparam int COMPS = FLIT_W / 8;
  localparam int RANDOM_BEATS = 6000;
  localparam int STREAM_BEATS = 2000;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 0;
  always #1 clk = ~clk;

  logic rst_n = 1'b0;
  logic s_valid = 1'b0;
  logic s_ready;
  logic [FLIT_W-1:0] s_data = '0;
  logic s_last = 1'b0;
  logic s_rq = 1'b0;
  logic s_zero = 1'b0;
  logic [`EUF_RT_GAIN_W-1:0] s_gain = '0;
  logic [AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic m_axis_tlast;
  logic [`EUF_SAT_W-1:0] sat_inc;
  logic busy;

  euf_requant #(
      .FLIT_W(FLIT_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .s_last(s_last),
      .s_rq(s_rq),
      .s_zero(s_zero),
      .s_gain(s_gain),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .sat_inc(sat_inc),
      .busy(busy)
  );

  int passed = 0;
  int failed = 0;

  task automatic fail(string what);
    failed++;
    $error("%s", what);
  endtask

  // EXPECTED VALUES
  // The specification's formula, y = clamp(round(x * gain / 4096), -7, +7) with ties away from
  // zero, in integer arithmetic.
  int hits_half_pos = 0;
  int hits_half_neg = 0;
  int hits_clip_pos = 0;
  int hits_clip_neg = 0;
  int hits_zeroed = 0;
  int hits_pass = 0;

  function automatic int requant_value(int x, int gain, output bit clip);
    int p = x * gain;
    int magnitude = (p < 0) ? -p : p;
    int rounded = (magnitude + 2048) / 4096;
    int y = (p < 0) ? -rounded : rounded;
    if ((magnitude % 4096) == 2048) begin
      if (p < 0) hits_half_neg++;
      else hits_half_pos++;
    end
    clip = (y > 7) || (y < -7);
    if (y > 7) begin
      hits_clip_pos++;
      y = 7;
    end
    if (y < -7) begin
      hits_clip_neg++;
      y = -7;
    end
    return y;
  endfunction

  typedef struct {
    logic [AXIS_W-1:0] data;
    logic last;
    int sat;
  } beat_t;

  beat_t expected[$];

  function automatic beat_t expect_beat(logic [FLIT_W-1:0] data, logic rq, logic zero,
                                        logic [15:0] gain, logic last);
    beat_t b;
    bit clip;
    b.last = last;
    b.sat  = 0;
    b.data = data[AXIS_W-1:0];
    if (rq) begin
      for (int k = 0; k < COMPS; k++) begin
        int y = requant_value(int'($signed(data[8*k+:8])), int'(gain), clip);
        b.data[4*k+:4] = 4'(y);
        if (clip) b.sat++;
      end
    end else begin
      hits_pass++;
    end
    if (zero) begin
      b.data = '0;
      hits_zeroed++;
    end
    return b;
  endfunction

  // STIMULUS
  // Components favour the extremes and small values, gains the exact halves, unity and the ends
  // of the range.
  function automatic logic [7:0] pick_component();
    case ($urandom_range(
        7
    ))
      0: return 8'h80;
      1: return 8'h7F;
      2: return 8'(int'($urandom_range(6)) - 3);
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic logic [15:0] pick_gain();
    case ($urandom_range(
        11
    ))
      0: return 16'h0000;
      1: return 16'h1000;
      2: return 16'h0800;
      3: return 16'h1800;
      4: return 16'h0400;
      5: return 16'h2000;
      6: return 16'hFFFF;
      7: return 16'h0001;
      8: return 16'h0100;
      9: return 16'(4096 / (2 * int'($urandom_range(7, 1))));
      default: return 16'($urandom);
    endcase
  endfunction

  task automatic offer_beat();
    logic [FLIT_W-1:0] data;
    for (int k = 0; k < COMPS; k++) data[8*k+:8] = pick_component();
    s_data <= data;
    s_rq <= ($urandom_range(2) != 0);
    s_zero <= ($urandom_range(4) == 0);
    s_gain <= pick_gain();
    s_last <= ($urandom_range(5) == 0);
    s_valid <= 1'b1;
  endtask

  // Runs beats through with the given chance in percent of an offer and of a ready cycle.
  task automatic run_beats(int beats, int offer_pct, int ready_pct);
    int taken = 0;
    while (taken < beats) begin
      @(posedge clk);
      if (s_valid && s_ready) begin
        expected.push_back(expect_beat(s_data, s_rq, s_zero, s_gain, s_last));
        taken++;
        s_valid <= 1'b0;
      end
      if ((!s_valid || s_ready) && taken < beats && $urandom_range(99) < offer_pct) offer_beat();
      m_axis_tready <= ($urandom_range(99) < ready_pct);
    end
    @(posedge clk);
    s_valid <= 1'b0;
  endtask

  // OUTPUT CHECKS
  logic out_valid_reg = 1'b0;
  logic out_fire_reg = 1'b0;
  int   beats_out = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      out_valid_reg <= m_axis_tvalid;
      out_fire_reg  <= m_axis_tvalid && m_axis_tready;
      // the clip count of a beat comes with its entry into the output register
      if (m_axis_tvalid && (!out_valid_reg || out_fire_reg)) begin
        if (expected.size() == 0) fail("beat out without a beat in");
        else if (int'(sat_inc) != expected[0].sat)
          fail($sformatf("clip count %0d, expected %0d", sat_inc, expected[0].sat));
      end else if (sat_inc != '0) begin
        fail("clip count without a new beat");
      end
      if (m_axis_tready && !s_ready) fail("input not ready while the stream is ready");
      if (m_axis_tvalid && m_axis_tready) begin
        if (expected.size() == 0) begin
          fail("beat out without a beat in");
        end else begin
          if (m_axis_tdata !== expected[0].data || m_axis_tlast !== expected[0].last) begin
            fail($sformatf(
                 "beat %0d: data %h last %b, expected %h last %b",
                 beats_out,
                 m_axis_tdata,
                 m_axis_tlast,
                 expected[0].data,
                 expected[0].last
                 ));
          end else begin
            passed++;
          end
          void'(expected.pop_front());
        end
        beats_out++;
      end
    end else begin
      out_valid_reg <= 1'b0;
      out_fire_reg  <= 1'b0;
    end
  end

  // WATCHDOG
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles without the bench finishing", WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  task automatic drain();
    m_axis_tready <= 1'b1;
    repeat (8) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));
    if (busy) fail("busy after the stream drained");
  endtask

  task automatic check_hits(string name, int hits);
    if (hits == 0) fail($sformatf("stimulus never reached %s", name));
    else passed++;
  endtask

  // THROUGHPUT
  // With the stream always ready and a beat always offered, one beat leaves every cycle.
  task automatic full_rate();
    int start;
    int out_start;
    m_axis_tready <= 1'b1;
    @(posedge clk);
    out_start = beats_out;
    start = cycles;
    run_beats(STREAM_BEATS, 100, 100);
    drain();
    if (beats_out - out_start != STREAM_BEATS || cycles - start > STREAM_BEATS + 12)
      fail($sformatf("%0d beats took %0d cycles", STREAM_BEATS, cycles - start));
    else passed++;
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_beats(RANDOM_BEATS, 70, 60);
    drain();
    full_rate();
    run_beats(RANDOM_BEATS, 90, 30);

    // A reset with beats in flight empties both stages.
    rst_n   <= 1'b0;
    s_valid <= 1'b0;
    @(posedge clk);
    expected.delete();
    repeat (3) @(posedge clk);
    if (m_axis_tvalid || busy) fail("stream valid or busy in reset");
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_beats(RANDOM_BEATS, 50, 90);
    drain();

    check_hits("a positive exact half", hits_half_pos);
    check_hits("a negative exact half", hits_half_neg);
    check_hits("a positive clip", hits_clip_pos);
    check_hits("a negative clip", hits_clip_neg);
    check_hits("a zeroed beat", hits_zeroed);
    check_hits("a pass-through beat", hits_pass);
    $display("halves %0d/%0d, clips %0d/%0d, zeroed %0d, pass %0d", hits_half_pos, hits_half_neg,
             hits_clip_pos, hits_clip_neg, hits_zeroed, hits_pass);
    if (failed > 0) $error("requantizer bench failed");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
