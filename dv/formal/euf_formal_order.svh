// ORDER: ONE VECTOR AND ONE CONFIGURATION AT EVERY TILE
// The notification node of each tile loads its own bits at the end of phase 0 and merges its
// neighbours at the end of phases 1 to 6, so at 2x2 it holds the OR of all own bits from
// phase 3 on. Included in euf_formal_top.

localparam int NV = P + `EUF_NV_EXTRA;
localparam int CFG_W = `EUF_CFG_W;

logic [NV-1:0] node[P];
logic [NV-1:0] own[P];
logic [2:0] phase[P];
logic [NV-1:0] own_taken_reg[P];  // own bits the nodes loaded in this window

for (genvar t = 0; t < P; t++) begin : gen_tap
  assign node[t] = u_dut.gen_tile[t].u_tile.u_ntf.node_reg;
  assign own[t] = u_dut.gen_tile[t].u_tile.u_mode.own;
  assign phase[t] = u_dut.gen_tile[t].u_tile.u_mode.phase_reg;
end

always @(posedge clk) begin
  for (int t = 0; t < P; t++) begin
    if (!tile_rst_n) begin
      own_taken_reg[t] <= '0;
    end else if (phase[0] == 3'd0) begin
      own_taken_reg[t] <= own[t];
    end
  end
end

wire [NV-1:0] own_all = own_taken_reg[0] | own_taken_reg[1] | own_taken_reg[2] | own_taken_reg[3];

// neighbours at 2x2: 0 and 3 are the two corners of one diagonal, 1 and 2 of the other
wire [NV-1:0] own_near[P];
assign own_near[0] = own_taken_reg[0] | own_taken_reg[1] | own_taken_reg[2];
assign own_near[1] = own_taken_reg[1] | own_taken_reg[0] | own_taken_reg[3];
assign own_near[2] = own_taken_reg[2] | own_taken_reg[0] | own_taken_reg[3];
assign own_near[3] = own_taken_reg[3] | own_taken_reg[1] | own_taken_reg[2];

for (genvar t = 0; t < P; t++) begin : gen_order
  wire [CFG_W-1:0] act_cfg = u_dut.gen_tile[t].u_tile.u_mode.act_cfg_reg;
  wire [31:0] round_count = u_dut.gen_tile[t].u_tile.u_mode.round_count_reg;

  // PROPERTIES
  always @(posedge clk) begin
    if (live) begin
      if (phase[t] == 3'd7) begin
        same_vector : assert (node[t] == node[0]);
      end
      same_active_cfg : assert (act_cfg == u_dut.gen_tile[0].u_tile.u_mode.act_cfg_reg);
      same_round : assert (round_count == u_dut.gen_tile[0].u_tile.u_mode.round_count_reg);
    end
  end

  // HELPERS FOR THE INDUCTION
  // The node contents by phase, and every register of the mode unit that lives past one slot
  // equal to tile 0.
  always @(posedge clk) begin
    if (live) begin
      same_phase : assert (phase[t] == phase[0]);
      if (phase[t] == 3'd1) begin
        node_own : assert (node[t] == own_taken_reg[t]);
      end
      if (phase[t] == 3'd2) begin
        node_near : assert (node[t] == own_near[t]);
      end
      if (phase[t] >= 3'd3 || phase[t] == 3'd0) begin
        node_all : assert (node[t] == own_all);
      end
      same_shadow : assert (u_dut.gen_tile[t].u_tile.cfg_shadow_reg == u_dut.gen_tile[0].u_tile.cfg_shadow_reg);
      same_pending : assert (u_dut.gen_tile[t].u_tile.u_mode.pend_cfg_reg == u_dut.gen_tile[0].u_tile.u_mode.pend_cfg_reg);
      same_commit : assert (u_dut.gen_tile[t].u_tile.u_mode.cm_state_reg == u_dut.gen_tile[0].u_tile.u_mode.cm_state_reg);
      same_halt : assert (u_dut.gen_tile[t].u_tile.u_mode.halted_reg == u_dut.gen_tile[0].u_tile.u_mode.halted_reg);
      same_run : assert (u_dut.gen_tile[t].u_tile.u_mode.run_reg == u_dut.gen_tile[0].u_tile.u_mode.run_reg);
      same_open : assert (u_dut.gen_tile[t].u_tile.u_mode.open_reg == u_dut.gen_tile[0].u_tile.u_mode.open_reg);
      same_slot : assert (u_dut.gen_tile[t].u_tile.u_mode.slot_reg == u_dut.gen_tile[0].u_tile.u_mode.slot_reg);
      same_round_num : assert (u_dut.gen_tile[t].u_tile.u_mode.rnd_num_reg == u_dut.gen_tile[0].u_tile.u_mode.rnd_num_reg);
      same_start : assert (u_dut.gen_tile[t].u_tile.u_mode.rnd_start_reg == u_dut.gen_tile[0].u_tile.u_mode.rnd_start_reg);
      same_ptr_ts : assert (u_dut.gen_tile[t].u_tile.u_mode.ptr_ts_reg == u_dut.gen_tile[0].u_tile.u_mode.ptr_ts_reg);
      same_ptr_group : assert (u_dut.gen_tile[t].u_tile.u_mode.ptr_group_reg == u_dut.gen_tile[0].u_tile.u_mode.ptr_group_reg);
      same_reached : assert (u_dut.gen_tile[t].u_tile.u_mode.reached_reg == u_dut.gen_tile[0].u_tile.u_mode.reached_reg);
      same_next_ts : assert (u_dut.gen_tile[t].u_tile.u_mode.next_ts_reg == u_dut.gen_tile[0].u_tile.u_mode.next_ts_reg);
      same_next_low : assert (u_dut.gen_tile[t].u_tile.u_mode.next_low_reg == u_dut.gen_tile[0].u_tile.u_mode.next_low_reg);
      same_next_group : assert (u_dut.gen_tile[t].u_tile.u_mode.next_group_reg == u_dut.gen_tile[0].u_tile.u_mode.next_group_reg);
      same_wrap : assert (u_dut.gen_tile[t].u_tile.u_mode.wrap_reg == u_dut.gen_tile[0].u_tile.u_mode.wrap_reg);
    end
  end
end
