Eufaula-CT interface specification
==================================

Eufaula-CT is a corner turn for an FX correlator. Sixteen F-engine links deliver channelized
samples in time order, and the fabric hands sixteen X-engine links the same samples in channel
order. A 4x4 mesh of tiles moves the data in cells under a time-division schedule, and a one-bit
notification mesh gives every tile the same view of progress, so that every tile takes the same
decisions in the same cycle. This document states what is seen at the ports and registers. It is
the reference for the testbench and the reference model.

We use these symbols throughout.

========  ===================================================================
Symbol    Meaning
========  ===================================================================
P         number of tiles and of ingress and egress ports (16, or 4 at 2x2)
S         active sources, ports 0 to S-1 (P, P/2 or P/4)
E         active egress ports, ports 0 to E-1 (P or P/2)
N         channels per spectrum, a multiple of 512 from 1,024 to 8,192
G         groups per frame, N/16
T         time samples per cell, 4 at 8+8 and 8 at 4+4
========  ===================================================================

Parameters
----------

==========  ========  ==============================================================
Parameter   Default   Meaning
==========  ========  ==============================================================
MESH_X      4         tiles per row (2 or 4)
MESH_Y      4         tiles per column (2 or 4)
STG_BYTES   65536     staging SRAM per port; 8192 for the layout build
FLIT_W      256       flit payload width; the formal build shrinks it (at least 64)
==========  ========  ==============================================================

Only FLIT_W = 256 carries whole cells. A narrower flit is for proofs of the control logic and
carries truncated payload.

Ports
-----

Every port is synchronous to ``clk``. Per-port buses are flattened, port p at bits
``[p*W +: W]``.

=====================  =====  ==========  ====================================================
Port                   Dir    Width       Meaning
=====================  =====  ==========  ====================================================
clk                    in     1           core clock, 425 MHz
rst_n                  in     1           synchronous reset, active low
test_en                in     1           forces every clock gate open (scan and test)
s_axis_tdata           in     P x 128     ingress data, one F-engine per port
s_axis_tvalid          in     P           ingress valid
s_axis_tready          out    P           ingress ready, high whenever the block is out of reset
s_axis_tlast           in     P           last beat of a frame
m_axis_tdata           out    P x 128     egress data, one X-engine per port
m_axis_tvalid          out    P           egress valid
m_axis_tready          in     P           egress ready (X-engine backpressure)
m_axis_tlast           out    P           last beat of a block
s_apb_psel             in     1           APB4 select
s_apb_penable          in     1           APB4 enable
s_apb_pwrite           in     1           APB4 write
s_apb_paddr            in     16          byte address
s_apb_pwdata           in     32          write data
s_apb_pstrb            in     4           write strobes
s_apb_pprot            in     3           ignored
s_apb_prdata           out    32          read data
s_apb_pready           out    1           transfer done
s_apb_pslverr          out    1           transfer refused
irq                    out    1           interrupt, active high, level
=====================  =====  ==========  ====================================================

AXI4-Stream rules hold on both sides. The fabric never lowers ``s_axis_tready`` while it is out
of reset, so data it cannot keep is dropped and counted, never back-pressured. The egress holds
``m_axis_tdata`` and ``m_axis_tlast`` stable while ``m_axis_tvalid`` is high and
``m_axis_tready`` is low.

Reset
-----

There is one clock and one reset. The reset input is registered through a two-stage pipeline of
equal depth to every tile and to the control block, so every tile leaves reset in the same cycle.
Every output of the block is driven by registers alone, with no input port in its logic, so no
path runs from an input port to an output port. The ready outputs close from a registered copy
of ``rst_n`` for that reason.

We count the cycles of a reset from two clock edges. Edge L is the first edge that samples
``rst_n`` low, and edge H the first edge after it that samples ``rst_n`` high. Cycle L is the
cycle that ends at edge L, cycle L+1 the one that follows it, and likewise from H. A handshake
seen in a cycle completes at the edge that ends it. A reset of one cycle has H = L+1, and the
same table holds for it.

=================  ====================  ==================================================
Port               Low in cycles         Afterwards
=================  ====================  ==================================================
``s_axis_tready``  L+1 to H+1            high from H+2 on every port
``s_apb_pready``   L+1 to H+2            from H+3 as section Registers gives, so high
                                         unless a tile-window access waits for its response
``m_axis_tvalid``  L+3 to H+2            low until the first block released after reset
=================  ====================  ==================================================

The tiles and the control block are in reset at edges L+2 to H+1, the edges at which their
pipelined reset is low. Both ready outputs are low in every cycle that ends at one of these
edges, and in cycle L+1 as well, so no port accepts a transfer while the logic behind it is in
reset. The last beat or access before a reset completes at edge L, two edges before the units
are in reset, and is taken normally before the reset discards it with everything else in
flight. After the reset the first beat completes at edge H+2 and the first access at edge H+3 or
later, and the units run again from edge H+2. The egress runs as usual through cycle L+2, so a
beat offered until then can still be taken, and the block it belongs to ends without
``m_axis_tlast``.

A beat or an APB access can be offered in cycle H, the first cycle after the reset ends. The
beat waits and is taken at edge H+2. A central register access set up in cycle H completes in
cycle H+3 after two wait states, a read with the reset value of the register and a write taken
normally. A tile-window access set up in cycle H starts at edge H+2 and completes within the
bound of section Registers.

Reset returns every unit to its idle state.

============  ============================================================================
Unit          State after reset
============  ============================================================================
ingress       no stream, port presumed up with its link timer restarted, counters zero
staging       every slot empty, every cell invalid
injector      shadow, pending and active schedule tables at the reset schedule
router        every buffer empty, every credit counter full, no grant or bypass pending
notification  node register zero
mode          phase 0, no round, pointer (0, 0), round and skip counts zero, not halted,
              active configuration equal to the register reset values with run clear
ejector       ring empty, round table empty
sequencer     idle, no beat offered
RFI           every channel table entry reads as the default, RFI_INDEX zero, no block power
              held, the requantizer's stages empty
control       registers at their reset values, no commit pending, interrupt status clear
============  ============================================================================

The first read after reset returns the reset value of the register. The first write after reset
is taken normally. A reset in mid-traffic discards every frame, cell and block in flight, and
the F-engines must start a new stream after it (the first header after reset is taken as the
start of the stream).

Ingress frame
-------------

An F-engine carries 8 antennas x 2 polarizations (16 inputs). It sends frames. A frame is one
header beat followed by N channels in ascending order. Each channel holds T consecutive time
samples of all 16 inputs, time-major, in 8 beats. One channel of one frame is therefore 1,024
bits, and it is exactly one cell of the fabric. ``s_axis_tlast`` is set on the last beat of the
frame.

We chose T spectra interleaved per channel behind one header because a cell needs T time samples
of one channel. A port that sent one spectrum per header would need T-1 whole spectra buffered
before its first cell is complete (96 KB to 768 KB), against the 64 KB staging.

Header beat:

=========  ======  ==================================================================
Bits       Field   Meaning
=========  ======  ==================================================================
63:0       ts      timestamp of the first time sample, counts spectra
67:64      port    ingress port number, must equal the port it arrives on
68         fmt     0 for 8+8, 1 for 4+4
73:69      cblk    N / 512 (2 to 16)
95:74      0       reserved, sent as zero and ignored
127:96     sync    0xE0FAC75A
=========  ======  ==================================================================

Consecutive frames of one stream advance ts by T. Channel c of the frame occupies beats
1 + 8c to 8 + 8c. Within the channel, beat b holds:

* 8+8: time t = b / 2 and antennas 4h to 4h+3 where h = b mod 2. Input i = (antenna mod 4) * 2
  + pol sits at bits ``[16i +: 16]``, real part in the low byte and imaginary part in the high
  byte, both two's complement.
* 4+4: time t = b and all 8 antennas. Input i = antenna * 2 + pol sits at bits ``[8i +: 8]``,
  real part in the low nibble and imaginary part in the high nibble.

A group is 16 consecutive channels of one frame (channels 16g to 16g + 15), so a frame holds
G = N / 16 groups. A group is named by (ts, g).

Ingress stream rules
--------------------

After reset and after the port went down, beats are discarded without an event until one carries
the sync word, and that beat is taken as the header.

The ingress checks every header in this order.

#. Sync word and port id. A mismatch is a header error.
#. The configuration for the frame's timestamp is the armed pending one when ts is at or past its
   START_TS, otherwise the active one. A port that is not a source under it drops the frame
   silently, without an event. Under a configuration with run clear no port is a source, so only
   step 1 counts a header error and every other frame is dropped silently.
#. Format and channel count must match that configuration. A mismatch is a header error.
#. Window. A header more than one frame ahead of the pointer's frame (ts - ptr_ts > T) is a
   header error. T here is that of the configuration for ptr_ts, taken by the rule of step 2, so
   the first frame after a change of format is one frame ahead, not two.

A header that passes is then checked against the stream. With d = ts minus the last accepted ts,
and T that of the last accepted frame:

* d = T: in sequence, accepted.
* d below T (including zero and backward): duplicate or out of sequence, the frame is dropped
  (DUP) and the expected timestamp is kept.
* d a larger whole number of frames: gap, accepted (GAP). The skipped groups are never held.
* anything else: header error.

Across a change of format a gap is therefore counted in frames of the old format. A gap that is
not a whole number of them is a header error, and the next frame resynchronises the port.

The first header after reset, after the port went down and after an activation is taken as the
start of the stream, with no sequence check and no event. A header that follows a header error
in sequence (its ts equals the erroneous ts + T) resynchronises the port. Inside the window that
frame is accepted without an event. Outside the window it is still dropped as a header error,
but the stream position follows it, so the port reports PAST and the pointer moves on. Because
the window is tied to the pointer, a real gap of more than one frame is usually seen as a header
error followed by a resynchronisation, which costs one more frame.

Frame length:

* tlast before the expected end (short frame): LEN_ERR. The group in progress is dropped, even
  when the tlast beat completes it, and the next beat is taken as a header.
* no tlast on the expected last beat (long frame): LEN_ERR. The N channels are kept, and the
  beats that follow are discarded up to the next beat that carries a valid sync word and the
  port's id, which is taken as a header.

A port without a stream (after reset or after it went down) is presumed up from reset release and
from every activation, and until it has accepted a header it waits for the group at the pointer.
Every other port keeps its stream position across an activation and a load, so the pointer can
move on to that position before the port's next header, and a stream that restarts behind it
loses the groups that the pointer has passed (LATE). An active source port goes down when no
beat arrives for the link timeout (LINK_DOWN, one event, exactly link timeout + 2 cycles after
the last beat, 0 disables the timer). The group in progress and the rest of the frame are
dropped, the frame's tlast counts no LEN_ERR, and the next header is found by its sync word as
after reset. A down port never reports WAIT or
PAST, and it still reports HAVE, NEAR and FORCE for the groups it holds, so they are sent. It is
up again when a header is accepted. Sources report nothing while run is clear.

A group is checked for lateness at its first beat, against the pointer in force in the cycle in
which the ingress checks that beat, also in the cycle right after a pointer load, step, round
start or frame jump (section Staging and lateness). A group older than that pointer is dropped
with one LATE. A group that becomes late after that check, while it is arriving, is written,
then freed and counted late.

Egress block
------------

Egress port e (e < E) receives the channels whose offset j = c mod 16 in the group satisfies
j mod E = e. At E = P = 16 that is one block per group (j = e). At E = 8 it is two blocks per
group, j = e and then j = e + 8. Blocks leave in ascending channel order within a frame and in
frame order. A block is one header beat and then 8S data beats, with ``m_axis_tlast`` on the last.

Header beat:

=========  ======  ==================================================================
Bits       Field   Meaning
=========  ======  ==================================================================
63:0       ts      timestamp of the frame
76:64      chan    channel index in the frame, 16g + j
79:77      0       zero
95:80      mask    source-valid mask, bit s set when source s contributed real data
96         fmt     0 for 8+8, 1 for 4+4 (1 for a requantized block)
98:97      scode   source count code (0: P, 1: P/2, 2: P/4)
99         ecode   egress count code (0: P, 1: P/2)
100        flag    the block is flagged for RFI (section RFI flagging and requantization)
101        rq      the block is requantized from 8+8 to 4+4 (T = 4, 4S data beats)
111:102    0       zero
127:112    sync    0xEB0C
=========  ======  ==================================================================

Data beats run time-major and then by source in ascending order:

* 8+8: for t in 0 to 3, for s in 0 to S-1, beats 2t and 2t + 1 of source s's channel.
* 4+4: for t in 0 to 7, for s in 0 to S-1, beat t of source s's channel.

A requantized block (rq set in its round's configuration) has 4S data beats instead:

* rq: for t in 0 to 3, for s in 0 to S-1, beat t * S + s holds time t of source s's channel, all
  8 antennas, in the 4+4 layout of the ingress frame.

Without rq every data beat is a beat of the ingress frame, unchanged, placed at data beat
``t * S * B + s * B + h`` where B = 2 at 8+8 (h = 0, 1) and B = 1 at 4+4 (h = 0). A source whose
cell did not arrive in time gives zero beats and a clear mask bit. Mask bits of sources at or
above S are zero. A group that the fabric skips produces no block at any egress port.

Sample mapping
--------------

For the reference model, the full mapping of one sample is:

* input: port p, antenna a (0 to 7), polarization q (0, 1), frame ts, channel c, time t (0 to T-1)
* egress port: (c mod 16) mod E
* block: the one with header (ts, c)
* beat: 1 + t * S * B + p * B + h, with h = (a div 4) at 8+8 and 0 at 4+4
* bit position: 16 * ((a mod 4) * 2 + q) at 8+8, 8 * (a * 2 + q) at 4+4
* with rq: beat 1 + t * S + p, bit position 8 * (a * 2 + q), and the sample's value is its
  requantized value (section RFI flagging and requantization), zero if the block is zeroed

The sample is present only if p < S in the configuration in force for the frame, the frame was
accepted, its group was delivered before the round that carries it, and the cell reached the
egress within the drain bound. Otherwise its beat is zero and bit p of the mask is clear, or the
whole block is missing when the group was skipped.

Configuration
-------------

Software writes a shadow configuration and commits it. A commit takes effect at one round
boundary that is the same at every tile. These fields are configurable at run time without a
reset.

==============  ==================================================================
Field           Values
==============  ==================================================================
run             0 stops the fabric, 1 runs it
format          8+8 or 4+4
sources S       P, P/2 or P/4 (codes 0, 1, 2)
egress E        P or P/2 (codes 0, 1)
channels N      512 x cblk, cblk from 2 to 16
START_TS        first timestamp to which the configuration applies, a timestamp
                that the streams' frames carry (a commit that loads the pointer
                with any other value makes every group of the streams late)
drain bound     cycles after a round closes before its blocks release incomplete (default 96)
link timeout    cycles without an ingress beat before a port is down (default 8192)
schedule        per tile, 16 entries, a permutation of 0 to 15
rq              requantize 8+8 blocks to 4+4 at the egress (8+8 only)
detect          flag blocks whose power reaches their channel's threshold
zero            send flagged blocks with every data beat zero
==============  ==================================================================

Every tile's shadow, pending and active schedule tables leave reset with the reset schedule, so
the fabric carries full load at S = E = 16 without programming:

* 4x4: the tile's row of the reference schedule, the constant table ``EUF_REF_SCHED`` in
  ``sw/euf_ref_sched.h``, made by ``sw/gen_ref_sched.py``. Every row and every slot is a
  permutation of 0 to 15, and under XY routing no link carries two cells of one slot.
* 2x2: the rotation sched_t[k] = (t + k) mod 16, which already puts at most one cell of a slot
  on each link of that array.

At 4x4 with S = 8 and E = 8 the reference schedule sends two cells to one egress tile in some
slots. That mode uses the variant ``EUF_REF_SCHED_S8E8`` of the same header, in which tiles 0 to 7
reach distinct egress tiles over distinct links in every slot. Software writes it into every
tile's shadow table and commits it with the mode. Every other mode uses the reset schedule.

At E = P/2 with all P sources an egress needs 2 x (1 + 8P) beats per group, which is more than
the port carries at the full ingress rate. That combination runs only with F-engines below full
rate, and otherwise the staging overflows and the ingress drops whole groups, counted. This
holds with rq as well: a requantized block is 1 + 4P beats, but the local output of the egress
tile's router must still deliver 2 x 5P flits per group, more than a group's 136 cycles allow.

The drain bound must exceed the worst cell latency (64 cycles at full load with the reset
schedules and the rotation). A schedule that puts several cells of one slot on a link or into one
ejector has a longer latency, and cells that miss the drain bound are masked and counted in
LATE_CELL. With a dead source
every block waits for the drain bound, and at S = 16 the four block slots of the ejector keep
full rate only while the bound stays under about 250 cycles. The range 96 to 250 is therefore
the one that keeps full rate with a dead source.

Time base
---------

Every tile runs the same counters from the same reset release.

* A slot is 8 cycles, phases 0 to 7.
* A round is 16 slots. In slot k of a round, tile t (t < S) sends the cell of channel offset
  j = sched_t[k] of the round's group to egress tile j mod E.
* A notification window is one slot.

Notification vector
-------------------

The vector has P + 9 bits. Each tile contributes its own bits, and the notification mesh ORs
them. Every tile sees the same vector in the same cycle.

=====================  ===============================  ====================================
Bit                    Set by                           Meaning, for the group q at the pointer
=====================  ===============================  ====================================
done[t] (bit t)        tile t                           every cell of the running round up to
                                                        the previous slot has started and a
                                                        local VC is free for the last one; with
                                                        no round, nothing is pending
HAVE (P + 0)           any active source                holds q, complete or closed with cells
                                                        missing
WAIT (P + 1)           any active source                expects q and does not hold it yet
                                                        (port up, stream not past q)
NEAR (P + 2)           any active source                holds or expects a group of q's frame at
                                                        or after q
PAST (P + 3)           any active source                port up and stream already past q
FORCE (P + 4)          any active source                staging within 4 cells of full and it
                                                        holds q itself
BUSY (P + 5)           any tile                         its ejector lacks room for the next
                                                        round's blocks
COMMIT (P + 6)         control, at tile 0               a commit was requested
NACK (P + 7)           any tile                         refuses the commit of the previous window
HALT (P + 8)           control, at tile 0               stop starting rounds
=====================  ===============================  ====================================

Each tile loads its own bits in phase 0 from its state after the previous decision. The node
ORs its four neighbours' registers into its own in each of phases 1 to 6, one hop per cycle,
which covers the mesh diameter of 6. The vector is taken at the end of phase 7 and the decision
is in force from phase 0 of the next slot. The notification latency is therefore 8 cycles.

An active source for group (ts, g) is a port below S of the configuration that governs ts: the
armed pending configuration when ts is at or past its START_TS, otherwise the active one.

Barrier rule
------------

At the end of every window every tile applies the same rule to the same vector.

#. If HALT is set, the fabric is halted and no round starts until a commit with run set.
#. A running round continues until its last slot. Windows before the last slot of a round
   decide nothing.
#. In the window of the last slot, or any later window, the first window with every done bit
   set closes the round. A round cannot start in a window that lacks a done bit.
#. A new round needs every done bit and BUSY clear. Then, in this order:

   * WAIT set and FORCE clear: the slot is idle.
   * HAVE set: the next slot starts a round carrying q, and the pointer advances one group.
   * NEAR set: the pointer advances one group without a round. The group is skipped.
   * PAST set: the pointer moves to group 0 of the next frame. The rest of the frame is skipped.
   * otherwise the slot is idle and the pointer stays.

The pointer is (ts, g). It wraps g at G to (ts + T, 0). With no data at all (every link silent)
the pointer stays where it is, so a stream that returns later is not judged late. The barrier
lets rounds run back to back at 128 cycles while groups are there. With all 16 sources an egress
block is 129 beats, so a backlog drains at an average of 129 cycles per round. The F-engines
deliver a group every 136 cycles, so the fabric keeps 7 to 8 cycles of margin per round.

A skipped group produces no block, its samples count as masked, and the skip count in the
ROUNDS and SKIPS registers moves by one per skipped group.

Commit, halt and resume
-----------------------

A commit takes two windows.

#. Commit window: software has written CMD.commit, and control sets COMMIT at tile 0. Every
   tile copies the shadow configuration into its pending copy, and its injector copies its
   shadow schedule table into the pending table.
#. Nack window: a tile sets NACK if its shadow schedule table is not a permutation of 0 to 15,
   or the new configuration changes the data layout (format, channel count or source count) and
   its port's last stream position or high water is at or past START_TS, or the fabric is idle
   (run clear or halted) and its port has a stream whose position is more than one frame past
   START_TS.
   On NACK every tile discards pending, STATUS.refused is set and the refused interrupt is
   raised. A refused commit changes nothing else: the active configuration and schedule
   tables, the pointer and the halt state keep their values, and the shadow tables keep what
   software wrote. Without NACK the pending configuration is armed at every tile.

The last stream position of a port is the timestamp of the last header that started, continued
or resynchronised its stream since reset (section Ingress stream rules), so a resynchronising
header outside the window counts although its frame is dropped. The position is kept while the
port is down, because a down port still sends the groups it holds, and it follows a stream that
restarts behind it.

The high water of a port is the latest timestamp of the headers it accepted since its staging
was last emptied. It covers the groups that a port still holds after its stream restarted
behind them. The staging of a port is emptied by a load that moves the pointer backward or by
4,096 timestamps or more (section Staging and lateness), and by an activation under which the
port is not a source. A forward load by less keeps the held groups and the high water. At a
flush the high water becomes the last stream position if the port has a stream, because groups
of that frame can still arrive after the flush, and a port without a stream has none. A header
that the ingress accepts in the cycle of the flush becomes the high water instead.

Armed pending becomes active at the first round boundary where the pointer is at or past
(START_TS, 0), at every tile in the same cycle. A round boundary is a window at or after the
running round's last slot (or any window with no round) in which every done bit is set, so a
configuration never changes under a running round. STATUS.applied is set and the applied
interrupt is raised. On an idle or halted fabric it becomes active at the first such boundary
from the end of the nack window on, the pointer is loaded with (START_TS, 0), and the halt is
cleared when run is set. A halt that arrives while a commit with run set is in its nack window
or armed is overridden by the activation, so software stops the fabric by committing run clear.
The COMMIT bit is loaded only while no commit is in progress at the tile.

Blocks carry the configuration of their round, so cells in flight at a change finish under the
configuration they were sent with. Ports that the new configuration drops flush their staging at
the boundary. Ports that it adds are treated as active for frames at or past START_TS as soon as
pending is armed, so their first frame is kept.

HALT stops new rounds at every tile at the same window. Rounds that already started drain and
close normally. A commit with run set resumes.

Staging and lateness
--------------------

Each port buffers 32 groups (64 KB), slot g mod 32. The fabric absorbs 4,096 cycles of skew
between F-engines: a port that runs ahead fills its slots while the pointer waits for a slower
port, and only when its staging is within 4 cells of full and it holds q does it force the round
without the slow port. This holds for streams of whole frames. After a short frame of k whole
groups the next frame's groups reuse the slots g mod 32, so a port more than about k groups ahead
of the pointer can lose groups of the next frame, each counted OVERFLOW. At 2x2 even ports in step
can lose group 0 of the next frame when k is 1.

Every arrival is judged against the pointer in force in its own cycle: a group at its first
beat, in the cycle in which the ingress checks that beat, and the group held in the slot at the
group's first cell, in the cycle in which that cell reaches the staging. This holds in every
cycle, also the cycle right after the pointer is loaded, steps, starts a round or jumps to the
next frame: a group on time for the pointer in force is kept, whatever the pointer was a cycle
earlier. For example, after a backward load from (ts0, 40) to (ts0, 0), a group (ts0, 25) whose
first beat the ingress checks in the cycle after the load is kept, while groups of frame ts0
whose first beats it checked before the load, under (ts0, 40), were late.

* A group older than the pointer when it arrives is late, dropped and counted (LATE).
* A slot whose group is older than the pointer, and is not under release, is stale. A
  background scrub frees it and counts the old group late, or the next arrival into the slot
  does so if it comes first.
* When the pointer is loaded (a commit from an idle or halted fabric) and moves backward or by
  4,096 timestamps or more, every staging slot is emptied without an event, because the groups
  held belong to a stream position the fabric has left. The cycle after the load is the first
  cycle in which the loaded pointer is in force. The rest of the group being written, and every
  group whose first beat the ingress checked before that cycle, under the old pointer, are
  dropped in the same way. A group whose first beat the ingress checks in the cycle after the
  load or later is judged against the loaded (START_TS, 0) like any other: kept if it is at or
  after it, LATE otherwise. A load that moves the timestamp back by a frame thus empties the
  staging, and a group of the old pointer's frame whose first beat falls in the cycle after the
  load is kept. F-engines that restart behind the position their streams had reached must first
  stay silent for the link timeout with run set (a halted fabric, because the timer stops while
  run is clear), so that their ports go down and wait for the loaded pointer (section Ingress
  stream rules).
* A group arriving into a slot whose unreleased group is at or after the pointer and has not
  begun release is dropped whole (OVERFLOW). This and the stale case are judged at the first
  cell against the pointer in force in its cycle. A first cell in the cycle after a step, round
  start or frame jump therefore finds a group that the move has passed stale: the arriving group
  takes the slot, and the old group is counted LATE once.
* A group arriving into a slot whose group is being released takes, for its cell j, the position
  freed by the j-th read of the old group. If that read has not happened yet, the rest of the
  arriving group is dropped, its cells stay invalid and one OVERFLOW is counted.

The tile's injector makes the reads of a release. If rnd_start is high in cycle t, read 0 is
requested in cycle t + 1 and made in cycle t + 2, read 1 is made in t + 6, and read j for j of 2
or more in t + 8j - 6, once slot j - 1 of the round has begun. These are the earliest cycles. A read
waits while every injector entry holds a cell not yet sent, which only link backpressure
causes. Cell j of the arriving group finds its read made when its first word reaches the
staging after the cycle in which read j is made. The first word of a cell reaches the staging
4 cycles after the cell's fourth beat is accepted at s_axis, which with back-to-back beats is
the cycle in which its last beat is accepted. For the first cell this gives:

=============================  ===============================  ============================
First word at the staging      Read 0                           Group
=============================  ===============================  ============================
t + 2 or earlier               not made                         dropped, one OVERFLOW
t + 3 or later                 made in t + 2                    kept
t + 3 or later                 delayed by backpressure          kept or dropped
=============================  ===============================  ============================

In the last case the order of the read and the arrival is free, and a dropped group counts one
OVERFLOW. The staging bench case stg_gap_read0 (``make build/test/stg_gap_read0.rc``) measures
read 0 and the port latency at first words in t to t + 3.

Apart from the frame, header and link errors above, which count under their own events, a
group on time for the pointer in force is never dropped but for lack of room (OVERFLOW, the two
cases above) or by a flush. Every other group that a port drops is counted exactly once, as
LATE, at its first beat or when the scrub or an arrival frees its slot. A flush counts nothing.

Ejection and the drain bound
----------------------------

Each egress tile holds 64 cells in a ring. A round takes (16 / E) x S cells when it starts, and
blocks release strictly in round order and then block order. A block is complete when every
active source's cell has arrived whole. A round closes at the window described in the barrier
rule. The drain bound in force at the close is loaded then, and once it has passed (at the
earliest drain bound + 1 cycles after the close) the round's blocks release even if incomplete.
The mask holds the cells that arrived whole by the release, missing sources are zero-filled, and
MASKED counts the masked cells. A cell for a block already released, for a round that the tile
did not allocate, of an inactive source or of another egress's channel is dropped and counted
(LATE_CELL). A tile lacking room for the next round's cells sets BUSY, which holds the next round
back but never the close of the current one.

The drain bound also limits how late a block can go. Once the bound of a closed round has
passed, the ejector releases the round's next block within 4 cycles of the expiry or of the
previous release, counting only cycles in which the sequencer has room. The sequencer holds up to
four released blocks, and when it is full it has room again within 1 + 8P + 8 cycles in which the
X-engine is ready. A round's blocks are therefore all released within D + 1 + (16 / E) x 4 cycles
of its close, plus the time the sequencer is full, which only X-engine backpressure and the
emission of earlier blocks extend. With the X-engine stalled, release resumes within these
bounds of it becoming ready again.

RFI flagging and requantization
-------------------------------

Every tile holds a channel table, a power detector and a requantizer on its egress path. They act
on the blocks the tile emits, under the rq, detect and zero bits of the configuration that the
block's round carries, so a commit that changes them takes effect for whole rounds at every tile
in the same cycle.

Channel table
~~~~~~~~~~~~~

The table has one 32-bit entry for every channel that the tile can emit at either egress count.
A block of channel c uses entry c div (P / 2): 1,024 entries at 4x4 and 4,096 at 2x2. The index
does not depend on E, so a commit that changes E needs no new table. A channel moves to another
tile when E changes (channel offset j goes to tile j mod E), so software writes the entry of a
channel at every tile that can emit it: tiles e and e + P/2 for a channel that tile e emits at
E = P/2.

=======  =======  ===============================================================
Bits     Field    Meaning
=======  =======  ===============================================================
15:0     gain     requantization gain, unsigned 4.12 fixed point (0x1000 is unity)
30:16    thr      detection threshold per valid source, 0 never detects
31       force    flag every block of this channel
=======  =======  ===============================================================

An entry not written since the last reset reads as the default 0x00001000 (no force, no
threshold, unity gain), for software and for a release alike. The table is valid from the first
cycle after reset, also after a reset in mid-traffic.

Detection and flags
~~~~~~~~~~~~~~~~~~~

The power of a block is

  Pw = sum of (re^2 + im^2) over every sample of the block's present sources,

taken over all T time samples, 8 antennas and 2 polarizations of every source whose mask bit is
set, from the input samples (8-bit components at 8+8, 4-bit at 4+4). With detect set, a block
is detected when thr is not zero, n is not zero and Pw >= thr x n x 64, where n is the number of
set bits in the block's mask. A block is flagged when it is detected or its entry has force set.
force flags in every mode, detect or not. The factor 64 lets the 15-bit threshold span a full-scale
source at 8+8, whose power is at most 4 x 16 x 2 x 128^2 = 2^21.

The mask and the power cover the same cells. A cell adds to its block's power in the cycle in
which its mask bit is set, which is the cycle in which the ejector judges it whole and in time,
so a cell that misses its block's release (LATE_CELL) adds nothing, and a block released by the
drain bound has the power of exactly the cells its mask shows. The ejector judges a cell 4 cycles
after its tail flit leaves the router for the ejector (``obs_tail``). If the cell's block is
released 5 or more cycles after that tail, the cell is in its mask and its power. If the block is
released earlier, the cell is in neither and counts as LATE_CELL. This timing holds with detect
clear as well.

Requantization
~~~~~~~~~~~~~~

With rq set, every 8-bit component x of a block (real and imaginary part alike) becomes

  y = clamp(round(x x gain / 4,096), -7, +7),

where round goes half away from zero. -8 is never produced. A component is clipped when the
rounded value lies outside -7 to +7. The block leaves as 1 + 4S beats in the rq layout of section
Egress block, with fmt 1 and the rq bit set in its header. Missing sources stay zero. rq is
defined for 8+8 only, and a CTRL write with rq and fmt 4+4 is refused.

Zeroing
~~~~~~~

With zero set, a flagged block leaves with every data beat zero, after requantization if rq is
set, so its beat count is that of its format. Its header carries the flag and the mask as for
any other block. Without zero a flagged block keeps its data (requantized if rq is set), and
only the header flag marks it.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

* DETECTED counts the blocks that the detector flagged.
* FORCED counts the flagged blocks that the detector did not flag (force alone).
* SATURATED counts the clipped components of every requantized block, zeroed or not.

DETECTED and FORCED count when the block's flag is decided, shortly after its release, so they
add up to the flagged blocks. The interrupt cause RFI is set when any tile flags a block.

Timing
~~~~~~

The flag and gain of a block are decided from its table entry 2 cycles after its release, and
the header beat waits for the decision. The decision reaches the sequencer no later than the
block's first flit, so it never delays the stream. The requantizer's two stages are in the
egress path in every mode, rq or not, so the rq, detect and zero bits do not change the latency
from release to egress.

The header beat also waits for the first flits of its block in the sequencer. With the X-engine
ready and no earlier block of the port still being sent, the header beat is valid at
``m_axis_tvalid`` the following number of cycles after the cycle in which the block is released
(``rel_valid`` and ``rel_ready`` high).

======================  ====================================  =====================================
Block                   Header waits for                      Release to header valid
======================  ====================================  =====================================
8+8, rq set or clear    flit 0 of source 0                    exactly 6 cycles
4+4                     flit 0 of sources 0 to m - 1,         exactly 5 + m cycles (9 at S = 4,
                        m = min(S, 6)                         11 at S of 8 or 16)
======================  ====================================  =====================================

The sequencer reads these flits one per cycle from the cycle after the release, and a missing
source takes its cycle as a zero flit. A requantized block reads one flit for every data beat, so
an ejector write that meets one of those reads in its bank can leave a cycle without
``m_axis_tvalid`` inside the block.

A block that a cell completes is released at the earliest 5 cycles after that cell's tail flit
leaves the router for the ejector (``obs_tail``).

Table access
~~~~~~~~~~~~

The table is reached through the tile window with two registers. RFI_INDEX selects an entry.
Every access to RFI_ENTRY (read or write) acts on the selected entry and then advances the
index by one, modulo the table size, so a table can be written or read in one pass of
consecutive accesses. A write stores all 32 bits.

A table write can meet the release of a block that uses the same entry:

* a block released before the cycle in which the write's setup phase starts uses the old value;
* a block released in the cycle in which the write completes (PREADY high) or later uses the new
  value;
* a block released in between may use either.

A release never waits for a table access, and a table access completes within the tile-window
bound of section Registers.

Cell and flit formats
---------------------

A cell is one head flit and four payload flits on one VN0 virtual channel. Payload flit f holds
beats 2f (bits 127:0) and 2f + 1 (bits 255:128) of the channel.

Head flit fields:

=========  ===========  ===============================================================
Bits       Field        Meaning
=========  ===========  ===============================================================
1:0        dx           destination x
3:2        dy           destination y
5:4        sx           source x
7:6        sy           source y
15:8       round        round number, low 8 bits
24:16      group        g
28:25      j            channel offset in the group
29         fmt          format of the round
31:30      scode        source count code of the round
32         ecode        egress count code of the round
63:33      0            zero
127:64     ts           timestamp of the round (FLIT_W >= 128 only)
=========  ===========  ===============================================================

VN1 packets are single flits of 52 bits: dx, dy, sx, sy as above, op at 9:8 (0 read, 1 write,
2 read response, 3 write response), err at 10, byte offset in the tile window at 19:12 and data
at 51:20. VC0 carries requests and VC1 responses.

Links carry the flit with its VN, VC, head and tail bits, a lookahead one cycle before every
flit, and one credit pulse per VN and VC. VN0 has 2 VCs of 6 flits and VN1 2 VCs of 2 flits.
Routing is XY.

========  =======  =============================================================
Bits      Field    Meaning
========  =======  =============================================================
0         valid    a flit follows in the next cycle
1         vn       its VN
2         vc       its VC on this link
3         head     it is a head flit
6:4       port     its output port at the receiving router
8:7       dx       destination x of its packet
10:9      dy       destination y of its packet
========  =======  =============================================================

Router bypass
-------------

A flit crosses a router either through its input VC buffer (buffered) or on the bypass. A
buffered flit leaves on the output link three cycles after it arrived on the input link, or
later under contention. A bypassing flit leaves in the next cycle.

The lookahead of a flit that arrives in cycle t requests its output in cycle t - 1. It takes the
bypass if all of these hold in cycle t - 1:

* its own input VC is empty and no flit is written into it;
* no earlier flit of its cell was written into that VC (once one is, the rest of the cell
  follows through the buffer);
* no buffered flit of any input requests the same output, because buffered flits always win
  (a buffered VN0 head does not request in the cycle after a lookahead head took a VC at that
  output);
* for a VN0 head, the output has a free VN0 VC, unallocated with all its credits home, and the
  head takes it (VC1 only if VC0 is not free);
* for a VN0 payload flit, its packet already holds a downstream VC at that output, which has at
  least two credits;
* for a VN1 flit, its VC at that output has both credits;
* among lookaheads that qualify for the same output, it wins the round-robin.

Credits and VC states are taken as they stand at the start of cycle t - 1, so a credit pulse
that arrives in cycle t - 1 counts from cycle t on. A lookahead that does not take the bypass has no effect, and its flit is buffered. A flit
returns exactly one credit upstream for its input VC. A bypassing flit's credit is on the
credit wire in cycle t + 1, as if the flit had been written and read in cycle t. The local
output bypasses like the four link outputs.

Registers
---------

All registers are 32 bits. The central registers answer with no wait state, and PRDATA and
PSLVERR are valid only in the completion cycle (zero otherwise). PPROT is ignored, and PSTRB is
ignored on reads. These accesses are refused with PSLVERR, have no effect and read zero:

* an unaligned address (``paddr[1:0]`` not zero), an address outside 0x000 to 0x03C and the tile
  windows, and a tile window of a tile number at or above P;
* a write to a read-only register (ID, STATUS, ROUNDS, SKIPS, PTR_*, ACTIVE);
* a tile-window write with PSTRB other than 0xF (the network carries no byte strobes).

A read of CMD returns zero without an error. PSTRB selects the bytes written in the read-write
registers (CTRL, START_TS_LO, START_TS_HI, DRAIN, LTO, IRQ_ENABLE), and CTRL is checked for
legality after the bytes are merged. CMD and IRQ_STATUS act only when byte lane 0 is strobed.
The C header ``sw/euf_regs.h`` lists the same map.

Central registers:

=======  ===========  ======  ==========  ====================================================
Offset   Name         Access  Reset       Fields
=======  ===========  ======  ==========  ====================================================
0x000    ID           RO      0x45554612  [31:8] "EUF" in ASCII, [7:4] major and [3:0] minor
                                          release (1.2)
0x004    CTRL         RW      0x00000200  [0] run, [1] fmt, [3:2] scode, [4] ecode, [5] rq,
                                          [6] detect, [7] zero, [12:8] cblk (shadow)
0x008    START_TS_LO  RW      0           START_TS bits 31:0 (shadow)
0x00C    START_TS_HI  RW      0           START_TS bits 63:32 (shadow)
0x010    DRAIN        RW      96          [15:0] drain bound in cycles (shadow)
0x014    LTO          RW      8192        [15:0] link timeout in cycles (shadow)
0x018    CMD          WO      0           [0] commit, [1] halt, write 1 to act
0x01C    STATUS       RO      0           [0] commit pending, [1] halted, [2] running,
                                          [3] last commit refused, [4] last commit applied
0x020    IRQ_STATUS   W1C     0           one bit per cause, see below
0x024    IRQ_ENABLE   RW      0           one bit per cause
0x028    ROUNDS       RO      0           data rounds started
0x02C    SKIPS        RO      0           groups skipped by the pointer
0x030    PTR_TS_LO    RO      0           pointer timestamp bits 31:0
0x034    PTR_TS_HI    RO      0           pointer timestamp bits 63:32 captured by the last
                                          PTR_TS_LO read (zero after reset)
0x038    PTR_GROUP    RO      0           [8:0] pointer group
0x03C    ACTIVE       RO      0x00000200  active configuration, CTRL layout
=======  ===========  ======  ==========  ====================================================

CTRL writes with cblk outside 2 to 16, scode 3, or rq set with fmt 4+4 are refused with
PSLVERR and change nothing.
DRAIN and LTO take any 16-bit value. A CMD write with the commit bit sets STATUS.pending, which
stays set until the commit is refused or applied. While it is set, writes to CTRL, START_TS,
DRAIN, LTO and any tile's schedule entries, and a CMD write with the commit bit, are refused with
PSLVERR and change nothing (a CMD write with both bits is refused whole). A CMD write with only
the halt bit is accepted at any time, and the halt request is held for one slot, so exactly one
window sees it. STATUS.refused and STATUS.applied stay set until the next accepted commit.
STATUS.running is the active run bit with the fabric not halted. A low-then-high read pair of
PTR_TS_LO and PTR_TS_HI is therefore consistent.

Interrupt causes, in IRQ_STATUS and IRQ_ENABLE:

====  ===========  ==========================================================
Bit   Cause        Set when
====  ===========  ==========================================================
0     APPLIED      a commit became active
1     REFUSED      a commit was refused
2     HALTED       the fabric halted
3     LATE         any tile counted a late group
4     OVERFLOW     any tile counted an overflow
5     MASKED       any tile released a block with masked sources
6     HDR_ERR      any tile counted a header error
7     LINK_DOWN    any port went down
8     RFI          any tile flagged a block
====  ===========  ==========================================================

IRQ_STATUS bits are cleared by writing 1. A cause that fires in the cycle of its clear stays set.
HALTED fires on the rising edge of the halted state. ``irq`` is registered and is high while any
bit is set in both IRQ_STATUS and IRQ_ENABLE.

Tile windows sit at 0x1000 + t x 0x100. An access to a tile window travels over the network as a
VN1 request and PREADY stays low until the response returns. Counters are 32 bits, read-only and
wrap.

A tile-window access completes within 256 cycles, counted from the setup phase of the transfer to
the cycle with PREADY high, at every tile, at full load and during an X-engine stall of any length.
Only one tile-window access is in flight at a time, and VN1 has its own virtual channels, buffers
and credits, so cells that a stalled X-engine holds in the network never block it. Without other
traffic an access to tile 15 takes 21 wait states (test smoke_4x4).

A flit-hop is one flit leaving a router on any of its five outputs, the local output into the
ejector included. HOPS counts the VN0 flit-hops of the tile's router and BYPASS those of them
whose flit crossed the router on the bypass, so the sum of BYPASS over all tiles divided by the
sum of HOPS is the share of VN0 flit-hops that took the bypass. VN1 flits are not counted.

A tile-window access is refused with PSLVERR for an offset from 0xC8 to 0xFF, and a write is
refused outside 0x40 to 0x7F, 0xC0 and 0xC4. Schedule entries read back in bits 3:0, and a write
uses bits 3:0. SCHED and SCHED_ACT reset to the tile's row of the reset schedule (Configuration).

=======  ============  ======  ====================================================
Offset   Name          Access  Meaning
=======  ============  ======  ====================================================
0x00     CELLS_SENT    RO      cells injected by the tile
0x04     CELLS_RECV    RO      cells taken into blocks by the tile's ejector (a cell counted
                               in LATE_CELL is not)
0x08     BYPASS        RO      VN0 flit-hops of the tile's router that took the bypass
0x0C     HOPS          RO      VN0 flit-hops of the tile's router
0x10     LATE          RO      late groups
0x14     OVERFLOW      RO      overflow drops
0x18     MASKED        RO      masked cells in released blocks
0x1C     GAP           RO      timestamp gaps
0x20     DUP           RO      duplicate or backward headers
0x24     HDR_ERR       RO      header errors
0x28     LINK_DOWN     RO      link-down events
0x2C     LATE_CELL     RO      cells that arrived after their block was released
0x30     LEN_ERR       RO      short or long frames
0x34     DETECTED      RO      blocks flagged by the power detector
0x38     FORCED        RO      blocks flagged by force alone
0x3C     SATURATED     RO      components clipped by requantization
0x40     SCHED[k]      RW      shadow schedule entry k at 0x40 + 4k, [3:0]
0x80     SCHED_ACT[k]  RO      active schedule entry k at 0x80 + 4k
0xC0     RFI_INDEX     RW      [11:0] channel table index (bits above the table size read
                               zero and are ignored on write), reset 0
0xC4     RFI_ENTRY     RW      the selected channel table entry, then the index advances
=======  ============  ======  ====================================================

Error cases
-----------

=================================  ==================================================  =========================
Case                               Outcome                                             Counter or status
=================================  ==================================================  =========================
bad sync, port id, format or       frame dropped, expected timestamp kept              HDR_ERR
channel count in a header
gap (header later by whole frames  frame accepted, skipped groups never held           GAP
within one frame of the pointer)
duplicate or backward header       frame dropped                                       DUP
header more than one frame ahead   frame dropped unless the next header follows it     HDR_ERR
of the pointer's frame             in sequence, which resynchronises the port
short frame (tlast early)          the incomplete group is not held, the port waits    LEN_ERR
                                   for the next header
long frame (no tlast at the end)   beats up to the next header are discarded           LEN_ERR
late group                         dropped                                             LATE
overflow                           group dropped whole                                 OVERFLOW
stale slot                         freed by the next arrival, old group counted        LATE
unsafe recycled position           rest of the arriving group dropped                  OVERFLOW
dead port (no beat for the link    reports neither HAVE nor WAIT, its cells are         LINK_DOWN, MASKED
timeout)                           masked at the egress
late cell at the egress            dropped                                             LATE_CELL
invalid schedule table at commit   commit refused by NACK                              STATUS.refused
shadow write during a pending      refused                                             PSLVERR
commit
commit while a commit is pending   refused                                             PSLVERR
CTRL write with rq and fmt 4+4     refused, CTRL keeps its value                       PSLVERR
bad APB address                    read returns 0, write ignored                       PSLVERR
=================================  ==================================================  =========================

Requests that meet
------------------

==================================================  =============================================
Case                                                Outcome
==================================================  =============================================
APB write to a shadow register while a commit is    refused with PSLVERR, the register keeps its
pending                                             value
counter read in the cycle the counter increments    the read returns the value before the
                                                    increment, and the increment is kept
commit and halt notified in the same window         the halt takes effect, the commit goes on to
                                                    its nack window and then activates at once
                                                    (the fabric is halted), so with run set the
                                                    fabric resumes under the new configuration
commit while halted                                 activates at the end of the nack window, the
                                                    pointer is loaded with (START_TS, 0), and run
                                                    set clears the halt
two commits back to back                            the second CMD write is refused with PSLVERR
                                                    while the first is pending
schedule entry write (SCHED[k]) while a commit is   refused with PSLVERR from the CMD write until
pending                                             STATUS.pending clears, the shadow table keeps
                                                    its value, and the commit uses the table
                                                    copied in its commit window
schedule entry write, then CMD.commit               the entry is in the shadow table when the
                                                    write's PREADY returns, so the commit takes it
counter read while a commit is pending              served normally, within the tile-window bound
                                                    of section Registers
two tiles' bits in one window                       ORed, the order is free
RFI_ENTRY write and the release of a block of the   old value if the block was released before
same table entry                                    the write's setup phase, new value from the
                                                    cycle the write completes, either in between
RFI_ENTRY access in the first cycle after reset     served, an unwritten entry reads 0x00001000
commit that changes rq, detect or zero with blocks  every block follows the configuration of
in flight                                           its own round
==================================================  =============================================

Observation points
------------------

The testbench measures latency, agreement and idle activity at these signals of ``euf_tile``,
which keep their names. Tile t is ``gen_tile[t].u_tile`` in ``euf_top``.

=============================  ===========================================================
Signal                         Meaning
=============================  ===========================================================
u_inj.obs_head                 a VN0 head flit enters the router's local input
u_inj.obs_tag[15:0]            its tag {round[7:0], source tile[3:0], j[3:0]}
u_ejc.obs_tail                 a VN0 tail flit leaves the router for the ejector
u_ejc.obs_tag[15:0]            its tag
u_mode.ntf_own                 the tile's own bits (loaded in phase 0)
u_mode.obs_vec_taken           the vector taken at the last window end
u_mode.act_cfg                 the active configuration
u_mode.phase                   the phase within the slot
u_pwr.obs_en_ing               clock enable of the ingress at its gate, before test_en
u_pwr.obs_en_stg               the same for the staging
u_pwr.obs_en_inj               the same for the injector
u_pwr.obs_en_ejc               the same for the ejector
u_pwr.obs_en_seq               the same for the sequencer
u_pwr.obs_en_rfi               the same for the power detector and channel table
u_pwr.obs_en_rq                the same for the requantizer
u_stg.obs_ram_in               every input of the staging SRAM, {enable, write enable,
                               address, write data}
u_ejc.obs_ram_in               every input of the four ejector banks, bank k at
                               ``[k*264 +: 264]`` (FLIT_W = 256) as {enable, write enable,
                               address[5:0], write data[255:0]}
u_seq.obs_wide                 the sequencer's wide data registers, {output beat, 16 hold
                               registers, 4 block descriptors (ts, chan, mask), flit FIFO
                               write data, flit FIFO head}
u_ing.obs_wide                 the ingress packing registers, {staging word, three packed
                               beats}
u_rtr.obs_hop[4:0]             output o of the router (bit o, ordered as the port codes N,
                               E, S, W, local) drives a valid VN0 flit on its output link
                               register in this cycle, one flit-hop
u_rtr.obs_bypass[4:0]          that VN0 flit crossed the router on the bypass
u_rtr.obs_buf_en[4:0]          clock enable of input port p's VC buffers, before test_en
                               forces it open
rnd_start                      a round started at the last window end (one cycle, phase 0)
rnd_num, rnd_ts, rnd_group,    the running round's number, timestamp, group and
rnd_cfg                        configuration, valid from rnd_start
rnd_close, rnd_close_num       the round of that number closed at the last window end (one
                               cycle, phase 0)
rel_valid, rel_ready           the ejector offers its oldest block to the sequencer, and
                               the sequencer has room for it. The block (rel_ts, rel_chan)
                               is released in a cycle with both high
=============================  ===========================================================

Beamformer port (release 1.2)
-----------------------------

This section specifies release 1.2, whose ID register reads 0x45554612.

Release 1.2 adds a seventeenth egress port for a beamformer. It carries copies of selected
channels, which the routers make where the path of a cell to its X-engine and the path to the
beamformer tile part, so an injector sends each cell once. The X-engine ports see no
change. The beamformer port is lossy by design. A beamformer that stalls loses only its own
blocks, each counted once, and never holds back a round, a cell or an X-engine block.

Parameter and port
~~~~~~~~~~~~~~~~~~

==========  ==================  ===============================================================
Parameter   Default             Meaning
==========  ==================  ===============================================================
BF_TILE     5 at 4x4, 1 at 2x2  tile whose router and ejector drive the beamformer port
==========  ==================  ===============================================================

BF_TILE must be below P/2, so that it is one of the tiles in use in the mode with P/2 sources
and P/2 egress ports, and the idle tiles of that mode carry no copies (Design review, row B-5).
The figures of this section are those of the defaults.

=====================  =====  ======  =========================================================
Port                   Dir    Width   Meaning
=====================  =====  ======  =========================================================
m_axis_bf_tdata        out    128     beamformer data
m_axis_bf_tvalid       out    1       beamformer valid
m_axis_bf_tready       in     1       beamformer ready (backpressure)
m_axis_bf_tlast        out    1       last beat of a block
=====================  =====  ======  =========================================================

The port is synchronous to ``clk`` and follows the AXI4-Stream rules of the X-engine ports. It
holds ``m_axis_bf_tdata`` and ``m_axis_bf_tlast`` stable while ``m_axis_bf_tvalid`` is high and
``m_axis_bf_tready`` is low.

Block format
~~~~~~~~~~~~

A beamformer block has the layout of an X-engine block without rq (section Egress block). It is
one header beat and then 8S data beats, time-major and then by source, with ``m_axis_bf_tlast``
on the last. S and the format are those of the block's round. The data beats are the beats of the
ingress frames, placed as in section Sample mapping without rq, and a missing source gives zero
beats and a clear mask bit. RFI flagging, zeroing and requantization act on the X-engine ports
only, so a beamformer block is never flagged, zeroed or requantized, whatever the rq, detect and
zero bits of its round.

The header is that of section Egress block with these fields:

=========  ======  ==================================  ==================================
Bits       Field   Beamformer port                     X-engine ports
=========  ======  ==================================  ==================================
96         fmt     format of the round                 as in section Egress block
100        flag    0                                   as in section Egress block
101        rq      0                                   as in section Egress block
102        bf      1                                   0
111:103    0       zero                                zero
=========  ======  ==================================  ==================================

Bit 102 was already zero in release 1.1, so the X-engine blocks are unchanged bit for bit. A
beamformer block is always 1 + 8S beats long, with S given by scode.

Blocks leave the port in round order, which is ascending channel order within a frame and frame
order. There is at most one block per round.

Selection
~~~~~~~~~

Channel c of a frame is selected when all of these hold in the configuration of the round that
carries it:

* BF_EN is set;
* BF_LO <= c <= BF_HI;
* c mod L = BF_OFFSET, with the comb spacing L = 32 x 2^BF_STRIDE (32, 64, 128 or 256 channels).

Because L is at least 32 and a group holds 16 channels, a round carries at most one selected
channel. In group g it is the channel at offset j = BF_OFFSET mod 16, present when
g mod (L / 16) = BF_OFFSET div 16 and 16g + j lies in the range. No two consecutive groups
both hold one, so while the pointer steps group by group the port gets at most one block per two
rounds. A skipped group, a frame jump or a commit that changes the selection can bring two
selected rounds back to back, and the beamformer ejector's ring absorbs them.

A range that reaches past channel N - 1 is legal and selects nothing beyond the band, so one
range serves all channel counts. We chose a comb rather than a contiguous run because a
beamformer usually wants the whole band at a coarse spacing, and a run of channels would put up
to 16 blocks for one port into one round.

Selection registers
~~~~~~~~~~~~~~~~~~~

The selection has two shadow registers and two read-only copies of the active selection among the
central registers. The central register space of release 1.2 runs from 0x000 to 0x04C, and the
refusal of an address outside it (section Registers) moves with it.

=======  ============  ======  ==========  ===================================================
Offset   Name          Access  Reset       Fields
=======  ============  ======  ==========  ===================================================
0x040    BF_SEL        RW      0x00000000  [0] BF_EN, [2:1] BF_STRIDE, [15:8] BF_OFFSET
                                           (shadow)
0x044    BF_RANGE      RW      0x1FFF0000  [12:0] BF_LO, [28:16] BF_HI (shadow)
0x048    BF_SEL_ACT    RO      0x00000000  active selection, BF_SEL layout
0x04C    BF_RANGE_ACT  RO      0x1FFF0000  active range, BF_RANGE layout
=======  ============  ======  ==========  ===================================================

The reset range is the whole band (channels 0 to 8,191), so software that sets BF_EN and a
comb gets the full band without writing BF_RANGE. Bits outside the fields read zero and are
ignored on write. PSTRB selects the bytes written, as for CTRL, and the merged word is checked
before it is stored. These accesses are refused with PSLVERR, read zero and change nothing:

* a BF_SEL write whose merged BF_OFFSET is L or more for its merged BF_STRIDE;
* a BF_RANGE write whose merged BF_LO is above its merged BF_HI;
* a write to BF_SEL or BF_RANGE while STATUS.pending is set;
* a write to BF_SEL_ACT or BF_RANGE_ACT.

Each check uses the fields of one register, so a single full-word write can move the comb or the
range anywhere. A register written byte by byte can meet a refusal on the way (a range moved
wholly above its old BF_HI, for example), so software writes whole words. The shadow registers
read back what was last accepted, and no commit is needed to read them. BF_SEL_ACT and
BF_RANGE_ACT change at an activation, in the same cycle as ACTIVE.

Selection in the committed configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

BF_SEL and BF_RANGE belong to the configuration of section Configuration, with a shadow, a
pending and an active copy. The commit window copies them into pending with the rest of the
shadow, NACK discards them with it, and the activation makes them active at the same round
boundary at all tiles. Each round carries the selection that was active at its start. The
injector marks the cells of the selected channel, and the beamformer ejector takes its slot,
from that selection only.

A change of the selection is no change of the data layout, so no tile sets NACK for it.
Like any commit it becomes active at the first round boundary with the pointer at or past
(START_TS, 0), and software that wants it at once writes a START_TS at or behind the pointer.

Slots and drops
~~~~~~~~~~~~~~~

The beamformer ejector at BF_TILE holds a ring of 64 cells, which is 4 blocks at S = 16, 8 at
S = 8 and 16 at S = 4, and a round table of 16 entries, entry r mod 16 for round r. In the cycle
of each round start (``rnd_start``) it applies this rule to the new round r.

* A round without a selected channel takes nothing and counts nothing.
* A round with a selected channel takes a slot of S cells when the ring has S free cells and
  entry r mod 16 holds no unreleased beamformer block. Its block then leaves the port, complete
  or masked as below.
* Otherwise the round takes no slot. Its block is dropped whole, BF_DROPPED counts one, and the
  interrupt cause BF_DROP is set. All copies of round r are discarded when
  they arrive, without a count.

Ring cells and entries freed up to the cycle before ``rnd_start`` count for the slot. The order
of a free in the ``rnd_start`` cycle itself and the slot decision is free, so either outcome is
correct there.

Each entry is tagged with the round that took it, and a copy is written only into the block of its
own round. A copy of a round that took no slot is discarded even when an older round's block,
unreleased, holds entry r mod 16, so a drop never corrupts another block (Design review, row B-1).

Nothing but ring room and a held entry refuses a slot. X-engine backpressure, BUSY, the drain
bound and commits do not drop a beamformer block by themselves. With ``m_axis_bf_tready`` always
high and the drain bound in the range that keeps full rate (section Configuration), no block is
dropped at any selection, in any mode and across commits.

Each round with a selected channel ends either as one block on the port or as one count in
BF_DROPPED. Once the port has drained, the rounds started with a selected channel since
reset therefore equal BF_BLOCKS + BF_DROPPED.

Release and masking
~~~~~~~~~~~~~~~~~~~

The rules of section Ejection and the drain bound hold for the beamformer ejector, with one block
per round.

* Blocks release in round order.
* A block is complete when the copy of every active source has arrived whole.
* Once its round has closed and the drain bound in force at the close has passed, a block
  releases incomplete. Missing sources give zero beats and a clear mask bit.
* The release bound of that section holds, with the four-block queue of the beamformer
  sequencer and ``m_axis_bf_tready`` in place of the X-engine's ready.
* A copy is judged 4 cycles after its tail leaves the router for the beamformer ejector
  (``gen_bf.u_bf_ejc.obs_tail``), as a cell is in section Detection and flags. A block released
  5 or more cycles after that tail includes the copy, and one released earlier masks it.
* A block's mask holds every copy that arrived whole before its release, also when the release
  waits for a stalled beamformer.

The two ejectors judge cells separately. A cell that reaches its X-engine in time can have a copy
that misses the beamformer block, or the reverse, so the masks of one channel on the two ports
can differ. A copy that arrives after its block was released is discarded. BF_MASKED counts the
masked sources of each released beamformer block. Copies do not count in CELLS_RECV, LATE_CELL
or MASKED, which keep counting for the X-engine port of the tile alone, and a masked beamformer
block does not raise the MASKED cause.

The beamformer ejector never sets BUSY or a done bit, so its stall stops neither rounds nor the
X-engine ports. The header timing of section Timing holds for a beamformer block as for an
X-engine block of the same format without rq, counted from its release to the beamformer
sequencer (``bf_rel_valid`` and ``bf_rel_ready`` high).

Commits with cells in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cells keep the kind they were injected with, and each beamformer block keeps the layout and
selection of its round.

* A commit that changes the selection takes effect for the cells of the first round under it.
  A block of an earlier round is completed by the copies of its cells.
* A commit that sets BF_EN finds the beamformer units clocked from the end of its nack window, so
  its first round takes a slot like any other.
* A commit that clears BF_EN stops new slots. Blocks already held leave normally.
* A commit that changes the format, the source count or the egress count drops nothing on the
  beamformer port (Design review, row B-4).
* The rq, detect and zero bits have no effect on the beamformer port.

Network
~~~~~~~

The head flit carries a kind in bits 34:33, which were zero in release 1.1.

======  ===================================  ===================================================
Kind    Meaning                              Set by
======  ===================================  ===================================================
0       normal                               the injector, or a fork on the branch to the cell's
                                             destination
1       normal with a beamformer copy        the injector, on the cells of the round's selected
                                             channel
2       beamformer only, destination         a fork, on the branch to the beamformer
        BF_TILE
3       never sent
======  ===================================  ===================================================

A router that forks a cell of kind 1 sends it on as kind 0 toward its destination and as kind 2
with dx and dy of BF_TILE toward the beamformer, with the other fields unchanged. A cell of kind 1
that does not fork keeps its kind. The lookahead carries the kind of its packet in bits 12:11,
zero for VN1, and port code 5 names the beamformer output, which exists only at BF_TILE.

A lookahead of kind 1 whose two outputs differ at the receiving router takes no bypass, so all
flits of that cell are buffered there. Each branch can bypass at the routers after the fork, and
the conditions of section Router bypass hold for the beamformer output as for the others. Flits
keep their order within a branch, and the order of the two branches of one cell is free.

The forked cell stays in its one input VC, and each branch reads it with a read position of its
own. These rules come from the protocol model of the forking router (Protocol models, section
Forking router model), which showed a lost flit or a lost copy wherever one of them was left out:

* A flit's place in the input VC is freed in the cycle of its last read by either branch, with
  one credit upstream in the next cycle. A place read by one branch only is still held.
* The input reads one flit per cycle, and serves both branches in that cycle only when both
  stand at the same flit. While the branches are apart a forked cell takes up to ten reads, and
  the other VC of that input waits in those cycles. Which branch reads first is free.
* Each branch takes a downstream VC of its own when its head wins the output, and frees it with
  its own tail, so one branch can run a whole cell ahead of the other.
* A buffered head holds its output's VC allocation as in section Router bypass, per output.
* Only the head's lookahead carries the fork. A payload lookahead of a forking cell is refused
  the bypass because its cell is buffered.
* The beamformer output must always drain. A stopped sink behind it holds the whole input VC,
  and the X-engine branch with it, so the beamformer ejector takes or discards every copy.

The router of BF_TILE has six outputs. A flit-hop is one flit leaving any output, the beamformer
output included, and a forked flit makes one flit-hop on each of its two outputs. HOPS and BYPASS
count them in that way, and the share of VN0 flit-hops that bypass is formed as in section
Registers.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

The tile window gains four read-only counters, 32 bits wide and wrapping like the others.
An access to an offset from 0xD8 to 0xFF is refused with PSLVERR, and a write is refused outside
0x40 to 0x7F, 0xC0 and 0xC4 as before.

=======  ============  ======  =============================================================
Offset   Name          Access  Meaning
=======  ============  ======  =============================================================
0xC8     FORKS         RO      cells that forked at the tile's router, one per cell, counted
                               when the head is written into its input VC
0xCC     BF_BLOCKS     RO      blocks sent on the beamformer port, counted at the handshake of
                               the beat with ``m_axis_bf_tlast``
0xD0     BF_DROPPED    RO      beamformer blocks dropped at their round start
0xD4     BF_MASKED     RO      masked sources in released beamformer blocks
=======  ============  ======  =============================================================

All tiles count FORKS. BF_BLOCKS, BF_DROPPED and BF_MASKED count at BF_TILE and read zero at
the other tiles, so software can read one list of offsets at any tile.

=====  ===========  ======================================================
Bit    Cause        Set when
=====  ===========  ======================================================
9      BF_DROP      a beamformer block was dropped at its round start
=====  ===========  ======================================================

IRQ_STATUS and IRQ_ENABLE gain bit 9, and the rules of section Registers hold for it.

Reset
~~~~~

================  ==========================================================================
Unit              State after reset
================  ==========================================================================
router            both read positions of every VN0 VC at rest, no fork pending, the
                  beamformer output at BF_TILE empty with all its credits home
bf ejector        ring empty, round table empty, no round tag held
bf sequencer      idle, no beat offered
mode              active selection equal to the register reset values (BF_EN clear)
control           BF_SEL and BF_RANGE at their reset values, BF_DROP clear
tile target       FORKS, BF_BLOCKS, BF_DROPPED and BF_MASKED zero
================  ==========================================================================

``m_axis_bf_tvalid`` comes from a register of the bf sequencer, which sees the reset through the
tile's pipeline, so it follows the row of ``m_axis_tvalid`` in section Reset. It is low from
cycle L+3 to H+2, and a beat offered until cycle L+2 was loaded while the logic behind the port
ran and can still be taken. A block in progress then ends without ``m_axis_bf_tlast``, and the
beamformer must discard it. The copies and
beamformer blocks in flight are lost without a count. After reset BF_EN is clear, so no block is
offered until a commit has set it and a selected round has released. The first read of a new
register or counter after reset returns its reset value, and the first write is taken normally,
also in the first cycle in which ``s_apb_pready`` is high.

Error cases
~~~~~~~~~~~

=================================  ==================================================  =========================
Case                               Outcome                                             Counter or status
=================================  ==================================================  =========================
no ring room or entry held at the  block dropped whole, its copies discarded           BF_DROPPED, BF_DROP
start of a selected round
copy after its block's release     discarded, its source masked                        BF_MASKED
copy of a round with no slot       discarded, never written into another block         none
BF_SEL write with BF_OFFSET of L   refused, BF_SEL keeps its value                     PSLVERR
or more
BF_RANGE write with BF_LO above    refused, BF_RANGE keeps its value                   PSLVERR
BF_HI
write to BF_SEL_ACT or             refused                                             PSLVERR
BF_RANGE_ACT
=================================  ==================================================  =========================

Requests that meet
~~~~~~~~~~~~~~~~~~

==================================================  =============================================
Case                                                Outcome
==================================================  =============================================
BF_SEL or BF_RANGE write while a commit is pending  refused with PSLVERR, the shadow keeps its
                                                    value, and the commit uses the selection
                                                    copied in its commit window
BF_SEL or BF_RANGE write, then CMD.commit           the write is in the shadow when its PREADY
                                                    returns, so the commit takes it
BF_SEL or BF_RANGE write after a refused or         accepted, and it goes to the next commit
applied commit
slot decision and a ring free or block release in   the order is free, so the round takes a slot
the ``rnd_start`` cycle                             or is dropped
BF_DROPPED read and a drop in the same cycle        the read returns the value before the drop,
                                                    and the drop is kept. Seen from the APB, a
                                                    drop before the setup phase is included, a
                                                    drop after PREADY is not, and one in between
                                                    may be either
BF_BLOCKS, BF_MASKED or FORKS read and an           the same rule as for BF_DROPPED
increment in the same cycle
BF_DROP and its IRQ_STATUS clear in one cycle       the cause stays set
reads of ACTIVE, BF_SEL_ACT and BF_RANGE_ACT        each read returns the active value of its own
around an activation                                cycle, so reads on either side of an
                                                    activation can mix the old and the new
                                                    configuration, and STATUS.applied tells
                                                    which
copies from several inputs for the beamformer       served in round-robin order, the order is
output                                              free
copy of round r and an unreleased block of an       the copy is discarded
older round in entry r mod 16
copy and the release of its block                   the copy is in the block if the release comes
                                                    5 or more cycles after its tail, otherwise it
                                                    is masked
the two branches of a forked cell                   each keeps its flit order, and the order
                                                    between the branches is free
commit that changes the selection with cells in     cells keep their kind, and blocks their
flight                                              round's selection
commit that changes the layout with beamformer      blocks keep their round's layout, and nothing
blocks held                                         is dropped
round started in the activation window              runs under the new selection
X-engine stall with the beamformer running          rounds stop by BUSY, and beamformer blocks
                                                    already held still leave
beamformer stall with the X-engine ports running    only beamformer blocks are dropped, and the
                                                    X-engine ports keep their rate
halt or run clear with beamformer blocks held       the held blocks leave, and since no round
                                                    starts, no block is dropped
==================================================  =============================================

Targets
~~~~~~~

These hold at 4x4 with the densest selection (L = 32 over the whole band, BF_LO = 0 and
BF_HI = N - 1) in both formats:

* target 1 on all 16 X-engine ports and on the beamformer port with a beamformer that never
  stalls, ``s_axis_tready`` never low and nothing lost over 50,000 cycles after warm-up;
* target 2 for all cells and copies, at most 64 cycles from head injection to last-flit
  ejection, and at most 8 cycles for a notification;
* target 3, at least 70% of VN0 flit-hops on the bypass, and in 8-source mode the enables of the
  idle tiles low as before;
* a beamformer that stalls for any time loses only beamformer blocks, each counted once in
  BF_DROPPED, and the X-engine ports still meet target 1.

Observation points
~~~~~~~~~~~~~~~~~~

The testbench will measure the port at these signals of ``euf_tile``, in addition to those of
section Observation points. They are at BF_TILE unless the row says all tiles.

The beamformer ejector and sequencer exist only at BF_TILE, in the generate block ``gen_bf`` of
the tile, so that no other tile carries their ring. The bit of ``u_rtr.obs_fork`` is kept per
input port because heads of forking cells can be written at several inputs of one router in the
same cycle. FORKS adds the bits that are set.

=============================  ===========================================================
Signal                         Meaning
=============================  ===========================================================
u_rtr.obs_hop[5:0]             as in section Observation points, bit 5 the beamformer output
u_rtr.obs_bypass[5:0]          as in section Observation points, bit 5 the beamformer output
u_rtr.obs_fork[4:0]            by input port, the head of a forking cell is written into
                               its input VC (all tiles)
gen_bf.u_bf_ejc.obs_tail       a VN0 tail flit leaves the router for the beamformer ejector
gen_bf.u_bf_ejc.obs_tag[15:0]  its tag, as for ``u_ejc.obs_tag``
bf_slot, bf_drop               at ``rnd_start``, the beamformer ejector took a slot for the
                               round, or dropped its block
bf_rel_valid, bf_rel_ready     the beamformer ejector offers its oldest block, and the
                               beamformer sequencer has room for it
u_pwr.obs_en_bf_ejc            clock enable of the beamformer ejector, before test_en
u_pwr.obs_en_bf_seq            the same for the beamformer sequencer
=============================  ===========================================================
