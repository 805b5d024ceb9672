// Proof harness of one router of the 2x2 array, between the link contracts of its neighbours.
`include "euf_defs.vh"
module euf_fml_rtr #(
    parameter int X = 0,
    parameter int Y = 0
) (
    input logic                                            clk,
    input logic                                            rst_n_free,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+64)-1:0]       in_flit_free,
    input logic [              `EUF_NPORT*`EUF_LA_W-1:0]   in_la_free,
    input logic [              `EUF_NPORT*`EUF_CR_W-1:0]   out_credit_free
);

  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int FLIT_W = 64;  // narrowest flit of the specification
  localparam int NPORT = `EUF_NPORT;
  localparam int CR_W = `EUF_CR_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CTRL_W = `EUF_LF_CTRL_W;
  localparam int LNK_W = CTRL_W + FLIT_W;
  localparam int CNT_W = 3;
  localparam int OCC_W = 4;
  localparam int PORT_L = 4;

  // PORTS
  // The free inputs stand for the neighbours' output registers. Edge ports are tied off as in
  // the array. The input buffers' clock gate is open in this job (test_en high), which
  // changes nothing because a buffer changes only in a cycle whose enable is high, as
  // gate_transparent shows below.
  localparam bit [NPORT-1:0] PORTS_PRESENT = {1'b1, X > 0, Y < MESH_Y - 1, X < MESH_X - 1, Y > 0};
  logic rst_n_reg = 1'b0;
  wire [NPORT*LNK_W-1:0] in_flit_link;
  wire [NPORT*LA_W-1:0] in_la_link;
  wire [NPORT*CR_W-1:0] out_credit_link;

  for (genvar d = 0; d < NPORT; d++) begin : gen_tie
    if (PORTS_PRESENT[d]) begin : gen_link
      assign in_flit_link[d*LNK_W+:LNK_W] = in_flit_free[d*LNK_W+:LNK_W];
      assign in_la_link[d*LA_W+:LA_W] = in_la_free[d*LA_W+:LA_W];
      assign out_credit_link[d*CR_W+:CR_W] = out_credit_free[d*CR_W+:CR_W];
    end else begin : gen_edge
      assign in_flit_link[d*LNK_W+:LNK_W] = '0;
      assign in_la_link[d*LA_W+:LA_W] = '0;
      assign out_credit_link[d*CR_W+:CR_W] = '0;
    end
  end

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // DESIGN
  wire [NPORT*LNK_W-1:0] out_flit;
  wire [NPORT*LA_W-1:0] out_la;
  wire [NPORT*CR_W-1:0] in_credit;
  wire [2:0] stat_hops;
  wire [2:0] stat_bypass;
  // The beamformer output and the fork pulses are idle in these jobs.
  wire [LNK_W-1:0] out_bf_flit;
  wire [LA_W-1:0] out_bf_la;
  wire [NPORT-1:0] obs_fork;

  euf_rtr #(
      .FLIT_W(FLIT_W),
      .X(X),
      .Y(Y)
  ) u_rtr (
      .clk(clk),
      .rst_n(rst_n_reg),
      .test_en(1'b1),
      .in_flit(in_flit_link),
      .in_la(in_la_link),
      .in_credit(in_credit),
      .out_flit(out_flit),
      .out_la(out_la),
      .out_credit(out_credit_link),
      .out_bf_flit(out_bf_flit),
      .out_bf_la(out_bf_la),
      .out_bf_credit({CR_W{1'b0}}),
      .stat_hops(stat_hops),
      .stat_bypass(stat_bypass),
      .obs_fork(obs_fork)
  );

  // CELL KINDS
  // These jobs prove the router without forks: every head is of kind 0, and the router has no
  // beamformer output (HAS_BF 0).
  for (genvar d = 0; d < NPORT; d++) begin : gen_kind
    wire [LNK_W-1:0] f = in_flit_link[d*LNK_W+:LNK_W];
    wire [LA_W-1:0] l = in_la_link[d*LA_W+:LA_W];

    always @(*) begin
      heads_of_kind_0 : assume (!(f[`EUF_LF_VALID] && !f[`EUF_LF_VN] && f[`EUF_LF_HEAD])
          || f[CTRL_W+`EUF_HF_KIND_LSB+:`EUF_KIND_W] == `EUF_KIND_NORMAL);
      lookaheads_of_kind_0 : assume (l[`EUF_LA_KIND_LSB+:`EUF_KIND_W] == `EUF_KIND_NORMAL);
    end
  end

  // CHECKS LIVE
  // Checks start at the first reset edge, which clears the router and the contract monitors.
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_reg) reset_seen_reg <= 1'b1;
  end

  wire live = reset_seen_reg;

  // Helper for the induction: no step starts from before the first reset.
  always @(posedge clk) begin
    if (!reset_seen_reg) begin
      boot_in_reset : assert (!rst_n_reg);
    end
  end

  // BUFFER CLOCK
  // Every buffer write, read and reset falls in a cycle whose gate enable is high, so the
  // gated clock would reach the buffers in each cycle in which they change.
  for (genvar p = 0; p < NPORT; p++) begin : gen_gate
    wire [CR_W-1:0] wr = u_rtr.gen_in[p].u_in.wr;
    wire [CR_W-1:0] deq = u_rtr.gen_in[p].u_in.deq;

    always @(posedge clk) begin
      if (live && (wr != '0 || deq != '0 || !rst_n_reg)) begin
        gate_transparent : assert (u_rtr.gen_in[p].u_in.buf_en);
      end
    end
  end

  // LINK CONTRACTS
  // Inputs take their sender side as assumptions and prove the receiver side, outputs the
  // other way round. The local input comes from the injector and the local output goes to the
  // tile sinks.
  wire [NPORT*CR_W*3-1:0] in_owed;
  wire [NPORT*CR_W*3-1:0] out_owed;
  wire [NPORT*2-1:0] in_open;
  wire [NPORT*8-1:0] in_pkt_dest;
  wire [NPORT*2-1:0] out_open;
  wire [NPORT*8-1:0] out_pkt_dest;

  for (genvar d = 0; d < NPORT; d++) begin : gen_port
    localparam int BX = (d == 1) ? X + 1 : ((d == 3) ? X - 1 : X);
    localparam int BY = (d == 2) ? Y + 1 : ((d == 0) ? Y - 1 : Y);
    localparam bit EXISTS = (BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y);
    wire [LA_W-1:0] o_la = out_la[d*LA_W+:LA_W];
    wire [CTRL_W-1:0] o_ctrl = out_flit[d*LNK_W+:CTRL_W];

    if (EXISTS) begin : gen_link
      euf_fml_link_contract #(
          .SEND_ASSERT(1'b0),
          .RECV_ASSERT(1'b1),
          .RX(X),
          .RY(Y)
      ) u_in_contract (
          .clk(clk),
          .rst_n(rst_n_reg),
          .live(live),
          .la(in_la_link[d*LA_W+:LA_W]),
          .flit(in_flit_link[d*LNK_W+:CTRL_W]),
          .flit_dest(in_flit_link[d*LNK_W+CTRL_W+:4]),
          .credit(in_credit[d*CR_W+:CR_W]),
          .owed(in_owed[d*CR_W*3+:CR_W*3]),
          .open(in_open[d*2+:2]),
          .pkt_dest(in_pkt_dest[d*8+:8])
      );

      euf_fml_link_contract #(
          .SEND_ASSERT(1'b1),
          .RECV_ASSERT(1'b0),
          .RX((d == PORT_L) ? -1 : BX),
          .RY((d == PORT_L) ? -1 : BY)
      ) u_out_contract (
          .clk(clk),
          .rst_n(rst_n_reg),
          .live(live),
          .la(o_la),
          .flit(o_ctrl),
          .flit_dest(out_flit[d*LNK_W+CTRL_W+:4]),
          .credit(out_credit_link[d*CR_W+:CR_W]),
          .owed(out_owed[d*CR_W*3+:CR_W*3]),
          .open(out_open[d*2+:2]),
          .pkt_dest(out_pkt_dest[d*8+:8])
      );

      // Output credit counters and input occupancy against the link monitors
      for (genvar k = 0; k < CR_W; k++) begin : gen_vc
        localparam int DEPTH = (k < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
        wire [CNT_W-1:0] count = u_rtr.out_credit_count[(d*CR_W+k)*CNT_W+:CNT_W];
        wire [OCC_W-1:0] occupancy = u_rtr.in_occupancy[(d*CR_W+k)*OCC_W+:OCC_W];
        wire [2:0] owed_out = out_owed[(d*CR_W+k)*3+:3];
        wire [2:0] owed_in = in_owed[(d*CR_W+k)*3+:3];
        wire la_on = o_la[`EUF_LA_VALID] && {o_la[`EUF_LA_VN], o_la[`EUF_LA_VC]} == 2'(k);
        wire flit_on = o_ctrl[`EUF_LF_VALID] && {o_ctrl[`EUF_LF_VN], o_ctrl[`EUF_LF_VC]} == 2'(k);

        always @(posedge clk) begin
          if (live) begin
            sender_count : assert (5'(count) + 5'(owed_out) + 5'(la_on) + 5'(flit_on) == 5'(DEPTH));
            receiver_occupancy : assert (5'(occupancy) + 5'(in_credit[d*CR_W+k]) == 5'(owed_in));
          end
        end
      end
    end else begin : gen_edge
      assign in_owed[d*CR_W*3+:CR_W*3] = '0;
      assign out_owed[d*CR_W*3+:CR_W*3] = '0;
      assign in_open[d*2+:2] = '0;
      assign in_pkt_dest[d*8+:8] = '0;
      assign out_open[d*2+:2] = '0;
      assign out_pkt_dest[d*8+:8] = '0;

      // Nothing leaves towards the mesh edge, where it would be lost.
      always @(posedge clk) begin
        if (live) begin
          edge_silent : assert (!o_la[`EUF_LA_VALID] && !o_ctrl[`EUF_LF_VALID]);
        end
      end
    end
  end

  // FLIT CONSERVATION
  // Each output register remembers the input its flit crossed from. Per input and VN, the
  // flits of that input in the router (in its buffers, in its buffer read register, or in an
  // output register after crossing from it) are none after a reset edge and change in every
  // cycle by the flits that arrived at the input less its flits on the output links. By
  // induction over the cycles from reset, they are always the flits that arrived less the
  // flits that left. Every flit on an output link has exactly one source input, so the sums
  // over the inputs give the count of the whole router.
  logic reset_last_reg;

  wire [NPORT*NPORT-1:0] source_all;  // output o, input p at o * NPORT + p

  always @(posedge clk) reset_last_reg <= !rst_n_reg;

  for (genvar o = 0; o < NPORT; o++) begin : gen_source
    logic [NPORT-1:0] source_reg;
    wire st_valid = u_rtr.gen_out[o].u_out.st_valid;
    wire [NPORT-1:0] select = u_rtr.gen_out[o].u_out.xbar_reg | u_rtr.gen_out[o].u_out.bypass_reg;
    wire out_valid = out_flit[o*LNK_W+`EUF_LF_VALID];

    always @(posedge clk) begin
      if (!rst_n_reg) source_reg <= '0;
      else source_reg <= st_valid ? select : '0;
    end

    assign source_all[o*NPORT+:NPORT] = source_reg;

    always @(posedge clk) begin
      if (live) begin
        flits_out_sourced : assert (out_valid == (source_reg != '0)
            && (source_reg & (source_reg - 1'b1)) == '0);
      end
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : gen_ledger
    wire [CTRL_W-1:0] in_ctrl = in_flit_link[p*LNK_W+:CTRL_W];
    wire br_valid = u_rtr.gen_in[p].u_in.br_valid_reg;
    wire br_vn = u_rtr.gen_in[p].u_in.br_vn_reg;

    for (genvar n = 0; n < 2; n++) begin : gen_vn
      logic [4:0] left;
      logic [4:0] held;
      logic [4:0] expected_reg;
      wire arrived = in_ctrl[`EUF_LF_VALID] && in_ctrl[`EUF_LF_VN] == n[0];

      always_comb begin
        left = '0;
        for (int o = 0; o < NPORT; o++) begin
          left += 5'(out_flit[o*LNK_W+`EUF_LF_VALID] && out_flit[o*LNK_W+`EUF_LF_VN] == n[0]
              && source_all[o*NPORT+p]);
        end
        held = left + 5'(br_valid && br_vn == n[0])
            + 5'(u_rtr.in_occupancy[(p*CR_W+2*n)*OCC_W+:OCC_W])
            + 5'(u_rtr.in_occupancy[(p*CR_W+2*n+1)*OCC_W+:OCC_W]);
      end

      always @(posedge clk) expected_reg <= held + 5'(arrived) - left;

      always @(posedge clk) begin
        if (live) begin
          if (reset_last_reg) begin
            flits_none_after_reset : assert (held == '0);
          end else begin
            flits_conserved : assert (held == expected_reg);
          end
        end
      end
    end
  end

`include "euf_fml_rtr_helpers.svh"
`ifdef EUF_FML_RTR_SA
`include "euf_fml_rtr_sa.svh"
`endif

endmodule
