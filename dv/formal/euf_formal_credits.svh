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

// EDGE INPUTS
// Helper for the induction: nothing arrives at a router input on the mesh edge, so it stays
// empty and idle.
for (genvar t = 0; t < P; t++) begin : gen_edge_input
  localparam int TX = t % MESH_X;
  localparam int TY = t / MESH_X;

  for (genvar d = 0; d < 4; d++) begin : gen_dir
    localparam int BX = (d == 1) ? TX + 1 : ((d == 3) ? TX - 1 : TX);
    localparam int BY = (d == 2) ? TY + 1 : ((d == 0) ? TY - 1 : TY);
    if (!(BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y)) begin : gen_edge
      wire [CR_W*OCC_W-1:0] occupancy = u_dut.gen_tile[t].u_tile.u_rtr.in_occupancy[d*CR_W*OCC_W+:CR_W*OCC_W];
      wire sel_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[d].u_in.sel_valid_reg;
      wire br_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[d].u_in.br_valid_reg;
      wire bypass = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[d].u_in.bypass_reg;
      wire [CR_W-1:0] credit = u_dut.gen_tile[t].u_tile.u_rtr.in_credit[d*CR_W+:CR_W];
      wire [1:0] alloc = {u_dut.gen_tile[t].u_tile.u_rtr.gen_in[d].u_in.gen_vn0[1].alloc_reg,
                          u_dut.gen_tile[t].u_tile.u_rtr.gen_in[d].u_in.gen_vn0[0].alloc_reg};

      always @(posedge clk) begin
        if (live) begin
          edge_input_idle : assert (occupancy == '0 && !sel_valid && !br_valid && !bypass
              && credit == '0 && alloc == '0);
        end
      end
    end
  end
end

// ROUTER SWITCH PIPELINE
// Helpers for the induction: each output crossbar select has one source, with the input's
// buffer read register or bypass flag behind it, and the lookahead on the link goes with it.
// An input requests one output at most, and only with a selection.
for (genvar t = 0; t < P; t++) begin : gen_switch
  wire [`EUF_NPORT*`EUF_NPORT-1:0] xbar;  // output o, input p at o * NPORT + p
  wire [`EUF_NPORT*`EUF_NPORT-1:0] bypass;

  for (genvar o = 0; o < `EUF_NPORT; o++) begin : gen_out
    wire [`EUF_NPORT-1:0] xbar_sel = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.xbar_reg;
    wire [`EUF_NPORT-1:0] bypass_sel = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.bypass_reg;
    wire la_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_valid_reg;

    assign xbar[o*`EUF_NPORT+:`EUF_NPORT] = xbar_sel;
    assign bypass[o*`EUF_NPORT+:`EUF_NPORT] = bypass_sel;

    always @(posedge clk) begin
      if (live) begin
        switch_one_source : assert ((xbar_sel & (xbar_sel - 1'b1)) == '0
            && (bypass_sel & (bypass_sel - 1'b1)) == '0 && !(|xbar_sel && |bypass_sel));
        switch_la_valid : assert (la_valid == (|xbar_sel || |bypass_sel));
      end
    end
  end

  for (genvar p = 0; p < `EUF_NPORT; p++) begin : gen_in
    wire [`EUF_NPORT-1:0] xbar_col;
    wire [`EUF_NPORT-1:0] bypass_col;
    wire br_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.br_valid_reg;
    wire bypass_in = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.bypass_reg;
    wire sel_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_valid_reg;
    wire [`EUF_NPORT-1:0] sel_req = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_req_reg;

    for (genvar o = 0; o < `EUF_NPORT; o++) begin : gen_col
      assign xbar_col[o] = xbar[o*`EUF_NPORT+p];
      assign bypass_col[o] = bypass[o*`EUF_NPORT+p];
    end

    always @(posedge clk) begin
      if (live) begin
        switch_read_granted : assert (br_valid == |xbar_col
            && (xbar_col & (xbar_col - 1'b1)) == '0);
        switch_bypass_granted : assert (bypass_in == |bypass_col
            && (bypass_col & (bypass_col - 1'b1)) == '0);
        request_one_output : assert ((sel_req & (sel_req - 1'b1)) == '0
            && (sel_req == '0 || sel_valid));
      end
    end
  end
end

// REQUESTS AGAINST OUTPUT CREDITS
// Helpers for the induction: a selected flit that keeps its downstream VC requests an output
// whose counter for that VC holds a credit. A head that needs VC allocation requests an output
// with a free VC, unless a lookahead head took one in the last cycle, which holds the request.
for (genvar t = 0; t < P; t++) begin : gen_request_credit
  for (genvar p = 0; p < `EUF_NPORT; p++) begin : gen_in
    wire sel_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_valid_reg;
    wire [1:0] sel_vcid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_vcid_reg;
    wire [`EUF_NPORT-1:0] sel_req = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_req_reg;
    wire need_va = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_need_va_reg;
    wire ovc = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sa_ovc;

    for (genvar o = 0; o < `EUF_NPORT; o++) begin : gen_out
      wire [CR_W*CNT_W-1:0] count = u_dut.gen_tile[t].u_tile.u_rtr.out_credit_count[o*CR_W*CNT_W+:CR_W*CNT_W];
      wire [1:0] alloc = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.alloc_reg;
      wire la_took = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_took_vc_reg;
      wire [1:0] full = {count[1*CNT_W+:CNT_W] == CNT_W'(`EUF_VN0_DEPTH),
                         count[0*CNT_W+:CNT_W] == CNT_W'(`EUF_VN0_DEPTH)};
      wire [1:0] out_vcid = {sel_vcid[1], ovc};

      always @(posedge clk) begin
        if (live && sel_valid && sel_req[o]) begin
          if (!need_va) begin
            request_has_credit : assert (count[out_vcid*CNT_W+:CNT_W] != '0);
          end else if (!la_took) begin
            request_has_free_vc : assert (!sel_vcid[1] && |(full & ~alloc));
          end
        end
      end
    end
  end
end

// ROUTES
// Helpers for the induction: a VN0 VC holds the route of its head, at this router and at the
// next, and a VN0 lookahead on a mesh link carries the route of its destination at the
// receiving router. Both functions follow the XY route of the router input. They are
// automatic for the reason given for the router's own.
function automatic logic [2:0] route_at(input int cur_x, input int cur_y, input logic [3:0] dest);
  int dest_x = int'(dest[1:0]);
  int dest_y = int'(dest[3:2]);
  if (dest_x > cur_x) return `EUF_PORT_E;
  if (dest_x < cur_x) return `EUF_PORT_WEST;
  if (dest_y > cur_y) return `EUF_PORT_S;
  if (dest_y < cur_y) return `EUF_PORT_N;
  return `EUF_PORT_L;
endfunction

function automatic logic [2:0] route_next(input int cur_x, input int cur_y, input logic [2:0] port,
                                          input logic [3:0] dest);
  case (port)
    `EUF_PORT_N: return route_at(cur_x, (cur_y > 0) ? cur_y - 1 : 0, dest);
    `EUF_PORT_E: return route_at(cur_x + 1, cur_y, dest);
    `EUF_PORT_S: return route_at(cur_x, cur_y + 1, dest);
    `EUF_PORT_WEST: return route_at((cur_x > 0) ? cur_x - 1 : 0, cur_y, dest);
    default: return `EUF_PORT_L;
  endcase
endfunction

for (genvar t = 0; t < P; t++) begin : gen_route
  localparam int TX = t % MESH_X;
  localparam int TY = t / MESH_X;

  for (genvar p = 0; p < `EUF_NPORT; p++) begin : gen_in
    wire sel_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_valid_reg;
    wire [1:0] sel_vcid = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_vcid_reg;
    wire [`EUF_NPORT-1:0] sel_req = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.sel_req_reg;
    wire [2*3-1:0] port;

    for (genvar c = 0; c < 2; c++) begin : gen_vc
      wire [2:0] vc_port = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].port_reg;
      wire [2:0] vc_la_port = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].la_port_reg;
      wire [3:0] vc_dest = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].dest_reg;

      assign port[c*3+:3] = vc_port;

      always @(posedge clk) begin
        if (live) begin
          vc_route_of_dest : assert ((vc_port == `EUF_PORT_L && vc_la_port == `EUF_PORT_L
              && vc_dest == '0) || (vc_port == route_at(TX, TY, vc_dest)
              && vc_la_port == route_next(TX, TY, vc_port, vc_dest)));
        end
      end
    end

    wire [`EUF_NPORT-1:0] sel_port_onehot = `EUF_NPORT'(1) << port[sel_vcid[0]*3+:3];

    always @(posedge clk) begin
      if (live && sel_valid && !sel_vcid[1] && sel_req != '0) begin
        request_on_route : assert (sel_req == sel_port_onehot);
      end
    end
  end

  for (genvar d = 0; d < 4; d++) begin : gen_dir
    localparam int BX = (d == 1) ? TX + 1 : ((d == 3) ? TX - 1 : TX);
    localparam int BY = (d == 2) ? TY + 1 : ((d == 0) ? TY - 1 : TY);
    if (BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y) begin : gen_link
      wire la_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.la_valid_reg;
      wire la_vn = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.la_vn_reg;
      wire [2:0] la_port = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.la_port_reg;
      wire [3:0] la_dest = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.la_dest_reg;

      always @(posedge clk) begin
        if (live && la_valid && !la_vn) begin
          la_route_of_dest : assert (la_port == route_at(BX, BY, la_dest));
        end
      end
    end
  end

  // A lookahead head took a VC in the last cycle, so its lookahead is on the link now.
  for (genvar o = 0; o < `EUF_NPORT; o++) begin : gen_out
    wire la_took = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_took_vc_reg;
    wire [`EUF_NPORT-1:0] bypass_sel = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.bypass_reg;
    wire la_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_valid_reg;
    wire la_vn = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_vn_reg;
    wire la_head = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_head_reg;

    always @(posedge clk) begin
      if (live && la_took) begin
        la_took_is_bypass_head : assert (bypass_sel != '0 && la_valid && !la_vn && la_head);
      end
    end
  end
end

// HELD VCS
// Helpers for the induction: an input VC whose packet holds a downstream VC knows its route,
// and that output port holds the VC too. In the cycle a head arrives over the bypass, the
// route is still the old one, so the output is the one whose bypass select points here. A
// payload lookahead of a held VC carries the destination of its head.
for (genvar t = 0; t < P; t++) begin : gen_held
  localparam int TX = t % MESH_X;
  localparam int TY = t / MESH_X;

  for (genvar p = 0; p < `EUF_NPORT; p++) begin : gen_in
    wire [`EUF_LF_CTRL_W-1:0] in_ctrl = u_dut.gen_tile[t].u_tile.u_rtr.in_flit[p*LNK_W+:`EUF_LF_CTRL_W];
    wire [3:0] in_dest = u_dut.gen_tile[t].u_tile.u_rtr.in_flit[p*LNK_W+`EUF_LF_DATA+:4];
    wire [LA_W-1:0] in_la = u_dut.gen_tile[t].u_tile.u_rtr.in_la[p*LA_W+:LA_W];
    wire bypass_in = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.bypass_reg;
    wire [`EUF_NPORT-1:0] bypass_col;
    wire [2*`EUF_NPORT-1:0] out_alloc;  // output o, VC v at v * NPORT + o
    wire [`EUF_NPORT-1:0] out_bypass_vc;

    for (genvar o = 0; o < `EUF_NPORT; o++) begin : gen_out
      assign bypass_col[o] = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.bypass_reg[p];
      assign out_alloc[o] = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.alloc_reg[0];
      assign out_alloc[`EUF_NPORT+o] = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.alloc_reg[1];
      assign out_bypass_vc[o] = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.bypass_vc_reg;
    end

    for (genvar c = 0; c < 2; c++) begin : gen_vc
      wire alloc = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg;
      wire ovc = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].ovc_reg;
      wire [2:0] vc_port = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].port_reg;
      wire [3:0] vc_dest = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].dest_reg;
      wire head_in = in_ctrl[`EUF_LF_VALID] && !in_ctrl[`EUF_LF_VN] && in_ctrl[`EUF_LF_VC] == c
          && in_ctrl[`EUF_LF_HEAD];
      wire head_bypass = bypass_in && head_in;
      wire [`EUF_NPORT-1:0] alloc_ovc = out_alloc[ovc*`EUF_NPORT+:`EUF_NPORT];
      wire [`EUF_NPORT-1:0] vc_port_onehot = `EUF_NPORT'(1) << vc_port;
      wire payload_la = in_la[`EUF_LA_VALID] && !in_la[`EUF_LA_VN] && in_la[`EUF_LA_VC] == c
          && !in_la[`EUF_LA_HEAD];
      wire [3:0] head_dest = head_in ? in_dest : vc_dest;

      always @(posedge clk) begin
        if (live && alloc) begin
          if (head_bypass) begin
            held_by_bypass : assert ((bypass_col & alloc_ovc & ~(out_bypass_vc ^ {`EUF_NPORT{ovc}}))
                != '0);
          end else begin
            held_route_known : assert (vc_port == route_at(TX, TY, vc_dest));
            held_at_output : assert ((vc_port_onehot & alloc_ovc) != '0);
          end
          if (payload_la) begin
            payload_la_dest : assert (in_la[`EUF_LA_DX_LSB+:4] == head_dest);
          end
        end
      end
    end
  end
end

// HEAD DESTINATIONS
// Helpers for the induction: the destination travels with the head. A VN0 head flit on a link
// carries the destination of its lookahead, a buffer read of a head the destination of its
// output's lookahead, and the head at the front of a VN0 VC the destination of that VC. The
// front of a nonempty VN0 VC is a head exactly when the VC holds no downstream VC. Across a
// mesh link, the VC that a held packet took downstream has the packet's destination once its
// head has left the output stage.
for (genvar t = 0; t < P; t++) begin : gen_head_dest
  localparam int TX = t % MESH_X;
  localparam int TY = t / MESH_X;

  // Flits on the links out of this tile
  for (genvar d = 0; d < 4; d++) begin : gen_dir
    localparam int BX = (d == 1) ? TX + 1 : ((d == 3) ? TX - 1 : TX);
    localparam int BY = (d == 2) ? TY + 1 : ((d == 0) ? TY - 1 : TY);
    if (BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y) begin : gen_link
      wire [`EUF_LF_CTRL_W-1:0] flit = u_dut.gen_tile[t].u_tile.u_rtr.out_flit[d*LNK_W+:`EUF_LF_CTRL_W];
      wire [3:0] flit_dest = u_dut.gen_tile[t].u_tile.u_rtr.out_flit[d*LNK_W+`EUF_LF_DATA+:4];
      wire [LA_W-1:0] la_last = gen_tile_links[t].gen_dir[d].gen_link.u_link.la_last_reg;

      always @(posedge clk) begin
        if (live && flit[`EUF_LF_VALID] && !flit[`EUF_LF_VN] && flit[`EUF_LF_HEAD]) begin
          flit_dest_of_la : assert (flit_dest == la_last[`EUF_LA_DX_LSB+:4]);
        end
      end
    end
  end

  wire [`EUF_LF_CTRL_W-1:0] inj_flit = u_dut.gen_tile[t].u_tile.u_inj.out_ctrl_reg;
  wire [3:0] inj_flit_dest = u_dut.gen_tile[t].u_tile.u_inj.out_data_reg[3:0];
  wire [LA_W-1:0] inj_la_last = gen_tile_links[t].u_inject.la_last_reg;

  always @(posedge clk) begin
    if (live && inj_flit[`EUF_LF_VALID] && !inj_flit[`EUF_LF_VN] && inj_flit[`EUF_LF_HEAD]) begin
      inj_flit_dest_of_la : assert (inj_flit_dest == inj_la_last[`EUF_LA_DX_LSB+:4]);
    end
  end

  // Buffer reads and VC fronts
  for (genvar p = 0; p < `EUF_NPORT; p++) begin : gen_in
    wire [3:0] br_dest = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.br_data_reg[3:0];

    for (genvar o = 0; o < `EUF_NPORT; o++) begin : gen_out
      wire xbar_here = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.xbar_reg[p];
      wire la_vn = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_vn_reg;
      wire la_head = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_head_reg;
      wire [3:0] la_dest = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[o].u_out.la_dest_reg;

      always @(posedge clk) begin
        if (live && xbar_here && !la_vn && la_head) begin
          read_dest_of_la : assert (br_dest == la_dest);
        end
      end
    end

    for (genvar c = 0; c < 2; c++) begin : gen_vc
      wire [FLIT_W+1:0] front = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].entry;
      wire [3:0] count = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].count;
      wire alloc = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg;
      wire [3:0] vc_dest = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].dest_reg;

      always @(posedge clk) begin
        if (live && count != '0) begin
          front_head_unheld : assert (front[FLIT_W] == !alloc);
          if (front[FLIT_W]) begin
            front_dest : assert (front[3:0] == vc_dest);
          end
        end
      end
    end
  end

  // Downstream VC of a held packet
  for (genvar d = 0; d < 4; d++) begin : gen_down
    localparam int BX = (d == 1) ? TX + 1 : ((d == 3) ? TX - 1 : TX);
    localparam int BY = (d == 2) ? TY + 1 : ((d == 0) ? TY - 1 : TY);
    localparam int B = BY * MESH_X + BX;
    localparam int OPP = (d + 2) % 4;
    if (BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y) begin : gen_link
      wire la_valid = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.la_valid_reg;
      wire la_vn = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.la_vn_reg;
      wire la_head = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.la_head_reg;
      wire la_vc = u_dut.gen_tile[t].u_tile.u_rtr.gen_out[d].u_out.la_vc_reg;
      wire [`EUF_LF_CTRL_W-1:0] down_ctrl = u_dut.gen_tile[B].u_tile.u_rtr.in_flit[OPP*LNK_W+:`EUF_LF_CTRL_W];
      wire [3:0] down_in_dest = u_dut.gen_tile[B].u_tile.u_rtr.in_flit[OPP*LNK_W+`EUF_LF_DATA+:4];
      wire [7:0] down_dest = {u_dut.gen_tile[B].u_tile.u_rtr.gen_in[OPP].u_in.gen_vn0[1].dest_reg,
                              u_dut.gen_tile[B].u_tile.u_rtr.gen_in[OPP].u_in.gen_vn0[0].dest_reg};

      for (genvar p = 0; p < `EUF_NPORT; p++) begin : gen_in
        for (genvar c = 0; c < 2; c++) begin : gen_vc
          wire alloc = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg;
          wire ovc = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].ovc_reg;
          wire [2:0] vc_port = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].port_reg;
          wire [3:0] vc_dest = u_dut.gen_tile[t].u_tile.u_rtr.gen_in[p].u_in.gen_vn0[c].dest_reg;
          wire head_bypass = gen_held[t].gen_in[p].gen_vc[c].head_bypass;
          wire head_staged = la_valid && !la_vn && la_head && la_vc == ovc;
          wire head_arriving = down_ctrl[`EUF_LF_VALID] && !down_ctrl[`EUF_LF_VN]
              && down_ctrl[`EUF_LF_VC] == ovc && down_ctrl[`EUF_LF_HEAD];
          wire [3:0] head_dest = head_arriving ? down_in_dest : down_dest[ovc*4+:4];

          always @(posedge clk) begin
            if (live && alloc && !head_bypass && vc_port == 3'(d) && !head_staged) begin
              downstream_dest : assert (head_dest == vc_dest);
            end
          end
        end
      end
    end
  end
end

// INJECTOR ROUTES
// Helpers for the induction: the cell queue pointers stay inside the three entries, a busy
// entry holds the route of its destination, and the entry of the cell in progress and of the
// staged VN0 flit stays busy. A VN0 lookahead of the injector carries the route of its
// destination, and once the head has left the lookahead stage, the local router VC of the
// cell in progress holds the cell's destination.
for (genvar t = 0; t < P; t++) begin : gen_inj_route
  localparam int TX = t % MESH_X;
  localparam int TY = t / MESH_X;
  localparam int ENTRIES = 3;

  wire [2:0] busy = u_dut.gen_tile[t].u_tile.u_inj.entry_busy_reg;
  wire [1:0] alloc_ptr = u_dut.gen_tile[t].u_tile.u_inj.alloc_ptr_reg;
  wire [1:0] rsp_ptr = u_dut.gen_tile[t].u_tile.u_inj.rsp_ptr_reg;
  wire [1:0] launch_ptr = u_dut.gen_tile[t].u_tile.u_inj.launch_ptr_reg;
  wire [1:0] cell_entry = u_dut.gen_tile[t].u_tile.u_inj.cell_entry_reg;
  wire [1:0] stage_entry = u_dut.gen_tile[t].u_tile.u_inj.stage_entry_reg;
  wire cell_act = u_dut.gen_tile[t].u_tile.u_inj.cell_act_reg;
  wire cell_vc = u_dut.gen_tile[t].u_tile.u_inj.cell_vc_reg;
  wire stage_valid = u_dut.gen_tile[t].u_tile.u_inj.stage_valid_reg;
  wire stage_vn = u_dut.gen_tile[t].u_tile.u_inj.stage_vn_reg;
  wire [LA_W-1:0] la = u_dut.gen_tile[t].u_tile.u_inj.la_reg;
  wire [3*4-1:0] entry_dest;
  wire [3*3-1:0] entry_port;

  for (genvar e = 0; e < ENTRIES; e++) begin : gen_entry
    assign entry_dest[e*4+:4] = {u_dut.gen_tile[t].u_tile.u_inj.entry_dy_reg[e],
                                 u_dut.gen_tile[t].u_tile.u_inj.entry_dx_reg[e]};
    assign entry_port[e*3+:3] = u_dut.gen_tile[t].u_tile.u_inj.entry_port_reg[e];

    always @(posedge clk) begin
      if (live && busy[e]) begin
        entry_route_of_dest : assert (entry_port[e*3+:3] == route_at(TX, TY, entry_dest[e*4+:4]));
      end
    end
  end

  wire [`EUF_LF_CTRL_W-1:0] local_ctrl = u_dut.gen_tile[t].u_tile.u_rtr.in_flit[PORT_L*LNK_W+:`EUF_LF_CTRL_W];
  wire [3:0] local_in_dest = u_dut.gen_tile[t].u_tile.u_rtr.in_flit[PORT_L*LNK_W+`EUF_LF_DATA+:4];
  wire [7:0] local_dest = {u_dut.gen_tile[t].u_tile.u_rtr.gen_in[PORT_L].u_in.gen_vn0[1].dest_reg,
                           u_dut.gen_tile[t].u_tile.u_rtr.gen_in[PORT_L].u_in.gen_vn0[0].dest_reg};
  wire head_arriving = local_ctrl[`EUF_LF_VALID] && !local_ctrl[`EUF_LF_VN]
      && local_ctrl[`EUF_LF_VC] == cell_vc && local_ctrl[`EUF_LF_HEAD];
  wire [3:0] head_dest = head_arriving ? local_in_dest : local_dest[cell_vc*4+:4];
  wire head_staged = la[`EUF_LA_VALID] && !la[`EUF_LA_VN] && la[`EUF_LA_HEAD]
      && la[`EUF_LA_VC] == cell_vc;

  always @(posedge clk) begin
    if (live) begin
      queue_pointers : assert (alloc_ptr < 2'd3 && rsp_ptr < 2'd3 && launch_ptr < 2'd3
          && cell_entry < 2'd3 && stage_entry < 2'd3);
      if (cell_act) begin
        cell_entry_busy : assert (busy[cell_entry]);
        if (!head_staged) begin
          cell_local_dest : assert (head_dest == entry_dest[cell_entry*4+:4]);
        end
      end
      if (stage_valid && !stage_vn) begin
        stage_entry_busy : assert (busy[stage_entry]);
      end
      if (la[`EUF_LA_VALID] && !la[`EUF_LA_VN]) begin
        inj_la_route_of_dest : assert (la[`EUF_LA_PORT_LSB+:3] == route_at(TX, TY, la[`EUF_LA_DX_LSB+:4]));
      end
    end
  end
end
