-f rtl/euf_top.f
dv/checkers/euf_csr_chk.sv
dv/checkers/euf_pwr_chk.sv
dv/tb/top_smoke/tb_smoke.sv
