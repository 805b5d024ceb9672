// Link contracts and unit environments of the credit proofs, checked on every link in simulation.
`include "euf_defs.vh"

// ONE LINK
module euf_link_contract_chk #(
    parameter int RX = -1,  // receiving router, or -1 for the tile sinks
    parameter int RY = -1,
    parameter bit [3:0] VCS = 4'b1111,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [     `EUF_LA_W-1:0] la,
    input logic [`EUF_LF_CTRL_W-1:0] flit,
    input logic [               3:0] flit_dest,
    input logic [     `EUF_CR_W-1:0] credit
);

  localparam int CR_W = `EUF_CR_W;

  function automatic logic [2:0] route_at(input int cur_x, input int cur_y, input logic [3:0] dest);
    int dest_x = int'(dest[1:0]);
    int dest_y = int'(dest[3:2]);
    if (cur_x < 0) return `EUF_PORT_L;
    if (dest_x > cur_x) return `EUF_PORT_E;
    if (dest_x < cur_x) return `EUF_PORT_WEST;
    if (dest_y > cur_y) return `EUF_PORT_S;
    if (dest_y < cur_y) return `EUF_PORT_N;
    return `EUF_PORT_L;
  endfunction

  wire la_valid = la[`EUF_LA_VALID];
  wire la_head = la[`EUF_LA_HEAD];
  wire [2:0] la_port = la[`EUF_LA_PORT_LSB+:3];
  wire [3:0] la_dest = la[`EUF_LA_DX_LSB+:4];
  wire flit_valid = flit[`EUF_LF_VALID];
  wire flit_head = flit[`EUF_LF_HEAD];
  wire flit_tail = flit[`EUF_LF_TAIL];
  wire [1:0] flit_vcid = {flit[`EUF_LF_VN], flit[`EUF_LF_VC]};
  wire [CR_W-1:0] la_on = {3'd0, la_valid} << {la[`EUF_LA_VN], la[`EUF_LA_VC]};
  wire [CR_W-1:0] flit_on = {3'd0, flit_valid} << flit_vcid;

  // MONITOR
  logic [2:0] owed_reg[CR_W];
  logic [1:0] open_reg;
  logic [3:0] pkt_dest_reg[2];
  logic [`EUF_LA_W-1:0] la_last_reg;
  logic rst_last_reg = 1'b0;
  logic live = 1'b0;  // the units behind the clock gates start unknown until their reset

  always @(posedge clk) begin
    rst_last_reg <= (rst_n === 1'b0);
    if (!rst_n) begin
      live <= live | rst_last_reg;
      for (int k = 0; k < CR_W; k++) owed_reg[k] <= '0;
      open_reg <= '0;
      la_last_reg <= '0;
    end else begin
      for (int k = 0; k < CR_W; k++) begin
        owed_reg[k] <= owed_reg[k] + 3'(flit_on[k]) - 3'(credit[k]);
      end
      for (int k = 0; k < 2; k++) begin
        if (flit_on[k]) open_reg[k] <= !flit_tail;
      end
      la_last_reg <= la;
    end
    for (int k = 0; k < 2; k++) begin
      if (la_on[k] && la_head) pkt_dest_reg[k] <= la_dest;
    end
  end

  // SENDER SIDE
  for (genvar k = 0; k < CR_W; k++) begin : gen_vc
    localparam int DEPTH = (k < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;

    a_link_in_budget :
    assert property (@(posedge clk) disable iff (!live)
        VCS[k] ? (4'(owed_reg[k]) + 4'(flit_on[k]) + 4'(la_on[k]) <= 4'(DEPTH))
        : (!la_on[k] && !flit_on[k]))
    else $error("%m: VC %0d owes %0d with %0d on the link", k, owed_reg[k], la_on[k] + flit_on[k]);

    a_link_credit_for_flit :
    assert property (@(posedge clk) disable iff (!live)
        credit[k] |-> VCS[k] && owed_reg[k] + 3'(flit_on[k]) != '0)
    else $error("%m: credit on VC %0d without a flit behind it", k);

    if (k < 2) begin : gen_vn0
      a_link_head_on_free_vc :
      assert property (@(posedge clk) disable iff (!live)
          la_on[k] && la_head |-> owed_reg[k] == '0 && !flit_on[k])
      else $error("%m: head lookahead on VC %0d before its credits are home", k);

      a_link_framed :
      assert property (@(posedge clk) disable iff (!live)
          flit_on[k] |-> flit_head == !open_reg[k])
      else $error("%m: VC %0d head %0d with the packet open %0d", k, flit_head, open_reg[k]);

      a_link_payload_la_kept :
      assert property (@(posedge clk) disable iff (!live)
          la_on[k] && !la_head |-> la_dest == pkt_dest_reg[k])
      else $error("%m: payload lookahead on VC %0d to %h, packet to %h", k, la_dest, pkt_dest_reg[k]);
    end else begin : gen_vn1
      a_link_framed :
      assert property (@(posedge clk) disable iff (!live)
          flit_on[k] |-> flit_head && flit_tail)
      else $error("%m: VN1 flit on VC %0d is not a whole packet", k - 2);
    end
  end

  a_link_flit_after_la :
  assert property (@(posedge clk) disable iff (!live)
      flit_valid == la_last_reg[`EUF_LA_VALID] && (!flit_valid
      || (flit_vcid == {la_last_reg[`EUF_LA_VN], la_last_reg[`EUF_LA_VC]}
      && flit_head == la_last_reg[`EUF_LA_HEAD])))
  else $error("%m: flit does not follow its lookahead");

  a_link_head_dest_of_la :
  assert property (@(posedge clk) disable iff (!live)
      flit_valid && flit_head |-> flit_dest == la_last_reg[`EUF_LA_DX_LSB+:4])
  else $error("%m: head to %h after a lookahead to %h", flit_dest, la_last_reg[`EUF_LA_DX_LSB+:4]);

  a_link_la_on_route :
  assert property (@(posedge clk) disable iff (!live)
      la_valid |-> la_port == route_at(RX, RY, la_dest) && int'(la_dest[1:0]) < MESH_X
      && int'(la_dest[3:2]) < MESH_Y)
  else $error("%m: lookahead port %0d for destination %h", la_port, la_dest);

  a_link_send_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!live)
      rst_last_reg |-> !la_valid && !flit_valid)
  else $error("%m: link busy in the cycle after reset");

  a_link_recv_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!live)
      rst_last_reg |-> credit == '0)
  else $error("%m: credit in the cycle after reset");

endmodule

// MESH LINKS
module euf_mesh_contract_chk #(
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int FLIT_W = 256
) (
    input logic                                                  clk,
    input logic [MESH_X*MESH_Y*(`EUF_LF_CTRL_W+`EUF_V1_W)-1:0] tile_v1_rsp_flit,
    input logic [                             MESH_X*MESH_Y-1:0] tile_v1_rsp_credit
);

  localparam int P = MESH_X * MESH_Y;
  localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CR_W = `EUF_CR_W;

  for (genvar t = 0; t < P; t++) begin : gen_sender
    localparam int TX = t % MESH_X;
    localparam int TY = t / MESH_X;

    for (genvar d = 0; d < 4; d++) begin : gen_dir
      localparam int BX = (d == 1) ? TX + 1 : ((d == 3) ? TX - 1 : TX);
      localparam int BY = (d == 2) ? TY + 1 : ((d == 0) ? TY - 1 : TY);
      localparam int B = BY * MESH_X + BX;
      localparam int OPP = (d + 2) % 4;
      if (BX >= 0 && BX < MESH_X && BY >= 0 && BY < MESH_Y) begin : gen_link
        euf_link_contract_chk #(
            .RX(BX),
            .RY(BY),
            .MESH_X(MESH_X),
            .MESH_Y(MESH_Y)
        ) u_contract (
            .clk(clk),
            .rst_n(gen_tile[t].u_tile.rst_n),
            .la(gen_tile[t].u_tile.u_rtr.out_la[d*LA_W+:LA_W]),
            .flit(gen_tile[t].u_tile.u_rtr.out_flit[d*LNK_W+:`EUF_LF_CTRL_W]),
            .flit_dest(gen_tile[t].u_tile.u_rtr.out_flit[d*LNK_W+`EUF_LF_CTRL_W+:4]),
            .credit(gen_tile[B].u_tile.u_rtr.in_credit[OPP*CR_W+:CR_W])
        );
      end
    end
  end

  // RESPONSE SINKS
  // Twins of the credits_rsp job. Every tile hands a VN1 response on its local output to its
  // response port alone, and tiles 1 and up return its credit in the arrival cycle.
  localparam int RSP_W = `EUF_LF_CTRL_W + `EUF_V1_W;
  localparam int PORT_L = 4;
  localparam int VN1_VC1 = 3;

  for (genvar t = 0; t < P; t++) begin : gen_rsp
    wire [LNK_W-1:0] local_flit = gen_tile[t].u_tile.rtr_out_flit[PORT_L*LNK_W+:LNK_W];
    wire [RSP_W-1:0] rsp_flit = tile_v1_rsp_flit[t*RSP_W+:RSP_W];
    wire rsp_credit = tile_v1_rsp_credit[t];
    wire rsp_on = local_flit[`EUF_LF_VALID] && local_flit[`EUF_LF_VN] && local_flit[`EUF_LF_VC];
    wire ej_on = local_flit[`EUF_LF_VALID] && !local_flit[`EUF_LF_VN];
    wire tgt_on = local_flit[`EUF_LF_VALID] && local_flit[`EUF_LF_VN] && !local_flit[`EUF_LF_VC];
    wire tile_rst_n = gen_tile[t].u_tile.rst_n;
    // Payload fields have no reset, so the packet bits are compared with their unknown values.
    logic rst_last_reg = 1'b0;
    logic live = 1'b0;  // the tile's units start unknown until its reset
    logic [2:0] owed_reg;

    always @(posedge clk) begin
      rst_last_reg <= (tile_rst_n === 1'b0);
      if (!tile_rst_n) begin
        live <= live | rst_last_reg;
        owed_reg <= '0;
      end else begin
        owed_reg <= owed_reg + 3'(rsp_flit[`EUF_LF_VALID]) - 3'(rsp_credit);
      end
    end

    a_rsp_split :
    assert property (@(posedge clk) disable iff (!live)
        rsp_flit[`EUF_LF_VALID] == rsp_on && rsp_flit[RSP_W-1:1] === local_flit[RSP_W-1:1]
        && gen_tile[t].u_tile.ej_flit[`EUF_LF_VALID] == ej_on
        && gen_tile[t].u_tile.tgt_flit[`EUF_LF_VALID] == tgt_on)
    else $error("%m: local output flit not handed to its own sink alone");

    a_rsp_credit_routed :
    assert property (@(posedge clk) disable iff (!live)
        gen_tile[t].u_tile.rtr_out_credit[PORT_L*CR_W+VN1_VC1] == rsp_credit)
    else $error("%m: VN1 response credit not returned to the local output");

    if (t != 0) begin : gen_sink
      a_rsp_credit_per_flit :
      assert property (@(posedge clk) disable iff (!live || !tile_rst_n)
          rsp_credit == rsp_flit[`EUF_LF_VALID])
      else $error("%m: response credit %b with response valid %b", rsp_credit, rsp_flit[`EUF_LF_VALID]);

      a_rsp_no_debt :
      assert property (@(posedge clk) disable iff (!live || !tile_rst_n) owed_reg == '0)
      else $error("%m: response port owes %0d credits", owed_reg);
    end
  end

  // CONTROL BLOCK RESET
  // The proof of the control block as the VN1 response receiver of tile 0 gives both one reset.
  a_csr_reset_shared :
  assert property (@(posedge clk) u_csr.rst_n === gen_tile[0].u_tile.rst_n)
  else $error("%m: control block reset %b, tile 0 reset %b", u_csr.rst_n, gen_tile[0].u_tile.rst_n);

endmodule

// LOCAL LINKS AND UNIT ENVIRONMENTS
// The unit proofs see every clock edge, take a shared reset, and assume the staging read
// protocol and VN1 destinations inside the array at the injector. These check that the tile
// gives them that.
module euf_tile_contract_chk #(
    parameter int P = 16,
    parameter int MESH_X = 4,
    parameter int TILE = 0,
    parameter int FLIT_W = 256
) (
    input logic clk,
    input logic rst_n
);

  localparam int MESH_Y = P / MESH_X;
  localparam int LNK_W = `EUF_LF_CTRL_W + FLIT_W;
  localparam int LA_W = `EUF_LA_W;
  localparam int CR_W = `EUF_CR_W;
  localparam int PORT_L = 4;

  // Injector into the local router input
  euf_link_contract_chk #(
      .RX(TILE % MESH_X),
      .RY(TILE / MESH_X),
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_inject (
      .clk(clk),
      .rst_n(rst_n),
      .la(u_inj.loc_la),
      .flit(u_inj.loc_flit[`EUF_LF_CTRL_W-1:0]),
      .flit_dest(u_inj.loc_flit[`EUF_LF_CTRL_W+:4]),
      .credit(u_inj.loc_credit)
  );

  // Local router output into the tile sinks
  euf_link_contract_chk #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_eject (
      .clk(clk),
      .rst_n(rst_n),
      .la(u_rtr.out_la[PORT_L*LA_W+:LA_W]),
      .flit(u_rtr.out_flit[PORT_L*LNK_W+:`EUF_LF_CTRL_W]),
      .flit_dest(u_rtr.out_flit[PORT_L*LNK_W+`EUF_LF_CTRL_W+:4]),
      .credit(u_rtr.out_credit[PORT_L*CR_W+:CR_W])
  );

  // CLOCKING
  // An edge that the injector or ejector misses must not carry link traffic, a staging
  // response, a VN1 offer or reset.
  wire inj_en = u_pwr.obs_en_inj;
  wire ejc_en = u_pwr.obs_en_ejc;
  wire ej_flit_valid = u_ejc.ej_flit[`EUF_LF_VALID];

  a_inj_clocked :
  assert property (@(posedge clk) !rst_n || u_inj.loc_credit != '0
      || u_inj.loc_la[`EUF_LA_VALID] || u_inj.loc_flit[`EUF_LF_VALID] || u_inj.stg_rsp_valid
      || u_inj.v1_req_valid || u_inj.v1_rsp_valid |-> inj_en)
  else $error("%m: injector gated at an edge with link traffic or reset");

  a_ejc_clocked :
  assert property (@(posedge clk) !rst_n || ej_flit_valid || u_ejc.ej_credit != '0 |-> ejc_en)
  else $error("%m: ejector gated at an edge with link traffic or reset");

  // STAGING READS
  // Each read is answered once, in order: a hit as a first word and a last word in the next
  // cycle, a miss as one beat marked last.
  logic [2:0] reads_open_reg;
  logic second_word_reg;
  logic rst_last_reg = 1'b0;
  logic live = 1'b0;
  wire rsp_valid = u_inj.stg_rsp_valid;
  wire rsp_hit = u_inj.stg_rsp_hit;
  wire rsp_last = u_inj.stg_rsp_last;

  always @(posedge clk) begin
    rst_last_reg <= (rst_n === 1'b0);
    if (!rst_n) begin
      live <= live | rst_last_reg;
      reads_open_reg <= '0;
      second_word_reg <= 1'b0;
    end else begin
      reads_open_reg <= reads_open_reg + 3'(u_inj.stg_rd_req) - 3'(rsp_valid && rsp_last);
      if (rsp_valid) second_word_reg <= rsp_hit && !rsp_last;
    end
  end

  a_staging_answers_read :
  assert property (@(posedge clk) disable iff (!live)
      rsp_valid |-> reads_open_reg != '0
      && (second_word_reg ? (rsp_hit && rsp_last) : (rsp_hit != rsp_last)))
  else $error("%m: staging response hit %0d last %0d with %0d reads open", rsp_hit, rsp_last,
               reads_open_reg);

  a_staging_second_word :
  assert property (@(posedge clk) disable iff (!live) second_word_reg |-> rsp_valid)
  else $error("%m: last word of a hit does not follow its first word");

  // VN1 DESTINATIONS
  a_v1_req_in_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_inj.v1_req_valid |-> int'(u_inj.v1_req_data[`EUF_HF_DX_LSB+:2]) < MESH_X
      && int'(u_inj.v1_req_data[`EUF_HF_DY_LSB+:2]) < MESH_Y)
  else $error("%m: VN1 request to a tile outside the array");

  a_v1_rsp_in_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_inj.v1_rsp_valid |-> int'(u_inj.v1_rsp_data[`EUF_HF_DX_LSB+:2]) < MESH_X
      && int'(u_inj.v1_rsp_data[`EUF_HF_DY_LSB+:2]) < MESH_Y)
  else $error("%m: VN1 response to a tile outside the array");

endmodule

bind euf_tile euf_tile_contract_chk #(
    .P(P),
    .MESH_X(MESH_X),
    .TILE(TILE),
    .FLIT_W(FLIT_W)
) u_tile_contract_chk (
    .clk(clk),
    .rst_n(rst_n)
);

bind euf_top euf_mesh_contract_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .FLIT_W(FLIT_W)
) u_mesh_contract_chk (
    .clk(clk),
    .tile_v1_rsp_flit(tile_v1_rsp_flit),
    .tile_v1_rsp_credit(tile_v1_rsp_credit)
);
