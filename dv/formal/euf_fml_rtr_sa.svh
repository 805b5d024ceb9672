// SWITCH ALLOCATION
// Properties of the switch allocation job and their helpers, each an assertion. Included in
// euf_fml_rtr with EUF_FML_RTR_SA.

// SA-I HOLD
// The hold stays on a VN0 cell until the place of its tail is freed, so the cell still has a
// flit buffered or one of its branches holds a downstream VC. Twin of a_hold_cell_open
// (euf_rtr_chk). The helper hold_cell_buffered adds that a held VC that buffers nothing has
// buffered a flit of its cell before.
for (genvar p = 0; p < NPORT; p++) begin : gen_sa_hold
  wire hold = u_rtr.gen_in[p].u_in.hold_reg;
  wire [1:0] hold_vcid = u_rtr.gen_in[p].u_in.hold_vcid_reg;
  wire [OCC_W-1:0] occupancy = u_rtr.in_occupancy[(p*CR_W+hold_vcid)*OCC_W+:OCC_W];
  wire [1:0] alloc = {u_rtr.gen_in[p].u_in.gen_vn0[1].alloc_reg,
                      u_rtr.gen_in[p].u_in.gen_vn0[0].alloc_reg};
  wire [1:0] alloc1 = {u_rtr.gen_in[p].u_in.gen_vn0[1].alloc1_reg,
                       u_rtr.gen_in[p].u_in.gen_vn0[0].alloc1_reg};
  wire [1:0] cell_buf = {u_rtr.gen_in[p].u_in.gen_vn0[1].cell_buf_reg,
                         u_rtr.gen_in[p].u_in.gen_vn0[0].cell_buf_reg};

  always @(posedge clk) begin
    if (live && hold) begin
      hold_cell_open : assert (!hold_vcid[1]
          && (occupancy != '0 || alloc[hold_vcid[0]] || alloc1[hold_vcid[0]]));
      hold_cell_buffered : assert (occupancy != '0 || cell_buf[hold_vcid[0]]);
    end
  end

  // Helper: a VN0 VC that buffers flits has its cell's flits buffered exactly while the
  // upstream packet is open.
  for (genvar c = 0; c < 2; c++) begin : gen_vc
    wire [3:0] count = u_rtr.gen_in[p].u_in.gen_vn0[c].count;

    always @(posedge clk) begin
      if (live && count != '0) begin
        cell_buf_of_open : assert (cell_buf[c] == in_open[p*2+c]);
      end
    end
  end
end

// SA-O RANKS
// Every requester's rank is a thermometer code (a VN1 flit ranks 01111), and no requester
// outranks the grantee, at both arbiters of every output. Twins of a_rank_code and a_rank_order
// (euf_rr_arb_chk).
localparam int RANK_W = `EUF_RANK_W;

function automatic logic rank_is_code(input logic [RANK_W-1:0] rank);
  logic [RANK_W-1:0] above = rank + 1'b1;
  return (above & rank) == '0;
endfunction

// Helper: the age classes of every VN0 VC are a code, so the rank registered with a pick is
// one.
for (genvar p = 0; p < NPORT; p++) begin : gen_sa_age
  wire [2*`EUF_AGE_W-1:0] age = {u_rtr.gen_in[p].u_in.gen_vn0[1].age_reg,
                                 u_rtr.gen_in[p].u_in.gen_vn0[0].age_reg};

  always @(posedge clk) begin
    if (live) begin
      age_code : assert (rank_is_code({1'b0, age[0+:`EUF_AGE_W]})
          && rank_is_code({1'b0, age[`EUF_AGE_W+:`EUF_AGE_W]}));
    end
  end
end

for (genvar o = 0; o < NPORT; o++) begin : gen_sa_rank
  wire [NPORT-1:0] req = u_rtr.gen_out[o].u_out.u_sao_arb.req;
  wire [NPORT*RANK_W-1:0] rank = u_rtr.gen_out[o].u_out.u_sao_arb.rank;
  wire [NPORT-1:0] grant = u_rtr.gen_out[o].u_out.u_sao_arb.grant;
  wire [NPORT-1:0] la_req = u_rtr.gen_out[o].u_out.u_la_arb.req;
  wire [NPORT-1:0] la_rank = u_rtr.gen_out[o].u_out.u_la_arb.rank;
  wire [NPORT-1:0] la_grant = u_rtr.gen_out[o].u_out.u_la_arb.grant;
  logic [RANK_W-1:0] granted_rank;
  logic [NPORT-1:0] code_ok;
  logic [NPORT-1:0] outranks;
  logic [NPORT-1:0] la_outranks;

  always_comb begin
    granted_rank = '0;
    for (int i = 0; i < NPORT; i++) begin
      if (grant[i]) granted_rank = rank[i*RANK_W+:RANK_W];
    end
    for (int i = 0; i < NPORT; i++) begin
      code_ok[i] = !req[i] || rank_is_code(rank[i*RANK_W+:RANK_W]);
      outranks[i] = req[i] && (rank[i*RANK_W+:RANK_W] & ~granted_rank) != '0;
      la_outranks[i] = la_req[i] && la_rank[i] && !(|(la_grant & la_rank));
    end
  end

  // The lookahead arbiter's one-bit ranks are codes whatever their value, so only their
  // order is asserted.
  always @(posedge clk) begin
    if (live) begin
      rank_code : assert (code_ok == '1);
      if (grant != '0) begin
        rank_order : assert (outranks == '0);
      end
      if (la_grant != '0) begin
        la_rank_order : assert (la_outranks == '0);
      end
    end
  end
end

// RANK OF A PICK
// A VN0 head picked by SA-I in cycle c that arrived in cycle a bids from cycle c + 1 with rank
// {0, class}, where the class has one bit for each of 4, 8, 16 and 32 cycles that c - a reaches.
// A flit after its head bids 11111 and a VN1 flit 01111. Twin of a_pick_rank (euf_rtr_chk).
// The helper head_wait gives the wait count and the age classes of a VN0 VC whose head waits
// without a downstream VC, from the cycles counted here since the head arrived, and
// since_in_range keeps that count at or below its limit.
localparam int AGE_W = `EUF_AGE_W;
localparam int TOP_WAIT = 4 << (AGE_W - 1);

function automatic logic [AGE_W-1:0] age_class(input logic [5:0] waited);
  logic [AGE_W-1:0] bits;
  for (int k = 0; k < AGE_W; k++) bits[k] = (waited >= 6'(4 << k));
  return bits;
endfunction

for (genvar p = 0; p < NPORT; p++) begin : gen_sa_pick
  wire [CTRL_W-1:0] in_ctrl = in_flit_link[p*LNK_W+:CTRL_W];
  wire [2*AGE_W-1:0] picked_class;  // class of each VN0 VC's head in the last cycle

  for (genvar c = 0; c < 2; c++) begin : gen_vc
    wire arriving = in_ctrl[`EUF_LF_VALID] && !in_ctrl[`EUF_LF_VN] && in_ctrl[`EUF_LF_HEAD]
        && in_ctrl[`EUF_LF_VC] == c[0];
    wire waits = u_rtr.gen_in[p].u_in.gen_vn0[c].u_buf.count_reg != '0
        && !u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg;
    wire [5:0] wait_count = u_rtr.gen_in[p].u_in.gen_vn0[c].wait_reg;
    wire [AGE_W-1:0] age = u_rtr.gen_in[p].u_in.gen_vn0[c].age_reg;
    logic [5:0] since_reg;  // cycles since the head arrived, up to TOP_WAIT
    logic [AGE_W-1:0] class_reg;
    wire [5:0] waited = arriving ? 6'd0 : since_reg;

    always @(posedge clk) begin
      if (!rst_n_reg) since_reg <= '0;
      else if (arriving) since_reg <= 6'd1;
      else if (since_reg != 6'(TOP_WAIT)) since_reg <= since_reg + 6'd1;
      class_reg <= age_class(waited);
    end

    assign picked_class[c*AGE_W+:AGE_W] = class_reg;

    always @(posedge clk) begin
      if (live) begin
        since_in_range : assert (since_reg <= 6'(TOP_WAIT));
      end
      if (live && waits) begin
        head_wait : assert (age == age_class(since_reg) && since_reg != '0
            && ((since_reg == 6'(TOP_WAIT)) ? wait_count >= 6'(TOP_WAIT - 1)
            : wait_count == since_reg - 6'd1));
      end
    end
  end

  wire sel_valid = u_rtr.gen_in[p].u_in.sel_valid_reg;
  wire [1:0] sel_vcid = u_rtr.gen_in[p].u_in.sel_vcid_reg;
  wire sel_br0 = u_rtr.gen_in[p].u_in.sel_br0_reg;
  wire sel_head = u_rtr.gen_in[p].u_in.sa_head;
  wire [RANK_W-1:0] rank = u_rtr.gen_in[p].u_in.sa_rank;
  wire [RANK_W-1:0] rank_bf = u_rtr.gen_in[p].u_in.sa_rank_bf;
  wire [RANK_W-1:0] want = sel_vcid[1] ? {1'b0, {AGE_W{1'b1}}}
      : sel_head ? {1'b0, picked_class[sel_vcid[0]*AGE_W+:AGE_W]} : '1;

  always @(posedge clk) begin
    if (live && sel_valid && sel_br0) begin
      pick_rank : assert (rank == want && rank_bf == want);
    end
  end
end

// PROGRESS OF A LONE HEAD
// A head of a cell that does not fork waits at the front of its VN0 VC without a downstream VC
// while its output has a free VN0 VC with all its credits. In a cycle in which nothing else
// competes for that output or for the head's input (the input's other VCs empty with no flit
// arriving for them, no other input buffering a flit for the output, and no lookahead other
// than one of the head's own VC bidding for it), the wait counts, and the head is granted in
// the second such cycle at the latest. Twin of a_lone_head_granted (euf_rtr_chk).
localparam int PROGRESS_BOUND = 2;

wire [NPORT-1:0] out_free;
wire [NPORT*CR_W*NPORT-1:0] vc_wants;  // input p, VC k, output o at (p * CR_W + k) * NPORT + o
wire [NPORT*CR_W-1:0] vc_arriving;

for (genvar o = 0; o < NPORT; o++) begin : gen_sa_out_free
  wire [CR_W*CNT_W-1:0] count = u_rtr.out_credit_count[o*CR_W*CNT_W+:CR_W*CNT_W];
  wire [1:0] full = {count[1*CNT_W+:CNT_W] == CNT_W'(`EUF_VN0_DEPTH),
                     count[0*CNT_W+:CNT_W] == CNT_W'(`EUF_VN0_DEPTH)};
  assign out_free[o] = |(full & ~u_rtr.gen_out[o].u_out.alloc_reg);
end

// A VC wants the output of its route while it holds a flit, and a forking cell the output
// toward BF_TILE as well, which is the local output here.
for (genvar p = 0; p < NPORT; p++) begin : gen_sa_wants
  wire [CTRL_W-1:0] in_ctrl = in_flit_link[p*LNK_W+:CTRL_W];

  for (genvar k = 0; k < CR_W; k++) begin : gen_vc
    wire busy = u_rtr.in_occupancy[(p*CR_W+k)*OCC_W+:OCC_W] != '0;
    wire [2:0] route;
    wire forked;

    if (k < 2) begin : gen_vn0
      assign route = u_rtr.gen_in[p].u_in.gen_vn0[k].port_reg;
      assign forked = u_rtr.gen_in[p].u_in.gen_vn0[k].fork_reg;
    end else begin : gen_vn1
      assign route = u_rtr.gen_in[p].u_in.gen_vn1[k-2].entry[`EUF_V1_W+:3];
      assign forked = 1'b0;
    end

    for (genvar o = 0; o < NPORT; o++) begin : gen_out
      assign vc_wants[(p*CR_W+k)*NPORT+o] = busy && (route == 3'(o) || (forked && o == PORT_L));
    end

    assign vc_arriving[p*CR_W+k] = in_ctrl[`EUF_LF_VALID]
        && {in_ctrl[`EUF_LF_VN], in_ctrl[`EUF_LF_VC]} == 2'(k);
  end
end

for (genvar p = 0; p < NPORT; p++) begin : gen_sa_progress
  for (genvar c = 0; c < 2; c++) begin : gen_vc
    wire [2:0] route = u_rtr.gen_in[p].u_in.gen_vn0[c].port_reg;
    wire waiting = u_rtr.in_occupancy[(p*CR_W+c)*OCC_W+:OCC_W] != '0
        && !u_rtr.gen_in[p].u_in.gen_vn0[c].alloc_reg && !u_rtr.gen_in[p].u_in.gen_vn0[c].fork_reg;
    wire granted = u_rtr.gen_in[p].u_in.gen_vn0[c].g0;
    logic alone;
    logic [2:0] stall_reg;

    always_comb begin
      alone = 1'b1;
      for (int q = 0; q < NPORT; q++) begin
        for (int k = 0; k < CR_W; k++) begin
          if (q == p && k != c && (u_rtr.in_occupancy[(q*CR_W+k)*OCC_W+:OCC_W] != '0
              || vc_arriving[q*CR_W+k])) begin
            alone = 1'b0;
          end
          if (q != p && int'(route) < NPORT && vc_wants[(q*CR_W+k)*NPORT+int'(route)]) begin
            alone = 1'b0;
          end
        end
        if (in_la_link[q*LA_W+`EUF_LA_VALID]
            && in_la_link[q*LA_W+`EUF_LA_PORT_LSB+:3] == route
            && !(q == p && !in_la_link[q*LA_W+`EUF_LA_VN] && in_la_link[q*LA_W+`EUF_LA_VC] == 1'(c))) begin
          alone = 1'b0;
        end
      end
    end

    wire stalled = waiting && int'(route) < NPORT && out_free[route] && alone && !granted;

    always @(posedge clk) begin
      if (!rst_n_reg) stall_reg <= '0;
      else stall_reg <= stalled ? stall_reg + 1'b1 : '0;
    end

    always @(posedge clk) begin
      if (live && stalled) begin
        lone_head_granted : assert (stall_reg < 3'(PROGRESS_BOUND - 1));
      end
    end
  end
end
