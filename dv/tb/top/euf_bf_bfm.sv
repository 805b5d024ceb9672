module euf_bf_bfm #(
    parameter int RESET_PIPE = 3
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         valid_low,  // reset cycles with tvalid held low
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic         s_axis_tlast
);

  import euf_tb_pkg::*;

  // BACKPRESSURE PATTERN
  ready_mode_e mode;
  int          random_pct;  // percent of cycles with tready low
  longint      stall_start;  // cycle of the long stall
  longint      stall_cycles;

  // COUNTS
  longint      cycle;
  longint      beats;
  longint      blocks;
  longint      stalled_cycles;  // tvalid high with tready low
  longint      longest_stall;
  longint      stall_run;
  longint      reset_cycles_checked;
  longint      valid_while_quiet;  // tvalid high while a test holds quiet
  bit          quiet;  // a test expects no beat offered
  int          protocol_errors;

  logic [127:0] last_data;
  logic         last_last;
  logic         last_stalled;

  initial begin
    mode = READY_ALWAYS;
    random_pct = 0;
    stall_start = 0;
    stall_cycles = 0;
    cycle = 0;
    beats = 0;
    blocks = 0;
    stalled_cycles = 0;
    longest_stall = 0;
    stall_run = 0;
    reset_cycles_checked = 0;
    valid_while_quiet = 0;
    quiet = 1'b0;
    protocol_errors = 0;
    last_stalled = 1'b0;
    s_axis_tready = 1'b1;
  end

  function automatic bit next_ready(longint c);
    case (mode)
      READY_RANDOM: return ($urandom % 100) >= random_pct;
      READY_LONG_STALL: return !(c >= stall_start && c < stall_start + stall_cycles);
      default: return 1'b1;
    endcase
  endfunction

  function automatic void protocol_fail(string what);
    protocol_errors++;
    if (protocol_errors <= 10) $display("%0t beamformer port: %s", $time, what);
    note_fail($sformatf("beamformer port: %s", what));
  endfunction

  // The port is judged out of the egress cycles of a reset (rst_n here), and tvalid must be
  // low in the reset cycles that the interface specification gives (valid_low). The first
  // edges only load the reset pipeline, so neither is judged before them.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (valid_low === 1'b1 && cycle > longint'(RESET_PIPE)) begin
      reset_cycles_checked <= reset_cycles_checked + 1;
      if (s_axis_tvalid !== 1'b0) protocol_fail("tvalid not low in cycles L+3 to H+2 of a reset");
    end
    if (rst_n !== 1'b1) begin
      last_stalled <= 1'b0;
      stall_run <= 0;
    end else begin
      // AXI4-STREAM RULES
      if ($isunknown(s_axis_tvalid)) protocol_fail("tvalid unknown");
      if (last_stalled) begin
        if (s_axis_tvalid !== 1'b1) protocol_fail("tvalid dropped before tready");
        else if (s_axis_tdata !== last_data || s_axis_tlast !== last_last)
          protocol_fail("tdata or tlast changed while stalled");
      end
      if (s_axis_tvalid === 1'b1 && $isunknown({s_axis_tdata, s_axis_tlast}))
        protocol_fail("tdata or tlast unknown with tvalid");
      if (quiet && s_axis_tvalid === 1'b1) valid_while_quiet <= valid_while_quiet + 1;
      last_stalled <= (s_axis_tvalid === 1'b1) && !s_axis_tready;
      last_data <= s_axis_tdata;
      last_last <= s_axis_tlast;
      if (s_axis_tvalid === 1'b1 && !s_axis_tready) begin
        stalled_cycles <= stalled_cycles + 1;
        stall_run <= stall_run + 1;
        if (stall_run + 1 > longest_stall) longest_stall <= stall_run + 1;
      end else begin
        stall_run <= 0;
      end

      // BEAT TAKEN
      if (s_axis_tvalid === 1'b1 && s_axis_tready) begin
        euf_scoreboard::bf_beat(s_axis_tdata, s_axis_tlast === 1'b1);
        beats <= beats + 1;
        if (s_axis_tlast === 1'b1) blocks <= blocks + 1;
      end
    end
    s_axis_tready <= next_ready(cycle + 1);
  end

endmodule
