// HELPERS FOR THE INDUCTION
// Each is an assertion of the router job, proved with its properties. Included in
// euf_fml_rtr.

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

// CREDIT TAKES AND PICKS
// A credit is taken only from a counter that holds one, and SA-I never picks an empty VC.
for (genvar o = 0; o < NPORT; o++) begin : gen_take
  wire [CR_W-1:0] take = u_rtr.gen_out[o].u_out.take_all;

  for (genvar k = 0; k < CR_W; k++) begin : gen_vc
    always @(posedge clk) begin
      if (live && take[k]) begin
        credit_taken_from_count : assert (u_rtr.out_credit_count[(o*CR_W+k)*CNT_W+:CNT_W] != '0);
      end
    end
  end
end

for (genvar p = 0; p < NPORT; p++) begin : gen_pick
  wire sel_valid = u_rtr.gen_in[p].u_in.sel_valid_reg;
  wire [1:0] sel_vcid = u_rtr.gen_in[p].u_in.sel_vcid_reg;
  wire [CR_W*OCC_W-1:0] occupancy = u_rtr.in_occupancy[p*CR_W*OCC_W+:CR_W*OCC_W];

  always @(posedge clk) begin
    if (live && sel_valid) begin
      pick_not_empty : assert (occupancy[sel_vcid*OCC_W+:OCC_W] != '0);
    end
  end
end

// VC BUFFER POINTERS
// The six-entry buffers keep both pointers inside the buffer and the count between them.
for (genvar p = 0; p < NPORT; p++) begin : gen_fifo
  for (genvar c = 0; c < 2; c++) begin : gen_vc
    wire [2:0] wr_ptr = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.wr_ptr_reg;
    wire [2:0] rd_ptr = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.rd_ptr_reg;
    wire [3:0] count = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.count_reg;
    wire [3:0] rd_plus = 4'(rd_ptr) + count;

    always @(posedge clk) begin
      if (live) begin
        fifo_pointers : assert (wr_ptr < 3'd6 && rd_ptr < 3'd6 && count <= 4'd6
            && 4'(wr_ptr) == ((rd_plus >= 4'd6) ? rd_plus - 4'd6 : rd_plus));
      end
    end
  end
end

// NO FORKS
// With heads of kind 0 only, the second branch of every VN0 VC is idle, the first branch's
// count and read position are those of the buffer, the beamformer output is never requested,
// and each crossbar select carries the downstream VC of its input's read.
for (genvar p = 0; p < NPORT; p++) begin : gen_fork_idle
  wire [NPORT-1:0] xbar_col;
  wire [NPORT-1:0] vc_match;
  wire [`EUF_NPORT_BF-1:0] sel_req = u_rtr.gen_in[p].u_in.sel_req_reg;
  wire [`EUF_NPORT_BF-1:0] sel_req0 = u_rtr.gen_in[p].u_in.sel_req0_reg;
  wire sel_br0 = u_rtr.gen_in[p].u_in.sel_br0_reg;
  wire sel_br1 = u_rtr.gen_in[p].u_in.sel_br1_reg;
  wire br_fork = u_rtr.gen_in[p].u_in.br_fork_reg;
  wire br_vc = u_rtr.gen_in[p].u_in.br_vc_reg;
  wire [1:0] vc_idle;

  for (genvar o = 0; o < NPORT; o++) begin : gen_col
    assign xbar_col[o] = u_rtr.gen_out[o].u_out.xbar_reg[p];
    assign vc_match[o] = !xbar_col[o] || u_rtr.gen_out[o].u_out.xbar_vc_reg == br_vc;
  end

  for (genvar c = 0; c < 2; c++) begin : gen_vc
    wire [3:0] count = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.count_reg;
    wire [2:0] rd_ptr = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.rd_ptr_reg;
    assign vc_idle[c] = !u_rtr.gen_in[p].u_in.gen_vn0[c].fork_reg
        && u_rtr.gen_in[p].u_in.gen_vn0[c].pend1_reg == '0
        && !u_rtr.gen_in[p].u_in.gen_vn0[c].alloc1_reg
        && u_rtr.gen_in[p].u_in.gen_vn0[c].pend0_reg == count
        && u_rtr.gen_in[p].u_in.gen_vn0[c].pos0_reg == rd_ptr
        && u_rtr.gen_in[p].u_in.gen_vn0[c].pos1_reg == rd_ptr;
  end

  always @(posedge clk) begin
    if (live) begin
      fork_idle : assert (vc_idle == 2'b11 && !sel_br1 && !br_fork && sel_req == sel_req0
          && sel_br0 == |sel_req0 && !sel_req[`EUF_PORT_BF] && vc_match == '1);
    end
  end
end

// EDGE INPUTS
// Nothing arrives at an input on the mesh edge, so it stays empty and idle.
for (genvar d = 0; d < 4; d++) begin : gen_edge_input
  localparam int BX = (d == 1) ? X + 1 : ((d == 3) ? X - 1 : X);
  localparam int BY = (d == 2) ? Y + 1 : ((d == 0) ? Y - 1 : Y);
  if (!(BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y)) begin : gen_edge
    wire [CR_W*OCC_W-1:0] occupancy = u_rtr.in_occupancy[d*CR_W*OCC_W+:CR_W*OCC_W];
    wire sel_valid = u_rtr.gen_in[d].u_in.sel_valid_reg;
    wire br_valid = u_rtr.gen_in[d].u_in.br_valid_reg;
    wire bypass = u_rtr.gen_in[d].u_in.bypass_reg;
    wire [CR_W-1:0] credit = u_rtr.in_credit[d*CR_W+:CR_W];
    wire [1:0] alloc = {u_rtr.gen_in[d].u_in.gen_vn0[1].alloc_reg,
                        u_rtr.gen_in[d].u_in.gen_vn0[0].alloc_reg};

    always @(posedge clk) begin
      if (live) begin
        edge_input_idle : assert (occupancy == '0 && !sel_valid && !br_valid && !bypass
            && credit == '0 && alloc == '0);
      end
    end
  end
end

// SWITCH PIPELINE
// Each crossbar select has one source, with the input's buffer read register or bypass flag
// behind it, and the lookahead on the link goes with it. An input requests one output at most,
// and only with a selection.
wire [NPORT*NPORT-1:0] xbar_all;  // output o, input p at o * NPORT + p
wire [NPORT*NPORT-1:0] bypass_all;

for (genvar o = 0; o < NPORT; o++) begin : gen_switch_out
  wire [NPORT-1:0] xbar_sel = u_rtr.gen_out[o].u_out.xbar_reg;
  wire [NPORT-1:0] bypass_sel = u_rtr.gen_out[o].u_out.bypass_reg;
  wire la_valid = u_rtr.gen_out[o].u_out.la_valid_reg;

  assign xbar_all[o*NPORT+:NPORT] = xbar_sel;
  assign bypass_all[o*NPORT+:NPORT] = bypass_sel;

  always @(posedge clk) begin
    if (live) begin
      switch_one_source : assert ((xbar_sel & (xbar_sel - 1'b1)) == '0
          && (bypass_sel & (bypass_sel - 1'b1)) == '0 && !(|xbar_sel && |bypass_sel));
      switch_la_valid : assert (la_valid == (|xbar_sel || |bypass_sel));
    end
  end
end

for (genvar p = 0; p < NPORT; p++) begin : gen_switch_in
  wire [NPORT-1:0] xbar_col;
  wire [NPORT-1:0] bypass_col;
  wire br_valid = u_rtr.gen_in[p].u_in.br_valid_reg;
  wire bypass_in = u_rtr.gen_in[p].u_in.bypass_reg;
  wire sel_valid = u_rtr.gen_in[p].u_in.sel_valid_reg;
  wire [NPORT-1:0] sel_req = u_rtr.gen_in[p].u_in.sel_req_reg;

  for (genvar o = 0; o < NPORT; o++) begin : gen_col
    assign xbar_col[o] = xbar_all[o*NPORT+p];
    assign bypass_col[o] = bypass_all[o*NPORT+p];
  end

  always @(posedge clk) begin
    if (live) begin
      switch_read_granted : assert (br_valid == |xbar_col && (xbar_col & (xbar_col - 1'b1)) == '0);
      switch_bypass_granted : assert (bypass_in == |bypass_col
          && (bypass_col & (bypass_col - 1'b1)) == '0);
      request_one_output : assert ((sel_req & (sel_req - 1'b1)) == '0
          && (sel_req == '0 || sel_valid));
    end
  end
end

// REQUESTS AGAINST OUTPUT CREDITS
// A selected flit that keeps its downstream VC requests an output whose counter for that VC
// holds a credit. A head that needs VC allocation requests an output with a free VC, unless a
// lookahead head took one in the last cycle, which holds the request.
for (genvar p = 0; p < NPORT; p++) begin : gen_request_credit
  wire sel_valid = u_rtr.gen_in[p].u_in.sel_valid_reg;
  wire [1:0] sel_vcid = u_rtr.gen_in[p].u_in.sel_vcid_reg;
  wire [NPORT-1:0] sel_req = u_rtr.gen_in[p].u_in.sel_req_reg;
  wire need_va = u_rtr.gen_in[p].u_in.sel_need_va_reg;
  wire ovc = u_rtr.gen_in[p].u_in.sa_ovc;

  for (genvar o = 0; o < NPORT; o++) begin : gen_out
    wire [CR_W*CNT_W-1:0] count = u_rtr.out_credit_count[o*CR_W*CNT_W+:CR_W*CNT_W];
    wire [1:0] alloc = u_rtr.gen_out[o].u_out.alloc_reg;
    wire la_took = u_rtr.gen_out[o].u_out.la_took_vc_reg;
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

// ROUTES
// A VN0 VC holds the route of its head, here and at the next router, and a selected VC
// requests the output of its route.
for (genvar p = 0; p < NPORT; p++) begin : gen_route
  wire sel_valid = u_rtr.gen_in[p].u_in.sel_valid_reg;
  wire [1:0] sel_vcid = u_rtr.gen_in[p].u_in.sel_vcid_reg;
  wire [NPORT-1:0] sel_req = u_rtr.gen_in[p].u_in.sel_req_reg;
  wire [2*3-1:0] port;

  for (genvar c = 0; c < 2; c++) begin : gen_vc
    wire [2:0] vc_port = u_rtr.gen_in[p].u_in.gen_vn0[c].port_reg;
    wire [2:0] vc_la_port = u_rtr.gen_in[p].u_in.gen_vn0[c].la_port_reg;
    wire [3:0] vc_dest = u_rtr.gen_in[p].u_in.gen_vn0[c].dest_reg;
    wire vc_idle = u_rtr.gen_in[p].u_in.gen_vn0[c].count == '0 && !in_open[p*2+c]
        && (!u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg || gen_held[p].gen_vc[c].head_bypass);

    assign port[c*3+:3] = vc_port;

    // A VC that has held no packet since reset keeps the reset route, until the head of its
    // first packet arrives, even over the bypass.
    always @(posedge clk) begin
      if (live) begin
        vc_route_of_dest : assert ((vc_idle && vc_port == `EUF_PORT_L
            && vc_la_port == `EUF_PORT_L && vc_dest == '0) || (vc_port == route_at(X, Y, vc_dest)
            && vc_la_port == route_next(X, Y, vc_port, vc_dest)
            && int'(vc_dest[1:0]) < MESH_X && int'(vc_dest[3:2]) < MESH_Y));
      end
    end
  end

  wire [NPORT-1:0] sel_port_onehot = NPORT'(1) << port[sel_vcid[0]*3+:3];

  always @(posedge clk) begin
    if (live && sel_valid && !sel_vcid[1] && sel_req != '0) begin
      request_on_route : assert (sel_req == sel_port_onehot);
    end
  end
end

// VN1 ENTRIES
// A VN1 entry holds the route of its destination, here and at the next router, and a selected
// VN1 VC requests the output of its front entry's route.
for (genvar p = 0; p < NPORT; p++) begin : gen_vn1_route
  for (genvar c = 0; c < 2; c++) begin : gen_vc
    localparam int V1_W = `EUF_V1_W;
    wire [1:0] count = u_rtr.gen_in[p].u_in.gen_vn1[c].u_buf.count_reg;
    wire rd_ptr = u_rtr.gen_in[p].u_in.gen_vn1[c].u_buf.rd_ptr_reg;

    for (genvar e = 0; e < 2; e++) begin : gen_entry
      wire [V1_W+6-1:0] entry = u_rtr.gen_in[p].u_in.gen_vn1[c].u_buf.mem_reg[e];
      wire [3:0] dest = entry[3:0];
      wire [2:0] entry_port = entry[V1_W+:3];
      wire [2:0] entry_la_port = entry[V1_W+3+:3];
      wire in_use = (count == 2'd2) || (count == 2'd1 && rd_ptr == e[0]);

      always @(posedge clk) begin
        if (live && in_use) begin
          vn1_entry_route : assert (entry_port == route_at(X, Y, dest)
              && entry_la_port == route_next(X, Y, entry_port, dest)
              && int'(dest[1:0]) < MESH_X && int'(dest[3:2]) < MESH_Y);
        end
      end
    end

    wire [V1_W+6-1:0] front = u_rtr.gen_in[p].u_in.gen_vn1[c].entry;
    wire sel_valid = u_rtr.gen_in[p].u_in.sel_valid_reg;
    wire [1:0] sel_vcid = u_rtr.gen_in[p].u_in.sel_vcid_reg;
    wire [NPORT-1:0] sel_req = u_rtr.gen_in[p].u_in.sel_req_reg;

    always @(posedge clk) begin
      if (live && sel_valid && sel_vcid == {1'b1, c[0]} && sel_req != '0) begin
        vn1_request_on_route : assert (sel_req == NPORT'(1) << front[V1_W+:3]);
      end
    end

    always @(posedge clk) begin
      if (live) begin
        vn1_pointers : assert (count <= 2'd2 && u_rtr.gen_in[p].u_in.gen_vn1[c].u_buf.wr_ptr_reg
            == (rd_ptr ^ count[0]));
      end
    end
  end
end

// A lookahead head took a VC in the last cycle, so its lookahead is on the link now.
for (genvar o = 0; o < NPORT; o++) begin : gen_la_took
  wire la_took = u_rtr.gen_out[o].u_out.la_took_vc_reg;
  wire [NPORT-1:0] bypass_sel = u_rtr.gen_out[o].u_out.bypass_reg;
  wire la_valid = u_rtr.gen_out[o].u_out.la_valid_reg;
  wire la_vn = u_rtr.gen_out[o].u_out.la_vn_reg;
  wire la_head = u_rtr.gen_out[o].u_out.la_head_reg;

  always @(posedge clk) begin
    if (live && la_took) begin
      la_took_is_bypass_head : assert (bypass_sel != '0 && la_valid && !la_vn && la_head);
    end
  end
end

// HELD VCS
// An input VC whose packet holds a downstream VC knows its route, and that output holds the
// VC too. In the cycle a head arrives over the bypass, the route is still the old one, so the
// output is the one whose bypass select points here.
for (genvar p = 0; p < NPORT; p++) begin : gen_held
  wire [CTRL_W-1:0] in_ctrl = in_flit_link[p*LNK_W+:CTRL_W];
  wire bypass_in = u_rtr.gen_in[p].u_in.bypass_reg;
  wire [NPORT-1:0] bypass_col;
  wire [2*NPORT-1:0] out_alloc;  // output o, VC v at v * NPORT + o
  wire [NPORT-1:0] out_bypass_vc;
  wire [1:0] open = in_open[p*2+:2];
  wire [7:0] pkt_dest = in_pkt_dest[p*8+:8];

  for (genvar o = 0; o < NPORT; o++) begin : gen_out
    assign bypass_col[o] = u_rtr.gen_out[o].u_out.bypass_reg[p];
    assign out_alloc[o] = u_rtr.gen_out[o].u_out.alloc_reg[0];
    assign out_alloc[NPORT+o] = u_rtr.gen_out[o].u_out.alloc_reg[1];
    assign out_bypass_vc[o] = u_rtr.gen_out[o].u_out.bypass_vc_reg;
  end

  for (genvar c = 0; c < 2; c++) begin : gen_vc
    wire alloc = u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg;
    wire ovc = u_rtr.gen_in[p].u_in.gen_vn0[c].ovc_reg;
    wire cell_buf = u_rtr.gen_in[p].u_in.gen_vn0[c].cell_buf_reg;
    wire [3:0] count = u_rtr.gen_in[p].u_in.gen_vn0[c].count;
    wire [2:0] vc_port = u_rtr.gen_in[p].u_in.gen_vn0[c].port_reg;
    wire [3:0] vc_dest = u_rtr.gen_in[p].u_in.gen_vn0[c].dest_reg;
    wire [FLIT_W+1:0] front = u_rtr.gen_in[p].u_in.gen_vn0[c].entry;
    wire flit_in = in_ctrl[`EUF_LF_VALID] && !in_ctrl[`EUF_LF_VN] && in_ctrl[`EUF_LF_VC] == c;
    wire head_in = flit_in && in_ctrl[`EUF_LF_HEAD];
    wire head_bypass = bypass_in && head_in;
    wire [NPORT-1:0] alloc_ovc = out_alloc[ovc*NPORT+:NPORT];
    wire [NPORT-1:0] vc_port_onehot = NPORT'(1) << vc_port;

    always @(posedge clk) begin
      if (live && head_bypass) begin
        bypass_head_held : assert (alloc);
      end
      if (live && alloc) begin
        if (head_bypass) begin
          held_by_bypass : assert ((bypass_col & alloc_ovc & ~(out_bypass_vc ^ {NPORT{ovc}})) != '0);
        end else begin
          held_route_known : assert (vc_port == route_at(X, Y, vc_dest));
          held_at_output : assert ((vc_port_onehot & alloc_ovc) != '0);
        end
      end
      if (live) begin
        // The VC and the upstream packet agree: an open packet has its head buffered or
        // holds a downstream VC, and the buffer holds flits of one packet only.
        if (open[c]) begin
          open_held : assert (alloc || count != '0);
          open_dest : assert (vc_dest == pkt_dest[c*4+:4]);
        end else begin
          closed_not_held : assert (!cell_buf && (!alloc || count != '0 || head_bypass));
        end
        if (count != '0) begin
          front_head_unheld : assert (front[FLIT_W] == !alloc);
          if (front[FLIT_W]) begin
            front_dest : assert (front[3:0] == vc_dest);
          end
        end
      end
    end
  end
end

// BUFFER READS
// A buffer read of a head carries the destination of its output's lookahead.
for (genvar p = 0; p < NPORT; p++) begin : gen_read_dest
  wire [3:0] br_dest = u_rtr.gen_in[p].u_in.br_data_reg[3:0];

  for (genvar o = 0; o < NPORT; o++) begin : gen_out
    wire xbar_here = u_rtr.gen_out[o].u_out.xbar_reg[p];
    wire la_head = u_rtr.gen_out[o].u_out.la_head_reg;
    wire [3:0] la_dest = u_rtr.gen_out[o].u_out.la_dest_reg;

    always @(posedge clk) begin
      if (live && xbar_here && la_head) begin
        read_dest_of_la : assert (br_dest == la_dest);
      end
    end
  end
end

// DOWNSTREAM VC OF A HELD PACKET
// The VC that a held packet took downstream has the packet's destination once its head's
// lookahead has left the output, and that lookahead carries it before.
for (genvar o = 0; o < NPORT; o++) begin : gen_down
  if (PORTS_PRESENT[o]) begin : gen_link
    wire la_valid = u_rtr.gen_out[o].u_out.la_valid_reg;
    wire la_vn = u_rtr.gen_out[o].u_out.la_vn_reg;
    wire la_head = u_rtr.gen_out[o].u_out.la_head_reg;
    wire la_vc = u_rtr.gen_out[o].u_out.la_vc_reg;
    wire [7:0] down_dest = out_pkt_dest[o*8+:8];

    for (genvar p = 0; p < NPORT; p++) begin : gen_in
      for (genvar c = 0; c < 2; c++) begin : gen_vc
        wire alloc = u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg;
        wire ovc = u_rtr.gen_in[p].u_in.gen_vn0[c].ovc_reg;
        wire [2:0] vc_port = u_rtr.gen_in[p].u_in.gen_vn0[c].port_reg;
        wire [3:0] vc_dest = u_rtr.gen_in[p].u_in.gen_vn0[c].dest_reg;
        wire head_bypass = gen_held[p].gen_vc[c].head_bypass;
        wire head_staged = la_valid && !la_vn && la_head && la_vc == ovc;

        wire [3:0] in_dest = in_flit_link[p*LNK_W+CTRL_W+:4];
        wire at_output = head_bypass ? u_rtr.gen_out[o].u_out.bypass_reg[p] : (vc_port == 3'(o));
        wire [3:0] head_dest = head_bypass ? in_dest : vc_dest;

        always @(posedge clk) begin
          if (live && alloc && at_output) begin
            if (head_staged) begin
              staged_head_dest : assert (u_rtr.gen_out[o].u_out.la_dest_reg == head_dest);
            end else begin
              downstream_dest : assert (down_dest[ovc*4+:4] == vc_dest);
            end
          end
        end
      end
    end
  end
end

// OUTPUT VC OWNERSHIP
// An output VN0 VC is allocated exactly when one input VC holds it. The holder's output is its
// route, or during a head's bypass the output whose bypass select points at it.
for (genvar o = 0; o < NPORT; o++) begin : gen_owner
  for (genvar v = 0; v < 2; v++) begin : gen_ovc
    wire [2*NPORT-1:0] holds;

    for (genvar p = 0; p < NPORT; p++) begin : gen_in
      for (genvar c = 0; c < 2; c++) begin : gen_vc
        wire alloc = u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg;
        wire ovc = u_rtr.gen_in[p].u_in.gen_vn0[c].ovc_reg;
        wire [2:0] vc_port = u_rtr.gen_in[p].u_in.gen_vn0[c].port_reg;
        wire head_bypass = gen_held[p].gen_vc[c].head_bypass;
        wire at_output = head_bypass ? (u_rtr.gen_out[o].u_out.bypass_reg[p]
            && u_rtr.gen_out[o].u_out.bypass_vc_reg == v[0]) : (vc_port == 3'(o));
        assign holds[p*2+c] = alloc && ovc == v[0] && at_output;
      end
    end

    wire out_alloc = u_rtr.gen_out[o].u_out.alloc_reg[v];

    always @(posedge clk) begin
      if (live) begin
        owner_unique : assert ((holds & (holds - 1'b1)) == '0);
        owner_of_alloc : assert (out_alloc == |holds);
      end
    end
  end
end

// EDGE OUTPUTS
// An output on the mesh edge never takes a grant, so it holds all its credits.
for (genvar o = 0; o < 4; o++) begin : gen_edge_output
  if (!PORTS_PRESENT[o]) begin : gen_edge
    wire [CR_W*CNT_W-1:0] count = u_rtr.out_credit_count[o*CR_W*CNT_W+:CR_W*CNT_W];

    always @(posedge clk) begin
      if (live) begin
        edge_output_idle : assert (u_rtr.gen_out[o].u_out.alloc_reg == '0
            && u_rtr.gen_out[o].u_out.xbar_reg == '0 && u_rtr.gen_out[o].u_out.bypass_reg == '0
            && !u_rtr.gen_out[o].u_out.la_took_vc_reg
            && count == {CNT_W'(`EUF_VN1_DEPTH), CNT_W'(`EUF_VN1_DEPTH),
                         CNT_W'(`EUF_VN0_DEPTH), CNT_W'(`EUF_VN0_DEPTH)});
      end
    end
  end
end

// OUTPUT PACKET STATE
// The flit in the switch stage goes with the lookahead on the link. An output VN0 VC is held
// exactly while the packet on it is open after the flits taken so far, except that a bypassing
// tail frees it only as it crosses.
for (genvar o = 0; o < NPORT; o++) begin : gen_out_packet
  if (PORTS_PRESENT[o]) begin : gen_link
    wire la_valid = u_rtr.gen_out[o].u_out.la_valid_reg;
    wire la_vn = u_rtr.gen_out[o].u_out.la_vn_reg;
    wire la_vc = u_rtr.gen_out[o].u_out.la_vc_reg;
    wire la_head = u_rtr.gen_out[o].u_out.la_head_reg;
    wire [CTRL_W-1:0] st_ctrl = u_rtr.gen_out[o].u_out.st_ctrl;
    wire st_from_link = u_rtr.gen_out[o].u_out.st_from_link;
    wire [CTRL_W-1:0] o_ctrl = out_flit[o*LNK_W+:CTRL_W];
    wire [1:0] open = out_open[o*2+:2];

    wire [3:0] st_dest = u_rtr.gen_out[o].u_out.st_flit[CTRL_W+:4];
    wire [3:0] la_dest = u_rtr.gen_out[o].u_out.la_dest_reg;

    always @(posedge clk) begin
      if (live && la_valid && la_head) begin
        st_dest_of_la : assert (st_dest == la_dest);
      end
    end

    always @(posedge clk) begin
      if (live && la_valid) begin
        st_matches_la : assert (st_ctrl[`EUF_LF_VALID] && st_ctrl[`EUF_LF_VN] == la_vn
            && st_ctrl[`EUF_LF_VC] == la_vc && st_ctrl[`EUF_LF_HEAD] == la_head
            && (!la_vn || (st_ctrl[`EUF_LF_TAIL] && la_head)));
      end
    end

    for (genvar v = 0; v < 2; v++) begin : gen_vc
      wire flit_on = o_ctrl[`EUF_LF_VALID] && !o_ctrl[`EUF_LF_VN] && o_ctrl[`EUF_LF_VC] == v;
      wire open_after_flit = flit_on ? !o_ctrl[`EUF_LF_TAIL] : open[v];
      wire la_on = la_valid && !la_vn && la_vc == v;
      wire alloc = u_rtr.gen_out[o].u_out.alloc_reg[v];

      always @(posedge clk) begin
        if (live) begin
          if (la_on) begin
            la_head_when_closed : assert (la_head == !open_after_flit);
            out_held_taking : assert (alloc == (!st_ctrl[`EUF_LF_TAIL] || st_from_link));
          end else begin
            out_held_open : assert (alloc == open_after_flit);
          end
        end
      end
    end
  end
end

// VN0 BUFFER CONTENTS
// A VN0 VC buffers flits of one packet, so only the front entry can be a head and only the
// last entry a tail, which it is once the upstream packet has closed.
for (genvar p = 0; p < NPORT; p++) begin : gen_contents
  for (genvar c = 0; c < 2; c++) begin : gen_vc
    wire [2:0] rd_ptr = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.rd_ptr_reg;
    wire [3:0] count = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.count_reg;

    for (genvar e = 0; e < 6; e++) begin : gen_entry
      wire [FLIT_W+1:0] entry = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.mem_reg[e];
      wire [3:0] offset = (4'(e) >= 4'(rd_ptr)) ? 4'(e) - 4'(rd_ptr) : 4'(e) + 4'd6 - 4'(rd_ptr);

      always @(posedge clk) begin
        if (live && offset < count) begin
          if (offset != '0) begin
            entry_not_head : assert (!entry[FLIT_W]);
          end
          if (offset + 4'd1 != count) begin
            entry_not_tail : assert (!entry[FLIT_W+1]);
          end else begin
            entry_last_tail : assert (entry[FLIT_W+1] == !in_open[p*2+c]);
          end
        end
      end
    end
  end
end

// BYPASS LOOKAHEADS
// A lookahead that took the bypass in the last cycle left with the destination of the input's
// lookahead, which its flit now follows.
for (genvar o = 0; o < NPORT; o++) begin : gen_bypass_dest
  for (genvar p = 0; p < NPORT; p++) begin : gen_in
    if (PORTS_PRESENT[p]) begin : gen_link
      wire [LA_W-1:0] in_la_last = gen_port[p].gen_link.u_in_contract.la_last_reg;
      wire bypass_here = u_rtr.gen_out[o].u_out.bypass_reg[p];

      always @(posedge clk) begin
        if (live && bypass_here) begin
          bypass_dest_of_la : assert (u_rtr.gen_out[o].u_out.la_dest_reg
              == in_la_last[`EUF_LA_DX_LSB+:4] && u_rtr.gen_out[o].u_out.la_head_reg
              == in_la_last[`EUF_LA_HEAD] && u_rtr.gen_out[o].u_out.la_vn_reg
              == in_la_last[`EUF_LA_VN] && in_la_last[`EUF_LA_VALID]
              && in_la_last[`EUF_LA_PORT_LSB+:3] == 3'(o));
        end
      end
    end
  end
end

// A flit that arrives on the bypass finds its VC empty, with no earlier flit of its cell
// buffered.
for (genvar p = 0; p < NPORT; p++) begin : gen_bypass_empty
  wire [CTRL_W-1:0] in_ctrl = in_flit_link[p*LNK_W+:CTRL_W];
  wire [1:0] vcid = {in_ctrl[`EUF_LF_VN], in_ctrl[`EUF_LF_VC]};
  wire [CR_W*OCC_W-1:0] occupancy = u_rtr.in_occupancy[p*CR_W*OCC_W+:CR_W*OCC_W];
  wire [1:0] cell_buf = {u_rtr.gen_in[p].u_in.gen_vn0[1].cell_buf_reg,
                         u_rtr.gen_in[p].u_in.gen_vn0[0].cell_buf_reg};

  always @(posedge clk) begin
    if (live && u_rtr.gen_in[p].u_in.bypass_reg) begin
      bypass_into_empty : assert (in_ctrl[`EUF_LF_VALID] && occupancy[vcid*OCC_W+:OCC_W] == '0
          && (vcid[1] || !cell_buf[vcid[0]]));
    end
  end
end

// A VN0 flit on the bypass belongs to a packet that holds the VC of the output's bypass select,
// and a payload flit's route is that output.
for (genvar o = 0; o < NPORT; o++) begin : gen_bypass_vc
  for (genvar p = 0; p < NPORT; p++) begin : gen_in
    wire [CTRL_W-1:0] in_ctrl = in_flit_link[p*LNK_W+:CTRL_W];
    wire c = in_ctrl[`EUF_LF_VC];
    wire [1:0] alloc = {u_rtr.gen_in[p].u_in.gen_vn0[1].alloc_reg,
                        u_rtr.gen_in[p].u_in.gen_vn0[0].alloc_reg};
    wire [1:0] ovc = {u_rtr.gen_in[p].u_in.gen_vn0[1].ovc_reg,
                      u_rtr.gen_in[p].u_in.gen_vn0[0].ovc_reg};
    wire [5:0] port = {u_rtr.gen_in[p].u_in.gen_vn0[1].port_reg,
                       u_rtr.gen_in[p].u_in.gen_vn0[0].port_reg};

    always @(posedge clk) begin
      if (live && u_rtr.gen_out[o].u_out.bypass_reg[p] && in_ctrl[`EUF_LF_VALID]
          && !in_ctrl[`EUF_LF_VN]) begin
        bypass_vc_held : assert (alloc[c] && ovc[c] == u_rtr.gen_out[o].u_out.bypass_vc_reg
            && (in_ctrl[`EUF_LF_HEAD] || port[c*3+:3] == 3'(o)));
      end
    end
  end
end

// A selection needs VC allocation exactly when its VC holds no downstream VC, which is when
// its front is a head.
for (genvar p = 0; p < NPORT; p++) begin : gen_sel_va
  wire sel_valid = u_rtr.gen_in[p].u_in.sel_valid_reg;
  wire [1:0] sel_vcid = u_rtr.gen_in[p].u_in.sel_vcid_reg;
  wire need_va = u_rtr.gen_in[p].u_in.sel_need_va_reg;
  wire [1:0] alloc = {u_rtr.gen_in[p].u_in.gen_vn0[1].alloc_reg,
                      u_rtr.gen_in[p].u_in.gen_vn0[0].alloc_reg};

  always @(posedge clk) begin
    if (live && sel_valid) begin
      sel_need_va : assert (need_va == (!sel_vcid[1] && !alloc[sel_vcid[0]]));
    end
  end
end

// A buffer read of a VN1 flit is a whole packet.
for (genvar p = 0; p < NPORT; p++) begin : gen_read_vn1
  always @(posedge clk) begin
    if (live && u_rtr.gen_in[p].u_in.br_valid_reg && u_rtr.gen_in[p].u_in.br_vn_reg) begin
      read_vn1_whole : assert (u_rtr.gen_in[p].u_in.br_head_reg && u_rtr.gen_in[p].u_in.br_tail_reg);
    end
  end
end
