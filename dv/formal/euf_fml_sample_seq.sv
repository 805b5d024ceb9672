// Sample proof harness of the sequencer: one tracked ring word from its bank read to its beat.
`include "euf_defs.vh"

module euf_fml_sample_seq #(
    parameter P = 4,
    parameter FLIT_W = 64,
    parameter CELL_W = 6,
    parameter EG_W = (FLIT_W > `EUF_AXIS_W) ? FLIT_W : `EUF_AXIS_W
) (
    input wire                   clk,
    input wire                   reset_in,
    input wire                   rel_valid,
    input wire [     CELL_W-1:0] rel_base,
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
    input wire                   rd_ready,
    input wire [     FLIT_W-1:0] rd_data,
    input wire                   eg_ready,
    input wire                   trk_pick
);

  localparam BIT_W = $clog2(FLIT_W);

  // RESET
  // Reset is held in the first cycle and is free afterwards.
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire rst_n = started_reg & ~reset_in;

  // TRACKED POSITION
  // Left undriven here and made free constants by the job script.
  wire [3:0] trk_src;
  wire [1:0] trk_flit;
  wire [BIT_W-1:0] trk_bit;

  // SEQUENCER
  // The bank is the free rd_data input, read one cycle after a granted request, so any word
  // can come back; the checker records what the tracked read returned.
  wire                   rd_valid;
  wire [     CELL_W-1:0] rd_cell;
  wire [            1:0] rd_flit;
  wire                   free_valid;
  wire [            4:0] free_cells;
  wire                   eg_valid;
  wire [       EG_W-1:0] eg_data;
  wire                   eg_last;
  wire                   eg_rq;
  wire                   eg_zero;
  wire [`EUF_RT_GAIN_W-1:0] eg_gain;
  // verilator lint_off UNUSEDSIGNAL
  wire                   seq_busy;
  // verilator lint_on UNUSEDSIGNAL

  `include "euf_fml_seq_dut.svh"

  euf_seq_track_chk #(
      .P(P),
      .FLIT_W(FLIT_W),
      .CELL_W(CELL_W),
      .EG_W(EG_W)
  ) u_chk (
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
      .eg_ready(eg_ready),
      .eg_data(eg_data),
      .eg_gain(eg_gain),
      .eg_last(eg_last),
      .eg_rq(eg_rq),
      .eg_zero(eg_zero),
      .fml_pick(trk_pick),
      .fml_src(trk_src),
      .fml_flit(trk_flit),
      .fml_bit(trk_bit)
  );

  // HELPER INVARIANTS
  // Positions are counted in flits from the start of the block under emission: the reader's,
  // the emitter's and the tracked flit's. The FIFO holds the flits between the first two.
  localparam LOG2P = $clog2(P);
  localparam [8:0] MAX_BEAT = 8 * P;  // last beat of the longest block

  function automatic [4:0] srcs_of(input [1:0] code);
    srcs_of = 5'd1 << (code[1] ? LOG2P - 2 : LOG2P - code[0]);
  endfunction

  wire [2:0] q_len = u_seq.wr_ptr_reg - u_seq.emt_ptr_reg;
  wire [2:0] r_len = u_seq.rdr_ptr_reg - u_seq.emt_ptr_reg;
  wire [2:0] trk_off = u_chk.trk_order_reg - u_seq.emt_ptr_reg;
  wire [1:0] emt_slot = u_seq.emt_ptr_reg[1:0];
  wire [1:0] rdr_slot = u_seq.rdr_ptr_reg[1:0];
  wire [1:0] trk_slot = u_chk.trk_order_reg[1:0];
  wire [4:0] emt_srcs = srcs_of(u_seq.desc_src_reg[emt_slot]);
  wire [4:0] rdr_srcs = srcs_of(u_seq.desc_src_reg[rdr_slot]);
  wire [4:0] trk_srcs = srcs_of(u_chk.trk_code_reg);
  wire emt_fmt4 = u_seq.desc_fmt_reg[emt_slot];
  wire emt_rq = u_seq.desc_rq_reg[emt_slot];
  wire [2:0] dec_off = u_seq.dec_ptr_reg - u_seq.emt_ptr_reg;
  wire [1:0] dec_pending = {1'b0, dec_line[0]} + {1'b0, dec_line[`EUF_DEC_DELAY-1]};
  wire [2:0] emt_time = u_seq.emt_time_reg;
  wire [4:0] emt_src = {1'b0, u_seq.emt_src_reg};
  wire [4:0] tsrc = {1'b0, trk_src};
  wire trk_queued = u_chk.armed_reg && (trk_off < q_len);
  wire trk_present = u_chk.trk_mask_reg[trk_src];
  wire [3:0] fifo_count = u_seq.u_data.count_reg;
  wire fifo_r1 = u_seq.r1_valid_reg;

  reg [7:0] read_flits;
  reg [7:0] trk_flits;
  reg [7:0] emit_flits;
  reg [8:0] emit_beat;
  reg [4:0] queue_cells;
  reg contiguous;
  reg [5:0] base_at;
  reg [1:0] slot_at;
  reg decided_ok;
  integer i;
  always @(*) begin
    read_flits = 8'd0;
    trk_flits = 8'd0;
    queue_cells = 5'd0;
    contiguous = 1'b1;
    base_at = u_seq.desc_base_reg[emt_slot];
    decided_ok = 1'b1;
    for (i = 0; i < 4; i = i + 1) begin
      slot_at = emt_slot + i[1:0];
      if (i < q_len) begin
        decided_ok = decided_ok && (u_seq.desc_dec_reg[slot_at] == (i < dec_off))
            && !(u_seq.desc_rq_reg[slot_at] && u_seq.desc_fmt_reg[slot_at]);
      end
      if (i < r_len) begin
        read_flits = read_flits + {1'b0, srcs_of(u_seq.desc_src_reg[slot_at]), 2'b00};
      end
      if (i < trk_off) begin
        trk_flits = trk_flits + {1'b0, srcs_of(u_seq.desc_src_reg[slot_at]), 2'b00};
      end
      if (i < q_len) begin
        contiguous = contiguous && (u_seq.desc_base_reg[slot_at] == base_at);
        base_at = base_at + srcs_of(u_seq.desc_src_reg[slot_at]);
        queue_cells = queue_cells + srcs_of(u_seq.desc_src_reg[slot_at]);
      end
    end
    if (r_len < q_len) begin
      read_flits = read_flits + u_seq.rdr_flit_reg * rdr_srcs + u_seq.rdr_src_reg;
    end
    trk_flits = trk_flits + trk_flit * trk_srcs + tsrc;
    if (u_seq.emt_hdr_reg) begin
      emit_flits = 8'd0;
      emit_beat = 9'd0;
    end else if (emt_rq) begin
      emit_flits = emt_time * emt_srcs + emt_src;
      emit_beat = 9'd1 + emt_time * emt_srcs + emt_src;
    end else if (!emt_fmt4) begin
      emit_flits = emt_time * emt_srcs + emt_src;
      emit_beat = 9'd1 + ((emt_time * emt_srcs) << 1) + {emt_src, 1'b0} + u_seq.emt_half_reg;
    end else begin
      emit_flits = emt_time[0] ? (emt_time[2:1] + 1'b1) * emt_srcs : emt_time[2:1] * emt_srcs + emt_src;
      emit_beat = 9'd1 + emt_time * emt_srcs + emt_src;
    end
  end

  wire expected = trk_present && u_chk.value_reg;
  wire trk_read = read_flits > trk_flits;
  wire trk_in_r1 = fifo_r1 && (read_flits == trk_flits + 8'd1);
  wire [7:0] trk_fifo_off = trk_flits - emit_flits;
  wire [2:0] trk_fifo_idx = u_seq.u_data.rd_ptr_reg + trk_fifo_off[2:0];
  wire trk_in_fifo = trk_queued && trk_read && !trk_in_r1 && (trk_flits >= emit_flits);
  wire [8:0] even_beat = 9'd1 + {trk_flit, 1'b0} * trk_srcs + tsrc;
  wire on_trk = trk_queued && (trk_off == 3'd0) && !u_seq.emt_hdr_reg;

  // SKID BUFFER
  // The read entry holds the beat at the port (front) and the other entry the one behind it
  // (back). They are the last beats loaded, so their places follow from the emitter's: with the
  // emitter at a header they are the tail of the block before, and with the emitter at beat 1
  // and both entries full the front is that tail's last beat and the back the new header.
  wire skid_rd = u_seq.skid_rd_reg;
  wire [1:0] skid_count = {1'b0, u_seq.skid_valid_reg[0]} + {1'b0, u_seq.skid_valid_reg[1]};
  wire [8:0] skid_count9 = {7'd0, skid_count};
  wire [1:0] skid_prev = u_seq.emt_hdr_reg ? skid_count : ((emit_beat < skid_count9) ? 2'd1 : 2'd0);
  wire back_valid = (skid_count == 2'd2);
  wire [EG_W-1:0] back_data = u_seq.skid_data_reg[~skid_rd];
  wire back_last = u_seq.skid_last_reg[~skid_rd];
  wire back_rq = u_seq.skid_rq_reg[~skid_rd];
  wire back_zero = u_seq.skid_zero_reg[~skid_rd];
  wire [`EUF_RT_GAIN_W-1:0] back_gain = u_seq.skid_gain_reg[~skid_rd];
  wire header_in_skid = !u_seq.emt_hdr_reg && (emit_beat <= skid_count9);
  wire front_header = eg_valid && !u_seq.emt_hdr_reg && (emit_beat == skid_count9);
  wire back_header = back_valid && (skid_prev == 2'd1);
  wire [2:0] headers_expect = u_seq.emt_ptr_reg + {2'b00, !u_seq.emt_hdr_reg} - {2'b00, header_in_skid};

  // tracked beats in the buffer
  wire [2:0] prev_ptr = u_seq.emt_ptr_reg - 3'd1;
  wire front_trk = eg_valid && u_chk.armed_reg
      && (u_chk.trk_order_reg == ((skid_prev != 2'd0) ? prev_ptr : u_seq.emt_ptr_reg));
  wire [8:0] front_index = (skid_prev != 2'd0) ? (u_chk.last_beat + 9'd1 - {7'd0, skid_prev})
      : (emit_beat - skid_count9);
  wire back_trk = back_valid && u_chk.armed_reg
      && (u_chk.trk_order_reg == ((skid_prev == 2'd2) ? prev_ptr : u_seq.emt_ptr_reg));
  wire [8:0] back_index = (skid_prev == 2'd2) ? u_chk.last_beat : (emit_beat - 9'd1);
  wire trk_zero_out = u_chk.trk_flag_reg && u_chk.trk_zero_reg;
  wire front_ok = (front_index == 9'd0) ? (eg_data == u_chk.expected_header)
      : ((eg_rq == u_chk.trk_rq_reg) && (eg_zero == trk_zero_out)
          && (!u_chk.trk_rq_reg || (eg_gain == u_chk.trk_gain_reg))
          && ((front_index != u_chk.target) || (eg_data[u_chk.place_bit] == expected)));
  wire back_ok = (back_index == 9'd0) ? (back_data == u_chk.expected_header)
      : ((back_rq == u_chk.trk_rq_reg) && (back_zero == trk_zero_out)
          && (!u_chk.trk_rq_reg || (back_gain == u_chk.trk_gain_reg))
          && ((back_index != u_chk.target) || (back_data[u_chk.place_bit] == expected)));

  always @(posedge clk) begin
    if (rst_n) begin
      // queue and pointers
      h_queue : assert ((q_len <= 3'd4) && (r_len <= q_len));
      h_reader_idle : assert ((r_len < q_len) || ((u_seq.rdr_src_reg == 4'd0) && (u_seq.rdr_flit_reg == 2'd0)));
      h_reader_src : assert ((r_len == q_len) || ({1'b0, u_seq.rdr_src_reg} < rdr_srcs));
      h_emitter_idle : assert ((q_len != 3'd0) || u_seq.emt_hdr_reg);
      h_emitter_header : assert (!u_seq.emt_hdr_reg || ((emt_src == 5'd0) && !u_seq.emt_half_reg));
      h_emitter_pos : assert (u_seq.emt_hdr_reg || ((emt_src < emt_srcs) && (emt_time <= (emt_fmt4 ? 3'd7 : 3'd3)) && !((emt_fmt4 || emt_rq) && u_seq.emt_half_reg)));
      // decisions
      h_dec_count : assert ((u_chk.decided_reg == u_seq.dec_ptr_reg) && (u_seq.wr_ptr_reg - u_seq.dec_ptr_reg == {1'b0, dec_pending}));
      h_dec_queue : assert ((dec_off <= q_len) && decided_ok && (u_seq.emt_hdr_reg || (dec_off != 3'd0)));
      h_fifo_ptrs : assert (u_seq.u_data.wr_ptr_reg == u_seq.u_data.rd_ptr_reg + fifo_count[2:0]);
      h_fifo_count : assert ((fifo_count <= 4'd8) && ({4'd0, fifo_count} + fifo_r1 + emit_flits == read_flits));
      h_half_held : assert (!u_seq.emt_half_reg || (fifo_count != 4'd0));
      h_contiguous : assert (contiguous && ((q_len == 3'd0) || (base_at == u_chk.next_base_reg)));
      h_queue_cells : assert (queue_cells <= 5'd16);
      h_held_cells : assert (u_chk.held_cells_reg == {3'd0, queue_cells} + {3'd0, u_seq.free_cells_reg});
      h_free_idle : assert (u_seq.free_valid_reg || (u_seq.free_cells_reg == 5'd0));
      // checker counts against the pointers
      h_taken : assert (u_chk.taken_reg == u_seq.wr_ptr_reg);
      h_headers : assert (u_chk.headers_reg == headers_expect);
      h_beat : assert (u_chk.out_in_block_reg
          ? ((skid_prev != 2'd0) || (!u_seq.emt_hdr_reg && (u_chk.out_beat_reg + skid_count9 == emit_beat)))
          : ((skid_prev == 2'd0) && (u_seq.emt_hdr_reg ? (skid_count == 2'd0) : (skid_count9 == emit_beat))));
      h_beat_idle : assert (u_chk.out_in_block_reg
          ? ((u_chk.out_beat_reg != 9'd0) && (u_chk.out_beat_reg <= MAX_BEAT + 9'd1 - {7'd0, skid_prev}))
          : (u_chk.out_beat_reg == 9'd0));
      // skid buffer
      h_skid_ptrs : assert ((u_seq.skid_wr_reg == (skid_rd ^ (skid_count == 2'd1)))
          && (u_seq.skid_valid_reg[skid_rd] == (skid_count != 2'd0)));
      h_skid_last : assert ((!eg_valid || (eg_last == (skid_prev == 2'd1)))
          && (!back_valid || (back_last == (skid_prev == 2'd2))));
      h_header_kind : assert ((!front_header || (!eg_rq && !eg_zero)) && (!back_header || (!back_rq && !back_zero)));
      // tracked block
      h_trk_queued : assert (!u_chk.armed_reg || u_chk.blk_open_reg || trk_queued);
      h_trk_ahead : assert (!u_chk.armed_reg || u_chk.blk_open_reg || ((u_chk.trk_order_reg - u_chk.headers_reg) < (u_chk.taken_reg - u_chk.headers_reg)));
      h_trk_open : assert (!u_chk.blk_open_reg || (u_chk.armed_reg && (u_chk.headers_reg == u_chk.trk_order_reg + 3'd1)
          && ((skid_prev != 2'd0) ? ((u_seq.emt_ptr_reg == u_chk.trk_order_reg + 3'd1)
              && (u_chk.out_beat_reg + {7'd0, skid_prev} - 9'd1 == u_chk.last_beat))
          : (!u_seq.emt_hdr_reg && (u_seq.emt_ptr_reg == u_chk.trk_order_reg)))));
      h_trk_behind : assert (!u_chk.armed_reg || trk_queued || ((q_len == 3'd0 ? u_chk.next_base_reg
          : u_seq.desc_base_reg[emt_slot]) == u_chk.trk_cell_reg - trk_src + trk_srcs));
      h_trk_src : assert (!u_chk.armed_reg || (tsrc < trk_srcs));
      h_trk_desc : assert (!trk_queued || ((u_seq.desc_fmt_reg[trk_slot] == u_chk.trk_fmt_reg)
          && (u_seq.desc_src_reg[trk_slot] == u_chk.trk_code_reg) && (u_seq.desc_egr_reg[trk_slot] == u_chk.trk_egr_reg)
          && (u_seq.desc_mask_reg[trk_slot] == u_chk.trk_mask_reg) && (u_seq.desc_ts_reg[trk_slot] == u_chk.trk_ts_reg)
          && (u_seq.desc_chan_reg[trk_slot] == u_chk.trk_chan_reg)
          && (u_seq.desc_base_reg[trk_slot] + trk_src == u_chk.trk_cell_reg)
          && (u_seq.desc_rq_reg[trk_slot] == u_chk.trk_rq_reg) && (u_seq.desc_zero_reg[trk_slot] == u_chk.trk_zero_reg)
          && (u_chk.trk_decided_reg == (trk_off < dec_off))
          && (!u_chk.trk_decided_reg || ((u_seq.desc_flag_reg[trk_slot] == u_chk.trk_flag_reg)
              && (u_seq.desc_gain_reg[trk_slot] == u_chk.trk_gain_reg)))));
      h_trk_decided_open : assert (!u_chk.armed_reg || trk_queued || u_chk.trk_decided_reg);
      h_trk_rq_fmt : assert (!u_chk.armed_reg || !(u_chk.trk_rq_reg && u_chk.trk_fmt_reg));
      h_trk_front : assert (!front_trk || front_ok);
      h_trk_back : assert (!back_trk || back_ok);
      // tracked read and data
      h_hit : assert (!u_chk.rd_hit_reg || (trk_queued && trk_present && trk_in_r1 && !u_seq.r1_zero_reg && !u_chk.got_reg));
      h_got : assert (!trk_queued || !trk_present || ((u_chk.got_reg || u_chk.rd_hit_reg) == trk_read));
      h_got_done : assert (!u_chk.armed_reg || trk_queued || !trk_present || u_chk.got_reg);
      h_r1_zero : assert (!(trk_queued && trk_in_r1) || (u_seq.r1_zero_reg == !trk_present));
      h_fifo_data : assert (!trk_in_fifo || ((trk_fifo_off < {4'd0, fifo_count})
          && (u_seq.u_data.mem_reg[trk_fifo_idx][trk_bit] == expected)));
      h_hold_data : assert (!(on_trk && u_chk.trk_fmt_reg && u_chk.half && (emit_beat > even_beat) && (emit_beat <= u_chk.target))
          || (u_seq.hold_reg[trk_src][u_chk.beat_bit] == expected));
    end
  end

endmodule
