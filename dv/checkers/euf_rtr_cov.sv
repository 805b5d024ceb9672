// Functional coverage of the router: bypass outcomes per input, empty credit counters and VN1.
`include "euf_defs.vh"

// The counts are summed over every router of the bench and printed once at the end.
package euf_rtr_cov_pkg;
  localparam int NPORT = `EUF_NPORT;
  localparam int NOUTCOME = 5;
  localparam int NVN1 = 2;

  longint bypass_hits[NPORT][NOUTCOME];
  longint credit_zero_hits[`EUF_CR_W];
  longint vn1_hits[NVN1];
  bit printed = 1'b0;

  function automatic string port_name(int p);
    case (p)
      0: return "N";
      1: return "E";
      2: return "S";
      3: return "W";
      default: return "L";
    endcase
  endfunction

  function automatic string outcome_name(int o);
    case (o)
      0: return "taken";
      1: return "refused_vc_busy";
      2: return "refused_vc_written";
      3: return "refused_cell_buffered";
      default: return "refused_output_not_free";
    endcase
  endfunction

  function automatic string vc_name(int k);
    case (k)
      0: return "vn0_vc0";
      1: return "vn0_vc1";
      2: return "vn1_vc0";
      default: return "vn1_vc1";
    endcase
  endfunction

  function automatic void print_all();
    if (printed) return;
    printed = 1'b1;
    for (int p = 0; p < NPORT; p++) begin
      for (int o = 0; o < NOUTCOME; o++) begin
        $display("cover rtr_bypass in_%s_%s hits %0d", port_name(p), outcome_name(o),
                 bypass_hits[p][o]);
      end
    end
    for (int k = 0; k < `EUF_CR_W; k++) begin
      $display("cover rtr_credit zero_%s hits %0d", vc_name(k), credit_zero_hits[k]);
    end
    $display("cover rtr_vn1 beside_vn0_traffic hits %0d", vn1_hits[0]);
    $display("cover rtr_vn1 vn0_output_blocked hits %0d", vn1_hits[1]);
  endfunction
endpackage

module euf_rtr_cov #(
    parameter int FLIT_W = 256,
    parameter int OCC_W = 4,
    parameter int CNT_W = 3
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] in_flit,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] out_flit,
    input logic [        `EUF_NPORT*`EUF_CR_W*OCC_W-1:0] in_occupancy,
    input logic [        `EUF_NPORT*`EUF_CR_W*CNT_W-1:0] out_credit_count,
    input logic [                        `EUF_NPORT-1:0] in_arrive_bypass
);

  localparam int NPORT = `EUF_NPORT;
  localparam int CR_W = `EUF_CR_W;
  localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;

  // Counting starts one cycle after reset, as in the router checker, so a lookahead of the last
  // reset cycle is not taken for a refusal.
  logic live_reg;
  always @(posedge clk) live_reg <= (rst_n === 1'b1);
  wire live = (rst_n === 1'b1) && (live_reg === 1'b1);

  // INPUT VC STATE OF THE LOOKAHEAD CYCLE
  logic [CR_W-1:0] empty_prev[NPORT];
  logic [CR_W-1:0] written_prev[NPORT];
  logic [1:0] cell_buffered[NPORT];
  logic [CR_W-1:0] zero_prev[NPORT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        empty_prev[p] <= '1;
        written_prev[p] <= '0;
        cell_buffered[p] <= '0;
        zero_prev[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        logic [`EUF_LF_CTRL_W-1:0] fi;
        fi = in_flit[p*LNK_W+:`EUF_LF_CTRL_W];
        for (int k = 0; k < CR_W; k++) begin
          empty_prev[p][k] <= (in_occupancy[(p*CR_W+k)*OCC_W+:OCC_W] == '0);
          written_prev[p][k] <= fi[`EUF_LF_VALID] && !in_arrive_bypass[p]
              && ({fi[`EUF_LF_VN], fi[`EUF_LF_VC]} == k);
          zero_prev[p][k] <= (out_credit_count[(p*CR_W+k)*CNT_W+:CNT_W] == '0);
        end
        if (fi[`EUF_LF_VALID] && !fi[`EUF_LF_VN] && !in_arrive_bypass[p]) begin
          cell_buffered[p][fi[`EUF_LF_VC]] <= !fi[`EUF_LF_TAIL];
        end
      end
    end
  end

  // COVERGROUPS
  int sample_port;
  int sample_outcome;
  int sample_vc;
  int sample_vn1;

  covergroup cg_bypass;
    cp_port: coverpoint sample_port {bins port[] = {[0 : NPORT - 1]};}
    cp_outcome: coverpoint sample_outcome {bins outcome[] = {[0 : 4]};}
    x_port_outcome: cross cp_port, cp_outcome;
  endgroup

  covergroup cg_credit;
    cp_vc: coverpoint sample_vc {bins vc[] = {[0 : CR_W - 1]};}
  endgroup

  covergroup cg_vn1;
    cp_kind: coverpoint sample_vn1 {bins kind[] = {[0 : 1]};}
  endgroup

  cg_bypass cov_bypass = new();
  cg_credit cov_credit = new();
  cg_vn1 cov_vn1 = new();

  // BYPASS OUTCOME
  // A refused flit counts under the first reason that holds, in the order of the bypass rule:
  // its VC held a flit, its VC was written, an earlier flit of its cell went into the buffer.
  // With none of these the output was not free (a buffered flit, no VC, no credit or a lost
  // arbitration).
  always @(posedge clk) begin
    if (live) begin
      for (int p = 0; p < NPORT; p++) begin
        logic [`EUF_LF_CTRL_W-1:0] fi;
        int k;
        fi = in_flit[p*LNK_W+:`EUF_LF_CTRL_W];
        k  = {fi[`EUF_LF_VN], fi[`EUF_LF_VC]};
        if (fi[`EUF_LF_VALID] === 1'b1) begin
          if (in_arrive_bypass[p]) sample_outcome = 0;
          else if (!empty_prev[p][k]) sample_outcome = 1;
          else if (written_prev[p][k]) sample_outcome = 2;
          else if (!fi[`EUF_LF_VN] && cell_buffered[p][fi[`EUF_LF_VC]]) sample_outcome = 3;
          else sample_outcome = 4;
          sample_port = p;
          cov_bypass.sample();
          euf_rtr_cov_pkg::bypass_hits[p][sample_outcome]++;
        end
      end
    end
  end

  // CREDITS AT ZERO
  // One hit each time an output VC's counter reaches zero.
  always @(posedge clk) begin
    if (live) begin
      for (int p = 0; p < NPORT; p++) begin
        for (int k = 0; k < CR_W; k++) begin
          if (out_credit_count[(p*CR_W+k)*CNT_W+:CNT_W] == '0 && !zero_prev[p][k]) begin
            sample_vc = k;
            cov_credit.sample();
            euf_rtr_cov_pkg::credit_zero_hits[k]++;
          end
        end
      end
    end
  end

  // VN1 UNDER VN0 LOAD
  // A VN1 flit that leaves in a cycle in which a VN0 flit also leaves the router, and one that
  // leaves on an output whose two VN0 VCs have no credit.
  always @(posedge clk) begin
    if (live) begin
      bit vn0_out;
      vn0_out = 1'b0;
      for (int o = 0; o < NPORT; o++) begin
        if (out_flit[o*LNK_W+`EUF_LF_VALID] === 1'b1 && !out_flit[o*LNK_W+`EUF_LF_VN]) begin
          vn0_out = 1'b1;
        end
      end
      for (int o = 0; o < NPORT; o++) begin
        if (out_flit[o*LNK_W+`EUF_LF_VALID] === 1'b1 && out_flit[o*LNK_W+`EUF_LF_VN]) begin
          if (vn0_out) begin
            sample_vn1 = 0;
            cov_vn1.sample();
            euf_rtr_cov_pkg::vn1_hits[0]++;
          end
          if (out_credit_count[(o*CR_W+0)*CNT_W+:CNT_W] == '0
              && out_credit_count[(o*CR_W+1)*CNT_W+:CNT_W] == '0) begin
            sample_vn1 = 1;
            cov_vn1.sample();
            euf_rtr_cov_pkg::vn1_hits[1]++;
          end
        end
      end
    end
  end

  final euf_rtr_cov_pkg::print_all();

endmodule

bind euf_rtr euf_rtr_cov #(
    .FLIT_W(FLIT_W)
) u_rtr_cov (
    .clk(clk),
    .rst_n(rst_n),
    .in_flit(in_flit),
    .out_flit(out_flit),
    .in_occupancy(in_occupancy),
    .out_credit_count(out_credit_count),
    .in_arrive_bypass(in_arrive_bypass)
);
