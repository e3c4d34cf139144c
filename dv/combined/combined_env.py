import sys
from dataclasses import dataclass
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "top", DV / "tlb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from env import LsuEnv  # noqa: E402
from env.config import BUILDS, LINE_BYTES, PAGE_BYTES  # noqa: E402
from env.dut_port import DutPort  # noqa: E402
from env.model import MemOp, PageMap  # noqa: E402
from page_tables import LEAF_RW  # noqa: E402
from tlb_model import (  # noqa: E402
    PAGE_SHIFT, PRIV_M, READ, WRITE, Answer, Context, Expectation,
    make_pte, normal, translate,
)

# The DTLB ports are wired inside the wrapper, so the LSU side reads them
# through the LSU instance and nothing drives them from the testbench.
INTERNAL_PREFIXES = ("i_tlb_", "o_tlb_")
PMPADDR_W = 54


class WrapperHandles:
    """The wrapper's handles, with the LSU's DTLB ports taken from the LSU instance."""

    def __init__(self, dut):
        self._dut = dut
        self._lsu = dut.u_lsu

    def __getattr__(self, name):
        if name.startswith(INTERNAL_PREFIXES):
            return getattr(self._lsu, name)
        return getattr(self._dut, name)


class CombinedPort(DutPort):
    """Signal access to mfl_lsu_tlb: the LSU ports as for mfl_lsu, and the translation block's own inputs."""

    def __init__(self, dut, cfg):
        super().__init__(WrapperHandles(dut), cfg)
        self.extra = {}

    def _set(self, name, value):
        if name.startswith(INTERNAL_PREFIXES):
            return
        super()._set(name, value)

    def apply(self, drive):
        super().apply(drive)
        self._set("i_ring_rst_n", drive.rst_n)
        for name, value in self.extra.items():
            self._set(name, value)


def context_inputs(ctx):
    return {
        "i_priv": ctx.priv,
        "i_virt": ctx.virt,
        "i_data_priv": ctx.data_priv,
        "i_data_virt": ctx.data_virt,
        "i_satp": ctx.satp,
        "i_vsatp": ctx.vsatp,
        "i_hgatp": ctx.hgatp,
        "i_mstatus_sum": ctx.sum,
        "i_mstatus_mxr": ctx.mxr,
        "i_vsstatus_sum": ctx.vs_sum,
        "i_vsstatus_mxr": ctx.vs_mxr,
        "i_pmpcfg": sum(value << (8 * k) for k, value in enumerate(ctx.pmpcfg)),
        "i_pmpaddr": sum(value << (PMPADDR_W * k) for k, value in enumerate(ctx.pmpaddr)),
    }


IDLE_INPUTS = {
    "i_fetch_req_valid": 0,
    "i_fetch_req_vpn": 0,
    "i_fence_valid": 0,
    "i_fence_kind": 0,
    "i_fence_addr_valid": 0,
    "i_fence_addr": 0,
    "i_fence_asid_valid": 0,
    "i_fence_asid": 0,
    "i_fence_vmid_valid": 0,
    "i_fence_vmid": 0,
    "i_fence_broadcast": 0,
    "i_drain_done": 0,
    "i_pte_req_ready": 1,
    "i_pte_resp_valid": 0,
    "i_pte_resp_tag": 0,
    "i_pte_resp_data": 0,
    "i_pte_resp_error": 0,
}


@dataclass
class TlbFence(MemOp):
    """An SFENCE.VMA or HFENCE: a FENCE for the LSU, then the fence request of the translation block."""

    request: dict = None


class PendingRead:
    __slots__ = ("pa", "tag", "access", "value", "error", "ready_at")

    def __init__(self, pa, tag, access):
        self.pa = pa
        self.tag = tag
        self.access = access
        self.value = None
        self.error = False
        self.ready_at = None


class CombinedEnv(LsuEnv):
    """The LSU environment over mfl_lsu_tlb, with page tables in the L2 model's memory.

    Page-table reads are served through the L2 model as reads of its second
    agent, which probe a line that the L1 holds exclusively, so a PTE that
    the core has stored and not yet written back is read as the L1 holds it.
    Every DTLB answer is checked against the translation block's reference
    model over the page tables as the fences leave them, and the LSU model
    takes its page map from the same model, so load values and exceptions
    come from both models together.
    """

    def __init__(self, dut, build, seed, knobs, system, log=None, pte_delay=(1, 6)):
        self.system = system
        self.memory = system.memory
        self.expectation = Expectation(self.memory)
        self.ctx = Context()
        self.pte_delay = pte_delay
        self.pte_reads = []
        self.pte_served = 0
        self.answers_checked = 0
        self.tlb_requests = []
        self.fence = None
        self.fenced = set()
        self.fences_done = 0
        self.fence_latencies = []
        self.pa_lines = set()
        port = CombinedPort(dut, BUILDS[build])
        port.extra = dict(IDLE_INPUTS, **context_inputs(self.ctx))
        super().__init__(dut, build, seed, knobs, pages=PageMap(), port=port, log=log)
        # A walk waits for PTE reads through the L2 and its probes, far longer than the DTLB model's
        self.sb.store_miss_window = 1024

    # PAGE TABLES
    def install_tables(self):
        """Write every page that holds a PTE into the L2 memory and the LSU model, zero elsewhere."""
        frames = {pa >> PAGE_SHIFT for pa in self.memory.words}
        for frame in frames:
            base = frame << PAGE_SHIFT
            for line in range(base // LINE_BYTES, (base + PAGE_BYTES) // LINE_BYTES):
                data = bytearray(LINE_BYTES)
                for word in range(LINE_BYTES // 8):
                    value = self.memory.words.get(line * LINE_BYTES + 8 * word, 0)
                    data[8 * word:8 * word + 8] = value.to_bytes(8, "little")
                self.l2.memory[line] = data
                for offset in range(LINE_BYTES):
                    self.model.mem[line * LINE_BYTES + offset] = data[offset]

    async def set_context(self, ctx, settle=4):
        """Change the context with nothing in flight, then let the block register it."""
        self.ctx = ctx
        self.port.extra.update(context_inputs(ctx))
        await self.idle(settle)

    def map_vas(self, vas):
        """Fill the page map from the reference model for every page of `vas` in the current context.

        A page whose load and store answers differ cannot be put in one
        page map, so it is left out. Returns the pages kept.
        """
        kept = []
        pages = self.pages
        for va in vas:
            vpn = va >> PAGE_SHIFT
            read = normal(translate(self.memory, self.ctx, vpn << PAGE_SHIFT, READ)[0])
            write = normal(translate(self.memory, self.ctx, vpn << PAGE_SHIFT, WRITE)[0])
            if read != write:
                continue
            self._set_page(pages, vpn, read)
            kept.append(va)
        return kept

    @staticmethod
    def _set_page(pages, vpn, answer):
        pages.mapping.pop(vpn, None)
        pages.page_faults.discard(vpn)
        pages.access_faults.discard(vpn)
        pages.guest_faults.pop(vpn, None)
        if answer.kind == "hit":
            pages.mapping[vpn] = answer.ppn
        elif answer.kind == "page":
            pages.page_faults.add(vpn)
        elif answer.kind == "access":
            pages.access_faults.add(vpn)
        else:
            pages.guest_fault(vpn, answer.gpa, answer.gpa_implicit)

    def remap(self, va):
        """Take one page's entry in the page map from the model again, after its PTE changed."""
        vpn = va >> PAGE_SHIFT
        answer = normal(translate(self.memory, self.ctx, vpn << PAGE_SHIFT, READ)[0])
        self._set_page(self.pages, vpn, answer)

    async def run_program(self, ops):
        """Run `ops` and note the physical lines that they write, for the final compare."""
        for op in ops:
            if op.writes and self.model.cause(op) is None:
                vpn = op.addr >> PAGE_SHIFT
                pa = (self.pages.ppn(vpn) << PAGE_SHIFT) | (op.addr & (PAGE_BYTES - 1))
                self.pa_lines.add(pa & ~(LINE_BYTES - 1))
        return await self.run(ops)

    async def check_physical(self):
        """Compare memory with the model in machine mode, where every address is its own physical one."""
        await self.set_context(self.system.context(priv=PRIV_M, data_priv=PRIV_M))
        pages = self.pages
        pages.mapping.clear()
        pages.page_faults.clear()
        pages.access_faults.clear()
        pages.guest_faults.clear()
        self.epoch_lines = set(self.pa_lines)
        return await self.check_memory()

    async def reset(self, cycles=4):
        self.pte_reads = []
        self.tlb_requests = []
        self.fence = None
        await super().reset(cycles)
        self.memory.emptied(0)

    # ONE CYCLE
    async def _cycle(self):
        await self.port.edge()
        c = self.cycle
        self._check_answers(c)
        obs = self.port.sample_obs()
        self.sb.observe(c, obs, self.core)
        drive = self._drive_of(self.cfg)
        self._fence_before(c)
        self.core.decide(c, obs, drive)
        self.l2.drive(c, drive)
        self._pte_responses(c)
        self.port.apply(drive)
        await self.port.settle()
        post = self.port.sample_post()
        self.core.commit(c, post)
        self.l2.observe(c, post)
        self._note_requests(post)
        self._pte_requests(c)
        self._fence_after(c)
        self.cycle += 1
        self.counters.cycles += 1
        if c - self.core.last_progress > self.knobs.watchdog:
            self.sb.fail(c, f"watchdog: nothing completed, allocated or retired for "
                            f"{self.knobs.watchdog} cycles; {self.describe()}; fence {self.fence}; "
                            f"{len(self.pte_reads)} PTE reads open")
        if self.counters.cycles > self.knobs.max_cycles:
            self.sb.fail(c, f"run past {self.knobs.max_cycles} cycles")

    @staticmethod
    def _drive_of(cfg):
        from env.ports import Drive
        return Drive(cfg.load_pipes, cfg.tlb_ports)

    # DTLB ANSWERS
    def _note_requests(self, post):
        self.tlb_requests = [(port, post.tlb_vpn[port], post.tlb_store[port])
                             for port in range(self.cfg.tlb_ports) if post.tlb_valid[port]]

    def _check_answers(self, c):
        if not self.tlb_requests:
            return
        get = self.port._get
        ports = self.cfg.tlb_ports
        hit = get("i_tlb_resp_hit")
        page = get("i_tlb_resp_page_fault")
        access = get("i_tlb_resp_access_fault")
        guest = get("i_tlb_resp_guest_fault")
        ppns = get("i_tlb_resp_ppn")
        gpas = get("i_tlb_resp_gpa")
        implicit = get("i_tlb_resp_gpa_implicit")
        for port, vpn, store in self.tlb_requests:
            bits = [(hit >> port) & 1, (page >> port) & 1, (access >> port) & 1, (guest >> port) & 1]
            if sum(bits) > 1:
                self.sb.fail(c, f"DTLB port {port} answers vpn {vpn:#x} with more than one of hit and "
                                f"the fault bits {bits}")
            if not any(bits):
                if port == ports - 1:
                    self.sb.store_miss_answered(c)
                continue
            if bits[0]:
                seen = Answer("hit", ppn=(ppns >> (44 * port)) & ((1 << 44) - 1))
            elif bits[1]:
                seen = Answer("page")
            elif bits[2]:
                seen = Answer("access")
            else:
                seen = Answer("guest", gpa=(gpas >> (50 * port)) & ((1 << 50) - 1),
                              gpa_implicit=bool((implicit >> port) & 1))
            allowed = self.expectation.allowed(self.ctx, vpn, WRITE if store else READ)
            self.answers_checked += 1
            if seen not in allowed:
                self.sb.fail(c, f"DTLB port {port} answers vpn {vpn:#x} ({'store' if store else 'load'}) "
                                f"with {seen}; the model allows {', '.join(sorted(map(str, allowed)))}")
        self.tlb_requests = []

    # PAGE-TABLE READS
    def _pte_requests(self, c):
        get = self.port._get
        if not (get("o_pte_req_valid") and self.port.extra["i_pte_req_ready"]):
            return
        pa = get("o_pte_req_addr")
        tag = get("o_pte_req_tag")
        if pa % 8:
            self.sb.fail(c, f"PTE read at {pa:#x} is not doubleword aligned")
        if any(read.tag == tag for read in self.pte_reads):
            self.sb.fail(c, f"PTE read with tag {tag} while one with that tag is outstanding")
        access = self.l2.access(c, pa // LINE_BYTES)
        self.pte_reads.append(PendingRead(pa, tag, access))

    def _pte_responses(self, c):
        extra = self.port.extra
        extra["i_pte_resp_valid"] = 0
        extra["i_pte_req_ready"] = int(self.rng.random() < 0.8)
        for read in self.pte_reads:
            if read.value is None and read.access.done is not None:
                line = self.l2.line(read.pa // LINE_BYTES)
                offset = read.pa % LINE_BYTES
                read.value = int.from_bytes(line[offset:offset + 8], "little")
                read.error = read.pa in self.memory.errors
                read.ready_at = max(c, read.access.done + 1) + self.rng.randint(*self.pte_delay) - 1
                choices = [value for value, _ in self.memory.alternatives(read.pa)]
                if read.value not in choices:
                    self.sb.fail(c, f"PTE at {read.pa:#x} reads {read.value:#x} from the L2 and the L1, "
                                    f"the page tables hold {[hex(v) for v in choices]}")
        ready = [read for read in self.pte_reads if read.ready_at is not None and read.ready_at <= c]
        if not ready:
            return
        read = self.rng.choice(ready)
        self.pte_reads.remove(read)
        extra["i_pte_resp_valid"] = 1
        extra["i_pte_resp_tag"] = read.tag
        extra["i_pte_resp_data"] = read.value
        extra["i_pte_resp_error"] = int(read.error)
        self.pte_served += 1

    # FENCES
    def _pending_fence(self):
        for uop in self.core.rob:
            if isinstance(uop.op, TlbFence) and not uop.wrong and uop not in self.fenced:
                return uop
        return None

    def _fence_before(self, c):
        core = self.core
        uop = self._pending_fence()
        if self.fence is not None and self.fence["uop"] is not uop and self.fence["state"] == "waiting":
            # The fence was flushed before it was sent, so it is sent again when it comes back
            self.fence = None
        core.retire_barrier = uop.seq if uop is not None else None
        core.load_barrier = uop.seq if uop is not None else None
        extra = self.port.extra
        extra["i_drain_done"] = 0
        if self.fence is None and uop is not None:
            self.fence = {"uop": uop, "state": "waiting", "sent": None}
        fence = self.fence
        if fence is None:
            return
        if fence["state"] == "waiting" and fence["uop"].cmpl is not None and fence["uop"].cmpl < c \
                and core.rob and core.rob[0] is fence["uop"]:
            request = fence["uop"].op.request
            extra["i_fence_valid"] = 1
            extra["i_fence_kind"] = request["kind"]
            extra["i_fence_addr_valid"] = int(request["addr_valid"])
            extra["i_fence_addr"] = request["addr"]
            extra["i_fence_asid_valid"] = int(request["asid_valid"])
            extra["i_fence_asid"] = request["asid"]
            extra["i_fence_vmid_valid"] = int(request["vmid_valid"])
            extra["i_fence_vmid"] = request["vmid"]
            fence["state"] = "offered"
        if fence["state"] == "done":
            # Everything younger may have translated with old entries, so it is sent again
            core.flush_request = (fence["uop"].seq + 1, "tlb fence")
            core.retire_barrier = None
            core.load_barrier = None
            self.fenced.add(fence["uop"])
            self.fence = None

    def _fence_after(self, c):
        get = self.port._get
        extra = self.port.extra
        if get("o_drain_req"):
            extra["i_drain_done"] = 1
        fence = self.fence
        if fence is None:
            return
        if fence["state"] == "offered" and get("o_fence_ready"):
            extra["i_fence_valid"] = 0
            fence["state"] = "sent"
            fence["sent"] = c
        elif fence["state"] == "sent" and get("o_fence_done"):
            self.memory.fence_done(fence["uop"].op.request, [0])
            self.fences_done += 1
            self.fence_latencies.append(c - fence["sent"])
            fence["state"] = "done"


def leaf(ppn):
    return make_pte(ppn, LEAF_RW)
