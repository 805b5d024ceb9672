// Proof harness of one injector of the 2x2 array, as the sender of the local link.
`include "euf_defs.vh"
module euf_fml_inj #(
    parameter int TILE = 0
) (
    input logic clk,
    input logic rst_n_free,
    input logic [`EUF_PHASE_W-1:0] phase,
    input logic rnd_run,
    input logic [`EUF_KSLOT_W-1:0] rnd_slot,
    input logic rnd_start,
    input logic rnd_end,
    input logic [`EUF_RND_W-1:0] rnd_num,
    input logic [`EUF_TS_W-1:0] rnd_ts,
    input logic [`EUF_GROUP_W-1:0] rnd_group,
    input logic [`EUF_CFG_W-1:0] rnd_cfg,
    input logic [`EUF_CFG_W-1:0] act_cfg,
    input logic cfg_activate,
    input logic commit_win,
    input logic stg_rsp_valid,
    input logic stg_rsp_hit,
    input logic stg_rsp_last,
    input logic [`EUF_STG_WORD_W-1:0] stg_rsp_data,
    input logic [`EUF_CR_W-1:0] loc_credit,
    input logic v1_req_valid,
    input logic [`EUF_V1_W-1:0] v1_req_data,
    input logic v1_rsp_valid,
    input logic [`EUF_V1_W-1:0] v1_rsp_data,
    input logic sched_wr_en,
    input logic [`EUF_CELL_IDX_W-1:0] sched_wr_idx,
    input logic [`EUF_CELL_IDX_W-1:0] sched_wr_val
);

  localparam int P = 4;
  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int TX = TILE % MESH_X;
  localparam int TY = TILE / MESH_X;
  localparam int FLIT_W = 64;  // narrowest flit of the specification
  localparam int CR_W = `EUF_CR_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CTRL_W = `EUF_LF_CTRL_W;

  // RESET
  // The injector starts in reset, and the reset input is free afterwards.
  logic rst_n_reg = 1'b0;

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // DESIGN
  wire [CTRL_W+FLIT_W-1:0] loc_flit;
  wire [LA_W-1:0] loc_la;
  wire done;
  wire tbl_bad;
  wire stg_rd_req;
  wire [`EUF_GROUP_W-1:0] stg_rd_group;
  wire [`EUF_TS_W-1:0] stg_rd_ts;
  wire [`EUF_CELL_IDX_W-1:0] stg_rd_cell;
  wire v1_req_ready;
  wire v1_rsp_ready;
  wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_shadow;
  wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_active;
  wire ev_cell_sent;
  wire busy;
  wire obs_head;
  wire [15:0] obs_tag;

  euf_inj #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
  ) u_inj (
      .clk(clk),
      .rst_n(rst_n_reg),
      .phase(phase),
      .rnd_run(rnd_run),
      .rnd_slot(rnd_slot),
      .rnd_start(rnd_start),
      .rnd_end(rnd_end),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .bf_sel(1'b0),
      .bf_j(4'd0),
      .rnd_cfg(rnd_cfg),
      .act_cfg(act_cfg),
      .cfg_activate(cfg_activate),
      .commit_win(commit_win),
      .done(done),
      .tbl_bad(tbl_bad),
      .stg_rd_req(stg_rd_req),
      .stg_rd_group(stg_rd_group),
      .stg_rd_ts(stg_rd_ts),
      .stg_rd_cell(stg_rd_cell),
      .stg_rsp_valid(stg_rsp_valid),
      .stg_rsp_hit(stg_rsp_hit),
      .stg_rsp_last(stg_rsp_last),
      .stg_rsp_data(stg_rsp_data),
      .loc_flit(loc_flit),
      .loc_la(loc_la),
      .loc_credit(loc_credit),
      .v1_req_valid(v1_req_valid),
      .v1_req_data(v1_req_data),
      .v1_req_ready(v1_req_ready),
      .v1_rsp_valid(v1_rsp_valid),
      .v1_rsp_data(v1_rsp_data),
      .v1_rsp_ready(v1_rsp_ready),
      .sched_wr_en(sched_wr_en),
      .sched_wr_idx(sched_wr_idx),
      .sched_wr_val(sched_wr_val),
      .sched_shadow(sched_shadow),
      .sched_active(sched_active),
      .ev_cell_sent(ev_cell_sent),
      .busy(busy),
      .obs_head(obs_head),
      .obs_tag(obs_tag)
  );

  // CHECKS LIVE
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_reg) reset_seen_reg <= 1'b1;
  end

  wire live = reset_seen_reg;

  always @(posedge clk) begin
    if (!reset_seen_reg) begin
      boot_in_reset : assert (!rst_n_reg);
    end
  end

  // VN1 SOURCES
  // The target and the control block address tiles of the array only.
  always @(posedge clk) begin
    if (live && v1_req_valid) begin
      assume (int'(v1_req_data[`EUF_HF_DX_LSB+:2]) < MESH_X
          && int'(v1_req_data[`EUF_HF_DY_LSB+:2]) < MESH_Y);
    end
    if (live && v1_rsp_valid) begin
      assume (int'(v1_rsp_data[`EUF_HF_DX_LSB+:2]) < MESH_X
          && int'(v1_rsp_data[`EUF_HF_DY_LSB+:2]) < MESH_Y);
    end
  end

  // STAGING READS
  // The staging answers each read once, in order: a hit with a first word and a last word in
  // the next cycle, a miss with one beat marked last.
  logic [2:0] reads_open_reg;
  logic second_word_reg;
  wire rsp_end = stg_rsp_valid && stg_rsp_last;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      reads_open_reg <= '0;
      second_word_reg <= 1'b0;
    end else begin
      reads_open_reg <= reads_open_reg + 3'(stg_rd_req) - 3'(rsp_end);
      if (stg_rsp_valid) second_word_reg <= stg_rsp_hit && !stg_rsp_last;
    end
  end

  always @(posedge clk) begin
    if (live && second_word_reg) begin
      assume (stg_rsp_valid);
    end
    if (live && stg_rsp_valid) begin
      assume (reads_open_reg != '0);
      assume (second_word_reg ? (stg_rsp_hit && stg_rsp_last) : (stg_rsp_hit != stg_rsp_last));
    end
  end

  // LINK CONTRACT
  wire [CR_W*3-1:0] owed;
  wire [1:0] open;
  wire [7:0] pkt_dest;

  euf_fml_link_contract #(
      .SEND_ASSERT(1'b1),
      .RECV_ASSERT(1'b0),
      .RX(TX),
      .RY(TY)
  ) u_contract (
      .clk(clk),
      .rst_n(rst_n_reg),
      .live(live),
      .la(loc_la),
      .flit(loc_flit[CTRL_W-1:0]),
      .flit_dest(loc_flit[CTRL_W+:4]),
      .credit(loc_credit),
      .owed(owed),
      .open(open),
      .pkt_dest(pkt_dest)
  );

  wire [CTRL_W-1:0] flit = loc_flit[CTRL_W-1:0];
  wire [CR_W-1:0] la_on = {3'd0, loc_la[`EUF_LA_VALID]} << {loc_la[`EUF_LA_VN], loc_la[`EUF_LA_VC]};
  wire [CR_W-1:0] flit_on = {3'd0, flit[`EUF_LF_VALID]} << {flit[`EUF_LF_VN], flit[`EUF_LF_VC]};

  // Credit counters against the link monitor
  for (genvar k = 0; k < CR_W; k++) begin : gen_vc
    localparam int DEPTH = (k < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
    wire [2:0] count = 3'(u_inj.gen_credit[k].u_credit.count_reg);

    always @(posedge clk) begin
      if (live) begin
        sender_count : assert (5'(count) + 5'(owed[k*3+:3]) + 5'(la_on[k]) + 5'(flit_on[k])
            == 5'(DEPTH));
      end
    end
  end

`include "euf_fml_inj_helpers.svh"

endmodule
