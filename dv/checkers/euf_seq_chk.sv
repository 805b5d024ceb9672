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
    input logic [            4:0] free_cells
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
    .free_cells(free_cells)
);
