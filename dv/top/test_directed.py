import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env import MemOp, PageMap  # noqa: E402
from env.config import (  # noqa: E402
    CAUSE_LOAD_ACCESS, CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_PAGE, CAUSE_STORE_ACCESS,
    CAUSE_STORE_MISALIGNED, CAUSE_STORE_PAGE, EXT_SIGN, EXT_ZERO, LINE_BYTES, LOAD, PAGE_BYTES,
    STA, STD,
)
from scripted import EAGER, scripted_env  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_MS = 5

# PAGES
BASE = 0x8000_0000
REMAP_A, REMAP_B, SYNONYM_A = 0x9_0000, 0x9_0001, 0x9_0002
PAGE_FAULT, ACCESS_FAULT, BOTH_FAULTS = 0xA_0000, 0xA_0001, 0xA_0002
PPN_A, PPN_B = 0x12_3450, 0x23_4561


def page_map():
    pages = PageMap({REMAP_A: PPN_A, REMAP_B: PPN_B, SYNONYM_A: PPN_A},
                    page_faults=(PAGE_FAULT, BOTH_FAULTS), access_faults=(ACCESS_FAULT, BOTH_FAULTS))
    return pages


def line_at(set_index, tag, base=BASE):
    """A line of one L1 set, on its own page."""
    return base + tag * PAGE_BYTES + set_index * LINE_BYTES


def make(dut, seed, knobs=None):
    return scripted_env(dut, BUILD, seed, (knobs or EAGER).but(), pages=page_map(), log=dut._log)


def pipes(env):
    return range(env.cfg.load_pipes)


async def warm(env, lines):
    """Bring lines into the L1 with loads, then let the block go quiet."""
    env.core.clear_script()
    await env.run([MemOp("load", line, 3) for line in lines])
    await env.idle(8)


# DESIGN-REVIEW FINDING 1

# store offset and size, load offset, size and extension, STD issue counted from the STA
DISTANCE_SHAPES = {
    "covered": ((0, 3), (0, 3, EXT_ZERO), -2),
    "inside": ((0, 3), (5, 0, EXT_SIGN), -2),
    "partial": ((4, 2), (0, 3, EXT_ZERO), -2),
    "no_data": ((0, 3), (0, 3, EXT_ZERO), 6),
}


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def sta_load_distance(dut):
    """STA-to-load issue distance -3 to +3 on every load pipe, for overlapping bytes.

    A load whose address stage is in or after the STA's address write sees
    the store. An earlier one returns the old value and must be named by an
    ordering-flush request, so that it runs again. Either way the retired
    value is the program-order one.
    """
    env, core, recorder = make(dut, 11)
    await env.start()
    lines = [line_at(8 + k, 1) for k in range(len(DISTANCE_SHAPES))]
    await warm(env, lines)
    sta_at = 10
    for pipe in pipes(env):
        for (name, shape), line in zip(DISTANCE_SHAPES.items(), lines):
            (store_offset, store_size), (load_offset, load_size, ext), std_from_sta = shape
            for distance in range(-3, 4):
                data = (0x5A00_0000_0000_0000 | (pipe << 16) | (distance + 8) << 8 | len(name)) ^ 0x80
                ops = [MemOp("store", line + store_offset, store_size, data=data),
                       MemOp("load", line + load_offset, load_size, ext=ext)]
                core.clear_script()
                core.issue(0, STA, sta_at)
                core.issue(0, STD, max(0, sta_at + std_from_sta))
                core.issue(1, LOAD, sta_at + distance, pipe)
                results = await env.run(ops)
                where = f"{name}, pipe {pipe}, distance {distance:+d}"
                sta_cycle = core.scripted_issue[(0, STA)][0]
                load_cycle, load_pipe = core.scripted_issue[(1, LOAD)]
                assert (load_cycle - sta_cycle, load_pipe) == (distance, pipe), (
                    f"{where}: the load issued at STA {load_cycle - sta_cycle:+d} on pipe {load_pipe}")
                load = results[1]
                assert load.value == load.expect.value, f"{where}: retired {load.value:#x}"
                if distance >= 1:
                    assert load.attempts == 1, f"{where}: the load saw the store and was still flushed"
                else:
                    assert load.attempts == 2, (
                        f"{where}: the load ran before the store address was written and was "
                        f"flushed {load.attempts - 1} times, expected once")
                    requests = [c for c, _ in recorder.order_requests(sta_cycle)]
                    assert requests and requests[0] >= sta_cycle + 4, (
                        f"{where}: ordering-flush request at {requests[:1]}, before the STA completion "
                        f"at {sta_cycle + 4}")
                recorder.forget(env.cycle)


# DESIGN-REVIEW FINDING 2

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def drain_against_load(dut):
    """A committed store leaves the SQ, and its store-buffer entry is written to the L1, while a load reads it.

    The store retires at a fixed cycle and the load issues from 2 cycles
    before to 33 cycles after, so the SQ drain and the store-buffer write
    fall in every one of the load's stages E1 to E3. The load must return
    the store's bytes.
    """
    env, core, recorder = make(dut, 12)
    await env.start()
    retire_at = 8
    shapes = {
        "covered": ((0, 3), (0, 3)),
        "partial": ((4, 2), (0, 3)),
        "busy": ((0, 3), (0, 3)),
    }
    others = [line_at(40 + k, 2) for k in range(5)]
    lines = [line_at(16 + k, 2) for k in range(len(shapes))]
    await warm(env, lines + others)
    drains = []
    for pipe in pipes(env):
        for (name, ((store_offset, store_size), (load_offset, load_size))), line in zip(shapes.items(), lines):
            for delay in range(-2, 34):
                data = 0x0123_4567_0000_0000 | (pipe << 24) | ((delay + 2) << 8) | 0x81
                ops = []
                # Five other lines keep more than half the store buffer in use, so it writes at once
                if name == "busy":
                    ops += [MemOp("store", other, 3, data=delay) for other in others]
                ops += [MemOp("store", line + store_offset, store_size, data=data),
                        MemOp("load", line + load_offset, load_size)]
                store, load = len(ops) - 2, len(ops) - 1
                core.clear_script()
                core.issue(store, STA, 0)
                core.issue(store, STD, 0)
                core.hold(store, retire_at)
                core.issue(load, LOAD, retire_at + delay, pipe)
                start = env.cycle
                results = await env.run(ops)
                where = f"{name}, pipe {pipe}, load issued {delay:+d} from the store's retire"
                assert results[load].value == results[load].expect.value, where
                assert results[load].attempts == 1, f"{where}: ordering flush"
                committed = max(results[store].retire, results[store].std_retire)
                frees = [c for c in range(start + 1, env.cycle)
                         if recorder.obs[c].sq_free > recorder.obs[c - 1].sq_free and c > committed]
                if frees and name != "busy":
                    drains.append(frees[0] - committed)
                recorder.forget(env.cycle)
    dut._log.info("SQ free count rose %s cycles after the store committed", sorted(set(drains)))
    assert drains and max(drains) <= 12, "the store did not drain within the swept window"


# DESIGN-REVIEW FINDING 6

async def fill_set(env, set_index, ways, dirty, tag_base):
    lines = [line_at(set_index, tag_base + way) for way in range(ways)]
    await warm(env, lines)
    if dirty:
        env.core.clear_script()
        await env.run([MemOp("store", line + 8, 3, data=0xD1D1_0000 + k) for k, line in enumerate(lines)])
        await env.idle(64)
    return lines


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def fill_against_previous_occupant(dut):
    """A fill replaces a line while a load to that line reads the set, swept over their relative cycle.

    A first run finds the victim of the miss. Every sweep point then resets
    the block, rebuilds the same set and issues the load to the victim from
    4 cycles before the first GrantData beat to 10 after it, for a clean
    and a dirty victim. The load must miss or read the victim's own data.
    """
    env, core, recorder = make(dut, 13)
    await env.start()
    latency = env.knobs.l2_latency[0]
    set_index = 21
    ways = env.cfg.l1d_ways
    new = line_at(set_index, 60)
    for dirty in (False, True):
        # Learn the victim and the request cycle
        await env.reset()
        old = await fill_set(env, set_index, ways, dirty, 1)
        core.clear_script()
        core.issue(0, LOAD, 0)
        await env.run([MemOp("load", new, 3)])
        request = [c for c, _, addr in recorder.requests(core.t0) if addr == env.pages.translate(new) >> 6]
        assert request, "the miss sent no request"
        request_offset = request[0] - core.t0
        await env.idle(16)
        victim = None
        for line in old:
            mark = env.cycle
            core.clear_script()
            await env.run([MemOp("load", line, 3)])
            if any(addr == env.pages.translate(line) >> 6 for _, _, addr in recorder.requests(mark)):
                victim = line
                break
        assert victim is not None, "every old line still hit after the fill"
        dut._log.info("%s victim %#x, request at t0%+d", "dirty" if dirty else "clean", victim, request_offset)

        for delay in range(-4, 11):
            await env.reset()
            recorder.forget(env.cycle)
            await fill_set(env, set_index, ways, dirty, 1)
            core.clear_script()
            core.issue(0, LOAD, 0)
            core.issue(1, LOAD, request_offset + latency + delay - 1, 0)
            results = await env.run([MemOp("load", new, 3), MemOp("load", victim, 3)])
            where = f"{'dirty' if dirty else 'clean'} victim, load E1 {delay:+d} from the first beat"
            seen = [c for c, _, addr in recorder.requests(core.t0) if addr == env.pages.translate(new) >> 6]
            assert seen and seen[0] - core.t0 == request_offset, f"{where}: the miss request moved"
            assert results[1].value == results[1].expect.value, where
            assert results[0].value == results[0].expect.value, where
        await env.check_memory()


# SECOND REVIEW: FILL BEAT AND STORE ON ONE DATA RAM

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def fill_beat_against_store_write(dut):
    """Store-buffer writes to every way of one set while a GrantData fills another set.

    Every way of set s holds an Exclusive line, and each gets a store. A
    miss to an empty set s+1 takes one of those ways, so its fill beats and
    one of the store writes use one data RAM. The miss is swept over 45
    cycles against the stores. Read-back loads and the final memory compare
    must show every byte of both.
    """
    env, core, recorder = make(dut, 14)
    await env.start()
    ways = env.cfg.l1d_ways
    for delay in range(0, 45):
        await env.reset()
        recorder.forget(env.cycle)
        set_index = 2 * (delay % 30)
        lines = [line_at(set_index, 1 + way) for way in range(ways)]
        fill = line_at(set_index + 1, 40)
        await warm(env, lines)
        ops = [MemOp("store", line + 8 * (k % 8), 3, data=0x5700_0000_0000_0000 | (delay << 8) | k)
               for k, line in enumerate(lines)]
        ops.append(MemOp("load", fill + 24, 3))
        core.clear_script()
        for k in range(ways):
            core.issue(k, STA, k)
            core.issue(k, STD, k)
        core.issue(ways, LOAD, delay)
        await env.run(ops)
        await env.idle(40)
        core.clear_script()
        results = await env.run([MemOp("load", line + offset, 3)
                                 for line in lines + [fill] for offset in range(0, LINE_BYTES, 8)])
        bad = [r for r in results if r.value != r.expect.value]
        assert not bad, f"miss issued {delay} cycles after the first store: {len(bad)} read-back loads differ"
    await env.check_memory()


# CORNER CASES OF THE REQUIREMENTS

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def flush_with_store_resolve(dut):
    """A partial flush in the cycles around a store-address resolve that flags a violation.

    The load to the store's bytes runs two cycles before the STA, so the
    STA's search finds it. A flush from the load or from the store drops the
    violation, and one from a younger micro-op leaves it standing. The flush
    is swept from the STA's issue to its completion.
    """
    env, core, recorder = make(dut, 15)
    await env.start()
    line = line_at(30, 3)
    other = line_at(31, 3)
    await warm(env, [line, other])
    sta_at = 6
    # The request shows at the STA completion (offset 4), where the ROB flushes from the load anyway
    for target_name, target, last in (("load", (1, LOAD), 4), ("store", (0, STA), 4), ("younger", (2, LOAD), 3)):
        for offset in range(0, last + 1):
            ops = [MemOp("store", line, 3, data=0xF1F1_0000 + 16 * offset),
                   MemOp("load", line, 3),
                   MemOp("load", other, 3)]
            core.clear_script()
            core.issue(0, STD, 0)
            core.issue(0, STA, sta_at)
            core.issue(1, LOAD, sta_at - 2)
            core.issue(2, LOAD, sta_at - 1)
            core.flush(sta_at + offset, *target)
            results = await env.run(ops)
            where = f"flush from the {target_name} at STA {offset:+d}"
            assert core.flush_log, f"{where}: the flush was not sent"
            flush_cycle = core.flush_log[0][0]
            assert flush_cycle == core.t0 + sta_at + offset, where
            load = results[1]
            assert load.value == load.expect.value, where
            named = [c for c, _ in recorder.order_requests(flush_cycle + 1)]
            if target_name == "younger":
                assert load.attempts == 2, f"{where}: the violation was dropped"
            else:
                first_reissue = core.issues_of(1, LOAD, after=flush_cycle)[0]
                early = [c for c in named if c <= first_reissue + 2]
                assert not early, f"{where}: ordering-flush request at {early} for a removed micro-op"
            recorder.forget(env.cycle)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def std_during_sleep_decision(dut):
    """The STD of a covering store arrives in every cycle of the load's pass that decides to wait for it."""
    env, core, recorder = make(dut, 16)
    await env.start()
    line = line_at(33, 4)
    await warm(env, [line])
    load_at = 4
    for pipe in pipes(env):
        for delay in range(-1, 7):
            data = 0x0D0D_0000_0000_0000 | (pipe << 8) | (delay + 1)
            core.clear_script()
            core.issue(0, STA, 0)
            core.issue(0, STD, load_at + delay)
            core.issue(1, LOAD, load_at, pipe)
            results = await env.run([MemOp("store", line, 3, data=data), MemOp("load", line, 3)])
            where = f"pipe {pipe}, STD {delay:+d} from the load"
            assert results[1].value == data, f"{where}: returned {results[1].value:#x}"
            assert results[1].attempts == 1, where
            recorder.forget(env.cycle)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def std_during_replay(dut):
    """The STD arrives while the load replays after a DTLB refill and finds the store without data.

    The load reads through a second virtual page mapped to the store's
    physical page. Only that page misses in the DTLB, so the load sleeps for
    the refill, then replays and meets the store. The STD is swept from 3
    cycles before the refill to 8 after it.
    """
    walk = 6
    knobs = EAGER.but(tlb_miss_rate=1e-12, tlb_walk=(walk, walk), tlb_protect=100_000)
    env, core, recorder = make(dut, 17, knobs)
    await env.start()
    offset = 0x340
    for delay in range(-3, 9):
        await env.reset()
        recorder.forget(env.cycle)
        store_va = REMAP_A * PAGE_BYTES + offset
        load_va = SYNONYM_A * PAGE_BYTES + offset
        await warm(env, [store_va])
        data = 0x5E5E_0000_0000_0000 | (delay + 3)
        core.clear_script()
        core.issue(0, STA, 0)
        core.issue(1, LOAD, 3)
        refill = 3 + 2 + walk
        core.issue(0, STD, refill + delay)
        results = await env.run([MemOp("store", store_va, 3, data=data), MemOp("load", load_va, 3)])
        where = f"STD {delay:+d} from the refill"
        assert results[1].value == data, f"{where}: returned {results[1].value:#x}"
        assert len(results[1].wakeups) >= 2, f"{where}: the load did not replay"


# WAITS

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def partial_cover_waits_for_drain(dut):
    """A load partly covered by an older store waits until that store has left the SQ, then merges."""
    env, core, recorder = make(dut, 18)
    await env.start()
    line = line_at(35, 5)
    await warm(env, [line])
    for pipe in pipes(env):
        for store_offset, store_size in ((4, 2), (0, 0), (6, 1), (0, 2)):
            core.clear_script()
            core.issue(0, STA, 0)
            core.issue(0, STD, 0)
            core.issue(1, LOAD, 4, pipe)
            core.hold(0, 30)
            data = 0x8877_6655_4433_2211 ^ (pipe << 40) ^ store_offset
            results = await env.run([MemOp("store", line + store_offset, store_size, data=data),
                                     MemOp("load", line, 3)])
            store, load = results
            where = f"pipe {pipe}, store of {1 << store_size} bytes at {store_offset}"
            committed = max(store.retire, store.std_retire)
            assert load.value == load.expect.value, where
            assert load.data > committed, (
                f"{where}: data at {load.data}, before the store committed at {committed}")
            assert load.cancels, f"{where}: the first pass was not cancelled"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def covered_store_without_data(dut):
    """A load covered by a store whose STD comes later sleeps until the STD and then forwards."""
    env, core, recorder = make(dut, 19)
    await env.start()
    line = line_at(37, 5)
    await warm(env, [line])
    for pipe in pipes(env):
        for std_at in (6, 12, 30):
            for load_offset, load_size in ((0, 3), (2, 1)):
                data = 0x7700_0000_0000_00EE | (std_at << 16) | (load_offset << 32)
                core.clear_script()
                core.issue(0, STA, 0)
                core.issue(0, STD, std_at)
                core.issue(1, LOAD, 3, pipe)
                results = await env.run([MemOp("store", line, 3, data=data),
                                         MemOp("load", line + load_offset, load_size, ext=EXT_SIGN)])
                store, load = results
                where = f"pipe {pipe}, STD at {std_at}, load of {1 << load_size} bytes"
                assert load.value == load.expect.value, where
                assert load.data > store.std_issue, f"{where}: data at {load.data}, STD at {store.std_issue}"
                assert load.attempts == 1, where


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def page_number_mismatch(dut):
    """Equal page offsets on two virtual pages that map to different physical pages, and to one.

    The load through the other physical page must return memory and never
    be flushed for the store. The load through the synonym page must see
    the store like a load through the store's own page.
    """
    env, core, recorder = make(dut, 20)
    await env.start()
    offset = 0x5C8
    store_va = REMAP_A * PAGE_BYTES + offset
    other_va = REMAP_B * PAGE_BYTES + offset
    synonym_va = SYNONYM_A * PAGE_BYTES + offset
    await warm(env, [store_va, other_va])
    sta_at = 8
    for pipe in pipes(env):
        for distance in range(-2, 5):
            data = 0xA1A2_A3A4_0000_0000 | (pipe << 8) | (distance + 2)
            core.clear_script()
            core.issue(0, STA, sta_at)
            core.issue(0, STD, 0)
            core.issue(1, LOAD, sta_at + distance, pipe)
            results = await env.run([MemOp("store", store_va, 3, data=data), MemOp("load", other_va, 3)])
            where = f"different physical page, pipe {pipe}, distance {distance:+d}"
            assert results[1].value == results[1].expect.value != data, where
            assert results[1].attempts == 1, f"{where}: flushed for a store to another physical page"

            data ^= 0xFF00
            core.clear_script()
            core.issue(0, STA, sta_at)
            core.issue(0, STD, 0)
            core.issue(1, LOAD, sta_at + distance, pipe)
            results = await env.run([MemOp("store", store_va, 3, data=data), MemOp("load", synonym_va, 3)])
            where = f"synonym page, pipe {pipe}, distance {distance:+d}"
            assert results[1].value == data, f"{where}: returned {results[1].value:#x}"
            assert results[1].attempts == (1 if distance >= 1 else 2), where
    await env.check_memory()


# EXCEPTIONS

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def exceptions_with_tval(dut):
    """Misaligned, page-fault and access-fault loads and stores complete with their cause and VA."""
    env, core, recorder = make(dut, 21)
    await env.start()
    page = BASE + 0x40_0000
    cases = [
        (MemOp("load", page + 0x101, 1), CAUSE_LOAD_MISALIGNED),
        (MemOp("load", page + 0x106, 2), CAUSE_LOAD_MISALIGNED),
        (MemOp("load", page + 0x10C, 3), CAUSE_LOAD_MISALIGNED),
        (MemOp("load", PAGE_FAULT * PAGE_BYTES + 0x104, 3), CAUSE_LOAD_MISALIGNED),
        (MemOp("load", PAGE_FAULT * PAGE_BYTES + 0x108, 3), CAUSE_LOAD_PAGE),
        (MemOp("load", ACCESS_FAULT * PAGE_BYTES + 0x7F0, 1), CAUSE_LOAD_ACCESS),
        (MemOp("load", BOTH_FAULTS * PAGE_BYTES + 0x20, 2), CAUSE_LOAD_PAGE),
        (MemOp("store", page + 0x203, 1, data=1), CAUSE_STORE_MISALIGNED),
        (MemOp("store", page + 0x20A, 2, data=2), CAUSE_STORE_MISALIGNED),
        (MemOp("store", ACCESS_FAULT * PAGE_BYTES + 0x20C, 3, data=3), CAUSE_STORE_MISALIGNED),
        (MemOp("store", PAGE_FAULT * PAGE_BYTES + 0x210, 3, data=4), CAUSE_STORE_PAGE),
        (MemOp("store", ACCESS_FAULT * PAGE_BYTES + 0x218, 0, data=5), CAUSE_STORE_ACCESS),
        (MemOp("store", BOTH_FAULTS * PAGE_BYTES + 0x220, 2, data=6), CAUSE_STORE_PAGE),
    ]
    for pipe in pipes(env):
        for op, cause in cases:
            core.clear_script()
            core.issue(0, LOAD if op.is_load else STA, 0, pipe)
            results = await env.run([op])
            assert results[0].cause == cause, (
                f"{op.kind} at {op.addr:#x} of {op.nbytes} bytes took cause {results[0].cause}, expected {cause}")

    # A faulting store is never seen by a younger load and never reaches memory
    line = line_at(12, 9)
    await warm(env, [line])
    for distance in range(1, 5):
        core.clear_script()
        core.issue(0, STD, 0)
        core.issue(0, STA, 2)
        core.issue(1, LOAD, 2 + distance)
        results = await env.run([MemOp("store", line + 2, 2, data=0xBAD0_BAD0_BAD0_BAD0),
                                 MemOp("load", line, 3)])
        assert results[0].cause == CAUSE_STORE_MISALIGNED
        assert results[1].value == results[1].expect.value, f"load {distance} after the faulting STA"
    await env.check_memory()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def dtlb_miss_and_refill(dut):
    """Loads and STAs that miss in the DTLB sleep until a refill and run again.

    The walk takes 0 cycles (refill in the cycle of the miss answer) or 7.
    Two loads to two missing pages issued three cycles apart show a load
    that wakes on the other page's refill, misses again and sleeps again.
    """
    env, core, recorder = make(dut, 22, EAGER.but(tlb_miss_rate=1e-12, tlb_protect=100_000))
    await env.start()
    for walk in (0, 7):
        env.knobs.tlb_walk = (walk, walk)
        await env.reset()
        for pipe in pipes(env):
            base = BASE + (0x100 + 16 * pipe + walk) * PAGE_BYTES
            first, second, third = base, base + PAGE_BYTES, base + 2 * PAGE_BYTES
            ops = [MemOp("load", first + 0x48, 3),
                   MemOp("store", second + 0x50, 3, data=0x5107E_0000 + walk),
                   MemOp("load", third + 0x58, 2, ext=EXT_SIGN)]
            core.clear_script()
            core.issue(0, LOAD, 0, pipe)
            core.issue(1, STA, 1)
            core.issue(1, STD, 1)
            core.issue(2, LOAD, 3, pipe)
            misses = env.counters.tlb_misses
            results = await env.run(ops)
            for k in (0, 2):
                assert results[k].value == results[k].expect.value, f"walk {walk}, op {k}"
                assert results[k].attempts == 1, f"walk {walk}, op {k}: flushed"
                assert len(results[k].wakeups) >= 2, f"walk {walk}, op {k}: no replay after the miss"
            assert results[1].complete > results[1].issue + 4, f"walk {walk}: the STA did not wait for a refill"
            assert env.counters.tlb_misses - misses >= 3, f"walk {walk}: too few DTLB misses"
            dut._log.info("walk %d, pipe %d: load passes %s, DTLB misses %d", walk, pipe,
                          [len(results[k].wakeups) for k in (0, 2)], env.counters.tlb_misses - misses)
        await env.check_memory()


# RESET

async def run_until(env, ops, stop):
    """Run a program until `stop(env)` holds, whatever is in flight. False if it finished first."""
    env._prepare(ops)
    while not stop(env):
        if env.core.done():
            return False
        await env._cycle()
    return True


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def reset_in_flight(dut):
    """Reset between GrantData beats, inside a Writeback, with stores in the store buffer,
    with a load waiting for its STD and with an ordering-flush request pending.

    After each reset the next program is allocated in the first cycle, its
    loads must miss (the cache was cleared) and return the L2's data.
    """
    env, core, recorder = make(dut, 23)
    ways = env.cfg.l1d_ways
    line = line_at(45, 6)
    dirty = [line_at(44, 10 + k) for k in range(ways)]
    evicting = [line_at(44, 30 + k) for k in range(ways)]
    scenarios = {
        "between GrantData beats": (
            [], [MemOp("load", line_at(46, 6), 3)], {},
            lambda env: env.l2.sending is not None),
        "inside a Writeback": (
            [MemOp("store", address, 3, data=k) for k, address in enumerate(dirty)],
            [MemOp("load", address, 3) for address in evicting], {},
            lambda env: env.l2.c_first is not None),
        "stores in the store buffer": (
            [], [MemOp("store", line + 8 * k, 3, data=0xC5B0 + k) for k in range(3)],
            {(k, kind): 0 for k in range(3) for kind in (STA, STD)},
            lambda env: env.cycle >= core.t0 + 7),
        "load waiting for its STD": (
            [], [MemOp("store", line, 3, data=0x57D), MemOp("load", line, 3)],
            {(0, STA): 0, (1, LOAD): 3, (0, STD): 40},
            lambda env: env.cycle >= core.t0 + 9),
        "ordering-flush request pending": (
            [], [MemOp("store", line, 3, data=0x0DE5), MemOp("load", line, 3)],
            {(0, STA): 4, (0, STD): 0, (1, LOAD): 2},
            lambda env: env.core.order is not None),
    }
    await env.start()
    for name, (setup, program, script, stop) in scenarios.items():
        await env.reset()
        recorder.forget(env.cycle)
        await warm(env, [line])
        if setup:
            await env.run(setup)
            await env.idle(64)
        core.clear_script()
        for (index, kind), offset in script.items():
            core.issue(index, kind, offset)
        # The ROB waits with the ordering flush, so that the reset finds the request pending
        env.knobs.order_flush_delay = (50, 50)
        reached = await run_until(env, program, lambda env: core.t0 is not None and stop(env))
        env.knobs.order_flush_delay = (0, 0)
        assert reached, f"{name}: the program finished before the reset point"
        dut._log.info("reset %s at cycle %d", name, env.cycle)

        await env.reset(3)
        first = env.cycle
        recorder.forget(first)
        core.clear_script()
        probe = [MemOp("load", line, 3), MemOp("load", line + 8, 3), MemOp("store", line + 16, 3, data=0x1D),
                 MemOp("load", line + 16, 3)]
        results = await env.run(probe)
        assert results[0].alloc == first, f"{name}: nothing allocated in the first cycle after reset"
        assert results[0].issue == first + 1, f"{name}: the first load did not issue in the second cycle"
        requested = [addr for _, _, addr in recorder.requests(first)]
        assert env.pages.translate(line) >> 6 in requested, f"{name}: the line hit after reset"
        for result in results:
            if result.op.is_load:
                assert result.value == result.expect.value, name
        await env.check_memory()
