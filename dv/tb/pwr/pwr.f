+incdir+rtl/include
rtl/common/euf_cg.v
rtl/units/euf_pwr.v
dv/checkers/euf_pwr_bf_chk.sv
dv/tb/pwr/tb_pwr.sv
