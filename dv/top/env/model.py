from dataclasses import dataclass

from .config import (
    AMO, AMO_ADD, AMO_AND, AMO_MAX, AMO_MAXU, AMO_MIN, AMO_MINU, AMO_OR, AMO_SWAP, AMO_XOR,
    CAUSE_LOAD_ACCESS, CAUSE_LOAD_GUEST_PAGE, CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_PAGE, CAUSE_STORE_ACCESS,
    CAUSE_STORE_GUEST_PAGE, CAUSE_STORE_MISALIGNED, CAUSE_STORE_PAGE, EXT_NANBOX, EXT_SIGN, FENCE, GPA_W,
    HTVAL_W, LINE_BYTES, LOAD, LR, MASK64, PAGE_BYTES, SC, STA, STD,
)

# Micro-ops of each kind of operation, in allocation order
UOP_KINDS = {
    "load": (LOAD,),
    "store": (STA, STD),
    "lr": (LR,),
    "sc": (SC, STD),
    "amo": (AMO, STD),
    "fence": (FENCE,),
}


def splitmix64(x):
    x = (x + 0x9E3779B97F4A7C15) & MASK64
    x = ((x ^ (x >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    x = ((x ^ (x >> 27)) * 0x94D049BB133111EB) & MASK64
    return x ^ (x >> 31)


def fill_dword(seed, pa):
    """Default memory contents of the doubleword holding physical address `pa`."""
    return splitmix64((seed << 56) ^ (pa >> 3) ^ 0x5A5A_0000_0000_0000)


def fill_line(seed, line):
    """Default contents of a 64-byte line, `line` being PA >> 6."""
    out = bytearray()
    base = line << 6
    for offset in range(0, LINE_BYTES, 8):
        out += fill_dword(seed, base + offset).to_bytes(8, "little")
    return out


@dataclass
class MemOp:
    """One memory operation of a program, in program order.

    A load becomes one LOAD micro-op and a store an STA followed by its STD.
    An SC or AMO is its own micro-op followed by an STD with ``data`` as the
    operand, and an LR or FENCE is one micro-op. The issued base is
    ``addr - imm``. ``dep`` names an older load of the same program whose
    result the base depends on, so the load or STA waits for that load's
    wakeup. ``data_dep`` does the same for a store's data, which is then that
    load's value instead of ``data``.
    """

    kind: str                 # "load", "store", "lr", "sc", "amo" or "fence"
    addr: int                 # virtual address
    size: int                 # 0 byte, 1 half, 2 word, 3 double
    ext: int = 0              # zero, sign or NaN-box (loads)
    data: int = 0             # store data, written from its low bytes
    imm: int = 0              # signed 12-bit offset
    dep: int = None
    data_dep: int = None
    pc: int = 0
    func: int = AMO_SWAP      # AMO function

    @property
    def is_load(self):
        return self.kind == "load"

    @property
    def is_store(self):
        return self.kind == "store"

    @property
    def is_atomic(self):
        return self.kind in ("lr", "sc", "amo")

    @property
    def is_barrier(self):
        return self.kind in ("lr", "sc", "amo", "fence")

    @property
    def writes(self):
        return self.kind in ("store", "sc", "amo")

    @property
    def uop_kinds(self):
        return UOP_KINDS[self.kind]

    @property
    def nbytes(self):
        return 1 << self.size

    @property
    def base(self):
        return (self.addr - self.imm) & MASK64


@dataclass
class Expect:
    """Architectural outcome of one operation, as the model predicts it."""

    cause: int = None         # exception cause, None when the operation completes normally
    tval: int = 0
    htval: int = 0            # guest physical address >> 2 of a guest-page fault, else 0
    pa: int = None
    value: int = None         # load result, extended
    data: int = None          # store data register, of which the store writes the low bytes
    older: tuple = ()         # per loaded byte, own stores to it older than the load
    reserved: bool = None     # SC: the reservation is set to its line
    written: bool = None      # SC or AMO: memory is written, with `data`


class PageMap:
    """Translation of the DTLB model: mapped pages, identity elsewhere, and fault pages.

    A guest-page fault page maps its VPN to the GPA that the DTLB reports,
    with `implicit` set when the fault is on a VS-stage page-table read: the
    GPA is then that entry's full address, and otherwise the faulting page's
    address with bits 11:0 zero. A page in several fault sets reports a page
    fault first, then a guest-page fault, then an access fault.
    """

    def __init__(self, mapping=None, page_faults=(), access_faults=(), guest_faults=None):
        self.mapping = dict(mapping or {})
        self.page_faults = set(page_faults)
        self.access_faults = set(access_faults)
        self.guest_faults = dict(guest_faults or {})    # vpn -> (gpa, implicit)

    def faults(self, vpn):
        """Every fault of the page, highest priority first."""
        found = []
        if vpn in self.page_faults:
            found.append("page")
        if vpn in self.guest_faults:
            found.append("guest")
        if vpn in self.access_faults:
            found.append("access")
        return found

    def fault(self, vpn):
        found = self.faults(vpn)
        return found[0] if found else None

    def guest_fault(self, vpn, gpa, implicit=False):
        """Make `vpn` take a guest-page fault at `gpa` (a page address, or a PTE address if `implicit`)."""
        mask = (1 << GPA_W) - 1
        if not implicit and gpa % PAGE_BYTES:
            raise ValueError(f"the GPA {gpa:#x} of an accessed page has bits 11:0 set")
        if implicit and gpa % 8:
            raise ValueError(f"the page-table entry address {gpa:#x} is not doubleword aligned")
        self.guest_faults[vpn] = (gpa & mask, implicit)

    def htval(self, va):
        """The htval value of a guest-page fault at `va`: bits 49:2 of the faulting guest physical address."""
        gpa, implicit = self.guest_faults[va // PAGE_BYTES]
        address = gpa if implicit else gpa | (va % PAGE_BYTES)
        return (address >> 2) & ((1 << HTVAL_W) - 1)

    def ppn(self, vpn):
        return self.mapping.get(vpn, vpn)

    def translate(self, va):
        return (self.ppn(va // PAGE_BYTES) * PAGE_BYTES) | (va % PAGE_BYTES)


def extend(raw, size, ext):
    bits = 8 << size
    if bits == 64:
        return raw
    if ext == EXT_SIGN and raw >> (bits - 1):
        return raw | (MASK64 ^ ((1 << bits) - 1))
    if ext == EXT_NANBOX:
        return raw | (MASK64 ^ ((1 << bits) - 1))
    return raw


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def amo_result(func, old, operand, size):
    """The value an AMO writes, on the low 32 or 64 bits of `old` and `operand`."""
    bits = 8 << size
    mask = (1 << bits) - 1
    a, b = old & mask, operand & mask
    if func == AMO_SWAP:
        return b
    if func == AMO_ADD:
        return (a + b) & mask
    if func == AMO_XOR:
        return a ^ b
    if func == AMO_AND:
        return a & b
    if func == AMO_OR:
        return a | b
    if func == AMO_MIN:
        return a if signed(a, bits) <= signed(b, bits) else b
    if func == AMO_MAX:
        return a if signed(a, bits) >= signed(b, bits) else b
    if func == AMO_MINU:
        return min(a, b)
    if func == AMO_MAXU:
        return max(a, b)
    raise ValueError(f"AMO function {func}")


class RefModel:
    """Program-order memory model of the block.

    Memory is a byte map over physical addresses, read through the default
    fill of `seed` where no store has written. Operations are applied in
    program order. An operation that faults has no effect, because the core
    takes the exception and skips it, and micro-ops removed by a flush are
    never applied, so the model sees only the operations that retire.

    The reservation is the line of the last LR, cleared by every SC. An SC
    succeeds when it is set to its line, unless the caller passes the outcome
    seen, because probes and evictions can clear the reservation at times the
    program does not fix.
    """

    def __init__(self, seed, pages=None):
        self.seed = seed
        self.pages = pages or PageMap()
        self.mem = {}
        self.stores_to = {}
        self.reservation = None

    def fork(self):
        other = RefModel(self.seed, self.pages)
        other.mem = dict(self.mem)
        other.stores_to = dict(self.stores_to)
        other.reservation = self.reservation
        return other

    def read_byte(self, pa):
        value = self.mem.get(pa)
        if value is None:
            value = (fill_dword(self.seed, pa) >> (8 * (pa & 7))) & 0xFF
        return value

    def read(self, pa, nbytes):
        return sum(self.read_byte(pa + i) << (8 * i) for i in range(nbytes))

    def cause(self, op):
        if op.kind == "fence":
            return None
        load_like = op.kind in ("load", "lr")
        if op.addr % op.nbytes:
            return CAUSE_LOAD_MISALIGNED if load_like else CAUSE_STORE_MISALIGNED
        fault = self.pages.fault(op.addr // PAGE_BYTES)
        if fault == "page":
            return CAUSE_LOAD_PAGE if load_like else CAUSE_STORE_PAGE
        if fault == "guest":
            return CAUSE_LOAD_GUEST_PAGE if load_like else CAUSE_STORE_GUEST_PAGE
        if fault == "access":
            return CAUSE_LOAD_ACCESS if load_like else CAUSE_STORE_ACCESS
        return None

    def _write(self, pa, nbytes, value):
        for i in range(nbytes):
            self.mem[pa + i] = (value >> (8 * i)) & 0xFF
            self.stores_to[pa + i] = self.stores_to.get(pa + i, 0) + 1

    def apply(self, op, data=None, sc_success=None):
        """Apply one operation and return its Expect.

        `data` overrides a store's data, and `sc_success` the outcome of an SC.
        """
        if op.kind == "fence":
            return Expect()
        cause = self.cause(op)
        value = (op.data if data is None else data) & MASK64
        if cause is not None:
            htval = self.pages.htval(op.addr) if cause in (CAUSE_LOAD_GUEST_PAGE, CAUSE_STORE_GUEST_PAGE) else 0
            return Expect(cause=cause, tval=op.addr, htval=htval, data=None if op.kind in ("load", "lr") else value)
        pa = self.pages.translate(op.addr)
        nbytes = op.nbytes
        older = tuple(self.stores_to.get(pa + i, 0) for i in range(nbytes))
        if op.kind == "load":
            return Expect(pa=pa, value=extend(self.read(pa, nbytes), op.size, op.ext), older=older)
        if op.kind == "store":
            self._write(pa, nbytes, value)
            return Expect(pa=pa, data=value)
        if op.kind == "lr":
            self.reservation = pa // LINE_BYTES
            return Expect(pa=pa, value=extend(self.read(pa, nbytes), op.size, EXT_SIGN), older=older)
        if op.kind == "sc":
            reserved = self.reservation == pa // LINE_BYTES
            self.reservation = None
            success = reserved if sc_success is None else sc_success
            written = value & ((1 << (8 * nbytes)) - 1)
            if success:
                self._write(pa, nbytes, written)
            return Expect(pa=pa, value=0 if success else 1, data=written, older=older, reserved=reserved,
                          written=success)
        old = self.read(pa, nbytes)
        new = amo_result(op.func, old, value, op.size)
        self._write(pa, nbytes, new)
        return Expect(pa=pa, value=extend(old, op.size, EXT_SIGN), data=new, older=older, written=True)

    def evaluate(self, ops, sc_outcomes=None):
        """Apply a program and return one Expect per operation.

        `sc_outcomes` maps the index of an SC to the outcome seen.
        """
        expects = []
        for index, op in enumerate(ops):
            data = None
            if op.is_store and op.data_dep is not None:
                data = expects[op.data_dep].value or 0
            success = sc_outcomes.get(index) if sc_outcomes else None
            expects.append(self.apply(op, data, success))
        return expects

    def line(self, line):
        base = line * LINE_BYTES
        return bytes(self.read_byte(base + i) for i in range(LINE_BYTES))

    def written_lines(self):
        return sorted({pa // LINE_BYTES for pa in self.mem})


def _operand(op, expects):
    if op.is_store and op.data_dep is not None:
        return expects[op.data_dep].value or 0
    return None


def evaluate_program(model, ops, every, sc_outcomes=None):
    """Apply a program to `model` and return the model's state before every `every`-th
    operation, and one Expect per operation."""
    outcomes = sc_outcomes or {}
    snapshots = []
    expects = []
    for index, op in enumerate(ops):
        if index % every == 0:
            snapshots.append(model.fork())
        expects.append(model.apply(op, _operand(op, expects), outcomes.get(index)))
    return snapshots, expects


def reevaluate(snapshots, ops, expects, every, start, sc_outcomes):
    """Recompute the Expects of a program from operation `start` on, in place.

    Used when an SC ends otherwise than the model assumed. The Expect objects
    are kept, because the core stub and the results hold them. Returns the
    model's state after the program.
    """
    chunk = start // every
    model = snapshots[chunk].fork()
    for index in range(chunk * every, len(ops)):
        if index % every == 0 and index > chunk * every:
            snapshots[index // every] = model.fork()
        op = ops[index]
        expect = model.apply(op, _operand(op, expects), sc_outcomes.get(index))
        if index >= start:
            vars(expects[index]).update(vars(expect))
    return model


def overlap(pa_a, size_a, pa_b, size_b):
    return pa_a < pa_b + (1 << size_b) and pa_b < pa_a + (1 << size_a)


def covers(pa_outer, size_outer, pa_inner, size_inner):
    return pa_outer <= pa_inner and pa_inner + (1 << size_inner) <= pa_outer + (1 << size_outer)


def store_dependences(ops, pages, window=None):
    """For each operation of a program, the index of the youngest older store to any of a load's bytes.

    Entries are None for stores, for loads that no older store reaches and
    for operations that fault. With `window` only stores at most that many
    operations older count. This is the store a perfect store-set
    prediction would name, and it comes from program order alone.
    """
    model = RefModel(0, pages)
    found = []
    stores = []
    for i, op in enumerate(ops):
        if model.cause(op) is not None or not (op.is_load or op.is_store):
            found.append(None)
            continue
        pa = pages.translate(op.addr)
        if op.is_store:
            stores.append((i, pa, op.size))
            found.append(None)
            continue
        match = None
        for index, store_pa, size in reversed(stores):
            if window is not None and i - index > window:
                break
            if overlap(store_pa, size, pa, op.size):
                match = index
                break
        found.append(match)
    return found
