import sys
import time
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "common"))

import cocotb  # noqa: E402

from test_perf import (  # noqa: E402
    BUILD, FLUSHES_COUNTED_FROM, TIMEOUT_MS, TargetMissed, check_target, figure, loop_env, loop_misses, loop_run,
    loop_stream, loop_targets,
)

BODY_SEEDS = tuple(range(40, 48))

# Bodies of the 1,024-op loop under either order of the load ports
SCHEDULER_SEEDS = tuple(range(40, 50))
MORE_SCHEDULER_SEEDS = tuple(range(50, 60))

# Share of the load ports' picks that take the oldest ready load
OLDEST_FIRST = {"oldest": 1.0, "half": 0.5, "random": 0.0}

# PC base of each run, in strides after the 12 that the other loop tests use
PC_BASE = 0x100_0000
PC_STRIDE = 0x2_5000
PC_GROUPS = {("oldest", 1024): 12, ("random", 64): 20, ("random", 256): 28, ("random", 1024): 36,
             ("half", 1024): 46, ("half", 1024, "more"): 56, ("random", 1024, "more"): 66}

# KNOWN ISSUES
# Targets this release misses, listed in the README. A listed test must still
# miss its target, because a pass is reported as an error.
KNOWN_ISSUES = {}


def known_issue(name):
    return (TargetMissed,) if (name, BUILD) in KNOWN_ISSUES else ()


# PYTEST ENTRY

TESTS = ("throughput_loop_bodies_1024", "throughput_loop_random_pick_64", "throughput_loop_random_pick_256",
         "throughput_loop_random_pick_1024", "throughput_loop_half_oldest_1024",
         "throughput_loop_random_pick_1024_more", "throughput_loop_half_oldest_1024_more")


@pytest.mark.parametrize("build", ("large", "small"))
@pytest.mark.parametrize("test", TESTS)
def test_perf_loops(build, test):
    import runner
    runner.run("top_perf_loops", "mfl_lsu", "test_top_perf_loops", HERE, build=build, testcase=test)


# LOOPS OF SEVERAL BODIES

async def loop_bodies(dut, name, body, pick, seeds=BODY_SEEDS, group=None):
    """Both throughput targets and the ordering-flush target on the loop of each body seed.

    Each seed draws the first 10,000 ops of a loop of `body` ops, two loads
    to a store, in which a fifth of the loads read one of the last four
    stores before them in the body. PCs are fixed by position and every
    line is warm. The core stub allocates four micro-ops a cycle, sending a
    store's STD at the start of the next group when its STA falls in lane
    3, and retires four a cycle. Loads and STDs are ready in the cycle
    after allocation and STAs two cycles after it. Every port takes its
    oldest ready micro-op, except that with `pick` "random" the load ports
    take any ready load (a load that is held is never ready), and with
    "half" each load port takes the oldest ready load half the time and any
    ready load otherwise. Throughput counts from the first op and ordering
    flushes from op 1,000. Every body is checked against every target.
    """
    env, recorder = await loop_env(dut, body, OLDEST_FIRST[pick])
    missed = []
    rows = []
    started = time.monotonic()

    for run, seed in enumerate(seeds):
        # Every run has PCs of its own, with another SSIT index order, so
        # that training left from an earlier run cannot match its pairs.
        key = (pick, body) if group is None else (pick, body, group)
        pc_base = PC_BASE + PC_STRIDE * (PC_GROUPS[key] + run)
        ops = loop_stream(seed, body, pc_base)
        clock = time.monotonic()
        load_rate, store_rate, rate = await loop_run(dut, env, recorder, name, seed, ops, body,
                                                     f"with {pick} picks")
        short = loop_misses(load_rate, store_rate, rate)
        if short:
            missed.append(f"seed {seed}: {short}")
        rows.append(f"seed {seed}: {load_rate:.3f} loads and {store_rate:.3f} stores a cycle, {rate:.3f} ordering "
                    f"flushes per 1,000 loads from op {FLUSHES_COUNTED_FROM:,}, {time.monotonic() - clock:.0f} s"
                    + (", missed" if short else ""))

    for row in rows:
        figure(dut, name, row)
    figure(dut, name, f"{len(missed)} of {len(seeds)} bodies below {loop_targets()}, "
                      f"{time.monotonic() - started:.1f} s wall time")
    check_target(not missed, "; ".join(missed))


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms", expect_error=known_issue("throughput_loop_bodies_1024"))
async def throughput_loop_bodies_1024(dut):
    """The 1,024-op loop with oldest-first picks on eight more bodies."""
    await loop_bodies(dut, "throughput_loop_bodies_1024", 1024, "oldest")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_random_pick_64"))
async def throughput_loop_random_pick_64(dut):
    """The 64-op loop with random picks."""
    await loop_bodies(dut, "throughput_loop_random_pick_64", 64, "random")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_random_pick_256"))
async def throughput_loop_random_pick_256(dut):
    """The 256-op loop with random picks."""
    await loop_bodies(dut, "throughput_loop_random_pick_256", 256, "random")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_random_pick_1024"))
async def throughput_loop_random_pick_1024(dut):
    """The 1,024-op loop with random picks, ten bodies."""
    await loop_bodies(dut, "throughput_loop_random_pick_1024", 1024, "random", SCHEDULER_SEEDS)


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_half_oldest_1024"))
async def throughput_loop_half_oldest_1024(dut):
    """The 1,024-op loop with each load port taking the oldest ready load half the time, ten bodies."""
    await loop_bodies(dut, "throughput_loop_half_oldest_1024", 1024, "half", SCHEDULER_SEEDS)


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_random_pick_1024_more"))
async def throughput_loop_random_pick_1024_more(dut):
    """The 1,024-op loop with random picks, ten more bodies."""
    await loop_bodies(dut, "throughput_loop_random_pick_1024_more", 1024, "random", MORE_SCHEDULER_SEEDS, "more")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_half_oldest_1024_more"))
async def throughput_loop_half_oldest_1024_more(dut):
    """The 1,024-op loop with the load ports taking the oldest ready load half the time, ten more bodies."""
    await loop_bodies(dut, "throughput_loop_half_oldest_1024_more", 1024, "half", MORE_SCHEDULER_SEEDS, "more")
