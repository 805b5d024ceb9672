// Bound checkers for the common helpers.
module euf_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [  PTR_W:0] count
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (chk_off) count <= DEPTH);

  a_full_no_ready :
  assert property (@(posedge clk) disable iff (chk_off) (count == DEPTH) |-> !wr_ready);

  a_empty_no_valid :
  assert property (@(posedge clk) disable iff (chk_off) (count == 0) |-> !rd_valid);

  a_count_step :
  assert property (@(posedge clk) disable iff (chk_off)
      $past(rst_n) |-> (count == $past(count) + ($past(wr_valid && wr_ready) ? 1 : 0)
                        - ($past(rd_valid && rd_ready) ? 1 : 0)));

endmodule

module euf_credit_cnt_chk #(
    parameter DEPTH = 6,
    parameter CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ret,
    input logic             take,
    input logic [CNT_W-1:0] count
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  // CREDIT RANGE
  a_no_take_when_empty :
  assert property (@(posedge clk) disable iff (chk_off) (count == 0) |-> (!take || ret));

  a_no_return_when_full :
  assert property (@(posedge clk) disable iff (chk_off) (count == DEPTH) |-> (!ret || take));

  a_count_range :
  assert property (@(posedge clk) disable iff (chk_off) count <= DEPTH);

endmodule

module euf_rr_arb_chk #(
    parameter N = 4,
    parameter RANK_W = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [     N-1:0]   req,
    input logic [N*RANK_W-1:0] rank,
    input logic [     N-1:0]   grant
);

  // CHECKS LIVE
  // Checks start one cycle after the unit's own reset releases, so $past never reaches into
  // reset and an X reset at time zero disables them.
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);

  // GRANT SHAPE
  a_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(grant));

  a_granted_requested :
  assert property (@(posedge clk) disable iff (chk_off) (grant & ~req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (chk_off) (|req) |-> (|grant));

  // RANK ORDER
  // Every requester's rank is a thermometer code, and no requester outranks the grantee.
  function automatic bit thermometer(logic [RANK_W-1:0] r);
    return ((r + 1'b1) & r) == '0;
  endfunction

  function automatic bit outranked(logic [N-1:0] rq, logic [N-1:0] gr, logic [N*RANK_W-1:0] rk);
    logic [RANK_W-1:0] granted_rank;
    granted_rank = '0;
    for (int i = 0; i < N; i++) if (gr[i]) granted_rank = rk[i*RANK_W+:RANK_W];
    for (int i = 0; i < N; i++) begin
      if (rq[i] && (rk[i*RANK_W+:RANK_W] & ~granted_rank) != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit ranks_ok(logic [N-1:0] rq, logic [N*RANK_W-1:0] rk);
    for (int i = 0; i < N; i++) begin
      if (rq[i] && !thermometer(rk[i*RANK_W+:RANK_W])) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_rank_code :
  assert property (@(posedge clk) disable iff (chk_off) ranks_ok(req, rank));

  a_rank_order :
  assert property (@(posedge clk) disable iff (chk_off) (|grant) |-> !outranked(req, grant, rank));

endmodule

bind euf_fifo euf_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .count(count)
);

bind euf_credit_cnt euf_credit_cnt_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_credit_cnt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ret(ret),
    .take(take),
    .count(count)
);

bind euf_rr_arb euf_rr_arb_chk #(
    .N(N),
    .RANK_W(RANK_W)
) u_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .rank(rank),
    .grant(grant)
);
