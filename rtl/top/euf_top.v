// Tile array with its mesh links, notification links, control block and reset tree.
`include "euf_defs.vh"

module euf_top #(
    parameter MESH_X    = 4,
    parameter MESH_Y    = 4,
    parameter STG_BYTES = 65536,
    parameter FLIT_W    = 256,
    parameter BF_TILE   = (MESH_X * MESH_Y == 4) ? 1 : 5  // below P/2
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // INGRESS STREAMS
    input  wire [MESH_X*MESH_Y*`EUF_AXIS_W-1:0] s_axis_tdata,
    input  wire [            MESH_X*MESH_Y-1:0] s_axis_tvalid,
    output wire [            MESH_X*MESH_Y-1:0] s_axis_tready,
    input  wire [            MESH_X*MESH_Y-1:0] s_axis_tlast,

    // EGRESS STREAMS
    output wire [MESH_X*MESH_Y*`EUF_AXIS_W-1:0] m_axis_tdata,
    output wire [            MESH_X*MESH_Y-1:0] m_axis_tvalid,
    input  wire [            MESH_X*MESH_Y-1:0] m_axis_tready,
    output wire [            MESH_X*MESH_Y-1:0] m_axis_tlast,

    // BEAMFORMER STREAM
    output wire [`EUF_AXIS_W-1:0] m_axis_bf_tdata,
    output wire                   m_axis_bf_tvalid,
    input  wire                   m_axis_bf_tready,
    output wire                   m_axis_bf_tlast,

    // APB4
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire irq
);

  // GEOMETRY AND WIDTHS
  localparam P = MESH_X * MESH_Y;
  localparam NV = P + `EUF_NV_EXTRA;
  localparam LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam LA_W = `EUF_LA_W;
  localparam CR_W = `EUF_CR_W;
  localparam RSP_W = `EUF_LF_CTRL_W + `EUF_V1_W;
  localparam CFG_W = `EUF_CFG_W;
  localparam IRQ_W = `EUF_IRQ_W;
  localparam NDIR = 4;
  localparam RST_STAGES = 2;

  // TILE NETS
  // verilator lint_off UNUSEDSIGNAL
  // Link outputs that face the mesh edge stay open, and only tile 0 reports its mode status.
  wire [  P*NDIR*LNK_W-1:0] tile_out_flit;
  wire [   P*NDIR*LA_W-1:0] tile_out_la;
  wire [   P*NDIR*CR_W-1:0] tile_in_credit;
  wire [             P-1:0] tile_rst_n;
  wire [             P-1:0] tile_tready;
  wire                      csr_pready;
  wire [             P-1:0] tile_halted;
  wire [             P-1:0] tile_commit_taken;
  wire [             P-1:0] tile_commit_refused;
  wire [             P-1:0] tile_commit_applied;
  wire [          P*32-1:0] tile_round_count;
  wire [          P*32-1:0] tile_skip_count;
  wire [   P*`EUF_TS_W-1:0] tile_ptr_ts;
  wire [P*`EUF_GROUP_W-1:0] tile_ptr_group;
  wire [       P*CFG_W-1:0] tile_act_cfg;
  wire [             P-1:0] tile_v1_req_ready;
  wire [ P*`EUF_AXIS_W-1:0] tile_bf_tdata;  // tied low away from BF_TILE
  wire [             P-1:0] tile_bf_tvalid;
  wire [             P-1:0] tile_bf_tlast;
  // verilator lint_on UNUSEDSIGNAL
  wire [  P*NDIR*LNK_W-1:0] tile_in_flit;
  wire [   P*NDIR*LA_W-1:0] tile_in_la;
  wire [   P*NDIR*CR_W-1:0] tile_out_credit;
  wire [          P*NV-1:0] tile_node;
  wire [       P*RSP_W-1:0] tile_v1_rsp_flit;
  wire [             P-1:0] tile_v1_rsp_credit;
  wire [       P*IRQ_W-1:0] tile_ev_irq;

  // CONTROL BLOCK NETS
  wire                      csr_rst_n;
  wire [         CFG_W-1:0] cfg_bus;
  wire                      commit_req;
  wire                      halt_req;
  wire                      v1_req_valid;
  wire [     `EUF_V1_W-1:0] v1_req_data;
  wire                      v1_rsp_credit;

  // RESET TREE
  // Every tile and the control block get their own copy of the same depth, so all of them leave
  // reset in the same cycle.
  euf_rst_pipe #(
      .STAGES(RST_STAGES)
  ) u_rst_csr (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(csr_rst_n)
  );

  // CONTROL BLOCK
  euf_csr #(
      .P(P),
      .MESH_X(MESH_X)
  ) u_csr (
      .clk(clk),
      .rst_n(csr_rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(csr_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .cfg_bus(cfg_bus),
      .commit_req(commit_req),
      .halt_req(halt_req),
      .st_halted(tile_halted[0]),
      .st_commit_taken(tile_commit_taken[0]),
      .st_commit_refused(tile_commit_refused[0]),
      .st_commit_applied(tile_commit_applied[0]),
      .round_count(tile_round_count[0+:32]),
      .skip_count(tile_skip_count[0+:32]),
      .ptr_ts(tile_ptr_ts[0+:`EUF_TS_W]),
      .ptr_group(tile_ptr_group[0+:`EUF_GROUP_W]),
      .act_cfg(tile_act_cfg[0+:CFG_W]),
      .v1_req_valid(v1_req_valid),
      .v1_req_data(v1_req_data),
      .v1_req_ready(tile_v1_req_ready[0]),
      .v1_rsp_flit(tile_v1_rsp_flit[0+:RSP_W]),
      .v1_rsp_credit(v1_rsp_credit),
      .ev_irq(tile_ev_irq)
  );

  // TILE ARRAY
  genvar t;
  genvar d;
  generate
    for (t = 0; t < P; t = t + 1) begin : gen_tile
      localparam integer X = t % MESH_X;
      localparam integer Y = t / MESH_X;

      // neighbour tile and the port it faces us with, per router port N, E, S, W
      localparam integer NB_N = t - MESH_X;
      localparam integer NB_E = t + 1;
      localparam integer NB_S = t + MESH_X;
      localparam integer NB_W = t - 1;
      localparam HAS_N = (Y > 0);
      localparam HAS_E = (X < MESH_X - 1);
      localparam HAS_S = (Y < MESH_Y - 1);
      localparam HAS_W = (X > 0);

      for (d = 0; d < NDIR; d = d + 1) begin : gen_link
        localparam HAS = (d == 0) ? HAS_N : (d == 1) ? HAS_E : (d == 2) ? HAS_S : HAS_W;
        localparam integer NB = (d == 0) ? NB_N : (d == 1) ? NB_E : (d == 2) ? NB_S : NB_W;
        localparam integer OPP = (d + 2) % NDIR;
        localparam integer HERE = t * NDIR + d;
        localparam integer THERE = HAS ? (NB * NDIR + OPP) : 0;

        if (HAS) begin : gen_inner
          assign tile_in_flit[HERE*LNK_W+:LNK_W] = tile_out_flit[THERE*LNK_W+:LNK_W];
          assign tile_in_la[HERE*LA_W+:LA_W] = tile_out_la[THERE*LA_W+:LA_W];
          assign tile_out_credit[HERE*CR_W+:CR_W] = tile_in_credit[THERE*CR_W+:CR_W];
        end else begin : gen_edge
          assign tile_in_flit[HERE*LNK_W+:LNK_W] = {LNK_W{1'b0}};
          assign tile_in_la[HERE*LA_W+:LA_W] = {LA_W{1'b0}};
          assign tile_out_credit[HERE*CR_W+:CR_W] = {CR_W{1'b0}};
        end
      end

      // notification links
      wire [NV-1:0] from_n;
      wire [NV-1:0] from_e;
      wire [NV-1:0] from_s;
      wire [NV-1:0] from_w;

      if (HAS_N) begin : gen_ntf_n
        assign from_n = tile_node[NB_N*NV+:NV];
      end else begin : gen_ntf_n_edge
        assign from_n = {NV{1'b0}};
      end
      if (HAS_E) begin : gen_ntf_e
        assign from_e = tile_node[NB_E*NV+:NV];
      end else begin : gen_ntf_e_edge
        assign from_e = {NV{1'b0}};
      end
      if (HAS_S) begin : gen_ntf_s
        assign from_s = tile_node[NB_S*NV+:NV];
      end else begin : gen_ntf_s_edge
        assign from_s = {NV{1'b0}};
      end
      if (HAS_W) begin : gen_ntf_w
        assign from_w = tile_node[NB_W*NV+:NV];
      end else begin : gen_ntf_w_edge
        assign from_w = {NV{1'b0}};
      end

      // control port, used at tile 0 only
      // Tiles other than 0 never receive VN1 responses, but a stray one is still taken and its
      // credit returned so that the local output cannot block.
      wire ctl_commit;
      wire ctl_halt;
      wire ctl_req_valid;
      wire [`EUF_V1_W-1:0] ctl_req_data;

      if (t == 0) begin : gen_ctl
        assign ctl_commit = commit_req;
        assign ctl_halt = halt_req;
        assign ctl_req_valid = v1_req_valid;
        assign ctl_req_data = v1_req_data;
        assign tile_v1_rsp_credit[t] = v1_rsp_credit;
      end else begin : gen_no_ctl
        assign ctl_commit = 1'b0;
        assign ctl_halt = 1'b0;
        assign ctl_req_valid = 1'b0;
        assign ctl_req_data = {`EUF_V1_W{1'b0}};
        assign tile_v1_rsp_credit[t] = tile_v1_rsp_flit[t*RSP_W+`EUF_LF_VALID];
      end

      euf_rst_pipe #(
          .STAGES(RST_STAGES)
      ) u_rst (
          .clk(clk),
          .rst_n_in(rst_n),
          .rst_n_out(tile_rst_n[t])
      );

      euf_tile #(
          .P(P),
          .MESH_X(MESH_X),
          .TILE(t),
          .STG_BYTES(STG_BYTES),
          .FLIT_W(FLIT_W),
          .BF_TILE(BF_TILE)
      ) u_tile (
          .clk(clk),
          .rst_n(tile_rst_n[t]),
          .test_en(test_en),
          .s_axis_tdata(s_axis_tdata[t*`EUF_AXIS_W+:`EUF_AXIS_W]),
          .s_axis_tvalid(s_axis_tvalid[t]),
          .s_axis_tready(tile_tready[t]),
          .s_axis_tlast(s_axis_tlast[t]),
          .m_axis_tdata(m_axis_tdata[t*`EUF_AXIS_W+:`EUF_AXIS_W]),
          .m_axis_tvalid(m_axis_tvalid[t]),
          .m_axis_tready(m_axis_tready[t]),
          .m_axis_tlast(m_axis_tlast[t]),
          .m_axis_bf_tdata(tile_bf_tdata[t*`EUF_AXIS_W+:`EUF_AXIS_W]),
          .m_axis_bf_tvalid(tile_bf_tvalid[t]),
          .m_axis_bf_tready(m_axis_bf_tready),
          .m_axis_bf_tlast(tile_bf_tlast[t]),
          .link_in_flit(tile_in_flit[t*NDIR*LNK_W+:NDIR*LNK_W]),
          .link_in_la(tile_in_la[t*NDIR*LA_W+:NDIR*LA_W]),
          .link_in_credit(tile_in_credit[t*NDIR*CR_W+:NDIR*CR_W]),
          .link_out_flit(tile_out_flit[t*NDIR*LNK_W+:NDIR*LNK_W]),
          .link_out_la(tile_out_la[t*NDIR*LA_W+:NDIR*LA_W]),
          .link_out_credit(tile_out_credit[t*NDIR*CR_W+:NDIR*CR_W]),
          .ntf_node(tile_node[t*NV+:NV]),
          .ntf_from_n(from_n),
          .ntf_from_e(from_e),
          .ntf_from_s(from_s),
          .ntf_from_w(from_w),
          .cfg_bus(cfg_bus),
          .commit_req(ctl_commit),
          .halt_req(ctl_halt),
          .st_halted(tile_halted[t]),
          .st_commit_taken(tile_commit_taken[t]),
          .st_commit_refused(tile_commit_refused[t]),
          .st_commit_applied(tile_commit_applied[t]),
          .round_count(tile_round_count[t*32+:32]),
          .skip_count(tile_skip_count[t*32+:32]),
          .ptr_ts(tile_ptr_ts[t*`EUF_TS_W+:`EUF_TS_W]),
          .ptr_group(tile_ptr_group[t*`EUF_GROUP_W+:`EUF_GROUP_W]),
          .act_cfg(tile_act_cfg[t*CFG_W+:CFG_W]),
          .v1_req_valid(ctl_req_valid),
          .v1_req_data(ctl_req_data),
          .v1_req_ready(tile_v1_req_ready[t]),
          .v1_rsp_flit(tile_v1_rsp_flit[t*RSP_W+:RSP_W]),
          .v1_rsp_credit(tile_v1_rsp_credit[t]),
          .ev_irq(tile_ev_irq[t*IRQ_W+:IRQ_W])
      );
    end
  endgenerate

  // BEAMFORMER PORT
  // Valid comes from the sequencer's register at BF_TILE, so it follows the reset cycles of the
  // egress valid outputs and needs no gate here.
  assign m_axis_bf_tdata  = tile_bf_tdata[BF_TILE*`EUF_AXIS_W+:`EUF_AXIS_W];
  assign m_axis_bf_tvalid = tile_bf_tvalid[BF_TILE];
  assign m_axis_bf_tlast  = tile_bf_tlast[BF_TILE];

  // READY IN RESET
  // Both ready outputs come from registers, so no output depends on an input in the same cycle.
  // A port closes in the cycle after the first edge that samples rst_n low, one edge before
  // the units see reset through their pipeline. It opens again in the cycle after the second
  // edge that samples rst_n high, when the units have left reset.
  reg ports_arm_reg;  // rst_n at the last edge
  reg ports_open_reg;

  always @(posedge clk) begin
    ports_arm_reg  <= rst_n;
    ports_open_reg <= rst_n && ports_arm_reg;
  end

  assign s_axis_tready = tile_tready & {P{ports_open_reg}};
  assign s_apb_pready  = csr_pready & ports_open_reg;

endmodule
