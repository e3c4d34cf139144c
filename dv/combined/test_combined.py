import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "common"))

import runner  # noqa: E402

WRAPPER = ["dv/combined/mfl_lsu_tlb.sv"]


def sources(build):
    """The translation block's list followed by the LSU's, each file once."""
    seen = []
    for block in ("tlb", "lsu"):
        for path in runner.filelist(build, block)[0]:
            if path not in seen:
                seen.append(path)
    return seen


@pytest.mark.parametrize("build", runner.BUILDS)
@pytest.mark.parametrize("module", ["test_combined_bare", "test_combined_paged"])
def test_combined(module, build):
    runner.run("combined", "mfl_lsu_tlb", module, HERE, build=build, sources=sources(build),
               testbench=WRAPPER)
