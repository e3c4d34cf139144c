"""Store-set predictor unit tests. Every cycle is compared with the reference model."""

import json
import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from store_set_model import (ALLOC_LANES, AMO, FENCE, LOAD, LR, SC, SSID_W, STA, STD,
                             TRAIN_WAIT_LIMIT, StoreSetModel, idle_inputs as model_idle_inputs,
                             ssit_index, ssit_row)

PARAMETERS = json.loads(os.environ["SS_PARAMETERS"])
LQ_N = PARAMETERS["LQ_ENTRIES"]
SQ_N = PARAMETERS["SQ_ENTRIES"]
CLEAR_PERIOD_W = PARAMETERS["CLEAR_PERIOD_W"]
NEAR_PORTS = PARAMETERS["NEAR_PORTS"]
LQ_IDX_W = (LQ_N - 1).bit_length()
SQ_IDX_W = (SQ_N - 1).bit_length()
LQ_PTR_W = LQ_IDX_W + 1
SQ_PTR_W = SQ_IDX_W + 1
CLOCK_NS = 10


def lq_ptr(pos):
    return (((pos // LQ_N) & 1) << LQ_IDX_W) | (pos % LQ_N)


def sq_ptr(pos):
    return (((pos // SQ_N) & 1) << SQ_IDX_W) | (pos % SQ_N)


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (lane * width)
    return word


def unpack(word, width, lanes=ALLOC_LANES):
    return [(word >> (lane * width)) & ((1 << width) - 1) for lane in range(lanes)]


def idle_inputs():
    return model_idle_inputs(NEAR_PORTS)


def pc_for(index, salt=0):
    """A PC whose SSIT index is `index`, with PC[20:11] = salt."""
    low = (index ^ salt) & 0x3FF
    return 0x8000_0000 | (salt << 11) | (low << 1)


class Harness:
    """Drives the ports, keeps the SQ and LQ positions that a real queue
    would show, and compares every cycle with the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = StoreSetModel(CLEAR_PERIOD_W, SQ_N)
        self.cycle_count = 0
        self.checks = 0
        self.cover = Counter()
        self.trace = []
        self.sq_head = 0
        self.sq_tail = 0
        self.lq_tail = 0
        self.after_reset_edge = False

    async def start(self, reset_cycles=3):
        self.drive(self.junk_inputs(random.Random(reset_cycles)), reset=True)
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start())
        for cycle in range(reset_cycles):
            await self.cycle(self.junk_inputs(random.Random(cycle)), reset=True)

    @staticmethod
    def junk_inputs(rng):
        inputs = idle_inputs()
        for name in ("alloc_kind", "alloc_pc", "lq_alloc_valid", "lq_alloc_pos",
                     "sq_alloc_valid", "sq_alloc_pos"):
            inputs[name] = [rng.getrandbits(16) for _ in range(ALLOC_LANES)]
        inputs["alloc_kind"] = [rng.randrange(7) for _ in range(ALLOC_LANES)]
        for name in ("flush_valid", "train_valid", "train_load_ssit_idx",
                     "train_store_ssit_idx", "sq_head_pos", "sq_tail_pos"):
            inputs[name] = rng.getrandbits(10)
        for name in ("near_valid", "near_load_ssit_idx", "near_sq_slot", "near_left",
                     "near_store_ssit_idx"):
            inputs[name] = [rng.getrandbits(10) for _ in range(NEAR_PORTS)]
        return inputs

    def idle(self):
        inputs = idle_inputs()
        inputs["sq_head_pos"] = self.sq_head
        inputs["sq_tail_pos"] = self.sq_tail
        return inputs

    def drive(self, inputs, reset):
        dut = self.dut
        dut.i_rst_n.value = 0 if reset else 1
        dut.i_alloc_kind.value = pack(inputs["alloc_kind"], 3)
        dut.i_alloc_pc.value = pack(inputs["alloc_pc"], 64)
        dut.i_lq_alloc_valid.value = pack(inputs["lq_alloc_valid"], 1)
        dut.i_lq_alloc_ptr.value = pack([lq_ptr(p) for p in inputs["lq_alloc_pos"]], LQ_PTR_W)
        dut.i_sq_alloc_valid.value = pack(inputs["sq_alloc_valid"], 1)
        dut.i_sq_alloc_ptr.value = pack([sq_ptr(p) for p in inputs["sq_alloc_pos"]], SQ_PTR_W)
        dut.i_flush_valid.value = inputs["flush_valid"] & 1
        dut.i_sq_head_ptr.value = sq_ptr(inputs["sq_head_pos"])
        dut.i_sq_tail_ptr.value = sq_ptr(inputs["sq_tail_pos"])
        dut.i_train_valid.value = inputs["train_valid"] & 1
        dut.i_train_load_ssit_idx.value = inputs["train_load_ssit_idx"] & 0x3FF
        dut.i_train_store_ssit_idx.value = inputs["train_store_ssit_idx"] & 0x3FF
        dut.i_near_train_valid.value = pack(inputs["near_valid"], 1)
        dut.i_near_train_load_ssit_idx.value = pack(inputs["near_load_ssit_idx"], 10)
        dut.i_near_train_sq_idx.value = pack([slot % SQ_N for slot in inputs["near_sq_slot"]],
                                             SQ_IDX_W)
        dut.i_near_train_left.value = pack(inputs["near_left"], 1)
        dut.i_near_store_ssit_idx.value = pack(inputs["near_store_ssit_idx"], 10)

    def read(self):
        dut = self.dut
        return {
            "alloc_hold": unpack(int(dut.o_alloc_hold.value), 1),
            "alloc_block": int(dut.o_alloc_block.value),
            "head_ssit_idx": dut.o_head_ssit_idx.value,
            "pred_valid": unpack(int(dut.o_ld_pred_valid.value), 1),
            "pred_lq_ptr": unpack(int(dut.o_ld_pred_lq_ptr.value), LQ_PTR_W),
            "pred_store_valid": unpack(int(dut.o_ld_pred_store_valid.value), 1),
            "pred_sq_ptr": unpack(int(dut.o_ld_pred_sq_ptr.value), SQ_PTR_W),
            "pred_near": unpack(int(dut.o_ld_pred_near.value), 1),
            "link_valid": unpack(int(dut.o_st_link_valid.value), 1),
            "link_sq_ptr": unpack(int(dut.o_st_link_sq_ptr.value), SQ_PTR_W),
            "link_prev_valid": unpack(int(dut.o_st_link_prev_valid.value), 1),
            "link_prev_sq_ptr": unpack(int(dut.o_st_link_prev_sq_ptr.value), SQ_PTR_W),
        }

    def check(self, name, got, expected, errors):
        self.checks += 1
        if got != expected:
            errors.append(f"{name} = {got:#x}, model {expected:#x}")

    def compare(self, expected, got):
        errors = []
        for lane in range(ALLOC_LANES):
            self.check(f"o_alloc_hold[{lane}]", got["alloc_hold"][lane],
                       expected["alloc_hold"][lane], errors)
            pred = expected["ld_pred"][lane]
            self.check(f"o_ld_pred_valid[{lane}]", got["pred_valid"][lane], int(pred is not None),
                       errors)
            if pred is not None:
                lq_pos, store_pos, near = pred
                self.check(f"o_ld_pred_lq_ptr[{lane}]", got["pred_lq_ptr"][lane], lq_ptr(lq_pos),
                           errors)
                self.check(f"o_ld_pred_near[{lane}]", got["pred_near"][lane], near, errors)
                self.check(f"o_ld_pred_store_valid[{lane}]", got["pred_store_valid"][lane],
                           int(store_pos is not None), errors)
                if store_pos is not None:
                    self.check(f"o_ld_pred_sq_ptr[{lane}]", got["pred_sq_ptr"][lane],
                               sq_ptr(store_pos), errors)
            link = expected["st_link"][lane]
            self.check(f"o_st_link_valid[{lane}]", got["link_valid"][lane], int(link is not None),
                       errors)
            if link is not None:
                store_pos, prev_pos = link
                self.check(f"o_st_link_sq_ptr[{lane}]", got["link_sq_ptr"][lane],
                           sq_ptr(store_pos), errors)
                self.check(f"o_st_link_prev_valid[{lane}]", got["link_prev_valid"][lane],
                           int(prev_pos is not None), errors)
                if prev_pos is not None:
                    self.check(f"o_st_link_prev_sq_ptr[{lane}]", got["link_prev_sq_ptr"][lane],
                               sq_ptr(prev_pos), errors)
        self.check("o_alloc_block", got["alloc_block"], expected["alloc_block"], errors)
        if expected["head_ssit_idx"] is not None:
            self.check("o_head_ssit_idx", int(got["head_ssit_idx"]), expected["head_ssit_idx"],
                       errors)
        if errors:
            for cycle, reset, inputs in self.trace:
                active = {k: v for k, v in inputs.items()
                          if (any(v) if isinstance(v, list) else v)}
                self.dut._log.error("cycle %d%s inputs %s", cycle, " reset" if reset else "",
                                    active)
            raise AssertionError(f"cycle {self.cycle_count}: " + "; ".join(errors))

    def record_cover(self, inputs, got, expected):
        for lane in range(ALLOC_LANES):
            if got["alloc_hold"][lane]:
                self.cover["load held"] += 1
            pred = expected["ld_pred"][lane]
            if pred is not None:
                self.cover["prediction with store" if pred[1] is not None
                           else "prediction without store"] += 1
            link = expected["st_link"][lane]
            if link is not None and link[1] is not None:
                self.cover["store link"] += 1
        if inputs["flush_valid"]:
            self.cover["flush"] += 1

    async def cycle(self, inputs=None, reset=False):
        """One clock: drive, check the outputs, then advance the model and the
        queue positions at the rising edge."""
        if inputs is None:
            inputs = self.idle()
        await FallingEdge(self.dut.i_clk)
        self.trace = (self.trace + [(self.cycle_count, reset, inputs)])[-8:]
        self.drive(inputs, reset)
        await ReadOnly()
        got = self.read()
        if reset:
            if self.after_reset_edge:
                expect(got["alloc_block"] == 0 and not any(got["pred_valid"])
                       and not any(got["link_valid"]), "outputs active during reset")
        else:
            expected = self.model.outputs(inputs)
            self.compare(expected, got)
            self.record_cover(inputs, got, expected)
        await RisingEdge(self.dut.i_clk)
        self.cycle_count += 1
        self.after_reset_edge = reset
        if reset:
            self.model.reset()
        else:
            self.model.step(inputs)
        return got

    def finish(self, minimum_checks, needed=()):
        assert self.checks >= minimum_checks, f"only {self.checks} port values were compared"
        self.cover["bypass inside the group"] = self.model.bypasses
        self.cover["training dropped"] = self.model.dropped_trains
        self.cover["blocked cycle"] = self.model.blocked_cycles
        self.cover["pair lookup"] = self.model.pair_lookups
        self.cover["near-miss prediction"] = self.model.near_predictions
        self.cover["near-miss training"] = self.model.near_trains
        self.cover["near miss on a store that left"] = self.model.near_left_queued
        self.cover["near misses on two ports"] = self.model.near_same_cycle
        for item in needed:
            assert self.cover[item] > 0, f"stimulus never reached: {item}"
        self.dut._log.info("compared %d port values over %d cycles; %s", self.checks,
                           self.cycle_count, dict(sorted(self.cover.items())))


class Script:
    """Legal stimulus: allocation groups that follow the queue tails, SQ head
    moves, flushes and training requests."""

    def __init__(self, harness):
        self.h = harness

    def inputs(self):
        return self.h.idle()

    def alloc(self, inputs, lanes):
        """lanes: list of (kind, pc). Returns the SQ or LQ position per lane."""
        h = self.h
        positions = []
        for lane, (kind, pc) in enumerate(lanes):
            inputs["alloc_kind"][lane] = kind
            inputs["alloc_pc"][lane] = pc
            inputs["lq_alloc_pos"][lane] = h.lq_tail
            inputs["sq_alloc_pos"][lane] = h.sq_tail
            if kind in (LOAD, LR):
                inputs["lq_alloc_valid"][lane] = 1
                positions.append(h.lq_tail)
                h.lq_tail += 1
            elif kind in (STA, AMO, SC):
                assert h.sq_tail - h.sq_head < SQ_N, "SQ full"
                inputs["sq_alloc_valid"][lane] = 1
                positions.append(h.sq_tail)
                h.sq_tail += 1
            else:
                positions.append(None)
        return positions

    def train(self, inputs, load_idx, store_idx):
        inputs["train_valid"] = 1
        inputs["train_load_ssit_idx"] = load_idx
        inputs["train_store_ssit_idx"] = store_idx

    def near(self, inputs, load_idx, store_pos, port=0):
        """A near miss of a load index on the store at SQ position `store_pos`,
        which must have been allocated since the last reset."""
        inputs["near_valid"][port] = 1
        inputs["near_load_ssit_idx"][port] = load_idx
        inputs["near_sq_slot"][port] = store_pos % SQ_N

    def near_left(self, inputs, load_idx, store_idx, port=0):
        """A near miss of a load index on a store that has left the SQ, named
        by its SSIT index."""
        inputs["near_valid"][port] = 1
        inputs["near_load_ssit_idx"][port] = load_idx
        inputs["near_left"][port] = 1
        inputs["near_store_ssit_idx"][port] = store_idx

    async def flush(self, new_tail):
        """Flush cycle, then the cycle in which the SQ shows its new tail."""
        inputs = self.inputs()
        inputs["flush_valid"] = 1
        got = await self.h.cycle(inputs)
        self.h.sq_tail = max(self.h.sq_head, min(new_tail, self.h.sq_tail))
        return got

    async def drain(self, count):
        self.h.sq_head = min(self.h.sq_tail, self.h.sq_head + count)

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await self.h.cycle()

    async def trained(self, load_idx, store_idx):
        """Train one pair and wait until it has been written to every copy."""
        inputs = self.inputs()
        self.train(inputs, load_idx, store_idx)
        await self.h.cycle(inputs)
        for _ in range(8):
            await self.h.cycle()
            if self.h.model.train is None and self.h.model.waiting is None:
                return
        raise AssertionError("watchdog: training did not finish")


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


# PCS USED BY THE DIRECTED TESTS
# LOAD_A and STORE_A share an SSIT row, LOAD_B and STORE_B do not.
LOAD_A = 0x104
STORE_A = 0x106
LOAD_B = 0x2C8
STORE_B = 0x031
OTHER = 0x3F0


# DIRECTED TESTS

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_first_cycle(dut):
    """Garbage on every input during reset, then an allocation group and a
    training request in the first cycle after reset."""
    h = Harness(dut)
    await h.start(reset_cycles=1)
    s = Script(h)
    for length in (1, 2):
        for cycle in range(length):
            await h.cycle(h.junk_inputs(random.Random(10 + cycle)), reset=True)
        h.sq_head = h.sq_tail = h.lq_tail = 0
        inputs = s.inputs()
        s.alloc(inputs, [(LOAD, pc_for(LOAD_A)), (STA, pc_for(STORE_A)), (LOAD, pc_for(OTHER)),
                         (STD, 0)])
        s.train(inputs, LOAD_A, STORE_A)
        got = await h.cycle(inputs)
        expect(not any(got["alloc_hold"]), "a load was held in the first cycle after reset")
        await s.idle(5)
    h.finish(80)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def lookup_hold_and_prediction(dut):
    """A trained pair: the load is held in its allocation cycle and gets the
    store as its prediction two cycles later. Untrained loads are not held."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    await s.trained(LOAD_A, STORE_A)
    inputs = s.inputs()
    positions = s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0), (LOAD, pc_for(OTHER)),
                                 (FENCE, 0)])
    got = await h.cycle(inputs)
    expect(got["alloc_hold"] == [0, 0, 0, 0], "untrained load held")
    inputs = s.inputs()
    load_pos = s.alloc(inputs, [(LOAD, pc_for(LOAD_A)), (LR, pc_for(LOAD_A))])
    got = await h.cycle(inputs)
    expect(got["alloc_hold"] == [1, 0, 0, 0], "trained load not held, or LR held")
    got = await h.cycle()
    expect(got["link_valid"][0] == 1 and got["link_prev_valid"][0] == 0,
           "first store of the set not linked without a predecessor")
    got = await h.cycle()
    expect(got["pred_valid"] == [1, 0, 0, 0] and got["pred_store_valid"][0] == 1
           and got["pred_sq_ptr"][0] == sq_ptr(positions[0])
           and got["pred_lq_ptr"][0] == lq_ptr(load_pos[0]),
           "prediction two cycles after allocation does not name the store")
    await s.idle(3)
    h.finish(100)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def bypass_inside_group(dut):
    """Loads and stores of one set in one group: each load sees the last
    store of the set in an earlier lane, or the LFST before the group."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    await s.trained(LOAD_A, STORE_A)
    inputs = s.inputs()
    first = s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0)])
    await h.cycle(inputs)
    inputs = s.inputs()
    group = s.alloc(inputs, [(LOAD, pc_for(LOAD_A)), (STA, pc_for(STORE_A)),
                             (LOAD, pc_for(LOAD_A)), (STA, pc_for(STORE_A))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_sq_ptr"][0] == sq_ptr(first[0]), "lane 0 load missed the LFST")
    expect(got["pred_sq_ptr"][2] == sq_ptr(group[1]), "lane 2 load missed the lane 1 store")
    expect(got["link_prev_sq_ptr"][1] == sq_ptr(first[0])
           and got["link_prev_sq_ptr"][3] == sq_ptr(group[1]), "store links wrong")
    inputs = s.inputs()
    later = s.alloc(inputs, [(LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_sq_ptr"][0] == sq_ptr(group[3]) and later[0] is not None,
           "LFST not written by the last store of the group")
    h.finish(100)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def training_cases(dut):
    """New id from the store's index, an existing id taken by the other PC,
    two ids merged to the smaller, in one row and across two rows, with the
    block length each needs and a request dropped while blocked."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    for load_idx, store_idx in ((LOAD_A, STORE_A), (LOAD_B, STORE_B)):
        inputs = s.inputs()
        s.train(inputs, load_idx, store_idx)
        await h.cycle(inputs)
        blocked = 0
        held = []
        for cycle in range(7):
            inputs = s.inputs()
            lane = cycle % ALLOC_LANES
            s.alloc(inputs, [(STD, 0)] * lane + [(LOAD, pc_for(load_idx))])
            got = await h.cycle(inputs)
            blocked += got["alloc_block"]
            held.append(got["alloc_hold"][lane])
        expect(blocked == 0, f"training {load_idx:#x}/{store_idx:#x} blocked {blocked} cycles")
        # The request sets the load's near-miss bit, so the load is held from
        # the next cycle, and from the merge cycle on with the merged id.
        expect(held == [1, 1, 1, 1, 1, 1, 1], f"training {load_idx:#x}/{store_idx:#x}: holds {held}")
    expect(h.model.ids[0][LOAD_A] == STORE_A & 0x3F and h.model.ids[0][LOAD_B] == STORE_B & 0x3F,
           "model did not take new ids from the store index")
    # An existing id: a new load PC joins the set of STORE_B.
    await s.trained(OTHER, STORE_B)
    # Two ids: the pair takes the smaller one.
    await s.trained(LOAD_A, STORE_B)
    smaller = min(STORE_A & 0x3F, STORE_B & 0x3F)
    expect(h.model.ids[0][LOAD_A] == smaller and h.model.ids[0][STORE_B] == smaller,
           "two ids not merged to the smaller in the model")
    # The merged ids as the RTL sees them: a store under STORE_B and a load
    # under LOAD_A fall in one set.
    inputs = s.inputs()
    store = s.alloc(inputs, [(STA, pc_for(STORE_B)), (STD, 0), (LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_store_valid"][2] == 1 and got["pred_sq_ptr"][2] == sq_ptr(store[0]),
           "merged set does not predict across the two PCs")
    # The smaller id was STORE_A's, so STORE_A's stores are in the set too.
    inputs = s.inputs()
    store = s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0), (LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_store_valid"][2] == 1 and got["pred_sq_ptr"][2] == sq_ptr(store[0]),
           "merge did not keep the smaller id")
    # A request made while a pair trains waits in the buffer, and the next
    # ones are dropped until the buffer is free again.
    inputs = s.inputs()
    s.train(inputs, LOAD_B, OTHER)
    await h.cycle(inputs)
    inputs = s.inputs()
    s.train(inputs, STORE_A, 0x2AA)
    await h.cycle(inputs)
    for _ in range(2):
        inputs = s.inputs()
        s.train(inputs, STORE_A, 0x155)
        await h.cycle(inputs)
    await s.idle(10)
    expect(0x2AA in h.model.valid, "a request buffered behind a training was not trained")
    expect(0x155 not in h.model.valid, "a request that found the buffer taken was trained")
    h.finish(300, needed=("training dropped",))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def training_on_idle_copies(dut):
    """Training that meets allocation on some lanes: the rows are read and
    written on the idle copies one cycle at a time, lookups of the pair take
    the merged id before their copy is written, and no allocation cycle is
    lost."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    await s.trained(LOAD_A, STORE_A)
    await s.trained(LOAD_B, STORE_B)
    # One store in each set, so a prediction shows which id a copy returns.
    inputs = s.inputs()
    stores = s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0), (STA, pc_for(STORE_B)), (STD, 0)])
    await h.cycle(inputs)
    # LOAD_B joins the set of STORE_A, whose id is the smaller one, while
    # only one copy is idle in each cycle, in turn, and the other lanes look
    # LOAD_B up.
    inputs = s.inputs()
    s.train(inputs, LOAD_B, STORE_A)
    await h.cycle(inputs)
    seen = Counter()
    for cycle in range(16):
        inputs = s.inputs()
        lanes = [(LOAD, pc_for(LOAD_B))] * ALLOC_LANES
        lanes[cycle % ALLOC_LANES] = (STD, 0)
        s.alloc(inputs, lanes)
        got = await h.cycle(inputs)
        expect(got["alloc_block"] == 0, "training blocked allocation")
        for lane in range(ALLOC_LANES):
            if got["pred_valid"][lane] and got["pred_store_valid"][lane]:
                seen[got["pred_sq_ptr"][lane]] += 1
    expect(h.model.train is None, "training on one idle copy a cycle did not finish")
    # The old id before the merge cycle, the merged one from it on
    expect(seen[sq_ptr(stores[0])] and seen[sq_ptr(stores[2])],
           f"predictions during training did not show both ids: {dict(seen)}")
    # Loads of LOAD_B on every lane now find STORE_A's set.
    inputs = s.inputs()
    store = s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0)])
    await h.cycle(inputs)
    for lane in range(ALLOC_LANES):
        inputs = s.inputs()
        s.alloc(inputs, [(STD, 0)] * lane + [(LOAD, pc_for(LOAD_B))])
        await h.cycle(inputs)
        await h.cycle()
        got = await h.cycle()
        expect(got["pred_store_valid"][lane] == 1 and got["pred_sq_ptr"][lane] == sq_ptr(store[0]),
               f"lane {lane} load not predicted on the merged set")
    h.finish(200, needed=("pair lookup",))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def training_starved(dut):
    """Allocation on every lane in every cycle leaves no copy idle, so the
    read step waits its limit, then allocation is blocked for the read, and
    again for the writes."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    inputs = s.inputs()
    s.train(inputs, LOAD_B, STORE_B)
    await h.cycle(inputs)
    blocked_at = []
    for cycle in range(48):
        await s.drain(2)
        inputs = s.inputs()
        if not h.model.block():
            s.alloc(inputs, [(LOAD, pc_for(OTHER)), (STA, pc_for(OTHER)), (LOAD, pc_for(LOAD_A)),
                             (STA, pc_for(STORE_A))])
        got = await h.cycle(inputs)
        if got["alloc_block"]:
            blocked_at.append(cycle)
    expect(blocked_at == [32, 34, 35], f"blocked in cycles {blocked_at} after the request")
    expect({LOAD_B, STORE_B} <= h.model.valid, "starved training did not finish")
    h.finish(500, needed=("blocked cycle",))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def near_miss_hold_then_set(dut):
    """A near miss holds its load on the youngest older SQ entry from the next
    allocation on, and once its training has written every copy the load is
    predicted on its own store's set instead."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    inputs = s.inputs()
    first = s.alloc(inputs, [(STA, pc_for(STORE_B)), (STD, 0)])
    await h.cycle(inputs)
    inputs = s.inputs()
    s.near(inputs, LOAD_B, first[0])
    s.alloc(inputs, [(LOAD, pc_for(LOAD_B))])
    got = await h.cycle(inputs)
    expect(got["alloc_hold"][0] == 0, "load held in the cycle of its own near miss")
    inputs = s.inputs()
    stores = s.alloc(inputs, [(STA, pc_for(STORE_B)), (STD, 0), (STA, pc_for(OTHER)),
                              (LOAD, pc_for(LOAD_B))])
    got = await h.cycle(inputs)
    expect(got["alloc_hold"][3] == 1, "load not held after its near miss")
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_valid"][3] == 1 and got["pred_store_valid"][3] == 1 and
           got["pred_sq_ptr"][3] == sq_ptr(stores[2]),
           "near-miss load not predicted on the youngest older store")
    for _ in range(16):
        await h.cycle()
    expect({LOAD_B, STORE_B} <= h.model.valid, "near-miss training did not finish")
    inputs = s.inputs()
    stores = s.alloc(inputs, [(STA, pc_for(STORE_B)), (STD, 0), (STA, pc_for(OTHER)),
                              (LOAD, pc_for(LOAD_B))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_store_valid"][3] == 1 and got["pred_sq_ptr"][3] == sq_ptr(stores[0]),
           "trained load not predicted on its own store")
    h.finish(200, needed=("near-miss prediction", "near-miss training"))


async def predicted_on(h, s, load_pc, store_pc):
    """Allocates a store of `store_pc` and then a load of `load_pc`, and
    returns whether the load's prediction names that store."""
    inputs = s.inputs()
    stores = s.alloc(inputs, [(STA, store_pc), (STD, 0), (STA, pc_for(OTHER)), (LOAD, load_pc)])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    return (got["pred_valid"][3] == 1 and got["pred_store_valid"][3] == 1
            and got["pred_sq_ptr"][3] == sq_ptr(stores[0]))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def near_misses_in_one_cycle(dut):
    """Near misses on every port in one cycle each join the queue, and every
    pair is trained. With one port this is the single near miss."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    pairs = [(LOAD_A, STORE_A), (LOAD_B, STORE_B)][:NEAR_PORTS]
    inputs = s.inputs()
    stores = s.alloc(inputs, [(STA, pc_for(store)) for _, store in pairs])
    await h.cycle(inputs)
    inputs = s.inputs()
    for port, (load, _) in enumerate(pairs):
        s.near(inputs, load, stores[port], port=port)
    await h.cycle(inputs)
    await s.drain(len(pairs))
    await s.idle(24)
    for load, store in pairs:
        expect(await predicted_on(h, s, pc_for(load), pc_for(store)),
               f"near miss of load index {load:#x} on port {pairs.index((load, store))} not trained")
    h.finish(100, needed=("near-miss training",) + (("near misses on two ports",) if NEAR_PORTS > 1 else ()))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def near_miss_on_store_that_left(dut):
    """A near miss that names its store by SSIT index trains that store's
    index, even after the store's SQ slot holds a store of another PC."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    inputs = s.inputs()
    first = s.alloc(inputs, [(STA, pc_for(STORE_B)), (STD, 0)])
    await h.cycle(inputs)
    expect(h.model.store_index[first[0] % SQ_N] == STORE_B, "store index not kept by slot")
    for _ in range(SQ_N):
        await s.drain(1)
        inputs = s.inputs()
        s.alloc(inputs, [(STA, pc_for(OTHER)), (STD, 0)])
        await h.cycle(inputs)
    await s.drain(SQ_N)
    inputs = s.inputs()
    s.near_left(inputs, LOAD_B, STORE_B, port=NEAR_PORTS - 1)
    await h.cycle(inputs)
    await s.idle(24)
    expect(await predicted_on(h, s, pc_for(LOAD_B), pc_for(STORE_B)),
           "near miss on a store that left did not train the load with that store")
    h.finish(100, needed=("near miss on a store that left", "near-miss training"))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def near_miss_never_blocks(dut):
    """A near miss's training waits for idle copies without blocking
    allocation, and yields to a violation: the violation is buffered, the
    near miss's steps then block allocation, and both pairs are trained. A
    near miss that arrives meanwhile waits in the near-miss queue and trains
    only after the buffered violation."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    inputs = s.inputs()
    first = s.alloc(inputs, [(STA, pc_for(STORE_B)), (STD, 0)])
    await h.cycle(inputs)
    inputs = s.inputs()
    s.near(inputs, LOAD_B, first[0])
    await h.cycle(inputs)
    full = [(LOAD, pc_for(OTHER)), (STA, pc_for(OTHER)), (LOAD, pc_for(OTHER)), (STA, pc_for(OTHER))]
    blocked = 0
    for cycle in range(40):
        await s.drain(2)
        inputs = s.inputs()
        if cycle == 8:
            # Queued, since a pair is training
            s.near(inputs, LOAD_A, h.sq_tail - 1)
        s.alloc(inputs, full)
        got = await h.cycle(inputs)
        blocked += got["alloc_block"]
    expect(blocked == 0 and h.model.train is not None, "near-miss training blocked allocation")
    inputs = s.inputs()
    s.train(inputs, LOAD_A, STORE_A)
    await h.cycle(inputs)
    blocked_at = []
    for cycle in range(2 * TRAIN_WAIT_LIMIT + 8):
        await s.drain(2)
        inputs = s.inputs()
        if not h.model.block():
            s.alloc(inputs, full)
        got = await h.cycle(inputs)
        if got["alloc_block"]:
            blocked_at.append(cycle)
    trained = [(load, store) for load, store, _ in h.model.merges]
    expect(blocked_at, "a violation behind a waiting near miss never got the copies")
    expect(trained[:2] == [(LOAD_B, STORE_B), (LOAD_A, STORE_A)] and
           all(pair == (LOAD_A, OTHER) for pair in trained[2:]), f"pairs trained: {trained}")
    h.finish(500, needed=("blocked cycle", "near-miss training"))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def periodic_clear(dut):
    """The valid bits clear every 2^CLEAR_PERIOD_W cycles, so a trained load
    is held before the clear and not after it."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    period = 1 << CLEAR_PERIOD_W
    await s.trained(LOAD_A, STORE_A)
    held_before = held_after = None
    for _ in range(2 * period):
        inputs = s.inputs()
        s.alloc(inputs, [(LOAD, pc_for(LOAD_A))])
        got = await h.cycle(inputs)
        if h.model.cycle % period == 0:
            break
        held_before = got["alloc_hold"][0]
    inputs = s.inputs()
    s.alloc(inputs, [(LOAD, pc_for(LOAD_A))])
    got = await h.cycle(inputs)
    held_after = got["alloc_hold"][0]
    expect(held_before == 1 and held_after == 0, "clear did not drop the trained entry")
    h.finish(period)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def flush_drops_and_clears(dut):
    """A flush in the lookup cycle drops that group's predictions and links,
    and the LFST forgets stores that the flush removed but keeps older ones."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    await s.trained(LOAD_A, STORE_A)
    inputs = s.inputs()
    kept = s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0)])
    await h.cycle(inputs)
    inputs = s.inputs()
    removed = s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0), (LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    inputs = s.inputs()
    s.alloc(inputs, [(LOAD, pc_for(LOAD_A)), (STA, pc_for(STORE_A))])
    await h.cycle(inputs)
    # The group of the previous cycle is in its lookup cycle now.
    got = await s.flush(removed[0])
    expect(got["pred_valid"][2] == 1, "prediction presented in the flush cycle is missing")
    got = await h.cycle()
    expect(not any(got["pred_valid"]) and not any(got["link_valid"]),
           "prediction of a group in its lookup cycle survived the flush")
    # The set's entry named the removed store, so it is cleared, not rolled
    # back to the older store that survived.
    inputs = s.inputs()
    s.alloc(inputs, [(LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_valid"][0] == 1 and got["pred_store_valid"][0] == 0 and kept[0] == 0,
           "LFST still names a store removed by the flush")
    inputs = s.inputs()
    again = s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0), (LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_sq_ptr"][2] == sq_ptr(again[0]), "store after the flush not predicted")
    # The store drains and its entry goes.
    await s.drain(h.sq_tail - h.sq_head)
    await s.idle(2)
    inputs = s.inputs()
    s.alloc(inputs, [(LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_valid"][0] == 1 and got["pred_store_valid"][0] == 0,
           "LFST still names a store that left the SQ")
    h.finish(150)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_with_trained_tables(dut):
    """Reset in the middle of training and of a prediction in flight forgets
    every set and store, and the first group after reset is not held."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    await s.trained(LOAD_A, STORE_A)
    inputs = s.inputs()
    s.alloc(inputs, [(STA, pc_for(STORE_A)), (STD, 0), (LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    inputs = s.inputs()
    s.train(inputs, LOAD_B, STORE_B)
    await h.cycle(inputs)
    await h.cycle(h.junk_inputs(random.Random(3)), reset=True)
    h.sq_head = h.sq_tail = h.lq_tail = 0
    inputs = s.inputs()
    s.alloc(inputs, [(STA, pc_for(STORE_A)), (LOAD, pc_for(LOAD_A)), (LOAD, pc_for(LOAD_B))])
    got = await h.cycle(inputs)
    expect(not any(got["alloc_hold"]) and got["alloc_block"] == 0,
           "trained state survived reset")
    await s.trained(LOAD_A, STORE_A)
    inputs = s.inputs()
    s.alloc(inputs, [(LOAD, pc_for(LOAD_A))])
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["pred_valid"][0] == 1 and got["pred_store_valid"][0] == 0,
           "LFST kept a store across reset")
    h.finish(80)


# RANDOM STIMULUS

KINDS = (LOAD, LOAD, LOAD, STA, STA, STD, LR, AMO, SC, FENCE)


async def random_run(dut, seed, cycles, train_rate, flush_rate, reset_rate=0.0, near_rate=0.0):
    h = Harness(dut)
    await h.start()
    s = Script(h)
    rng = random.Random(seed)
    # A few PCs on few rows, so sets form, merge and share rows.
    pool = [pc_for(rng.randrange(48) * 7 % 1024, salt=rng.randrange(4)) for _ in range(14)]
    for _ in range(cycles):
        if rng.random() < reset_rate:
            for _ in range(rng.randrange(1, 3)):
                await h.cycle(h.junk_inputs(rng), reset=True)
            h.sq_head = h.sq_tail = h.lq_tail = rng.randrange(4 * SQ_N)
            h.lq_tail = rng.randrange(4 * LQ_N)
            continue
        if rng.random() < 0.3:
            await s.drain(rng.randrange(1, 4))
        if rng.random() < flush_rate:
            await s.flush(rng.randrange(h.sq_head, h.sq_tail + 1))
            continue
        inputs = s.inputs()
        settled = h.sq_tail  # a near miss names a store allocated before this cycle
        if not h.model.block() and rng.random() < 0.7:
            lanes = []
            room = SQ_N - (h.sq_tail - h.sq_head)
            for _ in range(rng.randrange(1, ALLOC_LANES + 1)):
                kind = rng.choice(KINDS)
                if kind in (STA, AMO, SC):
                    if room == 0:
                        kind = LOAD
                    else:
                        room -= 1
                lanes.append((kind, rng.choice(pool)))
            s.alloc(inputs, lanes)
        if rng.random() < train_rate:
            s.train(inputs, ssit_index(rng.choice(pool)), ssit_index(rng.choice(pool)))
        for port in range(NEAR_PORTS if near_rate else 0):
            if rng.random() >= near_rate:
                continue
            if rng.random() < 0.3:
                s.near_left(inputs, ssit_index(rng.choice(pool)), ssit_index(rng.choice(pool)), port)
            elif settled > h.sq_head:
                s.near(inputs, ssit_index(rng.choice(pool)), rng.randrange(h.sq_head, settled), port)
        await h.cycle(inputs)
    return h


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_mixed(dut):
    h = await random_run(dut, seed=11, cycles=6000, train_rate=0.04, flush_rate=0.03)
    h.finish(50000, needed=("load held", "prediction with store", "store link",
                            "bypass inside the group", "training dropped", "flush"))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_heavy_training(dut):
    h = await random_run(dut, seed=12, cycles=4000, train_rate=0.3, flush_rate=0.01)
    h.finish(30000, needed=("training dropped",))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_near_misses(dut):
    h = await random_run(dut, seed=14, cycles=4000, train_rate=0.06, flush_rate=0.02,
                         near_rate=0.15)
    h.finish(30000, needed=("near-miss prediction", "near-miss training", "prediction with store",
                            "training dropped", "near miss on a store that left")
             + (("near misses on two ports",) if NEAR_PORTS > 1 else ()))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_reset_in_traffic(dut):
    h = await random_run(dut, seed=13, cycles=5000, train_rate=0.05, flush_rate=0.03,
                         reset_rate=0.004)
    h.finish(40000, needed=("load held", "prediction with store"))
