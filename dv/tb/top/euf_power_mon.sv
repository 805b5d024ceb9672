module euf_power_mon #(
    parameter int P = 16,
    parameter int NPORT = 5,
    parameter int WIDE_MAX = 8192
) (
    input logic               clk,
    input logic               rst_n,
    input logic [P*NPORT-1:0] hop,
    input logic [P*NPORT-1:0] bypass,
    input logic [P*NPORT-1:0] buf_en,
    input logic [      P-1:0] en_ing,
    input logic [      P-1:0] en_stg,
    input logic [      P-1:0] en_inj,
    input logic [      P-1:0] en_ejc,
    input logic [      P-1:0] en_seq,
    input logic [      P-1:0] en_rfi,
    input logic [      P-1:0] en_rq
);

  // Unit and bus indices of the tables below.
  localparam int UnitIng = 0;
  localparam int UnitStg = 1;
  localparam int UnitInj = 2;
  localparam int UnitEjc = 3;
  localparam int UnitSeq = 4;
  localparam int UnitRfi = 5;
  localparam int UnitRq = 6;
  localparam int Units = 7;
  localparam int WideStg = 0;
  localparam int WideEjc = 1;
  localparam int WideSeq = 2;
  localparam int WideIng = 3;
  localparam int Wides = 4;

  // FLIT-HOPS SINCE RESET RELEASE
  longint hop_total[P];
  longint bypass_total[P];
  longint port_hop_total[P][NPORT];
  int bypass_without_hop;  // obs_bypass set on an output with obs_hop clear
  int unknown_samples;  // an observed bit at X or Z

  // WINDOW COUNTS
  bit measure;
  longint window_cycles;
  longint hop_window[P];
  longint bypass_window[P];
  longint enable_high[Units][P];
  longint buf_enable_high[P][NPORT];
  bit [P-1:0] watch_wide;  // tiles whose wide buses are compared
  longint wide_changes[Wides][P];  // cycles in which the bus changed
  longint wide_bits[Wides][P];  // bits that changed, summed over those cycles

  logic [WIDE_MAX-1:0] wide_last[Wides][P];

  initial begin
    bypass_without_hop = 0;
    unknown_samples = 0;
    watch_wide = '0;
    clear_totals();
    clear_window();
  end

  function automatic void clear_totals();
    foreach (hop_total[t]) begin
      hop_total[t] = 0;
      bypass_total[t] = 0;
      for (int o = 0; o < NPORT; o++) port_hop_total[t][o] = 0;
    end
  endfunction

  function automatic void clear_window();
    window_cycles = 0;
    for (int t = 0; t < P; t++) begin
      hop_window[t] = 0;
      bypass_window[t] = 0;
      for (int u = 0; u < Units; u++) enable_high[u][t] = 0;
      for (int o = 0; o < NPORT; o++) buf_enable_high[t][o] = 0;
      for (int w = 0; w < Wides; w++) begin
        wide_changes[w][t] = 0;
        wide_bits[w][t] = 0;
      end
    end
  endfunction

  function automatic logic [P-1:0] enables_of(int u);
    case (u)
      UnitIng: return en_ing;
      UnitStg: return en_stg;
      UnitInj: return en_inj;
      UnitEjc: return en_ejc;
      UnitSeq: return en_seq;
      UnitRfi: return en_rfi;
      default: return en_rq;
    endcase
  endfunction

  // Bits that differ. The walk over single bits, which counts an unknown bit as a change, runs
  // only where the difference holds one.
  function automatic int changed_bits(logic [WIDE_MAX-1:0] previous, logic [WIDE_MAX-1:0] current);
    logic [WIDE_MAX-1:0] difference;
    int n;
    difference = previous ^ current;
    if (!$isunknown(difference)) return $countones(difference);
    n = 0;
    for (int i = 0; i < WIDE_MAX; i++) if (previous[i] !== current[i]) n++;
    return n;
  endfunction

  // One wide bus of one tile against its value in the previous cycle, called by the bench at
  // every clock edge for the watched tiles. The bench's comparison of every bus of every tile
  // would slow the run several times over, so a test names the tiles it watches.
  function automatic void compare_wide(int w, int t, logic [WIDE_MAX-1:0] current);
    if (measure && current !== wide_last[w][t]) begin
      wide_changes[w][t]++;
      wide_bits[w][t] += changed_bits(wide_last[w][t], current);
    end
    wide_last[w][t] = current;
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      clear_totals();
    end else begin
      // HOPS AND BYPASSES
      // A tile whose hop and bypass bits are all known zero has nothing to count.
      for (int t = 0; t < P; t++) begin
        if (hop[t*NPORT+:NPORT] === '0 && bypass[t*NPORT+:NPORT] === '0) continue;
        for (int o = 0; o < NPORT; o++) begin
          logic h, b;
          h = hop[t*NPORT+o];
          b = bypass[t*NPORT+o];
          if ($isunknown({h, b})) begin
            unknown_samples++;
            if (unknown_samples <= 5)
              $display("%0t tile %0d output %0d: obs_hop %b obs_bypass %b", $time, t, o, h, b);
          end
          if (b === 1'b1 && h !== 1'b1) begin
            bypass_without_hop++;
            if (bypass_without_hop <= 5)
              $display("%0t tile %0d output %0d: bypass without a hop", $time, t, o);
          end
          if (h === 1'b1) begin
            hop_total[t]++;
            port_hop_total[t][o]++;
            if (measure) hop_window[t]++;
          end
          if (h === 1'b1 && b === 1'b1) begin
            bypass_total[t]++;
            if (measure) bypass_window[t]++;
          end
        end
      end

      // ENABLES IN THE WINDOW
      if (measure) begin
        window_cycles++;
        for (int u = 0; u < Units; u++) begin
          logic [P-1:0] en;
          en = enables_of(u);
          if (en === '0) continue;
          for (int t = 0; t < P; t++) begin
            if (en[t] !== 1'b0) enable_high[u][t]++;
          end
        end
        for (int t = 0; t < P; t++) begin
          if (buf_en[t*NPORT+:NPORT] === '0) continue;
          for (int o = 0; o < NPORT; o++) begin
            if (buf_en[t*NPORT+o] !== 1'b0) buf_enable_high[t][o]++;
          end
        end
      end
    end
  end

endmodule
