import os
import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "common"))

import cocotb  # noqa: E402

from env import AddressPool, Knobs, LsuEnv, MemOp  # noqa: E402
from env.config import LINE_BYTES, LOAD, PAGE_BYTES, STA, STD  # noqa: E402
from env.model import store_dependences  # noqa: E402
from env.streams import aliasing_loop, alternating_store_loop, random_mix  # noqa: E402
from scripted import EAGER, ScriptedCore, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_S = 600

FLUSHES_PER_1000_LOADS = 1.0
TRAINING_OPS = 1000
BASE = 0x8000_0000

# Each test keeps its PCs apart in the low twelve bits, so that a table
# entry trained by one test is not read by the next.
PC_RANDOM = 0x1100
PC_ISSUE_AFTER_ALLOC = 0x1200
PC_LATE_STORE = 0x1300
PC_SET_ORDER = 0x1400
PC_FLUSH_SWEEP = 0x1500
PC_RESET = 0x1600
PC_FIRST_CYCLE = 0x1700
PC_RESET_AT_FLUSH = 0x1800


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_predictor(build):
    import runner
    runner.run("top_predictor", "mfl_lsu", "test_top_predictor", HERE, build=build)


# ENVIRONMENT

class HoldingCore(ScriptedCore):
    """Scripted core stub whose scripted loads also wait while their hold bit is set.

    `load_issues` keeps (op index, allocation cycle, issue cycle) of every
    load issue of the program, across the allocations that flushes repeat.
    """

    def load_program(self, ops, expects, results):
        super().load_program(ops, expects, results)
        self.load_issues = []

    def _scripted(self, uop):
        if uop.kind == LOAD and (self.hold_now >> uop.lq) & 1:
            return False
        return super()._scripted(uop)

    def _issue(self, c, uop, pipe, flush):
        super()._issue(c, uop, pipe, flush)
        if uop.kind == LOAD and not uop.wrong:
            self.load_issues.append((uop.index, uop.alloc, c))


class FullGroups:
    """Random source of the core stub that always sends groups of the widest size."""

    def __init__(self, rng, width):
        self.rng = rng
        self.width = width

    def randint(self, low, high):
        if low == 1 and high == self.width:
            return high
        return self.rng.randint(low, high)

    def __getattr__(self, name):
        return getattr(self.rng, name)


def make(dut, seed, knobs=None, pages=None):
    env, _, recorder = scripted_env(dut, BUILD, seed, (knobs or EAGER).but(), pages=pages, log=dut._log)
    env.core = HoldingCore(env.cfg, env.knobs, env.rng, env.sb, env.counters, env._wrong_path)
    return env, env.core, recorder


def region(first_set, count, tag):
    return [BASE + tag * PAGE_BYTES + ((first_set + k) % 64) * LINE_BYTES for k in range(count)]


async def warm(env, lines):
    env.core.clear_script()
    await env.run([MemOp("load", line, 3) for line in lines])
    await env.idle(16)


def figure(dut, name, text):
    dut._log.info("FIGURE %s %s: %s", name, BUILD, text)


def loop_split(ops_per_iteration):
    """Whole iterations covering the first 1,000 ops."""
    return -(-TRAINING_OPS // ops_per_iteration)


class Phase:
    """Counter deltas and per-load figures of one program run."""

    def __init__(self, env, ops, results, pages, start, before, load_issues):
        after = env.counters.as_dict()
        self.delta = {name: after[name] - before[name] for name in after}
        self.cycles = env.cycle - start
        self.loads = sum(op.is_load for op in ops)
        self.flushes = self.delta["order_flushes"]
        self.rate = 1000 * self.flushes / max(1, self.loads)
        store_of = store_dependences(ops, pages, window=16)
        self.aliasing = [(results[i], results[s]) for i, s in enumerate(store_of) if s is not None]
        passes = [len(r.wakeups) for r in results if r.op.is_load and r.cause is None]
        self.passes = sum(passes) / max(1, len(passes))
        self.alias_passes = sum(len(load.wakeups) for load, _ in self.aliasing) / max(1, len(self.aliasing))
        self.waiting_passes = [(load, store) for load, store in self.aliasing if waiting_pass(load, store)]
        aliasing_indices = {i for i, s in enumerate(store_of) if s is not None}
        self.eager_alias = sum(issue == alloc + 1 for index, alloc, issue in load_issues if index in aliasing_indices)

    def text(self):
        return (f"{self.flushes} ordering flushes over {self.loads} loads ({self.rate:.2f} per 1,000), "
                f"{self.passes:.3f} passes per load, {self.alias_passes:.3f} per aliasing load "
                f"({len(self.aliasing)}), {len(self.waiting_passes)} aliasing loads entered a pipe before "
                f"their store's data, {self.eager_alias} aliasing-load issues in the cycle after allocation, "
                f"{self.delta['held_load_cycles']} held load-cycles, "
                f"{self.delta['alloc_stall_cycles']} allocation-stall cycles, {self.cycles} cycles")


def waiting_pass(load, store):
    """True when a pass of the load that did not deliver entered a pipe before its store's STD issued.

    A pass enters three cycles before its wakeup. The hold bits come from
    flops, so a load released by its store's data enters no earlier than the
    cycle after the STD.
    """
    for cancel in load.cancels:
        entered = cancel - 3
        if store.std_issue is None or store.std_issue >= entered:
            return True
    return False


async def run_phase(env, ops):
    before = env.counters.as_dict()
    start = env.cycle
    results = await env.run(ops)
    assert all(result.done for result in results)
    return results, Phase(env, ops, results, env.pages, start, before, env.core.load_issues)


# DESIGN-REVIEW FINDING 7

@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def issue_after_allocation(dut):
    """Aliasing loads issued in the cycle after their allocation, on a loop with recurring pairs.

    Each store's address waits for a load, and its aliasing load is ready
    one cycle after allocation, so without a prediction it runs ahead of the
    store and is flushed. After the first 1,000 ops the ordering flushes
    must stay below one per 1,000 loads.
    """
    rng = random.Random(41)
    env, core, recorder = make(dut, 41, EAGER.but(alloc_width=2))
    await env.start()
    load_lines, store_lines = region(0, 32, 6), region(32, 32, 6)
    await warm(env, load_lines + store_lines)
    options = dict(pairs=2, address_depth=1, pc_base=PC_ISSUE_AFTER_ALLOC)
    body = aliasing_loop(rng, 1, load_lines, store_lines, **options)
    core.clear_script()
    _, training = await run_phase(env, aliasing_loop(rng, loop_split(len(body)), load_lines, store_lines, **options))
    _, measured = await run_phase(env, aliasing_loop(rng, 500, load_lines, store_lines, **options))
    figure(dut, "issue_after_allocation", f"training: {training.text()}")
    figure(dut, "issue_after_allocation", f"after training: {measured.text()}")

    assert training.eager_alias, "no aliasing load issued in the cycle after its allocation"
    assert training.flushes, "the loop raised no ordering flush to train on"
    assert measured.rate < FLUSHES_PER_1000_LOADS, (
        f"{measured.rate:.2f} ordering flushes per 1,000 loads after training")


# DESIGN-REVIEW FINDING 8

@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def late_store_passes(dut):
    """Aliasing pairs whose store has a late address and much later data, on a recurring loop.

    The address waits for one load and the data for a chain of four, so a
    load sent again after its ordering flush finds the store without data.
    After training, a load predicted to wait must stay out of the pipes
    until its store has data, so no aliasing load makes a pass that entered
    before its store's STD. Passes per load are reported.
    """
    rng = random.Random(42)
    env, core, recorder = make(dut, 42, EAGER.but(alloc_width=2))
    await env.start()
    load_lines, store_lines = region(0, 32, 7), region(32, 32, 7)
    await warm(env, load_lines + store_lines)
    options = dict(pairs=2, address_depth=1, data_depth=4, pc_base=PC_LATE_STORE)
    body = aliasing_loop(rng, 1, load_lines, store_lines, **options)
    core.clear_script()
    _, training = await run_phase(env, aliasing_loop(rng, loop_split(len(body)), load_lines, store_lines, **options))
    _, measured = await run_phase(env, aliasing_loop(rng, 300, load_lines, store_lines, **options))
    figure(dut, "late_store_passes", f"training: {training.text()}")
    figure(dut, "late_store_passes", f"after training: {measured.text()}")

    late = sum(store.std_issue > load.alloc + 1 for load, store in measured.aliasing)
    assert training.flushes, "the loop raised no ordering flush to train on"
    assert late >= 0.9 * len(measured.aliasing), (
        f"only {late} of {len(measured.aliasing)} stores had no data in the cycle after their load's allocation")
    early = [(hex(load.op.pc), load.issue, load.cancels, store.std_issue) for load, store in measured.waiting_passes]
    assert not early, (f"{len(early)} aliasing loads entered a pipe before their store's data after training "
                       f"(PC, issue, cancels, STD issue): {early[:4]}")


# SECOND REVIEW, CASE 6

@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def set_resolving_out_of_order(dut):
    """Two stores of one store set resolving out of order: a[i] is stored and a[i-1] loaded.

    Every second store takes its address from a two-load chain, so it
    resolves after the next iteration's store. The load of the next
    iteration predicts that early store and must also wait for the older,
    unresolved one. After training, ordering flushes stay below one per
    1,000 loads.
    """
    rng = random.Random(43)
    env, core, recorder = make(dut, 43, EAGER.but(alloc_width=2))
    await env.start()
    load_lines, array_lines = region(0, 16, 8), region(16, 16, 8)
    await warm(env, load_lines + array_lines)
    iterations = int(loop_split(3.5))
    core.clear_script()
    training_ops = alternating_store_loop(rng, iterations, load_lines, array_lines, pc_base=PC_SET_ORDER)
    _, training = await run_phase(env, training_ops)
    measured_ops = alternating_store_loop(rng, 800, load_lines, array_lines, first=iterations, pc_base=PC_SET_ORDER)
    _, measured = await run_phase(env, measured_ops)
    figure(dut, "set_resolving_out_of_order", f"training: {training.text()}")
    figure(dut, "set_resolving_out_of_order", f"after training: {measured.text()}")

    assert training.flushes, "the loop raised no ordering flush to train on"
    assert measured.rate < FLUSHES_PER_1000_LOADS, (
        f"{measured.rate:.2f} ordering flushes per 1,000 loads after training")


# TRAINING AGAINST A PARTIAL FLUSH

@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def training_with_partial_flush(dut):
    """A partial flush in each cycle around a violation that trains the predictor.

    The load runs two cycles before an older STA to its bytes, so the STA's
    search finds it and trains. A flush from the load, from the store or
    from a younger load is sent from the STA's issue to three cycles after
    its completion, which covers the training stall. The ROB answers the
    ordering-flush request four cycles late, so that the swept flush comes
    first. Each point uses new PCs, and the pair then runs twice more
    unscripted.
    """
    env, core, recorder = make(dut, 44)
    await env.start()
    line, other = region(40, 2, 9)
    await warm(env, [line, other])
    sta_at = 6
    point = 0
    reruns = []
    for target_name, target in (("load", (1, LOAD)), ("store", (0, STA)), ("younger", (2, LOAD))):
        for offset in range(0, 8):
            pc = PC_FLUSH_SWEEP + 16 * point
            point += 1
            ops = [MemOp("store", line, 3, data=0x7E57_0000 + point, pc=pc),
                   MemOp("load", line, 3, pc=pc + 4),
                   MemOp("load", other, 3, pc=pc + 8)]
            where = f"flush from the {target_name} at STA {offset:+d}"
            core.clear_script()
            core.issue(0, STD, 0)
            core.issue(0, STA, sta_at)
            core.issue(1, LOAD, sta_at - 2)
            core.issue(2, LOAD, sta_at - 1)
            core.flush(sta_at + offset, *target)
            core.hold(0, sta_at + 10)
            env.knobs.order_flush_delay = (4, 4)
            results = await env.run(ops)
            env.knobs.order_flush_delay = (0, 0)
            assert core.flush_log, f"{where}: the flush was not sent"
            flush_cycle = core.flush_log[0][0]
            assert flush_cycle == core.t0 + sta_at + offset, where
            assert core.scripted_issue.get((1, LOAD), (None,))[0] == core.t0 + sta_at - 2, (
                f"{where}: the load did not run ahead of the STA")
            load = results[1]
            assert load.value == load.expect.value, where
            if target_name == "younger":
                assert load.attempts == 2, f"{where}: the violation was dropped"

            # The same pair again, eager, with fresh data
            core.clear_script()
            before = env.counters.order_flushes
            for k in range(2):
                again = [MemOp("store", line, 3, data=0xA9A1_0000 + 16 * point + k, pc=pc),
                         MemOp("load", line, 3, pc=pc + 4),
                         MemOp("load", other, 3, pc=pc + 8)]
                results = await env.run(again)
                assert results[1].value == results[1].expect.value, where
            reruns.append(env.counters.order_flushes - before)
            recorder.forget(env.cycle)
    await env.check_memory()
    figure(dut, "training_with_partial_flush",
           f"{sum(reruns)} ordering flushes over {2 * len(reruns)} eager reruns of trained pairs, "
           f"{env.counters.alloc_stall_cycles} allocation-stall cycles, longest "
           f"{env.counters.longest_alloc_stall}")


# RESET

async def run_until(env, ops, stop):
    """Run a program until `stop(env)` holds, whatever is in flight. False if it finished first."""
    env._prepare(ops)
    while not stop(env):
        if env.core.done():
            return False
        await env._cycle()
    return True


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def reset_with_trained_tables(dut):
    """Reset after the predictor has trained, in mid-traffic and within three cycles of an ordering flush.

    The tables may keep or lose their training. A reset near an ordering
    flush comes in the first iterations of a loop on new PCs, which the
    predictor has not seen. After each reset the trained loop runs again
    from the first cycle, and every value and the memory image must match
    the model.
    """
    rng = random.Random(45)
    env, core, recorder = make(dut, 45, EAGER.but(alloc_width=2))
    await env.start()
    load_lines, store_lines = region(0, 16, 10), region(16, 16, 10)
    options = dict(pairs=2, address_depth=1, data_depth=1, pc_base=PC_RESET)
    core.clear_script()
    await warm(env, load_lines + store_lines)
    _, training = await run_phase(env, aliasing_loop(rng, 170, load_lines, store_lines, **options))
    assert training.flushes, "the loop raised no ordering flush to train on"
    figures = []
    for point, (name, delay) in enumerate((("mid-traffic", None), ("at an ordering flush", 0),
                                           ("one cycle after one", 1), ("three cycles after one", 3))):
        if delay is None:
            await env.run(aliasing_loop(rng, 100, load_lines, store_lines, **options), stop_after=150)
        else:
            fresh = dict(options, pc_base=PC_RESET_AT_FLUSH + 0x100 * point)
            ops = aliasing_loop(rng, 100, load_lines, store_lines, **fresh)
            flushes = env.counters.order_flushes
            reached = await run_until(env, ops, lambda env: env.counters.order_flushes > flushes)
            assert reached, f"{name}: the loop ended without an ordering flush"
            for _ in range(delay):
                await env._cycle()
        await env.reset(2)
        first = env.cycle
        results, after = await run_phase(env, aliasing_loop(rng, 100, load_lines, store_lines, **options))
        assert results[0].alloc == first, f"{name}: nothing allocated in the first cycle after reset"
        figures.append(f"{name}: {after.text()}")
    await env.check_memory()
    for text in figures:
        figure(dut, "reset_with_trained_tables", text)


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def allocation_in_first_cycle(dut):
    """An aliasing store and load with trained PCs, allocated in the first cycle after reset.

    The pair trains first. After each reset the store and the load are
    allocated in the first cycle and issued as soon as they may, so the
    load either waits on its hold bit or runs and is flushed, and its value
    must be the model's.
    """
    rng = random.Random(46)
    env, core, recorder = make(dut, 46)
    core.rng = FullGroups(core.rng, env.knobs.alloc_width)
    await env.start()
    core.clear_script()
    for _ in range(6):
        address = BASE + 11 * PAGE_BYTES + 8 * rng.randrange(512)
        await env.run([MemOp("load", address + 64, 3, pc=PC_FIRST_CYCLE),
                       MemOp("store", address, 3, data=rng.getrandbits(64), dep=0, pc=PC_FIRST_CYCLE + 4),
                       MemOp("load", address, 3, pc=PC_FIRST_CYCLE + 8)])
    trained = env.counters.order_flushes
    assert trained, "the pair raised no ordering flush to train on"
    held = []
    for _ in range(4):
        await env.reset(2)
        first = env.cycle
        address = BASE + 11 * PAGE_BYTES + 8 * rng.randrange(512)
        results = await env.run([MemOp("store", address, 3, data=rng.getrandbits(64), pc=PC_FIRST_CYCLE + 4),
                                 MemOp("load", address, 3, pc=PC_FIRST_CYCLE + 8),
                                 MemOp("load", address + 8, 3, pc=PC_FIRST_CYCLE + 12)])
        assert results[0].alloc == first, "nothing allocated in the first cycle after reset"
        assert results[1].alloc == first, "the load was not allocated in the first cycle after reset"
        assert results[1].value == results[1].expect.value
        held.append(results[1].held)
    await env.check_memory()
    figure(dut, "allocation_in_first_cycle", f"{trained} ordering flushes in training, cycles the load "
                                             f"was held after each reset: {held}")


# RANDOM

async def random_run(dut, seed, knobs, count, pool_options, stream_options):
    rng = random.Random(seed)
    pool = AddressPool.small(rng, **pool_options)
    env = LsuEnv(dut, BUILD, seed, knobs, pages=pool.pages, log=dut._log)
    await env.start()
    ops = random_mix(rng, count, pool, pc_base=PC_RANDOM, **stream_options)
    results = await env.run(ops)
    lines = await env.check_memory()
    assert all(result.done for result in results)
    counters = env.counters
    figure(dut, f"random seed {seed}",
           f"{counters.cycles} cycles, {counters.loads_completed} loads, {counters.order_flushes} ordering "
           f"flushes, {counters.flushes_injected} injected flushes, {counters.replays} replays, "
           f"{counters.held_load_cycles} held load-cycles, {counters.alloc_stall_cycles} allocation-stall "
           f"cycles (longest {counters.longest_alloc_stall}), {lines} lines compared")
    assert counters.order_flushes, "no ordering flush, so the predictor had nothing to learn"
    assert counters.held_load_cycles, "no load was ever held, so the run did not exercise the predictor"


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def random_aliasing(dut):
    """Random loads and stores over three lines with 64 recurring PCs, eager issue and late store data."""
    knobs = Knobs(issue_delay=(1, 2), std_delay=(1, 12), oldest_first_rate=0.3, retire_rate=0.7)
    await random_run(dut, 141, knobs, 3000, {"lines": 3},
                     {"load_rate": 0.55, "dep_rate": 0.25, "data_dep_rate": 0.1})


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def random_aliasing_with_flushes(dut):
    """As above, with partial flushes, mispredicted paths, allocation in flush cycles and DTLB misses."""
    knobs = Knobs(issue_delay=(1, 3), std_delay=(1, 12), flush_rate=0.02, wrong_path_rate=0.03,
                  alloc_in_flush_rate=0.7, issue_in_flush_rate=0.5, order_flush_delay=(0, 4),
                  tlb_miss_rate=0.05)
    await random_run(dut, 142, knobs, 3000, {"lines": 4, "remap": True},
                     {"load_rate": 0.55, "dep_rate": 0.25, "data_dep_rate": 0.1})
