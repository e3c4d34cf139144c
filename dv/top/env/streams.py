import math

from .config import AMO_MAXU, EXT_NANBOX, EXT_SIGN, LINE_BYTES, MASK64, PAGE_BYTES
from .model import MemOp, PageMap

SWEEP_BASE = 0x4000_0000


class AddressPool:
    """The lines a random stream draws its addresses from, with their page map.

    `lines` are virtual line addresses (byte address of the line start).
    `fault_lines` sit on pages that fault and are drawn at the stream's fault
    rate only.
    """

    def __init__(self, lines, pages=None, fault_lines=()):
        self.lines = list(lines)
        self.pages = pages or PageMap()
        self.fault_lines = list(fault_lines)

    @classmethod
    def small(cls, rng, lines=8, sets=None, pages=3, base=0x8000_0000, remap=False, synonym=False,
              faults=False):
        """A few lines spread over `pages` pages and `sets` L1 sets (half as many sets as lines by default).

        Lines that share a page offset on different pages land in one L1 set
        with different tags, and they match a load's page offset while
        differing in page number, so more lines than ways on one set cause
        evictions. With `remap` the pages get a seeded, non-identity physical
        page, with `synonym` another virtual page maps to the physical page
        of the first, and with `faults` one page faults and one gives an
        access fault.
        """
        steps = (0, 1, 7) if pages == 3 else range(pages)
        vpns = [base // PAGE_BYTES + k for k in steps]
        offsets = rng.sample(range(0, PAGE_BYTES, LINE_BYTES), sets or max(2, lines // 2))
        pairs = [(vpn, offset) for offset in offsets for vpn in vpns]
        rng.shuffle(pairs)
        chosen = [vpn * PAGE_BYTES + offset for vpn, offset in pairs[:lines]]
        mapping = {}
        if remap:
            for vpn in vpns:
                mapping[vpn] = 0x9_0000 + rng.randrange(0, 1 << 16)
        pages = PageMap(mapping)
        if synonym:
            alias = max(vpns) + 3
            pages.mapping[alias] = pages.ppn(vpns[0])
            chosen.append(alias * PAGE_BYTES + chosen[0] % PAGE_BYTES)
        fault_lines = []
        if faults:
            page_fault, access_fault = max(vpns) + 1, max(vpns) + 2
            pages.page_faults.add(page_fault)
            pages.access_faults.add(access_fault)
            fault_lines = [page_fault * PAGE_BYTES + offsets[0], access_fault * PAGE_BYTES + offsets[0]]
        return cls(sorted(set(chosen)), pages, fault_lines)

    def sets(self):
        return sorted({(line % PAGE_BYTES) // LINE_BYTES for line in self.lines})


def random_value(rng):
    kind = rng.random()
    if kind < 0.15:
        return rng.choice((0, MASK64, 0x80, 0x8000, 0x8000_0000, 1 << 63))
    return rng.getrandbits(64)


def random_address(rng, pool, size, misalign_rate=0.0, fault_rate=0.0):
    if pool.fault_lines and rng.random() < fault_rate:
        line = rng.choice(pool.fault_lines)
    else:
        line = rng.choice(pool.lines)
    nbytes = 1 << size
    # Half of the accesses fall in the first 16 bytes, so partial overlaps are common
    span = 16 if rng.random() < 0.5 else LINE_BYTES
    offset = rng.randrange(0, span, nbytes)
    if nbytes > 1 and rng.random() < misalign_rate:
        offset = rng.randrange(0, LINE_BYTES - nbytes + 1)
        if offset % nbytes == 0:
            offset += 1
    return line + offset


def random_mix(rng, count, pool, load_rate=0.6, size_weights=(1, 1, 1, 1), misalign_rate=0.0,
               fault_rate=0.0, dep_rate=0.1, data_dep_rate=0.05, pc_base=0x1000):
    """Loads and stores over `pool` with every size, extension and alignment.

    A load's base depends on an earlier load with `dep_rate`, and a store's
    data with `data_dep_rate`. Neither depends on an operation that can
    fault, because its value is not architectural.
    """
    ops = []
    producers = []
    for i in range(count):
        size = rng.choices(range(4), weights=size_weights)[0]
        addr = random_address(rng, pool, size, misalign_rate, fault_rate)
        imm = rng.randrange(-2048, 2048)
        dep = None
        if producers and rng.random() < dep_rate:
            dep = rng.choice(producers[-8:])
        pc = pc_base + 4 * (i % 64)
        if rng.random() < load_rate:
            op = MemOp("load", addr, size, ext=rng.randrange(0, EXT_NANBOX + 1), imm=imm, dep=dep, pc=pc)
            if addr % op.nbytes == 0 and not pool.pages.fault(addr // PAGE_BYTES):
                producers.append(i)
        else:
            op = MemOp("store", addr, size, data=random_value(rng), imm=imm, dep=dep, pc=pc)
            if producers and rng.random() < data_dep_rate:
                op.data_dep = rng.choice(producers[-8:])
        ops.append(op)
    return ops


def readback(pool, pc=0x8000):
    """Doubleword loads over every line of the pool, to read back the final values."""
    return [MemOp("load", line + offset, 3, pc=pc)
            for line in pool.lines for offset in range(0, LINE_BYTES, 8)]


def sweep(pool, ways, base=SWEEP_BASE, pc=0x9000):
    """Loads to 2 x `ways` untouched lines on every set of the pool.

    Consecutive misses to one set take every way, so each dirty line of the
    pool leaves the L1 as a Writeback.
    """
    ops = []
    for set_index in pool.sets():
        for k in range(2 * ways):
            addr = base + k * PAGE_BYTES + set_index * LINE_BYTES
            ops.append(MemOp("load", addr, 3, pc=pc))
    return ops


def wrong_path(rng, count, pool):
    """A short mispredicted path: loads and stores over the pool, never retired."""
    return random_mix(rng, count, pool, dep_rate=0.0, data_dep_rate=0.0, pc_base=0xF000)


def _producer_chain(ops, rng, load_lines, depth, pc):
    """`depth` loads to warm lines, each based on the one before, as a pointer walk. Returns the last index."""
    last = None
    for k in range(depth):
        ops.append(MemOp("load", rng.choice(load_lines) + 8 * rng.randrange(8), 3, dep=last, pc=pc + 4 * k))
        last = len(ops) - 1
    return last


def aliasing_loop(rng, iterations, load_lines, store_lines, pairs=2, address_depth=1, data_depth=0,
                  spare_loads=1, pc_base=0x3000):
    """A loop whose every store is read back by one load of the same iteration.

    Each iteration walks a short pointer chain over `load_lines`, then
    sends `pairs` pairs of a store to a new doubleword of `store_lines` and
    a word or doubleword load inside it, then `spare_loads` loads that
    meet no store. A store's address waits for the chain when
    `address_depth` is non-zero and its data waits for a chain of
    `data_depth` loads, so the aliasing load is ready before its store. PCs
    repeat every iteration and dependences stay inside one, so iterations
    can be cut into separate programs.
    """
    slots = [line + 8 * k for line in store_lines for k in range(8)]
    ops = []
    cursor = rng.randrange(len(slots))
    for _ in range(iterations):
        address_dep = _producer_chain(ops, rng, load_lines, address_depth, pc_base)
        data_dep = _producer_chain(ops, rng, load_lines, data_depth, pc_base + 0x40)
        for k in range(pairs):
            cursor = (cursor + 1 + rng.randrange(7)) % len(slots)
            address = slots[cursor]
            pc = pc_base + 0x80 + 8 * k
            ops.append(MemOp("store", address, 3, data=rng.getrandbits(64), dep=address_dep,
                             data_dep=data_dep, pc=pc))
            size = rng.choice((2, 3))
            ops.append(MemOp("load", address + rng.randrange(0, 8, 1 << size), size, ext=1, pc=pc + 4))
        for k in range(spare_loads):
            ops.append(MemOp("load", rng.choice(load_lines) + 8 * rng.randrange(8), 3, pc=pc_base + 0xC0 + 4 * k))
    return ops


def alternating_store_loop(rng, iterations, load_lines, array_lines, late_depth=2, first=0, pc_base=0x5000):
    """A loop that stores a[i] and loads a[i-1], with the address of every second store late.

    The store of each iteration has one PC, so all of them fall in one
    store set, and the load of iteration i reads the store of iteration
    i-1. The stores of even iterations take their address from a chain of
    `late_depth` loads, so they resolve after the next, early store.
    `first` is the iteration number the program starts at, to continue a
    loop in a second program.
    """
    slots = [line + 8 * k for line in array_lines for k in range(8)]
    ops = []
    for i in range(first, first + iterations):
        late = i % 2 == 0
        dep = _producer_chain(ops, rng, load_lines, late_depth if late else 0, pc_base)
        if not late:
            ops.append(MemOp("load", rng.choice(load_lines) + 8 * rng.randrange(8), 3, pc=pc_base))
        ops.append(MemOp("store", slots[i % len(slots)], 3, data=rng.getrandbits(64), dep=dep,
                         pc=pc_base + 0x40))
        ops.append(MemOp("load", slots[(i - 1) % len(slots)], 3, pc=pc_base + 0x44))
    return ops


def random_atomic(rng, lines, fault_lines=(), misalign_rate=0.0, fault_rate=0.0, kinds=("lr", "sc", "amo", "fence")):
    """One FENCE, LR, SC or AMO of word or doubleword size on one of `lines`."""
    kind = rng.choice(kinds)
    if kind == "fence":
        return MemOp("fence", 0, 3)
    size = rng.choice((2, 3))
    if fault_lines and rng.random() < fault_rate:
        line = rng.choice(fault_lines)
    else:
        line = rng.choice(lines)
    offset = rng.randrange(0, LINE_BYTES, 1 << size)
    if rng.random() < misalign_rate:
        offset = rng.randrange(1, LINE_BYTES - (1 << size) + 1)
        offset += offset % (1 << size) == 0
    return MemOp(kind, line + offset, size, ext=EXT_SIGN, data=random_value(rng), imm=rng.randrange(-2048, 2048),
                 func=rng.randrange(AMO_MAXU + 1))


def with_atomics(rng, ops, lines, rate=0.04, pair_share=0.7, fault_lines=(), misalign_rate=0.0, fault_rate=0.0):
    """Insert FENCE, LR, SC and AMO operations on `lines` into a program at `rate` per operation.

    An LR is followed after up to eight operations by an SC to its line with
    `pair_share`, so that most SCs can succeed. Dependences of the program
    are renumbered, and nothing depends on an inserted operation.
    """
    out = []
    moved = {}
    pending_sc = []
    for index, op in enumerate(ops):
        for due in [entry for entry in pending_sc if entry[0] <= index]:
            pending_sc.remove(due)
            out.append(due[1])
        if rng.random() < rate:
            atomic = random_atomic(rng, lines, fault_lines, misalign_rate, fault_rate)
            out.append(atomic)
            if atomic.kind == "lr" and rng.random() < pair_share:
                sc = MemOp("sc", atomic.addr, atomic.size, ext=EXT_SIGN, data=random_value(rng),
                           imm=rng.randrange(-2048, 2048))
                pending_sc.append((index + rng.randint(0, 8), sc))
        moved[index] = len(out)
        out.append(op)
    out.extend(sc for _, sc in pending_sc)
    for op in out:
        if op.dep is not None:
            op.dep = moved[op.dep]
        if op.data_dep is not None:
            op.data_dep = moved[op.data_dep]
    return out


def static_pair_loop(rng, count, body_ops, load_lines, store_lines, alias_share=0.2, load_share=2 / 3,
                     distance=8, recent_stores=None, pc_base=0x2000):
    """`count` operations of a loop of `body_ops` operations whose aliasing pairs are fixed by PC.

    The body is drawn once. `load_share` of its positions (rounded) are
    loads, and `alias_share` of those (rounded up) read a word or doubleword
    of a store at most `distance` positions before them in the body, or,
    with `recent_stores`, of one of the last `recent_stores` stores before
    them in the body.
    Every other load reads a random doubleword of `load_lines`. Stores take
    the doublewords of `store_lines` in one shuffled order, one after the
    other, so the addresses move on each iteration and a load meets no store
    but its own pair. No operation depends on another.
    """
    load_count = round(load_share * body_ops)
    kinds = ["load"] * load_count + ["store"] * (body_ops - load_count)
    rng.shuffle(kinds)
    body = [[kind, None, 3, 0] for kind in kinds]
    stores = [k for k, slot in enumerate(body) if slot[0] == "store"]
    loads = [k for k, slot in enumerate(body) if slot[0] == "load"]

    def partners(k):
        if recent_stores:
            return [s for s in stores if s < k][-recent_stores:]
        return [s for s in stores if k - distance <= s < k]

    candidates = [k for k in loads if partners(k)]
    wanted = math.ceil(alias_share * len(loads))
    if wanted > len(candidates):
        raise ValueError(f"a body of {body_ops} operations has {len(candidates)} loads near a store, "
                         f"{wanted} needed")
    for k in rng.sample(candidates, wanted):
        size = rng.choice((2, 3))
        body[k][1:] = [rng.choice(partners(k)), size, rng.randrange(0, 8, 1 << size)]

    slots = [line + 8 * k for line in store_lines for k in range(8)]
    rng.shuffle(slots)
    if len(stores) >= len(slots):
        raise ValueError(f"{len(stores)} stores in the body, {len(slots)} doublewords to move over")

    ops = []
    placed = {}
    written = 0
    for i in range(count):
        position = i % body_ops
        kind, partner, size, offset = body[position]
        pc = pc_base + 4 * position
        if kind == "store":
            op = MemOp("store", slots[written % len(slots)], 3, data=rng.getrandbits(64), pc=pc)
            placed[position] = op
            written += 1
        elif partner is not None:
            op = MemOp("load", placed[partner].addr + offset, size, ext=EXT_SIGN, pc=pc)
        else:
            op = MemOp("load", rng.choice(load_lines) + 8 * rng.randrange(8), 3, pc=pc)
        ops.append(op)
    return ops
