import os
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env import AddressPool, Knobs, LsuEnv, MemOp, random_mix  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_S = 600

# CI runs the fixed seeds. A non-zero offset moves every seed, for soak runs.
SEED_OFFSET = int(os.environ.get("MFL_SEED_OFFSET", "0"))

# The second agent probes and writes the lines of every random test, and a
# probe waits on B in the first cycle after each reset.
PROBES = {"probe_rate": 0.02, "probe_after_reset_rate": 1.0}


def describe(env):
    counters = env.counters
    return (f"{counters.cycles} cycles, {counters.loads_completed} loads and "
            f"{counters.stores_completed} stores completed, {counters.order_flushes} ordering flushes, "
            f"{counters.flushes_injected} injected flushes, {counters.wrong_paths} wrong paths, "
            f"{counters.exceptions} exceptions, {counters.replays} replays, "
            f"{counters.tlb_misses} DTLB misses, {counters.l2_reads} reads, "
            f"{counters.l2_upgrades} upgrades, {counters.l2_writebacks} writebacks; second agent "
            f"{env.l2.stats}")


async def mixed_run(dut, seed, knobs, count, pool_options=None, stream_options=None):
    seed += SEED_OFFSET
    rng = random.Random(seed)
    pool = AddressPool.small(rng, **(pool_options or {}))
    env = LsuEnv(dut, BUILD, seed, knobs, pages=pool.pages, log=dut._log)
    await env.start()
    ops = random_mix(rng, count, pool, **(stream_options or {}))
    results = await env.run(ops)
    lines = await env.check_memory()
    assert all(result.done for result in results)
    dut._log.info("%s; %d lines compared", describe(env), lines)
    return env, results


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def plain_mix(dut):
    """Loads and stores of every size and alignment over eight lines, no injected events."""
    await mixed_run(dut, 101, Knobs(**PROBES), 3000)


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def dense_aliasing(dut):
    """Two lines only, back-to-back issue and late store data, so loads meet stores in every stage."""
    knobs = Knobs(issue_delay=(1, 2), std_delay=(1, 16), oldest_first_rate=0.2, retire_rate=0.6, **PROBES)
    await mixed_run(dut, 102, knobs, 3000, pool_options={"lines": 2},
                    stream_options={"load_rate": 0.5, "dep_rate": 0.2, "data_dep_rate": 0.15})


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def full_queues(dut):
    """Slow retire and late store data, so the LQ and SQ fill and allocation waits on the free counts."""
    knobs = Knobs(alloc_rate=1.0, retire_rate=0.15, std_delay=(1, 40), issue_delay=(1, 12), **PROBES)
    await mixed_run(dut, 109, knobs, 2500, pool_options={"lines": 6},
                    stream_options={"load_rate": 0.45})


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def set_conflicts_with_l2_backpressure(dut):
    """Twelve lines on each of two sets, so dirty lines are evicted in mid-traffic, with random
    ready on channels A and C, slow grants with gaps between beats, and mostly Shared grants."""
    knobs = Knobs(l2a_ready_rate=0.35, l2c_ready_rate=0.35, l2_beat_gap_rate=0.6,
                  l2_latency=(4, 60), l2_wback_latency=(1, 30), l2_exclusive_rate=0.25, **PROBES)
    await mixed_run(dut, 103, knobs, 2500, pool_options={"lines": 24, "sets": 2, "pages": 12})


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def dtlb_misses_and_faults(dut):
    """DTLB misses with refills, remapped pages with a synonym, page and access faults, misaligned ops."""
    knobs = Knobs(tlb_miss_rate=0.15, tlb_walk=(0, 24), tlb_spurious_refill_rate=0.02, **PROBES)
    await mixed_run(dut, 104, knobs, 2500,
                    pool_options={"remap": True, "synonym": True, "faults": True},
                    stream_options={"misalign_rate": 0.03, "fault_rate": 0.04})


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def partial_flushes(dut):
    """Partial flushes at random ids and mispredicted paths, with allocation and issue in flush
    cycles and the whole ROB of 256 ids in use."""
    knobs = Knobs(flush_rate=0.03, wrong_path_rate=0.04, alloc_in_flush_rate=0.7,
                  issue_in_flush_rate=0.7, order_flush_delay=(0, 4), rob_window=256, **PROBES)
    await mixed_run(dut, 105, knobs, 3000)


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def everything_at_once(dut):
    """All of the above together, with gaps in the ROB ids so that they wrap often."""
    knobs = Knobs(flush_rate=0.02, wrong_path_rate=0.02, tlb_miss_rate=0.05,
                  l2a_ready_rate=0.6, l2c_ready_rate=0.6, l2_beat_gap_rate=0.4, rob_gap=(0, 3), **PROBES)
    await mixed_run(dut, 106, knobs, 3000,
                    pool_options={"lines": 30, "sets": 3, "pages": 10, "remap": True, "faults": True},
                    stream_options={"misalign_rate": 0.01, "fault_rate": 0.02})


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def reset_mid_traffic(dut):
    """Reset at three points of a busy stream, each followed by a new stream from the first cycle."""
    seed = 107 + SEED_OFFSET
    rng = random.Random(seed)
    pool = AddressPool.small(rng, lines=10)
    knobs = Knobs(alloc_rate=1.0, flush_rate=0.01, l2a_ready_rate=0.7, l2c_ready_rate=0.7,
                  tlb_miss_rate=0.05, **PROBES)
    env = LsuEnv(dut, BUILD, seed, knobs, pages=pool.pages, log=dut._log)
    await env.start()
    for stop in (150, 37, 400, 2, 900):
        knobs.flush_rate = 0.01
        await env.run(random_mix(rng, 600, pool), stop_after=stop)
        await env.reset(rng.randint(1, 6))
        # No injected flush, which would drop the first group
        knobs.flush_rate = 0.0
        first = env.cycle
        results = await env.run(random_mix(rng, 200, pool))
        assert results[0].alloc == first, "the new stream was not allocated in the first cycle after reset"
    await env.check_memory()
    dut._log.info(describe(env))


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def access_in_first_cycle(dut):
    """A store and a load to one address, allocated in the first cycle after reset and issued in the second."""
    seed = 108 + SEED_OFFSET
    rng = random.Random(seed)
    knobs = Knobs(alloc_rate=1.0, issue_rate=1.0, oldest_first_rate=1.0, issue_delay=(1, 1), std_delay=(1, 1),
                  **PROBES)
    env = LsuEnv(dut, BUILD, seed, knobs, log=dut._log)
    await env.start()
    for _ in range(3):
        first = env.cycle
        address = 0x8000_0000 + 8 * rng.randrange(512)
        ops = [MemOp("load", address, 3), MemOp("store", address, 3, data=rng.getrandbits(64)),
               MemOp("load", address, 3)]
        results = await env.run(ops)
        assert results[0].alloc == first and results[0].issue == first + 1
        assert results[0].wakeups[0] == first + 4
        await env.reset(2)
    await env.idle(4)
