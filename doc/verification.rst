Top-level verification
======================

The top-level testbench drives ``mfl_lsu`` through all of its ports from
cocotb. It was written from the interface specification alone, without
reading the RTL. Around the block sit four models: a core stub in place of
rename, the scheduler and the ROB, a DTLB, a private L2, and a transaction
level reference model. A scoreboard checks every output in the cycle it
appears. The environment lives in ``dv/top/env`` and the random tests in
``dv/top/test_random.py``. Both run in ``make test`` on both builds, from
random initial state and with assertions on.

Environment
-----------

A test builds an ``LsuEnv`` for one build with a seed and a set of knobs,
hands it a program-order list of memory operations (``MemOp``) and runs it to
completion. ``run`` returns one ``OpResult`` per operation with the cycles of
its last allocation: issue, every wakeup and cancel, data, completion and
retire (and the STD's issue, completion and retire for a store). The
environment also counts loads and stores completed, cycles, ordering flushes,
injected flushes, exceptions, DTLB misses, L2 messages, and replays, which are
inferred from wakeups beyond the first of each load. The knobs are listed with
their meaning in ``dv/top/env/config.py``.

Each cycle the environment samples the outputs that come from flops at the
falling clock edge, lets the core stub, the DTLB and the L2 decide the inputs
of the cycle, applies them, and reads the outputs that depend on them (the
allocation indices, the DTLB requests and channels A, C and E) once the
simulator has settled.

Core stub
~~~~~~~~~

* Allocation sends up to four micro-ops a cycle in program order (a load is a
  LOAD, a store an STA followed by its STD in the same group), within the
  free counts of the cycle and a live window of at most 256 ROB ids. ROB ids
  carry the wrap bit and may skip values, which stand for other micro-ops.
* In a flush cycle a group may still be sent. The block must drop it, and the
  stub sends it again after the flush.
* Loads, STAs and STDs issue out of order, each no earlier than a random
  number of cycles after allocation, at a random rate and in a random or
  oldest-first order, within the readies and the hold bits. A load whose
  hold bit is set in a cycle is never selected in it, and the stub counts
  the cycles each ready load spent held. A load or STA whose base depends on
  an earlier load issues no earlier than the cycle after that load's wakeup
  without cancel, and an STD whose data comes from a load does the same.
  Micro-ops that a flush removes may issue in its cycle.
* Retire is in program order, up to four a cycle, each micro-op from the
  cycle after its completion. The stub never retires the load named by a
  pending ordering-flush request, or anything younger.
* An exception flushes from the faulting micro-op once it is the oldest, and
  the stub then skips that operation. An ordering-flush request is answered
  by a flush from the named load after a random delay. Partial flushes are
  injected at random live ids (never between an STA and its STD), and
  mispredicted paths of random loads and stores are allocated and flushed
  later. Everything removed is sent again.

DTLB and L2
~~~~~~~~~~~

The DTLB answers every request one cycle later from a page map that is the
identity or a seeded remapping, possibly with a synonym page. Pages can give a
page fault or an access fault. With a miss rate set, pages start absent and
installed pages are evicted at random. A miss starts a walk that installs the
page and pulses ``i_tlb_refill`` up to the walk latency later, possibly in the
cycle of the miss answer.

The L2 keeps memory per 64-byte line, starting from the default fill, and a
directory of the L1's copy (I, S or E, where E also stands for M). It answers
reads after a random latency, ReadShared with Shared or Exclusive at random,
sends GrantData beats with random gaps, takes Writebacks and answers them with
WbAck, and drives random ready on channels A and C. A Writeback is applied to
memory when its last beat is taken, so a read of the line taken after that
returns the written data, and its WbAck is sent before the grant of such a
read. It fails the test on any message the state does not allow:

* a read or Upgrade from a source that has one outstanding, or for a line
  that has one outstanding
* any request for a line whose grant still waits for CompAck, or for a line
  whose Writeback has sent only its first beat
* an Upgrade for a line that is not S, unless it was already shown on A
  when the answer to a ProbeInvalidate of the line was taken (an Upgrade
  first shown after that answer should have been a ReadUnique)
* a CompAck that matches no waiting grant, or that comes later than the
  microarchitecture's bound of 32 + ``MSHRS`` + 2 cycles after the fill
  completes, where the environment takes the fill to complete within 8
  cycles of the last beat (58 cycles from the last beat in the large build,
  46 in the small)
* a Writeback of a line that is not E or M, or beats out of order
* a byte of a Writeback or ProbeAckData that holds neither the value granted
  to the L1 nor the value of a committed store to it that has not already
  come back, in program order

Clean lines leave the L1 silently, so a read for a line the directory shows S
or E is taken as such a drop.

Second agent and probes
~~~~~~~~~~~~~~~~~~~~~~~

A second agent sits behind the L2 and reads and writes lines as another core
would. With ``probe_rate`` set, it starts an access in a cycle at that rate,
mostly to lines the directory lists in the L1 and otherwise to any line the
L1 has read. It is off by default, so tests written before probes keep their
stimulus. Directed tests start accesses of their own, at chosen moments, from
hooks that run in every cycle.

A write needs the line Invalid in the L1, so the L2 sends ProbeInvalidate
when the directory lists the L1 or a Writeback of the line has sent one beat.
A read sends ProbeShared to an E line. Some probes are sent where the
directory needs none, to lines the L1 may have dropped or is reading. A write
takes effect in memory when the probe's answer has come (or at once when no
probe was needed), and it is recorded per byte with the set of own-store
counts that memory can hold at that moment. The L2 follows the interface's
rules: one transaction per line, so no probe between a grant and its CompAck
and no grant while a probe to the line is queued or unanswered, and an
Upgrade whose copy a ProbeInvalidate took is answered with GrantData. At most
one agent access goes ahead of a request of the L1 for the same line, and
the request is granted next, so the agent cannot starve the L1. An Upgrade
of an E line whose ProbeShared has been taken but not yet answered is
accepted, because the L1 holds the line Shared by then. It fails the test
when:

* an answer on C does not name the oldest unanswered probe, or comes with no
  probe unanswered
* a probe waits more than 64 cycles with C ready for ``o_l2b_ready`` (the
  microarchitecture's bound), or more than 1,000 cycles for its answer (the
  environment's limit)
* ProbeAckData comes for a line that was not E or M when the probe was
  taken, or whose Writeback was taken after the probe (a line in a
  writeback buffer is answered ProbeAck)
* a line is written back after the L1 answered a ProbeInvalidate for it,
  which catches a ProbeAck that goes ahead of the line's Writeback

With ``probe_after_reset_rate`` set, a probe to a line the L1 cannot hold
waits on B in the first cycle after each reset.

Expected values
---------------

The reference model holds memory as a byte map over physical addresses. A byte
that no store has written reads from a default fill, a hash of the address and
a per-reset seed, which the L2 uses as well. The model applies the operations
of a program in program order, so each load returns, byte for byte, the
youngest older store or memory, extended by zero, sign or NaN-box. A
misaligned access gives cause 4 or 6 before translation, then a page fault
(13 or 15) before an access fault (5 or 7), with the virtual address as tval.
An operation that faults has no effect, and micro-ops removed by a flush are
never applied, so the model sees exactly the operations that retire.
Mispredicted paths get their own values from a copy of the model at the
branch point. The model predicts results, never timing. It is applied to a
whole program before the program runs, so no value it gives can depend on
a hold bit or on the predictor's state.

The model also gives, for each loaded byte, the number of own stores to it
older than the load. With the second agent, a load byte may hold the
youngest older own store (or memory), or a value the agent wrote after that
store in the byte's coherence order. A write is after the store when memory
held the store, by the store counts recorded with the write, and is taken
only if it came no later than the delivery and no later write came before
the load issued. The own value is refused when a write that is surely after
the store came before the load issued.

For the predictor tests the model also names, for each load, the youngest
older store to any of its bytes in program order (``store_dependences``).
That is the store a perfect prediction would name, and the tests use it to
pick out the aliasing loads and their stores.

Checks
------

* Every load value is checked when it is delivered. A value that differs from
  the model is accepted only while an older store to its bytes has not
  resolved in time for the load to see it (its STA completed less than one
  cycle before the data). Such a load must then be flushed, and the value of
  every load that retires must equal the model's. Bytes the agent wrote
  follow the rule above.
* Loads of one byte that retire with the same youngest older own store must
  see versions (the own value, then the agent's writes in time order) that
  never go back, so no load sees new data and then old.
* Every completion is checked against the model's exception cause and tval.
  Each micro-op completes exactly once, and only after its issue.
* Each issued load wakes on its pipe three cycles later. A wakeup without
  cancel is followed in the next cycle by data for the same destination on the
  same pipe, together with its completion, and data comes only after such a
  wakeup. An STA completes four cycles after issue unless the store port had a
  DTLB miss answered, and then with ``o_sta_issue_ready`` low in its re-entry
  cycle. An STD completes one cycle after issue. A load-pipe ready that is low
  is followed three cycles later by a replay's wakeup on that pipe.
* Nothing of a removed micro-op is seen after its flush cycle.
* An ordering-flush request must name a live load that has returned a value,
  with an older store to its bytes whose STA completed in or after the load's
  data cycle and no later than the request, and which no younger covering
  store hid from the load, or else an older load to the same line that
  delivered in or after the named load's data cycle and no later than the
  request (the load-load check). The line may have left by a ProbeInvalidate
  or by an eviction, and a clean eviction is not seen at the ports, so no
  sign of its leaving is required. The request must stay up until a flush at
  or before it and may only move to an older load.
* The free counts never exceed the entries not in use, LQ and SQ indices are
  never handed out twice while held, and an STD gets its STA's SQ index.
* No load is issued in a cycle in which its hold bit is set. The core stub
  fails the test if it ever issues one, which also catches a scripted issue
  that ignores the bits.
* Both free counts read zero while the LQ has unused entries, which only
  predictor training may cause, for at most three cycles in a row.
* While ``i_rst_n`` is low every ready and valid output and both free counts
  are low. In the first cycle after reset the free counts show full queues and
  every issue ready is high.
* The sequencer completion stays low, because its source is not built.
* At the end of a test the environment reads back every line that its stores
  touched, waits for the store buffer to drain, loads twice as many other
  lines as there are ways into each of those sets to force every dirty line
  out, and compares every written line of the L2 with the model. The agent
  stops for the compare. A byte the agent wrote must hold its last write if
  memory held every own store to it before that write, the last own store if
  one was committed after it, and either where the order is not known.
* A watchdog fails a test after 5,000 cycles without an allocation, a
  completion or a retire.

The environment's own unit tests (``dv/top/env/test_env.py``) check the model,
the L2 rules and the whole environment against a small behavioural stand-in
for the block, including three faults planted in that stand-in (no store
forwarding, a late wakeup, a lost ordering flush) which the scoreboard must
catch. The stand-in answers no probes. The probe rules of the L2 and the
load-load check are tested without a simulator in
``dv/top/test_top_probes.py``: a wrong or missing answer, ProbeAckData for a
Shared line, a byte no store wrote, a Writeback after ProbeAck, a late
CompAck, a probe left waiting, and a load that sees old data after new must
each fail.

Random tests
------------

Every test runs on a fixed seed in both builds. In every test the second
agent starts an access in 2% of the cycles, and a probe waits on B in the
first cycle after each reset (``PROBES`` in the test file).

========================================  ==========================================================
Test                                      Covers
========================================  ==========================================================
``plain_mix``                             3,000 loads and stores of every size, extension and
                                          alignment over eight lines on three pages, with
                                          dependent bases and store data
``dense_aliasing``                        3,000 operations on two lines, issued back to back with
                                          late store data, so loads meet stores in every stage
``full_queues``                           slow retire and late store data, so the LQ and SQ fill
                                          and allocation waits on the free counts
``set_conflicts_with_l2_backpressure``    twelve lines on each of two sets, so dirty lines leave in
                                          mid-traffic, with ready low on A and C about two cycles
                                          in three, slow grants with gaps, and mostly Shared grants
``dtlb_misses_and_faults``                DTLB misses and refills, spurious refills, remapped
                                          pages with a synonym, page and access faults, misaligned
                                          loads and stores
``partial_flushes``                       injected partial flushes and mispredicted paths, with
                                          allocation and issue in flush cycles and all 256 ROB ids
                                          in use
``everything_at_once``                    all of the above together, over ten lines on each of
                                          three sets and with gaps in the ROB ids
``reset_mid_traffic``                     reset at five points of a busy stream, each followed by
                                          a new stream allocated from the first cycle after reset
``access_in_first_cycle``                 a load, a store and a load to one address, allocated in
                                          the first cycle after reset and issued in the second
========================================  ==========================================================

Unit testbenches
----------------

The units whose rules are hardest to reach from the ports have a cocotb
testbench of their own in ``dv/unit``, with a Python model written from the
unit's rules. Each runs on both builds in ``make test``, and the mutants of
its unit run against it in CI.

==================  ======================================================================
Unit                What the tests cover
==================  ======================================================================
Store queue         fill in either order, youngest-older select and its E1 timing against
                    the STA write, wrap and age, retire interleavings, drain backpressure
                    and a drain during a search, flushes, DTLB-miss replay, store-set links
                    and readiness, random runs with full queues and reset in traffic
Load queue          allocation and retire, flush points, sleep and wake, the miss flow,
                    replay order, violations (also with a full queue), the page-mismatch
                    replay, hold bits and their flush and replay rules, the load-load
                    check, violation training, reset in traffic, random runs
Store buffer        random traffic checked byte by byte against a program-order memory
                    with probes, misses, refusals and retries, the hit-stream rate, the
                    close on a line event, a probe between stores of a line, reset in
                    traffic
Store-set           lookup and hold at allocation, bypass inside a group, prediction two
predictor           cycles later, training of new, existing and two ids with the allocation
                    block, periodic clear, flush, reset with trained tables, allocation in
                    the first cycle after reset, random runs
L1                  hits and misses, stores, Upgrade and ReadUnique, dirty victims and
                    writeback buffers, read after a Writeback, secondary misses, the
                    oldest-load rules, fill against the previous occupant, fill-beat
                    collisions, probes against every place a line can be, CompAck timing,
                    reset in traffic, random runs with and without probes
==================  ======================================================================

The unit models were written by the engineers of the units. The top-level
model and tests were written from the specification alone.

Not checked
-----------

* The order in which the L2 sees own stores and agent writes is followed
  only through data that leaves the L1. Where a store value equals the
  granted byte, or two committed stores to a byte hold one value, the set of
  possible store counts grows and the agent checks become looser, never
  stricter.
* A load that issued before an agent write may return the value before it,
  even if it read the line after the probe, because the environment cannot
  see when a load reads.
* FENCE, AMO, LR and SC, which the stub never allocates.
* Which loads the store-set predictor holds and for how long. There is no
  model of the tables, so the predictor is judged by its outcomes: the
  ordering-flush rate, the passes a load makes and the values.
* Latency. The environment records every stamp but checks no hit latency and
  no throughput, which the performance tests measure.
* Which load an ordering flush names among several violators, and whether
  the block raises more ordering flushes than needed (a request is only
  checked to be justified).
* The DTLB request port and its store bit, and the PC of an allocation.
* The cycle of an exception completion, beyond following a cancelled wakeup
  of the same load.
* That committed stores reach the L1 exactly once is seen only through values:
  a repeated write of the same bytes in the same order goes unnoticed.
* Dirty lines that the sweep at the end of a test fails to evict would show
  as a memory mismatch, not as a separate failure.

Formal proofs
-------------

Two harnesses in ``formal/`` check the store path with SymbiYosys at small
sizes, and ``make formal`` runs them together with a Verilator run of each.
Both drive ``mfl_store_queue`` with ``SQ_ENTRIES`` = 4 and one load pipe
through ``mfl_sq_driver``, which turns free inputs into legal traffic and
keeps its own shadow of every SQ slot:

* up to two stores a cycle, each an STA lane followed by its STD lane, within
  the free count and never in a flush cycle
* STA writes (translated or faulting) and STD writes in either order, to any
  slot that still waits for them, including slots that a flush removes in the
  same cycle
* retire in program order, up to four micro-ops a cycle, each once its write
  has landed
* flushes from any STA that has not retired, so never between an STA and its
  STD
* the drain ready of the forwarding harness, and the controller answers, MSHR
  busy bits and line events of the drain harness, chosen freely each cycle

A formal trace starts with one reset cycle, and the Verilator runs also reset
at random under traffic. Expected values come from the shadow alone. Yosys reads the units with their
own assertions left out, because its SystemVerilog reader takes no
implication. Those assertions therefore run only in the Verilator runs, where
they also check that the driver keeps the input rules of each unit. The
harness properties are written once, as clocked assertions of one expression
(``!i_rst_n || !checking_r || ...``), which Yosys proves and Verilator runs
unchanged.

The forwarding harness (``mfl_sq_forward_check``) can issue a load search in
any cycle, with any size and offset and a snapshot anywhere from the head to the
tail. The shadow picks the youngest slot older than the snapshot whose page
offset matches and whose bytes overlap the load, among slots with a
translated address, counting an STA written in the same cycle. The drain
harness (``mfl_drain_check``) adds ``mfl_store_buffer`` with ``CSB_ENTRIES``
= 4 and ``MSHRS`` = 2 and a controller model that answers each accepted
write done, MSHR or retry any number of cycles later. One byte address is
watched, chosen freely during reset. Every STD byte carries the low five bits
of its store's allocation number and its own byte index, so a byte that
reaches the L1 names the store and the lane it came from. Allocation waits
while the live store numbers would span more than 28, so the five bits never
name two live stores.

======================================  =================================================
Property                                Checks
======================================  =================================================
``a_forward_hit``                       E1 hit equals the shadow's
``a_forward_select``                    on a hit, the SQ pointer (with wrap) and the
                                        cover bit equal the shadow's
``a_forward_read``                      in E2, data valid, page number and every byte of
                                        the store's mask equal the selected slot's
``a_queue_pointers``                    head, tail, free count and data-valid bits equal
                                        the shadow's
``a_drain_request``                     the drain request and committed-empty follow the
                                        shadow's committed head
``a_sq_drain_once``                     the SQ drain request is up exactly while the
                                        shadow's head is committed, and carries its
                                        dword, mask and aligned data
``a_sq_pointers``                       SQ head and tail equal the shadow's
``a_l1_write_once_in_order``            a done write of the watched byte carries a store
                                        that left the SQ and is not yet written, with its
                                        own byte, and no older one follows it
``a_no_store_lost``                     an empty CSB leaves no store to the watched byte
                                        unwritten
``a_search_newest_unwritten``           a CSB search of the watched dword returns the
                                        byte of the newest store not yet written, or
                                        nothing once all are written
======================================  =================================================

Each harness also has two cover properties, which a cover task of the same
target must reach, so that a pass cannot come from stimulus that never gets
there:

=================================  ==========================================================
Cover                              Reached
=================================  ==========================================================
``c_forward_full``                 a hit that covers the load, with data
``c_forward_far_lap``              a hit on a store of the lap after the head
``c_search_unwritten``             a CSB search that returns an unwritten byte
``c_write_with_other_pending``     a write of the watched byte while another store to it
                                   waits
=================================  ==========================================================

A write of a younger store retires the older pending stores to the same byte,
because the CSB merges them before the write. Exactly-once is therefore
checked per byte value: no store is written twice, none after a younger one,
and none is left when the CSB is empty.

Results
~~~~~~~

Both proofs are bounded model checks, run by ``make formal`` with smtbmc and
Bitwuzla on one thread. A depth of N covers every trace of N cycles from
reset, the first of which is the reset cycle. No property is proved for
unbounded time.

==================================  =========  ================================  ======  =====
Run                                 Engine     Depth or length                   Result  Time
==================================  =========  ================================  ======  =====
``sq_forward_cover``, both covers   smtbmc     12 cycles                         pass    16 s
``sq_forward_bmc``, all five        smtbmc     13 cycles, bounded                pass    137 s
``drain_cover``, both covers        smtbmc     11 cycles                         pass    38 s
``drain_bmc``, all five             smtbmc     11 cycles, bounded                pass    225 s
``verilator_sq_forward_check``      Verilator  3 seeds of 200,000 random cycles  pass    2 s
``verilator_drain_check``           Verilator  3 seeds of 200,000 random cycles  pass    25 s
==================================  =========  ================================  ======  =====

The times are wall-clock times of one ``make formal`` run on an eight-core
machine shared with other work. The Verilator times include the build, which
the forwarding run found up to date from an earlier run. The whole target
took 7 minutes 22 seconds, and an earlier run of the same proofs without the
cover tasks took 175 and 186 seconds for the two bounded checks.

A depth of 13 holds a store from allocation to drain several times over and
lets the queue wrap. A depth of 11 holds one store from allocation, through
its CSB entry closing on a line event, to a done answer, with little room for
a retry before it. Each further cycle of depth costs about twice as much
solver time, which the time budget of the target does not allow. Two
unbounded attempts on the forwarding harness gave no result, so neither is
part of the target. The ``prove`` task (abc pdr) was stopped after seven
minutes. K-induction with smtbmc at depth 8 passed its base case, but its
induction step failed on ``a_queue_pointers`` from a start state in which
the shadow and the unit disagree, which reset never reaches. Closing it
would need invariants that tie the shadow to state inside the unit.

The harnesses were checked against faults planted in copies of the RTL (these
are deliberate test faults, not part of the design). Selecting the cover bit
from the same-lap group only is caught by ``a_forward_select``, in step 5
of the trace in SymbiYosys and within 30 cycles in Verilator. A retry answer
that frees the CSB entry is caught by ``a_no_store_lost`` in step 9 in
SymbiYosys. In Verilator the store buffer's own assertions catch it first.

Not covered
~~~~~~~~~~~

* DTLB misses and STA replay, AMO and SC entries, store-set links and the
  second load pipe, which the driver never produces.
* An STD allocated in the group after its STA. The driver always sends both
  in one group.
* Progress: no property says that a committed store reaches the L1 within a
  bound. A store held back forever is seen only when the CSB empties.
* Traces longer than the depths above, except in the Verilator runs.
* Addresses in the Verilator runs come from eight dwords on two pages, so
  that stores and loads meet. The formal runs leave every address bit free.

Coverage
--------

``make coverage`` runs the whole ``make test`` suite again on simulators
built with Verilator's ``--coverage-line``. Setting ``MFL_COVERAGE=1``
selects this build in ``dv/common/runner.py``, which places its simulators
and runs under ``build/coverage`` and leaves the plain build as it is. Each
simulation writes its counts when it ends. ``scripts/coverage_report.py``
merges the runs of each build with ``verilator_coverage`` and prints line
and branch coverage per RTL file and in total. The target is not part of
``make ci``.

The target fails when the line or the branch total of either build is below
90%, when a test fails, or when a step cannot run: a run that left no
coverage data, a build with no runs, a line of the merged data or of the
lcov export that cannot be parsed, or a branch count that disagrees with the
summary of ``verilator_coverage``.

We count as follows:

* A line is a source line spanned by one of Verilator's line or branch
  points, which cover the statements of ``always`` blocks and functions.
  It is covered when a point that spans it was reached at least once.
  Continuous assignments carry no line points.
* A branch is one arm of an ``if`` or of a ``?:``, the latter in continuous
  assignments too. The arm of an ``if`` without an ``else`` is counted as
  well. Case items are line points, so they count as lines only.
* Before merging, the script drops the instance path and the parameter set
  from every point. A point is then counted once per source location, and
  the unit testbenches and the top-level tests add to the same points, as
  several instances of one simulation already do in Verilator.
* Toggle and expression coverage are not measured, and neither are the
  cover points of the test plan.

Exclusions are made with ``coverage_off`` in ``dv/coverage.vlt``, which only
the coverage build reads.

====================================  =======================================================
Excluded                              Reason
====================================  =======================================================
``mfl_lq_age_pick.sv``, whole file    With counters on the ``?:`` arms of the select tree,
                                      Verilator settles ``node_valid`` over several passes,
                                      and the immediate assertion ``a_second_after_first``
                                      fails on a value that has not settled. In a coverage
                                      run without the exclusion the load queue testbench
                                      stopped at time 0 and most top-level tests failed.
                                      With the file excluded they pass, as they do in the
                                      plain build. Excluding only the assertion block did
                                      not help.
====================================  =======================================================

Results
~~~~~~~

Both builds meet the target in ``make coverage``, run with ``JOBS=3``. All
120 tests passed, and 11 runs were merged per build. The run took 4 minutes
43 seconds with the simulators already built. An earlier run of the same
tests, which built all twelve simulators, took 15 minutes 50 seconds.

=======  ===================  ===================  =============================================
Build    Lines                Branches             Lowest files (lines, branches)
=======  ===================  ===================  =============================================
large    2,163 of 2,185,      549 of 574, 95.6%    ``mfl_lq_resolved.sv`` (96.8%, 66.7%),
         99.0%                                     ``mfl_alloc.sv`` (93.3%, 75.0%),
                                                   ``mfl_pkg.sv`` (75.0%, no branches)
small    2,157 of 2,185,      544 of 574, 94.8%    ``mfl_l1d.sv`` (73.1%, 37.5%),
         98.7%                                     ``mfl_lq_resolved.sv`` (96.8%, 66.7%),
                                                   ``mfl_alloc.sv`` (93.3%, 75.0%)
=======  ===================  ===================  =============================================

``mfl_lsu.sv`` has no points, because it holds only instances and continuous
assignments. Most of the lines that were never reached sit in the pointer
and ROB-id functions of ``mfl_alloc.sv``, ``mfl_store_queue.sv``,
``mfl_store_set.sv``, ``mfl_store_pipe.sv``, ``mfl_load_pipe.sv`` and
``mfl_lq_resolved.sv`` (compares and pointer increments), where one arm is
never reached, and in the size cases of ``misaligned`` in ``mfl_pkg.sv``. In the small
build the second-pipe ordering in ``mfl_l1d.sv`` (the ``lq_older`` function
and the lead of one pipe over the other) is not reached. The default arm of
the answer-state case in ``mfl_load_queue.sv`` is never taken in either
build. The annotated sources are written to ``build/coverage/report``.

The exclusion above leaves the select tree of the load queue unmeasured. It
also shows a weakness of ``a_second_after_first`` itself. As an immediate
assertion in combinational logic it can fire on a value that has not
settled when Verilator orders the tree differently, so it should be made
deferred or clocked.
