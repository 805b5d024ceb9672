Eufaula-CT microarchitecture
============================

Eufaula-CT is an array of identical tiles, 4x4 by default and 2x2 for proofs and layout. Tile t
owns ingress port t and egress port t, a five-port router and a copy of the mode state of the
fabric. Cells cross the data mesh under a 16-slot time-division schedule. Once per slot a
one-bit-per-tile notification mesh gives all tiles the same view of progress, and each tile
applies the same rule to it, so the release pointer, the round number and the configuration
stay identical without a central sequencer. The control block sits beside tile 0.

The ports, formats, registers and ordering rules are stated in the Eufaula-CT interface
specification, and we do not repeat its tables here. This note describes the design as built.

Tile and units
--------------

A group of 16 cells enters at the ingress and waits in the staging buffer until its round. The
injector then reads it out one cell per slot, and the router carries each cell to the egress
tile of its channel. There the ejector collects the cells of all sources into blocks, and the
sequencer turns each block into time-major beats. On its way to the port each beat passes the
requantizer, and the power detector beside the ejector decides whether the block is flagged.

==============  ===================================  ================================  =======
Unit            Job                                  Main state                        Clock
==============  ===================================  ================================  =======
euf_ing         frame checks, lateness, link timer,  frame state, expected timestamp,  gated
                packing beats into staging words     stream position, high water,
                                                     link timer
euf_stg         skew buffer, cell reads, position    slot state, tags and valid bits,  gated
                recycling, the source barrier bits   position maps, write buffer
euf_inj         schedule tables, staging reads,      three tables, three-entry cell    gated
                packetizing, injection, done         queue, local credit counters
euf_rtr         five-port router, XY routing, two    VC buffers and allocation,        free
                virtual networks, credits            credit counters
euf_ntf         OR-merge of the notification vector  one register of P + 9 bits        free
euf_mode        time base, barrier decision,         pointer, round, commit state,     free
                pointer, commit and halt             pending and active configuration
euf_ejc         reorder ring, round table, release,  ring head and count, fill bits,   gated
                drain bound and masking, BUSY        round table, per-VC assembly
euf_seq         egress blocks under backpressure     block queue, flit FIFO, hold      gated
euf_rfi         block power, channel table, flag     cell sums, block accumulators,    gated
                and gain of each released block      table RAM and written bits
euf_requant     8+8 to 4+4 requantization, zeroing   two beat stages                   gated
euf_pwr         clock enables of the gated units     two membership enables            free
euf_tgt         tile window over VN1, counters       request buffer, 32-bit counters   free
euf_csr (once)  APB4 registers, configuration bus,   shadow registers, commit status,  free
                commit and halt, interrupt, VN1      one outstanding tile access
                master
==============  ===================================  ================================  =======

The local router output feeds VN0 flits to the ejector, VN1 requests to the tile target and VN1
responses (at tile 0) to the control block. The target answers through the injector of its
tile, which is the only way into the local router input.

Time base
---------

The phase counter of euf_mode runs 0 to 7 and defines the slot. A round is 16 slots, and in slot
k of a round tile t sends channel offset sched_t[k] of the round's group. A notification window
is exactly one slot.

The own bits of a tile are formed during phase 0 from state that took the previous decision at
the end of phase 7. The notification register loads them at the edge ending phase 0, merges the
neighbour registers at the edges ending phases 1 to 6, and holds in phase 7. euf_mode samples
it at the end of phase 7, and the decision is in force from phase 0 of the next slot. Six merges
cover the diameter of the 4x4 mesh (two at 2x2), so a bit set anywhere in phase 0 reaches all
tiles in the window. This is the 8-cycle notification latency.

All tiles hold the same mode state because they leave reset in the same cycle, sample the same
OR in the same cycle and apply the same rule to it. The configuration is copied from the same
shadow in the same window, the shadow is locked while a commit is in progress, and euf_mode and
euf_ntf are never clock gated. The top-level checker asserts equal phase, vector and active
configuration at all tiles.

The barrier
-----------

The vector has a done bit per tile and nine shared OR bits, each about the group q at the
release pointer. As built, the own bits mean the following.

* done[t] reports injection only. During a round it is set when the cells of earlier slots have
  all started (or were found missing), the cell of the current slot is in hand, and an empty
  local VN0 VC is free for it. With no round at the tile it means no read or cell is pending.
* BUSY is separate. The ejector sets it when it lacks room for the next round. It holds back
  the next start but never the close of the current round.
* HAVE comes from an active source whose slot for q is closed, complete or with cells missing
  after a refused refill.
* WAIT comes from an active source that is up, does not hold q and is not past q in its stream.
  A port that is up but has taken no header since reset or activation waits for any group.
* NEAR comes from a source that holds or expects a group of q's frame at or after q.
* PAST comes from a source that is up and already past q in its stream.
* A port no longer expects a group once it has taken the group's last beat, and no longer
  expects any group of a frame that it has ended (see Barrier bits). It keeps expecting a group
  that its staging is still writing.
* FORCE comes only from a source that holds q itself and whose staging is within 4 cells of
  full.
* COMMIT, NACK and HALT serve the commit and halt (see Configuration).

A port that is down, or is not a source for q, reports none of the source bits.

A window is eligible when no round runs or the running round is in its last slot. In an eligible
window with all done bits set the running round closes. If in addition BUSY is clear, the fabric
is not halted and run is set, euf_mode takes the first of these that applies.

#. If WAIT is set and FORCE is clear, the slot is idle.
#. If HAVE is set, a round carrying q starts in the next slot and the pointer advances one
   group.
#. If NEAR is set, the pointer advances one group without a round.
#. If PAST is set, the pointer moves to group 0 of the next frame.
#. Otherwise the slot is idle.

FORCE implies that its setter holds q, so the RTL writes the first test as WAIT and not both
FORCE and HAVE. The close of one round and the start of the next fall in the same window, so
rounds run back to back at 128 cycles. The pointer (ts, g) wraps g at G to (ts + T, 0). The
wrapped value, the next group and the groups left in the frame are registered during the slot,
so the decision itself is a multiplexer. A pointer move without a round skips groups, one for a
step and G - g for a frame jump. The skip count adds them in the next phase 0, and a skipped
group makes no block at any egress. With the pointer euf_mode registers the move that it made
(ptr_move: none, one group, or group 0 of the next frame at T = 4 or 8), and with the round's
group that group's slot one-hot (rnd_group_sel), for the staging, whose clock may have been off
at those edges (see Staging, Pointer relations).

With all links silent no source sets WAIT, HAVE, NEAR or PAST, so the pointer stays where it is
and a stream that resumes later is not judged late. A port that goes down stops reporting after
its link timeout, so the barrier never waits on a dead F-engine.

Staging
-------

The staging SRAM is one-port and 512 bits wide, 64 KB by default and 8 KB in the layout build.
A cell is two words and a slot holds 16 cells, so the default build has 32 slots. Group g of a
frame uses slot g mod 32 and is tagged with the low 16 timestamp bits and the high group bits.
Each cell position has a valid bit. A slot is empty, filling (the ingress is writing it),
closed (its last cell is written, or a refill was cut short) or releasing (its round has
started).

The unit is written as three modules.

* euf_stg keeps the writer, refill and release registers, the pointer relations, the barrier
  bits and the occupancy.
* euf_stg_slots holds the slot table with its one-hot selects, the writer's view, the scrubber
  and every lookup of the table.
* euf_stg_port holds the write buffer, the SRAM and the read responses.

An injector read request is looked up against the slot state and tag in the cycle it arrives,
and the outcome (open release, valid bit, position) is registered, so the RAM address comes
from flops. A round that starts on the slot in the same cycle counts as started with no read
made. In the next cycle the release must still be open on the same slot, which covers a release
that ends, restarts on another slot or is flushed at the edge in between. On a hit the two
words are read in consecutive cycles. The response follows the request by a fixed two
cycles, as two words on a hit and one miss response otherwise. The request itself counts as the read
of that cell, hit or miss, and it is recorded at the edge after the lookup together with the
registered outcome. The release therefore cannot end before its last read has been checked, and
the last of the 16 reads of a complete group hits like the others. Reads take the RAM port ahead of writes, and ingress words wait in a
two-entry write buffer. The injector leaves at least three idle cycles between reads, which is
enough for the buffer since the ingress delivers one word per 4.25 cycles. A release ends with
the round once all 16 reads are made. Reads that slip past keep it open, and the next round
start ends it in any case.

Position recycling lets the next group into a slot while the old one is still being read. The
staging records the position freed by the n-th read, and cell n of the arriving group takes that
position, but only once read n has happened. Otherwise the rest of the arriving group is
dropped, its cells stay invalid, the slot closes with what it has, and one OVERFLOW is counted.
A first cell that meets a releasing slot before any read drops its group whole. Without
recycling the refill of channel 0 would wait for whichever slot reads it, which costs up to 15
slots of skew.

The other arrival cases follow the interface specification.

* A group older than the pointer at its first beat is late, dropped and counted LATE. The
  ingress judges it against the pointer in force in the cycle of that beat, in the next cycle
  (see Pointer relations).
* A group arriving into a slot held by an unreleased group at or after the pointer is dropped
  whole (OVERFLOW). The first cell judges the held group against the pointer in force in its
  own cycle, also right after a pointer move (see Pointer relations).
* A held group older than the pointer is stale. A scrubber visits one slot per cycle and frees
  such a group, counting it LATE, and an arrival frees a stale slot itself if the scrubber has
  not reached it. The group of the running round is not stale before its last read.
  The scrubber reads the slot, takes its age and frees it in three consecutive cycles. A slot
  that another update (take, close, abort, start, release end or flush) changes in those cycles
  is passed over until the next visit, 32 cycles later. This includes an update at the edge
  that ends the read cycle, such as a round start there. An update at the free edge wins over
  the free: a take into the slot frees the old group itself and counts it once, a start or a
  flush cancels the free, and a slot that the writer owns or that is releasing is never freed.
* A pointer move backward or by 4,096 timestamps or more empties all slots, because the 16-bit
  tags would otherwise alias, and after a backward move the slots would hold groups of a stream
  position that the fabric has left. A load into the pointer's own frame is backward unless the
  pointer stands at group 0. An activation that removes the port from the sources does the
  same. The flush also drops, without an event, the rest of the group being written and every
  group announced up to the flush cycle, whose first beat came before the load and was judged
  against the pointer before it. Their first cells are ignored, also one that lands in the
  flush cycle itself, so no group of the stream position that the fabric has left is held after
  the flush. A group whose first beat falls in the cycle after the load or later is announced
  after the flush and judged against the loaded pointer, so it is kept when it is on time.
  The staging reports the flush to the ingress (stg_flush), which resets its high water there
  (see Configuration, commit and halt).

Writer slot view
~~~~~~~~~~~~~~~~

A first cell decides between take, refill and drop from registers. The ingress announces the
group of every kept first beat (ing_nx_valid, ing_nx_group) three or more cycles before that
beat's word reaches the staging, since the word needs three more beats. It announces the group
before it judges it, and a group that it judges late in the cycle after the announcement is
withdrawn by its LATE event, which ends the staging's wait for the first cell. In the cycle of the
announcement the staging reads the slot's state, tag, map and map flag, and settles the state
against the updates of that edge. In the next cycle it completes the tag and map from the
registers that then hold the updated values, and from then on the copy (the view) follows every
update of its slot. The age of the view is registered one cycle after its tag, so it is ready
three cycles after the announcement. After the first cell the view stays on the slot and serves
the map positions of the remaining cells of the group.

Each update of the slot reaches the view at the same edge as the slot.

==================  ==========================================================================
Update              Effect on the view (lookup edge, and every later edge)
==================  ==========================================================================
take                filling, with the new tag and group bits; the map restarts from the
                    identity if it was partial
close               closed, when the writer's last word lands on the view's slot
abort               empty, when the writer's group is cut short on the view's slot
start               releasing, when a round starts on the view's slot
scrub               empty, when the scrubber frees the view's slot
release end         the freed map and its flag, and closed or filling with the refill's tag if
                    a refill is kept, else empty
flush               empty, and the announced group is void (see Staging)
read n              none, because a first cell takes the refill check and the freed positions
                    from the release registers in its own cycle, so every read up to then
                    counts, including one made in the start cycle or on the lookup edge
==================  ==========================================================================

The view moves to the announced slot at the edge after the lookup, so its registers equal the
slot that they name after every edge. Its age lags one more cycle. At the lookup edge the
announced group's own first cell has not arrived, so a take cannot land on the announced slot
there. Nor can an abort, although the aborted group may share the slot (with 64 groups, a
frame cut short in group 32 and group 0 of the next frame). The abort reaches the staging in
the cycle after the short beat, directly and not through the write buffer, and the next first
beat follows a header, so the abort lands at least two edges before the lookup edge. The view
handles every update at that edge all the same. The staging checker asserts that the view
equals its slot after every edge, that the registered age is that of the slot against the
pointer of the cycle before, and that the age a first cell uses is that of the slot against
the pointer in force in its own cycle, after every pointer move that the mode unit makes. The
unit bench lands a start, a release end, a scrub and a flush on the lookup edge, and an abort
just ahead of it.

Pointer relations
~~~~~~~~~~~~~~~~~

An arrival is judged against the pointer in force in its own cycle, also in the cycle right
after a pointer load, step, round start or frame jump. Both the ingress and the staging judge
from registered relations, and each takes care of that one cycle in its own way.

The ingress judges a first beat in the cycle after the beat, from the relations of the stream
position to the pointer registered at the end of the beat's cycle, so against the pointer in
force at the beat. The first beat is kept and announced meanwhile. A group found late is
dropped from its second beat on, before any of its words is packed, and its LATE event, which
reaches the staging in the cycle after the announcement, withdraws the announcement. Neither
the keep enables of the packing registers nor the announcement wait for a pointer order.

The age of the view and the scrubber's age are registered against the pointer of the cycle
before. The pointer moves only forward between flushes, and only at a decision edge or an
activation, so a group that was older than that pointer is still older, and the lag only
postpones a group becoming stale by one cycle. For the scrubber that is all. A first cell in
the cycle after a move must see the groups that the move has passed, or it would drop an on-time
group as OVERFLOW against the old group that the scrubber then frees as LATE. The view's age is
therefore also registered against every pointer that a move can bring, and the first cell
picks the one of the move that the pointer made at the last edge:

==========================  ===================================  ============================
Move at the last edge       Told by                              Age used
==========================  ===================================  ============================
load (idle activation)      cfg_activate on an idle fabric       against (pending START_TS, 0)
next frame, T = 4           ptr_move = T4                        against (ts + 4, 0)
next frame, T = 8           ptr_move = T8                        against (ts + 8, 0)
step or round start         ptr_move = GROUP                     older, or equal to the old
                                                                 pointer
none                        ptr_move = STAY, no load             against the pointer
==========================  ===================================  ============================

A frame jump, and a step or start at the last group of a frame, bring (ts + T, 0), and no other
move happens between loads. euf_mode registers the move code (ptr_move) at the edge that moves
the pointer, on the free clock, so the code names the move of the last edge whatever the
staging clock did. A load reports STAY and is told by cfg_activate. The registered ages are of
the cycle before, because the wait for an announced first cell keeps the staging busy, so
every edge from the announcement to the first cell is clocked. The selection is a multiplexer
of flops behind a decode of the two-bit code, so the first cell still decides from registers.
Without a flush a load finds the slots holding groups at or after the
old pointer (after a halt, every slot can hold one), and the age against (START_TS, 0) frees
those that the load has passed. With a flush the slots are empty.

At a load the ingress therefore judges a group whose first beat falls in the cycle after the
load against the loaded pointer. For example, after a backward load from (ts0, 40) to (ts0, 0)
group (ts0, 25) is kept if its first beat falls in that cycle, and groups of frame ts0 whose
first beats came before the load are late. Without a flush, a group between the old pointer and
START_TS whose first beat came before the load is written and then freed as LATE, as for a group
that becomes late while it arrives.

The barrier bits are not delayed. They are loaded in phase 0, the cycle after the pointer moves,
so they take the slot at q and the pointer combinationally. In the cycle of a load that
flushes, the held groups do not count for HAVE, NEAR or FORCE, since the flush empties their
slots at the end of that cycle. The stream position then counts for NEAR only when it is inside
the loaded frame, because a stream behind that frame sets WAIT in the same cycle. A stream that
has ended the loaded frame is past it and sets PAST alone. A group that the staging is writing
no longer counts as expected in that cycle either, since the flush drops it. Without that
term a backward load within a frame, with the stream past group 0, would leave PAST alone and
move the pointer on to the next frame.

Two other decisions are judged a cycle ahead without a change of timing.

* A round starts for the group that the pointer held in the cycle before, so the slot at the
  pointer, with the updates of each edge applied, is registered as ready to start. The ready
  bit is set only for a closed slot, and a closed slot keeps the staging busy, so the edge that
  sets it is clocked and the edges after it up to the start are as well. A first cell in the
  start cycle tells whether the round starts on its own slot from the view's registered match
  with the pointer of the cycle before (v_at_ptr), because the round starts for exactly that
  group and only on a slot that holds it.
* Only an activation on an idle fabric (run clear, halted, or HALT in the window) moves the
  pointer backward or far, by loading START_TS, with cfg_activate high in the next cycle.
  The move from the pointer to the pending START_TS and the idle condition are registered
  every cycle, so the flush under cfg_activate needs no comparison with the pointer that has
  just moved. An activation between rounds on a running fabric never loads the pointer.
  The pointer, START_TS and the idle condition change while the staging clock may be off, so
  the staging raises busy in every cycle in which either register differs from its next value.
  That clocks it for exactly the edge that updates the register, and each register therefore
  holds the value of the cycle before, as if it ran on the free clock, however long the clock
  was off. The judgement changes rarely (at a commit, a halt, and the first frame move after an
  activation), so an idle staging is clocked for a few edges in a run. The commit window's wake
  of the staging is no longer needed for this judgement.
  A third register holds whether START_TS equals the pointer's timestamp while the pointer
  stands past group 0, which makes the load a backward move within the frame. It changes with
  the groups of the START_TS frame, so it raises busy only while the fabric is idle, where the
  pointer stands still and the register is used. The edge at which the fabric turns idle
  updates it together with the idle register.

The slot updates take one-hot copies of their slot indices (writer, release, view, scrubber,
round) rather than decoding them, and the checker holds each copy equal to its index. The
round's copy (rnd_group_sel) is registered by euf_mode on the free clock with the round's
group, one-hot over the 32 slots of the largest staging, and the staging folds it onto its own
slots for the start's slot update. The view's update and the scrubber compare their slot with
the round's group (rnd_group), which euf_mode also holds on the free clock. None of these
depends on the staging clock at the edges before the start. Before this change the staging
registered its own copy of the pointer's slot and both comparisons at every clocked edge,
which was right only because busy kept that edge clocked (Design review, row S-16).

The terms that are still registered from the pointer rest on busy, and the formal job
stg_gate proves them with the staging's clock enable free in every cycle without a wake: the
ready bit of the slot at the pointer (set only for a closed slot), the view's ages and
v_at_ptr (the wait for an announced first cell), and the pointer-jump judgement (its own busy
term).

Barrier bits
~~~~~~~~~~~~

The barrier bits come from the slot at q, the ingress stream position and a registered fill
level. The level counts a held slot as 16 cells, the releasing slot as its unread cells plus its
refill, and the filling slot as the cells written so far. FORCE needs 508 cells, which is 31
slots and 12 cells of the next. Every slot's tag is compared with the pointer's tag once, and
that one vector serves both the readiness of the slot at the pointer for a start and the held
groups at or after q that NEAR reports.

The ingress reports the stream position as its frame relation to the pointer (ing_behind,
ing_same) and the next group that it expects in that frame (ing_group). A port is past q when
its frame is after q's, when it has ended q's frame, or when it is inside q's frame and expects
a group above q.

* ing_group is the group of the channel count, so it moves to g + 1 at the last beat of group
  g, whether the group was kept or dropped, and to 0 at an accepted header.
* A register marks the frame as ended at its last expected beat (also of a long frame), at a
  short frame and at a header that leaves no data to take (a header-only frame, or a
  resynchronising header outside the window). A header that starts a frame with data clears
  it. While it is set ing_same is clear, so the port is past every group of that frame and
  expects none of them for NEAR.

A port that a commit removes from the sources drops its later frames at the header, so its
position stays at the end of its last frame, which is past every group of that frame.

The position passes a group one cycle before the group's last word closes its slot, and a
refill of q is decided only at the end of its release. The staging therefore does not count a
port as past q while the slot at q is filling with q or the refill registers hold q, outside
the flush cycle of a jump. In those cycles the port sets WAIT and not PAST, so the pointer
never passes a group that is about to be held. These terms are registers compared with the
pointer, beside the tag compares above, and add no path ahead of the phase-0 load.

Skew arithmetic
~~~~~~~~~~~~~~~

A port delivers a group every 136 cycles. Let port A complete q at time 0 while the pointer
waits for port B.

#. A holds q to q + 30 (496 cells) at 30 x 136 = 4,080 cycles.
#. Twelve more cells at 8.5 cycles each bring it to 508 cells at 4,182 cycles, and A raises
   FORCE from the next window.
#. The round for q starts by 4,182 + 16 = 4,198 cycles. Read n happens by 4,198 + 8n, ahead of
   cell n of q + 32, which lands in the same slot at about 4,224 + 8.5n, so the refill is safe.
#. B is still waited for if it holds q by the window in which FORCE is first loaded. Less the
   ingress pipeline and the window alignment, about 4,170 cycles of skew are absorbed, against
   the 4,096 required.

One group past the window (about 4,232 cycles) the round is forced without B. While B stays more
than the window behind, it loses every group that the pointer passes before the group arrives,
each dropped and counted once as LATE, and its cells are masked at the egress.

Injector
--------

The injector holds three schedule tables of 16 four-bit entries. The shadow is written over
VN1, the commit window copies it into pending, and the activation copies pending into active.
At 4x4 all three leave reset as the tile's row of the reference schedule, a constant table in
``rtl/include/euf_ref_sched.vh`` that ``sw/gen_ref_sched.py`` writes together with
``sw/euf_ref_sched.h``. The 2x2 array keeps the rotation j = (t + k) mod 16, which has no shared
link there. A permutation check of the shadow feeds NACK.

Reads run one slot ahead. The cell of slot k + 1 is read from the start of slot k, and a round
start reads the cells of slots 0 and 1 back to back. A read waits for a free entry in the
three-entry cell queue, so the staging never releases a cell that has nowhere to land. The
queue pointers have two bits, and every table is read through a four-entry view whose last entry
repeats entry 2, so a pointer value of 3, which no run from reset reaches, still reads a defined
entry. A cell
launches no earlier than its own slot, so the cells of one slot leave all tiles together and
enter the router at the start of the slot. The first cell of a round launches with its first
word, a few cycles into slot 0. A miss is skipped and leaves the slot empty at that tile.

A cell is the head flit of the interface specification and four payload flits. Staging word 0
gives payload flits 0 and 1, and word 1 gives flits 2 and 3. The destination is egress tile
j mod E, and the output port at the local router is computed when the read is issued.

A cell starts only into a local VN0 VC that is empty, with all six credits home, and then
injects in five consecutive cycles. VN1 flits take the cycles between cells and any cycle in
which no local VN0 VC is empty. The request source (tile 0) and the response source alternate
on a tie. Each flit is chosen one cycle before it is driven, and the choice goes out as its
lookahead (VN, VC, head, output port, destination), so the source router sees a lookahead for
every flit and can bypass it.

The done bit follows from the read-ahead. At phase 0 of slot k the cell of slot k is normally
in hand and all earlier cells have started. At the deciding window the last cell is therefore
held with an empty VC reserved for it, because the next VN0 head the injector starts is always
that cell, and a round can close in its own last slot.

Router
------

The router has ports N, E, S, W and local. VN0 carries cells in 2 VCs of 6 flits. VN1 carries
single-flit control packets in 2 VCs of 2 entries, VC0 for requests and VC1 for responses, and
its entries hold only the 52 VN1 bits and their routes. Routing is XY. The pipeline follows
SCORPIO: 36-Core Shared Memory Processor slides, section Scalable On-Chip Network.

* BW and SA-I. The flit is written into its VC, a head gets its route, and a round-robin
  arbiter picks one of the four VCs of the input from the state after this cycle's grants.
* BR, SA-O, VA and lookahead route. An arbiter per output picks an input by rank and then in
  round-robin order, a VN0 head gets a downstream VC, the flit is read into the switch
  register, and the lookahead goes out with the route at the next router.
* ST. The crossbar drives the output register, which is the link.

A buffered flit spends three cycles per router, so a buffered head crossing h links reaches the
local output of its destination 3(h + 1) cycles after it enters. The lookahead bypass below
cuts this to one cycle per router.

VN0 uses virtual cut-through. A head gets a downstream VC only when that VC is unallocated and
all its credits are home, and a 6-flit VC holds a whole cell, so a cell never straddles a
blocked link. VN1 flits keep their VC. Credits return one pulse per freed entry, in the cycle
after the entry is read, and a credit comes back for reuse five cycles after it was taken. That
is below the six entries of a VN0 VC, so one VC streams a cell at one flit per cycle. The tile
sinks return credits as a router would.

The SA-O arbiter of an output ranks its requests before it applies its round-robin order. A
payload flit, whose cell already holds a downstream VC, goes ahead of every head and VN1 flit,
and among heads the one that has waited longest in its input VC goes first. The wait runs from
the head's arrival to its SA-I pick, which registers its class, and is compared in four classes
(4, 8, 16 and 32 cycles or more). A head picked in its arrival cycle therefore has class zero.
A VN1 flit ranks as a head of the top class. Requests of one rank are served in round-robin
order, and that priority moves on only when the output grants a tail, so an output sends one
cell at a time while that cell's input keeps requesting.

SA-I keeps a VN0 cell first from its first pick until the place of its tail is freed, also
through cycles in which the input picks nothing or picks the other VC because the held one has
no flit ready. For a forking cell that is the later branch's read of the tail. Without this hold
the priority moved on after any cycle without a pick, and a later cell in the other VC could
take a downstream VC ahead of a head that had already bid (Design review, rows B-7 and B-12).
Once the first branch of a held forking cell is done, its second branch stays ahead of heads
only, and a cell of the other VC that already holds its downstream VC goes first. Ahead of such
a cell the waiting branch would interleave the two cells whenever it got its VC, and both
outputs would lose their pace.
One request goes ahead of the held cell: a head of the top class whose cell still needs a
downstream VC on one of its branches. It is picked in every cycle in which its output will
have a free VC, so a cell streaming to another output cannot keep it from bidding.

Two cells whose flits alternated would end together and then both wait out the credit loop of
their tails, and with heads queued the link would carry 10 flits in 12 cycles. Sent one at a
time, each tail's credit loop is hidden behind the other VC's cell, and the link carries a flit
in every cycle from the first queued head to the last tail (router bench, rtr_queue). The age
order makes a link that several inputs share serve their cells close to arrival order (router
bench, rtr_head_order). At 4x4 with the densest beamformer comb the link from tile 9 to BF_TILE
takes half its cells from one input, and under a plain round-robin share the backlog of that
input ran back into row 3.

An input reads one flit per cycle, so where its cells wait at two outputs it feeds one of them
at a time. Once the other inputs of those outputs have no cells left, the second output idles
while a flit for it waits (rtr_queue_mixed_both, a known failure).

A VN1 flit moves the round-robin priority on only in a cycle in which a head bids beside it.
VN1 flits of one input, granted while the output had no free VC, would otherwise move the
priority past that input before every free VC, and its head would stay behind the heads of
the other inputs (router bench, rtr_vn1_pointer).

We bound the wait of a head by the following argument, which the router checker asserts
(``a_top_head_passed``) but no proof covers. Flits that hold a downstream VC get their credits
back, at most two cells hold the VCs of one output and each ends with its tail, so a VC frees
for the heads. A waiting head reaches the top class 32 cycles after its arrival. From then on
SA-I picks it in every cycle in which its output will have a free VC, so it bids at every free
VC, no lookahead takes the VC against it, and only a top-class head or VN1 flit ahead of it in
round-robin order goes first. An input goes ahead with at most both of its VN0 VCs before its
tail moves the priority past it, and the other VC of the head's own input can take the input's
turn once. After reaching the top class a head therefore sees at most 18 heads of other cells
take a VC of its output before it, at most 5 of them from one input.

Deadlock freedom rests on four facts.

* XY routing has no cyclic channel dependency within a VN.
* VN0 and VN1 share no buffer.
* The sinks always take their flits, so the network drains. The ejector never refuses a VN0
  cell, the target's request buffer matches its credits, and the control block takes each
  response.
* The barrier waits only on things that progress alone. These are injection (the network
  drains), ejector room (the X-engine or the drain bound frees it) and data (arrival, FORCE or
  the link timeout).

Lookahead bypass
~~~~~~~~~~~~~~~~

The lookahead reaches the router one cycle before its flit and bids for its output in SA-O,
beside the buffered requests. A winning lookahead sets the crossbar select for the next cycle,
and its flit goes from the input link straight into the output register, skipping BW, SA-I and
BR. A flit that bypasses every router of its path spends one cycle per router.

* Buffered flits win. A second round-robin arbiter per output picks among the lookaheads and
  is used only when no buffered flit requests the output, so a buffer is never starved.
* A lookahead bids only if its own input VC is empty, is not being written, and has had no
  flit of the current cell written into it. Once a flit of a cell is buffered, the rest of the
  cell follows it through the buffer, so a later flit never overtakes it (design review row 2).
* A VN0 head gets its downstream VC in the same cycle, under the rule of buffered heads. The
  input VC records the allocation, so payload flits that are buffered later use the same VC.
* A losing lookahead has no effect. Its flit is written into the buffer as usual.
* A bypassing flit returns its credit in the cycle after it crosses, as if it had been written
  and read at once, so the link credit count holds.
* VN1 flits bypass under the same rule. The local output bypasses like any other.

The lookahead carries the destination of its packet, because a bypassing head must send the
next router its route one cycle before it arrives there. The route one router further is
computed from the lookahead beside SA-O and goes out in the new lookahead with the grant.

Timing shaped these choices. The crossbar select of the bypass is a register, like the
buffered one, so the SA-O decision stays off the 256-bit data path, which sees only the link
register and the read register. SA-I computes its requests from the state after this cycle's
buffered grants and credit returns, which makes SA-O grant, dequeue, credit update and SA-I
the longest path of the router. SA-I therefore registers its pick already decoded as a one-hot
request per output, together with the head's VA need, and takes its round-robin priority from
the last selected VC, so that path starts and ends at registers without a decode or a priority
update. Three more measures shorten it without moving a decision.

* Each VC's request and route are formed for both outcomes of the grant, which arrives last,
  and the grant only selects between them.
* The SA-I and SA-O arbiters decode the order of every pair of requesters from their priority
  registers, so a late request passes one AND-OR level to its grant. SA-I registers the SA-O
  rank of its pick, once for the output of the pick's own route and once for the output toward
  BF_TILE, so SA-O compares ranks that come straight from registers. The compare still adds a
  few levels between the registers and the SA-O grant.
* The 256-bit read register loads whenever a VC is selected, not on the grant. A load that was
  not granted is never read, because the crossbar reads the register only after a grant.

The lookahead's grant is kept out of that path:

* a payload or VN1 lookahead bids only with two or more credits on its downstream VC, so its
  take never empties a VC that SA-I counted as available;
* in the cycle after a lookahead head took a VC at an output, buffered heads are held at SA-O
  of that output, because SA-I may have picked one of them for the VC that was taken. The hold
  is a register, so the credit counters stay off the SA-O path.

A VN0 tail that bypasses releases its downstream VC as it crosses, one cycle after its grant.
This only delays a release that must wait for the tail's credits anyway.

The bound checker of the router follows every flit from its input to its output and requires
it to leave in arrival order per input VC, with its data unchanged. It checks the bypass rule
at every bypassing flit, and checks the router's hop and bypass counts, which feed HOPS and
BYPASS, against the flits on the output links, a bypassed flit being one that left one cycle
after it arrived.

Notification node
-----------------

euf_ntf is one register of P + 9 bits and an OR of the four neighbour registers (zero at the
mesh edges), sequenced by phase as described under Time base. It follows the OR-broadcast mesh
of SCORPIO: 36-Core Shared Memory Processor slides, section Notification Network, with one
fixed window per slot, no flow control and a latency fixed by construction.

Ejection and sequencing
-----------------------

The ejector is a ring of 64 cells (8 KB) in four one-port banks. Flit f of cell c sits in bank
(c + f) mod 4, so both a cell and a sequencer pass across sources spread over the banks. A write
that meets a read in its bank waits one cycle in a hold register and then goes first.

When a round starts, a tile that is an egress for it takes (16 / E) x S cells at the ring head
and writes an entry in the round table, indexed by the low four round bits. The entry holds the
base, the layout (format, source and egress codes), the timestamp, the group and a drain timer.
A tile that is not an egress for the round takes nothing and writes no entry. A head finds its
cell at base + block x S + source.

Blocks release strictly in round order and then block order. The oldest block goes when the
cells of all active sources are complete, or when its round is closed and its drain timer has
run out. The timer is loaded with the drain bound in force at the close, so release comes at the
earliest drain bound + 1 cycles after the close. Missing sources are zero-filled, cleared in the
mask and counted as MASKED. A cell for a released block, for a round the tile did not allocate,
of an inactive source or of another egress is dropped and counted as LATE_CELL, and so is a cell
whose block is released before the cell is judged, 4 cycles after its tail reaches the ejector
(section Power detector and requantizer).

BUSY is set when the free cells after this cycle's allocation are fewer than the next round
needs, or when the round table entry of the next round number is still held. While a commit is
armed the need is the larger of the active and pending layouts. Rounds record their own layout,
so a change of source or egress count needs no empty ejector.

The drain bound must exceed the worst cell latency of 64 cycles, so its default is 96. With a
dead source all blocks wait for the drain bound D. Round n closes about 128 cycles after its
start, releases D cycles later and leaves the ring about 130 cycles after that. Round n + 4
needs those cells by its deciding window, about 504 cycles after round n started, so at S = 16
full rate holds while D stays under about 250 cycles.

The sequencer keeps a queue of four released blocks with two read pointers. The reader runs
ahead into the next block and fills an 8-flit FIFO flit by flit across sources, putting in zero
flits for missing sources without a bank read. The emitter sends the header and then the
time-major beats. At 8+8 a flit is one time sample of one source in two beats. At 4+4 a flit
holds two time samples, so the emitter uses the low half at the even time and holds the high
halves of all sources (16 x 128 bits) for the odd time. Both formats thus make one bank read per
two egress beats. The header waits for one flit at 8+8 and up to six at 4+4, so the bank
collisions of the first pass do not show on the stream. It also waits for the block's flag and
gain (section Power detector and requantizer). The beats leave through a two-entry skid buffer,
which the emitter fills from registered state alone, so the port's ready, which arrives late
through the requantizer, moves only the buffer's read side and two valid bits. The cells of a
block return to the ring once its last beat is in that buffer.

X-engine backpressure stops the sequencer, fills the ring, raises BUSY and so stops new rounds.
The staging then fills and the ingress drops on overflow, while VN1 keeps working.

Power detector and requantizer
------------------------------

RFI flagging and requantization add two units to the egress path of every tile. euf_rfi sits
beside the ejector. It squares and sums every payload flit that the ejector writes, keeps the
power of every block of the rounds in the round table, holds the channel table, and decides the
flag and gain of each released block. euf_requant sits between the sequencer and the egress
port and turns 8+8 beats into 4+4 beats with the block's gain.

Power tree
~~~~~~~~~~

The ejector offers each payload flit on its taps (``pd_valid``, ``pd_data``, the VC, the
round's format and a bit for flit 0 of the cell) in the cycle of its bank write. Only flits of a
live cell of a round with detect set are offered. The tree has three stages:

#. Each of the 32 bytes is squared (at 4+4 the two nibbles of a byte are squared and added), the
   squares are added in pairs, and the 16 pair sums are registered.
#. Each half of the pair sums goes through a balanced tree of eight, and the two half sums are
   registered.
#. Both halves are added into the cell sum of the flit's VC. The sum restarts with flit 0 of a
   cell and after the cell's judgement, so a cell without flits on the taps adds zero.

The stages are cut for the 425 MHz clock, so that each holds a square and one add, three levels
of 16 to 19-bit adders, or one three-input add. One cell sum per VN0 VC is enough because the
ejector assembles one cell per VC.

Judgement of a cell
~~~~~~~~~~~~~~~~~~~

Design review row R-1 requires that a cell's fill bit, its mask bit and its LATE_CELL judgement
take effect in the cycle in which its sum is added, so that completion, mask and power always
cover the same cells. The ejector therefore carries every tail through a pipeline of
``EUF_PD_DEPTH`` (3) stages after its write stage, with the cell's ring position, round-table
entry, block and live bit, and judges the cell at its end. That is the cycle in which the cell
sum first holds the tail flit. In that one cycle:

* a kept cell sets its fill bit, and the gather of the head block's fill bits sees it at once;
* the ejector raises CELL_RECV for a kept cell and LATE_CELL for any other;
* the kept cell's sum leaves for the accumulators with its entry and block (``pd_done``,
  ``pd_keep``).

The accumulator write lands one cycle later, because the sum is registered with its entry first to
keep the entry decode off the late tap inputs. A release reads its accumulator in the cycle after
the release (section Decision), by which time that write has landed, so the first release that can
include the cell has both its mask bit and its power. Before the judgement a release of the cell's
block kills the cell wherever it is (in assembly, at the write stage or in any stage of the tail
pipeline), and in the judgement cycle itself the release clears ``pd_keep``. A killed cell is
neither filled nor added and counts LATE_CELL. Counting from the tail at the local output
(``obs_tail``) in cycle T:

======  ==============================================  ======================================
Cycle   Ejector                                         Power detector
======  ==============================================  ======================================
T       tail flit arrives
T + 1   write stage, bank write, tail pipeline entry    squares and pair sums
T + 2   tail pipeline stage 1                           pair sums registered, half trees
T + 3   tail pipeline stage 2                           half sums registered, cell sum add
T + 4   judgement: fill bit, event, ``pd_done``         cell sum holds the tail, sum and entry
                                                        registered
T + 5   earliest release that includes the cell         accumulator write
T + 6                                                   accumulator read of a release in T + 5
======  ==============================================  ======================================

The tail pipeline runs with detect set or clear, so a block that its last cell completes is
released at the earliest 5 cycles after that cell's tail in every mode.

Block accumulators
~~~~~~~~~~~~~~~~~~

There is one accumulator per round-table entry and block, 16 x 32 / P of them (32 at 4x4 and
128 at 2x2), each 26 bits wide, since 16 full-scale sources at 8+8 reach 2^25. They are flops
with an enable each, not a RAM. An allocation clears every block of its entry and an addition
writes one block, and both can fall in one cycle on different entries (design review row R-5).
They never meet on one entry. A release kills every cell of its block that is not yet judged,
so the last addition to an entry lands no later than the release of its last block, and the
ejector allocates the entry again only after that release.

The addition is registered with its entry in one-hot form, and every accumulator has its own
adder, so each enable is one register bit. The cell sum is registered in one copy per round
index, loaded only for an addition to that index, and each copy feeds only the 32 / P adders of
its own index, which keeps the fan-out of the sum low. The upper 13 bits of each sum are formed
for both carries of the lower 13. The clear is registered as well and acts in the cycle after
the allocation, to keep the ejector's room check off the 26-bit enables. In that cycle an
addition to the entry writes its sum alone, so every sum is the one that an immediate clear
gives.

Channel table
~~~~~~~~~~~~~

The table is a one-port RAM behind ``euf_ram_sp``, 16,384 / P entries of 32 bits (1,024 at 4x4
and 4,096 at 2x2). A block of channel c uses entry c shifted right by log2(P) - 1, which is the
same at E = P and E = P/2 (design review row R-2). One written bit per entry is kept in flops and
cleared by reset, and an entry whose bit is clear reads as the default 0x00001000, for software
and for a release alike. The table therefore needs no initialisation walk, and it
answers correctly from the first cycle after any reset (design review row R-3).

A release owns the RAM port in its own cycle. A tile-target request waits in a one-entry register
and takes the first cycle without a release. RFI_INDEX accesses do not use the RAM and never
wait. The response is valid two cycles after the request is served, one cycle for the RAM and
one for the response register, and the target holds its VN1 request buffer until then. An
RFI_ENTRY access advances the index register, which wraps at the table size, and an RFI_INDEX
write loads it. The request wakes the detector's clock in its own cycle, so a tile that is not
an egress answers as well.

Decision
~~~~~~~~

The decision of a block takes ``EUF_DEC_DELAY`` (2) cycles from its release in cycle R.

======  ===========================================================================
Cycle   Work
======  ===========================================================================
R       table read of the block's entry, and registers take the block's accumulator
        in one-hot form, the table index and the popcount n of the mask
R + 1   accumulator and written bit read, entry or default, thr x n, compare with
        the power, force
R + 2   flag and gain registered and sent to the sequencer, DETECTED or FORCED pulse
======  ===========================================================================

The accumulator is read in R + 1 and not in R, so the read has no adder in front of it. In
R + 1 every addition of a cell judged up to R - 1 has landed, and a cell of the block judged in
R is not kept (section Judgement of a cell), so the read gives exactly the power of the cells in
the block's mask. A clear from an allocation in R - 1 has acted by then, and one from an
allocation in R acts after the read. The select compares the whole block index, so a release
of a block at or past 32 / P, which the ejector never makes, selects no accumulator and reads a
power of zero. The written bit is also read in R + 1, from the registered table index. It
cannot change in R, because the release holds the table port in that cycle.

Pw >= thr x n x 64 holds exactly when the power divided by 64 and rounded down reaches thr x n, so
the comparison drops the six low bits of the power. The power less thr x n is summed in carry-save
form, one negated row of thr << k for every bit k of n, and only its sign is propagated, so no
multiplier and comparator stand in series. The written bit gates the result of the comparison, not
the threshold, so that it stays off the carry-save rows. The sequencer's block queue holds a decided
bit, the flag and the gain per block. Decisions arrive in release order, so each fills the oldest
queued block without one. A decision is in the queue from cycle R + 3, and the block's first flit
reaches the sequencer's FIFO in R + 3 at the earliest, so the decision never holds a header back.

Requantizer
~~~~~~~~~~~

The sequencer sends a requantized block as one whole flit per data beat (all 8 antennas of one
time sample of one source), 4S data beats in all, with the block's gain and a zero bit on each
data beat. The header carries the flag, the rq bit and fmt 1. rq is kept only for a block of an
8+8 round. The requantizer has two stages for every beat.

==================  ============================================================================
Stage               Work
==================  ============================================================================
multiply            32 products of a signed 8-bit component and the unsigned 16-bit gain, 24
                    bits each, with the rounding bias (2^11 for a positive component, 2^11 - 1
                    for a negative one) as a ninth row of a carry-save tree. The 12 fraction
                    bits of the sum and carry vectors are added here, and their integer bits
                    and the fraction carry are registered only on rq beats. Any other beat is
                    registered unchanged beside them. A zero gain gives a zero product, which
                    either bias rounds to zero, so the bias needs no test of the gain.
round and clamp     add the integer bits and the fraction carry, which gives the biased product
                    shifted right by 12 arithmetically, clamp to -7 to +7, pack component k
                    into nibble k, and count the clipped components. The packed beat, the
                    passed beat or zero for a zeroed beat loads the output register, which
                    drives the port.
==================  ============================================================================

Packing component k into nibble k puts antenna a and polarization q of an 8+8 flit at byte
2a + q, real part in the low nibble, which is the 4+4 beat layout. A non-rq beat takes the same
two stages, so the latency from release to egress does not depend on rq. Each stage moves when
the next one is empty or moving, so the stages pass one beat per cycle while the X-engine is
ready. The clip count of a beat goes to SATURATED in the cycle in which the beat enters the
output register, zeroed or not.

An rq block reads one flit for every beat, twice the rate of 8+8. It starts with one flit in
hand like an 8+8 block, which keeps its release-to-header latency at 6 cycles, and an ejector
write that meets one of its reads in a bank can then leave one idle cycle in its stream.

Special cases
~~~~~~~~~~~~~

* A round with detect clear puts no flit on the taps. Its cells are judged and filled as usual
  and add zero, and its blocks are still decided, so force flags them and rq takes their gain.
* The format is taken per VC, so cells of rounds of either format can alternate on the taps.
* A block with no source present has n = 0 and is never detected.
* A table write meets a release of its entry only at the RAM port. The release reads the old
  value in its own cycle, the write goes in the next cycle without a release, and every later
  release reads the new value. The ordering rule of the interface specification
  (section Table access) follows from this with the tile-window latency on either side.
* Reset clears the written bits, the index, the accumulators, the cell sums, the valid bits of the
  tree and the requantizer, and the decision registers. The RAM keeps its contents, which the
  cleared written bits hide.

Clock gating and isolation
~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units have gated clocks of their own and isolated datapaths (section Power). The detector's
clock follows the ejector's taps and releases as well as the egress membership, because an
ejector that drains after a commit still fills and releases blocks. A table request wakes it in
its own cycle, so the table answers at a tile that is not an egress. With detect and rq clear at
an egress tile both units are clocked, and the isolation keeps the tree and the multipliers
still.

Configuration, commit and halt
------------------------------

The control block holds the global shadow (CTRL, START_TS, DRAIN, LTO) and sends it as one
configuration word on a registered broadcast bus, with one more register at each tile. Each
injector holds its own shadow schedule. euf_mode keeps the pending and active configurations,
and each round carries the configuration it started under.

A commit takes two windows. A CMD write raises the commit request, which tile 0 loads as COMMIT
only while its commit state is idle. In the commit window all tiles copy the shadow into pending,
and all injectors copy their shadow tables. In the next window a tile sets NACK in these cases.

* Its shadow schedule is not a permutation of 0 to 15.
* The format, source count or channel count changes, and its port's last stream position (its
  last header taken or resynchronising, kept while the port is down) or its high water is at
  or past START_TS.
* The fabric is idle (run clear or halted), and its port has a stream (a header taken since it
  last went down) whose position is more than one frame past START_TS.

The stream position moves back when a stream restarts behind it, while a forward load of less
than 4,096 timestamps leaves the groups from before the restart in the staging. The ingress
therefore also keeps a high water per port, the latest header accepted since the staging last
reported a flush. At the flush it takes the header accepted in that cycle, or else the stream
position of a port that has a stream, since later groups of that frame are still kept, and it
is cleared otherwise. Both timestamps are compared with the shadow START_TS over two stages of
16-bit parts, and ing_start_passed is set when either is at or past it. The stream position's
compare takes the header in hand when the position moves, so the bit is right from the cycle
after the header. The high water's compare has no such bypass and lags by a cycle. This never
shows in a nack window. The high water rises only at an accepted header, which moves the stream
position to the same timestamp in the same cycle, and it falls only at a flush, which comes
with an activation at least a window before the next nack window.

On NACK all tiles discard pending and the control block reports the refusal. Otherwise pending
is armed at the end of the nack window, after that window's round decision. While it is armed,
ports it adds count as sources for frames at or past START_TS, so their ingress takes those
frames and their staging is clocked.

Armed pending becomes active only between rounds, in an eligible window with all done bits set
and the pointer at or past START_TS. A round started in that window already runs under the new
configuration. On an idle or halted fabric the activation comes at the first such window, the
pointer is loaded with (START_TS, 0), and run set clears the halt. Activation also copies the
pending schedule into the active table and restarts the sequence check at each port, so the
first header after it starts a new stream.

A CMD halt is held for one slot, so one window sees HALT. From then on no round starts and the
pointer stays, while a running round finishes and closes normally. The halt holds until an
activation with run set.

Control path
------------

The APB4 slave runs on the core clock and serves the central registers with no wait state. A
tile window access becomes a VN1 request that enters the mesh through the tile 0 injector on
VC0. The tile target answers on VC1 through its own injector, and the response reaches the
control block at the local output of tile 0. PREADY stays low until then, so one tile access is
outstanding at a time. The request buffer of the target has two entries to match the two VN1
credits, so it always sinks.

Each target keeps the 32-bit wrapping counters of its tile, fed by event pulses from the units
and by the hop count of the router. A schedule write holds the next request for one cycle, so a
read that follows sees the new entry. Tiles send their interrupt events to the control block,
which sets IRQ_STATUS.

Power
-----

euf_pwr gates the clocks of the ingress, the staging, the injector, the ejector, the sequencer,
the power detector and the requantizer through the clock gate wrapper, which test_en forces
open. The router, the notification node, the mode unit and the target run on the free clock. An
enable is high while the tile is a member of the active or armed pending configuration for that
unit, or while the unit has work. The ingress takes its membership straight from the
configuration, because its link timer starts in the first cycle in which the port is a source of
the armed pending configuration. The other units take it through a register.

==============  ===========  =============================================================
Unit            Member as    Also clocked while
==============  ===========  =============================================================
ingress         source       a beat is in the input register, a beat, word or group
                             announcement is in its pipeline, an event pulse or the link
                             timer is running, the start bits have not settled, or an
                             activation is signalled
staging         source       a slot is held, the write buffer or a read is busy, the
                             ingress offers a word, an announcement, an abort or a late
                             group, the view waits for its first cell (until the cell, an
                             abort or a flush), the injector requests a read, an event
                             pulse is high, or a commit window opens
injector        source       a read, a cell or a flit is in progress, a local credit is
                             out, a VN1 request or response is offered, a schedule entry
                             is written, or a commit window or an activation is signalled
ejector         egress       a ring cell is used, a VC is open, a round is queued, a tail
                             is on its way to its judgement, a bank write is held, a
                             credit or event pulse is high, or a VN0 flit arrives at the
                             local output
sequencer       egress       a block is queued or offered, a decision arrives, the flit
                             FIFO holds data, or a beat or a cell free is pending
power detector  egress       a flit is on the taps or in the tree, a cell sum is open, a
                             cell is judged, an entry is allocated, a block is offered or
                             being decided, a DETECTED or FORCED pulse is high, or a table
                             request arrives, waits or is answered
requantizer     egress       a beat is offered or in its stages, or a clip count is
                             pending
==============  ===========  =============================================================

These wake-ups reach the gate without a register, so a unit is clocked in the same cycle as
its work arrives, and no flit, request, credit or beat can reach a stopped unit. The ingress
input register (s_axis_tvalid, s_axis_tlast and s_axis_tdata) runs on the free clock, so every
input port ends at a flop, and the ingress enable is raised by that register's valid bit. The
beat then reaches the first gated stage one cycle later, as it did before, so the ingress adds
no latency to data. The link timer counts from that register, which puts LINK_DOWN at link
timeout + 2 cycles after the last beat. The target is
never gated, so a VN1 counter read of a gated tile is answered, and its response wakes the
injector of that tile. A commit that adds sources or egress ports raises the membership
enables once pending is armed, or on an idle fabric once it is active, and in both cases at
least one window before the first round under the new configuration. The event pulses of a
unit keep its clock for one more edge, so that a pulse is seen once.

Two pieces of state follow free-running inputs and would go stale behind a gate. The ingress
start bits follow the shadow START_TS, so the ingress keeps its clock while their next value
differs from the registered one. The staging's pointer-jump judgement (the move from the
pointer to the pending START_TS, and the idle condition) is handled the same way: the staging
raises busy while either register differs from its next value, so both hold the value of the
cycle before whenever a load uses them, however long the clock was off. An idle staging is
clocked for one edge each time the judgement changes, which happens at a commit, a halt and
the first frame move after an activation. The commit window still clocks the staging once
(euf_tile), which this judgement no longer needs.

Operand isolation keeps an idle datapath still. A data register loads only with valid data,
and a RAM is enabled only for a real access, with its other inputs held at zero.

=================  ============================================================================
Datapath           Isolation
=================  ============================================================================
staging SRAM       Enabled only for a read or a buffered write, with address and write data at
                   zero otherwise. The write data is the buffer head whenever a write is
                   buffered, also in a read cycle that holds the write back, so it is gated by
                   the buffer's valid flop and not by the read decision. The write buffer loads
                   only with an ingress word.
ejector banks      Each bank is enabled only for its own write or read, with address and write
                   data at zero otherwise. The payload stage and the held write load only
                   with a flit.
sequencer          The flit FIFO input is zero unless a flit is pushed. Descriptors, hold
                   registers and the output register load only with a block, an even time
                   sample and a beat.
power detector     The tree input is the flit ANDed with its valid bit, which is low outside
                   rounds with detect set, and the tree registers load only with a valid
                   flit. Each accumulator is enabled only for its own clear or addition. The
                   table RAM is enabled only for a release or an RFI_ENTRY access.
requantizer        The gain operand of the multipliers is zero outside rq beats, which holds
                   every partial product at zero. The product registers load only on rq
                   beats and the pass register only on other beats.
ingress            Input and precheck registers load only with a beat, and the packing
                   registers only with a kept beat of an accepted frame, so dropped frames and
                   ports that are not sources leave them still.
injector           Cell payload loads only with a staging response, the staging request with
                   a read, the VN1 flit with a grant and the output flit with a flit.
=================  ============================================================================

In 8-source, 8-egress mode tiles 8 to 15 carry only transit traffic. Their staging, ejector,
sequencer, power detector and requantizer get no work, so their enables stay low and their RAM
inputs and wide registers hold still. Their ingress is clocked only while its F-engine sends.
euf_pwr does not gate the router.

Each router input gates the clock of its four VC buffers through its own clock gate wrapper,
with test_en. The enable is high while any of the four VCs holds a flit, while a flit arrives
and while a lookahead arrives, and in reset. The lookahead opens the gate one cycle before its
flit. A flit that bypasses still finds the gate open, since its lookahead and the flit itself
hold it. The per-VC packet state, the read register and the arbiters stay on the free clock.
The flit buses into the crossbar are the link registers and the read registers, which load only
with a valid flit, so the crossbar inputs hold still while idle.

Reset
-----

There is one clock and one synchronous active-low reset. The input is registered through a
two-stage pipeline, in a separate copy of equal depth for each tile and for the control block,
so all leave reset in the same cycle. At the top, two registers hold s_axis_tready and PREADY
low from the cycle after the first edge that samples the reset, one edge before the reset
leaves the pipelines, until the units run again. The ready outputs take no path from rst_n, so
every output of the block comes from registers, and the interface specification (section
Reset) gives the cycle in which each port closes and opens. Every enable of euf_pwr is forced
on in reset, so the gated units see their reset. All control state is reset, and the RAM contents are not.

Budgets
-------

The figures below are derived by arithmetic. Measured values and their shortfalls are in the
Verification document, section Known issues.

==================  ======================  ===============================================
Item                Figure                  Arithmetic
==================  ======================  ===============================================
clock               425 MHz                 one domain, 128 bits x 425 MHz = 54.4 Gb/s
group arrival       1 per 136 cycles        51.2 / 54.4 = 16 beats in 17 cycles, 128 beats
                                            per group
round               128 cycles              16 slots x 8 cycles, 8 cycles of margin per
                                            group
bisection link      62.5%                   64 cells cross each way per round on 4 links,
                                            one 5-flit cell per 8-cycle slot each
egress at S = 16    129 beats per 136       1 header + 8 x 16 data beats, 95% of the port
                    cycles
staging port        about 50%               2 writes per 8.5 cycles and 2 reads per 8
                                            cycles per cell
notification        8 cycles                load in phase 0, 6 merges, sample in phase 7
skew absorbed       about 4,170 cycles      30 x 136 + 12 x 8.5 = 4,182 to FORCE, less
                                            pipeline and window alignment (4,096 required)
drain bound         96 to about 250 cycles  above the 64-cycle cell latency, and
                                            128 + D + 130 within 504 cycles
4+4 ejector reads   1 per 2 egress beats    each flit read once, second time sample held
egress with rq      65 beats per 136        1 header + 4 x 16 data beats at S = 16, 48% of
                    cycles                  the port
rq ejector reads    1 per egress beat       64 reads and 64 cell-flit writes per 136
                                            cycles in 4 one-port banks, 24% of their cycles
block power         26 bits                 16 sources x 4 x 16 x 2 x 128^2 = 2^25 at 8+8
channel table       1,024 x 32 bits at 4x4  channel 8,191 shifted right by 3 is entry 1,023,
                                            and 4,096 entries at 2x2
cell latency        64 cycles at full load  head injection to tail ejection, 3(h + 1) + 4
                                            buffered without contention, 25 at h = 6;
                                            (h + 1) + 4 with every hop bypassed, 11
                                            at h = 6
reference schedule  no link carries two     a Latin square (rows and slots are
                    cells of one slot       permutations of 0 to 15) checked under XY
                                            routing, made by sw/gen_ref_sched.py
==================  ======================  ===============================================

Beamformer port (release 1.2)
-----------------------------

This section describes release 1.2 (ID 0x45554612). The interface specification gives what the port, the registers and the counters
show (section Beamformer port).

The routers make the copies. A cell of the selected channel is injected once, as before, and the
router where its path to the X-engine and its path to BF_TILE part sends it on both. A second
ejector and a second sequencer at BF_TILE collect the copies into blocks and drive the port. Both
run in a beamformer mode that reports nothing to the barrier, so nothing on the correlator path
waits for the beamformer.

Selected channel of a round
~~~~~~~~~~~~~~~~~~~~~~~~~~~

euf_mode forms the selection of the next round during the slot, from the pointer's group, once
for the active and once for the armed pending configuration. The decision picks the one that the
round starts under, since a round started in the activation window runs under the new
configuration, and registers it with ``rnd_cfg``. L is a power of two and at least 32, so no
divide is needed.

* The round has a selected channel when the low 1 + BF_STRIDE bits of g equal BF_OFFSET div 16
  (which is below L / 16), and 16g + j lies from BF_LO to BF_HI.
* Its offset in the group is j = BF_OFFSET mod 16.

The range test takes two 13-bit comparators. All tiles form the same two outputs
(``rnd_bf_valid``, ``rnd_bf_j``) in the same cycle, so the injectors and the beamformer ejector
agree on each round's selection without a message.

Kinds and lookaheads
~~~~~~~~~~~~~~~~~~~~

The injector writes kind 1 into the head of a cell whose channel offset equals ``rnd_bf_j`` in a
round with ``rnd_bf_valid``, and kind 0 into the others. A beamformer-only cell (kind 2) is
never injected. It comes into being at a fork.

Routes are computed one hop ahead, so a bypassing head must tell the next router whether it forks
there. The lookahead therefore carries the kind, the injector's lookahead included (Design review,
row B-2). The output toward BF_TILE is a constant of each router, since BF_TILE and the router's
position are fixed in the build, so the second route of a kind 1 packet costs one
three-bit compare with the first. When both are the same output the cell goes on as one, kind
unchanged. When they differ the router forks. A cell whose destination is BF_TILE forks at
that router between the local output and the beamformer output.

A lookahead of kind 1 whose two outputs differ does not bid for the bypass. Its head is written
into the input VC, and the rule that the rest of a buffered cell follows through the buffer keeps
the later flits there too. A branch leaves from the buffer with a lookahead of its own, built at
its grant like that of any buffered flit, so it can bypass at the next router.

Fork in the input VC
~~~~~~~~~~~~~~~~~~~~

VN0 is virtual cut-through and a 6-flit VC holds a whole cell, so a forked cell sits in one input
VC and both outputs read it from there. Each VN0 VC has two branch states, each with its own read
position, output, downstream VC and credits. A cell that does not fork uses the first branch only
and marks the second done.

* Each branch bids in SA-I and SA-O separately, and a branch head gets its downstream VC by the
  rule of buffered heads.
* The input keeps one read register, so it reads one branch's flit per cycle. A forked cell
  therefore takes ten reads. On a tie between the two branches of one VC the branch toward the
  cell's destination goes first, to keep the correlator's latency.
* An entry is freed, and its credit sent upstream, when both branches have read it. The credit
  rule of one pulse per freed entry holds.
* The output register takes the head of the beamformer branch with kind 2 and the coordinates of
  BF_TILE, and the head of the other branch with kind 0. A registered branch bit drives these few
  bits, so the 256-bit path keeps one multiplexer.
* FORKS counts the cell when its head is written with two differing outputs.

A branch that waits for its output holds the VC until it has read the whole cell, while the other
branch can leave. The upstream router sees a VC that frees later than usual and uses the other
VC in the meantime.

Sixth output
~~~~~~~~~~~~

The router of BF_TILE has a sixth output, port code 5, to the beamformer ejector. Copies cannot
share the local output, which already carries 62.5% for the X-engine port. The sixth output takes
VN0 flits only, has two VN0 VCs downstream with the credits of an ejector, an SA-O and a
lookahead arbiter, and a bypass like the other outputs. Its output register loads only with a
valid flit. The other tiles keep five outputs. The crossbar of BF_TILE grows by one 256-bit
output multiplexer, and each input of that router can request six outputs.

Deadlock freedom
~~~~~~~~~~~~~~~~

Both branches of a cell follow the XY path from the cell's source to the branch's destination,
since the two paths share all hops up to the fork. A branch toward BF_TILE that leaves a cell
moving in Y continues in Y, because the paths could not have shared a Y hop otherwise. The channel
dependencies are therefore a subset of those of XY routing, which are acyclic. A forked cell holds
its input VC until both downstream VCs have taken it, and those drain because both sinks always
take their flits. The X-engine ejector has its cells reserved by the barrier, and the beamformer
ejector has either a slot taken at round start or discards the copy.

Beamformer ejector and sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

BF_TILE holds a second instance of euf_ejc and of euf_seq with a beamformer parameter set. The
ejector keeps its ring of 64 cells in four one-port banks, its bank rule and its tail pipeline
of section Power detector and requantizer. The beamformer mode changes these points (Design
review, rows B-1 and B-3).

=============================  ===============================================================
Point                          Beamformer mode
=============================  ===============================================================
allocation at round start      only for a round with ``rnd_bf_valid``, S cells as block 0 with
                               ``rnd_bf_j`` recorded, when S cells are free and entry
                               r mod 16 holds no unreleased block, or else a drop event
round table entry              base, layout, timestamp, group, offset, drain timer, the round
                               number as its tag and an accept bit
copy accepted                  its round equals the entry's tag, the entry accepts copies, the
                               block is unreleased and its source is below S. Any channel
                               offset is taken, since there is no egress filter
BUSY and done                  never set
counters                       BF_MASKED at release and BF_DROPPED at a drop, nothing into
                               CELLS_RECV, LATE_CELL or MASKED
power taps                     tied off, since no power detector sits beside it
sequencer decision             fixed (decided, no flag, unity gain), with rq held clear and the
                               header bf bit set
sequencer output               two plain register stages in place of the requantizer, so the
                               beat timing equals that of an X-engine port without rq
=============================  ===============================================================

The tag has to act as the full round number, because a stalled beamformer can hold a block in its
entry for any number of rounds. A head carries only the low 8 bits of its round, so the entry
keeps those 8 bits and an accept bit instead of a wide number. The accept bit is set at the
allocation. A round start whose number has the same low 8 bits as the tag of its still held entry
(the round 256, 512 or more rounds later) clears it, and only that one entry needs the 8-bit
compare. An entry that accepts copies therefore belongs to the newest round with its 8-bit number,
and the copies of any later round with that number are discarded. This holds while each copy
arrives within 256 rounds of its round's start, which the bounded latency of the network gives by
a wide margin, and the ejector checker will assert it. Unlike a 32-bit tag it has no wrap. A round
close is taken by an entry only when its tag is the closing round and the entry is still open.

Each round records its layout in its entry, as the X-engine ejector does, so a commit that
changes the format, the source count or the egress count needs no empty ring and drops nothing
(Design review, row B-4). A commit that changes the selection acts through ``rnd_bf_valid`` and
``rnd_bf_j`` from the first round under it, while cells in flight keep the kind they were
injected with.

Units
~~~~~

===================  ===========================================================================
Unit                 Change
===================  ===========================================================================
euf_inj              kind in the head and the lookahead, from the round's selected offset
euf_rtr              kind in the lookahead, the constant route toward BF_TILE, the fork with two
                     branch states per VN0 VC, the sixth output at BF_TILE, FORKS, hop and
                     bypass counts over six outputs
euf_ejc, euf_seq     a beamformer mode, instanced once more at BF_TILE
euf_mode             the selection in the shadow, pending and active configuration (37 more
                     bits in the configuration word), ``rnd_bf_valid`` and ``rnd_bf_j``
euf_csr              BF_SEL, BF_RANGE and their active copies, their checks, the BF_DROP cause,
                     the central space up to 0x04C
euf_tgt              FORKS at every tile, adding the fork bits of the router's inputs of each
                     cycle, BF_BLOCKS, BF_DROPPED and BF_MASKED at BF_TILE
euf_pwr              enables of the beamformer ejector and sequencer
euf_tile, euf_top    the port, the BF_TILE parameter and the second instances, which sit in the
                     tile's generate block ``gen_bf`` at BF_TILE alone
===================  ===========================================================================

Power
~~~~~

The beamformer ejector and sequencer are clock gated like the X-engine units. Their membership is
BF_EN of the active or the armed pending configuration at BF_TILE, so a commit that sets BF_EN
finds them running before its first round (Design review, row B-5). Beyond membership they are
clocked on the work terms of the X-engine ejector and sequencer (section Power), with a flit at
the sixth output in place of one at the local output, so a ring that drains after BF_EN is cleared
keeps its clock until it is empty. At the other tiles the units do not exist.

In 8-source, 8-egress mode BF_TILE is in use, and no XY path between tiles 0 to 7 passes tiles 8
to 15, so the idle tiles carry no copies and keep their enables low. The router of BF_TILE is on
the free clock like the other routers, and its per-input buffer gates see the copies like any flit.

Budgets
~~~~~~~

The figures are for BF_TILE = 5 at 4x4, derived by arithmetic. Nothing here was measured.

=======================  =======================  =========================================
Item                     Figure                   Arithmetic
=======================  =======================  =========================================
beamformer port          47% at S = 16            1 + 8S = 129 beats per two rounds of
                                                  136 cycles
copies                   S per selected round     one per source, and one per slot into
                                                  BF_TILE, since each slot sends each
                                                  egress one cell
worst link               94% in a selected        the link from tile 9 into BF_TILE, 16
                         round, 62.5% in the      cells and the copies of the 8 sources in
                         next                     rows 2 and 3, 120 flits in 128 cycles
worst link over two      74%                      200 flits in 272 cycles at the data's
rounds                                            pace
local output of BF_TILE  62.5%                    unchanged
sixth output             62.5% in a selected      16 copies of 5 flits in 128 cycles, 80
                         round, 29% over two      flits in 272 cycles over two rounds
                         rounds
beamformer ring          8 KB                     64 cells, 4 blocks at S = 16
forks                    at most one per cell     one fork splits the two paths for good
fork input reads         10 per forked cell       one read register, both branches read
                                                  each flit
copy latency             12 + h cycles with       (h + 1) + 4 bypassed, 2 more for the
                         every hop after the      buffered fork router and 5 for a branch
                         fork bypassed            read second, 16 at h = 4
forked cell latency      7 + h cycles with        (h + 1) + 4 bypassed and 2 more for the
                         every other hop          buffered fork router, since its branch
                         bypassed                 goes first, 13 at h = 6
=======================  =======================  =========================================

The worst link is close to full in a selected round, and cells behind the copies wait longer
there. The round after it carries no copies while the pointer steps group by group, and rounds
are paced at 136 cycles by the data, so the link has room over the two rounds. The farthest
source lies 4 hops from BF_TILE, so the bound on copy latency leaves most of the 64 cycles of
target 2 for contention. The targets of the feature are stated in the interface specification
(section Beamformer port, Targets).
