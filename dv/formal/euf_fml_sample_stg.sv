// Sample proof harness of the staging: every read is answered once, in order, on time.
`include "euf_defs.vh"
module euf_fml_sample_stg (
    `include "euf_fml_stg_ports.svh"
);

  `include "euf_fml_stg_dut.svh"

  // READ SPACING
  // The injector keeps three idle cycles between two reads (a_inj_read_spacing, proved by the
  // injector jobs).
  logic [2:0] req_hist_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      req_hist_reg <= '0;
    end else begin
      req_hist_reg <= {req_hist_reg[1:0], stg_rd_req};
    end
  end

  always @(*) begin
    if (live && stg_rd_req) begin
      a_env_read_spacing : assume (req_hist_reg == '0);
    end
  end

  // ANSWERS
  // Each read is answered in the second cycle after its request, a hit as a first word and a
  // last word in the next cycle, a miss as one beat marked last, and no beat comes otherwise.
  logic second_word_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      second_word_reg <= 1'b0;
    end else begin
      second_word_reg <= stg_rsp_valid && stg_rsp_hit && !stg_rsp_last;
    end
  end

  wire answer_due = req_hist_reg[1];
  wire second_word_reg_next = stg_rsp_valid && stg_rsp_hit && !stg_rsp_last;

  always @(*) begin
    if (live) begin
      a_stg_answer : assert (stg_rsp_valid == (answer_due || second_word_reg)
          && (!answer_due || (stg_rsp_hit != stg_rsp_last))
          && (!second_word_reg || (stg_rsp_hit && stg_rsp_last)));
      // helpers
      h_read_stage : assert (u_stg.rq_valid_reg == req_hist_reg[0]
          && u_stg.u_port.rd1_valid_reg == second_word_reg_next);
    end
  end

endmodule
