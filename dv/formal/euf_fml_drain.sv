// Drain bound proof harness: the egress side of one tile under the guarantees of the rest of the array.
`include "euf_defs.vh"

module euf_fml_drain #(
    parameter P = 4,
    parameter TILE = 0,
    parameter FLIT_W = 64
) (
    input wire                               clk,
    input wire                               reset_in,
    input wire [`EUF_LF_CTRL_W+FLIT_W-1:0] ej_flit,
    input wire                               rnd_start,
    input wire [            `EUF_TS_W-1:0] rnd_ts,
    input wire [         `EUF_GROUP_W-1:0] rnd_group,
    input wire [           `EUF_CFG_W-1:0] rnd_cfg,
    input wire                               rnd_close,
    input wire [           `EUF_CFG_W-1:0] act_cfg,
    input wire [           `EUF_CFG_W-1:0] pend_cfg,
    input wire                               pend_armed,
    input wire                               rel_rq,
    input wire                               rel_zero,
    input wire                               dec_flag,
    input wire [       `EUF_RT_GAIN_W-1:0] dec_gain,
    input wire                               m_axis_tready
);

  localparam CELL_W = 6;
  localparam EG_W = (FLIT_W > `EUF_AXIS_W) ? FLIT_W : `EUF_AXIS_W;

  // RESET
  // Reset is held in the first cycle and is free afterwards, so resets in traffic are included.
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire rst_n = started_reg & ~reset_in;

  // ROUND NUMBERS
  // Rounds are numbered from 0 after reset in start order, and a close names the open round.
  reg [`EUF_RND_W-1:0] count_reg;
  reg                  open_reg;
  reg [`EUF_RND_W-1:0] open_num_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {`EUF_RND_W{1'b0}};
      open_reg <= 1'b0;
      open_num_reg <= {`EUF_RND_W{1'b0}};
    end else begin
      if (rnd_start) begin
        count_reg <= count_reg + 1'b1;
        open_reg <= 1'b1;
        open_num_reg <= count_reg;
      end else if (rnd_close) begin
        open_reg <= 1'b0;
      end
    end
  end

  wire [`EUF_RND_W-1:0] rnd_num = count_reg;
  wire [`EUF_RND_W-1:0] rnd_close_num = open_num_reg;

  // EJECTOR AND SEQUENCER
  wire                   rel_valid;
  wire                   rel_ready;
  wire [     CELL_W-1:0] rel_base;
  wire                   rel_fmt;
  wire [            1:0] rel_src_code;
  wire                   rel_egr_code;
  wire [          P-1:0] rel_mask;
  wire [  `EUF_TS_W-1:0] rel_ts;
  wire [`EUF_CHAN_W-1:0] rel_chan;
  wire                   rd_valid;
  wire                   rd_ready;
  wire [     CELL_W-1:0] rd_cell;
  wire [            1:0] rd_flit;
  wire [     FLIT_W-1:0] rd_data;
  wire                   free_valid;
  wire [            4:0] free_cells;
  wire                   seq_busy;

  // verilator lint_off UNUSEDSIGNAL
  wire                    ejc_busy;
  wire [             1:0] ej_credit;
  wire                    busy_ntf;
  wire                    ev_cell_recv;
  wire                    ev_late_cell;
  wire [             4:0] masked_inc;
  wire                    obs_tail;
  wire [            15:0] obs_tag;
  // power detector taps and release fields, unused here
  wire ejc_rel_rq;
  wire rel_detect;
  wire ejc_rel_zero;
  wire [3:0] rel_idx;
  wire [2:0] rel_blk;
  wire pd_valid;
  wire pd_vc;
  wire pd_first;
  wire pd_fmt;
  wire [FLIT_W-1:0] pd_data;
  wire pd_done;
  wire pd_keep;
  wire pd_done_vc;
  wire [3:0] pd_idx;
  wire [2:0] pd_blk;
  wire pd_alloc;
  wire [3:0] pd_alloc_idx;
  wire                    eg_valid;
  wire [        EG_W-1:0] eg_data;
  wire                    eg_last;
  wire                    eg_rq;
  wire                    eg_zero;
  wire [`EUF_RT_GAIN_W-1:0] eg_gain;
  // verilator lint_on UNUSEDSIGNAL

  euf_ejc #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W),
      .CELL_W(CELL_W)
  ) u_ejc (
      .clk(clk),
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
      .busy_ntf(busy_ntf),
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
      .rel_idx(rel_idx),
      .rel_blk(rel_blk),
      .rel_rq(ejc_rel_rq),
      .rel_detect(rel_detect),
      .rel_zero(ejc_rel_zero),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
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
      .ev_cell_recv(ev_cell_recv),
      .ev_late_cell(ev_late_cell),
      .masked_inc(masked_inc),
      .bf_slot(),
      .bf_drop(),
      .obs_tail(obs_tail),
      .obs_tag(obs_tag)
  );

  // DECISIONS
  // Every release gets its decision EUF_DEC_DELAY cycles later, with a free flag and gain. The
  // block's rq and zero bits are free too, so every mode of the sequencer is covered.
  reg [`EUF_DEC_DELAY-1:0] dec_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_line <= {`EUF_DEC_DELAY{1'b0}};
    end else begin
      dec_line <= {dec_line[`EUF_DEC_DELAY-2:0], rel_valid & rel_ready};
    end
  end

  // The sequencer's beats go straight to the X-engine's ready. The requantizer between them takes
  // a beat in every cycle in which the X-engine is ready, so the bound counts the same cycles.
  euf_seq #(
      .P(P),
      .FLIT_W(FLIT_W),
      .CELL_W(CELL_W)
  ) u_seq (
      .clk(clk),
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
      .rel_rq(rel_rq),
      .rel_zero(rel_zero),
      .dec_valid(dec_line[`EUF_DEC_DELAY-1]),
      .dec_flag(dec_flag),
      .dec_gain(dec_gain),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .eg_valid(eg_valid),
      .eg_ready(m_axis_tready),
      .eg_data(eg_data),
      .eg_last(eg_last),
      .eg_rq(eg_rq),
      .eg_zero(eg_zero),
      .eg_gain(eg_gain),
      .m_axis_tdata(),
      .m_axis_tvalid(),
      .m_axis_tready(1'b0),
      .m_axis_tlast(),
      .bf_block(),
      .busy(seq_busy)
  );

  // PROPERTY
  euf_drain_chk #(
      .P(P),
      .TILE(TILE)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rnd_start(rnd_start),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .rnd_close(rnd_close),
      .rnd_close_num(rnd_close_num),
      .act_cfg(act_cfg),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .m_axis_tready(m_axis_tready)
  );

  // LINK FLIT ORDER
  // Each VC carries a head and then four payload flits, the tail last.
  wire       in_valid = ej_flit[`EUF_LF_VALID] & ~ej_flit[`EUF_LF_VN];
  wire       in_vc = ej_flit[`EUF_LF_VC];
  wire       in_head = ej_flit[`EUF_LF_HEAD];
  wire       in_tail = ej_flit[`EUF_LF_TAIL];
  reg  [1:0] vc_open_reg;
  reg  [1:0] vc_count_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      vc_open_reg <= 2'b00;
      vc_count_reg[0] <= 2'd0;
      vc_count_reg[1] <= 2'd0;
    end else if (in_valid) begin
      if (in_head) begin
        vc_open_reg[in_vc] <= 1'b1;
        vc_count_reg[in_vc] <= 2'd0;
      end else begin
        vc_count_reg[in_vc] <= vc_count_reg[in_vc] + 1'b1;
        if (in_tail) begin
          vc_open_reg[in_vc] <= 1'b0;
        end
      end
    end
  end

  // ENVIRONMENT
  always @(*) begin
    env_close_open_round : assume (!rnd_close || open_reg);
    env_one_open_round : assume (!rnd_start || !open_reg || rnd_close);
    env_round_fits : assume (!rnd_start || (u_ejc.start_need == 0) || u_ejc.alloc);
    env_round_stamp : assume (!rnd_start || ((rnd_ts == {{(`EUF_TS_W - `EUF_RND_W) {1'b0}}, count_reg})
        && (rnd_group == {`EUF_GROUP_W{1'b0}})));
    env_head_on_closed_vc : assume (!(in_valid && in_head) || !vc_open_reg[in_vc]);
    env_payload_on_open_vc : assume (!(in_valid && !in_head) || vc_open_reg[in_vc]);
    env_tail_is_fourth : assume (!(in_valid && !in_head) || (in_tail == (vc_count_reg[in_vc] == 2'd3)));
  end

  // PROOF HELPERS
  // Invariants that tie the checker to the ejector's round table, for the induction. Each group
  // is proved by one drain job, and the jobs that need it take it as an assumption.
  localparam LOG2P = $clog2(P);
  localparam [15:0] ZERO16 = 16'd0;
  localparam [4:0] BLOCKS_FULL = 16 / P;
  localparam [4:0] BLOCKS_HALF = 32 / P;

  wire [3:0] order_head = u_ejc.u_order.mem_reg[u_ejc.u_order.rd_ptr_reg];
  wire [4:0] order_count = u_ejc.u_order.count_reg;
  wire [3:0] trk_idx = u_chk.trk_num_reg[3:0];
  wire trk_live = u_chk.trk_on_reg && (u_chk.trk_blocks_reg != u_chk.trk_released_reg);
  wire [15:0] trk_timer = u_chk.trk_age_reg <= {2'b00, u_chk.trk_drain_reg} ?
      u_chk.trk_drain_reg - u_chk.trk_age_reg[15:0] : ZERO16;
  wire [3:0] trk_pos = trk_idx - order_head;

  // BLOCKS LEFT
  // Blocks still to be released at this tile, over all rounds held and over the rounds older
  // than the tracked one. Every round has blocks at tile 0.
  reg [15:0] left_all;
  reg [15:0] left_older;
  integer i;
  always @(*) begin
    left_all = 16'd0;
    left_older = 16'd0;
    for (i = 0; i < 16; i = i + 1) begin
      if (u_ejc.tbl_valid_reg[i]) begin
        left_all = left_all + entry_left(i[3:0]);
        if (i[3:0] - order_head < trk_pos) begin
          left_older = left_older + entry_left(i[3:0]);
        end
      end
    end
  end

  function [15:0] entry_left;
    input [3:0] idx;
    reg [4:0] blocks;
    begin
      blocks = u_ejc.tbl_egr_reg[idx] ? BLOCKS_HALF : BLOCKS_FULL;
      if (idx == order_head) begin
        blocks = blocks - {2'b00, u_ejc.rel_blk_reg};
      end
      entry_left = {11'd0, blocks};
    end
  endfunction

  always @(*) begin
    if (rst_n && started_reg) begin
      h_order_count : assert (order_count <= 5'd16);
      h_order_ptrs : assert (u_ejc.u_order.wr_ptr_reg == u_ejc.u_order.rd_ptr_reg + order_count[3:0]);
      h_last_idx : assert (u_ejc.last_idx_reg == count_reg[3:0] - 4'd1);
      h_order_last : assert ((order_count == 5'd0)
          || (order_head + order_count[3:0] - 4'd1 == u_ejc.last_idx_reg));
      h_open_last : assert (!open_reg || (open_num_reg == count_reg - 1'b1));
      h_hd_oldest : assert (!u_ejc.hd_valid_reg || (u_ejc.order_valid && (u_ejc.hd_idx_reg == u_ejc.order_idx)));
      h_hd_ready : assert (!u_ejc.hd_ready_reg || u_ejc.hd_valid_reg);
      h_hd_last : assert (!u_ejc.hd_valid_reg || (u_ejc.hd_last_reg == (u_ejc.rel_blk_reg == u_ejc.old_last_blk)));
      h_rel_blk : assert (!u_ejc.order_valid || (u_ejc.rel_blk_reg <= u_ejc.old_last_blk));
      h_rel_blk_idle : assert (u_ejc.order_valid || (u_ejc.rel_blk_reg == 3'd0));
      h_age_open : assert (u_chk.trk_closed_reg || (u_chk.trk_age_reg == 18'd0));
      h_wait_loaded : assert ((u_chk.wait_reg == 10'd0) || u_ejc.hd_valid_reg);
      h_wait_ready : assert ((u_chk.wait_reg <= 10'd1) || u_ejc.hd_ready_reg);
      h_open_blocks : assert ((u_chk.open_blocks_reg != 5'd0) || (order_count == 5'd0));
      h_alloc_left : assert (u_chk.alloc_total_reg - u_chk.rel_total_reg == left_all);
      if (trk_live) begin
        h_trk_valid : assert (u_ejc.tbl_valid_reg[trk_idx] && (u_ejc.tbl_rnd_reg[trk_idx] == u_chk.trk_num_reg));
        h_trk_stamp : assert ((u_chk.trk_ts_reg == {{(`EUF_TS_W - `EUF_RND_W) {1'b0}}, u_chk.trk_num_reg})
            && (u_chk.trk_group_reg == {`EUF_GROUP_W{1'b0}}));
        h_trk_closed : assert (u_ejc.tbl_closed_reg[trk_idx] == u_chk.trk_closed_reg);
        h_trk_blocks : assert ({2'b00, u_chk.trk_blocks_reg} == 7'd1 << (3'd4 - (LOG2P[2:0] - {2'b00, u_ejc.tbl_egr_reg[trk_idx]})));
        h_trk_timer : assert (!u_chk.trk_closed_reg || (u_ejc.tbl_drain_reg[trk_idx] == trk_timer));
        h_trk_released : assert ((u_chk.trk_released_reg == 5'd0) || (u_ejc.order_valid && (u_ejc.order_idx == trk_idx)));
        h_trk_rel_blk : assert (!(u_ejc.order_valid && (u_ejc.order_idx == trk_idx))
            || ({2'b00, u_ejc.rel_blk_reg} == u_chk.trk_released_reg));
        h_older_left : assert (u_chk.older_left_reg == left_older);
      end
      if (u_chk.trk_on_reg && !trk_live) begin
        h_trk_done_open : assert (u_chk.trk_closed_reg || (open_reg && (open_num_reg == u_chk.trk_num_reg)));
        h_trk_done_gone : assert (!u_ejc.tbl_valid_reg[trk_idx] || (u_ejc.tbl_rnd_reg[trk_idx] != u_chk.trk_num_reg));
      end
    end
  end

  genvar e, k;
  generate
    for (k = 0; k < 16; k = k + 1) begin : g_order
      wire [3:0] slot = u_ejc.u_order.rd_ptr_reg + k[3:0];
      wire [3:0] idx = order_head + k[3:0];
      always @(*) begin
        if (rst_n && started_reg && (k < order_count)) begin
          h_order_run : assert (u_ejc.u_order.mem_reg[slot] == idx);
        end
      end
    end

    for (e = 0; e < 16; e = e + 1) begin : g_entry
      wire [3:0] pos = e - order_head;
      wire [3:0] back = u_ejc.last_idx_reg - e;
      wire valid = u_ejc.tbl_valid_reg[e];
      wire closed = u_ejc.tbl_closed_reg[e];
      wire [15:0] timer = u_ejc.tbl_drain_reg[e];
      always @(*) begin
        if (rst_n && started_reg) begin
          h_valid_in_order : assert (valid == ({1'b0, pos} < order_count));
          if (valid) begin
            h_entry_rnd : assert (u_ejc.tbl_rnd_reg[e] == count_reg - 1'b1 - {4'd0, back});
            h_entry_stamp : assert (u_ejc.tbl_ts_reg[e] == {{(`EUF_TS_W - `EUF_RND_W) {1'b0}}, u_ejc.tbl_rnd_reg[e]});
            h_entry_group : assert (u_ejc.tbl_group_reg[e] == {`EUF_GROUP_W{1'b0}});
            h_entry_closed : assert (closed == !(open_reg && (u_ejc.tbl_rnd_reg[e] == open_num_reg)));
            h_entry_open_timer : assert (closed || (timer == ZERO16));
            h_entry_timer_hold : assert (!closed || (timer == ZERO16) || ({1'b0, timer} < u_chk.hold_reg));
          end
        end
      end
    end

    // Once the tracked round is closed, every older round held expires no later than the
    // checker's count of the older bounds.
    for (e = 0; e < 16; e = e + 1) begin : g_older
      wire [3:0] pos = e - order_head;
      wire older = u_ejc.tbl_valid_reg[e] && (pos < trk_pos);
      wire [15:0] timer = u_ejc.tbl_drain_reg[e];
      always @(*) begin
        if (rst_n && started_reg && trk_live && u_chk.trk_closed_reg && older) begin
          h_older_timer : assert (u_ejc.tbl_closed_reg[e]
              && ((timer == ZERO16) || ({1'b0, timer} < u_chk.older_wait_reg)));
        end
      end
    end
  endgenerate

endmodule
