"""Pytest entry for the store buffer unit testbench, one run per build."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

PARAMETERS = {
    "large": {"LOAD_PIPES": 2, "CSB_ENTRIES": 8, "MSHRS": 16},
    "small": {"LOAD_PIPES": 1, "CSB_ENTRIES": 8, "MSHRS": 4},
}
SOURCES = ["rtl/mfl_pkg.sv", "rtl/mfl_store_buffer.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_store_buffer(build):
    runner.run(
        "store_buffer",
        "mfl_store_buffer",
        "test_store_buffer",
        HERE,
        build=build,
        sources=SOURCES,
        parameters=PARAMETERS[build],
        extra_env={"CSB_PARAMETERS": json.dumps(PARAMETERS[build])},
    )
