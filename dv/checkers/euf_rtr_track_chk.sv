// Bound checker of flits through one router: each leaves once on its XY port, or twice if its cell forks.
`include "euf_defs.vh"

module euf_rtr_track_chk #(
    parameter int FLIT_W = 256,
    parameter int X = 0,
    parameter int Y = 0,
    parameter int HAS_BF = 0,
    parameter int BF_X = 0,
    parameter int BF_Y = 0
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] in_flit,
    input logic [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] out_flit,
    input logic [             `EUF_LF_CTRL_W+FLIT_W-1:0] out_bf_flit
`ifdef EUF_FORMAL
    ,
    input logic [                  $clog2(FLIT_W)-1:0]  fml_bit
`endif
);

  localparam int NPORT = `EUF_NPORT;
  localparam int CTRL_W = `EUF_LF_CTRL_W;
  localparam int LNK_W = CTRL_W + FLIT_W;

`ifndef EUF_FORMAL
  logic chk_live_reg;
  always @(posedge clk) chk_live_reg <= (rst_n === 1'b1);
  wire chk_off = (rst_n !== 1'b1) || (chk_live_reg !== 1'b1);
`endif

  function automatic logic [2:0] route_at(input logic [3:0] dest);
    if (int'(dest[1:0]) > X) return `EUF_PORT_E;
    if (int'(dest[1:0]) < X) return `EUF_PORT_WEST;
    if (int'(dest[3:2]) > Y) return `EUF_PORT_S;
    if (int'(dest[3:2]) < Y) return `EUF_PORT_N;
    return `EUF_PORT_L;
  endfunction

  // OPEN PACKETS
  // A VN0 payload flit goes where its head went, so each input VN0 VC keeps its head's
  // destination.
  logic [3:0] open_dest_reg[NPORT][2];
  logic [1:0] open_kind_reg[NPORT][2];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        open_dest_reg[p][0] <= '0;
        open_dest_reg[p][1] <= '0;
        open_kind_reg[p][0] <= '0;
        open_kind_reg[p][1] <= '0;
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        if (in_flit[p*LNK_W+`EUF_LF_VALID] && !in_flit[p*LNK_W+`EUF_LF_VN]
            && in_flit[p*LNK_W+`EUF_LF_HEAD]) begin
          open_dest_reg[p][in_flit[p*LNK_W+`EUF_LF_VC]] <= in_flit[p*LNK_W+CTRL_W+:4];
          open_kind_reg[p][in_flit[p*LNK_W+`EUF_LF_VC]] <=
              in_flit[p*LNK_W+CTRL_W+`EUF_HF_KIND_LSB+:`EUF_KIND_W];
        end
      end
    end
  end

`ifdef EUF_FORMAL
  localparam int BIT_W = $clog2(FLIT_W);
  localparam int V1_W = `EUF_V1_W;

  // The proof marks the tracked flit with this data bit, which no router decision reads. It is
  // kept by both networks (a VN1 flit keeps its V1_W low bits only).
  localparam int MARK_BIT = V1_W - 1;

  // TRACKED FLIT
  // The proof tracks the one flit that carries the mark, and checks one free data bit of it.
  logic [NPORT-1:0] in_trk;
  logic [NPORT-1:0] out_trk;
  logic armed_reg;
  logic left_reg;  // the tracked flit has left
  logic [2:0] trk_port_reg;  // output port of its route
  logic trk_vn_reg;
  logic trk_head_reg;
  logic trk_tail_reg;
  logic [FLIT_W-1:0] trk_data_reg;
  logic [BIT_W-1:0] trk_bit;

  assign trk_bit = fml_bit;
  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      in_trk[p]  = in_flit[p*LNK_W+`EUF_LF_VALID] && in_flit[p*LNK_W+CTRL_W+MARK_BIT];
      out_trk[p] = out_flit[p*LNK_W+`EUF_LF_VALID] && out_flit[p*LNK_W+CTRL_W+MARK_BIT];
    end
  end

  logic [2:0] in_port;
  logic [LNK_W-1:0] in_sel;
  always_comb begin
    in_port = '0;
    in_sel  = '0;
    for (int p = NPORT - 1; p >= 0; p--) begin
      if (in_trk[p]) begin
        in_port = 3'(p);
        in_sel  = in_flit[p*LNK_W+:LNK_W];
      end
    end
  end

  wire in_vn = in_sel[`EUF_LF_VN];
  wire [3:0] in_dest = (in_vn || in_sel[`EUF_LF_HEAD]) ? in_sel[CTRL_W+:4]
      : open_dest_reg[in_port][in_sel[`EUF_LF_VC]];
  wire arm = (in_trk != '0) && !armed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
      left_reg <= 1'b0;
      trk_port_reg <= '0;
      trk_vn_reg <= 1'b0;
      trk_head_reg <= 1'b0;
      trk_tail_reg <= 1'b0;
      trk_data_reg <= '0;
    end else begin
      if (arm) begin
        armed_reg <= 1'b1;
        trk_port_reg <= route_at(in_dest);
        trk_vn_reg <= in_vn;
        trk_head_reg <= in_vn || in_sel[`EUF_LF_HEAD];
        trk_tail_reg <= in_vn || in_sel[`EUF_LF_TAIL];
        trk_data_reg <= in_sel[CTRL_W+:FLIT_W];
      end
      // The proof keeps the flit after it left, so that a second departure is seen.
      if (out_trk != '0) begin
        left_reg <= 1'b1;
      end
    end
  end

  // DEPARTURE
  // A flit with the tracked identity leaves only if the tracked flit is in the router, on one
  // output, the port of its route, with its network, head and tail flags and data.
  wire bit_kept = !trk_vn_reg || (int'(trk_bit) < V1_W);
  logic exit_bad;
  always_comb begin
    exit_bad = ((out_trk & (out_trk - 1'b1)) != '0);
    for (int p = 0; p < NPORT; p++) begin
      if (out_trk[p]) begin
        exit_bad |= !armed_reg || left_reg || (trk_port_reg != 3'(p))
            || (out_flit[p*LNK_W+`EUF_LF_VN] != trk_vn_reg)
            || (out_flit[p*LNK_W+`EUF_LF_HEAD] != trk_head_reg)
            || (out_flit[p*LNK_W+`EUF_LF_TAIL] != trk_tail_reg)
            || (bit_kept && (out_flit[p*LNK_W+CTRL_W+trk_bit] != trk_data_reg[trk_bit]));
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      a_rtr_exit_once : assert (!exit_bad);
      c_rtr_exit : cover (out_trk != '0);
    end
  end
`else
  // VN0 FLITS HELD BY CONTENT
  // Simulation cannot mark a flit, and many flits legitimately carry the same content (tone,
  // zero or masked data). So every VN0 flit in the router is counted by the output port of its
  // route and its content (head and tail flags and data). An arrival adds one, and a departure
  // must take one on its own port, against flits that arrived in earlier cycles. A copy, a flit
  // on the wrong port or one with changed content finds none. A lost flit is not flagged here.
  // A flit of a forking cell adds one on each branch, with the head as that branch sends it:
  // kind 0 on its own route, and kind 2 toward BF_TILE with the coordinates of BF_TILE.
  localparam int KEY_W = 3 + 2 + FLIT_W;
  localparam int NOUT = `EUF_NPORT_BF;
  localparam int KIND_W = `EUF_KIND_W;

  int unsigned held[bit [KEY_W-1:0]];
  logic exit_bad_reg;
  logic open_fork_reg[NPORT][2];

  function automatic logic [2:0] route_kind(input logic [3:0] dest, input logic [1:0] kind);
    if (route_at(dest) == `EUF_PORT_L && kind == `EUF_KIND_BF) return `EUF_PORT_BF;
    return route_at(dest);
  endfunction

  function automatic logic [2:0] bf_out();
    if (HAS_BF != 0) return `EUF_PORT_BF;
    return route_at({2'(BF_Y), 2'(BF_X)});
  endfunction

  function automatic bit [KEY_W-1:0] key_of(input logic [2:0] port, input logic [LNK_W-1:0] link);
    return {port, link[`EUF_LF_HEAD], link[`EUF_LF_TAIL], link[CTRL_W+:FLIT_W]};
  endfunction

  function automatic void add(input bit [KEY_W-1:0] key);
    held[key] = held.exists(key) ? held[key] + 1 : 1;
  endfunction

  always @(posedge clk) begin
    logic bad;
    logic [LNK_W-1:0] link;
    logic [LNK_W-1:0] copy;
    logic [3:0] dest;
    logic [1:0] kind;
    logic [2:0] port;
    logic forked;
    bit [KEY_W-1:0] key;

    bad = 1'b0;
    if (rst_n !== 1'b1) begin
      held.delete();
      for (int p = 0; p < NPORT; p++) begin
        open_fork_reg[p][0] = 1'b0;
        open_fork_reg[p][1] = 1'b0;
      end
    end else begin
      // departures
      // The valid and network bits are read in place, so an idle port copies no flit.
      for (int p = 0; p < NOUT; p++) begin
        link = (p < NPORT) ? out_flit[p*LNK_W+:LNK_W] : out_bf_flit;
        if (link[`EUF_LF_VALID] && !link[`EUF_LF_VN]) begin
          key = key_of(3'(p), link);
          if (!held.exists(key)) begin
            bad = 1'b1;
          end else if (held[key] == 1) begin
            held.delete(key);
          end else begin
            held[key] = held[key] - 1;
          end
        end
      end

      // arrivals
      for (int p = 0; p < NPORT; p++) begin
        if (in_flit[p*LNK_W+`EUF_LF_VALID] && !in_flit[p*LNK_W+`EUF_LF_VN]) begin
          link = in_flit[p*LNK_W+:LNK_W];
          if (link[`EUF_LF_HEAD]) begin
            dest = link[CTRL_W+:4];
            kind = link[CTRL_W+`EUF_HF_KIND_LSB+:KIND_W];
            port = route_kind(dest, kind);
            forked = (kind == `EUF_KIND_COPY) && (port != bf_out());
            open_fork_reg[p][link[`EUF_LF_VC]] = forked;
          end else begin
            dest = open_dest_reg[p][link[`EUF_LF_VC]];
            port = route_kind(dest, open_kind_reg[p][link[`EUF_LF_VC]]);
            forked = open_fork_reg[p][link[`EUF_LF_VC]];
          end
          copy = link;
          if (forked && link[`EUF_LF_HEAD]) begin
            copy[CTRL_W+`EUF_HF_KIND_LSB+:KIND_W] = `EUF_KIND_NORMAL;
          end
          add(key_of(port, copy));
          if (forked) begin
            copy = link;
            if (link[`EUF_LF_HEAD]) begin
              copy[CTRL_W+`EUF_HF_KIND_LSB+:KIND_W] = `EUF_KIND_BF;
              copy[CTRL_W+:4] = {2'(BF_Y), 2'(BF_X)};
            end
            add(key_of(bf_out(), copy));
          end
        end
      end
    end
    exit_bad_reg <= bad;
  end

  // The flag is registered, so a bad departure is reported one cycle after it.
  a_rtr_exit_once :
  assert property (@(posedge clk) disable iff (chk_off) !exit_bad_reg);
`endif

endmodule

`ifndef EUF_FORMAL
bind euf_rtr euf_rtr_track_chk #(
    .FLIT_W(FLIT_W),
    .X(X),
    .Y(Y),
    .HAS_BF(HAS_BF),
    .BF_X(BF_X),
    .BF_Y(BF_Y)
) u_rtr_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_flit(in_flit),
    .out_flit(out_flit),
    .out_bf_flit(out_bf_flit)
);
`endif
