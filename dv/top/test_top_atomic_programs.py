import os
import random
import sys
from pathlib import Path
from types import SimpleNamespace

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "common"))

import cocotb  # noqa: E402
import pytest  # noqa: E402

from env import CheckError, Knobs, LsuEnv, MemOp, PageMap, RefModel  # noqa: E402
from env.config import (  # noqa: E402
    A_READ_UNIQUE, AMO_ADD, AMO_AND, AMO_MAX, AMO_MAXU, AMO_MIN, AMO_MINU, AMO_OR, AMO_SWAP,
    AMO_XOR, B_PROBE_INVALIDATE, BUILDS, C_PROBE_ACK_DATA, LINE_BYTES, PAGE_BYTES,
)
from env.core import Counters  # noqa: E402
from env.l2 import L2Model, add_to_word, take_if_free, word_at, word_bytes  # noqa: E402
from env.ports import Drive, Post  # noqa: E402
from env.scoreboard import Scoreboard  # noqa: E402
from programs.stream import program_stream  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
ROOT = Path(__file__).resolve().parents[2]
OUT = Path(os.environ.get("MFL_BUILD_ROOT", ROOT / "build")) / "top_atomic" / "programs"
TIMEOUT_MS = 20

FUNCTIONS = {"swap": AMO_SWAP, "add": AMO_ADD, "xor": AMO_XOR, "and": AMO_AND, "or": AMO_OR,
             "min": AMO_MIN, "max": AMO_MAX, "minu": AMO_MINU, "maxu": AMO_MAXU}
SIZE_W, SIZE_D = 2, 3

# A probe held off by a spinning LR is answered within 64 cycles of its
# arrival (interface, FENCE, AMO, LR and SC)
LR_WINDOW = 64
SPIN_LIMIT = 400               # LRs of one acquire before the loop counts as hung

# Every micro-op as soon as it may, so that LRs follow each other closely
PROMPT = Knobs(alloc_rate=1.0, issue_rate=1.0, oldest_first_rate=1.0, issue_delay=(1, 1),
               std_delay=(1, 1), retire_rate=1.0, order_flush_delay=(0, 0), rob_gap=(0, 0),
               alloc_in_flush_rate=0.0, issue_in_flush_rate=0.0, l2_latency=(16, 16),
               l2_wback_latency=(4, 4), l2_beat_gap_rate=0.0, l2_exclusive_rate=1.0)


def page_map(stream):
    """The program's pages on scattered physical pages."""
    vpns = {va // PAGE_BYTES for va in stream.image}
    vpns |= {op.addr // PAGE_BYTES for op in stream.ops if op.addr is not None}
    return PageMap({vpn: 0x6_0000 + ((vpn * 0x3B9) & 0xFFFF) for vpn in sorted(vpns)})


def preload(env, image):
    """Write the program's initial memory into the L2 model and the reference model."""
    lines = {}
    for va, value in image.items():
        pa = env.pages.translate(va)
        env.model.mem[pa] = value
        line = pa >> 6
        if line not in lines:
            lines[line] = bytearray(env.l2.line(line))
        lines[line][pa & 63] = value
    env.l2.memory.update(lines)


def env_op(op, data=None, deps=None):
    """The environment's operation for one traced operation.

    `deps` maps trace indices to positions in the program sent, and a
    producer outside it is dropped, so the traced value is used.
    """
    deps = deps or {}
    dep = deps.get(op.base_producer)
    data_dep = deps.get(op.data_producer) if op.kind == "store" else None
    value = op.data if data is None else data
    if op.kind == "fence":
        return MemOp("fence", 0, SIZE_D, pc=op.pc)
    if op.kind == "load":
        return MemOp("load", op.addr, op.size, ext=op.ext, imm=op.imm, dep=dep, pc=op.pc)
    if op.kind == "store":
        return MemOp("store", op.addr, op.size, data=value, imm=op.imm, dep=dep, data_dep=data_dep, pc=op.pc)
    func = FUNCTIONS[op.function] if op.kind == "amo" else AMO_SWAP
    return MemOp(op.kind, op.addr, op.size, data=value, dep=dep, pc=op.pc, func=func)


def env_ops(ops):
    deps = {op.index: position for position, op in enumerate(ops)}
    return [env_op(op, deps=deps) for op in ops]


def line_of(env, va):
    return env.pages.translate(va) // LINE_BYTES


async def idle_until(env, condition, what, limit=3000):
    start = env.cycle
    while not condition():
        if env.cycle - start >= limit:
            env.sb.fail(env.cycle, f"not reached within {limit} cycles: {what}")
        await env.idle(1)


async def agent_read(env, line):
    """The line's value in memory, after the agent has taken it from the L1."""
    access = env.l2.access(env.cycle, line, force=B_PROBE_INVALIDATE, update=lambda data: None)
    await idle_until(env, lambda: access.done is not None, f"the agent's read of line {line:#x}")
    return access.seen


def trace_mismatches(dut, stream_ops, results, skip):
    """Operations whose value differs from the one the simulator saw, except at the addresses in `skip`."""
    wrong = []
    for op, result in zip(stream_ops, results):
        if op.kind in ("store", "fence") or op.addr in skip:
            continue
        if result.value != op.value:
            wrong.append((op, result.value))
    for op, value in wrong[:8]:
        dut._log.error("op %d pc %#x %s at %#x: returned %#x, the simulator saw %#x",
                       op.index, op.pc, op.text, op.addr, value, op.value)
    return wrong


# SECOND AGENT BEHAVIOURS

class CounterAgent:
    """A hook of the L2 that adds one to a shared doubleword at random times.

    Each addition is an atomic read-modify-write of the agent: the line is
    taken from the L1 and the old value is recorded when it takes effect.
    """

    def __init__(self, env, line, offset, rate, seed):
        self.env = env
        self.line = line
        self.offset = offset
        self.rate = rate
        self.rng = random.Random(seed)
        self.current = None
        self.seen = []                # old values, in the agent's order
        self.stopped = False
        env.l2.hooks.append(self)

    def __call__(self, c):
        access = self.current
        if access is not None and access.done is not None:
            self.seen.append(word_at(access.seen, self.offset, SIZE_D))
            self.current = access = None
        if access is None and not self.stopped and self.rng.random() < self.rate:
            self.current = self.env.l2.access(c, self.line, update=add_to_word(self.offset, SIZE_D))

    @property
    def idle(self):
        return self.current is None

    def stop(self):
        self.stopped = True


class LockAgent:
    """A hook of the L2 that takes a lock word, adds one to a count under it and releases it.

    The lock is taken by a read-modify-write that writes 1 only when the
    word reads 0, so the agent acquires only when it sees the lock free.
    The count is raised by a read-modify-write and the lock released by a
    plain write of 0, with random gaps between the steps.
    """

    def __init__(self, env, lock_line, lock_offset, count_line, count_offset, seed, hold=(4, 60),
                 gap=(1, 40)):
        self.env = env
        self.lock = (lock_line, lock_offset)
        self.count = (count_line, count_offset)
        self.rng = random.Random(seed)
        self.hold = hold
        self.gap = gap
        self.state = "wait"
        self.due = env.cycle + self.rng.randint(*gap)
        self.current = None
        self.refused = 0
        self.seen = []                # count values read under the lock
        self.stopped = False
        env.l2.hooks.append(self)

    def __call__(self, c):
        access = self.current
        if access is not None:
            if access.done is None:
                return
            self.current = None
            self._finished(c, access)
        if c < self.due:
            return
        l2 = self.env.l2
        if self.state == "wait" and not self.stopped:
            line, offset = self.lock
            self.current = l2.access(c, line, update=take_if_free(offset, SIZE_W))
        elif self.state == "held":
            line, offset = self.count
            self.current = l2.access(c, line, update=add_to_word(offset, SIZE_D))
        elif self.state == "counted":
            line, offset = self.lock
            self.current = l2.access(c, line, word_bytes(offset, SIZE_W, 0))

    def _finished(self, c, access):
        if self.state == "wait":
            if access.write is None:
                self.refused += 1
                self.due = c + self.rng.randint(*self.gap)
                return
            self.state = "held"
            self.due = c + self.rng.randint(*self.hold)
        elif self.state == "held":
            self.seen.append(word_at(access.seen, self.count[1], SIZE_D))
            self.state = "counted"
            self.due = c + self.rng.randint(*self.hold)
        else:
            self.state = "wait"
            self.due = c + self.rng.randint(*self.gap)

    @property
    def idle(self):
        return self.current is None and self.state == "wait"

    def stop(self):
        self.stopped = True


# LR SPIN LOCK RELEASED BY A PROBE

LOCK_BASE = 0x8100_0000
RELEASE_DELAYS = (0, 1, 2, 3, 5, 8, 13, 21, 34, 55, 63)
SPINS_BEFORE_RELEASE = 3
# LRs sent per pass of the loop: one, and four for a branch predicted taken,
# so the next LR waits at the ROB head as the previous one retires
SPIN_BATCHES = (1, 4)


async def run_one(env, op):
    results = await env.run([op])
    return results[0]


class Release:
    """A hook of the L2 that writes 0 to the lock word `delay` cycles after the LR at `index` of the
    next program retired."""

    def __init__(self, env, line, offset, index, delay):
        self.env = env
        self.line = line
        self.offset = offset
        self.index = index
        self.delay = delay
        self.stale = env.core.results
        self.watched = None
        self.access = None
        env.l2.hooks.append(self)

    def __repr__(self):
        access = self.access
        if access is None:
            return f"release not started, waiting for the retire of LR {self.index} of the next pass"
        l2 = self.env.l2
        return (f"{access}: started {access.started}, on B from {access.valid_at}, taken {access.accepted}, "
                f"answered {access.answered}; agent accesses waiting {l2.pending}, probes queued "
                f"{list(l2.b_queue)}, unanswered {list(l2.open)}")

    def __call__(self, c):
        # The pass is kept once seen, because its last LR retires in the
        # cycle the core stub moves on to the next pass
        if self.watched is None:
            results = self.env.core.results
            if results is self.stale or self.index >= len(results):
                return
            self.watched = results
        retired = self.watched[self.index].retire
        if retired is not None and c >= retired + self.delay:
            self.access = self.env.l2.access(c, self.line, word_bytes(self.offset, SIZE_W, 0))
            self.env.l2.hooks.remove(self)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_lr_spin_lock_release(dut):
    """A core spins on LR against a lock word the second agent holds, and the agent releases it.

    The release is a write that needs ProbeInvalidate of the line, started
    from 0 to 63 cycles after an LR retired, so the probe arrives at
    different points after the LR. The loop sends one LR a pass, or four.
    The probe must be answered within 64 cycles of its arrival, and the
    first LR allocated after the answer must see the lock free and end the
    loop. The core then takes the lock with SC and releases it with a store.
    """
    env = LsuEnv(dut, BUILD, 61, PROMPT, log=dut._log)
    await env.start()
    l2 = env.l2
    worst = 0
    points = [(batch, delay) for batch in SPIN_BATCHES for delay in RELEASE_DELAYS]
    for point, (batch, delay) in enumerate(points):
        where = f"{batch} LRs a pass, release {delay} cycles after an LR retired"
        lock = LOCK_BASE + point * PAGE_BYTES + (point % 8) * LINE_BYTES
        pa = env.pages.translate(lock)
        line, offset = pa // LINE_BYTES, pa % LINE_BYTES
        for k in range(LINE_BYTES):
            env.model.mem[line * LINE_BYTES + k] = 0
        l2.memory[line] = bytes(LINE_BYTES)

        # The agent holds the lock before the core asks for it
        taken = l2.access(env.cycle, line, word_bytes(offset, SIZE_W, 1))
        await idle_until(env, lambda: taken.done is not None, "the agent's lock write")

        spins = 0
        release = None
        free = False
        while not free:
            if release is None and spins + batch >= SPINS_BEFORE_RELEASE:
                release = Release(env, line, offset, SPINS_BEFORE_RELEASE - spins - 1, delay)
            for result in await env.run([MemOp("lr", lock, SIZE_W) for _ in range(batch)]):
                spins += 1
                assert result.cause is None, f"LR of {lock:#x} faulted with cause {result.cause}"
                if result.value == 0:
                    free = True
                    break
                assert result.value == 1, f"LR of the lock returned {result.value:#x}, neither 0 nor 1"
                answered = release.access.answered if release is not None and release.access else None
                if answered is not None and result.alloc > answered:
                    raise AssertionError(f"{where}: the LR allocated at cycle {result.alloc}, after the probe "
                                         f"was answered at {answered}, still sees the lock held")
                assert spins < SPIN_LIMIT, f"{where}: the spin loop did not end after {spins} LRs; {release}"

        access = release.access if release is not None else None
        assert access is not None and access.done is not None, \
            f"{where}: the loop ended after {spins} LRs, before the agent released the lock"
        assert access.probe == B_PROBE_INVALIDATE, \
            f"{where}: the release took effect without a probe, the L1 did not hold the line"
        wait = access.answered - access.valid_at
        worst = max(worst, wait)
        assert wait <= LR_WINDOW, (f"{where}: ProbeInvalidate arrived at cycle {access.valid_at} and "
                                   f"was answered at {access.answered}, {wait} cycles later")

        # Take the lock, then release it
        result = await run_one(env, MemOp("sc", lock, SIZE_W, data=1))
        assert result.value == 0, f"{where}: SC after a free LR failed with {result.value:#x}"
        await env.run([MemOp("fence", 0, SIZE_D), MemOp("store", lock, SIZE_W, data=0)])
        dut._log.info("%s: %d LRs, probe answered %d cycles after it arrived", where, spins, wait)
    dut._log.info("FIGURE lr_spin_lock_release %s: longest probe arrival to answer %d cycles", BUILD, worst)
    await env.check_memory()


# AMO COUNTER AGAINST THE AGENT

@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def test_program_amo_counter(dut):
    """A traced program that increments a shared counter with amoadd while the agent adds to it too.

    The counter's line is checked by rules instead of by the model: the old
    values of every increment, the core's and the agent's together, are
    exactly 0 to the final count minus one, each once, the core's are
    strictly increasing, and the final count is the sum of both sides'
    increments. Every other value must equal the simulator's and the model's.
    """
    stream = program_stream("amo_counter", OUT / BUILD)
    counter_ops = [op for op in stream.ops if op.kind == "amo" and op.function == "add" and op.size == SIZE_D]
    counter = counter_ops[0].addr
    knobs = Knobs(tlb_miss_rate=0.02, tlb_walk=(2, 12))
    env = LsuEnv(dut, BUILD, 71, knobs, pages=page_map(stream), log=dut._log)
    await env.start()
    preload(env, stream.image)
    line = line_of(env, counter)
    offset = env.pages.translate(counter) % LINE_BYTES
    env.l2.unchecked.add(line)
    agent = CounterAgent(env, line, offset, rate=0.02, seed=71)

    start = env.cycle
    results = await env.run(env_ops(stream.ops))
    cycles = env.cycle - start
    agent.stop()
    await env.run([MemOp("fence", 0, SIZE_D)])
    await idle_until(env, lambda: agent.idle, "the agent's last increment")
    env.l2.hooks.remove(agent)
    final = word_at(await agent_read(env, line), offset, SIZE_D)

    faults = [(op.index, result.cause) for op, result in zip(stream.ops, results) if result.cause is not None]
    assert not faults, f"traced accesses faulted: {faults[:8]}"
    wrong = trace_mismatches(dut, stream.ops, results, {counter})
    assert not wrong, f"{len(wrong)} values differ from the simulator"

    core = [result.value for op, result in zip(stream.ops, results) if op.addr == counter]
    total = len(core) + len(agent.seen)
    assert all(later > earlier for earlier, later in zip(core, core[1:])), \
        f"the core's amoadd values are not strictly increasing: {core}"
    assert sorted(core + agent.seen) == list(range(total)), \
        (f"old values of the {len(core)} core and {len(agent.seen)} agent increments are not 0 to "
         f"{total - 1} once each: core {core}, agent {agent.seen}")
    assert final == total, f"final count {final}, expected {len(core)} + {len(agent.seen)}"
    interleaved = sum(1 for op, value in zip(counter_ops, core) if value != op.value)
    assert interleaved > 0 and agent.seen, "no agent increment fell between two of the core's"

    lines = await env.check_memory()
    dut._log.info("amo_counter: %d loads, %d stores, %d atomics in %d cycles, %d agent increments, "
                  "%d core values moved by them, %d lines compared", stream.loads, stream.stores,
                  stream.atomics, cycles, len(agent.seen), interleaved, lines)


# LR/SC LOCK AGAINST THE AGENT

class LockProgram:
    """Runs a traced lock program step by step, following its branches on the values seen.

    An LR that reads the lock held is sent again (the spin), and an SC that
    fails sends the acquire again from its LR. The other operations run in
    groups up to the next LR or SC. A load of a word the agent also writes
    ends its group, and a later store to the word takes the value the
    program would have computed: the traced difference from that load.
    """

    def __init__(self, env, ops, shared):
        self.env = env
        self.ops = ops
        self.shared = shared          # addresses the agent also writes
        self.spins = 0
        self.longest_spin = 0
        self.sc_failures = 0
        self.counts = []              # values of the shared loads, in program order

    async def run(self):
        env = self.env
        ops = self.ops
        position = 0
        acquire = None
        spin = 0
        rebase = {}
        while position < len(ops):
            op = ops[position]
            if op.kind == "lr":
                acquire = position
                result = await run_one(env, env_op(op))
                assert result.cause is None, f"{op.text} faulted with cause {result.cause}"
                if result.value != op.value:
                    self.spins += 1
                    spin += 1
                    assert spin < SPIN_LIMIT, f"op {op.index}: the acquire did not end after {spin} LRs"
                    continue
                self.longest_spin = max(self.longest_spin, spin)
                spin = 0
                position += 1
                continue
            if op.kind == "sc":
                result = await run_one(env, env_op(op))
                assert result.value in (0, 1), f"{op.text} returned {result.value:#x}"
                if result.value != op.value:
                    self.sc_failures += 1
                    position = acquire
                    continue
                position += 1
                continue

            group = []
            while position < len(ops) and ops[position].kind not in ("lr", "sc"):
                op = ops[position]
                data = None
                if op.kind == "store" and op.addr in rebase:
                    data = (op.data + rebase[op.addr]) & ((1 << 64) - 1)
                group.append((op, data))
                position += 1
                if op.kind == "load" and op.addr in self.shared:
                    break
            deps = {op.index: k for k, (op, _) in enumerate(group)}
            results = await env.run([env_op(op, data, deps) for op, data in group])
            for (op, _), result in zip(group, results):
                assert result.cause is None, f"{op.text} faulted with cause {result.cause}"
                if op.kind == "load" and op.addr in self.shared:
                    rebase[op.addr] = result.value - op.value
                    self.counts.append(result.value)
                elif op.kind == "load" and result.value != op.value:
                    raise AssertionError(f"op {op.index} pc {op.pc:#x} {op.text} at {op.addr:#x}: returned "
                                         f"{result.value:#x}, the simulator saw {op.value:#x}")


@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def test_program_lr_sc_lock(dut):
    """A traced program takes an LR/SC lock, adds one to a shared count under it and releases it,
    while the agent takes the same lock and does the same.

    Mutual exclusion shows in the count: every value read under the lock,
    by the core or the agent, is a different one of 0 to the final count
    minus one, and the final count is the sum of both sides' rounds. The
    program's loop must end, and its private values must equal the
    simulator's.
    """
    stream = program_stream("lr_sc_lock", OUT / BUILD)
    lock = next(op.addr for op in stream.ops if op.kind == "lr")
    count = next(op.addr for op in stream.ops if op.kind == "load")
    rounds = stream.count("sc")
    knobs = Knobs(tlb_miss_rate=0.02, tlb_walk=(2, 12))
    env = LsuEnv(dut, BUILD, 81, knobs, pages=page_map(stream), log=dut._log)
    await env.start()
    preload(env, stream.image)
    lock_line, count_line = line_of(env, lock), line_of(env, count)
    lock_offset = env.pages.translate(lock) % LINE_BYTES
    count_offset = env.pages.translate(count) % LINE_BYTES
    agent = LockAgent(env, lock_line, lock_offset, count_line, count_offset, seed=81)

    program = LockProgram(env, stream.ops, {count})
    start = env.cycle
    await program.run()
    cycles = env.cycle - start
    agent.stop()
    # Committed stores reach memory by the time a FENCE completes
    await env.run([MemOp("fence", 0, SIZE_D)])
    await idle_until(env, lambda: agent.idle, "the agent's release of the lock")
    env.l2.hooks.remove(agent)
    count_data = await agent_read(env, count_line)
    lock_data = await agent_read(env, lock_line)
    final = word_at(count_data, count_offset, SIZE_D)

    core, check = program.counts[:-1], program.counts[-1]
    total = rounds + len(agent.seen)
    assert len(core) == rounds, f"{len(core)} counts read under the lock in {rounds} rounds"
    assert rounds <= check <= total, f"the program's last read of the count gave {check}"
    assert word_at(lock_data, lock_offset, SIZE_W) == 0, "the lock is still held at the end"
    assert sorted(core + agent.seen) == list(range(total)), \
        (f"counts read under the lock by the core {core} and the agent {agent.seen} are not 0 to "
         f"{total - 1} once each, so both held the lock at once")
    assert final == total, f"final count {final}, expected {rounds} + {len(agent.seen)}"
    assert program.spins > 0 and agent.refused > 0, \
        (f"the lock was never contended: {program.spins} core spins, {agent.refused} refused agent "
         f"attempts")

    lines = await env.check_memory()
    dut._log.info("lr_sc_lock: %d rounds in %d cycles, %d agent rounds, %d spins (longest %d), "
                  "%d SC failures, %d agent attempts refused, %d lines compared", rounds, cycles,
                  len(agent.seen), program.spins, program.longest_spin, program.sc_failures,
                  agent.refused, lines)


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_atomic_programs(build):
    import runner
    runner.run("top_atomic", "mfl_lsu", "test_top_atomic_programs", HERE, build=build)


# SECOND AGENT ALONE, WITHOUT A SIMULATOR

def l2_alone():
    cfg = BUILDS["small"]
    counters = Counters()
    knobs = Knobs(l2_latency=(2, 2), l2_wback_latency=(1, 1), l2_beat_gap_rate=0.0)
    return L2Model(cfg, knobs, random.Random(1), 11, Scoreboard(cfg, counters), counters), cfg


def step(l2, cfg, c, a=None, c_msg=None, e=None):
    drive = Drive(cfg.load_pipes, cfg.tlb_ports)
    l2.drive(c, drive)
    post = Post(4, cfg.tlb_ports)
    post.b_ready = 1
    if a is not None:
        post.a_valid = 1
        post.a_opcode, post.a_addr, post.a_source = a
    if c_msg is not None:
        post.c_valid = 1
        post.c_opcode, post.c_addr, post.c_source, post.c_beat, post.c_data = c_msg
    if e is not None:
        post.e_valid = 1
        post.e_addr, post.e_source = e
    l2.observe(c, post)
    return drive


def grant_unique(l2, cfg, line):
    """The L1 reads `line` unique and acknowledges the grant. Returns the next cycle."""
    step(l2, cfg, 0, a=(A_READ_UNIQUE, line, 0))
    for c in range(1, 6):
        step(l2, cfg, c)
    step(l2, cfg, 6, e=(line, 0))
    return 7


def answer_dirty(l2, cfg, c, line, data):
    low, high = int.from_bytes(data[:32], "little"), int.from_bytes(data[32:], "little")
    step(l2, cfg, c, c_msg=(C_PROBE_ACK_DATA, line, 0, 0, low))
    step(l2, cfg, c + 1, c_msg=(C_PROBE_ACK_DATA, line, 0, 1, high))


def test_update_reads_the_line_the_probe_returned():
    l2, cfg = l2_alone()
    c = grant_unique(l2, cfg, 0x70)
    data = bytearray(l2.line(0x70))
    data[8:16] = (41).to_bytes(8, "little")
    l2.store_committed(0x70 * LINE_BYTES + 8, 8, 41)
    access = l2.access(c, 0x70, update=add_to_word(8, SIZE_D))
    drive = step(l2, cfg, c)
    assert drive.b_valid and drive.b_opcode == B_PROBE_INVALIDATE and access.done is None
    answer_dirty(l2, cfg, c + 1, 0x70, data)
    assert access.done == c + 2 and word_at(access.seen, 8, SIZE_D) == 41
    assert word_at(l2.line(0x70), 8, SIZE_D) == 42 and [w.value for w in l2.history[0x70 * LINE_BYTES + 8]] == [42]


def test_lock_update_writes_only_a_free_word():
    l2, cfg = l2_alone()
    l2.memory[0x71] = bytes(LINE_BYTES)
    first = l2.access(0, 0x71, update=take_if_free(4, SIZE_W))
    step(l2, cfg, 0)
    second = l2.access(1, 0x71, update=take_if_free(4, SIZE_W, 7))
    step(l2, cfg, 1)
    assert first.write == word_bytes(4, SIZE_W, 1) and second.write is None
    assert word_at(l2.line(0x71), 4, SIZE_W) == 1 and second.probe is None


def test_unchecked_line_leaves_its_bytes_to_the_test():
    l2, cfg = l2_alone()
    c = grant_unique(l2, cfg, 0x72)
    data = bytearray(l2.line(0x72))
    data[0] ^= 0xFF
    l2.unchecked.add(0x72)
    l2.access(c, 0x72, force=B_PROBE_INVALIDATE, update=lambda line: None)
    step(l2, cfg, c)
    answer_dirty(l2, cfg, c + 1, 0x72, data)
    assert l2.line(0x72) == bytes(data)
    assert l2.expected_line(0x72, RefModel(11), bytes(data)) == bytes(data)
    # The same bytes on a checked line are refused
    l2, cfg = l2_alone()
    c = grant_unique(l2, cfg, 0x72)
    l2.access(c, 0x72, force=B_PROBE_INVALIDATE, update=lambda line: None)
    step(l2, cfg, c)
    with pytest.raises(CheckError, match="neither the granted"):
        answer_dirty(l2, cfg, c + 1, 0x72, data)


def test_lock_agent_rounds():
    l2, cfg = l2_alone()
    l2.memory[0x73] = bytes(LINE_BYTES)
    l2.memory[0x74] = bytes(LINE_BYTES)
    env = SimpleNamespace(l2=l2, cycle=0)
    agent = LockAgent(env, 0x73, 0, 0x74, 8, seed=5, hold=(1, 3), gap=(1, 3))
    c = 0
    while len(agent.seen) < 4 or not agent.idle:
        step(l2, cfg, c)
        c += 1
        assert c < 200, "the agent took fewer than four rounds in 200 cycles"
    assert agent.seen == [0, 1, 2, 3] and word_at(l2.line(0x74), 8, SIZE_D) == 4

    # Held by someone else, so every attempt is refused until the word reads 0
    l2.memory[0x73] = bytes([1]) + bytes(LINE_BYTES - 1)
    for c in range(c, c + 40):
        step(l2, cfg, c)
    assert agent.refused > 0 and len(agent.seen) == 4
    l2.memory[0x73] = bytes(LINE_BYTES)
    for c in range(c + 1, c + 40):
        step(l2, cfg, c)
    agent.stop()
    while not agent.idle:
        c += 1
        step(l2, cfg, c)
    assert len(agent.seen) > 4 and agent.seen == list(range(len(agent.seen)))
    assert word_at(l2.line(0x73), 0, SIZE_W) == 0
    assert word_at(l2.line(0x74), 8, SIZE_D) == len(agent.seen)


def test_counter_agent_old_values():
    l2, cfg = l2_alone()
    l2.memory[0x75] = bytes(LINE_BYTES)
    env = SimpleNamespace(l2=l2, cycle=0)
    agent = CounterAgent(env, 0x75, 16, rate=0.5, seed=3)
    for c in range(60):
        step(l2, cfg, c)
    agent.stop()
    step(l2, cfg, 60)
    assert len(agent.seen) > 10 and agent.seen == list(range(len(agent.seen)))
    assert word_at(l2.line(0x75), 16, SIZE_D) == len(agent.seen)
