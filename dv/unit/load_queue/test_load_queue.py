"""Directed and random tests of mfl_load_queue, checked against lq_model."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402

from lq_bench import BUILD, CFG, Bench, Knobs, quiet_knobs  # noqa: E402
from lq_model import (ALLOC_LANES, LD_DONE, LD_FAULT, LD_REPLAY, LD_SLEEP, MISS_FULL,  # noqa: E402
                      MISS_MSHR, MISS_PRESENT, UOP_LOAD, UOP_LR, WAIT_BARRIER, WAIT_MISS, WAIT_MSHR,
                      WAIT_MSHR_ANY, WAIT_NONE, WAIT_SQ_DRAIN, WAIT_STD, WAIT_TLB, Prediction,
                      Search, ssit_index)

TIMEOUT_MS = 2000
ALL_BUSY = (1 << CFG.mshrs) - 1


async def start(dut, seed, knobs=None):
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = Bench(dut, seed, knobs)
    await bench.reset(3)
    return bench


async def alloc(bench, layout):
    """Allocate one group and return the LQ indices of its loads."""
    bench.pending["alloc"] = layout
    await bench.step()
    return [idx for idx, _ in bench.last_alloc]


async def issue(bench, idx, steps, pipe=0):
    """First issue of idx; its E2 update is presented in the last cycle stepped."""
    bench.script[idx] = [dict(step) for step in steps]
    bench.pending["issue"] = {pipe: idx}
    await bench.step()
    await bench.run(2)


def replayed(bench, idx):
    obs = bench.obs
    return any(valid and got == idx for valid, got in zip(obs["replay_valid"], obs["replay_idx"]))


async def expect_replay(bench, idx, cycles):
    """idx is replayed in exactly the cycles-th cycle from now."""
    for n in range(1, cycles + 1):
        await bench.step()
        if replayed(bench, idx) != (n == cycles):
            bench.fail(f"entry {idx} replay seen={replayed(bench, idx)} in cycle {n} of {cycles}")


async def expect_request(bench, idx, cycles):
    """idx is first presented as the miss request in the cycles-th cycle from now."""
    for n in range(1, cycles + 1):
        await bench.step()
        asked = bool(bench.obs["miss_valid"]) and bench.obs["miss_idx"] == idx
        if asked != (n == cycles):
            bench.fail(f"entry {idx} miss request seen={asked} in cycle {n} of {cycles}")


async def expect_quiet(bench, idx, cycles):
    """idx neither replays nor asks for an MSHR for some cycles. The oldest
    load asleep on a drain asks for its line, which the model checks."""
    for _ in range(cycles):
        await bench.step()
        if replayed(bench, idx):
            bench.fail(f"entry {idx} replayed while asleep")
        early = bench.model.entries[idx].wait == WAIT_SQ_DRAIN
        if bench.obs["miss_valid"] and bench.obs["miss_idx"] == idx and not early:
            bench.fail(f"entry {idx} asked for an MSHR while asleep")


async def drain(bench, limit=4000):
    """Let every load complete and retire."""
    bench.k = Knobs(alloc=0, flush=0, search=0.3, issue=1, retire=1, done=1, fault=0,
                    replay=0, sleep=0, all_busy=0, mshr_flip=0.2)
    bench.answer_plan.clear()
    await bench.run_until(lambda: bench.model.occupancy == 0, limit, "an empty queue")
    await bench.run(8)


async def fill_and_retire(bench, count):
    """Move the head forward by count loads."""
    saved = bench.k
    bench.k = quiet_knobs(issue=1, retire=1)
    left = count
    while left:
        lanes = min(4, left, bench.model.free)
        if lanes:
            for idx in await alloc(bench, ["load"] * lanes):
                bench.script[idx] = [dict(outcome=LD_DONE)]
            left -= lanes
        else:
            await bench.step()
    await bench.run_until(lambda: bench.model.occupancy == 0, 2000, "an empty queue")
    bench.k = saved


def address(ppn, dword_in_page, offset=0):
    return ppn, (0x7F << 12) | (dword_in_page << 3) | offset


def require_events(bench, names):
    missing = [name for name in names if bench.model.events[name] == 0]
    if missing:
        bench.fail(f"stimulus never reached {missing}; events {dict(bench.model.events)}")


# ALLOCATION, WRAP AND RETIRE
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_alloc_wrap_retire(dut):
    bench = await start(dut, 101, quiet_knobs())
    lq = CFG.lq
    position = 0
    for _ in range(3):
        bench.k = quiet_knobs()
        while bench.model.free:
            lanes = min(bench.rng.randint(1, 4), bench.model.free)
            await alloc(bench, ["load"] * lanes)
            position += lanes
            await bench.step()
            if bench.obs["tail"] != position % (2 * lq):
                bench.fail(f"tail {bench.obs['tail']} after {position} allocations")
        if bench.obs["free"] != 0:
            bench.fail("full queue reports free entries")
        bench.k = quiet_knobs(issue=1, retire=1, done=1, fault=1, replay=0, sleep=0)
        await bench.run_until(lambda: bench.model.occupancy == 0, 2000, "an empty queue")
        await bench.step()
        if bench.obs["free"] != lq or bench.obs["tail"] != position % (2 * lq):
            bench.fail(f"free {bench.obs['free']} tail {bench.obs['tail']} after retiring all")


# FLUSH AT RANDOM ROB IDS
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_flush_points(dut):
    bench = await start(dut, 202, Knobs(flush=0, search=1.0, retire=0.3, sleep=2, replay=4))
    model = bench.model
    hits = {"update": 0, "pick": 0, "search": 0}
    flushes = 0
    while flushes < 60 or (min(hits.values()) == 0 and flushes < 300):
        await bench.step()
        live = model.age_order()
        in_e2 = [stage[2] for stage in bench.stages if stage[2] is not None]
        eligible = [idx for idx in live if model.entries[idx].state == "eligible"]
        if not live or not (in_e2 or eligible) or bench.rng.random() < 0.5:
            continue
        victims = [idx for idx, _ in in_e2] + eligible + live
        victim = bench.rng.choice(victims)
        flush_abs = bench.info[victim]["rob"] - bench.rng.randint(0, 1)
        cut = next(n for n, idx in enumerate(live) if bench.info[idx]["rob"] >= flush_abs)
        expected_tail = model.entries[live[cut]].ptr
        before = dict(model.events)
        bench.pending["flush"] = flush_abs
        await bench.step()
        await bench.step()
        if bench.obs["tail"] != expected_tail:
            bench.fail(f"tail {bench.obs['tail']} after flush, expected {expected_tail}")
        hits["update"] += model.events["update_killed"] > before.get("update_killed", 0)
        hits["pick"] += model.events["pick_skips_killed"] > before.get("pick_skips_killed", 0)
        hits["search"] += model.events["violation_dropped"] > before.get("violation_dropped", 0)
        flushes += 1
    if min(hits.values()) == 0:
        bench.fail(f"flush never met every event: {hits}")
    await drain(bench)


# SLEEP REASONS AND WAKE CONDITIONS
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_sleep_wake(dut):
    bench = await start(dut, 303, quiet_knobs())
    done = dict(outcome=LD_DONE)

    # Store data arrives
    load, = await alloc(bench, ["store", "store", "load"])
    await issue(bench, load, [dict(outcome=LD_SLEEP, wait=WAIT_STD,
                                   wait_sq_ptr=bench.sq_ptr(1)), done])
    await expect_quiet(bench, load, 4)
    bench.sq_valid[1] = 1
    await expect_replay(bench, load, 3)

    # Store leaves the SQ without data
    load, = await alloc(bench, ["load"])
    await issue(bench, load, [dict(outcome=LD_SLEEP, wait=WAIT_STD,
                                   wait_sq_ptr=bench.sq_ptr(0)), done])
    await expect_quiet(bench, load, 3)
    bench.sq_head = 1
    await expect_replay(bench, load, 3)

    # Drain wait ignores data and wakes on the head
    load, = await alloc(bench, ["load"])
    await issue(bench, load, [dict(outcome=LD_SLEEP, wait=WAIT_SQ_DRAIN,
                                   wait_sq_ptr=bench.sq_ptr(1)), done])
    await expect_quiet(bench, load, 3)
    bench.sq_head = 2
    await expect_replay(bench, load, 3)

    # Data already valid when the sleep is written
    load, = await alloc(bench, ["store", "load"])
    bench.sq_valid[2] = 1
    await issue(bench, load, [dict(outcome=LD_SLEEP, wait=WAIT_STD,
                                   wait_sq_ptr=bench.sq_ptr(2)), done])
    await expect_replay(bench, load, 3)

    # Store already gone when the sleep is written
    load, = await alloc(bench, ["load"])
    bench.sq_head = 3
    await issue(bench, load, [dict(outcome=LD_SLEEP, wait=WAIT_SQ_DRAIN,
                                   wait_sq_ptr=bench.sq_ptr(2)), done])
    await expect_replay(bench, load, 3)

    # DTLB refill in a later cycle
    load, = await alloc(bench, ["load"])
    await issue(bench, load, [dict(outcome=LD_SLEEP, wait=WAIT_TLB), done])
    await expect_quiet(bench, load, 5)
    bench.pending["tlb_refill"] = 1
    await expect_replay(bench, load, 3)

    # DTLB refill in the update cycle
    load, = await alloc(bench, ["load"])
    bench.script[load] = [dict(outcome=LD_SLEEP, wait=WAIT_TLB), done]
    bench.pending["issue"] = {0: load}
    await bench.run(2)
    bench.pending["tlb_refill"] = 1
    await bench.step()
    await expect_replay(bench, load, 2)

    async def answer_present(idx):
        bench.answer_plan[idx] = (MISS_PRESENT, 0)
        bench.pending["miss_ready"] = 1
        await bench.step()
        await bench.run(8)

    # Every MSHR busy, then one frees. An older load that is never issued
    # stays the oldest, because the oldest load asks once more by itself.
    bench.mshr_busy = ALL_BUSY
    _, load = await alloc(bench, ["load", "load"])
    await issue(bench, load, [dict(outcome=LD_SLEEP, wait=WAIT_MSHR_ANY), done])
    await expect_quiet(bench, load, 4)
    bench.mshr_busy = ALL_BUSY & ~(1 << (CFG.mshrs - 1))
    await expect_request(bench, load, 3)
    await answer_present(load)

    # An idle MSHR whose busy bit is not falling wakes nothing, and every MSHR
    # idle wakes the load
    other, = await alloc(bench, ["load"])
    await issue(bench, other, [dict(outcome=LD_SLEEP, wait=WAIT_MSHR_ANY), done])
    await expect_quiet(bench, other, 6)
    bench.mshr_busy = 0
    await expect_request(bench, other, 3)
    await answer_present(other)

    # A busy bit that falls in the cycle of the sleep write is not lost
    bench.mshr_busy = ALL_BUSY
    fall, = await alloc(bench, ["load"])
    bench.script[fall] = [dict(outcome=LD_SLEEP, wait=WAIT_MSHR_ANY), done]
    bench.pending["issue"] = {0: fall}
    await bench.run(2)
    bench.mshr_busy = ALL_BUSY & ~1
    await bench.step()
    await expect_request(bench, fall, 2)
    await answer_present(fall)

    # An update that names WAIT_MSHR asks for an MSHR again
    third, = await alloc(bench, ["load"])
    await issue(bench, third, [dict(outcome=LD_SLEEP, wait=WAIT_MSHR)])
    await bench.step()
    if bench.model.entries[third].state != "needs_request":
        bench.fail("WAIT_MSHR from an update did not become a miss request")

    require_events(bench, ["level_true_at_sleep", "tlb_refill_in_update_cycle"])
    await drain(bench)


# MISS REQUESTS AND ANSWERS
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_miss_flow(dut):
    bench = await start(dut, 404, quiet_knobs())
    first, second, third, fourth = await alloc(bench, ["load"] * 4)
    lines = {}
    for n, idx in enumerate((first, second, third)):
        ppn, va = address(0x800 + n, 0x40 * n + 3)
        lines[idx] = (ppn << 6) | ((va >> 6) & 0x3F)
        await issue(bench, idx, [dict(outcome=LD_SLEEP, wait=WAIT_MISS, ppn=ppn, va=va,
                                      size=3, mask=0xFF), dict(outcome=LD_DONE)])

    # Oldest first, held without ready
    for _ in range(3):
        await bench.step()
        obs = bench.obs
        if (obs["miss_valid"], obs["miss_idx"], obs["miss_line"], obs["miss_oldest"]) != \
                (1, first, lines[first], 1):
            bench.fail(f"miss request {obs} while the first load waits")

    bench.mshr_busy = 1 << 3
    bench.answer_plan[first] = (MISS_MSHR, 3)
    bench.pending["miss_ready"] = 1
    await bench.step()
    bench.mshr_busy = ALL_BUSY
    bench.answer_plan[second] = (MISS_FULL, 0)
    bench.pending["miss_ready"] = 1
    await bench.step()
    if (bench.obs["miss_idx"], bench.obs["miss_oldest"]) != (second, 0):
        bench.fail("second request is not the next load or claims to be the oldest")
    bench.answer_plan[third] = (MISS_PRESENT, 0)
    bench.pending["miss_ready"] = 1
    await bench.step()
    await bench.run(10)
    states = [bench.state(idx) for idx in (first, second, third)]
    if states != ["sleeping", "sleeping", "completed"] or bench.obs["miss_valid"]:
        bench.fail(f"after the answers the loads are {states}")

    # One MSHR frees: the MSHR sleeper replays, the full sleeper asks again
    bench.mshr_busy = ALL_BUSY & ~(1 << 3)
    await bench.run(2)
    bench.answer_plan[second] = (MISS_PRESENT, 0)
    bench.pending["miss_ready"] = 1
    await bench.step()
    if not (bench.obs["miss_valid"] and bench.obs["miss_idx"] == second):
        bench.fail("WAIT_MSHR_ANY load did not ask again two cycles after the MSHR freed")
    if not replayed(bench, first):
        bench.fail("WAIT_MSHR load did not replay two cycles after its MSHR freed")

    # The answer for a flushed load is dropped
    ignored = bench.model.events["answer_ignored"]
    bench.pending["flush"] = bench.entry_rob(second)
    await bench.step()
    await bench.run(6)
    if bench.model.events["answer_ignored"] != ignored + 1 or bench.state(second) is not None:
        bench.fail("answer to a flushed load was not dropped")
    if bench.state(fourth) is not None:
        bench.fail("flush left a younger load")

    # The answer lands after the flushed entry has been allocated again
    late, = await alloc(bench, ["load"])
    ppn, va = address(0x900, 0x77)
    await issue(bench, late, [dict(outcome=LD_SLEEP, wait=WAIT_MISS, ppn=ppn, va=va)])
    await bench.step()
    bench.answer_plan[late] = (MISS_PRESENT, 0)
    bench.answer_delay = 4
    bench.pending["miss_ready"] = 1
    await bench.step()
    if (bench.obs["miss_valid"], bench.obs["miss_idx"]) != (1, late):
        bench.fail("late load did not ask for an MSHR")
    bench.pending["flush"] = bench.entry_rob(late)
    await bench.step()
    if late not in await alloc(bench, ["load"] * 2):
        bench.fail(f"flushed entry {late} was not allocated again")
    reused_before = bench.model.events["answer_to_reused_entry"]
    await bench.run(4)
    if bench.model.events["answer_to_reused_entry"] != reused_before + 1 or \
            bench.state(late) != "unissued":
        bench.fail("answer to a reallocated entry was not dropped")
    await drain(bench)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_oldest_wait(dut):
    """The oldest load's line and MSHR are given while it sleeps on the MSHR,
    after its wake and after a present answer, until its next pass. A load
    named an MSHR before it became the oldest is given once it is."""
    bench = await start(dut, 405, quiet_knobs())
    first, second, third = await alloc(bench, ["load"] * 3)
    lines = {}
    for n, idx in enumerate((second, third)):
        ppn, va = address(0xA00 + n, 0x40 * n + 5)
        lines[idx] = (ppn << 6) | ((va >> 6) & 0x3F)
        await issue(bench, idx, [dict(outcome=LD_SLEEP, wait=WAIT_MISS, ppn=ppn, va=va,
                                      size=3, mask=0xFF), dict(outcome=LD_DONE)])
    bench.mshr_busy = 1 << 2
    bench.answer_plan[second] = (MISS_MSHR, 2)
    bench.pending["miss_ready"] = 1
    await bench.step()
    await bench.run(6)
    if bench.obs["oldest_wait_valid"]:
        bench.fail("a wait is given while the oldest load has not issued")

    def seen(line, asleep):
        obs = bench.obs
        return obs["oldest_wait_valid"] and obs["oldest_wait_line"] == line and \
            obs["oldest_wait_asleep"] == asleep and (not asleep or obs["oldest_wait_mshr"] == 2)

    await issue(bench, first, [dict(outcome=LD_DONE)])
    await bench.run_until(lambda: seen(lines[second], 1), 10, "the oldest load asleep on MSHR 2")
    bench.mshr_busy = 0
    await bench.run_until(lambda: seen(lines[second], 0), 4, "the oldest load woken")
    await bench.run_until(lambda: bench.state(second) == "completed", 10, "the replay")
    bench.answer_plan[third] = (MISS_PRESENT, 0)
    bench.pending["miss_ready"] = 1
    await bench.run_until(lambda: seen(lines[third], 0), 10, "the oldest load answered present")
    await bench.run_until(lambda: bench.state(third) == "completed", 10, "the replay")
    await bench.run(3)
    if bench.obs["oldest_wait_valid"]:
        bench.fail("a wait is given after the last load completed")
    await drain(bench)


async def named_when_oldest(bench, older, load, line, what, older_steps=None):
    """The older load completes, and from the first cycle that names load as
    the oldest its line is given as the oldest load's wait."""
    await issue(bench, older, older_steps or [dict(outcome=LD_DONE)])
    for _ in range(6):
        await bench.step()
        obs = bench.obs
        if obs["oldest_valid"] and obs["oldest_ptr"] % CFG.lq == load:
            if not (obs["oldest_wait_valid"] and obs["oldest_wait_line"] == line):
                bench.fail(f"{what}: the new oldest load's line is not named in its first cycle")
            return
    bench.fail(f"{what}: the load did not become the oldest")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_oldest_wait_from_first_cycle(dut):
    """A load that becomes the oldest while its miss request waits, while
    the request or its answer is in flight, while it sleeps on a drain or
    on a full answer, or while it waits to replay, has its line named in
    the first cycle that names it the oldest. An MSHR answer to the oldest
    load is named in the next cycle."""
    bench = await start(dut, 406, quiet_knobs())
    done = dict(outcome=LD_DONE)
    cases = ("request waiting", "answer in flight", "asleep on a drain", "asleep after MISS_FULL",
             "replay after a present answer")
    for n, what in enumerate(cases):
        older, load = await alloc(bench, ["store", "load", "load"])
        ppn, va = address(0xB00 + n, 0x40 * n + 9)
        line = (ppn << 6) | ((va >> 6) & 0x3F)
        miss = dict(outcome=LD_SLEEP, wait=WAIT_MISS, ppn=ppn, va=va, size=3, mask=0xFF)
        if what == "asleep on a drain":
            first = dict(miss, wait=WAIT_SQ_DRAIN, wait_sq_ptr=bench.sq_ptr(bench.sq_tail - 1))
        else:
            first = miss
        await issue(bench, load, [first, done])
        if what in ("answer in flight", "asleep after MISS_FULL", "replay after a present answer"):
            await bench.run_until(lambda: bench.obs["miss_valid"] and bench.obs["miss_idx"] == load,
                                  4, f"{what}: the miss request")
        if what == "answer in flight":
            bench.mshr_busy = 1 << 1
            bench.answer_plan[load] = (MISS_MSHR, 1)
            bench.answer_delay = 12
            bench.pending["miss_ready"] = 1
            await bench.step()
            await bench.run(2)
            if bench.state(load) != "awaiting_answer":
                bench.fail(f"{what}: the answer is not pending")
        elif what == "asleep after MISS_FULL":
            bench.mshr_busy = ALL_BUSY
            bench.answer_plan[load] = (MISS_FULL, 0)
            bench.pending["miss_ready"] = 1
            await bench.step()
            await bench.run(6)
            if bench.state(load) != "sleeping":
                bench.fail(f"{what}: the load is not asleep")
        elif what == "replay after a present answer":
            bench.answer_plan[load] = (MISS_PRESENT, 0)
            bench.pending["miss_ready"] = 1
            await bench.step()
            await bench.run_until(lambda: bench.state(load) in ("eligible", "in_pipe"),
                                  8, f"{what}: the present answer")
        await named_when_oldest(bench, older, load, line, what)
        if what == "answer in flight":
            await bench.run_until(lambda: bench.state(load) == "sleeping", 16, "the MSHR answer")
            await bench.step()
            if not (bench.obs["oldest_wait_asleep"] and bench.obs["oldest_wait_mshr"] == 1):
                bench.fail("the MSHR answer to the oldest load is not named in the next cycle")
        bench.mshr_busy = 0
        bench.sq_head = bench.sq_tail
        await drain(bench)
        bench.k = quiet_knobs()


# REPLAY PICK ORDER AND ISSUE CLAIM
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_replay_order(dut):
    bench = await start(dut, 505, quiet_knobs())
    await fill_and_retire(bench, CFG.lq - 3)
    order = await alloc(bench, ["load"] * 4)
    order += await alloc(bench, ["load"] * 2)
    if order[3] != 0:
        bench.fail(f"allocation did not wrap: {order}")
    for idx in order:
        bench.script[idx] = [dict(outcome=LD_SLEEP, wait=WAIT_TLB), dict(outcome=LD_DONE)]
    bench.k = quiet_knobs(issue=1)
    await bench.run_until(lambda: all(bench.state(idx) == "sleeping" for idx in order),
                          100, "every load asleep")
    bench.k = quiet_knobs()
    await bench.run(3)
    bench.pending["tlb_refill"] = 1
    await bench.step()
    await bench.step()
    if any(bench.obs["replay_valid"]):
        bench.fail("replay one cycle after the wake")
    expected = list(order)
    while expected:
        await bench.step()
        obs = bench.obs
        want = expected[:CFG.pipes]
        expected = expected[CFG.pipes:]
        got = [idx for valid, idx in zip(obs["replay_valid"], obs["replay_idx"]) if valid]
        if got != want:
            bench.fail(f"replay pick {got}, expected {want}")
        if obs["issue_ready"] != [1 - valid for valid in obs["replay_valid"]]:
            bench.fail("issue ready is not the inverse of replay valid")
    await bench.step()
    if any(bench.obs["replay_valid"]) or not all(bench.obs["issue_ready"]):
        bench.fail("replay slots still claimed")
    await drain(bench)


# STORE-RESOLVE VIOLATION SEARCH
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_violation(dut):
    bench = await start(dut, 606, quiet_knobs())
    ppn, va = address(0xABC, 0x10)
    dword = (ppn << 9) | 0x10
    load_a, load_b = await alloc(bench, ["store", "load", "store", "load"])
    load_c, load_d, load_e = await alloc(bench, ["store", "load", "load", "load"])
    base = dict(outcome=LD_DONE, ppn=ppn, va=va, size=3)
    await issue(bench, load_a, [dict(base, mask=0x0F)])
    await issue(bench, load_b, [dict(base, mask=0xF0)])
    await issue(bench, load_c, [dict(base, mask=0xFF, fwd_valid=1, fwd_sq_ptr=bench.sq_ptr(2))])
    await issue(bench, load_d, [dict(base, va=va ^ 0x8, mask=0xFF)])
    await issue(bench, load_e, [dict(base, outcome=LD_FAULT, mask=0xFF)])

    def search(store, load, mask):
        return Search(dword=dword, mask=mask, sq_ptr=bench.sq_ptr(store),
                      lq_ptr=bench.model.entries[load].ptr,
                      rob=bench.rob(bench.entry_rob(load) - 1))

    async def expect(store, load, mask, violator, flush=None):
        bench.pending["search"] = search(store, load, mask)
        if flush is not None:
            bench.pending["flush"] = flush
        await bench.step()
        want = (0, None) if violator is None else (1, bench.rob(bench.entry_rob(violator)))
        got = (bench.obs["violation_valid"],
               bench.obs["violation_rob"] if bench.obs["violation_valid"] else None)
        if got != want:
            bench.fail(f"violation {got}, expected {want}")

    await expect(1, load_b, 0xFF, load_b)  # oldest of B and C
    await expect(1, load_b, 0x0F, None)  # B does not overlap, C forwarded from a younger store
    await expect(2, load_c, 0xFF, load_c)  # C forwarded from the resolving store itself
    await expect(0, load_a, 0x01, load_a)  # A is the oldest younger load
    await expect(1, load_b, 0xFF, load_b, flush=bench.entry_rob(load_c))
    await expect(1, load_b, 0xFF, None, flush=bench.entry_rob(load_b) - 1)
    await expect(0, load_a, 0xFF, load_a)
    await drain(bench)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_violation_full_queue(dut):
    bench = await start(dut, 707, quiet_knobs())
    lq = CFG.lq
    await fill_and_retire(bench, lq // 2 + 3)
    ppn, va = address(0x55, 0x22)
    dword = (ppn << 9) | 0x22
    await alloc(bench, ["store"])
    bench.k = quiet_knobs(issue=1)
    while bench.model.free:
        for idx in await alloc(bench, ["load"] * min(4, bench.model.free)):
            bench.script[idx] = [dict(outcome=LD_DONE, ppn=ppn, va=va, size=3, mask=0xFF)]
    await bench.run_until(lambda: all(bench.state(idx) == "completed"
                                      for idx in bench.model.age_order()), 400, "all executed")
    await alloc(bench, ["store"])
    bench.k = quiet_knobs()
    model = bench.model
    head_idx = model.age_order()[0]

    bench.pending["search"] = Search(dword=dword, mask=0xFF, sq_ptr=bench.sq_ptr(1),
                                     lq_ptr=model.tail, rob=bench.rob(bench.rob_next))
    await bench.step()
    if bench.obs["violation_valid"]:
        bench.fail("store allocated after a full queue flags the head load")
    bench.pending["search"] = Search(dword=dword, mask=0xFF, sq_ptr=bench.sq_ptr(0),
                                     lq_ptr=model.head,
                                     rob=bench.rob(bench.entry_rob(head_idx) - 1))
    await bench.step()
    if (bench.obs["violation_valid"], bench.obs["violation_rob"]) != \
            (1, bench.rob(bench.entry_rob(head_idx))):
        bench.fail("store older than a full queue does not flag the head load")
    await drain(bench)


# SELECTED STORE ON ANOTHER PAGE
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_page_replay(dut):
    """A load whose selected store is on another page replays at once, even
    with a store in between that has no address, with the selected store at
    the SQ head or already drained, and after a flush. The replay searches
    from the load's own snapshot and gives its page number, with which the
    SQ leaves out every store on another page."""
    bench = await start(dut, 1010, quiet_knobs())
    done = dict(outcome=LD_DONE)
    ppn = 0x3_0000_0C0D

    def page_replay(store):
        return dict(outcome=LD_REPLAY, wait=WAIT_SQ_DRAIN, wait_sq_ptr=bench.sq_ptr(store),
                    ppn=ppn, translated=1)

    async def expect_page_replay(load, what, cycles=2):
        await expect_replay(bench, load, cycles)
        pipe = bench.obs["replay_idx"].index(load)
        if (bench.obs["replay_translated"][pipe], bench.obs["replay_ppn"][pipe]) != (1, ppn):
            bench.fail(f"{what}: the replay of entry {load} gives no page number")
        if bench.obs["rd"]["snapshot"][pipe] != bench.model.entries[load].sq_ptr:
            bench.fail(f"{what}: the replay of entry {load} does not read its own snapshot")

    async def resolve(store, load):
        bench.pending["search"] = Search(dword=0, mask=0, sq_ptr=bench.sq_ptr(store),
                                         lq_ptr=bench.model.entries[load].ptr,
                                         rob=bench.rob(bench.entry_rob(load) - 1))
        await bench.step()

    # Every store between the selected one and the load has its address
    first, = await alloc(bench, ["store", "store", "store", "load"])
    await resolve(1, first)
    await resolve(2, first)
    await issue(bench, first, [page_replay(1), done])
    await expect_page_replay(first, "stores in between resolved")

    # A store in between has no address yet
    second, = await alloc(bench, ["store", "store", "load"])
    await issue(bench, second, [page_replay(2), page_replay(3), done])
    await expect_page_replay(second, "store in between without an address")
    await expect_page_replay(second, "second page replay", 4)

    # The selected store is at the SQ head, or has already left it
    bench.sq_head = 2
    third, = await alloc(bench, ["store", "load"])
    await issue(bench, third, [page_replay(2), done])
    await expect_page_replay(third, "selected store at the head")
    left, = await alloc(bench, ["load"])
    await issue(bench, left, [page_replay(1), done])
    await expect_page_replay(left, "selected store drained")

    # After a flush that leaves the stores
    survivor, = await alloc(bench, ["load"])
    flushed, = await alloc(bench, ["store", "store", "load"])
    bench.pending["flush"] = bench.entry_rob(flushed)
    await bench.run(3)
    if bench.state(flushed) is not None:
        bench.fail("flush did not remove the younger load")
    late, = await alloc(bench, ["load"])
    await issue(bench, late, [page_replay(7), done])
    await expect_page_replay(late, "load allocated after a flush")
    if bench.state(survivor) != "unissued":
        bench.fail("flush removed the older load")
    require_events(bench, ["page_replay"])
    await drain(bench)


# STORE EXACTLY ONE SQ SIZE BEHIND THE HEAD
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_drain_wait_full_sq(dut):
    bench = await start(dut, 808, quiet_knobs())
    for _ in range(CFG.sq // 4):
        await alloc(bench, ["store"] * 4)
    load, = await alloc(bench, ["load"])
    await issue(bench, load, [dict(outcome=LD_SLEEP, wait=WAIT_SQ_DRAIN,
                                   wait_sq_ptr=bench.sq_ptr(0)), dict(outcome=LD_DONE)])
    await expect_quiet(bench, load, 3)
    bench.sq_head = CFG.sq
    await expect_replay(bench, load, 3)
    await drain(bench)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_oldest_set_kept(dut):
    """A younger load that misses on another line of the oldest load's set
    while the oldest load replays is not sent in the two cycles before the
    oldest load's request, because the controller would refuse the oldest
    load while the younger request holds the set. The younger request follows
    soon after the oldest load's request is accepted."""
    bench = await start(dut, 409, quiet_knobs(miss_ready=1))
    set_index = 0x2A
    for offset in range(7):
        oldest, younger = await alloc(bench, ["load"] * 2)
        ppn_old, va_old = address(0xB00 + offset, (set_index << 3) | 1)
        ppn_young, va_young = address(0xC00 + offset, (set_index << 3) | 2)
        bench.mshr_busy = 1 << 1
        bench.answer_plan[oldest] = (MISS_MSHR, 1)
        await issue(bench, oldest, [
            dict(outcome=LD_SLEEP, wait=WAIT_MISS, ppn=ppn_old, va=va_old, size=3, mask=0xFF),
            dict(outcome=LD_SLEEP, wait=WAIT_MISS, ppn=ppn_old, va=va_old, size=3, mask=0xFF),
            dict(outcome=LD_DONE)])
        await bench.run_until(lambda: bench.model.entries[oldest].wait == WAIT_MSHR and
                              bench.state(oldest) == "sleeping", 20, "the oldest load on MSHR 1")
        bench.answer_plan[oldest] = (MISS_MSHR, 2)
        bench.answer_plan[younger] = (MISS_MSHR, 2)
        bench.script[younger] = [
            dict(outcome=LD_SLEEP, wait=WAIT_MISS, ppn=ppn_young, va=va_young, size=3,
                 mask=0xFF),
            dict(outcome=LD_DONE)]
        await bench.run(2)

        # Free MSHR 1, then issue the younger load offset cycles later,
        # retrying while a replay has the pipe.
        bench.mshr_busy = 1 << 2
        presented = []
        cycle = 0
        while cycle < 40:
            if cycle >= offset and younger not in bench.issued:
                bench.pending["issue"] = {0: younger}
            await bench.step()
            obs = bench.obs
            presented.append(obs["miss_idx"] if obs["miss_valid"] else None)
            cycle += 1
            if younger in presented and oldest in presented:
                break
        if oldest not in presented or younger not in presented:
            bench.fail(f"offset {offset}: requests seen {presented}")
        first_oldest = presented.index(oldest)
        if younger in presented[max(0, first_oldest - 2):first_oldest]:
            bench.fail(f"offset {offset}: the younger load's request went out just before "
                       f"the oldest load's ({presented})")
        first_younger = presented.index(younger)
        if first_younger > first_oldest + 4:
            bench.fail(f"offset {offset}: the younger load's request waited past the oldest "
                       f"load's acceptance ({presented})")
        bench.mshr_busy = 0
        await drain(bench)
        bench.k = quiet_knobs(miss_ready=1)
    require_events(bench, ["miss_kept_for_oldest_set"])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_early_request_on_drain(dut):
    """The oldest load asleep on a store's drain asks once for its line and
    ignores the answer, and asks again after an invalidation of the line. A
    younger one asks only once it is the oldest, and a new pass that sleeps
    on a drain again asks again."""
    bench = await start(dut, 909, quiet_knobs())
    done = dict(outcome=LD_DONE)
    ppn, va = address(0x812, 0x35)
    line = (ppn << 6) | ((va >> 6) & 0x3F)
    drain_sleep = dict(outcome=LD_SLEEP, wait=WAIT_SQ_DRAIN, wait_sq_ptr=bench.sq_ptr(0), ppn=ppn,
                       va=va, size=3, mask=0xFF)

    # The oldest load asks two cycles after its sleep is written, flagged oldest
    load, = await alloc(bench, ["store", "load"])
    await issue(bench, load, [drain_sleep, done])
    await expect_request(bench, load, 2)
    if (bench.obs["miss_line"], bench.obs["miss_oldest"]) != (line, 1):
        bench.fail(f"early request {bench.obs} does not name the line as the oldest")
    bench.answer_plan[load] = (MISS_MSHR, 2)
    bench.pending["miss_ready"] = 1
    await bench.step()
    await expect_quiet(bench, load, 8)
    if bench.state(load) != "sleeping" or bench.obs["miss_valid"]:
        bench.fail("the answer to the early request moved the load, or it asked twice")

    # A downgrade of the line changes nothing, an invalidation lets it ask again
    bench.pending["line_event"] = (line, 0)
    for _ in range(5):
        await bench.step()
        if bench.obs["miss_valid"]:
            bench.fail("a downgrade of the line made the load ask again")
    bench.pending["line_event"] = (line, 1)
    await bench.run_until(lambda: bench.obs["miss_valid"] and bench.obs["miss_idx"] == load, 4,
                          "a new early request after the line was invalidated")
    bench.answer_plan[load] = (MISS_MSHR, 1)
    bench.pending["miss_ready"] = 1
    await bench.step()
    await expect_quiet(bench, load, 4)
    if bench.obs["miss_valid"]:
        bench.fail("the load asked a third time")
    bench.sq_head = 1
    await expect_replay(bench, load, 3)
    await bench.run(4)

    # A younger load on a drain waits behind an older sleeper, then asks
    older_load, younger = await alloc(bench, ["store", "store", "load", "load"])
    await issue(bench, older_load, [dict(outcome=LD_SLEEP, wait=WAIT_STD,
                                         wait_sq_ptr=bench.sq_ptr(1)), done])
    await issue(bench, younger, [dict(drain_sleep, wait_sq_ptr=bench.sq_ptr(1)),
                                 dict(drain_sleep, wait_sq_ptr=bench.sq_ptr(2)), done])
    for _ in range(6):
        await bench.step()
        if bench.obs["miss_valid"]:
            bench.fail("a load that is not the oldest asked for its line while asleep")
    bench.sq_valid[1] = 1
    await expect_replay(bench, older_load, 3)
    await bench.run_until(lambda: bench.obs["miss_valid"] and bench.obs["miss_idx"] == younger,
                          10, "the early request of the new oldest load")
    bench.answer_plan[younger] = (MISS_PRESENT, 0)
    bench.pending["miss_ready"] = 1
    await bench.step()
    await expect_quiet(bench, younger, 6)

    # Its next pass sleeps on a drain again and asks again
    bench.sq_head = 2
    await expect_replay(bench, younger, 3)
    await bench.run_until(lambda: bench.obs["miss_valid"] and bench.obs["miss_idx"] == younger,
                          10, "the early request of the second pass")
    bench.answer_plan[younger] = (MISS_FULL, 0)
    bench.pending["miss_ready"] = 1
    await bench.step()
    await expect_quiet(bench, younger, 4)
    bench.sq_head = 3
    await expect_replay(bench, younger, 3)
    require_events(bench, ["early_request", "early_rearmed", "answer_ignored"])
    await drain(bench)


# HOLD BITS
def held(bench, idx):
    return bool((bench.obs["hold"] >> idx) & 1)


async def expect_hold(bench, idx, pattern):
    """The hold bit of idx over the next cycles, one character per cycle."""
    for n, want in enumerate(pattern):
        await bench.step()
        if held(bench, idx) != (want == "1"):
            bench.fail(f"entry {idx} hold {int(held(bench, idx))} in cycle {n + 1}, "
                       f"expected {pattern}")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_hold(dut):
    bench = await start(dut, 1111, quiet_knobs())

    # Pending until the prediction, then on the predicted store until it is ready.
    # The load is allocated in cycle t, held from t+1, its prediction comes in
    # t+2 and the bits describe t+2 from t+3 on.
    bench.pred_script.append((1, 1))
    load, = await alloc(bench, ["store", "store", "held"])
    await expect_hold(bench, load, "11111")
    bench.sq_ready[1] = 1
    await expect_hold(bench, load, "100")
    await issue(bench, load, [dict(outcome=LD_DONE)])

    # A prediction without a store releases the load
    bench.pred_script.append((0, 0))
    load, = await alloc(bench, ["held"])
    await expect_hold(bench, load, "1100")

    # The predicted store leaves the SQ without being ready
    bench.pred_script.append((1, 2))
    load, = await alloc(bench, ["store", "held"])
    await expect_hold(bench, load, "1111")
    bench.sq_head = 3
    await expect_hold(bench, load, "100")

    # A store already drained when the prediction comes holds nothing
    bench.pred_script.append((1, 0))
    load, = await alloc(bench, ["held"])
    await expect_hold(bench, load, "1100")

    # Other loads of the group are not held
    bench.pred_script.append((1, 3))
    plain, held_load = await alloc(bench, ["store", "load", "held"])
    for _ in range(4):
        await bench.step()
        if held(bench, plain) or not held(bench, held_load):
            bench.fail("hold bits of a mixed group")
    bench.sq_ready[3] = 1
    await bench.run(3)
    await drain(bench)
    require_events(bench, ["prediction", "hold_on_store"])


async def fill_completed_quarter(bench):
    """Completed loads that stay in the LQ and fill a quarter of it."""
    fillers = []
    while len(fillers) < CFG.lq // 4:
        fillers += await alloc(bench, ["load"] * min(ALLOC_LANES, CFG.lq // 4 - len(fillers)))
    for idx in fillers:
        bench.script[idx] = [dict(outcome=LD_DONE)]
    bench.k = quiet_knobs(issue=1)
    await bench.run_until(lambda: all(bench.state(idx) == "completed" for idx in fillers),
                          200, "every filler complete")
    bench.k = quiet_knobs()
    await bench.run(2)


def issue_held(bench, idx):
    return bool((bench.obs["issue_hold"] >> idx) & 1)


async def expect_issue_hold(bench, idx, pattern):
    """The issue-hold bit of idx over the next cycles, one character per cycle."""
    for n, want in enumerate(pattern):
        await bench.step()
        if issue_held(bench, idx) != (want == "1"):
            bench.fail(f"entry {idx} issue hold {int(issue_held(bench, idx))} in cycle {n + 1}, "
                       f"expected {pattern}")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_previous_store_hold(dut):
    """While at most three quarters of the LQ are free, a load waits for its
    first issue in the cycle after its allocation, and then while the youngest
    SQ entry older than it is in the SQ and not ready. The older loads have
    completed, so the age rule holds nothing. The build with one load pipe
    has no such rule, and the same load is never held there."""
    bench = await start(dut, 1313, quiet_knobs())
    if not PREV_RULE:
        await fill_completed_quarter(bench)
        store = bench.sq_tail
        load, = await alloc(bench, ["store", "load"])
        await expect_issue_hold(bench, load, "0000")
        await issue(bench, load, [dict(outcome=LD_DONE)])
        bench.sq_ready[store % CFG.sq] = 1
        await drain(bench)
        return

    # More than three quarters free
    store = bench.sq_tail
    load, = await alloc(bench, ["store", "load"])
    await expect_issue_hold(bench, load, "000")
    await issue(bench, load, [dict(outcome=LD_DONE)])
    bench.sq_ready[store % CFG.sq] = 1

    await fill_completed_quarter(bench)

    # No store in the SQ
    load, = await alloc(bench, ["load"])
    await expect_issue_hold(bench, load, "100")
    await issue(bench, load, [dict(outcome=LD_DONE)])

    # A store of its own group, until the store is ready
    store = bench.sq_tail
    load, = await alloc(bench, ["store", "load"])
    await expect_issue_hold(bench, load, "1111")
    bench.sq_ready[store % CFG.sq] = 1
    await expect_issue_hold(bench, load, "100")
    await issue(bench, load, [dict(outcome=LD_DONE)])

    # Only the youngest older entry counts, not an older one that is not ready
    older = bench.sq_tail
    load, = await alloc(bench, ["store", "store", "load"])
    bench.sq_ready[(older + 1) % CFG.sq] = 1
    await expect_issue_hold(bench, load, "1000")
    await issue(bench, load, [dict(outcome=LD_DONE)])

    # The entry leaves the SQ without being ready
    store = bench.sq_tail
    load, = await alloc(bench, ["store", "load"])
    await expect_issue_hold(bench, load, "111")
    bench.sq_head = store + 1
    await expect_issue_hold(bench, load, "100")
    await issue(bench, load, [dict(outcome=LD_DONE)])

    # An issue ends the hold although the store is still not ready
    store = bench.sq_tail
    load, = await alloc(bench, ["store", "load"])
    await expect_issue_hold(bench, load, "11")
    bench.script[load] = [dict(outcome=LD_DONE)]
    bench.pending["issue"] = {0: load}
    await expect_issue_hold(bench, load, "100")
    bench.sq_ready[store % CFG.sq] = 1
    await drain(bench)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_hold_flush(dut):
    bench = await start(dut, 1212, quiet_knobs(pred_keep_in_flush=0))

    # A flush clears the pending mark of every surviving load, and the
    # predictor drops the predictions still in flight
    older_load, younger_load = await alloc(bench, ["held", "held"])
    bench.pending["flush"] = bench.entry_rob(younger_load)
    await bench.step()
    if not held(bench, older_load):
        bench.fail("load not held in the cycle after its allocation")
    await expect_hold(bench, older_load, "0000")
    if bench.state(younger_load) is not None:
        bench.fail("flushed load still in the queue")

    # A prediction for the flushed pointer names no allocated entry and is ignored
    stale = Prediction(lq_ptr=bench.model.tail, store_valid=1, sq_ptr=bench.sq_ptr(0))
    bench.pending["preds"] = [stale]
    await expect_hold(bench, older_load, "000")

    # The predicted store of a surviving load still holds it after the flush
    bench.pred_script.append((1, 0))
    load_a, load_b = await alloc(bench, ["store", "held", "held"])
    await bench.run(2)
    bench.pending["flush"] = bench.entry_rob(load_b)
    await expect_hold(bench, load_a, "1111")
    bench.sq_ready[0] = 1
    await expect_hold(bench, load_a, "100")
    await drain(bench)
    require_events(bench, ["pending_flushed", "prediction_ignored"])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_replay_skips_held(dut):
    bench = await start(dut, 1313, quiet_knobs())

    # A load that became held after its issue replays only once released
    load, = await alloc(bench, ["store", "load"])
    bench.script[load] = [dict(outcome=LD_REPLAY, wait=WAIT_NONE), dict(outcome=LD_DONE)]
    bench.pending["issue"] = {0: load}
    await bench.step()
    bench.pending["preds"] = [Prediction(lq_ptr=bench.model.entries[load].ptr, store_valid=1,
                                         sq_ptr=bench.sq_ptr(0))]
    await bench.step()
    await bench.step()
    if bench.state(load) != "eligible" or not held(bench, load):
        bench.fail(f"load {bench.state(load)} held {held(bench, load)} after its update")
    await expect_quiet(bench, load, 6)
    bench.sq_ready[0] = 1
    await expect_replay(bench, load, 3)
    await drain(bench)
    require_events(bench, ["pick_skips_held"])


# LOAD-LOAD ORDER
LINE_PPN = 0x4242


def line_fields(dword_in_page=0x20, ppn=LINE_PPN):
    ppn, va = address(ppn, dword_in_page)
    return dict(outcome=LD_DONE, ppn=ppn, va=va, size=3, mask=0xFF)


def line_of(fields):
    return (fields["ppn"] << 6) | ((fields["va"] >> 6) & 0x3F)


async def settle(bench):
    """Empty the queue and turn random traffic off again."""
    await drain(bench)
    bench.k = quiet_knobs()


async def watch_violation(bench, cycles):
    """Steps and returns the ROB ids of every request seen, with training."""
    seen = []
    for _ in range(cycles):
        await bench.step()
        if bench.obs["violation_valid"]:
            seen.append((bench.obs["violation_rob"], bench.obs["violation_train"]))
    return seen


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_load_load(dut):
    bench = await start(dut, 1414, quiet_knobs())
    same = line_fields()
    other_dword = line_fields(0x27)  # same line, another doubleword
    line = line_of(same)

    async def older_runs():
        """The older load, asleep on the DTLB, wakes and executes."""
        bench.pending["tlb_refill"] = 1
        return await watch_violation(bench, 8)

    # Older load sleeps, younger loads of the line execute, a probe
    # invalidates the line, and the older load then executes: the oldest
    # marked younger load is flushed
    older, young_a, young_b = await alloc(bench, ["load", "load", "load"])
    await issue(bench, older, [dict(outcome=LD_SLEEP, wait=WAIT_TLB), same])
    await issue(bench, young_a, [other_dword])
    await issue(bench, young_b, [same])
    bench.pending["line_event"] = (line, 1)
    await bench.run(2)
    seen = await older_runs()
    want = [(bench.rob(bench.entry_rob(young_a)), 0)]
    if seen != want:
        bench.fail(f"requests {seen}, expected {want}")
    await settle(bench)

    # The older load executed before the probe: no request
    older, young = await alloc(bench, ["load", "load"])
    await issue(bench, older, [same])
    await issue(bench, young, [same])
    bench.pending["line_event"] = (line, 1)
    seen = await watch_violation(bench, 10)
    if seen:
        bench.fail(f"request {seen} although the older load executed first")
    await settle(bench)

    # A downgrade to Shared marks nothing, and a probe to another line neither
    for event in ((line, 0), (line ^ 1, 1)):
        older, young = await alloc(bench, ["load", "load"])
        await issue(bench, older, [dict(outcome=LD_SLEEP, wait=WAIT_TLB), same])
        await issue(bench, young, [same])
        bench.pending["line_event"] = event
        await bench.run(2)
        seen = await older_runs()
        if seen:
            bench.fail(f"request {seen} after line event {event}")
        await settle(bench)

    # The younger load is in E2 or E3 when the event comes and has not written
    # its executed bit, or in E1 and reads its way-valid bits before the state
    # write: it is marked in each case
    for stage in ("E1", "E2", "E3"):
        older, young = await alloc(bench, ["load", "load"])
        await issue(bench, older, [dict(outcome=LD_SLEEP, wait=WAIT_TLB), same])
        bench.script[young] = [same]
        bench.pending["issue"] = {0: young}
        await bench.step()
        if stage == "E1":
            bench.pending["line_event"] = (line, 1)
        await bench.step()
        if stage == "E2":
            bench.pending["line_event"] = (line, 1)
        await bench.step()  # E2 update of the younger load
        if stage == "E3":
            bench.pending["line_event"] = (line, 1)
        await bench.run(2)
        seen = await older_runs()
        want = [(bench.rob(bench.entry_rob(young)), 0)]
        if seen != want:
            bench.fail(f"requests {seen} with the younger load in {stage} at the event, "
                       f"expected {want}")
        await settle(bench)

    # A flush that removes the marked load in the request cycle drops it
    older, young = await alloc(bench, ["load", "load"])
    await issue(bench, older, [dict(outcome=LD_SLEEP, wait=WAIT_TLB), same])
    await issue(bench, young, [same])
    bench.pending["line_event"] = (line, 1)
    await bench.run(2)
    bench.pending["tlb_refill"] = 1
    for _ in range(20):
        await bench.step()
        upd = bench.inp.updates[0] if bench.inp else None
        if upd is not None and upd.idx == older:
            break
    await bench.step()
    bench.pending["flush"] = bench.entry_rob(young)
    seen = await watch_violation(bench, 4)
    if seen:
        bench.fail(f"request {seen} for a load flushed in the request cycle")
    await settle(bench)
    require_events(bench, ["load_load", "load_load_dropped", "mark_executed", "mark_in_e2"])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_violation_training(dut):
    bench = await start(dut, 1515, quiet_knobs())
    ppn, va = address(0x77, 0x31)
    dword = (ppn << 9) | 0x31
    load_a, load_b = await alloc(bench, ["store", "load", "load"])
    await issue(bench, load_a, [dict(outcome=LD_DONE, ppn=ppn, va=va, size=3, mask=0xFF)])
    await issue(bench, load_b, [dict(outcome=LD_DONE, ppn=ppn, va=va, size=3, mask=0xFF)])
    store_ssit = 0x2A5
    bench.pending["search"] = Search(dword=dword, mask=0x01, sq_ptr=bench.sq_ptr(0),
                                     lq_ptr=bench.model.entries[load_a].ptr,
                                     rob=bench.rob(bench.entry_rob(load_a) - 1),
                                     ssit=store_ssit)
    await bench.step()
    obs = bench.obs
    want_load = ssit_index(bench.info[load_a]["pc"])
    got = (obs["violation_valid"], obs["violation_rob"], obs["violation_train"],
           obs["violation_load_ssit"], obs["violation_store_ssit"])
    want = (1, bench.rob(bench.entry_rob(load_a)), 1, want_load, store_ssit)
    if got != want:
        bench.fail(f"training {got}, expected {want}")
    await drain(bench)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_near_miss(dut):
    """A load that took its data from an older store without a prediction is
    sent as a near miss in the cycle after its E2, with its own SSIT index and
    the store's SQ index. A load that read the L1 is not."""
    bench = await start(dut, 1516, quiet_knobs())
    ppn, va = address(0x77, 0x31)
    plain, forwarded = await alloc(bench, ["store", "load", "load"])
    await issue(bench, plain, [dict(outcome=LD_DONE, ppn=ppn, va=va, size=3, mask=0xFF, fwd_valid=0)])
    await bench.step()
    if any(bench.obs["near_valid"]):
        bench.fail("near miss sent for a load that read the L1")
    store = bench.sq_ptr(0)
    await issue(bench, forwarded, [dict(outcome=LD_DONE, ppn=ppn, va=va, size=3, mask=0xFF, fwd_valid=1,
                                        fwd_sq_ptr=store)])
    await bench.step()
    obs = bench.obs
    got = (obs["near_valid"][0], obs["near_load_ssit"][0], obs["near_sq_idx"][0], obs["near_left"][0])
    want = (1, ssit_index(bench.info[forwarded]["pc"]), store & ((1 << bench.cfg.sq_idx_w) - 1), 0)
    if got != want:
        bench.fail(f"near miss {got}, expected {want}")
    await drain(bench)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_near_miss_after_store_left(dut):
    """A load that completes without a forward on bytes of one of the last four
    stores to leave the SQ is a near miss, sent two cycles after its E2 on its
    pipe's port with the store's SSIT index. A load on other bytes of the same
    dword is not, and neither is one on a store that left before four others."""
    bench = await start(dut, 1517, quiet_knobs())
    ppn, va = address(0x77, 0x31)
    dword = (ppn << 9) | 0x31
    store_ssit = 0x1C3
    loads = await alloc(bench, ["load", "load", "load"])
    bench.pending["left"] = (dword, 0x0F, bench.sq_ptr(0), store_ssit)
    await bench.step()
    pipe = bench.cfg.pipes - 1
    await issue(bench, loads[0], [dict(outcome=LD_DONE, ppn=ppn, va=va, size=2, mask=0x0F, fwd_valid=0)],
                pipe=pipe)
    await bench.step()
    if any(bench.obs["near_valid"]):
        bench.fail("near miss of a read after a store left sent one cycle after E2")
    await bench.step()
    obs = bench.obs
    got = (obs["near_valid"][pipe], obs["near_left"][pipe], obs["near_load_ssit"][pipe],
           obs["near_store_ssit"][pipe])
    want = (1, 1, ssit_index(bench.info[loads[0]]["pc"]), store_ssit)
    if got != want:
        bench.fail(f"near miss {got}, expected {want}")
    await issue(bench, loads[1], [dict(outcome=LD_DONE, ppn=ppn, va=va | 4, size=2, mask=0xF0, fwd_valid=0)])
    await bench.run(2)
    if any(bench.obs["near_valid"]):
        bench.fail("near miss sent for a load on other bytes of the store's dword")
    for other in range(4):
        bench.pending["left"] = (dword + 1 + other, 0xFF, bench.sq_ptr(1 + other), 0x10 + other)
        await bench.step()
    await issue(bench, loads[2], [dict(outcome=LD_DONE, ppn=ppn, va=va, size=2, mask=0x0F, fwd_valid=0)])
    await bench.run(2)
    if any(bench.obs["near_valid"]):
        bench.fail("near miss sent for a store that left before the last four")
    await drain(bench)


# BARRIERS
def barrier_sleeping(bench, idx):
    entry = bench.model.entries[idx]
    return entry is not None and entry.state == "sleeping" and entry.wait == WAIT_BARRIER


async def expect_release(bench, idx, hold_pattern, replay_at):
    """Hold bits of idx over the next cycles, and its replay in cycle replay_at only."""
    for n in range(1, max(len(hold_pattern), replay_at) + 1):
        await bench.step()
        if n <= len(hold_pattern) and held(bench, idx) != (hold_pattern[n - 1] == "1"):
            bench.fail(f"entry {idx} hold {int(held(bench, idx))} in cycle {n}, "
                       f"expected {hold_pattern}")
        if replayed(bench, idx) != (n == replay_at):
            bench.fail(f"entry {idx} replay seen={replayed(bench, idx)} in cycle {n}, "
                       f"expected in cycle {replay_at}")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_barrier_hold_and_wake(dut):
    bench = await start(dut, 1515, quiet_knobs())

    # The SQ pointer wraps between the barrier and the load behind it. The
    # older load's snapshot equals the barrier pointer, so it is not held.
    barrier = 2 * CFG.sq - 1
    bench.sq_head = bench.sq_tail = barrier
    await bench.run(2)
    older_load, load = await alloc(bench, ["load", "barrier", "load"])
    if bench.sq_ptr(barrier) >> CFG.sq_idx_w != 1 or bench.info[load]["snap"] % CFG.sq != 0:
        bench.fail("the barrier and the load do not straddle the SQ wrap")

    # The load issues in the cycle after its allocation, before the barrier
    # reaches the flops and before its hold bit rises, and sleeps at E2
    bench.script[load] = [dict(outcome=LD_DONE)]
    bench.pending["issue"] = {0: load}
    for n, want in enumerate("001"):
        await bench.step()
        if held(bench, load) != (want == "1") or held(bench, older_load):
            bench.fail(f"hold bits in cycle {n + 1} after the allocation")
    if not barrier_sleeping(bench, load):
        bench.fail(f"load behind the barrier is {bench.state(load)} after its first pass")

    # The older load runs and delivers while the barrier is pending
    await issue(bench, older_load, [dict(outcome=LD_DONE)])
    if bench.state(older_load) != "completed":
        bench.fail("load older than the barrier did not complete")
    await expect_quiet(bench, load, 5)

    # The barrier completes. Its flop falls two cycles later, the load wakes in
    # the cycle after that and its replay is claimed one cycle ahead.
    del bench.barriers[barrier]
    await expect_release(bench, load, "11100", 5)
    await drain(bench)
    bench.k = quiet_knobs()

    # Two barriers: the pointer moves on to the second, which still holds
    # the load behind it
    first, second = bench.sq_tail, bench.sq_tail + 1
    load_a, load_b = await alloc(bench, ["barrier", "load", "barrier", "load"])
    for idx in (load_a, load_b):
        bench.script[idx] = [dict(outcome=LD_DONE)]
        bench.pending["issue"] = {0: idx}
        await bench.step()
    await bench.run(3)
    if not (barrier_sleeping(bench, load_a) and barrier_sleeping(bench, load_b)):
        bench.fail("loads behind two barriers are not asleep")
    del bench.barriers[first]
    await expect_release(bench, load_a, "11100", 5)
    if not barrier_sleeping(bench, load_b) or not held(bench, load_b):
        bench.fail("load behind the second barrier woke with the first")
    await expect_quiet(bench, load_b, 3)
    del bench.barriers[second]
    await expect_release(bench, load_b, "11100", 5)
    await drain(bench)
    bench.k = quiet_knobs()

    # A load allocated while the barrier is already in the flops is held from
    # the next cycle, and the scheduler does not issue it
    pending = bench.sq_tail
    await alloc(bench, ["barrier"])
    await bench.run(3)
    load, = await alloc(bench, ["load"])
    await expect_hold(bench, load, "1111")
    del bench.barriers[pending]
    await expect_hold(bench, load, "1110")
    await drain(bench)
    require_events(bench, [f"wake_{WAIT_BARRIER}", "hold_on_barrier"])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_barrier_flush(dut):
    bench = await start(dut, 1616, quiet_knobs())

    # A flush from the barrier removes it and the sleeping load behind it
    barrier = bench.sq_tail
    older_load, load = await alloc(bench, ["load", "barrier", "load"])
    await issue(bench, load, [dict(outcome=LD_DONE)])
    if not barrier_sleeping(bench, load):
        bench.fail("load behind the barrier is not asleep")
    bench.pending["flush"] = bench.barriers[barrier]
    await bench.step()
    if bench.state(load) is not None or barrier in bench.barriers:
        bench.fail("flush left the barrier or the load behind it")

    # The SQ clears its flop two cycles after the flush. A load allocated in
    # the first cycle after the flush is held until then.
    # The store takes the barrier's slot, so the load's snapshot is past it.
    load, = await alloc(bench, ["store", "load"])
    await expect_hold(bench, load, "1000")
    if held(bench, older_load):
        bench.fail("load older than the flushed barrier is held")
    await issue(bench, load, [dict(outcome=LD_DONE)])
    if bench.state(load) != "completed":
        bench.fail("load after the flushed barrier did not complete")
    await drain(bench)


# SEQUENCER SLOT ON PIPE 0
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_seq_slot(dut):
    bench = await start(dut, 1717, quiet_knobs())

    # A request held high is granted in every second cycle, and pipe 0 takes
    # no issue in a granted cycle
    bench.slot_req = True
    bench.k.slot_again = 1.0
    grants = ""
    for _ in range(8):
        await bench.step()
        grants += str(bench.obs["grant"])
        if bench.obs["issue_ready"][0] == bench.obs["grant"]:
            bench.fail("pipe 0 issue ready does not exclude the slot")
    if grants != "01010101":
        bench.fail(f"grants {grants} for a request held high")
    bench.k.slot_again = 0.0
    await bench.run(3)

    # The slot wins over replays. The oldest replay moves to pipe 1 where
    # there is one, and otherwise waits a cycle.
    loads = await alloc(bench, ["load", "load"])
    for idx in loads:
        await issue(bench, idx, [dict(outcome=LD_SLEEP, wait=WAIT_TLB), dict(outcome=LD_DONE)])
    bench.pending["tlb_refill"] = 1
    await bench.step()
    bench.slot_req = True
    await bench.step()
    await bench.step()
    obs = bench.obs
    if not obs["grant"] or obs["replay_valid"][0] or obs["issue_ready"][0]:
        bench.fail(f"slot cycle {obs}")
    expected = [[None, loads[0]], [loads[1], None]] if CFG.pipes > 1 else \
        [[loads[0]], [loads[1]]]
    if CFG.pipes > 1 and obs["replay_idx"][1] != loads[0] or \
            obs["replay_valid"][1:] != [1] * (CFG.pipes - 1):
        bench.fail(f"replays in the slot cycle {obs['replay_valid']} {obs['replay_idx']}")
    for want in expected[1:] if CFG.pipes > 1 else expected:
        await bench.step()
        got = [idx if valid else None
               for valid, idx in zip(bench.obs["replay_valid"], bench.obs["replay_idx"])]
        if got != want or bench.obs["grant"]:
            bench.fail(f"replays {got} after the slot, expected {want}")
    await drain(bench)
    require_events(bench, ["slot_grant", "slot_refused_after_grant"])


# LR TAKES NO LQ ENTRY
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_lr_not_allocated(dut):
    bench = await start(dut, 1818, quiet_knobs())
    lr = bench.sq_tail
    tail = bench.model.tail
    first, second = await alloc(bench, ["load", "lr", "load"])

    # The load behind the LR issues at once and waits for it like any barrier
    await issue(bench, second, [dict(outcome=LD_DONE)])
    if second != (first + 1) % CFG.lq or bench.model.tail != (tail + 2) % (2 * CFG.lq):
        bench.fail("an LR took an LQ entry")
    await issue(bench, first, [dict(outcome=LD_DONE)])
    if not barrier_sleeping(bench, second):
        bench.fail("load behind the LR is not asleep")
    del bench.barriers[lr]
    await bench.run_until(lambda: bench.state(second) == "completed", 20, "the load's completion")
    await bench.run(3)

    # The ROB retires the LR between the two loads, and only the loads free entries
    lr_rob = bench.entry_rob(first) + 1
    bench.pending["retire_lanes"] = [(UOP_LOAD, bench.model.entries[first].rob),
                                     (UOP_LR, bench.rob(lr_rob)),
                                     (UOP_LOAD, bench.model.entries[second].rob)]
    await bench.step()
    await bench.step()
    if bench.obs["free"] != CFG.lq or bench.model.occupancy:
        bench.fail(f"free count {bench.obs['free']} after retiring two loads and an LR")
    require_events(bench, ["lr_retire_ignored"])
    await drain(bench)


# RESET IN MID-TRAFFIC
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    bench = await start(dut, 909, Knobs(alloc=0.7, retire=0.4))
    for _ in range(5):
        await bench.run(bench.rng.randint(100, 400))
        await bench.reset(bench.rng.randint(1, 3))
        # A flush in this cycle would drop the allocation
        traffic = bench.k
        bench.k = Knobs(alloc=0.7, retire=0.4, flush=0)
        bench.pending["alloc"] = ["load"] * 4
        bench.pending["search"] = Search(dword=0, mask=0xFF, sq_ptr=0, lq_ptr=0, rob=0)
        await bench.step()
        bench.k = traffic
        obs = bench.obs
        if obs["free"] != CFG.lq or obs["tail"] != 0 or any(obs["replay_valid"]) or \
                obs["miss_valid"] or obs["violation_valid"]:
            bench.fail(f"state after reset {obs}")
        await bench.step()
        if bench.obs["tail"] != 4:
            bench.fail("allocation in the first cycle after reset was lost")
    await drain(bench)


# RANDOM TRAFFIC
RANDOM_EVENTS = ["violation", "violation_dropped", "fwd_excluded", "update_killed",
                 "answer_ignored", "answer_present", "answer_mshr", "answer_full",
                 "miss_accept_oldest", "miss_second_pick", "miss_pick_killed",
                 "flush_removes", "retire", "level_true_at_sleep",
                 f"wake_{WAIT_STD}", f"wake_{WAIT_SQ_DRAIN}", f"wake_{WAIT_TLB}",
                 f"wake_{WAIT_MSHR}", f"wake_{WAIT_MSHR_ANY}", "page_replay",
                 "answer_full_released", "mshr_release_in_update_cycle"]
ORDER_EVENTS = ["prediction", "prediction_ignored", "pending_flushed", "hold_on_store",
                "mark_executed", "mark_in_e2", "load_load", "both_checks"]


async def random_run(dut, seed, cycles, knobs, events):
    bench = await start(dut, seed, knobs)
    await bench.run(cycles)
    await drain(bench)
    need = events + (["two_picks"] if CFG.pipes > 1 else [])
    require_events(bench, need)
    dut._log.info("%s seed %d events %s", BUILD, seed, dict(bench.model.events))


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_mixed(dut):
    for seed in (11, 12):
        await random_run(dut, seed, 3000, Knobs(), RANDOM_EVENTS)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_flush_heavy(dut):
    await random_run(dut, 21, 3000, Knobs(flush=0.1, alloc=0.8),
                     RANDOM_EVENTS + ["miss_accept_killed"])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_full_queue(dut):
    knobs = Knobs(alloc=0.9, retire=0.15, flush=0.005, sleep=8, all_busy=0.03)
    await random_run(dut, 31, 3000, knobs, ["violation", "retire", "flush_removes", "full"])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_holds_and_probes(dut):
    knobs = Knobs(hold=0.6, pred_stray=0.05, line_event=0.3, search=0.6, flush=0.03,
                  flush_tail=0.3)
    await random_run(dut, 51, 4000, knobs, ORDER_EVENTS)


# AGE HOLD
# The age rule applies while at most half the LQ is free, the previous-store
# rule while at most three quarters are
AGE_FREE = CFG.lq // 2
PREV_FREE = CFG.lq * 3 // 4
PREV_RULE = CFG.pipes > 1  # the build with one load pipe has no previous-store rule


def previous_store_held(bench, idx, allocated, sq_head, sq_ready):
    """Whether the previous-store rule holds idx in the next cycle, when it applies.

    allocated, sq_head and sq_ready are the allocated entries and the SQ
    inputs of this cycle.
    """
    if idx in allocated:
        return True
    previous = bench.info[idx]["snap"] - 1
    return previous >= sq_head and not sq_ready[previous % CFG.sq]


def issue_hold_expected(bench, free, waiting, allocated, sq_head, sq_ready):
    """Issue-hold bits that the interface gives in the next cycle, by the
    previous-store rule and by the age rule.

    free is o_free of this cycle, and waiting lists, oldest first, the loads
    that are allocated and not yet issued after this cycle.
    """
    first = []
    if PREV_RULE and free <= PREV_FREE:
        first = [idx for idx in waiting if previous_store_held(bench, idx, allocated, sq_head, sq_ready)]
    if free > AGE_FREE:
        return sum(1 << idx for idx in first), 0
    candidates = [idx for idx in waiting if not (bench.model.hold >> idx) & 1 and idx not in first]
    return sum(1 << idx for idx in first), sum(1 << idx for idx in candidates[CFG.pipes:])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_age_hold(dut):
    # A nearly full queue with slow retirement, and a scheduler that picks
    # among the four oldest waiting loads or the youngest one, ignoring the
    # age hold, which the interface allows. No prediction is near, so
    # o_issue_hold carries the age and previous-store rules.
    knobs = Knobs(alloc=0.9, retire=0.3, issue=0.5, issue_young=0.3, hold=0.3, flush=0.005)
    bench = await start(dut, 71, knobs)
    seen = {"rule_on": 0, "age_held": 0, "released_by_issue": 0, "store_held": 0, "released_before_issue": 0}
    expected = None
    for _ in range(4000):
        sq_head, sq_ready = bench.sq_head, list(bench.sq_ready)
        await bench.step()
        live = sum(1 << idx for idx in bench.model.age_order())
        got = bench.obs["issue_hold"]
        if expected is not None:
            first, age = expected
            if got & expected_live != first | age:
                bench.fail(f"issue hold {got & expected_live:#x}, expected {first | age:#x} "
                           f"(age rule {age:#x})")
            seen["age_held"] += int(age != 0)
            seen["store_held"] += int((first & ~allocated_mask) != 0)
            if issued_before and (previous & expected_live & ~(first | age)):
                seen["released_by_issue"] += 1
            if previous & ~previous_issued & expected_live & ~(first | age):
                seen["released_before_issue"] += 1
        # Loads allocated by this cycle and not yet issued, oldest first
        waiting = [idx for idx in bench.model.age_order() if idx not in bench.issued]
        allocated = [idx for idx, _ in bench.last_alloc]
        expected = issue_hold_expected(bench, bench.obs["free"], waiting, allocated, sq_head, sq_ready)
        expected_live = live
        previous = got
        previous_issued = sum(1 << idx for idx in bench.issued)
        allocated_mask = sum(1 << idx for idx in allocated)
        issued_before = any(bench.inp.issue_valid)
        seen["rule_on"] += int(bench.obs["free"] <= AGE_FREE)
    await drain(bench)
    dut._log.info("%s age hold %s", BUILD, seen)
    if not PREV_RULE:
        del seen["store_held"]
    for name, count in seen.items():
        if count == 0:
            bench.fail(f"no cycle with {name}")


BARRIER_EVENTS = ["hold_on_barrier", "barrier_done", "slot_grant", "slot_refused_after_grant",
                  "lr_retire_ignored", "retire"]


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_barriers_and_slot(dut):
    # With flushes, and without them so that loads asleep behind a barrier
    # live long enough to see it complete
    events = BARRIER_EVENTS + (["replay_behind_slot"] if CFG.pipes > 1 else [])
    knobs = Knobs(barrier=0.05, barrier_done=0.5, barrier_lag=1, slot=0.05, flush=0.01,
                  issue_young=0.5)
    await random_run(dut, 61, 3000, knobs, events + ["flush_removes"])

    # A load allocated while a barrier sits in the SQ's flops is held from the
    # next cycle and never reaches E2 behind it. Only a load allocated with a
    # barrier that no older one precedes, and issued in the two cycles before
    # its hold bit rises, sleeps there. Barrier groups are therefore sent
    # whenever no barrier is pending, and stores drain and loads complete fast
    # enough that such idle spells recur.
    knobs = Knobs(barrier=0.02, barrier_group=1.0, barrier_done=0.5, slot=0.3, slot_again=0.5,
                  flush=0, issue=0.9, issue_young=0.5, sq_drain=0.8, store_lane=0.15, done=8,
                  alloc=0.4)
    await random_run(dut, 62, 3000, knobs, events + ["barrier_sleep", f"wake_{WAIT_BARRIER}"])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_random_replay_heavy(dut):
    knobs = Knobs(replay=8, sleep=8, done=2, tlb_refill=0.2, miss_ready=0.4)
    await random_run(dut, 41, 3000, knobs, ["two_picks"] if CFG.pipes > 1 else ["retire"])



# EARLY REQUEST OF A PAGE REPLAY
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_early_request_on_page_replay(dut):
    """The oldest load that replays past a store on another page asks once for
    its line in the cycle its replay leaves and ignores the answer. The miss
    of its replay then asks as usual. A younger load's page replay asks for
    nothing."""
    bench = await start(dut, 1212, quiet_knobs())
    done = dict(outcome=LD_DONE)
    ppn, va = address(0x913, 0x3F)
    line = (ppn << 6) | ((va >> 6) & 0x3F)
    page_replay = dict(outcome=LD_REPLAY, wait=WAIT_SQ_DRAIN, wait_sq_ptr=bench.sq_ptr(1), ppn=ppn, va=va,
                       size=3, mask=0xFF, translated=1)
    miss = dict(outcome=LD_SLEEP, wait=WAIT_MISS, ppn=ppn, va=va, size=3, mask=0xFF, translated=1)

    # The request leaves with the replay, flagged oldest
    load, = await alloc(bench, ["store", "store", "load"])
    await issue(bench, load, [page_replay, miss, done])
    await expect_request(bench, load, 2)
    if not replayed(bench, load):
        bench.fail("the early request did not leave with the page replay")
    if (bench.obs["miss_line"], bench.obs["miss_oldest"]) != (line, 1):
        bench.fail(f"early request {bench.obs} does not name the line as the oldest")
    bench.answer_plan[load] = (MISS_PRESENT, 0)
    bench.pending["miss_ready"] = 1
    await bench.step()

    # The replay's update comes two cycles after the early request, and its miss asks two later
    await expect_request(bench, load, 3)
    bench.answer_plan[load] = (MISS_PRESENT, 0)
    bench.pending["miss_ready"] = 1
    await bench.step()
    await bench.run_until(lambda: bench.state(load) == "completed", 12, "the load's completion")

    # A younger load's page replay waits behind an older sleeper without asking
    older_load, younger = await alloc(bench, ["store", "store", "load", "load"])
    await issue(bench, older_load, [dict(outcome=LD_SLEEP, wait=WAIT_STD,
                                         wait_sq_ptr=bench.sq_ptr(1)), done])
    await issue(bench, younger, [dict(page_replay, wait_sq_ptr=bench.sq_ptr(1)), done])
    for _ in range(6):
        await bench.step()
        if bench.obs["miss_valid"]:
            bench.fail("a page replay of a load that is not the oldest asked for its line")
    bench.sq_valid[1] = 1
    await expect_replay(bench, older_load, 3)
    require_events(bench, ["early_request", "page_replay", "answer_ignored"])
    await drain(bench)
