Mineola-GTD design
==================

Mineola-GTD keeps every resting order of one engine shard on a doubly linked
list and moves whole lists through time. TIME orders sit in the 448 slots of a
four-level timing wheel, DAY and GTD orders in lists of a session pool, and a
list whose time has come is drained in place by the expiry emitter. Every list
change goes through one in-order pipeline that executes one list operation per
cycle. Ordering, exclusive ownership and forwarding are therefore solved once,
in one place, and every other unit is a sequencer that asks the pipeline for
operations.

This document is for a designer joining the block. What the block does at its
ports is in the interface specification. Here we explain how it does it.

Units
-----

.. code-block:: text

   s_evt --> [ mg_frontend ] --ops--+                      +--> [ mg_node_store ]
                                    |                      |     next, prev, info
   time_ns -> [ mg_tick_engine ] ---+--> [ mg_list_engine ]+
                                    |    arbiter, P0..P6   +--> [ mg_slot_table ]
   [ mg_audit ] --------------------+                      |     entries, bitmaps
                                    |                      |
   m_exp <-- [ mg_emitter ] <--ops--+-- results, due lists-+
   s_rsp -->
   APB <---> [ mg_regs ]          [ mg_session ] bucket and date bindings

==================  ======================================================
Module              Holds
==================  ======================================================
mg_frontend         framing, tick conversion, 16-event skid queue,
                    validation, placement, error reporting
mg_regs             APB registers, counters, error log, interrupt
mg_list_engine      arbiter, in-flight link scoreboard, seven-stage list
                    pipeline with forwarding
mg_node_store       next, prev and info arrays with SECDED
mg_slot_table       head, tail and count of every list with SECDED, the two
                    checked-out list registers, occupancy bitmaps,
                    find-next-set
mg_tick_engine      now_tick tracking, TICK issue, cascades, wheel frontiers
mg_session          bucket states, bucket and date bindings, free pool
mg_emitter          due queue, drained list, prefetch queue, request
                    window, request and reply streams
mg_audit            initialization pass, fault state, rebuild sequencing
==================  ======================================================

Shared widths, opcodes, error codes, node states and the list-id map are
localparams in rtl/include/mg_defs.vh, which every unit includes after its
parameter list. Register offsets are in rtl/include/mg_regs.vh and, for
software, in sw/mg_gtd_regs.h. The top parameters are NODE_AW, the four level
widths, POOL_BITS, SESS_BITS, DATE_BITS and WIN_BITS, so the same RTL builds at
full size, at 16 nodes with four-slot levels for proofs and at a reduced node
count for layout.

Lists and nodes
---------------

Every handle owns one word in each of three node arrays.

=====  ===============================================  =======================
Array  Data                                             Width at full size
=====  ===============================================  =======================
next   handle of the next node                          16 + 6 check bits
prev   handle of the previous node                      16 + 6 check bits
info   state, list id, generation, class, order key,    48 + 7 check bits
       scrubber mark
=====  ===============================================  =======================

The key is the low 26 bits of the tick for a TIME order, the session for a DAY
order and the date for a GTD order. A node is FREE, LINKED or POPPED. A POPPED
node belongs to the emitter, which finds it by handle among its prefetch and
window entries, and it is live only while one of them holds its handle and
generation. A reply therefore frees a node without any list operation.

A list is an entry of head, tail, count and a polarity bit (16 + 16 + 17 + 1
bits and 7 check bits) in the slot table. The head's prev and the tail's next
are not meaningful, so a link at the tail writes one word of each pointer
array. There are 512 lists. The mark and the polarity belong to the scrubber
(see Audit and recovery). A LINK or MOVE gives its node the polarity of the
target list as its mark.

==========  ======  ===============================
List ids    Count   Use
==========  ======  ===============================
0-255       256     wheel level 0, one tick each
256-319     64      wheel level 1, 256 ticks each
320-383     64      wheel level 2, 16,384 ticks each
384-447     64      wheel level 3, 2^20 ticks each
448-511     64      session pool
==========  ======  ===============================

A node's info always names the physical list that holds it, and no operation
moves a group of nodes without rewriting each of them, so a cancel always
finds its list.

Every stored word uses the same extended Hamming code. The data bits sit at
the bottom of the word, then the Hamming check bits, then an overall parity
bit on top. Data bit i takes the i-th Hamming position that is not a power of
two (3, 5, 6, 7, 9 and so on), and check bit j is the parity of every data
bit whose position has bit j set. The overall parity covers the data and the
check bits. The field positions of the info word and the list entry are the
INFO_*_LSB and ENTRY_*_LSB localparams in rtl/include/mg_defs.vh.

List pipeline
-------------

The list engine issues at most one operation per cycle and never stalls. Each
RAM read and each SECDED correction has a stage of its own.

=====  ================  ======================================================
Stage  Name              Work
=====  ================  ======================================================
P0     issue             arbitration, range check against the scoreboard
P1     node read         next, prev and info of the operation's node
P2     node correct      SECDED, forwarding, MOVE destination from the key
P3     slot read         the operation's list entry
P4     slot correct      SECDED, forwarding, checked-out register of the source
P5     execute           neighbour and entry updates, expected-head check,
                         scrubber checks, due-queue push, emitter lookup,
                         walk notices, result
P6     write             node words and list entry written
=====  ================  ======================================================

The stages are spread over five modules. mg_list_pipe holds the issue mux and
the stage registers, mg_list_node_correct the node-word forwarding of P2 to
P4 and the choice of the entry to read, mg_list_entry_correct the entry
forwarding of P4 and the final values of P5, mg_list_execute the decision at
P5, and mg_list_write_record the P6 write and the retired record behind it.

==========  ================================  =================================  ======================
Operation   Requested by                      Node words written                 Entry written
==========  ================================  =================================  ======================
LINK        insert, amend, snapshot record    old tail's next, node's prev,      target list
                                              node's info
UNLINK      cancel, fill, amend, accept of    prev neighbour's next, next        node's list
            an amended request                neighbour's prev, node's info
POP         emitter                           head's info (POPPED)               drained register
MOVE        cascade                           destination tail's next, node's    destination and source
                                              prev and info                      register
TICK        tick engine                       none                               none, pushes the slot
PUSH        tick engine (close ticks)         none                               none, pushes the list
CLOSE       front end                         none                               none
ROLL        front end                         none                               none
ADVANCE     tick engine                       none                               none
SCRUB       audit (scrubber)                  all three words of the node,       walked list, corrected,
                                              corrected, with the walk's mark    polarity at the tail
CHECKOUT    emitter, cascade                  none                               register loaded
CHECKIN     emitter, cascade                  none                               RAM from register
CLEAR       audit                             all three words of the node        list emptied
==========  ================================  =================================  ======================

Each operation reads its own node's three words and one list entry, and
writes at most one word of each node array and one RAM entry. That is what the
1R1W RAMs allow. An amend needs two writes to each pointer array, so the front
end issues it as an UNLINK and a LINK in consecutive cycles, and the order
takes a new insertion sequence.

TICK, PUSH, CLOSE, ROLL and ADVANCE change only registers. Whatever they do
at P5 (the due-queue push of a TICK or PUSH) they do even when an older
operation has met an uncorrectable word, because their sequencer has already
moved on at issue. Only a TICK that meets an uncorrectable entry itself
pushes nothing, and its orders go onto the overdue list after the rebuild. A
CLOSE pushes nothing. The tick engine issues the close's list as a PUSH when
its close tick comes.

State that decides what younger operations do changes at issue. The tick
engine moves cur and the frontiers when its TICK, ADVANCE or CHECKIN is
granted, and the session manager rebinds buckets when a CLOSE or ROLL is
granted. The front end recomputes its placement every cycle from that state,
and the arbiter never grants the front end in the cycle right after such an
operation, so the placement it issues is always current. List contents
change at P6.

Forwarding
~~~~~~~~~~

Every read of a node word or list entry is corrected with the writes of all
older operations still in flight, including a write that lands at the same
clock edge as the read, because the RAMs return the old word on a collision.
We forward from two places only: the write at P6 and a one-entry record of the
write that left P6 in the previous cycle.

=================  =============================================
Stage              Writes applied
=================  =============================================
P2 (node words)    retired record, then P6
P3, P4, P5 (node)  P6
P4 (entry)         retired record, then P6
P5 (entry)         P6
=================  =============================================

An operation issued at distance d behind an older one sees that one's write at
stage 7-d, so every distance from 1 to 5 is covered and distance 6 or more is
already in the RAM. Node words are final only at P5, which is why a LINK's old
tail and an UNLINK's neighbours are chosen in execute. For example, INSERT n
at the tail t of a list followed one cycle later by CANCEL t: the cancel reads
t with no next, and at its P5 it sees the LINK's write t.next = n at P6, so it
links n behind t's previous node instead of losing it.

When a forwarded info word moves an operation's node to another list (a MOVE
or LINK of that node just ahead of an UNLINK), the operation's list becomes
the new one, and its entry is taken from the older operation's entry write,
which always wrote that list.

Expected heads
~~~~~~~~~~~~~~

Two POPs or two MOVEs on one list issue two cycles apart. The second one takes
its node from the first one's raw next pointer at P2, straight from the RAM
output with no decoder in front of the next RAM address. Every POP and MOVE
carries the head it expects, and at P5 compares it with the list's forwarded
head. On a mismatch (a cancel or amend of the head in between, or a corrected
bit in the pointer) it writes nothing and reports the real head, and its
sequencer waits for its operations in flight and continues from that head.

A few rules decide the corner cases, and the unit testbench checks them:

- A MOVE whose node had its info written by an operation issued one to three
  cycles earlier returns a mismatch, because its destination was decoded at P2
  from the older key. The cascade simply reissues it.
- A POP or MOVE checks its expected head before anything else. A mismatching
  one uses only its node's info word, which tells whether the node is still
  linked there, so it reports a mismatch even where its next word or
  destination entry is uncorrectable, and the reissued operation then finds
  the fault.
- An UNLINK from the emitter (after the accept of an amended request) only
  unlinks a LINKED node with the right generation, because the amend has
  already relinked it. It never kills an emitter entry.
- A LINK uses only its node's info word, and a POP or MOVE only its node's
  next and info words, so an error in an unused word is neither counted nor a
  fault.
- An empty list has zero head, tail and count. It keeps its polarity bit, so a
  list that runs empty during a scrubber walk still tells new nodes from
  visited ones.

Checked-out lists
~~~~~~~~~~~~~~~~~

A list that the emitter drains, or that a cascade empties, is checked out
into one of two registers in the slot table. Reads of such a list return the
register, writes go to it, and POPs and MOVEs update it through a second
write port while the MOVE's destination is written to the RAM in the same
cycle. CHECKIN writes the register back. A CLEAR of a checked-out list is
written like a CHECKIN, so it also frees the register.

A cascade's CHECKIN is granted only while its register shows an empty list
and the scoreboard holds no link to it. An insert that reached the source
after the last MOVE result therefore keeps the cascade going, and the tick
engine continues from the register's head.

Arbitration
~~~~~~~~~~~

The arbiter grants in this order:

1. During initialization, FAULT, clearing and READY only the front end's
   CLOSE and ROLL and, behind them, the audit unit. CLOSE and ROLL change
   only the session state, which the rebuild keeps.
2. The LINK half of an amend, in the cycle after its UNLINK.
3. Not the front end in the cycle after a state-changing grant.
4. Not an operation whose range check fails.
5. The first-expiry path (TICK, the emitter's CHECKOUT and first POP) ahead of
   the front end, unless the skid queue is nearly full (above 12).
6. The front end whenever its queue is above 8.
7. Otherwise the front end and background work alternate. Background order is
   emitter, tick engine.
8. The audit unit's scrubber steps take only slots that nobody else asks for.

Below the threshold an amend stream gets two slots in three, because the
background wins the contest after each LINK half. At the full event rate the
queue then rises past 8, and from there the front end has every slot it asks
for.

With an amend share a, events take (1+a)/2 of the slots and background work
keeps the rest. A sustained stream of nothing but amends at full rate takes
every slot, so ticks and drains wait until it eases, and no event is lost.

In-flight link scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~

A decision that a list is empty is taken from the occupancy bitmaps, which
see a LINK only after its P6. The scoreboard keeps the target of every LINK
and MOVE issued in the 15 cycles before the current one (a MOVE's destination
is a wildcard for its level for two cycles, until P2 finds it). A TICK that skips empty level 0 slots, an
ADVANCE that moves a frontier over an empty slot and a cascade CHECKIN carry a
range of lists, and the arbiter refuses them while the scoreboard holds a
target in that range. The find-next-set result that a TICK relies on must be
no older than eight cycles when the TICK issues, so the scoreboard covers
every link that the bitmap could have missed.

Front end
---------

Beats are framed into events and numbered. A TIME expiry becomes its tick at
ingress: T = now_tick + ceil((expiry_ns - edge_ns) / 10^6), where edge_ns =
now_tick * 10^6 comes from the tick engine. The division is a multiply by the
constant ceil(2^54 / 15625) applied to the offset shifted right by 6, in
16-bit partial products over an eight-stage pipeline. It is exact for every
offset below 2^48 ns (about 78 hours). A larger future offset is rejected as
PAST_HORIZON and a larger past one as ELAPSED, which is wrong only when cur
is more than about three horizons away from now_tick.

Events then wait in the skid queue (14 entries, a head register and the
operation register make 16). Two placement blocks run every cycle, one for
the event in the operation register and one for the event behind it, so a
new operation can be offered every cycle. Placement reads the current cur,
frontiers and bindings, and the errors that depend on that state are found
there. A rejected event is dropped without a list slot. The front end keeps
the log fields of its events in flight and turns their results (HANDLE_LIVE,
stale, fault) into log entries and counts. An event issues at least 11 cycles
after its last beat.

Tick T goes to level 0 slot T[7:0] if T>>8 <= F0, else to level 1 slot
T[13:8] if T>>14 <= F1, else to level 2 slot T[19:14] if T>>20 <= F2, else to
level 3 slot T[25:20]. F0, F1 and F2 are the highest page (256 ticks),
superpage (2^14 ticks) and hyperpage (2^20 ticks) already cascaded into levels
0, 1 and 2.

Tick and cascade engine
-----------------------

The engine tracks now_tick = floor(time_ns / 10^6) and its edge without a
divider. Each pass of the tracker takes the largest step of m * 4^j ticks (m
from 1 to 3) that fits, in four cycles, and a single tick forward is taken two
stages early, so a normal tick edge is seen within 3 cycles. A step of up to
2^26 ticks converges in at most 57 cycles and any step in at most 93
(``dv/unit/tick``). cur moves toward
now_tick only through TICK operations. A TICK advances cur by one tick, or
over a run of empty level 0 slots found with the find-next-set, never past
now_tick or the end of the page. The list engine pushes the final slot onto
the due queue when it holds orders. A forward time step therefore expires
every skipped tick in order, and a backward step leaves cur alone.

Cascades are scheduled from the frontiers, never from an edge. Tick cur+1
needs F0 = (cur+1)>>8, F0 needs F1 = (F0+1)>>6 and F1 needs F2 = (F1+1)>>6,
and the engine works on the lowest frontier that is behind. To advance F0 to
page Q it checks out level 1 slot (Q mod 64), MOVEs each node to its level 0
slot, checks the empty entry back in and sets F0 = Q. It first waits until no
level 0 list of page Q-1 is on the due queue or checked out by the emitter, so
the level 0 slots of page Q are empty. An insert for page Q during the cascade
lands at the tail of the checked-out source, so the cascade carries it down
in sequence order. The upper cascades work the same way with 256 and 2^14
ticks of slack. An empty source slot costs an ADVANCE and no checkout, so an
empty page costs about two operations. Because F0 never runs more than one
page ahead of cur, a forward step over the whole horizon on an empty wheel
still takes one TICK and one ADVANCE per page, about 2.1 million cycles at
full size (``make test``, horizon_empty). Every
list therefore holds its nodes in insertion order, and a level 0 slot holds
its cascaded orders ahead of direct inserts, which is (tick, sequence) order.

Session and date manager
------------------------

Each bucket is OPEN or CLOSED and is bound to a pool list, and each of the 32
ring positions is bound to the pool list of one future date. A CLOSE closes
its bucket and the list engine pushes the bucket's list onto the due queue. A
ROLL makes the ring head's list the list of the bucket it names, binds every
other closed bucket and the freed ring position to fresh lists, and opens
every bucket, all in the cycle it is granted. This is the constant-time
splice. The closed buckets take their fresh lists from the free FIFO in
bucket order, bucket k reading entry head+r where r is the number of closed
buckets below k, so no search is needed. A drained pool list comes back to
the free FIFO, often before the next ROLL, which is harmless because nothing
is filed in a closed bucket.

Expiry emitter
--------------

The due queue is a FIFO of list ids in the order they became due, with room
for every pool list so that a CLOSE never waits. A TICK may push only while
the level 0 lists on the queue, the drained one included, leave room for the
TICKs still in flight. The emitter checks out the list at its head, POPs its
nodes two cycles apart into a four-entry prefetch queue and sends a request
whenever the grant is high and the next tag is free. The request register
counts as a fifth prefetch credit, which keeps one POP every two cycles. A
sent request holds one of 32 window entries until its reply.

The list engine asks the emitter at P5 whether a POPPED node is live, and
tells it when an event kills a prefetched, committed or sent request. A
committed request (TVALID high) cannot be withdrawn, so it is marked like a
sent one. A request for an order that still has a window entry waits with
TVALID low, which happens when an amended order comes due again before the
first reply. After the accept of an amended request the emitter issues an
UNLINK in a free slot between its POPs, and the tag stays busy until then.
A drained list counts as checked out until its CHECKIN result, and a pool
list then goes back to the session manager.

Audit and recovery
------------------

After reset the audit unit issues one CLEAR per cycle for every node and list
while the arbiter grants nothing else, then reports INIT_DONE once the
pipeline is empty and the time tracker says that now_tick has converged (a
pass of the tracker found no step to take). At NODE_AW=4 the clear pass is
much shorter than the tracker's convergence after reset, so there the wait
for the tracker decides. The unit counts nodes and lists with separate
wrapping counters and runs max(2^NODE_AW, 512) CLEARs. An operation that meets an uncorrectable
word writes nothing and returns a fault result, and the audit unit puts the
block in FAULT and records the cause in FAULT_INFO.

Scrubber
~~~~~~~~

While SCRUB_EN is set, the audit unit walks the lists in list-id order with
SCRUB operations. One step is in flight at a time, and the next one issues
no earlier than SCRUB_INTERVAL cycles after it, in a slot that no other
requestor wants. The walk keeps its list, the next node to visit, the last
visited node, the number of visited nodes still in the list and the walk's
mark E. A SCRUB carries its step kind in the class field.

========  ====================  ===========================================  ==============================
Step      Node read             Checks                                       Writes
========  ====================  ===========================================  ==============================
entry     none                  entry codeword, zero head and tail when      entry, corrected
                                the count is zero
node      next node             codewords, LINKED in the walked list, prev   node words, corrected, info
                                is the last visited node (the node is the    with mark E, and the entry,
                                head when there is none)                     with polarity E at the tail
revisit   last visited node     codewords, LINKED in the walked list         as a node step
========  ====================  ===========================================  ==============================

A walk starts with an entry step, which takes E as the opposite of the list's
polarity. Every visited node gets mark E and the step at the tail writes E as
the list's polarity, so when a walk ends every node of the list carries the
list's polarity, and so does every node that a LINK or MOVE adds later. In
the next walk a node with mark E has therefore been visited and any other
node has not. At the tail the list's count must equal the number of visited
nodes.

Traffic on the walked list does not restart the walk. The pipeline gives the
audit unit a notice at P5 for every UNLINK of a LINKED node (its list, mark,
prev and next, and whether it was head or tail) and for every CHECKOUT, and
the walk is corrected in place.

- A visited node leaves. The visited count drops by one. When it was the last
  visited node, its prev takes that place (nobody, when it was the head).
- The unvisited next node leaves. The walk goes on with that node's next. When
  it was the tail, the walk revisits its last visited node, or takes an entry
  step when there is none, to see whether something was linked behind it.
- The list is checked out. The walk is skipped, not counted, and goes on with
  the next list. A POP or a MOVE out of a list always follows a CHECKOUT, so
  neither reaches a walk.

A LINK or MOVE into the walked list needs no notice. The new node is the
tail and carries the unvisited mark, and the step at the old tail sees the
new tail at P5 and goes on to it.

A step that issued before a notice moved the walk would check the wrong node
or the wrong back pointer. The audit unit therefore compares the step it
issued with the walk as it stands, and the pipeline drops a step that is no
longer the walk's next step (result STALE, nothing written or counted). The
audit unit issues it again. To keep the execute stage off the walk registers,
the audit unit registers every result and notice and applies it one cycle
later, and the request, the live check and the back pointer given to P5 all
use the walk with that last event already applied. Notices of every older
operation have therefore reached the walk by the time a step is at P5, so a
live step checks against the current walk, and its own writes reach younger
operations through the usual forwarding. A mismatch puts the block in FAULT
one cycle after the step's result.

For example, take list 5 holding A, B and C with E = 1. The step at A passes,
and the step at B is in flight when the UNLINK of B reaches P5. B is not
marked, so the walk's next node becomes C and the step at B comes back STALE.
The step at C then finds C.prev = A, which the UNLINK wrote, and C is the
tail with a count of 2, which equals the two visited nodes.

A round therefore takes one entry step per list and one node step per node,
plus one revisit or repeated step for each notice that moved the walk. A
single-bit error that a step finds is counted and written back by the step.
A double-bit error is a fault of cause 1, and a failed check or a count that
differs from the walked length is a fault of cause 2, both with source 3.
The walk stops in FAULT and starts again at list 0 after SNAP_END, after the
clear pass has set every mark and polarity to 0.

Note that the marks rely on a checked-out list coming back empty. The emitter
and the cascade check a list in only when it is empty, except at a fault, and
the clear pass follows every fault.

A rebuild runs the init pass again and then files the book's snapshot into the
emptied lists. The audit unit steps through the states below.

========  ==========================================  ====================
State     Work                                        Left on
========  ==========================================  ====================
FAULT     lists held, events rejected RECOVERING      REBUILD_REQ
CLEAR     one CLEAR per cycle, as in the init pass    pass done, pipeline
                                                      empty
READY     STATUS.REBUILD_READY, waiting for the book  SNAP_BEGIN
SNAP      snapshot records linked                     SNAP_END
========  ==========================================  ====================

The clear pass starts only once the operations that were in flight at the
fault have left the pipeline. A CLEAR of a checked-out list frees its
register, so the emitter's and the cascade's lists are released as well. The
arbiter grants only the audit unit through FAULT, CLEAR and READY. In SNAP it
grants the front end again, so the snapshot records are linked at the normal
event rate. A fault in any of these states returns to FAULT.

The audit unit gives the tick engine and the emitter a separate defer signal
(au_defer), which is high from the fault until SNAP_END. While it is high they
abandon their cascades and drains and issue nothing, and cur, now_tick, the
frontiers, DATE, the bucket states and the due queue are kept. The emitter
puts the list it was draining back at the front of the due queue, and
SNAP_BEGIN drops its prefetch queue, request register and window. When the
defer signal falls, both units restart from the frontiers and the head of the
due queue, and the deferred ticks are processed in order.

Every snapshot record is filed where its order was at the fault.

- A TIME record with T > cur is placed on the wheel like an INSERT.
- A TIME record with T <= cur rejoins its level 0 list when that list is on
  the due queue and T lies in cur's page. The due queue keeps one bit per
  level 0 slot for this (em_l0_queued). A record from an older page goes to
  the overdue list, because the list in its slot belongs to a later tick.
- A DAY record joins its bucket. A closed bucket whose list has already been
  drained and returned to the pool sends the record to the overdue list.
- A GTD record joins the list of its date, or, for the current date, the list
  of the bucket that the last ROLL named.

Records are checked like an INSERT (HANDLE_RANGE, CLASS, PAST_HORIZON,
DATE_RANGE, then HANDLE_LIVE in the pipeline), but never for ELAPSED or
SESSION_CLOSED. At SNAP_BEGIN the session manager takes one list from the free
FIFO as the overdue list. If the FIFO is empty there is none, and a record
that would need it is rejected with SNAP_MISPLACED, which is checked after
DATE_RANGE. At SNAP_END the emitter
pushes the overdue list onto the front of the due queue, which reserves an
entry for it, and later returns it to the pool like any drained pool list.
Its requests carry the overdue bit. The emitter keeps a single overdue flag
for the prefetch queue, so it checks out a list only when the queue is empty
or holds orders of the same kind (overdue or not).

For example, take a fault while tick 1,000 is on the due queue and cur is
1,003. A record for tick 1,000 is linked back into level 0 slot 232 and is
sent with that list. A record for tick 1,001, whose slot never had a list
pushed, goes to the overdue list and is sent first, with the overdue bit.

With a full snapshot at one event every two cycles, the clear pass takes about
65,600 cycles, the 65,536 records 131,072 cycles, and the drain of the
deferred expiries follows at one request every two cycles.
