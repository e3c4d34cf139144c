import os
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from combined_env import CombinedEnv  # noqa: E402
from env import AddressPool, Knobs, random_mix  # noqa: E402
from page_tables import System  # noqa: E402
from tlb_model import PteMemory  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
TIMEOUT_S = 300


async def machine_run(dut, seed, knobs, count):
    rng = random.Random(seed)
    env = CombinedEnv(dut, BUILD, seed, knobs, System(PteMemory(), rng), log=dut._log)
    await env.start()
    pool = AddressPool.small(rng)
    pool.pages = env.pages
    results = await env.run_program(random_mix(rng, count, pool))
    assert all(result.done for result in results)
    lines = await env.check_memory()
    counters = env.counters
    dut._log.info("%d cycles, %d loads and %d stores completed, %d DTLB answers checked, %d lines compared",
                  counters.cycles, counters.loads_completed, counters.stores_completed, env.answers_checked,
                  lines)
    assert env.answers_checked > 0, "no DTLB answer was checked"


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def machine_mode_mix(dut):
    """Loads and stores in machine mode, where the translation block maps every page to itself."""
    await machine_run(dut, 201, Knobs(), 1000)


@cocotb.test(timeout_time=TIMEOUT_S, timeout_unit="sec")
async def machine_mode_probes(dut):
    """The same with the second agent probing and writing the lines."""
    await machine_run(dut, 202, Knobs(probe_rate=0.02, probe_after_reset_rate=1.0), 1000)
