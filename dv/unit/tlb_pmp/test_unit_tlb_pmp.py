"""Pytest entry for the PMP page check testbench."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_tlb_pmp():
    runner.run("tlb_pmp", "mfl_tlb_pmp", "test_tlb_pmp", HERE, build="large",
               sources=["rtl/mfl_tlb_pkg.sv", "rtl/mfl_tlb_pmp.sv"])
