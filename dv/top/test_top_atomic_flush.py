import os
import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "common"))

import cocotb  # noqa: E402

from env import MemOp  # noqa: E402
from env.config import (  # noqa: E402
    AMO_ADD, B_PROBE_INVALIDATE, B_PROBE_SHARED, C_PROBE_ACK, C_PROBE_ACK_DATA, EXT_SIGN, EXT_ZERO,
    LINE_BYTES, PAGE_BYTES,
)
from env.core import WrongPath  # noqa: E402
from env.l2 import C_NAMES  # noqa: E402
from env.scoreboard import CheckError  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10
BASE = 0x8000_0000
NEVER = 1 << 40
RUN_SEED = 5                   # random source of the models, the same in every run of a sweep

# KNOWN ISSUES
# Rules this release breaks, listed in the README. The tests still run and
# must still break the rule; a pass is reported as an error, so the list is
# kept current.
KNOWN_ISSUES = {}


class RuleBroken(Exception):
    """A rule on the outcome of a flush is broken. Raised instead of an assertion
    so that a known issue cannot hide a failed value check."""


def known_issue(name):
    return (RuleBroken,) if (name, BUILD) in KNOWN_ISSUES else ()


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_atomic_flush(build):
    import runner
    runner.run("top_atomic_flush", "mfl_lsu", "test_top_atomic_flush", HERE, build=build)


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


def fresh(ops):
    return [MemOp(**vars(op)) for op in ops]


def line_at(set_index, tag, base=BASE):
    return base + tag * PAGE_BYTES + set_index * LINE_BYTES


def make(dut, seed, **changes):
    return scripted_env(dut, BUILD, seed, EAGER.but(**changes), log=dut._log)


def performs(recorder, start):
    return [c for c, post in sorted(recorder.post.items()) if c >= start and post.perform_valid]


async def settle(env, cycles=8):
    count = 0
    while count < cycles:
        await env.idle(1)
        count = count + 1 if env.l2.idle() else 0


async def prepare(env, address, state, rng):
    """Leave the line of `address` absent, Shared, Exclusive or Modified in the L1."""
    env.core.clear_script()
    line = env.pages.translate(address) >> 6
    if state == "absent":
        return
    if state == "dirty":
        neighbour = (address & ~(LINE_BYTES - 1)) | ((address + 8) & (LINE_BYTES - 1))
        await env.run([store(neighbour, rng.getrandbits(64))])
        await env.idle(40)
        await settle(env)
        return
    await env.run([load(address)])
    if state == "shared":
        access = env.l2.access(env.cycle, line, None, B_PROBE_SHARED)
        while access.answered is None:
            await env.idle(1)
    await settle(env)


def pause_allocation(core, resume):
    """Allocate nothing before the cycle `resume()` returns."""
    build_group = core._build_group

    def paused(c, obs, flushing):
        if c < resume():
            return []
        return build_group(c, obs, flushing)

    core._build_group = paused


def abandon(env, core, ops, delay):
    """Send `ops` ahead of the next program and flush them `delay` cycles after the last completes.

    They go in as a path that the core abandons, so none of them retires and
    the model never applies them. With nothing older in flight the first is
    at the ROB head, and the flush from its id is what an interrupt taken at
    the head would send. Returns the micro-ops allocated.
    """
    path = WrongPath(ops, env.model.fork().evaluate(ops), NEVER, 0)
    core.wp = path
    sent = []
    decide = core.decide

    def decide_and_flush(c, obs, drive):
        if core.wp is path:
            sent[:] = [uop for uop in core.rob if uop.wrong]
            if len(sent) == len(path.slots) and all(uop.cmpl is not None for uop in sent):
                path.deadline = min(path.deadline, max(uop.cmpl for uop in sent) + delay)
        decide(c, obs, drive)

    core.decide = decide_and_flush
    return sent


# LR REMOVED BEFORE ITS RETIRE

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms", expect_error=known_issue("lr_removed_before_retire"))
async def lr_removed_before_retire(dut):
    """An LR completes and a flush at the ROB head removes it before it retires, then an SC without an LR.

    The flush comes 0 to 30 cycles after the LR's completion, as an
    interrupt would, and the handler's SC to the same line follows at once.
    The LR never retires, so the SC must fail (return 1) and write nothing,
    and the load after it must read memory unchanged. An LR and SC pair
    afterwards must succeed. The scoreboard fails an SC that announces a
    write or succeeds without a reservation in the model. That failure is
    the rule this test reports, after a reset the next case runs, and the
    cases that broke it are listed at the end.
    """
    env, core, recorder = make(dut, 81)
    await env.start()
    rng = random.Random(81)
    broken = []
    cases = [(size, delay) for size in (3, 2) for delay in (0, 1, 6, 30)]
    for number, (size, delay) in enumerate(cases):
        address = line_at(10 + number, 2) + (1 << size) * rng.randrange(8)
        await prepare(env, address, "clean", rng)
        first, second = rng.getrandbits(64) | 1, rng.getrandbits(64) | 1
        ops = [sc(address, first, size), load(address, size, EXT_SIGN), lr(address, size),
               sc(address, second, size), load(address, size, EXT_SIGN)]
        where = f"LR of {1 << size} bytes flushed {delay} cycles after its completion"

        # A broken rule is kept and the next case runs after a reset
        core.clear_script()
        sent = abandon(env, core, [lr(address, size)], delay)
        try:
            results = await env.run(ops)
        except CheckError as error:
            if "no LR since the last SC reserved its line" not in str(error):
                raise
            broken.append(f"{where}: {error}")
            dut._log.info("%s: the SC without an LR announced a write or succeeded", where)
            await env.reset()
            continue
        finally:
            del core.decide

        removed = sent[0]
        assert removed.cmpl is not None and removed.retire is None, f"{where}: LR {removed} did not complete"
        assert removed.removed == removed.cmpl + delay, (
            f"{where}: LR completed at {removed.cmpl}, removed at {removed.removed}")
        assert results[0].value == 1 and results[0].performed is None, (
            f"{where}: the SC returned {results[0].value} and announced at {results[0].performed}")
        assert results[1].value == results[1].expect.value, f"{where}: the load returned {results[1].value:#x}"
        assert results[3].value == 0, f"{where}: the SC after a retired LR failed"
        dut._log.info("%s: LR done %d, removed %d, SC failed at %d", where, removed.cmpl, removed.removed,
                      results[0].complete)
        await env.check_memory()
    if broken:
        raise RuleBroken(f"{len(broken)} of {len(cases)} cases: " + "; ".join(broken))


# AMO AND SC FLUSHED AROUND THEIR COMPLETION

async def calibrate(env, core, recorder, address, state, ops, rng):
    """Announcements of a program in cycles after it is sent, and its results.

    The models draw the same random numbers in every run that follows, so
    a later run with an interrupt keeps the same timing up to it.
    """
    await env.reset()
    await prepare(env, address, state, rng)
    env.rng.seed(RUN_SEED)
    core.clear_script()
    start = env.cycle
    results = await env.run(fresh(ops))
    announced = performs(recorder, start)
    return [c - core.t0 for c in announced], results


async def flushed_run(env, core, recorder, address, state, ops, offset, rng):
    await env.reset()
    await prepare(env, address, state, rng)
    env.rng.seed(RUN_SEED)
    core.clear_script()
    core.interrupt(offset)
    start = env.cycle
    results = await env.run(fresh(ops))
    assert core.interrupt_log, f"the interrupt at offset {offset} was not taken"
    return core.interrupt_log[0][0], performs(recorder, start), results


@cocotb.test(timeout_time=TIMEOUT_MS * 20, timeout_unit="ms")
async def amo_flush_around_completion(dut):
    """An interrupt in each cycle around an AMO's announcement and completion, with its line in every state.

    The line is absent, Shared, Exclusive or Modified before the AMO add.
    A first run finds the announcement and the completion. Later runs take
    one interrupt a cycle before, in and a cycle after the announcement, and
    in the completion cycle and the one after it, where the AMO retires.
    Up to the announcement cycle the interrupt removes the AMO and the core
    sends it again, later it flushes after the STD. Exactly one write is
    announced for a retired AMO in every run, the old value it returns and
    the loads after it match the model, and the final memory is compared.
    """
    env, core, recorder = make(dut, 82)
    await env.start()
    rng = random.Random(82)
    summary = {}
    for number, state in enumerate(("absent", "shared", "clean", "dirty")):
        address = line_at(44 + number, 3) + 8 * rng.randrange(8)
        ops = [amo(address, AMO_ADD, rng.getrandbits(64) | 1), load(address), load(address ^ 8)]
        announced, results = await calibrate(env, core, recorder, address, state, ops, rng)
        assert len(announced) == 1, f"{state}: announcements {announced} without an interrupt"
        announce = announced[0]
        complete = results[0].complete - core.t0
        landed = {"removed": 0, "cancelled": 0, "retired": 0, "at completion": 0}
        for offset in sorted({announce - 1, announce, announce + 1, complete, complete + 1}):
            cycle, announced, results = await flushed_run(env, core, recorder, address, state, ops, offset, rng)
            where = f"{state} line, interrupt at offset {offset} (announcement {announce}, completion {complete})"
            atomic = results[0]
            performed = [c for c in announced if c != cycle]
            assert len(performed) == 1, f"{where}: writes announced at {announced}, interrupt at {cycle}"
            if cycle in announced:
                landed["cancelled"] += 1
                assert atomic.attempts == 2 and performed[0] > cycle, (
                    f"{where}: {atomic.attempts} allocations, write announced at {performed[0]}")
            elif cycle < performed[0]:
                landed["removed"] += 1
                assert atomic.attempts == 2, f"{where}: {atomic.attempts} allocations"
            else:
                landed["retired"] += 1
                landed["at completion"] += atomic.complete == cycle
                assert atomic.attempts == 1, f"{where}: {atomic.attempts} allocations"
            for index, result in enumerate(results):
                assert result.value == result.expect.value, (
                    f"{where}: op {index} returned {result.value:#x}, model {result.expect.value:#x}")
            await env.check_memory()
        summary[state] = landed
        dut._log.info("%s line: announcement %d, completion %d, %s", state, announce, complete, landed)
        assert landed["cancelled"] >= 1 and landed["at completion"] >= 1, f"{state} line: {landed}"
    dut._log.info("interrupts around the AMO: %s", summary)


@cocotb.test(timeout_time=TIMEOUT_MS * 10, timeout_unit="ms")
async def sc_flush_around_completion(dut):
    """An SC removed around its completion, failing, and around its announcement, with a retry after it.

    A failing SC (no LR before it) takes an interrupt from two cycles
    before to two cycles after its completion. Removed before it retires, it
    is sent again and fails again, and memory is unchanged. A succeeding SC
    takes one a cycle before, in and after its announcement. Removed up to
    the announcement, it is sent again and must fail, because the flush of a
    started SC clears the reservation, and its write never lands. An LR and
    an SC to another doubleword of the line follow, as a retry loop would,
    and must succeed once.
    """
    env, core, recorder = make(dut, 84)
    await env.start()
    rng = random.Random(84)

    # Failing SC
    address = line_at(52, 5) + 8 * rng.randrange(8)
    ops = [sc(address, rng.getrandbits(64) | 1), load(address)]
    announced, results = await calibrate(env, core, recorder, address, "clean", ops, rng)
    assert not announced and results[0].value == 1, f"lone SC: announced {announced}, returned {results[0].value}"
    complete = results[0].complete - core.t0
    resent = 0
    for offset in range(complete - 2, complete + 3):
        cycle, announced, results = await flushed_run(env, core, recorder, address, "clean", ops, offset, rng)
        where = f"lone SC, interrupt at offset {offset} (completion {complete})"
        assert not announced and results[0].value == 1, (
            f"{where}: announced {announced}, returned {results[0].value}")
        assert results[1].value == results[1].expect.value, f"{where}: the load returned {results[1].value:#x}"
        resent += results[0].attempts == 2
        await env.check_memory()
    assert resent >= 3, f"lone SC: removed and sent again in only {resent} runs"

    # Succeeding SC and a retry
    address = line_at(53, 5) + 8 * rng.randrange(8)
    other = (address & ~(LINE_BYTES - 1)) | ((address + 8) & (LINE_BYTES - 1))
    ops = [lr(address), sc(address, rng.getrandbits(64) | 1), load(address),
           lr(address), sc(other, rng.getrandbits(64) | 1), load(address), load(other)]
    announced, results = await calibrate(env, core, recorder, address, "clean", ops, rng)
    assert len(announced) == 2 and results[1].value == 0, f"LR and SC: announced {announced}"
    announce = announced[0]
    cancelled = 0
    for offset in (announce - 1, announce, announce + 1):
        cycle, announced, results = await flushed_run(env, core, recorder, address, "clean", ops, offset, rng)
        where = f"SC, interrupt at offset {offset} (announcement {announce})"
        first, retry = results[1], results[4]
        if offset <= announce:
            cancelled += cycle in announced
            assert first.attempts == 2 and first.value == 1, (
                f"{where}: {first.attempts} allocations, the SC sent again returned {first.value}")
            assert [c for c in announced if c != cycle] == [retry.performed], f"{where}: announced {announced}"
        else:
            assert first.attempts == 1 and first.value == 0, f"{where}: the SC returned {first.value}"
        assert retry.value == 0, f"{where}: the retried SC returned {retry.value}"
        for index, result in enumerate(results):
            assert result.value == result.expect.value, (
                f"{where}: op {index} returned {result.value:#x}, model {result.expect.value:#x}")
        await env.check_memory()
    assert cancelled == 1, f"the interrupt met the SC's announcement in {cancelled} runs"


# CANCELLED AMO AND A PROBE OF ITS LINE

PAUSE = 80                     # cycles without allocation after the interrupt


@cocotb.test(timeout_time=TIMEOUT_MS * 8, timeout_unit="ms", expect_error=known_issue("cancelled_amo_line_probed"))
async def cancelled_amo_line_probed(dut):
    """A probe of an AMO's line after the flush of its announcement cancelled the write.

    The line is Exclusive and clean, or Modified by an older store, before
    the AMO add. An interrupt in the announcement cycle removes the AMO, the
    core allocates nothing for 80 cycles, and the agent sends
    ProbeInvalidate or ProbeShared for the line in the interrupt cycle. The
    answer's data must be the model's memory before the AMO. The line keeps
    the state it had before the AMO, so a clean line is answered ProbeAck
    and a dirty one ProbeAckData. The AMO sent again must then perform once.
    """
    env, core, recorder = make(dut, 83)
    await env.start()
    rng = random.Random(83)
    broken = []
    for number, state in enumerate(("clean", "dirty")):
        address = line_at(36 + number, 4) + 8 * rng.randrange(8)
        line = env.pages.translate(address) >> 6
        ops = [amo(address, AMO_ADD, rng.getrandbits(64) | 1), load(address)]
        announced, _ = await calibrate(env, core, recorder, address, state, ops, rng)
        assert len(announced) == 1, f"{state}: announcements {announced} without an interrupt"
        announce = announced[0]
        for probe in (B_PROBE_INVALIDATE, B_PROBE_SHARED):
            where = f"{state} line, {'ProbeInvalidate' if probe == B_PROBE_INVALIDATE else 'ProbeShared'}"
            await env.reset()
            await prepare(env, address, state, rng)
            before = env.model.fork()
            trigger = {}

            def probe_after_interrupt(c, trigger=trigger, line=line, probe=probe):
                if "access" not in trigger and core.interrupt_log:
                    trigger["resume"] = core.interrupt_log[0][0] + PAUSE
                    trigger["access"] = env.l2.access(c, line, None, probe)

            env.l2.hooks.append(probe_after_interrupt)
            pause_allocation(core, lambda trigger=trigger: trigger.get("resume", 0))
            env.rng.seed(RUN_SEED)
            core.clear_script()
            core.interrupt(announce)
            start = env.cycle
            try:
                results = await env.run(fresh(ops))
            finally:
                env.l2.hooks.remove(probe_after_interrupt)
                del core._build_group

            cycle = core.interrupt_log[0][0]
            announced = performs(recorder, start)
            access = trigger["access"]
            assert cycle in announced, f"{where}: interrupt at {cycle}, announcements {announced}"
            assert access.answered is not None and access.answered < results[0].alloc, (
                f"{where}: probe answered at {access.answered}, AMO sent again at {results[0].alloc}")
            expected = before.line(line)
            if access.data is not None:
                differ = [i for i in range(LINE_BYTES) if access.data[i] != expected[i]]
                assert not differ, (f"{where}: ProbeAckData differs from memory before the AMO at bytes {differ}: "
                                    f"{access.data.hex()} against {expected.hex()}")
            answer = C_NAMES[access.answer]
            dut._log.info("%s: interrupt %d, probe on B %d, taken %d, answered %d with %s", where, cycle,
                          access.valid_at, access.accepted, access.answered, answer)
            if state == "dirty":
                assert access.answer == C_PROBE_ACK_DATA, f"{where}: a Modified line answered {answer}"
            elif access.answer != C_PROBE_ACK:
                broken.append(f"{where}: a line clean before the cancelled AMO was answered {answer} "
                              f"(unchanged data) at cycle {access.answered}, expected ProbeAck")
            assert results[0].value == results[0].expect.value and results[0].attempts == 2
            assert len([c for c in announced if c != cycle]) == 1, f"{where}: announcements {announced}"
            await env.check_memory()
    if broken:
        raise RuleBroken("; ".join(broken))


# Keep pytest from collecting the cocotb tests, which the runner starts
for _test in (lr_removed_before_retire, amo_flush_around_completion, sc_flush_around_completion,
              cancelled_amo_line_probed):
    _test.__test__ = False
del _test
