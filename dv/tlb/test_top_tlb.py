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

# The repair tests run on both wrappers, each test on the one its decorator names
REPAIRS = "test_tlb_repairs"
REPAIR_NODES = {"one_node": 1, "four_nodes": 4}

# Tests that fail on the current RTL, each with its reason and the failure
# expected, a regular expression searched in the cocotb failure messages. They
# run on their own and must fail that way, so that a fixed one leaves this list.
PULSE_5 = "refill pulse 5 cycles after the last PTE response, the plan states 3"
FEW_ANSWERS = "every access is answered, but fewer than 2,000 answers are checked in 6,000 cycles, " \
    "because each faulting access walks again and the walks are the limit"
KNOWN_ISSUES = {
    ("test_tlb", "walk_overhead_native", "large"): (PULSE_5, r"^native walk: .*last response to pulse 5$"),
    ("test_tlb", "walk_overhead_nested", "large"): (PULSE_5, r"^nested walk: .*last response to pulse 5$"),
    ("test_tlb", "walk_overhead_native", "small"): (PULSE_5, r"^native walk: .*last response to pulse 5$"),
    ("test_tlb", "walk_overhead_nested", "small"): (PULSE_5, r"^nested walk: .*last response to pulse 5$"),
    ("test_tlb", "random_traffic", "large"): (FEW_ANSWERS, r"random_traffic: only \d+ answers checked"),
    ("test_tlb", "random_traffic", "small"): (FEW_ANSWERS, r"random_traffic: only \d+ answers checked"),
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
    if module == REPAIRS:
        return [name for _, name in repair_tests()]
    return re.findall(r"^@test\nasync def (\w+)\(dut\)", text, re.M)


def repair_tests():
    text = (HERE / f"{REPAIRS}.py").read_text()
    return [(REPAIR_NODES[decorator], name)
            for decorator, name in re.findall(r"^@(\w+)\nasync def (\w+)\(dut\)", text, re.M)]


def nodes_of(module, name=None):
    if module != REPAIRS:
        return MODULES[module]
    return dict((test, nodes) for nodes, test in repair_tests())[name]


def known(module, build):
    return [name for (where, name, which) in KNOWN_ISSUES if where == module and which == build]


def run(module, build, testcase=None, skip=(), nodes=None):
    nodes = nodes or nodes_of(module, testcase)
    runner.run("tlb" if nodes == 1 else "tlb_ring", "mfl_tlb_cluster", module, HERE,
               build=build, parameters={"NODES": nodes}, block="tlb", testbench=WRAPPER,
               testcase=testcase, extra_env={"MFL_TLB_SKIP": ",".join(skip), "MFL_TLB_NODES": str(nodes)})


@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_one_node(build):
    run("test_tlb", build, skip=known("test_tlb", build))


@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_four_nodes(build):
    run("test_tlb_ring", build, skip=known("test_tlb_ring", build))


@pytest.mark.parametrize("nodes", sorted({nodes for nodes, _ in repair_tests()}))
@pytest.mark.parametrize("build", runner.BUILDS)
def test_tlb_repairs(build, nodes):
    skip = [name for name in known(REPAIRS, build) if nodes_of(REPAIRS, name) == nodes]
    run(REPAIRS, build, skip=skip, nodes=nodes)


def results_file(module, name, build):
    folder = "tlb" if nodes_of(module, name) == 1 else "tlb_ring"
    return runner.BUILD_ROOT / folder / build / f"{module}.{name}" / "results.xml"


@pytest.mark.parametrize("module, name, build", sorted(KNOWN_ISSUES))
def test_tlb_known_issue(module, name, build):
    reason, expected = KNOWN_ISSUES[(module, name, build)]
    results = results_file(module, name, build)
    results.unlink(missing_ok=True)
    # The cocotb runner exits on a failed test that it was asked for by name
    with pytest.raises((AssertionError, SystemExit)):
        run(module, build, testcase=name)
    messages = [failure.get("message", "") for failure in ElementTree.parse(results).iter("failure")]
    if not any(re.search(expected, message, re.M) for message in messages):
        pytest.fail(f"{module}.{name} ({build}) failed otherwise than listed: {messages}")
    pytest.xfail(reason)


def test_known_issues_name_real_tests():
    for module, name, build in KNOWN_ISSUES:
        assert name in cocotb_tests(module), f"{module}.{name} is not a test"
        assert build in runner.BUILDS


def test_every_counterexample_has_a_test():
    for name, module in COUNTEREXAMPLES.items():
        assert CASES.get(name, name) in cocotb_tests(module), f"counterexample {name} has no test in {module}"
