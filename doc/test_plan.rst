Top-level test plan
===================

The top-level directed tests, the program-stream tests and the measurements
drive ``mfl_lsu`` through the environment of ``dv/top/env`` (core stub, DTLB
and L2 models, reference model and scoreboard). They were written from the
interface specification, the requirements and the architecture, without
reading the RTL. Every test runs on both builds, from random initial state
with assertions on, in ``make test`` (``dv/top/test_top_directed.py``).

Every load value, completion, wakeup and L2 message is checked by the
scoreboard as it happens, against the reference model. The checks listed
below come on top of that. A test that finds a rule broken fails, and so
does one whose stimulus did not land where it was aimed (for example a
scripted issue that slipped).

How the tests aim
-----------------

Directed tests use a scripted core stub (``dv/top/scripted.py``). It
allocates a short program as the normal stub does and then issues chosen
micro-ops at chosen cycles on chosen pipes, holds the retirement of chosen
stores and sends partial flushes from chosen micro-ops. Cycles of a script
count from the first cycle after the whole program was allocated. Micro-ops
outside the script, and every micro-op sent again after a flush, follow the
knobs: allocation and issue as early as possible, retire as soon as
completed, an ordering flush in the cycle its request appears, a fixed L2
latency of 16 cycles and Exclusive grants, so that stores hit. Lines are
brought into the L1 with loads before a test aims at them.

Some internal events are not visible at the ports. We sweep over them with a
step of one cycle and a range wide enough to contain them, and where a port
shows the event (the SQ free count, channel A) the test checks that the sweep
covered it.

Directed tests
--------------

The tests are in ``dv/top/test_directed.py``.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Pass criterion, and what it answers
   * - ``sta_load_distance``
     - Store and younger load to overlapping bytes, STA-to-load issue
       distance from -3 to +3 cycles, on every load pipe. Four shapes: a
       covering doubleword store with data, a byte load inside it, a word
       store partly covering a doubleword load, and a covering store whose
       STD comes six cycles after the STA.
     - Retired value equals the model. At a distance of +1 or more the load
       is never flushed. At 0 or less it is flushed exactly once, and the
       ordering-flush request appears no earlier than the STA completion.
       Design review, finding 1.
   * - ``drain_against_load``
     - Committed store, retired at a fixed cycle, and a load to its bytes
       issued from 2 cycles before to 33 cycles after the retire, on every
       pipe. Covering store, partly covering store, and a covering store
       behind five others that keep the store buffer more than half full.
     - The load returns the store's bytes and is not flushed. The SQ free
       count shows the drain inside the swept window. Design review,
       finding 2.
   * - ``fill_against_previous_occupant``
     - A set is filled with clean (then dirty) lines and a miss to a new line
       evicts one. A first run finds the victim. Each sweep point resets the
       block, rebuilds the same set and issues a load to the victim with its
       address stage from 4 cycles before to 10 after the first GrantData
       beat.
     - The miss request stays on its cycle, and both loads return the
       model's values. Memory matches the model at the end. Design review,
       finding 6.
   * - ``amo_and_failing_sc_then_load``
     - An AMO, or a failing SC, then a load to its address before it
       retires.
     - Skipped while the interface specification lists AMO and SC as not
       built. Design review, finding 10.
   * - ``fill_beat_against_store_write``
     - Every way of set s holds an Exclusive line and gets a store. A miss
       to the empty set s+1 fills one of those ways, its request swept over
       45 cycles against the stores.
     - Read-back loads of every doubleword of both sets' lines and the final
       memory compare equal the model, so no byte of the fill or the stores
       is lost. Interface specification, Where requests meet (fill beat
       and a committed store on one data RAM), a case of the second review.
   * - ``flush_with_store_resolve``
     - A load runs two cycles before an older STA to its bytes, so the STA's
       search finds it. A partial flush from the load, from the store, or
       from a younger micro-op is sent from the STA's issue to its
       completion.
     - A flush that removes the load or the store leaves no ordering-flush
       request after its cycle, until the load has run again. A younger
       flush leaves the violation standing and the load runs again.
       Requirements, corner cases.
   * - ``std_during_sleep_decision``
     - A covering store with its address resolved, its STD issued from one
       cycle before to six after the load, on every pipe.
     - The load returns the STD's data, never hangs and is not flushed.
       Requirements, corner cases (STD during the load's pass).
   * - ``std_during_replay``
     - The load reads through a synonym page that misses in the DTLB. After
       the refill it replays and meets the store without data. The STD is
       swept from 3 cycles before the refill to 8 after it.
     - The load returns the STD's data after at least one replay, and never
       hangs. Requirements, corner cases.
   * - ``partial_cover_waits_for_drain``
     - Byte, half and word stores partly covering a doubleword load, whose
       retire is held for 30 cycles, on every pipe.
     - The merged value equals the model and is delivered only after the
       store has committed. The first pass is cancelled. Requirements, store
       queue.
   * - ``covered_store_without_data``
     - A covering store whose STD comes 6, 12 or 30 cycles after the STA,
       with a doubleword or a half load.
     - The load returns the STD's data, after the STD, without a flush.
       Requirements, store queue.
   * - ``page_number_mismatch``
     - A store on one virtual page, a load at the same page offset on a
       page mapped to another physical page, and a load through a synonym of
       the store's page, issue distance -2 to +4 on every pipe.
     - The load to the other physical page returns memory and is never
       flushed. The synonym load returns the store's data and is flushed
       exactly when it ran before the STA's address write. Architecture,
       disambiguation and forwarding.
   * - ``exceptions_with_tval``
     - Misaligned half, word and doubleword loads and stores, page faults,
       access faults, both faults on one page, and misaligned accesses on
       faulting pages, on every pipe. A misaligned store followed by a load
       to its doubleword.
     - Cause and tval as specified, misaligned before page fault before
       access fault. The faulting store is never seen by the load and never
       reaches memory. Requirements, outputs.
   * - ``dtlb_miss_and_refill``
     - Loads and an STA to pages absent from the DTLB, with walks of 0
       cycles (refill in the cycle of the miss answer) and 7 cycles.
     - Loads replay after their refill and return the model's values, the
       STA completes late with its ready low at re-entry. Interface, DTLB.
   * - ``reset_in_flight``
     - Reset between GrantData beats, inside a Writeback, with stores in the
       store buffer, with a load waiting for its STD and with an
       ordering-flush request pending.
     - Outputs low during reset. A new program is allocated in the first
       cycle after reset, its loads miss and return the L2's data, and
       memory matches the model. Requirements, reset.

Store-set predictor
-------------------

The predictor tests are in ``dv/top/test_top_predictor.py``, which also holds
their pytest entry. They run the normal core stub with every micro-op issued
as early as it may (the knobs of the directed tests), so an aliasing load is
ready in the cycle after its allocation and only its hold bit can keep it
back. The stub's hold and allocation-stall checks apply throughout, and a
scripted issue waits while its load is held. A loop test trains on its first
1,000 ops (whole iterations) and measures the ops after them. Each test keeps
its PCs apart from the others in the low twelve bits, so that one test's
training is not read by the next. Passes, held cycles and flush counts of
each phase are printed on ``FIGURE`` lines.

The same file runs the core stub against the environment's stand-in block,
with hold bits and free counts driven by the test, to show that its own
checks can fail: the stub never selects a held load while the stream still
completes, a scripted issue of a held load is caught, and four cycles in a
row of zero free counts are caught while three pass.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Pass criterion, and what it answers
   * - ``issue_after_allocation``
     - A loop of six ops: a pointer load, two pairs of a store whose address
       waits for it and a load of the store's bytes, and one free load. Two
       micro-ops allocated a cycle, 500 iterations measured.
     - The first 1,000 ops raise ordering flushes and issue aliasing loads in
       the cycle after allocation. After them, below one ordering flush per
       1,000 loads. Design review, finding 7.
   * - ``late_store_passes``
     - The same loop, with each store's data waiting for a chain of four
       loads, so a load sent again after its ordering flush finds the store
       without data. 300 iterations measured.
     - Nine in ten stores of the measured pairs have no data in the cycle
       after their load's allocation. After training, no aliasing load makes
       a pass that did not deliver and entered a pipe before its store's STD
       issued. Passes per load are printed. Design review, finding 8.
   * - ``set_resolving_out_of_order``
     - A loop storing a[i] and loading a[i-1], one PC each, with the address
       of every even store waiting for a chain of two loads. 800 iterations
       measured.
     - The first 1,000 ops raise ordering flushes, and after them there are
       fewer than one per 1,000 loads. Second review, case 6.
   * - ``training_with_partial_flush``
     - A load runs two cycles before an older STA to its bytes. A partial
       flush from the load, the store or a younger load is sent from the
       STA's issue to three cycles after its completion, while the ROB
       answers the ordering-flush request four cycles late. New PCs at each
       point, then two eager runs of the same pair.
     - The load ran ahead of the STA, the flush landed on its cycle, a
       younger flush left the violation standing, every value equals the
       model and memory matches at the end. Flushes of the eager runs are
       printed. Design review, finding 12.
   * - ``reset_with_trained_tables``
     - A loop trains, then reset in mid-traffic, in the cycle of an ordering
       flush and one and three cycles after one. The loop runs again from
       the first cycle after each reset.
     - Allocation in the first cycle, every value equals the model and memory
       matches at the end. The tables may keep or lose their training, so
       the flush counts after reset are only printed.
   * - ``allocation_in_first_cycle``
     - A store and an aliasing load with PCs trained before the reset,
       allocated in the first cycle after reset in one group, four times.
     - The group is allocated in the first cycle and the load returns the
       model's value, whether it is held or flushed.
   * - ``random_aliasing``, ``random_aliasing_with_flushes``
     - 3,000 random loads and stores over three or four lines with 64
       recurring PCs, eager issue and late store data. The second adds
       partial flushes, mispredicted paths, allocation in flush cycles,
       remapped pages and DTLB misses.
     - The scoreboard's checks and the memory compare. The run must raise an
       ordering flush and hold a load, or it did not exercise the predictor.

Probes and coherence races
--------------------------

The probe tests are in ``dv/top/test_top_probes.py``, which also holds their
pytest entry and the environment checks of the probe rules. The scripted
core stub runs as in the directed tests, and the L2's second agent is driven
from hooks that start an access in a chosen cycle or on an event seen at the
ports (a request taken on A, a Writeback shown on C). Every probe must be
answered, and the scoreboard's agent rules apply throughout. A sweep must
reach each outcome it is aimed at, or the test fails. Each counterexample of
the channel model has a test of its name here. The controller model's two
(``state_with_tag`` and ``busy_until_free``) keep the tests that the
protocol models notes name.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Pass criterion, and what it answers
   * - ``probe_during_fill``
     - A load misses, and ProbeInvalidate (with a write) or ProbeShared is
       sent from 0 to 15 cycles after its read is taken, before the grant.
     - ProbeAck without data, and the load returns the agent's bytes, which
       the grant after the answer carries. Interface, Probes.
   * - ``probe_on_dirty_victim``
     - A miss evicts a dirty line. The agent writes a dirty line of the set
       from the miss's issue on, writes the victim while its Writeback waits
       on C (held for six cycles), and writes it 0 to 11 cycles after the
       Writeback was taken, with the WbAck 24 cycles late.
     - ProbeAckData in the array, ProbeAck after the Writeback in the
       buffer and after it left. All three are reached, and the line reads
       back with the agent's bytes over the store. Interface, Probes.
   * - ``probe_on_store_buffer_entry``
     - A committed store, alone or behind five others, and the agent's write
       of the same bytes from 6 cycles before its retire to 30 after.
     - If the ProbeAckData carries the store, the agent's value stays, and
       otherwise the store's. Both orders are reached. Memory matches at
       the end. Interface, Where requests meet (probe and a store-buffer
       entry).
   * - ``probe_between_same_address_loads``
     - A younger load reads a line, the agent writes it, and the older load
       to the same bytes runs 2 to 24 cycles later, on both pipes. Also with
       ProbeShared.
     - If the older load returns the new value, the younger is run again
       and returns it too. Both outcomes are reached. Requirements, corner
       cases.
   * - ``upgrade_dataless_after_loss``
     - A store to a Shared line sends an Upgrade, and ProbeInvalidate takes
       the copy 0 to 11 cycles after the Upgrade is taken, or while it is
       held on A.
     - ProbeAck, then GrantData for the Upgrade (a held Upgrade may become
       a ReadUnique). The store's bytes and the agent's other bytes are both
       in the line. Protocol models, counterexample of the same name.
   * - ``upgrade_way_evicted``
     - As above with a grant latency of 40, while twice as many lines as
       ways are read in the same set.
     - Every line of the set reads back the model's values. Design review,
       finding 3, and the protocol models' counterexample of the same name.
   * - ``finding4_csb_head_line_contended``
     - Forty stores to one line while the agent writes the line's last
       doubleword every 6 cycles.
     - Each store appears in data from the L1 within 16 + 2 x (L2 latency +
       24) + 6 cycles of its commit (102 at a latency of 16), and at least
       ten probes reach the line. Design review, finding 4.
   * - ``head_grant_probed``
     - As above, but the agent writes the line as soon as each CompAck
       allows.
     - Each store appears in data from the L1 within 16 + 2 x (L2 latency +
       24) cycles of its commit. Protocol models, counterexample of the same
       name.
   * - ``review2_case1_probes_on_fresh_grant``
     - Forty loads and stores to one line, each load's address waiting for
       the load before, and the agent writes the line as soon as each
       grant's CompAck allows.
     - At least eight probes follow a CompAck within two cycles, the program
       completes within the watchdog of 1,500 cycles and memory matches.
       Second review, case 1.
   * - ``opposite_csb_order``
     - Stores to line 1 then line 0, thirty times, while the agent writes
       line 0 then line 1 every 4 cycles.
     - Both lines drain and memory holds the last stores. Protocol models,
       counterexample of the same name.
   * - ``lr_window_restart``
     - Skipped: LR is not built and the environment has no LR micro-op.
     - Protocol models, counterexample of the same name.
   * - ``oldest_load_latency_with_probes``
     - The ``oldest_load_latency`` measurement while the agent writes dirty
       lines of sixteen other sets every 3 cycles.
     - L2 latency plus 24 cycles for the oldest load.
   * - ``oldest_load_after_writeback``
     - A younger miss evicts dirty line X and the oldest load to X issues 0
       to 10 cycles after it. The WbAck comes 16 cycles after the Writeback,
       as late as a grant, and the L2 grants the read after it.
     - L2 latency plus 24 cycles for the oldest load whose read follows the
       Writeback. Second review, case 5.
   * - ``read_passes_writeback``
     - As above, with C held low for the first 24 cycles from the miss and
       the oldest load issued 4 to 16 cycles after it, so the Writeback
       waits on C while the oldest load needs the line.
     - The read follows the Writeback's last beat and the load returns the
       written data. Protocol models, counterexample of the same name.
   * - ``random_probe_storm``
     - 2,000 random operations over six lines, the agent at 12% of the
       cycles, ready low on A and C one cycle in three, and a reset in
       mid-traffic.
     - The scoreboard's checks and the memory compare.

Program streams
---------------

``dv/top/test_programs.py`` runs five small RISC-V programs from
``dv/tests/cases`` (a memcpy, a linked-list walk, a stack spill and reload
loop, a byte, half, word and double sign and zero extension mix with
NaN-boxed floating-point loads, and a loop of stores and loads to a small
array with recurring aliasing pairs). Each is compiled with
gcc-riscv64-unknown-elf for rv64gc and run on qemu-riscv64 in user mode,
which logs the registers before every instruction. The converter
(``dv/top/programs/stream.py``) decodes each load and store from the
program image at its PC and takes the address from the base register, the
store data from the source register and the loaded value from the register
state after the instruction. It fails on any line it cannot parse, on a
trace that ends at a memory access and on a load whose traced value differs
from the program image updated by the traced stores. The programs check
themselves and must exit with 0. Everything is generated at test time.

The stream runs through the normal core stub, out of order, with DTLB
misses, on remapped pages, after the program's initial memory has been
written into the L2 model and the reference model. Every loaded value must
equal the model's and, separately, the simulator's. Memory must match the
model at the end. The converter has its own unit tests
(``dv/top/programs/test_stream.py``), which assemble every load and store
form of RV64GC and check the decode, and check that damaged traces are
refused.

Measurements
------------

``dv/top/test_perf.py`` prints each figure on a line starting with
``FIGURE``, with the test name and the build, and fails when the
requirement's target is missed.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Method
     - Target
   * - ``load_to_use_hit``
     - L1-hit loads of every size on every pipe. Issue to data, and the
       wakeup at issue plus 3 without cancel.
     - 4 cycles
   * - ``load_to_use_forward``
     - Loads fully covered by an older store with data, held in the SQ.
     - 4 cycles
   * - ``throughput_aliasing_stream``
     - 10,000 ops on warm lines, two loads to one store, 20% of the loads
       reading the bytes of one of the last four stores within eight ops.
       The stub allocates and retires four micro-ops a cycle and issues each
       micro-op in the cycle after its allocation. Replay passes per load
       (wakeups beyond the first), held cycles per load, allocation-stall
       cycles and ordering flushes are printed beside the rates. The same
       run without aliasing, with its replay passes, is printed as a
       reference.
     - Large 1.8 loads and 0.9 stores a cycle, small 0.9 loads
   * - ``ordering_flush_rate``
     - A loop of 12 ops with fixed PCs, whose store addresses wait for the
       load before them and whose aliasing loads are ready at once, about
       one op allocated a cycle. Flushes counted over the ops after the
       first 1,008 (a whole number of iterations). The flushes of the first
       1,008 ops, replay passes and held cycles per load are printed too.
     - Below 1 per 1,000 loads
   * - ``oldest_load_latency``
     - Sixteen sets full of dirty lines, then 96 loads to new lines in those
       sets issued in random order with an L2 latency of 30 cycles. A load's
       latency runs from the later of its issue and the cycle every older
       load had completed to its data. Held load-cycles are printed, to show
       whether the predictor delayed any of the loads.
     - L2 latency plus 24 cycles

What is not checked here
------------------------

* AMO, LR, SC and FENCE, because they are not built. The finding 10 test is
  skipped with that reason.
* The LR probe window, because LR is not built.
* Which loads the store-set predictor holds, and for which store. The
  tests judge it by the flush rate, the passes of aliasing loads and the
  values.
* The directed tests of ``dv/top/test_directed.py`` use PC 0 for every
  operation, so once one of them trains the predictor every later load of
  those tests shares one store set.
* Internal timing that the ports do not show, such as the cycle of a
  store-buffer write, is covered by sweeps and not observed directly.

Planned tests
-------------

These cases from the reviews need parts that are not built yet. Each is to be
written with the part it needs.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Case
     - Test
     - Needs
   * - FENCE and AMO completion on a contended line (first review,
       finding 4; the store-buffer drain is tested above)
     - A second agent writes the CSB head's line every few cycles. FENCE and
       AMO completion must stay within a bound.
     - Sequencer
   * - LR spin loop against a waiting probe (second review, case 2)
     - A loop of LR to a line that the second agent then writes. The probe is
       answered within 64 cycles of its arrival and the loop ends.
     - LR, SC, probes
   * - Interrupt flush at the ROB head during an AMO (second review, case 3)
     - A flush from the AMO's id in each cycle around ``o_seq_perform_valid``.
       Memory changes exactly once.
     - Sequencer
