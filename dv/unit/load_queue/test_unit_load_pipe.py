"""Pytest entry: the load pipe tests in both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

SOURCES = ["rtl/mfl_pkg.sv", "rtl/mfl_load_pipe.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_load_pipe(build):
    runner.run("load_pipe", "mfl_load_pipe", "test_load_pipe", HERE, build=build,
               sources=SOURCES)
