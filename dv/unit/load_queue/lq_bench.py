"""Stimulus, neighbour stubs and per-cycle checking for the load queue."""

import os
import random
from collections import deque
from dataclasses import dataclass

from cocotb.triggers import FallingEdge, Timer

from lq_model import (ALLOC_LANES, CONFIGS, LD_DONE, LD_FAULT, LD_REPLAY, LD_SLEEP,
                      MISS_FULL, MISS_MSHR, MISS_PRESENT, PPN_W, RETIRE_LANES, UOP_AMO,
                      UOP_FENCE, UOP_LOAD, UOP_LR, UOP_SC, UOP_STA, UOP_STD, VA_W, WAIT_BARRIER,
                      WAIT_MISS, WAIT_MSHR, WAIT_MSHR_ANY, WAIT_SQ_DRAIN, WAIT_STD, WAIT_TLB,
                      Inputs, LoadQueueModel, Prediction, Search, Update, before_snapshot, byte_mask, older,
                      same_or_younger)

BARRIER_KINDS = (UOP_LR, UOP_SC, UOP_AMO, UOP_FENCE)

BUILD = os.environ.get("MFL_BUILD", "large")
CFG = CONFIGS[BUILD]


@dataclass
class Knobs:
    alloc: float = 0.5
    store_lane: float = 0.3
    issue: float = 0.6
    issue_young: float = 0.0
    retire: float = 0.6
    flush: float = 0.02
    flush_tail: float = 0.0
    search: float = 0.4
    miss_ready: float = 0.7
    tlb_refill: float = 0.05
    mshr_flip: float = 0.04
    all_busy: float = 0.01
    sq_drain: float = 0.3
    std_data: float = 0.1
    update_in_flush: float = 0.5
    done: int = 4
    fault: int = 1
    replay: int = 2
    sleep: int = 5
    page_replay: float = 0.5
    search_reach: int = 6
    hold: float = 0.3
    pred_store: float = 0.7
    pred_stray: float = 0.02
    pred_keep_in_flush: float = 0.5
    st_ready: float = 0.1
    line_event: float = 0.05
    event_invalid: float = 0.8
    barrier: float = 0.0
    barrier_done: float = 0.3
    barrier_lag: int = 2
    barrier_group: float = 0.0  # a barrier leads the group while none is pending
    slot: float = 0.0
    slot_again: float = 0.3
    watchdog: int = 3000


def quiet_knobs(**changes):
    """Every source of random traffic off, for directed tests."""
    knobs = Knobs(alloc=0, issue=0, retire=0, flush=0, search=0, miss_ready=0, tlb_refill=0,
                  mshr_flip=0, all_busy=0, sq_drain=0, std_data=0, update_in_flush=0, hold=0,
                  pred_stray=0, st_ready=0, line_event=0, barrier=0, barrier_done=0, slot=0,
                  slot_again=0)
    for name, value in changes.items():
        setattr(knobs, name, value)
    return knobs


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (lane * width)
    return word


def unpack(word, width, count):
    return [(word >> (lane * width)) & ((1 << width) - 1) for lane in range(count)]


class Bench:
    def __init__(self, dut, seed, knobs=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.k = knobs or Knobs()
        self.cfg = CFG
        self.model = LoadQueueModel(CFG)
        self.cycle = 0
        self.reset_left = 0
        self.synced = False
        self.pending = {}
        self.script = {}
        self.answer_plan = {}
        self.answer_delay = None
        self.obs = {}
        self.inp = None
        self.last_alloc = []
        self.last_progress = 0
        self.ppn_pool = [0x123_4567_89AB, 0x000_0000_0001, 0xFFF_FFFF_FFFF]
        self.dword_pool = [0x000, 0x001, 0x0C8, 0x1FF]
        self.pred_script = deque()
        self.last_violation = None
        self.reset_env()

    # POINTER FORMS
    def lq_ptr(self, pos):
        return pos % (2 * self.cfg.lq)

    def sq_ptr(self, pos):
        return (((pos // self.cfg.sq) % 2) << self.cfg.sq_idx_w) | (pos % self.cfg.sq)

    def rob(self, value):
        return value % (1 << self.cfg.rob_w)

    def reset_env(self):
        cfg = self.cfg
        self.rob_next = 0
        self.info = {}
        self.sq_head = 0
        self.sq_tail = 0
        self.sq_rob = {}
        self.sq_valid = [0] * cfg.sq
        self.sq_ready = [0] * cfg.sq
        self.preds = {}
        self.stages = [[None, None, None] for _ in range(cfg.pipes)]
        self.issued = set()
        self.answers = deque()
        self.last_answer = -1
        self.mshr_busy = 0
        self.busy_phase = 0
        self.barriers = {}
        self.barrier_hist = [(0, 0)] * 4
        self.slot_req = False

    # ONE CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.obs = self.read_registered()
        if self.synced:
            self.check_registered()
        inp = self.make_inputs()
        self.inp = inp
        self.drive(inp)
        await Timer(1, unit="ns")
        self.obs.update(self.read_comb())
        if inp.rst_n:
            self.check_comb(inp)
        self.advance(inp)
        self.cycle += 1
        if self.model.occupancy == 0:
            self.last_progress = self.cycle
        if self.cycle - self.last_progress > self.k.watchdog:
            self.fail(f"no load retired for {self.k.watchdog} cycles")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, predicate, limit, what):
        for _ in range(limit):
            await self.step()
            if predicate():
                return
        raise AssertionError(f"cycle {self.cycle}: {what} not seen within {limit} cycles")

    async def reset(self, cycles=2):
        self.reset_left = cycles
        while self.reset_left:
            await self.step()

    # OBSERVATION
    def read_registered(self):
        dut, cfg = self.dut, self.cfg
        return {
            "tail": int(dut.o_tail_ptr.value),
            "free": int(dut.o_free.value),
            "hold": int(dut.o_hold.value),
            "issue_hold": int(dut.o_issue_hold.value),
            "issue_ready": unpack(int(dut.o_issue_ready.value), 1, cfg.pipes),
            "replay_valid": unpack(int(dut.o_replay_valid.value), 1, cfg.pipes),
            "replay_idx": unpack(int(dut.o_replay_idx.value), cfg.lq_idx_w, cfg.pipes),
            "replay_translated": unpack(int(dut.o_replay_translated.value), 1, cfg.pipes),
            "replay_ppn": unpack(int(dut.o_replay_ppn.value), PPN_W, cfg.pipes),
            "miss_valid": int(dut.o_miss_req_valid.value),
            "miss_idx": int(dut.o_miss_req_idx.value),
            "miss_line": int(dut.o_miss_req_line.value),
            "miss_oldest": int(dut.o_miss_req_oldest.value),
            "oldest_valid": int(dut.o_oldest_valid.value),
            "oldest_ptr": int(dut.o_oldest_ptr.value),
            "oldest_wait_valid": int(dut.o_oldest_wait_valid.value),
            "oldest_wait_line": int(dut.o_oldest_wait_line.value),
            "oldest_wait_asleep": int(dut.o_oldest_wait_asleep.value),
            "oldest_wait_mshr": int(dut.o_oldest_wait_mshr.value),
            "grant": int(dut.o_seq_slot_grant.value),
        }

    def read_comb(self):
        dut, cfg = self.dut, self.cfg
        pipes = cfg.pipes
        rd = {
            "rob_id": unpack(int(dut.o_rd_rob_id.value), cfg.rob_w, pipes),
            "ptr": unpack(int(dut.o_rd_ptr.value), cfg.lq_idx_w + 1, pipes),
            "snapshot": unpack(int(dut.o_rd_snapshot.value), cfg.sq_idx_w + 1, pipes),
            "va": unpack(int(dut.o_rd_va.value), VA_W, pipes),
            "size": unpack(int(dut.o_rd_size.value), 2, pipes),
            "ext": unpack(int(dut.o_rd_ext.value), 2, pipes),
            "dest": unpack(int(dut.o_rd_dest.value), cfg.preg_w, pipes),
            "translated": unpack(int(dut.o_rd_translated.value), 1, pipes),
            "ppn": unpack(int(dut.o_rd_ppn.value), PPN_W, pipes),
        }
        return {
            "rd": rd,
            "violation_valid": int(dut.o_violation_valid.value),
            "violation_rob": int(dut.o_violation_rob_id.value),
            "violation_train": int(dut.o_violation_train.value),
            "violation_load_ssit": int(dut.o_violation_load_ssit_idx.value),
            "violation_store_ssit": int(dut.o_violation_store_ssit_idx.value),
            "near_valid": unpack(int(dut.o_near_train_valid.value), 1, pipes),
            "near_load_ssit": unpack(int(dut.o_near_train_load_ssit_idx.value), 10, pipes),
            "near_sq_idx": unpack(int(dut.o_near_train_sq_idx.value), cfg.sq_idx_w, pipes),
            "near_left": unpack(int(dut.o_near_train_left.value), 1, pipes),
            "near_store_ssit": unpack(int(dut.o_near_store_ssit_idx.value), 10, pipes),
        }

    def fail(self, text):
        raise AssertionError(f"{BUILD} cycle {self.cycle}: {text}")

    def check_registered(self):
        exp = self.model.registered()
        got = self.obs
        for name in ("tail", "free", "issue_ready", "replay_valid", "grant"):
            if got[name] != exp[name]:
                self.fail(f"{name} is {got[name]}, model {exp[name]}")
        # The bit of a free entry carries no meaning.
        live = sum(1 << idx for idx in self.model.age_order())
        if got["hold"] & live != exp["hold"]:
            self.fail(f"hold bits {got['hold'] & live:#x}, model {exp['hold']:#x}")
        if got["oldest_valid"] != int(exp["oldest"] is not None) or \
                (exp["oldest"] is not None and got["oldest_ptr"] != exp["oldest"]):
            self.fail(f"oldest {got['oldest_valid']}/{got['oldest_ptr']:#x}, "
                      f"model {exp['oldest']}")
        wait = exp["oldest_wait"]
        if got["oldest_wait_valid"] != int(wait is not None) or (wait is not None and (
                got["oldest_wait_line"], got["oldest_wait_asleep"]) != (wait[0], int(wait[1]))) or (
                wait is not None and wait[1] and got["oldest_wait_mshr"] != wait[2]):
            self.fail(f"oldest load's wait {got['oldest_wait_valid']}/{got['oldest_wait_line']:#x}/"
                      f"{got['oldest_wait_asleep']}/{got['oldest_wait_mshr']}, model {wait}")
        for pipe in range(self.cfg.pipes):
            page = exp["replay_page"][pipe]
            if got["replay_translated"][pipe] != int(page is not None and page[0]) or (
                    page is not None and page[0] and got["replay_ppn"][pipe] != page[1]):
                self.fail(f"replay page of pipe {pipe} is {got['replay_translated'][pipe]}/"
                          f"{got['replay_ppn'][pipe]:#x}, model {page}")
            if exp["replay_valid"][pipe] and got["replay_idx"][pipe] != exp["replay_idx"][pipe]:
                self.fail(f"replay idx of pipe {pipe} is {got['replay_idx'][pipe]}, "
                          f"model {exp['replay_idx'][pipe]}")
        miss = exp["miss"]
        if got["miss_valid"] != int(miss is not None):
            self.fail(f"miss request valid {got['miss_valid']}, model {miss}")
        if miss is not None:
            for name in ("idx", "line", "oldest"):
                if got[f"miss_{name}"] != miss[name]:
                    self.fail(f"miss request {name} {got[f'miss_{name}']:#x}, "
                              f"model {miss[name]:#x}")

    def check_comb(self, inp):
        model, got = self.model, self.obs
        for pipe in range(self.cfg.pipes):
            exp = model.read_port(inp, inp.rd_idx[pipe])
            for name, value in exp.items():
                if got["rd"][name][pipe] != value:
                    self.fail(f"read port {pipe} {name} of entry {inp.rd_idx[pipe]} is "
                              f"{got['rd'][name][pipe]:#x}, model {value:#x}")
        exp = model.violation(inp)
        self.last_violation = exp
        if got["violation_valid"] != exp["valid"] or got["violation_train"] != exp["train"] or \
                (exp["valid"] and got["violation_rob"] != exp["rob"]):
            self.fail(f"violation {got['violation_valid']}/{got['violation_rob']:#x} "
                      f"train {got['violation_train']}, model {exp}")
        if exp["train"] and (got["violation_load_ssit"] != exp["load_ssit"] or
                             got["violation_store_ssit"] != exp["store_ssit"]):
            self.fail(f"training indices {got['violation_load_ssit']:#x}/"
                      f"{got['violation_store_ssit']:#x}, model {exp}")

    # DRIVE
    def drive(self, inp):
        dut, cfg = self.dut, self.cfg
        pipes = cfg.pipes
        lq_ptr_w, sq_ptr_w = cfg.lq_idx_w + 1, cfg.sq_idx_w + 1
        dut.i_rst_n.value = inp.rst_n
        dut.i_alloc_valid.value = pack(inp.alloc_valid, 1)
        dut.i_alloc_ptr.value = pack(inp.alloc_ptr, lq_ptr_w)
        dut.i_alloc_sq_ptr.value = pack(inp.alloc_sq_ptr, sq_ptr_w)
        dut.i_alloc_kind.value = pack(inp.alloc_kind, 3)
        dut.i_alloc_rob_id.value = pack(inp.alloc_rob, cfg.rob_w)
        dut.i_alloc_pc.value = pack(inp.alloc_pc, VA_W)
        dut.i_alloc_hold.value = pack(inp.alloc_hold, 1)
        preds = [p or Prediction(lq_ptr=0) for p in inp.preds]
        dut.i_pred_valid.value = pack([int(p is not None) for p in inp.preds], 1)
        dut.i_pred_lq_ptr.value = pack([p.lq_ptr for p in preds], lq_ptr_w)
        dut.i_pred_store_valid.value = pack([p.store_valid for p in preds], 1)
        dut.i_pred_near.value = 0
        dut.i_pred_sq_ptr.value = pack([p.sq_ptr for p in preds], sq_ptr_w)
        dut.i_sq_st_ready.value = inp.sq_st_ready
        event = inp.line_event or (0, 0)
        dut.i_line_event_valid.value = int(inp.line_event is not None)
        dut.i_line_event_line.value = event[0]
        dut.i_line_event_invalid.value = event[1]
        dut.i_retire_valid.value = pack(inp.retire_valid, 1)
        dut.i_retire_kind.value = pack(inp.retire_kind, 3)
        dut.i_retire_rob_id.value = pack(inp.retire_rob, cfg.rob_w)
        dut.i_flush_valid.value = inp.flush_valid
        dut.i_flush_rob_id.value = inp.flush_rob
        dut.i_rd_idx.value = pack(inp.rd_idx, cfg.lq_idx_w)
        dut.i_issue_valid.value = pack(inp.issue_valid, 1)
        dut.i_issue_idx.value = pack(inp.issue_idx, cfg.lq_idx_w)
        updates = [u if u is not None else Update(idx=0, outcome=0) for u in inp.updates]
        dut.i_upd_valid.value = pack([int(u is not None) for u in inp.updates], 1)
        dut.i_upd_idx.value = pack([u.idx for u in updates], cfg.lq_idx_w)
        dut.i_upd_outcome.value = pack([u.outcome for u in updates], 2)
        dut.i_upd_wait.value = pack([u.wait for u in updates], 3)
        dut.i_upd_wait_sq_ptr.value = pack([u.wait_sq_ptr for u in updates], sq_ptr_w)
        dut.i_upd_va.value = pack([u.va for u in updates], VA_W)
        dut.i_upd_size.value = pack([u.size for u in updates], 2)
        dut.i_upd_ext.value = pack([u.ext for u in updates], 2)
        dut.i_upd_dest.value = pack([u.dest for u in updates], cfg.preg_w)
        dut.i_upd_translated.value = pack([u.translated for u in updates], 1)
        dut.i_upd_ppn.value = pack([u.ppn for u in updates], PPN_W)
        dut.i_upd_mask.value = pack([u.mask for u in updates], 8)
        dut.i_upd_fwd_valid.value = pack([u.fwd_valid for u in updates], 1)
        dut.i_upd_fwd_sq_ptr.value = pack([u.fwd_sq_ptr for u in updates], sq_ptr_w)
        search = inp.search or Search(dword=0, mask=0, sq_ptr=0, lq_ptr=0, rob=0)
        dut.i_sta_search_valid.value = int(inp.search is not None)
        dut.i_sta_search_dword.value = search.dword
        dut.i_sta_search_mask.value = search.mask
        dut.i_sta_search_sq_ptr.value = search.sq_ptr
        dut.i_sta_search_lq_ptr.value = search.lq_ptr
        dut.i_sta_search_rob_id.value = search.rob
        dut.i_sta_search_ssit_idx.value = search.ssit
        left = inp.left or (0, 0, 0, 0)
        dut.i_left_valid.value = int(inp.left is not None)
        dut.i_left_dword.value = left[0]
        dut.i_left_mask.value = left[1]
        dut.i_left_sq_ptr.value = left[2]
        dut.i_left_ssit_idx.value = left[3]
        dut.i_sq_data_valid.value = inp.sq_data_valid
        dut.i_sq_head_ptr.value = inp.sq_head_ptr
        dut.i_sq_tail_ptr.value = inp.sq_tail_ptr
        dut.i_sq_barrier_valid.value = inp.sq_barrier_valid
        dut.i_sq_barrier_ptr.value = inp.sq_barrier_ptr
        dut.i_seq_slot_req.value = inp.seq_slot_req
        dut.i_tlb_refill.value = inp.tlb_refill
        dut.i_mshr_busy.value = inp.mshr_busy
        dut.i_miss_req_ready.value = inp.miss_req_ready
        resp = inp.miss_resp or (0, 0, 0)
        dut.i_miss_resp_valid.value = int(inp.miss_resp is not None)
        dut.i_miss_resp_idx.value = resp[0]
        dut.i_miss_resp_status.value = resp[1]
        dut.i_miss_resp_mshr.value = resp[2]

    def junk_inputs(self, inp):
        """Random values on every input while reset is asserted."""
        rng, cfg = self.rng, self.cfg
        bits = rng.getrandbits
        inp.alloc_valid = [bits(1) for _ in range(ALLOC_LANES)]
        inp.alloc_ptr = [bits(cfg.lq_idx_w + 1) for _ in range(ALLOC_LANES)]
        inp.alloc_kind = [rng.randrange(7) for _ in range(ALLOC_LANES)]
        inp.retire_valid = [bits(1) for _ in range(RETIRE_LANES)]
        inp.retire_kind = [rng.randrange(7) for _ in range(RETIRE_LANES)]
        inp.flush_valid = bits(1)
        inp.flush_rob = bits(cfg.rob_w)
        inp.updates = [Update(idx=rng.randrange(cfg.lq), outcome=bits(2), wait=bits(3),
                              va=bits(VA_W), ppn=bits(PPN_W), mask=bits(8))
                       if bits(1) else None for _ in range(cfg.pipes)]
        inp.search = Search(dword=bits(53), mask=bits(8), sq_ptr=bits(cfg.sq_idx_w + 1),
                            lq_ptr=bits(cfg.lq_idx_w + 1), rob=bits(cfg.rob_w))
        inp.sq_data_valid = bits(cfg.sq)
        inp.tlb_refill = bits(1)
        inp.mshr_busy = bits(cfg.mshrs)
        inp.miss_req_ready = bits(1)
        inp.miss_resp = (rng.randrange(cfg.lq), rng.randrange(3), bits(cfg.mshr_idx_w))
        inp.alloc_pc = [bits(VA_W) for _ in range(ALLOC_LANES)]
        inp.alloc_hold = [bits(1) for _ in range(ALLOC_LANES)]
        inp.issue_valid = [bits(1) for _ in range(cfg.pipes)]
        inp.issue_idx = [rng.randrange(cfg.lq) for _ in range(cfg.pipes)]
        inp.preds = [Prediction(lq_ptr=bits(cfg.lq_idx_w + 1), store_valid=bits(1),
                                sq_ptr=bits(cfg.sq_idx_w + 1)) if bits(1) else None
                     for _ in range(ALLOC_LANES)]
        inp.sq_st_ready = bits(cfg.sq)
        inp.line_event = (bits(50), bits(1)) if bits(1) else None
        inp.sq_barrier_valid = bits(1)
        inp.sq_barrier_ptr = bits(cfg.sq_idx_w + 1)
        inp.sq_tail_ptr = bits(cfg.sq_idx_w + 1)
        inp.seq_slot_req = bits(1)

    # STIMULUS
    def make_inputs(self):
        cfg, k, rng, model = self.cfg, self.k, self.rng, self.model
        inp = Inputs(cfg)
        self.inp = inp
        self.last_alloc = []
        if self.reset_left:
            self.junk_inputs(inp)
            inp.rst_n = 0
            return inp
        plan, self.pending = self.pending, {}

        inp.sq_head_ptr = self.sq_ptr(self.sq_head)
        inp.sq_tail_ptr = self.sq_ptr(self.sq_tail)
        inp.sq_data_valid = pack(self.sq_valid, 1)
        inp.sq_st_ready = pack(self.sq_ready, 1)
        inp.tlb_refill = plan.get("tlb_refill", int(rng.random() < k.tlb_refill))
        inp.mshr_busy = self.mshr_busy
        inp.seq_slot_req = int(self.slot_req)

        # The SQ's barrier flops lag its pending bits, here by barrier_lag cycles
        valid, pos = self.barrier_hist[-k.barrier_lag]
        inp.sq_barrier_valid, inp.sq_barrier_ptr = valid, self.sq_ptr(pos)

        live = model.age_order()
        cut = len(live)
        if "flush" in plan or rng.random() < k.flush:
            if "flush" in plan:
                flush_abs = plan["flush"]
                cut = next((n for n, idx in enumerate(live)
                            if self.info[idx]["rob"] >= flush_abs), len(live))
            else:
                # flush_tail flushes only what is younger than every load, which
                # keeps the loads still waiting for their prediction
                if k.flush_tail and rng.random() < k.flush_tail:
                    cut = len(live)
                else:
                    cut = rng.randint(0, len(live))
                if cut < len(live):
                    flush_abs = self.info[live[cut]]["rob"] - rng.randint(0, 1)
                else:
                    flush_abs = self.rob_next
            inp.flush_valid = 1
            inp.flush_rob = self.rob(flush_abs)
            self.flush_abs = flush_abs

        self.make_retire(inp, plan, live[:cut])
        if not inp.flush_valid:
            self.make_alloc(inp, plan)
        self.make_pipes(inp, plan)
        self.make_search(inp, plan)
        self.make_predictions(inp, plan)
        self.make_line_event(inp, plan)
        inp.left = plan.get("left")

        inp.miss_req_ready = plan.get("miss_ready", int(rng.random() < k.miss_ready))
        if self.answers and self.answers[0][0] == self.cycle:
            _, idx = self.answers.popleft()
            status, mshr = self.answer_plan.pop(idx, (None, None))
            if status is None:
                status = rng.choice((MISS_PRESENT, MISS_MSHR, MISS_MSHR, MISS_FULL))
                mshr = rng.randrange(cfg.mshrs)
            inp.miss_resp = (idx, status, mshr)
        return inp

    def make_retire(self, inp, plan, candidates):
        rng, model = self.rng, self.model
        if "retire_lanes" in plan:
            # Directed lanes, each (kind, ROB id) or None
            for lane, item in enumerate(plan["retire_lanes"]):
                if item is not None:
                    inp.retire_valid[lane] = 1
                    inp.retire_kind[lane], inp.retire_rob[lane] = item
            return
        count = 0
        for idx in candidates[:RETIRE_LANES]:
            # The ROB sees a completion at E4 and retires it from the next cycle
            if model.entries[idx].state != "completed" or \
                    self.info[idx].get("e4", self.cycle) >= self.cycle:
                break
            count += 1
        if "retire" in plan:
            count = min(count, plan["retire"])
        elif rng.random() < self.k.retire:
            count = rng.randint(0, count)
        else:
            count = 0
        lanes = sorted(rng.sample(range(RETIRE_LANES), count))
        for lane in range(RETIRE_LANES):
            if lane in lanes:
                entry = model.entries[candidates[lanes.index(lane)]]
                inp.retire_valid[lane] = 1
                inp.retire_kind[lane] = entry.kind
                inp.retire_rob[lane] = entry.rob
            else:
                inp.retire_valid[lane] = int(rng.random() < 0.5)
                kinds = (UOP_STA, UOP_STD, UOP_SC, UOP_AMO, UOP_FENCE, UOP_LR)
                if not inp.retire_valid[lane]:
                    kinds += (UOP_LOAD,)
                inp.retire_kind[lane] = rng.choice(kinds)
                inp.retire_rob[lane] = rng.getrandbits(self.cfg.rob_w)

    def make_alloc(self, inp, plan):
        cfg, rng, model = self.cfg, self.rng, self.model
        if "alloc" in plan:
            layout = list(plan["alloc"])
        elif self.barrier_group_due():
            layout = ["barrier"] + ["load"] * rng.randint(1, min(ALLOC_LANES - 1, model.free))
        elif rng.random() < self.k.alloc:
            loads = rng.randint(0, min(ALLOC_LANES, model.free))
            layout = ["load"] * loads + ["other"] * (ALLOC_LANES - loads)
            rng.shuffle(layout)
            layout = [("store" if rng.random() < self.k.store_lane else "other")
                      if kind == "other" else kind for kind in layout]
        else:
            return
        layout += ["other"] * (ALLOC_LANES - len(layout))
        rank = 0
        for lane, kind in enumerate(layout):
            if kind in ("load", "held"):
                rob_abs = self.rob_next + rng.randint(1, 2)
                self.rob_next = rob_abs + 1
                ptr = self.lq_ptr(model.tail + rank)
                inp.alloc_valid[lane] = 1
                inp.alloc_ptr[lane] = ptr
                inp.alloc_sq_ptr[lane] = self.sq_ptr(self.sq_tail)
                inp.alloc_kind[lane] = UOP_LOAD
                inp.alloc_rob[lane] = self.rob(rob_abs)
                inp.alloc_pc[lane] = rng.getrandbits(VA_W) & ~1
                if kind == "held" or (kind == "load" and "alloc" not in plan
                                      and rng.random() < self.k.hold):
                    inp.alloc_hold[lane] = 1
                    self.schedule_prediction(lane, ptr, self.sq_tail)
                idx = ptr % cfg.lq
                self.info[idx] = {"rob": rob_abs, "snap": self.sq_tail, "pc": inp.alloc_pc[lane]}
                self.issued.discard(idx)
                self.script.pop(idx, None)
                self.last_alloc.append((idx, rob_abs))
                rank += 1
            elif kind in ("store", "barrier", "lr") and self.sq_tail - self.sq_head < cfg.sq:
                # FENCE, AMO, LR and SC take an SQ entry and stay pending until done
                if kind == "lr":
                    uop = UOP_LR
                elif kind == "barrier" or (self.k.barrier and rng.random() < self.k.barrier):
                    uop = rng.choice(BARRIER_KINDS)
                else:
                    uop = UOP_STA
                if uop in BARRIER_KINDS:
                    self.barriers[self.sq_tail] = self.rob_next
                self.sq_valid[self.sq_tail % cfg.sq] = 0
                self.sq_ready[self.sq_tail % cfg.sq] = 0
                self.sq_rob[self.sq_tail] = self.rob_next
                self.sq_tail += 1
                self.rob_next += 1
                inp.alloc_kind[lane] = uop
                inp.alloc_rob[lane] = self.rob(self.rob_next - 1)
            else:
                inp.alloc_kind[lane] = rng.choice((UOP_STD, UOP_FENCE, UOP_LOAD))
                inp.alloc_rob[lane] = rng.getrandbits(self.cfg.rob_w)
            if not inp.alloc_valid[lane]:
                inp.alloc_ptr[lane] = rng.getrandbits(cfg.lq_idx_w + 1)

    def barrier_group_due(self):
        """A barrier with loads behind it in one group, while none is pending
        in the SQ's flops, so that the loads can issue before their hold bits rise."""
        k, model = self.k, self.model
        if not k.barrier_group or self.barriers or any(valid for valid, _ in self.barrier_hist):
            return False
        if not model.free or self.sq_tail - self.sq_head >= self.cfg.sq:
            return False
        return self.rng.random() < k.barrier_group

    def schedule_prediction(self, lane, ptr, snap):
        """Prediction two cycles after allocation, from the directed list if any."""
        cfg, rng = self.cfg, self.rng
        if self.pred_script:
            store_valid, store_pos = self.pred_script.popleft()
        else:
            low = max(snap - cfg.sq, 0)
            store_valid = int(low < snap and rng.random() < self.k.pred_store)
            store_pos = rng.randrange(low, snap) if store_valid else rng.getrandbits(16)
        lanes = self.preds.setdefault(self.cycle + 2, [None] * ALLOC_LANES)
        lanes[lane] = Prediction(lq_ptr=ptr, store_valid=store_valid,
                                 sq_ptr=self.sq_ptr(store_pos))

    def make_predictions(self, inp, plan):
        cfg, rng, model = self.cfg, self.rng, self.model
        inp.preds = self.preds.pop(self.cycle, [None] * ALLOC_LANES)
        if inp.flush_valid and rng.random() >= self.k.pred_keep_in_flush:
            self.preds.clear()
        live = model.age_order()
        if live and rng.random() < self.k.pred_stray and None in inp.preds:
            # A prediction for a load that was never held
            idx = rng.choice(live)
            snap = self.info[idx]["snap"]
            low = max(snap - cfg.sq, 0)
            if low < snap:
                inp.preds[inp.preds.index(None)] = Prediction(
                    lq_ptr=model.entries[idx].ptr, store_valid=1,
                    sq_ptr=self.sq_ptr(rng.randrange(low, snap)))
        if "preds" in plan:
            inp.preds = list(plan["preds"]) + [None] * (ALLOC_LANES - len(plan["preds"]))

    def make_line_event(self, inp, plan):
        rng, model = self.rng, self.model
        if "line_event" in plan:
            inp.line_event = plan["line_event"]
            return
        if rng.random() >= self.k.line_event:
            return
        lines = [model.entries[idx].line for idx in model.age_order()
                 if model.entries[idx].executed]
        lines += [(u.ppn << 6) | ((u.va >> 6) & 0x3F) for u in inp.updates if u is not None]
        lines += [model.entries[idx].line for idx in model.age_order()
                  if model.entries[idx].state == "sleeping" and model.entries[idx].wait == WAIT_SQ_DRAIN]
        if lines and rng.random() < 0.8:
            line = rng.choice(lines)
        else:
            line = (rng.choice(self.ppn_pool) << 6) | (rng.choice(self.dword_pool) >> 3)
        inp.line_event = (line, int(rng.random() < self.k.event_invalid))

    def make_pipes(self, inp, plan):
        cfg, rng, model, k = self.cfg, self.rng, self.model, self.k
        issue_plan = plan.get("issue", {})
        taken = {stage[0] for pipe in self.stages for stage in pipe if stage is not None}
        for pipe in range(cfg.pipes):
            stages = self.stages[pipe]
            if stages[2] is not None:
                idx, rob = stages[2]
                killed = inp.flush_valid and same_or_younger(rob, inp.flush_rob, cfg.rob_w)
                if not killed or rng.random() < self.k.update_in_flush:
                    inp.updates[pipe] = self.make_update(idx)
            stages[0] = None
            if model.replay[pipe] is not None:
                idx = model.replay[pipe]
                stages[0] = (idx, model.entries[idx].rob)
            elif pipe == 0 and model.grant:
                # The sequencer's result has the pipe in this cycle
                if pipe in issue_plan:
                    self.fail("directed issue into the sequencer's slot")
            elif pipe in issue_plan:
                idx = issue_plan[pipe]
                stages[0] = (idx, model.entries[idx].rob)
                self.issued.add(idx)
                inp.issue_valid[pipe], inp.issue_idx[pipe] = 1, idx
            elif rng.random() < self.k.issue:
                waiting = [idx for idx in model.age_order()
                           if model.entries[idx].state == "unissued" and idx not in self.issued
                           and idx not in taken and idx not in issue_plan.values()
                           and not (model.hold >> idx) & 1]
                if waiting:
                    # issue_young favours loads just allocated, which can
                    # issue before their hold bits rise
                    young = bool(k.issue_young) and rng.random() < k.issue_young
                    idx = waiting[-1] if young else rng.choice(waiting[:4])
                    stages[0] = (idx, model.entries[idx].rob)
                    self.issued.add(idx)
                    taken.add(idx)
                    inp.issue_valid[pipe], inp.issue_idx[pipe] = 1, idx
            inp.rd_idx[pipe] = stages[0][0] if stages[0] else rng.randrange(cfg.lq)

    def behind_barrier(self, idx):
        inp = self.inp
        return bool(inp.sq_barrier_valid) and before_snapshot(inp.sq_barrier_ptr,
                                                              self.sq_ptr(self.info[idx]["snap"]),
                                                              self.cfg.sq_idx_w)

    def make_update(self, idx):
        cfg, rng, k = self.cfg, self.rng, self.k
        info = self.info[idx]
        steps = self.script.get(idx)
        fields = dict(steps[0]) if steps else {}
        if "outcome" not in fields:
            fields["outcome"] = rng.choices((LD_DONE, LD_FAULT, LD_REPLAY, LD_SLEEP),
                                            (k.done, k.fault, k.replay, k.sleep))[0]
        # A pass behind a pending barrier sleeps unless it faults, and a
        # directed step waits for the next pass
        if self.behind_barrier(idx) and fields["outcome"] != LD_FAULT:
            fields = dict(outcome=LD_SLEEP, wait=WAIT_BARRIER)
        elif steps:
            steps.pop(0)
        size = fields.setdefault("size", rng.randint(0, 3))
        offset = fields.pop("offset", rng.randrange(0, 8, 1 << size))
        if "va" not in fields:
            dword = fields.pop("dword_in_page", rng.choice(self.dword_pool))
            fields["va"] = (rng.getrandbits(52) << 12) | (dword << 3) | offset
        fields.setdefault("mask", byte_mask(fields["va"] & 7, size))
        fields.setdefault("ppn", rng.choice(self.ppn_pool))
        fields.setdefault("ext", rng.randrange(3))
        fields.setdefault("dest", rng.getrandbits(cfg.preg_w))
        older_stores = range(max(info["snap"] - cfg.sq, self.sq_head), info["snap"])
        if "fwd_valid" not in fields:
            fields["fwd_valid"] = int(fields["outcome"] == LD_DONE and len(older_stores) > 0
                                      and rng.random() < 0.4)
            fwd = rng.choice(older_stores) if fields["fwd_valid"] else rng.getrandbits(16)
            fields["fwd_sq_ptr"] = self.sq_ptr(fwd)
        if fields["outcome"] == LD_REPLAY and "wait" not in fields \
                and rng.random() < k.page_replay:
            # Selected store on another page, possibly already at the head or drained
            low = max(self.sq_head - 1, info["snap"] - cfg.sq, 0)
            if low < info["snap"]:
                fields["wait"] = WAIT_SQ_DRAIN
                fields["wait_sq_ptr"] = self.sq_ptr(rng.randrange(low, info["snap"]))
        if fields["outcome"] == LD_SLEEP and "wait" not in fields:
            waits = rng.choice((WAIT_STD, WAIT_SQ_DRAIN, WAIT_TLB, WAIT_MISS, WAIT_MISS,
                                WAIT_MSHR_ANY, WAIT_MSHR))
            low = max(self.sq_head - 3, info["snap"] - cfg.sq, 0)
            if waits in (WAIT_STD, WAIT_SQ_DRAIN):
                if low >= info["snap"]:
                    waits = WAIT_TLB
                else:
                    fields["wait_sq_ptr"] = self.sq_ptr(rng.randrange(low, info["snap"]))
            fields["wait"] = waits
        fields.setdefault("wait_sq_ptr", rng.getrandbits(cfg.sq_idx_w + 1))
        # The pipe decides every outcome after the DTLB miss with a translation
        if fields["outcome"] == LD_FAULT or fields.get("wait") == WAIT_BARRIER:
            fields.setdefault("translated", rng.getrandbits(1))
        else:
            fields.setdefault("translated", int(fields.get("wait") != WAIT_TLB))
        if fields["outcome"] in (LD_DONE, LD_FAULT):
            info["e4"] = self.cycle + 2
        return Update(idx=idx, **fields)

    def make_search(self, inp, plan):
        cfg, rng, model = self.cfg, self.rng, self.model
        if "search" in plan:
            inp.search = plan["search"]
            return
        if rng.random() >= self.k.search:
            return
        live = model.age_order()
        pos = rng.randint(0, len(live))
        if pos < len(live):
            rob_abs = self.info[live[pos]]["rob"] - 1
            snap = self.info[live[pos]]["snap"]
        else:
            rob_abs = self.rob_next
            snap = self.sq_tail
        stores = range(max(self.sq_head, snap - self.k.search_reach), snap)
        if not stores:
            return
        targets = [model.entries[idx] for idx in live[pos:] if model.entries[idx].executed]
        if targets and rng.random() < 0.8:
            target = rng.choice(targets)
            dword = target.dword
            mask = rng.getrandbits(8) | (target.mask & -target.mask)
            if rng.random() < 0.2:
                mask = ~target.mask & 0xFF
        else:
            dword = (rng.choice(self.ppn_pool) << 9) | rng.choice(self.dword_pool)
            mask = rng.getrandbits(8)
        inp.search = Search(dword=dword, mask=mask, sq_ptr=self.sq_ptr(rng.choice(stores)),
                            lq_ptr=self.lq_ptr(model.head + pos), rob=self.rob(rob_abs),
                            ssit=rng.getrandbits(10))

    # NEIGHBOURS AFTER THE CLOCK EDGE
    def advance(self, inp):
        cfg, rng, k, model = self.cfg, self.rng, self.k, self.model
        if not inp.rst_n:
            model.clock(inp)
            self.reset_env()
            self.synced = True
            self.reset_left -= 1
            self.last_progress = self.cycle
            return
        miss = model.miss_req
        retired_before = model.events["retire"]
        granted = model.grant
        model.clock(inp)
        if model.events["retire"] != retired_before:
            self.last_progress = self.cycle + 1

        for pipe in range(cfg.pipes):
            stages = self.stages[pipe]
            if inp.flush_valid:
                stages[:] = [s if s is None or not same_or_younger(s[1], inp.flush_rob, cfg.rob_w)
                             else None for s in stages]
            stages[:] = [None, stages[0], stages[1]]
        self.issued = {idx for idx in self.issued if model.entries[idx] is not None}

        if miss is not None and inp.miss_req_ready:
            delay = self.answer_delay or rng.randint(1, 4)
            self.answer_delay = None
            due = max(self.cycle + delay, self.last_answer + 1)
            self.answers.append((due, miss["idx"]))
            self.last_answer = due
        if inp.flush_valid:
            self.rob_next = self.flush_abs
            self.barriers = {pos: rob for pos, rob in self.barriers.items()
                             if rob < self.flush_abs}
            # The SQ tail moves back to the oldest removed store
            removed = [pos for pos in range(self.sq_head, self.sq_tail)
                       if self.sq_rob.get(pos, -1) >= self.flush_abs]
            if removed:
                self.sq_tail = removed[0]

        # Store queue: drain up to the oldest load's snapshot, data arrives at
        # random. A barrier completes at the head once every older load has
        # retired, and the head passes it only after that.
        live = model.age_order()
        limit = self.info[live[0]]["snap"] if live else self.sq_tail
        limit = min(limit, self.sq_tail)
        if self.sq_head < limit and self.sq_head in self.barriers:
            if rng.random() < k.barrier_done:
                del self.barriers[self.sq_head]
                model.events["barrier_done"] += 1
        elif self.sq_head < limit and rng.random() < k.sq_drain:
            self.sq_valid[self.sq_head % cfg.sq] = rng.getrandbits(1)
            self.sq_head += 1
        oldest = min(self.barriers) if self.barriers else None
        self.barrier_hist = self.barrier_hist[1:] + [(int(oldest is not None), oldest or 0)]

        # Sequencer: its request flop drops in the cycle after it sees the grant,
        # unless a second result is ready at once
        if granted:
            self.slot_req = bool(k.slot_again) and rng.random() < k.slot_again
        elif not self.slot_req and k.slot:
            self.slot_req = rng.random() < k.slot
        for pos in range(self.sq_head, self.sq_tail):
            if rng.random() < k.std_data:
                self.sq_valid[pos % cfg.sq] = 1
            if rng.random() < k.st_ready:
                self.sq_ready[pos % cfg.sq] = 1

        # MSHR busy bits, with occasional phases in which every MSHR is busy
        if self.busy_phase:
            self.busy_phase -= 1
            self.mshr_busy = (1 << cfg.mshrs) - 1
        elif rng.random() < k.all_busy:
            self.busy_phase = rng.randint(5, 40)
        else:
            for bit in range(cfg.mshrs):
                if rng.random() < k.mshr_flip:
                    self.mshr_busy ^= 1 << bit

    # DIRECTED HELPERS
    def entry_rob(self, idx):
        return self.info[idx]["rob"]

    def state(self, idx):
        entry = self.model.entries[idx]
        return None if entry is None else entry.state
