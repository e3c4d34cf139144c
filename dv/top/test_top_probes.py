import os
import random
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "common"))

import cocotb  # noqa: E402
import pytest  # noqa: E402

from env import AddressPool, Knobs, LsuEnv, MemOp, random_mix  # noqa: E402
from env.config import (  # noqa: E402
    A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE, B_PROBE_INVALIDATE, B_PROBE_SHARED, BUILDS,
    C_PROBE_ACK, C_PROBE_ACK_DATA, C_WRITEBACK, D_GRANT_DATA, LINE_BYTES, LOAD, PAGE_BYTES,
    STA, STD,
)
from env.core import Counters  # noqa: E402
from env.l2 import L2Model  # noqa: E402
from env.ports import Drive, Post  # noqa: E402
from env.scoreboard import CheckError, Scoreboard  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10

BASE = 0x8000_0000
OLDEST_LOAD_MARGIN = 24        # requirements: L2 latency plus 24 cycles
CSB_OPEN_LIMIT = 16            # microarchitecture: an entry writes after 16 cycles open
PROBE_WAIT_LIMIT = 64          # interface: cycles with C ready that a probe waits for o_l2b_ready


class ProbeWaitMissed(Exception):
    """A probe waited longer for o_l2b_ready than the interface allows. Raised instead of an
    assertion so that a listed miss cannot hide a failed value check."""


# KNOWN ISSUES
# Bounds this tree misses, listed in the README. These tests still run and
# must still miss; a pass is reported as an error, so the list is kept current.
KNOWN_ISSUES = {}


def known_issue(name):
    return (ProbeWaitMissed,) if (name, BUILD) in KNOWN_ISSUES else ()


def line_at(set_index, tag, base=BASE):
    return base + tag * PAGE_BYTES + set_index * LINE_BYTES


def make(dut, seed, **changes):
    return scripted_env(dut, BUILD, seed, EAGER.but(**changes), log=dut._log)


def figure(dut, name, text):
    dut._log.info("FIGURE %s %s: %s", name, BUILD, text)


def pipes(env):
    return range(env.cfg.load_pipes)


def trail(env, line, count=24):
    """The last messages of a line on every channel, for a failure report."""
    return [entry for entry in env.l2.log if entry[3] == line][-count:]


async def run_traced(env, ops, lines):
    """Run a program, adding the last messages of `lines` to a failure."""
    try:
        return await env.run(ops)
    except CheckError as error:
        shown = {f"{line:#x}": trail(env, line) for line in lines}
        raise CheckError(f"{error}; last messages (cycle, channel, opcode, line, beat) {shown}") from None


def events(env, channel, line=None, opcode=None, start=0):
    """Messages taken on one channel, as (cycle, opcode, line, beat)."""
    return [(c, op, address, beat) for c, ch, op, address, beat in env.l2.log
            if ch == channel and c >= start and (line is None or address == line)
            and (opcode is None or op == opcode)]


def with_write(old, write):
    data = bytearray(old)
    for offset, value in write.items():
        data[offset] = value
    return bytes(data)


def dword(data, offset):
    return int.from_bytes(data[offset:offset + 8], "little")


def block(rng, offset, count=8):
    return {offset + k: rng.getrandbits(8) | 0x01 for k in range(count)}


async def warm(env, addresses):
    env.core.clear_script()
    await env.run([MemOp("load", address, 3) for address in addresses])
    await env.idle(8)


async def read(env, address):
    env.core.clear_script()
    results = await env.run([MemOp("load", address, 3)])
    return results[0].value


async def quiet(env, cycles=16):
    """Run idle cycles until the L2 has nothing open."""
    count = 0
    while count < cycles:
        await env.idle(1)
        count = count + 1 if env.l2.idle() else 0


async def until(env, condition, what="the agent's access took effect", limit=2000):
    """Run idle cycles until `condition()` holds, then until the L2 has nothing open."""
    start = env.cycle
    while not condition():
        if env.cycle - start >= limit:
            l2 = env.l2
            env.sb.fail(env.cycle, f"not reached within {limit} cycles: {what}; agent accesses waiting "
                                   f"{l2.pending}, probes queued {list(l2.b_queue)}, unanswered {list(l2.open)}, "
                                   f"grants waiting for CompAck { {f'{k:#x}': v for k, v in l2.await_ack.items()} }")
        await env.idle(1)
    await quiet(env)


def answered(trigger):
    return lambda: trigger.access is not None and trigger.access.done is not None


def at(core, offset):
    """A condition that holds from `offset` cycles after the script's first cycle of the next program.

    The first cycle is kept once seen, because the core stub forgets it when
    the environment idles after the program.
    """
    seen = []

    def due(c):
        if not seen:
            if core.t0 is None:
                return False
            seen.append(core.t0)
        return c >= seen[0] + offset

    return due


class Trigger:
    """A hook of the L2 that starts one agent access when its condition first holds.

    `line` is a line address, or a callable that gives it at that cycle.
    """

    def __init__(self, env, when, line, write=None, force=None):
        self.env = env
        self.when = when
        self.line = line
        self.write = write
        self.force = force
        self.access = None
        env.l2.hooks.append(self)

    def __call__(self, c):
        if self.access is None and self.when(c):
            line = self.line() if callable(self.line) else self.line
            self.access = self.env.l2.access(c, line, self.write, self.force)
            self.env.l2.hooks.remove(self)

    def cancel(self):
        if self in self.env.l2.hooks:
            self.env.l2.hooks.remove(self)


# PROBE DURING A FILL

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def probe_during_fill(dut):
    """A probe to a line whose read is outstanding, from the cycle after the request to the grant.

    The L1 holds the line Invalid, so it must answer ProbeAck without data,
    and the grant that follows the answer carries the agent's write.
    """
    env, core, recorder = make(dut, 41)
    await env.start()
    rng = random.Random(41)
    latency = env.knobs.l2_latency[0]
    landed = 0
    for force in (B_PROBE_INVALIDATE, B_PROBE_SHARED):
        for delay in range(latency):
            address = line_at(10 + delay, 100 + force)
            line = address >> 6
            write = block(rng, 0) if force == B_PROBE_INVALIDATE else None
            start = env.cycle

            def due(c, line=line, start=start, delay=delay):
                requests = events(env, "A", line, start=start)
                return bool(requests) and c >= requests[0][0] + 1 + delay

            trigger = Trigger(env, due, line, write, force)
            core.clear_script()
            core.issue(0, LOAD, 0)
            results = await env.run([MemOp("load", address, 3)])
            await until(env, answered(trigger))
            access = trigger.access
            where = f"{'ProbeInvalidate' if write else 'ProbeShared'} {delay} cycles after the read"
            assert access is not None and access.answered is not None, f"{where}: the probe was not answered"
            grants = events(env, "D", line, D_GRANT_DATA, start)
            if access.accepted < grants[0][0]:
                landed += 1
                assert access.answer == C_PROBE_ACK, f"{where}: answered {access.answer}, expected ProbeAck"
                expected = dword(with_write(env.model.line(line), write or {}), 0)
                assert results[0].value == expected, (
                    f"{where}: the load returned {results[0].value:#x}, the grant after the probe "
                    f"carries {expected:#x}")
    dut._log.info("%d of %d probes landed between the read and its grant", landed, 2 * latency)
    assert landed >= latency, "too few probes landed between a read and its grant"
    await env.check_memory()


# PROBE AND THE WRITEBACK BUFFER

async def dirty_set(env, set_index, tag_base, rng):
    lines = [line_at(set_index, tag_base + way) for way in range(env.cfg.l1d_ways)]
    await warm(env, lines)
    env.core.clear_script()
    await env.run([MemOp("store", line + 8, 3, data=rng.getrandbits(64)) for line in lines])
    await env.idle(64)
    return lines


@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def probe_on_dirty_victim(dut):
    """ProbeInvalidate to a dirty line that a miss evicts: before the eviction, while its Writeback
    waits in the buffer, and after the Writeback has left C but before its WbAck.

    The answer is ProbeAckData while the line is in the array, and ProbeAck
    once it is in a writeback buffer, after the Writeback on C. The line
    read back holds the agent's bytes over the own store.
    """
    env, core, recorder = make(dut, 42, l2_wback_latency=(24, 24))
    await env.start()
    rng = random.Random(42)
    set_index = 23
    classes = {"in the array": 0, "in the buffer": 0, "after the Writeback": 0}
    for family, delays in (("event", range(0, 9)), ("after", range(0, 12)), ("early", range(0, 10))):
        for delay in delays:
            await env.reset()
            env.l2.log.clear()
            lines = await dirty_set(env, set_index, 1, rng)
            new = line_at(set_index, 60)
            start = env.cycle
            write = {**block(rng, 8), **block(rng, 40)}
            shown = {}

            def watch(c):
                post = recorder.post.get(c - 1)
                if "wb" not in shown and post is not None and post.c_valid and post.c_opcode == C_WRITEBACK:
                    shown["wb"] = (c - 1, post.c_addr)

            env.l2.hooks.append(watch)
            if family == "early":
                # Each dirty line of the set in turn, from the miss's issue on
                target = lines[delay % len(lines)] >> 6
                due = at(core, delay)
            elif family == "event":
                env.l2.c_hold = True
                target = lambda: shown["wb"][1]
                due = lambda c, delay=delay: "wb" in shown and c >= shown["wb"][0] + 1 + delay
            else:
                target = lambda: shown["wb"][1]
                due = lambda c, delay=delay: "done" in shown and c >= shown["done"] + delay

            def release(c, family=family):
                if family == "event" and "wb" in shown and c >= shown["wb"][0] + 6:
                    env.l2.c_hold = False
                if "wb" in shown and "done" not in shown:
                    beats = events(env, "C", shown["wb"][1], C_WRITEBACK, start)
                    if len(beats) >= 2:
                        shown["done"] = beats[1][0] + 1

            env.l2.hooks.append(release)
            trigger = Trigger(env, due, target, write, B_PROBE_INVALIDATE)
            core.clear_script()
            core.issue(0, LOAD, 0)
            await env.run([MemOp("load", new, 3)])
            await until(env, answered(trigger))
            env.l2.hooks.remove(watch)
            env.l2.hooks.remove(release)
            env.l2.c_hold = False
            access = trigger.access
            where = f"{family} probe, delay {delay}"
            assert access is not None and access.answered is not None, f"{where}: no probe answered"
            line = access.line
            writebacks = events(env, "C", line, C_WRITEBACK, start)
            answer = [e for e in events(env, "C", line, start=start) if e[1] != C_WRITEBACK]
            assert len(answer) in (1, 2), f"{where}: {len(answer)} answer messages"
            if access.answer == C_PROBE_ACK_DATA:
                assert not writebacks or writebacks[0][0] > access.answered, (
                    f"{where}: ProbeAckData for a line already written back")
                classes["in the array"] += 1
            else:
                assert writebacks, f"{where}: a dirty line was answered ProbeAck and never written back"
                assert writebacks[-1][0] < access.answered, f"{where}: the ProbeAck went ahead of the Writeback"
                if writebacks[0][0] >= access.accepted:
                    classes["in the buffer"] += 1
                else:
                    classes["after the Writeback"] += 1
            old = env.model.line(line)
            value = await read(env, (line << 6) + 8)
            assert value == dword(with_write(old, write), 8), f"{where}: read back {value:#x}"
            await env.check_memory()
    dut._log.info("probe outcomes %s", classes)
    assert all(classes.values()), f"a case was not reached: {classes}"


# PROBE AND A STORE-BUFFER ENTRY

@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def probe_on_store_buffer_entry(dut):
    """ProbeInvalidate to a line with a committed store in the store buffer, open or closed.

    The store retires at a fixed cycle and the agent writes the same bytes
    from 6 cycles before to 30 after. When the answer is ProbeAckData with
    the store's bytes, the store came first and the agent's value stays.
    Otherwise the store asks for the line again and its value stays. The
    line is read back and compared, and memory at the end.
    """
    env, core, recorder = make(dut, 43)
    await env.start()
    rng = random.Random(43)
    line_address = line_at(30, 7)
    others = [line_at(40 + k, 7) for k in range(5)]
    await warm(env, [line_address] + others)
    retire_at = 8
    seen = {"store first": 0, "agent first": 0}
    for shape in ("open", "busy"):
        for delay in range(-6, 31):
            data = rng.getrandbits(64) | 1
            ops = [MemOp("store", other, 3, data=delay) for other in others] if shape == "busy" else []
            ops.append(MemOp("store", line_address, 3, data=data))
            store = len(ops) - 1
            write = {**block(rng, 0), **block(rng, 32)}
            trigger = Trigger(env, at(core, retire_at + delay), line_address >> 6, write, B_PROBE_INVALIDATE)
            core.clear_script()
            core.issue(store, STA, 0)
            core.issue(store, STD, 0)
            core.hold(store, retire_at)
            await env.run(ops)
            await until(env, answered(trigger))
            access = trigger.access
            where = f"{shape} entry, agent write {delay:+d} from the retire"
            assert access is not None and access.answered is not None, f"{where}: no probe answered"
            store_first = access.answer == C_PROBE_ACK_DATA and dword(access.data, 0) == data
            seen["store first" if store_first else "agent first"] += 1
            expected = dword(write_bytes(write), 0) if store_first else data
            value = await read(env, line_address)
            assert value == expected, (f"{where}: read back {value:#x}, expected {expected:#x} "
                                       f"({'store' if store_first else 'agent'} first)")
            value = await read(env, line_address + 32)
            assert value == dword(write_bytes(write), 32), f"{where}: agent bytes at 32 lost"
            await warm(env, [line_address])
    dut._log.info("coherence order seen %s", seen)
    assert all(seen.values()), f"an order was not reached: {seen}"
    await env.check_memory()


def write_bytes(write):
    data = bytearray(LINE_BYTES)
    for offset, value in write.items():
        data[offset] = value
    return bytes(data)


# PROBE BETWEEN TWO LOADS OF ONE ADDRESS

@cocotb.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
async def probe_between_same_address_loads(dut):
    """A probe to a line with an executed, unretired load younger than an older same-address load.

    The younger load runs first and reads the old value, the agent then
    writes the line, and the older load runs from 2 to 24 cycles later. If
    the older load reads the new value, the younger one must be flushed and
    return it too. With ProbeShared the line stays, and both read the old
    value.
    """
    env, core, recorder = make(dut, 44)
    await env.start()
    rng = random.Random(44)
    address = line_at(50, 8) + 16
    outcomes = {"both old": 0, "both new": 0}
    for pipe in pipes(env):
        for force in (B_PROBE_INVALIDATE, B_PROBE_SHARED):
            for delay in range(2, 25, 2):
                await warm(env, [address])
                # The line holds the agent's earlier writes, and no own store
                current = env.l2.line(address >> 6)
                old = dword(current, 16)
                write = block(rng, 16) if force == B_PROBE_INVALIDATE else None
                trigger = Trigger(env, at(core, 6), address >> 6, write, force)
                core.clear_script()
                core.issue(1, LOAD, 0, pipe)
                core.issue(0, LOAD, 6 + delay, env.cfg.load_pipes - 1 - pipe)
                results = await env.run([MemOp("load", address, 3), MemOp("load", address, 3)])
                await until(env, answered(trigger))
                where = f"pipe {pipe}, {'ProbeInvalidate' if write else 'ProbeShared'}, older load +{delay}"
                access = trigger.access
                assert access is not None and access.answered is not None, f"{where}: no probe answered"
                new = dword(with_write(current, write), 16) if write else old
                older, younger = results
                assert older.value in (old, new) and younger.value in (old, new), where
                if older.value == new != old:
                    assert younger.value == new, (f"{where}: the older load read the new value, the "
                                                  f"younger kept the old one")
                    assert younger.attempts >= 2, f"{where}: the younger load was not run again"
                    outcomes["both new"] += 1
                else:
                    assert younger.value == old, f"{where}: new then old"
                    outcomes["both old"] += 1
    dut._log.info("outcomes %s", outcomes)
    assert all(outcomes.values()), f"an outcome was not reached: {outcomes}"
    await env.check_memory()


# UPGRADE AND PROBEINVALIDATE

async def upgrade_race(env, core, recorder, rng, waiting, same_set):
    set_index = 12
    address = line_at(set_index, 3)
    line = address >> 6
    lost = 0
    fillers = [line_at(set_index, 20 + k) for k in range(2 * env.cfg.l1d_ways)]
    for delay in range(0, 12):
        await env.reset()
        env.l2.log.clear()
        await warm(env, [address])
        start = env.cycle
        data = rng.getrandbits(64) | 1
        write = {**block(rng, 0), **block(rng, 8)}
        state = {}

        def watch(c):
            post = recorder.post.get(c - 1)
            if "shown" not in state and post is not None and post.a_valid and post.a_opcode == A_UPGRADE:
                state["shown"] = c - 1
            if waiting and "shown" in state and c >= state["shown"] + 4 + delay:
                env.l2.a_hold = False

        env.l2.hooks.append(watch)
        trigger = Trigger(env, lambda c: "shown" in state and c >= state["shown"] + 1 + (0 if waiting else delay),
                          line, write, B_PROBE_INVALIDATE)
        # Held from the start, so that the Upgrade waits on A
        env.l2.a_hold = waiting
        ops = [MemOp("store", address, 3, data=data)]
        if same_set:
            ops += [MemOp("load", filler, 3) for filler in fillers]
        core.clear_script()
        core.issue(0, STA, 0)
        core.issue(0, STD, 0)
        for k in range(1, len(ops)):
            core.issue(k, LOAD, 6 + k)
        await env.run(ops)
        await until(env, answered(trigger))
        env.l2.hooks.remove(watch)
        env.l2.a_hold = False
        where = f"{'Upgrade waiting on A' if waiting else 'Upgrade taken'}, delay {delay}"
        requests = events(env, "A", line, start=start)
        access = trigger.access
        assert "shown" in state, f"{where}: the store showed no Upgrade"
        assert requests, f"{where}: no request for the line was taken"
        # An Upgrade still on A when the copy goes may stay an Upgrade or become a ReadUnique
        allowed = (A_UPGRADE, A_READ_UNIQUE) if waiting else (A_UPGRADE,)
        assert requests[0][1] in allowed, f"{where}: request {requests[0][1]} taken for the line"
        assert access is not None and access.answered is not None, f"{where}: no probe answered"
        grants = events(env, "D", line, start=requests[0][0])
        expected = with_write(env.model.line(line), write)
        if access.answered < grants[0][0]:
            assert access.answer == C_PROBE_ACK, f"{where}: a Shared copy was answered {access.answer}"
            assert grants[0][1] == D_GRANT_DATA, f"{where}: the lost copy was granted without data"
            lost += 1
            expected = data.to_bytes(8, "little") + expected[8:]
        for offset in (0, 8):
            value = await read(env, address + offset)
            assert value == dword(expected, offset), f"{where}: byte {offset} read back {value:#x}"
        if same_set:
            env.core.clear_script()
            results = await env.run([MemOp("load", filler, 3) for filler in fillers])
            assert all(r.value == r.expect.value for r in results), f"{where}: a line of the set was corrupted"
        await env.check_memory()
    return lost


@cocotb.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
async def upgrade_dataless_after_loss(dut):
    """Protocol model counterexample: ProbeInvalidate takes a Shared copy while its Upgrade is out.

    The L2 answers the Upgrade with GrantData. The Upgrade is taken on A, or
    held on A while the probe is answered. The store's bytes and the agent's
    other bytes must both be in the line afterwards.
    """
    env, core, recorder = make(dut, 45, l2_exclusive_rate=0.0)
    await env.start()
    rng = random.Random(45)
    lost = await upgrade_race(env, core, recorder, rng, waiting=False, same_set=False)
    lost += await upgrade_race(env, core, recorder, rng, waiting=True, same_set=False)
    assert lost >= 8, f"only {lost} Upgrades lost their copy before the grant"


@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def upgrade_way_evicted(dut):
    """Design review finding 3 and a protocol model counterexample: Upgrade, ProbeInvalidate, then
    misses that fill the same set.

    Twice as many lines as ways are read in the set while the Upgrade's
    copy is gone and its grant has not come. The GrantData must land under
    the right tag: every line of the set reads back the model's values.
    """
    env, core, recorder = make(dut, 47, l2_exclusive_rate=0.0, l2_latency=(40, 40))
    await env.start()
    lost = await upgrade_race(env, core, recorder, random.Random(47), waiting=False, same_set=True)
    assert lost >= 6, f"only {lost} Upgrades lost their copy before the grant"


# CONTENDED LINES

def drain_times(env, stores, start):
    """Commit to first appearance in data from the L1 for each (pa, index, commit cycle)."""
    out = []
    for pa, index, committed in stores:
        seen = None
        for cycle, _, performed in env.l2.absorbed:
            if cycle < start:
                continue
            counts = performed.get(pa)
            if counts is not None and min(counts) >= index:
                seen = cycle
                break
        out.append((seen, committed))
    return out


class Hammer:
    """A hook that writes a line every `period` cycles, or as soon as the line is free with period 0."""

    def __init__(self, env, lines, period, offsets, seed):
        self.env = env
        self.lines = lines
        self.period = period
        self.offsets = offsets
        self.rng = random.Random(seed)
        self.turn = 0
        self.last = None
        env.l2.hooks.append(self)

    def __call__(self, c):
        l2 = self.env.l2
        line = self.lines[self.turn % len(self.lines)]
        if self.period:
            if self.last is not None and c < self.last + self.period:
                return
        elif any(a.line == line for a in l2.pending) or line in l2.probing:
            return
        write = {offset: self.rng.getrandbits(8) for offset in self.offsets}
        l2.access(c, line, write, B_PROBE_INVALIDATE)
        self.last = c
        self.turn += 1

    def stop(self):
        self.env.l2.hooks.remove(self)


async def contended_stores(dut, name, seed, period):
    """Forty stores to one line while the agent writes the line's last doubleword.

    Each store must reach the L2, seen in the data of a ProbeAckData or
    Writeback, within the bound below. The head's grant is acknowledged only
    after its next attempt, so each ownership costs at most one read, and we
    allow an entry's 16 cycles open, two reads of L2 latency plus 24 cycles
    each, and one agent period.
    """
    env, core, recorder = make(dut, seed)
    await env.start()
    latency = env.knobs.l2_latency[0]
    bound = CSB_OPEN_LIMIT + 2 * (latency + OLDEST_LOAD_MARGIN) + period
    rng = random.Random(seed)
    address = line_at(33, 9)
    await warm(env, [address])
    ops = [MemOp("store", address + 8 * (k % 7), 3, data=rng.getrandbits(64) | 1) for k in range(40)]
    hammer = Hammer(env, [address >> 6], period, range(56, 64), seed)
    start = env.cycle
    core.clear_script()
    results = await run_traced(env, ops, [address >> 6])
    await env.idle(bound)
    hammer.stop()
    await quiet(env)
    stores = []
    counts = {}
    for k, result in enumerate(results):
        pa = address + 8 * (k % 7)
        counts[pa] = counts.get(pa, 0) + 1
        stores.append((pa, counts[pa], max(result.retire, result.std_retire)))
    times = drain_times(env, stores, start)
    missing = [k for k, (seen, _) in enumerate(times) if seen is None]
    assert not missing, (f"stores {missing} never reached the L2 while the agent wrote the line; "
                         f"commits {[committed for _, committed in times]}, last messages {trail(env, address >> 6)}")
    worst = max(seen - committed for seen, committed in times)
    probes = len(events(env, "B", address >> 6, start=start))
    figure(dut, name, f"worst commit to L2 {worst} cycles over {len(times)} stores, {probes} probes "
                      f"(bound {bound})")
    assert probes >= 10, f"only {probes} probes reached the line"
    assert worst <= bound, f"a store took {worst} cycles to reach the L2"
    await env.check_memory()


@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def csb_head_line_contended(dut):
    """The agent writes the store-buffer head's line every six cycles, and every store still drains."""
    await contended_stores(dut, "csb_head_line_contended", 48, 6)


@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def head_grant_probed(dut):
    """Protocol model counterexample: the agent's ProbeInvalidate follows every CompAck of the
    store-buffer head's line at once, so the head must write before it sends CompAck."""
    await contended_stores(dut, "head_grant_probed", 54, 0)


@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def probes_on_fresh_grant(dut):
    """A probe waits for every grant of one line and follows its CompAck at once.

    A chain of dependent loads and stores needs the line again and again,
    as the oldest load and the store-buffer head. Their grants are
    acknowledged only after their next attempt, so all must finish while the
    agent takes the line back after every CompAck. At least eight probes
    must follow a CompAck within two cycles.
    """
    env, core, recorder = make(dut, 49, watchdog=1500, issue_delay=(1, 24), std_delay=(1, 24),
                               oldest_first_rate=0.0)
    await env.start()
    rng = random.Random(49)
    address = line_at(36, 10)
    other = line_at(37, 10)
    await warm(env, [address, other])
    hammer = Hammer(env, [address >> 6], 0, range(48, 64), 49)
    # Each load's address waits for the one before, so the line is wanted again after every probe
    ops = []
    previous = None
    for k in range(40):
        ops.append(MemOp("load", address + 8 * (k % 4), 3, dep=previous))
        previous = len(ops) - 1
        ops.append(MemOp("store", address + 8 * (k % 5), 3, data=rng.getrandbits(64) | 1, dep=previous))
        ops.append(MemOp("load", other + 8 * (k % 8), 3))
    start = env.cycle
    core.clear_script()
    results = await run_traced(env, ops, [address >> 6])
    cycles = env.cycle - start
    hammer.stop()
    await quiet(env)
    line = address >> 6
    probes = [c for c, _, _, _ in events(env, "B", line, start=start)]
    acks = [c for c, _, _, _ in events(env, "E", line, start=start)]
    fresh = sum(any(ack < probe <= ack + 2 for probe in probes) for ack in acks)
    figure(dut, "probes_on_fresh_grant",
           f"{len(ops)} ops in {cycles} cycles, {len(probes)} probes to the line, {fresh} of them within "
           f"2 cycles of a CompAck")
    assert fresh >= 8, f"only {fresh} probes followed a CompAck at once"
    assert all(result.done for result in results)
    await env.check_memory()


@cocotb.test(timeout_time=TIMEOUT_MS * 3, timeout_unit="ms")
async def opposite_csb_order(dut):
    """Protocol model counterexample: store-buffer lines held in opposite orders (second review, case 1).

    The L1 stores to line 1 then line 0, over and over, while the agent
    writes line 0 then line 1 every 4 cycles. Both lines' stores must drain,
    and memory must hold the last store of each doubleword.
    """
    env, core, recorder = make(dut, 50, watchdog=1500)
    await env.start()
    rng = random.Random(50)
    lines = [line_at(38, 11), line_at(39, 11)]
    await warm(env, lines)
    hammer = Hammer(env, [lines[0] >> 6, lines[1] >> 6], 4, range(56, 64), 50)
    ops = []
    for k in range(30):
        ops.append(MemOp("store", lines[1] + 8 * (k % 7), 3, data=rng.getrandbits(64) | 1))
        ops.append(MemOp("store", lines[0] + 8 * (k % 7), 3, data=rng.getrandbits(64) | 1))
    core.clear_script()
    results = await run_traced(env, ops, [line >> 6 for line in lines])
    await env.idle(200)
    hammer.stop()
    assert all(result.done for result in results)
    await env.check_memory()


LR_WINDOW = 64                 # interface: cycles an LR keeps its line from probes
PROBE_SERVICE = 16             # window end to the answer's last beat, an allowance of the testbench


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
async def lr_window_restart(dut):
    """Protocol model counterexample: a loop spinning on LR against a waiting probe.

    The lock doubleword holds 1 and the core spins on LR until it reads 0,
    sending each LR as soon as the one before has retired. The agent writes
    0 to the lock, which needs a ProbeInvalidate, 0 to 60 cycles into the
    loop. The probe must be answered within 64 cycles of its first cycle on
    B, plus 16 cycles for the controller and channel C (the specification
    gives no figure for those), and the loop must end on the agent's 0.
    """
    env, core, recorder = make(dut, 56)
    await env.start()
    lock = line_at(35, 9) + 8
    line = env.pages.translate(lock) >> 6
    worst = 0
    for delay in (0, 7, 23, 41, 60):
        core.clear_script()
        await env.run([MemOp("store", lock, 3, data=1)])
        await env.idle(20)
        first = await env.run([MemOp("lr", lock, 3)])
        start = env.cycle
        trigger = Trigger(env, lambda c, start=start, delay=delay: c >= start + delay, line,
                          {8 + k: 0 for k in range(8)})
        spins = 0
        while True:
            core.clear_script()
            results = await env.run([MemOp("lr", lock, 3)])
            spins += 1
            if results[0].value == 0:
                break
            assert spins < 200, f"delay {delay}: the loop still reads {results[0].value:#x} after {spins} LRs"
        access = trigger.access
        assert access is not None and access.answered is not None, f"delay {delay}: the probe was not answered"
        wait = access.answered - access.valid_at
        worst = max(worst, wait)
        dut._log.info("delay %d: LR done at %d, probe on B at %d, taken %d, answered %d, loop ended after %d LRs",
                      delay, first[0].complete, access.valid_at, access.accepted, access.answered, spins)
        assert wait <= LR_WINDOW + PROBE_SERVICE, f"delay {delay}: the probe waited {wait} cycles for its answer"
        await quiet(env)
    figure(dut, "lr_window_restart", f"longest probe {worst} cycles from B to its answer "
                                     f"(bound {LR_WINDOW} + {PROBE_SERVICE})")


# OLDEST-LOAD LATENCY

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
async def oldest_load_latency_with_probes(dut):
    """Latency of the oldest unfinished load on a miss while the agent writes other lines.

    Sixteen sets are filled with dirty lines and loads to new lines in those
    sets issue in random order, as in the measurement without probes. The
    agent writes dirty lines of sixteen other sets every 3 cycles, so
    ProbeAckData shares channel C with the Writebacks and probes share the
    controller. No load's own line is probed.
    """
    latency = 30
    env, core, recorder = make(dut, 51, l2_latency=(latency, latency), l2_wback_latency=(4, 12),
                               oldest_first_rate=0.0, issue_delay=(1, 12))
    await env.start()
    rng = random.Random(51)
    ways = env.cfg.l1d_ways
    sets = range(8, 24)
    resident = [line_at(s, tag) for tag in range(1, ways + 1) for s in sets]
    bystanders = [line_at(s, 40 + tag) for tag in range(2) for s in range(40, 56)]
    await warm(env, resident + bystanders)
    core.clear_script()
    await env.run([MemOp("store", line + 8 * rng.randrange(8), 3, data=rng.getrandbits(64))
                   for line in resident + bystanders])
    await env.idle(80)
    hammer = Hammer(env, [line >> 6 for line in bystanders], 3, range(0, 8), 51)
    misses = [line_at(s, tag) + 8 * rng.randrange(8) for tag in range(20, 26) for s in sets]
    start = env.cycle
    core.clear_script()
    results = await env.run([MemOp("load", address, 3) for address in misses])
    hammer.stop()
    worst, over, finished = (0, None), 0, 0
    bound = latency + OLDEST_LOAD_MARGIN
    for index, result in enumerate(results):
        begin = max(result.issue, finished)
        worst = max(worst, (result.data - begin, index))
        over += result.data - begin > bound
        finished = max(finished, result.data)
    probes = len(events(env, "B", start=start))
    slow = results[worst[1]]
    requests = [c for c, _, _, _ in events(env, "A", env.pages.translate(slow.op.addr) >> 6, start=start)]
    dut._log.info("slowest load %d: issue %d, wakeups %s, data %d, request for its line at %s, older loads "
                  "done at %d", worst[1], slow.issue, slow.wakeups, slow.data, requests,
                  max([r.data for r in results[:worst[1]]], default=0))
    figure(dut, "oldest_load_latency_with_probes",
           f"worst {worst[0]} cycles (load {worst[1]}), {over} of {len(results)} loads over the bound, "
           f"L2 latency {latency}, {probes} probes to other lines (target {bound})")
    await quiet(env)
    await env.check_memory()
    assert worst[0] <= bound, f"oldest load took {worst[0]} cycles"


@cocotb.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
async def oldest_load_after_writeback(dut):
    """Second review, case 5: the oldest load misses on a line that a younger miss has just written back.

    A younger load's miss evicts dirty line X, and the oldest load to X
    issues from 0 to 10 cycles after that miss's request. The WbAck comes as
    late as a grant, 16 cycles after the Writeback. The read may go once the
    Writeback is taken on C, and the L2 grants it after the WbAck, so the
    oldest load's latency must stay within L2 latency plus 24. A read that
    waited for the WbAck would take another 16 cycles.
    """
    latency = 16
    env, core, recorder = make(dut, 52, l2_wback_latency=(latency, latency))
    await env.start()
    rng = random.Random(52)
    set_index = 27
    new = line_at(set_index, 60)
    victim = None
    worst = (0, None)
    landed = 0
    bound = latency + OLDEST_LOAD_MARGIN
    for delay in range(-1, 11):
        await env.reset()
        env.l2.log.clear()
        lines = await dirty_set(env, set_index, 1, rng)
        if victim is None:
            # Learn the victim of the miss
            start = env.cycle
            core.clear_script()
            await env.run([MemOp("load", new, 3)])
            await quiet(env)
            written = events(env, "C", opcode=C_WRITEBACK, start=start)
            assert written, "the miss wrote no line back"
            victim = written[0][2] << 6
            assert victim in lines
            continue
        start = env.cycle
        core.clear_script()
        core.issue(1, LOAD, 0)
        core.issue(0, LOAD, 2 + delay)
        results = await env.run([MemOp("load", victim + 8, 3), MemOp("load", new, 3)])
        await quiet(env)
        written = events(env, "C", victim >> 6, C_WRITEBACK, start)
        where = f"oldest load {delay} cycles after the younger miss"
        oldest = results[0]
        assert oldest.value == oldest.expect.value, where
        reads = events(env, "A", victim >> 6, start=start)
        # Points where the oldest load hit before the eviction, or the miss took another way, do not count
        if written and reads and reads[0][0] > written[-1][0]:
            landed += 1
            worst = max(worst, (oldest.data - oldest.issue, delay))
    figure(dut, "oldest_load_after_writeback",
           f"worst {worst[0]} cycles (delay {worst[1]}), L2 latency {latency}, WbAck after {latency} "
           f"(target {bound})")
    assert landed >= 4, f"only {landed} oldest loads read their line after its Writeback"
    assert worst[0] <= bound, f"oldest load took {worst[0]} cycles"


@cocotb.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms")
async def read_passes_writeback(dut):
    """Protocol model counterexample: a read of a line whose Writeback is still on C.

    A younger miss evicts dirty line X while C is held low for its first 24
    cycles, and the oldest load to X issues 4 to 16 cycles after the miss.
    The L1 must not read X before the Writeback's last beat is taken, which
    the L2 model checks, and the load must return the written-back data.
    """
    env, core, recorder = make(dut, 55)
    await env.start()
    rng = random.Random(55)
    set_index = 29
    new = line_at(set_index, 60)
    victim = None
    landed = 0
    hold = 24
    for issue_at in range(2, 17, 2):
        await env.reset()
        env.l2.log.clear()
        lines = await dirty_set(env, set_index, 1, rng)
        if victim is None:
            start = env.cycle
            core.clear_script()
            await env.run([MemOp("load", new, 3)])
            await quiet(env)
            written = events(env, "C", opcode=C_WRITEBACK, start=start)
            assert written and written[0][2] << 6 in lines, "the miss wrote no line of the set back"
            victim = written[0][2] << 6
            continue
        start = env.cycle
        due = at(core, hold)

        def release(c, due=due):
            if due(c):
                env.l2.c_hold = False

        env.l2.c_hold = True
        env.l2.hooks.append(release)
        core.clear_script()
        core.issue(1, LOAD, 0)
        core.issue(0, LOAD, issue_at)
        results = await env.run([MemOp("load", victim + 8, 3), MemOp("load", new, 3)])
        await quiet(env)
        env.l2.hooks.remove(release)
        env.l2.c_hold = False
        where = f"oldest load {issue_at} cycles after the miss"
        assert results[0].value == results[0].expect.value, f"{where}: the oldest load returned stale data"
        written = events(env, "C", victim >> 6, C_WRITEBACK, start)
        reads = events(env, "A", victim >> 6, start=start)
        if written and reads:
            assert reads[0][0] > written[-1][0], f"{where}: read at {reads[0][0]}, Writeback beats {written}"
            landed += 1
    dut._log.info("%d points read the line after its Writeback", landed)
    assert landed >= 4, f"only {landed} points read the line after its Writeback"


# PROBES WHILE A GRANT'S SECOND BEAT IS HELD

async def held_beat_case(env, set_index, hold):
    core = env.core
    l2 = env.l2
    resident = [line_at(s, tag) for tag in (1, 2) for s in range(16)]
    await warm(env, resident)
    target = line_at(set_index, 30) + 8
    line = env.pages.translate(target) >> 6
    probed = [line_at(set_index, 1)] + [line_at((set_index + 1 + k) % 16, 2) for k in range(5)]
    probed = [env.pages.translate(address) >> 6 for address in probed]
    start = env.cycle
    accesses = []
    failure = None

    def offer(c):
        first = events(env, "D", line, D_GRANT_DATA, start)
        if not accesses and first and c > first[0][0]:
            accesses.extend(l2.access(c, address, force=B_PROBE_INVALIDATE) for address in probed)

    l2.second_beat_hold = hold
    l2.hooks.append(offer)
    core.clear_script()
    try:
        await env.run([MemOp("load", target, 3)])
        await quiet(env)
    except CheckError as error:
        # Only a probe past the model's limit ends the point early, after which the block is reset
        if "o_l2b_ready" not in str(error):
            raise
        failure = str(error)
        await env.reset()
    finally:
        l2.hooks.remove(offer)
        l2.second_beat_hold = 0

    beats = events(env, "D", line, D_GRANT_DATA, start)
    label = f"set {set_index}, second beat held {hold} cycles"
    assert len(accesses) == len(probed), f"{label}: the probes were never offered"
    reached = (bool(beats) and accesses[0].valid_at == beats[0][0] + 1
               and (len(beats) == 1 or beats[1][0] > accesses[0].valid_at))
    waits = [access.waited for access in accesses]
    return label, waits, failure, reached


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms", expect_error=known_issue("probes_while_second_beat_held"))
async def probes_while_second_beat_held(dut):
    """Six probes wait on B while the L2 holds the second beat of the oldest load's grant.

    The lines of two pages in sets 0 to 15 are clean in the L1 and no LR is
    open. A single load misses on a new line of set S, the L2 sends beat 0 of
    its GrantData 30 cycles after the read and holds beat 1 for 70, 100 or
    150 cycles. From the next cycle the L2 offers a ProbeInvalidate of
    another line of S, then five of lines in other sets, each as soon as the
    one before is taken. C is always ready, so every probe must be taken
    within 64 cycles, whatever the gap between the beats.
    """
    # The model stops a point only past 120 cycles, ahead of the design's own 128-cycle assertion,
    # so that longer waits are measured and the sweep goes on. The bound is checked below.
    env, core, recorder = make(dut, 57, l2_latency=(30, 30), l2c_ready_rate=1.0, probe_wait_limit=120)
    await env.start()
    runs = []
    for set_index in (5, 12):
        for hold in (70, 100, 150):
            await env.reset()
            runs.append(await held_beat_case(env, set_index, hold))
    worst = max(runs, key=lambda run: max(run[1]))
    over = [run for run in runs if max(run[1]) > PROBE_WAIT_LIMIT or run[2] is not None]
    for label, waits, failure, reached in runs:
        dut._log.info("%s: C-ready cycles each probe waited %s%s", label, waits,
                      f", stopped by the model: {failure}" if failure else "")
    figure(dut, "probes_while_second_beat_held",
           f"longest wait {max(worst[1])} cycles with C ready ({worst[0]}), {len(over)} of {len(runs)} points "
           f"over {PROBE_WAIT_LIMIT}")
    assert all(run[3] for run in runs), "a point offered its first probe outside the held gap"
    if over:
        label, waits, failure, _ = over[0]
        raise ProbeWaitMissed(f"{len(over)} points with a probe waiting over {PROBE_WAIT_LIMIT} cycles with C "
                              f"ready, first {label}: waits {waits}")


# RANDOM WITH PROBES

PROBE_KNOBS = dict(probe_rate=0.04, probe_after_reset_rate=1.0)


@cocotb.test(timeout_time=TIMEOUT_MS * 60, timeout_unit="ms")
async def random_probe_storm(dut):
    """A random stream over six lines while the agent probes and writes them at a high rate, with
    ready low on A and C about one cycle in three and a reset in mid-traffic."""
    seed = 53
    rng = random.Random(seed)
    pool = AddressPool.small(rng, lines=6)
    knobs = Knobs(probe_rate=0.12, probe_after_reset_rate=1.0, l2a_ready_rate=0.65, l2c_ready_rate=0.65,
                  flush_rate=0.005)
    env = LsuEnv(dut, BUILD, seed, knobs, pages=pool.pages, log=dut._log)
    await env.start()
    await env.run(random_mix(rng, 500, pool), stop_after=700)
    await env.reset(3)
    results = await env.run(random_mix(rng, 1500, pool))
    await env.check_memory()
    assert all(result.done for result in results)
    stats = env.l2.stats
    dut._log.info("%d cycles, L2 agent %s, %d ordering flushes", env.counters.cycles, stats,
                  env.counters.order_flushes)
    assert stats["probes"] > 100 and stats["agent_writes"] > 50


# ENVIRONMENT CHECKS, RUN BY PYTEST

@pytest.mark.parametrize("build", ("large", "small"))
def test_probes(build):
    import runner
    runner.run("top_probes", "mfl_lsu", "test_top_probes", HERE, build=build)


def l2_alone(**changes):
    cfg = BUILDS["small"]
    counters = Counters()
    sb = Scoreboard(cfg, counters)
    knobs = Knobs(l2_latency=(2, 2), l2_wback_latency=(1, 1), l2_beat_gap_rate=0.0, **changes)
    return L2Model(cfg, knobs, random.Random(1), 11, sb, counters), cfg


def step(l2, cfg, c, a=None, c_msg=None, e=None, b_ready=1):
    drive = Drive(cfg.load_pipes, cfg.tlb_ports)
    l2.drive(c, drive)
    post = Post(4, cfg.tlb_ports)
    post.b_ready = b_ready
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


def granted(l2, cfg, line, opcode=A_READ_UNIQUE, source=0, c=0):
    step(l2, cfg, c, a=(opcode, line, source))
    drives = [step(l2, cfg, k) for k in range(c + 1, c + 6)]
    step(l2, cfg, c + 6, e=(line, source))
    return drives


def beats(data):
    return int.from_bytes(data[:32], "little"), int.from_bytes(data[32:], "little")


def test_probe_answers_are_checked():
    l2, cfg = l2_alone()
    granted(l2, cfg, 0x40)
    l2.access(10, 0x40, {0: 0x11})
    drive = step(l2, cfg, 10)
    assert drive.b_valid and drive.b_opcode == B_PROBE_INVALIDATE and drive.b_addr == 0x40
    with pytest.raises(CheckError, match="oldest unanswered probe"):
        step(l2, cfg, 11, c_msg=(C_PROBE_ACK, 0x41, 0, 0, 0))
    l2, cfg = l2_alone()
    with pytest.raises(CheckError, match="no probe is unanswered"):
        step(l2, cfg, 0, c_msg=(C_PROBE_ACK, 0x40, 0, 0, 0))


def test_probe_ack_data_only_for_a_line_held_exclusive():
    l2, cfg = l2_alone(l2_exclusive_rate=0.0)
    granted(l2, cfg, 0x50, A_READ_SHARED)
    assert l2.directory[0x50] == "S"
    l2.access(10, 0x50, {0: 0x22})
    step(l2, cfg, 10)
    with pytest.raises(CheckError, match="not M"):
        step(l2, cfg, 11, c_msg=(C_PROBE_ACK_DATA, 0x50, 0, 0, 0))


def test_probe_ack_data_must_hold_granted_or_committed_bytes():
    l2, cfg = l2_alone()
    granted(l2, cfg, 0x60)
    line = bytearray(l2.line(0x60))
    l2.store_committed(0x60 * 64, 1, 0xAB)
    l2.access(10, 0x60, {8: 0x33})
    step(l2, cfg, 10)
    line[0] = 0xAB
    low, high = beats(line)
    step(l2, cfg, 11, c_msg=(C_PROBE_ACK_DATA, 0x60, 0, 0, low))
    step(l2, cfg, 12, c_msg=(C_PROBE_ACK_DATA, 0x60, 0, 1, high))
    assert l2.line(0x60)[0] == 0xAB and l2.line(0x60)[8] == 0x33 and 0x60 not in l2.directory
    # A byte that no committed store wrote
    l2, cfg = l2_alone()
    granted(l2, cfg, 0x60)
    line = bytearray(l2.line(0x60))
    line[5] ^= 0xFF
    l2.access(10, 0x60, None, B_PROBE_SHARED)
    step(l2, cfg, 10)
    low, high = beats(line)
    step(l2, cfg, 11, c_msg=(C_PROBE_ACK_DATA, 0x60, 0, 0, low))
    with pytest.raises(CheckError, match="neither the granted"):
        step(l2, cfg, 12, c_msg=(C_PROBE_ACK_DATA, 0x60, 0, 1, high))


def test_writeback_after_probe_ack_of_its_line_is_caught():
    l2, cfg = l2_alone()
    granted(l2, cfg, 0x70)
    l2.access(10, 0x70, {0: 1})
    step(l2, cfg, 10)
    step(l2, cfg, 11, c_msg=(C_PROBE_ACK, 0x70, 0, 0, 0))
    low, high = beats(l2.line(0x70))
    with pytest.raises(CheckError, match="not M"):
        step(l2, cfg, 12, c_msg=(C_WRITEBACK, 0x70, 0, 0, low))


def test_no_probe_between_grant_and_compack_and_no_grant_while_probed():
    l2, cfg = l2_alone()
    step(l2, cfg, 0, a=(A_READ_UNIQUE, 0x80, 0))
    for c in range(1, 4):
        step(l2, cfg, c)
    assert 0x80 in l2.await_ack
    l2.access(4, 0x80, {0: 1})
    for c in range(4, 8):
        assert not step(l2, cfg, c).b_valid
    step(l2, cfg, 8, e=(0x80, 0))
    assert step(l2, cfg, 9).b_valid
    # A read while the probe is unanswered waits for the answer
    l2, cfg = l2_alone()
    l2.access(0, 0x90, {0: 1}, B_PROBE_INVALIDATE)
    step(l2, cfg, 0)
    step(l2, cfg, 1, a=(A_READ_SHARED, 0x90, 1))
    assert not any(step(l2, cfg, c).d_valid for c in range(2, 8))
    step(l2, cfg, 8, c_msg=(C_PROBE_ACK, 0x90, 0, 0, 0))
    drives = [step(l2, cfg, c) for c in range(9, 12)]
    data = [d.d_data for d in drives if d.d_valid]
    assert data and data[0] & 0xFF == 1


def test_upgrade_after_lost_copy_gets_grant_data():
    l2, cfg = l2_alone(l2_exclusive_rate=0.0)
    granted(l2, cfg, 0xA0, A_READ_SHARED)
    step(l2, cfg, 10, a=(A_UPGRADE, 0xA0, 2))
    l2.access(11, 0xA0, {3: 0x44})
    step(l2, cfg, 11)
    step(l2, cfg, 12, c_msg=(C_PROBE_ACK, 0xA0, 0, 0, 0))
    drives = [step(l2, cfg, c) for c in range(13, 17)]
    grants = [d for d in drives if d.d_valid]
    assert [d.d_opcode for d in grants] == [D_GRANT_DATA, D_GRANT_DATA]
    assert (grants[0].d_data >> 24) & 0xFF == 0x44


def test_upgrade_shown_after_the_copy_was_taken_is_caught():
    l2, cfg = l2_alone(l2_exclusive_rate=0.0)
    granted(l2, cfg, 0xA8, A_READ_SHARED)
    l2.access(10, 0xA8, {3: 0x44})
    step(l2, cfg, 10)
    step(l2, cfg, 11, c_msg=(C_PROBE_ACK, 0xA8, 0, 0, 0))
    with pytest.raises(CheckError, match="ReadUnique instead"):
        step(l2, cfg, 12, a=(A_UPGRADE, 0xA8, 2))


def test_compack_and_probe_wait_limits():
    l2, cfg = l2_alone(compack_limit=5)
    step(l2, cfg, 0, a=(A_READ_UNIQUE, 0xB0, 0))
    with pytest.raises(CheckError, match="no CompAck"):
        for c in range(1, 20):
            step(l2, cfg, c)
    l2, cfg = l2_alone(probe_wait_limit=3)
    l2.access(0, 0xC0, None, B_PROBE_SHARED)
    with pytest.raises(CheckError, match="o_l2b_ready"):
        for c in range(0, 10):
            step(l2, cfg, c, b_ready=0)


def test_second_beat_hold():
    l2, cfg = l2_alone()
    l2.second_beat_hold = 5
    step(l2, cfg, 0, a=(A_READ_SHARED, 0xE0, 1))
    beats = [c for c in range(1, 16) if step(l2, cfg, c).d_valid]
    assert beats == [2, 8]


def test_new_then_old_is_caught():
    """The load-load check: a younger load seeing the value before an agent write that an older one saw."""
    from env.core import Uop
    from env.model import Expect
    l2, cfg = l2_alone()
    sb = l2.sb
    old = l2.line(0xD0)[0]
    l2.access(5, 0xD0, {0: old ^ 0x5A})
    step(l2, cfg, 5)

    def load(seq, value, issue):
        op = MemOp("load", 0xD0 << 6, 0)
        uop = Uop(0, op, Expect(pa=0xD0 << 6, value=old, older=(0,)), LOAD, seq, 512)
        uop.issue, uop.data, uop.value = issue, issue + 4, value
        return uop

    sb.retiring_load(20, load(1, old ^ 0x5A, 2))
    with pytest.raises(CheckError, match="new then old"):
        sb.retiring_load(21, load(2, old, 2))
    # A load issued after the write must not return the value before it
    with pytest.raises(CheckError, match="expected"):
        sb.retiring_load(22, load(3, old, 9))


def test_probe_tests_cover_every_counterexample():
    """Each counterexample of the protocol models has a test of its name here, unless its row names a
    test elsewhere, and each test named from here exists."""
    text = (HERE.parents[1] / "doc" / "protocol_models.rst").read_text()
    table = text[text.index("Counterexamples"):]
    rows = re.split(r"\n   \* - ``", table)[1:]
    source = Path(__file__).read_text()
    assert rows, "no counterexample rows found"
    for row in rows:
        name = row.split("``", 1)[0]
        elsewhere = re.search(r"dv/(unit|top)/\S+::\w+", row) and "test_top_probes" not in row
        assert elsewhere or f"async def {name}(" in source, f"counterexample {name} has no test"
    for name in re.findall(r"test_top_probes\.py::(\w+)", text):
        assert f"async def {name}(" in source, f"{name} is named in the protocol models notes but not defined"
