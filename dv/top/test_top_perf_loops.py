import os
import random
import sys
import time
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "common"))

import cocotb  # noqa: E402

from env import MemOp  # noqa: E402
from env.config import LINE_BYTES, PAGE_BYTES  # noqa: E402
from scripted import EAGER  # noqa: E402
from test_perf import (  # noqa: E402
    BASE, BUILD, FLUSHES_COUNTED_FROM, LOOP_OPS, TIMEOUT_MS, TargetMissed, check_target, figure, loop_env,
    loop_misses, loop_run, loop_stream, loop_targets, make,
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

# Bodies of the loop with a store at every third op, by load scheduler
THIRD_STORE_BODIES = tuple(("half_oldest", seed) for seed in range(70, 80)) + \
    tuple(("random_pick", seed) for seed in range(80, 91))
BODY_SEED = int(os.environ.get("MFL_LOOP_SEED", "-1"))

# KNOWN ISSUES
# Targets this release misses, listed in the README. A listed test must still
# miss its target, because a pass is reported as an error.
KNOWN_ISSUES = {}


def known_issue(name, seed=None):
    key = (name, BUILD) if seed is None else (name, BUILD, seed)
    return (TargetMissed,) if key in KNOWN_ISSUES else ()


# PYTEST ENTRY

TESTS = ("throughput_loop_bodies_1024", "throughput_loop_random_pick_64", "throughput_loop_random_pick_256",
         "throughput_loop_random_pick_1024", "throughput_loop_half_oldest_1024",
         "throughput_loop_random_pick_1024_more", "throughput_loop_half_oldest_1024_more")


@pytest.mark.parametrize("build", ("large", "small"))
@pytest.mark.parametrize("test", TESTS)
def test_perf_loops(build, test):
    import runner
    runner.run("top_perf_loops", "mfl_lsu", "test_top_perf_loops", HERE, build=build, testcase=test)


# One simulation per body, because every body has the same PCs and reset
# need not clear the store-set predictor.
@pytest.mark.parametrize("build", ("large", "small"))
@pytest.mark.parametrize("pick, seed", THIRD_STORE_BODIES)
def test_perf_loop_third_stores(build, pick, seed):
    import runner
    runner.run(f"top_perf_loops_{pick}_{seed}", "mfl_lsu", "test_top_perf_loops", HERE, build=build,
               testcase=f"throughput_loop_third_stores_{pick}", extra_env={"MFL_LOOP_SEED": str(seed)})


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


# LOOP WITH A STORE AT EVERY THIRD OP

THIRD_STORE_BODY = 1024
THIRD_STORE_PC = 0x1_0000
THIRD_STORE_ALIAS = 0.2
THIRD_STORE_RECENT = 4
THIRD_STORE_IN_FLIGHT = 224
THIRD_STORE_STA_DELAY = 3  # cycles from allocation, two after loads and STDs
PAGE_LINES = PAGE_BYTES // LINE_BYTES
STORE_PAGE_LINES = [BASE + line * LINE_BYTES for line in range(PAGE_LINES)]
LOAD_PAGE_LINES = [BASE + page * PAGE_BYTES + line * LINE_BYTES for page in (1, 2, 3) for line in range(PAGE_LINES)]


def third_store_loop(rng, count=LOOP_OPS, body_ops=THIRD_STORE_BODY, pc_base=THIRD_STORE_PC):
    """The first `count` ops of a loop of a body drawn once, and the body's aliasing loads.

    Body op k is a store if k mod 3 is 2. A store writes doubleword 1 to 7 of
    a line of page 0, and a load with a store before it in the body reads,
    with probability 0.2, the address of one of the last four such stores.
    The remaining loads read a random doubleword of pages 1 to 3. Addresses
    and PCs repeat every iteration.
    """
    body = []
    stores = []
    aliasing = 0
    for k in range(body_ops):
        if k % 3 == 2:
            address = rng.choice(STORE_PAGE_LINES) + 8 * rng.randint(1, 7)
            stores.append(address)
            body.append(("store", address))
        elif stores and rng.random() < THIRD_STORE_ALIAS:
            aliasing += 1
            body.append(("load", rng.choice(stores[-THIRD_STORE_RECENT:])))
        else:
            body.append(("load", rng.choice(LOAD_PAGE_LINES) + 8 * rng.randrange(8)))

    ops = []
    for i in range(count):
        kind, address = body[i % body_ops]
        pc = pc_base + 4 * (i % body_ops)
        data = rng.getrandbits(64) if kind == "store" else 0
        ops.append(MemOp(kind, address, 3, data=data, pc=pc))
    return ops, aliasing


async def warm_four_pages(env):
    """Loads of every line of the four pages, a store to each line of page 0, then a FENCE."""
    env.core.clear_script()
    ops = [MemOp("load", line, 3) for line in STORE_PAGE_LINES + LOAD_PAGE_LINES]
    ops += [MemOp("store", line, 3, data=env.rng.getrandbits(64)) for line in STORE_PAGE_LINES]
    ops.append(MemOp("fence", 0, 3))
    await env.run(ops)
    await env.idle(16)


async def third_store_body(dut, name, pick):
    """Both throughput targets and the ordering-flush target on one body of the loop.

    The core stub allocates four micro-ops a cycle, sending a store's STD at
    the start of the next group when its STA falls in lane 3, keeps at most
    224 micro-ops in flight and retires four a cycle. Loads and STDs are
    ready in the cycle after allocation and STAs two cycles later. STAs
    and STDs issue oldest first. Each load port takes the oldest ready load
    that is not held at the rate that OLDEST_FIRST gives `pick`, and a random
    one otherwise.
    """
    if BODY_SEED < 0:
        raise RuntimeError(f"{name} needs MFL_LOOP_SEED, the seed of its body")
    knobs = EAGER.but(sta_delay=(THIRD_STORE_STA_DELAY, THIRD_STORE_STA_DELAY),
                      load_oldest_first_rate=OLDEST_FIRST[pick], rob_window=THIRD_STORE_IN_FLIGHT)
    env, core, recorder = make(dut, BODY_SEED, knobs, full_width=True)
    await env.start()

    ops, aliasing = third_store_loop(random.Random(BODY_SEED))
    body_loads = sum(op.is_load for op in ops[:THIRD_STORE_BODY])
    counts = {}
    clock = time.monotonic()
    load_rate, store_rate, rate = await loop_run(dut, env, recorder, name, BODY_SEED, ops, THIRD_STORE_BODY,
                                                 f"with {pick} picks", warm_up=warm_four_pages, counts=counts)

    short = loop_misses(load_rate, store_rate, rate)
    figure(dut, name, f"seed {BODY_SEED}: {load_rate:.3f} loads and {store_rate:.3f} stores a cycle, "
                      f"{aliasing} aliasing loads of the {body_loads}, {counts['flushes']} ordering flushes in all "
                      f"and {counts['late_flushes']} from op {FLUSHES_COUNTED_FROM:,} ({rate:.2f} per 1,000 "
                      f"loads), {time.monotonic() - clock:.1f} s" + (", missed" if short else ""))
    check_target(not short, f"seed {BODY_SEED}: {short}")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_third_stores_half_oldest", BODY_SEED))
async def throughput_loop_third_stores_half_oldest(dut):
    """The loop with a store at every third op, each load port taking the oldest ready load half the time."""
    await third_store_body(dut, "throughput_loop_third_stores_half_oldest", "half")


@cocotb.test(timeout_time=TIMEOUT_MS * 4, timeout_unit="ms",
             expect_error=known_issue("throughput_loop_third_stores_random_pick", BODY_SEED))
async def throughput_loop_third_stores_random_pick(dut):
    """The loop with a store at every third op, the load ports taking any ready load that is not held."""
    await third_store_body(dut, "throughput_loop_third_stores_random_pick", "random")
