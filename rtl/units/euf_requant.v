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
  localparam [PROD_W-1:0] SIGN_ONE = 1 << (COMP_W - 1);  // completes the sign row's negation
  localparam [PROD_W-1:0] SIGN_LOW = SIGN_ONE - 1;  // below the sign row

  function [PROD_W-1:0] majority;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] c;
    begin
      majority = (a & b) | (a & c) | (b & c);
    end
  endfunction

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
  // The sequencer sends a zero gain outside rq beats, which holds every partial product at zero,
  // and the products load on rq beats only. The data operand is not gated, because a gate there
  // puts the rq bit on all 256 data bits ahead of the tree.
  // Each product is summed with its rounding bias in carry-save form, because a full
  // carry-propagate adder after the multiplier misses the clock. Only the fraction bits are added
  // here. Their carry and the integer bits of the sum and carry vectors go to the round stage,
  // which adds them. The bias follows the component's sign alone. A zero gain gives a zero
  // product, which either bias rounds to zero, so the bias need not wait for a test of the gain.
  wire rq_load = mul_load & s_rq;
  wire pass_load = mul_load & ~s_rq;
  wire [FLIT_W-1:0] mul_data = s_data[FLIT_W-1:0];
  wire [GAIN_W-1:0] mul_gain = s_gain;

  reg [COMPS*SCALED_W-1:0] sum_reg;
  reg [COMPS*SCALED_W-1:0] carry_reg;
  reg [COMPS-1:0] fraction_carry_reg;
  reg [AXIS_W-1:0] pass_reg;

  genvar k;
  genvar j;
  generate
    for (k = 0; k < COMPS; k = k + 1) begin : g_mul
      wire [COMP_W-1:0] comp = mul_data[k*COMP_W+:COMP_W];
      wire negative = comp[COMP_W-1];
      wire [PROD_W-1:0] gain_wide = {{(PROD_W - GAIN_W) {1'b0}}, mul_gain};
      wire [PROD_W-1:0] row[0:COMP_W];

      // partial products
      // The sign bit weighs -2^7, and its row is added as the complement of the gain, whose
      // missing one joins the bias row.
      for (j = 0; j < COMP_W - 1; j = j + 1) begin : g_row
        assign row[j] = comp[j] ? (gain_wide << j) : {PROD_W{1'b0}};
      end
      assign row[COMP_W-1] = ~((comp[COMP_W-1] ? gain_wide : {PROD_W{1'b0}}) << (COMP_W - 1)) &
          ~SIGN_LOW;
      assign row[COMP_W] = (negative ? HALF_DOWN : HALF_UP) + SIGN_ONE;

      // carry-save tree, nine rows to two
      wire [PROD_W-1:0] sum_a = row[0] ^ row[1] ^ row[2];
      wire [PROD_W-1:0] carry_a = majority(row[0], row[1], row[2]) << 1;
      wire [PROD_W-1:0] sum_b = row[3] ^ row[4] ^ row[5];
      wire [PROD_W-1:0] carry_b = majority(row[3], row[4], row[5]) << 1;
      wire [PROD_W-1:0] sum_c = row[6] ^ row[7] ^ row[8];
      wire [PROD_W-1:0] carry_c = majority(row[6], row[7], row[8]) << 1;
      wire [PROD_W-1:0] sum_d = sum_a ^ carry_a ^ sum_b;
      wire [PROD_W-1:0] carry_d = majority(sum_a, carry_a, sum_b) << 1;
      wire [PROD_W-1:0] sum_e = carry_b ^ sum_c ^ carry_c;
      wire [PROD_W-1:0] carry_e = majority(carry_b, sum_c, carry_c) << 1;
      wire [PROD_W-1:0] sum_f = sum_d ^ carry_d ^ sum_e;
      wire [PROD_W-1:0] carry_f = majority(sum_d, carry_d, sum_e) << 1;
      wire [PROD_W-1:0] sum_g = sum_f ^ carry_f ^ carry_e;
      wire [PROD_W-1:0] carry_g = majority(sum_f, carry_f, carry_e) << 1;

      // fraction bits
      // verilator lint_off UNUSEDSIGNAL
      wire [FRAC:0] fraction = {1'b0, sum_g[FRAC-1:0]} + {1'b0, carry_g[FRAC-1:0]};
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        if (rq_load) begin
          sum_reg[k*SCALED_W+:SCALED_W] <= sum_g[PROD_W-1:FRAC];
          carry_reg[k*SCALED_W+:SCALED_W] <= carry_g[PROD_W-1:FRAC];
          fraction_carry_reg[k] <= fraction[FRAC];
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
    end else if (mul_load) begin
      mul_valid_reg <= 1'b1;
    end else if (out_ready) begin
      mul_valid_reg <= 1'b0;
    end
  end

  // The beat's flags are read only with mul_valid_reg, so they have no reset.
  always @(posedge clk) begin
    if (mul_load) begin
      mul_last_reg <= s_last;
      mul_rq_reg   <= s_rq;
      mul_zero_reg <= s_zero;
    end
  end

  // ROUND AND CLAMP STAGE
  // Rounding half away from zero adds one half to a positive product and one half less one LSB
  // to a negative one, then shifts arithmetically. The bias is already in the carry-save sum.
  wire [COMPS*NIB_W-1:0] packed_nibbles;
  wire [COMPS-1:0] clipped;

  generate
    for (k = 0; k < COMPS; k = k + 1) begin : g_round
      wire signed [SCALED_W-1:0] scaled = sum_reg[k*SCALED_W+:SCALED_W] +
          carry_reg[k*SCALED_W+:SCALED_W] + {{(SCALED_W - 1) {1'b0}}, fraction_carry_reg[k]};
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
