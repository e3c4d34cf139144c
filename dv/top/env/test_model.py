from .config import (
    CAUSE_LOAD_ACCESS, CAUSE_LOAD_MISALIGNED, CAUSE_LOAD_PAGE, CAUSE_STORE_ACCESS, CAUSE_STORE_MISALIGNED,
    CAUSE_STORE_PAGE, EXT_NANBOX, EXT_SIGN, EXT_ZERO, MASK64,
)
from .model import MemOp, PageMap, RefModel

BASE = 0x8000_0000


# LOAD ISSUE AND RESULTS

def test_load_sees_youngest_older_store_byte_by_byte():
    """Interface, Load issue and results: each byte comes from the youngest older store that
    writes it, or else from memory."""
    model = RefModel(seed=5)
    original = model.read(BASE, 8)
    ops = [
        MemOp("store", BASE, 3, data=0x1122_3344_5566_7788),
        MemOp("store", BASE + 2, 1, data=0xAAAA_BBBB),
        MemOp("load", BASE, 3),
        MemOp("store", BASE + 7, 0, data=0xCC),
        MemOp("load", BASE + 4, 2),
        MemOp("load", BASE + 8, 3),
    ]
    expects = model.evaluate(ops)
    assert expects[2].value == 0x1122_3344_BBBB_7788
    assert expects[4].value == 0xCC22_3344
    assert expects[5].value == model.read(BASE + 8, 8)
    assert original != expects[2].value


def test_extension_modes():
    """Interface, Load issue and results: zero, sign and NaN-box (all ones above the loaded
    width), and a doubleword returned as it is."""
    model = RefModel(seed=1)
    model.apply(MemOp("store", BASE, 3, data=0x0000_0000_8000_80F0))
    assert model.apply(MemOp("load", BASE, 0, ext=EXT_ZERO)).value == 0xF0
    assert model.apply(MemOp("load", BASE, 0, ext=EXT_SIGN)).value == MASK64 ^ 0x0F
    assert model.apply(MemOp("load", BASE, 0, ext=EXT_NANBOX)).value == MASK64 ^ 0x0F
    assert model.apply(MemOp("load", BASE, 1, ext=EXT_SIGN)).value == 0xFFFF_FFFF_FFFF_80F0
    assert model.apply(MemOp("load", BASE, 2, ext=EXT_ZERO)).value == 0x8000_80F0
    assert model.apply(MemOp("load", BASE, 2, ext=EXT_SIGN)).value == 0xFFFF_FFFF_8000_80F0
    assert model.apply(MemOp("load", BASE + 4, 2, ext=EXT_SIGN)).value == 0
    assert model.apply(MemOp("load", BASE + 4, 2, ext=EXT_NANBOX)).value == 0xFFFF_FFFF_0000_0000
    assert model.apply(MemOp("load", BASE, 3, ext=EXT_SIGN)).value == 0x8000_80F0


# EXCEPTIONS

def test_exceptions_and_their_priority():
    """Interface, Load issue and results, Stores and DTLB: misaligned before translation, a page
    fault before an access fault, the store causes, and the virtual address as tval."""
    pages = PageMap(page_faults={0x81000, 0x82000}, access_faults={0x82000, 0x83000})
    model = RefModel(seed=2, pages=pages)
    assert model.apply(MemOp("load", 0x8100_0001, 1)).cause == CAUSE_LOAD_MISALIGNED
    assert model.apply(MemOp("store", 0x8100_0004, 3)).cause == CAUSE_STORE_MISALIGNED
    assert model.apply(MemOp("load", 0x8100_0008, 3)).cause == CAUSE_LOAD_PAGE
    assert model.apply(MemOp("load", 0x8200_0008, 3)).cause == CAUSE_LOAD_PAGE
    assert model.apply(MemOp("load", 0x8300_0008, 3)).cause == CAUSE_LOAD_ACCESS
    store = model.apply(MemOp("store", 0x8200_0010, 2))
    assert store.cause == CAUSE_STORE_PAGE and store.tval == 0x8200_0010


def test_faulting_store_has_no_effect():
    """Interface, Stores: a store whose STA faulted is never seen by loads and never reaches
    memory."""
    pages = PageMap(page_faults={0x82000}, access_faults={0x83000})
    model = RefModel(seed=3, pages=pages)
    before = model.read(BASE + 16, 8)
    expects = model.evaluate([
        MemOp("store", BASE + 17, 1, data=0xFFFF),
        MemOp("store", 0x8200_0010, 3, data=1),
        MemOp("store", 0x8300_0010, 3, data=2),
        MemOp("load", BASE + 16, 3),
    ])
    assert [expect.cause for expect in expects] == [
        CAUSE_STORE_MISALIGNED, CAUSE_STORE_PAGE, CAUSE_STORE_ACCESS, None]
    assert expects[3].value == before
    assert model.written_lines() == []
