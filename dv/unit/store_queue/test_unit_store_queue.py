"""Pytest entry for the store queue unit testbench, one run per build."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

PARAMETERS = {
    "large": {"LOAD_PIPES": 2, "LQ_ENTRIES": 64, "SQ_ENTRIES": 48, "ROB_ID_W": 9, "PREG_W": 8},
    "small": {"LOAD_PIPES": 1, "LQ_ENTRIES": 16, "SQ_ENTRIES": 12, "ROB_ID_W": 9, "PREG_W": 8},
}
SOURCES = ["rtl/mfl_pkg.sv", "rtl/mfl_store_forward.sv", "rtl/mfl_store_queue.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_store_queue(build):
    runner.run(
        "store_queue",
        "mfl_store_queue",
        "test_store_queue",
        HERE,
        build=build,
        sources=SOURCES,
        parameters=PARAMETERS[build],
        extra_env={"SQ_PARAMETERS": json.dumps(PARAMETERS[build])},
    )
