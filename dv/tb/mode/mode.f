+incdir+rtl/include
rtl/units/euf_ntf.v
rtl/units/euf_mode.v
dv/checkers/euf_ntf_chk.sv
dv/checkers/euf_mode_chk.sv
dv/tb/mode/tb_mode_env.sv
dv/tb/mode/tb_mode.sv
