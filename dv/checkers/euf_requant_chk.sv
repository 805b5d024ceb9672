// Bound checker for the requantizer: stream rules, requantized range, beat conservation and depth.
`include "euf_defs.vh"

module euf_requant_chk #(
    parameter int FLIT_W = 256
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic                   s_last,
    input logic                   s_rq,
    input logic                   s_zero,
    input logic [`EUF_AXIS_W-1:0] m_axis_tdata,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic                   m_axis_tlast,
    input logic [ `EUF_SAT_W-1:0] sat_inc,
    input logic                   mul_valid_reg
);

  localparam int Comps = FLIT_W / 8;
  localparam int Ring = 4;
  localparam int Depth = `EUF_RQ_STAGES;

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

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

  // BEAT RECORDS
  // Every accepted beat gets a number and its mode; the beat in the output register is named by
  // the number of beats that entered it before.
  wire in_fire = s_valid && s_ready;
  wire out_fire = m_axis_tvalid && m_axis_tready;
  logic out_fire_reg;
  logic out_valid_reg;
  logic [31:0] in_count_reg;
  logic [31:0] loaded_reg;
  logic [31:0] sent_reg;
  logic [31:0] time_reg;
  logic [31:0] take_time[Ring];
  logic [Ring-1:0] take_rq;
  logic [Ring-1:0] take_zero;
  logic [Ring-1:0] take_last;

  wire out_new = m_axis_tvalid && (!out_valid_reg || out_fire_reg);
  wire [31:0] out_index = out_new ? loaded_reg : loaded_reg - 1;
  wire [1:0] out_slot = out_index[1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_fire_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      in_count_reg <= '0;
      loaded_reg <= '0;
      sent_reg <= '0;
      time_reg <= '0;
    end else begin
      out_fire_reg <= out_fire;
      out_valid_reg <= m_axis_tvalid;
      time_reg <= time_reg + 1;
      if (in_fire) begin
        in_count_reg <= in_count_reg + 1;
        take_time[in_count_reg[1:0]] <= time_reg;
        take_rq[in_count_reg[1:0]] <= s_rq;
        take_zero[in_count_reg[1:0]] <= s_zero;
        take_last[in_count_reg[1:0]] <= s_last;
      end
      if (out_new) loaded_reg <= loaded_reg + 1;
      if (out_fire) sent_reg <= sent_reg + 1;
    end
  end

  // BEATS LEAVE ONCE
  // The two stages hold exactly the beats taken and not yet sent, so no beat is lost or doubled.
  a_beats_conserved :
  assert property (@(posedge clk) disable iff (chk_off)
      (in_count_reg - sent_reg) == 32'(mul_valid_reg) + 32'(m_axis_tvalid));

  a_beat_order :
  assert property (@(posedge clk) disable iff (chk_off)
      m_axis_tvalid |-> ((out_index < in_count_reg) && (out_index == sent_reg)));

  a_last_kept :
  assert property (@(posedge clk) disable iff (chk_off)
      m_axis_tvalid |-> (m_axis_tlast == take_last[out_slot]));

  // SAME DEPTH IN EVERY MODE
  // A beat reaches the output register two cycles after it was taken when the stream does not
  // hold it back, rq or not, and never earlier.
  a_depth_floor :
  assert property (@(posedge clk) disable iff (chk_off)
      out_new |-> (time_reg - take_time[out_slot] >= Depth));

  a_depth_free :
  assert property (@(posedge clk) disable iff (chk_off)
      (in_fire ##1 (!m_axis_tvalid || m_axis_tready)) |=> (out_new && (out_index == $past(
      in_count_reg, 2
  ))));

  // REQUANTIZED AND ZEROED BEATS
  function automatic logic nibbles_in_range(logic [`EUF_AXIS_W-1:0] data);
    for (int k = 0; k < Comps; k++) begin
      if (data[4*k+:4] == 4'b1000) return 1'b0;
    end
    for (int k = 4 * Comps; k < `EUF_AXIS_W; k++) begin
      if (data[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_rq_range :
  assert property (@(posedge clk) disable iff (chk_off)
      (m_axis_tvalid && take_rq[out_slot]) |-> nibbles_in_range(
      m_axis_tdata
  ));

  a_zero_beat :
  assert property (@(posedge clk) disable iff (chk_off)
      (m_axis_tvalid && take_zero[out_slot]) |-> (m_axis_tdata == '0));

  // CLIP COUNT
  // Counted once, in the cycle in which a requantized beat enters the output register.
  a_sat_on_rq :
  assert property (@(posedge clk) disable iff (chk_off)
      (sat_inc != '0) |-> (out_new && take_rq[out_slot] && (int'(sat_inc) <= Comps)));

endmodule

bind euf_requant euf_requant_chk #(
    .FLIT_W(FLIT_W)
) u_requant_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_last(s_last),
    .s_rq(s_rq),
    .s_zero(s_zero),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .sat_inc(sat_inc),
    .mul_valid_reg(mul_valid_reg)
);
