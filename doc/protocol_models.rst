Protocol models
===============

We model-check the coherence protocol of the L1 with two Murphi models in
``model/``, checked with Rumur. The channel model covers the messages between
the L1, the L2 and a second agent. The controller model covers the L1
controller pipeline cycle by cycle, with its tables, in one set. Each model is
kept at the smallest size at which the requests in question collide, and each
must finish within five minutes.

``make model`` runs ``model/run.sh``. For each model it generates the checker
with ``rumur --deadlock-detection stuck``, compiles it with
``gcc -O2 -mcx16`` and runs it with a limit of 300 s. A model passes only if
the checker reports no error, which includes every cover being reached. A run
over the limit, a build failure or a missed cover fails. With
``--counterexamples`` the script also flips the protocol choices of each
counterexample below in a copy of its model and requires the error that the
choice prevents. Unused fields are undefined in every state, so they do not
multiply the state count.

Channel model
-------------

The model (``model/channels.m``) contains:

- one L1 with two lines, one MSHR per line (two in all), one writeback
  buffer, a committed store buffer with one entry per line and an LR spin loop
- the L2 with a directory entry, a memory value and one transaction at a time
  per line
- a second agent that reads, writes and evicts, with a store buffer of its own
  that follows the same CompAck rule as the L1
- channels A to E as in-order queues of four messages, which the L2 and the L1
  drain independently (D and E never hold more than four messages, so they
  never block)
- a data domain of two values, and the last value written to each line in the
  global order

Every message is checked against the state it arrives in, and one that the
state does not expect stops the run. The model checks:

- one writer per line, so while the L1 holds a line E or M the second agent
  has no copy, and while the agent holds it for writing the L1 has none
- data values, so every copy of a line, in the L1 or the agent, holds the last
  value written to the line, every load and LR returns it, and every grant
  that the L2 sends carries it
- write order per address, through the same checks, because a Writeback or
  ProbeAckData that arrived out of order, or a read served ahead of a
  Writeback, would leave an older value in memory for the next grant
- one transaction per line, so the L1 stops the run on a probe between a
  grant and its CompAck, and on a grant while a probe for its line is
  unanswered (from B until the L2 has taken the answer)
- deadlock freedom, so no state is without a successor, and from every
  reachable state the model can return to an idle state (a Rumur liveness
  property)
- progress of the store-buffer head, with a bound of one grant (below)

The L2 follows the race rules of the specification. It sends no probe for a
line between a grant and its CompAck, and it takes no request for a line
while a probe for it is unanswered. A probe to a line with a read outstanding
finds it Invalid and is answered ProbeAck. A Writeback leaves on C ahead of
any later ProbeAck for its line, and a probe that finds its line in the
writeback buffer waits for the Writeback and is answered ProbeAck. A read for
a line goes out once the line's Writeback has left the writeback buffer, and
the L2 takes no request for a line while a Writeback for it is still on C.
ProbeShared on a dirty line returns ProbeAckData and leaves the line Shared,
and clean lines are evicted silently.

CompAck and progress
~~~~~~~~~~~~~~~~~~~~

Each MSHR records when it is allocated whether its requester is the CSB head
(the oldest entry). A grant for the CSB head, for an LR or for a load is
acknowledged after the requester's next attempt on the line, and a grant for
any other CSB entry is acknowledged as soon as it arrives. The second agent
holds a grant only for its own oldest entry, decided when the grant arrives.
Together they make the two-core case of the second review, in which each
store buffer can hold the two lines in the opposite order to the other. Each
side then holds only the grant that its head will use next.

The liveness property shows that the mixed rule has no deadlock. It does not
show that an operation finishes under every schedule, because it asks only
that a way back to idle exists. Starvation of the CSB head by a second agent
that keeps writing its line is checked separately, as a bound. A line granted
for the CSB head must not be taken by a probe before the head has written it,
and the run stops with "a probe took the line granted to the CSB head" if it
is. A head that loses a line granted to it as a younger entry asks again as
head, so it writes after at most one grant requested as head, however often
the agent takes the line. The bound does not cover the wait for that grant,
because the model's L2 serves the second agent ahead of a waiting request as
often as the schedule allows, nor younger entries, which may lose their line
any number of times before they become the head, nor the LR, whose progress
is checked only by the liveness property.

Decisions
~~~~~~~~~

We had to decide the following, and the specification must carry each rule:

- CompAck is held for the requesters named above and sent at once for the
  others, with the choice made at allocation. A held CompAck is sent after the
  requester's next attempt, so that a second agent that writes the line in
  every gap cannot take it from the CSB head before the head has written it.
- The CSB entries use their lines in any order. Ownership requests go out for
  every closed entry, and each entry writes as soon as its own grant arrives.
- An Upgrade whose copy was invalidated gets GrantData. The L2 decides this
  from its directory, which drops the L1 when the ProbeAck to a
  ProbeInvalidate arrives. The copy may be lost before or after the Upgrade
  leaves on A.
- A shared line with an Upgrade outstanding is never evicted.
- A read for a line may leave once the line's Writeback has left the
  writeback buffer, before the WbAck. The L2 processes that Writeback before
  the read, so its WbAck reaches the L1 ahead of the read's grant, and a line
  is never written back twice before its first WbAck.
- An LR does not restart the probe window while a probe for its line waits at
  the L1. A spin loop therefore lets the waiting probe in when the window
  expires.
- A ProbeAck to a ProbeShared leaves the L1 listed as a sharer even if it had
  dropped the line silently. The stale entry costs one more probe later.
- The L2 takes a request only when its line has no transaction open, and a
  request for a busy line holds channel A behind it.

The model leaves out:

- SC, AMOs and the reservation that SC checks (the LR window closes when the
  spin loop ends)
- a spin loop that starts while the CSB holds stores, because the model would
  then run past its time limit (while it spins, the core issues no other loads
  or stores)
- younger loads, so every load holds its grant as the oldest load does (a
  younger load whose line is taken after its CompAck misses again, which is
  a new load in the model)
- attempts that do not use the line, such as a CSB write answered
  ``CSB_WR_RETRY`` or a flushed load, whose CompAck is the same message at the
  same point as after a use
- write combining (a store entry carries the value it writes, chosen when it
  writes) and secondary misses
- beats (each data message is one message, so a Writeback has left when it
  is on C), and the L2's own evictions

The LR window is counted in abstract ticks. The window lasts two ticks, and the
spin loop must issue its next LR within one tick whenever the LR can run.

Controller model
----------------

The model (``model/controller.m``) advances one clock cycle per rule. It
contains one set of two ways, two lines that map to it, the tag RAM, the state
flops and one data doubleword per way, two MSHRs, one writeback buffer, one
load, one CSB entry and the controller pipeline. The load is the oldest
unfinished load and the CSB entry is the head, so every grant in the model is
held until its requester's next attempt. The L2 is an abstract environment
that serves requests in order, delivers D messages, sends probes and lets the
second agent write lines that the L1 does not hold. It keeps one transaction
per line, as above.

In each cycle the load may issue, and at most one other event happens: a store
enters the empty CSB entry (covering the doubleword that the load reads, or
other bytes of the line), a miss to a line outside the model evicts a named
valid way, channel C is not ready, the L2 serves the oldest request, delivers
the next D message (one beat), or sends a probe, or the second agent writes.
With two lines in two ways a load or CSB miss always finds an invalid way, so
the outside miss is what makes dirty victims, writebacks and WbAcks occur.

.. list-table:: Controller pipeline in the model
   :header-rows: 1

   * - Stage
     - Work
   * - P1
     - Operation selected by the arbiter. Tag read.
   * - P2
     - Tag and state compare, MSHR search and allocation with eviction, data
       array read (victim, probe data) or write (CSB entry), state flop
       writes, fill tag write, answer to the CSB entry or the load.
   * - P3
     - Victim data to the writeback buffer, probe answer on C, fill state
       write.

The arbiter takes a new operation only when the pipeline was empty at the start
of the cycle, because every operation is to the one set, and probes enter under
the same rule. The arbiter's order is fill completion, the load's miss, a
probe, the CSB entry, and the outside miss. Fill beats write the data array
outside the arbiter.

The load reads the tag RAM in E1. In E2 it compares that tag against the state
flops, reads the hit way and searches the CSB entry, and its value is decided
there. The value is checked in E3 against the value visible in E2 (the CSB
entry if it holds the doubleword, otherwise the last value written). A
controller read of the data array in the load's E2 makes the load replay.

The model checks:

- every load returns the value visible in its E2, and every probe answer
  leaves the L2 with the last value written
- a tag is written only while its way is Invalid, and a line is valid in at
  most one way
- every valid way holds the last value written to its line, and an E or M way
  is listed as owned by the L2
- one line never has two MSHRs, a probe never arrives between a grant and
  CompAck, and no grant arrives while a probe for its line is unanswered
- progress, checked by letting new work stop at any point, after which the L2
  delivers every D message and serves every request at once and the model
  must be idle within 40 cycles (the longest drain found takes 31 to 40
  cycles, and a limit of 30 fails)

Each of the covers at the end of the model must be reached. Among them are a
load holding a tag rewritten since its E1, a ProbeInvalidate meeting an
Upgrade and the Upgrade then filled with data, a probe waiting for the
writeback buffer, a request waiting for the WbAck of its line, the CSB entry
waiting on the load's MSHR, the load sleeping on the CSB entry's MSHR, a probe
taking dirty data from the line of the waiting CSB entry, and the load's grant
acknowledged after a replay that did not use it.

We had to decide the following, and the specification must carry each rule:

- A fill writes its tag in P2 and its state at the end of P3, so the state is
  visible in the second cycle after the tag write.
- ``i_mshr_busy`` of an MSHR falls when its fill completes, not when the MSHR
  frees. Loads and the CSB entry that wait on it retry then, and the MSHR
  frees once its requester has made its next attempt and CompAck has left.
- The requester's attempt counts whatever its outcome. For the CSB entry it
  is the controller's answer to its next write of the line. For the load it
  is its next E2 (a hit, a forward from the CSB entry, a replay or a miss).
- A way stays reserved until its MSHR frees, so a filled line is not a victim
  before its first use.
- The CSB head takes an MSHR only while two are free, and the oldest load while
  one is. When none may be taken, the CSB entry is answered ``CSB_WR_RETRY``
  and the load ``MISS_FULL``. When no way may be taken, the CSB entry is
  answered ``CSB_WR_RETRY`` and the load replays.
- A CSB write to a line that has an MSHR is answered ``CSB_WR_MSHR`` naming
  that MSHR, even when it is no longer busy, so the entry retries until the
  MSHR's own requester has made its attempt.
- A CSB write that hits is answered in P2, the cycle in which the data array
  is written.
- A probe that takes the line of the CSB entry does not remove the entry. Its
  next write misses and asks for ownership again. A write answered before the
  probe entered the pipeline is in the probe's data.
- A ProbeInvalidate to a line with an Upgrade outstanding invalidates the
  reserved way, and the Upgrade's GrantData fills that way.
- On channel C a Writeback goes ahead of a probe answer, and a probe to a line
  in the writeback buffer waits at the arbiter until the Writeback has left.

The model leaves out the sequencer (AMO, SC, LR and the probe window), a second
load or load pipe, younger loads and younger CSB entries (and with them the
CompAck at fill completion), the CSB entry's open state (it holds one store and
never merges another, so the closing of an entry by a probe is not modelled), a
read sent before the WbAck of its line (the request still waits for it), load-
load ordering marks, byte masks beyond whether the store covers the loaded
doubleword, bank collisions between loads, the fill of the outside line (its
way returns to Invalid at once), the second writeback buffer, E grants to
ReadShared (a read is always granted Shared), the second beat of a Writeback,
PLRU (at this size a victim is an invalid way or is named by the outside miss)
and flushes.

Counterexamples
---------------

Each row was found by the model named, with the protocol choices flipped as
``run.sh --counterexamples`` does, and its name is the one that its directed
test carries. The last column names the tests aimed at the case in the RTL.
The state of each test in the current tree is given in the README's results
and known issues.

.. list-table::
   :header-rows: 1
   :widths: 16 28 20 20 16

   * - Name
     - Case (model, flipped choices)
     - Outcome
     - Specification change
     - Directed test
   * - ``opposite_csb_order``
     - Channels, ``CSB_IN_ORDER`` and ``HOLD_ACK_FOR_ALL``. Both store
       buffers write in age order and hold every grant until the write, with
       two lines in opposite order (second review, case 1).
     - Deadlock: no rule can fire.
     - CSB entries use their lines in any order, and only the head's grant is
       held.
     - ``dv/top/test_top_probes.py::opposite_csb_order``
   * - ``head_grant_probed``
     - Channels, ``HOLD_ACK_FOR_HEAD`` cleared. The CSB head's ReadUnique is
       granted and acknowledged on arrival, and the ProbeShared for the
       agent's read takes write permission before the head writes.
     - "a probe took the line granted to the CSB head". Nothing stops the
       agent from doing the same after every later grant.
     - The CSB head, the LR and the oldest load send CompAck after their next
       attempt.
     - ``dv/top/test_top_probes.py::head_grant_probed``
   * - ``read_passes_writeback``
     - Channels, ``WB_BEFORE_LATER_READ`` cleared. The L1 writes a line,
       evicts it and reads it again, and the L2 serves the read while the
       Writeback is still on C.
     - "grant carries a stale value".
     - The L2 processes a Writeback before any later request for its line.
     - ``dv/top/test_top_probes.py::read_passes_writeback``
   * - ``lr_window_restart``
     - Channels, ``LR_YIELDS_TO_PROBE`` cleared. A spin loop on LR holds a
       ProbeInvalidate from the agent's store, which is the store that would
       end the loop.
     - Liveness violated: the loop never ends.
     - An LR does not restart the window while a probe for its line waits.
     - ``dv/top/test_top_probes.py::lr_window_restart``, skipped while LR
       is not built
   * - ``upgrade_dataless_after_loss``
     - Channels, ``UPGRADE_DATA_IF_LOST`` cleared. A ProbeInvalidate takes
       the shared copy while the Upgrade waits on channel A.
     - "dataless Grant after the copy was lost".
     - The L2 answers an Upgrade with GrantData when its directory no longer
       lists the L1.
     - ``dv/top/test_top_probes.py::upgrade_dataless_after_loss``
   * - ``upgrade_way_evicted``
     - Channels, ``UPGRADE_RESERVES_WAY`` cleared. A shared line with an
       Upgrade outstanding is evicted.
     - "dataless Grant after the copy was lost".
     - The Upgrade reserves the way of its line until the grant is written.
     - ``dv/top/test_top_probes.py::upgrade_way_evicted`` and
       ``dv/unit/l1d::test_upgrade_from_shared`` (the way stays reserved)
   * - ``state_with_tag``
     - Controller, ``STATE_AFTER_TAG`` set to 1. A load reads the old tag of
       the way in E1 and the new state in E2.
     - "load returned a stale value". The load matches the old line and
       returns the new line's data.
     - The state becomes visible in the second cycle after the tag write.
     - ``dv/unit/l1d::test_fill_against_previous_occupant`` and
       ``dv/top/test_directed.py::fill_against_previous_occupant``. The RTL
       writes tag and state on one edge but samples the state with the tag
       read in E1, which the model's E2 compare does not, so the two are
       equivalent.
   * - ``busy_until_free``
     - Controller, ``BUSY_UNTIL_FILL`` cleared. A CSB write miss waits on its
       own MSHR, which waits for that write before it sends CompAck.
     - "no progress once new work stops".
     - ``i_mshr_busy`` falls when the fill completes.
     - ``dv/unit/l1d::test_read_unique`` and
       ``dv/unit/l1d::test_upgrade_from_shared`` (the CSB write completes
       after its own fill).

Results
-------

Measured by ``model/run.sh --counterexamples`` (``make model`` runs the same
script without the flag) on a host with eight hardware threads, shared with
other jobs at a load average of 8 to 16. Times are for the checker run alone.
Generating and compiling each checker takes about 15 s of processor time more.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - channels
     - 5,113,631
     - 25,877,975
     - 160 s
     - no error, every cover reached
   * - controller
     - 3,498,297
     - 49,261,072
     - 166 s
     - no error, every cover reached

All eight counterexamples in the table above were found again in the same
run, each within 1 s except ``lr_window_restart``, whose liveness check takes
198 s. The channel model with the mixed CompAck rule and ``CSB_IN_ORDER`` set
was also run once by hand and found no error (5,113,255 states, 191 s), so
either of the two rules of ``opposite_csb_order`` alone removes its deadlock.
Without the limit on the spin loop the channel model has 9,018,309 states.
Exploring them took 162 s without the liveness check, which takes longer than
the exploration in the runs above.
