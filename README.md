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
| euf_rtr | 5-port router, XY routing, two virtual networks, credits, 3-stage pipeline |
| euf_ntf | notification node, OR-broadcast over an 8-cycle window |
| euf_mode | slot and round counters, barrier decision, release pointer, commit and halt |
| euf_ejc | 8 KB reorder ring, in-order release, drain bound and masking |
| euf_seq | egress blocks: header and time-major antenna vectors under backpressure |
| euf_pwr | clock enables of the tile's units |
| euf_tgt | tile register window and statistics counters |
| euf_csr | APB4 registers, commit and halt control, interrupt |

## Documents

- `doc/interface.rst`: ports, formats, registers, error cases and ordering rules (the specification).
- `doc/architecture.rst`: the microarchitecture and its budgets.
- `doc/design_review.rst`: faults found in the plan, their fixes and the tests that cover them.
- `doc/models.rst`: the protocol models and what they found.
- `doc/verification.rst`: the test plan.
- `sw/euf_regs.h`: the register header for software.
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
| 1, throughput, 8+8 | 51.2 Gb/s per port, tready never low, nothing lost over 50,000 cycles | 51.20 Gb/s in and 51.59 Gb/s out per port, tready low in 0 cycles, 0 blocks lost, 135.9 cycles per round | top_target1_ref |
| 1, throughput, 4+4 | as above | as above | top_target1_44_ref |
| 2, cell latency | at most 64 cycles at full load | 15 cycles worst, 7.8 mean over 43,842 cells | top_target2_ref |
| 2, notification | at most 8 cycles | 8 cycles by construction; every tile took the OR of every tile's own bits in 6,332 windows | top_target2_ref |
| 1 and 2, rotation schedule | as above | 152.0 cycles per round, 46.19 Gb/s out, 480 blocks lost; 71 cycles worst latency | top_target1, top_target2 (known issue) |
| 4, skew | 4,096 cycles absorbed without loss | no loss with 3,000 cycles of start skew (top_skew) and 4,096 cycles across an egress-count commit (top_commit_skew, F-engines at 40% rate); the unit bench absorbs the 4,096-cycle window at full rate | top_skew, top_commit_skew, stg_a |

`make synth` (full 4x4 array, 64 KB staging, slow corner, 425 MHz) gives 2,165,330 cells
(557,153 registers), 776,861 um2 with 192 SRAM macros, and a worst setup slack of -322.4 ps
on the netlist with ideal clocks and unbuffered wires (769 failing endpoints, all in the
staging). The synthesis tool's own layout estimate meets the clock with 23 ps to spare.
`syn/README.rst` lists the paths.

Targets 1 and 2 are met with the reference schedule (`sw/euf_ref_sched.h`, made by
`sw/gen_ref_sched.py`), which the requirements name for target 1. Targets 3 (bypass and clock
enables) and the full skew corner cases are not measured yet.

`make mutants` runs the 30 deliberate test bugs of `dv/mutants/mutants.tsv`: 28 are killed and
2 equivalent ones are waived with their reasons. `make model` runs the protocol models
(`doc/models.rst`).

## Known issues

- Targets 1 and 2 are missed with the rotation schedule, loaded over APB: 152.0
  cycles per round (egress 46.19 Gb/s per port, 480 blocks lost in the window) and 71 cycles
  worst latency, because the rotation puts two cells on one link in nine of the sixteen slots.
  The tests top_target1, top_target1_44 and top_target2 stay in the suite as known failures.
  The reference schedule, the reset value of every table at 4x4, meets both targets.
- Coverage, formal proofs, layout and gate-level simulation are not run yet.
- `make synth` misses 425 MHz on the netlist timed with ideal clocks and unbuffered wires, by
  up to 322.4 ps at 769 endpoints, all in the staging: the writer from the ingress group
  register (best -182.4 ps over the last runs, after two attempts), the read lookup to the RAM
  macros (best -74.1 ps), the pointer to the slot state (-32.6 ps) and the scrubber (-30.2 ps).
  The figures move by up to 150 ps between runs. The synthesis tool's layout estimate meets
  the clock on all of them.
- At 2x2 with half the egress ports and all sources the ejector holds rounds back (about 270
  cycles per round), as the specification expects for that combination.
- `make model` takes about ten minutes in all, although each single run stays under five.
