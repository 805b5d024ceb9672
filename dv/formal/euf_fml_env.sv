// Legal F-engine, X-engine and APB environment around the 2x2 array for the proofs.
`include "euf_defs.vh"

module euf_fml_env #(
    parameter FLIT_W       = 256,
    parameter TRACKED_DATA = 1,
    parameter FIRST_TS_W   = 64,  // free low bits of each port's first timestamp
    parameter GAPS         = 1  // ingress valid free, or else high from the start of traffic
) (
    input wire clk,

    // FREE INPUTS
    input wire [      3:0] fe_valid,
    input wire [   4*64-1:0] fe_first_ts,
    input wire [      3:0] xe_ready,
    input wire [     15:0] drain_in,
    input wire [     15:0] lto_in,

    // TRACKED SAMPLE
    input wire [          3:0] trk_port,
    input wire [          2:0] trk_ant,
    input wire                 trk_pol,
    input wire [`EUF_CHAN_W-1:0] trk_chan,
    input wire [          2:0] trk_time,
    input wire [   `EUF_TS_W-1:0] trk_ts,
    input wire [         15:0] trk_value,

    // SEEN AT THE PORTS
    output wire [       9:0] cycle,
    output wire              rst_n,
    output wire [4*128-1:0] s_axis_tdata,
    output wire [      3:0] s_axis_tvalid,
    output wire [      3:0] s_axis_tready,
    output wire [      3:0] s_axis_tlast,
    output wire [4*128-1:0] m_axis_tdata,
    output wire [      3:0] m_axis_tvalid,
    output wire [      3:0] m_axis_tready,
    output wire [      3:0] m_axis_tlast,
    output wire [     15:0] drain_value,
    output wire [     15:0] lto_value,
    output wire             apb_done
);

  // CONSTANTS
  localparam P = 4;
  localparam AXIS_W = `EUF_AXIS_W;
  localparam [13:0] FRAME_LAST = 14'd8192;  // header and 1,024 channels of 8 beats
  localparam [4:0] CBLK = 5'd2;
  localparam [9:0] RESET_CYCLES = 10'd4;
  localparam [9:0] TRAFFIC_START = 10'd8;  // ingress ready is high from here on
  localparam [9:0] APB_START = 10'd9;
  localparam [63:0] FIRST_TS_MASK = (FIRST_TS_W >= 64) ? {64{1'b1}} : ((64'd1 << FIRST_TS_W) - 64'd1);
  localparam [31:0] CTRL_RUN = 32'h0000_0201;  // run, 8+8, all sources and egress ports, 1,024 channels

  // TIME AND RESET
  reg [9:0] cycle_reg = 10'd0;
  always @(posedge clk) begin
    if (cycle_reg != 10'h3FF) begin
      cycle_reg <= cycle_reg + 1'b1;
    end
  end
  assign cycle = cycle_reg;
  assign rst_n = cycle_reg >= RESET_CYCLES;

  // REGISTER VALUES
  // The drain bound and link timeout are free 16-bit values, fixed from the first cycle.
  reg [15:0] drain_reg;
  reg [15:0] lto_reg;
  always @(posedge clk) begin
    if (cycle_reg == 10'd0) begin
      drain_reg <= drain_in;
      lto_reg   <= lto_in;
    end
  end
  assign drain_value = drain_reg;
  assign lto_value   = lto_reg;

  // APB SEQUENCE
  // DRAIN, LTO, CTRL with run set, then CMD.commit, each a legal two-phase write.
  reg [2:0] apb_step_reg = 3'd0;
  reg       apb_access_reg = 1'b0;
  wire      apb_busy = (cycle_reg >= APB_START) && (apb_step_reg < 3'd4);
  wire      s_apb_pready;
  reg [15:0] apb_addr;
  reg [31:0] apb_data;
  always @(*) begin
    case (apb_step_reg)
      3'd0: begin
        apb_addr = `EUF_RA_DRAIN;
        apb_data = {16'd0, drain_reg};
      end
      3'd1: begin
        apb_addr = `EUF_RA_LTO;
        apb_data = {16'd0, lto_reg};
      end
      3'd2: begin
        apb_addr = `EUF_RA_CTRL;
        apb_data = CTRL_RUN;
      end
      default: begin
        apb_addr = `EUF_RA_CMD;
        apb_data = 32'd1;
      end
    endcase
  end
  always @(posedge clk) begin
    if (apb_busy) begin
      if (!apb_access_reg) begin
        apb_access_reg <= 1'b1;
      end else if (s_apb_pready) begin
        apb_access_reg <= 1'b0;
        apb_step_reg   <= apb_step_reg + 1'b1;
      end
    end
  end
  assign apb_done = apb_step_reg == 3'd4;

  // F-ENGINES
  // Legal frames of the configured format: a valid header with a free first timestamp, then
  // timestamps in sequence, 1,024 channels and tlast on the last beat. Valid is free. Every
  // sample is zero but the tracked one, which carries its nonzero value.
  wire [13:0] trk_beat = {trk_chan[10:0], 3'd0} + {trk_time[1:0], 1'b0} + trk_ant[2] + 1'b1;
  wire [127:0] trk_lane = {112'd0, trk_value} << {trk_ant[1:0], trk_pol, 4'd0};
  wire trk_in_frame = !trk_time[2] && (trk_chan < 13'd1024);
  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : gen_fe
      localparam [3:0] PORT_ID = p;
      reg [13:0] beat_reg = 14'd0;
      reg started_reg = 1'b0;
      reg [63:0] ts_reg = 64'd0;
      wire [63:0] first_ts = fe_first_ts[p*64+:64] & FIRST_TS_MASK;
      wire [63:0] ts = started_reg ? ts_reg + 64'd4 : first_ts;
      wire [127:0] header = {
        `EUF_IH_SYNC, 22'd0, CBLK, `EUF_FMT_8B, PORT_ID, ts
      };
      wire trk_here = TRACKED_DATA && trk_in_frame && (trk_port == PORT_ID)
          && (ts_reg == trk_ts) && (beat_reg == trk_beat);
      wire [127:0] payload = trk_here ? trk_lane : 128'd0;
      wire valid = (fe_valid[p] || !GAPS) && (cycle_reg >= TRAFFIC_START);
      assign s_axis_tvalid[p] = valid;
      assign s_axis_tdata[p*AXIS_W+:AXIS_W] = (beat_reg == 14'd0) ? header : payload;
      assign s_axis_tlast[p] = beat_reg == FRAME_LAST;
      always @(posedge clk) begin
        if (valid && s_axis_tready[p]) begin
          beat_reg <= (beat_reg == FRAME_LAST) ? 14'd0 : beat_reg + 1'b1;
          if (beat_reg == 14'd0) begin
            started_reg <= 1'b1;
            ts_reg <= ts;
          end
        end
      end
    end
  endgenerate

  assign m_axis_tready = xe_ready;

  // DESIGN
  euf_top #(
      .MESH_X(2),
      .MESH_Y(2),
      .STG_BYTES(8192),
      .FLIT_W(FLIT_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(1'b1),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_bf_tdata(),
      .m_axis_bf_tvalid(),
      .m_axis_bf_tready(1'b1),
      .m_axis_bf_tlast(),
      .s_apb_psel(apb_busy),
      .s_apb_penable(apb_busy && apb_access_reg),
      .s_apb_pwrite(1'b1),
      .s_apb_paddr(apb_addr),
      .s_apb_pwdata(apb_data),
      .s_apb_pstrb(4'hF),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(),
      .irq()
  );

endmodule
