// Cover harness of the staging cell job with its inputs narrowed to one group and one read.
`include "euf_defs.vh"
module euf_fml_stg_cell_guide (
    `include "euf_fml_stg_ports.svh",
    input logic trk_pick
);

  // NARROWED INPUTS
  // These only remove behaviour, so a trace found here is also a trace of the proof harness.
  // They keep the cover search on one group so that a solver reaches its read after about
  // 130 cycles, the 32 writes of the group at one word per four cycles being most of them.
  // The pointer may step to group 1, since a round start moves it one group on.
  logic boot_reg = 1'b1;
  always @(posedge clk) boot_reg <= 1'b0;
  always @(*) begin
    if (!boot_reg) begin
      g_rst : assume (rst_n_free);
    end
    g_no_abort : assume (!ing_wr_abort && !ing_wr_late && !cfg_activate && !halted && !vec_halt);
    g_group : assume (!ing_wr_valid || (ing_wr_group == '0 && ing_wr_tag == '0));
    g_nx : assume (!ing_nx_valid || ing_nx_group == '0);
    g_ptr : assume (ptr_ts == '0 && ptr_group <= 9'd1);
    g_read : assume (!stg_rd_req || (stg_rd_group == '0 && stg_rd_ts == '0 && stg_rd_cell == '0));
  end

  euf_fml_sample_stg_cell u_h (.*);
endmodule
