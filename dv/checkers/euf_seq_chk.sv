// Bound checker for the sequencer: stream and read handshakes, block length and cell frees.
`include "euf_defs.vh"

module euf_seq_chk #(
    parameter int P = 16,
    parameter int CELL_W = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`EUF_AXIS_W-1:0] m_axis_tdata,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic                   m_axis_tlast,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [     CELL_W-1:0] rd_cell,
    input logic [            1:0] rd_flit,
    input logic                   r1_valid_reg,
    input logic [            3:0] data_count,
    input logic                   free_valid,
    input logic [            4:0] free_cells,
    input logic [            2:0] wr_ptr,
    input logic [            2:0] rdr_ptr,
    input logic [            2:0] emt_ptr,
    input logic [            1:0] desc_src      [4],
    input logic [            3:0] desc_fmt,
    input logic [            3:0] rdr_src,
    input logic [            1:0] rdr_flit,
    input logic                   emt_hdr,
    input logic [            2:0] emt_time,
    input logic [            3:0] emt_src,
    input logic                   emt_half
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  localparam int DataDepth = 8;

  // STREAM HANDSHAKE
  a_stream_stable :
  assert property (@(posedge clk) disable iff (chk_off)
      (m_axis_tvalid && !m_axis_tready) |=>
      (m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  )));

  a_no_valid_in_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> !m_axis_tvalid);

  // BANK READ HANDSHAKE
  a_read_stable :
  assert property (@(posedge clk) disable iff (chk_off)
      (rd_valid && !rd_ready) |=> (rd_valid && $stable(
      rd_cell
  ) && $stable(
      rd_flit
  )));

  a_flit_fifo_room :
  assert property (@(posedge clk) disable iff (chk_off) r1_valid_reg |-> (int'(data_count) < DataDepth));

  // FLIT BOOKKEEPING
  // The block queue, the reader and the emitter agree on the flits in flight: the flit FIFO and
  // the read in progress hold exactly the flits read and not yet sent. The unit proof of the
  // sequencer's bound takes these as proved.
  function automatic int code_srcs(logic [1:0] code);
    return code[1] ? P / 4 : (code[0] ? P / 2 : P);
  endfunction

  int queued;
  int ahead;
  int emt_srcs;
  int rdr_srcs;
  int sent;
  int read_here;
  int between;
  int in_flight;
  int held;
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
    between = 0;
    for (int k = 1; k < 4; k++) begin
      if (k < ahead) between += 4 * code_srcs(desc_src[2'(emt_ptr[1:0] + 2'(k))]);
    end
    in_flight = (ahead == 0) ? read_here - sent : 4 * emt_srcs - sent + between + read_here;
    held = int'(data_count) + int'(r1_valid_reg);
  end

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (chk_off) (queued <= 4) && (ahead <= queued));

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
  assert property (@(posedge clk) disable iff (chk_off) emt_half |-> (!emt_hdr && !emt_fmt4));

  a_flits_in_flight :
  assert property (@(posedge clk) disable iff (chk_off)
      (held == in_flight) && (held <= DataDepth));

  // BLOCK LENGTH
  // A block is one header beat and 8 * S data beats, S read from the header.
  int beat_in_block;
  int block_srcs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_in_block <= 0;
      block_srcs <= 0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      if (beat_in_block == 0) begin
        block_srcs <= P >> ((m_axis_tdata[`EUF_EH_SRC_LSB+:2] > 2) ? 2 :
            m_axis_tdata[`EUF_EH_SRC_LSB+:2]);
      end
      beat_in_block <= m_axis_tlast ? 0 : beat_in_block + 1;
    end
  end

  a_header_sync :
  assert property (@(posedge clk) disable iff (chk_off)
      (m_axis_tvalid && beat_in_block == 0) |->
      (m_axis_tdata[`EUF_EH_SYNC_LSB+:16] == `EUF_EH_SYNC && !m_axis_tlast));

  a_block_length :
  assert property (@(posedge clk) disable iff (chk_off)
      (m_axis_tvalid && m_axis_tready && beat_in_block > 0) |->
      (m_axis_tlast == (beat_in_block == 8 * block_srcs)));

  // CELL FREE
  // The cells go back one cycle after the last beat entered the output register.
  a_free_with_last :
  assert property (@(posedge clk) disable iff (chk_off)
      free_valid |-> (m_axis_tvalid && m_axis_tlast && int'(free_cells) == block_srcs));

endmodule

bind euf_seq euf_seq_chk #(
    .P(P),
    .CELL_W(CELL_W)
) u_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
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
    .emt_half(emt_half_reg)
);
