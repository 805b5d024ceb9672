// Router output port: output switch arbitration, VC allocation, credits and switch traversal.
`include "euf_defs.vh"
module euf_rtr_output #(
    parameter FLIT_W = 256,
    parameter PORT   = 0,
    parameter CNT_W  = $clog2(`EUF_VN0_DEPTH + 1),
    parameter BF_DIR = 0,                           // the router's output toward BF_TILE
    parameter BF_X   = 0,
    parameter BF_Y   = 0
) (
    input wire clk,
    input wire rst_n,

    // REQUESTS FROM THE INPUT PORTS
    input  wire [            `EUF_NPORT-1:0] req,
    input  wire [            `EUF_NPORT-1:0] req_vn,
    input  wire [            `EUF_NPORT-1:0] req_ovc,
    input  wire [            `EUF_NPORT-1:0] req_need_va,
    input  wire [            `EUF_NPORT-1:0] req_head,
    input  wire [            `EUF_NPORT-1:0] req_tail,
    input  wire [`EUF_NPORT*`EUF_PORT_W-1:0] req_la_port,
    input  wire [`EUF_NPORT*2*`EUF_XY_W-1:0] req_dest,
    input  wire [`EUF_NPORT*`EUF_KIND_W-1:0] req_kind,
    input  wire [`EUF_NPORT*`EUF_RANK_W-1:0] req_rank,
    output wire [            `EUF_NPORT-1:0] grant,
    output wire                              grant_vc,

    // LOOKAHEADS FROM THE INPUT PORTS
    input  wire [            `EUF_NPORT-1:0] la_req,
    input  wire [`EUF_NPORT*`EUF_PORT_W-1:0] la_port,
    input  wire [            `EUF_NPORT-1:0] la_vn,
    input  wire [            `EUF_NPORT-1:0] la_ovc,
    input  wire [            `EUF_NPORT-1:0] la_head,
    input  wire [`EUF_NPORT*`EUF_PORT_W-1:0] la_next_port,
    input  wire [`EUF_NPORT*2*`EUF_XY_W-1:0] la_dest,
    input  wire [`EUF_NPORT*`EUF_KIND_W-1:0] la_kind,
    output wire [            `EUF_NPORT-1:0] bypass_grant,
    output wire                              bypass_grant_vc,

    // SWITCH
    input  wire [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] br_flit,
    input  wire [                        `EUF_NPORT-1:0] br_fork,
    input  wire [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] in_flit,
    output wire                                          st_vn0,
    output wire                                          st_bypass,

    // LINK TO DOWNSTREAM
    output wire [`EUF_LF_CTRL_W+FLIT_W-1:0] out_flit,
    output wire [            `EUF_LA_W-1:0] out_la,
    input  wire [            `EUF_CR_W-1:0] out_credit,

    // STATE NEXT CYCLE
    output wire [      `EUF_CR_W-1:0] avail_next,
    output wire                       free_next,
    output wire [`EUF_CR_W*CNT_W-1:0] credit_count,

    // OBSERVATION
    output wire obs_hop,
    output wire obs_bypass
);

  localparam NPORT = `EUF_NPORT;
  localparam PORT_W = `EUF_PORT_W;
  localparam CR_W = `EUF_CR_W;
  localparam CTRL_W = `EUF_LF_CTRL_W;
  localparam LNK_W = CTRL_W + FLIT_W;
  localparam [CNT_W-1:0] VN0_LAST = `EUF_VN0_DEPTH - 1;
  localparam [CTRL_W-1:0] VALID_MASK = 1 << `EUF_LF_VALID;
  localparam [PORT_W-1:0] PORT_ID = PORT;
  localparam DEST_W = 2 * `EUF_XY_W;
  localparam KIND_W = `EUF_KIND_W;
  localparam XY_W = `EUF_XY_W;
  localparam [XY_W-1:0] BF_DX = BF_X[XY_W-1:0];
  localparam [XY_W-1:0] BF_DY = BF_Y[XY_W-1:0];

  // VA STATE
  // A VN0 head takes a downstream VC only when it is unallocated and all its credits are home.
  // VN1 flits keep their own VC.
  reg [1:0] alloc_reg;
  // Only the VN0 counters need their full flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CR_W-1:0] full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CR_W-1:0] avail;
  wire [CR_W*CNT_W-1:0] count;
  wire [CR_W-1:0] spare;  // two credits or more
  wire [1:0] vn0_free = full[1:0] & ~alloc_reg;
  wire any_free = |vn0_free;
  wire va_vc = vn0_free[1] & ~vn0_free[0];

  // SA-O
  // The round-robin priority moves on only at a tail, so an output sends one cell at a time.
  // Two cells that alternate flits both end together and then both wait out the credit loop of
  // their tails, which leaves the link idle for two cycles in twelve. Flits of cells that hold a
  // downstream VC go before heads, and among heads the one that has waited longest in its input
  // goes first, to the resolution of the age classes.
  localparam RANK_W = `EUF_RANK_W;
  wire grant_tail;
  wire grant_vn;
  wire sao_advance;

  // SA-I works from the state after the buffered grants only, so it may pick a head whose VC a
  // lookahead head took in the same cycle. Buffered heads are therefore held for the one cycle
  // after such a take. The hold is a register to keep the credit counters off this path.
  reg la_took_vc_reg;
  wire [NPORT-1:0] req_ok = req & ~(req_need_va &{NPORT{la_took_vc_reg}});

  euf_rr_arb #(
      .N(NPORT),
      .RANK_W(RANK_W)
  ) u_sao_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(req_ok),
      .rank(req_rank),
      .advance(sao_advance),
      .grant(grant)
  );

  // A VN1 flit moves the priority on only where a head bids beside it. VN1 flits granted while
  // no VC is free would otherwise put the heads of the same inputs first at every free VC.
  assign sao_advance = grant_tail & (~grant_vn | (|(req & req_need_va)));

  // LOOKAHEAD SA-O
  // A lookahead wins only where no buffered flit requests the output. A payload or VN1
  // lookahead needs two credits, so its take never empties a VC that SA-I saw as available.
  wire [NPORT-1:0] la_hit;
  wire [NPORT-1:0] la_pick;
  wire [NPORT-1:0] la_vc_choice;  // downstream VC each lookahead would get
  wire [NPORT*CR_W-1:0] la_take;  // credit each lookahead would take, one-hot
  wire any_req = |req_ok;

  genvar port_g;
  generate
    for (port_g = 0; port_g < NPORT; port_g = port_g + 1) begin : gen_la
      wire need_va = ~la_vn[port_g] & la_head[port_g];
      wire room = need_va ? any_free : spare[{la_vn[port_g], la_ovc[port_g]}];
      assign la_hit[port_g] = la_req[port_g] & (la_port[port_g*PORT_W+:PORT_W] == PORT_ID) & room;
      assign la_vc_choice[port_g] = need_va ? va_vc : la_ovc[port_g];
      assign la_take[port_g*CR_W+:CR_W] = {{(CR_W - 1) {1'b0}}, 1'b1}
          << {la_vn[port_g], la_vc_choice[port_g]};
    end
  endgenerate

  euf_rr_arb #(
      .N(NPORT)
  ) u_la_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(la_hit),
      .rank({NPORT{1'b0}}),
      .advance(~any_req),
      .grant(la_pick)
  );

  assign bypass_grant = la_pick & {NPORT{~any_req}};

  wire any_grant = |grant;
  wire any_bypass = |bypass_grant;
  wire bypass_vn = |(bypass_grant & la_vn);
  wire bypass_head = |(bypass_grant & la_head);
  assign grant_vn = |(grant & req_vn);
  wire grant_ovc = |(grant & req_ovc);
  wire grant_need_va = |(grant & req_need_va);
  wire grant_head = |(grant & req_head);
  assign grant_tail = |(grant & req_tail);
  reg [PORT_W-1:0] grant_la_port;
  reg [DEST_W-1:0] grant_dest;
  reg [KIND_W-1:0] grant_kind;
  reg [PORT_W-1:0] bypass_next_port;
  reg [DEST_W-1:0] bypass_dest;
  reg [KIND_W-1:0] bypass_kind;
  reg [CR_W-1:0] bypass_take;
  integer port_i;

  // The lookahead's VC and credit are chosen per input beside the arbiter, so only an AND-OR
  // follows the grant on the way to the credit counters.
  always @* begin
    grant_la_port = {PORT_W{1'b0}};
    grant_dest = {DEST_W{1'b0}};
    grant_kind = {KIND_W{1'b0}};
    bypass_next_port = {PORT_W{1'b0}};
    bypass_dest = {DEST_W{1'b0}};
    bypass_kind = {KIND_W{1'b0}};
    bypass_take = {CR_W{1'b0}};
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin
      bypass_take = bypass_take | ({CR_W{bypass_grant[port_i]}} & la_take[port_i*CR_W+:CR_W]);
      grant_la_port = grant_la_port
          | ({PORT_W{grant[port_i]}} & req_la_port[port_i*PORT_W+:PORT_W]);
      grant_dest = grant_dest | ({DEST_W{grant[port_i]}} & req_dest[port_i*DEST_W+:DEST_W]);
      grant_kind = grant_kind | ({KIND_W{grant[port_i]}} & req_kind[port_i*KIND_W+:KIND_W]);
      bypass_next_port = bypass_next_port
          | ({PORT_W{bypass_grant[port_i]}} & la_next_port[port_i*PORT_W+:PORT_W]);
      bypass_dest = bypass_dest | ({DEST_W{bypass_grant[port_i]}} & la_dest[port_i*DEST_W+:DEST_W]);
      bypass_kind = bypass_kind | ({KIND_W{bypass_grant[port_i]}} & la_kind[port_i*KIND_W+:KIND_W]);
    end
  end

  // VA
  // take is the buffered grant's, take_bypass the lookahead's.
  wire [CR_W-1:0] take;
  wire [CR_W-1:0] take_bypass;
  wire [CR_W-1:0] take_all = take | take_bypass;
  wire [1:0] alloc_next;
  wire [1:0] full_next;
  wire [1:0] tail_crossed;

  assign grant_vc = grant_need_va ? va_vc : grant_ovc;
  assign bypass_grant_vc = |(bypass_grant & la_vc_choice);
  assign take = {{(CR_W - 1) {1'b0}}, any_grant} << {grant_vn, grant_vc};
  assign take_bypass = bypass_take;

  // CREDITS
  genvar vc_i;
  generate
    for (vc_i = 0; vc_i < CR_W; vc_i = vc_i + 1) begin : gen_credit
      euf_credit_cnt #(
          .DEPTH(vc_i < 2 ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH),
          .CNT_W(CNT_W)
      ) u_cnt (
          .clk  (clk),
          .rst_n(rst_n),
          .ret  (out_credit[vc_i]),
          .take (take_all[vc_i]),
          .count(count[vc_i*CNT_W+:CNT_W]),
          .avail(avail[vc_i]),
          .full (full[vc_i])
      );

      assign avail_next[vc_i] = out_credit[vc_i] | (count[vc_i*CNT_W+:CNT_W] > 1)
          | (avail[vc_i] & ~take[vc_i]);
      assign spare[vc_i] = (count[vc_i*CNT_W+:CNT_W] > 1);
    end

    for (vc_i = 0; vc_i < 2; vc_i = vc_i + 1) begin : gen_vn0_state
      assign full_next[vc_i] = ~take[vc_i] & (full[vc_i]
          | (out_credit[vc_i] & (count[vc_i*CNT_W+:CNT_W] == VN0_LAST)));
      assign alloc_next[vc_i] = take[vc_i] ? ~grant_tail : alloc_reg[vc_i];
    end
  endgenerate

  // The free flag for SA-I leaves out the lookahead's take, which SA-O checks again.
  assign free_next = |(full_next & ~alloc_next);
  assign credit_count = count;

  // ALLOCATION AND LOOKAHEAD
  reg [NPORT-1:0] xbar_reg;
  reg [NPORT-1:0] bypass_reg;  // crossbar select from the input links
  reg bypass_vc_reg;
  reg xbar_vc_reg;
  reg la_valid_reg;
  reg la_vn_reg;
  reg la_vc_reg;
  reg la_head_reg;
  reg [PORT_W-1:0] la_port_reg;
  reg [DEST_W-1:0] la_dest_reg;
  reg [KIND_W-1:0] la_kind_reg;
  wire any_take = any_grant | any_bypass;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= 2'b00;
      xbar_reg <= {NPORT{1'b0}};
      bypass_reg <= {NPORT{1'b0}};
      bypass_vc_reg <= 1'b0;
      xbar_vc_reg <= 1'b0;
      la_took_vc_reg <= 1'b0;
      la_valid_reg <= 1'b0;
      la_vn_reg <= 1'b0;
      la_vc_reg <= 1'b0;
    end else begin
      alloc_reg  <= (alloc_next | take_bypass[1:0]) & ~tail_crossed;
      xbar_reg   <= grant;
      bypass_reg <= bypass_grant;
      if (any_bypass) begin
        bypass_vc_reg <= bypass_grant_vc;
      end
      if (any_grant) begin
        xbar_vc_reg <= grant_vc;
      end
      la_took_vc_reg <= any_bypass & ~bypass_vn & bypass_head;
      la_valid_reg   <= any_take;
      if (any_grant) begin
        la_vn_reg <= grant_vn;
        la_vc_reg <= grant_vc;
      end else if (any_bypass) begin
        la_vn_reg <= bypass_vn;
        la_vc_reg <= bypass_grant_vc;
      end
    end
  end

  // The head, route, destination and kind are read only with la_valid_reg, so they have no reset.
  // The VN and VC keep theirs because the link checkers decode them without the valid bit.
  always @(posedge clk) begin
    if (any_grant) begin
      la_head_reg <= grant_head;
      la_port_reg <= (PORT_ID == `EUF_PORT_L) ? `EUF_PORT_L : grant_la_port;
      la_dest_reg <= grant_dest;
      la_kind_reg <= grant_kind;
    end else if (any_bypass) begin
      la_head_reg <= bypass_head;
      la_port_reg <= (PORT_ID == `EUF_PORT_L) ? `EUF_PORT_L : bypass_next_port;
      la_dest_reg <= bypass_dest;
      la_kind_reg <= bypass_kind;
    end
  end

  assign out_la[`EUF_LA_VALID] = la_valid_reg;
  assign out_la[`EUF_LA_VN] = la_vn_reg;
  assign out_la[`EUF_LA_VC] = la_vc_reg;
  assign out_la[`EUF_LA_HEAD] = la_head_reg;
  assign out_la[`EUF_LA_PORT_LSB+:PORT_W] = la_port_reg;
  assign out_la[`EUF_LA_DX_LSB+:DEST_W] = la_dest_reg;
  assign out_la[`EUF_LA_KIND_LSB+:KIND_W] = la_kind_reg;

  // ST
  // Buffered and bypassing flits never share an output in one cycle. Every flit takes the
  // downstream VC of its grant. The head of a forking cell leaves as kind 0, or as kind 2 with
  // the destination of BF_TILE on the output toward BF_TILE, and a forking cell never bypasses.
  reg [LNK_W-1:0] st_flit;
  reg [CTRL_W-1:0] st_ctrl;
  reg [FLIT_W-1:0] st_data;
  reg [CTRL_W-1:0] out_ctrl_reg;
  reg [FLIT_W-1:0] out_data_reg;
  reg out_bypass_reg;
  wire st_valid = (|xbar_reg) | (|bypass_reg);
  wire st_from_link = |bypass_reg;
  wire st_fork = |(xbar_reg & br_fork);

  always @* begin
    st_flit = {LNK_W{1'b0}};
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin
      st_flit = st_flit | ({LNK_W{xbar_reg[port_i]}} & br_flit[port_i*LNK_W+:LNK_W])
          | ({LNK_W{bypass_reg[port_i]}} & in_flit[port_i*LNK_W+:LNK_W]);
    end
    st_ctrl = st_flit[CTRL_W-1:0];
    st_ctrl[`EUF_LF_VC] = st_from_link ? bypass_vc_reg : xbar_vc_reg;
    st_data = st_flit[CTRL_W+:FLIT_W];
    if (st_fork & st_flit[`EUF_LF_HEAD]) begin
      if (BF_DIR != 0) begin
        st_data[`EUF_HF_KIND_LSB+:KIND_W] = `EUF_KIND_BF;
        st_data[`EUF_HF_DX_LSB+:XY_W] = BF_DX;
        st_data[`EUF_HF_DY_LSB+:XY_W] = BF_DY;
      end else begin
        st_data[`EUF_HF_KIND_LSB+:KIND_W] = `EUF_KIND_NORMAL;
      end
    end
  end

  // A VN0 tail on the bypass releases its VC as it crosses, a cycle after its grant.
  assign tail_crossed = {2{st_from_link & ~st_ctrl[`EUF_LF_VN] & st_ctrl[`EUF_LF_TAIL]}}
      & {bypass_vc_reg, ~bypass_vc_reg};
  assign st_vn0 = st_valid & ~st_ctrl[`EUF_LF_VN];
  assign st_bypass = st_vn0 & st_from_link;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ctrl_reg   <= {CTRL_W{1'b0}};
      out_bypass_reg <= 1'b0;
    end else if (st_valid) begin
      out_ctrl_reg   <= st_ctrl;
      out_bypass_reg <= st_from_link;
    end else begin
      out_ctrl_reg   <= out_ctrl_reg & ~VALID_MASK;
      out_bypass_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (st_valid) begin
      out_data_reg <= st_data;
    end
  end

  assign out_flit = {out_data_reg, out_ctrl_reg};
  assign obs_hop = out_ctrl_reg[`EUF_LF_VALID] & ~out_ctrl_reg[`EUF_LF_VN];
  assign obs_bypass = obs_hop & out_bypass_reg;

endmodule
