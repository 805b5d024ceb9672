--timescale 1ns/1ps
+incdir+rtl/include
+incdir+dv/tb/rfi
rtl/common/euf_ram_sp.v
rtl/units/euf_rfi.v
dv/checkers/euf_rfi_chk.sv
dv/tb/rfi/rfi_tb_pkg.sv
dv/tb/rfi/rfi_tap_drv.sv
dv/tb/rfi/rfi_rel_drv.sv
dv/tb/rfi/rfi_tbl_drv.sv
dv/tb/rfi/rfi_model.sv
dv/tb/rfi/tb_rfi.sv
