"""Store buffer unit tests. Writes, answers and load searches are checked
against the program-order memory of drained stores."""

import json
import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from store_buffer_model import (DWORD_BYTES, DWORDS_PER_LINE, INVALID, LINE_BYTES, OWNED, SHARED,
                                WR_DONE, WR_MSHR, WR_RETRY, Controller, Memory, Write)

# Cycle watchdog of every test, about ten times the longest run
WATCHDOG_US = 400

PARAMETERS = json.loads(os.environ["CSB_PARAMETERS"])
PIPES = PARAMETERS["LOAD_PIPES"]
ENTRIES = PARAMETERS["CSB_ENTRIES"]
MSHRS = PARAMETERS["MSHRS"]
ENTRY_W = (ENTRIES - 1).bit_length()
MSHR_W = (MSHRS - 1).bit_length()
LINE_ADDR_W = 50
DWORD_ADDR_W = 53
CLOCK_NS = 10
OPEN_LIMIT = 16
WATCHDOG = 4000  # cycles for the buffer to empty once the drain stops


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (lane * width)
    return word


def unpack(word, width, lanes):
    return [(word >> (lane * width)) & ((1 << width) - 1) for lane in range(lanes)]


def random_mask(rng):
    size = rng.randrange(4)
    offset = rng.randrange(0, 8, 1 << size)
    return ((1 << (1 << size)) - 1) << offset


class Harness:
    """Drives the store buffer for one cycle at a time and checks every write,
    answer, head flag and load search against the memory of drained stores."""

    def __init__(self, dut, rng, controller):
        self.dut = dut
        self.rng = rng
        self.controller = controller
        self.memory = Memory()
        self.cycle = 0
        self.drain_store = None
        self.searched = []  # last cycle's searches with the bytes expected
        self.pending = {}  # seq -> store not yet in the array
        self.written = {}  # byte address -> seq of the value last written
        self.held = None  # write request refused in the previous cycle
        self.writes = []
        self.answers = []
        self.stalls = 0
        self.cover = Counter()
        assert len(dut.o_fwd_mask) == PIPES * DWORD_BYTES, "LOAD_PIPES differs from the built design"

    async def start(self, reset_cycles=3):
        self.dut.i_rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start())
        await self.reset(reset_cycles)

    async def reset(self, cycles):
        """Hold reset for `cycles` clocks. The next step releases it."""
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            dut.i_rst_n.value = 0
            self.drive_idle()

    def drive_idle(self):
        dut = self.dut
        dut.i_drain_valid.value = 0
        dut.i_drain_dword.value = 0
        dut.i_drain_mask.value = 0
        dut.i_drain_data.value = 0
        dut.i_search_valid.value = 0
        dut.i_search_dword.value = 0
        dut.i_wr_ready.value = 0
        dut.i_wr_resp_valid.value = 0
        dut.i_wr_resp_entry.value = 0
        dut.i_wr_resp_status.value = 0
        dut.i_wr_resp_mshr.value = 0
        dut.i_mshr_busy.value = 0
        dut.i_line_event_valid.value = 0
        dut.i_line_event_line.value = 0
        dut.i_seq_csb_close.value = 0

    def offer(self, line, dword, mask):
        """Next store for the drain port, held until accepted."""
        assert self.drain_store is None
        self.drain_store = self.memory.make_store(line, dword, mask)

    def expected_bytes(self, dword_address):
        line, dword = divmod(dword_address, DWORDS_PER_LINE)
        base = line * LINE_BYTES + dword * DWORD_BYTES
        golden, array = [], []
        for b in range(DWORD_BYTES):
            history = self.memory.history.get(base + b)
            golden.append(history[-1][1] if history else None)
            array.append(self.controller.array.get(base + b))
        return golden, array

    async def step(self, searches=(), ready=None, event_line=None, close=False):
        """One clock. `searches` lists doubleword addresses, one per pipe or None."""
        dut = self.dut
        ctl = self.controller
        await FallingEdge(dut.i_clk)

        # Drive
        dut.i_rst_n.value = 1
        store = self.drain_store
        dut.i_drain_valid.value = int(store is not None)
        if store is not None:
            dut.i_drain_dword.value = store.line * DWORDS_PER_LINE + store.dword
            dut.i_drain_mask.value = store.mask
            dut.i_drain_data.value = store.data
        searches = (list(searches) + [None] * PIPES)[:PIPES]
        dut.i_search_valid.value = pack([int(s is not None) for s in searches], 1)
        dut.i_search_dword.value = pack([s or 0 for s in searches], DWORD_ADDR_W)
        ready = ctl.ready() if ready is None else ready
        dut.i_wr_ready.value = int(ready)
        ctl.decide(self.cycle)
        answer = ctl.answer(self.cycle)
        dut.i_wr_resp_valid.value = int(answer is not None)
        if answer is not None:
            dut.i_wr_resp_entry.value = answer.entry
            dut.i_wr_resp_status.value = answer.status
            dut.i_wr_resp_mshr.value = answer.mshr
        dut.i_mshr_busy.value = ctl.mshr_busy_bits()
        dut.i_line_event_valid.value = int(event_line is not None)
        dut.i_line_event_line.value = event_line or 0
        dut.i_seq_csb_close.value = int(close)
        await ReadOnly()

        # Searches of the previous cycle
        masks = unpack(int(dut.o_fwd_mask.value), DWORD_BYTES, PIPES)
        datas = unpack(int(dut.o_fwd_data.value), 64, PIPES)
        for pipe, address, golden, array in self.searched:
            for b in range(DWORD_BYTES):
                if masks[pipe] >> b & 1:
                    got = (datas[pipe] >> (8 * b)) & 0xFF
                    assert got == golden[b], (
                        f"cycle {self.cycle}: pipe {pipe} dword {address:#x} byte {b} forwards "
                        f"{got:#x}, memory {golden[b]}")
                    self.cover["forwarded byte"] += 1
                else:
                    assert array[b] == golden[b], (
                        f"cycle {self.cycle}: pipe {pipe} dword {address:#x} byte {b} not in the buffer, "
                        f"array {array[b]}, memory {golden[b]}")
        self.searched = []
        for pipe, address in enumerate(searches):
            if address is not None:
                self.searched.append((pipe, address, *self.expected_bytes(address)))

        # Write request, head flag and stability
        wr_valid = int(dut.o_wr_valid.value)
        # A refused request stays, and only its head flag may rise when the entry ahead leaves
        if self.held is not None:
            request = self.request()
            assert wr_valid and self.held[:4] == request[:4] and request[4] >= self.held[4], (
                f"cycle {self.cycle}: refused write changed")
        self.held = None
        if wr_valid:
            request = self.request()
            if ready:
                write = Write(self.cycle, *request)
                oldest = self.pending[min(self.pending)] if self.pending else None
                expect_head = oldest is not None and oldest.line == write.line
                assert write.head == expect_head, (
                    f"cycle {self.cycle}: write of line {write.line:#x} has head {write.head}, "
                    f"oldest pending store is to line {oldest.line if oldest else None}")
                self.cover["head write" if write.head else "other write"] += 1
                ctl.accept(write)
                self.writes.append(write)
            else:
                self.held = request
        elif int(dut.o_wr_head.value):
            raise AssertionError(f"cycle {self.cycle}: o_wr_head without o_wr_valid")

        # Answer
        if answer is not None:
            self.answers.append(answer)
            self.cover[{WR_DONE: "done", WR_MSHR: "mshr", WR_RETRY: "retry"}[answer.status]] += 1
            if answer.status == WR_DONE:
                self.check_done(answer)

        # Drain
        if store is not None:
            if int(dut.o_drain_ready.value):
                self.memory.drain(store)
                self.pending[store.seq] = store
                self.drain_store = None
                self.cover["drain"] += 1
            else:
                self.stalls += 1
                self.cover["drain stall"] += 1

        if event_line is not None:
            self.cover["line event"] += 1
        if int(dut.behind_r.value):
            self.cover["line with two entries"] += 1

        await RisingEdge(dut.i_clk)
        ctl.retire(self.cycle)
        self.cycle += 1

    def request(self):
        dut = self.dut
        return (int(dut.o_wr_entry.value), int(dut.o_wr_line.value), int(dut.o_wr_data.value),
                int(dut.o_wr_mask.value), bool(int(dut.o_wr_head.value)))

    def check_done(self, write):
        """Every byte of a done write is a drained store's, newer than the last one written there."""
        for b in range(LINE_BYTES):
            if not write.mask >> b & 1:
                continue
            address = write.line * LINE_BYTES + b
            value = (write.data >> (8 * b)) & 0xFF
            seq = self.memory.seq_of(address, value)
            assert seq is not None, f"cycle {self.cycle}: byte {address:#x} = {value:#x} was never stored"
            last = self.written.get(address, -1)
            assert seq > last, (
                f"cycle {self.cycle}: byte {address:#x} written with store {seq} after store {last}")
            self.written[address] = seq
        for seq, store in list(self.pending.items()):
            if store.line == write.line and all(self.written.get(a, -1) >= seq for a, _ in store.bytes()):
                del self.pending[seq]

    async def finish(self):
        """Stop the drain and wait for every store to reach the array."""
        for _ in range(WATCHDOG):
            if self.drain_store is None and not self.pending and int(self.dut.o_empty.value):
                break
            await self.step()
        else:
            raise AssertionError(f"buffer not empty {WATCHDOG} cycles after the drain stopped, "
                                 f"{len(self.pending)} stores pending")
        for address, history in self.memory.history.items():
            assert self.written.get(address) == history[-1][0], f"byte {address:#x} lost its last store"
            assert self.controller.array.get(address) == history[-1][1]
        assert not self.controller.inflight and not int(self.dut.o_wr_valid.value)


def make(dut, seed, **knobs):
    rng = random.Random(seed)
    return Harness(dut, rng, Controller(random.Random(seed + 1), MSHRS, **knobs)), rng


async def random_traffic(dut, seed, lines, cycles, drain_rate, probe_rate, invalid_share):
    harness, rng = make(dut, seed)
    pool = [rng.getrandbits(LINE_ADDR_W) for _ in range(lines)]
    for line in pool:
        if rng.random() < invalid_share:
            harness.controller.states[line] = rng.choice((INVALID, SHARED))
    await harness.start()
    for _ in range(cycles):
        if harness.drain_store is None and rng.random() < drain_rate:
            harness.offer(rng.choice(pool), rng.randrange(DWORDS_PER_LINE), random_mask(rng))
        searches = [rng.choice(pool) * DWORDS_PER_LINE + rng.randrange(DWORDS_PER_LINE)
                    if rng.random() < 0.7 else None for _ in range(PIPES)]
        event = None
        if rng.random() < probe_rate:
            event = harness.controller.probe_target(pool, harness.cycle)
            if event is not None:
                harness.controller.states[event] = rng.choice((INVALID, SHARED))
        await harness.step(searches, event_line=event)
    await harness.finish()
    dut._log.info("seed %d: %d stores, %d writes, %d stall cycles, cover %s", seed,
                  harness.memory.count, len(harness.writes), harness.stalls, dict(harness.cover))
    return harness


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_few_lines(dut):
    """Random drains to six lines with probes, misses, refusals and retries, so lines often have two entries."""
    harness = await random_traffic(dut, 11, lines=6, cycles=4000, drain_rate=0.8, probe_rate=0.03,
                                   invalid_share=0.5)
    for point in ("line with two entries", "line event", "mshr", "retry", "head write", "drain stall",
                  "forwarded byte"):
        assert harness.cover[point] > 0, f"not exercised: {point}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_many_lines(dut):
    """Random drains to 40 lines, mostly hits, with some probes and a full buffer."""
    harness = await random_traffic(dut, 12, lines=40, cycles=4000, drain_rate=0.95, probe_rate=0.01,
                                   invalid_share=0.1)
    for point in ("line event", "mshr", "drain stall", "other write"):
        assert harness.cover[point] > 0, f"not exercised: {point}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def hit_stream_rate(dut):
    """With every write a hit and a controller that is always ready, the drain takes one store a cycle.

    Three patterns: a new line for every store, runs of eight stores to one
    line, and runs of twenty stores to one line, so that a line fills an
    entry and goes on in the entry behind it.
    """
    harness, rng = make(dut, 13, retry_rate=0.0)
    await harness.start()
    pool = [rng.getrandbits(LINE_ADDR_W) for _ in range(24)]
    patterns = {
        "one store a line": [(pool[k % 24], k % 8) for k in range(600)],
        "eight stores a line": [(pool[(k // 8) % 24], k % 8) for k in range(600)],
        "twenty stores a line": [(pool[(k // 20) % 24], k % 8) for k in range(600)],
    }
    # The first stores fill the buffer before the first write is answered
    for k in range(ENTRIES + 8):
        harness.offer(pool[k % 24], 0, 0xFF)
        while harness.drain_store is not None:
            await harness.step(ready=True)
    for name, stores in patterns.items():
        stalls = harness.stalls
        cycles = harness.cycle
        for line, dword in stores:
            harness.offer(line, dword, 0xFF)
            while harness.drain_store is not None:
                await harness.step(ready=True)
        stalls = harness.stalls - stalls
        dut._log.info("%s: %d stores in %d cycles, %d stall cycles", name, len(stores),
                      harness.cycle - cycles, stalls)
        assert stalls == 0, f"{name}: the drain stalled {stalls} cycles"
    await harness.finish()


async def write_of(harness, line, limit):
    """Cycles until a write of `line` is requested, or None within `limit` cycles."""
    for waited in range(limit):
        await harness.step(ready=True)
        if harness.writes and harness.writes[-1].line == line and harness.writes[-1].cycle == harness.cycle - 1:
            return waited
    return None


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def line_event_closes_open_entry(dut):
    """An open entry closes and writes soon after its line event, where it would otherwise stay open 16 cycles."""
    harness, rng = make(dut, 14, retry_rate=0.0)
    await harness.start()
    quiet, probed = rng.getrandbits(LINE_ADDR_W), rng.getrandbits(LINE_ADDR_W)

    # Without an event the lone entry waits for its open limit
    harness.offer(quiet, 0, 0xFF)
    await harness.step(ready=True)
    waited = await write_of(harness, quiet, 40)
    assert waited is not None and waited >= OPEN_LIMIT - 2, f"quiet line written after {waited} cycles"
    await harness.finish()

    # With a probe two cycles after the store the entry closes at once
    harness.offer(probed, 0, 0xFF)
    await harness.step(ready=True)
    await harness.step(ready=True)
    harness.controller.states[probed] = INVALID
    await harness.step(ready=True, event_line=probed)
    waited = await write_of(harness, probed, 40)
    assert waited is not None and waited <= 3, f"probed line written after {waited} cycles"

    # The write finds the line gone, takes an MSHR and asks again after the fill
    await harness.finish()
    statuses = [w.status for w in harness.writes if w.line == probed]
    assert statuses[0] == WR_MSHR and statuses[-1] == WR_DONE, statuses


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def probe_between_stores_of_a_line(dut):
    """Stores before and after a probe of their line land in program order, in two entries of the line."""
    harness, rng = make(dut, 15, retry_rate=0.0, fill_latency=(20, 20))
    await harness.start()
    line = rng.getrandbits(LINE_ADDR_W)
    other = rng.getrandbits(LINE_ADDR_W)
    for dword in range(4):
        harness.offer(line, dword, 0xFF)
        await harness.step(ready=True)
    harness.controller.states[line] = INVALID
    await harness.step(ready=True, event_line=line)
    await harness.step(ready=True)

    # The first entry has closed, so these go to an entry behind it
    two_entries = False
    for dword in range(2, 8):
        harness.offer(line, dword, 0xFF)
        while harness.drain_store is not None:
            await harness.step(ready=True, searches=[line * DWORDS_PER_LINE + 2, other * DWORDS_PER_LINE])
            two_entries |= bin(int(harness.dut.behind_r.value)).count("1") == 1
    assert two_entries, "no entry was placed behind the probed one"
    await harness.finish()
    done = [w for w in harness.writes if w.line == line and w.status == WR_DONE]
    assert [w.mask for w in done] == [(1 << 32) - 1, ((1 << 48) - 1) << 16], [hex(w.mask) for w in done]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_under_traffic(dut):
    """Reset in mid-traffic empties the buffer, and a store is taken in the first cycle after reset."""
    harness, rng = make(dut, 16)
    await harness.start()
    pool = [rng.getrandbits(LINE_ADDR_W) for _ in range(10)]
    for _ in range(300):
        if harness.drain_store is None:
            harness.offer(rng.choice(pool), rng.randrange(8), random_mask(rng))
        await harness.step()
    assert not int(dut.o_empty.value)
    await harness.reset(2)

    # Fresh memory and controller: stores lost in the reset are not checked
    harness, rng = make(dut, 17)
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_empty.value) and not int(dut.o_wr_valid.value)
    harness.offer(pool[0], 3, 0xFF)
    await harness.step(ready=True)
    assert harness.drain_store is None, "store not taken in the first cycle after reset"
    await harness.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def barrier_close_until_empty(dut):
    """While i_seq_csb_close is high every open entry closes and is written,
    oldest first, also an entry behind an older one of its line and entries
    taken by stores that keep arriving, until the buffer is empty."""
    harness, rng = make(dut, 18, retry_rate=0.0)
    await harness.start()
    lines = [rng.getrandbits(LINE_ADDR_W) for _ in range(8)]

    # Three lines with one partial store each stay open, well below their limit
    for line in lines[:3]:
        harness.offer(line, 1, 0x0F)
        await harness.step(ready=True)
    assert not harness.writes, "an entry was written before the barrier"

    # Close: each open line is written within a few cycles, in allocation order
    first_write = {}
    start = harness.cycle
    arriving = [(lines[0], 2), (lines[3], 0), (lines[4], 5), (lines[3], 6), (lines[0], 7)]
    for cycle in range(40):
        if harness.drain_store is None and cycle % 2 == 0 and arriving:
            line, dword = arriving.pop(0)
            harness.offer(line, dword, 0xFF)
        await harness.step(ready=True, close=True)
        for write in harness.writes:
            first_write.setdefault(write.line, write.cycle)
        if harness.drain_store is None and not arriving and int(dut.o_empty.value):
            break
    else:
        raise AssertionError("buffer not empty 40 cycles into the barrier")
    order = sorted(first_write, key=first_write.get)
    assert order[:3] == lines[:3], "open entries not written oldest first"
    assert set(order) == set(lines[:5]), "a line of the barrier was not written"
    assert max(first_write[line] for line in lines[:3]) - start <= 4, (
        "open entries not closed at once")
    assert sum(1 for w in harness.writes if w.line == lines[0]) >= 2, (
        "the store behind the first line's entry was not written")
    await harness.finish()
    dut._log.info("writes %s", [(w.cycle, hex(w.line)) for w in harness.writes])
