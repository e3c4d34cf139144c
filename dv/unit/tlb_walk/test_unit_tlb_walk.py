"""Pytest entry for the walker unit testbench, one run per build."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

SOURCES = [
    "rtl/mfl_tlb_pkg.sv",
    "rtl/mfl_tlb_pmp.sv",
    "rtl/mfl_tlb_walk_cache.sv",
    "rtl/mfl_tlb_walk_gtlb.sv",
    "rtl/mfl_tlb_walk_split.sv",
    "rtl/mfl_tlb_walk.sv",
]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_walk(build):
    runner.run("tlb_walk", "mfl_tlb_walk", "test_tlb_walk", HERE, build=build, sources=SOURCES)
