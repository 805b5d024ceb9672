-f rtl/euf_rtr.f
dv/checkers/euf_common_chk.sv
dv/checkers/euf_link_chk.sv
dv/checkers/euf_rtr_chk.sv
dv/checkers/euf_rtr_cov.sv
dv/checkers/euf_rtr_track_chk.sv
dv/tb/rtr/tb_rtr_fork.sv
