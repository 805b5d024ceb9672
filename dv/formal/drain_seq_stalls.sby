[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D EUF_FORMAL -I . euf_fifo.v euf_ram_sp.v euf_ejc_bank.v euf_seq.v euf_drain_chk.sv euf_fml_drain_seq.sv --top euf_fml_drain_seq
prep -top euf_fml_drain_seq
setundef -undriven -anyseq w:*pick
# Proves that the emitter's starved cycles stay within the start flits and the stalled reads of
# the head block, and bounds those stalls (h_stall_*). The flit bookkeeping is taken from
# drain_seq_flits, and drain_seq takes these as proved.
chformal -assert -remove t:$check n:*h_seq_* n:*h_stall_* %u %d
chformal -assert2assume t:$check n:*h_seq_* %i
flatten
memory_map
opt -fast

[files]
../../rtl/include/euf_defs.vh
../../rtl/common/euf_fifo.v
../../rtl/common/euf_ram_sp.v
../../rtl/units/euf_ejc_bank.v
../../rtl/units/euf_seq.v
../checkers/euf_drain_chk.sv
euf_fml_drain_seq.sv
euf_fml_seq_dut.svh
