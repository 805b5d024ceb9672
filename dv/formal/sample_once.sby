# bounded: a model check of 280 cycles from reset (the first blocks leave the array from about cycle 250), not an unbounded proof.

[options]
mode bmc
depth 280
vcd off
skip_prep on

[engines]
abc bmc3

[script]
read_verilog -sv -formal -D EUF_FORMAL -I rtl/include rtl/common/*.v rtl/units/*.v rtl/top/*.v
read_verilog -sv -formal -D EUF_FORMAL -I rtl/include -overwrite euf_cg_open.v euf_fml_sample_ram.v
read_verilog -sv -formal -D EUF_FORMAL -I rtl/include euf_sample_chk.sv euf_fml_env.sv euf_fml_sample.sv
script euf_fml_sample_map.ys
async2sync
chformal -lower
chformal -cover -remove

[files]
rtl ../../rtl
euf_cg_open.v
euf_fml_sample_ram.v
euf_fml_sample_map.ys
../checkers/euf_sample_chk.sv
euf_fml_env.sv
euf_fml_sample.sv
