import re
import shutil
import struct
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"
PROGRAMS = ("memcpy", "list_walk", "spill_loop", "extend_mix", "alias_loop")
ATOMIC_PROGRAMS = ("amo_counter", "lr_sc_lock")

CC = "riscv64-unknown-elf-gcc"
CFLAGS = [
    "-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany", "-static", "-nostdlib", "-O2",
    "-ffreestanding", "-fno-builtin", "-fno-strict-aliasing",
    "-fno-tree-loop-distribute-patterns", "-Wl,--no-warn-rwx-segments",
]
SPIKE_FLAGS = ["--isa=rv64gc", "-m0x80000000:0x1000000", "--log-commits"]

SIZE_B, SIZE_H, SIZE_W, SIZE_D = 0, 1, 2, 3
EXT_ZERO, EXT_SIGN, EXT_NANBOX = 0, 1, 2

MASK64 = (1 << 64) - 1


class TraceError(Exception):
    pass


KINDS = ("load", "store", "lr", "sc", "amo", "fence")
AMO_FUNCTIONS = {0: "add", 1: "swap", 4: "xor", 8: "or", 12: "and", 16: "min", 20: "max",
                 24: "minu", 28: "maxu"}
FUNCT5_LR, FUNCT5_SC = 2, 3


@dataclass(frozen=True)
class Access:
    """One decoded memory instruction."""
    store: bool
    size: int
    ext: int
    base: str            # register name, x2 or f10
    imm: int
    reg: str             # destination of a load or atomic, data source of a store
    length: int          # instruction bytes
    kind: str = ""       # one of KINDS, taken from `store` when empty
    function: str = None # AMO function
    source: str = None   # operand register of an SC or AMO

    def __post_init__(self):
        if not self.kind:
            object.__setattr__(self, "kind", "store" if self.store else "load")


@dataclass
class MemOp:
    """One memory operation in program order, with what the simulator saw.

    An LR, SC or AMO has its destination value in `value` (the old memory
    value, or 0 for a successful SC and 1 for a failed one) and the operand
    of an SC or AMO in `data`. A FENCE has no address.
    """
    index: int
    pc: int
    store: bool
    size: int
    ext: int
    base: int            # base register value
    imm: int
    addr: int
    data: int = 0        # store, SC or AMO: source register value, low bytes used
    value: int = None    # load or atomic: register value after the instruction
    base_producer: int = None   # index of the load or atomic that produced the base
    data_producer: int = None   # index of the load or atomic that produced the data
    text: str = ""
    kind: str = ""
    function: str = None        # AMO function

    def __post_init__(self):
        if not self.kind:
            self.kind = "store" if self.store else "load"


@dataclass
class Stream:
    name: str
    ops: list
    image: dict = field(default_factory=dict)   # initial bytes by address

    def count(self, kind):
        return sum(1 for op in self.ops if op.kind == kind)

    @property
    def loads(self):
        return self.count("load")

    @property
    def stores(self):
        return self.count("store")

    @property
    def atomics(self):
        return sum(1 for op in self.ops if op.kind in ("lr", "sc", "amo"))


# ELF IMAGE

def read_elf(path):
    """Loadable bytes of a little-endian ELF64 file, by virtual address."""
    blob = Path(path).read_bytes()
    if blob[:4] != b"\x7fELF" or blob[4] != 2 or blob[5] != 1:
        raise TraceError(f"{path}: not a little-endian ELF64 file")
    phoff, = struct.unpack_from("<Q", blob, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", blob, 0x36)
    image = {}
    for number in range(phnum):
        kind, _, offset, vaddr, _, filesz, memsz, _ = struct.unpack_from(
            "<IIQQQQQQ", blob, phoff + number * phentsize)
        if kind != 1:
            continue
        for position in range(memsz):
            image[vaddr + position] = blob[offset + position] if position < filesz else 0
    return image


# TRACE PARSING

COMMIT_LINE = re.compile(r"core +0: [0-3] 0x([0-9a-f]{16}) \(0x([0-9a-f]{4}|[0-9a-f]{8})\)((?: +\S+)*)")
REGISTER_TOKEN = re.compile(r"[xf]([0-9]|[12][0-9]|3[01])")
CSR_TOKEN = re.compile(r"c[0-9]+_[a-z0-9]+")
HEX_TOKEN = re.compile(r"0x[0-9a-f]+")
REGISTERS = {f"{bank}{number}" for bank in "xf" for number in range(32)}


def parse_trace(lines, image):
    """Register states and memory accesses from a Spike `--log-commits` log.

    Returns one state (pc, registers) for each committed instruction inside
    the program image, holding the registers before it ran, and beside it the
    (address, data) pairs that the log gives for that instruction; data is
    None for a read. Instructions outside the image (the boot code) only
    update the registers. Every line must be understood, or TraceError is
    raised.
    """
    registers = dict.fromkeys(REGISTERS, 0)
    states = []
    accesses = []
    for number, line in enumerate(lines, 1):
        line = line.rstrip("\n")
        match = COMMIT_LINE.fullmatch(line)
        if match is None:
            raise TraceError(f"line {number}: cannot parse {line!r}")
        pc = int(match.group(1), 16)
        tokens = match.group(3).split()
        writes = {}
        memory = []
        position = 0
        while position < len(tokens):
            token = tokens[position]
            value = tokens[position + 1] if position + 1 < len(tokens) else ""
            if not HEX_TOKEN.fullmatch(value):
                raise TraceError(f"line {number}: {token} without a value")
            if token == "mem":
                data = None
                position += 2
                if position < len(tokens) and HEX_TOKEN.fullmatch(tokens[position]):
                    data = int(tokens[position], 16)
                    position += 1
                memory.append((int(value, 16), data))
            elif REGISTER_TOKEN.fullmatch(token):
                writes[token] = int(value, 16) & MASK64
                position += 2
            elif CSR_TOKEN.fullmatch(token):
                position += 2
            else:
                raise TraceError(f"line {number}: unknown field {token!r}")
        if pc in image:
            states.append((pc, dict(registers)))
            accesses.append(memory)
        writes.pop("x0", None)
        registers.update(writes)
    if not states:
        raise TraceError("trace holds no instruction of the program")
    return states, accesses


# INSTRUCTION DECODE

def _sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


LOAD_FUNCT3 = {
    0: (SIZE_B, EXT_SIGN), 1: (SIZE_H, EXT_SIGN), 2: (SIZE_W, EXT_SIGN),
    3: (SIZE_D, EXT_ZERO), 4: (SIZE_B, EXT_ZERO), 5: (SIZE_H, EXT_ZERO),
    6: (SIZE_W, EXT_ZERO),
}
FP_FUNCT3 = {2: SIZE_W, 3: SIZE_D}


def decode(word):
    """Access for a load or store instruction word, None for anything else.

    `word` holds at least the low 16 bits, and 32 bits for a full-length
    instruction. A reserved encoding raises TraceError.
    """
    if word & 3 != 3:
        return _decode_compressed(word & 0xFFFF)
    word &= 0xFFFFFFFF
    opcode = word & 0x7F
    funct3 = (word >> 12) & 7
    rd = (word >> 7) & 31
    rs1 = (word >> 15) & 31
    rs2 = (word >> 20) & 31
    load_imm = _sext(word >> 20, 12)
    store_imm = _sext(((word >> 25) << 5) | ((word >> 7) & 31), 12)
    if opcode == 0x03:
        if funct3 not in LOAD_FUNCT3:
            raise TraceError(f"reserved load {word:#010x}")
        size, ext = LOAD_FUNCT3[funct3]
        return Access(False, size, ext, f"x{rs1}", load_imm, f"x{rd}", 4)
    if opcode == 0x23:
        if funct3 > 3:
            raise TraceError(f"reserved store {word:#010x}")
        return Access(True, funct3, EXT_ZERO, f"x{rs1}", store_imm, f"x{rs2}", 4)
    if opcode == 0x07:
        if funct3 not in FP_FUNCT3:
            raise TraceError(f"unsupported floating-point load {word:#010x}")
        return Access(False, FP_FUNCT3[funct3], EXT_NANBOX, f"x{rs1}", load_imm, f"f{rd}", 4)
    if opcode == 0x27:
        if funct3 not in FP_FUNCT3:
            raise TraceError(f"unsupported floating-point store {word:#010x}")
        return Access(True, FP_FUNCT3[funct3], EXT_ZERO, f"x{rs1}", store_imm, f"f{rs2}", 4)
    if opcode == 0x2F:
        return _decode_atomic(word, funct3, rd, rs1, rs2)
    if opcode == 0x0F and funct3 == 0:
        # FENCE, FENCE.TSO and PAUSE all take the full sets in the LSU
        return Access(False, SIZE_D, EXT_ZERO, None, 0, None, 4, kind="fence")
    return None


def _decode_atomic(word, funct3, rd, rs1, rs2):
    if funct3 not in (SIZE_W, SIZE_D):
        raise TraceError(f"reserved atomic width {word:#010x}")
    funct5 = word >> 27
    ext = EXT_SIGN if funct3 == SIZE_W else EXT_ZERO
    if funct5 == FUNCT5_LR:
        if rs2 != 0:
            raise TraceError(f"reserved LR with rs2 {rs2} {word:#010x}")
        return Access(False, funct3, ext, f"x{rs1}", 0, f"x{rd}", 4, kind="lr")
    if funct5 == FUNCT5_SC:
        return Access(False, funct3, ext, f"x{rs1}", 0, f"x{rd}", 4, kind="sc", source=f"x{rs2}")
    if funct5 not in AMO_FUNCTIONS:
        raise TraceError(f"reserved atomic function {funct5} {word:#010x}")
    return Access(False, funct3, ext, f"x{rs1}", 0, f"x{rd}", 4, kind="amo",
                  function=AMO_FUNCTIONS[funct5], source=f"x{rs2}")


def _decode_compressed(half):
    quadrant = half & 3
    funct3 = half >> 13
    bit = lambda position: (half >> position) & 1
    field_bits = lambda high, low: (half >> low) & ((1 << (high - low + 1)) - 1)
    if quadrant == 0:
        rd = f"{8 + field_bits(4, 2)}"
        rs1 = f"x{8 + field_bits(9, 7)}"
        word_offset = (bit(5) << 6) | (field_bits(12, 10) << 3) | (bit(6) << 2)
        double_offset = (field_bits(6, 5) << 6) | (field_bits(12, 10) << 3)
        table = {
            1: (False, SIZE_D, EXT_NANBOX, double_offset, "f"),
            2: (False, SIZE_W, EXT_SIGN, word_offset, "x"),
            3: (False, SIZE_D, EXT_ZERO, double_offset, "x"),
            5: (True, SIZE_D, EXT_ZERO, double_offset, "f"),
            6: (True, SIZE_W, EXT_ZERO, word_offset, "x"),
            7: (True, SIZE_D, EXT_ZERO, double_offset, "x"),
        }
        if funct3 == 4:
            raise TraceError(f"reserved compressed instruction {half:#06x}")
        if funct3 in table:
            store, size, ext, offset, bank = table[funct3]
            return Access(store, size, ext, rs1, offset, bank + rd, 2)
        return None
    if quadrant == 2:
        rd = field_bits(11, 7)
        rs2 = field_bits(6, 2)
        load_word = (field_bits(3, 2) << 6) | (bit(12) << 5) | (field_bits(6, 4) << 2)
        load_double = (field_bits(4, 2) << 6) | (bit(12) << 5) | (field_bits(6, 5) << 3)
        store_word = (field_bits(8, 7) << 6) | (field_bits(12, 9) << 2)
        store_double = (field_bits(9, 7) << 6) | (field_bits(12, 10) << 3)
        if funct3 == 1:
            return Access(False, SIZE_D, EXT_NANBOX, "x2", load_double, f"f{rd}", 2)
        if funct3 == 2:
            return Access(False, SIZE_W, EXT_SIGN, "x2", load_word, f"x{rd}", 2)
        if funct3 == 3:
            return Access(False, SIZE_D, EXT_ZERO, "x2", load_double, f"x{rd}", 2)
        if funct3 == 5:
            return Access(True, SIZE_D, EXT_ZERO, "x2", store_double, f"f{rs2}", 2)
        if funct3 == 6:
            return Access(True, SIZE_W, EXT_ZERO, "x2", store_word, f"x{rs2}", 2)
        if funct3 == 7:
            return Access(True, SIZE_D, EXT_ZERO, "x2", store_double, f"x{rs2}", 2)
    return None


# CONVERSION

MNEMONICS = {
    (False, SIZE_B, EXT_SIGN): "lb", (False, SIZE_B, EXT_ZERO): "lbu",
    (False, SIZE_H, EXT_SIGN): "lh", (False, SIZE_H, EXT_ZERO): "lhu",
    (False, SIZE_W, EXT_SIGN): "lw", (False, SIZE_W, EXT_ZERO): "lwu",
    (False, SIZE_D, EXT_ZERO): "ld", (False, SIZE_W, EXT_NANBOX): "flw",
    (False, SIZE_D, EXT_NANBOX): "fld",
    (True, SIZE_B, EXT_ZERO): "sb", (True, SIZE_H, EXT_ZERO): "sh",
    (True, SIZE_W, EXT_ZERO): "sw", (True, SIZE_D, EXT_ZERO): "sd",
}


def extend(raw, size, ext):
    """Register value of a load of `raw` (little-endian bytes already packed)."""
    bits = 8 << size
    raw &= (1 << bits) - 1
    if size == SIZE_D:
        return raw
    if ext == EXT_SIGN and raw >> (bits - 1):
        return (raw - (1 << bits)) & MASK64
    if ext == EXT_NANBOX:
        return raw | (MASK64 ^ ((1 << bits) - 1))
    return raw


def amo_result(function, old, operand, size):
    """Memory value an AMO of `function` writes, from the old value and the operand."""
    bits = 8 << size
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    signed = lambda value: _sext(value, bits)
    if function == "swap":
        return operand
    if function == "add":
        return (old + operand) & mask
    if function == "xor":
        return old ^ operand
    if function == "and":
        return old & operand
    if function == "or":
        return old | operand
    if function == "min":
        return operand if signed(operand) < signed(old) else old
    if function == "max":
        return operand if signed(operand) > signed(old) else old
    if function == "minu":
        return min(old, operand)
    if function == "maxu":
        return max(old, operand)
    raise TraceError(f"unknown AMO function {function}")


def _text(access):
    suffix = ".w" if access.size == SIZE_W else ".d"
    if access.kind == "fence":
        return "fence"
    if access.kind == "lr":
        return f"lr{suffix} {access.reg}, ({access.base})"
    if access.kind == "sc":
        return f"sc{suffix} {access.reg}, {access.source}, ({access.base})"
    if access.kind == "amo":
        return f"amo{access.function}{suffix} {access.reg}, {access.source}, ({access.base})"
    return f"{MNEMONICS[access.store, access.size, access.ext]} {access.reg}, {access.imm}({access.base})"


def _fetch(image, pc):
    try:
        low = image[pc] | (image[pc + 1] << 8)
        if low & 3 != 3:
            return low
        return low | (image[pc + 2] << 16) | (image[pc + 3] << 24)
    except KeyError:
        raise TraceError(f"pc {pc:#x} is outside the program image") from None


def _forget_written(producer, before, after, keep=None):
    # A register that changed is no longer a load's value. One rewritten with
    # the same value is not seen, which only makes a dependence hint stale.
    if after is None:
        return
    for register, value in after.items():
        if register != keep and before.get(register) != value:
            producer.pop(register, None)


def _check_logged(op, logged, width):
    # A failed SC touches no memory, every other access at least once
    mask = (1 << (8 * width)) - 1
    expected_count = 0 if op.kind == "sc" and op.value else 1
    if len(logged) < expected_count or (expected_count == 0 and logged):
        raise TraceError(f"pc {op.pc:#x}: {op.text} logged {len(logged)} memory accesses")
    for addr, data in logged:
        if addr != op.addr:
            raise TraceError(f"pc {op.pc:#x}: {op.text} decoded at {op.addr:#x}, logged at {addr:#x}")
        if op.kind in ("store", "sc") and data is not None and data & mask != op.data & mask:
            raise TraceError(f"pc {op.pc:#x}: {op.text} stores {op.data & mask:#x}, logged {data:#x}")


def convert(name, image, states, accesses=None):
    """Memory operations of one traced run, checked against the program image.

    The loaded value of every load and atomic comes from the trace. The
    memory image, updated by the traced stores, SCs and AMOs, must give the
    same value, or the trace and the decode disagree and TraceError is
    raised. An SC may succeed only on the address of the last LR since the
    previous SC. Where `accesses` gives the simulator's own memory accesses
    per state, each one must match the decoded address, and each store's data.
    """
    memory = dict(image)
    ops = []
    producer = {}
    reserved = None

    def read(pc, addr, width):
        try:
            return sum(memory[addr + offset] << (8 * offset) for offset in range(width))
        except KeyError:
            raise TraceError(f"pc {pc:#x}: access to {addr:#x} outside the image "
                             "and never stored") from None

    def write(addr, width, value):
        for offset in range(width):
            memory[addr + offset] = (value >> (8 * offset)) & 0xFF

    def result(op, access, after, expected):
        # The destination value, checked against the image where it is kept
        if access.reg == "x0":
            return expected
        value = after[access.reg]
        if value != expected:
            raise TraceError(f"pc {op.pc:#x}: {op.text} gave {value:#x} at {op.addr:#x}, "
                             f"the image gives {expected:#x}")
        producer[access.reg] = op.index
        return value

    for position, (pc, before) in enumerate(states):
        access = decode(_fetch(image, pc))
        after = states[position + 1][1] if position + 1 < len(states) else None

        if access is None:
            _forget_written(producer, before, after)
            continue

        if after is None:
            raise TraceError(f"trace ends at {_text(access).split()[0]} pc {pc:#x}")
        next_pc = states[position + 1][0]
        if next_pc != pc + access.length:
            raise TraceError(f"pc {pc:#x}: next pc {next_pc:#x}, the access did not retire")

        if access.kind == "fence":
            ops.append(MemOp(index=len(ops), pc=pc, store=False, size=SIZE_D, ext=EXT_ZERO, base=0,
                             imm=0, addr=None, text="fence", kind="fence"))
            _forget_written(producer, before, after)
            continue

        registers = [access.base, access.reg] + ([access.source] if access.source else [])
        if any(register not in before for register in registers):
            raise TraceError(f"pc {pc:#x}: trace lacks one of {', '.join(registers)}")

        base = before[access.base]
        addr = (base + access.imm) & MASK64
        width = 1 << access.size
        op = MemOp(index=len(ops), pc=pc, store=access.store, size=access.size,
                   ext=access.ext, base=base, imm=access.imm, addr=addr,
                   base_producer=producer.get(access.base), text=_text(access),
                   kind=access.kind, function=access.function)
        if access.kind != "load" and access.kind != "store" and addr % width:
            raise TraceError(f"pc {pc:#x}: {op.text} at the misaligned address {addr:#x}")
        logged = accesses[position] if accesses is not None else None

        if access.kind == "store":
            op.data = before[access.reg]
            op.data_producer = producer.get(access.reg)
            write(addr, width, op.data)
        elif access.kind == "load":
            op.value = result(op, access, after, extend(read(pc, addr, width), access.size, access.ext))
        elif access.kind == "lr":
            op.value = result(op, access, after, extend(read(pc, addr, width), access.size, access.ext))
            reserved = addr
        elif access.kind == "sc":
            op.data = before[access.source]
            op.data_producer = producer.get(access.source)
            if access.reg == "x0":
                success = reserved == addr
            else:
                success = after[access.reg] == 0
                if after[access.reg] not in (0, 1):
                    raise TraceError(f"pc {pc:#x}: {op.text} gave {after[access.reg]:#x}, not 0 or 1")
            if success and reserved != addr:
                raise TraceError(f"pc {pc:#x}: {op.text} succeeded at {addr:#x} without an LR of it")
            op.value = result(op, access, after, 0 if success else 1)
            if success:
                write(addr, width, op.data)
            reserved = None
        else:
            op.data = before[access.source]
            op.data_producer = producer.get(access.source)
            old = read(pc, addr, width)
            op.value = result(op, access, after, extend(old, access.size, access.ext))
            write(addr, width, amo_result(access.function, old, op.data, access.size))
        if logged is not None:
            _check_logged(op, logged, width)
        ops.append(op)
        keep = None if access.kind == "store" else access.reg
        _forget_written(producer, before, after, keep=keep)
    return Stream(name, ops, image)


# BUILD AND RUN

def build(name, out_dir):
    """Compile one program of tests/cases with the start file and link script."""
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    sources = [path for path in CASES.glob(f"{name}.*") if path.suffix in (".c", ".S")]
    if len(sources) != 1:
        raise TraceError(f"program {name}: expected one source in tests/cases, found {len(sources)}")
    elf = out_dir / f"{name}.elf"
    subprocess.run([CC, *CFLAGS, "-T", str(CASES / "link.ld"), "-o", str(elf),
                    str(CASES / "crt0.S"), str(sources[0])],
                   check=True, capture_output=True, text=True)
    return elf


def spike():
    """The Spike binary of the environment running the tests."""
    found = shutil.which("spike") or shutil.which("spike", path=str(Path(sys.executable).parent))
    if found is None:
        raise TraceError("spike is not installed (pip package spike)")
    return found


def trace(elf, out_dir):
    """Run the program on Spike and return the path of its commit log."""
    log = Path(out_dir) / (Path(elf).stem + ".commits")
    result = subprocess.run([spike(), *SPIKE_FLAGS, f"--log={log}", str(elf)],
                            capture_output=True, text=True, timeout=120)
    if result.returncode != 0:
        raise TraceError(f"{elf}: program exited with {result.returncode}, its self-check failed "
                         f"{result.stderr.strip()}")
    return log


def program_stream(name, out_dir):
    elf = build(name, out_dir)
    log = trace(elf, out_dir)
    image = read_elf(elf)
    with open(log) as lines:
        states, accesses = parse_trace(lines, image)
    return convert(name, image, states, accesses)


if __name__ == "__main__":
    import sys
    for program in sys.argv[1:] or PROGRAMS + ATOMIC_PROGRAMS:
        stream = program_stream(program, Path("build") / "programs")
        print(f"{program}: {stream.loads} loads, {stream.stores} stores, {stream.atomics} atomics, "
              f"{stream.count('fence')} fences")
