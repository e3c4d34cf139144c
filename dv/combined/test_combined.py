import re
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "common"))

import runner  # noqa: E402

WRAPPER = ["dv/combined/mfl_lsu_tlb.sv"]
MODULES = ("test_combined_bare", "test_combined_paged")

# Tests that fail on the current RTL, each with its reason. They run on their
# own and must still fail, so that a fixed one leaves this list.
KNOWN_ISSUES = {}


def sources(build):
    """The translation block's list followed by the LSU's, each file once."""
    seen = []
    for block in ("tlb", "lsu"):
        for path in runner.filelist(build, block)[0]:
            if path not in seen:
                seen.append(path)
    return seen


def run(module, build, testcase=None, skip=()):
    runner.run("combined", "mfl_lsu_tlb", module, HERE, build=build, sources=sources(build),
               testbench=WRAPPER, testcase=testcase, extra_env={"MFL_COMBINED_SKIP": ",".join(skip)})


def known(module, build):
    return [name for (where, name, which) in KNOWN_ISSUES if where == module and which == build]


@pytest.mark.parametrize("build", runner.BUILDS)
@pytest.mark.parametrize("module", MODULES)
def test_combined(module, build):
    run(module, build, skip=known(module, build))


@pytest.mark.parametrize("module, name, build", [
    pytest.param(module, name, build, marks=pytest.mark.xfail(reason=reason, strict=True))
    for (module, name, build), reason in sorted(KNOWN_ISSUES.items())])
def test_combined_known_issue(module, name, build):
    run(module, build, testcase=name)


def test_known_issues_name_real_tests():
    for module, name, build in KNOWN_ISSUES:
        text = (HERE / f"{module}.py").read_text()
        assert re.search(rf"^@case\nasync def {name}\(dut\)", text, re.M), f"{module}.{name} is not a test"
        assert build in runner.BUILDS
