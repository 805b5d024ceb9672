// Central APB4 registers, configuration broadcast, commit and halt control, VN1 master.
`include "euf_defs.vh"

module euf_csr #(
    parameter P      = 16,
    parameter MESH_X = 4
) (
    input wire clk,
    input wire rst_n,

    // APB4 SLAVE
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 2:0] s_apb_pprot,    // accepted and ignored, every access is served alike
    // verilator lint_on UNUSEDSIGNAL
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // CONFIGURATION AND COMMANDS
    output wire [`EUF_CFG_W-1:0] cfg_bus,
    output wire                  commit_req,
    output wire                  halt_req,

    // TILE 0 MODE STATUS
    input wire st_halted,
    input wire st_commit_taken,
    input wire st_commit_refused,
    input wire st_commit_applied,
    input wire [31:0] round_count,
    input wire [31:0] skip_count,
    input wire [`EUF_TS_W-1:0] ptr_ts,
    input wire [`EUF_GROUP_W-1:0] ptr_group,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`EUF_CFG_W-1:0] act_cfg,  // only the CTRL and selection fields are read back
    // verilator lint_on UNUSEDSIGNAL

    // VN1 MASTER
    output wire                                  v1_req_valid,
    output wire [                 `EUF_V1_W-1:0] v1_req_data,
    input  wire                                  v1_req_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`EUF_LF_CTRL_W + `EUF_V1_W-1:0] v1_rsp_flit,   // routing fields are not needed
    // verilator lint_on UNUSEDSIGNAL
    output wire                                  v1_rsp_credit,

    // TILE EVENTS
    input wire [P*`EUF_IRQ_W-1:0] ev_irq
);

  // FIELDS AND CONSTANTS
  localparam XY_W = `EUF_XY_W;
  localparam CBLK_W = `EUF_CBLK_W;
  localparam IRQ_W = `EUF_IRQ_W;
  localparam V1_W = `EUF_V1_W;
  localparam integer TILE_COUNT = P;
  localparam TILE_SEL_W = (P > 1) ? $clog2(P) : 1;
  localparam [4:0] TILE_LIMIT = TILE_COUNT[4:0];
  localparam [CBLK_W-1:0] CBLK_MIN = 5'd2;
  localparam [CBLK_W-1:0] CBLK_MAX = 5'd16;
  localparam [1:0] SRC_BAD = 2'd3;
  localparam [3:0] TILE_SPACE = 4'h1;
  localparam integer HALT_CYCLES = `EUF_SLOT_CYCLES - 1;
  localparam [`EUF_PHASE_W-1:0] HALT_LAST = HALT_CYCLES[`EUF_PHASE_W-1:0];
  localparam [31:0] CTRL_MASK = (32'h1 << `EUF_CTRL_RUN_BIT) | (32'h1 << `EUF_CTRL_FMT_BIT) |
      (32'h3 << `EUF_CTRL_SRC_LSB) | (32'h1 << `EUF_CTRL_EGR_BIT) |
      (32'h1 << `EUF_CTRL_RQ_BIT) | (32'h1 << `EUF_CTRL_DETECT_BIT) |
      (32'h1 << `EUF_CTRL_ZERO_BIT) | (32'h1f << `EUF_CTRL_CBLK_LSB);
  localparam STRIDE_W = `EUF_BF_STRIDE_W;
  localparam OFFSET_W = `EUF_BF_OFFSET_W;
  localparam CHAN_W = `EUF_CHAN_W;
  localparam [31:0] BF_SEL_MASK = (32'h1 << `EUF_BF_EN_BIT) | (32'h3 << `EUF_BF_STRIDE_LSB) |
      (32'hff << `EUF_BF_OFFSET_LSB);
  localparam [31:0] BF_RANGE_MASK = (32'h1fff << `EUF_BF_LO_LSB) | (32'h1fff << `EUF_BF_HI_LSB);

  // byte lane merge of a write into an old value
  function [31:0] lane_merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer lane;
    begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        lane_merge[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
      end
    end
  endfunction

  // configuration word from the shadow registers
  function [`EUF_CFG_W-1:0] cfg_word;
    // verilator lint_off UNUSEDSIGNAL
    input [31:0] ctrl;  // bits outside the CTRL fields are always zero
    // verilator lint_on UNUSEDSIGNAL
    input [15:0] drain;
    input [15:0] timeout;
    input [`EUF_TS_W-1:0] start_ts;
    // verilator lint_off UNUSEDSIGNAL
    input [31:0] bf_sel;  // bits outside the fields are always zero
    input [31:0] bf_range;
    // verilator lint_on UNUSEDSIGNAL
    begin
      cfg_word = {`EUF_CFG_W{1'b0}};
      cfg_word[`EUF_CFG_RUN_BIT] = ctrl[`EUF_CTRL_RUN_BIT];
      cfg_word[`EUF_CFG_FMT_BIT] = ctrl[`EUF_CTRL_FMT_BIT];
      cfg_word[`EUF_CFG_SRC_LSB+:2] = ctrl[`EUF_CTRL_SRC_LSB+:2];
      cfg_word[`EUF_CFG_EGR_BIT] = ctrl[`EUF_CTRL_EGR_BIT];
      cfg_word[`EUF_CFG_CBLK_LSB+:`EUF_CBLK_W] = ctrl[`EUF_CTRL_CBLK_LSB+:`EUF_CBLK_W];
      cfg_word[`EUF_CFG_RQ_BIT] = ctrl[`EUF_CTRL_RQ_BIT];
      cfg_word[`EUF_CFG_DETECT_BIT] = ctrl[`EUF_CTRL_DETECT_BIT];
      cfg_word[`EUF_CFG_ZERO_BIT] = ctrl[`EUF_CTRL_ZERO_BIT];
      cfg_word[`EUF_CFG_DRAIN_LSB+:16] = drain;
      cfg_word[`EUF_CFG_LTO_LSB+:16] = timeout;
      cfg_word[`EUF_CFG_STS_LSB+:`EUF_TS_W] = start_ts;
      cfg_word[`EUF_CFG_BF_EN_BIT] = bf_sel[`EUF_BF_EN_BIT];
      cfg_word[`EUF_CFG_BF_STRIDE_LSB+:STRIDE_W] = bf_sel[`EUF_BF_STRIDE_LSB+:STRIDE_W];
      cfg_word[`EUF_CFG_BF_OFFSET_LSB+:OFFSET_W] = bf_sel[`EUF_BF_OFFSET_LSB+:OFFSET_W];
      cfg_word[`EUF_CFG_BF_LO_LSB+:CHAN_W] = bf_range[`EUF_BF_LO_LSB+:CHAN_W];
      cfg_word[`EUF_CFG_BF_HI_LSB+:CHAN_W] = bf_range[`EUF_BF_HI_LSB+:CHAN_W];
    end
  endfunction

  // TILE COORDINATES
  wire [P*XY_W-1:0] tile_x_table;
  wire [P*XY_W-1:0] tile_y_table;

  genvar tile;
  generate
    for (tile = 0; tile < P; tile = tile + 1) begin : gen_coord
      localparam integer TILE_X = tile % MESH_X;
      localparam integer TILE_Y = tile / MESH_X;
      assign tile_x_table[tile*XY_W+:XY_W] = TILE_X[XY_W-1:0];
      assign tile_y_table[tile*XY_W+:XY_W] = TILE_Y[XY_W-1:0];
    end
  endgenerate

  // REGISTERS
  reg [31:0] ctrl_reg;
  reg [31:0] sts_lo_reg;
  reg [31:0] sts_hi_reg;
  reg [15:0] drain_reg;
  reg [15:0] lto_reg;
  reg [31:0] bf_sel_reg;
  reg [31:0] bf_range_reg;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [31:0] ptr_ts_hold_reg;  // high pointer word captured by a low word read
  reg pending_reg;
  reg refused_reg;
  reg applied_reg;
  reg commit_req_reg;
  reg halt_req_reg;
  reg [`EUF_PHASE_W-1:0] halt_count_reg;
  reg halted_seen_reg;
  reg irq_reg;
  reg [`EUF_CFG_W-1:0] cfg_bus_reg;

  // APB response and VN1 master
  reg pready_reg;
  reg pslverr_reg;
  reg [31:0] prdata_reg;
  reg busy_reg;
  reg write_reg;
  reg req_valid_reg;
  reg [V1_W-1:0] req_data_reg;
  reg rsp_credit_reg;

  // ACCESS DECODE
  // An access starts on its setup cycle. An access phase seen with PREADY low and nothing
  // outstanding also starts one, which only happens in the first cycle after reset.
  wire start = s_apb_psel & ~busy_reg & (~s_apb_penable | ~pready_reg);
  wire access_write = s_apb_pwrite;
  wire aligned = (s_apb_paddr[1:0] == 2'b00);
  wire [3:0] tile_index = s_apb_paddr[11:8];
  wire [7:0] tile_offset = s_apb_paddr[7:0];
  wire tile_space = (s_apb_paddr[15:12] == TILE_SPACE) & aligned;
  wire tile_present = ({1'b0, tile_index} < TILE_LIMIT);
  wire sched_offset = (tile_offset >= `EUF_TA_SCHED) & (tile_offset < `EUF_TA_SCHED_ACT);
  wire full_word = (s_apb_pstrb == 4'hf);

  // Tile windows take whole words only, because VN1 carries no byte strobes.
  wire tile_write_refused = access_write & (~full_word | (sched_offset & pending_reg));
  wire tile_refuse = ~tile_present | tile_write_refused;
  wire tile_forward = start & tile_space & ~tile_refuse;

  // CENTRAL REGISTER ACCESS
  wire [31:0] ctrl_merged = lane_merge(ctrl_reg, s_apb_pwdata, s_apb_pstrb) & CTRL_MASK;
  wire [CBLK_W-1:0] ctrl_cblk = ctrl_merged[`EUF_CTRL_CBLK_LSB+:CBLK_W];
  wire [1:0] ctrl_src = ctrl_merged[`EUF_CTRL_SRC_LSB+:2];
  wire ctrl_rq_bad = ctrl_merged[`EUF_CTRL_RQ_BIT] & (ctrl_merged[`EUF_CTRL_FMT_BIT] == `EUF_FMT_4B);
  wire ctrl_legal = (ctrl_cblk >= CBLK_MIN) & (ctrl_cblk <= CBLK_MAX) & (ctrl_src != SRC_BAD) &
      ~ctrl_rq_bad;
  wire [31:0] sts_lo_merged = lane_merge(sts_lo_reg, s_apb_pwdata, s_apb_pstrb);
  wire [31:0] sts_hi_merged = lane_merge(sts_hi_reg, s_apb_pwdata, s_apb_pstrb);
  wire [15:0] drain_merged = {
    s_apb_pstrb[1] ? s_apb_pwdata[15:8] : drain_reg[15:8],
    s_apb_pstrb[0] ? s_apb_pwdata[7:0] : drain_reg[7:0]
  };
  wire [15:0] lto_merged = {
    s_apb_pstrb[1] ? s_apb_pwdata[15:8] : lto_reg[15:8],
    s_apb_pstrb[0] ? s_apb_pwdata[7:0] : lto_reg[7:0]
  };
  wire cmd_commit_bit = s_apb_pstrb[0] & s_apb_pwdata[`EUF_CMD_COMMIT_BIT];
  wire cmd_halt_bit = s_apb_pstrb[0] & s_apb_pwdata[`EUF_CMD_HALT_BIT];
  wire [IRQ_W-1:0] irq_clear = {IRQ_W{s_apb_pstrb[0]}} & s_apb_pwdata[IRQ_W-1:0];
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] irq_enable_word = lane_merge(
      {{(32 - IRQ_W) {1'b0}}, irq_enable_reg}, s_apb_pwdata, s_apb_pstrb
  );
  // verilator lint_on UNUSEDSIGNAL
  wire [IRQ_W-1:0] irq_enable_merged = irq_enable_word[IRQ_W-1:0];

  // SELECTION CHECKS
  // BF_OFFSET must lie below the comb spacing L = 32 << BF_STRIDE, so the offset bits at and
  // above bit 5 + BF_STRIDE must be clear.
  wire [31:0] bf_sel_merged = lane_merge(bf_sel_reg, s_apb_pwdata, s_apb_pstrb) & BF_SEL_MASK;
  wire [STRIDE_W-1:0] sel_stride = bf_sel_merged[`EUF_BF_STRIDE_LSB+:STRIDE_W];
  wire [2:0] offset_high = bf_sel_merged[`EUF_BF_OFFSET_LSB+5+:3];
  reg sel_legal;

  always @(*) begin
    case (sel_stride)
      2'd0: sel_legal = (offset_high == 3'd0);
      2'd1: sel_legal = (offset_high[2:1] == 2'd0);
      2'd2: sel_legal = ~offset_high[2];
      default: sel_legal = 1'b1;
    endcase
  end

  wire [31:0] bf_range_merged = lane_merge(bf_range_reg, s_apb_pwdata, s_apb_pstrb) & BF_RANGE_MASK;
  wire range_legal = bf_range_merged[`EUF_BF_LO_LSB+:CHAN_W] <=
      bf_range_merged[`EUF_BF_HI_LSB+:CHAN_W];

  wire [31:0] active_ctrl = ({31'd0, act_cfg[`EUF_CFG_RUN_BIT]} << `EUF_CTRL_RUN_BIT) |
      ({31'd0, act_cfg[`EUF_CFG_FMT_BIT]} << `EUF_CTRL_FMT_BIT) |
      ({30'd0, act_cfg[`EUF_CFG_SRC_LSB+:2]} << `EUF_CTRL_SRC_LSB) |
      ({31'd0, act_cfg[`EUF_CFG_EGR_BIT]} << `EUF_CTRL_EGR_BIT) |
      ({31'd0, act_cfg[`EUF_CFG_RQ_BIT]} << `EUF_CTRL_RQ_BIT) |
      ({31'd0, act_cfg[`EUF_CFG_DETECT_BIT]} << `EUF_CTRL_DETECT_BIT) |
      ({31'd0, act_cfg[`EUF_CFG_ZERO_BIT]} << `EUF_CTRL_ZERO_BIT) |
      ({27'd0, act_cfg[`EUF_CFG_CBLK_LSB+:CBLK_W]} << `EUF_CTRL_CBLK_LSB);
  wire [31:0] active_sel = ({31'd0, act_cfg[`EUF_CFG_BF_EN_BIT]} << `EUF_BF_EN_BIT) |
      ({30'd0, act_cfg[`EUF_CFG_BF_STRIDE_LSB+:STRIDE_W]} << `EUF_BF_STRIDE_LSB) |
      ({24'd0, act_cfg[`EUF_CFG_BF_OFFSET_LSB+:OFFSET_W]} << `EUF_BF_OFFSET_LSB);
  wire [31:0] active_range = ({19'd0, act_cfg[`EUF_CFG_BF_LO_LSB+:CHAN_W]} << `EUF_BF_LO_LSB) |
      ({19'd0, act_cfg[`EUF_CFG_BF_HI_LSB+:CHAN_W]} << `EUF_BF_HI_LSB);
  wire running = act_cfg[`EUF_CFG_RUN_BIT] & ~st_halted;
  wire [31:0] status_word = ({31'd0, pending_reg} << `EUF_ST_PENDING_BIT) |
      ({31'd0, st_halted} << `EUF_ST_HALTED_BIT) | ({31'd0, running} << `EUF_ST_RUNNING_BIT) |
      ({31'd0, refused_reg} << `EUF_ST_REFUSED_BIT) |
      ({31'd0, applied_reg} << `EUF_ST_APPLIED_BIT);

  reg [31:0] local_rdata;
  reg local_err;
  reg wr_ctrl;
  reg wr_sts_lo;
  reg wr_sts_hi;
  reg wr_drain;
  reg wr_lto;
  reg wr_bf_sel;
  reg wr_bf_range;
  reg wr_cmd;
  reg wr_irq_status;
  reg wr_irq_enable;
  reg rd_ptr_lo;

  always @(*) begin
    local_rdata   = 32'd0;
    local_err     = 1'b0;
    wr_ctrl       = 1'b0;
    wr_sts_lo     = 1'b0;
    wr_sts_hi     = 1'b0;
    wr_drain      = 1'b0;
    wr_lto        = 1'b0;
    wr_bf_sel     = 1'b0;
    wr_bf_range   = 1'b0;
    wr_cmd        = 1'b0;
    wr_irq_status = 1'b0;
    wr_irq_enable = 1'b0;
    rd_ptr_lo     = 1'b0;
    if (tile_space) begin
      local_err = tile_refuse;
    end else begin
      case (s_apb_paddr)
        `EUF_RA_ID: begin
          local_rdata = `EUF_ID_VALUE;
          local_err   = access_write;
        end
        `EUF_RA_CTRL: begin
          local_rdata = ctrl_reg;
          local_err   = access_write & (pending_reg | ~ctrl_legal);
          wr_ctrl     = access_write & ~local_err;
        end
        `EUF_RA_STS_LO: begin
          local_rdata = sts_lo_reg;
          local_err   = access_write & pending_reg;
          wr_sts_lo   = access_write & ~pending_reg;
        end
        `EUF_RA_STS_HI: begin
          local_rdata = sts_hi_reg;
          local_err   = access_write & pending_reg;
          wr_sts_hi   = access_write & ~pending_reg;
        end
        `EUF_RA_DRAIN: begin
          local_rdata = {16'd0, drain_reg};
          local_err   = access_write & pending_reg;
          wr_drain    = access_write & ~pending_reg;
        end
        `EUF_RA_LTO: begin
          local_rdata = {16'd0, lto_reg};
          local_err   = access_write & pending_reg;
          wr_lto      = access_write & ~pending_reg;
        end
        `EUF_RA_CMD: begin
          local_err = access_write & cmd_commit_bit & pending_reg;
          wr_cmd    = access_write & ~local_err;
        end
        `EUF_RA_STATUS: begin
          local_rdata = status_word;
          local_err   = access_write;
        end
        `EUF_RA_IRQ_STATUS: begin
          local_rdata   = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
          wr_irq_status = access_write;
        end
        `EUF_RA_IRQ_ENABLE: begin
          local_rdata   = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
          wr_irq_enable = access_write;
        end
        `EUF_RA_ROUNDS: begin
          local_rdata = round_count;
          local_err   = access_write;
        end
        `EUF_RA_SKIPS: begin
          local_rdata = skip_count;
          local_err   = access_write;
        end
        `EUF_RA_PTR_TS_LO: begin
          local_rdata = ptr_ts[31:0];
          local_err   = access_write;
          rd_ptr_lo   = ~access_write;
        end
        `EUF_RA_PTR_TS_HI: begin
          local_rdata = ptr_ts_hold_reg;
          local_err   = access_write;
        end
        `EUF_RA_PTR_GROUP: begin
          local_rdata = {{(32 - `EUF_GROUP_W) {1'b0}}, ptr_group};
          local_err   = access_write;
        end
        `EUF_RA_ACTIVE: begin
          local_rdata = active_ctrl;
          local_err   = access_write;
        end
        `EUF_RA_BF_SEL: begin
          local_rdata = bf_sel_reg;
          local_err   = access_write & (pending_reg | ~sel_legal);
          wr_bf_sel   = access_write & ~local_err;
        end
        `EUF_RA_BF_RANGE: begin
          local_rdata = bf_range_reg;
          local_err   = access_write & (pending_reg | ~range_legal);
          wr_bf_range = access_write & ~local_err;
        end
        `EUF_RA_BF_SEL_ACT: begin
          local_rdata = active_sel;
          local_err   = access_write;
        end
        `EUF_RA_BF_RANGE_ACT: begin
          local_rdata = active_range;
          local_err   = access_write;
        end
        default: begin
          local_err = 1'b1;
        end
      endcase
    end
    if (access_write) begin
      local_rdata = 32'd0;
    end
  end

  // SHADOW CONFIGURATION
  wire start_write = start & access_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg   <= `EUF_CTRL_RST;
      sts_lo_reg <= 32'd0;
      sts_hi_reg <= 32'd0;
      drain_reg  <= `EUF_DRAIN_RST;
      lto_reg    <= `EUF_LTO_RST;
      bf_sel_reg <= `EUF_BF_SEL_RST;
      bf_range_reg <= `EUF_BF_RANGE_RST;
    end else begin
      if (start_write & wr_ctrl) begin
        ctrl_reg <= ctrl_merged;
      end
      if (start_write & wr_sts_lo) begin
        sts_lo_reg <= sts_lo_merged;
      end
      if (start_write & wr_sts_hi) begin
        sts_hi_reg <= sts_hi_merged;
      end
      if (start_write & wr_drain) begin
        drain_reg <= drain_merged;
      end
      if (start_write & wr_lto) begin
        lto_reg <= lto_merged;
      end
      if (start_write & wr_bf_sel) begin
        bf_sel_reg <= bf_sel_merged;
      end
      if (start_write & wr_bf_range) begin
        bf_range_reg <= bf_range_merged;
      end
    end
  end

  // CONFIGURATION BUS
  localparam [`EUF_CFG_W-1:0] CFG_RST = cfg_word(
      `EUF_CTRL_RST, `EUF_DRAIN_RST, `EUF_LTO_RST, 64'd0, `EUF_BF_SEL_RST, `EUF_BF_RANGE_RST
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_bus_reg <= CFG_RST;
    end else begin
      cfg_bus_reg <= cfg_word(ctrl_reg, drain_reg, lto_reg, {sts_hi_reg, sts_lo_reg}, bf_sel_reg,
                              bf_range_reg);
    end
  end

  // COMMIT AND HALT
  wire cmd_commit = start_write & wr_cmd & cmd_commit_bit;
  wire cmd_halt = start_write & wr_cmd & cmd_halt_bit;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= 1'b0;
      refused_reg    <= 1'b0;
      applied_reg    <= 1'b0;
      commit_req_reg <= 1'b0;
    end else begin
      if (cmd_commit) begin
        pending_reg <= 1'b1;
      end else if (st_commit_refused | st_commit_applied) begin
        pending_reg <= 1'b0;
      end

      if (cmd_commit) begin
        refused_reg <= 1'b0;
      end else if (st_commit_refused) begin
        refused_reg <= 1'b1;
      end

      if (cmd_commit) begin
        applied_reg <= 1'b0;
      end else if (st_commit_applied) begin
        applied_reg <= 1'b1;
      end

      if (cmd_commit) begin
        commit_req_reg <= 1'b1;
      end else if (st_commit_taken) begin
        commit_req_reg <= 1'b0;
      end
    end
  end

  // Halt is held for one whole slot, so exactly one notification window loads it whatever the
  // phase of the write.
  always @(posedge clk) begin
    if (!rst_n) begin
      halt_req_reg   <= 1'b0;
      halt_count_reg <= {`EUF_PHASE_W{1'b0}};
    end else if (cmd_halt) begin
      halt_req_reg   <= 1'b1;
      halt_count_reg <= {`EUF_PHASE_W{1'b0}};
    end else if (halt_req_reg) begin
      halt_count_reg <= halt_count_reg + 1'b1;
      if (halt_count_reg == HALT_LAST) begin
        halt_req_reg <= 1'b0;
      end
    end
  end

  // INTERRUPTS
  reg [IRQ_W-1:0] tile_events;
  integer t;

  always @(*) begin
    tile_events = {IRQ_W{1'b0}};
    for (t = 0; t < P; t = t + 1) begin
      tile_events = tile_events | ev_irq[t*IRQ_W+:IRQ_W];
    end
  end

  wire [IRQ_W-1:0] central_events = ({{(IRQ_W - 1) {1'b0}}, st_commit_applied} << `EUF_IRQ_APPLIED) |
      ({{(IRQ_W - 1) {1'b0}}, st_commit_refused} << `EUF_IRQ_REFUSED) |
      ({{(IRQ_W - 1) {1'b0}}, st_halted & ~halted_seen_reg} << `EUF_IRQ_HALTED);
  wire [IRQ_W-1:0] irq_set = tile_events | central_events;
  wire [IRQ_W-1:0] irq_cleared = (start_write & wr_irq_status) ? irq_clear : {IRQ_W{1'b0}};

  // A cause that fires in the cycle of its clearing write stays set.
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg  <= {IRQ_W{1'b0}};
      irq_enable_reg  <= {IRQ_W{1'b0}};
      halted_seen_reg <= 1'b0;
      irq_reg         <= 1'b0;
    end else begin
      irq_status_reg  <= (irq_status_reg & ~irq_cleared) | irq_set;
      halted_seen_reg <= st_halted;
      irq_reg         <= |(irq_status_reg & irq_enable_reg);
      if (start_write & wr_irq_enable) begin
        irq_enable_reg <= irq_enable_merged;
      end
    end
  end

  // POINTER SNAPSHOT
  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_ts_hold_reg <= 32'd0;
    end else if (start & rd_ptr_lo) begin
      ptr_ts_hold_reg <= ptr_ts[63:32];
    end
  end

  // VN1 REQUEST FLIT
  wire [V1_W-1:0] req_flit;
  wire [TILE_SEL_W-1:0] tile_select = tile_index[TILE_SEL_W-1:0];
  wire [XY_W-1:0] dest_x = tile_x_table[tile_select*XY_W+:XY_W];
  wire [XY_W-1:0] dest_y = tile_y_table[tile_select*XY_W+:XY_W];

  assign req_flit[`EUF_HF_DX_LSB+:XY_W] = dest_x;
  assign req_flit[`EUF_HF_DY_LSB+:XY_W] = dest_y;
  assign req_flit[`EUF_HF_SX_LSB+:XY_W] = tile_x_table[0+:XY_W];
  assign req_flit[`EUF_HF_SY_LSB+:XY_W] = tile_y_table[0+:XY_W];
  assign req_flit[`EUF_V1_OP_LSB+:2] = access_write ? `EUF_V1_WR : `EUF_V1_RD;
  assign req_flit[`EUF_V1_ERR_BIT] = 1'b0;
  assign req_flit[`EUF_V1_ERR_BIT+1] = 1'b0;
  assign req_flit[`EUF_V1_ADDR_LSB+:8] = tile_offset;
  assign req_flit[`EUF_V1_DATA_LSB+:32] = access_write ? s_apb_pwdata : 32'd0;

  // VN1 RESPONSE
  wire rsp_take = v1_rsp_flit[`EUF_LF_VALID] & v1_rsp_flit[`EUF_LF_VN] & v1_rsp_flit[`EUF_LF_VC];
  wire [1:0] rsp_op = v1_rsp_flit[`EUF_LF_DATA+`EUF_V1_OP_LSB+:2];
  wire rsp_err = v1_rsp_flit[`EUF_LF_DATA+`EUF_V1_ERR_BIT];
  wire [31:0] rsp_data = v1_rsp_flit[`EUF_LF_DATA+`EUF_V1_DATA_LSB+:32];
  wire rsp_op_ok = (rsp_op == (write_reg ? `EUF_V1_WRRSP : `EUF_V1_RDRSP));
  wire rsp_done = busy_reg & ~req_valid_reg & rsp_take;

  // APB RESPONSE AND VN1 MASTER
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg     <= 1'b0;
      pslverr_reg    <= 1'b0;
      prdata_reg     <= 32'd0;
      busy_reg       <= 1'b0;
      write_reg      <= 1'b0;
      req_valid_reg  <= 1'b0;
      req_data_reg   <= {V1_W{1'b0}};
      rsp_credit_reg <= 1'b0;
    end else begin
      pready_reg     <= 1'b1;
      pslverr_reg    <= 1'b0;
      prdata_reg     <= 32'd0;
      rsp_credit_reg <= rsp_take;

      if (tile_forward) begin
        busy_reg      <= 1'b1;
        write_reg     <= access_write;
        req_valid_reg <= 1'b1;
        req_data_reg  <= req_flit;
        pready_reg    <= 1'b0;
      end else if (start) begin
        pslverr_reg <= local_err;
        prdata_reg  <= local_err ? 32'd0 : local_rdata;
      end else if (busy_reg) begin
        if (req_valid_reg & v1_req_ready) begin
          req_valid_reg <= 1'b0;
        end
        if (rsp_done) begin
          busy_reg    <= 1'b0;
          pslverr_reg <= rsp_err | ~rsp_op_ok;
          prdata_reg  <= (write_reg | rsp_err) ? 32'd0 : rsp_data;
        end else begin
          pready_reg <= 1'b0;
        end
      end
    end
  end

  // OUTPUTS
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pslverr_reg;
  assign irq           = irq_reg;
  assign cfg_bus       = cfg_bus_reg;
  assign commit_req    = commit_req_reg;
  assign halt_req      = halt_req_reg;
  assign v1_req_valid  = req_valid_reg;
  assign v1_req_data   = req_data_reg;
  assign v1_rsp_credit = rsp_credit_reg;

endmodule
