// Bound checker for the ejector: credits, ring room, release order and cell integrity.
`include "euf_defs.vh"

module euf_ejc_chk #(
    parameter int P = 16,
    parameter int CELL_W = 6,
    parameter int BF_MODE = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_vc,
    input logic                  in_head,
    input logic                  in_tail,
    input logic [           1:0] ej_credit,
    input logic [      CELL_W:0] used_reg,
    input logic [    CELL_W-1:0] ring_head_reg,
    input logic                  rnd_start,
    input logic [`EUF_RND_W-1:0] rnd_num,
    input logic [      CELL_W:0] start_need,
    input logic                  alloc,
    input logic                  rel_valid,
    input logic                  rel_ready,
    input logic                  release_fire,
    input logic                  block_expired,
    input logic                  order_valid,
    input logic [           3:0] order_idx,
    input logic                  hd_valid,
    input logic                  hd_ready,
    input logic [           3:0] hd_idx,
    input logic [`EUF_RND_W-1:0] rel_rnd,
    input logic [           2:0] rel_blk,
    input logic [    CELL_W-1:0] rel_base,
    input logic [           1:0] rel_src_code,
    input logic                  w1_live,
    input logic                  w1_kept,
    input logic [    CELL_W-1:0] w1_cell,
    input logic [           1:0] w1_bank,
    input logic                  w1_vc,
    input logic                  busy,
    input logic                  busy_ntf,
    input logic [`EUF_KIND_W-1:0] in_kind,
    input logic [`EUF_RND_W-1:0] in_rnd,
    input logic                  bf_sel,
    input logic                  bf_slot,
    input logic                  bf_drop,
    input logic [           1:0] rnd_src_code,
    input logic                  free_valid,
    input logic [           4:0] free_cells,
    input logic [           3:0] rel_idx
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int RingCells = 1 << CELL_W;
  localparam int Log2P = $clog2(P);

  function automatic int src_count(logic [1:0] code);
    return P >> ((code > 2) ? 2 : code);
  endfunction

  // CREDITS
  // The router side of the ejection link sees a credit for every flit, one cycle later.
  int outstanding[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding[0] <= 0;
      outstanding[1] <= 0;
    end else begin
      for (int v = 0; v < 2; v++) begin
        outstanding[v] <= outstanding[v] + ((in_valid && int'(in_vc) == v) ? 1 : 0) -
            (ej_credit[v] ? 1 : 0);
      end
    end
  end

  for (genvar v = 0; v < 2; v++) begin : g_vc
    a_credit_follows_flit :
    assert property (@(posedge clk) disable iff (chk_off) $past(
        rst_n
    ) |-> (ej_credit[v] == $past(
        in_valid && in_vc == v
    )));

    a_no_credit_beyond_depth :
    assert property (@(posedge clk) disable iff (chk_off) ej_credit[v] |-> (outstanding[v] > 0));

    a_flit_within_depth :
    assert property (@(posedge clk) disable iff (chk_off)
        (in_valid && in_vc == v) |-> (outstanding[v] < `EUF_VN0_DEPTH));
  end

  // CELL SHAPE PER VC
  // Every cell is a head and four payload flits on one VC, the tail last.
  bit vc_open [2];
  int vc_count[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vc_open[0]  <= 0;
      vc_open[1]  <= 0;
      vc_count[0] <= 0;
      vc_count[1] <= 0;
    end else if (in_valid) begin
      if (in_head) begin
        vc_open[in_vc]  <= 1;
        vc_count[in_vc] <= 0;
      end else begin
        vc_count[in_vc] <= vc_count[in_vc] + 1;
        if (in_tail) vc_open[in_vc] <= 0;
      end
    end
  end

  a_head_on_closed_vc :
  assert property (@(posedge clk) disable iff (chk_off) (in_valid && in_head) |-> !vc_open[in_vc]);

  a_payload_on_open_vc :
  assert property (@(posedge clk) disable iff (chk_off) (in_valid && !in_head) |-> vc_open[in_vc]);

  a_tail_is_fourth_payload :
  assert property (@(posedge clk) disable iff (chk_off)
      (in_valid && !in_head) |-> (in_tail == (vc_count[in_vc] == `EUF_CELL_FLITS - 1)));

  // RING ROOM
  a_ring_bound :
  assert property (@(posedge clk) disable iff (chk_off) int'(used_reg) <= RingCells);

  // A round that starts while BUSY was clear must fit. The beamformer ejector drops instead.
  a_round_fits :
  assert property (@(posedge clk) disable iff (chk_off)
      (BF_MODE == 0 && rnd_start && start_need != 0) |-> alloc);

  // RELEASE
  a_release_holds :
  assert property (@(posedge clk) disable iff (chk_off) (rel_valid && !rel_ready) |=> rel_valid);

  a_expired_offered :
  assert property (@(posedge clk) disable iff (chk_off) (hd_ready && block_expired) |-> rel_valid);

  // HEAD BLOCK REGISTERS
  // The loaded head always describes the oldest round, and it loads within two cycles.
  a_head_is_oldest :
  assert property (@(posedge clk) disable iff (chk_off)
      hd_valid |-> (order_valid && hd_idx == order_idx));

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (chk_off) hd_ready |-> hd_valid);

  a_head_loads :
  assert property (@(posedge clk) disable iff (chk_off) (order_valid && !hd_valid) |=> hd_valid);

  a_head_ready_follows :
  assert property (@(posedge clk) disable iff (chk_off)
      (hd_valid && !hd_ready && !release_fire) |=> hd_ready);

  a_release_from_ready :
  assert property (@(posedge clk) disable iff (chk_off) rel_valid |-> hd_ready);

  // Blocks leave in the order their rounds were allocated here, and in block order within a
  // round. The allocations are queued, because a tile that is no egress for 128 rounds or more
  // sees round numbers step by any amount.
  localparam int AllocDepth = 32;

  bit                    seen_release;
  logic [`EUF_RND_W-1:0] last_rnd;
  logic [           2:0] last_blk;
  logic [`EUF_RND_W-1:0] alloc_rnd    [AllocDepth];
  int                    alloc_rd;
  int                    alloc_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_release <= 0;
      alloc_rd <= 0;
      alloc_count <= 0;
    end else begin
      automatic bit pop = release_fire && (rel_blk == 0) && (alloc_count > 0);
      if (release_fire) begin
        seen_release <= 1;
        last_rnd <= rel_rnd;
        last_blk <= rel_blk;
      end
      if (alloc) alloc_rnd[(alloc_rd+alloc_count)%AllocDepth] <= rnd_num;
      if (pop) alloc_rd <= (alloc_rd + 1) % AllocDepth;
      alloc_count <= alloc_count + (alloc ? 1 : 0) - (pop ? 1 : 0);
    end
  end

  // Every value is passed in, so the assertion reads them all as sampled.
  function automatic bit in_order(logic [`EUF_RND_W-1:0] rnd, logic [2:0] blk, bit seen,
                                  logic [`EUF_RND_W-1:0] prev_rnd, logic [2:0] prev_blk, int queued,
                                  logic [`EUF_RND_W-1:0] oldest);
    if (blk != 0) return seen && (rnd == prev_rnd) && (blk == prev_blk + 3'd1);
    return (queued > 0) && (rnd == oldest);
  endfunction

  wire [`EUF_RND_W-1:0] alloc_oldest = alloc_rnd[alloc_rd];

  a_alloc_queue_bound :
  assert property (@(posedge clk) disable iff (chk_off) alloc_count < AllocDepth);

  a_release_order :
  assert property (@(posedge clk) disable iff (chk_off) release_fire |-> in_order(
      rel_rnd, rel_blk, seen_release, last_rnd, last_blk, alloc_count, alloc_oldest
  ));

  // NO WRITE AFTER RELEASE
  // A cell is writable from its round's allocation to its block's release. The payload stage
  // writes at once, or one cycle later from the hold register if its cell was kept.
  logic [RingCells-1:0] writable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writable <= '0;
    end else begin
      automatic logic [RingCells-1:0] next;
      next = writable;
      if (release_fire) begin
        for (int i = 0; i < src_count(rel_src_code); i++) begin
          next[(int'(rel_base)+i)%RingCells] = 1'b0;
        end
      end
      if (alloc) begin
        for (int i = 0; i < int'(start_need); i++) begin
          next[(int'(ring_head_reg)+i)%RingCells] = 1'b1;
        end
      end
      writable <= next;
    end
  end

  a_write_only_open_cells :
  assert property (@(posedge clk) disable iff (chk_off)
      w1_live |-> (writable[w1_cell] || release_fire));

  a_held_write_only_open_cells :
  assert property (@(posedge clk) disable iff (chk_off) ($past(
      rst_n
  ) && $past(
      w1_kept
  )) |-> (writable[$past(
      w1_cell
  )] || release_fire));

  // BANK WRITE ORDER
  // Three bank writes in a row never share a bank. The unit proof of the sequencer's bound
  // assumes this of the ejector.
  a_bank_write_spread :
  assert property (@(posedge clk) disable iff (chk_off)
      (w1_live && $past(w1_live) && $past(w1_live, 2)) |->
      !((w1_bank == $past(w1_bank)) && (w1_bank == $past(w1_bank, 2))));

  // CLOCK ENABLE COVERS A CELL IN PROGRESS
  // The ejector's clock may be gated whenever busy is low, so a cell whose head has arrived and
  // whose tail has not must keep busy high, even when it will be dropped.
  logic [1:0] cell_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_open <= 2'b00;
    end else if (in_valid) begin
      if (in_head && !in_tail) cell_open[in_vc] <= 1'b1;
      else if (in_tail) cell_open[in_vc] <= 1'b0;
    end
  end

  a_busy_with_open_cell :
  assert property (@(posedge clk) disable iff (chk_off) (|cell_open) |-> busy)
  else $error("%m: a cell is in progress while busy is low");

  // WRITES STAY IN THEIR ROUND
  // Every ring cell is owned by the round that allocated it, numbered in full. A cell carries
  // only the low 8 bits of its round, which stand for the newest round with those bits, so this
  // holds while each cell arrives within 256 rounds of its round's start. The unit's clock is
  // gated while it holds nothing, so the checker can miss round starts. The full number follows
  // the low bits across such a gap, which is exact for gaps below 256 rounds, and the ring is
  // empty across a longer one.
  int round_count;
  int cell_owner[RingCells];
  int vc_round[2];

  function automatic int full_round(int count, logic [`EUF_RND_W-1:0] low);
    return count - int'(8'(8'(count) - low));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_count <= -1;
      vc_round[0] <= -1;
      vc_round[1] <= -1;
    end else begin
      automatic int count_now = round_count;
      if (rnd_start) begin
        automatic int step = int'(8'(rnd_num - 8'(round_count)));
        count_now = (round_count < 0) ? int'(rnd_num) : round_count + ((step == 0) ? 256 : step);
        round_count <= count_now;
      end
      if (alloc) begin
        for (int i = 0; i < int'(start_need); i++) begin
          cell_owner[(int'(ring_head_reg)+i)%RingCells] <= count_now;
        end
      end
      if (in_valid && in_head) vc_round[in_vc] <= full_round(count_now, in_rnd);
    end
  end

  a_write_own_round :
  assert property (@(posedge clk) disable iff (chk_off)
      w1_live |-> (cell_owner[w1_cell] == vc_round[w1_vc]));

  // BEAMFORMER MODE
  // At each round start with a selected channel the ejector takes a slot or drops the round,
  // never both. A slot needs S free ring cells and a free entry. Frees and releases up to the
  // cycle before the start count, and those of the start cycle itself may count or not.
  if (BF_MODE != 0) begin : g_bf
    int bf_used;
    bit bf_held[16];

    int bf_need;
    int free_now;
    wire [3:0] start_idx = rnd_num[3:0];

    always_comb begin
      bf_need  = src_count(rnd_src_code);
      free_now = free_valid ? int'(free_cells) : 0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bf_used <= 0;
        for (int i = 0; i < 16; i++) bf_held[i] <= 0;
      end else begin
        bf_used <= bf_used + (bf_slot ? bf_need : 0) - free_now;
        if (release_fire) bf_held[rel_idx] <= 0;
        if (bf_slot) bf_held[start_idx] <= 1;
      end
    end

    wire slot_strict = (RingCells - bf_used >= bf_need) && !bf_held[start_idx];
    wire slot_loose = (RingCells - bf_used + free_now >= bf_need)
        && (!bf_held[start_idx] || (release_fire && rel_idx == start_idx));

    a_bf_slot_or_drop :
    assert property (@(posedge clk) disable iff (chk_off)
        (bf_slot || bf_drop) == (rnd_start && bf_sel));

    a_bf_not_both :
    assert property (@(posedge clk) disable iff (chk_off) !(bf_slot && bf_drop));

    a_bf_slot_is_alloc :
    assert property (@(posedge clk) disable iff (chk_off) bf_slot == alloc);

    a_bf_slot_needs_room :
    assert property (@(posedge clk) disable iff (chk_off) bf_slot |-> slot_loose);

    a_bf_slot_when_room :
    assert property (@(posedge clk) disable iff (chk_off)
        (rnd_start && bf_sel && slot_strict) |-> bf_slot);

    a_bf_no_busy :
    assert property (@(posedge clk) disable iff (chk_off) !busy_ntf);

    a_bf_copies_only :
    assert property (@(posedge clk) disable iff (chk_off)
        (in_valid && in_head) |-> (in_kind == `EUF_KIND_BF));
  end else begin : g_xe
    a_xe_no_bf_pulses :
    assert property (@(posedge clk) disable iff (chk_off) !bf_slot && !bf_drop);
  end

endmodule

bind euf_ejc euf_ejc_chk #(
    .P(P),
    .CELL_W(CELL_W),
    .BF_MODE(BF_MODE)
) u_ejc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_vc(in_vc),
    .in_head(in_head),
    .in_tail(in_tail),
    .ej_credit(ej_credit),
    .used_reg(used_reg),
    .ring_head_reg(ring_head_reg),
    .rnd_start(rnd_start),
    .rnd_num(rnd_num),
    .start_need(start_need),
    .alloc(alloc),
    .rel_valid(rel_valid),
    .rel_ready(rel_ready),
    .release_fire(release_fire),
    .block_expired(block_expired),
    .order_valid(order_valid),
    .order_idx(order_idx),
    .hd_valid(hd_valid_reg),
    .hd_ready(hd_ready_reg),
    .hd_idx(hd_idx_reg),
    .rel_rnd(tbl_rnd_reg[order_idx]),
    .rel_blk(rel_blk_reg),
    .rel_base(rel_base),
    .rel_src_code(rel_src_code),
    .w1_live(w1_live),
    .w1_kept(w1_kept),
    .w1_cell(w1_cell_reg),
    .w1_bank(w1_bank_reg),
    .w1_vc(w1_vc_reg),
    .busy(busy),
    .busy_ntf(busy_ntf),
    .in_kind(in_data[`EUF_HF_KIND_LSB+:`EUF_KIND_W]),
    .in_rnd(head_rnd),
    .bf_sel(bf_sel),
    .bf_slot(bf_slot),
    .bf_drop(bf_drop),
    .rnd_src_code(rnd_cfg[`EUF_CFG_SRC_LSB+:2]),
    .free_valid(free_valid),
    .free_cells(free_cells),
    .rel_idx(hd_idx_reg)
);
