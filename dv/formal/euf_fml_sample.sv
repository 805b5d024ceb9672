// Sample proof harness: the 2x2 array under its legal environment and the tracked-sample checker.
`include "euf_defs.vh"

module euf_fml_sample #(
    parameter PORT = -1,  // source port of the sample, -1 for free
    parameter ANT  = -1,  // antenna within the port, -1 for free
    parameter POL  = -1,  // polarization, -1 for free
    parameter FIRST_TS_W = 64,  // free low bits of each port's first timestamp
    parameter GAPS = 1  // ingress valid free, or else high from the start of traffic
) (
    input wire             clk,
    input wire [      3:0] fe_valid,
    input wire [ 4*64-1:0] fe_first_ts,
    input wire [      3:0] xe_ready,
    input wire [     15:0] drain_in,
    input wire [     15:0] lto_in
);

  localparam AXIS_W = 4 * `EUF_AXIS_W;

  // TRACKED SAMPLE
  (* anyconst *) reg [3:0] any_port;
  (* anyconst *) reg [2:0] any_ant;
  (* anyconst *) reg any_pol;
  wire [3:0] trk_port = (PORT < 0) ? any_port : PORT;
  wire [2:0] trk_ant = (ANT < 0) ? any_ant : ANT;
  wire trk_pol = (POL < 0) ? any_pol : POL;
  (* anyconst *) reg [`EUF_CHAN_W-1:0] trk_chan;
  (* anyconst *) reg [2:0] trk_time;
  (* anyconst *) reg [`EUF_TS_W-1:0] trk_ts;
  (* anyconst *) reg [15:0] trk_value;
  always @(*) begin
    assume (trk_port < 4'd4);
    assume (trk_value != 16'd0);
  end

  wire              rst_n;
  wire [AXIS_W-1:0] s_axis_tdata;
  wire [       3:0] s_axis_tvalid;
  wire [       3:0] s_axis_tready;
  wire [       3:0] s_axis_tlast;
  wire [AXIS_W-1:0] m_axis_tdata;
  wire [       3:0] m_axis_tvalid;
  wire [       3:0] m_axis_tready;
  wire [       3:0] m_axis_tlast;

  euf_fml_env #(
      .FLIT_W(256),
      .TRACKED_DATA(1),
      .FIRST_TS_W(FIRST_TS_W),
      .GAPS(GAPS)
  ) u_env (
      .clk(clk),
      .fe_valid(fe_valid),
      .fe_first_ts(fe_first_ts),
      .xe_ready(xe_ready),
      .drain_in(drain_in),
      .lto_in(lto_in),
      .trk_port(trk_port),
      .trk_ant(trk_ant),
      .trk_pol(trk_pol),
      .trk_chan(trk_chan),
      .trk_time(trk_time),
      .trk_ts(trk_ts),
      .trk_value(trk_value),
      .cycle(),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .drain_value(),
      .lto_value(),
      .apb_done()
  );

  euf_sample_chk #(
      .MESH_X(2),
      .MESH_Y(2)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .fml_port(trk_port),
      .fml_ant(trk_ant),
      .fml_pol(trk_pol),
      .fml_chan(trk_chan),
      .fml_time(trk_time),
      .fml_ts(trk_ts)
  );

endmodule
