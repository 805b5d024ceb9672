// Router output port: output switch arbitration, VC allocation, credits and switch traversal.
`include "euf_defs.vh"
module euf_rtr_output #(
    parameter FLIT_W = 256,
    parameter PORT   = 0,
    parameter CNT_W  = $clog2(`EUF_VN0_DEPTH + 1)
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
    output wire [            `EUF_NPORT-1:0] grant,
    output wire                              grant_vc,

    // SWITCH
    input  wire [`EUF_NPORT*(`EUF_LF_CTRL_W+FLIT_W)-1:0] br_flit,
    output wire                                          st_valid,

    // LINK TO DOWNSTREAM
    output wire [`EUF_LF_CTRL_W+FLIT_W-1:0] out_flit,
    output wire [            `EUF_LA_W-1:0] out_la,
    input  wire [            `EUF_CR_W-1:0] out_credit,

    // STATE NEXT CYCLE
    output wire [      `EUF_CR_W-1:0] avail_next,
    output wire                       free_next,
    output wire [`EUF_CR_W*CNT_W-1:0] credit_count
);

  localparam NPORT = `EUF_NPORT;
  localparam PORT_W = `EUF_PORT_W;
  localparam CR_W = `EUF_CR_W;
  localparam CTRL_W = `EUF_LF_CTRL_W;
  localparam LNK_W = CTRL_W + FLIT_W;
  localparam [CNT_W-1:0] VN0_LAST = `EUF_VN0_DEPTH - 1;
  localparam [CTRL_W-1:0] VALID_MASK = 1 << `EUF_LF_VALID;
  localparam [PORT_W-1:0] PORT_ID = PORT;

  // SA-O
  euf_rr_arb #(
      .N(NPORT)
  ) u_sao_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .advance(1'b1),
      .grant(grant)
  );

  wire any_grant = |grant;
  wire grant_vn = |(grant & req_vn);
  wire grant_ovc = |(grant & req_ovc);
  wire grant_need_va = |(grant & req_need_va);
  wire grant_head = |(grant & req_head);
  wire grant_tail = |(grant & req_tail);
  reg [PORT_W-1:0] grant_la_port;
  integer port_i;

  always @* begin
    grant_la_port = {PORT_W{1'b0}};
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin
      grant_la_port = grant_la_port
          | ({PORT_W{grant[port_i]}} & req_la_port[port_i*PORT_W+:PORT_W]);
    end
  end

  // VA
  // A VN0 head takes a downstream VC only when it is unallocated and all its credits are home.
  // VN1 flits keep their own VC.
  reg [1:0] alloc_reg;
  // Only the VN0 counters need their full flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CR_W-1:0] full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CR_W-1:0] avail;
  wire [CR_W*CNT_W-1:0] count;
  wire [1:0] vn0_free = full[1:0] & ~alloc_reg;
  wire va_vc = vn0_free[1] & ~vn0_free[0];
  wire [CR_W-1:0] take;
  wire [1:0] alloc_next;
  wire [1:0] full_next;

  assign grant_vc = grant_need_va ? va_vc : grant_ovc;
  assign take = {{(CR_W - 1) {1'b0}}, any_grant} << {grant_vn, grant_vc};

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
          .take (take[vc_i]),
          .count(count[vc_i*CNT_W+:CNT_W]),
          .avail(avail[vc_i]),
          .full (full[vc_i])
      );

      assign avail_next[vc_i] = out_credit[vc_i] | (count[vc_i*CNT_W+:CNT_W] > 1)
          | (avail[vc_i] & ~take[vc_i]);
    end

    for (vc_i = 0; vc_i < 2; vc_i = vc_i + 1) begin : gen_vn0_state
      assign full_next[vc_i] = ~take[vc_i] & (full[vc_i]
          | (out_credit[vc_i] & (count[vc_i*CNT_W+:CNT_W] == VN0_LAST)));
      assign alloc_next[vc_i] = take[vc_i] ? ~grant_tail : alloc_reg[vc_i];
    end
  endgenerate

  assign free_next = |(full_next & ~alloc_next);
  assign credit_count = count;

  // ALLOCATION AND LOOKAHEAD
  reg [NPORT-1:0] xbar_reg;
  reg la_valid_reg;
  reg la_vn_reg;
  reg la_vc_reg;
  reg la_head_reg;
  reg [PORT_W-1:0] la_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= 2'b00;
      xbar_reg <= {NPORT{1'b0}};
      la_valid_reg <= 1'b0;
      la_vn_reg <= 1'b0;
      la_vc_reg <= 1'b0;
      la_head_reg <= 1'b0;
      la_port_reg <= `EUF_PORT_L;
    end else begin
      alloc_reg <= alloc_next;
      xbar_reg <= grant;
      la_valid_reg <= any_grant;
      if (any_grant) begin
        la_vn_reg   <= grant_vn;
        la_vc_reg   <= grant_vc;
        la_head_reg <= grant_head;
        la_port_reg <= (PORT_ID == `EUF_PORT_L) ? `EUF_PORT_L : grant_la_port;
      end
    end
  end

  assign out_la[`EUF_LA_VALID] = la_valid_reg;
  assign out_la[`EUF_LA_VN] = la_vn_reg;
  assign out_la[`EUF_LA_VC] = la_vc_reg;
  assign out_la[`EUF_LA_HEAD] = la_head_reg;
  assign out_la[`EUF_LA_PORT_LSB+:PORT_W] = la_port_reg;

  // ST
  reg [ LNK_W-1:0] st_flit;
  reg [CTRL_W-1:0] out_ctrl_reg;
  reg [FLIT_W-1:0] out_data_reg;

  always @* begin
    st_flit = {LNK_W{1'b0}};
    for (port_i = 0; port_i < NPORT; port_i = port_i + 1) begin
      st_flit = st_flit | ({LNK_W{xbar_reg[port_i]}} & br_flit[port_i*LNK_W+:LNK_W]);
    end
  end

  assign st_valid = |xbar_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ctrl_reg <= {CTRL_W{1'b0}};
    end else if (st_valid) begin
      out_ctrl_reg <= st_flit[CTRL_W-1:0];
    end else begin
      out_ctrl_reg <= out_ctrl_reg & ~VALID_MASK;
    end
  end

  always @(posedge clk) begin
    if (st_valid) begin
      out_data_reg <= st_flit[CTRL_W+:FLIT_W];
    end
  end

  assign out_flit = {out_data_reg, out_ctrl_reg};

endmodule
