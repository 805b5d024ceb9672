// Formal harness of the 2x2 array with a legal port environment.
`include "euf_defs.vh"
module euf_formal_top (
    input logic          rst_n_free,
    input logic [4*128-1:0] f_tdata,
    input logic [    4-1:0] f_tvalid,
    input logic [    4-1:0] f_tlast,
    input logic [    4-1:0] x_tready,
    input logic          apb_psel,
    input logic          apb_penable,
    input logic          apb_pwrite,
    input logic [  15:0] apb_paddr,
    input logic [  31:0] apb_pwdata,
    input logic [   3:0] apb_pstrb,
    input logic [   2:0] apb_pprot
);

  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int P = MESH_X * MESH_Y;
  localparam int STG_BYTES = 8192;  // smallest staging the specification allows
  localparam int FLIT_W = 256;
  localparam int AW = `EUF_AXIS_W;
  localparam int BOOT_CYCLES = 3;
  localparam logic [4:0] CBLK_MIN = 5'd2;  // 1,024 channels

  // CLOCK
  // The clock gates need the clock as a signal, so the proof steps on a global clock and the
  // design clock toggles on every step, two steps to a cycle.
  logic clk;

  euf_formal_clock u_clock (.clk(clk));

  // RESET
  // The array starts in reset. After BOOT_CYCLES the reset input is free.
  logic [1:0] boot_reg = 2'd0;
  wire boot_done = (boot_reg == BOOT_CYCLES[1:0]);

  always @(posedge clk) begin
    if (!boot_done) boot_reg <= boot_reg + 2'd1;
  end

  // PORT REGISTERS
  // The free inputs reach the array through registers on the design clock, so they change
  // only at clock edges, as the outputs of the F-engine, X-engine and APB models would.
  logic          rst_n_reg = 1'b0;
  logic [P*AW-1:0] s_tdata_reg;
  logic [   P-1:0] s_tvalid_reg = '0;
  logic [   P-1:0] s_tlast_reg;
  logic [   P-1:0] m_tready_reg;
  logic          psel_reg = 1'b0;
  logic          penable_reg = 1'b0;
  logic          pwrite_reg;
  logic [  15:0] paddr_reg;
  logic [  31:0] pwdata_reg;
  logic [   3:0] pstrb_reg;
  logic [   2:0] pprot_reg;

  always @(posedge clk) begin
    rst_n_reg    <= boot_done & rst_n_free;
    s_tdata_reg  <= f_tdata;
    s_tvalid_reg <= f_tvalid;
    s_tlast_reg  <= f_tlast;
    m_tready_reg <= x_tready;
    psel_reg     <= apb_psel;
    penable_reg  <= apb_penable;
    pwrite_reg   <= apb_pwrite;
    paddr_reg    <= apb_paddr;
    pwdata_reg   <= apb_pwdata;
    pstrb_reg    <= apb_pstrb;
    pprot_reg    <= apb_pprot;
  end

  // DESIGN
  wire [P*AW-1:0] m_tdata;
  wire [   P-1:0] m_tvalid;
  wire [   P-1:0] m_tlast;
  wire [   P-1:0] s_tready;
  wire [    31:0] prdata;
  wire            pready;
  wire            pslverr;
  wire            irq;

  euf_top #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .STG_BYTES(STG_BYTES),
      .FLIT_W(FLIT_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n_reg),
      .test_en(1'b0),
      .s_axis_tdata(s_tdata_reg),
      .s_axis_tvalid(s_tvalid_reg),
      .s_axis_tready(s_tready),
      .s_axis_tlast(s_tlast_reg),
      .m_axis_tdata(m_tdata),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready_reg),
      .m_axis_tlast(m_tlast),
      .m_axis_bf_tdata(),
      .m_axis_bf_tvalid(),
      .m_axis_bf_tready(1'b1),
      .m_axis_bf_tlast(),
      .s_apb_psel(psel_reg),
      .s_apb_penable(penable_reg),
      .s_apb_pwrite(pwrite_reg),
      .s_apb_paddr(paddr_reg),
      .s_apb_pwdata(pwdata_reg),
      .s_apb_pstrb(pstrb_reg),
      .s_apb_pprot(pprot_reg),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .irq(irq)
  );

  // AXI4-STREAM INGRESS
  // tvalid is low in reset, and a beat stays on the port unchanged until it is taken.
  wire rst_n_next = boot_done && rst_n_free;

  for (genvar p = 0; p < P; p++) begin : gen_axis
    always @(posedge clk) begin
      if (!rst_n_next) begin
        assume (!f_tvalid[p]);
      end
      if (s_tvalid_reg[p] && !s_tready[p] && rst_n_reg && rst_n_next) begin
        assume (f_tvalid[p]);
        assume (f_tdata[p*AW+:AW] == s_tdata_reg[p*AW+:AW]);
        assume (f_tlast[p] == s_tlast_reg[p]);
      end
    end
  end

  // APB4
  // A transfer is a setup phase and one or more access phases with the request held until
  // PREADY. CTRL writes keep the channel count at its smallest value.
  wire apb_idle = !psel_reg;
  wire apb_setup = psel_reg && !penable_reg;
  wire apb_wait = psel_reg && penable_reg && !pready;

  always @(posedge clk) begin
    if (!rst_n_next) begin
      assume (!apb_psel);
    end
    assume (!apb_penable || apb_psel);
    if (apb_idle) begin
      assume (!apb_penable);
    end
    if ((apb_setup || apb_wait) && rst_n_reg && rst_n_next) begin
      assume (apb_psel && apb_penable);
      assume (apb_pwrite == pwrite_reg);
      assume (apb_paddr == paddr_reg);
      assume (apb_pwdata == pwdata_reg);
      assume (apb_pstrb == pstrb_reg);
      assume (apb_pprot == pprot_reg);
    end
    if (psel_reg && penable_reg && pready) begin
      assume (!apb_penable);
    end
    if (apb_psel && apb_pwrite && apb_paddr == `EUF_RA_CTRL) begin
      assume (apb_pwdata[`EUF_CTRL_CBLK_LSB+:5] == CBLK_MIN);
    end
  end

  // CHECKS LIVE
  // Checks run from the second cycle after the tiles leave reset. All tiles and the control
  // block share one reset depth, so tile 0 stands for all of them. The reset pipelines start
  // unknown, so checks wait until the tiles have been in reset.
  wire tile_rst_n = u_dut.tile_rst_n[0];
  logic reset_seen_reg = 1'b0;
  logic tile_rst_n_last_reg = 1'b0;

  always @(posedge clk) begin
    if (!tile_rst_n) reset_seen_reg <= 1'b1;
    tile_rst_n_last_reg <= tile_rst_n;
  end

  wire live = tile_rst_n && tile_rst_n_last_reg && reset_seen_reg;

  // Helpers for the induction: the start-up reset holds rst_n low, and the reset pipelines of
  // the tiles and the control block, all fed by rst_n, agree once it has filled them.
  always @(posedge clk) begin
    if (!boot_done) begin
      boot_in_reset : assert (!rst_n_reg);
    end
  end

  for (genvar t = 0; t < P; t++) begin : gen_reset_pipe
    always @(posedge clk) begin
      if (boot_reg >= 2'd2) begin
        reset_pipes_agree : assert (u_dut.gen_tile[t].u_rst.stage_reg == u_dut.u_rst_csr.stage_reg);
      end
    end
  end

`ifdef EUF_FORMAL_CREDITS
`include "euf_formal_credits.svh"
`endif
`ifdef EUF_FORMAL_ORDER
`include "euf_formal_order.svh"
`endif

endmodule
