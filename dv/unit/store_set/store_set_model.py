"""Cycle model of the store-set predictor at its ports."""

LOAD, STA, STD, LR, SC, AMO, FENCE = range(7)
ALLOC_LANES = 4
SSIT_ENTRIES = 1024
SSIT_IDX_W = 10
SSID_W = 6
ROW_SLOTS = 4


def ssit_index(pc):
    """PC[10:1] xor PC[20:11], the hash of the package."""
    return ((pc >> 1) ^ (pc >> 11)) & (SSIT_ENTRIES - 1)


def ssit_row(index):
    return index // ROW_SLOTS


def idle_inputs():
    """Inputs of a cycle in which nothing happens. Pointers are absolute SQ
    and LQ positions here and are packed into {wrap, index} by the harness."""
    return {
        "alloc_kind": [LOAD] * ALLOC_LANES,
        "alloc_pc": [0] * ALLOC_LANES,
        "lq_alloc_valid": [0] * ALLOC_LANES,
        "lq_alloc_pos": [0] * ALLOC_LANES,
        "sq_alloc_valid": [0] * ALLOC_LANES,
        "sq_alloc_pos": [0] * ALLOC_LANES,
        "flush_valid": 0,
        "sq_head_pos": 0,
        "sq_tail_pos": 0,
        "train_valid": 0,
        "train_load_ssit_idx": 0,
        "train_store_ssit_idx": 0,
    }


class StoreSetModel:
    """The predictor's rules, cycle by cycle. SQ and LQ positions are absolute
    allocation counts, so age is integer order."""

    def __init__(self, clear_period_w):
        self.clear_period = 1 << clear_period_w
        self.ids = {}
        self.reset()

    # RESET
    def reset(self):
        """Reset clears the valid bits, the LFST, every group in flight and
        training. The ids stay in the RAM but mean nothing without a valid bit."""
        self.valid = set()
        self.lfst = {}
        self.cycle = 0
        self.pending = None  # group allocated in the previous cycle
        self.presented = None  # predictions and links on the outputs now
        self.train = None
        self.flush_before = False
        self.dropped_trains = 0
        self.trains = 0
        self.merges = []
        self.bypasses = 0

    # OUTPUTS OF THE CURRENT CYCLE
    def block(self):
        if self.train is None:
            return False
        return 1 <= self.cycle - self.train["start"] <= self.train["length"]

    def lane_uses(self, inputs, lane):
        kind = inputs["alloc_kind"][lane]
        load = inputs["lq_alloc_valid"][lane] and kind == LOAD
        store = inputs["sq_alloc_valid"][lane] and kind == STA
        return load, store

    def outputs(self, inputs):
        hold = []
        for lane in range(ALLOC_LANES):
            load, _ = self.lane_uses(inputs, lane)
            hold.append(int(load and ssit_index(inputs["alloc_pc"][lane]) in self.valid))
        out = {"alloc_hold": hold, "alloc_block": int(self.block())}
        presented = self.presented or {}
        out["ld_pred"] = presented.get("ld_pred", [None] * ALLOC_LANES)
        out["st_link"] = presented.get("st_link", [None] * ALLOC_LANES)
        return out

    # ADVANCE ONE CLOCK
    def step(self, inputs):
        assert not (self.block() and (any(inputs["lq_alloc_valid"]) or
                                      any(inputs["sq_alloc_valid"]))), \
            "stimulus allocated while training blocks allocation"
        valid_now = set(self.valid)

        # Group allocated in the previous cycle: LFST read and write in lane
        # order, unless this cycle flushes.
        lfst_writes = {}
        presented = None
        if self.pending is not None and not inputs["flush_valid"]:
            presented = {"ld_pred": [None] * ALLOC_LANES, "st_link": [None] * ALLOC_LANES}
            view = dict(self.lfst)
            for lane, (kind, ssid, lq_pos, sq_pos) in enumerate(self.pending):
                if kind is None:
                    continue
                prev = view.get(ssid)
                if ssid in lfst_writes:
                    self.bypasses += 1
                if kind == LOAD:
                    presented["ld_pred"][lane] = (lq_pos, prev)
                else:
                    presented["st_link"][lane] = (sq_pos, prev)
                    view[ssid] = sq_pos
                    lfst_writes[ssid] = sq_pos

        # This cycle's group, looked up with the valid bits and ids of now.
        group = None
        if any(inputs["lq_alloc_valid"]) or any(inputs["sq_alloc_valid"]):
            group = []
            for lane in range(ALLOC_LANES):
                load, store = self.lane_uses(inputs, lane)
                index = ssit_index(inputs["alloc_pc"][lane])
                if (load or store) and index in self.valid:
                    group.append((LOAD if load else STA, self.ids[index],
                                  inputs["lq_alloc_pos"][lane], inputs["sq_alloc_pos"][lane]))
                else:
                    group.append((None, None, None, None))

        # LFST: stores that left the SQ, stores removed by last cycle's flush,
        # then this cycle's writes.
        head = inputs["sq_head_pos"]
        tail = inputs["sq_tail_pos"]
        for ssid in list(self.lfst):
            pos = self.lfst[ssid]
            if pos < head or (self.flush_before and pos >= tail):
                del self.lfst[ssid]
        self.lfst.update(lfst_writes)

        # Training: accepted only while no training runs, merged two cycles
        # after the request with the valid bits of that cycle.
        merge = None
        if self.train is not None and self.cycle - self.train["start"] == 2:
            merge = self.train
        if inputs["train_valid"]:
            if self.block():
                self.dropped_trains += 1
            else:
                load_idx = inputs["train_load_ssit_idx"]
                store_idx = inputs["train_store_ssit_idx"]
                length = 2 if ssit_row(load_idx) == ssit_row(store_idx) else 3
                self.train = {"start": self.cycle, "length": length,
                              "load": load_idx, "store": store_idx}
                self.trains += 1
        if self.cycle % self.clear_period == self.clear_period - 1:
            self.valid = set()
        if merge is not None:
            load_idx, store_idx = merge["load"], merge["store"]
            known = [i for i in (load_idx, store_idx) if i in valid_now]
            if len(known) == 2:
                ssid = min(self.ids[load_idx], self.ids[store_idx])
            elif known:
                ssid = self.ids[known[0]]
            else:
                ssid = store_idx & ((1 << SSID_W) - 1)
            self.ids[load_idx] = ssid
            self.ids[store_idx] = ssid
            self.valid |= {load_idx, store_idx}
            self.merges.append((load_idx, store_idx, ssid))

        self.pending = group
        self.presented = presented
        self.flush_before = bool(inputs["flush_valid"])
        self.cycle += 1
