Mudflat-TLB interface
=====================

Mudflat-TLB translates the addresses of one core. Each data port and the
fetch port has an L1 TLB of its own, and the ports share one L2 TLB and one
page-table walker. Every core of a cluster has one instance, and the
instances are joined in a ring that carries shootdowns. The data ports are
exactly Mudflat-LSU's DTLB ports, so the LSU's ``o_tlb_req_*`` and
``i_tlb_resp_*`` connect to them port for port.

We use one clock (``i_clk``, 400 MHz). Every input is sampled and every
output is driven on its rising edge, and every valid/ready transfer takes
place in a cycle with both high. Every output comes from a flop, except
``o_ring_ready``, which may depend on ``i_ring_valid`` and ``i_ring_msg``.
``o_fence_ready``, ``o_pte_req_valid``, ``o_drain_req`` and ``o_ring_valid``
are also forced low by their reset inputs.

Builds
------

Both builds come from one source, selected by the define ``MFL_BUILD_SMALL``
as for the LSU.

=========================================  ========================  ========
Parameter                                  Large                     Small
=========================================  ========================  ========
Data ports (``DATA_PORTS``)                3                         2
L1 TLB per port, fully associative         32                        16
L2 TLB, 4 KiB pages, 4-way                 1,024 (256 sets)          512 (128 sets)
L2 TLB, superpages, fully associative      32                        16
Walks in flight                            4                         2
Walk cache entries per stage               16                        8
G-stage TLB entries                        16                        8
PMP entries                                16                        16
=========================================  ========================  ========

``NODES`` (1 to 8) and ``NODE_ID`` are parameters of the top level. A single
core uses ``NODES`` of 1 with ``o_ring_*`` connected to ``i_ring_*``.

Common widths: virtual address 64 bits, physical address 56, guest physical
address 50, ASID 16, VMID 14.

Resets
------

``i_rst_n`` is the core's reset and clears the translation state: every L1
and L2 entry, walk cache, G-stage TLB entry, fault buffer, miss queue, walk
and fence in progress. ``i_ring_rst_n`` is the cluster reset and clears the
ring stop. Both are synchronous and active low.

* While ``i_rst_n`` is low, every data and fetch request is answered as a
  miss with no fault, ``o_fence_ready`` is low, ``o_pte_req_valid`` and
  ``o_drain_req`` are low, and PTE responses are dropped. The ring stop keeps
  passing messages on and answers every INVAL and SYNC that reaches it at
  once, because the node's TLBs hold nothing. Every SYNC parked in it leaves,
  and INVALs waiting for application are dropped. A fence of this node's own
  that was on the ring when the reset came never reports done (it is the
  core's own fence, and the core is in reset with it). Its INVAL and SYNC
  still leave the ring when they come back, and the node's next broadcast
  goes on the ring only after that SYNC has come back. The return of that
  SYNC never completes the next fence.
* While ``i_ring_rst_n`` is low, ``o_ring_ready`` and ``o_ring_valid`` are
  low. A cluster reset resets every node's ring stop in the same cycle, and
  the core resets with it.
* The first cycle after either reset ends accepts requests as any other.

Data ports
----------

==============================  ===  ============================  ==========================================
Port                            Dir  Width                         Meaning
==============================  ===  ============================  ==========================================
``i_data_req_valid``            in   ``DATA_PORTS``                translation request
``i_data_req_vpn``              in   ``DATA_PORTS`` x 52           VA[63:12]
``i_data_req_store``            in   ``DATA_PORTS``                the access writes (store, SC, AMO)
``o_data_resp_hit``             out  ``DATA_PORTS``                translation found, no fault
``o_data_resp_ppn``             out  ``DATA_PORTS`` x 44           PA[55:12]
``o_data_resp_page_fault``      out  ``DATA_PORTS``                page fault (13 or 15)
``o_data_resp_access_fault``    out  ``DATA_PORTS``                access fault (5 or 7)
``o_data_resp_guest_fault``     out  ``DATA_PORTS``                guest-page fault (21 or 23)
``o_data_resp_gpa``             out  ``DATA_PORTS`` x 50           guest physical address of the fault
``o_data_resp_gpa_implicit``    out  ``DATA_PORTS``                the guest-page fault is on a PTE read
``o_data_refill``               out  1                             a data port's miss has been answered
==============================  ===  ============================  ==========================================

A request in cycle t is answered in cycle t+1 from flops, whatever the other
ports do, and there is no ready. The request's VPN must come from a flop of
the requester. An answer has at most one of hit and the three fault bits
high, and with none of them high the request missed. ``o_data_resp_ppn`` is
defined only with hit, and ``o_data_resp_gpa`` and
``o_data_resp_gpa_implicit`` only with a guest-page fault. For a fault on
the accessed page, ``o_data_resp_gpa`` holds that page's guest physical
address with bits 11:0 zero, and the requester adds the page offset. For a
fault on a VS-stage page-table read, it is the full address of the PTE.

A miss starts the work to answer it by itself. ``o_data_refill`` pulses for
one cycle when a walk or an L2 lookup that a data port waited for has ended
(the translation installed, a fault buffered, or the result dropped by a
fence), and a requester that missed tries again after a pulse in or after
the cycle of its miss answer. A request that misses again is served again,
so a requester never waits for a pulse that does not come. The pulse is
shared by every data port, so a requester may try again and miss again. An
access whose translation faults is answered with the fault when it tries
again, once (see `Fault buffer`_), and afterwards walks again.

Fetch port
----------

The fetch port has the shape of one data port without the store bit, with
``o_fetch_refill`` of its own. It checks for execute with the fetch
privilege and V (``i_priv``, ``i_virt``), and its faults are the
instruction ones (12, 1, 20).

Permission rules
----------------

A data access uses the data privilege and V (``i_data_priv``,
``i_data_virt``), which the core computes from MPRV and MPV. The answer
applies the privileged architecture's rules to the current context, so a
change of privilege, SUM or MXR takes effect without a fence:

* M-mode and S/U with satp Bare translate to PA equal to VA, checked by PMP
  only. The VA must fit the physical address (bits 63:56 zero), or the access
  takes an access fault.
* Under satp, the leaf's R, W, X and U bits are checked for the access kind
  and privilege, with SUM and MXR of mstatus. A store to a page with D clear
  is answered as a miss and walks again, and the walk faults if D is still
  clear (Svade). A PTE with A clear faults in the walk.
* With V set, the VS stage is checked with vsstatus's SUM and MXR (and MXR of
  mstatus as well), and the G stage as user accesses. A fault of the VS stage
  is a page fault and a fault of the G stage a guest-page fault. An access
  that hits an entry whose G-stage leaf fails the check, and a store that hits
  one whose G-stage leaf has D clear, is answered as a miss, because the entry
  keeps no guest physical address, and the walk delivers the fault. An L2 hit
  on such an entry walks too.
* PMP is checked on every PTE read (as an S-mode read) and on the final
  page, with 4 KiB granularity. A PMP failure on a PTE read or on the final
  page is an access fault.

Faults rank as the privileged architecture ranks them: in walk order, the
first failing step decides. A misaligned superpage, a PTE with V clear, a
reserved encoding (W without R, reserved bits 60:54, N or PBMT bits set) and
an address that is not canonical for the mode are page faults of their
stage.

Fault buffer
------------

Faults are not installed as translations. Each port keeps the fault of its
walk, tagged with the VPN, the regime, the privilege, the ASID, the VMID and
the access kind. It answers only a request that matches every tag, once.
Every change of a context input clears it. A fence or INVAL applied removes
the faults that it would remove as translations of their page, regime, ASID
and VMID, taken as not global and with the address compared at 512 GiB,
because the walk may have failed on any PTE above the page. Other faults
stay for the accesses that asked for them. A fault of a flushed wrong-path
access can therefore serve only an access that would fault the same way.

Context
-------

==================  ===  ======================  ================================================
Port                Dir  Width                   Meaning
==================  ===  ======================  ================================================
``i_priv``          in   2                       fetch privilege (0 U, 1 S, 3 M)
``i_virt``          in   1                       fetch V
``i_data_priv``     in   2                       data privilege after MPRV
``i_data_virt``     in   1                       data V after MPRV and MPV
``i_satp``          in   64                      satp
``i_vsatp``         in   64                      vsatp
``i_hgatp``         in   64                      hgatp
``i_mstatus_sum``   in   1                       mstatus.SUM
``i_mstatus_mxr``   in   1                       mstatus.MXR
``i_vsstatus_sum``  in   1                       vsstatus.SUM
``i_vsstatus_mxr``  in   1                       vsstatus.MXR
``i_pmpcfg``        in   16 x 8                  pmpcfg, one byte per entry
``i_pmpaddr``       in   16 x 54                 pmpaddr, PA[55:2]
==================  ===  ======================  ================================================

The context is registered inside the block, so a change is seen from the
next cycle on. The core changes it only with no request in flight that
depends on it, as it does for any CSR write that affects translation.
Supported modes are Bare, Sv39 and Sv48 in satp and vsatp, and Bare, Sv39x4
and Sv48x4 in hgatp. Svnapot and Svpbmt are not supported. Every entry
records its regime (M, S/U Bare, S/U under satp, VS under vsatp and hgatp,
G-stage only) and hits only in the same regime, so a change of satp or vsatp
between Bare and a translated mode, or of privilege, takes effect without a
fence. A change of a translated mode's root, ASID or VMID needs a fence, as
the privileged architecture requires.

Fences
------

=========================  ===  ==========  ================================================
Port                       Dir  Width       Meaning
=========================  ===  ==========  ================================================
``i_fence_valid``          in   1           fence request
``o_fence_ready``          out  1           the fence is accepted
``i_fence_kind``           in   2           0 SFENCE.VMA, 1 HFENCE.VVMA, 2 HFENCE.GVMA
``i_fence_addr_valid``     in   1           rs1 is not x0
``i_fence_addr``           in   64          rs1 (VA, or GPA shifted right by 2 for GVMA)
``i_fence_asid_valid``     in   1           rs2 is not x0 (SFENCE.VMA, HFENCE.VVMA)
``i_fence_asid``           in   16          ASID
``i_fence_vmid_valid``     in   1           a VMID applies
``i_fence_vmid``           in   14          VMID
``i_fence_broadcast``      in   1           apply on every node of the ring
``o_fence_done``           out  1           one-cycle pulse, the fence is complete
=========================  ===  ==========  ================================================

One fence is accepted at a time, and ``o_fence_ready`` is low from the cycle
after the acceptance through the done pulse and high again in the next cycle,
unless a remote INVAL is waiting at the node or being applied. For HFENCE.VVMA the core
gives the current hgatp VMID with ``i_fence_vmid_valid`` high, and an
SFENCE.VMA executed with V set must be sent as an HFENCE.VVMA. For
HFENCE.GVMA, ``i_fence_vmid_valid`` is high when rs2 is not x0.

The fences remove what the privileged architecture names. In addition, an
SFENCE.VMA with neither an address nor an ASID removes every entry of every
regime, because it is also the fence that follows a change of the PMP
registers. HFENCE.GVMA removes every combined entry of its VMID (or of every
VMID), whatever its address, because combined entries keep no guest physical
address.

The fence contract with the core: the core sends a fence at the ROB head once
its older stores are globally visible. When ``o_fence_done`` arrives, the
core must flush and refetch everything younger than the fence, because
younger loads, STAs and fetches may have translated with old entries before
the fence was applied. The block guarantees that a translation answered
after the done pulse reflects every page-table write that was visible when
the fence was accepted, on this node and, for a broadcast, on every node.

The block stops new misses and marks the work in flight in the cycle after
acceptance, and translations read before that are never answered after the
done pulse. A local fence is done within 300 cycles in the large build when
no other fence is queued ahead of it. A remote INVAL waiting at the node
counts as a fence ahead, and the node takes the core's fences and remote
INVALs in turn. A broadcast fence is applied on every node of the ring and is
done once every node has applied it and every other node's core has
answered its drain request. A broadcast fence on four nodes whose cores
answer the drain at once is done within 350 cycles.

Drain handshake
---------------

=================  ===  =====  ==================================================
Port               Dir  Width  Meaning
=================  ===  =====  ==================================================
``o_drain_req``    out  1      level, raised after a remote shootdown is applied
``i_drain_done``   in   1      one-cycle pulse, answers the request
=================  ===  =====  ==================================================

``o_drain_req`` rises after a remote INVAL has been applied to this node's
TLBs and stays high until the cycle after ``i_drain_done``. The core answers
once every access that this block translated before the request rose has
performed or been removed, and none of them will perform later (committed
stores drained, speculative accesses flushed). ``i_drain_done`` outside a
request is ignored. A drain may take any number of cycles, but the core must
answer it while a fence of its own is waiting for ``o_fence_done``, and must
not wait for a fence of its own to answer it: two nodes that broadcast at
the same time each wait for the other's drain. One drain request covers one
remote INVAL, and the next INVAL is applied after the answer.

Ring
----

================  ===  ========  ================================================
Port              Dir  Width     Meaning
================  ===  ========  ================================================
``i_ring_valid``  in   1         message from the previous node
``o_ring_ready``  out  1
``i_ring_msg``    in   message   kind, origin node, fence operands
``o_ring_valid``  out  1         message to the next node, from a flop
``i_ring_ready``  in   1
``o_ring_msg``    out  message
================  ===  ========  ================================================

The message is the package type ``tlb_ring_msg_t``: an INVAL carries the
origin and the fence operands, each with its valid bit, so a remote node
applies an HFENCE.VVMA to the origin's guest and not to its own. A SYNC
carries the origin only. A broadcast fence sends its INVAL and then its SYNC,
and the local application runs at the same time. Each node has at most one
broadcast of its own on the ring, so a node holds at most NODES - 1 remote
INVALs. A message that comes back to its origin leaves the ring. A node
forwards every other INVAL at once, in the order received, and queues it for
application. It holds every other SYNC off the ring until every INVAL that
reached the node before the SYNC has been applied and its drain request
answered, and then sends it on. A SYNC is therefore overtaken by later
messages, and never overtakes the INVAL of its own broadcast. The origin's
fence reports done in the cycle after its SYNC has come back and its own
application has finished, whichever is later. Local messages (the node's own
INVAL and SYNC, and SYNCs that may leave) take turns with through traffic, so
a node sends a local message after at most one forwarded one. ``o_ring_ready`` may depend on
``i_ring_valid`` and ``i_ring_msg``, never on ``i_ring_ready``, and a ring
stop holds up to three messages, so the ring never fills.

Requests meeting at the ring and the sequencer
----------------------------------------------

* A fence against a lookup, a fill or a walk. The fence stops new misses and
  marks what is in flight (see the L2 and walker cases), and the L1 compare
  runs once the L2 is idle. A remote INVAL is applied in exactly the same
  way.
* A fence against a drain. The core's fence waits while the node applies a
  remote INVAL and waits for its drain, and the node answers the core's
  fence and remote INVALs in turn. A drain request is raised only after the INVAL
  is applied, so the drain covers every access translated with the old
  entries.
* Two broadcasts on the ring. Both INVALs reach every node. A SYNC parked
  at a node waits only for the INVALs that arrived before it, so each
  broadcast is done after its own INVAL and those ahead of it have been
  applied and drained everywhere, whichever order the nodes apply them in.
* A broadcast from every node at once. Every node holds up to NODES - 1
  INVALs and parked SYNCs, applies the INVALs one at a time and sends each
  SYNC on as soon as the INVALs ahead of it are drained. The 350-cycle
  figure is for one broadcast alone.
* A node reset in mid-broadcast, at a node that is not the origin. The
  parked SYNCs leave at once and the node's queued INVALs are dropped,
  because its TLBs are empty. Broadcasts that reach it during the reset pass
  through.
* A reset of the origin in mid-broadcast. See `Resets`_: the fence never
  reports done, its messages still leave the ring at the origin, and the
  next broadcast waits for them.
* A node held in reset. Its ring stop passes every message on, so the other
  nodes' broadcasts complete.

Page-table reads
----------------

======================  ===  =====  ================================================
Port                    Dir  Width  Meaning
======================  ===  =====  ================================================
``o_pte_req_valid``     out  1      read of one PTE
``i_pte_req_ready``     in   1
``o_pte_req_addr``      out  56     physical address, 8-byte aligned
``o_pte_req_tag``       out  2      returned with the response
``i_pte_resp_valid``    in   1      response, no ready
``i_pte_resp_tag``      in   2
``i_pte_resp_data``     in   64     the PTE
``i_pte_resp_error``    in   1      the read failed (access fault)
======================  ===  =====  ================================================

Every request gets exactly one response, in any order and after any number
of cycles (at least one). At most one request per tag is outstanding. The
block never writes a PTE: A and D are checked, never set (Svade).

Page-table walks
----------------

The walker keeps up to four walks in flight in the large build and two in
the small, and each walk has at most one PTE read outstanding. The tag of a
read names the walk, so the tags in use are 0 to 3 (0 and 1 in the small
build). A walk's next read leaves at most three cycles after the response
to its previous one, as long as ``i_pte_req_ready`` is high and no other
walk is ready for the step pipeline in the same cycles. Reads of different walks leave in the order in
which their walks reach the check stage, not in the order of their
responses.

A core reset drops every walk and forgets every tag. The memory must
therefore answer every read accepted before ``i_rst_n`` falls while
``i_rst_n`` is still low, or drop it. A response after the reset to a read
from before it would be taken by a new walk that uses the same tag.

Requests meeting at an L1
-------------------------

An L1 compares, installs and clears in one cycle, and every change takes
effect at the end of that cycle. A lookup in the same cycle therefore sees
the state from before it.

* A fence apply in the cycle of a lookup. The lookup is answered from the
  entries and the fault buffer as they were before the fence, so it may hit
  a translation that the fence removes. The core flushes every access younger
  than the fence when ``o_fence_done`` arrives, so no such answer is used.
* A fill in the cycle of a fence apply. An installed translation or a
  fault that the fence names is dropped. The miss is released and the refill
  pulse is sent either way, so the requester walks again.
* A lookup in the cycle of a fill to its page. The lookup misses, because
  the entry or fault is written at the end of the cycle, and merges with the
  queued miss that the fill releases if their tags are equal. The refill
  pulse comes in the cycle of the miss answer, and the request that tries
  again hits or takes the buffered fault. A miss with no equal tag in the
  queue is queued and sent to the L2 again.
* A context change. Lookups use the new context from the first cycle in
  which it is registered. Entries are kept, since each carries its regime
  and is checked against the current privilege, SUM and MXR. The fault
  buffer answers nothing in that cycle and is cleared at its end, and a
  fault filled in that cycle is dropped. Queued misses are kept and their
  fills install entries of their own regime.

Requests meeting in the walker
------------------------------

* A fence accepted while walks are in flight. Every walk in flight and
  every result waiting for the L2 that the fence names is dropped, and its
  requesters walk again after the refill pulse. The other walks go on and
  install. A fence names a walk by the rules of the table below, applied to
  the walk's miss. A walk that waits for a PTE read keeps its tag until the
  response arrives, so the read port sees every read answered once, as
  always.
* A PTE response in the cycle in which a fence is accepted. A walk that the
  fence names is dropped, and the PTE it read is not kept in any walk cache
  or in the G-stage TLB.
* A walk that starts after a fence is accepted and before it is applied.
  It is dropped when the fence names it, because it may use walk-cache
  entries that the fence removes. Its address is compared at 512 GiB.
* A change of SUM, MXR, a translation mode or root, or a PMP register while
  walks are in flight. Every walk in flight and every walk result in the L2
  is dropped, as at a fence, and its requesters walk again under the new
  context after the refill pulse. The change clears the fault buffers, so no
  fault worked out under the old values is buffered afterwards. A change of
  privilege, V, ASID or VMID alone drops nothing, because every miss and
  fault tag holds them.
* A context change with a miss still waiting for its walk. A walk whose
  miss is of a regime that the new context no longer translates, or whose
  ASID or VMID is no longer the current one, is dropped and reads no PTE.
  The requester, if it still exists, misses again under the new context.
* A page-table write with no fence. A walk may still use a pointer to a
  table that it read before the write, as the privileged architecture
  allows. A leaf is always read again, except a G-stage leaf that allows
  the access, which may be taken from the G-stage TLB.
* A failed PTE read (``i_pte_resp_error``). The walk ends with an access
  fault, ranked where the read falls in the walk.

================================  ==============================================
Fence                             Walks named
================================  ==============================================
SFENCE.VMA, no address or ASID    Every walk.
SFENCE.VMA                        S/U satp walks of the ASID, if one is given,
                                  and of the address, if one is given.
HFENCE.VVMA                       VS walks of the VMID, further limited by the
                                  ASID and the address as for SFENCE.VMA.
HFENCE.GVMA                       Every VS and G-only walk of the VMID, or of
                                  every VMID without one, whatever the address.
================================  ==============================================

A walk is of an address when its page number equals the fence's above the
size of the leaf it can still reach. That is the level of the table it
reads next, or the level of its S or VS leaf once it has read it. A walk
that read the leaf of the fence's page before the fence is therefore always
named. The ASID of a walk is compared whether or not its leaf turns out to
be global.

Requests meeting in the L2
--------------------------

The L2 takes one lookup or walk result a cycle and answers each in its
fourth cycle. Its fills reach the L1s in that cycle and the refill pulses in
the next.

* A fence accepted while lookups or walk results are in the L2 pipeline.
  Each is marked, whatever the fence names, installs nothing in the L2, and
  is answered ``FILL_RETRY``, so its requesters are released, the refill
  pulse is sent, and they miss and walk again. A lookup that reads a
  translation before the fence is never answered with it after the fence's
  L1 compare.
* A fence accepted while walks of the L2's walk table are in flight. The
  walks that the fence names (see the walker's table) are marked, and their
  results are answered ``FILL_RETRY``. The address of a walk is compared at
  the size of its result's S or VS leaf, and at 512 GiB for a fault.
* A walk result taken by the L2 in the cycle of a fence's acceptance. It is
  marked like one already in the L2.
* A walk result that is not marked and has no fault, while a fence's stop is
  high. It waits at the walker until the stop falls, and is then installed,
  because the fence does not name it.
* A change of SUM, MXR, a mode, a root or a PMP register. The lookups,
  walk results and walks in flight in the L2 are all marked and answered
  ``FILL_RETRY``, but misses keep entering.
* A walk result that the L2 installed just before a fence was accepted. The
  L2 entry is removed by the fence's invalidation if the fence names it, and
  the fill that follows is ``FILL_RETRY``.
* Misses during a fence. No miss enters the L2 from the acceptance until the
  L2's invalidation is done. Misses wait in the L1 queues, and lookups after
  the fence see the invalidated L2.
* A miss on a page whose walk is still marked after the fence is done. The
  miss waits on that walk and is answered ``FILL_RETRY`` with it, so it walks
  again.
* Misses of several ports on one page, regime, ASID and VMID. One walk is
  made, and its fill goes to every waiting port, with the miss of the port
  that started it. A miss that arrives while the walk's result is already in
  the L2 is still answered by that fill.
* A miss that finds every walk in use. It is answered ``FILL_RETRY`` and
  tries again after the pulse, so L2 hits are still served. Each port holds
  one refused miss at a time until it comes back, and walks that end go to
  the held misses in the order in which they were held. A miss that no hold
  names takes a walk only while more walks are free than misses are held. A
  held miss therefore gets a walk by the time ``DATA_PORTS`` + 1 walks have
  ended after it was held, as long as it reaches the L2 again within 32
  cycles of a walk becoming free for it. Otherwise its hold is dropped.
  Cycles of a fence's stop are not counted.
* A store that hits an L2 entry with D clear in either stage, or an access
  that the entry's G-stage leaf refuses (MXR is not applied here). It walks
  like a miss, and the walk's entry replaces the old one.
* An address fence while the L2 holds 4 KiB pieces of a larger S or VS leaf.
  The fence sweeps the L2 and removes every piece of the leaf it names.

Forward progress
----------------

A request that misses and is sent again after every refill pulse is
answered once a walk started for its own tag runs from its start to its
fill with no fence accepted, no INVAL applied and no context input changed
meanwhile, and the request comes back before its L1 replaces the entry or
the fault. Only a fence or INVAL that names the walk counts, so fences of
other address spaces, or of other pages, let it finish. Fences that name
the walk and follow each other more closely than it lasts can keep a
request unanswered.

Every access is answered within 3,000 cycles, with contexts changed at
0.004 a cycle and PTE reads answered within 30 cycles (one in ten within
120), when fences and page-table writes are requested at up to 0.004 a
cycle each while no fence is in progress (``fences_race_at_answer_limit`` in
*Mudflat-TLB verification*). The random tests there also answer every
access at 0.03 a cycle each on one node and at 0.01 each on four nodes, in
both builds.
