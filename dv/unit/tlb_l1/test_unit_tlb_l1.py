"""Pytest entry for the L1 TLB unit testbench, data and fetch ports of each build."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

ENTRIES = {"large": 32, "small": 16}
SOURCES = ["rtl/mfl_tlb_pkg.sv", "rtl/mfl_tlb_l1.sv"]


@pytest.mark.parametrize("fetch", [0, 1], ids=["data", "fetch"])
@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_l1(build, fetch):
    parameters = {"ENTRIES": ENTRIES[build], "FETCH": fetch}
    runner.run(
        f"tlb_l1_{'fetch' if fetch else 'data'}",
        "mfl_tlb_l1",
        "test_tlb_l1",
        HERE,
        build=build,
        sources=SOURCES,
        parameters=parameters,
        extra_env={"TLB_L1_PARAMETERS": json.dumps(parameters)},
    )
