// Proof harness of one tile target of the 2x2 array, as the VN1 request receiver of the local
// output.
`include "euf_defs.vh"
module euf_fml_tgt #(
    parameter int TILE = 0
) (
    input logic                                        clk,
    input logic                                        rst_n_free,
    input logic [                     `EUF_LA_W-1:0]   la,
    input logic [               `EUF_LF_CTRL_W+64-1:0] v1_req_flit,
    input logic                                        v1_rsp_ready,
    input logic [                     `EUF_EV_W-1:0]   ev,
    input logic [                                2:0]  hops,
    input logic [                                2:0]  bypass,
    input logic [                                4:0]  masked_inc,
    input logic [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_shadow,
    input logic [`EUF_ROUND_SLOTS*`EUF_CELL_IDX_W-1:0] sched_active
);

  localparam int P = 4;
  localparam int FLIT_W = 64;  // narrowest flit of the specification
  localparam int CTRL_W = `EUF_LF_CTRL_W;

  // RESET
  logic rst_n_reg = 1'b0;

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // DESIGN
  wire v1_req_credit;
  wire v1_rsp_valid;
  wire [`EUF_V1_W-1:0] v1_rsp_data;
  wire sched_wr_en;
  wire [`EUF_CELL_IDX_W-1:0] sched_wr_idx;
  wire [`EUF_CELL_IDX_W-1:0] sched_wr_val;
  wire [`EUF_IRQ_W-1:0] ev_irq;

  euf_tgt #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
  ) u_tgt (
      .clk(clk),
      .rst_n(rst_n_reg),
      .v1_req_flit(v1_req_flit),
      .v1_req_credit(v1_req_credit),
      .v1_rsp_valid(v1_rsp_valid),
      .v1_rsp_data(v1_rsp_data),
      .v1_rsp_ready(v1_rsp_ready),
      .ev(ev),
      .hops(hops),
      .bypass(bypass),
      .masked_inc(masked_inc),
      .fork_inc(3'd0),
      .ev_bf_block(1'b0),
      .ev_bf_drop(1'b0),
      .bf_masked_inc(5'd0),
      .sched_wr_en(sched_wr_en),
      .sched_wr_idx(sched_wr_idx),
      .sched_wr_val(sched_wr_val),
      .sched_shadow(sched_shadow),
      .sched_active(sched_active),
      .ev_irq(ev_irq)
  );

  // CHECKS LIVE
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n_reg) reset_seen_reg <= 1'b1;
  end

  wire live = reset_seen_reg;

  always @(posedge clk) begin
    if (!reset_seen_reg) begin
      boot_in_reset : assert (!rst_n_reg);
    end
  end

  // LINK CONTRACT
  // The target sees the VN1 request VC of the local output.
  wire [`EUF_CR_W*3-1:0] owed;
  wire [1:0] open;
  wire [7:0] pkt_dest;

  euf_fml_link_contract #(
      .SEND_ASSERT(1'b0),
      .RECV_ASSERT(1'b1),
      .VCS(4'b0100)
  ) u_contract (
      .clk(clk),
      .rst_n(rst_n_reg),
      .live(live),
      .la(la),
      .flit(v1_req_flit[CTRL_W-1:0]),
      .flit_dest(v1_req_flit[CTRL_W+:4]),
      .credit({1'b0, v1_req_credit, 2'b00}),
      .owed(owed),
      .open(open),
      .pkt_dest(pkt_dest)
  );

  always @(posedge clk) begin
    if (live) begin
      receiver_occupancy : assert (3'(u_tgt.u_req_buf.count_reg) + 3'(v1_req_credit)
          == owed[2*3+:3]);
    end
  end

endmodule
