[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I rtl/include --top euf_fml_round_start rtl/units/euf_mode.v dv/checkers/euf_stg_track_chk.sv dv/formal/euf_fml_round_start.sv
prep -top euf_fml_round_start
# The staging cell job assumes that a round starts on the group that the pointer held in the
# cycle before, and the pointer rules of the harness. Here those are the only checks, as
# assertions on the mode unit.
chformal -remove t:$check n:*a_env_start_at_pointer n:*p_ptr_* %u %d
chformal -assume2assert t:$check
setundef -undriven -anyseq
opt_clean

[files]
rtl ../../rtl
dv/formal ../../dv/formal
dv/checkers ../../dv/checkers
