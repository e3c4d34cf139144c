Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
no part in it and read only the requirements and the plan. Each finding below
was worked through a concrete case and the plan was changed. The last column
names the test or run that keeps the finding fixed, and says plainly where
that test is not written or not run yet. The state of each test in the current
tree is given in the README's results and known issues.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An STA writes its address at the end of S2 while a younger aliasing load
       is in E1. The load misses the store, the store's S3 search misses the
       load, and the load returns stale data without a flush.
     - high
     - The youngest-older select moves to E1 on page offset and byte mask and
       includes the address being written in that cycle. E2 compares the one
       selected store's page number. A mismatch replays the load with its
       search narrowed to stores older than the mismatched one.
     - ``dv/top/test_directed.py::sta_load_distance`` (distance -3 to +3 on
       every load pipe, both builds); ``dv/unit/store_queue::sta_to_load_distance``
   * - 2
     - A committed store drains, or a CSB entry is written to the array, between
       a load's select and its merge, so the load merges stale L1 bytes.
     - high
     - The SQ keeps a drained entry's data readable until it is reallocated, a
       store is merged into the CSB in its drain cycle, and a CSB entry is freed
       only in the cycle its array write takes effect. Every committed byte is
       then visible in the SQ, the CSB or the L1 at every cycle, and no replay
       is needed.
     - ``dv/top/test_directed.py::drain_against_load`` (both builds);
       ``dv/unit/store_queue::drain_during_search``
   * - 3
     - An Upgrade's Shared line is invalidated by a probe, its way is taken as a
       victim by another miss, and the GrantData for the Upgrade is later
       overwritten under the wrong tag.
     - high
     - An Upgrade reserves its line's way from allocation until its grant is
       written.
     - ``dv/unit/l1d::test_upgrade_from_shared``,
       ``dv/unit/l1d::test_probe_upgrade_then_same_set_misses``,
       ``dv/top/test_top_probes.py::upgrade_way_evicted``; the channel model
       in ``model/``
   * - 4
     - A second agent takes the CSB head's line after each grant, before the
       CSB write reaches the controller, so a FENCE or AMO waits forever.
     - high
     - CompAck is held back for the CSB head, the sequencer and the oldest load
       until their next attempt (see second-review case 1 for the final rule).
     - ``dv/top/test_top_probes.py::finding4_csb_head_line_contended``,
       ``dv/unit/l1d::test_compack_store_buffer_head``; the sequencer half
       waits for the sequencer
   * - 5
     - Younger loads hold the MSHRs, dirty victims hold the writeback buffers
       or fills hold the arbiter, and the oldest load takes about twice the L2
       latency.
     - medium
     - The last free MSHR is kept for the oldest load and the one before it
       for the CSB. Buffers free once their beats leave. The oldest load takes
       a clean victim when buffers are busy. Fill beats bypass the arbiter.
     - ``dv/top/test_perf.py::oldest_load_latency``;
       ``dv/unit/l1d::test_mshr_reservation``,
       ``dv/unit/l1d::test_victim_without_free_buffer``
   * - 6
     - A fill writes line A's tag while a load to the evicted line B reads that
       row, and the load then sees B's tag with a valid state and A's data.
     - high
     - A way's tag is written only while Invalid and its state no earlier than
       the same edge. The load samples the state with its tag read, so it sees
       Invalid.
     - ``dv/top/test_directed.py::fill_against_previous_occupant``;
       ``dv/unit/l1d::test_fill_against_previous_occupant``
   * - 7
     - A load issued in the cycle after allocation reaches E1 before its
       store-set prediction, runs early and is flushed on every iteration.
     - high
     - The SSIT is read in the allocation cycle and the LFST in the next. A
       load whose PC has a valid store set is held from the cycle after its
       allocation until its prediction is written.
     - ``dv/top/test_top_predictor.py::issue_after_allocation``,
       ``dv/top/test_perf.py::ordering_flush_rate``,
       ``dv/unit/store_set::lookup_hold_and_prediction``,
       ``dv/unit/load_queue::test_hold``
   * - 8
     - Aliasing loads make three passes each and cap throughput at 1.65 loads
       a cycle (large) and 0.83 (small).
     - medium
     - Registered per-entry hold bits keep a load that is known to wait out of
       the pipes.
     - ``dv/top/test_perf.py::throughput_aliasing_stream`` (reports passes per
       load), ``dv/top/test_top_predictor.py::late_store_passes``,
       ``dv/unit/load_queue::test_replay_skips_held``
   * - 9
     - The lone open CSB entry is closed at once, so same-line stores drain at
       one every two or three cycles.
     - medium
     - The oldest entry writes only when full, when more than half the entries
       are in use, after 16 cycles open, or when a barrier, probe or eviction
       needs it.
     - ``dv/top/test_perf.py::throughput_aliasing_stream`` (stores a cycle)
   * - 10
     - A load younger than an AMO or a failed SC forwards the AMO's operand from
       its SQ entry instead of the memory value.
     - high
     - AMO and SC entries are never searched by loads and start no violation
       search.
     - ``dv/top/test_directed.py::amo_and_failing_sc_then_load``, skipped with
       its reason while AMO and SC are not built.
   * - 11
     - E2 held the DTLB input, a 44-bit compare over 48 stores and the
       youngest-older select, about 2.95 ns.
     - high
     - As for finding 1. E1 takes the select and E2 the one page compare.
     - ``make synth`` timing report of the large build
   * - 12
     - SSIT training changes two rows of a one-port RAM with no write mask.
     - low
     - The allocation stall for training is up to three cycles.
     - ``dv/unit/store_set::training_cases``,
       ``dv/top/test_top_predictor.py::test_allocation_stall_limit``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Holding CompAck until the allocating operation has used the line
       deadlocks two cores whose CSBs hold two lines in opposite order, and a
       load whose replay forwards from a store never uses its line.
     - high
     - CompAck is sent at fill completion, except for the grants of the CSB
       head, the sequencer and the oldest load, which send it after their
       next attempt on the line, used or not, or 32 cycles after the fill.
     - The channel model in ``model/``;
       ``dv/top/test_top_probes.py::review2_case1_probes_on_fresh_grant``,
       ``opposite_csb_order``, ``head_grant_probed``;
       ``dv/unit/l1d::test_compack_oldest_load``
   * - 2
     - A loop spinning on LR restarts the 64-cycle reservation window on every
       iteration and holds off the probe that would release the lock.
     - high
     - An LR neither starts nor extends a window while a probe to its line is
       waiting, and the waiting probe is served when the window ends.
     - Not written yet: LR, SC and probes are not built.
   * - 3
     - An interrupt flush at the ROB head removes an AMO that has already
       written memory, so it runs twice.
     - high
     - ``o_seq_perform_valid`` announces the write one cycle ahead. A flush in
       that cycle cancels it, and after it the ROB must retire the atomic
       before flushing.
     - Not written yet: the sequencer is not built. The port exists.
   * - 4
     - A fill beat and a CSB write use the write port of one data RAM (one
       bank of one way) in the same cycle, for different sets.
     - high
     - The fill beat takes the port. The CSB write waits a cycle and its entry
       stays valid until written.
     - ``dv/unit/l1d::test_fill_beat_store_collision``;
       ``dv/top/test_directed.py::fill_beat_against_store_write``
   * - 5
     - Younger misses reserve every way of a set, or a younger miss evicts the
       dirty line the oldest load then needs, and the oldest load takes two L2
       round trips.
     - medium
     - Non-oldest misses and CSB writes leave one way of each set unreserved,
       and the oldest load's MSHR is served first for writeback buffers,
       victim reads and channel A. A read for a line whose Writeback is in
       flight goes out once the Writeback has left C, and the L2 must process
       the two in that order.
     - ``dv/unit/l1d::test_last_way_kept_for_oldest``,
       ``dv/unit/l1d::test_last_buffer_kept_for_oldest``,
       ``dv/unit/l1d::test_read_waits_for_writeback_on_c``,
       ``dv/top/test_perf.py::oldest_load_latency``,
       ``dv/top/test_top_probes.py::oldest_load_after_writeback``
   * - 6
     - With one LFST entry per store set, a load waits only for the last store
       of its set, and alternating store latencies flush every second
       iteration.
     - high
     - Each SQ entry keeps its store-set id, and a load is held while any
       older SQ entry with its id lacks an address, as well as while its
       predicted store lacks data. Each SQ entry keeps a link to the previous
       store of its set, and a store counts as ready only once every linked
       older store has an address.
     - ``dv/top/test_top_predictor.py::set_resolving_out_of_order``,
       ``dv/unit/store_queue::store_set_chain``

Review of a later change
------------------------

The rule for a page-number mismatch was changed after the RTL was written,
from a wait for the store's drain to a replay with a narrowed search (see the
microarchitecture notes). A reviewer who had no part in the change worked
eleven cases through the rule as written in the notes, reading no RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The selected store drains in the load's E1 cycle. In E2 it is no longer
       at the head, so a rule that only excludes the head store takes a bound
       behind the head. A younger store reusing that slot is then selected and
       forwarded to the load, and no flush is raised.
     - high
     - The notes now state what the RTL does: narrow only while the selected
       store is younger than the SQ head when the outcome is written, and use
       the bound only while the head is older than it.
     - ``dv/unit/load_queue::test_page_replay`` (the drained case, the store
       at the head, and a bound reached by the head)

The other ten cases (a store in the range resolving around the decision, a
late resolve against a forwarded narrowed pass, two mismatches in a row, a
flush between the decision and the narrowed pass, the head reaching the bound
in flight, a faulted or DTLB-missed STA in the range, AMO and SC entries, and
hangs) gave the program-order value or an ordering flush in the review. AMO
and SC entries are not built, so their case was checked only as far as the
rule goes: such entries never set the resolved bit, so the rule refuses to
narrow past them.


Review of the store-buffer change
---------------------------------

To remove the drain stall behind a closed store-buffer entry, a line may now
have two CSB entries, an older closed one and a younger open one behind it.
Before the change was built, a reviewer who had no part in it worked
same-address cases through the rule as first written, reading the
requirements and the specification only.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The younger entry of a line is chosen to close (16 cycles open, more
       than half in use, a probe, an eviction or a barrier) while the older
       one waits for its MSHR. The next store to the line takes a third
       entry, a load can take a byte from the wrong one, and the two younger
       entries can reach the L1 in either order.
     - high
     - A younger entry is never closed lazily while its line's older entry
       is present. A probe or eviction may still close it, and a store to a
       line whose two entries are both closed waits. At most two entries per
       line, at most one open, is asserted in the RTL.
     - ``dv/unit/store_buffer::random_few_lines`` (line events among stores
       to four lines), ``probe_between_stores_of_a_line``
   * - 2
     - A store takes a younger entry in the cycle its older entry is answered
       done. If the younger entry waits for the done answer as an event, it
       never sees it and is never sent, so the CSB never empties.
     - medium
     - A store that drains in the cycle its line's older entry is answered
       done takes an entry that is not behind it. An entry behind another
       is released by that entry's done answer.
     - ``dv/unit/store_buffer::random_few_lines``, ``hit_stream_rate``

Two other points were raised. A load that matches both entries of a line
takes its bytes in E2, before either entry can be freed, so it needs no
replay (see the microarchitecture notes, forwarding and the store path). The
interface and microarchitecture documents had to be reworded for two entries.
Fourteen further cases held in the review, among them stores to one byte in
both entries, the older entry refused while the younger fills, a full buffer,
a barrier drain, the head's deferred CompAck and reset.

The review also found a case outside the change. If the oldest load is partly
covered by the store at the SQ head, and the CSB is full of entries that wait
for their MSHRs, the load waits one L2 round trip for the store to drain and
may miss again, which breaks the oldest-load latency bound.
