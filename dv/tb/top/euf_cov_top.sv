// Functional coverage at the top level: modes, commits, error cases, ejection and backpressure.
`include "euf_defs.vh"
module euf_cov_top #(
    parameter int P = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic [P*128-1:0] s_axis_tdata,
    input logic [    P-1:0] s_axis_tvalid,
    input logic [    P-1:0] s_axis_tready,
    input logic [    P-1:0] s_axis_tlast,
    input logic [P*128-1:0] m_axis_tdata,
    input logic [    P-1:0] m_axis_tvalid,
    input logic [    P-1:0] m_axis_tready,
    input logic [    P-1:0] m_axis_tlast,
    input logic             s_apb_psel,
    input logic             s_apb_penable,
    input logic             s_apb_pwrite,
    input logic [     15:0] s_apb_paddr,
    input logic [     31:0] s_apb_pwdata,
    input logic [      3:0] s_apb_pstrb,
    input logic             s_apb_pready,
    input logic             s_apb_pslverr
);

  localparam int CFG_W = `EUF_CFG_W;
  localparam int NV = P + `EUF_NV_EXTRA;
  localparam int SCHED_W = `EUF_ROUND_SLOTS * `EUF_CELL_IDX_W;
  localparam int SHORT_STALL = 16;  // shorter stall runs come from random backpressure
  localparam int LONG_STALL = 1000;
  localparam int COMMIT_STALL = 64;  // egress stalled at least this long when a commit lands
  localparam int TLAST_RECENT = 16;  // a length error this soon after tlast is a short frame

  // OBSERVATION
  // Unit events and observation points of every tile, at the names the bound checkers use.
  logic [P-1:0] ev_gap;
  logic [P-1:0] ev_dup;
  logic [P-1:0] ev_hdr_err;
  logic [P-1:0] ev_len_err;
  logic [P-1:0] ev_link_down;
  logic [P-1:0] ev_late_group;
  logic [P-1:0] ev_stale_arrival;
  logic [P-1:0] ev_stale_scrub;
  logic [P-1:0] ev_overflow_whole;
  logic [P-1:0] ev_overflow_unsafe;
  logic [P-1:0] ev_late_cell;
  logic [P-1:0] inj_head;
  logic [P-1:0] ejc_tail;
  logic [P-1:0] rfi_decide;
  logic [P-1:0] rfi_detected;
  logic [P-1:0] rfi_forced;
  logic [P-1:0] rfi_zeroed_last;
  logic [P-1:0] rfi_zeroed_rq;
  logic [P-1:0] tbl_write_held;
  logic [P-1:0] tbl_write_same_entry;
  logic [P*`EUF_SAT_W-1:0] sat_inc;
  logic [P-1:0] rel_fire;
  logic [P*12-1:0] rel_entry;  // channel table entry of a release
  logic [P*12-1:0] tbl_index;  // RFI_INDEX of the tile
  logic irq_rfi;
  logic irq_rfi_enabled;
  logic irq_out;
  logic [P*NV-1:0] ntf_own;
  logic [P*SCHED_W-1:0] sched_pending;
  logic [P*SCHED_W-1:0] sched_active;
  logic [CFG_W-1:0] act_cfg;
  logic [CFG_W-1:0] pend_cfg;
  logic [CFG_W-1:0] rnd_cfg;
  logic rnd_start;
  logic cfg_activate;
  logic [2:0] phase;

  for (genvar t = 0; t < P; t++) begin : gen_tile_obs
    assign ev_gap[t] = tb_top.u_dut.gen_tile[t].u_tile.u_ing.ev_gap;
    assign ev_dup[t] = tb_top.u_dut.gen_tile[t].u_tile.u_ing.ev_dup;
    assign ev_hdr_err[t] = tb_top.u_dut.gen_tile[t].u_tile.u_ing.ev_hdr_err;
    assign ev_len_err[t] = tb_top.u_dut.gen_tile[t].u_tile.u_ing.ev_len_err;
    assign ev_link_down[t] = tb_top.u_dut.gen_tile[t].u_tile.u_ing.ev_link_down;
    assign ev_late_group[t] = tb_top.u_dut.gen_tile[t].u_tile.u_stg.ing_wr_late;
    assign ev_stale_arrival[t] = tb_top.u_dut.gen_tile[t].u_tile.u_stg.w_take
        && tb_top.u_dut.gen_tile[t].u_tile.u_stg.w_stale;
    assign ev_stale_scrub[t] = tb_top.u_dut.gen_tile[t].u_tile.u_stg.scrub_free;
    assign ev_overflow_whole[t] = tb_top.u_dut.gen_tile[t].u_tile.u_stg.w_drop_first;
    assign ev_overflow_unsafe[t] = tb_top.u_dut.gen_tile[t].u_tile.u_stg.w_unsafe;
    assign ev_late_cell[t] = tb_top.u_dut.gen_tile[t].u_tile.u_ejc.ev_late_cell;
    assign inj_head[t] = tb_top.u_dut.gen_tile[t].u_tile.u_inj.obs_head;
    assign ejc_tail[t] = tb_top.u_dut.gen_tile[t].u_tile.u_ejc.obs_tail;
    assign rfi_decide[t] = tb_top.u_dut.gen_tile[t].u_tile.u_rfi.d1_valid_reg;
    assign rfi_detected[t] = tb_top.u_dut.gen_tile[t].u_tile.u_rfi.detected;
    assign rfi_forced[t] = tb_top.u_dut.gen_tile[t].u_tile.u_rfi.force_flag;
    assign rfi_zeroed_last[t] = tb_top.u_dut.gen_tile[t].u_tile.u_seq.eg_valid
        && tb_top.u_dut.gen_tile[t].u_tile.u_seq.eg_ready
        && tb_top.u_dut.gen_tile[t].u_tile.u_seq.eg_last
        && tb_top.u_dut.gen_tile[t].u_tile.u_seq.eg_zero;
    assign rfi_zeroed_rq[t] = tb_top.u_dut.gen_tile[t].u_tile.u_seq.eg_rq;
    assign tbl_write_held[t] = tb_top.u_dut.gen_tile[t].u_tile.u_rfi.rel_fire
        && tb_top.u_dut.gen_tile[t].u_tile.u_rfi.req_pending_reg
        && tb_top.u_dut.gen_tile[t].u_tile.u_rfi.req_entry_reg
        && tb_top.u_dut.gen_tile[t].u_tile.u_rfi.req_write_reg;
    assign tbl_write_same_entry[t] = tbl_write_held[t]
        && (tb_top.u_dut.gen_tile[t].u_tile.u_rfi.index_reg
            == tb_top.u_dut.gen_tile[t].u_tile.u_rfi.rel_index);
    assign sat_inc[t*`EUF_SAT_W+:`EUF_SAT_W] = tb_top.u_dut.gen_tile[t].u_tile.sat_inc;
    assign rel_fire[t] = tb_top.u_dut.gen_tile[t].u_tile.u_rfi.rel_fire;
    assign rel_entry[t*12+:12] = 12'(tb_top.u_dut.gen_tile[t].u_tile.u_rfi.rel_index);
    assign tbl_index[t*12+:12] = 12'(tb_top.u_dut.gen_tile[t].u_tile.u_rfi.index_reg);
    assign ntf_own[t*NV+:NV] = tb_top.u_dut.gen_tile[t].u_tile.u_mode.ntf_own;
    assign sched_pending[t*SCHED_W+:SCHED_W] = tb_top.u_dut.gen_tile[t].u_tile.u_inj.sched_pending;
    assign sched_active[t*SCHED_W+:SCHED_W] = tb_top.u_dut.gen_tile[t].u_tile.u_inj.sched_active;
  end

  assign act_cfg = tb_top.u_dut.gen_tile[0].u_tile.u_mode.act_cfg;
  assign pend_cfg = tb_top.u_dut.gen_tile[0].u_tile.u_mode.pend_cfg;
  assign rnd_cfg = tb_top.u_dut.gen_tile[0].u_tile.u_mode.rnd_cfg;
  assign rnd_start = tb_top.u_dut.gen_tile[0].u_tile.u_mode.rnd_start;
  assign cfg_activate = tb_top.u_dut.gen_tile[0].u_tile.u_mode.cfg_activate;
  assign phase = tb_top.u_dut.gen_tile[0].u_tile.u_mode.phase;
  assign irq_rfi = tb_top.u_dut.u_csr.irq_status_reg[`EUF_IRQ_RFI];
  assign irq_rfi_enabled = tb_top.u_dut.u_csr.irq_enable_reg[`EUF_IRQ_RFI];
  assign irq_out = tb_top.irq;

  logic live_reg;
  always @(posedge clk) live_reg <= (rst_n === 1'b1);
  wire live = (rst_n === 1'b1) && (live_reg === 1'b1);

  // BINS
  typedef enum int {
    ERR_HDR_CONTENT,
    ERR_HDR_WINDOW,
    ERR_GAP,
    ERR_DUP,
    ERR_LEN_SHORT,
    ERR_LEN_LONG,
    ERR_LATE_GROUP,
    ERR_OVERFLOW_WHOLE,
    ERR_STALE_ARRIVAL,
    ERR_STALE_SCRUB,
    ERR_OVERFLOW_UNSAFE,
    ERR_LINK_DOWN,
    ERR_LATE_CELL,
    ERR_NACK_TABLE,
    ERR_NACK_OTHER,
    ERR_APB_PENDING_WRITE,
    ERR_APB_COMMIT_PENDING,
    ERR_APB_BAD_READ,
    ERR_APB_BAD_WRITE,
    ERR_APB_RO_WRITE,
    ERR_APB_BAD_CTRL,
    ERR_APB_TILE_STROBE,
    ERR_COUNT
  } err_e;

  typedef enum int {
    COMMIT_LAND_IDLE,
    COMMIT_LAND_IN_FLIGHT,
    COMMIT_FMT,
    COMMIT_SOURCES,
    COMMIT_EGRESS,
    COMMIT_CHANNELS,
    COMMIT_SCHED_RELOAD,
    COMMIT_SCHED_RELOAD_IN_FLIGHT,
    COMMIT_COUNT
  } commit_e;

  typedef enum int {
    REL_COMPLETE,
    REL_MISS_ONE,
    REL_MISS_SOME,
    REL_MISS_ALL,
    REL_COUNT
  } release_e;

  typedef enum int {
    BP_NONE,
    BP_RANDOM,
    BP_BURST,
    BP_LONG,
    BP_COMMIT,
    BP_COUNT
  } bp_e;

  typedef enum int {
    RFI_DETECTED_ONLY,
    RFI_FORCED_ONLY,
    RFI_DETECTED_FORCED,
    RFI_ZEROED,
    RFI_ZEROED_RQ,
    RFI_RQ_CLIPPED,
    RFI_RQ_UNCLIPPED,
    RFI_RQ_EGR_P,
    RFI_RQ_EGR_P2,
    RFI_RELEASE_AT_SETUP,
    RFI_RELEASE_DURING_WRITE,
    RFI_RELEASE_AT_PREADY,
    RFI_WRITE_HELD,
    RFI_WRITE_HELD_SAME_ENTRY,
    RFI_IRQ_STATUS,
    RFI_IRQ_RAISED,
    RFI_CTRL_RQ_44,
    RFI_COUNT
  } rfi_e;

  longint mode_hits[2][3][2];
  longint chan_hits[3];
  longint commit_hits[COMMIT_COUNT];
  longint err_hits[ERR_COUNT];
  longint release_hits[REL_COUNT];
  longint bp_hits[BP_COUNT];
  longint read_hits[2];
  longint rfi_hits[RFI_COUNT];

  initial begin
    foreach (mode_hits[f, s, e]) mode_hits[f][s][e] = 0;
    foreach (chan_hits[c]) chan_hits[c] = 0;
    foreach (commit_hits[c]) commit_hits[c] = 0;
    foreach (err_hits[c]) err_hits[c] = 0;
    foreach (release_hits[c]) release_hits[c] = 0;
    foreach (bp_hits[c]) bp_hits[c] = 0;
    foreach (read_hits[c]) read_hits[c] = 0;
    foreach (rfi_hits[c]) rfi_hits[c] = 0;
  end

  // COVERGROUPS
  int sample_fmt;
  int sample_src;
  int sample_egr;
  int sample_chan;
  int sample_commit;
  int sample_err;
  int sample_release;
  int sample_bp;
  int sample_read;
  int sample_rfi;

  covergroup cg_mode;
    cp_fmt: coverpoint sample_fmt {bins fmt[] = {[0 : 1]};}
    cp_src: coverpoint sample_src {bins src[] = {[0 : 2]};}
    cp_egr: coverpoint sample_egr {bins egr[] = {[0 : 1]};}
    cp_chan: coverpoint sample_chan {bins chan[] = {[0 : 2]};}
    x_fmt_src_egr: cross cp_fmt, cp_src, cp_egr;
  endgroup

  covergroup cg_event;
    cp_commit: coverpoint sample_commit {bins commit[] = {[0 : COMMIT_COUNT - 1]};}
    cp_err: coverpoint sample_err {bins err[] = {[0 : ERR_COUNT - 1]};}
    cp_release: coverpoint sample_release {bins outcome[] = {[0 : REL_COUNT - 1]};}
    cp_bp: coverpoint sample_bp {bins bp[] = {[0 : BP_COUNT - 1]};}
    cp_read: coverpoint sample_read {bins read[] = {[0 : 1]};}
    cp_rfi: coverpoint sample_rfi {bins rfi[] = {[0 : RFI_COUNT - 1]};}
  endgroup

  cg_mode cov_mode = new();
  cg_event cov_event = new();

  // Every event sample sets one point and leaves the others outside their bins.
  function automatic void clear_event_points();
    sample_commit = -1;
    sample_err = -1;
    sample_release = -1;
    sample_bp = -1;
    sample_read = -1;
    sample_rfi = -1;
  endfunction

  function automatic void hit_commit(commit_e c);
    clear_event_points();
    sample_commit = int'(c);
    cov_event.sample();
    commit_hits[c]++;
  endfunction

  function automatic void hit_err(err_e c);
    clear_event_points();
    sample_err = int'(c);
    cov_event.sample();
    err_hits[c]++;
  endfunction

  function automatic void hit_release(release_e c);
    clear_event_points();
    sample_release = int'(c);
    cov_event.sample();
    release_hits[c]++;
  endfunction

  function automatic void hit_bp(bp_e c, longint count);
    clear_event_points();
    sample_bp = int'(c);
    cov_event.sample();
    bp_hits[c] += count;
  endfunction

  function automatic void hit_read(int c);
    clear_event_points();
    sample_read = c;
    cov_event.sample();
    read_hits[c]++;
  endfunction

  function automatic void hit_rfi(rfi_e c);
    clear_event_points();
    sample_rfi = int'(c);
    cov_event.sample();
    rfi_hits[c]++;
  endfunction

  // MODES
  // One sample per round, at tile 0, in the configuration that the round carries.
  always @(posedge clk) begin
    if (live && rnd_start === 1'b1) begin
      int cblk;
      sample_fmt = int'(rnd_cfg[`EUF_CFG_FMT_BIT]);
      sample_src = int'(rnd_cfg[`EUF_CFG_SRC_LSB+:2]);
      sample_egr = int'(rnd_cfg[`EUF_CFG_EGR_BIT]);
      cblk = int'(rnd_cfg[`EUF_CFG_CBLK_LSB+:5]);
      sample_chan = (cblk == 2) ? 0 : (cblk == 16) ? 2 : 1;
      cov_mode.sample();
      if (sample_src < 3) mode_hits[sample_fmt][sample_src][sample_egr]++;
      chan_hits[sample_chan]++;
    end
  end

  // CELLS IN FLIGHT
  longint cells_in_flight;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) cells_in_flight <= 0;
    else cells_in_flight <= cells_in_flight + longint'($countones(inj_head))
        - longint'($countones(ejc_tail));
  end

  // COMMITS
  logic [CFG_W-1:0] act_cfg_prev;
  logic [P*SCHED_W-1:0] sched_active_prev;

  always @(posedge clk) begin
    act_cfg_prev <= act_cfg;
    sched_active_prev <= sched_active;
    if (live) begin
      if (cfg_activate === 1'b1) begin
        hit_commit(cells_in_flight > 0 ? COMMIT_LAND_IN_FLIGHT : COMMIT_LAND_IDLE);
      end
      if (act_cfg[`EUF_CFG_FMT_BIT] !== act_cfg_prev[`EUF_CFG_FMT_BIT]) hit_commit(COMMIT_FMT);
      if (act_cfg[`EUF_CFG_SRC_LSB+:2] !== act_cfg_prev[`EUF_CFG_SRC_LSB+:2]) begin
        hit_commit(COMMIT_SOURCES);
      end
      if (act_cfg[`EUF_CFG_EGR_BIT] !== act_cfg_prev[`EUF_CFG_EGR_BIT]) hit_commit(COMMIT_EGRESS);
      if (act_cfg[`EUF_CFG_CBLK_LSB+:5] !== act_cfg_prev[`EUF_CFG_CBLK_LSB+:5]) begin
        hit_commit(COMMIT_CHANNELS);
      end
      if (sched_active !== sched_active_prev) begin
        hit_commit(COMMIT_SCHED_RELOAD);
        if (cells_in_flight > 0) hit_commit(COMMIT_SCHED_RELOAD_IN_FLIGHT);
      end
    end
  end

  // REFUSED COMMITS
  // A tile raises NACK from phase 0 of the nack window, and its pending table holds the copy
  // of the commit window from phase 1, so a copy that is not a permutation names the reason.
  function automatic bit is_perm(logic [SCHED_W-1:0] table_bits);
    logic [`EUF_ROUND_SLOTS-1:0] seen;
    seen = '0;
    for (int k = 0; k < `EUF_ROUND_SLOTS; k++) begin
      seen[table_bits[k*`EUF_CELL_IDX_W+:`EUF_CELL_IDX_W]] = 1'b1;
    end
    return seen == '1;
  endfunction

  logic window_nack;
  logic window_bad_table;

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || phase == 3'd0) begin
      window_nack <= 1'b0;
      window_bad_table <= 1'b0;
    end
    if (live) begin
      bit nack;
      bit bad_table;
      nack = (phase == 3'd0) ? 1'b0 : window_nack;
      bad_table = (phase == 3'd0) ? 1'b0 : window_bad_table;
      for (int t = 0; t < P; t++) begin
        if (ntf_own[t*NV+P+`EUF_NV_NACK] === 1'b1) begin
          nack = 1'b1;
          if (!is_perm(sched_pending[t*SCHED_W+:SCHED_W])) bad_table = 1'b1;
        end
      end
      window_nack <= nack;
      window_bad_table <= bad_table;
      if (phase == 3'd7 && nack) hit_err(bad_table ? ERR_NACK_TABLE : ERR_NACK_OTHER);
    end
  end

  // INGRESS HEADERS
  // The beat after reset or after tlast is taken as a port's header. A header error is one of
  // content (sync, port, or a format and channel count that match neither the active nor the
  // pending configuration) or otherwise of the window.
  logic [P-1:0] expect_header;
  logic [127:0] header_beat[P];
  int since_tlast[P];

  function automatic bit header_content_bad(int p, logic [127:0] h);
    bit match_act;
    bit match_pend;
    if (h[`EUF_IH_SYNC_LSB+:32] != `EUF_IH_SYNC) return 1'b1;
    if (int'(h[`EUF_IH_PORT_LSB+:4]) != p) return 1'b1;
    match_act = h[`EUF_IH_FMT_BIT] == act_cfg[`EUF_CFG_FMT_BIT]
        && h[`EUF_IH_CBLK_LSB+:5] == act_cfg[`EUF_CFG_CBLK_LSB+:5];
    match_pend = h[`EUF_IH_FMT_BIT] == pend_cfg[`EUF_CFG_FMT_BIT]
        && h[`EUF_IH_CBLK_LSB+:5] == pend_cfg[`EUF_CFG_CBLK_LSB+:5];
    return !(match_act || match_pend);
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (rst_n !== 1'b1) begin
        expect_header[p] <= 1'b1;
        since_tlast[p] <= 1 << 20;
      end else begin
        if (s_axis_tvalid[p] === 1'b1 && s_axis_tready[p] === 1'b1) begin
          if (expect_header[p]) header_beat[p] <= s_axis_tdata[p*128+:128];
          expect_header[p] <= (s_axis_tlast[p] === 1'b1);
          since_tlast[p] <= (s_axis_tlast[p] === 1'b1) ? 0 : since_tlast[p] + 1;
        end else if (since_tlast[p] < (1 << 20)) begin
          since_tlast[p] <= since_tlast[p] + 1;
        end
      end
    end
  end

  // ERROR EVENTS
  always @(posedge clk) begin
    if (live) begin
      for (int p = 0; p < P; p++) begin
        if (ev_hdr_err[p] === 1'b1) begin
          hit_err(header_content_bad(p, header_beat[p]) ? ERR_HDR_CONTENT : ERR_HDR_WINDOW);
        end
        if (ev_gap[p] === 1'b1) hit_err(ERR_GAP);
        if (ev_dup[p] === 1'b1) hit_err(ERR_DUP);
        if (ev_len_err[p] === 1'b1) begin
          hit_err(since_tlast[p] < TLAST_RECENT ? ERR_LEN_SHORT : ERR_LEN_LONG);
        end
        if (ev_late_group[p] === 1'b1) hit_err(ERR_LATE_GROUP);
        if (ev_overflow_whole[p] === 1'b1) hit_err(ERR_OVERFLOW_WHOLE);
        if (ev_stale_arrival[p] === 1'b1) hit_err(ERR_STALE_ARRIVAL);
        if (ev_stale_scrub[p] === 1'b1) hit_err(ERR_STALE_SCRUB);
        if (ev_overflow_unsafe[p] === 1'b1) hit_err(ERR_OVERFLOW_UNSAFE);
        if (ev_link_down[p] === 1'b1) hit_err(ERR_LINK_DOWN);
        if (ev_late_cell[p] === 1'b1) begin
          hit_err(ERR_LATE_CELL);
        end
      end
    end
  end

  // APB REFUSALS
  localparam logic [15:0] TileEnd = 16'(`EUF_RA_TILE_BASE + P * 256);

  function automatic err_e apb_refusal(logic write, logic [15:0] addr, logic [31:0] data,
                                       logic [3:0] strobe);
    logic [7:0] offset;
    offset = addr[7:0];
    if (addr[1:0] != 2'd0) return write ? ERR_APB_BAD_WRITE : ERR_APB_BAD_READ;
    if (addr <= `EUF_RA_BF_RANGE_ACT) begin
      if (!write) return ERR_APB_BAD_READ;
      case (addr)
        // A whole-word write with legal fields can only have been refused as pending.
        `EUF_RA_BF_SEL: begin
          if (strobe != 4'hF || int'(data[15:8]) >= (32 << data[2:1])) return ERR_APB_BAD_CTRL;
          return ERR_APB_PENDING_WRITE;
        end
        `EUF_RA_BF_RANGE: begin
          if (strobe != 4'hF || data[12:0] > data[28:16]) return ERR_APB_BAD_CTRL;
          return ERR_APB_PENDING_WRITE;
        end
        `EUF_RA_CMD: return ERR_APB_COMMIT_PENDING;
        `EUF_RA_CTRL: begin
          if (strobe[0] && data[3:2] == 2'd3) return ERR_APB_BAD_CTRL;
          if (strobe[1] && (data[12:8] < 5'd2 || data[12:8] > 5'd16)) return ERR_APB_BAD_CTRL;
          if (strobe[0] && data[`EUF_CTRL_RQ_BIT] && data[`EUF_CTRL_FMT_BIT]) return ERR_APB_BAD_CTRL;
          return ERR_APB_PENDING_WRITE;
        end
        `EUF_RA_STS_LO, `EUF_RA_STS_HI, `EUF_RA_DRAIN, `EUF_RA_LTO: return ERR_APB_PENDING_WRITE;
        `EUF_RA_IRQ_STATUS, `EUF_RA_IRQ_ENABLE: return ERR_APB_BAD_WRITE;
        default: return ERR_APB_RO_WRITE;
      endcase
    end
    if (addr < `EUF_RA_TILE_BASE || addr >= TileEnd) begin
      return write ? ERR_APB_BAD_WRITE : ERR_APB_BAD_READ;
    end
    if (offset > `EUF_TA_BF_MASKED) return write ? ERR_APB_BAD_WRITE : ERR_APB_BAD_READ;
    if (!write) return ERR_APB_BAD_READ;
    if (strobe != 4'hF) return ERR_APB_TILE_STROBE;
    if (offset < `EUF_TA_SCHED || offset >= `EUF_TA_SCHED_ACT) return ERR_APB_RO_WRITE;
    return ERR_APB_PENDING_WRITE;
  endfunction

  // TILE-WINDOW READS UNDER LOAD
  logic           access_open;
  logic [P-1:0]   access_ports;  // ingress ports with a beat during the access
  logic           access_stalled;  // an egress port stalled in every cycle of the access

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      access_open <= 1'b0;
    end else if (s_apb_psel === 1'b1) begin
      logic [P-1:0] ports;
      logic stalled;
      ports = access_open ? access_ports : '0;
      stalled = access_open ? access_stalled : 1'b1;
      ports |= s_axis_tvalid & s_axis_tready;
      stalled &= ((m_axis_tvalid & ~m_axis_tready) != '0);
      access_ports <= ports;
      access_stalled <= stalled;
      access_open <= !(s_apb_penable === 1'b1 && s_apb_pready === 1'b1);
      if (live && s_apb_penable === 1'b1 && s_apb_pready === 1'b1) begin
        if (s_apb_pslverr === 1'b1) begin
          hit_err(apb_refusal(s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb));
          if (s_apb_pwrite === 1'b1 && s_apb_paddr == `EUF_RA_CTRL && s_apb_pstrb[0] === 1'b1
              && s_apb_pwdata[`EUF_CTRL_RQ_BIT] === 1'b1 && s_apb_pwdata[`EUF_CTRL_FMT_BIT] === 1'b1) begin
            hit_rfi(RFI_CTRL_RQ_44);
          end
        end else if (!s_apb_pwrite && s_apb_paddr >= `EUF_RA_TILE_BASE) begin
          if (ports == '1) hit_read(0);
          if (stalled) hit_read(1);
        end
      end
    end else begin
      access_open <= 1'b0;
    end
  end

  // EJECTION
  // Each egress block header gives the block's mask and source count.
  logic [P-1:0] egress_header;

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (rst_n !== 1'b1) begin
        egress_header[p] <= 1'b1;
      end else if (m_axis_tvalid[p] === 1'b1 && m_axis_tready[p] === 1'b1) begin
        egress_header[p] <= (m_axis_tlast[p] === 1'b1);
        if (egress_header[p] && live) begin
          logic [127:0] h;
          int sources;
          int missing;
          h = m_axis_tdata[p*128+:128];
          sources = P >> int'(h[`EUF_EH_SRC_LSB+:2]);
          missing = sources - $countones(h[`EUF_EH_MASK_LSB+:16] & 16'((1 << sources) - 1));
          if (missing == 0) hit_release(REL_COMPLETE);
          else if (missing == sources) hit_release(REL_MISS_ALL);
          else if (missing == 1) hit_release(REL_MISS_ONE);
          else hit_release(REL_MISS_SOME);
        end
      end
    end
  end

  // RFI FLAGS AND REQUANTIZATION
  // A block's flag is decided in the cycle after its release, from its detection and the force
  // bit of its entry. A zeroed block is counted at its last beat into the requantizer, and a
  // requantized block at its last beat at the port, with the clips of its beats summed from the
  // requantizer's count, which each beat raises in its first cycle at the port.
  int  rq_clips[P];
  bit  rq_block[P];
  bit  irq_rfi_prev;

  always @(posedge clk) begin
    for (int t = 0; t < P; t++) begin
      if (live && rfi_decide[t] === 1'b1) begin
        if (rfi_detected[t] === 1'b1 && rfi_forced[t] === 1'b1) hit_rfi(RFI_DETECTED_FORCED);
        else if (rfi_detected[t] === 1'b1) hit_rfi(RFI_DETECTED_ONLY);
        else if (rfi_forced[t] === 1'b1) hit_rfi(RFI_FORCED_ONLY);
      end
      if (live && rfi_zeroed_last[t] === 1'b1) begin
        hit_rfi(rfi_zeroed_rq[t] === 1'b1 ? RFI_ZEROED_RQ : RFI_ZEROED);
      end
      if (live && tbl_write_held[t] === 1'b1) hit_rfi(RFI_WRITE_HELD);
      if (live && tbl_write_same_entry[t] === 1'b1) hit_rfi(RFI_WRITE_HELD_SAME_ENTRY);
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      int clips;
      clips = rq_clips[p] + int'(sat_inc[p*`EUF_SAT_W+:`EUF_SAT_W]);
      if (rst_n !== 1'b1) begin
        rq_clips[p] <= 0;
        rq_block[p] <= 1'b0;
      end else if (m_axis_tvalid[p] === 1'b1 && m_axis_tready[p] === 1'b1) begin
        if (egress_header[p]) begin
          logic [127:0] h;
          h = m_axis_tdata[p*128+:128];
          rq_block[p] <= h[`EUF_EH_RQ_BIT];
          rq_clips[p] <= 0;
          if (live && h[`EUF_EH_RQ_BIT]) begin
            hit_rfi(h[`EUF_EH_EGR_BIT] ? RFI_RQ_EGR_P2 : RFI_RQ_EGR_P);
          end
        end else if (m_axis_tlast[p] === 1'b1) begin
          if (live && rq_block[p]) hit_rfi(clips > 0 ? RFI_RQ_CLIPPED : RFI_RQ_UNCLIPPED);
          rq_clips[p] <= 0;
        end else begin
          rq_clips[p] <= clips;
        end
      end else begin
        rq_clips[p] <= clips;
      end
    end
  end

  // Releases of the entry that an RFI_ENTRY write acts on, by where they fall in the access: in
  // its setup cycle, between that and PREADY, or in the PREADY cycle. Only one tile-window
  // access is in flight, so the tile's index register names the entry throughout.
  bit entry_write_open;
  int entry_write_tile;
  logic [11:0] entry_write_index;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      entry_write_open <= 1'b0;
    end else if (s_apb_psel === 1'b1 && s_apb_penable !== 1'b1) begin
      int t;
      t = int'((s_apb_paddr - `EUF_RA_TILE_BASE) >> 8);
      entry_write_open <= 1'b0;
      if (s_apb_pwrite === 1'b1 && s_apb_paddr >= `EUF_RA_TILE_BASE && t < P
          && s_apb_paddr[7:0] == `EUF_TA_RFI_ENTRY && s_apb_pstrb === 4'hF) begin
        entry_write_open <= 1'b1;
        entry_write_tile <= t;
        entry_write_index <= tbl_index[t*12+:12];
        if (live && rel_fire[t] === 1'b1 && rel_entry[t*12+:12] == tbl_index[t*12+:12]) begin
          hit_rfi(RFI_RELEASE_AT_SETUP);
        end
      end
    end else if (entry_write_open) begin
      bit done;
      done = (s_apb_psel === 1'b1 && s_apb_penable === 1'b1 && s_apb_pready === 1'b1);
      if (live && rel_fire[entry_write_tile] === 1'b1
          && rel_entry[entry_write_tile*12+:12] == entry_write_index) begin
        hit_rfi(done ? RFI_RELEASE_AT_PREADY : RFI_RELEASE_DURING_WRITE);
      end
      if (done) entry_write_open <= 1'b0;
    end
  end

  // The RFI cause is counted when its status bit sets, and the pin when it rises with the RFI
  // cause set and enabled, whatever other causes are pending.
  bit irq_out_prev;

  always @(posedge clk) begin
    irq_rfi_prev <= (rst_n === 1'b1) && (irq_rfi === 1'b1);
    irq_out_prev <= (rst_n === 1'b1) && (irq_out === 1'b1);
    if (live && irq_rfi === 1'b1 && !irq_rfi_prev) hit_rfi(RFI_IRQ_STATUS);
    if (live && irq_out === 1'b1 && !irq_out_prev && irq_rfi === 1'b1 && irq_rfi_enabled === 1'b1) begin
      hit_rfi(RFI_IRQ_RAISED);
    end
  end

  // X-ENGINE BACKPRESSURE
  // A stall run is the cycles with tvalid high and tready low. Its length sorts it: random
  // backpressure, bursts, or one long stall.
  int     stall_run[P];
  longint stall_cycles;
  longint blocks;

  initial begin
    stall_cycles = 0;
    blocks = 0;
  end

  always @(posedge clk) begin
    bit commit_in_stall;
    commit_in_stall = 1'b0;
    for (int p = 0; p < P; p++) begin
      if (rst_n !== 1'b1) begin
        stall_run[p] <= 0;
      end else if (m_axis_tvalid[p] === 1'b1 && m_axis_tready[p] !== 1'b1) begin
        stall_run[p] <= stall_run[p] + 1;
        stall_cycles++;
        if (stall_run[p] >= COMMIT_STALL) commit_in_stall = 1'b1;
      end else begin
        if (stall_run[p] > 0) begin
          if (stall_run[p] < SHORT_STALL) hit_bp(BP_RANDOM, 1);
          else if (stall_run[p] < LONG_STALL) hit_bp(BP_BURST, 1);
          else hit_bp(BP_LONG, 1);
        end
        stall_run[p] <= 0;
        if (m_axis_tvalid[p] === 1'b1 && m_axis_tlast[p] === 1'b1) blocks++;
      end
    end
    if (live && cfg_activate === 1'b1 && commit_in_stall) hit_bp(BP_COMMIT, 1);
  end

  // REPORT
  function automatic string fmt_name(int f);
    return f ? "44" : "88";
  endfunction

  function automatic string src_name(int s);
    case (s)
      0: return "P";
      1: return "P2";
      default: return "P4";
    endcase
  endfunction

  // A string function, because a ?: of two literals is a packed value that Verilator prints
  // with a leading space for the shorter one.
  function automatic string egr_name(int e);
    return e ? "P2" : "P";
  endfunction

  function automatic string commit_name(int c);
    case (c)
      COMMIT_LAND_IDLE: return "landing_no_cells_in_flight";
      COMMIT_LAND_IN_FLIGHT: return "landing_cells_in_flight";
      COMMIT_FMT: return "format_changed";
      COMMIT_SOURCES: return "sources_changed";
      COMMIT_EGRESS: return "egress_changed";
      COMMIT_CHANNELS: return "channels_changed";
      COMMIT_SCHED_RELOAD: return "schedule_reload";
      default: return "schedule_reload_cells_in_flight";
    endcase
  endfunction

  function automatic string err_name(int c);
    case (c)
      ERR_HDR_CONTENT: return "hdr_err_sync_port_format_channels";
      ERR_HDR_WINDOW: return "hdr_err_ahead_of_pointer";
      ERR_GAP: return "gap";
      ERR_DUP: return "dup_or_backward";
      ERR_LEN_SHORT: return "len_err_short";
      ERR_LEN_LONG: return "len_err_long";
      ERR_LATE_GROUP: return "late_group";
      ERR_OVERFLOW_WHOLE: return "overflow_group";
      ERR_STALE_ARRIVAL: return "stale_slot_arrival";
      ERR_STALE_SCRUB: return "stale_slot_scrub";
      ERR_OVERFLOW_UNSAFE: return "overflow_unsafe_position";
      ERR_LINK_DOWN: return "link_down";
      ERR_LATE_CELL: return "late_cell";
      ERR_NACK_TABLE: return "commit_nack_bad_table";
      ERR_NACK_OTHER: return "commit_nack_other";
      ERR_APB_PENDING_WRITE: return "apb_shadow_write_pending";
      ERR_APB_COMMIT_PENDING: return "apb_commit_pending";
      ERR_APB_BAD_READ: return "apb_bad_address_read";
      ERR_APB_BAD_WRITE: return "apb_bad_address_write";
      ERR_APB_RO_WRITE: return "apb_read_only_write";
      ERR_APB_BAD_CTRL: return "apb_illegal_ctrl";
      default: return "apb_tile_write_strobe";
    endcase
  endfunction

  function automatic string release_name(int c);
    case (c)
      REL_COMPLETE: return "complete";
      REL_MISS_ONE: return "drain_bound_one_missing";
      REL_MISS_SOME: return "drain_bound_some_missing";
      default: return "drain_bound_all_missing";
    endcase
  endfunction

  function automatic string bp_name(int c);
    case (c)
      BP_NONE: return "none";
      BP_RANDOM: return "random_stall";
      BP_BURST: return "burst_stall";
      BP_LONG: return "long_stall";
      default: return "stall_through_commit";
    endcase
  endfunction

  function automatic string rfi_name(int c);
    case (c)
      RFI_DETECTED_ONLY: return "flag_detected_only";
      RFI_FORCED_ONLY: return "flag_forced_only";
      RFI_DETECTED_FORCED: return "flag_detected_and_forced";
      RFI_ZEROED: return "flagged_zeroed";
      RFI_ZEROED_RQ: return "flagged_zeroed_rq";
      RFI_RQ_CLIPPED: return "rq_block_clipped";
      RFI_RQ_UNCLIPPED: return "rq_block_unclipped";
      RFI_RQ_EGR_P: return "rq_block_egrP";
      RFI_RQ_EGR_P2: return "rq_block_egrP2";
      RFI_RELEASE_AT_SETUP: return "release_in_write_setup_cycle";
      RFI_RELEASE_DURING_WRITE: return "release_during_write";
      RFI_RELEASE_AT_PREADY: return "release_in_write_pready_cycle";
      RFI_WRITE_HELD: return "table_write_meets_release";
      RFI_WRITE_HELD_SAME_ENTRY: return "table_write_meets_release_same_entry";
      RFI_IRQ_STATUS: return "irq_status_rfi_set";
      RFI_IRQ_RAISED: return "irq_raised_with_rfi";
      RFI_CTRL_RQ_44: return "ctrl_rq_44_refused";
      default: return "unknown";
    endcase
  endfunction

  final begin
    if (stall_cycles == 0 && blocks > 0) bp_hits[BP_NONE] = blocks;
    for (int f = 0; f < 2; f++) begin
      for (int s = 0; s < 3; s++) begin
        for (int e = 0; e < 2; e++) begin
          $display("cover top_mode fmt%s_src%s_egr%s hits %0d", fmt_name(f), src_name(s),
                   egr_name(e), mode_hits[f][s][e]);
        end
      end
    end
    $display("cover top_mode chan_1024 hits %0d", chan_hits[0]);
    $display("cover top_mode chan_between hits %0d", chan_hits[1]);
    $display("cover top_mode chan_8192 hits %0d", chan_hits[2]);
    for (int c = 0; c < COMMIT_COUNT; c++) begin
      $display("cover top_commit %s hits %0d", commit_name(c), commit_hits[c]);
    end
    for (int c = 0; c < ERR_COUNT; c++) begin
      $display("cover top_error %s hits %0d", err_name(c), err_hits[c]);
    end
    for (int c = 0; c < REL_COUNT; c++) begin
      $display("cover top_release %s hits %0d", release_name(c), release_hits[c]);
    end
    $display("cover top_release late_cell hits %0d", err_hits[ERR_LATE_CELL]);
    for (int c = 0; c < BP_COUNT; c++) begin
      $display("cover top_xeng %s hits %0d", bp_name(c), bp_hits[c]);
    end
    $display("cover top_vn1 tile_read_full_ingress_load hits %0d", read_hits[0]);
    $display("cover top_vn1 tile_read_egress_stalled hits %0d", read_hits[1]);
    for (int c = 0; c < RFI_COUNT; c++) begin
      $display("cover top_rfi %s hits %0d", rfi_name(c), rfi_hits[c]);
    end
  end

endmodule
