import argparse
import os
import resource
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402


def peak_child_mib():
    return resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024


def main():
    parser = argparse.ArgumentParser(description="Run one top-level test on the synthesized netlist.")
    parser.add_argument("build", choices=runner.BUILDS)
    parser.add_argument("module")
    parser.add_argument("testcase")
    args = parser.parse_args()

    # Without a netlist the runner would quietly build the RTL
    if not os.environ.get("MFL_GATE_NETLIST"):
        sys.exit("gate_test: MFL_GATE_NETLIST is not set")

    start = time.monotonic()
    runner.build_simulator("mfl_lsu", args.build)
    build_seconds = time.monotonic() - start
    build_memory = peak_child_mib()
    print(f"gate_test: simulator build {build_seconds:.0f} s, largest process {build_memory:.0f} MiB")

    start = time.monotonic()
    try:
        runner.run("top_gate", "mfl_lsu", args.module, ROOT / "dv" / "top", build=args.build,
                   testcase=args.testcase)
    finally:
        print(f"gate_test: {args.module}.{args.testcase} on the {args.build} netlist ran for "
              f"{time.monotonic() - start:.0f} s")
    print("gate_test: passed")


if __name__ == "__main__":
    main()
