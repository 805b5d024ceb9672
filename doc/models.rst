Protocol models
===============

Three Murphi models check the ordering protocol of the fabric before and beside the RTL.
The forking router model checks the replication of selected channels to the beamformer
port, which is later work with no RTL yet. ``make model`` runs them through
``model/run.sh``, outside CI. The script translates each model, compiles the verifier with
``-O2 -mcx16``, runs it, and fails on any error, failed property or run past its time limit
(280 s). It also runs variants with a rule that the design review or the plan rejected, or
without a rule that the router keeps, and fails unless each of them shows its
counterexample, so the checks are known to be able to fail. ``MODEL_ONLY`` limits a run to
the checks whose names start with its value, and ``MODEL_THREADS`` sets the verifier's
threads (0, the default, lets it choose).

Barrier model
-------------

``model/barrier.m`` is a message-level model of the barrier, the release pointer, the
ejection ring and the commit, at the smallest size where requests collide.

.. list-table::
   :header-rows: 1

   * - Item
     - Model size
     - Full size
   * - Tiles (sources and egress ports)
     - 2
     - 16
   * - Cells per group, slots per round
     - 2
     - 16
   * - Groups per frame, positions in a run
     - 2, 3 (second frame cut short)
     - 64 to 512, unbounded
   * - Staging slots per source
     - 2
     - 32
   * - Ejector ring, round table entries
     - 4 cells, 2 entries
     - 64 cells, 16 entries
   * - Network latency, drain bound
     - 1 slot, 2 slots
     - 64 cycles, 96 cycles

Every tile keeps its own copy of the mode state and applies the window rule to the one
merged vector. A slot boundary is one atomic step: each tile loads its bits (done,
HAVE, WAIT, NEAR, PAST, FORCE, BUSY, NACK, with COMMIT and HALT from the control block
at tile 0), the OR is taken, and every tile decides. Between boundaries the F-engines
send cells, the injectors read staging, the network delivers cells, and the X-engines
take released blocks, in any order. A run may also see one F-engine die, one frame
gap, one commit (possibly with a bad schedule table) and one halt, as its scenario
allows. Skew and late groups come from the free interleaving of the two F-engines.

The model fails on the first of these:

- tiles that take different decisions or hold different mode state (pointer, round,
  active and pending configuration, halt);
- an ejector ring overrun, or a round table entry reused while its round is held;
- a duplicate cell, a cell of another group, source or egress than its round's layout,
  or a cell arriving for a round the ejector does not hold;
- a cell masked by the drain bound while still in flight, or masked although its
  source held the whole group when the round started;
- a cell that arrives after its block was released (the drain bound exceeds the
  latency here);
- a refill by position recycling that overwrites an unread cell;
- ring accounting that does not add up, blocks released out of order, or a closed
  round not released once its drain bound has expired;
- a deadlock, meaning a state from which only the slot boundary can fire and it
  changes nothing, unless the fabric is idle by rule (halted, stopped, or no source
  has or expects data) with nothing in the network or the ejectors.

Router input VC model
---------------------

``model/router_vc.m`` follows one VN0 input VC of the router and one output port with its two
downstream VN0 VCs, cycle by cycle, as the RTL is built. A cell is five flits, the input VC
and each downstream VC hold six.

- A buffered flit is written with switch allocation of its input (BW, SA-I). SA-I picks it
  for SA-O in the next cycle from the state after this cycle's buffered grants, without the
  lookahead takes of the same cycle. A head is picked only while a downstream VC is free, a
  payload flit while its VC has a credit. When granted, the flit leaves the buffer into the
  read register, takes its credit and crosses in the cycle after (ST). Its credit goes
  upstream in the cycle after the grant.
- A flit's lookahead bids for the output one cycle before the flit. It qualifies only if the
  VC is empty, is not being written and holds no earlier flit of the cell. A head needs a
  free downstream VC, a payload flit two credits. A winning flit crosses in the cycle it
  arrives and returns its credit in the next.
- VC allocation gives a head VC0 when it is free, else VC1. A VC is free when no packet holds
  it and all its credits are home.
- The other inputs are one abstract requester. In any cycle it may request the output with a
  buffered flit or a lookahead of a packet that holds its VC, or with a head that takes a
  free VC, buffered or on the bypass, and it may release a VC it holds. Buffered requests
  beat lookaheads, and between two requests of one class either may win.
- In the cycle after any lookahead head took a VC at the output, buffered heads are held at
  SA-O, as in the RTL. A held head is no request, so a lookahead may win that cycle.
- The downstream VCs drain at any rate and return credits a cycle later.

It checks flit order within and across cells (which also catches loss and duplication), that
a head is allocated only a free VC and a flit goes only into the VC its packet holds, input
and output credit conservation, at most one credit per cycle on the wire, that a bypass grant
always has its flit, and that the router always drains.

Two runs use a copy of the model that ``model/run.sh`` makes with one constant changed, and
each must show its counterexample.

- router_vc_weak sets WEAK_BYPASS, which drops the conditions on the flit's own VC from the
  bypass rule. It shows review row 2.
- router_vc_no_hold sets NO_HOLD, which removes the hold of buffered heads.

Forking router model
--------------------

``model/router_fork.m`` follows one VN0 input VC of a router that forks cells toward the
beamformer port, cycle by cycle, with both of its outputs. It reuses the structure and the
rules of the router input VC model, so the two can be read side by side. We wrote it as a
new file because the router input VC model checks the router as built and its results stay
valid as they are, and because a second output multiplies the downstream state.
Output 0 is the cell's own route and output 1 the route toward BF_TILE.

- Upstream sends cells of five flits into the 6-flit input VC, a head only into an empty VC.
  For each head it chooses whether the cell forks here. A forking cell leaves on both
  outputs, any other cell on output 0.
- The forked cell sits in the one input VC. Each output keeps its own branch state: a read
  position, the VC allocated at that output, its credits, its SA-I request, its hold and its
  switch traversal.
- The input has one read register. SA-I picks one flit of the VC per cycle, for one branch,
  or for both when their read positions are at the same flit. Each output then grants on
  its own, and a branch that loses asks again.
- A place is freed in the cycle in which the last branch reads its flit, and its credit
  goes upstream in the next cycle, as for a single read.
- The head lookahead of a forking cell is refused the bypass, so the head is written. Its
  payload lookaheads are not told that the cell forks. They are refused by the rule for a
  cell that is already buffered. A cell that does not fork bypasses on output 0 under the
  rules of the router input VC model.
- At each output the other inputs are one abstract requester, as in the router input VC
  model. They contend with buffered flits and lookaheads, and with heads that take a free
  VC, on both outputs in the same cycle.
- The sinks behind both outputs drain at any rate up to one flit per downstream VC and
  cycle, and return credits a cycle later. The other inputs release their VCs at any time.

It checks that each branch delivers the flits of its cells in order, none lost or
duplicated, that the input VC frees every flit's place exactly once and in order (one
credit per cell flit, at most one credit per cycle, input credits conserved), the VC and
credit rules at both outputs as in the router input VC model, and that the router always
drains, meaning that from every state both branches can deliver every cell sent.

Two passing runs cover two sizes. router_fork has the full cell and VC sizes with one
downstream VC per output. router_fork_vc2 has two downstream VCs per output, so VC
allocation chooses between VCs at each output, with cells of two flits (head and tail)
and 3-flit VCs. Two downstream VCs at the full cell size did not finish in five minutes.

Five runs use a copy of the model with one constant changed, and each must show its
counterexample.

- router_fork_free_one sets FREE_ON_ONE, which frees a place when either branch has read
  it.
- router_fork_bypass sets FORK_BYPASS, which lets the head lookahead of a forking cell bid
  for output 0 as if the cell did not fork. This is the rule of review row B-2.
- router_fork_weak sets WEAK_BYPASS, which drops the conditions on the flit's own VC from
  the bypass rule, as router_vc_weak does.
- router_fork_no_hold sets NO_HOLD, which removes the hold of buffered heads.
- router_fork_bf_stall sets STALL_BF, which stops the sink behind output 1, and asks only
  whether the input VC and output 0 still drain.

Results
-------

Each barrier row is from one run of ``make model`` on this machine (8 threads), which took 10
minutes in all. The barrier runs differ only in their scenario constants. The three router_vc
rows are from a later run of ``MODEL_ONLY=router MODEL_THREADS=2 make model`` (rumur 2025.02.02),
after the router model gained the second downstream VC and the hold, on a machine shared with
other jobs. The barrier model was not changed. For this release its eight runs were repeated
with ``MODEL_ONLY=barrier MODEL_THREADS=4`` on a shared machine, and each gave the result of
its row again (every scenario passes, the two rejected rules show their counterexamples), in
38 to 192 s a run.

The forking router rows are from one run of ``MODEL_ONLY=router_fork MODEL_THREADS=1
model/run.sh`` on one core of a machine shared with other jobs (rumur 2025.02.02). Before it,
``MODEL_ONLY=router MODEL_THREADS=1 make model`` on the same core gave the router_vc row again
(56,558 states, 63 s) and both router_vc variants showed their counterexamples. A whole
``make model`` with one thread on that core, which our own model runs shared at the time,
did not finish barrier_faults or barrier_shrink_dead within 280 s, so the barrier model needs
several threads to stay within its limit. That run was stopped there, and the other barrier
runs were not repeated with one thread. A last ``MODEL_ONLY=router MODEL_THREADS=1 make
model`` on the same core, with the model as committed, gave every router_vc and forking
router result again (router_vc 53 s, router_fork 39 s, router_fork_vc2 191 s). Over these
three runs router_fork_vc2 took 184 to 214 s, so on a loaded core it is the run closest to
the limit. Its verifier spends about 40% of its time on the liveness property.

.. list-table::
   :header-rows: 1

   * - Run
     - Scenario
     - States
     - Time
     - Result
   * - barrier_faults
     - 2 sources, 2 egress ports, one death, one gap, one halt, no commit
     - 4,485,214
     - 99 s
     - pass
   * - barrier_shrink_dead
     - commit from 2 to 1 sources with one death (second review case 1)
     - 4,445,044
     - 124 s
     - pass
   * - barrier_egress_half
     - commit from 2 to 1 egress ports, one gap
     - 4,093,080
     - 102 s
     - pass
   * - barrier_egress_full
     - commit from 1 to 2 egress ports, one gap
     - 552,318
     - 50 s
     - pass
   * - barrier_grow
     - commit from 1 to 2 sources with one death
     - 270,359
     - 48 s
     - pass
   * - barrier_halt_resume
     - halt, then a commit that resumes
     - 4,029,025
     - 95 s
     - pass
   * - barrier_old_done
     - as barrier_shrink_dead, done also waiting for ejector room
     - 54,575 when the deadlock was found
     - under 1 minute
     - deadlock found, as expected
   * - barrier_busy_pend
     - from 1 to 2 egress ports, BUSY sized from the pending configuration
     - 23,508 when the overrun was found
     - under 1 minute
     - ring overrun found, as expected
   * - router_vc
     - bypass rule and hold as built
     - 56,558
     - 116 s
     - pass
   * - router_vc_weak
     - bypass rule without the conditions on the own VC
     - 726
     - under 1 s
     - flit order counterexample, as expected
   * - router_vc_no_hold
     - buffered heads not held after a lookahead head took a VC
     - 350
     - under 1 s
     - head allocated into a VC that is not free, as expected
   * - router_fork
     - fork rules of the plan, 5-flit cells, one downstream VC per output
     - 79,250
     - 56 s
     - pass
   * - router_fork_vc2
     - fork rules of the plan, 2-flit cells, two downstream VCs per output
     - 315,430
     - 214 s
     - pass
   * - router_fork_free_one
     - place freed when either branch has read it
     - 2,090
     - 8 s
     - flit lost on the slower branch, as expected
   * - router_fork_bypass
     - forking head lookahead bids for output 0
     - 11,613
     - 10 s
     - copy lost (cell never seen on output 1), as expected
   * - router_fork_weak
     - bypass rule without the conditions on the own VC
     - 519
     - 6 s
     - payload flit of a forking cell bypasses, as expected
   * - router_fork_no_hold
     - buffered heads not held after a lookahead head took a VC
     - 155
     - 6 s
     - head allocated into a VC that is not free, as expected
   * - router_fork_bf_stall
     - sink behind output 1 stopped
     - 24,532
     - 21 s
     - input VC never drains (liveness), as expected

Times include translating and compiling the verifier, about 40 s per barrier run. The
barrier runs together take about ten minutes, so ``make model`` as a whole is past the
five-minute mark, while every single run stays under it.

Without the hold, the router allocates a VC twice in four cycles. Another input's buffered
head takes VC0, so the modelled head's lookahead loses and its head is written to the buffer.
In that cycle SA-I picks the head, since VC1 is still free, and another input's lookahead head
takes VC1. In the next cycle the picked head is granted with no free VC left. With the hold it
waits one cycle and then stays unpicked until a VC is free again.

The weakened router shows review row 2 in five cycles. A head's lookahead wins the
output and the head bypasses. The first payload flit's lookahead loses to another
input's buffered flit, so that flit is written to the buffer. In the same cycle the
second payload flit's lookahead finds no buffered request yet and wins, so the second
payload flit leaves one cycle ahead of the first. With the rule as built, the second
payload flit's lookahead sees its VC being written and does not bid.

With the rules of the plan the forking router passes at both sizes. Each branch delivers
its cells whole and in order, every place is freed once, and the router always drains. The
variants show why each rule is needed.

- Freeing a place at the first read loses a flit in five cycles. The forking head is
  written, and both branches read it in one cycle. The first payload flit is written and
  picked for both branches. Output 1 loses to a buffered flit of another input, output 0
  reads the flit, and its place is freed. Branch 1 now points at the second payload flit,
  which it sends in place of the first.
- A forking head lookahead that bids for the bypass loses the whole copy with no contention
  at all. The head wins output 0 and bypasses, and the payload flits follow it on the
  bypass. Nothing is written into the VC, so output 1 never sees the cell, and the next head
  finds that cell still owed. This is review row B-2 within one router.
- The payload lookaheads of a forking cell need not know that it forks. In
  router_fork_weak upstream leaves a gap after the head, which is written, read by both
  branches in one cycle and freed. The first payload lookahead then finds the VC empty and
  not being written, and without the condition on a cell that is already buffered it
  bypasses on output 0 alone. With the rule as built it does not bid.
- The hold is needed per output. The shortest case is that of router_vc_no_hold at one
  output with one downstream VC, on a cell that does not fork. router_fork and
  router_fork_vc2 pass with the hold for forking heads too, whose branches are held only at
  the output where a lookahead head took a VC.
- A sink that stops behind one branch stops the whole input VC. A cell that does not fork
  leaves, then a forking cell fills the stopped VC behind output 1. The next forking cell
  gets its VC at output 0 and streams there, but branch 1 never gets a VC, so no place is
  freed and the next cell cannot enter. The beamformer ejector must therefore always sink
  (by its slot at round start or by discarding), as the plan requires.

What the models leave out
-------------------------

- The barrier model has two tiles, so the notification mesh is one hop and the
  8-cycle window bound is not checked. The window is taken as exact, as the
  notification node guarantees by construction.
- Positions are bounded at three groups, so the pointer never wraps a frame twice, and
  one commit, one halt, one death and one gap are allowed per run, split across six
  scenarios to keep each run under five minutes. No scenario combines a commit with
  both a halt and a death.
- Timestamps, frame headers, header errors, duplicates and the link timeout are not
  modelled. A port goes down in one step, as if its timeout had expired.
- The F-engines may send any number of cells in a slot, which is faster than the
  link. This only adds behaviour.
- The configuration bus is taken to reach every tile within a slot, and shadow writes
  are refused while a commit is pending, so every tile copies the same shadow.
- Progress is checked as the absence of stuck states, not as full liveness: a cycle
  of states that never starts a round but keeps changing would not be reported. The
  full liveness check did not finish in five minutes at this size.
- The staging positions are counted, not mapped, so the position table of the
  recycling scheme is left to the staging tests.
- The model's steps are slots, so an arrival is judged against the pointer as it stands.
  The ingress and the staging judge a first beat or cell against the pointer of the cycle
  before. In the first cycle after a move this can only let a group that just became late
  in, to be freed later as late, or drop a group as overflow whose slot just became stale
  (after a pointer load the staging uses the loaded pointer, so only after a step or a
  frame jump). Neither changes a round or the barrier, so the model was not changed for
  it. A load that flushes the staging also drops, without an event, the groups whose first
  beat was judged up to the cycle after it, which the model does not show either.
- The router model has one input VC and one output port, and abstracts the other inputs
  as one requester. SA-I between the two VCs of one input, VN1 and the XY route
  computation are not modelled.
- The other inputs' flits use no credits of the modelled VCs, and their heads take only
  a VC that is free at their grant. The hold that protects their buffered heads after a
  lookahead take of this input is therefore assumed, and it is checked only for the
  modelled input.
- In the router model a returned credit can be used in the cycle it arrives, which
  is one cycle earlier than in the RTL. This only adds behaviour.
- The forking router model has one input VC, and the other inputs are abstract as in the
  router input VC model. The input's other VCs, which wait while SA-I picks the forking
  VC, VN1 and the forks of other inputs are not modelled.
- At the full cell size each output has one downstream VC. With two downstream VCs a cell
  has one payload flit, the branches are at most two flits apart, and the two-credit rule
  of payload lookaheads always holds in a VC that a head could take. Two VCs at five flits
  did not finish in five minutes.
- Every cell goes out on output 0. A cell that leaves on output 1 alone (a beamformer-only
  cell at a later router) is not modelled, because such a cell is an ordinary one there.
- Upstream decides per cell whether it forks. The route computation, the kind field and
  the lookaheads that each branch sends to its next router are not modelled, and the
  sixth output of the router of BF_TILE is output 1 like any other.
- Which branch SA-I picks, when both can go with different flits, is chosen freely in
  every cycle. Progress is checked as reachability of an empty router, so a branch that
  an unfair arbiter starves forever would not be reported.
- The sinks drain between cycles. As in the router input VC model, a returned credit can
  be used in the cycle it arrives, which only adds behaviour.

Decisions the specification must state
--------------------------------------

The models needed these rules, which the plan did not state or stated otherwise.

- BUSY is sized from the configuration the round carrying q will run under (pending
  only if armed and q is at or past START_TS). Sized from the armed pending
  configuration alone, the ring overran (barrier_busy_pend).
- BUSY is also set while the round table entry of the next round number still holds a
  round, and a tile that is not an egress for a round writes no entry.
- A group of the running round is under release until its last read, although it is
  older than the pointer. It is never stale in that time.
- Arming at the end of the nack window takes effect after that window's round
  decision, so a round that starts in that window runs under the active
  configuration and matches the BUSY bit loaded for it.
- A port that is down still reports HAVE, NEAR and FORCE for groups it holds, and
  never WAIT or PAST.
- An inactive port still follows its F-engine's stream positions, so the nack rule
  and PAST work for ports that a commit adds.
- A halted fabric neither starts rounds nor moves the pointer. A round already
  running closes normally.
- The read of the last slot's cell happens before the deciding window, and the cell
  enters the network when the round closes. The drain bound counts from the close.
- Only one commit may be outstanding. The control block raises no commit while any
  tile holds a pending configuration.

The forking router model needed these rules, which the plan leaves open.

- The input VC has one read register. SA-I picks one flit of a VC per cycle, for one
  branch or, when both read positions are at that flit, for both. Each output grants on
  its own. While the branches are apart, a forked cell takes up to ten reads, one per
  cycle, and the input's other VCs are not picked in those cycles.
- When both branches could go with different flits, the model leaves the choice free, so
  any arbiter, round-robin for one, meets these checks.
- A place is freed in the cycle of its last read, and its credit goes upstream in the next
  cycle. A read by both branches in one cycle frees the place once. At most one place is
  freed per cycle, because at most one flit is read.
- Each branch gets its downstream VC at its own output when its head is granted there, and
  its tail releases that VC as it crosses. Until a branch has its VC its read position stays
  at the head, so the other branch can run ahead by the whole cell.
- The hold of buffered heads acts per output. A forking head picked for both outputs is
  held only at the output where a lookahead head took a VC in the cycle before.
- Only the head lookahead is refused on account of the fork. The payload lookaheads of a
  forking cell are refused by the rule for a cell that is already buffered, so the router
  does not need the kind of a payload lookahead.

Router bench tests from the counterexamples
--------------------------------------------

Each counterexample of the forking router model must become a router bench test. The
forking router is not built yet, so none of these tests exists.

.. list-table::
   :header-rows: 1

   * - Test
     - Counterexample
     - What the test must show
   * - rtr_fork_free_late
     - router_fork_free_one
     - A forking cell whose branch toward BF_TILE loses the first payload flit to a buffered
       flit of another input while the other branch reads it. The late branch delivers
       every flit in order, and each credit goes upstream only after the second read.
   * - rtr_fork_free_path
     - router_fork_bypass
     - A forking cell against free outputs in every cycle of its approach (review row B-2).
       No flit of the cell bypasses the fork router, and both branches are delivered whole.
   * - rtr_fork_payload_la
     - router_fork_weak
     - A forking cell with a gap after the head, so that the head is read by both branches
       and freed before the first payload lookahead. Every payload flit is buffered and
       reaches both outputs.
   * - rtr_fork_hold
     - router_fork_no_hold
     - The head of a forking cell picked for both outputs while a lookahead head of another
       input takes the last free VC at one of them. That branch waits for a free VC, and the
       other branch leaves. The counterexample is on a cell that does not fork, so the test
       extends it to a fork.
   * - rtr_fork_bf_stall
     - router_fork_bf_stall
     - The sink behind the beamformer output stopped while forking cells arrive. Once its
       downstream VCs hold a cell each, the next forking cell holds the input VC, and once
       the sink drains again every cell leaves whole and in order on both outputs.
