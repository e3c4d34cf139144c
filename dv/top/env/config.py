from dataclasses import dataclass, replace


@dataclass(frozen=True)
class BuildConfig:
    """Sizes of one build, as the interface specification lists them."""

    name: str
    load_pipes: int
    lq_entries: int
    sq_entries: int
    l1d_ways: int
    mshrs: int
    wb_buffers: int = 2
    csb_entries: int = 8
    rob_id_w: int = 9
    preg_w: int = 8

    @property
    def lq_idx_w(self):
        return (self.lq_entries - 1).bit_length()

    @property
    def sq_idx_w(self):
        return (self.sq_entries - 1).bit_length()

    @property
    def tlb_ports(self):
        return self.load_pipes + 1

    @property
    def l2_source_w(self):
        return max((self.mshrs - 1).bit_length(), (self.wb_buffers - 1).bit_length())

    @property
    def rob_ids(self):
        return 1 << self.rob_id_w

    @property
    def rob_entries(self):
        return 1 << (self.rob_id_w - 1)


BUILDS = {
    "large": BuildConfig("large", load_pipes=2, lq_entries=64, sq_entries=48, l1d_ways=8, mshrs=16),
    "small": BuildConfig("small", load_pipes=1, lq_entries=16, sq_entries=12, l1d_ways=4, mshrs=4),
}

# Encodings of the package
LOAD, STA, STD, LR, SC, AMO, FENCE = 0, 1, 2, 3, 4, 5, 6
AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU = range(9)
EXT_ZERO, EXT_SIGN, EXT_NANBOX = 0, 1, 2
A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE = 0, 1, 2
B_PROBE_INVALIDATE, B_PROBE_SHARED = 0, 1
C_WRITEBACK, C_PROBE_ACK, C_PROBE_ACK_DATA = 0, 1, 2
D_GRANT_DATA, D_GRANT, D_WB_ACK = 0, 1, 2
GRANT_SHARED, GRANT_EXCLUSIVE = 0, 1
CAUSE_LOAD_MISALIGNED = 4
CAUSE_LOAD_ACCESS = 5
CAUSE_STORE_MISALIGNED = 6
CAUSE_STORE_ACCESS = 7
CAUSE_LOAD_PAGE = 13
CAUSE_STORE_PAGE = 15
CAUSE_LOAD_GUEST_PAGE = 21
CAUSE_STORE_GUEST_PAGE = 23

LINE_BYTES = 64
PAGE_BYTES = 4096
PA_W = 56
GPA_W = 50
HTVAL_W = 48
MASK64 = (1 << 64) - 1


@dataclass
class Knobs:
    """Rates, delays and limits of the core stub, the DTLB model and the L2 model.

    Rates are probabilities per cycle (or per micro-op where stated), and
    ``(low, high)`` pairs are inclusive ranges of cycles drawn uniformly.
    """

    # Allocation
    alloc_rate: float = 0.9           # a group is sent in a cycle
    alloc_width: int = 4              # micro-ops in a group, at most
    rob_window: int = 240             # live ROB ids, at most (the ROB holds 256)
    rob_gap: tuple = (0, 1)           # unused ROB ids before each op (other micro-ops)
    alloc_in_flush_rate: float = 0.5  # a group is also sent in a flush cycle, and dropped
    store_split_rate: float = 0.5     # a full group ends with an STA whose STD starts the next group

    # Issue
    issue_rate: float = 0.9           # a port with a candidate issues, per port and cycle
    oldest_first_rate: float = 0.5    # the oldest candidate is chosen rather than a random one
    load_oldest_first_rate: float = None  # the same for the load ports alone, None for oldest_first_rate
    issue_delay: tuple = (1, 6)       # allocation to operands ready, per load or STA
    std_delay: tuple = (1, 10)        # allocation to data ready, per STD
    sta_delay: tuple = None           # allocation to address ready, per STA, None for issue_delay
    issue_in_flush_rate: float = 0.3  # micro-ops that the flush removes may still issue in its cycle

    # Retire and flushes
    retire_rate: float = 0.8          # the ROB retires in a cycle
    retire_width: int = 4
    order_flush_delay: tuple = (0, 2) # request seen to flush sent
    flush_rate: float = 0.0           # partial flush at a random live id, per cycle
    interrupt_rate: float = 0.0       # flush from the ROB head, or after an AMO or SC that announced its write
    wrong_path_rate: float = 0.0      # a mispredicted path is sent, per op boundary
    wrong_path_ops: tuple = (1, 6)
    wrong_path_resolve: tuple = (4, 40)

    # DTLB
    tlb_miss_rate: float = 0.0        # a lookup of an installed page finds it evicted
    tlb_walk: tuple = (3, 20)         # miss answer to refill pulse
    tlb_protect: int = 24             # cycles a refilled page stays installed
    tlb_spurious_refill_rate: float = 0.0
    tlb_fault_bits: str = "ranked"    # "ranked": one fault bit; "all": every fault of the page, which the LSU ranks

    # L2
    l2_latency: tuple = (8, 30)       # request taken to first D beat
    l2_wback_latency: tuple = (2, 12) # last Writeback beat to WbAck
    l2_beat_gap_rate: float = 0.3     # an idle cycle between the two GrantData beats
    l2_second_beat_hold: int = 0      # idle cycles always held before a GrantData's second beat
    l2a_ready_rate: float = 1.0
    l2c_ready_rate: float = 1.0
    l2_exclusive_rate: float = 0.5    # a ReadShared is granted Exclusive

    # Second agent behind the L2. Off by default, so that tests written before
    # probes keep their stimulus.
    probe_rate: float = 0.0           # the agent starts an access to a line, per cycle
    probe_write_share: float = 0.6    # the access writes the line rather than reads it
    probe_held_share: float = 0.7     # the line is one the directory lists in the L1
    probe_force_rate: float = 0.2     # a probe is sent although the directory needs none
    probe_after_reset_rate: float = 0.0  # a probe waits on B in the first cycle after reset
    probe_wait_limit: int = 64        # cycles with C ready that a probe may wait for o_l2b_ready
    probe_answer_limit: int = 1000    # probe accepted to the last beat of its answer
    compack_limit: int = None         # last beat of a grant to its CompAck, None for the build's bound

    # Limits
    watchdog: int = 5000              # cycles without a retire or a completion
    max_cycles: int = 400_000

    def but(self, **changes):
        return replace(self, **changes)
