[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal --top euf_fml_sample_stg rtl/common/euf_fifo.v dv/formal/euf_fml_track_ram.v rtl/common/euf_credit_cnt.v rtl/common/euf_rr_arb.v rtl/units/euf_stg_slots.v rtl/units/euf_stg_port.v rtl/units/euf_stg.v dv/formal/euf_fml_sample_stg.sv
prep -top euf_fml_sample_stg
# The RAM model keeps no word here, since no check reads the data.
setundef -undriven -anyseq
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
