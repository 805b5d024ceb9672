Verification
============

The top-level testbench drives all ports of ``euf_top`` and checks every egress sample against a
transaction-level reference model. It is written from the interface specification and the
observation points it names, and apart from the cover modules (section Functional coverage) it
reads nothing else inside the tiles.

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
* A reset monitor in the bench and the bound checker each hold the port cycles of every reset
  that the interface specification gives (section Reset): ``s_axis_tready`` low in cycles L+1
  to H+1 and high in every other cycle, PREADY low in L+1 to H+2 and high in H+3 unless a
  tile-window access was set up in H+2, and egress valid low in L+3 to H+2
  (``a_tready_reset_cycles``, ``a_pready_reset_cycles``, ``a_pready_opens``,
  ``a_egress_valid_reset_cycles``). The X-engine models skip the egress cycles L to H+2, and
  the cell monitor and the link checks restart after H+1, because the units run to edge L+1 and
  are in reset to edge H+1. After a reset of one cycle that lies past the cycles with ``rst_n``
  low. With the ready outputs of the earlier RTL (gated by ``rst_n``) and with a copy that
  opened them one edge early, top_reset failed on these checks (deliberate test bugs on
  copies, not kept).
* No bound checker uses a sample of its unit taken at an edge at which the unit is in reset.
  Such a sample is cleared at that edge, or the property that reads it starts only at an edge
  at which the unit is out of reset. A disable on the unit's reset does not cover it, because
  the attempt that starts at the last edge of a reset already sees the reset released. After a
  reset of one cycle that edge (H+1) is the only reset edge, and what the unit drove in cycle
  H+1 was discarded by its reset. top_reset carries such resets with a tile-window read in
  flight at each edge, with central accesses in cycles H and H+1 and with FORKS counted.
* The bound checker ``dv/checkers/euf_top_chk.sv`` holds the port handshakes, the reset
  behaviour at the ports, equal phase, vector, round count and active configuration at every
  tile, and the credit balance and flit counts of every mesh link, injector link and local
  output link. These are the concurrent twins of the formal properties. It also fails any tile-window access that is not complete
  256 cycles after its setup phase, counting both ends as the interface specification does, so
  every top-level test and both smoke tests carry the tile-window bound. With the bound set to
  22 and 23 in a copy, smoke_4x4 failed and passed on its tile 15 read of 23 cycles.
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
that do not need 16 ports run at 2x2, and a 4x4 test whose purpose the 2x2 array shows has a 2x2
form in ``make test`` (section Test tiers). Every test ends with a ``result: N passed, M failed`` line
and with ``$fatal`` when anything failed.

Test plan
---------

Every test below runs in ``make regress``, under the name in the first column, and every one but
those of the regress-only table (section Test tiers) runs in ``make test`` as well. A test passes
only when the simulator exits 0 and the bench prints its closing pass line with no failure. The
statuses are from ``make test`` on the current RTL, and those of the 2x2 forms from one run of
each on the current tree (``make test TESTS=...``, seed 1).

Router bench (``dv/tb/rtr``):

The router bench drives all five inputs of one router (tile (1, 2) of a 4x4 mesh) with
upstream models that send each flit's lookahead one cycle ahead, and takes all five outputs
into sinks that return credits as a router input does. It is written from the interface
specification (sections Cell and flit formats and Router bypass) and the microarchitecture
(section Router), and reads only the router's ports, the observation points and the buffer
and credit counts that the bound checker also uses. The directed cases plan each flit for a
given cycle, and the sinks can hold or free single output VCs at a given cycle. The rank and
hold cases (Design review, rows B-8 to B-13) also read the SA-O requests and ranks at the
router's ports, and each failed on the router before the fix of its row (rtr_vn1_pointer on
the router of commit b59a3b5, the others on that of commit b8085cc).

The statuses of the router and forking router bench tests are from one run of all 50 on commit
050b27d (``make test TESTS=...``): 49 passed, and rtr_queue_mixed_both failed as its known
issue.

==========================  ================================================================  ========
make test name              What it checks                                                    Status
==========================  ================================================================  ========
rtr_all_a, _b, _c           single packets on an idle router (every flit in one cycle),        passes
                            streams, random, adversarial, hot-spot, all-to-all, full VCs and
                            credit starvation, reset in traffic (a flit whose lookahead came
                            in the last reset cycle goes through the buffer)
rtr_la_free                 a packet alone from every input to every output it can reach,      passes
                            VN0 and VN1, and two cells back to back on the two VCs of one
                            input: every flit on the output link in the cycle after it is
                            on the input link, a lone head on VC0, the second cell on VC1
rtr_la_two                  two heads for one output in one cycle, six input pairs: exactly    passes
                            one bypasses, with its first payload flit, on VC0; the other is
                            buffered (three cycles), takes VC1 and beats the winner's next
                            lookahead; the output is busy in every cycle until both cells
                            have left; the same for two VN1 flits; of eight ties of one
                            pair neither input wins all
rtr_queue_mixed             input W sends four cells to S on its VC0 and four to E on its     passes
                            VC1, in turn, while N sends four cells to S and local four to E,
                            all at full rate: the link of S carries a flit in every cycle
                            from its first head to its last tail in which a flit for S has
                            waited three cycles or more in the router (40 flits in 41
                            cycles, one cycle with no flit for S in the router), and a
                            failure names the idle cycles
rtr_queue_mixed_both        the same traffic from E (to N and W), W (to S and E) and local    fails,
                            (to E and N), with both outputs of each case checked: W and E     known
                            idle for five cycles near the end of the first and the second     issue
                            case, and E and N for one cycle each in the third, each time
                            with a flit of the input that feeds both outputs waiting
                            (README, Known issues)
rtr_la_vs_buf               a head's lookahead in the cycle in which a buffered VN1 flit       passes
                            requests the output (outputs E, S and local): the buffered flit
                            leaves as if alone, and the whole cell goes through the buffer
                            in three cycles a flit; a buffered head written in the cycle
                            in which a lookahead head takes VC0 is held for one cycle, so
                            the next payload lookahead still bypasses and the head leaves
                            on VC1 after four cycles
rtr_la_swap                 design review row 2: the same buffered flit timed at each flit     passes
                            of a bypassing cell and at two cycles either side, outputs E and
                            N: the flits ahead of it bypass, it takes the slot of the flit
                            it meets, and that flit and the rest of the cell take three
                            cycles each, so no flit overtakes an earlier one
rtr_la_nocredit             VN1: a flit into an empty output VC bypasses, one with a single    passes
                            credit is buffered, one with none waits for the credit and
                            leaves at least two cycles after it, and the other VN1 VC
                            still bypasses. VN0: with both output VCs holding a cell, and
                            then with one VC a credit short, a head waits and leaves only
                            after the last credit of that VC, on that VC
rtr_la_local                every input into the local output, VN0 and VN1, in one cycle,      passes
                            and two heads for the local output in one cycle
rtr_la_reset                reset in each of eight cycles of a cell's crossing, with three     passes
                            other packets in flight: the links are silent from the second
                            reset cycle, no flit from before the reset appears after it,
                            buffers are empty and credits full, and a lookahead in the
                            first cycle after reset takes the bypass
rtr_va_turn                 input E streams an 8-flit packet to N, a flit every six cycles,    passes
                            while S, W and local send eight cells each to N back to back; a
                            cell from E on its other VC, whose head comes after the first
                            cell of each other input and ahead of their second, must take a
                            VC of N before the slow packet ends, after at most four heads of
                            other inputs
rtr_head_order              heads waiting for N leave oldest first: a head of W VC0 that bid   passes
                            and lost leaves ahead of a later head of W VC1, across cycles in
                            which W picks nothing; a head of W that waited 24 cycles longer
                            leaves ahead of a head of E that the round-robin order favours;
                            and a buffered cell of W for N leaves in five consecutive cycles
                            while W also holds a cell for E whose VC frees 0 to 7 cycles
                            after one of N. The first two fail on the router before the
                            SA-I hold and the SA-O age classes
rtr_head_order_south        the two-input case of rtr_head_order at S: a head of W that        passes
                            waited 24 cycles longer leaves ahead of a head of E. At this
                            router N is the output toward BF_TILE, whose rank SA-I
                            registers apart from the rank for the output of a pick's own
                            route (mutant M74)
rtr_age_new_head            two heads bid for N in the cycle after a VC of N frees: a head    passes
                            of E that waited 20 cycles (rank 00111) and a head of W that
                            arrived one cycle before, and then in that cycle, behind a cell
                            of its VC that waited 45 cycles for S. The head of W ranks 00000
                            and leaves second (B-8)
rtr_age_bound               a head of W that waited 32 cycles, and then 33, up to the cycle   passes
                            in which N frees a VC, against a head of E that waited 20: W
                            bids with the top class (01111) against 00111 and leaves first,
                            the first time against the round-robin order of N (B-9)
rtr_head_starve             a head of W for N over 12 rounds in which the sinks free a VC of  passes
                            E and, two cycles later, one of N, while W reads a held cell for
                            E and S sends a cell to N in every round: the head must leave
                            before all 12 cells of S have taken a VC of N (one does, and the
                            head leaves 50 cycles after its arrival) (B-10)
rtr_head_vn1                E and S stream 200 VN1 flits each to N on both VCs while a VN0    passes
                            head of W waits for N with both VN0 VCs of N free: the head must
                            leave before the streams end (it leaves 36 cycles after its
                            arrival) (B-11)
rtr_vn1_pointer             N frees a VC in about one cycle in five, E and L send 30 cells    passes
                            each to N on both VCs, and W sends 400 VN1 flits and one cell to
                            N: once the head of W has waited 32 cycles, at most 18 heads of
                            E and L may take a VC of N ahead of it (one does) (B-13)
rtr_fork_hold_branch        forking router bench (``tb_rtr_fork``) at the router of BF_TILE:  passes
                            the branch toward BF_TILE of a forking cell A in VC0 of W bids
                            and loses to an older cell, its branch to E leaves whole, and a
                            later cell C in VC1 of W waits for the output toward BF_TILE.
                            The branch of A takes the next free VC there ahead of C (B-12)
rtr_fork_hold_branch_young  the same with shorter waits, so that the branch of A is below     passes
                            the top class at the pick (28 cycles, checked) and only the SA-I
                            hold keeps it ahead of C
rtr_bypass_random,          random traffic at three loads and once with test_en high, both     passes
rtr_bypass_random_b         paths taken (bypassed share 57%, 35% and 26% of VN0 flit-hops,
                            36% with test_en high, seed 4; _b runs seed 7)
rtr_random_state            the random loads from a random start state of every router         passes
                            register
rtr_bypass_random_w64       the random loads with FLIT_W = 64, the narrowest flit the          passes
                            specification allows
rtr_gate_wake               VN0 flits into an input whose buffer clock is off, checked off     passes
                            in the cycle before each flit's lookahead. For six input and
                            output pairs, a cell that finds both output VCs taken is
                            written into the woken buffer, held, and leaves whole once the
                            sink frees a VC. A cell with its flits eight cycles apart
                            bypasses until a buffered VN1 flit takes the output at flit 1,
                            2, 3 or 4, and from there each flit is written into a buffer
                            whose clock went off in the gap and leaves in three cycles
                            (126 flits into a gated input)
==========================  ================================================================  ========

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

The router checker (``dv/checkers/euf_rtr_chk.sv``) adds two assertions on the arbitration in
every bench that builds the router.

* ``a_pick_rank``: the checker stamps the arrival of each VN0 head. A head picked by SA-I in
  cycle c that arrived in cycle a bids from c + 1 with rank {0, class}, where the class has
  one bit for each of 4, 8, 16 and 32 cycles that c - a reaches. A later flit of its cell
  bids 11111 and a VN1 flit 01111, at the output of the route and at the output toward
  BF_TILE alike.
* ``a_top_head_passed``: once the head of a VN0 branch has waited 32 cycles without a
  downstream VC, its output gives VCs to at most 18 heads of other cells before the branch is
  granted, and to at most 5 from one input, buffered and lookahead heads both counted
  (microarchitecture, section Router).

The router bench also builds and runs in Verilator 5 (``--binary --timing --assert``). The
runs of rtr_all_a, the seven directed bypass cases and rtr_bypass_random there gave the same
closing lines as in the simulator. rtr_all_b, rtr_all_c and the random start state were not
run in Verilator.

Other unit benches:

===========================  ==================================================================  ========
make test name               What it checks                                                      Status
===========================  ==================================================================  ========
inj_a, inj_b                 injector and tile target: read timing one slot ahead, head and      passes
                             payload fields, misses, done against its definition every
                             phase 0, back-to-back rounds, slip under congestion, VN1 between
                             cells, schedule tables, counters and window errors; the cell
                             kind in every head and lookahead from the round's selection, with
                             bf_sel and bf_j random outside ``rnd_start``, selected rounds back
                             to back with the last cell of one still leaving, BF_EN clear, and
                             the selection changing every round under congestion; the target
                             as at BF_TILE (FORKS, BF_BLOCKS, BF_DROPPED, BF_MASKED, BF_DROP)
inj_no_bf                    the injector bench with the target of a tile other than BF_TILE:    passes
                             FORKS counts, the three port counters read zero, no BF_DROP
pwr_bf                       clock gates of the beamformer ejector and sequencer at BF_TILE      passes
                             and at another tile against the rule: BF_EN of the active or
                             armed pending configuration with run set, one cycle late, or the
                             unit's busy line, open in reset and under test_en; directed
                             steps and 6,000 random cycles with one-cycle resets
ejc_a, ejc_b                 ejector and sequencer: cells of several rounds in any order on      passes
                             both VCs, every layout and format, drain-bound release with
                             masks, late cells including one in the release cycle, BUSY on a
                             round-table clash, backpressure patterns, one beat per cycle,
                             release to header valid as the interface specification gives
ejc_dec_early                the ejector bench with each decision one cycle after its            passes
                             release, ahead of the block's first flit: the header still
                             waits for that flit, 6 cycles after the release at 8+8
ejc_bf_a, ejc_bf_b           beamformer ejector and sequencer (BF_MODE 1) alone: slot or drop    passes
                             at every round start against a model of the ring and round
                             table, any channel offset, copies missing, late, stray and of
                             dropped rounds, a round dropped on a held entry, drain expiry
                             with a dead source, layout changes, stalls of 4,000 to 12,000
                             cycles at S of 4, 8 and 16 (one over 256 rounds, so rounds
                             meet held entries with their own 8-bit number), every selected
                             round one block or one drop, BF_MASKED and bf_block counts,
                             header bf bit, release to header valid, reset in mid-traffic
mode_a, mode_b,              mode controller and notification node in 2x2 and 4x4 meshes         passes
mode_random_state            against a rule model: identical state at every tile, vector is
                             the OR of the own bits, barrier rule, commit, nack, arming,
                             activation only between rounds, halt and resume; bf_sel and bf_j
                             every cycle against the channel rule applied to the round's
                             configuration and group, random selections in the random
                             commits, and directed cases for each stride, BF_HI on the
                             channel, a range cut at both ends, BF_EN clear, a range past
                             N - 1 across the end of a frame and a commit that changes the
                             comb while rounds run back to back
mode_shrink_behind           the mode bench with one more case: a commit that halves the         passes
                             frame arms with no port past START_TS and activates with the
                             pointer beyond the new frame's end, then a frame jump skips
                             nothing and a near step wraps to the next frame
stg_a, stg_small,            ingress and staging at 64 KB and 8 KB: every read cell against      passes
stg_random_state             an independent pattern, skew and FORCE, the 4,096-cycle window,
                             start-up skew, position recycling (safe and unsafe), late,
                             stale, overflow, header rules, short and long frames, link down,
                             a round start (with a read), release end, scrub and flush on
                             the cycle of the writer's slot lookup, an abort ahead of it,
                             loads with a group in flight, a load with a stale slot, a
                             dead port before a commit, a start or take on each
                             scrubber step, and a round start on the one edge of a
                             gated staging after the pointer has moved
stg_gap_* (14)               an arrival in the cycle right after a pointer move, judged          passes
                             against the pointer in force: the seven cases of
                             ``suite_stg_gap.mk``, each at 64 KB (``stg_<case>``) and at
                             8 KB (``stg_<case>_small``). gap_backward: a backward load from
                             group 40 to 0 with group 25's first beat in the cycle after
                             (one flush, kept, LATE only for groups 0 to 24).
                             gap_backward_full: the same load onto a staging whose every
                             slot is held, in a phase 0 cycle with the stream past group 0
                             (one flush, no OVERFLOW, held groups never released, the rest
                             of the frame and the next frame whole). gap_backward_flush: a
                             flushing load back by a frame with a first beat in the cycle
                             after (kept, no event). gap_step and gap_jump: a first cell
                             in the cycle after a step and after a frame jump (taken over
                             the passed group, which counts LATE once, no OVERFLOW,
                             released whole). gap_gated_load: the jump judgement after the
                             pointer moved with the staging clock off (no flush, group
                             kept).
                             gap_flush_first: a first cell in the flush cycle (no event).
                             Every case failed on the RTL before the fix
stg_gate_random (2)          the staging clock closed at random in every cycle in which its      passes
                             wake lines are low, at 64 KB and at 8 KB
                             (``stg_gate_random_small``): a frame at full rate, frames
                             paused after every group and one frame skipped, pointer steps,
                             frame moves and round starts with the staging empty, then a
                             frame, the gap_step and gap_jump cases and two soak runs, with
                             the gate open in half, a third, a quarter, an eighth, a
                             sixteenth or none of those cycles. Every read is checked
                             against the pattern and every group is released whole or
                             counted. Checks on the free clock compare every round start and
                             every first cell on a held slot with the slot registers, the
                             round's group and the pointer in force. The case passed on the
                             RTL before the fix as well (Design review, row S-16)
stg_start_far_down,          a stream past START_TS goes down on a halted fabric, and a load     passes
stg_start_far_down_small     two frames back is taken with the far bit clear: the frame sent at
                             the loaded START_TS is released whole, with LEN_ERR once and no
                             other event (Design review, row S-18)
stg_start_high_water,        the high water of the layout term on a fabric halted at (A, 0):     passes
stg_start_high_water_live    the port holds groups 0 and 1 of frame A + T, goes down and
and both with ``_small``     restarts behind with a header-only frame A. A layout change at
                             A + T must be refused and one a spectrum later taken. In
                             stg_start_high_water the port goes down again and a load a frame
                             back empties the staging, after which a change at A + T is taken
                             and one at A, the down port's position, is still refused. In
                             stg_start_high_water_live the load comes while the restarted
                             stream is up, so the flush keeps frame A, which still refuses a
                             change after the stream restarts at A - T. Every event counter is
                             checked. All four failed on the RTL of commit b59a3b5 (Design
                             review, row S-19)
smoke_2x2,                   top level at 2x2 and 4x4: ports in reset, registers, tile           passes
smoke_4x4                    windows over VN1, refusals while pending, commit applied and
                             refused, halt, clock enables of an idle tile
===========================  ==================================================================  ========

The six start-bit cases (stg_start_far_down and the two high-water cases, each at both sizes)
passed in one run on commit 050b27d (``make test TESTS=...``). The ingress checker's
``a_start_bits`` keeps its own high water of the headers accepted since the last staging flush,
from the header decisions and the flush, and checks the start bits against it in every bench
that builds the ingress.

stg_gate_random was run once on the RTL before the change (commit b465062), with the bench's
two new ports left out and its start select tap pointed at the old register. It passed at both
sizes (37 and 35 checks), because the staging's busy term never closes the clock at an edge
where the old registered terms are used (Design review, row S-16). On copies of the new RTL
with the wait for an announced first cell, or the occupied slots, taken out of busy (the
faults of FG1 and FG2), it failed at both sizes, on the staging checker's view and ready
assertions, the bench's data checks and its free-clock checks. The gated wake case of stg_a
counted the start select of the old RTL going stale at the one edge of a gated staging (one
start whose select named another slot). The select now comes from the round's group, and the
case expects none.

Top-level tests (``dv/tb/top``):

========================  =====  ====================================================  =========
make test name            Mesh   What it checks                                        Status
========================  =====  ====================================================  =========
top_model                 2x2    the model maps every sample one to one for every      passes
                                 format, source and egress count
top_e2e, top_e2e_2x2      4x4,   16 (4) sources, 8+8, reset schedule, 3 frames of      passes
                          2x2    1,024 channels, every sample, block order, ROUNDS,
                                 SKIPS and every tile's counters
top_numpy                 2x2    NumPy spectra (seed ``numpy_e2e_a``) checked against  passes
                                 the NumPy blocks and the model
top_target1_ref,          4x4    target 1 with the reference schedule, 8+8 and 4+4:    passes
top_target1_44_ref               every port at 51.2 Gb/s for 50,000 cycles after
                                 warm-up, tready never low, nothing lost
top_target2_ref           4x4    target 2 with the reference schedule: cell latency    passes
                                 at most 64 cycles, every tile takes the OR of the
                                 own bits of each window
top_target1,              4x4    targets 1 and 2 with the rotation schedule, written   known
top_target1_44,                  into every tile over APB (``+SCHED=rot``)             issue
top_target2
top_reset                 2x2    resets of 20 cycles and of one cycle in traffic, of   passes
                                 16 cycles and of one cycle alone, a header on every
                                 port and a CTRL, RFI_INDEX or SCHED[1] read set up
                                 in cycle H of each: headers taken at H+2, the CTRL
                                 read done in H+3, SCHED[1] at its reset value within
                                 the tile-window bound, a stalled egress beat held to
                                 L+2, reset values, traffic again. Then, after a run
                                 with the beamformer on, a reset of one cycle at each
                                 edge of a SCHED[1] read (the written entry if done
                                 by edge L, else the reset value, FORKS zero after),
                                 a commit and a halt written in cycle H, and ACTIVE,
                                 BF_RANGE_ACT and BF_SEL_ACT accessed in cycle H+1
top_reset_4x4             4x4    the same at 4x4, in make regress                      passes
top_errors                2x2    a flipped sync bit and a duplicate frame per port     passes
top_skew                  2x2    port 1 starts 3,000 cycles late, nothing lost         passes
top_dead                  2x2    port 3 stops in mid-frame, its cells masked           passes
top_backpressure          2x2    X-engine random, burst and 2,000-cycle stalls         passes
top_egress_toggle_2x2,    2x2    X-engine ready high in every second cycle, 8+8 and    passes
top_egress_toggle_44_2x2  2x2    4+4: a beat in every ready cycle inside a block
                                 (16,384 per port), every block matched
top_random_state_a, _b    2x2    e2e from a random start state of every register       passes
top_commit_dead           2x2    a dead source, then a commit that halves the sources  passes
top_silent                2x2    silent links past the timeout: the pointer stays at   passes
                                 (START_TS, 0), then nothing lost
top_bad_ts                2x2    one port 1,000 frames ahead, resynchronised: only it  passes
                                 is masked
top_commit_skew           2x2    4,096 cycles of skew and a commit that halves the     passes
                                 egress ports: nothing lost
top_commit_add            2x2    a commit that adds sources: their first frame kept    passes
top_recycle               4x4    adversarial recycling schedule at 8 egress ports:     passes
                                 no corrupted sample, every loss counted
top_xeng_pause            4x4    full load with the reference schedule, every          passes
                                 X-engine stopped for 2,000 cycles: nothing lost,
                                 tready never low, then rounds at the egress bound
                                 (mean 129.0 cycles, 217 of 248 at 128) until the
                                 backlog of 13 groups drains in 32,023 cycles, then
                                 one round every 136 cycles, with one 144-cycle
                                 interval allowed per 8 frames because each
                                 frame's header beat drifts the arrivals by one
                                 cycle against the windows
top_halt_resume           2x2    halt in frame 1 for 10,000 cycles while the           passes
                                 F-engines send, then a commit with run set and
                                 START_TS at the next frame: output resumes without
                                 reset, every block from START_TS whole, each of the
                                 114 groups lost per port counted once as LATE or
                                 OVERFLOW, STATUS, IRQ HALTED and APPLIED
top_dead_full             4x4    full load with the reference schedule, port 5 dead    passes
                                 from frame 1, drain bound 96, link timeout 512: no
                                 LATE or OVERFLOW, port 5 masked in every later
                                 block, one round per group delivered (185 in
                                 25,124 cycles)
top_mode_88_16_16_1k,     4x4    one mode each at full rate, named by format,          passes
top_mode_44_8_16_1k,             sources, egress ports and channels: every F-engine
top_mode_88_4_16_4k,             sends, ports above S are dropped without an event,
top_mode_88_8_8_8k,              ingress at 51.2 Gb/s, egress at its data rate,
top_mode_44_4_8_8k               tready never low, every sample, ROUNDS, SKIPS and
                                 every tile's counters, one activation on a round
                                 boundary; 8 sources into 8 egress ports commit the
                                 variant schedule
top_mode_44_16_8_4k       4x4    16 sources into 8 egress ports at full rate: tready   passes
                                 never low, every block that arrives checked under
                                 its mask, each group a source lost counted once as
                                 OVERFLOW or LATE there, ROUNDS and SKIPS against the
                                 groups delivered and passed, cells and masks per
                                 tile (143 of 256 groups delivered, 1,824 source
                                 groups lost, all counted as OVERFLOW)
top_mode_walk_a, _b       4x4    eight commits under traffic on named seeds, each      passes
                                 changing a random set of format, sources, egress
                                 ports, channels (1,024 or 1,536) and schedule (two
                                 slots swapped), one frame apart: every sample, every
                                 counter, every change in one cycle at every tile in
                                 phase 0 after a window with all done bits, the first
                                 cells after it of one new round, and every changed
                                 table taken from that round on
top_mode_stall            4x4    8 sources, 8+8 into 16 egress ports, then a commit    passes
                                 to 4+4, 8 egress ports and the variant schedule,
                                 armed before the ports reach START_TS; every
                                 X-engine stops for 3,000 cycles a few rounds before
                                 the pointer gets there, so the change lands in the
                                 stall (cycle 8,930 in 8,415 to 11,415): nothing
                                 lost, tready never low, every sample and counter,
                                 the new table from the round of the change
top_mode_88_16_16_1k_2x2  2x2    each of the six tests above at 2x2 with the same      passes
and the other five mode          format, channels and frames, and the sources and
tests with ``_2x2``              egress ports of the same codes (16, 8 and 4 sources
                                 are 4, 2 and 1, 16 and 8 egress ports are 4 and 2),
                                 on the rotation, which is the reset schedule and
                                 every mode table at 2x2: every check of the 4x4
                                 form. At 2 sources into 2 egress ports the egress
                                 runs at 54.40 Gb/s, its full rate, and 4 sources
                                 into 2 ports delivered 163 of 256 groups with 385
                                 source groups lost, all counted as OVERFLOW
top_mode_walk_a_2x2,      2x2    the walks of the same seeds at 2x2, each schedule     passes
top_mode_walk_b_2x2              change two slots of the rotation swapped
top_mode_stall_2x2        2x2    top_mode_stall at 2x2: 2 sources into 4 egress        passes
                                 ports, then a commit to 4+4 and 2 egress ports,
                                 which lands in the stall (cycle 8,906 in 8,392 to
                                 11,392)
top_sched_reload          4x4    new tables (the reference in another slot order)      passes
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
top_sched_reset           4x4    every tile's SCHED and SCHED_ACT read the reference   passes
                                 schedule after reset, a commit keeps it, and full
                                 load runs without a table written
========================  =====  ====================================================  =========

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
top_dead_midcell_2x2,  the cases above but top_xeng_stall_reads, top_xeng_stall_long   passes
top_hdr_backward_2x2,  and top_target4_skew, each at 2x2 on the reset schedule with
top_hdr_dup_2x2,       every check of its 4x4 form. Port 2 dies (irq 517 cycles after
top_hdr_gap_2x2,       its last beat), port 1 breaks its stream in the header cases
top_hdr_flip_2x2,      and port 3 is the second port of hdr_short, 4 sources become 2
top_hdr_short_2x2,     in commit_halve (4 cells in flight at the activation), ports 2
top_hdr_long_2x2,      and 3 start 4,232 cycles behind in skew_past, and port 1 is
top_commit_halve_2x2,  the late port of late_groups
top_skew_past_2x2,
top_late_groups_2x2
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
                               (measured: staging 1 cycle, the edge that updates
                               its jump judgement as the pointer leaves the loaded
                               frame; ejector and sequencer 0), their RAM inputs,
                               sequencer and ingress wide registers never change,
                               and their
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
top_test_en_2x2         2x2    the same at 2x2                                       passes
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

These tests close gaps left by the runs above: the tile-window bound at full load, an idle
tile's staging woken after the pointer moved without it, the wrap at 8,192 channels inside a
commit walk, and a random start state of the whole 4x4 array.

======================  =====  ====================================================  =========
make test name          Mesh   What it checks                                        Status
======================  =====  ====================================================  =========
top_window_reads,       4x4    full load on the reference schedule for 4 frames,     passes
top_window_reads_44            8+8 and 4+4, every X-engine dropping tready at
                               random in 2% of cycles: the counters of every tile
                               read over VN1 until the F-engines stop, every
                               second access at tile 15 (1,317 accesses in 32,859
                               cycles, 659 at tile 15). Every access within the
                               256-cycle bound (longest 37 cycles, at tile 15),
                               every value within the monitors' counts around it,
                               the error counters zero, every sample, tready
                               never low
top_staging_wake        4x4    8 sources and 8 egress ports for 2 frames, then a     passes
                               halt and a commit that loads the pointer 16,384
                               spectra ahead while the staging of tiles 8 to 15 is
                               gated. The pointer moves on 111 groups under
                               traffic, their staging enables high in 1 of 18,715
                               cycles (the edge that brings the staging's jump
                               judgement up to date as the pointer leaves the
                               loaded frame; 0 before the staging fixes of
                               release 1.0). Ports 8 to 15 run 2,000 cycles
                               ahead and are dropped until a commit back to 16
                               sources is
                               written 57 cycles before their header at its
                               START_TS, so their staging takes groups within a
                               few slots of waking: every sample, every counter,
                               no LATE, OVERFLOW or masked cell
top_mode_walk_wide      2x2    eight commits under traffic on the named seed         passes
                               mode_walk_wide_a, as in top_mode_walk_a, with two
                               commits in a row at 8,192 channels and one source
                               (P/4), so the pointer wraps at group 511 into the
                               second wide frame and out of it, every source and
                               egress count visited; 208,905 cycles of traffic
top_random_state_full   4x4    every register of euf_top from a random start state   passes
                               (seed named random_state_full_load), reset, then
                               top_e2e: 3 frames at full rate on all 16 ports,
                               every sample
======================  =====  ====================================================  =========

The two window tests give the same access times, because neither the VN1 timing nor the cell
timing depends on the format and the X-engines draw the same pattern.

A frame of 8,192 channels lasts 69,633 cycles at full rate, so top_mode_walk_wide runs at 2x2,
where the reset schedule is the rotation and every table of the walk is drawn from it. An
earlier draw of the walk at 4x4 was stopped after 16 minutes of wall time on a loaded machine,
with three of its eight commits applied and checked.

No run-time mode carries VN0 flits through an idle tile, so the gated router buffer woken by
data is tested at the router bench (rtr_gate_wake). A tile is idle only when S < P and E < P,
which at 4x4 means tiles 8 to 15 (rows 2 and 3) with 8 or 4 sources and 8 egress ports. The
sources then sit in rows 0 and 1, and every cell goes to egress tile j mod E, also in rows 0
and 1. XY routing moves a cell along its source's row and then along the egress tile's column,
so it never leaves the rows between the two, whatever the schedule table. At 2x2 the idle tiles
are 2 and 3, and the sources and egress tiles of those modes all sit in row 0.

The commit_dead, silent, bad_ts and commit_add cases were also run at 4x4 by hand and passed
(bad_ts with ``+SCHED=ref``); the suite keeps the 2x2 runs to stay near ten minutes.

The tests below (``dv/tests/suite_gap.mk``) put arrivals right at a pointer change, wake an idle
staging after the pointer has jumped without it and lower the drain bound under traffic. None of them needs 16
ports, so all run at 2x2.

A pointer change is decided at the end of phase 7 and is in force from phase 0. Lateness is
judged at the first beat of a group and the state of its slot at the first word of its first
cell, which reaches the staging 4 cycles after the cell's fourth beat, and each against the
pointer in force in that cycle. An on-time group is therefore never dropped but for lack of
room, and every drop is counted once under its own cause. The bench places a beat at an exact
cycle because every F-engine restarts its rate pattern after its start delay. It records the
cycle of every group's first and eighth beat and of every cell's fourth beat at the ports, takes
the rounds from ``rnd_start`` and the skips and frame jumps from the barrier rule applied to the
vector that tile 0 takes (``u_mode.obs_vec_taken``). Each test checks that its beats landed
where it put them and fails if one did not.

======================  =====  ====================================================  =========
make test name          Mesh   What it checks                                        Status
======================  =====  ====================================================  =========
top_gap_load_back       2x2    the fabric halts with the pointer at (frame 0, 40)    passes
                               while the ports fill the staging up to group 59 and
                               go down. They send frame 0 again, and a commit with
                               START_TS at frame 0 loads the pointer backward to
                               (frame 0, 0), which empties the staging. Port p
                               begins group 25 p cycles after the load: groups 0
                               to 24 are late (LATE 25 at each port), group 25 on
                               is kept, the pointer skips 25 groups, every sample
                               and counter, LINK_DOWN twice per port
top_gap_step            2x2    two sources, every X-engine stopped until the         passes
                               staging is full and one group has overflowed, then
                               rounds every 128 cycles against groups every 136.
                               The first word of the first group into a slot whose
                               group's round starts in t reaches the staging in t
                               (source 0) and t + 1 (source 1), before read 0 in
                               t + 2, so that group (50) is dropped at both sources
                               with one OVERFLOW each (11 per source, ROUNDS 117,
                               SKIPS 11). Every other group follows from the
                               staging rules and the pointer changes seen, and
                               every later cell into a releasing slot must come
                               after its read. Every mask, OVERFLOW, LATE, ROUNDS,
                               SKIPS, CELLS_SENT, CELLS_RECV and MASKED exactly,
                               and every VN0 head in its own slot
top_gap_step_after      2x2    as top_gap_step with the first words of group 50 in   passes
                               t + 3 (source 0) and t + 4 (source 1), after read 0
                               is made, so the group takes the freed positions and
                               is kept at both sources (OVERFLOW 10 per source,
                               ROUNDS 118, SKIPS 10)
top_gap_jump            2x2    frames 0 and 1 end with tlast on the first beat of    passes
                               group 40 (LEN_ERR twice per port), so the pointer
                               jumps to the next frame at the close of the round
                               of group 39, ahead of the next header. The jump
                               into frame 1 sets the distance from that round's
                               start (128 cycles). The header of frame 2 comes
                               early in the last round of frame 1, and the first
                               cell of its group 0 is complete in the last cycle
                               before the jump, its first cycle and the cycle
                               after, and port 3 begins the group in the cycle
                               after: every sample, SKIPS 48, every counter
top_gap_wake            2x2    two sources and two egress ports, so tiles 2 and 3    passes
                               are idle and ports 2 and 3 silent. A halt and a
                               commit load the pointer 16,384 spectra ahead with
                               their staging gated, the pointer moves 126 groups
                               under traffic (staging enable high in 1 of 39,568
                               cycles, the commit window), and a commit back to all
                               ports is written 60 cycles before the first beat
                               ports 2 and 3 ever send: every sample, no LATE,
                               OVERFLOW or masked cell, every activation
top_gap_wake_walk       2x2    as top_gap_wake, but the pointer moves 1,030 frames   passes
                               (4,120 spectra) under traffic. Ports 0 and 1 restart
                               that far ahead, so their first frame there is a
                               header error and the next one, in sequence, is one
                               too but moves their streams on (HDR_ERR twice), and
                               the pointer jumps frame by frame (SKIPS 65,920). The
                               commit back to all ports is armed while the pointer
                               waits at frame 2, more than 4,096 spectra before its
                               START_TS, with the staging of tiles 2 and 3 gated
                               (enable high in 0 of 19,417 cycles): every sample,
                               every counter, every activation
top_gap_drain_lower     2x2    sources 0 and 1, and source 1 stops for good in       passes
                               group 20 and goes down, so every later block waits
                               for the drain bound with it masked. A commit under
                               traffic lowers the bound from 400 to 96 cycles while
                               rounds closed under 400 are held, and the first
                               round closed after the change passes its bound while
                               the last one closed before it is still held. 1,000
                               cycles later every X-engine stops for 1,500 cycles.
                               Every sample, every counter (LINK_DOWN twice at
                               source 1, which the activation presumes up again),
                               and every release against the drain rule below
======================  =====  ====================================================  =========

The bench's drain rule in top_gap_drain_lower follows the interface specification, section
Ejection and the drain bound. Blocks leave in round order, and an incomplete block leaves no
earlier than its round's bound + 1 cycles after the close. Only the round at the head of the
order is due. Once its bound has passed, its next block must leave within 4 cycles with room in
the sequencer, counted from the expiry or the last release, whichever is later, and a full
sequencer must have room again within 1 + 8P + 8 cycles with the X-engine ready. The
specification does not say which bound a round takes when it closes in the window in which the
commit activates, so for that round the bench takes the lower bound for its earliest release
and the higher one for its latest. In the run that round took the new bound (its first block
left 293 cycles after its close, against 401 for the old one). All 3,072 blocks were released
(2,752 incomplete), none before its bound + 1 cycles, and at every tile the first round closed
after the change passed its bound while an older round under 400 held it back, and was released
within the rule. The old bound is above the range that keeps full rate with a dead source. With
two sources a round takes eight cells of an egress ring, so the rounds still run back to back,
which the case needs. The run passes all 2,609 checks of the bench with every assertion on
(``make build/test/top_gap_drain_lower.rc``).

The two step tests take the outcome of a first cell into a releasing slot from the read timing
of the interface specification, section Staging and lateness. With ``rnd_start`` in cycle t,
read 0 is made in t + 2, read 1 in t + 6 and read j of 2 or more in t + 8j - 6, so a first word
in t + 2 or earlier drops the group with one OVERFLOW, and one in t + 3 or later keeps it when
no link backpressure delays the reads. The reads are not observation points, so the bench rules
out the backpressure instead: every VN0 head must enter the router within its own slot of its
round (``u_inj.obs_head`` and its tag against ``rnd_start``), and the number of heads must equal
the cells kept (3,744 in top_gap_step, 3,776 in top_gap_step_after). Each placement must be the
only first word in the first slot of a release at its source, on its planned cycle, with cell 0
sent back to back. top_gap_step passes all 1,466 checks and top_gap_step_after all 1,496 (``make
build/test/top_gap_step.rc`` and ``make build/test/top_gap_step_after.rc``). The absence of
backpressure is inferred from the heads, not seen at the reads themselves. The same case was
also run by hand, outside the suite, with first words in t + 2 at source 0 and t + 7 at source
1. Group 50 was dropped at source 0 with one OVERFLOW. At source 1 it arrived before its slot's
release and overflowed, and group 51 was kept there in t + 7. Every counter and mask was as the
rules predict. Only the case's own check that both placements hit one group failed, as it must
for that pair of cycles.

The tests below (``dv/tests/suite_stream.mk``) check where the pointer goes once a port no
longer expects the group at the pointer, because it has taken the group's last beat or ended
its frame inside it. The ports then report NEAR or PAST for that group, never WAIT. Each test
runs at 2x2 in ``make test`` and at 4x4 in ``make regress``, with N = 1,024, 8+8 and E = P. The
bounds are taken from the barrier rule. A round starts within two windows of its last cell, takes
16 slots, and a step or jump is decided at its close, so the pointer leaves a frame within two
group times (272 cycles) of its last tlast. A commit applies at the boundary after the jump,
within three group times. The bench polls the pointer registers and STATUS against these bounds
and prints the vector that tile 0 took when a bound is missed.

The Status column gives the result of each test on commit 4f50dbb, the RTL of commit b8085cc:
the 2x2 forms in the CI run of ``make test``, and the 4x4 forms, under the same names without
``_2x2``, by ``make test TESTS=...`` on the same commit.
top_nack_layout_position_2x2 and top_nack_layout_position_44_2x2 passed again in one run on
commit 050b27d, with the ingress high water. The top_nack_layout_restart forms passed at 2x2
and at 4x4 on the RTL with the high water (commit c43e09c). Both 2x2 forms fail on the RTL of
commit b59a3b5, where the change from A + T is applied and the 64 blocks of the held groups
leave under the new layout.

=============================  ============================================================  ========
make test name                 What it checks                                                Status
=============================  ============================================================  ========
top_stream_short_2x2           every port sends the header of frame 0, the whole groups      passes
                               before group 2 (group 7 at 4x4) and one beat of it with
                               tlast, then nothing, with the link timer off. The pointer
                               reaches (ts0 + 4, 0) within 272 cycles of the last tlast
                               and stays there for 2,000 cycles (WAIT for the next
                               header). ROUNDS 2 and SKIPS 62 (7 and 57 at 4x4), LEN_ERR
                               1 and every other error counter zero at every port, every
                               block and cell count from the model
top_stream_last_drop_2x2       frame 0 whole and five groups of frame 1, with the link       passes
                               timer off, and X-engine 3 stalled for 5,000 cycles from
                               cycle 900, so the staging overflows and group (ts0 + 4, 4),
                               the last one sent, is dropped at every port (checked). The
                               pointer reaches (ts0 + 4, 5) within 32 rounds of two group
                               times after the last beat and stays there. ROUNDS equals the
                               groups delivered and SKIPS the rest of the 69 sent. For
                               every source the groups under its mask bit plus OVERFLOW and
                               LATE make 69, LATE is zero, CELLS_SENT is 16 per group
                               delivered, and every block matches under its mask
top_stream_commit_2x2          S = P, and a commit to S = P/2 from START_TS = A + T armed    passes
                               in the first group of frame A. Port p ends frame A inside
                               group 2 + (5p mod 8) and goes on at once with 44 groups of
                               A + T, link timer off. The commit applies within three
                               group times of the last tlast of frame A, with the pointer
                               in frame A + T, SKIPS of frame A only (55) and no port
                               down. Every block of frame A and of the remaining sources
                               arrives and matches the model, no OVERFLOW or LATE, LEN_ERR
                               1 at every port, and the pointer ends at (A + T, 44)
top_stream_commit_lto_2x2      as top_stream_commit with a link timeout of 300 cycles, so    passes
                               the dropped ports, which keep streaming, never go down. At
                               the end the remaining sources are down once each
top_nack_after_down_2x2        a halted fabric at pointer (A, 0), every port sends the       passes
                               header of A, groups 0 and 1 and 40 beats of group 2 with
                               tlast, then is silent for LTO + 150 cycles (LTO 300). Every
                               port goes down once, LTO + 2 cycles after its last beat.
                               Loads of START_TS = A - kT for k = 1 to 4 are applied
                               (STATUS, IRQ APPLIED, pointer (A - kT, 0), halt cleared)
                               and frame A - kT sent by every port is delivered whole with
                               no LATE and no skip. A load two frames back 100 cycles after
                               the last beat, with the streams kept, is refused and leaves
                               the pointer and the halt. Run at 4+4 as
                               top_nack_after_down_44_2x2
top_nack_layout_position_2x2   the layout term of the nack window against the last stream    passes
                               position and the high water, in three cases after a reset
                               each. (1) The ports are down at A on a halted fabric, as in
                               top_nack_after_down. A change to N = 2,048 from A is refused
                               (STATUS, IRQ REFUSED alone, pointer (A, 0), halt, ACTIVE and
                               the shadow CTRL kept, no second LINK_DOWN). The same change
                               from A + T is applied with the pointer at (A + T, 0), and
                               frame A + T is delivered whole with no skip. Groups (A, 0)
                               and (A, 1), which the forward load keeps and passes, count
                               LATE 2 at every port. (2) The same ports are loaded back to
                               A - 2T without a change, which empties the staging, and
                               restart there with frames A - 2T, A - T and A. A format
                               change from A, committed once every port has taken the
                               header of A - T, is armed (pending, not refused, 64 cycles
                               after the CMD write) and applied at most 161 cycles after
                               the last tlast of A - T (bound 408). All 192 groups are
                               delivered whole, LATE zero. (3) After frame F0 of a running
                               fabric, port 2 (port 14 at 4x4) sends F0 + 4T and F0 + 5T,
                               both outside the window (HDR_ERR 2). Format changes from F0
                               + 5T and F0 + 2T, ahead of every other port (F0), are
                               refused while the pointer stays at (F0 + T, 0) with ROUNDS
                               64. Every refusal and every load is decided within 64 cycles
                               of the CMD write (18 to 24 seen). IRQ_STATUS is checked
                               after each commit and at the end of each case. Run at 4+4 as
                               top_nack_layout_position_44_2x2
top_nack_layout_restart_2x2    a halted fabric at (A, 0) with LTO 300, every port sends the  passes
                               header of A + T and groups 0 and 1 without tlast, goes down,
                               and restarts behind with the header of A alone with tlast
                               (LEN_ERR). A layout change from A + T (4+4 to 8+8), behind
                               every position, is refused by the high water (STATUS 0x0a,
                               IRQ REFUSED, ACTIVE, pointer (A, 0) and halt kept, ROUNDS
                               0). Frame A + T in the new layout, after 1,000 silent cycles
                               or at the CMD write, is HDR_ERR 1 and no block leaves. (1)
                               The change from A + 4,096 is applied and empties the staging
                               without an event. (2) The change from A - T is refused, a
                               load to A - T in the old layout is applied, and after a halt
                               the change from A + T is applied. Each case ends with its
                               frame in the new layout delivered whole (1,024 blocks
                               matched, 64 rounds, no skip, LATE 0, LINK_DOWN 3). Every
                               outcome is the model's, decided within 18 to 26 cycles of
                               the CMD write. Run from 8+8 to 4+4 as
                               top_nack_layout_restart_44_2x2. On b59a3b5 both fail: the
                               change from A + T is applied and the held groups leave as 64
                               blocks of the new layout
top_link_down_short_2x2        frame A whole with LTO 300, every port down, a halt at (A +   fails,
                               T, 0), then frame A + T cut to 1, 2, 3 and 9 beats with       known
                               tlast, each on a down port and followed by silence. The       issue
                               ports go down 304, 303, 302 and 302 cycles after the last
                               beat, where the specification has LTO + 2 for every length
                               (README, Known issues)
=============================  ============================================================  ========

RFI flagging and requantization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests cover the power detector, the channel table, the requantizer and the flag and rq
bits of the egress header. Every status below is from one run of these tests on the current RTL
with ``make test TESTS=...``.

The detector bench (``dv/tb/rfi``) drives the ejector taps, the releases and the tile-target
table requests of ``euf_rfi`` directly, at P = 16 and, in the ``_p4`` runs, at P = 4. Its model
(``rfi_model.sv``) sums each cell from the flits it saw on the taps, keeps the accumulators and
a copy of the table, and checks every decision (flag, gain, DETECTED and FORCED) two cycles
after its release, against the old and the new value of an entry whose write is outstanding. It
also checks every table response, a response within 256 cycles of its request, and busy while
the unit holds work. A probe releases a block twice, against thresholds thr and thr + 1 that
bracket the power the test computed itself, so the power of a block is checked through the
decisions. The random cases take their seeds from the names given in
``dv/tests/suite_rfi_bench.mk``.

=======================  ============================================================  ========
make test name           What it checks                                                Status
=======================  ============================================================  ========
rfi_acc_clear_add,       in both formats, an allocation clears an entry in the cycle   passes
rfi_acc_clear_add_p4     of another entry's addition and one cycle before and after
                         additions: the added sum is kept, and a cleared entry holds
                         only the cells judged after its clear (at least two clears
                         with an addition)
rfi_cells, rfi_cells_p4  both formats and both VCs, cells back to back on one VC and   passes
                         interleaved, the format changing from flit to flit, random
                         placement and a full-scale block of P cells: every block's
                         power by probes, a judgement with the next cell's flit in
                         the tree, the largest block at P x 2^21
rfi_late, rfi_late_p4    cells dropped at their judgement, kept cells without flits,   passes
                         a round without detect (power zero), late cells after their
                         block's release (power kept), a release in the cycle after a
                         kept cell's judgement (included) and in a late cell's
                         judgement cycle (excluded), and releases right after
                         additions (only the block added to sees the sum, additions
                         on adjacent cycles both count)
rfi_decisions,           thresholds at, one above and one below the power, thr x n     passes
rfi_decisions_p4         one below it, thr 0, n 0, force with and without detection,
                         ``rel_detect`` low, one and two sources, the largest
                         threshold at full scale, every channel of one entry and a
                         channel at the end of the table, released back to back
rfi_table, rfi_table_p4  defaults after reset, index bits above the table ignored,     passes
                         writes across the wrap read back and used by releases, a
                         request in the cycle of a release (read and write, same and
                         other entry), a write against a release of its entry from
                         two cycles before the request to sixteen after it, a
                         request during a release in every cycle, and 400 random
                         requests and releases
rfi_reset, rfi_reset_p4  reset with flits in the tree, a decision pending and a write  passes
                         waiting, then a read, a release and an allocation in the
                         first cycle after it: defaults, index zero, cells summed
                         from zero; a second reset with a write in its first cycle
rfi_random,              60 rounds (200 in rfi_random_b) on random entries, formats    passes
rfi_random_p4,           and source counts, detect in 85% of them, stray late cells,
rfi_random_b             releases after the last cell or by the drain bound inside a
                         block, a ladder of thresholds 3% apart that brackets each
                         block's power, and table traffic throughout
rfi_random_idle_x,       as rfi_random with unknown values on every field of an idle   passes
rfi_random_idle_x_p4     tap, release or request
rfi_past_block           at P = 16, releases of blocks at and past the accumulator     passes
                         blocks of their round while an addition to another block
                         with the same low index bits is pending: such a block reads
                         zero power (failed on the detector before its release read
                         moved to the cycle after the release)
=======================  ============================================================  ========

The requantizer bench (``dv/tb/requant``) runs ``euf_requant`` alone. Its expected beats come
from the formula of the interface specification, computed in integers.

===================  ================================================================  ========
make test name       What it checks                                                    Status
===================  ================================================================  ========
requant_a,           three passes of 6,000 random beats with random offer and ready    passes
requant_b            patterns, a reset with beats in flight, and 2,000 beats with
                     offer and ready always high in at most 2,012 cycles. Components
                     favour -128, 127 and small values, and gains the exact halves,
                     unity, zero and 0xFFFF. Every beat, tlast and clip count, and
                     the stimulus must reach exact halves and clips of both signs,
                     zeroed and passed beats. requant_a runs on seed 1 and requant_b
                     on seed 2.
===================  ================================================================  ========

The top-level tests check every beat of every block against the model, headers with their
flag and rq bits included. The model decides each block from the tables written over APB.
``euf_rfi_mon`` reports each RFI_ENTRY write to it with its setup and PREADY cycles, and a
block released between the two may use either value. Each test ends with DETECTED, FORCED and
SATURATED of every tile against the model.

=========================  =====  ====================================================  =========
make test name             Mesh   What it checks                                        Status
=========================  =====  ====================================================  =========
top_rfi_model              2x2    the model itself: 30 requantized values (halves,      passes
                                  clips of both signs, gains 0 and 0xFFFF), the
                                  sample layout, the rq mapping and block length for
                                  every source and egress count, the table ordering
                                  rule (old before the setup phase, either up to
                                  PREADY, new from PREADY, refused writes removed,
                                  reset), detection at, above and below
                                  thr x n x 64, thr 0, n 0, detect clear and force,
                                  a zeroed rq block and its header bits, and a
                                  scoreboard probe that must count a missing flag
                                  and a one-bit data error as bad blocks
top_rfi_detect,            4x4,   detect set: channels toned at every source exactly    passes
top_rfi_detect_2x2,        2x2,   at their threshold and one step below it, a loud
top_rfi_detect_44          2x2    tone in one source and random data just above and
                                  below their threshold, flagged exactly when the
                                  power reaches it (top_rfi_detect_44 at 4+4)
top_rfi_detect_off         2x2    the same with detect clear: no block flagged          passes
top_rfi_force              2x2    force with thr 0, force with a detection, force       passes
                                  above the power and a detection alone, two frames:
                                  every flag, DETECTED 4 and FORCED 4
top_rfi_force_nodetect     2x2    the same with detect clear: the forced channels       passes
                                  flagged (FORCED 6), the threshold alone flags
                                  nothing
top_rfi_zero,              2x2    detect and zero: detected and forced channels leave   passes
top_rfi_zero_rq                   with zero data and their flag, the others
                                  unchanged; with rq every block carries the rq bit
                                  and clipped components are counted
top_rfi_gain,              2x2    rq with gains 0, 0x0100, 0x0555, 0x0800, 0x0FFF,      passes
top_rfi_gain_half                 0x1000, 0x1800 and 0xFFFF on toned channels and
                                  random data, at S = E = P and (top_rfi_gain_half)
                                  at P/2: exact halves and clips of both signs in the
                                  stimulus, every requantized sample and SATURATED
top_rfi_masked             2x2    detect with the last source dead from frame 1, so     passes
                                  later blocks release by the drain bound: a tone at
                                  every source flags at thr on full and masked blocks
                                  alike and not one step below, and a tone on the
                                  dead source alone flags only before it died
top_rfi_nosource           2x2    one source and a drain bound of 0, so blocks of the   passes
                                  last slots release before their only cell: blocks
                                  with n = 0 are seen and follow the model (never
                                  detected), present blocks at thr are flagged
top_rfi_last_cell,         4x4    a full-scale tone at every source with thr exactly    passes
top_rfi_last_cell_dead            at the block's power, and one only in the source
                                  whose cell comes last in the round with thr at the
                                  block's power: both flagged, that cell last in at
                                  least one block, no block released less than 5
                                  cycles after its last tail. With a source dead from
                                  group 10 of frame 0, frame 1 releases by the drain
                                  bound and a tone in the dead source no longer flags
top_rfi_numpy,             2x2    NumPy spectra with tones, tables and expected         passes
top_rfi_numpy_b,                  blocks from ``dv/scripts/gen_rfi_vectors.py``: the
top_rfi_numpy_c                   model against NumPy block by block before the run,
                                  then every beat against both, at least one block
                                  flagged. Case a requantizes and zeroes flagged
                                  blocks, b flags them and passes the data, c zeroes
                                  flagged blocks of a 4+4 stream
top_rfi_target1            4x4    target 1 with rq, detect and zero at 16 ports,        passes
                                  tables of 32 entries per tile, skew up to 32
                                  cycles: tready never low over 50,000 cycles after
                                  5,000 of warm-up, every ingress port above 51.1
                                  Gb/s, every egress port above 99% of the rate of
                                  1 + 4S-beat blocks, every block with rq, every
                                  flagged block zeroed, every tile-window access
                                  within 256 cycles
top_rfi_target1_detect     4x4    the same with detect alone at 8+8, blocks of 1 + 8S   passes
                                  beats
top_rfi_target1_detect_44  4x4    the same with detect alone at 4+4                     passes

top_rfi_target2            4x4    target 2 twice on one skew, without the RFI bits and  passes
                                  with rq, detect and a table: cell latency at most
                                  64 cycles, with the same maximum in both runs
top_rfi_target3_idle       4x4    8 sources and 8 egress ports with rq and detect:      passes
                                  the staging, ejector, sequencer, power detector and
                                  requantizer enables of tiles 8 to 15 high in at
                                  most 1% of a 50,000-cycle window, those of the
                                  working tiles high at some time, tready never low
top_rfi_latency            4x4    four sources into every port, so that every release   passes
                                  finds the sequencer empty, in five runs on one
                                  skew (8+8 with no RFI bits, with rq and detect and
                                  with detect and zero, 4+4 with no RFI bits and with
                                  detect and zero): every 8+8 header 6 cycles after
                                  its release, every 4+4 header 9 (5 + min(S, 6)),
                                  and the earliest release exactly 5 cycles after
                                  its completing tail
top_rfi_commit_modes       4x4    six commits under traffic at 8 sources, each          passes
                                  changing rq, detect or zero and some the format
                                  or E (16 and 8), with the mode's schedule and
                                  forced, thresholded and gained entries at tiles e
                                  and e + 8: every sample, flag and counter, every
                                  activation, no ingress loss and no error event
top_rfi_commit_modes_2x2   2x2    the same six commits at 2x2 (2 sources, E of 4 and    passes
                                  2) on the rotation tables, entries at tiles e and
                                  e + 2: 7,168 blocks, 198 flagged (119 detected, 79
                                  forced), 120 zeroed
top_rfi_reset              4x4    an RFI_ENTRY read and a write in the first cycle      passes
                                  after a reset alone, and a read in the first cycle
                                  after a reset in mid-traffic with the F-engines
                                  restarting in that cycle: the default, within 256
                                  cycles. After the reset the counters read zero, the
                                  entries written before it are gone (no block of
                                  groups 0 to 7 flagged), and a new entry is written
                                  and read back under traffic
top_rfi_table_race         4x4    4 sources into 8 egress ports with rq, detect and     passes
                                  zero. Each table write at tile 0 is aimed at the
                                  release of its entry with a sweep of -32 to +31
                                  cycles, and flips the entry between forced and
                                  plain: every release before the write's setup phase
                                  uses the old value and every release from PREADY on
                                  the new one, by its header flag, with at least 20
                                  releases during a write and 10 within 16 cycles
                                  on either side
top_rfi_write_windows_2x2  2x2    2 sources into 4 egress ports with rq, detect and     passes
                                  zero, one table write per round at tile 3 aimed at
                                  the release of its entry and swept from 3 cycles
                                  before the setup phase to 9 after an unhindered
                                  PREADY: the ordering rule by the header flag as in
                                  top_rfi_table_race, and releases before the setup
                                  phase, in its cycle, in every cycle up to the
                                  shortest access, in the PREADY cycle and after it
top_rfi_regs,              4x4,   CTRL with rq and 4+4 refused whole and by a merged    passes
top_rfi_regs_2x2           2x2    byte write, the other combinations taken, ACTIVE
                                  after commits of each bit, RFI_INDEX width at every
                                  tile, write and read passes over the wrap,
                                  unwritten entries at the default, a full pass of
                                  the table at the last tile back to index 0, refused
                                  offsets 0xC8 to 0xFC, counter and SCHED_ACT writes
                                  and table writes without all strobes, none moving
                                  the index, then a frame that flags blocks from the
                                  full pass
top_rfi_counters_irq       4x4    no flag and no interrupt under the default table,     passes
                                  then entries written under traffic: irq with RFI
                                  alone in IRQ_STATUS, DETECTED, FORCED and SATURATED
                                  against the model and the flagged headers of every
                                  port, then the cause masked, the other causes and
                                  RFI cleared by W1C, and no new setting
top_rfi_counters_irq_2x2   2x2    the same at 2x2, with the second tone at source 1     passes
                                  (22 blocks flagged, 20 detected and 2 forced)
top_rfi_latency_s8         4x4    8 sources into 16 egress ports, a 4+4 run with        passes
                                  detect and zero and an 8+8 run with rq and detect
                                  on one skew: every header released into an empty
                                  sequencer valid exactly 11 cycles (5 + min(S, 6))
                                  after its release at 4+4 and 6 cycles at 8+8, no
                                  other header earlier, no release less than 5
                                  cycles after its completing tail, every block and
                                  counter against the model
top_rfi_latency_s16        4x4    the same at 16 sources, with the F-engines idle in    passes
                                  15% of cycles so that most releases find the
                                  sequencer empty
top_rfi_random             4x4    seed top_rfi_random_4x4: 16 sources into 16 egress    passes
                                  ports at 8+8 with the F-engines idle in 25% of
                                  cycles, six frames, each with its own rq, detect
                                  and zero (combinations in shuffled order)
                                  committed during the frame before, table entries
                                  with random force, threshold (zero, near the mean
                                  power, small, high, any) and gain (zero, small,
                                  unity, large, in between) written before the
                                  traffic and under it away from their releases, 48
                                  loud tones, X-engines always ready, random, in
                                  bursts or with one stall of 300 to 1,200 cycles:
                                  every block against the model (data, flag and rq
                                  bits, zeroing), every activation, DETECTED, FORCED
                                  and SATURATED of every tile, the RFI cause and irq
top_rfi_random_2x2         2x2    the same on seed top_rfi_random_2x2 with eight        passes
                                  frames, one for every combination of rq, detect
                                  and zero
=========================  =====  ====================================================  =========

In top_rfi_random and top_rfi_random_2x2 the skew and the readiness of the X-engines from
cycle to cycle come from the simulator's seed, and every other draw from the named seed.

We ran these four tests with top_rfi_latency and top_rfi_model in one ``make -j2 test`` with
TESTS naming the six, seed 1, and all six passed (CPU time 477 s for top_rfi_latency_s8, 375 s
for _s16, 624 s for top_rfi_random, 106 s for its 2x2 run, and 643 s for top_rfi_latency). The
figures below are those of that run, and an earlier run of each new test gave the same:

* top_rfi_latency_s8 and top_rfi_latency_s16 saw the header 11 cycles after the release for all
  2,048 blocks of the 4+4 run and 6 cycles for all 2,048 blocks of the 8+8 run with rq, and
  every block was released exactly 5 cycles after its completing tail. Every release found the
  sequencer empty, also at S = 16 with the F-engines idle in 15% of cycles, so the bound for
  releases into a busy port was not exercised there.
* top_rfi_random matched 6,144 blocks, 3,072 of them requantized, with 254 flagged (138
  detected, 116 forced), 139 flagged blocks zeroed and 5,636,662 clipped components, after 272
  table writes. top_rfi_random_2x2 matched 8,192 blocks, 4,096 requantized, 372 flagged (208
  detected, 164 forced), 179 zeroed and 1,876,047 clipped components. In both, DETECTED,
  FORCED, SATURATED, the RFI cause and irq agreed with the model at every tile.
* To show that the random test can fail, we ran top_rfi_random_2x2 on copies of the tree with
  two deliberate test bugs in the model. With exact halves rounded toward zero the scoreboard
  failed 6 blocks. With a forced block that is also detected counted as FORCED, DETECTED and
  FORCED disagreed with the model at all four tiles. The test failed both times.

Three bound checkers carry the RFI invariants in every bench that builds their unit: the top,
smoke and ejector benches, and the detector and requantizer benches for their own unit.

* ``euf_rfi_chk`` in ``euf_rfi`` keeps its own model of the cell sums and accumulators from the
  taps. ``a_block_power`` asserts at every release that the block's power is that of its kept
  cells, each added once. It also asserts that a clear and an addition never meet on one entry,
  that no cell is added to the block released in the same cycle, one table request at a time
  with its response within 3 cycles without a release and its data equal to a copy of the table
  and the index, every decision exactly ``EUF_DEC_DELAY`` cycles after its release with the
  flag, gain and events of the old or new entry value, and busy while a request, a decision or a
  flit is in the unit.
* ``euf_rfi_tap_chk``, in the same file and bound into ``euf_ejc``, asserts that every tail is
  judged exactly ``EUF_PD_DEPTH`` cycles after its write stage and that nothing else is, that a
  cell is kept only if it was kept at its write stage and its block was not released since the
  entry's allocation or in the judgement cycle, that a kept cell's fill bit is set in the next
  cycle, that CELL_RECV and LATE_CELL follow each judgement, that only live cells reach the taps,
  and busy while a tail is on its way.
* ``euf_requant_chk`` in ``euf_requant`` asserts the stream rules, that every beat taken leaves
  once and in order with its tlast, that a beat enters the output register no earlier than two
  cycles after it was taken and exactly then when the stream does not hold it, in every mode,
  that a requantized beat has no -8 nibble and zero padding, that a zeroed beat is zero, and
  that a clip count comes only with a new requantized beat.

The formal job ``keep_ejc`` (``dv/formal/keep_ejc.sby``) checks the ejector alone, with every
input free within the link contract, to a bound of 24 cycles from reset. It asserts that a cell
is never kept for a block released since its round-table entry was allocated, nor for the block
released in its judgement cycle, whichever stage of the tail pipeline the release found it in.
It has not yet been run on the current RTL.

Beamformer selection (release 1.2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests cover the selection registers, the selection in the committed configuration, the
cell kind at the injector and the new tile counters. The tests of the next section send copies
and beamformer blocks through the port.

The Status column gives the result on commit 4f50dbb, the RTL of commit b8085cc, with seed 1:
top_bf_regs_2x2 in the CI run of ``make test`` and top_bf_regs by ``make test TESTS=...`` on the
same commit.

======================  =====  =======================================================  ========
make test name          Mesh   What it checks                                           Status
======================  =====  =======================================================  ========
top_bf_regs_2x2,        2x2,   reset values and an access in the first cycle after      passes
top_bf_regs             4x4    each of two resets, writes of all ones, BF_OFFSET at
                               L - 1 for each stride, every refusal (BF_OFFSET of L
                               or 255, BF_LO above BF_HI, writes to the active
                               copies, writes while a commit is pending or armed),
                               byte writes checked after the merge, BF_DROP in
                               IRQ_ENABLE by lane, the end of the central space at
                               0x04C, FORKS to BF_MASKED zero at every tile and
                               0xD8 refused; each read of ACTIVE, BF_SEL_ACT and
                               BF_RANGE_ACT against tile 0's active configuration in
                               its setup cycle, across three activations, and the
                               selection at every tile after a commit
======================  =====  =======================================================  ========

The checkers add these assertions:

* ``euf_csr_chk`` asserts that BF_SEL and BF_RANGE always hold a legal selection, never change
  while a commit is pending, reach the configuration word one cycle after they change, that a
  write while pending and a write to an active copy complete with PSLVERR, and that the active
  copies read back the active configuration of the setup cycle.
* ``euf_mode_chk`` recomputes the selection of each round from ``rnd_cfg`` and ``rnd_group`` at
  ``rnd_start`` and asserts that ``bf_sel`` and ``bf_j`` hold for the round.
* ``euf_inj_chk`` asserts that a head carries kind 0 or 1, that every VN0 lookahead carries the
  kind of its cell's head, and that VN1 and idle lookaheads carry none.
* ``euf_tgt_chk`` asserts the new refusal range, BF_DROP one cycle after a drop at BF_TILE only,
  FORKS moving by the count of forks of each cycle (``fork_inc``, the router's fork bits added
  up) and the port counters at zero elsewhere.
* ``euf_pwr_bf_chk`` asserts the enable rule of the beamformer units that ``pwr_bf`` checks.

Beamformer port (release 1.2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive the beamformer port of ``euf_top`` and its observation points (interface
specification, section Beamformer port). They were written from the specification while the
port was being built.

The bench adds these parts.

* The reference model predicts one beamformer block for every round whose group holds a channel
  selected by the configuration of that round (BF_EN, BF_LO to BF_HI within the band, and c mod L
  = BF_OFFSET). The block has the layout of an X-engine block without rq, the round's format,
  scode and ecode, flag and rq clear, bit 102 set and the round's mask. The model also gives,
  for every cell of a selected channel, the router where its XY path and the path to BF_TILE
  part, so FORKS of every tile and the flit-hops of the copy branches are predicted.
* ``euf_bf_bfm`` takes the port with a ready that never stalls, is random, or stalls once for a
  given number of cycles. It checks the AXI4-Stream rules out of the egress cycles of a reset,
  as the X-engine BFMs do, and that ``m_axis_bf_tvalid`` is low in cycles L+3 to H+2 of a reset
  (interface specification, section Reset). ``euf_top_chk`` asserts the same reset cycles and
  that the port holds its beat while stalled.
* The scoreboard checks the port's blocks in order against the model. A predicted block that
  does not arrive passes only if ``bf_drop`` marked its round at ``rnd_start``, and a block of a
  round marked dropped fails. Where a copy can miss its block's release (a stall, a dead source,
  a short drain bound) a block may carry any subset of its round's mask, its data checked under
  the mask it carries. Elsewhere the mask must be the round's whole mask. The slot decision
  against a free in the ``rnd_start`` cycle is taken either way, as the specification allows,
  and only the accounting below must hold.
* ``euf_bf_mon`` counts ``bf_slot`` and ``bf_drop`` (only in ``rnd_start`` cycles, never both),
  the ``obs_fork`` bits of every tile (one per router input, several can be set in one cycle),
  the copy tails at ``gen_bf.u_bf_ejc.obs_tail`` with their latency from
  the head at ``u_inj.obs_head``, and the flit-hops of the beamformer output (bit 5 of
  ``obs_hop`` and ``obs_bypass`` at BF_TILE).

At the end of every test with the port on, once it has drained, ``check_bf`` asks for:

* slots plus drops equal to the model's selected rounds, blocks seen equal to the slots and to
  BF_BLOCKS, blocks missing equal to the drops and to BF_DROPPED;
* BF_MASKED equal to the clear mask bits below S of the blocks seen;
* BF_DROP in IRQ_STATUS set exactly when a block was dropped;
* FORKS of every tile equal to its ``obs_fork`` bits and, where every cell was sent, to the
  model's fork routers, and one copy tail at the beamformer ejector per fork;
* BF_BLOCKS, BF_DROPPED and BF_MASKED zero at every tile other than BF_TILE.

Every test, the older ones included, also fails on a block at the beamformer port that the model
does not predict, so with BF_EN clear the port must stay silent.

The target 1 tests with the port on also measure the round time at ``rnd_start`` of tile 0. The
F-engines deliver a frame of 1 + 8N beats at 16 beats in every 17 cycles, one group in 136.02
cycles at N = 1,024, and a fabric that keeps up starts its rounds at that pace. The densest comb
selects a channel in every second group, so the rounds are taken in whole pairs: over 2n
rounds the span from the first round start to the last may not exceed 2n delivery intervals by
more than one slot, since a round starts on a slot boundary. The tests print the intervals
between round starts by length, and the X-engine and beamformer rates of the same window are
checked against one block per group delivered and one block of 1 + 8S beats per two groups.

The Status column gives the result of each test on commit 4f50dbb, the RTL of commit b8085cc,
with seed 1: the tests of ``make test`` in its CI run, and those of ``make regress`` by ``make test
TESTS=...`` on the same commit.

=====================  =====  ==========================================================  ========
make test name         Mesh   What it checks                                              Status
=====================  =====  ==========================================================  ========
top_bf_e2e_2x2         2x2    L = 32 over the whole band, beamformer never stalls, every  passes
                              block against the model with the round's full mask, the
                              port counters and FORKS of every tile
top_bf_e2e_e8_2x2      2x2    the same at P/2 sources and P/2 egress ports, so copies of  passes
                              offsets 8 and above reach the port (B-3)
top_bf_nofork_2x2      2x2    one source, so every head meets free outputs, with the      passes
                              selected offset on each egress tile in turn; every block
                              with a full mask and every fork where XY routing puts it
                              (B-2)
top_bf_stall_2x2       2x2    S = 4, beamformer stalls of 8,000 and 36,000 cycles (the    passes
                              second past the 256 rounds of the round tag); rounds keep
                              pace, ingress ready never low, every X-engine block
                              matches, every beamformer block matches or is one count
                              in BF_DROPPED, and some blocks are dropped (B-1, B-3)
top_bf_stall           4x4    the same at S = 16 and at S = 8, each with a stall of       passes
                              6,000 cycles (B-1, B-3)
top_bf_target1,        4x4    target 1 on all 17 ports over 50,000 cycles after warm-up,  passes
top_bf_target1_44             8+8 with rq and 4+4, detect set, densest comb at offset 5,
                              beamformer never stalls, no block dropped, and the round
                              time (below) (B-3)
top_bf_target1_o6,     4x4    the same at offset 6 in 8+8 with rq and at offset 22 in     passes
top_bf_target1_44_o22         4+4, whose selected channel goes to egress tile 6
                              (make regress)
top_bf_sweep_2x2,      2x2    every offset 0 to 31 of the densest comb in turn, one       passes
top_bf_sweep_44_2x2           frame each, committed under traffic for its frame's first
                              group; for each a window of 7,072 cycles from 800 cycles
                              after its activation, with the X-engine rate of every
                              port, the beamformer rate and the round time against
                              target 1, and the cell and copy latency against target 2
                              over every tail ejected from its activation to the next
                              (for offset 31 to the end of the drain); ingress ready
                              per offset, a verdict per target and offset, the latency
                              of every cell and copy of the run measured once, nothing
                              lost or dropped
top_bf_sweep,          4x4    the same at 4x4 on the reference schedule, 8+8 with rq and  passes
top_bf_sweep_44               4+4, detect set (make regress); targets 1 and 2 met at
                              every offset
top_bf_target2         4x4    target 2 at offset 5 in 8+8 with rq and detect: every       passes
                              cell and every copy of the run within 64 cycles from head
                              injection to last-flit ejection and none left in flight,
                              over 50,000 cycles after warm-up with the F-engines still
                              sending, and every notification window of the run agreed
top_bf_target2_o2      4x4    the same at offset 2                                        passes
top_bf_target2_o0,     4x4    the same at offsets 0, 6 and 10 (make regress)              pass
top_bf_target2_o6,
top_bf_target2_o10
top_bf_target2_44_o16  4x4    the same in 4+4 with detect at offsets 16, 18, 22 and 26    pass
top_bf_target2_44_o18         (make regress)
top_bf_target2_44_o22
top_bf_target2_44_o26
top_bf_target3         4x4    target 3 with the beamformer output counted in HOPS and     passes
                              BYPASS, the hop totals of XY routing and the copy
                              branches, then the idle tiles' enables in 8-source mode
                              with the beamformer on (B-5)
top_bf_commits_2x2     2x2    commits under traffic of the format, the source count and   passes
                              the egress count at L = 32, a comb move that puts two
                              selected rounds back to back across a frame, a new
                              spacing, then BF_EN cleared and set with group 0
                              selected, so the first round under the commit carries a
                              selected channel; no block lost or dropped (B-4, B-5)
top_bf_reset_2x2       2x2    a reset inside a beamformer block, tvalid low in cycles     passes
                              L+3 to H+2, BF_SEL read in the first cycle
                              after reset, no beat before BF_EN is committed again; then
                              a dead source with a drain bound of 0, every block and
                              mask accounted
=====================  =====  ==========================================================  ========

The 4x4 runs measured these figures with the densest comb (L = 32 over the whole band). The
runs were made on commit 4f50dbb, the RTL of commit b8085cc, with target 2 taken over every
cycle of the run and seed 1, in the runs named above the table of tests.

=====================  ============================================================================
make test name         Result
=====================  ============================================================================
top_bf_target1         8+8 with rq and detect, 50,000 cycles, ingress ready never low, no block
                       lost, no beamformer block dropped
top_bf_target1_44      the same in 4+4 with detect, 256 beamformer blocks matched
top_bf_target1_o6      offset 6: selected rounds of 144 cycles and the others 128, 136.02
                       cycles per round over 183 pairs against a group delivered every 136.02,
                       X-engine ports 25.96 Gb/s worst against 26.00, beamformer 25.77 against
                       25.80, ingress ready never low, no block lost or dropped
top_bf_target1_44_o22  the same at offset 22 in 4+4, selected rounds 144 cycles, X-engine ports
                       51.59 Gb/s worst against 51.60, beamformer 25.82 against 25.80
top_bf_sweep           8+8 with rq: 136.00 cycles per round at every offset, selected rounds of
                       144 and the others 128 at offsets 3 and 19 and all rounds 136 at the
                       others; X-engine ports 26.00 Gb/s and beamformer 25.80 at every offset;
                       ingress ready never low; 1,024 beamformer blocks matched, none dropped;
                       target 2 over every cycle met at every offset, cells 52 cycles worst
                       and copies 48, both at offset 19; 524,288 cells and 16,384 copies
                       measured, none left in flight. A period is cut at the activation by
                       tail ejection, so its first cells may have been injected under the
                       previous offset
top_bf_sweep_44        4+4: the same round times and the same target 2 figures, X-engine ports
                       51.54 Gb/s worst (offset 19) against 51.60, beamformer 25.80 at every
                       offset
top_bf_target2         8+8 with rq and detect, offset 5: in the 50,000 cycles after warm-up cells
                       at most 15 cycles (mean 7.9) over 94,109 cells and copies at most 11
                       (mean 9.0) over 2,944 copies, the same worst figures in the warm-up and
                       the drain; 131,072 cells and 4,096 copies measured, none left in flight;
                       10,557 notification windows agreed, 6,250 of them in the window
top_bf_target2_o2      offset 2: cells at most 26 cycles (mean 8.3), copies at most 26 (mean
                       16.4), in the window and over the run
top_bf_target2_o0      offset 0: cells 44 cycles (mean 8.9), copies 32 (mean 17.5)
top_bf_target2_o6      offset 6: cells 35 cycles (mean 8.4), copies 22 (mean 16.0)
top_bf_target2_o10     offset 10: cells 28 cycles (mean 8.5), copies 26 (mean 15.7)
top_bf_target2_44_o16  4+4 with detect, offset 16: cells 44 cycles, copies 32, as at offset 0
top_bf_target2_44_o18  offset 18: cells 26 cycles, copies 26, as at offset 2
top_bf_target2_44_o22  offset 22: cells 35 cycles, copies 22, as at offset 6
top_bf_target2_44_o26  offset 26: cells 28 cycles, copies 26, as at offset 10
top_bf_target3         96.4% of 1,683,665 VN0 flit-hops on the bypass, the staging, ejector and
                       sequencer enables of tiles 8 to 15 high in 0.00% of 50,000 cycles
top_bf_stall           stalls of 6,000 cycles at S = 16 and S = 8, 109 and 112 blocks matched,
                       19 and 16 dropped at their round start and counted, none lost otherwise
=====================  ============================================================================

The ideal stand-in (``dv/tb/top/ideal.f``) has the port, the two selection registers and
their active copies. It builds its beamformer blocks from its own copy of the ingress beats, so
its runs check the model and the scoreboard against an independent reading of the
specification. top_bf_e2e_2x2, top_bf_e2e_e8_2x2, top_bf_nofork_2x2, top_bf_stall_2x2,
top_bf_reset_2x2 and the 4x4 top_bf_stall and top_bf_target1_44 passed on it (seed 1, run by
hand as in section Running, with ``-f dv/tb/top/ideal.f``). The target 2 task passed on it with
the arguments of top_bf_target2_44_o16 less ``+SCHED=ref`` (4+4, offset 16), because the
stand-in keeps no schedule table. The stand-in has no observation points, so these runs check
only the blocks, their order and masks, and the selected-round count, and say nothing of the
design. It takes a commit after a fixed delay rather than at START_TS, and top_bf_commits_2x2
fails on it. It has no requantizer, so top_bf_target1 and top_bf_target2 run on it only in 4+4,
and top_bf_target3 needs the power observation points.

The bench with a copy of the top whose beamformer port is tied off (tvalid low) built in the
simulator and in Verilator (lint only). On it top_bf_e2e_2x2 failed as it must (no block, no
slot), while top_e2e_2x2 and top_dead passed unchanged.

These points of the specification left a choice, and the bench takes the reading stated.

* A stall that ends with the sequencer queue full: the specification bounds the release after
  the stall but says nothing of blocks whose copies arrive during the stall. The bench accepts
  any subset mask in the stall tests.
* ``bf_slot`` and ``bf_drop`` are read at ``rnd_start`` together with ``rnd_ts`` and
  ``rnd_group`` of tile 0, which every tile holds in the same cycle.
* The forks at the pairs of router ports are not observable at the specified points, so the
  cover bins count forks per tile only.

Functional coverage
-------------------

Two cover modules count the bins of the cover points below in every run of the top-level and
router benches. ``euf_rtr_cov`` is bound to every router beside the router checker and reads the
same signals. ``euf_cov_top`` sits in ``tb_top`` and reads the ports, the observation points and
the unit signals listed at the end of this section. Each cover point is a covergroup with plain
coverpoints and crosses, so Verilator's ``--coverage-user`` counts the same bins, and every bin
also has a counter of its own. At the end of a run each module prints one line per bin
(``cover GROUP BIN hits N``), the router bins summed over every router of the bench.

``make fcov`` merges these lines over the logs that ``make test`` leaves in ``build/test`` and
writes the table to ``build/fcov/bins.rst``. Hits count only from tests that passed. It fails
when a test of the suite has no log, when a line that begins with ``cover`` is not in that form,
or when no log holds a cover line.

The bins are these.

* ``rtr_bypass``: every flit that arrives at a router input, per input port (N, E, S, W, L),
  takes the bypass or is refused. A refused flit counts under the first reason that held in the
  cycle of its lookahead: its VC held a flit (``vc_busy``), a flit was written into its VC
  (``vc_written``), an earlier flit of its cell went into the buffer (``cell_buffered``), or
  else the output was not free (a buffered flit requested it, no VC or credit was free, or the
  arbitration was lost).
* ``rtr_credit``: an output VC's credit counter reaches zero, per VC.
* ``rtr_vn1``: a VN1 flit leaves a router in a cycle in which a VN0 flit leaves it too, and a
  VN1 flit leaves on an output whose two VN0 VCs have no credit.
* ``top_mode``: one sample per round at tile 0, in the configuration that the round carries.
  Format, source count and egress count are crossed (P, P2 and P4 stand for P, P/2 and P/4),
  and the channel count is sorted into 1,024, 8,192 and the values between.
* ``top_commit``: an activation with no cell in flight and with cells in flight (heads
  injected minus tails ejected at the observation points), a change of each field of the
  active configuration, and a change of any tile's active schedule table, also with cells in
  flight.
* ``top_error``: one bin per row of the error table of the interface specification (section
  Error cases), counted from the unit's event. A header error is split into a content error
  (sync word, port, or a format and channel count that match neither the active nor the
  pending configuration) and one ahead of the pointer. A stale slot is split into one freed by
  an arrival and one freed by the scrub, a refused commit into a pending table that is not a
  permutation and other reasons, and a bad APB address into read and write. The other refusals
  of section Registers (a read-only register, an illegal CTRL, a tile write without every
  strobe) have bins of their own.
* ``top_release``: every egress block by the sources that its header mask lacks (none, one,
  some, all), and every late cell.
* ``top_xeng``: every stall run at an egress port (tvalid high and tready low) by its length,
  under 16 cycles (random), 16 to 999 (burst) and 1,000 or more (long), an activation while an
  egress port has been stalled for 64 cycles or more, and the blocks of a run with no stall at
  all (none).
* ``top_vn1``: a tile-window read that completes while every ingress port delivers a beat
  during the access, and one during which an egress port is stalled in every cycle.
* ``top_rfi``: the flag decision of every released block, in the cycle after its release, as
  detected by power alone, forced alone, or both. Every flagged block that the sequencer
  zeroes, at its last beat into the requantizer, with and without rq. Every requantized block
  at its egress port, by the egress count code of its header (P and P2) and by whether any of
  its beats clipped, from the clip counts of its beats. An RFI_ENTRY write held at the table by
  a release in the cycle it would be served, and the same with the release on the written
  entry. A release of the entry that an RFI_ENTRY write acts on in the write's setup cycle,
  between setup and PREADY, and in the PREADY cycle, the three windows of the table ordering
  rule. The RFI bit of IRQ_STATUS setting, and ``irq`` rising with the RFI cause set and
  enabled. A CTRL write with rq at 4+4, which must be refused.
* ``top_bf``: the beamformer port, from ``euf_cov_bf``. A slot and a drop at ``rnd_start``,
  decisions at two consecutive round starts, a drop while the port is stalled, a slot after a
  drop, a stall of 1,000 cycles or more, one past the 256 rounds of the round tag, the X-engine
  ports ready through a whole long stall, a flit-hop of the beamformer output on the bypass and
  through the buffer, blocks by format, by source and egress count code and with a full or a
  partial mask, and the forks at each tile.

The table below is the output of ``make fcov`` with ``TIER=regress`` over the logs of every test
of the suite on commit 4f50dbb, the RTL of commit b8085cc: the 245 of ``make test`` from the CI
run and the 51 regress-only tests run by ``make test TESTS=...`` on the same commit, merged into
one folder named by ``FCOV_LOGS``. Hits count only from passing tests, so the six known
failures add none. Of 164 bins, 163 were hit and 1 missed. Over the 245 logs of ``make test``
alone, 157 were hit. The six fork bins of tiles 4, 7, 8, 11, 12 and 15 are hit only by the 4x4
sweeps of ``make regress``. The last column names up to three of the passing tests that hit
the bin.

===========  ====================================  ========  ======  ====================================================================================
Group        Bin                                   Hits      Status  Tests that hit it
===========  ====================================  ========  ======  ====================================================================================
rtr_bypass   in_N_taken                            23499772  hit     rtr_all_a, rtr_all_b, rtr_all_c and 196 more
rtr_bypass   in_N_refused_vc_busy                  251226    hit     rtr_all_a, rtr_all_b, rtr_all_c and 99 more
rtr_bypass   in_N_refused_vc_written               177026    hit     rtr_all_a, rtr_all_b, rtr_all_c and 98 more
rtr_bypass   in_N_refused_cell_buffered            16316     hit     rtr_all_a, rtr_all_b, rtr_all_c and 40 more
rtr_bypass   in_N_refused_output_not_free          273959    hit     rtr_all_a, rtr_all_b, rtr_all_c and 105 more
rtr_bypass   in_E_taken                            23151329  hit     rtr_all_a, rtr_all_b, rtr_all_c and 201 more
rtr_bypass   in_E_refused_vc_busy                  599942    hit     rtr_all_a, rtr_all_b, rtr_all_c and 115 more
rtr_bypass   in_E_refused_vc_written               279050    hit     rtr_all_a, rtr_all_b, rtr_all_c and 115 more
rtr_bypass   in_E_refused_cell_buffered            17692     hit     rtr_all_a, rtr_all_b, rtr_all_c and 41 more
rtr_bypass   in_E_refused_output_not_free          304451    hit     rtr_all_a, rtr_all_b, rtr_all_c and 128 more
rtr_bypass   in_S_taken                            21746664  hit     rtr_all_a, rtr_all_b, rtr_all_c and 199 more
rtr_bypass   in_S_refused_vc_busy                  512976    hit     rtr_all_a, rtr_all_b, rtr_all_c and 118 more
rtr_bypass   in_S_refused_vc_written               277937    hit     rtr_all_a, rtr_all_b, rtr_all_c and 122 more
rtr_bypass   in_S_refused_cell_buffered            14666     hit     rtr_all_a, rtr_all_b, rtr_all_c and 38 more
rtr_bypass   in_S_refused_output_not_free          324657    hit     rtr_all_a, rtr_all_b, rtr_all_c and 128 more
rtr_bypass   in_W_taken                            23142610  hit     rtr_all_a, rtr_all_b, rtr_all_c and 203 more
rtr_bypass   in_W_refused_vc_busy                  535842    hit     rtr_all_a, rtr_all_b, rtr_all_c and 131 more
rtr_bypass   in_W_refused_vc_written               277371    hit     rtr_all_a, rtr_all_b, rtr_all_c and 131 more
rtr_bypass   in_W_refused_cell_buffered            34401     hit     rtr_all_a, rtr_all_b, rtr_all_c and 97 more
rtr_bypass   in_W_refused_output_not_free          468873    hit     rtr_all_a, rtr_all_b, rtr_all_c and 136 more
rtr_bypass   in_L_taken                            40307018  hit     rtr_all_a, rtr_all_b, rtr_all_c and 205 more
rtr_bypass   in_L_refused_vc_busy                  1109952   hit     rtr_all_a, rtr_all_b, rtr_all_c and 133 more
rtr_bypass   in_L_refused_vc_written               626988    hit     rtr_all_a, rtr_all_b, rtr_all_c and 131 more
rtr_bypass   in_L_refused_cell_buffered            3099      hit     rtr_all_a, rtr_all_b, rtr_all_c and 16 more
rtr_bypass   in_L_refused_output_not_free          635468    hit     rtr_all_a, rtr_all_b, rtr_all_c and 138 more
rtr_credit   zero_vn0_vc0                          76        hit     rtr_all_a, rtr_all_b, rtr_all_c and 7 more
rtr_credit   zero_vn0_vc1                          97        hit     rtr_all_a, rtr_all_b, rtr_all_c and 5 more
rtr_credit   zero_vn1_vc0                          3649      hit     rtr_all_a, rtr_all_b, rtr_all_c and 17 more
rtr_credit   zero_vn1_vc1                          1865      hit     rtr_all_a, rtr_all_b, rtr_all_c and 12 more
rtr_vn1      beside_vn0_traffic                    53544     hit     rtr_all_a, rtr_all_b, rtr_all_c and 45 more
rtr_vn1      vn0_output_blocked                    0         missed
rtr_fork     own_N_bf_E                            2849      hit     top_bf_sweep, top_bf_sweep_44, top_bf_sweep_2x2 and 4 more
rtr_fork     own_N_bf_S                            50        hit     rtr_fork_random_south
rtr_fork     own_N_bf_W                            10564     hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 8 more
rtr_fork     own_N_bf_BF                           1807      hit     top_bf_sweep, top_bf_sweep_44, rtr_fork_pairs and 9 more
rtr_fork     own_E_bf_N                            12613     hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 16 more
rtr_fork     own_E_bf_S                            6399      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 8 more
rtr_fork     own_E_bf_W                            2110      hit     top_bf_sweep, top_bf_sweep_44, rtr_fork_random_far
rtr_fork     own_E_bf_BF                           6758      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 17 more
rtr_fork     own_S_bf_N                            684       hit     top_bf_sweep, top_bf_sweep_44, rtr_fork_pairs_link and 8 more
rtr_fork     own_S_bf_E                            1386      hit     top_bf_nofork_2x2, top_bf_sweep, top_bf_sweep_44 and 3 more
rtr_fork     own_S_bf_W                            6436      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 6 more
rtr_fork     own_S_bf_BF                           3517      hit     top_bf_nofork_2x2, top_bf_sweep, top_bf_sweep_44 and 12 more
rtr_fork     own_W_bf_N                            7378      hit     top_bf_sweep, top_bf_sweep_44, top_bf_sweep_2x2 and 12 more
rtr_fork     own_W_bf_E                            79        hit     rtr_fork_random_east
rtr_fork     own_W_bf_S                            3198      hit     top_bf_sweep, top_bf_sweep_44, top_bf_target2_o0 and 2 more
rtr_fork     own_W_bf_BF                           4476      hit     top_bf_sweep, top_bf_sweep_44, top_bf_sweep_2x2 and 14 more
rtr_fork     own_L_bf_N                            2758      hit     top_bf_sweep, top_bf_sweep_44, top_bf_sweep_2x2 and 10 more
rtr_fork     own_L_bf_E                            2134      hit     top_bf_nofork_2x2, top_bf_sweep, top_bf_sweep_44 and 6 more
rtr_fork     own_L_bf_S                            574       hit     top_bf_sweep, top_bf_sweep_44, rtr_fork_random_south
rtr_fork     own_L_bf_W                            5673      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 8 more
rtr_fork     own_L_bf_BF                           29898     hit     top_reset, top_reset_4x4, top_bf_e2e_2x2 and 24 more
rtr_fork     read_for_both                         346416    hit     top_reset, top_reset_4x4, top_bf_e2e_2x2 and 45 more
rtr_fork     read_for_one_branch                   420594    hit     top_random_state_a, top_bf_target1_o6, top_bf_target1_44_o22 and 27 more
rtr_fork     branch_whole_cell_ahead               39539     hit     top_random_state_b, top_bf_target1_o6, top_bf_target1_44_o22 and 26 more
top_mode     fmt88_srcP_egrP                       30888     hit     top_e2e, top_e2e_2x2, top_numpy and 123 more
top_mode     fmt88_srcP_egrP2                      288       hit     top_commit_skew, top_recycle, top_mode_steps_small
top_mode     fmt88_srcP2_egrP                      2587      hit     top_commit_dead, top_commit_add, top_commit_halve_2x2 and 20 more
top_mode     fmt88_srcP2_egrP2                     4608      hit     top_mode_88_8_8_8k_2x2, top_mode_walk_a_2x2, top_mode_walk_b_2x2 and 16 more
top_mode     fmt88_srcP4_egrP                      2336      hit     top_mode_88_4_16_4k_2x2, top_mode_walk_a_2x2, top_bf_nofork_2x2 and 9 more
top_mode     fmt88_srcP4_egrP2                     1024      hit     top_mode_walk_a_2x2, top_mode_steps_small, top_mode_walk_a and 2 more
top_mode     fmt44_srcP_egrP                       10816     hit     top_target1_44, top_target1_44_ref, top_bf_target1_44 and 20 more
top_mode     fmt44_srcP_egrP2                      384       hit     top_mode_44_16_8_4k_2x2, top_mode_steps_small, top_mode_44_16_8_4k
top_mode     fmt44_srcP2_egrP                      1024      hit     top_mode_44_8_16_1k_2x2, top_mode_walk_a_2x2, top_mode_walk_b_2x2 and 8 more
top_mode     fmt44_srcP2_egrP2                     992       hit     top_mode_walk_b_2x2, top_mode_stall_2x2, top_rfi_commit_modes_2x2 and 6 more
top_mode     fmt44_srcP4_egrP                      1024      hit     top_mode_walk_b_2x2, top_mode_steps_small, top_mode_walk_b and 2 more
top_mode     fmt44_srcP4_egrP2                     1600      hit     top_mode_44_4_8_8k_2x2, top_mode_walk_a_2x2, top_mode_walk_b_2x2 and 6 more
top_mode     chan_1024                             51043     hit     top_e2e, top_e2e_2x2, top_numpy and 163 more
top_mode     chan_between                          2944      hit     top_mode_44_16_8_4k_2x2, top_mode_88_4_16_4k_2x2, top_mode_walk_a_2x2 and 10 more
top_mode     chan_8192                             3584      hit     top_mode_88_8_8_8k_2x2, top_mode_44_4_8_8k_2x2, top_mode_steps_small and 3 more
top_commit   landing_no_cells_in_flight            263       hit     top_e2e, top_e2e_2x2, top_numpy and 173 more
top_commit   landing_cells_in_flight               223       hit     top_commit_dead, top_commit_skew, top_commit_add and 30 more
top_commit   format_changed                        75        hit     top_target1_44, top_target1_44_ref, top_mode_44_16_8_4k_2x2 and 40 more
top_commit   sources_changed                       88        hit     top_commit_dead, top_commit_add, top_commit_halve_2x2 and 47 more
top_commit   egress_changed                        65        hit     top_commit_skew, top_recycle, top_mode_44_16_8_4k_2x2 and 29 more
top_commit   channels_changed                      41        hit     top_mode_44_16_8_4k_2x2, top_mode_88_8_8_8k_2x2, top_mode_88_4_16_4k_2x2 and 15 more
top_commit   schedule_reload                       44        hit     top_target1, top_target1_44, top_target2 and 16 more
top_commit   schedule_reload_cells_in_flight       29        hit     top_mode_walk_a_2x2, top_mode_walk_b_2x2, top_commit_stall_small and 8 more
top_error    hdr_err_sync_port_format_channels     4         hit     top_errors
top_error    hdr_err_ahead_of_pointer              30        hit     top_bad_ts, top_hdr_flip_2x2, top_hdr_flip and 5 more
top_error    gap                                   4         hit     top_hdr_gap_2x2, top_hdr_flip_2x2, top_hdr_gap and 1 more
top_error    dup_or_backward                       8         hit     top_errors, top_hdr_backward_2x2, top_hdr_dup_2x2 and 2 more
top_error    len_err_short                         240       hit     top_hdr_short_2x2, top_hdr_short, top_gap_jump and 12 more
top_error    len_err_long                          2         hit     top_hdr_long_2x2, top_hdr_long
top_error    late_group                            578       hit     top_halt_resume, top_late_groups_2x2, top_late_groups and 3 more
top_error    overflow_group                        5152      hit     top_recycle, top_halt_resume, top_mode_44_16_8_4k_2x2 and 10 more
top_error    stale_slot_arrival                    9         hit     top_stale_arrival, top_nack_layout_position_2x2, top_nack_layout_position_44_2x2
top_error    stale_slot_scrub                      561       hit     top_halt_resume, top_skew_past_2x2, top_skew_past and 6 more
top_error    overflow_unsafe_position              4         hit     top_recycle
top_error    link_down                             426       hit     top_dead, top_commit_dead, top_silent and 19 more
top_error    late_cell                             1216      hit     top_bf_reset_2x2, top_drain_short, top_drain_short_s1 and 1 more
top_error    commit_nack_bad_table                 2         hit     top_apb_refusals, top_sched_reload
top_error    commit_nack_other                     13        hit     top_apb_refusals, top_nack_after_down, top_nack_after_down_2x2 and 4 more
top_error    apb_shadow_write_pending              14        hit     top_bf_regs, top_bf_regs_2x2, top_apb_refusals and 1 more
top_error    apb_commit_pending                    2         hit     top_apb_refusals
top_error    apb_bad_address_read                  72        hit     top_bf_regs, top_bf_regs_2x2, top_apb_refusals and 2 more
top_error    apb_bad_address_write                 48        hit     top_bf_regs, top_bf_regs_2x2, top_apb_refusals and 2 more
top_error    apb_read_only_write                   176       hit     top_reset, top_reset_4x4, top_bf_regs and 4 more
top_error    apb_illegal_ctrl                      32        hit     top_bf_regs, top_bf_regs_2x2, top_apb_refusals and 2 more
top_error    apb_tile_write_strobe                 9         hit     top_apb_refusals, top_rfi_regs, top_rfi_regs_2x2
top_release  complete                              888139    hit     top_e2e, top_e2e_2x2, top_numpy and 171 more
top_release  drain_bound_one_missing               29489     hit     top_dead, top_commit_dead, top_bad_ts and 20 more
top_release  drain_bound_some_missing              3120      hit     top_recycle, top_hdr_short_2x2, top_skew_past_2x2 and 9 more
top_release  drain_bound_all_missing               256       hit     top_drain_short_s1, top_rfi_nosource
top_release  late_cell                             1216      hit     top_bf_reset_2x2, top_drain_short, top_drain_short_s1 and 1 more
top_xeng     none                                  843223    hit     top_e2e, top_e2e_2x2, top_numpy and 150 more
top_xeng     random_stall                          182825    hit     top_backpressure, top_egress_toggle_2x2, top_egress_toggle_44_2x2 and 4 more
top_xeng     burst_stall                           5         hit     top_apb_refusals, top_rfi_random
top_xeng     long_stall                            88        hit     top_backpressure, top_xeng_pause, top_mode_stall_2x2 and 10 more
top_xeng     stall_through_commit                  3         hit     top_mode_stall_2x2, top_commit_stall_small, top_mode_stall
top_vn1      tile_read_full_ingress_load           4935      hit     top_reset, top_reset_4x4, top_halt_resume and 19 more
top_vn1      tile_read_egress_stalled              1151      hit     top_xeng_stall_reads, top_xeng_stall_long
top_rfi      flag_detected_only                    4670      hit     top_rfi_counters_irq_2x2, top_rfi_commit_modes_2x2, top_rfi_detect and 24 more
top_rfi      flag_forced_only                      3098      hit     top_rfi_counters_irq_2x2, top_rfi_commit_modes_2x2, top_rfi_force and 24 more
top_rfi      flag_detected_and_forced              1242      hit     top_rfi_counters_irq_2x2, top_rfi_commit_modes_2x2, top_rfi_force and 17 more
top_rfi      flagged_zeroed                        1334      hit     top_rfi_commit_modes_2x2, top_rfi_zero, top_rfi_numpy_c and 6 more
top_rfi      flagged_zeroed_rq                     2176      hit     top_rfi_commit_modes_2x2, top_rfi_zero_rq, top_rfi_numpy and 7 more
top_rfi      rq_block_clipped                      182883    hit     top_rfi_counters_irq_2x2, top_rfi_commit_modes_2x2, top_bf_target1 and 27 more
top_rfi      rq_block_unclipped                    2822      hit     top_reset, top_reset_4x4, top_rfi_counters_irq_2x2 and 18 more
top_rfi      rq_block_egrP                         168304    hit     top_rfi_counters_irq_2x2, top_rfi_commit_modes_2x2, top_bf_target1 and 24 more
top_rfi      rq_block_egrP2                        17408     hit     top_rfi_commit_modes_2x2, top_rfi_gain_half, top_rfi_target3_idle and 2 more
top_rfi      release_in_write_setup_cycle          19        hit     top_rfi_table_race, top_rfi_write_windows_2x2
top_rfi      release_during_write                  198       hit     top_rfi_counters_irq_2x2, top_rfi_table_race, top_rfi_write_windows_2x2
top_rfi      release_in_write_pready_cycle         36        hit     top_rfi_write_windows_2x2
top_rfi      table_write_meets_release             13        hit     top_rfi_counters_irq_2x2, top_rfi_table_race, top_rfi_write_windows_2x2 and 3 more
top_rfi      table_write_meets_release_same_entry  6         hit     top_rfi_write_windows_2x2
top_rfi      irq_status_rfi_set                    38        hit     top_rfi_counters_irq_2x2, top_rfi_commit_modes_2x2, top_rfi_detect and 30 more
top_rfi      irq_raised_with_rfi                   20        hit     top_rfi_counters_irq_2x2, top_rfi_detect, top_rfi_detect_2x2 and 15 more
top_rfi      ctrl_rq_44_refused                    8         hit     top_rfi_regs, top_rfi_regs_2x2
top_bf       slot                                  9067      hit     top_reset, top_reset_4x4, top_bf_e2e_2x2 and 24 more
top_bf       drop                                  173       hit     top_bf_stall_2x2, top_bf_stall
top_bf       decisions_back_to_back                1         hit     top_bf_commits_2x2
top_bf       drop_in_stall                         171       hit     top_bf_stall_2x2, top_bf_stall
top_bf       slot_after_drop                       4         hit     top_bf_stall_2x2, top_bf_stall
top_bf       stall_long                            4         hit     top_bf_stall_2x2, top_bf_stall
top_bf       stall_past_tag_wrap                   1         hit     top_bf_stall_2x2
top_bf       xeng_ready_in_long_stall              4         hit     top_bf_stall_2x2, top_bf_stall
top_bf       output_bypassed                       206474    hit     top_bf_nofork_2x2, top_bf_target1_o6, top_bf_target1_44_o22 and 13 more
top_bf       output_buffered                       331111    hit     top_reset, top_reset_4x4, top_bf_e2e_2x2 and 24 more
top_bf       block_fmt88                           5335      hit     top_reset, top_reset_4x4, top_bf_e2e_2x2 and 16 more
top_bf       block_fmt44                           3732      hit     top_bf_target1_44, top_bf_target1_44_o22, top_bf_sweep_44 and 6 more
top_bf       block_scode0                          8359      hit     top_reset, top_reset_4x4, top_bf_e2e_2x2 and 22 more
top_bf       block_scode1                          580       hit     top_bf_e2e_e8_2x2, top_bf_stall, top_bf_target3 and 1 more
top_bf       block_scode2                          128       hit     top_bf_nofork_2x2
top_bf       block_ecode0                          8631      hit     top_reset, top_reset_4x4, top_bf_e2e_2x2 and 23 more
top_bf       block_ecode1                          436       hit     top_bf_e2e_e8_2x2, top_bf_target3, top_bf_commits_2x2
top_bf       block_mask_full                       9008      hit     top_reset, top_reset_4x4, top_bf_e2e_2x2 and 24 more
top_bf       block_mask_partial                    59        hit     top_bf_reset_2x2
top_bf       fork_tile0                            2128      hit     top_bf_nofork_2x2, top_bf_sweep, top_bf_sweep_44 and 5 more
top_bf       fork_tile1                            16813     hit     top_reset, top_bf_e2e_2x2, top_bf_e2e_e8_2x2 and 18 more
top_bf       fork_tile2                            6656      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 9 more
top_bf       fork_tile3                            2560      hit     top_bf_sweep, top_bf_sweep_44, top_bf_sweep_2x2 and 1 more
top_bf       fork_tile4                            1024      hit     top_bf_sweep, top_bf_sweep_44, top_bf_target2_o0 and 1 more
top_bf       fork_tile5                            37376     hit     top_reset_4x4, top_bf_stall, top_bf_target1 and 15 more
top_bf       fork_tile6                            5632      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 7 more
top_bf       fork_tile7                            512       hit     top_bf_sweep, top_bf_sweep_44
top_bf       fork_tile8                            1024      hit     top_bf_sweep, top_bf_sweep_44, top_bf_target2_o0 and 1 more
top_bf       fork_tile9                            10752     hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 9 more
top_bf       fork_tile10                           5632      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 7 more
top_bf       fork_tile11                           512       hit     top_bf_sweep, top_bf_sweep_44
top_bf       fork_tile12                           1024      hit     top_bf_sweep, top_bf_sweep_44, top_bf_target2_o0 and 1 more
top_bf       fork_tile13                           9728      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 9 more
top_bf       fork_tile14                           5632      hit     top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and 7 more
top_bf       fork_tile15                           512       hit     top_bf_sweep, top_bf_sweep_44
===========  ====================================  ========  ======  ====================================================================================

164 bins, 163 hit, 1 missed, from 296 logs

``rtr_vn1 vn0_output_blocked`` (a VN1 flit leaving an output whose two VN0 VCs have no credit)
was missed. The random router cases rtr_all_a and rtr_all_c hit it three times in the run of
release 1.0. Which change of the router or of their stimulus since then ended that was not
traced, and no test aims at the bin.

The tests below were written for the bins that the other tests missed, and for bins that the
suite reaches only in long 4x4 runs (the mode combinations and a commit in a stall), so that a
short run reaches them too. They run in ``make test``.

======================  =====  =======================================================  ========
make test name          Mesh   What it checks                                           Status
======================  =====  =======================================================  ========
top_drain_short,        2x2    drain bound 0 with all sources and with one source       passes
top_drain_short_s1             (P/4), 2 frames: every block leaves, each checked
                               under its own mask, MASKED of every tile equals the
                               masked cells of its blocks and its LATE_CELL,
                               CELLS_RECV the cells present, every cell sent is
                               present or late, no other event (512 and 128 cells
                               masked and late)
top_dead_two            2x2    ports 3 and 2 stop for good in frame 1 at groups 10      passes
                               and 20: blocks masked as the model predicts, in frame
                               2 LINK_DOWN is 1 at the dead ports and 0 at the others
top_apb_refusals        2x2    under traffic, each access refused with PSLVERR and      passes
                               each refused read zero: six bad addresses, six
                               read-only registers, CTRL with scode 3 or cblk 1, a
                               tile write with one strobe, a table with a repeated
                               entry (refused by NACK, active table unchanged), CTRL,
                               START_TS, DRAIN, LTO, SCHED and CMD (commit, and commit
                               with halt) while a commit waits, a 4+4 commit for a
                               frame the ports have begun (refused); every register
                               reads back unchanged, nothing lost; port 1's X-engine
                               stops once for 500 cycles
top_commit_stall_small  2x2    8+8, 4 sources, 4 egress ports, then a commit to 4+4,    passes
                               1 source, 2 egress ports, 1,536 channels and the
                               rotation with two slots swapped; every X-engine stops
                               for 3,000 cycles once the pointer reaches group 63, and
                               the change lands in the stall (cycle 8,914 in 8,671 to
                               11,671): every sample and counter, tready never low,
                               the new table from the round of the change
top_mode_steps_small    2x2    twelve commits one frame apart through every             passes
                               combination of format, sources and egress ports,
                               F-engines idle 60%, one frame of 8,192 channels at the
                               full rate: every sample, counter and activation
top_halt_resume_b, _c   2x2    top_halt_resume on skew seeds 2 and 3; in both the       passes
                               scrubber freed every stale slot
top_stale_arrival       2x2    halt in frame 1 while the F-engines send, then a         passes
                               commit with run set and START_TS at frame 2, the frame
                               being sent, timed to activate 12 to 19 cycles after
                               port 0 begins a group (ports 8 cycles apart): every
                               block checked under its mask, every group a source
                               lost counted once as LATE or OVERFLOW, ROUNDS,
                               CELLS_SENT and MASKED per tile (one stale slot freed
                               by an arrival, 127 by the scrubber)
======================  =====  =======================================================  ========

The window bins ``release_in_write_pready_cycle`` and ``table_write_meets_release_same_entry``
are hit by top_rfi_write_windows_2x2, which writes at the last tile. A first form of it wrote at
tile 0, the tile beside the control block, with a sweep that ended 3 cycles past PREADY, and in
190 writes no release fell in the PREADY cycle there. Every write whose release came 11 to 16
cycles after its setup phase ended exactly 3 cycles after that release, apart from one whose
release at 15 cycles came a cycle after its PREADY. The ordering rule held in all of them. We
did not trace what holds the access there. The detector bench has no cover module.

The cover modules read these signals besides the ports and the observation points. Each is a
unit port or a signal that a bound checker already reads, and no check depends on them.

* ``u_ing``: ``ev_gap``, ``ev_dup``, ``ev_hdr_err``, ``ev_len_err``, ``ev_link_down``
  (``ev_len_err`` is read by no checker).
* ``u_stg``: ``ing_wr_late``, ``w_take`` with ``w_stale``, ``scrub_free``, ``w_drop_first``,
  ``w_unsafe``.
* ``u_ejc``: ``ev_late_cell`` (read by no checker).
* ``u_inj``: ``sched_pending``, ``sched_active``.
* ``u_mode`` of tile 0: ``rnd_start``, ``rnd_cfg``, ``cfg_activate``, ``pend_cfg``.
* every router: ``in_occupancy``, ``out_credit_count``, ``in_arrive_bypass``.

The RFI bins also read signals inside the units that no checker reads. No check depends on them
either, and a change of these names breaks the top-level build.

* ``u_rfi``: ``d1_valid_reg``, ``detected``, ``force_flag``, ``rel_fire``, ``rel_index``,
  ``index_reg``, ``req_pending_reg``, ``req_entry_reg``, ``req_write_reg``.
* ``u_seq``: ``eg_valid``, ``eg_ready``, ``eg_last``, ``eg_rq``, ``eg_zero``.
* the tile's ``sat_inc`` (the requantizer's clip count), and ``irq_status_reg`` and
  ``irq_enable_reg`` of ``u_csr``.

The cover points have these limits.

* A short frame and a long frame are told apart by the port's last tlast, which must lie less
  than 16 cycles before the length error.
* The header error's kind is judged against tile 0's configurations, so an error in the cycle
  of an activation can be sorted into the wrong kind.
* ``late_cell`` is listed under ``top_error`` and ``top_release`` from one counter.
* Whether an arrival or the scrubber frees a stale slot depends on the scrubber's position,
  which the specification leaves free, so a change of the staging can move the one hit of
  ``stale_slot_arrival`` in top_stale_arrival. The test's checks hold either way.
* The router bins name the input port but not the router, and the bench's directed cases and
  the top-level routers add to the same bins.
* A zeroed rq block still counts its clips, because zeroing acts after the clamp, so it can
  fall under ``rq_block_clipped``.
* The release windows of an RFI_ENTRY write take the entry from the tile's RFI_INDEX in the
  setup cycle. They are sound only because one tile-window access is in flight at a time.

Verilator 5.052 lints both benches with the cover modules (``--lint-only --timing``) without an
error. The ``top_rfi`` bins were first counted in the Verilator runs of ``make coverage`` for
the RFI release, and all bins over the 150 passing runs of the run on commit b465062 (section
Coverage, subsection Run on commit b465062).

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` (deliberate test bugs) to its
own copy of the tree and runs the row's test. The copy holds what a build needs (the make files,
the tool settings, ``rtl``, ``dv`` and ``syn``). A row whose text is gone from the RTL, or whose
mutant fails the project's lint of the 2x2 build (the same RTL files as the 4x4 build, linted in
a fifth of the time), leaves the table with a note, and later draws with seed names
of their own add rows. Every row must be killed, or survive and be proved equivalent by its job
in ``dv/mutants/proof/``. At most two proved rows
are waived in ``dv/mutants/waivers.tsv``, each with its reason, and the run fails when that file
holds more. A proved row beyond those two is listed with its reason in
``dv/mutants/known.tsv``. It does not fail the run, and it is printed and kept in the known
issues of the README as a miss of the waiver limit. A survivor without a passing proof fails
the run wherever it is listed, and so does a row or a job that left no result.

Every row and every equivalence job is a make target of its own, and the equivalence jobs hand
their partitions to make as well, so the whole run shares the job slots of the make that starts
it. Started in one make with the tests (``make -j8 -k lint test elab mutants``), the rows and
jobs take the slots that the tests leave idle. A make without a job limit runs them in
``MUTANT_JOBS`` slots (every core by default), and ``MUTANT_JOBS`` given on the command line
always gives them slots of their own. The equivalence jobs start first, because each takes
longer than any row. ``MUTANT_LOGS`` keeps each row's make and test logs. The run ends with its
wall time and the job time of each step (copy, lint and test of the rows, by test, and each
equivalence job).

The table holds 61 rows, 45 drawn and 16 placed (M68 to M71 and M73 to M84, below). M15 (the
ingress LATE event) left it with the staging fixes of release 1.0, because the first-beat
judgement moved a cycle later and its line is gone; the LATE event of that line is now checked
by the stg_gap cases. After the staging and ingress rework, M20 and M25 left the table because
their scrubber lines are gone, and M14 left because its drawn line and that of M09 became one
line, so the two planted one fault. A later draw with the seed ``eufaula-mutants-fifth-draw``
took only lines changed since the third draw (the router bypass and its buffer gating, operand
isolation and the staging and ingress rework) and added M41 to M53, eight of them on the staging
writer, its slot view, the read lookup and the pointer-jump judgement. Four of those (M41, M47,
M48 and M51) survived ``stg_a`` at first and are killed by the staging bench cases
test_reset_short, test_jump_borrow and test_partial_map. M48 is caught only by the checker's
assertion that the writer's view equals the slot, because the wrong flag is reloaded before any
first cell reads it, and M41 only with a reset of one cycle. The results below are from ``make
mutants`` on the RTL before the staging fixes of release 1.0. On the fixed RTL the 15 rows on
the ingress and staging files (M01, M09, M11, M31, M39 to M48 and M51, M39 next to the changed
NEAR comparison) were run again, and all were killed by ``stg_a``.

The seed ``eufaula-mutants-rfi-draw`` took only the lines changed by the RFI flagging and
requantization work and added M54 to M67, seven of them in control logic. M61 left the table at
once, because its fault selects byte 2b-1 of the pair sum, which is out of range at b = 0 and
fails lint. We ran the other 13 rows one or two at a time with ``dv/mutants/run.sh``.

===  =================  ============================================  ================  ============================================
Row  File               Fault                                         Test then         Result
===  =================  ============================================  ================  ============================================
M54  ``euf_seq.v``      descriptor written without a release          ejc_a             killed (sequencer checker, decided bits)
M55  ``euf_rfi.v``      decision inputs latched without a release     rfi_random_b      killed (model and checker, decision value)
M56  ``euf_rfi.v``      read bit of a table access resets to 1        rfi_random_b      survived, proved equivalent, line now gone
M57  ``euf_rfi.v``      write bit of the pending request resets to 1  rfi_random_b      survived, proved equivalent, line now gone
M58  ``euf_rfi.v``      VC bit of tree stage 2 resets to 1            rfi_random_b      survived, proved equivalent, line now gone
M59  ``euf_rfi.v``      VC bit of tree stage 1 resets to 1            rfi_random_b      survived, proved equivalent, line now gone
M60  ``euf_requant.v``  output valid resets to 1                      requant_a         killed (checker, no valid in reset)
M62  ``euf_ejc.v``      tail killed on another index                  ejc_a             killed (harness, beat data)
M63  ``euf_ejc.v``      block fill ORs the live and judge terms       ejc_a             killed (harness, beat data)
M64  ``euf_ejc.v``      tail live ORs done and kept                   ejc_a             killed (RFI checker, keep needs a kept tail)
M65  ``euf_seq.v``      rq flag kept for 4+4 rather than 8+8          top_rfi_regs_2x2  killed (scoreboard, header beat)
M66  ``euf_seq.v``      data pop ORs the beat load                    ejc_a             killed (sequencer checker, flits in flight)
M67  ``euf_rfi.v``      written bit cleared by a table write          rfi_random_b      killed (model and checker, table response)
===  =================  ============================================  ================  ============================================

M02 (the lookahead head bit of a router output) and M56 to M59 survived every test, because
each set the reset value of a bit that is loaded together with a valid bit, which resets to 0,
and is read only while that valid bit is set. Each was proved equivalent by an eqy job, and with
five proved survivors against a limit of two waivers, three stood as a known issue. Such bits
are datapath fields, and only control state needs a reset, so these fields and the others of
the same kind below now have no reset and are loaded as before. The five reset lines are gone,
so the rows left the table with a note, and their waivers, known-issue entries and equivalence
jobs went with them. No row is waived now.

====================  =================================================================  ====================
Unit                  Fields without reset                                               Valid bit
====================  =================================================================  ====================
``euf_rtr_output.v``  ``la_head_reg``, ``la_port_reg``, ``la_dest_reg``                  ``la_valid_reg``
``euf_rfi.v``         ``s1_vc_reg``, ``s1_first_reg``                                    ``s1_valid_reg``
``euf_rfi.v``         ``s2_vc_reg``, ``s2_first_reg``                                    ``s2_valid_reg``
``euf_rfi.v``         ``req_write_reg``, ``req_entry_reg``, ``req_wdata_reg``            ``req_pending_reg``
``euf_rfi.v``         ``access_read_reg``, ``access_written_reg``, ``access_index_reg``  ``access_valid_reg``
``euf_rfi.v``         ``d1_detect_reg``, ``d1_index_reg``, ``d1_count_reg``              ``d1_valid_reg``
``euf_requant.v``     ``mul_last_reg``, ``mul_rq_reg``, ``mul_zero_reg``                 ``mul_valid_reg``
``euf_ejc_bank.v``    ``w2_bank_reg``, ``w2_cell_reg``                                   ``w2_valid_reg``
====================  =================================================================  ====================

Each field is loaded only in a cycle that sets its valid bit, and every reader in the RTL, the
checkers and the formal helpers is qualified by that bit. The simulator starts these fields at
X, and the tests below pass from that start. The lookahead VN and VC bits keep their reset,
because the link and flit-count checkers decode the VC from them without the valid bit. The RFI
response data keeps its reset too, because it leaves the unit.

With these changes every test of the router, RFI, requantizer, injector and ejector benches
passes, and so do top_e2e_2x2, top_random_state_a, top_random_state_b, top_rfi_random_2x2,
top_reset, top_rfi_target1, mode_random_state, stg_random_state, top_target3_bypass,
top_target3_idle and top_power_wake, ``make lint`` and ``make elab``. The formal jobs whose
helpers read the changed router fields (``credits_rtr00_flits``, ``credits_rtr00_links`` and
``sample_rtr00``) still prove unbounded. ``sample_once``, whose helpers read the held write of
the ejector banks, still fails as before, on the same counterexample to induction at
``h_full_unreleased`` with the base case passing.
``dv/mutants/run.sh`` on the old table found the five lines gone and killed the rows on the
changed files (M17, M49, M53, M55, M60 and M67) with their own tests. Neither ``make test``
nor ``make mutants`` was run on the whole tree after this change.

Before the fields above lost their reset, ``make mutants MUTANT_JOBS=2`` judged the whole
table of 52 rows on the RTL with the RFI changes in 1,971 s (33 minutes, 14 of them for the
rows and the rest for the five equivalence jobs) on two cores beside other work on this
machine. It failed on one row, M18, which then got a new test.

===========================  =====  ==========================================================
Result                       Rows   Notes
===========================  =====  ==========================================================
Killed                       47     by the row's own test, M18 by ejc_dec_early in a run of
                                    its own
Waived                       2      M02 and M56, proved equivalent
Proved beyond the limit      3      M57, M58 and M59, known issue
===========================  =====  ==========================================================

The 45 drawn rows of the table now are among the 47 killed rows (M18 in a run of its own).
The other two, M52 and M67, left the table later because their lines are gone.

M18 sets the number of flits that an 8+8 header waits for to 0 (``euf_seq.v``). It was killed
by ``ejc_a`` before the RFI changes and now survives it, because the header also waits for the
block's decision, which comes 2 cycles after the release and in the same cycle as flit 0 of a
block released into an empty sequencer. The release-to-header time that the interface
specification gives (6 cycles for 8+8, 5 + min(S, 6) for 4+4) is now checked by the ejector
bench for every block released into an empty sequencer while the X-engine is ready, and
``ejc_a`` and ``ejc_b`` pass with that check. The sequencer takes a decision at any time after
its release, so the new test ``ejc_dec_early`` runs the ejector bench with the decisions one
cycle after the release (``+DEC_DELAY=1``), ahead of flit 0. It passes on the design, and with
M18 applied to a copy the header leaves 5 cycles after its release instead of 6, which the
check flags (``dv/mutants/run.sh`` with ``MUTANT_IDS=M18``: killed). The M18 row now names
ejc_dec_early as its test.

Note that a row whose line moved is applied to the occurrence of its text nearest the drawn
line.

The test of each row
~~~~~~~~~~~~~~~~~~~~

Each row now runs against the fastest test that kills it. ``make mutant-picks``
(``dv/mutants/pick.py``) applies a row to a copy of the tree and runs it against every test
whose bench holds the mutated file, the unit benches first, in the order of their times on the
design. Top-level tests are tried only when no unit bench test kills the row: ``smoke_2x2``,
then the row's own test and any named in ``MUTANT_PICK``. A test counts as killing the row
exactly as in ``make mutants`` (an assertion, a check or the cycle watchdog of the bench, with a
built bench and no wall-clock time-out). Each run is recorded in ``dv/mutants/picks.tsv`` with
the CPU time of the bench build and the run and the first failing line. A test still running six
times longer than the best kill so far (plus 20 s) is stopped there, and is marked as a
time-out, not a kill. ``make mutant-picks-write`` then sets the test column of ``mutants.tsv``
and changes nothing else. A row keeps its test unless another killing test is faster by more
than 1 s and by more than a quarter, because runs of one test beside other work differed by up
to about 1 s. We did not try the five proved rows (M02, M56 to M59), which no test can kill, and
they keep their tests. For M65 no unit bench test kills the row (the ejector bench ties the
requantizer and detector inputs of its sequencer off), and of the top-level tests we tried
``smoke_2x2`` and the 2x2 RFI tests ``top_rfi_regs_2x2``, ``top_rfi_model``,
``top_rfi_zero_rq``, ``top_rfi_gain``, ``top_rfi_detect_2x2`` and ``top_rfi_numpy``. Four of
them kill it, ``top_rfi_regs_2x2`` by its register check and the other three through the
sequencer's tracking checker, and ``top_rfi_numpy`` was the fastest (its vectors take another
0.8 s to make). The CPU times below come from those runs on two cores shared with other work, so
they are good to about 1 s. 26 rows moved to a faster test, 15 of them from ``stg_a`` or
``rtr_all_a`` to a directed case of the same bench.

===  =======  ================  =====  =========================  =====  ============================
Row  Unit     Test before       CPU s  Test now                   CPU s  Failing check
===  =======  ================  =====  =========================  =====  ============================
M01  stg      stg_a             5.1    stg_small                  3.5    check, tb_stg
M02  rtr      rtr_all_a         -      rtr_all_a                  -      not tried, proved equivalent
M03  top      smoke_2x2         2.1    smoke_2x2                  2.1    assertion, euf_csr_chk
M04  mode     mode_a            1.5    mode_a                     1.5    check, tb_mode_env
M06  top      smoke_2x2         2.1    smoke_2x2                  2.1    check, tb_smoke
M07  rtr      rtr_all_a         2.5    rtr_all_a                  2.5    assertion, euf_rtr_chk
M08  top      smoke_2x2         2.5    smoke_2x2                  2.5    check, tb_smoke
M09  stg      stg_a             4.2    stg_hunt_header            0.5    check, tb_stg
M11  stg      stg_a             6.3    stg_gap_jump               0.5    assertion, euf_stg_chk
M12  mode     mode_a            0.9    mode_a                     0.9    check, tb_mode_env
M17  rtr      rtr_all_a         5.2    rtr_la_nocredit            0.5    assertion, euf_common_chk
M18  ejc      ejc_dec_early     2.3    ejc_dec_early              2.3    assertion, euf_seq_chk
M21  ejc      ejc_a             2.2    ejc_a                      2.2    check, ejc_harness
M22  ejc      ejc_a             3.4    ejc_b                      1.8    assertion, euf_ejc_chk
M26  inj      inj_a             0.3    inj_a                      0.3    check, tb_inj
M28  ejc      ejc_a             2.8    ejc_b                      1.6    check, ejc_harness
M30  ejc      ejc_a             2.3    ejc_a                      2.3    assertion, euf_ejc_chk
M31  stg      stg_a             7.9    stg_gap_flush_first_small  0.4    assertion, euf_stg_chk
M32  rtr      rtr_all_a         3.4    rtr_la_swap                1.0    assertion, euf_rtr_chk
M33  inj      inj_a             0.3    inj_a                      0.3    check, tb_inj
M34  top      smoke_2x2         2.7    smoke_2x2                  2.7    check, tb_smoke
M35  inj      inj_a             0.5    inj_a                      0.5    check, tb_inj
M36  inj      inj_a             0.6    inj_a                      0.6    check, tb_inj
M37  top      smoke_2x2         3.1    smoke_2x2                  3.1    check, tb_smoke
M39  stg      stg_a             5.9    stg_small                  3.6    check, tb_stg
M40  stg      stg_a             4.9    stg_take_next              0.4    check, tb_stg
M41  stg      stg_a             5.5    stg_small                  2.7    assertion, euf_stg_chk
M42  stg      stg_a             6.5    stg_gap_flush_first_small  0.4    assertion, euf_stg_chk
M43  stg      stg_a             9.4    stg_gap_flush_first_small  0.4    assertion, euf_stg_chk
M44  stg      stg_a             4.7    stg_gap_flush_first_small  0.5    assertion, euf_stg_chk
M45  stg      stg_a             6.6    stg_gap_step_small         0.4    check, tb_stg
M46  stg      stg_a             6.3    stg_gap_flush_first_small  0.6    assertion, euf_stg_chk
M47  stg      stg_a             5.0    stg_small                  2.7    check, tb_stg
M48  stg      stg_a             4.7    stg_a                      4.7    assertion, euf_stg_chk
M49  rtr      rtr_all_a         5.5    rtr_la_local               0.5    check, tb_rtr
M50  rtr      rtr_all_a         4.6    rtr_la_local               0.6    check, tb_rtr
M51  stg      stg_a             3.2    stg_a                      3.2    check, tb_stg
M52  rtr      rtr_all_a         2.2    rtr_la_local               0.9    bench watchdog
M53  rtr      rtr_all_a         1.8    rtr_la_reset               0.6    assertion, euf_rtr_chk
M54  ejc      ejc_a             4.8    ejc_a                      4.8    assertion, euf_seq_chk
M55  rfi      rfi_random_b      1.3    rfi_random_b               1.3    check, rfi_model
M56  rfi      rfi_random_b      -      rfi_random_b               -      not tried, proved equivalent
M57  rfi      rfi_random_b      -      rfi_random_b               -      not tried, proved equivalent
M58  rfi      rfi_random_b      -      rfi_random_b               -      not tried, proved equivalent
M59  rfi      rfi_random_b      -      rfi_random_b               -      not tried, proved equivalent
M60  requant  requant_a         1.2    requant_a                  1.2    assertion, euf_requant_chk
M62  ejc      ejc_a             4.3    ejc_b                      1.8    check, ejc_harness
M63  ejc      ejc_a             4.0    ejc_dec_early              2.0    check, ejc_harness
M64  ejc      ejc_a             3.5    ejc_dec_early              1.9    assertion, euf_rfi_chk
M65  top      top_rfi_regs_2x2  61.2   top_rfi_numpy              31.5   assertion, euf_seq_track_chk
M66  ejc      ejc_a             6.8    ejc_b                      3.5    assertion, euf_seq_chk
M67  rfi      rfi_random_b      1.0    rfi_random_b               1.0    check, rfi_model
===  =======  ================  =====  =========================  =====  ============================

Rows on the router's priority hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

M68 to M70 are not drawn. They are placed on the lines that keep a router output and a router
input on one cell at a time, and each puts back the priority move of the router before that
change. M69 and M70 plant the same fault in two ways, so they live or die together.

===  =====================  ==================================================  ===============  ================================
Row  File                   Fault                                               Test             Result
===  =====================  ==================================================  ===============  ================================
M68  ``euf_rtr_output.v``   SA-O priority moves at every grant (advance 1)      rtr_va_turn      killed (check, tb_rtr)
M69  ``euf_rtr_input.v``    SA-I never holds its VC (``sai_stay`` forced to 0)  rtr_queue_mixed  killed (check, tb_rtr)
M70  ``euf_rtr_input.v``    SA-I hold mask equal to the move mask               rtr_head_order   killed (check, tb_rtr)
===  =====================  ==================================================  ===============  ================================

Each row was run alone with ``dv/mutants/run.sh`` (``MUTANT_IDS`` set to the row). M68 is
killed by rtr_va_turn (six heads of other inputs take a VC of N before the waiting head from
E), and with ``dv/mutants/pick.py`` also by rtr_queue (46 cycles for 40 flits), in 0.9 s of CPU
each. M69 and M70 passed the 39 older tests of the router benches (``rtr.f`` and
``rtr_fork.f``) with ``pick.py``, one test at a time, and M69 also passed ``smoke_2x2``. The
SA-I order matters only while one input holds cells on both VCs that can bid at once, and in
rtr_queue each input holds only one of the output's two VCs. Both rows are killed by
rtr_queue_mixed, in which input W can hold a cell for S and a cell for E at once while the
cells of N wait at S. With either row, W sends its two cells in turn and the link of S is idle
in cycles 33, 48, 49 and 50 (40 flits in 44 cycles).

Since the SA-I hold register (Design review, row B-7) the stay mask of M70 is used only in the
cycle after a cell's first pick, before the hold takes over. M70 then passed every router
bench test of that tree but the known failure rtr_queue_mixed_both, rtr_queue_mixed among
them. rtr_head_order got a case for it and became its test. There the cell for E takes that
cycle, and the cell for N leaves flit 1 five cycles after its head. M68, M69 and M70 were run again with ``dv/mutants/run.sh`` on that tree and are killed by
the tests in the table.

The SA-O arbiter of a router output now takes its priority move from ``sao_advance``, which
holds the move at a VN1 grant without a bidding head (Design review, row B-13). M68 sits on the
line that forms it, where ``1'b1 |`` moves the priority at every grant as ``.advance(1'b1)``
did, with every signal of the line still read, and M84 on the same line drops the VN1 term.
``make mutants`` with M68 and M84 killed both on commit 050b27d's RTL with the line as it is
now.

Rows on the ingress far term and the router's rank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

M71 and M73 to M76 are placed, not drawn, on lines that two later changes added: the stream flag
in the far term of the ingress nack window, and in the router the SA-I hold register, the wait
count and SA-O rank of each VN0 head and the rank compare of the round-robin arbiter. M72, on
the end of the SA-I hold, left the table when the hold came to end at the freeing of the held
tail's place, which removed its line (M81 sits on the new one). Each row takes an operator of
the fixed list in ``dv/mutants/draw.py``. Two of the lines we meant to cover take none of
them, so their rows sit on the line that feeds them.

* The age classes are set by a ``>=`` compare of the next wait count with each class bound
  less one, and no operator of the list changes a ``>=``. M75 sits on the wait count, and M78
  on the bound (below). With ``+1`` turned
  into ``-1`` the count wraps to its saturation value in the first cycle in which its VC holds
  flits, so every head is in the oldest class at once.
* The new lines of ``euf_rtr_output.v`` only carry the rank to the SA-O arbiter and tie the
  rank of the lookahead arbiter to zero by a replication, which the swap operator leaves out.
  M74 sits where SA-I forms the registered rank of its pick for the output of the pick's own
  route. With ``&`` turned into ``|`` every VC's rank is ORed in, and every pick ranks highest.

===  ===================  ===============================================  ========================  ====================================
Row  File                 Fault                                            Test                      Result
===  ===================  ===============================================  ========================  ====================================
M71  ``euf_ing.v``        far term ORs the stream flag with the other two  stg_start_far_down_small  killed (assertion, euf_ing_chk
                                                                                                     a_start_bits)
M73  ``euf_rtr_input.v``  hold never set                                   rtr_head_order            killed (check, tb_rtr, heads of one
                                                                                                     input)
M74  ``euf_rtr_input.v``  rank of a pick for its own route all ones        rtr_head_order_south      killed (check, tb_rtr, heads of two
                                                                                                     inputs at S)
M75  ``euf_rtr_input.v``  wait count counts down, every head in the        rtr_head_order            killed (check, tb_rtr, heads of two
                          oldest class                                                               inputs)
M76  ``euf_rr_arb.v``     rank compare ORs, so equal ranks grant together  rtr_queue                 killed (assertion, euf_rr_arb_chk
                                                                                                     a_onehot)
===  ===================  ===============================================  ========================  ====================================

Each row was run with ``dv/mutants/run.sh`` (``MUTANT_IDS`` set to one or two rows) against its
test, and with ``dv/mutants/pick.py`` against every test whose bench holds its file. A test
counts as killing a row as in ``make mutants``. rtr_queue_mixed_both fails on the design as
well, so its failure under a row is no kill.

* M71 is killed by 33 of the 35 staging bench tests, all but stg_gap_gated_load and its 8 KB
  form. It keeps stg_start_far_down_small, because stg_gap_flush_first was faster by 0.4 s
  of CPU only.
* M73 puts back the SA-I order of the router before the hold. It is killed by rtr_head_order
  (the younger head of W VC1 leaves first) and rtr_queue_mixed, and passes the other 40 router
  bench tests but the known failure.
* M74 passed 41 router bench tests of ``main``, and the 42nd, rtr_queue_mixed_both, fails as
  it does without the row. The rank it breaks is the one for outputs other than the output
  toward BF_TILE, and at the bench's router (tile (1, 2), with BF_TILE at (1, 1)) that output
  is N, where every head order case ran. The new test
  rtr_head_order_south runs the two-input case at S. It passes on the design, and with M74
  the head from E leaves in cycle 66, ahead of the older head from W in cycle 76.
* M75 is killed by rtr_head_order and rtr_head_order_south and passes the other 40 router
  bench tests but the known failure.
* M76 is killed by 21 router bench tests, the fastest rtr_fork_free_late (0.7 s of CPU
  against 1.7 s for rtr_queue, within the 1 s by which a row keeps its test). It passes both
  head order tests, rtr_gate_wake, the lookahead cases but rtr_la_local, rtr_la_two and
  rtr_la_vs_buf, and the directed fork cases but rtr_fork_free_late and its link form. The
  staging and injector benches hold the arbiter's file without an instance, and their tests
  pass.

``pick.py`` counts the known failure rtr_queue_mixed_both as a kill, and for M74 it was the
only killing test before rtr_head_order_south existed, so ``make mutant-picks-write`` would
then have given M74 that test. We set the test of each new row by hand, by the rule of
``pick.py``, and the runs are recorded in ``dv/mutants/picks.tsv``.

The older rows on ``euf_ing.v``, ``euf_rtr_input.v`` and ``euf_rtr_output.v``, whose lines
changed since, all find their text, M68 on its new line (above). On commit 050b27d ``make mutants`` with
M17, M49, M53, M69, M70, M73, M74 and M75 killed each row with its test, and M01, M09, M40
and M71 were killed in one run with M82 and M83 on the ingress of commit c43e09c. M50
(``euf_rtr.v``) and M76 (``euf_rr_arb.v``) sit in files that did not change. Neither ``make
mutants`` nor ``make test`` was run as a whole.

Rows on the router's head class and the ingress high water
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

M77 to M84 are placed, not drawn, each on a line of the fixes of design review rows B-8 to
B-13 and S-19, and each puts back the fault that its line mends, or a near one, with an
operator of the list.

===  ====================  ===============================================  ============================  ====================================
Row  File                  Fault                                            Test                          Result
===  ====================  ===============================================  ============================  ====================================
M77  ``euf_rtr_input.v``   a head picked in its arrival cycle bids with     rtr_age_new_head              killed (assertion, euf_rtr_chk
                           the class left by its VC's previous cell                                       a_pick_rank)
M78  ``euf_rtr_input.v``   each class bound compared plus one instead of    rtr_age_bound                 killed (assertion, euf_rtr_chk
                           less one, so a pick sees it two cycles late                                    a_pick_rank)
M79  ``euf_rtr_input.v``   a top-class head without a VC never goes first   rtr_head_starve               killed (assertion, euf_rtr_chk
                           at SA-I                                                                        a_top_head_passed)
M80  ``euf_rtr_input.v``   a VN1 flit ranks 11111 toward BF_TILE            rtr_head_vn1                  killed (assertion, euf_rtr_chk
                                                                                                          a_pick_rank)
M81  ``euf_rtr_input.v``   the hold ends at any granted tail                rtr_fork_hold_branch_young    killed (check, tb_rtr_fork, C ahead
                                                                                                          of the branch of A)
M82  ``euf_ing.v``         layout term without the high water               stg_start_high_water_small    killed (assertion, euf_ing_chk
                                                                                                          a_start_bits)
M83  ``euf_ing.v``         a flush keeps the position of a port without a   top_nack_layout_position_2x2  killed (assertion, euf_ing_chk
                           stream in the high water                                                       a_start_bits)
M84  ``euf_rtr_output.v``  the SA-O priority moves at every tail grant,     rtr_vn1_pointer               killed (assertion, euf_rtr_chk
                           VN1 flits included                                                             a_top_head_passed)
===  ====================  ===============================================  ============================  ====================================

We ran ``make mutants`` with ``MUTANT_IDS`` set to M77 to M84 on commit 050b27d, on one core.
All eight rows were killed by their tests in 514 s of wall time, 172 s of it the test of M83.
In every router row the bench's own check of the case failed as well. With M79 the head of W
left after all 12 cells of S, and with M84 after 31 heads of E and L.

* M80 changes only the rank toward BF_TILE. At the bench's router that output is N, where the
  VN1 streams of rtr_head_vn1 go, so the VN0 head waits until they end (364 cycles).
* In rtr_fork_hold_branch the branch of A is of the top class when C competes, so it goes
  first at SA-I without the hold. rtr_fork_hold_branch_young picks A after 28 cycles, so only
  the hold keeps it ahead of C, and with M81 C leaves first.
* M83 survived stg_start_high_water, where the down port's position refuses the same change
  as the kept high water. It is killed in case (2) of top_nack_layout_position_2x2, where the
  ports down at A are loaded back to A - 2T. The kept high water then refuses the change from
  A that must be armed.


Run time
~~~~~~~~

We ran ``make mutants MUTANT_JOBS=2`` under ``taskset -c 6,7`` on the tree before these changes
(with step timers added to a copy of its scripts) and on the final tree. The two cores were
shared with other work in both runs: a process of another tree pinned to core 7 during the rows
of the first run, and a synthesis and a layout run pinned to both cores from the first run's
second equivalence job on and through the whole second run. The figures are therefore upper
bounds, and the equivalence jobs suffered most. The first run was stopped during its third
equivalence job (M57), after 37 minutes, to free the cores. The second run had not finished when
these notes were written (its first four rows were killed or, for M02, survived as before), so
neither whole time is known. Job time is the wall time of a row or job while it held its slot.
In the first run each equivalence job ran alone with two jobs of its own, in the second each
took one slot, beside the next job.

========================  ==================================  ==================================
Step                      Before                              After
========================  ==================================  ==================================
Rows, wall                708 s, before the proofs            4 rows done after 46 minutes
Rows, copies              3 s of job time                     0.4 to 0.7 s a row (4 rows)
Rows, lint                1,023 s of job time                 19 to 31 s a row (4 rows)
Rows, tests               344 s of job time                   3 to 9 s a row (4 rows)
Equivalence job M02       298 s                               712 s, proved
Equivalence job M56       636 s                               1,152 s, proved
Equivalence job M57       stopped after 590 s                 1,814 s, proved
Equivalence job M58       not run                             1,285 s, proved
Equivalence job M59       not run                             over 240 s, not finished
Whole run, wall           over 2,232 s, not finished          over 2,770 s, not finished
========================  ==================================  ==================================

The tests of the rows took 344 s of job time in the first run, of which ``stg_a`` took 151 s
for 15 rows, ``rtr_all_a`` 50 s for 8, ``ejc_a`` 46 s for 9 and ``top_rfi_regs_2x2`` 43 s for
M65 alone. In the runs of ``make mutant-picks`` the 47 rows that a test kills took 229 s of CPU
for the build and run of their old tests and 107 s for their new ones (the table above). The
lint of the 2x2 build is now the largest step of a row (11 to 15 s in the first rows of the
first run), and the five equivalence jobs take most of the run. Neither was changed: the lint
decides whether a mutant builds, and every equivalence job runs whole, as before. The
simulator's build of a bench took under 3 s of CPU in each row, so we did not share its cache
between the copies, which would risk a mutant running on a build of the unchanged RTL.

On two cores the rows and jobs only fill each other's gaps, so the gain there is the faster
tests. In CI the gain should be larger: with ``make -j"$(nproc)" -k lint test elab mutants`` the
rows and the partitions of the equivalence jobs take the slots that the long top-level tests
leave idle, rather than starting after the last test. We have not run that line. We checked
that the mutants take no job limit of their own under a make with one, and that the
equivalence runs of the run above joined the slots of its make.

Coverage
--------

``make coverage`` runs every test of ``make test`` again in Verilator with line and branch
coverage and merges the results. It runs outside CI. The suite tables in ``dv/tests`` give each
test's file lists, top, seed and plusargs, so a test added there is measured as well. A bench is
compiled once for each set of parameter overrides and defines, and its tests run from that one
binary. The simulator's random start state becomes Verilator's random reset
(``+verilator+rand+reset+2`` with the test's seed), which also randomizes the testbench's own
variables. A run passes only on exit code 0, with its closing pass line and without an
``%Error`` line. A test that fails or cannot run in Verilator fails ``make coverage``, and only
passing runs are merged.

Builds and runs share ``COV_JOBS`` job slots (4 by default) through make's jobserver, so the
compiles of a build take the slots that no run holds, and the benches with the most tests are
built first. A build whose sources and options have not changed since the last run is reused.
``COV_ONLY`` names a subset of tests for a quick look.

Verilator inlines every task that a process calls, and the top-level bench is written so that
the result stays within what the C++ compiler can handle:

* Under Verilator every test starts from an initial block of its own (the ``EUF_TOP_TEST``
  lines of ``dv/tb/top``), which waits for the plusargs to be read. With one initial block that
  called every test, the 4x4 bench gave one coroutine of 505,000 lines of C++.
* Under Verilator the wide buses of the power monitor are compared in one loop over the tiles.
  One comparison per bus and tile gave two evaluation functions of 127,000 and 99,000 lines at
  4x4.
* The simulator runs the same bench. The new process structure moved its ``$urandom`` draws
  (the skew of ``top_dead_midcell`` changed), and of the top-level tests only ``top_model``,
  ``top_e2e_2x2``, ``top_drain_short_s1``, ``top_commit_dead``, ``top_halt_resume`` and
  ``top_target3_idle`` were run again in the simulator with it, all passing.
* Verilator splits the model into files of about 20,000 statements and functions of about 5,000
  (``--output-split``, ``--output-split-cfuncs``). A coroutine cannot be split, so a file whose
  longest function is a test coroutine of more than 20,000 lines is compiled at ``-O0`` and the
  rest at ``-O1``.

We count as Verilator reports:

* A line is a source line inside a coverage point of Verilator (the statements of procedural
  blocks and the arms of their branches, and the line of a ``?:`` operator wherever it stands).
  A continuous assignment carries no point of its own.
* A branch is a point of type branch, one arm of an ``if`` with its ``else`` or of a ``?:``
  operator. Verilator files ``case`` items and the arms of ``else if`` chains as line points, so
  they count as lines only.
* Lines and branches are merged over all instances and parameter sets of a file. A unit holds its
  own files (``euf_rtr`` with its input, output and VC buffer, ``euf_inj`` with its schedule
  table, ``euf_ejc`` with its bank) and ``common`` holds ``rtl/common`` and the functions included
  from ``rtl/include``.

The results go to ``build/coverage``: ``merged.dat``, the table ``summary.md``, every line and
branch not reached in ``uncovered.txt``, annotated sources in ``annotate/`` and one log per test
in ``tests/``. The README has the table. ``make coverage-report`` redoes the figures from the runs
already made, for example after an edit of the exclusions, and lists each test that has not run.
Apart from the counter that opens the ports after a reset, ``euf_top`` holds only instances,
generate blocks and continuous assignments, so Verilator gives it few points.

Logic written as continuous assignments is not measured. Verilator gives an ``assign``
statement, or a net declared with a value (``wire x = ...``), no line point, so the Boolean
terms, compares, adders and selects in it count neither as lines nor as branches. The one
exception is the ``?:`` operator, whose two arms are branch points wherever it stands and whose
line then counts as a line, so for such a statement we learn which arm was selected but not
whether the terms around it took every value. The table below counts these statements per unit
in the source with comments removed, and the lines they span. A statement holds logic when its
right-hand side has an operator or a function call. The rest only connect a signal, a part of
one or a constant (output ports driven from registers, for example), and lose nothing.

=========  ==========  =====  ===============  ===========  ====================
Unit       Statements  Lines  Holding logic    Logic lines  Holding ``?:``
=========  ==========  =====  ===============  ===========  ====================
euf_ing    92          113    57               68           9
euf_stg    128         157    96               125          23
euf_inj    82          88     56               62           14
euf_rtr    150         166    86               102          19
euf_ntf    1           1      0                0            0
euf_ejc    91          96     61               64           8
euf_seq    48          54     32               36           4
euf_mode   62          66     24               28           2
euf_pwr    16          16     10               10           0
euf_csr    63          78     33               48           7
euf_tgt    26          26     10               10           0
euf_tile   36          37     8                9            0
euf_top    27          27     3                3            0
common     14          14     7                7            0
total      836         939    483              572          86
=========  ==========  =====  ===============  ===========  ====================

The staging, the router, the ejector, the ingress and the injector hold most of it. In the
staging these are the writer's decisions (``w_take``, ``w_refill``, ``w_unsafe``, ``w_close``),
the refill and view terms and the release end. In the router they are the lookahead decode,
the switch requests and grants, the bypass qualification and the credit returns, and in the
ejector and the injector the block and cell selection. Every clock enable of ``euf_pwr`` and
the wake terms of ``euf_tile`` are continuous assignments, so line coverage says nothing about
them. The power checker asserts that each enable is high whenever its unit has work, and the
power tests measure the enables at the observation points, but neither shows which terms were
toggled. A line or branch figure of a unit therefore covers its procedural logic only, and a
unit whose figure is 100% can still hold a term of a continuous assignment that no test has
toggled.

Lines and branches that cannot be reached are listed in a table titled "Coverage exclusions",
with the columns File, Text on the line, Points (line, branch or both) and Reason.
``make coverage`` takes them out of the second pair of figures and keeps them in the first. A row
names its line by a piece of its text, which must occur exactly once in the file, so that the list
follows edits that move lines. Where the line's own text occurs more than once, the row gives a
piece of an earlier line that occurs once, then `` ... `` and the piece of the line, and so names
the first line after the earlier one that holds it. Where another arm on the same line is
reached, the Points cell names the excluded arm by Verilator's label after the kind (``both if``
or ``branch cond_then``, for example). The run fails when a row's text is missing or occurs
twice, and when a run that starts from reset reached an excluded line or branch, since its
reason would then be wrong. A run from a random start state (``+verilator+rand+reset+2``)
evaluates registers without reset at values that no run from reset gives them, so an excluded
point that only such runs reached is listed as a note and does not fail the run.

The rows below follow from the mode unit and the injector. While a release is open the pointer
holds the group after the released one, or group 0 of the next frame after the last group of a
frame. The mode unit moves the pointer at the decision edge of a round start and raises
``rnd_start`` one cycle later with ``rnd_group`` holding the pointer from before the move. It
moves the pointer again only at a decision with the done bit of every tile set, and the
injector of a source tile sets that bit only once every read of its round has been answered,
which ends the release at ``rnd_end`` or at the last read. A port that an activation removes
from the sources is flushed in that cycle, so a tile whose injector does not read has no release
open. A frame holds a multiple of 32 groups and the slot count divides 32.

.. list-table:: Coverage exclusions
   :header-rows: 1
   :widths: 12 36 10 42

   * - File
     - Text on the line
     - Points
     - Reason
   * - rtl/units/euf_stg_slots.v
     - ``end else if (q_end) begin``
     - line
     - A release ends while the pointer holds the group after the released one, so never on the
       slot at the pointer. The unit bench reaches it only by moving the pointer with reads
       outstanding, which the mode unit never does. A round start on the slot at the pointer is
       ruled out the same way (it is for the slot before the pointer's), but it is one term of
       ``q_clear`` and carries no point of its own.
   * - rtl/units/euf_stg_slots.v
     - ``start_ready_next = q_end_ready;``
     - line
     - Body of the release end arm above.
   * - rtl/units/euf_stg_slots.v
     - ``(look_take_reg ? look_take_tag_reg : look_tag_reg)``
     - branch cond_then
     - ``look_take_reg`` is set only by a take of the announced slot in the cycle of the
       announcement, and the ingress never announces a group in the cycle of a first word
       (below). Reached only from a random start state.
   * - rtl/units/euf_stg_slots.v
     - ``(look_take_reg ? look_take_ghi_reg : look_ghi_reg)``
     - branch cond_then
     - As the row above, for the high group bits of the view.
   * - rtl/units/euf_stg_slots.v
     - ``((look_take_reg && !look_map_ok_reg) ? MAP_IDENTITY : look_map_reg)``
     - branch cond_then
     - As the row above, for the position map of the view.
   * - rtl/units/euf_rfi.v
     - ``acc_reg[e] <= add_hot_reg[e] ? acc_add[e] : {ACC_W{1'b0}};``
     - branch cond_then
     - The registered clear of an allocation meets an add on its entry only if a kept cell of
       that round index is judged in the cycle of the allocation. The ejector allocates an
       index only after every block of its old round is released, and a release drops the
       kept bit of that block's cells, so this never happens. ``euf_rfi_chk`` asserts it at the
       unit's inputs (``a_clear_apart_from_add``) in every bench that builds the unit.
   * - rtl/units/euf_tgt.v
     - ``default:     cnt_rdata = {CNT_W{1'b0}};``
     - line
     - The 16 counters (CELLS_SENT to SATURATED, offsets 0x00 to 0x3C) take every value of the
       4-bit word index, so a counter read never selects the default arm. It has been dead since
       the RFI counters filled the last three words.

The last three rows follow from the ingress. The view of the slot table loads the slot of an
announced group (``ing_nx_valid``) and, in ``look_take_reg``, whether a first word took that
slot in the same cycle. The ingress registers both from one decode stage that takes at most
one beat a cycle. It announces a group at its first kept beat and writes the group's first word
after its fourth. The next announcement needs the first beat of another group, which at the
earliest follows a tlast beat that ends the frame short and a header beat, so it comes three
cycles after the first word or later, and a take never meets an announcement. The ingress
checker asserts this in every test (``a_announce_apart``), and ``stg_take_next`` drives the
closest case from reset: group 0 of a frame ends short right after its first word, the next
frame follows at once, and its group 0 is announced for the same slot three cycles after the
take. The tests that start from a random state evaluate the three arms with the random value
that ``look_take_reg`` holds before its first load, so Verilator counts them as reached there,
and the run lists them as notes. The same start state can mark other arms of registers without
reset as reached.

The figures of release 1.0 came from a run of ``make coverage`` on the RTL of the previous
release (commit 176b4f0, before the staging was split), in which all 96 tests then in the suite
ran in Verilator (unit benches, smoke tests, 2x2 and 4x4 top-level tests). 93 runs passed and
were merged, and 3 failed:

* ``top_commit_add`` (2x2) stops on the staging checker's ``a_select`` assertion at 7,255,475 ps
  in tile 3. It passes in the simulator. The assertion has since been refined to the cycles in
  which a start uses the select, which removed the same failure of ``top_mode_walk_b`` and
  ``top_mode_walk_wide`` in the simulator. The test was not run again in Verilator.
* ``top_dead_midcell`` (4x4) failed its check that port 10 dies inside a running round. Its
  start skew is drawn with ``$urandom``, and with Verilator's draw the last beat fell in the
  cycle of tile 0's first head of a round. The check took that head as the start of the round,
  but the interface specification starts a round in phase 0 of its first slot and runs it for
  16 slots (sections Time base and Barrier rule, and ``rnd_start`` among the observation
  points), and tile 0's first head leaves in phase 5 of that slot (seen in the simulator at 2x2
  and at 4x4 on the reference schedule). The beat was therefore five cycles inside the round,
  and the RTL was not at fault. The test now takes the start from ``rnd_start`` at tile 0 and
  accepts a last beat in any of the round's 128 cycles. In the simulator it reports the last
  beat 6 cycles into the round and passes.
* ``top_mode_walk_wide`` (2x2) stops on the same ``a_select`` assertion.

Its 19 lines and branches not reached were in ``euf_ing.v`` (1 branch) and ``euf_stg.v`` (9
lines, 9 branches). Each has since got a test or a row of the table above:

* the ingress idle timer held at its top value is reached by ``stg_timer_off``;
* the end of a lost refill is reached by ``stg_refill_lost``. It needs a round start with reads
  of the old group missing, which the injector's done bit rules out at the top level, so the
  case tests the staging's fallback in the unit bench, as the partial map case of ``stg_a``
  does;
* the round start and the release end on the slot at the pointer were restructured with the
  round-start readiness after that run, and their remaining arm is excluded above.

On the RTL as released only the staging bench (the 13 tests ``stg_*``) was run again in
Verilator. It reaches 100% of the ingress lines and 98.7% of its branches (the 4+4 arm of the
header's T is left to the 4+4 top-level tests), and with the exclusions 100% of the staging
lines (394) and 98.3% of its branches (177 of 180, the three ``look_take_reg`` arms, which
have rows in the table now).
The whole run was not repeated on the RTL as released.

That run's machine was shared with other jobs (load average 12 to 65 on 8 cores) and the run used
5 job slots in two parts, so its time is no measure of a ``make coverage`` run. Verilating the 4x4
bench took 225 s of CPU, and its 230 C++ files compiled in about 30 minutes on 3 slots of the
loaded machine. A test on the 4x4 array ran for 1 to 8 minutes (``top_e2e``, 31,000 cycles, took
70 s of CPU). A whole run within 60 minutes on 8 free cores was not shown.

A second ``make coverage`` with ``COV_JOBS=3`` ran on the RTL as released, with the 108 tests
then in the suite and the 4x4 bench from before the change of ``top_dead_midcell``'s check. The
machine was shared again (load average 30 to 48 on 8 cores). The builds of all benches took 97
minutes of wall time, most of it in the 230 C++ files of the 4x4 bench, and the runs got job
slots only as compiles left them, so the first top-level run began after 70 minutes. All 64
tests outside the 4x4 bench passed, ``top_commit_add`` and ``top_mode_walk_wide`` among them.
Of the 44 tests of the 4x4 bench, 23 had run when the run was stopped after 126 minutes, and 22
of them passed. The 21 not run are the six top_mode tests, the walks and the mode stall, the
schedule, power, window and staging-wake tests and ``top_random_state_full``. Over the 86
passing runs ``make coverage-report`` gives 100% of the lines and branches of every unit with
the exclusions (the staging's 394 lines and 177 branches among them). The only points not
reached are the two excluded lines, and the three excluded branches were reached only by runs
from a random start state. These are the figures of 86 of the 110 tests, not of a whole run.
``top_dead_midcell`` failed its old check alone (1,169 checks passed), with the last beat of port
10 at cycle 20,248, the cycle of tile 0's first head of the round. In the simulator the same
round has its ``rnd_start`` at cycle 20,243 and its first head at 20,248, so the beat was five
cycles into the round. With the new check the test passes in the simulator, and it has not yet
run in Verilator.

RFI flagging and requantization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For the RFI release we ran ``make coverage COV_JOBS=2`` on three subsets of the suite, on the
RTL of commit cfea033, and the whole suite was not run again. ``COV_ONLY`` names each subset,
and a run merges only its own tests. ``make coverage-report`` with ``COV_ONLY`` naming all 45
tests then merged the three.

* Unit benches: the 17 ``rfi_*`` tests of the detector bench (P = 16 and P = 4), ``requant_a``,
  ``requant_b``, ``ejc_a`` and ``ejc_b``. All 21 passed.
* 2x2 top level: the 16 RFI tests of the 2x2 bench (``top_rfi_model``, ``top_rfi_detect_2x2``,
  ``top_rfi_detect_off``, ``top_rfi_detect_44``, ``top_rfi_force``, ``top_rfi_force_nodetect``,
  ``top_rfi_zero``, ``top_rfi_zero_rq``, ``top_rfi_gain``, ``top_rfi_gain_half``,
  ``top_rfi_masked``, ``top_rfi_nosource``, the three ``top_rfi_numpy`` cases and
  ``top_rfi_regs_2x2``). All 16 passed.
* 4x4 top level: ``top_rfi_detect``, ``top_rfi_last_cell``, ``top_rfi_last_cell_dead``,
  ``top_rfi_commit_modes``, ``top_rfi_reset``, ``top_rfi_table_race``, ``top_rfi_regs`` and
  ``top_rfi_counters_irq``. All 8 passed. The target tests of the RFI release,
  ``top_rfi_latency`` and the tests that came in later (``top_rfi_latency_s8``,
  ``top_rfi_latency_s16``, ``top_rfi_random`` and ``top_rfi_random_2x2``) were not run.

No RFI unit had a row in the exclusion table at that commit, so each figure is the same with
and without it. Lines per unit:

===========  ================  ================  ================  ================
Unit         Unit benches      2x2 RFI tests     4x4 RFI tests     All 45 merged
===========  ================  ================  ================  ================
euf_rfi      100.0% (153/153)  100.0% (153/153)  100.0% (153/153)  100.0% (153/153)
euf_requant  100.0% (42/42)    100.0% (42/42)    100.0% (42/42)    100.0% (42/42)
euf_ejc      100.0% (216/216)  100.0% (216/216)  100.0% (216/216)  100.0% (216/216)
euf_seq      98.6% (140/142)   100.0% (142/142)  100.0% (142/142)  100.0% (142/142)
euf_csr      not built         88.9% (185/208)   88.9% (185/208)   88.9% (185/208)
euf_tgt      not built         93.0% (106/114)   95.6% (109/114)   95.6% (109/114)
euf_pwr      not built         100.0% (10/10)    100.0% (10/10)    100.0% (10/10)
euf_tile     not built         100.0% (5/5)      100.0% (5/5)      100.0% (5/5)
===========  ================  ================  ================  ================

Branches per unit:

===========  ==============  =============  ==============  ==============
Unit         Unit benches    2x2 RFI tests  4x4 RFI tests   All 45 merged
===========  ==============  =============  ==============  ==============
euf_rfi      100.0% (62/62)  98.4% (61/62)  98.4% (61/62)   100.0% (62/62)
euf_requant  100.0% (26/26)  92.3% (24/26)  92.3% (24/26)   100.0% (26/26)
euf_ejc      100.0% (80/80)  97.5% (78/80)  100.0% (80/80)  100.0% (80/80)
euf_seq      100.0% (46/46)  95.7% (44/46)  95.7% (44/46)   100.0% (46/46)
euf_csr      not built       90.0% (54/60)  91.7% (55/60)   91.7% (55/60)
euf_tgt      not built       91.7% (22/24)  95.8% (23/24)   95.8% (23/24)
euf_pwr      not built       100.0% (4/4)   100.0% (4/4)    100.0% (4/4)
euf_tile     not built       100.0% (2/2)   100.0% (2/2)    100.0% (2/2)
===========  ==============  =============  ==============  ==============

On that RTL the unit benches alone reach every line and branch of ``euf_rfi`` and
``euf_requant``. The branches that the top-level tests leave in these two units are hold arms
under backpressure and the accumulator read of a block beyond the round, which the top-level
RFI tests do not drive. The two lines of ``euf_seq`` that its bench leaves
are the requantized arm of the beat register (``emt_rq``), which the rq tests reach. The
figures of ``euf_csr`` and ``euf_tgt`` are those of the RFI tests alone and say nothing of the
whole suite, which also holds the register and counter tests of the release before.

The timing changes of ``euf_rfi``, ``euf_requant`` and ``euf_seq`` (one-hot accumulator add
with a registered allocation clear, a carry-save rounding bias, and the egress register enabled
by the port's room) came in after these runs. On that RTL (integration commit 1394cf3) we ran
the unit subset again with ``make coverage COV_JOBS=2``, and all 21 tests passed.

============  ================  ==============  =======================
Unit          Lines             Branches        Branches, exclusions
============  ================  ==============  =======================
euf_rfi       100.0% (166/166)  98.6% (69/70)   100.0% (69/69)
euf_requant   100.0% (50/50)    100.0% (28/28)  100.0% (28/28)
euf_ejc       100.0% (216/216)  100.0% (80/80)  100.0% (80/80)
euf_seq       98.6% (144/146)   100.0% (50/50)  100.0% (50/50)
============  ================  ==============  =======================

The one branch left in ``euf_rfi`` is the add that meets the registered clear of its entry,
which has a row in the exclusion table. The two lines left in ``euf_seq`` are again its
requantized arm.

On the same RTL we also ran the 16 tests of the 2x2 subset again, with ``top_rfi_random_2x2``
added, and all 17 passed. They reach 100.0% of the lines of ``euf_rfi`` (166), ``euf_requant``
(50), ``euf_ejc`` (216) and ``euf_seq`` (146), and of the branches 98.6% of ``euf_rfi`` with the
exclusion (68 of 69), 100.0% of ``euf_requant`` (28), 98.8% of ``euf_ejc`` (79 of 80) and
98.0% of ``euf_seq`` (49 of 50). No run from reset reached the excluded branch. ``make fcov``
over these 17 logs hit 13 of the 17 ``top_rfi`` bins. ``top_rfi_random_2x2`` hit
``table_write_meets_release`` twice, on other entries. The three release windows of an
RFI_ENTRY write and ``table_write_meets_release_same_entry`` were missed, as only the 4x4
``top_rfi_table_race`` aims writes at releases. The 4x4 subset was not run on this RTL.

Every one of these runs of ``make coverage`` exits with an error, as a subset is expected to. In
the unit run the two staging rows of the exclusion table match no point, because the staging is
not built. In the top-level runs and the merge, units outside the RFI feature stay under 90% on
these tests alone (``euf_ing`` branches, ``euf_stg`` lines and branches, ``euf_csr`` lines, and
in the 2x2 run ``euf_rtr``).

Run on commit b465062
~~~~~~~~~~~~~~~~~~~~~

The README's figures now come from ``make coverage`` on the RTL of commit b465062, run in an
export of that commit so that later edits of the tree could not reach it. The machine was shared
with synthesis, layout, proofs and other simulations (load average 17 to 63 on 8 cores), and
every test of the suite ran, in two parts:

* ``COV_JOBS=3``, with a fourth job slot added to the running pool after 23 minutes: the unit
  benches, both smoke builds and every 2x2 top-level test, 151 tests, from 23:50 to 01:05. The compile of the 4x4 bench had reached 32 of its 336 C++ files
  after about 30 minutes on one job slot, and we stopped it so that the 2x2 runs could have the
  slot, which left its 61 tests without a build.
* ``COV_JOBS=4`` with ``COV_ONLY`` naming those 61 tests, from 01:06 to 02:08. The compile
  reused the 32 files and took 15 minutes, and each passing run took 1.5 to 7 minutes.

``make coverage-report`` then merged both parts: 205 of the 212 runs passed, and 7 failed, all
on the same assertion (below). With the exclusion table every unit reaches 100% of its lines and
branches. Before the row of the tile target's counter read was added, ``euf_tgt`` had 99.1% of
its lines (113 of 114), and that default arm was the only point left. The 150 passing runs of
the first part alone gave the same table, so the 4x4 tests reach no point that the unit benches
and the 2x2 tests miss. The three excluded branches of the staging view and the excluded branch
of the RFI accumulator were reached only by runs from a random start state, and no run from
reset reached an excluded point. ``make coverage-report`` exits with an error because of the 7
failed runs.

===========  ================  ================  ======================  =========================
Unit         Lines             Branches          Lines, with exclusions  Branches, with exclusions
===========  ================  ================  ======================  =========================
euf_ing      100.0% (237/237)  100.0% (78/78)    100.0% (237/237)        100.0% (78/78)
euf_stg      99.5% (415/417)   100.0% (188/188)  100.0% (415/415)        100.0% (185/185)
euf_inj      100.0% (239/239)  100.0% (102/102)  100.0% (239/239)        100.0% (102/102)
euf_rtr      100.0% (210/210)  100.0% (82/82)    100.0% (210/210)        100.0% (82/82)
euf_ntf      100.0% (12/12)    100.0% (2/2)      100.0% (12/12)          100.0% (2/2)
euf_ejc      100.0% (213/213)  100.0% (78/78)    100.0% (213/213)        100.0% (78/78)
euf_seq      100.0% (151/151)  100.0% (62/62)    100.0% (151/151)        100.0% (62/62)
euf_mode     100.0% (133/133)  100.0% (40/40)    100.0% (133/133)        100.0% (40/40)
euf_rfi      100.0% (153/153)  100.0% (62/62)    100.0% (153/153)        100.0% (61/61)
euf_requant  100.0% (48/48)    100.0% (28/28)    100.0% (48/48)          100.0% (28/28)
euf_pwr      100.0% (10/10)    100.0% (4/4)      100.0% (10/10)          100.0% (4/4)
euf_csr      100.0% (208/208)  100.0% (60/60)    100.0% (208/208)        100.0% (60/60)
euf_tgt      99.1% (113/114)   100.0% (24/24)    100.0% (113/113)        100.0% (24/24)
euf_tile     100.0% (5/5)      100.0% (2/2)      100.0% (5/5)            100.0% (2/2)
euf_top      100.0% (3/3)      no points         100.0% (3/3)            no points
common       100.0% (62/62)    100.0% (28/28)    100.0% (62/62)          100.0% (28/28)
===========  ================  ================  ======================  =========================

The 7 failed runs are ``top_reset`` (2x2) and the 4x4 tests ``top_rfi_reset``,
``top_sched_reset_short``, ``top_rfi_target2``, ``top_rfi_latency``, ``top_rfi_latency_s8`` and
``top_rfi_latency_s16``. Each stops on the top checker's ``a_pready_low_in_reset`` at a reset
under traffic, and ``top_reset`` and ``top_rfi_reset`` fail in the simulator as well, so this
is not a matter of Verilator. At the first rising edge that samples ``rst_n`` low, the
registered gate of commit b465062 (``ports_open_reg``) still holds its value from the edge
before, so ``s_axis_tready`` of every port and ``s_apb_pready`` are high at that edge, which
the top checker of that commit did not allow. That commit closes the ports one cycle later on
purpose, so that no output follows an input in the same cycle, and the interface
specification (section Reset), the top checker and the reset tests were brought to the new
cycles in the commits after it (Design review, row T-1). On the merged RTL ``top_reset`` and
``top_rfi_reset`` pass.
``top_sched_reset`` passes in the simulator on that RTL and in
Verilator. Apart from these three and top_rfi_write_windows_2x2, no test was run in the
simulator on that RTL.

``make fcov FCOV_LOGS=build/coverage/tests TIER=regress`` with ``FCOV_TESTS`` naming the 205
passing tests read 99 bins and hit 97. Six bins of ``top_mode`` were missing from it, because
the cover module printed their egress count from a ``?:`` of two string literals, which
Verilator prints as ``egr P`` with a space, and ``make fcov`` skipped those lines. The cover
module now takes the name from a string function (checked in the simulator on
top_rfi_write_windows_2x2 and in a small Verilator case), and ``make fcov`` now fails on such a
line. The logs were not made again. The two bins missed are ``release_in_write_pready_cycle``
and ``table_write_meets_release_same_entry``, which only top_rfi_write_windows_2x2 hits, and it
was added after the export.

Formal proofs
-------------

``make formal`` runs the 84 job files of ``dv/formal`` in parallel, one per core at most or
``FORMAL_JOBS`` at once, starting each job as soon as a slot is free, and passes only if each
job ends PASS. An undecided proof, an error or a job that runs past
``FORMAL_TIMEOUT`` (1,800 s by default) fails. A bounded job must state its depth on a
``# bounded:`` line of its file and passes only as a completed check of that depth. The
results go to ``build/formal/results.tsv``.

``make formal`` was not run as a whole on the RTL of commit b8085cc. The last full run, on the
RTL of release 1.1 before the timing fixes, took 4,569 s with three jobs at once
(``FORMAL_JOBS=3``), and 40 of its 43 jobs passed. The two tables below give the last result of
each job since then. Every job in them ran through ``dv/formal/run.sh``, two jobs at once on
cores shared with other work.

The jobs that read the router or the ingress last ran on the RTL of commit b8085cc, with order
and fork_rtr10_flits run together after the others.

============================================  ==========  ==========================================
Jobs                                          Time        Result
============================================  ==========  ==========================================
sample_rtr00, 01, 10, 11                      136-217 s   PASS, proved unbounded
credits_rtr00 to 11, flits and links (8)      24-110 s    PASS, proved unbounded
credits_rsp, sample_ing                       3 s, 4 s    PASS, proved unbounded
order                                         325 s       PASS, proved unbounded
fork_rtr10_flits                              489 s       PASS, bounded to 10 cycles
============================================  ==========  ==========================================

None of these jobs asserts the SA-I hold or the SA-O ranks. The router checker's
``a_hold_cell_open`` and ``a_pick_rank`` and the arbiter checker's ``a_rank_code`` and
``a_rank_order`` check them in every router bench and top-level test, and the job sa_rtr00
proves them on the router at (0, 0) (section Switch allocation of the router).

The cover job fork_rtr10_reach (``dv/formal/cover``) last ran on the RTL of commit bb2db86,
where it reached both its cover points.

Every other job of ``make formal`` but two last ran on the RTL of commit 0d343ec.

============================================  ==============  ==========================================
Jobs                                          Time            Result
============================================  ==============  ==========================================
credits_inj0 to 3, credits_tgt0 to 3          2-6 s           PASS, proved unbounded
sample_inj0 to 3                              64-77 s         PASS, proved unbounded
52 other jobs                                 up to 1,205 s   PASS (keep_ejc bounded to 24 cycles)
sample_once_vc_live_region                    298 s           FAIL, undecided when stopped by hand
============================================  ==============  ==========================================

The 52 other jobs include sample_once_live (1,205 s) and sample_seq (667 s). The two jobs not
run on that RTL are sample_once_vc_other_cell and sample_once_tail_live_region, whose last runs
were on older RTL (section Sample once by unit contracts). The other jobs of
``dv/formal/cover`` and the job of ``dv/formal/long`` were not run on it either.

Every job proves properties of ``euf_top`` at 2x2 with 8 KB staging (``STG_BYTES`` = 8192,
the smallest the specification allows), 1,024 channels and 256-bit flits, with the RAMs as
their simulation models. The harness ``dv/formal/euf_formal_top.sv`` wraps the array, and a
job adds its own properties to it with a define. The proof flow takes immediate assertions
only, so each property is written over the design and over counters and registers of the
harness. Its concurrent twin in ``dv/checkers`` is bound into every top-level test, at 2x2 and
at 4x4. The sample and drain jobs have harnesses of their own: the drain jobs prove their
property on one tile's egress side, and the sample jobs one unit each (section Proofs of
samples and of the drain bound).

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

credits (``dv/formal/credits_*.sby``)
  Credits and flits on every link of the 2x2 array, proved unit by unit with link contracts
  at FLIT_W = 64 (section Credits and flits by unit). The property of the whole array
  stands, and these jobs replace the earlier whole-array job, which did not decide.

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
order    proved unbounded by k-induction at 6 steps  325 s (RTL   ``a_same_vector``,
         (3 cycles)                                  of commit    ``a_vector_is_or``,
                                                     b8085cc)     ``a_same_cfg``,
                                                                  ``a_same_round``,
                                                                  ``a_same_phase``
=======  ==========================================  ===========  ====================

The order job uses the Yices engine of smtbmc.

The twins are in the bound top checker (``dv/checkers/euf_top_chk.sv``), which every
``tb_top`` test loads at 2x2 and at 4x4: ``a_credit_conserved`` of ``euf_link_chk`` on every
mesh link and, in ``gen_local``, on the injector and local output links; ``a_flits_counted`` of
``euf_flit_count_chk`` on the same links; ``a_la_then_flit`` and ``a_flit_after_la`` of
``euf_link_chk``; ``a_inj_cell_credits``; ``a_same_vector`` (the vector each tile takes at the
decision edge) with ``a_vector_is_or``; ``a_same_cfg``; ``a_same_round``; ``a_same_phase``.
The top checker also asserts ``a_edge_silent``, that no flit or lookahead leaves the mesh
edge, which the router jobs prove for the 2x2 build as ``edge_silent``. The link contracts of
the credit jobs run as ``euf_link_contract_chk`` in the same tests (section Credits and flits
by unit).

The proofs leave these open.

* Only the 2x2 array with 8 KB staging and 256-bit flits is proved by the order job, and the
  credit jobs prove the units of that array at FLIT_W = 64. The 4x4 array runs the twins in
  simulation only.
* The properties say nothing about payload data, sample placement or masks, which the
  reference model checks in simulation.
* ``test_en`` is held low in the order job, so it does not cover the forced-open clock
  gates. The router jobs hold it high instead (section Credits and flits by unit).
* Once mapped, the six-entry VC buffers have read multiplexers that can address a missing
  entry. The proof takes any value there, which only adds behaviour. The injector's cell queue
  no longer can, because its tables are read through four-entry views whose last entry repeats
  entry 2, and ``a_queue_index_range`` of ``euf_inj_chk`` asserts in every test that no queue
  pointer reaches 3.


Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``make formal-mutants`` applies each row of ``dv/formal/mutants.tsv`` to its own copy of the
tree in ``build/formal_mutants`` and runs the row's job there as a bounded check of the row's
depth. A row passes only if the job fails on an assertion, and its line in the results lists
every assertion that failed, since a job whose engine for bounded checks goes on past a failed
assertion (drain_seq) can fail several. These are deliberate test bugs and never part of the
product.

=====  =======  ======================  ============================================  =====================
Bug    Job      File                    Fault                                         Caught by
=====  =======  ======================  ============================================  =====================
FM2    order    ``euf_ntf.v``           the notification node drops its south         ``node_near`` at
                                        neighbour from the merge                      tiles 0 and 1, step
                                                                                      17 (cycle 8)
=====  =======  ======================  ============================================  =====================

FM2 ran as a bounded check of 40 steps (20 cycles) in ``make formal-mutants``, which took
1,241 s on this machine with other jobs running. It is caught first by a helper, since the
nodes of tiles 0 and 1 miss the bits of tiles 2 and 3 in phase 2, before the decision phase
of that window. The deliberate test bugs of the credit jobs are listed with those jobs
(section Credits and flits by unit).

Credits and flits by unit
-------------------------

The credit property of the array is that on every link, for every VC of both networks, the
sender's credit count, the lookahead and the flit on the link, the credit on the return wire
and the receiver's occupancy add up to the VC depth (6 on VN0, 2 on VN1), and that no flit is
created, lost or duplicated. We prove it by units. Each unit of the 2x2 build runs alone, its
inputs take the contract of the unit that drives them as assumptions, and its outputs prove
the contract that its neighbours assume. The jobs use FLIT_W = 64, the narrowest flit the
specification allows, since the credit logic reads only the control bits and the destination.

Link contract
~~~~~~~~~~~~~

``dv/formal/euf_fml_link_contract.sv`` watches one link. Its monitor counts, per VC, the flits
received less the credits returned (``owed``), and it keeps the open packet and its
destination per VN0 VC and the last lookahead. The contract is stated on the link signals and
this monitor only, so both ends of a link check the same thing.

Sender side, asserted by the sender and assumed by the receiver:

* ``link_in_budget``: owed plus the flit and lookahead on the link never exceed the depth, and
  a VC that the link does not carry stays idle.
* ``link_flit_after_la``: a flit follows every lookahead one cycle later, on its VN and VC and
  with its head flag, and no flit comes without one.
* ``link_head_on_free_vc``: a VN0 head lookahead comes only when its VC owes nothing and has no
  flit on the link.
* ``link_framed``: on a VN0 VC a head opens a packet and a tail closes it, and a VN1 flit is a
  head and a tail.
* ``link_payload_la_kept``: a VN0 payload lookahead carries its packet's destination.
* ``link_head_dest_of_la``: a head flit carries its lookahead's destination.
* ``link_la_on_route``: a lookahead's port is the XY route of its destination at the receiving
  router (the local port for the tile sinks), and the destination is a tile of the array.
* ``link_send_quiet_after_reset``: no lookahead or flit in the cycle after a reset edge.

Receiver side, asserted by the receiver and assumed by the sender:

* ``link_credit_for_flit``: a credit is returned only for a flit received earlier or arriving
  in the same cycle, since a tile sink may return a VN1 response's credit at once.
* ``link_recv_quiet_after_reset``: no credit in the cycle after a reset edge.

Each unit also ties its own state to the monitor. At a sender, ``sender_count``: the credit
count equals the depth less owed, less the lookahead and the flit on the link. At a receiver,
``receiver_occupancy``: the occupancy plus the credit on the wire equals owed (the ejector has
no buffer, so there its credit equals owed).

Jobs
~~~~

=========================  ==========================  ====================================  ==================================
Job                        Unit                        Proves                                Assumes
=========================  ==========================  ====================================  ==================================
``credits_inj<t>``         ``euf_inj``, tile t         sender side and ``sender_count`` on   receiver side of the local input;
                                                       the local input link                  staging read protocol; VN1
                                                                                             destinations inside the array
``credits_ejc<t>``         ``euf_ejc``, tile t         receiver side and                     sender side of the local output,
                                                       ``receiver_occupancy`` on the VN0     VN0 only
                                                       VCs of the local output
``credits_tgt<t>``         ``euf_tgt``, tile t         receiver side and                     sender side of the local output,
                                                       ``receiver_occupancy`` on VN1 VC0     VN1 VC0 only
                                                       of the local output
``credits_rtr<xy>_links``  ``euf_rtr`` at (x, y)       receiver side and                     sender side at every input link,
                                                       ``receiver_occupancy`` at every       receiver side at every output link
                                                       input link, sender side and
                                                       ``sender_count`` at every output
                                                       link, ``edge_silent``, helpers
``credits_rtr<xy>_flits``  ``euf_rtr`` at (x, y)       ``flits_conserved``: per input and    sender side at every input link,
                                                       VN, the flits of that input held in   receiver side at every output link;
                                                       the router (its buffers, its buffer   from the links job
                                                       read register, and the output         ``receiver_occupancy``,
                                                       registers its flits crossed into)     ``pick_not_empty``,
                                                       change in every cycle by the flits    ``switch_one_source``,
                                                       that arrived at the input less its    ``switch_read_granted``,
                                                       flits on the output links;            ``switch_bypass_granted`` and
                                                       ``flits_none_after_reset``;           ``bypass_into_empty``
                                                       ``flits_out_sourced``: every flit on
                                                       an output link crossed from exactly
                                                       one input
``credits_csr``            ``euf_csr``                 receiver side and                     sender side of the local output
                                                       ``receiver_occupancy`` on VN1 VC1     of tile 0, VN1 VC1 only; the
                                                       of the local output of tile 0         reset of tile 0
``credits_rsp``            the local output split of   ``rsp_split`` and                     sender side of the local output of
                           every tile, and the         ``rsp_credit_routed`` at every tile;  tiles 1 to 3, VN1 VC1 only; reset
                           response port of tiles 1    receiver side,                        low in the first three cycles
                           to 3 in ``euf_top``         ``receiver_occupancy`` and
                                                       ``rsp_credit_per_flit`` on VN1 VC1
                                                       of the local output of tiles 1 to 3
=========================  ==========================  ====================================  ==================================

There are 22 jobs: t is 0 to 3 and (x, y) each corner of the 2x2 mesh. An edge port of a
router is tied off as in the array, and ``edge_silent`` proves that no lookahead or flit
leaves towards the edge. The router jobs open the input buffers' clock gate (``test_en``
high, ``dv/formal/euf_cg_open.v``) so that they run on one clock, and ``gate_transparent``
proves that every buffer write, read and reset falls in a cycle whose gate enable is high,
so the gated clock would have reached the buffers whenever they change. The injector,
ejector and target jobs see every clock edge.

The response sink job ``credits_rsp`` reads the whole 2x2 array (FLIT_W = 64, 8 KB staging)
with every unit read as a black box and cut to free outputs, so only the glue of ``euf_top``
and ``euf_tile`` and the reset pipes remain, and the router's local output is constrained by
the sender side of its contract alone. At every tile it proves that a VN1 VC1 flit on the local
output reaches the tile's response port with its control bits and packet while neither the
ejector nor the target sees it (``rsp_split``), and that the port's credit is the credit of
the local output's VN1 VC1 (``rsp_credit_routed``). At tiles 1 to 3 the response port is a wire
of the top level that takes every response and returns its credit in the arrival cycle. There
the job proves the receiver side of the contract, ``rsp_credit_per_flit`` (a credit with every
response and in no other cycle) and ``receiver_occupancy`` (the port never owes a credit, so
it always has room for what its credits allow). A response that reaches tiles 1 to 3 has no
consumer and is dropped with its credit, as the top level intends. Targets address their
responses to the requester's tile, which is the control block's tile 0, but no job proves that
no response is addressed to tiles 1 to 3. The twins ``a_rsp_split``, ``a_rsp_credit_routed``,
``a_rsp_credit_per_flit`` and ``a_rsp_no_debt`` are in ``euf_mesh_contract_chk``
(``dv/checkers/euf_link_contract_chk.sv``), which every top-level test binds into ``euf_top``.
``smoke_2x2`` and ``top_e2e_2x2`` pass with them. With the fault of FC21 (below) in a scratch
copy of the tree, ``smoke_2x2`` failed ``a_rsp_split`` 18 times, and ``a_link_in_budget`` of
the local link as well. The job was run alone through ``dv/formal/run.sh`` on this machine
beside other work.

The chain of contracts
~~~~~~~~~~~~~~~~~~~~~~

Every assumption of a link contract is proved by the unit at the other end of that link:

* A mesh link from router A to router B: A's links job proves the sender side, B's links job
  the receiver side.
* The local input: the injector job of the tile proves the sender side, the router's links
  job the receiver side.
* The local output: the router's links job proves the sender side. The ejector job proves the
  receiver side for VN0 and the target job for VN1 VC0. VN1 VC1 ends at the control block in
  tile 0, whose job ``credits_csr`` proves its receiver side, and at the top level's return of
  stray responses in tiles 1 to 3. That return is a wire that gives back the credit in the
  cycle the flit arrives, so it owes nothing. No job proves it, and ``euf_tile_contract_chk``
  checks it in every top-level test.
* The helpers that the flits jobs assume are proved by the links job of the same router and
  asserted as concurrent twins in ``euf_rtr_chk`` (section Helpers).

The contracts compose into the array property. On a link, the sender proves that its count
equals the depth less owed, the lookahead and the flit, and the receiver proves that its
occupancy and credit equal owed. Both read the same monitor, which is a function of the link
alone, so the sum of count, lookahead, flit, credit and occupancy is the depth. No flit is
created, lost or duplicated on a link, because the sender's count drops by one for each
lookahead and each lookahead has exactly one flit behind it. In a router, each output register
remembers the input its flit crossed from (a register of the harness), and per input and VN
the flits of that input held in the router are none after reset and change in every cycle
by the flits that arrived at the input less its flits on the output links. By induction over
the cycles they are always the flits that arrived less the flits that left. Every flit on an
output link crossed from exactly one input (``flits_out_sourced``), so the sum over the inputs
is the count of the whole router: the flits held equal the flits in less the flits out. No
job asserts that sum itself, and ``a_flits_conserved`` of ``euf_rtr_chk`` checks it in every
test. This counts flits per input and VN and does not follow a single flit, so a fault that lost one
flit of an input and created another of the same input and VN in the same cycle would pass
it. The composition is sound over time
because every contract is a safety property of the present cycle, and both sides of every
link are registers, so no contract depends on another in the same cycle. A unit that has
kept its guarantees up to a cycle keeps them in that cycle as long as its neighbours kept
theirs up to the cycle before, which is what the induction of each job shows.

The unit jobs take a few things from the tile, and ``euf_tile_contract_chk`` asserts each of
them in every top-level test:

* ``a_inj_clocked`` and ``a_ejc_clocked``: the injector and ejector, behind clock gates, get
  every edge that carries link traffic, a staging response, a VN1 offer or reset, so every
  unit of a link sees the same edges and the same reset.
* ``a_staging_answers_read`` and ``a_staging_second_word``: the staging answers each read
  once and in order, a hit as a first word and a last word in the next cycle, a miss as one
  beat marked last.
* ``a_v1_req_in_array`` and ``a_v1_rsp_in_array``: VN1 requests and responses offered to the
  injector address tiles of the array.

The control block job takes one reset with tile 0, and ``a_csr_reset_shared`` of
``euf_mesh_contract_chk`` asserts it in every top-level test.

Every contract assertion also runs in simulation as concurrent SVA in
``dv/checkers/euf_link_contract_chk.sv``: ``euf_mesh_contract_chk`` on every mesh link and
``euf_tile_contract_chk`` on both local links of every tile, bound into ``euf_top`` and
``euf_tile``. The checks start in the second cycle of the first reset, because the units
behind clock gates start unknown until then. The smoke and ``tb_top`` benches load the file
at 2x2 and at 4x4.

Helpers
~~~~~~~

The router links job needs helpers, each an assertion of that job. The ones taken over from
the earlier whole-array job are the switch pipeline, the requests against credits, the
routes of VN0 VCs, the held VCs and the VC fronts. New ones: both pointers of the six-entry
buffers inside the buffer with the count between them (``fifo_pointers``) and the same for the
VN1 buffers, only the front entry a head and only the last a tail, which it is once the
packet has closed upstream (``entry_not_head``, ``entry_not_tail``, ``entry_last_tail``), an
open upstream packet held or buffered with its destination (``open_held``, ``open_dest``), an
output VN0 VC allocated exactly when one input VC holds it (``owner_unique``,
``owner_of_alloc``), the output VCs held while the downstream packet is open
(``out_held_open``), a bypass flit finding its VC empty and its packet holding the bypass VC
(``bypass_into_empty``, ``bypass_vc_held``, ``bypass_dest_of_la``), and the routes of VN1
entries and requests. The injector job has the queue helpers of the earlier job and, new,
the reads in flight in queue order (``awaiting_in_order``, ``reads_counted``), launched
entries only in progress or staged (``sent_in_flight``), and the decision stage matching the
lookahead (``stage_matches_la``, ``cell_open``). The contract module asserts four monitor
helpers on either side (``monitor_owed_bound``, ``monitor_head_after_free``,
``monitor_la_last_on_route``, ``monitor_la_last_kept``).

Besides the harness's ``boot_in_reset`` (no step starts before the first reset), the flits jobs
take six of the links job's assertions as assumptions and no other: ``receiver_occupancy``,
``pick_not_empty`` (SA-I never picks an empty VC), ``switch_one_source``,
``switch_read_granted`` and ``switch_bypass_granted`` (each crossbar select has one source, and
each buffer read and each bypass flag exactly one select) and ``bypass_into_empty``. Each runs
in every top-level and router test as a concurrent twin in ``dv/checkers/euf_rtr_chk.sv``:
``a_occupancy``, ``a_pick_not_empty``, ``a_switch_one_source``, ``a_switch_read_granted``,
``a_switch_bypass_granted`` and ``a_bypass_into_empty``. The same checker holds the twins of
the flits jobs' own properties, ``a_flits_by_input`` and ``a_flits_out_sourced``, and the count
of the whole router, ``a_flits_conserved``.

Results
~~~~~~~

We ran the jobs through ``dv/formal/run.sh``, the script of ``make formal``, one job at a
time (``FORMAL_JOBS=1``), on this machine while other work kept it loaded (a load of 40 to
50, and 30 to 35 for the flits, links and control block runs of this release, each pinned to
one core). Reading and preparing a router takes about one to two minutes of its time. The
flits jobs use the Bitwuzla engine of smtbmc and every other job the Yices engine. In
``make formal`` a job fails if undecided or past ``FORMAL_TIMEOUT``.

==========================  ====================================================  ==========
Job                         Result                                                Time
==========================  ====================================================  ==========
``credits_rtr00_links``     proved unbounded by k-induction at depth 2 (cycles)   254 s
``credits_rtr10_links``     proved unbounded by k-induction at depth 2            228 s
``credits_rtr01_links``     proved unbounded by k-induction at depth 2            225 s
``credits_rtr11_links``     proved unbounded by k-induction at depth 2            254 s
``credits_rtr00_flits``     proved unbounded by k-induction at depth 2            82 s
``credits_rtr10_flits``     proved unbounded by k-induction at depth 2            78 s
``credits_rtr01_flits``     proved unbounded by k-induction at depth 2            86 s
``credits_rtr11_flits``     proved unbounded by k-induction at depth 2            80 s
``credits_inj0`` to ``3``   proved unbounded by k-induction at depth 8            6 to 8 s
``credits_ejc0`` to ``3``   proved unbounded by k-induction at depth 4            3 to 4 s
``credits_tgt0`` to ``3``   proved unbounded by k-induction at depth 4            3 s
``credits_csr``             proved unbounded by k-induction at depth 4            3 s
``credits_rsp``             proved unbounded by k-induction at depth 4            4 s
==========================  ====================================================  ==========

The flits jobs first counted flits per VN over the whole router, with every assertion of the
links job taken as an assumption. With Yices the induction step did not decide in over six
minutes. With Bitwuzla the same form was proved in 136 to 246 s, but once the assumptions were
cut to the six helpers that have simulation twins, it did not decide in six minutes on the
router at (0, 0). The count per input needs only those six helpers, and its induction step
took 13 to 22 s on that router. Each of its sums runs over one input and the five output
registers rather than over the whole router, which we take to be why it is faster. The counts are 5 bits wide, since an input holds at most 18 flits
of one VN (12 buffered, one being read and five in output registers).

We did not run the injector, ejector and target jobs again, since none of the files they read
changed with the flits jobs.

Deliberate test bugs of the credit jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each job has a row in ``dv/formal/mutants.tsv`` (deliberate test bugs, never part of the
product). ``make formal-mutants`` runs every row, and we ran these rows one at a time through
``dv/formal/mutants.sh`` on copies of the table that held only the row.

=====  =======================  ======================  =========================================  ============================
Bug    Job                      File                    Fault                                      Caught by
=====  =======================  ======================  =========================================  ============================
FM1    ``credits_tgt0``         ``euf_tgt.v``           the target returns a request's credit      ``receiver_occupancy``,
                                                        both when the request arrives and when     step 5
                                                        it is popped
FM3    ``credits_rtr00_links``  ``euf_rtr_output.v``    an output keeps its flit valid after the   ``sender_count``, south,
                                                        flit has crossed, so the last flit is      VN1 VC1, step 6
                                                        sent again in every idle cycle
FC11   ``credits_rtr00_flits``  ``euf_rtr_output.v``    as FM3                                     ``flits_out_sourced``,
                                                                                                   east, step 6
FC12   ``credits_rtr10_links``  ``euf_rtr_input.v``     an input returns no credit for a flit      ``receiver_occupancy``,
                                                        that takes the bypass                      south input, step 5
FC13   ``credits_rtr10_flits``  ``euf_rtr_output.v``    as FM3                                     ``flits_out_sourced``,
                                                                                                   local, step 6
FC14   ``credits_rtr01_links``  ``euf_rtr_input.v``     as FC12                                    ``receiver_occupancy``,
                                                                                                   east input, step 5
FC15   ``credits_rtr01_flits``  ``euf_rtr_output.v``    as FM3                                     ``flits_out_sourced``,
                                                                                                   north, step 6
FC16   ``credits_rtr11_links``  ``euf_rtr_input.v``     as FC12                                    ``receiver_occupancy``,
                                                                                                   north input, step 5
FC17   ``credits_rtr11_flits``  ``euf_rtr_output.v``    as FM3                                     ``flits_out_sourced``,
                                                                                                   north, step 6
FC18   ``credits_csr``          ``euf_csr.v``           the control block returns a response's     ``receiver_occupancy``,
                                                        credit only for the response it waits      step 5
                                                        for, so a stray response keeps it
FC19   ``credits_rtr00_flits``  ``euf_rtr_output.v``    an output register flips the VN of its     ``flits_conserved``, east
                                                        flit                                       input, VN0, step 5
FM4    ``credits_inj0``         ``euf_inj.v``           the injector takes a credit and sends its  ``sender_count``, VN1 VC1,
                                                        flit without a lookahead                   step 3
FC1    ``credits_inj1``         ``euf_inj.v``           as FM4                                     ``sender_count``, VN1 VC1,
                                                                                                   step 3
FM5    ``credits_inj0``         ``euf_inj.v``           the injector's lookahead names the other   ``sender_count``, VN1 VC0,
                                                        VC of the flit's network                   step 3
FC2    ``credits_inj2``         ``euf_inj.v``           as FM5                                     ``sender_count``, VN1 VC0,
                                                                                                   step 3
FM6    ``credits_inj0``         ``euf_inj.v``           the injector sends its flit on the other   ``sender_count``, VN1 VC0,
                                                        VC of its lookahead's network              step 4
FC3    ``credits_inj3``         ``euf_inj.v``           as FM6                                     ``sender_count``, VN1 VC0,
                                                                                                   step 4
FC4    ``credits_ejc0``         ``euf_ejc.v``           the ejector returns a VN0 VC0 credit for   ``receiver_occupancy``,
                                                        a flit of either VC                        VC0, step 5
FC5    ``credits_ejc1``         ``euf_ejc.v``           as FC4                                     as FC4
FC6    ``credits_ejc2``         ``euf_ejc.v``           as FC4                                     as FC4
FC7    ``credits_ejc3``         ``euf_ejc.v``           as FC4                                     as FC4
FC8    ``credits_tgt1``         ``euf_tgt.v``           as FM1                                     as FM1
FC9    ``credits_tgt2``         ``euf_tgt.v``           as FM1                                     as FM1
FC10   ``credits_tgt3``         ``euf_tgt.v``           as FM1                                     as FM1
FC20   ``credits_rsp``          ``euf_top.v``           the response port of tiles 1 to 3          ``rsp_credit_per_flit``,
                                                        returns no credit                          tile 3, step 8
FC21   ``credits_rsp``          ``euf_tile.v``          the local output hands a VN1 request to    ``rsp_split``, tile 0,
                                                        the response port as well                  step 0
=====  =======================  ======================  =========================================  ============================

A step is a clock cycle in these jobs. The unit rows run as bounded checks of 12 cycles (8 for
the ejector) and took 3 to 9 s each. The router rows run 8 cycles and took 70 to 90 s each,
most of it reading and preparing the design. For this release we ran the flits rows (FC11,
FC13, FC15, FC17 and FC19) with Bitwuzla, which found each failure in 12 to 14 s of a run of
193 to 320 s, most of the rest writing the trace. We also ran FC18 (2 s) and the links rows
FM3, FC12, FC14 and FC16 (43 to 51 s), each caught by the same assertion at the same step as
before. We did not run the injector, ejector and target rows again. Every row was caught.
The rows of ``credits_rsp`` run as bounded checks of 12 cycles: FC20 was caught in 6 s and FC21
in 2 s, each run alone by ``dv/formal/mutants.sh`` on a copy of the tree holding that row.

Switch allocation of the router
-------------------------------

SA-I holds a VN0 cell once it is picked at a flit that is not its tail. The held VC goes first
at its input, also across cycles in which it has nothing to send, until the place of the cell's
tail is freed (for a forking cell, by the later branch's read). A head of the top class whose
cell still needs a downstream VC goes first at SA-I, ahead of the held cell. SA-O ranks its
requesters with a 5-bit thermometer code. A flit of a cell that holds a downstream VC ranks
11111, and a head ranks {0, class}, where the class is that of its wait from its arrival to its
SA-I pick (4, 8, 16 and 32 cycles) and is zero in its arrival cycle. A VN1 flit ranks 01111, as
a head of the top class. Among equal ranks the round-robin order decides. It moves on at a tail
grant, and at the grant of a VN1 flit only when a head bids at the output.

The job ``dv/formal/sa_rtr00.sby`` proves the hold, the ranks and the progress of a lone head
(table below) on the router at (0, 0) of the 2x2 array, the smallest router of the credit jobs
(three links, FLIT_W = 64, heads of kind 0 and no beamformer output). It reads the harness of
``credits_rtr00_links`` with the define ``EUF_FML_RTR_SA``, which adds
``dv/formal/euf_fml_rtr_sa.svh``, so it takes exactly the assumptions of that job (the sender
side of every input link, the receiver side of every output link, and heads of kind 0). Every
assertion of that harness stays an assertion and is proved again beside the new ones, the flit
counts that the links job leaves to the flits job included.

=====================  ==================================================  =======================
Property               Statement                                           Concurrent twin
=====================  ==================================================  =======================
``hold_cell_open``     while an input holds a cell, the held VC is a VN0   ``a_hold_cell_open``
                       VC that still buffers a flit, or one of its         (``euf_rtr_chk``)
                       branches holds a downstream VC
``rank_code``          at every output, each requester of the SA-O         ``a_rank_code``
                       arbiter has a thermometer rank                      (``euf_rr_arb_chk``)
``rank_order``         no requester of the SA-O arbiter has a rank bit     ``a_rank_order``
                       that its grantee lacks, and the same for the        (``euf_rr_arb_chk``)
                       lookahead arbiter (``la_rank_order``)
``pick_rank``          a VN0 head picked by SA-I in cycle c that arrived   ``a_pick_rank``
                       in cycle a bids from c + 1 with {0, class of        (``euf_rtr_chk``)
                       c - a}, a later flit of its cell with 11111 and a
                       VN1 flit with 01111
``lone_head_granted``  a head that waits without a downstream VC while     ``a_lone_head_granted``
                       its output has a free VN0 VC with all its credits   (``euf_rtr_chk``)
                       is granted in the second cycle at the latest, over
                       the cycles in which nothing else competes for that
                       output or that input
=====================  ==================================================  =======================

In ``lone_head_granted``, nothing competes in a cycle in which the head's input has no flit in
its other VCs and none arriving for them, no other input buffers a flit for the head's output,
and no lookahead bids for that output except one of the head's own VC. A head waits one such
cycle when a lookahead head took a VC of its output in the cycle before, because SA-O then holds
buffered heads for a cycle (``la_took_vc_reg``). The bound is tight: with a bound of one cycle,
a bounded run of the job fails at step 5 on that case. The premise reads the router's VCs and
routes, so the property is a statement about the arbitration logic and not about traffic. Under
competition no bound holds with the link contracts alone, because they limit neither the length
of a packet nor the rate of VN1 flits. A flit of a cell holding the output's other VC outranks
every head, and a VN1 flit every head below the top class. In simulation the router checker's
``a_top_head_passed`` bounds the heads that pass a top-class head (section Test plan, Router
bench), and no job proves that bound.

The induction needs five helpers, each an assertion of the job:

* ``hold_cell_buffered``: a held VC that buffers nothing has a flit of its cell buffered
  earlier (``cell_buf_reg``).
* ``cell_buf_of_open``: a VN0 VC that buffers flits marks its cell as buffered exactly while the
  upstream packet is open.
* ``age_code``: the age classes of every VN0 VC are a thermometer code, so the rank registered
  with a pick is one.
* ``head_wait``: a VN0 VC whose head waits without a downstream VC holds the wait count and the
  age classes that follow from the cycles since the head arrived, which the harness counts up
  to 32.
* ``since_in_range``: that count stays at or below 32. Without it the induction step failed at
  ``head_wait`` on a count that had wrapped past 63.

Before the progress bound was added, we ran the job once without each helper. The induction
step failed at ``hold_cell_open`` without ``hold_cell_buffered``, at ``hold_cell_buffered``
without ``cell_buf_of_open``, and at ``rank_code`` without ``age_code``. A fourth helper, that
the ranks registered with each pick are codes, was not needed and was dropped.

=========  =====  ========  ==========  =========================================  =========
Job        Depth  Time      Memory      Result                                     Test bugs
=========  =====  ========  ==========  =========================================  =========
sa_rtr00   2      224 s     0.23 GB     PASS, proved unbounded by k-induction      FR3 to
                                                                                   FR7
=========  =====  ========  ==========  =========================================  =========

The job ran on the router of commit b59a3b5, on two cores shared with other work (109 s of
CPU). The memory is the peak of the job's processes together.

The twin ``a_lone_head_granted`` in ``dv/checkers/euf_rtr_chk.sv`` leaves out heads of forking
cells, like the job, and counts the output toward BF_TILE as wanted by a forking cell's VC.
With a bound of one cycle it failed twice in rtr_bypass_random, so the premise is met in
simulation. The twin ``a_pick_rank`` also checks the rank toward BF_TILE of the second branch of
a forking cell, which the job never sees. Both pass in the 50 tests of the router and forking
router benches on commit 050b27d but the known failure rtr_queue_mixed_both, which fails on
its own check and on neither assertion.

The proofs leave these open.

* Only the router at (0, 0) without forks is proved. The second branch of a forking cell
  (``alloc1_reg`` in ``hold_cell_open``), the rank of a forking cell toward BF_TILE and the end
  of the hold at the later branch's read never occur in this job, so they rest on the twins in
  the forking router bench and the top-level tests. No such job was set up for the routers at
  (0, 1), (1, 0) and (1, 1) or for the router of BF_TILE.
* The progress bound holds only for a head alone at its output and input, as stated above.
* The job ran on the router of commit b59a3b5. The final router differs from it only at the
  output, in the priority move at VN1 grants, which no property of the job states. No run on
  the final router is recorded here.

Deliberate test bugs of the switch allocation job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are deliberate test bugs, never part of the product. Each is a row of
``dv/formal/mutants.tsv``, which holds its old and new text, and runs as a bounded check of 12
cycles. We ran each row alone through ``dv/formal/mutants.sh`` on a copy of the tree at the
router of commit b59a3b5 holding only that row. FR1 and FR2 left the table because their lines
are gone with the new end of the hold and the class of a head in its arrival cycle, and FR5
and FR6 carry the same faults on the new lines.

=====  ======================  ============================================  ==========================  =====
Bug    File                    Fault                                         Caught by                   Time
=====  ======================  ============================================  ==========================  =====
FR3    ``euf_rr_arb.v``        the arbiter reads each pair's ranks the       ``rank_order``, step 5      108 s
                               wrong way round, so the lower rank goes
                               first
FR4    ``euf_rtr_output.v``    an output reports a free VC to SA-I only      ``lone_head_granted``,      137 s
                               when both its VN0 VCs are free                step 6
FR5    ``euf_rtr_input.v``     the hold ends when a tail's place in the      ``hold_cell_open`` and      159 s
                               other VC of its VN is freed                   ``hold_cell_buffered``,
                                                                             step 7
FR6    ``euf_rtr_input.v``     a cell that holds a downstream VC ranks by    ``pick_rank`` and           61 s
                               its age classes under the top bit instead     ``rank_code``, step 6
                               of all ones
FR7    ``euf_rtr_input.v``     the age classes are registered from the       helper ``head_wait``,       292 s
                               class bounds and not one bound early, as      step 8
                               before the fix of design review row B-9
=====  ======================  ============================================  ==========================  =====

Every row was caught. We also tried a fault that lets the hold keep the input's other VCs from
being picked. The job caught it at ``pick_not_empty`` in step 7, before the progress bound
could fail, so it is not a row.

Proofs of samples and of the drain bound
----------------------------------------

Sample once by unit contracts (``dv/formal/sample_*.sby``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The property "every sample appears exactly once in its place, or is masked" is set up as a
chain of unit contracts rather than checked on the whole array, where a bounded check of the
2x2 array did not get past cycle 58 of the 280 it needed (section Depth, run time and what is
left open). Of the six links, the ingress, staging, router, injector and sequencer links are
proved, and the ejector link is proved but for three of its helper jobs, which are not
decided. The staging's cell part proves at most one hit answer in place, not that the word
is read.
Each link follows one tracked item, chosen by free constants,
through one unit. A job assumes at the unit's inputs what the unit upstream guarantees, and
asserts at its outputs what the unit downstream assumes. Every assumption of a job is also a
concurrent assertion that runs in every top-level test, and an assumption about what a
neighbouring unit drives is meant to be proved by that unit's job. The table of assumptions
below says which ones are.

=========  ===========  =========================================  ===================  ===============
Link       Unit         Contract                                   Job                  Status
=========  ===========  =========================================  ===================  ===============
ingress    ``euf_ing``  a tracked sample goes to its bit in its    ``sample_ing``       proved
                        staging word write, or its group's LATE,
                        or an abort of its frame
staging    ``euf_stg``  a cell write goes to exactly one read in   ``sample_stg``,      read answers
                        its round, a counted drop or a flush;      ``sample_stg_cell``  proved, the
                        every read is answered once, in order                           cell part
                                                                                        proved for at
                                                                                        most one read
injector   ``euf_inj``  a cell read from the staging goes into     ``sample_inj0``      proved at every
                        the flits of its packet, with the head     to ``3``             tile
                        fields that route it
router     ``euf_rtr``  a flit in leaves exactly once on its XY    ``sample_rtr00``     proved at every
                        port, and none is created                  to ``11``            router
ejector    ``euf_ejc``  a flit goes to its ring word and one       ``sample_once``      contract
                        release, or a counted drop, or a masked    and its helper       proved, 3 of
                        zero                                       jobs                 35 helper jobs
                                                                                        not decided
sequencer  ``euf_seq``  a ring word goes to its egress beat and    ``sample_seq``       proved
                        bit position
=========  ===========  =========================================  ===================  ===============

The staging contract names the flush as a third outcome, because the interface specification
(section Staging and lateness) empties the slots on a pointer load or jump without an event.

Every job runs at P = 4 (the 2x2 array) and FLIT_W = 64, the narrowest flit the specification
allows, the staging job with 8 KB (``STG_BYTES`` = 8192, the smallest staging). The sequencer
and ejector jobs run at tile 0 with the ring of 64 cells that every build has, the injector
jobs at each tile and the router jobs at each corner of the mesh. The unit runs on the plain
clock, so a closed clock gate is not modelled (the router jobs hold the buffers' gate open, as
the credit jobs do). Reset is held in the first cycle and is free afterwards, so resets in
traffic are included. Every job is a k-induction proof (smtbmc with yices) and carries helper
invariants, which are assertions of the same job and proved with it. The checkers' assertions
are immediate in the proofs, so the model sees each in its own cycle, and concurrent in
simulation.

Sequencer (``sample_seq``)
  The harness ``euf_fml_sample_seq`` drives ``euf_seq`` from free inputs. Releases are free
  in every field, and the bank read data is a free input, so the tracked word has any value.
  The checker ``euf_seq_track_chk`` fixes a source s, a flit f and a bit b, and picks a
  release with s below the block's source count S. It records the bit that the bank returns
  one cycle after the first granted read of cell base + s, flit f, and asserts:

  * ``a_seq_header``: the block's header beat carries the release's ts, channel, mask, format,
    source and egress codes and the sync word;
  * ``a_seq_place``: beat 1 + t x S x B + s x B + h of that block carries the recorded bit at
    bit b mod 32 when the mask has bit s set, and zero when it is clear (8+8: B = 2, t = f,
    h = b / 32; 4+4: B = 1, t = 2f + b / 32);
  * ``a_seq_read_first``: the word was read before that beat left;
  * ``a_seq_length``: tlast comes with beat 8S and with no other beat of the block;
  * ``a_seq_free_bound``: cells are never freed beyond those released.

  Every egress position is checked against the one ring word that maps to it, and the map is
  one to one, so a word sent twice or to another place fails the check of the position it
  lands in. The helpers tie the checker's block and beat counts to the queue pointers, the
  reader, flit FIFO and emitter positions to one another, and follow the tracked bit through
  the read stage, the FIFO entry, the 4+4 hold register and the two entries of the egress skid
  buffer. The beats in the buffer are the last ones the emitter loaded, so the helpers place
  them from the emitter's position: with the emitter at a header they are the tail of the block
  before, and with the emitter at beat 1 and both entries full the entry at the port holds that
  tail's last beat and the other the new header.

Ejector (``sample_once``)
  The harness ``euf_fml_sample_ejc`` drives ``euf_ejc`` with its bank. Link flits, round
  starts with their configuration, the sequencer's ready, reads and frees are free. Rounds are
  numbered from 0 in start order, and each carries its number as its timestamp and group 0,
  as in the drain jobs, because the ejector takes no decision on either. The checker
  ``euf_ejc_track_chk`` fixes a source, a channel j, a payload flit and a bit, picks a round
  at its start, and computes the ring cell that the cell must take from the allocation order.
  It asserts:

  * ``a_ejc_place``: the release of the block at that cell's base carries the round's ts,
    channel (group, j), format, source and egress codes, and no second release carries them
    while the block is held;
  * ``a_ejc_mask``: its mask bit is set exactly when the cell was counted received, whichever
    of release and count comes first;
  * ``a_ejc_counted``: the cell's tail gives exactly one of the received and late events;
  * ``a_ejc_ring_word``: between the release with the bit set and the free of the cell, every
    granted read of the cell and flit returns the flit's bit one cycle later;
  * ``a_ejc_rel_contiguous``: every release's base follows the previous block.

  The drain timers decide only when a block leaves, so ``block_expired`` is cut to a free
  input (a yosys cutpoint), which only adds behaviour. The bank RAMs are replaced by a
  tracked-word model (``dv/formal/euf_fml_track_ram.v``): each keeps one word, at an address
  that the job script ties to a free constant, and returns a free value at every other
  address. The harness takes that constant equal to the tracked cell's ring position when its
  round starts, which constrains only the proof's own free constant. The helpers cover the
  round table and order queue (as in the drain jobs), the ring layout of the rounds held and
  the used count, the cells under ejection on each VC, the head block registers, the fill
  bits, the tails in the fill pipeline, and where the tracked flit sits: the write stage, the
  tail pipeline, the bank's hold register or its word.

  Since a tail passes three stages before its fill bit is set (``EUF_PD_DEPTH``), the tail
  helpers place every live tail in a held block that is not yet released
  (``h_tail_live_valid``, ``h_tail_live_round``, ``h_tail_live_region``), keep other tails off
  the tracked cell (``h_tail_other_cell``), and follow the tracked tail through the stages
  (``h_tail_trk``, ``h_tail_trk_written``). ``h_vc_trk_cell`` ties a live tracked cell on its VC
  to its ring position. The cells of the rounds held and not yet released are counted as the
  used count less the cells released and not yet freed, and every round behind the head is
  placed by its distance back from the ring head, which no release changes: it has room for
  its cells (``h_entry_room``), lies behind what is left of the head round
  (``h_entry_ahead``), ends at the ring head when it is the last round (``h_entry_last``), and
  lies behind every round ahead of it in the order by that round's cells (``h_entry_order``).

  The ejector link is split into 36 jobs over the same harness, which
  ``dv/formal/sample_once_jobs.py`` writes from one script and a group table. ``sample_once``
  proves four of the five assertions of the checker, and ``sample_once_table`` proves
  ``a_ejc_rel_contiguous`` with the table helpers. Every other job proves one group of helpers,
  most of them one helper each. Each job takes every assertion of the harness that it
  does not prove as an assumption one cycle late (``chformal -delay 1``). So each shows, by
  induction at depth 1, that its group holds in a cycle whenever all the assertions held in the
  cycle before, and its base case shows the group in the first cycle. Together the jobs make the
  whole set an invariant. The generator must list every assertion of the harness in exactly one
  group, since an assertion that no job proves would be assumed unproved.

Router (``sample_rtr<xy>``)
  The harness ``euf_fml_sample_rtr`` runs one router between the link contracts of its
  neighbours, with the same environment, tie-offs and helpers as the credit links jobs
  (section Credits and flits by unit), and every assertion of those is also an assertion
  here. One flit of the run is tracked: the harness sets data bit 51 (``V1_W`` - 1, a bit that
  both networks carry) on the flit that arrives at the input ``trk_port`` (a free constant) in
  the first cycle in which ``trk_pick`` is high, and clears it on every other flit. The router
  reads no payload bit above the destination, so this choice changes no decision of the
  router, and it only names the tracked flit. The checker ``euf_rtr_track_chk`` records at the
  flit's arrival its network, head and tail flags, a free data bit (``trk_bit``) and the XY
  port of its packet's destination (its own for a head or a VN1 flit, the open packet's for a
  VN0 payload flit), and asserts:

  * ``a_rtr_exit_once``: a flit with the mark leaves only while the tracked flit is in the
    router and has not left, on one output, the port of its XY route, with its network, flags
    and tracked bit (a VN1 flit keeps only its ``V1_W`` low bits, so a higher bit is not
    compared there).

  The helper ``trk_held_once`` asserts that while the tracked flit is in the router the mark
  is in exactly one place (a valid buffer entry, a buffer read register that was granted, or an
  output register on the link) and nowhere once it has left. With ``a_rtr_exit_once`` this
  says that the flit is neither lost, duplicated nor created, and that it leaves once on its
  port. The place helpers (``trk_vn0_entry``, ``trk_vn1_entry``, ``trk_read``) tie each place
  to the route, flags and bit, and ``trk_open_dest`` ties the checker's open packets to the
  link monitor's.

Injector (``sample_inj<t>``)
  The harness ``euf_fml_sample_inj`` runs the injector of tile t with the environment of the
  credit injector jobs: the receiver side of the local link, staging answers to open reads in
  order, and VN1 destinations inside the array. Round starts, configurations, the schedule
  table, the staging's hit or miss and its data are free. The checker ``euf_inj_track_chk``
  keeps the round that the tile sends in (from each ``rnd_start`` whose source count includes
  the tile), counts reads, answers, hits and VN0 heads modulo 8, and tracks one read picked by
  ``trk_pick``, with a free payload flit f and bit b. It asserts:

  * ``a_inj_read_round``: every read names the group and timestamp of the round in progress;
  * ``a_inj_read_spacing``: reads keep three idle cycles between them;
  * ``a_inj_head_of_hit``: a VN0 head leaves only for a hit answered earlier and not yet sent,
    so heads leave once per hit, in read order, and a miss sends nothing;
  * ``a_inj_head_fields``: the head of the tracked hit (the one whose place among the hits
    equals the head count) carries the destination of its channel offset j (egress tile
    j mod E, x = tile mod 2 and y = tile / 2 at 2x2), the tile as source, the round number,
    group, j and the format, source and egress codes of the round, and the timestamp where the
    flit has room for it;
  * ``a_inj_payload``: the next four VN0 flits on the head's VC are payload flits, the fourth
    one the tail, and payload flit f carries bit b of half f mod 2 of word f / 2 of the
    staging's answer.

  The helpers tie the counts to the queue (reads open, hits not yet sent against the entries
  answered and not launched, the staged head and the head on the link), keep the answered
  entries in order from the launch pointer, the round registers equal to the checker's, and
  follow the tracked read through its entry (its fields, its place among the reads and hits,
  the payload flits picked, staged and sent, and the tracked payload bit) until its tail has
  left the decision stage. The injector's own helpers of the credit jobs are included.

Ingress (``sample_ing``)
  The harness ``euf_fml_sample_ing`` runs the ingress of tile 0 with every input free: the
  stream (tvalid, tdata and tlast in every cycle), the configurations and the staging pointer.
  The port clock and the unit clock are one clock, as with the unit's gate open. The job has
  no environment assumption. The checker ``euf_ing_track_chk`` follows the port beats through
  the unit's three input stages to the header decision, which it takes from the unit
  (``h_accept``), and keeps its own frame position (channel and beat), lateness judgement and
  expected outputs. It picks a frame by ``trk_pick`` at its header and tracks one sample of it,
  chosen by free constants: antenna a, polarization q, time t, channel c and bit s. At 8+8 the
  sample sits in beat 2t + a / 4 of its channel at bit 16(2(a mod 4) + q) + s, at 4+4 in beat t
  at bit 8(2a + q) + s. It asserts:

  * ``a_ing_write``: a staging write comes exactly one cycle after the fourth beat of a word
    that is not dropped, with the group, timestamp tag, cell and word of the frame position;
  * ``a_ing_announce``: a group is announced exactly one cycle after its first beat is
    decided (unless that beat ends a short frame), with its group number;
  * ``a_ing_late``: LATE comes two cycles after the first beat of a group that is older than
    the pointer, and the rest of that group is dropped;
  * ``a_ing_length`` and ``a_ing_abort``: a short or long frame raises the length error, and
    a short frame or a link timeout in a frame aborts the write in progress;
  * ``a_ing_accept``: an accepted header is a beat outside a frame with the sync word and the
    tile's port number;
  * ``a_ing_sample``: the write that carries the tracked sample's word holds the sample's bit
    at bit 128(beat mod 4) + its bit in the beat;
  * ``a_ing_sample_open``: the tracked sample leaves the open state only with that write, with
    its group's LATE or with an abort of its frame.

  The harness also binds the staging cell checker to the unit's outputs with its reads and
  round starts tied off and ``ENV_ASSERT`` set, so the six word-stream assumptions of the
  staging cell job (``a_env_word_spacing`` to ``a_env_announce_between``) are assertions of
  this job. The header checks themselves (timestamp against the round, gap, duplicate) are the
  unit's decision here and are checked in simulation by the scoreboard and the error tests.
  The helpers tie the checker's stages, frame state, position and lateness to the unit's
  registers, hold the tracked bit in the packing register until its word is written, and tie
  the word stream's history (last word, write spacing, announcement age) to the checker's
  position.

Staging read answers (``sample_stg``)
  The harness ``euf_fml_sample_stg`` runs the staging of tile 0 with every input free, except
  that reads keep three idle cycles between them (``a_env_read_spacing``). The RAM is the
  tracked-word model with its address and data left free, since no check reads the data. It asserts
  ``a_stg_answer``: each read is answered in the second cycle after its request, a hit as a
  first word and a last word in the next cycle and a miss as one beat marked last, and no beat
  comes otherwise.

Staging cells (``sample_stg_cell``)
  The harness ``euf_fml_sample_stg_cell`` runs the staging of tile 0 (8 KB) with the
  tracked-word RAM model, whose kept address is taken equal to the address that the tracked
  word is written to. The inputs are free but for the assumptions of the checker
  ``euf_stg_track_chk``, which describe the ingress word stream and the round starts:

  * ``a_env_word_spacing``: words at least four cycles apart;
  * ``a_env_word_order`` and ``a_env_cell_order``: word 1 right after word 0 of its cell, and a
    cell right after the one before it in its group, with nothing else written between;
  * ``a_env_first_announced``: the first word of a group three cycles after its announcement,
    with no other announcement between;
  * ``a_env_abort_alone``: no abort with a write;
  * ``a_env_announce_between``: an announcement only between groups (after an abort or after
    the last word of a group);
  * ``a_env_start_at_pointer``: a round starts on the group that the pointer held in the cycle
    before;
  * ``a_env_read_spacing``: reads three idle cycles apart.

  The harness adds ``a_env_start_spacing``: no round starts in the cycle after a start. It also
  assumes the pointer rules of the mode unit:

  * ``a_env_ptr_decision``: the pointer moves at most once in eight cycles, as it moves only at
    a decision;
  * ``a_env_ptr_round_hold``: the pointer holds from the cycle after a round start to the
    round's ``rnd_end``;
  * ``a_env_ptr_start_move``: a round start comes with a move of one group, or of one frame to
    group 0, at the last edge, reported as made, and never in the first cycle out of reset;
  * ``a_env_ptr_frame_last``: a frame move at a round start leaves the last group of a frame
    (the group's low five bits all ones);
  * ``a_env_ptr_move_done``: the first move after a round's ``rnd_end`` comes only once each of
    the round's 16 cells has been requested since its start.

  The last stands for the rule that the pointer moves only at a decision with every done bit
  set. A tile's own done bit at the round's last decision needs every cell of the round back
  from the staging (the injector's done term), so every read of the round has been requested by
  then. The pointer move is not an input. The shared include registers the pointer and reports
  one group on, or group 0 of the next frame at T = 4 or T = 8, when the pointer made that move
  at the last edge, and no move otherwise, as the mode unit does for a load. With
  ``cfg_activate`` a move that looks like a step or a frame is reported or not by a free input,
  since an activation at a round boundary can come with a step. The first cycle out of reset
  reports no move. Any other change of the free pointer counts as a load, which is more than
  the mode unit does. The round's slot one-hot is the one-hot of the round group's slot bits,
  as the mode unit registers it.

  The checker tracks one word that the staging takes, picked by ``trk_pick``, and one bit of it
  (a free constant). Once a round of its group has started after the write, it follows every
  read of its cell to its answer, until the same word is taken again. It asserts:

  * ``a_stg_cell_place``: a hit answer to a read of the tracked cell carries the tracked bit, in
    the first beat for word 0 and in the second for word 1;
  * ``a_stg_cell_once``: the tracked cell is answered as a hit at most once.

  The helpers follow the slot table, its registered view and selects, the writer and the
  refill, the freed positions of a release (distinct, one per read, none of them a cell not yet
  read), the write buffer, and the tracked word in its slot's map or its refill's positions, at
  a position no other live cell maps to, in the youngest buffered write to its address or in
  the RAM. For the writer's start term, ``h_at_ptr`` holds ``v_at_ptr_reg`` equal to the match
  of the view of the cycle before with the pointer of the cycle before, and ``h_view_steady``
  holds the view unchanged over the last edge while a first cell is due, unless a release end
  that kept a refill changed its slot at that edge. The start select is the fold of the round's
  slot one-hot, which ``h_select`` follows. For the pointer rules, ``h_round_ptr`` holds the
  pointer one move on from the round's group from the round's start until the first move after
  its end, and ``h_round_release`` holds an open release on the round's group and slot, past
  its ``rnd_end`` only with ``rel_over_reg`` set, with each requested cell read or in the
  lookup stage, and, once the pointer has moved on, in the cycle after that move with every
  read made. So a round never starts on the slot of a release that ended in the cycle before,
  the case that ``h_writer_slot`` failed on. The job proves neither that the word is read
  nor that a lost word is counted, only that it is never read twice or wrong. Drops and flushes
  are left to the scoreboard and the staging tests. The harness and the staging read answer job
  share the staging's free inputs and its instance through two includes
  (``euf_fml_stg_ports.svh`` and ``euf_fml_stg_dut.svh``).

Round start (``round_start``)
  The harness ``euf_fml_round_start`` runs ``euf_mode`` of tile 0 at P = 4 with every input
  free (the notification vector, the staging's barrier bits, commits, halts and the shadow
  configuration) and reset free after the first cycle. It binds the staging cell checker to
  the unit's round start and pointer outputs with its other inputs tied off, and the job keeps
  only ``a_env_start_at_pointer`` of it, turned into an assertion: a round starts on the group
  and timestamp that the pointer held in the cycle before. So the job proves the assumption of
  the staging cell job from the same checker code. The mode checker asserts the same rule in
  every test as ``a_round_at_pointer``.

  The harness also asserts the pointer rules that the staging cell job assumes, on the unit's
  own pointer: at most one move in eight cycles, a hold while ``rnd_run`` is set outside a
  start, a move of one group or one frame at every start, reported by ``ptr_move``, and every
  move in the cycle after a decision with every done bit of the vector set. A helper,
  ``p_ptr_gap``, ties the cycles since the last move to the phase. The job runs its induction at
  depth 12, so that one step spans a whole slot. The frame rule of a start
  (``a_env_ptr_frame_last``) is not proved. With its inputs free the unit fails it: a commit of
  fewer channels can be accepted while the pointer is past the smaller frame, and the next start
  then wraps from that group. In the tile the ingress's START_TS check refuses such a commit,
  which no job proves. The mode checker asserts the rule in every test.

The assumptions of the sample jobs and where each is asserted:

==========================  ============================================  =========================
Assumption (job)            Meaning                                       Proved by, and checked in
                                                                          simulation by
==========================  ============================================  =========================
``a_env_rel_contiguous``    each release's base is the previous base      ``a_ejc_rel_contiguous``
(sample_seq)                plus its source count, from 0 after reset     (sample_once); both
                                                                          bound in every test
``a_env_ring_word_kept``    a later read of the tracked word before its   ``a_ejc_ring_word``
(sample_seq)                free returns the same bit                     (sample_once)
``a_env_free_bound``        the sequencer frees no more cells than were   ``a_seq_free_bound``
(sample_once)               released                                      (sample_seq)
``a_env_cell_once``         the tracked cell's head arrives once          in part: one head per
(sample_once)                                                             hit read, in read order
                                                                          (``sample_inj<t>``), no
                                                                          flit created or copied
                                                                          (``sample_rtr<xy>``);
                                                                          that a round reads each
                                                                          j once is not proved;
                                                                          ``euf_ejc_track_chk``
sender side of every input  the link contract of the upstream unit        ``credits_rtr<xy>_links``
link (sample_rtr)                                                         of the upstream router,
                                                                          ``credits_inj<t>`` at the
                                                                          local input;
                                                                          ``euf_mesh_contract_chk``,
                                                                          ``euf_tile_contract_chk``
receiver side of every      the link contract of the downstream unit      ``credits_rtr<xy>_links``
output link (sample_rtr)                                                  downstream,
                                                                          ``credits_ejc<t>`` (VN0)
                                                                          and ``credits_tgt<t>``
                                                                          (VN1 VC0) at the local
                                                                          output; VN1 VC1 there is
                                                                          not proved; same checkers
receiver side of the local  the link contract of the router               ``credits_rtr<xy>_links``;
input (sample_inj)                                                        ``euf_tile_contract_chk``
staging answers             each read answered once, in order, a hit as   ``a_stg_answer``
(sample_inj)                two words in consecutive cycles               (``sample_stg``);
                                                                          ``a_staging_answers_read``,
                                                                          ``a_staging_second_word``
                                                                          and ``a_stg_answer``
                                                                          (``euf_inj_track_chk``)
VN1 destinations            VN1 requests and responses address tiles of   not proved;
(sample_inj)                the array                                     ``a_v1_req_in_array``,
                                                                          ``a_v1_rsp_in_array``
``a_env_read_spacing``      reads three idle cycles apart                 ``a_inj_read_spacing``
(sample_stg,                                                              (``sample_inj<t>``,
sample_stg_cell)                                                          ``euf_inj_track_chk``)
word stream                 ``a_env_word_spacing``,                       the same six assertions
(sample_stg_cell)           ``a_env_word_order``, ``a_env_cell_order``,   (sample_ing);
                            ``a_env_first_announced``,                    ``euf_stg_track_chk``
                            ``a_env_abort_alone`` and
                            ``a_env_announce_between``
``a_env_start_at_pointer``  a round starts on the group that the pointer  ``a_env_start_at_pointer``
(sample_stg_cell)           held in the cycle before                      (round_start);
                                                                          ``euf_stg_track_chk``,
                                                                          ``a_round_at_pointer``
                                                                          (``euf_mode_chk``)
``a_env_start_spacing``     no round starts in the cycle after a start    not proved;
(sample_stg_cell)                                                         ``a_no_overlap``
                                                                          (``euf_mode_chk``)
pointer move and round      derived in the harness from the pointer and   not proved;
select (sample_stg,         the round group                               ``a_ptr_move``,
sample_stg_cell)                                                          ``a_ptr_move_known``,
                                                                          ``a_ptr_move_stay``,
                                                                          ``a_group_sel``
                                                                          (``euf_mode_chk``)
``a_env_ptr_decision``      the pointer moves at most once in eight       round_start;
(sample_stg_cell)           cycles                                        ``a_ptr_at_decision``
                                                                          (``euf_mode_chk``)
``a_env_ptr_round_hold``    the pointer holds during a round              round_start;
(sample_stg_cell)                                                         ``a_ptr_round_hold``
                                                                          (``euf_mode_chk``)
``a_env_ptr_start_move``    a start moves the pointer one group or one    round_start;
(sample_stg_cell)           frame on                                      ``a_ptr_start_move``
                                                                          (``euf_mode_chk``)
``a_env_ptr_frame_last``    a frame move at a start leaves a frame's      not proved;
(sample_stg_cell)           last group                                    ``a_ptr_frame_last``
                                                                          (``euf_mode_chk``)
``a_env_ptr_move_done``     the first move after a round waits for a      the mode unit's part
(sample_stg_cell)           request of each of its cells                  (every move at a decision
                                                                          with every done bit) by
                                                                          round_start and
                                                                          ``a_ptr_move_done``
                                                                          (``euf_mode_chk``); the
                                                                          injector's done term not
                                                                          proved or asserted
round fits, flit order      as in the drain jobs                          ``a_round_fits``,
(sample_once)                                                             ``a_head_on_closed_vc``,
                                                                          ``a_payload_on_open_vc``,
                                                                          ``a_tail_is_fourth_payload``
                                                                          (``euf_ejc_chk``)
round numbers and stamps    as in the drain jobs                          ``a_env_round_number``,
(sample_once)                                                             ``a_env_round_ids``
                                                                          (``euf_drain_chk``)
==========================  ============================================  =========================

The sequencer and ejector links compose as follows. Choose the ejector's tracked flit (source s, channel j,
flit f, bit b) and the sequencer's tracked word (source s, flit f, bit b) with the same s, f
and b. The ejector job proves that the tracked block is released once, with its identity, at a
base that follows the previous block, with bit s of the mask set exactly when the cell was
received, and that the bank returns the flit's bit for cell base + s, flit f, until the cell
is freed. The sequencer job takes these as its environment (``a_env_rel_contiguous`` and
``a_env_ring_word_kept``, and the bit it records is the bank's answer) and proves that the bit
leaves in its place in the block with that identity, or as zero when the mask bit is clear. It
also proves the free bound that the ejector job assumes. So, once the three undecided helper
jobs of the ejector link are decided, every flit that reaches the ejector appears exactly once
in its place on the egress stream, or is masked (and, when it arrived late, counted). Until
then the ejector link rests on those three helpers, which simulation does not check, since
they are assertions of the proof harness only.

Upstream of the ejector the links compose as follows.

* Ingress to staging. The ingress job proves that the tracked sample is written in its bit of
  the word write with its group, tag, cell and word, or is dropped with its group's LATE or an
  abort of its frame. The staging cell job takes any word that the staging accepts as its
  tracked word, so it covers the write that carries the sample. It assumes the word stream of
  the ingress (order, spacing, announcements), and the ingress job asserts the same six
  properties on the unit's outputs, from the same checker code. Both sides register their
  outputs, so the two compose by induction over the cycles. The ingress job has no
  assumption, so this link rests on no other job.
* Staging cell to read. ``sample_stg_cell`` proves that the tracked word comes back on at
  most one hit answer, in its place, given the round starts and pointer rules that
  ``round_start`` proves, the frame rule of a start, which only the mode checker asserts, and
  the reads of a round made before the pointer moves on, which rests on the injector's done
  term by reading. That the word comes back at all, or is counted as dropped, is not proved.
* Staging to injector. The injector jobs assume that the staging answers each open read once,
  in order, and ``sample_stg`` proves more: each read is answered two cycles after it, given the
  read spacing that the injector jobs prove (``a_inj_read_spacing``). Neither property depends
  on the other in the same cycle, since both sides register their outputs, so the two compose
  by induction over the cycles, as the link contracts of the credit jobs do.
* Injector to router. The injector job proves that the hit read of cell j of a round leaves as
  one packet, in read order, whose head carries the round, group, j and the destination tile of
  j, and whose four payload flits carry the cell's words, on one VC. It proves the sender side
  of the local link in ``credits_inj<t>``, which the router jobs assume.
* Router to router and to the ejector. Every router job proves that any flit that enters
  leaves once, on the XY port of its destination, with its flags and data, and that no flit
  leaves that did not enter. The mark can be put on any flit, so this holds for each flit of
  the tracked packet. Applied hop by hop along the XY route (at most three routers at 2x2),
  each flit of the packet reaches the local output of its destination tile exactly once, and
  no copy of it leaves anywhere. That the payload flits leave on the output VC that their head
  took follows from the links job's helpers (``owner_unique``, ``owner_of_alloc``), not from a
  contract of the sample jobs. The link contracts at each end are proved by the credit jobs.

So the ejector's ``a_env_cell_once`` is proved but for one step: that a round reads each
channel offset j once. That holds when the active schedule table is a permutation, and
simulation checks it with ``a_read_in_slot_order`` and ``a_active_is_permutation`` of
``euf_inj_chk`` (the latter holds unless a table that is not a permutation was activated).
From the ingress port to the staging's write the ingress job proves the link. From the
staging's write to its read the staging cell job proves that the word comes back at most once
and in place, and that it comes back at all rests on the SVA twins and the scoreboard.

================  =====  ========  ===========================================  =============
Job               Depth  Time      Result                                       Test bugs
================  =====  ========  ===========================================  =============
sample_seq        4      263 s     PASS, proved unbounded by k-induction        FS1
sample_once       1      52 s      PASS by k-induction, with the helpers        F2, FS2, FS3
                                   assumed one cycle late
sample_once_*     1      8 to      32 of 35 helper jobs PASS, 3 not decided     none
                         471 s     (see below)
sample_ing        4      13 s      PASS, proved unbounded by k-induction        FS13
sample_stg        4      3 s       PASS, proved unbounded by k-induction        FS6
sample_stg_cell   2      58 s      PASS, proved unbounded by k-induction        FS16
round_start       12     1 s       PASS, proved unbounded by k-induction        FS15
sample_inj0       12     76 s      PASS, proved unbounded by k-induction        FS4
sample_inj1       12     57 s      PASS, proved unbounded by k-induction        FS7
sample_inj2       12     57 s      PASS, proved unbounded by k-induction        FS8
sample_inj3       12     64 s      PASS, proved unbounded by k-induction        FS9
sample_rtr00      2      373 s     PASS, proved unbounded by k-induction        FS5
sample_rtr10      2      408 s     PASS, proved unbounded by k-induction        FS10
sample_rtr01      2      354 s     PASS, proved unbounded by k-induction        FS11
sample_rtr11      2      350 s     PASS, proved unbounded by k-induction        FS12
================  =====  ========  ===========================================  =============

The sample_seq time is one run of the job alone through ``dv/formal/run.sh`` (the runner of
``make formal``) on two cores (``taskset``), including reading and preparing the model, on the
RTL with the sequencer's two-entry egress skid buffer, at a load average of about 8 from other
work. The first two runs of the new helpers failed the induction step on ``h_beat_idle``,
because the checker's beat count could wrap from the free start state of the induction step,
so the helper now bounds that count by the last beat of the longest block. Before the skid buffer the job passed in
437 s at a load of 30 to 40, and an earlier form with the checker's assertions clocked in
about 290 s. At depth 1 the induction failed on a helper on that RTL, so depth 4 stays, and
smaller depths were not tried on the new one. A cover run of the job (mode cover, depth 16, by
hand) reaches ``c_seq_place``, the tracked bit leaving at the port, at step 6. After its
harness took the sequencer instance from the include that it shares with drain_seq
(``euf_fml_seq_dut.svh``), and on the RTL with the gain gated ahead of the skid buffer, the job
passed again in 919 s, beside one other proof at a load average of 35 to 47.

The times of the staging, injector and router jobs are one run of each through
``dv/formal/run.sh`` (the runner of ``make formal``) with ``FORMAL_JOBS=1``, one job after another on one core (``taskset``),
on the RTL of this release, while other work kept the machine at a load average of 35 to 40.
They include reading and preparing the design, about 30 s of each router job. The
injector jobs were run at depth 12 and the router jobs at depth 2, the depth of the credit
links jobs, and smaller depths were not tried for the injector. Cover runs of
``sample_rtr00`` and ``sample_inj0`` by hand (mode cover, outside ``make formal``) reach
``c_rtr_exit`` (the marked flit leaving) at cycle 4 and ``c_inj_payload`` (the tracked payload
flit leaving) at cycle 6, so the tracked item does reach the outputs in both jobs.

The ingress job was run the same way (13 s, one core, load average about 17) before it took
the word-stream assertions, and with them it passed in 15 s in the full run (section Formal
proofs). A cover run of
it by hand at depth 24 reaches ``c_ing_sample`` (the tracked sample's word written) at step 9,
``c_ing_sample_late`` (the sample dropped with its group's LATE) at step 7 and
``c_ing_sample_abort`` (the sample dropped with an abort of its frame) at step 6.

The ejector link was reworked for the tail pipeline of release 1.1. Run alone through
``dv/formal/run.sh``, its single job failed the induction step in 4 s on
``h_full_unreleased``. In the counterexample a live tail in the last stage of the fill pipeline
belonged to no round held, so its fill bit would land outside the rounds held, which no helper
excluded. With the tail helpers the step no longer failed at once, but it had no answer after
10 minutes. We then looked for the hard part by proving groups of helpers with the rest
assumed. The round table, order queue, head block and ring chain proved together in 42 s in
a run by hand. The ring helpers that count the cells not yet released left yices without an
answer, first as a sum over the table and then in the form above, and so did Bitwuzla and
Boolector (stopped after 1 to 3 minutes), abc pdr (frame 11 to 22 with outputs timing out,
stopped after 3 to 4 minutes) and yices with the round configuration fixed or with no frees,
in runs by hand. Proved one at a time, with the rest assumed one cycle late, most helpers
decided in seconds. The job was therefore split by assertion as described above.

The 36 jobs were run through ``dv/formal/run.sh`` with ``FORMAL_JOBS=2`` on this machine
beside other work (load average about 28). A first run with the limit of ``make formal``
(1,800 s) was stopped once ``sample_once_entry_ahead`` had run for more than three minutes,
after nine jobs had passed: ``sample_once`` in 52 s and eight helper jobs in 11 to 75 s. The
other 26 jobs then ran with ``FORMAL_TIMEOUT=240``, and 22 of them passed in 8 to 174 s
(``sample_once_table`` 152 s, ``sample_once_rounds_after`` 174 s). Four were stopped at 240 s
with no answer from the induction step: ``sample_once_live``, ``sample_once_vc_live_region``,
``sample_once_tail_live_region`` and ``sample_once_vc_other_cell``. Run again with longer
limits, two at a time, ``sample_once_entry_ahead`` passed in 160 s and ``sample_once_live`` in
471 s (limit 1,200 s), ``sample_once_vc_other_cell`` was stopped by its limit of 1,080 s, and
``sample_once_tail_live_region`` was stopped by hand after 15 minutes in the induction step.
``sample_once_vc_live_region`` was next run on the RTL of commit 0d343ec and stopped by hand
after 298 s without an answer (section Formal proofs). Every job passed its base case, the
undecided ones included. Until every helper job is decided, the proof of the ejector link is
not complete, because each job assumes the helpers of the others, and ``make formal`` fails
on the undecided ones. ``make formal`` as a whole was not run, and the cover ``c_ejc_word_read``
was not run on the new harness.

The staging cell job passes with the bitwuzla solver: one run through ``dv/formal/run.sh``
(``FORMAL_JOBS=1``) took 172 s, 63 s of it processor time, at a load average of about 40, and
on the RTL with the RAM write data gated by the write buffer's valid bit it passed in 55 s
beside sample_stg (4 s) at a load average of about 37. Its
files and helpers are those that did not decide with yices, where the induction step had no
answer after 1,350 s by hand and 1,800 s in ``make formal``, and PDR (abc pdr) reached frame 6
in 315 s. Only the solver of the proof changed, so no split was needed. A first run of the
same job file by hand with bitwuzla, before the includes, passed in 47 s. round_start was run
the same way and passed in 1 s.

Since the staging takes its pointer move and round select from the mode unit, the staging
cell job first failed. With the move left free, as the includes first had it, the induction
step failed on ``h_lookup`` and ``h_writer_slot``. With the move derived, the start spacing
assumed and the two view helpers added, it failed on ``h_writer_slot`` alone (20 s), and a run
by hand at depth 4 failed on the same helper (38 s). In both counterexamples a release end that
keeps a refill writes the refill's group into its slot at one edge, a round for that group
starts on the slot in the next cycle, and in that cycle the first cell of another group of the
same slot arrives. ``v_at_ptr_reg`` was registered from the view of the cycle before, which
still held the released group, so the first cell does not see the start (``w_start`` low), is
judged stale and is taken on the slot whose release starts at the same edge.

The tile does not reach that state because of the pointer. During a round it holds the group
after the round's own, on another slot, and the next start is for that group. After the round
it moves on only once every read of the round is requested, so a release that runs past
``rnd_end`` ends in the cycle after that move at the latest, and the next move comes eight
cycles later. The harness now assumes these rules (section Sample once by unit contracts), and
round_start proves them on the mode unit but for the frame rule of a start. With only the hold,
the start move and the wait for the reads assumed, the induction step still failed on
``h_writer_slot`` (25 s), at a release that ran past ``rnd_end`` with the harness's round
registers out of step with it and a frame move from a group that is not a frame's last. The
decision spacing, the frame rule and the helpers ``h_round_ptr`` and ``h_round_release`` closed
it, and the job was proved in 60 s alone and in 58 s beside the other three staging jobs (section
Formal proofs). The probe copy of the earlier run, with ``v_at_ptr_reg`` registered from the
view's next value, is not needed and is not in the RTL.

A cover run of the harness at depth 30 left ``c_stg_cell_read`` (a hit answer to a read of the
tracked cell) unreached, because a slot is released only once its group is complete, and the
32 words of a group at one word per four cycles take 125 cycles.
``dv/formal/cover/sample_stg_cell_read.sby`` runs the same harness inside a wrapper that
narrows the inputs (no reset after the first cycle, one group and timestamp, no abort, flush or
halt), which only removes behaviour, and reaches the cover at step 131 in 305 s (357 s in a
second run, on three cores shared with other runs): the tracked word is the first of its
group, written at cycle 4, the group closes at cycle 128, its round starts and its cell is read
at cycle 129 and the hit answer comes at cycle 131. That job file sits in a folder of its own,
so ``make formal`` does not run it, and is run by hand (``sby -f sample_stg_cell_read.sby`` in
``dv/formal/cover``). It checks no step before 131, to save time. The same cover without the
narrowing was still in the solver at step 125 after five minutes and was stopped. Once the
harness took the pointer rules, the wrapper lets the pointer step from group 0 to group 1,
since a start must now move it, and the cover was run again by hand on a copy of the tree. It
is reached at step 132 (228 s, beside one other run), one cycle later than before. The trace
was not read to find which of the changes since the first run takes that cycle.

Staging with a free clock gate (``dv/formal/stg_gate.sby``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``euf_fml_stg_gate`` runs the staging (8 KB) behind the clock gate model of the
RTL in multiclock mode. The gate opens in reset, on the staging's wake lines as the tile forms
them (busy, a word, an announcement, an abort, a LATE event, the staging's own events and a
read request), and in any other cycle as a free input decides, so every gating pattern that
those terms allow is covered. Every input reaches the staging through a register on the
design clock. The environment is the following.

* The pointer stays, steps one group, moves to group 0 of the next frame at T = 4 or 8, or on
  an idle fabric loads the pending START_TS with cfg_activate in the next cycle. A round
  start takes the group that the pointer held and moves it on. The move code and the round's
  one-hot slot are registered with the move, as in euf_mode.
* A first cell comes three or more cycles after the announcement of its group, with no other
  announcement between, and at most once. A LATE event comes only in the cycle after an
  announcement, and it or an abort ends the wait without a first cell.
* The configuration, the halt inputs, the other ingress words, the read requests and the RAM
  data are free.

It proves these properties unbounded by k-induction (depth 12 steps, 6 cycles):

===================  ========================================================================
Property             Statement
===================  ========================================================================
a_start_slot         at a start, the view's and the lookup's start terms are the comparison of
                     their slot with the round's slot
a_scrub_start        at a start, the scrubber's start term is the comparison of its age slot
                     with the round's slot wherever the free would count
a_start_fresh        a round starts exactly when the slot of its group is closed and holds the
                     group, and then the staging clock is open at that edge
a_wait               from an announcement that no flush voids to its first cell the staging
                     waits (busy)
a_look_announced,    the lookup and then the view name the announced slot until the first
a_view_announced     cell
a_first_clocked      the staging clock was open at the edge before every first cell
a_ahead_current      the pointer-jump judgement holds the value of the cycle before (the
                     backward term while the fabric is idle)
===================  ========================================================================

The helpers tie the ready bit of the slot at the pointer to the slot table and the pointer of
the cycle before, and hold the one-hot selects equal to their indices. The job does not prove
the view's contents or its ages, so the writer's start term (the view's match with the pointer,
``a_start_writer``) and the age of a first cell (``a_first_age``) rest on the staging checker
and on the free-clock checks of stg_gate_random. Their concurrent twins are
``a_start_slot_match``, ``a_scrub_start_match``, ``a_start_fresh`` and ``a_start_ready_busy`` of
the staging checker, ``a_wait_group``, ``a_gate_first_clocked``, ``a_gate_ahead_current`` and
the ``a_gate_*`` checks of the staging bench, and ``a_ptr_move`` and ``a_group_sel`` of the mode
checker for the environment's pointer and round.

===========  =====  =====  =================================================  ==========
Job          Depth  Time   Result                                             Test bugs
===========  =====  =====  =================================================  ==========
stg_gate     12     6 s    PASS, proved unbounded by k-induction              FG1 to FG3
===========  =====  =====  =================================================  ==========

The time is one run of the job alone through ``dv/formal/run.sh`` with the default limit of
1,800 s, beside other work on this machine. sample_stg, whose harness took the two new ports,
passed again in the same way (2 s). sample_stg_cell was not run as a proof again, only as the
bounded check of FS15 below. Its harness then drove the move code free and the round's select
from its free round group. Now both staging harnesses derive the move from their own pointer
(section Sample once by unit contracts), and stg_gate passed again in 6 s beside sample_stg
(3 s), round_start (1 s) and sample_stg_cell (58 s), whose harness now also assumes the
pointer rules of the mode unit. The stg_gate harness does not take those rules.

Drain bound (``dv/formal/drain_*.sby``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checker (``euf_drain_chk``) picks a round at its start by a free input, counts the releases of
its blocks at the ejector (``rel_valid`` and ``rel_ready`` with the block's ts and group) and
times the round from its close (``rnd_close``). It asserts the bound of the interface
specification (section Ejection and the drain bound):

* ``a_release_after_drain``: once the round is due, every further block of the round is
  released within 4 cycles of the cycle in which it became due or of the previous release at the
  tile, counting only cycles in which the sequencer has room. The round is due from the cycle
  D + 2 cycles after its close, D being the drain bound in force at the close, provided that
  either every older round has released all its blocks or every older round that took blocks
  at the tile is D' + 2 cycles past its own close, D' being its own bound. Blocks release in
  round order, so an older round can hold the tracked one back after a commit that lowers
  DRAIN;
* ``a_sequencer_frees``: a full sequencer has room again within 1 + 8P + 8 cycles in which the
  X-engine is ready;
* ``a_blocks_once``: the round releases no more blocks than it allocated at the tile (16 / E, or
  none).

The property concerns the ejector and the sequencer once the round is notified closed, so the jobs
prove it on the egress side of one tile and take the rest of the array as an environment. The
harness (``dv/formal/euf_fml_drain.sv``) holds ``euf_ejc`` with its bank, ``euf_seq`` and the
checker, at P = 4, tile 0 and FLIT_W = 64 (the narrowest flit the specification allows, since no
payload bit is read). The unit runs on the plain clock. Every input is free in every cycle:
reset after the first cycle, the link flits with their head fields, ``rnd_start`` and
``rnd_close`` with their timing, the round configuration, the active and pending configurations
and X-engine ready. The harness numbers the rounds, and the assumptions below are the only
constraints. DRAIN is free in every cycle, so the jobs cover a commit that lowers or raises it at
any time, and with it every sequence that the specification allows.

==========================  ============================================  ==========================
Assumption                  Meaning                                       Kept by the array, checked by
==========================  ============================================  ==========================
round numbers               rounds are numbered from 0 after reset in     ``a_env_round_number``
                            start order (8 bits)                          (``euf_drain_chk``)
close names the open round  ``rnd_close`` only while a round is open,     ``a_env_close_open_round``
                            with that round's number                      (``euf_drain_chk``)
one open round              a round starts only when none is open or      ``a_env_one_open_round``
                            the open one closes in the same cycle         (``euf_drain_chk``)
round fits (BUSY)           a round with cells at the tile starts only    ``a_round_fits``
                            if the ejector allocates it                   (``euf_ejc_chk``)
flit order                  each VC carries a head, then four payload     ``a_head_on_closed_vc``,
                            flits with the tail last                      ``a_payload_on_open_vc``,
                                                                          ``a_tail_is_fourth_payload``
                                                                          (``euf_ejc_chk``)
round stamps                each round gets its number as its timestamp   see below
                            and group 0
==========================  ============================================  ==========================

The ejector and the sequencer carry a round's ts and group to the stream without deciding
anything on them, so the stamps lose no behaviour of the unit. They only make the block identity
that the checker counts by unique among the rounds held, which the array gives as long as the
pointer moves forward (``a_env_round_ids`` checks it against the tracked round in simulation).
The new ``a_env_*`` assertions are concurrent assertions of ``euf_drain_chk`` and run in every
top-level test. At tile 0 every round has cells at the tile, so with the round-fits assumption no
round number can come back while the tile still holds the round of that number.

The induction needs invariants that tie the checker to the round table. They are assertions of
the harness (``h_*``):

* table: the order queue holds consecutive table indices ending at the last round started, a
  table entry is valid exactly when it is in the queue, each valid entry holds the number and
  stamp of its place, and only the open round's entry is not closed, with its timer at zero;
* tracking: the tracked round, while it has blocks left, is valid in the table with the
  checker's number, stamp, block count and closed state, the release block index equals the
  checker's count once it is the oldest round, and the head block registers describe the
  oldest round;
* timers: every closed entry's timer is zero or below the checker's count down to the latest
  bound of the rounds closed so far (``hold_reg``), the checker counts that bound for every
  close that the ejector takes, and the tracked round's timer equals D minus the checker's age
  (or zero once that is past D);
* order: once the tracked round is closed, every older round held is closed with its timer zero
  or below the count of the older bounds taken at the tracked close (``older_wait_reg``). The
  checker's count of blocks allocated and not yet released equals the blocks left in the table,
  and its count of older blocks (``older_left_reg``) equals the blocks left in the rounds older
  than the tracked one, so when that count is zero the tracked round is the oldest;
* wait: one or two counted cycles of the wait mean that the head block is loaded or ready.

One induction over all of them (depth 3) had not finished after 23 minutes, so the proof is split
into five jobs. Each proves one group by k-induction (smtbmc with yices, and with bitwuzla for
drain_timers and drain_order) and takes as assumptions
only groups that other jobs prove without it, so no job relies on its own result. The release
bound counts cycles by ``rel_ready`` whatever drives it, so the sequencer's outputs are cut to
free inputs in all five jobs (yosys ``cutpoint`` on ``rel_ready``, the bank read request and the
cell returns), which only adds behaviour: free cell returns
can only widen the rounds that the round-fits assumption lets start.

==============  ========================================  ===================================
Job             Proves                                    Takes as proved
==============  ========================================  ===================================
drain_table     table                                     none
drain_track     tracking                                  table
drain_timers    timers                                    table, tracking
drain_order     order                                     table, tracking, timers
drain_bound     ``a_release_after_drain``,                table, tracking, timers, order
                ``a_blocks_once``, wait
==============  ========================================  ===================================

The jobs with the helpers above were run one at a time per runner (``dv/formal/run.sh`` with
``FORMAL_JOBS`` = 1 and the job file), at most two runners at once, on this machine while other
jobs kept the load at 35 to 50. The times include reading and preparing the model. ``make
formal`` as a whole was not run. Under the earlier DRAIN assumption the same five jobs had
passed in 10 s to 630 s each.

==============  ======  =========  ==========  ==============================================
Job             Depth   Solver     Time        Result
==============  ======  =========  ==========  ==============================================
drain_table     1       yices      49 s        PASS, proved unbounded by k-induction
drain_track     1       yices      8 s         PASS, proved unbounded by k-induction
drain_timers    1       yices      1,800 s     FAIL, not decided, stopped by
                                               ``FORMAL_TIMEOUT`` in the induction step
drain_timers    1       bitwuzla   17 s        PASS, proved unbounded by k-induction
drain_order     1       bitwuzla   645 s       PASS, proved unbounded by k-induction
drain_bound     2       yices      13 s        PASS, proved unbounded by k-induction
==============  ======  =========  ==========  ==============================================

drain_timers was first run with yices and did not decide, so the job now uses bitwuzla, which
proved it on the second attempt. drain_bound ran twice, once beside drain_order and once after
it, and passed in 13 s and 11 s.

Once the tracked round is due, either the count of older bounds is zero, so every older round
held has expired, or no older round has blocks left, so the tracked round is the oldest. Either
way the round at the head of the order is expired, which is what the bound job needs from the
order group. The earlier timer and order groups (every timer at most the DRAIN of the previous
cycle, and each older timer at most the next newer one) held only under an assumption that
DRAIN is not lowered while the ejector is busy. That assumption is gone, and the groups above
replace them.

The bound job needs depth 2 because the checker's assertions are clocked, so the model sees
each of them one cycle late. So ``a_release_after_drain`` and ``a_blocks_once`` hold in every reachable state of one
tile's ejector, at P = 4 and tile 0, under the assumptions above. This is a unit proof with
assumptions, not a proof on the whole array. Deliberate test bug F4 (release on expiry dropped)
fails ``a_release_after_drain`` at cycle 10, which shows that expired rounds with blocks left
are reached under these assumptions.

What the unit proof does not cover:

* The clock gates. The unit runs on the plain clock, so a cycle in which the ejector's or the
  sequencer's gate is closed is not modelled. The gates are checked in simulation
  (``a_busy_with_open_cell`` of ``euf_ejc_chk``, ``a_ejc_pending`` and ``a_seq_pending`` of
  ``euf_pwr_chk``).
* Tiles outside the egress set at E = P/2 (tiles P/2 to P - 1). The job runs tile 0, which
  takes cells in every mode. At a tile that holds no cells for a round, a round started 256
  rounds after one that the tile still holds carries the same 8-bit number. A bounded run of
  the harness at tile 3 with free round numbers (standing for the 256 rounds in between) showed
  that its close reloaded the held round's drain timer (``a_release_after_drain`` failed at
  cycle 10). The ejector now takes a close only at an entry that is still open (review row P-3),
  and the alias-close case of the ejector bench covers it. The tile 3 run was not repeated
  after the fix.
* P = 4 only, and FLIT_W = 64.

Sequencer bound (``dv/formal/drain_seq*.sby``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The five jobs cut ``rel_ready`` to a free input, so ``a_sequencer_frees`` is proved in a job of
its own. The harness (``dv/formal/euf_fml_drain_seq.sv``) holds ``euf_seq`` and the ejector's
cell banks (``euf_ejc_bank``), whose write port collides with the sequencer's reads, with the
drain checker for ``full_reg``. It runs at P = 4 and FLIT_W = 64, the smallest build, on the
plain clock. Every input is free in every cycle: reset after the first cycle, ``rel_valid`` with
every field of the released block (format, source code, mask, cell base), the bank writes
(valid, kept, bank, cell) and X-engine ready. The round inputs of the checker are tied off, and
its other two assertions are removed from the job. One assumption constrains the environment.

======================  ==============================================  =========================
Assumption              Meaning                                         Kept by the array,
                                                                        checked by
======================  ==============================================  =========================
bank write order        no three bank writes in consecutive cycles go   ``a_bank_write_spread``
                        to one bank                                     (``euf_ejc_chk``)
======================  ==============================================  =========================

The ejector writes payload flit f of the cell at ring position c to bank (c + f) mod 4, and each
VC carries its cells' payload flits in order, one flit per cycle on the link. Of three writes in
a row two come from one VC and are consecutive flits of one cell, so they differ in bank. A
write stream that broke this could keep the bank's hold register on the reader's bank for any
number of cycles and stall the reader without limit, which is why the assumption is needed.

PDR on the bound alone never converged: four runs before and after the egress skid buffer
reached frames 36 to 46 without an answer, three of them stopped at 1,800 s and one by hand
at 763 s, and PDR on a first split reached frame 17 in four minutes and was stopped by hand. The bound is therefore proved by k-induction
in three jobs, each of which takes as proved only what an earlier job proves.

* ``drain_seq_flits`` proves that the block queue, the reader and the emitter agree (helpers
  ``h_seq_*``): the queue holds at most four blocks with the reader between the emitter and the
  writer, the reader and emitter positions lie inside their blocks, and the flit FIFO together
  with the read in flight holds exactly the flits read and not yet sent, never more than 8.
* ``drain_seq_stalls`` takes ``h_seq_*`` as proved and bounds the cycles in which the emitter
  starves and the reads that a bank write stalls (helpers ``h_stall_*``).
* ``drain_seq`` takes both sets as proved and proves ``a_sequencer_frees`` with the beat
  account of the emitter and the skid buffer.

The argument runs as follows. While the queue is full the emitter works on the head block
alone, and the bound ends in the cycle after it loads that block's last beat into the skid
buffer. In a ready cycle the buffer pops a beat if it holds one, and the emitter loads a beat if
it has room and a beat to load. So, counted from the cycle in which the queue filled, the ready
cycles plus the beats still to load, plus one while both entries are full, never exceed the
block's beats plus one plus the starved ready cycles, those with room and no beat
(``h_beat_account``). The emitter starves at the header until the block's start flits are in
the FIFO (one flit, or one per source at 4+4) and at a data beat while the FIFO is empty. With a
reader that fires in every cycle the starved cycles still to come are bounded by the FIFO count
and the read in flight, and only a cycle in which a bank write stalls a read of the head block
raises that bound again. So the starved cycles never exceed the stalled reads plus the start
flits plus one (``h_stall_starve``). A read is stalled for two cycles at most, since no three
bank writes in a row share a bank (``h_stall_run``, ``h_stall_per_read``, ``h_stall_block``),
and a block of four sources sees at most two stalled reads while the queue is full
(``h_stall_four``). The block's beats and its starved cycles together therefore stay within 40
(``h_starve_bound``). The longest block, 4+4 with four sources, has 33 beats, 5 start cycles and
2 stalls. With the beat account this leaves at most 40 ready cycles with the queue full, and
1 + 8P + 8 = 41 in the cycle in which it has room again.

The three jobs ran one after another through ``dv/formal/run.sh`` (``FORMAL_JOBS=1``) while
other work kept the machine at a load average of 26 to 42, on the RTL with the sequencer's
gain gated ahead of the skid buffer and with the sequencer instance in the include that the
harness shares with sample_seq. They passed in the same way before those two changes (3, 3
and 2 s, and 3, 3 and 4 s after the first). The times include reading and preparing the
design. drain_seq_flits uses yices and the other two bitwuzla.

================  ======  =========  ===========================================================
Job               Depth   Time       Result
================  ======  =========  ===========================================================
drain_seq_flits   2       6 s        PASS, proved unbounded by k-induction
drain_seq_stalls  6       3 s        PASS, proved unbounded by k-induction
drain_seq         3       4 s        PASS, proved unbounded by k-induction
================  ======  =========  ===========================================================

Each ``h_seq_*`` helper also runs in every top-level test as a concurrent assertion of
``euf_seq_chk`` (``a_queue_pointers``, ``a_reader_idle``, ``a_reader_source``,
``a_emitter_position``, ``a_emitter_half`` and ``a_flits_in_flight``), at the size of the test.
The beat account and the ``h_stall_*`` helpers count cycles of the harness's own full queue
and have no concurrent twin, except ``h_stall_run``, whose twin ``a_read_stall_run`` of
``euf_seq_chk`` asserts that a bank read waits two cycles at most (run in ejc_a, ejc_b,
top_model, smoke_2x2 and top_e2e_2x2, all passed). ``a_sequencer_frees`` itself runs in every
top-level test in ``euf_drain_chk``.

Whole-array drain bound
~~~~~~~~~~~~~~~~~~~~~~~

The bound of the interface specification (section Ejection and the drain bound) is built from
three contracts, and all three are proved.

=========================  ===================================  ===================  ======================
Contract                   Statement                            Proved by            Assumed by
=========================  ===================================  ===================  ======================
ejector release            once a round is due, a block         drain_table,         none
                           leaves within 4 cycles in which      drain_track,
                           ``rel_ready`` is high                drain_timers,
                                                                drain_order,
                                                                drain_bound
sequencer room             a full sequencer has room again      drain_seq, with      none
                           within 1 + 8P + 8 cycles in which    drain_seq_flits and
                           the X-engine is ready                drain_seq_stalls
one order                  every tile has the same active       order                none
                           configuration and round count in
                           every cycle, and takes the same
                           notification vector
=========================  ===================================  ===================  ======================

No job assumes another job's contract, so there is no circular argument to break. The two unit
contracts meet at ``rel_valid`` and ``rel_ready`` and are proved each with the other side free:
the ejector jobs cut ``rel_ready`` to a free input and count only cycles in which it is high, and
the sequencer job drives ``rel_valid`` and every block field freely. Each therefore holds
whatever the other side does, and at a tile both hold at once. The ejector waits at most 4
cycles with room per block, and every stretch without room ends within 1 + 8P + 8 cycles in
which the X-engine is ready, so a due round's blocks at a tile leave within (16 / E) x 4 cycles
with room, plus those stretches. This is the specification's figure. The order job makes the
close of a round, its number and the DRAIN in force at it the same at every tile, so every
egress tile starts the bound of a round in the same cycle with the same D, and the array bound
is the per-tile bound at every egress tile.

The composition rests on what the unit jobs assume of the rest of the array, and these are not
proved by any job:

* the round numbering, the close of the open round and the single open round, which
  ``euf_mode`` drives (``a_env_round_number``, ``a_env_close_open_round`` and
  ``a_env_one_open_round`` in every top-level test);
* room for a round that starts (``a_round_fits``) and the flit order on the ejection link
  (``a_head_on_closed_vc``, ``a_payload_on_open_vc``, ``a_tail_is_fourth_payload``), which
  ``euf_ejc_chk`` asserts in every top-level test. The credits job, which covers the links, is
  undecided and does not state flit order;
* the bank write order (``a_bank_write_spread``), which follows from the flit order;
* the round stamps of the ejector jobs, which only make block identities unique (section Drain
  bound, ``a_env_round_ids``).

The unit jobs run at P = 4 on one tile's egress side with
the plain clock (the order job at 2x2 with the gates), so at P = 16 and with clock gating the
composed bound is shown only by the concurrent assertions in simulation.


Whole-array run (``dv/formal/long/drain_bound_top.sby``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first form of the drain job, a bounded model check of 400 cycles of ``euf_top`` at 2x2 with
one checker per egress tile (harness ``euf_fml_drain_top``), is kept in ``dv/formal/long``, where
``make formal`` does not run it. It is left open: it never reached its depth, and the figures
below (section Depth, run time and what is left open) are its best. It runs alone with
``FORMAL="sby -f" dv/formal/run.sh build/formal_long dv/formal/long/drain_bound_top.sby``. It was
not run again after the move. Its harness has since lost the checker's busy input along with the
DRAIN environment assertion, and it was not run after that either. On the RTL of this release
it does not build, because its file list lacks ``euf_rfi.v`` and ``euf_requant.v``. It is
outside ``make formal`` and was left as it is.

Environment of the array jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole-array drain run, and the whole-array sample job that the unit contracts replaced,
check ``euf_top`` at 2x2 (P = 4) with 8 KB of staging per port, the smallest staging the
documents give, and the RAM wrappers' simulation models. The sample job kept FLIT_W = 256, so
cells were whole, and the drain run uses FLIT_W = 64, because it reads no payload. The
environment (``euf_fml_env``) is legal but reduced, and every restriction is listed here.

* Reset is held for the first four cycles and never again. Reset in traffic is not covered.
* ``test_en`` is high, and the proofs read ``dv/formal/euf_cg_open.v`` in place of the clock gate
  wrapper, because they have one implicit clock. Every gate is therefore open, as in the test
  mode, and the gating itself is checked only in simulation.
* APB runs one fixed legal sequence: DRAIN and LTO get free 16-bit values, CTRL gets run, 8+8,
  all sources, all egress ports and 1,024 channels, and CMD.commit follows. START_TS stays 0.
  There is no halt, no second commit and no tile-window access.
* Each F-engine sends legal frames of that format: a header with the right sync word, port, format
  and channel count, a free first timestamp and then timestamps in sequence, 8,192 data beats and
  tlast on the last. Valid is free in every cycle from cycle 8, so gaps, skew, late groups and
  ports that stop (and go down after the free link timeout) are all covered. Error frames
  (bad headers, duplicates, short and long frames) are not.
* X-engine ready is free in every cycle.
* In the sample job every data bit but the tracked sample was zero, and in the drain run every
  data bit is zero. With legal frames the design takes no decision on payload data.
* Registers without reset start at zero. RAM contents start free in the drain run.

Depth, run time and what is left open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Neither the whole-array sample job nor the whole-array drain run was unbounded, and neither
finished its bound. The sample job was a bounded check of 280 cycles (bit level, abc bmc3, one step per
cycle) and the whole-array drain run, now outside ``make formal``, one of 400 cycles (smtbmc with
yices). A 2x2 round is 16 slots of 8 cycles, 128 cycles, and the bound has to reach past the
first blocks:

* the commit of run takes about 40 cycles from reset to the activation window;
* group 0 needs 129 ingress beats (header and 16 channels of 8 beats) before HAVE;
* the round starts one window later and closes 128 cycles after that.

The first block reaches an egress port at about cycle 250 and the first round closes at about
cycle 320. A shallower bound checks nothing of either property, so we did not cut the depth to
make the jobs pass. The 280 cycles of the sample job cover the first complete blocks, which
need every source's cell, but not the masked blocks of a round, which leave only after its
close and the drain bound.

What was run for the whole-array sample job, before the unit contracts replaced it, on the
shared 8-core machine with a load average of 40 to 65 (other simulations and proofs), so every
time below is several times the time on an idle machine:

* With the one-word RAM model and the mapping script, the job's own model step (reading,
  elaborating, mapping and flattening) took 867 s (361 s of processor time, 4.9 GB), and the
  proof flow's conversion to an AIG about 490 s more. A second build, at a lower load, took
  604 s for the model step and 664 s for the same conversion run by hand. The job thus
  spends about 1,400 s of its 1,800 s ``FORMAL_TIMEOUT`` before the first frame.
* The job itself, run as ``make formal`` runs it at a load average of about 20, finished its
  model at 570 s and its AIG at 1,117 s, and bmc3 then reached frame 58 at 1,697 s. At the
  1,800 s limit it was in frame 59. Its AIG has 124,902 latches and 967,532 AND gates. Run by
  hand on the same AIG, bmc3 passed frames 0 to 52 in 40 s and then slowed sharply (frame 55
  at 178 s, frame 59 at 855 s), the conflicts doubling each frame. Of its 4,913 inputs, 4,512
  have no name in the map file. They appear to be the start values that the AIG writer adds
  for latches left without one, which makes the model more general, not less. Their source was
  not traced. The script now sets start values again after flattening, which was not rerun.
* With the sample's port, antenna and polarization fixed (one lane of data), an earlier build
  of 124,364 latches and 915,643 AND gates reached frame 56 after 132 s, with frames 54 to 56
  taking 13, 25 and 30 s. With Glucose (``-g``) it reached frame 52 after 99 s, and with
  CaDiCaL (``-c``) frame 40 after 85 s. ABC's ``scorr`` on it had not finished after 10
  minutes.
* With ingress valid held high (``GAPS`` = 0), the model (154,126 latches, 1,129,434 AND
  gates) has few conflicts, but the unrolling grows by about 250,000 variables a frame, and
  bmc3 reached frame 91 after 1,063 s at about 100 s a frame and growing.

So the job did not reach its depth within ``FORMAL_TIMEOUT``. Its best depth within the limit
was frame 58 (cycle 58). No run passed frame 91, none with the full environment passed frame
59, and ``c_sample_out`` was not reached in a proof. Its job file, harness, mapping script and
RAM model were removed when the unit contracts (section Sample once by unit contracts) took
its place in ``make formal``. The drain job's runs are below.

* The drain model took 3 to 6 minutes to build. A yices run of it without the per-step
  assumption check reached step 43 (cycle 43, before any round) after 17 minutes, with steps 41
  to 43 taking about 2.5 minutes each and growing. With bitwuzla 6 steps took 88 seconds, the
  later ones 12 to 23 seconds each. At these rates its bound takes far longer than a working
  day, so it was not run to its depth, and it was moved out of ``make formal`` when the unit
  proof replaced it.
* A bit-level run of the drain model (abc bmc3 after mapping the RAMs) converted by hand, with
  the undefined constants set to zero after mapping, became an AIG of 108,711 latches and
  784,483 AND gates, and bmc3 reached frame 90 in 5 minutes, about 25 seconds a frame and
  growing (frames 0 to 56 fold to constants). It was stopped there, far short of the first
  round close.
* k-induction and PDR were not run on the whole array. Induction there needs invariants over
  every RAM and queue of four tiles, and PDR is out of reach at this size, which is why the
  drain bound is proved on one tile's egress side instead, and the sample placement by unit
  contracts.

Left open on the whole array: the drain property beyond the first steps (no round closing in
the array), and the sample property at the ejector, whose job is not decided, and from the
staging's write to its read as far as the word being read at all (section Sample once by unit
contracts). "At least once" is not
claimed by the sample contracts: a block that is never released is not flagged by them, and
release within the drain bound is the drain jobs' property.

SVA twins
~~~~~~~~~

Both checkers are also bound in simulation (``dv/tb/top/top.f`` and ``dv/tb/top_smoke/smoke.f``),
so they are on in every top-level test at 2x2 and 4x4, with their concurrent assertions and with
the clock gates working. So are the checkers of the unit links (``euf_seq_track_chk``,
``euf_ejc_track_chk``, ``euf_inj_track_chk`` and ``euf_rtr_track_chk``), and the router bench
(``dv/tb/rtr/rtr.f``) loads ``euf_rtr_track_chk`` as well. The injector checker tracks one read
at a time, picked at random, and also asserts the staging's answer timing (``a_stg_answer``),
the property of the staging job.
With these checkers in, the 15 router bench tests and 23 top-level tests passed (smoke_2x2,
smoke_4x4, top_e2e, top_e2e_2x2, top_numpy, top_backpressure, top_reset, top_skew,
top_errors, top_random_state_a, top_dead, top_commit_skew, top_halt_resume, top_drain_short,
top_silent, top_xeng_stall_reads, top_target1, top_target2, top_mode_walk_wide,
top_mode_44_8_16_1k, top_mode_stall, top_mode_88_16_16_1k and top_window_reads). The whole
``make test`` was not run with them. On a copy with FS4 applied, top_e2e_2x2's bench flags
``a_inj_payload``.

The ingress checker (``euf_ing_track_chk``) is bound into every ``euf_ing`` through the same
two file lists and runs on the port clock. In simulation it tracks one sample of one frame at a
time, drawn at random at the frame's header within the frame's format and channel count, and
tracks again once that sample is written or dropped. On the RTL of this release, with it bound,
smoke_2x2 (84 checks), smoke_4x4 (84), top_e2e_2x2 (116), top_e2e (356), top_hdr_short
(1,163) and top_hdr_long (1,163) passed (seed 1). On a copy with FS13 applied, top_e2e_2x2 fails ``a_ing_sample`` once (tile 3) beside
``a_sample_value`` of the sample checker and two scoreboard failures. smoke_2x2 passes on that
copy, because the smoke bench drives no ingress beat, so there the checker sees only an idle
port. The checker tracks one sample per frame at each port, a few per run.

The staging cell checker (``euf_stg_track_chk``) is bound into every ``euf_tile`` through the
same two file lists and runs on the tile's clock, which is never gated, since the pointer
moves while the staging clock is off. It asserts the two properties of the staging cell job
and its eight assumptions. In simulation it tracks one word at a time, picked at random among
the words that the staging takes, with a bit drawn while nothing is tracked, and tracks again
once the word has been read or 511 cycles have passed. Its first form drew the bit at the
write that armed it, so it recorded the bit drawn before, and ``a_stg_cell_place`` failed 329
times in top_e2e_2x2 while the scoreboard passed. With the draw moved before the write, these
passed (seed 1) with both new checkers bound: smoke_2x2 (84 checks), smoke_4x4 (84),
top_e2e_2x2 (116), top_errors (116), top_dead (62), top_reset (100), top_late_groups (1,137)
and top_e2e (356). No assumption of the staging cell job failed in them. smoke_2x2 and
top_e2e_2x2 passed again once the checker took its ``ENV_ASSERT`` parameter, which changes
nothing in simulation. On a copy with FS14 applied, top_e2e_2x2 fails
``a_stg_cell_place`` 351 times beside ``a_sample_value`` and two scoreboard failures, so the
checker does follow words to their hit reads in simulation.

In simulation the router checker cannot mark a flit, and many flits legitimately carry the same
content: tone data from the bench's ``rfi_tone`` hook gives every sample of a channel one value,
and masked or missing sources give zero data. The checker therefore follows no single flit. It
counts every VN0 flit in the router by its content (head and tail flags and the whole data)
and by the XY port of its packet, which it takes from the head at arrival. A departing VN0
flit must find one flit of its content and port that arrived in an earlier cycle, and removes
it, so departures never exceed arrivals for any content on any port. Otherwise
``a_rtr_exit_once`` fails one cycle after the departure. A copy, a flit on a wrong port and a
flit whose flags or data changed are flagged. A lost flit is not, which the scoreboard covers,
and VN1 flits are not counted. The proofs keep the marked flit and are unchanged.

An earlier version picked one VN0 flit at random and flagged any later flit with the same
content that left on another port or after it. In the RFI tests it failed 183 times, in routers
of many tiles, while the scoreboard matched every block. A trace of top_rfi_nosource (seed 1)
printed the tracked content and every flit with that content at the router's ports: each of its
49 failures was a second flit of the same tone content that had arrived on its own, and on no
port did the departures of that content exceed its arrivals, so the router made no copy. On a
copy of the RTL with a router output that sends its last flit again (FM3 of the formal mutants,
applied to the copy only), the counting checker fails ``a_rtr_exit_once`` 20,226 times in
rtr_all_a and 20,638 times in rtr_bypass_random. The proof view of the file is unchanged, and
sample_rtr00 was run again with it: PASS, proved by k-induction (175 s).

In simulation ``euf_sample_chk`` tracks eight samples per run, each in
the first two groups of one of the first two frames of a random port, chosen by the seed, and
checks every tracked block for place, value, zero when masked, length and at most one copy. It
takes the layout from the block's header. A block with rq set (bit 101) must have fmt 1 and may
carry only samples that entered at 8+8, and it has 1 + 4S beats in the 4+4 layout, with time t
of source p at beat 1 + tS + p in the 8-bit lane of the 4+4 format. Place, length, the zero of
a masked source and format are checked on it as on any other block. The requantized value
depends on the channel's gain, which the checker does not know, so on an rq block it checks
only what holds for every gain: each 4-bit part is zero or has the sign of its 8-bit original,
it is zero where the original is zero, and it is never -8. The exact value of a requantized
sample is checked by the scoreboard against the reference model. A flagged block (bit 100)
without rq must carry the original value or zero, since the zero bit of CTRL, which the checker
does not read, decides between the two. The
check that no other lane holds the sample needs the zero background, so it runs only in the
proofs.

Two deliberate test bugs were applied to copies of the tree, never to the product, to show
that the rq checks can fail (seed 1):

====  =====================  ==========================================  ===============  ==========================
Id    File                   Change                                      Test             Result
====  =====================  ==========================================  ===============  ==========================
SR1   ``euf_seq.v``          header fmt bit without ``| emt_rq``         top_rfi_gain     ``a_sample_format`` fails
                                                                                          4 times
SR2   ``euf_requant.v``      in-range nibble negated (``-scaled``)       top_rfi_numpy    ``a_sample_value`` fails
                                                                                          once
====  =====================  ==========================================  ===============  ==========================

The sample checker does not see SR2 in top_rfi_gain, top_rfi_gain_half or top_rfi_reset, where
the scoreboard fails it. In top_rfi_gain both tracked samples that reach an rq block clip in
both parts, which SR2 leaves unchanged. Eight samples per run are few for a fault that acts on
some values only, so the scoreboard stays the check of requantized values. ``euf_drain_chk`` tracks one round at a time at every tile, the next round that starts
after the previous one is done.

The drain checker times each round from its own close with the bound loaded then, and starts
the wait only once the round is due (section Drain bound). Blocks release in round order, so
after a commit that lowers DRAIN an older round can hold back a newer one. For that the checker
keeps a count down to the cycle in which every round closed so far with blocks at the tile has
passed its own bound, takes it at the tracked round's close, and counts the blocks that older
rounds still have to release. The count over older rounds includes rounds that have already
released everything while others have not, so in that case the checker waits for the latest
older bound and can miss a design that also waits for it. The unit proofs take DRAIN free in
every cycle.

The checker also asserts, in simulation only, the environment that the unit proof of the drain
bound assumes (section Drain bound): ``a_env_round_number``, ``a_env_close_open_round``,
``a_env_one_open_round`` and ``a_env_round_ids``. With them, top_reset, top_dead, top_e2e_2x2,
top_backpressure, top_commit_halve and top_xeng_pause passed. An earlier ``a_env_drain_kept``
(DRAIN not lowered while the ejector is busy) is removed, because the unit proofs no longer
assume it. Without it, top_gap_drain_lower, top_dead, top_e2e_2x2, top_xeng_pause,
top_commit_halve and top_reset passed (seed 1). Their concurrent twins of the round-fits and
flit-order assumptions (``euf_ejc_chk``) were already on in every top-level test.

With the checkers on, these tests passed: smoke_2x2, smoke_4x4, top_e2e, top_e2e_2x2, top_dead,
top_backpressure, top_dead_midcell, top_dead_full, top_reset, top_errors, top_hdr_long,
top_hdr_dup, top_commit_halve, top_mode_walk_a (eight mode changes at 4x4), and the X-engine
stall tests top_xeng_stall_reads,
top_xeng_stall_long and top_xeng_pause. The rest of ``make test`` was not run with them. After
the checker took the round-order rule and the sequencer and bank assertions were added,
top_dead, top_e2e_2x2, top_backpressure, top_reset, top_random_state_a and top_xeng_pause
passed again. The other tests of that list were not run again. In top_dead the
drain checker is exercised (with its bound set to 0 cycles it fails there), and two tracked
samples of seed 1 were checked present.

The checkers of the sample contracts, ``euf_seq_track_chk`` (bound into every ``euf_seq``) and
``euf_ejc_track_chk`` (bound into every ``euf_ejc``), are in the same two file lists and assert
every property and every environment assumption of the two jobs. In simulation each instance
draws its source, channel j, flit and bit from the seed, picks a release or round at random
and picks again once the tracked block has left, and the value it checks is the one the bank
or the link carried. A copy of the two checkers with a print at each check, run by hand in
top_e2e_2x2 (seed 1), showed 30 tracked beats checked at the egress ports and 4 tracked cells
followed through release, count and ring read. With the checkers on, these tests passed
(seed 1): top_e2e_2x2 (115 checks), top_dead (61), smoke_2x2 (84) and top_target1_ref at 4x4
(1,158). The rest of ``make test`` was not run with them.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``dv/formal/mutants.tsv`` holds deliberate test bugs for the sample, drain and staging gate jobs, and ``dv/formal/mutants.sh``
applies each to its own copy of the tree and runs the job, which must fail.

====  ===============  ===========================================================  ==============
Id    Job              Fault                                                         Result
====  ===============  ===========================================================  ==============
F1    drain_timers     the ejector loads the drain timer with the bound + 300         caught
F2    sample_once      the ejector releases blocks with channel offset j xor 4        caught
F3    drain_timers     the ejector loads the drain timer from the pending            caught
                       configuration instead of the active one
F4    drain_bound      the ejector releases only complete blocks, never on expiry     caught
F6    drain_seq        the sequencer's skid buffer takes a beat only when both      caught
                       entries are empty, so a ready X-engine gets a beat every
                       second cycle
FS1   sample_seq       the sequencer sends the low half of a flit in place of the     caught
                       high half in 8+8
FS2   sample_once      the bank returns a read from the next bank                     caught
FS3   sample_once      the ejector reports every source of a block present            caught
FS4   sample_inj0      the injector keeps the low half of the first staging         caught
                       word as payload flit 1
FS5   sample_rtr00     a router input's read register loads the VN0 entry for       caught
                       a VN1 flit too
FS6   sample_stg       the staging marks every first answer beat as the last        caught
FS7   sample_inj1      as FS4                                                       caught
FS8   sample_inj2      as FS4                                                       caught
FS9   sample_inj3      as FS4                                                       caught
FS10  sample_rtr10     as FS5                                                       caught
FS11  sample_rtr01     as FS5                                                       caught
FS12  sample_rtr11     as FS5                                                       caught
FS13  sample_ing       the ingress swaps the two halves of the staging word it        caught
                       writes
FS15  round_start      the mode unit starts a round on the group after the          caught
                       pointer's
FS16  sample_stg_cell  the staging's RAM port rotates the write data by one bit       caught by a
                       (FS14 on the write data gated by the buffer's valid bit)       helper
FG1   stg_gate         the staging's busy leaves out the wait for an announced        caught
                       first cell
FG2   stg_gate         the staging's busy leaves out its occupied slots               caught
FG3   stg_gate         the staging's busy leaves out the change of its               caught
                       pointer-jump judgement
====  ===============  ===========================================================  ==============

FS14 left the table when the write data of the staging RAM came to be gated by the write
buffer's valid bit, which changed its line, and FS16 applies the same fault to the new line
(its run is given with the staging cell job above).
FG1 to FG3 were run the same way, together, as bounded checks of 24 steps (12 cycles, as the
job steps twice a cycle). FG1 fails ``a_view_announced`` at step 5 (10 s), FG2 fails
``a_start_fresh`` at step 13 (13 s) and FG3 fails ``a_ahead_current`` at step 3 (10 s).

F1, F3 and F4 were run by ``dv/formal/mutants.sh`` as bounded checks of 16 steps (16 cycles, as
the drain jobs have one clock) on a copy of the tree holding those rows only. F1 and F3 fail the
timer invariant ``h_entry_timer_bound`` at step 3 (20 s and 21 s), and F4 fails
``a_release_after_drain`` at step 10 (30 s). F1 and F3 are caught by a helper, because the bound
job assumes the timer invariants that the timer job proves. After the checker took the
round-order rule, F4 was run again in the same way and failed ``a_release_after_drain`` at step
10 (12 s). F6 runs as a bounded check of 60 cycles, because a full sequencer needs more than
1 + 8P + 8 = 41 cycles to show the fault. Run by ``dv/formal/mutants.sh`` on a copy holding that
row only, it failed ``a_sequencer_frees`` at step 48 (5 s, on two cores). As a control, the
same bounded check of the unmutated job of that time ran by hand on a copy of the tree passed
steps 0 to 55 (about 9 minutes) and was stopped by hand in step 56, so the bound holds at step
48 without the fault. Since the bound is proved in three jobs, drain_seq asserts the beat
account beside the bound, and its engine for bounded checks goes on past a failed assertion,
so that the bound itself is shown failing. Run the same way on the split, F6 fails
``h_beat_account`` at step 9 and ``a_sequencer_frees`` at step 48 (69 s at a load average of
about 35, on the RTL with the sequencer's gain gated ahead of the skid buffer, and the same in
79 s before that change). The flit and stall helpers are assumptions in that run.

F6 takes the place of F5, which left the table because its line, the room of the sequencer's
old egress register (``wire eg_room = ~eg_valid_reg | eg_ready;``), is gone with the skid
buffer. F5 was the same fault on that register: a beat loaded only when the register was
empty. Its row stays in ``dv/formal/mutants.tsv`` as a comment line.

F2 was written for the whole-array sample job and now runs against the ejector link, which kept
the job name sample_once. The sample rows were run by ``dv/formal/mutants.sh`` on copies of the
tree holding one row each, one or two at a time, on the machine with other jobs running. F2
fails ``a_ejc_place`` at step 4 (18 s), FS1 fails ``a_seq_place`` at step 7 (46 s) and FS3 fails
``a_ejc_mask`` at step 4 (22 s). With the sample_seq helpers for the skid buffer, FS1 was run
again the same way and fails ``a_seq_place`` at step 7 (5 s, on two cores). The script copies
``dv/checkers`` into each copy as well, which both kinds of job read.

Once the ejector link was split into the sample_once jobs (section Sample once by unit
contracts), F2, FS2 and FS3 were run again by ``dv/formal/mutants.sh``, one row at a time on a
copy of the tree holding that row, against the new ``sample_once``, which asserts the four
contract properties and takes the helpers as assumptions one cycle late. FS2 fails
``a_ejc_ring_word`` at step 13 (76 s), F2 fails ``a_ejc_place`` at step 4 (12 s) and FS3 fails
``a_ejc_mask`` at step 4 (11 s). FS2 needs a complete cell, its fill decision three cycles
after its tail, its release and a read. Before the split, the same bounded check of 30 steps
had been stopped in step 6 after about four minutes, and FS2 was shown caught only by a run
with the bit-level engine by hand. An assumption can only remove traces, so each failure
found is a trace of the faulty design.

FS4 to FS12 were run by ``dv/formal/mutants.sh`` on copies of the tree holding one row each,
as bounded checks of 16 cycles (the injector rows) and 8 cycles (the router and staging rows). FS4 fails the helper
``trk_pay_kept`` at step 4 (8 s), as the entry takes the wrong half before any flit leaves. FS5
fails ``trk_held_once`` at step 5 (70 s), as a VN1 flit loses its mark in the read register.
FS6 fails ``a_stg_answer`` at step 5 (10 s). FS7 to FS9 fail ``trk_pay_kept`` at step 4 (6 to 7 s),
and FS10 to FS12 fail ``trk_read`` at step 5 (62 to 66 s), the marked VN1 flit's read register
losing its mark. The times include reading and preparing the
design, and the machine ran other work beside them. FS13 was run the same way as a bounded
check of 16 cycles and fails ``a_ing_sample`` at step 9 (21 s), and again at step 9 (212 s, on
three cores shared with other runs) once the job asserted the word stream as well. FS14 was run the same way as a
bounded check of 12 cycles and fails the helper ``h_trk_ram`` (the tracked bit in the RAM word)
at step 6 (64 s, and 15 s once the job was decided with bitwuzla, its bounded check still
using yices). The job is now proved, so the helper holds on the RTL without the fault. A read
of the word, where ``a_stg_cell_place`` sees the fault, needs 131 cycles (section Sample once
by unit contracts). We tried to reach it in the job's own bounded check: a check of 133 cycles
that skipped steps 0 to 129 and went on past failed assertions found ``h_trk_ram`` at step 130
and was then stopped by ``FORMAL_TIMEOUT`` at 1,800 s, and the same with bitwuzla was stopped
by hand. So the row stayed at 12 cycles and is caught by the helper. By hand, on a copy of the
tree with FS14 applied, ``dv/formal/cover/sample_stg_cell_place.sby`` (the narrowed inputs of
the cover run, only the two cell properties asserted, steps 130 to 132 checked) fails
``a_stg_cell_place`` at step 131 in 162 s, so the property itself catches the fault on a trace
of the harness.

FS14 then left the table, because its line is gone: the RAM port now gates the write data by
the write buffer's valid bit instead of the write enable. FS16 is the same fault on the new
line. Run by ``dv/formal/mutants.sh`` on a copy holding that row only, it fails ``h_trk_ram``
at step 6 (27 s), and by hand with ``sample_stg_cell_place.sby`` on a copy with FS16 applied
it fails ``a_stg_cell_place`` at step 131 (154 s). On the same RTL without a fault the check
passes steps 130 to 132 (581 s). FS14's row stays in
``dv/formal/mutants.tsv`` as a comment line.

With the pointer move derived in the harness, FS16 was run again by ``dv/formal/mutants.sh`` on
a copy of the tree holding that row only, and it failed ``h_trk_ram`` at step 6 (16 s) while
the job was not proved. Once the harness took the pointer rules and the job was proved again,
FS16 was run the same way and fails ``h_trk_ram`` at step 6 (15 s), a helper that the proof
now shows to hold on the RTL without the fault. By hand, on a copy with FS16 applied,
``sample_stg_cell_place.sby`` with the new wrapper fails ``a_stg_cell_place`` at step 132
(346 s, beside the cover run). The narrowed check was not run again on the RTL without the
fault, where the proof covers it.

FS15 was run the same way as a bounded check of 40 cycles and fails ``a_env_start_at_pointer``
at step 25 (1 s), and again at step 25 (7 s) with the pointer rules in the job. In simulation,
on a copy with FS15 applied, mode_a fails ``a_round_at_pointer`` of the mode checker at every
tile, beside the bench's own checks.

After the DRAIN assumption was removed, F1, F3, F4 and F5 were run again, one row at a time, each
by ``dv/formal/mutants.sh`` on a copy of the tree holding that row only. All four were caught:

====  ============  ==================================================  ======  =====
Id    Job           Failed assertion                                    Step    Time
====  ============  ==================================================  ======  =====
F1    drain_timers  ``h_trk_timer``                                     3       11 s
F3    drain_timers  ``h_trk_timer``                                     3       10 s
F4    drain_bound   ``a_release_after_drain``                           10      15 s
F5    drain_seq     ``a_sequencer_frees``                               48      12 s
====  ============  ==================================================  ======  =====

F5 has since left the table, and F6 takes its place (see above).

The same two faults F1 and F2 were applied to copies of
the tree and run in simulation with the SVA twins (seed 1):

* F1 in top_dead: ``a_release_after_drain`` fails at every tile, 30,696 times, while the
  scoreboard passes all 61 checks, so only the drain checker catches it. With the checker's
  round-order rule it fails in the same way (7,674 times at each of the four tiles, 61 checks
  passed);
* F2 in top_e2e_2x2: ``a_sample_value`` fails for four tracked samples, and the scoreboard
  reports two failures.

Known issues
------------

* The credit property is proved by units (section Credits and flits by unit). At tiles 1 to
  3 a VN1 response has no consumer and is dropped with its credit. No job proves that no
  response is addressed to those tiles.
* top_gap_jump passes on this release. A frame jump leaves no slot whose judgement differs
  between the old and the new pointer in any state we could build, so the test shows arrivals
  at a jump kept but cannot show the staging fault there.
* At 2x2 with E = P/2 and all sources a round takes about 270 cycles and BUSY is set in nearly
  every window, so commit_skew runs the F-engines at about 40% of the beat rate from START_TS.
  The specification runs that combination at full rate only with at most P/2 sources.
* The sequencer's bound ``a_sequencer_frees`` is proved by three jobs whose helpers (the beat
  account and the ``h_stall_*`` bounds, but for the stall run) have no concurrent twin in
  simulation. The whole-array
  drain bound is composed from the unit contracts and the order job, with the assumptions of
  the unit jobs checked only in simulation (section Whole-array drain bound).
* The sample property is proved by unit contracts for the ingress, staging, injector, router
  and sequencer links (section Sample once by unit contracts). The ejector link is split into
  36 jobs: ``sample_once`` proves the contract with the helpers assumed one cycle late, and
  32 of the 35 helper jobs pass. The other three had no answer from the induction step within
  the limits we gave them, so ``make formal`` fails on them. ``sample_once_vc_live_region`` was
  stopped by hand after 298 s on the RTL of commit 0d343ec (section Formal proofs), and
  ``sample_once_tail_live_region`` (15 minutes) and ``sample_once_vc_other_cell`` (1,080 s)
  were stopped in their last runs, on older RTL (section Sample once by unit contracts). At the
  ejector the property rests on the SVA twins and the scoreboard. That a round reads each
  channel offset once, the one step of ``a_env_cell_once`` that no job proves, is checked only
  in simulation.
* round_start proves the round starts of the mode unit at its outputs, on the plain clock.
  The staging cell job runs the staging on the plain clock too, so that a start never uses a
  start select that the staging's gated clock left stale rests on the design's argument (a
  closed slot keeps the staging busy and its clock on) and on the assertions of every test.
* The staging cell job assumes two pointer rules that no job proves. A frame move at a start
  leaves a frame's last group, which the mode unit keeps only while the ingress refuses a
  commit of fewer channels once START_TS has passed, and is asserted by ``a_ptr_frame_last``
  in every test. The first move after a round waits for a request of each of its cells, which
  rests on the injector's done term by reading and is not asserted. The mode checker's new
  assertions (``a_ptr_round_hold``, ``a_ptr_start_move``, ``a_ptr_frame_last`` and
  ``a_ptr_move_done``) passed in mode_a, mode_b, mode_random_state, mode_shrink_behind,
  top_e2e_2x2 and top_gap_step. With the expected value of ``a_ptr_start_move``, and in a
  second run that of ``a_ptr_frame_last``, changed by hand in the checker and then restored,
  mode_a failed on that assertion, so a start and a frame move at a start are reached there.

* The SA-I hold and the SA-O ranks are proved only on the router at (0, 0) without forks
  (sa_rtr00, section Switch allocation of the router), on the router of commit b59a3b5. Its
  progress bound holds only for a head that nothing else competes with. The link contracts
  limit neither the rate of VN1 flits nor the length of a packet, so no job bounds a head's
  wait under competition. In simulation ``a_top_head_passed`` bounds the heads that pass a
  top-class head, and the order of heads is tested by rtr_head_order, rtr_head_order_south
  and the rank cases of the router bench.
* No mutant row and no router bench case stands on the rule that lets a cell of the other VC
  that holds its downstream VC go ahead of the second branch of a held forking cell. Only the
  target 2 window at offset 2 (top_bf_target2_o2, 4x4) shows it, which is too slow for a row's
  test.

Not yet covered
---------------

Every corner case that the requirements list has a top-level test.

Running
-------

Each test is one simulator run of ``dv/tb/top/top.f`` with top ``tb_top``, the plusarg
``+TEST=name`` and, for 2x2, the defines ``EUF_TB_MESH_X=2`` and ``EUF_TB_MESH_Y=2``, started
from the build of those defines (section Build and run times). The numpy test needs the vectors
first::

    python3 dv/scripts/gen_vectors.py --out dv/tests/cases

``dv/tb/top/ideal.f`` builds the same bench around a behavioural stand-in of the fabric with the
ports of ``euf_top``. It is used only to check the bench, the model and the scoreboard against
one another, and no result of the design comes from it. The bench also builds and runs in
Verilator 5 (``--binary --timing --assert``, with ``--unroll-count 1 --unroll-stmts 1`` to keep
the test tasks from being unrolled into one very large function).

Test tiers
----------

``make test`` is the CI tier. It runs every unit bench test, every top-level test at the
smallest array that shows its purpose, and the measurement of every target at 4x4 with its
full 50,000-cycle window (targets 1 to 4 and the RFI targets). ``make regress`` runs every test
of the suite, outside CI, and is run in full on the final tree before each release. Both use
the same builds, the same longest-first order, the same summary and the same known issues.

``TESTS`` in ``dv/tests/suite*.mk`` is the whole suite, and ``REGRESS_ONLY`` names the tests that
run in ``make regress`` alone. ``make test`` runs ``TESTS`` without them, and its summary gives
the number left to ``make regress``. ``TIER=regress`` gives ``make test-times``, ``make
test-order`` and ``make fcov`` the tests of ``make regress``, and ``make coverage`` always takes
the whole suite. Tests named on the command line (``make test TESTS=...``) all run, whatever
their tier. ``make test-order`` keeps the old time of every test it did not run, so the order
file holds the times of both tiers.

We went through the 63 top-level tests that run at 4x4, with their tasks and the interface
specification. A 4x4 test runs in ``make regress`` alone only where a 2x2 form of the same task
runs in ``make test``. Each 2x2 form keeps every check of its 4x4 form, and its arguments differ
only where the 2x2 array requires it: source and egress counts of the same mode codes, the ports
that a case names, and the schedule, because the reference schedule exists only at 4x4. The
reset schedule at 2x2 is the rotation, and the mode tables there are the rotation as well. Each
2x2 form passed in one run on the current tree (test plan tables above).

================================  ===============================  ================================================
Test (make regress only)          2x2 form in make test            Reason
================================  ===============================  ================================================
top_e2e                           top_e2e_2x2                      the sample mapping and every check are the same
                                                                   for P sources, and 16 sources at full load run
                                                                   in the target tests of make test
top_test_en                       top_test_en_2x2                  the clock gates are per tile and unit, and an
                                                                   open gate changes no data at any array size
top_dead_midcell                  top_dead_midcell_2x2             a death in mid-cell, the link timeout and the
                                                                   masks are judged per source at the ingress and
                                                                   the ejector
top_hdr_backward, top_hdr_dup,    top_hdr_backward_2x2 and the     headers are judged per port by the ingress, and
top_hdr_gap, top_hdr_flip,        others with ``_2x2``             the pointer waits for every source alike
top_hdr_short, top_hdr_long
top_commit_halve                  top_commit_halve_2x2             the commit from P to P/2 sources with cells in
                                                                   flight takes the same codes at 2x2 (4 to 2)
top_skew_past, top_late_groups    top_skew_past_2x2,               the staging window and lateness are per port
                                  top_late_groups_2x2
top_nack_after_down               top_nack_after_down_2x2,         the link timeout, the stream and the nack bits
                                  top_nack_after_down_44_2x2       are per port, and the commit is decided alike
                                                                   at every tile
top_nack_layout_position          top_nack_layout_position_2x2,    the stream position and the nack bits are per
                                  top_nack_layout_position_44_2x2  port, the resynchronised port is named by P, and
                                                                   the commit is decided alike at every tile
top_nack_layout_restart           top_nack_layout_restart_2x2,     the stream position, the high water and the
                                  top_nack_layout_restart_44_2x2   nack bits are per port, and the commit is
                                                                   decided alike at every tile
top_mode_88_16_16_1k and the      the same names with ``_2x2``     the modes are codes of P (P, P/2 and P/4
other five mode tests                                              sources, P and P/2 egress ports), and every
                                                                   check of the test is made at 2x2 as well
top_mode_walk_a, top_mode_walk_b  top_mode_walk_a_2x2,             commits under traffic, their activation at
                                  top_mode_walk_b_2x2              every tile and the table switch do not depend on
                                                                   the array size
top_mode_stall                    top_mode_stall_2x2               a commit that lands in an X-engine stall
top_rfi_detect                    top_rfi_detect_2x2               detection is per block at the egress tile
top_rfi_regs                      top_rfi_regs_2x2                 the register map and the table of every tile
top_rfi_random                    top_rfi_random_2x2               the same random walk of rq, detect and zero,
                                                                   with eight frames at 2x2
top_rfi_counters_irq              top_rfi_counters_irq_2x2         counters and the interrupt per tile; the second
                                                                   tone moves from source 12 to source 1
top_rfi_commit_modes              top_rfi_commit_modes_2x2         commits of rq, detect, zero, format and E
                                                                   under traffic at P/2 sources, with the table
                                                                   entries of tiles e and e + P/2
top_stream_short,                 the same names with ``_2x2``     the stream position and the barrier bits are
top_stream_last_drop,                                              per port, and the pointer waits for every
top_stream_commit,                                                 source alike
top_stream_commit_lto
top_target1, top_target1_44,      top_target1_ref,                 targets 1 and 2 are measured on the reference
top_target2                       top_target1_44_ref,              schedule, and the rotation schedule is the reset
                                  top_target2_ref at 4x4           schedule of every 2x2 test
top_window_reads_44               top_window_reads at 4x4          the cells of a round take the same links in both
                                                                   formats, so the 4+4 reads cross the same VN1
                                                                   paths as the 8+8 reads
top_random_state_full             top_random_state_a,              a start from random state, run at 2x2 from two
                                  top_random_state_b,              draws, and for a router with all five ports in
                                  rtr_random_state                 the router bench
top_bf_target1_o6,                top_bf_target1,                  the same task and window at offset 5, and
top_bf_target1_44_o22             top_bf_target1_44 at 4x4         every offset in the 4x4 sweeps
top_bf_sweep, top_bf_sweep_44,    top_bf_sweep_44_2x2,             each 4x4 sweep runs 32 frames, and at 2x2 no
top_bf_sweep_2x2                  top_bf_target1 and               offset falls behind
                                  top_bf_target1_44 at 4x4
top_bf_target2_o0, _o6 and _o10,  top_bf_target2 and               the same task and window at offsets 5 and 2 in
top_bf_target2_44_o16, _o18,      top_bf_target2_o2 at 4x4         8+8, and every offset of both formats in the
_o22 and _o26                                                      4x4 sweeps
top_bf_regs                       top_bf_regs_2x2                  the same task reads the registers and the
                                                                   selection of every tile at both sizes
================================  ===============================  ================================================

These 4x4 tests stay in ``make test``, each for its reason:

* Target measurements at 4x4 with their full windows: top_target1_ref, top_target1_44_ref,
  top_target2_ref, top_target3_bypass, top_target3_bypass_44, top_target3_idle,
  top_target4_skew, top_rfi_target1, top_rfi_target1_detect, top_rfi_target1_detect_44,
  top_rfi_target2 and top_rfi_target3_idle.
* The reference schedule or another 4x4 table as such: top_sched_reload, top_sched_reset,
  top_sched_reset_short, top_recycle (its recycling schedule at 8 egress ports), and
  top_rfi_last_cell and top_rfi_last_cell_dead (the tile whose slot 15 of the 4x4 reset
  schedule holds a channel offset).
* Idle tiles 8 to 15 of the 8-source modes: top_power_wake and top_staging_wake.
* The longest VN1 paths and the full tile count within the 256-cycle tile-window bound:
  top_window_reads, top_xeng_stall_reads, top_xeng_stall_long and
  top_rfi_reset (a table read at the farthest tile in the first cycle after reset).
* 16 sources as such: top_xeng_pause and top_dead_full (full load on the reference schedule,
  with their recovery and round figures at 16 sources), top_rfi_latency
  (4 sources into 16 egress ports, so that every release finds the sequencer empty) and
  top_rfi_latency_s8 and top_rfi_latency_s16 (the header delay 5 + min(S, 6) at S above 6).
* top_rfi_table_race, whose release count and sweep are written for 8 egress ports. We did not
  make a 2x2 form of it.

The CPU time of the two tiers is estimated below in CPU seconds of the simulator runs, from three
kinds of figure. Measured are the 130 times of the two-core CI run of release 1.0 (section CI on
two cores), as ``dv/tests/times.tsv`` held them before the tiers, the five RFI tests whose times
the section RFI flagging and requantization gives (top_rfi_latency, top_rfi_latency_s8,
top_rfi_latency_s16, top_rfi_random and top_rfi_random_2x2), and our single runs of the 22 new 2x2
forms and of top_rfi_counters_irq and top_rfi_commit_modes at 4x4. The 28 top-level tests and 22
unit bench tests that have no time at all are estimated: a target 1 test at 230 s (the mean of the
four target 1 tests in the file), top_rfi_target2 as two target 2 runs (271 s),
top_rfi_target3_idle as top_target3_idle (211 s), another 4x4 test at 121 s (the median of the 34
other 4x4 tests), a 2x2 top-level test at 19 s (the median of the 32 in the file) and a unit bench
test at 1.5 s.

==========================  ==============  ==============  ==============
Part                        Old make test   New make test   make regress
==========================  ==============  ==============  ==============
Tests                       187             183             209
Measured (s)                10,461          7,128           11,184
Estimated (s)               2,251           2,010           2,251
Total (s)                   12,712          9,138           13,435
On two cores (min)          106             76              112
==========================  ==============  ==============  ==============

The new ``make test`` takes about 28% less CPU than the old one. The 35 4x4 tests that stay in it
take about 7,100 s of its 9,100, of which the 15 target measurements take about 3,000. With lint,
elab and ``make mutants`` (each mutant row lints the 4x4 array, about 50 CPU seconds) the whole
``.ci/run`` would still take about 100 minutes on two cores by this estimate, past the aim of 90.
The times of the file were taken on a loaded machine, and single runs here vary by about a third
with the load (top_mode_88_16_16_1k took 70 s against 101 s in the file, top_hdr_dup 151 s against
99 s), so the estimate is rough, and no tier was run whole to measure it.

Weaknesses of the split:

* The header, death, commit, skew and mode cases run at full load on the reference schedule
  only in ``make regress``. In ``make test`` they run on the rotation of the 2x2 array, whose
  mesh has no router with more than two neighbours and no path longer than two hops.
* The variant schedule of 8 sources and 8 egress ports is committed in ``make test`` only by
  top_target3_idle and top_rfi_target3_idle, and under a commit walk only in ``make regress``.
  At 2x2 every mode table is the rotation, so top_mode_stall_2x2 and top_rfi_commit_modes_2x2
  commit no new table, and their check of the table switch sees the same table on both sides.
* By the cover lines of one run of each, the 2x2 forms hit fewer functional cover bins than their
  4x4 forms (11 of 27 for top_hdr_dup, 27 of 47 for top_rfi_commit_modes). Missing at 2x2 are
  the lookahead refusals at the router inputs (``rtr_bypass``), a VN1 flit beside VN0 traffic
  (``rtr_vn1``) and, in the mode stall and the RFI commit walk, the schedule reload with cells
  in flight (``top_commit``). We did not run ``make fcov`` over a whole ``make test``, so it is
  not shown that the 4x4 tests left in it hit these bins.
* We ran the 21 4x4 forms of the tasks changed for 2x2 again after the change, one run each
  (``make test TESTS=...``), and all passed (top_mode_stall with its change at cycle 8,930 as
  before). Their times in ``dv/tests/times.tsv`` are from these runs. top_e2e, top_test_en,
  top_rfi_detect, top_rfi_regs and top_rfi_random, whose tasks did not change, were not run
  again.
* ``make regress`` was not run in full on this tree.

Build and run times
-------------------

``make test`` builds each bench once for each set of build options and runs every test of that
build from it. The build options of a test are the parameters, macros and random start state
among the options of its entry in ``dv/tests/suite*.mk``, and its plusargs and seed go to the
run alone. The Makefile splits the two by the option lists of ``tools/tools.mk``, so an entry
written in the usual form (``BENCH_x``, ``TOP_x``, ``ARGS_x``, ``SEED_x``) gets its build with
no change. The 108 tests share 11 builds. The six tests from a random start state are built in
their own run, because the simulator does not keep that build. Every build is made before the
first test starts, and a test run alone (``make build/test/NAME.rc``, as the mutant runner does)
makes its own build first.

Tests start longest first, by the CPU times of ``dv/tests/times.tsv``. ``make test-order``
writes that file from the times of the last ``make test`` (``TIER=regress`` for ``make
regress``) and keeps the old times of the tests it did not run, and ``make test-times`` prints
the same times as the table below. A test without a time takes the longest time of a test of its
build, and a test whose build has no time at all starts ahead of the others, so that a new full
size test is not left to the end of the run.

The time of a run includes the code that the simulator generates for the parts of the bench
that the test reaches. The build step itself is short beside it, a few seconds of CPU for the
top bench, so building once saves little of a test's time. Most of the time is simulation.

Simulator choice
~~~~~~~~~~~~~~~~

We timed two top-level tests at 4x4 in the event-driven simulator that ``make test`` uses, in
the simulator's compiled mode (its Verilator-style interface) and in Verilator 5.052 itself, with
one thread and with ``--threads 2``. The three compiled builds take the options of ``make
coverage`` less its coverage (``-O1``, ``--assert``, ``--timing``, unique X values). Each run
passed its test with the same closing line. The machine carried the other work of this change
throughout (load average 15 to 28 on 8 cores), so a figure can be a third high against a quiet
core, and the figures of one column that ran back to back under one load compare best.

==============================  ========================  ============  ===================
Simulator                       Build                     top_e2e (s)   top_rfi_target1 (s)
==============================  ========================  ============  ===================
event-driven, as in make test   2 s from the cache        61, 88        129
compiled mode                   7 s                       166           742
Verilator, one thread           268 s + 295 s C++ (4)     46, 66        165
Verilator, ``--threads 2``      536 s + 1,159 s C++ (2)   124           481
==============================  ========================  ============  ===================

The run figures are CPU seconds of the run alone, the build figures wall time, with the number
of C++ jobs in parentheses. The second top_e2e figure of the event-driven simulator and of
Verilator with one thread, and the figure with two threads, ran back to back under one load. The
runs with two threads had two cores of their own, and their CPU seconds are those of both.

Verilator runs top_e2e about a quarter faster than the event-driven simulator and
top_rfi_target1 about a quarter slower, and a build of the top bench costs it 10 to 28 minutes,
against seconds. The suite has two top bench builds (4x4 and 2x2), and their Verilator builds
alone would take longer than the CPU that Verilator saves in the 4x4 tests of ``make test``. Two
threads gave no gain on two cores, and the compiled mode of the simulator is several times
slower. Every bench of ``make test`` and ``make regress`` therefore stays on the event-driven
simulator, and Verilator keeps running the whole suite in ``make coverage``, so both stay working.

Top bench
~~~~~~~~~

Two changes made the top bench cheaper per cycle, with every check, assertion and measurement
window as before:

* The four wide buses of each tile (staging and ejector RAM inputs, sequencer and ingress
  registers) reached the power monitor through wires of the monitor's width of 8,192 bits, which
  the simulator updated whenever a bus changed, whether or not a test watched that tile. They are
  now carried at a bound of their own (1,024, 2,048, 4,096 and 2,048 bits against 524, 1,056,
  3,060 and 896 bits at 4x4), and a bus past its bound still stops the run. The value handed to
  the monitor is zero-extended to its width as before, so every count is unchanged.
* The reference model built each egress beat sample by sample, and fetched the ingress beat of
  every sample again, although the samples of one egress beat come from one ingress beat. It now
  fetches it once per beat and copies each sample as a part-select instead of bit by bit.

We ran each test below once before and once after the changes, each with an empty cache, on the
shared machine (load average 33 to 46 on 8 cores). The logs are identical line by line.

======================  ===========  ==========  ======
Test                    Before (s)   After (s)   Change
======================  ===========  ==========  ======
``top_e2e``             326          247         -24%
``top_target3_idle``    598          527         -12%
======================  ===========  ==========  ======

The figures are CPU seconds of the simulator. Timing on this machine varies by several percent
from run to run, and each figure is a single run. The 4+4 path of the model was compared on
``top_target1_44``, whose log after the changes is identical to that of the run below. Its two
times were taken under different loads and are not compared.

Checker cost
~~~~~~~~~~~~

We measured what the bound checkers, the monitors and the reference model cost in a full-size
test. Each figure below is the CPU time of one run of the test as ``make build/test/NAME.rc``
makes it (the build step into an empty cache, then the run), taken from a scratch copy of the
tree outside the repository and pinned to one core with ``taskset -c 2`` or ``taskset -c 3``.
Other jobs kept the machine at a load average of 19 to 28 on 8 cores throughout. Two runs of
the same bench, one on each core at the same time, differed by up to 14%, and runs of the
unchanged bench of ``top_e2e`` spread from 63 to 100 s, so only differences well past that
spread are read.

The checkers were left out by deleting their bind statements in the scratch copy. Every bench
below ran the whole of ``top_e2e`` to the same end time and passed.

=============================================================  ==================
Bench (``top_e2e``, 4x4)                                       Run CPU (s)
=============================================================  ==================
every checker bound (the product)                              63 to 100 (8 runs)
no bound checker (29 bind statements left out)                 12, 13
only the sample checker                                        12
only the drain checker                                         11
only the link contracts                                        15
only the two RFI checkers                                      17
only the six tracking checkers                                 42
only one tracking checker (each of the six in turn)            12 to 15
only the 15 unit checkers (router, staging, ejector and more)  37
only the router checker                                        19
only the router coverage                                       14
scoreboard that takes every beat without the model             67
=============================================================  ==================

The bound checkers take about four fifths of a ``top_e2e`` run. The router checker is the
largest single one, and the tracking checkers together are the largest group. The sample and
drain checkers cost nothing that we could see, and neither did the model: a scoreboard that
took every beat unchecked gave the same time (that bench checks nothing, and it passed only
because ``top_e2e`` has no RFI counts). The RFI monitor was not measured alone.

The costs do not add. The six tracking checkers cost 29 s together and 0 to 3 s each alone. A
run from an empty cache includes the code that the simulator generates for the parts of the
bench that the test reaches. Four runs of the product bench in turn, each from the cache that
the runs before it had filled, took 84, 70, 49 and 20 s, so most of a run from an empty cache
goes into that code, and we take the checkers' share to be mostly their code. Those four runs
shared the cores with other runs of ours.

The changes, with every assertion, check and scoreboard comparison as before:

* The router checker reads the control bits and the head destination of its ten links through
  narrow views, so its combinational blocks no longer run again on every payload change, and
  no block copies a whole flit except to queue or compare it. The router coverage copies the
  control bits only.
* The 80 link checkers of the top checker take the control bits of a flit without its
  payload, which they never read.
* The router tracking checker copies a flit only when it is valid, and the ejector tracking
  checker reads its head fields and tracked bit from the link in place.
* The RFI and cell monitors visit the tiles only in cycles with a head, tail or release, and
  the power monitor skips tiles and units whose bits are all known zero.
* The model computes the power and the clip count of a block in one pass over its ingress
  beats instead of two.

The same pairs of runs before and after the changes, each pair started together with one run
on each core:

=====================  =======================  ======================
Test                   Before, run CPU (s)      After, run CPU (s)
=====================  =======================  ======================
``top_e2e`` (4x4)      73.8, 65.5               66.2, 73.7
``top_rfi_target1``    169.0                    173.8
``top_e2e_2x2``        21.1, 18.3               19.4, 22.5
=====================  =======================  ======================

The changes make no difference that these runs can show. They take work out of every cycle,
but a run from an empty cache is mostly the code that the simulator generates, and they leave
that code nearly as large. From a warm cache (the third of three runs in one cache, before and
after side by side on the two cores) ``top_e2e`` took 23.1 s before and 21.6 s after, and
``top_e2e_2x2`` 5.9 s and 5.8 s, which is also within the spread. What the checkers cost in
CI therefore lies in the code generated for them, which these changes do not reduce.

Each changed checker still fails a test on the fault that it is there for. Every fault was
planted in a scratch copy of the RTL (these are deliberate test bugs, not part of the product):

=============================================  ======================  ===============================================
Fault in the scratch copy                      Test                    Result
=============================================  ======================  ===============================================
router output data, top payload bit inverted   ``top_e2e_2x2``         fails: ``a_flit_order`` (router checker),
                                                                       ``a_rtr_exit_once`` (router tracking checker)
router output control, VC bit inverted         ``top_e2e_2x2``         fails: ``a_credit_conserved`` and
                                                                       ``a_la_then_flit`` (link checkers)
ejector ring write data inverted               ``top_e2e_2x2``         fails: ``a_ejc_ring_word`` (ejector tracking
                                                                       checker), ``a_sample_value``, scoreboard
ejector tail tag, bit 0 inverted               ``top_e2e_2x2``         fails: 5,760 tails without a head (cell monitor)
router ``obs_hop`` counts VN1 flits            ``top_target3_bypass``  fails: HOPS and BYPASS against the power
                                                                       monitor, ``a_obs_bypass``
requantizer clip count held at zero            ``top_rfi_random_2x2``  fails: SATURATED 0 against the model's count
RFI detection never asserted                   ``top_rfi_random_2x2``  fails: ``a_decision_value``, scoreboard
=============================================  ======================  ===============================================

After the changes ``top_e2e``, ``top_e2e_2x2``, ``top_rfi_target1``, ``top_random_state_a``,
``top_dead_full``, ``top_rfi_random``, ``top_rfi_random_2x2``, ``top_xeng_stall_reads``,
``top_commit_halve`` and ``top_target3_bypass`` passed under ``make``. The top bench was not
built in Verilator after the changes.

Times by test
~~~~~~~~~~~~~

The table gives the CPU seconds of each build step, which the tests of that build share, and of
each run, from ``make test-times`` after the ``.ci/run`` measurement below, longest first. Those
runs used the top bench before the two changes above. They shared two cores with the rest of a
loaded machine, and a CPU second there buys less work than on an idle core, so the figures
are high against a quiet machine and serve for the order more than as a budget.

======================  =======================================================================================================================  ===========  =======
Test                    Bench and build options                                                                                                  Compile (s)  Run (s)
======================  =======================================================================================================================  ===========  =======
``top_target1``         dv/tb/top/top.f tb_top                                                                                                   6.2          395.8
``top_target1_44_ref``  dv/tb/top/top.f tb_top                                                                                                   6.2          386.9
``top_target1_44``      dv/tb/top/top.f tb_top                                                                                                   6.2          382.5
``top_xeng_pause``      dv/tb/top/top.f tb_top                                                                                                   6.2          381.7
``top_target1_ref``     dv/tb/top/top.f tb_top                                                                                                   6.2          380.3
``top_dead_full``       dv/tb/top/top.f tb_top                                                                                                   6.2          326.2
``top_dead_midcell``    dv/tb/top/top.f tb_top                                                                                                   6.2          306.6
``top_hdr_backward``    dv/tb/top/top.f tb_top                                                                                                   6.2          295.4
``top_hdr_dup``         dv/tb/top/top.f tb_top                                                                                                   6.2          287.6
``top_hdr_flip``        dv/tb/top/top.f tb_top                                                                                                   6.2          255.7
``top_hdr_gap``         dv/tb/top/top.f tb_top                                                                                                   6.2          255.4
``top_target2_ref``     dv/tb/top/top.f tb_top                                                                                                   6.2          241.4
``top_target2``         dv/tb/top/top.f tb_top                                                                                                   6.2          241.3
``top_recycle``         dv/tb/top/top.f tb_top                                                                                                   6.2          212.1
``top_bad_ts``          dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          50.8
``top_commit_skew``     dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          47.6
``top_errors``          dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          42.5
``top_halt_resume``     dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          40.0
``top_commit_dead``     dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          39.0
``top_reset``           dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          38.0
``top_silent``          dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          37.9
``top_commit_add``      dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          37.1
``top_dead``            dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          35.8
``top_skew``            dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          32.9
``top_e2e_2x2``         dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          31.8
``top_backpressure``    dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2                                                   2.6          31.3
``top_random_state_a``  dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2 --two-state=random:7 --two-state-module euf_top   in run       22.7
``top_random_state_b``  dv/tb/top/top.f tb_top +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2 --two-state=random:11 --two-state-module euf_top  in run       22.1
``stg_random_state``    dv/tb/stg/stg.f tb_stg --two-state=random:3 --two-state-module euf_stg                                                   in run       8.5
``mode_random_state``   dv/tb/mode/mode.f tb_mode --two-state=random:7 --two-state-module euf_mode                                               in run       2.4
======================  =======================================================================================================================  ===========  =======

30 tests, 2 builds: 9 s of CPU to build and 4869 s to run.

Not measured (78): rtr_all_a, rtr_all_b, rtr_all_c, inj_a, inj_b, ejc_a, ejc_b, mode_a, mode_b,
smoke_2x2, smoke_4x4, stg_a, stg_small, top_model, top_e2e, top_numpy, top_hdr_short,
top_hdr_long, top_commit_halve, top_xeng_stall_reads, top_xeng_stall_long, top_target4_skew,
top_skew_past, top_late_groups, stg_timer_off, stg_hunt_header, stg_refill_lost,
stg_refill_abort, stg_view_end_refill, stg_timer_off_small, stg_hunt_header_small,
stg_refill_lost_small, stg_refill_abort_small, stg_view_end_refill_small, mode_shrink_behind,
top_drain_short, top_drain_short_s1, top_dead_two, top_apb_refusals, top_commit_stall_small,
top_mode_steps_small, top_halt_resume_b, top_halt_resume_c, top_stale_arrival,
top_mode_88_16_16_1k, top_mode_44_16_8_4k, top_mode_88_8_8_8k, top_mode_44_8_16_1k,
top_mode_88_4_16_4k, top_mode_44_4_8_8k, top_mode_walk_a, top_mode_walk_b, top_mode_stall,
top_sched_reload, top_sched_reset, top_sched_reset_short, top_target3_bypass,
top_target3_bypass_44, top_target3_idle, top_power_wake, top_test_en, rtr_la_free, rtr_la_two,
rtr_la_vs_buf, rtr_la_nocredit, rtr_la_swap, rtr_la_local, rtr_la_reset, rtr_bypass_random,
rtr_random_state, rtr_bypass_random_b, rtr_bypass_random_w64, top_window_reads,
top_window_reads_44, top_staging_wake, top_mode_walk_wide, top_random_state_full, rtr_gate_wake.

CI on two cores
~~~~~~~~~~~~~~~

We ran ``.ci/run`` on a fresh clone of the first commit of the build restructure, with an empty
``HOME``, under ``taskset -c 0,1`` so that ``nproc`` gave 2. That commit came before the top
bench changes and before the fix that makes every build ahead of the first test, so in that run
a test that had waited for its build could start out of the given order. Other jobs shared the
machine throughout (load average 10 to 46 on 8 cores), and the two cores did not run the flow
alone. We stopped the run after 112 minutes. By then both lint builds had passed and 30 of the
108 tests had finished, all of them passing, and the elaboration check and the mutants had not
started. ``make elab`` passed in a run of its own on the same RTL.

The aim is ``.ci/run`` within 90 minutes on two cores, and it was not shown. The full-size tests
decide it. 43 of the 108 tests run on the 4x4 array, and the 14 of them measured took 212 to 396
CPU seconds each (mean 311) on the shared cores. At that mean the 43 alone would take about 111
minutes on two cores, before the top bench changes and on a loaded machine, which is past the
aim. This is an estimate from part of the suite, not a measured CI time. The build step takes a
few seconds of CPU for each of the 11 builds, so building once removes little of it. Each mutant
row lints the 4x4 array in its own copy before its test (about 50 CPU seconds of Verilator
each), and ``make mutants`` adds that after the tests.

We ran ``.ci/run`` a second time in the same way on the merged tree with the build restructure,
the build-first order and the top bench changes, at the commit before the last step tests and
the read-timing case. The two cores were pinned, but the coverage run, a synthesis run and the
gate-level test ran on the other six and could take turns on these two. Lint, the 130 tests and
elab took 76 minutes (from 07:24 to 08:40 by the clock of the machine), and every test passed
but top_gap_step, then a known failure with the expectation that has since been corrected.
The mutants then took 20 minutes (38 killed, M02 waived as proved), so the whole run took
5,749 s, about 96 minutes, against the aim of 90. The times of every test of that run are in ``dv/tests/times.tsv`` (``make
test-order``), so later runs start the full-size tests first. The 4x4 tests took 101 to 367 CPU
seconds each in it, and the mode and target tests are the longest.

CI with the test tiers
~~~~~~~~~~~~~~~~~~~~~~

Release 1.1 ran lint, test and elab in 86 minutes on eight cores beside other work, and its
mutants took 21 more, with five equivalence jobs of 300 to 1,800 s each among them. The CI of
release 1.0 had already taken 96 minutes on two cores, before the RFI tests doubled the time of
a top-level run. Four steps brought it down, each measured as the sections above give:

* The simulator. Every bench stays on the event-driven simulator (section Simulator choice).
  Verilator's builds of the top bench cost more than it saves.
* The checkers. Their per-cycle work is smaller, with no measurable change in run time,
  because most of a cold run's time is the code that the simulator generates for the bound
  checkers (section Checker cost).
* The tiers. ``make test`` runs 181 tests against 187 before, and the 4x4 array only where the
  purpose needs it (section Test tiers), about a third less CPU by the estimate there.
* The mutants. Each row runs against its fastest killing test, and the rows run in the same
  make as the tests, in the slots that the tests leave idle. The five proved rows left the
  table with their lines, so no equivalence job runs in CI any more (section Mutants).

We then ran ``.ci/run`` twice on a fresh clone of main, with ``env -i`` so that only ``PATH``,
``CI=true`` and an empty ``HOME`` reached it. Both runs passed: lint, 181 of 181 tests with no
known failure, elab, and 47 of 47 mutant rows killed.

=========================  ========  =========================================  ========
Run                        Commit    Cores                                      Time
=========================  ========  =========================================  ========
two cores                  c5468c2   ``taskset -c 0,1`` (``nproc`` gave 2)      3,450 s
eight cores                1faf4c5   ``taskset -c 0-7``                         1,235 s
=========================  ========  =========================================  ========

In the two-core run the other six cores carried a layout, a synthesis, a formal job and the 31
regress-only tests for its first 45 minutes, and were idle for the rest. Every mutant row had
finished 20 minutes into the run, between the long 4x4 tests. No test took more than 254 CPU
seconds (top_rfi_latency, at 4x4), and no 2x2 top-level test more than 63.
The eight-core run had the machine to itself. Its commit adds the port budgets and the layout
settings to that of the two-core run, which change no file that CI reads but ``tools/tools.mk``,
whose new layout variables CI does not use.
