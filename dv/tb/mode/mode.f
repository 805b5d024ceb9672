-f rtl/euf_mode.f
dv/checkers/euf_ntf_chk.sv
dv/checkers/euf_mode_chk.sv
dv/tb/mode/tb_mode_env.sv
dv/tb/mode/tb_mode.sv
