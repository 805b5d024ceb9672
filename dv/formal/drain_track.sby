[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D EUF_FORMAL -I . euf_fifo.v euf_ram_sp.v euf_ejc_bank.v euf_ejc.v euf_seq.v euf_drain_chk.sv euf_fml_drain.sv --top euf_fml_drain
prep -top euf_fml_drain
setundef -undriven -anyseq w:*pick
# The release bound counts by rel_ready whatever drives it, so the sequencer's outputs are cut
# to free inputs, and its own bound is left out of these jobs.
cutpoint w:rel_ready w:rd_valid w:rd_cell w:rd_flit w:free_valid w:free_cells
chformal -remove t:$check n:*a_sequencer_frees %i
# Proves the tracked-round invariants. The table invariants are taken from drain_table.
chformal -assert2assume t:$check n:*h_order_* n:*h_last_idx n:*h_open_last n:*h_valid_in_order n:*h_entry_rnd n:*h_entry_stamp n:*h_entry_group n:*h_entry_closed n:*h_entry_open_timer %u %u %u %u %u %u %u %u %i
chformal -remove t:$check n:*h_entry_timer_hold n:*h_trk_timer n:*h_open_blocks n:*h_older_* n:*h_alloc_left n:*a_release_after_drain n:*a_blocks_once n:*h_wait_* %u %u %u %u %u %u %u %i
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
