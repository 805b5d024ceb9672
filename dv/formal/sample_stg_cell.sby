[options]
mode prove
depth 2

[engines prove]
smtbmc bitwuzla

# A deliberate test bug runs as a bounded check.
[engines bmc]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal --top euf_fml_sample_stg_cell rtl/common/euf_fifo.v dv/formal/euf_fml_track_ram.v rtl/common/euf_credit_cnt.v rtl/common/euf_rr_arb.v rtl/units/euf_stg_slots.v rtl/units/euf_stg_port.v rtl/units/euf_stg.v dv/checkers/euf_stg_track_chk.sv dv/formal/euf_fml_sample_stg_cell.sv
prep -top euf_fml_sample_stg_cell
# The RAM model keeps the word at the tracked address, and the tracked bit is a free constant.
connect -set u_stg.u_port.u_ram.track_addr trk_addr
setundef -undriven -anyconst w:trk_addr w:trk_bit
setundef -undriven -anyseq
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
dv/checkers ../../dv/checkers
