[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I . euf_fifo.v euf_ram_sp.v euf_ejc_bank.v euf_seq.v euf_drain_chk.sv euf_fml_drain_seq.sv --top euf_fml_drain_seq
prep -top euf_fml_drain_seq
setundef -undriven -anyseq w:*pick
# Proves the sequencer's flit bookkeeping (h_seq_*), which the other two drain_seq jobs take as
# proved. Every other assertion of the harness is left to those jobs.
chformal -assert -remove t:$check n:*h_seq_* %d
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
