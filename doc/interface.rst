Mudflat-LSU interface
=====================

Mudflat-LSU is the memory side of a 64-bit RISC-V out-of-order core under
RVWMO. Rename allocates memory micro-ops into its load queue (LQ) and store
queue (SQ), the scheduler issues them out of order, the ROB retires and
flushes them, a DTLB translates their addresses and a private coherent L2
serves its L1 data cache. This specification covers everything seen at the
ports of ``mfl_lsu``.

The block has one clock (``i_clk``, 400 MHz) and one synchronous active-low
reset (``i_rst_n``). It has no software-visible registers, so there is no
register header.

Builds
------

Both builds come from one source. The define ``MFL_BUILD_SMALL``
(``rtl/mfl_lsu_small.f``) selects the small build, and every parameter can
also be overridden at the top.

=================  =========  =========
Parameter          Large      Small
=================  =========  =========
``LOAD_PIPES``     2          1
``LQ_ENTRIES``     64         16
``SQ_ENTRIES``     48         12
``L1D_WAYS``       8          4
``MSHRS``          16         4
``WB_BUFFERS``     2          2
``CSB_ENTRIES``    8          8
``ROB_ID_W``       9          9
``PREG_W``         8          8
=================  =========  =========

``LQ_IDX_W`` = clog2(``LQ_ENTRIES``) and ``SQ_IDX_W`` = clog2(``SQ_ENTRIES``)
are 6 in the large build and 4 in the small. ``TLB_PORTS`` is ``LOAD_PIPES``
+ 1, and ``L2_SOURCE_W`` = clog2(``MSHRS``) is 4 or 2. Physical addresses are
56 bits and virtual addresses 64 bits.

Conventions
-----------

* A per-lane or per-pipe port is a packed array with lane 0 (or pipe 0) in
  the low bits.
* A ROB id has ``ROB_ID_W`` bits. The top bit is a wrap bit that toggles each
  time the ROB index wraps, so two live ids compare by age: id a is the same as
  or younger than id f when their wrap bits are equal and a's index is at
  least f's, or when they differ and a's index is smaller.
* A valid/ready transfer takes place in a cycle where both are high. Ready
  never depends combinationally on the same port's valid.
* Enumerated fields use the encodings of ``mfl_pkg``, listed below.

Micro-op kinds (``uop_kind_e``, 3 bits): LOAD 0, STA 1, STD 2, LR 3, SC 4,
AMO 5, FENCE 6. Access sizes (``mem_size_e``): byte 0, half 1, word 2,
double 3. Load extension (``load_ext_e``): zero 0, sign 1, NaN-box 2.
Exception causes (``exc_cause_e``, the RISC-V mcause values): load
misaligned 4, load access fault 5, store misaligned 6, store access fault 7,
load page fault 13, store page fault 15.

Allocation
----------

===================  ===  ========================  =========================================
Port                 Dir  Width                     Meaning
===================  ===  ========================  =========================================
``i_alloc_valid``    in   4                         lane holds a micro-op
``i_alloc_kind``     in   4 x 3                     micro-op kind
``i_alloc_rob_id``   in   4 x ``ROB_ID_W``          ROB id
``i_alloc_pc``       in   4 x 64                    PC (kept for the store-set predictor)
``o_alloc_lq_idx``   out  4 x ``LQ_IDX_W``          LQ index given to the lane
``o_alloc_sq_idx``   out  4 x ``SQ_IDX_W``          SQ index given to the lane
``o_lq_free``        out  clog2(LQ_ENTRIES + 1)     free LQ entries, registered
``o_sq_free``        out  clog2(SQ_ENTRIES + 1)     free SQ entries, registered
``o_lq_hold``        out  ``LQ_ENTRIES``            per-entry hold bits, registered
===================  ===  ========================  =========================================

Rename sends up to four micro-ops a cycle in program order. Valid lanes need
not be contiguous, and a lower lane holds an older micro-op.
A LOAD takes an LQ entry, and an STA, AMO, SC, LR or FENCE takes an SQ entry.
An STD takes no entry but names the SQ entry of its store. Rename sends each
store's STA (or AMO or SC) and its STD as adjacent memory micro-ops, the STD
immediately after, in the same group or at the start of the next one. That
next group may come after the STA has completed or retired, and the store is
then committed when its STD retires. LR and
FENCE have no STD. The indices are returned combinationally in the same
cycle, the LQ index for a LOAD lane and the SQ index for the other kinds. The
other index outputs of a lane carry no meaning.

Rename must send only a group that fits the free counts of the same cycle
(LOAD lanes at most ``o_lq_free``, STA, AMO, SC, LR and FENCE lanes at most
``o_sq_free``). Entries freed in a cycle are counted from the next cycle. A
group allocated in a cycle with ``i_flush_valid`` high is dropped whole, and
rename must send it again after the flush if it still wants it.

The scheduler must not select a load whose hold bit is set, because that load
is known to wait. The bits come from flops and include the previous cycle's
allocation, so a load allocated in cycle t may be held from t+1. A load
allocated in the same cycle as a FENCE, AMO, LR or SC, or in the next cycle,
is held from the third cycle after the barrier's allocation. If it is issued
earlier, it still does not read memory before the barrier completes. A load
is held while:

* its PC has a valid store-set entry or a near miss, and its prediction,
  written two cycles after allocation, is not there yet
* its predicted store (the last store of its set allocated before it) is
  still in the SQ and lacks its data or its address, or an older store of the
  same set still in the SQ lacks its address
* its PC has no valid store-set entry but an earlier load of its PC was a
  near miss or caused an ordering flush, and an SQ entry older than it is
  still in the SQ and lacks its data or its address (an LR or FENCE entry
  never has data), or an older store of that entry's set still in the SQ
  lacks its address
* a FENCE, AMO, LR or SC allocated before it has not completed
* the previous-store rule below holds it
* the age rule below holds it

A flush releases every load still waiting for its prediction, and such a
load runs without one. A load is released in the cycle after the last
condition ends. The bit of a free entry carries no meaning. The LSU's own
replays obey the same bits, except the age and previous-store rules and, for
a near miss, the condition on stores older than the youngest older one. A hold changes only
when a load runs, never its value.

The age rule keeps a scheduler that picks any ready load from filling the LQ
with finished loads behind an old load that blocks retirement. A load waits
for its first issue from its allocation until the cycle in which the
scheduler issues it (``i_ld_issue_valid`` with ``o_ld_issue_ready``). If
``o_lq_free`` in cycle t is at most ``LQ_ENTRIES``/2 (8 small, 32 large,
taking the count that a predictor training zeroes as it is), then in cycle
t+1 every load that was allocated by cycle t, was not issued by cycle t and
has no other hold in cycle t+1 is held, except the ``LOAD_PIPES`` oldest such
loads. So the oldest load that waits for its first issue is never held by
this rule, and each load is left to the scheduler once fewer than
``LOAD_PIPES`` older loads wait. A load issued while only this rule holds it
runs normally, so a scheduler that ignores the rule loses throughput, never
correctness.

The previous-store rule keeps a load of a pair that the predictor has not
learned yet from passing the address of a store just before it, which would
cost an ordering flush. The large build has it, and the small build, with
one load pipe, does not. If ``o_lq_free`` in cycle t is at most three
quarters of ``LQ_ENTRIES`` (48), then in cycle t+1 a load
that was not issued by cycle t is held if it was allocated in cycle t, or if the
youngest SQ entry older than it is still in the SQ and lacks its data or its
address (an LR or FENCE entry never has data), or an older store of that
entry's set still in the SQ lacks its address. A load held by this rule is
not one of the loads that the age rule counts. A load issued while only
this rule holds it runs normally.

The predictor learns from the ordering flushes that a store's address
causes, and from near misses: a load that took its data from an older store
in the SQ, or waits on one, without having been held on that store, and a
load that read memory after one of the last four stores to leave the SQ
that overlaps its bytes, without having been held on that store. Training
uses the predictor's RAMs only in cycles that allocation leaves free. A load
of the trained pair that is allocated after the ordering flush is held on
its new prediction, unless its training waited behind an earlier one. If
the training of an ordering flush has not finished 32 cycles after it
started, both free counts read zero while it completes: at most three cycles
for one training and never more than two consecutive cycles. A near miss's training
makes them read zero only while an ordering flush waits behind it, for at
most three cycles. While one pair is learned, one ordering flush and up to
four near misses wait, and a further flush or near miss that arrives
meanwhile is not learned.

While the oldest unfinished load waits for an older store that covers it in
part to leave the SQ, or replays because it met an older store on another
page at its page offset, the LSU asks once for the load's line. If the line is
not in the L1, a ReadShared for it is sent on A. The request counts as the
oldest load's miss for every rule that favours that miss (the kept MSHR and
writeback buffer, the arbiter order and the LR window's way), and its
CompAck waits as for the oldest load's own miss, so a store-buffer write to
that line is refused until the CompAck has left. If a probe or an eviction
invalidates the line while the load still waits, the LSU asks again.

Load issue and results
----------------------

=======================  ===  ==========================  ================================================
Port                     Dir  Width (per pipe)            Meaning
=======================  ===  ==========================  ================================================
``i_ld_issue_valid``     in   1                           load issued to this pipe
``o_ld_issue_ready``     out  1                           pipe takes an issue this cycle, from a flop
``i_ld_issue_lq_idx``    in   ``LQ_IDX_W``                the load's LQ index
``i_ld_issue_rob_id``    in   ``ROB_ID_W``                the load's ROB id
``i_ld_issue_base``      in   64                          base register value
``i_ld_issue_imm``       in   12                          signed offset
``i_ld_issue_size``      in   2                           access size
``i_ld_issue_ext``       in   2                           zero, sign or NaN-box
``i_ld_issue_dest``      in   ``PREG_W``                  destination physical register
``o_ld_wakeup_valid``    out  1                           wakeup at issue plus 3
``o_ld_wakeup_dest``     out  ``PREG_W``                  destination of the wakeup
``o_ld_cancel``          out  1                           the wakeup of this cycle is cancelled
``o_ld_data_valid``      out  1                           load data at issue plus 4
``o_ld_data_dest``       out  ``PREG_W``                  destination register
``o_ld_data``            out  64                          aligned and extended value
``o_ld_cmpl_valid``      out  1                           completion to the ROB
``o_ld_cmpl_rob_id``     out  ``ROB_ID_W``                ROB id of the completing load
``o_ld_cmpl_exc``        out  1                           completion carries an exception
``o_ld_cmpl_cause``      out  5                           exception cause
``o_ld_cmpl_tval``       out  64                          faulting virtual address
``o_ld_cmpl_htval``      out  48                          faulting guest physical address shifted right by 2
=======================  ===  ==========================  ================================================

A load is issued once, in a cycle t with valid and ready high, and the LSU
owns it until it completes. The effective address is base plus the
sign-extended offset. Ready is low only in cycles that the LSU has claimed,
one cycle ahead, for a replay of an earlier load or for a sequencer result on
pipe 0.

Every pass of a load through a pipe drives ``o_ld_wakeup_valid`` with its
destination three cycles after it entered (t+3 for the issue pass), and
``o_ld_cancel`` in the same cycle when that pass will not deliver. A pass that
delivers drives ``o_ld_data_valid``, ``o_ld_data_dest``, ``o_ld_data`` and
``o_ld_cmpl_valid`` one cycle later. A load that hits the L1, or whose bytes
are all covered by one older store with data, wakes at t+3 and delivers at
t+4, a load-to-use latency of four cycles. A load that cannot deliver sleeps
in the LQ and runs again later (a replay). Its later passes follow the same
pattern, counted from the cycle the replay entered the pipe, which the
scheduler does not see. A load completes exactly once, and a cancelled wakeup
is never followed by data for that pass.

The value returned is, for each byte, that of the youngest store older than
the load in program order that writes the byte, or else the byte in memory.
A byte, half or word is extended to 64 bits by zero, sign or NaN-box (all
ones above the loaded width).

Loads must be naturally aligned. A misaligned load completes with cause 4
and sends no DTLB request. A page or access fault from the DTLB completes
with cause 13 or 5, and a guest-page fault with cause 21. A faulting or
misaligned load completes four cycles after its pass entered the pipe (t+4
for the issue pass), ``o_ld_cmpl_tval`` is the virtual address, no data is
delivered, and the wakeup of that pass is cancelled. ``o_ld_cmpl_htval`` is the guest physical address of a
guest-page fault shifted right by two (see `Guest-page faults`_), and zero
with any other completion.

Stores
------

========================  ===  ============  =========================================
Port                      Dir  Width         Meaning
========================  ===  ============  =========================================
``i_sta_issue_valid``     in   1             store-address micro-op issued
``o_sta_issue_ready``     out  1             from a flop
``i_sta_issue_sq_idx``    in   ``SQ_IDX_W``  SQ index
``i_sta_issue_rob_id``    in   ``ROB_ID_W``  ROB id of the STA
``i_sta_issue_base``      in   64            base register value
``i_sta_issue_imm``       in   12            signed offset
``i_sta_issue_size``      in   2             access size
``i_sta_issue_amo_func``  in   4             AMO function
``i_sta_issue_dest``      in   ``PREG_W``    AMO, SC or LR destination
``i_std_issue_valid``     in   1             store-data micro-op issued
``o_std_issue_ready``     out  1             from a flop
``i_std_issue_sq_idx``    in   ``SQ_IDX_W``  SQ index of its store
``i_std_issue_rob_id``    in   ``ROB_ID_W``  ROB id of the STD
``i_std_issue_data``      in   64            data, the store writes its low bytes
``o_sta_cmpl_valid``      out  1             STA completion
``o_sta_cmpl_rob_id``     out  ``ROB_ID_W``
``o_sta_cmpl_exc``        out  1
``o_sta_cmpl_cause``      out  5
``o_sta_cmpl_tval``       out  64
``o_sta_cmpl_htval``      out  48
``o_std_cmpl_valid``      out  1             STD completion
``o_std_cmpl_rob_id``     out  ``ROB_ID_W``
``o_seq_cmpl_valid``      out  1             FENCE, AMO, LR, SC completion
``o_seq_cmpl_rob_id``     out  ``ROB_ID_W``
``o_seq_cmpl_exc``        out  1
``o_seq_cmpl_cause``      out  5
``o_seq_cmpl_tval``       out  64
``o_seq_cmpl_htval``      out  48
``o_seq_perform_valid``   out  1             an AMO or SC writes memory next cycle
``o_seq_perform_rob_id``  out  ``ROB_ID_W``
========================  ===  ============  =========================================

The STA and the STD of one store may issue in either order, each at most
once. An STA issued in cycle t that translates on its first try completes at
t+4. One that misses in the DTLB waits inside the LSU for a refill, runs
again with ``o_sta_issue_ready`` low in its re-entry cycle, and completes
four cycles after it re-enters. An STD issued in cycle t completes at t+1. A
misaligned STA sends no DTLB request and completes at t+4 with cause 6. A
page or access fault completes the STA with cause 15 or 7 and a guest-page
fault with cause 23. Each of these carries the virtual address as
tval and, for a guest-page fault, the htval value on ``o_sta_cmpl_htval``. A store whose STA faulted is never
seen by loads and never reaches memory, and the ROB must flush it.

A store is committed once both its STA and its STD have retired. Committed
stores are written to the L1 exactly once, and stores to one address reach
it in program order.

FENCE, AMO, LR and SC
---------------------

These four kinds run in the sequencer, one at a time and only at the ROB
head, each in its own SQ entry. The address of an LR, SC or AMO is issued on
the STA port with its size (word or double), its destination register and,
for an AMO, its function. It is translated and checked (a DTLB miss waits for
a refill) but completes nothing on ``o_sta_cmpl``. The STD of an SC or AMO
carries its operand and completes on ``o_std_cmpl``. A FENCE is never issued.

The sequencer starts the micro-op once ``i_rob_head_valid`` is high with its
ROB id, every older store has been written to the L1, its address has been
issued (LR, SC, AMO) and its STD has issued (SC, AMO). Then:

* A FENCE completes. It treats its predecessor and successor sets as the full
  sets.
* A micro-op whose address faulted completes with the exception and has no
  other effect. The causes are those of a load for an LR (misaligned 4,
  access fault 5, page fault 13, guest-page fault 21) and those of a store
  for an SC or AMO (6, 7, 15, 23), with the virtual address as tval and, for
  a guest-page fault, the htval value on ``o_seq_cmpl_htval``. Every LR, SC and AMO must be
  naturally aligned.
* An LR obtains its line in a unique state (Exclusive or Modified), reads it
  and sets the reservation to the line.
* An SC succeeds when the reservation is set to its line. It then writes its
  low 4 or 8 bytes and returns 0. Otherwise it writes nothing and returns 1.
  Every SC clears the reservation.
* An AMO obtains its line in a unique state, reads the old value, writes the
  result of its function (swap, add, xor, and, or, min, max, minu, maxu on 32
  or 64 bits) and returns the old value.

The value returned (LR and AMO sign-extended from 32 bits for a word) is
delivered on load pipe 0 as a pass that is never cancelled. The LSU claims
pipe 0 in some cycle e (``o_ld_issue_ready[0]`` is low), drives
``o_ld_wakeup_valid[0]`` with the destination at e+3, and at e+4 drives
``o_ld_data_valid[0]``, ``o_ld_data_dest[0]`` and ``o_ld_data[0]`` with
``o_ld_cmpl_valid[0]`` low and ``o_seq_cmpl_valid`` high. A FENCE and a
faulting micro-op complete on ``o_seq_cmpl_valid`` alone. The ROB retires the
micro-op no earlier than the cycle after its completion, an SC or AMO together
with or before its STD.

Loads younger than a FENCE, AMO, LR or SC that has not completed are held
(``o_lq_hold``) and do not read memory, so no load performs before the
barrier. Loads never forward from an SC or AMO entry, whose data is an
operand and not the value in memory, and its address starts no ordering
check.

An AMO or succeeding SC announces its write with ``o_seq_perform_valid``
and its ROB id for one cycle. The write takes place from the next cycle on
and is done before the completion. A flush in the announcement cycle that
removes the micro-op cancels the write, and the line keeps the coherence
state it had, so a clean line stays clean and a probe of it is answered
ProbeAck. From the next cycle on, through its completion and until it
retires, the ROB must not flush it but retire the atomic and its STD, so the
atomic takes effect exactly once, even when an interrupt arrives while it is
at the head.

An LR, a failing SC, a FENCE and a micro-op that completes with an exception
may be removed by a flush at any time until they retire, also in or after
their completion cycle. An AMO or succeeding SC may be removed up to and
including its announcement cycle. A removed micro-op changes no memory, and
no completion or value of it follows the flush cycle.

The reservation is cleared by every SC, by a probe of its line (either kind),
by an eviction of its line, by reset, and when a flush removes an LR or SC
whose request the sequencer had sent to the L1 and that has not retired,
whether or not it has completed. An LR that faults sends no request and
leaves the reservation as it was. An SC that runs after such a flush without a new LR (in an
interrupt handler, for example) therefore fails. An SC removed in or before
its announcement cycle has already cleared the reservation, so it fails when
it runs again unless a new LR comes first.

For 64 cycles after an LR sets the reservation, the line is kept: a probe to
it waits, and it is not chosen as a victim except by the oldest load's miss.
The window ends when the reservation clears. An LR that finds a probe to its
line waiting opens no window and ends an open one, so a loop that spins on LR
lets a probe in at the latest 64 cycles after it arrived.

The window gives way to the oldest unfinished load. When that load misses (or
asks for its line while it waits for a drain) in the set of the reserved line and every other way of the set is reserved for a
fill in flight, its miss takes the reserved line's way as its victim. The
eviction clears the reservation and ends the window, so the next SC fails,
and the load keeps its bound of L2 latency plus 24 cycles. Other misses and
store-buffer writes never take the line while the window is open. A
constrained LR/SC loop has no load between its LR and its SC and is never
affected, because every load after the SC is held until the SC completes.

Ordering flush
--------------

==========================  ===  ==============  =====================================
Port                        Dir  Width           Meaning
==========================  ===  ==============  =====================================
``o_order_flush_valid``     out  1               a memory-ordering violation is pending
``o_order_flush_rob_id``    out  ``ROB_ID_W``    ROB id of the oldest violating load
==========================  ===  ==============  =====================================

When a store's address resolves, the LSU looks for younger loads that have
already returned a value for an overlapping byte without seeing that store.
The oldest such load is reported in the cycle of the store's STA completion,
unless an older request is already pending. The request is held, from a
flop, until a flush with an id the same as or older than it arrives. The ROB
must then flush from that id, inclusive, and the load runs again. The ROB
must not retire the named load, or anything younger, while the request is
pending. A load that took its value from a store younger than the resolving
one is not reported, because that store covered every byte it read. A
violation is dropped if a flush in the same cycle removes the store or the
load.

A load can also be reported because of a probe. When a ProbeInvalidate takes
a line, every unretired load that has returned a value from that line is
marked. If a load older than a marked load then returns a value from the same
line, the oldest such marked load is reported, in the cycle the older load's
data is delivered. An older load that returned its value before the probe
reports nothing. When a store's search and this check report different loads
in one cycle, the older one is reported.

Retire, flush and ROB head
--------------------------

=======================  ===  ==================  ====================================
Port                     Dir  Width               Meaning
=======================  ===  ==================  ====================================
``i_retire_valid``       in   4                   lane retires a memory micro-op
``i_retire_kind``        in   4 x 3               its kind
``i_retire_rob_id``      in   4 x ``ROB_ID_W``    its ROB id
``i_flush_valid``        in   1                   partial flush
``i_flush_rob_id``       in   ``ROB_ID_W``        first removed ROB id
``i_rob_head_valid``     in   1                   ROB head holds a memory micro-op
``i_rob_head_rob_id``    in   ``ROB_ID_W``        its ROB id
=======================  ===  ==================  ====================================

The ROB retires memory micro-ops in program order, up to four a cycle. Valid
lanes need not be contiguous, and a lower lane holds an older micro-op. Each
retires no earlier than the cycle after its own completion without
exception. STA and STD retire separately. A retire in a flush cycle is
honoured.

A flush in cycle t removes every micro-op whose ROB id is the same as or
younger than ``i_flush_rob_id``, wherever it is (LQ, uncommitted SQ entries,
pipes, sleeping loads). Nothing of a removed micro-op is seen after cycle t:
no wakeup, completion, data or violation (outputs of cycle t that come from
flops may still show it, and the core drops them by ROB id). Committed stores
are never removed. The ROB must not flush from an STD's id while keeping its
STA.

DTLB
----

===========================  ===  ========================  ===================================
Port                         Dir  Width                     Meaning
===========================  ===  ========================  ===================================
``o_tlb_req_valid``          out  ``TLB_PORTS``             translation request
``o_tlb_req_vpn``            out  ``TLB_PORTS`` x 52        VA[63:12]
``o_tlb_req_store``          out  ``TLB_PORTS``             the request is for a store
``i_tlb_resp_hit``           in   ``TLB_PORTS``             translation found
``i_tlb_resp_ppn``           in   ``TLB_PORTS`` x 44        PA[55:12]
``i_tlb_resp_page_fault``    in   ``TLB_PORTS``             page fault
``i_tlb_resp_access_fault``  in   ``TLB_PORTS``             access fault
``i_tlb_resp_guest_fault``   in   ``TLB_PORTS``             guest-page fault
``i_tlb_resp_gpa``           in   ``TLB_PORTS`` x 50        guest physical address of a guest-page fault
``i_tlb_resp_gpa_implicit``  in   ``TLB_PORTS``             the guest-page fault is on a page-table read
``i_tlb_refill``             in   1                         a DTLB refill has finished
===========================  ===  ========================  ===================================

Port p serves load pipe p, and the last port serves the store pipe. Every
request in cycle t is answered in cycle t+1, and the DTLB has no ready. A
DTLB ranks the faults of one access itself and raises at most one of the
three fault bits. Should several be high, the LSU takes a page fault first,
then a guest-page fault, then an access fault. With no fault and no hit the
request missed. The DTLB must start a walk for a missed page by itself
and pulse ``i_tlb_refill`` once the translation is installed. A load or STA
that missed sleeps until a refill pulse in the cycle of its miss answer or
later, then tries again, as often as it misses.

Guest-page faults
~~~~~~~~~~~~~~~~~

A guest-page fault comes with the guest physical address that faulted. When
``i_tlb_resp_gpa_implicit`` is low, the fault is on the accessed page itself,
``i_tlb_resp_gpa`` holds that page's address with bits 11:0 zero, and the LSU
takes bits 11:0 from the virtual address. When it is high, the fault is on a
read of a VS-stage page-table entry, and ``i_tlb_resp_gpa`` is the full
address of that entry. The LSU reports bits 49:2 of the result on the
completion's ``htval`` port, and zero on every completion that is not a
guest-page fault.

A load, or the STA of a plain store, reports its fault in its own completion.
An LR, SC or AMO whose address takes a guest-page fault reports it when the
sequencer completes it at the ROB head. The LSU keeps one register for this,
holding the htval value of the oldest LR, SC or AMO that took a guest-page
fault, and an entry younger than the one held keeps only its cause. Only the
oldest faulting atomic can reach the ROB head, because a flush at the head
removes the younger ones, so the register always holds the value that the
completion reports.

L2 channels
-----------

Five channels connect the L1 to the L2. Lines are 64 bytes and travel as two
256-bit beats, beat 0 holding bytes 0 to 31.

=======  =========  =====================================================  ================
Channel  Direction  Messages (opcode)                                      Flow control
=======  =========  =====================================================  ================
A        L1 to L2   ReadShared 0, ReadUnique 1, Upgrade 2                  valid/ready
B        L2 to L1   ProbeInvalidate 0, ProbeShared 1                       valid/ready
C        L1 to L2   Writeback 0, ProbeAck 1, ProbeAckData 2                valid/ready
D        L2 to L1   GrantData 0, Grant 1, WbAck 2                          valid only
E        L1 to L2   CompAck                                                valid only
=======  =========  =====================================================  ================

==================  ===  =================  ============================================
Port                Dir  Width              Meaning
==================  ===  =================  ============================================
``o_l2a_valid``     out  1
``i_l2a_ready``     in   1
``o_l2a_opcode``    out  2
``o_l2a_addr``      out  50                 line address PA[55:6]
``o_l2a_source``    out  ``L2_SOURCE_W``    MSHR index
``i_l2b_valid``     in   1
``o_l2b_ready``     out  1
``i_l2b_opcode``    in   1
``i_l2b_addr``      in   50
``o_l2c_valid``     out  1
``i_l2c_ready``     in   1
``o_l2c_opcode``    out  2
``o_l2c_addr``      out  50
``o_l2c_source``    out  ``L2_SOURCE_W``    writeback buffer index (Writeback)
``o_l2c_beat``      out  1                  beat number of a data message
``o_l2c_data``      out  256
``i_l2d_valid``     in   1
``i_l2d_opcode``    in   2
``i_l2d_param``     in   1                  GrantData: Shared 0, Exclusive 1
``i_l2d_source``    in   ``L2_SOURCE_W``    MSHR index, or buffer index for WbAck
``i_l2d_beat``      in   1
``i_l2d_data``      in   256
``o_l2e_valid``     out  1
``o_l2e_addr``      out  50                 line address of the grant
``o_l2e_source``    out  ``L2_SOURCE_W``    MSHR index of the grant
==================  ===  =================  ============================================

* A read (ReadShared, ReadUnique) asks for a line the L1 does not hold, and an
  Upgrade asks for write permission on a line it holds Shared. Each MSHR has
  at most one request outstanding and no two outstanding requests are for one
  line.
* The L2 answers a read with GrantData, two beats, Shared or Exclusive for a
  ReadShared and Exclusive for a ReadUnique. It answers an Upgrade with a
  dataless Grant, or with GrantData if the L1's copy was taken by a probe
  after the Upgrade was sent. The beats of one GrantData come in order, may
  have idle cycles between them, and no other D message comes between them.
* After the L1 has installed a grant it sends one CompAck for it on E.
* A dirty line leaves as a Writeback, two beats on C with ``o_l2c_beat`` 0
  then 1 and ``o_l2c_source`` naming the writeback buffer. The L2 answers with
  WbAck to that source. A writeback buffer can send its next Writeback before
  the WbAck of the previous one, and the L2 answers one buffer's Writebacks in
  order. Clean lines are dropped silently, so the L2's directory can show a
  copy that the L1 no longer holds.
* The L2 must take C and E and answer A whatever it is waiting for on B.
* Once ``o_l2a_valid`` or ``o_l2c_valid`` is high, it stays high with its
  payload unchanged until the transfer.

Probes
~~~~~~

The L2 sends ProbeInvalidate or ProbeShared on B to take a line away or to
make it Shared. Every probe is answered by exactly one ProbeAck or
ProbeAckData on C with the probe's address, in the order the probes were
accepted. ProbeAckData carries the line's two beats and is sent only for a
dirty line.

=====================  =====================  ===============  ===============
Line in the L1         Probe                  Answer           Line after
=====================  =====================  ===============  ===============
Modified               ProbeInvalidate        ProbeAckData     Invalid
Modified               ProbeShared            ProbeAckData     Shared, clean
Exclusive              ProbeInvalidate        ProbeAck         Invalid
Exclusive              ProbeShared            ProbeAck         Shared
Shared                 ProbeInvalidate        ProbeAck         Invalid
Shared                 ProbeShared            ProbeAck         Shared
Invalid                either                 ProbeAck         Invalid
=====================  =====================  ===============  ===============

The L2 keeps each line to one transaction with this L1 at a time. It sends no
probe for a line between a grant for it and the CompAck, and it sends no grant
for a line while a probe for that line to this L1 is unanswered (from B valid
until the answer's last beat). A probe to a line with a read outstanding
therefore finds it Invalid and is answered ProbeAck, and the read is granted
after the answer. After applying a probe, the L1 may send a read or an
Upgrade for the line before the probe's answer has left on C. The L2 must act
on such a request only after the answer.

* A line held in a writeback buffer is answered ProbeAck without data. If its
  Writeback has not left yet, the ProbeAck follows it on C, so the L2 has the
  data first.
* A ProbeInvalidate to a line with an Upgrade outstanding invalidates the
  Shared copy and is answered ProbeAck. The L2 then answers the Upgrade with
  GrantData, which fills the way the Upgrade reserved. A dataless Grant after
  the copy was taken is a protocol error. If the Upgrade has not yet been
  sent when the copy is taken, the L1 sends ReadUnique for the line instead.
  An Upgrade that was already on A is answered with GrantData even if the L2
  accepts it after the ProbeAck.
* While C is ready, a probe waits at most 64 cycles for ``o_l2b_ready``,
  plus the LR window when the queue waits on the reserved line. An assertion
  checks 128 cycles, counting only cycles with ``i_l2c_ready`` high.

Read after a Writeback
~~~~~~~~~~~~~~~~~~~~~~

The L1 sends a read for a line no earlier than the acceptance of the last
beat of that line's Writeback on C, and may send it before the WbAck. The L2 must process a
Writeback before any A request for the same line accepted after it, so the
read returns the written data, and it must send the Writeback's WbAck before
the grant of that read.

CompAck timing
~~~~~~~~~~~~~~

A grant requested for the oldest store-buffer entry, for the oldest
unfinished load or for an LR, SC or AMO is acknowledged after that
requester's next attempt on the line, whether the attempt used it or not, or
once that load has left the LQ, and at the latest 32 cycles after the fill.
Which grants wait is decided when the request is allocated an MSHR. Every
other grant is acknowledged when the fill completes. Either way the CompAck
leaves on E at most 38 + ``MSHRS`` cycles after the last beat of the grant on
D (54 cycles in the large build, 42 in the small), plus any cycles in which
the fill waits to enter the controller behind another fill, the oldest
unfinished load's miss, a victim read that the oldest load's read waits for,
an operation on its set or an atomic's write. While a
grant waits for its CompAck, the L1 sends no other request for the line.

Where requests meet
-------------------

=============================================  ======================================================
Case                                           Outcome
=============================================  ======================================================
Load and an older STA to overlapping bytes,    If the load's address stage (issue plus 1) is in or
any relative cycle                             after the STA's address write (STA issue plus 2), the
                                               load sees the store (forwarded, or waits for its data
                                               or its drain). If earlier, and the load has returned a
                                               value, an ordering flush is requested for the load
                                               (or an older load). Either way the load's final value
                                               is the program-order one.
Load and a younger STA                         No interaction.
Load partly covered by its youngest older      The load waits until that store has been written to
overlapping store                              the L1 or the store buffer, then returns merged bytes.
Load covered by a store without data           The load waits for the STD and then forwards. An STD
                                               that arrives while the load is being replayed is not
                                               lost.
Committed store drains while a load reads it   The load returns the store's bytes, from the SQ, the
                                               store buffer or the L1.
Flush and a store-address resolve in one       A violation against a removed store or load is
cycle                                          dropped. Others stand.
Flush and a pending ordering-flush request     A flush at or older than the request clears it.
Retire and flush in one cycle                  Both take effect, and the retiring micro-ops are older.
Allocation and flush in one cycle              The allocation is dropped.
Two loads on one data RAM bank and way         The older proceeds and the younger replays. Only the
(large build)                                  latency shows.
Fill and a load to the line it replaces        The load never pairs a stale tag with a valid state.
                                               It misses, or it reads the new line's data after the
                                               fill is complete.
Fill beat and a committed store on one data    The fill beat is written first, and no byte of either
RAM                                            is lost.
Two committed stores to one line               They reach the L1 in program order, merged where the
                                               store buffer holds both in one entry.
Stores to different lines                      May reach the L1 out of program order, which RVWMO
                                               allows. A FENCE waits for all.
Probe and a line in the array, an MSHR or a    As in the probe table and rules above.
writeback buffer
Probe and a store-buffer entry for the line    The open entry of the line closes. A write that
                                               reached the controller's decision before the probe
                                               is in the probe's data, and a later write asks for
                                               ownership again. No store is lost or written twice.
Probe and a load that read the line            A ProbeInvalidate marks the load. If an older load
                                               to the same line then runs, the marked load is
                                               flushed (ordering flush) and runs again.
Probe and a grant for the same line            Never together, because the L2 keeps one transaction
                                               per line with this L1. A probe between a grant and
                                               its CompAck is a protocol violation.
Probe and an AMO or SC to the same line        The probe waits until the write is done and then
                                               takes the new data.
Probe and the reserved line                    The probe waits while the LR window is open, then
                                               clears the reservation, so a later SC fails.
Younger miss or store-buffer write and the     From the cycle after the load becomes the oldest
line of the oldest unfinished load             until it completes, the line is not evicted once
                                               a pass of the load has translated it, unless the
                                               load is held. The miss or write takes another
                                               way or is refused and sent again.
Oldest load's miss request and fills, store-   The request is taken once the work already in the
buffer writes or younger misses to its set     controller for its set has left (at most two
                                               cycles, or an atomic's write), ahead of fills of
                                               other MSHRs and of every later write or miss to
                                               the set. A victim read that the load's MSHR waits
                                               for goes first and adds three cycles.
Fill that the oldest load sleeps on and        From the grant's first beat until the fill, no
store-buffer writes, younger misses, probes    such write or miss enters the set, and other
or other fills to its set                      fills wait until its last beat. A probe waits
                                               in the first 8 cycles after the first beat and
                                               from the last beat until the fill. Only the
                                               latency of the delayed operation shows.
Read of the oldest load and the Writeback of   The Writeback leaves C ahead of other Writebacks
its line, evicted by another miss              and probe answers waiting with it, and the read
                                               follows after its last beat, before the WbAck.
Oldest load's miss and a store-buffer write    The miss's read is not held back by the write. The
refused for a fill beat of the way the miss    write, sent again, waits until that read's grant has
fills                                          been written, so it is refused again only by grants
                                               requested before its refusal.
Oldest load's miss and the reserved line, all  The miss evicts the reserved line at once, the
other ways of its set reserved                 reservation and window end, and the next SC fails.
Flush and an AMO or succeeding SC              Removed in or before the announcement cycle: no
                                               write, and the line's state is unchanged. A flush
                                               that removes it later, up to its retire, is a
                                               protocol violation.
Flush and an LR, failing SC or FENCE that      Removed. An LR or SC leaves no reservation, so an
completed and has not retired                  SC without a new LR fails.
Load and an older store at the same page       The load returns memory. Only the latency shows:
offset on another physical page                when another older store also matches the page
                                               offset or the two VAs agree in bits 19:12, the
                                               load replays once, and the replay passes every
                                               older store on another page. A further replay
                                               needs such a store whose address write (STA
                                               issue plus 2) falls in the first or second cycle
                                               of the previous replay.
Oldest load partly covered by a store that     The load waits for the store to leave the SQ and
waits for a full store buffer                  asks for its line meanwhile.
Load younger than a pending FENCE, AMO, LR     The load is held and reads memory only after the
or SC                                          barrier completes, so it sees the AMO's or SC's
                                               write and every older store.
=============================================  ======================================================

Reset
-----

Reset is synchronous and active low, for the one clock domain. While
``i_rst_n`` is low every ready and valid output and both free counts are low,
and no port accepts a transfer. Reset clears the LQ, the SQ, every pipe, the
store buffer, every MSHR and writeback buffer, the ordering-flush request, the
sequencer, the reservation and the whole cache state, so every line is
Invalid. Stores not yet written to the L1 and dirty lines are lost. The L2
must be reset in the same cycles. The first cycle after ``i_rst_n`` rises
accepts traffic: the free counts show full queues and the issue readies are
high.

Interface misuse is not answered by an error response. It is a protocol
violation caught by assertions in simulation: allocation past the free
counts, issue of an index that is not allocated or already issued, a retire
that does not match the oldest entry, a dataless Grant after a lost copy, or a
probe between a grant and its CompAck.

