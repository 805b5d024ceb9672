[options]
mode prove
depth 3

[engines prove]
smtbmc bitwuzla

# A deliberate test bug runs as a bounded check. The beat account fails first, so the check goes
# on past it until the bound itself fails.
[engines bmc]
smtbmc --keep-going yices

[script]
read_slang -D EUF_FORMAL -I . euf_fifo.v euf_ram_sp.v euf_ejc_bank.v euf_seq.v euf_drain_chk.sv euf_fml_drain_seq.sv --top euf_fml_drain_seq
prep -top euf_fml_drain_seq
setundef -undriven -anyseq w:*pick
# Proves the sequencer's own bound alone, with the beat account of the skid buffer and the
# emitter. The round inputs are idle, so the other checks of the drain checker have nothing to
# track. The flit bookkeeping and the starved cycles are taken from drain_seq_flits and
# drain_seq_stalls.
chformal -remove t:$check n:*a_release_after_drain n:*a_blocks_once %u %i
chformal -assert2assume t:$check n:*h_seq_* n:*h_stall_* %u %i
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
