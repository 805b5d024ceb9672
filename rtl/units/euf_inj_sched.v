// Shadow, pending and active schedule tables of one injector.
`include "euf_defs.vh"

module euf_inj_sched #(
    parameter P    = 16,
    parameter TILE = 0
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        sched_wr_en,
    input  wire [                 `EUF_CELL_IDX_W-1:0] sched_wr_idx,
    input  wire [                 `EUF_CELL_IDX_W-1:0] sched_wr_val,
    input  wire                                        commit_win,
    input  wire                                        cfg_activate,
    output wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_shadow,
    output wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_pending,
    output wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_active,
    output wire                                        tbl_bad
);

  localparam ENTRY_W = `EUF_CELL_IDX_W;
  localparam TBL_W = `EUF_ROUND_SLOTS * ENTRY_W;

  // RESET TABLE
  // The 4x4 array leaves reset with the reference schedule. Smaller arrays take the rotation
  // j = (TILE + k) mod 16, which already keeps one cell per link and slot at 2x2.
  `include "euf_ref_sched.vh"

  wire [TBL_W-1:0] tbl_rst;

  genvar g;
  generate
    if (P == `EUF_ROUND_SLOTS) begin : gen_rst_ref
      assign tbl_rst = REF_SCHED_4X4[TILE*TBL_W+:TBL_W];
    end else begin : gen_rst_rot
      for (g = 0; g < `EUF_ROUND_SLOTS; g = g + 1) begin : gen_rst
        localparam integer ENTRY_I = (TILE + g) % `EUF_ROUND_SLOTS;
        assign tbl_rst[g*ENTRY_W+:ENTRY_W] = ENTRY_I[ENTRY_W-1:0];
      end
    end
  endgenerate

  reg     [           TBL_W-1:0] shadow_reg;
  reg     [           TBL_W-1:0] pending_reg;
  reg     [           TBL_W-1:0] active_reg;

  reg     [           TBL_W-1:0] shadow_next;
  reg     [`EUF_ROUND_SLOTS-1:0] seen;
  integer                        k;

  // SHADOW WRITE
  always @(*) begin
    shadow_next = shadow_reg;
    if (sched_wr_en) begin
      shadow_next[sched_wr_idx*ENTRY_W+:ENTRY_W] = sched_wr_val;
    end
  end

  // PERMUTATION CHECK
  // The flag is decoded from the shadow without a register, so it never depends on the gated
  // clock running after a write.
  always @(*) begin
    seen = {`EUF_ROUND_SLOTS{1'b0}};
    for (k = 0; k < `EUF_ROUND_SLOTS; k = k + 1) begin
      seen = seen | ({{(`EUF_ROUND_SLOTS - 1) {1'b0}}, 1'b1} << shadow_reg[k*ENTRY_W+:ENTRY_W]);
    end
  end

  // TABLES
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg  <= tbl_rst;
      pending_reg <= tbl_rst;
      active_reg  <= tbl_rst;
    end else begin
      shadow_reg <= shadow_next;
      if (commit_win) begin
        pending_reg <= shadow_reg;
      end
      if (cfg_activate) begin
        active_reg <= pending_reg;
      end
    end
  end

  assign sched_shadow  = shadow_reg;
  assign sched_pending = pending_reg;
  assign sched_active  = active_reg;
  assign tbl_bad       = ~&seen;

endmodule
