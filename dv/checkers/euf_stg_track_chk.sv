// Bound checker of a tracked staging cell write: its word comes back on at most one hit read.
`include "euf_defs.vh"

module euf_stg_track_chk #(
    // The ingress job asserts the word stream that the staging job assumes.
    parameter bit ENV_ASSERT = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ing_wr_valid,
    input logic [`EUF_STG_WORD_W-1:0] ing_wr_data,
    input logic [   `EUF_GROUP_W-1:0] ing_wr_group,
    input logic [ `EUF_STG_TAG_W-1:0] ing_wr_tag,
    input logic [`EUF_CELL_IDX_W-1:0] ing_wr_cell,
    input logic                       ing_wr_word,
    input logic                       ing_wr_abort,
    input logic                       ing_nx_valid,
    input logic [   `EUF_GROUP_W-1:0] ing_nx_group,
    input logic [      `EUF_TS_W-1:0] ptr_ts,
    input logic [   `EUF_GROUP_W-1:0] ptr_group,
    input logic                       rnd_start,
    input logic [      `EUF_TS_W-1:0] rnd_ts,
    input logic [   `EUF_GROUP_W-1:0] rnd_group,
    input logic                       stg_rd_req,
    input logic [   `EUF_GROUP_W-1:0] stg_rd_group,
    input logic [      `EUF_TS_W-1:0] stg_rd_ts,
    input logic [`EUF_CELL_IDX_W-1:0] stg_rd_cell,
    input logic                       stg_rsp_valid,
    input logic                       stg_rsp_hit,
    input logic                       stg_rsp_last,
    input logic [`EUF_STG_WORD_W-1:0] stg_rsp_data,
    // The write is taken into the write buffer (not dropped), the unit's own decision
    input logic                       taken
`ifdef EUF_FORMAL
    ,
    input logic                       fml_pick,
    input logic [                8:0] fml_bit
`endif
);

  localparam int WORD_W = `EUF_STG_WORD_W;
  localparam int GROUP_W = `EUF_GROUP_W;
  localparam int TAG_W = `EUF_STG_TAG_W;
  localparam int CELL_W = `EUF_CELL_IDX_W;
  localparam int TS_W = `EUF_TS_W;

`ifndef EUF_FORMAL
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);
`endif

  // INGRESS ORDER
  // The word stream that the ingress job proves: words at least four cycles apart, word 1
  // after word 0 of its cell, a cell after the one before it in its group, and the first word
  // of a group after its announcement, with nothing announced or written in between.
  logic [2:0] wr_hist_reg;
  logic last_valid_reg;
  logic [GROUP_W-1:0] last_group_reg;
  logic [TAG_W-1:0] last_tag_reg;
  logic [CELL_W-1:0] last_cell_reg;
  logic last_word_reg;
  logic nx_open_reg;  // an announcement with no write since
  logic [GROUP_W-1:0] nx_group_reg;
  logic [1:0] nx_age_reg;  // cycles since that announcement, up to 3

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_hist_reg <= '0;
      last_valid_reg <= 1'b0;
      last_group_reg <= '0;
      last_tag_reg <= '0;
      last_cell_reg <= '0;
      last_word_reg <= 1'b0;
      nx_open_reg <= 1'b0;
      nx_group_reg <= '0;
      nx_age_reg <= '0;
    end else begin
      wr_hist_reg <= {wr_hist_reg[1:0], ing_wr_valid};
      if (ing_wr_valid) begin
        last_valid_reg <= 1'b1;
        last_group_reg <= ing_wr_group;
        last_tag_reg <= ing_wr_tag;
        last_cell_reg <= ing_wr_cell;
        last_word_reg <= ing_wr_word;
        nx_open_reg <= 1'b0;
      end
      if (ing_wr_abort) last_valid_reg <= 1'b0;
      if ((nx_age_reg != 2'd0) && (nx_age_reg != 2'd3)) nx_age_reg <= nx_age_reg + 2'd1;
      if (ing_nx_valid) begin
        nx_open_reg <= 1'b1;
        nx_group_reg <= ing_nx_group;
        nx_age_reg <= 2'd1;
      end
    end
  end

  wire wr_first = ing_wr_valid && !ing_wr_word && (ing_wr_cell == '0);
  wire same_cell = last_valid_reg && (last_group_reg == ing_wr_group)
      && (last_tag_reg == ing_wr_tag);
  wire env_spacing_bad = ing_wr_valid && (wr_hist_reg != '0);
  wire env_word_bad = ing_wr_valid && ing_wr_word && !(same_cell && !last_word_reg
      && (last_cell_reg == ing_wr_cell));
  wire env_cell_bad = ing_wr_valid && !ing_wr_word && (ing_wr_cell != '0) && !(same_cell
      && last_word_reg && (last_cell_reg + 1'b1 == ing_wr_cell));
  wire env_first_bad = wr_first && !(nx_open_reg && (nx_group_reg == ing_wr_group)
      && (nx_age_reg == 2'd3) && !ing_nx_valid);
  wire env_abort_bad = ing_wr_abort && ing_wr_valid;
  // A group is announced only between groups: nothing written since the last abort, or the
  // last word written was the last word of a group.
  wire env_announce_bad = ing_nx_valid && last_valid_reg
      && !(last_word_reg && (last_cell_reg == '1));

  // ROUND STARTS
  // A round starts on the group that the pointer held in the cycle before.
  logic [TS_W-1:0] ptr_ts_prev_reg;
  logic [GROUP_W-1:0] ptr_group_prev_reg;
  logic ptr_prev_valid_reg;

  always @(posedge clk) begin
    ptr_ts_prev_reg <= ptr_ts;
    ptr_group_prev_reg <= ptr_group;
    ptr_prev_valid_reg <= rst_n;
  end

  wire env_start_bad = rnd_start && ptr_prev_valid_reg
      && ((rnd_ts != ptr_ts_prev_reg) || (rnd_group != ptr_group_prev_reg));

  // READ SPACING
  logic [2:0] rd_hist_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_hist_reg <= '0;
    end else begin
      rd_hist_reg <= {rd_hist_reg[1:0], stg_rd_req};
    end
  end

  wire env_read_bad = stg_rd_req && (rd_hist_reg != '0);

  // TRACKED WORD
  // One word that the staging takes (group, tag, cell and word) and one bit of it. Reads of
  // its cell are followed to their answers once a round of its group has started after the
  // write. A later write of the same word that the staging takes ends the tracking.
  logic [8:0] trk_bit;
  logic pick;
`ifdef EUF_FORMAL
  assign trk_bit = fml_bit;
  assign pick = fml_pick;
`else
  always @(posedge clk) pick <= ($urandom_range(7) == 0);
`endif

  logic armed_reg;
  logic [GROUP_W-1:0] trk_group_reg;
  logic [TAG_W-1:0] trk_tag_reg;
  logic [CELL_W-1:0] trk_cell_reg;
  logic trk_word_reg;
  logic trk_value_reg;
  logic [1:0] rd_match_reg;  // a read of the tracked cell one and two cycles ago
  logic second_match_reg;  // the next beat is the second word of a tracked hit
  logic hit_seen_reg;
  logic [8:0] trk_age_reg;
  logic start_seen_reg;  // a round of its group started after the write

  wire arm = ing_wr_valid && taken && pick && !armed_reg;
  wire same_word = ing_wr_valid && (ing_wr_group == trk_group_reg) && (ing_wr_tag == trk_tag_reg)
      && (ing_wr_cell == trk_cell_reg) && (ing_wr_word == trk_word_reg);
  wire rd_match = armed_reg && start_seen_reg && stg_rd_req && (stg_rd_group == trk_group_reg)
      && (stg_rd_ts[TAG_W-1:0] == trk_tag_reg) && (stg_rd_cell == trk_cell_reg);
  wire hit_answer = rd_match_reg[1] && stg_rsp_valid && stg_rsp_hit;
  wire value_beat = trk_word_reg ? second_match_reg : hit_answer;

`ifndef EUF_FORMAL
  // The bit is drawn while nothing is tracked, so it is stable at the write that arms.
  always @(posedge clk) begin
    if (!armed_reg && !arm) trk_bit <= 9'($urandom_range(WORD_W - 1));
  end
`endif

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
      trk_group_reg <= '0;
      trk_tag_reg <= '0;
      trk_cell_reg <= '0;
      trk_word_reg <= 1'b0;
      trk_value_reg <= 1'b0;
      rd_match_reg <= '0;
      second_match_reg <= 1'b0;
      hit_seen_reg <= 1'b0;
      trk_age_reg <= '0;
      start_seen_reg <= 1'b0;
    end else begin
      if (armed_reg && rnd_start && (rnd_group == trk_group_reg)
          && (rnd_ts[TAG_W-1:0] == trk_tag_reg)) begin
        start_seen_reg <= 1'b1;
      end
      rd_match_reg <= {rd_match_reg[0], rd_match};
      second_match_reg <= hit_answer;
      if (hit_answer) hit_seen_reg <= 1'b1;
      if (armed_reg && (trk_age_reg != '1)) trk_age_reg <= trk_age_reg + 1'b1;
      if (armed_reg && same_word && taken) begin
        armed_reg <= 1'b0;
        rd_match_reg <= '0;
        second_match_reg <= 1'b0;
      end
      if (arm) begin
        armed_reg <= 1'b1;
        trk_group_reg <= ing_wr_group;
        trk_tag_reg <= ing_wr_tag;
        trk_cell_reg <= ing_wr_cell;
        trk_word_reg <= ing_wr_word;
        trk_value_reg <= ing_wr_data[trk_bit];
        rd_match_reg <= '0;
        second_match_reg <= 1'b0;
        hit_seen_reg <= 1'b0;
        trk_age_reg <= '0;
        start_seen_reg <= 1'b0;
      end
`ifndef EUF_FORMAL
      // Simulation tracks another word once this one is read or has waited long enough.
      if (armed_reg && (hit_seen_reg || (trk_age_reg == '1)) && !rd_match && (rd_match_reg == '0)
          && !second_match_reg) begin
        armed_reg <= 1'b0;
      end
`endif
    end
  end

  // CHECKS
  wire place_bad = value_beat && (stg_rsp_data[trk_bit] != trk_value_reg);
  wire once_bad = hit_answer && hit_seen_reg;

`ifdef EUF_FORMAL
  if (ENV_ASSERT) begin : gen_stream_proved
    always @(*) begin
      if (rst_n) begin
        a_env_word_spacing : assert (!env_spacing_bad);
        a_env_word_order : assert (!env_word_bad);
        a_env_cell_order : assert (!env_cell_bad);
        a_env_first_announced : assert (!env_first_bad);
        a_env_abort_alone : assert (!env_abort_bad);
        a_env_announce_between : assert (!env_announce_bad);
      end
    end
  end else begin : gen_stream_assumed
    always @(*) begin
      if (rst_n) begin
        a_env_word_spacing : assume (!env_spacing_bad);
        a_env_word_order : assume (!env_word_bad);
        a_env_cell_order : assume (!env_cell_bad);
        a_env_first_announced : assume (!env_first_bad);
        a_env_abort_alone : assume (!env_abort_bad);
        a_env_announce_between : assume (!env_announce_bad);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      a_env_start_at_pointer : assume (!env_start_bad);
      a_env_read_spacing : assume (!env_read_bad);
      a_stg_cell_place : assert (!place_bad);
      a_stg_cell_once : assert (!once_bad);
      if (!ENV_ASSERT) begin
        c_stg_cell_read : cover (value_beat);
      end
    end
  end
`else
  a_env_word_spacing :
  assert property (@(posedge clk) disable iff (chk_off) !env_spacing_bad);
  a_env_word_order :
  assert property (@(posedge clk) disable iff (chk_off) !env_word_bad);
  a_env_cell_order :
  assert property (@(posedge clk) disable iff (chk_off) !env_cell_bad);
  a_env_first_announced :
  assert property (@(posedge clk) disable iff (chk_off) !env_first_bad);
  a_env_abort_alone :
  assert property (@(posedge clk) disable iff (chk_off) !env_abort_bad);
  a_env_announce_between :
  assert property (@(posedge clk) disable iff (chk_off) !env_announce_bad);
  a_env_start_at_pointer :
  assert property (@(posedge clk) disable iff (chk_off) !env_start_bad);
  a_env_read_spacing :
  assert property (@(posedge clk) disable iff (chk_off) !env_read_bad);
  a_stg_cell_place :
  assert property (@(posedge clk) disable iff (chk_off) !place_bad);
  a_stg_cell_once :
  assert property (@(posedge clk) disable iff (chk_off) !once_bad);
`endif

endmodule

`ifndef EUF_FORMAL
// Bound in the tile, so that it runs on the free clock: the pointer moves while the staging
// clock is off, and a round start compares with the pointer of the cycle before.
bind euf_tile euf_stg_track_chk u_stg_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ing_wr_valid(ing_wr_valid),
    .ing_wr_data(ing_wr_data),
    .ing_wr_group(ing_wr_group),
    .ing_wr_tag(ing_wr_tag),
    .ing_wr_cell(ing_wr_cell),
    .ing_wr_word(ing_wr_word),
    .ing_wr_abort(ing_wr_abort),
    .ing_nx_valid(ing_nx_valid),
    .ing_nx_group(ing_nx_group),
    .ptr_ts(ptr_ts),
    .ptr_group(ptr_group),
    .rnd_start(rnd_start),
    .rnd_ts(rnd_ts),
    .rnd_group(rnd_group),
    .stg_rd_req(stg_rd_req),
    .stg_rd_group(stg_rd_group),
    .stg_rd_ts(stg_rd_ts),
    .stg_rd_cell(stg_rd_cell),
    .stg_rsp_valid(stg_rsp_valid),
    .stg_rsp_hit(stg_rsp_hit),
    .stg_rsp_last(stg_rsp_last),
    .stg_rsp_data(stg_rsp_data),
    .taken(u_stg.w_enqueue)
);
`endif
