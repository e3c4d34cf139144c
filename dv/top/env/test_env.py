import random

import pytest

from .config import (
    A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE, BUILDS, C_WRITEBACK, D_GRANT, D_GRANT_DATA, D_WB_ACK,
    GRANT_EXCLUSIVE, Knobs,
)
from .core import Counters
from .l2 import L2Model
from .model import RefModel
from .ports import Drive, Post
from .scoreboard import CheckError, Scoreboard
from .streams import AddressPool, random_mix


# STIMULUS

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
