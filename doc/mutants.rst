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

Rows of the units with their own testbench (store queue, load queue, L1) run
against that testbench. Rows of the other units run against the top-level
random and directed tests.

Results
-------

``make mutants`` on the committed tree, large build, each row against the
test in its row:

======================  =====  ======  ========  ======
Unit                    Rows   Killed  Survived  Result
======================  =====  ======  ========  ======
store queue             3      2       1         M07 open
load queue              4      4       0
L1 (controller, state,  14     12      2         M19, M26 waived
arrays, MSHRs)
store pipe              4      4       0
store buffer            3      3       0
allocation              1      1       0
load pipe               1      1       0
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

CI runs the rows of the store queue, the load queue and the L1, whose own
testbenches pass. The other rows run only in ``make mutants`` for now.
