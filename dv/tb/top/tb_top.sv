`timescale 1ps / 1ps
`include "euf_defs.vh"

`ifndef EUF_TB_MESH_X
`define EUF_TB_MESH_X 4
`endif
`ifndef EUF_TB_MESH_Y
`define EUF_TB_MESH_Y 4
`endif

module tb_top;

  import euf_tb_pkg::*;

  localparam int MeshX = `EUF_TB_MESH_X;
  localparam int MeshY = `EUF_TB_MESH_Y;
  localparam int P = MeshX * MeshY;
  localparam int NV = P + `EUF_NV_EXTRA;
  localparam int CfgW = `EUF_CFG_W;
  localparam int ResetPipe = 3;
  localparam int WideMax = 8192;

  // CLOCK, 425 MHz
  logic clk = 1'b0;
  always begin
    #1176 clk = 1'b1;
    #1177 clk = 1'b0;
  end

  logic rst_n = 1'b0;
  logic egress_live;  // out of the egress cycles of a reset
  logic units_live;  // out of the cycles in which a reset may discard a cell

  // +TEST_EN=1 holds every clock gate open for the whole run.
  logic test_en = 1'b0;
  initial begin
    int value;
    if ($value$plusargs("TEST_EN=%d", value)) test_en = (value != 0);
    if (test_en) $display("test_en held high, every clock gate open");
  end

  // DUT PORTS
  logic [P*128-1:0] s_axis_tdata;
  logic [    P-1:0] s_axis_tvalid;
  logic [    P-1:0] s_axis_tready;
  logic [    P-1:0] s_axis_tlast;
  logic [P*128-1:0] m_axis_tdata;
  logic [    P-1:0] m_axis_tvalid;
  logic [    P-1:0] m_axis_tready;
  logic [    P-1:0] m_axis_tlast;
  logic             apb_psel;
  logic             apb_penable;
  logic             apb_pwrite;
  logic [     15:0] apb_paddr;
  logic [     31:0] apb_pwdata;
  logic [      3:0] apb_pstrb;
  logic [      2:0] apb_pprot;
  logic [     31:0] apb_prdata;
  logic             apb_pready;
  logic             apb_pslverr;
  logic             irq;

`ifdef EUF_TB_IDEAL
  euf_tb_ideal #(
`else
  euf_top #(
`endif
      .MESH_X(MeshX),
      .MESH_Y(MeshY)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .s_apb_psel   (apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite (apb_pwrite),
      .s_apb_paddr  (apb_paddr),
      .s_apb_pwdata (apb_pwdata),
      .s_apb_pstrb  (apb_pstrb),
      .s_apb_pprot  (apb_pprot),
      .s_apb_prdata (apb_prdata),
      .s_apb_pready (apb_pready),
      .s_apb_pslverr(apb_pslverr),
      .irq          (irq)
  );

  // BUS FUNCTIONAL MODELS
  logic         feng_go = 1'b0;
  logic         feng_abort = 1'b0;
  logic [P-1:0] feng_done;

  for (genvar p = 0; p < P; p++) begin : gen_port
    euf_feng_bfm #(
        .PORT(p)
    ) u_feng (
        .clk          (clk),
        .rst_n        (rst_n),
        .go           (feng_go),
        .abort        (feng_abort),
        .m_axis_tdata (s_axis_tdata[p*128+:128]),
        .m_axis_tvalid(s_axis_tvalid[p]),
        .m_axis_tready(s_axis_tready[p]),
        .m_axis_tlast (s_axis_tlast[p]),
        .done         (feng_done[p])
    );

    euf_xeng_bfm #(
        .PORT(p)
    ) u_xeng (
        .clk          (clk),
        .rst_n        (egress_live),
        .s_axis_tdata (m_axis_tdata[p*128+:128]),
        .s_axis_tvalid(m_axis_tvalid[p]),
        .s_axis_tready(m_axis_tready[p]),
        .s_axis_tlast (m_axis_tlast[p])
    );
  end

  euf_apb_bfm u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_apb_psel   (apb_psel),
      .m_apb_penable(apb_penable),
      .m_apb_pwrite (apb_pwrite),
      .m_apb_paddr  (apb_paddr),
      .m_apb_pwdata (apb_pwdata),
      .m_apb_pstrb  (apb_pstrb),
      .m_apb_pprot  (apb_pprot),
      .m_apb_prdata (apb_prdata),
      .m_apb_pready (apb_pready),
      .m_apb_pslverr(apb_pslverr)
  );

  // OBSERVATION POINTS
  logic [     P-1:0] obs_inj_head;
  logic [  P*16-1:0] obs_inj_tag;
  logic [     P-1:0] obs_ejc_tail;
  logic [  P*16-1:0] obs_ejc_tag;
  logic [  P*NV-1:0] obs_ntf_own;
  logic [  P*NV-1:0] obs_vec_taken;
  logic [   P*3-1:0] obs_phase;
  logic [P*CfgW-1:0] obs_act_cfg;

`ifdef EUF_TB_IDEAL
  assign obs_inj_head = '0;
  assign obs_inj_tag = '0;
  assign obs_ejc_tail = '0;
  assign obs_ejc_tag = '0;
  assign obs_ntf_own = '0;
  assign obs_vec_taken = '0;
  assign obs_phase = '0;
  assign obs_act_cfg = '0;
`else
  for (genvar t = 0; t < P; t++) begin : gen_obs
    assign obs_inj_head[t] = u_dut.gen_tile[t].u_tile.u_inj.obs_head;
    assign obs_inj_tag[t*16+:16] = u_dut.gen_tile[t].u_tile.u_inj.obs_tag;
    assign obs_ejc_tail[t] = u_dut.gen_tile[t].u_tile.u_ejc.obs_tail;
    assign obs_ejc_tag[t*16+:16] = u_dut.gen_tile[t].u_tile.u_ejc.obs_tag;
    assign obs_ntf_own[t*NV+:NV] = u_dut.gen_tile[t].u_tile.u_mode.ntf_own;
    assign obs_vec_taken[t*NV+:NV] = u_dut.gen_tile[t].u_tile.u_mode.obs_vec_taken;
    assign obs_phase[t*3+:3] = u_dut.gen_tile[t].u_tile.u_mode.phase;
    assign obs_act_cfg[t*CfgW+:CfgW] = u_dut.gen_tile[t].u_tile.u_mode.act_cfg;
  end
`endif

  euf_top_mon #(
      .P    (P),
      .NV   (NV),
      .CFG_W(CfgW)
  ) u_mon (
      .clk          (clk),
      .rst_n        (units_live),
      .s_axis_tready(s_axis_tready),
      .inj_head     (obs_inj_head),
      .inj_tag      (obs_inj_tag),
      .ejc_tail     (obs_ejc_tail),
      .ejc_tag      (obs_ejc_tag),
      .ntf_own      (obs_ntf_own),
      .vec_taken    (obs_vec_taken),
      .phase        (obs_phase)
  );

  // POWER OBSERVATION POINTS
  logic [P*`EUF_NPORT-1:0] obs_hop;
  logic [P*`EUF_NPORT-1:0] obs_bypass;
  logic [P*`EUF_NPORT-1:0] obs_buf_en;
  logic [           P-1:0] obs_en_ing;
  logic [           P-1:0] obs_en_stg;
  logic [           P-1:0] obs_en_inj;
  logic [           P-1:0] obs_en_ejc;
  logic [           P-1:0] obs_en_seq;
  logic [           P-1:0] obs_en_rfi;
  logic [           P-1:0] obs_en_rq;
  // Each wide bus is carried at a bound of its own and zero-extended to the monitor's width only
  // where it is compared. Wires of the monitor's width, updated whenever a bus changed, took
  // about an eighth of a full-size run.
  localparam int StgWide = 1024;
  localparam int EjcWide = 2048;
  localparam int SeqWide = 4096;
  localparam int IngWide = 2048;
  wire  [     StgWide-1:0] obs_wide_stg [P];
  wire  [     EjcWide-1:0] obs_wide_ejc [P];
  wire  [     SeqWide-1:0] obs_wide_seq [P];
  wire  [     IngWide-1:0] obs_wide_ing [P];

`ifdef EUF_TB_IDEAL
  assign obs_hop = '0;
  assign obs_bypass = '0;
  assign obs_buf_en = '0;
  assign obs_en_ing = '0;
  assign obs_en_stg = '0;
  assign obs_en_inj = '0;
  assign obs_en_ejc = '0;
  assign obs_en_seq = '0;
  assign obs_en_rfi = '0;
  assign obs_en_rq = '0;
`else
  for (genvar t = 0; t < P; t++) begin : gen_power_obs
    assign obs_hop[t*`EUF_NPORT+:`EUF_NPORT] = u_dut.gen_tile[t].u_tile.u_rtr.obs_hop;
    assign obs_bypass[t*`EUF_NPORT+:`EUF_NPORT] = u_dut.gen_tile[t].u_tile.u_rtr.obs_bypass;
    assign obs_buf_en[t*`EUF_NPORT+:`EUF_NPORT] = u_dut.gen_tile[t].u_tile.u_rtr.obs_buf_en;
    assign obs_en_ing[t] = u_dut.gen_tile[t].u_tile.u_pwr.obs_en_ing;
    assign obs_en_stg[t] = u_dut.gen_tile[t].u_tile.u_pwr.obs_en_stg;
    assign obs_en_inj[t] = u_dut.gen_tile[t].u_tile.u_pwr.obs_en_inj;
    assign obs_en_ejc[t] = u_dut.gen_tile[t].u_tile.u_pwr.obs_en_ejc;
    assign obs_en_seq[t] = u_dut.gen_tile[t].u_tile.u_pwr.obs_en_seq;
    assign obs_en_rfi[t] = u_dut.gen_tile[t].u_tile.u_pwr.obs_en_rfi;
    assign obs_en_rq[t] = u_dut.gen_tile[t].u_tile.u_pwr.obs_en_rq;

    // The wide buses are sampled only for the tiles a test watches. A bus wider than its bound
    // stops the run, so that no bit escapes the count.
    initial begin
      if ($bits(u_dut.gen_tile[t].u_tile.u_stg.obs_ram_in) > StgWide
          || $bits(u_dut.gen_tile[t].u_tile.u_ejc.obs_ram_in) > EjcWide
          || $bits(u_dut.gen_tile[t].u_tile.u_seq.obs_wide) > SeqWide
          || $bits(u_dut.gen_tile[t].u_tile.u_ing.obs_wide) > IngWide
          || StgWide > u_pmon.WIDE_MAX || EjcWide > u_pmon.WIDE_MAX || SeqWide > u_pmon.WIDE_MAX
          || IngWide > u_pmon.WIDE_MAX)
        $fatal(1, "a wide observation bus of tile %0d exceeds its bound", t);
    end

    assign obs_wide_stg[t] = u_dut.gen_tile[t].u_tile.u_stg.obs_ram_in;
    assign obs_wide_ejc[t] = u_dut.gen_tile[t].u_tile.u_ejc.obs_ram_in;
    assign obs_wide_seq[t] = u_dut.gen_tile[t].u_tile.u_seq.obs_wide;
    assign obs_wide_ing[t] = u_dut.gen_tile[t].u_tile.u_ing.obs_wide;
  end

  // One loop over the tiles compares the buses, so that Verilator inlines the comparison once
  // for each bus rather than for each bus of every tile, which gave functions too large to
  // compile.
  always @(posedge clk) begin
    for (int t = 0; t < P; t++) begin
      if (u_pmon.watch_wide[t]) begin
        u_pmon.compare_wide(u_pmon.WideStg, t, WideMax'(obs_wide_stg[t]));
        u_pmon.compare_wide(u_pmon.WideEjc, t, WideMax'(obs_wide_ejc[t]));
        u_pmon.compare_wide(u_pmon.WideSeq, t, WideMax'(obs_wide_seq[t]));
        u_pmon.compare_wide(u_pmon.WideIng, t, WideMax'(obs_wide_ing[t]));
      end
    end
  end
`endif

  euf_power_mon #(
      .P       (P),
      .NPORT   (`EUF_NPORT),
      .WIDE_MAX(WideMax)
  ) u_pmon (
      .clk   (clk),
      .rst_n (rst_n),
      .hop   (obs_hop),
      .bypass(obs_bypass),
      .buf_en(obs_buf_en),
      .en_ing(obs_en_ing),
      .en_stg(obs_en_stg),
      .en_inj(obs_en_inj),
      .en_ejc(obs_en_ejc),
      .en_seq(obs_en_seq),
      .en_rfi(obs_en_rfi),
      .en_rq (obs_en_rq)
  );

  // FUNCTIONAL COVERAGE
`ifndef EUF_TB_IDEAL
  euf_cov_top #(
      .P(P)
  ) u_cov (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .s_apb_psel   (apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite (apb_pwrite),
      .s_apb_paddr  (apb_paddr),
      .s_apb_pwdata (apb_pwdata),
      .s_apb_pstrb  (apb_pstrb),
      .s_apb_pready (apb_pready),
      .s_apb_pslverr(apb_pslverr)
  );
`endif

  // POWER-UP
  // Registers are unknown until the reset has passed the reset pipeline, so assertions start
  // after that many edges of reset.
  initial begin
    $assertoff;
    repeat (ResetPipe + 1) @(posedge clk);
    #1 $asserton;
  end

  // CYCLE COUNT AND WATCHDOG
  longint cycle = 0;
  longint watchdog_limit = 200000;
  string  test_name;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $display("watchdog: %0d blocks still expected, F-engines done %b", euf_scoreboard::pending(P),
               feng_done);
      $fatal(1, "watchdog: test %s hung at cycle %0d", test_name, cycle);
    end
  end

  // RFI RELEASES AND TABLE WRITES
  logic [   P-1:0] obs_rel_fire;
  logic [P*64-1:0] obs_rel_ts;
  logic [P*13-1:0] obs_rel_chan;
  logic            obs_rnd_start;
  logic [     7:0] obs_rnd_num;
  logic [    63:0] obs_rnd_ts;
  logic [     8:0] obs_rnd_group;

`ifdef EUF_TB_IDEAL
  assign obs_rel_fire = '0;
  assign obs_rel_ts = '0;
  assign obs_rel_chan = '0;
  assign obs_rnd_start = 1'b0;
  assign obs_rnd_num = '0;
  assign obs_rnd_ts = '0;
  assign obs_rnd_group = '0;
  initial euf_scoreboard::release_watch = 1'b0;
`else
  assign obs_rnd_start = u_dut.gen_tile[0].u_tile.rnd_start;
  assign obs_rnd_num = u_dut.gen_tile[0].u_tile.rnd_num;
  assign obs_rnd_ts = u_dut.gen_tile[0].u_tile.rnd_ts;
  assign obs_rnd_group = u_dut.gen_tile[0].u_tile.rnd_group;
  for (genvar t = 0; t < P; t++) begin : gen_rel_obs
    assign obs_rel_fire[t] = u_dut.gen_tile[t].u_tile.rel_valid
        & u_dut.gen_tile[t].u_tile.rel_ready;
    assign obs_rel_ts[t*64+:64] = u_dut.gen_tile[t].u_tile.rel_ts;
    assign obs_rel_chan[t*13+:13] = u_dut.gen_tile[t].u_tile.rel_chan;
  end
`endif

  euf_rfi_mon #(
      .P(P)
  ) u_rfi_mon (
      .clk        (clk),
      .rst_n      (rst_n),
      .cycle      (cycle),
      .rel_fire   (obs_rel_fire),
      .rel_ts     (obs_rel_ts),
      .rel_chan   (obs_rel_chan),
      .rnd_start  (obs_rnd_start),
      .rnd_num    (obs_rnd_num),
      .rnd_ts     (obs_rnd_ts),
      .rnd_group  (obs_rnd_group),
      .ejc_tail   (obs_ejc_tail),
      .ejc_tag    (obs_ejc_tag),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  // RESET CYCLES AT THE PORTS
  // Edge L is the first edge that samples rst_n low and edge H the first that samples it high
  // again, each kept as the number of the cycle that ends at it. The interface specification
  // (section Reset) has tready low in cycles L+1 to H+1, PREADY low in L+1 to H+2 and high in
  // H+3 unless a tile-window access was set up in H+2, and egress valid low in L+3 to H+2.
  // Out of those cycles every tready is high.
  longint reset_low_edge = -1;
  longint reset_high_edge = -1;
  logic   reset_last = 1'b0;  // rst_n at the previous edge
  int     reset_port_errors = 0;
  longint reset_cycles_checked = 0;  // cycles with tready expected low
  int     reset_count = 0;
  longint reset_first_take[P];  // cycle of the first ingress beat after H, counted from H
  logic   reset_tile_setup = 1'b0;  // tile-window access set up in the previous cycle
  logic [P-1:0] reset_stalled;  // egress tvalid high and tready low in cycle L
  logic [3:0] reset_valid_trace[P];  // egress tvalid in cycles L to L+3, L in bit 0

  // Egress cycles L to H+2 belong to blocks that the reset abandoned, so the X-engines skip them.
  assign egress_live = (rst_n === 1'b1) && (reset_low_edge < 0 || reset_high_edge > reset_low_edge)
      && (cycle > reset_high_edge + 2);

  // The units run to edge L+1 and are in reset to edge H+1, so a cell seen in cycles L to H+1
  // may be cut by the reset, and the cell monitor starts afresh after them.
  assign units_live = (rst_n === 1'b1) && (reset_low_edge < 0 || reset_high_edge > reset_low_edge)
      && (cycle > reset_high_edge + 1);

  function automatic void reset_port_error(string what);
    reset_port_errors++;
    if (reset_port_errors <= 5) $display("%0t cycle %0d: %s", $time, cycle, what);
  endfunction

  // The first edges only load the reset, so the check starts once the pipeline is full. The
  // first edge checked stands for edge L of the reset at power-up.
  wire reset_on = (reset_low_edge > reset_high_edge);
  wire tready_low = reset_on || (cycle <= reset_high_edge + 1);
  wire pready_low = reset_on || (cycle <= reset_high_edge + 2);
  wire pready_due = !reset_on && (cycle == reset_high_edge + 3) && !reset_tile_setup;
  wire tvalid_low = (cycle >= reset_low_edge + 3) && (reset_on || cycle <= reset_high_edge + 2);

  always @(posedge clk) begin
    reset_tile_setup <= (apb_psel === 1'b1) && (apb_paddr >= `EUF_RA_TILE_BASE);
    reset_last <= rst_n;
    if (cycle > longint'(ResetPipe)) begin
      if (rst_n !== 1'b1 && (reset_last === 1'b1 || reset_low_edge < 0)) begin
        reset_low_edge <= cycle;
        reset_count <= reset_count + 1;
        reset_stalled <= m_axis_tvalid & ~m_axis_tready;
        for (int p = 0; p < P; p++) reset_valid_trace[p] <= {3'b000, m_axis_tvalid[p] === 1'b1};
      end else if (reset_low_edge >= 0 && cycle - reset_low_edge inside {[1 : 3]}) begin
        for (int p = 0; p < P; p++)
          reset_valid_trace[p][cycle-reset_low_edge] <= (m_axis_tvalid[p] === 1'b1);
      end
      if (rst_n === 1'b1 && reset_last !== 1'b1) begin
        reset_high_edge <= cycle;
        for (int p = 0; p < P; p++) reset_first_take[p] <= -1;
      end
    end
    if (reset_low_edge >= 0) begin
      if (tready_low) begin
        reset_cycles_checked <= reset_cycles_checked + 1;
        if (s_axis_tready !== '0) reset_port_error($sformatf("tready %b in a reset", s_axis_tready));
      end else if (s_axis_tready !== {P{1'b1}}) begin
        reset_port_error($sformatf("tready %b out of reset", s_axis_tready));
      end
      if (pready_low && apb_pready !== 1'b0) reset_port_error("PREADY high in a reset");
`ifndef EUF_TB_IDEAL
      // The stand-in answers only in an access and has no egress timing.
      if (pready_due && apb_pready !== 1'b1) reset_port_error("PREADY low in cycle H+3");
      if (tvalid_low && m_axis_tvalid !== '0)
        reset_port_error($sformatf("egress tvalid %b in cycles L+3 to H+2", m_axis_tvalid));
`endif
      for (int p = 0; p < P; p++) begin
        if (reset_high_edge > reset_low_edge && reset_first_take[p] < 0
            && s_axis_tvalid[p] === 1'b1 && s_axis_tready[p] === 1'b1)
          reset_first_take[p] <= cycle - reset_high_edge;
      end
    end
  end

  // THROUGHPUT WINDOW
  bit     measure_window = 1'b0;
  longint window_cycles = 0;
  longint ingress_beats[P];
  longint egress_beats[P];

  always @(posedge clk) begin
    if (measure_window) begin
      window_cycles <= window_cycles + 1;
      for (int p = 0; p < P; p++) begin
        if (s_axis_tvalid[p] && s_axis_tready[p]) ingress_beats[p] <= ingress_beats[p] + 1;
        if (m_axis_tvalid[p] && m_axis_tready[p]) egress_beats[p] <= egress_beats[p] + 1;
      end
    end
  end

  `include "euf_top_tests.svh"
  `include "euf_top_egress_tests.svh"

endmodule
