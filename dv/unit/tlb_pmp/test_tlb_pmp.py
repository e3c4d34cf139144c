"""PMP page check against a byte-address model of the privileged architecture's rules."""

import random

import cocotb
from cocotb.triggers import Timer

ENTRIES = 16
PPN_W = 44
PMPADDR_W = 54
GRAIN = 10  # G: 4 KiB
PAGE = 4096
A_OFF, A_TOR, A_NA4, A_NAPOT = range(4)


def region(cfg, addr, index):
    """Byte range [low, high) of entry `index`, or None."""
    mode = (cfg[index] >> 3) & 3
    if mode == A_TOR:
        low = 0 if index == 0 else (addr[index - 1] >> GRAIN << GRAIN) << 2
        high = (addr[index] >> GRAIN << GRAIN) << 2
        return (low, high) if low < high else None
    if mode == A_NAPOT:
        value = addr[index] | ((1 << (GRAIN - 1)) - 1)  # bits G-2:0 read as ones
        ones = 0
        while ones < PMPADDR_W and (value >> ones) & 1:
            ones += 1
        size = 1 << (ones + 3)
        low = (value << 2) & ~(size - 1)
        return low, low + size
    return None  # OFF, and NA4, which G >= 1 makes unselectable


def expected(cfg, addr, ppn, m_mode):
    start = ppn * PAGE
    for index in range(ENTRIES):
        span = region(cfg, addr, index)
        if span is None or span[1] <= start or span[0] >= start + PAGE:
            continue
        assert span[0] <= start and start + PAGE <= span[1], "a page matched in part"
        if m_mode and not (cfg[index] >> 7) & 1:
            return 7
        return cfg[index] & 7
    return 7 if m_mode else 0


def pack(cfg, addr):
    word = 0
    for index in reversed(range(ENTRIES)):
        word = (word << 8) | cfg[index]
    for index in reversed(range(ENTRIES)):
        word = (word << PMPADDR_W) | addr[index]
    return word


def perm_bits(perm):
    """{r, w, x} of the port as the cfg bit order x, w, r."""
    r, w, x = (perm >> 2) & 1, (perm >> 1) & 1, perm & 1
    return r | (w << 1) | (x << 2)


@cocotb.test()
async def test_random_pages(dut):
    rng = random.Random(7)
    checks = 0
    outcomes = set()
    for trial in range(400):
        cfg = []
        addr = []
        base = rng.getrandbits(30)
        for index in range(ENTRIES):
            mode = rng.choice([A_OFF, A_TOR, A_TOR, A_NA4, A_NAPOT, A_NAPOT])
            locked = int(rng.random() < 0.3)
            cfg.append((locked << 7) | (mode << 3) | rng.getrandbits(3))
            if mode == A_NAPOT:
                size_ones = rng.choice([9, 10, 11, 14, 20, 30])
                value = ((base + index * rng.getrandbits(4)) << (size_ones + 1)) | ((1 << size_ones) - 1)
                addr.append(value & ((1 << PMPADDR_W) - 1))
            else:
                addr.append(((base + index * rng.getrandbits(8)) << GRAIN | rng.getrandbits(GRAIN))
                            & ((1 << PMPADDR_W) - 1))
        dut.i_pmp.value = pack(cfg, addr)
        for _ in range(20):
            anchor = addr[rng.randrange(ENTRIES)] >> GRAIN
            ppn = (anchor + rng.choice([-1, 0, 1, 2, rng.getrandbits(6)])) & ((1 << PPN_W) - 1)
            m_mode = rng.getrandbits(1)
            dut.i_ppn.value = ppn
            dut.i_m_mode.value = m_mode
            await Timer(1, unit="ns")
            want = expected(cfg, addr, ppn, m_mode)
            got = perm_bits(int(dut.o_perm.value))
            assert got == want, f"trial {trial} ppn {ppn:x} m {m_mode}: rwx {got:03b}, model {want:03b}"
            outcomes.add((m_mode, want))
            checks += 1
    dut._log.info(f"{checks} pages checked, outcomes {sorted(outcomes)}")
    assert len(outcomes) >= 10, "too few distinct outcomes"
