`include "euf_defs.vh"

// Clock enables of the beamformer ejector and sequencer at BF_TILE and at another tile, from
// BF_EN of the active and the armed pending configuration, run and the units' busy lines.
module tb_pwr;

  localparam int P = 16;
  localparam int CfgW = `EUF_CFG_W;
  localparam int Cycles = 6000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("%0t %s", $time, what);
    end
  endtask

  // STIMULUS
  logic rst_n;
  logic test_en;
  logic [CfgW-1:0] act_cfg;
  logic [CfgW-1:0] pend_cfg;
  logic pend_armed;
  logic bf_ejc_busy;
  logic bf_seq_busy;

  // BF_TILE AND ANOTHER TILE
  wire clk_bf_ejc[2];
  wire clk_bf_seq[2];

  for (genvar i = 0; i < 2; i++) begin : gen_dut
    /* verilator lint_off PINCONNECTEMPTY */
    euf_pwr #(
        .P(P),
        .TILE(5),
        .HAS_BF(1 - i)
    ) u_pwr (
        .clk(clk),
        .rst_n(rst_n),
        .test_en(test_en),
        .act_cfg(act_cfg),
        .pend_cfg(pend_cfg),
        .pend_armed(pend_armed),
        .ing_busy(1'b0),
        .stg_busy(1'b0),
        .inj_busy(1'b0),
        .ejc_busy(1'b0),
        .seq_busy(1'b0),
        .rfi_busy(1'b0),
        .rq_busy(1'b0),
        .tbl_wake(1'b0),
        .bf_ejc_busy(bf_ejc_busy),
        .bf_seq_busy(bf_seq_busy),
        .clk_ing(),
        .clk_stg(),
        .clk_inj(),
        .clk_ejc(),
        .clk_seq(),
        .clk_rfi(),
        .clk_rq(),
        .clk_bf_ejc(clk_bf_ejc[i]),
        .clk_bf_seq(clk_bf_seq[i])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  function automatic logic [CfgW-1:0] make_cfg(bit run, bit bf_en);
    logic [CfgW-1:0] c;
    c = '0;
    c[`EUF_CFG_RUN_BIT] = run;
    c[`EUF_CFG_CBLK_LSB+:5] = 5'd2;
    c[`EUF_CFG_BF_EN_BIT] = bf_en;
    c[`EUF_CFG_BF_HI_LSB+:13] = 13'h1FFF;
    return c;
  endfunction

  // MODEL
  // The units are members while the active configuration, or the armed pending one, runs with
  // BF_EN set, one cycle after it does. A busy line clocks its unit in its own cycle, and
  // reset opens both gates.
  bit member_q;
  bit test_en_q;
  int gated_edges[2];
  int open_edges[2];
  int armed_only;  // cycles with membership from the pending configuration alone

  wire member = (act_cfg[`EUF_CFG_RUN_BIT] && act_cfg[`EUF_CFG_BF_EN_BIT])
      || (pend_armed && pend_cfg[`EUF_CFG_RUN_BIT] && pend_cfg[`EUF_CFG_BF_EN_BIT]);

  always @(posedge clk) begin
    member_q <= rst_n ? member : 1'b1;
  end

  // The gated clock rises with clk only where the enable was high while clk was low.
  bit ejc_expect;
  bit seq_expect;
  bit started = 1'b0;

  always @(negedge clk) begin
    started <= 1'b1;
    ejc_expect = !rst_n || member_q || bf_ejc_busy || test_en;
    seq_expect = !rst_n || member_q || bf_seq_busy || test_en;
  end

  always @(posedge clk) begin
    #0.1;
    if (started) begin
      check(clk_bf_ejc[0] === ejc_expect, $sformatf("BF_TILE ejector clock %b, expected %b",
                                                  clk_bf_ejc[0], ejc_expect));
      check(clk_bf_seq[0] === seq_expect, $sformatf("BF_TILE sequencer clock %b, expected %b",
                                                  clk_bf_seq[0], seq_expect));
      check(clk_bf_ejc[1] === 1'b0 && clk_bf_seq[1] === 1'b0,
            "clocks at a tile without the units");
      check(gen_dut[1].u_pwr.obs_en_bf_ejc === 1'b0 && gen_dut[1].u_pwr.obs_en_bf_seq === 1'b0,
            "enables at a tile without the units");
      if (clk_bf_ejc[0] === 1'b1) open_edges[0]++;
      else gated_edges[0]++;
      if (clk_bf_seq[0] === 1'b1) open_edges[1]++;
      else gated_edges[1]++;
    end
  end

  // TEST SEQUENCE
  task automatic set_cfgs(bit act_run, bit act_bf, bit pend_run, bit pend_bf, bit armed);
    @(negedge clk);
    act_cfg = make_cfg(act_run, act_bf);
    pend_cfg = make_cfg(pend_run, pend_bf);
    pend_armed = armed;
  endtask

  initial begin
    rst_n = 1'b0;
    test_en = 1'b0;
    bf_ejc_busy = 1'b0;
    bf_seq_busy = 1'b0;
    act_cfg = make_cfg(1'b0, 1'b0);
    pend_cfg = make_cfg(1'b0, 1'b0);
    pend_armed = 1'b0;
    armed_only = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // directed: off, active, armed pending only, pending not armed, run clear, busy alone
    set_cfgs(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    repeat (20) @(negedge clk);
    set_cfgs(1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
    repeat (20) @(negedge clk);
    set_cfgs(1'b1, 1'b0, 1'b1, 1'b1, 1'b1);
    repeat (20) @(negedge clk);
    set_cfgs(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
    repeat (20) @(negedge clk);
    set_cfgs(1'b0, 1'b1, 1'b0, 1'b1, 1'b1);
    repeat (20) @(negedge clk);
    bf_ejc_busy = 1'b1;
    repeat (5) @(negedge clk);
    bf_ejc_busy = 1'b0;
    bf_seq_busy = 1'b1;
    repeat (5) @(negedge clk);
    bf_seq_busy = 1'b0;
    test_en = 1'b1;
    repeat (5) @(negedge clk);
    test_en = 1'b0;

    // random, with a reset of one cycle now and then
    for (int i = 0; i < Cycles; i++) begin
      @(negedge clk);
      if ($urandom_range(99) < 10) begin
        act_cfg = make_cfg($urandom_range(3) != 0, $urandom_range(1));
        pend_cfg = make_cfg($urandom_range(3) != 0, $urandom_range(1));
        pend_armed = $urandom_range(1);
      end
      bf_ejc_busy = ($urandom_range(99) < 15);
      bf_seq_busy = ($urandom_range(99) < 15);
      rst_n = ($urandom_range(999) >= 3);
      if (!(act_cfg[`EUF_CFG_RUN_BIT] && act_cfg[`EUF_CFG_BF_EN_BIT]) && member) armed_only++;
    end
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    $display("BF_TILE ejector clock: %0d edges open, %0d gated; sequencer %0d and %0d",
             open_edges[0], gated_edges[0], open_edges[1], gated_edges[1]);
    check(gated_edges[0] > 100 && open_edges[0] > 100, "the ejector gate both opened and closed");
    check(armed_only > 50, $sformatf("%0d cycles of membership from the armed pending alone",
                                     armed_only));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
