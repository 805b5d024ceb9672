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
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on its own copy of the tree |
| `make model` | the Murphi protocol models (outside CI, needs the `rumur` package) |
| `make synth` | synthesis of the full 4x4 array at the slow corner of ASAP7 (outside CI, 10 to 16 minutes, 7 GB); see `syn/README.rst` |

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

`make mutants` runs the 30 deliberate test bugs of `dv/mutants/mutants.tsv`: 29 are killed, and
one (M02) is waived because an equivalence proof (`dv/mutants/proof`) shows it changes no
output a receiver reads. Two rows (M09 and M14) now plant the same fault, because their drawn
lines became one.
`make model` runs the protocol models (`doc/models.rst`).

## Known issues

- `make synth` misses 425 MHz on the netlist timed with ideal clocks and unbuffered wires, in
  the staging only, after two attempts at the clock since its rework: by 75.9 ps at 52
  endpoints at best (the flush on a pointer jump, since rebuilt) and by 243.1 ps at 2,660
  endpoints with the RTL as it stands (the round start from the slot at the pointer, and the
  end of a release gating the write data of the staging macros). The figures move by more than
  150 ps between runs; `syn/README.rst` lists the classes and the fixes not yet made.
- Coverage, formal proofs, layout, equivalence of the netlist and gate-level simulation are not
  run yet.
- The tile-window bound of 256 cycles is shown by construction only for a stalled fabric. At
  full load it rests on round-robin arbitration and on measurement (51 cycles worst in
  top_xeng_stall_reads).
- The router model (`make model`) leaves out the one-cycle hold of buffered heads after a
  lookahead head takes a VC. The router bench and the bound checker cover it.
- In the 8-source mode the idle tiles carry no VN0 transit traffic, because XY routing keeps
  every cell in rows 0 and 1, so top_target3_idle never wakes a gated router buffer with data.
  Only VN1 reads and schedule writes cross gated routers (top_power_wake).
- The commit walks use 1,024 and 1,536 channels, so the frame wrap at 8,192 channels runs only
  in the directed mode tests, for one frame.
- The staging judges a pointer jump one cycle ahead, from the pointer and the pending
  START_TS, and that judgement goes stale while its clock is off. The commit window clocks it
  once, and that it is then current at the activation rests on reasoning (the pointer does not
  move between the commit window and an activation on an idle fabric) and on the unit bench,
  not on a top-level test.
- At 2x2 with half the egress ports and all sources the ejector holds rounds back (about 270
  cycles per round), as the specification expects for that combination.
- `make model` takes about ten minutes in all, although each single run stays under five.
- The CI command takes about 37 minutes on an 8-core machine (81 tests, then the 30 mutants),
  against an aim of ten. The full-size tests dominate, and a 2-core machine would need several
  times as long.
