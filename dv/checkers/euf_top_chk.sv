// Bound checks at the fabric ports and across tiles: handshakes, reset, agreement, credits.
`include "euf_defs.vh"
module euf_top_chk #(
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int FLIT_W = 256
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [MESH_X*MESH_Y*`EUF_AXIS_W-1:0]   s_axis_tdata,
    input logic [             MESH_X*MESH_Y-1:0]  s_axis_tvalid,
    input logic [             MESH_X*MESH_Y-1:0]  s_axis_tready,
    input logic [             MESH_X*MESH_Y-1:0]  s_axis_tlast,
    input logic [MESH_X*MESH_Y*`EUF_AXIS_W-1:0]   m_axis_tdata,
    input logic [             MESH_X*MESH_Y-1:0]  m_axis_tvalid,
    input logic [             MESH_X*MESH_Y-1:0]  m_axis_tready,
    input logic [             MESH_X*MESH_Y-1:0]  m_axis_tlast,
    input logic                                   s_apb_psel,
    input logic                                   s_apb_penable,
    input logic                                   s_apb_pwrite,
    input logic [                           15:0] s_apb_paddr,
    input logic [                           31:0] s_apb_pwdata,
    input logic [                           31:0] s_apb_prdata,
    input logic                                   s_apb_pready,
    input logic                                   s_apb_pslverr
);

  localparam int P = MESH_X * MESH_Y;
  localparam int NV = P + `EUF_NV_EXTRA;
  localparam int CFG_W = `EUF_CFG_W;
  localparam int AW = `EUF_AXIS_W;
  localparam logic [3:0] RESET_PIPE = 4'd3;
  localparam logic [3:0] TREADY_PIPE = 4'd2;
  localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CR_W = `EUF_CR_W;
  localparam int OCC_W = 4;
  localparam int CNT_W = 3;

  // RESET TRACKING
  // The reset pipeline holds unknown values for its depth after power-up, so the reset checks
  // start once rst_n has been low for that many edges.
  logic       reset_seen = 1'b0;
  logic [3:0] reset_edges = '0;
  logic [3:0] release_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_edges != 4'hF) reset_edges <= reset_edges + 4'd1;
      if (reset_edges >= RESET_PIPE) reset_seen <= 1'b1;
      release_count <= '0;
    end else if (release_count != 4'hF) begin
      release_count <= release_count + 4'd1;
    end
  end

  wire out_of_reset = rst_n && (release_count >= RESET_PIPE);
  wire tready_due = rst_n && (release_count >= TREADY_PIPE);

  // PORT CYCLES OF A RESET
  // Edge L samples rst_n low first and edge H samples it high again. tready is low in cycles
  // L+1 to H+1, PREADY in L+1 to H+2 and egress valid in L+3 to H+2, so tready is open when
  // rst_n was high at the last two edges, PREADY when it was at the last three, and egress
  // valid is low when it was low three edges back.
  logic [3:0] reset_history;  // rst_n at the last four edges, newest in bit 0

  always @(posedge clk) reset_history <= {reset_history[2:0], rst_n};

  wire tready_open = reset_history[0] && reset_history[1];
  wire pready_open = &reset_history[2:0];
  wire pready_first = pready_open && !reset_history[3];
  wire egress_live = rst_n && pready_open;

  // The units are in reset at edges L+2 to H+1, so what the links carried in cycles L to H+1 may
  // be lost. The link checks restart after that, which after a short reset lies beyond the
  // cycles with rst_n low.
  wire units_live = rst_n && tready_open;

  a_tready_reset_cycles :
  assert property (@(posedge clk) reset_seen |-> s_axis_tready == {P{tready_open}})
  else $error("%m: s_axis_tready %b, expected %b", $sampled(s_axis_tready), {P{$sampled(tready_open)}});

  a_pready_reset_cycles :
  assert property (@(posedge clk) reset_seen && !pready_open |-> !s_apb_pready)
  else $error("%m: PREADY high before cycle H+3 of a reset");

  // In cycle H+3 PREADY is high unless a tile-window access was set up in H+2.
  a_pready_opens :
  assert property (@(posedge clk)
      reset_seen && pready_first
      && !($past(s_apb_psel) && $past(s_apb_paddr) >= `EUF_RA_TILE_BASE) |-> s_apb_pready)
  else $error("%m: PREADY low in cycle H+3 of a reset");

  a_egress_valid_reset_cycles :
  assert property (@(posedge clk) reset_seen && !reset_history[2] |-> m_axis_tvalid == '0)
  else $error("%m: m_axis_tvalid %b in cycles L+3 to H+2 of a reset", $sampled(m_axis_tvalid));

  a_ready_low_in_pipe :
  assert property (@(posedge clk)
      reset_seen && rst_n && (release_count < RESET_PIPE)
      |-> (tready_due || s_axis_tready == '0) && !s_apb_pready)
  else $error("%m: ready high %0d cycles after reset release", $sampled(release_count));

  a_tready_high :
  assert property (@(posedge clk) disable iff (!rst_n) tready_due |-> s_axis_tready == '1)
  else $error("%m: s_axis_tready low out of reset: %b", s_axis_tready);

  // AXI4-STREAM
  for (genvar p = 0; p < P; p++) begin : gen_axis
    a_egress_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> !$isunknown(m_axis_tvalid[p]))
    else $error("%m: egress %0d tvalid unknown", p);

    // The egress runs until cycle L+2 of a reset and is quiet to H+2, which after a short
    // reset lies beyond the cycles with rst_n low.
    a_egress_hold :
    assert property (@(posedge clk) disable iff (!egress_live)
        m_axis_tvalid[p] && !m_axis_tready[p]
        |=> m_axis_tvalid[p] && $stable(m_axis_tdata[p*AW+:AW]) && $stable(m_axis_tlast[p]))
    else $error("%m: egress %0d changed while stalled", p);

    a_ingress_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axis_tvalid[p] && !s_axis_tready[p]
        |=> s_axis_tvalid[p] && $stable(s_axis_tdata[p*AW+:AW]) && $stable(s_axis_tlast[p]))
    else $error("%m: ingress %0d changed while stalled", p);
  end

  // APB
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable)
  else $error("%m: APB setup phase not followed by an access phase");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready
      |=> s_apb_psel && s_apb_penable && $stable(s_apb_paddr) && $stable(s_apb_pwrite)
          && $stable(s_apb_pwdata))
  else $error("%m: APB request changed in a wait state");

  a_apb_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && s_apb_psel && s_apb_penable |-> !$isunknown({s_apb_pready, s_apb_pslverr}))
  else $error("%m: PREADY or PSLVERR unknown in an access phase");

  a_apb_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite |-> !$isunknown(s_apb_prdata))
  else $error("%m: PRDATA unknown on a read");

  // TILE-WINDOW BOUND
  // Cycles are counted from the setup phase to the cycle with PREADY high, both included, so
  // an access without wait states takes two.
  localparam int TILE_BOUND = 256;
  localparam int ELAPSED_W = 10;
  logic [ELAPSED_W-1:0] tile_elapsed;  // cycles of the current transfer before this one

  wire tile_access = s_apb_psel && (s_apb_paddr >= `EUF_RA_TILE_BASE);

  always @(posedge clk) begin
    if (!rst_n || !s_apb_psel || (s_apb_penable && s_apb_pready)) tile_elapsed <= '0;
    else if (tile_elapsed != {ELAPSED_W{1'b1}}) tile_elapsed <= tile_elapsed + 1'b1;
  end

  a_tile_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_access && s_apb_penable |-> tile_elapsed < ELAPSED_W'(TILE_BOUND))
  else $error("%m: tile-window access to 0x%04h not complete within %0d cycles", s_apb_paddr,
              TILE_BOUND);

  // TILE AGREEMENT
  logic [P*CFG_W-1:0] act_cfg;
  logic [P*NV-1:0]    vec_taken;
  logic [P*NV-1:0]    own;
  logic [P*3-1:0]     phase;

  for (genvar t = 0; t < P; t++) begin : gen_tap
    assign act_cfg[t*CFG_W+:CFG_W] = gen_tile[t].u_tile.u_mode.act_cfg;
    assign vec_taken[t*NV+:NV] = gen_tile[t].u_tile.u_mode.obs_vec_taken;
    assign own[t*NV+:NV] = gen_tile[t].u_tile.u_mode.ntf_own;
    assign phase[t*3+:3] = gen_tile[t].u_tile.u_mode.phase;
  end

  logic [NV-1:0] own_or;
  always_comb begin
    own_or = '0;
    for (int t = 0; t < P; t++) own_or = own_or | own[t*NV+:NV];
  end

  // The OR of the own bits loaded in phase 0 is what every tile must take at the end of phase 7.
  // Phase 0 repeats while the tiles sit in the reset pipeline, and the last of those loads.
  logic [NV-1:0] window_or;
  logic          window_valid;
  logic [2:0]    last_phase;
  always @(posedge clk) begin
    last_phase <= phase[2:0];
    if (!rst_n) begin
      window_valid <= 1'b0;
    end else if (phase[2:0] == 3'd0) begin
      window_or <= own_or;
      window_valid <= 1'b1;
    end
  end

  for (genvar t = 1; t < P; t++) begin : gen_agree
    a_same_cfg :
    assert property (@(posedge clk) disable iff (!rst_n)
        act_cfg[t*CFG_W+:CFG_W] == act_cfg[0+:CFG_W])
    else $error("%m: tile %0d active configuration differs from tile 0", t);

    a_same_vector :
    assert property (@(posedge clk) disable iff (!rst_n)
        vec_taken[t*NV+:NV] == vec_taken[0+:NV])
    else $error("%m: tile %0d took another notification vector than tile 0", t);

    a_same_phase :
    assert property (@(posedge clk) disable iff (!rst_n) phase[t*3+:3] == phase[2:0])
    else $error("%m: tile %0d phase differs from tile 0", t);

    a_same_round :
    assert property (@(posedge clk) disable iff (!rst_n)
        gen_tile[t].u_tile.u_mode.round_count == gen_tile[0].u_tile.u_mode.round_count)
    else $error("%m: tile %0d round count differs from tile 0", t);
  end

  for (genvar t = 0; t < P; t++) begin : gen_window
    a_vector_is_or :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_valid && phase[t*3+:3] == 3'd0 && last_phase == 3'd7
        |-> vec_taken[t*NV+:NV] == window_or)
    else $error("%m: tile %0d vector is not the OR of the own bits of the window", t);
  end

  a_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) && $past(rst_n, 3) && $past(rst_n, 4)
      |-> phase[2:0] == $past(phase[2:0]) + 3'd1)
  else $error("%m: phase did not advance by one");

  // CREDITS ON EVERY MESH LINK
  // Link from tile a out of port d into tile b at the opposite port. The link checkers read the
  // control bits of a flit only, so they take no payload and wake on no payload change.
  for (genvar a = 0; a < P; a++) begin : gen_link_tile
    for (genvar d = 0; d < 4; d++) begin : gen_link_dir
      localparam int AX = a % MESH_X;
      localparam int AY = a / MESH_X;
      localparam int BX = (d == 1) ? AX + 1 : ((d == 3) ? AX - 1 : AX);
      localparam int BY = (d == 2) ? AY + 1 : ((d == 0) ? AY - 1 : AY);
      localparam int B = BY * MESH_X + BX;
      localparam int OPP = (d + 2) % 4;
      if (BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y) begin : gen_link
        euf_link_chk #(
            .FLIT_W(0),
            .SEND_W(CNT_W),
            .RECV_W(OCC_W)
        ) u_link_chk (
            .clk               (clk),
            .rst_n             (units_live),
            .flit              (gen_tile[a].u_tile.u_rtr.out_flit[d*LNK_W+:`EUF_LF_CTRL_W]),
            .la                (gen_tile[a].u_tile.u_rtr.out_la[d*LA_W+:LA_W]),
            .credit            (gen_tile[B].u_tile.u_rtr.in_credit[OPP*CR_W+:CR_W]),
            .sender_credits    (gen_tile[a].u_tile.u_rtr.out_credit_count[d*CR_W*CNT_W+:CR_W*CNT_W]),
            .receiver_occupancy(gen_tile[B].u_tile.u_rtr.in_occupancy[OPP*CR_W*OCC_W+:CR_W*OCC_W])
        );

        euf_flit_count_chk u_count_chk (
            .clk  (clk),
            .rst_n(units_live),
            .take (gen_tile[a].u_tile.u_rtr.gen_out[d].u_out.take_all),
            .la   (gen_tile[a].u_tile.u_rtr.out_la[d*LA_W+:LA_W]),
            .flit (gen_tile[a].u_tile.u_rtr.out_flit[d*LNK_W+:`EUF_LF_CTRL_W])
        );
      end else begin : gen_edge
        a_edge_silent :
        assert property (@(posedge clk) disable iff (!rst_n)
            !gen_tile[a].u_tile.u_rtr.out_la[d*LA_W+`EUF_LA_VALID]
            && !gen_tile[a].u_tile.u_rtr.out_flit[d*LNK_W+`EUF_LF_VALID])
        else $error("%m: tile %0d sends off the mesh edge on port %0d", a, d);
      end
    end
  end

  // CREDITS ON THE LOCAL LINKS
  // The injector feeds the local router input. The local output feeds the ejector (VN0), the
  // target (VN1 requests) and, for VN1 responses, the control block at tile 0. Other tiles take
  // a stray response and return its credit in the same cycle, so the flit on the link stands for
  // that credit and the credit is not counted again.
  localparam int PORT_L = 4;

  for (genvar t = 0; t < P; t++) begin : gen_local
    logic [CR_W*CNT_W-1:0] inj_credits;
    logic [     CR_W-1:0] sink_credit;
    logic [CR_W*OCC_W-1:0] sink_occupancy;

    for (genvar c = 0; c < CR_W; c++) begin : gen_inj_count
      assign inj_credits[c*CNT_W+:CNT_W] = CNT_W'(gen_tile[t].u_tile.u_inj.gen_credit[c].u_credit.count);
    end

    assign sink_credit[1:0] = gen_tile[t].u_tile.u_ejc.ej_credit;
    assign sink_credit[2] = gen_tile[t].u_tile.u_tgt.v1_req_credit;
    assign sink_credit[3] = (t == 0) ? u_csr.v1_rsp_credit : 1'b0;
    assign sink_occupancy[0+:2*OCC_W] = '0;
    assign sink_occupancy[2*OCC_W+:OCC_W] = OCC_W'(gen_tile[t].u_tile.u_tgt.u_req_buf.count);
    assign sink_occupancy[3*OCC_W+:OCC_W] = '0;

    euf_link_chk #(
        .FLIT_W(0),
        .SEND_W(CNT_W),
        .RECV_W(OCC_W)
    ) u_inject_chk (
        .clk               (clk),
        .rst_n             (units_live),
        .flit              (gen_tile[t].u_tile.u_inj.loc_flit[`EUF_LF_CTRL_W-1:0]),
        .la                (gen_tile[t].u_tile.u_inj.loc_la),
        .credit            (gen_tile[t].u_tile.u_rtr.in_credit[PORT_L*CR_W+:CR_W]),
        .sender_credits    (inj_credits),
        .receiver_occupancy(gen_tile[t].u_tile.u_rtr.in_occupancy[PORT_L*CR_W*OCC_W+:CR_W*OCC_W])
    );

    euf_flit_count_chk u_inject_count_chk (
        .clk  (clk),
        .rst_n(units_live),
        .take (gen_tile[t].u_tile.u_inj.credit_take),
        .la   (gen_tile[t].u_tile.u_inj.loc_la),
        .flit (gen_tile[t].u_tile.u_inj.loc_flit[`EUF_LF_CTRL_W-1:0])
    );

    euf_link_chk #(
        .FLIT_W(0),
        .SEND_W(CNT_W),
        .RECV_W(OCC_W)
    ) u_eject_chk (
        .clk               (clk),
        .rst_n             (units_live),
        .flit              (gen_tile[t].u_tile.u_rtr.out_flit[PORT_L*LNK_W+:`EUF_LF_CTRL_W]),
        .la                (gen_tile[t].u_tile.u_rtr.out_la[PORT_L*LA_W+:LA_W]),
        .credit            (sink_credit),
        .sender_credits    (gen_tile[t].u_tile.u_rtr.out_credit_count[PORT_L*CR_W*CNT_W+:CR_W*CNT_W]),
        .receiver_occupancy(sink_occupancy)
    );

    // A cell in progress holds the credits of its remaining payload flits.
    wire inj_cell_act = gen_tile[t].u_tile.u_inj.cell_act_reg;
    wire [2:0] inj_cell_flit = gen_tile[t].u_tile.u_inj.cell_flit_reg;
    wire [CNT_W-1:0] inj_cell_credits = inj_credits[gen_tile[t].u_tile.u_inj.cell_vc_reg*CNT_W+:CNT_W];

    a_inj_cell_credits :
    assert property (@(posedge clk) disable iff (!rst_n)
        inj_cell_act |-> inj_cell_flit >= 3'd1 && inj_cell_flit <= 3'd4
        && inj_cell_credits >= 3'd5 - inj_cell_flit)
    else $error("%m: tile %0d cell at flit %0d with %0d credits", t, inj_cell_flit, inj_cell_credits);

    euf_flit_count_chk u_eject_count_chk (
        .clk  (clk),
        .rst_n(units_live),
        .take (gen_tile[t].u_tile.u_rtr.gen_out[PORT_L].u_out.take_all),
        .la   (gen_tile[t].u_tile.u_rtr.out_la[PORT_L*LA_W+:LA_W]),
        .flit (gen_tile[t].u_tile.u_rtr.out_flit[PORT_L*LNK_W+:`EUF_LF_CTRL_W])
    );
  end

endmodule

bind euf_top euf_top_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .FLIT_W(FLIT_W)
) u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr)
);
