"""Pytest entry for the store pipe unit testbench, one run per build."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

PARAMETERS = {
    "large": {"SQ_ENTRIES": 48, "LQ_ENTRIES": 64, "ROB_ID_W": 9, "PREG_W": 8},
    "small": {"SQ_ENTRIES": 12, "LQ_ENTRIES": 16, "ROB_ID_W": 9, "PREG_W": 8},
}
SOURCES = ["rtl/mfl_pkg.sv", "rtl/mfl_store_pipe.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_store_pipe(build):
    runner.run(
        "store_pipe",
        "mfl_store_pipe",
        "test_store_pipe",
        HERE,
        build=build,
        sources=SOURCES,
        parameters=PARAMETERS[build],
        extra_env={"PIPE_PARAMETERS": json.dumps(PARAMETERS[build])},
    )
