// Bound checkers of the power detector: its accumulation, decision and table port, and the ejector's taps.
`include "euf_defs.vh"

module euf_rfi_chk #(
    parameter int P = 16,
    parameter int FLIT_W = 256
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pd_valid,
    input logic                        pd_vc,
    input logic                        pd_first,
    input logic                        pd_fmt,
    input logic [          FLIT_W-1:0] pd_data,
    input logic                        pd_done,
    input logic                        pd_keep,
    input logic                        pd_done_vc,
    input logic [                 3:0] pd_idx,
    input logic [                 2:0] pd_blk,
    input logic                        pd_alloc,
    input logic [                 3:0] pd_alloc_idx,
    input logic                        rel_fire,
    input logic [                 3:0] rel_idx,
    input logic [                 2:0] rel_blk,
    input logic [     `EUF_CHAN_W-1:0] rel_chan,
    input logic [               P-1:0] rel_mask,
    input logic                        rel_detect,
    input logic [`EUF_RFI_POWER_W-1:0] block_power,
    input logic                        dec_valid,
    input logic                        dec_flag,
    input logic [                15:0] dec_gain,
    input logic                        tbl_req_valid,
    input logic                        tbl_req_write,
    input logic                        tbl_req_entry,
    input logic [                31:0] tbl_req_wdata,
    input logic                        tbl_rsp_valid,
    input logic [                31:0] tbl_rsp_rdata,
    input logic                        ev_detected,
    input logic                        ev_forced,
    input logic                        busy,
    input logic                        req_serve,
    input logic                        req_entry_reg,
    input logic                        req_write_reg,
    input logic [        $clog2(16384/P)-1:0] index_reg,
    input logic                        mark_valid_reg,
    input logic [        $clog2(16384/P)-1:0] mark_index_reg
);

  // CHECKS LIVE
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int Blocks = 32 / P;
  localparam int Depth = 16384 / P;
  localparam int IndexW = $clog2(Depth);
  localparam int DecDelay = `EUF_DEC_DELAY;
  localparam int PdDepth = `EUF_PD_DEPTH;
  localparam int RspFreeCycles = 3;  // cycles without a release from a request to its response
  localparam logic [31:0] Default = `EUF_RT_DEFAULT;

  // REFERENCE POWER
  function automatic longint flit_power(logic [FLIT_W-1:0] data, logic fmt);
    longint sum = 0;
    for (int k = 0; k < FLIT_W / 8; k++) begin
      if (fmt) begin
        int lo = int'($signed(data[8*k+:4]));
        int hi = int'($signed(data[8*k+4+:4]));
        sum += lo * lo + hi * hi;
      end else begin
        int x = int'($signed(data[8*k+:8]));
        sum += x * x;
      end
    end
    return sum;
  endfunction

  // MODEL OF THE CELL SUMS AND ACCUMULATORS
  // A flit's power joins its VC's cell sum PD_DEPTH - 1 cycles after it was offered, so the sum
  // that a fill decision reads holds the flits offered PD_DEPTH or more cycles earlier.
  bit delay_valid[PdDepth-1];
  bit delay_vc[PdDepth-1];
  bit delay_first[PdDepth-1];
  longint delay_power[PdDepth-1];
  longint cell_sum[2];
  longint acc[16][8];
  int added_cells;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < PdDepth - 1; d++) delay_valid[d] <= 0;
      cell_sum[0] <= 0;
      cell_sum[1] <= 0;
      for (int i = 0; i < 16; i++) for (int j = 0; j < 8; j++) acc[i][j] <= 0;
      added_cells <= 0;
    end else begin
      automatic longint next_sum[2];
      automatic bit last_valid = delay_valid[PdDepth-2];
      automatic bit last_vc = delay_vc[PdDepth-2];
      next_sum = cell_sum;
      if (pd_done) begin
        if (pd_keep) begin
          acc[pd_idx][pd_blk] <= acc[pd_idx][pd_blk] + cell_sum[pd_done_vc];
          added_cells <= added_cells + 1;
        end
        next_sum[pd_done_vc] = 0;
      end
      if (last_valid) begin
        next_sum[last_vc] = (delay_first[PdDepth-2] ? 0 : next_sum[last_vc]) + delay_power[PdDepth-2];
      end
      cell_sum <= next_sum;
      if (pd_alloc) begin
        for (int j = 0; j < 8; j++) acc[pd_alloc_idx][j] <= 0;
      end

      delay_valid[0] <= pd_valid;
      delay_vc[0] <= pd_vc;
      delay_first[0] <= pd_first;
      delay_power[0] <= pd_valid ? flit_power(pd_data, pd_fmt) : 0;
      for (int d = 1; d < PdDepth - 1; d++) begin
        delay_valid[d] <= delay_valid[d-1];
        delay_vc[d] <= delay_vc[d-1];
        delay_first[d] <= delay_first[d-1];
        delay_power[d] <= delay_power[d-1];
      end
    end
  end

  function automatic longint acc_of(logic [3:0] idx, logic [2:0] blk);
    return (int'(blk) < Blocks) ? acc[idx][blk] : 0;
  endfunction

  // Every kept cell's sum is in its block's power once, and nothing else is. The unit reads the
  // power in the cycle after the release, and it must be the power that the block had when it
  // was released. A block past the round's accumulators has none. The model's values reach the
  // assertions through signals, so that they are read as sampled.
  longint model_power;
  longint released_power;
  always_comb model_power = acc_of(rel_idx, rel_blk);
  always_ff @(posedge clk) if (rel_fire) released_power <= model_power;

  a_block_power :
  assert property (@(posedge clk) disable iff (chk_off)
      rel_fire |=> (longint'(block_power) == released_power))
  else $error("%m: block power %0d, expected %0d", $sampled(block_power), $sampled(released_power));

  a_clear_apart_from_add :
  assert property (@(posedge clk) disable iff (chk_off)
      (pd_done && pd_keep && pd_alloc) |-> (pd_idx != pd_alloc_idx));

  a_add_before_release :
  assert property (@(posedge clk) disable iff (chk_off)
      (pd_done && pd_keep && rel_fire) |-> !((pd_idx == rel_idx) && (pd_blk == rel_blk)));

  a_add_in_range :
  assert property (@(posedge clk) disable iff (chk_off) (pd_done && pd_keep) |-> (int'(pd_blk) < Blocks));

  // TABLE PORT
  // The requester waits for each response. Entry accesses act on the index in force when the
  // request is made and advance it, and a write is in the table by its response.
  bit outstanding;
  bit out_write;
  bit out_entry;
  logic [31:0] out_wdata;
  int out_index;
  int free_cycles;
  int model_index;
  logic [31:0] shadow[int];

  function automatic logic [31:0] shadow_of(int index);
    return shadow.exists(index) ? shadow[index] : Default;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      free_cycles <= 0;
      model_index <= 0;
      shadow.delete();
    end else begin
      if (outstanding && !rel_fire) free_cycles <= free_cycles + 1;
      if (tbl_req_valid) begin
        outstanding <= 1;
        out_write   <= tbl_req_write;
        out_entry   <= tbl_req_entry;
        out_wdata   <= tbl_req_wdata;
        out_index   <= model_index;
        free_cycles <= 0;
      end else if (tbl_rsp_valid) begin
        outstanding <= 0;
        if (out_entry) begin
          if (out_write) shadow[out_index] = out_wdata;
          model_index <= (model_index + 1) % Depth;
        end else if (out_write) begin
          model_index <= int'(out_wdata[IndexW-1:0]);
        end
      end
    end
  end

  function automatic logic [31:0] expected_rdata(bit entry, bit write, int index, int current);
    if (write) return 32'd0;
    if (entry) return shadow_of(index);
    return 32'(current);
  endfunction

  a_one_request_at_a_time :
  assert property (@(posedge clk) disable iff (chk_off) tbl_req_valid |-> !outstanding);

  a_response_to_request :
  assert property (@(posedge clk) disable iff (chk_off) tbl_rsp_valid |-> outstanding);

  a_response_not_with_request :
  assert property (@(posedge clk) disable iff (chk_off) tbl_req_valid |-> !tbl_rsp_valid);

  a_response_bound :
  assert property (@(posedge clk) disable iff (chk_off)
      outstanding |-> (free_cycles < RspFreeCycles || tbl_rsp_valid))
  else $error("%m: no table response after %0d cycles without a release", free_cycles);

  logic [31:0] model_rdata;
  always_comb model_rdata = expected_rdata(out_entry, out_write, out_index, model_index);

  a_response_data :
  assert property (@(posedge clk) disable iff (chk_off)
      tbl_rsp_valid |-> (tbl_rsp_rdata == model_rdata))
  else
    $error(
        "%m: table response 0x%08x, expected 0x%08x", $sampled(tbl_rsp_rdata), $sampled(model_rdata)
    );

  // DECISION
  // A release reads the old or the new value of an entry whose write is outstanding.
  typedef struct packed {
    logic flag;
    logic detected;
    logic [15:0] gain;
  } decision_t;

  function automatic decision_t decide(logic [31:0] entry, longint power, int n, bit detect);
    decision_t r;
    longint thr = longint'(entry[`EUF_RT_THR_LSB+:`EUF_RT_THR_W]);
    r.detected = detect && (thr != 0) && (n != 0) && (power >= thr * n * 64);
    r.flag = r.detected || entry[`EUF_RT_FORCE_BIT];
    r.gain = entry[`EUF_RT_GAIN_LSB+:`EUF_RT_GAIN_W];
    return r;
  endfunction

  decision_t dec_old_q[$];
  decision_t dec_new_q[$];
  int dec_due_q[$];
  int pending_decisions;
  always_comb pending_decisions = dec_due_q.size();
  int cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_old_q.delete();
      dec_new_q.delete();
      dec_due_q.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (dec_valid && dec_due_q.size() > 0) begin
        dec_old_q.pop_front();
        dec_new_q.pop_front();
        dec_due_q.pop_front();
      end
      if (rel_fire) begin
        automatic int index = int'(rel_chan >> ($clog2(P) - 1)) % Depth;
        automatic int n = $countones(rel_mask);
        automatic longint power = acc_of(rel_idx, rel_blk);
        automatic logic [31:0] old_entry = shadow_of(index);
        automatic logic [31:0] new_entry = old_entry;
        if (outstanding && out_entry && out_write && out_index == index) new_entry = out_wdata;
        dec_old_q.push_back(decide(old_entry, power, n, rel_detect));
        dec_new_q.push_back(decide(new_entry, power, n, rel_detect));
        dec_due_q.push_back(cycle + DecDelay);
      end
    end
  end

  function automatic bit decision_ok(decision_t d, logic flag, logic [15:0] gain, logic detected,
                                     logic forced);
    return (flag == d.flag) && (gain == d.gain) && (detected == d.detected) &&
        (forced == (d.flag && !d.detected));
  endfunction

  decision_t head_old;
  decision_t head_new;
  bit head_due;
  always_comb begin
    head_old = (dec_due_q.size() > 0) ? dec_old_q[0] : '0;
    head_new = (dec_due_q.size() > 0) ? dec_new_q[0] : '0;
    head_due = (dec_due_q.size() > 0) && (dec_due_q[0] == cycle);
  end

  a_decision_delay :
  assert property (@(posedge clk) disable iff (chk_off) rel_fire |-> ##DecDelay dec_valid);

  a_decision_after_release :
  assert property (@(posedge clk) disable iff (chk_off) dec_valid |-> head_due);

  a_decision_value :
  assert property (@(posedge clk) disable iff (chk_off) (dec_valid && head_due) |-> (decision_ok(
      head_old, dec_flag, dec_gain, ev_detected, ev_forced
  ) || decision_ok(
      head_new, dec_flag, dec_gain, ev_detected, ev_forced
  )))
  else
    $error(
        "%m: decision flag %0d gain 0x%04x detected %0d forced %0d, expected flag %0d gain 0x%04x",
        $sampled(
            dec_flag
        ),
        $sampled(
            dec_gain
        ),
        $sampled(
            ev_detected
        ),
        $sampled(
            ev_forced
        ),
        $sampled(
            head_old.flag
        ),
        $sampled(
            head_old.gain
        )
    );

  a_events_with_decision :
  assert property (@(posedge clk) disable iff (chk_off) (ev_detected || ev_forced) |-> dec_valid);

  a_events_apart :
  assert property (@(posedge clk) disable iff (chk_off) !(ev_detected && ev_forced));

  // BUSY
  // The unit's clock may stop whenever busy is low, so work in flight keeps it high.
  a_busy_with_request :
  assert property (@(posedge clk) disable iff (chk_off) (outstanding && !tbl_rsp_valid) |-> busy);

  a_busy_with_decision :
  assert property (@(posedge clk) disable iff (chk_off) (pending_decisions > 0 && !dec_valid) |-> busy);

  a_busy_with_flit :
  assert property (@(posedge clk) disable iff (chk_off) (delay_valid[0] || delay_valid[PdDepth-2]) |-> busy);

  // WRITTEN BITS
  // A written bit is set in the cycle after its entry's write, so no entry read may meet the
  // pending mark of its own entry.
  a_written_mark_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid_reg |-> !(req_serve && req_entry_reg && !req_write_reg && index_reg == mark_index_reg));

endmodule

// The ejector's taps: a fill decision exactly PD_DEPTH cycles after every tail's write stage,
// taken in the same cycle as the fill bit and the event, and flits only of live cells.
module euf_rfi_tap_chk #(
    parameter int CELL_W = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   w1_done,
    input logic                   w1_live,
    input logic                   w1_kept,
    input logic [     CELL_W-1:0] w1_cell,
    input logic                   pd_valid,
    input logic                   pd_done,
    input logic                   pd_keep,
    input logic                   alloc,
    input logic [            3:0] alloc_idx,
    input logic                   release_fire,
    input logic [            3:0] rel_idx,
    input logic [            2:0] rel_blk,
    input logic [            3:0] pd_idx,
    input logic [            2:0] pd_blk,
    input logic [     CELL_W-1:0] judge_cell,
    input logic                   ev_cell_recv,
    input logic                   ev_late_cell,
    input logic [(1<<CELL_W)-1:0] cell_full,
    input logic                   busy
);

  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int PdDepth = `EUF_PD_DEPTH;

  a_done_after_tail :
  assert property (@(posedge clk) disable iff (chk_off) w1_done |-> ##PdDepth pd_done);

  a_done_only_after_tail :
  assert property (@(posedge clk) disable iff (chk_off) pd_done |-> ($past(
      w1_done, PdDepth
  ) && $past(
      rst_n, PdDepth
  )));

  a_done_same_cell :
  assert property (@(posedge clk) disable iff (chk_off) w1_done |-> ##PdDepth(judge_cell == $past(
      w1_cell, PdDepth
  )));

  // A cell dropped at its write stage is never kept later.
  a_keep_needs_kept_tail :
  assert property (@(posedge clk) disable iff (chk_off) pd_keep |-> (pd_done && $past(
      w1_kept, PdDepth
  )));

  a_keep_not_released :
  assert property (@(posedge clk) disable iff (chk_off)
      (pd_done && release_fire && pd_idx == rel_idx && pd_blk == rel_blk) |-> !pd_keep);

  // Blocks released since their round table entry was allocated. A cell of such a block is
  // never kept, in whatever stage of the tail pipeline its release found it.
  logic [7:0] released[16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) released[i] <= '0;
    end else begin
      if (release_fire) released[rel_idx][rel_blk] <= 1'b1;
      if (alloc) released[alloc_idx] <= '0;
    end
  end

  logic keep_released;
  always_comb keep_released = released[pd_idx][pd_blk];

  a_keep_only_unreleased :
  assert property (@(posedge clk) disable iff (chk_off) (pd_done && pd_keep) |-> !keep_released);

  a_fill_with_keep :
  assert property (@(posedge clk) disable iff (chk_off) (pd_done && pd_keep) |=> cell_full[$past(
      judge_cell
  )]);

  a_event_follows_done :
  assert property (@(posedge clk) disable iff (chk_off) $past(
      rst_n
  ) |-> ((ev_cell_recv == $past(
      pd_done && pd_keep
  )) && (ev_late_cell == $past(
      pd_done && !pd_keep
  ))));

  a_flit_of_live_cell :
  assert property (@(posedge clk) disable iff (chk_off) pd_valid |-> w1_live);

  // A reset clears the tail pipeline, so the look back starts after it. A short reset would
  // otherwise ask for busy after a tail written before it. The disable condition sees the
  // registers after the edge, so the history spans one edge more than the look back.
  logic [3:0] tail_live_reg;
  always @(posedge clk) tail_live_reg <= {tail_live_reg[2:0], rst_n === 1'b1};

  a_busy_with_tail :
  assert property (@(posedge clk) disable iff (chk_off || tail_live_reg !== 4'hF) (w1_done || $past(
      w1_done
  ) || $past(
      w1_done, 2
  ) || $past(
      w1_done, 3
  )) |-> busy);

endmodule

bind euf_rfi euf_rfi_chk #(
    .P(P),
    .FLIT_W(FLIT_W)
) u_rfi_chk (
    .clk(clk),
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
    .block_power(block_power),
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
    .busy(busy),
    .req_serve(req_serve),
    .req_entry_reg(req_entry_reg),
    .req_write_reg(req_write_reg),
    .index_reg(index_reg),
    .mark_valid_reg(mark_valid_reg),
    .mark_index_reg(mark_index_reg)
);

bind euf_ejc euf_rfi_tap_chk #(
    .CELL_W(CELL_W)
) u_rfi_tap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .w1_done(w1_done),
    .w1_live(w1_live),
    .w1_kept(w1_kept),
    .w1_cell(w1_cell_reg),
    .pd_valid(pd_valid),
    .pd_done(pd_done),
    .pd_keep(pd_keep),
    .alloc(alloc),
    .alloc_idx(start_idx),
    .release_fire(release_fire),
    .rel_idx(rel_idx),
    .rel_blk(rel_blk),
    .pd_idx(pd_idx),
    .pd_blk(pd_blk),
    .judge_cell(judge_cell),
    .ev_cell_recv(ev_cell_recv),
    .ev_late_cell(ev_late_cell),
    .cell_full(cell_full_reg),
    .busy(busy)
);
