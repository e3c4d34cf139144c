import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "common"))

import runner  # noqa: E402

WRAPPER = ["dv/tlb/mfl_tlb_cluster.sv"]


@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_one_node(build):
    runner.run("tlb", "mfl_tlb_cluster", "test_tlb", HERE, build=build, parameters={"NODES": 1},
               block="tlb", testbench=WRAPPER)


@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_four_nodes(build):
    runner.run("tlb_ring", "mfl_tlb_cluster", "test_tlb_ring", HERE, build=build, parameters={"NODES": 4},
               block="tlb", testbench=WRAPPER)
