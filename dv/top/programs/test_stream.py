import subprocess

import pytest

from .stream import (ATOMIC_PROGRAMS, EXT_NANBOX, EXT_SIGN, EXT_ZERO, PROGRAMS,
                     SIZE_B, SIZE_D, SIZE_H, SIZE_W, TraceError, amo_result,
                     convert, decode, extend, parse_trace, program_stream,
                     read_elf)

# instruction, then store, size, extension, base, offset, register
ACCESSES = [
    ("lb a0, -3(a1)", False, SIZE_B, EXT_SIGN, "x11", -3, "x10"),
    ("lbu t0, 2047(sp)", False, SIZE_B, EXT_ZERO, "x2", 2047, "x5"),
    ("lh s1, -2048(a5)", False, SIZE_H, EXT_SIGN, "x15", -2048, "x9"),
    ("lhu ra, 6(t6)", False, SIZE_H, EXT_ZERO, "x31", 6, "x1"),
    ("lw zero, 0(a0)", False, SIZE_W, EXT_SIGN, "x10", 0, "x0"),
    ("lwu a7, 12(s11)", False, SIZE_W, EXT_ZERO, "x27", 12, "x17"),
    ("ld x31, -8(x1)", False, SIZE_D, EXT_ZERO, "x1", -8, "x31"),
    ("sb a0, -1(a1)", True, SIZE_B, EXT_ZERO, "x11", -1, "x10"),
    ("sh t2, 100(gp)", True, SIZE_H, EXT_ZERO, "x3", 100, "x7"),
    ("sw s3, -2044(tp)", True, SIZE_W, EXT_ZERO, "x4", -2044, "x19"),
    ("sd ra, 2040(sp)", True, SIZE_D, EXT_ZERO, "x2", 2040, "x1"),
    ("flw ft3, 4(a0)", False, SIZE_W, EXT_NANBOX, "x10", 4, "f3"),
    ("fld fs1, -16(s2)", False, SIZE_D, EXT_NANBOX, "x18", -16, "f9"),
    ("fsw fa7, 8(t1)", True, SIZE_W, EXT_ZERO, "x6", 8, "f17"),
    ("fsd ft11, -2048(t0)", True, SIZE_D, EXT_ZERO, "x5", -2048, "f31"),
    ("c.lw a2, 124(a3)", False, SIZE_W, EXT_SIGN, "x13", 124, "x12"),
    ("c.ld s0, 248(a5)", False, SIZE_D, EXT_ZERO, "x15", 248, "x8"),
    ("c.sw a4, 64(s1)", True, SIZE_W, EXT_ZERO, "x9", 64, "x14"),
    ("c.sd a0, 8(a1)", True, SIZE_D, EXT_ZERO, "x11", 8, "x10"),
    ("c.fld fa0, 136(s0)", False, SIZE_D, EXT_NANBOX, "x8", 136, "f10"),
    ("c.fsd fs1, 0(a5)", True, SIZE_D, EXT_ZERO, "x15", 0, "f9"),
    ("c.lwsp t0, 252(sp)", False, SIZE_W, EXT_SIGN, "x2", 252, "x5"),
    ("c.ldsp s11, 504(sp)", False, SIZE_D, EXT_ZERO, "x2", 504, "x27"),
    ("c.swsp a6, 4(sp)", True, SIZE_W, EXT_ZERO, "x2", 4, "x16"),
    ("c.sdsp t4, 496(sp)", True, SIZE_D, EXT_ZERO, "x2", 496, "x29"),
    ("c.fldsp ft2, 320(sp)", False, SIZE_D, EXT_NANBOX, "x2", 320, "f2"),
    ("c.fsdsp fa5, 8(sp)", True, SIZE_D, EXT_ZERO, "x2", 8, "f15"),
]
# instruction, then kind, size, extension, base, destination, operand, function
ATOMICS = [
    ("lr.w a0, (a1)", "lr", SIZE_W, EXT_SIGN, "x11", "x10", None, None),
    ("lr.d.aq t0, (sp)", "lr", SIZE_D, EXT_ZERO, "x2", "x5", None, None),
    ("sc.w t1, t4, (a0)", "sc", SIZE_W, EXT_SIGN, "x10", "x6", "x29", None),
    ("sc.d.rl zero, s2, (s3)", "sc", SIZE_D, EXT_ZERO, "x19", "x0", "x18", None),
    ("amoswap.w.aqrl a0, a1, (a2)", "amo", SIZE_W, EXT_SIGN, "x12", "x10", "x11", "swap"),
    ("amoadd.d a2, t4, (a4)", "amo", SIZE_D, EXT_ZERO, "x14", "x12", "x29", "add"),
    ("amoxor.w s0, s1, (t6)", "amo", SIZE_W, EXT_SIGN, "x31", "x8", "x9", "xor"),
    ("amoand.d a0, a0, (a0)", "amo", SIZE_D, EXT_ZERO, "x10", "x10", "x10", "and"),
    ("amoor.w.aq ra, gp, (tp)", "amo", SIZE_W, EXT_SIGN, "x4", "x1", "x3", "or"),
    ("amomin.d a5, a6, (a7)", "amo", SIZE_D, EXT_ZERO, "x17", "x15", "x16", "min"),
    ("amomax.w t2, t3, (s4)", "amo", SIZE_W, EXT_SIGN, "x20", "x7", "x28", "max"),
    ("amominu.d s5, s6, (s7)", "amo", SIZE_D, EXT_ZERO, "x23", "x21", "x22", "minu"),
    ("amomaxu.w.rl s8, s9, (s10)", "amo", SIZE_W, EXT_SIGN, "x26", "x24", "x25", "maxu"),
]
FENCES = ["fence", "fence rw, w", "fence r, rw", "fence.tso"]
OTHERS = ["addi a0, a1, 5", "c.addi4spn a0, sp, 16", "c.li a0, 3", "c.mv a0, a1",
          "jal ra, 0", "c.j 0", "ecall", "fence.i"]
# lr.w with rs2 set, an atomic of byte width, and funct5 5 (reserved)
REFUSED = [0x1005A52F | (3 << 20), 0x0005852F & ~(7 << 12), 0x28B6262F]


def assemble(tmp_path, instruction):
    source = tmp_path / "one.S"
    source.write_text(f".option norelax\n{instruction}\n")
    obj = tmp_path / "one.o"
    binary = tmp_path / "one.bin"
    subprocess.run(["riscv64-unknown-elf-as", "-march=rv64gc", "-o", obj, source], check=True)
    subprocess.run(["riscv64-unknown-elf-objcopy", "-O", "binary", "-j", ".text", obj, binary],
                   check=True)
    blob = binary.read_bytes()
    return int.from_bytes(blob[:4].ljust(4, b"\0"), "little"), len(blob)


@pytest.mark.parametrize("case", ACCESSES, ids=[case[0] for case in ACCESSES])
def test_decode_access(tmp_path, case):
    instruction, store, size, ext, base, imm, register = case
    word, length = assemble(tmp_path, instruction)
    access = decode(word)
    assert access is not None
    assert (access.store, access.size, access.ext) == (store, size, ext)
    assert (access.base, access.imm, access.reg, access.length) == (base, imm, register, length)


@pytest.mark.parametrize("instruction", OTHERS)
def test_decode_other(tmp_path, instruction):
    word, _ = assemble(tmp_path, instruction)
    assert decode(word) is None


@pytest.mark.parametrize("case", ATOMICS, ids=[case[0] for case in ATOMICS])
def test_decode_atomic(tmp_path, case):
    instruction, kind, size, ext, base, destination, operand, function = case
    word, length = assemble(tmp_path, instruction)
    access = decode(word)
    assert access is not None and length == 4
    assert (access.kind, access.size, access.ext, access.store) == (kind, size, ext, False)
    assert (access.base, access.imm, access.reg, access.source) == (base, 0, destination, operand)
    assert access.function == function


@pytest.mark.parametrize("instruction", FENCES)
def test_decode_fence(tmp_path, instruction):
    word, _ = assemble(tmp_path, instruction)
    access = decode(word)
    assert access is not None and access.kind == "fence" and access.base is None


@pytest.mark.parametrize("word", REFUSED, ids=[f"{word:#010x}" for word in REFUSED])
def test_decode_refused(word):
    with pytest.raises(TraceError):
        decode(word)


def test_amo_result():
    assert amo_result("add", 0xFFFF_FFFF, 1, SIZE_W) == 0
    assert amo_result("add", 0xFFFF_FFFF, 1, SIZE_D) == 0x1_0000_0000
    assert amo_result("swap", 5, 0x1234_5678_9ABC, SIZE_W) == 0x5678_9ABC
    assert amo_result("xor", 0xF0F0, 0xFF00, SIZE_D) == 0x0FF0
    assert amo_result("and", 0xF0F0, 0xFF00, SIZE_D) == 0xF000
    assert amo_result("or", 0xF0F0, 0xFF00, SIZE_D) == 0xFFF0
    assert amo_result("min", 0x8000_0000, 1, SIZE_W) == 0x8000_0000
    assert amo_result("min", 0x8000_0000, 1, SIZE_D) == 1
    assert amo_result("max", 0x8000_0000, 1, SIZE_W) == 1
    assert amo_result("max", 1 << 63, 7, SIZE_D) == 7
    assert amo_result("minu", 0x8000_0000, 1, SIZE_W) == 1
    assert amo_result("maxu", 0x8000_0000, 1, SIZE_W) == 0x8000_0000
    assert amo_result("maxu", 1 << 63, 7, SIZE_D) == 1 << 63


def test_extend():
    assert extend(0x80, SIZE_B, EXT_SIGN) == 0xFFFFFFFFFFFFFF80
    assert extend(0x80, SIZE_B, EXT_ZERO) == 0x80
    assert extend(0x7FFF, SIZE_H, EXT_SIGN) == 0x7FFF
    assert extend(0x8001, SIZE_H, EXT_SIGN) == 0xFFFFFFFFFFFF8001
    assert extend(0x12345678, SIZE_W, EXT_NANBOX) == 0xFFFFFFFF12345678
    assert extend(0x8000000000000000, SIZE_D, EXT_SIGN) == 0x8000000000000000


# SYNTHETIC TRACES

def commit(pc, word, *fields):
    width = 4 if word & 3 == 3 else 2
    return f"core   0: 3 0x{pc:016x} (0x{word:0{2 * width}x})" + "".join(f" {field}" for field in fields)


def commit_lines():
    return [
        commit(0x1000, 0x00000297, "x5  0x0000000000001000"),
        commit(0x80000000, 0x00A5B423, "mem 0x0000000080002008 0x1122887766554433"),
        commit(0x80000004, 0x00C59603, "x12 0xffffffffffff8877", "mem 0x000000008000200c"),
        commit(0x80000008, 0x3007A073, "c768_mstatus 0x0000000000002000"),
        commit(0x8000000C, 0x9972, "f3  0xffffffff3f800000"),
    ]


def test_parse_commits():
    image = dict.fromkeys(range(0x80000000, 0x80000010), 0)
    states, accesses = parse_trace(commit_lines(), image)
    assert [pc for pc, _ in states] == [0x80000000, 0x80000004, 0x80000008, 0x8000000C]
    assert states[0][1]["x5"] == 0x1000
    assert states[2][1]["x12"] == 0xFFFFFFFFFFFF8877 and states[1][1]["x12"] == 0
    assert accesses[0] == [(0x80002008, 0x1122887766554433)]
    assert accesses[1] == [(0x8000200C, None)] and accesses[2] == [] and accesses[3] == []


@pytest.mark.parametrize("damage", ["garbage", "blank", "field", "value", "empty", "outside"])
def test_parse_rejects(damage):
    image = dict.fromkeys(range(0x80000000, 0x80000010), 0)
    lines = commit_lines()
    if damage == "garbage":
        lines.insert(2, "core   0: exception trap_illegal_instruction, epc 0x0000000080000004")
    elif damage == "blank":
        lines.insert(3, "")
    elif damage == "field":
        lines[2] += " y7 0x1"
    elif damage == "value":
        lines[2] = lines[2].replace(" 0xffffffffffff8877", "")
    elif damage == "empty":
        lines = []
    elif damage == "outside":
        image = {}
    with pytest.raises(TraceError):
        parse_trace(lines, image)


def test_convert_rejects_logged_mismatch():
    image = program([SD_A0_8_A1, LH_A2_12_A1, ADDI_A0_A0_1, ECALL])
    base = registers(x10=0x1122_8877_6655_4433, x11=0x2000)
    states = [
        (0x1000, base),
        (0x1004, base),
        (0x1008, {**base, "x12": 0xFFFFFFFFFFFF8877}),
        (0x100C, {**base, "x10": base["x10"] + 1, "x12": 0xFFFFFFFFFFFF8877}),
    ]
    good = [[(0x2008, base["x10"])], [(0x200C, None)], [], []]
    assert len(convert("synthetic", image, states, good).ops) == 2
    for damaged in ([[(0x2010, base["x10"])], [(0x200C, None)], [], []],
                    [[(0x2008, 5)], [(0x200C, None)], [], []],
                    [[(0x2008, base["x10"])], [], [], []]):
        with pytest.raises(TraceError):
            convert("synthetic", image, states, damaged)


def program(words):
    image = {}
    for position, word in enumerate(words):
        for offset in range(4):
            image[0x1000 + 4 * position + offset] = (word >> (8 * offset)) & 0xFF
    for offset in range(64):
        image[0x2000 + offset] = offset
    return image


def registers(**values):
    return {f"x{i}": values.get(f"x{i}", 0) for i in range(32)}


SD_A0_8_A1 = 0x00A5B423     # sd a0, 8(a1)
LH_A2_12_A1 = 0x00C59603    # lh a2, 12(a1)
ADDI_A0_A0_1 = 0x00150513   # addi a0, a0, 1
ECALL = 0x00000073


def test_convert_store_then_load():
    image = program([SD_A0_8_A1, LH_A2_12_A1, ADDI_A0_A0_1, ECALL])
    base = registers(x10=0x1122_8877_6655_4433, x11=0x2000)
    states = [
        (0x1000, base),
        (0x1004, base),
        (0x1008, {**base, "x12": 0xFFFFFFFFFFFF8877}),
        (0x100C, {**base, "x10": base["x10"] + 1, "x12": 0xFFFFFFFFFFFF8877}),
    ]
    stream = convert("synthetic", image, states)
    store, load = stream.ops
    assert store.store and store.addr == 0x2008 and store.data == base["x10"] and store.size == SIZE_D
    assert not load.store and load.addr == 0x200C and load.value == 0xFFFFFFFFFFFF8877
    assert load.ext == EXT_SIGN and load.base == 0x2000 and load.imm == 12


def test_convert_rejects_wrong_value():
    image = program([SD_A0_8_A1, LH_A2_12_A1, ADDI_A0_A0_1, ECALL])
    base = registers(x10=0x1122_8877_6655_4433, x11=0x2000)
    states = [(0x1000, base), (0x1004, base), (0x1008, {**base, "x12": 0x8877}), (0x100C, base)]
    with pytest.raises(TraceError, match="image gives"):
        convert("synthetic", image, states)


def test_convert_rejects_truncated_trace():
    image = program([SD_A0_8_A1, LH_A2_12_A1])
    base = registers(x10=1, x11=0x2000)
    with pytest.raises(TraceError, match="trace ends"):
        convert("synthetic", image, [(0x1000, base), (0x1004, base)])


def test_convert_rejects_trap():
    image = program([SD_A0_8_A1, LH_A2_12_A1, ADDI_A0_A0_1, ECALL])
    base = registers(x10=1, x11=0x2000)
    with pytest.raises(TraceError, match="did not retire"):
        convert("synthetic", image, [(0x1000, base), (0x1008, base)])


LR_W_A0_A1 = 0x1005A52F      # lr.w a0, (a1)
SC_W_A2_A3_A1 = 0x18D5A62F   # sc.w a2, a3, (a1)
AMOADD_D_A0_A3_A1 = 0x00D5B52F   # amoadd.d a0, a3, (a1)
LH_A2_0_A1 = 0x00059603     # lh a2, 0(a1)


def test_convert_atomics():
    image = program([LR_W_A0_A1, SC_W_A2_A3_A1, AMOADD_D_A0_A3_A1, LH_A2_0_A1, ECALL])
    # the word at 0x2000 holds 0x03020100, so the LR reads it sign-extended as it is
    base = registers(x11=0x2000, x13=0xFFFF_FFF0)
    states = [
        (0x1000, base),
        (0x1004, {**base, "x10": 0x03020100}),
        (0x1008, {**base, "x10": 0x03020100, "x12": 0}),
        (0x100C, {**base, "x10": 0x07060504_FFFFFFF0, "x12": 0}),
        (0x1010, {**base, "x10": 0x07060504_FFFFFFF0, "x12": 0xFFFFFFFF_FFFFFFE0}),
    ]
    lr, sc, amo, load = convert("synthetic", image, states).ops
    assert (lr.kind, lr.addr, lr.value, lr.size) == ("lr", 0x2000, 0x03020100, SIZE_W)
    assert (sc.kind, sc.value, sc.data) == ("sc", 0, 0xFFFF_FFF0)
    assert (amo.kind, amo.function, amo.value, amo.data) == ("amo", "add", 0x07060504_FFFFFFF0, 0xFFFF_FFF0)
    # the SC wrote 0xfffffff0 and the AMO added 0xfffffff0 to the doubleword
    assert load.value == 0xFFFFFFFF_FFFFFFE0


def test_convert_rejects_sc_without_reservation():
    image = program([SC_W_A2_A3_A1, ECALL])
    base = registers(x11=0x2000, x13=5)
    with pytest.raises(TraceError, match="without an LR"):
        convert("synthetic", image, [(0x1000, base), (0x1004, {**base, "x12": 0})])


def test_convert_rejects_wrong_amo_value():
    image = program([AMOADD_D_A0_A3_A1, ECALL])
    base = registers(x11=0x2000, x13=5)
    with pytest.raises(TraceError, match="image gives"):
        convert("synthetic", image, [(0x1000, base), (0x1004, {**base, "x10": 5})])


def test_convert_failed_sc_writes_nothing():
    image = program([SC_W_A2_A3_A1, LH_A2_0_A1, ECALL])
    base = registers(x11=0x2000, x13=0xFFFF)
    states = [(0x1000, base), (0x1004, {**base, "x12": 1}), (0x1008, {**base, "x12": 0x0100})]
    sc, load = convert("synthetic", image, states).ops
    assert sc.value == 1 and load.value == 0x0100


# PROGRAMS

def test_read_elf(tmp_path):
    stream = program_stream("extend_mix", tmp_path)
    image = read_elf(tmp_path / "extend_mix.elf")
    assert image == stream.image and len(image) > 64


def test_extend_mix_values(tmp_path):
    stream = program_stream("extend_mix", tmp_path)
    kinds = {op.text.split()[0] for op in stream.ops}
    assert kinds >= {"lb", "lbu", "lh", "lhu", "lw", "lwu", "ld", "flw", "fld",
                     "sb", "sh", "sw", "sd"}
    buffer = stream.ops[0].addr
    values = {(op.addr - buffer, op.text.split()[0]): op.value for op in stream.ops if not op.store}
    assert values[8, "lb"] == 0xFFFFFFFFFFFFFF80
    assert values[8, "lbu"] == 0x80
    assert values[10, "lh"] == 0xFFFFFFFFFFFFFFFE
    assert values[12, "lw"] == 0xFFFFFFFF80000001
    assert values[12, "lwu"] == 0x80000001
    assert values[0, "ld"] == 0x8899AABBCCDDEEFF
    assert values[44, "flw"] == 0xFFFFFFFFFFFE4567


@pytest.mark.parametrize("name", PROGRAMS)
def test_program_streams(tmp_path, name):
    stream = program_stream(name, tmp_path)
    assert stream.loads > 100 and stream.stores > 15
    assert all(op.addr % (1 << op.size) == 0 for op in stream.ops)
    assert all(op.store or op.value is not None for op in stream.ops)
    assert [op.index for op in stream.ops] == list(range(len(stream.ops)))


def test_list_walk_chases_pointers(tmp_path):
    stream = program_stream("list_walk", tmp_path)
    chained = [op for op in stream.ops if not op.store and op.base_producer is not None
               and stream.ops[op.base_producer].text.startswith("ld")]
    assert len(chained) > 90


def test_amo_counter_stream(tmp_path):
    stream = program_stream("amo_counter", tmp_path)
    amos = [op for op in stream.ops if op.kind == "amo"]
    counter = [op for op in amos if op.function == "add" and op.size == SIZE_D]
    assert len(counter) == 120 and len({op.addr for op in counter}) == 1
    assert [op.value for op in counter] == list(range(120))
    assert {op.function for op in amos} == {"swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu"}
    assert all(op.addr >> 6 != counter[0].addr >> 6 for op in stream.ops
               if op.kind != "fence" and op not in counter)
    assert stream.loads > 100 and stream.stores > 100


def test_lr_sc_lock_stream(tmp_path):
    stream = program_stream("lr_sc_lock", tmp_path)
    kinds = [op.kind for op in stream.ops]
    assert kinds[:8] == ["lr", "sc", "load", "store", "load", "store", "fence", "store"]
    assert stream.count("lr") == 40 and stream.count("sc") == 40 and stream.count("fence") == 40
    assert all(op.value == 0 for op in stream.ops if op.kind in ("lr", "sc"))
    # the exit's write of tohost comes last
    assert stream.ops[-1].kind == "store" and stream.ops[-1].data == 1
    assert stream.ops[-2].kind == "load" and stream.ops[-2].value == 40


@pytest.mark.parametrize("name", ATOMIC_PROGRAMS)
def test_atomic_programs_aligned(tmp_path, name):
    stream = program_stream(name, tmp_path)
    assert all(op.addr % (1 << op.size) == 0 for op in stream.ops if op.kind != "fence")
    assert [op.index for op in stream.ops] == list(range(len(stream.ops)))
