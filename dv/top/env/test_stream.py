import math
import random

import pytest

from .config import BUILDS, STA, STD, Knobs
from .core import CoreStub, Counters
from .model import PageMap, store_dependences
from .ports import Obs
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


class WidestGroups(random.Random):
    """Random source that always draws the widest group, as the loop tests' core stub does."""

    def randint(self, low, high):
        return high if low == 1 else super().randint(low, high)


def test_full_width_groups_split_a_lane_3_store():
    ops = static_pair_loop(random.Random(5), 2_000, 1024, LOAD_LINES, STORE_LINES, recent_stores=4)
    knobs = Knobs(alloc_rate=1.0, rob_gap=(0, 0), store_split_rate=1.0)
    core = CoreStub(BUILDS["large"], knobs, WidestGroups(5), None, Counters())
    core.load_program(ops, [None] * len(ops), [None] * len(ops))
    obs = Obs(2)
    obs.lq_free = 64
    obs.sq_free = 48

    # Allocate group after group with every queue entry free
    groups = []
    while core.ptr < len(core.slots):
        group = core._build_group(len(groups), obs, False)
        groups.append([(index, kind) for _, index, kind, _ in group])
        core.ptr += len(group)
        core.next_seq += len(group)

    assert all(len(group) == 4 for group in groups[:-1])
    splits = 0
    for group, after in zip(groups, groups[1:]):
        index, kind = group[3]
        if kind == STA:
            assert after[0] == (index, STD)
            splits += 1
        assert all(kind != STA or (index, STD) in group + after[:1] for index, kind in group)
    assert splits > 0
