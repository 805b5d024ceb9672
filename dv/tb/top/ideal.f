--timescale 1ps/1ps
+incdir+rtl/include
+incdir+dv/tb/top
+define+EUF_TB_IDEAL
dv/tb/top/euf_tb_pkg.sv
dv/model/euf_ref_model.sv
dv/tb/top/euf_scoreboard.sv
dv/tb/top/euf_feng_bfm.sv
dv/tb/top/euf_xeng_bfm.sv
dv/tb/top/euf_bf_bfm.sv
dv/tb/top/euf_bf_mon.sv
dv/tb/top/euf_apb_bfm.sv
dv/tb/top/euf_top_mon.sv
dv/tb/top/euf_power_mon.sv
dv/tb/top/euf_rfi_mon.sv
dv/tb/top/euf_tb_ideal.sv
dv/tb/top/tb_top.sv
