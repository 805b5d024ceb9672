--timescale 1ns/1ps
-Irtl/include
rtl/common/euf_ram_sp.v
rtl/common/euf_fifo.v
rtl/units/euf_ejc_bank.v
rtl/units/euf_ejc.v
rtl/units/euf_seq.v
dv/checkers/euf_common_chk.sv
dv/checkers/euf_ejc_chk.sv
dv/checkers/euf_seq_chk.sv
dv/tb/ejc/ejc_tb_pkg.sv
dv/tb/ejc/ejc_harness.sv
dv/tb/ejc/tb_ejc.sv
