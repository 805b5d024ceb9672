// Clock enables of one tile's ingress, staging, injector and egress units.
`include "euf_defs.vh"

module euf_pwr #(
    parameter P      = 16,
    parameter TILE   = 0,
    parameter HAS_BF = 0
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // CONFIGURATION
    // verilator lint_off UNUSEDSIGNAL
    input wire [`EUF_CFG_W-1:0] act_cfg,  // run, BF_EN, source and egress codes
    input wire [`EUF_CFG_W-1:0] pend_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire pend_armed,

    // UNIT OCCUPANCY
    input wire ing_busy,
    input wire stg_busy,
    input wire inj_busy,
    input wire ejc_busy,
    input wire seq_busy,
    input wire rfi_busy,
    input wire rq_busy,
    input wire tbl_wake,
    // verilator lint_off UNUSEDSIGNAL
    // A tile without the beamformer units leaves their wake lines unread.
    input wire bf_ejc_busy,
    input wire bf_seq_busy,
    // verilator lint_on UNUSEDSIGNAL

    // GATED CLOCKS
    output wire clk_ing,
    output wire clk_stg,
    output wire clk_inj,
    output wire clk_ejc,
    output wire clk_seq,
    output wire clk_rfi,
    output wire clk_rq,
    output wire clk_bf_ejc,
    output wire clk_bf_seq
);

  // PORT MEMBERSHIP
  localparam IN_HALF = (TILE < P / 2);

  `include "euf_cfg_source.vh"

  function egress_member;
    input code;
    begin
      egress_member = (code == `EUF_EGR_FULL) ? 1'b1 : IN_HALF;
    end
  endfunction

  // A stopped configuration clocks nothing. Units that still hold work keep their clock
  // through their busy lines.
  wire act_run = act_cfg[`EUF_CFG_RUN_BIT];
  wire pend_run = pend_armed & pend_cfg[`EUF_CFG_RUN_BIT];
  wire act_source = cfg_source(act_run, act_cfg[`EUF_CFG_SRC_LSB+:2]);
  wire act_egress = act_run & egress_member(act_cfg[`EUF_CFG_EGR_BIT]);
  wire pend_source = cfg_source(pend_run, pend_cfg[`EUF_CFG_SRC_LSB+:2]);
  wire pend_egress = pend_run & egress_member(pend_cfg[`EUF_CFG_EGR_BIT]);
  wire act_bf = act_run & act_cfg[`EUF_CFG_BF_EN_BIT];
  wire pend_bf = pend_run & pend_cfg[`EUF_CFG_BF_EN_BIT];

  // CONFIGURATION ENABLES
  // Both enables are forced on in reset so that every unit sees its synchronous reset.
  reg  source_en_reg;
  reg  egress_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      source_en_reg <= 1'b1;
      egress_en_reg <= 1'b1;
    end else begin
      source_en_reg <= act_source | pend_source;
      egress_en_reg <= act_egress | pend_egress;
    end
  end

  // UNIT ENABLES
  // The busy lines reach the gates without a register, because they carry wake-ups that must
  // clock the unit in the same cycle (ingress beats, schedule writes, VN1 requests, credit
  // returns, arriving flits). Every busy line is driven from flops or tile inputs, so the
  // latch sees a settled value.
  // The ingress takes its membership without the register, because its link timer starts in
  // the first cycle in which the port is a source of the armed pending configuration.
  wire ing_en = !rst_n | act_source | pend_source | ing_busy;
  // Reset also opens every gate in its own cycle, because the registered enables follow one
  // edge late and a unit of an idle tile would otherwise miss a reset of one cycle.
  wire stg_en = !rst_n | source_en_reg | stg_busy;
  wire inj_en = !rst_n | source_en_reg | inj_busy;
  wire ejc_en = !rst_n | egress_en_reg | ejc_busy;
  wire seq_en = !rst_n | egress_en_reg | seq_busy;
  // The channel table answers register accesses at every tile, egress or not, so a table
  // request wakes the detector in its own cycle.
  wire rfi_en = !rst_n | egress_en_reg | rfi_busy | tbl_wake;
  wire rq_en = !rst_n | egress_en_reg | rq_busy;

  // BEAMFORMER UNITS
  // Membership follows BF_EN of the active or armed pending configuration, so a commit that sets
  // BF_EN clocks the units before the first round under it can allocate.
  wire bf_ejc_en;
  wire bf_seq_en;

  generate
    if (HAS_BF != 0) begin : gen_bf_en
      reg bf_en_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          bf_en_reg <= 1'b1;
        end else begin
          bf_en_reg <= act_bf | pend_bf;
        end
      end

      assign bf_ejc_en = !rst_n | bf_en_reg | bf_ejc_busy;
      assign bf_seq_en = !rst_n | bf_en_reg | bf_seq_busy;

      euf_cg u_cg_bf_ejc (
          .clk(clk),
          .en(bf_ejc_en),
          .test_en(test_en),
          .gclk(clk_bf_ejc)
      );

      euf_cg u_cg_bf_seq (
          .clk(clk),
          .en(bf_seq_en),
          .test_en(test_en),
          .gclk(clk_bf_seq)
      );
    end else begin : gen_no_bf_en
      // verilator lint_off UNUSEDSIGNAL
      wire bf_unused = act_bf | pend_bf;
      // verilator lint_on UNUSEDSIGNAL
      assign bf_ejc_en  = 1'b0;
      assign bf_seq_en  = 1'b0;
      assign clk_bf_ejc = 1'b0;
      assign clk_bf_seq = 1'b0;
    end
  endgenerate

  // OBSERVATION
  // verilator lint_off UNUSEDSIGNAL
  wire obs_en_ing = ing_en;
  wire obs_en_stg = stg_en;
  wire obs_en_inj = inj_en;
  wire obs_en_ejc = ejc_en;
  wire obs_en_seq = seq_en;
  wire obs_en_rfi = rfi_en;
  wire obs_en_rq = rq_en;
  wire obs_en_bf_ejc = bf_ejc_en;
  wire obs_en_bf_seq = bf_seq_en;
  // verilator lint_on UNUSEDSIGNAL

  // CLOCK GATES
  euf_cg u_cg_ing (
      .clk(clk),
      .en(ing_en),
      .test_en(test_en),
      .gclk(clk_ing)
  );

  euf_cg u_cg_stg (
      .clk(clk),
      .en(stg_en),
      .test_en(test_en),
      .gclk(clk_stg)
  );

  euf_cg u_cg_inj (
      .clk(clk),
      .en(inj_en),
      .test_en(test_en),
      .gclk(clk_inj)
  );

  euf_cg u_cg_ejc (
      .clk(clk),
      .en(ejc_en),
      .test_en(test_en),
      .gclk(clk_ejc)
  );

  euf_cg u_cg_seq (
      .clk(clk),
      .en(seq_en),
      .test_en(test_en),
      .gclk(clk_seq)
  );

  euf_cg u_cg_rfi (
      .clk(clk),
      .en(rfi_en),
      .test_en(test_en),
      .gclk(clk_rfi)
  );

  euf_cg u_cg_rq (
      .clk(clk),
      .en(rq_en),
      .test_en(test_en),
      .gclk(clk_rq)
  );

endmodule
