// Link contract between a credit sender and its receiver, as immediate checks for the unit proofs.
`include "euf_defs.vh"
module euf_fml_link_contract #(
    parameter bit SEND_ASSERT = 1'b1,  // sender side asserted, else assumed
    parameter bit RECV_ASSERT = 1'b0,  // receiver side asserted, else assumed
    parameter int RX = -1,  // receiving router, or -1 for the tile sinks
    parameter int RY = -1,
    parameter bit [3:0] VCS = 4'b1111,  // VCs that the link carries
    parameter int MESH_X = 2,
    parameter int MESH_Y = 2,
    parameter bit AT_BF = 1'b0  // the receiver is the router of BF_TILE
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      live,
    input logic [     `EUF_LA_W-1:0] la,
    input logic [`EUF_LF_CTRL_W-1:0] flit,
    input logic [               3:0] flit_dest,
    input logic [     `EUF_CR_W-1:0] credit,
    output logic [`EUF_CR_W*3-1:0]   owed,
    output logic [               1:0] open,
    output logic [               7:0] pkt_dest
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

  // LINK FIELDS
  wire la_valid = la[`EUF_LA_VALID];
  wire la_vn = la[`EUF_LA_VN];
  wire la_vc = la[`EUF_LA_VC];
  wire la_head = la[`EUF_LA_HEAD];
  wire [2:0] la_port = la[`EUF_LA_PORT_LSB+:3];
  wire [3:0] la_dest = la[`EUF_LA_DX_LSB+:4];
  wire flit_valid = flit[`EUF_LF_VALID];
  wire flit_head = flit[`EUF_LF_HEAD];
  wire flit_tail = flit[`EUF_LF_TAIL];
  wire [1:0] la_vcid = {la_vn, la_vc};
  wire [1:0] flit_vcid = {flit[`EUF_LF_VN], flit[`EUF_LF_VC]};
  wire [CR_W-1:0] la_on = {3'd0, la_valid} << la_vcid;
  wire [CR_W-1:0] flit_on = {3'd0, flit_valid} << flit_vcid;

  // MONITOR
  // Owed counts the flits received less the credits returned. A packet is open on a VN0 VC
  // from its head flit to its tail flit, and keeps the destination of its head. The route
  // follows from the destination.
  logic [2:0] owed_reg[CR_W];
  logic [1:0] open_reg;
  logic [3:0] pkt_dest_reg[2];
  logic [`EUF_LA_W-1:0] la_last_reg;
  logic rst_last_reg;

  always @(posedge clk) begin
    rst_last_reg <= !rst_n;
    if (!rst_n) begin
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
      if (la_on[k] && la_head) begin
        pkt_dest_reg[k] <= la_dest;
      end
    end
  end

  for (genvar k = 0; k < CR_W; k++) begin : gen_owed
    assign owed[k*3+:3] = owed_reg[k];
  end

  assign open = open_reg;
  assign pkt_dest = {pkt_dest_reg[1], pkt_dest_reg[0]};

  // SENDER SIDE
  logic [CR_W-1:0] in_budget;
  logic [1:0] head_on_free;
  logic [CR_W-1:0] framed;
  logic [1:0] payload_la_kept;

  for (genvar k = 0; k < CR_W; k++) begin : gen_vc
    localparam int DEPTH = (k < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
    assign in_budget[k] = !VCS[k] ? (la_on[k] == 1'b0 && flit_on[k] == 1'b0)
        : (4'(owed_reg[k]) + 4'(flit_on[k]) + 4'(la_on[k]) <= 4'(DEPTH));
    if (k < 2) begin : gen_vn0
      assign head_on_free[k] = !(la_on[k] && la_head) || (owed_reg[k] == '0 && !flit_on[k]);
      assign framed[k] = !flit_on[k] || (flit_head == !open_reg[k]);
      assign payload_la_kept[k] = !(la_on[k] && !la_head)
          || la_dest == pkt_dest_reg[k];
    end else begin : gen_vn1
      assign framed[k] = !flit_on[k] || (flit_head && flit_tail);
    end
  end

  wire flit_after_la = flit_valid == la_last_reg[`EUF_LA_VALID] && (!flit_valid
      || (flit_vcid == {la_last_reg[`EUF_LA_VN], la_last_reg[`EUF_LA_VC]}
      && flit_head == la_last_reg[`EUF_LA_HEAD]));
  wire head_dest_of_la = !(flit_valid && flit_head) || flit_dest == la_last_reg[`EUF_LA_DX_LSB+:4];
  // At BF_TILE a beamformer-only packet (kind 2) leaves on the beamformer output.
  function automatic logic [2:0] route_kind(input logic [3:0] dest, input logic [1:0] kind);
    if (AT_BF && kind == `EUF_KIND_BF && route_at(RX, RY, dest) == `EUF_PORT_L) begin
      return `EUF_PORT_BF;
    end
    return route_at(RX, RY, dest);
  endfunction

  wire la_on_route = !la_valid || (la_port == route_kind(la_dest, la[`EUF_LA_KIND_LSB+:2])
      && int'(la_dest[1:0]) < MESH_X && int'(la_dest[3:2]) < MESH_Y);
  wire send_quiet_after_reset = !rst_last_reg || (!la_valid && !flit_valid);

  // RECEIVER SIDE
  // A credit needs a flit behind it, received earlier or arriving now, since a tile sink may
  // return the credit in the arrival cycle.
  logic [CR_W-1:0] credit_for_flit;

  for (genvar k = 0; k < CR_W; k++) begin : gen_credit
    assign credit_for_flit[k] = !credit[k] || (VCS[k] && owed_reg[k] + 3'(flit_on[k]) != '0);
  end

  wire recv_quiet_after_reset = !rst_last_reg || credit == '0;

  // MONITOR STATE
  // Helpers for the induction, asserted on either side: the monitor registers hold what the
  // sender side said of the cycles before.
  logic [CR_W-1:0] owed_bound;
  logic [1:0] head_after_free;

  for (genvar k = 0; k < CR_W; k++) begin : gen_monitor
    localparam int DEPTH = (k < 2) ? `EUF_VN0_DEPTH : `EUF_VN1_DEPTH;
    assign owed_bound[k] = VCS[k] ? (4'(owed_reg[k]) + 4'(flit_on[k]) <= 4'(DEPTH))
        : (owed_reg[k] == '0);
    if (k < 2) begin : gen_vn0
      assign head_after_free[k] = !(flit_on[k] && flit_head) || owed_reg[k] == '0;
    end
  end

  wire [3:0] la_last_dest = la_last_reg[`EUF_LA_DX_LSB+:4];
  wire la_last_on_route = !la_last_reg[`EUF_LA_VALID]
      || (la_last_reg[`EUF_LA_PORT_LSB+:3]
      == route_kind(la_last_dest, la_last_reg[`EUF_LA_KIND_LSB+:2])
      && int'(la_last_dest[1:0]) < MESH_X && int'(la_last_dest[3:2]) < MESH_Y);

  wire la_last_vn0 = la_last_reg[`EUF_LA_VALID] && !la_last_reg[`EUF_LA_VN];
  wire la_last_kept = !la_last_vn0 || pkt_dest_reg[la_last_reg[`EUF_LA_VC]] == la_last_dest;

  always @(posedge clk) begin
    if (live) begin
      monitor_la_last_kept : assert (la_last_kept);
      monitor_owed_bound : assert (&owed_bound);
      monitor_head_after_free : assert (&head_after_free);
      monitor_la_last_on_route : assert (la_last_on_route);
    end
  end

  // CHECKS
  if (SEND_ASSERT) begin : gen_send_assert
    always @(posedge clk) begin
      if (live) begin
        link_in_budget : assert (&in_budget);
        link_head_on_free_vc : assert (&head_on_free);
        link_framed : assert (&framed);
        link_payload_la_kept : assert (&payload_la_kept);
        link_flit_after_la : assert (flit_after_la);
        link_head_dest_of_la : assert (head_dest_of_la);
        link_la_on_route : assert (la_on_route);
        link_send_quiet_after_reset : assert (send_quiet_after_reset);
      end
    end
  end else begin : gen_send_assume
    always @(posedge clk) begin
      if (live) begin
        assume (&in_budget);
        assume (&head_on_free);
        assume (&framed);
        assume (&payload_la_kept);
        assume (flit_after_la);
        assume (head_dest_of_la);
        assume (la_on_route);
        assume (send_quiet_after_reset);
      end
    end
  end

  if (RECV_ASSERT) begin : gen_recv_assert
    always @(posedge clk) begin
      if (live) begin
        link_credit_for_flit : assert (&credit_for_flit);
        link_recv_quiet_after_reset : assert (recv_quiet_after_reset);
      end
    end
  end else begin : gen_recv_assume
    always @(posedge clk) begin
      if (live) begin
        assume (&credit_for_flit);
        assume (recv_quiet_after_reset);
      end
    end
  end

endmodule
