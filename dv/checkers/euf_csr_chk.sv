// APB4 protocol, VN1 master and command hold checks on the central register block.
`include "euf_defs.vh"

module euf_csr_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                s_apb_psel,
    input logic                                s_apb_penable,
    input logic                                s_apb_pwrite,
    input logic [                        15:0] s_apb_paddr,
    input logic [                        31:0] s_apb_pwdata,
    input logic [                         3:0] s_apb_pstrb,
    input logic [                        31:0] s_apb_prdata,
    input logic                                s_apb_pready,
    input logic                                s_apb_pslverr,
    input logic                                commit_req,
    input logic                                halt_req,
    input logic                                st_commit_taken,
    input logic                                v1_req_valid,
    input logic [               `EUF_V1_W-1:0] v1_req_data,
    input logic                                v1_req_ready,
    input logic [`EUF_LF_CTRL_W+`EUF_V1_W-1:0] v1_rsp_flit,
    input logic                                v1_rsp_credit,
    input logic [                        31:0] ctrl_reg,
    input logic                                pending_reg,
    input logic [              `EUF_CFG_W-1:0] cfg_bus,
    input logic [              `EUF_CFG_W-1:0] act_cfg,
    input logic [                        31:0] bf_sel_reg,
    input logic [                        31:0] bf_range_reg
);

  // ACCESS TRACKING
  logic       in_access;  // between setup and completion
  logic       waited;  // the access phase saw PREADY low
  logic [1:0] req_count;  // VN1 requests sent for this access
  logic [3:0] halt_cycles;

  wire        setup = s_apb_psel && !s_apb_penable;
  wire        complete = s_apb_psel && s_apb_penable && s_apb_pready;
  wire        req_fire = v1_req_valid && v1_req_ready;
  wire        rsp_valid = v1_rsp_flit[`EUF_LF_VALID];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_access <= 1'b0;
      waited    <= 1'b0;
      req_count <= 2'd0;
    end else if (setup) begin
      in_access <= 1'b1;
      waited    <= 1'b0;
      req_count <= {1'b0, req_fire};
    end else begin
      if (complete) begin
        in_access <= 1'b0;
      end
      if (s_apb_psel && s_apb_penable && !s_apb_pready) begin
        waited <= 1'b1;
      end
      if (req_fire && req_count != 2'd3) begin
        req_count <= req_count + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halt_cycles <= 4'd0;
    end else if (halt_req) begin
      halt_cycles <= (halt_cycles == 4'hf) ? halt_cycles : halt_cycles + 4'd1;
    end else begin
      halt_cycles <= 4'd0;
    end
  end

  // PREVIOUS CYCLE
  // The samples of the block's own outputs are cleared at an edge at which the block is in
  // reset. After a reset of one cycle that edge is the only one, and what the block drove in
  // the cycle before it was rightly discarded by the reset. The APB master is not reset with
  // the block, so its samples are kept.
  logic                 held_access;
  logic                 held_request;
  logic [         15:0] prev_paddr;
  logic                 prev_pwrite;
  logic [         31:0] prev_pwdata;
  logic [`EUF_V1_W-1:0] prev_req_data;
  logic                 prev_rsp_valid;
  logic                 prev_commit_req;
  logic                 prev_commit_taken;
  logic                 prev_halt_req;

  always_ff @(posedge clk) begin
    held_access   <= s_apb_psel && s_apb_penable && !s_apb_pready;
    prev_paddr    <= s_apb_paddr;
    prev_pwrite   <= s_apb_pwrite;
    prev_pwdata   <= s_apb_pwdata;
    prev_req_data <= v1_req_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_request      <= 1'b0;
      prev_rsp_valid    <= 1'b0;
      prev_commit_req   <= 1'b0;
      prev_commit_taken <= 1'b0;
      prev_halt_req     <= 1'b0;
    end else begin
      held_request      <= v1_req_valid && !v1_req_ready;
      prev_rsp_valid    <= rsp_valid;
      prev_commit_req   <= commit_req;
      prev_commit_taken <= st_commit_taken;
      prev_halt_req     <= halt_req;
    end
  end

  // CTRL WRITE AFTER THE BYTE MERGE
  function automatic logic [31:0] merged_ctrl(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] value;
    for (int lane = 0; lane < 4; lane++) begin
      value[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return value;
  endfunction

  wire  [31:0] ctrl_written = merged_ctrl(ctrl_reg, s_apb_pwdata, s_apb_pstrb);
  logic        ctrl_setup;
  logic        ctrl_rq_bad;
  logic [31:0] ctrl_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_setup  <= 1'b0;
      ctrl_rq_bad <= 1'b0;
      ctrl_before <= 32'd0;
    end else begin
      ctrl_setup <= setup && s_apb_pwrite && s_apb_paddr == `EUF_RA_CTRL && !pending_reg;
      ctrl_rq_bad <= ctrl_written[`EUF_CTRL_RQ_BIT]
          && ctrl_written[`EUF_CTRL_FMT_BIT] == `EUF_FMT_4B;
      ctrl_before <= ctrl_reg;
    end
  end

  wire apb_stable = (s_apb_paddr == prev_paddr) && (s_apb_pwrite == prev_pwrite)
      && (s_apb_pwdata == prev_pwdata);
  wire req_stable = (v1_req_data == prev_req_data);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1);

  // An attempt that starts at the last edge of a reset is not disabled, and the block ignores
  // what it sees at that edge. Every property that looks one edge ahead, or one edge back, from
  // a sample of the block therefore starts only at an edge at which the block is out of reset.
  wire running = (rst_n === 1'b1);

  // RESET
  a_pready_reset :
  assert property (disable iff (1'b0) rst_n === 1'b0 |=> !s_apb_pready);

  a_req_reset :
  assert property (disable iff (1'b0) rst_n === 1'b0 |=> !v1_req_valid && !commit_req && !halt_req);

  // APB4 SLAVE
  a_err_with_ready :
  assert property (s_apb_pslverr |-> s_apb_pready);

  a_rdata_with_ready :
  assert property ((s_apb_prdata != 32'd0) |-> s_apb_pready);

  a_rdata_on_read :
  assert property (complete && s_apb_pwrite |-> s_apb_prdata == 32'd0);

  a_one_request :
  assert property (req_count <= 2'd1);

  // A forwarded access waits for its response and sends exactly one request, a local one
  // completes without waiting and sends none.
  a_wait_has_request :
  assert property (in_access && complete && waited |-> req_count == 2'd1);

  a_local_no_request :
  assert property (in_access && complete && !waited |-> req_count == 2'd0);

  // APB4 MASTER, checks the driver
  a_setup_then_access :
  assert property (setup |=> s_apb_psel && s_apb_penable);

  a_master_holds :
  assert property (held_access |-> s_apb_psel && s_apb_penable && apb_stable);

  // VN1 MASTER
  a_req_hold :
  assert property (held_request |-> v1_req_valid && req_stable);

  a_req_only_in_access :
  assert property (v1_req_valid |-> s_apb_psel);

  a_credit_per_flit :
  assert property (v1_rsp_credit == prev_rsp_valid);

  // RFI CONTROL BITS
  a_ctrl_rq_refused :
  assert property (ctrl_setup && ctrl_rq_bad |-> complete && s_apb_pslverr && ctrl_reg == ctrl_before);

  a_ctrl_rq_legal :
  assert property (!(ctrl_reg[`EUF_CTRL_RQ_BIT] && ctrl_reg[`EUF_CTRL_FMT_BIT] == `EUF_FMT_4B));

  a_cfg_rfi_bits :
  assert property (running |=> cfg_bus[`EUF_CFG_RQ_BIT] == $past(
      ctrl_reg[`EUF_CTRL_RQ_BIT]
  ) && cfg_bus[`EUF_CFG_DETECT_BIT] == $past(
      ctrl_reg[`EUF_CTRL_DETECT_BIT]
  ) && cfg_bus[`EUF_CFG_ZERO_BIT] == $past(
      ctrl_reg[`EUF_CTRL_ZERO_BIT]
  ));

  a_active_rfi_bits :
  assert property (running && setup && !s_apb_pwrite && s_apb_paddr == `EUF_RA_ACTIVE |=>
      s_apb_prdata[`EUF_CTRL_RQ_BIT] == $past(
      act_cfg[`EUF_CFG_RQ_BIT]
  ) && s_apb_prdata[`EUF_CTRL_DETECT_BIT] == $past(
      act_cfg[`EUF_CFG_DETECT_BIT]
  ) && s_apb_prdata[`EUF_CTRL_ZERO_BIT] == $past(
      act_cfg[`EUF_CFG_ZERO_BIT]
  ));

  c_ctrl_rq_refused :
  cover property (ctrl_setup && ctrl_rq_bad);

  // BEAMFORMER SELECTION
  // The shadow registers only ever hold a legal selection, never change while a commit is
  // pending, and reach the configuration word one cycle after they change.
  wire [7:0] sel_offset = bf_sel_reg[`EUF_BF_OFFSET_LSB+:8];
  wire [1:0] sel_stride = bf_sel_reg[`EUF_BF_STRIDE_LSB+:2];
  wire [12:0] range_lo = bf_range_reg[`EUF_BF_LO_LSB+:13];
  wire [12:0] range_hi = bf_range_reg[`EUF_BF_HI_LSB+:13];
  wire bf_shadow_write = setup && s_apb_pwrite
      && (s_apb_paddr == `EUF_RA_BF_SEL || s_apb_paddr == `EUF_RA_BF_RANGE);
  wire bf_act_write = setup && s_apb_pwrite
      && (s_apb_paddr == `EUF_RA_BF_SEL_ACT || s_apb_paddr == `EUF_RA_BF_RANGE_ACT);

  a_bf_sel_legal :
  assert property ((bf_sel_reg & ~32'h0000_FF07) == 32'd0
      && (9'(sel_offset) < (9'd32 << sel_stride) || sel_stride == 2'd3));

  a_bf_range_legal :
  assert property ((bf_range_reg & ~32'h1FFF_1FFF) == 32'd0 && range_lo <= range_hi);

  a_bf_locked_while_pending :
  assert property (running && pending_reg |=> $stable(bf_sel_reg) && $stable(bf_range_reg));

  a_bf_pending_refused :
  assert property (running && bf_shadow_write && pending_reg |=> complete && s_apb_pslverr);

  a_bf_act_refused :
  assert property (running && bf_act_write |=> complete && s_apb_pslverr);

  a_cfg_bf_fields :
  assert property (running |=>
      cfg_bus[`EUF_CFG_BF_EN_BIT] == $past(bf_sel_reg[`EUF_BF_EN_BIT])
      && cfg_bus[`EUF_CFG_BF_STRIDE_LSB+:2] == $past(sel_stride)
      && cfg_bus[`EUF_CFG_BF_OFFSET_LSB+:8] == $past(sel_offset)
      && cfg_bus[`EUF_CFG_BF_LO_LSB+:13] == $past(range_lo)
      && cfg_bus[`EUF_CFG_BF_HI_LSB+:13] == $past(range_hi));

  a_bf_sel_act_read :
  assert property (running && setup && !s_apb_pwrite && s_apb_paddr == `EUF_RA_BF_SEL_ACT |=>
      s_apb_prdata == $past({16'd0, act_cfg[`EUF_CFG_BF_OFFSET_LSB+:8], 5'd0,
                             act_cfg[`EUF_CFG_BF_STRIDE_LSB+:2], act_cfg[`EUF_CFG_BF_EN_BIT]}));

  a_bf_range_act_read :
  assert property (running && setup && !s_apb_pwrite && s_apb_paddr == `EUF_RA_BF_RANGE_ACT |=>
      s_apb_prdata == $past({3'd0, act_cfg[`EUF_CFG_BF_HI_LSB+:13], 3'd0,
                             act_cfg[`EUF_CFG_BF_LO_LSB+:13]}));

  c_bf_pending_refused :
  cover property (bf_shadow_write && pending_reg);

  // COMMIT AND HALT
  a_commit_held :
  assert property (running && commit_req && !st_commit_taken |=> commit_req);

  a_commit_drop :
  assert property (!commit_req && prev_commit_req |-> prev_commit_taken);

  a_halt_one_slot :
  assert property (!halt_req && prev_halt_req |-> halt_cycles >= 4'd8);

endmodule

bind euf_csr euf_csr_chk u_euf_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .commit_req(commit_req),
    .halt_req(halt_req),
    .st_commit_taken(st_commit_taken),
    .v1_req_valid(v1_req_valid),
    .v1_req_data(v1_req_data),
    .v1_req_ready(v1_req_ready),
    .v1_rsp_flit(v1_rsp_flit),
    .v1_rsp_credit(v1_rsp_credit),
    .ctrl_reg(ctrl_reg),
    .pending_reg(pending_reg),
    .cfg_bus(cfg_bus),
    .act_cfg(act_cfg),
    .bf_sel_reg(bf_sel_reg),
    .bf_range_reg(bf_range_reg)
);
