// Sample proof harness of the staging: every read is answered once, in order, on time.
`include "euf_defs.vh"
module euf_fml_sample_stg (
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
    input logic [    `EUF_MOVE_W-1:0] ptr_move,
    input logic  rnd_start,
    input logic  rnd_end,
    input logic [      `EUF_TS_W-1:0] rnd_ts,
    input logic [   `EUF_GROUP_W-1:0] rnd_group,
    input logic  stg_rd_req,
    input logic [   `EUF_GROUP_W-1:0] stg_rd_group,
    input logic [      `EUF_TS_W-1:0] stg_rd_ts,
    input logic [`EUF_CELL_IDX_W-1:0] stg_rd_cell
);

  localparam int P = 4;
  localparam int STG_BYTES = 8192;  // smallest staging of the specification

  // RESET
  // The staging starts in reset, and the reset input is free afterwards.
  logic rst_n_reg = 1'b0;

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // DESIGN
  wire  stg_rsp_valid;
  wire  stg_rsp_hit;
  wire  stg_rsp_last;
  wire [`EUF_STG_WORD_W-1:0] stg_rsp_data;
  wire  stg_have;
  wire  stg_wait;
  wire  stg_near;
  wire  stg_past;
  wire  stg_force;
  wire  ev_late;
  wire  ev_overflow;
  wire  busy;

  euf_stg #(
      .P(P),
      .TILE(0),
      .STG_BYTES(STG_BYTES)
  ) u_stg (
      .clk(clk),
      .rst_n(rst_n_reg),
      .ing_wr_valid(ing_wr_valid),
      .ing_wr_data(ing_wr_data),
      .ing_wr_group(ing_wr_group),
      .ing_wr_tag(ing_wr_tag),
      .ing_wr_cell(ing_wr_cell),
      .ing_wr_word(ing_wr_word),
      .ing_wr_abort(ing_wr_abort),
      .ing_wr_late(ing_wr_late),
      .ing_nx_valid(ing_nx_valid),
      .ing_nx_group(ing_nx_group),
      .ing_up(ing_up),
      .ing_behind(ing_behind),
      .ing_same(ing_same),
      .ing_group(ing_group),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .pend_armed(pend_armed),
      .cfg_activate(cfg_activate),
      .halted(halted),
      .vec_halt(vec_halt),
      .ptr_ts(ptr_ts),
      .ptr_group(ptr_group),
      .ptr_move(ptr_move),
      .rnd_start(rnd_start),
      .rnd_end(rnd_end),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_group_sel(`EUF_STG_SLOTS'(1) << rnd_group[`EUF_STG_SLOT_W-1:0]),
      .stg_rd_req(stg_rd_req),
      .stg_rd_group(stg_rd_group),
      .stg_rd_ts(stg_rd_ts),
      .stg_rd_cell(stg_rd_cell),
      .stg_rsp_valid(stg_rsp_valid),
      .stg_rsp_hit(stg_rsp_hit),
      .stg_rsp_last(stg_rsp_last),
      .stg_rsp_data(stg_rsp_data),
      .stg_have(stg_have),
      .stg_wait(stg_wait),
      .stg_near(stg_near),
      .stg_past(stg_past),
      .stg_force(stg_force),
      .ev_late(ev_late),
      .ev_overflow(ev_overflow),
      .busy(busy)
  );

  // CHECKS LIVE
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_reg) reset_seen_reg <= 1'b1;
  end

  wire live = reset_seen_reg && rst_n_reg;

  // READ SPACING
  // The injector keeps three idle cycles between two reads (a_inj_read_spacing, proved by the
  // injector jobs).
  logic [2:0] req_hist_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      req_hist_reg <= '0;
    end else begin
      req_hist_reg <= {req_hist_reg[1:0], stg_rd_req};
    end
  end

  always @(*) begin
    if (live && stg_rd_req) begin
      a_env_read_spacing : assume (req_hist_reg == '0);
    end
  end

  // ANSWERS
  // Each read is answered in the second cycle after its request, a hit as a first word and a
  // last word in the next cycle, a miss as one beat marked last, and no beat comes otherwise.
  logic second_word_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      second_word_reg <= 1'b0;
    end else begin
      second_word_reg <= stg_rsp_valid && stg_rsp_hit && !stg_rsp_last;
    end
  end

  wire answer_due = req_hist_reg[1];
  wire second_word_reg_next = stg_rsp_valid && stg_rsp_hit && !stg_rsp_last;

  always @(*) begin
    if (live) begin
      a_stg_answer : assert (stg_rsp_valid == (answer_due || second_word_reg)
          && (!answer_due || (stg_rsp_hit != stg_rsp_last))
          && (!second_word_reg || (stg_rsp_hit && stg_rsp_last)));
      // helpers
      h_read_stage : assert (u_stg.rq_valid_reg == req_hist_reg[0]
          && u_stg.u_port.rd1_valid_reg == second_word_reg_next);
    end
  end

endmodule
