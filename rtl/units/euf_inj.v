// TDM injector that reads scheduled cells from staging and packetizes them into the router.
`include "euf_defs.vh"

module euf_inj #(
    parameter P = 16,
    parameter TILE = 0,
    parameter FLIT_W = 256
) (
    input wire clk,
    input wire rst_n,

    // ROUND TIMING
    // verilator lint_off UNUSEDSIGNAL
    // Kept for the unit port list: reads and launches follow the slot count, which moves at
    // phase 0.
    input  wire [   `EUF_PHASE_W-1:0] phase,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       rnd_run,
    input  wire [   `EUF_KSLOT_W-1:0] rnd_slot,
    input  wire                       rnd_start,
    // verilator lint_off UNUSEDSIGNAL
    // Kept for the unit port list: the read sequencer ends on its own slot count.
    input  wire                       rnd_end,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [     `EUF_RND_W-1:0] rnd_num,
    input  wire [      `EUF_TS_W-1:0] rnd_ts,
    input  wire [   `EUF_GROUP_W-1:0] rnd_group,
    input  wire                       bf_sel,
    input  wire [`EUF_CELL_IDX_W-1:0] bf_j,
    // verilator lint_off UNUSEDSIGNAL
    // Only the format, source and egress fields of the round configuration are used here,
    // and the active configuration is not needed because rounds carry their own.
    input  wire [     `EUF_CFG_W-1:0] rnd_cfg,
    input  wire [     `EUF_CFG_W-1:0] act_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       cfg_activate,
    input  wire                       commit_win,
    output wire                       done,
    output wire                       tbl_bad,

    // STAGING READ
    output wire                       stg_rd_req,
    output wire [   `EUF_GROUP_W-1:0] stg_rd_group,
    output wire [      `EUF_TS_W-1:0] stg_rd_ts,
    output wire [`EUF_CELL_IDX_W-1:0] stg_rd_cell,
    input  wire                       stg_rsp_valid,
    input  wire                       stg_rsp_hit,
    input  wire                       stg_rsp_last,
    // verilator lint_off UNUSEDSIGNAL
    // A build with flits narrower than 256 bits carries only the low bits of each half word.
    input  wire [`EUF_STG_WORD_W-1:0] stg_rsp_data,
    // verilator lint_on UNUSEDSIGNAL

    // ROUTER LOCAL INPUT
    output wire [`EUF_LF_CTRL_W+FLIT_W-1:0] loc_flit,
    output wire [            `EUF_LA_W-1:0] loc_la,
    input  wire [            `EUF_CR_W-1:0] loc_credit,

    // VN1 SOURCES
    input  wire                 v1_req_valid,
    input  wire [`EUF_V1_W-1:0] v1_req_data,
    output wire                 v1_req_ready,
    input  wire                 v1_rsp_valid,
    input  wire [`EUF_V1_W-1:0] v1_rsp_data,
    output wire                 v1_rsp_ready,

    // SCHEDULE TABLES
    input  wire                                        sched_wr_en,
    input  wire [                 `EUF_CELL_IDX_W-1:0] sched_wr_idx,
    input  wire [                 `EUF_CELL_IDX_W-1:0] sched_wr_val,
    output wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_shadow,
    output wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_active,

    // EVENTS AND OBSERVATION
    output wire        ev_cell_sent,
    output wire        busy,
    output wire        obs_head,
    output wire [15:0] obs_tag
);

  localparam HALF_W = `EUF_STG_WORD_W / 2;
  localparam PAY_W = (FLIT_W < HALF_W) ? FLIT_W : HALF_W;
  localparam XY_W = `EUF_XY_W;
  localparam J_W = `EUF_CELL_IDX_W;
  localparam KIND_W = `EUF_KIND_W;
  localparam [KIND_W-1:0] KIND_NORMAL = `EUF_KIND_NORMAL;
  localparam [KIND_W-1:0] KIND_COPY = `EUF_KIND_COPY;
  localparam TBL_W = `EUF_ROUND_SLOTS * J_W;
  localparam MESH_X = (P >= 16) ? 4 : 2;
  localparam MESH_SHIFT = (P >= 16) ? 2 : 1;
  localparam integer TILE_X_I = TILE % MESH_X;
  localparam integer TILE_Y_I = TILE / MESH_X;
  localparam integer MASK_FULL_I = P - 1;
  localparam integer MASK_HALF_I = P / 2 - 1;
  localparam integer LAST_SLOT_I = `EUF_ROUND_SLOTS - 1;
  localparam [XY_W-1:0] TILE_X = TILE_X_I[XY_W-1:0];
  localparam [XY_W-1:0] TILE_Y = TILE_Y_I[XY_W-1:0];
  localparam [J_W-1:0] MASK_FULL = MASK_FULL_I[J_W-1:0];
  localparam [J_W-1:0] MASK_HALF = MASK_HALF_I[J_W-1:0];
  localparam [`EUF_TILE_W-1:0] TILE_ID = TILE[`EUF_TILE_W-1:0];
  localparam [J_W-1:0] LAST_SLOT = LAST_SLOT_I[J_W-1:0];
  localparam [2:0] LAST_FLIT = `EUF_CELL_FLITS;
  localparam CR_VN0_VC0 = 0;
  localparam CR_VN0_VC1 = 1;
  localparam CR_VN1_VC0 = 2;
  localparam CR_VN1_VC1 = 3;
  localparam ENTRIES = 3;
  localparam E_W = 2;
  localparam [E_W-1:0] ENTRY_LAST = ENTRIES - 1;
  localparam [1:0] READ_GAP = 2'd3;  // idle cycles between two staging reads

  // XY ROUTE AT THE LOCAL ROUTER
  // Coordinates beyond this tile are looked up in constant masks, because a plain compare
  // against an edge tile's coordinate is constant and trips lint.
  localparam [(1<<XY_W)-1:0] EAST_SET = {{((1 << XY_W) - 1) {1'b1}}, 1'b0} << TILE_X_I;
  localparam [(1<<XY_W)-1:0] SOUTH_SET = {{((1 << XY_W) - 1) {1'b1}}, 1'b0} << TILE_Y_I;

  function automatic [`EUF_PORT_W-1:0] route;
    input [XY_W-1:0] dest_x;
    input [XY_W-1:0] dest_y;
    begin
      if (EAST_SET[dest_x]) begin
        route = `EUF_PORT_E;
      end else if (dest_x != TILE_X) begin
        route = `EUF_PORT_WEST;
      end else if (SOUTH_SET[dest_y]) begin
        route = `EUF_PORT_S;
      end else if (dest_y != TILE_Y) begin
        route = `EUF_PORT_N;
      end else begin
        route = `EUF_PORT_L;
      end
    end
  endfunction

  // SCHEDULE TABLES
  wire [TBL_W-1:0] sched_pending;

  euf_inj_sched #(
      .P   (P),
      .TILE(TILE)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .sched_wr_en  (sched_wr_en),
      .sched_wr_idx (sched_wr_idx),
      .sched_wr_val (sched_wr_val),
      .commit_win   (commit_win),
      .cfg_activate (cfg_activate),
      .sched_shadow (sched_shadow),
      .sched_pending(sched_pending),
      .sched_active (sched_active),
      .tbl_bad      (tbl_bad)
  );

  // ROUND CONFIGURATION
  wire [1:0] rnd_src_code = rnd_cfg[`EUF_CFG_SRC_LSB+:2];
  wire src_active = (TILE < (P >> rnd_src_code));
  wire read_first = rnd_start & src_active;
  wire run_source = rnd_run & src_active;

  function automatic [E_W-1:0] entry_next;
    input [E_W-1:0] entry;
    begin
      entry_next = (entry == ENTRY_LAST) ? {E_W{1'b0}} : entry + 1'b1;
    end
  endfunction

  // READ SEQUENCER STATE
  reg read_active_reg;
  reg [J_W-1:0] read_slot_reg;  // slot of the next read
  reg [1:0] read_gap_reg;
  reg epoch_reg;  // flips with every round this tile sends in
  reg [`EUF_RND_W-1:0] round_num_reg;
  reg [`EUF_TS_W-1:0] round_ts_reg;
  reg [`EUF_GROUP_W-1:0] round_group_reg;
  reg round_fmt_reg;
  reg [1:0] round_src_reg;
  reg round_egr_reg;
  reg round_bf_sel_reg;
  reg [J_W-1:0] round_bf_j_reg;

  // READ REQUEST REGISTERS
  reg stg_rd_req_reg;
  reg [`EUF_GROUP_W-1:0] stg_rd_group_reg;
  reg [`EUF_TS_W-1:0] stg_rd_ts_reg;
  reg [J_W-1:0] stg_rd_cell_reg;

  // CELL QUEUE
  // Entries are taken in read order and launched in the same order. An entry is busy from
  // its read until its tail is staged or its miss is skipped.
  reg [ENTRIES-1:0] entry_busy_reg;
  reg [ENTRIES-1:0] entry_ready_reg;  // first word or the miss beat returned
  reg [ENTRIES-1:0] entry_miss_reg;
  reg [ENTRIES-1:0] entry_sent_reg;  // head launched
  reg [ENTRIES-1:0] entry_epoch_reg;
  reg [E_W-1:0] alloc_ptr_reg;
  reg [E_W-1:0] rsp_ptr_reg;
  reg [E_W-1:0] launch_ptr_reg;
  reg [J_W-1:0] entry_slot_reg[0:ENTRIES-1];
  reg [`EUF_RND_W-1:0] entry_num_reg[0:ENTRIES-1];
  // verilator lint_off UNUSEDSIGNAL
  // The timestamp is dropped from heads narrower than 128 bits.
  reg [`EUF_TS_W-1:0] entry_ts_reg[0:ENTRIES-1];
  // verilator lint_on UNUSEDSIGNAL
  reg [`EUF_GROUP_W-1:0] entry_group_reg[0:ENTRIES-1];
  reg [J_W-1:0] entry_j_reg[0:ENTRIES-1];
  reg entry_fmt_reg[0:ENTRIES-1];
  reg [1:0] entry_src_reg[0:ENTRIES-1];
  reg entry_egr_reg[0:ENTRIES-1];
  reg [XY_W-1:0] entry_dx_reg[0:ENTRIES-1];
  reg [XY_W-1:0] entry_dy_reg[0:ENTRIES-1];
  reg [`EUF_PORT_W-1:0] entry_port_reg[0:ENTRIES-1];
  reg [KIND_W-1:0] entry_kind_reg[0:ENTRIES-1];
  reg [PAY_W-1:0] entry_pay_reg[0:4*ENTRIES-1];  // entry * 4 + flit

  // QUEUE READ VIEWS
  // A two-bit pointer can hold 3, which no run from reset reaches. Every table is read through a
  // four-entry view whose last entry repeats entry 2, so no read selects a missing entry.
  wire [3:0] busy_view = {entry_busy_reg[ENTRY_LAST], entry_busy_reg};
  wire [3:0] ready_view = {entry_ready_reg[ENTRY_LAST], entry_ready_reg};
  wire [3:0] miss_view = {entry_miss_reg[ENTRY_LAST], entry_miss_reg};
  wire [3:0] sent_view = {entry_sent_reg[ENTRY_LAST], entry_sent_reg};
  wire [3:0] epoch_view = {entry_epoch_reg[ENTRY_LAST], entry_epoch_reg};
  wire [4*J_W-1:0] slot_view = {
    entry_slot_reg[ENTRY_LAST], entry_slot_reg[2], entry_slot_reg[1], entry_slot_reg[0]
  };
  wire [4*`EUF_RND_W-1:0] num_view = {
    entry_num_reg[ENTRY_LAST], entry_num_reg[2], entry_num_reg[1], entry_num_reg[0]
  };
  wire [4*`EUF_TS_W-1:0] ts_view = {
    entry_ts_reg[ENTRY_LAST], entry_ts_reg[2], entry_ts_reg[1], entry_ts_reg[0]
  };
  wire [4*`EUF_GROUP_W-1:0] group_view = {
    entry_group_reg[ENTRY_LAST], entry_group_reg[2], entry_group_reg[1], entry_group_reg[0]
  };
  wire [4*J_W-1:0] j_view = {
    entry_j_reg[ENTRY_LAST], entry_j_reg[2], entry_j_reg[1], entry_j_reg[0]
  };
  wire [3:0] fmt_view = {
    entry_fmt_reg[ENTRY_LAST], entry_fmt_reg[2], entry_fmt_reg[1], entry_fmt_reg[0]
  };
  wire [7:0] src_view = {
    entry_src_reg[ENTRY_LAST], entry_src_reg[2], entry_src_reg[1], entry_src_reg[0]
  };
  wire [3:0] egr_view = {
    entry_egr_reg[ENTRY_LAST], entry_egr_reg[2], entry_egr_reg[1], entry_egr_reg[0]
  };
  wire [4*XY_W-1:0] dx_view = {
    entry_dx_reg[ENTRY_LAST], entry_dx_reg[2], entry_dx_reg[1], entry_dx_reg[0]
  };
  wire [4*XY_W-1:0] dy_view = {
    entry_dy_reg[ENTRY_LAST], entry_dy_reg[2], entry_dy_reg[1], entry_dy_reg[0]
  };
  wire [4*`EUF_PORT_W-1:0] port_view = {
    entry_port_reg[ENTRY_LAST], entry_port_reg[2], entry_port_reg[1], entry_port_reg[0]
  };
  wire [4*KIND_W-1:0] kind_view = {
    entry_kind_reg[ENTRY_LAST], entry_kind_reg[2], entry_kind_reg[1], entry_kind_reg[0]
  };
  wire [16*PAY_W-1:0] pay_view;

  genvar v;
  generate
    for (v = 0; v < 16; v = v + 1) begin : gen_pay_view
      localparam integer FLIT_I = (v < 4 * ENTRIES) ? v : v - 4;
      assign pay_view[v*PAY_W+:PAY_W] = entry_pay_reg[FLIT_I];
    end
  endgenerate

  // INJECTION STATE
  reg cell_act_reg;
  reg [2:0] cell_flit_reg;
  reg cell_vc_reg;
  reg [E_W-1:0] cell_entry_reg;
  reg rsp_first_reg;  // VN1 response source goes first on a tie

  // DECISION STAGE, one cycle ahead of the flit
  reg stage_valid_reg;
  reg stage_vn_reg;
  reg stage_vc_reg;
  reg stage_head_reg;
  reg stage_tail_reg;
  reg [1:0] stage_pay_reg;  // payload flit index
  reg [E_W-1:0] stage_entry_reg;
  reg [`EUF_V1_W-1:0] stage_v1_reg;
  reg [`EUF_LA_W-1:0] la_reg;

  // OUTPUT REGISTERS
  reg [`EUF_LF_CTRL_W-1:0] out_ctrl_reg;
  reg [FLIT_W-1:0] out_data_reg;
  reg obs_head_reg;
  reg [15:0] obs_tag_reg;

  // CREDITS
  wire [`EUF_CR_W-1:0] credit_take;
  wire [`EUF_CR_W-1:0] credit_avail;
  wire [`EUF_CR_W-1:0] credit_full;

  genvar c;
  generate
    for (c = 0; c < `EUF_CR_W; c = c + 1) begin : gen_credit
      localparam DEPTH = (c < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
      /* verilator lint_off PINCONNECTEMPTY */
      // The count itself is not needed, only its empty and full flags.
      euf_credit_cnt #(
          .DEPTH(DEPTH)
      ) u_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .ret  (loc_credit[c]),
          .take (credit_take[c]),
          .count(),
          .avail(credit_avail[c]),
          .full (credit_full[c])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // READ ISSUE
  // The cell of slot k + 1 is read from the start of slot k, and a round start reads slots 0
  // and 1. Reads keep READ_GAP idle cycles between them, so a slot carries at most two and the
  // staging's write buffer drains between them. A read waits for a free entry, so the staging
  // never releases a cell that has nowhere to land.
  wire read_pending = read_first | read_active_reg;
  wire [J_W-1:0] read_k = read_first ? {J_W{1'b0}} : read_slot_reg;
  wire read_due = read_first | ~rnd_run | ({1'b0, read_k} <= ({1'b0, rnd_slot} + 1'b1));
  wire read_room = ~busy_view[alloc_ptr_reg];
  wire read_go = read_pending & read_due & read_room & (read_gap_reg == 2'd0);
  wire [TBL_W-1:0] tbl_now = cfg_activate ? sched_pending : sched_active;
  wire [J_W-1:0] read_j = tbl_now[read_k*J_W+:J_W];
  wire read_epoch = read_first ? ~epoch_reg : epoch_reg;

  wire [`EUF_RND_W-1:0] read_num = read_first ? rnd_num : round_num_reg;
  wire [`EUF_TS_W-1:0] read_ts = read_first ? rnd_ts : round_ts_reg;
  wire [`EUF_GROUP_W-1:0] read_group = read_first ? rnd_group : round_group_reg;
  wire read_fmt = read_first ? rnd_cfg[`EUF_CFG_FMT_BIT] : round_fmt_reg;
  wire [1:0] read_src = read_first ? rnd_src_code : round_src_reg;
  wire read_egr = read_first ? rnd_cfg[`EUF_CFG_EGR_BIT] : round_egr_reg;
  wire read_bf_sel = read_first ? bf_sel : round_bf_sel_reg;
  wire [J_W-1:0] read_bf_j = read_first ? bf_j : round_bf_j_reg;
  wire [KIND_W-1:0] read_kind = (read_bf_sel && (read_j == read_bf_j)) ? KIND_COPY : KIND_NORMAL;

  // verilator lint_off UNUSEDSIGNAL
  // The 2x2 build uses only the low two bits of the destination tile.
  wire [J_W-1:0] read_dest = read_j & (read_egr ? MASK_HALF : MASK_FULL);
  // verilator lint_on UNUSEDSIGNAL
  wire [XY_W-1:0] read_dx = read_dest[XY_W-1:0] & (MESH_X[XY_W-1:0] - 1'b1);
  wire [XY_W-1:0] read_dy = read_dest[MESH_SHIFT+:XY_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_active_reg <= 1'b0;
      read_slot_reg <= {J_W{1'b0}};
      read_gap_reg <= 2'd0;
      epoch_reg <= 1'b0;
    end else begin
      if (read_first) begin
        epoch_reg <= ~epoch_reg;
      end
      if (read_go) begin
        read_active_reg <= (read_k != LAST_SLOT);
        read_slot_reg   <= read_k + 1'b1;
      end else if (read_first) begin
        read_active_reg <= 1'b1;
        read_slot_reg   <= {J_W{1'b0}};
      end
      if (read_go) begin
        read_gap_reg <= READ_GAP;
      end else if (read_gap_reg != 2'd0) begin
        read_gap_reg <= read_gap_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (read_first) begin
      round_num_reg   <= rnd_num;
      round_ts_reg    <= rnd_ts;
      round_group_reg <= rnd_group;
      round_fmt_reg   <= rnd_cfg[`EUF_CFG_FMT_BIT];
      round_src_reg   <= rnd_src_code;
      round_egr_reg   <= rnd_cfg[`EUF_CFG_EGR_BIT];
    end
  end

  // The selection is reset because it decides the kind of every cell, and a round's cells
  // keep the selection latched at its start.
  always @(posedge clk) begin
    if (!rst_n) begin
      round_bf_sel_reg <= 1'b0;
      round_bf_j_reg   <= {J_W{1'b0}};
    end else if (read_first) begin
      round_bf_sel_reg <= bf_sel;
      round_bf_j_reg   <= bf_j;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stg_rd_req_reg <= 1'b0;
    end else begin
      stg_rd_req_reg <= read_go;
    end
  end

  always @(posedge clk) begin
    if (read_go) begin
      stg_rd_group_reg <= read_group;
      stg_rd_ts_reg    <= read_ts;
      stg_rd_cell_reg  <= read_j;
    end
  end

  // CELL CAPTURE
  wire rsp_word0 = stg_rsp_valid & stg_rsp_hit & ~stg_rsp_last;
  wire rsp_word1 = stg_rsp_valid & stg_rsp_hit & stg_rsp_last;
  wire rsp_miss = stg_rsp_valid & ~stg_rsp_hit;
  wire rsp_end = stg_rsp_valid & stg_rsp_last;

  always @(posedge clk) begin
    if (read_go) begin
      entry_slot_reg[alloc_ptr_reg]  <= read_k;
      entry_num_reg[alloc_ptr_reg]   <= read_num;
      entry_ts_reg[alloc_ptr_reg]    <= read_ts;
      entry_group_reg[alloc_ptr_reg] <= read_group;
      entry_j_reg[alloc_ptr_reg]     <= read_j;
      entry_fmt_reg[alloc_ptr_reg]   <= read_fmt;
      entry_src_reg[alloc_ptr_reg]   <= read_src;
      entry_egr_reg[alloc_ptr_reg]   <= read_egr;
      entry_dx_reg[alloc_ptr_reg]    <= read_dx;
      entry_dy_reg[alloc_ptr_reg]    <= read_dy;
      entry_port_reg[alloc_ptr_reg]  <= route(read_dx, read_dy);
      entry_kind_reg[alloc_ptr_reg]  <= read_kind;
    end
  end

  always @(posedge clk) begin
    if (rsp_word0) begin
      entry_pay_reg[{rsp_ptr_reg, 2'd0}] <= stg_rsp_data[0+:PAY_W];
      entry_pay_reg[{rsp_ptr_reg, 2'd1}] <= stg_rsp_data[HALF_W+:PAY_W];
    end
    if (rsp_word1) begin
      entry_pay_reg[{rsp_ptr_reg, 2'd2}] <= stg_rsp_data[0+:PAY_W];
      entry_pay_reg[{rsp_ptr_reg, 2'd3}] <= stg_rsp_data[HALF_W+:PAY_W];
    end
  end

  // LAUNCH
  // A cell launches no earlier than its own slot, so cells of one slot leave every tile in the
  // same cycle. The first cell of a round launches with its first word, which arrives two
  // cycles ahead of the payload flit that needs it. Entries of an earlier round are overdue.
  wire [E_W-1:0] launch_entry = launch_ptr_reg;
  wire launch_old = epoch_view[launch_entry] != epoch_reg;
  wire launch_due = ~rnd_run | launch_old | (slot_view[launch_entry*J_W+:J_W] <= rnd_slot);
  wire launch_wait = busy_view[launch_entry] & ~sent_view[launch_entry] & launch_due;
  wire launch_word = (ready_view[launch_entry] & ~miss_view[launch_entry]) |
      (rsp_word0 & (rsp_ptr_reg == launch_entry));
  wire skip_miss = launch_wait & ready_view[launch_entry] & miss_view[launch_entry];

  // INJECTION DECISION
  // VN0 cells go first. VN1 flits take the cycles between cells and any cycle in which no
  // local VN0 VC is empty.
  wire vn0_free = credit_full[CR_VN0_VC0] | credit_full[CR_VN0_VC1];
  wire start_cell = ~cell_act_reg & launch_wait & launch_word & vn0_free;
  wire start_vc = ~credit_full[CR_VN0_VC0];
  wire cell_last = (cell_flit_reg == LAST_FLIT);
  wire vn1_turn = ~cell_act_reg & ~start_cell;
  wire req_can = credit_avail[CR_VN1_VC0];
  wire rsp_can = credit_avail[CR_VN1_VC1];
  // The VN1 ports refuse transfers while the injector is in reset.
  wire req_ready = rst_n & vn1_turn & req_can & ~(v1_rsp_valid & rsp_can & rsp_first_reg);
  wire rsp_ready = rst_n & vn1_turn & rsp_can & ~(v1_req_valid & req_can & ~rsp_first_reg);
  wire grant_req = req_ready & v1_req_valid;
  wire grant_rsp = rsp_ready & v1_rsp_valid;
  wire grant_v1 = grant_req | grant_rsp;

  wire pick_valid = start_cell | cell_act_reg | grant_v1;
  wire pick_vc = start_cell ? start_vc : (cell_act_reg ? cell_vc_reg : grant_rsp);
  wire pick_head = start_cell | grant_v1;
  wire pick_tail = (cell_act_reg & cell_last) | grant_v1;
  wire [E_W-1:0] pick_entry = start_cell ? launch_entry : cell_entry_reg;
  wire [1:0] pick_pay = cell_flit_reg[1:0] - 2'd1;  // payload flits 1 to 4

  // VN1 flits leave with this tile as their source.
  reg [`EUF_V1_W-1:0] pick_v1;
  always @(*) begin
    pick_v1 = grant_req ? v1_req_data : v1_rsp_data;
    pick_v1[`EUF_HF_SX_LSB+:XY_W] = TILE_X;
    pick_v1[`EUF_HF_SY_LSB+:XY_W] = TILE_Y;
  end

  wire [`EUF_PORT_W-1:0] pick_port = grant_v1 ? route(
      pick_v1[`EUF_HF_DX_LSB+:XY_W], pick_v1[`EUF_HF_DY_LSB+:XY_W]
  ) : port_view[pick_entry*`EUF_PORT_W+:`EUF_PORT_W];

  assign credit_take[CR_VN0_VC0] = (start_cell | cell_act_reg) & ~pick_vc;
  assign credit_take[CR_VN0_VC1] = (start_cell | cell_act_reg) & pick_vc;
  assign credit_take[CR_VN1_VC0] = grant_req;
  assign credit_take[CR_VN1_VC1] = grant_rsp;

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_act_reg <= 1'b0;
      cell_flit_reg <= 3'd0;
      cell_vc_reg <= 1'b0;
      cell_entry_reg <= {E_W{1'b0}};
      rsp_first_reg <= 1'b0;
    end else begin
      if (start_cell) begin
        cell_act_reg <= 1'b1;
        cell_flit_reg <= 3'd1;
        cell_vc_reg <= start_vc;
        cell_entry_reg <= launch_entry;
      end else if (cell_act_reg) begin
        cell_flit_reg <= cell_flit_reg + 3'd1;
        if (cell_last) begin
          cell_act_reg <= 1'b0;
        end
      end
      if (grant_req) begin
        rsp_first_reg <= 1'b1;
      end else if (grant_rsp) begin
        rsp_first_reg <= 1'b0;
      end
    end
  end

  // DECISION STAGE AND LOOKAHEAD
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_vn_reg    <= 1'b0;
      stage_vc_reg    <= 1'b0;
      stage_head_reg  <= 1'b0;
      stage_tail_reg  <= 1'b0;
      stage_pay_reg   <= 2'd0;
      stage_entry_reg <= {E_W{1'b0}};
      la_reg          <= {`EUF_LA_W{1'b0}};
    end else begin
      stage_valid_reg <= pick_valid;
      stage_vn_reg    <= grant_v1;
      stage_vc_reg    <= pick_vc;
      stage_head_reg  <= pick_head;
      stage_tail_reg  <= pick_tail;
      stage_pay_reg   <= pick_pay;
      stage_entry_reg <= pick_entry;
      la_reg          <= {`EUF_LA_W{1'b0}};
      if (pick_valid) begin
        la_reg[`EUF_LA_VALID] <= 1'b1;
        la_reg[`EUF_LA_VN] <= grant_v1;
        la_reg[`EUF_LA_VC] <= pick_vc;
        la_reg[`EUF_LA_HEAD] <= pick_head;
        la_reg[`EUF_LA_PORT_LSB+:`EUF_PORT_W] <= pick_port;
        la_reg[`EUF_LA_DX_LSB+:XY_W] <= grant_v1 ? pick_v1[`EUF_HF_DX_LSB+:XY_W]
            : dx_view[pick_entry*XY_W+:XY_W];
        la_reg[`EUF_LA_DY_LSB+:XY_W] <= grant_v1 ? pick_v1[`EUF_HF_DY_LSB+:XY_W]
            : dy_view[pick_entry*XY_W+:XY_W];
        la_reg[`EUF_LA_KIND_LSB+:KIND_W] <= grant_v1 ? KIND_NORMAL
            : kind_view[pick_entry*KIND_W+:KIND_W];
      end
    end
  end

  always @(posedge clk) begin
    if (grant_v1) begin
      stage_v1_reg <= pick_v1;
    end
  end

  // QUEUE CONTROL
  wire stage_free = stage_valid_reg & ~stage_vn_reg & stage_tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_busy_reg  <= {ENTRIES{1'b0}};
      entry_ready_reg <= {ENTRIES{1'b0}};
      entry_miss_reg  <= {ENTRIES{1'b0}};
      entry_sent_reg  <= {ENTRIES{1'b0}};
      entry_epoch_reg <= {ENTRIES{1'b0}};
      alloc_ptr_reg   <= {E_W{1'b0}};
      rsp_ptr_reg     <= {E_W{1'b0}};
      launch_ptr_reg  <= {E_W{1'b0}};
    end else begin
      if (read_go) begin
        entry_busy_reg[alloc_ptr_reg] <= 1'b1;
        entry_ready_reg[alloc_ptr_reg] <= 1'b0;
        entry_miss_reg[alloc_ptr_reg] <= 1'b0;
        entry_sent_reg[alloc_ptr_reg] <= 1'b0;
        entry_epoch_reg[alloc_ptr_reg] <= read_epoch;
        alloc_ptr_reg <= entry_next(alloc_ptr_reg);
      end
      if (rsp_word0 | rsp_miss) begin
        entry_ready_reg[rsp_ptr_reg] <= 1'b1;
        entry_miss_reg[rsp_ptr_reg]  <= rsp_miss;
      end
      if (rsp_end) begin
        rsp_ptr_reg <= entry_next(rsp_ptr_reg);
      end
      if (start_cell) begin
        entry_sent_reg[launch_entry] <= 1'b1;
      end
      if (start_cell | skip_miss) begin
        launch_ptr_reg <= entry_next(launch_ptr_reg);
      end
      if (skip_miss) begin
        entry_busy_reg[launch_entry] <= 1'b0;
      end
      if (stage_free) begin
        entry_busy_reg[stage_entry_reg] <= 1'b0;
      end
    end
  end

  // FLIT ASSEMBLY
  wire [`EUF_TS_W-1:0] stage_ts = ts_view[stage_entry_reg*`EUF_TS_W+:`EUF_TS_W];
  wire [`EUF_RND_W-1:0] stage_num = num_view[stage_entry_reg*`EUF_RND_W+:`EUF_RND_W];
  wire [`EUF_GROUP_W-1:0] stage_group = group_view[stage_entry_reg*`EUF_GROUP_W+:`EUF_GROUP_W];
  wire [J_W-1:0] stage_j = j_view[stage_entry_reg*J_W+:J_W];

  // The timestamp rides in the head only where the flit is wide enough for it.
  wire [FLIT_W-1:0] head_ts;

  generate
    if (FLIT_W >= `EUF_HF_TS_LSB + `EUF_TS_W) begin : gen_head_ts
      assign head_ts = {{(FLIT_W - `EUF_TS_W) {1'b0}}, stage_ts} << `EUF_HF_TS_LSB;
    end else begin : gen_no_head_ts
      assign head_ts = {FLIT_W{1'b0}};
    end
  endgenerate

  reg [FLIT_W-1:0] head_data;
  always @(*) begin
    head_data = {FLIT_W{1'b0}};
    head_data[`EUF_HF_DX_LSB+:XY_W] = dx_view[stage_entry_reg*XY_W+:XY_W];
    head_data[`EUF_HF_DY_LSB+:XY_W] = dy_view[stage_entry_reg*XY_W+:XY_W];
    head_data[`EUF_HF_SX_LSB+:XY_W] = TILE_X;
    head_data[`EUF_HF_SY_LSB+:XY_W] = TILE_Y;
    head_data[`EUF_HF_RND_LSB+:`EUF_RND_W] = stage_num;
    head_data[`EUF_HF_GRP_LSB+:`EUF_GROUP_W] = stage_group;
    head_data[`EUF_HF_J_LSB+:J_W] = stage_j;
    head_data[`EUF_HF_FMT_BIT] = fmt_view[stage_entry_reg];
    head_data[`EUF_HF_SRC_LSB+:2] = src_view[stage_entry_reg*2+:2];
    head_data[`EUF_HF_EGR_BIT] = egr_view[stage_entry_reg];
    head_data[`EUF_HF_KIND_LSB+:KIND_W] = kind_view[stage_entry_reg*KIND_W+:KIND_W];
    head_data = head_data | head_ts;
  end

  wire [ PAY_W-1:0] pay_data = pay_view[{stage_entry_reg, stage_pay_reg}*PAY_W+:PAY_W];

  reg  [FLIT_W-1:0] flit_data;
  always @(*) begin
    flit_data = {FLIT_W{1'b0}};
    if (stage_vn_reg) begin
      flit_data[`EUF_V1_W-1:0] = stage_v1_reg;
    end else if (stage_head_reg) begin
      flit_data = head_data;
    end else begin
      flit_data[PAY_W-1:0] = pay_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ctrl_reg <= {`EUF_LF_CTRL_W{1'b0}};
      obs_head_reg <= 1'b0;
    end else begin
      out_ctrl_reg <= {`EUF_LF_CTRL_W{1'b0}};
      if (stage_valid_reg) begin
        out_ctrl_reg[`EUF_LF_VALID] <= 1'b1;
        out_ctrl_reg[`EUF_LF_VN] <= stage_vn_reg;
        out_ctrl_reg[`EUF_LF_VC] <= stage_vc_reg;
        out_ctrl_reg[`EUF_LF_HEAD] <= stage_head_reg;
        out_ctrl_reg[`EUF_LF_TAIL] <= stage_tail_reg;
      end
      obs_head_reg <= stage_valid_reg & ~stage_vn_reg & stage_head_reg;
    end
  end

  // Payload registers load only with a flit, to keep the link quiet between cells.
  always @(posedge clk) begin
    if (stage_valid_reg) begin
      out_data_reg <= flit_data;
    end
    if (stage_valid_reg & ~stage_vn_reg & stage_head_reg) begin
      obs_tag_reg <= {stage_num, TILE_ID, stage_j};
    end
  end

  // DONE AND BUSY
  // done is read in phase 0 of slot k. During a round it needs every cell of an earlier slot
  // launched or missed, the cell of slot k back from the staging, and an empty local VN0 VC
  // for it. The next VN0 head is always that cell, so the empty VC stays reserved for it.
  // Outside a round it needs no read left and no cell waiting.
  reg [ENTRIES-1:0] entry_open;
  reg [ENTRIES-1:0] entry_before;
  reg [ENTRIES-1:0] entry_now;
  integer e;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_open[e] = entry_busy_reg[e] & ~entry_sent_reg[e] &
          ~(entry_ready_reg[e] & entry_miss_reg[e]);
      entry_before[e] = (entry_epoch_reg[e] != epoch_reg) | (entry_slot_reg[e] < rnd_slot);
      entry_now[e] = (entry_epoch_reg[e] == epoch_reg) & (entry_slot_reg[e] == rnd_slot) &
          entry_busy_reg[e] & ~entry_sent_reg[e] & entry_ready_reg[e];
    end
  end

  wire slot_late = |(entry_open & entry_before);
  wire slot_held = |entry_now;
  wire slot_miss = |(entry_now & entry_miss_reg);
  wire round_done = ~slot_late & slot_held & (slot_miss | vn0_free);
  wire idle_done = ~read_active_reg & ~(|entry_open);

  assign done = run_source ? round_done : idle_done;

  // busy feeds a latch-based clock gate directly, so it includes the pulses that must be
  // clocked in the same cycle (table writes, commit and activation, credit returns).
  assign busy = read_active_reg | run_source | (read_gap_reg != 2'd0) | stg_rd_req_reg |
      (|entry_busy_reg) | cell_act_reg | stage_valid_reg | la_reg[`EUF_LA_VALID] |
      out_ctrl_reg[`EUF_LF_VALID] | ~(&credit_full) | v1_req_valid | v1_rsp_valid | sched_wr_en |
      commit_win | cfg_activate;

  // OUTPUTS
  assign stg_rd_req = stg_rd_req_reg;
  assign stg_rd_group = stg_rd_group_reg;
  assign stg_rd_ts = stg_rd_ts_reg;
  assign stg_rd_cell = stg_rd_cell_reg;
  assign loc_flit = {out_data_reg, out_ctrl_reg};
  assign loc_la = la_reg;
  assign v1_req_ready = req_ready;
  assign v1_rsp_ready = rsp_ready;
  assign ev_cell_sent = obs_head_reg;
  assign obs_head = obs_head_reg;
  assign obs_tag = obs_tag_reg;

endmodule
