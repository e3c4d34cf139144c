Mutants
=======

The rows of ``mutants/table.csv`` are deliberate test bugs. Each is a one-line
fault in the RTL that ``scripts/mutants.py run`` applies to a copy of
``rtl/``, never to the product, before it runs the test named in the row. A
test failure or a testbench watchdog is a kill. A build error or a wall-clock
time-out is not.

The lines were drawn once with ``shuf`` (seed 20261220) across the unit files,
15 in control logic and 15 elsewhere, by ``scripts/mutants.py draw``, and the
fault of each line is the first operator of a fixed list that applies to it.
The table was committed before any run. A row leaves it only when its mutant
does not build or its line is gone, and later draws only add rows.

Three rows have left the table because their lines are gone: M13 (the
tie-off of ``o_l2b_ready``, removed when probes were built), and M09 and M25
(two compares of the LQ's store search, rewritten when the ordering checks
moved into their own modules). One row was drawn in the place of each, M31,
M32 and M33 with seeds 20261221, 20261222 and 20261223, over the unit files
of the time, including the new ones. Row M02 moved with its line into the
controller file when the L1 was split.

Two more rows left when the atomics were built: M02 (the oldest load's pick at
the controller's arbiter, rewritten for the atomic's place in the priority
order) and M17 (the E1 lookup enable of the load pipe, rewritten when the pipe
requests stopped depending on the same cycle's flush). M34 (control) and M35
(data) were drawn in their place with seed 20261224, over the unit files of
the time, which now include the sequencer and the AMO ALU.

Rows of the units with their own testbench (store queue, load queue, store
buffer, L1) run against that testbench. Rows of the other units run against
the top-level random and directed tests. The store buffer's rows moved to its
own testbench when it was written, and each is killed there (M04 by the
testbench's cycle watchdog, because the fault stops the buffer from freeing
an entry).

Results
-------

``make mutants`` inside ``make ci`` on a clean clone, large build, each row
against the test in its row:

======================  =====  ======  ========  ======
Unit                    Rows   Killed  Survived  Result
======================  =====  ======  ========  ======
store queue             5      4       1         M07 open
load queue              3      3       0
L1 (controller, state,  14     12      2         M19, M26 waived
arrays, MSHRs)
store pipe              4      4       0
store buffer            3      3       0
allocation              1      1       0
======================  =====  ======  ========  ======

The survivors are recorded in the table's last column, which the run compares
against, so a new survivor, or a recorded one that is now killed, fails it:

* M19 (PLRU reset value) is waived. It changes only which valid way is
  evicted, and no rule of the specification fixes that choice.
* M26 (``>`` for ``>=`` in the age compare of the data-read grant) is waived.
  Two live loads never share an LQ index, so the two compares agree on every
  reachable input.
* M07 (reset value of a free SQ entry's address-valid bit) is open. The bit is
  never read while its entry is free, but no equivalence proof has been run,
  so it is listed in the README's known issues.

CI runs every row. The store-set predictor, the sequencer and the load pipe
have no row, because no draw has landed on their lines.
