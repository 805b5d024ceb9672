// Cover harness of the staging cell job with its inputs narrowed to one group and one read.
`include "euf_defs.vh"
module euf_fml_stg_cell_guide (
    input logic clk,
    input logic rst_n_free,
    input logic  ing_wr_valid,
    input logic [`EUF_STG_WORD_W-1:0] ing_wr_data,
    input logic [   `EUF_GROUP_W-1:0] ing_wr_group,
    input logic [ `EUF_STG_TAG_W-1:0] ing_wr_tag,
    input logic [`EUF_CELL_IDX_W-1:0] ing_wr_cell,
    input logic  ing_wr_word,
    input logic  ing_wr_abort,
    input logic  ing_wr_late,
    input logic  ing_nx_valid,
    input logic [   `EUF_GROUP_W-1:0] ing_nx_group,
    input logic  ing_up,
    input logic  ing_behind,
    input logic  ing_same,
    input logic [   `EUF_GROUP_W-1:0] ing_group,
    input logic [     `EUF_CFG_W-1:0] act_cfg,
    input logic [     `EUF_CFG_W-1:0] pend_cfg,
    input logic  pend_armed,
    input logic  cfg_activate,
    input logic  halted,
    input logic  vec_halt,
    input logic [      `EUF_TS_W-1:0] ptr_ts,
    input logic [   `EUF_GROUP_W-1:0] ptr_group,
    input logic  rnd_start,
    input logic  rnd_end,
    input logic [      `EUF_TS_W-1:0] rnd_ts,
    input logic [   `EUF_GROUP_W-1:0] rnd_group,
    input logic  stg_rd_req,
    input logic [   `EUF_GROUP_W-1:0] stg_rd_group,
    input logic [      `EUF_TS_W-1:0] stg_rd_ts,
    input logic [`EUF_CELL_IDX_W-1:0] stg_rd_cell,
    input logic trk_pick
);

  // NARROWED INPUTS
  // These only remove behaviour, so a trace found here is also a trace of the proof harness.
  // They keep the cover search on one group so that a solver reaches its read after about
  // 130 cycles, the 32 writes of the group at one word per four cycles being most of them.
  logic boot_reg = 1'b1;
  always @(posedge clk) boot_reg <= 1'b0;
  always @(*) begin
    if (!boot_reg) begin
      g_rst : assume (rst_n_free);
    end
    g_no_abort : assume (!ing_wr_abort && !ing_wr_late && !cfg_activate && !halted && !vec_halt);
    g_group : assume (!ing_wr_valid || (ing_wr_group == '0 && ing_wr_tag == '0));
    g_nx : assume (!ing_nx_valid || ing_nx_group == '0);
    g_ptr : assume (ptr_ts == '0 && ptr_group == '0);
    g_read : assume (!stg_rd_req || (stg_rd_group == '0 && stg_rd_ts == '0 && stg_rd_cell == '0));
  end

  euf_fml_sample_stg_cell u_h (.*);
endmodule
