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
- Partial flush to any ROB id in one cycle, precise misaligned, page-fault and
  access-fault exceptions with tval, and DTLB-miss sleep until a refill.
- A committed store buffer of eight 64-byte write-combining entries.
- A 64-set VIPT L1 with MESI state, PLRU replacement, dirty victims written
  back through two buffers, and non-blocking MSHRs with secondary-miss merge,
  ReadShared, ReadUnique and Upgrade. The oldest load is served first, so its
  miss completes within the L2 latency plus 24 cycles.

## Build and test

The test command, which CI runs on a clean machine through `.ci/run`:

```
make ci
```

It runs `make lint elab test` and then the mutants of the units that have a
testbench of their own (store queue, load queue, L1).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `lint/verilator.vlt` |
| `make elab` | Yosys reads each whole build and fails on latches, loops and multiple drivers |
| `make test` | pytest over `dv/`: unit testbenches of the SQ, LQ and L1, and the top-level random, directed, program and measurement tests, both builds, from random initial state with assertions on |
| `make model` | Rumur on the two protocol models in `model/` (outside CI) |
| `make mutants` | the deliberate one-line RTL faults of `mutants/table.csv` against their tests (outside CI) |
| `make synth` | synthesis with the stock OpenROAD flow on ASAP7 and a pre-placement timing check (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, cocotb 2.1 with pytest,
Rumur, gcc-riscv64-unknown-elf and qemu-user, and OpenROAD-flow-scripts for
ASAP7. Spike is not served by any package registry the project can use, so
program streams come from qemu-riscv64 (Debian package qemu-user), whose
per-instruction register log gives the same memory stream and loaded values
as Spike's commit log.

## Measured results

Figures from the runs named in the first column, on the tree as committed.
Every test of `make test` runs on both builds.

| Measurement (make target, test) | Large | Small | Target |
|---|---|---|---|
| Load-to-use on an L1 hit (`make test`, `dv/top/test_perf.py::load_to_use_hit`) | 4 cycles | 4 cycles | 4 |
| Load-to-use on a covering store forward (`make test`, `load_to_use_forward`) | 4 cycles | 4 cycles | 4 |
| Loads and stores a cycle, 10,000-op L1-hit stream with 20% aliasing (`make test`, `throughput_aliasing_stream`) | 1.53 loads, 0.79 stores | 0.98 loads | 1.8 and 0.9 (large), 0.9 (small) |
| The same stream without aliasing (reported by the same test) | 1.71 loads, 0.85 stores | 0.99 loads | none |
| Ordering flushes per 1,000 loads after 1,000 ops of recurring aliasing pairs (`make test`, `ordering_flush_rate`) | 215 | 222 | below 1 |
| Oldest-load latency with MSHR pressure and dirty victims, L2 latency 30 (`make test`, `oldest_load_latency`) | 50 cycles | 50 cycles | 54 |
| Cells and area after synthesis, ASAP7 (`make synth`) | 342,537 cells, 61,365 um2, 88 macros | not run | none |
| Worst setup and hold slack before placement, slow and fast corners, 2.5 ns, ideal clocks (`make synth`) | +95 ps setup, +19 ps hold | not run | no negative slack |
| Protocol models (`make model`) | channels: 4,880,221 states, no error, 142 s; controller: 3,529,419 states, no error, 119 s | | under 5 minutes each |
| Mutants (`make mutants`) | 30 drawn: 27 killed, 2 waived, 1 open | | every survivor tested, proved or waived (at most two) |

The timing figures come from the synthesized netlist without placement or
wires, so they are optimistic. The worst path runs from the flush input
through the load pipe's kill to the DTLB request output.

## Known issues

Failing tests and missed targets. The measurement tests below run in
`make test` and must still miss their target (a pass is reported as an error,
so this list stays current); any failed value check in them still fails.

- `throughput_aliasing_stream`, large build: 1.53 loads and 0.79 stores a
  cycle against 1.8 and 0.9. Without aliasing the block reaches 1.71 and
  0.85. The aliasing loads issue before their stores resolve and cause 97
  ordering flushes, which the store-set predictor is meant to prevent.
  Without aliasing the SQ is the next limit: the allocation falls short
  mostly in cycles with at most one free SQ entry, while stores wait to drain
  into the store buffer.
- `ordering_flush_rate`, both builds: 215 and 222 flushes per 1,000 loads
  against below one, because the store-set predictor is not built.
- Layout (`make pnr`) is not set up, so there is no timing after placement
  and routing. The full design, at about 340,000 cells, is well past the size
  that routes whole, so layout must go unit by unit or at reduced sizes.

Features not built yet:

- FENCE, AMO, LR and SC sequencing (`o_seq_cmpl_*` and `o_seq_perform_*` stay
  low, and rename must not allocate those kinds). Design-review finding 10 and
  second-review cases 2 and 3 wait for it; their test is skipped with that
  reason.
- The store-set predictor and the hold bits (`o_lq_hold` stays clear).
  Findings 7, 8 and 12 and second-review case 6 wait for it.
- Probes on channel B (`o_l2b_ready` stays low), the load-load ordering check
  that goes with them, and the deferred CompAck for the CSB head, the sequencer
  and the oldest load (CompAck is sent at fill completion). Finding 4 and the
  probe halves of finding 3 and second-review case 1 wait for them.
- Second-review case 5, second half: a read for a line whose Writeback is not
  yet acknowledged still waits for the WbAck, so an oldest load that needs a
  line a younger miss has just written back takes two L2 round trips.
- The coverage and formal targets, the remaining top-level mutants in CI, the
  gate-level simulation of the netlist and `make pnr`.

Weaknesses found and left open:

- Mutant M07 (the reset value of a free SQ entry's address-valid bit)
  survives. The bit is never read while the entry is free, but no
  equivalence proof has been run.
- Misses of the large build with dirty victims run slower than before the
  oldest-load rules, because a younger load whose dirty victim finds no
  writeback buffer is refused and asks again.
- The page-mismatch narrowing of the load's SQ search changes the plan's
  fix for design-review finding 1. Its review is recorded in
  `doc/design_review.rst`.
- The unit testbenches of the SQ and LQ use models written by the same
  engineers as the RTL. The top-level model and tests were written from the
  specification alone.
