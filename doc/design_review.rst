Design review
=============

The plan was reviewed twice before the RTL was written, and three later
changes were reviewed on their own. The reviewers had no part in the work
they reviewed. Each finding below was shown with a concrete failing case and
the plan was changed, except where the fix column says otherwise. The last
column names the test or run that keeps the finding fixed. The state of each
test in the current tree is given in the README's results and known issues.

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
     - An STA writes its address at the end of S2 while a younger aliasing
       load is in E1, and the load returns stale data without a flush.
     - high
     - The select moves to E1 and sees that cycle's STA write. E2 checks the
       page number and replays a mismatch with a narrowed search.
     - ``dv/top/test_directed.py::sta_load_distance``,
       ``dv/unit/store_queue::sta_to_load_distance``
   * - 2
     - A store drains, or a CSB entry is written, between a load's select
       and its merge, and the load merges stale L1 bytes.
     - high
     - Drained SQ data stays readable until reallocation, a store joins the
       CSB in its drain cycle, and an entry frees only as its write lands.
     - ``dv/top/test_directed.py::drain_against_load``,
       ``dv/unit/store_queue::drain_during_search``
   * - 3
     - A probe takes an Upgrade's Shared line, another miss evicts its way,
       and the GrantData is written under the wrong tag.
     - high
     - An Upgrade reserves its way until its grant is written.
     - ``dv/unit/l1d::test_upgrade_from_shared``,
       ``dv/unit/l1d::test_probe_upgrade_then_same_set_misses``,
       ``dv/top/test_top_probes.py::upgrade_way_evicted``, the channel model
       in ``model/``
   * - 4
     - A second agent takes the CSB head's line after each grant, before the
       CSB write reaches the controller, so a FENCE or AMO waits forever.
     - high
     - CompAck is held back for the CSB head, the sequencer and the oldest
       load, as finally ruled in second-review case 1.
     - ``dv/top/test_top_probes.py::finding4_csb_head_line_contended``,
       ``dv/unit/l1d::test_compack_store_buffer_head``, and for the
       sequencer the atomic tests of ``dv/unit/l1d``
   * - 5
     - Younger loads, dirty victims or fills hold the MSHRs, buffers or
       arbiter, and the oldest load takes about twice the L2 latency.
     - medium
     - The oldest load and the CSB keep a spare MSHR each, buffers free
       early, the oldest load may take a clean victim, and fills bypass the
       arbiter.
     - ``dv/top/test_perf.py::oldest_load_latency``,
       ``dv/unit/l1d::test_mshr_reservation``,
       ``dv/unit/l1d::test_victim_without_free_buffer``
   * - 6
     - A fill writes line A's tag while a load to evicted line B reads the
       row, and sees B's tag as valid with A's data.
     - high
     - A tag is written only while its way is Invalid, so the load sees
       Invalid.
     - ``dv/top/test_directed.py::fill_against_previous_occupant``,
       ``dv/unit/l1d::test_fill_against_previous_occupant``
   * - 7
     - A load issued the cycle after allocation beats its store-set
       prediction and is flushed on every iteration.
     - high
     - SSIT and LFST are read in the two cycles from allocation, and the
       load is held until its prediction is written.
     - ``dv/top/test_top_predictor.py::issue_after_allocation``,
       ``dv/top/test_perf.py::ordering_flush_rate``,
       ``dv/unit/store_set::lookup_hold_and_prediction``,
       ``dv/unit/load_queue::test_hold``
   * - 8
     - Aliasing loads make three passes each, capping throughput at 1.65
       loads a cycle (large) and 0.83 (small).
     - medium
     - Registered per-entry hold bits keep waiting loads out of the pipes.
     - ``dv/top/test_perf.py::throughput_aliasing_stream`` (passes per load),
       ``dv/top/test_top_predictor.py::late_store_passes``,
       ``dv/unit/load_queue::test_replay_skips_held``
   * - 9
     - The lone open CSB entry closes at once, so same-line stores drain at
       one every two or three cycles.
     - medium
     - The oldest entry writes when full, past half occupancy, after 16
       cycles open, or for a barrier, probe or eviction.
     - ``dv/top/test_perf.py::throughput_aliasing_stream`` (stores a cycle)
   * - 10
     - A load after an AMO or failed SC forwards the operand in its SQ entry
       instead of the memory value.
     - high
     - AMO and SC entries are never searched by loads and start no ordering
       check.
     - ``dv/top/test_top_atomics.py::test_amo_sc_entry_not_forwarded``
   * - 11
     - E2 held the DTLB input, a 44-bit compare over 48 stores and the
       youngest-older select, about 2.95 ns.
     - high
     - As in finding 1. E1 takes the select and E2 the one page compare.
     - ``make synth`` timing report of the large build
   * - 12
     - SSIT training changes two rows of a one-port RAM with no write mask.
     - low
     - Training stalls allocation for at most three cycles.
     - ``dv/unit/store_set::training_cases``, and the core stub's
       allocation-stall check in every top-level test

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
     - Holding CompAck until the line is used deadlocks two cores with CSB
       lines in opposite order, and a forwarding replay never uses it.
     - high
     - CompAck goes at fill completion, except for the CSB head, sequencer
       and oldest load (next attempt, or 32 cycles).
     - The channel model in ``model/``,
       ``dv/top/test_top_probes.py::review2_case1_probes_on_fresh_grant``,
       ``opposite_csb_order``, ``head_grant_probed``,
       ``dv/unit/l1d::test_compack_oldest_load``
   * - 2
     - An LR spin loop restarts the 64-cycle window every iteration and
       holds off the probe that would release the lock.
     - high
     - An LR opens no window while a probe to its line waits, and the probe
       is served when the window ends.
     - ``dv/top/test_top_atomic_programs.py::test_lr_spin_lock_release``,
       ``dv/top/test_top_probes.py::lr_window_restart``
   * - 3
     - An interrupt flush removes an AMO at the ROB head after its write, so
       it runs twice.
     - high
     - ``o_seq_perform_valid`` announces the write a cycle ahead. A flush
       in that cycle cancels it, and after it the ROB must retire it.
     - ``dv/top/test_top_atomics.py::test_perform_flush_sweep``
   * - 4
     - A fill beat and a CSB write meet on the write port of one data RAM
       in one cycle, for different sets.
     - high
     - The fill beat wins, and the CSB entry stays valid and retries.
     - ``dv/unit/l1d::test_fill_beat_store_collision``,
       ``dv/top/test_directed.py::fill_beat_against_store_write``
   * - 5
     - Younger misses reserve every way of a set or evict the oldest load's
       dirty line, and it takes two L2 round trips.
     - medium
     - One way per set is kept and the oldest load goes first. A read waits
       for its line's Writeback to leave C, and the L2 keeps that order.
     - ``dv/unit/l1d::test_last_way_kept_for_oldest``,
       ``dv/unit/l1d::test_last_buffer_kept_for_oldest``,
       ``dv/unit/l1d::test_read_waits_for_writeback_on_c``,
       ``dv/top/test_perf.py::oldest_load_latency``,
       ``dv/top/test_top_probes.py::oldest_load_after_writeback``
   * - 6
     - One LFST entry per set makes a load wait only for the set's last
       store, and every second iteration is flushed.
     - high
     - SQ entries keep their set id and a link to the set's previous store.
       A load waits for every older store of its set to resolve.
     - ``dv/top/test_top_predictor.py::set_resolving_out_of_order``,
       ``dv/unit/store_queue::store_set_chain``

Page-mismatch change
--------------------

The rule for a page-number mismatch was changed after the RTL was written,
from a wait for the store's drain to a replay with a narrowed search. The
reviewer worked eleven cases through the rule in the microarchitecture
notes, without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The selected store drains in the load's E1, the bound falls behind
       the head, and a reused slot is forwarded unflushed.
     - high
     - Narrow only while the selected store is younger than the SQ head at
       the outcome, and bound only while the head is older.
     - ``dv/unit/load_queue::test_page_replay`` (the drained case, the store
       at the head, and a bound reached by the head)

The other ten cases gave the program-order value or an ordering flush:

* a store in the range resolving around the decision
* a late resolve against a forwarded narrowed pass
* two mismatches in a row
* a flush between the decision and the narrowed pass
* the head reaching the bound in flight
* a faulted or DTLB-missed STA in the range
* AMO and SC entries, worked only as far as the rule goes because they were
  not built then (they never set the resolved bit, so the rule does not
  narrow past them)
* hangs

Store-buffer change
-------------------

A line may have two CSB entries, an older closed one and a younger open one,
which removes the drain stall behind a closed entry. The rule was reviewed
before it was built, against the requirements and the specification only.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A line's younger entry closes while the older waits for its MSHR. A
       third entry opens, loads can read the wrong one, and stores can reach
       the L1 out of order.
     - high
     - While the older is present only a probe or eviction closes it, and a
       third store waits. Two entries a line, one open, is asserted.
     - ``dv/unit/store_buffer::random_few_lines`` (line events among stores
       to four lines), ``probe_between_stores_of_a_line``
   * - 2
     - A store takes a younger entry as the older is answered done, misses
       that event and is never sent.
     - medium
     - Such a store takes an entry not behind the older, and a done answer
       releases the entry behind it.
     - ``dv/unit/store_buffer::random_few_lines``, ``hit_stream_rate``
   * - 3
     - Outside the change. The oldest load, partly covered by the SQ head
       while the CSB waits on MSHRs, overruns its latency bound.
     - medium
     - None yet. Listed in the README's known issues.
     - No test yet

Fourteen further cases held, among them stores to one byte in both entries,
the older entry refused while the younger fills, a full buffer, a barrier
drain, the head's deferred CompAck and reset. A load that matches both
entries of a line takes its bytes in E2, before either can be freed, so it
needs no replay. The interface and microarchitecture documents were reworded
for two entries.

Sequencer change
----------------

FENCE, AMO, LR and SC take SQ entries, and the sequencer runs them at the ROB
head. This change was reviewed from the specification after its RTL was
written, so its findings were checked against the RTL afterwards.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Younger misses reserve every other way of a set while an LR window
       keeps the last one. The oldest load to that set waits for a fill or
       the end of the window, past its latency bound.
     - medium
     - None yet. The kept way counts as reserved for the spare-way rule of
       later misses, but ways reserved before the LR stay. Listed in the
       README's known issues.
     - No test yet
   * - 2
     - A FENCE, LR or failing SC removed by a flush after the sequencer
       started it still completes, clears a reused SQ entry's pending bit or
       returns a value on pipe 0.
     - high as written
     - The RTL already drops every output of a removed micro-op (no
       completion, ``seq_done``, slot, wakeup or data). The rule is now
       written in the specification.
     - ``dv/unit/atomic`` (flush in every cycle of each kind),
       ``dv/top/test_top_atomics.py::test_perform_flush_sweep``,
       ``test_random_atomics``
   * - 3
     - An LR completes and an interrupt removes it before it retires. The
       reservation stays, so an SC in the handler without an LR can succeed.
     - low
     - None yet. Listed in the README's known issues.
     - No test yet
   * - 4
     - The window stays open after an SC or a flushed LR clears the
       reservation, and probes wait for nothing.
     - low
     - The RTL already ends the window with the reservation. Now written in
       the specification.
     - ``dv/unit/l1d`` (reservation tests)
   * - 5
     - The specification left out which causes an LR reports, that LR and
       FENCE entries are never searched, that AMO and SC entries leave the SQ
       without a drain, and whether atomic grants hold their CompAck.
     - low
     - Written in the specification.
     - ``dv/unit/store_queue`` (sequencer entries),
       ``dv/top/test_top_atomics.py::test_amo_sc_entry_not_forwarded``

About twenty further cases held, among them a FENCE draining while the L1
refuses the store buffer, the SQ full with a barrier at its head, a load
allocated with a FENCE and issued at once, an AMO to a Shared, absent or
written-back line, a probe in every stage of an AMO, an SC without an LR, the
pipe-0 slot against issues and replays, and reset in mid operation.

