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
             +-----------+   | E0..E4 x2 | | S0..S4,STD|   |
                |     |      +-----------+ +-----------+   |
                v     v        |   |   |      |    |       |
         +----------+ +----------+ |   |      |    |      +------+
         | load     |<| store    |<+   |      |    +----->| DTLB |
         | queue    | | queue    |<----|------+           +------+
         +----------+ +----------+     |                   |
               |            | drain  head  +-----------------+
               | misses     v      +------>| mfl_atomic:     |
               |      +-----------+ |      | FENCE, AMO,     |
               |      | store     |<+      | LR, SC at the   |
               |      | buffer    | close  | ROB head        |
               |      +-----------+        +-----------------+
               v            v          v           |
         +----------------------------------------+ |
         | mfl_l1d: controller, atomics, state,   |<+
         | arrays, MSHRs and writeback buffers    |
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
- FENCE, AMO (nine functions, word and doubleword), LR and SC executed one
  at a time at the ROB head by the sequencer, after every older store has
  reached the L1. Loads younger than a pending one are held. AMOs and SCs
  read, compute and write in the L1 controller with the line held unique,
  announce their write a cycle ahead so that an interrupt before it removes
  them without effect, and return their value on load pipe 0. The LR/SC
  reservation is lost to a probe or an eviction of the line, and an LR keeps
  its line from probes for 64 cycles unless a probe to it is already waiting.

## Build and test

The test command, which CI runs on a clean machine through `.ci/run`:

```
make ci
```

It runs `make lint elab test formal coverage` and then every mutant of
`mutants/table.csv`. On a clean clone with eight cores it took 41 minutes.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `lint/verilator.vlt` |
| `make elab` | Yosys reads each whole build and fails on latches, loops and multiple drivers |
| `make test` | pytest over `dv/`: unit testbenches of the SQ, store pipe, allocation, LQ, load pipe, store buffer, store-set predictor, sequencer and L1, and the top-level random, directed, probe, predictor, atomics, program and measurement tests, both builds, from random initial state with assertions on |
| `make model` | Rumur on the two protocol models in `model/` (outside CI) |
| `make coverage` | the `make test` suite again with Verilator line and branch coverage and the test plan's cover points, merged per build, against 90% and every point hit |
| `make formal` | SymbiYosys bounded proofs of SQ forwarding and exactly-once drain at four-entry queues, and Verilator runs of the same harnesses |
| `make mutants` | the deliberate one-line RTL faults of `mutants/table.csv` against their tests |
| `make synth` | synthesis with the stock OpenROAD flow on ASAP7 and a pre-placement timing check at both corners, with every input-to-output path (outside CI; `SYNTH_BUILD=large` or `small`) |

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
| Cells and area after synthesis, ASAP7 (`make synth`) | 457,370 cells, 76,767 um2, 92 macros | 169,981 cells, 32,252 um2, 44 macros | none |
| Worst setup slack before placement, 2.5 ns, ideal clocks, slow / fast corner (`make synth`) | +215.7 / +660.4 ps | +484.9 / +750.1 ps | at least 250 ps (10 % of the period) |
| Worst hold slack before placement, slow / fast corner (`make synth`) | +73.8 / +19.3 ps | +67.6 / +7.5 ps | no negative slack |
| ProbeInvalidate of a lock line while the core spins on LR, arrival to answer (`make test`, `test_lr_spin_lock_release`) | 29 cycles | 29 cycles | 64 |
| Held CompAck of an atomic removed before its grant, after the grant's last beat (`make test`, `test_compack_held_to_limit`) | 39 cycles | 39 cycles | 32 after the fill |
| Protocol models (`make model`) | channels: 5,113,631 states, no error, 160 s; controller: 3,498,297 states, no error, 166 s; eight counterexamples reproduced | | under 5 minutes each |
| Line and branch coverage of the RTL, all tests merged (`make coverage`) | 98.8% lines, 95.5% branches | 98.5% lines, 94.8% branches | 90% each |
| Cover points of the test plan (`make coverage`) | 20 of 20 hit | 20 of 20 hit | every point |
| Formal proofs at four-entry queues (`make formal`) | forwarding: 5 properties, bounded to depth 13; drain exactly once: 5 properties, bounded to depth 11; covers reached; 3 min with the proofs side by side | | proofs at small sizes |
| Mutants (`make mutants`, in `make ci`) | 30 drawn: 27 killed, 2 waived, 1 open (five earlier rows left when their lines were rewritten, five drawn in their place) | | every survivor tested, proved or waived (at most two) |

The timing figures come from the synthesized netlist without placement or
wires, so they are optimistic. The ports have a maximum delay of 30 % of the
period and a minimum of 5 % outside the block, so an input-to-output path has
1 ns. The only such paths left are the allocation indices, which the
interface returns in the same cycle (+484.9 ps worst in the small build).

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
- `dv/unit/load_queue::test_random_barriers_and_slot`, large build: its second
  random run no longer reaches a load asleep behind a barrier, since the
  barrier check counts an SQ entry a whole lap behind a load's snapshot (a
  bug found by the atomics tests and fixed). The test reports it as a known
  issue and fails if the goal is reached again. The directed barrier tests
  still reach it.
- Layout (`make pnr`) is not set up, so there is no timing after placement
  and routing, and the synthesized netlist has not been simulated at gate
  level. The full design is well past the size that routes whole, so layout
  must go unit by unit or at reduced sizes.
- Timing margin, large build (`make synth`): the worst setup slack before
  placement is +215.7 ps at the slow corner against the 250 ps (10 % of the
  period) that the project asks, after two attempts (+12.3 ps before them,
  on flush paths now removed). The 40 endpoints under 250 ps (215.7 to
  245.9 ps) all run from the store port's DTLB answer
  (`i_tlb_resp_page_fault[2]`, 750 ps into the cycle) through the SQ's
  same-cycle STA bypass into pipe 0's youngest-older select
  (`mfl_store_forward`, `select_r` and `o_hit`). The small build has no path
  under 250 ps (+484.9 ps).

Weaknesses found and left open:

- An LR window keeps its way from victims for up to 64 cycles. If younger
  misses reserved the other ways of the set before the LR, the oldest load to
  that set waits for a fill or the end of the window, past its latency bound
  (sequencer review, finding 1; no test yet).
- An LR that completed and is then removed by an interrupt before it retires
  leaves the reservation set, so an SC without an LR in the handler can
  succeed (sequencer review, finding 3).
- An AMO's line is written Modified before its perform stage, so a write that
  a flush cancels still leaves the line dirty and a probe gets ProbeAckData
  with unchanged data.
- The move of the atomic stages into `mfl_l1d_atom.sv` was proved equivalent
  with Yosys on the small build. The proof of the large build did not finish.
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
  bound of 128 cycles on a probe's wait for `o_l2b_ready` (64 plus an LR
  window) is an estimate that the tests check but nothing proves. The held
  CompAck of the oldest load and of the store-buffer head reaches its limit
  only in the L1 unit tests.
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
  the L1 exactly once, and it cannot tell which loads the predictor holds or
  how long the LR window lasts.
- The unit testbenches use models written by the same engineers as the RTL.
  The top-level model and tests were written from the specification alone.
  The sequencer change was reviewed after its RTL was written.
