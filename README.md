# Eufaula-CT

Release 1.2 (ID register 0x45554612), with the beamformer port. On the RTL of commit e5442f5
the 4x4 array is synthesized with +78.2 ps of setup slack at 425 MHz (`make synth`), the 2x2
array is laid out and signed off at both corners with both its netlists equivalent to the RTL
and its gate-level test passing (`make pnr`, `make gates`), and targets 1 to 4 are met at 4x4,
targets 1 and 2 also at every offset of the densest beamformer comb (section Measured results).

Eufaula-CT is a 16-port corner-turn cell fabric for the correlator ASIC of a large-N radio
array. It takes channelized samples from 16 F-engine links in time order and delivers them to
16 X-engine links in channel order, for 128 dual-polarization antennas at 8+8 bits over 200 MHz
or 4+4 bits over 400 MHz. A 4x4 mesh of tiles moves the samples in cells under a deterministic
all-to-all schedule, and a one-bit-per-tile notification mesh gives every tile the same global
order. Every egress can flag channels hit by RFI, zero the flagged blocks and requantize 8+8
samples to 4+4. The routers can copy a comb of selected channels to a seventeenth egress port
for a beamformer, which never holds back the X-engine ports.

```
            APB4 ──► euf_csr ──── configuration bus ─────────────┐
                        │ VN1 register access                    │
   F-engine 0 ──► ┌─────┴──────┐   ┌────────────┐                │
                  │ tile 0     │◄─►│ tile 1     │◄─► ...         │
   X-engine 0 ◄── │ ing  stg   │   │            │                │
                  │ inj  rtr   │   └─────▲──────┘                │
                  │ ejc  seq   │         │                       │
                  │ rfi  rq    │         │                       │
                  │ mode ntf   │   ┌─────▼──────┐                │
                  └─────▲──────┘   │ tile 5     │  4 x 4 mesh ◄──┘
                        │          │ bf ejc seq ├──► beamformer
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
| euf_rfi | block power on the ejector's write side, channel table, RFI flag and gain of each block at its release |
| euf_requant | 8+8 to 4+4 requantization (gain, rounding, clamp) and zeroing of flagged blocks in the egress path |
| euf_pwr | clock enables of the tile's units from the running mode and their occupancy |
| euf_tgt | tile register window and statistics counters |
| euf_csr | APB4 registers, commit and halt control, interrupt |

At BF_TILE (tile 5 at 4x4, tile 1 at 2x2) the router has a sixth output, to a second ejector
and sequencer in their beamformer mode, which drive `m_axis_bf`.

## Ports and modes

| port | width | use |
| --- | --- | --- |
| `s_axis_*` | 16 x 128-bit AXI4-Stream | F-engine links, 8 antennas x 2 pol per port, spectra in channel order behind a 64-bit timestamp header |
| `m_axis_*` | 16 x 128-bit AXI4-Stream | X-engine links, per channel block one header beat (channel, timestamp, 16-bit source-valid mask, RFI flag and rq bits) then T time samples of 128 antennas x 2 pol |
| `m_axis_bf_*` | 1 x 128-bit AXI4-Stream | beamformer link, one block per round with a selected channel, in the X-engine block format with the bf header bit set |
| `s_apb_*`, `irq` | APB4, 32 bits, one level interrupt | configuration, commit and halt, statistics, tile windows |
| `clk`, `rst_n`, `test_en` | 1 each | one 425 MHz clock, synchronous reset, clock-gate override |

`s_axis_tready` stays high whenever the block is out of reset, so data it cannot keep is
dropped and counted. The run-time modes are committed between rounds without reset, at the
same round boundary at every tile:

- sample format 8+8 (T = 4) or 4+4 (T = 8);
- 16, 8 or 4 active sources;
- 16 or 8 egress ports;
- 1,024 to 8,192 channels per spectrum, in steps of 512;
- RFI detection, zeroing of flagged blocks and requantization to 4+4 (the rq, detect and zero
  bits of CTRL; rq needs 8+8 input);
- the beamformer selection: a comb of one channel in 32, 64, 128 or 256 over a channel range
  (BF_SEL and BF_RANGE);
- the 16-slot schedule table of every tile, loaded through a shadow copy.

The interface specification (`doc/interface.rst`) gives every port, format, register, error
case and ordering rule.

## Features

- Ingress header checks, timestamp alignment to the global round, gap, duplicate and late
  group detection, and a link-down timer. The AXI inputs land on flops of the free-running
  clock.
- A 64 KB skew buffer per port (32 groups of 16 channels) that absorbs 4,096 cycles of
  F-engine skew, judges every arrival against the pointer in force in its own cycle, and drops
  late or overflowing groups with one count each.
- A deterministic TDM all-to-all schedule with a shadow table, and a reference schedule as the
  reset value at 4x4.
- A 5-port router with XY routing, two virtual networks (VN0 data, VN1 control and counter
  reads), credit flow control, a 3-stage pipeline and lookahead bypass.
- A one-bit-per-tile OR-broadcast notification mesh with a fixed 8-cycle window, which gives
  every tile the same round-done vector, commit and halt.
- A reorder buffer per egress that releases in channel order, or after the programmable drain
  bound with the missing sources zero-filled and masked.
- RFI flagging per channel at every egress: the power of each block over its valid sources
  against a per-channel threshold, or a forced flag, from a channel table of 1,024 entries per
  tile at 4x4 (4,096 at 2x2) in an SRAM macro. Flagged blocks can be zeroed. 8+8 blocks can be
  requantized to 4+4 with a per-channel 4.12 gain, rounding half away from zero and a clamp to
  +/-7, which halves the egress rate. The header carries the flag and rq bits.
- Replication of selected channels to a beamformer port: the injector marks the cells of the
  round's selected channel, and a router forks such a cell in its input VC where the paths to
  its X-engine and to BF_TILE part, with one read position per branch. The beamformer ejector
  takes a slot at each selected round start or drops the whole block and counts it, tags its
  entries with the full round number, and never adds to BUSY, so a stalled beamformer loses
  only its own blocks.
- Clock enables per unit from the running mode and occupancy, router buffer gating and operand
  isolation of idle datapaths.
- Statistics (cells, flit-hops, bypassed flit-hops, late, dropped, masked, RFI detected,
  forced and clipped components, forks, beamformer blocks, drops and masked sources) per tile
  through the tile windows, and one interrupt.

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
make -j$(nproc) -k lint test elab mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 4x4 and 2x2 builds |
| `make test` | unit benches and top-level tests in the simulator, with assertions on; each bench is built once per set of build options and its tests run from that build, longest first |
| `make regress` | every test of the suite, the 4x4 forms of the tests that `make test` runs at 2x2 included (outside CI; Verification, section Test tiers) |
| `make test-times` | build and run times of the last `make test`, by test (outside CI) |
| `make test-order` | writes `dv/tests/times.tsv`, the longest-first order of `make test`, from those times (outside CI) |
| `make elab` | synthesis lint of the whole design: no latch outside the clock gate, no loop, no undriven or multiply driven net |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on its own copy of the tree against its fastest killing test; in one make with `make test` they take the job slots that the tests leave idle |
| `make fcov` | the functional coverage bins merged over the logs of `make test` (outside CI) |
| `make coverage` | every test of the suite again in Verilator with line and branch coverage, figures per unit (outside CI) |
| `make formal` | the SymbiYosys jobs on the 2x2 array (outside CI) |
| `make model` | the Murphi protocol models (outside CI, needs the `rumur` package) |
| `make synth` | synthesis of the full 4x4 array at the slow corner of ASAP7 (outside CI, 5 to 16 minutes, 7 to 9 GB) |
| `make synth-unit` | synthesis of one unit (`SYNTH_UNIT`, `SYNTH_UNIT_PARAMS`) under the array's constraints, for a first look at its paths (outside CI) |
| `make pnr-synth` | synthesis of the 2x2 array with 8 KB of staging for the layout, with the stages that equivalence checking needs (outside CI) |
| `make pnr` | synthesis and layout of the 2x2 array with 8 KB of staging to GDS at the WC and BC corners (outside CI, 25 to 55 minutes on four cores) |
| `make gates` | equivalence of the synthesized and routed 2x2 netlists with the RTL, and the end-to-end test at 2x2 on the routed netlist from unknown values (outside CI, after `make pnr`, 11 to 30 minutes, up to 12.3 GB; run it without `-j`) |

`.ci/run` passed on a fresh clone of commit 4f50dbb (the previous RTL) with an empty `HOME` on
six cores in 48.5 minutes, and its tests took 15,959 CPU seconds, so a run on two cores takes at
least 133 minutes (Known issues). It was not run to its end on the current tree before this
README was written.

## Measured results

Each figure comes from one run of the test named, with seed 1, at 425 MHz simulated time, on
the 4x4 array unless the name ends in `_2x2`. The figures of the reference and rotation
schedules and of the RFI units are from the RTL of commit b8085cc, and the router of commit
b59a3b5 gave the same figures or better (top_target2: 27 worst). Those marked `make regress`
ran by `make test TESTS=NAME`. The beamformer rows name their RTL below their table.

| target | requirement | measured | test |
| --- | --- | --- | --- |
| 1, throughput, 8+8 | 51.2 Gb/s per port, tready never low, nothing lost over 50,000 cycles | 51.20 Gb/s in and 51.59 Gb/s out per port, tready low in 0 cycles, 0 blocks lost, 136.2 cycles per round | top_target1_ref |
| 1, throughput, 4+4 | as above | as above | top_target1_44_ref |
| 1, rotation schedule | as above | as above | top_target1, top_target1_44 (make regress) |
| 2, cell latency | at most 64 cycles at full load | 15 cycles worst, 7.8 mean over 43,857 cells (rotation schedule: 31 worst, 12.1 mean over 43,879) | top_target2_ref, top_target2 (make regress) |
| 2, notification | at most 8 cycles | 8 cycles by construction; every tile took the OR of every tile's own bits in all 4,987 windows checked | top_target2_ref |
| 3, bypass | at least 70% of VN0 flit-hops at full load | 98.1% (1,637,835 of 1,668,782 VN0 flit-hops over 50,000 cycles), in 8+8 and 4+4 | top_target3_bypass, top_target3_bypass_44 |
| 3, idle tiles | staging, ejector and sequencer enables of idle tiles low in at least 99% of cycles in 8-source mode | enables of tiles 8 to 15 high in 0 of 50,000 cycles (ejector, sequencer) and 1 of 50,000 (staging: the one edge that brings its pointer-jump judgement up to date as the pointer leaves the loaded frame), no RAM input or wide register of theirs moved | top_target3_idle |
| 4, skew | 4,096 cycles absorbed without loss | 4,096 cycles between ports 0 to 7 and 8 to 15 at full rate with streams of whole frames, 0 of 3,072 groups lost; a port that stays more than the window behind loses every group that the pointer passes before the group arrives, each counted once as LATE (group 0 of each late port in top_skew_past, where the early ports pause for one group time before group 32) | top_target4_skew, top_skew_past (make regress) |

With the RFI units the same targets were measured with rq, detect and zero set (4x4, 50,000
cycles after 5,000 of warm-up):

| target | with | measured | test |
| --- | --- | --- | --- |
| 1, throughput | rq, detect and zero at 16 ports, 8+8 in, 4+4 out | tready low in 0 cycles, 51.20 Gb/s in per port, 25.96 Gb/s out at the slowest port (26.00 for blocks of 1 + 4S beats), 0 blocks lost, 8,192 blocks matched, 1,199 flagged and zeroed | top_rfi_target1 |
| 1, throughput | detect alone, 8+8 | tready low in 0 cycles, 51.20 Gb/s in and 51.59 Gb/s out per port, 0 blocks lost | top_rfi_target1_detect |
| 1, throughput | detect alone, 4+4 | tready low in 0 cycles, 51.20 Gb/s in and 51.59 Gb/s out per port, 0 blocks lost | top_rfi_target1_detect_44 |
| 2, cell latency | rq and detect, and without the RFI bits on the same skew | 15 cycles worst and 7.8 mean in both runs | top_rfi_target2 |
| 2, egress latency | release to header valid into an idle port, as the specification states | 6 cycles at 8+8 with and without rq, 9 at 4+4 with 4 sources, 11 at 4+4 with 8 and 16 sources, every block | top_rfi_latency, top_rfi_latency_s8, top_rfi_latency_s16 |
| 3, idle tiles | 8 sources, 8 egress ports, rq and detect | staging, ejector, sequencer, power detector and requantizer enables of tiles 8 to 15 high in 0.00% of 50,000 cycles each | top_rfi_target3_idle |

With the beamformer port on, at the densest selection (L = 32 over the whole band), the same
targets were measured with a beamformer that never stalls, at every offset of the comb:

| target | with | measured | test |
| --- | --- | --- | --- |
| 1, throughput | 8+8 with rq and detect on the X-engine ports, offset 5, 50,000 cycles | tready low in 0 cycles, 51.20 Gb/s in per port, 25.96 Gb/s out per X-engine port worst (26.00 expected), 8,192 blocks matched, 0 lost; beamformer 25.77 Gb/s (25.80 for one 129-beat block per two groups), 256 blocks matched, 0 dropped | top_bf_target1 |
| 1, throughput | 4+4, offset 5 | as above, 51.59 Gb/s out per X-engine port worst, beamformer 25.78 Gb/s | top_bf_target1_44 |
| 1, offsets 6 and 22 | 8+8 with rq and detect at 6, 4+4 at 22 | 136.02 cycles per round (366 rounds of 136 cycles and one of 144) against a group delivered every 136.02; X-engine ports 25.96 and 51.59 Gb/s worst, beamformer 25.77 and 25.82 Gb/s, tready low in 0 cycles, 0 blocks lost or dropped | top_bf_target1_o6, top_bf_target1_44_o22 (make regress) |
| 1, every offset | 8+8 with rq and detect, and 4+4, 7,072 cycles an offset | 136.00 cycles per round at every offset, every round 136 cycles; X-engine ports 26.00 Gb/s (8+8) and 51.60 (4+4) at every offset against 26.00 and 51.60, beamformer 25.80 at every offset, tready low in 0 cycles, 1,024 beamformer blocks matched, 0 dropped | top_bf_sweep, top_bf_sweep_44 (make regress) |
| 2, latency | cells and copies, 8+8 with rq and detect, offset 5, 50,000 cycles | cells 15 cycles worst (7.9 mean over 94,109), copies 11 worst (9.0 mean over 2,944), every cell and copy of the run measured, 10,557 notification windows with no disagreement | top_bf_target2 |
| 2, offset 2 | as above | cells 26 cycles worst (8.3 mean), copies 26 (16.4 mean) | top_bf_target2_o2 |
| 2, offsets 0, 6, 10 (8+8) and 16, 18, 22, 26 (4+4) | as above, 50,000 cycles each | cells 36, 28 and 21 cycles worst and copies 31, 29 and 26 at offsets 0, 6 and 10, and the same at 16, 22 and 26; cells and copies 26 at 18 (Known issues on offsets 6 and 22) | top_bf_target2_o0 and the six others (make regress) |
| 2, every offset | both formats, over every cycle of the sweep | cells 52 cycles worst and copies 44, both at offset 3, 524,288 cells and 16,384 copies measured | top_bf_sweep, top_bf_sweep_44 (make regress) |
| 3, bypass | 8+8, offset 5 | 96.4% of VN0 flit-hops (1,622,944 of 1,683,665); the beamformer output took the bypass for 0 of its 14,686 flit-hops (Known issues) | top_bf_target3 |
| 3, idle tiles | 8 sources, beamformer on | staging, ejector and sequencer enables of tiles 8 to 15 high in 0.00% of 50,000 cycles | top_bf_target3 |
| stall | 6,000-cycle beamformer stall at S = 16 and S = 8 | X-engine ports 4,096 blocks matched, 0 missing; beamformer 109 and 112 blocks matched, 19 and 16 dropped, each counted once at its round start | top_bf_stall |
| 1 and 2, every offset at 2x2 | 8+8 with rq and 4+4 | 136.00 cycles per round at every offset, targets 1 and 2 met | top_bf_sweep_2x2 (make regress), top_bf_sweep_44_2x2 |

The sweeps measure the round time as the mean interval between round starts over whole pairs
of rounds, and every round of the sweeps took 136 cycles. The beamformer rows come from the
RTL of commit e5442f5: the sweeps, offsets 0, 6, 10, 16, 18, 22 and 26 and the offset 6 and 22
rows of target 1 by `make test TIER=regress TESTS=...`, and offset 2 by the same test on a copy
of that RTL. The other beamformer rows were last measured on the router of commit b59a3b5,
where they gave these figures, and `make test` runs them again.

The reference schedule (`sw/euf_ref_sched.h`, made by `sw/gen_ref_sched.py`) is the reset value
of every schedule table at 4x4. The rotation schedule also meets targets 1 and 2. The
8-source, 8-egress mode runs on a variant schedule made by the same generator.

## Implementation

The full 4x4 array is synthesized whole (`make synth`). The layout flow takes the 2x2 array
(`MESH_X` = `MESH_Y` = 2, four ports) with 8 KB of staging per port (`rtl/euf_top_2x2.f`) from
the same `syn/config.mk` and `syn/euf_top.sdc`, at 425 MHz with the WC and BC corners. The ports
are budgeted against the clock as the chip around the array delivers it, one clock tree after
the clock port, and the layout times them from the arrival of its own tree. The synthesis notes
(`syn/README.rst`) give the budgets, the constraints with the reason for every exception, and
the full tables.

The figures below are of the RTL of commit e5442f5, release 1.2 with the beamformer port, the
ingress's high water in the layout term of the nack window (Design review, row S-19) and the
router's head classes, top-class SA-I priority, VN1 rank, hold of forking cells and priority
move at VN1 grants (rows B-8 to B-13). The layout is judged by the sign-off rule of the
synthesis notes (section Layout), setup and hold at both corners. Each figure is from one
run, and the layout is a full run from the netlist, with no ECO or metal-change script.

| item | result | target |
| --- | --- | --- |
| 4x4 array cells | 2,864,312 (655,318 registers), 925,434 um2 with 212 SRAM macros | `make synth` |
| 4x4 array worst setup slack, slow corner, ideal clocks | +78.2 ps (the ingress cell register to the staging's slot map), no failing endpoint; tile target +78.8 ps, router +95.5 ps | `make synth` |
| paths from an input port to an output port | 0 in the 4x4 synthesis, 0 in the 2x2 synthesis, and 0 at WC and 0 at BC in the routed 2x2 array | `make synth`, `make pnr` |
| 2x2 synthesis | 726,572 cells (166,503 registers), 36 SRAM macros, -20.1 ps with ideal clocks (router), which the layout judges | `make pnr-synth` |
| 2x2 die | 685.81 x 685.81 um, 41.9% utilization, 852,698 cells, 24,218 hold buffers | `make pnr` |
| 2x2 setup slack at WC and at BC | +302.3 ps (a requantizer output register to its port; +346.9 ps to a flop, an APB strobe input to the beamformer range register), +703.9 ps | `make pnr` |
| 2x2 hold slack at WC and at BC | +37.5 ps, +19.8 ps (staging write buffer to its macro; outputs +22.4 ps) | `make pnr` |
| 2x2 power at WC | 139.0 mW | `make pnr` |
| unrouted nets, router DRC and antenna violations | 0, 0 and 0 | `make pnr` |
| 2x2 netlists against the RTL | the synthesized and the routed 2x2 netlists each equivalent to the RTL as a whole array (36 macros compared at their pins) | `make gates` |
| gate-level test | routed 2x2 array, `top_e2e` from unknown values: 3,072 blocks matched, 120 checks passed, no unknown control output and no difference to the RTL in 28,998 cycles | `make gates` |

## Verification

| check | result | target |
| --- | --- | --- |
| tests | `make test` runs 254 unit and top-level tests: every unit bench test, the top-level tests at the smallest array that shows their purpose, and every target at 4x4 with its full window. `make regress` adds the 52 tests that run only there, 306 in all. Two tests of `make test` are known failures, rtr_queue_mixed_both and top_link_down_short_2x2 (Known issues). On the RTL of commit e5442f5, 27 of the regress-only tests (the 4x4 sweeps and target windows, the nack, stream, mode, reset, RFI and skew tests) passed by `make test TIER=regress TESTS=...`; the other 25 were not run on it. `make test` was not run as a whole on this RTL before this README was written; the CI run of the submission runs it | `make test`, `make regress` |
| mutants | 61 deliberate test bugs in the table, each run against its fastest killing test. M72 left the table because its line is gone, M68 moved to the SA-O advance term, and M77 to M84 are placed on the router's head class, class bounds, top-class priority, VN1 rank, hold end and priority move at VN1 grants and on the ingress high water, each killed by `make mutants MUTANT_IDS=...` on the RTL of commit 050b27d or c43e09c. The whole table runs in CI; no row is waived, and no row is drawn on the beamformer's lines yet | `make mutants` |
| functional coverage | 163 of 164 bins over the logs of every test of the suite on commit 4f50dbb (the CI run of `make test` and the regress-only run, merged with `TIER=regress` and `FCOV_LOGS`), 157 over those of `make test` alone; the missed bin is rtr_vn1 vn0_output_blocked (Known issues) | `make fcov` |
| line and branch coverage | 100% of lines and branches in every unit with the exclusions, euf_rfi and euf_requant included, on the RTL of commit b465062 (table below), over the 205 of the suite's 212 tests that passed in Verilator there. The later RTL (the staging's start terms, the power detector's written bits, the requantizer's gain, the beamformer port, the ingress's far term and the router's SA-I hold and SA-O ranks) was not measured (Known issues) | `make coverage` |
| formal, order | proved unbounded by k-induction on the RTL of this release (same notification vector at every tile in every decision phase, same active configuration and round), 325 s on the RTL of commit b8085cc | `make formal` |
| formal, credits | proved by units and links on the 2x2 build by k-induction: the link contract at every injector, ejector, tile target and router and at the control block, flit conservation inside each router, and the VN1 response sinks at the local output of every tile (credits_rsp); the eight router jobs on the RTL of commit 5775aba (two later router changes, the source of the priority move at VN1 grants and the SA-I order of a forking cell's second branch, were not proved by them), credits_rsp on that of commit b8085cc and the others on that of commit 0d343ec, whose other units are the same (Verification, section Formal proofs) | `make formal` |
| formal, switch allocation | sa_rtr00 proved unbounded by k-induction at depth 2 on the router at (0, 0) without forks, on the RTL of commit e5442f5 (888 s on one loaded core): the SA-I hold stays on an open cell, SA-O ranks are thermometer codes and no requester outranks its grantee, each pick ranks with the class of its wait from arrival, and a head alone at its output and input is granted within 2 cycles; its test bugs FR3 to FR7 caught on the RTL of commit 5775aba | `make formal` |
| formal, staging gating | stg_gate proved unbounded by k-induction (6 s, run alone) with the staging's clock enable free in every cycle without a wake: start terms, start readiness with the clock open, the wait for a first cell and the pointer-jump judgement; its test bugs FG1 to FG3 caught | `make formal` |
| formal, drain bound | the ejector's release bound proved unbounded on one tile's egress side by five k-induction jobs with DRAIN free in every cycle and every other assumption asserted in every top-level test; the sequencer's own bound proved unbounded by three k-induction jobs (drain_seq_flits, drain_seq_stalls and drain_seq); the whole-array bound composed in Verification, section Formal proofs | `make formal` |
| formal, sample once | unit contracts, one tracked item per unit, proved unbounded by k-induction: the ingress link with the word stream that the staging assumes, the round starts and pointer rules of the mode unit, and the router link at every router on the RTL of commit 5775aba; the staging's read answers and cell link, the injector link at every tile and the sequencer link on that of commit 0d343ec; two pointer rules of the cell link are left to simulation and reading; the ejector link split into 36 jobs with the other assertions assumed one cycle late, its contract (sample_once) and 32 of its 35 helper jobs proved, 3 helper jobs not decided (Known issues); the contract checkers run in every top-level test | `make formal` |
| protocol models | the barrier model passes its six scenarios and the router model passes with the hold of buffered heads. The forking router of the beamformer port passes with one and with two downstream VCs an output (79,250 and 315,430 states). The rejected rules of all three show their counterexamples | `make model` |

The line and branch figures of the table come from `make coverage` on the RTL of commit
b465062, run in two parts on a machine shared with other work (load average 17 to 63 on 8
cores): the unit benches and 2x2 tests with three and then four jobs, and the 61 tests of the
4x4 bench with four jobs and `COV_ONLY`, 2 hours 18 minutes in all. `make coverage-report`
merged the 205 passing runs. The 150 passing runs without the 4x4 bench gave the same table.
The three `look_take_reg` arms of the staging and the accumulator clear of `euf_rfi`, which
only a random start state reaches, and the default arm of the tile target's counter read, which
no address selects, are excluded with their reason. An exclusion fails `make coverage` only
when a run from reset reaches it.

Verilator puts no coverage point on a continuous assignment, except the arms of a `?:`
operator. 483 of the 836 continuous assignments of the RTL hold logic (572 lines), most of
them in the router, staging, ejector, ingress and injector, and every clock enable of
`euf_pwr` is one. Verification, section Coverage, gives the count per unit. That
logic is not measured by these figures.

| Unit | Lines | Branches | Lines, with exclusions | Branches, with exclusions |
|---|---|---|---|---|
| euf_ing | 100.0% (237/237) | 100.0% (78/78) | 100.0% (237/237) | 100.0% (78/78) |
| euf_stg | 99.5% (415/417) | 100.0% (188/188) | 100.0% (415/415) | 100.0% (185/185) |
| euf_inj | 100.0% (239/239) | 100.0% (102/102) | 100.0% (239/239) | 100.0% (102/102) |
| euf_rtr | 100.0% (210/210) | 100.0% (82/82) | 100.0% (210/210) | 100.0% (82/82) |
| euf_ntf | 100.0% (12/12) | 100.0% (2/2) | 100.0% (12/12) | 100.0% (2/2) |
| euf_ejc | 100.0% (213/213) | 100.0% (78/78) | 100.0% (213/213) | 100.0% (78/78) |
| euf_seq | 100.0% (151/151) | 100.0% (62/62) | 100.0% (151/151) | 100.0% (62/62) |
| euf_mode | 100.0% (133/133) | 100.0% (40/40) | 100.0% (133/133) | 100.0% (40/40) |
| euf_rfi | 100.0% (153/153) | 100.0% (62/62) | 100.0% (153/153) | 100.0% (61/61) |
| euf_requant | 100.0% (48/48) | 100.0% (28/28) | 100.0% (48/48) | 100.0% (28/28) |
| euf_pwr | 100.0% (10/10) | 100.0% (4/4) | 100.0% (10/10) | 100.0% (4/4) |
| euf_csr | 100.0% (208/208) | 100.0% (60/60) | 100.0% (208/208) | 100.0% (60/60) |
| euf_tgt | 99.1% (113/114) | 100.0% (24/24) | 100.0% (113/113) | 100.0% (24/24) |
| euf_tile | 100.0% (5/5) | 100.0% (2/2) | 100.0% (5/5) | 100.0% (2/2) |
| euf_top | 100.0% (3/3) | no points | 100.0% (3/3) | no points |
| common | 100.0% (62/62) | 100.0% (28/28) | 100.0% (62/62) | 100.0% (28/28) |

## Known issues

- `make formal` fails, and it is not part of CI. It holds 84 jobs and was never run as a whole
  on this release. Its last whole run, on release 1.1 before the timing fixes (`FORMAL_JOBS=3`
  beside other work), took 4,569 s, so the aim of 15 minutes on eight cores is missed, and no
  run on eight free cores was made. Each job ran alone or two at a time beside other work
  (Verification, section Formal proofs): the jobs that read the router or the ingress on the RTL
  of commit 5775aba, all passing, with sa_rtr00 again on commit e5442f5, the order job and
  credits_rsp on that of commit b8085cc, and the others on that of commit 0d343ec, whose other
  units are the same. The two router changes after commit 5775aba (the source of the priority
  move at VN1 grants and the SA-I order of a forking cell's second branch) were proved by
  sa_rtr00 only. The bounded job fork_rtr10_flits took 1,449 s of its 1,800 s limit on a
  loaded core. The three ejector-link helper jobs sample_once_vc_live_region,
  sample_once_tail_live_region and sample_once_vc_other_cell had no answer from the induction
  step in their last runs, so the ejector link is not proved, and at the ejector the sample property rests on the
  checkers and the scoreboard.
- The switch allocation job sa_rtr00 proves the SA-I hold and the SA-O ranks on the router at
  (0, 0) without forks only. Forking cells and the other routers rest on the router checker's
  assertions in simulation, and progress is proved only for a head that nothing else competes
  with (Verification, section Switch allocation of the router).
- The proofs leave these gaps. The fork's flit conservation is proved only to 10 cycles
  (fork_rtr10_flits, bounded). The staging's cell link job assumes the mode unit's pointer
  rules, which round_start proves on the mode unit (depth 12) except two: the frame rule (a
  frame move at a start leaves a frame's last group), which fails on the mode unit with free
  inputs and rests on the mode checker's a_ptr_frame_last in simulation, and the wait of the
  first move after a round for a request of each of its cells, which rests on the injector's
  done term by reading. round_start and the cell job run on the plain clock, so a start select
  left stale by the staging's gated clock is covered by stg_gate and the staging checker. The
  drain helpers for the beat account and the stalls have no concurrent twin, but for the stall
  run. No job proves that no VN1 response is addressed to tiles 1 to 3, where it would be
  dropped with its credit. Test bug FS16 of the staging cell link is caught only by the helper
  h_trk_ram, and the cell property itself fails on it only in a narrowed bounded check by hand.
  The unit proofs run at FLIT_W = 64 on the 2x2 build, with reduced environments that
  Verification lists. `make formal-mutants` as a whole was not run, and its rows were run one at
  a time, all caught.
- The timing figures of section Implementation are single runs, and synthesis moves a path by
  up to about 150 ps between runs. The router's path from one input's pick through SA-O to
  another input's SA-I pick is among the longest: +95.5 ps in the 4x4 synthesis, -20.1 ps in
  the 2x2 synthesis before the layout's repair, so the 4x4 margin on it is within the spread
  between runs. The 4x4 array is not laid out.
- The staging reads of a release wait while every injector entry holds an unsent cell, which
  only link backpressure causes. A first cell that meets such a delayed read 0 is kept or
  dropped, as the specification allows, and no test delays read 0 that way.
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
- The drain checker waits for the latest bound of the older rounds when some of them have
  released all their blocks and others have not, so it can miss a design that also waits for
  it. Its proof helpers count the blocks of tile 0 only.
- Mutant M48 is caught only by the staging checker's view assertion, and M41 only with a
  reset of one cycle.
- top_link_down_short_2x2 fails. A port that went down and restarts its stream with a frame of
  one or two beats, tlast on the last, goes down 304 or 303 cycles after that last beat at a
  link timeout of 300, where the interface specification (section Ingress stream rules) has
  exactly link timeout + 2. Frames of three and nine beats are timed as specified. The commit
  b59a3b5, before the ingress's high water, gives the same counts.
- rtr_queue_mixed_both fails. When one input sends cells to two outputs in turn and another
  input sends cells to each of those outputs, an output idles for five cycles with a flit
  waiting near the end of each of its three cases (15 cycles in all). By then only the input
  that feeds both outputs still has cells, and its one buffer read serves one output at a time.
  The pace check of the queued-cells tests counts a cycle as idle only when a flit for the
  output has waited three cycles or more in the router. It no longer counts a cycle in which
  the next flit had not yet reached the router, as in the last cycles of rtr_queue_mixed on
  this router, so an output that idles because its upstream was held back is not caught
  there.
- At offsets 6 and 22 of the densest comb the worst copy takes 29 cycles (top_bf_target2_o6,
  top_bf_target2_44_o22), against 22 on the router before the changes of design review rows
  B-8 to B-13. Target 2 (64 cycles) holds. Which of the new rules delays them was not traced.
- The wait of a head at a router is bounded by argument (microarchitecture, section Router),
  and the router checker asserts the bound (a_top_head_passed, at most 18 heads of other cells
  after the head reached the top class) in every bench. No proof covers it: sa_rtr00 proves
  progress only for a head that nothing else competes with. The most heads seen passing a
  top-class head in the router bench were 16, 5 of them from one input (rtr_all_b, on the
  router of commit b59a3b5, before the priority move at VN1 grants).
- At 2x2 with half the egress ports and all sources the ejector holds rounds back (about 270
  cycles per round), as the specification expects for that combination.
- `make model` takes about ten minutes in all, although each single run stays under five. The
  two-VC run of the forking router model takes up to 214 s on one loaded core, close to that
  limit, and the barrier runs do not finish within five minutes on one thread.
- The beamformer port meets targets 1 and 2 at 4x4 at every offset of the densest comb and
  target 3 at offset 5 (section Measured results), and the layout, synthesis and equivalence of
  section Implementation include it. Its gaps in verification are these. The router's proofs
  other than fork_rtr10_flits assume heads of kind 0. No mutant rows are drawn on its lines,
  and `make coverage` has not run on it. The router's VN0 buffers
  moved from the generic FIFO to `euf_rtr_vcbuf` for the second read position, so the FIFO
  checker no longer covers them, and the router checker's occupancy, overflow and held-place
  assertions do. The beamformer ejector relies on copies arriving within 256 rounds of their
  round's start, which the benches keep to and nothing asserts. The stall tests accept any
  subset of the sources in the mask of a beamformer block, although the specification puts in it
  every copy that arrived whole before the release, also when the release waits for a stalled
  beamformer. The beamformer output takes no bypass in top_bf_target3 (section Measured
  results), which the specification allows but does not lead one to expect, and the cause was
  not traced.
- The 2x2 forms that `make test` runs in place of 4x4 tests hit fewer cover bins than their
  4x4 forms, and every mode table at 2x2 is the rotation, so the 2x2 mode tests commit no new
  table. Over the logs of `make test` alone, the fork bins of tiles 4, 7, 8, 11, 12 and 15 are
  missed, and only the 4x4 sweeps of `make regress` hit them.
- No test hits the cover bin rtr_vn1 vn0_output_blocked, a VN1 flit leaving an output whose two
  VN0 VCs have no credit. The random router cases hit it in release 1.0, and which change ended
  that was not traced.
- The RFI cover bin release_in_write_pready_cycle is hit only by table writes at the last tile.
  At tile 0, beside the control block, a write whose release fell late in the access ended 3
  cycles after it, and the cause was not traced (Verification, section Functional coverage). The detector bench has no cover module.
- `make coverage` last ran on the RTL of commit b465062. The later RTL (the staging's start
  terms, the power detector's written bits, the requantizer's gain, the beamformer port, the
  ingress's far term and high water, and the router's SA-I hold, SA-O ranks, head classes and
  priority moves) has no line and branch figures.
- The datapath fields that lost their reset were checked by reading every reader of them, not
  by a tool. The four-state simulation starts them unknown, and a reader that was missed and
  that only an `if` condition reads would not show.
- The staging's start terms and pointer-move choice come from registers of the mode unit on
  the free clock (Design review, row S-16). The ready bit of the slot at the pointer and the
  view's ages are still registered one edge ahead, and rest on the staging's busy term, which
  the formal job stg_gate proves with the clock enable free in every cycle without a wake. That
  job does not prove the view's contents, so the writer's start term and the age of a first
  cell rest on the staging checker and on stg_gate_random. The random clock-gate case
  stg_gate_random also passed on the RTL before the change, so it shows no fault that the
  earlier RTL had under the tile's wake terms.
- The sweeps measure target 2 over every cycle, the rounds that settle after each commit
  included, but cut each offset's period at the activation by tail ejection, so the first cells
  of a period may have been injected under the previous offset. They check the notification
  vectors for agreement, not against the 8-cycle bound. At 4x4, target 1 is measured over
  50,000 cycles only at offsets 5, 6 and 22, and target 2 over 50,000 cycles at offsets 0, 2,
  5, 6 and 10 in 8+8 and 16, 18, 22 and 26 in 4+4.
- The gate-level test (`make gates`) runs `top_e2e`, which leaves the beamformer port idle, so
  the port's gates are checked by equivalence only. Its `m_axis_bf_tlast` has no reset and is
  read only with `m_axis_bf_tvalid`, unlike `m_axis_tlast`, and is unknown until the port's
  first beat.
- The tests of `make test` take about 16,000 CPU seconds (15,959 in the CI run of section Build
  and test), so `.ci/run` needs at least 133 minutes on two cores, over the aim of 90 minutes
  and the 120 minutes that CI allows. The target tests at 4x4 with their full windows take the
  largest share. No run on two cores was made on this tree, and no tier was changed for it.
- The ready-toggle egress tests would also pass with a one-entry skid buffer. Full rate under
  a ready that stays high rests on the checker's a_skid_room and the target 1 tests.
- A port that drops group q at its first cell (OVERFLOW) still reports WAIT for q until the
  group's last beat has passed, about 136 cycles, because the stream position passes a group
  only at its last beat.
- `dv/mutants/pick.py`, which names the fastest killing test of a row, counts a known failure
  that fails with the row applied as a kill, although it fails as well without the row. No row
  of the table names a known failure.
- The reference model counts the rest of a frame as skipped when its stream stops without
  tlast, while the pointer waits there. The stream tests of a commit after short frames
  (top_stream_commit and its forms) therefore check the skip count of that frame themselves.
- After a reset of one cycle the APB checker restarts its access tracking, so an access that
  starts again at edge H+2 is not checked by `a_wait_has_request`. `a_req_hold` sees a held
  request only where VN1 backpressure holds one, which among the tests run for it happened in
  top_window_reads (4x4) and not in top_mode_stall_2x2.
