# Eufaula-CT

Release 1.0 (ID register 0x45554610).

Eufaula-CT is a 16-port corner-turn cell fabric for the correlator ASIC of a large-N radio
array. It takes channelized samples from 16 F-engine links in time order and delivers them to
16 X-engine links in channel order, for 128 dual-polarization antennas at 8+8 bits over 200 MHz
or 4+4 bits over 400 MHz. A 4x4 mesh of tiles moves the samples in cells under a deterministic
all-to-all schedule, and a one-bit-per-tile notification mesh gives every tile the same global
order.

```
            APB4 ──► euf_csr ──── configuration bus ─────────────┐
                        │ VN1 register access                    │
   F-engine 0 ──► ┌─────┴──────┐   ┌────────────┐                │
                  │ tile 0     │◄─►│ tile 1     │◄─► ...         │
   X-engine 0 ◄── │ ing  stg   │   │            │                │
                  │ inj  rtr   │   └─────▲──────┘                │
                  │ ejc  seq   │         │                       │
                  │ mode ntf   │   ┌─────▼──────┐                │
                  └─────▲──────┘   │ tile 5     │  4 x 4 mesh ◄──┘
                        │          └────────────┘
                        ▼  data links (VN0, VN1) and notification links
```

Each tile holds one ingress and one egress port:

| unit | job |
| --- | --- |
| euf_ing | frame header check, timestamp sequence, link-down timer, beat packing |
| euf_stg | 64 KB skew buffer of 32 groups, barrier bits, position recycling |
| euf_inj | 16-slot TDM schedule, cell packetizing, VN0 and VN1 injection |
| euf_rtr | 5-port router, XY routing, two virtual networks, credits, 3-stage pipeline with lookahead bypass |
| euf_ntf | notification node, OR-broadcast over an 8-cycle window |
| euf_mode | slot and round counters, barrier decision, release pointer, commit and halt |
| euf_ejc | 8 KB reorder ring, in-order release, drain bound and masking |
| euf_seq | egress blocks: header and time-major antenna vectors under backpressure |
| euf_pwr | clock enables of the tile's units from the running mode and their occupancy |
| euf_tgt | tile register window and statistics counters |
| euf_csr | APB4 registers, commit and halt control, interrupt |

## Ports and modes

| port | width | use |
| --- | --- | --- |
| `s_axis_*` | 16 x 128-bit AXI4-Stream | F-engine links, 8 antennas x 2 pol per port, spectra in channel order behind a 64-bit timestamp header |
| `m_axis_*` | 16 x 128-bit AXI4-Stream | X-engine links, per channel block one header beat (channel, timestamp, 16-bit source-valid mask) then T time samples of 128 antennas x 2 pol |
| `s_apb_*`, `irq` | APB4, 32 bits, one level interrupt | configuration, commit and halt, statistics, tile windows |
| `clk`, `rst_n`, `test_en` | 1 each | one 425 MHz clock, synchronous reset, clock-gate override |

`s_axis_tready` stays high whenever the block is out of reset, so data it cannot keep is
dropped and counted. The run-time modes are committed between rounds without reset, at the
same round boundary at every tile:

- sample format 8+8 (T = 4) or 4+4 (T = 8);
- 16, 8 or 4 active sources;
- 16 or 8 egress ports;
- 1,024 to 8,192 channels per spectrum, in steps of 512;
- the 16-slot schedule table of every tile, loaded through a shadow copy.

`doc/interface.rst` specifies every port, format, register, error case and ordering rule.

## Features

- Ingress header checks, timestamp alignment to the global round, gap, duplicate and late
  group detection, and a link-down timer. The AXI inputs land on flops of the free-running
  clock.
- A 64 KB skew buffer per port (32 groups of 16 channels) that absorbs 4,096 cycles of
  F-engine skew and drops late or overflowing groups with counters.
- A deterministic TDM all-to-all schedule with a shadow table, and a reference schedule as the
  reset value at 4x4.
- A 5-port router with XY routing, two virtual networks (VN0 data, VN1 control and counter
  reads), credit flow control, a 3-stage pipeline and lookahead bypass.
- A one-bit-per-tile OR-broadcast notification mesh with a fixed 8-cycle window, which gives
  every tile the same round-done vector, commit and halt.
- A reorder buffer per egress that releases in channel order, or after the programmable drain
  bound with the missing sources zero-filled and masked.
- Clock enables per unit from the running mode and occupancy, router buffer gating and operand
  isolation of idle datapaths.
- Statistics (cells, flit-hops, bypassed flit-hops, late, dropped, masked) per tile through
  the tile windows, and one interrupt.

## Documents

- `doc/interface.rst`: ports, formats, registers, error cases and ordering rules (the specification).
- `doc/architecture.rst`: the microarchitecture and its budgets.
- `doc/design_review.rst`: faults found in the plan and in later reworks, their fixes and the tests that cover them.
- `doc/models.rst`: the protocol models and what they found.
- `doc/verification.rst`: the test plan, coverage, formal proofs and mutants.
- `sw/euf_regs.h`: the register header for software.
- `syn/README.rst`: the synthesis and layout constraints, budgets, macro mapping and results.
- `tools/README.rst`: which tool runs each step, and their versions.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make -j$(nproc) -k lint test elab && make mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 4x4 and 2x2 builds |
| `make test` | unit benches and top-level tests in the simulator, with assertions on |
| `make elab` | synthesis lint of the whole design: no latch outside the clock gate, no loop, no undriven or multiply driven net |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on its own copy of the tree |
| `make fcov` | the functional coverage bins merged over the logs of `make test` (outside CI) |
| `make coverage` | every test of `make test` again in Verilator with line and branch coverage, figures per unit (outside CI) |
| `make formal` | the SymbiYosys jobs on the 2x2 array (outside CI) |
| `make model` | the Murphi protocol models (outside CI, needs the `rumur` package) |
| `make synth` | synthesis of the full 4x4 array at the slow corner of ASAP7 (outside CI, 10 to 16 minutes, 7 GB) |
| `make pnr` | synthesis and layout of one interior tile to GDS at the WC and BC corners (outside CI, about 25 minutes on four cores) |
| `make gates` | equivalence of the synthesized and routed tile netlists with the RTL, and the end-to-end test with the routed tile in the array (outside CI, after `make pnr`) |

## Measured results

Each figure comes from `make test` (the test named) on the 4x4 array at 425 MHz simulated
time. The figures were measured again after the staging and ingress rework.

| target | requirement | measured | test |
| --- | --- | --- | --- |
| 1, throughput, 8+8 | 51.2 Gb/s per port, tready never low, nothing lost over 50,000 cycles | 51.20 Gb/s in and 51.59 Gb/s out per port, tready low in 0 cycles, 0 blocks lost, 136.2 cycles per round | top_target1_ref |
| 1, throughput, 4+4 | as above | as above | top_target1_44_ref |
| 1, rotation schedule | as above | as above | top_target1, top_target1_44 |
| 2, cell latency | at most 64 cycles at full load | 15 cycles worst, 7.8 mean over 43,857 cells (rotation schedule: 55 worst, 15.3 mean) | top_target2_ref, top_target2 |
| 2, notification | at most 8 cycles | 8 cycles by construction; every tile took the OR of every tile's own bits in all 4,986 windows checked | top_target2_ref |
| 3, bypass | at least 70% of VN0 flit-hops at full load | 98.1% (1,637,267 of 1,668,434 VN0 flit-hops over 50,000 cycles), in 8+8 and 4+4 | top_target3_bypass, top_target3_bypass_44 |
| 3, idle tiles | staging, ejector and sequencer enables of idle tiles low in at least 99% of cycles in 8-source mode | enables of tiles 8 to 15 high in 0 of 50,000 cycles (ejector, sequencer) and 1 of 50,000 (staging: the one edge that brings its pointer-jump judgement up to date as the pointer leaves the loaded frame), no RAM input or wide register of theirs moved | top_target3_idle |
| 4, skew | 4,096 cycles absorbed without loss | 4,096 cycles between ports 0 to 7 and 8 to 15 at full rate, 0 of 3,072 groups lost; one group past the window loses exactly group 0 of each late port, counted once as LATE | top_target4_skew, top_skew_past |

The reference schedule (`sw/euf_ref_sched.h`, made by `sw/gen_ref_sched.py`) is the reset value
of every schedule table at 4x4. The rotation schedule also meets targets 1 and 2. The
8-source, 8-egress mode runs on a variant schedule made by the same generator.

## Implementation

The full 4x4 array is synthesized whole. It is too large for the layout flow in one piece, so
`make pnr` lays out one tile, the unit that the array repeats: tile 5 (X=1, Y=1) with 64 KB of
staging, from the same config and the tile's own SDC. `syn/README.rst` gives the budgets, the
paths and the full tables. The figures below are of the RTL before the staging fixes of release
1.0 (arrivals after a pointer move, the jump judgement with the clock off). On the fixed RTL
only `make tile-synth` was run again: worst setup slack +195.9 ps at the slow corner with ideal
clocks (the router, as before), no failing endpoint and no staging or ingress endpoint within
235 ps. `make synth`, `make pnr` and `make gates` were not run again.

| item | result | target |
| --- | --- | --- |
| array cells | 2,144,076 (560,233 registers), 774,231 um2 with 192 SRAM macros | `make synth` |
| array worst setup slack, slow corner, ideal clocks | +114.9 ps, no failing endpoint | `make synth` |
| tile die | 361.51 x 361.51 um, 41.8% utilization, 185,185 cells, 12 macros | `make pnr` |
| tile setup slack at WC, hold slack at BC | +122.5 ps, +11.5 ps | `make pnr` |
| tile router DRC and antenna violations | 0 and 0 | `make pnr` |
| tile netlists against the RTL | synthesized and routed netlists proved equivalent | `make gates` |
| gate-level test | routed tile 5 in the 4x4 array, started from unknown values: 3,072 blocks matched, 355 checks passed, no unknown control output and no difference to the RTL tile in 31,190 cycles | `make gates` |

## Verification

| check | result | target |
| --- | --- | --- |
| tests | 120 unit and top-level tests; the 108 of the previous run all passed in a CI run on a fresh clone, and the 12 staging cases of `dv/tests/suite_stg_gap.mk` were added with the staging fixes of release 1.0 | `make test` |
| mutants | 39 deliberate test bugs: 38 killed by their tests, 1 (M02) waived as proved equivalent (M15 left the table with the staging fixes, its line gone; of the others, the 15 rows on the ingress and staging were run again on the fixed RTL, all killed) | `make mutants` |
| functional coverage | 88 of 88 bins hit over one run of the suite (`doc/verification.rst`, section Functional coverage) | `make fcov` |
| line and branch coverage | at least 95% of lines and branches in every unit with points, over the 93 runs of 96 that passed in Verilator on the previous release's RTL; every point not reached there now has a test or an exclusion (table below) | `make coverage` |
| formal, order | proved unbounded by k-induction on the RTL as released (same notification vector at every tile in every decision phase, same active configuration and round) | `make formal` |
| formal, credits | not decided: the base case holds to 8 steps, and the induction fails on a helper invariant of the injector's queue pointers | `make formal` |
| formal, drain bound | proved unbounded by k-induction on the egress side of one tile (ejector and sequencer) under listed assumptions, each asserted in every top-level test; the sequencer's own bound and the whole-array check are open | `make formal` |
| formal, sample once | not decided: the bit-level bounded check of 280 cycles on the 2x2 array reaches cycle 58 within the 1,800 s limit, short of the first block at about cycle 250; its SVA twin runs in every top-level test | `make formal` |
| protocol models | the barrier model passes its six scenarios and the router model passes with the hold of buffered heads, and the rejected rules of both show their counterexamples | `make model` |

The line and branch figures below come from a `make coverage` run on the RTL of the previous
release with the staging unsplit, which ran all 96 tests then in the suite in Verilator (unit
benches, smoke tests, 2x2 and 4x4 top-level tests) and merged the 93 that passed. Its 19 lines
and branches not reached, all in the ingress and staging, have since got tests
(`dv/tests/suite_cov.mk`) or rows in the exclusion table of `doc/verification.rst` (section
Coverage). On the RTL as released only the 13 staging-bench tests were run again in Verilator:
they reach 100% of the ingress lines and 98.7% of its branches, and with the exclusions 100% of
the staging lines (394) and 98.3% of its branches (177 of 180). The full run was not repeated on
the RTL as released.

| Unit | Lines | Branches | Lines, with exclusions | Branches, with exclusions |
|---|---|---|---|---|
| euf_ing | 100.0% (233/233) | 98.7% (75/76) | 100.0% (233/233) | 98.7% (75/76) |
| euf_stg | 97.7% (386/395) | 95.4% (185/194) | 97.7% (386/395) | 95.4% (185/194) |
| euf_inj | 100.0% (239/239) | 100.0% (102/102) | 100.0% (239/239) | 100.0% (102/102) |
| euf_rtr | 100.0% (210/210) | 100.0% (80/80) | 100.0% (210/210) | 100.0% (80/80) |
| euf_ntf | 100.0% (12/12) | 100.0% (2/2) | 100.0% (12/12) | 100.0% (2/2) |
| euf_ejc | 100.0% (182/182) | 100.0% (74/74) | 100.0% (182/182) | 100.0% (74/74) |
| euf_seq | 100.0% (113/113) | 100.0% (40/40) | 100.0% (113/113) | 100.0% (40/40) |
| euf_mode | 100.0% (133/133) | 100.0% (40/40) | 100.0% (133/133) | 100.0% (40/40) |
| euf_pwr | 100.0% (10/10) | 100.0% (4/4) | 100.0% (10/10) | 100.0% (4/4) |
| euf_csr | 100.0% (205/205) | 100.0% (60/60) | 100.0% (205/205) | 100.0% (60/60) |
| euf_tgt | 100.0% (88/88) | 100.0% (16/16) | 100.0% (88/88) | 100.0% (16/16) |
| euf_tile | 100.0% (5/5) | 100.0% (2/2) | 100.0% (5/5) | 100.0% (2/2) |
| euf_top | no points | no points | no points | no points |
| common | 100.0% (62/62) | 100.0% (28/28) | 100.0% (62/62) | 100.0% (28/28) |

## Known issues

- `make synth` meets 425 MHz with ideal clocks and wires estimated by fan-out, with +114.9 ps
  of slack. The figures of this flow have moved by more than 150 ps between runs of similar
  RTL, and the whole array is not laid out, so the margin after layout is not known.
- `make formal` fails, and it is not part of CI. The order job and the five drain-bound jobs
  pass. The credits job is not decided (the induction fails on a helper, `queue_pointers`, and
  one run takes about 43 minutes here), and the sample-once job, a bit-level bounded check of
  280 cycles on the full 2x2 array, reaches cycle 58 within its 1,800 s limit. Its deliberate
  test bug F2 is therefore shown caught only by the SVA twin in simulation. The drain bound is
  proved on one tile's egress side, not on the whole array, and the sequencer's part of it
  (`a_sequencer_frees`) is not proved. The formal environments are reduced (one configuration,
  no halt or second commit, zero data besides the tracked sample), as `doc/verification.rst`
  lists. This is the second attempt at these proofs, and the misses stand at these figures.
- `make coverage` was run in full only on the previous release's RTL, where `top_commit_add`
  stopped on the staging `a_select` assertion (refined since, as in the simulator, but not run
  again in Verilator) and `top_dead_midcell` failed its round check with Verilator's random
  skew. A whole run within 60 minutes on eight free cores was not shown. Three staging arms that
  no run from reset reaches are counted as reached by the random-start tests and are not
  excluded, and Verilator puts no point on a continuous assignment, so logic written that way is
  not measured.
- Layout, equivalence checking and the gate-level test cover one tile, not the whole array.
  The equivalence proofs let an unknown of the RTL stand for any value, so they say nothing
  about a read past the three entries of the injector's tables.
- The tile-window bound of 256 cycles is shown by construction only for a stalled fabric. At
  full load it rests on round-robin arbitration and on measurement. The top checker asserts it
  on every tile-window access, and top_window_reads measured 37 cycles worst over 1,317 reads
  at full load with random X-engines.
- No run-time mode routes VN0 through an idle tile, because XY routing keeps every cell in
  rows 0 and 1 whenever tiles are idle. A gated router buffer woken by data is therefore tested
  at the router bench (rtr_gate_wake), and at the top only VN1 reads and schedule writes cross
  gated routers (top_power_wake).
- The commit walk through 8,192 channels (top_mode_walk_wide) runs at 2x2 with one source in
  its wide frames, because a frame of 8,192 channels lasts 69,633 cycles. The 4x4 walks use
  1,024 and 1,536 channels.
- The drain checker would flag a correct design after a commit that lowers DRAIN, because an
  older round can hold a newer one back. No test lowers DRAIN.
- Mutant M48 is caught only by the staging checker's view assertion, and M41 only with a
  reset of one cycle.
- At 2x2 with half the egress ports and all sources the ejector holds rounds back (about 270
  cycles per round), as the specification expects for that combination.
- `make model` takes about ten minutes in all, although each single run stays under five.
- The CI command took 53 minutes on a fresh clone on this 8-core machine (45 for lint, test
  and elab, 8 for the mutants), while a layout ran beside it, against an aim of ten minutes for
  the first three and of 60 minutes in all. The full-size tests dominate, and a 2-core machine
  would need several times as long.
