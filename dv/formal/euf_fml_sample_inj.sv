// Sample proof harness of one injector of the 2x2 array: a tracked staging read into its packet.
`include "euf_defs.vh"
module euf_fml_sample_inj #(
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
    input logic [`EUF_CELL_IDX_W-1:0] sched_wr_val,
    input logic trk_pick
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

// TRACKED READ CHECKER
  wire [1:0] trk_flit;
  wire [$clog2(FLIT_W)-1:0] trk_bit;

  euf_inj_track_chk #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n_reg),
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
      .loc_flit(loc_flit),
      .fml_pick(trk_pick),
      .fml_flit(trk_flit),
      .fml_bit(trk_bit)
  );

// TRACKED READ HELPERS
  // Each is an assertion of this job. The queue entry of the tracked read is the entry that its
  // request allocated, one behind the allocation pointer when the request is seen.
  function automatic logic [1:0] entry_prev(input logic [1:0] e);
    return (e == 2'd0) ? 2'd2 : e - 2'd1;
  endfunction

  function automatic logic [1:0] entry_add(input logic [1:0] e, input logic [2:0] n);
    logic [2:0] sum = 3'(e) + (n % 3'd3);
    return 2'((sum >= 3'd3) ? sum - 3'd3 : sum);
  endfunction

  logic [1:0] trk_entry_reg = 2'd0;

  always @(posedge clk) begin
    if (u_chk.arm) trk_entry_reg <= entry_prev(u_inj.alloc_ptr_reg);
  end

  wire armed = u_chk.armed_reg;
  wire answered = u_chk.answered_reg;
  wire hit = u_chk.hit_reg;
  wire sent = u_chk.sent_reg;
  wire [2:0] pays = u_chk.pay_reg;
  wire [1:0] te = trk_entry_reg;
  wire [2:0] pending = u_inj.entry_busy_reg & u_inj.entry_ready_reg & ~u_inj.entry_miss_reg
      & ~u_inj.entry_sent_reg;
  wire staged_head = u_inj.stage_valid_reg && !u_inj.stage_vn_reg && u_inj.stage_head_reg;
  wire out_head = u_chk.vn0_head;
  wire staged_trk = u_inj.stage_valid_reg && !u_inj.stage_vn_reg && (u_inj.stage_entry_reg == te);
  wire [1:0] from_launch = (te >= u_inj.launch_ptr_reg) ? te - u_inj.launch_ptr_reg
      : te + 2'd3 - u_inj.launch_ptr_reg;
  wire [2:0] reads_ahead = u_chk.trk_read_reg - u_chk.answers_reg;
  wire [3:0] trk_dest = {u_inj.entry_dy_reg[te], u_inj.entry_dx_reg[te]};
  wire [3:0] want_dest = {u_chk.head_want[`EUF_HF_DY_LSB+:2], u_chk.head_want[`EUF_HF_DX_LSB+:2]};
  wire [63:0] trk_pay_word = u_inj.entry_pay_reg[{te, u_chk.trk_flit}];
  wire trk_vc = sent ? u_chk.trk_vc_reg : u_chk.ctrl[`EUF_LF_VC];
  wire [2:0] picked = (u_inj.cell_act_reg && u_inj.cell_entry_reg == te)
      ? u_inj.cell_flit_reg - 3'd1 : 3'd4;

  // The entry is freed once the tail has left the decision stage.
  wire tail_gone = (sent || u_chk.trk_head) && (pays == 3'd4
      || (picked == 3'd4 && !(staged_trk && !u_inj.stage_head_reg)));

  // Entries answered and not launched run from the launch pointer to the answer pointer, which
  // counts a hit whose last word is still to come.
  wire [1:0] answer_ptr = entry_add(u_inj.rsp_ptr_reg, 3'(second_word_reg));
  wire [1:0] answered_count = (answer_ptr >= u_inj.launch_ptr_reg) ? answer_ptr - u_inj.launch_ptr_reg
      : answer_ptr + 2'd3 - u_inj.launch_ptr_reg;
  wire [2:0] waiting = u_inj.entry_busy_reg & u_inj.entry_ready_reg & ~u_inj.entry_sent_reg;

  for (genvar e = 0; e < 3; e++) begin : gen_answered
    wire [1:0] from_launch_e = (2'(e) >= u_inj.launch_ptr_reg) ? 2'(e) - u_inj.launch_ptr_reg
        : 2'(e) + 2'd3 - u_inj.launch_ptr_reg;

    always @(*) begin
      if (live && rst_n_reg) begin
        trk_answered_order : assert ((from_launch_e < answered_count) ? waiting[e]
            : (!waiting[e] || (answered_count == 2'd0 && waiting == 3'b111)));
      end
    end
  end

  logic [2:0] pending_count;
  logic [2:0] pending_before;
  always_comb begin
    pending_count = '0;
    pending_before = '0;
    for (int e = 0; e < 3; e++) begin
      pending_count += 3'(pending[e]);
    end
    for (int n = 0; n < 2; n++) begin
      if (n < from_launch) begin
        pending_before += 3'(!u_inj.entry_miss_reg[entry_add(u_inj.launch_ptr_reg, 3'(n))]);
      end
    end
  end

  always @(*) begin
    if (live && rst_n_reg) begin
      // counts against the queue
      trk_reads_open : assert (u_chk.reads_reg - u_chk.answers_reg == reads_open_reg
          && u_chk.second_reg == second_word_reg);
      trk_hits_pending : assert (u_chk.hits_reg - u_chk.heads_reg
          == pending_count + 3'(staged_head) + 3'(out_head));
      trk_round_kept : assert (!u_inj.read_active_reg || (u_chk.round_seen_reg
          && u_inj.round_num_reg == u_chk.round_num_reg && u_inj.round_ts_reg == u_chk.round_ts_reg
          && u_inj.round_group_reg == u_chk.round_group_reg
          && u_inj.round_fmt_reg == u_chk.round_fmt_reg && u_inj.round_src_reg == u_chk.round_src_reg
          && u_inj.round_egr_reg == u_chk.round_egr_reg));
      // tracked entry
      trk_pays_range : assert (pays <= 3'd4 && (sent || pays == '0));
      trk_phases : assert ((!u_chk.known_reg || hit) && (!hit || answered) && (!sent || hit)
          && (armed || (!answered && !sent)));
      if (armed && !(answered && !hit) && !tail_gone) begin
        trk_entry_fields : assert (te < 2'd3 && u_inj.entry_busy_reg[te]
            && u_inj.entry_j_reg[te] == u_chk.trk_j_reg && u_inj.entry_num_reg[te] == u_chk.trk_num_reg
            && u_inj.entry_ts_reg[te] == u_chk.trk_ts_reg
            && u_inj.entry_group_reg[te] == u_chk.trk_group_reg
            && u_inj.entry_fmt_reg[te] == u_chk.trk_fmt_reg && u_inj.entry_src_reg[te] == u_chk.trk_src_reg
            && u_inj.entry_egr_reg[te] == u_chk.trk_egr_reg && trk_dest == want_dest);
      end
      if (armed && !answered) begin
        trk_awaiting : assert (!u_inj.entry_ready_reg[te] && !u_inj.entry_sent_reg[te]
            && reads_ahead < reads_open_reg && te == entry_add(u_inj.rsp_ptr_reg, reads_ahead));
      end
      if (armed && answered && hit && !sent) begin
        trk_waiting : assert (u_inj.entry_ready_reg[te] && !u_inj.entry_miss_reg[te]
            && (u_inj.entry_sent_reg[te] ? ((staged_trk && u_inj.stage_head_reg
            && u_chk.trk_hit_reg == u_chk.heads_reg + 3'(out_head))
            || (out_head && u_chk.trk_hit_reg == u_chk.heads_reg))
            : (u_chk.trk_hit_reg == u_chk.heads_reg + 3'(staged_head) + 3'(out_head) + pending_before)));
      end
      if (armed && (sent || u_chk.trk_head) && pays < 3'd4) begin
        trk_in_progress : assert (u_inj.entry_sent_reg[te] && u_inj.entry_ready_reg[te]
            && !u_inj.entry_miss_reg[te]
            && picked == pays + 3'(staged_trk && !u_inj.stage_head_reg) + 3'(u_chk.trk_pay)
            && (!(u_inj.cell_act_reg && u_inj.cell_entry_reg == te) || u_inj.cell_vc_reg == trk_vc)
            && (!(staged_trk && !u_inj.stage_head_reg) || (u_inj.stage_vc_reg == trk_vc
            && 3'(u_inj.stage_pay_reg) == pays + 3'(u_chk.trk_pay))));
      end
      if (armed && hit && !u_chk.known_reg) begin
        trk_second_word : assert (u_chk.trk_flit[1] && second_word_reg && u_chk.answers_reg == u_chk.trk_read_reg);
      end
      if (armed && hit && u_chk.known_reg && !tail_gone && !(sent && pays > 3'(u_chk.trk_flit))) begin
        trk_pay_kept : assert (trk_pay_word[u_chk.trk_bit] == u_chk.value_reg);
      end
    end
  end

`include "euf_fml_inj_helpers.svh"

endmodule
