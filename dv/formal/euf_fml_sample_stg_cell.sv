// Sample proof harness of the staging: a tracked cell word comes back on at most one hit read.
`include "euf_defs.vh"
module euf_fml_sample_stg_cell (
    `include "euf_fml_stg_ports.svh",
    input logic trk_pick
);

  `include "euf_fml_stg_dut.svh"

  always @(posedge clk) begin
    if (!reset_seen_reg) begin
      boot_in_reset : assert (!rst_n_reg);
    end
  end

  // TRACKED CELL CHECKER
  wire [8:0] trk_bit;

  euf_stg_track_chk u_chk (
      .clk(clk),
      .rst_n(rst_n_reg),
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
      .taken(u_stg.w_enqueue),
      .fml_pick(trk_pick),
      .fml_bit(trk_bit)
  );

  // TRACKED RAM WORD
  // The RAM model keeps the word at trk_addr, a free constant, which is taken equal to the
  // address that the tracked word is enqueued for. This constrains only the proof's constant.
  wire [6:0] trk_addr;

  always @(*) begin
    if (live && u_chk.arm && u_stg.w_enqueue) begin
      a_trk_addr : assume (trk_addr == u_stg.w_addr);
    end
  end

  // HELPERS
  // Each is an assertion of this job. They follow the staging checker's lookups (the view
  // equals its slot, the selects name their slots, one release at a time) and place the tracked
  // word: in its slot's map or its refill's freed positions, at a position no other cell that
  // can still be written maps to, and in the youngest buffered write to its address or the RAM.
  localparam logic [1:0] SL_EMPTY = 2'd0;
  localparam logic [1:0] SL_FILL = 2'd1;
  localparam logic [1:0] SL_CLOSED = 2'd2;
  localparam logic [1:0] SL_RELEASE = 2'd3;

  wire [1:0] state[4];
  wire [15:0] tag[4];
  wire [6:0] ghi[4];
  wire [15:0] valid[4];
  wire [63:0] map[4];
  for (genvar k = 0; k < 4; k++) begin : gen_view
    assign state[k] = u_stg.u_slots.slot_state_reg[k];
    assign tag[k] = u_stg.u_slots.slot_tag_reg[k];
    assign ghi[k] = u_stg.u_slots.slot_ghi_reg[k];
    assign valid[k] = u_stg.u_slots.slot_valid_reg[k];
    assign map[k] = u_stg.u_slots.slot_map_reg[k];
  end
  wire [3:0] map_ok = u_stg.u_slots.map_ok_reg;
  wire [63:0] freed = u_stg.freed_reg;
  wire wr_act = u_stg.wr_act_reg;
  wire wr_refill = u_stg.wr_refill_reg;
  wire [1:0] wr_slot = u_stg.wr_slot_reg;
  wire rel_act = u_stg.rel_act_reg;
  wire [1:0] rel_slot = u_stg.rel_slot_reg;
  wire rf_act = u_stg.rf_act_reg;
  wire [4:0] rd_count = u_stg.rd_count_reg;
  wire [1:0] v_slot = u_stg.u_slots.v_slot_reg;

  // Last word written, from the checker
  wire last_valid = u_chk.last_valid_reg;
  wire [3:0] last_cell = u_chk.last_cell_reg;
  wire last_word = u_chk.last_word_reg;
  wire [8:0] last_group = u_chk.last_group_reg;
  wire [15:0] last_tag = u_chk.last_tag_reg;

  // Tracked word
  logic enq_reg = 1'b0;  // taken and not taken again
  logic in_refill_reg = 1'b0;  // taken by a refill whose release has not ended
  logic trk_hit_reg = 1'b0;  // the tracked cell's hit read took the RAM port last cycle

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      enq_reg <= 1'b0;
      in_refill_reg <= 1'b0;
      trk_hit_reg <= 1'b0;
    end else begin
      if (u_stg.end_now || u_stg.flush) in_refill_reg <= 1'b0;
      if (u_chk.armed_reg && u_chk.same_word && u_stg.w_enqueue) begin
        enq_reg <= 1'b0;
        in_refill_reg <= 1'b0;
      end
      trk_hit_reg <= u_chk.rd_match_reg[0] && u_stg.rq_hit && !u_chk.arm
          && !(u_chk.armed_reg && u_chk.same_word && u_stg.w_enqueue);
      if (u_chk.arm) begin
        enq_reg <= 1'b1;
        in_refill_reg <= u_stg.in_refill && !u_stg.end_now && !u_stg.flush;
      end
    end
  end

  wire [16:0] written_mask = (17'd1 << (5'(last_cell) + 5'(last_word))) - 17'd1;
  wire [1:0] ts = trk_addr[6:5];
  wire [3:0] tp = trk_addr[4:1];
  wire [3:0] tj = u_chk.trk_cell_reg;
  wire tw = u_chk.trk_word_reg;
  wire [15:0] tt = u_chk.trk_tag_reg;
  wire [8:0] tg = u_chk.trk_group_reg;
  wire writer_on_trk = wr_act && last_valid && !last_word && (last_cell == tj) && (last_group == tg)
      && (last_tag == tt);
  wire live_a = enq_reg && !in_refill_reg && (state[ts] != SL_EMPTY) && (tag[ts] == tt)
      && (ghi[ts] == tg[8:2]) && (valid[ts][tj] || (!tw && writer_on_trk && !wr_refill));
  wire live_b = enq_reg && in_refill_reg && rf_act && (rel_slot == ts) && (u_stg.rf_tag_reg == tt)
      && (u_stg.rf_ghi_reg == tg[8:2])
      && (u_stg.rf_valid_reg[tj] || (!tw && writer_on_trk && wr_refill));

  // Write buffer entries in order from the read pointer
  wire [1:0] buf_count = u_stg.u_port.u_wbuf.count_reg;
  wire buf_rd = u_stg.u_port.u_wbuf.rd_ptr_reg;
  wire buf_wr = u_stg.u_port.u_wbuf.wr_ptr_reg;
  wire [518:0] buf_old = u_stg.u_port.u_wbuf.mem_reg[buf_rd];
  wire [518:0] buf_new = u_stg.u_port.u_wbuf.mem_reg[!buf_rd];
  wire old_trk = (buf_count != 2'd0) && (buf_old[518:512] == trk_addr);
  wire new_trk = (buf_count == 2'd2) && (buf_new[518:512] == trk_addr);
  wire [6:0] rd0_addr = {u_stg.rq_slot, u_stg.rq_pos, 1'b0};
  wire buf_meets_read = ((buf_count != 2'd0) && (buf_old[518:513] == rd0_addr[6:1]))
      || ((buf_count == 2'd2) && (buf_new[518:513] == rd0_addr[6:1]));

  logic [3:0] releasing;
  always @(*) begin
    for (int k = 0; k < 4; k++) releasing[k] = state[k] == SL_RELEASE;
  end

  // Pointer of the cycle before, as the checker keeps it
  wire [1:0] q_prev = u_chk.ptr_group_prev_reg[1:0];

  // ROUND START SPACING
  // Rounds never overlap, so no round starts in the cycle after a start (a_no_overlap of the
  // mode checker).
  logic start_prev_reg = 1'b0;

  always @(posedge clk) start_prev_reg <= rst_n_reg && rnd_start;

  always @(*) begin
    if (live && start_prev_reg) begin
      a_env_start_spacing : assume (!rnd_start);
    end
  end

  // POINTER RULES OF THE MODE UNIT
  // The pointer moves only at a decision, eight cycles apart (a_ptr_at_decision), it holds
  // while a round runs (a_ptr_round_hold), a start moves it one group on or from the last group
  // of a frame to group 0 of the next (a_ptr_start_move and a_ptr_frame_last), and after a
  // round it moves only at a decision with every done bit set (a_ptr_move_done). A tile's own
  // done bit needs every cell of the round read, so here the first move after a round waits for
  // a request of each of the round's cells.
  logic [`EUF_GROUP_W-1:0] round_group_reg;
  logic [`EUF_TS_W-1:0] round_ts_reg;
  logic round_on_reg = 1'b0;  // started, last decision not yet passed
  logic round_over_reg = 1'b0;  // ended, pointer not yet moved since
  logic [15:0] asked_reg;  // cells of the round's group requested since its start

  logic [2:0] move_gap_reg = 3'd0;  // cycles since the last move, up to seven

  wire ptr_moved = move_prev_valid_reg
      && ((ptr_ts != move_ts_prev_reg) || (ptr_group != move_group_prev_reg));
  wire frame_move = (move_seen == `EUF_MOVE_T4) || (move_seen == `EUF_MOVE_T8);
  wire start_asks = stg_rd_req && (stg_rd_group == rnd_group) && (stg_rd_ts == rnd_ts);
  wire round_asks = stg_rd_req && (stg_rd_group == round_group_reg)
      && (stg_rd_ts == round_ts_reg);

  always @(posedge clk) begin
    if (!rst_n_reg || ptr_moved) begin
      move_gap_reg <= 3'd0;
    end else if (move_gap_reg != 3'd7) begin
      move_gap_reg <= move_gap_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      round_on_reg <= 1'b0;
      round_over_reg <= 1'b0;
      asked_reg <= '0;
    end else if (rnd_start) begin
      round_on_reg <= 1'b1;
      round_over_reg <= 1'b0;
      round_group_reg <= rnd_group;
      round_ts_reg <= rnd_ts;
      asked_reg <= start_asks ? (16'd1 << stg_rd_cell) : '0;
    end else begin
      if (rnd_end && round_on_reg) begin
        round_on_reg <= 1'b0;
        round_over_reg <= 1'b1;
      end else if (ptr_moved) begin
        round_over_reg <= 1'b0;
      end
      if (round_asks) asked_reg <= asked_reg | (16'd1 << stg_rd_cell);
    end
  end

  always @(*) begin
    if (live) begin
      if (ptr_moved) begin
        a_env_ptr_decision : assume (move_gap_reg == 3'd7);
      end
      if (round_on_reg && !rnd_start) begin
        a_env_ptr_round_hold : assume (!ptr_moved);
      end
      if (rnd_start) begin
        a_env_ptr_start_move : assume (move_prev_valid_reg && (move_seen != `EUF_MOVE_STAY)
            && !(cfg_activate && !act_move_kept));
      end
      if (rnd_start && frame_move) begin
        a_env_ptr_frame_last : assume (move_group_prev_reg[4:0] == 5'h1F);
      end
      if (round_over_reg && ptr_moved) begin
        a_env_ptr_move_done : assume (asked_reg == 16'hFFFF);
      end
    end
  end

  // The pointer one move on from the round's group, the release on the round's group, and its
  // reads following the requests of the round's cells
  wire [`EUF_GROUP_W-1:0] round_next_group = round_group_reg + 1'b1;
  wire ptr_prev_after_round = ((move_ts_prev_reg == round_ts_reg)
      && (move_group_prev_reg == round_next_group))
      || ((move_group_prev_reg == '0) && (round_group_reg[4:0] == 5'h1F)
      && ((move_ts_prev_reg == round_ts_reg + 64'd4)
      || (move_ts_prev_reg == round_ts_reg + 64'd8)));
  wire [15:0] rq_bit = u_stg.rq_valid_reg && u_stg.u_slots.lk_release_reg
      && (u_stg.rq_group_reg == round_group_reg) ? (16'd1 << u_stg.rq_cell_reg) : 16'd0;

  always @(*) begin
    if (live) begin
      if (round_on_reg || round_over_reg) begin
        h_round_ptr : assert (move_prev_valid_reg && ptr_prev_after_round);
      end
      if (round_on_reg) begin
        h_round_on : assert (!round_over_reg);
      end
      if (rel_act) begin
        h_round_release : assert (rel_slot == round_group_reg[1:0]
            && tag[rel_slot] == round_ts_reg[15:0] && ghi[rel_slot] == round_group_reg[8:2]
            && (round_on_reg || u_stg.rel_over_reg)
            && (round_on_reg || round_over_reg || (move_gap_reg == 3'd0
            && u_stg.rd_mask_reg == 16'hFFFF))
            && (asked_reg & ~(u_stg.rd_mask_reg | rq_bit)) == 16'd0);
      end
    end
  end

  // View of the cycle before, against which v_at_ptr_reg was registered
  logic [15:0] v_tag_prev_reg;
  logic [6:0] v_ghi_prev_reg;
  logic [1:0] v_slot_prev_reg;
  logic keep_end_prev_reg;  // a release end that kept a refill, at the last edge
  logic [1:0] keep_slot_prev_reg;

  always @(posedge clk) begin
    v_tag_prev_reg <= u_stg.u_slots.v_tag_reg;
    v_ghi_prev_reg <= u_stg.u_slots.v_ghi_reg;
    v_slot_prev_reg <= v_slot;
    keep_end_prev_reg <= u_stg.end_keep;
    keep_slot_prev_reg <= rel_slot;
  end

  wire view_at_ptr_prev = (v_tag_prev_reg == u_chk.ptr_ts_prev_reg[15:0])
      && ({v_ghi_prev_reg, v_slot_prev_reg} == u_chk.ptr_group_prev_reg);

  always @(*) begin
    if (live) begin
      // Buffer and port
      h_buf_count : assert (buf_count <= 2'd2 && (buf_wr == (buf_rd ^ buf_count[0])));
      h_buf_room : assert (!u_stg.w_enqueue || buf_count != 2'd2);
      h_buf_drain : assert (buf_count <= 2'd1 && (u_chk.rd_hist_reg & (u_chk.rd_hist_reg - 3'd1)) == 3'd0 && (buf_count == 2'd0
          || u_chk.wr_hist_reg[0]
          || (u_chk.wr_hist_reg[1] && (u_chk.rd_hist_reg[1] || u_chk.rd_hist_reg[2]))
          || (u_chk.wr_hist_reg[2] && u_chk.rd_hist_reg[2])));
      h_read_after_write : assert (!u_stg.rq_hit || !buf_meets_read);
      h_rd1 : assert (!u_stg.u_port.rd1_valid_reg || !u_stg.rq_valid_reg);
      h_read_stage : assert (u_stg.rq_valid_reg == u_chk.rd_hist_reg[0]
          && (!u_stg.u_port.rd1_valid_reg || u_chk.rd_hist_reg[1])
          && (!u_stg.u_port.rsp_valid_reg || u_chk.rd_hist_reg[1] || u_chk.rd_hist_reg[2])
          && (!u_chk.rd_match_reg[0] || u_chk.rd_hist_reg[0])
          && (!u_chk.rd_match_reg[1] || u_chk.rd_hist_reg[1])
          && (!u_chk.second_match_reg || u_chk.rd_hist_reg[2]));
      if (u_chk.rd_match_reg[1]) begin
        h_trk_answer : assert (trk_hit_reg == (u_stg.stg_rsp_valid && u_stg.stg_rsp_hit));
      end
      if (trk_hit_reg && !tw) begin
        h_trk_first : assert (u_stg.u_port.u_ram.rdata_reg[trk_bit] == u_chk.trk_value_reg);
      end
      if (u_chk.second_match_reg && tw) begin
        h_trk_second : assert (u_stg.u_port.u_ram.rdata_reg[trk_bit] == u_chk.trk_value_reg);
      end

      // Slots, view and selects
      h_view : assert (u_stg.u_slots.v_state_reg == state[v_slot]
          && u_stg.u_slots.v_tag_reg == tag[v_slot] && u_stg.u_slots.v_ghi_reg == ghi[v_slot]
          && u_stg.u_slots.v_map_reg == map[v_slot] && u_stg.u_slots.v_map_ok_reg == map_ok[v_slot]);
      h_look : assert (u_stg.u_slots.look_valid_reg == (u_chk.nx_age_reg == 2'd1)
          && (u_chk.nx_age_reg == 2'd0 || u_stg.u_slots.look_slot_reg == u_chk.nx_group_reg[1:0])
          && (u_chk.nx_age_reg < 2'd2 || v_slot == u_chk.nx_group_reg[1:0]));
      h_select : assert (u_stg.u_slots.wr_sel_reg == (4'd1 << wr_slot)
          && u_stg.u_slots.rel_sel_reg == (4'd1 << rel_slot)
          && u_stg.u_slots.v_sel_reg == (4'd1 << v_slot)
          && u_stg.u_slots.scrub_sel_reg == (4'd1 << u_stg.u_slots.scrub_age_slot_reg)
          && u_stg.u_slots.start_sel == (4'd1 << rnd_group[1:0]));
      if (u_chk.ptr_prev_valid_reg) begin
        h_at_ptr : assert (u_stg.u_slots.v_at_ptr_reg == view_at_ptr_prev);
      end
      if (u_chk.nx_open_reg && u_chk.nx_age_reg == 2'd3
          && !(keep_end_prev_reg && keep_slot_prev_reg == v_slot)) begin
        h_view_steady : assert (v_slot == v_slot_prev_reg
            && u_stg.u_slots.v_tag_reg == v_tag_prev_reg
            && u_stg.u_slots.v_ghi_reg == v_ghi_prev_reg);
      end
      h_start_ready : assert (!u_chk.ptr_prev_valid_reg || u_stg.u_slots.start_ready_reg
          == (state[q_prev] == SL_CLOSED && tag[q_prev] == u_chk.ptr_ts_prev_reg[15:0]
          && ghi[q_prev] == u_chk.ptr_group_prev_reg[8:2]));
      h_scrub : assert ((!u_stg.u_slots.scrub_rd_keep_reg
          || u_stg.u_slots.scrub_rd_state_reg == state[u_stg.u_slots.scrub_rd_slot_reg])
          && (!u_stg.u_slots.scrub_age_keep_reg
          || u_stg.u_slots.scrub_age_state_reg == state[u_stg.u_slots.scrub_age_slot_reg])
          && (!u_stg.u_slots.scrub_rd_keep_reg
          || u_stg.u_slots.scrub_rd_slot_reg == u_stg.u_slots.scrub_reg - 2'd1)
          && (!u_stg.u_slots.scrub_age_keep_reg
          || u_stg.u_slots.scrub_age_slot_reg == u_stg.u_slots.scrub_reg - 2'd2));
      h_release : assert (releasing == (rel_act ? (4'd1 << rel_slot) : 4'd0));
      h_refill : assert (!rf_act || (rel_act && map_ok[rel_slot]
          && (17'(u_stg.rf_valid_reg) >> rd_count) == 17'd0));
      for (int k = 0; k < 4; k++) begin
        assert (state[k] != SL_EMPTY || valid[k] == '0);
      end

      // Writer
      if (wr_act) begin
        h_writer : assert (v_slot == wr_slot && u_chk.nx_age_reg == 2'd3 && !u_chk.nx_open_reg
            && last_valid && !(last_word && last_cell == 4'hF) && last_group[1:0] == wr_slot);
        if (wr_refill) begin
          h_writer_refill : assert (rf_act && !u_stg.rf_closed_reg && rel_slot == wr_slot
              && u_stg.rf_tag_reg == last_tag && u_stg.rf_ghi_reg == last_group[8:2]
              && (last_word || u_stg.wr_pos_reg == freed[last_cell*4+:4])
              && u_stg.rf_valid_reg == written_mask[15:0]
              && (last_word || 5'(last_cell) < rd_count));
        end else begin
          h_writer_slot : assert (state[wr_slot] == SL_FILL && tag[wr_slot] == last_tag
              && ghi[wr_slot] == last_group[8:2] && map_ok[wr_slot]
              && (last_word || u_stg.wr_pos_reg == map[wr_slot][last_cell*4+:4])
              && valid[wr_slot] == written_mask[15:0]);
        end
      end
      if (u_chk.nx_open_reg) begin
        h_announced : assert (!wr_act);
      end

      // Lookups
      if (u_stg.rq_valid_reg && u_stg.u_slots.lk_release_reg && rel_act
          && rel_slot == u_stg.rq_slot) begin
        h_lookup : assert (u_stg.u_slots.lk_pos_reg == map[rel_slot][u_stg.rq_cell_reg*4+:4]);
      end

      // Tracked word
      h_trk_armed : assert (enq_reg == u_chk.armed_reg);
      if (u_chk.rd_match_reg[0] && u_stg.rq_hit) begin
        h_trk_hit : assert (live_a && u_stg.rq_slot == ts && u_stg.rq_pos == tp);
      end
      if (trk_hit_reg) begin
        h_trk_rd1 : assert (u_stg.u_port.rd1_valid_reg && u_stg.u_port.rd1_addr_reg == {ts, tp, 1'b1}
            && (!tw || u_stg.u_port.u_ram.word_reg[trk_bit] == u_chk.trk_value_reg));
      end
      if (u_chk.hit_seen_reg || trk_hit_reg) begin
        h_trk_read_once : assert (!live_a && !live_b);
      end
      if (enq_reg && !in_refill_reg) begin
        h_trk_no_refill_copy : assert (!(rf_act && rel_slot == ts && u_stg.rf_tag_reg == tt
            && u_stg.rf_ghi_reg == tg[8:2]
            && (u_stg.rf_valid_reg[tj] || (!tw && writer_on_trk && wr_refill))));
      end
      if (in_refill_reg) begin
        h_trk_in_refill : assert (enq_reg && rel_act && rel_slot == ts);
      end
      if (enq_reg) begin
        h_trk_addr : assert (trk_addr[0] == tw && ts == tg[1:0]);
        h_trk_start : assert (!u_chk.start_seen_reg || !in_refill_reg);
      end
      if (live_a) begin
        h_trk_map : assert (map[ts][tj*4+:4] == tp);
        for (int k = 0; k < 16; k++) begin
          if (k != tj && (map_ok[ts] || valid[ts][k])) begin
            assert (map[ts][k*4+:4] != tp);
          end
        end
        if (rel_act && rel_slot == ts && map_ok[ts]) begin
          for (int k = 0; k < 16; k++) begin
            if (k < rd_count) begin
              assert (freed[k*4+:4] != tp);
            end
          end
        end
      end
      if (live_b) begin
        h_trk_refill : assert (freed[tj*4+:4] == tp && tj < rd_count);
        for (int k = 0; k < 16; k++) begin
          if (k != tj && k < rd_count) begin
            assert (freed[k*4+:4] != tp);
          end
        end
      end
      if (live_a || live_b) begin
        if (new_trk) begin
          h_trk_buf_new : assert (buf_new[trk_bit] == u_chk.trk_value_reg);
        end else if (old_trk) begin
          h_trk_buf_old : assert (buf_old[trk_bit] == u_chk.trk_value_reg);
        end else begin
          h_trk_ram : assert (u_stg.u_port.u_ram.word_reg[trk_bit] == u_chk.trk_value_reg);
        end
      end
    end
  end

  for (genvar k = 0; k < 4; k++) begin : gen_slot
    for (genvar a = 0; a < 16; a++) begin : gen_a
      for (genvar b = a + 1; b < 16; b++) begin : gen_b
        always @(*) begin
          if (live && map_ok[k]) begin
            h_map_perm : assert (map[k][a*4+:4] != map[k][b*4+:4]);
          end
        end
      end
    end
  end

  // Positions freed by the reads of a release: one per read, distinct, and none of them the
  // position of a cell not yet read.
  wire [15:0] rd_mask = u_stg.rd_mask_reg;
  wire freed_live = live && rel_act && map_ok[rel_slot];

  always @(*) begin
    if (live && rel_act) begin
      h_rd_count : assert (rd_count == 5'($countones(rd_mask)));
    end
  end

  for (genvar a = 0; a < 16; a++) begin : gen_freed
    for (genvar b = a + 1; b < 16; b++) begin : gen_distinct
      always @(*) begin
        if (freed_live && b < rd_count) begin
          h_freed_distinct : assert (freed[a*4+:4] != freed[b*4+:4]);
        end
      end
    end
    for (genvar c = 0; c < 16; c++) begin : gen_unread
      always @(*) begin
        if (freed_live && a < rd_count && !rd_mask[c]) begin
          h_freed_unread : assert (freed[a*4+:4] != map[rel_slot][c*4+:4]);
        end
      end
    end
  end

endmodule
