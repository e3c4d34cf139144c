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

The repository also holds Mudflat-TLB, the address translation block whose
data ports are the LSU's DTLB ports. It has its own top level, file lists,
tests and section below, and it is usable alone.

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

This tree is not yet release 1.0. Release 1.0 needs every release check of
the requirements to pass on one tree, and these are still open on this one:

- `make pnr`: not every unit of `PNR_LAYOUTS` has been laid out to the end
  (see Layout below).
- The large build was last synthesized from commit 788d100, which missed
  the project's 250 ps setup margin before placement (+219.0 ps at the slow
  corner, on a register input of the load queue, Known issues). This tree
  removes that path and has not been synthesized at the large build's sizes.
  The small build meets the margin (+375.4 ps). It was synthesized from
  commit 788d100 too, whose small-build logic is this tree's (the later
  changes touch only the large build's logic and an assertion).
- Neither gate-level check has run on the large build. `make gate` and
  `make gate_test` ran on that small build's netlist and pass.
- Some measurement tests miss their targets (Known issues).
- Mudflat-TLB has not been laid out, and its synthesis is listed in its own
  section.

Its measured results and its known issues are listed below.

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
  that read stale bytes and requests a flush from the oldest. A load whose
  page offset matches a lone older store on another page reads the L1 in the
  same pass, and a replay of a translated load leaves out every older store on
  another page, so it passes any number of them in one replay.
- A store-set predictor (1,024-entry SSIT in RAM macros, 64-entry LFST) read
  at allocation and trained on ordering flushes and on near misses (a load
  that met an older store in the SQ without being held on it), in cycles that
  allocation leaves the SSIT copies idle. A near miss's training never blocks
  allocation on its own, and near misses that arrive while a pair trains wait
  in a four-entry queue. A load of a PC with a near miss and no set yet is
  held on the youngest older SQ entry, and its first issue also waits until
  every older store has its address and data. Loads that are known to wait are
  held through registered per-entry hold bits, so the scheduler does not spend
  pipe slots on them. While at most half of the LQ is free, the hold bits
  also hold every load that waits for its first issue except the oldest one
  per load pipe, so a scheduler that picks any ready load cannot fill the LQ
  behind an old load. In the large build, while at most three quarters of
  the LQ is free, a load's first issue also waits until the youngest SQ
  entry older than it has its address and data, so that the loads of pairs
  that the predictor has not met yet do not pass their stores. A load held
  behind a FENCE, AMO, LR or SC is released in the cycle after the barrier
  completes, and while the oldest load is about to ask for its line, younger
  loads' miss requests to its set wait.
- Partial flush to any ROB id in one cycle, precise misaligned, page-fault,
  access-fault and guest-page-fault exceptions with tval (causes 21 and 23,
  with the guest physical address shifted right by two beside tval as
  htval), and DTLB-miss sleep until a refill.
- A committed store buffer of eight 64-byte write-combining entries, with up
  to two entries per line so that the drain does not stall behind a line
  being written.
- A 64-set VIPT L1 with MESI state, PLRU replacement, dirty victims written
  back through two buffers, and non-blocking MSHRs with secondary-miss merge,
  ReadShared, ReadUnique and Upgrade. An empty set fills from way (set mod
  ways), so loads of neighbouring sets do not meet on one data RAM. The oldest
  load's miss goes first in the controller after the victim reads that its
  own read waits for, the fill it sleeps on goes ahead of other work on its
  set, the Writeback that its read waits for leaves channel C first, and its
  line is kept from victims until it completes. It asks for its line while it
  waits for a partly covering store to drain.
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
  them without effect (the line keeps its state), and return their value on
  load pipe 0. The LR/SC reservation is lost to a probe, an eviction of the
  line or a flush of the LR before it retires. An LR keeps its line from
  probes and victims for 64 cycles, unless a probe to it is already waiting
  or the oldest load needs its way.

## Build and test

The test command, which CI runs on a clean machine through `.ci/run`:

```
make ci
```

It runs `make lint elab formal coverage` and then every mutant of
`mutants/table.csv`. The test suite runs once, in the coverage build, which
also checks coverage and the cover points. On commit 788d100, `.ci/run` on
a clean clone with an empty HOME, pinned to two cores with `taskset -c 0,1`
on a machine that was also running synthesis and layouts on its other
cores, took 64 minutes to the end of the test suite with coverage, where it
failed on an assertion that this tree corrects, so its mutants did not run.
On this tree's RTL and tests, `.ci/run` on eight cores ran the suite with
coverage in 13 minutes (278 passed, 1 skipped, 6 xfailed). A whole run on
two cores has not been timed for this tree, and the earlier tree's 66 minutes
(36 for the suite) with the new tests' simulation added puts it near 80.
The aim is under 90 minutes on two cores. `.ci/run` installs ccache and points Verilator's
`OBJCACHE` at it, so that the simulators of the mutants share their compiled
objects. `dv/durations.csv` is written by `pytest --record-durations` (see
`dv/conftest.py`) from a run of the whole suite, and pytest starts the
longest entries first from it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds of both blocks (`mfl_lsu`, `mfl_tlb`), waivers with reasons in `lint/verilator.vlt` |
| `make elab` | Yosys reads each whole build of both blocks and fails on latches, loops and multiple drivers |
| `make test` | pytest over `dv/`: unit testbenches of the SQ, store pipe, allocation, LQ, load pipe, store buffer, store-set predictor, sequencer and L1, and the top-level random, directed, probe, predictor, bound, atomics, guest-fault, program, repair and measurement tests; the TLB's unit testbenches (L1, PMP, L2, walker) and top-level one-node, four-node and repair tests (`dv/tlb`); the combined LSU and TLB test (`dv/combined`); both builds, from random initial state with assertions on |
| `make coverage` | the `make test` suite with Verilator line and branch coverage and the cover points of *Mudflat-LSU verification*, merged per block and build, against 90% and every point hit |
| `make formal` | SymbiYosys proofs for every depth (k-induction) of SQ forwarding and exactly-once drain at four-entry queues; bounded checks that a TLB walk or lookup that a fence names installs nothing (40 cycles, reduced input domain) and that a ring SYNC returns within its bound (two stops, 20 cycles); their covers, and Verilator runs of the same harnesses |
| `make mutants` | the deliberate one-line RTL faults of `mutants/table.csv` against their tests |
| `make model` | Rumur on the protocol models in `model/`: the LSU's channels and controller, the TLB's L2 fill pipeline and ring (outside CI) |
| `make synth` | synthesis with the stock OpenROAD flow on ASAP7 and a pre-placement timing check at both corners, with every input-to-output path (outside CI; `SYNTH_BUILD=large` or `small`, `SYNTH_TOP=lsu` or `tlb`) |
| `make pnr` | layout with the stock OpenROAD flow on ASAP7, unit by unit, with the synthesis SDC and port budgets, to routing and timing at both corners after extraction, and a report that fails on a missing section, an unparsed line, a DRC violation, an unrouted net, a driver without extracted parasitics, a partly routed net or negative slack (outside CI; `PNR_UNIT=load_pipe PNR_BUILD=large` for one unit, without them every unit of `PNR_LAYOUTS`) |
| `make gate` | the small build's synthesized netlist in Icarus with the ASAP7 cell models, started from X, with every control output known after reset (outside CI) |
| `make gate_test` | one top-level test (`test_random.py::plain_mix`) on the synthesized small netlist in Verilator, with ASAP7 cells modelled from their Liberty functions and the RAM macro models of `syn/models`; synthesizes the small build first if its netlist is missing (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, cocotb 2.1 with pytest,
Rumur, SymbiYosys with Bitwuzla, eqy, gcc-riscv64-unknown-elf, Spike (PyPI
package `spike` 0.0.5.dev20, with Debian's device-tree-compiler), Icarus
Verilog and OpenROAD-flow-scripts for ASAP7. The program tests run their
programs on Spike with `--log-commits`, which gives both the memory stream
and the loaded values.

## Measured results

Figures from the runs named in the first column, on the tree as committed.
Every test of `make test` runs on both builds.

| Measurement (make target, test) | Large | Small | Target |
|---|---|---|---|
| Load-to-use on an L1 hit (`make test`, `dv/top/test_perf.py::load_to_use_hit`) | 4 cycles | 4 cycles | 4 |
| Load-to-use on a covering store forward (`make test`, `load_to_use_forward`) | 4 cycles | 4 cycles | 4 |
| Loads and stores a cycle, loop with aliasing pairs fixed by PC (stream below), 64-op body, worst of four seeds, rename splitting a store across two groups as the interface allows (`make test`, `throughput_loop_static_pairs_64`) | 1.973 loads, 0.964 stores, seed 36 (1.850, 0.903 without the split, seed 39) | 0.998 loads, seed 39 | 1.8 and 0.9 (large), 0.9 (small) |
| The same loop, 256-op body (`make test`, `throughput_loop_static_pairs_256`) | 1.967 loads, 0.977 stores, seed 39 (1.862, 0.926 without the split, seed 38) | 0.992 loads, seed 38 | 1.8 and 0.9 (large), 0.9 (small) |
| The same loop, 1,024-op body (`make test`, `throughput_loop_static_pairs_1024`) | 1.902 loads, 0.951 stores, seed 38 (seeds 1.902 to 1.973 loads; 1.847 and 0.926 without the split, seed 36) | 0.992 loads, seed 36 | 1.8 and 0.9 (large), 0.9 (small) |
| The same loop, 1,024-op body, eight more bodies (seeds 40 to 47) (`make test`, `dv/top/test_top_perf_loops.py::throughput_loop_bodies_1024`) | 1.899 to 1.968 loads, 0.951 to 0.982 stores, no ordering flush from op 1,000 | 0.983 to 0.999 loads | 1.8 and 0.9 (large), 0.9 (small), flushes below 1 |
| The same loops with the load ports picking any ready load at random, 64 / 256-op body (seeds 40 to 47) and 1,024-op body (seeds 40 to 49) (`make test`, `throughput_loop_random_pick_64`, `_256`, `_1024`) | loads at least 1.963 / 1.946 / 1.889, stores at least 0.959 / 0.968 / 0.944, no ordering flush from op 1,000 | loads at least 0.997 / 0.998 / 0.982, no ordering flush from op 1,000 | 1.8 and 0.9 (large), 0.9 (small), flushes below 1 |
| The 1,024-op loop, seeds 40 to 49, with each load port taking the oldest ready load half the time and any ready load that is not held otherwise (`make test`, `throughput_loop_half_oldest_1024`) | 1.886 to 1.968 loads, 0.942 to 0.982 stores, no ordering flush from op 1,000 | 0.983 to 0.999 loads, no ordering flush from op 1,000 | 1.8 and 0.9 (large), 0.9 (small), flushes below 1 |
| The 1,024-op loop, ten more bodies (seeds 50 to 59), with random picks / half-oldest picks (`make test`, `throughput_loop_random_pick_1024_more`, `throughput_loop_half_oldest_1024_more`) | 1.867 to 1.955 / 1.869 to 1.951 loads, 0.931 to 0.978 / 0.932 to 0.976 stores, no ordering flush from op 1,000 | 0.991 to 0.999 / 0.992 to 0.999 loads, no ordering flush from op 1,000 | 1.8 and 0.9 (large), 0.9 (small), flushes below 1 |
| A 1,024-op loop with a store at every third op (stream below), STAs ready 3 cycles after allocation, half-oldest picks on bodies 70 to 79 / random picks on bodies 80 to 90, each body from reset (`make test`, `throughput_loop_third_stores_half_oldest`, `throughput_loop_third_stores_random_pick`) | 1.938 to 1.985 / 1.923 to 1.979 loads, 0.968 to 0.991 / 0.960 to 0.988 stores, no ordering flush from op 1,000 | 0.997 to 0.999 / 0.998 to 0.999 loads, no ordering flush from op 1,000 | 1.8 and 0.9 (large), 0.9 (small), flushes below 1 |
| Ordering flushes per 1,000 loads from op 1,000 on the same loops, worst of four seeds, 64 / 256 / 1,024-op body (`make test`, `throughput_loop_static_pairs_64`, `_256` and `_1024`) | 0.00 / 0.00 / 0.00 (0.00 without the split) | 0.00 / 0.00 / 0.00 | below 1 |
| Loads and stores a cycle, 10,000-op L1-hit stream whose aliasing pairs are drawn at random, a stress figure (`make test`, `throughput_aliasing_stream`) | 1.857 loads, 0.957 stores, 5 ordering flushes (1.826, 0.941 without the split) | 0.990 loads | 1.8 and 0.9 (large), 0.9 (small) |
| The aliasing stream without aliasing (reported by `throughput_aliasing_stream`) | 1.920 loads, 0.958 stores, 0.009 replay passes a load | 0.987 loads | none |
| Stores a cycle to lines not in the L1, one doubleword a line / an eight-doubleword memset, L2 latency 30 (`make test`, `store_miss_stream`) | 0.170 / 0.742 | 0.078 / 0.574 | none |
| Allocation-stall cycles from predictor training on the streams above (`make test`, `test_perf.py`) | 0 | 0 | none |
| Ordering flushes per 1,000 loads after the first 1,008 ops of a 12-op loop allocated one or two micro-ops a cycle, one seed (`make test`, `ordering_flush_rate`). The full-width loops above give 0.00 on every body | 0.0 | 0.0 | below 1 |
| Oldest-load latency with MSHR pressure and dirty victims, L2 latency 30 (`make test`, `oldest_load_latency`) | 50 cycles | 50 cycles | 54 |
| The same with probes to other lines (`make test`, `dv/top/test_top_probes.py::oldest_load_latency_with_probes`) | 50 cycles | 50 cycles | 54 |
| Oldest load whose line a younger miss has just written back, L2 latency 16 (`make test`, `oldest_load_after_writeback`) | 36 cycles | 36 cycles | 40 |
| Oldest load to a set whose last way an LR window keeps, L2 latency 80 (`make test`, `dv/top/test_top_bounds.py::oldest_load_lr_window`) | 100 cycles | 100 cycles | 104 |
| Oldest load partly covered by the SQ head while the store buffer waits for MSHRs, line absent / present, L2 latency 40 (`make test`, `oldest_load_partial_cover_full_csb`) | 61 / 49 cycles | 63 / 54 cycles | 64 |
| The same when the stores commit after the load issues (`make test`, `oldest_load_partial_cover_late_commit`) | 71 / 71 cycles | 70 / 71 cycles | 64 |
| Oldest load whose line could leave the L1 before its replay, worst of each directed case: joining a store-buffer read / line filled then chosen as a victim / line taken by a younger miss / joining a store read behind writebacks, L2 latency 31 to the last beat (`make test`, `dv/top/test_top_repairs.py`) | 50 / 49 / 48 / 55 cycles | 51 / 50 / 42 / 52 cycles | 55 |
| Oldest load in a random stress of word loads and stores over more lines per set than ways, 6 runs of 500 ops, L2 latency 31 to the last beat (`make test`, `oldest_load_bound_random`) | 53 cycles, 0 of 616 episodes over | 52 cycles, 0 of 505 over | 55 |
| Oldest load in a random stress of loads (60 %) and stores of 1 to 8 bytes over L1D_WAYS + 3 pages with a line in sets 0 and 63 each, 25 runs of 1,000 ops issued in random order, L2 latency 31 to the last beat (`make test`, `dv/top/test_top_oldest.py::oldest_load_bound_two_sets`) | 52 cycles against 55, 0 of 3,030 episodes over | 52 cycles, 0 of 4,477 over | 55 (the bound follows each read's L2 latency) |
| Oldest load, worst of each directed case: its miss behind fills and store-buffer writes to its set / becoming the oldest with its request in flight / behind three to five older stores at its page offset on other pages / its line just evicted dirty by another miss, L2 latency 31 to the last beat (`make test`, `dv/top/test_top_oldest.py`) | 50 / 47 / 50 / 53 cycles | 50 / 47 / 50 / 53 cycles | 55 |
| Oldest load, worst of each directed case: after an ordering flush removed the oldest load asleep on an MSHR still waiting for its grant / replaying once behind stores at its page offset on other pages while a store-buffer write enters its set (two sweeps) / after a flushed load's miss request (streams 211 to 216 of the two-set stress) / becoming the oldest after its miss was refused as a younger load's, L2 latency 31 to the last beat (`make test`, `dv/top/test_top_oldest.py`) | 52 / 52 and 52 / 50 / 51 cycles (the last against 57) | 52 / 52 and 52 / 52 / 49 cycles | 55 |
| Oldest load in streams of the two-set stress with mispredicted paths, worst of each: a flush in the cycle of a removed load's miss request (stream 5079) / an oldest load's miss that takes the last MSHR before its flush (5047, 5055, 5058) / the unchanged two-set stress with the oldest load's read behind a refused store (7268), and the three-set stress with mispredicted paths (6192, 6207, 6404, 6527), L2 latency 31 to the last beat (`make test`, `dv/top/test_top_oldest.py`) | 50 / 51 / 50 / 50 cycles | 52 / 52 / 52 / 51 cycles | 55 |
| Oldest load behind an older FENCE, LR, SC or AMO, counted from the barrier's completion, three-set stress with 10 % barriers, streams 1008 to 1034 (`make test`, `oldest_load_after_barrier_completes`) | 52 cycles, 0 of 1,224 over | 53 cycles against 56, 0 of 1,699 over | 55 (the bound follows each read's L2 latency) |
| Oldest load behind a completed barrier in the two-set stress with loads (55 %), stores (35 %), AMOs (3 %), LRs and SCs (2.5 % each) and FENCEs (2 %), streams 2000, 2004, 2006, 2014, 2026 and 2029 (`make test`, `dv/top/test_top_oldest.py::oldest_load_after_barrier_mix`) | 52 cycles, 0 of 1,251 over | 52 cycles, 0 of 1,782 over | 55 |
| Oldest load replayed at its page offset while its line is written back dirty and its early request's MSHR waits for a victim read, 84 points, L2 latency 31 to the last beat (`make test`, `oldest_load_replay_behind_own_victim_read`) | 54 cycles, 0 of 140 over | 54 cycles, 0 of 140 over | 55 |
| Release of a load behind a FENCE, AMO, LR or SC, asleep or held at issue, counted from the barrier's completion: alone / with a younger load missing into its set at release -3 to +3 / behind two barriers / behind a barrier and a predicted store (`make test`, `dv/top/test_top_release.py`) | hold bit falls in the cycle after the completion in every run; 52 / 52 / 52 / 50 cycles | the same; 52 / 52 / 52 / 50 cycles | 55 |
| Oldest load replayed at its page offset into a set of dirty lines behind two store-buffer misses, 20 points (`make test`, `oldest_load_page_replay_into_dirty_set`) | 57 cycles, 1 of 20 over | 57 cycles, 1 of 20 over | 55 (Known issues) |
| Oldest load after an ordering flush, selecting an older store at its page offset on another page with resolved stores between (`make test`, `load_after_flush_selects_store_on_other_page`) | 4 cycles | 4 cycles | 55 |
| Store-buffer drain with the second agent writing the head's line every 6 cycles (`make test`, `csb_head_line_contended`) | 63 cycles worst | 63 cycles worst | the test's bound, 102 |
| ProbeInvalidate of a lock line while the core spins on LR, arrival to answer (`make test`, `test_lr_spin_lock_release`) | 29 cycles | 29 cycles | 64 |
| Longest wait of a probe for `o_l2b_ready` with C ready while the L2 holds the second beat of the oldest load's grant 70, 100 or 150 cycles (`make test`, `dv/top/test_top_probes.py::probes_while_second_beat_held`) | 9 cycles | 9 cycles | 64 |
| Held CompAck of an atomic removed before its grant, after the grant's last beat (`make test`, `test_compack_held_to_limit`) | 39 cycles | 39 cycles | 32 after the fill |
| Layout of every unit (`make pnr`) | see Layout below | see Layout below | every net routed, no DRC, no negative setup or hold slack at either corner |
| Cells and area after synthesis, ASAP7 (`make synth`) | 555,966 cells, 87,521 um2 (commit 788d100) | 204,803 cells, 36,176 um2 | none |
| Worst setup slack before placement, 2.5 ns, ideal clocks, slow / fast corner (`make synth`) | commit 788d100: +219.0 / +664.6 ps, on a register input of the load queue (Known issues); input to output +306.9 ps (`i_alloc_kind[6]` to `o_alloc_lq_idx[22]`); next the store pipe (+267.7 ps), the allocation unit (+271.6 ps) and the store-set predictor (+312.6 ps) | +375.4 / +699.7 ps (input to output, `i_alloc_kind[8]` to `o_alloc_sq_idx[15]`); at least +570.4 ps on the register and macro inputs of each unit at the slow corner (the L1D state unit) | at least 250 ps (10 % of the period) |
| Worst hold slack before placement, slow / fast corner (`make synth`) | +73.8 / +15.6 ps | +67.6 / +7.5 ps | no negative slack |
| Top-level test on the synthesized netlist (`make gate_test`, `test_random.py::plain_mix`) | not run | passed: 1,948 loads and 1,224 stores in 4,811 cycles, the same cycle count and counters as the RTL run | passes |
| Control outputs after reset from X, synthesized netlist in Icarus (`make gate`) | not run | 22 of 22 known for 8 cycles after reset, with the htval buses counted as payload | every control output known |
| Protocol models (`make model`) | channels: 5,113,631 states, no error, 187 s (model unchanged since that run); controller with this tree's arbiter order, set reservation and probe rule: 1,077,714 states, no error, 279 s on two threads, and with the prefetch scope 3,168,471 states, no error, 774 s on two threads of a loaded machine | | under 5 minutes each |
| Line and branch coverage of the LSU's RTL, all tests merged (`make coverage`) | 99.0% lines, 96.3% branches | 98.8% lines, 95.8% branches | 90% each |
| Cover points (`make coverage`) | 20 of 20 hit | 20 of 20 hit | every point |
| Formal proofs at four-entry queues (`make formal`) | forwarding: 5 properties proved for every depth (k-induction, length 3); drain exactly once: 5 properties proved for every depth (k-induction, length 2, in five runs); covers reached | | proofs at small sizes |
| Mutants of the LSU's units (`make mutants`, in `make ci`; the TLB's 20 rows are listed under Mudflat-TLB) | 51 rows, all run on this tree (`scripts/mutants.py run`, every row applied and built): 45 killed, 4 proved equivalent (M07, M41, M49, M57, each proof run by `make mutants` and passing), 2 waived (M19, M26) | | every survivor tested, proved or waived (at most two) |

The oldest-load rows count from the later of the load's issue and the cycle
it becomes the oldest unfinished load to its completion. Their targets add 24
to the L2 latency named in the row, which is the L2 model's delay from the
acceptance of a read on A to the first beat of its grant. That is one cycle
less than the L2 latency that *Mudflat-LSU microarchitecture*, Oldest load,
defines, which ends at the grant's last beat.

The throughput and ordering-flush figures come from the streams and core-stub
settings below. Every line is warm (L1 hits), and every micro-op issues in
the first cycle in which it is ready and its port is free, the oldest ready
one first, except that in `throughput_loop_random_pick_N` the load ports take
any ready load that is not held, and in `throughput_loop_half_oldest_1024`
each load port takes the oldest ready load half the time and otherwise any
ready load that is not held.

| Test | Stream | Store read by an aliasing load | Ready to issue after allocation | Rename | Retire |
|---|---|---|---|---|---|
| `throughput_loop_static_pairs_N` | the first 10,000 ops of a loop of an N-op body, two loads to a store, PCs fixed by position in the body, seeds 36 to 39 | one of the last four stores before the load in the body, drawn once, for a fifth of the body's loads (rounded up) | loads and STDs 1 cycle, STAs 2 cycles | 4 micro-ops a cycle, a store whose STA falls in lane 3 sends its STD at the start of the next group; run again with every store in one group, reported only | 4 a cycle |
| `throughput_loop_bodies_1024`, `throughput_loop_random_pick_N`, `throughput_loop_half_oldest_1024` | as above, seeds 40 to 47, and 40 to 49 for the two 1,024-op loops under random or half-oldest picks | as above | as above | as above, every store split when its STA falls in lane 3 | 4 a cycle |
| `throughput_loop_third_stores_*` | the first 10,000 ops of a loop of a 1,024-op body whose op k is a store when k mod 3 is 2 and a load otherwise, every access 8 bytes, PC 0x10000 + 4k; each store to a random line of page 0 at doubleword 1 to 7, fixed per body op; four distinct pages, every line warmed by a load, page 0 also by a store, then a FENCE; 224 micro-ops in flight | each load, with probability 1/5 once a store precedes it, the address of one of the last four stores before it; otherwise a random doubleword of a random line of pages 1 to 3, fixed per body op | loads and STDs 1 cycle, STAs 3 cycles | as above | 4 a cycle |
| `throughput_aliasing_stream` | 10,000 ops, each a load with probability 2/3, PCs repeating every 1,024 ops, seed 33 | for a fifth of the loads at random, one of the last four stores at most eight ops before the load, at random (the last store if none is that close) | loads, STAs and STDs 1 cycle | as above | 4 a cycle |
| `ordering_flush_rate` | 4,000 ops of a loop of a 12-op body, each op a load with probability one half and every store right after a load, PCs fixed by position in the body, seed 34 | the last store before the load, for half of the loads that have a store among the four body ops before them | loads and STDs 1 cycle, each STA in the cycle after the wakeup of the load before it, which gives its base | 1 or 2 micro-ops a cycle at random, a store split across two groups in half of the groups that end with an STA | 1 to 4 a cycle at random |

Throughput counts every op from the first. The loops count ordering flushes
from op 1,000 on: the loads of ops 1,000 to 9,999, each counted once however
often a flush sends it again, and the ordering flushes whose flushed-from load
is one of them. `ordering_flush_rate` counts every ordering flush over ops
1,008 to 3,999.

`store_miss_stream` stores, from a reset, to one doubleword of each of 400
lines that are not in the L1, and then to the eight doublewords of each of
64 such lines in address order (512 stores), with L2 latency 30.

The layout and synthesis figures apply the port budgets of `syn/constraint.sdc`:
a maximum delay of 30 % of the period and a minimum of 5 % outside the block
on every port, so an input-to-output path has 1 ns.

### Layout

The block is far past the size that routes whole on these machines (about
40,000 cells), so each unit is laid out alone from `syn/pnr.mk` and the
synthesis SDC, with the same port budgets on the unit's own ports. The store
queue and the load queue are laid out at the small build's sizes, because at
the large build's they are past that size, and so is the whole L1D, which
places its RAM macros among its units. At the large build's sizes these
three are timed only before placement, by `make synth`, whose report gives
the worst slack of the paths that end in each unit. The top level's own
logic (output selects and reset gating) is timed only in synthesis.

The port budgets of a unit layout are taken from the clock at one of the
unit's own flops (the first by name, `syn/pnr_ports.tcl`) and not from the
ideal edge at `i_clk`, because a neighbouring unit in the block runs on the
same clock tree. Before clock tree synthesis the timing is that of the
synthesis SDC. After it, an input arrives 5 % (minimum) to 30 % (maximum) of
the period after the clock reaches that flop, and an output is captured
relative to the same pin. The skew between that flop and the unit's others
(54 ps at the slow corner for the MSHRs) is therefore part of the port
checks. Taken from the ideal edge, the tree's insertion delay (265 to 319 ps
at the slow corner for the MSHRs) made every input-to-flop path a hold
violation, and hold repair stopped at the flow's buffer limit.

Every figure below is from `make pnr PNR_UNIT=<unit> PNR_BUILD=<build>`.
The allocation unit was laid out from the tree of commit 747fb0a, and its
RTL file has not changed since. The store pipe
was laid out from the same tree, before its guest-page-fault bit, so its
figures are from older RTL. The sequencer was laid out from an earlier tree
whose sequencer RTL is this tree's. The load pipe, the probe unit, the
CompAck unit and the MSHRs were laid out from this tree's RTL. The L1D
controller was laid out from the tree of commit 788d100, whose controller
differs from this tree's only in an assertion. Slack is given for the slow
and the fast corner, after extraction.

| Unit | Build | Cells | Area (um2) | Utilization | Every net routed | DRC | Setup, slow / fast (ps) | Hold, slow / fast (ps) | Report |
|---|---|---|---|---|---|---|---|---|---|
| `mfl_alloc` | large | 821 | 73 | 49.2% | yes | 0 | +514.5 / +780.5 | +83.1 / +56.2 | passed |
| `mfl_l1d_ack` | large | 4,742 | 572 | 46.1% | yes | 0 | +1219.8 / +1512.4 | +96.0 / +47.5 | passed |
| `mfl_store_pipe` | large | 3,385 | 416 | 45.4% | yes | 0 | +515.0 / +779.4 | +29.7 / +50.6 | passed, older RTL |
| `mfl_atomic` | large | 2,666 | 340 | 49.5% | yes | 0 | +440.9 / +738.9 | +31.6 / +44.7 | passed |
| `mfl_l1d_probe` | large | 16,422 | 2,087 | 45.3% | yes | 0 | +562.4 / +795.7 | +49.1 / +51.4 | passed |
| `mfl_load_pipe` | large | 6,852 | 815 | 48.1% | yes | 0 | +287.6 / +688.3 | +32.8 / +48.6 | failed: two loaded input ports have no extracted parasitics |
| `mfl_l1d_ctrl` | large | 19,313 | 2,303 | 23.0% | yes | 0 | +37.1 / +547.6 | +68.0 / +30.6 | passed |
| `mfl_mshr` | large | 33,773 | 4,411 | 32.5% | yes | 0 | -184.8 / +416.4 | +101.4 / +50.1 | failed: negative setup slack at the slow corner, on input-to-output paths of the unit (`i_owed` to `o_wbread_req_line`, the victim read pick) under the unit's port budgets, and 64 loaded input ports have no extracted parasitics. In the block's synthesis `i_owed` comes from a flop, and the MSHRs' worst register input has +391.4 ps |

The runs that have not reached the end, with their last stage and the best
figures they gave:

- `mfl_load_queue`, small build, this tree's RTL (from commit 788d100, the
  same load queue RTL): not finished. It was in the first iteration of
  detailed routing when this tree landed, so no layout of this RTL has
  finished, and no layout of the load queue has ever reached the end. A run
  of the RTL of commit e84d4f1 was stopped at 40 % of the first iteration
  (3,269 violations) to leave memory for the MSHRs' run, and two runs of the
  RTL before its last change were killed in the first iteration when the
  machine ran out of memory (the router holds 10 to 12 GB). After global
  routing it had 42,585 cells and 5,207 um2 at 41% utilization, no hold
  violation, and +45.5 ps of setup slack at the slow corner with estimated
  parasitics, on an input-to-output path of the unit
  (`i_sta_search_lq_ptr` to `o_violation_rob_id`) under the unit's port
  budgets.
- `mfl_store_queue`, small build, the RTL before this tree's barrier
  pointer change: not finished, last stage detailed routing, with 2,592 violations in the first iteration when
  the run was stopped at landing. It has 23,086 cells after synthesis and
  3,093 um2 at 32% utilization after the clock tree, and with estimated
  parasitics after global routing the worst setup slack was +340.2 ps at the
  slow corner.
- `mfl_store_set`, large build, an earlier tree: not finished, last stage
  detailed routing. It had 47,112 cells and 7,207 um2 at 41% utilization,
  past the size that routes here. Its first detailed routing iteration
  ended with 17,948 violations, and the second stood at 14,007 when the run
  was stopped.
- `mfl_store_buffer`, large build, this tree's RTL: not finished, last stage
  detailed routing. It has 44,534 cells and 5,928 um2 at 41% utilization,
  past the size that routes here, and its first detailed routing iteration
  ended with 15,355 violations. It was stopped in the second.
- `mfl_l1d_state`, large build, an earlier tree: not finished, last stage
  detailed routing. After global routing it had 15,959 cells, 1,955 um2 at
  40.2% utilization, no global routing overflow, and +53.0 ps setup and
  +43.9 ps hold slack at the slow corner with estimated parasitics. Detailed
  routing stood at 1,821 violations when the run was stopped.
- Not run on this tree: `mfl_store_set` and `mfl_l1d_arrays` (large build)
  and `mfl_l1d` (small build), and the store queue of this tree. Of these,
  the store-set predictor, the store queue and the whole L1D changed in this
  tree. No layout of the store queue has reached the end. The store buffer's
  run above is of its unchanged RTL.


Unit-level slack is not the block's, because the unit port budgets are
harsher than the neighbouring units in some places and milder in others.

## Known issues

Missed targets and failing tests. The measurement tests below run in
`make test` and must still miss their target (a pass is reported as an
error, so this list stays current); any failed value check in them still
fails.

- `make synth`, large build, commit 788d100: +219.0 ps of setup slack at
  the slow corner, against the project's margin of 250 ps, from
  `i_alloc_kind` through the age hold's rank of newly allocated loads to the
  LQ's registered issue-hold bits (`o_issue_hold[55]` of the hold unit). In
  the large build the previous-store hold takes every allocated load
  whenever the age hold applies, so that rank is never used there, and this
  tree ties it to zero in that build. The LQ unit tests pass on both builds
  with the change, but the large build has not been synthesized again, so
  the margin is not shown met. The other units' register inputs had at
  least +267.7 ps (the store pipe) in that run.
- `oldest_load_page_replay_into_dirty_set` (`dv/top/test_top_release.py`),
  both builds: the oldest load takes 57 cycles against 55 at one point of the
  sweep (two store-buffer misses to full sets of dirty lines ahead of it, the
  load issued 21 cycles after the last store's commit, its first pass
  replayed by an older store at its page offset on another page). Its early line request allocates an MSHR
  whose dirty victim read waits for a writeback buffer, because the two
  buffers hold the Writebacks of the store-buffer misses ahead. The read
  becomes valid two cycles after the Writeback of the load's own line and
  leaves on A 15 cycles after the load's issue. The early request's MSHR
  answer is dropped when the replay's miss reaches the entry first, so the
  load asks again, which costs one of the two cycles. Other points of the
  sweep meet the bound.
- The half-oldest group of `throughput_loop_third_stores_half_oldest`
  (bodies 70 to 79) met both targets on the RTL before the previous-store
  hold too (worst 1.804 loads), so only the random-pick group of that test
  showed the miss that the hold mends. Bodies 100 to 129 of a run outside the
  suite, under both pickers, missed before the hold and meet the targets with
  it.
- The stress of `oldest_load_bound_two_sets` gives each doubleword of a page
  one access size, so no load is partly covered by an older store. A run
  outside the suite with the size drawn for every access (seeds 211 to 235)
  gave 35 of 3,052 episodes over the bound on the large build, worst 132
  cycles, 33 of them with an older store that partly covers the load, which is
  the case of `oldest_load_partial_cover_late_commit` below and needs the
  ownership prefetch. The small build passed that run.
- `oldest_load_partial_cover_late_commit`, both builds: the oldest load
  takes 70 to 71 cycles against 64 (L2 latency 40 plus 24) when it issues
  while a store that partly covers it waits to retire behind eight stores to
  absent lines, whose ownership reads leave only as they enter the store
  buffer. The ownership prefetch that should close it (a ReadUnique or
  Upgrade when a store's address resolves, a ReadUnique for the oldest load's
  early request, and a wake of refused loads by an MSHR freeing) is
  specified in *Mudflat-LSU microarchitecture* (Ownership prefetch),
  model-checked (`make model`, prefetch scope of the controller model) and
  reviewed before its RTL (findings 7.1 to 7.6), but its RTL is not built.
  Its tests in `dv/top/test_top_prefetch.py` (`prefetch_on_store_address`,
  `prefetch_races_probe_and_victim`, `store_flushed_during_prefetch`, both
  builds) fail for want of the request and are listed as known issues. The
  burst test of the same file passes.
- Layout (`make pnr`): of the 15 layouts of `PNR_LAYOUTS`, six have reached
  the end with a passing report (alloc, l1d ack, sequencer, the probe unit
  and the L1D controller from this tree's RTL, and the store pipe from older
  RTL), each with every
  net routed, no DRC violation and no negative slack at either corner. The
  load pipe again routed with no DRC violation and no negative slack, but its
  report fails because two loaded input ports have no extracted parasitics.
  The L1D controller, changed in this tree, was laid out again and passed
  its report with +37.1 ps of setup slack at the slow corner. The MSHRs ran
  to the end for the
  first time, every net routed with no DRC violation, but with -184.8 ps of
  setup slack at the slow corner on an input-to-output path of the unit under
  the unit port budgets (`i_owed` to `o_wbread_req_line`), and 64 of its
  loaded input ports have no extracted parasitics. The load queue
  (small build) of this tree was in detailed routing at landing, and the
  store queue of this tree, the store-set predictor and the whole L1D were
  not laid out from their new RTL. The others are listed under Layout with their
  last stage and best figures. The L1D controller's pins are spread to every
  other track on a die at 20% utilization, and it and the store queue are
  placed at a density of 0.45 instead of 0.60 (`syn/pnr.mk`). Detailed routing
  on this shared machine got about one core a run, and the settings of
  `syn/pnr.mk` have not been shown to shorten it.
- `make model`: the controller model with the prefetch scope took 774 s on two
  threads of a heavily loaded machine (3,168,471 states, no error), past the
  five-minute limit for a model, and has not been cut down. `make model` runs it on every hardware thread, where it
  was not timed on this tree.

Weaknesses found and left open:

- An SC whose write is cancelled in its announcement cycle has already
  cleared the reservation, so it fails when it runs again unless a new LR
  comes first. An interrupt landing on the announcement of every try would
  keep such a loop from finishing. A cancelled AMO still updates the PLRU
  bits, which is replacement state only.
- A flush that removes an AMO or SC after its announcement is a protocol
  violation caught only by an assertion, and no negative test drives it.
- A loop with a load between its LR and SC (not a constrained LR/SC loop)
  can lose its reservation each time the load is the oldest and misses into
  a set with every other way reserved.
- The oldest load asleep on a partly covering store asks for its line, but a
  line already present when it starts waiting is not kept from victims, and
  its request can delay a store-buffer write by one arbiter slot. Its
  request is a ReadShared, so an older store-buffer write to the same line
  is refused while the held CompAck waits (up to 32 cycles) and then needs
  an Upgrade, a second L2 round trip (review finding 6.2). A held
  load behind a FENCE that waits on a full store buffer has the same
  two-round-trip shape, which the latency bound does not count because the
  load has not issued.
- A store on a synonym page whose VA[19:12] differ from the load's is
  forwarded correctly, but the load's data RAM read is wasted.
- The store-set predictor clears an LFST entry whose store a flush removes,
  so the set forgets its older surviving stores until its next store, and a
  violation that arrives while one pair trains and another waits is not
  learned (its load is still held on the youngest older SQ entry). Both cost
  only flushes.
- A load that reads its store only after four later stores have left the
  SQ is not a near miss, and a near miss found by a store's resolve search is
  dropped when every near-miss port is busy, so such pairs are still learned
  at a flush. The hold of a near-miss load on the youngest older SQ entry
  covers an older store only when that store resolves first.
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
- A load that becomes the oldest after its MSHR's CompAck has left and before
  its replay is kept only from the next cycle, so a victim chosen in C1 in
  that cycle can still take its line.
- The age hold leaves only the oldest load per pipe that waits for its first
  issue free while at most half of the LQ is free. If those loads wait
  for operands in the scheduler (a load behind a long miss, for example), the
  younger independent loads are held too, so their misses start later and the
  load pipes can idle until the old loads are ready. No test measures that
  loss of memory-level parallelism.
- An oldest load's miss that takes the last free MSHR keeps it when a flush
  removes the load after its read has left on A, because a read on the L2
  cannot be recalled. A load that becomes the oldest before that grant then
  finds every MSHR busy. Traced in streams of the two- and three-set
  stresses with mispredicted paths (streams 5047, 5055, 5058 and 6192, small
  build, 61 to 69 cycles against 55 on the RTL before the age hold started
  from half the LQ free). With this tree's issue order those streams meet
  the bound, and no stream of the suite reaches the case now.
- The L1 ends the oldest load's privileges with its own compare of the flush
  ROB id against the oldest load's ROB id, which the LQ registers, so that
  the kill does not wait for the LQ's kill vector. For the MSHR marks, which
  follow the LQ's pointer from the cycle before, this is exact only while the
  ROB never flushes back to a load that has retired. An assertion checks
  the kill bit against the LQ's kill vector in simulation, and nothing
  proves it.
- A store-buffer write refused for a fill beat no longer holds back the
  oldest load's read. Instead the write waits in C0 until that read's grant
  has been written into its way, so the store buffer's port can wait up to
  one L2 round trip for it.
- In the cycle of a flush that removes the oldest load, the victim read and
  fill picks, the front fill's set reservation and the Writeback order on C
  still use the MSHR marks from flops, because they feed the C0 arbiter and
  the kill vector arrives late. None of them takes an MSHR or a buffer in
  that cycle. A mark still ends one cycle after the LQ names a new oldest
  load when the old one completes.
- While the oldest load's MSHR waits for a victim read that has no free
  writeback buffer, the read is not shown to the arbiter, so a store-buffer
  write can enter that set in the cycle before a buffer frees and the read
  then waits two more cycles. `oldest_load_page_replay_into_dirty_set`
  (Known issues) shows the buffer wait, and no test isolates the store-buffer
  write.
- The previous-store hold waits for the older store's data as well as its
  address, because the LQ sees only `sq_st_ready`. A load behind a store
  whose data comes late (from a miss, for example) waits for that data even
  when the addresses differ. The hold also looks only at the youngest older
  store, so a scheduler that resolves STAs out of order can still run a load
  past an older unresolved store. No test measures either case.
- The set of the oldest load is kept from younger loads' miss requests only
  once its line is known, so a younger request can still take the set in
  C1 and C2 just before the oldest load's first request when that load's
  first pass has not translated its line.
- A probe keeps to the set reservation of the oldest load's fill only in its
  first 8 cycles and from the grant's last beat until the fill enters. When
  the last beat comes 8 or more cycles after the first, a probe picked in the
  last beat's cycle delays that fill by one cycle, which counts against the
  oldest load's 24 cycles. No run has shown it.
- The LR window's late yield to a miss that becomes the oldest in its C2
  cycle (design review 9.3) is tested only in the L1 testbench. The top-level
  tests have not reached that shape.
- The CompAck of an MSHR that the oldest load sleeps on is not held for it,
  because the line is kept instead, and a hold on the small build kept MSHRs
  from the next oldest load's miss (64 and 56 cycles against 55 in
  `oldest_load_bound_random`). A probe can still take such a line, which
  the bound of the requirements allows.
- *Mudflat-LSU interface*, CompAck timing, bounds the CompAck from the
  grant's last beat only when the fill enters the controller at once. A fill
  that waits behind another fill, an operation on its set, an atomic's write, the oldest load's miss or a victim read that the oldest load's read waits for adds those cycles, and no fixed bound on that wait is given.
- The formal proofs read copies of the RTL without the units' assertion
  statements. The copy script keeps the logic after a module's
  `// ASSERTIONS` label and removes only assertion statements. The proofs
  leave out DTLB misses, atomic entries, store-set links, the second load
  pipe and the SQ's `o_fwd_alone` and page-hint outputs, which only the
  simulation tests check. The M07 and M49 equivalence proofs cover the
  traffic of their drivers only.
- The gate-level test (`make gate_test`) runs in Verilator, which has two
  states, so it cannot show unknown values. The large build has not been
  simulated at gate level, and whether its netlist fits this machine in
  Icarus or Verilator has not been tried.
- The testbench sees only through values whether a committed store reached
  the L1 exactly once, and it cannot tell which loads the predictor holds or
  how long the LR window lasts.
- The unit testbenches use models written by the same engineers as the RTL,
  including the SQ model's handling of the lone-store check. The top-level
  model and tests were written from the specification alone. The sequencer
  was reviewed after its RTL was written.

## Mudflat-TLB

Mudflat-TLB translates the addresses of one core: RV64 with Sv39 and Sv48,
and the hypervisor extension's two-stage translation (VS-stage over G-stage
Sv39x4 and Sv48x4). Each client port has a small L1 TLB of its own, backed
by one shared L2 TLB and one page-table walker. Across a cluster, every core
has one instance and the instances are joined in a ring that carries
shootdowns, so a broadcast fence takes effect in every core's TLBs and
completes only once every core has applied it and drained. The ports, timing,
fence contract and resets are specified in `doc/tlb_interface.rst`, the
units in `doc/tlb_microarchitecture.rst` and the tests in
`doc/tlb_verification.rst`.

| Build | Data ports | L1 per port | L2, 4 KiB pages | L2 superpages | Walks | Walk caches | G-stage TLB | File list |
|---|---|---|---|---|---|---|---|---|
| large | 3 | 32 | 1,024, 4-way, one macro per way | 32 | 4 | 16 per stage | 16 | `rtl/mfl_tlb_large.f` |
| small | 2 | 16 | 512, 4-way | 16 | 2 | 8 per stage | 8 | `rtl/mfl_tlb_small.f` |

```
  data ports (LSU's DTLB ports)   fetch     fences, drain      ring in/out
        |      |      |             |             |                 |
   +--------+--------+--------+ +--------+  +-------------+   +-------------+
   | L1 TLB | L1 TLB | L1 TLB | | L1 TLB |  | mfl_tlb_    |<->| mfl_tlb_    |
   +--------+--------+--------+ +--------+  | shoot       |   | ring        |
        misses |    ^ fills                 +-------------+   +-------------+
               v    |                        stop, mark, apply
   +-----------------------------------------+      |
   | mfl_tlb_l2: arbiter, 4-way RAM part,    |<-----+
   | superpage CAM, miss table, sweep        |
   +-----------------------------------------+
               | walks    ^ results
               v          |
   +-----------------------------------------+
   | mfl_tlb_walk: contexts, step pipeline,  |---> PTE reads (tagged,
   | walk caches, G-stage TLB, PMP check     |<--- out of order)
   +-----------------------------------------+
```

Features:

- Data ports that are exactly the LSU's DTLB ports (answer in the next cycle
  from flops, no ready, one refill pulse for every data port), plus a
  guest-page-fault bit, the faulting guest physical address and whether the
  fault was on a page-table read. One fetch port of the same shape.
- Entries tagged with their translation regime (M, S/U Bare, S/U under satp,
  VS under vsatp and hgatp, G-stage only), ASID and VMID, so a change of
  privilege, satp or vsatp mode, SUM or MXR takes effect without a fence.
- Permission checks of both stages and PMP (16 entries, OFF, TOR, NA4,
  NAPOT, L bit, 4 KiB granularity) on every PTE read and final page. Svade:
  A and D are checked, never written. Svnapot and Svpbmt bits are reserved.
- Faults ranked as the privileged architecture ranks them, buffered per port
  with a tag of regime, privilege, ASID, VMID and access kind, answered once,
  cleared by every context change and removed by the fences that could
  change them.
- Miss queues of four entries merged by page, an L2 miss table that starts
  one walk per page for every waiting port, and hits served under misses. A
  miss that finds every walk in use is held for its port, and freed walks go
  to the held misses in the order in which they were held.
- Native, nested, G-stage-only, Bare and M-mode walks, per-stage walk caches
  and a G-stage TLB, and tagged PTE reads answered in any order.
- SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA with every operand combination,
  local or broadcast. An accepted fence stops the L2's intake and marks every
  lookup and fill in flight and every walk whose result it could remove (by
  regime, ASID, VMID and page), and a marked result installs nothing. An
  address fence looks up one L2 set unless split entries exist, and a fence
  by ASID or VMID sweeps the L2's used sets one a cycle.
- A ring stop with INVAL and SYNC messages, parked SYNCs per origin,
  injection that cannot starve, and a reset of its own that keeps the ring
  moving while its core is in reset.

Measured results, each from its test in `make test` (`dv/tlb`) unless named:

| Measurement (test) | Large | Small | Target |
|---|---|---|---|
| L1 hit answered (`l1_hit_next_cycle`) | next cycle | next cycle | next cycle |
| L2 hit, refill pulse after the L1 miss answer (`l2_hit_refill_by_fifth_cycle`) | 4 cycles | 4 cycles | by the fifth |
| Walk, PTE response to the next PTE request, native and nested (`walk_overhead_native`, `walk_overhead_nested`) | 3 cycles | 3 cycles | 3 |
| Walk, last PTE response to the refill pulse (same tests) | 5 cycles, and 7 when a nested walk's final G-stage step hits the G-stage TLB (from the RTL's stages, not measured by these tests) | 5 cycles, 7 in the same case | 3 |
| Cold walk in the walker alone, cycles per PTE read beyond the memory latency, with its start and result (`dv/unit/tlb_walk`, `test_walk_overhead`) | native Sv48 3.25, nested Sv48 over Sv48x4 3.04 | | 3 |
| PTE reads in flight with hits served meanwhile (`four_walks_hits_under_misses`) | 4, 87 hits meanwhile | 2 | 4 (large) |
| Local fence of any scope, worst of ten kinds and scopes, on an L2 with entries in few sets, so not a full sweep (`local_fence_latency`) | 42 cycles | 17 cycles | 300 (large) |
| Broadcast fence on four nodes with drains answered at once, worst of six, same kind of L2 (`broadcast_fence_latency`) | 50 cycles | 35 cycles | 350 |
| Random traffic, answers checked in 6,000 cycles (`random_traffic`, run alone) | 1,409 | 1,362 | test floor 2,000 |
| Fences done under fences and PTE writes at 0.03 a cycle each (`fences_race_lookups_fills_and_walks`, run alone) | 193, every access answered | 184, every access answered | test floor 40, every access answered |
| The same at 0.004 a cycle each (`fences_race_at_answer_limit`, run alone) | 36, every access answered | 39, every access answered | test floor 20, every access answered |
| Broadcasts done on four nodes, fences and PTE writes at 0.01 a cycle each (`ring_random_broadcasts`, run alone) | 90, every access answered | 94, every access answered | test floor 20, every access answered |
| Line and branch coverage of the TLB's RTL, TLB and combined tests merged (`make coverage`) | 98.2% / 98.6% | 98.1% / 98.4% | 90% each |
| Protocol models (`make model`) | fill pipeline: 704,486 states, no error; ring: 360,592 states, no error, 49 s | | under 5 minutes each |
| Formal (`make formal`) | a walk or lookup that a fence names installs nothing: no failure in 40 cycles from reset (bounded, page numbers with one free bit per level and one-bit ASIDs and VMIDs, about 5 minutes), covers reached; a SYNC returns within its bound: no violation to a depth of 20 cycles from reset on two stops (bounded, bound 14 cycles); the proof for every depth did not decide | | proofs at small sizes |
| Mutants of the TLB's units (`make mutants`, in `make ci`) | 20 rows, M60 to M79, all run on this tree: 17 killed, 3 proved equivalent (M71, M77, M79, each proof run by `make mutants` and passing) | | every survivor tested, proved or waived (at most two) |
| Synthesis (`make synth SYNTH_TOP=tlb`) | not run on this tree's RTL. On an earlier tree it did not finish: the technology mapping of the flat large build ran for over 90 minutes on the shared machine and had not ended. `mfl_tlb_l1` alone, synthesized by the flow with the same config and SDC outside the make target, has 38,175 cells and 5,686 um2, +919 / +1,346 ps setup and +99 / +49 ps hold slack before placement | stopped, to keep memory for the CI measurement | 400 MHz |

Known issues of the translation block:

- The refill pulse of a walk comes 5 cycles after its last PTE response
  against the plan's 3 (`walk_overhead_native`, `walk_overhead_nested`,
  known issues on both builds), after two attempts: the walker now gives its
  result one cycle after the last response, and an earlier fill of walk
  results in the L2 cut its lookup throughput and was taken back. The L2
  fills a walk result three cycles after taking it.
  A nested walk whose last PTE read is the VS-stage leaf and whose final
  G-stage step hits the G-stage TLB gives its pulse 7 cycles after that
  response, because the final address passes through the walker's lookup
  and check stages first. These tests do not measure that case.
- `random_traffic` (known issue, both builds): every access is answered,
  but 1,409 (large) and 1,362 (small) answers are checked in 6,000 cycles
  against the test's floor of 2,000. A fence now drops only the walks that
  it names. A faulting access still walks every time, because a fault is
  answered once, and what limits the count now has not been traced.
- A sweep of an L2 whose every set holds an entry takes 258 cycles after the
  apply in the large build, and no test measures it, since the fence latency
  tests fill few sets.
- The L2 fill pipeline model does not include the holds of refused misses
  or the fence-scoped marks of walks.
  The review made after the holds' RTL found two faults in them, both open
  (findings 8.4 and 8.5): holds of accesses that the core has flushed keep
  every freed walk from live misses until they lapse after 32 cycles
  outside a stop, and the interface and the microarchitecture give
  different rules for a held miss that comes back while no walk is free.
- The ring's SYNC return bound is checked to 20 cycles from reset on two
  stops only. The proof for every depth of three stops did not decide within
  15 minutes, and the bounded check covers only SYNCs that start in the first
  few cycles after reset. The same property runs as an assertion in
  Verilator (three seeds of 200,000 cycles, no failure).
- The TLB's suite takes about 18 minutes on two cores from a clean build,
  14 of them in the four Verilator builds of the one-node and four-node
  wrappers, against an aim of 5.
- The walker's main file has about 1,000 lines, past the split guideline.
  The PMP registers are read live by the walker rather than snapshotted at a
  walk's start, and a guest physical address too wide for the G stage is
  reported in its low 50 bits only. The walker's `o_walk_ready` depends on
  `i_rst_n` combinationally, so that a walk can be taken in the first cycle
  after reset.
- The L2 does not know MXR, so a load of an execute-only G-stage page that
  MXR allows walks each time its L2 entry is looked up.
- The combined test leaves out resets in mid-traffic, PMP and context
  changes within a program, the fetch port and broadcast fences. Its random
  streams never change a PTE (only the T4 case does), they leave out pages
  whose load and store answers differ, and loads younger than a pending
  fence are held, so a load reading through a stale entry is not exercised.

## Using Mudflat-LSU with Mudflat-TLB

The LSU's DTLB ports connect to the TLB's data ports port for port: the
LSU's `o_tlb_req_valid`, `o_tlb_req_vpn` and `o_tlb_req_store` to the TLB's
`i_data_req_*`, and the TLB's `o_data_resp_hit`, `_ppn`, `_page_fault`,
`_access_fault`, `_guest_fault`, `_gpa` and `_gpa_implicit` and
`o_data_refill` to the LSU's `i_tlb_resp_*` and `i_tlb_refill`. Port p is
load pipe p and the last port is the store pipe. The large LSU (two load
pipes, three DTLB ports) goes with the large TLB (three data ports) in the
performance core, and the small LSU (one load pipe, two ports) with the
small TLB in the efficiency core. Both come from the define
`MFL_BUILD_SMALL`, so one core's file lists are the LSU's and the TLB's lists
of the same build. The TLB's PTE reads go to the same coherent L2 as the
LSU's misses, and the core keeps the fence contract: it sends a fence at the
ROB head once its older stores have reached the L1, and flushes and
refetches everything younger when the fence is done.

`dv/combined` checks the pair in both builds (`make test`,
`dv/combined/test_combined.py`): page tables live in the L2 model's memory
and PTE reads are served from it coherently (a line that the L1 holds dirty
is probed), Sv39 and Sv48 streams with superpages and faults, guest streams
under two-stage translation (Sv39 over Sv39x4, Sv48 over Sv48x4, G-stage
only), many pages that force DTLB misses under load traffic, SFENCE.VMA and
HFENCE forms inside the streams, and the case of review finding T4 (a store
writes a new PTE for page X, `sfence.vma X` follows, and a younger store to
X reaches the new page). Every load value, exception cause, tval and htval
is checked against the two reference models. All 12 tests pass on both
builds.
