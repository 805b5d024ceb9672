// Per-tile register target for the counters, the schedule window and the channel table over VN1.
`include "euf_defs.vh"

module euf_tgt #(
    parameter P = 16,
    parameter TILE = 0,
    parameter FLIT_W = 256,
    parameter HAS_BF = 0
) (
    input wire clk,
    input wire rst_n,

    // VN1 REQUESTS FROM THE ROUTER
    // verilator lint_off UNUSEDSIGNAL
    // The tile passes only VN1 VC0 flits here, so the VN, VC and end bits and the flit bits
    // above the VN1 fields carry nothing for the target.
    input  wire [`EUF_LF_CTRL_W+FLIT_W-1:0] v1_req_flit,
    // verilator lint_on UNUSEDSIGNAL
    output wire                             v1_req_credit,

    // VN1 RESPONSES TO THE INJECTOR
    output wire                 v1_rsp_valid,
    output wire [`EUF_V1_W-1:0] v1_rsp_data,
    input  wire                 v1_rsp_ready,

    // EVENTS
    input wire [ `EUF_EV_W-1:0] ev,
    input wire [           2:0] hops,
    input wire [           2:0] bypass,
    input wire [           4:0] masked_inc,
    input wire [`EUF_SAT_W-1:0] sat_inc,

    // BEAMFORMER EVENTS
    input wire [2:0] fork_inc,      // forking heads written this cycle
    // verilator lint_off UNUSEDSIGNAL
    // Only BF_TILE counts the beamformer port, so the other tiles leave these inputs unread.
    input wire       ev_bf_block,
    input wire       ev_bf_drop,
    input wire [4:0] bf_masked_inc,
    // verilator lint_on UNUSEDSIGNAL

    // SCHEDULE WINDOW
    output wire                                        sched_wr_en,
    output wire [                 `EUF_CELL_IDX_W-1:0] sched_wr_idx,
    output wire [                 `EUF_CELL_IDX_W-1:0] sched_wr_val,
    input  wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_shadow,
    input  wire [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_active,

    // CHANNEL TABLE
    output wire        tbl_req_valid,
    output wire        tbl_req_write,
    output wire        tbl_req_entry,
    output wire [31:0] tbl_req_wdata,
    input  wire        tbl_rsp_valid,
    input  wire [31:0] tbl_rsp_rdata,

    output wire [`EUF_IRQ_W-1:0] ev_irq
);

  localparam V1_W = `EUF_V1_W;
  localparam XY_W = `EUF_XY_W;
  localparam J_W = `EUF_CELL_IDX_W;
  localparam CNT_W = 32;
  localparam MESH_X = (P >= 16) ? 4 : 2;
  localparam integer TILE_X_I = TILE % MESH_X;
  localparam integer TILE_Y_I = TILE / MESH_X;
  localparam [XY_W-1:0] TILE_X = TILE_X_I[XY_W-1:0];
  localparam [XY_W-1:0] TILE_Y = TILE_Y_I[XY_W-1:0];

  // COUNTER INDEX, word offset in the window
  localparam [7:0] W_SENT = `EUF_TA_CELLS_SENT >> 2;
  localparam [3:0] C_SENT = W_SENT[3:0];
  localparam [7:0] W_RECV = `EUF_TA_CELLS_RECV >> 2;
  localparam [3:0] C_RECV = W_RECV[3:0];
  localparam [7:0] W_BYPASS = `EUF_TA_BYPASS >> 2;
  localparam [3:0] C_BYPASS = W_BYPASS[3:0];
  localparam [7:0] W_HOPS = `EUF_TA_HOPS >> 2;
  localparam [3:0] C_HOPS = W_HOPS[3:0];
  localparam [7:0] W_LATE = `EUF_TA_LATE >> 2;
  localparam [3:0] C_LATE = W_LATE[3:0];
  localparam [7:0] W_OVERFLOW = `EUF_TA_OVERFLOW >> 2;
  localparam [3:0] C_OVERFLOW = W_OVERFLOW[3:0];
  localparam [7:0] W_MASKED = `EUF_TA_MASKED >> 2;
  localparam [3:0] C_MASKED = W_MASKED[3:0];
  localparam [7:0] W_GAP = `EUF_TA_GAP >> 2;
  localparam [3:0] C_GAP = W_GAP[3:0];
  localparam [7:0] W_DUP = `EUF_TA_DUP >> 2;
  localparam [3:0] C_DUP = W_DUP[3:0];
  localparam [7:0] W_HDR_ERR = `EUF_TA_HDR_ERR >> 2;
  localparam [3:0] C_HDR_ERR = W_HDR_ERR[3:0];
  localparam [7:0] W_LINK_DOWN = `EUF_TA_LINK_DOWN >> 2;
  localparam [3:0] C_LINK_DOWN = W_LINK_DOWN[3:0];
  localparam [7:0] W_LATE_CELL = `EUF_TA_LATE_CELL >> 2;
  localparam [3:0] C_LATE_CELL = W_LATE_CELL[3:0];
  localparam [7:0] W_LEN_ERR = `EUF_TA_LEN_ERR >> 2;
  localparam [3:0] C_LEN_ERR = W_LEN_ERR[3:0];
  localparam [7:0] W_DETECTED = `EUF_TA_DETECTED >> 2;
  localparam [3:0] C_DETECTED = W_DETECTED[3:0];
  localparam [7:0] W_FORCED = `EUF_TA_FORCED >> 2;
  localparam [3:0] C_FORCED = W_FORCED[3:0];
  localparam [7:0] W_SATURATED = `EUF_TA_SATURATED >> 2;
  localparam [3:0] C_SATURATED = W_SATURATED[3:0];
  localparam integer NUM_CNT = {28'd0, C_SATURATED} + 32'd1;
  localparam INC_W = `EUF_SAT_W;

  // WINDOW REGIONS, by address bits [7:6]
  localparam [7:0] BASE_CNT = `EUF_TA_CELLS_SENT;
  localparam [7:0] BASE_SCHED = `EUF_TA_SCHED;
  localparam [7:0] BASE_ACT = `EUF_TA_SCHED_ACT;
  localparam [7:0] CNT_END = `EUF_TA_SATURATED + 8'd4;
  localparam [7:0] BF_CNT_BASE = `EUF_TA_FORKS;
  localparam [7:0] BF_CNT_END = `EUF_TA_BF_MASKED + 8'd4;
  localparam [7:0] W_FORKS = `EUF_TA_FORKS >> 2;
  localparam [3:0] C_FORKS = W_FORKS[3:0];
  localparam [7:0] W_BF_BLOCKS = `EUF_TA_BF_BLOCKS >> 2;
  localparam [3:0] C_BF_BLOCKS = W_BF_BLOCKS[3:0];
  localparam [7:0] W_BF_DROPPED = `EUF_TA_BF_DROPPED >> 2;
  localparam [3:0] C_BF_DROPPED = W_BF_DROPPED[3:0];
  localparam [7:0] W_BF_MASKED = `EUF_TA_BF_MASKED >> 2;
  localparam [3:0] C_BF_MASKED = W_BF_MASKED[3:0];

  // REQUEST BUFFER
  // Two entries match the two VN1 credits of the local output, so the target always sinks.
  wire req_take = v1_req_flit[`EUF_LF_VALID];
  wire [V1_W-1:0] req_in = v1_req_flit[`EUF_LF_DATA+:V1_W];
  wire buf_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The request's own destination and error bits carry nothing here, and the buffer's ready
  // is watched only by the bound checker.
  wire [V1_W-1:0] buf_data;
  wire buf_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire buf_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // The fill level is not needed, and buf_ready is only watched by the checker.
  euf_fifo #(
      .WIDTH(V1_W),
      .DEPTH(`EUF_VN1_DEPTH)
  ) u_req_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(req_take),
      .wr_ready(buf_ready),
      .wr_data (req_in),
      .rd_valid(buf_valid),
      .rd_ready(buf_pop),
      .rd_data (buf_data),
      .count   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // REQUEST DECODE
  wire [1:0] req_op = buf_data[`EUF_V1_OP_LSB+:2];
  wire [7:0] req_addr = buf_data[`EUF_V1_ADDR_LSB+:8];
  wire [J_W-1:0] req_wval = buf_data[`EUF_V1_DATA_LSB+:J_W];
  wire [XY_W-1:0] req_sx = buf_data[`EUF_HF_SX_LSB+:XY_W];
  wire [XY_W-1:0] req_sy = buf_data[`EUF_HF_SY_LSB+:XY_W];
  wire [3:0] req_word = req_addr[5:2];
  wire [1:0] req_region = req_addr[7:6];

  wire op_rd = (req_op == `EUF_V1_RD);
  wire op_wr = (req_op == `EUF_V1_WR);
  wire aligned = (req_addr[1:0] == 2'b00);
  wire hit_cnt = aligned & (req_region == BASE_CNT[7:6]) & (req_addr < CNT_END);
  wire hit_sched = aligned & (req_region == BASE_SCHED[7:6]);
  wire hit_act = aligned & (req_region == BASE_ACT[7:6]);
  wire hit_index = (req_addr == `EUF_TA_RFI_INDEX);
  wire hit_entry = (req_addr == `EUF_TA_RFI_ENTRY);
  wire hit_table = hit_index | hit_entry;
  wire hit_bf = aligned & (req_addr >= BF_CNT_BASE) & (req_addr < BF_CNT_END);
  wire hit_any = hit_cnt | hit_sched | hit_act | hit_table | hit_bf;
  wire req_err = ~hit_any | (op_wr & ~(hit_sched | hit_table)) | ~(op_rd | op_wr);

  // RESPONSE REGISTER
  // A shadow write blocks the next pop for one cycle, so a read that follows it sees the
  // injector's updated table. A channel table access holds the pop until the table answers.
  reg rsp_valid_reg;
  reg [V1_W-1:0] rsp_data_reg;
  reg credit_reg;
  reg sched_wr_en_reg;
  reg [J_W-1:0] sched_wr_idx_reg;
  reg [J_W-1:0] sched_wr_val_reg;
  reg tbl_wait_reg;
  reg tbl_req_valid_reg;
  reg tbl_req_write_reg;
  reg tbl_req_entry_reg;
  reg [31:0] tbl_req_wdata_reg;

  assign buf_pop = buf_valid & (~rsp_valid_reg | v1_rsp_ready) & ~sched_wr_en_reg & ~tbl_wait_reg;
  wire sched_write = buf_pop & op_wr & hit_sched;
  wire table_access = buf_pop & (op_rd | op_wr) & hit_table;

  // COUNTERS
  reg [CNT_W-1:0] cnt_reg[0:NUM_CNT-1];
  reg [INC_W-1:0] cnt_inc[0:NUM_CNT-1];
  integer i;

  always @(*) begin
    for (i = 0; i < NUM_CNT; i = i + 1) begin
      cnt_inc[i] = {INC_W{1'b0}};
    end
    cnt_inc[C_SENT]      = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_CELL_SENT]};
    cnt_inc[C_RECV]      = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_CELL_RECV]};
    cnt_inc[C_BYPASS]    = {{(INC_W - 3) {1'b0}}, bypass};
    cnt_inc[C_HOPS]      = {{(INC_W - 3) {1'b0}}, hops};
    cnt_inc[C_LATE]      = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_LATE]};
    cnt_inc[C_OVERFLOW]  = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_OVERFLOW]};
    cnt_inc[C_MASKED]    = {{(INC_W - 5) {1'b0}}, masked_inc};
    cnt_inc[C_GAP]       = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_GAP]};
    cnt_inc[C_DUP]       = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_DUP]};
    cnt_inc[C_HDR_ERR]   = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_HDR_ERR]};
    cnt_inc[C_LINK_DOWN] = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_LINK_DOWN]};
    cnt_inc[C_LATE_CELL] = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_LATE_CELL]};
    cnt_inc[C_LEN_ERR]   = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_LEN_ERR]};
    cnt_inc[C_DETECTED]  = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_DETECTED]};
    cnt_inc[C_FORCED]    = {{(INC_W - 1) {1'b0}}, ev[`EUF_EV_FORCED]};
    cnt_inc[C_SATURATED] = sat_inc;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CNT; i = i + 1) begin
        cnt_reg[i] <= {CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_CNT; i = i + 1) begin
        cnt_reg[i] <= cnt_reg[i] + {{(CNT_W - INC_W) {1'b0}}, cnt_inc[i]};
      end
    end
  end

  // READ DATA
  reg [CNT_W-1:0] cnt_rdata;
  always @(*) begin
    case (req_word)
      C_SENT:      cnt_rdata = cnt_reg[C_SENT];
      C_RECV:      cnt_rdata = cnt_reg[C_RECV];
      C_BYPASS:    cnt_rdata = cnt_reg[C_BYPASS];
      C_HOPS:      cnt_rdata = cnt_reg[C_HOPS];
      C_LATE:      cnt_rdata = cnt_reg[C_LATE];
      C_OVERFLOW:  cnt_rdata = cnt_reg[C_OVERFLOW];
      C_MASKED:    cnt_rdata = cnt_reg[C_MASKED];
      C_GAP:       cnt_rdata = cnt_reg[C_GAP];
      C_DUP:       cnt_rdata = cnt_reg[C_DUP];
      C_HDR_ERR:   cnt_rdata = cnt_reg[C_HDR_ERR];
      C_LINK_DOWN: cnt_rdata = cnt_reg[C_LINK_DOWN];
      C_LATE_CELL: cnt_rdata = cnt_reg[C_LATE_CELL];
      C_LEN_ERR:   cnt_rdata = cnt_reg[C_LEN_ERR];
      C_DETECTED:  cnt_rdata = cnt_reg[C_DETECTED];
      C_FORCED:    cnt_rdata = cnt_reg[C_FORCED];
      C_SATURATED: cnt_rdata = cnt_reg[C_SATURATED];
      default:     cnt_rdata = {CNT_W{1'b0}};
    endcase
  end

  // BEAMFORMER COUNTERS
  // FORKS counts at every tile. The port counters exist only at BF_TILE and read zero elsewhere.
  reg  [CNT_W-1:0] forks_reg;
  wire [CNT_W-1:0] bf_blocks;
  wire [CNT_W-1:0] bf_dropped;
  wire [CNT_W-1:0] bf_masked;

  always @(posedge clk) begin
    if (!rst_n) begin
      forks_reg <= {CNT_W{1'b0}};
    end else begin
      forks_reg <= forks_reg + {{(CNT_W - 3) {1'b0}}, fork_inc};
    end
  end

  generate
    if (HAS_BF != 0) begin : gen_bf_cnt
      reg [CNT_W-1:0] bf_blocks_reg;
      reg [CNT_W-1:0] bf_dropped_reg;
      reg [CNT_W-1:0] bf_masked_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          bf_blocks_reg  <= {CNT_W{1'b0}};
          bf_dropped_reg <= {CNT_W{1'b0}};
          bf_masked_reg  <= {CNT_W{1'b0}};
        end else begin
          if (ev_bf_block) begin
            bf_blocks_reg <= bf_blocks_reg + 1'b1;
          end
          if (ev_bf_drop) begin
            bf_dropped_reg <= bf_dropped_reg + 1'b1;
          end
          bf_masked_reg <= bf_masked_reg + {{(CNT_W - 5) {1'b0}}, bf_masked_inc};
        end
      end

      assign bf_blocks  = bf_blocks_reg;
      assign bf_dropped = bf_dropped_reg;
      assign bf_masked  = bf_masked_reg;
    end else begin : gen_no_bf_cnt
      assign bf_blocks  = {CNT_W{1'b0}};
      assign bf_dropped = {CNT_W{1'b0}};
      assign bf_masked  = {CNT_W{1'b0}};
    end
  endgenerate

  reg [CNT_W-1:0] bf_rdata;
  always @(*) begin
    case (req_word)
      C_FORKS:      bf_rdata = forks_reg;
      C_BF_BLOCKS:  bf_rdata = bf_blocks;
      C_BF_DROPPED: bf_rdata = bf_dropped;
      C_BF_MASKED:  bf_rdata = bf_masked;
      default:      bf_rdata = {CNT_W{1'b0}};
    endcase
  end

  reg [31:0] rdata;
  always @(*) begin
    rdata = 32'd0;
    if (op_rd & hit_cnt) begin
      rdata = cnt_rdata;
    end else if (op_rd & hit_bf) begin
      rdata = bf_rdata;
    end else if (op_rd & hit_sched) begin
      rdata[J_W-1:0] = sched_shadow[req_word*J_W+:J_W];
    end else if (op_rd & hit_act) begin
      rdata[J_W-1:0] = sched_active[req_word*J_W+:J_W];
    end
  end

  // RESPONSE FLIT
  reg [V1_W-1:0] rsp_next;
  always @(*) begin
    rsp_next = {V1_W{1'b0}};
    rsp_next[`EUF_HF_DX_LSB+:XY_W] = req_sx;
    rsp_next[`EUF_HF_DY_LSB+:XY_W] = req_sy;
    rsp_next[`EUF_HF_SX_LSB+:XY_W] = TILE_X;
    rsp_next[`EUF_HF_SY_LSB+:XY_W] = TILE_Y;
    rsp_next[`EUF_V1_OP_LSB+:2] = op_wr ? `EUF_V1_WRRSP : `EUF_V1_RDRSP;
    rsp_next[`EUF_V1_ERR_BIT] = req_err;
    rsp_next[`EUF_V1_ADDR_LSB+:8] = req_addr;
    rsp_next[`EUF_V1_DATA_LSB+:32] = rdata;
  end

  // The response of a table access is held back until the table answers, with its read data.
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (buf_pop & ~table_access) begin
      rsp_valid_reg <= 1'b1;
    end else if (tbl_wait_reg & tbl_rsp_valid) begin
      rsp_valid_reg <= 1'b1;
    end else if (v1_rsp_ready) begin
      rsp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (buf_pop) begin
      rsp_data_reg <= rsp_next;
    end else if (tbl_wait_reg & tbl_rsp_valid) begin
      rsp_data_reg[`EUF_V1_DATA_LSB+:32] <= tbl_rsp_rdata;
    end
  end

  // TABLE REQUEST
  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_wait_reg      <= 1'b0;
      tbl_req_valid_reg <= 1'b0;
    end else begin
      tbl_req_valid_reg <= table_access;
      if (table_access) begin
        tbl_wait_reg <= 1'b1;
      end else if (tbl_rsp_valid) begin
        tbl_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (table_access) begin
      tbl_req_write_reg <= op_wr;
      tbl_req_entry_reg <= hit_entry;
      tbl_req_wdata_reg <= op_wr ? buf_data[`EUF_V1_DATA_LSB+:32] : 32'd0;
    end
  end

  // CREDIT AND SHADOW WRITE
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg      <= 1'b0;
      sched_wr_en_reg <= 1'b0;
    end else begin
      credit_reg      <= buf_pop;
      sched_wr_en_reg <= sched_write;
    end
  end

  always @(posedge clk) begin
    if (sched_write) begin
      sched_wr_idx_reg <= req_word;
      sched_wr_val_reg <= req_wval;
    end
  end

  // INTERRUPT EVENTS
  reg [`EUF_IRQ_W-1:0] ev_irq_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_irq_reg <= {`EUF_IRQ_W{1'b0}};
    end else begin
      ev_irq_reg <= {`EUF_IRQ_W{1'b0}};
      ev_irq_reg[`EUF_IRQ_LATE] <= ev[`EUF_EV_LATE];
      ev_irq_reg[`EUF_IRQ_OVERFLOW] <= ev[`EUF_EV_OVERFLOW];
      ev_irq_reg[`EUF_IRQ_MASKED] <= |masked_inc;
      ev_irq_reg[`EUF_IRQ_HDR_ERR] <= ev[`EUF_EV_HDR_ERR];
      ev_irq_reg[`EUF_IRQ_LINK_DOWN] <= ev[`EUF_EV_LINK_DOWN];
      ev_irq_reg[`EUF_IRQ_RFI] <= ev[`EUF_EV_DETECTED] | ev[`EUF_EV_FORCED];
      ev_irq_reg[`EUF_IRQ_BF_DROP] <= (HAS_BF != 0) & ev_bf_drop;
    end
  end

  // OUTPUTS
  assign v1_req_credit = credit_reg;
  assign v1_rsp_valid = rsp_valid_reg;
  assign v1_rsp_data = rsp_data_reg;
  assign sched_wr_en = sched_wr_en_reg;
  assign sched_wr_idx = sched_wr_idx_reg;
  assign sched_wr_val = sched_wr_val_reg;
  assign tbl_req_valid = tbl_req_valid_reg;
  assign tbl_req_write = tbl_req_write_reg;
  assign tbl_req_entry = tbl_req_entry_reg;
  assign tbl_req_wdata = tbl_req_wdata_reg;
  assign ev_irq = ev_irq_reg;

endmodule
