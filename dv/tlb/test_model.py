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
