"""Build and run cocotb tests on Verilator for either build of the block."""

import fcntl
import hashlib
import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import Verilator, get_runner

ROOT = Path(__file__).resolve().parents[2]
BUILDS = ("large", "small")

# A mutant run points these at a patched copy of rtl/ and its own build tree.
RTL_ROOT = Path(os.environ.get("MFL_RTL_ROOT", ROOT / "rtl"))
BUILD_ROOT = Path(os.environ.get("MFL_BUILD_ROOT", ROOT / "build"))

# A coverage run builds with line and branch points, in a tree of its own so
# that it never shares a simulator with the plain build. The top level also
# gets the test plan's cover points, bound to it from their own file.
COVERAGE = os.environ.get("MFL_COVERAGE") == "1"
if COVERAGE:
    BUILD_ROOT = BUILD_ROOT / "coverage"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", str(ROOT / "dv" / "coverage.vlt")] if COVERAGE else []
COVER_POINTS = ROOT / "dv" / "cover" / "mfl_lsu_cover.sv"

# A gate run builds the top from a synthesized netlist and the models of the
# cells and macros that it instantiates (a list separated by spaces) instead
# of the .f list, in a tree of its own. No assertions survive synthesis, so it
# builds without --assert.
GATE_NETLIST = os.environ.get("MFL_GATE_NETLIST")
GATE_MODELS = os.environ.get("MFL_GATE_MODELS", "").split()
if GATE_NETLIST:
    BUILD_ROOT = BUILD_ROOT / "gate"


def source_path(name):
    """Path of a source named relative to the repository root."""
    name = str(name)
    if name.startswith("rtl/"):
        return RTL_ROOT / name[len("rtl/"):]
    return ROOT / name


def filelist(build, block="lsu"):
    """Sources and defines of one build's .f list of a block (lsu or tlb)."""
    sources = []
    defines = {}
    for line in (RTL_ROOT / f"mfl_{block}_{build}.f").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("+define+"):
            name, _, value = line[len("+define+"):].partition("=")
            defines[name] = value if value else 1
        else:
            sources.append(source_path(line))
    return sources, defines


class GateVerilator(Verilator):
    """Verilator runner that makes only the ports of the top visible to cocotb.

    The flat netlist holds every signal in the top module. With all of them
    public, Verilator keeps every wire and writes a symbol table of some 150 MB
    of C++.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


def gate_sources(toplevel, sources, parameters):
    """Models followed by the netlist, for a gate run of the top level."""
    if toplevel != "mfl_lsu" or sources is not None or parameters:
        raise RuntimeError(f"a gate run builds only the whole mfl_lsu, not {toplevel}")
    if COVERAGE:
        raise RuntimeError("a gate run has no coverage build")
    paths = [Path(model).resolve() for model in GATE_MODELS] + [Path(GATE_NETLIST).resolve()]
    for path in paths:
        if not path.is_file():
            raise FileNotFoundError(f"gate run: {path} is missing")
    # Rewritten only on a change, so that an up-to-date simulator is not rebuilt
    ports = BUILD_ROOT / "sim" / "gate_ports.vlt"
    text = ("`verilator_config\n"
            f'public_flat_rw -module "{toplevel}" -var "i_*"\n'
            f'public_flat_rw -module "{toplevel}" -var "o_*"\n')
    ports.parent.mkdir(parents=True, exist_ok=True)
    if not ports.is_file() or ports.read_text() != text:
        ports.write_text(text)
    return [ports] + paths


def build_simulator(toplevel, build="large", sources=None, parameters=None, block="lsu",
                    testbench=None):
    """Build `toplevel` from the block's file list for the build (or `sources`), unless it is up to date.

    `testbench` names sources compiled after the file list, such as a wrapper.
    Returns the cocotb runner and its build folder.
    """
    if GATE_NETLIST:
        sources = gate_sources(toplevel, sources, parameters)
        defines = {}
    else:
        all_sources, defines = filelist(build, block)
        if sources is not None:
            sources = [source_path(s) for s in sources]
        else:
            sources = all_sources
        sources = sources + [source_path(s) for s in testbench or []]
        sources = [ROOT / "lint" / "verilator.vlt"] + sources
        if COVERAGE and toplevel == "mfl_lsu":
            sources.append(COVER_POINTS)

    # One simulator build per design and build set, shared by every test module
    # and guarded by a lock so that parallel workers build it once.
    key = hashlib.sha1(repr((toplevel, [str(s) for s in sources], sorted(defines.items()),
                             sorted((parameters or {}).items()))).encode()).hexdigest()[:10]
    build_dir = BUILD_ROOT / "sim" / f"{toplevel}_{build}_{key}"
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    runner = GateVerilator() if GATE_NETLIST else get_runner("verilator")
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            defines=defines,
            parameters=parameters or {},
            build_args=([] if GATE_NETLIST else ["--assert"]) + [
                "--x-assign", "unique",
                "--x-initial", "unique",
                "-Wno-fatal",
                "-Wno-lint",
                "-Wno-style",
                "-O1",
            ] + COVERAGE_ARGS,
            timescale=("1ns", "1ps"),
            log_file=build_dir / "build.log",
        )
    return runner, build_dir


def run(name, toplevel, test_module, test_dir, build="large", sources=None,
        parameters=None, testcase=None, seed=1, extra_env=None, block="lsu", testbench=None):
    """Build `toplevel` from the block's file list for the build (or `sources`) and run `test_module`.

    Raises AssertionError when a test fails or no test ran.
    """
    runner, build_dir = build_simulator(toplevel, build, sources, parameters, block, testbench)
    run_dir = BUILD_ROOT / name / build / (test_module + (f".{testcase}" if testcase else ""))
    run_dir.mkdir(parents=True, exist_ok=True)
    if str(test_dir) not in sys.path:
        sys.path.insert(0, str(test_dir))
    env = {"MFL_BUILD": build}
    env.update(extra_env or {})
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        coverage_file = run_dir / "coverage.dat"
        coverage_file.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
        # The report merges each block's runs on their own
        (run_dir / "coverage.block").write_text(block + "\n")
    # A mutant run stops at the first failing test
    modules = ["mfl_fail_fast", test_module] if os.environ.get("MFL_FAIL_FAST") == "1" else test_module
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=modules,
        test_dir=run_dir,
        build_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=plusargs,
        extra_env=env,
        results_xml=str(run_dir / "results.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} failed"
