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

RESULTS
