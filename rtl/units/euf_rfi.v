// Power detector, block accumulators, channel table and the flag decision of a released block.
`include "euf_defs.vh"

module euf_rfi #(
    parameter P = 16,
    /* verilator lint_off UNUSEDPARAM */
    parameter TILE = 0,  // keeps the parameter list of the tile units alike
    /* verilator lint_on UNUSEDPARAM */
    parameter FLIT_W = 256
) (
    input wire clk,
    input wire rst_n,

    // power detector taps of the ejector
    input wire              pd_valid,
    input wire              pd_vc,
    input wire              pd_first,
    input wire              pd_fmt,
    input wire [FLIT_W-1:0] pd_data,
    input wire              pd_done,
    input wire              pd_keep,
    input wire              pd_done_vc,
    input wire [       3:0] pd_idx,
    input wire [       2:0] pd_blk,
    input wire              pd_alloc,
    input wire [       3:0] pd_alloc_idx,

    // released block
    input wire                   rel_fire,
    input wire [            3:0] rel_idx,
    input wire [            2:0] rel_blk,
    input wire [`EUF_CHAN_W-1:0] rel_chan,
    input wire [          P-1:0] rel_mask,
    input wire                   rel_detect,

    // decision, EUF_DEC_DELAY cycles after the release
    output wire        dec_valid,
    output wire        dec_flag,
    output wire [15:0] dec_gain,

    // table access from the tile window
    input  wire        tbl_req_valid,
    input  wire        tbl_req_write,
    input  wire        tbl_req_entry,
    input  wire [31:0] tbl_req_wdata,
    output wire        tbl_rsp_valid,
    output wire [31:0] tbl_rsp_rdata,

    output wire ev_detected,
    output wire ev_forced,
    output wire busy
);

  localparam VCS = 2;
  localparam ROUNDS = 16;
  localparam RIDX_W = 4;
  localparam BLK_W = 3;
  localparam LOG2P = $clog2(P);
  localparam BLOCKS = 32 / P;  // blocks of a round at E = P/2
  localparam SEL_W = $clog2(BLOCKS);
  localparam ENTRY_W = RIDX_W + SEL_W;
  localparam ENTRIES = ROUNDS * BLOCKS;
  localparam [BLK_W:0] BLOCKS_C = BLOCKS[BLK_W:0];
  localparam ACC_W = `EUF_RFI_POWER_W;
  localparam DEPTH = 16384 / P;
  localparam IDX_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(P + 1);
  localparam THR_W = `EUF_RT_THR_W;
  localparam GAIN_W = `EUF_RT_GAIN_W;
  localparam SHIFT = `EUF_RT_THR_SHIFT;

  // A byte's square is at most 2^14 and a pair's 2^15.
  localparam BYTES = FLIT_W / 8;
  localparam PAIRS = BYTES / 2;
  localparam HALF = PAIRS / 2;
  localparam SQUARE_W = 15;
  localparam PAIR_W = 16;
  localparam HALF_W = PAIR_W + $clog2(HALF);
  localparam CELL_SUM_W = PAIR_W + $clog2(PAIRS) + $clog2(`EUF_CELL_FLITS);
  localparam [31:0] DEFAULT = `EUF_RT_DEFAULT;

  // SQUARES
  // A square is never negative, so its sign bit is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SQUARE_W-1:0] square8;
    input signed [7:0] x;
    reg signed [15:0] product;
    begin
      product = x * x;
      square8 = product[SQUARE_W-1:0];
    end
  endfunction

  function [6:0] square4;
    input signed [3:0] x;
    reg signed [7:0] product;
    begin
      product = x * x;
      square4 = product[6:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [COUNT_W-1:0] count_ones;
    input [P-1:0] bits;
    integer i;
    begin
      count_ones = {COUNT_W{1'b0}};
      for (i = 0; i < P; i = i + 1) begin
        count_ones = count_ones + {{(COUNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  // TREE STAGE 1
  // The flit is isolated while pd_valid is low, so the squares do not follow the ring's data.
  wire [FLIT_W-1:0] iso_data = pd_data & {FLIT_W{pd_valid}};
  wire [SQUARE_W*BYTES-1:0] byte_power;
  wire [PAIR_W*PAIRS-1:0] pair_power;

  genvar b;
  generate
    for (b = 0; b < BYTES; b = b + 1) begin : g_byte
      wire [7:0] component = iso_data[8*b+:8];
      wire [7:0] nibbles = {1'b0, square4(component[7:4])} + {1'b0, square4(component[3:0])};
      assign byte_power[SQUARE_W*b+:SQUARE_W] = pd_fmt ? {{(SQUARE_W - 8) {1'b0}}, nibbles} : square8(
          component
      );
    end
    for (b = 0; b < PAIRS; b = b + 1) begin : g_pair
      assign pair_power[PAIR_W*b+:PAIR_W] = {1'b0, byte_power[SQUARE_W*2*b+:SQUARE_W]} + {1'b0, byte_power[SQUARE_W*(2*b+1)+:SQUARE_W]};
    end
  endgenerate

  reg s1_valid_reg;
  reg s1_vc_reg;
  reg s1_first_reg;
  reg [PAIR_W*PAIRS-1:0] s1_pair_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= pd_valid;
    end
  end

  always @(posedge clk) begin
    if (pd_valid) begin
      s1_vc_reg    <= pd_vc;
      s1_first_reg <= pd_first;
      s1_pair_reg  <= pair_power;
    end
  end

  // TREE STAGE 2
  // Each half of the pairs is summed by a balanced tree in heap order, leaves last.
  wire [HALF_W*2-1:0] half_power;

  genvar h, n;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      wire [HALF_W-1:0] node[0:2*HALF-2];
      for (n = 0; n < HALF; n = n + 1) begin : g_leaf
        assign node[HALF-1+n] = {
          {(HALF_W - PAIR_W) {1'b0}}, s1_pair_reg[PAIR_W*(h*HALF+n)+:PAIR_W]
        };
      end
      for (n = 0; n < HALF - 1; n = n + 1) begin : g_node
        assign node[n] = node[2*n+1] + node[2*n+2];
      end
      assign half_power[HALF_W*h+:HALF_W] = node[0];
    end
  endgenerate

  reg s2_valid_reg;
  reg s2_vc_reg;
  reg s2_first_reg;
  reg [HALF_W*2-1:0] s2_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_vc_reg    <= s1_vc_reg;
      s2_first_reg <= s1_first_reg;
      s2_half_reg  <= half_power;
    end
  end

  // TREE STAGE 3, CELL SUMS PER VC
  // A VC's sum restarts with flit 0 of a cell and after the cell's fill decision, so a cell with
  // no flits in the tree adds zero.
  wire [CELL_SUM_W-1:0] flit_low = {{(CELL_SUM_W - HALF_W) {1'b0}}, s2_half_reg[0+:HALF_W]};
  wire [CELL_SUM_W-1:0] flit_high = {{(CELL_SUM_W - HALF_W) {1'b0}}, s2_half_reg[HALF_W+:HALF_W]};

  reg [CELL_SUM_W-1:0] cell_sum_reg[0:VCS-1];
  reg [VCS-1:0] cell_open_reg;

  integer v;
  always @(posedge clk) begin
    if (!rst_n) begin
      cell_open_reg <= {VCS{1'b0}};
      for (v = 0; v < VCS; v = v + 1) begin
        cell_sum_reg[v] <= {CELL_SUM_W{1'b0}};
      end
    end else begin
      for (v = 0; v < VCS; v = v + 1) begin
        if (s2_valid_reg && (s2_vc_reg == v[0])) begin
          cell_open_reg[v] <= 1'b1;
          if (s2_first_reg || (pd_done && (pd_done_vc == v[0]))) begin
            cell_sum_reg[v] <= flit_low + flit_high;
          end else begin
            cell_sum_reg[v] <= cell_sum_reg[v] + flit_low + flit_high;
          end
        end else if (pd_done && (pd_done_vc == v[0])) begin
          cell_open_reg[v] <= 1'b0;
          cell_sum_reg[v]  <= {CELL_SUM_W{1'b0}};
        end
      end
    end
  end

  // BLOCK ACCUMULATORS
  // Entry {idx, blk}. An allocation and an addition never meet on one entry, because the
  // ejector allocates an entry only after every block of its old round is released, and a
  // release drops the kept bit of that block's cells.
  // A kept cell's sum is registered with its entry in one-hot form and added one cycle later.
  // Every entry has its own adder, so each enable is one register bit. The sum is held in one
  // copy per round index, and each copy feeds only the adders of its own blocks, which keeps
  // the fan-out of the sum low. The upper half of each sum is formed for both carries of the
  // lower half.
  // The allocation's clear is registered and acts one cycle late, to keep the ejector's room
  // check off the accumulator enables. An add in that cycle then starts the entry afresh, so the
  // sums match an immediate clear.
  localparam LOW_W = ACC_W / 2;
  localparam HIGH_W = ACC_W - LOW_W;

  reg [ACC_W-1:0] acc_reg[0:ENTRIES-1];
  reg add_valid_reg;
  reg [ENTRIES-1:0] add_hot_reg;  // entry of the pending add, zero without one
  reg [CELL_SUM_W-1:0] add_power_reg[0:ROUNDS-1];
  reg clear_valid_reg;
  reg [RIDX_W-1:0] clear_idx_reg;

  wire add_valid = pd_done & pd_keep & ({1'b0, pd_blk} < BLOCKS_C);
  wire [ENTRY_W-1:0] add_entry = {pd_idx, pd_blk[SEL_W-1:0]};
  wire [CELL_SUM_W-1:0] add_sum = cell_sum_reg[pd_done_vc];

  // accumulator adders and release selects
  wire [ACC_W-1:0] acc_add[0:ENTRIES-1];  // the pending sum of the entry's round index
  wire [ACC_W-1:0] acc_sum[0:ENTRIES-1];
  wire [ENTRIES-1:0] rel_hot;

  genvar a;
  generate
    for (a = 0; a < ENTRIES; a = a + 1) begin : g_acc
      localparam integer ENTRY_IDX_I = a >> SEL_W;
      localparam integer ENTRY_BLK_I = a % BLOCKS;
      localparam [RIDX_W-1:0] ENTRY_IDX = ENTRY_IDX_I[RIDX_W-1:0];
      localparam [BLK_W-1:0] ENTRY_BLK = ENTRY_BLK_I[BLK_W-1:0];

      wire [ACC_W-1:0] stored = acc_reg[a];
      wire [ACC_W-1:0] power = {{(ACC_W - CELL_SUM_W) {1'b0}}, add_power_reg[ENTRY_IDX]};

      wire [LOW_W:0] low = {1'b0, stored[LOW_W-1:0]} + {1'b0, power[LOW_W-1:0]};
      wire [HIGH_W-1:0] high = stored[ACC_W-1:LOW_W] + power[ACC_W-1:LOW_W];
      wire [HIGH_W-1:0] high_carry = stored[ACC_W-1:LOW_W] + power[ACC_W-1:LOW_W] +
          {{(HIGH_W - 1) {1'b0}}, 1'b1};

      assign acc_add[a] = power;
      assign acc_sum[a] = {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};
      assign rel_hot[a] = rel_fire & (rel_idx == ENTRY_IDX) & (rel_blk == ENTRY_BLK);
    end
  endgenerate

  integer e;
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      add_valid_reg   <= 1'b0;
      add_hot_reg     <= {ENTRIES{1'b0}};
      clear_valid_reg <= 1'b0;
      clear_idx_reg   <= {RIDX_W{1'b0}};
    end else begin
      add_valid_reg <= add_valid;
      for (e = 0; e < ENTRIES; e = e + 1) begin
        add_hot_reg[e] <= add_valid & (add_entry == e[ENTRY_W-1:0]);
      end

      clear_valid_reg <= pd_alloc;
      if (pd_alloc) begin
        clear_idx_reg <= pd_alloc_idx;
      end
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < ROUNDS; r = r + 1) begin
      if (add_valid && (pd_idx == r[RIDX_W-1:0])) begin
        add_power_reg[r] <= add_sum;
      end
    end
  end

  // An add that meets the late clear on its entry is of a cell done in the allocation cycle,
  // which an immediate clear would have kept, so the entry takes that sum alone.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        acc_reg[e] <= {ACC_W{1'b0}};
      end
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (clear_valid_reg && (clear_idx_reg == e[ENTRY_W-1:SEL_W])) begin
          acc_reg[e] <= add_hot_reg[e] ? acc_add[e] : {ACC_W{1'b0}};
        end else if (add_hot_reg[e]) begin
          acc_reg[e] <= acc_sum[e];
        end
      end
    end
  end

  // CHANNEL TABLE
  // A release reads its entry in the release cycle and has the port. A request waits for a
  // cycle without a release.
  reg [DEPTH-1:0] written_reg;
  reg mark_valid_reg;  // the entry written in the last cycle, marked one cycle later
  reg [IDX_W-1:0] mark_index_reg;
  reg [IDX_W-1:0] index_reg;
  reg req_pending_reg;
  reg req_write_reg;
  reg req_entry_reg;
  reg [31:0] req_wdata_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the low bits of the channel select the tile
  wire [`EUF_CHAN_W-1:0] rel_chan_shifted = rel_chan >> (LOG2P - 1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IDX_W-1:0] rel_index = rel_chan_shifted[IDX_W-1:0];

  wire req_serve = req_pending_reg & ~(req_entry_reg & rel_fire);
  wire req_table = req_serve & req_entry_reg;
  wire req_table_write = req_table & req_write_reg;

  wire ram_en = rel_fire | req_table;
  wire ram_we = ~rel_fire & req_table_write;
  wire [IDX_W-1:0] ram_addr = rel_fire ? rel_index : index_reg;
  wire [31:0] ram_rdata;

  euf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(32)
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(req_wdata_reg),
      .rdata(ram_rdata)
  );

  // The written bit of an entry is set in the cycle after its RAM write, which keeps the release
  // decision off the enables of every written bit. A release that reads the entry in that cycle
  // reads its written bit one cycle later, after the set. A request reads a written bit two or
  // more cycles after a write, because a write moves the index on.
  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg     <= {DEPTH{1'b0}};
      mark_valid_reg  <= 1'b0;
      index_reg       <= {IDX_W{1'b0}};
      req_pending_reg <= 1'b0;
    end else begin
      if (tbl_req_valid) begin
        req_pending_reg <= 1'b1;
      end else if (req_serve) begin
        req_pending_reg <= 1'b0;
      end

      mark_valid_reg <= req_table_write;
      if (mark_valid_reg) begin
        written_reg[mark_index_reg] <= 1'b1;
      end
      if (req_table) begin
        index_reg <= index_reg + 1'b1;
      end else if (req_serve && req_write_reg) begin
        index_reg <= req_wdata_reg[IDX_W-1:0];
      end
    end
  end

  // The request fields and the marked index are read only under their valid bits, so they have
  // no reset.
  always @(posedge clk) begin
    if (req_table_write) begin
      mark_index_reg <= index_reg;
    end
  end

  always @(posedge clk) begin
    if (tbl_req_valid) begin
      req_write_reg <= tbl_req_write;
      req_entry_reg <= tbl_req_entry;
      req_wdata_reg <= tbl_req_wdata;
    end
  end

  // TABLE RESPONSE
  // One cycle for the RAM, one for the response register.
  reg access_valid_reg;
  reg access_read_reg;  // an entry read, whose data leaves the RAM this cycle
  reg access_written_reg;
  reg [IDX_W-1:0] access_index_reg;
  reg rsp_valid_reg;
  reg [31:0] rsp_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_valid_reg <= 1'b0;
      rsp_valid_reg    <= 1'b0;
      rsp_rdata_reg    <= 32'd0;
    end else begin
      access_valid_reg <= req_serve;
      rsp_valid_reg    <= access_valid_reg;
      if (access_valid_reg) begin
        if (access_read_reg) begin
          rsp_rdata_reg <= access_written_reg ? ram_rdata : DEFAULT;
        end else begin
          rsp_rdata_reg <= {{(32 - IDX_W) {1'b0}}, access_index_reg};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (req_serve) begin
      access_read_reg    <= req_entry_reg & ~req_write_reg;
      access_written_reg <= written_reg[index_reg];
      access_index_reg   <= (req_entry_reg | req_write_reg) ? {IDX_W{1'b0}} : index_reg;
    end
  end

  assign tbl_rsp_valid = rsp_valid_reg;
  assign tbl_rsp_rdata = rsp_rdata_reg;

  // DECISION
  // Cycle one latches the released entry in one-hot form, the table index and the source count
  // while the RAM reads the table entry. Cycle two reads the accumulator and the written bit,
  // forms thr x n and compares, and the result leaves from registers.
  // The accumulator is read in the cycle after the release, when the add of every cell judged
  // before the release has landed and no later add of the block can be kept, so the read needs
  // no bypass. A clear due in the release cycle has acted by then, and one due in the next cycle
  // acts after the read. The select compares the whole block index, so a block at or past the
  // round's accumulators selects none and reads zero. The written bit cannot change in the
  // release cycle, because the release holds the table port, and a mark due from a write in
  // the cycle before the release has landed when it is read.
  reg d1_valid_reg;
  reg d1_detect_reg;
  reg [IDX_W-1:0] d1_index_reg;
  reg [COUNT_W-1:0] d1_count_reg;
  reg [ENTRIES-1:0] d1_hot_reg;  // released entry, zero past the accumulators

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg <= 1'b0;
      d1_hot_reg   <= {ENTRIES{1'b0}};
    end else begin
      d1_valid_reg <= rel_fire;
      d1_hot_reg   <= rel_hot;
    end
  end

  always @(posedge clk) begin
    if (rel_fire) begin
      d1_detect_reg <= rel_detect;
      d1_index_reg  <= rel_index;
      d1_count_reg  <= count_ones(rel_mask);
    end
  end

  wire written = written_reg[d1_index_reg];

  // block power
  /* verilator lint_off UNUSEDSIGNAL */  // power below one threshold unit
  reg [ACC_W-1:0] block_power;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    block_power = {ACC_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      block_power = block_power | (acc_reg[e] & {ACC_W{d1_hot_reg[e]}});
    end
  end

  // Pw >= thr x n x 64 holds exactly when Pw / 64, rounded down, reaches thr x n. The written
  // bit gates the result rather than the RAM data, to keep it off the compare rows.
  wire [ACC_W-SHIFT-1:0] block_units = block_power[ACC_W-1:SHIFT];
  wire [THR_W-1:0] thr = ram_rdata[`EUF_RT_THR_LSB+:THR_W];
  wire force_flag = written & ram_rdata[`EUF_RT_FORCE_BIT];
  wire [GAIN_W-1:0] gain = written ? ram_rdata[`EUF_RT_GAIN_LSB+:GAIN_W] :
      DEFAULT[`EUF_RT_GAIN_LSB+:GAIN_W];

  // COMPARE
  // The power less thr x n is summed in carry-save form, one negated row thr << k for every bit
  // k of n, and only its sign is propagated, because a multiplier and a comparator in series
  // left this stage at the limit of the clock in the array. Each negated row lacks a one, and
  // the carry vector starts with the count of rows to supply them.
  localparam CMP_W = ACC_W - SHIFT + 1;  // the power in threshold units and a sign
  localparam integer ROW_ONES_I = COUNT_W;
  localparam [CMP_W-1:0] ROW_ONES = ROW_ONES_I[CMP_W-1:0];

  wire [CMP_W-1:0] cmp_sum  [0:COUNT_W];
  wire [CMP_W-1:0] cmp_carry[0:COUNT_W];
  assign cmp_sum[0]   = {1'b0, block_units};
  assign cmp_carry[0] = ROW_ONES;

  genvar k;
  generate
    for (k = 0; k < COUNT_W; k = k + 1) begin : g_cmp
      wire [THR_W-1:0] part = thr & {THR_W{d1_count_reg[k]}};
      wire [CMP_W-1:0] row = ~({{(CMP_W - THR_W) {1'b0}}, part} << k);

      assign cmp_sum[k+1] = cmp_sum[k] ^ cmp_carry[k] ^ row;
      assign cmp_carry[k+1] = ((cmp_sum[k] & cmp_carry[k]) | (cmp_sum[k] & row) |
          (cmp_carry[k] & row)) << 1;
    end
  endgenerate

  wire [CMP_W-1:0] difference = cmp_sum[COUNT_W] + cmp_carry[COUNT_W];
  wire detected = d1_detect_reg & written & (thr != {THR_W{1'b0}}) &
      (d1_count_reg != {COUNT_W{1'b0}}) & ~difference[CMP_W-1];

  reg dec_valid_reg;
  reg dec_flag_reg;
  reg [GAIN_W-1:0] dec_gain_reg;
  reg ev_detected_reg;
  reg ev_forced_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_reg   <= 1'b0;
      dec_flag_reg    <= 1'b0;
      dec_gain_reg    <= {GAIN_W{1'b0}};
      ev_detected_reg <= 1'b0;
      ev_forced_reg   <= 1'b0;
    end else begin
      dec_valid_reg   <= d1_valid_reg;
      ev_detected_reg <= d1_valid_reg & detected;
      ev_forced_reg   <= d1_valid_reg & force_flag & ~detected;
      if (d1_valid_reg) begin
        dec_flag_reg <= detected | force_flag;
        dec_gain_reg <= gain;
      end
    end
  end

  assign dec_valid = dec_valid_reg;
  assign dec_flag = dec_flag_reg;
  assign dec_gain = dec_gain_reg;
  assign ev_detected = ev_detected_reg;
  assign ev_forced = ev_forced_reg;

  assign busy = s1_valid_reg | s2_valid_reg | (|cell_open_reg) | add_valid_reg | clear_valid_reg |
      req_pending_reg | access_valid_reg | rsp_valid_reg | d1_valid_reg | dec_valid_reg;

endmodule
