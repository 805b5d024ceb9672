// Sample proof harness of the ejector: one tracked flit from the link to its ring word and release.
`include "euf_defs.vh"

module euf_fml_sample_ejc #(
    parameter P = 4,
    parameter TILE = 0,
    parameter FLIT_W = 64
) (
    input wire                             clk,
    input wire                             reset_in,
    input wire [`EUF_LF_CTRL_W+FLIT_W-1:0] ej_flit,
    input wire                             rnd_start,
    input wire [          `EUF_CFG_W-1:0] rnd_cfg,
    input wire                             rnd_close,
    input wire [          `EUF_RND_W-1:0] rnd_close_num,
    input wire [          `EUF_CFG_W-1:0] act_cfg,
    input wire [          `EUF_CFG_W-1:0] pend_cfg,
    input wire                             pend_armed,
    input wire                             rel_ready,
    input wire                             rd_valid,
    input wire [                     5:0] rd_cell,
    input wire [                     1:0] rd_flit,
    input wire                             free_valid,
    input wire [                     4:0] free_cells,
    input wire                             trk_pick
);

  localparam CELL_W = 6;
  localparam BIT_W = $clog2(FLIT_W);

  // RESET
  // Reset is held in the first cycle and is free afterwards.
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire rst_n = started_reg & ~reset_in;

  // ROUND NUMBERS AND STAMPS
  // Rounds are numbered from 0 after reset in start order. The ejector takes no decision on a
  // round's timestamp or group, so each round carries its number as its timestamp and group 0,
  // which makes the block identity unique among the rounds held.
  reg [`EUF_RND_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {`EUF_RND_W{1'b0}};
    end else if (rnd_start) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  wire [  `EUF_RND_W-1:0] rnd_num = count_reg;
  wire [   `EUF_TS_W-1:0] rnd_ts = {{(`EUF_TS_W - `EUF_RND_W) {1'b0}}, count_reg};
  wire [`EUF_GROUP_W-1:0] rnd_group = {`EUF_GROUP_W{1'b0}};

  // TRACKED CELL
  // Left undriven here and made free constants by the job script. ram_addr is the word that
  // the bank models keep, chosen to be the tracked cell's ring position.
  wire [3:0] trk_src;
  wire [3:0] trk_j;
  wire [1:0] trk_flit;
  wire [BIT_W-1:0] trk_bit;
  wire [CELL_W-1:0] ram_addr;

  // EJECTOR
  wire                   rel_valid;
  wire [     CELL_W-1:0] rel_base;
  wire                   rel_fmt;
  wire [            1:0] rel_src_code;
  wire                   rel_egr_code;
  wire [          P-1:0] rel_mask;
  wire [  `EUF_TS_W-1:0] rel_ts;
  wire [`EUF_CHAN_W-1:0] rel_chan;
  wire                   rd_ready;
  wire [     FLIT_W-1:0] rd_data;
  wire                   ev_cell_recv;
  wire                   ev_late_cell;
  // verilator lint_off UNUSEDSIGNAL
  wire [            1:0] ej_credit;
  wire                   busy_ntf;
  wire                   ejc_busy;
  wire [            4:0] masked_inc;
  wire                   obs_tail;
  wire [           15:0] obs_tag;
  // power detector taps and release fields, unused here
  wire rel_rq;
  wire rel_detect;
  wire rel_zero;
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
      .rel_rq(rel_rq),
      .rel_detect(rel_detect),
      .rel_zero(rel_zero),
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
      .obs_tail(obs_tail),
      .obs_tag(obs_tag)
  );

  euf_ejc_track_chk #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W),
      .CELL_W(CELL_W)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .ej_flit(ej_flit),
      .rnd_start(rnd_start),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_base(rel_base),
      .rel_fmt(rel_fmt),
      .rel_src_code(rel_src_code),
      .rel_egr_code(rel_egr_code),
      .rel_mask(rel_mask),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .ev_cell_recv(ev_cell_recv),
      .ev_late_cell(ev_late_cell),
      .fml_pick(trk_pick),
      .fml_src(trk_src),
      .fml_j(trk_j),
      .fml_flit(trk_flit),
      .fml_bit(trk_bit)
  );

  // LINK FLIT ORDER
  // Each VC carries a head and then four payload flits, the tail last.
  wire       in_valid = ej_flit[`EUF_LF_VALID] & ~ej_flit[`EUF_LF_VN];
  wire       in_vc = ej_flit[`EUF_LF_VC];
  wire       in_head = ej_flit[`EUF_LF_HEAD];
  wire       in_tail = ej_flit[`EUF_LF_TAIL];
  reg  [1:0] vc_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vc_open_reg <= 2'b00;
    end else if (in_valid) begin
      if (in_head) begin
        vc_open_reg[in_vc] <= 1'b1;
      end else if (in_tail) begin
        vc_open_reg[in_vc] <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // The checker's own environment checks (a_env_*) are made assumptions by the job script.
  always @(*) begin
    if (rst_n) begin
      env_round_fits : assume (!rnd_start || (u_ejc.start_need == 0) || u_ejc.alloc);
      env_head_on_closed_vc : assume (!(in_valid && in_head) || !vc_open_reg[in_vc]);
      env_payload_on_open_vc : assume (!(in_valid && !in_head) || vc_open_reg[in_vc]);
      env_tail_is_fourth : assume (!(in_valid && !in_head)
          || (in_tail == (u_chk.vc_count_reg[in_vc] == 2'd3)));
      trk_ram_addr : assume (!u_chk.arm || (ram_addr == u_chk.arm_pos));
    end
  end

  // HELPER INVARIANTS
  // The round table and order queue as in the drain jobs, the ring layout of the rounds held,
  // the cells under ejection per VC, and where the tracked flit sits: the write stage, the
  // bank's hold register or its word.
  localparam LOG2P = $clog2(P);

  function automatic [2:0] l2s_of(input [1:0] code);
    l2s_of = code[1] ? LOG2P - 2 : LOG2P - code[0];
  endfunction

  function automatic [2:0] l2e_of(input code);
    l2e_of = LOG2P - code;
  endfunction

  function automatic [6:0] need_of(input [1:0] code, input egr);
    need_of = 7'd1 << (3'd4 + l2s_of(code) - l2e_of(egr));
  endfunction

  function automatic [5:0] step_of(input [1:0] code, input egr);
    reg [6:0] cells;
    begin
      cells = need_of(code, egr);
      step_of = cells[5:0];
    end
  endfunction

  wire [3:0] order_head = u_ejc.u_order.mem_reg[u_ejc.u_order.rd_ptr_reg];
  wire [4:0] order_count = u_ejc.u_order.count_reg;
  wire [3:0] trk_idx = u_chk.trk_rnd_reg[3:0];
  wire [2:0] trk_l2s = l2s_of(u_ejc.tbl_src_reg[trk_idx]);
  wire [2:0] trk_blk = u_chk.trk_blk[2:0];
  wire [2:0] head_l2s = l2s_of(u_ejc.tbl_src_reg[u_ejc.order_idx]);
  wire [5:0] block_base = u_ejc.block_base;
  wire [1:0] trk_bank = u_chk.trk_bank;
  wire trk_open = u_chk.armed_reg && !u_chk.released_reg;
  // cells from the tracked one up to the ring head, all of them in use
  wire [5:0] trk_span = u_ejc.ring_head_reg - u_chk.trk_pos_reg;
  wire [6:0] trk_dist = (trk_span == 6'd0) ? 7'd64 : {1'b0, trk_span};

  // Cells of the rounds held and not yet released, taken from the used count less the cells
  // released and not yet freed. The helpers place every held round inside that span, entry by
  // entry, which the induction takes far more easily than a sum over the table.
  wire [6:0] unreleased = u_ejc.used_reg - u_chk.held_cells_reg[6:0];
  wire [6:0] head_left = need_of(u_ejc.tbl_src_reg[u_ejc.order_idx], u_ejc.tbl_egr_reg[u_ejc.order_idx])
      - ({4'd0, u_ejc.rel_blk_reg} << head_l2s);

  // bank word and read register of the tracked flit's bank
  reg [FLIT_W-1:0] trk_word;
  reg [FLIT_W-1:0] trk_rdata;
  always @(*) begin
    case (trk_bank)
      2'd0: begin
        trk_word = u_ejc.u_bank.g_bank[0].u_ram.word_reg;
        trk_rdata = u_ejc.u_bank.g_bank[0].u_ram.rdata_reg;
      end
      2'd1: begin
        trk_word = u_ejc.u_bank.g_bank[1].u_ram.word_reg;
        trk_rdata = u_ejc.u_bank.g_bank[1].u_ram.rdata_reg;
      end
      2'd2: begin
        trk_word = u_ejc.u_bank.g_bank[2].u_ram.word_reg;
        trk_rdata = u_ejc.u_bank.g_bank[2].u_ram.rdata_reg;
      end
      default: begin
        trk_word = u_ejc.u_bank.g_bank[3].u_ram.word_reg;
        trk_rdata = u_ejc.u_bank.g_bank[3].u_ram.rdata_reg;
      end
    endcase
  end

  // The tracked word counts as written once the bank has written its address in its bank.
  reg trk_written_reg;
  wire bank_write_hit = u_ejc.u_bank.g_bank[0].bank_we && (u_ejc.u_bank.g_bank[0].bank_addr == ram_addr) && (trk_bank == 2'd0)
      || u_ejc.u_bank.g_bank[1].bank_we && (u_ejc.u_bank.g_bank[1].bank_addr == ram_addr) && (trk_bank == 2'd1)
      || u_ejc.u_bank.g_bank[2].bank_we && (u_ejc.u_bank.g_bank[2].bank_addr == ram_addr) && (trk_bank == 2'd2)
      || u_ejc.u_bank.g_bank[3].bank_we && (u_ejc.u_bank.g_bank[3].bank_addr == ram_addr) && (trk_bank == 2'd3);
  always @(posedge clk) begin
    if (!rst_n || u_chk.arm) begin
      trk_written_reg <= 1'b0;
    end else if (u_chk.armed_reg && bank_write_hit) begin
      trk_written_reg <= 1'b1;
    end
  end

  wire [5:0] w2_offset = u_ejc.u_bank.w2_cell_reg - block_base;
  wire w1_vc = u_ejc.w1_vc_reg;
  wire [1:0] w1_index = u_ejc.vc_flit_reg[w1_vc] - 2'd1;
  wire w1_trk = u_ejc.w1_valid_reg && u_chk.vc_trk_reg[w1_vc];
  wire w1_trk_word = w1_trk && (w1_index == trk_flit);
  wire live_trk = u_chk.vc_trk_reg[0] && u_ejc.vc_live_reg[0] || u_chk.vc_trk_reg[1] && u_ejc.vc_live_reg[1];
  wire w2_trk_word = u_ejc.u_bank.w2_valid_reg && (u_ejc.u_bank.w2_cell_reg == ram_addr)
      && (u_ejc.u_bank.w2_bank_reg == trk_bank);

  genvar k, v;
  generate
    for (k = 0; k < 16; k = k + 1) begin : g_order
      wire [3:0] slot = u_ejc.u_order.rd_ptr_reg + k[3:0];
      wire [3:0] idx = order_head + k[3:0];
      wire [3:0] pos = k[3:0] - order_head;
      wire [3:0] back = u_ejc.last_idx_reg - k[3:0];
      wire [3:0] next = k[3:0] + 4'd1;
      wire [5:0] entry_back = u_ejc.ring_head_reg - u_ejc.tbl_base_reg[k];
      wire [6:0] entry_dist = (entry_back == 6'd0) ? 7'd64 : {1'b0, entry_back};
      wire [6:0] entry_need = need_of(u_ejc.tbl_src_reg[k], u_ejc.tbl_egr_reg[k]);
      always @(*) begin
        if (rst_n) begin
          if (k < order_count) begin
            h_order_run : assert (u_ejc.u_order.mem_reg[slot] == idx);
          end
          h_valid_in_order : assert (u_ejc.tbl_valid_reg[k] == ({1'b0, pos} < order_count));
          if (u_ejc.tbl_valid_reg[k]) begin
            h_entry_rnd : assert (u_ejc.tbl_rnd_reg[k] == count_reg - 1'b1 - {4'd0, back});
            h_entry_stamp : assert (u_ejc.tbl_ts_reg[k] == {{(`EUF_TS_W - `EUF_RND_W) {1'b0}}, u_ejc.tbl_rnd_reg[k]});
            h_entry_group : assert (u_ejc.tbl_group_reg[k] == {`EUF_GROUP_W{1'b0}});
          end
          // Rounds behind the head are placed by their distance back from the ring head, which
          // no release changes.
          if (u_ejc.tbl_valid_reg[k] && (k[3:0] != order_head)) begin
            h_entry_room : assert (entry_dist >= entry_need);
            h_entry_ahead : assert (entry_dist + head_left <= unreleased);
            h_entry_last : assert ((k[3:0] != u_ejc.last_idx_reg) || (entry_dist == entry_need));
          end
          if (u_ejc.tbl_valid_reg[k] && u_ejc.tbl_valid_reg[next] && (next != order_head)) begin
            h_base_chain : assert (u_ejc.tbl_base_reg[next] == u_ejc.tbl_base_reg[k]
                + step_of(u_ejc.tbl_src_reg[k], u_ejc.tbl_egr_reg[k]));
          end
        end
      end
    end

    // A round placed behind another in the order is nearer the ring head by at least the
    // other's cells. Stated for every pair, so that the head's pop needs no chain.
    for (k = 0; k < 16; k = k + 1) begin : g_pair_a
      for (v = 0; v < 16; v = v + 1) begin : g_pair_b
        wire [3:0] pos_a = k[3:0] - order_head;
        wire [3:0] pos_b = v[3:0] - order_head;
        always @(*) begin
          if (rst_n && u_ejc.tbl_valid_reg[k] && u_ejc.tbl_valid_reg[v] && (pos_a != 4'd0) && (pos_a < pos_b)) begin
            h_entry_order : assert (g_order[v].entry_dist + g_order[k].entry_need <= g_order[k].entry_dist);
          end
        end
      end
    end

    for (k = 0; k < 64; k = k + 1) begin : g_cell
      wire [5:0] offset = k[5:0] - block_base;
      always @(*) begin
        if (rst_n && u_ejc.cell_full_reg[k]) begin
          h_full_unreleased : assert (u_ejc.order_valid && ({1'b0, offset} < unreleased));
        end
      end
    end

    for (v = 0; v < 2; v = v + 1) begin : g_vc
      wire [7:0] tag_rnd = u_ejc.vc_tag_reg[v][15:8];
      wire [3:0] tag_src = u_ejc.vc_tag_reg[v][7:4];
      wire [3:0] tag_j = u_ejc.vc_tag_reg[v][3:0];
      wire [3:0] idx = u_ejc.vc_idx_reg[v];
      wire [2:0] l2s = l2s_of(u_ejc.tbl_src_reg[idx]);
      wire [2:0] l2e = l2e_of(u_ejc.tbl_egr_reg[idx]);
      wire [3:0] egr_mask = (4'd1 << l2e) - 4'd1;
      wire [5:0] offset = u_ejc.vc_cell_reg[v] - block_base;
      always @(*) begin
        if (rst_n) begin
          h_vc_open : assert (u_ejc.vc_open_reg[v] == vc_open_reg[v]);
          h_vc_count : assert (u_chk.vc_count_reg[v] == u_ejc.vc_flit_reg[v]);
          h_vc_closed_count : assert (u_ejc.vc_open_reg[v] || (u_ejc.vc_flit_reg[v] == 2'd0));
          if (u_ejc.vc_live_reg[v]) begin
            h_vc_live_round : assert (u_ejc.tbl_valid_reg[idx] && (u_ejc.tbl_rnd_reg[idx] == tag_rnd)
                && (idx == tag_rnd[3:0]) && ((tag_j & egr_mask) == 4'd0)
                && ({1'b0, tag_src} < (5'd1 << l2s)) && ({1'b0, u_ejc.vc_blk_reg[v]} == (tag_j >> l2e))
                && (u_ejc.vc_cell_reg[v] == u_ejc.tbl_base_reg[idx] + ({3'd0, u_ejc.vc_blk_reg[v]} << l2s) + tag_src)
                && !((u_ejc.order_idx == idx) && (u_ejc.vc_blk_reg[v] < u_ejc.rel_blk_reg)));
            h_vc_live_region : assert ({1'b0, offset} < unreleased);
          end
          if (u_chk.armed_reg && u_ejc.vc_live_reg[v] && !u_chk.vc_trk_reg[v]) begin
            h_vc_other_cell : assert (u_ejc.vc_cell_reg[v] != u_chk.trk_pos_reg);
          end
          if (u_chk.vc_trk_reg[v]) begin
            h_vc_trk : assert (u_chk.armed_reg && u_chk.head_seen_reg
                && (u_ejc.vc_tag_reg[v] == {u_chk.trk_rnd_reg, trk_src, trk_j})
                && (u_ejc.vc_live_reg[v] == !u_chk.released_reg)
                && (u_chk.seen_reg == (!u_ejc.vc_open_reg[v] || (u_ejc.vc_flit_reg[v] > trk_flit)))
                && (u_ejc.vc_open_reg[v] == (!u_chk.counted_reg && (u_chk.tail_pipe_reg == '0))));
            h_vc_trk_cell : assert (!u_ejc.vc_live_reg[v] || ((u_ejc.vc_cell_reg[v] == u_chk.trk_pos_reg)
                && (idx == trk_idx) && (u_ejc.vc_blk_reg[v] == trk_blk)));
          end
        end
      end
    end

    // A live tail sets its cell's fill bit at the last stage, so it must belong to a block
    // that is held and not yet released, as the cell under ejection on its VC did.
    for (k = 0; k < `EUF_PD_DEPTH; k = k + 1) begin : g_tail
      wire [3:0] idx = u_ejc.tail_idx_reg[k];
      wire [2:0] blk = u_ejc.tail_blk_reg[k];
      wire [2:0] l2s = l2s_of(u_ejc.tbl_src_reg[idx]);
      wire [2:0] l2e = l2e_of(u_ejc.tbl_egr_reg[idx]);
      wire [5:0] in_block = u_ejc.tail_cell_reg[k] - u_ejc.tbl_base_reg[idx] - ({3'd0, blk} << l2s);
      wire [5:0] offset = u_ejc.tail_cell_reg[k] - block_base;
      wire trk_here = u_chk.tail_pipe_reg[k+1];
      always @(*) begin
        if (rst_n) begin
          h_tail_live_valid : assert (!u_ejc.tail_live_reg[k] || u_ejc.tail_valid_reg[k]);
          if (u_ejc.tail_live_reg[k]) begin
            h_tail_live_round : assert (u_ejc.tbl_valid_reg[idx] && ({1'b0, blk} <= (4'd15 >> l2e))
                && ({1'b0, in_block} < (7'd1 << l2s))
                && !((u_ejc.order_idx == idx) && (blk < u_ejc.rel_blk_reg)));
            h_tail_live_region : assert ({1'b0, offset} < unreleased);
          end
          if (u_chk.armed_reg && u_ejc.tail_live_reg[k] && !trk_here) begin
            h_tail_other_cell : assert (u_ejc.tail_cell_reg[k] != u_chk.trk_pos_reg);
          end
          if (u_chk.armed_reg && trk_here) begin
            h_tail_trk : assert (u_ejc.tail_valid_reg[k] && (u_ejc.tail_live_reg[k] == !u_chk.released_reg)
                && (!u_ejc.tail_live_reg[k] || ((u_ejc.tail_cell_reg[k] == u_chk.trk_pos_reg)
                && (idx == trk_idx) && (blk == trk_blk))));
            h_tail_trk_written : assert (!u_ejc.tail_live_reg[k] || trk_written_reg || w2_trk_word);
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      // order queue and table
      h_order_count : assert (order_count <= 5'd16);
      h_order_ptrs : assert (u_ejc.u_order.wr_ptr_reg == u_ejc.u_order.rd_ptr_reg + order_count[3:0]);
      h_last_idx : assert (u_ejc.last_idx_reg == count_reg[3:0] - 4'd1);
      h_order_last : assert ((order_count == 5'd0) || (order_head + order_count[3:0] - 4'd1 == u_ejc.last_idx_reg));
      h_rel_blk : assert (u_ejc.order_valid ? (u_ejc.rel_blk_reg <= u_ejc.old_last_blk) : (u_ejc.rel_blk_reg == 3'd0));
      h_hd : assert (!u_ejc.hd_valid_reg || (u_ejc.order_valid && (u_ejc.hd_idx_reg == u_ejc.order_idx)
          && (u_ejc.hd_base_reg == block_base) && (u_ejc.hd_mask_reg == u_ejc.src_mask)
          && (u_ejc.hd_last_reg == (u_ejc.rel_blk_reg == u_ejc.old_last_blk))));
      h_hd_ready : assert (!u_ejc.hd_ready_reg || u_ejc.hd_valid_reg);
      h_hd_fill : assert (!u_ejc.hd_ready_reg || (u_ejc.hd_fill_reg == {u_ejc.cell_full_reg[u_ejc.hd_base_reg + 6'd3],
          u_ejc.cell_full_reg[u_ejc.hd_base_reg + 6'd2], u_ejc.cell_full_reg[u_ejc.hd_base_reg + 6'd1],
          u_ejc.cell_full_reg[u_ejc.hd_base_reg]}));
      // ring layout
      h_ring_head : assert (u_chk.ring_head_reg == u_ejc.ring_head_reg);
      h_base_last : assert ((order_count == 5'd0) || (u_ejc.ring_head_reg == u_ejc.tbl_base_reg[u_ejc.last_idx_reg]
          + step_of(u_ejc.tbl_src_reg[u_ejc.last_idx_reg], u_ejc.tbl_egr_reg[u_ejc.last_idx_reg])));
      h_used : assert ((u_chk.held_cells_reg <= {1'b0, u_ejc.used_reg}) && (u_ejc.used_reg <= 7'd64));
      h_next_base : assert (u_chk.next_base_reg == (u_ejc.order_valid ? block_base : u_ejc.ring_head_reg));
      // write stage and bank hold register
      h_w1 : assert (!u_ejc.w1_valid_reg || ((u_ejc.w1_cell_reg == u_ejc.vc_cell_reg[w1_vc])
          && (u_ejc.w1_bank_reg == u_ejc.vc_cell_reg[w1_vc][1:0] + w1_index)
          && (u_ejc.w1_tail_reg == !u_ejc.vc_open_reg[w1_vc])));
      h_w1_data : assert (!w1_trk_word || (u_chk.seen_reg && (u_ejc.w1_data_reg[trk_bit] == u_chk.value_reg)));
      h_tail_pipe0 : assert (!u_chk.armed_reg || (u_chk.tail_pipe_reg[0] == (w1_trk && u_ejc.w1_tail_reg)));
      h_span : assert (u_ejc.order_valid ? ((head_left != 7'd0) && (head_left <= unreleased)
          && (u_ejc.ring_head_reg == block_base + unreleased[5:0])) : (unreleased == 7'd0));
      h_w2_region : assert (!u_ejc.u_bank.w2_valid_reg || ({1'b0, w2_offset} < unreleased));
      h_rd_hit_armed : assert (!u_chk.rd_hit_reg || (u_chk.armed_reg && u_chk.released_reg && u_chk.rel_mask_reg));
      h_tail_pipe1 : assert (!u_chk.armed_reg || !u_chk.tail_pipe_reg[`EUF_PD_DEPTH+1] || (u_ejc.ev_cell_recv_reg != u_ejc.ev_late_cell_reg));
      if (u_chk.armed_reg) begin
        h_w2_data : assert (!w2_trk_word || (u_chk.seen_reg && (u_ejc.u_bank.w2_data_reg[trk_bit] == u_chk.value_reg)));
        h_w2_other : assert (!(u_ejc.u_bank.w2_valid_reg && (u_ejc.u_bank.w2_cell_reg == ram_addr)) || u_chk.head_seen_reg);
        h_ram_addr : assert (ram_addr == u_chk.trk_pos_reg);
        h_word : assert (!trk_written_reg || (trk_word[trk_bit] == u_chk.value_reg));
        h_written : assert (!trk_written_reg || u_chk.seen_reg);
        h_rounds_after : assert ((trk_dist <= u_ejc.used_reg)
            && ({(count_reg - u_chk.trk_rnd_reg - 8'd1), 2'b00} < {3'd0, trk_dist}));
        h_trk_stamp : assert ((u_chk.trk_ts_reg == {{(`EUF_TS_W - `EUF_RND_W) {1'b0}}, u_chk.trk_rnd_reg})
            && (u_chk.trk_group_reg == {`EUF_GROUP_W{1'b0}}));
        h_trk_src : assert (({1'b0, trk_src} < (5'd1 << l2s_of(u_chk.trk_code_reg)))
            && ((trk_j & ((4'd1 << l2e_of(u_chk.trk_egr_reg)) - 4'd1)) == 4'd0));
        h_head_seen : assert (u_chk.head_seen_reg || (!u_chk.seen_reg && !u_chk.counted_reg
            && (u_chk.tail_pipe_reg == '0) && (u_chk.vc_trk_reg == 2'b00)));
        h_cell_done : assert (!u_chk.head_seen_reg || (u_chk.vc_trk_reg != 2'b00)
            || (u_chk.seen_reg && (u_chk.counted_reg || (u_chk.tail_pipe_reg != '0))));
        h_one_vc : assert (u_chk.vc_trk_reg != 2'b11);
        h_tail_once : assert ((u_chk.tail_pipe_reg == '0) || (!u_chk.counted_reg && ((u_chk.tail_pipe_reg & (u_chk.tail_pipe_reg - 1'b1)) == '0)));
        h_counted_seen : assert (!(u_chk.counted_reg || (u_chk.tail_pipe_reg != '0)) || u_chk.seen_reg);
      end
      if (u_chk.armed_reg && u_ejc.tbl_valid_reg[trk_idx] && (u_ejc.tbl_rnd_reg[trk_idx] == u_chk.trk_rnd_reg)) begin
        h_trk_held : assert ((u_ejc.tbl_base_reg[trk_idx] + ({3'd0, trk_blk} << trk_l2s) + trk_src == u_chk.trk_pos_reg)
            && (u_ejc.tbl_fmt_reg[trk_idx] == u_chk.trk_fmt_reg) && (u_ejc.tbl_src_reg[trk_idx] == u_chk.trk_code_reg)
            && (u_ejc.tbl_egr_reg[trk_idx] == u_chk.trk_egr_reg));
      end
      if (trk_open) begin
        h_trk_round : assert (u_ejc.tbl_valid_reg[trk_idx] && (u_ejc.tbl_rnd_reg[trk_idx] == u_chk.trk_rnd_reg)
            && !((u_ejc.order_idx == trk_idx) && (u_ejc.rel_blk_reg > trk_blk))
            && (u_ejc.tbl_base_reg[trk_idx] + ({3'd0, trk_blk} << trk_l2s) + trk_src == u_chk.trk_pos_reg)
            && (u_ejc.tbl_fmt_reg[trk_idx] == u_chk.trk_fmt_reg) && (u_ejc.tbl_src_reg[trk_idx] == u_chk.trk_code_reg)
            && (u_ejc.tbl_egr_reg[trk_idx] == u_chk.trk_egr_reg));
        h_trk_full : assert (u_ejc.cell_full_reg[u_chk.trk_pos_reg] == ((u_chk.counted_reg && u_chk.recv_reg)
            || (u_chk.tail_pipe_reg[`EUF_PD_DEPTH+1] && u_ejc.ev_cell_recv_reg)));
        h_trk_flit_written : assert (!(u_chk.seen_reg && !w1_trk_word && live_trk) || trk_written_reg || w2_trk_word);
        h_trk_recv_written : assert (!(u_chk.counted_reg && u_chk.recv_reg || u_chk.tail_pipe_reg[`EUF_PD_DEPTH+1] && u_ejc.ev_cell_recv_reg)
            || trk_written_reg || w2_trk_word);
      end
      if (u_chk.armed_reg && u_chk.released_reg) begin
        h_trk_gone : assert (!(u_ejc.tbl_valid_reg[trk_idx] && (u_ejc.tbl_rnd_reg[trk_idx] == u_chk.trk_rnd_reg))
            || ((u_ejc.order_idx == trk_idx) && (u_ejc.rel_blk_reg > trk_blk)));
        h_ahead : assert ((u_chk.ahead_reg < u_chk.held_cells_reg)
            && (u_chk.trk_pos_reg == u_chk.next_base_reg - u_chk.held_cells_reg[5:0] + u_chk.ahead_reg[5:0]));
        h_mask_written : assert (!u_chk.rel_mask_reg || !u_chk.counted_reg || trk_written_reg || w2_trk_word);
        h_mask_seen : assert (!u_chk.rel_mask_reg || (u_chk.counted_reg && u_chk.recv_reg && u_chk.seen_reg));
        h_mask_counted : assert (!u_chk.counted_reg || (u_chk.rel_mask_reg == u_chk.recv_reg));
        h_rd_hit : assert (!u_chk.rd_hit_reg || ((u_ejc.u_bank.rd_bank_reg == trk_bank) && (trk_rdata[trk_bit] == u_chk.value_reg)));
      end
    end
  end

endmodule
