module euf_xeng_bfm #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [127:0] s_axis_tdata,
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic         s_axis_tlast
);

  import euf_tb_pkg::*;

  // BACKPRESSURE PATTERN
  ready_mode_e mode;
  int          random_pct;  // percent of cycles with tready low
  longint      burst_on;
  longint      burst_off;
  longint      stall_start;  // cycle of the long stall
  longint      stall_cycles;

  // COUNTS
  longint      cycle;
  longint      beats;
  longint      blocks;
  int          protocol_errors;

  logic [127:0] last_data;
  logic         last_last;
  logic         last_stalled;

  initial begin
    mode = READY_ALWAYS;
    random_pct = 0;
    burst_on = 1;
    burst_off = 0;
    stall_start = 0;
    stall_cycles = 0;
    cycle = 0;
    beats = 0;
    blocks = 0;
    protocol_errors = 0;
    last_stalled = 1'b0;
    s_axis_tready = 1'b1;
  end

  function automatic bit next_ready(longint c);
    case (mode)
      READY_RANDOM: return ($urandom % 100) >= random_pct;
      READY_BURST: return (c % (burst_on + burst_off)) < burst_on;
      READY_LONG_STALL: return !(c >= stall_start && c < stall_start + stall_cycles);
      default: return 1'b1;
    endcase
  endfunction

  function automatic void protocol_fail(string what);
    protocol_errors++;
    note_fail($sformatf("egress %0d: %s", PORT, what));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      last_stalled <= 1'b0;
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
      last_stalled <= (s_axis_tvalid === 1'b1) && !s_axis_tready;
      last_data <= s_axis_tdata;
      last_last <= s_axis_tlast;

      // BEAT TAKEN
      if (s_axis_tvalid === 1'b1 && s_axis_tready) begin
        euf_scoreboard::beat(PORT, s_axis_tdata, s_axis_tlast === 1'b1);
        beats <= beats + 1;
        if (s_axis_tlast === 1'b1) blocks <= blocks + 1;
      end
    end
    s_axis_tready <= next_ready(cycle + 1);
  end

endmodule
