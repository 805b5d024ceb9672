// Bound checker for the sequencer: beat and read handshakes, decisions, block length and cell frees.
`include "euf_defs.vh"

module euf_seq_chk #(
    parameter int P = 16,
    parameter int CELL_W = 6,
    parameter int FLIT_W = 256,
    parameter int EG_W = 256,
    parameter int BF_MODE = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      rel_valid,
    input logic                      rel_ready,
    input logic                      rel_fmt,
    input logic                      dec_valid,
    input logic [          EG_W-1:0] eg_data,
    input logic                      eg_valid,
    input logic                      eg_ready,
    input logic                      eg_last,
    input logic                      eg_rq,
    input logic                      eg_zero,
    input logic [`EUF_RT_GAIN_W-1:0] eg_gain,
    input logic [               2:0] dec_ptr,
    input logic [               3:0] desc_dec,
    input logic [               3:0] desc_rq,
    input logic                      rd_valid,
    input logic                      rd_ready,
    input logic [        CELL_W-1:0] rd_cell,
    input logic [               1:0] rd_flit,
    input logic                      r1_valid_reg,
    input logic [               3:0] data_count,
    input logic                      free_valid,
    input logic [               4:0] free_cells,
    input logic [               2:0] wr_ptr,
    input logic [               2:0] rdr_ptr,
    input logic [               2:0] emt_ptr,
    input logic [               1:0] desc_src    [4],
    input logic [               3:0] desc_fmt,
    input logic [               3:0] rdr_src,
    input logic [               1:0] rdr_flit,
    input logic                      emt_hdr,
    input logic [               2:0] emt_time,
    input logic [               3:0] emt_src,
    input logic                      emt_half,
    input logic                      beat_valid,
    input logic                      beat_load,
    input logic [          EG_W-1:0] beat_data,
    input logic                      beat_last,
    input logic                      beat_rq,
    input logic                      beat_zero,
    input logic [`EUF_RT_GAIN_W-1:0] beat_gain,
    input logic [               1:0] skid_valid,
    input logic [   `EUF_AXIS_W-1:0] m_axis_tdata,
    input logic                      m_axis_tvalid,
    input logic                      m_axis_tready,
    input logic                      m_axis_tlast,
    input logic                      bf_block
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int DataDepth = 8;

  // BEAT HANDSHAKE
  a_beat_stable :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && !eg_ready) |=>
      (eg_valid && $stable(
      eg_data
  ) && $stable(
      eg_last
  ) && $stable(
      eg_rq
  ) && $stable(
      eg_zero
  ) && $stable(
      eg_gain
  )));

  a_no_valid_in_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> !eg_valid);

  // BANK READ HANDSHAKE
  a_read_stable :
  assert property (@(posedge clk) disable iff (chk_off)
      (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      rd_cell
  ) && $stable(
      rd_flit
  )));

  // A read waits two cycles at most, since a held bank write goes first for one cycle and no
  // three writes in a row share a bank.
  a_read_stall_run :
  assert property (@(posedge clk) disable iff (chk_off)
      (rd_valid && !rd_ready) [* 2] |=> rd_ready);

  a_flit_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) r1_valid_reg |-> (int'(data_count) < DataDepth));

  // FLIT BOOKKEEPING
  // The block queue, the reader and the emitter agree on the flits in flight: the flit FIFO and
  // the read in progress hold exactly the flits read and not yet sent. The unit proof of the
  // sequencer's bound takes these as proved.
  function automatic int code_srcs(logic [1:0] code);
    return code[1] ? P / 4 : (code[0] ? P / 2 : P);
  endfunction

  int   queued;
  int   ahead;
  int   emt_srcs;
  int   rdr_srcs;
  int   sent;
  int   read_here;
  int   between;
  int   in_flight;
  int   held;
  logic emt_fmt4;

  always_comb begin
    queued = int'(3'(wr_ptr - emt_ptr));
    ahead = int'(3'(rdr_ptr - emt_ptr));
    emt_srcs = code_srcs(desc_src[emt_ptr[1:0]]);
    rdr_srcs = code_srcs(desc_src[rdr_ptr[1:0]]);
    emt_fmt4 = (desc_fmt[emt_ptr[1:0]] == `EUF_FMT_4B);
    if (emt_hdr) sent = 0;
    else if (!emt_fmt4) sent = int'(emt_time) * emt_srcs + int'(emt_src);
    else sent = int'(emt_time[2:1]) * emt_srcs + (emt_time[0] ? emt_srcs : int'(emt_src));
    read_here = int'(rdr_flit) * rdr_srcs + int'(rdr_src);
    between   = 0;
    for (int k = 1; k < 4; k++) begin
      if (k < ahead) between += 4 * code_srcs(desc_src[2'(emt_ptr[1:0]+2'(k))]);
    end
    in_flight = (ahead == 0) ? read_here - sent : 4 * emt_srcs - sent + between + read_here;
    held = int'(data_count) + int'(r1_valid_reg);
  end

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (chk_off) (queued <= 4) && (ahead <= queued));

  // DECISIONS
  // Decisions arrive in release order, each for a block in the queue. The blocks from the
  // emitter's up to the decision pointer hold theirs, and the header waits for it.
  int decided;
  always_comb decided = int'(3'(dec_ptr - emt_ptr));

  a_decision_for_queued_block :
  assert property (@(posedge clk) disable iff (chk_off) dec_valid |-> (decided < queued));

  a_decided_blocks :
  assert property (@(posedge clk) disable iff (chk_off)
      (decided <= queued) && (emt_hdr || decided > 0));

  for (genvar k = 0; k < 4; k++) begin : g_decided
    wire [1:0] offset = 2'(k) - emt_ptr[1:0];  // slot k's place behind the emitter's block

    a_decided_bit :
    assert property (@(posedge clk) disable iff (chk_off)
        (int'(offset) < queued) |-> (desc_dec[k] == (int'(offset) < decided)));
  end

  a_reader_idle :
  assert property (@(posedge clk) disable iff (chk_off)
      (ahead == queued) |-> ((rdr_src == 4'd0) && (rdr_flit == 2'd0)));

  a_reader_source :
  assert property (@(posedge clk) disable iff (chk_off)
      (ahead != queued) |-> (int'(rdr_src) < rdr_srcs));

  a_emitter_position :
  assert property (@(posedge clk) disable iff (chk_off)
      !emt_hdr |-> ((queued != 0) && (int'(emt_src) < emt_srcs) &&
                    (emt_time <= (emt_fmt4 ? 3'd7 : 3'd3))));

  a_emitter_half :
  assert property (@(posedge clk) disable iff (chk_off)
      emt_half |-> (!emt_hdr && !emt_fmt4 && !desc_rq[emt_ptr[1:0]]));

  a_rq_only_8b :
  assert property (@(posedge clk) disable iff (chk_off)
      (queued != 0) |-> !(emt_fmt4 && desc_rq[emt_ptr[1:0]]));

  a_flits_in_flight :
  assert property (@(posedge clk) disable iff (chk_off) (held == in_flight) && (held <= DataDepth));

  // BLOCK LENGTH AND BEAT KINDS
  // A block is one header beat and 8 * S data beats, or 4 * S with rq, S and rq read from the
  // header. A requantized block's data beats carry whole flits with eg_rq set, the others carry
  // the beat in the low 128 bits. Zeroing marks only the data beats of a flagged block.
  int   beat_in_block;
  int   block_srcs;
  logic block_rq;
  logic block_flag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_in_block <= 0;
      block_srcs <= 0;
      block_rq <= 1'b0;
      block_flag <= 1'b0;
    end else if (eg_valid && eg_ready) begin
      if (beat_in_block == 0) begin
        block_srcs <= P >> ((eg_data[`EUF_EH_SRC_LSB+:2] > 2) ? 2 : eg_data[`EUF_EH_SRC_LSB+:2]);
        block_rq   <= eg_data[`EUF_EH_RQ_BIT];
        block_flag <= eg_data[`EUF_EH_FLAG_BIT];
      end
      beat_in_block <= eg_last ? 0 : beat_in_block + 1;
    end
  end

  a_header_sync :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && beat_in_block == 0) |->
      (eg_data[`EUF_EH_SYNC_LSB+:16] == `EUF_EH_SYNC && !eg_last && !eg_rq && !eg_zero
       && (eg_data >> `EUF_AXIS_W) == '0));

  a_header_rq_fmt :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && beat_in_block == 0 && eg_data[`EUF_EH_RQ_BIT]) |->
      (eg_data[`EUF_EH_FMT_BIT] == `EUF_FMT_4B));

  a_block_length :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && eg_ready && beat_in_block > 0) |->
      (eg_last == (beat_in_block == (block_rq ? 4 : 8) * block_srcs)));

  a_data_beat_kind :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && beat_in_block > 0) |->
      ((eg_rq == block_rq) && (!eg_zero || block_flag)
       && (block_rq || eg_data[EG_W-1:FLIT_W/2] == '0)));

  a_block_zero_steady :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && eg_ready && beat_in_block > 0 && !eg_last) |=>
      (!eg_valid || (eg_zero == $past(
      eg_zero
  )) && (eg_gain == $past(
      eg_gain
  ))));

  // RELEASE TO HEADER
  // An 8+8 block, rq or not, released into an empty sequencer has its header at the skid output
  // exactly four cycles later when its first read is granted at once. The requantizer's two
  // stages make it six at the egress port. A 4+4 header waits for more flits.
  wire seq_empty = (queued == 0) && (data_count == 0) && !r1_valid_reg && !eg_valid;

  a_header_latency :
  assert property (@(posedge clk) disable iff (chk_off)
      (rel_valid && rel_ready && rel_fmt == `EUF_FMT_8B && seq_empty) ##1 (rd_ready || !rd_valid) |=>
      !eg_valid ##1 !eg_valid ##1 (eg_valid && beat_in_block == 0));

  // SKID BUFFER
  // Every beat that the emitter loads leaves at the port side in the same order, once, and the
  // buffer holds at most two. The emitter's load depends only on the buffer's own state, and it
  // is refused only when both entries are full.
  localparam int SkidDepth = 2;
  localparam int SkidW = EG_W + 3 + `EUF_RT_GAIN_W;

  logic [SkidW-1:0] skid_model[$];
  logic [SkidW-1:0] skid_head;
  int               skid_count;

  always_comb begin
    skid_count = skid_model.size();
    skid_head  = (skid_count > 0) ? skid_model[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_model.delete();
    end else begin
      if (eg_valid && eg_ready && skid_model.size() > 0) void'(skid_model.pop_front());
      if (beat_load) skid_model.push_back({beat_data, beat_last, beat_rq, beat_zero, beat_gain});
    end
  end

  a_skid_valid :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid == (skid_count > 0)) && (skid_count <= SkidDepth)
      && (int'(skid_valid[0]) + int'(skid_valid[1]) == skid_count));

  a_skid_order :
  assert property (@(posedge clk) disable iff (chk_off)
      eg_valid |-> ({eg_data, eg_last, eg_rq, eg_zero, eg_gain} == skid_head));

  // The requantizer's multiplier is isolated by a zero gain outside rq beats.
  a_gain_isolated :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && !eg_rq) |-> (eg_gain == '0));

  a_skid_room :
  assert property (@(posedge clk) disable iff (chk_off)
      beat_valid |-> (beat_load == (skid_count < SkidDepth)));

  a_skid_drain :
  assert property (@(posedge clk) disable iff (chk_off)
      (skid_count == SkidDepth && eg_ready) |=> (skid_count < SkidDepth));

  // CELL FREE
  // The cells go back one cycle after the last beat entered the skid buffer, so before that beat
  // leaves, or in the cycle it leaves. Their count is the source count of the block's header.
  int free_model[$];
  int free_pending;
  int free_oldest;

  always_comb begin
    free_pending = free_model.size() + int'(free_valid);
    free_oldest  = (free_model.size() > 0) ? free_model[0] : int'(free_cells);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_model.delete();
    end else begin
      if (free_valid) free_model.push_back(int'(free_cells));
      if (eg_valid && eg_ready && eg_last && free_model.size() + int'(free_valid) > 0)
        void'(free_model.pop_front());
    end
  end

  a_free_with_last :
  assert property (@(posedge clk) disable iff (chk_off)
      free_valid |-> $past(rst_n) && $past(beat_load && beat_last));

  // HEADER MODE BITS
  // The bf bit tells the two kinds of port apart. A beamformer block is never flagged or
  // requantized.
  a_header_bf_bit :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && beat_in_block == 0) |-> (eg_data[`EUF_EH_BF_BIT] == (BF_MODE != 0)));

  a_header_bf_plain :
  assert property (@(posedge clk) disable iff (chk_off)
      (BF_MODE != 0 && eg_valid && beat_in_block == 0) |->
      (!eg_data[`EUF_EH_FLAG_BIT] && !eg_data[`EUF_EH_RQ_BIT]));

  // BEAMFORMER PORT
  // The two port stages pass the skid buffer's beats on in order, at most two at a time, and
  // bf_block marks the handshake of every last beat, once per released block.
  if (BF_MODE != 0) begin : g_bf
    logic [`EUF_AXIS_W:0] port_model[$];
    int released;
    int sent;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_model.delete();
        released <= 0;
        sent <= 0;
      end else begin
        if (m_axis_tvalid && m_axis_tready && port_model.size() > 0) void'(port_model.pop_front());
        if (eg_valid && eg_ready) port_model.push_back({eg_last, eg_data[`EUF_AXIS_W-1:0]});
        released <= released + ((rel_valid && rel_ready) ? 1 : 0);
        sent <= sent + (bf_block ? 1 : 0);
      end
    end

    a_bf_port_stable :
    assert property (@(posedge clk) disable iff (chk_off)
        (m_axis_tvalid && !m_axis_tready) |=>
        (m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tlast)));

    a_bf_port_no_valid_in_reset :
    assert property (@(posedge clk) $past(!rst_n) |-> !m_axis_tvalid);

    a_bf_port_order :
    assert property (@(posedge clk) disable iff (chk_off)
        m_axis_tvalid |-> ((port_model.size() > 0) && ({m_axis_tlast, m_axis_tdata} == port_model[0])));

    a_bf_port_depth :
    assert property (@(posedge clk) disable iff (chk_off) port_model.size() <= 2);

    a_bf_block_at_last :
    assert property (@(posedge clk) disable iff (chk_off)
        bf_block == (m_axis_tvalid && m_axis_tready && m_axis_tlast));

    a_bf_block_once :
    assert property (@(posedge clk) disable iff (chk_off) bf_block |-> (sent < released));
  end else begin : g_xe
    a_xe_port_idle :
    assert property (@(posedge clk) disable iff (chk_off) !m_axis_tvalid && !bf_block);
  end

  a_free_before_last :
  assert property (@(posedge clk) disable iff (chk_off)
      (eg_valid && eg_ready && eg_last) |-> ((free_pending > 0) && (free_oldest == block_srcs)));

endmodule

bind euf_seq euf_seq_chk #(
    .P(P),
    .CELL_W(CELL_W),
    .FLIT_W(FLIT_W),
    .EG_W(EG_W),
    .BF_MODE(BF_MODE)
) u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rel_valid(rel_valid),
    .rel_ready(rel_ready),
    .rel_fmt(rel_fmt),
    .dec_valid(dec_valid),
    .eg_data(eg_data),
    .eg_valid(eg_valid),
    .eg_ready(skid_ready),
    .eg_last(eg_last),
    .eg_rq(eg_rq),
    .eg_zero(eg_zero),
    .eg_gain(eg_gain),
    .dec_ptr(dec_ptr_reg),
    .desc_dec(desc_dec_reg),
    .desc_rq(desc_rq_reg),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_cell(rd_cell),
    .rd_flit(rd_flit),
    .r1_valid_reg(r1_valid_reg),
    .data_count(data_count),
    .free_valid(free_valid),
    .free_cells(free_cells),
    .wr_ptr(wr_ptr_reg),
    .rdr_ptr(rdr_ptr_reg),
    .emt_ptr(emt_ptr_reg),
    .desc_src(desc_src_reg),
    .desc_fmt(desc_fmt_reg),
    .rdr_src(rdr_src_reg),
    .rdr_flit(rdr_flit_reg),
    .emt_hdr(emt_hdr_reg),
    .emt_time(emt_time_reg),
    .emt_src(emt_src_reg),
    .emt_half(emt_half_reg),
    .beat_valid(beat_valid),
    .beat_load(beat_load),
    .beat_data(beat_data),
    .beat_last(beat_last),
    .beat_rq(beat_rq),
    .beat_zero(beat_zero),
    .beat_gain(beat_gain),
    .skid_valid(skid_valid_reg),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .bf_block(bf_block)
);
