--timescale 1ps/1ps
+incdir+rtl/include
+incdir+dv/tb/top
-f rtl/euf_top.f
dv/checkers/euf_common_chk.sv
dv/checkers/euf_csr_chk.sv
dv/checkers/euf_ejc_chk.sv
dv/checkers/euf_ing_chk.sv
dv/checkers/euf_inj_chk.sv
dv/checkers/euf_link_chk.sv
dv/checkers/euf_flit_count_chk.sv
dv/checkers/euf_mode_chk.sv
dv/checkers/euf_ntf_chk.sv
dv/checkers/euf_pwr_chk.sv
dv/checkers/euf_pwr_bf_chk.sv
dv/checkers/euf_rtr_chk.sv
dv/checkers/euf_rtr_cov.sv
dv/checkers/euf_seq_chk.sv
dv/checkers/euf_rfi_chk.sv
dv/checkers/euf_requant_chk.sv
dv/checkers/euf_stg_chk.sv
dv/checkers/euf_tgt_chk.sv
dv/checkers/euf_top_chk.sv
dv/checkers/euf_link_contract_chk.sv
dv/checkers/euf_drain_chk.sv
dv/checkers/euf_sample_chk.sv
dv/checkers/euf_seq_track_chk.sv
dv/checkers/euf_ejc_track_chk.sv
dv/checkers/euf_rtr_track_chk.sv
dv/checkers/euf_inj_track_chk.sv
dv/checkers/euf_ing_track_chk.sv
dv/checkers/euf_stg_track_chk.sv
dv/tb/top/euf_tb_pkg.sv
dv/model/euf_ref_model.sv
dv/tb/top/euf_scoreboard.sv
dv/tb/top/euf_feng_bfm.sv
dv/tb/top/euf_xeng_bfm.sv
dv/tb/top/euf_bf_bfm.sv
dv/tb/top/euf_bf_mon.sv
dv/tb/top/euf_cov_bf.sv
dv/tb/top/euf_apb_bfm.sv
dv/tb/top/euf_top_mon.sv
dv/tb/top/euf_power_mon.sv
dv/tb/top/euf_rfi_mon.sv
dv/tb/top/euf_cov_top.sv
dv/tb/top/tb_top.sv
