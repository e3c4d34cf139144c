import asyncio
import os
import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "common"))

import cocotb  # noqa: E402

from env import AddressPool, Knobs, LsuEnv, MemOp, random_mix  # noqa: E402
from env.config import (  # noqa: E402
    AMO, AMO_ADD, AMO_AND, AMO_MAX, AMO_MAXU, AMO_MIN, AMO_MINU, AMO_OR, AMO_SWAP, AMO_XOR,
    B_PROBE_INVALIDATE, B_PROBE_SHARED, CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_PAGE, CAUSE_STORE_ACCESS,
    CAUSE_STORE_MISALIGNED, CAUSE_STORE_PAGE, D_GRANT_DATA, EXT_SIGN, EXT_ZERO, FENCE, LINE_BYTES, LR,
    LOAD, MASK64, PAGE_BYTES, SC, STD,
)
from env.l2 import COMPACK_AFTER_FILL, FILL_AFTER_BEAT, Access  # noqa: E402
from env.model import PageMap, RefModel, amo_result, extend, fill_dword  # noqa: E402
from env.ports import Obs, Post  # noqa: E402
from env.scoreboard import CheckError  # noqa: E402
from env.streams import with_atomics  # noqa: E402
from scripted import scripted_env, EAGER  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10
BASE = 0x8000_0000


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_atomics(build):
    import runner
    runner.run("top_atomics", "mfl_lsu", "test_top_atomics", HERE, build=build)


# OPERATIONS AND HELPERS

def load(address, size=3, ext=EXT_ZERO):
    return MemOp("load", address, size, ext=ext)


def store(address, data, size=3):
    return MemOp("store", address, size, data=data)


def lr(address, size=3):
    return MemOp("lr", address, size, ext=EXT_SIGN)


def sc(address, data, size=3):
    return MemOp("sc", address, size, ext=EXT_SIGN, data=data)


def amo(address, func, data, size=3):
    return MemOp("amo", address, size, ext=EXT_SIGN, data=data, func=func)


def fence():
    return MemOp("fence", 0, 3)


def line_at(set_index, tag, base=BASE):
    return base + tag * PAGE_BYTES + set_index * LINE_BYTES


def make(dut, seed, **changes):
    return scripted_env(dut, BUILD, seed, EAGER.but(**changes), log=dut._log)


def live(core, index, kind):
    for uop in core.rob:
        if not uop.wrong and uop.index == index and uop.kind == kind:
            return uop
    return None


async def warm(env, addresses):
    env.core.clear_script()
    await env.run([load(address) for address in addresses])
    await env.idle(8)


def keep_agent_writes_off(env, lines):
    """Turn the agent's writes to `lines` (PA >> 6) into ProbeInvalidate reads.

    The agent's write to a line that an AMO works on lands at a time the
    program does not fix, so the model could not say what the AMO reads.
    Probes of those lines still clear the reservation.
    """
    l2 = env.l2
    start = l2.access

    def access(c, line, write=None, force=None):
        if line in lines and write is not None:
            return start(c, line, None, B_PROBE_INVALIDATE)
        return start(c, line, write, force)

    l2.access = access


def performs(recorder, start):
    return [c for c, post in sorted(recorder.post.items()) if c >= start and post.perform_valid]


# DESIGN-REVIEW FINDING 10

@cocotb.test(timeout_time=TIMEOUT_MS * 6, timeout_unit="ms")
async def test_amo_sc_entry_not_forwarded(dut):
    """Design-review finding 10: a load younger than an AMO or a failing SC to the same bytes.

    An older store writes the doubleword first, so a search that took the
    atomic's SQ entry as the youngest older store would forward its operand.
    The load must return memory's value after the atomic (the AMO's result,
    or the unchanged bytes after a failing SC). The atomic's retire is held
    for 0 or 40 cycles so that its entry stays in the SQ while the load runs.
    """
    env, core, recorder = make(dut, 71)
    await env.start()
    rng = random.Random(71)
    checked = 0
    for case, (kind, size, retire_hold) in enumerate(
            [(k, s, h) for k in ("amo", "sc") for s in (2, 3) for h in (0, 40)]):
        address = line_at(4 + case, 1) + 8 * rng.randrange(8)
        await warm(env, [address])
        first = rng.getrandbits(64) | 1
        operand = rng.getrandbits(64) | (1 << 31) | (1 << 63)
        atomic = amo(address, AMO_XOR, operand, size) if kind == "amo" else sc(address, operand, size)
        ops = [store(address, first), atomic, load(address, size, EXT_SIGN), load(address, 3), load(address, 0)]
        core.clear_script()
        core.hold(1, retire_hold)
        results = await env.run(ops)
        where = f"{kind} size {1 << size}, retire held {retire_hold}"
        if kind == "sc":
            assert results[1].value == 1, f"{where}: an SC with no LR before it returned {results[1].value}"
        for index in (2, 3, 4):
            result = results[index]
            assert result.value == result.expect.value, f"{where}: load {index} returned {result.value:#x}"
        assert results[2].value != extend(operand & ((1 << (8 << size)) - 1), size, EXT_SIGN), (
            f"{where}: the load returned the operand")
        assert results[2].data > results[1].complete, f"{where}: the load returned data before the atomic completed"
        checked += 1
    await env.check_memory()
    dut._log.info("%d loads after an AMO or failing SC returned memory's value", checked)


# REQUIREMENTS CORNER CASE: MSHR-FULL SECONDARY MISS DURING A FENCE DRAIN

@cocotb.test(timeout_time=TIMEOUT_MS * 8, timeout_unit="ms")
async def test_fence_drain_mshr_full_secondary_miss(dut):
    """Every MSHR busy while a FENCE drains the CSB, and a load to a line being filled is a secondary miss.

    Stores to three absent lines come first, so that the FENCE behind them
    reaches the SQ head once they commit. Loads to MSHRS + 2 absent lines of
    other sets follow. All but the oldest load issue first, then the stores'
    data, so that the CSB asks for its lines while those misses are out, and
    the oldest load's miss comes last and can take the MSHR kept for it. A
    fourth store, to the first store's line, issues at once, so that the
    loads' youngest older SQ entry is ready and the previous-store hold of the
    large build does not keep the loads back until the stores' data. Loads
    to lines already being read are issued before their grants, and loads
    behind the FENCE read the stored and filled lines. MSHRs are counted busy
    from the request on A to the CompAck, and a load counts as a secondary
    miss when it issues after the first load of its line and before the
    line's grant, with one read of the line only. Every value, the final
    memory and the watchdog decide each run, and at least one variant must
    reach the case.
    """
    latency = 60
    env, core, recorder = make(dut, 72, l2_latency=(latency, latency))
    await env.start()
    rng = random.Random(72)
    mshrs = env.cfg.mshrs
    landed = 0
    for variant in range(6):
        await env.reset()
        tag = 20 + variant
        store_lines = [line_at(40 + k, tag) for k in range(3)]
        load_lines = [line_at(2 + k, tag) for k in range(mshrs + 2)]
        data = [rng.getrandbits(64) for _ in store_lines]
        ops = [store(line + 8, value) for line, value in zip(store_lines, data)]
        ops.append(store(store_lines[0] + 16, rng.getrandbits(64)))
        primary = list(range(len(ops), len(ops) + len(load_lines)))
        ops += [load(line) for line in load_lines]
        secondary = list(range(len(ops), len(ops) + 3))
        ops += [load(load_lines[k] + 8 * (1 + variant % 4)) for k in (1, 2, 0)]
        ops += [fence() for _ in range(1 + variant % 2)]
        behind = len(ops)
        ops += [load(store_lines[0] + 8), load(load_lines[-1] + 16), load(load_lines[0] + 24)]

        busy = {}

        def count(c, busy=busy):
            fence_live = any(u.kind == FENCE and u.cmpl is None for u in core.rob)
            busy[c] = (len(env.l2.outstanding) + len(env.l2.await_ack), fence_live)

        env.l2.hooks.append(count)
        core.clear_script()
        filled = mshrs // env.cfg.load_pipes
        for order, index in enumerate(primary[1:]):
            core.issue(index, LOAD, order // env.cfg.load_pipes)
        for index in range(len(store_lines)):
            core.issue(index, STD, filled + 1)
        core.issue(primary[0], LOAD, filled + 6 + variant)
        for order, index in enumerate(secondary):
            core.issue(index, LOAD, filled + 16 + 3 * variant + order)
        start = env.cycle
        results = await env.run(ops)
        await env.idle(4)
        env.l2.hooks.remove(count)

        full_in_fence = [c for c, (used, fence_live) in busy.items() if used >= mshrs and fence_live]
        grants = {}
        reads = {}
        for c, channel, opcode, line, beat in env.l2.log:
            if c < start:
                continue
            if channel == "A":
                reads.setdefault(line, []).append(c)
            if channel == "D" and opcode == D_GRANT_DATA and beat == 1:
                grants.setdefault(line, c)
        merged = []
        for index, first in zip(secondary, (primary[1], primary[2], primary[0])):
            line = env.pages.translate(ops[index].addr) >> 6
            issue = results[index].issue
            if results[first].issue < issue < grants.get(line, 0) and len(reads.get(line, ())) == 1:
                merged.append((index, issue, busy.get(issue, (0, False))[0]))
        full_merge = [entry for entry in merged if entry[2] >= mshrs]
        fences = [result for result in results if result.op.kind == "fence"]
        for index in range(behind, len(ops)):
            assert all(results[index].data > f.complete for f in fences), "a load passed the FENCE"
        dut._log.info("variant %d: %d cycles with every MSHR busy during the FENCE (most busy %d), secondary "
                      "misses (op, issue, MSHRs busy) %s", variant, len(full_in_fence),
                      max(used for used, _ in busy.values()), merged)
        if full_in_fence and full_merge:
            landed += 1
        await env.check_memory()
    assert landed >= 1, "no variant had every MSHR busy during the FENCE with a secondary miss"


# REQUIREMENTS CORNER CASE: RESERVATION LOST TO A PROBE

@cocotb.test(timeout_time=TIMEOUT_MS * 8, timeout_unit="ms")
async def test_reservation_lost_to_probe(dut):
    """LR, a probe of the line from the second agent, then SC: the SC fails and writes nothing.

    The agent reads the line with ProbeInvalidate, reads it with
    ProbeShared, or writes other bytes of it, 0 to 16 cycles after the LR
    completes. The SC's data is issued 200 cycles later, after the probe
    has been answered. A run without a probe must see the SC succeed.
    """
    env, core, recorder = make(dut, 73)
    await env.start()
    rng = random.Random(73)
    failed = succeeded = 0
    variants = [("none", 0)] + [(probe, delay) for probe in ("invalidate", "shared", "write")
                                for delay in (0, 4, 16)]
    for number, (probe, delay) in enumerate(variants):
        address = line_at(12 + number, 2) + 16
        line = env.pages.translate(address) >> 6
        await warm(env, [address])
        operand = rng.getrandbits(64) | 1
        ops = [lr(address), sc(address, operand), load(address), load(address + 8)]

        trigger = {}

        def hook(c, trigger=trigger, probe=probe, delay=delay, line=line):
            uop = live(core, 0, LR)
            if uop is not None and uop.cmpl is not None:
                trigger.setdefault("lr_done", uop.cmpl)
            if probe == "none" or "access" in trigger or c < trigger.get("lr_done", c + 1) + delay:
                return
            if probe == "write":
                trigger["access"] = env.l2.access(c, line, {40 + k: rng.getrandbits(8) for k in range(8)})
            else:
                force = B_PROBE_INVALIDATE if probe == "invalidate" else B_PROBE_SHARED
                trigger["access"] = env.l2.access(c, line, None, force)

        env.l2.hooks.append(hook)
        core.clear_script()
        core.issue(1, STD, 200)
        results = await env.run(ops)
        env.l2.hooks.remove(hook)
        where = f"{probe} probe {delay} cycles after the LR"
        if probe == "none":
            assert results[1].value == 0, f"{where}: the SC failed"
            assert results[2].value == operand, f"{where}: the load did not see the SC's data"
            succeeded += 1
            continue
        access = trigger.get("access")
        assert access is not None and access.answered is not None, f"{where}: the probe was not answered"
        assert access.answered < results[1].complete, f"{where}: the probe was answered after the SC"
        assert results[1].value == 1, f"{where}: the SC returned {results[1].value}, expected failure"
        assert results[2].value != operand and results[2].value == results[2].expect.value, (
            f"{where}: the load returned {results[2].value:#x}")
        dut._log.info("%s: probe valid %d, answered %d, LR done %d, SC done %d", where, access.valid_at,
                      access.answered, results[0].complete, results[1].complete)
        failed += 1
    await env.check_memory()
    assert failed == len(variants) - 1 and succeeded == 1


# SECOND REVIEW, CASE 3: INTERRUPT AROUND THE PERFORM HANDSHAKE

def perform_programs(address, rng):
    operand = rng.getrandbits(64) | 1
    return {
        "amo add double": [amo(address, AMO_ADD, operand, 3), load(address)],
        "amo add word": [amo(address, AMO_ADD, operand, 2), load(address)],
        "amo max word": [amo(address, AMO_MAX, operand, 2), load(address, 2, EXT_SIGN)],
        "sc double": [lr(address), sc(address, operand, 3), load(address)],
        "sc word": [lr(address), sc(address, operand, 2), load(address, 2, EXT_SIGN)],
    }


@cocotb.test(timeout_time=TIMEOUT_MS * 40, timeout_unit="ms")
async def test_perform_flush_sweep(dut):
    """Second review, case 3: an interrupt at the ROB head in every cycle around o_seq_perform_valid.

    A first run of each program finds the announcement cycle. Each later run
    takes one interrupt at a cycle from 8 before it to 4 after it. Before or
    in the announcement cycle the interrupt flushes from the head and the
    core sends the atomic again. After it the atomic must retire, and the
    interrupt flushes from the micro-op after its STD. In every case memory
    changes exactly once: the model's values (the old value an AMO returns
    and the load after it) and the final memory decide it, and a flush in
    the announcement cycle must be followed by one more announcement only.
    """
    env, core, recorder = make(dut, 74)
    await env.start()
    rng = random.Random(74)
    seen = {"before": 0, "same": 0, "after": 0}
    for number, (name, ops) in enumerate(perform_programs(line_at(50, 3) + 24, rng).items()):
        address = ops[0].addr
        await env.reset()
        await warm(env, [address])
        core.clear_script()
        start = env.cycle
        await env.run(ops)
        base = performs(recorder, start)
        assert len(base) == 1, f"{name}: {len(base)} announcements without an interrupt"
        announce = base[0] - core.t0
        for offset in range(max(0, announce - 8), announce + 5):
            await env.reset()
            await warm(env, [address])
            core.clear_script()
            core.interrupt(offset)
            start = env.cycle
            results = await env.run([MemOp(**vars(op)) for op in ops])
            taken = core.interrupt_log
            announced = performs(recorder, start)
            where = f"{name}, interrupt at offset {offset}"
            assert taken, f"{where}: the interrupt was not taken"
            cycle = taken[0][0]
            # An SC sent again after a flush may fail, because the flush of a
            # started SC clears the reservation, and then announces nothing
            again = (0, 1) if name.startswith("sc") else (1,)
            if not announced or cycle < announced[0]:
                seen["before"] += 1
                assert len(announced) in again, f"{where}: announcements {announced}"
            elif cycle == announced[0]:
                seen["same"] += 1
                assert len(announced) - 1 in again, f"{where}: announcements {announced} after a flush at {cycle}"
            else:
                seen["after"] += 1
                assert len(announced) == 1, f"{where}: announcements {announced} after a flush at {cycle}"
            atomic = results[1] if ops[0].kind == "lr" else results[0]
            assert atomic.done and atomic.value == atomic.expect.value, f"{where}: returned {atomic.value}"
            await env.check_memory()
        dut._log.info("%s: announcement %d cycles after the program was sent, %s", name, announce, seen)
    assert all(seen.values()), f"interrupts before, in and after the announcement cycle: {seen}"


# HELD COMPACK AT ITS LIMIT

@cocotb.test(timeout_time=TIMEOUT_MS * 10, timeout_unit="ms")
async def test_compack_held_to_limit(dut):
    """An AMO or LR loses its micro-op to an interrupt between its ReadUnique and the grant.

    The line is absent and the L2 answers after 40 cycles. The interrupt
    flushes from the ROB head 0, 12 or 24 cycles after the request was taken
    on A, and the core stub allocates nothing for 120 cycles after it, so the
    requester makes no next attempt while the grant waits. Its CompAck must
    then come once, more than 32 cycles after the grant's last beat, because
    the fill completes after that beat, and within 32 + 8 + 2 cycles of it.
    The 8 cycles are the environment's bound from last beat to fill
    completion and the 2 the CompAck's own delay. No other grant waits in
    that time, so the MSHRS term of the general bound does not apply. The
    atomic sent again must return the model's value, an SC after the LR must
    succeed, and a ProbeInvalidate of the line must be answered afterwards.
    """
    latency = 40
    pause = 120
    env, core, recorder = make(dut, 78, l2_latency=(latency, latency))
    await env.start()
    rng = random.Random(78)
    bound = COMPACK_AFTER_FILL + FILL_AFTER_BEAT
    for number, (kind, delay) in enumerate([(k, d) for k in ("amo", "lr") for d in (0, 12, 24)]):
        await env.reset()
        address = line_at(24 + number, 7) + 8 * rng.randrange(8)
        line = env.pages.translate(address) >> 6
        operand = rng.getrandbits(64)
        if kind == "amo":
            ops = [amo(address, AMO_ADD, operand), load(address)]
        else:
            ops = [lr(address), sc(address, operand), load(address)]
        where = f"{kind}, interrupt {delay} cycles after the request"

        # Interrupt after the request, then no allocation for a while
        trigger = {}

        def hook(c, trigger=trigger, line=line, delay=delay):
            if "interrupt" in trigger or core.t0 is None:
                return
            sent = [entry[0] for entry in env.l2.log if entry[1] == "A" and entry[3] == line]
            if sent and c >= sent[0] + delay:
                trigger["interrupt"] = c + 1
                trigger["resume"] = c + 1 + pause
                core.interrupt(c + 1 - core.t0)

        def delayed_group(c, obs, flushing, trigger=trigger, build_group=core._build_group):
            if c < trigger.get("resume", 0):
                return []
            return build_group(c, obs, flushing)

        env.l2.hooks.append(hook)
        core._build_group = delayed_group
        core.clear_script()
        start = env.cycle
        try:
            results = await env.run(ops)
        finally:
            env.l2.hooks.remove(hook)
            del core._build_group

        # The interrupt fell between the request and the grant
        log = [entry for entry in env.l2.log if entry[0] >= start]
        requests = [c for c, channel, _, addr, _ in log if channel == "A" and addr == line]
        last_beats = [c for c, channel, opcode, addr, beat in log
                      if channel == "D" and addr == line and opcode == D_GRANT_DATA and beat == 1]
        assert core.interrupt_log, f"{where}: the interrupt was not taken"
        interrupt = core.interrupt_log[0][0]
        assert interrupt == trigger["interrupt"], f"{where}: interrupt at {interrupt}, asked for {trigger}"
        assert requests and last_beats, f"{where}: requests {requests}, last beats {last_beats}"
        assert requests[0] < interrupt < last_beats[0], (
            f"{where}: request {requests[0]}, interrupt {interrupt}, last beat {last_beats[0]}")

        # One CompAck, at the limit, before the requester came back
        last_beat = last_beats[0]
        acks = [c for c, channel, _, addr, _ in log if channel == "E" and addr == line and c > last_beat]
        others = [(c, addr) for c, channel, _, addr, beat in log
                  if addr != line and ((channel == "D" and beat == 1) or channel == "E")
                  and requests[0] <= c <= last_beat + bound]
        atomic = results[0]
        assert len(acks) == 1, f"{where}: CompAcks {acks} after the last beat at {last_beat}"
        ack = acks[0]
        assert not others, f"{where}: other grants or CompAcks in the window {others}"
        assert atomic.attempts == 2 and atomic.alloc >= trigger["resume"], (
            f"{where}: {atomic.attempts} allocations, the last at {atomic.alloc}")
        assert ack < atomic.alloc, f"{where}: CompAck at {ack}, the atomic was sent again at {atomic.alloc}"
        assert 32 < ack - last_beat <= bound, (
            f"{where}: CompAck {ack - last_beat} cycles after the last beat, expected 33 to {bound}")
        assert len(requests) == 1, f"{where}: requests for the line at {requests}"

        # The atomic sent again, and what follows it
        assert atomic.done and atomic.value == atomic.expect.value, (
            f"{where}: returned {atomic.value:#x}, model {atomic.expect.value:#x}")
        if kind == "lr":
            assert results[1].value == 0, f"{where}: the SC after the LR sent again failed"
        assert results[-1].value == results[-1].expect.value, f"{where}: the load returned {results[-1].value:#x}"

        # The line can be probed again
        probe = env.l2.access(env.cycle, line, None, B_PROBE_INVALIDATE)
        for _ in range(200):
            if probe.answered is not None:
                break
            await env.idle(1)
        assert probe.accepted is not None and probe.answered is not None, f"{where}: the probe was not answered"
        await env.check_memory()
        dut._log.info("%s: request %d, interrupt %d, last beat %d, CompAck %d (%d after the last beat), "
                      "sent again %d, probe taken %d", where, requests[0], interrupt, last_beat, ack,
                      ack - last_beat, atomic.alloc, probe.accepted)


# RESET IN MID OPERATION

@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def test_reset_mid_fence_drain(dut):
    """Reset while a FENCE waits for committed stores to absent lines, then traffic from the first cycle.

    The reset falls 2 to 62 cycles after the program starts, while the
    stores' ReadUnique requests are outstanding. The program after reset is
    allocated in its first cycle and mixes stores, FENCE, AMO, LR, SC and
    loads to the same lines.
    """
    latency = 40
    env, core, recorder = make(dut, 75, l2_latency=(latency, latency))
    await env.start()
    rng = random.Random(75)
    landed = 0
    lines = [line_at(20 + k, 5) for k in range(3)]
    for stop in range(2, 64, 6):
        ops = [store(line + 8 * k, rng.getrandbits(64)) for k, line in enumerate(lines)]
        ops += [fence(), load(lines[0] + 8), load(lines[2])]
        core.clear_script()
        await env.run(ops, stop_after=stop)
        fences = [u for u in core.rob if u.kind == FENCE and u.cmpl is None]
        committed = [u for u in core.stores if u.partner is not None and u.partner.retire is not None]
        if fences and committed and env.l2.outstanding:
            landed += 1
        await env.reset(3)
        first = env.cycle
        after = [amo(lines[0] + 8, AMO_ADD, rng.getrandbits(64)), store(lines[1], rng.getrandbits(64)), fence(),
                 lr(lines[2]), sc(lines[2], rng.getrandbits(64)), load(lines[0] + 8), load(lines[1]),
                 load(lines[2])]
        core.clear_script()
        results = await env.run(after)
        assert results[0].alloc == first, f"reset at {stop}: the first micro-op was allocated at {results[0].alloc}"
        assert all(result.done for result in results)
        await env.check_memory()
    dut._log.info("%d of %d resets fell while the FENCE waited for committed stores", landed, len(range(2, 64, 6)))
    assert landed >= 3, f"only {landed} resets fell in the FENCE drain"


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def test_reset_mid_amo(dut):
    """Reset while an AMO runs, from its line's ReadUnique to after its write, then traffic from the first cycle.

    The AMO's line is absent, so the AMO takes an L2 round trip of 30 cycles.
    The reset falls 1 to 69 cycles after the program starts. The program
    after reset runs an AMO, LR and SC on the same line from its first cycle.
    """
    latency = 30
    env, core, recorder = make(dut, 76, l2_latency=(latency, latency))
    await env.start()
    rng = random.Random(76)
    address = line_at(33, 6) + 40
    landed = {"running": 0, "announced": 0}
    for stop in range(1, 70, 3):
        ops = [store(address - 8, rng.getrandbits(64)), amo(address, AMO_ADD, rng.getrandbits(64)), load(address)]
        core.clear_script()
        start = env.cycle
        await env.run(ops, stop_after=stop)
        running = [u for u in core.rob if u.kind == AMO and u.cmpl is None]
        if running:
            landed["running"] += 1
            if running[0].performed is not None or performs(recorder, start):
                landed["announced"] += 1
        await env.reset(3)
        first = env.cycle
        after = [amo(address, AMO_SWAP, rng.getrandbits(64)), lr(address), sc(address, rng.getrandbits(64)),
                 load(address), amo(address, AMO_MINU, rng.getrandbits(64), 2), load(address)]
        core.clear_script()
        results = await env.run(after)
        assert results[0].alloc == first, f"reset at {stop}: the first micro-op was allocated at {results[0].alloc}"
        assert results[2].value == 0, f"reset at {stop}: the SC after the LR failed"
        await env.check_memory()
    dut._log.info("resets while the AMO ran: %s", landed)
    assert landed["running"] >= 5 and landed["announced"] >= 1, f"resets while the AMO ran: {landed}"


# RANDOM STREAMS

@cocotb.test(timeout_time=TIMEOUT_MS * 120, timeout_unit="ms")
async def test_random_atomics(dut):
    """Random loads and stores with FENCE, AMO, LR and SC at about one in 25, on eight lines.

    The agent probes and writes the lines, but only probes the three lines
    that the atomics use. Flushes, interrupts, mispredicted paths, DTLB
    misses, faults and ready low on A and C run throughout, with a reset in
    mid-traffic. Every SC outcome is checked against the reservation rule
    of the scoreboard.
    """
    seed = 77
    rng = random.Random(seed)
    pool = AddressPool.small(rng, lines=8, faults=True)
    atomic_lines = pool.lines[:3]
    knobs = Knobs(probe_rate=0.03, probe_after_reset_rate=1.0, flush_rate=0.004, interrupt_rate=0.01,
                  wrong_path_rate=0.01, tlb_miss_rate=0.03, l2a_ready_rate=0.8, l2c_ready_rate=0.8)
    env = LsuEnv(dut, BUILD, seed, knobs, pages=pool.pages, log=dut._log)
    keep_agent_writes_off(env, {pool.pages.translate(line) >> 6 for line in atomic_lines})
    await env.start()

    def program(count):
        plain = random_mix(rng, count, pool, misalign_rate=0.02, fault_rate=0.02)
        return with_atomics(rng, plain, atomic_lines, rate=0.04, fault_lines=pool.fault_lines,
                            misalign_rate=0.03, fault_rate=0.03)

    await env.run(program(500), stop_after=900)
    await env.reset(3)
    results = await env.run(program(1500))
    await env.check_memory()
    assert all(result.done for result in results)
    kinds = {}
    for result in results:
        if result.op.is_barrier and result.cause is None:
            kinds[result.op.kind] = kinds.get(result.op.kind, 0) + 1
    sc_passed = sum(1 for r in results if r.op.kind == "sc" and r.cause is None and r.value == 0)
    counters = env.counters
    dut._log.info("%d cycles, barriers retired %s, SC succeeded %d, SC failures %d, interrupts %d, L2 %s",
                  counters.cycles, kinds, sc_passed, counters.sc_failures, counters.interrupts, env.l2.stats)
    assert all(kinds.get(kind, 0) >= 5 for kind in ("lr", "sc", "amo", "fence")), kinds
    assert sc_passed >= 5 and counters.sc_failures >= 1 and counters.interrupts >= 5


# REFERENCE MODEL, RUN BY PYTEST

def test_model_amo_functions():
    """Interface, FENCE, AMO, LR and SC: nine functions on 32 or 64 bits."""
    a, b = 0xFFFF_FFFF_8000_0001, 0x0000_0000_7FFF_FFFF
    assert amo_result(AMO_SWAP, a, b, 3) == b
    assert amo_result(AMO_ADD, a, b, 3) == (a + b) & MASK64
    assert amo_result(AMO_ADD, a, b, 2) == 0x0000_0000
    assert amo_result(AMO_XOR, a, b, 2) == 0xFFFF_FFFE
    assert amo_result(AMO_AND, a, b, 2) == 0x0000_0001
    assert amo_result(AMO_OR, a, b, 2) == 0xFFFF_FFFF
    assert amo_result(AMO_MIN, a, b, 2) == 0x8000_0001
    assert amo_result(AMO_MAX, a, b, 2) == 0x7FFF_FFFF
    assert amo_result(AMO_MINU, a, b, 2) == 0x7FFF_FFFF
    assert amo_result(AMO_MAXU, a, b, 2) == 0x8000_0001
    assert amo_result(AMO_MIN, a, b, 3) == a
    assert amo_result(AMO_MAXU, a, b, 3) == a


def test_model_amo_writes_and_returns_sign_extended_old():
    model = RefModel(seed=9)
    old = model.read(BASE, 4)
    expects = model.evaluate([amo(BASE, AMO_ADD, 5, 2), load(BASE, 2)])
    assert expects[0].value == extend(old, 2, EXT_SIGN)
    assert expects[0].written and expects[0].data == (old + 5) & 0xFFFF_FFFF
    assert expects[1].value == (old + 5) & 0xFFFF_FFFF
    assert model.read(BASE + 4, 4) == RefModel(seed=9).read(BASE + 4, 4)


def test_model_lr_sc_reservation():
    """An SC succeeds only on the line of the last LR, and every SC clears the reservation."""
    model = RefModel(seed=3)
    ops = [lr(BASE), sc(BASE + 8, 0x11), sc(BASE, 0x22), lr(BASE), lr(BASE + 64), sc(BASE, 0x33),
           lr(BASE + 64), amo(BASE + 64, AMO_OR, 1), store(BASE + 72, 7), sc(BASE + 64, 0x44),
           load(BASE + 8), load(BASE), load(BASE + 64)]
    expects = model.evaluate(ops)
    assert [expects[i].value for i in (1, 2, 5, 9)] == [0, 1, 1, 0]
    assert expects[10].value == 0x11 and expects[11].value != 0x33 and expects[12].value == 0x44
    assert expects[1].reserved and not expects[2].reserved and expects[9].reserved


def test_model_sc_outcome_override_and_reevaluate():
    """An SC seen to fail is applied as failed, and what follows it is recomputed in place."""
    from env.model import evaluate_program, reevaluate
    ops = [lr(BASE), sc(BASE, 0x55), load(BASE)] + [load(BASE + 8 * k) for k in range(5)]
    model = RefModel(seed=4)
    original = model.read(BASE, 8)
    snapshots, expects = evaluate_program(model, ops, 4)
    assert expects[2].value == 0x55
    kept = expects[2]
    final = reevaluate(snapshots, ops, expects, 4, 1, {1: False})
    assert expects[1].value == 1 and not expects[1].written
    assert kept.value == original and expects[2] is kept
    assert final.read(BASE, 8) == original


def test_model_fault_causes():
    """LR takes the load causes, SC and AMO the store causes, and misalignment comes first."""
    page = BASE // PAGE_BYTES
    model = RefModel(seed=1, pages=PageMap(page_faults={page + 1}, access_faults={page + 2}))
    assert model.apply(lr(BASE + 4, 3)).cause == CAUSE_LOAD_MISALIGNED
    assert model.apply(lr(BASE + PAGE_BYTES, 3)).cause == CAUSE_LOAD_PAGE
    assert model.apply(sc(BASE + 2, 1, 2)).cause == CAUSE_STORE_MISALIGNED
    assert model.apply(amo(BASE + PAGE_BYTES + 4, AMO_ADD, 1, 3)).cause == CAUSE_STORE_MISALIGNED
    assert model.apply(amo(BASE + PAGE_BYTES, AMO_ADD, 1, 3)).cause == CAUSE_STORE_PAGE
    assert model.apply(sc(BASE + 2 * PAGE_BYTES, 1)).cause == CAUSE_STORE_ACCESS
    fault = model.apply(amo(BASE + 2 * PAGE_BYTES + 8, AMO_SWAP, 1, 3))
    assert fault.tval == BASE + 2 * PAGE_BYTES + 8 and not fault.written
    assert model.read(BASE + 2 * PAGE_BYTES + 8, 8) == RefModel(seed=1).read(BASE + 2 * PAGE_BYTES + 8, 8)
    assert model.apply(fence()).cause is None


def test_random_atomic_stream_keeps_dependences():
    rng = random.Random(5)
    pool = AddressPool.small(rng, lines=4)
    plain = random_mix(rng, 300, pool, dep_rate=0.5, data_dep_rate=0.3)
    targets = [(op.dep is not None and plain[op.dep], op.data_dep is not None and plain[op.data_dep]) for op in plain]
    mixed = with_atomics(rng, plain, pool.lines[:2], rate=0.2)
    assert len(mixed) > len(plain) and any(op.is_barrier for op in mixed)
    for op, (dep, data_dep) in zip([op for op in mixed if not op.is_barrier], targets):
        assert (op.dep is None) == (dep is False) and (op.dep is None or mixed[op.dep] is dep)
        assert (op.data_dep is None) == (data_dep is False) and (op.data_dep is None or mixed[op.data_dep] is data_dep)
    paired = [index for index, op in enumerate(mixed) if op.kind == "sc"
              and any(other.kind == "lr" and other.addr == op.addr for other in mixed[max(0, index - 12):index])]
    assert paired


# ENVIRONMENT CHECKS, RUN BY PYTEST

class SequencerPort:
    """A port in place of the simulator that runs FENCE, AMO, LR and SC only, for the environment's own
    checks.

    It allocates SQ entries, completes STDs at issue plus 1 and runs the
    head's atomic with its own memory and reservation: the result slot is
    claimed two cycles after the start, with the announcement in the same
    cycle, and the data comes four cycles later. `bug` plants one fault.
    `probe(line)` clears the reservation as a probe would.
    """

    def __init__(self, env, bug=None):
        self.env = env
        self.cfg = env.cfg
        self.bug = bug
        self.cycle = 0
        self.reset()

    def reset(self):
        self.free = list(range(self.cfg.sq_entries))
        self.entries = {}
        self.order = []
        self.events = {}
        self.busy = None
        self.memory = {}
        self.reservation = None
        self.writes = {}

    def start_clock(self):
        pass

    async def edge(self):
        pass

    async def settle(self):
        pass

    async def release_reset(self, drive):
        self.reset()
        self.apply(drive)

    def sample_reset_outputs(self):
        return {}

    def at(self, cycle, *event):
        self.events.setdefault(cycle, []).append(event)

    def read(self, pa, nbytes):
        seed = self.env.model.seed
        return sum(self.memory.get(pa + i, (fill_dword(seed, pa + i) >> (8 * ((pa + i) & 7))) & 0xFF) << (8 * i)
                   for i in range(nbytes))

    def probe(self, line):
        if self.reservation == line:
            self.reservation = None

    def sample_obs(self):
        c = self.env.cycle
        self.cycle = c
        obs = Obs(self.cfg.load_pipes)
        obs.ld_ready = [1] * self.cfg.load_pipes
        obs.sta_ready = obs.std_ready = 1
        obs.lq_free = self.cfg.lq_entries
        obs.sq_free = len(self.free)
        for event in self.events.get(c, []):
            name = event[0]
            if name == "claim":
                obs.ld_ready[0] = 0
            elif name == "wake":
                obs.wake_valid[0], obs.wake_dest[0] = 1, event[1]
            elif name == "data":
                obs.data_valid[0], obs.data_dest[0], obs.data[0] = 1, event[1], event[2]
            elif name == "cmpl":
                obs.seq_cmpl_valid, obs.seq_cmpl_rob, obs.seq_cmpl_exc = 1, event[1], event[2]
                obs.seq_cmpl_cause, obs.seq_cmpl_tval = event[3], event[4]
            elif name == "std":
                obs.std_cmpl_valid, obs.std_cmpl_rob = 1, event[1]
        return obs

    def apply(self, drive):
        self.drive = drive

    def sample_post(self):
        c, drive, cfg = self.cycle, self.drive, self.cfg
        post = Post(4, cfg.tlb_ports)
        flushed = drive.flush_valid and (lambda rob: rob >= drive.flush_rob)
        for cycle in list(self.events):
            if cycle >= c:
                continue
            del self.events[cycle]
        if drive.rst_n and drive.flush_valid:
            for rob in [rob for rob in self.entries if flushed(rob)]:
                entry = self.entries.pop(rob)
                self.order.remove(entry)
                self.free.append(entry["sq"])
                for cycle, events in self.events.items():
                    if cycle > c:
                        events[:] = [e for e in events if not (
                            (e[0] == "std" and flushed(e[1])) or (e[0] in ("wake", "data") and e[1] == entry["dest"])
                            or (e[0] == "cmpl" and e[1] == rob))]
                if self.busy is entry:
                    self.busy = None
                    if entry.get("write") is not None and entry["write"][0] >= c:
                        entry["write"] = None
        for lane in range(4):
            if drive.retire_valid[lane] and drive.retire_kind[lane] in (LR, FENCE, STD):
                for entry in list(self.order):
                    if entry["rob"] == drive.retire_rob[lane] or entry.get("std_rob") == drive.retire_rob[lane]:
                        self.order.remove(entry)
                        del self.entries[entry["rob"]]
                        self.free.append(entry["sq"])
        # An STD in lane 0 belongs to the last entry of the group before
        last = self.order[-1] if self.order else None
        for lane in range(4):
            if not drive.alloc_valid[lane] or drive.flush_valid:
                continue
            kind, rob = drive.alloc_kind[lane], drive.alloc_rob[lane]
            if kind == STD:
                post.alloc_sq_idx[lane] = last["sq"]
                last["std_rob"] = rob
                continue
            last = {"kind": kind, "rob": rob, "sq": self.free.pop(0), "addr": None, "data": None, "dest": None}
            self.entries[rob] = last
            self.order.append(last)
            post.alloc_sq_idx[lane] = last["sq"]
        entry = self.entries.get(drive.sta_rob) if drive.sta_valid else None
        if entry is not None:
            entry["addr"] = (drive.sta_base + (drive.sta_imm - ((drive.sta_imm >> 11) << 12))) & MASK64
            entry.update(size=drive.sta_size, func=drive.sta_amo_func, dest=drive.sta_dest)
        for entry in self.order:
            if drive.std_valid and entry.get("std_rob") == drive.std_rob:
                entry["data"] = drive.std_data
                self.at(c + 1, "std", drive.std_rob)
        self._sequence(c, drive, post)
        return post

    def _sequence(self, c, drive, post):
        for entry in self.order:
            write = entry.get("write")
            if write is not None and write[0] == c:
                pa, nbytes, value = write[1:]
                for i in range(nbytes):
                    self.memory[pa + i] = (value >> (8 * i)) & 0xFF
                entry["write"] = None
        if self.busy is not None and self.busy.get("announce") == c:
            post.perform_valid, post.perform_rob = 1, self.busy["rob"]
        if self.busy is not None or not self.order or not drive.head_valid:
            return
        entry = self.order[0]
        kind = entry["kind"]
        if entry["rob"] != drive.head_rob or entry.get("started"):
            return
        if kind != FENCE and (entry["addr"] is None or (kind != LR and entry["data"] is None)):
            return
        entry["started"] = True
        if kind == FENCE:
            self.at(c + 2, "cmpl", entry["rob"], 0, 0, 0)
            return
        op = MemOp({LR: "lr", SC: "sc", AMO: "amo"}[kind], entry["addr"], entry["size"])
        cause = self.env.model.cause(op)
        if cause is not None:
            self.at(c + 2, "cmpl", entry["rob"], 1, cause, entry["addr"])
            return
        pa = self.env.pages.translate(entry["addr"])
        nbytes = 1 << entry["size"]
        old = self.read(pa, nbytes)
        line = pa // LINE_BYTES
        write = None
        if kind == LR:
            value = extend(old, entry["size"], EXT_SIGN)
            self.reservation = line
        elif kind == SC:
            success = self.reservation == line and self.bug != "sc fails"
            self.reservation = None
            value = 0 if success else 1
            if success:
                write = entry["data"] & ((1 << (8 * nbytes)) - 1)
        else:
            value = extend(old, entry["size"], EXT_SIGN)
            write = amo_result(entry["func"], old, entry["data"], entry["size"])
            if self.bug == "operand":
                value = entry["data"]
        start = c + 2
        self.busy = entry
        if write is not None and self.bug != "no announcement":
            entry["announce"] = start
            entry["write"] = (start + 1, pa, nbytes, write)
        if self.bug != "unclaimed":
            self.at(start, "claim")
        self.at(start + 3, "wake", entry["dest"])
        self.at(start + 4, "data", entry["dest"], value)
        self.at(start + 4, "cmpl", entry["rob"], 0, 0, 0)
        entry["done"] = start + 4

    def end(self, c):
        if self.busy is not None and self.busy.get("done", c + 1) <= c:
            self.busy = None


def sequencer_env(bug=None, seed=8, **changes):
    pages = PageMap(page_faults={(BASE >> 12) + 5})
    env = LsuEnv(None, "small", seed, EAGER.but(**changes), pages=pages, port=object())
    port = SequencerPort(env, bug)
    env.port = port
    observe = env.sb.observe

    def observe_and_idle(c, obs, core):
        observe(c, obs, core)
        port.end(c - 1)

    env.sb.observe = observe_and_idle
    return env, port


def run_sequencer(env, ops):
    async def main():
        await env.start()
        return await env.run(ops)
    return asyncio.run(main())


def atomic_program(rng):
    ops = []
    for k in range(12):
        address = BASE + 64 * (k % 3) + 8 * rng.randrange(8)
        ops += [lr(address), sc(address, rng.getrandbits(64)), amo(address, rng.randrange(9), rng.getrandbits(64), 2),
                fence(), sc(address, 1)]
    ops += [amo(BASE + 5 * PAGE_BYTES, AMO_ADD, 1), lr(BASE + 4), fence()]
    return ops


def test_environment_accepts_a_correct_sequencer():
    env, port = sequencer_env()
    results = run_sequencer(env, atomic_program(random.Random(1)))
    assert all(result.done for result in results)
    assert [r.cause for r in results[-3:-1]] == [CAUSE_STORE_PAGE, CAUSE_LOAD_MISALIGNED]
    assert sum(r.value == 0 for r in results if r.op.kind == "sc") == 12
    for pa in range(BASE, BASE + 3 * LINE_BYTES, 8):
        assert port.read(pa, 8) == env.model.read(pa, 8)


def test_interrupts_around_the_announcement():
    """Interrupts at the head in random cycles: memory changes once per atomic that retires."""
    env, port = sequencer_env(interrupt_rate=0.15, seed=11)
    results = run_sequencer(env, atomic_program(random.Random(2)))
    assert all(result.done for result in results) and env.counters.interrupts >= 10
    for pa in range(BASE, BASE + 3 * LINE_BYTES, 8):
        assert port.read(pa, 8) == env.model.read(pa, 8)


@pytest.mark.parametrize("bug, message", [
    ("sc fails", "could not have been lost"),
    ("operand", "expected the old value"),
    ("no announcement", "without announcing its write"),
    ("unclaimed", "the slot was not claimed"),
])
def test_environment_catches_a_sequencer_fault(bug, message):
    env, port = sequencer_env(bug)
    with pytest.raises(CheckError, match=message):
        run_sequencer(env, atomic_program(random.Random(1)))


def test_sc_failure_after_a_probe_is_accepted_and_recomputed():
    """An SC that fails after a probe of its line is accepted, and the load of the line after it expects
    the old bytes."""
    env, port = sequencer_env()
    address = BASE + 16
    line = address // LINE_BYTES
    ops = [lr(address), fence(), fence(), sc(address, 0x1234), lr(address)]
    probe = Access(line, None, B_PROBE_INVALIDATE, 0)
    env.l2.accesses.append(probe)

    def hook(c):
        lr_done = env.core.results[0].complete if env.core.results else None
        uop = live(env.core, 0, LR)
        if probe.accepted is None and uop is not None and uop.cmpl is not None:
            probe.accepted = probe.answered = c
            port.probe(line)

    env.l2.hooks.append(hook)
    results = run_sequencer(env, ops)
    assert results[3].value == 1 and env.sc_outcomes == {3: False}
    assert results[4].value == results[4].expect.value == extend(port.read(address, 8), 3, EXT_SIGN)
    assert env.model.read(address, 8) == port.read(address, 8)


def test_sc_failure_without_a_probe_is_caught():
    env, port = sequencer_env()
    address = BASE + 16
    ops = [lr(address), fence(), sc(address, 0x1234)]

    def hook(c):
        uop = live(env.core, 0, LR)
        if uop is not None and uop.cmpl is not None:
            port.probe(address // LINE_BYTES)

    env.l2.hooks.append(hook)
    with pytest.raises(CheckError, match="could not have been lost"):
        run_sequencer(env, ops)


# Keep pytest from collecting the cocotb tests, which the runner starts
for _test in (test_amo_sc_entry_not_forwarded, test_fence_drain_mshr_full_secondary_miss,
              test_reservation_lost_to_probe, test_perform_flush_sweep, test_compack_held_to_limit,
              test_reset_mid_fence_drain, test_reset_mid_amo, test_random_atomics):
    _test.__test__ = False
del _test
