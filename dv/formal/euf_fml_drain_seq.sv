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

  // DECISIONS
  // Every release gets its decision EUF_DEC_DELAY cycles later, with a free flag and gain.
  wire rel_ready;
  reg [`EUF_DEC_DELAY-1:0] dec_line;
  wire dec_valid = dec_line[`EUF_DEC_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_line <= {`EUF_DEC_DELAY{1'b0}};
    end else begin
      dec_line <= {dec_line[`EUF_DEC_DELAY-2:0], rel_valid & rel_ready};
    end
  end

  // BANKS AND SEQUENCER
  // The sequencer's beats go straight to the X-engine's ready. The requantizer between them takes
  // a beat in every cycle in which the X-engine is ready, so the bound counts the same cycles.
  wire              rd_valid;
  wire              rd_ready;
  wire [CELL_W-1:0] rd_cell;
  wire [       1:0] rd_flit;
  wire [FLIT_W-1:0] rd_data;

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

  euf_seq #(
      .P(P),
      .FLIT_W(FLIT_W),
      .CELL_W(CELL_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_base(rel_base),
      .rel_fmt(rel_fmt),
      .rel_src_code(rel_src_code),
      .rel_egr_code(rel_egr_code),
      .rel_mask(rel_mask),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .rel_rq(rel_rq),
      .rel_zero(rel_zero),
      .dec_valid(dec_valid),
      .dec_flag(dec_flag),
      .dec_gain(dec_gain),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .eg_valid(eg_valid),
      .eg_ready(m_axis_tready),
      .eg_data(eg_data),
      .eg_last(eg_last),
      .eg_rq(eg_rq),
      .eg_zero(eg_zero),
      .eg_gain(eg_gain),
      .m_axis_tdata(),
      .m_axis_tvalid(),
      .m_axis_tready(1'b0),
      .m_axis_tlast(),
      .bf_block(),
      .busy(seq_busy)
  );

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

endmodule
