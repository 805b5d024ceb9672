// Bound checker for the injector's local link, staging reads and schedule tables.
`include "euf_defs.vh"

module euf_inj_chk #(
    parameter P = 16,
    parameter TILE = 0,
    parameter FLIT_W = 256
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                    `EUF_PHASE_W-1:0] phase,
    input logic                                        rnd_run,
    input logic [                    `EUF_KSLOT_W-1:0] rnd_slot,
    input logic                                        rnd_start,
    input logic [           `EUF_LF_CTRL_W+FLIT_W-1:0] loc_flit,
    input logic [                       `EUF_LA_W-1:0] loc_la,
    input logic [                       `EUF_CR_W-1:0] loc_credit,
    input logic                                        stg_rd_req,
    input logic [                 `EUF_CELL_IDX_W-1:0] stg_rd_cell,
    input logic                                        stg_rsp_valid,
    input logic                                        stg_rsp_last,
    input logic                                        cfg_activate,
    input logic [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_pending,
    input logic [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_active,
    input logic [                                 1:0] alloc_ptr,
    input logic [                                 1:0] rsp_ptr,
    input logic [                                 1:0] launch_ptr,
    input logic [                                 1:0] cell_entry,
    input logic [                                 1:0] stage_entry
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int MESH_X = (P >= 16) ? 4 : 2;
  localparam int TILE_X = TILE % MESH_X;
  localparam int TILE_Y = TILE / MESH_X;
  localparam int D = `EUF_LF_DATA;
  localparam logic [1:0] ENTRY_LAST = 2'd2;  // the cell queue holds three entries

  // LINK FIELDS
  wire f_valid = loc_flit[`EUF_LF_VALID];
  wire f_vn = loc_flit[`EUF_LF_VN];
  wire f_vc = loc_flit[`EUF_LF_VC];
  wire f_head = loc_flit[`EUF_LF_HEAD];
  wire f_tail = loc_flit[`EUF_LF_TAIL];
  wire [1:0] f_dx = loc_flit[D+`EUF_HF_DX_LSB+:2];
  wire [1:0] f_dy = loc_flit[D+`EUF_HF_DY_LSB+:2];
  wire la_valid = loc_la[`EUF_LA_VALID];
  wire [2:0] la_port = loc_la[`EUF_LA_PORT_LSB+:3];

  function automatic logic [2:0] xy_port(input int dx, input int dy);
    if (dx > TILE_X) return `EUF_PORT_E;
    if (dx < TILE_X) return `EUF_PORT_WEST;
    if (dy > TILE_Y) return `EUF_PORT_S;
    if (dy < TILE_Y) return `EUF_PORT_N;
    return `EUF_PORT_L;
  endfunction

  function automatic logic is_perm(input logic [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] tbl);
    logic [15:0] seen;
    seen = '0;
    for (int k = 0; k < 16; k++) seen[tbl[k*4+:4]] = 1'b1;
    return &seen;
  endfunction

  // CELL TRACKING
  int cell_pos;  // next payload flit of the cell on the link, 0 outside a cell
  logic cell_vc;
  logic [2:0] cell_port;
  logic [2:0] la_port_q;
  logic [1:0] cell_kind;
  logic [1:0] la_kind_q;
  wire [1:0] la_kind = loc_la[`EUF_LA_KIND_LSB+:2];
  wire [1:0] f_kind = loc_flit[D+`EUF_HF_KIND_LSB+:2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_pos <= 0;
      cell_vc  <= 1'b0;
    end else if (f_valid && !f_vn && f_head) begin
      cell_pos  <= 1;
      cell_vc   <= f_vc;
      cell_port <= la_port_q;
      cell_kind <= f_kind;
    end else if (cell_pos != 0) begin
      cell_pos <= (cell_pos == `EUF_CELL_FLITS) ? 0 : cell_pos + 1;
    end
  end

  always_ff @(posedge clk) la_port_q <= la_port;
  always_ff @(posedge clk) la_kind_q <= la_kind;

  // CREDIT MODEL
  int cnt[`EUF_CR_W];
  int cnt_next[`EUF_CR_W];
  wire [3:0] take = f_valid ? (4'b0001 << {f_vn, f_vc}) : 4'b0000;

  always_comb begin
    for (int b = 0; b < `EUF_CR_W; b++) begin
      cnt_next[b] = cnt[b] - int'(take[b]) + int'(loc_credit[b]);
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < `EUF_CR_W; b++) begin
      if (!rst_n) cnt[b] <= (b < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
      else cnt[b] <= cnt_next[b];
    end
  end

  // SLOT AND READ TRACKING
  // slot_reads counts the reads made earlier in the current slot, req_gap the cycles since the
  // last read, and round_reads the reads of the round, which must follow the round's table.
  int slot_reads;
  int req_gap;
  int round_reads;
  int reads_open;
  logic bad_activation;
  logic [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] round_tbl;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_reads <= 0;
      req_gap <= `EUF_SLOT_CYCLES;
      round_reads <= 0;
      reads_open <= 0;
      bad_activation <= 1'b0;
    end else begin
      if (phase == `EUF_PHASE_W'(`EUF_SLOT_CYCLES - 1)) slot_reads <= 0;
      else if (stg_rd_req) slot_reads <= slot_reads + 1;
      if (stg_rd_req) req_gap <= 1;
      else if (req_gap < `EUF_SLOT_CYCLES) req_gap <= req_gap + 1;
      if (rnd_start) begin
        round_reads <= 0;
        round_tbl   <= cfg_activate ? sched_pending : sched_active;
      end else if (stg_rd_req) begin
        round_reads <= round_reads + 1;
      end
      reads_open <= reads_open + int'(stg_rd_req) - int'(stg_rsp_valid && stg_rsp_last);
      if (cfg_activate && !is_perm(sched_pending)) bad_activation <= 1'b1;
    end
  end

  // CELL SHAPE
  a_body_follows_head :
  assert property (@(posedge clk) disable iff (chk_off)
      (cell_pos != 0) |-> (f_valid && !f_vn && !f_head && f_vc == cell_vc &&
                           f_tail == (cell_pos == `EUF_CELL_FLITS)));

  a_no_stray_body :
  assert property (@(posedge clk) disable iff (chk_off)
      (cell_pos == 0 && f_valid && !f_vn) |-> (f_head && !f_tail));

  a_vn1_single_flit :
  assert property (@(posedge clk) disable iff (chk_off) (f_valid && f_vn) |-> (f_head && f_tail));

  // CREDITS
  a_head_into_empty_vc :
  assert property (@(posedge clk) disable iff (chk_off)
      (f_valid && !f_vn && f_head) |-> cnt[{1'b0, f_vc}] == `EUF_VN0_DEPTH);

  a_credit_range :
  assert property (@(posedge clk) disable iff (chk_off)
      (cnt_next[0] >= 0 && cnt_next[0] <= `EUF_VN0_DEPTH &&
       cnt_next[1] >= 0 && cnt_next[1] <= `EUF_VN0_DEPTH &&
       cnt_next[2] >= 0 && cnt_next[2] <= `EUF_VN1_DEPTH &&
       cnt_next[3] >= 0 && cnt_next[3] <= `EUF_VN1_DEPTH));

  // LOOKAHEAD
  a_la_then_flit :
  assert property (@(posedge clk) disable iff (chk_off) la_valid |=> (f_valid && f_vn == $past(
      loc_la[`EUF_LA_VN]
  ) && f_vc == $past(
      loc_la[`EUF_LA_VC]
  ) && f_head == $past(
      loc_la[`EUF_LA_HEAD]
  )));

  a_flit_had_la :
  assert property (@(posedge clk) disable iff (chk_off) f_valid |-> $past(rst_n) && $past(la_valid));

  a_la_port_head :
  assert property (@(posedge clk) disable iff (chk_off) (f_valid && f_head) |-> la_port_q == xy_port(
      int'(f_dx), int'(f_dy)
  ));

  a_la_port_body :
  assert property (@(posedge clk) disable iff (chk_off)
      (f_valid && !f_head) |-> la_port_q == cell_port);

  // CELL KIND
  // The injector marks a cell normal or normal with a copy, never beamformer only, and every
  // lookahead of the cell carries the kind of its head. VN1 lookaheads carry none.
  a_head_kind :
  assert property (@(posedge clk) disable iff (chk_off)
      (f_valid && !f_vn && f_head) |-> (f_kind == `EUF_KIND_NORMAL || f_kind == `EUF_KIND_COPY)
      && la_kind_q == f_kind);

  a_la_kind_body :
  assert property (@(posedge clk) disable iff (chk_off)
      (f_valid && !f_vn && !f_head) |-> la_kind_q == cell_kind);

  a_la_kind_vn1 :
  assert property (@(posedge clk) disable iff (chk_off)
      (la_valid && loc_la[`EUF_LA_VN]) |-> la_kind == `EUF_KIND_NORMAL);

  a_la_kind_idle :
  assert property (@(posedge clk) disable iff (chk_off) !la_valid |-> la_kind == 2'd0);

  c_copy_head :
  cover property (@(posedge clk) disable iff (chk_off)
      f_valid && !f_vn && f_head && f_kind == `EUF_KIND_COPY);

  // STAGING READS
  // The staging serves a read in two RAM cycles and drains its write buffer in between, so
  // reads keep four cycles apart and a slot carries at most two.
  a_two_reads_per_slot :
  assert property (@(posedge clk) disable iff (chk_off) stg_rd_req |-> slot_reads < 2);

  a_read_gap :
  assert property (@(posedge clk) disable iff (chk_off) stg_rd_req |-> req_gap >= 4);

  // Reads go in slot order, and the read of slot k comes no earlier than slot k - 1.
  a_read_in_slot_order :
  assert property (@(posedge clk) disable iff (chk_off)
      (stg_rd_req && !rnd_start) |-> (round_reads < `EUF_ROUND_SLOTS &&
                                       stg_rd_cell == round_tbl[round_reads*4+:4]));

  a_read_not_early :
  assert property (@(posedge clk) disable iff (chk_off)
      (stg_rd_req && !rnd_start && round_reads >= 2) |->
      (!rnd_run || int'(rnd_slot) + 1 >= round_reads));

  a_response_expected :
  assert property (@(posedge clk) disable iff (chk_off) stg_rsp_valid |-> reads_open > 0);

  // CELL QUEUE INDICES
  // Every pointer into the three-entry queue stays in range, so no read takes the repeated
  // entry of the read views.
  a_queue_index_range :
  assert property (@(posedge clk) disable iff (chk_off)
      (alloc_ptr <= ENTRY_LAST) && (rsp_ptr <= ENTRY_LAST) && (launch_ptr <= ENTRY_LAST) &&
      (cell_entry <= ENTRY_LAST) && (stage_entry <= ENTRY_LAST));

  // SCHEDULE TABLES
  a_active_is_permutation :
  assert property (@(posedge clk) disable iff (chk_off) !bad_activation |-> is_perm(sched_active));

endmodule

bind euf_inj euf_inj_chk #(
    .P(P),
    .TILE(TILE),
    .FLIT_W(FLIT_W)
) u_inj_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .rnd_run(rnd_run),
    .rnd_slot(rnd_slot),
    .rnd_start(rnd_start),
    .loc_flit(loc_flit),
    .loc_la(loc_la),
    .loc_credit(loc_credit),
    .stg_rd_req(stg_rd_req),
    .stg_rd_cell(stg_rd_cell),
    .stg_rsp_valid(stg_rsp_valid),
    .stg_rsp_last(stg_rsp_last),
    .cfg_activate(cfg_activate),
    .sched_pending(sched_pending),
    .sched_active(sched_active),
    .alloc_ptr(alloc_ptr_reg),
    .rsp_ptr(rsp_ptr_reg),
    .launch_ptr(launch_ptr_reg),
    .cell_entry(cell_entry_reg),
    .stage_entry(stage_entry_reg)
);
