// Router input port: buffer write, input switch arbitration and buffer read.
`include "euf_defs.vh"
module euf_rtr_input #(
    parameter FLIT_W = 256,
    parameter X = 0,
    parameter Y = 0,
    parameter OCC_W = $clog2(`EUF_VN0_DEPTH) + 1,
    parameter HAS_BF = 0,
    parameter BF_X = 0,
    parameter BF_Y = 0
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    // LINK FROM UPSTREAM
    input  wire [`EUF_LF_CTRL_W+FLIT_W-1:0] in_flit,
    input  wire [            `EUF_LA_W-1:0] in_la,
    output wire [            `EUF_CR_W-1:0] in_credit,

    // OUTPUT SWITCH REQUEST
    // The fields without a suffix are those of the first branch, toward the packet's own
    // destination. The second branch of a forking cell always goes toward BF_TILE.
    output wire [`EUF_NPORT_BF-1:0] sa_req,       // both branches, by output port
    output wire                     sa_vn,
    output wire                     sa_ovc,
    output wire                     sa_need_va,
    output wire                     sa_head,
    output wire                     sa_tail,
    output wire [  `EUF_PORT_W-1:0] sa_la_port,
    output wire [  2*`EUF_XY_W-1:0] sa_dest,
    output wire [  `EUF_KIND_W-1:0] sa_kind,
    output wire [  `EUF_RANK_W-1:0] sa_rank,      // SA-O rank of the request
    output wire [  `EUF_RANK_W-1:0] sa_rank_bf,   // the same at the output toward BF_TILE
    output wire                     sa_br1,       // the request toward BF_TILE is branch two
    output wire                     sa_ovc1,
    output wire                     sa_need_va1,
    input  wire [`EUF_NPORT_BF-1:0] sa_grant,     // by output port
    input  wire [`EUF_NPORT_BF-1:0] sa_grant_vc,

    // LOOKAHEAD REQUEST
    output wire                   la_req,
    output wire [`EUF_PORT_W-1:0] la_port,
    output wire                   la_vn,
    output wire                   la_ovc,
    output wire                   la_head,
    output wire [`EUF_PORT_W-1:0] la_next_port,
    output wire [2*`EUF_XY_W-1:0] la_dest,
    output wire [`EUF_KIND_W-1:0] la_kind,
    input  wire                   bypass_grant,
    input  wire                   bypass_grant_vc,

    // OUTPUT STATE NEXT CYCLE
    input wire [`EUF_NPORT_BF*`EUF_CR_W-1:0] out_avail_next,
    input wire [          `EUF_NPORT_BF-1:0] out_free_next,

    // BUFFER READ REGISTER
    output wire [`EUF_LF_CTRL_W+FLIT_W-1:0] br_flit,
    output wire                             br_fork,  // the flit read is of a forking cell

    // OBSERVATION
    output wire [`EUF_CR_W*OCC_W-1:0] occupancy,
    output wire [                1:0] sel_vcid,
    output wire                       arrive_bypass,
    output wire                       fork_written,
    output wire                       buf_en
);

  localparam PORT_W = `EUF_PORT_W;
  localparam NOUT = `EUF_NPORT_BF;
  localparam XY_W = `EUF_XY_W;
  localparam COORD_W = XY_W + 1;
  localparam CR_W = `EUF_CR_W;
  localparam KIND_W = `EUF_KIND_W;
  localparam V1_W = `EUF_V1_W;
  localparam VN0_W = FLIT_W + 2;  // tail, head, data
  localparam VN1_W = V1_W + 2 * PORT_W;  // next-router port, port, data
  localparam VN0_CNT_W = $clog2(`EUF_VN0_DEPTH) + 1;
  localparam VN1_CNT_W = $clog2(`EUF_VN1_DEPTH + 1);
  localparam VN0_PTR_W = $clog2(`EUF_VN0_DEPTH);
  localparam VN1_PTR_W = $clog2(`EUF_VN1_DEPTH);
  localparam VN0_TAIL = FLIT_W + 1;
  localparam VN0_HEAD = FLIT_W;
  localparam [VN0_PTR_W-1:0] VN0_LAST = `EUF_VN0_DEPTH - 1;
  localparam AGE_W = `EUF_AGE_W;
  localparam RANK_W = `EUF_RANK_W;
  localparam WAIT_W = 6;
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};
  localparam [4*WAIT_W-1:0] AGE_STEP = {6'd32, 6'd16, 6'd8, 6'd4};  // cycles of each age class

  // Neighbour coordinates. An edge router clamps the missing neighbour, whose route is never used.
  localparam integer HOME_X_INT = X;
  localparam integer HOME_Y_INT = Y;
  localparam integer EAST_X_INT = X + 1;
  localparam integer WEST_X_INT = (X > 0) ? X - 1 : 0;
  localparam integer SOUTH_Y_INT = Y + 1;
  localparam integer NORTH_Y_INT = (Y > 0) ? Y - 1 : 0;
  localparam [COORD_W-1:0] HOME_X = HOME_X_INT[COORD_W-1:0];
  localparam [COORD_W-1:0] HOME_Y = HOME_Y_INT[COORD_W-1:0];
  localparam [COORD_W-1:0] EAST_X = EAST_X_INT[COORD_W-1:0];
  localparam [COORD_W-1:0] WEST_X = WEST_X_INT[COORD_W-1:0];
  localparam [COORD_W-1:0] SOUTH_Y = SOUTH_Y_INT[COORD_W-1:0];
  localparam [COORD_W-1:0] NORTH_Y = NORTH_Y_INT[COORD_W-1:0];

  // ROUTE TOWARD BF_TILE
  // A constant of the router, so the second route of a head costs one compare with the first.
  localparam [PORT_W-1:0] PORT_N = `EUF_PORT_N;
  localparam [PORT_W-1:0] PORT_E = `EUF_PORT_E;
  localparam [PORT_W-1:0] PORT_S = `EUF_PORT_S;
  localparam [PORT_W-1:0] PORT_WEST = `EUF_PORT_WEST;
  localparam [PORT_W-1:0] PORT_L = `EUF_PORT_L;
  localparam [PORT_W-1:0] PORT_BF = `EUF_PORT_BF;
  localparam [PORT_W-1:0] BF_OUT = (HAS_BF != 0) ? PORT_BF
      : (BF_X > X) ? PORT_E : (BF_X < X) ? PORT_WEST
      : (BF_Y > Y) ? PORT_S : (BF_Y < Y) ? PORT_N : PORT_L;

  // XY ROUTE
  // A beamformer-only packet has BF_TILE as its destination and leaves there on the
  // beamformer output.
  function automatic [PORT_W-1:0] xy_port;
    input [COORD_W-1:0] cur_x;
    input [COORD_W-1:0] cur_y;
    input [COORD_W-1:0] dest_x;
    input [COORD_W-1:0] dest_y;
    input [KIND_W-1:0] kind;
    begin
      if (dest_x > cur_x) begin
        xy_port = `EUF_PORT_E;
      end else if (dest_x < cur_x) begin
        xy_port = `EUF_PORT_WEST;
      end else if (dest_y > cur_y) begin
        xy_port = `EUF_PORT_S;
      end else if (dest_y < cur_y) begin
        xy_port = `EUF_PORT_N;
      end else if (kind == `EUF_KIND_BF) begin
        xy_port = `EUF_PORT_BF;
      end else begin
        xy_port = `EUF_PORT_L;
      end
    end
  endfunction

  // Route at the neighbour behind output port
  function automatic [PORT_W-1:0] next_port;
    input [PORT_W-1:0] port;
    input [COORD_W-1:0] dest_x;
    input [COORD_W-1:0] dest_y;
    input [KIND_W-1:0] kind;
    begin
      case (port)
        `EUF_PORT_N: next_port = xy_port(HOME_X, NORTH_Y, dest_x, dest_y, kind);
        `EUF_PORT_E: next_port = xy_port(EAST_X, HOME_Y, dest_x, dest_y, kind);
        `EUF_PORT_S: next_port = xy_port(HOME_X, SOUTH_Y, dest_x, dest_y, kind);
        `EUF_PORT_WEST: next_port = xy_port(WEST_X, HOME_Y, dest_x, dest_y, kind);
        default: next_port = `EUF_PORT_L;
      endcase
    end
  endfunction

  // INCOMING FLIT
  wire in_valid = in_flit[`EUF_LF_VALID];
  wire in_vn = in_flit[`EUF_LF_VN];
  wire in_vc = in_flit[`EUF_LF_VC];
  wire in_head = in_flit[`EUF_LF_HEAD];
  wire in_tail = in_flit[`EUF_LF_TAIL];
  wire [FLIT_W-1:0] in_data = in_flit[`EUF_LF_DATA+:FLIT_W];
  wire [COORD_W-1:0] in_dest_x = {1'b0, in_data[`EUF_HF_DX_LSB+:XY_W]};
  wire [COORD_W-1:0] in_dest_y = {1'b0, in_data[`EUF_HF_DY_LSB+:XY_W]};
  wire [KIND_W-1:0] in_kind = in_vn ? `EUF_KIND_NORMAL : in_data[`EUF_HF_KIND_LSB+:KIND_W];
  wire [PORT_W-1:0] in_port = xy_port(HOME_X, HOME_Y, in_dest_x, in_dest_y, in_kind);
  wire in_fork = (in_kind == `EUF_KIND_COPY) & (in_port != BF_OUT);
  wire [KIND_W-1:0] in_kind_own = in_fork ? `EUF_KIND_NORMAL : in_kind;  // first branch
  reg [PORT_W-1:0] in_la_port;
  reg bypass_reg;  // the flit arriving now crosses on the bypass
  wire [1:0] arrive = {1'b0, in_valid & ~in_vn} << in_vc;  // VN0 only
  wire [CR_W-1:0] wr = {{(CR_W - 1) {1'b0}}, in_valid & ~bypass_reg} << {in_vn, in_vc};
  wire [CR_W-1:0] bypass_credit = {{(CR_W - 1) {1'b0}}, in_valid & bypass_reg} << {in_vn, in_vc};
  wire [CR_W-1:0] vc_busy;

  // LOOKAHEAD ROUTE FOR THE NEXT ROUTER
  always @* begin
    in_la_port = next_port(in_port, in_dest_x, in_dest_y, in_kind_own);
  end

  // INCOMING LOOKAHEAD
  wire la_valid = in_la[`EUF_LA_VALID];
  wire la_vc = in_la[`EUF_LA_VC];
  wire [XY_W-1:0] la_dx = in_la[`EUF_LA_DX_LSB+:XY_W];
  wire [XY_W-1:0] la_dy = in_la[`EUF_LA_DY_LSB+:XY_W];
  wire [COORD_W-1:0] la_dest_x = {1'b0, la_dx};
  wire [COORD_W-1:0] la_dest_y = {1'b0, la_dy};
  reg [PORT_W-1:0] la_next_port_comb;

  assign la_vn   = in_la[`EUF_LA_VN];
  assign la_head = in_la[`EUF_LA_HEAD];
  assign la_port = in_la[`EUF_LA_PORT_LSB+:PORT_W];
  assign la_dest = {la_dy, la_dx};
  assign la_kind = la_vn ? `EUF_KIND_NORMAL : in_la[`EUF_LA_KIND_LSB+:KIND_W];

  // The route one router further is computed here, beside SA-O, so a bypassing flit's own
  // lookahead leaves with the grant.
  always @* begin
    la_next_port_comb = next_port(la_port, la_dest_x, la_dest_y, la_kind);
  end

  assign la_next_port = la_next_port_comb;

  // SELECTED VC AND ITS GRANTS
  // Each branch takes its grant from its own output. The first branch of a VN1 flit is the
  // flit itself.
  reg sel_valid_reg;
  reg [1:0] sel_vcid_reg;  // {vn, vc}
  reg [NOUT-1:0] sel_req0_reg;  // output of the first branch, one-hot
  reg sel_br0_reg;
  reg sel_br1_reg;
  wire sel_vn = sel_vcid_reg[1];
  wire sel_vc = sel_vcid_reg[0];
  wire grant0 = sel_valid_reg & (|(sa_grant & sel_req0_reg));
  wire grant1 = sel_valid_reg & sel_br1_reg & sa_grant[BF_OUT];
  wire grant_vc0 = |(sa_grant & sa_grant_vc & sel_req0_reg);
  wire grant_vc1 = sa_grant_vc[BF_OUT];
  wire granted = grant0 | grant1;
  wire [CR_W-1:0] grant0_vc = {{(CR_W - 1) {1'b0}}, grant0} << sel_vcid_reg;
  wire [1:0] grant1_vc = {1'b0, grant1 & ~sel_vn} << sel_vc;
  wire [CR_W-1:0] deq;  // a place freed, on its last read

  // Output state padded to every port code, so a route index never reads past the end.
  wire [(1<<PORT_W)*CR_W-1:0] avail_pad = {
    {(((1 << PORT_W) - NOUT) * CR_W) {1'b0}}, out_avail_next
  };
  wire [(1<<PORT_W)-1:0] free_pad = {{((1 << PORT_W) - NOUT) {1'b0}}, out_free_next};
  wire bf_avail_vc0 = out_avail_next[BF_OUT*CR_W];
  wire bf_avail_vc1 = out_avail_next[BF_OUT*CR_W+1];
  wire bf_free = out_free_next[BF_OUT];

  wire [CR_W-1:0] sai_req;
  wire [CR_W*NOUT-1:0] vc_out0;  // output of each VC's first branch if picked, one-hot
  wire [CR_W-1:0] vc_pick1;  // second branch picked
  wire [CR_W-1:0] vc_need_va0;
  wire [CR_W-1:0] vc_need_va1;
  wire [2*VN0_W-1:0] vn0_entry;
  wire [2*PORT_W-1:0] vn0_la_port;
  wire [1:0] vn0_alloc;
  wire [1:0] vn0_ovc;
  wire [1:0] vn0_ovc1;
  wire [1:0] vn0_fork;
  wire [1:0] vn0_first_done;  // a forking cell's first branch has read its tail
  wire [1:0] vn0_held_vc;  // the cell holds a downstream VC on a branch
  wire [2*KIND_W-1:0] vn0_kind;
  wire [2*VN1_W-1:0] vn1_entry;
  wire [2*2*XY_W-1:0] vn0_dest;
  wire [1:0] vn0_cell_buf;
  wire [1:0] vn0_fork_written;
  wire [CR_W*RANK_W-1:0] vc_rank0;  // rank of each VC's request if picked
  wire [CR_W*RANK_W-1:0] vc_rank_bf;
  wire [CR_W-1:0] vc_starve;  // a head of the top class without its downstream VC
  wire buf_clk;

  // VN0 VIRTUAL CHANNELS
  // A cell sits in its VC once, and each branch reads it at a position of its own. A place is
  // freed on its last read, so a forking cell frees a place when the later branch reads it.
  // A cell that does not fork reads with the first branch only, and the second position
  // follows the freed places.
  genvar vc_i;
  generate
    for (vc_i = 0; vc_i < 2; vc_i = vc_i + 1) begin : gen_vn0
      reg [PORT_W-1:0] port_reg;
      reg [PORT_W-1:0] la_port_reg;
      reg [2*XY_W-1:0] dest_reg;
      reg [KIND_W-1:0] kind_reg;  // kind of the first branch
      reg fork_reg;
      reg alloc_reg;  // downstream VC held by the first branch
      reg ovc_reg;
      reg alloc1_reg;  // downstream VC held by the second branch
      reg ovc1_reg;
      reg cell_buf_reg;  // a flit of the arriving cell went into the buffer
      reg [VN0_CNT_W-1:0] pend0_reg;  // flits written and not yet read by each branch
      reg [VN0_CNT_W-1:0] pend1_reg;
      reg [VN0_PTR_W-1:0] pos0_reg;  // read position of each branch
      reg [VN0_PTR_W-1:0] pos1_reg;
      reg [WAIT_W-1:0] wait_reg;  // cycles since the head arrived, saturating
      reg [AGE_W-1:0] age_reg;
      wire [WAIT_W-1:0] wait_next;
      localparam [0:0] VC_ID = vc_i;
      wire arrive_head = arrive[vc_i] & in_head;
      wire bypass_take = bypass_grant & ~la_vn & (la_vc == VC_ID) & la_head;
      wire bypass_tail = bypass_credit[vc_i] & in_tail;
      wire g0 = grant0_vc[vc_i];
      wire g1 = grant1_vc[vc_i];
      wire fork_next = arrive_head ? in_fork : fork_reg;
      wire wr1 = wr[vc_i] & fork_next;
      wire [VN0_W-1:0] entry;
      wire [VN0_CNT_W-1:0] count;
      wire [VN0_CNT_W-1:0] pend0_keep;
      wire [VN0_CNT_W-1:0] pend0_deq;
      wire [VN0_CNT_W-1:0] pend1_keep;
      wire [VN0_CNT_W-1:0] pend1_deq;
      wire [PORT_W-1:0] port_next;
      wire port_avail_vc0;
      wire port_avail_vc1;
      wire port_free;
      wire req0_keep;
      wire req0_deq;
      wire req1_keep;
      wire req1_deq;
      wire req0;
      wire req1;
      wire same_keep;
      wire same_after0;  // at the same flit after a read by the first branch alone
      wire same_after1;
      wire same;

      // The head entry and the entry after it are not used by VN0.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VN0_W-1:0] entry_front;
      wire [VN0_W-1:0] entry_next;
      /* verilator lint_on UNUSEDSIGNAL */

      euf_rtr_vcbuf #(
          .DEPTH(`EUF_VN0_DEPTH),
          .WIDTH(VN0_W),
          .CNT_W(VN0_CNT_W)
      ) u_buf (
          .clk(buf_clk),
          .rst_n(rst_n),
          .wr_en(wr[vc_i]),
          .wr_data({in_tail, in_head, in_data}),
          .rd_en(deq[vc_i]),
          .rd_data(entry_front),
          .rd_data_next(entry_next),
          .peek_ptr(sel_br0_reg ? pos0_reg : pos1_reg),
          .peek_data(entry),
          .count(count)
      );

      // AGE OF THE HEAD
      // The wait count restarts with every head and runs while the VC holds flits, so an empty
      // VC does not toggle it. The class of a pick is that of the cycles from the head's arrival
      // to the pick, so a head picked in its arrival cycle has class zero. The classes are
      // registered from the next count, one bound early, so SA-I only selects them.
      integer age_k;
      wire [AGE_W-1:0] age = age_reg & {AGE_W{~arrive_head}};

      assign wait_next = arrive_head ? {WAIT_W{1'b0}}
          : (vc_busy[vc_i] & (wait_reg != WAIT_MAX)) ? wait_reg + 1'b1 : wait_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_reg <= {WAIT_W{1'b0}};
          age_reg  <= {AGE_W{1'b0}};
        end else begin
          wait_reg <= wait_next;
          for (age_k = 0; age_k < AGE_W; age_k = age_k + 1) begin
            age_reg[age_k] <= (wait_next >= AGE_STEP[age_k*WAIT_W+:WAIT_W] - 1'b1);
          end
        end
      end

      // PLACE FREED
      assign deq[vc_i] = fork_reg ? ((g0 & g1) | (g0 & (pend0_reg > pend1_reg))
          | (g1 & (pend1_reg > pend0_reg))) : g0;

      // PACKET STATE
      always @(posedge clk) begin
        if (!rst_n) begin
          port_reg <= `EUF_PORT_L;
          la_port_reg <= `EUF_PORT_L;
          dest_reg <= {(2 * XY_W) {1'b0}};
          kind_reg <= `EUF_KIND_NORMAL;
          fork_reg <= 1'b0;
          alloc_reg <= 1'b0;
          ovc_reg <= 1'b0;
          alloc1_reg <= 1'b0;
          ovc1_reg <= 1'b0;
          cell_buf_reg <= 1'b0;
          pend0_reg <= {VN0_CNT_W{1'b0}};
          pend1_reg <= {VN0_CNT_W{1'b0}};
          pos0_reg <= {VN0_PTR_W{1'b0}};
          pos1_reg <= {VN0_PTR_W{1'b0}};
        end else begin
          if (arrive_head) begin
            port_reg <= in_port;
            la_port_reg <= in_la_port;
            dest_reg <= {in_dest_y[XY_W-1:0], in_dest_x[XY_W-1:0]};
            kind_reg <= in_kind_own;
            fork_reg <= in_fork;
          end
          if (g0) begin
            alloc_reg <= ~sa_tail;
            ovc_reg   <= grant_vc0;
          end else if (bypass_take) begin
            alloc_reg <= 1'b1;
            ovc_reg   <= bypass_grant_vc;
          end else if (bypass_tail) begin
            alloc_reg <= 1'b0;
          end
          if (g1) begin
            alloc1_reg <= ~sa_tail;
            ovc1_reg   <= grant_vc1;
          end
          if (wr[vc_i]) begin
            cell_buf_reg <= ~in_tail;
          end
          pend0_reg <= g0 ? pend0_deq : pend0_keep;
          pend1_reg <= g1 ? pend1_deq : pend1_keep;
          if (g0) begin
            pos0_reg <= (pos0_reg == VN0_LAST) ? {VN0_PTR_W{1'b0}} : pos0_reg + 1'b1;
          end
          if (fork_reg ? g1 : g0) begin
            pos1_reg <= (pos1_reg == VN0_LAST) ? {VN0_PTR_W{1'b0}} : pos1_reg + 1'b1;
          end
        end
      end

      // READY NEXT CYCLE
      // The VC holds one packet only, so an unallocated branch always has a head at its
      // position. Each branch's request is formed for both outcomes of its own grant, which is
      // late, and the grant only selects between them. When both branches can read, the first
      // goes unless both stand at the same flit, which then serves both.
      assign pend0_keep = pend0_reg + {{(VN0_CNT_W - 1) {1'b0}}, wr[vc_i]};
      assign pend0_deq = pend0_keep - {{(VN0_CNT_W - 1) {1'b0}}, 1'b1};
      assign pend1_keep = pend1_reg + {{(VN0_CNT_W - 1) {1'b0}}, wr1};
      assign pend1_deq = pend1_keep - {{(VN0_CNT_W - 1) {1'b0}}, 1'b1};
      assign port_next = arrive_head ? in_port : port_reg;
      assign port_avail_vc0 = avail_pad[port_next*CR_W];
      assign port_avail_vc1 = avail_pad[port_next*CR_W+1];
      assign port_free = free_pad[port_next];
      assign req0_keep = (pend0_keep != {VN0_CNT_W{1'b0}})
          & (alloc_reg ? (ovc_reg ? port_avail_vc1 : port_avail_vc0) : port_free);
      assign req0_deq = (pend0_deq != {VN0_CNT_W{1'b0}})
          & (~sa_tail ? (grant_vc0 ? port_avail_vc1 : port_avail_vc0) : port_free);
      assign req1_keep = (pend1_keep != {VN0_CNT_W{1'b0}})
          & (alloc1_reg ? (ovc1_reg ? bf_avail_vc1 : bf_avail_vc0) : bf_free);
      assign req1_deq = (pend1_deq != {VN0_CNT_W{1'b0}})
          & (~sa_tail ? (grant_vc1 ? bf_avail_vc1 : bf_avail_vc0) : bf_free);
      assign req0 = g0 ? req0_deq : req0_keep;
      assign req1 = g1 ? req1_deq : req1_keep;
      assign same_keep = (pend0_keep == pend1_keep);
      assign same_after0 = (pend0_keep == pend1_keep + 1'b1);
      assign same_after1 = (pend1_keep == pend0_keep + 1'b1);
      assign same = g0 ? (g1 ? same_keep : same_after0) : (g1 ? same_after1 : same_keep);
      assign sai_req[vc_i] = req0 | req1;
      assign vc_out0[vc_i*NOUT+:NOUT] = {{(NOUT - 1) {1'b0}}, req0} << port_next;
      assign vc_pick1[vc_i] = req1 & (~req0 | same);
      assign vc_need_va0[vc_i] = g0 ? sa_tail : ~alloc_reg;
      assign vc_need_va1[vc_i] = g1 ? sa_tail : ~alloc1_reg;
      assign vc_rank0[vc_i*RANK_W+:RANK_W] = {
        ~vc_need_va0[vc_i], age | {AGE_W{~vc_need_va0[vc_i]}}
      };
      // Only the second branch of a forking cell goes toward BF_TILE, so the cell's fork bit
      // stands for the branch choice, which comes too late for the rank.
      assign vc_rank_bf[vc_i*RANK_W+:RANK_W] = fork_next ? {
        ~vc_need_va1[vc_i], age | {AGE_W{~vc_need_va1[vc_i]}}
      } : vc_rank0[vc_i*RANK_W+:RANK_W];

      // A head of the top class that still needs a downstream VC goes first at SA-I. The term
      // comes from registers, so a branch granted its head keeps it for one more cycle.
      assign vc_starve[vc_i] = age[AGE_W-1] & ((~alloc_reg & (pend0_reg != {VN0_CNT_W{1'b0}}))
          | (fork_reg & ~alloc1_reg & (pend1_reg != {VN0_CNT_W{1'b0}})));
      assign vn0_entry[vc_i*VN0_W+:VN0_W] = entry;
      assign vn0_la_port[vc_i*PORT_W+:PORT_W] = la_port_reg;
      assign vn0_alloc[vc_i] = alloc_reg;
      assign vn0_ovc[vc_i] = ovc_reg;
      assign vn0_ovc1[vc_i] = ovc1_reg;
      assign vn0_fork[vc_i] = fork_reg;
      assign vn0_first_done[vc_i] = fork_reg & (pend0_reg == {VN0_CNT_W{1'b0}});
      assign vn0_held_vc[vc_i] = alloc_reg | alloc1_reg;
      assign vn0_kind[vc_i*KIND_W+:KIND_W] = kind_reg;
      assign vn0_dest[vc_i*2*XY_W+:2*XY_W] = dest_reg;
      assign vn0_cell_buf[vc_i] = cell_buf_reg;
      assign vn0_fork_written[vc_i] = wr[vc_i] & arrive_head & in_fork;
      assign vc_busy[vc_i] = (count != {VN0_CNT_W{1'b0}});
      assign occupancy[vc_i*OCC_W+:OCC_W] = count;
    end

    // VN1 VIRTUAL CHANNELS
    for (vc_i = 0; vc_i < 2; vc_i = vc_i + 1) begin : gen_vn1
      wire [VN1_W-1:0] entry;
      // Only the route of the following entry is looked at.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VN1_W-1:0] entry_next;
      wire [VN1_W-1:0] entry_peek;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [VN1_CNT_W-1:0] count;
      wire [VN1_CNT_W-1:0] count_keep;
      wire [VN1_CNT_W-1:0] count_deq;
      wire [PORT_W-1:0] port_keep;
      wire [PORT_W-1:0] port_deq;
      wire g0 = grant0_vc[2+vc_i];
      wire req_keep;
      wire req_deq;
      wire req;

      euf_rtr_vcbuf #(
          .DEPTH(`EUF_VN1_DEPTH),
          .WIDTH(VN1_W)
      ) u_buf (
          .clk(buf_clk),
          .rst_n(rst_n),
          .wr_en(wr[2+vc_i]),
          .wr_data({in_la_port, in_port, in_data[V1_W-1:0]}),
          .rd_en(deq[2+vc_i]),
          .rd_data(entry),
          .rd_data_next(entry_next),
          .peek_ptr({VN1_PTR_W{1'b0}}),
          .peek_data(entry_peek),
          .count(count)
      );

      assign deq[2+vc_i] = g0;

      // READY NEXT CYCLE
      // Packets are single flits, so the route is kept per entry. As for VN0, the request and
      // route are formed for both outcomes of the grant.
      assign count_keep = count + {{(VN1_CNT_W - 1) {1'b0}}, wr[2+vc_i]};
      assign count_deq = count_keep - {{(VN1_CNT_W - 1) {1'b0}}, 1'b1};
      assign port_keep = (count != {VN1_CNT_W{1'b0}}) ? entry[V1_W+:PORT_W] : in_port;
      assign port_deq = (count != {{(VN1_CNT_W - 1) {1'b0}}, 1'b1}) ? entry_next[V1_W+:PORT_W]
          : in_port;
      assign req_keep = (count_keep != {VN1_CNT_W{1'b0}}) & avail_pad[port_keep*CR_W+2+vc_i];
      assign req_deq = (count_deq != {VN1_CNT_W{1'b0}}) & avail_pad[port_deq*CR_W+2+vc_i];
      assign req = g0 ? req_deq : req_keep;
      assign sai_req[2+vc_i] = req;
      assign vc_out0[(2+vc_i)*NOUT+:NOUT] = {{(NOUT - 1) {1'b0}}, req} << (g0 ? port_deq
          : port_keep);
      assign vc_pick1[2+vc_i] = 1'b0;
      assign vc_need_va0[2+vc_i] = 1'b0;
      assign vc_need_va1[2+vc_i] = 1'b0;

      assign vn1_entry[vc_i*VN1_W+:VN1_W] = entry;
      // A VN1 flit ranks as a head of the top class, so it shares the output in round-robin
      // order with the heads that have waited longest, and cells holding a VC go first.
      assign vc_rank0[(2+vc_i)*RANK_W+:RANK_W] = {1'b0, {AGE_W{1'b1}}};
      assign vc_rank_bf[(2+vc_i)*RANK_W+:RANK_W] = {1'b0, {AGE_W{1'b1}}};
      assign vc_starve[2+vc_i] = 1'b0;
      assign vc_busy[2+vc_i] = (count != {VN1_CNT_W{1'b0}});
      assign occupancy[(2+vc_i)*OCC_W+:OCC_W] = {{(OCC_W - VN1_CNT_W) {1'b0}}, count};
    end
  endgenerate

  // BUFFER CLOCK
  // The lookahead wakes the buffers one cycle ahead of its flit. Reset keeps them clocked.
  assign buf_en = ~rst_n | (|vc_busy) | in_valid | la_valid;

  euf_cg u_buf_cg (
      .clk(clk),
      .en(buf_en),
      .test_en(test_en),
      .gclk(buf_clk)
  );

  // LOOKAHEAD REQUEST
  // A lookahead bids only if its own VC is empty, is not being written and holds no earlier
  // flit of the cell, and a payload flit's packet already holds its downstream VC. A head that
  // forks here is refused, so the whole cell is buffered and both branches read it.
  wire [1:0] la_vcid = {la_vn, la_vc};
  wire la_held = la_vn | la_head | vn0_alloc[la_vc];
  wire la_fork = la_head & (la_kind == `EUF_KIND_COPY) & (la_port != BF_OUT);

  assign la_req = la_valid & ~vc_busy[la_vcid] & ~wr[la_vcid]
      & ~(~la_vn & vn0_cell_buf[la_vc]) & la_held & ~la_fork;
  assign la_ovc = la_vn ? la_vc : vn0_ovc[la_vc];

  // SA-I
  // Requests are taken from the state after this cycle's SA-O grant and credit returns, so a VC
  // that is being dequeued can be picked again and stream one flit per cycle. This is the
  // longest path of the router, so the round-robin priority comes from the last selected VC,
  // which is a register, and the SA-O request is registered here already decoded by output.
  // The order of every pair of VCs is decoded from that register, so a late request passes one
  // AND-OR level to its grant.
  reg sel_any_reg;  // a VC was selected since reset
  reg [NOUT-1:0] sel_req_reg;
  reg sel_need_va_reg;
  reg sel_need_va1_reg;
  // A VN0 cell once picked stays first until its tail is granted, also across cycles in which
  // the input picks nothing or picks the other VC, so the input sends one cell at a time, as the
  // outputs do, and a later cell in the other VC never takes a downstream VC ahead of it. The
  // hold is a register, and in the cycle that sets it the selection gives the same order.
  wire sel_tail;
  reg hold_reg;  // a picked cell has not had its tail granted
  reg [1:0] hold_vcid_reg;
  wire sai_stay = sel_valid_reg & ~sel_tail;
  wire [CR_W-1:0] sai_mask_hold = ~((4'b0001 << hold_vcid_reg) - 4'b0001);
  wire [CR_W-1:0] sai_mask_stay = ~((4'b0001 << sel_vcid_reg) - 4'b0001);
  wire [CR_W-1:0] sai_mask_move = ~((4'b0010 << sel_vcid_reg) - 4'b0001);
  // Once the first branch of a held forking cell is done, a cell of the other VC that holds its
  // downstream VC is no longer stopped for the second branch, which is ahead of heads only.
  wire hold_branch2 = vn0_first_done[hold_vcid_reg[0]] & vn0_held_vc[~hold_vcid_reg[0]];
  wire [CR_W-1:0] sai_mask = ~sel_any_reg ? 4'b1111 : (hold_reg & ~hold_branch2) ? sai_mask_hold
      : sai_stay ? sai_mask_stay : sai_mask_move;
  // The hold ends when the tail's place is freed, which for a forking cell is the later
  // branch's read of it.
  wire hold_end = deq[hold_vcid_reg] & sel_tail;
  // A head of the top class goes before every VC without one, and the mask orders the rest. The
  // order comes from registers only.
  reg [CR_W*CR_W-1:0] sai_ahead;  // bit u of group v: VC u goes before VC v
  reg [CR_W-1:0] sai_grant;
  reg [NOUT-1:0] sai_out0;
  reg sai_pick1;
  reg sai_need_va0;
  reg sai_need_va1;
  // The SA-O rank of the pick is registered with it, once for the output of its own route and
  // once for the output toward BF_TILE, which may take the second branch. SA-O then decodes the
  // order of its requesters from registers without a multiplexer.
  reg [RANK_W-1:0] sai_rank0;
  reg [RANK_W-1:0] sai_rank_bf;
  reg [RANK_W-1:0] sel_rank0_reg;
  reg [RANK_W-1:0] sel_rank_bf_reg;
  integer vc_k;
  integer vc_u;

  always @* begin
    for (vc_k = 0; vc_k < CR_W; vc_k = vc_k + 1) begin
      for (vc_u = 0; vc_u < CR_W; vc_u = vc_u + 1) begin
        sai_ahead[vc_k*CR_W+vc_u] = (vc_starve[vc_u] & ~vc_starve[vc_k])
            | ((vc_starve[vc_u] == vc_starve[vc_k]) & ((sai_mask[vc_u] & ~sai_mask[vc_k])
            | ((sai_mask[vc_u] == sai_mask[vc_k]) & (vc_u < vc_k))));
      end
    end
  end

  always @* begin
    sai_out0 = {NOUT{1'b0}};
    sai_pick1 = 1'b0;
    sai_need_va0 = 1'b0;
    sai_need_va1 = 1'b0;
    sai_rank0 = {RANK_W{1'b0}};
    sai_rank_bf = {RANK_W{1'b0}};
    for (vc_k = 0; vc_k < CR_W; vc_k = vc_k + 1) begin
      sai_grant[vc_k] = sai_req[vc_k] & ~(|(sai_req & sai_ahead[vc_k*CR_W+:CR_W]));
      sai_out0 = sai_out0 | ({NOUT{sai_grant[vc_k]}} & vc_out0[vc_k*NOUT+:NOUT]);
      sai_pick1 = sai_pick1 | (sai_grant[vc_k] & vc_pick1[vc_k]);
      sai_need_va0 = sai_need_va0 | (sai_grant[vc_k] & vc_need_va0[vc_k]);
      sai_need_va1 = sai_need_va1 | (sai_grant[vc_k] & vc_need_va1[vc_k]);
      sai_rank0 = sai_rank0 | ({RANK_W{sai_grant[vc_k]}} & vc_rank0[vc_k*RANK_W+:RANK_W]);
      sai_rank_bf = sai_rank_bf | ({RANK_W{sai_grant[vc_k]}} & vc_rank_bf[vc_k*RANK_W+:RANK_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg <= 1'b0;
      sel_vcid_reg <= 2'd0;
      sel_any_reg <= 1'b0;
      sel_req_reg <= {NOUT{1'b0}};
      sel_req0_reg <= {NOUT{1'b0}};
      sel_br0_reg <= 1'b0;
      sel_br1_reg <= 1'b0;
      sel_need_va_reg <= 1'b0;
      sel_need_va1_reg <= 1'b0;
      sel_rank0_reg <= {RANK_W{1'b0}};
      sel_rank_bf_reg <= {RANK_W{1'b0}};
    end else begin
      sel_valid_reg <= |sai_req;
      sel_req_reg <= sai_out0 | ({{(NOUT - 1) {1'b0}}, sai_pick1} << BF_OUT);
      sel_req0_reg <= sai_out0;
      sel_br0_reg <= |sai_out0;
      sel_br1_reg <= sai_pick1;
      sel_need_va_reg <= sai_need_va0;
      sel_need_va1_reg <= sai_need_va1;
      sel_rank0_reg <= sai_rank0;
      sel_rank_bf_reg <= sai_rank_bf;
      if (|sai_req) begin
        sel_vcid_reg <= {sai_grant[3] | sai_grant[2], sai_grant[3] | sai_grant[1]};
        sel_any_reg  <= 1'b1;
      end
    end
  end

  // HOLD
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 1'b0;
      hold_vcid_reg <= 2'd0;
    end else if (hold_reg) begin
      hold_reg <= ~hold_end;
    end else if (sai_stay) begin
      hold_reg <= 1'b1;
      hold_vcid_reg <= sel_vcid_reg;
    end
  end

  // SA-O REQUEST
  wire [VN0_W-1:0] sel_vn0_entry = vn0_entry[sel_vc*VN0_W+:VN0_W];
  // The route of the selected VN1 entry went out with the registered request.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VN1_W-1:0] sel_vn1_entry = vn1_entry[sel_vc*VN1_W+:VN1_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign sa_req = sel_req_reg;
  assign sa_vn = sel_vn;
  assign sa_la_port = sel_vn ? sel_vn1_entry[V1_W+PORT_W+:PORT_W]
      : vn0_la_port[sel_vc*PORT_W+:PORT_W];
  assign sa_need_va = sel_need_va_reg;
  assign sa_head = sel_vn | sel_vn0_entry[VN0_HEAD];
  assign sa_tail = sel_vn | sel_vn0_entry[VN0_TAIL];
  assign sel_tail = sa_tail;
  assign sa_ovc = sel_vn ? sel_vc : vn0_ovc[sel_vc];
  assign sa_dest = sel_vn ? sel_vn1_entry[0+:2*XY_W] : vn0_dest[sel_vc*2*XY_W+:2*XY_W];
  assign sa_kind = sel_vn ? `EUF_KIND_NORMAL : vn0_kind[sel_vc*KIND_W+:KIND_W];
  assign sa_rank = sel_rank0_reg;
  assign sa_rank_bf = sel_rank_bf_reg;
  assign sa_br1 = sel_br1_reg;
  assign sa_ovc1 = vn0_ovc1[sel_vc];
  assign sa_need_va1 = sel_need_va1_reg;
  assign sel_vcid = sel_vcid_reg;

  // BUFFER READ
  // One read serves both branches when both are granted. The outputs set the kind and, on the
  // branch toward BF_TILE, the destination of a forking head themselves.
  reg br_valid_reg;
  reg br_vn_reg;
  reg br_vc_reg;
  reg br_head_reg;
  reg br_tail_reg;
  reg br_fork_reg;
  reg [FLIT_W-1:0] br_data_reg;
  reg [CR_W-1:0] credit_reg;
  wire [FLIT_W-1:0] sel_data = sel_vn ? {{(FLIT_W - V1_W) {1'b0}}, sel_vn1_entry[V1_W-1:0]}
      : sel_vn0_entry[FLIT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      br_valid_reg <= 1'b0;
      br_vn_reg <= 1'b0;
      br_vc_reg <= 1'b0;
      br_head_reg <= 1'b0;
      br_tail_reg <= 1'b0;
      br_fork_reg <= 1'b0;
      credit_reg <= {CR_W{1'b0}};
      bypass_reg <= 1'b0;
    end else begin
      br_valid_reg <= granted;
      credit_reg   <= deq | bypass_credit;
      bypass_reg   <= bypass_grant;
      if (granted) begin
        br_vn_reg   <= sel_vn;
        br_vc_reg   <= grant0 ? grant_vc0 : grant_vc1;
        br_head_reg <= sa_head;
        br_tail_reg <= sa_tail;
        br_fork_reg <= ~sel_vn & vn0_fork[sel_vc];
      end
    end
  end

  // The data register loads on the selection, which is a register, instead of the late grant
  // that would otherwise drive every enable. Only a granted load is ever read by the switch.
  always @(posedge clk) begin
    if (sel_valid_reg) begin
      br_data_reg <= sel_data;
    end
  end

  assign br_flit[`EUF_LF_VALID] = br_valid_reg;
  assign br_flit[`EUF_LF_VN] = br_vn_reg;
  assign br_flit[`EUF_LF_VC] = br_vc_reg;
  assign br_flit[`EUF_LF_HEAD] = br_head_reg;
  assign br_flit[`EUF_LF_TAIL] = br_tail_reg;
  assign br_flit[`EUF_LF_DATA+:FLIT_W] = br_data_reg;
  assign br_fork = br_fork_reg;
  assign in_credit = credit_reg;
  assign arrive_bypass = in_valid & bypass_reg;
  assign fork_written = |vn0_fork_written;

endmodule
