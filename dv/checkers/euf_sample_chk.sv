// Bound checker of tracked samples: each appears at most once, in its place, or is masked.
`include "euf_defs.vh"

module euf_sample_chk #(
    parameter MESH_X = 4,
    parameter MESH_Y = 4,
`ifdef EUF_FORMAL
    parameter TRACKS = 1
`else
    parameter TRACKS = 8
`endif
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [MESH_X*MESH_Y*`EUF_AXIS_W-1:0] s_axis_tdata,
    input logic [           MESH_X*MESH_Y-1:0]  s_axis_tvalid,
    input logic [           MESH_X*MESH_Y-1:0]  s_axis_tready,
    input logic [           MESH_X*MESH_Y-1:0]  s_axis_tlast,
    input logic [MESH_X*MESH_Y*`EUF_AXIS_W-1:0] m_axis_tdata,
    input logic [           MESH_X*MESH_Y-1:0]  m_axis_tvalid,
    input logic [           MESH_X*MESH_Y-1:0]  m_axis_tready,
    input logic [           MESH_X*MESH_Y-1:0]  m_axis_tlast
`ifdef EUF_FORMAL
    ,
    input logic [                         3:0]  fml_port,
    input logic [                         2:0]  fml_ant,
    input logic                                 fml_pol,
    input logic [             `EUF_CHAN_W-1:0]  fml_chan,
    input logic [                         2:0]  fml_time,
    input logic [               `EUF_TS_W-1:0]  fml_ts
`endif
);

  localparam P = MESH_X * MESH_Y;
  localparam AW = `EUF_AXIS_W;
  localparam BEAT_W = 17;  // beats of a frame, up to 8 * 8,192 + 1
  localparam BLK_BEAT_W = 9;  // beats of a block, up to 1 + 8 * 16

  // A requantized component depends on the channel's gain, which the checker does not know.
  // What holds for every gain is checked here: the sign is kept or the part is zero, a zero
  // part stays zero, and -8 never appears. The scoreboard checks the exact value.
  function automatic logic rq_part_ok(input logic [7:0] part, input logic [3:0] quant);
    if (quant == 4'b1000) return 1'b0;
    if (part == 8'd0) return quant == 4'd0;
    return (quant == 4'd0) || (quant[3] == part[7]);
  endfunction

`ifndef EUF_FORMAL
  // Checks start one cycle after reset releases, so an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);
`endif

  // EGRESS BLOCK POSITION
  // Each egress port is parsed on its own: a header beat after reset or after tlast, then data.
  logic [P-1:0] out_in_block_reg;
  logic [BLK_BEAT_W-1:0] out_beat_reg[0:P-1];
  logic [AW-1:0] out_header_reg[0:P-1];

  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      out_in_block_reg <= {P{1'b0}};
      for (e = 0; e < P; e = e + 1) begin
        out_beat_reg[e] <= {BLK_BEAT_W{1'b0}};
        out_header_reg[e] <= {AW{1'b0}};
      end
    end else begin
      for (e = 0; e < P; e = e + 1) begin
        if (m_axis_tvalid[e] && m_axis_tready[e]) begin
          if (m_axis_tlast[e]) begin
            out_in_block_reg[e] <= 1'b0;
            out_beat_reg[e] <= {BLK_BEAT_W{1'b0}};
          end else begin
            out_in_block_reg[e] <= 1'b1;
            out_beat_reg[e] <= out_beat_reg[e] + 1'b1;
            if (!out_in_block_reg[e]) begin
              out_header_reg[e] <= m_axis_tdata[e*AW+:AW];
            end
          end
        end
      end
    end
  end

  // TRACKED SAMPLES
  genvar k;
  generate
    for (k = 0; k < TRACKS; k = k + 1) begin : gen_track
      // choice of sample
`ifdef EUF_FORMAL
      // The proof harness chooses the sample and drives its data.
      wire [3:0] trk_port = fml_port;
      wire [2:0] trk_ant = fml_ant;
      wire trk_pol = fml_pol;
      wire [`EUF_CHAN_W-1:0] trk_chan = fml_chan;
      wire [2:0] trk_time = fml_time;
      wire [`EUF_TS_W-1:0] trk_ts = fml_ts;
      wire trk_ts_known = 1'b1;
`else
      // Simulation takes a channel of the first two groups in one of the first two frames that
      // its port sends, so the sample is met early in every test.
      logic [3:0] trk_port;
      logic [2:0] trk_ant;
      logic trk_pol;
      logic [`EUF_CHAN_W-1:0] trk_chan;
      logic [2:0] trk_time;
      logic [1:0] trk_frame;
      logic [`EUF_TS_W-1:0] trk_ts;
      logic trk_ts_known;
      initial begin
        trk_port = 4'($urandom_range(P - 1));
        trk_ant = 3'($urandom_range(7));
        trk_pol = 1'($urandom_range(1));
        trk_chan = `EUF_CHAN_W'($urandom_range(31));
        trk_time = 3'($urandom_range(7));
        trk_frame = 2'($urandom_range(1));
      end
`endif

      // ingress frame parse at the tracked port
      wire [AW-1:0] in_data = s_axis_tdata[trk_port*AW+:AW];
      wire in_fire = s_axis_tvalid[trk_port] && s_axis_tready[trk_port];
      wire in_last = s_axis_tlast[trk_port];
      wire in_sync = (in_data[`EUF_IH_SYNC_LSB+:32] == `EUF_IH_SYNC)
          && (in_data[`EUF_IH_PORT_LSB+:4] == trk_port);

      logic in_frame_reg;  // data beats of a frame follow
      logic in_discard_reg;  // long frame, beats dropped up to the next header
      logic [BEAT_W-1:0] in_beat_reg;
      logic [BEAT_W-1:0] in_last_beat_reg;
      logic [`EUF_TS_W-1:0] in_ts_reg;
      logic in_fmt_reg;
      logic [1:0] in_frames_reg;

      wire in_header = in_fire && !in_frame_reg && (!in_discard_reg || in_sync);
      wire [4:0] in_cblk = in_data[`EUF_IH_CBLK_LSB+:5];

      always @(posedge clk) begin
        if (!rst_n) begin
          in_frame_reg <= 1'b0;
          in_discard_reg <= 1'b0;
          in_beat_reg <= {BEAT_W{1'b0}};
          in_last_beat_reg <= {BEAT_W{1'b0}};
          in_ts_reg <= {`EUF_TS_W{1'b0}};
          in_fmt_reg <= 1'b0;
          in_frames_reg <= 2'd0;
        end else if (in_fire) begin
          if (in_header) begin
            in_frame_reg <= !in_last;
            in_discard_reg <= 1'b0;
            in_beat_reg <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
            in_last_beat_reg <= {in_cblk, 12'd0};
            in_ts_reg <= in_data[`EUF_IH_TS_LSB+:`EUF_TS_W];
            in_fmt_reg <= in_data[`EUF_IH_FMT_BIT];
            if (in_frames_reg != 2'd3) begin
              in_frames_reg <= in_frames_reg + 1'b1;
            end
          end else if (in_frame_reg) begin
            in_beat_reg <= in_beat_reg + 1'b1;
            if (in_last) begin
              in_frame_reg <= 1'b0;
            end else if (in_beat_reg == in_last_beat_reg) begin
              in_frame_reg <= 1'b0;
              in_discard_reg <= 1'b1;
            end
          end
        end
      end

`ifndef EUF_FORMAL
      always @(posedge clk) begin
        if (!rst_n) begin
          trk_ts_known <= 1'b0;
          trk_ts <= {`EUF_TS_W{1'b0}};
        end else if (in_header && !trk_ts_known && (in_frames_reg == {1'b0, trk_frame})) begin
          trk_ts_known <= 1'b1;
          trk_ts <= in_data[`EUF_IH_TS_LSB+:`EUF_TS_W];
        end
      end
`endif

      // sample place in the frame
      wire in_t_ok = in_fmt_reg ? 1'b1 : !trk_time[2];
      wire [BEAT_W-1:0] in_target = in_fmt_reg
          ? ({4'd0, trk_chan} << 3) + trk_time + 1'b1
          : ({4'd0, trk_chan} << 3) + {trk_time[1:0], 1'b0} + trk_ant[2] + 1'b1;
      wire [6:0] bit_narrow = {trk_ant, trk_pol, 3'd0};
      wire [6:0] bit_wide = {trk_ant[1:0], trk_pol, 4'd0};
      wire [6:0] in_bit = in_fmt_reg ? bit_narrow : bit_wide;
      wire [15:0] in_sample = in_fmt_reg ? {8'd0, in_data[in_bit+:8]} : in_data[in_bit+:16];
      wire in_hit = in_fire && in_frame_reg && trk_ts_known && (in_ts_reg == trk_ts)
          && in_t_ok && (trk_chan < {in_last_beat_reg[BEAT_W-1:3]}) && (in_beat_reg == in_target);

      logic entered_reg;
      logic twice_reg;  // sent twice with other data, so its value is not checked
      logic [15:0] value_reg;
      logic fmt_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          entered_reg <= 1'b0;
          twice_reg <= 1'b0;
          value_reg <= 16'd0;
          fmt_reg <= 1'b0;
        end else if (in_hit) begin
          if (!entered_reg) begin
            entered_reg <= 1'b1;
            value_reg <= in_sample;
            fmt_reg <= in_fmt_reg;
          end else if ((in_sample != value_reg) || (in_fmt_reg != fmt_reg)) begin
            twice_reg <= 1'b1;
          end
        end
      end

      // the block of the sample at every egress port
      logic [P-1:0] out_blk_start;
      logic [P-1:0] out_blk_beat;
      logic [P-1:0] out_wrong_port;
      logic [P-1:0] out_present;
      logic [P-1:0] out_value_bad;
      logic [P-1:0] out_zero_bad;
      logic [P-1:0] out_fmt_bad;
      logic [P-1:0] out_end_missed;

      logic [P-1:0] blk_narrow;  // 4+4 lanes, also for a requantized block
      logic [P-1:0] blk_rq;
      logic [P-1:0] blk_time_ok;  // the tracked time exists in the block
      logic [15:0] blk_lane[0:P-1];
      logic [BLK_BEAT_W-1:0] blk_target[0:P-1];
      logic [BLK_BEAT_W-1:0] blk_srcs[0:P-1];
      logic [BLK_BEAT_W-1:0] blk_bpc[0:P-1];
      logic [AW-1:0] head[0:P-1];
      logic [P-1:0] blk_open_reg;
      logic [P-1:0] blk_seen_reg;
      logic [2:0] blocks_reg;

      integer o;
      always @(*) begin
        for (o = 0; o < P; o = o + 1) begin
          head[o] = out_in_block_reg[o] ? out_header_reg[o] : m_axis_tdata[o*AW+:AW];
          blk_srcs[o] = (head[o][`EUF_EH_SRC_LSB+:2] == `EUF_SRC_FULL) ? P
              : (head[o][`EUF_EH_SRC_LSB+:2] == `EUF_SRC_HALF) ? P / 2 : P / 4;
          blk_rq[o] = head[o][`EUF_EH_RQ_BIT];
          blk_narrow[o] = head[o][`EUF_EH_FMT_BIT] || blk_rq[o];
          blk_time_ok[o] = (head[o][`EUF_EH_FMT_BIT] && !blk_rq[o]) || !trk_time[2];
          blk_lane[o] = blk_narrow[o] ? {8'd0, m_axis_tdata[o*AW+bit_narrow+:8]}
              : m_axis_tdata[o*AW+bit_wide+:16];
          blk_bpc[o] = blk_narrow[o] ? 9'd1 : 9'd2;
          blk_target[o] = 9'd1 + trk_time * blk_srcs[o] * blk_bpc[o] + trk_port * blk_bpc[o]
              + (blk_narrow[o] ? 9'd0 : {8'd0, trk_ant[2]});
          out_blk_start[o] = m_axis_tvalid[o] && m_axis_tready[o] && !out_in_block_reg[o]
              && trk_ts_known && (m_axis_tdata[o*AW+`EUF_EH_SYNC_LSB+:16] == `EUF_EH_SYNC)
              && (m_axis_tdata[o*AW+`EUF_EH_TS_LSB+:`EUF_TS_W] == trk_ts)
              && (m_axis_tdata[o*AW+`EUF_EH_CHAN_LSB+:`EUF_CHAN_W] == trk_chan);
          out_wrong_port[o] = out_blk_start[o] && (o != ((trk_chan % 16)
              % (m_axis_tdata[o*AW+`EUF_EH_EGR_BIT] ? P / 2 : P)));
          out_blk_beat[o] = m_axis_tvalid[o] && m_axis_tready[o] && blk_open_reg[o]
              && (out_beat_reg[o] == blk_target[o]);
          out_present[o] = head[o][`EUF_EH_MASK_LSB+trk_port] && (trk_port < blk_srcs[o])
              && blk_time_ok[o];
          out_value_bad[o] = out_blk_beat[o] && out_present[o] && !twice_reg
              && (!entered_reg || (blk_rq[o]
              ? !(rq_part_ok(value_reg[7:0], blk_lane[o][3:0])
              && rq_part_ok(value_reg[15:8], blk_lane[o][7:4]))
              : (blk_lane[o] != value_reg)
              && !(head[o][`EUF_EH_FLAG_BIT] && (blk_lane[o] == 16'd0))));
          out_zero_bad[o] = out_blk_beat[o] && !out_present[o] && (trk_port < blk_srcs[o])
              && blk_time_ok[o] && (blk_lane[o] != 16'd0);
          out_fmt_bad[o] = out_blk_beat[o] && out_present[o] && entered_reg && !twice_reg
              && (blk_rq[o] ? (!head[o][`EUF_EH_FMT_BIT] || fmt_reg)
              : (head[o][`EUF_EH_FMT_BIT] != fmt_reg));
          out_end_missed[o] = m_axis_tvalid[o] && m_axis_tready[o] && m_axis_tlast[o]
              && blk_open_reg[o] && (trk_port < blk_srcs[o]) && blk_time_ok[o]
              && !blk_seen_reg[o] && !out_blk_beat[o];
        end
      end

      integer b;
      always @(posedge clk) begin
        if (!rst_n) begin
          blk_open_reg <= {P{1'b0}};
          blk_seen_reg <= {P{1'b0}};
          blocks_reg <= 3'd0;
        end else begin
          for (b = 0; b < P; b = b + 1) begin
            if (out_blk_start[b]) begin
              blk_open_reg[b] <= 1'b1;
              blk_seen_reg[b] <= 1'b0;
            end else if (m_axis_tvalid[b] && m_axis_tready[b] && blk_open_reg[b]) begin
              if (out_blk_beat[b]) begin
                blk_seen_reg[b] <= 1'b1;
              end
              if (m_axis_tlast[b]) begin
                blk_open_reg[b] <= 1'b0;
              end
            end
          end
          if ((|out_blk_start) && (blocks_reg != 3'd7)) begin
            blocks_reg <= blocks_reg + 1'b1;
          end
        end
      end

`ifdef EUF_FORMAL
      // Other data is zero in the proofs, so a nonzero lane anywhere else is the sample out of
      // place or a copy of it.
      wire [AW-1:0] lane_narrow = {{(AW - 8) {1'b0}}, 8'hFF} << bit_narrow;
      wire [AW-1:0] lane_wide = {{(AW - 16) {1'b0}}, 16'hFFFF} << bit_wide;
      logic [P-1:0] out_stray;
      integer d;
      always @(*) begin
        for (d = 0; d < P; d = d + 1) begin
          out_stray[d] = m_axis_tvalid[d] && m_axis_tready[d] && out_in_block_reg[d]
              && ((m_axis_tdata[d*AW+:AW] & ~(out_blk_beat[d]
              ? (blk_narrow[d] ? lane_narrow : lane_wide) : {AW{1'b0}})) != {AW{1'b0}});
        end
      end
`endif

      // at most one block, so the sample appears at most once
      wire start_twice = (blocks_reg != 3'd0) && (|out_blk_start);
      wire start_many = (out_blk_start & (out_blk_start - 1'b1)) != {P{1'b0}};

`ifdef EUF_FORMAL
      always @(posedge clk) begin
        if (rst_n) begin
          a_block_once : assert (!start_twice && !start_many);
          a_block_port : assert (out_wrong_port == {P{1'b0}});
          a_sample_value : assert (out_value_bad == {P{1'b0}});
          a_masked_zero : assert (out_zero_bad == {P{1'b0}});
          a_sample_format : assert (out_fmt_bad == {P{1'b0}});
          a_sample_in_block : assert (out_end_missed == {P{1'b0}});
          a_sample_nowhere_else : assert (out_stray == {P{1'b0}});
        end
      end

      // reach of the bound
      always @(posedge clk) begin
        if (rst_n) begin
          c_block_start : cover (|out_blk_start);
          c_sample_out : cover (|(out_blk_beat & out_present) && entered_reg);
        end
      end
`else
      a_block_once :
      assert property (@(posedge clk) disable iff (chk_off) !start_twice && !start_many);
      a_block_port :
      assert property (@(posedge clk) disable iff (chk_off) out_wrong_port == '0);
      a_sample_value :
      assert property (@(posedge clk) disable iff (chk_off) out_value_bad == '0);
      a_masked_zero :
      assert property (@(posedge clk) disable iff (chk_off) out_zero_bad == '0);
      a_sample_format :
      assert property (@(posedge clk) disable iff (chk_off) out_fmt_bad == '0);
      a_sample_in_block :
      assert property (@(posedge clk) disable iff (chk_off) out_end_missed == '0);
`endif
    end
  endgenerate

endmodule

`ifndef EUF_FORMAL
bind euf_top euf_sample_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_sample_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast)
);
`endif
