Mudflat-LSU verification
========================

The top-level testbench drives every port of ``mfl_lsu`` from cocotb and was
written from *Mudflat-LSU interface* alone, without reading the RTL. A
core stub stands in for rename, the scheduler and the ROB, next to a DTLB
model, a private L2 model with a second agent, and a transaction-level
reference model. A scoreboard checks every output in the cycle it appears.
Every test of ``make test`` runs on both builds under Verilator with
``--assert``, from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``, simulator seed 1).

Testbench
---------

A test hands an ``LsuEnv`` (``dv/top/env``) a program-order list of
``MemOp`` and gets the cycle of every event of each operation back.
Registered outputs are sampled at the falling edge, and the outputs that
depend on the inputs of the same cycle are read once settled.

The core stub:

* allocates up to four micro-ops a cycle within the free counts and a window
  of 256 ROB ids (with wrap bit, possibly skipping values), and sends a group
  again when a flush dropped it
* ends a full group with a store's STA and sends its STD at the start of the
  next group, as the interface allows, in half of such groups by default
  (``store_split_rate``) and in every one in the throughput measurements
* issues loads, STAs and STDs out of order after random delays, within the
  readies and hold bits. A micro-op whose operand comes from a load waits for
  that load's uncancelled wakeup
* retires in order from the cycle after completion, never reaching a load
  named by a pending ordering-flush request
* flushes from an excepting micro-op once it is oldest, answers an
  ordering-flush request after a random delay, injects partial flushes at
  random live ids (never between an STA and its STD) and allocates
  mispredicted paths that it flushes later
* allocates FENCE, AMO, LR and SC where a test asks for them, drives the ROB
  head, may send an interrupt flush at the head, and never flushes an AMO or
  SC after its ``o_seq_perform_valid`` cycle

The DTLB answers from a page map (identity, or a seeded remapping with a
synonym page) with faults and random misses and refills. A guest-page fault
page answers with its GPA, either the page's address (the LSU adds the VA's
offset) or the full address of a page-table entry (``i_tlb_resp_gpa_implicit``
high). By default the DTLB raises only the highest-ranked fault of a page,
and with ``tlb_fault_bits`` set to ``all`` it raises every fault bit of the
page, which the LSU must rank itself. The L2 keeps memory
and a directory of the L1's copy, answers after a random latency, grants
ReadShared as Shared or Exclusive at random, spaces GrantData beats (a test
can hold every second beat for a set number of cycles) and drives random
ready on A and C. A second agent reads and writes lines as
another core would, which makes the L2 send probes. The L2 and the agent
fail the test on:

* a second request from one source or for one line, a request for a line
  that owes a CompAck or whose Writeback has sent only one beat
* an Upgrade for a line that is not Shared, unless it was on A before the
  answer to a ProbeInvalidate of the line was taken
* a CompAck that matches no grant or comes past the bound of *Mudflat-LSU
  interface*, section CompAck timing, taking fill completion as 8 cycles
  after the last beat
* a Writeback of a line not held E or M, beats out of order, or a line
  written back after its ProbeInvalidate was answered
* a probe answer out of order, ProbeAckData for a line not held E or M, a
  probe waiting more than 64 cycles for ``o_l2b_ready`` with C ready, or
  more than 1,000 cycles for its answer
* a byte of a Writeback or ProbeAckData that holds neither the granted value
  nor a committed store to it that has not already come back, in program
  order

Expected values
~~~~~~~~~~~~~~~

The reference model applies the program in program order to a byte map of
memory, filled by default from a hash of the address and a per-reset seed,
and keeps the reservation. Mispredicted paths use a copy of the model. It
predicts values and exceptions, never timing.

With the second agent, a loaded byte may also hold a value the agent wrote
after the youngest older own store in that byte's coherence order, if the
write came no later than the delivery and no later write came before the
load issued.

Checks
~~~~~~

* A delivered value that differs from the model is accepted only while an
  older store to its bytes had not resolved in time (its STA completed less
  than one cycle before the data). The load must then be flushed, and every
  retired load must match the model.
* Loads of one byte that retire with the same youngest older own store see
  versions that never go back.
* Every completion matches the model's cause and tval, and each micro-op
  completes exactly once, after its issue. The htval port of every
  completion holds bits 49:2 of the guest physical address for a guest-page
  fault and zero otherwise. On a block without the guest-page fault ports
  the htval values are not checked, and a test that makes the DTLB answer a
  guest-page fault fails (``MissingPorts``).
* Wakeup at issue plus 3, data and completion the cycle after an uncancelled
  wakeup and only then, STA completion at issue plus 4 (or later after a
  DTLB miss, with ready low at re-entry), STD completion at issue plus 1, and
  a replay's wakeup three cycles after a low issue ready.
* Nothing of a removed micro-op appears after its flush cycle.
* An ordering-flush request names a live load that has returned a value and
  has either an older store to its bytes whose STA completed from the load's
  data cycle up to the request, not hidden by a younger covering store, or an
  older load to its line that delivered in that window. The request stays up
  until a flush covers it and may only move to an older load.
* Free counts never exceed unused entries, no index is handed out twice, an
  STD gets its STA's index, and no load issues while held. Both free counts
  read zero with unused LQ entries for at most three cycles.
* While ``i_rst_n`` is low every ready and valid output and both free counts
  are low, and in the first cycle after reset the queues show full and every
  issue ready is high.
* ``o_seq_perform_valid`` names an AMO or SC that then takes effect exactly
  once, and no load younger than an uncompleted barrier delivers. An SC that
  fails while the model holds a reservation is accepted only after a probe of
  the line, a possible eviction, a flush of a started LR or SC, or an earlier
  SC.
* At the end, dirty lines are forced out and every written line of the L2 is
  compared with the model.
* A watchdog fails a test after 5,000 cycles without an allocation, a
  completion or a retire.

The L2 and agent rules, the new-then-old check and the reference model have
cases of their own, run by pytest without a simulator
(``dv/top/env/test_env.py``, ``dv/top/env/test_model.py`` and the
environment checks of ``dv/top/test_top_probes.py``).

Test plan
---------

Directed tests use a scripted stub (``dv/top/scripted.py``) that issues
chosen micro-ops at chosen cycles on chosen pipes, holds retirements and sends
flushes, with eager knobs otherwise (L2 latency 16, Exclusive grants). Events
that the ports do not show are swept one cycle at a time over a range that
contains them, and where a port shows the event the test checks that the
sweep covered it. A test also fails when its stimulus did not land where it
was aimed.

Directed tests (``dv/top/test_directed.py``):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass criterion
   * - ``sta_load_distance``
     - Aliasing load at STA-to-load distance -3 to +3. At +1 or more no
       flush, at 0 or less exactly one, not before the STA completion.
   * - ``drain_against_load``
     - Load from 2 cycles before to 33 after its store's retire. The store's
       bytes, no flush.
   * - ``fill_against_previous_occupant``
     - Load to the victim from 4 cycles before to 10 after the first beat of
       the evicting fill. Memory matches.
   * - ``fill_beat_against_store_write``
     - Stores to every way of one set during a fill, over 45 cycles. No byte
       lost.
   * - ``flush_with_store_resolve``
     - Flush of the load, the store or a younger micro-op during the STA. Only
       the younger flush leaves the violation standing.
   * - ``std_during_sleep_decision``
     - STD from 1 cycle before to 6 after a covered load. STD's data.
   * - ``std_during_replay``
     - Load replayed after a DTLB refill meets a store without data, STD from
       3 cycles before to 8 after the refill. STD's data.
   * - ``partial_cover_waits_for_drain``
     - Partly covering store, retire held 30 cycles. Merged value after
       commit.
   * - ``covered_store_without_data``
     - STD 6, 12 or 30 cycles after the STA. STD's data, no flush.
   * - ``page_number_mismatch``
     - Same offset on another page, and a synonym page. The first returns
       memory, the synonym forwards and is flushed only if it ran first.
   * - ``exceptions_with_tval``
     - Misaligned, page and access faults and their combinations. Cause,
       tval, priority, and a faulting store never seen.
   * - ``dtlb_miss_and_refill``
     - Walks of 0 and 7 cycles. Loads replay after the refill, the STA
       completes late with ready low at re-entry.
   * - ``reset_in_flight``
     - Reset between beats, inside a Writeback, with stores buffered or a
       flush pending. A new program in the first cycle, memory matches.

Predictor tests (``dv/top/test_top_predictor.py``) issue aliasing loads in
the cycle after allocation, so only the hold bits keep them back. The loop
tests train on their first 1,000 ops and measure the rest:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass criterion
   * - ``issue_after_allocation``
     - Two aliasing pairs behind a pointer load. Under one flush per 1,000
       loads after training.
   * - ``late_store_passes``
     - Store data behind four loads. No aliasing load makes a pass before its
       store's STD issued.
   * - ``set_resolving_out_of_order``
     - a[i] stored, a[i-1] loaded, every even store late. Under one flush per
       1,000 loads after training.
   * - ``training_with_partial_flush``
     - Flushes around a violation. A younger flush leaves it standing.
   * - ``reset_with_trained_tables``
     - Reset in traffic and around an ordering flush. Allocation in the first
       cycle, memory matches.
   * - ``allocation_in_first_cycle``
     - Trained store and load in the first cycle after reset. Model's value.
   * - ``random_aliasing``, ``random_aliasing_with_flushes``
     - 3,000 random operations with 64 recurring PCs, the second with flushes
       and DTLB misses. At least one flush and one held load.

Probe tests (``dv/top/test_top_probes.py``) start agent accesses from hooks
or port events. Each counterexample of *Protocol models* has a test of its
name here, which ``test_probe_tests_cover_every_counterexample`` checks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass criterion
   * - ``probe_during_fill``
     - Probe 0 to 15 cycles after a read is taken. ProbeAck, and the load
       returns the agent's bytes.
   * - ``probe_on_dirty_victim``
     - Probe of a dirty victim in the array, in the buffer and after its
       Writeback. All three reached.
   * - ``probe_on_store_buffer_entry``
     - Agent write from 6 cycles before a store's retire to 30 after. The
       agent's value stays if ProbeAckData carried the store, else the
       store's. Both orders reached.
   * - ``probe_between_same_address_loads``
     - Agent write between a younger and an older load to one line. If the
       older sees the new value, the younger reruns.
   * - ``upgrade_dataless_after_loss``
     - ProbeInvalidate 0 to 11 cycles after an Upgrade. GrantData follows.
   * - ``upgrade_way_evicted``
     - As above with grant latency 40 while the set is thrashed. Model values.
   * - ``csb_head_line_contended``
     - Forty stores to one line, agent writes every 6 cycles. Each store in
       the L2 within 16 + 2 x (L2 latency + 24) + 6 cycles of commit, at
       least ten probes.
   * - ``head_grant_probed``
     - As above, agent after every CompAck. Bound without the 6.
   * - ``probes_on_fresh_grant``
     - Forty dependent loads and stores to one line, agent after every
       CompAck. At least eight probes within two cycles of a CompAck, done
       within a 1,500-cycle watchdog.
   * - ``opposite_csb_order``
     - Stores to line 1 then 0 against agent writes to 0 then 1. Both drain.
   * - ``lr_window_restart``
     - LR spin loop, agent write of the lock 0 to 60 cycles in. The probe is
       answered within 64 + 16 cycles and the loop ends on the agent's 0.
   * - ``oldest_load_latency_with_probes``
     - ``oldest_load_latency`` with agent writes to sixteen other sets. The
       same bound.
   * - ``oldest_load_after_writeback``
     - Oldest load to a line just written back, late WbAck. Within L2
       latency plus 24 cycles.
   * - ``read_passes_writeback``
     - As above with C held low. The read follows the Writeback's last beat
       and returns the written data.
   * - ``probes_while_second_beat_held``
     - With the lines of two pages in sets 0 to 15 clean, a single load
       misses on a new line of set 5 or 12, and the L2 holds the second beat
       of its grant for 70, 100 or 150 cycles. From the cycle after the first
       beat the L2 offers a ProbeInvalidate of another line of the set, then
       five of lines in other sets. Each probe is taken within 64 cycles
       with C ready.
   * - ``random_probe_storm``
     - 2,000 operations on six lines, agent in 12% of cycles, a reset.

Atomic tests (``dv/top/test_top_atomics.py``,
``dv/top/test_top_atomic_programs.py``):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass criterion
   * - ``test_amo_sc_entry_not_forwarded``
     - Loads after an AMO or a failing SC return memory, never the operand.
   * - ``test_fence_drain_mshr_full_secondary_miss``
     - Every MSHR busy during a FENCE drain, with secondary misses.
   * - ``test_reservation_lost_to_probe``
     - A probe or agent write between LR and SC fails the SC, which writes
       nothing. A control run succeeds.
   * - ``test_perform_flush_sweep``
     - Interrupts from 8 cycles before to 4 after the announcement of AMOs
       and SCs. Each takes effect once or not at all.
   * - ``test_reset_mid_fence_drain``, ``test_reset_mid_amo``
     - Reset swept across the operation, traffic in the first cycle after.
   * - ``test_random_atomics``
     - 2,000 operations, one in 25 atomic, with agent, flushes and a reset.
   * - ``test_compack_held_to_limit``
     - An interrupt removes an atomic while its grant is on the way. The
       CompAck leaves at its 32-cycle limit.
   * - ``test_lr_spin_lock_release``
     - LR spin loop while the agent releases the lock 0 to 63 cycles after an
       LR. The probe is answered within 64 cycles and the loop ends.
   * - ``test_program_amo_counter``
     - 120 traced ``amoadd.d`` against agent adds. Old values distinct and
       complete, the core's increasing.
   * - ``test_program_lr_sc_lock``
     - Traced LR/SC lock against the agent. Distinct counts under the lock,
       final count the sum of both sides.

Program streams (``dv/top/test_programs.py``) run five RISC-V programs from
``dv/tests/cases`` (memcpy, linked list, stack spill, extensions with
NaN-boxed loads, recurring aliasing pairs). Each is compiled with
gcc-riscv64-unknown-elf, linked at 0x80000000 with ``dv/tests/cases/link.ld``
and run on Spike (the PyPI package ``spike``) with ``--log-commits``, and must
exit through the host interface with 0. ``dv/top/programs/stream.py`` rebuilds
the register state of each instruction from the commit log and turns it into
a memory stream. It refuses unparsed lines, truncated traces, load values that
disagree with the image, and decoded addresses or store data that disagree
with the accesses Spike logged. The stream runs out of order through the normal
stub, and every value must equal both the model and the trace.

Random tests (``dv/top/test_random.py``) run on fixed seeds
(``MFL_SEED_OFFSET`` moves them for soak runs), the agent in 2% of cycles and
a probe waiting on B after each reset:

=========================================  ====  ==============================================
Test                                       Seed  Stimulus
=========================================  ====  ==============================================
``plain_mix``                              101   3,000 operations, every size and extension
``dense_aliasing``                         102   two lines, back to back, late store data
``set_conflicts_with_l2_backpressure``     103   twelve lines on two sets, A and C ready one
                                                 cycle in three, slow Shared grants
``dtlb_misses_and_faults``                 104   misses, remaps, synonyms, faults, misaligned
``partial_flushes``                        105   flushes, wrong paths, all 256 ROB ids in use
``everything_at_once``                     106   all of the above over three sets
``reset_mid_traffic``                      107   reset at five points, new stream at once
``access_in_first_cycle``                  108   load, store, load to one address in the first
                                                 cycle after reset
``full_queues``                            109   slow retire and late data, full LQ and SQ
=========================================  ====  ==============================================

Measurements (``dv/top/test_perf.py``, in ``make test``) print ``FIGURE``
lines and fail when the requirement's target is missed:

==================================  ==========================================  ======================
Test                                Method                                      Target
==================================  ==========================================  ======================
``load_to_use_hit``                 L1 hits of every size on every pipe         4 cycles
``load_to_use_forward``             loads covered by a store with data          4 cycles
``throughput_aliasing_stream``      10,000 warm ops, two loads per store, 20%   large 1.8 loads and
                                    aliasing within eight ops, four a cycle     0.9 stores a cycle,
                                                                                small 0.9 loads
``ordering_flush_rate``             12-op loop with fixed PCs, counted after    below 1 per 1,000
                                    the first 1,008 ops                         loads
``oldest_load_latency``             96 misses into sixteen sets of dirty        L2 latency plus 24
                                    lines, L2 latency 30                        cycles
``throughput_loop_static_pairs_N``  10,000 ops of a loop of N = 64, 256 or      as
                                    1,024 ops whose aliasing pairs are fixed    ``throughput_aliasing_stream``,
                                    by PC, each aliasing load on one of the     and below 1 ordering
                                    last four stores, STAs two cycles after     flush per 1,000 loads
                                    allocation, four seeds. Throughput          from op 1,000 on
                                    counted from the first op, flushes from
                                    op 1,000
``store_miss_stream``               400 stores to one doubleword of each of     none in the
                                    400 absent lines, and 512 stores filling    requirements, reported
                                    64 absent lines, L2 latency 30              only
==================================  ==========================================  ======================

Before the ownership prefetch, ``store_miss_stream`` measured 0.170 stores a
cycle with one doubleword a line and 0.742 with eight in the large build, and
0.078 and 0.574 in the small build (``make test``, RTL of release 1.0 with the
guest-page fault ports not yet merged).

The throughput measurements let the stub split a store across two groups,
as the interface allows, and are checked against the target with it. Each
also runs its stream again with every store kept in one group, which leaves
lane 3 empty in front of a store whose STA would fall there, and reports
that figure without a target. The loop tests count ordering flushes from op
1,000 on: the loads of ops 1,000 to 9,999, each counted once however often a
flush sends it again, and the ordering flushes whose flushed-from load is
one of them. They also profile every ordering flush from the issue of the
store that it names (the older overlapping store whose STA completed last
before the request) to the request, which is the LSU's
share, then to the flush and to the cycle in which rename has sent again
every removed micro-op.

Ownership prefetch tests (``dv/top/test_top_prefetch.py``). On a tree
without the prefetch the first three stop on the missing request
(``PrefetchMissing``) and are listed as known issues, while their value and
protocol checks still fail on any error:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass criterion
   * - ``prefetch_on_store_address``
     - Stores with their retire held 80 cycles to absent, Shared, Exclusive
       and Modified lines, and to a line with a load miss in flight.
       ReadUnique or Upgrade before the commit, no request for a unique
       line, one request while the load's read is out.
   * - ``prefetch_races_probe_and_victim``
     - Agent write with a ProbeInvalidate 0 to 15 cycles after the STA, and
       misses to every way of the set 0 to 30 cycles after it. At least
       three probes between the request and its grant and three lines
       evicted before the commit.
   * - ``store_flushed_during_prefetch``
     - Flush 1 to 16 cycles after the STA, the store sent again or left on
       an abandoned path. At least three flushes of each kind while the
       request is out, and a later load of the abandoned store's doubleword
       returns memory.
   * - ``store_burst_with_oldest_load_miss``
     - Stores to 2 x ``MSHRS`` absent lines one a cycle, the oldest load
       missing 0, ``MSHRS`` or 2 x ``MSHRS`` cycles after the first STA.
       The store lines hold at most ``MSHRS`` - 2 MSHRs, and the load
       completes within L2 latency plus 24 cycles.

Guest-page fault tests (``dv/top/test_top_guest_faults.py``), which fail
with ``MissingPorts`` on a block without the guest-page fault ports:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass criterion
   * - ``guest_fault_each_kind``
     - Loads on every pipe, stores, LR, SC and AMO to a page with a fault on
       the page itself and one with a fault on a page-table read, at three
       offsets. Cause 21 or 23, tval and htval.
   * - ``guest_fault_priority``
     - Pages with several faults, every fault bit raised. Page fault first,
       then guest-page fault, then access fault, misaligned before all.
   * - ``atomics_both_faulting``
     - An older and a younger atomic both fault behind a missing load,
       translated in either order, also with one page fault. Each completes
       with its own htval.
   * - ``faulting_atomic_removed_by_flush``
     - An atomic on an abandoned path faults and is flushed 1 to 8 cycles
       after its address issued, and the atomic sent in its place faults on
       another GPA. Also an atomic that completes with its fault at the ROB
       head, followed by another.
   * - ``random_guest_faults``
     - 2,000 operations with FENCE, LR, SC and AMO, one in twelve to a fault
       page of any kind, with misaligned accesses, DTLB misses, flushes,
       interrupts, mispredicted paths, the agent and a reset.

Repair tests (``dv/top/test_top_repairs.py``) check atomic victim data, the
oldest-load bound where a load's line can leave the L1 before its replay, and
the search past a store on another page after an ordering flush. The bound tests grant reads 30
cycles after acceptance with back-to-back beats, send WbAck at once, keep A
and C ready and send no probe. An oldest-load episode starts at the later of
the load's issue and the completion of the last older load of its program
and ends with its data. Its L2 latency is the longest time from the
acceptance of a read of its line to that grant's last beat, among the reads
that overlap the episode, and at least 31 cycles. Every episode of every run
must end within that latency plus 24 cycles. The log
lists each episode over its bound with the reads of its line and set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass criterion
   * - ``amo_miss_writes_back_own_victim``, ``lr_miss_writes_back_own_victim``
     - Every way of a set dirty, a FENCE, a store miss to a new line of the
       set, then an AMO or LR miss to another, in three sets. Each Writeback
       carries the model's bytes of its own line, and two dirty lines leave.
   * - ``random_atomics_in_full_sets``
     - 700 loads and stores with atomics at 8% on two sets of WAYS + 3
       lines. Values, Writeback bytes and final memory.
   * - ``oldest_load_joins_store_buffer_read``
     - The oldest load joins a store-buffer ReadUnique that is not held for
       it, and a store-buffer write to another line of the set misses around
       the fill, with younger loads to the set.
   * - ``oldest_load_line_filled_then_evicted``
     - The oldest load issues around a younger load's fill of its line, with
       a store-buffer write and younger loads to the set.
   * - ``oldest_load_line_taken_by_younger_miss``
     - The oldest load sleeps on its own miss, allocated before it was the
       oldest, and younger loads miss into the set around the fill.
   * - ``oldest_load_joins_store_read_behind_writebacks``
     - Store-buffer misses into dirty sets, the oldest load joins the last
       one. The shape is aimed at the large build.
   * - ``oldest_load_bound_random``
     - 3,000 word loads and stores on two sets of WAYS + 4 lines, in random
       issue order. Each page uses a word offset of its own, so no load
       meets a store at its page offset on another page.
   * - ``load_after_flush_selects_store_on_other_page``
     - After an ordering flush the oldest load selects a 1-byte store at its
       page offset on another physical page, 21 (large) or 7 (small) entries
       behind the SQ head, with three resolved stores between them. The load
       returns memory within the bound.

Each directed bound test also fails when no run of its sweep reached the
shape it aims at, as seen at the ports.

Oldest-load tests (``dv/top/test_top_oldest.py``) use the same L2 timing and
episode count:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and pass criterion
   * - ``oldest_load_bound_two_sets``
     - 25 streams of 1,000 loads (60%) and stores of 1 to 8 bytes over
       WAYS + 3 pages, each with one line in set 0 and one in set 63, issued
       a cycle after allocation in random order. Each doubleword of a page
       has one access size, so no load is partly covered. Values, final
       memory and every episode against its bound.
   * - ``oldest_load_request_behind_set_work``
     - The oldest load misses into a full set while fills of younger misses
       and committed stores to the set and its neighbour keep arriving.
   * - ``load_becomes_oldest_with_request_in_flight``
     - The older load completes while the younger load's miss request is in
       the controller, its line is present, and a store miss to the set would
       choose that line. A second sweep holds the last MSHR.
   * - ``oldest_load_behind_same_offset_stores``
     - Three to five older word stores at the load's page offset on other
       pages, one of them resolving after the load issues.
   * - ``oldest_load_line_evicted_dirty``
     - A committed store's miss evicts the oldest load's line dirty just
       before the load misses, with a younger dirty miss in another set.
   * - ``oldest_load_after_removed_sleeper``
     - A mispredicted load sleeps on its miss as the oldest load and is
       removed before its grant. The next oldest load misses into a set of
       dirty lines while a younger load misses into the set and a committed
       store misses into another dirty set.
   * - ``oldest_load_offset_replay_behind_set_write``
     - The oldest load replays once behind a half and a word store at its
       page offset on other pages, and a committed store's write enters its
       set around its miss request.
   * - ``load_becomes_oldest_after_refused_miss``
     - MSHRS - 2 younger misses in other sets, then a load whose only older
       load completes around its miss request.
   * - ``oldest_load_after_flushed_request``
     - Streams 211 to 216 of ``oldest_load_bound_two_sets``, with the
       episodes of stream 216 checked.
   * - ``oldest_load_after_flush_in_request_cycle``
     - Stream 5079 of the two-set stress with mispredicted paths (a path in
       3 % of rename groups, 4 to 10 ops on the program's lines, resolved 20
       to 60 cycles after it starts). Each stream starts from its own seed
       after a reset.
   * - ``oldest_load_after_removed_oldest_miss``
     - Streams 5047, 5055 and 5058 of the same stress.
   * - ``oldest_load_read_held_two_sets``
     - Stream 7268 of ``oldest_load_bound_two_sets`` as it is.
   * - ``oldest_load_bound_three_sets``
     - Streams 6192, 6207, 6404 and 6527 with a line in sets 0, 13 and 63 of
       each of WAYS + 3 pages, 55 % loads and 35 % stores, and mispredicted
       paths as above.
   * - ``oldest_load_after_barrier_completes``
     - Streams 1008 to 1034 of the three-set stress with 10 % FENCE, LR, SC
       and AMO on the same lines and no mispredicted paths. An episode starts
       no earlier than the completion of an older barrier.

The loop measurements run again in ``dv/top/test_top_perf_loops.py`` on more
bodies and with other scheduler orders. The stream and the core stub are those
of ``throughput_loop_static_pairs_N`` with every store split when its STA falls
in lane 3, and the STA and STD ports take their oldest ready micro-op. Each
body is checked on its own against both throughput targets and the
ordering-flush target, and each body's figures are printed:

.. list-table::
   :header-rows: 1
   :widths: 36 24 40

   * - Test
     - Bodies
     - Load port picks
   * - ``throughput_loop_bodies_1024``
     - 1,024 ops, seeds 40 to 47
     - the oldest ready load
   * - ``throughput_loop_random_pick_64``, ``_256``
     - 64 and 256 ops, seeds 40 to 47
     - any ready load that is not held
   * - ``throughput_loop_random_pick_1024``
     - 1,024 ops, seeds 40 to 49
     - any ready load that is not held
   * - ``throughput_loop_half_oldest_1024``
     - 1,024 ops, seeds 40 to 49
     - the oldest ready load half the time, otherwise any ready load that is
       not held, drawn for each port in each cycle
   * - ``throughput_loop_random_pick_1024_more``
     - 1,024 ops, seeds 50 to 59
     - any ready load that is not held
   * - ``throughput_loop_half_oldest_1024_more``
     - 1,024 ops, seeds 50 to 59
     - as ``throughput_loop_half_oldest_1024``

Unit testbenches
----------------

The units whose rules are hardest to reach from the ports have a cocotb
testbench in ``dv/unit``, with a Python model of the unit's rules, run on
both builds in ``make test``: the sequencer, the store pipe with allocation,
the load pipe, the store queue, the load queue, the store buffer, the
store-set predictor and the L1. Each has directed cases for its own rules,
and all but the two pipes also run reset in traffic and random traffic.

Not checked
-----------

* How soon a hold bit rises behind a barrier, and that a FENCE waits for
  older stores to reach the L1, which the ports do not show.
* The LR window's length, beyond the wait of a probe.
* Which loads the predictor holds and for how long. It is judged by the flush
  rate, passes per load and values.
* Latency and throughput outside the measurements.
* Which load an ordering flush names among several violators, and whether
  flushes are raised that were not needed.
* The DTLB store bit and the allocation PC, and the cycle of an exception
  completion.
* Exactly-once drain, seen only through values, so a repeated identical
  write goes unnoticed.
* The order of own stores and agent writes at the L2 is followed only through
  data leaving the L1, so equal values loosen the check.
* Dirty lines that the final sweep fails to evict show only as a mismatch.
* The stub and scoreboard checks have no case of their own showing they can
  fail. Only the mutants show it, for the faults they plant.

Formal proofs
-------------

``make formal`` runs two SymbiYosys harnesses in ``formal/`` and a Verilator
run of each. Both drive ``mfl_store_queue`` with ``SQ_ENTRIES`` = 4 and one
load pipe through ``mfl_sq_driver``, which turns free inputs into legal
traffic (up to two stores a cycle, STA and STD in either order, faults,
retires, flushes) and keeps a shadow of every slot. Expected values come from
the shadow alone.

The forwarding harness (``mfl_sq_forward_check``) searches with any size,
offset and snapshot, with or without a page filter given a cycle ahead. The
drain harness (``mfl_drain_check``) adds
``mfl_store_buffer`` with ``CSB_ENTRIES`` = 4 and ``MSHRS`` = 2, a free
controller model and one watched byte, whose STD bytes carry their store's
allocation number.

The forwarding properties compare the E1 hit, pointer and cover bit
(``a_forward_hit``, ``a_forward_select``), the E2 data (``a_forward_read``)
and the pointers (``a_queue_pointers``) with the shadow. The drain
properties check the SQ's drain request and pointers (``a_drain_request``,
``a_sq_drain_once``, ``a_sq_pointers``), that a write of the watched byte
carries an unwritten store with no older one after it
(``a_l1_write_once_in_order``), that an empty CSB leaves no store unwritten
(``a_no_store_lost``), and that a CSB search returns the newest unwritten
byte (``a_search_newest_unwritten``). Each cover task must reach its covers
(``c_forward_full``, ``c_forward_far_lap``, ``c_search_unwritten``,
``c_write_with_other_pending``).

Induction
~~~~~~~~~

Every property is proved for all depths by k-induction with smtbmc and
Bitwuzla. The step starts from any state in which the assertions held for the
previous cycles, including states that no trace from reset reaches, so the
harnesses also assert invariants that tie the shadow to state inside the
units and close off those states. The invariants are proved together with the
properties, and the Verilator runs check them too. The checker
``mfl_sq_state_check`` reaches ``u_sq`` and ``u_driver`` by upward
hierarchical names, so the RTL has no port for formal. The invariants hold
from the first reset on, which ``reset_seen_r`` in the driver marks. It is the
driver's one flop with an initial value.

The invariants of the units are facts of the RTL:

=========================  ====  ===========================================================
Invariant                  Unit  Holds
=========================  ====  ===========================================================
``a_sq_state_pointers``    SQ    head, tail, free count and STA retire pointer equal the
                                 shadow's, and the last-retired pointer is one entry behind
``a_sq_state_status``      SQ    the valid, address-valid, fault, data-valid and both retired
                                 bits of every entry, live or free, equal the shadow's
``a_sq_state_owner``       SQ    a live entry is an STA with its STD allocated, with the
                                 shadow's lap bit and both ROB ids
``a_sq_state_address``     SQ    an entry with a translated address holds the shadow's dword,
                                 mask and low byte
``a_sq_state_data``        SQ    an entry with data holds the shadow's data
``a_csb_lines``            CSB   a line has at most two live entries, the younger behind the
                                 older, which is of the same line and no longer open, and an
                                 entry behind is open or closed
``a_csb_send``             CSB   the write request is one-hot and names a closed entry that
                                 is not behind, the age matrix orders every live pair one way,
                                 and an entry is sent exactly while the controller model holds
                                 its write
``a_csb_watched_bytes``    CSB   every watched byte in the CSB belongs to a pending store, the
                                 entry behind holds a younger store than the one ahead, and
                                 every pending store has its own or a younger store's byte in
                                 the CSB
``a_csb_newest``           CSB   the youngest watched byte in the CSB is the newest pending
                                 store's
``a_sent_byte``            CSB   a write that is sent carries its entry's watched byte
=========================  ====  ===========================================================

The other invariants are facts of the shadows. ``a_shadow_pointers``,
``a_shadow_slots`` and ``a_shadow_rob_order`` keep the driver's slots between
head and tail, its retired bits below the retire pointers and its ROB ids
rising by two or three a store. ``a_store_numbers`` and ``a_pending_stores``
keep the drain harness's live store numbers within 29 above the floor and
rising along the SQ, with every pending store older than any store in the
SQ. ``a_checking_after_reset`` starts the checks only after a reset.

Yosys samples a clocked assertion and checks it one cycle later, so an
induction length of 2 is the shortest that covers a registered operand.

The drain proof is split in five runs, because the step over the whole
harness did not finish in ten minutes. Each run proves its own assertions and
assumes only those that earlier runs prove:

* ``prove_queue``: the SQ, driver and store-number invariants with
  ``a_sq_drain_once`` and ``a_sq_pointers``, assuming nothing
* ``prove_buffer``: ``a_csb_lines`` and ``a_csb_send``, assuming nothing
* ``prove_pending``: ``a_pending_stores``, assuming ``prove_queue``
* ``prove_watch``: ``a_csb_watched_bytes`` and ``a_sent_byte``, assuming the
  three runs above
* ``prove_result``: ``a_csb_newest`` and the other three properties, assuming
  all four runs above

Each run checks with ``select -assert-count`` that it proves as many
assertions as it should, so a split that removes too much fails.

read_slang cannot parse the units' own assertions (implication,
``$onehot0``, ``$stable``). ``formal/strip_assertions.sh`` therefore copies
the RTL without the part of each module from the ``// ASSERTIONS`` label on,
and the proofs read the copies. The script fails when that part contains an
``always`` block. The units' assertions run in Verilator, where they also
check that the driver keeps each unit's input rules.

Results
~~~~~~~

================================================  =========  ==============================  ======  =====
Run (``make formal``)                             Engine     Depth or length                 Result  Time
================================================  =========  ==============================  ======  =====
``sq_forward_prove``, 5 properties, 9 invariants  smtbmc     k-induction, length 3           pass    20 s
``sq_forward_cover``, both covers                 smtbmc     12 cycles                       pass    12 s
``drain_prove_queue``, 2 properties, 10 invar.    smtbmc     k-induction, length 2           pass    58 s
``drain_prove_buffer``, 2 invariants              smtbmc     k-induction, length 2           pass    22 s
``drain_prove_pending``, 1 invariant              smtbmc     k-induction, length 2           pass    134 s
``drain_prove_watch``, 2 invariants               smtbmc     k-induction, length 2           pass    158 s
``drain_prove_result``, 3 properties, 1 invar.    smtbmc     k-induction, length 2           pass    115 s
``drain_cover``, both covers                      smtbmc     11 cycles                       pass    43 s
``verilator_sq_forward_check``                    Verilator  3 seeds of 200,000 cycles       pass    29 s
``verilator_drain_check``                         Verilator  3 seeds of 200,000 cycles       pass    35 s
================================================  =========  ==============================  ======  =====

Times are wall-clock from ``make formal JOBS=2`` (two runs at a time, 5 min
47 s in all) after removing ``build/formal``, on an eight-core machine shared
with other jobs. The Verilator times include the build.

The harnesses were checked against faults planted in copies of the RTL
(deliberate test faults, not part of the design). Selecting the cover bit
from the same-lap group only fails the induction of ``a_forward_select``. A
retry answer that frees the CSB entry fails ``a_csb_lines`` in
``prove_buffer`` and ``a_csb_watched_bytes`` in ``prove_watch``. Such a fault
shows as a failed induction step, which fails the target, and the ``bmc``
task of the same ``.sby`` file gives a trace from reset.

The proofs leave out:

* DTLB misses and STA replay, AMO, SC, LR and FENCE entries, store-set links
  and the second load pipe, which the driver never produces
* an STD allocated in the group after its STA, because the driver sends both
  in one group
* progress, because no property bounds the time for a committed store to
  reach the L1, and a store held back forever shows only when the CSB empties
* the units' own assertions, which run only in Verilator
* logic written after a module's ``// ASSERTIONS`` label, which the copy
  leaves out (the copy script fails only on an ``always`` block there)

Coverage
--------

``make coverage`` runs the ``make test`` suite on simulators built with
``--coverage-line`` (``MFL_COVERAGE=1``), and ``scripts/coverage_report.py``
merges the runs of each build per source location and prints line and
branch coverage per file and the count of every cover point. It fails when a
total is below 90%, a cover point is not hit in one build, a test fails, or
a step cannot run (missing data, an unparsed line, totals that disagree with
``verilator_coverage``, or a cover module and a section Cover points that
list different points). A line counts when a Verilator line or branch point
spanning it was reached, and a branch is one arm of an ``if`` or ``?:``.
Toggle and expression coverage are not measured. ``dv/coverage.vlt`` holds
no exclusion.

=======  ========================  ===================  ====================================
Build    Lines                     Branches             Lowest files (lines, branches)
=======  ========================  ===================  ====================================
large    2,679 of 2,709, 98.9%     725 of 756, 95.9%    ``mfl_pkg.sv`` (77.8%, no
                                                        points), ``mfl_alloc.sv`` (93.3%,
                                                        75.0%)
small    2,670 of 2,709, 98.6%     720 of 756, 95.2%    ``mfl_l1d.sv`` (73.1%, 37.5%),
                                                        ``mfl_pkg.sv``, ``mfl_alloc.sv``
=======  ========================  ===================  ====================================

Most unreached lines are one arm of the pointer and ROB-id functions, and the
size cases of ``misaligned`` in ``mfl_pkg.sv``. The small build never reaches
the second-pipe ordering in ``mfl_l1d.sv``. The figures come from one
``make ci`` run on a clean clone of the release tree, in which all 170
pytest entries passed.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in
``dv/cover/mfl_lsu_cover.sv``, bound to ``mfl_lsu`` in the coverage build
only, and recorded as Verilator ``user`` points. They watch the ports and the
signals listed in *Mudflat-LSU microarchitecture*, section Signals between
units. The line of an access comes from its DTLB answer, so a DTLB-miss replay
is not followed. Where the ports do not show an event, a point watches the
nearest condition that does, and its row says what it sees.
``scripts/coverage_report.py`` reads the point names from the first column of
the table below, and the counts are from one ``make coverage`` run of the release tree.

.. list-table::
   :header-rows: 1
   :widths: 30 50 10 10

   * - Point
     - Seen when
     - Large
     - Small
   * - ``c_flush_at_violating_resolve``
     - ``violation_valid`` with ``violation_train`` in a flush cycle. A
       violation that the flush drops may not be reported, so only those
       still reported count.
     - 10
     - 4
   * - ``c_std_during_replay``
     - A replay pass is cancelled and an STD was taken in its E0 to E2.
       Whether the load waits for that STD is not seen.
     - 3,999
     - 605
   * - ``c_probe_invalidate_on_delivered_line``
     - An invalidating line event from a ProbeInvalidate hits a line from
       which an unretired load delivered on its issue pass.
     - 503
     - 374
   * - ``c_load_load_violation``
     - ``violation_valid`` without ``violation_train``.
     - 213
     - 85
   * - ``c_mshrs_full_in_fence_drain``
     - ``seq_csb_close`` with a FENCE at the SQ head, a CSB write request, and
       at least ``MSHRS`` - 1 MSHRs requested. The answer is not watched.
     - 12
     - 171
   * - ``c_sc_fail_after_probe``
     - An SC returns 1 after a probe of the line reserved by the last LR.
     - 49
     - 47
   * - ``c_perform``
     - ``o_seq_perform_valid``.
     - 583
     - 583
   * - ``c_flush_in_perform_cycle``
     - A flush removes the announced micro-op in its announcement cycle.
     - 17
     - 14
   * - ``c_lr_window_probe``
     - A probe of the reserved line within 64 cycles of the LR's completion
       and before the next SC. Its wait is not seen.
     - 221
     - 192
   * - ``c_sequencer_slot``
     - Pipe 0 delivers with ``o_seq_cmpl_valid`` and no ``o_ld_cmpl_valid``.
     - 1,582
     - 1,484
   * - ``c_partial_cover_sleep``
     - An issue pass is cancelled while the last resolved older store covers
       part of its bytes. Another store may have been selected.
     - 349
     - 304
   * - ``c_page_mismatch_replay``
     - An issue pass is cancelled while the last resolved older store
       overlaps it at the same offset on another page.
     - 441
     - 270
   * - ``c_fill_beat_with_store_write``
     - A GrantData beat while ``csb_wr_valid`` is high. Whether both use one
       RAM is not seen.
     - 1,825
     - 3,083
   * - ``c_probe_during_amo``
     - A probe of an AMO's line between its announcement and completion.
     - 13
     - 19
   * - ``c_all_mshrs_requested``
     - Every MSHR has a request on A not yet granted.
     - 220
     - 841
   * - ``c_two_stores_one_line``
     - Two STAs to one line retire within four cycles. The merge is not seen.
     - 7,096
     - 6,709
   * - ``c_compack_at_limit``
     - A CompAck 32 or more cycles after its grant's last beat. Reached only
       by ``test_compack_held_to_limit``.
     - 26
     - 9
   * - ``c_training_two_rows``
     - A training of two different SSIT rows reaches its merge step.
     - 684
     - 186
   * - ``c_alloc_in_flush``
     - An allocation group in a flush cycle.
     - 487
     - 257
   * - ``c_probe_on_upgrade``
     - A ProbeInvalidate for a line whose Upgrade is on A and not granted.
     - 63
     - 64

Mutants
-------

The rows of ``mutants/table.csv`` are deliberate test bugs. Each is a one-line
RTL fault that ``scripts/mutants.py run`` applies to a copy of ``rtl/``, never
to the product, before running the test named in its row. A test failure or
the testbench's cycle watchdog is a kill, and the run stops at the first
failing cocotb test (``dv/common/mfl_fail_fast.py``). A build error, a line
that no longer applies and a wall-clock time-out are no kill and fail the
run. ``scripts/mutants.py draw`` draws lines with ``shuf`` and takes each
fault from a fixed list of operators.

The last column of a row records a survivor and its kind. A row recorded as
equivalent must survive its test, and the run then calls
``bash formal/prove_mutant.sh`` for it, so its proof runs in CI and the row
counts as proved only when the proof passes. A waived or open row must
survive. Any other outcome fails the run, which ends with the counts of
killed, proved, waived and open rows.

The table was drawn in parts:

* M01 to M30 across the unit files (seed 20261220), 15 in control logic and
  15 elsewhere, and M31 to M35 (seeds 20261221 to 20261224).
* M36 to M55 with ``--files`` (seed 17), one control and one data line from
  each of the sequencer, probe queue, CompAck logic, atomic stages, AMO ALU
  (two data lines, because it has no control line), load pipe, the LQ's
  hold, resolved and miss logic, and the store-set predictor.
* M56 and M57 from the probe queue, and M58 and M59 from the controller
  pipeline.
* M60 to M79 come from the TLB's units. The TLB verification notes give
  their draw and results.

Eight rows have left the table, and no row was redrawn. M13 left when the
probe path removed its line. M02, M09, M17 and M25 left when their lines were
rewritten, and M05, M50 and M51 when the LQ's search bound and resolved logic
were removed. None of them was recorded as a survivor, and none has been run
since. M38 and M39 left once because their text stood on two lines of the
probe queue, and both came back when rows began to carry their line number.
M55's fault was moved once to the line that now holds the same flag.

The table holds 51 rows of the LSU's units, 25 in control logic. Rows of
units with their own testbench run against it, the allocation and store-pipe
rows against the top-level tests.

======================  =====  ======  ==========  ========
Unit                    Rows   Killed  Equivalent  Waived
======================  =====  ======  ==========  ========
L1                      26     22      M41, M57    M19, M26
load queue              6      5       M49
store queue             5      4       M07
store pipe              4      4
store buffer            3      3
load pipe               2      2
sequencer               2      2
store-set predictor     2      2
allocation              1      1
======================  =====  ======  ==========  ========

The survivors and the latest kill:

* M19 (PLRU reset value) is waived, because no rule of the specification
  fixes which valid way is evicted.
* M26 (``>`` for ``>=`` in the data-read grant's age compare) is waived,
  because two live loads never share an LQ index.
* M07 (reset value of a free SQ entry's address-valid bit) is equivalent.
  ``bash formal/prove_mutant.sh M07`` applies the row to a copy of the SQ and
  proves by k-induction (length 3) that a miter of the RTL and the copy keeps
  the same state, except the address-valid and address-chain bits of free
  entries. Its outputs are the same too, except the head view's address-valid
  bit while the head entry is free, which the sequencer reads only with a
  valid head. Both copies take the formal driver's traffic and store-set
  links that keep the SQ's link rules, with no atomic entries and no DTLB
  misses. The run takes about 30 s. The same script fails on M01, M23 and
  M35.
* M41 (default index of the channel E pick in the CompAck unit) is
  equivalent. ``bash formal/prove_mutant.sh M41`` runs eqy on the unit in the
  large build against a copy with the row applied, with ports and registers
  matched by name and nothing else. Every register and output is proved
  equal, because the default index is read only in cycles with a pick, and in
  those the loop always overwrites it. The run takes 66 s. The same script
  fails on M40.
* M49 (reset value of the LQ's pending hold bits) is equivalent.
  ``bash formal/prove_mutant.sh M49`` builds a copy of the LQ that
  instantiates the mutated hold unit and proves by k-induction (length 2)
  that a miter of the two LQs (4 entries, SQ of 4, two load pipes, 2 MSHRs)
  keeps the same state, except the pending and hold bits of free entries.
  Its outputs are also the same, except the hold bits of free entries, which
  carry no meaning. The inputs are unconstrained except that every E2 update
  names an allocated entry, the rule that the LQ's own update assertion
  checks in simulation. The run takes 9 to 29 s. With the hold bits of free
  entries compared, or without the update rule, the miter fails within three
  cycles.
* M57 (source field of a ProbeAck on channel C) is equivalent.
  ``bash formal/prove_mutant.sh M57`` runs eqy on the probe queue through
  ``formal/mfl_l1d_probe_view.sv``, which shows the channel C source only
  while no probe answer is on C, because the source names a writeback buffer
  and carries no meaning on a ProbeAck. Every other output and every
  register are proved equal. The run takes 49 s. The same script fails on
  M56.
* M39 (the probe queue's record of the last message on C held at one) is
  killed by ``test_probe_answers_alternate_with_writebacks`` in the L1 unit
  testbench. With C stalled, a Writeback sits on C while a second Writeback
  is buffered and a ProbeAckData falls due. *Mudflat-LSU microarchitecture*,
  Probes, has waiting answers and Writebacks alternate, so the answer must
  follow the first Writeback, and the copy sends both Writebacks first. The
  test reads "alternate" as the kind that did not go last goes next. It
  checks its own premise at the ports (the first Writeback held on C for the
  whole stall, both evictions seen, no message sent early), but not that the
  second Writeback's data is buffered by the release, which rests on the C3
  and C4 stages and a 20-cycle margin.

