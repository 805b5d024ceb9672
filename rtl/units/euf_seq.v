// Output sequencer: turns released blocks into header and time-major beats toward the requantizer.
`include "euf_defs.vh"

module euf_seq #(
    parameter P = 16,
    parameter FLIT_W = 256,
    parameter CELL_W = 6,  // ring of 64 cells
    parameter EG_W = (FLIT_W > `EUF_AXIS_W) ? FLIT_W : `EUF_AXIS_W  // never below a header
) (
    input wire clk,
    input wire rst_n,

    // released blocks from the ejector
    input  wire                   rel_valid,
    output wire                   rel_ready,
    input  wire [     CELL_W-1:0] rel_base,
    input  wire                   rel_fmt,
    input  wire [            1:0] rel_src_code,
    input  wire                   rel_egr_code,
    input  wire [          P-1:0] rel_mask,
    input  wire [  `EUF_TS_W-1:0] rel_ts,
    input  wire [`EUF_CHAN_W-1:0] rel_chan,
    input  wire                   rel_rq,
    input  wire                   rel_zero,

    // decisions, in release order
    input wire                      dec_valid,
    input wire                      dec_flag,
    input wire [`EUF_RT_GAIN_W-1:0] dec_gain,

    // bank reads and cell frees
    output wire              rd_valid,
    input  wire              rd_ready,
    output wire [CELL_W-1:0] rd_cell,
    output wire [       1:0] rd_flit,
    input  wire [FLIT_W-1:0] rd_data,
    output wire              free_valid,
    output wire [       4:0] free_cells,

    // beats to the requantizer
    output wire                      eg_valid,
    input  wire                      eg_ready,
    output wire [          EG_W-1:0] eg_data,
    output wire                      eg_last,
    output wire                      eg_rq,
    output wire                      eg_zero,
    output wire [`EUF_RT_GAIN_W-1:0] eg_gain,

    output wire busy
);

  localparam BEAT_W = FLIT_W / 2;
  localparam GAIN_W = `EUF_RT_GAIN_W;
  localparam DESC_DEPTH = 4;
  localparam DPTR_W = 2;
  localparam DATA_DEPTH = 8;  // flits read ahead of the stream
  localparam DCNT_W = 4;
  localparam [4:0] START_FLITS = 5'd6;
  localparam MAX_SRCS = 16;
  localparam LOG2P = $clog2(P);
  localparam [2:0] LOG2P_C = LOG2P[2:0];
  localparam [DCNT_W-1:0] DATA_DEPTH_C = DATA_DEPTH;

  function [2:0] src_log2;
    input [1:0] code;
    begin
      if (code[1]) begin
        src_log2 = LOG2P_C - 3'd2;
      end else begin
        src_log2 = LOG2P_C - {2'b0, code[0]};
      end
    end
  endfunction

  // BLOCK QUEUE
  // One queue, two read pointers: the reader runs ahead into the next block while the emitter
  // still sends the current one.
  reg [CELL_W-1:0] desc_base_reg[0:DESC_DEPTH-1];
  reg [DESC_DEPTH-1:0] desc_fmt_reg;
  reg [1:0] desc_src_reg[0:DESC_DEPTH-1];
  reg [DESC_DEPTH-1:0] desc_egr_reg;
  reg [P-1:0] desc_mask_reg[0:DESC_DEPTH-1];
  reg [`EUF_TS_W-1:0] desc_ts_reg[0:DESC_DEPTH-1];
  reg [`EUF_CHAN_W-1:0] desc_chan_reg[0:DESC_DEPTH-1];
  reg [DESC_DEPTH-1:0] desc_rq_reg;
  reg [DESC_DEPTH-1:0] desc_zero_reg;
  reg [DESC_DEPTH-1:0] desc_dec_reg;  // decision written
  reg [DESC_DEPTH-1:0] desc_flag_reg;
  reg [GAIN_W-1:0] desc_gain_reg[0:DESC_DEPTH-1];

  reg [DPTR_W:0] wr_ptr_reg;
  reg [DPTR_W:0] dec_ptr_reg;
  reg [DPTR_W:0] rdr_ptr_reg;
  reg [DPTR_W:0] emt_ptr_reg;

  wire queue_full = (wr_ptr_reg[DPTR_W] != emt_ptr_reg[DPTR_W]) &
      (wr_ptr_reg[DPTR_W-1:0] == emt_ptr_reg[DPTR_W-1:0]);
  assign rel_ready = ~queue_full;
  wire rel_take = rel_valid & ~queue_full;

  always @(posedge clk) begin
    if (rel_take) begin
      desc_base_reg[wr_ptr_reg[DPTR_W-1:0]] <= rel_base;
      desc_fmt_reg[wr_ptr_reg[DPTR_W-1:0]]  <= rel_fmt;
      desc_src_reg[wr_ptr_reg[DPTR_W-1:0]]  <= rel_src_code;
      desc_egr_reg[wr_ptr_reg[DPTR_W-1:0]]  <= rel_egr_code;
      desc_mask_reg[wr_ptr_reg[DPTR_W-1:0]] <= rel_mask;
      desc_ts_reg[wr_ptr_reg[DPTR_W-1:0]]   <= rel_ts;
      desc_chan_reg[wr_ptr_reg[DPTR_W-1:0]] <= rel_chan;
      desc_rq_reg[wr_ptr_reg[DPTR_W-1:0]]   <= rel_rq & (rel_fmt == `EUF_FMT_8B);
      desc_zero_reg[wr_ptr_reg[DPTR_W-1:0]] <= rel_zero;
    end
  end

  // DECISIONS
  // A decision fills the oldest block without one. It comes EUF_DEC_DELAY cycles after its
  // release, before the block's first flits, so the header rarely waits for it.
  wire [DPTR_W-1:0] dec_slot = dec_ptr_reg[DPTR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_ptr_reg  <= {(DPTR_W + 1) {1'b0}};
      desc_dec_reg <= {DESC_DEPTH{1'b0}};
    end else begin
      if (rel_take) begin
        desc_dec_reg[wr_ptr_reg[DPTR_W-1:0]] <= 1'b0;
      end
      if (dec_valid) begin
        desc_dec_reg[dec_slot] <= 1'b1;
        dec_ptr_reg <= dec_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dec_valid) begin
      desc_flag_reg[dec_slot] <= dec_flag;
      desc_gain_reg[dec_slot] <= dec_gain;
    end
  end

  // READER
  reg [3:0] rdr_src_reg;
  reg [1:0] rdr_flit_reg;
  reg r1_valid_reg;
  reg r1_zero_reg;

  wire [DPTR_W-1:0] rdr_slot = rdr_ptr_reg[DPTR_W-1:0];
  wire rdr_has = (rdr_ptr_reg != wr_ptr_reg);
  wire [2:0] rdr_l2s = src_log2(desc_src_reg[rdr_slot]);
  wire rdr_src_last = (rdr_src_reg == ~(4'hF << rdr_l2s));
  wire [MAX_SRCS-1:0] rdr_mask16;
  wire rdr_present = rdr_mask16[rdr_src_reg];

  wire data_rd_valid;
  wire data_pop;
  wire [FLIT_W-1:0] data_rd_data;
  wire [DCNT_W-1:0] data_count;

  // A read is issued only when the flit FIFO has room for it and the one in flight.
  wire data_room = ((data_count + {{(DCNT_W - 1) {1'b0}}, r1_valid_reg}) < DATA_DEPTH_C);
  assign rd_valid = rdr_has & data_room & rdr_present;
  assign rd_cell  = desc_base_reg[rdr_slot] + {{(CELL_W - 4) {1'b0}}, rdr_src_reg};
  assign rd_flit  = rdr_flit_reg;
  wire rdr_fire = rdr_has & data_room & (~rdr_present | rd_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      rdr_ptr_reg  <= {(DPTR_W + 1) {1'b0}};
      rdr_src_reg  <= 4'd0;
      rdr_flit_reg <= 2'd0;
      r1_valid_reg <= 1'b0;
      r1_zero_reg  <= 1'b0;
    end else begin
      r1_valid_reg <= rdr_fire;
      r1_zero_reg  <= ~rdr_present;
      if (rdr_fire) begin
        if (rdr_src_last) begin
          rdr_src_reg  <= 4'd0;
          rdr_flit_reg <= rdr_flit_reg + 1'b1;
          if (rdr_flit_reg == 2'd3) begin
            rdr_ptr_reg <= rdr_ptr_reg + 1'b1;
          end
        end else begin
          rdr_src_reg <= rdr_src_reg + 1'b1;
        end
      end
    end
  end

  // Missing sources enter the FIFO as zero flits without a bank read. The write data is zero
  // whenever nothing is pushed, so the FIFO input holds still between reads.
  wire [FLIT_W-1:0] r1_data = (r1_valid_reg && !r1_zero_reg) ? rd_data : {FLIT_W{1'b0}};

  // Reads are issued against the FIFO count, so the push side needs no ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_room_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  euf_fifo #(
      .WIDTH(FLIT_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(r1_valid_reg),
      .wr_ready(data_room_unused),
      .wr_data (r1_data),
      .rd_valid(data_rd_valid),
      .rd_ready(data_pop),
      .rd_data (data_rd_data),
      .count   (data_count)
  );

  // EMITTER
  reg                 emt_hdr_reg;
  reg  [         2:0] emt_time_reg;
  reg  [         3:0] emt_src_reg;
  reg                 emt_half_reg;
  reg  [  BEAT_W-1:0] hold_reg                                                   [0:MAX_SRCS-1];
  reg  [    EG_W-1:0] skid_data_reg                                              [         0:1];
  reg  [  GAIN_W-1:0] skid_gain_reg                                              [         0:1];
  reg  [         1:0] skid_last_reg;
  reg  [         1:0] skid_rq_reg;
  reg  [         1:0] skid_zero_reg;
  reg  [         1:0] skid_valid_reg;
  reg                 free_valid_reg;
  reg  [         4:0] free_cells_reg;

  wire [  DPTR_W-1:0] emt_slot = emt_ptr_reg[DPTR_W-1:0];
  wire                emt_has = (emt_ptr_reg != wr_ptr_reg);
  wire                emt_fmt4 = (desc_fmt_reg[emt_slot] == `EUF_FMT_4B);
  wire                emt_rq = desc_rq_reg[emt_slot];
  wire                emt_decided = desc_dec_reg[emt_slot];
  wire [         2:0] emt_l2s = src_log2(desc_src_reg[emt_slot]);
  wire [         4:0] emt_srcs = 5'd1 << emt_l2s;
  wire                emt_src_last = (emt_src_reg == ~(4'hF << emt_l2s));
  wire                emt_time_last = (emt_time_reg == (emt_fmt4 ? 3'd7 : 3'd3));

  // header beat
  // A requantized block leaves as 4+4, so its header says fmt 1.
  wire [MAX_SRCS-1:0] emt_mask16;
  reg  [    EG_W-1:0] header_beat;
  always @* begin
    header_beat = {EG_W{1'b0}};
    header_beat[`EUF_EH_TS_LSB+:`EUF_TS_W] = desc_ts_reg[emt_slot];
    header_beat[`EUF_EH_CHAN_LSB+:`EUF_CHAN_W] = desc_chan_reg[emt_slot];
    header_beat[`EUF_EH_MASK_LSB+:MAX_SRCS] = emt_mask16;
    header_beat[`EUF_EH_FMT_BIT] = desc_fmt_reg[emt_slot] | emt_rq;
    header_beat[`EUF_EH_SRC_LSB+:2] = desc_src_reg[emt_slot];
    header_beat[`EUF_EH_EGR_BIT] = desc_egr_reg[emt_slot];
    header_beat[`EUF_EH_FLAG_BIT] = desc_flag_reg[emt_slot];
    header_beat[`EUF_EH_RQ_BIT] = emt_rq;
    header_beat[`EUF_EH_SYNC_LSB+:16] = `EUF_EH_SYNC;
  end

  // data beats, low half of a flit first
  wire [BEAT_W-1:0] flit_low = data_rd_data[BEAT_W-1:0];
  wire [BEAT_W-1:0] flit_high = data_rd_data[FLIT_W-1:BEAT_W];
  wire [BEAT_W-1:0] held = hold_reg[emt_src_reg];

  wire emt_odd_time = emt_fmt4 & emt_time_reg[0];
  reg [BEAT_W-1:0] data_beat;
  always @* begin
    if (emt_odd_time) begin
      data_beat = held;
    end else if (!emt_fmt4 && emt_half_reg) begin
      data_beat = flit_high;
    end else begin
      data_beat = flit_low;
    end
  end

  // SMALL BUILDS
  // The formal build narrows the flit and the array, and the stream fields are zero-extended.
  wire [EG_W-1:0] data_beat_wide = {{(EG_W - BEAT_W) {1'b0}}, data_beat};
  wire [EG_W-1:0] flit_wide;
  generate
    if (FLIT_W < EG_W) begin : g_flit_pad
      assign flit_wide = {{(EG_W - FLIT_W) {1'b0}}, data_rd_data};
    end else begin : g_flit_full
      assign flit_wide = data_rd_data;
    end
    if (P < MAX_SRCS) begin : g_mask_pad
      assign rdr_mask16 = {{(MAX_SRCS - P) {1'b0}}, desc_mask_reg[rdr_slot]};
      assign emt_mask16 = {{(MAX_SRCS - P) {1'b0}}, desc_mask_reg[emt_slot]};
    end else begin : g_mask_full
      assign rdr_mask16 = desc_mask_reg[rdr_slot];
      assign emt_mask16 = desc_mask_reg[emt_slot];
    end
  endgenerate

  // The header waits for the block's decision and its first flits in the FIFO. A 4+4 block reads
  // one flit per beat in its even time samples, so it starts with up to START_FLITS flits in hand
  // and the bank collisions of that pass do not show on the stream. An rq block also reads one
  // flit per beat but starts like 8+8, to keep the release-to-header latency of every mode, and a
  // bank collision can then leave a gap in its stream.
  wire [DCNT_W-1:0] start_flits = emt_fmt4 ?
      ((emt_srcs < START_FLITS) ? emt_srcs[DCNT_W-1:0] : START_FLITS[DCNT_W-1:0]) :
      {{(DCNT_W - 1) {1'b0}}, 1'b1};
  wire emt_start_ok = (data_count >= start_flits);
  wire beat_valid = emt_hdr_reg ? (emt_has & emt_start_ok & emt_decided) :
      (emt_odd_time | data_rd_valid);
  wire whole_flit = emt_fmt4 | emt_rq | emt_half_reg;
  wire beat_last = ~emt_hdr_reg & emt_time_last & emt_src_last & whole_flit;
  wire skid_room;
  wire beat_load = beat_valid & skid_room;
  wire data_beat_load = beat_load & ~emt_hdr_reg;
  wire block_done = beat_load & beat_last;

  // 8+8 pops after the high half; 4+4 pops on even times and keeps the high half for the odd
  // time; rq pops every beat and sends the whole flit.
  assign data_pop = data_beat_load & ~emt_odd_time & whole_flit;
  wire hold_write = data_beat_load & emt_fmt4 & ~emt_time_reg[0];

  always @(posedge clk) begin
    if (hold_write) begin
      hold_reg[emt_src_reg] <= flit_high;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      emt_ptr_reg  <= {(DPTR_W + 1) {1'b0}};
      emt_hdr_reg  <= 1'b1;
      emt_time_reg <= 3'd0;
      emt_src_reg  <= 4'd0;
      emt_half_reg <= 1'b0;
    end else if (beat_load) begin
      if (emt_hdr_reg) begin
        emt_hdr_reg  <= 1'b0;
        emt_time_reg <= 3'd0;
        emt_src_reg  <= 4'd0;
        emt_half_reg <= 1'b0;
      end else if (!emt_fmt4 && !emt_rq && !emt_half_reg) begin
        emt_half_reg <= 1'b1;
      end else begin
        emt_half_reg <= 1'b0;
        if (emt_src_last) begin
          emt_src_reg <= 4'd0;
          if (emt_time_last) begin
            emt_hdr_reg <= 1'b1;
            emt_ptr_reg <= emt_ptr_reg + 1'b1;
          end else begin
            emt_time_reg <= emt_time_reg + 1'b1;
          end
        end else begin
          emt_src_reg <= emt_src_reg + 1'b1;
        end
      end
    end
  end

  // QUEUE WRITE POINTER
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(DPTR_W + 1) {1'b0}};
    end else if (rel_take) begin
      wr_ptr_reg <= wr_ptr_reg + 1'b1;
    end
  end

  // SKID BUFFER
  // The port's ready reaches this unit through the requantizer and arrives late, so the beats
  // go into two entries that are written from registered state alone. The emitter sees only
  // whether an entry is free, and the ready moves the read side, which keeps one beat per cycle
  // while the ready stays high.
  localparam SKID_DEPTH = 2;

  reg skid_wr_reg;  // entry of the next beat
  reg skid_rd_reg;  // entry at the output

  assign skid_room = ~(&skid_valid_reg);
  wire skid_pop = eg_valid & eg_ready;

  reg [EG_W-1:0] beat_data;
  always @* begin
    if (emt_hdr_reg) begin
      beat_data = header_beat;
    end else if (emt_rq) begin
      beat_data = flit_wide;
    end else begin
      beat_data = data_beat_wide;
    end
  end

  wire beat_rq = ~emt_hdr_reg & emt_rq;
  wire beat_zero = ~emt_hdr_reg & desc_flag_reg[emt_slot] & desc_zero_reg[emt_slot];
  // The gain is zero outside rq beats, which isolates the requantizer's multiplier. It is gated
  // here, ahead of the skid buffer, to keep the gate off the path from the buffer's read select
  // through the gain's fan-out into the multiplier.
  wire [GAIN_W-1:0] beat_gain = beat_rq ? desc_gain_reg[emt_slot] : {GAIN_W{1'b0}};

  // The entry to be written is always free while there is room, so it is enabled by the room
  // alone and the beat's valid selects between the new beat and the held one.
  genvar entry;
  generate
    for (entry = 0; entry < SKID_DEPTH; entry = entry + 1) begin : g_skid
      wire entry_write = skid_room & (skid_wr_reg == entry);

      always @(posedge clk) begin
        if (entry_write) begin
          skid_data_reg[entry] <= beat_valid ? beat_data : skid_data_reg[entry];
          skid_gain_reg[entry] <= beat_valid ? beat_gain : skid_gain_reg[entry];
          skid_last_reg[entry] <= beat_valid ? beat_last : skid_last_reg[entry];
          skid_rq_reg[entry]   <= beat_valid ? beat_rq : skid_rq_reg[entry];
          skid_zero_reg[entry] <= beat_valid ? beat_zero : skid_zero_reg[entry];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          skid_valid_reg[entry] <= 1'b0;
        end else if (beat_load && (skid_wr_reg == entry)) begin
          skid_valid_reg[entry] <= 1'b1;
        end else if (skid_pop && (skid_rd_reg == entry)) begin
          skid_valid_reg[entry] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_wr_reg <= 1'b0;
      skid_rd_reg <= 1'b0;
    end else begin
      if (beat_load) begin
        skid_wr_reg <= ~skid_wr_reg;
      end
      if (skid_pop) begin
        skid_rd_reg <= ~skid_rd_reg;
      end
    end
  end

  // CELL FREE
  // The block's cells go back to the ring once its last beat is in the skid buffer.
  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
      free_cells_reg <= 5'd0;
    end else begin
      free_valid_reg <= block_done;
      free_cells_reg <= block_done ? emt_srcs : 5'd0;
    end
  end

  assign free_valid = free_valid_reg;
  assign free_cells = free_cells_reg;
  assign eg_valid = skid_valid_reg[skid_rd_reg];
  assign eg_last = skid_last_reg[skid_rd_reg];
  assign eg_data = skid_data_reg[skid_rd_reg];
  assign eg_rq = skid_rq_reg[skid_rd_reg];
  assign eg_zero = skid_zero_reg[skid_rd_reg];
  assign eg_gain = skid_gain_reg[skid_rd_reg];

  // OBSERVATION
  // The flit FIFO is seen at its write data and its head entry.
  reg [DESC_DEPTH*(`EUF_TS_W+`EUF_CHAN_W+P)-1:0] obs_desc;
  reg [MAX_SRCS*BEAT_W-1:0] obs_hold;
  integer obs_index;

  always @(*) begin
    for (obs_index = 0; obs_index < DESC_DEPTH; obs_index = obs_index + 1) begin
      obs_desc[obs_index*(`EUF_TS_W+`EUF_CHAN_W+P)+:`EUF_TS_W+`EUF_CHAN_W+P] = {
        desc_ts_reg[obs_index], desc_chan_reg[obs_index], desc_mask_reg[obs_index]
      };
    end
    for (obs_index = 0; obs_index < MAX_SRCS; obs_index = obs_index + 1) begin
      obs_hold[obs_index*BEAT_W+:BEAT_W] = hold_reg[obs_index];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [2*EG_W+MAX_SRCS*BEAT_W+DESC_DEPTH*(`EUF_TS_W+`EUF_CHAN_W+P)+2*FLIT_W-1:0] obs_wide = {
    skid_data_reg[1], skid_data_reg[0], obs_hold, obs_desc, r1_data, data_rd_data
  };
  // verilator lint_on UNUSEDSIGNAL

  assign busy = emt_has | (data_count != {DCNT_W{1'b0}}) | r1_valid_reg | (|skid_valid_reg) |
      free_valid_reg;

endmodule
