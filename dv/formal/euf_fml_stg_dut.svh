  localparam int P = 4;
  localparam int STG_BYTES = 8192;  // smallest staging of the specification

  // RESET
  // The staging starts in reset, and the reset input is free afterwards.
  logic rst_n_reg = 1'b0;

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // MODE UNIT REPORTS
  // The pointer's move at the last edge, as the mode unit reports it (a_ptr_move,
  // a_ptr_move_known and a_ptr_move_stay of the mode checker): one group on, or group 0 of the
  // next frame at T = 4 or 8 spectra. Any other change is a load, which reports no move. An
  // activation at a round boundary can come with a step, so at cfg_activate a move that looks
  // like a step or a frame is reported or not by the free input act_move_kept. The first cycle
  // out of reset reports no move, as the mode unit's register is reset.
  logic [`EUF_TS_W-1:0] move_ts_prev_reg;
  logic [`EUF_GROUP_W-1:0] move_group_prev_reg;
  logic move_prev_valid_reg = 1'b0;
  logic [`EUF_MOVE_W-1:0] move_seen;

  always @(posedge clk) begin
    move_ts_prev_reg <= ptr_ts;
    move_group_prev_reg <= ptr_group;
    move_prev_valid_reg <= rst_n_reg;
  end

  always @(*) begin
    if ((ptr_ts == move_ts_prev_reg) && (ptr_group == move_group_prev_reg + 1'b1)) begin
      move_seen = `EUF_MOVE_GROUP;
    end else if ((ptr_group == '0) && (ptr_ts == move_ts_prev_reg + 64'd4)) begin
      move_seen = `EUF_MOVE_T4;
    end else if ((ptr_group == '0) && (ptr_ts == move_ts_prev_reg + 64'd8)) begin
      move_seen = `EUF_MOVE_T8;
    end else begin
      move_seen = `EUF_MOVE_STAY;
    end
  end

  wire [`EUF_MOVE_W-1:0] ptr_move = (!move_prev_valid_reg || (cfg_activate && !act_move_kept))
      ? `EUF_MOVE_STAY : move_seen;

  // The round's slot one-hot, registered with the round's group in the mode unit (a_group_sel of
  // the mode checker).
  wire [`EUF_STG_SLOTS-1:0] rnd_group_sel = `EUF_STG_SLOTS'(1) << rnd_group[`EUF_STG_SLOT_W-1:0];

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
      .rnd_group_sel(rnd_group_sel),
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
