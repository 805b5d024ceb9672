// Proof harness of the router of BF_TILE of the 2x2 array with forking cells, between link contracts.
`include "euf_defs.vh"
module euf_fml_rtr_fork #(
    parameter int X = 1,
    parameter int Y = 0
) (
    input logic                                      clk,
    input logic                                      rst_n_free,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+64)-1:0] in_flit_free,
    input logic [          `EUF_NPORT*`EUF_LA_W-1:0] in_la_free,
    input logic [          `EUF_NPORT*`EUF_CR_W-1:0] out_credit_free,
    input logic [                     `EUF_CR_W-1:0] bf_credit_free
);

  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int FLIT_W = 64;  // narrowest flit of the specification
  localparam int NPORT = `EUF_NPORT;
  localparam int NOUT = `EUF_NPORT_BF;
  localparam int CR_W = `EUF_CR_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CTRL_W = `EUF_LF_CTRL_W;
  localparam int LNK_W = CTRL_W + FLIT_W;
  localparam int KIND_W = `EUF_KIND_W;
  localparam int CNT_W = 3;
  localparam int OCC_W = 4;
  localparam int PORT_L = 4;

  // PORTS
  // The free inputs stand for the neighbours' output registers and the beamformer ejector's
  // credits. Edge ports are tied off as in the array.
  localparam bit [NPORT-1:0] PORTS_PRESENT = {1'b1, X > 0, Y < MESH_Y - 1, X < MESH_X - 1, Y > 0};
  logic rst_n_reg = 1'b0;
  wire [NPORT*LNK_W-1:0] in_flit_link;
  wire [NPORT*LA_W-1:0] in_la_link;
  wire [NPORT*CR_W-1:0] out_credit_link;
  wire [CR_W-1:0] bf_credit_link = {2'b00, bf_credit_free[1:0]};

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
  wire [LNK_W-1:0] out_bf_flit;
  wire [LA_W-1:0] out_bf_la;
  wire [2:0] stat_hops;
  wire [2:0] stat_bypass;
  wire [NPORT-1:0] obs_fork;

  euf_rtr #(
      .FLIT_W(FLIT_W),
      .X(X),
      .Y(Y),
      .HAS_BF(1),
      .BF_X(X),
      .BF_Y(Y)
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
      .out_bf_credit(bf_credit_link),
      .stat_hops(stat_hops),
      .stat_bypass(stat_bypass),
      .obs_fork(obs_fork)
  );

  // CHECKS LIVE
  // Checks start at the first reset edge, which clears the router and the contract monitors.
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_reg) reset_seen_reg <= 1'b1;
  end

  wire live = reset_seen_reg;

  // CELL KINDS
  // A head is of kind 0, 1 or 2, a beamformer-only head has BF_TILE as its destination, and
  // each lookahead carries the kind of its packet, zero for VN1.
  logic [NPORT*LA_W-1:0] in_la_last_reg;
  logic [KIND_W-1:0] la_kind_open_reg[NPORT][2];

  always @(posedge clk) begin
    in_la_last_reg <= in_la_link;
    for (int d = 0; d < NPORT; d++) begin
      if (in_la_link[d*LA_W+`EUF_LA_VALID] && !in_la_link[d*LA_W+`EUF_LA_VN]
          && in_la_link[d*LA_W+`EUF_LA_HEAD]) begin
        la_kind_open_reg[d][in_la_link[d*LA_W+`EUF_LA_VC]] <=
            in_la_link[d*LA_W+`EUF_LA_KIND_LSB+:KIND_W];
      end
    end
  end

  for (genvar d = 0; d < NPORT; d++) begin : gen_kind
    wire [LNK_W-1:0] f = in_flit_link[d*LNK_W+:LNK_W];
    wire [LA_W-1:0] l = in_la_link[d*LA_W+:LA_W];
    wire [LA_W-1:0] l_last = in_la_last_reg[d*LA_W+:LA_W];
    wire [KIND_W-1:0] kind = f[CTRL_W+`EUF_HF_KIND_LSB+:KIND_W];
    wire vn0_head = f[`EUF_LF_VALID] && !f[`EUF_LF_VN] && f[`EUF_LF_HEAD];

    always @(*) begin
      if (live) begin
        head_kind_sent : assume (!vn0_head || kind != 2'd3);
        bf_head_to_bf : assume (!vn0_head || kind != `EUF_KIND_BF
            || f[CTRL_W+:4] == {2'(Y), 2'(X)});
        head_kind_of_la : assume (!vn0_head || kind == l_last[`EUF_LA_KIND_LSB+:KIND_W]);
        vn1_la_kind : assume (!l[`EUF_LA_VN] || l[`EUF_LA_KIND_LSB+:KIND_W] == '0);
        payload_la_kind : assume (!l[`EUF_LA_VALID] || l[`EUF_LA_VN] || l[`EUF_LA_HEAD]
            || l[`EUF_LA_KIND_LSB+:KIND_W] == la_kind_open_reg[d][l[`EUF_LA_VC]]);
      end
    end
  end

  // LINK CONTRACTS
  // Inputs take their sender side as assumptions and prove the receiver side, outputs the
  // other way round. The beamformer output carries VN0 only, to a tile sink.
  wire [NOUT*CR_W*3-1:0] out_owed;
  wire [NPORT*CR_W*3-1:0] in_owed;
  wire [NPORT*2-1:0] in_open;
  wire [NPORT*8-1:0] in_pkt_dest;
  wire [NOUT*2-1:0] out_open;
  wire [NOUT*8-1:0] out_pkt_dest;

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
          .RY(Y),
          .AT_BF(1'b1)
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

  euf_fml_link_contract #(
      .SEND_ASSERT(1'b1),
      .RECV_ASSERT(1'b0),
      .RX(-1),
      .RY(-1),
      .VCS(4'b0011)
  ) u_bf_contract (
      .clk(clk),
      .rst_n(rst_n_reg),
      .live(live),
      .la(out_bf_la),
      .flit(out_bf_flit[CTRL_W-1:0]),
      .flit_dest(out_bf_flit[CTRL_W+:4]),
      .credit(bf_credit_link),
      .owed(out_owed[NPORT*CR_W*3+:CR_W*3]),
      .open(out_open[NPORT*2+:2]),
      .pkt_dest(out_pkt_dest[NPORT*8+:8])
  );

  // FLIT DEPARTURES WITH FORKS
  // Each output register remembers the input its flit crossed from. Per input and VN, the
  // departures that input owes (the flits each branch of its buffers has still to read, one
  // per output that granted its buffer read register, and its flits in output registers) are
  // none after a reset edge and change in every cycle by what its arrivals owe less its flits
  // on the output links. An arriving flit owes one departure, and two if its cell forks, which
  // at BF_TILE every cell of kind 1 does, so the flits out equal the flits in plus one cell
  // per fork.
  logic reset_last_reg;
  wire [NOUT*LNK_W-1:0] out_flit_all = {out_bf_flit, out_flit};
  wire [NOUT*NPORT-1:0] source_all;  // output o, input p at o * NPORT + p

  always @(posedge clk) reset_last_reg <= !rst_n_reg;

  for (genvar o = 0; o < NOUT; o++) begin : gen_source
    logic [NPORT-1:0] source_reg;
    wire st_valid = u_rtr.gen_out[o].u_out.st_valid;
    wire [NPORT-1:0] select = u_rtr.gen_out[o].u_out.xbar_reg | u_rtr.gen_out[o].u_out.bypass_reg;
    wire out_valid = out_flit_all[o*LNK_W+`EUF_LF_VALID];

    always @(posedge clk) begin
      if (!rst_n_reg) source_reg <= '0;
      else source_reg <= st_valid ? select : '0;
    end

    assign source_all[o*NPORT+:NPORT] = source_reg;

    always @(posedge clk) begin
      if (live) begin
        fork_flits_out_sourced : assert (out_valid == (source_reg != '0)
            && (source_reg & (source_reg - 1'b1)) == '0);
      end
    end
  end

  for (genvar p = 0; p < NPORT; p++) begin : gen_ledger
    wire [LNK_W-1:0] f = in_flit_link[p*LNK_W+:LNK_W];
    wire br_valid = u_rtr.gen_in[p].u_in.br_valid_reg;
    wire br_vn = u_rtr.gen_in[p].u_in.br_vn_reg;
    wire [NOUT-1:0] xbar_col;
    logic [1:0] open_fork_reg;
    wire arrive_fork = f[`EUF_LF_HEAD] ? f[CTRL_W+`EUF_HF_KIND_LSB+:KIND_W] == `EUF_KIND_COPY
        : open_fork_reg[f[`EUF_LF_VC]];

    for (genvar o = 0; o < NOUT; o++) begin : gen_col
      assign xbar_col[o] = u_rtr.gen_out[o].u_out.xbar_reg[p];
    end

    always @(posedge clk) begin
      if (!rst_n_reg) begin
        open_fork_reg <= '0;
      end else if (f[`EUF_LF_VALID] && !f[`EUF_LF_VN] && f[`EUF_LF_HEAD]) begin
        open_fork_reg[f[`EUF_LF_VC]] <= f[CTRL_W+`EUF_HF_KIND_LSB+:KIND_W] == `EUF_KIND_COPY;
      end
    end

    for (genvar n = 0; n < 2; n++) begin : gen_vn
      logic [5:0] left;
      logic [5:0] owed;
      logic [5:0] expected_reg;
      wire arrived = f[`EUF_LF_VALID] && f[`EUF_LF_VN] == n[0];
      wire [1:0] arrive_owed = !arrived ? 2'd0 : (n == 0 && arrive_fork) ? 2'd2 : 2'd1;

      always_comb begin
        left = '0;
        for (int o = 0; o < NOUT; o++) begin
          left += 6'(out_flit_all[o*LNK_W+`EUF_LF_VALID]
              && out_flit_all[o*LNK_W+`EUF_LF_VN] == n[0] && source_all[o*NPORT+p]);
        end
        if (n == 0) begin
          owed = left + ((br_valid && !br_vn) ? 6'($countones(xbar_col)) : 6'd0)
              + 6'(u_rtr.gen_in[p].u_in.gen_vn0[0].pend0_reg)
              + 6'(u_rtr.gen_in[p].u_in.gen_vn0[0].pend1_reg)
              + 6'(u_rtr.gen_in[p].u_in.gen_vn0[1].pend0_reg)
              + 6'(u_rtr.gen_in[p].u_in.gen_vn0[1].pend1_reg);
        end else begin
          owed = left + 6'(br_valid && br_vn)
              + 6'(u_rtr.in_occupancy[(p*CR_W+2)*OCC_W+:OCC_W])
              + 6'(u_rtr.in_occupancy[(p*CR_W+3)*OCC_W+:OCC_W]);
        end
      end

      always @(posedge clk) expected_reg <= owed + 6'(arrive_owed) - left;

      always @(posedge clk) begin
        if (live) begin
          if (reset_last_reg) begin
            fork_flits_none_after_reset : assert (owed == '0);
          end else begin
            fork_flits_conserved : assert (owed == expected_reg);
          end
        end
      end
    end

    // A VN0 VC holds a place until the later branch has read it.
    for (genvar c = 0; c < 2; c++) begin : gen_vc
      wire [3:0] pend0 = u_rtr.gen_in[p].u_in.gen_vn0[c].pend0_reg;
      wire [3:0] pend1 = u_rtr.gen_in[p].u_in.gen_vn0[c].pend1_reg;
      wire [3:0] count = u_rtr.in_occupancy[(p*CR_W+c)*OCC_W+:OCC_W];

      always @(posedge clk) begin
        if (live) begin
          fork_place_held : assert (count == ((pend0 > pend1) ? pend0 : pend1));
        end
      end
    end
  end

  // REACH
  // Cover points for the cover run: a fork whose branch toward BF_TILE sends its tail, and a
  // forked tail on the local output in the same run.
  logic fork_seen_reg;
  logic bf_tail_seen_reg;
  wire bf_tail = out_bf_flit[`EUF_LF_VALID] && out_bf_flit[`EUF_LF_TAIL];
  wire local_tail = out_flit[PORT_L*LNK_W+`EUF_LF_VALID] && !out_flit[PORT_L*LNK_W+`EUF_LF_VN]
      && out_flit[PORT_L*LNK_W+`EUF_LF_TAIL];

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fork_seen_reg <= 1'b0;
      bf_tail_seen_reg <= 1'b0;
    end else begin
      fork_seen_reg <= fork_seen_reg || obs_fork != '0;
      bf_tail_seen_reg <= bf_tail_seen_reg || (fork_seen_reg && bf_tail);
    end
  end

  always @(*) begin
    if (live && rst_n_reg) begin
      c_fork_bf_tail : cover (fork_seen_reg && bf_tail);
      c_fork_both_tails : cover (bf_tail_seen_reg && local_tail);
    end
  end

endmodule
