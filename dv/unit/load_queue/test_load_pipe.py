"""Directed tests of mfl_load_pipe: the E2 outcome, the read past a store on another page,
requests in a flush cycle and the returned value."""

import os
import sys
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

from lq_model import (CONFIGS, LD_DONE, LD_FAULT, LD_REPLAY, LD_SLEEP, WAIT_BARRIER,  # noqa: E402
                      WAIT_MISS, WAIT_NONE, WAIT_SQ_DRAIN, WAIT_STD, WAIT_TLB, before_snapshot,
                      older)

BUILD = os.environ.get("MFL_BUILD", "large")
CFG = CONFIGS[BUILD]
WAYS = 8 if BUILD == "large" else 4
TAG_W = 44
CAUSE_MISALIGNED, CAUSE_ACCESS, CAUSE_PAGE, CAUSE_GUEST = 4, 5, 13, 21
GPA = 0x2_1234_5678_9000  # guest page of a fault on the accessed page
PTE_GPA = 0x1_8765_4321_0FF8  # a VS-stage PTE read that faulted
EXT_ZERO, EXT_SIGN, EXT_NANBOX = 0, 1, 2
PAGE = 0x5_0000_1234
VA = (0x7_7777 << 12) | (0x15 << 6) | (0x3 << 3)
PAGE_HINT = (VA >> 12) & 0xFF  # low VPN bits the SQ keeps with a store


@dataclass
class Case:
    """One load and the answers its neighbours give at E2."""
    snapshot: int = 0
    barrier_valid: int = 0
    barrier_ptr: int = 0
    offset: int = 0
    size: int = 3
    tlb: str = "hit"  # hit, miss, page, access, guest, guest_pte, page_guest, guest_access
    l1_hit: int = 1
    grant: int = 1
    sq_hit: int = 0
    sq_same_page: int = 1
    sq_cover: int = 1
    sq_data: int = 1
    sq_alone: int = 0  # no other older store matched the page offset
    sq_other_hint: int = 0  # the store's low VPN bits differ from the load's
    ext: int = EXT_ZERO
    memory: int = 0x1122_3344_5566_7788  # the L1 dword
    store_data: int = 0x0102_0304_0506_0708
    csb_mask: int = 0
    csb_data: int = 0


def reads_past(case):
    """The selected store is the only candidate and its low VPN bits differ."""
    return case.sq_hit and case.sq_alone and case.sq_other_hint


def loaded_value(case):
    """The value a delivering pass returns: the load's bytes from the store or
    from the L1 dword with the CSB's bytes over it, extended to 64 bits."""
    if case.sq_hit and case.sq_same_page:
        dword = case.store_data
    else:
        dword = 0
        for byte in range(8):
            source = case.csb_data if case.csb_mask >> byte & 1 else case.memory
            dword |= source & (0xFF << 8 * byte)
    width = 8 << case.size
    value = (dword >> 8 * case.offset) & ((1 << width) - 1)
    if width == 64:
        return value
    upper = ((1 << 64) - 1) ^ ((1 << width) - 1)
    if case.ext == EXT_NANBOX or (case.ext == EXT_SIGN and value >> (width - 1)):
        value |= upper
    return value


def expected(case):
    """Outcome at E2 in the priority order of the load pipe: faults, the
    barrier, a DTLB miss, the selected store, then the L1."""
    sq_idx_w = CFG.sq_idx_w
    misaligned = case.offset % (1 << case.size) != 0
    if misaligned:
        return LD_FAULT, WAIT_NONE, CAUSE_MISALIGNED
    if case.tlb in ("page", "page_guest"):
        return LD_FAULT, WAIT_NONE, CAUSE_PAGE
    if case.tlb in ("guest", "guest_pte", "guest_access"):
        return LD_FAULT, WAIT_NONE, CAUSE_GUEST
    if case.tlb == "access":
        return LD_FAULT, WAIT_NONE, CAUSE_ACCESS
    if case.barrier_valid and before_snapshot(case.barrier_ptr, case.snapshot, sq_idx_w):
        return LD_SLEEP, WAIT_BARRIER, None
    if case.tlb == "miss":
        return LD_SLEEP, WAIT_TLB, None
    if case.sq_hit and not (reads_past(case) and not case.sq_same_page):
        if not case.sq_same_page:
            return LD_REPLAY, WAIT_SQ_DRAIN, None
        if not case.sq_cover:
            return LD_SLEEP, WAIT_SQ_DRAIN, None
        if not case.sq_data:
            return LD_SLEEP, WAIT_STD, None
        return LD_DONE, WAIT_NONE, None
    if case.l1_hit:
        return (LD_DONE, WAIT_NONE, None) if case.grant else (LD_REPLAY, WAIT_NONE, None)
    return LD_SLEEP, WAIT_MISS, None


class PipeBench:
    def __init__(self, dut):
        self.dut = dut
        self.rob = 0x10

    def idle(self):
        dut = self.dut
        for name in ("i_issue_valid", "i_replay_valid", "i_flush_valid", "i_sq_barrier_valid",
                     "i_tlb_resp_hit", "i_tlb_resp_page_fault", "i_tlb_resp_access_fault",
                     "i_tlb_resp_guest_fault", "i_tlb_resp_gpa", "i_tlb_resp_gpa_implicit",
                     "i_sq_fwd_hit", "i_data_rd_grant", "i_tag_rd_way_valid", "i_csb_fwd_mask"):
            getattr(dut, name).value = 0
        for name in ("i_issue_lq_idx", "i_issue_rob_id", "i_issue_base", "i_issue_imm",
                     "i_issue_size", "i_issue_ext", "i_issue_dest", "i_replay_idx",
                     "i_replay_translated", "i_replay_ppn",
                     "i_lq_rd_rob_id", "i_lq_rd_ptr", "i_lq_rd_snapshot",
                     "i_lq_rd_va", "i_lq_rd_size", "i_lq_rd_ext", "i_lq_rd_dest",
                     "i_lq_rd_translated", "i_lq_rd_ppn", "i_flush_rob_id", "i_sq_barrier_ptr",
                     "i_tlb_resp_ppn", "i_sq_fwd_sq_ptr", "i_sq_fwd_cover", "i_sq_fwd_data_valid",
                     "i_sq_fwd_ppn", "i_sq_fwd_data", "i_csb_fwd_data", "i_tag_rd_tags",
                     "i_data_rd_data", "i_sq_fwd_alone", "i_sq_fwd_page_hint"):
            getattr(dut, name).value = 0

    def answers(self, case):
        """Neighbour answers, held for the whole pass."""
        dut = self.dut
        dut.i_sq_barrier_valid.value = case.barrier_valid
        dut.i_sq_barrier_ptr.value = case.barrier_ptr
        dut.i_tlb_resp_hit.value = int(case.tlb == "hit")
        dut.i_tlb_resp_page_fault.value = int(case.tlb in ("page", "page_guest"))
        dut.i_tlb_resp_access_fault.value = int(case.tlb in ("access", "guest_access"))
        dut.i_tlb_resp_guest_fault.value = int(case.tlb.startswith("guest") or
                                               case.tlb == "page_guest")
        dut.i_tlb_resp_gpa.value = PTE_GPA if case.tlb == "guest_pte" else GPA
        dut.i_tlb_resp_gpa_implicit.value = int(case.tlb == "guest_pte")
        dut.i_tlb_resp_ppn.value = PAGE
        dut.i_tag_rd_tags.value = PAGE << (TAG_W * 1)  # way 1 holds the page
        dut.i_tag_rd_way_valid.value = 0b10 if case.l1_hit else 0
        dut.i_data_rd_grant.value = case.grant
        dut.i_data_rd_data.value = case.memory
        dut.i_csb_fwd_mask.value = case.csb_mask
        dut.i_csb_fwd_data.value = case.csb_data
        dut.i_sq_fwd_hit.value = case.sq_hit
        dut.i_sq_fwd_ppn.value = PAGE if case.sq_same_page else PAGE ^ 1
        dut.i_sq_fwd_cover.value = case.sq_cover
        dut.i_sq_fwd_data_valid.value = case.sq_data
        dut.i_sq_fwd_data.value = case.store_data
        dut.i_sq_fwd_alone.value = case.sq_alone
        dut.i_sq_fwd_page_hint.value = PAGE_HINT ^ 1 if case.sq_other_hint else PAGE_HINT

    async def run_case(self, case, flush_at=None):
        """Issue one load and watch E1 to E4. flush_at names the stage (1 or 2)
        whose cycle carries a flush of the load."""
        dut = self.dut
        self.rob = (self.rob + 1) % (1 << CFG.rob_w)
        self.answers(case)
        seen = {}
        for stage in range(6):
            await FallingEdge(dut.i_clk)
            dut.i_issue_valid.value = int(stage == 0)
            dut.i_issue_lq_idx.value = 3
            dut.i_issue_rob_id.value = self.rob
            dut.i_issue_base.value = VA - case.offset
            dut.i_issue_imm.value = 2 * case.offset
            dut.i_issue_size.value = case.size
            dut.i_issue_ext.value = case.ext
            dut.i_issue_dest.value = 0x2A
            dut.i_lq_rd_rob_id.value = self.rob
            dut.i_lq_rd_ptr.value = 3
            dut.i_lq_rd_snapshot.value = case.snapshot
            dut.i_flush_valid.value = int(stage == flush_at)
            dut.i_flush_rob_id.value = self.rob
            await Timer(1, unit="ns")
            seen[stage] = {
                "tlb": int(dut.o_tlb_req_valid.value),
                "tag": int(dut.o_tag_rd_valid.value),
                "sq": int(dut.o_sq_search_valid.value),
                "upd": int(dut.o_lq_upd_valid.value),
                "outcome": int(dut.o_lq_upd_outcome.value),
                "wait": int(dut.o_lq_upd_wait.value),
                "fwd": int(dut.o_lq_upd_fwd_valid.value),
                "data_rd": int(dut.o_data_rd_valid.value),
                "csb": int(dut.o_csb_search_valid.value),
                "wakeup": int(dut.o_wakeup_valid.value),
                "cancel": int(dut.o_cancel.value),
                "data": int(dut.o_data_valid.value),
                "value": int(dut.o_data.value),
                "cmpl": int(dut.o_cmpl_valid.value),
                "exc": int(dut.o_cmpl_exc.value),
                "cause": int(dut.o_cmpl_cause.value),
                "tval": int(dut.o_cmpl_tval.value),
                "htval": int(dut.o_cmpl_htval.value),
            }
        await FallingEdge(dut.i_clk)
        self.idle()
        return seen


def fail(text):
    raise AssertionError(f"{BUILD}: {text}")


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = PipeBench(dut)
    bench.idle()
    dut.i_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    return bench


def check_pass(case, seen):
    """E2 outcome, memory reads and the E3 and E4 results of one pass."""
    outcome, wait, cause = expected(case)
    e2, e3, e4 = seen[2], seen[3], seen[4]
    if not e2["upd"] or e2["outcome"] != outcome or e2["wait"] != wait:
        fail(f"{case}: E2 update {e2}, expected outcome {outcome} wait {wait}")
    misaligned = case.offset % (1 << case.size) != 0
    behind = case.barrier_valid and before_snapshot(case.barrier_ptr, case.snapshot, CFG.sq_idx_w)
    reads = (not misaligned and case.tlb == "hit" and not behind and case.l1_hit
             and (not case.sq_hit or reads_past(case)))
    if e2["data_rd"] != int(reads):
        fail(f"{case}: data read {e2['data_rd']}, expected {int(reads)}")
    if wait == WAIT_BARRIER and (e2["csb"] or e2["fwd"]):
        fail(f"{case}: load behind the barrier searched the CSB or forwarded")
    if not e3["wakeup"] or e3["cancel"] != int(outcome != LD_DONE):
        fail(f"{case}: E3 wakeup {e3['wakeup']} cancel {e3['cancel']}")
    if e4["data"] != int(outcome == LD_DONE) or e4["cmpl"] != int(outcome in (LD_DONE, LD_FAULT)):
        fail(f"{case}: E4 data {e4['data']} completion {e4['cmpl']}")
    if outcome == LD_FAULT and (not e4["exc"] or e4["cause"] != cause):
        fail(f"{case}: E4 exception {e4['exc']} cause {e4['cause']}, expected {cause}")
    if e4["cmpl"]:
        va = VA + case.offset
        htval = 0
        if cause == CAUSE_GUEST:
            gpa = PTE_GPA if case.tlb == "guest_pte" else GPA | (va & 0xFFF)
            htval = gpa >> 2
        if e4["htval"] != htval:
            fail(f"{case}: E4 htval {e4['htval']:#x}, expected {htval:#x}")
        if outcome == LD_FAULT and e4["tval"] != va:
            fail(f"{case}: E4 tval {e4['tval']:#x}, expected {va:#x}")


def sq_ptr(wrap, idx):
    return (wrap << CFG.sq_idx_w) | idx


@cocotb.test()
async def test_barrier_outcome(dut):
    bench = await start(dut)
    last = CFG.sq - 1
    behind = dict(barrier_valid=1, barrier_ptr=sq_ptr(0, 4), snapshot=sq_ptr(0, 7))
    cases = [
        Case(),
        Case(**behind),
        # The load's snapshot is the barrier itself, so the barrier is younger
        Case(barrier_valid=1, barrier_ptr=sq_ptr(0, 7), snapshot=sq_ptr(0, 7)),
        Case(barrier_valid=1, barrier_ptr=sq_ptr(0, 9), snapshot=sq_ptr(0, 7)),
        Case(barrier_valid=0, barrier_ptr=sq_ptr(0, 4), snapshot=sq_ptr(0, 7)),
        # Pointers on both sides of the SQ wrap
        Case(barrier_valid=1, barrier_ptr=sq_ptr(1, last), snapshot=sq_ptr(0, 0)),
        Case(barrier_valid=1, barrier_ptr=sq_ptr(0, 0), snapshot=sq_ptr(1, last)),
        # The SQ was full when the load was allocated: the barrier at its head
        # is a whole lap behind the snapshot, with its index and the other wrap
        Case(barrier_valid=1, barrier_ptr=sq_ptr(0, 4), snapshot=sq_ptr(1, 4)),
        Case(barrier_valid=1, barrier_ptr=sq_ptr(1, 4), snapshot=sq_ptr(0, 4)),
        # Faults come first, every other outcome comes after the barrier
        Case(offset=4, **behind),
        Case(tlb="page", **behind),
        Case(tlb="access", **behind),
        Case(tlb="guest", **behind),
        Case(tlb="guest_pte", **behind),
        Case(tlb="page_guest", **behind),
        Case(tlb="guest_access", **behind),
        Case(tlb="guest"),
        Case(tlb="guest_pte"),
        Case(tlb="guest", offset=4, size=2),
        Case(tlb="miss", **behind),
        Case(l1_hit=0, **behind),
        Case(grant=0, **behind),
        Case(sq_hit=1, **behind),
        Case(sq_hit=1, sq_same_page=0, **behind),
        Case(sq_hit=1, sq_cover=0, **behind),
        Case(sq_hit=1, sq_data=0, **behind),
        Case(sq_hit=1),
        Case(grant=0),
        Case(tlb="miss"),
    ]
    for case in cases:
        check_pass(case, await bench.run_case(case))


@cocotb.test()
async def test_store_on_other_page(dut):
    """A selected store that is the only candidate and whose low VPN bits differ
    from the load's lets the load read the L1 in the same pass. The page-number
    compare then picks the L1 or the store."""
    bench = await start(dut)
    cases = []
    for alone in (0, 1):
        for other_hint in (0, 1):
            for same_page in (0, 1):
                cases.append(Case(sq_hit=1, sq_alone=alone, sq_other_hint=other_hint,
                                  sq_same_page=same_page))
    past = dict(sq_hit=1, sq_alone=1, sq_other_hint=1)
    cases += [
        Case(sq_same_page=0, l1_hit=0, **past),
        Case(sq_same_page=0, grant=0, **past),
        Case(sq_same_page=0, tlb="miss", **past),
        Case(sq_same_page=0, tlb="page", **past),
        Case(sq_same_page=1, sq_cover=0, **past),
        Case(sq_same_page=1, sq_data=0, **past),
        Case(sq_same_page=0, sq_cover=0, sq_data=0, **past),
        Case(sq_same_page=0, barrier_valid=1, barrier_ptr=sq_ptr(0, 4), snapshot=sq_ptr(0, 7),
             **past),
        # Without a hit the two new answers mean nothing
        Case(sq_alone=1, sq_other_hint=1),
    ]
    for case in cases:
        seen = await bench.run_case(case)
        check_pass(case, seen)
        outcome, _, _ = expected(case)
        forwards = outcome == LD_DONE and case.sq_hit and case.sq_same_page
        if seen[2]["fwd"] != int(forwards):
            fail(f"{case}: forward {seen[2]['fwd']}, expected {int(forwards)}")


@cocotb.test()
async def test_page_filter(dut):
    """A translated replay gives the SQ its page number in E0, so the search
    leaves out the stores on other pages. A first issue and an untranslated
    replay search every page, and the search itself starts at the snapshot."""
    bench = await start(dut)
    dut = bench.dut
    for replay, translated in ((0, 0), (1, 0), (1, 1)):
        await FallingEdge(dut.i_clk)
        dut.i_issue_valid.value = int(not replay)
        dut.i_issue_lq_idx.value = 5
        dut.i_replay_valid.value = replay
        dut.i_replay_idx.value = 5
        dut.i_replay_translated.value = translated
        dut.i_replay_ppn.value = PAGE ^ 0x5A5
        dut.i_lq_rd_snapshot.value = sq_ptr(1, 2)
        dut.i_lq_rd_translated.value = translated
        dut.i_lq_rd_ppn.value = PAGE ^ 0x5A5
        await Timer(1, unit="ns")
        if int(dut.o_sq_filter_valid.value) != translated or \
                (translated and int(dut.o_sq_filter_ppn.value) != PAGE ^ 0x5A5):
            fail(f"replay {replay} translated {translated}: filter "
                 f"{int(dut.o_sq_filter_valid.value)}/{int(dut.o_sq_filter_ppn.value):#x}")
        await FallingEdge(dut.i_clk)
        bench.idle()
        await Timer(1, unit="ns")
        if not int(dut.o_sq_search_valid.value) or \
                int(dut.o_sq_search_sq_ptr.value) != sq_ptr(1, 2):
            fail(f"replay {replay}: E1 search {int(dut.o_sq_search_valid.value)}/"
                 f"{int(dut.o_sq_search_sq_ptr.value):#x}, expected the snapshot")
        for _ in range(4):
            await FallingEdge(dut.i_clk)


@cocotb.test()
async def test_flush_requests(dut):
    bench = await start(dut)

    # A flush in E1 leaves the E1 requests out but kills the pass before E2
    seen = await bench.run_case(Case(), flush_at=1)
    if not (seen[1]["tlb"] and seen[1]["tag"] and seen[1]["sq"]):
        fail(f"E1 requests dropped by the flush: {seen[1]}")
    if seen[2]["upd"] or seen[2]["data_rd"] or seen[3]["wakeup"] or seen[4]["data"]:
        fail("a load killed in E1 went on")

    # A flush in E2 leaves the update and the reads out, and nothing is seen after
    seen = await bench.run_case(Case(), flush_at=2)
    if not (seen[2]["upd"] and seen[2]["data_rd"] and seen[2]["csb"]):
        fail(f"E2 requests of a killed load: {seen[2]}")
    if seen[3]["wakeup"] or seen[4]["data"] or seen[4]["cmpl"]:
        fail("a load killed in E2 woke or delivered")

    # A flush in E3 stops the data and the completion
    seen = await bench.run_case(Case(), flush_at=3)
    if not seen[3]["wakeup"] or seen[4]["data"] or seen[4]["cmpl"]:
        fail("a load killed in E3 delivered")


@cocotb.test()
async def test_load_values(dut):
    """Every size at every aligned offset with zero, sign and NaN-box
    extension, from the L1, from a store and with CSB bytes merged."""
    bench = await start(dut)
    patterns = (0x8F9E_ADBC_CBDA_E9F8, 0x7061_5243_3425_1607, 0x80FF_017F_FE00_8001)
    cases = []
    for size in range(4):
        for offset in range(0, 8, 1 << size):
            for ext in (EXT_ZERO, EXT_SIGN, EXT_NANBOX):
                for memory in patterns:
                    cases.append(Case(size=size, offset=offset, ext=ext, memory=memory))
                cases.append(Case(size=size, offset=offset, ext=ext, sq_hit=1,
                                  store_data=0xF00D_8765_C3A1_9AB4))
                cases.append(Case(size=size, offset=offset, ext=ext, memory=patterns[1],
                                  csb_mask=0b1010_0101, csb_data=0xE1D2_C3B4_A596_8778))
    for case in cases:
        seen = await bench.run_case(case)
        check_pass(case, seen)
        if seen[4]["value"] != loaded_value(case):
            fail(f"{case}: value {seen[4]['value']:#018x}, expected {loaded_value(case):#018x}")
