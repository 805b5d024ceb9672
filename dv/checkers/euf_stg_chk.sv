// Bound checker for the skew buffer.
`include "euf_defs.vh"

module euf_stg_chk #(
    parameter int SLOTS  = 32,
    parameter int SLOT_W = 5,
    parameter int ADDR_W = 10,
    parameter int GHI_W  = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       stg_rd_req,
    input logic                       stg_rsp_valid,
    input logic                       stg_rsp_hit,
    input logic                       stg_rsp_last,
    input logic                       act_run,
    input logic                       stg_have,
    input logic                       stg_wait,
    input logic                       stg_near,
    input logic                       stg_past,
    input logic                       stg_force,
    input logic [                1:0] slot_state     [SLOTS],
    input logic [               15:0] slot_valid     [SLOTS],
    input logic                       rel_act,
    input logic [         SLOT_W-1:0] rel_slot,
    input logic                       rf_act,
    input logic [ `EUF_STG_TAG_W-1:0] rf_tag,
    input logic [          GHI_W-1:0] rf_ghi,
    input logic                       q_live,
    input logic                       ptr_jump,
    input logic                       w_enqueue,
    input logic                       buf_ready,
    input logic                       buf_pop,
    input logic [         ADDR_W-1:0] w_addr,
    input logic [ `EUF_STG_TAG_W-1:0] ing_wr_tag,
    input logic [   `EUF_GROUP_W-1:0] ing_wr_group,
    input logic [`EUF_CELL_IDX_W-1:0] ing_wr_cell,
    input logic                       ing_wr_word,
    input logic                       rq_hit,
    input logic [         ADDR_W-1:0] rd0_addr,
    input logic [ `EUF_STG_TAG_W-1:0] rq_tag,
    input logic [   `EUF_GROUP_W-1:0] rq_group,
    input logic [`EUF_CELL_IDX_W-1:0] rq_cell,
    input logic                       late_arrival,
    input logic                       late_stale,
    input logic                       late_scrub,
    input logic                       overflow_first,
    input logic                       overflow_unsafe,
    input logic                       overflow_end,
    // slot view and lookups
    input logic [               15:0] slot_tag       [SLOTS],
    input logic [          GHI_W-1:0] slot_ghi       [SLOTS],
    input logic [               63:0] slot_map       [SLOTS],
    input logic [          SLOTS-1:0] map_ok,
    input logic [      `EUF_TS_W-1:0] ptr_ts,
    input logic [   `EUF_GROUP_W-1:0] ptr_group,
    input logic                       ing_nx_valid,
    input logic [   `EUF_GROUP_W-1:0] ing_nx_group,
    input logic                       v_live,
    input logic [         SLOT_W-1:0] v_slot,
    input logic [                1:0] v_state,
    input logic [               15:0] v_tag,
    input logic [          GHI_W-1:0] v_ghi,
    input logic [               63:0] v_map,
    input logic                       v_map_ok,
    input logic                       v_older,
    input logic                       w_first,
    input logic                       w_held,
    input logic                       w_stale,
    input logic                       ptr_load,
    input logic                       w_cell_start,
    input logic                       wr_act,
    input logic                       wr_refill,
    input logic [         SLOT_W-1:0] wr_slot,
    input logic                       rq_valid,
    input logic                       rq_release,
    input logic                       end_now,
    input logic [               15:0] rd_mask,
    input logic                       scrub_free,
    input logic [         SLOT_W-1:0] scrub_slot,
    input logic                       rnd_start,
    input logic [      `EUF_TS_W-1:0] rnd_ts,
    input logic [   `EUF_GROUP_W-1:0] rnd_group,
    input logic                       start_hit,
    input logic                       start_ready,
    input logic                       busy,
    input logic [          SLOTS-1:0] wr_sel,
    input logic [          SLOTS-1:0] rel_sel,
    input logic [          SLOTS-1:0] v_sel,
    input logic [          SLOTS-1:0] start_sel,
    input logic [          SLOTS-1:0] scrub_sel,
    input logic                       v_start,
    input logic                       w_start,
    input logic [         SLOT_W-1:0] view_slot,
    input logic                       view_start,
    input logic                       scrub_start,
    input logic                       scrub_keep,
    input logic [                1:0] scrub_state
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  int  errors = 0;

  localparam int RD_LAT = `EUF_STG_RD_LAT;
  localparam logic [1:0] SL_EMPTY = 2'd0;
  localparam logic [1:0] SL_RELEASE = 2'd3;
  localparam int OWNER_W = `EUF_STG_TAG_W + `EUF_GROUP_W + `EUF_CELL_IDX_W;
  localparam int PENDING = 4;

  // SLOT SUMMARY
  logic [SLOTS-1:0] valid_in_empty;
  logic [SLOTS-1:0] releasing;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      valid_in_empty[s] = (slot_state[s] == SL_EMPTY) && (slot_valid[s] != '0);
      releasing[s] = slot_state[s] == SL_RELEASE;
    end
  end

  // POSITION OWNERS
  // Every cell position remembers the group and cell last written to it. A read hit must find
  // the cell it asked for, so two groups never share a position.
  logic [OWNER_W-1:0] owner[2**(ADDR_W-1)];
  logic [ADDR_W-1:0] pending_addr[PENDING];
  logic [PENDING-1:0] pending_valid;
  logic pending_hit;

  always_ff @(posedge clk) begin
    if (w_enqueue && !ing_wr_word) begin
      owner[w_addr[ADDR_W-1:1]] <= {ing_wr_tag, ing_wr_group, ing_wr_cell};
    end
  end

  // Shadow of the write buffer, to show that no read meets a buffered write to its cell.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      logic [ADDR_W-1:0] next_addr[PENDING];
      logic [PENDING-1:0] next_valid;
      int n;
      n = 0;
      next_valid = '0;
      for (int i = 0; i < PENDING; i++) next_addr[i] = '0;
      for (int i = (buf_pop ? 1 : 0); i < PENDING; i++) begin
        if (pending_valid[i]) begin
          next_addr[n]  = pending_addr[i];
          next_valid[n] = 1'b1;
          n++;
        end
      end
      if (w_enqueue && (n < PENDING)) begin
        next_addr[n]  = w_addr;
        next_valid[n] = 1'b1;
      end
      pending_addr  <= next_addr;
      pending_valid <= next_valid;
    end
  end

  always_comb begin
    pending_hit = 1'b0;
    for (int i = 0; i < PENDING; i++) begin
      if (pending_valid[i] && (pending_addr[i][ADDR_W-1:1] == rd0_addr[ADDR_W-1:1])) begin
        pending_hit = 1'b1;
      end
    end
  end

  // FRESH LOOKUPS
  // The unit decides from registered copies. Each is compared here with a lookup of the slot
  // registers in the cycle of its use.
  localparam logic [1:0] SL_FILL = 2'd1;
  localparam logic [1:0] SL_CLOSED = 2'd2;

  function automatic logic behind(input logic [15:0] tag, input logic [GHI_W-1:0] ghi,
                                  input logic [SLOT_W-1:0] slot, input logic [15:0] ref_tag,
                                  input logic [`EUF_GROUP_W-1:0] ref_group);
    logic signed [15:0] distance;
    distance = signed'(tag - ref_tag);
    return (distance < 0) || ((distance == 0) && ({ghi, slot} < ref_group));
  endfunction

  logic [15:0] ptr_tag_prev;
  logic [`EUF_GROUP_W-1:0] ptr_group_prev;
  logic [`EUF_GROUP_W-1:0] announced;

  always_ff @(posedge clk) begin
    ptr_tag_prev   <= ptr_ts[15:0];
    ptr_group_prev <= ptr_group;
    if (ing_nx_valid) announced <= ing_nx_group;
  end

  wire [SLOT_W-1:0] w_slot = ing_wr_group[SLOT_W-1:0];
  wire [SLOT_W-1:0] rq_slot = rq_group[SLOT_W-1:0];
  wire fresh_release = rel_act && !end_now && (rel_slot == rq_slot)
      && (slot_state[rq_slot] == SL_RELEASE) && (slot_tag[rq_slot] == rq_tag)
      && (slot_ghi[rq_slot] == rq_group[`EUF_GROUP_W-1:SLOT_W]) && !rd_mask[rq_cell];
  wire fresh_hit = fresh_release && slot_valid[rq_slot][rq_cell];

  a_view_equal :
  assert property (@(posedge clk) disable iff (chk_off)
      (v_state == slot_state[v_slot]) && (v_tag == slot_tag[v_slot]) && (v_ghi == slot_ghi[v_slot])
      && (v_map == slot_map[v_slot]) && (v_map_ok == map_ok[v_slot]))
  else begin
    errors++;
    $error("a_view_equal");
  end

  a_view_first :
  assert property (@(posedge clk) disable iff (chk_off)
      w_first |-> v_live && (v_slot == w_slot) && (announced == ing_wr_group)
      && (v_older == behind(
      slot_tag[w_slot], slot_ghi[w_slot], w_slot, ptr_tag_prev, ptr_group_prev
  )))
  else begin
    errors++;
    $error("a_view_first");
  end

  // A first cell is judged against the pointer in force in its own cycle, also in the cycle
  // after a pointer load, step, start or frame move. The unit tells those moves apart, so the
  // check holds after each of them and when the pointer stayed. (The unit bench also moves the
  // pointer by other amounts, which the mode unit never does.)
  wire [15:0] ptr_tag_now = ptr_ts[15:0];
  wire ptr_stayed = (ptr_tag_now == ptr_tag_prev) && (ptr_group == ptr_group_prev);
  wire ptr_stepped = (ptr_tag_now == ptr_tag_prev) && (ptr_group == ptr_group_prev + 1'b1);
  wire ptr_framed = (ptr_group == '0)
      && ((ptr_tag_now == ptr_tag_prev + 16'd4) || (ptr_tag_now == ptr_tag_prev + 16'd8));
  wire ptr_move_known = ptr_load || ptr_stayed || ptr_stepped || ptr_framed;

  a_first_age :
  assert property (@(posedge clk) disable iff (chk_off)
      w_first && w_held && ptr_move_known |-> w_stale == behind(
      slot_tag[w_slot], slot_ghi[w_slot], w_slot, ptr_tag_now, ptr_group
  ))
  else begin
    errors++;
    $error("a_first_age");
  end

  c_first_age_moved :
  cover property (@(posedge clk) disable iff (chk_off)
      w_first && w_held && !ptr_stayed && ptr_move_known);

  a_view_group :
  assert property (@(posedge clk) disable iff (chk_off)
      w_cell_start && !wr_refill |-> (v_slot == w_slot) && (wr_slot == w_slot))
  else begin
    errors++;
    $error("a_view_group");
  end

  a_lookup_fresh :
  assert property (@(posedge clk) disable iff (chk_off)
      rq_valid |-> (rq_release == fresh_release) && (rq_hit == fresh_hit)
      && (!rq_hit || (rd0_addr == {rq_slot, slot_map[rq_slot][rq_cell*4+:4], 1'b0})))
  else begin
    errors++;
    $error("a_lookup_fresh");
  end

  // The read that completes a release is looked up while the release is open, so it hits a
  // valid cell like the other 15.
  wire last_read = rq_valid && rel_act && !rnd_start && (rel_slot == rq_slot) && ($countones(
      rd_mask
  ) == 15) && !rd_mask[rq_cell] && (slot_state[rq_slot] == SL_RELEASE) &&
      (slot_tag[rq_slot] == rq_tag) && (slot_ghi[rq_slot] == rq_group[`EUF_GROUP_W-1:SLOT_W]) &&
      slot_valid[rq_slot][rq_cell];

  a_last_read :
  assert property (@(posedge clk) disable iff (chk_off) last_read |-> rq_hit)
  else begin
    errors++;
    $error("a_last_read");
  end

  c_last_read :
  cover property (@(posedge clk) disable iff (chk_off) last_read && rq_hit);

  a_scrub_fresh :
  assert property (@(posedge clk) disable iff (chk_off)
      scrub_free |-> ((slot_state[scrub_slot] == SL_CLOSED)
      || ((slot_state[scrub_slot] == SL_FILL) && !(wr_act && (wr_slot == scrub_slot))))
      && behind(
      slot_tag[scrub_slot], slot_ghi[scrub_slot], scrub_slot, ptr_ts[15:0], ptr_group
  ))
  else begin
    errors++;
    $error("a_scrub_fresh");
  end

  wire [SLOT_W-1:0] rnd_slot = rnd_group[SLOT_W-1:0];

  a_start_fresh :
  assert property (@(posedge clk) disable iff (chk_off)
      start_hit == (rnd_start && (slot_state[rnd_slot] == SL_CLOSED)
      && (slot_tag[rnd_slot] == rnd_ts[15:0])
      && (slot_ghi[rnd_slot] == rnd_group[`EUF_GROUP_W-1:SLOT_W])))
  else begin
    errors++;
    $error("a_start_fresh");
  end

  // One-hot selects of the slot update
  // The checker samples on the staging's own gated clock. The start select is the mode unit's
  // one-hot copy of the round's group, folded onto the slots, so it names the round's slot in
  // every cycle, also at the first edge after the clock was off.
  a_select :
  assert property (@(posedge clk) disable iff (chk_off)
      (wr_sel == (SLOTS'(1) << wr_slot)) && (rel_sel == (SLOTS'(1) << rel_slot))
      && (v_sel == (SLOTS'(1) << v_slot)) && (scrub_sel == (SLOTS'(1) << scrub_slot))
      && (start_sel == (SLOTS'(1) << rnd_slot)))
  else begin
    errors++;
    $error("a_select");
  end

  // Start terms
  // A start and a scrub free that meets a round start compare the view's slot and the
  // scrubber's age slot with the start select.
  a_start_slot_match :
  assert property (@(posedge clk) disable iff (chk_off)
      start_hit |-> (v_start == (rnd_slot == v_slot)) && (view_start == (rnd_slot == view_slot)))
  else begin
    errors++;
    $error("a_start_slot_match");
  end

  // A first cell tells a start on its slot from the view's registered match with the pointer
  // of the cycle before.
  a_start_writer :
  assert property (@(posedge clk) disable iff (chk_off)
      start_hit && w_first |-> w_start == (rnd_slot == v_slot))
  else begin
    errors++;
    $error("a_start_writer");
  end

  a_scrub_start_match :
  assert property (@(posedge clk) disable iff (chk_off)
      (rnd_start && scrub_keep && (scrub_state == SL_FILL || scrub_state == SL_CLOSED))
      |-> (scrub_start == (rnd_slot == scrub_slot)))
  else begin
    errors++;
    $error("a_scrub_start_match");
  end

  // The ready bit is still registered from the pointer one edge ahead. It is set only for a
  // closed slot, so busy holds the clock on from that edge to the start that uses it.
  a_start_ready_busy :
  assert property (@(posedge clk) disable iff (chk_off) start_ready |-> busy)
  else begin
    errors++;
    $error("a_start_ready_busy");
  end

  // READ PORT
  a_req_spacing :
  assert property (@(posedge clk) disable iff (chk_off)
      stg_rd_req |-> ##1 !stg_rd_req ##1 !stg_rd_req)
  else begin
    errors++;
    $error("a_req_spacing");
  end

  a_rsp_follows_req :
  assert property (@(posedge clk) disable iff (chk_off) stg_rd_req |-> ##RD_LAT stg_rsp_valid)
  else begin
    errors++;
    $error("a_rsp_follows_req");
  end

  a_rsp_first_word :
  assert property (@(posedge clk) disable iff (chk_off)
      stg_rsp_valid && !(stg_rsp_hit && stg_rsp_last) |-> $past(
      stg_rd_req, RD_LAT
  ))
  else begin
    errors++;
    $error("a_rsp_first_word");
  end

  a_rsp_second_word :
  assert property (@(posedge clk) disable iff (chk_off)
      stg_rsp_valid && stg_rsp_hit && !stg_rsp_last |=> stg_rsp_valid && stg_rsp_hit
      && stg_rsp_last)
  else begin
    errors++;
    $error("a_rsp_second_word");
  end

  a_miss_single :
  assert property (@(posedge clk) disable iff (chk_off)
      stg_rsp_valid && !stg_rsp_hit |-> stg_rsp_last)
  else begin
    errors++;
    $error("a_miss_single");
  end

  a_read_owner :
  assert property (@(posedge clk) disable iff (chk_off)
      rq_hit |-> owner[rd0_addr[ADDR_W-1:1]] == {rq_tag, rq_group, rq_cell})
  else begin
    errors++;
    $error("a_read_owner");
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (chk_off) rq_hit |-> !pending_hit)
  else begin
    errors++;
    $error("a_read_after_write");
  end

  // WRITE BUFFER
  a_buffer_room :
  assert property (@(posedge clk) disable iff (chk_off) w_enqueue |-> buf_ready)
  else begin
    errors++;
    $error("a_buffer_room");
  end

  // SLOTS
  a_valid_only_held :
  assert property (@(posedge clk) disable iff (chk_off) valid_in_empty == '0)
  else begin
    errors++;
    $error("a_valid_only_held");
  end

  a_one_release :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(releasing))
  else begin
    errors++;
    $error("a_one_release");
  end

  a_release_tracked :
  assert property (@(posedge clk) disable iff (chk_off)
      releasing != '0 |-> rel_act && releasing[rel_slot])
  else begin
    errors++;
    $error("a_release_tracked");
  end

  a_refill_in_release :
  assert property (@(posedge clk) disable iff (chk_off) rf_act |-> rel_act && releasing[rel_slot])
  else begin
    errors++;
    $error("a_refill_in_release");
  end

  // EVENTS
  // Each event line is a single pulse, so its sources must never meet in one cycle.
  a_late_once :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      {late_arrival, late_stale, late_scrub}
  ))
  else begin
    errors++;
    $error("a_late_once");
  end

  a_overflow_once :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      {overflow_first, overflow_unsafe, overflow_end}
  ))
  else begin
    errors++;
    $error("a_overflow_once");
  end

  // BARRIER
  // A live source still writing q, into its slot or as a refill, has not decided q, so it
  // waits for it whatever its stream position says.
  wire [SLOT_W-1:0] q_slot = ptr_group[SLOT_W-1:0];
  wire q_in_slot = (slot_tag[q_slot] == ptr_ts[15:0]) && ({slot_ghi[q_slot], q_slot} == ptr_group);
  wire q_writing = ((slot_state[q_slot] == SL_FILL) && q_in_slot)
      || (rf_act && (rel_slot == q_slot) && (rf_tag == ptr_ts[15:0])
      && ({rf_ghi, q_slot} == ptr_group));

  a_wait_while_written :
  assert property (@(posedge clk) disable iff (chk_off)
      q_live && !ptr_jump && q_writing |-> stg_wait && !stg_past && !stg_have)
  else begin
    errors++;
    $error("a_wait_while_written");
  end

  a_force_have :
  assert property (@(posedge clk) disable iff (chk_off) stg_force |-> stg_have)
  else begin
    errors++;
    $error("a_force_have");
  end

  a_stopped_silent :
  assert property (@(posedge clk) disable iff (chk_off)
      !act_run |-> !(stg_have || stg_wait || stg_near || stg_past || stg_force))
  else begin
    errors++;
    $error("a_stopped_silent");
  end

endmodule

bind euf_stg euf_stg_chk #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W),
    .ADDR_W(ADDR_W),
    .GHI_W (GHI_W)
) u_stg_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .stg_rd_req     (stg_rd_req),
    .stg_rsp_valid  (stg_rsp_valid),
    .stg_rsp_hit    (stg_rsp_hit),
    .stg_rsp_last   (stg_rsp_last),
    .act_run        (act_cfg[`EUF_CFG_RUN_BIT]),
    .stg_have       (stg_have),
    .stg_wait       (stg_wait),
    .stg_near       (stg_near),
    .stg_past       (stg_past),
    .stg_force      (stg_force),
    .slot_state     (u_slots.slot_state_reg),
    .slot_valid     (u_slots.slot_valid_reg),
    .rel_act        (rel_act_reg),
    .rel_slot       (rel_slot_reg),
    .rf_act         (rf_act_reg),
    .rf_tag         (rf_tag_reg),
    .rf_ghi         (rf_ghi_reg),
    .q_live         (q_live),
    .ptr_jump       (ptr_jump),
    .w_enqueue      (w_enqueue),
    .buf_ready      (u_port.buf_ready),
    .buf_pop        (u_port.buf_pop),
    .w_addr         (w_addr),
    .ing_wr_tag     (ing_wr_tag),
    .ing_wr_group   (ing_wr_group),
    .ing_wr_cell    (ing_wr_cell),
    .ing_wr_word    (ing_wr_word),
    .rq_hit         (rq_hit),
    .rd0_addr       (u_port.rd0_addr),
    .rq_tag         (rq_tag_reg),
    .rq_group       (rq_group_reg),
    .rq_cell        (rq_cell_reg),
    .late_arrival   (ing_wr_late),
    .late_stale     (w_take && w_stale),
    .late_scrub     (scrub_free),
    .overflow_first (w_drop_first),
    .overflow_unsafe(w_unsafe),
    .overflow_end   (end_lost),
    .slot_tag       (u_slots.slot_tag_reg),
    .slot_ghi       (u_slots.slot_ghi_reg),
    .slot_map       (u_slots.slot_map_reg),
    .map_ok         (u_slots.map_ok_reg),
    .ptr_ts         (ptr_ts),
    .ptr_group      (ptr_group),
    .ing_nx_valid   (ing_nx_valid),
    .ing_nx_group   (ing_nx_group),
    .v_live         (v_live_reg),
    .v_slot         (v_slot),
    .v_state        (v_state),
    .v_tag          (u_slots.v_tag_reg),
    .v_ghi          (u_slots.v_ghi_reg),
    .v_map          (v_map),
    .v_map_ok       (v_map_ok),
    .v_older        (u_slots.v_older_reg),
    .w_first        (w_first),
    .w_held         (w_held),
    .w_stale        (w_stale),
    .ptr_load       (ptr_load),
    .w_cell_start   (w_cell_start),
    .wr_act         (wr_act_reg),
    .wr_refill      (wr_refill_reg),
    .wr_slot        (wr_slot_reg),
    .rq_valid       (rq_valid_reg),
    .rq_release     (rq_release),
    .end_now        (end_now),
    .rd_mask        (rd_mask_reg),
    .scrub_free     (scrub_free),
    .scrub_slot     (u_slots.scrub_age_slot_reg),
    .rnd_start      (rnd_start),
    .rnd_ts         (rnd_ts),
    .rnd_group      (rnd_group),
    .start_hit      (start_hit),
    .start_ready    (start_ready),
    .busy           (busy),
    .wr_sel         (u_slots.wr_sel_reg),
    .rel_sel        (u_slots.rel_sel_reg),
    .v_sel          (u_slots.v_sel_reg),
    .start_sel      (u_slots.start_sel),
    .scrub_sel      (u_slots.scrub_sel_reg),
    .v_start        (u_slots.v_start),
    .w_start        (w_start),
    .view_slot      (u_slots.view_slot),
    .view_start     (u_slots.view_start),
    .scrub_start    (u_slots.scrub_start),
    .scrub_keep     (u_slots.scrub_age_keep_reg),
    .scrub_state    (u_slots.scrub_age_state_reg)
);
