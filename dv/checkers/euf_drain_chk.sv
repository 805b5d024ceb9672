// Bound checker of release after the drain bound, one round tracked at a time.
`include "euf_defs.vh"

module euf_drain_chk #(
    parameter P = 16,
    parameter TILE = 0,
    parameter REL_LAT = 4,  // ready cycles from expiry or the last release to the next release
    parameter SEQ_LAT = 8  // ready cycles beyond one whole block for a full sequencer
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rnd_start,
    input logic [ `EUF_RND_W-1:0] rnd_num,
    input logic [  `EUF_TS_W-1:0] rnd_ts,
    input logic [`EUF_GROUP_W-1:0] rnd_group,
    input logic [ `EUF_CFG_W-1:0] rnd_cfg,
    input logic                   rnd_close,
    input logic [ `EUF_RND_W-1:0] rnd_close_num,
    input logic [ `EUF_CFG_W-1:0] act_cfg,
    input logic                   rel_valid,
    input logic                   rel_ready,
    input logic [  `EUF_TS_W-1:0] rel_ts,
    input logic [`EUF_CHAN_W-1:0] rel_chan,
    input logic                   m_axis_tready,
    input logic                   ejc_busy
);

  localparam AGE_W = 18;
  localparam CNT_W = 10;
  localparam HOLD_W = 17;
  localparam TOTAL_W = 16;
  localparam [CNT_W-1:0] REL_BOUND = REL_LAT;
  localparam [CNT_W-1:0] SEQ_BOUND = 1 + 8 * P + SEQ_LAT;
  localparam [4:0] BLOCKS_FULL = 16 / P;  // blocks per round at each of P egress ports
  localparam [4:0] BLOCKS_HALF = 32 / P;

  // ROUND PICK
  // The proofs pick the tracked round freely; simulation tracks the next round that starts
  // once the previous one is done.
`ifdef EUF_FORMAL
  (* anyseq *) wire pick;
`else
  wire pick = 1'b1;
`endif

  // BLOCKS OF A ROUND AT THIS EGRESS
  function [4:0] egress_blocks;
    input [`EUF_CFG_W-1:0] cfg;
    begin
      if (cfg[`EUF_CFG_EGR_BIT]) begin
        egress_blocks = (TILE < P / 2) ? BLOCKS_HALF : 5'd0;
      end else begin
        egress_blocks = BLOCKS_FULL;
      end
    end
  endfunction

  // TRACKED ROUND
  // A round is picked at its start; its releases are counted by block identity, and the age
  // runs from its close.
  logic                    trk_on_reg;
  logic                    trk_closed_reg;
  logic [  `EUF_RND_W-1:0] trk_num_reg;
  logic [   `EUF_TS_W-1:0] trk_ts_reg;
  logic [`EUF_GROUP_W-1:0] trk_group_reg;
  logic [             4:0] trk_blocks_reg;
  logic [             4:0] trk_released_reg;
  logic [            15:0] trk_drain_reg;
  logic [       AGE_W-1:0] trk_age_reg;
  logic [       CNT_W-1:0] wait_reg;
  logic [       CNT_W-1:0] full_reg;

  wire release_fire = rel_valid && rel_ready;
  wire trk_hit = trk_on_reg && release_fire && (rel_ts == trk_ts_reg)
      && (rel_chan[`EUF_CHAN_W-1:4] == trk_group_reg);
  wire trk_left = trk_blocks_reg != trk_released_reg;
  wire trk_expired = trk_on_reg && trk_closed_reg && trk_left
      && (trk_age_reg > {2'b00, trk_drain_reg});

  // OLDER ROUNDS
  // Blocks release in round order, so an older round that has blocks left and has not passed
  // its own bound can hold the tracked round back after DRAIN was lowered. hold_reg counts down
  // to the cycle in which every round closed so far with blocks at this tile has passed its
  // bound. older_wait_reg is that count taken at the tracked round's close, and older_left_reg
  // the blocks of older rounds still to be released.
  logic [ HOLD_W-1:0] hold_reg;
  logic [ HOLD_W-1:0] older_wait_reg;
  logic [TOTAL_W-1:0] older_left_reg;
  logic [TOTAL_W-1:0] alloc_total_reg;
  logic [TOTAL_W-1:0] rel_total_reg;
  logic [        4:0] open_blocks_reg;

  wire [4:0] start_blocks = egress_blocks(rnd_cfg);
  wire [HOLD_W-1:0] hold_dec = (hold_reg == {HOLD_W{1'b0}}) ? hold_reg : hold_reg - 1'b1;
  wire [HOLD_W-1:0] close_hold = {1'b0, act_cfg[`EUF_CFG_DRAIN_LSB+:16]} + 1'b1;
  wire close_counts = rnd_close && (open_blocks_reg != 5'd0);
  wire trk_close = trk_on_reg && !trk_closed_reg && rnd_close && (rnd_close_num == trk_num_reg);
  wire trk_pick = !trk_on_reg && rnd_start && pick;
  wire older_passed = (older_left_reg == {TOTAL_W{1'b0}})
      || (older_wait_reg == {HOLD_W{1'b0}});
  wire trk_due = trk_expired && older_passed;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= {HOLD_W{1'b0}};
      older_wait_reg <= {HOLD_W{1'b0}};
      older_left_reg <= {TOTAL_W{1'b0}};
      alloc_total_reg <= {TOTAL_W{1'b0}};
      rel_total_reg <= {TOTAL_W{1'b0}};
      open_blocks_reg <= 5'd0;
    end else begin
      if (close_counts && (close_hold > hold_dec)) begin
        hold_reg <= close_hold;
      end else begin
        hold_reg <= hold_dec;
      end
      if (trk_close) begin
        older_wait_reg <= hold_dec;
      end else if (older_wait_reg != {HOLD_W{1'b0}}) begin
        older_wait_reg <= older_wait_reg - 1'b1;
      end
      if (trk_pick) begin
        older_left_reg <= alloc_total_reg - rel_total_reg - {{(TOTAL_W - 1) {1'b0}}, release_fire};
      end else if (release_fire && !trk_hit && (older_left_reg != {TOTAL_W{1'b0}})) begin
        older_left_reg <= older_left_reg - 1'b1;
      end
      if (rnd_start) begin
        alloc_total_reg <= alloc_total_reg + {{(TOTAL_W - 5) {1'b0}}, start_blocks};
        open_blocks_reg <= start_blocks;
      end
      if (release_fire) begin
        rel_total_reg <= rel_total_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_on_reg <= 1'b0;
      trk_closed_reg <= 1'b0;
      trk_num_reg <= {`EUF_RND_W{1'b0}};
      trk_ts_reg <= {`EUF_TS_W{1'b0}};
      trk_group_reg <= {`EUF_GROUP_W{1'b0}};
      trk_blocks_reg <= 5'd0;
      trk_released_reg <= 5'd0;
      trk_drain_reg <= 16'd0;
      trk_age_reg <= {AGE_W{1'b0}};
    end else if (!trk_on_reg) begin
      if (trk_pick) begin
        trk_on_reg <= 1'b1;
        trk_closed_reg <= 1'b0;
        trk_num_reg <= rnd_num;
        trk_ts_reg <= rnd_ts;
        trk_group_reg <= rnd_group;
        trk_blocks_reg <= start_blocks;
        trk_released_reg <= 5'd0;
        trk_age_reg <= {AGE_W{1'b0}};
      end
    end else begin
      if (trk_hit) begin
        trk_released_reg <= trk_released_reg + 1'b1;
      end
      if (trk_close) begin
        trk_closed_reg <= 1'b1;
        trk_drain_reg  <= act_cfg[`EUF_CFG_DRAIN_LSB+:16];
      end
      if (trk_closed_reg && (trk_age_reg != {AGE_W{1'b1}})) begin
        trk_age_reg <= trk_age_reg + 1'b1;
      end
      if (trk_closed_reg && !trk_left) begin
        trk_on_reg <= 1'b0;
      end
    end
  end

  // WAIT COUNTS
  // The wait runs once the tracked round is due: its own bound has passed, and either no older
  // round has blocks left or every older round with blocks at this tile has passed its bound.
  // Only cycles in which the sequencer has room count against the ejector, and only cycles in
  // which the X-engine is ready count against a full sequencer.
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= {CNT_W{1'b0}};
      full_reg <= {CNT_W{1'b0}};
    end else begin
      if (!trk_due || release_fire) begin
        wait_reg <= {CNT_W{1'b0}};
      end else if (rel_ready && (wait_reg != {CNT_W{1'b1}})) begin
        wait_reg <= wait_reg + 1'b1;
      end
      if (rel_ready) begin
        full_reg <= {CNT_W{1'b0}};
      end else if (m_axis_tready && (full_reg != {CNT_W{1'b1}})) begin
        full_reg <= full_reg + 1'b1;
      end
    end
  end

  // RELEASE WITHIN THE DRAIN BOUND
`ifdef EUF_FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_release_after_drain : assert (wait_reg <= REL_BOUND);
      a_sequencer_frees : assert (full_reg <= SEQ_BOUND);
      a_blocks_once : assert (!trk_on_reg || (trk_released_reg <= trk_blocks_reg));
    end
  end
`else
  // Checks start one cycle after reset releases, so an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  a_release_after_drain :
  assert property (@(posedge clk) disable iff (chk_off) wait_reg <= REL_BOUND);

  a_sequencer_frees :
  assert property (@(posedge clk) disable iff (chk_off) full_reg <= SEQ_BOUND);

  a_blocks_once :
  assert property (@(posedge clk) disable iff (chk_off)
      trk_on_reg |-> (trk_released_reg <= trk_blocks_reg));

  // ENVIRONMENT OF THE UNIT PROOF
  // The drain proof takes the ejector and sequencer alone and assumes these of the array.
  logic [`EUF_RND_W-1:0] env_count_reg;
  logic                  env_open_reg;
  logic [`EUF_RND_W-1:0] env_open_num_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      env_count_reg <= {`EUF_RND_W{1'b0}};
      env_open_reg <= 1'b0;
      env_open_num_reg <= {`EUF_RND_W{1'b0}};
    end else if (rnd_start) begin
      env_count_reg <= env_count_reg + 1'b1;
      env_open_reg <= 1'b1;
      env_open_num_reg <= rnd_num;
    end else if (rnd_close) begin
      env_open_reg <= 1'b0;
    end
  end

  a_env_round_number :
  assert property (@(posedge clk) disable iff (chk_off) rnd_start |-> (rnd_num == env_count_reg));

  a_env_close_open_round :
  assert property (@(posedge clk) disable iff (chk_off)
      rnd_close |-> (env_open_reg && (rnd_close_num == env_open_num_reg)));

  a_env_one_open_round :
  assert property (@(posedge clk) disable iff (chk_off) rnd_start |-> (!env_open_reg || rnd_close));

  a_env_drain_kept :
  assert property (@(posedge clk) disable iff (chk_off)
      $past(ejc_busy) |-> (act_cfg[`EUF_CFG_DRAIN_LSB+:16] >= $past(act_cfg[`EUF_CFG_DRAIN_LSB+:16])));

  a_env_round_ids :
  assert property (@(posedge clk) disable iff (chk_off)
      (rnd_start && trk_on_reg) |-> ((rnd_ts != trk_ts_reg) || (rnd_group != trk_group_reg)));
`endif

endmodule

`ifndef EUF_FORMAL
bind euf_tile euf_drain_chk #(
    .P(P),
    .TILE(TILE)
) u_drain_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .m_axis_tready(m_axis_tready),
    .ejc_busy(ejc_busy)
);
`endif
