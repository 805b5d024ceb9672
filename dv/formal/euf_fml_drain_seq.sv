// Sequencer bound proof harness: the sequencer and the ejector's cell banks, with free blocks and writes.
`include "euf_defs.vh"

module euf_fml_drain_seq #(
    parameter P = 4,
    parameter FLIT_W = 64
) (
    input wire                   clk,
    input wire                   reset_in,
    input wire                   rel_valid,
    input wire [            5:0] rel_base,
    input wire                   rel_fmt,
    input wire [            1:0] rel_src_code,
    input wire                   rel_egr_code,
    input wire [          P-1:0] rel_mask,
    input wire [  `EUF_TS_W-1:0] rel_ts,
    input wire [`EUF_CHAN_W-1:0] rel_chan,
    input wire                   rel_rq,
    input wire                   rel_zero,
    input wire                   dec_flag,
    input wire [`EUF_RT_GAIN_W-1:0] dec_gain,
    input wire                   wr_valid,
    input wire                   wr_keep,
    input wire [            1:0] wr_bank,
    input wire [            5:0] wr_cell,
    input wire [     FLIT_W-1:0] wr_data,
    input wire                   m_axis_tready
);

  localparam CELL_W = 6;
  localparam EG_W = (FLIT_W > `EUF_AXIS_W) ? FLIT_W : `EUF_AXIS_W;

  // RESET
  // Reset is held in the first cycle and is free afterwards, so resets in traffic are included.
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire rst_n = started_reg & ~reset_in;

  // BANKS AND SEQUENCER
  // The sequencer's beats go straight to the X-engine's ready. The requantizer between them takes
  // a beat in every cycle in which the X-engine is ready, so the bound counts the same cycles.
  wire              rd_valid;
  wire              rd_ready;
  wire [CELL_W-1:0] rd_cell;
  wire [       1:0] rd_flit;
  wire [FLIT_W-1:0] rd_data;
  wire              eg_ready = m_axis_tready;

  // verilator lint_off UNUSEDSIGNAL
  wire                         bank_busy;
  wire [4*(FLIT_W+CELL_W+2)-1:0] obs_ram;
  wire                         free_valid;
  wire [                  4:0] free_cells;
  wire                         eg_valid;
  wire [                 EG_W-1:0] eg_data;
  wire                         eg_last;
  wire                         eg_rq;
  wire                         eg_zero;
  wire [   `EUF_RT_GAIN_W-1:0] eg_gain;
  wire                         seq_busy;
  // verilator lint_on UNUSEDSIGNAL

  euf_ejc_bank #(
      .FLIT_W(FLIT_W),
      .CELL_W(CELL_W)
  ) u_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_keep (wr_keep),
      .wr_bank (wr_bank),
      .wr_cell (wr_cell),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell (rd_cell),
      .rd_flit (rd_flit),
      .rd_data (rd_data),
      .busy    (bank_busy),
      .obs_ram (obs_ram)
  );

  `include "euf_fml_seq_dut.svh"

  // PROPERTY
  // Only a_sequencer_frees is kept, so the round inputs of the checker stay idle.
  euf_drain_chk #(
      .P(P),
      .TILE(0)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rnd_start(1'b0),
      .rnd_num({`EUF_RND_W{1'b0}}),
      .rnd_ts({`EUF_TS_W{1'b0}}),
      .rnd_group({`EUF_GROUP_W{1'b0}}),
      .rnd_cfg({`EUF_CFG_W{1'b0}}),
      .rnd_close(1'b0),
      .rnd_close_num({`EUF_RND_W{1'b0}}),
      .act_cfg({`EUF_CFG_W{1'b0}}),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .m_axis_tready(m_axis_tready)
  );

  // BANK WRITE ORDER
  // The ejector writes payload flit f of the cell at c to bank (c + f) % 4, one flit a cycle
  // from two VCs, so three writes in a row never share a bank.
  reg       wr_last_reg;
  reg       wr_prev_reg;
  reg [1:0] bank_last_reg;
  reg [1:0] bank_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_last_reg <= 1'b0;
      wr_prev_reg <= 1'b0;
      bank_last_reg <= 2'd0;
      bank_prev_reg <= 2'd0;
    end else begin
      wr_last_reg <= wr_valid;
      wr_prev_reg <= wr_last_reg;
      bank_last_reg <= wr_bank;
      bank_prev_reg <= bank_last_reg;
    end
  end

  // ENVIRONMENT
  always @(*) begin
    env_bank_write_spread : assume (!(rst_n && wr_valid && wr_last_reg && wr_prev_reg
        && (wr_bank == bank_last_reg) && (wr_bank == bank_prev_reg)));
  end

  // PROOF HELPERS
  // The block queue, the reader and the emitter agree on the flits in flight: the flit FIFO and
  // the read in progress hold exactly the flits read and not yet sent.
  function automatic [4:0] block_srcs;
    input [1:0] code;
    begin
      if (code[1]) begin
        block_srcs = 5'd1;
      end else begin
        block_srcs = code[0] ? P / 2 : P;
      end
    end
  endfunction

  wire [2:0] queued = u_seq.wr_ptr_reg - u_seq.emt_ptr_reg;
  wire [2:0] ahead = u_seq.rdr_ptr_reg - u_seq.emt_ptr_reg;
  wire [1:0] emt_slot = u_seq.emt_ptr_reg[1:0];
  wire [1:0] rdr_slot = u_seq.rdr_ptr_reg[1:0];
  wire [4:0] emt_srcs = block_srcs(u_seq.desc_src_reg[emt_slot]);
  wire [4:0] rdr_srcs = block_srcs(u_seq.desc_src_reg[rdr_slot]);
  wire [4:0] next1_srcs = block_srcs(u_seq.desc_src_reg[emt_slot+2'd1]);
  wire [4:0] next2_srcs = block_srcs(u_seq.desc_src_reg[emt_slot+2'd2]);
  wire [4:0] next3_srcs = block_srcs(u_seq.desc_src_reg[emt_slot+2'd3]);
  wire emt_fmt4 = (u_seq.desc_fmt_reg[emt_slot] == `EUF_FMT_4B);
  wire emt_rq = u_seq.desc_rq_reg[emt_slot];
  wire [2:0] dec_off = u_seq.dec_ptr_reg - u_seq.emt_ptr_reg;
  wire [2:0] dec_pending = {2'd0, dec_line[0]} + {2'd0, dec_line[`EUF_DEC_DELAY-1]};

  // Slots of the queue behind the emitter's block have their decision exactly up to the
  // decision pointer, and none is rq at 4+4.
  reg decided_ok;
  reg [1:0] slot_at;
  integer i;
  always @(*) begin
    decided_ok = 1'b1;
    for (i = 0; i < 4; i = i + 1) begin
      slot_at = emt_slot + i[1:0];
      if (i < queued) begin
        decided_ok = decided_ok && (u_seq.desc_dec_reg[slot_at] == (i < dec_off))
            && !(u_seq.desc_rq_reg[slot_at] && (u_seq.desc_fmt_reg[slot_at] == `EUF_FMT_4B));
      end
    end
  end
  wire [2:0] emt_time = u_seq.emt_time_reg;
  wire [7:0] emt_src = {4'd0, u_seq.emt_src_reg};
  wire [7:0] emt_pairs = {5'd0, 1'b0, emt_time[2:1]};

  reg [7:0] sent;
  always @(*) begin
    if (u_seq.emt_hdr_reg) begin
      sent = 8'd0;
    end else if (!emt_fmt4) begin
      sent = {5'd0, emt_time} * {3'd0, emt_srcs} + emt_src;
    end else begin
      sent = emt_pairs * {3'd0, emt_srcs} + (emt_time[0] ? {3'd0, emt_srcs} : emt_src);
    end
  end

  wire [7:0] read_here = {6'd0, u_seq.rdr_flit_reg} * {3'd0, rdr_srcs} + {4'd0, u_seq.rdr_src_reg};
  wire [7:0] between = ((ahead > 3'd1) ? {1'b0, next1_srcs, 2'b00} : 8'd0)
      + ((ahead > 3'd2) ? {1'b0, next2_srcs, 2'b00} : 8'd0)
      + ((ahead > 3'd3) ? {1'b0, next3_srcs, 2'b00} : 8'd0);
  wire [7:0] in_flight = (ahead == 3'd0) ? read_here - sent
      : {1'b0, emt_srcs, 2'b00} - sent + between + read_here;
  wire [7:0] held = {4'd0, u_seq.data_count} + {7'd0, u_seq.r1_valid_reg};
  wire [4:0] emt_last_time = emt_fmt4 ? 5'd7 : 5'd3;

  always @(*) begin
    if (rst_n && started_reg) begin
      h_seq_queued : assert (queued <= 3'd4);
      h_seq_ahead : assert (ahead <= queued);
      h_seq_reader_idle : assert ((ahead != queued)
          || ((u_seq.rdr_src_reg == 4'd0) && (u_seq.rdr_flit_reg == 2'd0)));
      h_seq_reader_src : assert ((ahead == queued) || ({1'b0, u_seq.rdr_src_reg} < rdr_srcs));
      h_seq_emitter_block : assert (u_seq.emt_hdr_reg || (queued != 3'd0));
      h_seq_emitter_src : assert (u_seq.emt_hdr_reg || ({1'b0, u_seq.emt_src_reg} < emt_srcs));
      h_seq_emitter_time : assert (u_seq.emt_hdr_reg || ({2'd0, emt_time} <= emt_last_time));
      h_seq_emitter_half : assert (!u_seq.emt_half_reg || (!u_seq.emt_hdr_reg && !emt_fmt4 && !emt_rq));
      h_seq_dec_count : assert (u_seq.wr_ptr_reg - u_seq.dec_ptr_reg == dec_pending);
      h_seq_dec_queue : assert ((dec_off <= queued) && decided_ok && (u_seq.emt_hdr_reg || (dec_off != 3'd0)));
      h_seq_in_flight : assert (held == in_flight);
      h_seq_room : assert (held <= 8'd8);
    end
  end

  // BEAT ACCOUNT
  // While the queue is full, a ready cycle loads a beat of the head block, pops a beat loaded
  // earlier, or finds the emitter starved (room in the skid buffer and no beat). So the ready
  // cycles stay within the head block's beats, one beat already held and the starved cycles.
  wire queue_full = (queued == 3'd4);
  wire [1:0] skid_count = {1'b0, u_seq.skid_valid_reg[0]} + {1'b0, u_seq.skid_valid_reg[1]};
  wire [9:0] block_beats = 10'd1 + (emt_rq ? {3'd0, emt_srcs, 2'b00} : {2'd0, emt_srcs, 3'b000});
  wire [9:0] slot_beats = {5'd0, emt_time} * {5'd0, emt_srcs} + {6'd0, u_seq.emt_src_reg};
  wire [9:0] beats_done = u_seq.emt_hdr_reg ? 10'd0 : 10'd1 + ((emt_rq || emt_fmt4) ? slot_beats
      : {slot_beats[8:0], 1'b0} + {9'd0, u_seq.emt_half_reg});
  wire [9:0] beats_left = block_beats - beats_done;
  wire starved = u_seq.skid_room && !u_seq.beat_valid;

  reg [9:0] starve_reg;  // starved ready cycles of the full queue

  always @(posedge clk) begin
    if (!rst_n || rel_ready) begin
      starve_reg <= 10'd0;
    end else if (m_axis_tready && starved && (starve_reg != 10'h3FF)) begin
      starve_reg <= starve_reg + 1'b1;
    end
  end

  // STARVED CYCLES AHEAD
  // The emitter starves at the header until the block's start flits are in the flit FIFO, and at
  // a data beat while the FIFO is empty. A reader that fires in every cycle ends that within
  // starve_ahead cycles, which only a bank stall of the block's reads raises again.
  wire [3:0] fifo_count = u_seq.data_count;
  wire [3:0] start_need = u_seq.start_flits;
  wire [7:0] block_flits = {1'b0, emt_srcs, 2'b00};
  wire [4:0] lead = {1'b0, fifo_count} + {4'd0, u_seq.r1_valid_reg};
  wire reader_in = (ahead == 3'd0);
  wire [4:0] header_ahead = (fifo_count < start_need)
      ? {1'b0, start_need} - {1'b0, fifo_count} + 5'd1 - {4'd0, u_seq.r1_valid_reg} : 5'd0;
  wire [4:0] data_ahead = reader_in ? ((lead < 5'd2) ? 5'd2 - lead : 5'd0)
      : (((fifo_count == 4'd0) && (sent < block_flits)) ? 5'd1 : 5'd0);
  wire [4:0] starve_ahead = u_seq.emt_hdr_reg ? header_ahead : data_ahead;
  wire bank_stall = u_seq.rd_valid && !rd_ready;

  reg [9:0] stall_reg;  // stalled reads of the head block while the queue is full
  reg [1:0] stall_run_reg;

  always @(posedge clk) begin
    if (!rst_n || rel_ready) begin
      stall_reg <= 10'd0;
    end else if (reader_in && bank_stall && (stall_reg != 10'h3FF)) begin
      stall_reg <= stall_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !bank_stall) begin
      stall_run_reg <= 2'd0;
    end else if (stall_run_reg != 2'd3) begin
      stall_run_reg <= stall_run_reg + 1'b1;
    end
  end

  // STALLED READS
  // No three bank writes in a row share a bank, so a read is stalled for two cycles at most. A
  // block of four sources sees at most two stalled reads while the queue is full, which leaves
  // the 4+4 block of four sources, the longest, within the bound.
  wire [4:0] rdr_index = {3'd0, u_seq.rdr_flit_reg} * rdr_srcs + {1'b0, u_seq.rdr_src_reg};

  always @(*) begin
    if (rst_n && started_reg) begin
      h_skid_entries : assert (((skid_count == 2'd1) && u_seq.skid_valid_reg[u_seq.skid_rd_reg]
          && (u_seq.skid_wr_reg != u_seq.skid_rd_reg))
          || ((skid_count != 2'd1) && (u_seq.skid_wr_reg == u_seq.skid_rd_reg)));
      h_beat_account : assert (!queue_full || ({2'd0, u_chk.full_reg} + {2'd0, beats_left}
          + {11'd0, skid_count == 2'd2} <= {2'd0, block_beats} + 12'd1 + {2'd0, starve_reg}));
      h_beats_left : assert (!queue_full || (beats_done < block_beats));
      h_starve_bound : assert (!queue_full
          || ({2'd0, block_beats} + {2'd0, starve_reg} <= 12'd40));
      h_stall_starve : assert (!queue_full || ({2'd0, starve_reg} + {7'd0, starve_ahead}
          <= {2'd0, stall_reg} + {8'd0, start_need} + 12'd1));
      h_stall_run : assert (stall_run_reg <= 2'd2);
      h_stall_per_read : assert (!queue_full || !reader_in
          || ({2'd0, stall_reg} <= {6'd0, rdr_index, 1'b0} + {10'd0, stall_run_reg}));
      h_stall_block : assert (!queue_full || ({2'd0, stall_reg} <= {3'd0, block_flits, 1'b0}));
      h_stall_four : assert (!queue_full || (emt_srcs != 5'd4) || (stall_reg <= 10'd2));
    end
  end

endmodule
