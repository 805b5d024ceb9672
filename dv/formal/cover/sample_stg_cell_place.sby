# Bounded check of the staging cell property alone, outside make formal, on the narrowed inputs
# of the cover run. It is run by hand on a copy of the tree with test bug FS14 applied, where the
# job's own bounded check stops at a helper long before a read. Steps 0 to 129 are not checked,
# to save time, since a hit answer comes at cycle 131 at the earliest.

[options]
mode bmc
depth 133
skip 130

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal --top euf_fml_stg_cell_guide rtl/common/euf_fifo.v dv/formal/euf_fml_track_ram.v rtl/common/euf_credit_cnt.v rtl/common/euf_rr_arb.v rtl/units/euf_stg_slots.v rtl/units/euf_stg_port.v rtl/units/euf_stg.v dv/checkers/euf_stg_track_chk.sv dv/formal/euf_fml_sample_stg_cell.sv dv/formal/cover/euf_fml_stg_cell_guide.sv
prep -top euf_fml_stg_cell_guide
connect -set u_h.u_stg.u_port.u_ram.track_addr u_h.trk_addr
setundef -undriven -anyconst w:u_h.trk_addr w:u_h.trk_bit
setundef -undriven -anyseq
memory_map
chformal -assert -remove t:$check n:*a_stg_cell_place n:*a_stg_cell_once %u %d
opt_clean

[files]
rtl ../../../rtl
dv/formal ../../../dv/formal
dv/checkers ../../../dv/checkers
