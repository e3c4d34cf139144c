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
``--counterexamples`` the script also flips each protocol choice listed below
in a copy of its model and requires the counterexample that the choice
prevents. Unused fields are undefined in every state, so they do not multiply
the state count.

Channel model
-------------

The model (``model/channels.m``) contains:

- one L1 with two lines, one MSHR per line (two in all), one writeback
  buffer, a committed store buffer with one entry per line and an LR spin loop
- the L2 with a directory entry, a memory value and one transaction at a time
  per line
- a second agent that reads, writes and evicts, and that holds each grant it
  receives until its own store has used the line, as the L1 does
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
  value written to the line, and every load and LR returns it
- write order per address, through the same check, because a Writeback or
  ProbeAckData that arrived out of order would leave an older value in memory
  for the next grant to deliver
- deadlock freedom, so no state is without a successor, and from every
  reachable state the model can return to an idle state (a Rumur liveness
  property)

The L2 follows the race rules of the specification. It sends no probe for a
line between a grant and its CompAck. A probe to a line with a read outstanding
finds it Invalid and is answered ProbeAck. A Writeback leaves on C ahead of any
later ProbeAck for its line, and a probe that finds its line in the writeback
buffer waits for the Writeback and is answered ProbeAck. No read for a line is
sent while its Writeback is unacknowledged. ProbeShared on a dirty line
returns ProbeAckData and leaves the line Shared, and clean lines are evicted
silently.

We had to decide the following, and the specification must carry each rule:

- CompAck is sent when the operation that allocated the MSHR has used the line
  (a load or LR has read it, or the CSB entry has written it).
- The CSB entries use their lines in any order. Ownership requests go out for
  every closed entry, and each entry writes as soon as its own grant arrives.
- An Upgrade whose copy was invalidated gets GrantData. The L2 decides this
  from its directory, which drops the L1 when the ProbeAck to a
  ProbeInvalidate arrives.
- A shared line with an Upgrade outstanding is never evicted.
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
- write combining (a store entry carries the value it writes, chosen when it
  writes), secondary misses, and flushed loads (their CompAck is the same
  message at the same point as after a use)
- beats (each data message is one message), and the L2's own evictions
- starvation under an unfair schedule, because the liveness property asks only
  that a way back to idle exists (a grant taken away before its use, the case
  behind CompAck waiting for the use, is therefore not checked here)

The LR window is counted in abstract ticks. The window lasts two ticks, and the
spin loop must issue its next LR within one tick whenever the LR can run. While
it spins, the core issues no other loads or stores.

Controller model
----------------

The model (``model/controller.m``) advances one clock cycle per rule. It
contains one set of two ways, two lines that map to it, the tag RAM, the state
flops and one data doubleword per way, two MSHRs, one writeback buffer, one
load, one CSB entry and the controller pipeline. The L2 is an abstract
environment that serves requests in order, delivers D messages, sends probes
and lets the second agent write lines that the L1 does not hold. It follows the
L2 race rules above.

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

The arbiter takes a new operation only when the pipeline was empty at the
start of the cycle, because every operation is to the one set. Its order is
fill completion, the load's miss, a probe, the CSB entry, and the outside miss.
Fill beats write the data array outside the arbiter.

The load reads the tag RAM in E1. In E2 it compares that tag against the state
flops, reads the hit way and searches the CSB entry, and its value is decided
there. The value is checked in E3 against the value visible in E2 (the CSB
entry if it holds the doubleword, otherwise the last value written). A
controller read of the data array in the load's E2 makes the load replay.

The model checks:

- every load returns the value visible in its E2
- a tag is written only while its way is Invalid, and a line is valid in at
  most one way
- every valid way holds the last value written to its line, and an E or M way
  is listed as owned by the L2
- one line never has two MSHRs, and a probe never arrives between a grant and
  CompAck
- progress, checked by letting new work stop at any point, after which the L2
  delivers every D message and serves every request at once and the model
  must be idle within 40 cycles (the longest drain found takes 31 to 40
  cycles, and a limit of 30 fails)

Each of the covers at the end of the model must be reached. Among them are a
load holding a tag rewritten since its E1, a ProbeInvalidate meeting an
Upgrade, a probe waiting for the writeback buffer, a request waiting for the
WbAck of its line, the CSB entry waiting on the load's MSHR and the load
sleeping on the CSB entry's MSHR.

We had to decide the following, and the specification must carry each rule:

- A fill writes its tag in P2 and its state at the end of P3, so the state is
  visible in the second cycle after the tag write.
- ``i_mshr_busy`` of an MSHR falls when its fill completes, not when the MSHR
  frees. Loads and the CSB entry that wait on it retry then, and the MSHR
  frees after the allocating operation has used the line and CompAck has
  left.
- A way stays reserved until its MSHR frees, so a filled line is not a victim
  before its first use.
- The CSB head takes an MSHR only while two are free, and the oldest load while
  one is. When none may be taken, the CSB entry is answered ``CSB_WR_RETRY``
  and the load ``MISS_FULL``. When no way may be taken, the CSB entry is
  answered ``CSB_WR_RETRY`` and the load replays.
- A CSB write to a line that has an MSHR is answered ``CSB_WR_MSHR`` naming
  that MSHR, even when it is no longer busy, so the entry retries until the
  MSHR's own operation has used the line.
- A CSB write that hits is answered in P2, the cycle in which the data array
  is written.
- On channel C a Writeback goes ahead of a probe answer, and a probe to a line
  in the writeback buffer waits at the arbiter until the Writeback has left.

The model leaves out the sequencer (AMO, SC, LR and the probe window), a second
load or load pipe, load-load ordering marks, byte masks beyond whether the
store covers the loaded doubleword, bank collisions between loads, the fill of
the outside line (its way returns to Invalid at once), the second writeback
buffer, E grants to ReadShared (a read is always granted Shared), the second
beat of a Writeback, PLRU (at this size a victim is an invalid way or is named
by the outside miss) and flushes.

Counterexamples
---------------

Each row was found by the model named, with the protocol choice flipped as
``run.sh --counterexamples`` does. The last column names the test that covers
the case in the RTL, or says that it needs a part that is not built yet.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Case
     - Outcome
     - Specification change
     - Directed test
   * - Channel model, both CSBs write in age order and hold their grants
       until the write (second review, case a). The L1's CSB holds line 1
       then line 0, the agent's line 0 then line 1. The L1 is granted line 0
       and the agent line 1, and the L1's ReadUnique for line 1 waits on
       channel A.
     - Deadlock: no rule can fire.
     - CSB entries use their lines in any order once granted. CompAck still
       waits for the use.
     - Not written: needs probes and a second agent.
   * - Channel model, every LR restarts the probe window (case b). A spin
       loop on LR holds a ProbeInvalidate from the agent's store, which is the
       store that would end the loop.
     - Liveness violated: the loop never ends.
     - An LR does not restart the window while a probe for its line waits.
     - Not written: LR and probes are not built.
   * - Channel model, the L2 answers every Upgrade with a dataless Grant
       (case c). A ProbeInvalidate takes the shared copy while the Upgrade
       waits on channel A.
     - "dataless Grant after the copy was lost".
     - The L2 answers an Upgrade with GrantData when its directory no longer
       lists the L1.
     - Not written: probes are not built.
   * - Channel model, a shared line with an Upgrade outstanding may be
       evicted.
     - "dataless Grant after the copy was lost".
     - The Upgrade reserves the way of its line until the grant is written.
     - ``dv/unit/l1d::test_upgrade_from_shared`` (the way stays reserved); the probe half is not written.
   * - Controller model, the fill state is written with its tag. A load reads
       the old tag of the way in E1 and the new state in E2.
     - "load returned a stale value". The load matches the old line and
       returns the new line's data.
     - The state becomes visible in the second cycle after the tag write.
     - ``dv/unit/l1d::test_fill_against_previous_occupant`` and ``dv/top/test_directed.py::fill_against_previous_occupant``. The RTL writes tag and state on one edge but samples the state with the tag read in E1, which the model's E2 compare does not, so the two are equivalent.
   * - Controller model, ``i_mshr_busy`` stays high until the MSHR frees. A
       CSB write miss waits on its own MSHR, which waits for that write
       before it sends CompAck.
     - "no progress once new work stops".
     - ``i_mshr_busy`` falls when the fill completes.
     - ``dv/unit/l1d::test_read_unique`` and ``dv/unit/l1d::test_upgrade_from_shared`` (the CSB write completes after its own fill).

Results
-------

Measured by ``model/run.sh --counterexamples``, which ``make model`` calls, on
a host with eight hardware threads. Times are for the checker run alone, and
generating and compiling each checker takes about 20 s more.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - channels
     - 4,880,221
     - 23,988,786
     - 140 s
     - no error, every cover reached
   * - controller
     - 3,529,419
     - 49,686,956
     - 116 s
     - no error, every cover reached

All six counterexamples in the table above were found again in the same run,
each within 1 s except the LR window case, whose liveness check takes 124 s.
