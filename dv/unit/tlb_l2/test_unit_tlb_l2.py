"""Pytest entry for the L2 TLB unit testbench, one run per build."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

# Ports, sets, superpage entries and walks of each build.
PARAMETERS = {
    "large": {"PORTS": 4, "SETS": 256, "WAYS": 4, "SUPER_ENTRIES": 32, "WALKS": 4},
    "small": {"PORTS": 3, "SETS": 128, "WAYS": 4, "SUPER_ENTRIES": 16, "WALKS": 2},
}
SOURCES = ["rtl/mfl_tlb_pkg.sv", "rtl/mfl_ram_1rw.sv", "rtl/mfl_tlb_l2_table.sv", "rtl/mfl_tlb_l2.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_l2(build):
    runner.run(
        "tlb_l2",
        "mfl_tlb_l2",
        "test_tlb_l2",
        HERE,
        build=build,
        sources=SOURCES,
        parameters=PARAMETERS[build],
        block="tlb",
        extra_env={"TLB_L2_PARAMETERS": json.dumps(PARAMETERS[build])},
    )
