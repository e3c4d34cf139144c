import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from page_tables import build_scenario, context_for  # noqa: E402
from tlb_model import (  # noqa: E402
    EXEC, MODE_SV39, MODE_SV48, READ, WRITE, PteMemory, translate, translate_all,
)

MODES = [(MODE_SV39, MODE_SV39, MODE_SV39), (MODE_SV48, MODE_SV48, MODE_SV48),
         (MODE_SV39, MODE_SV48, MODE_SV48), (MODE_SV48, MODE_SV39, MODE_SV39)]


@pytest.mark.parametrize("modes", MODES)
def test_every_mapping_gives_its_intended_answer(modes):
    memory = PteMemory()
    system = build_scenario(memory, random.Random(7), *modes)
    wrong = []
    for mapping in system.mappings:
        ctx = context_for(system, mapping, mapping.access, fetch=mapping.access == EXEC)
        answer, _ = translate(memory, ctx, mapping.va, mapping.access)
        if answer.kind != mapping.expect:
            wrong.append(f"{mapping.name}: {answer} instead of {mapping.expect}")
    assert not wrong, "\n".join(wrong)


# HAND-WRITTEN CASES OF THE PRIVILEGED ARCHITECTURE

from tlb_model import (  # noqa: E402
    HFENCE_GVMA, HFENCE_VVMA, MODE_BARE, PMP_L, PMP_NA4, PMP_NAPOT, PMP_R, PMP_TOR, PMP_W, PMP_X,
    PRIV_M, PRIV_S, PRIV_U, PTE_A, PTE_D, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X, SFENCE_VMA, Context,
    Answer, Expectation, Scope, fence_covers, fence_request, hgatp_value, make_pte, pmp_check,
    satp_value,
)


def pmp(entries):
    cfg = [0] * 16
    addr = [0] * 16
    for index, (mode, perm, address) in enumerate(entries):
        cfg[index] = (mode << 3) | perm
        addr[index] = address
    return tuple(cfg), tuple(addr)


def test_pmp_rules():
    cfg, addr = pmp([(PMP_NAPOT, PMP_R | PMP_L, (0x1000_0000 >> 2) | 0x3FF),   # 8 KiB, locked, R
                     (PMP_TOR, PMP_R | PMP_W, 0x2000_0000 >> 2),
                     (PMP_NA4, PMP_R | PMP_W | PMP_X, 0x3000_0000 >> 2)])
    assert pmp_check(cfg, addr, 0x1000_1000, READ, False)
    assert not pmp_check(cfg, addr, 0x1000_1000, WRITE, True)       # locked applies to M
    assert pmp_check(cfg, addr, 0x1000_2000, WRITE, False)          # past the NAPOT, in the TOR
    assert not pmp_check(cfg, addr, 0x1000_2000, EXEC, False)
    assert not pmp_check(cfg, addr, 0x3000_0000, READ, False)       # NA4 is OFF at G = 10
    assert pmp_check(cfg, addr, 0x3000_0000, WRITE, True)           # M without a match
    assert not pmp_check(cfg, addr, 0x2000_0000, READ, False)       # TOR top is exclusive
    # NAPOT with pmpaddr[8:0] zero still covers a whole 4 KiB page
    cfg, addr = pmp([(PMP_NAPOT, PMP_R, 0x5000_0000 >> 2)])
    assert pmp_check(cfg, addr, 0x5000_0FF8, READ, False)
    assert not pmp_check(cfg, addr, 0x5000_1000, READ, False)


class Flat:
    def __init__(self, words):
        self.words = words

    def alternatives(self, pa):
        return [(self.words.get(pa & ~7, 0), False)]

    def current(self):
        return self


OPEN_PMP = pmp([(PMP_NAPOT, PMP_R | PMP_W | PMP_X, (1 << 53) - 1)])


def sv39_one_page(flags, va=0x4000_3000, ppn=0x12345):
    root, middle, leaf = 0x1000, 0x2000, 0x3000
    words = {
        (root << 12) + ((va >> 30) & 511) * 8: make_pte(middle, PTE_V),
        (middle << 12) + ((va >> 21) & 511) * 8: make_pte(leaf, PTE_V),
        (leaf << 12) + ((va >> 12) & 511) * 8: make_pte(ppn, flags),
    }
    return Flat(words), satp_value(8, 5, root)


def answer(memory, ctx, va, kind):
    answers = translate_all(memory, ctx, va, kind, [(ctx.pmpcfg, ctx.pmpaddr)])
    assert len(answers) == 1
    return next(iter(answers))


def test_sum_mxr_and_user_rules():
    full = PTE_V | PTE_A | PTE_D
    memory, satp = sv39_one_page(full | PTE_R | PTE_W | PTE_U)
    ctx = Context(data_priv=PRIV_S, satp=satp, pmpcfg=OPEN_PMP[0], pmpaddr=OPEN_PMP[1])
    assert answer(memory, ctx, 0x4000_3000, READ).kind == "page"
    assert answer(memory, ctx.but(sum=1), 0x4000_3000, READ) == Answer("hit", 0x12345)
    ctx = Context(priv=PRIV_S, satp=satp, pmpcfg=OPEN_PMP[0], pmpaddr=OPEN_PMP[1])
    memory, satp = sv39_one_page(full | PTE_X | PTE_U)
    assert answer(memory, ctx.but(sum=1), 0x4000_3000, EXEC).kind == "page"   # never S on a U page
    memory, satp = sv39_one_page(full | PTE_X)
    ctx = Context(data_priv=PRIV_U, satp=satp, pmpcfg=OPEN_PMP[0], pmpaddr=OPEN_PMP[1])
    assert answer(memory, ctx.but(data_priv=PRIV_S), 0x4000_3000, READ).kind == "page"
    assert answer(memory, ctx.but(data_priv=PRIV_S, mxr=1), 0x4000_3000, READ).kind == "hit"
    memory, satp = sv39_one_page(PTE_V | PTE_R | PTE_W)                         # A clear
    ctx = Context(data_priv=PRIV_S, satp=satp, pmpcfg=OPEN_PMP[0], pmpaddr=OPEN_PMP[1])
    assert answer(memory, ctx, 0x4000_3000, READ).kind == "page"
    memory, satp = sv39_one_page(PTE_V | PTE_R | PTE_W | PTE_A)                 # D clear
    ctx = Context(data_priv=PRIV_S, satp=satp, pmpcfg=OPEN_PMP[0], pmpaddr=OPEN_PMP[1])
    assert answer(memory, ctx, 0x4000_3000, READ).kind == "hit"
    assert answer(memory, ctx, 0x4000_3000, WRITE).kind == "page"
    assert answer(memory, ctx, 0x40_0000_3000, READ).kind == "page"            # not canonical in Sv39


def test_bare_and_m_mode():
    ctx = Context(data_priv=PRIV_M, pmpcfg=OPEN_PMP[0], pmpaddr=OPEN_PMP[1])
    assert answer(Flat({}), ctx, 0x8000_0000, WRITE) == Answer("hit", 0x80000)
    assert answer(Flat({}), ctx, 1 << 56, READ).kind == "access"
    ctx = Context(data_priv=PRIV_S, satp=satp_value(MODE_BARE, 0, 0))
    assert answer(Flat({}), ctx, 0x8000_0000, READ).kind == "access"          # no PMP match for S


def test_guest_fault_addresses():
    # G stage Sv39x4 maps GPA 0x1000 (the VS root) only, so the VS leaf table's read faults
    g_root, g_middle, g_leaf = 0x100, 0x200, 0x300
    vs_root_gpa = 0x1000
    words = {
        (g_root << 12) + 0: make_pte(g_middle, PTE_V),
        (g_middle << 12) + 0: make_pte(g_leaf, PTE_V),
        (g_leaf << 12) + 1 * 8: make_pte(0x500, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D | PTE_U),
        (0x500 << 12) + 0: make_pte(0x7, PTE_V),                                  # VS root: table at GPA 0x7000
    }
    ctx = Context(data_priv=PRIV_S, data_virt=1, vsatp=satp_value(8, 1, vs_root_gpa >> 12),
                  hgatp=hgatp_value(8, 3, g_root), pmpcfg=OPEN_PMP[0], pmpaddr=OPEN_PMP[1])
    got = answer(Flat(words), ctx, 0x123, READ)
    assert got == Answer("guest", gpa=0x7000, gpa_implicit=True)
    # Sv39x4 covers 41 bits of GPA: vsatp Bare with a wide address is a guest fault on the page
    ctx = ctx.but(vsatp=0)
    assert answer(Flat(words), ctx, (1 << 41) + 0x5123, READ) == Answer("guest", gpa=(1 << 41) + 0x5000)


def test_fence_scopes_and_stale_values():
    memory = PteMemory(nodes=2)
    memory.write(0x1000, 1)
    memory.write(0x1000, 2, Scope("S", asid=5, page=0x40003))
    assert memory.alternatives(0x1000, 0) == [(2, False), (1, False)]
    memory.fence_done(fence_request(SFENCE_VMA), [0], serial=0)          # accepted before the write
    assert len(memory.alternatives(0x1000, 0)) == 2
    memory.fence_done(fence_request(SFENCE_VMA, addr=0x4000_3000, asid=6), [0])
    assert len(memory.alternatives(0x1000, 0)) == 2
    memory.fence_done(fence_request(SFENCE_VMA, addr=0x4000_3000, asid=5), [0])
    assert memory.alternatives(0x1000, 0) == [(2, False)]
    assert len(memory.alternatives(0x1000, 1)) == 2
    assert fence_covers(fence_request(SFENCE_VMA), Scope("S", asid=1, page=None))
    assert not fence_covers(fence_request(SFENCE_VMA, asid=1), Scope("S", asid=1, global_map=True))
    assert not fence_covers(fence_request(HFENCE_VVMA, vmid=2), Scope("VS", asid=1, vmid=3))
    assert fence_covers(fence_request(HFENCE_GVMA, addr=0x5000 >> 2), Scope("G", vmid=3, page=0x5))
    assert fence_covers(fence_request(SFENCE_VMA, addr=0x4020_0000 + 0x5000),
                        Scope("S", asid=1, page=0x40200, pages=512))
    expectation = Expectation(memory, 1)
    assert expectation.version is None
