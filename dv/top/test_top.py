import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "common"))

import runner  # noqa: E402


@pytest.mark.parametrize("build", runner.BUILDS)
def test_random(build):
    runner.run("top_env", "mfl_lsu", "test_random", HERE, build=build)
