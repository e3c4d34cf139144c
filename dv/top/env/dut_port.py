from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from .ports import Obs, Post
from .scoreboard import MissingPorts

CLOCK_PS = 2500
GPA_W = 50
HTVAL_W = 48
GUEST_PORTS = ("i_tlb_resp_guest_fault", "i_tlb_resp_gpa", "i_tlb_resp_gpa_implicit",
               "o_ld_cmpl_htval", "o_sta_cmpl_htval", "o_seq_cmpl_htval")


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= value << (lane * width)
    return word


def unpack(word, lanes, width):
    mask = (1 << width) - 1
    return [(word >> (lane * width)) & mask for lane in range(lanes)]


class DutPort:
    """Signal access to mfl_lsu in a cocotb simulation.

    Each cycle it waits for the falling clock edge, samples the outputs that
    come from flops, applies the inputs of the cycle and reads the outputs
    that depend on them once the simulator has settled.
    """

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.handles = {}
        self.raw = {}
        self.written = {}
        pipes = cfg.load_pipes
        widths = {
            "o_ld_issue_ready": pipes,
            "o_alloc_lq_idx": 4 * cfg.lq_idx_w,
            "o_alloc_sq_idx": 4 * cfg.sq_idx_w,
            "o_tlb_req_valid": cfg.tlb_ports,
            "o_l2a_source": cfg.l2_source_w,
            "i_flush_rob_id": cfg.rob_id_w,
        }
        for name, width in widths.items():
            actual = len(getattr(dut, name))
            if actual != width:
                raise ValueError(f"{name} is {actual} bits wide, the {cfg.name} build has {width}")
        # Guest-page fault ports. A block without them cannot take a guest-page
        # fault, and its htval values are not checked.
        self.guest = all(hasattr(dut, name) for name in GUEST_PORTS)
        if self.guest:
            for name, width in (("i_tlb_resp_gpa", cfg.tlb_ports * GPA_W), ("o_ld_cmpl_htval", pipes * HTVAL_W),
                                ("o_sta_cmpl_htval", HTVAL_W), ("o_seq_cmpl_htval", HTVAL_W)):
                actual = len(getattr(dut, name))
                if actual != width:
                    raise ValueError(f"{name} is {actual} bits wide, the {cfg.name} build has {width}")
        self.outputs_in_reset = [
            "o_lq_free", "o_sq_free", "o_ld_issue_ready", "o_sta_issue_ready", "o_std_issue_ready",
            "o_ld_wakeup_valid", "o_ld_data_valid", "o_ld_cmpl_valid", "o_sta_cmpl_valid",
            "o_std_cmpl_valid", "o_seq_cmpl_valid", "o_order_flush_valid", "o_tlb_req_valid",
            "o_l2a_valid", "o_l2b_ready", "o_l2c_valid", "o_l2e_valid", "o_seq_perform_valid",
        ]

    def start_clock(self):
        from cocotb import start_soon
        start_soon(Clock(self.dut.i_clk, CLOCK_PS, unit="ps").start())

    async def edge(self):
        await FallingEdge(self.dut.i_clk)

    async def release_reset(self, drive):
        """Raise i_rst_n just after the edge that ends reset.

        Outputs gated by i_rst_n then show their first-cycle values when
        they are sampled at the falling edge, before the cycle's inputs are
        applied.
        """
        await RisingEdge(self.dut.i_clk)
        self.apply(drive)

    async def settle(self):
        await ReadOnly()

    def _get(self, name):
        # The simulator object is read directly: building a LogicArray for
        # each of some thirty reads a cycle costs more than the simulation.
        # Verilator has two states, so the string holds only 0 and 1.
        raw = self.raw.get(name)
        if raw is None:
            raw = self.raw[name] = getattr(self.dut, name)._handle
        return int(raw.get_signal_val_binstr(), 2)

    def sample_obs(self):
        get = self._get
        cfg = self.cfg
        pipes = cfg.load_pipes
        obs = Obs(pipes)
        obs.ld_ready = unpack(get("o_ld_issue_ready"), pipes, 1)
        obs.wake_valid = unpack(get("o_ld_wakeup_valid"), pipes, 1)
        obs.cancel = unpack(get("o_ld_cancel"), pipes, 1)
        if any(obs.wake_valid):
            obs.wake_dest = unpack(get("o_ld_wakeup_dest"), pipes, cfg.preg_w)
        obs.data_valid = unpack(get("o_ld_data_valid"), pipes, 1)
        obs.cmpl_valid = unpack(get("o_ld_cmpl_valid"), pipes, 1)
        if any(obs.data_valid):
            obs.data_dest = unpack(get("o_ld_data_dest"), pipes, cfg.preg_w)
            obs.data = unpack(get("o_ld_data"), pipes, 64)
        if any(obs.cmpl_valid):
            obs.cmpl_rob = unpack(get("o_ld_cmpl_rob_id"), pipes, cfg.rob_id_w)
            obs.cmpl_exc = unpack(get("o_ld_cmpl_exc"), pipes, 1)
            obs.cmpl_cause = unpack(get("o_ld_cmpl_cause"), pipes, 5)
            obs.cmpl_tval = unpack(get("o_ld_cmpl_tval"), pipes, 64)
            obs.cmpl_htval = unpack(get("o_ld_cmpl_htval"), pipes, HTVAL_W) if self.guest else [None] * pipes
        obs.sta_ready = get("o_sta_issue_ready")
        obs.std_ready = get("o_std_issue_ready")
        obs.sta_cmpl_valid = get("o_sta_cmpl_valid")
        if obs.sta_cmpl_valid:
            obs.sta_cmpl_rob = get("o_sta_cmpl_rob_id")
            obs.sta_cmpl_exc = get("o_sta_cmpl_exc")
            obs.sta_cmpl_cause = get("o_sta_cmpl_cause")
            obs.sta_cmpl_tval = get("o_sta_cmpl_tval")
            obs.sta_cmpl_htval = get("o_sta_cmpl_htval") if self.guest else None
        obs.std_cmpl_valid = get("o_std_cmpl_valid")
        if obs.std_cmpl_valid:
            obs.std_cmpl_rob = get("o_std_cmpl_rob_id")
        obs.seq_cmpl_valid = get("o_seq_cmpl_valid")
        if obs.seq_cmpl_valid:
            obs.seq_cmpl_rob = get("o_seq_cmpl_rob_id")
            obs.seq_cmpl_exc = get("o_seq_cmpl_exc")
            obs.seq_cmpl_cause = get("o_seq_cmpl_cause")
            obs.seq_cmpl_tval = get("o_seq_cmpl_tval")
            obs.seq_cmpl_htval = get("o_seq_cmpl_htval") if self.guest else None
        obs.order_valid = get("o_order_flush_valid")
        if obs.order_valid:
            obs.order_rob = get("o_order_flush_rob_id")
        obs.lq_free = get("o_lq_free")
        obs.sq_free = get("o_sq_free")
        obs.lq_hold = get("o_lq_hold")
        return obs

    def _set(self, name, value):
        # Inputs hold their value between cycles, so only changes are written
        if self.written.get(name) == value:
            return
        self.written[name] = value
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        handle.value = value

    def apply(self, drive):
        cfg = self.cfg
        rob_w = cfg.rob_id_w
        put = self._set
        put("i_rst_n", drive.rst_n)
        put("i_alloc_valid", pack(drive.alloc_valid, 1))
        if any(drive.alloc_valid):
            put("i_alloc_kind", pack(drive.alloc_kind, 3))
            put("i_alloc_rob_id", pack(drive.alloc_rob, rob_w))
            put("i_alloc_pc", pack(drive.alloc_pc, 64))
        put("i_ld_issue_valid", pack(drive.ld_valid, 1))
        if any(drive.ld_valid):
            put("i_ld_issue_lq_idx", pack(drive.ld_lq_idx, cfg.lq_idx_w))
            put("i_ld_issue_rob_id", pack(drive.ld_rob, rob_w))
            put("i_ld_issue_base", pack(drive.ld_base, 64))
            put("i_ld_issue_imm", pack(drive.ld_imm, 12))
            put("i_ld_issue_size", pack(drive.ld_size, 2))
            put("i_ld_issue_ext", pack(drive.ld_ext, 2))
            put("i_ld_issue_dest", pack(drive.ld_dest, cfg.preg_w))
        put("i_sta_issue_valid", drive.sta_valid)
        if drive.sta_valid:
            put("i_sta_issue_sq_idx", drive.sta_sq_idx)
            put("i_sta_issue_rob_id", drive.sta_rob)
            put("i_sta_issue_base", drive.sta_base)
            put("i_sta_issue_imm", drive.sta_imm)
            put("i_sta_issue_size", drive.sta_size)
            put("i_sta_issue_amo_func", drive.sta_amo_func)
            put("i_sta_issue_dest", drive.sta_dest)
        put("i_std_issue_valid", drive.std_valid)
        if drive.std_valid:
            put("i_std_issue_sq_idx", drive.std_sq_idx)
            put("i_std_issue_rob_id", drive.std_rob)
            put("i_std_issue_data", drive.std_data)
        put("i_retire_valid", pack(drive.retire_valid, 1))
        if any(drive.retire_valid):
            put("i_retire_kind", pack(drive.retire_kind, 3))
            put("i_retire_rob_id", pack(drive.retire_rob, rob_w))
        put("i_flush_valid", drive.flush_valid)
        if drive.flush_valid:
            put("i_flush_rob_id", drive.flush_rob)
        put("i_rob_head_valid", drive.head_valid)
        put("i_rob_head_rob_id", drive.head_rob)
        put("i_tlb_resp_hit", pack(drive.tlb_hit, 1))
        put("i_tlb_resp_ppn", pack(drive.tlb_ppn, 44))
        put("i_tlb_resp_page_fault", pack(drive.tlb_page_fault, 1))
        put("i_tlb_resp_access_fault", pack(drive.tlb_access_fault, 1))
        if self.guest:
            put("i_tlb_resp_guest_fault", pack(drive.tlb_guest_fault, 1))
            put("i_tlb_resp_gpa", pack(drive.tlb_gpa, GPA_W))
            put("i_tlb_resp_gpa_implicit", pack(drive.tlb_gpa_implicit, 1))
        elif any(drive.tlb_guest_fault):
            raise MissingPorts("the DTLB answers a guest-page fault, but the block has no "
                               f"{', '.join(name for name in GUEST_PORTS if not hasattr(self.dut, name))}")
        put("i_tlb_refill", drive.tlb_refill)
        put("i_l2a_ready", drive.a_ready)
        put("i_l2b_valid", drive.b_valid)
        if drive.b_valid:
            put("i_l2b_opcode", drive.b_opcode)
            put("i_l2b_addr", drive.b_addr)
        put("i_l2c_ready", drive.c_ready)
        put("i_l2d_valid", drive.d_valid)
        if drive.d_valid:
            put("i_l2d_opcode", drive.d_opcode)
            put("i_l2d_param", drive.d_param)
            put("i_l2d_source", drive.d_source)
            put("i_l2d_beat", drive.d_beat)
            put("i_l2d_data", drive.d_data)

    def sample_post(self):
        get = self._get
        cfg = self.cfg
        post = Post(4, cfg.tlb_ports)
        post.alloc_lq_idx = unpack(get("o_alloc_lq_idx"), 4, cfg.lq_idx_w)
        post.alloc_sq_idx = unpack(get("o_alloc_sq_idx"), 4, cfg.sq_idx_w)
        post.tlb_valid = unpack(get("o_tlb_req_valid"), cfg.tlb_ports, 1)
        if any(post.tlb_valid):
            post.tlb_vpn = unpack(get("o_tlb_req_vpn"), cfg.tlb_ports, 52)
            post.tlb_store = unpack(get("o_tlb_req_store"), cfg.tlb_ports, 1)
        post.a_valid = get("o_l2a_valid")
        if post.a_valid:
            post.a_opcode = get("o_l2a_opcode")
            post.a_addr = get("o_l2a_addr")
            post.a_source = get("o_l2a_source")
        post.b_ready = get("o_l2b_ready")
        post.c_valid = get("o_l2c_valid")
        if post.c_valid:
            post.c_opcode = get("o_l2c_opcode")
            post.c_addr = get("o_l2c_addr")
            post.c_source = get("o_l2c_source")
            post.c_beat = get("o_l2c_beat")
            post.c_data = get("o_l2c_data")
        post.e_valid = get("o_l2e_valid")
        if post.e_valid:
            post.e_addr = get("o_l2e_addr")
            post.e_source = get("o_l2e_source")
        # Read with the settled outputs, because the specification does not
        # say that the announcement comes from a flop
        post.perform_valid = get("o_seq_perform_valid")
        if post.perform_valid:
            post.perform_rob = get("o_seq_perform_rob_id")
        return post

    def sample_reset_outputs(self):
        return {name: self._get(name) for name in self.outputs_in_reset}
