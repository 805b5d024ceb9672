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
  wire [    `EUF_MOVE_W-1:0] ptr_move;
  // verilator lint_off UNUSEDSIGNAL
  wire [ `EUF_STG_SLOTS-1:0] rnd_group_sel;
  // verilator lint_on UNUSEDSIGNAL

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
      .ptr_move(ptr_move),
      .rnd_group_sel(rnd_group_sel),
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

  // POINTER RULES
  // The staging cell job assumes these of the pointer, as the mode checker asserts them
  // (a_ptr_at_decision, a_ptr_round_hold, a_ptr_start_move and a_ptr_move_done). Its rule that
  // a frame move at a start leaves the last group of a frame is not proved here, because the
  // unit wraps from any group past a smaller frame that a commit brings in, and only the
  // ingress's START_TS check keeps such a commit out.
  localparam logic [`EUF_PHASE_W-1:0] LAST_PHASE = '1;

  logic [`EUF_TS_W-1:0] ptr_ts_prev_reg;
  logic [`EUF_GROUP_W-1:0] ptr_group_prev_reg;
  logic prev_valid_reg = 1'b0;
  logic decide_done_reg;  // last cycle was a decision with every done bit set
  logic [2:0] move_gap_reg = 3'd0;
  logic [`EUF_MOVE_W-1:0] move_seen;

  wire ptr_moved = prev_valid_reg
      && ((ptr_ts != ptr_ts_prev_reg) || (ptr_group != ptr_group_prev_reg));

  always @(posedge clk) begin
    ptr_ts_prev_reg <= ptr_ts;
    ptr_group_prev_reg <= ptr_group;
    prev_valid_reg <= rst_n_reg;
    decide_done_reg <= (phase == LAST_PHASE) && (&ntf_vec[P-1:0]);
    if (!rst_n_reg || ptr_moved) begin
      move_gap_reg <= 3'd0;
    end else if (move_gap_reg != 3'd7) begin
      move_gap_reg <= move_gap_reg + 3'd1;
    end
  end

  always @(*) begin
    if ((ptr_ts == ptr_ts_prev_reg) && (ptr_group == ptr_group_prev_reg + 1'b1)) begin
      move_seen = `EUF_MOVE_GROUP;
    end else if ((ptr_group == '0) && (ptr_ts == ptr_ts_prev_reg + 64'd4)) begin
      move_seen = `EUF_MOVE_T4;
    end else if ((ptr_group == '0) && (ptr_ts == ptr_ts_prev_reg + 64'd8)) begin
      move_seen = `EUF_MOVE_T8;
    end else begin
      move_seen = `EUF_MOVE_STAY;
    end
  end

  always @(*) begin
    if (rst_n_reg) begin
      p_ptr_gap : assert ((move_gap_reg == 3'd7) || (move_gap_reg == phase - 1'b1)
          || ((move_gap_reg == phase) && (phase != '0))
          || (!prev_valid_reg && (move_gap_reg == 3'd0) && (phase == '0)));
      if (ptr_moved) begin
        p_ptr_decision : assert (move_gap_reg == 3'd7);
        p_ptr_move_done : assert (decide_done_reg);
      end
      if (rnd_run && !rnd_start) begin
        p_ptr_round_hold : assert (!ptr_moved);
      end
      if (rnd_start) begin
        p_ptr_start_move : assert (prev_valid_reg && (ptr_move != `EUF_MOVE_STAY)
            && (ptr_move == move_seen));
      end
    end
  end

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
