# Eufaula-CT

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

## Documents

- `doc/interface.rst`: ports, formats, registers, error cases and ordering rules (the specification).
- `doc/architecture.rst`: the microarchitecture and its budgets.
- `doc/design_review.rst`: faults found in the plan, their fixes and the tests that cover them.
- `doc/models.rst`: the protocol models and what they found.
- `doc/verification.rst`: the test plan.
- `sw/euf_regs.h`: the register header for software.
- `syn/README.rst`: the synthesis constraints, budgets, macro mapping and results.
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
| `make fcov` | the functional coverage bins merged over the logs of `make test`, as a table (`doc/verification.rst`, section Functional coverage) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on its own copy of the tree |
| `make model` | the Murphi protocol models (outside CI, needs the `rumur` package) |
| `make synth` | synthesis of the full 4x4 array at the slow corner of ASAP7 (outside CI, 10 to 16 minutes, 7 GB); see `syn/README.rst` |
| `make pnr` | synthesis and layout of one interior tile to GDS at the WC and BC corners (outside CI, about 25 minutes on four cores); see `syn/README.rst` |
| `make gates` | equivalence of the synthesized and routed tile netlists with the RTL, and the end-to-end test with the routed tile in the array (outside CI, after `make pnr`) |
| `make coverage` | every test of `make test` again in Verilator with line and branch coverage, figures per unit (outside CI) |

## Measured results

Each figure comes from `make test` (the test named) on the 4x4 array at 425 MHz simulated
time, or from the target named.

| target | requirement | measured | test |
| --- | --- | --- | --- |
| 1, throughput, 8+8 | 51.2 Gb/s per port, tready never low, nothing lost over 50,000 cycles | 51.20 Gb/s in and 51.59 Gb/s out per port, tready low in 0 cycles, 0 blocks lost, 136.2 cycles per round | top_target1_ref |
| 1, throughput, 4+4 | as above | as above | top_target1_44_ref |
| 1, rotation schedule | as above | as above | top_target1, top_target1_44 |
| 2, cell latency | at most 64 cycles at full load | 15 cycles worst, 7.8 mean over 43,857 cells (rotation schedule: 55 worst, 15.3 mean) | top_target2_ref, top_target2 |
| 2, notification | at most 8 cycles | 8 cycles by construction; every tile took the OR of every tile's own bits in all 4,986 windows checked | top_target2_ref |
| 3, bypass | at least 70% of VN0 flit-hops at full load | 98.1% (1,637,267 of 1,668,434 VN0 flit-hops over 50,000 cycles), in 8+8 and 4+4 | top_target3_bypass, top_target3_bypass_44 |
| 3, idle tiles | staging, ejector and sequencer enables of idle tiles low in at least 99% of cycles in 8-source mode | enables of tiles 8 to 15 high in 0 of 50,000 cycles, no RAM input or wide register of theirs moved | top_target3_idle |
| 4, skew | 4,096 cycles absorbed without loss | 4,096 cycles between ports 0 to 7 and 8 to 15 at full rate, 0 of 3,072 groups lost; one group past the window loses exactly group 0 of each late port, counted once as LATE | top_target4_skew, top_skew_past |

The reference schedule (`sw/euf_ref_sched.h`, made by `sw/gen_ref_sched.py`) is the reset value
of every schedule table at 4x4. With the bypass the rotation schedule also meets targets 1
and 2. The 8-source, 8-egress mode runs on a variant schedule made by the same generator.

`make synth` gives 2,167,865 cells (562,841 registers), 778,484 um2 including 192 SRAM macros
(128 fakeram7_256x256 and 64 fakeram7_64x256), and a worst setup slack of -243.1 ps at the slow
corner (-75.9 ps in the run before). The failing paths are listed below.

`make pnr` lays out tile 5 of the 4x4 array with 64 KB of staging (the unit that the array
repeats, see `syn/README.rst`): 361.55 x 361.55 um, 12 macros, worst setup slack +186.4 ps
at WC, worst hold slack +12.6 ps at BC, no router DRC or antenna violation. `make gates` proves
both tile netlists equal to the RTL and passes the end-to-end test with the routed tile in the
array, started from unknown values, with every control output of the tile known after reset.

`make mutants` runs the 30 deliberate test bugs of `dv/mutants/mutants.tsv`: 29 are killed, and
one (M02) is waived because an equivalence proof (`dv/mutants/proof`) shows it changes no
output a receiver reads. Two rows (M09 and M14) now plant the same fault, because their drawn
lines became one.
`make model` runs the protocol models (`doc/models.rst`).

## Coverage

`make coverage` runs every test of `make test` again in Verilator with line and branch coverage
and gives the figures per unit (outside CI). `doc/verification.rst` says how lines and branches
are counted and where exclusions go. The target is 90% of lines and 90% of branches in every
unit. The first pair of figures counts every point and the second leaves out the listed
exclusions, of which there are none yet.

| Unit | Lines | Branches | Lines, with exclusions | Branches, with exclusions |
|---|---|---|---|---|
| euf_ing | 100.0% (217/217) | 97.1% (66/68) | 100.0% (217/217) | 97.1% (66/68) |
| euf_stg | 97.2% (210/216) | 96.9% (95/98) | 97.2% (210/216) | 96.9% (95/98) |
| euf_inj | 100.0% (239/239) | 100.0% (102/102) | 100.0% (239/239) | 100.0% (102/102) |
| euf_rtr | 100.0% (204/204) | 100.0% (80/80) | 100.0% (204/204) | 100.0% (80/80) |
| euf_ntf | 100.0% (12/12) | 100.0% (2/2) | 100.0% (12/12) | 100.0% (2/2) |
| euf_ejc | 100.0% (182/182) | 100.0% (74/74) | 100.0% (182/182) | 100.0% (74/74) |
| euf_seq | 100.0% (113/113) | 100.0% (40/40) | 100.0% (113/113) | 100.0% (40/40) |
| euf_mode | 100.0% (133/133) | 100.0% (40/40) | 100.0% (133/133) | 100.0% (40/40) |
| euf_pwr | 100.0% (10/10) | 100.0% (4/4) | 100.0% (10/10) | 100.0% (4/4) |
| euf_csr | 100.0% (205/205) | 100.0% (60/60) | 100.0% (205/205) | 100.0% (60/60) |
| euf_tgt | 100.0% (88/88) | 100.0% (16/16) | 100.0% (88/88) | 100.0% (16/16) |
| euf_tile | 100.0% (5/5) | 100.0% (2/2) | 100.0% (5/5) | 100.0% (2/2) |
| euf_top | no points | no points | no points | no points |
| common | 100.0% (58/58) | 100.0% (30/30) | 100.0% (58/58) | 100.0% (30/30) |

These figures are from a `make coverage` run that had finished 42 of the 81 tests when they were
taken with `make coverage-report`: the unit benches and every 2x2 top-level test, all of which
passed in Verilator. The 39 tests on the 4x4 array had not run, because the 4x4 bench was still
being compiled. The figures may change once they are added, since a 4x4 build can also add points.
`build/coverage/uncovered.txt` lists the 11 lines and branches not reached, all in the ingress
and the staging.

## Known issues

- `make synth` misses 425 MHz on the netlist timed with ideal clocks and unbuffered wires, in
  the staging only, after two attempts at the clock since its rework: by 75.9 ps at 52
  endpoints at best (the flush on a pointer jump, since rebuilt) and by 243.1 ps at 2,660
  endpoints with the RTL as it stands (the round start from the slot at the pointer, and the
  end of a release gating the write data of the staging macros). The figures move by more than
  150 ps between runs; `syn/README.rst` lists the classes and the fixes not yet made.
- `make coverage` has not finished a full run: the 39 tests on the 4x4 array have not run in
  Verilator yet, and the 11 lines and branches of the ingress and staging not reached have
  neither a test nor an exclusion.
- Layout, equivalence checking and the gate-level test cover one tile, not the whole array.
- The tile-window bound of 256 cycles is shown by construction only for a stalled fabric. At
  full load it rests on round-robin arbitration and on measurement. The top checker asserts it
  on every tile-window access of the top-level and smoke tests, and top_window_reads measured
  37 cycles worst over 1,317 reads at full load with random X-engines.
- The router model (`make model`) leaves out the one-cycle hold of buffered heads after a
  lookahead head takes a VC. The router bench and the bound checker cover it.
- No run-time mode routes VN0 through an idle tile, because XY routing keeps every cell in
  rows 0 and 1 whenever tiles are idle. A gated router buffer woken by data is therefore tested
  at the router bench (rtr_gate_wake), and at the top only VN1 reads and schedule writes cross
  gated routers (top_power_wake).
- The commit walk through 8,192 channels (top_mode_walk_wide) runs at 2x2 with one source in
  its wide frames, because a frame of 8,192 channels lasts 69,633 cycles. The 4x4 walks use
  1,024 and 1,536 channels.
- The staging judges a pointer jump one cycle ahead, from the pointer and the pending
  START_TS, and that judgement goes stale while its clock is off. The commit window clocks it
  once, and that it is then current at the activation rests on reasoning (the pointer does not
  move between the commit window and an activation on an idle fabric) and on the unit bench,
  not on a top-level test. top_staging_wake
  wakes idle stagings after a pointer jump of 16,384 spectra, but a flush of an empty staging
  shows at no port, so it sees a stale judgement only where groups are dropped.
- At 2x2 with half the egress ports and all sources the ejector holds rounds back (about 270
  cycles per round), as the specification expects for that combination.
- `make model` takes about ten minutes in all, although each single run stays under five.
- The CI command takes about 37 minutes on an 8-core machine (81 tests, then the 30 mutants),
  against an aim of ten. The full-size tests dominate, and a 2-core machine would need several
  times as long.
