// CREDITS AND FLITS ON EVERY LINK
// Router links, the injector into its local router input, and the local output into the tile
// sinks (ejector for VN0, target for VN1 requests, the control block or the tile's own return
// for VN1 responses). Included in euf_formal_top.

localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;
localparam int LA_W = `EUF_LA_W;
localparam int CR_W = `EUF_CR_W;
localparam int CNT_W = 3;
localparam int OCC_W = 4;
localparam int PORT_L = 4;

wire link_clear = !tile_rst_n;

for (genvar t = 0; t < P; t++) begin : gen_tile_links
  localparam int TX = t % MESH_X;
  localparam int TY = t / MESH_X;

  // MESH LINKS OUT OF THIS TILE
  for (genvar d = 0; d < 4; d++) begin : gen_dir
    localparam int BX = (d == 1) ? TX + 1 : ((d == 3) ? TX - 1 : TX);
    localparam int BY = (d == 2) ? TY + 1 : ((d == 0) ? TY - 1 : TY);
    localparam int B = BY * MESH_X + BX;
    localparam int OPP = (d + 2) % 4;
    if (BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y) begin : gen_link
      wire [LA_W-1:0] la = u_dut.gen_tile[t].u_tile.u_rtr.out_la[d*LA_W+:LA_W];
      wire [`EUF_LF_CTRL_W-1:0] flit = u_dut.gen_tile[t].u_tile.u_rtr.out_flit[d*LNK_W+:`EUF_LF_CTRL_W];

      euf_formal_link #(
          .SEND_W(CNT_W),
          .RECV_W(OCC_W)
      ) u_link (
          .clk(clk),
          .live(live),
          .clear(link_clear),
          .sender_credits(u_dut.gen_tile[t].u_tile.u_rtr.out_credit_count[d*CR_W*CNT_W+:CR_W*CNT_W]),
          .take(u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.take_all),
          .la(la),
          .flit(flit),
          .credit(u_dut.gen_tile[B].u_tile.u_rtr.in_credit[OPP*CR_W+:CR_W]),
          .receiver_occupancy(u_dut.gen_tile[B].u_tile.u_rtr.in_occupancy[OPP*CR_W*OCC_W+:CR_W*OCC_W])
      );
    end
  end

  // INJECTOR INTO THE LOCAL INPUT
  // The injector is clock gated, so a take counts only at an edge that reaches it.
  wire [CR_W*CNT_W-1:0] inj_credits;
  wire inj_clock_on = u_dut.gen_tile[t].u_tile.u_pwr.u_cg_inj.en_latch;

  for (genvar c = 0; c < CR_W; c++) begin : gen_inj_count
    assign inj_credits[c*CNT_W+:CNT_W] = CNT_W'(u_dut.gen_tile[t].u_tile.u_inj.gen_credit[c].u_credit.count_reg);
  end

  euf_formal_link #(
      .SEND_W(CNT_W),
      .RECV_W(OCC_W)
  ) u_inject (
      .clk(clk),
      .live(live),
      .clear(link_clear),
      .sender_credits(inj_credits),
      .take(u_dut.gen_tile[t].u_tile.u_inj.credit_take & {CR_W{inj_clock_on}}),
      .la(u_dut.gen_tile[t].u_tile.u_inj.la_reg),
      .flit(u_dut.gen_tile[t].u_tile.u_inj.out_ctrl_reg),
      .credit(u_dut.gen_tile[t].u_tile.u_rtr.in_credit[PORT_L*CR_W+:CR_W]),
      .receiver_occupancy(u_dut.gen_tile[t].u_tile.u_rtr.in_occupancy[PORT_L*CR_W*OCC_W+:CR_W*OCC_W])
  );

  // LOCAL OUTPUT INTO THE SINKS
  // Outside tile 0 a VN1 response is taken and its credit returned in the cycle it arrives,
  // so the flit on the link stands for that credit and the credit wire is not added again.
  wire [CR_W-1:0] sink_credit;
  wire [CR_W*OCC_W-1:0] sink_occupancy;

  assign sink_credit[1:0] = u_dut.gen_tile[t].u_tile.u_ejc.ej_credit_reg;
  assign sink_credit[2] = u_dut.gen_tile[t].u_tile.u_tgt.credit_reg;
  if (t == 0) begin : gen_csr_sink
    assign sink_credit[3] = u_dut.u_csr.rsp_credit_reg;
  end else begin : gen_own_sink
    assign sink_credit[3] = 1'b0;
  end
  assign sink_occupancy[0+:2*OCC_W] = '0;
  assign sink_occupancy[2*OCC_W+:OCC_W] = OCC_W'(u_dut.gen_tile[t].u_tile.u_tgt.u_req_buf.count_reg);
  assign sink_occupancy[3*OCC_W+:OCC_W] = '0;

  euf_formal_link #(
      .SEND_W(CNT_W),
      .RECV_W(OCC_W)
  ) u_eject (
      .clk(clk),
      .live(live),
      .clear(link_clear),
      .sender_credits(u_dut.gen_tile[t].u_tile.u_rtr.out_credit_count[PORT_L*CR_W*CNT_W+:CR_W*CNT_W]),
      .take(u_dut.gen_tile[t].u_tile.u_rtr.gen_out[PORT_L].u_out.take_all),
      .la(u_dut.gen_tile[t].u_tile.u_rtr.out_la[PORT_L*LA_W+:LA_W]),
      .flit(u_dut.gen_tile[t].u_tile.u_rtr.out_flit[PORT_L*LNK_W+:`EUF_LF_CTRL_W]),
      .credit(sink_credit),
      .receiver_occupancy(sink_occupancy)
  );
end

// INJECTOR CELL IN PROGRESS
// Helper for the induction: a cell that has started holds enough credits for its remaining
// payload flits, because it starts only with all six home.
for (genvar t = 0; t < P; t++) begin : gen_inj_cell
  wire cell_act = u_dut.gen_tile[t].u_tile.u_inj.cell_act_reg;
  wire [2:0] cell_flit = u_dut.gen_tile[t].u_tile.u_inj.cell_flit_reg;
  wire cell_vc = u_dut.gen_tile[t].u_tile.u_inj.cell_vc_reg;
  wire [2:0] cell_credits = cell_vc ? u_dut.gen_tile[t].u_tile.u_inj.gen_credit[1].u_credit.count_reg
      : u_dut.gen_tile[t].u_tile.u_inj.gen_credit[0].u_credit.count_reg;

  always @(posedge clk) begin
    if (live && cell_act) begin
      cell_flit_range : assert (cell_flit >= 3'd1 && cell_flit <= 3'd4);
      cell_credits_held : assert (cell_credits >= 3'd5 - cell_flit);
    end
  end
end

// ROUTER INPUT PICKS
// Helper for the induction: SA-I never picks an empty VC, so every dequeue, and the credit it
// returns, has a flit behind it.
for (genvar t = 0; t < P; t++) begin : gen_input_pick
  for (genvar p = 0; p < `EUF_NPORT; p++) begin : gen_port
    wire sel_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_valid_reg;
    wire [1:0] sel_vcid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_vcid_reg;
    wire [CR_W*OCC_W-1:0] occupancy = u_dut.gen_tile[t].u_tile.u_rtr.in_occupancy[p*CR_W*OCC_W+:CR_W*OCC_W];

    always @(posedge clk) begin
      if (live && sel_valid) begin
        pick_not_empty : assert (occupancy[sel_vcid*OCC_W+:OCC_W] != '0);
      end
    end
  end
end
