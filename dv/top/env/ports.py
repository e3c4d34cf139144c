class Obs:
    """Outputs of the block in one cycle that come from flops, sampled before the inputs change."""

    __slots__ = (
        "ld_ready", "wake_valid", "wake_dest", "cancel", "data_valid", "data_dest", "data",
        "cmpl_valid", "cmpl_rob", "cmpl_exc", "cmpl_cause", "cmpl_tval", "cmpl_htval",
        "sta_ready", "std_ready", "sta_cmpl_valid", "sta_cmpl_rob", "sta_cmpl_exc",
        "sta_cmpl_cause", "sta_cmpl_tval", "sta_cmpl_htval", "std_cmpl_valid", "std_cmpl_rob",
        "seq_cmpl_valid", "seq_cmpl_rob", "seq_cmpl_exc", "seq_cmpl_cause", "seq_cmpl_tval",
        "seq_cmpl_htval", "order_valid", "order_rob", "lq_free", "sq_free", "lq_hold",
    )

    def __init__(self, pipes):
        for name in self.__slots__:
            setattr(self, name, 0)
        for name in ("ld_ready", "wake_valid", "wake_dest", "cancel", "data_valid", "data_dest",
                     "data", "cmpl_valid", "cmpl_rob", "cmpl_exc", "cmpl_cause", "cmpl_tval", "cmpl_htval"):
            setattr(self, name, [0] * pipes)


class Post:
    """Outputs sampled after the inputs of the cycle are applied."""

    __slots__ = (
        "alloc_lq_idx", "alloc_sq_idx", "tlb_valid", "tlb_vpn", "tlb_store",
        "a_valid", "a_opcode", "a_addr", "a_source", "b_ready",
        "c_valid", "c_opcode", "c_addr", "c_source", "c_beat", "c_data",
        "e_valid", "e_addr", "e_source", "perform_valid", "perform_rob",
    )

    def __init__(self, lanes, ports):
        for name in self.__slots__:
            setattr(self, name, 0)
        self.alloc_lq_idx = [0] * lanes
        self.alloc_sq_idx = [0] * lanes
        self.tlb_valid = [0] * ports
        self.tlb_vpn = [0] * ports
        self.tlb_store = [0] * ports


class Drive:
    """Inputs of the block for one cycle. Lists are per lane, pipe or DTLB port."""

    def __init__(self, pipes, ports, lanes=4):
        self.rst_n = 1
        self.alloc_valid = [0] * lanes
        self.alloc_kind = [0] * lanes
        self.alloc_rob = [0] * lanes
        self.alloc_pc = [0] * lanes
        self.ld_valid = [0] * pipes
        self.ld_lq_idx = [0] * pipes
        self.ld_rob = [0] * pipes
        self.ld_base = [0] * pipes
        self.ld_imm = [0] * pipes
        self.ld_size = [0] * pipes
        self.ld_ext = [0] * pipes
        self.ld_dest = [0] * pipes
        self.sta_valid = 0
        self.sta_sq_idx = 0
        self.sta_rob = 0
        self.sta_base = 0
        self.sta_imm = 0
        self.sta_size = 0
        self.sta_amo_func = 0
        self.sta_dest = 0
        self.std_valid = 0
        self.std_sq_idx = 0
        self.std_rob = 0
        self.std_data = 0
        self.retire_valid = [0] * lanes
        self.retire_kind = [0] * lanes
        self.retire_rob = [0] * lanes
        self.flush_valid = 0
        self.flush_rob = 0
        self.head_valid = 0
        self.head_rob = 0
        self.tlb_hit = [0] * ports
        self.tlb_ppn = [0] * ports
        self.tlb_page_fault = [0] * ports
        self.tlb_access_fault = [0] * ports
        self.tlb_guest_fault = [0] * ports
        self.tlb_gpa = [0] * ports
        self.tlb_gpa_implicit = [0] * ports
        self.tlb_refill = 0
        self.a_ready = 0
        self.b_valid = 0
        self.b_opcode = 0
        self.b_addr = 0
        self.c_ready = 0
        self.d_valid = 0
        self.d_opcode = 0
        self.d_param = 0
        self.d_source = 0
        self.d_beat = 0
        self.d_data = 0
