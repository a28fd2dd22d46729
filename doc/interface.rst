Mineola-GTD interface specification
====================================

Mineola-GTD keeps the good-till-date state of one matching-engine shard and
tells the book which resting orders have expired. The book reports every
insert, cancel, fill and amend on an event stream. The block files each
order by its expiry and, when its time comes, sends an expiry request on a
second stream whenever the book grants a deletion slot. The book answers each
request on a third stream. Software configures and watches the block over APB.

This document gives everything that can be seen at the ports and registers.
The reference model and the top-level tests are written from it.

Parameters
----------

The block is built at full size for the product. The same RTL is built at
smaller sizes for formal proofs and layout trials.

============  ==========  ==========================================
Parameter     Full size   Meaning
============  ==========  ==========================================
NODE_AW       16          handles 0 to 2^NODE_AW - 1
L0_BITS       8           level 0 slots (1 tick each)
L1_BITS       6           level 1 slots (2^L0_BITS ticks each)
L2_BITS       6           level 2 slots
L3_BITS       6           level 3 slots
POOL_BITS     6           session list pool (64 lists)
SESS_BITS     3           session-close buckets (8)
DATE_BITS     5           ring of future trading dates (32)
WIN_BITS      5           request window (32 tags)
============  ==========  ==========================================

The horizon is H = 2^(L0_BITS + L1_BITS + L2_BITS + L3_BITS) ticks, which is
2^26 ticks (18.6 hours) at full size. Wire formats do not change with the
parameters. A handle field is always 16 bits, a tag field always 5 bits and
a session field always 3 bits. Below full size the bucket is the session
field's low SESS_BITS bits.

Ports
-----

====================  =====  =====  ==========================================
Port                  Dir    Width  Use
====================  =====  =====  ==========================================
clk                   in     1      single clock (600 MHz target)
rst_n                 in     1      asynchronous active-low reset, synchronized inside
time_ns               in     64     PTP time in nanoseconds, sampled every cycle
s_evt_tvalid          in     1      book event stream
s_evt_tready          out    1      high at all times after initialization
s_evt_tdata           in     64
s_evt_tlast           in     1      marks the second beat of each event
m_exp_tvalid          out    1      expiry request stream
m_exp_tready          in     1      deletion-slot grant
m_exp_tdata           out    64
m_exp_tlast           out    1      always 1 (one beat per request)
s_rsp_tvalid          in     1      book verdicts
s_rsp_tready          out    1      0 in reset and in the first three cycles with rst_n high, 1 from then on
s_rsp_tdata           in     32
apb_psel              in     1      APB3 slave, one wait state
apb_penable           in     1
apb_pwrite            in     1
apb_paddr             in     12
apb_pwdata            in     32
apb_prdata            out    32
apb_pready            out    1      low in the first access cycle, high in the second
apb_pslverr           out    1      1 for an unmapped address, with apb_pready
irq                   out    1      IRQ_STATUS & IRQ_ENABLE is nonzero, one cycle later
====================  =====  =====  ==========================================

All streams follow AXI4-Stream rules. A TVALID, once high, stays high with
stable data until the handshake. rst_n may be asserted at any time, including
under traffic. The block then drops every order, every request in flight and
all register state.

Orders and time
---------------

An order is named by a handle and an 8-bit generation. The book gives a new
generation each time it reuses a handle. An order has one of three classes.

=====  =====  ==================================================================
Class  Code   Expires
=====  =====  ==================================================================
TIME   0      at its expiry timestamp
DAY    1      when its session closes (bucket 0 to 7)
GTD    2      at the session close that ends its trading date
=====  =====  ==================================================================

Time is kept in ticks of 1 ms. now_tick is floor(time_ns / 10^6) as tracked
by the block. The block keeps cur, the last tick it has processed, and
advances cur toward now_tick one tick at a time. A TIME order with expiry
``e`` nanoseconds has the tick T = ceil(e / 10^6) and expires when cur
reaches T. So an order with expiry 5,000,001 ns has T = 6 and is never
requested before time_ns reaches 6,000,000.

A TIME order is ELAPSED if T <= cur when the block places it and PAST_HORIZON
if T - cur >= H. Both apply to INSERT and AMEND. A SNAP_ORDER is never ELAPSED
(see Faults and rebuild). A forward step of time_ns makes the block process every tick
between the old and the new position, in order. A backward step lowers
now_tick and leaves cur unchanged, so nothing is expired again, and an order
with T <= cur is still ELAPSED.

Before the block is first enabled, cur follows now_tick. From the first
enable on, cur moves only by processing ticks. now_tick follows a step of
time_ns within 64 cycles for any step up to H ticks, and within 1,024 cycles
for any step at all. After reset, now_tick has converged before
initialization completes.

Book events
-----------

Every event is exactly two beats. The block keeps s_evt_tready high from the
end of initialization on, also in FAULT and during a rebuild, so the stream
can carry one event every two cycles indefinitely.

Beat 0 fields (reserved bits are ignored):

=========  =======  ===========================================================
Bits       Field    Use
=========  =======  ===========================================================
3:0        opcode   see the opcode table
5:4        class    INSERT, AMEND, SNAP_ORDER
23:8       handle   INSERT, CANCEL, FILL, AMEND, SNAP_ORDER
31:24      gen      INSERT, CANCEL, FILL, AMEND, SNAP_ORDER
34:32      session  DAY orders, CLOSE, ROLL, GTD SNAP_ORDER (see Faults and rebuild)
55:40      date     GTD orders, ROLL, DAY SNAP_ORDER
=========  =======  ===========================================================

Beat 1 holds the expiry in nanoseconds (bits 63:0) for TIME orders and the
close time in nanoseconds for CLOSE, and is ignored otherwise. TLAST must be 0 on beat 0 and 1 on beat 1.

======  ==========  ===============================================================
Code    Opcode      Effect
======  ==========  ===============================================================
1       INSERT      files a new order
2       CANCEL      removes an order
3       FILL        removes an order (fully filled), same as CANCEL
4       AMEND       refiles an order with a new class, session, date or expiry
5       CLOSE       closes bucket ``session`` and expires its orders
6       ROLL        starts trading date ``date``, ended by the close of bucket ``session``
7       SNAP_BEGIN  starts a snapshot during a rebuild
8       SNAP_ORDER  one resting order of the snapshot
9       SNAP_END    ends the snapshot
======  ==========  ===============================================================

Events take effect in stream order. An amended order takes a new insertion
sequence, as if it had been cancelled and inserted again by that event. A
CANCEL, FILL or AMEND of a handle that is not live with that generation is
stale. It is counted in CNT_STALE and changes nothing.

Framing. A beat 0 with TLAST set is a framing error and is dropped, and the
next beat is taken as beat 0. A beat 1 without TLAST is a framing error. Both
beats are dropped, and so is every following beat up to and including the
next beat with TLAST set. Each framing error is logged once.

Sessions and trading dates
--------------------------

The block keeps the current trading date D (register DATE), eight buckets and
a ring of the 32 dates D+1 to D+32 (16-bit arithmetic). Each bucket is OPEN or
CLOSED. After reset every bucket is open.

- A DAY order is filed in its bucket, which must be open.
- A GTD order for date d is filed under that date, which must lie in D+1 to
  D+32.
- CLOSE k with close time ``c`` closes open bucket k. Every order filed in
  the bucket so far is expired, in insertion order, at the close tick
  T_c = ceil(c / 10^6). A DAY insert into bucket k is rejected from the CLOSE
  on until a ROLL reopens it.
- ROLL d with bucket b needs d = D+1 and bucket b closed. D becomes d. The GTD
  orders for d become the first orders of bucket b, in their insertion order,
  and expire at the next CLOSE b together with the DAY orders inserted into b
  after the ROLL. Every closed bucket reopens. The ring gains the date d+32.

A ROLL that is rejected changes nothing. The lists behind buckets and dates
come from a pool of 64. A ROLL takes a fresh pool list for each closed bucket
other than b and one for the new ring date, so it needs as many free lists as
there are closed buckets. A closed
bucket's list returns to the pool once its orders have been drained. With
eight buckets and 32 dates at most 40 lists are bound, so the pool runs short
only while more than 24 closed lists wait to be drained. Register POOL shows
the free lists.

Expiry requests
---------------

Requests leave in expiry order. The block holds a FIFO of due lists. A tick
whose level 0 slot holds orders adds that slot's list when cur reaches the
tick, and a CLOSE adds its bucket's list when the close becomes due, as given
below. The lists are sent in the order in which they were added. Within a
list, orders are sent in insertion order. For TIME orders this is exactly
(tick, insertion sequence) order.

A CLOSE that takes effect while cur is below its close tick T_c waits. Its
list is due right after the level 0 slot of T_c, so its orders come after
every TIME order with a tick up to T_c and ahead of every TIME order with a
later tick, and cur does not pass T_c until the list is due. Of the waiting
closes, the one with the least close tick is due first, and closes with the
same close tick are due in stream order. A CLOSE with T_c at or below cur
when it takes effect is late. Its list is due at once, behind the slots of
every tick already processed. A late CLOSE never waits and is not counted
among the waiting closes, so it holds back no other close, and it holds cur
only for the few cycles until its list is due. A close time with
T_c - cur >= H is rejected with PAST_HORIZON. A CLOSE with close time 0 is
always late, which gives the ordering of a close at the moment it takes
effect.

For example, with cur at c, a CLOSE 0 for (c+400) ms followed by a CLOSE 1 for
(c+50) ms makes the orders of bucket 1 due right after the slot of c+50, ahead
of a TIME order at c+300, and those of bucket 0 right after the slot of c+400.
Had the CLOSE 1 carried close time 0, the orders of bucket 1 would have been
due at once, with the CLOSE 0 still waiting.

m_exp_tdata fields:

=========  ========  =====================================================
Bits       Field     Value
=========  ========  =====================================================
4:0        tag       send count modulo 32
6:5        class     the order's class
7          overdue   1 for an order from the overdue list after a rebuild
23:8       handle
31:24      gen
63:32      key       TIME: T[31:0]. DAY: session in 34:32. GTD: date in 47:32
=========  ========  =====================================================

Key bits outside the session or date field are 0. A node keeps only the low
log2(H) bits of its tick, so the TIME key is the latest tick at or before cur
whose low log2(H) bits are those of T. This is T itself unless the request is
sent H or more ticks after cur passed T, for example for an overdue snapshot
record whose tick lies H or more ticks before cur. Its key then differs from
T by a multiple of H.

Tags are bound at the handshake, in send order modulo 32. A request whose tag
is still outstanding waits with TVALID low. A request also waits while
2^WIN_BITS requests are outstanding, so at most 2^WIN_BITS (32 at full size)
are outstanding. The block never sends a request for an order that has already
been answered with accept, except the second request of an order that an AMEND
refiled before the accept (see Races and ordering), and never sends two
requests for one order without an amend or a new insert in between. A request for an order cancelled, filled
or amended at the book is possible only inside the race window given below.

s_rsp_tdata fields:

=========  ========  =====================================================
Bits       Field     Value
=========  ========  =====================================================
4:0        tag       tag of the request
5          verdict   1 accept, 0 stale-reject
23:8       handle    handle of the request
31:24      gen       generation of the request
=========  ========  =====================================================

The book may answer in any order. A reply whose tag is not outstanding, or
whose handle or generation differ from the request, is a protocol error. It is
counted in CNT_PROTOCOL, raises IRQ_STATUS.PROTOCOL and is dropped. An accept
deletes the order at once. A stale-reject takes effect only after every event
whose last beat was taken in the same cycle as the reply or earlier has taken
effect. Until then its tag stays outstanding and the order stays live, so a
CANCEL, FILL or AMEND that the book executed before it answered is applied
first. The stale-reject then closes the request. The order leaves the block
with it, unless an AMEND ahead of the reply has filed it again, in which case
it stays filed under its new expiry. An event for the order that comes after
the reply is stale. A protocol error is counted in
neither CNT_ACCEPTS nor CNT_STALE_REJECTS. Once an accept has been handed over,
an INSERT of the same handle whose last beat comes later is never
HANDLE_LIVE on its account, and the same holds for an INSERT whose last beat
comes after a stale-reject that takes the order out, even while the
stale-reject still waits for the events ahead of it.

Contract with the book:

- The book answers accept only if the order (handle, generation) rests in the
  book when the request arrives, and stale-reject if it does not. It may also
  answer stale-reject for an order that it has amended since the request's
  expiry was filed.
- Every cancel, fill and amend reaches the block as an event, in the order the
  book executed them.
- Every CANCEL, FILL or AMEND that the book executed before it answered a
  request has its last beat on s_evt no later than that reply.
- The book takes a request still offered at a fault and answers every request
  it has received before it sends SNAP_BEGIN.
- The book sends an accept no later than the last beat of any later event that
  reuses the handle, and it never reuses a (handle, generation) pair that a
  request, reply or event still in flight carries.

The drain target assumes that the book answers within 56 cycles of the
request handshake.

Races and ordering
------------------

The block is deterministic. Two instances that see the same inputs cycle for
cycle, from the same reset, produce the same outputs cycle for cycle.

Event latency. An event's effect is decided when its list operation issues.
That happens at least 4 and at most 64 cycles after the handshake of its last
beat, while the block is enabled, not in FAULT and the event rate is at most
one event every two cycles. All the windows below come from this bound.

============================================  ==============================================
Case                                          Outcome
============================================  ==============================================
CANCEL or FILL of an order that is not yet    The order is removed and never requested.
due
CANCEL or FILL of a due order whose request   The request is never sent.
is waiting in the block and not committed
CANCEL or FILL of an order whose request is   The order is removed from the block. The reply
committed or sent and not yet answered        only closes the request.
CANCEL or FILL after the accept               Stale.
AMEND of a due order whose request is         The request is never sent. The order is filed
waiting and not committed                     under its new expiry.
AMEND of an order whose request is committed  The order is filed under its new expiry. An
or sent and not yet answered                  accept then removes it, a stale-reject leaves it
                                              filed.
Request against a CANCEL, FILL or AMEND       A request is committed when its TVALID rises.
                                              An event whose operation issues 6 cycles or
                                              more before that stops it, and one that issues
                                              later may not. So a
                                              request for such an order rises at most 72
                                              cycles after the event's last beat, and may
                                              leave later if the grant is withheld.
INSERT or AMEND to tick T near cur            ELAPSED if T <= cur when it issues. If its last
                                              beat is taken 64 cycles or more before cur
                                              reaches T it is filed. The block never makes cur
                                              reach T before time_ns >= T * 10^6.
CLOSE against a tick                          The CLOSE's list is due right after the slot of
                                              T_c when the CLOSE issues with cur at or below
                                              T_c, which holds when its last beat is taken 64
                                              cycles or more before time_ns reaches
                                              (T_c + 1) * 10^6. A later CLOSE is late.
CLOSE or ROLL against inserts before it       Every insert ahead of it in the stream is
                                              filed before it takes effect.
Accept against a CANCEL, FILL or AMEND of     The accept is applied first. The request is
the same order that has not taken effect      closed, the order counts as gone and the event
                                              is stale.
Accept of a request whose order an AMEND      The refiled order is removed by a list
has refiled                                   operation that follows the accept. If it has
                                              been taken off its list again by then, its
                                              second request is still sent and answered with
                                              stale-reject, unless an INSERT reuses the
                                              handle before that request is committed, which
                                              drops it.
Stale-reject against a CANCEL, FILL or AMEND  The event is applied first, whenever its
of the same order whose last beat is taken    operation issues. The stale-reject then closes
in the same cycle or earlier                  the request.
CANCEL, FILL or AMEND after a stale-reject    Stale, unless an AMEND ahead of the reply has
                                              refiled the order. The event then applies to
                                              the refiled order.
INSERT that reuses a handle after an accept   Filed, whatever the block still holds of the
                                              old order (a refiled order not yet removed or
                                              a second request not yet answered). A later
                                              stale-reject of the old order only closes its
                                              request.
Snapshot records against live events          Live events during a snapshot are rejected with
                                              RECOVERING.
============================================  ==============================================

An AMEND of a committed or sent request can move the order to a tick that is
already due. The order is then due again, and once it is taken off its list
its second request waits until the first one is answered. If the first answer
is an accept, the block removes the refiled order when it is still on its
list. Otherwise the second request leaves, and the book, which has deleted the
order, answers it with stale-reject. An INSERT that reuses the handle before
that request is committed drops it, so no request of the old generation
follows the new order's INSERT. This is the only way a request can leave
for an order with no CANCEL, FILL or AMEND on its way to the block.

CNT_DROPPED counts the waiting requests that an event removed. Which due
orders have already been taken off their list for sending depends on timing,
so CNT_DROPPED is at most the number of CANCEL, FILL and AMEND events that
removed a due order before its request was committed.

Note that whether an order cancelled while its expiry is pending is still
requested depends on grant and reply timing. Two replicas with different
grant or reply timing can therefore differ in such requests. Without such a
race, the set and order of requests is fixed by the event stream and the
ticks. Two replicas whose clocks differ by less than the margins of the table
above (64 cycles before a tick edge for inserts near cur and for a CLOSE
against its close tick) send the same requests in the same order.

Throughput
----------

With no backpressure the block accepts one event every two cycles for any mix
of events. The skid queue holds 16 events and never overflows. An AMEND costs
two list operations and every other event one, so with an amend share a,
events take (1+a)/2 of the list slots and background work (ticks, cascades,
drains, scrubbing) keeps (1-a)/2. A sustained stream of nothing but amends at
the full rate stops background work until it eases. No event is lost.

======================================================  =================
Target                                                  Figure
======================================================  =================
Event rate without backpressure                         one every 2 cycles
First request of a tick after the tick edge             at most 40 cycles
Drain of 65,536 orders of one CLOSE, grant one in two    at most 140,000 cycles
Rebuild from a 65,536-order snapshot                    at most 300,000 cycles
======================================================  =================

The first-request figure applies to every tick, those that start a level 0
page or a period of an upper level included, while time advances at the real
rate, cur keeps up with now_tick and no earlier due list still waits. After a
forward step of time_ns the block catches up at its own pace. cur never
enters a level 0 page while the due list of a level 0 slot in the page before
it still waits or has orders not yet committed, so while the grant is
withheld cur can stop at the last tick of a page, with STATUS.CATCHING_UP
set, until those requests have been taken.

Errors
------

A rejected event changes nothing. It is counted in CNT_REJECTED and logged in
the error log. The first rule that matches, in table order, gives the code.

====  ================  =============================================================
Code  Name              Raised by
====  ================  =============================================================
1     FRAMING           a framing error (see Book events)
3     NOT_ENABLED       any event while STATUS.ENABLED is 0
2     OPCODE            an opcode outside 1 to 9
16    RECOVERING        INSERT, CANCEL, FILL or AMEND from FAULT until SNAP_END
15    SNAP_MISPLACED    SNAP_BEGIN unless STATUS.REBUILD_READY, SNAP_ORDER or SNAP_END outside a snapshot
7     HANDLE_RANGE      a handle at or above 2^NODE_AW
8     CLASS             class 3 in INSERT, AMEND or SNAP_ORDER
4     ELAPSED           TIME order with T <= cur
5     PAST_HORIZON      TIME order with T - cur >= H, CLOSE with T_c - cur >= H
9     SESSION_CLOSED    DAY order for a closed bucket
10    DATE_RANGE        GTD order for a date outside D+1 to D+32, snapshot records
                        as given in Faults and rebuild
15    SNAP_MISPLACED    SNAP_ORDER that needs the overdue list when the rebuild has none
11    CLOSE_CLOSED      CLOSE of a closed bucket
12    ROLL_DATE         ROLL of a date other than D+1
13    ROLL_OPEN         ROLL naming an open bucket
14    ROLL_POOL         ROLL with fewer free pool lists than closed buckets
6     HANDLE_LIVE       INSERT or SNAP_ORDER on a handle that is live with any generation
====  ================  =============================================================

An AMEND is checked against its new class and expiry first, so an AMEND to an
elapsed tick is rejected with ELAPSED and the order keeps its old expiry.
Every event gets an index, counting from 0 after reset, and each framing error
takes one index as well. Every index is counted in exactly one of CNT_EVENTS,
CNT_REJECTED and CNT_STALE.

The error log is a FIFO of 16 entries. A FRAMING entry copies the fields of
the first beat it drops. Each entry meets the full check in the cycle in which
it is written. If the log then holds 16 entries, the entry is dropped, counted
in CNT_ERRLOG_LOST and sets IRQ_STATUS.ERRLOG_LOST instead of
IRQ_STATUS.ERRLOG. A write of ERRLOG_POP frees the head slot at the end of its
first access cycle, which is the cycle after its setup. An entry checked in
that cycle or later can take the freed slot, and a pop of an empty log does
nothing.

We decide every code but HANDLE_LIVE when the event leaves the head of the
skid queue, with the state of that cycle, and write its entry 3 cycles later.
HANDLE_LIVE is found in the list pipeline, and its entry is written 8 cycles
after the event's LINK issues. Entries are written one per cycle in the order
in which they were found, the older event first when two are found in one
cycle, so a HANDLE_LIVE entry can follow entries of younger events. How long
an event waits at the head of the queue depends on the list slots the events
ahead of it take, which the ports do not show, so the ports fix a window
rather than a cycle. Let t be the cycle in which the event's last beat is
taken on s_evt, or for a framing error the cycle of the beat that shows it (a
beat 0 with TLAST set or a beat 1 without). The entry is written and checked
in one cycle of this window:

================  ========  ========
Code              Earliest  Latest
================  ========  ========
HANDLE_LIVE       t + 20    t + 77
every other code  t + 15    t + 72
================  ========  ========

The earliest cycle is the one of an idle block, on which no event ahead of
this one waits for a list slot and its own LINK is granted at once. The latest
assumes that a rejected event leaves the queue within the 64-cycle bound of
Event latency, as it would issue, and adds up to 5 cycles for entries written
ahead of it. It holds under the conditions given there. A pop that frees its
slot before an entry's window opens is seen by that entry, one that frees it
after the window has closed is not, and one inside the window may be either.
CNT_ERRLOG_LOST is therefore exact as long as no pop frees a slot inside the
window of an entry that can meet a full log.

For example, the log holds 16 entries on an idle block. An event with opcode
0 has its last beat taken in cycle 100, and an INSERT on a live handle in
cycle 102. Their windows are cycles 115 to 172 and 122 to 179, and the idle
block checks them in cycles 115 and 122. A pop with its setup in cycle 110
frees a slot in cycle 111, before both windows. The OPCODE entry is checked
first, takes the slot and is kept, and the HANDLE_LIVE entry is lost, so
CNT_ERRLOG_LOST rises by exactly 1. With the setup in cycle 125 the slot is
freed in cycle 126, inside both windows. The idle block has checked both
entries by then and loses both, but a block that delays either check past
cycle 125 keeps that entry, so a model must accept a rise of 1 or 2.

Registers
---------

All registers are 32 bits. Reserved bits read 0 and ignore writes. Counters
are 32 bits, wrap, and are cleared by CTRL.COUNTER_CLEAR. COUNTER_CLEAR also
clears SKID_HIGH_WATER. A write to a read-only register is ignored. An
address that is not a listed offset, including one with bit 1 or 0 set, is
unmapped.

Every APB transfer takes exactly three cycles: the setup cycle and two access
cycles. apb_pready is low in the first access cycle and high in the second,
and the next setup can follow in the cycle after that. A write takes effect at
the end of the first access cycle. The one exception is a setup in the two
cycles after rst_n rises, before the block leaves reset. It is held over, and
its transfer ends together with one set up in the cycle after them, so it
takes five or four cycles. A read samples the register in the first
access cycle, and apb_prdata and apb_pslverr carry the result in the second.
apb_prdata is 0 in every other cycle. A setup must always be followed by its
access phase, and the access phase must be held until apb_pready is high, as
APB3 requires. irq follows IRQ_STATUS and IRQ_ENABLE one cycle late, so in the
cycle that completes a read of IRQ_STATUS, irq is 1 exactly when the value read
has a bit set that is also set in IRQ_ENABLE.

For example, a write of CTRL with its setup in cycle 0 takes effect at the end
of cycle 1 and completes in cycle 2. A read of STATUS right behind it has its
setup in cycle 3, samples in cycle 4, already with the new ENABLED bit, and
returns the value in cycle 5.

======  ====================  ======  ===========  ===========================================
Offset  Name                  Access  Reset        Content
======  ====================  ======  ===========  ===========================================
0x000   ID                    RO      0x4D475444   block identifier
0x004   VERSION               RO      0x00010000   major 31:16, minor 15:0
0x008   CTRL                  RW      0            see below
0x00C   STATUS                RO      0            see below
0x010   IRQ_STATUS            W1C     0            see below
0x014   IRQ_ENABLE            RW      0            same bits as IRQ_STATUS
0x018   CUR_TICK_LO           RO      0            cur, bits 31:0
0x01C   CUR_TICK_HI           RO      0            cur, bits 44:32
0x020   NOW_TICK_LO           RO      0            now_tick, bits 31:0
0x024   NOW_TICK_HI           RO      0            now_tick, bits 44:32
0x028   DATE                  RW      0            current trading date D, writable until the first enable
0x02C   BUCKETS               RO      0x000000FF   bit k is 1 while bucket k is open
0x030   SCRUB_INTERVAL        RW      64           scrubber step spacing (15:0), see Scrubber
0x034   POOL                  RO      see text     free pool lists
0x038   FAULT_INFO            RO      0            cause of the last FAULT
0x03C   LEVELS                RO      0            window 5:0, unretired due lists 15:8, skid queue 20:16
0x040   CNT_EVENTS            RO      0            events that took effect
0x044   CNT_REJECTED          RO      0            rejected events and framing errors
0x048   CNT_STALE             RO      0            stale CANCEL, FILL and AMEND
0x04C   CNT_REQUESTS          RO      0            requests sent
0x050   CNT_ACCEPTS           RO      0            accepts received
0x054   CNT_STALE_REJECTS     RO      0            stale-rejects received
0x058   CNT_PROTOCOL          RO      0            replies matching no request
0x05C   CNT_CORRECTED         RO      0            single-bit errors corrected
0x060   CNT_UNCORRECTABLE     RO      0            double-bit errors found
0x064   CNT_DROPPED           RO      0            waiting requests dropped by a CANCEL, FILL or AMEND
0x068   CNT_SCRUB_LISTS       RO      0            lists finished by the scrubber
0x06C   CNT_SCRUB_MISMATCH    RO      0            scrubber mismatches
0x070   CNT_ERRLOG_LOST       RO      0            error log entries lost
0x074   SKID_HIGH_WATER       RO      0            highest skid queue level
0x080   ERRLOG_LEVEL          RO      0            entries in the error log (4:0)
0x084   ERRLOG_INFO           RO      0            head entry, see below
0x088   ERRLOG_ORDER          RO      0            head entry, date 31:16, handle 15:0
0x08C   ERRLOG_INDEX          RO      0            head entry, event index
0x090   ERRLOG_POP            WO      -            any write removes the head entry
======  ====================  ======  ===========  ===========================================

POOL resets to 64 minus the 40 lists bound to buckets and dates (24 at full
size). A closed bucket's list returns to the pool when the request of its
last order has been committed, which can be before the next ROLL. One that
holds no orders returns when the drain reaches it, behind every list ahead of
it in the FIFO of due lists. How long that takes is not fixed. The overdue
list of a rebuild leaves and returns as given in Faults and rebuild. CUR_TICK
and NOW_TICK read 0 in reset and follow time_ns from then on.

LEVELS bits 15:8 count the due lists that have not retired: those waiting to
be drained and those being drained. A due list retires once the request of
its last order has been committed, so a read of 0 means that every due list
has been drained and every request taken off one is committed.

CTRL:

====  ===============  =========================================================
Bit   Name             Use
====  ===============  =========================================================
0     ENABLE           1 accepts events. The first 0 to 1 sets cur to now_tick.
1     SCRUB_EN         1 runs the scrubber, 0 stops its steps (see Scrubber)
8     REBUILD_REQ      write 1 in FAULT to start a rebuild, reads 0
9     COUNTER_CLEAR    write 1 to clear every counter, reads 0
====  ===============  =========================================================

STATUS:

====  ===============  =========================================================
Bit   Name             Meaning
====  ===============  =========================================================
0     INIT_DONE        initialization pass finished, s_evt_tready is high
1     ENABLED          events are accepted
2     FAULT            an uncorrectable error or audit mismatch stopped the lists
3     CLEARING         rebuild clearing in progress
4     REBUILD_READY    clearing done, waiting for SNAP_BEGIN
5     SNAPSHOT         between SNAP_BEGIN and SNAP_END
6     CATCHING_UP      cur is behind now_tick
====  ===============  =========================================================

IRQ_STATUS and IRQ_ENABLE:

====  ===============  =========================================================
Bit   Name             Set when
====  ===============  =========================================================
0     FAULT            the block enters FAULT
1     ERRLOG           an entry is written to the error log
2     ERRLOG_LOST      an entry is lost because the log is full
3     CORRECTED        a single-bit error is corrected
4     REBUILD_READY    clearing finishes
5     PROTOCOL         a reply matches no request
6     SCRUB_MISMATCH   the scrubber finds a mismatch
====  ===============  =========================================================

ERRLOG_INFO: bit 31 valid (the log is not empty), bits 28:24 code, 19:16
opcode, 13:12 class, 10:8 session, 7:0 generation, all copied from the event.

Initialization and enable
-------------------------

After reset the block writes every node word and list entry, which takes
about 2^NODE_AW cycles (65,536 at full size). STATUS.INIT_DONE is then set and
s_evt_tready goes high. Events are rejected with NOT_ENABLED until software
sets CTRL.ENABLE. Software can write DATE before that. An ENABLE written
during initialization takes effect when INIT_DONE is set. STATUS.ENABLED
rises and cur is set to now_tick at that point. Clearing ENABLE later
rejects events again and leaves ticks and requests running.

Scrubber
--------

While CTRL.SCRUB_EN is set the block checks its lists in the background, one
list at a time and in list-id order. The scrubber starts once INIT_DONE is
set, and a pass from list 0 to the last list is a round. A round covers all
2^L0_BITS + 2^L1_BITS + 2^L2_BITS + 2^L3_BITS + 2^POOL_BITS lists (512 at
full size), and below full size that number stands for 512 in the round's
count and bounds. A round starts at list 0 after reset and after SNAP_END, so
after reset round k ends when CNT_SCRUB_LISTS reaches 512k, as long as no
rebuild or COUNTER_CLEAR comes in between. Clearing SCRUB_EN stops the
scrubber's steps, and setting it again resumes the walk where it stopped. A
list that is checked out while the paused walk stands on it is still handed
over (see below) and counted.

A walk starts when its first step, which reads the list's entry, takes effect.
The nodes in the list at that point are its old nodes. The walk starts at the
head and follows the next pointers over the old nodes. Each step reads one
node and checks its codewords, that its info word names the list with the
state LINKED, that its prev pointer names the node walked before it and that
the walk has not met the node before. A node linked into the list after the
walk starts is counted but not visited, and it is visited in the next round.
The walk ends at the last old node still in the list, which is the tail or
the node in front of the first node linked since the start. The old nodes
that the walk visited and that are still in the list and the nodes linked
since the start must then add up to the list's count. An empty list takes
one step, which checks its entry. When the last old nodes leave before the
walk reaches them, one more step reads the entry and checks the count.

Steps use list slots that no event, tick or request needs. A step issues at
least SCRUB_INTERVAL + 1 cycles after the one before it, and never sooner
than 7 cycles after it, because one step is in flight at a time. A step whose
request has waited 64 cycles for a slot is guarded. A guarded step goes ahead
of drains and cascades and takes the background share of the list slots (see
Throughput).

A list that a drain or a cascade has checked out when the walk reaches it,
or checks out during its walk, is handed over. The walk goes on with the next
list and does not check that list's count in this round. CNT_SCRUB_LISTS
counts each list that a round finishes, walked without a mismatch or handed
over, so it grows by exactly 512 in every round.

While SCRUB_EN stays set and the block stays out of FAULT, a round ends
within the bounds below.

=======================  =====================================================
Quantity                 Bound
=======================  =====================================================
steps in a round         512 + 2 x (2^NODE_AW + F)
steps in a round, with   512 x (2 x 2^NODE_AW + 1)
any F
cycles in a round        steps x (max(SCRUB_INTERVAL + 1, 7) + 64) + H
=======================  =====================================================

F is the number of times a round meets a handle that it has already met. A
round meets a handle in a list when an order with that handle rests there as
the walk of that list starts. It can meet the handle again only when an INSERT
or AMEND later files an order with that handle into a list whose walk has not
started yet. F is 0 for traffic that files nothing ahead of the walk on a
handle that the walk has met, and expiries and cascades never add to it.
Because no list holds more than 2^NODE_AW orders when its walk starts, the
second bound holds whatever F is.

H is the number of cycles in which a guarded step loses its slot. It loses
the slot to the second half of an AMEND or of an INSERT that reuses a
handle, to a tick, a close that becomes due or the first request of a due
list, to an event while more than 8 events wait in the skid queue, and to an
event in the events' own turn of the alternation. With no events H counts
only ticks, closes that become due and those first requests. H is bounded only while the amend share stays below 1 and the skid
queue falls back to 8 events or fewer. A stream of amends at the full event
rate takes every list slot, so it holds the scrubber for as long as it lasts
and adds every one of its cycles to H.

For example, at full size with SCRUB_INTERVAL 64 and F = 0, a round takes at
most 131,584 steps and 16,974,336 cycles (28.3 ms at 600 MHz) plus H. A
block at rest with all 65,536 handles filed finishes a round in 66,048
steps.

A single-bit error that a step finds is corrected in the RAM and counted in
CNT_CORRECTED. A double-bit error is handled like one met by any list
operation (FAULT_INFO cause 1, source 3). A wrong list id, state, back pointer
or repeated node, or a count that differs from the nodes the walk counted, is
a mismatch. The step that finds it is handled like an operation that meets a
double-bit error. It changes nothing, is counted in CNT_SCRUB_MISMATCH, sets
IRQ_STATUS.SCRUB_MISMATCH and puts the block in FAULT with FAULT_INFO cause 2,
source 3. The scrubber never changes the order of requests. A step that goes
ahead of a drain delays it by one list slot, which can shift the timing races
of Races and ordering by a cycle. The scrubber stops in FAULT and resumes at
list 0 after SNAP_END.

Faults and rebuild
------------------

Every node word and list entry carries SECDED check bits. A single-bit error
is corrected where it is read and counted. A double-bit error in a word that
an operation needs, or a mismatch found by the scrubber, puts the block in
FAULT. The block then stops changing its lists, offers no new request,
defers ticks (cur stays), keeps consuming events and raises
IRQ_STATUS.FAULT. INSERT, CANCEL, FILL and AMEND are rejected with
RECOVERING. CLOSE and ROLL still take effect in stream order, with their usual
checks, because they change only the bucket states, the date and the list
bindings, which the rebuild keeps. Replies to requests already sent are
still taken. The event whose operation met the uncorrectable word is itself
rejected with RECOVERING, and so is every INSERT, CANCEL, FILL or AMEND behind
it that had not yet taken effect. FAULT_INFO keeps the first cause until the
rebuild starts with CTRL.REBUILD_REQ. A fault during the rebuild's snapshot is
a new FAULT, and FAULT_INFO then shows its cause, although STATUS.FAULT stays
set throughout. A request whose TVALID is high when FAULT is raised stays offered
until the book takes it, as AXI4-Stream requires, and counts as sent.

=====  =========  ======================================================
Bits   Field      Value
=====  =========  ======================================================
7:0    cause      1 for an uncorrectable word met by a list operation,
                  2 for a scrubber mismatch
9:8    source     unit whose operation met it (0 front end, 1 tick engine,
                  2 emitter, 3 audit)
=====  =========  ======================================================

Software recovers the block with a rebuild:

1. Write CTRL.REBUILD_REQ. STATUS.CLEARING is set while every node word and
   list entry is cleared (about 2^NODE_AW cycles). The pass waits at most 8
   cycles for the list operations in flight before its first clear, and at
   most 8 cycles after its last one before REBUILD_READY is set, whatever
   CLOSE and ROLL the book sends. They are held back during these waits, and
   each one that takes effect during the pass delays it by one cycle. A
   REBUILD_REQ outside FAULT, or during the pass, at REBUILD_READY or in the
   snapshot, is ignored. After a fault in the snapshot a new REBUILD_REQ
   starts the next rebuild.
2. STATUS.REBUILD_READY and IRQ_STATUS.REBUILD_READY are set.
3. The book takes a request that is still offered, answers every request it
   has received, then sends SNAP_BEGIN, one SNAP_ORDER for each resting order
   in insertion order (fields as in INSERT, with the additions below), and
   SNAP_END.
4. SNAP_BEGIN abandons every request in flight. Replies that arrive for
   abandoned tags are dropped without a protocol error.
5. At SNAP_END the block leaves FAULT, processes the deferred ticks and
   waiting closes in expiry order and resumes requests.

The block keeps cur, now_tick, DATE, the bucket states, the waiting closes and
its FIFO of due lists across the rebuild. A list leaves that FIFO only when
the request of its last order has been committed, so the kept FIFO also holds
every list whose orders had been taken off for sending but not yet committed
at the fault, in its place. A snapshot record is filed where its order was at
the fault. A TIME record whose tick is still ahead of cur goes back on the
wheel. A TIME record whose tick is at or before cur joins the due list of its
tick when that list is still waiting, and a DAY or GTD record joins the list
that held its order, as given below. Only a due record that fits no waiting
list (an order the fault had lost) goes onto an overdue list, which is sent
ahead of every waiting list with the overdue bit set and in snapshot order.
Requests after a rebuild therefore come in the same order as without the
fault.

A DAY record carries in its date field the trading date D on which its order
was inserted or last amended. A GTD record for a date at or before D carries
in its session field the bucket that the ROLL of that date named. Both are
then filed as an order of that bucket from that date. For this the block
keeps, for every bucket, the date of the ROLL that last reopened it (none
after reset) and the list it held before that ROLL, for as long as that list
is waiting. A record from that reopening date on joins the bucket's current
list, which is waiting when the bucket is closed. An older record joins the
previous list when it dates from that list's own reopening on and the list is
still waiting, and goes onto the overdue list otherwise. Dates are compared
by their distance from D, modulo 2^16. A date 1 to 2^15 - 1 ahead of D is
after D, and any other date is at or before D.

A SNAP_ORDER is checked for HANDLE_RANGE, CLASS, PAST_HORIZON, DATE_RANGE,
SNAP_MISPLACED and HANDLE_LIVE, in the order of the table in Errors, and never
for ELAPSED or SESSION_CLOSED. A DAY record dated after D, and a GTD record
for a date at or before D when no ROLL has happened since reset, are rejected
with DATE_RANGE.

The overdue list comes from the pool. SNAP_BEGIN takes it when the pool has a
list left, and POOL reads one less from the cycle in which STATUS.SNAPSHOT is
set. When the pool is empty at SNAP_BEGIN the rebuild has no overdue list, and
every record that needs it is rejected with SNAP_MISPLACED. A fault during the
snapshot keeps the overdue list for the next rebuild, whose SNAP_BEGIN takes
no second one.

A record on a handle that an earlier record of the same snapshot has made live
is rejected with HANDLE_LIVE only when it passes every other check. So a
duplicate that needs the overdue list is rejected with SNAP_MISPLACED when the
rebuild has no overdue list, and with HANDLE_LIVE when it has one, in which
case the overdue list is left as it was. For example, the first record for
handle 7 has a tick ahead of cur and goes back on the wheel, and a second one
has a tick at or before cur whose due list no longer waits. The second record
is logged as HANDLE_LIVE with a free pool list at SNAP_BEGIN and as
SNAP_MISPLACED without one, and in neither case is a request sent for it.

At SNAP_END the overdue list goes to the front of the FIFO of due lists, where
LEVELS bits 15:8 count it from the cycle in which STATUS.SNAPSHOT clears. It
then returns to the pool like every due list, once the request of its last
order has been committed, and POOL counts it again one cycle after LEVELS
stops counting it. An overdue list that got no record goes onto the FIFO all
the same. The drain finds it empty and returns it to the pool before the first
request after the rebuild is committed.

A rebuild from a 65,536-order snapshot, from REBUILD_REQ until the block leaves
FAULT at SNAP_END, takes at most 300,000 cycles when the book sends the
snapshot at full rate as soon as REBUILD_READY is set. The deferred expiries
then follow in order at the usual rates. A bucket of 65,536 DAY orders that
the rebuild deferred, for example, drains after SNAP_END within the drain
target.
