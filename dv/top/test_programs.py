import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import cocotb  # noqa: E402

from env import Knobs, LsuEnv, MemOp, PageMap  # noqa: E402
from env.config import PAGE_BYTES  # noqa: E402
from programs.stream import PROGRAMS, program_stream  # noqa: E402

BUILD = os.environ.get("MFL_BUILD", "large")
ROOT = Path(__file__).resolve().parents[2]
OUT = Path(os.environ.get("MFL_BUILD_ROOT", ROOT / "build")) / "top_directed" / "programs"


def page_map(stream):
    """Every page of the program on a scattered physical page of its own."""
    vpns = sorted({va // PAGE_BYTES for va in stream.image} | {op.addr // PAGE_BYTES for op in stream.ops})
    return PageMap({vpn: 0x7_0000 + ((vpn * 0x9E5) & 0xFFFF) for vpn in vpns})


def env_ops(stream):
    ops = []
    for op in stream.ops:
        if op.store:
            ops.append(MemOp("store", op.addr, op.size, data=op.data, imm=op.imm, dep=op.base_producer,
                             data_dep=op.data_producer, pc=op.pc))
        else:
            ops.append(MemOp("load", op.addr, op.size, ext=op.ext, imm=op.imm, dep=op.base_producer, pc=op.pc))
    return ops


def preload(env, image):
    """Write the program's initial memory into the L2 model and the reference model."""
    lines = {}
    for va, value in image.items():
        pa = env.pages.translate(va)
        env.model.mem[pa] = value
        line = pa >> 6
        if line not in lines:
            lines[line] = bytearray(env.l2.line(line))
        lines[line][pa & 63] = value
    env.l2.memory.update(lines)


@cocotb.parametrize(name=PROGRAMS)
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def program(dut, name):
    """The memory stream of one program traced on the instruction-set simulator.

    The core stub issues it out of order. Every loaded value must match the
    model and, independently, the value the simulator loaded.
    """
    stream = program_stream(name, OUT / BUILD)
    seed = 40 + PROGRAMS.index(name)
    knobs = Knobs(tlb_miss_rate=0.02, tlb_walk=(2, 12))
    env = LsuEnv(dut, BUILD, seed, knobs, pages=page_map(stream), log=dut._log)
    await env.start()
    preload(env, stream.image)
    start = env.cycle
    results = await env.run(env_ops(stream))
    cycles = env.cycle - start
    wrong = [(op, result.value) for op, result in zip(stream.ops, results)
             if not op.store and result.value != op.value]
    for op, value in wrong[:8]:
        dut._log.error("op %d pc %#x %s at %#x: returned %#x, the simulator loaded %#x",
                       op.index, op.pc, op.text, op.addr, value, op.value)
    assert not wrong, f"{name}: {len(wrong)} loads differ from the simulator"
    assert all(result.cause is None for result in results), f"{name}: a traced access faulted"
    lines = await env.check_memory()
    dut._log.info("%s: %d loads and %d stores in %d cycles, %d ordering flushes, %d replays, "
                  "%d lines compared", name, stream.loads, stream.stores, cycles,
                  env.counters.order_flushes, env.counters.replays, lines)
