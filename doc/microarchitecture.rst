Mudflat-LSU microarchitecture
=============================

The LSU holds the load queue (LQ), the store queue (SQ), the committed store
buffer (CSB) and a private, coherent, write-back L1 data cache with its MSHRs.
It runs on one clock at 400 MHz (2.5 ns) with one synchronous active-low reset
and has no clock-domain crossings. The behaviour at the ports is specified in
*Mudflat-LSU interface*, and these notes describe how the units produce it.

Units
-----

======================  ==============================================================
Unit                    Holds and does
======================  ==============================================================
``mfl_lsu``             Instances, wiring and reset gating of the outputs.
``mfl_alloc``           Lane assignment of LQ and SQ indices, STA/STD pairing, the
                        ordering-flush request register.
``mfl_load_queue``      LQ entries and pointers, sleep and wake, replay pick, with
                        ``mfl_lq_hold`` (hold bits), ``mfl_lq_order`` (violation
                        searches), ``mfl_lq_miss`` (miss requests and the oldest
                        load) and ``mfl_lq_age_pick``.
``mfl_load_pipe``       One per pipe: AGU, DTLB request, SQ and CSB searches, tag
                        compare, data read, merge, extension, wakeup and result.
``mfl_store_pipe``      STA pipe (AGU, DTLB, SQ write, LQ search, completion) and the
                        STD port.
``mfl_store_forward``   One per load pipe: youngest-older select in E1, data in E2.
``mfl_store_queue``     SQ entries and pointers, STA/STD fill, retire and commit,
                        DTLB-miss replay, drain, store-set links and readiness.
``mfl_store_set``       SSIT and LFST, lookup at allocation, training, periodic clear.
``mfl_store_buffer``    Eight 64-byte write-combining entries written to the L1.
``mfl_atomic``          The sequencer: FENCE, AMO, LR and SC at the ROB head.
``mfl_amo_alu``         AMO and SC write data, inside ``mfl_l1d_atom``.
``mfl_l1d``             Load data read grant and the cache: ``mfl_l1d_ctrl``
                        (controller pipeline), ``mfl_l1d_decide`` (its C2
                        decision), ``mfl_l1d_atom`` (atomic stages, reservation),
                        ``mfl_l1d_state`` (state flops, victim choice),
                        ``mfl_l1d_arrays``, ``mfl_mshr`` (MSHRs, writeback
                        buffers, channels A and D), ``mfl_l1d_probe`` (channels B
                        and C) and ``mfl_l1d_ack`` (channel E).
``mfl_ram_1r1w``,       RAM wrappers: behavioural models in simulation, ASAP7 macros
``mfl_ram_1rw``         when ``MFL_ASAP7_MACROS`` is defined.
======================  ==============================================================

Each queue owns its head and tail pointers, so a flush rolls a tail back
inside the queue that knows which of its entries died. ``mfl_alloc`` reads
the two tails and hands out per-lane pointers. Pointers carry a wrap bit
(the SQ counts modulo 48 or 12), and age is compared on {wrap, index}.

Ages inside the LSU come from queue positions. Each load records the SQ tail
at its allocation and each store the LQ tail at its own. A store is older
than a load when its SQ pointer is older than the load's snapshot, and a load
is younger than a store when its LQ pointer is at or after the store's
snapshot. ROB ids are used only for flushes and the ordering-flush request.

Load pipe
---------

=====  ======================================================================
Stage  Work
=====  ======================================================================
E0     Issue or replay enters. AGU, misaligned check, LQ read of the entry.
       SQ page-number compare for a translated replay.
E1     DTLB request. Tag RAM read by VA[11:6] in the pipe's own tag copy, with
       the way-valid bits sampled from the state flops. SQ youngest-older select
       on PA[11:3] and byte mask, including the store pipe's write of this
       cycle, and whether the selected store was the only match.
E2     DTLB response, tag compare, page-number compare of the selected store
       and its VA[19:12] against the load's, CSB search on the full doubleword
       address, data RAM read of the hit way (granted by age). Outcome
       decided, LQ entry written.
E3     Wakeup and cancel from flops. Merge of L1, CSB or SQ bytes, alignment and
       extension.
E4     Data, destination and completion from flops.
=====  ======================================================================

The requests of E1 and E2 ignore the same cycle's flush, so no output
depends combinationally on ``i_flush_valid``, and a removed pass is dropped
in E3 and E4. In a cycle granted to the sequencer the oldest replay goes to
pipe 1 (large build).

The outcome in E2 is, in priority order:

#. a fault completes the load
#. a load younger than a pending barrier sleeps (WAIT_BARRIER)
#. a DTLB miss sleeps until a refill
#. a selected store on another page replays at once, unless the load read
   the L1 past it (below)
#. a store that covers part of the load sleeps until it leaves the SQ
#. a covering store without data sleeps until the STD
#. a covering store with data forwards
#. an L1 hit with a granted data read completes, a lost grant replays at
   once, and a miss sleeps until an MSHR has the line

A replay of a translated load sends no DTLB request. It uses the page
number of its LQ entry for the tag compare and for both SQ page compares,
so every pass after the first translation reads the same page, even when
the DTLB has since been refilled with another translation.

A 44-bit compare over 48 stores does not fit next to the E1 select, so the
page number is compared a cycle ahead. A replay of a translated load sends
the page number of its LQ entry to the SQ in E0. The SQ compares it with the
page number of every entry and registers the result, and the E1 select then
takes only the stores on the load's page. The LQ reads that page number
through its own port from the replay flops, so the compare does not follow
the issue index. An entry whose address S2 writes in the E0 cycle was
compared with its old address and stays a candidate, and so does the S2
write of the E1 cycle, which reaches the select through its bypass.

A first pass has no page number before E2, so it selects on the page offset
alone. When the selected store is on another page the load replays at once
from its own snapshot, and the replay passes every older store on another
page in one search. A further page replay needs a store on another page
whose address S2 wrote in the E0 or E1 cycle of the previous replay.

Most such picks are a single store on another page. The SQ keeps VA[19:12]
of each store (``PAGE_HINT_W``) and reads it out in E2 with the page number.
When the selected store was the only older store that matched in E1 and its
VA[19:12] differs from the load's, the load requests its data RAM read as if
no store had been selected, and the page-number compare then decides. If the
pages differ, the store is ignored and the load completes from the L1 and the
CSB in this pass, or replays on a lost grant or sleeps on a miss like any
load. If they are equal (a synonym), the store's outcome applies and the read
is discarded. The choice of the read comes from flops, so the DTLB answer
reaches the data RAM request only through the tag compare.

Only the hit way's data RAM is read, so two loads meet only on one bank and
way. Controller reads come first, then the older load, and two loads reading
one row share the read.

A fill writes a way's tag and state at one edge, and a tag is written only
while its way is Invalid. A load that read the old tag in that cycle also
sampled the Invalid state in E1, so it misses.

Store pipe
----------

=====  ======================================================================
Stage  Work
=====  ======================================================================
S0     Issue or DTLB-miss replay enters. AGU, misaligned check.
S1     DTLB request, from flops. A flush does not withdraw it.
S2     DTLB response. SQ entry written at the end of the cycle (address and
       byte mask, a fault, or a DTLB miss with the VA kept for the replay).
S3     LQ search for younger executed loads, oldest violator to the
       ordering-flush register.
S4     Completion from flops, in the cycle the violation request is visible.
=====  ======================================================================

An STD writes its entry's data in its issue cycle and completes one cycle
later. The address of an LR, SC or AMO stops after its S2 write (fault
cause, VA, AMO function and destination) and has no LQ search and no
completion. Its DTLB request asks for store permission except for an LR. An
STD retires into the entry of the nearest earlier retired STA, SC or AMO,
because no SQ entry comes between a store and its STD.

Store-load ordering
-------------------

A load whose E1 is in or after a store's S2 sees the store through a bypass
into the select. The DTLB answer of the S2 write comes late in the cycle and
is kept out of the priority select: the select picks among the entries that
already hold an address, the written entry is placed against that pick with
this cycle's match vectors but without the answer, and the answer only
chooses between the two, so an STA that misses the DTLB or faults is never
selected. A load whose E1 came earlier has set its executed bit by the
end of the store's S2, so the S3 search sees it. The search skips a load that
forwarded from a store younger than the resolving one. The oldest violator
goes to the request register in ``mfl_alloc``, which keeps the oldest pending
one until a flush covers it.

When the store search and the load-load check both find a load in one cycle,
only the older is sent, and a losing store request trains nothing. A flop per
store-search candidate says whether it is older than the load-load candidate,
so the choice adds no compare after the pick.

Load-load ordering
------------------

The controller drives ``line_event_valid`` from C2 in the cycle it writes a
line's state flop, for every eviction and for a probe that changes the state.
A write to Invalid reaches the way-valid bits sampled in E1 in the same
cycle, so a load whose E1 is in the event cycle or later misses. Only
invalidation is bypassed, because a valid state must never be sampled with
a fill's old tag. The LQ registers an invalidating event and compares it in
the next cycle with every entry, including loads whose E2 update comes in
that cycle, so a load in E1, E2 or E3 at the event is marked. Loads that
forwarded from the SQ are marked too, at worst costing a needless flush.

When a load delivers, its line and LQ pointer are compared in the next cycle
with every marked, executed, younger load of the line, and the oldest match
is sent as a violation in the cycle after, the delivering load's E4. The
named load cannot retire first, because the older load completes only then.

Store path
----------

Stores move from the SQ head into the CSB and from there into the L1. Each
committed byte is visible to loads in at least one of the three in every
cycle, so a drain during a load's search needs no replay:

* The SQ keeps a drained entry's data until the entry is allocated again,
  which is no earlier than the cycle after the drain.
* A store leaving the SQ is merged into the CSB in the same cycle.
* A CSB entry is freed in the cycle the controller answers its write done,
  when the array write has taken effect. A load reading the array in that
  cycle gets the old bytes but still finds the entry. A RAM read and write of
  one row in one cycle return the old contents.

Committed store buffer
~~~~~~~~~~~~~~~~~~~~~~

The CSB holds eight 64-byte entries, each with a line address, data, a byte
mask, a state and its age against the other entries. A store from the SQ head
merges into the open entry of its line. If the line has only a closed entry,
the store takes a new entry behind it, so a line has at most two entries and
the older is never open. The drain waits only when no entry is free, or when
both entries of its line are closed.

=================  ======================================  ===============================
State              Entry                                   Leaves when
=================  ======================================  ===============================
``CSB_OPEN``       takes merges from the SQ                it closes
``CSB_CLOSED``     waits to send its write                 its write is accepted
``CSB_SENT``       write accepted, answer pending          answered: done frees it,
                                                           ``CSB_WR_MSHR`` waits,
                                                           ``CSB_WR_RETRY`` closes
``CSB_WAIT_MSHR``  waits for the MSHR named in the answer  that MSHR's busy bit is clear,
                                                           then it closes and asks again
=================  ======================================  ===============================

The oldest open entry that is not behind another closes when it is full,
when more than half the entries are in use, or after 16 cycles open. An entry
behind an older one stays open until the older write is done. A line event
closes the open entries of its line one cycle later, and ``seq_csb_close``
closes every open entry.

The write request is registered one cycle ahead, held until accepted, and
names the oldest closed entry that is not behind another. A line's younger
entry is sent only after the older is answered done, so stores to one line
reach the array in program order. Writes to different lines may complete out
of allocation order. ``csb_wr_head`` marks a request from the oldest entry.
A load's CSB search takes each byte from the younger entry of its line where
that mask has it, and from the older otherwise.

No entry keeps a permission. Every write asks the controller, which decides
from the line state in its C2, so a probe or eviction only closes the open
entry of the line. A write that reached C2 before the probe is in the
probe's data, and a later one asks for ownership again. An entry is freed
only by a done answer to its own write, so no store is lost or written twice.

Store-set predictor
-------------------

The predictor holds a load until the stores it collided with before have
resolved. The SSIT maps ``ssit_index(pc)`` to a 6-bit store-set id, and the
LFST maps each of the 64 ids to the SQ pointer of the set's last allocated
store. Only LOAD and STA lanes take part. The SSIT ids sit in four copies,
each a ``mfl_ram_1rw`` of 256 rows of four ids (fakeram7_256x32), and lane l
reads copy (l + rot) mod 4. The 1,024 SSIT valid bits and the LFST are flops, so the
periodic clear of the valid bits takes one cycle, at the end of every 2^20-th
cycle after reset (``SSIT_CLEAR_PERIOD_W``).

In allocation cycle A each lane reads its PC's row from its copy, and
``ss_alloc_hold`` is the valid bit or the near-miss bit of each LOAD lane's
PC. In A+1 the LFST is read and written in lane order, so a load after a
store of its set in one group sees that store. In A+2 the predictions go to the LQ and the links to
the previous store of each set go to the SQ. An LFST entry is dropped in the
cycle after its store has left the SQ, so a pointer never aliases a younger
store. A flush drops the group in its A+1 cycle and, in the next cycle,
clears every LFST entry at or beyond the new SQ tail.

Every violation from a store search trains the SSIT indices of the load and
the store to one id: a new one (the store's index modulo 64) if neither has
a valid entry, the existing one if one has, and the smaller if both have.
Training reads both rows, merges the id and writes the two new rows to every
copy. It uses a copy only in a cycle in which no allocation lane reads it.

A pair whose timing collides only now and then would be learned only at its
first flush, so near misses train as well. ``mfl_lq_order`` finds three kinds:

* A load that, in its E2, took its data from an older SQ entry or went to
  sleep on one (WAIT_STD, or WAIT_SQ_DRAIN on a partial cover) without having
  been held on that entry. The store is named by its SQ pointer.
* A load asleep on WAIT_SQ_DRAIN whose dword and bytes the resolve search
  of an older store hits, and which was not held on that store. Such a load
  reads memory only after its store has drained, so it never meets the store
  in the SQ.
* A load that completed in its E2 without a forward and whose dword and bytes
  overlap one of the last four stores to leave the SQ, unless it was held on
  that store. The LQ keeps those four stores with their dword, byte mask, SQ
  pointer and SSIT index (read from the predictor's slot table as the store
  leaves) and compares the load's entry with them in the next cycle. A load
  sent again after an ordering flush often meets an older store this way,
  because the store has retired and drained meanwhile.

Each load pipe has a request port of its own, because aliasing loads often
meet their stores on both pipes in one cycle. A port carries its pipe's near
miss of the first kind, or else of the third, registered and sent in the next
cycle with the load's SSIT index and the store's SQ index (first kind) or
SSIT index (third kind). A near miss of the second kind (the lowest LQ entry
first) takes the lowest idle port and is dropped when none is idle. The
predictor keeps the SSIT index of every SQ slot from its allocation and looks
up a store named by its SQ index there.

A near miss has two effects:

* It sets the load index's near-miss bit, one of 1,024 flops cleared with
  the valid bits. A violation's training request sets it too, so a load
  whose training is dropped is still covered. A LOAD lane whose PC has the
  near-miss bit and no valid entry is held and predicted on the youngest SQ
  entry older than it (its SQ snapshot minus one) instead of on an LFST
  entry. Its prediction is flagged near, and the LQ also holds its first
  issue while any older store in the SQ is not ready, because the store it
  met may be an older one and a scheduler can resolve stores in any order.
* It joins a four-entry near-miss queue with the SSIT index of its store,
  which for the first two kinds is read on arrival because the SQ slot can
  be reused. The ports enter in port order, up to one each a cycle, while
  the queue has room. The queue head starts a training like a violation's
  when no training runs, the buffer is empty and no violation arrives in the
  same cycle. A near miss that finds the queue full is dropped, and the
  load's next near miss asks again.

=====  ==================================================================
Step   Work
=====  ==================================================================
Read   From the cycle after the request. The load row is read from the
       lowest idle copy and the store row from the next, in one cycle or
       two. A row read earlier is kept in a register.
Merge  The cycle after the last read. The id is merged with this cycle's
       valid bits and the new rows and the id are registered.
Write  Each idle copy writes the load row, and the store row in a later
       cycle when the rows differ. Both valid bits are set when the last
       copy is written, which wins over a clear at the same edge.
=====  ==================================================================

From the merge cycle until the last write, a lookup of either index of the
pair is held and takes the merged id from its register. A flush cycle
allocates nothing, so the merge comes no later than the cycle after the
ordering flush when no other training runs. The rotation ``rot`` (a flop)
puts the lowest copy still to be written under lane 3, which short groups
leave idle most often. A training that has not finished 32 cycles after
it started raises ``ss_alloc_block``, which zeroes both free counts, so the
read takes one blocked cycle and the writes at most two. A near miss's
training raises it only while a violation waits in the buffer, so on its own
it waits for idle copies without a limit and costs no allocation cycle. A violation
that arrives during training waits in a one-entry buffer, and one that finds
it full is dropped.

Each SQ entry keeps its link to the older store of its set and two readiness
flops, updated every cycle. The address chain is set when the entry has its
address or a fault and its linked store has left the SQ or has its own chain
set. ``sq_st_ready`` adds the data. A store is therefore ready only when
every older store of its set still in the SQ has an address.

Sleep, wake, replay and hold
----------------------------

A load that cannot complete stays in its LQ entry with a reason. Wake
conditions are levels read every cycle from their owners (SQ data-valid bits
and head, MSHR busy bits). A DTLB refill is an event captured from the cycle
of the sleep write on. A bank collision makes the load eligible at once. Each
cycle the LQ registers the oldest eligible, unheld load for each pipe, which
takes that pipe's next issue slot, and the issue ready is the inverse.

A missing load sleeps with a request pending. The LQ sends the oldest such
request to the controller, which answers that the line is present (replay),
names the MSHR to sleep on, or says that no MSHR may be taken (sleep until
one frees). The request comes from flops and is not withdrawn by a flush, and
the answer for a removed load is ignored.

A load allocated with ``ss_alloc_hold`` gets a pending mark, which its
prediction clears two cycles later, recording the predicted store's SQ
pointer. A flush clears every pending mark. A load is held while it is
pending, or while its predicted store is in the SQ with ``sq_st_ready`` low,
or while it is younger than a pending barrier. The hold bits are registered
from the next state.

Three more holds apply only to the scheduler's first issue and go out on
``o_lq_hold`` alone, because LSU replays come after that issue. A near
prediction holds the load while the oldest SQ entry with ``sq_st_ready`` low
is at or before its predicted store. That entry comes from an age pick over
the occupied SQ slots from the head, the same select tree as the replay
pick. The previous-store hold and the age hold are described next.

The previous-store hold covers the pairs that the predictor has not met yet.
In a loop whose body is long, nearly every ordering flush comes from the first
iteration, on a load that a scheduler picked before the STA of a store close
before it. While at most three quarters of the LQ are free (``PREV_FREE``),
every unissued load is therefore held while the SQ entry before its snapshot
is in the SQ with ``sq_st_ready`` low. The lookup is the same one as for a
predicted store, one bit of ``sq_st_ready`` selected by the snapshot minus
one, and its result is registered. A load is also held in the cycle after
its allocation, because the hold unit sees its snapshot only from its
entry's flops, and a store of its own group is never ready then. When STAs
issue oldest first, the older stores have their addresses by then as well,
unless one of them missed the DTLB.

The hold costs little while the LQ holds enough other ready loads, which is
the case whenever the load pipes limit the rate. With fewer loads in the LQ
a load issues as soon as the scheduler allows. The hold starts at a lower
occupancy than the age hold because an ordering flush empties much of the
LQ, and the loads sent again after it would otherwise run past the stores
around them unchecked. A load held by it is no candidate of the age hold.

The small build leaves the hold out (``PREV_HOLD``). With one load pipe it
meets its load rate without the hold, which would cost it issue slots and
delay loads that the oldest-load bound counts.

The age hold steers a scheduler that picks any ready load. Without it the
oldest unissued load can wait many cycles while younger loads finish, and
the LQ then fills with finished loads that cannot retire. Random picks also
run the loads of pairs that the predictor has not learned yet far ahead of
their stores, and each such load that passes its store costs an ordering
flush. Holding from half the LQ free keeps the issue order close to program
order in both cases. Each entry keeps an unissued flop, set at allocation
and cleared by the scheduler's issue of that entry. While at most half the
LQ is free, every unissued load without another hold is held except the
``AGE_LOADS`` oldest such loads (``LOAD_PIPES``). The rank of each entry is a count of the older candidates,
saturated at ``AGE_LOADS``. For the loads already in the LQ it is a prefix sum
over two copies of the entries, those at or above the head in the first copy
and the others in the second, in log2(2 x ``LQ_ENTRIES``) levels of small
adders. A load held by the near rule or the previous-store hold is no
candidate. Loads allocated in the cycle are younger than every resident
load, so the tree ranks the resident candidates alone and keeps the
allocation inputs, which arrive late in the cycle, out of it. At an
allocated entry the allocated candidates just before it in its group are
added after the tree. In the large build the previous-store hold takes every
allocated load whenever the age hold applies, so none is a candidate there.
A scheduler that takes its oldest ready loads, whose loads are all ready,
makes the same picks with and without the rule.

The LQ drives ``lq_oldest_valid`` and ``lq_oldest_ptr`` from flops: the
oldest unfinished load. A miss request is flagged oldest exactly when
``lq_oldest_ptr`` names its load in the cycle the request is presented,
because both are registered from the same pick. In the same flops the LQ
gives that load's wait (``lq_oldest_wait_valid``, ``lq_oldest_wait_line``).
A load waits for its line from its first translated pass until it completes,
in every state between, unless it is held. This includes a miss request
waiting or accepted, an answer on its way, a sleep on a drain, an MSHR or a
MISS_FULL answer, and a pending replay, so the line is named in the first
cycle that ``lq_oldest_ptr`` names the load. ``lq_oldest_wait_asleep`` and
``lq_oldest_wait_mshr`` add the MSHR while the load sleeps on it, and from
the cycle after a MISS_MSHR answer to the oldest load.

The oldest unfinished load asks for its line once before its own miss in two
cases: while it sleeps on WAIT_SQ_DRAIN, and from a page replay or a wake
from that sleep until the replay's E2, unless it is held. Its request is
flagged oldest and its answer is ignored, because the entry keeps sleeping
on the store or is replayed anyway. The oldest load comes from last cycle's flops, so the request leaves
two cycles after the update at the earliest. After a page replay this is the
cycle in which the replay enters E0, four cycles ahead of the replay's own
miss request, which then joins the MSHR. An invalidating line event for its
line, compared in the next cycle, lets it ask again, and a new pass clears
the mark. When the line was already present, the request can delay a CSB
write by an arbiter slot.

The controller refuses any request to a set in C1 or C2, whatever its age,
so a younger load's request accepted a cycle or two before the oldest
load's would shut the oldest out of its set for up to two cycles. While the
oldest load has a known line and is woken, in a pass or asking (including
its early request), the LQ sends no other candidate to that line's set. The
test uses the registered oldest line (``lq_oldest_wait_line``) and a flag
registered with it, so it adds one set compare before the pick. The wait of
the younger loads ends when the oldest load's request is accepted or the
load sleeps or completes, so it is bounded by the oldest load's own
progress. A load whose first pass has not yet translated its line gets no
such protection.

L1 data cache
-------------

The cache has 64 sets of 64-byte lines, is virtually indexed and physically
tagged (VA[11:6] = PA[11:6]) and keeps MESI, dirty and PLRU bits in flops, so
reset invalidates it in one cycle.

=====  =================================================  ==============================
Array  Organization                                       ASAP7 macro
=====  =================================================  ==============================
Data   8 banks (PA[5:3]) x ways, 64 rows x 64 bits,       fakeregfile_64x64, 64 large,
       1R1W with a bit write mask                         32 small
Tags   one copy per load pipe and one for the             fakeregfile_64x64, 24 large,
       controller, per way 64 rows x 44 bits              8 small
=====  =================================================  ==============================

The controller pipeline serializes every operation that changes cache state.
Fill beats write the reserved way directly as they arrive, outside the
arbiter, and a CSB write that needs the same data RAM's write port in a beat
cycle is answered ``CSB_WR_RETRY``.

Until the refused write is answered otherwise, the MSHRs hold back every read
whose fill would use its way (``o_send_hold_ways``), so only grants requested
before the refusal can refuse it again, at most twice per request. The
oldest load's marked MSHRs are not held, since the write may wait for the
store buffer for any time. Such a read marks its way until its grant has
been written (``o_spared_ways``), and the refused write waits in C0 for that,
so the bound on its refusals stands.

=====  ======================================================================
Stage  Work
=====  ======================================================================
C0     Arbiter pick. Controller tag RAM read of the set.
C1     Tag, state and reservation compare, MSHR search, victim choice.
C2     Decision: answer, MSHR and writeback buffer allocation, probe outcome,
       state and tag writes, line event.
C3     Data RAM read of a victim, a dirty probed line or an atomic's dword.
C4     Read data registered.
=====  ======================================================================

The arbiter order is a deferred victim read that an MSHR with priority waits
for, the oldest load's miss, fill completion, atomic, probe, other deferred
victim reads, CSB write and other misses. An operation whose set is in C1 or
C2 waits. Because every requester sees the same busy sets, only such a
victim read enters the set of a waiting oldest-load miss ahead of it. The
miss waits the two cycles that its set spends in C1 and C2 (longer behind an
atomic's write), and three more for each victim read that its load's MSHR
waits for.

We put those victim reads first because the oldest load's read cannot leave
before them. The oldest load often asks again for a line whose MSHR it has
already allocated or joined (after its early request, or when a pass finds
the MSHR). That request only joins the MSHR, and if it went first it would
hold the set for two cycles and delay the read by up to three.

The set of the busy MSHR that the oldest load sleeps on is reserved from the
first beat of its grant until its fill enters C0. Only the oldest load's
miss, the priority victim read and fills enter a reserved set, so a CSB
write or a younger miss cannot take the set in the cycles before the fill is
ready. Fills of other MSHRs wait only while the beats arrive, so a fill that
the service order puts first can never hold the reserved one back. ``mfl_mshr`` keeps the reservation in flops, started from the D input,
so C0 compares each set with a registered one.

Probes are held by the reservation only in its first 8 cycles and from the
cycle in which the last beat is written until the fill enters. The L2 may
leave any number of idle cycles between the beats, and a probe held for all
of them would stall the probe queue past the probe bound of *Mudflat-LSU
interface*. A probe that enters in the cycle of a last beat that comes 8 or
more cycles after the first delays the fill by one cycle.

A miss allocates an MSHR, evicts its victim at once (dirty data to a
writeback buffer) and reserves the way for the fill. An Upgrade reserves its
Shared line's way the same way. The fill writes the beats, then tag and state,
and clears the MSHR's busy bit once loads can see the state, which wakes its
sleepers. The way stays reserved until the CompAck has left.

The victim is chosen in C1 among the ways of the set that are not kept from
it: a way reserved for a fill or an Upgrade in flight, and the LR window's
way except under ``window_yield``. An Invalid way is taken first, and among
the Invalid ways the first one at or after way (set mod ways), wrapping past
the last way. An empty set therefore fills from way (set mod ways) upwards,
and lines of neighbouring sets sit in different ways, so two loads in one
cycle meet on a data RAM read port only when both their ways and their banks
match. When no way is Invalid, the tree-PLRU way is taken.

Oldest load
~~~~~~~~~~~

The oldest unfinished load's miss must finish within L2 latency plus 24
cycles, so it goes first wherever misses compete. The count starts at the
later of the load's issue and the cycle it becomes the oldest unfinished
load, and ends at its completion. L2 latency runs from the acceptance on A of
the read for the load's line to the last beat of its grant on D. The bound
leaves out the waits that the core or the DTLB controls: the cycles before
the STD of an older store that covers the load has issued, before the STA or
STD of its predicted store has issued, before an older FENCE, AMO, LR or SC
has completed, and before a DTLB miss is refilled. Waits on the LSU's own
drains, replays and misses count. The rules are:

* The last free MSHR is kept for the oldest load and the one before it for
  the CSB.
* Any other miss, and every CSB write, must leave one way of its set
  unreserved or is refused (``MISS_FULL``, ``CSB_WR_RETRY``).
* The last free writeback buffer is kept for the oldest load, which alone
  falls back to a clean victim. A victim whose Writeback the oldest load's
  MSHR waits for (its own line, evicted just before) may take it too.
* Victim reads, A requests and fill completions go in allocation order with
  the oldest load's MSHR first. A victim read that this MSHR waits for (its
  own victim, or its line's dirty copy evicted by another MSHR) is read
  before other victims and enters C0 ahead of fills and of the oldest load's
  miss. Such victims are read
  in allocation order, so the line's dirty copy, whose Writeback the read
  must follow, is read before the MSHR's own victim, which only has to be
  buffered before the read leaves. Once buffered, a
  Writeback that holds back its read leaves C ahead of other Writebacks and
  of a waiting probe answer, and the read is loaded into the A register in
  the cycle that Writeback's last beat is accepted.
* When the oldest load's miss finds its line's dirty copy still in the data
  RAM as another MSHR's unread victim, it gives the free writeback buffer and
  its own C3 read to that copy. Its own dirty victim then waits for a victim
  read of its own, unless a clean victim can be taken instead.
* While the oldest load's line owes its CompAck, no deferred victim read of
  its way runs, because it would take the read port and replay the load.
* An MSHR frees once its CompAck and its victim's WbAck are done, and its busy
  bit pulses again then, because a refused load asks again only when a busy
  bit falls.
* The LR window keeps its way from every victim choice except that of the
  oldest load's miss, which takes it when every other way of the set is
  reserved (``window_yield``). The eviction clears the reservation. Otherwise
  the oldest load would wait for the window to end or for another miss's
  fill. A miss that C1 passes as a younger load's registers the window's way
  as a spare victim, which C2 takes if the miss is the oldest load's there.
* The line that the oldest load waits for is kept from every victim choice
  until the load completes. C1 compares ``lq_oldest_wait_line`` with the set's
  tags. The ways of the MISS_PRESENT answers of the last four cycles are
  also kept, each while its load is the oldest, until the LQ names the line.
  A held load's line is not kept, because a barrier ahead of it may need
  that way for the store buffer.
* The rules above that name the oldest load's MSHR apply to every marked
  MSHR: one that the load allocates or joins as the oldest in C2, and a busy
  one that it sleeps on, because the load may have allocated or joined it
  before it was the oldest. An MSHR answer to the load that is the oldest in
  the answer's cycle marks the MSHR then, a cycle before the LQ names it.
  While a marked MSHR waits for its grant it needs no writeback buffer, so
  the last free one may go to other requests. The CompAck of an MSHR that
  the load only sleeps on is not held for it, since the line is kept by the
  rule above and a held CompAck keeps the MSHR from the next oldest load's
  miss.

A miss has the oldest load's privileges in a stage when its LQ index equals
``lq_oldest_ptr`` in that cycle: the window yield in C1 or C2, and the kept
MSHR, the last writeback buffer, the clean-victim fallback and the front of
the MSHR order in C2. A load that becomes the oldest while its request is in
C1 or C2 therefore has them from that cycle. The C0 pick uses the request's
oldest flag, which the LQ registers from the same state as the pointer.

The marks end with their load. The MSHR file registers ``lq_oldest_ptr`` and
keeps a mark only while the pointer names the same load as in the cycle
before, so every mark ends in the cycle after the LQ names another oldest
load or none. A flush of the oldest load leaves no unfinished load for a
cycle, because an allocation in a flush cycle is dropped, so a new load
that takes the same pointer does not inherit the marks. A deferred victim
read takes its priority in C2 from the marks of that cycle
(``o_wbread_prio``), not from its pick, so its claim on the last writeback
buffer ends with the marks.

A flush can remove a load whose request is in C0 to C2, and the pointer then
names the removed load for one more cycle and a new load at the same index
later. Every privilege of the removed load ends in the flush's cycle. A
request in C1 or C2 has the privileges only as the oldest load's, so the
oldest load's kill bit ends them, and the request takes the kill bit of its
own index from the LQ's kill vector into a flag that it carries from then
on. It allocates no marked MSHR. The kept line, the MISS_PRESENT keeps, the
sleep mark and a held CompAck end with the same bit. The MSHR file ends the
marks with the kill bit of the load named in the cycle before, which owns
every mark, and then drops them from the send order, the kept writeback
buffer, ``o_wbread_prio`` and the kept way of the load's fill, and sets or
keeps no mark. The victim read and fill picks and the Writeback order on C
use the marks from flops in that cycle, because they feed the C0 arbiter.
None of them takes an MSHR or a buffer there.

The kill vector reaches the L1 too late for these uses, so the L1 makes
both kill bits from the flush input itself. The LQ registers the ROB id of
the oldest load with its pointer (``lq_oldest_rob_id``), and the L1 compares
it with ``i_flush_rob_id`` by the LQ's own rule. The MSHR file registers
that id again, with a flag that the load was not removed in that cycle. A
load named and not removed in the cycle before is still in the queue with
the same id, because only an unfinished load is named and a flush never
reaches back to a retired one, so either bit equals the kill vector's bit
for that load. Assertions check both equalities. Each bit drives the last
select of its uses, and the A request pick is made both with the marks and
with the marks ended.

A load that becomes the oldest after its MSHR's CompAck has left and before
its replay is kept only from the next cycle, so a victim chosen in C1 in
that cycle can still take its line.

Probes
~~~~~~

A probe accepted on B enters a four-entry queue in ``mfl_l1d_probe``.
Entries enter the controller in order when their sets are free and are
answered on C in the same order. ``o_l2b_ready`` is a flop, high while the
queue has a free entry.

In C2 a probe meets its line wherever it is. A Modified line is read in C3
and answered ProbeAckData. A dirty victim whose Writeback has not left C is
answered ProbeAck once every such Writeback of the line has left. A Shared
line with an Upgrade out is invalidated and answered ProbeAck, its way stays
reserved, and the MSHR records the loss. A line that is absent, or read by an
MSHR before its grant, is answered ProbeAck and the MSHR is left alone.

Channel C carries one message at a time. An answer and a Writeback that both
wait alternate, and an answer waits for the Writebacks it must follow. A
Writeback that holds back the read of an MSHR with priority goes first.

The bound on the wait for ``o_l2b_ready`` is an estimate with margin, not a
proof. The oldest entry waits behind fill completions, the oldest load's
miss and the priority victim read, for its set, five stages, the first 8
cycles of a reservation of its set and the cycles from the reserved grant's
last beat to its fill, at most two Writebacks and channel C.
``probe_wait_bound_a`` checks it in the L1 unit tests, where
``test_random_probes`` (C ready in 30 % to 100 % of cycles) saw at most 4
cycles in the large build and 8 in the small.

CompAck
~~~~~~~

``mfl_l1d_ack`` sends one CompAck a cycle, lowest MSHR first. A grant for a
CSB write with ``csb_wr_head``, for an atomic, or for the oldest load's miss
(also an MSHR that the oldest load joins before its fill) is held after its
fill until one of these:

* the same CSB entry's next write to the line is answered
* the next atomic request finds the line in C2
* a load data read carries the recorded LQ pointer
* ``lq_oldest_ptr`` no longer names that load
* 32 cycles have passed since the fill completed

Every other CompAck leaves two cycles after its fill's C2, or later when
several are due. ``ack_bound_a`` checks the bound of *Mudflat-LSU interface*,
section CompAck timing. A CSB write to a Shared line that owes its CompAck is
answered ``CSB_WR_RETRY`` instead of allocating an Upgrade.

A miss to a line whose dirty copy is still leaving records the MSHRs holding
that victim, and its read leaves on A once each of those Writebacks has left
C, before the WbAck.

Sequencer
---------

FENCE, AMO, LR and SC take SQ entries, so the SQ is the one ordered list of
barriers, rename's free count bounds them, and the sequencer needs no queue.
Each such entry is pending until the sequencer completes it. The SQ keeps the
oldest pending entry in flops (``sq_barrier_ptr``), which lag allocation by
two cycles. A load allocated with the barrier reaches E2 three cycles after
allocation at the earliest, so the E2 check catches a load issued before its
hold bit rose.

A completion takes effect in its own cycle. Only the oldest pending entry
completes, so the SQ keeps a second register with the pending entry behind
the oldest one, or failing that the first barrier of the last allocation
group. In a cycle with ``seq_done`` whose head is the entry that the
pointer names, the SQ drives the second register instead. The hold bits,
the barrier wakes and the E2 check therefore see the completed barrier gone
at once, and the hold bits fall in the cycle after the completion.

The sequencer works on the SQ head. It starts when the head is pending, its
ROB id is at the ROB head, and the CSB is empty, and until then it holds
``seq_csb_close``. A FENCE completes at once. An LR, SC or AMO with a faulted
address completes with the exception, an LR mapping the SQ's store cause to
the load cause (6 to 4, 7 to 5, 15 to 13). Otherwise, once an SC or AMO has
its STD, the sequencer sends one request to the L1 and repeats it after
``ATOM_MSHR`` (when that busy bit falls) or ``ATOM_RETRY``. The value goes to
pipe 0 in a slot claimed from the LQ, never in two cycles in a row, and
``seq_done`` clears the pending bit.

In the controller an atomic needs its line Exclusive or Modified. Otherwise
it allocates an MSHR like a CSB write and may take the MSHR before the oldest
load's last one. On a unique hit it runs through the atomic stages below. The
set stays busy for the whole operation, so a probe waits until the write is
done. An SC is decided by the reservation alone, because every probe and
eviction of the line clears it.

=====  ======================================================================
Stage  Atomic
=====  ======================================================================
C2     Decision. ``ATOM_MSHR``, ``ATOM_RETRY`` and a failing SC answered next
       cycle. An LR sets the reservation and every SC clears it. PLRU touch.
C3     Dword read.
C4     Old dword registered.
C5     New dword registered (``mfl_amo_alu``), ``atom_perform``, ``atom_cancel``
       sampled.
C6     Write and state to Modified at the same edge, later while a fill beat
       holds the RAM. ``ATOM_DONE`` next cycle.
=====  ======================================================================

The state becomes Modified through a second write port of the state flops in
``mfl_l1d_state``, in the cycle of the dword write and only for a write that
was not cancelled, so a cancelled write leaves the state as it was. The
atomic's set stays out of C1 and C2 until the write is done, so the two ports
never write one set in a cycle (``modify_apart_a``). ``ATOM_DONE`` comes no
earlier than the write, so the loads behind the atomic see it.
``o_seq_perform_valid`` is ``atom_perform`` of a micro-op that no flush has
removed, and ``atom_cancel`` is high once it is removed, also by a flush in
the perform cycle. A request not yet accepted is withdrawn in the cycle
after the flush.

The reservation is a valid bit and a line address in the controller. While
its window is open, a probe to the line stays in the probe queue and the
line's way is no victim. ``atom_resv_clear`` clears it in the cycle after a
flush removes an accepted LR or SC that has not retired, or after that
request's answer if later.

After its completion the sequencer keeps the micro-op (``SEQ_HELD``) until the
SQ head shows another entry, two cycles after the retire. A flush that removes
it there sends ``atom_resv_clear`` for an LR or SC, and
``a_no_flush_after_perform`` checks that no flush removes an announced AMO or
SC until then. The sequencer starts the next head in the cycle the head
changes, so holding costs no cycle.

Signals between units
---------------------

The cover points of *Mudflat-LSU verification* watch these signals.

=============================  ===========================================================
Signal (source to sink)        Meaning
=============================  ===========================================================
``violation_valid``,           LQ to ``mfl_alloc``: a violation, from a store's search
``violation_train``            when ``violation_train`` is set, else load-load
``line_event_valid``,          L1 to LQ and CSB, from C2: the line's state flop is written
``line_event_line``,           at the end of this cycle, to Invalid (1) or Shared (0)
``line_event_invalid``
``ss_alloc_block``             store set to top, flop: a training has run 32 cycles
                               without finishing, so both free counts read zero
``csb_wr_valid``,              CSB to L1: a write request, from the oldest entry when
``csb_wr_head``                ``csb_wr_head`` is set
``sq_head_kind``               SQ to sequencer, flop: kind of the head entry
``seq_csb_close``              sequencer to CSB: close every open entry
=============================  ===========================================================

Ownership prefetch (specified, not yet built)
---------------------------------------------

This section specifies a change that the RTL does not have yet. It was
model-checked (`controller` model, prefetch scope) and reviewed before its
RTL (findings 7.1 to 7.6 of the review table), and the rest of this document
describes the RTL as it is. The change has three parts: the ownership
prefetch below, a ReadUnique instead of a ReadShared for the oldest load's
early request while it sleeps on a partly covering store to its own line,
and a wake of loads refused for lack of an MSHR by an MSHR freeing (a
per-MSHR freed bit that the LQ reads, with the copy of the cycle before),
which replaces the busy bit held one cycle past the entry.

A store can be written to the L1 only while its line is Exclusive or
Modified. Without a prefetch the ownership request leaves when the store's
CSB entry writes, after the store has retired, so a store that waits behind
others to absent lines waits for two L2 round trips. The L1 therefore asks
for ownership as soon as a plain store's address is known.

The request is taken from the store pipe's S3 LQ search (``lq_search_valid``
and the line of ``lq_search_dword``). That search runs only for a plain STA
whose DTLB answer was a hit without a fault, and not for a store removed by
a flush in its S3 cycle. An LR, SC or AMO makes no search and no prefetch. An
STA that missed in the DTLB makes its request when its replay translates.

``mfl_l1d_prefetch`` registers the line and compares it in the next cycle
with its queue, a FIFO of ``PREFETCH_ENTRIES`` = 4 line addresses in flops.
The line is dropped when an entry holds it already or the queue is full, and
otherwise written at the tail. The head is the controller's lowest arbiter
request and leaves the queue when it enters C0. The queue never stalls the
store pipe, a flush does not remove an entry, and reset empties it.

In C1 a prefetch makes the same lookup as a miss, and C2 decides:

==========================================  ========================================
Line at the lookup                          Decision
==========================================  ========================================
Exclusive or Modified                       dropped
read by a busy MSHR                         merged: dropped, the MSHR is unchanged
Shared, its grant owing its CompAck         dropped
Shared                                      Upgrade, reserving the line's way
absent                                      ReadUnique, with a victim as for a miss
==========================================  ========================================

A new MSHR is taken under the rules of a younger load's miss: at least three
MSHRs free (never the one kept for the oldest load nor the one kept for the
CSB and the sequencer), one way of the set left unreserved, and a dirty victim
only with a writeback buffer to spare and no deferred victim read waiting.
Otherwise the prefetch is dropped, and the CSB write asks for the line when
it comes as it does without a prefetch. A prefetch sends no answer and no
line event of its own. Its victim's eviction, the wait of its read for a
Writeback of its line, its request on A and its fill are those of any MSHR.

A prefetch has no requester, so its grant is acknowledged as the fill
completes, like every grant that is not held. If the oldest load joins the
MSHR before its fill (a miss that meets the busy MSHR with the oldest flag),
the MSHR moves to the front and its CompAck is held for that load, as for any
MSHR that the oldest load joins. A CSB write or an atomic that meets a
prefetch's MSHR waits on its busy bit (``CSB_WR_MSHR``, ``ATOM_MSHR``) and
does not change its CompAck.

Before its grant a prefetch's MSHR meets probes as any read or Upgrade does:
its line is absent, or Shared under an Upgrade, and the probe is answered
ProbeAck. The L2 sends no probe between the grant and the CompAck, which is
two cycles after the fill's C2, and from then on the line is an ordinary line
of the array that probes and victim choices treat like any other. Its way is
reserved from the allocation until the CompAck has left. A flush that removes
the store changes nothing: the line is installed and later evicted as any
line, which costs a fill, an MSHR for a round trip and possibly a victim.

A prefetch can delay an operation on its own set by up to two cycles, the
time it spends in C1 and C2.

The controller model of *Mudflat-LSU protocol models* settled two of these
rules. Without the CompAck at fill, a prefetch's MSHR and way stay held with
no requester to release them. Without the drop for a Shared line that owes
its CompAck, a prefetch opens a second MSHR and an Upgrade for the line
while its grant is still open, which the L2's one transaction per line
forbids (only the ``CSB_WR_RETRY`` rule guarded this before, and a prefetch
has no retry). The model also showed that a prefetch's request and grant,
queued ahead of later ones on A and D, lengthen the longest drain, so its
progress limit grew from 40 to 50 cycles.
