Mudflat-TLB microarchitecture
=============================

Mudflat-TLB gives every client port of a core an L1 TLB of its own, placed
next to the pipe it serves, and backs them with one shared L2 TLB and one
page-table walker. Shootdowns reach the other cores of the cluster over a
ring of ring stops, one per core. The block runs on one clock at 400 MHz
(2.5 ns) with synchronous active-low resets and has no clock-domain
crossings. The behaviour at the ports is specified in *Mudflat-TLB
interface*, and these notes describe how the units produce it.

Builds
------

Both builds come from one source. ``rtl/mfl_tlb_large.f`` and
``rtl/mfl_tlb_small.f`` list the same files, and the small list begins with
``+define+MFL_BUILD_SMALL``, which selects the small parameter set of
``mfl_tlb_pkg``.

==================================  =========  =========
Parameter                           Large      Small
==================================  =========  =========
Data ports                          3          2
Fetch ports                         1          1
L1 entries per port                 32         16
L1 miss queue per port              4          4
L1 fault buffer per port            4          4
L2 sets x ways, 4 KiB pages         256 x 4    128 x 4
L2 superpage entries                32         16
Walks in flight                     4          2
Walk cache entries per stage        16         8
G-stage TLB entries                 16         8
PMP entries                         16         16
==================================  =========  =========

Units
-----

=====================  ==============================================================
Unit                   Holds and does
=====================  ==============================================================
``mfl_tlb``            Instances and wiring, context and PMP registers, the
                       context-change pulse, the fill bus fan-out and the refill
                       pulses.
``mfl_tlb_l1``         One per port: flop CAM of combined translations, permission
                       and fault answer, fault buffer, miss queue, fence compare.
``mfl_tlb_l2``         Arbiter over the miss queues, set-associative 4 KiB part in
                       RAM macros, superpage CAM, miss table, invalidation.
``mfl_tlb_walk``       Walk contexts, step pipeline, walk caches
                       (``mfl_tlb_walk_cache``), G-stage TLB
                       (``mfl_tlb_walk_gtlb``), PMP checks and the superpage split
                       check (``mfl_tlb_walk_split``).
``mfl_tlb_pmp``        PMP check of one 4 KiB page, combinational.
``mfl_tlb_shoot``      Fence sequencer: stop, mark, apply and done, broadcasts and
                       the drain handshake.
``mfl_tlb_ring``       Ring stop: forwarding, injection and parked SYNCs.
``mfl_ram_1rw``        RAM wrapper shared with the LSU.
=====================  ==============================================================

Top level
---------

Port ``p`` of the L1 array serves data port ``p`` for ``p`` below
``DATA_PORTS`` and the fetch port at index ``DATA_PORTS``. The fetch L1 is
built with ``FETCH`` set, which makes it check for execute with the fetch
privilege and V, and its store input is tied low.

The context inputs are registered once at the top into a ``tlb_ctx_t``
(privileges, V bits, the MODE, ASID or VMID and root fields of satp, vsatp
and hgatp, SUM and MXR) and a ``tlb_pmp_regs_t``. Every L1 and the walker
read these flops, so a change is seen everywhere from the same cycle. In
that cycle the top also raises the context-change pulse, registered from a
compare of the inputs with the flops, so the pulse and the new values
arrive together. Any change of a context or PMP input raises it, because
the fault buffers must not answer a fault that was found under another
context.

==============================  ======================================================
Signal                          Connection
==============================  ======================================================
``miss_valid/ready/miss``       Each L1's miss queue to its port of the L2 arbiter.
``fill_*``                      The L2's fill bus to every L1. An L1 takes a fill when
                                ``fill_valid`` and its bit of ``fill_ports`` are high.
``o_data_refill``               Registered from a fill whose ports include a data port,
                                so it pulses in the first cycle in which the installed
                                entry can hit.
``o_fetch_refill``              The same for the fetch port.
``walk_*``, ``done_*``          L2 miss table to the walker and back.
``fence_stop``                  Shoot to the L2 (no new miss admitted).
``fence_mark``                  Shoot to the walker, and to the L2's mark input
                                together with ``walk_change_r``.
``ctx_change_r``                Context flops to every L1 (any field changed).
``walk_change_r``               Context flops to the walker and the L2: SUM, MXR, a
                                mode, a root or a PMP register changed.
``fence_apply``, ``fence``      Shoot to every L1, the L2 and the walker. The shoot
                                unit converts the core's fence address to a page
                                number.
``l2_idle``, ``l2_fence_done``  L2 to the shoot unit.
``bcast_*``, ``inval_*``        Shoot unit to the ring stop and back.
``o_pte_req_*``                 The walker's PTE read port, straight to the top's ports.
==============================  ======================================================

The ring stop is reset by ``i_ring_rst_n`` and takes the core reset as its
node reset. Every other unit is reset by ``i_rst_n``.

L1 TLB
------

Lookup
~~~~~~

The requester drives the VPN from a flop in cycle t, and the answer leaves
flops in cycle t+1. In cycle t the L1 derives the access from the registered
context:

===========================================  ============
Privilege and V of the access                Regime
===========================================  ============
M                                            M
S or U, V clear, satp Bare                   S/U Bare
S or U, V clear, satp Sv39 or Sv48           S/U satp
V set, vsatp Sv39 or Sv48                    VS
V set, vsatp Bare                            G only
===========================================  ============

Data ports use the data privilege and V, and the fetch port the fetch ones.
The access's ASID is that of satp or vsatp in the two translated regimes
and zero otherwise, and its VMID is hgatp's in the VS and G regimes and zero
otherwise. An entry matches when it is valid, its regime equals the
access's, its VPN equals the request's above the entry's own size, its ASID
equals the access's unless the entry is global, and its VMID equals the
access's.

Every entry is also checked against the context in the same cycle, in
parallel with the compare, so the compare only selects among finished
answers. The check of an entry gives, in this order of rank:

#. A page fault when the S or VS leaf fails the privileged architecture's
   check for the access kind and privilege (R, W, X, U, with SUM and MXR of
   mstatus, or of vsstatus in the VS regime, where mstatus.MXR also counts).
#. A miss for a store when that leaf has D clear.
#. A miss when the G-stage leaf fails the check as a user access (with
   mstatus.MXR), or for a store when it has D clear. A guest-page fault
   needs the GPA, which the entry does not keep, so the walk delivers it.
#. An access fault when the entry's PMP result denies the access kind.
#. Otherwise a hit, with the PPN taken from the entry above its size and
   from the request's VPN below.

The S/VS check is skipped in the M, S/U Bare and G regimes, and the G-stage
check outside the VS and G regimes. At most one entry matches, because an
install removes every entry that overlaps it (below), so the answer and the
PPN are an OR over the matching entry without a priority select.

When the entries give no hit and no fault, the fault buffer is searched for
an entry whose tag (VPN, access kind, regime, privilege, ASID and VMID)
equals the request's. A match answers the fault (page, guest-page or access
fault, with the GPA for a guest-page fault) and is removed. A request with
no answer from either is a miss.

Fault buffer
~~~~~~~~~~~~

The buffer holds four tagged faults. A ``FILL_FAULT`` writes the entry of the
same tag if there is one, else the lowest free entry, else the oldest (by a
4 x 4 age matrix). Every context-change pulse clears the buffer. A fence
apply removes each fault that the fence compare (see `Fence compare`_) would
remove as an entry of the fault's page, regime, ASID and VMID with
``global_map`` clear and a leaf of level 3, because the walk may have failed
on any PTE above the page. Both win over a fault written in the same cycle
(the requester then walks again). The buffer does not answer in the cycle of
a context-change pulse, because the request already sees the new context.

Miss queue
~~~~~~~~~~

The miss queue holds four misses, each with the full request tag. A miss
whose tag equals a queued one is merged, a new miss takes the lowest free
entry, and a miss that finds the queue full is not queued. The queue offers
its oldest unsent miss to the L2 (by a 4 x 4 age matrix), so an offer stays
the same until it is taken. A taken miss stays in the queue until a fill of
its 4 KiB page, regime, ASID and VMID arrives, whatever the fill's access
kind and privilege. Every fill kind releases, and a fill addressed to the
port under another miss's tag still releases it, so no miss waits on a fill
that will not come. A miss released this way is only tried again.

Install and replacement
~~~~~~~~~~~~~~~~~~~~~~~

A ``FILL_INSTALL`` first removes every entry that overlaps the new one: same
regime and VMID, equal ASIDs or either of them global, and equal page
numbers above the larger of the two sizes. Such entries could match one
request together. The new entry takes the lowest overlapping entry, else the
lowest invalid entry, else the entry of a round-robin victim pointer, which
then moves on by one. There is no LRU state, so a hit costs no update.

The overlap rule also carries the D-bit rule through. A store that hits an
entry with D clear walks, and when software has set D since, the walk's
entry replaces the old one, so the store hits on its next try. Without the
rule the old entry could keep answering as a miss forever.

Fence compare
~~~~~~~~~~~~~

In the cycle of a fence apply every entry is compared with the fence, and
the matching entries are invalid from the next cycle on. An address is
compared at the size of the entry's S or VS leaf (``leaf_level``), not at the
entry's own size, so a 4 KiB piece of a 2 MiB VS leaf is removed by a fence
on any address of that leaf.

===================  =============================================================
Fence                Removes
===================  =============================================================
SFENCE.VMA, no       Every entry of every regime.
address, no ASID
SFENCE.VMA           S/U satp entries of the address (any ASID, global included),
                     of the ASID (global excluded), or of both.
HFENCE.VVMA          VS entries of the VMID, further limited by the address and
                     the ASID as for SFENCE.VMA.
HFENCE.GVMA          Every VS and G-only entry of the VMID, or of every VMID
                     without one, whatever the address.
===================  =============================================================

A fill in the cycle of a fence apply is compared with the fence too, and a
translation that the fence names is not installed.

Assertions
~~~~~~~~~~

The L1 asserts that an answer has at most one of hit and the three faults,
that at most one entry matches a lookup, that an offered miss is held
until taken, that no two queued misses or buffered faults have equal tags,
that the oldest fault is unique when the buffer is full, and that the fetch
port never sees a store.

PMP check
---------

``mfl_tlb_pmp`` checks one 4 KiB page against the PMP registers in one
combinational step. The walker instances it for PTE addresses and for final
pages. With 4 KiB granularity (G = 10) a TOR bound is taken at its page
(pmpaddr bits 53:10) and a NAPOT region covers at least one page, so a page
never matches an entry in part.

* TOR matches a page from the previous entry's bound (zero for entry 0) up to
  its own bound.
* NAPOT matches the pages under the trailing ones of pmpaddr from bit 9 up,
  found by a prefix AND of logarithmic depth.
* NA4 cannot be selected at G = 10 and matches nothing, like OFF.
* The lowest matching entry decides. For M-mode an unlocked entry allows
  everything and a locked one gives its R, W and X bits. S and U get the
  entry's bits.
* Without a matching entry M-mode is allowed and S and U are denied.

The L1 unit testbench
---------------------

``dv/unit/tlb_l1`` runs the data and fetch L1 of each build against a cycle
model written from these rules, comparing every answer and every miss offer
in every cycle. A random test of 12,000 cycles mixes lookups, installs from
fixed page tables (superpages, split pieces, global pages, random leaf and
PMP permissions), faults, retries, fences and context changes. Directed
tests cover a fence on another address of a split 2 MiB leaf, a regime
change without a fence (M-mode to S-mode Bare, Bare to Sv39), the tags of
the fault buffer and its clearing by a context change, a store that finds D
set on its second walk, and the cases of *Mudflat-TLB interface* where
requests meet at an L1.

``dv/unit/tlb_pmp`` checks 8,000 pages under 400 random PMP settings (OFF,
TOR, NA4, NAPOT of several sizes, locked and unlocked, M and S/U) against a
model that computes each entry's byte range by the privileged architecture's
rules and asserts that no page matches in part.

Walker
------

The walker holds ``WALKS`` walk contexts (four in the large build, two in the
small). Each context keeps the miss it serves and the part of the context
that the walk needs, taken in the cycle the walk starts: the mode and root of
the S or VS stage, the mode, root and VMID of the G stage, SUM and MXR. The
contexts share one step pipeline, one response decoder, a walk cache per
stage and the G-stage TLB. The PMP registers are read when they are used,
because the core changes them only with no walk in flight that depends on
them and follows the change with an SFENCE.VMA.

==========  ===========================================================
State       Meaning
==========  ===========================================================
FREE        Takes a new walk.
READY       Waits for the lookup stage.
STEP        In the lookup or check stage.
WAIT        One PTE read queued or outstanding, tagged with the context.
DONE        The result is shown at ``o_done`` until the L2 takes it.
==========  ===========================================================

Walk start
~~~~~~~~~~

A walk is accepted into the lowest free context. In the same cycle the S or
VS walk cache is looked up with the miss's VPN, and the walk starts at the
deepest table that it finds, or at the root. The start also decides the
cases that read no PTE:

* M-mode and S/U Bare take the VA's page as the physical page, and the walk
  goes straight to the final check. A VA with bits 63:56 set is an access
  fault.
* The G-only regime takes the VA as the guest physical address. An address
  wider than the G stage's (41 bits for Sv39x4, 50 for Sv48x4) is a
  guest-page fault.
* Under satp or vsatp a VA that is not canonical for the mode is a page
  fault.

A miss that no longer fits the registered context is returned marked. This
is a miss of a regime that is no longer translated (satp or vsatp now Bare,
or vsatp no longer Bare for the G-only regime), or whose ASID or VMID is not
the current one. Such a miss comes from an access that the core flushed
before it changed the context, and walking it with the new roots would
install a translation under the old tags.

Step pipeline
~~~~~~~~~~~~~

A walk step takes two stages.

#. Lookup. A round-robin pick among the READY contexts forms the next
   address. In a nested walk a VS-stage PTE address and the final address
   are guest physical. Both are first checked against the G stage's width
   and then looked up in the G-stage TLB. A hit whose leaf allows the access
   gives the physical address (a VS-stage PTE read is checked as a load).
   On a miss, or on a hit that would deny the access, a G-stage walk starts
   in the same cycle. The G walk cache is looked up in parallel with the
   G-stage TLB, so the first G-stage PTE read leaves this stage at once.
#. Check. The PMP check of a PTE address is an S-mode read. A PTE read goes
   to the request queue, which has one entry per context and therefore never
   fills, so this stage never stalls. A final step (M-mode and Bare, and a
   final address translated by a G-stage TLB hit) checks the final page's
   PMP result for the access, with M-mode rules in the M regime, and builds
   the entry.

A response is decoded in the cycle it arrives, and the context is READY in
the next cycle. A leaf that ends the walk (an S or VS leaf without a G
stage, or the G-stage leaf of the final address) is instead checked against
PMP and built into the entry in the response cycle by a second PMP check and
split check, and the result is shown in the next cycle. A G-stage hit that
would deny the access is walked again instead of faulting, so every fault
comes from a PTE read made by this walk and a D bit that software set is
seen without a fence.

=============================================  =========
Step                                           Cycles
=============================================  =========
Walk accepted to its first PTE request         3
PTE response to the walk's next PTE request    3
Last PTE response to ``o_done_valid``          1
The same, final address by G-stage TLB hit     3
=============================================  =========

The first ``o_done_valid`` row holds for a leaf that ends the walk. A final
address translated by a G-stage TLB hit passes through the lookup and check
stages first. ``make test`` runs the walker testbench, which measures the
other figures on cold walks with a memory of fixed latency 20 and no
backpressure, so the G-stage TLB hit figure is taken from the stage count and
not measured. A cold native Sv48 walk
reads 4 PTEs in 93 cycles, and a cold Sv48 walk over Sv48x4 with 4 KiB
G-stage pages reads 24 PTEs in 553 cycles. The largest gap from a response
to the next request is 3 cycles in both, which meets the three cycles per
PTE read of the targets. Counting the start and the result as well, the
walks take 3.25 and 3.04 cycles per read beyond the latency.

PTE checks
~~~~~~~~~~

Every response is checked in walk order, and the first failure decides the
result. A failure is a page fault in the S or VS stage and a guest-page
fault in the G stage.

* A read error is an access fault.
* V clear, W without R, any of bits 60:54, PBMT or N set makes the PTE
  reserved, because Svnapot and Svpbmt are not supported.
* A pointer (R and X clear) at level 0 fails.
* A leaf fails when its PPN is not aligned to its level, when A is clear,
  when the access is a store and D is clear, and when R, W, X and U deny the
  access. The S and VS stages apply the privilege with SUM and MXR (vsstatus
  SUM and vsstatus or mstatus MXR in the VS stage). The G stage requires U,
  checks a VS-stage PTE read as a load and the final address as the access,
  with mstatus MXR.

The GPA of a guest-page fault is the accessed page's guest physical address
with bits 11:0 zero and ``gpa_implicit`` low, or the full address of the
VS-stage PTE and ``gpa_implicit`` high. A guest physical address that fails
the width check is reported in its low 50 bits, because the result carries
no more.

Result
~~~~~~

=================  ==========================================================
Entry field        Value
=================  ==========================================================
``level``          The smaller of the two stages' leaf levels, or 0 when a PMP
                   region begins or ends inside that page.
``leaf_level``     The S or VS leaf's level, the G leaf's level in the G-only
                   regime, 0 in M-mode and Bare.
``vpn``            The miss's VPN with the bits below ``level`` cleared.
``ppn``            The physical page of the 4 KiB page asked.
``global_map``     G of any S or VS PTE on the walk's path.
``s_perm``         The S or VS leaf's R, W, X, U and D, all ones without one.
``g_perm``         The G leaf's bits, all ones without a G stage.
``pmp``            The PMP result of the final 4 KiB page.
=================  ==========================================================

The split check (``mfl_tlb_walk_split``) is conservative. It splits a page
when any TOR bound lies strictly inside it, or any NAPOT region smaller than
the page lies in it, even where an entry of higher priority hides the
difference.

Walk caches and G-stage TLB
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each stage has a walk cache of ``WALK_CACHE_ENTRIES`` pointers, in flops.
An entry maps the page-number bits above a table's level to that table's
page. Its tag is the regime (S or VS), the mode, the ASID and the VMID in
the S and VS cache, and the mode and the VMID in the G cache. A lookup takes
the deepest table found. The S and VS cache also keeps the G bits seen above
the table. The VS stage's tables are guest physical pages.

The G-stage TLB holds ``GTLB_ENTRIES`` leaves, each with its VMID, guest
physical page, level, physical page and R, W, X, U and D bits. A leaf is
installed when it is valid, aligned and has U and A set, whatever the
access it was read for.

All three install from the response decoder and replace round-robin. A walk
that is marked, or whose response arrives in the cycle of a mark, installs
nothing.

Fences
~~~~~~

A mark sets the marked bit of every context in use that the fence names.
The package function ``fence_walk_levels`` gives, for a miss and a fence,
the leaf levels at which a result of the walk would be removed by the
fence, and the context compares at the level of the table that it reads
next, or at its S or VS leaf's once that is read. The compare reads the
context and fence flops and is registered in the marked bit. A marked walk
takes no further step. The ``walk_change_r`` pulse marks every walk,
because a walk takes SUM, MXR, the modes and the roots at its start, and no
miss or fault tag holds them. The top also sends that pulse to the L2's mark
input, so no result of an older walk is installed or buffered as a fault
after the fault buffers are cleared. Privilege, V, ASID and VMID are in the
tags, and a change of those alone marks nothing. A context waiting for a PTE
read keeps its tag until the response arrives, and then returns. Every marked
result leaves with ``o_done_marked`` high, and the L2 sends it as
``FILL_RETRY``. A walk accepted between a mark and its application is marked
too when the fence names it at the top level, because it may use walk-cache
entries that the fence removes.

=======================================  ================================================
Fence at apply                           Removes
=======================================  ================================================
SFENCE.VMA, no address, no ASID          Every walk cache and G-stage TLB entry.
SFENCE.VMA, ASID only                    S-stage walk cache entries of the ASID.
SFENCE.VMA or HFENCE.VVMA with address   Nothing (the walker keeps no leaves of those
                                         stages).
HFENCE.VVMA without address              VS walk cache entries of the VMID, of the ASID
                                         too when one is given.
HFENCE.GVMA                              VS walk cache entries of the VMID, G-stage TLB
                                         entries of the VMID and guest page, and without
                                         an address the G walk cache entries of the
                                         VMID. Without a VMID every VMID is meant.
=======================================  ================================================

Entries of a global mapping are removed with their ASID, which is more than
the architecture requires.

Assertions
~~~~~~~~~~

The walker asserts that a response names a context that waits for one, that
the request queue never overflows, that a result is held until it is taken,
that the check stage holds a context in STEP, that a marked walk installs
nothing, and that an entry is never larger than its S or VS leaf.

The walker testbench
~~~~~~~~~~~~~~~~~~~~

``dv/unit/tlb_walk`` runs the walker of each build against a translation
function written from the privileged architecture, over a memory of page
tables that the testbench builds. The memory answers after a random latency
of 1 to 12 cycles, out of order, with random backpressure, and with read
errors on chosen PTEs. Every result that is not marked is compared in full
(fault kind, GPA and its flag, or every entry field). The tests cover Sv39
and Sv48 with faults of every kind, VS over Sv39x4 and Sv48x4, G-only and VS
over a Bare G stage, Bare and M-mode fills with PMP (a locked entry for
M-mode, superpages split by PMP regions), marks against walks in flight with
page-table changes under each fence kind, misses of a stale context, SUM,
MXR and PMP changes with walks in flight (each of those walks must return
marked), the overhead figures above, four walks in flight, and a reset in mid-walk with a
walk in the first cycle after it. ``test_fence_scope`` marks walks waiting
for their first PTE with fences of each kind, of their own and of other
ASIDs, VMIDs and pages, and requires exactly the walks that the fence names
to return marked and the others to return checked results. A directed test
changes, for each fence kind, a pointer or G-stage leaf that the walker has cached and that the
fence must remove, and checks that walks started before the application
return marked and walks after it see the new tables.

L2 TLB
------

The L2 is shared by every port. It holds 4 KiB translations in ``SETS`` sets
of four ways, one RAM per way behind ``mfl_ram_1rw``, and superpages in a
fully associative CAM of ``SUPER_ENTRIES`` flop entries. Valid bits and a
tree PLRU per set are flops. A miss table (``mfl_tlb_l2_table``) of
``WALKS`` entries holds one walk per page with the ports that wait for it.
Each RAM row holds a whole ``tlb_entry_t`` (147 bits).

=========  ==================================================
Build      RAM of one way
=========  ==================================================
Large      ``fakeram7_256x256``, 256 sets
Small      three ``fakeram7_128x64`` side by side, 128 sets
=========  ==================================================

Lookup pipeline
~~~~~~~~~~~~~~~

The pipeline takes one op a cycle, a lookup or a walk result, and never
stalls.

=====  ===========  ==========================================================
Stage  Name         Work
=====  ===========  ==========================================================
A      Arbitrate    Pick a walk result, else a miss by round robin over the
                    ports. Drive the RAM address of the op's set and take
                    that set's valid bits.
1      Read         RAM rows arrive. Compare every way and every CAM entry.
                    A walk result of a 4 KiB page writes its way here.
2      Select       Take the RAM hit over a CAM hit, put the request's page
                    bits into a superpage's PPN, apply the store rule.
3      Fill         Drive the fill bus, or merge the miss into the table.
=====  ===========  ==========================================================

A miss offered in cycle t is filled in t+3 when it hits, and the top pulses
the refill in t+4. The L1 offers its miss in the cycle of its miss answer,
so the pulse comes by the fifth cycle (measured as four by ``make test``,
``dv/unit/tlb_l2``, on every port of both builds).

A walk result taken in cycle t fills in t+3 and pulses in t+4, so the L2
alone takes four of the three cycles that the plan allows from a walk's last
PTE response to its pulse. We tried a fill from stage 1 for walk results,
which must hold the result while a lookup is in stage 1 or 2. It cost lookup
throughput in one run of each (2,147 fills against 2,591 in 4,000 cycles of
the unit bench without fences, and 14 against 24 fences done in the top-level
``fences_race_lookups_fills_and_walks`` test), so it was not kept. This is a
known issue.

The arbiter takes nothing in these cycles:

* The cycle after it took a walk result of a 4 KiB page that is not marked,
  because that result writes the RAM in stage 1.
* While ``i_fence_stop`` is high, misses, and walk results that are
  not marked and have no fault. Such a result is out of the fence's scope
  and would install during the invalidation. Other walk results still
  enter.
* From ``i_fence_apply`` until the last compare of an invalidation.

A store that finds D clear in the S or VS leaf or in the G leaf, or an
access that the G leaf refuses (as a user access, for the access kind), is
treated as a miss and walks, as in the L1. The L2 does not know MXR, so a
load of a G-stage page that is execute-only walks even when MXR would allow
it, and the walk answers it. Superpage entries keep
the PPN of the page that was walked, and a hit puts in the low bits of the
requested page.

Install and replacement
~~~~~~~~~~~~~~~~~~~~~~~

A walk result that is not marked and has no fault is installed in stage 1:
a 4 KiB entry in its set, a larger one in the CAM. The install replaces the
entry of the same page and context if the set or the CAM holds one, so a walk
that sees D set replaces the entry with D clear instead of adding a second
one. Otherwise the first invalid way is taken, else the PLRU way. The CAM
takes its first invalid entry, else a rotating pointer. A RAM hit in stage 2
and an install update the set's PLRU.

Because the arbiter reads nothing in the install cycle, a lookup either reads
the set before the install and then finds the walk still in the table (the
table entry is released only in stage 3 of the walk result), or reads it
after the install and hits.

Miss table
~~~~~~~~~~

A lookup that misses in stage 3 merges into the entry of the same page,
regime, ASID and VMID, whatever its access, or takes a free entry, which
starts a walk with its own miss. Misses are merged on that key because the
L1 releases its misses on it. A walk result reads the waiting ports in its
stage 3 and frees the entry, and the fill goes to every waiting port with
the walk's miss. A lookup that finds no entry for it is answered
``FILL_RETRY``, so hits are still served while every walk is in use. Walk
requests go out lowest entry first, and the walk id is the entry number.

Each port has one hold: the key of its first miss that was refused, with an
age matrix over the holds and a wait counter. Free entries are kept for the
holds in age order. A miss that matches a hold may allocate while more
entries are free than there are older holds, and any other miss only while
more are free than there are holds. A hold ends when a miss of its key
merges or allocates, or when it has had an entry kept for it for 32 cycles
outside a fence's stop, since its access may have been flushed or may now
miss under another context. Without the holds, misses that arrived between
a refused miss's retries took every freed entry first.

============  ===================================================
Fill kind     When
============  ===================================================
INSTALL       An L2 hit, or a walk result without a fault.
FAULT         A walk result with a fault, with the walk's miss as
              its tag and the GPA of the walk.
RETRY         A marked lookup or walk result, or a miss that found
              the table full.
============  ===================================================

A load and a store of one page share a walk. If the walk was a load's, a
store waiting on it gets the entry and misses again in its L1 when D is
clear. If it was a store's and faulted on D, a waiting load receives the
fault tagged with the store's access, which its fault buffer never answers,
so the load walks again.

Marking
~~~~~~~

``i_fence_mark`` and ``i_ctx_change`` mark the op arbitrated in their
cycle and every op in stages 1 to 3. Each table entry keeps a marked bit per
leaf level, set from ``fence_walk_levels`` of its miss and the fence, for
entries in use and one allocated in the mark cycle. A context change sets
every bit. A walk result enters marked when ``i_done_marked`` is set or the
bit of its S or VS leaf's level is set in its entry (the top level's for a
fault, which may come from any PTE above the page). A marked lookup is
answered ``FILL_RETRY``. A marked walk result installs nothing in the L2, is sent as ``FILL_RETRY`` to every waiting port,
and frees its entry. An install is also dropped in the cycle of the mark.
A lookup after the fence that merges into a marked entry is answered
``FILL_RETRY`` with it and tries again.

``o_idle`` is high when stages 1 to 3 are empty. A walk result taken in
that cycle is in stage 1 when the fence is applied. It is marked, so it
neither writes the RAM nor disturbs the invalidation.

Invalidation
~~~~~~~~~~~~

============================================  ====================================
Fence                                         L2 work
============================================  ====================================
SFENCE.VMA without address and ASID           Every valid bit and the CAM cleared
                                              at the apply, done in the next cycle.
SFENCE.VMA or HFENCE.VVMA with an address,    One set read, compared and cleared,
no split entry counted                        done three cycles after the apply.
Any other                                     Every set that holds an entry read,
                                              one a cycle, done two cycles after
                                              the last read.
============================================  ====================================

The CAM is compared with every fence at the apply, matching the address at
the size of each entry's S or VS leaf. The match rule is the L1's. A set is
read in one cycle and its matching ways are cleared at the end of the next,
so the sweep keeps the RAM port busy every cycle. The sweep starts at the
lowest set with a valid bit and steps to the next such set above it, found
from the valid-bit flops by a prefix OR of logarithmic depth, and ends after
the highest. No install is made during an invalidation and a compare clears
only the set behind the sweep, so the sets ahead keep their valid bits until
they are read. A read that would meet a stage-1 install waits one cycle.

A split entry is a 4 KiB entry whose S or VS leaf is larger. A flop counter
counts them. It is incremented by every split install (saturating above the
number of RAM entries), set at the end of every sweep to the split
entries that the sweep left, and cleared by a fence of everything and by
reset. Evictions do not lower it, so it can only overstate, and an
overstated count costs a sweep. While it is non-zero, an address fence
sweeps, matching on the leaf size, so it finds every piece of a split
superpage.

Fill pipeline model
~~~~~~~~~~~~~~~~~~~

``model/tlb_fill.m`` checks this pipeline against fence application, one
clock cycle per rule, with two ports, two pages in one set of two ways, a
walk table of two and a walker with walks of any length. A fence names one
page or everything and follows the shootdown order (accept with stop and
mark, wait for ``o_idle``, apply, invalidate, done). Every translation
carries a ghost state: stale once a fence for its page is accepted after it
was read, dead once that fence's L1 compare has run. The model checks:

* that no dead translation is installed in the L2 or in an L1 (as an entry
  or a fault) and that none survives in the L2 past its fence's done
* that every fill answers an accepted miss of its port, and that every
  accepted miss can still get its fill from any state (a liveness property,
  with fences stopped at any point, because a hang that only a fence would
  end is still a hang)
* one valid way per page, one walk per page, and no deadlock

``make model`` runs it (704,486 states, 20 to 60 s on two threads) and the
same model with a walk table of one entry, where a miss finds the table full
(334,882 states). It leaves out the holds of refused misses, the superpage
CAM, stores and the D rule, faults of different accesses, a sweep over more
than one set, split entries, several
outstanding misses per port and the fill-bus ports beyond two.

``model/run.sh --counterexamples`` flips the rules one at a time in a copy
and requires the error that each rule prevents:

===============================================  ==============================================
Rule dropped                                     Counterexample
===============================================  ==============================================
No miss enters while the stop is high            A lookup reads an entry that the fence has
                                                 not yet cleared and fills an L1 after the
                                                 compare.
Both the walker's and the table's marks          A walk that read its PTE before the fence
                                                 installs after the compare.
Both the wait for idle and the pipeline marks    A lookup that read the L2 before the fence
                                                 fills an L1 after an early compare.
Waiting ports read in stage 3                    A lookup merges after the walk result was
                                                 arbitrated and its port is never filled.
A full table answers RETRY (stalling instead)    Stage 3 waits for a free entry, the walk
                                                 results behind it wait for the arbiter, and
                                                 the misses never get their fills.
===============================================  ==============================================

Two rules each cover the other: with the wait for idle, the pipeline marks
alone are not needed, and the table's marks cover a walker that does not
mark (and the reverse). We keep both pairs, so that each unit is safe on its
own terms. The model also decided that the mark reaches the op arbitrated in
its own cycle, because the walker's mark reaches its contexts only at the end
of that cycle, and that an invalidation read waits for a stage-1 install
instead of sharing the port.

Formal proof
~~~~~~~~~~~~

``formal/tlb_mark.sby`` (run by ``make formal``) takes the L2 with two
ports, two sets, four ways, two CAM entries and two walks, under free
misses, walk results of any content and any delay, and fences in the
shootdown order. A shadow in the L2, built from the handshakes alone,
records which results were in flight at a mark and named by it: a walk
taken before a mark and answered after it whose result the fence's
invalidation rule (``fence_removes``) would remove, applied to the walk's
miss at the result's leaf level (the top level for a fault), every walk at
a context change, a result with ``i_done_marked``, and any op in the
pipeline or arbitrated in a mark cycle. The property is that no install into
the RAM or the CAM is made for such a result or in a mark cycle, and that no
fill other than ``FILL_RETRY`` leaves for such an op. The misses and the
fences take page numbers with one free bit per level (bits 0, 9, 18 and 27)
and ASIDs and VMIDs of one free bit, which give every outcome of the fence
scope, while walk results stay free. With free values the run reached only
32 of its 40 steps in 11 minutes. It is proved by bounded model checking to
a depth of 40 cycles from reset (about five minutes), not by induction. The
same two properties are concurrent assertions in the L2
(``a_marked_never_installs``, ``a_marked_never_fills``) and run in every
simulation.

Assertions
~~~~~~~~~~

Beside the two above, the L2 asserts one granted miss at a time, no miss
while stopped, walk results only for walks sent, no install during an
invalidation, an apply only while stopped and idle, fills to at least one
port, walk results held until taken, and at most one hitting way. The table
asserts one entry per key, releases of sent walks only, no merge in the cycle
of a release, and walk requests held until taken.

The L2 unit testbench
~~~~~~~~~~~~~~~~~~~~~

``dv/unit/tlb_l2`` runs the L2 of each build with every port missing on
pages that crowd two sets, on a superpage and on a split superpage, in two
ASIDs, with a walker of random latency that reads page tables which change
between fences, and fences of every SFENCE.VMA scope in the shootdown order.
Every fill is checked against the ports' outstanding misses (exactly one
fill each) and against the page tables: no installed translation is older
than a fence whose apply has passed. Directed tests measure the L2 hit
latency on every port and check that an address fence on a split superpage
removes its pieces by a sweep. ``refused_miss_takes_next_free_walk`` fills
the walk table, has one miss refused, ends one walk and offers misses of
other pages from a second port in every cycle, and requires the freed walk
to go to the refused miss, which comes back eight cycles later. A copy of
the table without the holds fails it.

Shootdown
---------

Sequencer
~~~~~~~~~

``mfl_tlb_shoot`` runs one invalidation at a time, either a fence of its own
core or a remote INVAL from the ring stop. When both wait, they take turns,
so neither waits for more than one of the other. Every invalidation goes
through the same steps:

================  ==========================================================
State             Action
================  ==========================================================
``SEQ_MARK``      ``o_stop`` rises and ``o_mark`` pulses, one cycle after
                  acceptance. ``o_fence`` holds the operands from here to the
                  end.
``SEQ_EMPTY``     Waits for ``i_l2_idle``.
``SEQ_APPLY``     ``o_apply`` pulses: the L1 compare (which also clears the
                  fault buffers), the walk caches and the G-stage TLB, and the
                  start of the L2 invalidation.
``SEQ_L2``        Waits for ``i_l2_done``. ``o_stop`` falls after it.
``SEQ_DRAIN``     Remote INVAL only: ``o_drain_req`` is high until
                  ``i_drain_done``, which also pulses ``o_inval_done`` to the
                  ring stop.
================  ==========================================================

The core's fence operands are converted to ``tlb_fence_t`` at acceptance.
The page is VA[63:12] for SFENCE.VMA and HFENCE.VVMA. HFENCE.GVMA takes the
guest physical address shifted right by two, so its page is bits 61:10 of
the operand. An ASID is kept only for SFENCE.VMA and HFENCE.VVMA, a VMID only
for the two HFENCE kinds, and a field without its valid bit is zero.

A local fence is complete in the cycle its L2 invalidation ends. A
broadcast fence is also offered to the ring stop at acceptance, and the
sequencer runs the local steps at the same time. It is complete once both the
local steps are finished and the ring stop has reported the return of the
broadcast's SYNC. Until then the sequencer is free for remote INVALs, which
it must take, because the other nodes' SYNCs wait for them. ``o_fence_done``
pulses from a flop in the cycle after completion, because the SYNC's return
comes from that cycle's ring input. ``o_fence_ready`` stays low in the cycle
of the pulse.

A local fence takes three cycles to reach the apply when the L2 is idle,
the L2's invalidation (a sweep of up to 256 sets in the large build) and one
cycle for the done pulse. The top-level tests ``local_fence_latency`` and
``broadcast_fence_latency`` (``make test``) measure the two targets. There
is no unit testbench of the shootdown.

Ring stop
~~~~~~~~~

``mfl_tlb_ring`` is reset by ``i_ring_rst_n`` only. It holds:

===========================  ================================================
State                        Use
===========================  ================================================
Output buffer, 3 messages    ``o_ring_valid`` and ``o_ring_msg`` come from its
                             head flop.
Injection state, operands    The own broadcast's INVAL, then its SYNC.
Busy flag                    An own broadcast is on the ring. Set when the
                             broadcast is taken, cleared when its SYNC comes
                             back.
INVAL queue, NODES entries   Remote INVALs for the sequencer, in order.
In-service flag              The sequencer holds a remote INVAL.
Parked slot per origin       A valid bit and a count of the INVALs still to
                             end before the SYNC may leave.
Turn flag                    Through traffic or local messages next.
===========================  ================================================

A message that reaches its origin leaves the ring. An own INVAL is dropped
and an own SYNC clears the busy flag and pulses ``o_sync_home``. Any other
INVAL is forwarded and also queued. Any other SYNC is parked in the slot of
its origin, with a count of the INVALs queued or in service at that moment.
Every ``i_inval_done`` lowers every non-zero count, and a SYNC whose count is
zero leaves again as a local message. Because INVALs leave the queue in
order, the count is enough to tell when every INVAL received before the SYNC
has been applied and drained. The lowest origin goes first when several are
due.

Through traffic and local messages share the output buffer's single write.
After a forwarded message while a local message waited, the local one goes
next, so an injection waits behind at most one message. ``o_ring_ready``
depends on the incoming message, because a message that is parked or
removed needs no room. It never depends on ``i_ring_ready``, which would
close a loop around the ring.

A node in reset keeps its stop running: INVALs are forwarded and not queued,
SYNCs are forwarded and not parked, the queue, the in-service flag and every
count are cleared (which releases every parked SYNC), and ``o_sync_home``
stays low. The stop still removes its own INVAL and SYNC, and the busy flag
survives, so a broadcast sent after the reset waits until the SYNC of the
abandoned one has come back.

Each node has at most one broadcast on the ring, so at most 2 x NODES
messages are on the links and in the buffers. With three messages a stop the
buffers cannot all be full, so a message always finds room ahead of it
within the ring. An origin's second INVAL cannot reach a stop before its
first has ended there, so the queue holds at most NODES - 1 INVALs and never
overflows.

Ring model
~~~~~~~~~~

``model/tlb_ring.m`` holds three ring stops at message level: output buffers
of three messages, INVAL queues, parked slots with their counts, the
injection state, the busy flag and the turn flag, and for each node a
sequencer that applies its own broadcast or one remote INVAL at a time, a
drain of any length, and a core that sends broadcasts without end. Nodes 0
and 1 send broadcasts and node 2 only takes part. One node reset may come at
any time, either ending later or held for ever. Each step moves one message
or takes one action. The model checks:

* that a broadcast is done only when every node has applied its INVAL (or was
  reset since it started) and every other node's core has answered a drain
  request that rose after the application
* that no INVAL reaches a stop twice, no SYNC overtakes its INVAL, no
  broadcast starts while a message of the previous one is still on the ring,
  and no origin has two SYNCs parked
* that a parked SYNC never waits for more INVALs than are outstanding
* that an injection never waits behind two forwarded messages
* no deadlock, and a way back to no broadcast in progress from every state

It runs in about 90 seconds (360,592 states, two threads). It leaves out a
third sending node (the state space passes five minutes), fence operands,
local fences that do not broadcast, the cycle timing of the sequencer and
the ring reset. ``model/run.sh --counterexamples`` flips each rule in a copy:

===============================================  ==============================================
Rule dropped                                     Counterexample
===============================================  ==============================================
A stop in reset passes messages on               A held reset stops the ring (deadlock).
A stop in reset removes its own messages         The origin's INVAL goes round again and
                                                 reaches a stop twice.
A node reset releases parked SYNCs               A parked SYNC waits for INVALs that the reset
                                                 removed.
The busy flag lives in the ring reset            The origin's next broadcast starts while the
                                                 abandoned one is on the ring.
The drain request rises after the application    The fence is done before a drain that covers
                                                 the application.
The origin waits for its own application         The fence is done before the origin's own
                                                 invalidation.
Local messages take turns with through traffic   An injection waits behind two forwarded
                                                 messages.
The core answers a drain with its fence pending  Two nodes with broadcasts out wait on each
                                                 other's drain (deadlock).
Output buffers hold more than two messages       Buffers of one message fill the ring
                                                 (deadlock), since two origins put four
                                                 messages on a ring of three stops.
===============================================  ==============================================

Each counterexample needs a top-level test: a held node reset during
broadcasts, the origin reset in mid-broadcast followed by its next broadcast,
a node reset with a SYNC parked, a drain answered late against an access
translated before the INVAL, a broadcast sweep on the origin that ends after
its SYNC returns, an injection under steady through traffic, two nodes that
broadcast at once with drains, and broadcasts from every node at once.

Formal proof
~~~~~~~~~~~~

``formal/tlb_ring.sby`` (run by ``make formal``) takes three ring stops
joined in a ring under free broadcasts, node resets of any length and INVAL
work (application and drain) that ends one to two cycles after it is taken.
The property is that a broadcast's SYNC comes back to its origin within
NODES x (2 x NODES + 2) + (NODES - 1)\ :sup:`2` x 3 = 36 cycles of the ring
stop taking it, and that no SYNC comes back to a node without a broadcast
out.

The property is not proved for every depth. A proof of the three-stop ring
(``abc pdr``) reached its 900-second limit undecided, also with node resets
left out, and bounded runs of three stops reached about 20 steps in two
minutes, short of the 40 that their bound needs. ``make formal`` therefore
runs a bounded check (task ``bmc``, ``smtbmc`` with Yices) of two stops
with one cycle of INVAL work, whose bound is 14 cycles, to a depth of 20
cycles from reset. It finds no violation, which covers only SYNCs that
start in the first few cycles after reset, and it has not been shown to
fail on a planted fault. The ``cover`` task reaches a SYNC that comes back after more than
six cycles for every node. The same property is a concurrent assertion of
the harness (``a_sync_bound``), which ``make formal`` also runs in Verilator
on three seeds of 200,000 cycles with node resets of up to 200 cycles, about
41,800 returns a run, with no failure.

Assertions
~~~~~~~~~~

The ring stop asserts that its output is held until taken, that the queue has
room for every INVAL, one parked SYNC per origin and none of its own, own
messages only while busy, ``i_inval_done`` only with an INVAL in service, and
counts no larger than the INVALs outstanding (zero without a parked SYNC).
The sequencer asserts one fence of the core at a time, one acceptance a
cycle, stable broadcast operands until taken, stable fence operands between
the mark and the end, ``i_l2_done`` only while it waits for it, and an apply
only after the L2 was idle.
