"""Pytest entry for the sequencer unit testbench, one run per build."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

PARAMETERS = {
    "large": {"MSHRS": 16, "ROB_ID_W": 9, "PREG_W": 8},
    "small": {"MSHRS": 4, "ROB_ID_W": 9, "PREG_W": 8},
}
SOURCES = ["rtl/mfl_pkg.sv", "rtl/mfl_atomic.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_atomic(build):
    runner.run(
        "atomic",
        "mfl_atomic",
        "test_atomic",
        HERE,
        build=build,
        sources=SOURCES,
        parameters=PARAMETERS[build],
        extra_env={"SEQ_PARAMETERS": json.dumps(PARAMETERS[build])},
    )
