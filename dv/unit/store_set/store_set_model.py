"""Cycle model of the store-set predictor at its ports."""

LOAD, STA, STD, LR, SC, AMO, FENCE = range(7)
ALLOC_LANES = 4
SSIT_ENTRIES = 1024
SSIT_IDX_W = 10
SSID_W = 6
ROW_SLOTS = 4
TRAIN_WAIT_LIMIT = 32  # cycles a training step waits for idle copies before it blocks allocation
NEAR_DEPTH = 4  # near misses that wait for training
NEAR_PORTS = 2  # near-miss request ports of the large build, one per load pipe


def ssit_index(pc):
    """PC[10:1] xor PC[20:11], the hash of the package."""
    return ((pc >> 1) ^ (pc >> 11)) & (SSIT_ENTRIES - 1)


def ssit_row(index):
    return index // ROW_SLOTS


def idle_inputs(near_ports=NEAR_PORTS):
    """Inputs of a cycle in which nothing happens. Pointers are absolute SQ
    and LQ positions here and are packed into {wrap, index} by the harness.
    A near miss on a port names its store by SQ slot, or by SSIT index when
    `near_left` is set (the store has left the SQ)."""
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
        "near_valid": [0] * near_ports,
        "near_load_ssit_idx": [0] * near_ports,
        "near_sq_slot": [0] * near_ports,
        "near_left": [0] * near_ports,
        "near_store_ssit_idx": [0] * near_ports,
    }


class StoreSetModel:
    """The predictor's rules, cycle by cycle. SQ and LQ positions are absolute
    allocation counts, so age is integer order."""

    def __init__(self, clear_period_w, sq_entries):
        self.clear_period = 1 << clear_period_w
        self.sq_entries = sq_entries
        self.ids = [{} for _ in range(ALLOC_LANES)]  # id per SSIT index, one table per RAM copy
        self.store_index = {}  # SSIT index of the last allocation per SQ slot, kept over reset
        self.reset()

    # RESET
    def reset(self):
        """Reset clears the valid bits, the LFST, every group in flight and
        training. The ids stay in the RAM but mean nothing without a valid bit."""
        self.valid = set()
        self.near = set()  # load indices with a near miss
        self.lfst = {}
        self.slots_written = set()  # SQ slots allocated since the reset
        self.cycle = 0
        self.pending = None  # group allocated in the previous cycle
        self.presented = None  # predictions and links on the outputs now
        self.train = None
        self.waiting = None  # request buffered behind the training
        self.near_queue = []  # near misses waiting to train, (load index, store index)
        self.flush_before = False
        self.dropped_trains = 0
        self.dropped_near = 0
        self.blocked_cycles = 0
        self.pair_lookups = 0
        self.rot = 0  # lane l reads copy (l + rot) mod 4
        self.trains = 0
        self.merges = []
        self.bypasses = 0
        self.near_predictions = 0
        self.near_trains = 0
        self.near_left_queued = 0
        self.near_same_cycle = 0

    # OUTPUTS OF THE CURRENT CYCLE
    def block(self):
        """Allocation is blocked while a read or write step has waited its limit,
        and for a near miss's training only while a request is buffered."""
        train = self.train
        if train is None or train["phase"] not in ("read", "write"):
            return False
        if train["near"] and self.waiting is None:
            return False
        return self.cycle - train["start"] - 1 >= TRAIN_WAIT_LIMIT

    def in_pair(self, index):
        """From its merge cycle until its last write, a training answers
        lookups of its two indices with the merged id."""
        train = self.train
        return (train is not None and train["phase"] in ("merge", "write")
                and index in (train["load"], train["store"]))

    def known(self, index):
        return index in self.valid or self.in_pair(index)

    def near_only(self, index):
        """A load index with a near miss and no set is held on the youngest older SQ entry."""
        return index in self.near and not self.known(index)

    def lane_uses(self, inputs, lane):
        kind = inputs["alloc_kind"][lane]
        load = inputs["lq_alloc_valid"][lane] and kind == LOAD
        store = inputs["sq_alloc_valid"][lane] and kind == STA
        return load, store

    def outputs(self, inputs):
        hold = []
        for lane in range(ALLOC_LANES):
            load, _ = self.lane_uses(inputs, lane)
            index = ssit_index(inputs["alloc_pc"][lane])
            hold.append(int(load and (self.known(index) or self.near_only(index))))
        out = {"alloc_hold": hold, "alloc_block": int(self.block())}
        # The SSIT index of the store at the SQ head, from its allocation. A
        # slot written only by the junk allocations of a reset is not checked.
        head_slot = inputs["sq_head_pos"] % self.sq_entries
        out["head_ssit_idx"] = self.store_index[head_slot] if head_slot in self.slots_written else None
        presented = self.presented or {}
        out["ld_pred"] = presented.get("ld_pred", [None] * ALLOC_LANES)
        out["st_link"] = presented.get("st_link", [None] * ALLOC_LANES)
        return out

    # ADVANCE ONE CLOCK
    def step(self, inputs):
        if self.block():
            self.blocked_cycles += 1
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
                if ssid == "near":
                    pass
                elif isinstance(ssid, dict):
                    ssid = ssid["ssid"]
                    self.pair_lookups += 1
                prev = view.get(ssid)
                if ssid != "near" and ssid in lfst_writes:
                    self.bypasses += 1
                if kind == LOAD and ssid == "near":
                    presented["ld_pred"][lane] = (lq_pos, sq_pos - 1, 1)
                    self.near_predictions += 1
                elif kind == LOAD:
                    presented["ld_pred"][lane] = (lq_pos, prev, 0)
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
                if (load or store) and self.known(index):
                    # The merged id is taken in the next cycle, once the merge has run
                    copy = (lane + self.rot) % ALLOC_LANES
                    ssid = self.train if self.in_pair(index) else self.ids[copy][index]
                    group.append((LOAD if load else STA, ssid,
                                  inputs["lq_alloc_pos"][lane], inputs["sq_alloc_pos"][lane]))
                elif load and self.near_only(index):
                    group.append((LOAD, "near", inputs["lq_alloc_pos"][lane],
                                  inputs["sq_alloc_pos"][lane]))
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

        # Training. Reads and writes use only the copies whose lane allocates no
        # LOAD or STA in this cycle, lowest copy first.
        idle = [copy for copy in range(ALLOC_LANES)
                if not any(self.lane_uses(inputs, (copy - self.rot) % ALLOC_LANES))]
        done = None
        starting = self.train is None and (self.waiting is not None or inputs["train_valid"]
                                           or self.near_queue)
        train = self.train
        if train is not None:
            if train["phase"] == "read":
                free = list(idle)
                if train["load_need"] and free:
                    train["read_copy"] = free.pop(0)
                    train["load_need"] = False
                if train["store_need"] and free:
                    free.pop(0)
                    train["store_need"] = False
                if not train["load_need"] and not train["store_need"]:
                    train["phase"] = "merge"
            elif train["phase"] == "merge":
                load_idx, store_idx = train["load"], train["store"]
                ids = self.ids[train["read_copy"]]
                known = [i for i in (load_idx, store_idx) if i in valid_now]
                if len(known) == 2:
                    ssid = min(ids[load_idx], ids[store_idx])
                elif known:
                    ssid = ids[known[0]]
                else:
                    ssid = store_idx & ((1 << SSID_W) - 1)
                train["ssid"] = ssid
                train["write_load"] = set(range(ALLOC_LANES))
                train["write_store"] = set() if train["same_row"] else set(range(ALLOC_LANES))
                train["phase"] = "write"
            else:
                for copy in idle:
                    if copy in train["write_load"]:
                        train["write_load"].discard(copy)
                        self.ids[copy][train["load"]] = train["ssid"]
                        if train["same_row"]:
                            self.ids[copy][train["store"]] = train["ssid"]
                    elif copy in train["write_store"]:
                        train["write_store"].discard(copy)
                        self.ids[copy][train["store"]] = train["ssid"]
                if not train["write_load"] and not train["write_store"]:
                    done = train
                    self.train = None

        # The lowest copy still to be written goes under lane 3 next cycle.
        if self.train is not None and self.train["phase"] == "write":
            left = self.train["write_load"] | self.train["write_store"]
            if left:
                self.rot = (min(left) + 1) % ALLOC_LANES

        # Requests: one violation waits in the buffer while a pair trains, and
        # up to NEAR_DEPTH near misses in their queue. Others drop.
        direct = starting and self.waiting is None
        request = (inputs["train_valid"], inputs["train_load_ssit_idx"], inputs["train_store_ssit_idx"])
        near = direct and not request[0]
        if starting:
            if near:
                load_idx, store_idx = self.near_queue.pop(0)
            else:
                load_idx, store_idx = (request[1], request[2]) if direct else self.waiting
            self.waiting = None
            same_row = ssit_row(load_idx) == ssit_row(store_idx)
            self.train = {"start": self.cycle, "phase": "read", "load": load_idx, "store": store_idx,
                          "same_row": same_row, "load_need": True, "store_need": not same_row,
                          "near": near}
            self.trains += 1
            self.near_trains += near
        if request[0] and not direct:
            if self.waiting is None:
                self.waiting = (request[1], request[2])
            else:
                self.dropped_trains += 1
        # Near misses join their queue in port order, each while it has room.
        for port, valid in enumerate(inputs["near_valid"]):
            if not valid:
                continue
            if len(self.near_queue) < NEAR_DEPTH:
                if inputs["near_left"][port]:
                    store_idx = inputs["near_store_ssit_idx"][port]
                else:
                    store_idx = self.store_index[inputs["near_sq_slot"][port] % self.sq_entries]
                self.near_queue.append((inputs["near_load_ssit_idx"][port], store_idx))
                self.near_left_queued += inputs["near_left"][port]
                self.near_same_cycle += port > 0 and inputs["near_valid"][0]
            else:
                self.dropped_near += 1

        # Valid bits: the periodic clear, and a training's pair once its last
        # copy is written, which wins over the clear.
        if self.cycle % self.clear_period == self.clear_period - 1:
            self.valid = set()
            self.near = set()
        for port, valid in enumerate(inputs["near_valid"]):
            if valid:
                self.near.add(inputs["near_load_ssit_idx"][port])
        if inputs["train_valid"]:
            self.near.add(inputs["train_load_ssit_idx"])
        for lane in range(ALLOC_LANES):
            if inputs["sq_alloc_valid"][lane]:
                slot = inputs["sq_alloc_pos"][lane] % self.sq_entries
                self.store_index[slot] = ssit_index(inputs["alloc_pc"][lane])
                self.slots_written.add(slot)
        if done is not None:
            self.valid |= {done["load"], done["store"]}
            self.merges.append((done["load"], done["store"], done["ssid"]))

        self.pending = group
        self.presented = presented
        self.flush_before = bool(inputs["flush_valid"])
        self.cycle += 1
