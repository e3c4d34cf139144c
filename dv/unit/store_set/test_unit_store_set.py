"""Pytest entry for the store-set predictor unit testbench, one run per build."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

# The clear period is shortened so that a test reaches it.
PARAMETERS = {
    "large": {"LQ_ENTRIES": 64, "SQ_ENTRIES": 48, "CLEAR_PERIOD_W": 7, "NEAR_PORTS": 2},
    "small": {"LQ_ENTRIES": 16, "SQ_ENTRIES": 12, "CLEAR_PERIOD_W": 7, "NEAR_PORTS": 1},
}
SOURCES = ["rtl/mfl_pkg.sv", "rtl/mfl_ram_1rw.sv", "rtl/mfl_store_set.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_store_set(build):
    runner.run(
        "store_set",
        "mfl_store_set",
        "test_store_set",
        HERE,
        build=build,
        sources=SOURCES,
        parameters=PARAMETERS[build],
        extra_env={"SS_PARAMETERS": json.dumps(PARAMETERS[build])},
    )
