// Egress requantizer: scales 8+8 flits by the block gain into 4+4 beats, and zeroes flagged blocks.
`include "euf_defs.vh"

module euf_requant #(
    parameter FLIT_W = 256,
    parameter EG_W   = (FLIT_W > `EUF_AXIS_W) ? FLIT_W : `EUF_AXIS_W  // never below a header
) (
    input wire clk,
    input wire rst_n,

    // beats from the sequencer
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [          EG_W-1:0] s_data,
    input  wire                      s_last,
    input  wire                      s_rq,
    input  wire                      s_zero,
    input  wire [`EUF_RT_GAIN_W-1:0] s_gain,

    // egress stream
    output wire [`EUF_AXIS_W-1:0] m_axis_tdata,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire                   m_axis_tlast,

    output wire [`EUF_SAT_W-1:0] sat_inc,
    output wire                  busy
);

  localparam AXIS_W = `EUF_AXIS_W;
  localparam GAIN_W = `EUF_RT_GAIN_W;
  localparam COMP_W = 8;  // 8+8 input component
  localparam NIB_W = 4;  // 4+4 output component
  localparam COMPS = FLIT_W / COMP_W;  // 32 at full width
  localparam PROD_W = COMP_W + GAIN_W;
  localparam FRAC = `EUF_RQ_FRAC;
  localparam SCALED_W = PROD_W - FRAC;
  localparam SAT_W = `EUF_SAT_W;
  localparam [NIB_W-1:0] LIMIT = `EUF_RQ_LIMIT;
  localparam [SCALED_W-1:0] LIMIT_POS = `EUF_RQ_LIMIT;
  localparam [SCALED_W-1:0] LIMIT_NEG = -`EUF_RQ_LIMIT;
  localparam [PROD_W-1:0] HALF_UP = 1 << (FRAC - 1);  // ties of a positive product go up
  localparam [PROD_W-1:0] HALF_DOWN = (1 << (FRAC - 1)) - 1;  // and of a negative one down

  // HANDSHAKE
  reg  mul_valid_reg;
  reg  mul_last_reg;
  reg  mul_rq_reg;
  reg  mul_zero_reg;
  reg  out_valid_reg;
  reg  out_last_reg;

  wire out_ready = ~out_valid_reg | m_axis_tready;
  wire mul_ready = ~mul_valid_reg | out_ready;
  wire mul_load = s_valid & mul_ready;
  wire out_load = mul_valid_reg & out_ready;
  assign s_ready = mul_ready;

  // MULTIPLY STAGE
  // The multipliers see zero operands outside rq beats, and the products load on rq beats only.
  wire rq_load = mul_load & s_rq;
  wire pass_load = mul_load & ~s_rq;
  wire [FLIT_W-1:0] mul_data = s_rq ? s_data[FLIT_W-1:0] : {FLIT_W{1'b0}};
  wire [GAIN_W-1:0] mul_gain = s_rq ? s_gain : {GAIN_W{1'b0}};

  reg [COMPS*PROD_W-1:0] prod_reg;
  reg [AXIS_W-1:0] pass_reg;

  genvar k;
  generate
    for (k = 0; k < COMPS; k = k + 1) begin : g_mul
      wire signed [COMP_W-1:0] comp = mul_data[k*COMP_W+:COMP_W];
      wire signed [  GAIN_W:0] gain = {1'b0, mul_gain};
      wire signed [PROD_W-1:0] product = comp * gain;

      always @(posedge clk) begin
        if (rq_load) begin
          prod_reg[k*PROD_W+:PROD_W] <= product;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (pass_load) begin
      pass_reg <= s_data[AXIS_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_valid_reg <= 1'b0;
      mul_last_reg  <= 1'b0;
      mul_rq_reg    <= 1'b0;
      mul_zero_reg  <= 1'b0;
    end else if (mul_load) begin
      mul_valid_reg <= 1'b1;
      mul_last_reg  <= s_last;
      mul_rq_reg    <= s_rq;
      mul_zero_reg  <= s_zero;
    end else if (out_ready) begin
      mul_valid_reg <= 1'b0;
    end
  end

  // ROUND AND CLAMP STAGE
  // Rounding half away from zero adds one half to a positive product and one half less one LSB
  // to a negative one, then shifts arithmetically.
  wire [COMPS*NIB_W-1:0] packed_nibbles;
  wire [COMPS-1:0] clipped;

  generate
    for (k = 0; k < COMPS; k = k + 1) begin : g_round
      wire [PROD_W-1:0] product = prod_reg[k*PROD_W+:PROD_W];
      wire negative = product[PROD_W-1];
      // verilator lint_off UNUSEDSIGNAL
      wire [PROD_W-1:0] biased = product + (negative ? HALF_DOWN : HALF_UP);
      // verilator lint_on UNUSEDSIGNAL
      wire signed [SCALED_W-1:0] scaled = biased[PROD_W-1:FRAC];
      wire over = (scaled > $signed(LIMIT_POS));
      wire under = (scaled < $signed(LIMIT_NEG));
      wire [NIB_W-1:0] nibble = over ? LIMIT : (under ? -LIMIT : scaled[NIB_W-1:0]);

      assign packed_nibbles[k*NIB_W+:NIB_W] = nibble;
      assign clipped[k] = over | under;
    end
  endgenerate

  // clip count of the beat
  reg [SAT_W-1:0] clip_count;
  integer bit_index;
  always @(*) begin
    clip_count = {SAT_W{1'b0}};
    for (bit_index = 0; bit_index < COMPS; bit_index = bit_index + 1) begin
      clip_count = clip_count + {{(SAT_W - 1) {1'b0}}, clipped[bit_index]};
    end
  end

  // SMALL BUILDS
  // A flit narrower than the full width packs fewer nibbles, zero-extended to the beat.
  wire [AXIS_W-1:0] rq_beat;
  generate
    if (COMPS * NIB_W < AXIS_W) begin : g_pack_pad
      assign rq_beat = {{(AXIS_W - COMPS * NIB_W) {1'b0}}, packed_nibbles};
    end else begin : g_pack_full
      assign rq_beat = packed_nibbles;
    end
  endgenerate

  // OUTPUT REGISTER
  reg  [AXIS_W-1:0] out_data_reg;
  reg  [ SAT_W-1:0] sat_reg;

  wire [AXIS_W-1:0] beat = mul_rq_reg ? rq_beat : pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      sat_reg       <= {SAT_W{1'b0}};
    end else begin
      sat_reg <= (out_load & mul_rq_reg) ? clip_count : {SAT_W{1'b0}};
      if (out_load) begin
        out_valid_reg <= 1'b1;
        out_last_reg  <= mul_last_reg;
      end else if (m_axis_tready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // Zeroing acts here, after the round and clamp stage, so a zeroed block still counts its clips.
  always @(posedge clk) begin
    if (out_load) begin
      out_data_reg <= mul_zero_reg ? {AXIS_W{1'b0}} : beat;
    end
  end

  assign m_axis_tdata = out_data_reg;
  assign m_axis_tvalid = out_valid_reg;
  assign m_axis_tlast = out_last_reg;
  assign sat_inc = sat_reg;
  assign busy = mul_valid_reg | out_valid_reg | (sat_reg != {SAT_W{1'b0}});

endmodule
