Top-level verification
======================

The top-level testbench drives every port of ``mfl_lsu`` from cocotb. It was
written from the interface specification alone, without reading the RTL.
Around the block sit a core stub in place of rename, the scheduler and the
ROB, a DTLB model, a private L2 model with a second agent, and a
transaction-level reference model. A scoreboard checks every output in the
cycle it appears. The environment is in ``dv/top/env``.

Every test of ``make test`` runs on both builds, under Verilator with
``--assert``, and from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``, simulator seed 1). The tests themselves are listed in the test plan, except
the random tests below.

Environment
-----------

A test builds an ``LsuEnv`` for one build with a seed and a set of knobs
(``dv/top/env/config.py``), hands it a program-order list of ``MemOp`` and
runs it. ``run`` returns one ``OpResult`` per operation with the cycle of
each event of its last allocation (issue, wakeups, cancels, data,
completion, retire, and for a store the STD's as well). The environment also
counts completions, ordering flushes, injected flushes, exceptions, DTLB
misses, L2 messages and replays, which are the wakeups of a load beyond its
first.

Each cycle the registered outputs are sampled at the falling edge, the
models choose the inputs, and the outputs that depend on them (allocation
indices, DTLB requests, channels A, C and E) are read once settled.

Core stub
~~~~~~~~~

* Allocation sends up to four micro-ops a cycle in program order (a store is
  an STA and its STD in one group), within the free counts and a window of
  256 ROB ids. ROB ids carry the wrap bit and may skip values. A group sent
  in a flush cycle must be dropped by the block and is sent again.
* Loads, STAs and STDs issue out of order after a random delay, at a random
  rate, within the readies and the hold bits. A load or STA whose base comes
  from a load, and an STD whose data does, waits for that load's wakeup
  without cancel. Micro-ops that a flush removes may issue in its cycle.
* Retire is in program order, up to four a cycle, from the cycle after
  completion, and never reaches the load named by a pending ordering-flush
  request.
* An exception flushes from the faulting micro-op once it is oldest. An
  ordering-flush request is answered after a random delay. Partial flushes
  are injected at random live ids (never between an STA and its STD), and
  mispredicted paths are allocated and flushed later. Everything removed is
  sent again.
* FENCE, AMO, LR and SC take SQ entries (an SC or AMO with its STD). Their
  addresses issue on the STA port with size, destination and function, and
  FENCE is never issued. The stub drives the ROB head with the oldest
  unretired micro-op, may send an interrupt flush at the head (knob
  ``interrupt_rate``), and never flushes an AMO or SC from the cycle after
  its ``o_seq_perform_valid``.

DTLB and L2
~~~~~~~~~~~

The DTLB answers one cycle later from a page map, which is the identity or a
seeded remapping with an optional synonym page, and pages can fault. With a
miss rate set, pages start absent and are evicted at random, and a miss
pulses ``i_tlb_refill`` up to the walk latency later, possibly in the cycle
of the miss answer.

The L2 keeps memory per line from the default fill and a directory of the
L1's copy (I, S or E, where E also stands for M). It answers after a random
latency, grants ReadShared as Shared or Exclusive at random, spaces
GrantData beats at random, answers Writebacks with WbAck and drives random
ready on A and C. A Writeback is applied when its last beat is taken, and its
WbAck goes before the grant of a later read of the line. A clean line leaves
the L1 silently, so a read for a line held S or E is taken as such a drop.
The L2 fails the test on:

* a second read or Upgrade from one source, or for one line
* a request for a line whose grant waits for CompAck, or whose Writeback has
  sent only its first beat
* an Upgrade for a line that is not S, unless it was shown on A before the
  answer to a ProbeInvalidate of the line was taken
* a CompAck that matches no grant, or comes more than 32 + ``MSHRS`` + 2
  cycles after the fill completes, taking completion as 8 cycles after the
  last beat (58 cycles from the last beat in the large build, 46 in the
  small)
* a Writeback of a line that is not E or M, or beats out of order
* a byte of a Writeback or ProbeAckData that holds neither the granted value
  nor a committed store to it that has not already come back, in program
  order

Second agent and probes
~~~~~~~~~~~~~~~~~~~~~~~

A second agent behind the L2 reads and writes lines as another core would.
With ``probe_rate`` set it starts an access in that share of the cycles,
mostly to lines the L1 holds. Directed tests start accesses from hooks
instead. A write needs the line Invalid in the L1, so the L2 sends
ProbeInvalidate when the directory lists the L1 or a Writeback has sent one
beat. A read sends ProbeShared to an E line. Some probes go to lines the L1
may have dropped or is reading. A write takes effect when the probe is
answered, and is recorded per byte with the own-store counts that memory can
hold at that moment.

The L2 keeps one transaction per line, so no probe goes between a grant and
its CompAck and no grant while a probe to the line is pending. An Upgrade
whose copy a ProbeInvalidate took gets GrantData. At most one agent access
goes ahead of an L1 request for the same line. An Upgrade of an E line whose
ProbeShared was taken but not answered is accepted, because the L1 holds the
line Shared by then. The test fails when:

* an answer on C names a probe other than the oldest unanswered one, or
  there is none
* a probe waits more than 64 cycles for ``o_l2b_ready`` with C ready, or
  more than 1,000 cycles for its answer
* ProbeAckData comes for a line that was not E or M when the probe was
  taken, or whose Writeback was taken after the probe
* a line is written back after the L1 answered a ProbeInvalidate for it

With ``probe_after_reset_rate`` set, a probe to a line the L1 cannot hold
waits on B in the first cycle after each reset.

Expected values
---------------

The reference model holds memory as a byte map over physical addresses, read
from the same default fill as the L2 (a hash of the address and a per-reset
seed) where no store has written. It applies a program in program order, so
each load returns, byte for byte, the youngest older store or memory,
extended by zero, sign or NaN-box. A misaligned access gives cause 4 or 6
before translation, then a page fault (13 or 15) before an access fault (5
or 7), with the virtual address as tval. A faulting operation has no effect,
and flushed micro-ops are never applied. Mispredicted paths take their
values from a copy of the model at the branch point. The model predicts
values, never timing, and is applied before the program runs, so no value
can depend on a hold bit or the predictor.

For each loaded byte the model also gives the number of older own stores to
it. With the second agent, a byte may hold the youngest older own store (or
memory), or a value the agent wrote after that store in the byte's
coherence order. A write counts as after the store when memory held the
store, by the counts recorded with the write, and only if it came no later
than the delivery and no later write came before the load issued. The own
value is refused when a write surely after the store came before the load
issued.

For the predictor tests the model names, for each load, the youngest older
store to any of its bytes (``store_dependences``), which is what a perfect
prediction would name.

Checks
------

* A load value is checked when delivered. A value that differs from the
  model is accepted only while an older store to its bytes had not resolved
  in time (its STA completed less than one cycle before the data). Such a
  load must then be flushed, and every load that retires must equal the
  model. Bytes the agent wrote follow the rule above.
* Loads of one byte that retire with the same youngest older own store see
  versions that never go back, so no load sees new data and then old.
* Every completion matches the model's cause and tval. Each micro-op
  completes exactly once, and only after its issue.
* A load wakes on its pipe three cycles after issue. A wakeup without cancel
  is followed next cycle by data and completion for the same destination on
  the same pipe, and data comes only after such a wakeup. An STA completes
  four cycles after issue, or after a DTLB miss with ``o_sta_issue_ready``
  low in its re-entry cycle. An STD completes one cycle after issue. A low
  load-pipe ready is followed three cycles later by a replay's wakeup on
  that pipe.
* Nothing of a removed micro-op is seen after its flush cycle.
* An ordering-flush request names a live load that has returned a value and
  has either an older store to its bytes whose STA completed from the load's
  data cycle up to the request and which no younger covering store hid, or
  an older load to the same line that delivered in that window (the
  load-load check). No sign of the line leaving is required, because a clean
  eviction is not seen at the ports. The request stays up until a flush at
  or before it and may only move to an older load.
* The free counts never exceed the unused entries, no LQ or SQ index is
  handed out twice while held, and an STD gets its STA's SQ index.
* No load issues in a cycle in which its hold bit is set. This also catches
  a scripted issue that ignores the bits.
* Both free counts read zero while the LQ has unused entries, which only
  predictor training may cause, for at most three cycles in a row.
* While ``i_rst_n`` is low every ready and valid output and both free counts
  are low. In the first cycle after reset the queues show full and every
  issue ready is high.
* The sequencer completion stays low, because the stub allocates no FENCE,
  AMO, LR or SC.
* At the end of a test the lines that stores touched are read back, the
  store buffer drains, twice as many other lines as there are ways are
  loaded into each of those sets to force dirty lines out, and every written
  line of the L2 is compared with the model. The agent stops for the
  compare. A byte it wrote must hold its last write if memory held every own
  store to the byte before that write, the last own store if one was
  committed after it, and either where the order is not known.
* A watchdog fails a test after 5,000 cycles without an allocation, a
  completion or a retire.

The L2 and agent rules have cases of their own, run by pytest without a
simulator, in ``dv/top/env/test_env.py`` and among the environment checks of
``dv/top/test_top_probes.py``. A read of a line waiting for CompAck, an
Upgrade of a line that is not S, an unmatched CompAck, a Writeback of a
line that is not M, a Writeback read back after one beat, a wrong or
missing probe answer, ProbeAckData for a Shared line, a byte no store
wrote, a Writeback after ProbeAck, a late CompAck, a probe left waiting and
a load that sees old data after new must each fail. ``test_env.py`` also
checks that the random stream reaches every size, extension and exception
cause. ``dv/top/env/test_model.py`` checks the reference model against the
results that the interface specification states for byte-wise forwarding,
load extension, exception causes and their priority, and faulting stores.

Atomics
-------

The model runs FENCE, AMO, LR and SC in program order against its memory and
keeps the reservation. The scoreboard checks the sequencer's result on pipe 0
(wakeup, then data with ``o_ld_cmpl_valid`` low and ``o_seq_cmpl_valid``
high), every completion and exception, that ``o_seq_perform_valid`` names an
AMO or SC that then takes effect exactly once, and that no load younger than
an uncompleted barrier delivers. An SC that succeeds without a reservation in
the model fails the test. An SC that fails while the model holds one is
accepted only if, after the LR could have set it, a probe of the line was on
B, GrantData came for another line of the set (an eviction was possible), a
flush removed a started LR or SC, or an earlier SC completed. The model then
recomputes what follows that SC.

The second agent can make an atomic read-modify-write of a line, taking the
line as for a write and computing its bytes when the access takes effect. A
test may mark lines unchecked, and their values are then judged by the
test's own rules (the counter and lock programs). The trace reader decodes
LR, SC, every AMO and FENCE from the qemu-riscv64 log and checks each result
against the program image and every successful SC against the last LR.

Random tests
------------

The random tests are in ``dv/top/test_random.py``. Each runs on its own
fixed seed, and ``MFL_SEED_OFFSET`` moves every seed for soak runs. In every
test the second agent starts an access in 2% of the cycles, and a probe
waits on B in the first cycle after each reset.

========================================  ====  ====================================================
Test                                      Seed  Covers
========================================  ====  ====================================================
``plain_mix``                             101   3,000 loads and stores of every size, extension
                                                and alignment over eight lines on three pages, with
                                                dependent bases and store data
``dense_aliasing``                        102   3,000 operations on two lines, issued back to back
                                                with late store data
``full_queues``                           109   slow retire and late store data, so the LQ and SQ
                                                fill and allocation waits on the free counts
``set_conflicts_with_l2_backpressure``    103   twelve lines on each of two sets, ready low on A
                                                and C about two cycles in three, slow grants with
                                                gaps, mostly Shared grants
``dtlb_misses_and_faults``                104   DTLB misses, spurious refills, remapped pages with
                                                a synonym, page and access faults, misaligned
                                                loads and stores
``partial_flushes``                       105   partial flushes and mispredicted paths, allocation
                                                and issue in flush cycles, all 256 ROB ids in use
``everything_at_once``                    106   all of the above over ten lines on each of three
                                                sets, with gaps in the ROB ids
``reset_mid_traffic``                     107   reset at five points of a busy stream, each
                                                followed by a new stream from the first cycle
``access_in_first_cycle``                 108   a load, a store and a load to one address,
                                                allocated in the first cycle after reset and issued
                                                in the second
========================================  ====  ====================================================

Unit testbenches
----------------

The units whose rules are hardest to reach from the ports have a cocotb
testbench in ``dv/unit``, with a Python model of the unit's rules written by
the engineers of the unit. Each runs on both builds in ``make test``. The
mutants of the store queue, load queue, store buffer and L1 run against
their testbench.

==================  ======================================================================
Unit                What the tests cover
==================  ======================================================================
Sequencer           every kind, the fault causes and their LR remap, word and dword
                    results, retries after ATOM_RETRY and ATOM_MSHR (with a busy bit
                    already low), a flush in every cycle of an operation, the reservation
                    clear of a removed LR or SC, reset in mid operation, random runs
Store pipe and      the kind on the STA port (DTLB store bit, no completion and no search
allocation          for LR, SC and AMO), fault causes, replays, requests in a flush cycle,
                    the lanes of each kind
Load pipe           the E2 outcome order around the barrier check (also a barrier a whole
                    lap behind the snapshot), requests in a flush cycle
Store queue         fill in either order, youngest-older select and its E1 timing against
                    the STA write, wrap and age, retire interleavings, drain backpressure
                    and a drain during a search, flushes, DTLB-miss replay, store-set links
                    and readiness, sequencer entries (pending bits, barrier pointer, head
                    view, never selected by a load), random runs with full queues and reset
                    in traffic
Load queue          allocation and retire, flush points, sleep and wake, the miss flow,
                    replay order, violations (also with a full queue), the page-mismatch
                    replay, hold bits and their flush and replay rules, the load-load
                    check, violation training, barrier holds and WAIT_BARRIER, the
                    sequencer's pipe-0 slot, reset in traffic, random runs
Store buffer        random traffic checked byte by byte against a program-order memory
                    with probes, misses, refusals and retries, the hit-stream rate, the
                    close on a line event, a probe between stores of a line, the barrier
                    close until empty, reset in traffic
Store-set           lookup and hold at allocation, bypass inside a group, prediction two
predictor           cycles later, training of new, existing and two ids with the allocation
                    block, periodic clear, flush, reset with trained tables, allocation in
                    the first cycle after reset, random runs
L1                  hits and misses, stores, Upgrade and ReadUnique, dirty victims and
                    writeback buffers, read after a Writeback, secondary misses, the
                    oldest-load rules, fill against the previous occupant, fill-beat
                    collisions, probes against every place a line can be, CompAck timing,
                    LR, SC and every AMO against a model, perform and cancel, the
                    reservation and its window, reset in traffic, random runs with and
                    without probes
==================  ======================================================================

Not checked
-----------

* How soon a load's hold bit rises behind a barrier (the specification allows
  from the cycle after allocation), and that a FENCE waits for older stores
  to reach the L1, which the ports do not show.
* The LR window's length: tests check only that a probe waits no longer
  than it allows.
* Which loads the store-set predictor holds, for how long and for which
  store. There is no model of the tables, so the predictor is judged by the
  ordering-flush rate, the passes of aliasing loads and the values.
* Latency and throughput, outside the measurement tests. Every stamp is
  recorded, but the checks above hold no latency.
* Which load an ordering flush names among several violators, and whether
  more ordering flushes are raised than needed (a request is only checked to
  be justified).
* The DTLB request port and its store bit, and the PC of an allocation.
* The cycle of an exception completion, beyond following a cancelled wakeup
  of the same load.
* Exactly-once drain to the L1 is seen only through values, so a repeated
  write of the same bytes in the same order goes unnoticed.
* The order in which the L2 sees own stores and agent writes is followed
  only through data that leaves the L1. Where a store value equals the
  granted byte, or two stores to a byte hold one value, the agent checks
  become looser, never stricter.
* A load that issued before an agent write may return the older value even
  if it read the line after the probe, because the ports do not show when a
  load reads.
* Dirty lines that the final sweep fails to evict show only as a memory
  mismatch.
* Internal timing that the ports do not show, such as the cycle of a
  store-buffer write, is reached by sweeps and not observed.
* The checks of the core stub (hold bits, allocation stall) and the
  scoreboard's value, wakeup, completion and ordering-flush checks have no
  case of their own that shows they can fail. Only the mutants show it, for
  the faults they plant.

Formal proofs
-------------

``make formal`` runs two SymbiYosys harnesses in ``formal/`` and a Verilator
run of each. Both drive ``mfl_store_queue`` with ``SQ_ENTRIES`` = 4 and one
load pipe through ``mfl_sq_driver``, which turns free inputs into legal
traffic and keeps a shadow of every SQ slot. It allocates up to two stores a
cycle outside flush cycles, writes STAs (translated or faulting) and STDs in
either order, also to slots a flush removes in that cycle, retires up to
four written micro-ops a cycle in order, and flushes from any STA that has
not retired. The drain ready, controller answers, MSHR busy bits and line
events are free each cycle. A formal trace starts with one reset cycle, and
the Verilator runs also reset at random under traffic. Expected values come
from the shadow alone. Yosys
cannot read implication, so the units' own assertions are left out of the
proofs and run only in Verilator, where they also check that the driver
keeps each unit's input rules. Each harness property is one clocked
assertion (``!i_rst_n || !checking_r || ...``), proved by Yosys and run
unchanged by Verilator.

The forwarding harness (``mfl_sq_forward_check``) can search in any cycle,
with any size, offset and snapshot from head to tail. The shadow picks the
youngest slot older than the snapshot with a matching page offset,
overlapping bytes and a translated address, counting an STA written in the
same cycle. The drain harness (``mfl_drain_check``) adds
``mfl_store_buffer`` with ``CSB_ENTRIES`` = 4 and ``MSHRS`` = 2 and a
controller model that answers each accepted write done, MSHR or retry any
number of cycles later. One byte address is watched, chosen freely during
reset. Each STD byte carries the low five bits of its store's allocation
number and its byte index, so a byte that reaches the L1 names its store and
lane. Allocation waits while live store numbers would span more than 28, so
the five bits never name two live stores.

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
                                        shadow's head is committed, with its dword, mask
                                        and aligned data
``a_sq_pointers``                       SQ head and tail equal the shadow's
``a_l1_write_once_in_order``            a done write of the watched byte carries a store
                                        that left the SQ and is not yet written, with its
                                        own byte, and no older one follows it
``a_no_store_lost``                     an empty CSB leaves no store to the watched byte
                                        unwritten
``a_search_newest_unwritten``           a CSB search of the watched dword returns the
                                        newest unwritten store's byte, or nothing once
                                        all are written
======================================  =================================================

A cover task must reach both covers of its harness, so that a pass cannot
come from stimulus that never gets there:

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
because the CSB merges them. Exactly-once is therefore checked per byte
value: no store is written twice, none after a younger one, and none is left
when the CSB is empty.

Both proofs are bounded model checks with smtbmc and Bitwuzla on one thread.
A depth of N covers every trace of N cycles from reset, the first being the
reset cycle. No property is proved for unbounded time.

==================================  =========  ================================  ======  =====
Run (``make formal``)               Engine     Depth or length                   Result  Time
==================================  =========  ================================  ======  =====
``sq_forward_cover``, both covers   smtbmc     12 cycles                         pass    15 s
``sq_forward_bmc``, all five        smtbmc     13 cycles, bounded                pass    116 s
``drain_cover``, both covers        smtbmc     11 cycles                         pass    32 s
``drain_bmc``, all five             smtbmc     11 cycles, bounded                pass    148 s
``verilator_sq_forward_check``      Verilator  3 seeds of 200,000 random cycles  pass    20 s
``verilator_drain_check``           Verilator  3 seeds of 200,000 random cycles  pass    27 s
==================================  =========  ================================  ======  =====

Times are wall-clock from ``make ci`` on a clean clone, eight cores, with
the four proofs side by side, and the Verilator times include the build. The
drain harness drives the sequencer's close of the store buffer as a free
input. A depth of 13
takes a store from allocation to drain several times over and lets the queue
wrap. A depth of 11 takes one store through its CSB entry closing on a line
event to a done answer, with little room for a retry. Each further cycle
about doubles the solver time.

Two unbounded attempts on the forwarding harness gave no result and are not
part of the target. The ``prove`` task (abc pdr) was stopped after seven
minutes. K-induction with smtbmc at depth 8 passed its base case, but its
step failed on ``a_queue_pointers`` from a state unreachable from reset in
which the shadow and the unit disagree. Closing it would need invariants
that tie the shadow to state inside the unit.

The harnesses were checked against faults planted in copies of the RTL
(deliberate test faults, not part of the design). Selecting the cover bit
from the same-lap group only is caught by ``a_forward_select`` in step 5 in
SymbiYosys and within 30 cycles in Verilator. A retry answer that frees the
CSB entry is caught by ``a_no_store_lost`` in step 9 in SymbiYosys, and in
Verilator the store buffer's own assertions catch it first.

The proofs leave out:

* DTLB misses and STA replay, AMO and SC entries, store-set links and the
  second load pipe, which the driver never produces
* an STD allocated in the group after its STA, because the driver sends
  both in one group
* progress, because no property bounds the time for a committed store to
  reach the L1, and a store held back forever shows only when the CSB
  empties
* traces longer than the depths above, except in the Verilator runs, whose
  addresses come from eight dwords on two pages so that stores and loads
  meet (the formal runs leave every address bit free)

Coverage
--------

``make coverage`` runs the ``make test`` suite on simulators built with
``--coverage-line`` (``MFL_COVERAGE=1``, under ``build/coverage``), and
``scripts/coverage_report.py`` merges the runs of each build with
``verilator_coverage`` and prints line and branch coverage per RTL file and
in total, then the count of every cover point of the test plan. It fails
when the line or branch total of either build is below 90%, when a cover
point was not hit in one of the builds, when a test fails, or when a step
cannot run (a run that left no coverage data, a build with no runs, an
unparsed line of the merged data or the lcov export, a branch count that
disagrees with the summary of ``verilator_coverage``, a cover point missing
from the merged data, or a test plan and cover module that list different
points).

We count as follows:

* A line is a source line spanned by one of Verilator's line or branch
  points, which cover the statements of ``always`` blocks and functions. It
  is covered when a point spanning it was reached. Continuous assignments
  carry no line points.
* A branch is one arm of an ``if`` (with or without ``else``) or of a
  ``?:``, including those in continuous assignments. Case items are line
  points only.
* Points are merged per source location, without instance path or
  parameter set, so unit and top-level tests add to the same points.
* Toggle and expression coverage are not measured.

Exclusions would be ``coverage_off`` lines in ``dv/coverage.vlt``, each with
its reason, and there are none. The select tree of ``mfl_lq_age_pick.sv`` was
once excluded because its immediate assertion failed on unsettled values in
the coverage build. The check now sits in the two modules that take two
picks, as a concurrent assertion.

=======  ===================  ===================  =============================================
Build    Lines                Branches             Lowest files (lines, branches)
=======  ===================  ===================  =============================================
large    2,533 of 2,563,      663 of 694, 95.5%    ``mfl_lq_resolved.sv`` (96.8%, 66.7%),
         98.8%                                     ``mfl_alloc.sv`` (93.3%, 75.0%),
                                                   ``mfl_pkg.sv`` (77.8%, no branches)
small    2,524 of 2,563,      658 of 694, 94.8%    ``mfl_l1d.sv`` (73.1%, 37.5%),
         98.5%                                     ``mfl_lq_resolved.sv`` (96.8%, 66.7%),
                                                   ``mfl_alloc.sv`` (93.3%, 75.0%)
=======  ===================  ===================  =============================================

``mfl_lsu.sv`` holds instances and continuous assignments, and its few
points are the sequencer's merge onto pipe 0. Most unreached lines are one arm of the pointer and ROB-id
functions (compares and increments) of ``mfl_alloc.sv``,
``mfl_store_queue.sv``, ``mfl_store_set.sv``, ``mfl_store_pipe.sv``,
``mfl_load_pipe.sv`` and ``mfl_lq_resolved.sv``, and the size cases of
``misaligned`` in ``mfl_pkg.sv``. In the small build the second-pipe
ordering in ``mfl_l1d.sv`` (``lq_older`` and the lead of one pipe over the
other) is not reached. The default arm of the answer-state case in
``mfl_load_queue.sv`` is never taken. Annotated sources go to
``build/coverage/report``. The exclusion leaves the load queue's select
tree unmeasured, and ``a_second_after_first`` should be made deferred or
clocked so that it cannot fire on an unsettled value.

Cover points
~~~~~~~~~~~~

The cover points of the top-level test plan are ``cover property``
statements in ``dv/cover/mfl_lsu_cover.sv``. In the coverage build
``dv/common/runner.py`` adds that file, which binds the module to
``mfl_lsu``, and ``--coverage-user``, so the points exist only in
top-level simulators. Verilator records each point in ``coverage.dat`` as
a point of type ``user`` named by its label, with the number of cycles in
which its property held. The report sums them per build over the merged
runs and prints every count.

The recorded run is the one of ``make ci`` on a clean clone of the tree with
the sequencer, with ``JOBS`` at the machine's eight cores. All 156 pytest
entries passed, 17 runs were merged per build, and the test suite took 8
minutes 17 seconds. Lines and branches were 98.8% and 95.5% (large) and
98.5% and 94.8% (small).

==========================================  =======  =======
Point                                       Large    Small
==========================================  =======  =======
``c_flush_at_violating_resolve``            6        3
``c_std_during_replay``                     6,539    1,479
``c_probe_invalidate_on_delivered_line``    503      403
``c_load_load_violation``                   262      92
``c_mshrs_full_in_fence_drain``             12       175
``c_sc_fail_after_probe``                   45       51
``c_perform``                               528      524
``c_flush_in_perform_cycle``                6        7
``c_lr_window_probe``                       222      194
``c_sequencer_slot``                        1,490    1,392
``c_partial_cover_sleep``                   350      315
``c_page_mismatch_replay``                  683      443
``c_fill_beat_with_store_write``            1,785    2,966
``c_probe_during_amo``                      12       9
``c_all_mshrs_requested``                   220      775
``c_two_stores_one_line``                   6,514    6,190
``c_compack_at_limit``                      6        6
``c_training_two_rows``                     454      168
``c_alloc_in_flush``                        377      233
``c_probe_on_upgrade``                      67       70
==========================================  =======  =======

``c_compack_at_limit`` is reached only by
``dv/top/test_top_atomics.py::test_compack_held_to_limit``, whose atomic an
interrupt removes while its grant is on the way. The held CompAck of the
store-buffer head and of the oldest load reaches its limit only in the L1
testbench, where the cover module is not bound.

Several points see a condition near the event rather than the event, as
their rows in the test plan say. The weakest are
``c_flush_at_violating_resolve``, which counts only violations that the
LQ still reports in the flush cycle, and ``c_two_stores_one_line``,
which sees two stores committed close together but not their merge.
