Mudflat-TLB verification
========================

The TLB's top-level testbench drives every port of one or four ``mfl_tlb``
instances from cocotb and checks every answer against a Python reference
model. Both were written from *Mudflat-TLB interface*, the privileged
architecture and the hypervisor extension, without reading the RTL. Every
test runs on both builds under Verilator with ``--assert``, from random
initial state (``--x-initial unique``, ``+verilator+rand+reset+2``), on a
fixed seed.

Testbench
---------

The wrapper ``mfl_tlb_cluster`` (``dv/tlb``) instances ``NODES`` blocks with
``NODE_ID`` 0 to ``NODES - 1``, joins their ring links in a loop and packs
every other port by node. With ``NODES`` of 1 the node's ring output feeds
its own input, as a single core is connected. Outputs from flops are sampled
after the falling edge, inputs are applied there, and handshakes are decided
from the settled values.

Around each node the environment places:

* a requester per port that keeps up to two accesses (four in one test) and
  sends each again after a refill pulse seen in or after the cycle of its
  miss answer, until it is answered. An access may also be sent once and
  dropped, as a flushed wrong-path access is
* a PTE memory that accepts requests under random backpressure, answers
  each tag after a random delay (1 to 12 cycles, with 5% of 40 to 120), out
  of order and one response a cycle, reads the PTE when it answers, and
  answers with an error for the addresses a test marks
* a core stub for fences (held valid until ready) and for drains, which it
  answers after a random delay
* the context inputs. A context change pauses every request for the cycle
  in which it is driven, so each request sees exactly one context

Page tables are built in the PTE memory by a generator (``page_tables.py``):
an Sv39 and an Sv48 address space under satp, a guest with a VS-stage space
over Sv39x4 or Sv48x4, and pages used with vsatp Bare. Each space gets random
4 KiB pages (user, global, read-only, execute-only), superpages of every size
of its mode, and every fault of the tables below placed on purpose, each in a
region of its own so that it disturbs nothing else. PMP holds a locked
M-mode region, a region denied to S and U, an NA4 entry (off at G = 10), a
TOR region with every permission and a catch-all NAPOT with R and X.

Reference model
---------------

``tlb_model.py`` translates one access of one context over the PTE memory:
Bare and M-mode with the physical-address width check, Sv39 and Sv48,
VS-stage over G-stage Sv39x4 and Sv48x4 (each VS-stage PTE address through
the G stage as an implicit read), and G-stage only. It applies the leaf
rules of R, W, X and U with SUM and MXR of both stages, Svade (A clear, or D
clear on a store, faults), reserved encodings, the N and PBMT bits as
reserved, misaligned superpages, canonical addresses and the GPA width. PMP
is checked with OFF, TOR, NA4 (treated as OFF), NAPOT, L and the M-mode rules
at 4 KiB granularity on every PTE read, as an S-mode read, and on the final
page. The first failing step in walk order decides the fault, and a
guest-page fault carries the page's GPA with bits 11:0 zero, or the full PTE
address with ``gpa_implicit`` for a fault on a VS-stage table read.

The shootdown rule is kept per node. A page-table write made by a test
keeps the old value readable by the model, for that node, until a fence that
orders the write is done there (on every node for a broadcast). A leaf write
of a 4 KiB page or a superpage is ordered by a fence of its stage whose
address and ASID cover it (a global leaf only by a fence without an ASID),
and a G-stage write by an HFENCE.GVMA of its VMID and GPA. A PMP change keeps
the old setting readable until an SFENCE.VMA of everything. The model
enumerates every combination of old and current values along a walk, so the
answer set of an access is exact for the translations that may still be
cached. A core reset of a node clears its old values, since its TLBs are
empty afterwards.

``test_model.py`` checks the model without a simulator: every mapping of the
generator against the answer it was placed for, in four mode sets, and
hand-written cases of PMP, SUM, MXR, U, A, D, canonical addresses, M-mode,
guest-fault addresses and fence scopes.

Checks
------

* Every answer has at most one of hit and the three fault bits, and a hit or
  fault must be in the model's answer set for the request's context. A miss
  is always allowed. Answers that arrive after the done pulse of a fence are
  checked against the tables as the fence orders them.
* An access unanswered for 3,000 cycles, or a fence not done 3,000 cycles
  after its request, fails the test.
* ``o_fence_ready`` stays low from the acceptance to the done pulse, and a
  done pulse needs a fence in progress.
* A broadcast is done only after every other node in service answered a
  drain request after its acceptance. ``o_drain_req`` stays high until it is
  answered.
* A PTE tag is never reused before its response, and PTE addresses are
  8-byte aligned.
* From the first edge of a core reset, ``o_fence_ready``, ``o_pte_req_valid``
  and ``o_drain_req`` are low and every request is answered as a miss with no
  fault. From the first edge of a cluster reset, ``o_ring_valid`` and
  ``o_ring_ready`` of every node are low. A fence accepted before a core
  reset is cleared by it.

Test plan
---------

``make test`` runs ``dv/tlb/test_top_tlb.py``: the tests of ``test_tlb.py``
on one node, those of ``test_tlb_ring.py`` on four and those of
``test_tlb_repairs.py`` on either, on both builds.

======================================================  ====  ==================================================
Test                                                    Seed  Stimulus
======================================================  ====  ==================================================
``every_mode_stage_and_fault_kind``                     11    every mapping of four mode sets from its own
                                                              context, with its intended answer
``fault_rank``                                          21    six walks with two faults each
``random_traffic``                                      31    6,000 cycles of random contexts, accesses, PTE
                                                              writes with their fences (0.004 a cycle), PMP
                                                              changes and fences (0.003 a cycle), at least
                                                              2,000 answers checked
``fences_race_lookups_fills_and_walks``                 41    fences of every kind and scope and PTE writes
                                                              with their fences at 0.03 a cycle each against
                                                              slow, reordered memory, at least 40 fences done
``fences_race_at_answer_limit``                         42    the same at 0.004 a cycle each, at least 20
                                                              fences done
``fence_sweep_over_shared_walks_and_full_miss_table``   71    more missed pages than walks, two ports on one
                                                              walk, a fence swept over 14 offsets
``core_reset_mid_traffic``                              51    eight core resets in random traffic, each followed
                                                              by an access on every port and a fence
``ring_reset_alone``                                    52    cluster reset alone under traffic, then a
                                                              broadcast in its first cycle after
``ring_random_broadcasts``                              91    four nodes, broadcasts from every node, PTE
                                                              writes with their fences and fences at 0.01 a
                                                              cycle each, drains of 0 to 60 cycles, node
                                                              resets, at least 20 broadcasts done
``origin_reset_mid_own_broadcast``                      95    four nodes, the origin's core reset while its
                                                              broadcast is on the ring, then broadcasts from
                                                              every node in its first cycle after
======================================================  ====  ==================================================

``fence_sweep_over_shared_walks_and_full_miss_table`` checks the fill
pipeline's rules at the TLB's ports: a fence over fills of a walk that two
ports wait for, and a full miss table.

Resets, context changes during a walk and outputs from flops
-------------------------------------------------------------

``dv/tlb/test_tlb_repairs.py`` runs on the one-node and the four-node
simulators, each test on the wrapper that its decorator names. The walk tests
answer every PTE read 25 cycles after its request and change the context 3,
30 and 58 cycles after the walk's first read. The expected answer is the
model's under the context in force when the access is sent again.

===================================================  ====  ====================================================
Test                                                 Seed  Stimulus and check
===================================================  ====  ====================================================
``core_reset_of_one_cycle``                          111   satp Bare, vsatp Sv48, hgatp Sv48x4, traffic, a core
                                                           reset of one cycle, an access on every port in the
                                                           first cycle after, answered within 800 cycles
``core_and_cluster_reset_of_one_cycle``              112   the same with the cluster reset in the same cycle
``core_resets_of_two_cycles_and_more``               113   the same with resets of 2, 3 and 9 cycles
``s_mode_sum_set_during_walk``                       121   S-mode load of a U page (VPN 0x40201), SUM set
``s_mode_mxr_set_during_walk``                       122   S-mode load of an execute-only page, MXR set
``vs_stage_mxr_set_during_walk``                     123   execute-only VS leaf, vsstatus.MXR set
``vs_stage_sum_set_during_walk``                     124   VS-stage U page from VS-mode, vsstatus.SUM set
``sum_and_mxr_cleared_during_walk``                  125   SUM and vsstatus.MXR cleared, so the access faults
``g_stage_mxr_set_during_walk``                      126   execute-only G-stage leaf under vsatp Bare, MXR set
``vs_leaf_with_mstatus_mxr_set_during_walk``         127   execute-only VS leaf, mstatus.MXR set
``fence_done_after_sync_returns``                    131   one node, 12 broadcasts, half of them with the TLB
                                                           idle. ``o_fence_done`` must come in a later cycle
                                                           than the one in which the node took its own SYNC
``outputs_hold_when_inputs_change_within_a_cycle``   132   1,500 cycles of traffic, fences, broadcasts and
                                                           resets. Every input but the clock and the resets
                                                           is changed and restored between the rising and the
                                                           falling edge, and no output may move
``origin_core_reset_at_points_of_own_broadcast``     141   four nodes, the origin's core reset of 1 to 10
                                                           cycles at 14 points of its own broadcast (some with
                                                           drains 120 to 160 cycles late), then a broadcast
                                                           from every node, with context changes. Each is done
                                                           within 1,750 cycles, and then, with no fence and no
                                                           context change, every access within 600 cycles
``ring_messages_leave_after_the_cycle_they_arrive``  151   four nodes, broadcasts of everything and of one
                                                           page from every node. A message passed on leaves
                                                           in a later cycle than it was taken (at least 40)
===================================================  ====  ====================================================

The ring input of a block cannot be driven by the testbench in these
simulators, because the wrappers join the ring inside and Verilator
overwrites a value written to those nets. The outputs other than
``o_fence_done`` and ``o_ring_*`` are therefore checked against every input
except the ring input.
The rates of the random tests are the chance in a cycle with no fence in
progress at the node. Every page-table write is followed by a covering
fence nine times in ten. The fence tests check forward progress at the
ports: the 3,000-cycle watchdog fails an access that is not answered, and
the floor on fences or broadcasts done fails a run whose fences did not
get through. ``fences_race_at_answer_limit`` runs at the traffic under
which *Mudflat-TLB interface* (Forward progress) states that every access
is answered in both builds.

Protocol model counterexamples
------------------------------

Every counterexample that the fill pipeline and ring protocol models found
(*Mudflat-TLB microarchitecture*, the two model sections) has a test named
after the case it checks. The fill pipeline's cases are tests of the L2 unit
testbench (``dv/unit/tlb_l2``), because the fence's stop, the walk results
and ``FILL_RETRY`` are driven and seen there cycle by cycle. The ring's cases
run on four nodes. ``test_every_counterexample_has_a_test`` in
``dv/tlb/test_top_tlb.py`` fails when a name has no test.

The five L2 unit tests passed on both builds. The seven new four-node tests
passed on the large build in the coverage run (at -Os). Their run on the
small build had not finished when this revision was written.

==========================================  ==========  ================================================
Test                                        Bench       Checks
==========================================  ==========  ================================================
``l2_miss_during_fence_stop``               L2 unit     misses of a remapped page offered on every port
                                                        while the stop is high are not taken, and no
                                                        fill after the compare carries the old page
``fence_against_walk_last_pte``             L2 unit     a walk result read before the remap, delivered
                                                        at 11 offsets around the fence, never fills the
                                                        old page after the compare
``fence_against_l2_hit_in_flight``          L2 unit     an L2 hit in flight while a fence of its page
                                                        arrives (8 offsets)
``second_port_merges_at_walk_result``       L2 unit     a second port misses the walk's page at 8
                                                        offsets around the walk result, and both ports
                                                        get exactly one fill
``full_walk_table``                         L2 unit     with every walk held, a miss of another page is
                                                        answered ``FILL_RETRY`` within 50 cycles
``node_held_in_reset_during_broadcasts``    four nodes  six broadcasts of three nodes finish while the
                                                        fourth is held in core reset
``origin_reset_then_next_broadcast``        four nodes  a case of ``origin_reset_mid_own_broadcast``,
                                                        which checks exactly this
``node_reset_with_sync_parked``             four nodes  a node reset while it holds a 150-cycle drain,
                                                        so the origin's SYNC waits there
``late_drain_against_earlier_translation``  four nodes  a node that translated a page answers its drain
                                                        120 to 200 cycles late. The fence is done only
                                                        after that drain, and the page is new after done
``origin_sweep_ends_after_sync_returns``    four nodes  an ASID fence sweeps the origin's L2 while
                                                        drains are answered at once, and the remapped
                                                        page is new on the origin after done
``injection_under_through_traffic``         four nodes  nodes 0 and 1 broadcast back to back, and four
                                                        broadcasts of node 2 finish
``two_nodes_broadcast_with_drains``         four nodes  two nodes request broadcasts in one cycle with
                                                        drains of 10 to 60 cycles, four pairs
``every_node_broadcasts_at_once``           four nodes  all four nodes request a broadcast in one cycle,
                                                        four rounds
==========================================  ==========  ================================================

The faults found in the plan's review each have a test named after what it
checks.

========  ==============================================  ================================================
Finding   Test                                            Checks
========  ==============================================  ================================================
T1        ``mret_to_s_misses_m_mode_entry``               an M-mode entry of a page PMP denies to S gives
                                                          S an access fault after mret
T1        ``satp_bare_to_sv39_without_fence``             identity entries do not hit under Sv39
T1        ``vsatp_bare_to_sv39_without_fence``            G-only entries do not hit under vsatp Sv39
T2        ``split_superpage_address_fence``               2 MiB VS pages over 4 KiB G pages, and a
                                                          superpage crossed by PMP, fenced by base
T3        ``fence_against_lookup_and_last_pte``           fence arrival swept over an L2 lookup (8
                                                          offsets) and a walk's leaf read (14 offsets)
T4        ``stale_translation_until_fence_done``          at the TLB's ports only: the old mapping may
                                                          answer until done, the new one after it
T5        ``flushed_guest_fault_not_served_to_host``      a buffered guest fault of a dropped access
T5        ``fault_then_new_mapping_and_fence``            a buffered page fault, then a new mapping
T5        ``store_fault_not_served_to_load``              a buffered store fault, then a load
T6        ``broadcast_fence_latency``                     sweeping broadcasts on four nodes
T7        ``walk_overhead_native``,                       cycles per PTE read beyond the memory latency
          ``walk_overhead_nested``
T8        ``broadcast_vvma_reaches_origin_guest``         two guests of different VMIDs on alternate nodes
T9        ``guest_store_to_g_read_only_page_after_load``  store after a load installed the page
T10       ``node_reset_mid_broadcast``                    six broadcasts, each with a node reset in flight,
                                                          then a cluster reset in mid-broadcast
========  ==============================================  ================================================

T4's fix is the fence contract of the core. The combined test with the LSU
that it names is not part of this testbench.

Measured targets
----------------

Each figure comes from ``make test`` and names its test. The PTE memory of
these tests answers every request after exactly 10 cycles (40 for the walks
in flight) with no backpressure.

======================================  ===========================================  ==============
Test                                    Method                                       Target
======================================  ===========================================  ==============
``l1_hit_next_cycle``                   a request to an installed page, every port   next cycle
``l2_hit_refill_by_fifth_cycle``        port 1 misses a page port 0 installed; the   5 cycles
                                        refill pulse after the miss answer
``walk_overhead_native``                cold Sv48 walk: response to next request,    3 cycles
                                        and last response to the pulse
``walk_overhead_nested``                cold Sv48 over Sv48x4, the same figures      3 cycles
``four_walks_hits_under_misses``        eight cold misses on two ports, hits on      4 walks (large)
                                        port 0; PTE reads in flight at once
``local_fence_latency``                 ten kinds and scopes after filling the L2,   300 cycles
                                        request to done                              (large)
``broadcast_fence_latency``             six kinds on four nodes, drains answered     350 cycles
                                        at once, request to done
======================================  ===========================================  ==============

Every measurement test writes its figure to ``figures.json`` in its run
folder under ``build/tlb``.

Results
-------

Measured by the TLB's part of ``make test`` (``pytest dv/tlb``, both builds)
on the RTL of this revision.

======================================  ================  ================  ==========
Test                                    Large             Small             Target
======================================  ================  ================  ==========
``l1_hit_next_cycle``                   next cycle        next cycle        next cycle
``l2_hit_refill_by_fifth_cycle``        4 cycles          4 cycles          5 cycles
``walk_overhead_native``, response to   3 cycles          3 cycles          3 cycles
next request
``walk_overhead_native``, last          5 cycles          5 cycles          3 cycles
response to pulse
``walk_overhead_nested``, response to   3 cycles          3 cycles          3 cycles
next request (12 reads)
``walk_overhead_nested``, last          5 cycles          5 cycles          3 cycles
response to pulse
``four_walks_hits_under_misses``        4 reads in        2 reads in        4 (large)
                                        flight, 87 hits   flight, 166 hits
``local_fence_latency``                 28 cycles         33 cycles         300 (large)
``broadcast_fence_latency``             41 cycles         35 cycles         350
======================================  ================  ================  ==========

The L2 of ``local_fence_latency`` and ``broadcast_fence_latency`` holds
entries in few of its sets, and a sweep reads only the sets that hold an
entry, so neither test measures the sweep of a full L2. That sweep reads
every set and is done ``SETS`` + 2 cycles after the apply (258 in the large
build), which no test measures.

The random tests of the test plan gave these counts on the RTL of this
revision, each run alone through the runner of ``dv/tlb/test_top_tlb.py``.
In ``make test`` each passed or failed in the same way.

==========================================  ===========================  ===========================  ==============
Test                                        Large                        Small                        Floor
==========================================  ===========================  ===========================  ==============
``random_traffic``                          1,409 answers, 34 fences     1,362 answers, 52 fences     2,000 answers
``fences_race_lookups_fills_and_walks``     193 fences, 318 answers      184 fences, 482 answers      40 fences
``fences_race_at_answer_limit``             36 fences, 957 answers       39 fences, 120 answers       20 fences
``ring_random_broadcasts``                  90 broadcasts, 3,707         94 broadcasts, 2,825         20 broadcasts
                                            answers                      answers
==========================================  ===========================  ===========================  ==============

From the miss answer to the refill pulse, a cold native walk of four reads
costs 5.25 cycles per read beyond the memory latency in both builds, and the
nested walk of 12 reads 3.75. The nested walk reads 12 PTEs, not 24, because
the walk caches and the G-stage TLB serve the G-stage reads of the VS tables
after the first.

The TLB's part of ``make test`` took 18 minutes on two cores (``taskset -c
0,1``, two pytest workers), of which about 14 are the Verilator builds of the
four simulators. The two four-node builds take about 5 minutes each. With
the simulators built, the tests alone take 3 minutes 50 seconds. That
figure was measured with Verilator's default C++ optimization (-Os).

The TLB's share of the CI must stay within 6 minutes on two cores (its own
tests, the TLB unit tests and their coverage builds), and it is well past
that. We tried lower C++ optimization of the TLB's simulators and kept the
default. Compiling the L2 unit simulator took 40.8 s of CPU at -Os and 48.0 s
at -O1 (one core each, make -j1), and at -O0 a walk test simulated about 20
times slower (13 s against 0.6 s, though on other cores than the run it was
compared with). Running the one-node tests on the four-node wrapper, so that
each build compiles one cluster simulator, and shorter random runs where
coverage saturates are not done, and the suite's time was not measured again.

Coverage
--------

``make coverage`` merges the TLB's runs per build on their own and reports
the lines and branches of every file of ``rtl/mfl_tlb_large.f`` and
``rtl/mfl_tlb_small.f`` against the same 90% thresholds as the LSU. The
testbench wrapper is not counted. The TLB has no cover points of the test
plan yet.

We ran the TLB's coverage build (``MFL_COVERAGE=1 pytest dv/tlb``) and the
report's merge and tables on its runs alone, since a whole ``make coverage``
also needs the LSU's runs. With every one-node and four-node run, the large
build reached 98.1% of lines (1,323 of 1,348) and 98.2% of branches (393 of
400), and the small build 98.4% of lines (1,327) and 98.8% of branches (395).
Every file is at 96% or more. The coverage run took 18 minutes on two cores.
A full ``make coverage`` has not been run.

Mutants
-------

The TLB's rows of ``mutants/table.csv`` (M60 to M79) are deliberate test bugs
like the LSU's, drawn with ``scripts/mutants.py draw --files`` (seed 1), one
control and one data line from each of ``mfl_tlb_l1``, ``mfl_tlb_l2``,
``mfl_tlb_l2_table``, ``mfl_tlb_walk``, ``mfl_tlb_walk_cache``,
``mfl_tlb_walk_gtlb``, ``mfl_tlb_shoot`` and ``mfl_tlb_ring``. The PMP check
and ``mfl_tlb_walk_split`` have no control line, so each gave two data lines.
The draw takes only lines whose text is unique in their file. Rows of the L1,
PMP, L2 and walker files run against their unit testbenches (large build),
and rows of the shootdown sequencer and the ring against the four-node
top-level test (``dv/tlb/test_top_tlb.py::test_tlb_four_nodes``).

We first ran the rows with ``scripts/mutants.py run --ids M60 ... M79`` on
three jobs. The table gives each row's result on this tree and the pytest
time of that first run, build included, with three rows at a time on six
cores.

=====  ======================  =======  ==========  ========
Row    File                    Class    Result      Time (s)
=====  ======================  =======  ==========  ========
M60    ``mfl_tlb_l1``          control  killed      138
M61    ``mfl_tlb_l1``          data     killed      135
M62    ``mfl_tlb_pmp``         data     killed      134
M63    ``mfl_tlb_pmp``         data     killed      168
M64    ``mfl_tlb_l2``          control  killed      169
M65    ``mfl_tlb_l2``          data     killed      209
M66    ``mfl_tlb_l2_table``    control  killed      171
M67    ``mfl_tlb_l2_table``    data     killed      192
M68    ``mfl_tlb_walk``        control  killed      368
M69    ``mfl_tlb_walk``        data     killed      230
M70    ``mfl_tlb_walk_cache``  control  killed      356
M71    ``mfl_tlb_walk_cache``  data     proved      209
M72    ``mfl_tlb_walk_gtlb``   control  killed      210
M73    ``mfl_tlb_walk_gtlb``   data     killed      204
M74    ``mfl_tlb_walk_split``  data     killed      138
M75    ``mfl_tlb_walk_split``  data     killed      125
=====  ======================  =======  ==========  ========

The shootdown and ring rows ran later against ``test_tlb_four_nodes``, four
at a time on five cores: M76 and M78 were killed, and M77 and M79 survived.

Six rows survived the first run. Three are now killed by unit tests written
for them, and M71 and M79 are proved equivalent:

* M65 (``==`` for ``!=`` on the ASID in the L2's same-page compare) lets an
  install of one page in a second ASID replace the first ASID's entry.
  ``one_page_in_several_contexts`` in the L2 unit testbench installs a page
  and a superpage under two ASIDs and two VMIDs and requires every lookup to
  hit the L2 with its own context's page. The L2 model now keeps its page
  tables per regime, ASID and VMID.
* M68 (start of the free-context search of a new walk) is killed by
  ``test_lowest_free_context``, which holds PTE responses per tag, releases
  them in random groups and checks that each new walk's first read is tagged
  with the lowest free context (*Mudflat-TLB microarchitecture*, Walk start).
* M70 (walk-cache install valid bit) is killed by ``test_walk_cache_reads``
  and ``test_g_stage_cache_reads``. A model of the walk caches and the
  G-stage TLB, written from *Mudflat-TLB microarchitecture*, Walk caches and
  G-stage TLB, gives the PTE addresses each walk must read, and the walks run
  one at a time.
* M71 (``LEVELS + 1`` for ``LEVELS - 1`` as the walk cache's first hit
  level) is equivalent. ``bash formal/prove_mutant.sh M71`` runs eqy on the
  walker's two walk caches at the large build's parameters, with ports and
  registers matched by name. Both designs read the hit vector past its top
  bit as zero (``setundef -zero``), as Verilator and synthesis do, so the two
  extra iterations find no hit. The proof takes about 50 s and fails on M70
  and on two faults of the same loop made in a scratch copy.
* M79 (the unused operands of a released SYNC set to ones) is equivalent.
  ``bash formal/prove_mutant.sh M79`` proves by k-induction (depth 6) a
  miter of a ring stop and its copy for rings of one, four and eight nodes.
  Each copy takes its own ring and broadcast inputs, alike in every field a
  stop reads, and a SYNC is compared by kind and origin only, as
  *Mudflat-TLB interface*, Ring, specifies. The proof takes 5 to 10 s and
  fails on faults in an INVAL's operands or a SYNC's kind.

M77 (the VMID of a fence without one set to ones) is equivalent, and
``bash formal/prove_mutant.sh M77`` proves it in three parts. By k-induction
(depth 4), the shootdown sequencer and its copy keep their state and outputs
alike when a fence's VMID is compared only with its valid bit, and the
ring-stop miter shows that a stop of one, four or eight nodes carries such
fences alike. One-cycle Yosys equivalence checks (``equiv_make`` and
``equiv_simple`` with registers matched by name) then show that the data and
fetch L1s, the L2 and the walker have the same next state and outputs
whatever the VMID of a fence whose VMID is not valid. They compare each unit
through a view (``formal/mfl_tlb_l1_view.sv`` and the like) that clears such
a VMID against the unit as it is. A control run that also clears valid VMIDs
must fail and does. That the block's top sends the sequencer's fence only to
these units rests on reading ``mfl_tlb.sv``. The proof covers the large
build only and took about 9 minutes on a loaded machine, most of it in the
L2 and walker checks.

Known issues
------------

These tests fail on the current RTL. The pytest entry runs each on its own
and requires it to fail with the message listed for it (``KNOWN_ISSUES`` in
``dv/tlb/test_top_tlb.py``, a regular expression searched in the failure
messages of the cocotb results file), so a fixed one must leave the list and
a new failure of a listed test is reported.

* ``walk_overhead_native`` and ``walk_overhead_nested``, both builds. The
  refill pulse comes 5 cycles after the last PTE response, where the plan
  states at most three. Each step between reads meets its three cycles.
  Both still failed on both builds in the coverage run of this revision,
  with 5 cycles, so all four stay on the list.
* ``random_traffic``, both builds. Every access is answered, but fewer
  answers than the floor of 2,000 are checked (1,409 large, 1,362 small,
  with fences that drop only the walks they name). Each faulting access
  walks, since a fault is answered once. What limits the count now has not
  been traced.
* The four-node builds put the TLB's tests well past the 5 minutes we aim
  at for the block.

Every entry expects the failure that it names (a pattern of the failure
message), and any other failure of the test fails the entry.
