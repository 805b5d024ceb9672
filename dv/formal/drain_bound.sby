[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I . euf_fifo.v euf_ram_sp.v euf_ejc_bank.v euf_ejc.v euf_seq.v euf_drain_chk.sv euf_fml_drain.sv --top euf_fml_drain
prep -top euf_fml_drain
setundef -undriven -anyseq w:*pick
# The release bound counts by rel_ready whatever drives it, so the sequencer's outputs are cut
# to free inputs, and its own bound is left out of this job.
cutpoint euf_fml_drain/u_seq
chformal -remove t:$check n:*a_sequencer_frees %i
flatten
memory_map
opt -fast

[files]
../../rtl/include/euf_defs.vh
../../rtl/common/euf_fifo.v
../../rtl/common/euf_ram_sp.v
../../rtl/units/euf_ejc_bank.v
../../rtl/units/euf_ejc.v
../../rtl/units/euf_seq.v
../checkers/euf_drain_chk.sv
euf_fml_drain.sv
