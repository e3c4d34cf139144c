"""Pytest entry for the allocation lane testbench, one run per build."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

PARAMETERS = {
    "large": {"LQ_ENTRIES": 64, "SQ_ENTRIES": 48, "ROB_ID_W": 9},
    "small": {"LQ_ENTRIES": 16, "SQ_ENTRIES": 12, "ROB_ID_W": 9},
}
SOURCES = ["rtl/mfl_pkg.sv", "rtl/mfl_alloc.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_alloc(build):
    runner.run(
        "alloc",
        "mfl_alloc",
        "test_alloc",
        HERE,
        build=build,
        sources=SOURCES,
        parameters=PARAMETERS[build],
        extra_env={"ALLOC_PARAMETERS": json.dumps(PARAMETERS[build])},
    )
