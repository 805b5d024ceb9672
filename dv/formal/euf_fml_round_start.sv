// Round start proof harness: the mode unit with free inputs, under the staging cell checker.
`include "euf_defs.vh"
module euf_fml_round_start #(
    parameter int P = 4
) (
    input logic                       clk,
    input logic                       rst_n_free,
    input logic [     `EUF_CFG_W-1:0] cfg_shadow,
    input logic [P+`EUF_NV_EXTRA-1:0] ntf_vec,
    input logic                       inj_done,
    input logic                       inj_tbl_bad,
    input logic                       stg_have,
    input logic                       stg_wait,
    input logic                       stg_near,
    input logic                       stg_past,
    input logic                       stg_force,
    input logic                       ejc_busy,
    input logic                       ing_start_passed,
    input logic                       ing_start_far,
    input logic                       csr_commit,
    input logic                       csr_halt,
    input logic                       tile_fatal
);

  // RESET
  // The unit starts in reset, and the reset input is free afterwards.
  logic rst_n_reg = 1'b0;

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // DESIGN
  // verilator lint_off UNUSEDSIGNAL
  wire [P+`EUF_NV_EXTRA-1:0] ntf_own;
  wire [   `EUF_PHASE_W-1:0] phase;
  wire                       rnd_run;
  wire [   `EUF_KSLOT_W-1:0] rnd_slot;
  wire                       rnd_end;
  wire [     `EUF_RND_W-1:0] rnd_num;
  wire [     `EUF_CFG_W-1:0] rnd_cfg;
  wire                       rnd_close;
  wire [     `EUF_RND_W-1:0] rnd_close_num;
  wire [     `EUF_CFG_W-1:0] act_cfg;
  wire [     `EUF_CFG_W-1:0] pend_cfg;
  wire                       pend_armed;
  wire                       cfg_activate;
  wire                       commit_win;
  wire                       st_halted;
  wire                       st_commit_taken;
  wire                       st_commit_refused;
  wire                       st_commit_applied;
  wire [               31:0] round_count;
  wire [               31:0] skip_count;
  wire [P+`EUF_NV_EXTRA-1:0] obs_vec_taken;
  // verilator lint_on UNUSEDSIGNAL
  wire                       rnd_start;
  wire [      `EUF_TS_W-1:0] rnd_ts;
  wire [   `EUF_GROUP_W-1:0] rnd_group;
  wire [      `EUF_TS_W-1:0] ptr_ts;
  wire [   `EUF_GROUP_W-1:0] ptr_group;

  euf_mode #(
      .P(P),
      .TILE(0)
  ) u_mode (
      .clk(clk),
      .rst_n(rst_n_reg),
      .cfg_shadow(cfg_shadow),
      .ntf_vec(ntf_vec),
      .ntf_own(ntf_own),
      .phase(phase),
      .inj_done(inj_done),
      .inj_tbl_bad(inj_tbl_bad),
      .stg_have(stg_have),
      .stg_wait(stg_wait),
      .stg_near(stg_near),
      .stg_past(stg_past),
      .stg_force(stg_force),
      .ejc_busy(ejc_busy),
      .ing_start_passed(ing_start_passed),
      .ing_start_far(ing_start_far),
      .csr_commit(csr_commit),
      .csr_halt(csr_halt),
      .tile_fatal(tile_fatal),
      .rnd_run(rnd_run),
      .rnd_slot(rnd_slot),
      .rnd_start(rnd_start),
      .rnd_end(rnd_end),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .rnd_close(rnd_close),
      .rnd_close_num(rnd_close_num),
      .ptr_ts(ptr_ts),
      .ptr_group(ptr_group),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .pend_armed(pend_armed),
      .cfg_activate(cfg_activate),
      .commit_win(commit_win),
      .st_halted(st_halted),
      .st_commit_taken(st_commit_taken),
      .st_commit_refused(st_commit_refused),
      .st_commit_applied(st_commit_applied),
      .round_count(round_count),
      .skip_count(skip_count),
      .obs_vec_taken(obs_vec_taken)
  );

  // STAGING CELL CHECKER
  // Only its round start assumption is kept, as an assertion, by the job script. Its other
  // inputs are tied off.
  euf_stg_track_chk u_chk (
      .clk(clk),
      .rst_n(rst_n_reg),
      .ing_wr_valid(1'b0),
      .ing_wr_data({`EUF_STG_WORD_W{1'b0}}),
      .ing_wr_group({`EUF_GROUP_W{1'b0}}),
      .ing_wr_tag({`EUF_STG_TAG_W{1'b0}}),
      .ing_wr_cell({`EUF_CELL_IDX_W{1'b0}}),
      .ing_wr_word(1'b0),
      .ing_wr_abort(1'b0),
      .ing_nx_valid(1'b0),
      .ing_nx_group({`EUF_GROUP_W{1'b0}}),
      .ptr_ts(ptr_ts),
      .ptr_group(ptr_group),
      .rnd_start(rnd_start),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .stg_rd_req(1'b0),
      .stg_rd_group({`EUF_GROUP_W{1'b0}}),
      .stg_rd_ts({`EUF_TS_W{1'b0}}),
      .stg_rd_cell({`EUF_CELL_IDX_W{1'b0}}),
      .stg_rsp_valid(1'b0),
      .stg_rsp_hit(1'b0),
      .stg_rsp_last(1'b0),
      .stg_rsp_data({`EUF_STG_WORD_W{1'b0}}),
      .taken(1'b0),
      .fml_pick(1'b0),
      .fml_bit(9'd0)
  );

endmodule
