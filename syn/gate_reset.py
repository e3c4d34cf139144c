import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotb.types import LogicArray

RESET_CYCLES = 8
IDLE_CYCLES = 8

# Ports that only carry a value while their valid is asserted. Every other
# output, the valids, readies, cancels, free counts, holds and allocation
# indices, must be known once reset is released.
PAYLOAD = re.compile(r"_(rob_id|dest|data|tval|htval|cause|exc|addr|source|opcode|param|vpn|store|beat)$")
HANDSHAKE = re.compile(r"_(valid|ready)$")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);")


def ports(netlist, top):
    text = Path(netlist).read_text()
    start = re.search(rf"^module {top}\b", text, re.M)
    if not start:
        raise RuntimeError(f"no module {top} in {netlist}")
    end = text.index("\nendmodule", start.end())
    found = {"input": {}, "output": {}}
    for line in text[start.end():end].splitlines():
        match = PORT.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            width = abs(int(msb) - int(lsb)) + 1 if msb else 1
            found[direction][name] = width
    if not found["input"] or not found["output"]:
        raise RuntimeError(f"no ports of {top} in {netlist}")
    return found


@cocotb.test()
async def reset_from_x(dut):
    found = ports(cocotb.plusargs["netlist"], dut._name)

    # Handshake inputs are held low and every data input is left at X, as a
    # scheduler or an L2 may drive it while its valid is low.
    for name, width in found["input"].items():
        if name == "i_clk":
            continue
        value = "0" if name == "i_rst_n" or HANDSHAKE.search(name) else "X"
        getattr(dut, name).value = LogicArray(value * width)
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())

    await ClockCycles(dut.i_clk, RESET_CYCLES)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    unknown = {}
    payload = 0
    for _ in range(IDLE_CYCLES):
        await FallingEdge(dut.i_clk)
        for name in found["output"]:
            value = getattr(dut, name).value
            if value.is_resolvable:
                continue
            if PAYLOAD.search(name):
                payload += 1
            else:
                unknown.setdefault(name, str(value))

    control = [name for name in found["output"] if not PAYLOAD.search(name)]
    dut._log.info("%d control outputs checked for %d cycles after reset", len(control), IDLE_CYCLES)
    dut._log.info("%d payload samples with X while their valid is low", payload)
    for name, value in sorted(unknown.items()):
        dut._log.error("control output %s is unknown after reset: %s", name, value)
    assert control, "no control outputs found"
    assert not unknown, f"{len(unknown)} control outputs unknown after reset"


def main(netlist, top, build_dir, models):
    netlist = Path(netlist).resolve()
    build_dir = Path(build_dir).resolve()
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    runner = get_runner("icarus")
    runner.build(
        sources=[*models, netlist],
        hdl_toplevel=top,
        build_dir=build_dir,
        build_args=["-gno-specify"],
        timescale=("1ps", "1ps"),
    )
    results = runner.test(
        test_module=Path(__file__).stem,
        hdl_toplevel=top,
        build_dir=build_dir,
        test_dir=build_dir,
        plusargs=[f"+netlist={netlist}"],
        extra_env={"PYTHONPATH": str(Path(__file__).parent)},
    )
    tests, failures = get_results(results)
    if tests == 0 or failures:
        sys.exit(f"gate: {failures} of {tests} tests failed")
    print(f"gate: {tests} passed, {failures} failed")


if __name__ == "__main__":
    if len(sys.argv) < 5:
        sys.exit("usage: gate_reset.py NETLIST TOP BUILD_DIR MODEL...")
    main(sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:])
