Design review
=============

The plan was reviewed twice before design work, each time by reviewers who had no
part in it and who worked concrete cases through it. The table keeps every fault that
was shown, with its fix and the test or run that covers it.

The first review found thirteen faults.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The deciding window opened after the last slot's cell had started, so every
       round took 136 cycles, the same as the arrival rate. One late done bit lost a
       slot for good and the skew margin drained away.
     - high
     - The last slot of a round is its deciding window. done means every earlier cell
       has started and the last cell is held with an empty local VC reserved, so rounds
       run back to back at 128 cycles.
     - inj_a (four rounds 128 cycles apart, done high in every last slot), top_target1_ref
       (no window lost at full load), top_xeng_pause (backlog drains at the egress limit of
       129 cycles per round, nothing lost)
   * - 2
     - A head bypassed, its first payload flit lost switch allocation and was
       buffered, and the second payload flit bypassed ahead of it. Two time samples
       swapped places.
     - high
     - A flit bypasses only if its own input VC is empty and not being written, and
       once a flit of a cell is buffered the rest of the cell follows through the
       buffer.
     - rtr_la_swap (the case timed at each flit of a cell), make model (router_vc;
       router_vc_weak shows the swap), a_bypass_rule and a_flit_order of the router checker
       in every test with a router (rtr_all_a to c, the rtr_la cases, top_target1_ref,
       top_target2_ref, top_e2e, smoke_4x4)
   * - 3
     - done carried no round, so the window after a start saw every bit set and closed
       the new round before its cells had left. The drain timer then masked half of
       every block.
     - medium
     - done counts for a round only in windows at or after its last slot, and a tile
       loads its bits after the previous decision has taken effect.
     - make model (barrier), mode_a (a_no_early_close in the mode checker), top_target1_ref
       (full load, every block with a full mask)
   * - 4
     - A halt longer than the staging window, then a resume with a later START_TS, left
       every slot holding groups older than the pointer. Every new group overflowed and
       forced skips outran arrivals, so output stopped until reset.
     - high
     - A slot whose group is older than the pointer, and not under release, is stale
       and is freed by the next arrival (counted late). FORCE needs the group itself.
     - make model (barrier_halt_resume), stg_a (stale and scrub cases), mode_a (halt and
       resume), top_halt_resume (10,000-cycle halt, resume by commit, no reset)
   * - 5
     - One flipped high timestamp bit looked like a forward gap. The expected timestamp
       jumped, every later frame looked backward and the port was masked for good.
     - high
     - A header more than one frame ahead of the pointer's frame is a header error
       unless the next header follows it in sequence.
     - top_bad_ts, stg_a (header error and resynchronisation)
   * - 6
     - A commit from 16 to 8 sources during an X-engine stall let blocks of the new
       layout overwrite unreleased blocks of the old one, which left under the old
       header with a full mask.
     - high
     - Superseded by the ejection ring of second-review case 4. Every round records
       its own layout and base in the round table.
     - make model (barrier_shrink_dead), top_commit_dead, ejc_a (layout changes)
   * - 7
     - START_TS was checked only against the pointer. A port running ahead had already
       taken the START_TS frame under the old format, and from an idle fabric a stale
       START_TS made the pointer skip for minutes.
     - medium
     - Two-window commit with a nack bit for a bad schedule table, a layout change
       whose START_TS the port has passed, or an idle start whose START_TS the stream
       is more than a frame past.
     - make model (barrier), smoke_2x2 (refused commit), stg_a (start bits), mode_a (every
       nack cause)
   * - 8
     - Groups dropped at every port after an X-engine stall were skipped by the
       pointer, and no egress showed them or a mask for them.
     - medium
     - A skipped group makes no block. Its samples count as masked, the reference
       model predicts the missing blocks, and skipped groups are counted.
     - top_errors (skipped groups make no block, SKIPS), top_recycle
   * - 9
     - At 4+4 the sequencer read each flit again for the odd time sample, so ejection
       bursts collided with it and a block took 144 cycles against 136.
     - high
     - The sequencer reads each 4+4 flit once and holds the second time sample.
     - top_target1_44_ref, ejc_a (one beat per cycle at 4+4)
   * - 10
     - The injector wrote every head into a local VC with no lookahead, so the source
       router never bypassed and the ceiling was 71% against the 70% target.
     - medium
     - The injector sends a lookahead one cycle before each head.
     - inj_a (lookahead one cycle before every flit), top_target3_bypass (98.1% of VN0
       flit-hops bypass at full load)
   * - 11
     - Single spectra behind each header would need T-1 whole spectra buffered before
       a cell completes, 96 KB to 768 KB against 64 KB.
     - high
     - The ingress frame carries T spectra interleaved per channel behind one header.
       The interface document states it and the F-engine model emits it.
     - doc/interface.rst, top_e2e, top_numpy
   * - 12
     - Router buffers in flops come to about 21,000 per router, too many for one
       layout of the 2x2 array and heavy for proofs.
     - low
     - VN1 buffers hold only VN1 fields, the payload width is a parameter, and layout
       runs unit by unit or at reduced size past 40,000 cells.
     - make synth, make pnr
   * - 13
     - With a dead source every block waits for the drain bound, and four block slots
       at 16 sources keep full rate only while the bound stays under about 250 cycles.
     - medium
     - Default drain bound of 96 cycles, and the specification gives the range that
       keeps full rate.
     - top_dead, top_commit_dead, top_dead_full (dead source at full load, default drain
       bound, no loss at the live ports)

The second review worked the fixed plan again and found six more faults. The fixes
changed the barrier, the ejector and the staging.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R2-1
     - A commit from 16 to 8 sources with a dead source hung the fabric. done also
       meant ejector room, and before a layout change room meant an empty ejector.
       The last round of the old layout could not close without done, its blocks
       waited for the dead source until a drain bound that never started, and the
       ejector never emptied.
     - high
     - done reports injection only and closes the round. A separate BUSY bit, set by a
       tile whose ejector lacks room for the next round, holds back the next start
       but never the close.
     - make model (barrier_shrink_dead, barrier_old_done shows the hang), top_commit_dead
   * - R2-2
     - With every link silent the pointer jumped a frame in every window, so it ran
       far ahead of the sources and their data arrived late when it came.
     - high
     - New PAST bit from an active source already past q. The pointer jumps to the next
       frame only on PAST, and with no bit set it stays.
     - make model (barrier_faults), top_silent, mode_a (silent links)
   * - R2-3
     - FORCE from a source whose staging was full of stale or later groups, but which
       lacked q, started rounds without a source that was about to deliver q and masked
       it for no reason.
     - medium
     - FORCE is set only by a source that is within 4 cells of full and holds q.
     - make model (barrier), top_bad_ts, mode_a (FORCE without HAVE)
   * - R2-4
     - Block slots chosen by round number overlapped between layouts, so a change of
       source or egress count had to wait for an empty ejector, which cost rounds and
       fed case R2-1.
     - high
     - The ejector is a ring of 64 cells. A round takes (P/E) x S cells at the ring head
       when it starts, its round table entry stores base and layout, and rounds free
       from the tail in order.
     - make model (barrier_egress_half, barrier_egress_full), top_commit_skew
   * - R2-5
     - A commit from 8 to 16 sources left the added ports discarding and gated until
       the boundary, so they had nothing of START_TS and were masked for frames.
     - medium
     - Once pending is armed, a port it adds counts as active for frames at or past
       START_TS, and its ingress and staging take them.
     - make model (barrier_grow), top_commit_add
   * - R2-6
     - Position recycling let cell j of a new group take the position of read j of the
       old group before that read had happened, overwriting an unsent cell.
     - high
     - Cell j may take the position of read j only once read j has happened. Otherwise
       the rest of the group is dropped and one overflow is counted.
     - make model (barrier, refill assertion), stg_a (unsafe recycling), top_recycle

The model runs added the rules of the table below. Each is a fault that the model or
a worked case showed in the plan as written, with its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M-1
     - BUSY sized from the armed pending configuration while the next round still ran
       under the active one. From 16 sources and 8 egress ports (a full ring per round
       at egress 0) to 16 egress ports, the ring had room for the pending size only and
       the next round overran unreleased cells.
     - high
     - BUSY is sized for the larger of the active and the armed pending layouts, which
       covers whichever the next round runs under.
     - make model (barrier_busy_pend shows the overrun), ejc_a (layout changes with pending
       armed)
   * - M-2
     - A tile that is not an active egress for some rounds, while its X-engine stalls,
       can meet a new round whose round table entry still holds an unreleased round,
       though the ring has room. Shown by reasoning at full size, through 16 to 8 to 16
       egress ports.
     - high
     - BUSY is also set while the round table entry of the next round number is held,
       and a tile that is not an egress for a round writes no entry.
     - make model (barrier, entry assertion), ejc_a (held round against a table clash)
   * - M-3
     - The group under release is older than the pointer, because the pointer advances
       when the round starts, so the stale rule freed it before its last read. Shown by
       reasoning.
     - high
     - A slot is stale only if its group is older than the pointer and is not the
       group of the running round before its last read.
     - make model (barrier, refill assertion), stg_a (release and refill cases)

A review of the staging and ingress rework found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S-1
     - The text let the 16th read request end the release, so the check in the cycle
       after the lookup would find no open release and every port would lose its last
       cell of every round.
     - high
     - None in the RTL, which records a read at the edge after its lookup, so the release
       is still open there. The text now says so.
     - top_target1_ref, stg_a (checker rule that the last read of a complete group hits)
   * - S-2
     - After a halt the slots hold groups at or after the old pointer. A commit loads
       START_TS less than 4,096 timestamps ahead without a flush, and a first cell in
       the next cycle was aged against the old pointer, so an on-time group was
       dropped as OVERFLOW.
     - high
     - The age of the view against the pending START_TS is also registered, and a first
       cell in the cycle after a load uses it.
     - stg_a, stg_small (load with a stale slot, failed before the fix)
   * - S-3
     - A load 65,536 timestamps ahead flushes the staging, but a group whose first beat
       was judged against the old pointer was then taken into an emptied slot. Its tag
       equals that of the same group at the new position, so its data would be sent
       under the new frame (data corruption).
     - high
     - A flush makes void the announced group and any group announced in the next cycle.
       Their first cells and the rest of them are ignored without an event. The group
       being written was already stopped by the flush.
     - stg_a, stg_small (load during a group, at a first beat and at a last beat; the first
       beat case failed before the fix), view flush case
   * - S-4
     - A port stops two beats into the first cell of an announced group and a commit
       removes it from the sources. The wait for the first cell never ended, so the
       staging clock stayed on and the idle target failed.
     - medium
     - A flush ends the wait, as do the first cell and an abort (a link loss inside a
       group raises one). The unit bench asserts that the wait implies a group in
       progress at the ingress.
     - stg_a (dead port before a commit, failed before the fix)
   * - S-5
     - The text said that an abort cannot land on the announced slot at the lookup edge,
       but a frame cut short in group 32 is followed by group 0 in the same slot.
     - low
     - Text. The abort is not buffered, so it lands at least two edges before the lookup,
       and the view handles it at that edge all the same.
     - stg_a, stg_small (cut frame followed by the next frame, edges measured)
   * - S-6
     - The checker rule that the view equals its slot after every edge seemed to fail
       when a release ends on the lookup edge, if the tag and map completed later.
     - low
     - None in the checker, as the view moves to the announced slot at the edge after the
       lookup with that edge's updates applied. The text now says when it moves.
     - stg_a (release end at the lookup edge)
   * - S-7
     - The view's update table left out the reads, which change the refill check and the
       freed positions.
     - low
     - Text. A first cell takes both from the release registers in its own cycle, which
       the table now states.
     - stg_a (start with a read at the lookup edge, recycling soak)
   * - S-8
     - A backward load from (ts0, 40) to (ts0, 0) with a group (ts0, 25) whose first beat
       falls in the cycle after the load dropped it as LATE, though it is on time.
     - low
     - Stated as accepted. With S-3 the group is now dropped without an event, and judging
       it against the loaded pointer would need a full timestamp order in that cycle.
       Superseded by S-10, which judges it against the loaded pointer from registers.
     - stg_a (first beat at the load cycle), the backward case itself is not run
   * - S-9
     - The scrubber's steps had no edge rules, so a start at the end of its read cycle
       could free the running round's group, and a take on the free edge could count
       LATE twice.
     - low
     - Text. An update at the edge that ends the read cycle passes the slot over, and
       every update at the free edge wins over the free, as the RTL already did.
     - stg_a, stg_small (a round start on each step, a take on the free edge), view
       scrub case

The induction traces of the formal proofs and a test written from them found the faults
below after the release review.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P-1
     - A reset of one cycle while a tile is neither a source nor an egress. The staging,
       injector, ejector and sequencer gates opened only from the registered enables, one
       edge after the reset, so those units kept their state, schedule tables included.
     - high
     - Every gate also opens on the tile reset itself, and the power checker asserts that
       every gate is open in every reset cycle.
     - top_sched_reset_short, ``a_reset_open`` in every top-level test
   * - P-2
     - Both ready outputs opened again one cycle after a reset of one cycle, before the
       reset had reached the tiles through their pipelines, so a beat or an access taken
       there was lost.
     - medium
     - The top holds both ready outputs low until the third cycle after the reset, as the
       interface specification (section Reset) states for every reset length.
     - top_sched_reset_short (``a_ready_low_in_pipe``)
   * - P-3
     - A round held at a tile that is not an egress of the rounds after it shares its
       8-bit number with the round 256 later. The close of that later round restarted the
       held round's drain timer, so its blocks waited a second drain bound.
     - low
     - A close is taken only by a table entry that is still open.
     - ejc_a and ejc_b (alias close case)

A review of the known data losses before release 1.0 found the faults below. Each row's test
is a staging-bench case of ``dv/tests/suite_stg_gap.mk`` (``stg_<case>`` at 64 KB and
``stg_<case>_small`` at 8 KB), and each of them failed on the RTL before the fix. S-14 and
S-15 were found later by top_gap_load_back, a top-level test written from the interface
specification, and the case gap_backward_full was added for them.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S-10
     - The ingress judged a first beat against the pointer of the cycle before, so a first
       beat in the cycle after a pointer load met the old pointer. A backward load from
       (ts0, 40) to (ts0, 0) dropped group (ts0, 25) as LATE though it was on time (S-8),
       and after a load that flushes, a group on time for both pointers was voided by the
       flush of the next announcement and lost without an event.
     - high
     - The ingress judges a first beat in the next cycle, from the relations registered at
       the end of the beat's cycle, so against the pointer in force at the beat. The first
       beat is kept and announced meanwhile. A late group is dropped from its second beat,
       before any word is packed, and its LATE event withdraws the announcement. The flush
       voids only announcements up to its own cycle. Supersedes S-8.
     - gap_backward (load from group 40 to 0 of one frame, first beat of group 25 in the
       cycle after: kept, 25 LATE for groups 0 to 24 only, one flush since S-14),
       gap_backward_flush (load back by a frame, flushing: group 3 kept, no event)
   * - S-11
     - A first cell in the cycle after a step, round start or frame jump took the age of the
       held group against the old pointer. A group that the move had passed looked current,
       so the on-time arriving group was dropped as OVERFLOW and the scrubber counted the old
       group LATE later.
     - high
     - The view's age is registered also against the next group and against group 0 of the
       next frame at T = 4 and T = 8, beside the loaded START_TS. The first cell takes the age
       of the move that the pointer made at the last edge, told by the pointer bits that the
       move flips, so it judges against the pointer in force. The checker's
       ``a_first_age`` asserts it at every first cell after every move of the mode unit.
     - gap_step (first cell of group SLOTS on slot 0 in the cycle after a step past group 0:
       taken, one LATE), gap_jump (first cell of group 0 of the next frame in the cycle after
       a frame jump: taken, frame released whole, every old group LATE once)
   * - S-12
     - The pointer-jump judgement (jump and idle registers) ran on the gated staging clock and
       kept the value of the last clocked edge while the clock was off. The commit window
       clocked it once, but a pointer moved after the last clocked edge, or a halt that came
       later, left it stale, so a load flushed, or did not, against an old pointer. A spurious
       flush voided an on-time group announced in the flush cycle without an event.
     - medium
     - The staging raises busy in every cycle in which either register differs from its next
       value, so it is clocked for exactly that edge and each register holds the value of the
       cycle before, as on the free clock. No wake term outside the unit changed.
     - gap_gated_load (clock off, pointer moved from a jump to a one-frame step of START_TS,
       first beat of group 0 in the load cycle: no flush, group kept); the top-level test is
       written by verification
   * - S-13
     - A first cell that reached the staging in the flush cycle itself was still decided
       before the flush undid it, and counted OVERFLOW (or LATE for the held group) although
       a flush drops both without an event.
     - low
     - The LATE and OVERFLOW registers take nothing from the writer or the release in the
       flush cycle.
     - gap_flush_first (load 2**16 ahead in the cycle of the first cell of group SLOTS on a
       held slot of the same tag: no event, staging empty)
   * - S-14
     - The pointer-jump judgement compared START_TS with the pointer's timestamp only, so a
       load from (ts0, 40) back to (ts0, 0) did not flush. After a halt with groups 40 to 59
       held, the arriving groups 25 to 27 met slots held by groups 57 to 59 at or after the
       loaded pointer and were dropped as OVERFLOW, and the held groups were released again.
     - high
     - A third registered judgement, START_TS equal to the pointer's timestamp with the
       pointer past group 0, also makes the load a jump. It raises busy on a change only
       while the fabric is idle, where the pointer stands still.
     - gap_backward_full (pointer halted at group g0 with every slot held, load back to
       group 0 in a phase 0 cycle: one flush, no OVERFLOW, the held groups never released,
       the rest of the frame and the next frame released whole), top_gap_load_back
   * - S-15
     - In the flush cycle of a load the staging cleared NEAR whole, the stream's term with
       the held groups. After the S-14 flush of a backward load within a frame, a stream past
       group 0 then set PAST alone, and the window moved the pointer to the next frame, so
       the rest of the frame was lost as LATE. A flushing load back by a frame with the
       stream already inside the loaded frame met the same.
     - high
     - In the flush cycle only the held groups leave NEAR. A stream inside the loaded frame
       keeps it, and a stream behind that frame, which sets WAIT in the same cycle, does not.
     - gap_backward_full (the load falls in phase 0, so the window decides on the bits of
       the flush cycle), top_gap_load_back

The staging's registered start and pointer-move terms were then checked against every gating
pattern of its clock that its busy and wake terms allow, which found the latent fault below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S-16
     - The start select, the comparisons of a round start with the view's slot and the
       scrubber's age slot, and the copies of the pointer bits that told a first cell which
       move the pointer had made were registered on the gated staging clock from the pointer.
       Each was right only if that clock ran at the edge before its use. A clock closed at
       the edge before a start on a closed slot would start an old slot, and one closed
       before a first cell that follows a pointer move would judge the held group against
       the wrong pointer. The staging's busy term never closes the clock there (a closed
       slot and the wait for an announced first cell keep it busy), so no failing case
       exists with the tile's wake terms, and stg_gate_random passed on the RTL before the
       fix.
     - low (latent)
     - euf_mode registers the move of the last edge (ptr_move) and the round's slot one-hot
       (rnd_group_sel) on the free clock. The start select is that copy folded onto the
       slots, the view and the scrubber compare their slot with the round's group, and the
       first cell picks its age by the move code. The ready bit of the slot at the pointer and
       the view's ages stay registered one edge ahead, because a closed slot and the wait for
       an announced first cell keep the staging busy, and the formal job proves that.
     - stg_gate_random and stg_gate_random_small (clock closed at random in every cycle
       without a wake, every start and first cell checked on the free clock), the formal
       job stg_gate (clock enable free in every cycle without a wake, unbounded) with its
       test bugs FG1 to FG3, ``a_ptr_move`` and ``a_group_sel`` of the mode checker in every
       test that builds the mode unit

RFI flagging and requantization changed the architecture, so its plan was reviewed in the same
way before design work, by a reviewer who had no part in it and who worked cases through the
new units against the interface specification and the microarchitecture. The review found the
five faults below. The status of each test is in the test plan of the Verification document.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R-1
     - A block completed by its last cell's tail was released at once, while that flit
       was still in the three-stage power tree. With 2^19 in every cell the block's
       power was 2^23, exactly thr x n x 64 at thr 8,192 and n = 16, but the decision
       saw 15 x 2^19. The block was not flagged and its data left although zero was
       set.
     - high
     - The ejector judges a cell when its sum reaches the accumulators, EUF_PD_DEPTH
       cycles after its tail's write stage. Its fill bit, mask bit and LATE_CELL
       judgement take effect in that cycle, and the detector reads a released block's
       power in the cycle after the release, when every earlier addition has landed, so
       completion, mask and power cover the same cells. (The first build read it in the
       release cycle through a bypass of the pending addition, which missed the clock
       and could take the addition of another block with the same low index bits,
       rfi_past_block.)
     - top_rfi_last_cell (a full-scale tone at every source with thr exactly at the
       block's power, and one only in the source whose cell is last in the round with
       thr at the block's power: both flagged, that cell last in at least one block, no
       block released less than 5 cycles after its last tail), top_rfi_last_cell_dead
       (the same with a source dead from frame 0, so frame 1 releases by the drain
       bound), top_rfi_latency (earliest release 5 cycles after the completing tail, in
       five modes), rfi_late and rfi_late_p4 (a release includes a cell kept in the
       cycle before it and not one dropped in its own cycle), the formal job keep_ejc,
       and the tap checker in every test that builds the ejector
   * - R-2
     - The table was indexed by c div E. After a commit from E = 16 to 8, channel 805
       read the entry of channel 1605 and was zeroed with its gain, and at 2x2 the
       index ran past the table.
     - high
     - Entry c div (P/2) in every mode, 16,384 / P entries (1,024 at 4x4, 4,096 at
       2x2). Software writes a channel's entry at each tile that can emit it, tiles e
       and e + P/2.
     - top_rfi_commit_modes (six commits under traffic at 8 sources that change E
       between 16 and 8 and the rq, detect and zero bits, with forced, thresholded and
       gained entries written at tiles e and e + 8: every sample and header flag against
       the model, the counters), top_rfi_regs_2x2 (a full write and read pass of the
       4,096 entries at 2x2, then blocks flagged from them)
   * - R-3
     - A 1,024-cycle initialisation walk after reset held the first release about 730
       cycles and kept the first table access past the 256-cycle tile-window bound,
       blocking counter reads.
     - medium
     - No walk. A written bit per entry in flops is cleared by reset, and an entry
       whose bit is clear reads as the default.
     - top_rfi_reset (an RFI_ENTRY read and a write in the first cycle after a reset
       alone, and a read in the first cycle after a reset in mid-traffic: the default,
       within the bound; the first blocks after it use the default), rfi_reset and
       rfi_reset_p4 (reset with flits in the tree, a decision and a write pending, then
       a read, a release and an allocation in the first cycle after it)
   * - R-4
     - The plan implied that rq made E = P/2 with all sources a full-rate mode. The
       local output of the egress tile's router still has to deliver 160 flits per
       group, more than the 136 cycles of a group allow.
     - medium
     - The budget row is corrected. That combination stays below full rate with rq as
       without it, and the interface specification says so in section Configuration.
     - top_rfi_target1 (target 1 with rq, detect and zero at S = E = 16: no ingress loss
       over 50,000 cycles, egress at the rate of blocks of 1 + 4S beats)
   * - R-5
     - The accumulator clear of a new round's entry and the addition of an older round's
       last cell fell in the same cycle (cycle 128 of a back-to-back round), and a single
       write port lost one of them.
     - medium
     - The accumulators are flops with an enable each. A clear and an addition never
       meet on one entry, because the ejector allocates an entry again only after every
       block of its old round is released.
     - a_block_power and a_clear_apart_from_add of the detector checker in every test
       that builds the tile or the detector, rfi_acc_clear_add and rfi_acc_clear_add_p4
       (clears in the cycle of another entry's addition, and one cycle before and after
       it), top_rfi_target1_detect and top_rfi_target1_detect_44 (full load with detect
       in 8+8 and 4+4, every header flag against the model), top_rfi_target1

The rows below concern release 1.2 (ID 0x45554612), which adds the beamformer port.
Replication of selected channels to a beamformer port changes the network, so its plan was
reviewed in the same way before design work, by a reviewer who had no part in it and who worked
cases through the new section against the interface specification and the microarchitecture. The
review found the five faults below, and both documents carry the fixes (section Beamformer port).
The last column gives the tests that cover each row. Their results are listed in
Verification, section Beamformer port (release 1.2).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - B-1
     - A stalled beamformer at S = 4 on the 2x2 array. The blocks of rounds r to r + 6
       filled the sequencer queue and freed their round-table entries but not their ring
       cells, and rounds up to r + 22 held eight more. Round r + 24 then found room in the
       ring and took the entry of round r + 8, whose block it overwrote. At 4x4 and S = 8,
       round r + 24 took no slot, but its copies were written into the complete block of
       round r + 8, which left with the samples of r + 24 under the header of r + 8.
     - high (uncounted corruption)
     - A round takes a slot only when the ring has room and its entry is free. Each entry
       is tagged with its round, and a copy of another round is discarded. The tag keeps the
       8 round bits of the head and an accept bit that a later round with the same 8 bits
       clears, so it stands for the full round number without a wrap.
     - top_bf_stall_2x2 (S = 4, stalls of 8,000 and 36,000 cycles, the second past the
       256-round tag wrap) and top_bf_stall (4x4, S = 16 and S = 8): each block that reaches
       the port matches the reference model, and each missing one is counted once in
       BF_DROPPED. Ejector bench ejc_bf_a and ejc_bf_b (a copy of a round with no slot while an
       older block holds the entry is discarded).
   * - B-2
     - A head that bypassed router R reached router R + 1, where it should fork. R had
       computed the route at R + 1 from a lookahead that carried no kind, so R + 1 let it
       bypass on one output and no copy was made. With 98% of flit-hops on the bypass, most
       copies were lost.
     - high
     - The lookahead carries the kind, the injector's included. The router computes both
       next outputs from it, and a lookahead whose two outputs differ is refused the bypass.
     - Router bench rtr_fork_free_path and rtr_fork_free_late (a forking cell against a free
       output in every cycle of its approach, both branches whole), rtr_fork_payload_la;
       top_bf_nofork_2x2 (no contention, every selected block with a full mask).
   * - B-3
     - The second ejector, reused as it stood, added its BUSY to the vector, so a stalled
       beamformer stopped every round. With a beamformer that never stalls, its sequencer
       waited for an RFI decision that never came. Its egress filter dropped the copies of
       other egress ports' channels as LATE_CELL, at E = 8 offsets of 8 or more indexed past
       the cells of the block, and rq would have switched it to the requantized layout.
     - high (hang)
     - A beamformer mode of the ejector and the sequencer, with no BUSY or done bit, a fixed
       decision (no flag, unity gain), rq off, no egress filter and one block per round at
       block index 0, with the channel offset recorded at round start.
     - top_bf_target1 and top_bf_target1_44 (4x4, beamformer never stalling, rq and detect
       on the X-engine ports), top_bf_e2e_e8_2x2 (E = P/2), and the stall tests above, in
       which the X-engine ports keep target 1.
   * - B-4
     - A format commit at L = 32 with a beamformer that never stalls. The last selected block
       before the commit was still in the ring about 300 cycles into its round when the next
       selected round started, so the drop rule of the plan lost one block at each commit
       that changed the layout.
     - medium
     - Rounds record their own layout, as the X-engine ejector already does. The beamformer
       ejector keeps the layout per round and drops nothing at a commit.
     - top_bf_commits_2x2 (format, source, egress and selection commits at L = 32 under
       traffic, no drop with a beamformer that never stalls).
   * - B-5
     - BF_TILE = 3 at 2x2 lay outside the tiles in use at S = E = P/2, so the copies kept the
       units of an otherwise idle tile clocked. Enables taken from the active configuration
       alone missed the first allocation after a commit that sets BF_EN.
     - low
     - BF_TILE = 1 at 2x2. The enables follow BF_EN of the active or armed pending
       configuration and the occupancy of the beamformer units.
     - top_bf_target3 (idle-tile enables in 8-source mode with the beamformer on),
       top_bf_commits_2x2 (BF_EN set by a commit with group 0 selected at once), pwr_bf.

A reading of the RTL and the 2x2 layout found the fault below in release 1.1.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T-1
     - The top ANDed ``s_axis_tready`` and ``s_apb_pready`` with the ``rst_n`` input, so a
       path ran from an input port to five output ports with no register on it. The 2x2
       layout missed hold at BC by 188.6 ps on exactly those outputs, and an integrator who
       takes every output of the block from a register would see ``rst_n`` reach the ready
       outputs in the same cycle.
     - medium (sign-off)
     - Both ready outputs close from a register that samples ``rst_n``, in cycle L+1, one
       cycle later than before and still two edges before the units are in reset. They open
       in the same cycles as before. The interface specification (section Reset) gives every
       port's cycles and states that every output comes from registers.
     - top_reset and top_reset_4x4 (resets of 20 cycles and of one cycle in traffic and a
       reset alone, a header on every port and an APB read in cycle H of each), the bench
       reset monitor and ``a_tready_reset_cycles``, ``a_pready_reset_cycles``,
       ``a_pready_opens`` and ``a_egress_valid_reset_cycles`` in every top-level test. make
       synth and make pnr of commit 9f24233 count no path from an input port to an output
       port, and the 2x2 layout meets hold at BC on every output (+23.8 ps).

Tests written from the interface specification against release 1.2, and a reading of the
sign-off scripts, found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S-17
     - The stream position moved only at an accepted header or at a group's first beat, so a
       port that had taken the last beat of group q, or had ended its frame inside q, still
       reported WAIT for q until its next beat. After a short frame the pointer waited at the
       cut group for as long as the links were silent. When the last group sent was dropped at
       every port, the pointer stayed on it for good. After a commit that drops sources, the
       dropped ports' later frames are discarded at their headers, so those ports reported WAIT
       for good and the commit never applied, or with a link timeout the remaining sources
       overflowed (96 groups lost at 4x4).
     - high (hang, loss)
     - The ingress reports the next group that the stream expects, taken from its channel
       count, which reaches g + 1 at the last beat of group g, and a frame-ended register takes
       the port off the pointer's frame at a short frame, at the frame's last beat and at a
       header that leaves no data. The staging still counts q as expected while its slot is
       filling with q or a refill of q is pending, so the pointer never passes a group that is
       about to be held.
     - top_stream_short_2x2, top_stream_last_drop_2x2, top_stream_commit_2x2 and
       top_stream_commit_lto_2x2 with their 4x4 forms in make regress, each failing on the old
       RTL; test_stream_end in stg_a, stg_small and stg_random_state; ``a_pos_past_group``,
       ``a_pos_in_group``, ``a_pos_frame_ended``, ``a_pos_ended_not_same`` and
       ``a_wait_while_written``; top_gap_jump now times the jump from the end of the short frame
   * - S-18
     - On a halted fabric every port went down after a last header of frame A, as the
       specification asks of F-engines that restart behind their streams. A commit with
       START_TS two to four frames behind A was refused every time with STATUS.refused and the
       REFUSED interrupt, and only a reset recovered. The far term of the nack window compared
       START_TS with the last header taken, which the ingress keeps until reset, so a port
       without a stream was judged by its old position.
     - high (documented restart refused)
     - The far term needs the ingress's stream flag, which the link timeout clears. The layout
       term reads the port's last stream position, which is kept while the port is down (row
       S-19). The drop of the flag is a change of the far bit, so the unit's busy term keeps its
       clock until the bit has settled. The ingress checker's reference of the start bits
       tracks the stream from the header decisions and LINK_DOWN.
     - top_nack_after_down_2x2 and top_nack_after_down_44_2x2 (loads one to four frames
       back after every port went down, and a load two frames back with the streams kept,
       which stays refused), their 4x4 form top_nack_after_down in make regress,
       stg_start_far_down and stg_start_far_down_small, each failing on the old RTL;
       ``a_start_bits`` in every bench
   * - S-19
     - The layout term of the nack window compared START_TS only with the port's last stream
       position, which a stream restarted behind moves back, while a forward load of less than
       4,096 timestamps keeps the groups held from before the restart. On a fabric halted at
       pointer A, every F-engine sent frame A + 8, whose groups were held one frame ahead,
       every link went down, and the F-engines restarted at frame A with a header and tlast
       (LEN_ERR). A commit from 4+4 to 8+8 with START_TS = A + 8, a forward load by one frame,
       was then applied instead of refused, and the held 4+4 groups of A + 8 left as 8+8
       blocks. Found by reading the ingress against the specification.
     - high (groups sent under the wrong layout)
     - The ingress keeps a high water per port, the latest header accepted since the staging
       was last emptied, and sets the layout term when the high water or the last stream
       position is at or past START_TS. The staging reports its flush to the ingress
       (stg_flush). At a flush the high water becomes the header accepted in that cycle, or
       else the stream position of a port that has a stream, whose later groups are still
       kept, and it is cleared otherwise. The interface specification (section Commit, halt
       and resume) gives the rule. The ingress checker's reference of the start bits keeps its
       own high water from the header decisions and the flush.
     - stg_start_high_water and stg_start_high_water_live with their 8 KB forms (_small), each
       failing on the old RTL (the held frame refuses a change, and a backward load clears it
       with the port down and keeps the stream's frame with the stream up);
       top_nack_layout_restart_2x2 and top_nack_layout_restart_44_2x2 (the failing case at the
       top level) and their 4x4 form top_nack_layout_restart in make regress;
       top_nack_layout_position_2x2 and top_nack_layout_position_44_2x2 (a down port refuses a
       change at its position and takes one a frame ahead, a stream restarted behind after a
       backward load takes a change at its old position, a resynchronised port refuses) and
       their 4x4 form top_nack_layout_position in make regress; ``a_start_bits`` in every bench
   * - V-1
     - After a reset of one cycle the control block still runs in cycle H and forwards a
       tile-window read set up there, and its reset at edge H+1 removes the request. The APB
       checker kept its sample of the request from that edge, so ``a_req_hold`` demanded the
       request at edge H+2 and stopped the simulation, although the read completed with the
       reset value. Twelve more assertions of the APB and target checkers used a sample or a
       look-back taken at an edge of their unit's reset.
     - medium (verification)
     - A checker's samples of a unit are cleared at every edge of that unit's reset, and
       properties that look one edge back or ahead start only at an edge out of reset or expect
       the reset values after one. No RTL change.
     - top_reset and top_reset_4x4: a reset of one cycle with a SCHED[1] read set up in cycle H,
       one at each edge of such a read, a commit and a halt written in cycle H, the active
       selection registers read in cycle H+1 and FORKS zero after a beamformer run. Both failed
       on the old checkers
   * - T-2
     - The layout summary judged setup at WC and hold at BC only. A layout with negative hold
       slack at WC, negative setup slack at BC or a path from an input port to an output port
       passed make pnr, and make synth and make pnr-synth printed their port paths and setup
       slack without judging them.
     - medium (sign-off)
     - make pnr fails on negative setup or hold slack at either corner, on a path from an input
       port to an output port at either corner (unconstrained paths included), on an unrouted
       net and on a DRC or antenna violation. make synth fails on negative setup slack and on a
       port path, and make pnr-synth on a port path.
     - the summaries checked against reports with each failure planted; make synth, make pnr
       and make gates on the release 1.2 RTL (Synthesis notes, sections Results and Layout)
   * - B-6
     - At 4x4 with the densest comb, the link from tile 9 to BF_TILE carries 16 cells and the 8
       copies of rows 2 and 3 in a selected round, 120 flits in 128 cycles. When heads queued
       at an output, SA-O's round-robin priority and the input's SA-I pick moved at every
       flit, so two cells left with alternating flits, both tails left together and both VCs
       waited out the credit loop: the link moved 10 flits in 12 cycles. At offsets 6 and 22 a
       copy held in tile 9's east input blocked tile 10's west output, tile 10's local VCs
       filled, done[10] missed four windows and every selected round took 160 cycles. The
       X-engine ports carried 94.4% of the ingress rate and the staging overflowed.
     - high (target 1 missed, loss over time)
     - SA-O moves its priority on only at a tail grant, and SA-I keeps the VC of its last pick
       first until that pick is a tail, so an output and an input send one cell at a time and
       each tail's credit loop is hidden behind the other VC's cell. Target 2 at the densest
       comb is row B-7.
     - rtr_queue (40 flits of 8 cells in 40 cycles, 46 before the change) and rtr_va_turn, both
       failing on the old router; top_bf_target1_o6, top_bf_target1_44_o22, top_bf_sweep and
       top_bf_sweep_44 (target 1 at every offset, README, section Measured results); make
       synth, make pnr and make gates on the RTL of row B-7, which keeps this rule
   * - B-7
     - At 4x4 with the densest comb, cells and copies exceed the 64 cycles of target 2 at 8 of
       the 32 offsets in both formats, measured inside each offset's window (cells 86 cycles at
       offsets 0 and 16 and 96 at 2 and 18, copies 65 at 6 and 22 and 69 at 10 and 26), and
       also at offsets 3 and 19 (cells 67) when every cycle is measured. Traced at offset 2: SA-I keeps its VC first
       only while it picks in every cycle, so a later cell in the other VC of an input can take
       a free VC ahead of a waiting head, and the link from tile 9 to BF_TILE is shared cell by
       cell among four inputs while its south input carries half its cells, so the backlog
       runs back into row 3.
     - medium (target 2 missed at the densest comb; target 1 holds)
     - SA-I holds a picked VN0 cell first until its tail is granted, also through cycles
       without a pick. SA-O serves flits of cells that hold a downstream VC ahead of heads, and
       heads by their wait in the input VC in four classes, oldest first (microarchitecture,
       section Router).
     - rtr_head_order and rtr_head_order_south, failing on the old router;
       top_bf_target2_o2 in make test and the target 2 windows at offsets 0, 6, 10, 16, 18,
       22 and 26 in make regress, each failing on the old router and passing on this one;
       top_bf_sweep and top_bf_sweep_44, which measure targets 1 and 2 over every cycle of
       every offset (README, section Measured results); make synth, make pnr and make gates on
       this RTL (Synthesis notes, section Results and section Layout)

A review of the SA-I hold and the SA-O ranks against the microarchitecture found the faults
B-8 to B-12, and the starvation bound that the router checker now asserts found B-13. Each
test fails on the router before its fix (B-8 to B-12 on commit b8085cc, B-13 on the router of
commit b59a3b5, which has the fixes of B-8 to B-12) and passes after it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test
   * - B-8
     - A head that arrives in the cycle in which a VC of its output frees is picked by SA-I in
       that cycle, and its rank took the age register of its VC, which still held the class
       of the VC's previous cell. A head from W of wait 0, behind a cell that waited 45 cycles,
       bid at N with the top class (01111) against a head from E that waited 20 (00111) and
       left first, although the round-robin order also favours E.
     - low (oldest-first order broken once per such head)
     - A head picked in its arrival cycle ranks with class zero.
     - rtr_age_new_head; ``a_pick_rank`` in every router bench and in sa_rtr00 (``pick_rank``)
   * - B-9
     - The classes were registered from the next wait count, which starts at zero in the cycle
       after arrival, so a pick saw class 32 only 34 cycles after the head arrived (class 4
       after 6). A head of W that arrived 32 cycles before its pick bid with 00111, tied with
       a head of E that waited 20, and lost on the round-robin order.
     - low (class bounds differ from the stated 4, 8, 16 and 32 cycles)
     - The classes are registered one bound early, so a pick ranks with the class of the
       cycles from the head's arrival to the pick (microarchitecture, section Router).
     - rtr_age_bound; ``a_pick_rank`` and ``pick_rank`` as for B-8
   * - B-10
     - A head bid only when SA-I picked it, and SA-I picked it only in a cycle in which its
       output had a free VC and its input's held cell had no flit ready. The sinks of N and E
       free one VC each per round, E first and N two cycles later, while W reads its held cell
       for E. The head of S took every VC of N, 12 rounds running, and the head of W for N
       never bid.
     - medium (progress under a credit timing that repeats)
     - A head of the top class whose cell still needs a downstream VC goes first at SA-I,
       ahead of the held cell, so it bids at every free VC of its output. The wait of such a
       head is bounded by 18 heads of other cells (microarchitecture, section Router).
     - rtr_head_starve (the head leaves after one cell of S); ``a_top_head_passed`` in every
       router bench
   * - B-11
     - VN1 flits outranked every VN0 head at SA-O. With VN1 flits from E and S streaming to N
       on both VCs, a VN0 head of W for N with both VN0 VCs of N free waited 364 cycles, until
       the streams ended.
     - low (VN1 carries one tile-window access at a time in the fabric)
     - A VN1 flit ranks as a head of the top class, so it shares the output with the heads
       that waited longest in round-robin order, and payload flits go first.
     - rtr_head_vn1 (the head leaves 36 cycles after its arrival)
   * - B-12
     - The SA-I hold of a forking cell ended with the tail of either branch. At the router of
       BF_TILE the branch of forking cell A (VC0 of W) toward the beamformer output bid and
       lost to an older head of S, the branch to E then left whole, and cell C arriving later
       in VC1 of W for the beamformer output took the next free VC there ahead of A.
     - low (row B-7's order rule broken for the second branch)
     - The hold ends when the place of the held tail is freed, which for a forking cell is
       the later branch's read of it. Once the first branch is done, the second stays ahead of
       heads only, and a cell of the other VC that holds its downstream VC goes first, which
       keeps target 2 at the densest comb (top_bf_target2_o2, cells and copies 26 cycles
       worst, 42 and 34 with the second branch ahead of every cell).
     - rtr_fork_hold_branch, and rtr_fork_hold_branch_young, where A's branch is below the top
       class at the pick, so that only the hold keeps it ahead of C
   * - B-13
     - Every tail granted at an output moved its round-robin priority, VN1 flits included.
       With output N freeing a VC in one cycle of five, cells of E and L queued for N, and a
       stream of VN1 flits from W to N, every VN1 flit granted while no VC of N was free moved
       the priority past W, so at each free VC the heads of E and L came first. A top-class
       head of W waited 1,537 cycles while 31 heads passed it, 25 from one input.
     - medium (no bound on the wait of a head while its own input sends VN1 flits)
     - A VN1 flit moves the priority on only in a cycle in which a head bids at the output.
     - rtr_vn1_pointer (one head passes it); ``a_top_head_passed``
