import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "common"))

import runner  # noqa: E402


@pytest.mark.parametrize("build", runner.BUILDS)
def test_directed(build):
    runner.run("top_directed", "mfl_lsu", "test_directed", HERE, build=build)


@pytest.mark.parametrize("build", runner.BUILDS)
def test_perf(build):
    runner.run("top_directed", "mfl_lsu", "test_perf", HERE, build=build)


@pytest.mark.parametrize("build", runner.BUILDS)
def test_programs(build):
    runner.run("top_directed", "mfl_lsu", "test_programs", HERE, build=build)
