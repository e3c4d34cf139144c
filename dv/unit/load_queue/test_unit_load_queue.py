"""Pytest entry: the load queue unit tests in both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

SOURCES = ["rtl/mfl_pkg.sv", "rtl/mfl_lq_age_pick.sv", "rtl/mfl_lq_hold.sv", "rtl/mfl_lq_miss.sv",
           "rtl/mfl_lq_order.sv",
           "rtl/mfl_load_queue.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_load_queue(build):
    runner.run("load_queue", "mfl_load_queue", "test_load_queue", HERE, build=build,
               sources=SOURCES)
