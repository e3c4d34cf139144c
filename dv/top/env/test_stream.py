import math
import random

import pytest

from .model import PageMap, store_dependences
from .streams import static_pair_loop

LOAD_LINES = [0x8000_3000 + 64 * k for k in range(64)]
STORE_LINES = [0x8000_4000 + 64 * k for k in range(64)]


@pytest.mark.parametrize("body", [64, 256, 1024])
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_static_pair_loop(body, seed):
    ops = static_pair_loop(random.Random(seed), 10_000, body, LOAD_LINES, STORE_LINES)
    assert len(ops) == 10_000
    assert all(op.dep is None and op.data_dep is None for op in ops)

    # Mix of one body
    first = ops[:body]
    loads = sum(op.is_load for op in first)
    assert loads == round(2 / 3 * body)
    assert [op.pc for op in first] == [0x2000 + 4 * k for k in range(body)]

    # Pairs by PC, from program order alone
    found = store_dependences(ops, PageMap(), window=256)
    pairs = {}
    for i, store in enumerate(found):
        if store is None:
            continue
        pairs.setdefault(ops[i].pc, set()).add((ops[store].pc, i - store))
        assert ops[i].addr & ~7 == ops[store].addr
    assert all(len(partners) == 1 for partners in pairs.values())
    assert len(pairs) >= 0.2 * loads
    for i, op in enumerate(ops):
        if op.is_load:
            assert (found[i] is not None) == (op.pc in pairs)

    # Addresses move on every iteration
    for k, op in enumerate(first):
        addresses = {ops[k + n * body].addr for n in range(10_000 // body)}
        if op.is_store or op.pc in pairs:
            assert len(addresses) == 10_000 // body


@pytest.mark.parametrize("body", [64, 256, 1024])
def test_static_pair_loop_recent_stores(body):
    ops = static_pair_loop(random.Random(body), 10_000, body, LOAD_LINES, STORE_LINES, recent_stores=4)
    first = ops[:body]
    stores = [k for k, op in enumerate(first) if op.is_store]
    loads = sum(op.is_load for op in first)

    # Each aliasing load reads one of the last four stores before it
    found = store_dependences(first, PageMap())
    pairs = [(k, store) for k, store in enumerate(found) if store is not None]
    assert len(pairs) == math.ceil(0.2 * loads)
    for k, store in pairs:
        assert store in [s for s in stores if s < k][-4:]
        assert first[k].addr & ~7 == first[store].addr
