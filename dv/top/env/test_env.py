import asyncio
import random

import pytest

from .config import (
    A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE, BUILDS, C_WRITEBACK, CAUSE_LOAD_ACCESS,
    CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_PAGE, CAUSE_STORE_MISALIGNED, CAUSE_STORE_PAGE,
    D_GRANT, D_GRANT_DATA, D_WB_ACK, EXT_NANBOX, EXT_SIGN, EXT_ZERO, GRANT_EXCLUSIVE, MASK64, Knobs,
)
from .core import Counters
from .l2 import L2Model
from .lsu_env import LsuEnv
from .model import MemOp, PageMap, RefModel, fill_line
from .ports import Drive, Post
from .scoreboard import CheckError, Scoreboard
from .stand_in import StandInLsu, StandInPort, older
from .streams import AddressPool, random_mix

BASE = 0x8000_0000


# REFERENCE MODEL
def test_load_sees_youngest_older_store_byte_by_byte():
    model = RefModel(seed=5)
    original = model.read(BASE, 8)
    ops = [
        MemOp("store", BASE, 3, data=0x1122_3344_5566_7788),
        MemOp("store", BASE + 2, 1, data=0xAAAA_BBBB),
        MemOp("load", BASE, 3),
        MemOp("store", BASE + 7, 0, data=0xCC),
        MemOp("load", BASE + 4, 2),
        MemOp("load", BASE + 8, 3),
    ]
    expects = model.evaluate(ops)
    assert expects[2].value == 0x1122_3344_BBBB_7788
    assert expects[4].value == 0xCC22_3344
    assert expects[5].value == model.read(BASE + 8, 8)
    assert original != expects[2].value


def test_extension_modes():
    model = RefModel(seed=1)
    model.apply(MemOp("store", BASE, 3, data=0x0000_0000_8000_80F0))
    assert model.apply(MemOp("load", BASE, 0, ext=EXT_ZERO)).value == 0xF0
    assert model.apply(MemOp("load", BASE, 0, ext=EXT_SIGN)).value == MASK64 ^ 0x0F
    assert model.apply(MemOp("load", BASE, 0, ext=EXT_NANBOX)).value == MASK64 ^ 0x0F
    assert model.apply(MemOp("load", BASE, 1, ext=EXT_SIGN)).value == 0xFFFF_FFFF_FFFF_80F0
    assert model.apply(MemOp("load", BASE, 2, ext=EXT_ZERO)).value == 0x8000_80F0
    assert model.apply(MemOp("load", BASE, 2, ext=EXT_SIGN)).value == 0xFFFF_FFFF_8000_80F0
    assert model.apply(MemOp("load", BASE + 4, 2, ext=EXT_SIGN)).value == 0
    assert model.apply(MemOp("load", BASE + 4, 2, ext=EXT_NANBOX)).value == 0xFFFF_FFFF_0000_0000
    assert model.apply(MemOp("load", BASE, 3, ext=EXT_SIGN)).value == 0x8000_80F0


def test_exceptions_and_their_priority():
    pages = PageMap(page_faults={0x81000, 0x82000}, access_faults={0x82000, 0x83000})
    model = RefModel(seed=2, pages=pages)
    assert model.apply(MemOp("load", 0x8100_0001, 1)).cause == CAUSE_LOAD_MISALIGNED
    assert model.apply(MemOp("store", 0x8100_0004, 3)).cause == CAUSE_STORE_MISALIGNED
    assert model.apply(MemOp("load", 0x8100_0008, 3)).cause == CAUSE_LOAD_PAGE
    assert model.apply(MemOp("load", 0x8200_0008, 3)).cause == CAUSE_LOAD_PAGE
    assert model.apply(MemOp("load", 0x8300_0008, 3)).cause == CAUSE_LOAD_ACCESS
    store = model.apply(MemOp("store", 0x8200_0010, 2))
    assert store.cause == CAUSE_STORE_PAGE and store.tval == 0x8200_0010


def test_faulting_store_has_no_effect():
    pages = PageMap(mapping={0x81000: 0x80000}, page_faults={0x82000})
    model = RefModel(seed=3, pages=pages)
    before = model.read(BASE + 16, 8)
    model.evaluate([MemOp("store", BASE + 17, 1, data=0xFFFF), MemOp("store", 0x8200_0010, 3, data=1)])
    assert model.read(BASE + 16, 8) == before
    # A synonym writes the same physical bytes
    model.apply(MemOp("store", 0x8100_0010, 3, data=0x1234))
    assert model.apply(MemOp("load", BASE + 16, 3)).value == 0x1234


def test_store_data_from_a_load():
    model = RefModel(seed=4)
    ops = [MemOp("load", BASE, 3), MemOp("store", BASE + 64, 3, data_dep=0), MemOp("load", BASE + 64, 3)]
    expects = model.evaluate(ops)
    assert expects[2].value == expects[0].value


def test_default_fill_depends_on_seed_and_address():
    assert fill_line(1, 5) != fill_line(2, 5)
    assert fill_line(1, 5) != fill_line(1, 6)
    assert RefModel(7).line(5) == bytes(fill_line(7, 5))


def test_rob_age_rule_with_wrap():
    assert older(0x0FF, 0x100, 9)
    assert older(0x1F0, 0x005, 9)
    assert not older(0x005, 0x1F0, 9)
    assert older(3, 4, 9) and not older(4, 4, 9)


def test_random_mix_covers_sizes_extensions_and_faults():
    rng = random.Random(9)
    pool = AddressPool.small(rng, faults=True)
    ops = random_mix(rng, 2000, pool, misalign_rate=0.05, fault_rate=0.05)
    model = RefModel(0, pool.pages)
    causes = {model.cause(op) for op in ops}
    assert {op.size for op in ops} == {0, 1, 2, 3}
    assert {op.ext for op in ops if op.is_load} == {0, 1, 2}
    assert {None, 4, 5, 6, 7, 13, 15} <= causes
    for op in ops:
        if op.dep is not None:
            assert ops[op.dep].is_load and model.cause(ops[op.dep]) is None


# L2 MODEL RULES
def l2_model(wback_latency=1):
    cfg = BUILDS["small"]
    counters = Counters()
    sb = Scoreboard(cfg, counters)
    knobs = Knobs(l2_latency=(1, 1), l2_wback_latency=(wback_latency, wback_latency),
                  l2_beat_gap_rate=0.0, l2_exclusive_rate=0.0)
    return L2Model(cfg, knobs, random.Random(1), 11, sb, counters), cfg


def l2_cycle(l2, cfg, c, a=None, c_beat=None, e=None):
    drive = Drive(cfg.load_pipes, cfg.tlb_ports)
    l2.drive(c, drive)
    post = Post(4, cfg.tlb_ports)
    if a is not None:
        post.a_valid = 1
        post.a_opcode, post.a_addr, post.a_source = a
    if c_beat is not None:
        post.c_valid = 1
        post.c_opcode, post.c_addr, post.c_source, post.c_beat, post.c_data = c_beat
    if e is not None:
        post.e_valid = 1
        post.e_addr, post.e_source = e
    l2.observe(c, post)
    return drive


def test_l2_grants_and_checks_a_read_of_a_held_line():
    l2, cfg = l2_model()
    l2_cycle(l2, cfg, 0, a=(A_READ_SHARED, 0x40, 1))
    beats = [l2_cycle(l2, cfg, c) for c in range(1, 4)]
    data = [d for d in beats if d.d_valid]
    assert [d.d_opcode for d in data] == [D_GRANT_DATA, D_GRANT_DATA] and [d.d_beat for d in data] == [0, 1]
    assert data[0].d_data.to_bytes(32, "little") + data[1].d_data.to_bytes(32, "little") == l2.line(0x40)
    with pytest.raises(CheckError, match="waits for CompAck"):
        l2_cycle(l2, cfg, 4, a=(A_READ_UNIQUE, 0x40, 2))


def test_l2_checks_upgrade_compack_and_writeback_rules():
    l2, cfg = l2_model()
    with pytest.raises(CheckError, match="not S"):
        l2_cycle(l2, cfg, 0, a=(A_UPGRADE, 0x80, 0))
    l2, cfg = l2_model()
    with pytest.raises(CheckError, match="without a grant"):
        l2_cycle(l2, cfg, 0, e=(0x80, 0))
    l2, cfg = l2_model()
    with pytest.raises(CheckError, match="not M"):
        l2_cycle(l2, cfg, 0, c_beat=(C_WRITEBACK, 0x80, 0, 0, 0))


def test_l2_writeback_updates_memory_and_serves_a_read_after_it():
    def written_back(last_beat):
        l2, cfg = l2_model(wback_latency=5)
        l2_cycle(l2, cfg, 0, a=(A_READ_UNIQUE, 0x90, 0))
        for c in range(1, 4):
            l2_cycle(l2, cfg, c)
        l2_cycle(l2, cfg, 4, e=(0x90, 0))
        l2.store_committed(0x90 * 64, 2, 0x1234)
        l2.store_committed(0x90 * 64 + 32, 2, 0x5678)
        old = l2.line(0x90)
        beats = [int.from_bytes(b"\x34\x12" + old[2:32], "little"),
                 int.from_bytes(b"\x78\x56" + old[34:], "little")]
        l2_cycle(l2, cfg, 5, c_beat=(C_WRITEBACK, 0x90, 1, 0, beats[0]))
        if last_beat:
            l2_cycle(l2, cfg, 6, c_beat=(C_WRITEBACK, 0x90, 1, 1, beats[1]))
        return l2, cfg

    l2, cfg = written_back(False)
    with pytest.raises(CheckError, match="one beat only"):
        l2_cycle(l2, cfg, 6, a=(A_READ_SHARED, 0x90, 2))
    l2, cfg = written_back(True)
    assert l2.line(0x90)[:2] == b"\x34\x12" and l2.line(0x90)[32:34] == b"\x78\x56"
    l2_cycle(l2, cfg, 7, a=(A_READ_SHARED, 0x90, 2))
    drives = [l2_cycle(l2, cfg, c) for c in range(8, 14)]
    beats = [d for d in drives if d.d_valid and d.d_opcode == D_GRANT_DATA]
    assert beats and beats[0].d_data.to_bytes(32, "little")[:2] == b"\x34\x12"


def test_l2_upgrade_of_a_shared_line_gets_a_dataless_grant():
    l2, cfg = l2_model()
    l2_cycle(l2, cfg, 0, a=(A_READ_SHARED, 0xA0, 0))
    for c in range(1, 4):
        l2_cycle(l2, cfg, c)
    assert l2.directory[0xA0] == "S"
    l2_cycle(l2, cfg, 4, e=(0xA0, 0))
    l2_cycle(l2, cfg, 5, a=(A_UPGRADE, 0xA0, 3))
    drives = [l2_cycle(l2, cfg, c) for c in range(6, 9)]
    grants = [d for d in drives if d.d_valid]
    assert len(grants) == 1 and grants[0].d_opcode == D_GRANT and grants[0].d_param == GRANT_EXCLUSIVE
    assert l2.directory[0xA0] == "E"
    l2_cycle(l2, cfg, 9, e=(0xA0, 3))
    assert l2.idle()
    assert D_WB_ACK not in [d.d_opcode for d in drives if d.d_valid]


# WHOLE ENVIRONMENT AGAINST THE STAND-IN
def stand_in_env(build, seed, knobs, pool, bug=None):
    env = LsuEnv(None, build, seed, knobs, pages=pool.pages, port=StandInPort(None))
    env.port.lsu = StandInLsu(env.cfg, env.l2, bug)
    return env


async def stand_in_run(build, seed, knobs, count=500, bug=None, pool_options=None, stream_options=None):
    rng = random.Random(seed)
    pool = AddressPool.small(rng, **(pool_options or {}))
    env = stand_in_env(build, seed, knobs, pool, bug)
    await env.start()
    results = await env.run(random_mix(rng, count, pool, **(stream_options or {})))
    await env.check_memory()
    return env, results


@pytest.mark.parametrize("build", BUILDS)
@pytest.mark.parametrize("seed", [1, 2])
def test_stand_in_random_stream(build, seed):
    knobs = Knobs(flush_rate=0.02, wrong_path_rate=0.02, tlb_miss_rate=0.1)
    env, results = asyncio.run(stand_in_run(
        build, seed, knobs, pool_options={"remap": True, "synonym": True, "faults": True},
        stream_options={"misalign_rate": 0.02, "fault_rate": 0.02}))
    counters = env.counters
    assert all(result.done for result in results)
    assert counters.order_flushes and counters.flushes_injected and counters.wrong_paths
    assert counters.exceptions and counters.replays and counters.tlb_misses
    loads = [r for r in results if r.op.is_load and r.cause is None]
    assert all(r.value == r.expect.value for r in loads)
    assert all(r.wakeups[0] == r.issue + 3 for r in loads)


def test_stand_in_reset_in_mid_traffic():
    async def body():
        rng = random.Random(4)
        pool = AddressPool.small(rng)
        env = stand_in_env("small", 4, Knobs(), pool)
        await env.start()
        await env.run(random_mix(rng, 300, pool), stop_after=100)
        await env.reset(3)
        first = env.cycle
        results = await env.run(random_mix(rng, 100, pool))
        await env.check_memory()
        return first, results

    first, results = asyncio.run(body())
    assert results[0].alloc == first


@pytest.mark.parametrize("bug, message", [
    ("no_forward", "every older store to its bytes resolved"),
    ("late_wakeup", "wakeup"),
    ("drop_violation", "no ordering flush was requested"),
])
def test_planted_stand_in_bugs_are_caught(bug, message):
    with pytest.raises(CheckError, match=message):
        asyncio.run(stand_in_run("large", 1, Knobs(), bug=bug))
