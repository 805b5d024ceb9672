Verification
============

The top-level testbench drives all ports of ``euf_top`` and checks every egress sample against a
transaction-level reference model. It is written from the interface specification and the
observation points it names, and it reads nothing else inside the tiles.

Testbench
---------

The bench (``dv/tb/top``) is module based, with tasks and bus functional models.

* One F-engine model per ingress port sends frames at the real rate (16 valid beats in every 17
  cycles). Its frame plan carries the error knobs: start skew, idle gaps, timestamp gaps,
  duplicate and backward frames, a flipped header bit, a stall ahead of a group, short and long
  frames and a port that stops for good at a chosen beat.
* One X-engine model per egress port collects blocks, checks the AXI4-Stream rules and applies
  backpressure (never, random, bursts or one long stall).
* The APB model runs transfers with PSLVERR checks, configures and commits, and reads the tile
  counters through the tile windows.
* The reference model (``dv/model``) maps every sample to its egress port, block, beat and bit
  position and predicts the ordered block list of every egress port, masks included, from the
  groups each port delivered. The scoreboard compares every beat and reports the first mismatch
  of a block with its port, block, beat, expected and seen values. At the end every predicted
  block must have arrived.
* ``dv/scripts/gen_vectors.py`` draws spectra with NumPy from a named seed and writes the
  ingress frames and the transposed egress blocks as ``$readmemh`` files. The vectors are made at
  build time and are not committed.
* A monitor measures cell latency from head injection to tail ejection at the observation points
  and checks that every tile takes, at the end of each window, the OR of the own bits loaded at
  its start. It also counts ingress ready low cycles and per-port throughput.
* The bound checker ``dv/checkers/euf_top_chk.sv`` holds the port handshakes, the reset
  behaviour at the ports, equal phase, vector and active configuration at every tile, and the
  credit balance of every mesh link.
* A cycle watchdog ends a hung test with ``$fatal``.

The mesh size is a compile define (``EUF_TB_MESH_X`` and ``EUF_TB_MESH_Y``, 4 by default). Tests
that do not need 16 ports run at 2x2. Every test ends with a ``result: N passed, M failed`` line
and with ``$fatal`` when anything failed.

Test plan
---------

Every test below runs in ``make test``, under the name in the first column. A test passes only
when the simulator exits 0 and the bench prints its closing pass line with no failure. The
statuses are from ``make test`` on the current RTL.

Router bench (``dv/tb/rtr``):

The router bench drives all five inputs of one router (tile (1, 2) of a 4x4 mesh) with
upstream models that send each flit's lookahead one cycle ahead, and takes all five outputs
into sinks that return credits as a router input does. It is written from the interface
specification (sections Cell and flit formats and Router bypass) and the microarchitecture
(section Router), and reads only the router's ports, the observation points and the buffer
and credit counts that the bound checker also uses. The directed cases plan each flit for a
given cycle, and the sinks can hold or free single output VCs at a given cycle.

===================  ================================================================  ========
make test name       What it checks                                                    Status
===================  ================================================================  ========
rtr_all_a, _b, _c    single packets on an idle router (every flit in one cycle),        passes
                     streams, random, adversarial, hot-spot, all-to-all, full VCs and
                     credit starvation, reset in traffic (a flit whose lookahead came
                     in the last reset cycle goes through the buffer)
rtr_la_free          a packet alone from every input to every output it can reach,      passes
                     VN0 and VN1, and two cells back to back on the two VCs of one
                     input: every flit on the output link in the cycle after it is
                     on the input link, a lone head on VC0, the second cell on VC1
rtr_la_two           two heads for one output in one cycle, six input pairs: exactly    passes
                     one bypasses, with its first payload flit, on VC0; the other is
                     buffered (three cycles), takes VC1 and beats the winner's next
                     lookahead; the output is busy in every cycle until both cells
                     have left; the same for two VN1 flits; of eight ties of one
                     pair neither input wins all
rtr_la_vs_buf        a head's lookahead in the cycle in which a buffered VN1 flit       passes
                     requests the output (outputs E, S and local): the buffered flit
                     leaves as if alone, and the whole cell goes through the buffer
                     in three cycles a flit; a buffered head written in the cycle
                     in which a lookahead head takes VC0 is held for one cycle, so
                     the next payload lookahead still bypasses and the head leaves
                     on VC1 after four cycles
rtr_la_swap          design review row 2: the same buffered flit timed at each flit     passes
                     of a bypassing cell and at two cycles either side, outputs E and
                     N: the flits ahead of it bypass, it takes the slot of the flit
                     it meets, and that flit and the rest of the cell take three
                     cycles each, so no flit overtakes an earlier one
rtr_la_nocredit      VN1: a flit into an empty output VC bypasses, one with a single    passes
                     credit is buffered, one with none waits for the credit and
                     leaves at least two cycles after it, and the other VN1 VC
                     still bypasses. VN0: with both output VCs holding a cell, and
                     then with one VC a credit short, a head waits and leaves only
                     after the last credit of that VC, on that VC
rtr_la_local         every input into the local output, VN0 and VN1, in one cycle,      passes
                     and two heads for the local output in one cycle
rtr_la_reset         reset in each of eight cycles of a cell's crossing, with three     passes
                     other packets in flight: the links are silent from the second
                     reset cycle, no flit from before the reset appears after it,
                     buffers are empty and credits full, and a lookahead in the
                     first cycle after reset takes the bypass
rtr_bypass_random,   random traffic at three loads and once with test_en high, both     passes
rtr_bypass_random_b  paths taken (bypassed share 57%, 37% and 27% of VN0 flit-hops,
                     35% with test_en high, seed 4; _b runs seed 7)
rtr_random_state     the random loads from a random start state of every router         passes
                     register
rtr_bypass_random    the random loads with FLIT_W = 64, the narrowest flit the          passes
_w64                 specification allows
===================  ================================================================  ========

Every router test also checks the following, in every cycle or for every flit.

* Every flit arrives once, in order, on its XY port, with its data, VN, VC, head and tail
  bits and a lookahead with the right port one cycle ahead. Credits balance on every link,
  and at the end of each phase every credit is home and every buffer is empty.
* A flit crosses in one cycle (the bypass) or in three or more (the buffers). It bypasses
  only once the flit ahead of it on the same input VC has left, and a VN0 head enters an
  output VC only with every credit of that VC home. A bypassing head takes VC1 only when VC0
  is not free.
* A flit that the link timing shows free to bypass must bypass. It is a payload flit up to
  the fifth of a cell that has bypassed so far, a VN0 head with an output VC surely free, or
  a VN1 flit with both credits surely home, whose lookahead is the only one for its output in
  that cycle and whose output has no buffered flit waiting. The check is conservative, so a
  flit it cannot decide is skipped.
* Each input credit comes in the cycle the specification gives: for a bypassed flit the
  cycle it is on the output link, for a buffered flit the cycle before.
* The statistics outputs and the observation points ``obs_hop`` and ``obs_bypass`` give, per
  cycle, the VN0 flits on the output links and of those the flits that crossed in one cycle.
  The bench counts both from the link timing alone.
* ``obs_buf_en`` of an input is high exactly while one of its VCs holds a flit or a flit or
  lookahead arrives, every buffered flit was written under it, and it is low on an idle
  router. test_en acts inside the clock gate wrapper, which no port shows, so the test_en
  load checks only that traffic is unchanged.

The router bench also builds and runs in Verilator 5 (``--binary --timing --assert``). The
runs of rtr_all_a, the seven directed bypass cases and rtr_bypass_random there gave the same
closing lines as in the simulator. rtr_all_b, rtr_all_c and the random start state were not
run in Verilator.

Other unit benches:

===================  ================================================================  ========
make test name       What it checks                                                    Status
===================  ================================================================  ========
inj_a, inj_b         injector and tile target: read timing one slot ahead, head and     passes
                     payload fields, misses, done against its definition every
                     phase 0, back-to-back rounds, slip under congestion, VN1 between
                     cells, schedule tables, counters and window errors
ejc_a, ejc_b         ejector and sequencer: cells of several rounds in any order on     passes
                     both VCs, every layout and format, drain-bound release with
                     masks, late cells including one in the release cycle, BUSY on a
                     round-table clash, backpressure patterns, one beat per cycle
mode_a, mode_b,      mode controller and notification node in 2x2 and 4x4 meshes        passes
mode_random_state    against a rule model: identical state at every tile, vector is
                     the OR of the own bits, barrier rule, commit, nack, arming,
                     activation only between rounds, halt and resume
stg_a, stg_small,    ingress and staging at 64 KB and 8 KB: every read cell against     passes
stg_random_state     an independent pattern, skew and FORCE, the 4,096-cycle window,
                     start-up skew, position recycling (safe and unsafe), late,
                     stale, overflow, header rules, short and long frames, link down
smoke_2x2,           top level at 2x2 and 4x4: ports in reset, registers, tile          passes
smoke_4x4            windows over VN1, refusals while pending, commit applied and
                     refused, halt, clock enables of an idle tile
===================  ================================================================  ========

Top-level tests (``dv/tb/top``):

======================  =====  ====================================================  =========
make test name          Mesh   What it checks                                        Status
======================  =====  ====================================================  =========
top_model               2x2    the model maps every sample one to one for every      passes
                               format, source and egress count
top_e2e, top_e2e_2x2    4x4,   16 (4) sources, 8+8, rotation schedule, 3 frames of   passes
                        2x2    1,024 channels, every sample, block order, ROUNDS,
                               SKIPS and every tile's counters
top_numpy               2x2    NumPy spectra (seed ``numpy_e2e_a``) checked against  passes
                               the NumPy blocks and the model
top_target1_ref,        4x4    target 1 with the reference schedule, 8+8 and 4+4:    passes
top_target1_44_ref             every port at 51.2 Gb/s for 50,000 cycles after
                               warm-up, tready never low, nothing lost
top_target2_ref         4x4    target 2 with the reference schedule: cell latency    passes
                               at most 64 cycles, every tile takes the OR of the
                               own bits of each window
top_target1,            4x4    targets 1 and 2 with the rotation schedule            known
top_target1_44,                                                                      issue
top_target2
top_reset               2x2    reset in mid-traffic, ready low in reset and after    passes
                               release as specified, first-cycle accesses, reset
                               values, traffic again
top_errors              2x2    a flipped sync bit and a duplicate frame per port     passes
top_skew                2x2    port 1 starts 3,000 cycles late, nothing lost         passes
top_dead                2x2    port 3 stops in mid-frame, its cells masked           passes
top_backpressure        2x2    X-engine random, burst and 2,000-cycle stalls         passes
top_random_state_a, _b  2x2    e2e from a random start state of every register       passes
top_commit_dead         2x2    a dead source, then a commit that halves the sources  passes
top_silent              2x2    silent links past the timeout: the pointer stays at   passes
                               (START_TS, 0), then nothing lost
top_bad_ts              2x2    one port 1,000 frames ahead, resynchronised: only it  passes
                               is masked
top_commit_skew         2x2    4,096 cycles of skew and a commit that halves the     passes
                               egress ports: nothing lost
top_commit_add          2x2    a commit that adds sources: their first frame kept    passes
top_recycle             4x4    adversarial recycling schedule at 8 egress ports:     passes
                               no corrupted sample, every loss counted
top_xeng_pause          4x4    full load with the reference schedule, every          passes
                               X-engine stopped for 2,000 cycles: nothing lost,
                               tready never low, then rounds at the egress bound
                               (mean 129.0 cycles, 217 of 248 at 128) until the
                               backlog of 13 groups drains in 32,023 cycles, then
                               one round every 136 cycles
top_halt_resume         2x2    halt in frame 1 for 10,000 cycles while the           passes
                               F-engines send, then a commit with run set and
                               START_TS at the next frame: output resumes without
                               reset, every block from START_TS whole, each of the
                               114 groups lost per port counted once as LATE or
                               OVERFLOW, STATUS, IRQ HALTED and APPLIED
top_dead_full           4x4    full load with the reference schedule, port 5 dead    passes
                               from frame 1, drain bound 96, link timeout 512: no
                               LATE or OVERFLOW, port 5 masked in every later
                               block, one round per group delivered (185 in
                               25,124 cycles)
======================  =====  ====================================================  =========

The commit_dead, silent, bad_ts and commit_add cases were also run at 4x4 by hand and passed
(bad_ts with ``+SCHED=ref``); the suite keeps the 2x2 runs to stay near ten minutes.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` (deliberate test bugs) to its
own copy of the tree and runs the row's test. A row whose text is gone from the RTL, or whose
mutant fails the project's lint, leaves the table with a note, and later draws with seed names
of their own add rows. Every row must be killed or be one of at most two waivers in
``dv/mutants/waivers.tsv``, each with its reason.

Known issues
------------

* With the rotation schedule (the reset value of every table) at 4x4 and full load, a round
  takes 152.0 cycles against a group every 136 cycles, so target 1 is missed (egress
  46.19 Gb/s per port, 480 blocks lost in the window) and the worst cell latency is 71 cycles
  against the 64-cycle limit of target 2. In slots 2, 5 to 11 and 14 the rotation puts two cells
  on one link. The reference schedule meets both targets (135.9 cycles per round, 15 cycles).
* At 2x2 with E = P/2 and all sources a round takes about 270 cycles and BUSY is set in nearly
  every window, so commit_skew runs the F-engines at about 40% of the beat rate from START_TS.
  The specification runs that combination at full rate only with at most P/2 sources.
* At S = P each egress port needs 129 cycles per round for its 129-beat block, one more than
  the 16 slots. After an X-engine stall the rounds therefore run at a mean of 129.0 cycles
  (top_xeng_pause), not back to back at 128 cycles as the interface specification states in
  its barrier rule, and a backlog drains at 7 cycles per round rather than 8.
* With the rotation schedule at 4x4, bad_ts loses groups at every port because of the round
  time above. It passes with ``+SCHED=ref``.

Not yet covered
---------------

Skew exactly at the window and one group past it, late groups, short and long frames and
backward headers at the top level (the staging bench covers them at unit level), mode commits
under an X-engine stall, and VN1 counter reads under a full X-engine stall have knobs in the
bench but no top-level test yet.

Running
-------

Each test is one simulator run of ``dv/tb/top/top.f`` with top ``tb_top``, the plusarg
``+TEST=name`` and, for 2x2, the defines ``EUF_TB_MESH_X=2`` and ``EUF_TB_MESH_Y=2``. The numpy
test needs the vectors first::

    python3 dv/scripts/gen_vectors.py --out dv/tests/cases

``dv/tb/top/ideal.f`` builds the same bench around a behavioural stand-in of the fabric with the
ports of ``euf_top``. It is used only to check the bench, the model and the scoreboard against
one another, and no result of the design comes from it. The bench also builds and runs in
Verilator 5 (``--binary --timing --assert``, with ``--unroll-count 1 --unroll-stmts 1`` to keep
the test tasks from being unrolled into one very large function).
