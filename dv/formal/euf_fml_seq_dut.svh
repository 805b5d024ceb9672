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

  // SEQUENCER INSTANCE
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
      .eg_ready(eg_ready),
      .eg_data(eg_data),
      .eg_last(eg_last),
      .eg_rq(eg_rq),
      .eg_zero(eg_zero),
      .eg_gain(eg_gain),
      .busy(seq_busy)
  );
