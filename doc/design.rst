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

The interface specification gives what the block does at its ports and
registers. Here we explain how it does it.

Units
-----

.. code-block:: text

   s_evt --> [ mg_frontend ] --ops--+                      +--> [ mg_node_store ]
                                    |                      |     next, prev, info
   time_ns -> [ mg_tick_engine ] ---+--> [ mg_list_engine ]+
                                    |    arbiter, S0..S6   +--> [ mg_slot_table ]
   [ mg_audit ] --------------------+                      |     entries, bitmaps
                                    |                      |
   m_exp <-- [ mg_emitter ] <--ops--+-- results, due lists-+
   s_rsp -->
   APB <---> [ mg_regs ]          [ mg_session ] bucket and date bindings

==================  ======================================================
Module              Holds
==================  ======================================================
mg_frontend         input register, framing, tick conversion, 16-event
                    skid queue, validation, placement, error reporting,
                    settle pulses
mg_regs             APB registers, counters, error log, interrupt
mg_list_engine      arbiter, in-flight link scoreboard, seven-stage list
                    pipeline with the node-word decode and forwarding
mg_node_store       next, prev and info arrays with their SECDED encoders
mg_slot_table       head, tail and count of every list with SECDED, the two
                    checked-out list registers, occupancy bitmaps,
                    find-next-set
mg_tick_engine      now_tick tracking, TICK issue, cascades, wheel frontiers,
                    close queue
mg_session          bucket states, bucket and date bindings, bucket
                    history, free pool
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

Every signal of a unit starts with the unit's prefix: ``fe_`` for the front
end and its tick conversion and skid queue, ``rg_`` for the registers and
error log, ``le_`` for the list engine, ``ns_`` for the node store, ``st_`` for
the slot table and find-next-set, ``te_`` for the tick engine, ``ss_`` for the
session unit, ``em_`` for the emitter and ``au_`` for the audit unit. A signal
keeps the prefix of the unit that drives it wherever it goes, so fe_op_code
has that name inside the list pipeline too. Pipeline registers end in the
stage they belong to (``_s0`` to ``_s7``). The standard interface names at the
top (``s_evt_*``, ``m_exp_*``, ``s_rsp_*``, ``apb_*``, ``time_ns``, ``irq``)
stay as they are, as do clk and rst_n. The shared leaf cells mg_ram_1r1w,
mg_secded_enc, mg_secded_dec, mg_increment and mg_reset_sync are used by
several units and keep plain port names, like library cells.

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

The node store encodes on write but does not decode. Its read outputs are RAM
outputs, decoded and forwarded at S2 of the list engine, and they carry the
whole code words (ns_next_code and ns_prev_code of PTR_CODE_W bits,
ns_info_code of INFO_CODE_W bits). The decoders sit in mg_list_node_correct,
beside the forwarding they feed, so no decoder lies between a macro read
and a node store port and no unit boundary falls inside a decode. The slot
table decodes its own entry before its output.

List pipeline
-------------

The list engine issues at most one operation per cycle and never stalls. Each
RAM read and each SECDED correction has a stage of its own.

=====  ================  ======================================================
Stage  Name              Work
=====  ================  ======================================================
S0     issue             arbitration, range check against the scoreboard
S1     node read         next, prev and info of the operation's node
S2     node correct      SECDED decode, forwarding, MOVE destination from the
                         key
S3     slot read         the operation's list entry
S4     slot correct      SECDED, forwarding, checked-out register of the source
S5     execute           neighbour and entry updates, expected-head check,
                         scrubber checks, due-queue push, emitter lookup,
                         walk notices, result
S6     write             node words and list entry written
=====  ================  ======================================================

The stages are spread over seven modules. mg_list_issue holds the issue mux
and the chain heads of S0, mg_list_pipe the valid bits and the wiring between
the others, mg_list_stage_regs the data registers of S1 to S5,
mg_list_node_correct the decode of the node words at S2, their forwarding
from S2 to S4 and the choice of the entry to read, mg_list_entry_correct the
entry forwarding of S4 and the final values of S5, mg_list_execute the
decision at S5, and mg_list_write_record the S6 write and the retired record
behind it. A stage register carries its stage in its name, so the node of the
operation at S4 is le_node_s4.

==========  ================================  =================================  ======================
Operation   Requested by                      Node words written                 Entry written
==========  ================================  =================================  ======================
LINK        insert, amend, snapshot record    old tail's next, node's prev,      target list
                                              node's info
UNLINK      cancel, fill, amend, accept of    prev neighbour's next, next        node's list
            an amended request, insert that   neighbour's prev, node's info
            reuses a refiled order's handle
POP         emitter                           head's info (POPPED)               drained register
MOVE        cascade                           destination tail's next, node's    destination and source
                                              prev and info                      register
TICK        tick engine                       none                               none, pushes the slot
PUSH        tick engine (close ticks)         none                               none, pushes the list
CLOSE       front end                         none                               none
ROLL        front end                         none                               none
ADVANCE     tick engine                       none                               none
SCRUB       audit (scrubber)                  all three words of the node,       walked list, corrected,
                                              corrected, with the walk's mark    polarity inverted at the
                                                                                 walk's start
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
at S5 (the due-queue push of a TICK or PUSH) they do even when an older
operation has met an uncorrectable word, because their sequencer has already
moved on at issue. Only a TICK that meets an uncorrectable entry itself
pushes nothing, and its orders go onto the overdue list after the rebuild. A
CLOSE pushes nothing. The tick engine issues the close's list as a PUSH once
the close is due (see Close queue).

State that decides what younger operations do changes at issue. The tick
engine moves cur and the frontiers when its TICK, ADVANCE or CHECKIN is
granted, and the session manager rebinds buckets when a CLOSE or ROLL is
granted. The front end recomputes its placement every cycle from that state,
and the arbiter never grants the front end in the cycle right after such an
operation, so the placement it issues is always current. List contents
change at S6.

The emitter writes the node of every POP result into the prefetch queue and
compares the POP with each window and flight entry. To keep that fan-out off
le_node_s5, which would then start the worst path of the full-size
synthesis, mg_list_pipe keeps two copies for the emitter. le_em_node_s5 (the
port le_res_em_node) loads only for an emitter operation, which is the only
result the emitter reads it with. le_em_order_s4 holds the node and stored
generation of the operation at S4 and loads for every valid operation, and
the window compares it a cycle ahead of the result (see Replies). Because of
their enables synthesis cannot merge either copy back into the stage
registers.

Forwarding
~~~~~~~~~~

Every read of a node word or list entry is corrected with the writes of all
older operations still in flight, including a write that lands at the same
clock edge as the read, because the RAMs return the old word on a collision.
We forward from two places only, the write at S6 and a one-entry record of the
write that left S6 in the previous cycle.

=================  =============================================
Stage              Writes applied
=================  =============================================
S2 (node words)    retired record, then S6
S3, S4, S5 (node)  S6
S4 (entry)         retired record, then S6
S5 (entry)         S6
=================  =============================================

An operation issued at distance d behind an older one sees that one's write at
stage 7-d, so every distance from 1 to 5 is covered and distance 6 or more is
already in the RAM. Node words are final only at S5, which is why a LINK's old
tail and an UNLINK's neighbours are chosen in execute. For example, take
INSERT n at the tail t of a list followed one cycle later by CANCEL t. The
cancel reads t with no next, and at its S5 it sees the LINK's write t.next = n
at S6, so it links n behind t's previous node instead of losing it.

When a forwarded info word moves an operation's node to another list (a MOVE
or LINK of that node just ahead of an UNLINK), the operation's list becomes
the new one, and its entry is taken from the older operation's entry write,
which always wrote that list.

Expected heads
~~~~~~~~~~~~~~

Two POPs or two MOVEs on one list issue two cycles apart. The second one takes
its node from the first one's raw next pointer at S2 (the data bits of
ns_next_code), straight from the RAM output with no decoder in front of the
next RAM address. Every POP and MOVE carries the head it expects, and at S5
compares it with the list's forwarded head. On a mismatch (a cancel or amend
of the head in between, or a corrected bit in the pointer) it writes nothing
and reports the real head, and its sequencer waits for its operations in
flight and continues from that head.

A few rules decide the corner cases, and the unit testbench checks them:

- A MOVE whose node had its info written by an operation issued one to three
  cycles earlier returns a mismatch, because its destination was decoded at S2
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

1. The LINK half of an amend or of a reusing INSERT, in the cycle after its
   UNLINK.
2. During initialization, FAULT, clearing and READY only the front end's
   CLOSE and ROLL and, behind them, the audit unit. CLOSE and ROLL change
   only the session state, which the rebuild keeps.
3. Not the front end in the cycle after a state-changing grant.
4. Not an operation whose range check fails.
5. The first-expiry path (TICK, PUSH, the emitter's CHECKOUT and first POP)
   ahead of the front end, unless the skid queue is nearly full (above 12).
6. The front end whenever its queue is above 8.
7. Otherwise the front end and background work alternate. Background order is
   a guarded scrubber step (see Scrubber), emitter, tick engine.
8. Other scrubber steps take only slots that nobody else asks for.

Below the threshold an amend stream gets two slots in three, because the
background wins the contest after each LINK half. At the full event rate the
queue then rises past 8, and from there the front end has every slot it asks
for.

With an amend share a, events take (1+a)/2 of the slots and background work
keeps the rest. A sustained stream of nothing but amends at full rate takes
every slot, so ticks and drains wait until it eases, and no event is lost.

The pair lock comes first because a fault result can arrive at S5 in the
cycle of an UNLINK half's grant, from any requestor's operation or from the
scrubber. The hold then rises with the LINK half still to go. We grant it in
the first hold cycle, so the pair's event takes effect like every other
operation already issued at the fault, and the rebuild clears its lists. A
LINK held back instead would stay in the operation register for good, with
SNAP_BEGIN behind it. The hold never rises between two grants otherwise,
because no pair starts under it.

In-flight link scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~

A decision that a list is empty is taken from the occupancy bitmaps, which see
a LINK only after its S6. The scoreboard keeps the target of every LINK and
MOVE issued in the 15 cycles before the current one (a MOVE's destination is a
wildcard for its level for two cycles, until S2 finds it). A TICK that skips
empty level 0 slots, an ADVANCE that moves a frontier over an empty slot and a
cascade CHECKIN carry a range of lists, and the arbiter refuses them while the
scoreboard holds a target in that range. The find-next-set result that a TICK
relies on must be no older than eight cycles when the TICK issues, so the
scoreboard covers every link that the bitmap could have missed.

Front end
---------

Every beat of s_evt goes into a flop before any logic looks at it, because
the block's input ports leave little of the cycle (Synthesis and layout,
What is timed). In the next cycle the beat is framed, and every event or
framing error gets the next event index.
A TIME expiry, and the close time of a CLOSE, becomes its tick at ingress:
T = R + ceil((t - R * 10^6) / 10^6), where R is a recent copy of cur. The
division is a multiply by the constant ceil(2^54 / 15625) applied to the
offset shifted right by 6, in 16x8 partial products over an eight-stage
pipeline. It is exact for every offset below 2^48 ns (about 78 hours, or
4.2 horizons). A larger future offset is marked far ahead and placed as
PAST_HORIZON, and a larger past one far behind and placed as ELAPSED (a
CLOSE as late).

We convert from cur rather than from now_tick because every tick that can be
filed lies within H of cur, while now_tick can be any distance from cur. A
backward step leaves cur where it was, and after a forward step cur catches
up by at most one page per TICK, which takes millions of cycles for a large
step. For example, after time_ns steps back by 2^49 ns an INSERT for cur + 5
is 2^49 ns ahead of now_tick's edge but only 5 ms ahead of R, so it is
converted exactly and filed.

Before the first enable cur follows now_tick, so R and its edge are copies
of now_tick and its edge from the tick engine. From the enable on, the front
end rebuilds them from its registered copy of cur in rounds of 90 cycles.
The edge is 64 times R * 15625, and R * 15625 is formed bit-serially, LSB
first, as the sum of R shifted by the set bits of 15625 (0, 3, 8, 10, 11, 12
and 13) with a 3-bit carry. The source rotates rather than shifting out, so
after two passes of 45 bits it is back in place and R and its edge change in
the same cycle. R lags cur by at most 181 cycles. Placement compares the tick
with the current cur, and the far marks stay right while cur is less than
2^48 ns minus one horizon (about 3.2 horizons) ahead of R. At one page per
TICK of 8.2 cycles cur needs about 6.9 million cycles to move that far.

Events then wait in the skid queue (14 entries, a head register and the
operation register make 16). Two placement blocks run every cycle, one for
the event in the operation register and one for the event behind it, so a
new operation can be offered every cycle. Placement reads the current cur,
frontiers, bindings and bucket history, and the errors that depend on that
state are found there. A rejected event is dropped without a list slot. The
front end keeps the log fields of its events in flight and turns their
results (HANDLE_LIVE, stale, fault) into log entries and counts. An event
issues at least 12 cycles after its last beat.

================  ========================================================================
Module            Work
================  ========================================================================
mg_fe_ingress     input register, framing, event index, s0 capture
mg_tick_convert   expiry or close time to tick, eight stages
mg_skid_queue     event FIFO with a registered head
mg_fe_place       checks in error-table order, list, key and class of the op
mg_fe_results     pending operations, event and stale counts, log buffer
mg_frontend       the above, cur's edge, the operation register, occupancy, settle pulses
================  ========================================================================

Tick T goes to level 0 slot T[7:0] if T>>8 <= F0, else to level 1 slot
T[13:8] if T>>14 <= F1, else to level 2 slot T[19:14] if T>>20 <= F2, else to
level 3 slot T[25:20]. F0, F1 and F2 are the highest page (256 ticks),
superpage (2^14 ticks) and hyperpage (2^20 ticks) already cascaded into levels
0, 1 and 2.

A CLOSE is checked for PAST_HORIZON (T_c - cur >= H) and CLOSE_CLOSED. Its
operation carries the bucket in the low bits of the list, the low wheel bits
of T_c in the key, and CLASS_DAY when the close is late (T_c <= cur, close
time 0 included) or CLASS_TIME otherwise. Like the ELAPSED check, the late
flag is decided again every cycle, so it is current when the CLOSE is
granted. CLOSE and ROLL take effect in FAULT and during a rebuild as well,
because they change only state that the rebuild keeps. Only INSERT, CANCEL,
FILL and AMEND are rejected with RECOVERING there.

Settle pulses
~~~~~~~~~~~~~

The emitter holds a stale-reject until every event whose last beat came with
the reply or earlier has taken effect, so the front end tells it when that is.
fe_evt_settled pulses once for every TLAST beat, in order, after the beat's
event has taken effect, which means that its operations have passed S5 or that
it was rejected, found stale or was a framing error. The beat that ends a
framing discard has no event of its own and settles behind the framing error
before it.

Every event carries the number of TLAST beats that arrived before it. The
oldest event that has not taken effect is the head of the pending results
if any, else the event in the operation register, else the skid queue head.
Every beat counted before that event can settle, and the settle count steps
toward that limit one beat per cycle. While the oldest event is still in
conversion the limit is the count just after the last event that left the
operation register, and with nothing in flight it is the arrival count. For
example, INSERT a, a beat 1 without TLAST, its closing TLAST beat and INSERT
b arrive back to back. INSERT a issues and its beat settles about two cycles
after its result. The framing error is rejected at the operation register,
but its beat and the closing beat settle only after INSERT a has, and INSERT
b's beat waits for its own result. The front end checker keeps its own
framing and finish records and checks every pulse against them.

Tick and cascade engine
-----------------------

The engine tracks now_tick = floor(time_ns / 10^6) and its edge without a
divider. Each pass of the tracker takes the largest step of m * 4^j ticks (m
from 1 to 3) that fits, in four cycles, and a single tick forward is taken two
stages early, so a normal tick edge is seen within 3 cycles. A step of n
ticks takes about log4(n) passes. ``make unit-tick`` measures the time to
converge after a step, and the overview gives the figures (Mineola-GTD,
Measured results).

cur moves toward now_tick only through TICK operations. A TICK advances cur by
one tick, or over a run of empty level 0 slots found with the find-next-set,
and never past now_tick, the end of the page or the least waiting close
tick. The list engine pushes the final slot onto the due queue when
it holds orders. A forward time step therefore expires every skipped tick in
order, and a backward step leaves cur alone.

A TICK passes through these steps. Each one ends in a register.

==========  ======  ==========================================================
Step        Cycles  Work
==========  ======  ==========================================================
launch      1       cur behind now_tick, frontier and due queue allow it
search      2       find-next-set over level 0 from the slot of cur+1
result      1       result registered with its comparisons against the limit
select      1       target, next target, pushed flag and check range selected
offer       1+      operation held until the grant
==========  ======  ==========================================================

The limit is the now slot when now_tick lies in the page of cur+1, and the
close tick at the head of the close queue when that lies in the page. It is
kept in registers and holds still in the result cycle, so the select step only
chooses between precomputed values. cur+1, its page plus one and every
frontier plus one are kept in registers as well. In ``make unit-tick`` a
normal tick edge leads to the TICK grant 9 cycles later, and to its due push
14 cycles later.

The grant of the list engine only selects. In the grant cycle cur, the
frontiers, the operation valid and the launch flags (cur behind now_tick, a
level 0 cascade needed) take values computed before. The TICK sequencer, the
cascade and the close queue see a registered copy of the grant one cycle
later, and launch their next step from there. The list engine's results and
the emitter's level 0 flags are registered on entry too. So a sequencer never
loads an operation in the cycle of a grant, and the engine is granted at most
every other cycle. The cascade decides its next MOVE from the counts as they
stand after the grant it takes in, so MOVEs on one source still issue two
cycles apart.

Close queue
~~~~~~~~~~~

Every FE CLOSE that issues is entered in mg_close_queue with the list its
bucket is bound to and its close tick. The queue is kept sorted by close tick,
with equal ticks in stream order, so its head is always the close that
becomes due first. A late CLOSE (class DAY on the issue bus) is entered with
cur as its tick. It goes behind every close that is already due, whose tick
is cur, and ahead of every close that still waits, so it is due at once and
holds nothing back. It never counts as a waiting close.

The front end places a CLOSE against cur and the arbiter grants neither a
TICK in that cycle nor the front end in the next, so the queue reads cur and
the bucket binding one cycle after the issue and still sees the values the
CLOSE was placed against. cur never passes the head's tick, so every tick in
the queue lies in [cur, cur + H) and WHEEL_BITS + 1 bits of it are enough.
The queue rebuilds bit WHEEL_BITS from cur when the low bits of T_c are at or
below those of cur. Two ticks in that range are ordered by the sign of their
difference in WHEEL_BITS + 1 bits, which needs only a WHEEL_BITS compare of
the low bits per entry.

An insert passes through these steps.

==========  ======  ==========================================================
Step        Cycles  Work
==========  ======  ==========================================================
take        1       new tick compared with every entry at once (for a late
                    CLOSE, each entry's tick with cur), result registered
shift       1       every entry the new one goes ahead of moves back one
                    place, and the new entry fills the gap
head        2       head copy, then its due, clip and slot flags
==========  ======  ==========================================================

A PUSH grant pops the head in any of these cycles. In the take cycle the
registered vector moves up with the entries, and in the shift cycle the pop
and the insert are applied together. In the block a pop never falls in the
take cycle, because the take follows the CLOSE's grant by one cycle as the
pop follows the PUSH's, and the arbiter grants one operation a cycle. The
tick unit bench drives that case all the same. The front end cannot issue a
second CLOSE before the shift, so one insert is in flight at a time.

The head decides what the engine may do.

- While the head is due (its tick reached by cur), no TICK is launched or
  loaded, and the engine issues a PUSH of the head list ahead of any cascade
  operation.
- While the head waits, every TICK stops at its close tick when that lies in
  the page.
- A TICK offered in the cycle after a CLOSE issued is withdrawn, because its
  target may pass the new close tick. For the four cycles after a take or a
  pop the head flags are not current, which covers the insert in flight, so
  no TICK or PUSH is loaded then.

A list is in the queue only while it is bound to a closed bucket or unbound
after a ROLL, and the ring always holds 2^DATE_BITS lists, so at most
2^POOL_BITS - 2^DATE_BITS closes (32 at full size, 4 at the small size) are
queued, and the queue has that many entries. No close is ever made due early
to free an entry, and the tick checker asserts that an insert never finds the
queue full. The queue is cleared only by reset, so it is kept through a defer
and a rebuild, and after SNAP_END the kept closes are served by the same
rule.

For example, with cur at 1,000, now_tick at 2,000, a CLOSE for 1,950 and
orders at 1,001, 1,500, 1,949, 1,950, 1,951 and 1,990, the TICKs push the
slots of 1,001, 1,500, 1,949 and 1,950 and stop there, the PUSH follows, and
the TICKs then push 1,951 and 1,990. Had a CLOSE for 1,200 come after the one
for 1,950, it would have gone to the head, and its PUSH would have followed
the slot of 1,200 with the rest unchanged. A CLOSE with close time 0 would
have gone ahead of both and been pushed at once, with cur still at 1,000.

In ``make unit-tick`` a late CLOSE's PUSH is granted 6 cycles after the
issue when the list engine is idle.

Cascades
~~~~~~~~

Cascades are scheduled from the frontiers, never from an edge. Tick cur+1
needs F0 = (cur+1)>>8, F0 needs F1 = (F0+1)>>6 and F1 needs F2 = (F1+1)>>6,
and the engine works on the lowest frontier that is behind. To advance F0 to
page Q it checks out level 1 slot (Q mod 64), MOVEs each node to its level 0
slot, checks the empty entry back in and sets F0 = Q. It first waits until no
level 0 list of page Q-1 is on the due queue or checked out by the emitter, so
the level 0 slots of page Q are empty. An insert for page Q during the cascade
lands at the tail of the checked-out source, so the cascade carries it down
in sequence order. An empty source slot costs an ADVANCE and no checkout.
Every list therefore holds its nodes in insertion order, and a level 0 slot
holds its cascaded orders ahead of direct inserts, which is (tick, sequence)
order.

The cascade into page Q starts after the TICK of the last tick of page Q-1,
so at the real rate it has one tick (600,000 cycles at 600 MHz) before the
first tick of page Q. The cascade from level 2 into level 1 starts when F0
reaches the last page of a level 1 period, 256 ticks ahead of its first tick,
and the one from level 3 into level 2 starts 2^14 ticks ahead. A cascade moves
one order every two cycles when it has the list engine to itself, so the last
cascade before a boundary could move all 65,536 orders in about 131,000
cycles, well inside the tick, once the lists of the page's last tick have been
sent. ``make unit-tick`` runs each boundary at the real rate with 4,000 orders
for the boundary page in the upper slot, idle and under full-rate traffic (an
event every two cycles, inserts 30 to 3,000 ticks ahead, about 4,000 more
orders resting). The first TICK of a page, of a level 1 period and of a level
2 period is granted 8 cycles after the edge in every case, and the cascades
end this many cycles after the edge of the tick that starts them.

=======================  ==========  ======  ====================
Cascade                  Slack       Idle    Full-rate traffic
=======================  ==========  ======  ====================
level 1 into level 0     1 tick      8,028   12,882 to 13,194
level 2 into level 1     256 ticks   8,034   27,021 and 205,422
level 3 into level 2     2^14 ticks  8,040   27,013
=======================  ==========  ======  ====================

Under traffic the longer upper cascades come from inserts that land in the
checked-out source while it drains, and they have 256 or 2^14 ticks of slack.
A stream that files new orders into the page being cascaded at one every two
cycles would keep that cascade from ending, because it moves orders no faster.

While a TICK that should end its page (now_tick lies beyond it) is searching,
the engine already checks the level 1 source of the next page and holds the
result until that TICK is granted and the level 0 lists allow the cascade.
Because F0 never runs more than one page ahead of cur, a forward step over
the whole horizon on an empty wheel still takes one TICK and one ADVANCE per
page, 8.2 cycles per page in ``make unit-tick``.

Session and date manager
------------------------

Each bucket is OPEN or CLOSED and is bound to a pool list, and each of the 32
ring positions is bound to the pool list of one future date. A CLOSE closes
its bucket when it is granted, and the close queue of the tick engine takes
the bucket's list one cycle later, before any ROLL can rebind it. A ROLL
makes the ring head's list the list of the bucket it names, binds every other
closed bucket and the freed ring position to fresh lists, and opens every
bucket, all in the cycle it is granted. This is the constant-time splice. The closed buckets take their
fresh lists from the free FIFO in bucket order, bucket k reading entry
head+r where r is the number of closed buckets below k, so no search is
needed. A drained pool list comes back to the free FIFO, often before the
next ROLL, which is harmless because nothing is filed in a closed bucket.

Both operations carry the bucket in the low bits of the list. A ROLL carries
its date in the key and a CLOSE its close tick, which only the tick engine
reads.

Bucket history
~~~~~~~~~~~~~~

A snapshot record of a DAY or GTD order names a bucket and a date, and it
must go back to the list that held the order at the fault. The session
manager keeps what that takes, per bucket and in flops.

==================  ======================================================
Field               Content
==================  ======================================================
reopen age, valid   D minus the date of the ROLL that last reopened the
                    bucket, valid bit clear after reset
previous list       the list the bucket held before that ROLL
previous age        D minus that list's own reopen date, with its own
                    valid bit
previous valid      set at the ROLL unless the list had already come back,
                    cleared when em_pool_ret returns the list
==================  ======================================================

The dates are kept as ages because the placement compares distances back
from D. Once a bucket has reopened only a ROLL moves D, since DATE can be
written only before the first enable, so a ROLL clears the age of every
bucket it reopens and adds one to every other age. The placement compares
the record's distance back with the ages of all buckets at once and then
selects the record's bucket, which keeps the session field off the wide
muxes.

A ROLL reopens every closed bucket, so all of them update their history in
that cycle. A DAY record carries the date its order was filed on, and a GTD
record for a date at or before D carries the bucket that the ROLL of that
date named. Dates are compared by their distance back from D modulo 2^16,
and a date up to 2^15 back counts as at or before D. mg_fe_place files such
a record as follows.

1. From the bucket's reopen date on (or always, before the first reopening)
   the record joins the current list. That list waits on the tick engine or
   the due queue when the bucket is closed, and once it has come back the
   record goes to the overdue list.
2. An older record joins the previous list while it is valid and the record
   dates from that list's own reopening on.
3. Anything else goes to the overdue list.

A DAY record dated after D, and a GTD record at or before D when no ROLL
has happened since reset, are rejected with DATE_RANGE.

For example, bucket 3 holds yesterday's DAY orders when CLOSE 3 and ROLL
arrive, and the block faults while the closed list is still draining. The
reopened bucket 3 has a fresh list and the reopen date D, and the draining
list is its previous list. Yesterday's records carry date D-1, so they go
back to the draining list and are requested with it instead of a day late.
Once that list has come back, such a record goes to the overdue list.

Registers
---------

mg_regs is an APB3 slave with one wait state on every transfer. Every APB
input goes into a flop each cycle, and the first access cycle is decoded from
the flopped setup phase, because APB always follows a setup with its access.
A write therefore takes effect at the end of the first access cycle, as if it
had been decoded from the ports, and the ports reach nothing but flops.

A read is decoded in the first access cycle from the flopped address, and the
read mux output and the unmapped-address error are registered into apb_prdata
and apb_pslverr for the second access cycle. apb_pready is a flop set by the
first access cycle, so every APB output leaves a flop and the mux has a whole
cycle. Driven straight to the port, the mux would get only what the clock
insertion delay and the output delay leave of the cycle, which is not enough
after clock tree synthesis. IRQ_STATUS is read as it is in the first access
cycle, which is the value irq is registered from in the same cycle, so in the
second access cycle software never sees irq disagree with the status it reads.
A write of IRQ_STATUS clears its bits at the end of the first access cycle, so
the next read already sees them clear.

The counter increments and COUNTER_CLEAR are registered ahead of the 32-bit
adders. A count therefore lands one cycle late. The counters clear at the end
of the cycle after the first access cycle of the write, and the next read
samples three cycles after that access cycle at the earliest, so no read can
see a counter that is about to clear. DATE goes to the session manager at
the end of the first access cycle, and only before the first enable.

The error log is a 16-entry FIFO fed by the front end's log buffer, and a
write of ERRLOG_POP removes its head. The log buffer registers its rejects,
which come late from S5, and writes them a cycle later in the same order.
Its room check counts the registered entries as well.

Expiry emitter
--------------

The emitter turns due lists into requests. mg_drain checks out the list at
the head of the due queue and POPs its nodes into the prefetch queue, the
request register in mg_emitter offers the head of that queue on m_exp, and
mg_window holds every sent request until its reply.

==============  ==========================================================
Module          Holds
==============  ==========================================================
mg_emitter      request register and tag count, retirement, reply and
                event-arrival registers, counter pulses
mg_drain        drained-list sequencer, list operation register, POPs in
                flight, prefetch credits
mg_due_queue    FIFO of due list ids, level 0 occupancy by slot
mg_prefetch     four popped orders, oldest first
mg_window       one entry per tag, held stale-rejects
==============  ==========================================================

Draining a list
~~~~~~~~~~~~~~~

The sequencer checks out the head of the due queue, POPs the list's nodes two
cycles apart and checks the list back in when a restart finds it empty. The
first POP is loaded straight from the CHECKOUT result, before its count has
been looked at, so the first request of an idle block follows its due push
within 14 cycles (``make unit-emitter``). A POP on an empty list only
returns a mismatch, and the restart that follows loads the CHECKIN. Every later POP is chained, which
means the list engine takes its node from the raw next pointer of the POP
before it. The sequencer counts the POPs it still expects from the list's
count and restarts from the reported head after a mismatch or once the count
is used up.

The prefetch queue has four entries and the request register counts as a
fifth credit. A POP is loaded only while POPs in flight, prefetched orders and
the request register leave a credit, which is enough for one POP every two
cycles at one grant in two. The queue keeps a popped order's stored key, and
the full request key (the tick from cur and the stored low bits) is made on
the way to the request register.

A grant or a result reaches a register in the emitter through a select only,
because both arrive late in the cycle. The next operation is chosen from
registers while the current one waits for its grant, as if the current one
were granted in this cycle. After a POP the next choice is never a POP, which
keeps two POPs at least two cycles apart. The result status comes last, so it
only sets flags (a mismatch, a fault, whether a prefetch entry is kept). A
restart is decided one cycle after the result that calls for it.

Requests
~~~~~~~~

TVALID rises once the next tag is free and no window entry holds the same
order, which happens when an amended order comes due again before the first
reply. A request is committed from the cycle TVALID rises. TVALID and TDATA
then stay until the handshake, whatever happens to the order.

The list engine asks the emitter at S5 whether a POPPED node is live, and
tells it when an event kills a prefetched, committed or sent request.

==========================  =============================================
Request when killed         Effect
==========================  =============================================
prefetched or waiting       dropped and counted in CNT_DROPPED
committed or sent           marked killed or amended, still sent
==========================  =============================================

A kill arrives late in the cycle, and its node compare must stay off the
load enables of the request register and off the window check that decides
TVALID. The register therefore loads a valid prefetch head whether or not the
kill drops it in the same cycle, and the drop only keeps the full flag and
TVALID low. A request dropped from the register itself frees it one cycle
later, so a drop there costs one idle cycle. The same holds for the gone
copies that a LINK drops (see Replies). The gone mark of a POP result is
also registered before it lands on its prefetch entry, and until then the
lookups read it from that register.

After the accept of an amended request the emitter issues an UNLINK between
its POPs, and the tag stays busy through the cycle of that grant. While a
CHECKOUT is open no UNLINK is loaded, which keeps the operation register free
for the first POP.

Retirement
~~~~~~~~~~

The due queue has a retire, a read and a write pointer. A list checked out at
the read pointer keeps its entry until it retires, so a fault can still put
it back.

==================  ======================================================
Entries             Lists
==================  ======================================================
retire to read      checked out, being drained, or with orders that wait
                    uncommitted in the prefetch queue or request register
read to write       waiting to be checked out
==================  ======================================================

Every prefetch entry and the request register carry the due-queue index of
their list. The oldest list retires once its CHECKIN result is back and none
of its orders waits uncommitted, one list per cycle and in queue order, so
an empty list behind a stalled one waits for it. A pool list returns to the
session manager when it retires. The level 0 count that limits TICK pushes,
em_l0_pending that holds back cascades and em_l0_queued that snapshot
records use all cover the unretired lists, so no cascade refills a level 0
slot whose list a fault could still put back. LEVELS shows the same count
(em_due_unretired, retire to write pointer), so it reads 0 only once every
due list has retired. The queue has 128 entries, enough for all 64 pool lists,
the overdue list and at most 63 level 0 lists (DUE_L0_LIMIT), so the count
fits the eight bits of LEVELS 15:8.

Nothing retires while au_defer is high, and every cycle of it sets the read
pointer back to the retire pointer. For example, take a CLOSE whose four DAY
orders are all popped while TREADY is low. The first one is committed and the
other three wait. A double-bit error raises FAULT, SNAP_BEGIN drops the three,
and the list is back at the front of the due queue, still bound to its bucket,
so the snapshot records join it and are sent first after SNAP_END. Likewise,
orders for ticks 10, 11 and 12 that wait in the prefetch queue leave in that
order after a rebuild even when the snapshot lists them the other way round,
because each joins its own level 0 list again. At SNAP_END the overdue list
goes in front of the retire pointer.

Replies
~~~~~~~

A reply is registered before it is matched against its window entry. An
accept closes the entry at once. A stale-reject may close it only after every
event whose last beat came in the reply's handshake cycle or earlier has
taken effect, so that a CANCEL, FILL or AMEND the book executed before it
answered still finds the order live. The emitter counts TLAST beats of
s_evt (registered, one cycle late) and settle pulses from the front end
(fe_evt_settled), both modulo 2^EVT_COUNT_W. A stale-reject stores the beat
count as its target in a FIFO of held replies and closes once the settle count
has reached it, one per cycle. With nothing held and every beat settled it
closes at once.

For example, an AMEND that waits behind 15 queued events while its
stale-reject arrives in the cycle of its last beat is applied first, marks the
window entry amended and refiles the order. The stale-reject then closes the
entry without an UNLINK, and the order stays filed under its new expiry. A
held entry stays live for the liveness lookup of the events ahead of the
reply, and a second reply for its tag is a protocol error. An event whose last
beat came after the reply must find the order gone, but its operation can
reach S5 before the events ahead of it have settled. Each held entry therefore
keeps its target as well, and the window follows the arrival count of every
front-end grant down to S4 (the pipeline never stalls, so that is four cycles
after the grant). There it compares the count with the target of every held
entry and registers the result, and the lookup at S5 ignores the held entries
that the operation comes after. For example, the second request of an amended
order is stale-rejected while 15 AMENDs ahead of it still wait, and the book
reuses the handle in the next event. The INSERT reaches S5 right behind the
last AMEND, a few cycles before the settle pulses release the stale-reject,
and links the handle. SNAP_BEGIN empties the FIFO with the window.

An accept of an amended entry deletes the order at the book, but its refiled
copy can already have been popped, or be popped before the UNLINK that the
accept starts reaches S5. That second request is still sent and answered
with stale-reject. So that an INSERT behind the accept can reuse the handle,
every copy of the order is marked gone and left out of the liveness lookup.
The window registers the accept and then compares it with the prefetch
queue, the request register and its own open entries. A POP result that
writes the prefetch queue later is compared with the accepted entries whose
UNLINK still waits and with the UNLINKs granted in the last four cycles. A
granted UNLINK frees its tag, and with every tag outstanding the next
request is bound to that entry two cycles later, well before an older POP
comes back. The window therefore keeps the handle and generation of each
granted UNLINK in a record of its own that follows it down the pipeline.

The POP's status and generation come late in its S5 cycle, so the window
compares the POP a cycle earlier. It compares le_em_order_s4 with every
entry and with each flight record as that record will stand one cycle later,
and registers the matches. At S5 the gone mark is the OR of those matches
ANDed with the unlink and flight valid flags of that cycle, and it goes to
the prefetch queue's late-gone flag (em_pf_late_gone) beside the POP's
write. An entry that is bound between S4 and S5 needs no correction, because
the bind clears its unlink flag. For example, if h=7 waits for its UNLINK in
entry 2 when its refiled copy is at S4, the match bit of entry 2 is set and
the mark is raised at S5. If that UNLINK is granted in the cycle between,
the unlink flag of entry 2 is clear at S5, and the match bit of flight
record 1 raises the mark instead.

This relies on a POP that succeeds reporting the node and generation it had at
S4. The pipeline never stalls, so the node is the same. The generation could
differ only if an operation ahead of the POP linked the node anew into the
list being popped. The list engine would not refuse such a LINK, because it
runs before the POP and can find the node FREE or POPPED (the LINK half of an
AMEND after its UNLINK half, for example). What rules it out is that no LINK
is placed in a list that the emitter has checked out. A TIME order for a tick
at or before cur is refused with ELAPSED, and the level 0 cascade and its
ADVANCE wait while em_l0_pending is high. A DAY order is placed only in an
open bucket, and snapshot records are linked only while au_defer holds the
emitter back. A CLEAR pass starts only on an empty pipeline and keeps the
emitter held, so no POP meets a CLEAR. A POP that succeeds therefore has the
same node and generation at S4 and S5. The emitter checker asserts the rule in
every simulation (pop_order_from_s4), and the emitter proofs assume it.

The second request is allowed only while the handle has not been linked
again, because it names an order that no longer rests in the block. A LINK
of an INSERT asks the emitter at S5 whether the POPPED node is live, and
that same lookup drops every copy of the handle that is marked gone and
still uncommitted, in the prefetch queue or in the request register with
TVALID low. Such a drop is not counted in CNT_DROPPED, which counts only
CANCEL, FILL and AMEND. A copy whose TVALID rose before the LINK reached S5
is sent as usual.

For example, the first request of h=400 is accepted while the refiled order
waits in the prefetch queue, and the book sends an INSERT of h=400 with a new
generation two cycles later. The INSERT finds the node popped and no live
request for it, so the order is filed. The second request of the old
generation leaves if it commits before the INSERT reaches S5, which is the
usual case. With all 32 tags outstanding it waits for a tag instead, and the
LINK drops it.

The refiled order can also still be linked when the INSERT comes, because
the emitter's UNLINK waits for the drain's operation register and for a slot
that the front end leaves free. Above the urgent level the front end takes
every slot, so the wait has no bound. We therefore let the INSERT remove the
old order itself. The window answers a lookup by the handle at the head of
the skid queue with the entry whose UNLINK still waits, and an INSERT that
hits goes out as a pair, like an AMEND. Its UNLINK half carries the entry's
generation and removes the order if it is still linked with it, and is
stale otherwise. Its LINK half is an ordinary INSERT, so a handle that is
really live is still refused with HANDLE_LIVE. The UNLINK half is neither
counted nor logged unless it meets an uncorrectable word, and the emitter's
own UNLINK, whenever it is granted, finds a FREE node or a new generation and
does nothing. The accept comes no later than the INSERT's last beat and the
window has it two cycles later, long before the INSERT reaches the queue
head. Once the pair's UNLINK is granted the window leaves the entry out of
the lookup, so a handle matches at most one entry.

For example, the first request of h=500 is accepted while its refiled copy
is linked under a far tick and a stream of AMENDs holds the skid queue above
the urgent level. The INSERT of h=500 with a new generation goes out as
UNLINK of the old generation and LINK of the new one, and a CANCEL right
behind it removes the new order. The emitter's UNLINK, granted once the
queue has drained, finds the node FREE and changes nothing.

Audit and recovery
------------------

After reset the audit unit issues one CLEAR per cycle for every node and list
while the arbiter grants nothing else, then reports INIT_DONE once the
pipeline is empty and the time tracker says that now_tick has converged (a
pass of the tracker found no step to take). The unit counts nodes and lists
with separate wrapping counters and runs max(2^NODE_AW, 512) CLEARs. At
NODE_AW=4 the clear pass is much shorter than the tracker's convergence after
reset, so there the wait for the tracker decides. An operation that meets an
uncorrectable word writes nothing and returns a fault result, and the audit
unit puts the block in FAULT and records the cause in FAULT_INFO.

Scrubber
~~~~~~~~

While SCRUB_EN is set, the audit unit walks the lists in list-id order with
SCRUB operations. It starts after INIT_DONE, and a pass from list 0 to list
511 is a round. One step is in flight at a time, and the spacing of steps is
given in the Scrubber section of the interface specification. A step takes a
slot that no other requestor wants. Once its request has been up for
SCRUB_GUARD cycles it is guarded, and rule 7 of Arbitration treats it as
background work ahead of the emitter and the tick engine. The guard is needed
because a drain or a cascade beside full-rate events can take every
background slot for as long as the traffic lasts.

Clearing SCRUB_EN only stops new steps. The walk keeps taking results,
notices and handovers and resumes where it stopped when SCRUB_EN is set
again. We never restart a partly walked list, because its visited nodes
already carry the new mark and would look like repeated nodes.

The walk keeps its list, its step kind, its mark E, the next node to visit,
the last visited node, the walk count and the first node linked since the
walk started (the first new node). A SCRUB carries its step kind in the class
field.

=====  =========  ============================================  ==============================
Step   Node read  Checks                                        Writes
=====  =========  ============================================  ==============================
start  none       entry codeword, zero head and tail when the   entry, corrected, with its
                  count is zero                                 polarity inverted
node   next node  codewords, LINKED in the walked list, mark    node words, corrected, info
                  not yet E, prev is the last visited node      with mark E, entry corrected
                  (the node is the head when there is none),
                  the count when the walk ends here
end    none       entry codeword, the count, zero head and      entry, corrected
                  tail when the count is zero
=====  =========  ============================================  ==============================

The walk of a list begins when the walk moves to it, and the result of its
start step at S5 starts it. The start step inverts the list's polarity and
takes the new polarity as E. Its result sets the walk count to 0, the first
new node and the last visited node to none and the next node to the list's
head, so the walk drops every notice of the list that reached S5 before it,
except a CHECKOUT (see below). The nodes in the list at that point are the
old nodes, and all of them carry the old polarity. The last walk of the list
either left each of its nodes with its mark or handed the list over, and then
the list came back empty. Every node linked since took the list's polarity.

A LINK or MOVE that reaches S5 after the start step takes the new polarity as
its mark, as it always does, so a node linked behind the walk is born with
mark E and the LINK itself does not change. Every append goes to the tail, so
during a walk the list reads, from the head, the visited nodes, the old nodes
still to visit and then the new nodes in link order. The walk ends where the
old nodes end, at the tail or at the node in front of the first new node.

The walk count is the number of nodes in the list that carry E. A passing
node step adds one, and so does every LINK or MOVE that links its node into
the walked list, which the list engine reports with an append notice at S5.
The audit unit keeps the node of the first such append as the first new
node. When the walk ends, every node of the list carries E, so the list's
count must equal the walk count. Nodes linked behind the walk are counted but
not visited, and the next round visits them.

Traffic on the walked list never restarts the walk. The list engine gives
the audit unit a notice at S5 for every LINK or MOVE that links its node
(list and node), for every UNLINK that removes its node (list, node, mark,
prev and next, and whether it was the head or the tail) and for every
CHECKOUT. An UNLINK that finds its node with another generation, a LINK
refused with HANDLE_LIVE and a MOVE with a mismatching head change no list,
so they give no notice. The walk is corrected in place.

- A LINK or MOVE appends to the walked list. The walk count rises by one, and
  the node becomes the first new node when there is none.
- A node with mark E leaves. The walk count drops by one. When it was the last
  visited node, its prev takes that place (none, when it was the head).
  When it was the first new node, its next takes that place (none, when it
  was the tail).
- The old node that the walk visits next leaves. The walk goes on with that
  node's next. When the node was the tail or its next is the first new node,
  no old node is left, and the walk takes an end step, which checks the
  list's count against the walk count.
- The list is checked out. The walk hands the list over (see below).

A POP, or a MOVE out of a list, always follows a CHECKOUT, so neither reaches
a walk that is still running.

A step that issued before a notice moved the walk would check the wrong node
or the wrong back pointer. The audit unit keeps the list, step kind, node and
back pointer of the step in flight, and the step is live while those four
match the walk. An append changes none of them, so a node linked behind the
walk never holds the walk up. The pipeline drops a step that is no longer
live (result STALE, nothing written or counted), and the audit unit issues
the walk's next step again. The back pointer that S5 checks is the one the
step issued with, which the live check keeps equal to the walk's.

To keep the execute stage off the walk registers, the audit unit registers
every result and notice and applies it one cycle later. The request, the live
check and the walk count and first new node given to S5 all use the walk with
that last event already applied. Only one operation is at S5 in a cycle, so
the walk takes results and notices in exactly the order of S5, and every
notice of an older operation has reached the walk when a step is at S5. A
node step ends the walk when its node is the tail or its next pointer names
the first new node, and the list's count must then be the walk count plus
one. Every check is made at the step's S5, so a failed check is a fault
result at S5 like a double-bit error. The step writes nothing, and the block
goes to FAULT with the cause of a mismatch. A STALE or SKIP step uses none of
the words it read, so it neither counts nor reports an error in them. The
step issued again reads them.

For example, take list 5 holding A, B and C with polarity 0. The start step
sets the polarity to 1, so E = 1. The step at A passes, which makes the walk
count 1. An INSERT links D behind C with mark 1, so the count is 2 and D is
the first new node. The step at B is in flight when the UNLINK of B reaches S5.
B has mark 0 and is the walk's next node, so the walk goes on with C and the
step at B comes back STALE. The step at C then finds C.prev = A, which the
UNLINK wrote, and reads C.next = D. The walk ends there with a walk count of
3 (A, C and D), which equals the list's count.

A list that a drain or a cascade checks out is handed over. A CHECKOUT notice
ends the walk from the moment the walk moves to the list, also before its
start step's result, and a start step that finds the list checked out comes
back SKIP. Either way the walk goes on with the next list, a start step still
in flight comes back STALE, and CNT_SCRUB_LISTS counts the handed-over list
as finished for the round without a count check. We do not wait for the
CHECKIN, because a drain that the book does not grant, or a cascade whose
page keeps receiving inserts, can keep a list checked out for as long as that
traffic lasts. The nodes of a handed-over list leave it by POP or MOVE. A
cascade moves them to lower list ids, which the next round walks. Note that
the marks rely on a checked-out list coming back empty. The emitter and the
cascade check a list in only when it is empty, except at a fault, and the
clear pass follows every fault.

We charge every step after the start step to an old node. A passing step is
charged to the node it visits. A stale step is charged to the old node whose
UNLINK moved the walk, or, when a CHECKOUT ended the walk, to the node it was
aimed at, which the walk then never visits. An end step is charged to the old
node whose UNLINK left no old node to visit, which the walk never visited
either. A node leaves its list at most once during a walk, so no old node is
charged more than twice, and the walk of a list that held N nodes at its
start takes at most 2N + 1 steps. New nodes are never charged, however fast
they arrive. Over a round the old nodes of all walks add up to at most
2^NODE_AW, unless an INSERT or AMEND files an order on a handle that the
round has already met into a list whose walk has not started yet. Cascades
move nodes only to lower list ids, so they never do that. The bound on a
round that follows from this is given in the Scrubber section of the
interface specification.

The rules above give the following in the corner cases.

=====================================  ==================================================
Case                                   Walk
=====================================  ==================================================
a drain empties the walked list and    The drain's CHECKOUT hands the list over. It comes
it is refilled                         back empty with polarity E, so the nodes that
                                       refill it carry E and are old nodes to the next
                                       round.
a cascade checks the list out 1 or 2   The CHECKOUT notice reaches the walk ahead of the
cycles ahead of its start step         start step's result and hands the list over, so
                                       the start step comes back STALE.
cancels empty the walked list and      Each old node that leaves moves the walk on. After
inserts refill it                      the UNLINK of the last one, as tail or in front of
                                       the first new node, the end step finds a count
                                       (the new nodes) equal to the walk count.
UNLINK of the last visited node        Its prev becomes the last visited node and the
                                       walk count drops by one. A step in flight carries
                                       the old back pointer, comes back STALE and is
                                       issued again.
UNLINK of the node a step is aimed at  The walk goes on with its next, or takes an end
                                       step when no old node is left. The step comes
                                       back STALE.
AMEND of the walked node               Its UNLINK half acts as above. Its LINK half is an
                                       append. Into the walked list the node is new.
                                       Into a list already walked in this round it takes
                                       that list's polarity like any LINK. Into a list
                                       whose walk has not started it is met again there.
CLOSE or ROLL on the walked session    Both change only bindings, never nodes or
list                                   entries, so the walk goes on. A closed list is
                                       handed over when its drain checks it out. A ROLL
                                       only changes which events append to the list.
SCRUB_EN cleared mid-walk              A step in flight finishes. The walk keeps its
                                       place and takes notices, and goes on with its next
                                       step when SCRUB_EN is set again.
fault and rebuild mid-walk             The walk stops in FAULT and has no step in flight
                                       any more, so a step still in the pipeline comes
                                       back STALE and writes nothing. The clear pass sets
                                       every mark and polarity to 0, and the next round
                                       starts at list 0 after SNAP_END. Lists finished
                                       before the fault stay counted.
single-bit error in the walked node    The step checks the corrected words, the mark
                                       included, counts the error and writes the words
                                       back. An error in the next pointer of the last
                                       old node is corrected before it is compared with
                                       the first new node.
=====================================  ==================================================

A LINK and a step are never at S5 in the same cycle, and their order at S5
decides. Take a LINK of node b behind the tail t of the walked list.

==========================  ======================================================
Issue order                 Outcome
==========================  ======================================================
LINK 6 or more cycles       As below, with the LINK's words already in the RAM.
ahead of the step
LINK 1 to 5 cycles ahead    The step sees t.next = b and the new count through
of the step                 forwarding, and the LINK's notice reaches the walk
                            before the step is at S5. A start step sees b as an
                            old node with the old polarity and the walk drops the
                            notice. A node step at t ends the walk at b, the
                            first new node, with b in both counts.
step 1 to 5 cycles ahead    The step passes S5 first. The LINK sees the polarity
of the LINK                 that a start step inverted, so b is new and its
                            notice counts it. A node step at t finds t the tail
                            and ends the walk without b in either count, and b
                            keeps mark E for the next round. The LINK sees the
                            step's write-back of t by forwarding, so its own
                            t.next = b is written last.
==========================  ======================================================

A single-bit error that a step finds is counted and written back by the step.
A double-bit error is a fault of cause 1, and a failed check or a count that
differs from the walk count is a fault of cause 2, both with source 3. The
walk stops in FAULT and starts again at list 0 after SNAP_END, after the
clear pass has set every mark and polarity to 0.

A rebuild runs the init pass again and then files the book's snapshot into the
emptied lists. The audit unit steps through the states below.

========  ==========================================  ====================
State     Work                                        Left on
========  ==========================================  ====================
FAULT     lists held, events rejected RECOVERING      REBUILD_REQ
FLUSH     waits for the operations in flight          pipeline empty
CLEAR     one CLEAR per cycle, as in the init pass    pass done
SETTLE    waits for the last CLEAR                    pipeline empty
READY     STATUS.REBUILD_READY, waiting for the book  SNAP_BEGIN
SNAP      snapshot records linked                     SNAP_END
========  ==========================================  ====================

The clear pass starts only once the operations that were in flight at the
fault have left the pipeline, and READY waits likewise for the last CLEAR. A
CLEAR reads the words of its node and entry but uses none of them, so a
double-bit error in a word it clears never faults the pass again. A CLEAR of a
checked-out list frees its register, so the emitter's and the cascade's lists
are released as well. A fault in any of these states returns to FAULT.

The arbiter grants only the audit unit and the front end's CLOSE and ROLL
through FAULT, CLEAR and READY, because those two change only the session
registers and the close queue, which the rebuild keeps. The one exception is
the LINK half of a pair whose UNLINK half was granted in the cycle before the
hold rose, which is granted in the first FAULT cycle so that the operation
register is freed for the events behind it. In SNAP the arbiter grants the
front end again, so the snapshot records are linked at the normal event rate.
During the pass a CLOSE or ROLL wins its slot and delays the pass by one
cycle. While the audit unit waits for the pipeline in FLUSH or SETTLE
(au_pipe_wait), the front end holds its CLOSE or ROLL back, so a book that
sends them without pause cannot keep the pipeline busy, and each wait ends
within the seven pipeline stages.

The audit unit gives the tick engine and the emitter a separate defer signal
(au_defer), which is high from the fault until SNAP_END. While it is high they
abandon their cascades and drains and issue nothing, and cur, now_tick, the
frontiers, DATE, the bucket states, the close queue and the due queue are
kept. The emitter rewinds the due queue to the oldest list that has not
retired, so every list whose orders were taken off but not committed is back
in its place, and SNAP_BEGIN drops its prefetch queue, request register and
window. When the defer signal falls, both units restart from the frontiers and
the head of the due queue, and the deferred ticks are processed in order.

Every snapshot record is filed where its order was at the fault.

- A TIME record with T > cur is placed on the wheel like an INSERT.
- A TIME record with T <= cur rejoins its level 0 list when that list is on
  the due queue and T lies in cur's page. The due queue keeps one bit per
  level 0 slot for this (em_l0_queued). A record from an older page goes to
  the overdue list, because the list in its slot belongs to a later tick.
- A GTD record for a future date joins the list of its date.
- A DAY record, and a GTD record for a date at or before D, are filed by the
  bucket and date they carry against the bucket history of the session
  manager. Such a record joins the bucket's current list, its previous list
  while that list is waiting, or the overdue list (see Bucket history).

Records are checked like an INSERT (HANDLE_RANGE, CLASS, PAST_HORIZON,
DATE_RANGE, then HANDLE_LIVE in the pipeline), but never for ELAPSED or
SESSION_CLOSED. At SNAP_BEGIN the session manager takes one list from the free
FIFO as the overdue list. If the FIFO is empty there is none, and a record
that would need it is rejected with SNAP_MISPLACED, which is checked after
DATE_RANGE. At SNAP_END the emitter pushes the overdue list onto the front of
the due queue, which reserves an entry for it, and later returns it to the
pool like any drained pool list. Its requests carry the overdue bit. The
emitter keeps a single overdue flag for the prefetch queue, so it checks out a
list only when the queue is empty or holds orders of the same kind (overdue or
not).

For example, take a fault while tick 1,000 is on the due queue and cur is
1,003. A record for tick 1,000 is linked back into level 0 slot 232 and is
sent with that list. A record for tick 1,001, whose slot never had a list
pushed, goes to the overdue list and is sent first, with the overdue bit.

With a full snapshot at one event every two cycles, the clear pass takes about
65,600 cycles, the 65,536 records 131,072 cycles, and the drain of the
deferred expiries follows at one request every two cycles.
