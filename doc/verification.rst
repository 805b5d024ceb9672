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
  frames and a port that stops for good at a chosen beat. A port can restart its rate pattern
  after its start delay, so two ports run an exact number of cycles apart, and the model records
  the cycle of every header and of the last beat of every group it sends, from which the tests
  measure skew.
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
  behaviour at the ports, equal phase, vector, round count and active configuration at every
  tile, and the credit balance and flit counts of every mesh link, injector link and local
  output link. These are the concurrent twins of the formal properties.
* The mode tests watch every change of ``u_mode.act_cfg``. It must reach every tile in the same
  cycle, in phase 0 after a window whose vector (``u_mode.obs_vec_taken``) had every done bit
  set, and the first cells that the tiles inject after it must carry one round number that no
  tile used before it. A second monitor sorts each tile's injected cells into rounds and matches
  their channel offsets, in order, against the old and the new schedule table of the tile.
* A power monitor counts, at the router and power observation points, the VN0 flit-hops and
  bypasses of every tile since reset and over a window, the cycles in which each unit's clock
  enable is high, and the changes of the wide RAM inputs and data registers of each tile. A
  tile counter read under traffic is checked against the monitor's counts at the request and at
  the response, because the tile samples it between the two. Once the traffic has drained the
  counters must equal the monitor's counts exactly.
* ``+TEST_EN=1`` holds ``test_en`` high for the whole run, so that every clock gate is open.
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
top_e2e, top_e2e_2x2    4x4,   16 (4) sources, 8+8, reset schedule, 3 frames of      passes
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
top_target1,            4x4    targets 1 and 2 with the rotation schedule, written   known
top_target1_44,                into every tile over APB (``+SCHED=rot``)             issue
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
                               one round every 136 cycles, with one 144-cycle
                               interval allowed per 8 frames because each
                               frame's header beat drifts the arrivals by one
                               cycle against the windows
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
top_mode_88_16_16_1k,   4x4    one mode each at full rate, named by format,          passes
top_mode_44_8_16_1k,           sources, egress ports and channels: every F-engine
top_mode_88_4_16_4k,           sends, ports above S are dropped without an event,
top_mode_88_8_8_8k,            ingress at 51.2 Gb/s, egress at its data rate,
top_mode_44_4_8_8k             tready never low, every sample, ROUNDS, SKIPS and
                               every tile's counters, one activation on a round
                               boundary; 8 sources into 8 egress ports commit the
                               variant schedule
top_mode_44_16_8_4k     4x4    16 sources into 8 egress ports at full rate: tready   passes
                               never low, every block that arrives checked under
                               its mask, each group a source lost counted once as
                               OVERFLOW or LATE there, ROUNDS and SKIPS against the
                               groups delivered and passed, cells and masks per
                               tile (143 of 256 groups delivered, 1,824 source
                               groups lost, all counted as OVERFLOW)
top_mode_walk_a, _b     4x4    eight commits under traffic on named seeds, each      passes
                               changing a random set of format, sources, egress
                               ports, channels (1,024 or 1,536) and schedule (two
                               slots swapped), one frame apart: every sample, every
                               counter, every change in one cycle at every tile in
                               phase 0 after a window with all done bits, the first
                               cells after it of one new round, and every changed
                               table taken from that round on
top_mode_stall          4x4    8 sources, 8+8 into 16 egress ports, then a commit    passes
                               to 4+4, 8 egress ports and the variant schedule,
                               armed before the ports reach START_TS; every
                               X-engine stops for 3,000 cycles a few rounds before
                               the pointer gets there, so the change lands in the
                               stall (cycle 8,930 in 8,415 to 11,415): nothing
                               lost, tready never low, every sample and counter,
                               the new table from the round of the change
top_sched_reload        4x4    new tables (the reference in another slot order)      passes
                               written into every shadow under full load; a commit
                               with one table not a permutation and the egress
                               count halved is refused (STATUS, IRQ REFUSED,
                               ACTIVE and every SCHED_ACT unchanged); in the
                               pending window of the next commit a shadow write is
                               refused and keeps its value and a CELLS_SENT read
                               is served within the cells injected around it; the
                               cells of every round follow one table, all tiles
                               switch on the round of the activation, SCHED_ACT
                               reads the new tables back, nothing lost
top_sched_reset         4x4    every tile's SCHED and SCHED_ACT read the reference   passes
                               schedule after reset, a commit keeps it, and full
                               load runs without a table written
======================  =====  ====================================================  =========

The six top_mode tests form a pairwise set over format (8+8, 4+4), sources (16, 8, 4), egress
ports (16, 8) and channels (1,024, 4,096, 8,192). Every pair of format and sources, sources and
egress ports, and format and channels runs in one of them, and every value runs without loss
at full rate in at least one. Each runs two frames at 1,024 channels and one at 4,096 or 8,192.

Corner cases at full size run on the 4x4 array at full load with the reference schedule
(``+SCHED=ref``), 8+8 and 1,024 channels, and every sample is checked against the model.

=====================  ==============================================================  ========
make test name         What it checks                                                  Status
=====================  ==============================================================  ========
top_dead_midcell       port 10 stops three beats into cell 6 of group 20 in frame 1,   passes
                       inside a running round: group 20 dropped, port 10 masked in
                       every later block, LINK_DOWN once and the interrupt after the
                       link timeout (irq 516 cycles after the last beat at a timeout
                       of 512), no other loss, tready never low
top_hdr_backward       port 6 sends a frame one frame behind frame 0 ahead of frame    passes
                       1 (the others idle for that frame time): DUP once, nothing
                       lost
top_hdr_dup            port 6 sends frame 1 twice (the others idle for the copy):      passes
                       DUP once, nothing lost
top_hdr_gap            port 6 leaves out frame 1 and sends frame 2 in its own time:    passes
                       GAP once, port 6 masked in frame 1, the pointer waits until
                       the others force the rounds, nothing else lost
top_hdr_flip           timestamp bit 40 flipped in port 6's frame 1: HDR_ERR and the   passes
                       interrupt cause, frame 2 taken as a gap (GAP once), port 6
                       masked in frame 1 only
top_hdr_short          port 6 ends frame 1 inside group 23 and port 11 on the last     passes
                       beat of group 39: LEN_ERR once each, the group in progress
                       dropped (group 39 although complete), frame 2 kept
top_hdr_long           100 beats of noise after port 6's frame 1, the first a header     passes
                       of port 7 with a valid sync word: LEN_ERR once, no HDR_ERR,
                       all channels kept, the noise discarded, frame 2 kept
top_commit_halve       16 to 8 sources committed in frame 0 for frame 2 while ports    passes
                       8 to 15 keep sending: activation at tile 0 with cells in the
                       mesh, rounds before it whole at 16 sources, blocks from
                       START_TS at 8, no event from the dropped ports (29 cells in
                       flight at the activation)
top_xeng_stall_reads   every X-engine stopped for 8,000 cycles over 3 frames: the      passes
                       rings fill, ROUNDS stops, the staging overflows; every
                       counter of every tile read over VN1 throughout, each within
                       the 256-cycle bound (longest 51 cycles); every block after
                       the stall checked under its mask, each lost group counted
                       once as OVERFLOW or LATE at its source (32 OVERFLOW per
                       source), ROUNDS and SKIPS against the groups seen
top_xeng_stall_long    the same with a 12,000-cycle stall over 4 frames: the frame 2     passes
                       headers arrive more than a frame ahead of the pointer, so
                       frame 2 is a header error and frame 3, in sequence after it,
                       one outside the window; 58 groups OVERFLOW and 2 HDR_ERR per
                       source, each header error counted as all its frame's groups
top_target4_skew       target 4: ports 8 to 15 exactly 4,096 cycles behind ports 0     passes
                       to 7 on every beat: nothing lost, no LATE or OVERFLOW, tready
                       never low
top_skew_past          ports 8 to 15 start 4,232 cycles behind, and ports 0 to 7       passes
                       pause 136 cycles ahead of group 32: group 0 of each late port
                       is lost, counted once as LATE and masked, nothing else
top_late_groups        every port down before the start, port 9 starts 748 cycles      passes
                       after the others: its groups 0 to 4 are late, each counted
                       once and masked, then the pointer waits for it
=====================  ==============================================================  ========

Target 3 and the clock gates are measured at 4x4 by these tests.

======================  =====  ====================================================  =========
make test name          Mesh   What it checks                                        Status
======================  =====  ====================================================  =========
top_target3_bypass,     4x4    target 3, bypass share: full load with the reference  passes
top_target3_bypass_44          schedule, 8+8 and 4+4. BYPASS and HOPS of every tile
                               read over APB before and after a 50,000-cycle window
                               after warm-up and checked against the monitor's
                               count, then BYPASS/HOPS of the window at least 70%
                               (98.1% in both formats, 1,637,267 of 1,668,434
                               VN0 flit-hops between the reads). After the drain
                               the counters equal the monitor, each local output
                               carries five flits per received cell, and the total
                               equals the XY path lengths of every round's cells
top_target3_idle        4x4    target 3, idle tiles: 8 sources and 8 egress ports    passes
                               on the schedule variant of that mode, full load for
                               50,000 cycles after warm-up, F-engines 8 to 15
                               silent. In tiles 8 to 15 the staging, ejector and
                               sequencer enables are high in at most 1% of cycles
                               (0 cycles measured), their RAM inputs, sequencer and
                               ingress wide registers never change, and their
                               routers carry no VN0 flit (XY routing keeps every
                               cell in rows 0 and 1). Tile 0 is watched as a
                               control and must show activity at the same points
top_power_wake          4x4    8 sources and 8 egress ports at full load: once       passes
                               tiles 8 to 15 are gated, all 13 counters of every
                               tile are read over VN1, each within the 256-cycle
                               tile-window bound (slowest 30 cycles). Then the
                               reference schedule is written into every shadow
                               table and a commit back to 16 sources and 16 egress
                               ports under traffic wakes the idle tiles. Nothing
                               lost, every counter as predicted, the active tables
                               as written
top_test_en             4x4    top_e2e with ``test_en`` held high, every clock gate  passes
                               open: the same egress data
======================  =====  ====================================================  =========

The target 3 tests have these limits.

* The idle tiles of the 8-source mode carry no VN0 transit traffic, because XY routing keeps
  every cell of sources 0 to 7 for egress tiles 0 to 7 in rows 0 and 1. Their router buffers
  therefore stay gated for the whole window of top_target3_idle. Transit through gated routers
  is exercised by the VN1 reads and schedule writes of top_power_wake.
* The power enables are observed before test_en forces them, so top_test_en shows that an open
  gate changes no egress data but cannot show that the gates were open.
* The bypass share is the same in 8+8 and 4+4, since cell timing does not depend on the format
  and both runs use the same skew seed.

The commit_dead, silent, bad_ts and commit_add cases were also run at 4x4 by hand and passed
(bad_ts with ``+SCHED=ref``); the suite keeps the 2x2 runs to stay near ten minutes.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` (deliberate test bugs) to its
own copy of the tree and runs the row's test. A row whose text is gone from the RTL, or whose
mutant fails the project's lint, leaves the table with a note, and later draws with seed names
of their own add rows. Every row must be killed or be one of at most two waivers in
``dv/mutants/waivers.tsv``, each with its reason. A waiver counts only while its row survives
and its equivalence job in ``dv/mutants/proof/`` passes, which ``make mutants`` runs after the
rows.

The table holds 30 rows, 15 of them in control logic. After the router bypass, clock gating,
schedule reset and timing changes, M10 left the table because its ingress line is gone, and its
waiver went with it. A later draw with the seed ``eufaula-mutants-fourth-draw`` added M40 (the
ingress length error, a control line), which ``stg_a`` kills. The results below are from
``make mutants``.

===========  =====  =============================================================
Result       Rows   Notes
===========  =====  =============================================================
Killed       29     by the row's own test
Waived       1      M02, lookahead head bit reset value, proved equivalent
Open         0
===========  =====  =============================================================

M02 is proved with eqy (sby strategy, depth 4). The mutated register feeds only the head bit of
the router output port's lookahead, so the job compares that lookahead as a receiver sees it,
with every field masked by the valid bit, at a flit width of 64 bits (no lookahead logic depends
on the width). The same job finds a difference when the head bit of a valid lookahead is forced
on the bypass path, so the mask hides only the reset value. eqy's sat strategy is not used
because it passed a partition in which sby found a difference.

Note that a row whose line moved is applied to the occurrence of its text nearest the drawn
line. M09 and M14 were drawn on two lines with the same text, which now both resolve to the same
line of ``euf_ing.v``, so they apply one fault twice.

Formal proofs
-------------

``make formal`` runs every job file in ``dv/formal`` in parallel, one per core at most, and
passes only if each job ends PASS. An undecided proof, an error or a job that runs past
``FORMAL_TIMEOUT`` (1,800 s by default) fails. A bounded job must state its depth on a
``# bounded:`` line of its file and passes only as a completed check of that depth. The
results go to ``build/formal/results.tsv``.

Every job proves properties of ``euf_top`` at 2x2 with 8 KB staging (``STG_BYTES`` = 8192,
the smallest the specification allows), 1,024 channels and 256-bit flits, with the RAMs as
their simulation models. The harness ``dv/formal/euf_formal_top.sv`` wraps the array, and a
job adds its own properties to it with a define. The proof flow takes immediate assertions
only, so each property is written over the design and over counters and registers of the
harness. Its concurrent twin in ``dv/checkers`` is bound into every top-level test, at 2x2 and
at 4x4.

We set the proofs up as follows.

* The clock gates are latches on the clock, so the jobs run in multiclock mode. The design
  clock toggles on every proof step, so a cycle is two steps, and a unit whose enable is low
  misses the edge as it would in silicon. ``test_en`` is held low.
* Memories are mapped to flip-flops before the proof, and every bit that reaches no assertion
  is removed with the rest of the logic outside the cone of the properties. Most payload bits
  go this way. No logic is cut or made free.
* The SystemVerilog reader of the proof flow joined the call sites of a static function into
  one set of nets, which shorted the lookahead and flit destination fields. The route
  functions of the router input and the injector are declared automatic for that reason,
  which changes nothing in simulation or synthesis.

The environment is constrained by these assumptions and no others.

======================  ==================================================================
Port                    Assumption
======================  ==================================================================
clock, reset, test      ``rst_n`` is low for the first three cycles and free afterwards, so
                        resets in mid-traffic are included. ``test_en`` is low.
all inputs              driven from registers on the design clock, so they change only at
                        clock edges
ingress AXI4-Stream     tvalid is low while ``rst_n`` is low. A beat that is offered and
                        not taken stays, with the same tdata and tlast, until it is taken
                        or reset comes. Data is free otherwise.
egress AXI4-Stream      tready is free
APB4                    PSEL is low in reset and PENABLE comes only with PSEL. A setup phase
                        is followed by an access phase, and PADDR, PWRITE, PWDATA, PSTRB
                        and PPROT hold from the setup phase to the cycle with PREADY, after
                        which PENABLE drops. A CTRL write carries cblk = 2 (1,024 channels).
                        Every other value, address and strobe is free, those the block
                        refuses included.
======================  ==================================================================

The jobs and their results are below. Every property named here is an assertion of the job,
and the helpers are assertions too, proved together with the properties.

credits (``dv/formal/credits.sby``)
  Credits and flits on every link of the array: the eight mesh links, the injector into the
  local router input at each tile and the local router output into the tile sinks, each for
  the four VCs of VN0 and VN1. ``credits_balanced``: the sender's credit count, the
  lookahead and the flit on the link, the credit on the return wire and the receiver's
  occupancy add up to the VC depth (6 on VN0, 2 on VN1). The sender is a router output or
  the injector, the receiver a router input VC, the ejector (no buffer, a credit register),
  the target's request buffer or the control block. At tiles 1 to 3 a stray VN1 response
  returns its credit in its arrival cycle, so there the flit stands for that credit.
  ``flits_counted``: the flits sent, counted at the sender's credit takes, less the flits
  received, counted at the receiver's input, equal the lookaheads and flits on the link, so no
  flit is created, lost or duplicated. ``flit_after_la`` and ``flit_vc_of_la``: each flit
  follows its lookahead by one cycle on its VC. Helpers: a cell that has started in the
  injector holds the credits of its remaining flits, a credit is taken only from a counter
  that holds one, SA-I never picks an empty VC, the start-up reset holds ``rst_n`` low, and
  the reset pipelines agree.

order (``dv/formal/order.sby``)
  One order at every tile. ``same_vector``: in phase 7, the decision phase of every window,
  every tile's notification node holds the vector of tile 0. ``same_active_cfg``: every
  tile's active configuration equals tile 0's in every cycle, so a change happens in the same
  cycle at every tile. ``same_round``: the round counts are equal, so that cycle falls in the
  same round. Helpers: equal phase, the node contents by phase (the tile's own bits loaded in
  phase 0, then with its neighbours' in phase 2, then the OR of all four from phase 3 to the
  next phase 0), and every register of ``euf_mode`` that lives past one cycle and the tile's
  configuration shadow equal at every tile.

=======  ==========================================  ===========  ====================
Job      Result                                      Time         Concurrent twins
=======  ==========================================  ===========  ====================
credits  not decided: the base case passed to 8      1,464 s and  ``a_credit_conserved``,
         steps (4 cycles), and the induction at      891 s        ``a_flits_counted``,
         8 steps failed on a start state that no                  ``a_la_then_flit``,
         run reaches (see below)                                  ``a_flit_after_la``,
                                                                  ``a_inj_cell_credits``
order    proved unbounded by k-induction at 6 steps  575 s        ``a_same_vector``,
         (3 cycles)                                               ``a_vector_is_or``,
                                                                  ``a_same_cfg``,
                                                                  ``a_same_round``,
                                                                  ``a_same_phase``
=======  ==========================================  ===========  ====================

Both jobs use the Yices engine of smtbmc. Each time is one run of the job alone through
``dv/formal/run.sh`` on this machine while other jobs kept all eight cores busy (a load of
about 55), and about five minutes of each is reading and preparing the design.
``make formal`` as a whole was not timed. With two jobs of these times it is past the
15 minutes allowed for CI on this machine, so it does not run in CI.

The credits induction needed changes that its runs showed. The first runs found a harness
clock that could stand still and a start in which one tile missed the reset of the others,
both fixed in the harness. The later ones ended on start states that no run from reset
reaches: a credit taken from an empty counter while another came back, and then a loop of
dequeues from an empty VC, each returning a credit. The helpers ``credit_taken_from_count``
and ``pick_not_empty`` rule these out. With them the balance and lookahead assertions of
every link hold in the induction, and the last run (891 s) failed only on ``flits_counted``
of the injector link at tile 3, VN0 VC0. There the harness counted a credit take of the
injector in a cycle whose edge the injector's clock gate kept from it, so the injector neither
took the credit nor sent the flit. The harness now counts an injector take only at an edge
that reaches the injector. A run with that change (about 760 s) failed the induction on the
helper ``credit_taken_from_count`` of the mesh link from tile 3 west, VN0 VC0, which was not
looked into. The job is undecided, ``make formal`` fails, and the job is in the known issues.

The twins are in the bound top checker (``dv/checkers/euf_top_chk.sv``), which every
``tb_top`` test loads at 2x2 and at 4x4: ``a_credit_conserved`` of ``euf_link_chk`` on every
mesh link and, in ``gen_local``, on the injector and local output links; ``a_flits_counted`` of
``euf_flit_count_chk`` on the same links; ``a_la_then_flit`` and ``a_flit_after_la`` of
``euf_link_chk``; ``a_inj_cell_credits``; ``a_same_vector`` (the vector each tile takes at the
decision edge) with ``a_vector_is_or``; ``a_same_cfg``; ``a_same_round``; ``a_same_phase``.
The top checker also asserts ``a_edge_silent``, that no flit or lookahead leaves the mesh
edge, which no formal job proves (see below).

The proofs leave these open.

* Only the 2x2 array with 8 KB staging and 256-bit flits is proved. The 4x4 array runs the
  twins in simulation only.
* No job proves that nothing is routed off the mesh edge, where a flit would be lost. An
  induction over the stored routes of every VC needs helpers that were not written, so the
  edge is left to ``a_edge_silent`` in simulation.
* The properties say nothing about payload data, sample placement or masks, which the
  reference model checks in simulation.
* ``test_en`` is held low, so the proofs do not cover the forced-open clock gates.
* Once mapped, the arrays of three and six entries (the injector's cell queue, the VC
  buffers) have read multiplexers that can address a missing entry. The proof takes any
  value there, which only adds behaviour.


Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``make formal-mutants`` applies each row of ``dv/formal/mutants.tsv`` to its own copy of the
tree in ``build/formal_mutants`` and runs the row's job there as a bounded check of the row's
depth. A row passes only if the job fails on an assertion. These are deliberate test bugs and
never part of the product.

=====  =======  ===============  ==============================================  ==================
Bug    Job      File             Fault                                           Caught by
=====  =======  ===============  ==============================================  ==================
FM1    credits  ``euf_tgt.v``    the target returns a request's credit both      ``credits_balanced``
                                 when the request arrives and when it is         at the tile 0 local
                                 popped                                          output, VN1 VC0,
                                                                                 step 23 (cycle 11)
FM2    order    ``euf_ntf.v``    the notification node drops its south           ``node_near`` at
                                 neighbour from the merge                        tiles 0 and 1, step
                                                                                 17 (cycle 8)
=====  =======  ===============  ==============================================  ==================

Both rows ran as bounded checks of 40 steps (20 cycles) in ``make formal-mutants``, which took
25 minutes on this machine with other jobs running (FM1 1,521 s and FM2 1,241 s, in
parallel). FM2 is caught first by a helper, since the nodes of tiles 0 and 1 miss the bits of
tiles 2 and 3 in phase 2, before the decision phase of that window.

Known issues
------------

* The credits formal job is not yet decided (see Formal proofs), so ``make formal`` fails.
* At 2x2 with E = P/2 and all sources a round takes about 270 cycles and BUSY is set in nearly
  every window, so commit_skew runs the F-engines at about 40% of the beat rate from START_TS.
  The specification runs that combination at full rate only with at most P/2 sources.
* At S = P each egress port needs 129 cycles per round for its 129-beat block, one more than
  the 16 slots. After an X-engine stall the rounds therefore run at a mean of 129.0 cycles
  (top_xeng_pause), not back to back at 128 cycles as the interface specification states in
  its barrier rule, and a backlog drains at 7 cycles per round rather than 8.

Not yet covered
---------------

Every corner case that the requirements list has a top-level test.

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
