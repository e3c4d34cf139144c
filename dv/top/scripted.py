import copy

from env import LsuEnv, Knobs
from env.config import LOAD, STD
from env.core import ADDRESS_KINDS, CoreStub

# Everything as soon as it can, one fixed L2 latency, Exclusive grants
EAGER = Knobs(
    alloc_rate=1.0, issue_rate=1.0, oldest_first_rate=1.0, issue_delay=(1, 1), std_delay=(1, 1),
    retire_rate=1.0, order_flush_delay=(0, 0), rob_gap=(0, 0), alloc_in_flush_rate=0.0,
    issue_in_flush_rate=0.0, l2_latency=(16, 16), l2_wback_latency=(4, 4), l2_beat_gap_rate=0.0,
    l2_exclusive_rate=1.0,
)


class ScriptedCore(CoreStub):
    """Core stub that also issues, holds and flushes chosen micro-ops at chosen cycles.

    Cycles of a script count from `t0`, the first cycle after the whole
    program has been allocated. A scripted micro-op issues at its cycle, or
    at the first cycle after it with its port ready, and only in its first
    allocation. A scripted load also waits while its hold bit is set, as the
    scheduler must. Micro-ops left out of the script follow the knobs.
    """

    # Scripted programs give every op a PC of its own that no later program
    # reuses, so the store-set predictor never holds a scripted load on
    # training left by an earlier program.
    FRESH_PC_BASE = 0x40_0000

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.clear_script()
        self.next_pc = self.FRESH_PC_BASE

    def clear_script(self):
        self.armed = False
        self.t0 = None
        self.issue_at = {}        # (op index, kind) -> (offset, pipe)
        self.retire_after = {}    # op index -> offset before which none of its micro-ops retires
        self.flushes = []         # (offset, op index, kind)
        self.interrupts = []      # offsets of interrupts at the ROB head
        self.scripted_done = set()
        self.scripted_issue = {}  # (op index, kind) -> (cycle, pipe) of its scripted issue
        self.flush_log = []       # (cycle, seq) of scripted flushes sent
        self.interrupt_log = []   # (cycle, seq) of interrupts taken
        self.issue_log = []       # (cycle, op index, kind, pipe) of every issue of the program

    def issue(self, index, kind, offset, pipe=0):
        self.issue_at[(index, kind)] = (offset, pipe)
        self.armed = True

    def hold(self, index, offset):
        self.retire_after[index] = offset
        self.armed = True

    def flush(self, offset, index, kind=LOAD):
        self.flushes.append((offset, index, kind))
        self.armed = True

    def interrupt(self, offset):
        """An interrupt at the ROB head, taken after an AMO or SC that has announced its write."""
        self.interrupts.append(offset)
        self.armed = True

    def load_program(self, ops, expects, results):
        # A script belongs to the next program only
        if not getattr(self, "armed", False):
            self.clear_script()
        self.armed = False
        for op in ops:
            if op.pc == 0:
                op.pc = self.next_pc
                self.next_pc += 4
        super().load_program(ops, expects, results)
        self.t0 = None
        self.scripted_done = set()
        self.scripted_issue = {}
        self.issue_log = []

    # ISSUE
    def _scripted(self, uop):
        key = (uop.index, uop.kind)
        return not uop.wrong and key in self.issue_at and key not in self.scripted_done

    def _pick_issue(self, c, obs, flush_seq):
        forced_loads = [None] * self.cfg.load_pipes
        forced_sta = forced_std = None
        for uop in sorted((u for u in self.waiting if self._scripted(u)), key=lambda u: u.seq):
            offset, pipe = self.issue_at[(uop.index, uop.kind)]
            if self.t0 is None or c < self.t0 + offset:
                continue
            if flush_seq is not None and uop.seq >= flush_seq:
                continue
            if uop.kind == LOAD and (obs.lq_hold >> uop.lq) & 1:
                continue
            if uop.kind == LOAD and obs.ld_ready[pipe] and forced_loads[pipe] is None:
                forced_loads[pipe] = uop
            elif uop.kind in ADDRESS_KINDS and obs.sta_ready and forced_sta is None:
                forced_sta = uop
            elif uop.kind == STD and obs.std_ready and forced_std is None:
                forced_std = uop

        # The knobs fill the ports the script leaves free
        saved = self.waiting
        self.waiting = [u for u in saved if not self._scripted(u)]
        free = copy.copy(obs)
        free.ld_ready = [ready and forced is None for ready, forced in zip(obs.ld_ready, forced_loads)]
        free.sta_ready = obs.sta_ready and forced_sta is None
        free.std_ready = obs.std_ready and forced_std is None
        loads, sta, std = super()._pick_issue(c, free, flush_seq)
        self.waiting = saved

        loads = [forced if forced is not None else pick for forced, pick in zip(forced_loads, loads)]
        for pipe, uop in enumerate((*forced_loads, forced_sta, forced_std)):
            if uop is not None:
                self.scripted_done.add((uop.index, uop.kind))
                self.scripted_issue[(uop.index, uop.kind)] = (c, pipe if uop.kind == LOAD else None)
        return loads, forced_sta or sta, forced_std or std

    def _issue(self, c, uop, pipe, flush):
        super()._issue(c, uop, pipe, flush)
        if not uop.wrong:
            self.issue_log.append((c, uop.index, uop.kind, pipe))

    def issues_of(self, index, kind, after=None):
        return [c for c, i, k, _ in self.issue_log if i == index and k == kind and (after is None or c > after)]

    # RETIRE HOLDS AND FLUSHES
    def _drive(self, drive, retiring, flush, group, picks):
        c = self._cycle_now
        kept = []
        for uop in retiring:
            offset = self.retire_after.get(uop.index)
            if not uop.wrong and offset is not None and (self.t0 is None or c < self.t0 + offset):
                break
            kept.append(uop)
        retiring = kept

        scripted = self._due_flush(c)
        if scripted is not None and (flush is None or scripted <= flush[0]):
            flush = (scripted, "injected", None)
            self.flush_log.append((c, scripted))
            retiring = [u for u in retiring if u.seq < scripted]
            picks_before = picks
            loads, sta, std = picks
            picks = ([u if u is not None and u.seq < scripted else None for u in loads],
                     sta if sta is not None and sta.seq < scripted else None,
                     std if std is not None and std.seq < scripted else None)
            for uop in (*picks_before[0], picks_before[1], picks_before[2]):
                if uop is not None and uop.seq >= scripted:
                    self.scripted_done.discard((uop.index, uop.kind))
                    self.scripted_issue.pop((uop.index, uop.kind), None)
        self.plan = (retiring, flush, group, picks)
        super()._drive(drive, retiring, flush, group, picks)

    def _due_flush(self, c):
        if self.t0 is None:
            return None
        if c - self.t0 in self.interrupts and self.rob:
            self.interrupts.remove(c - self.t0)
            point = self.interrupt_point()
            if point is not None:
                self.interrupt_log.append((c, point))
                return point
        for entry in list(self.flushes):
            offset, index, kind = entry
            if c != self.t0 + offset:
                continue
            self.flushes.remove(entry)
            for uop in self.rob:
                if not uop.wrong and uop.index == index and uop.kind == kind:
                    return uop.seq
        return None

    def decide(self, c, obs, drive):
        self._cycle_now = c
        super().decide(c, obs, drive)

    def commit(self, c, post):
        super().commit(c, post)
        if self.t0 is None and self.slots and self.ptr >= len(self.slots):
            self.t0 = c + 1


class Recorder:
    """Keeps the outputs the environment samples in every cycle, by cycle."""

    def __init__(self, env):
        self.env = env
        self.obs = {}
        self.post = {}
        port = env.port
        sample_obs, sample_post = port.sample_obs, port.sample_post

        def recorded_obs():
            value = sample_obs()
            self.obs[env.cycle] = value
            return value

        def recorded_post():
            value = sample_post()
            self.post[env.cycle] = value
            return value

        port.sample_obs = recorded_obs
        port.sample_post = recorded_post

    def order_requests(self, start=0):
        """Cycles with an ordering-flush request, and the ROB id named."""
        return [(c, obs.order_rob) for c, obs in sorted(self.obs.items())
                if c >= start and obs.order_valid]

    def requests(self, start=0):
        """Channel A requests, as (cycle, opcode, line address)."""
        return [(c, post.a_opcode, post.a_addr) for c, post in sorted(self.post.items())
                if c >= start and post.a_valid]

    def writebacks(self, start=0):
        return [(c, post.c_addr) for c, post in sorted(self.post.items())
                if c >= start and post.c_valid and post.c_beat == 0]

    def forget(self, before):
        for table in (self.obs, self.post):
            for c in [c for c in table if c < before]:
                del table[c]


def scripted_env(dut, build, seed, knobs=None, pages=None, log=None, port_factory=None):
    """An LsuEnv whose core stub follows a script, with a recorder on its port.

    `port_factory(env)` gives a port in place of the simulator's.
    """
    env = LsuEnv(dut, build, seed, knobs or EAGER, pages=pages, port=port_factory and object(), log=log)
    if port_factory is not None:
        env.port = port_factory(env)
    env.core = ScriptedCore(env.cfg, env.knobs, env.rng, env.sb, env.counters, env._wrong_path)
    recorder = Recorder(env)
    return env, env.core, recorder
