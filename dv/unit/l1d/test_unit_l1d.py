"""Pytest entry for the L1 data cache unit testbench, both builds."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

SOURCES = [
    "rtl/mfl_pkg.sv",
    "rtl/mfl_ram_1r1w.sv",
    "rtl/mfl_amo_alu.sv",
    "rtl/mfl_l1d_arrays.sv",
    "rtl/mfl_mshr.sv",
    "rtl/mfl_l1d_state.sv",
    "rtl/mfl_l1d_decide.sv",
    "rtl/mfl_l1d_probe.sv",
    "rtl/mfl_l1d_ack.sv",
    "rtl/mfl_l1d_atom.sv",
    "rtl/mfl_l1d_ctrl.sv",
    "rtl/mfl_l1d.sv",
]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_l1d(build):
    runner.run(
        name="l1d",
        toplevel="mfl_l1d",
        test_module="test_l1d",
        test_dir=HERE,
        build=build,
        sources=SOURCES,
    )
