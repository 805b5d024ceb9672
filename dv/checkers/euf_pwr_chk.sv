// Clock enable checks on one tile's power control.
`include "euf_defs.vh"

module euf_pwr_chk (
    input logic clk,
    input logic rst_n,

    // membership and enables inside euf_pwr
    input logic act_source,
    input logic act_egress,
    input logic pend_source,
    input logic pend_egress,
    input logic ing_wake,
    input logic stg_wake,
    input logic ejc_wake,
    input logic ing_en,
    input logic stg_en,
    input logic inj_en,
    input logic ejc_en,
    input logic seq_en,
    input logic rfi_wake,
    input logic rq_wake,
    input logic rfi_en,
    input logic rq_en,

    // busy lines of the units
    input logic ing_busy,
    input logic stg_busy,
    input logic inj_busy,
    input logic ejc_busy,
    input logic seq_busy,
    input logic rfi_busy,
    input logic rq_busy,

    // valid inputs of the units
    input logic       s_axis_tvalid,
    input logic       cfg_activate,
    input logic       ing_wr_valid,
    input logic       ing_wr_abort,
    input logic       stg_rd_req,
    input logic       stg_rsp_valid,
    input logic       v1_req_valid,
    input logic       v1_rsp_valid,
    input logic       sched_wr_en,
    input logic       commit_win,
    input logic [3:0] loc_credit,
    input logic       ej_valid,
    input logic       rel_valid,
    input logic       ejc_rd_valid,
    input logic       free_valid,
    input logic       pd_valid,
    input logic       pd_done,
    input logic       pd_alloc,
    input logic       dec_valid,
    input logic       tbl_req_valid,
    input logic       tbl_rsp_valid,
    input logic       eg_valid,
    input logic       m_axis_tvalid,

    // buffers
    input logic       stg_buf_valid,
    input logic [6:0] ejc_used,
    input logic [3:0] seq_data_count
);

  // CHECKS LIVE
  // Checks start two cycles after reset releases, so $past never reaches into reset and the
  // registered membership enables have left their reset value.
  logic [1:0] chk_live_reg;
  always @(posedge clk) chk_live_reg <= {chk_live_reg[0], rst_n === 1'b1};
  wire live = (rst_n === 1'b1) && (chk_live_reg === 2'b11);

  int  errors = 0;

  // RESET
  // Every reset edge reaches every unit, so a reset of one cycle returns the whole tile to idle.
  a_reset_open :
  assert property (@(posedge clk) rst_n === 1'b0 |-> stg_en && inj_en && ejc_en && seq_en)
  else begin
    errors++;
    $error("%m: a gated unit was not clocked in a reset cycle");
  end

  a_reset_open_rfi :
  assert property (@(posedge clk) rst_n === 1'b0 |-> rfi_en && rq_en)
  else begin
    errors++;
    $error("%m: detector or requantizer not clocked in a reset cycle");
  end

  a_reset_open_ing :
  assert property (@(posedge clk) rst_n === 1'b0 |-> ing_en)
  else begin
    errors++;
    $error("%m: ingress not clocked in reset");
  end

  // WORK PENDING IS CLOCKED
  // Every unit with a busy line, a valid input or a non-empty buffer has its enable high in the
  // same cycle, so the edge that takes the work is never gated.
  // The ingress input register runs on the free clock, so a beat is taken with the gate off
  // and the ingress clock must follow in the next cycle (a_ing_beat).
  wire ing_pending = ing_busy || cfg_activate;
  wire stg_pending = stg_busy || ing_wr_valid || ing_wr_abort || stg_rd_req || stg_buf_valid;
  wire inj_pending = inj_busy || stg_rsp_valid || v1_req_valid || v1_rsp_valid || sched_wr_en
      || commit_win || cfg_activate || (loc_credit != 4'd0);
  wire ejc_pending = ejc_busy || ej_valid || ejc_rd_valid || free_valid || (ejc_used != 7'd0);
  wire seq_pending = seq_busy || rel_valid || dec_valid || (seq_data_count != 4'd0);
  wire rfi_pending = rfi_busy || pd_valid || pd_done || pd_alloc || rel_valid || tbl_req_valid
      || tbl_rsp_valid || dec_valid;
  // A requantizer that holds an output beat must see the edge that X-engine ready completes.
  wire rq_pending = rq_busy || eg_valid || m_axis_tvalid;

  a_ing_pending :
  assert property (@(posedge clk) disable iff (!live) ing_pending |-> ing_en)
  else begin
    errors++;
    $error("%m: ingress work pending with its clock gated");
  end

  a_ing_beat :
  assert property (@(posedge clk) disable iff (!live) s_axis_tvalid |=> ing_en)
  else begin
    errors++;
    $error("%m: ingress beat taken and its clock not enabled in the next cycle");
  end

  a_stg_pending :
  assert property (@(posedge clk) disable iff (!live) stg_pending |-> stg_en)
  else begin
    errors++;
    $error("%m: staging work pending with its clock gated");
  end

  a_inj_pending :
  assert property (@(posedge clk) disable iff (!live) inj_pending |-> inj_en)
  else begin
    errors++;
    $error("%m: injector work pending with its clock gated");
  end

  a_ejc_pending :
  assert property (@(posedge clk) disable iff (!live) ejc_pending |-> ejc_en)
  else begin
    errors++;
    $error("%m: ejector work pending with its clock gated");
  end

  a_seq_pending :
  assert property (@(posedge clk) disable iff (!live) seq_pending |-> seq_en)
  else begin
    errors++;
    $error("%m: sequencer work pending with its clock gated");
  end

  a_rfi_pending :
  assert property (@(posedge clk) disable iff (!live) rfi_pending |-> rfi_en)
  else begin
    errors++;
    $error("%m: detector or channel table work pending with its clock gated");
  end

  a_rq_pending :
  assert property (@(posedge clk) disable iff (!live) rq_pending |-> rq_en)
  else begin
    errors++;
    $error("%m: requantizer work pending with its clock gated");
  end

  // MEMBERS ARE CLOCKED
  a_ing_open :
  assert property (@(posedge clk) disable iff (!live) act_source || pend_source |-> ing_en)
  else begin
    errors++;
    $error("%m: source ingress gated");
  end

  a_source_open :
  assert property (@(posedge clk) disable iff (!live) $past(
      act_source || pend_source
  ) |-> stg_en && inj_en)
  else begin
    errors++;
    $error("%m: source staging or injector gated");
  end

  a_egress_open :
  assert property (@(posedge clk) disable iff (!live) $past(
      act_egress || pend_egress
  ) |-> ejc_en && seq_en && rfi_en && rq_en)
  else begin
    errors++;
    $error("%m: egress ejector, sequencer, detector or requantizer gated");
  end

  // IDLE UNITS ARE GATED
  a_ing_idle :
  assert property (@(posedge clk) disable iff (!live)
      !(act_source || pend_source) && !ing_wake |-> !ing_en)
  else begin
    errors++;
    $error("%m: idle ingress clocked");
  end

  a_stg_idle :
  assert property (@(posedge clk) disable iff (!live) !$past(
      act_source || pend_source
  ) && !stg_wake |-> !stg_en)
  else begin
    errors++;
    $error("%m: idle staging clocked");
  end

  a_ejc_idle :
  assert property (@(posedge clk) disable iff (!live) !$past(
      act_egress || pend_egress
  ) && !ejc_wake |-> !ejc_en)
  else begin
    errors++;
    $error("%m: idle ejector clocked");
  end

  a_rfi_idle :
  assert property (@(posedge clk) disable iff (!live) !$past(
      act_egress || pend_egress
  ) && !rfi_wake && !tbl_req_valid |-> !rfi_en)
  else begin
    errors++;
    $error("%m: idle detector clocked");
  end

  a_rq_idle :
  assert property (@(posedge clk) disable iff (!live) !$past(
      act_egress || pend_egress
  ) && !rq_wake |-> !rq_en)
  else begin
    errors++;
    $error("%m: idle requantizer clocked");
  end

  c_rfi_gated :
  cover property (@(posedge clk) disable iff (!live) !rfi_en);

  c_rq_gated :
  cover property (@(posedge clk) disable iff (!live) !rq_en);

  c_rfi_table_wake :
  cover property (@(posedge clk) disable iff (!live) !rfi_en ##1 rfi_en && tbl_req_valid);

  c_ing_gated :
  cover property (@(posedge clk) disable iff (!live) !ing_en);

  c_stg_gated :
  cover property (@(posedge clk) disable iff (!live) !stg_en);

  c_ejc_gated :
  cover property (@(posedge clk) disable iff (!live) !ejc_en);

  c_ing_wake :
  cover property (@(posedge clk) disable iff (!live) !ing_en ##1 ing_en && s_axis_tvalid);

  c_ejc_wake :
  cover property (@(posedge clk) disable iff (!live) !ejc_en ##1 ejc_en && ej_valid);

endmodule

// The checker sits at the tile, so that it sees the units' own busy lines and inputs next to
// the enables.
bind euf_tile euf_pwr_chk u_euf_pwr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .act_source    (u_pwr.act_source),
    .act_egress    (u_pwr.act_egress),
    .pend_source   (u_pwr.pend_source),
    .pend_egress   (u_pwr.pend_egress),
    .ing_wake      (u_pwr.ing_busy),
    .stg_wake      (u_pwr.stg_busy),
    .ejc_wake      (u_pwr.ejc_busy),
    .ing_en        (u_pwr.obs_en_ing),
    .stg_en        (u_pwr.obs_en_stg),
    .inj_en        (u_pwr.obs_en_inj),
    .ejc_en        (u_pwr.obs_en_ejc),
    .seq_en        (u_pwr.obs_en_seq),
    .rfi_wake      (u_pwr.rfi_busy),
    .rq_wake       (u_pwr.rq_busy),
    .rfi_en        (u_pwr.obs_en_rfi),
    .rq_en         (u_pwr.obs_en_rq),
    .ing_busy      (u_ing.busy),
    .stg_busy      (u_stg.busy),
    .inj_busy      (u_inj.busy),
    .ejc_busy      (u_ejc.busy),
    .seq_busy      (u_seq.busy),
    .rfi_busy      (u_rfi.busy),
    .rq_busy       (u_requant.busy),
    .s_axis_tvalid (s_axis_tvalid),
    .cfg_activate  (cfg_activate),
    .ing_wr_valid  (ing_wr_valid),
    .ing_wr_abort  (ing_wr_abort),
    .stg_rd_req    (stg_rd_req),
    .stg_rsp_valid (stg_rsp_valid),
    .v1_req_valid  (v1_req_valid),
    .v1_rsp_valid  (tgt_rsp_valid),
    .sched_wr_en   (sched_wr_en),
    .commit_win    (commit_win),
    .loc_credit    (rtr_in_credit[`EUF_PORT_L*`EUF_CR_W+:`EUF_CR_W]),
    .ej_valid      (ej_flit[`EUF_LF_VALID]),
    .rel_valid     (rel_valid),
    .ejc_rd_valid  (ejc_rd_valid),
    .free_valid    (free_valid),
    .pd_valid      (pd_valid),
    .pd_done       (pd_done),
    .pd_alloc      (pd_alloc),
    .dec_valid     (dec_valid),
    .tbl_req_valid (tbl_req_valid),
    .tbl_rsp_valid (tbl_rsp_valid),
    .eg_valid      (eg_valid),
    .m_axis_tvalid (m_axis_tvalid),
    .stg_buf_valid (u_stg.buf_valid),
    .ejc_used      (u_ejc.used_reg),
    .seq_data_count(u_seq.data_count)
);
