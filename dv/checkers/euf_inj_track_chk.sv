// Bound checker of a tracked staging read through the injector: its cell leaves as one packet.
`include "euf_defs.vh"

module euf_inj_track_chk #(
    parameter int P = 16,
    parameter int TILE = 0,
    parameter int FLIT_W = 256
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 rnd_start,
    input logic [             `EUF_RND_W-1:0]   rnd_num,
    input logic [              `EUF_TS_W-1:0]   rnd_ts,
    input logic [           `EUF_GROUP_W-1:0]   rnd_group,
    input logic [             `EUF_CFG_W-1:0]   rnd_cfg,
    input logic                                 stg_rd_req,
    input logic [           `EUF_GROUP_W-1:0]   stg_rd_group,
    input logic [              `EUF_TS_W-1:0]   stg_rd_ts,
    input logic [        `EUF_CELL_IDX_W-1:0]   stg_rd_cell,
    input logic                                 stg_rsp_valid,
    input logic                                 stg_rsp_hit,
    input logic                                 stg_rsp_last,
    input logic [        `EUF_STG_WORD_W-1:0]   stg_rsp_data,
    input logic [`EUF_LF_CTRL_W+FLIT_W-1:0]     loc_flit
`ifdef EUF_FORMAL
    ,
    input logic                                 fml_pick,
    input logic [                        1:0]   fml_flit,
    input logic [             $clog2(FLIT_W)-1:0] fml_bit
`endif
);

  localparam int CTRL_W = `EUF_LF_CTRL_W;
  localparam int BIT_W = $clog2(FLIT_W);
  localparam int HALF_W = `EUF_STG_WORD_W / 2;
  localparam int PAY_W = (FLIT_W < HALF_W) ? FLIT_W : HALF_W;
  localparam int MESH_X = (P >= 16) ? 4 : 2;
  localparam int J_W = `EUF_CELL_IDX_W;

`ifndef EUF_FORMAL
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);
`endif

  // TRACKED POSITION
  logic [1:0] trk_flit;
  logic [BIT_W-1:0] trk_bit;
  logic pick;
`ifdef EUF_FORMAL
  assign trk_flit = fml_flit;
  assign trk_bit = fml_bit;
  assign pick = fml_pick;
`else
  always @(posedge clk) pick <= ($urandom_range(3) == 0);
`endif

  // ROUNDS THIS TILE SENDS IN
  wire [1:0] start_src = rnd_cfg[`EUF_CFG_SRC_LSB+:2];
  wire start_active = (TILE < (P >> start_src));
  logic round_seen_reg;
  logic [`EUF_RND_W-1:0] round_num_reg;
  logic [`EUF_TS_W-1:0] round_ts_reg;
  logic [`EUF_GROUP_W-1:0] round_group_reg;
  logic round_fmt_reg;
  logic [1:0] round_src_reg;
  logic round_egr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_seen_reg <= 1'b0;
      round_num_reg <= '0;
      round_ts_reg <= '0;
      round_group_reg <= '0;
      round_fmt_reg <= 1'b0;
      round_src_reg <= '0;
      round_egr_reg <= 1'b0;
    end else if (rnd_start && start_active) begin
      round_seen_reg <= 1'b1;
      round_num_reg <= rnd_num;
      round_ts_reg <= rnd_ts;
      round_group_reg <= rnd_group;
      round_fmt_reg <= rnd_cfg[`EUF_CFG_FMT_BIT];
      round_src_reg <= start_src;
      round_egr_reg <= rnd_cfg[`EUF_CFG_EGR_BIT];
    end
  end

  // READS, ANSWERS AND HEADS IN ORDER
  // Counts modulo 8: reads requested, reads answered, hits answered and VN0 heads sent.
  wire [CTRL_W-1:0] ctrl = loc_flit[CTRL_W-1:0];
  wire [FLIT_W-1:0] data = loc_flit[CTRL_W+:FLIT_W];
  wire vn0_flit = ctrl[`EUF_LF_VALID] && !ctrl[`EUF_LF_VN];
  wire vn0_head = vn0_flit && ctrl[`EUF_LF_HEAD];
  logic second_reg;  // the next answer beat is a hit's last word
  wire rsp_first = stg_rsp_valid && !second_reg;
  wire rsp_end = stg_rsp_valid && stg_rsp_last;
  logic [2:0] reads_reg;
  logic [2:0] answers_reg;
  logic [2:0] hits_reg;
  logic [2:0] heads_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_reg <= 1'b0;
      reads_reg <= '0;
      answers_reg <= '0;
      hits_reg <= '0;
      heads_reg <= '0;
    end else begin
      if (stg_rsp_valid) second_reg <= stg_rsp_hit && !stg_rsp_last;
      reads_reg <= reads_reg + 3'(stg_rd_req);
      answers_reg <= answers_reg + 3'(rsp_end);
      hits_reg <= hits_reg + 3'(rsp_first && stg_rsp_hit);
      heads_reg <= heads_reg + 3'(vn0_head);
    end
  end

  // TRACKED READ
  logic armed_reg;
  logic [2:0] trk_read_reg;  // its place among the reads
  logic answered_reg;
  logic hit_reg;
  logic [2:0] trk_hit_reg;  // its place among the hits
  logic known_reg;  // the tracked bit has come back
  logic value_reg;
  logic sent_reg;  // its head has left
  logic trk_vc_reg;
  logic [2:0] pay_reg;  // payload flits sent after its head
  logic [J_W-1:0] trk_j_reg;
  logic [`EUF_RND_W-1:0] trk_num_reg;
  logic [`EUF_TS_W-1:0] trk_ts_reg;
  logic [`EUF_GROUP_W-1:0] trk_group_reg;
  logic trk_fmt_reg;
  logic [1:0] trk_src_reg;
  logic trk_egr_reg;

  wire arm = stg_rd_req && !armed_reg && pick;
  wire trk_answer = armed_reg && !answered_reg && rsp_first && (answers_reg == trk_read_reg);
  wire [8:0] word_bit = {trk_flit[0], 8'd0} + 9'(trk_bit);
  wire value_now = trk_flit[1] ? (hit_reg && !known_reg && stg_rsp_valid && second_reg)
      : (trk_answer && stg_rsp_hit);
  wire trk_head = armed_reg && hit_reg && !sent_reg && vn0_head && (heads_reg == trk_hit_reg);
  wire trk_pay = armed_reg && sent_reg && (pay_reg < 3'd4) && vn0_flit
      && (ctrl[`EUF_LF_VC] == trk_vc_reg);

`ifndef EUF_FORMAL
  // A new flit and bit with every tracked read
  always @(posedge clk) begin
    if (arm) begin
      trk_flit <= 2'($urandom_range(3));
      trk_bit <= BIT_W'($urandom_range(PAY_W - 1));
    end
  end
`endif

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
      trk_read_reg <= '0;
      answered_reg <= 1'b0;
      hit_reg <= 1'b0;
      trk_hit_reg <= '0;
      known_reg <= 1'b0;
      value_reg <= 1'b0;
      sent_reg <= 1'b0;
      trk_vc_reg <= 1'b0;
      pay_reg <= '0;
      trk_j_reg <= '0;
      trk_num_reg <= '0;
      trk_ts_reg <= '0;
      trk_group_reg <= '0;
      trk_fmt_reg <= 1'b0;
      trk_src_reg <= '0;
      trk_egr_reg <= 1'b0;
    end else begin
      if (arm) begin
        armed_reg <= 1'b1;
        trk_read_reg <= reads_reg;
        answered_reg <= 1'b0;
        hit_reg <= 1'b0;
        known_reg <= 1'b0;
        sent_reg <= 1'b0;
        pay_reg <= '0;
        trk_j_reg <= stg_rd_cell;
        trk_num_reg <= round_num_reg;
        trk_ts_reg <= round_ts_reg;
        trk_group_reg <= round_group_reg;
        trk_fmt_reg <= round_fmt_reg;
        trk_src_reg <= round_src_reg;
        trk_egr_reg <= round_egr_reg;
      end
      if (trk_answer) begin
        answered_reg <= 1'b1;
        hit_reg <= stg_rsp_hit;
        trk_hit_reg <= hits_reg;
      end
      if (value_now) begin
        known_reg <= 1'b1;
        value_reg <= stg_rsp_data[word_bit];
      end
      if (trk_head) begin
        sent_reg <= 1'b1;
        trk_vc_reg <= ctrl[`EUF_LF_VC];
      end
      if (trk_pay) begin
        pay_reg <= pay_reg + 3'd1;
      end
`ifndef EUF_FORMAL
      // Simulation tracks the next read once this one is done.
      if ((trk_answer && !stg_rsp_hit) || (trk_pay && (pay_reg == 3'd3))) begin
        armed_reg <= 1'b0;
      end
`endif
    end
  end

  // EXPECTED HEAD
  // The destination is the egress tile of the cell's channel offset j, in the egress count of
  // the round.
  wire [J_W-1:0] dest = trk_j_reg & J_W'(trk_egr_reg ? P / 2 - 1 : P - 1);
  logic [FLIT_W-1:0] head_want;
  logic [FLIT_W-1:0] head_mask;
  always_comb begin
    head_want = '0;
    head_want[`EUF_HF_DX_LSB+:2] = 2'(dest % J_W'(MESH_X));
    head_want[`EUF_HF_DY_LSB+:2] = 2'(dest / J_W'(MESH_X));
    head_want[`EUF_HF_SX_LSB+:2] = 2'(TILE % MESH_X);
    head_want[`EUF_HF_SY_LSB+:2] = 2'(TILE / MESH_X);
    head_want[`EUF_HF_RND_LSB+:`EUF_RND_W] = trk_num_reg;
    head_want[`EUF_HF_GRP_LSB+:`EUF_GROUP_W] = trk_group_reg;
    head_want[`EUF_HF_J_LSB+:J_W] = trk_j_reg;
    head_want[`EUF_HF_FMT_BIT] = trk_fmt_reg;
    head_want[`EUF_HF_SRC_LSB+:2] = trk_src_reg;
    head_want[`EUF_HF_EGR_BIT] = trk_egr_reg;
    head_mask = '0;
    head_mask[`EUF_HF_EGR_BIT:0] = '1;
    // The timestamp rides in heads of 128 bits and more.
    if (FLIT_W >= `EUF_HF_TS_LSB + `EUF_TS_W) begin
      head_want[`EUF_HF_TS_LSB+:`EUF_TS_W] = trk_ts_reg;
      head_mask[`EUF_HF_TS_LSB+:`EUF_TS_W] = '1;
    end
  end

  // READ SPACING
  // The staging answers a hit in two cycles, so reads keep three idle cycles between them.
  logic [2:0] req_hist_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_hist_reg <= '0;
    end else begin
      req_hist_reg <= {req_hist_reg[1:0], stg_rd_req};
    end
  end

  // CHECKS
  wire spacing_bad = stg_rd_req && (req_hist_reg != '0);
  wire read_bad = stg_rd_req && !(round_seen_reg && (stg_rd_group == round_group_reg)
      && (stg_rd_ts == round_ts_reg));
  wire head_bad = trk_head && (((data ^ head_want) & head_mask) != '0);
  wire miss_sent = trk_head && !hit_reg;
  wire pay_bad = trk_pay && ((ctrl[`EUF_LF_HEAD]) || (ctrl[`EUF_LF_TAIL] != (pay_reg == 3'd3))
      || ((pay_reg[1:0] == trk_flit) && (int'(trk_bit) < PAY_W)
      && (!known_reg || (data[trk_bit] != value_reg))));

`ifdef EUF_FORMAL
  always @(*) begin
    if (rst_n) begin
      a_inj_read_round : assert (!read_bad);
      a_inj_read_spacing : assert (!spacing_bad);
      a_inj_head_fields : assert (!head_bad);
      a_inj_head_of_hit : assert (!(vn0_head && (hits_reg == heads_reg)));
      a_inj_payload : assert (!pay_bad);
      c_inj_payload : cover (trk_pay && (pay_reg[1:0] == trk_flit));
    end
  end
`else
  a_inj_read_round :
  assert property (@(posedge clk) disable iff (chk_off) !read_bad);
  a_inj_read_spacing :
  assert property (@(posedge clk) disable iff (chk_off) !spacing_bad);
  a_inj_head_fields :
  assert property (@(posedge clk) disable iff (chk_off) !head_bad);
  a_inj_head_of_hit :
  assert property (@(posedge clk) disable iff (chk_off) !(vn0_head && (hits_reg == heads_reg)));
  a_inj_payload :
  assert property (@(posedge clk) disable iff (chk_off) !pay_bad);

  // The staging's side of the reads, which the staging job proves as a_stg_answer: every read
  // is answered in the second cycle after it, a hit with its last word in the next cycle.
  logic stg_second_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      stg_second_reg <= 1'b0;
    end else begin
      stg_second_reg <= stg_rsp_valid && stg_rsp_hit && !stg_rsp_last;
    end
  end

  a_stg_answer :
  assert property (@(posedge clk) disable iff (chk_off || !req_live_reg)
      (stg_rsp_valid == (req_hist_reg[1] || stg_second_reg))
      && (!req_hist_reg[1] || (stg_rsp_hit != stg_rsp_last))
      && (!stg_second_reg || (stg_rsp_hit && stg_rsp_last)));

  // The history is valid from the third cycle after reset.
  logic [1:0] req_age_reg;
  logic req_live_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      req_age_reg <= '0;
      req_live_reg <= 1'b0;
    end else begin
      if (req_age_reg != 2'd3) req_age_reg <= req_age_reg + 2'd1;
      req_live_reg <= (req_age_reg >= 2'd1);
    end
  end
`endif

endmodule

`ifndef EUF_FORMAL
bind euf_inj euf_inj_track_chk #(
    .P(P),
    .TILE(TILE),
    .FLIT_W(FLIT_W)
) u_inj_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rnd_start(rnd_start),
    .rnd_num(rnd_num),
    .rnd_ts(rnd_ts),
    .rnd_group(rnd_group),
    .rnd_cfg(rnd_cfg),
    .stg_rd_req(stg_rd_req),
    .stg_rd_group(stg_rd_group),
    .stg_rd_ts(stg_rd_ts),
    .stg_rd_cell(stg_rd_cell),
    .stg_rsp_valid(stg_rsp_valid),
    .stg_rsp_hit(stg_rsp_hit),
    .stg_rsp_last(stg_rsp_last),
    .stg_rsp_data(stg_rsp_data),
    .loc_flit(loc_flit)
);
`endif
