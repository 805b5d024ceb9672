Protocol models
===============

Two Murphi models check the ordering protocol of the fabric before and beside the RTL.
``make model`` runs them through ``model/run.sh``, outside CI. The script translates
each model, compiles the verifier with ``-O2 -mcx16``, runs it, and fails on any error,
failed property or run past its time limit (280 s). It also runs three variants with a
rule the design review rejected and one without the router's hold of buffered heads, and
fails unless each of them shows its counterexample, so the checks are known to be able to
fail. ``MODEL_ONLY`` limits a run to the checks whose names start with its value.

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

Results
-------

Each barrier row is from one run of ``make model`` on this machine (8 threads), which took 10
minutes in all. The barrier runs differ only in their scenario constants. The three router rows
are from a later run of ``MODEL_ONLY=router MODEL_THREADS=2 make model`` (rumur 2025.02.02),
after the router model gained the second downstream VC and the hold, on a machine shared with
other jobs. The barrier model was not changed. For this release its eight runs were repeated
with ``MODEL_ONLY=barrier MODEL_THREADS=4`` on a shared machine, and each gave the result of
its row again (every scenario passes, the two rejected rules show their counterexamples), in
38 to 192 s a run.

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

Times include translating and compiling the verifier, about 40 s per barrier run. The
barrier runs together take about ten minutes, so ``make model`` as a whole is past the
five-minute mark, while every single run stays well under it.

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
