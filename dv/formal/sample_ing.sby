[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include -I dv/formal --top euf_fml_sample_ing rtl/units/euf_ing.v dv/checkers/euf_ing_track_chk.sv dv/checkers/euf_stg_track_chk.sv dv/formal/euf_fml_sample_ing.sv
prep -top euf_fml_sample_ing
# The tracked sample's antenna, polarization, time, channel and bit are free constants.
setundef -undriven -anyconst w:trk_antenna w:trk_pol w:trk_time w:trk_chan w:trk_sub
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
dv/checkers ../../dv/checkers
