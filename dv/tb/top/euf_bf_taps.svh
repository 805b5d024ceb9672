  assign bf_obs_slot = u_dut.gen_tile[BfTile].u_tile.bf_slot;
  assign bf_obs_drop = u_dut.gen_tile[BfTile].u_tile.bf_drop;
  assign bf_obs_rel = u_dut.gen_tile[BfTile].u_tile.bf_rel_valid
      & u_dut.gen_tile[BfTile].u_tile.bf_rel_ready;
  assign bf_obs_tail = u_dut.gen_tile[BfTile].u_tile.gen_bf.u_bf_ejc.obs_tail;
  assign bf_obs_tag = u_dut.gen_tile[BfTile].u_tile.gen_bf.u_bf_ejc.obs_tag;
  assign bf_obs_hop = u_dut.gen_tile[BfTile].u_tile.u_rtr.obs_hop[`EUF_PORT_BF];
  assign bf_obs_bypass = u_dut.gen_tile[BfTile].u_tile.u_rtr.obs_bypass[`EUF_PORT_BF];
  assign bf_obs_en_ejc = u_dut.gen_tile[BfTile].u_tile.u_pwr.obs_en_bf_ejc;
  assign bf_obs_en_seq = u_dut.gen_tile[BfTile].u_tile.u_pwr.obs_en_bf_seq;
  for (genvar t = 0; t < P; t++) begin : gen_bf_fork_obs
    assign bf_obs_fork[t*`EUF_NPORT+:`EUF_NPORT] = u_dut.gen_tile[t].u_tile.u_rtr.obs_fork;
    assign bf_obs_fork_tile[t] = |u_dut.gen_tile[t].u_tile.u_rtr.obs_fork;
  end
