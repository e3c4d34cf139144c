Protocol models
===============

We model-check the L1's coherence protocol with two Murphi models in
``model/``, each at the smallest size at which its requests collide.
``make model`` runs ``model/run.sh``, which generates each checker with
``rumur --deadlock-detection stuck``, compiles it with ``gcc -O2 -mcx16`` and
runs it with a limit of 300 s. A model passes only with no error and every
cover reached. With ``--counterexamples`` the script also flips the choices
of each counterexample below in a copy of its model and requires the error
that the choice prevents. Unused fields are undefined in every state.

Channel model
-------------

``model/channels.m`` holds one L1 with two lines, one MSHR per line, one
writeback buffer, a store buffer with one entry per line and an LR spin loop,
the L2 with a directory and one transaction per line, and a second agent with
its own store buffer. Channels A to E are in-order queues of four messages,
and data has two values. A message that its state does not expect stops the
run. The model checks:

* one writer per line between the L1 and the agent
* that every copy, load, LR and grant carries the last value written, which
  also catches Writebacks out of order and reads served ahead of them
* one transaction per line (no probe between a grant and its CompAck, no
  grant while a probe for the line is unanswered)
* no deadlock, and a way back to idle from every state (a liveness property)
* that a line granted to the store-buffer head is not probed away before the
  head writes it, so the head writes after at most one grant requested as head

It leaves out SC, AMOs and the reservation check, a spin loop while stores
are buffered, younger loads, attempts that do not use the line, write
combining, secondary misses, beats and the L2's own evictions. The LR window
is two abstract ticks. The progress bound does not cover the wait for the
head's grant, younger entries or the LR.

Controller model
----------------

``model/controller.m`` advances one clock cycle per rule. It holds one set of
two ways, two lines, the tag RAM, state flops and one doubleword per way, two
MSHRs, one writeback buffer, the oldest load, the store-buffer head, the
ownership prefetch and a three-stage controller pipeline. An abstract L2
serves requests in order, delivers beats, sends probes and lets the agent
write lines the L1 lacks. A miss to a line outside the model evicts a named
way, which makes dirty victims and WbAcks occur. A store address may resolve
and ask for ownership of either line at the lowest arbiter priority. The
prefetch's MSHR has no requester, and the load and the CSB entry meet it as
they meet any MSHR. The arbiter takes the load's miss first and fills next,
and from the first beat of the grant that the load sleeps on until its fill,
the set takes only the load and fills.

``run.sh`` checks the model twice. The first run, as written, has no
prefetch. The second sets ``PREFETCH_SCOPE``, which adds the prefetch and
leaves out the agent's writes, stores that do not cover the loaded
doubleword and stalls of channel C, so that each run stays within a few
million states. A prefetch starts in a cycle in which the pipeline is empty,
the CSB entry is empty (its store reaches the CSB later) and no probe is
offered or being answered, and a prefetch that would only be dropped for
lack of an MSHR is left out. The load, the CSB entry, probes, victims and
the L2 then interleave with it freely. The model checks:

* that every load returns the value visible in its E2, and every probe answer
  leaves the L2 with the last value written
* that a tag is written only while its way is Invalid, and a line is valid in
  at most one way
* that valid ways hold the last value, and E and M ways are listed as owned
* one MSHR per line, no request for a line whose grant owes its CompAck, and
  the transaction rules above
* progress: once new work stops and the L2 answers at once, the model is idle
  within 50 cycles. The drain runs as one step of the rule that stops new
  work, so its cycles add no states, and every state it passes through is
  also reached and checked by the cycle rule.

It leaves out the sequencer, a second load or pipe, younger loads and CSB
entries, the open CSB state, reads before the WbAck, load-load marks, byte
masks beyond covering the loaded doubleword, bank collisions, the second
writeback buffer and beat (so also the oldest load's miss reading another
MSHR's unread victim), Exclusive grants to ReadShared, PLRU and flushes.
For the prefetch it leaves out the queue, because a request that waits there
is the same as one made later, and a request that cannot enter at once is
dropped. With two MSHRs the prefetch takes one only while both are free, the
model's form of the RTL's rule that it leaves the MSHRs kept for the oldest
load and the CSB, so a prefetch's MSHR meets the load's but never the CSB's.
The counterexample ``prefetch_upgrade_owed`` lets it take any free MSHR.

Decisions
---------

The models forced these rules, which *Mudflat-LSU interface* and
*Mudflat-LSU microarchitecture* carry:

* CompAck is held after the next attempt for the store-buffer head, the
  oldest load and atomics, chosen at allocation, and sent at fill completion
  for every other grant.
* Store-buffer entries use their lines in any order.
* An Upgrade whose copy was invalidated gets GrantData, decided by the L2's
  directory, and a Shared line with an Upgrade outstanding is never evicted.
* A read may leave once its line's Writeback has left, before the WbAck, and
  the L2 processes that Writeback first.
* An LR opens no window while a probe for its line waits.
* A ProbeAck to a ProbeShared may leave a stale sharer in the directory.
* The new state is visible in the second cycle after the tag write.
* An MSHR's busy bit falls at fill completion, not when it frees, and a way
  stays reserved until its MSHR frees.
* The head takes an MSHR only while two are free and the oldest load while
  one is. A write to a line with an MSHR waits on that MSHR.
* A probe to a line in the writeback buffer waits until the Writeback has
  left, and a Writeback goes ahead of a probe answer on C.
* A prefetch's grant is acknowledged at fill completion, because no attempt
  follows it, unless the oldest load joined it before the fill.
* A prefetch sends no Upgrade for a Shared line whose grant still owes its
  CompAck, and merges into a busy MSHR of its line.

Counterexamples
---------------

Each row is found by the model named with the listed choices flipped, and its
directed test carries its name.

.. list-table::
   :header-rows: 1
   :widths: 18 34 24 24

   * - Name
     - Case (model, flipped choices)
     - Error
     - Directed test
   * - ``opposite_csb_order``
     - Channels, ``CSB_IN_ORDER`` and ``HOLD_ACK_FOR_ALL``: both store
       buffers write in age order and hold every grant, two lines in opposite
       order.
     - deadlock
     - ``dv/top/test_top_probes.py::opposite_csb_order``
   * - ``head_grant_probed``
     - Channels, ``HOLD_ACK_FOR_HEAD`` cleared: the head's grant is
       acknowledged on arrival and probed away before the write.
     - a probe took the line granted to the CSB head
     - ``dv/top/test_top_probes.py::head_grant_probed``
   * - ``read_passes_writeback``
     - Channels, ``WB_BEFORE_LATER_READ`` cleared: the L2 serves a read while
       the line's Writeback is on C.
     - grant carries a stale value
     - ``dv/top/test_top_probes.py::read_passes_writeback``
   * - ``lr_window_restart``
     - Channels, ``LR_YIELDS_TO_PROBE`` cleared: an LR spin loop holds off the
       probe of the store that would end it.
     - liveness
     - ``dv/top/test_top_probes.py::lr_window_restart``
   * - ``upgrade_dataless_after_loss``
     - Channels, ``UPGRADE_DATA_IF_LOST`` cleared: a ProbeInvalidate takes the
       copy while the Upgrade waits on A.
     - dataless Grant after the copy was lost
     - ``dv/top/test_top_probes.py::upgrade_dataless_after_loss``
   * - ``upgrade_way_evicted``
     - Channels, ``UPGRADE_RESERVES_WAY`` cleared: a Shared line with an
       Upgrade out is evicted.
     - dataless Grant after the copy was lost
     - ``dv/top/test_top_probes.py::upgrade_way_evicted``
   * - ``state_with_tag``
     - Controller, ``STATE_AFTER_TAG`` set to 1: a load reads the old tag in
       E1 and the new state in E2.
     - load returned a stale value
     - ``dv/unit/l1d::test_fill_against_previous_occupant``,
       ``dv/top/test_directed.py::fill_against_previous_occupant``. The RTL
       samples the state with the tag in E1, which is equivalent.
   * - ``busy_until_free``
     - Controller, ``BUSY_UNTIL_FILL`` cleared: a store-buffer write waits on
       its own MSHR, which waits for that write.
     - no progress once new work stops
     - ``dv/unit/l1d::test_read_unique``,
       ``dv/unit/l1d::test_upgrade_from_shared``
   * - ``prefetch_ack_held``
     - Controller, ``PREFETCH_ACK_AT_FILL`` cleared: a prefetch's grant waits
       for an attempt that no requester makes, and its MSHR and way are held.
     - no progress once new work stops
     - ``dv/unit/l1d::test_prefetch_compack_at_fill``
   * - ``prefetch_upgrade_owed``
     - Controller, ``PREFETCH_CHECKS_OWED`` cleared and ``PREFETCH_FREE``
       set to 1: a prefetch finds the load's Shared line, whose held CompAck
       is still owed, and opens an Upgrade for it.
     - request for a line whose grant is not acknowledged, or one MSHR per
       line
     - ``dv/unit/l1d::test_prefetch_owed_line``

Results
-------

The channel model is unchanged since its last run, by ``model/run.sh
--counterexamples`` (``make model`` runs it without the flag) on eight
hardware threads shared with other jobs. The two controller runs below are
of the model with the arbiter order and set reservation of the current RTL,
run with the commands of ``run.sh`` on two threads of a machine shared with
other jobs. Times are for the checker alone, and building each takes about
15 s more.

==========================  =========  ===========  =====  =========  ==============================
Model                       States     Rules fired  Time   Threads    Result
==========================  =========  ===========  =====  =========  ==============================
channels                    5,113,631  25,877,975   160 s  8          no error, every cover reached
controller                  1,075,802  30,457,236   275 s  2          no error, every cover reached
controller, prefetch scope  3,164,983  61,546,112   387 s  2          no error, every cover reached
==========================  =========  ===========  =====  =========  ==============================

On two threads the controller model as written meets the limit of 300 s and
the prefetch scope does not. ``make model`` runs them on every hardware
thread, where they were not timed. With the current model,
``prefetch_ack_held`` and ``busy_until_free`` were found in under 1 s and
``state_with_tag`` in 61 s, each on one thread. ``prefetch_upgrade_owed``
was not run again since the arbiter change, and was last found after
2,193,583 states in 517 s. The six channel counterexamples were last found
in the run before the prefetch, each within 1 s except
``lr_window_restart``, whose liveness check took 198 s.
