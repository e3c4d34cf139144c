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

=========================  ======================================================
Signal                     Connection
=========================  ======================================================
``miss_valid/ready/miss``  Each L1's miss queue to its port of the L2 arbiter.
``fill_*``                 The L2's fill bus to every L1. An L1 takes a fill when
                           ``fill_valid`` and its bit of ``fill_ports`` are high.
``o_data_refill``          Registered from a fill whose ports include a data port,
                           so it pulses in the first cycle in which the installed
                           entry can hit.
``o_fetch_refill``         The same for the fetch port.
``walk_*``, ``done_*``     L2 miss table to the walker and back.
``fence_stop``             Shoot to the L2 (no new miss admitted).
``fence_mark``             Shoot to the L2 and the walker.
``fence_apply``, ``fence`` Shoot to every L1, the L2 and the walker. The shoot
                           unit converts the core's fence address to a page
                           number.
``l2_idle``, ``l2_done``   L2 to the shoot unit.
``bcast_*``, ``inval_*``   Shoot unit to the ring stop and back.
``o_pte_req_*``            The walker's PTE read port, straight to the top's ports.
=========================  ======================================================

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
check outside the VS and G regimes. When more than one entry matches, the
lowest index is used. Two matches agree unless the page tables changed
without a fence, because a superpage and a 4 KiB piece of it carry the same
translation, and the same page may be installed twice (for a load miss and
a store miss).

When the entries give no hit and no fault, the fault buffer is searched for
an entry whose tag (VPN, access kind, regime, privilege, ASID and VMID)
equals the request's. A match answers the fault (page, guest-page or access
fault, with the GPA for a guest-page fault) and is removed. A request with
no answer from either is a miss.

Fault buffer
~~~~~~~~~~~~

The buffer holds four tagged faults. A ``FILL_FAULT`` writes the entry of the
same tag if there is one, else the lowest free entry, else the oldest (by a
4 x 4 age matrix). Every fence apply and every context-change pulse clears
the buffer, and a clear wins over a fault written in the same cycle (the
requester then walks again). The buffer does not answer in the cycle of a
context-change pulse, because the request already sees the new context.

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

A ``FILL_INSTALL`` writes its entry into the lowest invalid entry, or, when
every entry is valid, into the entry of a round-robin victim pointer, which
then moves on by one. There is no LRU state, so a hit costs no update.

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
that the lookup selects at most one entry, that an offered miss is held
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
the fault buffer and its clearing by a context change, and the cases of
*Mudflat-TLB interface* where requests meet at an L1.
