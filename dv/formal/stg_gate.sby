[options]
mode prove
multiclock on
depth 12

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/euf_formal_clock.v
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal --top euf_fml_stg_gate rtl/common/euf_cg.v rtl/common/euf_fifo.v dv/formal/euf_fml_track_ram.v rtl/units/euf_stg_slots.v rtl/units/euf_stg_port.v rtl/units/euf_stg.v dv/formal/euf_fml_stg_gate.sv
prep -top euf_fml_stg_gate
# The RAM model keeps no word here, since no check reads the data.
setundef -undriven -anyseq
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
