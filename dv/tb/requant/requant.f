--timescale 1ns/1ps
+incdir+rtl/include
rtl/units/euf_requant.v
dv/checkers/euf_requant_chk.sv
dv/tb/requant/tb_requant.sv
