from collections import deque

from .config import AMO, D_GRANT_DATA, EXT_SIGN, FENCE, LINE_BYTES, LOAD, LR, PAGE_BYTES, SC, STA, STD
from .core import RESULT_KINDS, SEQ_KINDS, SQ_KINDS
from .model import covers, extend, overlap

# Both builds index the L1 by the page offset (VIPT), so lines whose page
# offsets match share a set
L1D_SETS = PAGE_BYTES // LINE_BYTES


class CheckError(AssertionError):
    """A rule of the interface or a value of the model was broken."""


class MissingPorts(CheckError):
    """The stimulus needs ports that the block does not have."""


class Scoreboard:
    """Checks every output of the block against the model and the interface rules.

    The core stub calls it with the outputs of each cycle before it decides
    that cycle's inputs, so micro-ops that a flush removes in the cycle are
    still live while their outputs of that cycle are checked. Rules that an
    output of that cycle may still break, because a flush in the same cycle
    excuses it, are kept and settled at the end of the cycle.

    With the L2's second agent writing, a load byte may also hold a value
    the agent wrote after the load's youngest older own store, and loads of
    one byte in program order must not see an older value after a newer
    one. The L2 model (`agent`) keeps the agent's writes and is told of
    every committed store.
    """

    def __init__(self, cfg, counters, log=None):
        self.cfg = cfg
        self.counters = counters
        self.log = log
        self.agent = None
        self.sc_outcome = None         # called with (op index, success) when an SC ends otherwise than assumed
        self.store_miss_window = 64    # cycles a store-port miss answer is remembered
        self.reset()

    def reset(self):
        pipes = self.cfg.load_pipes
        self.last_wake = [None] * pipes
        self.expect_wake = {}
        self.claims = {}
        self.deferred = []
        self.ready_history = {}
        self.store_misses = set()
        self.flush_cycles = set()
        self.lq_owner = {}
        self.sq_owner = {}
        self.order_uop = None
        self.first_cycle = None
        self.uncommitted = deque()     # STDs in allocation order, until retired or removed
        self.floor = {}                # pa -> (older own stores, oldest version a later load may see)
        self.ld0_ready_history = {}
        self.reservation = None        # (line, cycle from which the LR can have set it, LR) of the last LR
        self.reservation_doubts = []   # (cycle, reason) of events that may have cleared the reservation

    def fail(self, c, message):
        raise CheckError(f"cycle {c}: {message}")

    # EVENTS FROM THE CORE STUB AND THE MODELS
    def start_after_reset(self, c):
        self.first_cycle = c

    def allocated(self, c, uop, core):
        if uop.kind == LOAD:
            owner = self.lq_owner.get(uop.lq)
            if owner is not None and owner.retire is None and owner.removed is None:
                self.fail(c, f"LQ index {uop.lq} given to {uop} is held by {owner}")
            if uop.lq >= self.cfg.lq_entries:
                self.fail(c, f"LQ index {uop.lq} out of range")
            self.lq_owner[uop.lq] = uop
        elif uop.kind in SQ_KINDS:
            owner = self.sq_owner.get(uop.sq)
            if owner is not None and owner.removed is None:
                if owner.kind in (LR, FENCE):
                    held = owner.retire is None
                else:
                    held = owner.partner is None or owner.partner.retire is None
                if held:
                    self.fail(c, f"SQ index {uop.sq} given to {uop} is held by {owner}")
            if uop.sq >= self.cfg.sq_entries:
                self.fail(c, f"SQ index {uop.sq} out of range")
            self.sq_owner[uop.sq] = uop
        elif uop.sq != uop.partner.sq:
            self.fail(c, f"{uop} got SQ index {uop.sq}, its {uop.partner} has {uop.partner.sq}")
        elif uop.partner.kind == STA:
            self.uncommitted.append(uop)

    def issued(self, c, uop):
        if uop.kind == LOAD:
            self.expect_wake[(c + 3, uop.pipe)] = uop

    def store_miss_answered(self, c):
        self.store_misses.add(c)

    # OUTPUTS OF ONE CYCLE
    def observe(self, c, obs, core):
        cfg = self.cfg
        self.ready_history[c] = obs.sta_ready
        self.ready_history.pop(c - 64, None)
        self.ld0_ready_history[c] = obs.ld_ready[0]
        self.ld0_ready_history.pop(c - 8, None)
        self.store_misses.discard(c - self.store_miss_window)
        self.flush_cycles.discard(c - 64)

        if c == self.first_cycle:
            if obs.lq_free != cfg.lq_entries or obs.sq_free != cfg.sq_entries:
                self.fail(c, f"first cycle after reset shows free counts {obs.lq_free}, {obs.sq_free}")
            if not all(obs.ld_ready) or not obs.sta_ready or not obs.std_ready:
                self.fail(c, "an issue ready is low in the first cycle after reset")
        if obs.lq_free > cfg.lq_entries - core.lq_live:
            self.fail(c, f"LQ free count {obs.lq_free} with {core.lq_live} loads allocated")
        if obs.sq_free > cfg.sq_entries - core.sq_live:
            self.fail(c, f"SQ free count {obs.sq_free} with {core.sq_live} stores uncommitted")

        self.seq_result = None
        for pipe in range(cfg.load_pipes):
            self._load_pipe(c, obs, core, pipe)
        if obs.seq_cmpl_valid and self.seq_result is None:
            self._seq_completion(c, obs, core)
        if obs.sta_cmpl_valid:
            self._sta_completion(c, obs, core)
        if obs.std_cmpl_valid:
            self._std_completion(c, obs, core)
        self._order_request(c, obs, core)

    def _load_pipe(self, c, obs, core, pipe):
        previous = self.last_wake[pipe]
        woke = previous is not None and previous[0] == c - 1 and not previous[2]

        if obs.data_valid[pipe]:
            if not woke:
                self.fail(c, f"pipe {pipe} data for p{obs.data_dest[pipe]} without a wakeup "
                             f"that was not cancelled in the cycle before")
            uop = previous[1]
            if obs.data_dest[pipe] != uop.dest:
                self.fail(c, f"pipe {pipe} data for p{obs.data_dest[pipe]}, woken was p{uop.dest} of {uop}")
            if uop.removed is not None:
                self.fail(c, f"data for {uop}, removed by the flush of cycle {uop.removed}")
            if uop.kind in RESULT_KINDS:
                self._seq_result(c, obs, core, pipe, uop)
            else:
                self._barrier_passed(c, uop, core)
                if not obs.cmpl_valid[pipe] or obs.cmpl_exc[pipe]:
                    self.fail(c, f"pipe {pipe} data for {uop} without a completion")
                if obs.cmpl_rob[pipe] != uop.rob:
                    self.fail(c, f"pipe {pipe} data for {uop} completes rob {obs.cmpl_rob[pipe]:#x}")
                self._htval(c, uop, f"o_ld_cmpl_htval[{pipe}]", obs.cmpl_htval[pipe], 0)
                if uop.cmpl is not None:
                    self.fail(c, f"{uop} completes again (first at cycle {uop.cmpl})")
                expect = uop.expect
                if expect.cause is not None:
                    self.fail(c, f"{uop} delivered {obs.data[pipe]:#x}, expected exception cause {expect.cause}")
                versions = self._agent_versions(uop, obs.data[pipe], c)
                if (((versions is None and obs.data[pipe] != expect.value) or versions == [])
                        and not self._unchecked(expect) and self._unseen_store(c, uop, core) is None):
                    self.fail(c, f"{uop} returned {obs.data[pipe]:#018x}, expected {expect.value:#018x} "
                                 f"(pa {expect.pa:#x}), and every older store to its bytes resolved "
                                 f"in time for it to be seen{self._agent_note(expect)}")
                uop.data = c
                uop.value = obs.data[pipe]
                uop.cmpl = c
                core.last_progress = c
                self.counters.loads_completed += 1
        elif woke:
            uop = previous[1]
            self.deferred.append((uop, f"pipe {pipe} woke {uop} at cycle {c - 1} without cancel, "
                                       f"but delivered no data"))

        if obs.cmpl_valid[pipe] and not obs.data_valid[pipe]:
            if not obs.cmpl_exc[pipe]:
                self.fail(c, f"pipe {pipe} completion of rob {obs.cmpl_rob[pipe]:#x} without data or exception")
            uop = core.by_rob.get(obs.cmpl_rob[pipe])
            if uop is None or uop.kind != LOAD or uop.issue is None:
                self.fail(c, f"pipe {pipe} exception completion of rob {obs.cmpl_rob[pipe]:#x}, "
                             f"which is no issued load ({uop})")
            if uop.cmpl is not None:
                self.fail(c, f"{uop} completes again (first at cycle {uop.cmpl})")
            expect = uop.expect
            cause, tval = obs.cmpl_cause[pipe], obs.cmpl_tval[pipe]
            if expect.cause is None:
                self.fail(c, f"{uop} completed with cause {cause}, tval {tval:#x}; expected value {expect.value:#x}")
            if cause != expect.cause or tval != expect.tval:
                self.fail(c, f"{uop} completed with cause {cause}, tval {tval:#x}; "
                             f"expected cause {expect.cause}, tval {expect.tval:#x}")
            self._htval(c, uop, f"o_ld_cmpl_htval[{pipe}]", obs.cmpl_htval[pipe], expect.htval)
            if not uop.cancels:
                self.fail(c, f"{uop} completed with an exception without a cancelled wakeup")
            uop.cmpl = c
            uop.cause = cause
            uop.tval = tval
            core.last_progress = c

        if obs.wake_valid[pipe]:
            dest = obs.wake_dest[pipe]
            uop = core.by_dest.get(dest)
            if uop is None:
                self.fail(c, f"pipe {pipe} wakeup of p{dest}, which no live load writes")
            if uop.issue is None or uop.issue > c - 3:
                self.fail(c, f"pipe {pipe} wakeup of {uop} issued at {uop.issue}")
            if uop.cmpl is not None:
                self.fail(c, f"pipe {pipe} wakeup of {uop}, completed at {uop.cmpl}")
            cancelled = bool(obs.cancel[pipe])
            if uop.kind in RESULT_KINDS:
                if pipe != 0 or cancelled:
                    self.fail(c, f"pipe {pipe} wakeup of {uop} (cancel {int(cancelled)}): a sequencer result "
                                 f"wakes pipe 0 and is never cancelled")
                if self.ld0_ready_history.get(c - 3, 1):
                    self.fail(c, f"pipe 0 wakeup of {uop}, but o_ld_issue_ready[0] was high three cycles "
                                 f"earlier, so the slot was not claimed")
                if not core.rob or core.rob[0] is not uop:
                    self.fail(c, f"pipe 0 wakeup of {uop}, which is not at the ROB head")
            uop.wakeups.append(c)
            if cancelled:
                uop.cancels.append(c)
            elif uop.avail is None:
                uop.avail = c + 1
            self.last_wake[pipe] = (c, uop, cancelled)

        expected = self.expect_wake.pop((c, pipe), None)
        if expected is not None and expected.removed is None:
            if not obs.wake_valid[pipe] or obs.wake_dest[pipe] != expected.dest:
                self.deferred.append((expected, f"pipe {pipe} shows no wakeup of {expected} "
                                                f"three cycles after its issue at {expected.issue}"))

        claim = self.claims.pop((c, pipe), None)
        if claim is not None and not obs.wake_valid[pipe]:
            self.deferred.append((claim, f"pipe {pipe} ready was low at cycle {claim} but no "
                                         f"replay woke three cycles later"))
        if not obs.ld_ready[pipe]:
            self.claims[(c + 3, pipe)] = c

    def _htval(self, c, uop, port, seen, expected):
        """htval of a completion: the guest-page fault's value, and zero with every other completion.

        `seen` is None when the block has no htval ports.
        """
        if seen is not None and seen != expected:
            self.fail(c, f"{uop} completed with {port} {seen:#x}, expected {expected:#x}"
                         f" (cause {uop.expect.cause}, tval {uop.expect.tval:#x})")
        if seen is not None:
            self.counters.htval_checks += 1

    # SEQUENCER
    def _seq_result(self, c, obs, core, pipe, uop):
        """Data of an LR, SC or AMO on pipe 0, with its completion on o_seq_cmpl."""
        if pipe != 0 or obs.cmpl_valid[pipe]:
            self.fail(c, f"pipe {pipe} data for {uop} with o_ld_cmpl_valid {obs.cmpl_valid[pipe]}: a sequencer "
                         f"result comes on pipe 0 with o_ld_cmpl_valid low")
        if not obs.seq_cmpl_valid or obs.seq_cmpl_rob != uop.rob or obs.seq_cmpl_exc:
            self.fail(c, f"pipe 0 data for {uop} without its o_seq_cmpl (valid {obs.seq_cmpl_valid}, rob "
                         f"{obs.seq_cmpl_rob:#x}, exception {obs.seq_cmpl_exc})")
        self.seq_result = uop
        self._seq_started(c, uop, core)
        self._htval(c, uop, "o_seq_cmpl_htval", obs.seq_cmpl_htval, 0)
        expect = uop.expect
        value = obs.data[pipe]
        if expect.cause is not None:
            self.fail(c, f"{uop} returned {value:#x}, expected exception cause {expect.cause}")
        if uop.kind == LR:
            versions = self._agent_versions(uop, value, c, EXT_SIGN)
            if ((versions is None and value != expect.value) or versions == []) and not self._unchecked(expect):
                self.fail(c, f"{uop} returned {value:#018x}, expected {expect.value:#018x}"
                             f"{self._agent_note(expect)}")
            self.reservation = (expect.pa // LINE_BYTES, max(uop.head or 0, uop.issue), uop)
        elif uop.kind == AMO:
            if self._unchecked(expect):
                pass
            elif self._agent_versions(uop, value, c, EXT_SIGN) is not None:
                self.fail(c, f"the second agent wrote bytes of {uop}, whose result the model cannot order "
                             f"against the agent's writes; keep the agent's writes off AMO lines")
            elif value != expect.value:
                self.fail(c, f"{uop} returned {value:#018x}, expected the old value {expect.value:#018x}")
            if uop.performed is None:
                self.fail(c, f"{uop} completed without announcing its write on o_seq_perform_valid")
            if c < uop.performed + 2:
                self.fail(c, f"{uop} completed at cycle {c}, but its write announced at {uop.performed} "
                             f"takes place from the next cycle and is done before the completion")
        else:
            self._sc_result(c, uop, value, core)
        uop.data = c
        uop.value = value
        uop.cmpl = c
        core.last_progress = c
        self.counters.atomics_completed += 1

    def _sc_result(self, c, uop, value, core):
        expect = uop.expect
        if value not in (0, 1):
            self.fail(c, f"{uop} returned {value:#x}, an SC returns 0 or 1")
        success = value == 0
        if success and uop.performed is None:
            self.fail(c, f"{uop} returned 0 without announcing its write on o_seq_perform_valid")
        if success and c < uop.performed + 2:
            self.fail(c, f"{uop} completed at cycle {c}, but its write announced at {uop.performed} "
                         f"takes place from the next cycle and is done before the completion")
        if not success and uop.performed is not None:
            self.fail(c, f"{uop} returned 1 but announced a write at cycle {uop.performed}")
        if success and not expect.reserved:
            self.fail(c, f"{uop} succeeded, but no LR since the last SC reserved its line "
                         f"({self._reservation_note()})")
        if not success:
            self.counters.sc_failures += 1
        if not success and expect.reserved:
            reason = self._reservation_lost(c, uop)
            if reason is None:
                self.fail(c, f"{uop} failed, but the reservation of its line could not have been lost: no "
                             f"probe of the line, no fill in its set and no flush of a started LR or SC since "
                             f"the LR ({self._reservation_note()})")
            if self.log is not None:
                self.log.info("cycle %d: %s failed: %s", c, uop, reason)
            if not uop.wrong and self.sc_outcome is not None:
                self.sc_outcome(uop.index, False)
        # A flush can still remove this SC, and the one sent again finds the
        # reservation cleared
        self.reservation_doubts.append((c, f"{uop} completed at cycle {c}"))

    def _reservation_note(self):
        if self.reservation is None:
            return "no LR has completed since reset"
        line, since, lr = self.reservation
        return f"last LR {lr} reserved line {line:#x}, from cycle {since}"

    def _reservation_lost(self, c, uop):
        """Why the reservation of the SC's line may have been cleared before the SC, or None.

        An eviction is not seen at the ports, but it needs a fill of another
        line of the same set, which is. A flush clears the reservation when
        it removes an LR or SC that the sequencer had started, which the ports
        do not show either, so any removed LR or SC that had been at the ROB
        head with its operands issued counts.
        """
        if self.reservation is None:
            return None
        line, since, _ = self.reservation
        if line != uop.expect.pa // LINE_BYTES:
            return None
        for cycle, reason in self.reservation_doubts:
            if since <= cycle <= c:
                return reason
        agent = self.agent
        if agent is None:
            return None
        for access in agent.accesses:
            if (access.line == line and access.accepted is not None and access.accepted <= c
                    and (access.answered is None or access.answered >= since)):
                return f"{access} was taken at cycle {access.accepted}"
        for cycle, channel, opcode, other, beat in agent.log:
            if (channel == "D" and opcode == D_GRANT_DATA and beat == 0 and other != line
                    and other % L1D_SETS == line % L1D_SETS and since <= cycle <= c):
                return f"line {other:#x} of the same set was filled at cycle {cycle}"
        return None

    def _seq_started(self, c, uop, core):
        """Rules of a sequencer completion: at the ROB head, once, with its operands issued."""
        if not core.rob or core.rob[0] is not uop:
            self.fail(c, f"{uop} completes while not at the ROB head (head {core.rob[0] if core.rob else None})")
        if uop.cmpl is not None:
            self.fail(c, f"{uop} completes again (first at cycle {uop.cmpl})")
        if uop.kind in RESULT_KINDS and (uop.issue is None or uop.issue >= c):
            self.fail(c, f"{uop} completes before its address was issued")
        if uop.kind in (SC, AMO) and uop.expect.cause is None and (
                uop.partner is None or uop.partner.issue is None or uop.partner.issue >= c):
            self.fail(c, f"{uop} completes before its STD was issued")

    def _seq_completion(self, c, obs, core):
        """A completion on o_seq_cmpl without data: a FENCE or a faulting LR, SC or AMO."""
        uop = core.by_rob.get(obs.seq_cmpl_rob)
        if uop is None or uop.kind not in SEQ_KINDS:
            self.fail(c, f"o_seq_cmpl of rob {obs.seq_cmpl_rob:#x}, which is no live FENCE, AMO, LR or SC ({uop})")
        self._seq_started(c, uop, core)
        expect = uop.expect
        exc, cause, tval = obs.seq_cmpl_exc, obs.seq_cmpl_cause, obs.seq_cmpl_tval
        if exc:
            if expect.cause is None:
                self.fail(c, f"{uop} completed with cause {cause}, tval {tval:#x}; expected no exception")
            if cause != expect.cause or tval != expect.tval:
                self.fail(c, f"{uop} completed with cause {cause}, tval {tval:#x}; "
                             f"expected cause {expect.cause}, tval {expect.tval:#x}")
            if uop.performed is not None:
                self.fail(c, f"{uop} completed with an exception after announcing a write at {uop.performed}")
            self._htval(c, uop, "o_seq_cmpl_htval", obs.seq_cmpl_htval, expect.htval)
            uop.cause = cause
            uop.tval = tval
        elif uop.kind == FENCE:
            self._htval(c, uop, "o_seq_cmpl_htval", obs.seq_cmpl_htval, 0)
        else:
            expected = f"cause {expect.cause}" if expect.cause is not None else f"value {expect.value:#x}"
            self.fail(c, f"{uop} completed without data on pipe 0 and without an exception; expected {expected}")
        uop.cmpl = c
        core.last_progress = c
        self.counters.atomics_completed += 1

    def perform(self, c, post, core, flush):
        """o_seq_perform_valid, read once the inputs of cycle c are applied."""
        if not post.perform_valid:
            return
        uop = core.by_rob.get(post.perform_rob)
        if uop is None or uop.kind not in (SC, AMO):
            self.fail(c, f"o_seq_perform_valid for rob {post.perform_rob:#x}, which is no live AMO or SC ({uop})")
        if not core.rob or core.rob[0] is not uop:
            self.fail(c, f"o_seq_perform_valid for {uop}, which is not at the ROB head")
        if uop.performed is not None or uop.cancelled is not None or uop.cmpl is not None:
            self.fail(c, f"o_seq_perform_valid for {uop} again (announced {uop.performed}, cancelled "
                         f"{uop.cancelled}, completed {uop.cmpl})")
        expect = uop.expect
        if expect.cause is not None:
            self.fail(c, f"o_seq_perform_valid for {uop}, which faults with cause {expect.cause}")
        if uop.issue is None or uop.partner is None or uop.partner.issue is None:
            self.fail(c, f"o_seq_perform_valid for {uop} before its address and STD were issued")
        if uop.kind == SC and not expect.reserved:
            self.fail(c, f"o_seq_perform_valid for {uop}, but no LR since the last SC reserved its line "
                         f"({self._reservation_note()})")
        if flush is not None and flush[0] <= uop.seq:
            uop.cancelled = c
            return
        uop.performed = c
        if self.agent is not None:
            self.agent.store_committed(expect.pa, uop.op.nbytes, expect.data)

    def removed(self, c, uop):
        """A flush removed a micro-op that takes an SQ entry."""
        if uop.kind not in (LR, SC) or uop.head is None or uop.issue is None:
            return
        if uop.kind == SC and (uop.partner is None or uop.partner.issue is None):
            return
        self.reservation_doubts.append((c, f"a flush at cycle {c} removed {uop}, which may have started"))

    def _barrier_passed(self, c, load, core):
        """No load returns data before every older FENCE, AMO, LR and SC has completed."""
        for uop in core.rob:
            if uop.seq >= load.seq:
                break
            if uop.kind in SEQ_KINDS and (uop.cmpl is None or uop.cmpl >= c):
                self.fail(c, f"{load} returned data while the older {uop} has not completed")

    def _sta_completion(self, c, obs, core):
        uop = core.by_rob.get(obs.sta_cmpl_rob)
        if uop is None or uop.kind != STA or uop.issue is None:
            self.fail(c, f"STA completion of rob {obs.sta_cmpl_rob:#x}, which is no issued STA ({uop})")
        if uop.cmpl is not None:
            self.fail(c, f"{uop} completes again (first at cycle {uop.cmpl})")
        if c < uop.issue + 4:
            self.fail(c, f"{uop} issued at {uop.issue} completes early")
        if c > uop.issue + 4:
            if not any(uop.issue < miss < c for miss in self.store_misses):
                self.fail(c, f"{uop} issued at {uop.issue} completes late without a DTLB miss")
            if self.ready_history.get(c - 4, 0):
                self.fail(c, f"{uop} re-entered at cycle {c - 4} while o_sta_issue_ready was high")
        expect = uop.expect
        exc, cause, tval = obs.sta_cmpl_exc, obs.sta_cmpl_cause, obs.sta_cmpl_tval
        if expect.cause is None and exc:
            self.fail(c, f"{uop} completed with cause {cause}, tval {tval:#x}; expected no exception")
        if expect.cause is not None and (not exc or cause != expect.cause or tval != expect.tval):
            self.fail(c, f"{uop} completed with exception {exc}, cause {cause}, tval {tval:#x}; "
                         f"expected cause {expect.cause}, tval {expect.tval:#x}")
        self._htval(c, uop, "o_sta_cmpl_htval", obs.sta_cmpl_htval, expect.htval if exc else 0)
        uop.cmpl = c
        if exc:
            uop.cause = cause
            uop.tval = tval
        core.last_progress = c
        if uop.partner is not None and uop.partner.cmpl is not None:
            self.counters.stores_completed += 1

    def _std_completion(self, c, obs, core):
        uop = core.by_rob.get(obs.std_cmpl_rob)
        if uop is None or uop.kind != STD or uop.issue is None:
            self.fail(c, f"STD completion of rob {obs.std_cmpl_rob:#x}, which is no issued STD ({uop})")
        if uop.cmpl is not None:
            self.fail(c, f"{uop} completes again (first at cycle {uop.cmpl})")
        if c != uop.issue + 1:
            self.fail(c, f"{uop} issued at {uop.issue} completes at {c}, expected issue plus 1")
        uop.cmpl = c
        core.last_progress = c
        if uop.partner.cmpl is not None:
            self.counters.stores_completed += 1

    def _order_request(self, c, obs, core):
        pending = self.order_uop
        if pending is not None and pending.removed is not None:
            pending = None
        if not obs.order_valid:
            if pending is not None:
                self.fail(c, f"ordering-flush request for {pending} dropped without a flush")
            self.order_uop = None
            return
        uop = core.by_rob.get(obs.order_rob)
        if uop is None or uop.kind != LOAD:
            self.fail(c, f"ordering-flush request names rob {obs.order_rob:#x}, which is no live load ({uop})")
        if pending is not None and uop.seq > pending.seq:
            self.fail(c, f"ordering-flush request moved from {pending} to the younger {uop}")
        if uop is not pending:
            if uop.data is None:
                self.fail(c, f"ordering-flush request for {uop}, which has returned no value")
            store = self._violated_store(c, uop, core)
            if store is None and not self._line_taken(c, uop, core):
                self.fail(c, f"ordering-flush request for {uop} (issued {uop.issue}, data at {uop.data}) with "
                             f"no older overlapping store whose STA completed at or after that cycle, and no "
                             f"older load to its line delivered after it"
                             f"{self._line_note(uop, core)}")
            core.order = uop
            core.order_due = None
        self.order_uop = uop

    def _unseen_store(self, c, load, core):
        """An older store to the load's bytes whose address the load, delivering in cycle c, can have missed.

        A load sees a store when its address stage (issue plus 1) is no
        earlier than the store's address write (STA issue plus 2). Counted
        from the load's data cycle and the STA completion, that holds when the
        STA completed at least one cycle before the data.
        """
        load_pa, load_size = load.expect.pa, load.op.size
        for store in core.stores:
            if (store.seq < load.seq and store.removed is None and store.expect.cause is None
                    and (store.cmpl is None or store.cmpl >= c)
                    and overlap(store.expect.pa, store.op.size, load_pa, load_size)):
                return store
        return None

    def retiring_load(self, c, uop):
        if self._unchecked(uop.expect):
            return
        versions = self._agent_versions(uop, uop.value, uop.data)
        if (versions is None and uop.value != uop.expect.value) or versions == []:
            self.fail(c, f"{uop} retires with {uop.value:#018x} returned at cycle {uop.data}, expected "
                         f"{uop.expect.value:#018x}; no ordering flush was requested for it in time"
                         f"{self._agent_note(uop.expect)}")
        if versions:
            self._coherent(c, uop, versions)

    # SECOND AGENT
    def _unchecked(self, expect):
        """The test checks the values of this line by its own rules (the L2 model's `unchecked`)."""
        agent = self.agent
        return agent is not None and expect.pa is not None and expect.pa // LINE_BYTES in agent.unchecked

    def _agent_versions(self, uop, value, delivered, ext=None):
        """Per byte, the versions a load value can be, when the agent wrote any of its bytes.

        None when the agent never wrote them, so the model's value is the
        only one, and an empty list when some byte matches no version.
        """
        agent = self.agent
        if agent is None or not agent.history:
            return None
        expect = uop.expect
        nbytes = uop.op.nbytes
        pa = expect.pa
        if not any(pa + i in agent.history for i in range(nbytes)):
            return None
        mask = (1 << (8 * nbytes)) - 1
        raw = value & mask
        if extend(raw, uop.op.size, uop.op.ext if ext is None else ext) != value:
            return []
        own = expect.value & mask
        older = expect.older or (0,) * nbytes
        found = []
        for i in range(nbytes):
            shift = 8 * i
            versions = agent.versions(pa + i, (raw >> shift) & 0xFF, (own >> shift) & 0xFF, older[i],
                                      uop.issue, delivered)
            if not versions:
                return []
            found.append(versions)
        return found

    def _line_taken(self, c, load, core):
        """The load-load rule: an older load to the load's line delivered after it, so the line may
        have left the L1 in between.

        The line leaves by a ProbeInvalidate or by an eviction, and a clean
        eviction is not seen at the ports, nor is the older load's line read
        again when it forwards. So only the older load is required.
        """
        if load.expect.pa is None:
            return False
        line = load.expect.pa >> 6
        return any(u.kind == LOAD and u.seq < load.seq and u.removed is None and u.expect.pa is not None
                   and u.expect.pa >> 6 == line and u.data is not None and load.data <= u.data <= c
                   for u in core.rob)

    def _line_note(self, load, core):
        if self.agent is None or load.expect.pa is None:
            return ""
        line = load.expect.pa >> 6
        older = [(u, u.issue, u.data) for u in core.rob
                 if u.kind == LOAD and u.seq < load.seq and u.expect.pa is not None and u.expect.pa >> 6 == line]
        trail = [entry for entry in self.agent.log if entry[3] == line][-8:]
        return f"; older loads of the line (issue, data) {older}; its last messages {trail}"

    def _agent_note(self, expect):
        agent = self.agent
        if agent is None or expect.pa is None:
            return ""
        writes = [(pa, [(w.time, w.value) for w in agent.history[pa]])
                  for pa in range(expect.pa, expect.pa + 8) if pa in agent.history]
        return f"; agent writes (cycle, byte) {writes}" if writes else ""

    def _coherent(self, c, uop, versions):
        """Loads of one byte in program order never see an older version after a newer one."""
        expect = uop.expect
        older = expect.older or (0,) * len(versions)
        for i, found in enumerate(versions):
            pa = expect.pa + i
            previous = self.floor.get(pa)
            if previous is not None and previous[0] == older[i]:
                feasible = [v for v in found if v >= previous[1]]
                if not feasible:
                    self.fail(c, f"{uop} read byte {pa:#x} as version {sorted(found)} (-1 the own store or "
                                 f"memory, k the agent's k-th write) after the older {previous[2]} read "
                                 f"version {previous[1]}: new then old")
                floor = min(feasible)
            else:
                floor = min(found)
            self.floor[pa] = (older[i], floor, uop)

    def _violated_store(self, c, load, core):
        """An older store that the load can have missed, or None."""
        load_pa, load_size = load.expect.pa, load.op.size
        older = [s for s in core.stores
                 if s.seq < load.seq and s.removed is None and s.cmpl is not None
                 and s.expect.cause is None]
        for store in older:
            if not (load.data <= store.cmpl <= c):
                continue
            if not overlap(store.expect.pa, store.op.size, load_pa, load_size):
                continue
            hidden = any(
                store.seq < other.seq and other.cmpl < load.data
                and covers(other.expect.pa, other.op.size, load_pa, load_size)
                for other in older)
            if not hidden:
                return store
        return None

    # END OF THE CYCLE
    def end_cycle(self, c, core, flushed):
        if flushed:
            self.flush_cycles.add(c)
        uncommitted = self.uncommitted
        while uncommitted and (uncommitted[0].retire is not None or uncommitted[0].removed is not None):
            std = uncommitted.popleft()
            if std.retire is not None and self.agent is not None:
                expect = std.partner.expect
                self.agent.store_committed(expect.pa, std.op.nbytes, expect.data)
        for subject, message in self.deferred:
            if isinstance(subject, int):
                if any(subject - 1 <= f <= c for f in self.flush_cycles):
                    continue
            elif subject.removed is not None:
                continue
            self.fail(c, message)
        self.deferred = []

    def check_reset_outputs(self, c, values):
        raised = [name for name, value in values.items() if value]
        if raised:
            self.fail(c, f"outputs high while i_rst_n is low: {', '.join(raised)}")
