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
