+incdir+dv/tb/top
-f rtl/euf_inj.f
dv/checkers/euf_common_chk.sv
dv/checkers/euf_inj_chk.sv
dv/checkers/euf_tgt_chk.sv
dv/tb/inj/tb_inj.sv
