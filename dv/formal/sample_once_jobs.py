#!/usr/bin/env python3
"""Write the job files of the ejector link, sample_once*.sby, from one script and a group table.

Every job reads the same harness and proves one group of its assertions. Every other assertion
of the harness is assumed one cycle late, so each job shows that its group holds in a cycle
whenever the whole set held in the cycle before. With every group proved and every base case
passed, the whole set holds in every cycle. Together the jobs decide what one job over the
whole set did not.
"""
import pathlib
import re
import sys

HERE = pathlib.Path(__file__).resolve().parent

SCRIPT = """\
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
# {what}
chformal -assert -delay 1 {others}
chformal -assert -assert2assume {others}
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
"""

# GROUPS
# Job name, what it proves, and its assertions. A group larger than these made the induction
# step of yices run for minutes, so most helpers have a job of their own.
GROUPS = [
    ("sample_once", "the link contract", "a_ejc_place a_ejc_mask a_ejc_counted a_ejc_ring_word"),
    ("sample_once_table", "the round table, the order queue, the head block and the ring chain",
     "h_order_run h_valid_in_order h_entry_rnd h_entry_stamp h_entry_group h_order_count "
     "h_order_ptrs h_last_idx h_order_last h_rel_blk h_hd h_hd_ready h_hd_fill h_base_chain "
     "h_ring_head h_base_last h_next_base a_ejc_rel_contiguous"),
    ("sample_once_vc", "the cells under ejection and the write stage",
     "h_vc_open h_vc_count h_vc_closed_count h_w1 h_tail_live_valid"),
    ("sample_once_live", "the rounds of live cells and tails", "h_vc_live_round h_tail_live_round"),
    ("sample_once_word", "the tracked word and the mask",
     "h_w1_data h_w2_data h_w2_other h_word h_written h_trk_flit_written h_trk_recv_written "
     "h_tail_trk_written h_mask_written h_mask_seen h_mask_counted h_rd_hit h_rd_hit_armed"),
]
SINGLES = (
    "h_used h_span h_entry_order h_entry_room h_entry_ahead h_entry_last h_vc_live_region "
    "h_w2_region h_tail_live_region h_full_unreleased h_vc_other_cell h_vc_trk h_vc_trk_cell "
    "h_tail_other_cell h_tail_trk h_one_vc h_head_seen h_cell_done h_tail_once h_counted_seen "
    "h_tail_pipe0 h_tail_pipe1 h_trk_held h_trk_round h_trk_full h_trk_gone h_ahead "
    "h_rounds_after h_trk_stamp h_trk_src h_ram_addr"
).split()


def others(names):
    """Every assertion of the harness but the named ones, as a yosys selection."""
    pattern = " ".join("n:*" + name for name in names)
    unions = " %u" * (len(names) - 1)
    return f"t:$check {pattern}{unions} %d"


def check_cover(jobs):
    """Every assertion of the harness and checker, but the environment, is in exactly one job."""
    text = (HERE / "euf_fml_sample_ejc.sv").read_text()
    text += (HERE.parent / "checkers" / "euf_ejc_track_chk.sv").read_text()
    found = {name for name in re.findall(r"\b(\w+)\s*:\s*assert\b", text)
             if not name.startswith("a_env_")}
    listed = [name for _, _, names in jobs for name in names.split()]
    missing = sorted(found - set(listed))
    unknown = sorted(set(listed) - found)
    twice = sorted({name for name in listed if listed.count(name) > 1})
    if missing or unknown or twice:
        sys.exit(f"sample_once_jobs: missing {missing}, unknown {unknown}, listed twice {twice}")


def main():
    jobs = list(GROUPS)
    for name in SINGLES:
        jobs.append(("sample_once_" + name[2:], name, name))
    check_cover(jobs)
    for old in HERE.glob("sample_once*.sby"):
        old.unlink()
    for job, what, names in jobs:
        text = "# Made by sample_once_jobs.py, which holds the group table.\n" + SCRIPT.format(
            what=f"Proves {what}, with every other assertion assumed one cycle late.",
            others=others(names.split()))
        (HERE / f"{job}.sby").write_text(text)


if __name__ == "__main__":
    main()
