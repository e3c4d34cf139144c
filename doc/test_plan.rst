Top-level test plan
===================

The directed, predictor, probe, program and measurement tests drive
``mfl_lsu`` through the environment of the top-level verification notes,
whose scoreboard checks every value, completion, wakeup and L2 message
against the reference model. The pass criteria below come on top of those checks. A test
also fails when its stimulus did not land where it was aimed, for example a
scripted issue that slipped.

Directed tests use a scripted core stub (``dv/top/scripted.py``). It
allocates a short program as the normal stub does, then issues chosen
micro-ops at chosen cycles on chosen pipes, holds chosen retirements and
sends partial flushes from chosen micro-ops. Script cycles count from the
first cycle after the whole program was allocated. Everything else follows
eager knobs: allocation and issue as early as possible, retire on
completion, an ordering flush in the cycle of its request, an L2 latency of
16 cycles and Exclusive grants, so that stores hit. Lines are brought into
the L1 with loads before a test aims at them. Events that the ports do not
show are swept in steps of one cycle over a range wide enough to contain
them, and where a port shows the event (the SQ free count, channel A) the
test checks that the sweep covered it.

Directed tests
--------------

These are in ``dv/top/test_directed.py``, run by
``dv/top/test_top_directed.py``. They use PC 0 for every operation, so once
one of them trains the predictor, every later load of the file shares one
store set.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Pass criterion
   * - ``sta_load_distance``
     - A store and a younger load to overlapping bytes, STA-to-load issue
       distance -3 to +3, on every pipe. A covering doubleword store, a byte
       load inside it, a word store partly covering a doubleword load, and a
       covering store whose STD comes six cycles after the STA.
     - At +1 or more the load is never flushed. At 0 or less it is flushed
       exactly once, and the request appears no earlier than the STA
       completion. Design review, finding 1.
   * - ``drain_against_load``
     - A store retired at a fixed cycle and a load to its bytes issued from
       2 cycles before to 33 after, on every pipe. Covering and partly
       covering stores, and a covering store behind five others that keep
       the store buffer more than half full.
     - The load returns the store's bytes without a flush, and the SQ free
       count shows the drain inside the window. Design review, finding 2.
   * - ``fill_against_previous_occupant``
     - A full set (clean, then dirty) and a miss that evicts one line,
       whose victim a first run finds. Each sweep point resets the block, rebuilds the set and loads the victim
       with its address stage from 4 cycles before to 10 after the first
       GrantData beat.
     - The miss request stays on its cycle and memory matches at the end.
       Design review, finding 6.
   * - ``fill_beat_against_store_write``
     - Every way of set s holds an Exclusive line and gets a store. A miss
       to the empty set s+1 fills one of those ways, swept over 45 cycles.
     - Read-back loads of both sets and the final memory compare match, so
       no byte is lost. Second review, case 4.
   * - ``flush_with_store_resolve``
     - A load runs two cycles before an older STA to its bytes. A flush from
       the load, the store or a younger micro-op is sent from the STA's
       issue to its completion.
     - A flush that removes the load or the store leaves no ordering-flush
       request until the load has run again. A younger flush leaves the
       violation standing. Requirements, corner cases.
   * - ``std_during_sleep_decision``
     - A covering store with its address resolved, its STD issued from one
       cycle before to six after the load, on every pipe.
     - The load returns the STD's data, without a hang or a flush.
       Requirements, corner cases.
   * - ``std_during_replay``
     - A load through a synonym page that misses in the DTLB replays after
       the refill and meets the store without data. The STD is swept from 3
       cycles before the refill to 8 after.
     - The load returns the STD's data after at least one replay, without a
       hang. Requirements, corner cases.
   * - ``partial_cover_waits_for_drain``
     - Byte, half and word stores partly covering a doubleword load, retire
       held for 30 cycles, on every pipe.
     - The first pass is cancelled and the merged value is delivered only
       after the store has committed. Requirements, store queue.
   * - ``covered_store_without_data``
     - A covering store whose STD comes 6, 12 or 30 cycles after the STA,
       with a doubleword or a half load.
     - The load returns the STD's data after the STD, without a flush.
       Requirements, store queue.
   * - ``page_number_mismatch``
     - A store, a load at the same page offset on another physical page, and
       a load through a synonym of the store's page, issue distance -2 to +4
       on every pipe.
     - The first load returns memory and is never flushed. The synonym load
       returns the store's data and is flushed exactly when it ran before
       the STA's address write. Microarchitecture notes, Load pipe.
   * - ``exceptions_with_tval``
     - Misaligned half, word and doubleword loads and stores, page faults,
       access faults, both on one page, misaligned accesses on faulting
       pages, on every pipe, and a misaligned store followed by a load to its
       doubleword.
     - Cause and tval as specified, misaligned before page fault before
       access fault. The faulting store is never seen and never reaches
       memory. Requirements, outputs.
   * - ``dtlb_miss_and_refill``
     - Loads and an STA to absent pages, with walks of 0 cycles (refill in
       the cycle of the miss answer) and 7 cycles.
     - Loads replay after their refill. The STA completes late with its
       ready low at re-entry. Interface specification, DTLB.
   * - ``reset_in_flight``
     - Reset between GrantData beats, inside a Writeback, with stores in the
       store buffer, with a load waiting for its STD, and with an
       ordering-flush request pending.
     - A new program is allocated in the first cycle after reset, its loads
       miss and return the L2's data, and memory matches. Requirements,
       reset.

Store-set predictor
-------------------

These are in ``dv/top/test_top_predictor.py`` with their pytest entry. The
normal core stub issues every micro-op as early as it may, so an aliasing
load is ready in the cycle after its allocation and only its hold bit can
keep it back. A scripted issue waits while its load is held. A loop test
trains on its first 1,000 ops (whole iterations) and measures the ops after
them. Each test keeps its PCs apart from the others in the low twelve bits.
Passes, held cycles and flush counts of each phase are printed on
``FIGURE`` lines.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Pass criterion
   * - ``issue_after_allocation``
     - A loop of a pointer load, two pairs of a store whose address waits
       for it and a load of its bytes, and one free load. Two micro-ops
       allocated a cycle, 500 iterations measured.
     - Training raises ordering flushes with aliasing loads issued in the
       cycle after allocation. After it, fewer than one flush per 1,000
       loads. Design review, finding 7.
   * - ``late_store_passes``
     - The same loop, each store's data waiting for a chain of four loads.
       300 iterations measured.
     - Nine in ten measured stores have no data in the cycle after their
       load's allocation. After training no aliasing load makes a pass that
       did not deliver and entered a pipe before its store's STD issued.
       Design review, finding 8.
   * - ``set_resolving_out_of_order``
     - A loop storing a[i] and loading a[i-1], one PC each, with every even
       store's address waiting for a chain of two loads. 800 iterations
       measured.
     - Training raises ordering flushes, and after it there are fewer than
       one per 1,000 loads. Second review, case 6.
   * - ``training_with_partial_flush``
     - A load runs two cycles before an older STA to its bytes. A flush from
       the load, the store or a younger load is sent from the STA's issue
       to three cycles after its completion, and the ROB answers the
       ordering-flush request four cycles late. New PCs at each point, then
       two eager runs of the same pair.
     - The load ran ahead, the flush landed on its cycle, a younger flush
       left the violation standing, and memory matches. Design review,
       finding 12.
   * - ``reset_with_trained_tables``
     - A loop trains, then reset in mid-traffic, in the cycle of an ordering
       flush, and one and three cycles after one. The loop runs again from
       the first cycle after each reset.
     - Allocation in the first cycle and memory matches. The tables may keep
       or lose their training, so flushes after reset are only printed.
   * - ``allocation_in_first_cycle``
     - A store and an aliasing load with trained PCs, allocated in one group
       in the first cycle after reset, four times.
     - The group is allocated in the first cycle and the load returns the
       model's value, held or flushed.
   * - ``random_aliasing``, ``random_aliasing_with_flushes``
     - 3,000 random loads and stores over three or four lines with 64
       recurring PCs, eager issue and late store data. The second adds
       partial flushes, mispredicted paths, allocation in flush cycles,
       remapped pages and DTLB misses.
     - The run raises an ordering flush and holds a load, or it did not
       exercise the predictor.

Probes and coherence races
--------------------------

These are in ``dv/top/test_top_probes.py`` with their pytest entry. The
scripted stub runs as in the directed tests, and the second agent starts
accesses from hooks in a chosen cycle or on an event at the ports (a request
taken on A, a Writeback shown on C). A sweep must reach each outcome it aims
at. Each counterexample of the channel model has a test of its name here,
which ``test_probe_tests_cover_every_counterexample`` checks. The controller
model's two (``state_with_tag`` and ``busy_until_free``) keep the tests that
the protocol models notes name.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Pass criterion
   * - ``probe_during_fill``
     - A load misses, and ProbeInvalidate (with a write) or ProbeShared is
       sent 0 to 15 cycles after its read is taken, before the grant.
     - ProbeAck without data, and the load returns the agent's bytes from
       the grant that follows. Interface specification, L2 channels.
   * - ``probe_on_dirty_victim``
     - A miss evicts a dirty line. The agent writes a dirty line of the set
       from the miss's issue, the victim while its Writeback waits on C
       (held six cycles), and the victim 0 to 11 cycles after the Writeback
       was taken, with the WbAck 24 cycles late.
     - ProbeAckData from the array, and ProbeAck with the Writeback in the
       buffer and after it left, all three reached. The line reads back the
       agent's bytes over the store. Interface specification, L2 channels.
   * - ``probe_on_store_buffer_entry``
     - A committed store, alone or behind five others, and the agent's write
       of its bytes from 6 cycles before its retire to 30 after.
     - The agent's value stays if the ProbeAckData carries the store, and
       otherwise the store's. Both orders are reached. Interface
       specification, Where requests meet.
   * - ``probe_between_same_address_loads``
     - A younger load reads a line, the agent writes it, and the older load
       to the same bytes runs 2 to 24 cycles later, on both pipes, also with
       ProbeShared.
     - If the older load returns the new value, the younger runs again and
       returns it too. Both outcomes are reached. Requirements, corner
       cases.
   * - ``upgrade_dataless_after_loss``
     - A store to a Shared line sends an Upgrade, and ProbeInvalidate takes
       the copy 0 to 11 cycles after the Upgrade is taken, or while it is
       held on A.
     - ProbeAck, then GrantData for the Upgrade (a held Upgrade may become a
       ReadUnique), with the store's and the agent's bytes in the line.
   * - ``upgrade_way_evicted``
     - As above with a grant latency of 40, while twice as many lines as
       ways are read in the set.
     - Every line of the set reads back the model's values. Design review,
       finding 3.
   * - ``finding4_csb_head_line_contended``
     - Forty stores to one line while the agent writes its last doubleword
       every 6 cycles.
     - Each store appears in L1 data within 16 + 2 x (L2 latency + 24) + 6
       cycles of its commit (102 at a latency of 16), and at least ten
       probes reach the line. Design review, finding 4.
   * - ``head_grant_probed``
     - As above, with the agent writing as soon as each CompAck allows.
     - Each store appears within 16 + 2 x (L2 latency + 24) cycles of its
       commit.
   * - ``review2_case1_probes_on_fresh_grant``
     - Forty loads and stores to one line, each load's address waiting for
       the load before, and the agent writing as soon as each CompAck
       allows.
     - At least eight probes follow a CompAck within two cycles, and the
       program completes within a watchdog of 1,500 cycles. Second review,
       case 1.
   * - ``opposite_csb_order``
     - Stores to line 1 then line 0, thirty times, while the agent writes
       line 0 then line 1 every 4 cycles.
     - Both lines drain and memory holds the last stores.
   * - ``lr_window_restart``
     - Skipped, because the environment has no LR micro-op.
     - Second review, case 2.
   * - ``oldest_load_latency_with_probes``
     - ``oldest_load_latency`` while the agent writes dirty lines of sixteen
       other sets every 3 cycles.
     - The oldest load completes within L2 latency plus 24 cycles.
   * - ``oldest_load_after_writeback``
     - A younger miss evicts dirty line X and the oldest load to X issues 0
       to 10 cycles later. The WbAck comes 16 cycles after the Writeback and
       the L2 grants the read after it.
     - The oldest load completes within L2 latency plus 24 cycles. Second
       review, case 5.
   * - ``read_passes_writeback``
     - As above, with C held low for 24 cycles from the miss and the oldest
       load issued 4 to 16 cycles after it.
     - The read follows the Writeback's last beat and the load returns the
       written data.
   * - ``random_probe_storm``
     - 2,000 random operations over six lines, the agent in 12% of the
       cycles, ready low on A and C one cycle in three, and a reset in
       mid-traffic.
     - The scoreboard's checks and the memory compare.

Sequencer cases
---------------

The reviews assign these cases to the sequencer's tests.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Case
     - Test
     - What the test must show
   * - The sequencer's held CompAck (design review, finding 4)
     - The atomic tests of ``dv/unit/l1d``
     - A grant for the sequencer sends its CompAck after the sequencer's
       next attempt on the line, or 32 cycles after the fill, so a contended
       line cannot starve a FENCE or AMO.
   * - A load after an AMO or failing SC (design review, finding 10)
     - ``dv/top/test_top_atomics.py::test_amo_sc_entry_not_forwarded``
     - The load returns the memory value, never the operand in the SQ
       entry.
   * - LR spin loop against a waiting probe (second review, case 2)
     - ``dv/top/test_top_atomic_programs.py::test_lr_spin_lock_release``,
       ``lr_window_restart``
     - The probe is answered within 64 cycles of its arrival and the loop
       ends.
   * - Interrupt flush at the ROB head during an AMO (second review, case 3)
     - ``dv/top/test_top_atomics.py::test_perform_flush_sweep``
     - With a flush from the AMO's id in each cycle around
       ``o_seq_perform_valid``, memory changes exactly once.

Atomics tests
-------------

``dv/top/test_top_atomics.py`` and ``dv/top/test_top_atomic_programs.py`` run
on both builds.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it shows
   * - ``test_amo_sc_entry_not_forwarded``
     - Loads after an AMO or a failing SC return memory, never the operand,
       with retire held 0 or 40 cycles.
   * - ``test_fence_drain_mshr_full_secondary_miss``
     - Every MSHR busy while a FENCE waits for the store buffer, with
       secondary misses issued in that window (corner case of the
       requirements).
   * - ``test_reservation_lost_to_probe``
     - ProbeInvalidate, ProbeShared or an agent write between LR and SC make
       the SC fail and write nothing; a control run succeeds (corner case of
       the requirements).
   * - ``test_perform_flush_sweep``
     - Interrupts from 8 cycles before to 4 after the announcement of AMO add
       (double and word), AMO max (word) and SC (double and word). Each takes
       effect exactly once or not at all, as the flush cycle decides.
   * - ``test_reset_mid_fence_drain``, ``test_reset_mid_amo``
     - Reset swept across the operation, then traffic allocated in the first
       cycle after reset.
   * - ``test_random_atomics``
     - 2,000 operations with atomics at about one in 25, with the agent,
       flushes, interrupts, wrong paths and a reset in the run.
   * - ``test_lr_spin_lock_release``
     - A loop spinning with one or four LRs a pass while the agent releases
       the lock 0 to 63 cycles after an LR retired. The ProbeInvalidate is
       answered within 64 cycles and the first LR after it sees the lock
       free.
   * - ``test_program_amo_counter``
     - A traced program of 120 ``amoadd.d`` on a counter while the agent adds
       to it. The old values of both sides are 0 to the final count minus
       one, once each, and the core's strictly increase. Every other value
       equals the trace.
   * - ``test_program_lr_sc_lock``
     - A traced LR/SC lock loop against an agent that takes the same lock
       only when free. The counts read under the lock are distinct and the
       final count is the sum of both sides' rounds.

Program streams
---------------

``dv/top/test_programs.py`` runs five small RISC-V programs from
``dv/tests/cases``: a memcpy, a linked-list walk, a stack spill and reload
loop, a mix of sign and zero extension with NaN-boxed floating-point loads,
and a loop with recurring aliasing pairs. Each is compiled with
gcc-riscv64-unknown-elf for rv64gc and run on qemu-riscv64 in user mode,
which logs the registers before every instruction. The programs check
themselves and must exit with 0, and everything is generated at test time.

The converter (``dv/top/programs/stream.py``) decodes each load and store
from the program image at its PC, and takes the address from the base
register, the store data from the source register and the loaded value from
the registers after the instruction. It fails on a line it cannot parse, on
a trace that ends at a memory access and on a traced load value that differs
from the image updated by the traced stores. Its own tests
(``dv/top/programs/test_stream.py``) decode every load and store form of
RV64GC and check that damaged traces are refused.

The stream runs through the normal core stub, out of order, with DTLB misses
on remapped pages, after the program's initial memory has been written into
the L2 model and the reference model. Every loaded value must equal both
the model's and the simulator's, and memory must match at the end.

Measurements
------------

``dv/top/test_perf.py`` prints each figure on a ``FIGURE`` line with the
test name and the build, and fails when the requirement's target is missed.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Method
     - Target
   * - ``load_to_use_hit``
     - L1-hit loads of every size on every pipe, from issue to data, with
       the wakeup at issue plus 3 and no cancel.
     - 4 cycles
   * - ``load_to_use_forward``
     - Loads fully covered by an older store with data, held in the SQ.
     - 4 cycles
   * - ``throughput_aliasing_stream``
     - 10,000 ops on warm lines, two loads to one store, 20% of the loads
       reading the bytes of one of the last four stores within eight ops.
       Four micro-ops a cycle are allocated and retired, and each issues in
       the cycle after its allocation. Replay passes and held cycles per
       load, allocation stalls and ordering flushes are printed, and the
       same run without aliasing as a reference.
     - Large 1.8 loads and 0.9 stores a cycle, small 0.9 loads
   * - ``ordering_flush_rate``
     - A loop of 12 ops with fixed PCs, store addresses waiting for the load
       before them and aliasing loads ready at once, about one op allocated
       a cycle. Flushes are counted after the first 1,008 ops (whole
       iterations).
     - Below 1 per 1,000 loads
   * - ``oldest_load_latency``
     - Sixteen sets full of dirty lines, then 96 loads to new lines in those
       sets in random order, L2 latency 30. Latency runs from the later of
       a load's issue and the completion of every older load to its data.
       Held load-cycles are printed.
     - L2 latency plus 24 cycles

Cover points
------------

The cover points are ``cover property`` statements in
``dv/cover/mfl_lsu_cover.sv``, bound to ``mfl_lsu`` in the coverage build
only. They watch the top's ports and the signals between units named in the
microarchitecture notes. Where these do not show an event, a point watches
the nearest condition that does show, and its row says what it sees.

Some points follow an access through the ports. The line of a load's issue
pass, or of an STA, LR, SC or AMO issue, comes from its DTLB answer two
cycles later. A DTLB-miss replay is not followed, so its line stays unknown.
A probe counts as pending from its acceptance on B until its answer on C,
and an MSHR as requested from its request on A until the last beat of its
grant. Every point must be hit in both builds, and ``make coverage``
counts them (top-level verification notes, Coverage).

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Point
     - Seen when
     - Why it matters
   * - ``c_flush_at_violating_resolve``
     - A store's LQ search reports a violator (``violation_valid`` with
       ``violation_train``) in a cycle with ``i_flush_valid`` high. Whether
       the flush removes the store or the load is not seen, and a violation
       that the flush drops may not be reported at all.
     - A violation against a removed micro-op is dropped and others stand.
       Requirements, corner cases.
   * - ``c_std_during_replay``
     - A pass is cancelled three cycles after its pipe's issue ready was low
       (a replay), and an STD was taken in that replay's E0, E1 or E2. The
       point does not see whether the load waits for that STD.
     - An STD that arrives while its load is replayed is not lost.
       Requirements, corner cases.
   * - ``c_probe_invalidate_on_delivered_line``
     - A line event with ``line_event_invalid`` for a line with a pending
       ProbeInvalidate, while a load that delivered from that line on its
       issue pass has not retired (the last four such loads of each pipe).
     - The LQ marks that load for the load-load check. Requirements, corner
       cases.
   * - ``c_load_load_violation``
     - ``violation_valid`` without ``violation_train``, a request of the
       load-load check.
     - Two loads to one address never see new data and then old.
   * - ``c_mshrs_full_in_fence_drain``
     - ``seq_csb_close`` with a FENCE at the SQ head (``sq_head_kind``),
       ``csb_wr_valid`` high and at least ``MSHRS`` - 1 MSHRs requested. A
       store-buffer write may not take the last free MSHR, so it is refused
       in this state. The controller's answer itself is not watched.
     - An MSHR-full secondary miss during a fence drain. Requirements,
       corner cases.
   * - ``c_sc_fail_after_probe``
     - An SC completes with 1 on pipe 0, and a probe of the line reserved
       by the last completed LR was accepted after that LR completed or was
       still unanswered when it completed.
     - A reservation lost to a probe between LR and SC. Requirements,
       corner cases.
   * - ``c_perform``
     - ``o_seq_perform_valid``.
     - An AMO or a succeeding SC announces its write.
   * - ``c_flush_in_perform_cycle``
     - A flush that removes the announced micro-op in the announcement
       cycle.
     - The write is cancelled, so the atomic takes effect at most once.
   * - ``c_lr_window_probe``
     - A probe of the reserved line accepted within 64 cycles of the LR's
       completion and before the next SC completes. How long the probe
       waits is not seen.
     - The LR window holds the probe, and a spin loop lets it in within 64
       cycles.
   * - ``c_sequencer_slot``
     - Pipe 0 delivers data with ``o_seq_cmpl_valid`` and without
       ``o_ld_cmpl_valid``.
     - The sequencer's result takes a claimed pipe-0 slot.
   * - ``c_partial_cover_sleep``
     - An issue pass is cancelled while the last resolved, unretired older
       store covers part of its bytes in the same doubleword. A younger
       store that is not the last resolved one may have been selected
       instead.
     - A partly covered load waits for the store's drain.
   * - ``c_page_mismatch_replay``
     - An issue pass is cancelled while the last resolved, unretired older
       store overlaps its bytes at the same page offset on another physical
       page.
     - The E1 select compares the page offset only, and the load replays
       with a narrowed search.
   * - ``c_fill_beat_with_store_write``
     - A GrantData beat arrives while ``csb_wr_valid`` is high. Whether the
       two meet on one data RAM is not seen.
     - The beat is written first, and no byte of either is lost.
   * - ``c_probe_during_amo``
     - A probe of an AMO's line is accepted between its announcement and
       its completion.
     - The probe waits for the write and takes the new data.
   * - ``c_all_mshrs_requested``
     - Every MSHR has a request taken on A and not yet granted.
     - Misses and store-buffer writes find no MSHR.
   * - ``c_two_stores_one_line``
     - Two STAs to one line retire within four cycles of each other. The
       merge itself is not seen. Stores committed this close are expected
       to share the open entry of their line.
     - Write combining of two stores into one store-buffer entry.
   * - ``c_compack_at_limit``
     - A CompAck leaves 32 or more cycles after the last beat of its grant.
       The fill completes a few cycles after that beat, so a CompAck
       released by its requester late in the window also counts.
     - A held CompAck is sent at its 32-cycle limit.
   * - ``c_training_two_rows``
     - ``ss_alloc_block`` high in three cycles in a row.
     - Training writes two SSIT rows and blocks allocation for its longest
       time.
   * - ``c_alloc_in_flush``
     - An allocation group is sent in a flush cycle.
     - The group is dropped and sent again.
   * - ``c_probe_on_upgrade``
     - A ProbeInvalidate is accepted for a line whose Upgrade was taken on A
       and not yet granted.
     - The Shared copy is lost, and the Upgrade is answered with GrantData.
