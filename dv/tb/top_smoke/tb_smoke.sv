// Smoke test of the 2x2 array: reset, central registers, tile windows over VN1 and a commit.
`include "euf_defs.vh"

module tb_smoke;

  parameter MESH_X = 2;
  parameter MESH_Y = 2;
  localparam P = MESH_X * MESH_Y;
  localparam STG_BYTES = 65536;
  localparam FLIT_W = 256;
  localparam RESET_CYCLES = 12;
  localparam APB_TIMEOUT = 200;
  localparam COMMIT_TIMEOUT = 400;

  // RESET SCHEDULE
  // The 4x4 array leaves reset with the reference schedule, the 2x2 array with the rotation.
  `include "euf_ref_sched.svh"

  function automatic logic [31:0] reset_entry(input int tile, input int k);
    return (P == 16) ? 32'(RefSched[tile][k]) : 32'((tile + k) % 16);
  endfunction

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [P*`EUF_AXIS_W-1:0] s_axis_tdata;
  logic [P-1:0] s_axis_tvalid;
  logic [P-1:0] s_axis_tready;
  logic [P-1:0] s_axis_tlast;
  logic [P*`EUF_AXIS_W-1:0] m_axis_tdata;
  logic [P-1:0] m_axis_tvalid;
  logic [P-1:0] m_axis_tready;
  logic [P-1:0] m_axis_tlast;
  logic [`EUF_AXIS_W-1:0] m_axis_bf_tdata;
  logic m_axis_bf_tvalid;
  logic m_axis_bf_tlast;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  euf_top #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .STG_BYTES(STG_BYTES),
      .FLIT_W(FLIT_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(1'b0),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_bf_tdata(m_axis_bf_tdata),
      .m_axis_bf_tvalid(m_axis_bf_tvalid),
      .m_axis_bf_tready(1'b1),
      .m_axis_bf_tlast(m_axis_bf_tlast),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(3'b000),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .irq(irq)
  );

  // SCOREBOARD
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // BF_EN stays clear here, so the beamformer port never offers a beat.
  int bf_beats = 0;
  always @(posedge clk) if (m_axis_bf_tvalid !== 1'b0 && cycle > 4) bf_beats <= bf_beats + 1;

  int errors = 0;
  int checks = 0;

  task automatic expect_eq(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%08h, expected 0x%08h", what, got, want);
    end
  endtask

  // APB DRIVER
  // Signals change on the falling edge and are sampled on the rising edge.
  int last_wait;

  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata, output logic err);
    int cycles;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'd0;
    pstrb   = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    cycles  = 0;
    @(posedge clk);
    while (pready !== 1'b1) begin
      cycles++;
      if (cycles > APB_TIMEOUT) begin
        $fatal(1, "APB access to 0x%04h never completed", addr);
      end
      @(posedge clk);
    end
    rdata     = prdata;
    err       = pslverr;
    last_wait = cycles;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata, output logic err);
    apb_access(1'b0, addr, 32'd0, 4'h0, rdata, err);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, output logic err);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, strobe, unused, err);
  endtask

  // read and check data and error
  task automatic check_read(input string what, input logic [15:0] addr, input logic [31:0] want,
                            input logic want_err);
    logic [31:0] rdata;
    logic err;
    apb_read(addr, rdata, err);
    expect_eq({what, " error"}, {31'd0, err}, {31'd0, want_err});
    if (!want_err) begin
      expect_eq(what, rdata, want);
    end
  endtask

  task automatic check_write(input string what, input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe, input logic want_err);
    logic err;
    apb_write(addr, data, strobe, err);
    expect_eq({what, " error"}, {31'd0, err}, {31'd0, want_err});
  endtask

  // Polls STATUS until the masked bits are all set (want_set) or all clear.
  task automatic wait_status(input logic [31:0] mask, input logic want_set, input string what,
                             output logic [31:0] status);
    logic err;
    int polls;
    polls = 0;
    do begin
      apb_read(`EUF_RA_STATUS, status, err);
      polls++;
      if (polls > COMMIT_TIMEOUT) begin
        $fatal(1, "%s, STATUS 0x%08h", what, status);
      end
    end while (want_set ? ((status & mask) != mask) : ((status & mask) != 32'd0));
  endtask

  function automatic logic [15:0] tile_addr(input int tile, input logic [7:0] offset);
    return `EUF_RA_TILE_BASE + 16'(tile * 16'h100) + {8'd0, offset};
  endfunction

  // TEST SEQUENCE
  localparam logic [31:0] CTRL_RUN = 32'h1 << `EUF_CTRL_RUN_BIT;
  localparam logic [31:0] CBLK_4 = 32'd4 << `EUF_CTRL_CBLK_LSB;
  localparam logic [31:0] CBLK_1 = 32'd1 << `EUF_CTRL_CBLK_LSB;
  localparam logic [31:0] CMD_COMMIT = 32'h1 << `EUF_CMD_COMMIT_BIT;
  localparam logic [31:0] SRC_HALF = 32'(`EUF_SRC_HALF) << `EUF_CTRL_SRC_LSB;
  localparam logic [31:0] EGR_HALF = 32'(`EUF_EGR_HALF) << `EUF_CTRL_EGR_BIT;
  localparam logic [31:0] CMD_HALT = 32'h1 << `EUF_CMD_HALT_BIT;
  localparam logic [31:0] ST_HALTED = 32'h1 << `EUF_ST_HALTED_BIT;
  localparam logic [31:0] IRQ_HALTED = 32'h1 << `EUF_IRQ_HALTED;
  localparam logic [31:0] ST_PENDING = 32'h1 << `EUF_ST_PENDING_BIT;
  localparam logic [31:0] ST_RUNNING = 32'h1 << `EUF_ST_RUNNING_BIT;
  localparam logic [31:0] ST_REFUSED = 32'h1 << `EUF_ST_REFUSED_BIT;
  localparam logic [31:0] ST_APPLIED = 32'h1 << `EUF_ST_APPLIED_BIT;
  localparam logic [31:0] IRQ_APPLIED = 32'h1 << `EUF_IRQ_APPLIED;
  localparam logic [31:0] IRQ_REFUSED = 32'h1 << `EUF_IRQ_REFUSED;

  logic [31:0] rdata;
  logic err;

  initial begin
    s_axis_tdata = '0;
    s_axis_tvalid = '0;
    s_axis_tlast = '0;
    m_axis_tready = '1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'd0;
    pwdata = 32'd0;
    pstrb = 4'h0;

    // reset: once the pipeline has carried it in, nothing is ready
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    expect_eq("tready in reset", {28'd0, s_axis_tready}, 32'd0);
    expect_eq("pready in reset", {31'd0, pready}, 32'd0);
    rst_n = 1'b1;

    // The first access starts in the first cycle the control block is out of reset.
    @(posedge dut.csr_rst_n);
    check_read("ID first cycle", `EUF_RA_ID, `EUF_ID_VALUE, 1'b0);
    expect_eq("tready after reset", {28'd0, s_axis_tready}, {28'd0, {P{1'b1}}});
    expect_eq("pready after reset", {31'd0, pready}, 32'd1);

    // central registers
    check_read("CTRL reset", `EUF_RA_CTRL, `EUF_CTRL_RST, 1'b0);
    check_write("CTRL write", `EUF_RA_CTRL, CTRL_RUN | CBLK_4, 4'hf, 1'b0);
    check_read("CTRL readback", `EUF_RA_CTRL, CTRL_RUN | CBLK_4, 1'b0);
    check_write("CTRL illegal channel count", `EUF_RA_CTRL, CBLK_1, 4'hf, 1'b1);
    check_read("CTRL kept", `EUF_RA_CTRL, CTRL_RUN | CBLK_4, 1'b0);
    check_read("DRAIN reset", `EUF_RA_DRAIN, {16'd0, `EUF_DRAIN_RST}, 1'b0);
    check_write("DRAIN low lane", `EUF_RA_DRAIN, 32'hA5A5_0012, 4'h1, 1'b0);
    check_read("DRAIN lane merge", `EUF_RA_DRAIN, 32'h0000_0012, 1'b0);
    check_write("DRAIN restore", `EUF_RA_DRAIN, {16'd0, `EUF_DRAIN_RST}, 4'hf, 1'b0);
    check_write("ID write", `EUF_RA_ID, 32'd0, 4'hf, 1'b1);
    check_read("undefined central", 16'h0800, 32'd0, 1'b1);
    check_read("unaligned", `EUF_RA_CTRL + 16'd1, 32'd0, 1'b1);

    // tile windows over VN1
    check_read("tile 0 cells sent", tile_addr(0, `EUF_TA_CELLS_SENT), 32'd0, 1'b0);
    checks++;
    if (last_wait == 0) begin
      errors++;
      $error("tile 0 read completed without a VN1 round trip");
    end
    check_read("tile 3 late", tile_addr(P - 1, `EUF_TA_LATE), 32'd0, 1'b0);
    $display("tb_smoke: tile %0d read waited %0d cycles", P - 1, last_wait);
    check_read("tile 3 undefined offset", tile_addr(P - 1, 8'hF0), 32'd0, 1'b1);
    check_read("tile 1 schedule entry 2", tile_addr(1, `EUF_TA_SCHED + 8'd8), reset_entry(1, 2),
               1'b0);
    check_write("tile 1 schedule rewrite", tile_addr(1, `EUF_TA_SCHED + 8'd8), reset_entry(1, 2),
                4'hf, 1'b0);
    check_read("tile 1 schedule readback", tile_addr(1, `EUF_TA_SCHED + 8'd8), reset_entry(1, 2),
               1'b0);
    check_read("absent tile", tile_addr(P, `EUF_TA_CELLS_SENT), 32'd0, 1'b1);

    // commit from idle
    check_write("IRQ enable", `EUF_RA_IRQ_ENABLE, IRQ_APPLIED, 4'hf, 1'b0);
    check_write("CTRL run", `EUF_RA_CTRL, `EUF_CTRL_RST | CTRL_RUN, 4'hf, 1'b0);
    check_write("commit", `EUF_RA_CMD, CMD_COMMIT, 4'hf, 1'b0);
    check_write("commit while pending", `EUF_RA_CMD, CMD_COMMIT, 4'hf, 1'b1);
    check_write("shadow while pending", `EUF_RA_DRAIN, 32'd200, 4'hf, 1'b1);
    check_write("link timeout while pending", `EUF_RA_LTO, 32'd77, 4'hf, 1'b1);
    check_write("schedule while pending", tile_addr(1, `EUF_TA_SCHED), 32'd1, 4'hf, 1'b1);

    wait_status(ST_PENDING, 1'b0, "commit never resolved", rdata);
    expect_eq("STATUS applied", rdata & (ST_APPLIED | ST_REFUSED), ST_APPLIED);
    expect_eq("STATUS running", rdata & ST_RUNNING, ST_RUNNING);
    check_read("DRAIN untouched by refused write", `EUF_RA_DRAIN, {16'd0, `EUF_DRAIN_RST}, 1'b0);
    check_read("tile 1 schedule untouched", tile_addr(1, `EUF_TA_SCHED), reset_entry(1, 0), 1'b0);
    check_read("ACTIVE", `EUF_RA_ACTIVE, `EUF_CTRL_RST | CTRL_RUN, 1'b0);
    check_read("IRQ_STATUS", `EUF_RA_IRQ_STATUS, IRQ_APPLIED, 1'b0);
    repeat (2) @(posedge clk);
    expect_eq("irq raised", {31'd0, irq}, 32'd1);
    check_write("IRQ clear", `EUF_RA_IRQ_STATUS, IRQ_APPLIED, 4'hf, 1'b0);
    check_read("IRQ_STATUS cleared", `EUF_RA_IRQ_STATUS, 32'd0, 1'b0);
    repeat (2) @(posedge clk);
    expect_eq("irq dropped", {31'd0, irq}, 32'd0);

    // halt
    check_write("halt", `EUF_RA_CMD, CMD_HALT, 4'hf, 1'b0);
    wait_status(ST_HALTED, 1'b1, "halt never seen", rdata);
    expect_eq("STATUS halted, not running", rdata & (ST_HALTED | ST_RUNNING), ST_HALTED);
    check_read("IRQ_STATUS halted", `EUF_RA_IRQ_STATUS, IRQ_HALTED, 1'b0);

    // half the sources and egress ports, committed on the halted fabric
    check_write("CTRL half", `EUF_RA_CTRL, `EUF_CTRL_RST | CTRL_RUN | SRC_HALF | EGR_HALF, 4'hf,
                1'b0);
    check_write("commit half", `EUF_RA_CMD, CMD_COMMIT, 4'hf, 1'b0);
    wait_status(ST_PENDING, 1'b0, "commit never resolved", rdata);
    expect_eq("half applied", rdata & (ST_APPLIED | ST_REFUSED | ST_RUNNING),
              ST_APPLIED | ST_RUNNING);
    check_read("ACTIVE half", `EUF_RA_ACTIVE, `EUF_CTRL_RST | CTRL_RUN | SRC_HALF | EGR_HALF, 1'b0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    expect_eq("active tile enables", {
              28'd0,
              dut.gen_tile[0].u_tile.u_pwr.stg_en,
              dut.gen_tile[0].u_tile.u_pwr.inj_en,
              dut.gen_tile[0].u_tile.u_pwr.ejc_en,
              dut.gen_tile[0].u_tile.u_pwr.seq_en
              }, 32'hf);
    expect_eq("idle tile enables", {
              29'd0,
              dut.gen_tile[P-1].u_tile.u_pwr.stg_en,
              dut.gen_tile[P-1].u_tile.u_pwr.ejc_en,
              dut.gen_tile[P-1].u_tile.u_pwr.seq_en
              }, 32'h0);
    check_read("idle tile window", tile_addr(P - 1, `EUF_TA_CELLS_RECV), 32'd0, 1'b0);

    // a write reaches only its own register
    check_write("IRQ_ENABLE", `EUF_RA_IRQ_ENABLE, 32'h5, 4'hf, 1'b0);
    check_write("DRAIN", `EUF_RA_DRAIN, 32'h11, 4'hf, 1'b0);
    check_read("IRQ_ENABLE kept", `EUF_RA_IRQ_ENABLE, 32'h5, 1'b0);
    check_read("LTO kept through a refused write", `EUF_RA_LTO, {16'd0, `EUF_LTO_RST}, 1'b0);
    check_write("IRQ_ENABLE off", `EUF_RA_IRQ_ENABLE, 32'h0, 4'hf, 1'b0);

    // a refused commit clears the applied status: tile 1's shadow table repeats an entry
    check_write("duplicate schedule entry", tile_addr(1, `EUF_TA_SCHED), 32'd2, 4'hf, 1'b0);
    check_write("commit with a bad table", `EUF_RA_CMD, CMD_COMMIT, 4'hf, 1'b0);
    wait_status(ST_PENDING, 1'b0, "commit never resolved", rdata);
    expect_eq("bad table refused", rdata & (ST_APPLIED | ST_REFUSED), ST_REFUSED);
    check_read("ACTIVE unchanged", `EUF_RA_ACTIVE, `EUF_CTRL_RST | CTRL_RUN | SRC_HALF | EGR_HALF,
               1'b0);
    check_read("IRQ_STATUS refused", `EUF_RA_IRQ_STATUS, IRQ_APPLIED | IRQ_HALTED | IRQ_REFUSED,
               1'b0);

    expect_eq("beamformer port silent with BF_EN clear", bf_beats, 32'd0);
    $display("tb_smoke: %0d cycles", cycle);
    $display("tb_smoke: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_smoke failed");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (20000) @(posedge clk);
    $fatal(1, "tb_smoke watchdog expired");
  end

endmodule
