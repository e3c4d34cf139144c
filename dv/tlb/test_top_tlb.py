import re
import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[0] / "common"))

import runner  # noqa: E402

WRAPPER = ["dv/tlb/mfl_tlb_cluster.sv"]
MODULES = {"test_tlb": 1, "test_tlb_ring": 4}

# Tests that fail on the current RTL, each with its reason and the failure it
# shows (a regular expression searched in the test's failure message, or None
# for any failure). They run on their own and must still fail that way, so
# that a fixed one leaves this list.
KNOWN_ISSUES = {
    ("test_tlb", "walk_overhead_native", "large"):
        ("refill pulse 5 cycles after the last PTE response, the plan states 3", None),
    ("test_tlb", "walk_overhead_nested", "large"):
        ("refill pulse 5 cycles after the last PTE response, the plan states 3", None),
    ("test_tlb", "walk_overhead_native", "small"):
        ("refill pulse 5 cycles after the last PTE response, the plan states 3", None),
    ("test_tlb", "walk_overhead_nested", "small"):
        ("refill pulse 5 cycles after the last PTE response, the plan states 3", None),
    ("test_tlb", "random_traffic", "large"):
        ("every access is answered, but fewer than 2,000 answers are checked in 6,000 cycles, because "
         "each faulting access walks and every fence drops every walk in flight",
         r"random_traffic: only \d+ answers checked"),
    ("test_tlb", "random_traffic", "small"):
        ("every access is answered, but fewer than 2,000 answers are checked in 6,000 cycles, because "
         "each faulting access walks and every fence drops every walk in flight",
         r"random_traffic: only \d+ answers checked"),
    ("test_tlb", "ring_reset_alone", "small"):
        ("a walk started before a change of SUM buffers its fault after the change cleared the "
         "buffer, so a later access takes a page fault that the new SUM does not give",
         r"ring_reset_alone seed 52 cycle 214 node 0: port 0 read va 0x55cc3000 \(page3\) regime 2: "
         r"seen page fault, model allows access fault, hit ppn 0x80022"),
    ("test_tlb", "fences_race_lookups_fills_and_walks", "small"):
        ("with two walks and fences and writes at 0.03 a cycle, a nested walk rarely ends between two "
         "fences, because every fence drops every walk in flight",
         r"fences_race_lookups_fills_and_walks seed 41 cycle \d+ node 0: port \d: \w+ va 0x[0-9a-f]+ "
         r"\(\w+\) unanswered for 3000 cycles"),
}


class KnownFailure(AssertionError):
    """A known issue that failed the way its entry expects."""


# Counterexamples of the fill pipeline and ring protocol models, each with the
# test that checks it. The fill pipeline's are L2 unit tests, because the stop,
# the walk results and FILL_RETRY are seen only at the L2's own ports.
L2_TESTS = HERE.parents[0] / "unit" / "tlb_l2" / "test_tlb_l2.py"
COUNTEREXAMPLES = {
    "l2_miss_during_fence_stop": "test_tlb_l2",
    "fence_against_walk_last_pte": "test_tlb_l2",
    "fence_against_l2_hit_in_flight": "test_tlb_l2",
    "second_port_merges_at_walk_result": "test_tlb_l2",
    "full_walk_table": "test_tlb_l2",
    "node_held_in_reset_during_broadcasts": "test_tlb_ring",
    "origin_reset_then_next_broadcast": "test_tlb_ring",
    "node_reset_with_sync_parked": "test_tlb_ring",
    "late_drain_against_earlier_translation": "test_tlb_ring",
    "origin_sweep_ends_after_sync_returns": "test_tlb_ring",
    "injection_under_through_traffic": "test_tlb_ring",
    "two_nodes_broadcast_with_drains": "test_tlb_ring",
    "every_node_broadcasts_at_once": "test_tlb_ring",
}

# Counterexamples that an existing test checks as one of its cases
CASES = {
    "origin_reset_then_next_broadcast": "origin_reset_mid_own_broadcast",
}


def cocotb_tests(module):
    if module == "test_tlb_l2":
        return re.findall(r"^@cocotb.test\(\)\nasync def (\w+)\(dut\)", L2_TESTS.read_text(), re.M)
    text = (HERE / f"{module}.py").read_text()
    return re.findall(r"^@test\nasync def (\w+)\(dut\)", text, re.M)


def known(module, build):
    return [name for (where, name, which) in KNOWN_ISSUES if where == module and which == build]


def run(module, build, testcase=None, skip=()):
    runner.run("tlb" if MODULES[module] == 1 else "tlb_ring", "mfl_tlb_cluster", module, HERE,
               build=build, parameters={"NODES": MODULES[module]}, block="tlb", testbench=WRAPPER,
               testcase=testcase, extra_env={"MFL_TLB_SKIP": ",".join(skip)})


@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_one_node(build):
    run("test_tlb", build, skip=known("test_tlb", build))


@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_four_nodes(build):
    run("test_tlb_ring", build, skip=known("test_tlb_ring", build))


def failure_messages(module, name, build):
    block = "tlb" if MODULES[module] == 1 else "tlb_ring"
    results = runner.BUILD_ROOT / block / build / f"{module}.{name}" / "results.xml"
    return [failure.get("message", "") for failure in ElementTree.parse(results).iter("failure")]


@pytest.mark.parametrize("module, name, build", [
    pytest.param(module, name, build,
                 marks=pytest.mark.xfail(reason=reason, strict=True, raises=KnownFailure))
    for (module, name, build), (reason, _) in sorted(KNOWN_ISSUES.items())])
def test_tlb_known_issue(module, name, build):
    pattern = KNOWN_ISSUES[(module, name, build)][1]
    # The cocotb runner exits when a test fails
    try:
        run(module, build, testcase=name)
    except (AssertionError, SystemExit) as error:
        messages = failure_messages(module, name, build) or [str(error)]
        if pattern is None or any(re.search(pattern, message) for message in messages):
            raise KnownFailure("; ".join(messages)) from error
        raise RuntimeError(f"{module}.{name} failed otherwise than its entry expects: "
                           f"{'; '.join(messages)}") from error


def test_known_issues_name_real_tests():
    for module, name, build in KNOWN_ISSUES:
        assert name in cocotb_tests(module), f"{module}.{name} is not a test"
        assert build in runner.BUILDS


def test_every_counterexample_has_a_test():
    for name, module in COUNTEREXAMPLES.items():
        assert CASES.get(name, name) in cocotb_tests(module), f"counterexample {name} has no test in {module}"
