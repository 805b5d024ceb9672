-f rtl/euf_stg.f
rtl/common/euf_cg.v
dv/checkers/euf_common_chk.sv
dv/checkers/euf_ing_chk.sv
dv/checkers/euf_stg_chk.sv
dv/tb/stg/tb_stg.sv
