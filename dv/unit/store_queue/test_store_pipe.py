"""Store pipe unit tests. Every cycle is compared with a stage model written
from the store pipe's stage table."""

import json
import os
import random
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

LOAD, STA, STD, LR, SC, AMO, FENCE = range(7)
ISSUED_KINDS = (STA, LR, SC, AMO)
STA_OK, STA_FAULT, STA_TLB_MISS = range(3)
STORE_MISALIGNED, STORE_ACCESS, STORE_PAGE, STORE_GUEST = 6, 7, 15, 23
MASK64 = (1 << 64) - 1

PARAMETERS = json.loads(os.environ["PIPE_PARAMETERS"])
N = PARAMETERS["SQ_ENTRIES"]
LQ_N = PARAMETERS["LQ_ENTRIES"]
ROB_ID_W = PARAMETERS["ROB_ID_W"]
PREG_W = PARAMETERS["PREG_W"]
SQ_IDX_W = (N - 1).bit_length()
LQ_PTR_W = (LQ_N - 1).bit_length() + 1
ROB_IDS = 1 << ROB_ID_W
CLOCK_NS = 10


def byte_mask(offset, size):
    return (((1 << (1 << size)) - 1) << offset) & 0xFF


def misaligned(va, size):
    return va & ((1 << size) - 1) != 0


@dataclass
class Op:
    seq: int
    kind: int
    idx: int
    va: int
    size: int
    amo_func: int
    dest: int
    lq_ptr: int
    sq_ptr: int
    ssit_idx: int
    replay: bool
    status: int = None
    cause: int = None
    dword: int = None
    htval: int = 0


INPUTS = {
    "sta_issue_valid": 1, "sta_issue_sq_idx": SQ_IDX_W, "sta_issue_rob_id": ROB_ID_W,
    "sta_issue_base": 64, "sta_issue_imm": 12, "sta_issue_size": 2, "sta_issue_amo_func": 4,
    "sta_issue_dest": PREG_W, "sq_sta_issue_kind": 3, "replay_valid": 1,
    "replay_idx": SQ_IDX_W, "replay_kind": 3, "replay_va": 64, "replay_size": 2,
    "replay_rob_id": ROB_ID_W, "replay_amo_func": 4, "replay_dest": PREG_W,
    "std_issue_valid": 1, "std_issue_sq_idx": SQ_IDX_W, "std_issue_rob_id": ROB_ID_W,
    "std_issue_data": 64, "flush_valid": 1, "flush_rob_id": ROB_ID_W, "tlb_resp_hit": 1,
    "tlb_resp_ppn": 44, "tlb_resp_page_fault": 1, "tlb_resp_access_fault": 1,
    "tlb_resp_guest_fault": 1, "tlb_resp_gpa": 50, "tlb_resp_gpa_implicit": 1,
    "sq_sta_lq_ptr": LQ_PTR_W, "sq_sta_ptr": SQ_IDX_W + 1, "sq_sta_ssit_idx": 10,
}
OUTPUTS = (
    "tlb_req_valid", "tlb_req_vpn", "tlb_req_store", "sq_sta_valid", "sq_sta_idx",
    "sq_sta_status", "sq_sta_cause", "sq_sta_va", "sq_sta_size", "sq_sta_dword", "sq_sta_mask",
    "sq_sta_amo_func", "sq_sta_dest", "sq_std_valid", "sq_std_idx", "sq_std_data",
    "lq_search_valid", "lq_search_dword", "lq_search_mask", "lq_search_sq_ptr",
    "lq_search_lq_ptr", "lq_search_rob_id", "lq_search_ssit_idx", "sta_cmpl_valid",
    "sta_cmpl_rob_id", "sta_cmpl_exc", "sta_cmpl_cause", "sta_cmpl_tval", "sta_cmpl_htval",
    "std_cmpl_valid", "std_cmpl_rob_id", "std_issue_ready", "seq_guest_valid",
    "seq_guest_rob_id", "seq_guest_htval",
)


class PipeModel:
    """S0 to S4 of the store pipe and the STD port, one op per stage."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.s1 = self.s2 = self.s3 = self.s4 = None
        self.std_done = None

    @staticmethod
    def killed(seq, inputs, flush_seq):
        return inputs["flush_valid"] and seq >= flush_seq

    @staticmethod
    def htval(op, inputs):
        """GPA of a guest-page fault shifted right by two: the page from the DTLB
        and the offset from the VA, or the PTE address as it comes."""
        gpa = inputs["tlb_resp_gpa"]
        if not inputs["tlb_resp_gpa_implicit"]:
            gpa = (gpa & ~0xFFF) | (op.va & 0xFFF)
        return gpa >> 2

    def s2_result(self, inputs):
        """Status, cause and dword of the op in S2 from this cycle's DTLB answer."""
        op = self.s2
        if misaligned(op.va, op.size):
            return STA_FAULT, STORE_MISALIGNED, None
        if inputs["tlb_resp_page_fault"]:
            return STA_FAULT, STORE_PAGE, None
        if inputs["tlb_resp_guest_fault"]:
            return STA_FAULT, STORE_GUEST, None
        if inputs["tlb_resp_access_fault"]:
            return STA_FAULT, STORE_ACCESS, None
        if not inputs["tlb_resp_hit"]:
            return STA_TLB_MISS, None, None
        return STA_OK, None, (inputs["tlb_resp_ppn"] << 9) | ((op.va >> 3) & 0x1FF)

    def outputs(self, inputs, flush_seq, std_seq):
        out = {name: None for name in OUTPUTS}
        out["std_issue_ready"] = 1
        # The DTLB request ignores a flush of the same cycle.
        out["tlb_req_valid"] = int(self.s1 is not None and not misaligned(self.s1.va,
                                                                         self.s1.size))
        if out["tlb_req_valid"]:
            out["tlb_req_vpn"] = self.s1.va >> 12
            out["tlb_req_store"] = int(self.s1.kind != LR)
        op = self.s2
        # The SQ write ignores a flush of the same cycle too.
        out["sq_sta_valid"] = int(op is not None)
        out["seq_guest_valid"] = 0
        if out["sq_sta_valid"]:
            status, cause, dword = self.s2_result(inputs)
            out.update(sq_sta_idx=op.idx, sq_sta_status=status, sq_sta_va=op.va,
                       sq_sta_size=op.size, sq_sta_amo_func=op.amo_func, sq_sta_dest=op.dest)
            if status == STA_FAULT:
                out["sq_sta_cause"] = cause
            guest = int(cause == STORE_GUEST and op.kind != STA
                        and not self.killed(op.seq, inputs, flush_seq))
            out["seq_guest_valid"] = guest
            if guest:
                out.update(seq_guest_rob_id=op.seq % ROB_IDS,
                           seq_guest_htval=self.htval(op, inputs))
            if status == STA_OK:
                out["sq_sta_dword"] = dword
                out["sq_sta_mask"] = byte_mask(op.va & 7, op.size)
        op = self.s3
        out["lq_search_valid"] = int(op is not None and op.status == STA_OK
                                     and not self.killed(op.seq, inputs, flush_seq))
        if out["lq_search_valid"]:
            out.update(lq_search_dword=op.dword, lq_search_mask=byte_mask(op.va & 7, op.size),
                       lq_search_sq_ptr=op.sq_ptr, lq_search_lq_ptr=op.lq_ptr,
                       lq_search_rob_id=op.seq % ROB_IDS, lq_search_ssit_idx=op.ssit_idx)
        op = self.s4
        out["sta_cmpl_valid"] = int(op is not None)
        if op is not None:
            out.update(sta_cmpl_rob_id=op.seq % ROB_IDS, sta_cmpl_exc=int(op.status == STA_FAULT))
            if op.status == STA_FAULT:
                out.update(sta_cmpl_cause=op.cause, sta_cmpl_tval=op.va, sta_cmpl_htval=op.htval)
            else:
                out["sta_cmpl_htval"] = 0
        out["sq_std_valid"] = int(inputs["std_issue_valid"] and
                                  not self.killed(std_seq, inputs, flush_seq))
        if out["sq_std_valid"]:
            out.update(sq_std_idx=inputs["std_issue_sq_idx"], sq_std_data=inputs["std_issue_data"])
        out["std_cmpl_valid"] = int(self.std_done is not None)
        if self.std_done is not None:
            out["std_cmpl_rob_id"] = self.std_done % ROB_IDS
        return out

    def step(self, inputs, s0, flush_seq, std_seq):
        live = (lambda op: op is not None and not self.killed(op.seq, inputs, flush_seq))
        s4 = None
        if live(self.s3) and self.s3.status != STA_TLB_MISS:
            s4 = self.s3
        s3 = None
        if live(self.s2):
            status, cause, dword = self.s2_result(inputs)
            self.s2.status, self.s2.cause, self.s2.dword = status, cause, dword
            self.s2.htval = self.htval(self.s2, inputs) if cause == STORE_GUEST else 0
            # LR, SC and AMO leave the pipe after their SQ write.
            if self.s2.kind == STA:
                s3 = self.s2
        self.std_done = std_seq if (inputs["std_issue_valid"] and
                                    not self.killed(std_seq, inputs, flush_seq)) else None
        self.s4, self.s3 = s4, s3
        self.s2 = self.s1 if live(self.s1) else None
        self.s1 = s0 if live(s0) else None


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = PipeModel()
        self.seq = 1000
        self.cover = Counter()
        self.checks = 0

    def idle(self):
        return {name: 0 for name in INPUTS}

    async def start(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.drive(self.idle())
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.i_clk)
            dut.i_rst_n.value = 0
        self.model.reset()

    def drive(self, inputs):
        for name, width in INPUTS.items():
            getattr(self.dut, "i_" + name).value = inputs[name] & ((1 << width) - 1)

    def new_op(self, kind, replay, aligned=True):
        rng = self.rng
        size = rng.choice((2, 3)) if kind != STA else rng.randrange(4)
        offset = rng.randrange(0, 8, 1 << size)
        if not aligned:
            offset = rng.choice([o for o in range(8) if o % (1 << size)] or [1])
            size = max(size, 1)
        va = (rng.getrandbits(52) << 12) | (rng.randrange(512) << 3) | offset
        idx = rng.randrange(N)
        op = Op(self.seq, kind, idx, va, size, rng.randrange(9), rng.getrandbits(PREG_W),
                rng.getrandbits(LQ_PTR_W), (rng.getrandbits(1) << SQ_IDX_W) | idx,
                rng.getrandbits(10), replay)
        self.seq += 1
        return op

    async def cycle(self, inputs, s0=None, flush_seq=None, std_seq=None):
        dut = self.dut
        model = self.model
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        if s0 is not None:
            if s0.replay:
                inputs.update(replay_valid=1, replay_idx=s0.idx, replay_kind=s0.kind,
                              replay_va=s0.va, replay_size=s0.size,
                              replay_rob_id=s0.seq % ROB_IDS, replay_amo_func=s0.amo_func,
                              replay_dest=s0.dest)
            else:
                base = self.rng.getrandbits(64)
                imm = (s0.va - base) & 0xFFF
                imm_signed = imm - 0x1000 if imm & 0x800 else imm
                base = (s0.va - imm_signed) & MASK64
                inputs.update(sta_issue_valid=1, sta_issue_sq_idx=s0.idx,
                              sta_issue_rob_id=s0.seq % ROB_IDS, sta_issue_base=base,
                              sta_issue_imm=imm, sta_issue_size=s0.size,
                              sta_issue_amo_func=s0.amo_func, sta_issue_dest=s0.dest,
                              sq_sta_issue_kind=s0.kind)
        self.flush_seq_now = flush_seq
        if flush_seq is not None:
            inputs.update(flush_valid=1, flush_rob_id=flush_seq % ROB_IDS)
        if model.s2 is not None:
            op = model.s2
            inputs.update(sq_sta_lq_ptr=op.lq_ptr, sq_sta_ptr=op.sq_ptr,
                          sq_sta_ssit_idx=op.ssit_idx)
        self.drive(inputs)
        await ReadOnly()
        expected = model.outputs(inputs, flush_seq, std_seq)
        got = {name: int(getattr(dut, "o_" + name).value) for name in OUTPUTS}
        errors = []
        for name, value in expected.items():
            if value is None:
                continue
            self.checks += 1
            if got[name] != value:
                errors.append(f"o_{name} = {got[name]:#x}, model {value:#x}")
        if errors:
            raise AssertionError("; ".join(errors))
        self.record(inputs, expected)
        await RisingEdge(dut.i_clk)
        model.step(inputs, s0, flush_seq, std_seq)
        return got

    def record(self, inputs, expected):
        model = self.model
        if expected["tlb_req_valid"]:
            self.cover["DTLB request of " + str(model.s1.kind)] += 1
            if inputs["flush_valid"] and model.s1.seq >= self.flush_seq_now:
                self.cover["DTLB request of a flushed op"] += 1
        if expected["sq_sta_valid"]:
            op = model.s2
            status = expected["sq_sta_status"]
            self.cover[f"SQ write of {op.kind} status {status}"] += 1
            if status == STA_FAULT:
                self.cover[f"fault cause {expected['sq_sta_cause']}"] += 1
            if op.replay:
                self.cover[f"replay of {op.kind}"] += 1

    def random_inputs(self):
        """A cycle of random traffic: issue or replay, DTLB answer, STD and flush."""
        rng = self.rng
        model = self.model
        inputs = self.idle()
        s0 = None
        roll = rng.random()
        if roll < 0.55:
            kind = rng.choice(ISSUED_KINDS)
            s0 = self.new_op(kind, replay=rng.random() < 0.2, aligned=rng.random() < 0.9)
            if s0.replay:
                s0.va -= s0.va & ((1 << s0.size) - 1)
        if model.s2 is not None:
            answer = rng.choices(("hit", "miss", "page", "access", "both", "guest", "all"),
                                 (0.66, 0.15, 0.05, 0.05, 0.03, 0.05, 0.01))[0]
            inputs["tlb_resp_hit"] = int(answer == "hit")
            inputs["tlb_resp_ppn"] = rng.getrandbits(44)
            inputs["tlb_resp_page_fault"] = int(answer in ("page", "both", "all"))
            inputs["tlb_resp_access_fault"] = int(answer in ("access", "both") or
                                                  (answer in ("guest", "all") and rng.random() < 0.5))
            inputs["tlb_resp_guest_fault"] = int(answer in ("guest", "all"))
            inputs["tlb_resp_gpa"] = rng.getrandbits(50)
            inputs["tlb_resp_gpa_implicit"] = rng.getrandbits(1)
        std_seq = None
        if rng.random() < 0.4:
            std_seq = self.seq
            self.seq += 1
            inputs.update(std_issue_valid=1, std_issue_sq_idx=rng.randrange(N),
                          std_issue_rob_id=std_seq % ROB_IDS, std_issue_data=rng.getrandbits(64))
        flush_seq = None
        live = [op.seq for op in (model.s1, model.s2, model.s3) if op is not None]
        if live and rng.random() < 0.12:
            flush_seq = rng.choice(live)
        return inputs, s0, flush_seq, std_seq


# TESTS

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def each_kind_on_the_sta_port(dut):
    """An STA, LR, SC and AMO each go through the pipe on issue and on replay,
    with a hit, a miss and each fault. Only the STA searches loads and
    completes, the DTLB store flag is low only for the LR, and the fault cause,
    VA, function and destination reach the SQ write."""
    bench = Bench(dut, random.Random(3))
    await bench.start()
    for kind in ISSUED_KINDS:
        for replay in (False, True):
            for answer in ("hit", "miss", "page", "access", "guest", "misaligned"):
                if replay and answer == "misaligned":
                    continue  # a misaligned op makes no DTLB request, so it never replays
                op = bench.new_op(kind, replay, aligned=answer != "misaligned")
                got = await bench.cycle(bench.idle(), s0=op)
                got = await bench.cycle(bench.idle())
                if answer != "misaligned":
                    assert got["tlb_req_valid"] and got["tlb_req_store"] == int(kind != LR), \
                        f"DTLB request of kind {kind}"
                inputs = bench.idle()
                inputs["tlb_resp_hit"] = int(answer == "hit")
                inputs["tlb_resp_ppn"] = 0xABCDE
                inputs["tlb_resp_page_fault"] = int(answer == "page")
                inputs["tlb_resp_access_fault"] = int(answer == "access")
                inputs["tlb_resp_guest_fault"] = int(answer == "guest")
                inputs["tlb_resp_gpa"] = 0x2_3456_7890_0000 | (0xABC if replay else 0)
                inputs["tlb_resp_gpa_implicit"] = int(replay)
                got = await bench.cycle(inputs)
                assert got["sq_sta_valid"], "no SQ write"
                if answer in ("page", "access", "guest", "misaligned"):
                    cause = {"page": STORE_PAGE, "access": STORE_ACCESS, "guest": STORE_GUEST,
                             "misaligned": STORE_MISALIGNED}[answer]
                    assert got["sq_sta_status"] == STA_FAULT and got["sq_sta_cause"] == cause
                    assert got["sq_sta_va"] == op.va, "VA of the fault not written"
                assert got["sq_sta_amo_func"] == op.amo_func and got["sq_sta_dest"] == op.dest
                got = await bench.cycle(bench.idle())
                assert got["lq_search_valid"] == int(kind == STA and answer == "hit")
                got = await bench.cycle(bench.idle())
                assert got["sta_cmpl_valid"] == int(kind == STA and answer != "miss"), \
                    f"completion of kind {kind} after {answer}"
    assert bench.checks > 1000
    dut._log.info("compared %d port values; %s", bench.checks, dict(sorted(bench.cover.items())))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def flush_leaves_the_dtlb_request(dut):
    """A flush in the S1 cycle of an op does not withdraw its DTLB request,
    and the op writes nothing to the SQ. A flush older than it does the same,
    and a younger one leaves it alone."""
    bench = Bench(dut, random.Random(4))
    await bench.start()
    for kind in ISSUED_KINDS:
        for relation in ("same", "older", "younger"):
            op = bench.new_op(kind, replay=False)
            await bench.cycle(bench.idle(), s0=op)
            flush_seq = {"same": op.seq, "older": op.seq - 1, "younger": op.seq + 1}[relation]
            got = await bench.cycle(bench.idle(), flush_seq=flush_seq)
            assert got["tlb_req_valid"] == 1, "DTLB request withdrawn by the flush"
            inputs = bench.idle()
            inputs["tlb_resp_hit"] = 1
            got = await bench.cycle(inputs)
            assert got["sq_sta_valid"] == int(relation == "younger"), "SQ write after a flush"
            for _ in range(2):
                await bench.cycle(bench.idle())
    dut._log.info("compared %d port values; %s", bench.checks, dict(sorted(bench.cover.items())))


REQUIRED_COVER = (
    "DTLB request of 1", "DTLB request of 3", "DTLB request of 4", "DTLB request of 5",
    "DTLB request of a flushed op", "fault cause 6", "fault cause 7", "fault cause 15",
    "fault cause 23",
    "replay of 3", "replay of 4", "replay of 5",
) + tuple(f"SQ write of {kind} status {status}" for kind in ISSUED_KINDS for status in range(3))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_traffic(dut):
    """Random issue, replay, DTLB answers, STDs and flushes on two seeds."""
    for seed in (1, 2):
        bench = Bench(dut, random.Random(seed))
        await bench.start()
        for _ in range(4000):
            inputs, s0, flush_seq, std_seq = bench.random_inputs()
            await bench.cycle(inputs, s0=s0, flush_seq=flush_seq, std_seq=std_seq)
        missing = [name for name in REQUIRED_COVER if not bench.cover[name]]
        assert not missing, f"seed {seed} did not exercise {missing}"
        assert bench.checks > 20000
        dut._log.info("seed %d compared %d port values; %s", seed, bench.checks,
                      dict(sorted(bench.cover.items())))
