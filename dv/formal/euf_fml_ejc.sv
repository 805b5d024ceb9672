// Proof harness of one ejector of the 2x2 array, as the VN0 receiver of the local output.
`include "euf_defs.vh"
module euf_fml_ejc #(
    parameter int TILE = 0
) (
    input logic                                  clk,
    input logic                                  rst_n_free,
    input logic [               `EUF_LA_W-1:0]   la,
    input logic [         `EUF_LF_CTRL_W+64-1:0] ej_flit,
    input logic                                  rnd_start,
    input logic [              `EUF_RND_W-1:0]   rnd_num,
    input logic [               `EUF_TS_W-1:0]   rnd_ts,
    input logic [            `EUF_GROUP_W-1:0]   rnd_group,
    input logic [              `EUF_CFG_W-1:0]   rnd_cfg,
    input logic                                  rnd_close,
    input logic [              `EUF_RND_W-1:0]   rnd_close_num,
    input logic [              `EUF_CFG_W-1:0]   act_cfg,
    input logic [              `EUF_CFG_W-1:0]   pend_cfg,
    input logic                                  pend_armed,
    input logic                                  rel_ready,
    input logic                                  rd_valid,
    input logic [                         5:0]   rd_cell,
    input logic [                         1:0]   rd_flit,
    input logic                                  free_valid,
    input logic [                         4:0]   free_cells
);

  localparam int P = 4;
  localparam int FLIT_W = 64;  // narrowest flit of the specification
  localparam int CTRL_W = `EUF_LF_CTRL_W;

  // RESET
  logic rst_n_reg = 1'b0;

  always @(posedge clk) rst_n_reg <= rst_n_free;

  // DESIGN
  wire [1:0] ej_credit;
  wire busy_ntf;
  wire busy;
  wire rel_valid;
  wire [5:0] rel_base;
  wire rel_fmt;
  wire [1:0] rel_src_code;
  wire rel_egr_code;
  wire [P-1:0] rel_mask;
  wire [`EUF_TS_W-1:0] rel_ts;
  wire [`EUF_CHAN_W-1:0] rel_chan;
  wire rd_ready;
  wire [FLIT_W-1:0] rd_data;
  wire ev_cell_recv;
  wire ev_late_cell;
  wire [4:0] masked_inc;
  wire obs_tail;
  wire [15:0] obs_tag;
  // power detector taps and release fields, unused here
  wire rel_rq;
  wire rel_detect;
  wire rel_zero;
  wire [3:0] rel_idx;
  wire [2:0] rel_blk;
  wire pd_valid;
  wire pd_vc;
  wire pd_first;
  wire pd_fmt;
  wire [FLIT_W-1:0] pd_data;
  wire pd_done;
  wire pd_keep;
  wire pd_done_vc;
  wire [3:0] pd_idx;
  wire [2:0] pd_blk;
  wire pd_alloc;
  wire [3:0] pd_alloc_idx;

  euf_ejc #(
      .P(P),
      .TILE(TILE),
      .FLIT_W(FLIT_W)
  ) u_ejc (
      .clk(clk),
      .rst_n(rst_n_reg),
      .ej_flit(ej_flit),
      .ej_credit(ej_credit),
      .rnd_start(rnd_start),
      .rnd_num(rnd_num),
      .rnd_ts(rnd_ts),
      .rnd_group(rnd_group),
      .rnd_cfg(rnd_cfg),
      .rnd_close(rnd_close),
      .rnd_close_num(rnd_close_num),
      .act_cfg(act_cfg),
      .pend_cfg(pend_cfg),
      .pend_armed(pend_armed),
      .bf_sel(1'b0),
      .bf_j(4'd0),
      .busy_ntf(busy_ntf),
      .busy(busy),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_base(rel_base),
      .rel_fmt(rel_fmt),
      .rel_src_code(rel_src_code),
      .rel_egr_code(rel_egr_code),
      .rel_mask(rel_mask),
      .rel_ts(rel_ts),
      .rel_chan(rel_chan),
      .rel_idx(rel_idx),
      .rel_blk(rel_blk),
      .rel_rq(rel_rq),
      .rel_detect(rel_detect),
      .rel_zero(rel_zero),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_cell(rd_cell),
      .rd_flit(rd_flit),
      .rd_data(rd_data),
      .free_valid(free_valid),
      .free_cells(free_cells),
      .pd_valid(pd_valid),
      .pd_vc(pd_vc),
      .pd_first(pd_first),
      .pd_fmt(pd_fmt),
      .pd_data(pd_data),
      .pd_done(pd_done),
      .pd_keep(pd_keep),
      .pd_done_vc(pd_done_vc),
      .pd_idx(pd_idx),
      .pd_blk(pd_blk),
      .pd_alloc(pd_alloc),
      .pd_alloc_idx(pd_alloc_idx),
      .ev_cell_recv(ev_cell_recv),
      .ev_late_cell(ev_late_cell),
      .masked_inc(masked_inc),
      .bf_slot(),
      .bf_drop(),
      .obs_tail(obs_tail),
      .obs_tag(obs_tag)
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
  // The ejector sees the VN0 VCs of the local output. The lookahead is the router's, which the
  // ejector does not read.
  wire [`EUF_CR_W*3-1:0] owed;
  wire [1:0] open;
  wire [7:0] pkt_dest;

  euf_fml_link_contract #(
      .SEND_ASSERT(1'b0),
      .RECV_ASSERT(1'b1),
      .VCS(4'b0011)
  ) u_contract (
      .clk(clk),
      .rst_n(rst_n_reg),
      .live(live),
      .la(la),
      .flit(ej_flit[CTRL_W-1:0]),
      .flit_dest(ej_flit[CTRL_W+:4]),
      .credit({2'b00, ej_credit}),
      .owed(owed),
      .open(open),
      .pkt_dest(pkt_dest)
  );

  // The ejector has no buffer, so every flit owed has its credit on the wire.
  for (genvar k = 0; k < 2; k++) begin : gen_vc
    always @(posedge clk) begin
      if (live) begin
        receiver_occupancy : assert (3'(ej_credit[k]) == owed[k*3+:3]);
      end
    end
  end

`ifdef EUF_FML_KEEP
  // KEPT CELLS
  // A cell is never kept for a block released since its round table entry was allocated, nor
  // for the block released in the cycle of its fill decision, whichever stage of the tail
  // pipeline the release found it in.
  reg [7:0] released_reg[0:15];
  integer r;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      for (r = 0; r < 16; r = r + 1) released_reg[r] <= 8'd0;
    end else begin
      if (u_ejc.release_fire) released_reg[u_ejc.hd_idx_reg][u_ejc.rel_blk_reg] <= 1'b1;
      if (u_ejc.alloc) released_reg[u_ejc.start_idx] <= 8'd0;
    end
  end

  always @(*) begin
    if (live && rst_n_reg) begin
      keep_unreleased : assert (!(pd_done && pd_keep) || !released_reg[pd_idx][pd_blk]);
      keep_not_releasing : assert (!(pd_done && pd_keep && u_ejc.release_fire
          && (pd_idx == rel_idx) && (pd_blk == rel_blk)));
    end
  end
`endif

endmodule
