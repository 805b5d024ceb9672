// Proof harness of the VN1 response sinks of the 2x2 array: the local output split of every tile
// and the response port of tiles 1 to 3.
`include "euf_defs.vh"
module euf_fml_rsp (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        test_en,
    input logic [      4*`EUF_AXIS_W-1:0] s_axis_tdata,
    input logic [                    3:0] s_axis_tvalid,
    input logic [                    3:0] s_axis_tlast,
    input logic [                    3:0] m_axis_tready,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [                   15:0] s_apb_paddr,
    input logic [                   31:0] s_apb_pwdata,
    input logic [                    3:0] s_apb_pstrb,
    input logic [                    2:0] s_apb_pprot
);

  localparam int P = 4;
  localparam int FLIT_W = 64;  // narrowest flit of the specification
  localparam int CTRL_W = `EUF_LF_CTRL_W;
  localparam int LNK_W = CTRL_W + FLIT_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CR_W = `EUF_CR_W;
  localparam int RSP_W = CTRL_W + `EUF_V1_W;
  localparam int PORT_L = 4;
  localparam int VN1_VC1 = 3;

  // DESIGN
  // The job script keeps the glue of the top and the tiles and cuts every unit to free outputs,
  // so the router's local output is constrained only by the sender side of its link contract.
  // verilator lint_off UNUSEDSIGNAL
  wire [4*`EUF_AXIS_W-1:0] m_axis_tdata;
  wire [              3:0] m_axis_tvalid;
  wire [              3:0] m_axis_tlast;
  wire [              3:0] s_axis_tready;
  wire [             31:0] s_apb_prdata;
  wire                     s_apb_pready;
  wire                     s_apb_pslverr;
  wire                     irq;
  // verilator lint_on UNUSEDSIGNAL

  euf_top #(
      .MESH_X(2),
      .MESH_Y(2),
      .STG_BYTES(8192),
      .FLIT_W(FLIT_W)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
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
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  // LOCAL OUTPUTS
  wire [LNK_W-1:0] local_flit[P];
  wire [LA_W-1:0] local_la[P];
  wire [CR_W-1:0] local_credit[P];
  wire [LNK_W-1:0] ej_flit[P];
  wire [LNK_W-1:0] tgt_flit[P];
  wire [RSP_W-1:0] rsp_flit[P];
  wire [P-1:0] rsp_credit;
  wire [P-1:0] tile_rst_n;

  for (genvar t = 0; t < P; t++) begin : gen_tile
    assign local_flit[t] = u_top.gen_tile[t].u_tile.rtr_out_flit[PORT_L*LNK_W+:LNK_W];
    assign local_la[t] = u_top.gen_tile[t].u_tile.rtr_out_la[PORT_L*LA_W+:LA_W];
    assign local_credit[t] = u_top.gen_tile[t].u_tile.rtr_out_credit[PORT_L*CR_W+:CR_W];
    assign ej_flit[t] = u_top.gen_tile[t].u_tile.ej_flit;
    assign tgt_flit[t] = u_top.gen_tile[t].u_tile.tgt_flit;
    assign rsp_flit[t] = u_top.tile_v1_rsp_flit[t*RSP_W+:RSP_W];
    assign rsp_credit[t] = u_top.tile_v1_rsp_credit[t];
    assign tile_rst_n[t] = u_top.tile_rst_n[t];
  end

  // ENVIRONMENT
  // Reset is low for the first three cycles, so every reset pipe has flushed, and free after.
  logic [1:0] boot_reg = 2'd0;

  always @(posedge clk) begin
    if (boot_reg != 2'd3) boot_reg <= boot_reg + 2'd1;
  end

  always @(*) begin
    if (boot_reg != 2'd3) assume (!rst_n);
  end

  // CHECKS
  for (genvar t = 0; t < P; t++) begin : gen_check
    wire rsp_on = local_flit[t][`EUF_LF_VALID] && local_flit[t][`EUF_LF_VN] && local_flit[t][`EUF_LF_VC];
    wire ej_on = local_flit[t][`EUF_LF_VALID] && !local_flit[t][`EUF_LF_VN];
    wire tgt_on = local_flit[t][`EUF_LF_VALID] && local_flit[t][`EUF_LF_VN] && !local_flit[t][`EUF_LF_VC];

    // A response on the local output reaches the response port with its control bits and
    // packet, and neither the ejector nor the target sees it.
    always @(*) begin
      rsp_split : assert ((rsp_flit[t][`EUF_LF_VALID] == rsp_on)
          && (rsp_flit[t][RSP_W-1:1] == local_flit[t][RSP_W-1:1])
          && (ej_flit[t][`EUF_LF_VALID] == ej_on) && (tgt_flit[t][`EUF_LF_VALID] == tgt_on));
      rsp_credit_routed : assert (local_credit[t][VN1_VC1] == rsp_credit[t]);
    end

    if (t != 0) begin : gen_sink
      // Tiles 1 to 3 have no control block, and their response port returns the credit of every
      // response in its arrival cycle.
      logic reset_seen_reg = 1'b0;

      always @(posedge clk) begin
        if (!tile_rst_n[t]) reset_seen_reg <= 1'b1;
      end

      wire live = reset_seen_reg;
      wire [LA_W-1:0] la_rsp = local_la[t] & {LA_W{local_la[t][`EUF_LA_VN] && local_la[t][`EUF_LA_VC]}};
      wire [`EUF_CR_W*3-1:0] owed;
      // verilator lint_off UNUSEDSIGNAL
      wire [1:0] open;
      wire [7:0] pkt_dest;
      // verilator lint_on UNUSEDSIGNAL

      euf_fml_link_contract #(
          .SEND_ASSERT(1'b0),
          .RECV_ASSERT(1'b1),
          .VCS(4'b1000)
      ) u_contract (
          .clk(clk),
          .rst_n(tile_rst_n[t]),
          .live(live),
          .la(la_rsp),
          .flit(rsp_flit[t][CTRL_W-1:0]),
          .flit_dest(rsp_flit[t][CTRL_W+:4]),
          .credit({rsp_credit[t], 3'b000}),
          .owed(owed),
          .open(open),
          .pkt_dest(pkt_dest)
      );

      always @(posedge clk) begin
        if (live) begin
          rsp_credit_per_flit : assert (rsp_credit[t] == rsp_flit[t][`EUF_LF_VALID]);
          receiver_occupancy : assert (owed[VN1_VC1*3+:3] == 3'd0);
        end
      end
    end
  end

endmodule
