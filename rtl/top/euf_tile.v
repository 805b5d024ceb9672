// One mesh tile: ingress port, staging, injector, router, egress path and tile control.
`include "euf_defs.vh"

module euf_tile #(
    parameter P         = 16,
    parameter MESH_X    = 4,
    parameter TILE      = 0,
    parameter STG_BYTES = 65536,
    parameter FLIT_W    = 256,
    parameter BF_TILE   = 5
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // INGRESS STREAM
    input  wire [`EUF_AXIS_W-1:0] s_axis_tdata,
    input  wire                   s_axis_tvalid,
    output wire                   s_axis_tready,
    input  wire                   s_axis_tlast,

    // EGRESS STREAM
    output wire [`EUF_AXIS_W-1:0] m_axis_tdata,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire                   m_axis_tlast,

    // BEAMFORMER STREAM, driven at BF_TILE only
    output wire [`EUF_AXIS_W-1:0] m_axis_bf_tdata,
    output wire                   m_axis_bf_tvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  wire                   m_axis_bf_tready,  // read at BF_TILE only
    // verilator lint_on UNUSEDSIGNAL
    output wire                   m_axis_bf_tlast,

    // MESH LINKS, router ports N, E, S, W
    input  wire [4*(`EUF_LF_CTRL_W+FLIT_W)-1:0] link_in_flit,
    input  wire [              4*`EUF_LA_W-1:0] link_in_la,
    output wire [              4*`EUF_CR_W-1:0] link_in_credit,
    output wire [4*(`EUF_LF_CTRL_W+FLIT_W)-1:0] link_out_flit,
    output wire [              4*`EUF_LA_W-1:0] link_out_la,
    input  wire [              4*`EUF_CR_W-1:0] link_out_credit,

    // NOTIFICATION LINKS
    output wire [P+`EUF_NV_EXTRA-1:0] ntf_node,
    input  wire [P+`EUF_NV_EXTRA-1:0] ntf_from_n,
    input  wire [P+`EUF_NV_EXTRA-1:0] ntf_from_e,
    input  wire [P+`EUF_NV_EXTRA-1:0] ntf_from_s,
    input  wire [P+`EUF_NV_EXTRA-1:0] ntf_from_w,

    // CONFIGURATION AND COMMANDS
    input wire [`EUF_CFG_W-1:0] cfg_bus,
    input wire                  commit_req,
    input wire                  halt_req,

    // MODE STATUS
    output wire                    st_halted,
    output wire                    st_commit_taken,
    output wire                    st_commit_refused,
    output wire                    st_commit_applied,
    output wire [            31:0] round_count,
    output wire [            31:0] skip_count,
    output wire [   `EUF_TS_W-1:0] ptr_ts,
    output wire [`EUF_GROUP_W-1:0] ptr_group,
    output wire [  `EUF_CFG_W-1:0] act_cfg,

    // VN1 MASTER PORT
    input  wire                                  v1_req_valid,
    input  wire [                 `EUF_V1_W-1:0] v1_req_data,
    output wire                                  v1_req_ready,
    output wire [`EUF_LF_CTRL_W + `EUF_V1_W-1:0] v1_rsp_flit,
    input  wire                                  v1_rsp_credit,

    output wire [`EUF_IRQ_W-1:0] ev_irq
);

  // WIDTHS AND PLACE
  localparam NV = P + `EUF_NV_EXTRA;
  localparam LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam LA_W = `EUF_LA_W;
  localparam CR_W = `EUF_CR_W;
  localparam CFG_W = `EUF_CFG_W;
  localparam NDIR = 4;
  localparam TBL_W = `EUF_ROUND_SLOTS * `EUF_CELL_IDX_W;
  localparam EG_W = (FLIT_W > `EUF_AXIS_W) ? FLIT_W : `EUF_AXIS_W;  // a header fits any build
  localparam integer TILE_X = TILE % MESH_X;
  localparam integer TILE_Y = TILE / MESH_X;
  localparam HAS_BF = (TILE == BF_TILE);
  localparam integer BF_X = BF_TILE % MESH_X;
  localparam integer BF_Y = BF_TILE / MESH_X;
  localparam CR_VN0_VC0 = 0;
  localparam CR_VN0_VC1 = 1;
  localparam CR_VN1_VC0 = 2;
  localparam CR_VN1_VC1 = 3;

  // GATED CLOCKS
  wire clk_ing;
  wire clk_stg;
  wire clk_inj;
  wire clk_ejc;
  wire clk_seq;
  wire clk_rfi;
  wire clk_rq;
  // verilator lint_off UNUSEDSIGNAL
  wire clk_bf_ejc;  // read at BF_TILE only
  wire clk_bf_seq;
  // verilator lint_on UNUSEDSIGNAL

  // CONFIGURATION BUS STAGE
  // One more register at every tile keeps the broadcast off the critical path. The shadow is
  // locked while a commit is pending, so the extra cycle is never seen.
  reg [CFG_W-1:0] cfg_shadow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_shadow_reg <= {CFG_W{1'b0}};
    end else begin
      cfg_shadow_reg <= cfg_bus;
    end
  end

  // MODE NETS
  wire [              NV-1:0] ntf_vec;
  wire [              NV-1:0] ntf_own;
  wire [    `EUF_PHASE_W-1:0] phase;
  wire                        rnd_run;
  wire [    `EUF_KSLOT_W-1:0] rnd_slot;
  wire                        rnd_start;
  wire                        rnd_end;
  wire [      `EUF_RND_W-1:0] rnd_num;
  wire [       `EUF_TS_W-1:0] rnd_ts;
  wire [    `EUF_GROUP_W-1:0] rnd_group;
  wire [  `EUF_STG_SLOTS-1:0] rnd_group_sel;
  wire [     `EUF_MOVE_W-1:0] ptr_move;
  wire [           CFG_W-1:0] rnd_cfg;
  wire                        bf_sel;
  wire [ `EUF_CELL_IDX_W-1:0] bf_j;
  wire                        rnd_close;
  wire [      `EUF_RND_W-1:0] rnd_close_num;
  wire [           CFG_W-1:0] pend_cfg;
  wire                        pend_armed;
  wire                        cfg_activate;
  wire                        commit_win;
  // verilator lint_off UNUSEDSIGNAL
  wire [              NV-1:0] obs_vec_taken;  // for the checkers
  // verilator lint_on UNUSEDSIGNAL

  // INGRESS TO STAGING
  wire                        ing_wr_valid;
  wire [ `EUF_STG_WORD_W-1:0] ing_wr_data;
  wire [    `EUF_GROUP_W-1:0] ing_wr_group;
  wire [  `EUF_STG_TAG_W-1:0] ing_wr_tag;
  wire [ `EUF_CELL_IDX_W-1:0] ing_wr_cell;
  wire                        ing_wr_word;
  wire                        ing_wr_abort;
  wire                        ing_wr_late;
  wire                        ing_nx_valid;
  wire [    `EUF_GROUP_W-1:0] ing_nx_group;
  wire                        ing_up;
  wire                        ing_behind;
  wire                        ing_same;
  wire [    `EUF_GROUP_W-1:0] ing_group;
  wire                        ing_start_passed;
  wire                        ing_start_far;
  wire                        ing_busy;

  // STAGING AND INJECTOR
  wire                        stg_have;
  wire                        stg_wait;
  wire                        stg_near;
  wire                        stg_past;
  wire                        stg_force;
  wire                        stg_busy;
  wire                        stg_rd_req;
  wire [    `EUF_GROUP_W-1:0] stg_rd_group;
  wire [       `EUF_TS_W-1:0] stg_rd_ts;
  wire [ `EUF_CELL_IDX_W-1:0] stg_rd_cell;
  wire                        stg_rsp_valid;
  wire                        stg_rsp_hit;
  wire                        stg_rsp_last;
  wire [ `EUF_STG_WORD_W-1:0] stg_rsp_data;
  wire                        inj_done;
  wire                        inj_tbl_bad;
  wire                        inj_busy;
  wire [           LNK_W-1:0] inj_flit;
  wire [            LA_W-1:0] inj_la;

  // ROUTER
  wire [`EUF_NPORT*LNK_W-1:0] rtr_in_flit;
  wire [ `EUF_NPORT*LA_W-1:0] rtr_in_la;
  wire [ `EUF_NPORT*CR_W-1:0] rtr_in_credit;
  wire [`EUF_NPORT*LNK_W-1:0] rtr_out_flit;
  // verilator lint_off UNUSEDSIGNAL
  wire [ `EUF_NPORT*LA_W-1:0] rtr_out_la;  // the tile sinks take no lookahead
  // verilator lint_on UNUSEDSIGNAL
  wire [ `EUF_NPORT*CR_W-1:0] rtr_out_credit;
  wire [                 2:0] stat_hops;
  wire [                 2:0] stat_bypass;
  // verilator lint_off UNUSEDSIGNAL
  wire [           LNK_W-1:0] rtr_bf_flit;  // only its valid bit is read away from BF_TILE
  wire [            LA_W-1:0] rtr_bf_la;  // the beamformer ejector takes no lookahead
  // verilator lint_on UNUSEDSIGNAL
  wire [            CR_W-1:0] rtr_bf_credit;
  wire [      `EUF_NPORT-1:0] rtr_fork;
  wire [                 2:0] fork_inc;

  // EJECTOR AND SEQUENCER
  wire [           LNK_W-1:0] ej_flit;
  wire [                 1:0] ej_credit;
  wire                        ejc_busy_ntf;
  wire                        ejc_busy;
  wire                        seq_busy;
  wire                        rel_valid;
  wire                        rel_ready;
  wire [                 5:0] rel_base;
  wire                        rel_fmt;
  wire [                 1:0] rel_src_code;
  wire                        rel_egr_code;
  wire [               P-1:0] rel_mask;
  wire [       `EUF_TS_W-1:0] rel_ts;
  wire [     `EUF_CHAN_W-1:0] rel_chan;
  wire                        ejc_rd_valid;
  wire                        ejc_rd_ready;
  wire [                 5:0] ejc_rd_cell;
  wire [                 1:0] ejc_rd_flit;
  wire [          FLIT_W-1:0] ejc_rd_data;
  wire                        free_valid;
  wire [                 4:0] free_cells;
  wire                        rel_rq;
  wire                        rel_detect;
  wire                        rel_zero;
  wire [                 3:0] rel_idx;
  wire [                 2:0] rel_blk;
  wire                        rel_fire;

  // BEAMFORMER EJECTOR AND SEQUENCER
  wire                        bf_drop;
  wire                        bf_rel_valid;
  // verilator lint_off UNUSEDSIGNAL
  wire                        bf_slot;  // for the checkers
  wire                        bf_rel_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire                        bf_block;
  wire [                 4:0] bf_masked_inc;
  wire                        bf_ejc_busy;
  wire                        bf_seq_busy;

  // POWER DETECTOR TAPS
  wire                        pd_valid;
  wire                        pd_vc;
  wire                        pd_first;
  wire                        pd_fmt;
  wire [          FLIT_W-1:0] pd_data;
  wire                        pd_done;
  wire                        pd_keep;
  wire                        pd_done_vc;
  wire [                 3:0] pd_idx;
  wire [                 2:0] pd_blk;
  wire                        pd_alloc;
  wire [                 3:0] pd_alloc_idx;

  // DECISION, CHANNEL TABLE AND REQUANTIZER
  wire                        dec_valid;
  wire                        dec_flag;
  wire [                15:0] dec_gain;
  wire                        tbl_req_valid;
  wire                        tbl_req_write;
  wire                        tbl_req_entry;
  wire [                31:0] tbl_req_wdata;
  wire                        tbl_rsp_valid;
  wire [                31:0] tbl_rsp_rdata;
  wire                        rfi_busy;
  wire                        eg_valid;
  wire                        eg_ready;
  wire [            EG_W-1:0] eg_data;
  wire                        eg_last;
  wire                        eg_rq;
  wire                        eg_zero;
  wire [                15:0] eg_gain;
  wire [      `EUF_SAT_W-1:0] sat_inc;
  wire                        rq_busy;

  // TILE TARGET
  wire [           LNK_W-1:0] tgt_flit;
  wire                        tgt_credit;
  wire                        tgt_rsp_valid;
  wire [       `EUF_V1_W-1:0] tgt_rsp_data;
  wire                        tgt_rsp_ready;
  wire                        sched_wr_en;
  wire [ `EUF_CELL_IDX_W-1:0] sched_wr_idx;
  wire [ `EUF_CELL_IDX_W-1:0] sched_wr_val;
  wire [           TBL_W-1:0] sched_shadow;
  wire [           TBL_W-1:0] sched_active;

  // EVENTS
  wire                        ev_cell_sent;
  wire                        ev_cell_recv;
  wire                        ev_late_cell;
  wire                        ev_late;
  wire                        ev_overflow;
  wire                        stg_flush;
  wire                        ev_gap;
  wire                        ev_dup;
  wire                        ev_hdr_err;
  wire                        ev_len_err;
  wire                        ev_link_down;
  wire [                 4:0] masked_inc;
  wire                        ev_detected;
  wire                        ev_forced;
  // verilator lint_off UNUSEDSIGNAL
  wire                        inj_obs_head;  // for the checkers
  wire [                15:0] inj_obs_tag;
  wire                        ejc_obs_tail;
  wire [                15:0] ejc_obs_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire [       `EUF_EV_W-1:0] ev_vec;

  // MODE AND NOTIFICATION
  euf_mode #(
      .P(P),
      .TILE(TILE)
  ) u_mode (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow_reg),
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
      .ejc_busy(ejc_busy_ntf),
      .ing_start_passed(ing_start_passed),
      .ing_start_far(ing_start_far),
      .csr_commit(commit_req),
      .csr_halt(halt_req),
      .tile_fatal(1'b0),
      .rnd_run(rnd_run),
      .rnd_slot(rnd_slot),
      .rnd_start(rnd_start),
      .rnd_end(rnd_end),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .bf_sel(bf_sel),
      .bf_j(bf_j),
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

  euf_ntf #(
      .NV(NV)
  ) u_ntf (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .own(ntf_own),
      .from_n(ntf_from_n),
      .from_e(ntf_from_e),
      .from_s(ntf_from_s),
      .from_w(ntf_from_w),
      .node(ntf_vec)
  );

  assign ntf_node = ntf_vec;

  // INGRESS
  euf_ing #(
      .P(P),
      .TILE(TILE)
  ) u_ing (
      .clk(clk_ing),
      .clk_port(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .cfg_shadow(cfg_shadow_reg),
      .pend_armed(pend_armed),
      .cfg_activate(cfg_activate),
      .stg_flush(stg_flush),
      .ptr_ts(ptr_ts),
      .ptr_group(ptr_group),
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
      .ing_start_passed(ing_start_passed),
      .ing_start_far(ing_start_far),
      .ev_gap(ev_gap),
      .ev_dup(ev_dup),
      .ev_hdr_err(ev_hdr_err),
      .ev_len_err(ev_len_err),
      .ev_link_down(ev_link_down),
      .busy(ing_busy)
  );

  // STAGING
  euf_stg #(
      .P(P),
      .TILE(TILE),
      .STG_BYTES(STG_BYTES)
  ) u_stg (
      .clk(clk_stg),
      .rst_n(rst_n),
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
      .halted(st_halted),
      .vec_halt(ntf_vec[P+`EUF_NV_HALT]),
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
      .stg_flush(stg_flush),
      .busy(stg_busy)
  );

  // INJECTOR
  euf_inj #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
  ) u_inj (
      .clk(clk_inj),
      .rst_n(rst_n),
      .phase(phase),
      .rnd_run(rnd_run),
      .rnd_slot(rnd_slot),
      .rnd_start(rnd_start),
      .rnd_end(rnd_end),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .bf_sel(bf_sel),
      .bf_j(bf_j),
      .rnd_cfg(rnd_cfg),
      .act_cfg(act_cfg),
      .cfg_activate(cfg_activate),
      .commit_win(commit_win),
      .done(inj_done),
      .tbl_bad(inj_tbl_bad),
      .stg_rd_req(stg_rd_req),
      .stg_rd_group(stg_rd_group),
      .stg_rd_ts(stg_rd_ts),
      .stg_rd_cell(stg_rd_cell),
      .stg_rsp_valid(stg_rsp_valid),
      .stg_rsp_hit(stg_rsp_hit),
      .stg_rsp_last(stg_rsp_last),
      .stg_rsp_data(stg_rsp_data),
      .loc_flit(inj_flit),
      .loc_la(inj_la),
      .loc_credit(rtr_in_credit[`EUF_PORT_L*CR_W+:CR_W]),
      .v1_req_valid(v1_req_valid),
      .v1_req_data(v1_req_data),
      .v1_req_ready(v1_req_ready),
      .v1_rsp_valid(tgt_rsp_valid),
      .v1_rsp_data(tgt_rsp_data),
      .v1_rsp_ready(tgt_rsp_ready),
      .sched_wr_en(sched_wr_en),
      .sched_wr_idx(sched_wr_idx),
      .sched_wr_val(sched_wr_val),
      .sched_shadow(sched_shadow),
      .sched_active(sched_active),
      .ev_cell_sent(ev_cell_sent),
      .busy(inj_busy),
      .obs_head(inj_obs_head),
      .obs_tag(inj_obs_tag)
  );

  // ROUTER
  assign rtr_in_flit = {inj_flit, link_in_flit};
  assign rtr_in_la = {inj_la, link_in_la};
  assign link_in_credit = rtr_in_credit[0+:NDIR*CR_W];
  assign link_out_flit = rtr_out_flit[0+:NDIR*LNK_W];
  assign link_out_la = rtr_out_la[0+:NDIR*LA_W];

  euf_rtr #(
      .FLIT_W(FLIT_W),
      .X(TILE_X),
      .Y(TILE_Y),
      .HAS_BF(HAS_BF),
      .BF_X(BF_X),
      .BF_Y(BF_Y)
  ) u_rtr (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .in_flit(rtr_in_flit),
      .in_la(rtr_in_la),
      .in_credit(rtr_in_credit),
      .out_flit(rtr_out_flit),
      .out_la(rtr_out_la),
      .out_credit(rtr_out_credit),
      .out_bf_flit(rtr_bf_flit),
      .out_bf_la(rtr_bf_la),
      .out_bf_credit(rtr_bf_credit),
      .stat_hops(stat_hops),
      .stat_bypass(stat_bypass),
      .obs_fork(rtr_fork)
  );

  // FORKS THIS CYCLE
  // Forking heads can be written at several inputs in one cycle, so the target adds them up.
  assign fork_inc = {2'b00, rtr_fork[0]} + {2'b00, rtr_fork[1]} + {2'b00, rtr_fork[2]}
      + {2'b00, rtr_fork[3]} + {2'b00, rtr_fork[4]};

  // LOCAL OUTPUT SPLIT
  // VN0 goes to the ejector, VN1 requests to the target and VN1 responses out of the tile. Each
  // sink sees the flit with its valid bit cleared unless the flit is its own.
  wire [LNK_W-1:0] local_flit = rtr_out_flit[`EUF_PORT_L*LNK_W+:LNK_W];
  wire local_valid = local_flit[`EUF_LF_VALID];
  wire local_vn = local_flit[`EUF_LF_VN];
  wire local_vc = local_flit[`EUF_LF_VC];
  wire to_ejc = local_valid & ~local_vn;
  wire to_tgt = local_valid & local_vn & ~local_vc;
  wire to_csr = local_valid & local_vn & local_vc;

  assign ej_flit = {local_flit[LNK_W-1:`EUF_LF_VALID+1], to_ejc};
  assign tgt_flit = {local_flit[LNK_W-1:`EUF_LF_VALID+1], to_tgt};
  assign v1_rsp_flit = {local_flit[`EUF_LF_CTRL_W+`EUF_V1_W-1:`EUF_LF_VALID+1], to_csr};

  wire [CR_W-1:0] local_credit;

  assign local_credit[CR_VN0_VC0] = ej_credit[0];
  assign local_credit[CR_VN0_VC1] = ej_credit[1];
  assign local_credit[CR_VN1_VC0] = tgt_credit;
  assign local_credit[CR_VN1_VC1] = v1_rsp_credit;
  assign rtr_out_credit = {local_credit, link_out_credit};

  // EJECTOR
  euf_ejc #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
  ) u_ejc (
      .clk(clk_ejc),
      .rst_n(rst_n),
      .ej_flit(ej_flit),
      .ej_credit(ej_credit),
      .rnd_start(rnd_start),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .rnd_close(rnd_close),
      .rnd_close_num(rnd_close_num),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .pend_armed(pend_armed),
      .bf_sel(1'b0),
      .bf_j(4'd0),
      .busy_ntf(ejc_busy_ntf),
      .busy(ejc_busy),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_base(rel_base),
      .rel_fmt(rel_fmt),
      .rel_src_code(rel_src_code),
      .rel_egr_code(rel_egr_code),
      .rel_mask(rel_mask),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .rd_valid(ejc_rd_valid),
      .rd_ready(ejc_rd_ready),
      .rd_cell(ejc_rd_cell),
      .rd_flit(ejc_rd_flit),
      .rd_data(ejc_rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .ev_cell_recv(ev_cell_recv),
      .ev_late_cell(ev_late_cell),
      .masked_inc(masked_inc),
      /* verilator lint_off PINCONNECTEMPTY */  // beamformer outputs, unused at the X-engine port
      .bf_slot(),
      .bf_drop(),
      /* verilator lint_on PINCONNECTEMPTY */
      .obs_tail(ejc_obs_tail),
      .obs_tag(ejc_obs_tag),
      .pd_valid(pd_valid),
      .pd_vc(pd_vc),
      .pd_first(pd_first),
      .pd_fmt(pd_fmt),
      .pd_data(pd_data),
      .pd_done(pd_done),
      .pd_keep(pd_keep),
      .pd_done_vc(pd_done_vc),
      .pd_idx(pd_idx),
      .pd_blk(pd_blk),
      .pd_alloc(pd_alloc),
      .pd_alloc_idx(pd_alloc_idx),
      .rel_idx(rel_idx),
      .rel_blk(rel_blk),
      .rel_rq(rel_rq),
      .rel_detect(rel_detect),
      .rel_zero(rel_zero)
  );

  assign rel_fire = rel_valid & rel_ready;

  // POWER DETECTOR AND CHANNEL TABLE
  euf_rfi #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
  ) u_rfi (
      .clk(clk_rfi),
      .rst_n(rst_n),
      .pd_valid(pd_valid),
      .pd_vc(pd_vc),
      .pd_first(pd_first),
      .pd_fmt(pd_fmt),
      .pd_data(pd_data),
      .pd_done(pd_done),
      .pd_keep(pd_keep),
      .pd_done_vc(pd_done_vc),
      .pd_idx(pd_idx),
      .pd_blk(pd_blk),
      .pd_alloc(pd_alloc),
      .pd_alloc_idx(pd_alloc_idx),
      .rel_fire(rel_fire),
      .rel_idx(rel_idx),
      .rel_blk(rel_blk),
      .rel_chan(rel_chan),
      .rel_mask(rel_mask),
      .rel_detect(rel_detect),
      .dec_valid(dec_valid),
      .dec_flag(dec_flag),
      .dec_gain(dec_gain),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_entry(tbl_req_entry),
      .tbl_req_wdata(tbl_req_wdata),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_rdata(tbl_rsp_rdata),
      .ev_detected(ev_detected),
      .ev_forced(ev_forced),
      .busy(rfi_busy)
  );

  // SEQUENCER
  euf_seq #(
      .P(P),
      .FLIT_W(FLIT_W)
  ) u_seq (
      .clk(clk_seq),
      .rst_n(rst_n),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_base(rel_base),
      .rel_fmt(rel_fmt),
      .rel_src_code(rel_src_code),
      .rel_egr_code(rel_egr_code),
      .rel_mask(rel_mask),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .rd_valid(ejc_rd_valid),
      .rd_ready(ejc_rd_ready),
      .rd_cell(ejc_rd_cell),
      .rd_flit(ejc_rd_flit),
      .rd_data(ejc_rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .rel_rq(rel_rq),
      .rel_zero(rel_zero),
      .dec_valid(dec_valid),
      .dec_flag(dec_flag),
      .dec_gain(dec_gain),
      .eg_valid(eg_valid),
      .eg_ready(eg_ready),
      .eg_data(eg_data),
      .eg_last(eg_last),
      .eg_rq(eg_rq),
      .eg_zero(eg_zero),
      .eg_gain(eg_gain),
      /* verilator lint_off PINCONNECTEMPTY */  // beamformer port, unused at the X-engine port
      .m_axis_tdata(),
      .m_axis_tvalid(),
      .m_axis_tready(1'b0),
      .m_axis_tlast(),
      .bf_block(),
      /* verilator lint_on PINCONNECTEMPTY */
      .busy(seq_busy)
  );

  // REQUANTIZER
  euf_requant #(
      .FLIT_W(FLIT_W)
  ) u_requant (
      .clk(clk_rq),
      .rst_n(rst_n),
      .s_valid(eg_valid),
      .s_ready(eg_ready),
      .s_data(eg_data),
      .s_last(eg_last),
      .s_rq(eg_rq),
      .s_zero(eg_zero),
      .s_gain(eg_gain),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .sat_inc(sat_inc),
      .busy(rq_busy)
  );

  // BEAMFORMER EJECTOR AND SEQUENCER
  // Only BF_TILE holds the units. Elsewhere the router's beamformer output is idle and the
  // port is tied low.
  generate
    if (HAS_BF) begin : gen_bf
      wire [            5:0] bf_rel_base;
      wire                   bf_rel_fmt;
      wire [            1:0] bf_rel_src_code;
      wire                   bf_rel_egr_code;
      wire [          P-1:0] bf_rel_mask;
      wire [  `EUF_TS_W-1:0] bf_rel_ts;
      wire [`EUF_CHAN_W-1:0] bf_rel_chan;
      wire                   bf_rel_rq;
      wire                   bf_rel_zero;
      wire                   bf_rd_valid;
      wire                   bf_rd_ready;
      wire [            5:0] bf_rd_cell;
      wire [            1:0] bf_rd_flit;
      wire [     FLIT_W-1:0] bf_rd_data;
      wire                   bf_free_valid;
      wire [            4:0] bf_free_cells;
      wire [            1:0] bf_ej_credit;
      // verilator lint_off UNUSEDSIGNAL
      wire                   bf_busy_ntf;  // never into BUSY
      wire                   bf_obs_tail;  // for the checkers
      wire [           15:0] bf_obs_tag;
      // verilator lint_on UNUSEDSIGNAL

      euf_ejc #(
          .P(P),
          .TILE(TILE),
          .FLIT_W(FLIT_W),
          .BF_MODE(1)
      ) u_bf_ejc (
          .clk(clk_bf_ejc),
          .rst_n(rst_n),
          .ej_flit(rtr_bf_flit),
          .ej_credit(bf_ej_credit),
          .rnd_start(rnd_start),
          .rnd_num(rnd_num),
          .rnd_ts(rnd_ts),
          .rnd_group(rnd_group),
          .rnd_cfg(rnd_cfg),
          .rnd_close(rnd_close),
          .rnd_close_num(rnd_close_num),
          .act_cfg(act_cfg),
          .pend_cfg(pend_cfg),
          .pend_armed(pend_armed),
          .bf_sel(bf_sel),
          .bf_j(bf_j),
          .busy_ntf(bf_busy_ntf),
          .busy(bf_ejc_busy),
          .rel_valid(bf_rel_valid),
          .rel_ready(bf_rel_ready),
          .rel_base(bf_rel_base),
          .rel_fmt(bf_rel_fmt),
          .rel_src_code(bf_rel_src_code),
          .rel_egr_code(bf_rel_egr_code),
          .rel_mask(bf_rel_mask),
          .rel_ts(bf_rel_ts),
          .rel_chan(bf_rel_chan),
          .rd_valid(bf_rd_valid),
          .rd_ready(bf_rd_ready),
          .rd_cell(bf_rd_cell),
          .rd_flit(bf_rd_flit),
          .rd_data(bf_rd_data),
          .free_valid(bf_free_valid),
          .free_cells(bf_free_cells),
          .masked_inc(bf_masked_inc),
          .bf_slot(bf_slot),
          .bf_drop(bf_drop),
          .obs_tail(bf_obs_tail),
          .obs_tag(bf_obs_tag),
          .rel_rq(bf_rel_rq),
          .rel_zero(bf_rel_zero),
          /* verilator lint_off PINCONNECTEMPTY */  // X-engine counters and detector taps
          .ev_cell_recv(),
          .ev_late_cell(),
          .pd_valid(),
          .pd_vc(),
          .pd_first(),
          .pd_fmt(),
          .pd_data(),
          .pd_done(),
          .pd_keep(),
          .pd_done_vc(),
          .pd_idx(),
          .pd_blk(),
          .pd_alloc(),
          .pd_alloc_idx(),
          .rel_idx(),
          .rel_blk(),
          .rel_detect()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      assign rtr_bf_credit[CR_VN0_VC0] = bf_ej_credit[0];
      assign rtr_bf_credit[CR_VN0_VC1] = bf_ej_credit[1];
      assign rtr_bf_credit[CR_VN1_VC0] = 1'b0;
      assign rtr_bf_credit[CR_VN1_VC1] = 1'b0;

      euf_seq #(
          .P(P),
          .FLIT_W(FLIT_W),
          .BF_MODE(1)
      ) u_bf_seq (
          .clk(clk_bf_seq),
          .rst_n(rst_n),
          .rel_valid(bf_rel_valid),
          .rel_ready(bf_rel_ready),
          .rel_base(bf_rel_base),
          .rel_fmt(bf_rel_fmt),
          .rel_src_code(bf_rel_src_code),
          .rel_egr_code(bf_rel_egr_code),
          .rel_mask(bf_rel_mask),
          .rel_ts(bf_rel_ts),
          .rel_chan(bf_rel_chan),
          .rel_rq(bf_rel_rq),
          .rel_zero(bf_rel_zero),
          .dec_valid(1'b0),
          .dec_flag(1'b0),
          .dec_gain(16'd0),
          .rd_valid(bf_rd_valid),
          .rd_ready(bf_rd_ready),
          .rd_cell(bf_rd_cell),
          .rd_flit(bf_rd_flit),
          .rd_data(bf_rd_data),
          .free_valid(bf_free_valid),
          .free_cells(bf_free_cells),
          .eg_ready(1'b0),
          /* verilator lint_off PINCONNECTEMPTY */  // no requantizer behind the beamformer port
          .eg_valid(),
          .eg_data(),
          .eg_last(),
          .eg_rq(),
          .eg_zero(),
          .eg_gain(),
          /* verilator lint_on PINCONNECTEMPTY */
          .m_axis_tdata(m_axis_bf_tdata),
          .m_axis_tvalid(m_axis_bf_tvalid),
          .m_axis_tready(m_axis_bf_tready),
          .m_axis_tlast(m_axis_bf_tlast),
          .bf_block(bf_block),
          .busy(bf_seq_busy)
      );
    end else begin : gen_no_bf
      assign rtr_bf_credit = {CR_W{1'b0}};
      assign m_axis_bf_tdata = {`EUF_AXIS_W{1'b0}};
      assign m_axis_bf_tvalid = 1'b0;
      assign m_axis_bf_tlast = 1'b0;
      assign bf_slot = 1'b0;
      assign bf_drop = 1'b0;
      assign bf_rel_valid = 1'b0;
      assign bf_rel_ready = 1'b0;
      assign bf_block = 1'b0;
      assign bf_masked_inc = 5'd0;
      assign bf_ejc_busy = 1'b0;
      assign bf_seq_busy = 1'b0;
    end
  endgenerate

  // TILE TARGET
  assign ev_vec[`EUF_EV_CELL_SENT] = ev_cell_sent;
  assign ev_vec[`EUF_EV_CELL_RECV] = ev_cell_recv;
  assign ev_vec[`EUF_EV_LATE] = ev_late;
  assign ev_vec[`EUF_EV_OVERFLOW] = ev_overflow;
  assign ev_vec[`EUF_EV_GAP] = ev_gap;
  assign ev_vec[`EUF_EV_DUP] = ev_dup;
  assign ev_vec[`EUF_EV_HDR_ERR] = ev_hdr_err;
  assign ev_vec[`EUF_EV_LINK_DOWN] = ev_link_down;
  assign ev_vec[`EUF_EV_LATE_CELL] = ev_late_cell;
  assign ev_vec[`EUF_EV_LEN_ERR] = ev_len_err;
  assign ev_vec[`EUF_EV_DETECTED] = ev_detected;
  assign ev_vec[`EUF_EV_FORCED] = ev_forced;

  euf_tgt #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W),
      .HAS_BF(HAS_BF)
  ) u_tgt (
      .clk(clk),
      .rst_n(rst_n),
      .v1_req_flit(tgt_flit),
      .v1_req_credit(tgt_credit),
      .v1_rsp_valid(tgt_rsp_valid),
      .v1_rsp_data(tgt_rsp_data),
      .v1_rsp_ready(tgt_rsp_ready),
      .ev(ev_vec),
      .hops(stat_hops),
      .bypass(stat_bypass),
      .masked_inc(masked_inc),
      .sat_inc(sat_inc),
      .fork_inc(fork_inc),
      .ev_bf_block(bf_block),
      .ev_bf_drop(bf_drop),
      .bf_masked_inc(bf_masked_inc),
      .sched_wr_en(sched_wr_en),
      .sched_wr_idx(sched_wr_idx),
      .sched_wr_val(sched_wr_val),
      .sched_shadow(sched_shadow),
      .sched_active(sched_active),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_write(tbl_req_write),
      .tbl_req_entry(tbl_req_entry),
      .tbl_req_wdata(tbl_req_wdata),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_rdata(tbl_rsp_rdata),
      .ev_irq(ev_irq)
  );

  // CLOCK ENABLES
  // The ingress writes into the staging and the ejector hands blocks to the sequencer across
  // gated domains, so the pulses that cross also wake the receiving unit. The event pulses of
  // a gated unit keep its clock for one more edge, or a pulse set on the last busy edge would
  // stay high and be counted every cycle. A staging read and a flit for the ejector wake their
  // unit in the cycle they arrive. A beat on the ingress stream lands in the input register on
  // the free clock and wakes the ingress from there.
  // The staging keeps its jump judgement current by itself, because it is busy in every cycle
  // in which the judgement changes, so a commit window does not wake it.
  // The power detector follows the ejector's taps and releases rather than the egress
  // membership alone, because an ejector that drains after a commit still fills and releases
  // blocks. A table request wakes it through the power control, in the request's own cycle.
  wire ing_wake = ing_busy | cfg_activate;
  wire stg_wake = stg_busy | ing_wr_valid | ing_nx_valid | ing_wr_abort | ing_wr_late | ev_late
      | ev_overflow | stg_rd_req;
  wire inj_wake = inj_busy | ev_cell_sent;
  wire ejc_wake = ejc_busy | to_ejc;
  wire seq_wake = seq_busy | rel_valid | dec_valid;
  wire rfi_wake = rfi_busy | pd_valid | pd_done | pd_alloc | rel_valid | tbl_rsp_valid | dec_valid
      | ev_detected | ev_forced;
  wire rq_wake = rq_busy | eg_valid | (|sat_inc);
  wire bf_ejc_wake = bf_ejc_busy | rtr_bf_flit[`EUF_LF_VALID];
  wire bf_seq_wake = bf_seq_busy | bf_rel_valid;

  euf_pwr #(
      .P(P),
      .TILE(TILE),
      .HAS_BF(HAS_BF)
  ) u_pwr (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .pend_armed(pend_armed),
      .ing_busy(ing_wake),
      .stg_busy(stg_wake),
      .inj_busy(inj_wake),
      .ejc_busy(ejc_wake),
      .seq_busy(seq_wake),
      .rfi_busy(rfi_wake),
      .rq_busy(rq_wake),
      .tbl_wake(tbl_req_valid),
      .bf_ejc_busy(bf_ejc_wake),
      .bf_seq_busy(bf_seq_wake),
      .clk_ing(clk_ing),
      .clk_stg(clk_stg),
      .clk_inj(clk_inj),
      .clk_ejc(clk_ejc),
      .clk_seq(clk_seq),
      .clk_rfi(clk_rfi),
      .clk_rq(clk_rq),
      .clk_bf_ejc(clk_bf_ejc),
      .clk_bf_seq(clk_bf_seq)
  );

endmodule
