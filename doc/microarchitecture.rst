Mudflat-LSU microarchitecture
=============================

The LSU holds the load queue (LQ), the store queue (SQ), the committed store
buffer (CSB) and a private, coherent, write-back L1 data cache with its MSHRs.
It runs on one clock at 400 MHz (2.5 ns) with one synchronous active-low reset
and has no clock-domain crossings. The port-level behaviour is specified in
the interface document. This note describes how the units produce it.

Units
-----

======================  ==============================================================
Unit                    Holds and does
======================  ==============================================================
``mfl_lsu``             Top level: instances, wiring and reset gating of the outputs.
``mfl_alloc``           Lane assignment of LQ and SQ indices, STA/STD pairing, the
                        ordering-flush request register.
``mfl_load_queue``      LQ entries and pointers, E2 updates, sleep and wake, replay
                        pick.
``mfl_lq_hold``         Pending marks and predicted stores of the loads, hold bits.
``mfl_lq_order``        Store-resolve violation search, line marks, load-load check,
                        the violation request and its training indices.
``mfl_lq_resolved``     Resolved bits per SQ slot, which allow a narrowed search.
``mfl_lq_miss``         Miss request pick and the oldest unfinished load.
``mfl_lq_age_pick``     Oldest-first pick over the LQ, used by the replay, miss,
                        violation and load-load picks.
``mfl_load_pipe``       One per load pipe: AGU, DTLB request, SQ and CSB searches,
                        tag compare, data read, merge, extension, wakeup and result.
``mfl_store_pipe``      STA pipe (AGU, DTLB, SQ address write, LQ search, completion)
                        and the STD port.
``mfl_store_forward``   One per load pipe: the youngest-older select in E1 and the
                        forwarded data in E2.
``mfl_store_queue``     SQ entries and pointers, STA/STD fill, retire and commit,
                        youngest-older select per load pipe, DTLB-miss replay, drain,
                        store-set links and per-entry readiness.
``mfl_store_set``       SSIT and LFST, lookup at allocation, training on ordering
                        violations, periodic clear of the SSIT.
``mfl_store_buffer``    Eight 64-byte write-combining entries written to the L1.
``mfl_atomic``          FENCE, AMO, LR and SC at the ROB head: barrier drain, requests
                        to the L1, perform handshake, result on pipe 0, completion.
``mfl_amo_alu``         AMO and SC write data from the old dword, inside
                        ``mfl_l1d_atom``.
``mfl_l1d``             Load data read grant, the CompAck inputs and the instances of
                        the parts below.
``mfl_l1d_ctrl``        Controller pipeline from the C0 arbiter to the C4 read data,
                        including the hold of stores refused for a fill beat.
``mfl_l1d_atom``        Atomic stages after C2 (dword read to write), the atomic's
                        answer, and the LR/SC reservation with its window.
``mfl_l1d_state``       MESI state, dirty and PLRU flops, the way-valid bits of the
                        load pipes and the victim choice.
``mfl_l1d_arrays``      Tag and data RAMs behind the RAM wrappers.
``mfl_mshr``            MSHRs, writeback buffers, channels A and D, and the
                        Writebacks offered to channel C.
``mfl_l1d_decide``      Decision of the controller pipeline in C2: answers, MSHR and
                        buffer allocation, eviction, probe outcome, state writes and
                        line events.
``mfl_l1d_probe``       Probe queue, channel B, and channel C shared between probe
                        answers and Writebacks.
``mfl_l1d_ack``         CompAck timing per MSHR and channel E.
``mfl_ram_1r1w``,       RAM wrappers: behavioural models in simulation, ASAP7 macros
``mfl_ram_1rw``         when ``MFL_ASAP7_MACROS`` is defined.
======================  ==============================================================

Each queue owns its head and tail pointers. ``mfl_alloc`` reads the two tails
and hands out per-lane pointers, so a flush rolls a tail back inside the queue
that saw which of its entries died. Queue pointers carry a wrap bit, and the
SQ counts modulo 48 (or 12), so age is compared on {wrap, index}.

Ages inside the LSU come from queue positions. Each load records the SQ tail
at its allocation, and each store records the LQ tail at its own. A store is
older than a load when its SQ pointer is older than the load's snapshot, and a
load is younger than a store when its LQ pointer is at or after the store's
snapshot. ROB ids are used only for flushes and for the ordering-flush request.

Load pipe
---------

=====  ======================================================================
Stage  Work
=====  ======================================================================
E0     Issue or replay enters. AGU (base plus offset), misaligned check, LQ
       read of the entry (age, SQ snapshot, and the stored fields of a replay).
E1     DTLB request. Tag RAM read by VA[11:6] in the pipe's own tag copy, with
       the way-valid bits sampled from the state flops. SQ youngest-older select
       on PA[11:3] and byte mask, including the address the store pipe writes
       in this cycle.
E2     DTLB response. Tag compare. Page-number compare of the selected store.
       CSB search on the full doubleword address. Data RAM read of the hit way
       in the load's bank, granted by age. Outcome decided, LQ entry written.
E3     Wakeup and cancel from flops. Merge of L1, CSB or SQ bytes, alignment and
       extension.
E4     Data, destination and completion from flops.
=====  ======================================================================

The requests of E1 and E2 (DTLB, tag and data reads, SQ and CSB searches, the
LQ update) leave without the same cycle's flush, so no top-level output of the
pipe depends on ``i_flush_valid`` in the same cycle. A pass that the flush
removes is dropped in E3 and E4, and its requests are harmless. In a cycle
granted to the sequencer the oldest replay goes to pipe 1 (large build).

The outcome in E2 is, in priority order: a fault completes the load; a load
younger than a pending barrier sleeps with WAIT_BARRIER; a DTLB
miss sleeps it until a refill; a selected older store whose page number
differs replays it at once with its search narrowed (below); a selected store
that covers only part of the load sleeps it until that store leaves the SQ; a
covering store without data sleeps it until the STD; a
covering store with data forwards; otherwise an L1 hit whose data read is
granted completes, a lost grant replays at once, and a miss sleeps until an
MSHR has the line.

The E1 select compares only the page offset, so it can pick a store in
another page. On a page-number mismatch in E2 the load replays at once with
its search bound moved to that store's pointer, so the next pass selects only
among older stores. This is allowed only when every store between the
mismatched one and the load has its address (the LQ keeps a resolved bit per
SQ slot, set by the store-resolve search and cleared when the head passes the
slot) and the mismatched store is still in the SQ and younger than its head
when the outcome is written. A store that drained in the load's E1 cycle has
left by then, so its load runs again with its own bound. A store in that range
that resolved earlier did not match the page offset and cannot change, and
one that resolves later runs the violation search, which sees the load once
it has executed. Otherwise the load sleeps until the mismatched store leaves
the SQ or a store in the range resolves, and then runs with its own bound.
The original bound returns as soon as the SQ head is at or past the narrowed
one, by an age compare made at each read.

Only the hit way's data RAM is read, after the tag compare, so two loads meet
only on one bank and way in different sets. The controller's reads come
first, then the older load. Two loads reading one row share the read.

The way-valid bits are sampled in E1 together with the tag read. A fill writes
a way's tag and its state at the same clock edge, and a way's tag is written
only while the way is Invalid. A load that read the old tag in the write cycle
therefore also sampled the old Invalid state, and misses. This is the
architecture's rule that the state becomes visible to an E2 compare no
earlier than the second cycle after the tag write.

Store pipe
----------

=====  ======================================================================
Stage  Work
=====  ======================================================================
S0     Issue or DTLB-miss replay enters. AGU, misaligned check.
S1     DTLB request, from flops. A flush in S1 does not withdraw it, and the
       answer of a removed STA is ignored.
S2     DTLB response. SQ entry written at the end of the cycle (address and
       byte mask, a fault, or a DTLB miss with the VA kept for the replay).
S3     LQ search for younger executed loads, oldest violator to the
       ordering-flush register.
S4     Completion to the ROB from flops, in the cycle the violation request
       becomes visible.
=====  ======================================================================

An STD writes its entry's data in its issue cycle and completes one cycle
later. The address of an LR, SC or AMO leaves the pipe after its S2 write: it
writes the fault cause, the VA, the AMO function and the destination into its
entry and has no LQ search and no completion. Its DTLB request asks for store
permission except for an LR. An STD retires into the entry of the nearest
earlier retired STA, SC or AMO, because an STD always follows its store with
no SQ entry between them.

Store-load ordering
-------------------

A load that selects in E1 in the cycle of a store's S2 write, or later, sees
the store through the bypass of the S2 write into the select. A load whose E1
came earlier has written its executed bit at the end of its E2, which is no
later than the end of the store's S2, so the store's S3 search sees it. The
LQ records the SQ pointer a load forwarded from, and a load that forwarded
from a store younger than the resolving one is skipped, because that store
covered every byte. The oldest violator goes to the ordering-flush register in
``mfl_alloc``, which keeps the oldest pending one until a flush covers it.

The request carries ``violation_train`` with the SSIT index of the load,
computed from its PC at allocation, and that of the store, which comes with
the search. The load-load check below uses the same output. When both checks
find a load in one cycle, only the older request is sent, and a store's
request that loses trains nothing. Each candidate of the store's search
carries a bit, from flops, that tells whether it is the same as or older than
the load named by the load-load check, so the choice adds no compare after
the pick.

Load-load ordering
------------------

Two loads to one address must never see new data and then old. When the L1
reports a line event with ``line_event_invalid`` set, every executed load of
that line is marked. The event is registered and compared with every entry in
the next cycle. That compare covers the executed loads and the loads whose E2
update comes in that cycle, so a load in E1, E2 or E3 at the event is marked.
A load in E1 has sampled its way-valid bits before the state write and can
still hit. Marking a load that read the new state costs at most a needless
flush. The L1 must give the event in the cycle it writes the state flop or in
the cycle after. A load whose E1 comes later misses.

When a load delivers (an E2 update with LD_DONE), its line and LQ pointer are
registered. In the next cycle they are compared with every marked, executed
load of the line that is younger than it, and the oldest match is registered.
In the cycle after, which is the delivering load's E4, its ROB id goes out as
a violation. The named load cannot retire before the request is seen, because
the older load completes only in that cycle. A flush that removes the named
load before or in the request cycle drops the request. A load that delivered
before the event raises nothing, because the check runs only at a delivery.
Loads that forwarded from the SQ are marked as well, which is conservative.

Forwarding and the store path
-----------------------------

Stores move from the SQ head into the CSB and from there into the L1, and at
every cycle each committed byte is visible to loads in at least one of the
three:

* The SQ keeps a drained entry's data and data-valid bit until the entry is
  allocated again, which cannot happen before the cycle after the drain. A
  load that selected the entry in E1 in its drain cycle reads its data in E2.
* A store leaving the SQ is merged into the CSB in the same cycle.
* A CSB entry is freed only in the cycle the controller answers its write,
  and the array write has taken effect by then. A load reading the array in
  that cycle gets the old bytes but still finds the CSB entry, and one in the
  next cycle finds the new bytes in the array. A RAM read and a write to one
  row in one cycle return the old contents.

The SQ search and the CSB search therefore need no replay for a drain that
lands while a load is in flight (design-review finding 2).

Committed store buffer
----------------------

The CSB holds eight 64-byte entries, each with a line address, data, a byte
mask, a state and its age relative to the other entries. A store from the SQ
head merges into the open entry of its line. If the line has only a closed
entry, the store takes a new entry placed behind it, so a line has at most two
entries and the older one is never open. The drain waits only when no entry
is free, or when the younger entry of its line has closed as well. An entry
answered done can be taken again in the answer cycle, because its bytes are
in the array from the next cycle on.

=================  ======================================  ===============================
State              Entry                                   Leaves when
=================  ======================================  ===============================
``CSB_OPEN``       takes merges from the SQ                it closes (below)
``CSB_CLOSED``     waits to send its write                 its write is accepted
``CSB_SENT``       write accepted, answer pending          answered: done frees the entry,
                                                           ``CSB_WR_MSHR`` waits for the
                                                           MSHR, ``CSB_WR_RETRY`` closes
``CSB_WAIT_MSHR``  waits for the MSHR named in the answer  that MSHR's busy bit is clear,
                                                           then it closes and asks again
=================  ======================================  ===============================

The oldest open entry that is not behind another one closes when it is full,
when more than half the entries are in use, or when it has been open for 16
cycles (design-review finding 9). An entry behind an older one stays open and
merges until the older write is done, because it could not be sent before
then anyway. A line event from the controller closes every open entry of that
line one cycle after the event. While the sequencer holds ``seq_csb_close``
every open entry closes, also one behind an older entry of its line, and the
entries are written oldest first.

The write request is registered one cycle ahead and held until accepted. It
names the oldest closed entry that is not behind another one. The younger
entry of a line is therefore sent no earlier than the cycle after the older
write is answered done, and the stores to one line reach the array in program
order. Writes to different lines can complete out of allocation order, which
RVWMO allows for stores to different addresses, and a FENCE will wait for an
empty CSB. ``csb_wr_head`` is set when the request comes from the oldest entry
in the CSB. It can rise while a refused request waits, when the entry ahead of
it leaves.

A load's CSB search in E2 compares the line of every entry and takes each byte
from the younger entry of the line where its mask has the byte, and from the
older entry otherwise. The merge adds one byte select after the two
AND-OR selects of the entries.

No entry keeps a permission for its line. Every write asks the controller,
which decides from the line state in its own C2, and every answer other than
done sends the write again. A probe or an eviction therefore needs the CSB
only to stop merging into the open entry and write it soon. The outcome
depends on where the entry is when its line becomes Invalid or Shared:

* Open: it closes, and its write is answered ``CSB_WR_MSHR`` and asks again
  once the MSHR has the line. Stores drained after the close take an entry
  behind it.
* Closed and not yet accepted: the same, as its write sees the new state.
* Accepted: the set-busy rule keeps the probe out of C1 and C2 while the write
  is there. A write that reached C2 first is done, and its bytes are in the
  probe's data. A write accepted after the probe sees the new state.
* Waiting for its MSHR: it asks again once the MSHR is no longer busy, so a
  probe between the fill and that write makes it request ownership again.

No store is lost or written twice, because an entry is freed only by a done
answer to its own write, and a line's younger entry waits for that answer.

Store-set predictor
-------------------

The predictor holds a load back until the stores it has collided with
before have resolved. The SSIT maps ``ssit_index(pc)`` to a 6-bit store-set
id, and the LFST maps each of the 64 ids to the SQ pointer of the last store
of the set allocated so far. Only LOAD and STA lanes take part. LR, AMO and SC
are never predicted or linked, and an STD lane carries no PC of its own.

===========  ==============================================  ==========================
Table        Organization                                    Storage
===========  ==============================================  ==========================
SSIT ids     four copies, one per allocation lane, 256 rows   ``mfl_ram_1rw``, one
             of four 6-bit ids (24 of 32 bits)                fakeram7_256x32 per copy
SSIT valid   1,024 bits                                       flops
LFST         64 x {valid, SQ pointer}                         flops
===========  ==============================================  ==========================

The ids need no valid bit of their own in the RAM, because the valid bits sit
in flops so that the periodic clear takes one cycle. They are cleared at the
end of every 2^20-th cycle after reset (``SSIT_CLEAR_PERIOD_W``), and the
RAM contents stay as they are.

Lookup
~~~~~~

=====  =====================================================================
Cycle  Work
=====  =====================================================================
A      Lane c drives the row of its PC into copy c. ``o_alloc_hold`` is the
       valid bit of each LOAD lane's PC, combinationally, so a load without
       a store set is never held.
A+1    The id is read out of the row. The LFST is read and written in lane
       order, so a load after a store of its set in the same group sees that
       store. A store writes its own pointer into its set's entry.
A+2    Predictions (``o_ld_pred_*``) and store links (``o_st_link_*``) leave
       from flops.
=====  =====================================================================

A load gets a prediction exactly when it was held at allocation. The
prediction names the LFST entry of its set, if that entry is valid. A store
with a valid SSIT entry gets a link, which names the previous LFST entry of
its set, so the SQ knows the older store of the same set.

An LFST entry is dropped in the cycle after its store has left the SQ (its
pointer is older than the SQ head), so a stored pointer is never a full queue
behind and never aliases a younger store. A resolving STA does not clear its
entry, because the SQ chain below needs the link. A load predicted on a store
that already has its address and data is not held by the LQ.

A flush drops the group in its A+1 cycle, so nothing allocated before the
flush leaves the predictor afterwards. Predictions and links already on the
outputs in the flush cycle are valid for the entries that survive it. In the
cycle after the flush, every LFST entry that points at or beyond the new SQ
tail is cleared. The entry of a set whose last store was removed is cleared
rather than rolled back, so the set loses its older stores until the next
store of the set is allocated.

Training
~~~~~~~~

Every violation found by a store's LQ search trains the pair of SSIT indices
of the load and the store. Both get one id:

* a new one, the store's index modulo 64, if neither has a valid entry;
* the existing one if exactly one has;
* the smaller of the two if both have.

Training reads both rows, merges and writes every copy, which may change two
rows of a one-port RAM. It runs as a short sequence that owns the RAM port,
and ``o_alloc_block`` is a flop that is high in exactly those cycles. The top
forces both free counts to zero while it is high, so no allocation reads the
SSIT then, and an assertion checks it.

=====  ============  ===============================================================
Cycle  Block         Work
=====  ============  ===============================================================
T      low           Request registered. Allocation in this cycle proceeds.
T+1    high          Load row read from copy 0, store row from copy 1.
T+2    high          Id merged with the valid bits of this cycle. Load row (with the
                     store's slot too, when both share a row) written to every
                     copy. Both valid bits set, which wins over a clear at the same
                     edge.
T+3    high if the   Store row written to every copy.
       rows differ
=====  ============  ===============================================================

A request that arrives while training runs is dropped and not queued. The
flush it causes makes the pair run again, so a dropped pair trains on a later
violation.

Store-set links in the SQ
~~~~~~~~~~~~~~~~~~~~~~~~~

Each SQ entry keeps the SSIT index of its PC. The STA's S2 write reads it out
on ``o_sta_ssit_idx``, and the store pipe carries it with the S3 search to the
LQ, where it goes with a violation to training.

A link arriving two cycles after allocation records the older store of the
set in the entry. Each entry has two readiness flops, updated every cycle
from this cycle's STA and STD writes as well as the stored bits:

* address chain: the entry has its address or a fault, and its linked store
  has left the SQ or has its own address chain set;
* ``o_st_ready``: the address chain and the data.

The chain therefore resolves one link a cycle, and a store is ready only when
every older store of its set still in the SQ has an address (second-review
case 6). A free entry, or one leaving or removed in this cycle, reads ready.
An allocation clears both flops and the link, and an AMO or SC entry is never
linked. The linked pointer is always fewer than ``SQ_ENTRIES`` positions older
than its store, because the LFST drops a store once it has left.

Sleep, wake and replay
----------------------

A load that cannot complete stays in its LQ entry with a reason. Wake
conditions are levels read every cycle from their owners: the SQ's data-valid
bits and head pointer, the MSHRs' busy bits. A DTLB refill is an event that
the LQ captures from the cycle of the sleep write on. A bank collision makes
the load eligible at once.

Each cycle the LQ picks the oldest eligible load for each pipe and registers
the pick, which takes that pipe's issue slot in the next cycle. The issue
ready is the inverse of that register. A held load is not picked.

A load that misses sleeps with a request pending. The LQ sends the oldest
such request to the controller, which answers that the line is present
(replay), names the MSHR to sleep on (a new one or the one already fetching
the line), or says that no MSHR may be taken (sleep until one frees).

Hold bits
---------

A load allocated with ``ss_alloc_hold`` set gets a pending mark. Its
prediction comes two cycles later and names it by its LQ pointer. The
prediction clears the mark and records the predicted store's SQ pointer, if
a store is predicted. A prediction whose pointer does not name an allocated
entry belongs to a flushed load and is dropped. A flush clears every pending
mark, because the predictor drops the predictions it still has in flight.

A load is held while it is pending, or while its predicted store is at or
after the SQ head and that store's ``sq_st_ready`` bit is low. The predicted
store is older than the load and at most SQ_ENTRIES behind its snapshot, so
only its place against the head needs a check. The hold bits are registered
from the next state, so a load allocated in cycle t is held from t+1, and a
load is released in the cycle after its store's ready bit rises. A load can
be held after its issue only when a prediction names a load allocated
without a hold, and the replay pick then waits for it as well. An assertion
checks at each first E2 update that the load was not held at its issue.

The LQ also drives ``lq_oldest_valid`` and ``lq_oldest_ptr`` from flops: the
oldest load that has not finished, the same one whose miss requests are
flagged oldest. Both describe the previous cycle's states.

L1 data cache
-------------

The cache has 64 sets of 64-byte lines, is virtually indexed and physically
tagged (VA[11:6] = PA[11:6]) and keeps MESI state, dirty and PLRU bits in
flops, so reset invalidates it in one cycle.

===========  =================================================  ==============================
Array        Organization                                       ASAP7 macro
===========  =================================================  ==============================
Data         8 banks (PA[5:3]) x ways, 64 rows x 64 bits,       fakeregfile_64x64, 64 large,
             1R1W with a bit write mask                         32 small
Tags         one copy per load pipe and one for the             fakeregfile_64x64, 24 large,
             controller, per way 64 rows x 44 bits              8 small
===========  =================================================  ==============================

The controller pipeline serializes every operation that changes cache state:
fill completion, store-buffer writes, MSHR allocation with victim eviction,
probes, and later atomics. Fill beats write the reserved way directly as
they arrive, outside the arbiter. A store-buffer write that needs the same
data RAM's write port in a beat cycle waits, so no byte of either is lost.

=====  ======================================================================
Stage  Work
=====  ======================================================================
C0     Arbiter pick. Controller tag RAM read of the picked set.
C1     Tag and state compare, MSHR search by line, victim choice.
C2     Decision: answer to the LQ or CSB, MSHR and writeback buffer
       allocation, probe outcome, state and tag writes, line event.
C3     Data RAM read of a victim or of a dirty probed line.
C4     Read data into the writeback buffer or the probe queue entry.
=====  ======================================================================

The arbiter takes, in priority order, a fill completion, the oldest load's
miss, a probe, a deferred victim read, a CSB write and other misses. An
operation whose set is in C1 or C2 waits, so two operations on one set are
never in C1 and C2 together.

Misses allocate an MSHR, choose and evict the victim at once (dirty data to a
writeback buffer, sent as two beats on channel C), and reserve the way for the
fill. An Upgrade reserves its Shared line's way in the same way. The fill
writes the beats, then the tag and state, and clears the MSHR's busy bit once
loads can see the state, which wakes the loads sleeping on it. The way stays
reserved until the MSHR's CompAck has left, so a filled line is not a victim
before its requester has tried it.

The oldest unfinished load's miss must be served within the L2 latency plus
24 cycles, so it is put first wherever misses compete:

* The last free MSHR is kept for the oldest load and the one before it for
  the CSB.
* A miss that is not the oldest load's, and every CSB write, must leave one
  way of its set unreserved, or it is answered MISS_FULL (CSB_WR_RETRY).
* The last free writeback buffer is kept for the oldest load's MSHR. A younger
  load whose dirty victim finds no buffer is answered MISS_FULL and asks
  again, instead of holding an MSHR. Only the oldest load falls back to a
  clean victim.
* Victim reads, channel A requests and fill completions are served in
  allocation order, with the oldest load's MSHR moved to the front, and its
  miss request comes right after fill completions at the arbiter.
* While the oldest load's filled line still owes its CompAck, its way is
  reserved in every set and no deferred victim read of that way is picked. A
  victim read in C3 takes the read port of that way's data RAM and would
  replay the load.
* An MSHR frees once its CompAck and its victim's WbAck are done, which is
  often well after its busy bit fell (up to 32 cycles for a held CompAck). Its
  busy bit is raised again in the cycle after it frees, because a load
  answered MISS_FULL asks again only when a busy bit falls. A load refused
  while the oldest load's grant was held would otherwise sleep until an
  unrelated fill, after it had become the oldest itself.

A CSB write that meets a fill beat on one data RAM is answered CSB_WR_RETRY.
Until that entry gets another answer, no new read request is sent for the same
way, so a store is refused at most twice for each read already outstanding on
its way.

Probes
~~~~~~

A probe accepted on B is written into a four-entry queue in
``mfl_l1d_probe``. Entries enter the controller in order, one per cycle when
their sets are free, and are answered on C in the same order. ``o_l2b_ready``
is a flop that is high while the queue has a free entry, and so also in the
first cycle after reset. In C2 a probe meets
the line wherever it is:

=============================  ==================================================
Line                           Outcome in C2
=============================  ==================================================
In the array, S, E or M        State written to Shared (ProbeShared) or Invalid
                               (ProbeInvalidate), line event. A Modified line is
                               read in C3 and answered ProbeAckData.
Absent, or read by an MSHR     ProbeAck. An MSHR before its grant is left alone.
before its grant
Dirty victim whose Writeback   ProbeAck, held until every such Writeback of the
has not left C                 line has left (the victim may still be in the data
                               RAM or in a buffer)
Shared, with an Upgrade out    ProbeAck after the state write. The way stays
                               reserved, and the MSHR records the loss.
=============================  ==================================================

An Upgrade that has not yet left on A when its copy is taken is sent as
ReadUnique. One already on A is answered GrantData by the L2, which fills the
reserved way with its tag. A dataless Grant after the loss, and a probe whose
line has an MSHR that received a grant and has not sent its CompAck, stop the
simulation by assertion.

Channel C carries one message at a time. When an answer and a Writeback both
wait, they alternate. The answer at the head of the queue waits for the
Writebacks it was told to follow. Each MSHR marks its victim's Writeback sent
when the last beat is accepted, which releases those answers and any read for
the line.

While C accepts in every cycle, a probe waits at most 64 cycles for
``o_l2b_ready``, plus the 64-cycle LR window when the reserved line's probe
blocks the queue (``probe_wait_bound_a`` allows 128, and counts only cycles in
which ``i_l2c_ready`` is high). The queue is full only while its oldest entry is
unanswered. That entry waits behind fill completions and the oldest load's
miss at the arbiter and for its set to leave C1 and C2, takes five stages to
its data, follows at most two Writebacks (each a victim read and three cycles
on C), and shares C with the Writebacks that alternate with it. The bound is
an estimate with margin, not a proof. The assertion is checked by the L1 unit
tests in ``make test``. In ``test_random_probes``, which runs probes with C
ready in 30 % to 100 % of cycles, the longest wait was 8 cycles in the large
build and 6 in the small one.

Line events
~~~~~~~~~~~

``line_event_valid`` is driven from C2 in the cycle the state flop of the line
is written, for an eviction (including a clean one) and for a probe that
changes the state. A downgrade of a Shared line by ProbeShared changes
nothing and gives no event. The way-valid bits that a load samples in E1 see
a write to Invalid in the same cycle, so a load whose E1 is in the event cycle
or later misses in its E2. Loads whose E1 came earlier can still hit the line
in E2 up to the event cycle and return its data in E3 and E4 afterwards, and
the LQ marks them from the event. Only invalidation is bypassed to E1, because
a valid state must never be sampled with the old tag of a fill.

CompAck
~~~~~~~

``mfl_l1d_ack`` sends CompAck on E, one a cycle, the lowest MSHR first. A
grant requested by a CSB write with ``csb_wr_head`` set, by an LR, SC or AMO,
or by the oldest load's miss (``i_miss_req_oldest`` with ``i_oldest_lq_ptr``
naming that load in C2), is held after its fill until one of these:

* the same CSB entry's next write to the line is answered, whatever the answer
* the next atomic request finds the line in that MSHR in C2
* a load data read carries the recorded LQ pointer (compared a cycle after
  the read, because the read arrives late in E2)
* ``i_oldest_valid`` and ``i_oldest_lq_ptr`` no longer name that load (it
  forwarded, completed or was flushed)
* 32 cycles have passed since the fill completed

The same hold applies to a load's MSHR that the oldest load joins before its
fill, unless that MSHR already waits for the CSB head. A held load that
leaves before the fill cancels the hold. Every other
grant's CompAck leaves two cycles after its fill's C2, or later when several
are due at once. ``ack_bound_a`` checks that no CompAck comes later than
32 + MSHRS + 2 cycles after fill completion.

While a grant owes its CompAck, the line is never the subject of a second
request. A CSB write to it while it is Shared is answered CSB_WR_RETRY
instead of allocating an Upgrade.

Read after a Writeback
~~~~~~~~~~~~~~~~~~~~~~

A miss to a line whose dirty copy is still on its way out records the MSHRs
holding that victim. Its read leaves on A once each of those Writebacks has
left C, without waiting for the WbAck. The MSHR of the victim itself stays
valid until the WbAck.

Sequencer
---------

FENCE, AMO, LR and SC take SQ entries, so the SQ is the one program-order list
of barriers and rename's free count bounds them. A FENCE that took no entry
left rename no bound on pending fences and the sequencer would have needed its
own queue and free count. An LR needs no LQ entry because its value returns
through the sequencer.

Each such entry has a pending bit from allocation until the sequencer
completes it. The SQ keeps the oldest pending entry in flops
(``sq_barrier_valid``, ``sq_barrier_ptr``), and a load whose SQ snapshot is
younger than that pointer is held and, if it reaches E2, sleeps with
WAIT_BARRIER until the pointer no longer covers it. The flops lag allocation
by two cycles, and a load allocated with the barrier reaches E2 three cycles
after allocation at the earliest, so the E2 check catches a load that was
issued before its hold bit rose. They also lag a completion and a flush by two
cycles, which can hold a load one cycle longer than needed. A load allocated
while the flops show a barrier is held from the next cycle, and a sleeping
load wakes in the cycle after the flops stop covering it.

The sequencer works on the SQ head only. It starts when the head is pending,
its ROB id is at the ROB head, and the CSB is empty (an atomic at the SQ head
has no committed store ahead of it). While the head is pending and the CSB is
not empty it asks the CSB to close every entry (``seq_csb_close``). A FENCE
completes at once. An LR, SC or AMO waits for its address. If the address
faulted it completes with the exception. Otherwise it waits for its STD (SC,
AMO) and sends one request to the L1 and repeats it after ATOM_MSHR (when that MSHR's busy bit falls) or
ATOM_RETRY. The value returned goes to pipe 0 in a slot claimed from the LQ.
The completion clears the head's pending bit with ``seq_done``.

In the controller an LR, SC or AMO is one more operation at the arbiter,
after fill completions and before the oldest load's miss. It needs the line
Exclusive or Modified in the array. Otherwise it allocates an MSHR like a CSB
write (ReadUnique, or Upgrade for a Shared line), may take the MSHR before the
oldest load's last one, and its CompAck is held until its next request for the
line enters the controller, or 32 cycles after the fill. On a unique hit the
controller reads the dword, raises ``atom_perform`` for an AMO or succeeding
SC, computes the new dword in ``mfl_amo_alu`` and writes it from the next cycle
on unless ``atom_cancel`` was high in the perform cycle. The set stays busy for
the whole operation, so a probe to the line waits until the write is done. An
SC is decided by the reservation alone: a set reservation implies the line is
unique in the array, because every probe and eviction of the line clears it.

=====  ======================================================================
Stage  Atomic in the controller
=====  ======================================================================
C0     Arbiter: fill completion, atomic, oldest load's miss, probe, victim
       read, CSB write, other misses.
C1     Tag and state compare, reservation compare.
C2     Decision. ATOM_MSHR, ATOM_RETRY and a failing SC are answered in the
       next cycle. The state becomes Modified (AMO, succeeding SC), an LR sets
       the reservation.
C3     Dword read.
C4     Old dword registered.
C5     New dword registered, ``atom_perform``, ``atom_cancel`` sampled.
C6     Write, later while a fill beat holds the way's data RAM. ATOM_DONE in
       the next cycle.
=====  ======================================================================

The state is written in C2 even for a write that is later cancelled, so a
probe may then be answered ProbeAckData with unchanged data. The sequencer
starts in the cycle its conditions hold and sends the request (or completes a
FENCE or a fault) in the next. It asks for the slot in the cycle after
ATOM_DONE, and the head's pending bit clears in the cycle after ``seq_done``.
A request not yet accepted is withdrawn in the cycle after a flush removes its
micro-op. ``atom_resv_clear`` pulses in the cycle after the removal or the
answer, whichever is later, and only for an LR or SC whose request was
accepted.

The reservation is a valid bit and a line address in the controller. An LR
sets it and opens the 64-cycle window unless a probe to its line is in the
probe queue, in which case it also ends a window still open. While the window is open a probe to the line does not leave the
probe queue and the line's way is not a victim. The sequencer clears the
reservation with ``atom_resv_clear`` when a flush removes an LR or SC it had
started, once its request has left the L1. The window ends whenever the
reservation clears.

A flush that removes the sequencer's micro-op before its completion (an AMO
or SC before its announcement) stops it: no completion, ``seq_done``, slot
request, wakeup or data of it follows, and a request already in the L1 is
cancelled at its perform stage. The SQ's fault cause is a store cause, and
the sequencer reports an LR's as the load cause (6 to 4, 7 to 5, 15 to 13).
LR and FENCE entries are never searched by loads, like AMO and SC entries,
and every sequencer entry leaves the SQ head at its retire without a drain.

==================================  ==========================  ===========================================
Signal (source to destinations)     Width                       Meaning
==================================  ==========================  ===========================================
``sq_head_valid``                   1                           from the head entry's flops: the SQ holds
``sq_head_kind``                    3                           an entry at its head, its kind,
``sq_head_rob_id``                  ``ROB_ID_W``                ROB id,
``sq_head_pending``                 1                           FENCE, AMO, LR or SC not completed,
``sq_head_addr_valid``              1                           address written (translated or faulted),
``sq_head_fault``                   1                           address faulted,
``sq_head_cause``                   5                           with this store cause (6, 7 or 15),
``sq_head_va``                      ``VA_W``                    virtual address if faulted, else the page
                                                                offset with the upper bits zero,
``sq_head_dword``                   ``DWORD_ADDR_W``            physical dword address,
``sq_head_size``                    2                           access size,
``sq_head_amo_func``                4                           AMO function,
``sq_head_dest``                    ``PREG_W``                  destination register,
``sq_head_data_valid``              1                           STD written,
``sq_head_data``                    ``XLEN``                    STD data
(SQ to sequencer)
``seq_done`` (sequencer to SQ)      1                           pulse: the head's pending bit clears
``sq_barrier_valid``                1                           flops: the oldest pending entry of the SQ
``sq_barrier_ptr``                  ``SQ_PTR_W``
(SQ to LQ and load pipes)
``sq_sta_issue_kind``               3                           combinational: kind of the entry named by
(SQ to store pipe)                                              ``i_sta_issue_sq_idx``
``sq_sta_replay_kind``              3                           kind of the entry of a DTLB-miss replay
(SQ to store pipe)
``sq_sta_amo_func``                 4                           with ``sq_sta_valid``: written to the entry
``sq_sta_dest``                     ``PREG_W``
(store pipe to SQ)
``seq_slot_req``                    1                           flop: the sequencer has a result for pipe 0
(sequencer to LQ)
``seq_slot_grant``                  1                           flop: pipe 0 takes no issue and no replay in
(LQ to sequencer)                                               this cycle; never in two cycles in a row
``seq_wakeup_valid``                1                           flops: the slot's wakeup (grant plus 3),
``seq_wakeup_dest``                 ``PREG_W``                  ORed onto pipe 0's ports in the top
``seq_data_valid``                  1                           flops: the slot's data (grant plus 4), with
``seq_data_dest``                   ``PREG_W``                  ``o_seq_cmpl_valid``
``seq_data``                        ``XLEN``
(sequencer to top)
``seq_csb_close``                   1                           every open CSB entry closes and is written
(sequencer to CSB)
``atom_req_valid``                  1                           request to the controller, held until
``atom_req_ready``                  1                           accepted (ready does not depend on valid)
``atom_req_kind``                   3                           LR, SC or AMO
``atom_req_dword``                  ``DWORD_ADDR_W``            physical dword address
``atom_req_mask``                   ``DWORD_BYTES``             bytes of the access in the dword
``atom_req_func``                   4                           AMO function
``atom_req_data``                   ``XLEN``                    STD data (SC and AMO), low word for word size
(sequencer to L1, ready back)
``atom_resp_valid``                 1                           one answer per accepted request
``atom_resp_status``                2                           ATOM_DONE, ATOM_MSHR or ATOM_RETRY
``atom_resp_mshr``                  ``MSHR_IDX_W``              with ATOM_MSHR: wait for this busy bit
``atom_resp_data``                  ``XLEN``                    with ATOM_DONE: the dword before the write
``atom_resp_sc_fail``               1                           with ATOM_DONE for an SC: no reservation
(L1 to sequencer)
``atom_perform`` (L1 to             1                           the controller writes the dword from the next
sequencer)                                                      cycle on (AMO, succeeding SC); a fill beat
                                                                on the same RAM may delay it, never cancel it
``atom_cancel`` (sequencer          1                           sampled in the ``atom_perform`` cycle: the
to L1)                                                          write is dropped
``atom_resv_clear`` (sequencer      1                           pulse: the reservation is cleared; sent only
to L1)                                                          with no request of the sequencer in the L1
==================================  ==========================  ===========================================

The answer ATOM_DONE to an AMO or SC comes no earlier than the cycle of its
write, so the write is in the array before the sequencer completes the
micro-op and releases the loads behind it. ``o_seq_perform_valid`` is
``atom_perform`` of a request whose micro-op no flush has removed, and
``atom_cancel`` is high while the sequencer's micro-op has been removed or a
flush in the current cycle removes it.

Signals between units
---------------------

The signals below connect the predictor, the probe path and the load-load
check to the units around them. Pointers are ``{wrap, index}``, and one
pointer is older than another by the usual wrap rule.

=================================  ==========================  ===========================================
Signal (source to destinations)    Width                       Meaning
=================================  ==========================  ===========================================
``ss_alloc_hold``                  ``ALLOC_LANES``             allocation cycle, combinational: the lane's
(store set to LQ)                                              PC has a valid SSIT entry, so the load is
                                                               held until its prediction is written
``ss_alloc_block``                 1                           flop: training owns the SSIT port, so both
(store set to top)                                             free counts read zero this cycle
``ss_ld_pred_valid``               ``ALLOC_LANES``             two cycles after allocation: prediction for
``ss_ld_pred_lq_ptr``              x ``LQ_PTR_W``              the load at this LQ pointer
``ss_ld_pred_store_valid``                                     a store of its set is predicted
``ss_ld_pred_sq_ptr``              x ``SQ_PTR_W``              that store (last of the set before the load)
(store set to LQ)
``ss_st_link_valid``               ``ALLOC_LANES``             two cycles after allocation: the store at
``ss_st_link_sq_ptr``              x ``SQ_PTR_W``              this SQ pointer
``ss_st_link_prev_valid``                                      has an older store of its set
``ss_st_link_prev_sq_ptr``         x ``SQ_PTR_W``              at this SQ pointer
(store set to SQ)
``sq_st_ready``                    ``SQ_ENTRIES``              flop per SQ entry: the store has its data,
(SQ to LQ)                                                     its address (or a fault), and every older
                                                               linked store of its set has an address
``sq_sta_ssit_idx`` (SQ to store   ``SSIT_IDX_W``              SSIT index of the store in S2, carried to
pipe), ``lq_search_ssit_idx``                                  the LQ's violation search with S3
(store pipe to LQ)
``violation_train``                1, ``SSIT_IDX_W`` x 2       the violation came from a store's search;
``violation_load_ssit_idx``                                    SSIT indices of the load and the store,
``violation_store_ssit_idx``                                   in the cycle of ``violation_valid``
(LQ to store set)
``line_event_valid``               1                           C2, combinational: the controller writes
``line_event_line``                ``LINE_ADDR_W``             the line's state flop at the end of this
``line_event_invalid``             1                           cycle, by a probe or an eviction, and a
(L1 to LQ and CSB)                                             load with E1 in this cycle or later misses;
                                                               1: the line becomes Invalid (probe or
                                                               eviction); 0: it becomes Shared
``lq_oldest_valid``                1                           flop: the LQ holds an unfinished load
``lq_oldest_ptr``                  ``LQ_PTR_W``                the oldest one
(LQ to L1)
``csb_wr_head``                    1                           with ``csb_wr_valid``: the write comes from
(CSB to L1)                                                    the oldest entry of the store buffer
=================================  ==========================  ===========================================

The store-set index of a PC is ``ssit_index`` in the package, and the LQ and
SQ compute it from ``i_alloc_pc`` at allocation for their own entries. A
flush drops every prediction still in the predictor's pipeline, and the LQ
clears the pending mark of every entry in a flush cycle, so those loads run
without a prediction.

Decisions that differ from the plan
-----------------------------------

* The LQ and SQ own their pointers instead of ``mfl_alloc``, so a flush needs
  no count of surviving entries across units.
* The hold bits are driven by the LQ, which owns the entries they describe.
* A page-number mismatch in E2 narrows the load's search and replays it,
  instead of counting as a partial overlap that waits for the store to drain.
  The plan's rule held loads of one page behind unrelated stores to another
  page at the same offset, which cost the large build about 0.2 loads a
  cycle on the throughput stream.
* The miss request from the LQ comes from flops and is not withdrawn by a
  flush in its cycle, which keeps the flush input out of the controller's
  arbiter. The answer for a removed load is ignored.
* The CSB search is made whole in E2, with the DTLB's page number, instead of
  an E1 page-offset part and an E2 page part. Eight entries fit in E2.
* Misses request an MSHR from the LQ, after the load has gone to sleep, instead
  of from the pipe. The controller's answer names the MSHR, and allocation
  re-checks the line.
* CSB writes may complete out of allocation order across lines, as above.
* A resolving STA leaves its LFST entry in place, and the entry is dropped
  when the store leaves the SQ instead. The SQ chain needs the link.
* The SSIT RAM rows hold 6-bit ids, because the valid bits are flops.
* A training request that arrives during training is dropped.
* A line can have two CSB entries, a closed one and an open one behind it,
  where the plan allowed one. With one entry a store to a line whose entry had
  closed held the SQ head until that write was done, and the SQ then often had
  too few free entries for a full allocation group. On the throughput stream
  without aliasing (``throughput_aliasing_stream`` in ``make test``) the large
  build went from 1.71 loads and 0.85 stores a cycle to 1.83 and 0.91.
* CSB entries hold no permission. Every write asks the controller, so a probe
  or an eviction only closes the open entry of its line.
* A CompAck held for the CSB head or the oldest load is sent 32 cycles after
  the fill at the latest, so its delay has a bound that does not rest on the
  CSB or the LQ coming back.
* An Upgrade whose Shared copy a probe takes before the request leaves is
  sent as ReadUnique, so the L1 never asks to upgrade a line it does not hold.
* A read for a line whose Writeback has left C goes out before the WbAck.
* FENCE and LR take SQ entries, where the plan gave FENCE none and LR an LQ
  entry. The SQ is then the one ordered list of barriers, rename's free count
  bounds them, and the sequencer needs no queue of its own (section
  "Sequencer").
* The AMO ALU sits in the L1's atomic stages rather than in the sequencer, so
  the old dword, the new one and the write stay between flops of one unit.
