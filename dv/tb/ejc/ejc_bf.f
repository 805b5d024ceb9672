--timescale 1ns/1ps
-f rtl/euf_ejc.f
dv/checkers/euf_common_chk.sv
dv/checkers/euf_ejc_chk.sv
dv/checkers/euf_seq_chk.sv
dv/checkers/euf_ejc_track_chk.sv
dv/checkers/euf_seq_track_chk.sv
dv/tb/ejc/ejc_tb_pkg.sv
dv/tb/ejc/tb_ejc_bf.sv
