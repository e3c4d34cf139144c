"""Allocation lane tests: which queue each kind takes and the indices and
pointers handed out, compared with a lane model every cycle."""

import json
import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

LOAD, STA, STD, LR, SC, AMO, FENCE = range(7)
ENTRY_KINDS = (STA, AMO, SC, LR, FENCE)
LANES = 4
CLOCK_NS = 10

PARAMETERS = json.loads(os.environ["ALLOC_PARAMETERS"])
LQ_N = PARAMETERS["LQ_ENTRIES"]
SQ_N = PARAMETERS["SQ_ENTRIES"]
LQ_IDX_W = (LQ_N - 1).bit_length()
SQ_IDX_W = (SQ_N - 1).bit_length()


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (lane * width)
    return word


def unpack(word, width):
    return [(word >> (lane * width)) & ((1 << width) - 1) for lane in range(LANES)]


def pointer(position, entries, idx_w):
    return (((position // entries) & 1) << idx_w) | (position % entries)


def expected_lanes(kinds, valid, lq_tail, sq_tail, flush):
    """Per lane: queue, pointer and index handed back, from positions that
    count allocations as plain integers."""
    lanes = []
    lq, sq = lq_tail, sq_tail
    last_sq = sq_tail - 1
    for kind, on in zip(kinds, valid):
        lane = {"lq": 0, "sq": 0, "std": 0, "lq_idx": None, "sq_idx": None, "ptr": None}
        if on and kind == LOAD:
            lane.update(lq=int(not flush), lq_idx=lq % LQ_N, ptr=pointer(lq, LQ_N, LQ_IDX_W),
                        snapshot=pointer(sq, SQ_N, SQ_IDX_W))
            lq += 1
        elif on and kind in ENTRY_KINDS:
            lane.update(sq=int(not flush), sq_idx=sq % SQ_N, ptr=pointer(sq, SQ_N, SQ_IDX_W),
                        lq_snapshot=pointer(lq, LQ_N, LQ_IDX_W))
            last_sq = sq
            sq += 1
        elif on and kind == STD:
            lane.update(std=int(not flush), sq_idx=last_sq % SQ_N,
                        ptr=pointer(last_sq, SQ_N, SQ_IDX_W))
        lanes.append(lane)
    return lanes


def random_group(rng, pending_std):
    """Kinds of one group in program order, an STD right after its STA, SC
    or AMO. Returns the kinds and whether an STD is still owed."""
    kinds = []
    for _ in range(LANES):
        if pending_std:
            kinds.append(STD)
            pending_std = False
            continue
        kind = rng.choice((LOAD, LOAD, STA, LR, SC, AMO, FENCE))
        kinds.append(kind)
        pending_std = kind in (STA, SC, AMO)
    return kinds, pending_std


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def lanes_of_each_kind(dut):
    """A LOAD takes an LQ entry, STA, AMO, SC, LR and FENCE take SQ entries,
    and an STD names the entry of its store, with tails across the wrap and
    groups dropped in a flush cycle."""
    rng = random.Random(8)
    cover = Counter()
    checks = 0
    dut.i_rst_n.value = 0
    dut.i_alloc_valid.value = 0
    dut.i_flush_valid.value = 0
    dut.i_violation_valid.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    lq_tail = rng.randrange(2 * LQ_N)
    sq_tail = rng.randrange(2 * SQ_N)
    pending_std = False
    for cycle in range(3000):
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        kinds, owed = random_group(rng, pending_std)
        valid = [1] * LANES
        if rng.random() < 0.3:
            # A shorter group keeps the STD rule: it ends before a store's STD.
            cut = rng.randrange(1, LANES)
            if kinds[cut - 1] in (STA, SC, AMO):
                cut -= 1
            valid = [int(lane < cut) for lane in range(LANES)]
            owed = False
        flush = int(rng.random() < 0.05)
        dut.i_alloc_valid.value = pack(valid, 1)
        dut.i_alloc_kind.value = pack(kinds, 3)
        dut.i_flush_valid.value = flush
        dut.i_flush_rob_id.value = rng.getrandbits(9)
        dut.i_lq_tail_ptr.value = pointer(lq_tail, LQ_N, LQ_IDX_W)
        dut.i_sq_tail_ptr.value = pointer(sq_tail, SQ_N, SQ_IDX_W)
        await ReadOnly()
        expected = expected_lanes(kinds, valid, lq_tail, sq_tail, flush)
        got = {
            "lq": unpack(int(dut.o_lq_alloc_valid.value), 1),
            "sq": unpack(int(dut.o_sq_alloc_valid.value), 1),
            "std": unpack(int(dut.o_std_alloc_valid.value), 1),
            "lq_idx": unpack(int(dut.o_alloc_lq_idx.value), LQ_IDX_W),
            "sq_idx": unpack(int(dut.o_alloc_sq_idx.value), SQ_IDX_W),
            "lq_ptr": unpack(int(dut.o_lq_alloc_ptr.value), LQ_IDX_W + 1),
            "lq_sq_ptr": unpack(int(dut.o_lq_alloc_sq_ptr.value), SQ_IDX_W + 1),
            "sq_ptr": unpack(int(dut.o_sq_alloc_ptr.value), SQ_IDX_W + 1),
            "sq_lq_ptr": unpack(int(dut.o_sq_alloc_lq_ptr.value), LQ_IDX_W + 1),
            "std_ptr": unpack(int(dut.o_std_alloc_ptr.value), SQ_IDX_W + 1),
        }
        for lane, want in enumerate(expected):
            where = f"cycle {cycle} lane {lane} kind {kinds[lane]}"
            for name in ("lq", "sq", "std"):
                checks += 1
                assert got[name][lane] == want[name], f"{where}: o_{name}_alloc_valid"
            if want["lq_idx"] is not None:
                checks += 3
                assert got["lq_idx"][lane] == want["lq_idx"], f"{where}: LQ index"
                assert got["lq_ptr"][lane] == want["ptr"], f"{where}: LQ pointer"
                assert got["lq_sq_ptr"][lane] == want["snapshot"], f"{where}: SQ snapshot"
            if want["sq_idx"] is not None:
                checks += 2
                assert got["sq_idx"][lane] == want["sq_idx"], f"{where}: SQ index"
                ptr = got["std_ptr"][lane] if kinds[lane] == STD else got["sq_ptr"][lane]
                assert ptr == want["ptr"], f"{where}: SQ pointer"
                if kinds[lane] != STD:
                    checks += 1
                    assert got["sq_lq_ptr"][lane] == want["lq_snapshot"], f"{where}: LQ snapshot"
            if valid[lane] and not flush:
                cover[f"kind {kinds[lane]}"] += 1
        if flush:
            cover["group dropped in a flush"] += 1
        await RisingEdge(dut.i_clk)
        if not flush:
            lq_tail += sum(1 for kind, on in zip(kinds, valid) if on and kind == LOAD)
            sq_tail += sum(1 for kind, on in zip(kinds, valid) if on and kind in ENTRY_KINDS)
            if lq_tail // LQ_N != (lq_tail - LANES) // LQ_N:
                cover["LQ tail wraps"] += 1
            if sq_tail // SQ_N != (sq_tail - LANES) // SQ_N:
                cover["SQ tail wraps"] += 1
            pending_std = owed
        else:
            pending_std = False
    for name in [f"kind {k}" for k in (LOAD, STA, STD, LR, SC, AMO, FENCE)] + [
            "group dropped in a flush", "LQ tail wraps", "SQ tail wraps"]:
        assert cover[name], f"not exercised: {name}"
    assert checks > 20000
    dut._log.info("compared %d lane values; %s", checks, dict(sorted(cover.items())))
