# Made by sample_once_jobs.py, which holds the group table.
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I . euf_fifo.v euf_fml_track_ram.v euf_ejc_bank.v euf_ejc.v euf_ejc_track_chk.sv euf_fml_sample_ejc.sv --top euf_fml_sample_ejc
prep -top euf_fml_sample_ejc
flatten
# The tracked cell and the word the bank models keep are free constants, and the banks return
# any value at other addresses.
setundef -undriven -anyconst w:trk_src w:trk_j w:trk_flit w:trk_bit w:ram_addr
connect -set u_ejc.u_bank.g_bank[0].u_ram.track_addr ram_addr
connect -set u_ejc.u_bank.g_bank[1].u_ram.track_addr ram_addr
connect -set u_ejc.u_bank.g_bank[2].u_ram.track_addr ram_addr
connect -set u_ejc.u_bank.g_bank[3].u_ram.track_addr ram_addr
setundef -undriven -anyseq w:*other_data
# The drain timers decide only when a block leaves, so expiry is a free input here.
cutpoint w:u_ejc.block_expired
# The checker's environment: the sequencer's free bound, proved in sample_seq, and the single
# arrival of the tracked cell, checked in simulation only.
chformal -assert2assume t:$check n:*a_env_* %i
# Proves h_tail_pipe0, with every other assertion assumed one cycle late.
chformal -assert -delay 1 t:$check n:*h_tail_pipe0 %d
chformal -assert -assert2assume t:$check n:*h_tail_pipe0 %d
memory_map
opt -fast

[files]
../../rtl/include/euf_defs.vh
../../rtl/common/euf_fifo.v
euf_fml_track_ram.v
../../rtl/units/euf_ejc_bank.v
../../rtl/units/euf_ejc.v
../checkers/euf_ejc_track_chk.sv
euf_fml_sample_ejc.sv
