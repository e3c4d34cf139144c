Design review
=============

Reviewers who had no part in the work tried to break it with concrete cases,
and only faults shown with a failing case are listed. Findings 1.x and 2.x
come from two reviews of the plan before any RTL. Finding 3.1 comes from the
review of the page-mismatch replay and 5.x from the review of the sequencer,
both made after their RTL, and 4.x from the review of the two-entry store
buffer line, made before its RTL. Findings 6.x come from a review, made
after their RTL, of the load that reads the L1 past a lone store on another
page, the store-answer bypass, SSIT training on idle copies, the oldest
load's early line request, and the atomics and victim changes of release
1.0. Findings 7.x come from a review, made before its RTL, of the ownership
prefetch that the microarchitecture document specifies and the RTL does not
have yet. Findings 8.x come from a review of the oldest load's line keep,
near-miss training of the store-set predictor, the translation block's
context-change marks, registered fence done, refused-miss holds and fence
removal of buffered faults, made after their RTL from the documents alone.
Findings 9.x come from a review, made after their RTL from the documents
alone, of the controller's arbiter order and set reservation for the oldest
load, the page filter of the SQ search, the LQ's age and near holds with the
near-miss queue, and the oldest load's line named in every state. Cases that
held are not listed.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 28 27

   * - #
     - Failing case
     - Severity
     - Fix, or why none
     - Test or run
   * - 1.1
     - An STA writes its address in S2 while a younger aliasing load is in E1,
       and the load returns stale data unflushed.
     - high
     - The select moves to E1 and sees that cycle's STA write, and E2 checks
       the page number.
     - ``sta_load_distance``, ``dv/unit/store_queue::sta_to_load_distance``
   * - 1.2
     - A store drains, or a CSB entry is written, between a load's select and
       its merge.
     - high
     - Drained SQ data stays until reallocation, the CSB takes a store in its
       drain cycle, and an entry frees only as its write lands.
     - ``drain_against_load``, ``dv/unit/store_queue::drain_during_search``
   * - 1.3
     - A probe takes an Upgrade's Shared line, a miss evicts its way, and the
       GrantData lands under the wrong tag.
     - high
     - An Upgrade reserves its way until its grant is written.
     - ``upgrade_way_evicted``, ``dv/unit/l1d::test_upgrade_from_shared``,
       ``dv/unit/l1d::test_probe_upgrade_then_same_set_misses``, channel
       model
   * - 1.4
     - The agent takes the CSB head's line after every grant, so a FENCE or
       AMO waits forever.
     - high
     - CompAck is held for the CSB head, the sequencer and the oldest load
       (as settled in 2.1).
     - ``csb_head_line_contended``,
       ``dv/unit/l1d::test_compack_store_buffer_head``, atomic tests of
       ``dv/unit/l1d``
   * - 1.5
     - Younger loads, dirty victims or fills hold the MSHRs, buffers or
       arbiter, and the oldest load takes about twice the L2 latency.
     - medium
     - Spare MSHRs for the oldest load and the CSB, early buffer release, a
       clean victim for the oldest load, fills outside the arbiter.
     - ``oldest_load_latency``, ``dv/unit/l1d::test_mshr_reservation``,
       ``dv/unit/l1d::test_victim_without_free_buffer``
   * - 1.6
     - A fill writes a tag while a load to the evicted line reads the row and
       pairs the old tag with the valid state.
     - high
     - A tag is written only while its way is Invalid.
     - ``fill_against_previous_occupant`` (top and ``dv/unit/l1d``)
   * - 1.7
     - A load issued the cycle after allocation beats its prediction and is
       flushed every iteration.
     - high
     - SSIT and LFST are read in two cycles, and the load is held until its
       prediction is written.
     - ``issue_after_allocation``, ``ordering_flush_rate``,
       ``dv/unit/store_set::lookup_hold_and_prediction``,
       ``dv/unit/load_queue::test_hold``
   * - 1.8
     - Aliasing loads make three passes each, capping throughput at 1.65
       loads a cycle (large) and 0.83 (small).
     - medium
     - Registered hold bits keep waiting loads out of the pipes.
     - ``throughput_aliasing_stream``, ``late_store_passes``,
       ``dv/unit/load_queue::test_replay_skips_held``
   * - 1.9
     - The open CSB entry closes at once, so same-line stores drain at one
       every two or three cycles.
     - medium
     - An entry writes when full, past half occupancy, after 16 cycles, or
       for a barrier, probe or eviction.
     - ``throughput_aliasing_stream``
   * - 1.10
     - A load after an AMO or failed SC forwards the operand in its SQ entry.
     - high
     - AMO and SC entries are never searched and start no ordering check.
     - ``test_amo_sc_entry_not_forwarded``
   * - 1.11
     - E2 held the DTLB input, a 44-bit compare over 48 stores and the
       select, about 2.95 ns.
     - high
     - As 1.1, with one page compare in E2.
     - ``make synth`` timing of the large build
   * - 1.12
     - SSIT training changes two rows of a one-port RAM with no write mask.
     - low
     - Training stalls allocation for at most three cycles.
     - ``dv/unit/store_set::training_cases``, the stub's stall check
   * - 2.1
     - Holding every CompAck until use deadlocks two cores whose CSBs hold two
       lines in opposite order, and a forwarding replay never uses the line.
     - high
     - CompAck at fill completion, except for the CSB head, the sequencer and
       the oldest load (next attempt, or 32 cycles).
     - channel model, ``probes_on_fresh_grant``, ``opposite_csb_order``,
       ``head_grant_probed``, ``dv/unit/l1d::test_compack_oldest_load``
   * - 2.2
     - An LR spin loop restarts its 64-cycle window every pass and holds off
       the probe that would release the lock.
     - high
     - An LR opens no window while a probe to its line waits.
     - ``test_lr_spin_lock_release``, ``lr_window_restart``
   * - 2.3
     - An interrupt removes an AMO at the ROB head after its write, and it
       runs twice.
     - high
     - ``o_seq_perform_valid`` announces the write. A flush in that cycle
       cancels it, and after it the ROB must retire the AMO.
     - ``test_perform_flush_sweep``
   * - 2.4
     - A fill beat and a CSB write meet on one data RAM's write port.
     - high
     - The fill beat wins and the CSB entry retries.
     - ``dv/unit/l1d::test_fill_beat_store_collision``,
       ``fill_beat_against_store_write``
   * - 2.5
     - Younger misses reserve every way of a set or evict the oldest load's
       dirty line, costing two L2 round trips.
     - medium
     - One way per set is kept, the oldest load goes first, and a read waits
       only for its line's Writeback to leave C.
     - ``dv/unit/l1d::test_last_way_kept_for_oldest``,
       ``dv/unit/l1d::test_last_buffer_kept_for_oldest``,
       ``dv/unit/l1d::test_read_waits_for_writeback_on_c``,
       ``oldest_load_latency``, ``oldest_load_after_writeback``
   * - 2.6
     - With one LFST entry per set a load waits only for the set's last
       store, and every second iteration is flushed.
     - high
     - SQ entries link to the set's previous store, and a load waits for every
       older store of its set.
     - ``set_resolving_out_of_order``,
       ``dv/unit/store_queue::store_set_chain``
   * - 3.1
     - The selected store drains in the load's E1, the narrowed bound falls
       behind the head, and a reused slot is forwarded unflushed.
     - high
     - The search bound is gone. A page replay searches from the load's own
       snapshot and leaves out the stores on other pages.
     - ``dv/unit/load_queue::test_page_replay``
   * - 4.1
     - A line's younger CSB entry closes while the older waits for its MSHR,
       and a third entry breaks load merging and store order.
     - high
     - Only a probe or eviction closes the younger entry, and two entries a
       line, one open, is asserted.
     - ``dv/unit/store_buffer::random_few_lines``,
       ``probe_between_stores_of_a_line``
   * - 4.2
     - A store takes a younger entry as the older is answered done, misses
       that answer, and is never sent.
     - medium
     - Such a store takes an entry not behind the older one.
     - ``dv/unit/store_buffer::random_few_lines``, ``hit_stream_rate``
   * - 4.3
     - The oldest load, partly covered by the SQ head while the CSB waits on
       MSHRs, overruns its latency bound.
     - medium
     - The oldest load asleep on a drain asks for its line at once. When the
       stores ahead of it commit after it issues, the drain alone still
       takes longer than the bound, because the load must wait for the
       store's drain. Listed in the README's known issues.
     - ``dv/top/test_top_bounds.py::oldest_load_partial_cover_full_csb``,
       ``dv/unit/load_queue::test_early_request_on_drain``
   * - 5.1
     - Younger misses reserve every other way of a set while an LR window
       keeps the last, and the oldest load to that set overruns its bound.
     - medium
     - The oldest load's miss takes the window's way when every other way of
       the set is reserved, which clears the reservation.
     - ``dv/top/test_top_bounds.py::oldest_load_lr_window``,
       ``dv/unit/l1d::test_atomic_window_yields_to_oldest_load``
   * - 5.2
     - A FENCE, LR or failing SC removed by a flush after it started still
       completes or returns a value.
     - high as written
     - The RTL drops every output of a removed micro-op, and the
       specification states it.
     - ``dv/unit/atomic``, ``test_perform_flush_sweep``,
       ``test_random_atomics``
   * - 5.3
     - An interrupt removes a completed LR before it retires, and an SC in the
       handler can succeed on its reservation.
     - low
     - The sequencer keeps a completed micro-op until it leaves the SQ head,
       and a flush there clears the reservation of an LR or SC.
     - ``dv/top/test_top_atomic_flush.py::lr_removed_before_retire``,
       ``dv/unit/atomic::flush_between_completion_and_retire``
   * - 5.4
     - The window stays open after the reservation clears.
     - low
     - The RTL ends it, and the specification states it.
     - ``dv/unit/l1d`` reservation tests
   * - 5.5
     - The specification left out LR causes, that sequencer entries are never
       searched or drained, and whether atomic grants hold their CompAck.
     - low
     - Written in the specification.
     - ``dv/unit/store_queue``, ``test_amo_sc_entry_not_forwarded``
   * - 6.1
     - Rename leaves one SSIT copy idle only every fourth cycle. A training
       makes steady progress, yet the free counts read zero about 33 cycles
       after it started, where the specification said a step must find no
       free RAM for 32 cycles.
     - low
     - The specification now states the RTL's rule: the count runs from the
       start of the training.
     - ``dv/unit/store_set::training_starved``
   * - 6.2
     - The oldest load's early ReadShared wins the arbiter over an older
       store-buffer write to the same line. The write is refused while the
       held CompAck waits and then needs an Upgrade, a second L2 round trip.
     - low
     - None. Costs up to 32 cycles and a round trip, with no wrong value.
       Listed in the README's known issues.
     - none
   * - 6.3
     - The oldest load's early request, made while it waits for a drain,
       takes the LR window's way when every other way is reserved, although
       the load has not missed, so a following SC fails.
     - medium as written
     - The specification now counts the early request as the oldest load's
       miss for the window. An SC failing is a legal outcome.
     - ``dv/unit/l1d::test_atomic_window_yields_to_oldest_load``
   * - 6.4
     - The specification bounded the replays of a load past an other-page
       store at one, left the early request's type and rules out, and gave
       two rules for a faulted LR that a flush removes.
     - low
     - Written in the specification.
     - ``dv/unit/load_queue::test_store_on_other_page``
   * - 7.1
     - With two prefetches holding MSHRs, a younger load misses, is refused for
       lack of MSHRs and sleeps. Once the older load completes it is the oldest
       and may take the kept MSHR, but only an MSHR freeing wakes it, about 79
       cycles after it became the oldest against 64.
     - medium
     - The oldest load asleep on a refusal goes back to its request at once, as
       the early request does. To be taken into the specification with the RTL.
     - ``refused_load_becomes_oldest`` (to be written with the RTL)
   * - 7.2
     - With the prefetch the store lines' requests leave before the load
       issues, so ``oldest_load_partial_cover_late_commit`` stops on its order
       check before it measures, and ``oldest_load_partial_cover_full_csb`` may
       lose its trigger. Worked by hand, the bound holds by about 3 cycles, and
       a second agent taking the store lines after their grants would bring
       back about 70 cycles.
     - medium
     - The late-commit test no longer checks the order of the requests (done).
       A variant with the lines taken by the agent will carry the known issue.
     - ``oldest_load_partial_cover_late_commit``,
       ``oldest_load_partial_cover_lines_taken`` (to be written)
   * - 7.3
     - The oldest load's ReadUnique or a store's prefetch merges into a younger
       load's ReadShared already sent, so the line still arrives Shared and the
       store's write waits for the held CompAck and an Upgrade.
     - low
     - None yet. It costs cycles only and is listed with finding 6.2.
     - none yet
   * - 7.4
     - A prefetch's grant is acknowledged at its fill, and a probe just after
       it can take the line before the store-buffer head's retry, so the head
       asks again.
     - low
     - Hold the CompAck when the store-buffer head or an atomic joins the
       prefetch's MSHR. To be decided with the RTL.
     - none yet
   * - 7.5
     - The model drops a prefetch when any MSHR holds its line, while the
       specification looks only at busy MSHRs and owed CompAcks, so a second
       MSHR for a line whose first still waits for its victim's WbAck is never
       checked.
     - low
     - Align the model's drop rule with the specification and run it again.
     - ``make model`` (``controller``, prefetch scope)
   * - 7.6
     - The interface and the microarchitecture give different conditions for a
       held CompAck, and the interface's drop list lacks the waiting deferred
       victim read.
     - low
     - The two documents are aligned when the RTL lands.
     - document change
   * - 8.1
     - The oldest load sleeps on an MSHR that it joined while younger, so its
       CompAck is not held. After the fill, a younger miss in another set
       evicts a dirty line of the same way, and its C3 read takes the load's
       E2 grant. The lost-grant pass clears the load's wait, a younger miss
       to the load's set then takes the line as its PLRU victim, and the load
       misses again, about two L2 round trips against L2 latency plus 24.
     - medium
     - The LQ names the oldest load's line in every state from its first
       translated pass until it completes, so a pass that lost its grant
       or collided on a bank no longer ends the keep.
     - ``dv/unit/load_queue::test_oldest_wait_from_first_cycle`` (a pending
       replay, unit level only)
   * - 8.2
     - The origin's core reset ends while the SYNC of its abandoned broadcast
       is parked at a draining node. A broadcast accepted in the first cycle
       after waits for the busy stop, its local steps finish, the old SYNC
       comes home and pulses ``o_sync_home``, and the new fence reports done
       before its INVAL has left the origin.
     - high as written
     - The RTL already has the second fix. The ring stop takes no broadcast
       from its node until its own SYNC is back, and the sequencer counts a
       home pulse only after the stop has taken its broadcast. The Resets
       section of the interface now says so.
     - none yet, no test looks for an early done
   * - 8.3
     - A one-cycle core reset comes while a PTE read is in the request flop
       with ready high. The read is accepted in the reset cycle, because only
       ``o_fence_ready`` and ``o_ring_valid`` are forced low by reset, and
       its response after the reset is taken by the new walk that reuses
       its tag.
     - high as written
     - Both are now forced low by ``i_rst_n``, as the resets section
       states.
     - assertion ``a_quiet_in_reset`` of ``mfl_tlb``, which failed in the
       one- and four-node tests before the change
   * - 8.4
     - Every port holds a refused miss of ASID 1, and the core flushes them
       and switches to ASID 2. The freed walks are all kept for the dead
       holds, so every ASID 2 miss is refused until the holds lapse after 32
       cycles outside a stop.
     - low
     - Open. Drop every hold at a context change and at a fence's done.
     - none yet
   * - 8.5
     - A held miss comes back while no walk is free. The interface ends its
       hold when it comes back, so it is held again behind younger holds,
       and the microarchitecture keeps its place, so a model written from
       the interface expects another port to get the next walk.
     - low
     - Open. State one rule in the interface.
     - none yet
   * - 9.1
     - A load to VA X translates to page P1 in its first pass and misses.
       The DTLB then answers X with page P2 (the page was remapped, and no
       fence is needed before an access may use the new entry), and an older
       store to X translates to P2 and writes its entry. Its search misses
       the load, whose recorded address is on P1. The replay filters the SQ
       with P1 from the LQ entry and drops the store, E2 translates to P2
       and hits, and the load returns memory instead of the store's bytes.
     - high as written
     - The RTL already avoids it. A replay of a translated load sends no
       DTLB request and uses the page of its LQ entry for the tag compare,
       the SQ filter and the store page compare, so it reads P1 as its first
       pass did, which a remap without SFENCE.VMA allows. The load pipe
       section of the microarchitecture now says so.
     - none yet, no test remaps a page between two passes of a load
   * - 9.2
     - A flush removes a load whose miss request is in C0 and rolls the LQ
       tail back to its index, and every older load has completed. Fourteen
       MSHRs hold misses of the removed loads and one the store buffer's. A
       new load takes the index in the next cycle and ``lq_oldest_ptr``
       names it, so the removed load's request has the
       oldest load's privileges in C2 and takes the last free MSHR. The new
       load misses, finds every MSHR busy, and waits for one to free, about
       two L2 round trips against L2 latency plus 24.
     - medium
     - Closed. The LQ passes its flush kill vector to the L1. A miss request
       whose load is removed in C0 to C2 is marked from the flush on, and a
       marked request, its MSHR answer and its MISS_PRESENT keep have no
       oldest-load privilege. The LQ names no oldest load in the cycle after
       a flush removes it, and the MSHR marks end with their load.
     - ``dv/unit/l1d::test_removed_load_miss_loses_oldest_privileges``,
       ``dv/unit/l1d::test_last_buffer_after_oldest_flushed``,
       ``oldest_load_after_flushed_request`` (small build)
   * - 9.3
     - Seven ways of a set are reserved for fills sent a few cycles before,
       and the eighth holds the LR window's line. A miss to the set passes
       C1 as a younger load's, so the window does not yield, and its load
       becomes the oldest in the C2 cycle. With no victim the miss is
       refused, and the load sleeps until a busy bit falls. With every MSHR
       recently sent it takes about two L2 round trips. A younger load
       refused for want of an MSHR or a way that then becomes the oldest
       waits the same way, the case of finding 7.1 without any prefetch.
     - medium
     - Closed. A miss that C1 passes as a younger load's, with every other
       way reserved, registers the window's way as a spare victim, which C2
       takes when the miss is the oldest load's there. A younger load
       refused in C2 that then becomes the oldest asks again once.
     - ``dv/unit/l1d::test_atomic_window_yields_to_load_oldest_in_c2``, and
       ``load_becomes_oldest_after_refused_miss`` for the refused younger
       miss. No top-level test reaches the LR window case.
   * - 9.4
     - The L2 sends beat 0 of the grant that the oldest load sleeps on, then
       a probe to the same set and four more, and holds beat 1 for 100
       cycles, which the interface allows. The reservation keeps the first
       probe out of the set, so ``o_l2b_ready`` stays low for about 100
       cycles with C ready, against the interface's 64.
     - low
     - Closed. A probe respects the reservation only in its first 8 cycles
       and from the write of the last beat until the fill enters, so it
       never waits on the gap between beats. A probe picked in the cycle of
       a last beat that comes 8 or more cycles after the first delays the
       fill by one cycle.
     - ``dv/unit/l1d::test_probes_during_slow_grant_of_oldest``,
       ``probes_while_second_beat_held``
   * - 9.5
     - A load with a near prediction is younger than a FENCE or an LR that
       has completed and waits for its retire. The interface counts only
       older stores in the near rule, so the load is released in the cycle
       after the completion. The microarchitecture holds it while the oldest
       SQ entry with ``sq_st_ready`` low is at or before its predicted store,
       and the barrier's entry never has data, so the load stays held until
       that entry leaves the SQ, two cycles after its retire.
     - low as written
     - Closed. The longer hold is correct and costs a few cycles behind a
       completed barrier, so the interface now states it: every older SQ
       entry counts, and an LR or FENCE entry never has data.
     - none (rule of the documents)

Mudflat-TLB plan
----------------

One reviewer who had no part in the plan read the requirements, the TLB plan
and the LSU's DTLB interface, and worked concrete cases through it. Each
finding was checked and the plan was changed before any RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 33 7 28 27

   * - #
     - Failing case
     - Severity
     - Fix, or why none
     - Test or run
   * - T1
     - M-mode firmware with satp Bare fills an identity entry with the M-mode
       PMP result, and after mret an S-mode load hits it past a PMP entry that
       denies S. Likewise an entry filled under satp Bare keeps hitting after
       satp is set to Sv39 with no fence.
     - high
     - Every L1 and L2 entry carries its translation regime, and a hit
       compares it.
     - ``mret_to_s_misses_m_mode_entry``, ``satp_bare_to_sv39_without_fence``,
       ``vsatp_bare_to_sv39_without_fence``
   * - T2
     - A guest maps 2 MiB VS-stage pages over 4 KiB G-stage pages. An address
       fence on the superpage base reads one L2 set and the CAM, and the 4 KiB
       pieces in other sets survive it.
     - high
     - Every entry keeps the size of its S or VS leaf, and while a counter of
       split entries is non-zero an address fence sweeps the L2, matching on
       leaf size.
     - ``split_superpage_address_fence``
   * - T3
     - An L2 lookup reads a set one cycle before a fence clears the L1s and
       fills the old translation after it, or a walk reads its last PTE just
       before the fence and installs after the sweep.
     - high
     - An accepted fence stops the L2's intake, marks every lookup and fill
       in flight and every walk whose result it could remove, and compares
       the L1s only once the pipeline is empty.
       A marked result installs nothing. The fill pipeline model checks it.
     - ``fence_against_lookup_and_last_pte``, ``make model`` (``tlb_fill``),
       ``make formal`` (marked results never install)
   * - T4
     - A store writes a new PTE for page X, ``sfence.vma X`` follows, and a
       younger store to X issues before the fence is applied, translates with
       the old entry and writes the old page after the fence is done.
     - high
     - The core flushes and refetches everything younger than a fence when
       its done arrives. This is part of the fence contract.
     - ``stale_translation_until_fence_done``, and the combined LSU and TLB
       test ``new_pte_fence_store``
   * - T5
     - A wrong-path guest load buffers a guest-page fault and is flushed, and
       a host load to the same VA after the trap gets it. A flushed fault also
       survives a new mapping and its fence, and a store's fault answers an LR.
     - high
     - Buffered faults are tagged with regime, privilege, ASID, VMID and access
       kind, answer only an exact match, and are cleared by every context
       change and by every fence or INVAL that could change them.
     - ``flushed_guest_fault_not_served_to_host``,
       ``fault_then_new_mapping_and_fence``, ``store_fault_not_served_to_load``
   * - T6
     - A broadcast HFENCE.GVMA sweeps its 256 sets before it sends its INVAL,
       and each remote node sweeps after it, about 530 cycles against 350.
     - medium
     - INVAL and SYNC leave at once and the local application runs at the
       same time. The origin takes its SYNC back only when its own
       application is finished.
     - ``broadcast_fence_latency``
   * - T7
     - The step pipeline and decode put three to four cycles between a PTE
       response and the next request, not two.
     - medium
     - A continuing walk skips the walk-cache stage and looks up the G-stage
       TLB in the response cycle, and the target is three cycles.
     - ``walk_overhead_native``, ``walk_overhead_nested``
   * - T8
     - A broadcast HFENCE.VVMA carries only one of ASID and VMID, so remote
       nodes apply it with their own VMID and the origin guest's entries
       survive there.
     - medium
     - An INVAL carries kind, address, ASID and VMID, each with a valid bit.
     - ``broadcast_vvma_reaches_origin_guest``
   * - T9
     - A guest store hits a combined entry whose G-stage PTE has W clear, and
       the guest-page fault needs a GPA that the entry does not keep.
     - medium
     - Such a hit is answered as a miss, and the walk delivers the fault with
       its GPA.
     - ``guest_store_to_g_read_only_page_after_load``
   * - T10
     - A node held in reset refuses ring input and loses the SYNCs parked in
       it, so every broadcast in the cluster hangs.
     - medium
     - The ring stop is reset with the cluster and forwards every message
       while its node is in reset.
     - ``node_reset_mid_broadcast``
