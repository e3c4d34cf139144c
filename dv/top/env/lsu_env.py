import random

from .config import BUILDS, LINE_BYTES, Knobs
from .core import CoreStub, Counters, OpResult
from .dtlb import DtlbModel
from .l2 import L2Model
from .model import PageMap, RefModel, evaluate_program, reevaluate, splitmix64
from .ports import Drive
from .scoreboard import Scoreboard
from .streams import AddressPool, readback, sweep, wrong_path

SNAPSHOT_EVERY = 256


class LsuEnv:
    """Top-level environment of mfl_lsu: core stub, DTLB, L2, model and scoreboard.

    Typical use from a cocotb test::

        env = LsuEnv(dut, "large", seed=3, knobs=Knobs(flush_rate=0.01), pages=pool.pages)
        await env.start()
        results = await env.run(ops)          # program-order list of MemOp
        await env.check_memory()              # drain, read back, evict, compare
        results[5].data - results[5].issue    # load-to-use of op 5
        env.counters.order_flushes

    `run` returns one OpResult per operation, with the cycle stamps of its
    last allocation. Every output is checked as it happens, and the first
    broken rule raises CheckError. `port` replaces the simulator for the
    environment's own unit tests.
    """

    def __init__(self, dut, build, seed, knobs=None, pages=None, port=None, log=None):
        self.cfg = BUILDS[build]
        self.knobs = knobs or Knobs()
        self.seed = seed
        self.pages = pages or PageMap()
        self.rng = random.Random(seed)
        self.log = log
        self.counters = Counters()
        self.sb = Scoreboard(self.cfg, self.counters, log)
        self.sb.sc_outcome = self._sc_outcome
        self.sc_outcomes = {}
        self.epoch = 0
        self.model = RefModel(self._fill_seed(), self.pages)
        self.core = CoreStub(self.cfg, self.knobs, self.rng, self.sb, self.counters, self._wrong_path)
        self.dtlb = DtlbModel(self.cfg, self.knobs, self.rng, self.pages, self.sb, self.counters)
        self.l2 = L2Model(self.cfg, self.knobs, self.rng, self._fill_seed(), self.sb, self.counters)
        if port is None:
            from .dut_port import DutPort
            port = DutPort(dut, self.cfg)
        self.port = port
        self.cycle = 0
        self.in_reset = False
        self.epoch_lines = set()
        self._snapshots = []
        self._ops = []

    def _fill_seed(self):
        return splitmix64(self.seed * 1000 + self.epoch) & 0xFF_FFFF

    # PUBLIC
    async def start(self, reset_cycles=4):
        """Start the clock and reset the block, leaving it in its first cycle after reset."""
        drive = Drive(self.cfg.load_pipes, self.cfg.tlb_ports)
        drive.rst_n = 0
        self.port.apply(drive)
        self.port.start_clock()
        await self.reset(reset_cycles)

    async def reset(self, cycles=4):
        """Hold i_rst_n low for `cycles` cycles, whatever is in flight.

        The L2, DTLB, core stub and scoreboard are reset with it. The L2
        memory and the model restart from a fresh default fill, because
        stores not yet in the L1 and dirty lines are lost.
        """
        for _ in range(cycles):
            await self.port.edge()
            drive = Drive(self.cfg.load_pipes, self.cfg.tlb_ports)
            drive.rst_n = 0
            self.port.apply(drive)
            await self.port.settle()
            self.sb.check_reset_outputs(self.cycle, self.port.sample_reset_outputs())
            self.cycle += 1
            self.counters.cycles += 1
        self.epoch += 1
        self.model = RefModel(self._fill_seed(), self.pages)
        self.core.reset()
        self.core.load_program([], [], [])
        self.sb.reset()
        self.dtlb.reset()
        self.l2.reset(self._fill_seed())
        self.epoch_lines = set()
        await self.port.release_reset(Drive(self.cfg.load_pipes, self.cfg.tlb_ports))
        self.sb.start_after_reset(self.cycle)
        self.core.last_progress = self.cycle

    async def run(self, ops, stop_after=None):
        """Send a program, in program order, and return once every operation has retired or faulted.

        With `stop_after` it returns after that many cycles, whatever is left
        in flight, for a reset in mid-traffic.
        """
        self._prepare(ops)
        results = self.core.results
        start = self.cycle
        while not self.core.done():
            await self._cycle()
            if stop_after is not None and self.cycle - start >= stop_after:
                break
        return results

    async def idle(self, cycles):
        """Run cycles with nothing to send."""
        if self.core.done():
            self._prepare([])
        for _ in range(cycles):
            await self._cycle()

    async def check_memory(self, settle=96):
        """Compare the memory image with the model after the block has drained.

        It reads back every line the epoch touched with loads (checked like
        any load), waits `settle` cycles for committed stores to leave the
        store buffer, then forces every line of those sets out of the L1 with
        misses to other lines, waits for the L2 to go quiet and compares every
        written line of the L2 with the model. Returns the number of lines
        compared.
        """
        lines = sorted(self.epoch_lines)
        pool = AddressPool(lines, self.pages)
        await self.run(readback(pool))
        # The second agent stops, so that memory settles
        self.l2.agent_paused = True
        await self.idle(settle)
        await self.run(sweep(pool, self.cfg.l1d_ways))
        quiet = 0
        while quiet < 32:
            await self.idle(1)
            quiet = quiet + 1 if self.l2.idle() else 0
        lines_pa = set(self.model.written_lines()) | self.l2.written
        self.l2.agent_paused = False
        for line in sorted(lines_pa):
            seen = self.l2.line(line)
            expected = self.l2.expected_line(line, self.model, seen)
            if seen != expected:
                diff = [i for i in range(LINE_BYTES) if seen[i] != expected[i]]
                self.sb.fail(self.cycle, f"memory line {line << 6:#x} differs from the model at bytes "
                                         f"{diff[:8]}: {seen.hex()} against {expected.hex()}")
        return len(lines_pa)

    # ONE CYCLE
    async def _cycle(self):
        await self.port.edge()
        c = self.cycle
        obs = self.port.sample_obs()
        self.sb.observe(c, obs, self.core)
        drive = Drive(self.cfg.load_pipes, self.cfg.tlb_ports)
        self.core.decide(c, obs, drive)
        self.dtlb.drive(c, drive)
        self.l2.drive(c, drive)
        self.port.apply(drive)
        await self.port.settle()
        post = self.port.sample_post()
        self.core.commit(c, post)
        self.dtlb.observe(c, post)
        self.l2.observe(c, post)
        self.cycle += 1
        self.counters.cycles += 1
        if c - self.core.last_progress > self.knobs.watchdog:
            self.sb.fail(c, f"watchdog: nothing completed, allocated or retired for "
                            f"{self.knobs.watchdog} cycles; {self.describe()}")
        if self.counters.cycles > self.knobs.max_cycles:
            self.sb.fail(c, f"run past {self.knobs.max_cycles} cycles")

    def describe(self):
        core = self.core
        head = list(core.rob)[:4]
        parts = [f"{len(core.rob)} micro-ops in flight"]
        for uop in head:
            parts.append(f"{uop}: issued {uop.issue}, wakeups {uop.wakeups}, completed {uop.cmpl}")
        if core.order is not None:
            parts.append(f"ordering flush pending for {core.order}")
        return "; ".join(parts)

    # PROGRAM SET-UP
    def _prepare(self, ops):
        self.sc_outcomes = {}
        self._snapshots, expects = evaluate_program(self.model, ops, SNAPSHOT_EVERY)
        self._ops = ops
        for op in ops:
            if op.writes and self.model.cause(op) is None:
                self.epoch_lines.add(op.addr & ~(LINE_BYTES - 1))
        results = [OpResult(op, expect) for op, expect in zip(ops, expects)]
        self.core.load_program(ops, expects, results)
        lines = {op.addr & ~(LINE_BYTES - 1) for op in ops
                 if op.kind != "fence" and self.model.cause(op) is None}
        self._wrong_pool = AddressPool(sorted(lines) or [0x8000_0000], self.pages)

    def _wrong_path(self, index):
        """Operations of a mispredicted path at program position `index`, with their expects."""
        ops = wrong_path(self.rng, self.rng.randint(*self.knobs.wrong_path_ops), self._wrong_pool)
        return ops, self._model_at(index).evaluate(ops)

    def _model_at(self, index):
        model = self._snapshots[index // SNAPSHOT_EVERY].fork()
        start = (index // SNAPSHOT_EVERY) * SNAPSHOT_EVERY
        for k in range(start, index):
            op = self._ops[k]
            data = None
            if op.is_store and op.data_dep is not None:
                data = self.core.expects[op.data_dep].value or 0
            model.apply(op, data, self.sc_outcomes.get(k))
        return model

    def _sc_outcome(self, index, success):
        """An SC of the program ended otherwise than the model assumed: recompute what follows it.

        Loads younger than the SC are held until it completes, so none of
        them has returned a value yet.
        """
        self.sc_outcomes[index] = success
        self.model = reevaluate(self._snapshots, self._ops, self.core.expects, SNAPSHOT_EVERY, index,
                                self.sc_outcomes)
        wp = self.core.wp
        if wp is not None and wp.index > index:
            for expect, new in zip(wp.expects, self._model_at(wp.index).evaluate(wp.ops)):
                vars(expect).update(vars(new))

