[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -f rtl/euf_inj.f -I dv/formal -G TILE=3 --top euf_fml_sample_inj dv/formal/euf_fml_link_contract.sv dv/checkers/euf_inj_track_chk.sv dv/formal/euf_fml_sample_inj.sv
prep -top euf_fml_sample_inj
# The tracked payload flit and bit are free constants.
setundef -undriven -anyconst w:trk_flit w:trk_bit
memory_map
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
dv/checkers ../../dv/checkers
