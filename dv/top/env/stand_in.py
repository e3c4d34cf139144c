from .config import (
    CAUSE_LOAD_ACCESS, CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_PAGE, CAUSE_STORE_ACCESS,
    CAUSE_STORE_MISALIGNED, CAUSE_STORE_PAGE, LINE_BYTES, LOAD, MASK64, STA, STD,
)
from .model import extend, fill_line
from .ports import Obs, Post


def older(a, b, width):
    """ROB id a is older than b, by the wrap-bit rule of the interface."""
    half = 1 << (width - 1)
    wrap_a, wrap_b = a & half, b & half
    index_a, index_b = a & (half - 1), b & (half - 1)
    return index_a < index_b if wrap_a == wrap_b else index_a > index_b


class StandInLsu:
    """A behavioural block with the ports and timing of mfl_lsu, for the environment's own tests.

    It has no L1: committed stores are written straight into the L2 model's
    memory and loads read it. Loads and stores follow the interface rules
    (wakeup at E3, data at E4, STA completion at S0 plus 4, sleeping loads,
    replays that claim the pipe a cycle ahead, the ordering-flush request
    and partial flushes). `bug` plants one deliberate fault so that the
    tests can show the scoreboard catches it.
    """

    def __init__(self, cfg, l2, bug=None):
        self.cfg = cfg
        self.l2 = l2
        self.bug = bug
        self.w = cfg.rob_id_w
        self.reset()

    def reset(self):
        cfg = self.cfg
        self.cycle = 0
        self.in_reset = False
        self.lq = [None] * cfg.lq_entries
        self.lq_head = self.lq_tail = self.lq_count = 0
        self.sq = [None] * cfg.sq_entries
        self.sq_head = self.sq_tail = self.sq_count = 0
        self.passes = []          # load passes: dict with pipe, entry, e0
        self.sta_passes = []
        self.std_done = None
        self.order = None
        self.claims = [None] * cfg.load_pipes
        self.sta_claim = None
        self.lq_free_r = cfg.lq_entries
        self.sq_free_r = cfg.sq_entries
        self.drive = None
        self.refill_seen = False

    # PORT SIDE
    def outputs(self):
        cfg = self.cfg
        obs = Obs(cfg.load_pipes)
        if self.in_reset:
            return obs
        c = self.cycle
        obs.lq_free = self.lq_free_r
        obs.sq_free = self.sq_free_r
        obs.ld_ready = [0 if claim is not None else 1 for claim in self.claims]
        obs.sta_ready = 0 if self.sta_claim is not None else 1
        obs.std_ready = 1
        for record in self.passes:
            stage = c - record["e0"] + (1 if self.bug == "late_wakeup" else 0)
            pipe = record["pipe"]
            entry = record["entry"]
            if stage == 3:
                obs.wake_valid[pipe] = 1
                obs.wake_dest[pipe] = entry["dest"]
                obs.cancel[pipe] = int(record["outcome"] != "done")
            elif stage == 4 and record["outcome"] in ("done", "fault"):
                obs.cmpl_valid[pipe] = 1
                obs.cmpl_rob[pipe] = entry["rob"]
                if record["outcome"] == "done":
                    obs.data_valid[pipe] = 1
                    obs.data_dest[pipe] = entry["dest"]
                    obs.data[pipe] = record["value"]
                else:
                    obs.cmpl_exc[pipe] = 1
                    obs.cmpl_cause[pipe] = record["cause"]
                    obs.cmpl_tval[pipe] = entry["va"]
        for record in self.sta_passes:
            if c - record["s0"] == 4 and record["outcome"] in ("done", "fault"):
                entry = record["entry"]
                obs.sta_cmpl_valid = 1
                obs.sta_cmpl_rob = entry["sta_rob"]
                if record["outcome"] == "fault":
                    obs.sta_cmpl_exc = 1
                    obs.sta_cmpl_cause = record["cause"]
                    obs.sta_cmpl_tval = entry["va"]
        if self.std_done is not None:
            obs.std_cmpl_valid = 1
            obs.std_cmpl_rob = self.std_done
        if self.order is not None and self.bug != "drop_violation":
            obs.order_valid = 1
            obs.order_rob = self.order["rob"]
        return obs

    def post(self, drive):
        cfg = self.cfg
        post = Post(4, cfg.tlb_ports)
        if self.in_reset or not drive.rst_n:
            return post
        lq_tail, sq_tail = self.lq_tail, self.sq_tail
        last_sq = (self.sq_tail - 1) % cfg.sq_entries
        for lane in range(4):
            if not drive.alloc_valid[lane]:
                continue
            kind = drive.alloc_kind[lane]
            if kind == LOAD:
                post.alloc_lq_idx[lane] = lq_tail
                lq_tail = (lq_tail + 1) % cfg.lq_entries
            elif kind == STA:
                post.alloc_sq_idx[lane] = sq_tail
                last_sq = sq_tail
                sq_tail = (sq_tail + 1) % cfg.sq_entries
            else:
                post.alloc_sq_idx[lane] = last_sq
        c = self.cycle
        for record in self.passes:
            if c - record["e0"] == 1 and record["entry"]["pa"] is None:
                post.tlb_valid[record["pipe"]] = 1
                post.tlb_vpn[record["pipe"]] = record["entry"]["va"] >> 12
        for record in self.sta_passes:
            if c - record["s0"] == 1:
                port = cfg.tlb_ports - 1
                post.tlb_valid[port] = 1
                post.tlb_vpn[port] = record["entry"]["va"] >> 12
                post.tlb_store[port] = 1
        return post

    def clock(self, drive):
        if not drive.rst_n:
            self.reset()
            return
        self.drive = drive
        c = self.cycle
        cfg = self.cfg

        # Refill seen from the cycle of a miss answer
        if drive.tlb_refill:
            for entry in self._sleeping("tlb"):
                entry["wait"] = None
            for entry in self._sq_entries():
                if entry["wait"] == "tlb":
                    entry["wait"] = None

        # Retire before flush
        for lane in range(4):
            if drive.retire_valid[lane]:
                self._retire(drive.retire_kind[lane], drive.retire_rob[lane])
        flush = drive.flush_rob if drive.flush_valid else None
        if flush is not None:
            self._flush(flush)
        else:
            self._allocate(drive)

        self._stage_loads(c, drive, flush)
        self._stage_stores(c, drive, flush)
        self._issue(c, drive, flush)
        self._drain()
        self._pick_replays(c)

        self.lq_free_r = cfg.lq_entries - self.lq_count
        self.sq_free_r = cfg.sq_entries - self.sq_count
        self.cycle += 1

    # QUEUES
    def _removed(self, rob, flush):
        return flush is not None and not older(rob, flush, self.w)

    def _retire(self, kind, rob):
        if kind == LOAD:
            entry = self.lq[self.lq_head]
            assert entry is not None and entry["rob"] == rob, "retire does not match the LQ head"
            self.lq[self.lq_head] = None
            self.lq_head = (self.lq_head + 1) % self.cfg.lq_entries
            self.lq_count -= 1
            return
        for entry in self.sq:
            if entry is None:
                continue
            if kind == STA and entry["sta_rob"] == rob and not entry["committed"]:
                entry["sta_retired"] = True
            if kind == STD and entry["std_rob"] == rob and not entry["committed"]:
                entry["std_retired"] = True
            entry["committed"] = entry["sta_retired"] and entry["std_retired"]

    def _flush(self, flush):
        cfg = self.cfg
        while self.lq_count and self._removed(self.lq[(self.lq_tail - 1) % cfg.lq_entries]["rob"], flush):
            self.lq_tail = (self.lq_tail - 1) % cfg.lq_entries
            self.lq[self.lq_tail]["gone"] = True
            self.lq[self.lq_tail] = None
            self.lq_count -= 1
        while self.sq_count:
            entry = self.sq[(self.sq_tail - 1) % cfg.sq_entries]
            if entry["committed"] or not self._removed(entry["sta_rob"], flush):
                break
            self.sq_tail = (self.sq_tail - 1) % cfg.sq_entries
            entry["gone"] = True
            self.sq[self.sq_tail] = None
            self.sq_count -= 1
        self.passes = [r for r in self.passes if not r["entry"].get("gone")]
        self.sta_passes = [r for r in self.sta_passes if not r["entry"].get("gone")]
        self.claims = [None if claim is not None and claim.get("gone") else claim for claim in self.claims]
        if self.sta_claim is not None and self.sta_claim.get("gone"):
            self.sta_claim = None
        if self.std_done is not None and self._removed(self.std_done, flush):
            self.std_done = None
        if self.order is not None and not older(self.order["rob"], flush, self.w):
            self.order = None

    def _allocate(self, drive):
        cfg = self.cfg
        for lane in range(4):
            if not drive.alloc_valid[lane]:
                continue
            kind = drive.alloc_kind[lane]
            rob = drive.alloc_rob[lane]
            if kind == LOAD:
                assert self.lq_count < cfg.lq_entries
                self.lq[self.lq_tail] = {"rob": rob, "dest": None, "va": None, "pa": None, "size": 0,
                                         "executed": False, "wait": None, "source": None,
                                         "state": "idle"}
                self.lq_tail = (self.lq_tail + 1) % cfg.lq_entries
                self.lq_count += 1
            elif kind == STA:
                assert self.sq_count < cfg.sq_entries
                self.sq[self.sq_tail] = {"sta_rob": rob, "std_rob": None, "va": None, "pa": None, "size": 0,
                                         "written": None, "fault": False, "data": None, "wait": None,
                                         "state": "idle", "sta_retired": False, "std_retired": False,
                                         "committed": False}
                self.sq_tail = (self.sq_tail + 1) % cfg.sq_entries
                self.sq_count += 1
            elif kind == STD:
                self.sq[(self.sq_tail - 1) % cfg.sq_entries]["std_rob"] = rob

    def _sq_entries(self):
        for k in range(self.sq_count):
            yield self.sq[(self.sq_head + k) % self.cfg.sq_entries]

    def _lq_entries(self):
        for k in range(self.lq_count):
            yield self.lq[(self.lq_head + k) % self.cfg.lq_entries]

    def _sleeping(self, reason):
        return [e for e in self._lq_entries() if e["wait"] is not None and e["wait"][0] == reason]

    def _sleep(self, record, wait):
        record["outcome"] = "sleep"
        record["entry"]["state"] = "sleep"
        record["entry"]["wait"] = wait

    # ISSUE
    def _issue(self, c, drive, flush):
        cfg = self.cfg
        for pipe in range(cfg.load_pipes):
            if self.claims[pipe] is not None:
                entry = self.claims[pipe]
                self.claims[pipe] = None
                if not entry.get("gone"):
                    self.passes.append({"pipe": pipe, "entry": entry, "e0": c, "outcome": None})
                continue
            if not drive.ld_valid[pipe] or self._removed(drive.ld_rob[pipe], flush):
                continue
            entry = self.lq[drive.ld_lq_idx[pipe]]
            assert entry is not None and entry["rob"] == drive.ld_rob[pipe], "issue of an unallocated load"
            size = drive.ld_size[pipe]
            imm = drive.ld_imm[pipe] - (1 << 12 if drive.ld_imm[pipe] >> 11 else 0)
            entry.update(dest=drive.ld_dest[pipe], va=(drive.ld_base[pipe] + imm) & MASK64, size=size,
                         ext=drive.ld_ext[pipe], state="inflight")
            self.passes.append({"pipe": pipe, "entry": entry, "e0": c, "outcome": None})
        if self.sta_claim is not None:
            entry = self.sta_claim
            self.sta_claim = None
            self.sta_passes.append({"entry": entry, "s0": c, "outcome": None})
        elif drive.sta_valid and not self._removed(drive.sta_rob, flush):
            entry = self.sq[drive.sta_sq_idx]
            assert entry is not None and entry["sta_rob"] == drive.sta_rob, "issue of an unallocated STA"
            imm = drive.sta_imm - (1 << 12 if drive.sta_imm >> 11 else 0)
            entry.update(va=(drive.sta_base + imm) & MASK64, size=drive.sta_size)
            self.sta_passes.append({"entry": entry, "s0": c, "outcome": None})
        self.std_done = None
        if drive.std_valid and not self._removed(drive.std_rob, flush):
            entry = self.sq[drive.std_sq_idx]
            assert entry is not None and entry["std_rob"] == drive.std_rob, "issue of an unallocated STD"
            entry["data"] = drive.std_data
            self.std_done = drive.std_rob
            for load in self._sleeping("std"):
                if load["wait"][1] is entry:
                    load["wait"] = None

    # LOAD PIPE
    def _stage_loads(self, c, drive, flush):
        keep = []
        for record in self.passes:
            stage = c - record["e0"]
            entry = record["entry"]
            if stage == 2:
                self._load_e2(c, drive, record)
            if stage < 4:
                keep.append(record)
            elif record["outcome"] != "sleep":
                entry["state"] = "done"
        self.passes = keep

    def _load_e2(self, c, drive, record):
        entry = record["entry"]
        pipe = record["pipe"]
        va, size = entry["va"], entry["size"]
        if va % (1 << size):
            record.update(outcome="fault", cause=CAUSE_LOAD_MISALIGNED)
            return
        if entry["pa"] is None:
            if drive.tlb_page_fault[pipe]:
                record.update(outcome="fault", cause=CAUSE_LOAD_PAGE)
                return
            if drive.tlb_access_fault[pipe]:
                record.update(outcome="fault", cause=CAUSE_LOAD_ACCESS)
                return
            if not drive.tlb_hit[pipe]:
                self._sleep(record, None if drive.tlb_refill else ("tlb", None))
                return
            entry["pa"] = (drive.tlb_ppn[pipe] << 12) | (va & 0xFFF)
        pa = entry["pa"]
        nbytes = 1 << size

        # Youngest older store whose address was written before this load's E1
        match = None
        for store in self._sq_entries():
            if store["written"] is None or store["written"] > c - 1 or store["fault"]:
                continue
            if not store["committed"] and not older(store["sta_rob"], entry["rob"], self.w):
                continue
            spa, sbytes = store["pa"], 1 << store["size"]
            if spa < pa + nbytes and pa < spa + sbytes:
                match = store
        value = None
        if match is not None and self.bug != "no_forward":
            spa, sbytes = match["pa"], 1 << match["size"]
            if not (spa <= pa and pa + nbytes <= spa + sbytes):
                self._sleep(record, ("drain", match))
                return
            if match["data"] is None:
                self._sleep(record, ("std", match))
                return
            shift = 8 * (pa - spa)
            value = (match["data"] >> shift) & ((1 << (8 * nbytes)) - 1)
        if value is None:
            value = 0
            for i in range(nbytes):
                value |= self._read_byte(pa + i) << (8 * i)
        entry.update(executed=True, e1=c - 1, source=match)
        record.update(outcome="done", value=extend(value, size, entry["ext"]))

    def _read_byte(self, pa):
        line = pa // LINE_BYTES
        data = self.l2.memory.get(line)
        if data is None:
            data = fill_line(self.l2.seed, line)
        return data[pa % LINE_BYTES]

    # STORE PIPE
    def _stage_stores(self, c, drive, flush):
        port = self.cfg.tlb_ports - 1
        keep = []
        for record in self.sta_passes:
            stage = c - record["s0"]
            entry = record["entry"]
            if stage == 2:
                va, size = entry["va"], entry["size"]
                if va % (1 << size):
                    record.update(outcome="fault", cause=CAUSE_STORE_MISALIGNED)
                elif drive.tlb_page_fault[port]:
                    record.update(outcome="fault", cause=CAUSE_STORE_PAGE)
                elif drive.tlb_access_fault[port]:
                    record.update(outcome="fault", cause=CAUSE_STORE_ACCESS)
                elif not drive.tlb_hit[port]:
                    record["outcome"] = "sleep"
                    entry["state"] = "sleep"
                    entry["wait"] = None if drive.tlb_refill else "tlb"
                else:
                    entry["pa"] = (drive.tlb_ppn[port] << 12) | (va & 0xFFF)
                    entry["written"] = c
                    record["outcome"] = "done"
                if record["outcome"] == "fault":
                    entry["fault"] = True
            elif stage == 3 and record["outcome"] == "done":
                self._violation_search(entry, flush)
            if stage < 4:
                keep.append(record)
        self.sta_passes = keep

    def _violation_search(self, store, flush):
        spa, sbytes = store["pa"], 1 << store["size"]
        for load in self._lq_entries():
            if not older(store["sta_rob"], load["rob"], self.w) or not load["executed"]:
                continue
            if load["e1"] >= store["written"]:
                continue
            source = load["source"]
            if source is not None and not source.get("gone") and older(store["sta_rob"], source["sta_rob"], self.w):
                continue
            pa, nbytes = load["pa"], 1 << load["size"]
            if spa < pa + nbytes and pa < spa + sbytes:
                if self.order is None or older(load["rob"], self.order["rob"], self.w):
                    self.order = load
                return

    def _drain(self):
        if not self.sq_count:
            return
        entry = self.sq[self.sq_head]
        if not entry["committed"]:
            return
        pa, nbytes = entry["pa"], 1 << entry["size"]
        for i in range(nbytes):
            line = (pa + i) // LINE_BYTES
            data = self.l2.memory.get(line)
            if data is None:
                data = self.l2.memory[line] = bytearray(fill_line(self.l2.seed, line))
            data[(pa + i) % LINE_BYTES] = (entry["data"] >> (8 * i)) & 0xFF
            self.l2.written.add(line)
        entry["gone"] = True
        self.sq[self.sq_head] = None
        self.sq_head = (self.sq_head + 1) % self.cfg.sq_entries
        self.sq_count -= 1
        for load in self._sleeping("drain"):
            if load["wait"][1] is entry:
                load["wait"] = None

    # REPLAY
    def _pick_replays(self, c):
        busy = {id(r["entry"]) for r in self.passes}
        busy.update(id(claim) for claim in self.claims if claim is not None)
        for pipe in range(self.cfg.load_pipes):
            if self.claims[pipe] is not None:
                continue
            for entry in self._lq_entries():
                if entry["state"] == "sleep" and entry["wait"] is None and id(entry) not in busy:
                    self.claims[pipe] = entry
                    entry["state"] = "inflight"
                    busy.add(id(entry))
                    break
        if self.sta_claim is None:
            for entry in self._sq_entries():
                if entry["state"] == "sleep" and entry["wait"] is None:
                    self.sta_claim = entry
                    entry["state"] = "inflight"
                    break


class StandInPort:
    """Connects the environment to a StandInLsu in place of the simulator."""

    def __init__(self, lsu):
        self.lsu = lsu
        self.drive = None

    def start_clock(self):
        pass

    async def edge(self):
        if self.drive is not None:
            self.lsu.clock(self.drive)

    async def settle(self):
        pass

    async def release_reset(self, drive):
        pass

    def sample_obs(self):
        return self.lsu.outputs()

    def apply(self, drive):
        self.drive = drive

    def sample_post(self):
        return self.lsu.post(self.drive)

    def sample_reset_outputs(self):
        # The stand-in gates its outputs with i_rst_n, as the interface asks.
        if not self.drive.rst_n:
            return {}
        obs = self.lsu.outputs()
        return {"o_lq_free": obs.lq_free, "o_ld_issue_ready": int(any(obs.ld_ready))}
