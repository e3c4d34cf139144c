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
    A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE, B_PROBE_INVALIDATE, B_PROBE_SHARED, D_GRANT, D_GRANT_DATA,
    EXT_ZERO, LINE_BYTES, LOAD, PAGE_BYTES, STA, STD,
)
from env.core import WrongPath  # noqa: E402
from env.l2 import A_NAMES  # noqa: E402
from scripted import EAGER, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 10
BASE = 0x8000_0000
OLDEST_LOAD_MARGIN = 24        # requirements: L2 latency plus 24 cycles
NEVER = 1 << 40

# KNOWN ISSUES
# The ownership prefetch is not in this tree yet, listed in the README. These
# tests must still fail on the missing request (a pass is reported as an
# error, so the list is kept current), and any value or protocol check still
# fails.
KNOWN_ISSUES = {
    (name, build): "no ownership request at the store's address"
    for name in ("prefetch_on_store_address", "prefetch_races_probe_and_victim", "store_flushed_during_prefetch")
    for build in ("large", "small")
}


class PrefetchMissing(Exception):
    """No ownership request was seen where the prefetch must send one. Raised instead of an assertion
    so that a known issue cannot hide a failed value check."""


def known_issue(name):
    return (PrefetchMissing,) if (name, BUILD) in KNOWN_ISSUES else ()


def check_prefetch(met, message):
    if not met:
        raise PrefetchMissing(message)


# PYTEST ENTRY

@pytest.mark.parametrize("build", ("large", "small"))
def test_prefetch(build):
    import runner
    runner.run("top_prefetch", "mfl_lsu", "test_top_prefetch", HERE, build=build)


# OPERATIONS AND HELPERS

def load(address, size=3, ext=EXT_ZERO):
    return MemOp("load", address, size, ext=ext)


def store(address, data, size=3):
    return MemOp("store", address, size, data=data)


def line_at(set_index, tag, base=BASE):
    return base + tag * PAGE_BYTES + set_index * LINE_BYTES


def make(dut, seed, **changes):
    return scripted_env(dut, BUILD, seed, EAGER.but(**changes), log=dut._log)


def figure(dut, name, text):
    dut._log.info("FIGURE %s %s: %s", name, BUILD, text)


def events(env, channel, line=None, start=0):
    """Messages taken on one channel, as (cycle, opcode, line, beat)."""
    return [(c, op, address, beat) for c, ch, op, address, beat in env.l2.log
            if ch == channel and c >= start and (line is None or address == line)]


def grants(env, line, start):
    return [c for c, op, _, beat in events(env, "D", line, start) if op in (D_GRANT_DATA, D_GRANT) and beat == 0]


def pa_line(env, address):
    return env.pages.translate(address) >> 6


async def warm(env, addresses):
    env.core.clear_script()
    await env.run([load(address) for address in addresses])
    await env.idle(8)


async def quiet(env, cycles=16):
    count = 0
    while count < cycles:
        await env.idle(1)
        count = count + 1 if env.l2.idle() else 0


async def make_shared(env, address):
    """Leave the line of `address` Shared in the L1: a load, then a ProbeShared from the agent."""
    await warm(env, [address])
    access = env.l2.access(env.cycle, pa_line(env, address), None, B_PROBE_SHARED)
    while access.answered is None:
        await env.idle(1)
    await quiet(env)


def abandon(core, ops, expects, delay):
    """Send `ops` ahead of the next program as a path that the core abandons, flushed from its first
    micro-op `delay` cycles after that micro-op issued. Returns a record of the path's micro-ops and
    the flush cycle."""
    path = WrongPath(ops, expects, NEVER, 0)
    seen = {"uops": [], "flush": None}
    decide = core.decide

    def decide_and_flush(c, obs, drive):
        if not seen["uops"] and core.wp is None:
            core.wp = path
        if core.wp is path and path.deadline == NEVER:
            uops = [uop for uop in core.rob if uop.wrong]
            seen["uops"] = uops
            if len(uops) == len(path.slots) and uops[0].issue is not None and c >= uops[0].issue + delay:
                path.deadline = c
                seen["flush"] = c
        decide(c, obs, drive)

    core.decide = decide_and_flush
    return seen


# OWNERSHIP ASKED AT THE STORE'S ADDRESS

@cocotb.test(timeout_time=TIMEOUT_MS * 2, timeout_unit="ms",
             expect_error=known_issue("prefetch_on_store_address"))
async def prefetch_on_store_address(dut):
    """A plain store whose address resolves asks for ownership before it commits.

    The store's retire is held for 80 cycles. A line that is absent is
    asked for with ReadUnique and a Shared line with Upgrade, both before
    the store retires. An Exclusive or Modified line is not asked for. A
    store to a line with a load miss in flight sends no second request for
    it while the load's read is outstanding. Every value and the final
    memory must match the model.
    """
    env, core, recorder = make(dut, 131)
    await env.start()
    rng = random.Random(131)
    distances = []
    states = ("absent", "shared", "exclusive", "modified", "load in flight")
    for state in states:
        for k in range(3):
            address = line_at(2 + 12 * states.index(state) + k, 5) + 8 * rng.randrange(8)
            line = pa_line(env, address)
            if state == "shared":
                await make_shared(env, address)
            elif state == "exclusive":
                await warm(env, [address])
            elif state == "modified":
                core.clear_script()
                await env.run([store(address ^ 8, rng.getrandbits(64))])
                await quiet(env, 40)
            ops = [store(address, rng.getrandbits(64))]
            core.clear_script()
            if state == "load in flight":
                ops = [load(address ^ 16), store(address, rng.getrandbits(64))]
                core.issue(0, LOAD, 0)
                core.issue(1, STA, 2 + k)
                core.issue(1, STD, 2 + k)
                core.hold(1, 80)
            else:
                core.issue(0, STA, 0)
                core.issue(0, STD, 0)
                core.hold(0, 80)
            start = env.cycle
            results = await env.run(ops)
            result = results[-1]
            committed = max(result.retire, result.std_retire)
            asked = [(c, op) for c, op, _, _ in events(env, "A", line, start)]
            before = [(c, op) for c, op in asked if c < committed]
            where = f"{state} line, case {k}"
            if state == "absent":
                check_prefetch(before and before[0][1] == A_READ_UNIQUE, (
                    f"{where}: requests {asked} for the line, the store issued at {result.issue} and committed at "
                    f"{committed}; expected a ReadUnique before the commit"))
                distances.append(before[0][0] - result.issue)
            elif state == "shared":
                check_prefetch(before and before[0][1] == A_UPGRADE, (
                    f"{where}: requests {asked}, the store issued at {result.issue} and committed at {committed}; "
                    f"expected an Upgrade before the commit"))
                distances.append(before[0][0] - result.issue)
            elif state in ("exclusive", "modified"):
                assert not asked, f"{where}: requests {asked} for a line held unique"
            else:
                load_grant = grants(env, line, start)
                first = load_grant[0] if load_grant else NEVER
                early = [(c, op) for c, op in asked if c < first]
                assert len(early) == 1, f"{where}: requests {asked} before the load's grant at {first}"
            await quiet(env)
    figure(dut, "prefetch_on_store_address", f"ownership request {min(distances)} to {max(distances)} cycles "
                                             f"after the STA's issue")
    await env.check_memory()


# PREFETCH AGAINST A PROBE AND A VICTIM

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("prefetch_races_probe_and_victim"))
async def prefetch_races_probe_and_victim(dut):
    """A store's ownership request meets a ProbeInvalidate of its line, and an eviction of the line.

    Probe: the agent writes the store's line, with a ProbeInvalidate sent
    whatever the directory holds, 0 to 15 cycles after the STA issues while
    the store's retire is held. Victim: loads to every way of the store's
    set miss 0 to 30 cycles after the STA, so the line that the store asked
    for is evicted before the store commits. The sweeps must place probes
    between the request and its grant and evictions after the grant. Every
    value, every message on the channels and the final memory are checked.
    """
    env, core, recorder = make(dut, 132, l2_latency=(20, 20))
    await env.start()
    rng = random.Random(132)
    ways = env.cfg.l1d_ways
    probed_in_flight = 0
    for delay in range(16):
        address = line_at(2 + delay % 8, 10 + delay // 8) + 8 * rng.randrange(8)
        line = pa_line(env, address)
        core.clear_script()
        core.issue(0, STA, 0)
        core.issue(0, STD, 0)
        core.issue(1, LOAD, 90)
        core.hold(0, 80)
        trigger = {"access": None}

        def hook(c, trigger=trigger, line=line, delay=delay):
            if trigger["access"] is None and core.t0 is not None and c >= core.t0 + delay:
                write = {8 * rng.randrange(8) + k: rng.getrandbits(8) for k in range(8)}
                trigger["access"] = env.l2.access(c, line, write, B_PROBE_INVALIDATE)

        env.l2.hooks.append(hook)
        start = env.cycle
        try:
            await env.run([store(address, rng.getrandbits(64)), load(address & ~7)])
        finally:
            env.l2.hooks.remove(hook)
        access = trigger["access"]
        while access.answered is None:
            await env.idle(1)
        requests = [c for c, _, _, _ in events(env, "A", line, start)]
        given = grants(env, line, start)
        if requests and access.accepted is not None and requests[0] <= access.accepted and (
                not given or access.accepted < given[0]):
            probed_in_flight += 1
        await quiet(env)

    evicted = 0
    for delay in range(0, 31, 3):
        set_index = 20 + delay // 3
        address = line_at(set_index, 30) + 8 * rng.randrange(8)
        line = pa_line(env, address)
        await warm(env, [line_at(set_index, 40 + way) for way in range(ways)])
        others = [load(line_at(set_index, 50 + way) + 8 * rng.randrange(8)) for way in range(ways)]
        core.clear_script()
        core.issue(0, STA, 0)
        core.issue(0, STD, 0)
        for k in range(ways):
            core.issue(1 + k, LOAD, delay + k, k % env.cfg.load_pipes)
        core.hold(0, 100)
        start = env.cycle
        results = await env.run([store(address, rng.getrandbits(64))] + others)
        requests = [c for c, _, _, _ in events(env, "A", line, start)]
        given = grants(env, line, start)
        committed = max(results[0].retire, results[0].std_retire)
        # The line came in before the commit and had to be asked for again
        if len(requests) >= 2 and given and given[0] < committed <= requests[1]:
            evicted += 1
        await quiet(env)
    dut._log.info("probes between the request and its grant: %d of 16; lines evicted before the commit: %d of 11",
                  probed_in_flight, evicted)
    await env.check_memory()
    check_prefetch(probed_in_flight >= 3, f"only {probed_in_flight} probes arrived while the store's request was out")
    check_prefetch(evicted >= 3, f"only {evicted} prefetched lines were evicted before their store committed")


# A STORE FLUSHED WHILE ITS PREFETCH IS IN FLIGHT

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("store_flushed_during_prefetch"))
async def store_flushed_during_prefetch(dut):
    """A store is removed by a flush 1 to 16 cycles after its STA issued, while its ownership request
    may be on the way. The request is not withdrawn: its grant is installed and acknowledged within the
    CompAck bound. In a first run the store is sent again and commits. In a second it was on a path
    that the core abandons, and a load of its doubleword afterwards must return memory, not the
    removed store's data."""
    env, core, recorder = make(dut, 133, l2_latency=(20, 20))
    await env.start()
    rng = random.Random(133)
    in_flight = {"sent again": 0, "abandoned": 0}
    for delay in range(1, 17):
        for case in ("sent again", "abandoned"):
            address = line_at(4 + delay, 12 + (case == "abandoned")) + 8 * rng.randrange(8)
            line = pa_line(env, address)
            core.clear_script()
            start = env.cycle
            if case == "sent again":
                core.issue(0, STA, 0)
                core.issue(0, STD, 0)
                core.hold(0, 40)
                core.flush(delay, 0, STA)
                results = await env.run([store(address, rng.getrandbits(64))])
                flushed = [c for c, _ in core.flush_log]
                assert flushed, f"delay {delay}: the scripted flush was not sent"
                assert results[0].attempts == 2, f"delay {delay}: the store was allocated {results[0].attempts} times"
                flush = flushed[0]
            else:
                removed = [store(address, rng.getrandbits(64))]
                seen = abandon(core, removed, env.model.fork().evaluate(removed), delay)
                try:
                    results = await env.run([load(address)])
                finally:
                    del core.decide
                flush = seen["flush"]
                assert flush is not None, f"delay {delay}: the abandoned store was not flushed"
                assert results[0].value == results[0].expect.value
            requests = [c for c, _, _, _ in events(env, "A", line, start)]
            given = grants(env, line, start)
            if requests and requests[0] <= flush and (not given or flush < given[0]):
                in_flight[case] += 1
            await quiet(env)
    dut._log.info("flushes between the request and its grant: %s", in_flight)
    await env.check_memory()
    check_prefetch(all(count >= 3 for count in in_flight.values()),
                   f"flushes that fell while the store's request was out: {in_flight}")


# STORES THAT MISS WHILE THE OLDEST LOAD MISSES

@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms")
async def store_burst_with_oldest_load_miss(dut):
    """Stores to twice as many absent lines as there are MSHRs resolve their addresses one a cycle while
    the oldest load misses, issuing 0, MSHRS or 2 x MSHRS cycles after the first STA. The stores' lines
    never hold more than MSHRS - 2 MSHRs (requests out or grants waiting for CompAck), so the MSHRs kept
    for the oldest load and the store-buffer head stay free, and the load completes within L2 latency
    plus 24 cycles of its issue."""
    latency = 30
    env, core, recorder = make(dut, 134, l2_latency=(latency, latency))
    await env.start()
    rng = random.Random(134)
    mshrs = env.cfg.mshrs
    count = 2 * mshrs
    bound = latency + OLDEST_LOAD_MARGIN
    measured = []
    for run, delay in enumerate((0, mshrs, count)):
        await env.reset()
        target = line_at(40, 60 + run) + 8 * rng.randrange(8)
        stores = [store(line_at(k % 64, 20 + run + 4 * (k // 64)) + 8 * rng.randrange(8), rng.getrandbits(64))
                  for k in range(count)]
        store_lines = {pa_line(env, op.addr) for op in stores}
        held = []

        def hook(c, held=held, store_lines=store_lines):
            busy = [line for line, _ in env.l2.outstanding.values() if line in store_lines]
            busy += [line for line in env.l2.await_ack if line in store_lines]
            held.append(len(busy))

        core.clear_script()
        core.issue(0, LOAD, delay)
        for k in range(count):
            core.issue(1 + k, STA, k)
            core.issue(1 + k, STD, k)
        env.l2.hooks.append(hook)
        try:
            results = await env.run([load(target)] + stores)
        finally:
            env.l2.hooks.remove(hook)
        oldest = results[0]
        latency_seen = oldest.data - oldest.issue
        measured.append((latency_seen, delay, max(held)))
        assert oldest.value == oldest.expect.value
        assert max(held) <= mshrs - 2, (
            f"load issued {delay} cycles after the first STA: the stores' lines held {max(held)} MSHRs, "
            f"more than {mshrs - 2}")
        await quiet(env)
        await env.check_memory()
    worst = max(measured)
    figure(dut, "store_burst_with_oldest_load_miss",
           "; ".join(f"load {delay} cycles after the first STA: {seen} cycles, store lines held up to {most} MSHRs"
                     for seen, delay, most in measured) + f", L2 latency {latency} (target {bound})")
    assert worst[0] <= bound, f"the oldest load took {worst[0]} cycles, bound {bound}"


# Keep pytest from collecting the cocotb tests, which the runner starts
for _test in (prefetch_on_store_address, prefetch_races_probe_and_victim, store_flushed_during_prefetch,
              store_burst_with_oldest_load_miss):
    _test.__test__ = False
del _test
