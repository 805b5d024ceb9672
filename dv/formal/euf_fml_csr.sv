// Proof harness of the control block of the 2x2 array, as the VN1 response receiver of tile 0.
`include "euf_defs.vh"
module euf_fml_csr (
    input logic                                clk,
    input logic                                rst_n_free,
    input logic                                s_apb_psel,
    input logic                                s_apb_penable,
    input logic                                s_apb_pwrite,
    input logic [                        15:0] s_apb_paddr,
    input logic [                        31:0] s_apb_pwdata,
    input logic [                         3:0] s_apb_pstrb,
    input logic [                         2:0] s_apb_pprot,
    input logic                                st_halted,
    input logic                                st_commit_taken,
    input logic                                st_commit_refused,
    input logic                                st_commit_applied,
    input logic [                        31:0] round_count,
    input logic [                        31:0] skip_count,
    input logic [               `EUF_TS_W-1:0] ptr_ts,
    input logic [            `EUF_GROUP_W-1:0] ptr_group,
    input logic [              `EUF_CFG_W-1:0] act_cfg,
    input logic                                v1_req_ready,
    input logic [               `EUF_LA_W-1:0] la,
    input logic [`EUF_LF_CTRL_W+`EUF_V1_W-1:0] v1_rsp_flit,
    input logic [            4*`EUF_IRQ_W-1:0] ev_irq
);

  localparam int P = 4;
  localparam int CTRL_W = `EUF_LF_CTRL_W;

  // RESET
  // The control block and tile 0 take the array reset through equal pipes, so they share one
  // reset, which a_csr_reset_shared checks in every top-level test.
  logic rst_n_reg = 1'b0;

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // DESIGN
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;
  wire [`EUF_CFG_W-1:0] cfg_bus;
  wire commit_req;
  wire halt_req;
  wire v1_req_valid;
  wire [`EUF_V1_W-1:0] v1_req_data;
  wire v1_rsp_credit;

  euf_csr #(
      .P(P),
      .MESH_X(2)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n_reg),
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
      .irq(irq),
      .cfg_bus(cfg_bus),
      .commit_req(commit_req),
      .halt_req(halt_req),
      .st_halted(st_halted),
      .st_commit_taken(st_commit_taken),
      .st_commit_refused(st_commit_refused),
      .st_commit_applied(st_commit_applied),
      .round_count(round_count),
      .skip_count(skip_count),
      .ptr_ts(ptr_ts),
      .ptr_group(ptr_group),
      .act_cfg(act_cfg),
      .v1_req_valid(v1_req_valid),
      .v1_req_data(v1_req_data),
      .v1_req_ready(v1_req_ready),
      .v1_rsp_flit(v1_rsp_flit),
      .v1_rsp_credit(v1_rsp_credit),
      .ev_irq(ev_irq)
  );

  // CHECKS LIVE
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_reg) reset_seen_reg <= 1'b1;
  end

  wire live = reset_seen_reg;

  always @(posedge clk) begin
    if (!reset_seen_reg) begin
      boot_in_reset : assert (!rst_n_reg);
    end
  end

  // LINK CONTRACT
  // The control block sees the VN1 response VC of the local output of tile 0.
  wire [`EUF_CR_W*3-1:0] owed;
  wire [1:0] open;
  wire [7:0] pkt_dest;

  euf_fml_link_contract #(
      .SEND_ASSERT(1'b0),
      .RECV_ASSERT(1'b1),
      .VCS(4'b1000)
  ) u_contract (
      .clk(clk),
      .rst_n(rst_n_reg),
      .live(live),
      .la(la),
      .flit(v1_rsp_flit[CTRL_W-1:0]),
      .flit_dest(v1_rsp_flit[CTRL_W+:4]),
      .credit({v1_rsp_credit, 3'b000}),
      .owed(owed),
      .open(open),
      .pkt_dest(pkt_dest)
  );

  // The control block has no buffer, so its credit on the wire is what it owes.
  always @(posedge clk) begin
    if (live) begin
      receiver_occupancy : assert (3'(v1_rsp_credit) == owed[3*3+:3]);
    end
  end

endmodule
