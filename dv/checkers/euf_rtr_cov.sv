// Functional coverage of the router: bypass outcomes per input, empty credit counters, VN1 and forks.
`include "euf_defs.vh"

// The counts are summed over every router of the bench and printed once at the end.
package euf_rtr_cov_pkg;
  localparam int NPORT = `EUF_NPORT;
  localparam int NOUTCOME = 5;
  localparam int NVN1 = 2;
  localparam int NOUT = `EUF_NPORT_BF;
  localparam int NFORK_READ = 3;

  longint bypass_hits[NPORT][NOUTCOME];
  longint credit_zero_hits[`EUF_CR_W];
  longint vn1_hits[NVN1];
  longint fork_hits[NOUT][NOUT];  // own output, output toward BF_TILE
  longint fork_read_hits[NFORK_READ];
  bit printed = 1'b0;

  function automatic string port_name(int p);
    case (p)
      0: return "N";
      1: return "E";
      2: return "S";
      3: return "W";
      4: return "L";
      default: return "BF";
    endcase
  endfunction

  function automatic string fork_read_name(int r);
    case (r)
      0: return "read_for_both";
      1: return "read_for_one_branch";
      default: return "branch_whole_cell_ahead";
    endcase
  endfunction

  // Output pairs a fork can take: the own route is a link or local, the other a link or the
  // beamformer output.
  function automatic bit fork_pair(int own, int bf);
    return own != bf && own != `EUF_PORT_BF && bf != `EUF_PORT_L;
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
    for (int own = 0; own < NOUT; own++) begin
      for (int bf = 0; bf < NOUT; bf++) begin
        if (fork_pair(own, bf)) begin
          $display("cover rtr_fork own_%s_bf_%s hits %0d", port_name(own), port_name(bf),
                   fork_hits[own][bf]);
        end
      end
    end
    for (int r = 0; r < NFORK_READ; r++) begin
      $display("cover rtr_fork %s hits %0d", fork_read_name(r), fork_read_hits[r]);
    end
  endfunction
endpackage

module euf_rtr_cov #(
    parameter int FLIT_W = 256,
    parameter int X = 0,
    parameter int Y = 0,
    parameter int HAS_BF = 0,
    parameter int BF_X = 0,
    parameter int BF_Y = 0,
    parameter int OCC_W = 4,
    parameter int CNT_W = 3
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] in_flit,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] out_flit,
    input logic [        `EUF_NPORT*`EUF_CR_W*OCC_W-1:0] in_occupancy,
    input logic [     `EUF_NPORT_BF*`EUF_CR_W*CNT_W-1:0] out_credit_count,
    input logic [                        `EUF_NPORT-1:0] in_arrive_bypass,
    input logic [                        `EUF_NPORT-1:0] obs_fork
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

  // FORKS
  // Each fork counts under its two outputs when its head is written. Reads of forking cells
  // count as a read for both branches, a read for one branch, and a state where one branch
  // has sent the whole cell while the other still waits at its head.
  localparam int NOUT = `EUF_NPORT_BF;
  localparam int NOUT_USED = (HAS_BF != 0) ? NOUT : NPORT;

  function automatic int xy_port(int dx, int dy);
    if (dx > X) return `EUF_PORT_E;
    if (dx < X) return `EUF_PORT_WEST;
    if (dy > Y) return `EUF_PORT_S;
    if (dy < Y) return `EUF_PORT_N;
    return `EUF_PORT_L;
  endfunction

  int bf_out;
  assign bf_out = (HAS_BF != 0) ? `EUF_PORT_BF : xy_port(BF_X, BF_Y);

  logic [NPORT*NOUT-1:0] xbar_all;  // input p, output o at p * NOUT + o
  logic [NPORT*2-1:0] cell_ahead;
  logic [NPORT-1:0] fork_read;

  for (genvar p = 0; p < NPORT; p++) begin : gen_fork_in
    assign fork_read[p] = gen_in[p].u_in.br_valid_reg && gen_in[p].u_in.br_fork_reg;
    for (genvar o = 0; o < NOUT; o++) begin : gen_col
      if (o < NOUT_USED) begin : gen_used
        assign xbar_all[p*NOUT+o] = gen_out[o].u_out.xbar_reg[p];
      end else begin : gen_unused
        assign xbar_all[p*NOUT+o] = 1'b0;
      end
    end
    for (genvar c = 0; c < 2; c++) begin : gen_vc
      wire forked = gen_in[p].u_in.gen_vn0[c].fork_reg;
      wire [3:0] pend0 = 4'(gen_in[p].u_in.gen_vn0[c].pend0_reg);
      wire [3:0] pend1 = 4'(gen_in[p].u_in.gen_vn0[c].pend1_reg);
      wire alloc0 = gen_in[p].u_in.gen_vn0[c].alloc_reg;
      wire alloc1 = gen_in[p].u_in.gen_vn0[c].alloc1_reg;
      wire [3:0] count = 4'(in_occupancy[(p*CR_W+c)*OCC_W+:OCC_W]);
      assign cell_ahead[p*2+c] = forked && count >= 4'(`EUF_CELL_FLITS + 1)
          && ((pend0 == '0 && pend1 == count && !alloc1)
          || (pend1 == '0 && pend0 == count && !alloc0));
    end
  end

  logic [NPORT*2-1:0] cell_ahead_prev;

  always @(posedge clk) begin
    if (!live) begin
      cell_ahead_prev <= '0;
    end else begin
      cell_ahead_prev <= cell_ahead;
      for (int p = 0; p < NPORT; p++) begin
        if (obs_fork[p] === 1'b1) begin
          int own;
          own = xy_port(int'(in_flit[p*LNK_W+`EUF_LF_CTRL_W+`EUF_HF_DX_LSB+:`EUF_XY_W]),
                        int'(in_flit[p*LNK_W+`EUF_LF_CTRL_W+`EUF_HF_DY_LSB+:`EUF_XY_W]));
          euf_rtr_cov_pkg::fork_hits[own][bf_out]++;
        end
        if (fork_read[p]) begin
          if ($countones(xbar_all[p*NOUT+:NOUT]) == 2) euf_rtr_cov_pkg::fork_read_hits[0]++;
          else euf_rtr_cov_pkg::fork_read_hits[1]++;
        end
        for (int c = 0; c < 2; c++) begin
          if (cell_ahead[p*2+c] && !cell_ahead_prev[p*2+c]) euf_rtr_cov_pkg::fork_read_hits[2]++;
        end
      end
    end
  end

  final euf_rtr_cov_pkg::print_all();

endmodule

bind euf_rtr euf_rtr_cov #(
    .FLIT_W(FLIT_W),
    .X(X),
    .Y(Y),
    .HAS_BF(HAS_BF),
    .BF_X(BF_X),
    .BF_Y(BF_Y)
) u_rtr_cov (
    .clk(clk),
    .rst_n(rst_n),
    .in_flit(in_flit),
    .out_flit(out_flit),
    .in_occupancy(in_occupancy),
    .out_credit_count(out_credit_count),
    .in_arrive_bypass(in_arrive_bypass),
    .obs_fork(obs_fork)
);
