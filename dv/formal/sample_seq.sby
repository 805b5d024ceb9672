[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I . euf_fifo.v euf_seq.v euf_seq_track_chk.sv euf_fml_sample_seq.sv --top euf_fml_sample_seq
prep -top euf_fml_sample_seq
# The tracked source, flit and bit are free constants.
setundef -undriven -anyconst w:trk_src w:trk_flit w:trk_bit
# The ejector's guarantees at the sequencer's inputs, which sample_once states.
chformal -assert2assume t:$check n:*a_env_* %i
flatten
memory_map
opt -fast

[files]
../../rtl/include/euf_defs.vh
../../rtl/common/euf_fifo.v
../../rtl/units/euf_seq.v
../checkers/euf_seq_track_chk.sv
euf_fml_sample_seq.sv
euf_fml_seq_dut.svh
