"""Store queue unit tests. Every cycle is compared with the reference model."""

import json
import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from store_queue_model import (ALLOC_LANES, AMO, ENTRY_KINDS, FENCE, LOAD, LR, MASK64,
                               NO_STD_KINDS, RETIRE_LANES, SC, SEQ_KINDS, STA, STA_FAULT,
                               STA_OK, STA_TLB_MISS, STD, StoreQueueModel, idle_inputs)

PARAMETERS = json.loads(os.environ["SQ_PARAMETERS"])
N = PARAMETERS["SQ_ENTRIES"]
PIPES = PARAMETERS["LOAD_PIPES"]
LQ_N = PARAMETERS["LQ_ENTRIES"]
ROB_ID_W = PARAMETERS["ROB_ID_W"]
PREG_W = PARAMETERS["PREG_W"]
SQ_IDX_W = (N - 1).bit_length()
SQ_PTR_W = SQ_IDX_W + 1
LQ_PTR_W = (LQ_N - 1).bit_length() + 1
ROB_IDS = 1 << ROB_ID_W
ROB_CAP = (ROB_IDS // 2) - 64  # unretired micro-ops kept well inside the ROB window
CLOCK_NS = 10

# Port packing: (port, lane width, lanes)
INPUT_LANES = {
    "alloc_valid": (1, ALLOC_LANES),
    "alloc_ptr": (SQ_PTR_W, ALLOC_LANES),
    "alloc_lq_ptr": (LQ_PTR_W, ALLOC_LANES),
    "alloc_kind": (3, ALLOC_LANES),
    "alloc_rob_id": (ROB_ID_W, ALLOC_LANES),
    "std_alloc_valid": (1, ALLOC_LANES),
    "std_alloc_ptr": (SQ_PTR_W, ALLOC_LANES),
    "alloc_pc": (64, ALLOC_LANES),
    "link_valid": (1, ALLOC_LANES),
    "link_sq_ptr": (SQ_PTR_W, ALLOC_LANES),
    "link_prev_valid": (1, ALLOC_LANES),
    "link_prev_sq_ptr": (SQ_PTR_W, ALLOC_LANES),
    "retire_valid": (1, RETIRE_LANES),
    "retire_kind": (3, RETIRE_LANES),
    "retire_rob_id": (ROB_ID_W, RETIRE_LANES),
    "filter_valid": (1, PIPES),
    "filter_ppn": (44, PIPES),
    "search_valid": (1, PIPES),
    "search_offset": (9, PIPES),
    "search_mask": (8, PIPES),
    "search_sq_ptr": (SQ_PTR_W, PIPES),
}
INPUT_WIDTHS = {
    "flush_valid": 1, "flush_rob_id": ROB_ID_W, "sta_valid": 1, "sta_idx": SQ_IDX_W,
    "sta_status": 2, "sta_va": 64, "sta_size": 2, "sta_dword": 53, "sta_mask": 8,
    "tlb_refill": 1, "std_valid": 1, "std_idx": SQ_IDX_W, "std_data": 64, "drain_ready": 1,
    "sta_cause": 5, "sta_amo_func": 4, "sta_dest": PREG_W, "sta_issue_sq_idx": SQ_IDX_W,
    "seq_done": 1,
}
OUTPUT_LANES = {
    "fwd_hit": 1, "fwd_sq_ptr": SQ_PTR_W, "fwd_cover": 1, "fwd_alone": 1, "fwd_data_valid": 1,
    "fwd_ppn": 44, "fwd_page_hint": 8, "fwd_data": 64,
}
OUTPUT_SCALARS = (
    "tail_ptr", "free", "head_ptr", "data_valid", "committed_empty", "drain_valid",
    "drain_dword", "drain_mask", "drain_data", "sta_replay_valid", "sta_issue_ready",
    "sta_replay_idx", "sta_replay_va", "sta_replay_size", "sta_replay_rob_id", "sta_lq_ptr",
    "sta_ptr", "sta_ssit_idx", "st_ready", "sta_issue_kind", "sta_replay_kind",
    "sta_replay_amo_func", "sta_replay_dest", "sq_head_valid", "sq_head_kind", "sq_head_rob_id",
    "sq_head_pending", "sq_head_addr_valid", "sq_head_fault", "sq_head_cause", "sq_head_va",
    "sq_head_dword", "sq_head_size", "sq_head_amo_func", "sq_head_dest", "sq_head_data_valid",
    "sq_head_data", "sq_barrier_valid", "sq_barrier_ptr",
)
STORE_CAUSES = (6, 7, 15)
RESET_VALUES = {
    "tail_ptr": 0, "free": N, "head_ptr": 0, "data_valid": 0, "committed_empty": 1,
    "drain_valid": 0, "sta_replay_valid": 0, "sta_issue_ready": 1, "st_ready": (1 << N) - 1,
    "sq_head_valid": 0, "sq_barrier_valid": 0,
}


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (lane * width)
    return word


def unpack(word, width, lanes):
    return [(word >> (lane * width)) & ((1 << width) - 1) for lane in range(lanes)]


def byte_mask(offset, size):
    return (((1 << (1 << size)) - 1) << offset) & 0xFF


def aligned_access(rng):
    """Random naturally aligned access: (byte offset, size, mask)."""
    size = rng.randrange(4)
    offset = rng.randrange(0, 8, 1 << size)
    return offset, size, byte_mask(offset, size)


class Harness:
    """Drives the ports each cycle, checks them against the model and records
    what the stimulus exercised."""

    def __init__(self, dut):
        self.dut = dut
        self.model = StoreQueueModel(N, PIPES, ROB_ID_W)
        self.cycle_count = 0
        self.checks = 0
        self.cover = Counter()
        self.got = None
        self.after_reset_edge = False
        self.trace = []
        assert len(dut.o_data_valid) == N, "SQ_ENTRIES differs from the built design"
        assert len(dut.o_fwd_hit) == PIPES, "LOAD_PIPES differs from the built design"

    async def start(self, reset_cycles=3):
        self.drive(self.junk_inputs(random.Random(reset_cycles)), reset=True)
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start())
        for _ in range(reset_cycles):
            await self.cycle(self.junk_inputs(random.Random(reset_cycles)), reset=True)

    def idle(self):
        return idle_inputs(PIPES)

    @staticmethod
    def junk_inputs(rng):
        inputs = idle_inputs(PIPES)
        for name, (width, lanes) in INPUT_LANES.items():
            inputs[name] = [rng.getrandbits(width) for _ in range(lanes)]
        for name, width in INPUT_WIDTHS.items():
            inputs[name] = rng.getrandbits(width)
        inputs["sta_status"] = rng.randrange(3)
        return inputs

    def drive(self, inputs, reset):
        dut = self.dut
        dut.i_rst_n.value = 0 if reset else 1
        for name, (width, _) in INPUT_LANES.items():
            getattr(dut, "i_" + name).value = pack(inputs[name], width)
        for name, width in INPUT_WIDTHS.items():
            getattr(dut, "i_" + name).value = inputs[name] & ((1 << width) - 1)

    def read(self):
        dut = self.dut
        got = {name: int(getattr(dut, "o_" + name).value) for name in OUTPUT_SCALARS}
        for name, width in OUTPUT_LANES.items():
            got[name] = unpack(int(getattr(dut, "o_" + name).value), width, PIPES)
        return got

    def compare(self, expected, got):
        errors = []
        for name, value in expected.items():
            if isinstance(value, list):
                for pipe, lane_value in enumerate(value):
                    if lane_value is None:
                        continue
                    self.checks += 1
                    if got[name][pipe] != lane_value:
                        errors.append(f"o_{name}[{pipe}] = {got[name][pipe]:#x}, "
                                      f"model {lane_value:#x}")
            elif value is not None:
                self.checks += 1
                if got[name] != value:
                    errors.append(f"o_{name} = {got[name]:#x}, model {value:#x}")
        if errors:
            for cycle, reset, inputs in self.trace:
                active = {k: v for k, v in inputs.items()
                          if (any(v) if isinstance(v, list) else v)}
                self.dut._log.error("cycle %d%s inputs %s", cycle, " reset" if reset else "",
                                    active)
            raise AssertionError(f"cycle {self.cycle_count}: " + "; ".join(errors))

    def record_cover(self, inputs, got):
        model = self.model
        for pipe in range(PIPES):
            fwd = model.forward[pipe]
            if fwd is None:
                continue
            self.cover["forward hit"] += 1
            self.cover["forward cover" if fwd.cover else "forward partial"] += 1
            if got["fwd_data_valid"][pipe]:
                self.cover["forward with data"] += 1
            else:
                self.cover["forward without data"] += 1
        for pipe in range(PIPES):
            if inputs["search_valid"][pipe]:
                snapshot = inputs["search_sq_ptr"][pipe]
                fwd = model.search(inputs, pipe)
                if fwd is not None and (fwd.ptr >> SQ_IDX_W) != (snapshot >> SQ_IDX_W):
                    self.cover["forward across the wrap"] += 1
                if (fwd is not None and inputs["sta_valid"]
                        and inputs["sta_idx"] == fwd.pos % N):
                    self.cover["forward from the S2 write"] += 1
                if fwd is not None and model.drains_now(fwd.pos, inputs):
                    self.cover["forward from the draining head"] += 1
                if inputs["flush_valid"]:
                    self.cover["search in a flush cycle"] += 1
        if got["drain_valid"] and not inputs["drain_ready"]:
            self.cover["drain backpressure"] += 1
        if got["drain_valid"] and inputs["drain_ready"]:
            self.cover["drain"] += 1
        head = model.head_slot()
        if head is not None and model.committed(model.head) and head.kind in SEQ_KINDS:
            self.cover["sequencer entry freed at the head"] += 1
        if got["sta_replay_valid"]:
            self.cover["replay"] += 1
        if inputs["sta_valid"] and inputs["sta_status"] == STA_TLB_MISS and inputs["tlb_refill"]:
            self.cover["refill in the miss cycle"] += 1
        if inputs["flush_valid"] and inputs["sta_valid"]:
            self.cover["STA write in a flush cycle"] += 1
        if model.free == 0:
            self.cover["queue full"] += 1
        for pos in model.in_queue():
            slot = model.slot_at(pos)
            if slot.link is not None and slot.link < model.head \
                    and model.slot_at(slot.link).pos != slot.link:
                self.cover["link to a store whose entry was reused"] += 1
            if slot.link is None or slot.link < model.head:
                continue
            if slot.ready:
                self.cover["linked store ready"] += 1
            elif slot.addr_valid and slot.data_valid:
                self.cover["linked store waits on its chain"] += 1
        if model.tail // N != model.head // N and model.tail % N:
            self.cover["queue across the wrap"] += 1

    async def cycle(self, inputs=None, reset=False):
        """One clock: drive, check the outputs, then advance the model at the
        rising edge."""
        if inputs is None:
            inputs = self.idle()
        await FallingEdge(self.dut.i_clk)
        self.trace = (self.trace + [(self.cycle_count, reset, inputs)])[-6:]
        self.drive(inputs, reset)
        await ReadOnly()
        got = self.read()
        if reset:
            if self.after_reset_edge:
                self.compare({**RESET_VALUES, "fwd_hit": [0] * PIPES}, got)
        else:
            self.compare(self.model.outputs(inputs), got)
            self.record_cover(inputs, got)
        self.got = got
        await RisingEdge(self.dut.i_clk)
        self.cycle_count += 1
        self.after_reset_edge = reset
        if reset:
            self.model.reset()
        else:
            self.model.step(inputs)
        if self.model.removed:
            self.cover["flush removal"] += 1
        return got

    async def run_until(self, condition, limit, what, inputs=None):
        """Idle cycles until condition() holds, failing after limit cycles."""
        for _ in range(limit):
            if condition():
                return
            await self.cycle(inputs() if inputs else None)
        raise AssertionError(f"watchdog: {what} did not happen within {limit} cycles")

    def finish(self, minimum_checks):
        assert self.checks >= minimum_checks, (
            f"only {self.checks} port values were compared")
        self.dut._log.info("compared %d port values over %d cycles; %s", self.checks,
                           self.cycle_count, dict(sorted(self.cover.items())))


# DIRECTED STIMULUS HELPERS

class Script:
    """Builds legal inputs for directed tests: ROB ids in program order, SQ
    positions from the model's tail, and store addresses."""

    def __init__(self, harness, first_seq=0):
        self.h = harness
        self.seq = first_seq
        self.lq_count = 0
        self.pending_std = None

    def rob(self, seq):
        return seq % ROB_IDS

    def alloc(self, inputs, kinds, pcs=None):
        """Allocate one group. Returns per lane a dict with seq, kind, pos
        (SQ position of the store the lane belongs to) and snapshot."""
        model = self.h.model
        lanes = []
        used = 0
        pending = self.pending_std
        for lane, kind in enumerate(kinds):
            rec = {"seq": self.seq, "kind": kind, "rob": self.rob(self.seq)}
            inputs["alloc_kind"][lane] = kind
            inputs["alloc_rob_id"][lane] = rec["rob"]
            if pcs is not None:
                inputs["alloc_pc"][lane] = pcs[lane]
            if kind in ENTRY_KINDS:
                rec["pos"] = model.tail + used
                inputs["alloc_valid"][lane] = 1
                inputs["alloc_ptr"][lane] = model.ptr(rec["pos"])
                inputs["alloc_lq_ptr"][lane] = self.lq_count % (2 * LQ_N)
                used += 1
                pending = None if kind in NO_STD_KINDS else rec["pos"]
            elif kind == STD:
                rec["pos"] = pending
                inputs["std_alloc_valid"][lane] = 1
                inputs["std_alloc_ptr"][lane] = model.ptr(rec["pos"])
                pending = None
            elif kind == LOAD:
                rec["snapshot"] = model.tail + used
                self.lq_count += 1
            self.seq += 1
            lanes.append(rec)
        self.pending_std = pending
        return lanes

    def sta(self, inputs, pos, status=STA_OK, ppn=0x12345, dword_in_page=0, offset=0,
            size=3, refill=False, cause=15, amo_func=0, dest=0):
        va = (0xABC0 << 32) | (ppn << 12) | (dword_in_page << 3) | offset
        inputs["sta_valid"] = 1
        inputs["sta_idx"] = pos % N
        inputs["sta_status"] = status
        inputs["sta_va"] = va
        inputs["sta_size"] = size
        inputs["sta_dword"] = (ppn << 9) | dword_in_page
        inputs["sta_mask"] = byte_mask(offset, size)
        inputs["sta_cause"] = cause
        inputs["sta_amo_func"] = amo_func
        inputs["sta_dest"] = dest
        if refill:
            inputs["tlb_refill"] = 1
        return va

    def link(self, inputs, lane, pos, prev=None):
        """Store-set link of the store at pos to the older store at prev."""
        model = self.h.model
        inputs["link_valid"][lane] = 1
        inputs["link_sq_ptr"][lane] = model.ptr(pos)
        inputs["link_prev_valid"][lane] = int(prev is not None)
        inputs["link_prev_sq_ptr"][lane] = model.ptr(prev) if prev is not None else 0

    def std(self, inputs, pos, data):
        inputs["std_valid"] = 1
        inputs["std_idx"] = pos % N
        inputs["std_data"] = data

    def retire(self, inputs, lanes):
        """lanes: list of (kind, rob id) in program order."""
        for lane, (kind, rob) in enumerate(lanes):
            inputs["retire_valid"][lane] = 1
            inputs["retire_kind"][lane] = kind
            inputs["retire_rob_id"][lane] = rob

    def search(self, inputs, pipe, snapshot, dword_in_page, offset=0, size=3):
        inputs["search_valid"][pipe] = 1
        inputs["search_sq_ptr"][pipe] = self.h.model.ptr(snapshot)
        inputs["search_offset"][pipe] = dword_in_page
        inputs["search_mask"][pipe] = byte_mask(offset, size)

    def flush(self, inputs, seq):
        inputs["flush_valid"] = 1
        inputs["flush_rob_id"] = self.rob(seq)
        self.seq = seq

    async def store(self, kind=STA):
        """Allocate one entry, with its STD unless it is an LR or a FENCE."""
        inputs = self.h.idle()
        if kind in NO_STD_KINDS:
            sta, std = self.alloc(inputs, [kind])[0], None
        else:
            sta, std = self.alloc(inputs, [kind, STD])
        await self.h.cycle(inputs)
        return sta, std

    async def complete(self, sta, limit=60):
        """Let the SQ drain up to the sequencer entry, then complete it."""
        h = self.h
        await h.run_until(lambda: h.model.head == sta["pos"], limit, "sequencer entry at the head",
                          lambda: {**h.idle(), "drain_ready": 1})
        inputs = h.idle()
        inputs["seq_done"] = 1
        await h.cycle(inputs)

    async def commit(self, records):
        """Retire the given entries and their STDs in order, four lanes a
        cycle. A FENCE, AMO, LR or SC is completed at the head first."""
        lanes = []

        async def retire_all():
            nonlocal lanes
            while lanes:
                inputs = self.h.idle()
                self.retire(inputs, lanes[:RETIRE_LANES])
                lanes = lanes[RETIRE_LANES:]
                await self.h.cycle(inputs)

        for sta, std in records:
            if sta["kind"] in SEQ_KINDS:
                await retire_all()
                await self.complete(sta)
            lanes.append((sta["kind"], sta["rob"]))
            if std is not None:
                lanes.append((STD, std["rob"]))
        await retire_all()


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


# DIRECTED TESTS

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_first_cycle(dut):
    """Reset with garbage on every input, then use every port in the first
    cycle after reset."""
    h = Harness(dut)
    await h.start(reset_cycles=1)
    rng = random.Random(7)
    for length in (1, 3):
        for _ in range(length):
            await h.cycle(h.junk_inputs(rng), reset=True)
        s = Script(h, first_seq=rng.randrange(ROB_IDS))
        inputs = h.idle()
        lanes = s.alloc(inputs, [STA, STD, LOAD, STA])
        s.search(inputs, 0, 0, 5)
        inputs["tlb_refill"] = 1
        inputs["drain_ready"] = 1
        got = await h.cycle(inputs)
        expect(got["free"] == N and got["sta_issue_ready"] == 1 and got["tail_ptr"] == 0,
               "first cycle after reset does not show an empty queue")
        inputs = h.idle()
        s.alloc(inputs, [STD])
        s.sta(inputs, lanes[0]["pos"], dword_in_page=5)
        s.std(inputs, lanes[0]["pos"], 0x1122334455667788)
        s.search(inputs, 0, 1, 5)
        got = await h.cycle(inputs)
        expect(got["free"] == N - 2 and got["tail_ptr"] == 2, "allocation not counted")
        expect(got["fwd_hit"][0] == 0, "search of an empty queue hit")
        got = await h.cycle()
        expect(got["fwd_hit"][0] == 1 and got["fwd_cover"][0] == 1,
               "store written in the search cycle was not selected")
        expect(got["fwd_data_valid"][0] == 1 and got["fwd_data"][0] == 0x1122334455667788,
               "store data not forwarded")
    h.finish(50)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def fill_orders(dut):
    """STA and STD in either order and in one cycle, with a covering load
    searching after each write."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    stores = []
    for _ in range(3):
        stores.append(await s.store())
    inputs = h.idle()
    loads = s.alloc(inputs, [LOAD])
    await h.cycle(inputs)
    snapshot = loads[0]["snapshot"]
    a, b, c = (sta["pos"] for sta, _ in stores)

    async def probe(write, expect_hit_pos, expect_data_valid, data=None):
        inputs = h.idle()
        write(inputs)
        s.search(inputs, 0, snapshot, 9)
        await h.cycle(inputs)
        got = await h.cycle()
        if expect_hit_pos is None:
            expect(got["fwd_hit"][0] == 0, "unexpected hit")
            return
        expect(got["fwd_hit"][0] == 1 and got["fwd_sq_ptr"][0] == h.model.ptr(expect_hit_pos),
               f"expected a hit on position {expect_hit_pos}")
        expect(got["fwd_data_valid"][0] == expect_data_valid, "data-valid wrong in E2")
        if data is not None:
            expect(got["fwd_data"][0] == data, "forwarded data wrong")

    # A: STA first, then STD written in the E1 cycle of a search.
    await probe(lambda i: s.sta(i, a, dword_in_page=9), a, 0)
    await probe(lambda i: s.std(i, a, 0xA0A0), a, 1, 0xA0A0)
    # B: STD first, no hit until its STA.
    await probe(lambda i: s.std(i, b, 0xB0B0), a, 1, 0xA0A0)
    await probe(lambda i: s.sta(i, b, dword_in_page=9), b, 1, 0xB0B0)
    # C: both in one cycle.
    await probe(lambda i: (s.sta(i, c, dword_in_page=9), s.std(i, c, 0xC0C0)), c, 1, 0xC0C0)
    await s.commit(stores)
    inputs = lambda: {**h.idle(), "drain_ready": 1}
    await h.run_until(lambda: h.model.head == h.model.tail, 20, "drain", inputs)
    h.finish(100)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def forward_select(dut):
    """Youngest older overlapping store, cover and partial, page number, and
    the entries that are never candidates."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    # Stores in program order: positions p0..p6.
    plan = [
        (STA, dict(ppn=0x111, dword_in_page=3, offset=0, size=3)),        # p0 dword
        (STA, dict(ppn=0x222, dword_in_page=3, offset=4, size=2)),        # p1 upper word
        (STA, dict(ppn=0x333, dword_in_page=4, offset=0, size=3)),        # p2 other dword
        (AMO, dict(ppn=0x444, dword_in_page=3, offset=0, size=3)),        # p3 atomic
        (SC, dict(ppn=0x555, dword_in_page=3, offset=0, size=3)),         # p4 atomic
        (STA, dict(ppn=0x666, dword_in_page=3, offset=0, size=3)),        # p5 faults
        (STA, dict(ppn=0x777, dword_in_page=3, offset=2, size=1)),        # p6 half
    ]
    records = []
    snapshots = []
    for kind, _ in plan:
        inputs = h.idle()
        sta, std, load = s.alloc(inputs, [kind, STD, LOAD])
        records.append((sta, std))
        snapshots.append(load["snapshot"])
        await h.cycle(inputs)
    for (kind, address), (sta, _) in zip(plan, records):
        inputs = h.idle()
        status = STA_FAULT if address["ppn"] == 0x666 else STA_OK
        s.sta(inputs, sta["pos"], status=status, **address)
        s.std(inputs, sta["pos"], 0x0102030405060708 + sta["pos"])
        await h.cycle(inputs)

    pos = [sta["pos"] for sta, _ in records]
    cases = [
        # (snapshot after store k, load offset, size, expected store index, cover)
        (6, 0, 3, 1, False),   # dword load: youngest older overlap is p1, partial
        (6, 0, 2, 0, True),    # low word: p1 does not overlap, p0 covers
        (6, 4, 2, 1, True),    # upper word: p1 covers
        (7, 2, 1, 6, True),    # half at 2: p6 covers
        (7, 0, 3, 6, False),   # dword after p6: partial on p6
        (1, 0, 3, 0, True),    # only p0 is older
        (0, 0, 3, None, None), # nothing older
    ]
    for after, offset, size, index, cover in cases:
        snapshot = pos[0] + after
        inputs = h.idle()
        s.search(inputs, PIPES - 1, snapshot, 3, offset, size)
        await h.cycle(inputs)
        got = await h.cycle()
        pipe = PIPES - 1
        if index is None:
            expect(got["fwd_hit"][pipe] == 0, "hit with no older store")
            continue
        expect(got["fwd_hit"][pipe] == 1, f"no hit for case {after, offset, size}")
        expect(got["fwd_sq_ptr"][pipe] == h.model.ptr(pos[index]),
               f"case {after, offset, size} selected {got['fwd_sq_ptr'][pipe]:#x}")
        expect(got["fwd_cover"][pipe] == int(cover), f"cover wrong for {after, offset, size}")
        expect(got["fwd_ppn"][pipe] == plan[index][1]["ppn"], "page number wrong")
        data = 0x0102030405060708 + pos[index]
        expect(got["fwd_data"][pipe] == (data << (8 * plan[index][1]["offset"])) & MASK64,
               "data not placed at its byte lanes")

    # Flush the faulted store and everything after it, retire the rest.
    inputs = h.idle()
    s.flush(inputs, records[5][0]["seq"])
    await h.cycle(inputs)
    await s.commit(records[:5])
    inputs = lambda: {**h.idle(), "drain_ready": 1}
    await h.run_until(lambda: h.model.head == h.model.tail, 30, "drain", inputs)
    h.finish(150)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def page_filter(dut):
    """A search whose page number is given a cycle ahead leaves out every
    older store on another page, whatever their number, and counts only the
    stores on its page for the lone-store answer. A store whose address is
    written in the filter's cycle stays a candidate."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    load_page, other = 0x7_0000_0042, 0x7_0000_0099
    pages = [load_page, other, other, load_page, other, other, other, other]
    records = []
    for _ in pages:
        inputs = h.idle()
        sta, std, load = s.alloc(inputs, [STA, STD, LOAD])
        records.append((sta, load))
        await h.cycle(inputs)
    pos = [sta["pos"] for sta, _ in records]
    for index, page in enumerate(pages[:-1]):
        inputs = h.idle()
        s.sta(inputs, pos[index], ppn=page, dword_in_page=0x24, offset=0, size=3)
        s.std(inputs, pos[index], 0x1111 * (index + 1))
        await h.cycle(inputs)
    pipe = PIPES - 1
    snapshot = pos[0] + len(pages)

    async def search(filter_ppn, write_last=False, snapshot=snapshot):
        inputs = h.idle()
        if filter_ppn is not None:
            inputs["filter_valid"][pipe] = 1
            inputs["filter_ppn"][pipe] = filter_ppn
        if write_last:
            s.sta(inputs, pos[-1], ppn=other, dword_in_page=0x24, offset=0, size=3)
        await h.cycle(inputs)
        inputs = h.idle()
        s.search(inputs, pipe, snapshot, 0x24, 0, 3)
        await h.cycle(inputs)
        return await h.cycle()

    got = await search(None)
    expect(got["fwd_sq_ptr"][pipe] == h.model.ptr(pos[6]) and not got["fwd_alone"][pipe],
           "unfiltered search does not select the youngest store on any page")
    got = await search(load_page)
    expect(got["fwd_hit"][pipe] and got["fwd_sq_ptr"][pipe] == h.model.ptr(pos[3]) and
           got["fwd_ppn"][pipe] == load_page and not got["fwd_alone"][pipe],
           "filtered search does not pass every store on another page in one search")
    got = await search(other)
    expect(got["fwd_sq_ptr"][pipe] == h.model.ptr(pos[6]), "filter on the other page")
    got = await search(load_page, write_last=True)
    expect(got["fwd_sq_ptr"][pipe] == h.model.ptr(pos[7]) and got["fwd_ppn"][pipe] == other,
           "store written in the filter's cycle is not a candidate")
    got = await search(load_page, snapshot=pos[3])
    expect(got["fwd_sq_ptr"][pipe] == h.model.ptr(pos[0]) and got["fwd_alone"][pipe],
           "lone store on the load's page is not alone among stores on other pages")
    got = await search(None, snapshot=pos[3])
    expect(got["fwd_sq_ptr"][pipe] == h.model.ptr(pos[2]) and not got["fwd_alone"][pipe],
           "unfiltered search does not count the stores on other pages")
    h.finish(40)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def sta_to_load_distance(dut):
    """Sweep the cycle of a load's E1 against the cycle of an older store's
    address write, from three cycles before to three after, on every pipe."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    for pipe in range(PIPES):
        for distance in range(-3, 4):
            inputs = h.idle()
            sta, std, load = s.alloc(inputs, [STA, STD, LOAD])
            await h.cycle(inputs)
            inputs = h.idle()
            s.std(inputs, sta["pos"], 0x5A5A)
            await h.cycle(inputs)
            search_at = 3
            write_at = search_at - distance
            result = None
            for t in range(8):
                inputs = h.idle()
                if t == write_at:
                    s.sta(inputs, sta["pos"], dword_in_page=0x1F0, offset=0, size=3)
                if t == search_at:
                    s.search(inputs, pipe, load["snapshot"], 0x1F0)
                got = await h.cycle(inputs)
                if t == search_at + 1:
                    result = got["fwd_hit"][pipe]
            expect(result == int(distance >= 0),
                   f"pipe {pipe} distance {distance}: hit {result}")
            await s.commit([(sta, std)])
            await h.run_until(lambda: h.model.head == h.model.tail, 10, "drain",
                              lambda: {**h.idle(), "drain_ready": 1})
    h.finish(100)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def bypass_status_against_stored(dut):
    """An address written in the search cycle with each DTLB outcome, between
    an older and a younger store of the same doubleword, at every head
    position, so the written entry meets stored ones on both laps. The older
    store covers the low word and the younger one the whole doubleword, so
    pipe 1's upper-word load meets the written entry below its pick."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    statuses = (STA_OK, STA_FAULT, STA_TLB_MISS)
    for shift in range(N + 3):
        records = []
        for _ in range(3):
            inputs = h.idle()
            records.append(s.alloc(inputs, [STA, STD]))
            await h.cycle(inputs)
        pos = [sta["pos"] for sta, _ in records]
        for index, size in ((0, 2), (2, 3)):
            inputs = h.idle()
            s.sta(inputs, pos[index], ppn=0x50 + index, dword_in_page=5, offset=0, size=size)
            s.std(inputs, pos[index], 0x1111 * (index + 1))
            await h.cycle(inputs)

        status = statuses[shift % len(statuses)]
        inputs = h.idle()
        s.sta(inputs, pos[1], status=status, ppn=0x51, dword_in_page=5, offset=4, size=2)
        s.search(inputs, 0, pos[1] + 1, 5, 0, 3)
        if PIPES > 1:
            s.search(inputs, 1, pos[2] + 1, 5, 4, 2)
        await h.cycle(inputs)
        got = await h.cycle()
        expect(got["fwd_hit"][0] == 1, f"shift {shift}: no hit on pipe 0")
        chosen = pos[1] if status == STA_OK else pos[0]
        expect(got["fwd_sq_ptr"][0] == h.model.ptr(chosen),
               f"shift {shift} status {status}: pipe 0 selected {got['fwd_sq_ptr'][0]:#x}")
        expect(got["fwd_cover"][0] == 0, f"shift {shift}: pipe 0 cover")
        expect(got["fwd_alone"][0] == int(status != STA_OK), f"shift {shift}: pipe 0 alone")
        if PIPES > 1:
            expect(got["fwd_sq_ptr"][1] == h.model.ptr(pos[2]),
                   f"shift {shift}: pipe 1 selected {got['fwd_sq_ptr'][1]:#x}")
            expect(got["fwd_alone"][1] == int(status != STA_OK), f"shift {shift}: pipe 1 alone")

        # Commit the oldest store and flush the others, so the head moves on by one.
        await s.commit(records[:1])
        await h.run_until(lambda: h.model.committed_empty(), 20, "drain",
                          lambda: {**h.idle(), "drain_ready": 1})
        inputs = h.idle()
        s.flush(inputs, records[1][0]["seq"])
        await h.cycle(inputs)
    expect(h.cover["forward from the S2 write"] > 0, "no select of the S2 write")
    expect(h.cover["forward across the wrap"] > 0, "no select across the wrap")
    h.finish(500)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def wrap_and_age(dut):
    """Fill the queue at every head position, so the youngest older select
    sees its candidates on one lap, on the other, and split across the wrap."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    rng = random.Random(3)
    for shift in range(N // 2 + 3):
        records = []
        while h.model.free:
            inputs = h.idle()
            sta, std = s.alloc(inputs, [STA, STD])
            records.append((sta, std))
            await h.cycle(inputs)
        for sta, _ in records:
            inputs = h.idle()
            s.sta(inputs, sta["pos"], dword_in_page=rng.choice((1, 2)), offset=0, size=3)
            s.std(inputs, sta["pos"], sta["pos"])
            snapshot = rng.randrange(h.model.head, h.model.tail + 1)
            s.search(inputs, rng.randrange(PIPES), snapshot, rng.choice((1, 2)))
            await h.cycle(inputs)
        for _ in range(N):
            inputs = h.idle()
            for pipe in range(PIPES):
                snapshot = rng.randrange(h.model.head, h.model.tail + 1)
                s.search(inputs, pipe, snapshot, rng.choice((1, 2)))
            await h.cycle(inputs)
        # Commit one to five stores and flush the rest, so the head moves on.
        await s.commit(records[:1 + shift % 5])
        rest = records[1 + shift % 5:]
        await h.run_until(lambda: h.model.committed_empty(), 20, "drain",
                          lambda: {**h.idle(), "drain_ready": 1})
        inputs = h.idle()
        if rest:
            s.flush(inputs, rest[0][0]["seq"])
        await h.cycle(inputs)
    expect(h.cover["forward across the wrap"] > 0, "no select across the wrap")
    h.finish(1000)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def retire_interleavings(dut):
    """STA and STD halves retire in every lane arrangement, and an entry is
    committed only when both have retired. LR and FENCE commit at their own
    retire, AMO and SC with their STD, each after its completion."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    rng = random.Random(11)
    for round_number in range(60):
        inputs = h.idle()
        kinds = rng.choice(([STA, STD, STA, STD], [STA, STD, LOAD], [AMO, STD, SC, STD],
                            [STA, LOAD, STD], [LR, FENCE, STA, STD], [FENCE, AMO, STD, LR],
                            [SC, STD, FENCE]))
        lanes = s.alloc(inputs, kinds)
        await h.cycle(inputs)
        addressed = [r for r in lanes if r["kind"] in (STA, AMO, SC, LR)]
        for sta in addressed:
            inputs = h.idle()
            s.sta(inputs, sta["pos"], dword_in_page=round_number, offset=0, size=3)
            if sta["kind"] != LR:
                s.std(inputs, sta["pos"], round_number)
            await h.cycle(inputs)
        # Retire in program order with random lane splits and idle cycles. A
        # pending entry first drains to the head and is completed there.
        pending = sorted(lanes, key=lambda r: r["seq"])
        while pending:
            inputs = h.idle()
            inputs["drain_ready"] = int(rng.random() < 0.5)
            blocked = next((i for i, r in enumerate(pending) if r["kind"] in SEQ_KINDS
                            and h.model.slot_at(r["pos"]).pending), len(pending))
            if blocked == 0:
                inputs["seq_done"] = int(h.model.head == pending[0]["pos"])
                await h.cycle(inputs)
                continue
            take = rng.randrange(0, min(RETIRE_LANES, blocked) + 1)
            s.retire(inputs, [(r["kind"], r["rob"]) for r in pending[:take]])
            pending = pending[take:]
            await h.cycle(inputs)
        await h.run_until(lambda: h.model.head == h.model.tail, 20, "drain",
                          lambda: {**h.idle(), "drain_ready": 1})
    h.finish(500)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def drain_backpressure(dut):
    """Committed stores wait for ready with a stable request, and atomics
    leave without a drain."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    records = []
    for index, kind in enumerate((STA, AMO, STA, SC, STA, STA)):
        inputs = h.idle()
        sta, std = s.alloc(inputs, [kind, STD])
        await h.cycle(inputs)
        inputs = h.idle()
        s.sta(inputs, sta["pos"], dword_in_page=7, offset=0, size=3)
        s.std(inputs, sta["pos"], 0x1000 + index)
        await h.cycle(inputs)
        records.append((sta, std))
    inputs = h.idle()
    load = s.alloc(inputs, [LOAD])[0]
    await h.cycle(inputs)
    # Stores retire in order. An atomic retires only after the sequencer has
    # completed it at the SQ head.
    waiting = list(records)
    drained = []
    for t in range(80):
        inputs = h.idle()
        inputs["drain_ready"] = int(t >= 10 and t % 3 == 0)
        if t == 30:
            s.search(inputs, 0, load["snapshot"], 7)
        head = h.model.head_slot()
        if head is not None and head.pending:
            inputs["seq_done"] = 1
        elif waiting and not h.model.slot_at(waiting[0][0]["pos"]).pending:
            sta, std = waiting.pop(0)
            s.retire(inputs, [(sta["kind"], sta["rob"]), (STD, std["rob"])])
        got = await h.cycle(inputs)
        if got["drain_valid"] and inputs["drain_ready"]:
            drained.append(got["drain_data"])
    expect(not waiting and h.model.head == h.model.tail, "stores left in the queue")
    expect(drained == [0x1000, 0x1002, 0x1004, 0x1005], f"drained {drained}")
    expect(h.cover["drain backpressure"] >= 10, "no backpressure seen")
    h.finish(300)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def drain_during_search(dut):
    """The head drains at the end of a load's E1. The load still selects it
    and reads its data in E2."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    inputs = h.idle()
    sta, std, load = s.alloc(inputs, [STA, STD, LOAD])
    await h.cycle(inputs)
    inputs = h.idle()
    s.sta(inputs, sta["pos"], ppn=0xFEED, dword_in_page=0x55, offset=4, size=2)
    s.std(inputs, sta["pos"], 0xCAFEF00D)
    await h.cycle(inputs)
    await s.commit([(sta, std)])
    inputs = h.idle()
    inputs["drain_ready"] = 1
    s.search(inputs, 0, load["snapshot"], 0x55, 4, 2)
    got = await h.cycle(inputs)
    expect(got["drain_valid"] == 1, "store did not drain")
    got = await h.cycle()
    expect(got["fwd_hit"][0] == 1 and got["fwd_data_valid"][0] == 1, "draining head lost")
    expect(got["fwd_data"][0] == 0xCAFEF00D << 32 and got["fwd_ppn"][0] == 0xFEED,
           "draining head read wrong")
    expect(got["head_ptr"] == h.model.ptr(sta["pos"] + 1), "head did not advance")
    h.finish(50)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def flush_cases(dut):
    """Flush in the cycle of a search, an STA write and a retire, flush past
    committed stores whose ROB ids alias the flush id, and flush of a full
    queue."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    records = []
    for index in range(6):
        inputs = h.idle()
        records.append(s.alloc(inputs, [STA, STD, LOAD]))
        await h.cycle(inputs)
    for index, (sta, std, load) in enumerate(records[:3]):
        inputs = h.idle()
        s.sta(inputs, sta["pos"], dword_in_page=2, offset=0, size=3)
        s.std(inputs, sta["pos"], index)
        await h.cycle(inputs)

    # Flush from store 4. In the same cycle store 3 writes its address, a load
    # younger than store 3 searches, and store 0 retires both halves.
    inputs = h.idle()
    s.flush(inputs, records[4][0]["seq"])
    s.sta(inputs, records[3][0]["pos"], dword_in_page=2, offset=0, size=3)
    s.search(inputs, 0, records[3][2]["snapshot"], 2)
    s.retire(inputs, [(STA, records[0][0]["rob"]), (STD, records[0][1]["rob"])])
    await h.cycle(inputs)
    got = await h.cycle()
    expect(got["tail_ptr"] == h.model.ptr(records[4][0]["pos"]), "tail not moved back")
    expect(got["fwd_hit"][0] == 1 and got["fwd_sq_ptr"][0] == h.model.ptr(records[3][0]["pos"]),
           "search in the flush cycle missed the STA written in it")
    expect(got["committed_empty"] == 0, "retire in the flush cycle lost")

    # Commit stores 1 to 3 and hold all four at the head. ROB ids then run a
    # whole lap on, and a new store takes the id of store 0.
    inputs = h.idle()
    s.std(inputs, records[3][0]["pos"], 3)
    await h.cycle(inputs)
    await s.commit([(sta, std) for sta, std, _ in records[1:4]])
    s.seq = records[0][0]["seq"] + ROB_IDS
    inputs = h.idle()
    aliased = s.alloc(inputs, [STA, STD, STA, STD])
    await h.cycle(inputs)
    expect(aliased[0]["rob"] == records[0][0]["rob"], "ROB id did not alias")
    inputs = h.idle()
    s.flush(inputs, aliased[0]["seq"])
    await h.cycle(inputs)
    expect(h.model.tail == records[3][0]["pos"] + 1, "flush removed committed stores")
    got = await h.cycle()
    expect(got["tail_ptr"] == h.model.ptr(records[3][0]["pos"] + 1), "tail wrong after flush")
    await h.run_until(lambda: h.model.head == h.model.tail, 10, "drain",
                      lambda: {**h.idle(), "drain_ready": 1})

    # Fill the queue and flush every entry.
    first = None
    while h.model.free:
        inputs = h.idle()
        lanes = s.alloc(inputs, [STA, STD])
        first = first or lanes[0]
        await h.cycle(inputs)
    inputs = h.idle()
    s.flush(inputs, first["seq"])
    await h.cycle(inputs)
    got = await h.cycle()
    expect(got["free"] == N and got["tail_ptr"] == got["head_ptr"], "full queue not flushed")
    h.finish(100)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def tlb_miss_replay(dut):
    """DTLB misses wait for a refill in the miss cycle or later, replay oldest
    first one a cycle with issue ready low, may miss again, and a flush drops
    waiting and picked entries."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    records = []
    for _ in range(6):
        inputs = h.idle()
        records.append(s.alloc(inputs, [STA, STD]))
        await h.cycle(inputs)
    pos = [sta["pos"] for sta, _ in records]
    vas = {}
    # Store 1 misses with a refill in its own cycle and replays without a
    # later refill. Stores 4, 2 and 0 then miss and wait.
    inputs = h.idle()
    vas[1] = s.sta(inputs, pos[1], status=STA_TLB_MISS, ppn=0x41, dword_in_page=1,
                   offset=2, size=1, refill=True)
    await h.cycle(inputs)
    seen = []
    for index in (4, 2, 0):
        inputs = h.idle()
        vas[index] = s.sta(inputs, pos[index], status=STA_TLB_MISS, ppn=0x40 + index,
                           dword_in_page=index, offset=0, size=3)
        got = await h.cycle(inputs)
        if got["sta_replay_valid"]:
            seen.append(got["sta_replay_idx"])
    for _ in range(3):
        got = await h.cycle()
        if got["sta_replay_valid"]:
            seen.append(got["sta_replay_idx"])
    expect(seen == [pos[1] % N], f"refill in the miss cycle: replays {seen}")
    inputs = h.idle()
    inputs["tlb_refill"] = 1
    await h.cycle(inputs)
    for _ in range(6):
        got = await h.cycle()
        if got["sta_replay_valid"]:
            seen.append(got["sta_replay_idx"])
            expect(got["sta_issue_ready"] == 0, "issue ready high in a replay cycle")
            index = [p % N for p in pos].index(got["sta_replay_idx"])
            expect(got["sta_replay_va"] == vas[index], "replay VA wrong")
            expect(got["sta_replay_rob_id"] == records[index][0]["rob"], "replay ROB id wrong")
    expect(seen == [pos[i] % N for i in (1, 0, 2, 4)], f"replay order {seen}")
    # Replayed 0 misses again, 2 resolves, 4 and 1 fault-free OK.
    for index, status in ((1, STA_OK), (0, STA_TLB_MISS), (2, STA_OK), (4, STA_TLB_MISS)):
        inputs = h.idle()
        s.sta(inputs, pos[index], status=status, ppn=0x40 + index, dword_in_page=index)
        await h.cycle(inputs)
    # Store 3 misses too. A refill makes 0, 3 and 4 ready; the flush from
    # store 3 lands in the cycle that picks 0, so 0 still replays and 3 and 4
    # are dropped.
    inputs = h.idle()
    s.sta(inputs, pos[3], status=STA_TLB_MISS, ppn=0x43, dword_in_page=3, refill=True)
    await h.cycle(inputs)
    inputs = h.idle()
    s.flush(inputs, records[3][0]["seq"])
    await h.cycle(inputs)
    seen = []
    for _ in range(6):
        got = await h.cycle()
        if got["sta_replay_valid"]:
            seen.append(got["sta_replay_idx"])
    expect(seen == [pos[0] % N], f"replays after the flush {seen}")
    h.finish(100)


# SEQUENCER ENTRIES

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def sequencer_entries(dut):
    """Every kind takes its entry and counts against the free count. The head
    view follows each entry, the STA port reads each kind, FENCE and LR commit
    at their own retire, AMO and SC with their STD, and none of them drains."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    inputs = h.idle()
    lanes = s.alloc(inputs, [STA, STD, LR, FENCE])
    got = await h.cycle(inputs)
    expect(got["free"] == N, "free count moved in the allocation cycle")
    inputs = h.idle()
    lanes += s.alloc(inputs, [AMO, STD, SC, STD])
    got = await h.cycle(inputs)
    expect(got["free"] == N - 3, f"free count {got['free']} after STA, LR and FENCE")
    got = await h.cycle()
    expect(got["free"] == N - 5, f"free count {got['free']} after AMO and SC")
    entries = [r for r in lanes if r["kind"] in ENTRY_KINDS]
    expect([r["pos"] for r in entries] == list(range(5)), "entries not in allocation order")
    for record in entries:
        inputs = h.idle()
        inputs["sta_issue_sq_idx"] = record["pos"] % N
        got = await h.cycle(inputs)
        expect(got["sta_issue_kind"] == record["kind"], f"issue kind of {record['kind']}")

    sta, lr, fence, amo, sc = entries
    stds = {r["pos"]: r for r in lanes if r["kind"] == STD}
    inputs = h.idle()
    s.sta(inputs, sta["pos"], dword_in_page=4)
    s.std(inputs, sta["pos"], 0x44)
    await h.cycle(inputs)
    inputs = h.idle()
    s.sta(inputs, lr["pos"], ppn=0x51, dword_in_page=5, offset=4, size=2, dest=0x35)
    await h.cycle(inputs)
    inputs = h.idle()
    s.sta(inputs, amo["pos"], ppn=0x52, dword_in_page=6, amo_func=7, dest=0x9C)
    s.std(inputs, amo["pos"], 0xA0A0)
    await h.cycle(inputs)
    inputs = h.idle()
    s.sta(inputs, sc["pos"], ppn=0x53, dword_in_page=7, offset=4, size=2, dest=0x11)
    s.std(inputs, sc["pos"], 0x5C5C)
    got = await h.cycle(inputs)
    expect(got["sq_head_valid"] and got["sq_head_kind"] == STA and not got["sq_head_pending"],
           "store not at the head")
    expect(got["sq_barrier_valid"] and got["sq_barrier_ptr"] == h.model.ptr(lr["pos"]),
           "barrier does not name the LR")

    # The store drains, then each sequencer entry reaches the head.
    await s.commit([(sta, stds[sta["pos"]])])
    drained = 0
    for record, address in ((lr, (0x51 << 9) | 5), (fence, None), (amo, (0x52 << 9) | 6),
                            (sc, (0x53 << 9) | 7)):
        got = await h.run_until(lambda: h.model.head == record["pos"], 10, "entry at the head",
                                lambda: {**h.idle(), "drain_ready": 1})
        inputs = h.idle()
        inputs["drain_ready"] = 1
        got = await h.cycle(inputs)
        drained += got["drain_valid"]
        expect(got["sq_head_kind"] == record["kind"] and got["sq_head_pending"] == 1
               and got["sq_head_rob_id"] == record["rob"], f"head view of {record['kind']}")
        expect(got["sq_barrier_ptr"] == h.model.ptr(record["pos"]), "barrier not at the head")
        expect(got["sq_head_addr_valid"] == int(address is not None), "address-valid wrong")
        if address is not None:
            expect(got["sq_head_dword"] == address, "head dword wrong")
        std = stds.get(record["pos"])
        lanes_to_retire = [(record["kind"], record["rob"])]
        if std is not None:
            lanes_to_retire.append((STD, std["rob"]))
        inputs = h.idle()
        inputs["seq_done"] = 1
        await h.cycle(inputs)
        inputs = h.idle()
        s.retire(inputs, lanes_to_retire)
        await h.cycle(inputs)
        got = await h.cycle({**h.idle(), "drain_ready": 1})
        expect(got["committed_empty"] == 0 and got["drain_valid"] == 0,
               f"committed {record['kind']} not freed without a drain")
    got = await h.cycle()
    got = await h.cycle()
    expect(got["free"] == N and got["sq_head_valid"] == 0 and got["sq_barrier_valid"] == 0,
           "queue not empty after the sequencer entries")
    expect(drained == 0, "a sequencer entry drained")
    h.finish(500)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def sequencer_head_view(dut):
    """A faulted entry shows its cause and whole VA, a translated one its
    dword, page offset, size, function, destination and STD data. A DTLB miss
    of an AMO replays with its kind, function and destination."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    amo, amo_std = await s.store(AMO)
    lr, _ = await s.store(LR)
    sc, sc_std = await s.store(SC)
    inputs = h.idle()
    va = s.sta(inputs, amo["pos"], status=STA_TLB_MISS, ppn=0x77, dword_in_page=0x1F0, offset=4,
               size=2, amo_func=8, dest=0xE1, refill=True)
    s.std(inputs, amo["pos"], 0x1234_5678_9ABC_DEF0)
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(got["sta_replay_valid"] and got["sta_replay_kind"] == AMO and
           got["sta_replay_amo_func"] == 8 and got["sta_replay_dest"] == 0xE1 and
           got["sta_replay_va"] == va, "AMO replay lost its kind, function or destination")
    got = await h.cycle()
    expect(got["sq_head_addr_valid"] == 0, "AMO in replay shows an address")
    inputs = h.idle()
    s.sta(inputs, amo["pos"], ppn=0x78, dword_in_page=0x1F0, offset=4, size=2, amo_func=8,
          dest=0xE1)
    got = await h.cycle(inputs)
    got = await h.cycle()
    expect(got["sq_head_addr_valid"] and not got["sq_head_fault"], "AMO address not written")
    expect(got["sq_head_dword"] == (0x78 << 9) | 0x1F0, "AMO dword wrong")
    expect(got["sq_head_va"] == (0x1F0 << 3) | 4, f"page offset {got['sq_head_va']:#x}")
    expect(got["sq_head_size"] == 2 and got["sq_head_amo_func"] == 8 and
           got["sq_head_dest"] == 0xE1, "AMO size, function or destination wrong")
    expect(got["sq_head_data_valid"] and got["sq_head_data"] == 0x1234_5678_9ABC_DEF0,
           "AMO operand wrong")
    await s.commit([(amo, amo_std)])

    # The LR faults: cause and whole VA for the exception.
    for cause in (6, 13 ^ 2, 7):
        inputs = h.idle()
        va = s.sta(inputs, lr["pos"], status=STA_FAULT, ppn=0x9999, dword_in_page=3, offset=1,
                   size=2, cause=cause, dest=0x42)
        got = await h.cycle(inputs)
        got = await h.cycle()
        expect(got["sq_head_kind"] == LR and got["sq_head_fault"] == 1 and
               got["sq_head_addr_valid"] == 1, "LR fault not shown")
        expect(got["sq_head_cause"] == cause and got["sq_head_va"] == va,
               f"cause {got['sq_head_cause']} or VA {got['sq_head_va']:#x} of the fault wrong")
        # The ROB flushes the faulted LR and sends it again.
        inputs = h.idle()
        s.flush(inputs, lr["seq"])
        await h.cycle(inputs)
        got = await h.cycle()
        expect(got["sq_head_valid"] == 0 and got["free"] == N, "flush did not remove the LR")
        lr, _ = await s.store(LR)
    h.finish(200)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def sequencer_barrier_pointer(dut):
    """The barrier pointer names the oldest pending entry two cycles after
    allocation, moves on in the cycle of a completion, follows the wrap and
    drops entries removed by a flush."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    rng = random.Random(5)
    for lap in range(3):
        # Move the head to a random place so that the entries cross the wrap.
        while h.model.tail % N != (N - 2 + lap) % N:
            record = await s.store()
            inputs = h.idle()
            s.sta(inputs, record[0]["pos"], dword_in_page=lap)
            s.std(inputs, record[0]["pos"], lap)
            await h.cycle(inputs)
            await s.commit([record])
            await h.run_until(lambda: h.model.head == h.model.tail, 10, "drain",
                              lambda: {**h.idle(), "drain_ready": 1})
        records = []
        inputs = h.idle()
        lanes = s.alloc(inputs, [STA, STD, FENCE, LR])
        records += [(lanes[0], lanes[1]), (lanes[2], None), (lanes[3], None)]
        got = await h.cycle(inputs)
        expect(got["sq_barrier_valid"] == 0, "barrier before allocation")
        inputs = h.idle()
        lanes = s.alloc(inputs, [AMO, STD, FENCE])
        s.sta(inputs, records[0][0]["pos"], dword_in_page=lap)
        s.std(inputs, records[0][0]["pos"], lap)
        records += [(lanes[0], lanes[1]), (lanes[2], None)]
        got = await h.cycle(inputs)
        expect(got["sq_barrier_valid"] == 0, "barrier one cycle after allocation")
        got = await h.cycle()
        fence = records[1][0]
        expect(got["sq_barrier_valid"] == 1 and got["sq_barrier_ptr"] == h.model.ptr(fence["pos"]),
               "barrier two cycles after allocation")
        if h.model.ptr(fence["pos"]) >> SQ_IDX_W != h.model.ptr(records[-1][0]["pos"]) >> SQ_IDX_W:
            h.cover["pending entries across the wrap"] += 1

        # Complete the FENCE at the head: the pointer names the LR in the
        # completion cycle and stays there.
        await s.commit(records[:1])
        await h.run_until(lambda: h.model.head == fence["pos"], 60, "FENCE at the head",
                          lambda: {**h.idle(), "drain_ready": 1})
        inputs = h.idle()
        inputs["seq_done"] = 1
        got = await h.cycle(inputs)
        lr = records[2][0]
        expect(got["sq_barrier_valid"] == 1 and got["sq_barrier_ptr"] == h.model.ptr(lr["pos"]),
               "barrier still names the FENCE in its completion cycle")
        got = await h.cycle()
        expect(got["sq_barrier_ptr"] == h.model.ptr(lr["pos"]), "barrier went back to the FENCE")
        inputs = h.idle()
        s.retire(inputs, [(FENCE, fence["rob"])])
        got = await h.cycle(inputs)
        lr = records[2][0]
        expect(got["sq_barrier_ptr"] == h.model.ptr(lr["pos"]), "barrier did not move on")

        # Flush from the AMO or from the LR.
        victim = rng.choice((records[2], records[3]))[0]
        inputs = h.idle()
        s.flush(inputs, victim["seq"])
        await h.cycle(inputs)
        await h.cycle()
        got = await h.cycle()
        if victim is lr:
            expect(got["sq_barrier_valid"] == 0, "barrier after its entries were flushed")
        else:
            expect(got["sq_barrier_valid"] == 1 and got["sq_barrier_ptr"] == h.model.ptr(lr["pos"]),
                   "barrier lost the LR older than the flush")
            inputs = h.idle()
            s.flush(inputs, lr["seq"])
            await h.cycle(inputs)
    expect(h.cover["pending entries across the wrap"] > 0, "no pending entries across the wrap")
    h.finish(300)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def sequencer_barrier_release(dut):
    """In the cycle of a completion the barrier pointer names the next pending
    entry, including one allocated in the cycle before. One allocated in the
    completion cycle itself shows two cycles later, as after any allocation."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    for kind in (FENCE, LR, AMO, SC):
        for gap in (1, 0):
            inputs = h.idle()
            first = s.alloc(inputs, [kind] if kind in (FENCE, LR) else [kind, STD])[0]
            await h.cycle(inputs)
            await h.run_until(lambda: h.model.head == first["pos"], 60, "barrier at the head",
                              lambda: {**h.idle(), "drain_ready": 1})
            await h.cycle()
            got = await h.cycle()
            expect(got["sq_barrier_valid"] == 1 and
                   got["sq_barrier_ptr"] == h.model.ptr(first["pos"]), "barrier not at the head")
            inputs = h.idle()
            second = s.alloc(inputs, [STA, STD, LR])[2]
            if gap:
                await h.cycle(inputs)
                inputs = h.idle()
            inputs["seq_done"] = 1
            got = await h.cycle(inputs)
            if gap:
                expect(got["sq_barrier_valid"] == 1 and
                       got["sq_barrier_ptr"] == h.model.ptr(second["pos"]),
                       f"completion of kind {kind} did not move the barrier in its own cycle")
            else:
                expect(got["sq_barrier_valid"] == 0,
                       f"completion of kind {kind} left the barrier on the completed entry")
            got = await h.cycle()
            expect(got["sq_barrier_valid"] == gap, "barrier one cycle after the completion")
            got = await h.cycle()
            expect(got["sq_barrier_valid"] == 1 and
                   got["sq_barrier_ptr"] == h.model.ptr(second["pos"]),
                   "barrier does not name the LR two cycles after the completion")
            inputs = h.idle()
            s.flush(inputs, first["seq"])
            await h.cycle(inputs)
            await h.cycle()
    h.finish(100)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def atomic_entries_never_forward(dut):
    """Design-review finding 10: an AMO, SC or LR entry with its address and
    data is never selected by a younger load, also in the cycle its address is
    written, and the select passes over it to an older store."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    older, older_std = await s.store()
    inputs = h.idle()
    s.sta(inputs, older["pos"], ppn=0x10, dword_in_page=0x42)
    s.std(inputs, older["pos"], 0x0BAD)
    await h.cycle(inputs)
    for kind in (AMO, SC, LR):
        sta, std = await s.store(kind)
        inputs = h.idle()
        load = s.alloc(inputs, [LOAD])[0]
        await h.cycle(inputs)
        if std is not None:
            inputs = h.idle()
            s.std(inputs, sta["pos"], 0xFFFF_0000 + kind)
            await h.cycle(inputs)
        # Search in the cycle of the address write, then after it.
        for when in ("write", "after"):
            inputs = h.idle()
            if when == "write":
                s.sta(inputs, sta["pos"], ppn=0x10, dword_in_page=0x42, amo_func=1, dest=kind)
            s.search(inputs, 0, load["snapshot"], 0x42)
            await h.cycle(inputs)
            got = await h.cycle()
            expect(got["fwd_hit"][0] == 1 and got["fwd_sq_ptr"][0] == h.model.ptr(older["pos"]),
                   f"load selected the {kind} entry ({when}) instead of the older store")
            expect(got["fwd_data"][0] == 0x0BAD, "data of the older store not forwarded")
    h.finish(100)


# RANDOM TRAFFIC

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def store_set_chain(dut):
    """Three stores of one set linked A <- B <- C. A store is ready only when
    it has data and an address and every older linked store has an address,
    which resolves one link a cycle. A fault counts as an address."""
    h = Harness(dut)
    await h.start()
    s = Script(h)
    pcs = [0x8000_1234, 0, 0x8000_5678, 0, 0x8000_9ABC, 0]
    inputs = h.idle()
    a, a_std, b, b_std = s.alloc(inputs, [STA, STD, STA, STD], pcs=pcs)
    await h.cycle(inputs)
    inputs = h.idle()
    c, c_std = s.alloc(inputs, [STA, STD], pcs=pcs[4:])
    got = await h.cycle(inputs)
    expect(not (got["st_ready"] >> (a["pos"] % N)) & 1, "new store reads ready")
    inputs = h.idle()
    s.link(inputs, 0, a["pos"])
    s.link(inputs, 1, b["pos"], a["pos"])
    await h.cycle(inputs)
    inputs = h.idle()
    s.link(inputs, 0, c["pos"], b["pos"])
    await h.cycle(inputs)

    def ready(got, record):
        return (got["st_ready"] >> (record["pos"] % N)) & 1

    # C and B complete while A has no address.
    inputs = h.idle()
    s.sta(inputs, c["pos"], dword_in_page=3)
    s.std(inputs, c["pos"], 0xC)
    got = await h.cycle(inputs)
    expect(got["sta_ssit_idx"] == ((pcs[4] >> 1) ^ (pcs[4] >> 11)) & 0x3FF,
           "SSIT index of the STA write is wrong")
    inputs = h.idle()
    s.sta(inputs, b["pos"], dword_in_page=2)
    s.std(inputs, b["pos"], 0xB)
    await h.cycle(inputs)
    for _ in range(3):
        got = await h.cycle()
        expect(not ready(got, b) and not ready(got, c), "store ready before A has an address")
    # A gets its address: B is ready two cycles later, C one after that.
    inputs = h.idle()
    s.sta(inputs, a["pos"], dword_in_page=1)
    got = await h.cycle(inputs)
    got = await h.cycle()
    expect(not ready(got, b) and not ready(got, a), "B ready one cycle after A's address")
    got = await h.cycle()
    expect(ready(got, b) and not ready(got, c), "B not ready two cycles after A's address")
    got = await h.cycle()
    expect(ready(got, c) and not ready(got, a), "C not ready, or A ready without data")
    inputs = h.idle()
    s.std(inputs, a["pos"], 0xA)
    got = await h.cycle(inputs)
    got = await h.cycle()
    expect(ready(got, a), "A not ready with address and data")

    # A fault counts as an address.
    inputs = h.idle()
    d, d_std, e, e_std = s.alloc(inputs, [STA, STD, STA, STD], pcs=pcs)
    await h.cycle(inputs)
    await h.cycle()
    inputs = h.idle()
    s.link(inputs, 1, e["pos"], d["pos"])
    s.sta(inputs, e["pos"], dword_in_page=9)
    s.std(inputs, e["pos"], 0xE)
    await h.cycle(inputs)
    inputs = h.idle()
    s.sta(inputs, d["pos"], status=STA_FAULT)
    await h.cycle(inputs)
    await h.cycle()
    got = await h.cycle()
    expect(ready(got, e), "store behind a faulted STA not ready")

    h.finish(200)


class Store:
    def __init__(self, pos, kind, sta_seq):
        self.pos = pos
        self.kind = kind
        self.sta_seq = sta_seq
        self.std_seq = None
        self.sta_state = "new"  # new, pipe, wait, replay, done, fault
        self.std_written = False
        self.amo_func = 0
        self.dest = 0
        self.sta_retired = False
        self.std_retired = False


class Uop:
    def __init__(self, seq, kind, store=None, snapshot=None):
        self.seq = seq
        self.kind = kind
        self.store = store
        self.snapshot = snapshot
        self.complete_at = None
        self.fault = False


class Core:
    """Rename, ROB, store pipe, STD port, load pipes, DTLB refill and store
    buffer around the SQ, each following its side of the port contract."""

    def __init__(self, harness, rng, knobs):
        self.h = harness
        self.rng = rng
        self.knobs = knobs
        self.offsets = [rng.randrange(512) for _ in range(knobs.get("offsets", 3))]
        self.ppns = [rng.getrandbits(44) for _ in range(2)]
        # Store-set stimulus draws from its own generator, so the rest of the
        # stream does not change with it.
        self.set_rng = random.Random(rng.getstate()[1][1])
        self.pcs = [self.set_rng.getrandbits(40) << 1 for _ in range(6)]
        self.filter_rng = random.Random(rng.getstate()[1][2])
        self.restart()

    def restart(self):
        self.seq = self.rng.randrange(ROB_IDS)
        self.rob = []
        self.stores = {}
        self.pending_std = None
        self.pipe = [None, None, None]
        self.lq_count = 0
        self.drain_mode = "open"
        self.last_progress = self.h.cycle_count
        self.expected_drains = []
        self.links = {}  # delivery cycle: [(store position, older position or None)]
        self.last_in_set = {}

    def rob_id(self, seq):
        return seq % ROB_IDS

    def plan(self):
        """Inputs for this cycle and what they will do."""
        rng, knobs, model = self.rng, self.knobs, self.h.model
        now = self.h.cycle_count
        inputs = self.h.idle()
        action = {"retire": [], "flush": None, "alloc": [], "s0": None, "s2": None,
                  "std": None, "seq_done": None}

        # Retire.
        width = rng.randrange(RETIRE_LANES + 1)
        exception = None
        for uop in self.rob[:width]:
            if uop.complete_at is None or uop.complete_at > now:
                break
            if uop.fault:
                exception = uop.seq
                break
            action["retire"].append(uop)
        for lane, uop in enumerate(action["retire"]):
            inputs["retire_valid"][lane] = 1
            inputs["retire_kind"][lane] = uop.kind
            inputs["retire_rob_id"][lane] = self.rob_id(uop.seq)

        # Flush.
        live = self.rob[len(action["retire"]):]
        flush = None
        if exception is not None and rng.random() < 0.5:
            flush = exception
        elif live and rng.random() < knobs.get("flush", 0.01):
            flush = rng.choice(live).seq
            retired_or_retiring = {u.seq for u in action["retire"]}
            changed = True
            while changed and flush is not None:
                changed = False
                for store in self.stores.values():
                    if store.std_seq is not None and store.sta_seq < flush <= store.std_seq:
                        if store.sta_retired or store.sta_seq in retired_or_retiring:
                            flush = store.std_seq + 1
                            if flush >= self.seq:
                                flush = None
                        else:
                            flush = store.sta_seq
                        changed = True
                        break
        if flush is not None:
            inputs["flush_valid"] = 1
            inputs["flush_rob_id"] = self.rob_id(flush)
            action["flush"] = flush
        killed = (lambda seq: flush is not None and seq >= flush)

        # Store-set links, two cycles after allocation.
        for lane, (pos, prev) in enumerate(self.links.pop(now, [])):
            inputs["link_valid"][lane] = 1
            inputs["link_sq_ptr"][lane] = model.ptr(pos)
            inputs["link_prev_valid"][lane] = int(prev is not None)
            inputs["link_prev_sq_ptr"][lane] = model.ptr(prev) if prev is not None else 0

        # Allocation.
        if flush is None and knobs.get("only_std") and self.pending_std is not None:
            seq = self.seq
            inputs["alloc_kind"][0] = STD
            inputs["alloc_rob_id"][0] = self.rob_id(seq)
            inputs["std_alloc_valid"][0] = 1
            inputs["std_alloc_ptr"][0] = model.ptr(self.pending_std.pos)
            action["alloc"].append(Uop(seq, STD, store=self.pending_std))
        elif flush is None and rng.random() < knobs.get("alloc", 0.5):
            used = 0
            last = None
            pending = self.pending_std
            for lane in range(ALLOC_LANES):
                if len(self.rob) + lane >= ROB_CAP:
                    break
                roll = rng.random()
                if pending is not None:
                    kind = STD if roll < 0.7 else LOAD
                elif roll < 0.45:
                    kind = LOAD
                elif roll < 0.9:
                    kind = STA
                else:
                    kind = rng.choice(SEQ_KINDS)
                if kind in ENTRY_KINDS and used >= model.free:
                    kind = LOAD
                seq = self.seq + lane
                inputs["alloc_kind"][lane] = kind
                inputs["alloc_rob_id"][lane] = self.rob_id(seq)
                inputs["alloc_pc"][lane] = self.set_rng.choice(self.pcs)
                if kind in ENTRY_KINDS:
                    store = Store(model.tail + used, kind, seq)
                    if kind == STA and self.set_rng.random() < 0.8:
                        self.plan_link(store.pos, self.set_rng.randrange(3))
                    inputs["alloc_valid"][lane] = 1
                    inputs["alloc_ptr"][lane] = model.ptr(store.pos)
                    inputs["alloc_lq_ptr"][lane] = self.lq_count % (2 * LQ_N)
                    used += 1
                    pending = None if kind in NO_STD_KINDS else store
                    action["alloc"].append(Uop(seq, kind, store=store))
                elif kind == STD:
                    inputs["std_alloc_valid"][lane] = 1
                    inputs["std_alloc_ptr"][lane] = model.ptr(pending.pos)
                    action["alloc"].append(Uop(seq, STD, store=pending))
                    pending = None
                else:
                    action["alloc"].append(Uop(seq, LOAD, snapshot=model.tail + used))
                    self.lq_count += 1

        # Store pipe: S2 writes, S0 takes a replay or an issue.
        s2 = self.pipe[2]
        if s2 is not None and not killed(s2.sta_seq):
            replay = s2.sta_state == "replay"
            weights = (knobs.get("ok", 0.72), knobs.get("fault", 0.03), knobs.get("miss", 0.25))
            if s2.kind in SEQ_KINDS:
                weights = (0.7, 0.1, 0.2)
            if replay:
                weights = (0.8, 0.0, 0.2)
            status = rng.choices((STA_OK, STA_FAULT, STA_TLB_MISS), weights)[0]
            offset, size, mask = aligned_access(rng)
            dword = (rng.choice(self.ppns) << 9) | rng.choice(self.offsets)
            va = (rng.getrandbits(20) << 44) | ((dword & 0x1FF) << 3) | offset
            amo_func, dest = rng.randrange(9), rng.getrandbits(PREG_W)
            if replay:
                va, size = s2.va, s2.size
                offset = va & 7
                mask = byte_mask(offset, size)
                dword = (rng.choice(self.ppns) << 9) | ((va >> 3) & 0x1FF)
                amo_func, dest = s2.amo_func, s2.dest
            inputs["sta_cause"] = rng.choice(STORE_CAUSES) if status == STA_FAULT \
                else rng.getrandbits(5)
            inputs["sta_amo_func"] = amo_func
            inputs["sta_dest"] = dest
            inputs["sta_valid"] = 1
            inputs["sta_idx"] = s2.pos % N
            inputs["sta_status"] = status
            inputs["sta_va"] = va
            inputs["sta_size"] = size
            inputs["sta_dword"] = dword if status == STA_OK else rng.getrandbits(53)
            inputs["sta_mask"] = mask if status == STA_OK else rng.getrandbits(8)
            action["s2"] = (s2, status, va, size)
        if model.replay is not None:
            store = self.stores.get(self.position_of_index(model.replay.idx))
            expect(store is not None and store.sta_state == "wait",
                   "replay of a store that is not waiting")
            action["s0"] = store
        elif rng.random() < knobs.get("issue", 0.6):
            ready = [st for st in self.stores.values()
                     if st.sta_state == "new" and st.kind != FENCE and not killed(st.sta_seq)]
            if ready:
                action["s0"] = rng.choice(ready)
        inputs["sta_issue_sq_idx"] = (action["s0"].pos % N if action["s0"] is not None
                                      else rng.randrange(N))

        # Sequencer: completes the pending head entry once it is the oldest
        # micro-op in the ROB and has its address and data as its kind needs.
        head = self.stores.get(model.head)
        if (head is not None and head.kind in SEQ_KINDS and self.rob and self.rob[0].seq ==
                head.sta_seq and self.rob[0].complete_at is None and not killed(head.sta_seq)
                and rng.random() < knobs.get("sequencer", 0.5)):
            addressed = head.sta_state in ("done", "fault")
            data = head.std_written or head.kind == LR or head.sta_state == "fault"
            if head.kind == FENCE or (addressed and data):
                inputs["seq_done"] = 1
                action["seq_done"] = self.rob[0]

        # STD port.
        if rng.random() < knobs.get("std", 0.45):
            ready = [st for st in self.stores.values()
                     if st.std_seq is not None and not st.std_written and not killed(st.std_seq)]
            if ready:
                store = rng.choice(ready)
                inputs["std_valid"] = 1
                inputs["std_idx"] = store.pos % N
                inputs["std_data"] = rng.getrandbits(64)
                action["std"] = store

        # Load searches.
        loads = [u for u in self.rob if u.kind == LOAD and not killed(u.seq)]
        for pipe in range(PIPES):
            if rng.random() < knobs.get("search", 0.7):
                if loads:
                    snapshot = rng.choice(loads).snapshot
                else:
                    snapshot = model.tail
                offset, size, mask = aligned_access(rng)
                inputs["search_valid"][pipe] = 1
                inputs["search_sq_ptr"][pipe] = model.ptr(snapshot)
                inputs["search_offset"][pipe] = rng.choice(self.offsets)
                inputs["search_mask"][pipe] = mask
            # Page filter of the next cycle's search, from its own generator
            if self.filter_rng.random() < knobs.get("filter", 0.4):
                inputs["filter_valid"][pipe] = 1
                inputs["filter_ppn"][pipe] = self.filter_rng.choice(self.ppns)

        # DTLB refill and store buffer ready.
        inputs["tlb_refill"] = int(rng.random() < knobs.get("refill", 0.1))
        if rng.random() < 0.03:
            self.drain_mode = rng.choice(("open", "open", "half", "closed"))
        inputs["drain_ready"] = int(self.drain_mode == "open"
                                    or (self.drain_mode == "half" and rng.random() < 0.5))
        return inputs, action

    def plan_link(self, pos, store_set):
        """Link as the predictor would: to the last store of the set if it is
        in the SQ in the allocation cycle. It may leave before the link
        arrives."""
        model = self.h.model
        prev = self.last_in_set.get(store_set)
        if prev is not None and prev < model.head:
            prev = None
        self.links.setdefault(self.h.cycle_count + 2, []).append((pos, prev))
        self.last_in_set[store_set] = pos

    def position_of_index(self, idx):
        for pos in self.stores:
            if pos % N == idx:
                return pos
        return None

    def commit(self, inputs, action, got):
        """Update the core after the clock edge and check what it knows."""
        rng, model = self.rng, self.h.model
        now = self.h.cycle_count  # cycle after the edge

        # Drain contents against the store's own data.
        if got["drain_valid"] and inputs["drain_ready"]:
            expect(self.expected_drains, "drain with no committed store")
            pos, dword, mask, data = self.expected_drains.pop(0)
            expect((got["drain_dword"], got["drain_mask"], got["drain_data"])
                   == (dword, mask, data), f"drain of position {pos} carries wrong contents")
            self.last_progress = now
        if model.left is not None:
            store = self.stores.pop(model.left)
            expect(store.sta_retired and (store.std_retired or store.kind in NO_STD_KINDS),
                   "uncommitted store left")

        for uop in action["retire"]:
            self.rob.remove(uop)
            self.last_progress = now
            if uop.store is not None:
                store = uop.store
                if uop.kind == STD:
                    store.std_retired = True
                else:
                    store.sta_retired = True
                if store.sta_retired and store.std_retired and store.kind == STA:
                    self.expected_drains.append(
                        (store.pos, store.dword, store.mask,
                         (store.data << (8 * store.offset)) & MASK64))

        # STA write results.
        if action["s2"] is not None:
            store, status, va, size = action["s2"]
            sta_uop = next(u for u in self.rob if u.seq == store.sta_seq)
            store.amo_func = inputs["sta_amo_func"]
            store.dest = inputs["sta_dest"]
            # The sequencer completes its own kinds.
            plain = store.kind == STA
            if status == STA_OK:
                store.sta_state = "done"
                store.dword = inputs["sta_dword"]
                store.mask = inputs["sta_mask"]
                store.offset = va & 7
                if plain:
                    sta_uop.complete_at = now + 2
            elif status == STA_FAULT:
                store.sta_state = "fault"
                if plain:
                    sta_uop.fault = True
                    sta_uop.complete_at = now + 2
            else:
                store.sta_state = "wait"
                store.va = va
                store.size = size
        if action["seq_done"] is not None:
            uop = action["seq_done"]
            uop.fault = uop.store.sta_state == "fault"
            uop.complete_at = now
            self.h.cover["sequencer completion " + ("fault" if uop.fault else str(uop.kind))] += 1
            self.last_progress = now
        if action["std"] is not None:
            store = action["std"]
            store.std_written = True
            store.data = inputs["std_data"]
            next(u for u in self.rob if u.seq == store.std_seq).complete_at = now + 1

        # Store pipe shift.
        s0 = action["s0"]
        if s0 is not None:
            s0.sta_state = "replay" if s0.sta_state == "wait" else "pipe"
        self.pipe = [s0, self.pipe[0], self.pipe[1]]

        # Flush against the model's removed set.
        flush = action["flush"]
        if flush is not None:
            removed = sorted(pos for pos, st in self.stores.items() if st.sta_seq >= flush)
            expect(removed == model.removed,
                   f"flush at {flush}: core removes {removed}, model {model.removed}")
            for pos in removed:
                del self.stores[pos]
            self.rob = [u for u in self.rob if u.seq < flush]
            self.pipe = [st if st is not None and st.sta_seq < flush else None
                         for st in self.pipe]
            if self.pending_std is not None and self.pending_std.sta_seq >= flush:
                self.pending_std = None
            self.seq = flush
            self.last_progress = now
            # The predictor drops the group in its lookup cycle and forgets
            # removed stores.
            self.links.pop(now, None)
            self.last_in_set = {k: v for k, v in self.last_in_set.items() if v < model.tail}

        # Allocation.
        for uop in action["alloc"]:
            self.rob.append(uop)
            if uop.kind in ENTRY_KINDS:
                self.stores[uop.store.pos] = uop.store
                self.pending_std = None if uop.kind in NO_STD_KINDS else uop.store
            elif uop.kind == STD:
                uop.store.std_seq = uop.seq
                self.pending_std = None
            else:
                uop.complete_at = now + rng.randrange(1, 40)
        self.seq += len(action["alloc"])
        expect(sorted(self.stores) == list(range(model.head, model.tail)),
               "core and model disagree on the queue contents")

    async def run(self, cycles, reset_rate=0.0, quiesce=True):
        h = self.h
        for _ in range(cycles):
            if reset_rate and self.rng.random() < reset_rate:
                await self.reset()
                continue
            inputs, action = self.plan()
            got = await h.cycle(inputs)
            self.commit(inputs, action, got)
            if h.cycle_count - self.last_progress > 3000:
                raise AssertionError(f"watchdog: no retire, drain or flush for 3000 cycles "
                                     f"at cycle {h.cycle_count}")
        if quiesce:
            await self.quiesce()

    async def reset(self):
        h = self.h
        for _ in range(self.rng.randrange(1, 4)):
            await h.cycle(h.junk_inputs(self.rng), reset=True)
        h.cover["reset in traffic"] += 1
        self.restart()
        # First cycle after reset: allocate, search and drain at once.
        saved = dict(self.knobs)
        self.knobs.update(alloc=1.0, search=1.0)
        inputs, action = self.plan()
        self.knobs.clear()
        self.knobs.update(saved)
        got = await h.cycle(inputs)
        expect(got["free"] == N and got["sta_issue_ready"] == 1,
               "queue not empty in the first cycle after reset")
        self.commit(inputs, action, got)

    async def quiesce(self):
        """Stop allocating and let every store retire and drain."""
        h = self.h
        self.knobs.update(alloc=0.0, only_std=True, flush=0.0, issue=1.0, std=1.0, refill=0.3)
        self.drain_mode = "open"
        for _ in range(4000):
            if not self.rob and h.model.head == h.model.tail:
                break
            inputs, action = self.plan()
            inputs["drain_ready"] = 1
            got = await h.cycle(inputs)
            self.commit(inputs, action, got)
        else:
            raise AssertionError("watchdog: queue did not empty within 4000 cycles")
        got = await h.cycle()
        expect(got["free"] == N and got["committed_empty"] == 1 and not self.expected_drains,
               "queue not empty after quiesce")


RANDOM_CYCLES = int(os.environ.get("SQ_RANDOM_CYCLES", "5000"))


async def random_run(dut, seed, knobs, reset_rate=0.0, cycles=RANDOM_CYCLES):
    h = Harness(dut)
    await h.start()
    core = Core(h, random.Random(seed), knobs)
    await core.run(cycles, reset_rate=reset_rate)
    return h


REQUIRED_COVER = ("forward hit", "forward cover", "forward partial", "forward with data",
                  "forward without data", "forward from the S2 write", "drain",
                  "drain backpressure", "replay", "flush removal", "search in a flush cycle",
                  "sequencer entry freed at the head", "queue across the wrap", "linked store ready",
                  "linked store waits on its chain", "link to a store whose entry was reused",
                  "sequencer completion fault", "sequencer completion 3", "sequencer completion 4",
                  "sequencer completion 5", "sequencer completion 6")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_mixed(dut):
    """Random traffic on three fixed seeds, each ending with a full drain."""
    for seed in (1, 2, 3):
        h = await random_run(dut, seed, {"flush": 0.02})
        missing = [name for name in REQUIRED_COVER if not h.cover[name]]
        expect(not missing, f"seed {seed} did not exercise {missing}")
        h.finish(RANDOM_CYCLES * 10)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_full_queue(dut):
    """Allocation-heavy traffic with a slow store buffer keeps the queue full."""
    h = await random_run(dut, 21, {"alloc": 0.9, "flush": 0.005, "search": 0.9})
    expect(h.cover["queue full"] > 0, "queue never filled")
    h.finish(RANDOM_CYCLES * 10)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_reset_in_traffic(dut):
    """Random traffic with resets of one to three cycles in mid-traffic."""
    h = await random_run(dut, 31, {"flush": 0.01}, reset_rate=0.002)
    expect(h.cover["reset in traffic"] >= 3, "too few resets")
    h.finish(RANDOM_CYCLES * 10)
