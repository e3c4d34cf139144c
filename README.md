# Mudflat-LSU

Mudflat-LSU is an out-of-order load-store unit for a 64-bit RISC-V core under
RVWMO, written in SystemVerilog. It holds the load queue, the store queue, a
committed store buffer and a private, coherent, write-back L1 data cache with
non-blocking MSHRs, and it talks to a private L2 over five channels with
256-bit beats. Two builds come from one source.

| Build | Load pipes | LQ | SQ | L1D | MSHRs | File list |
|---|---|---|---|---|---|---|
| large | 2 | 64 | 48 | 32 KiB, 8-way | 16 | `rtl/mfl_lsu_large.f` |
| small | 1 | 16 | 12 | 16 KiB, 4-way | 4 | `rtl/mfl_lsu_small.f` |

```
                 rename           scheduler                 ROB
                   |          load | STA | STD     retire, flush, head
                   v               v     v     v          |
             +-----------+   +-----------+ +-----------+   |
             | mfl_alloc |   | load pipe | | store pipe|<--+
             +-----------+   | E0..E4 x2 | | S0..S4,STD|
                |     |      +-----------+ +-----------+
                v     v        |   |   |      |    |
         +----------+ +----------+ |   |      |    |      +------+
         | load     |<| store    |<+   |      |    +----->| DTLB |
         | queue    | | queue    |<----|------+           +------+
         +----------+ +----------+     |
               |            | drain    |
               | misses     v          |
               |      +-----------+    |
               |      | store     |    |
               |      | buffer    |    |
               |      +-----------+    |
               v            v          v
         +----------------------------------------+
         | mfl_l1d: controller, state, arrays,    |
         | MSHRs and writeback buffers            |
         +----------------------------------------+
                  | A  ^ B  | C  ^ D  | E
                  v  |      v  |      v
                             L2
```

The ports, their timing and every case where requests meet are specified in
`doc/interface.rst`, and the units, pipelines and ordering rules in
`doc/microarchitecture.rst`. The block has no software-visible registers, so
there is no register header.

## Features

- Allocation of up to four memory micro-ops a cycle, with LQ and SQ indices
  returned in the same cycle and registered free counts.
- Loads issued out of order to one or two pipes, with a wakeup at issue plus 3
  and a cancel in the same cycle, data and completion at issue plus 4.
- Store-address and store-data micro-ops that fill one SQ entry in either
  order, forwarding from the youngest older store that covers a load, and
  sleep and replay of loads that wait for a store's data or drain.
- Store-load ordering: a store that resolves its address finds younger loads
  that read stale bytes and requests a flush from the oldest.
- A store-set predictor (1,024-entry SSIT in RAM macros, 64-entry LFST) read
  at allocation and trained on ordering flushes. Loads that are known to wait
  for a store of their set are held through registered per-entry hold bits,
  so the scheduler does not spend pipe slots on them.
- Partial flush to any ROB id in one cycle, precise misaligned, page-fault and
  access-fault exceptions with tval, and DTLB-miss sleep until a refill.
- A committed store buffer of eight 64-byte write-combining entries, with up
  to two entries per line so that the drain does not stall behind a line
  being written.
- A 64-set VIPT L1 with MESI state, PLRU replacement, dirty victims written
  back through two buffers, and non-blocking MSHRs with secondary-miss merge,
  ReadShared, ReadUnique and Upgrade. The oldest load is served first.
- Probes on channel B (ProbeInvalidate and ProbeShared) against lines in the
  array, in MSHRs, in writeback buffers and under an Upgrade, answered in
  order on channel C. CompAck is held for the store-buffer head and the
  oldest load until their next attempt, so a contended line cannot starve
  them. A read may follow its line's Writeback before the WbAck.
- Load-load ordering: a probe invalidation or eviction marks executed loads
  of the line, and a marked load with an older load to the line that runs
  later is flushed, so two loads to one address never see new data and then
  old.

## Build and test

The test command, which CI runs on a clean machine through `.ci/run`:

```
make ci
```

It runs `make lint elab test` and then the mutants of the units that have a
testbench of their own (store queue, load queue, store buffer, L1).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `lint/verilator.vlt` |
| `make elab` | Yosys reads each whole build and fails on latches, loops and multiple drivers |
| `make test` | pytest over `dv/`: unit testbenches of the SQ, LQ, store buffer, store-set predictor and L1, and the top-level random, directed, probe, predictor, program and measurement tests, both builds, from random initial state with assertions on |
| `make model` | Rumur on the two protocol models in `model/` (outside CI) |
| `make coverage` | the `make test` suite again with Verilator line and branch coverage, merged per build, against 90% (outside CI) |
| `make formal` | SymbiYosys bounded proofs of SQ forwarding and exactly-once drain at four-entry queues, and Verilator runs of the same harnesses (outside CI) |
| `make mutants` | the deliberate one-line RTL faults of `mutants/table.csv` against their tests (outside CI) |
| `make synth` | synthesis with the stock OpenROAD flow on ASAP7 and a pre-placement timing check (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, cocotb 2.1 with pytest,
Rumur, SymbiYosys with Bitwuzla, gcc-riscv64-unknown-elf and qemu-user, and
OpenROAD-flow-scripts for ASAP7. Spike is not served by any package registry
the project can use, so program streams come from qemu-riscv64 (Debian package
qemu-user), whose per-instruction register log gives the same memory stream
and loaded values as Spike's commit log.

## Measured results

Figures from the runs named in the first column, on the tree as committed.
Every test of `make test` runs on both builds.

| Measurement (make target, test) | Large | Small | Target |
|---|---|---|---|
| Load-to-use on an L1 hit (`make test`, `dv/top/test_perf.py::load_to_use_hit`) | 4 cycles | 4 cycles | 4 |
| Load-to-use on a covering store forward (`make test`, `load_to_use_forward`) | 4 cycles | 4 cycles | 4 |
| Loads and stores a cycle, 10,000-op L1-hit stream with 20% aliasing (`make test`, `throughput_aliasing_stream`) | 1.48 loads, 0.76 stores | 0.99 loads | 1.8 and 0.9 (large), 0.9 (small) |
| The same stream without aliasing (reported by the same test) | 1.84 loads, 0.92 stores | 0.99 loads | none |
| Ordering flushes per 1,000 loads after 1,000 ops of recurring aliasing pairs (`make test`, `ordering_flush_rate`) | 0.0 | 0.0 | below 1 |
| Oldest-load latency with MSHR pressure and dirty victims, L2 latency 30 (`make test`, `oldest_load_latency`) | 52 cycles | 51 cycles | 54 |
| The same with probes to other lines (`make test`, `dv/top/test_top_probes.py::oldest_load_latency_with_probes`) | 52 cycles | 51 cycles | 54 |
| Oldest load whose line a younger miss has just written back, L2 latency 16 (`make test`, `oldest_load_after_writeback`) | 36 cycles | 36 cycles | 40 |
| Store-buffer drain with the second agent writing the head's line every 6 cycles (`make test`, `finding4_csb_head_line_contended`) | 63 cycles worst | 63 cycles worst | the test's bound, 102 |
| Cells and area after synthesis, ASAP7 (`make synth`) | 440,657 cells, 74,852 um2, 92 macros | not run | none |
| Worst setup and hold slack before placement, slow and fast corners, 2.5 ns, ideal clocks (`make synth`) | +91 ps setup, +19 ps hold | not run | no negative slack |
| Protocol models (`make model`) | channels: 5,113,631 states, no error, 160 s; controller: 3,498,297 states, no error, 166 s; eight counterexamples reproduced | | under 5 minutes each |
| Line and branch coverage of the RTL, all tests merged (`make coverage`) | 99.0% lines, 95.6% branches | 98.7% lines, 94.8% branches | 90% each |
| Formal proofs at four-entry queues (`make formal`) | forwarding: 5 properties, bounded to depth 13; drain exactly once: 5 properties, bounded to depth 11; covers reached; 7 min 22 s | | proofs at small sizes |
| Mutants (`make mutants`) | 30 drawn: 27 killed, 2 waived, 1 open (three earlier rows left when their lines were rewritten, three drawn in their place) | | every survivor tested, proved or waived (at most two) |

The timing figures come from the synthesized netlist without placement or
wires, so they are optimistic. The worst path runs from the flush input
through the load pipe's kill to the DTLB request output. The synthesis
figures were taken on the tree before its last two L1 changes: the split of
the controller file, which was proved equivalent, and the MSHR release fix
for the oldest load, which adds a flop per MSHR.

## Known issues

Failing tests and missed targets. The measurement tests below run in
`make test` and must still miss their target (a pass is reported as an error,
so this list stays current); any failed value check in them still fails.

- `throughput_aliasing_stream`, large build: 1.48 loads and 0.76 stores a
  cycle against 1.8 and 0.9, after two attempts (1.53 and 0.79 before the
  store-set predictor, the best figure so far). The stream draws each
  aliasing pair at random, so a load and the store it reads do not recur
  together, and a predictor indexed by PC cannot learn them: 104 ordering
  flushes remain, and their allocation stalls are the limit. Without aliasing
  the block reaches 1.84 and 0.92, and on recurring pairs the predictor
  removes every flush after warm-up (`ordering_flush_rate`).
- Layout (`make pnr`) is not set up, so there is no timing after placement
  and routing. The full design is well past the size that routes whole, so
  layout must go unit by unit or at reduced sizes.

Features not built yet:

- FENCE, AMO, LR and SC sequencing (`o_seq_cmpl_*` and `o_seq_perform_*` stay
  low, and rename must not allocate those kinds), with the barrier holds, the
  store buffer's barrier drain, the LR/SC reservation and the held CompAck of
  the sequencer. Design-review finding 10, second-review cases 2 and 3 and the
  protocol counterexample `lr_window_restart` wait for it; their tests are
  skipped with that reason.
- Coverage, formal proofs and the remaining top-level mutants in CI, the
  test plan's cover points in the coverage figures, the gate-level
  simulation of the netlist and `make pnr`. `make coverage` and
  `make formal` run outside CI, and the formal proofs are bounded.

Weaknesses found and left open:

- The coverage build leaves out `mfl_lq_age_pick.sv`, because with coverage
  counters its immediate assertion `a_second_after_first` fires at time 0
  (a deferred form fired as well). The select tree is therefore unmeasured,
  and the assertion needs a clocked form.
- Mutant M07 (the reset value of a free SQ entry's address-valid bit)
  survives. The bit is never read while the entry is free, but no
  equivalence proof has been run.
- The store-set predictor clears an LFST entry whose store a flush removes,
  so the set forgets its older surviving stores until its next store, and a
  violation that arrives during training is not learned. Both cost only
  flushes.
- A probe marks loads that took their data from the SQ as well, which is
  safe but can cost an ordering flush that was not needed.
- A held CompAck is sent 32 cycles after its fill at the latest, and the
  bound of 64 cycles on a probe's wait for `o_l2b_ready` is an estimate that
  the random tests check (longest seen: 8 cycles) but nothing proves.
- An MSHR's busy bit stays high for one cycle after the entry frees, so that
  loads refused for lack of an MSHR ask again. Waking those loads from the LQ
  would be cleaner.
- A probe's data read can still refuse the oldest load's read of the same
  data RAM for a cycle.
- If the oldest load is partly covered by the store at the SQ head while the
  store buffer is full of entries waiting for their MSHRs, it waits a whole
  L2 round trip for the drain and can miss again, past its latency bound
  (found in the review of the store-buffer change, no test yet).
- The testbench sees only through values whether a committed store reached
  the L1 exactly once, and it cannot tell which loads the predictor holds.
- The unit testbenches use models written by the same engineers as the RTL.
  The top-level model and tests were written from the specification alone.
