# Cover run of sample_stg_cell, outside make formal: a hit read of the tracked cell. Steps 0 to
# 130 are not checked, to save time, since the 32 writes of a group alone span 125 cycles.

[options]
mode cover
depth 145
skip 131

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal --top euf_fml_stg_cell_guide rtl/common/euf_fifo.v dv/formal/euf_fml_track_ram.v rtl/common/euf_credit_cnt.v rtl/common/euf_rr_arb.v rtl/units/euf_stg_slots.v rtl/units/euf_stg_port.v rtl/units/euf_stg.v dv/checkers/euf_stg_track_chk.sv dv/formal/euf_fml_sample_stg_cell.sv dv/formal/cover/euf_fml_stg_cell_guide.sv
prep -top euf_fml_stg_cell_guide
connect -set u_h.u_stg.u_port.u_ram.track_addr u_h.trk_addr
setundef -undriven -anyconst w:u_h.trk_addr w:u_h.trk_bit
setundef -undriven -anyseq
memory_map
opt_clean

[files]
rtl ../../../rtl
dv/formal ../../../dv/formal
dv/checkers ../../../dv/checkers
