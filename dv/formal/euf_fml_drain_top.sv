// Drain bound proof harness: the 2x2 array under its legal environment and one drain checker per egress tile.
`include "euf_defs.vh"

module euf_fml_drain_top (
    input wire             clk,
    input wire [      3:0] fe_valid,
    input wire [ 4*64-1:0] fe_first_ts,
    input wire [      3:0] xe_ready,
    input wire [     15:0] drain_in,
    input wire [     15:0] lto_in
);

  localparam P = 4;
  localparam FLIT_W = 64;

  wire [9:0] cycle;

  euf_fml_env #(
      .FLIT_W(FLIT_W),
      .TRACKED_DATA(0)
  ) u_env (
      .clk(clk),
      .fe_valid(fe_valid),
      .fe_first_ts(fe_first_ts),
      .xe_ready(xe_ready),
      .drain_in(drain_in),
      .lto_in(lto_in),
      .trk_port(4'd0),
      .trk_ant(3'd0),
      .trk_pol(1'b0),
      .trk_chan({`EUF_CHAN_W{1'b0}}),
      .trk_time(3'd0),
      .trk_ts({`EUF_TS_W{1'b0}}),
      .trk_value(16'd0),
      .cycle(cycle),
      .rst_n(),
      .s_axis_tdata(),
      .s_axis_tvalid(),
      .s_axis_tready(),
      .s_axis_tlast(),
      .m_axis_tdata(),
      .m_axis_tvalid(),
      .m_axis_tready(),
      .m_axis_tlast(),
      .drain_value(),
      .lto_value(),
      .apb_done()
  );

  // CHECKERS
  // The checkers leave reset after the tiles had a whole reset cycle.
  wire checks_live = cycle >= 10'd8;

  // The tile signals below are left open here and tied to the tiles by the job script after
  // flattening, because the proof frontend takes no hierarchical names.
  genvar t;
  generate
    for (t = 0; t < P; t = t + 1) begin : gen_chk
      (* keep *) wire tile_rst_n;
      (* keep *) wire rnd_start;
      (* keep *) wire [`EUF_RND_W-1:0] rnd_num;
      (* keep *) wire [`EUF_TS_W-1:0] rnd_ts;
      (* keep *) wire [`EUF_GROUP_W-1:0] rnd_group;
      (* keep *) wire [`EUF_CFG_W-1:0] rnd_cfg;
      (* keep *) wire rnd_close;
      (* keep *) wire [`EUF_RND_W-1:0] rnd_close_num;
      (* keep *) wire [`EUF_CFG_W-1:0] act_cfg;
      (* keep *) wire rel_valid;
      (* keep *) wire rel_ready;
      (* keep *) wire [`EUF_TS_W-1:0] rel_ts;
      (* keep *) wire [`EUF_CHAN_W-1:0] rel_chan;

      euf_drain_chk #(
          .P(P),
          .TILE(t)
      ) u_chk (
          .clk(clk),
          .rst_n(tile_rst_n && checks_live),
          .rnd_start(rnd_start),
          .rnd_num(rnd_num),
          .rnd_ts(rnd_ts),
          .rnd_group(rnd_group),
          .rnd_cfg(rnd_cfg),
          .rnd_close(rnd_close),
          .rnd_close_num(rnd_close_num),
          .act_cfg(act_cfg),
          .rel_valid(rel_valid),
          .rel_ready(rel_ready),
          .rel_ts(rel_ts),
          .rel_chan(rel_chan),
          .m_axis_tready(xe_ready[t])
      );
    end
  endgenerate

endmodule
