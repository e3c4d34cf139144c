"""Sequencer unit tests: FENCE, LR, SC and AMO at the head, with faults,
retries, MSHR waits, flushes in every cycle of an operation and resets."""

import json
import os
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from atomic_env import (AMO, ATOM_DONE, ATOM_MSHR, ATOM_RETRY, FENCE, LR, ROB_IDS, SC, SIZE_D, SIZE_W,
                        STA, STORE_CAUSES, Environment, make_op, rob_add, same_or_younger)

PARAMETERS = json.loads(os.environ["SEQ_PARAMETERS"])
MSHRS = PARAMETERS["MSHRS"]
WATCHDOG_US = 400  # simulated time, the cycle watchdog of every test
OP_LIMIT = 400  # cycles for one micro-op and everything it leaves behind


def quiet(dut, seed, **knobs):
    """Environment where the L1 takes every request and answers done."""
    settings = dict(ready_rate=1.0, grant_rate=1.0, status_weights=(1, 0, 0), answer_delay=(2, 2))
    settings.update(knobs)
    return Environment(dut, random.Random(seed), MSHRS, **settings)


async def run_op(env, op, flush_policy=None):
    env.push(op)
    await env.run_until_idle(OP_LIMIT, flush_policy)


def check_cover(env, points):
    missing = [point for point in points if env.cover[point] == 0]
    assert not missing, f"not exercised: {missing}; cover {dict(env.cover)}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def kinds_and_results(dut):
    """Each kind in both sizes and both word halves, SC success and failure,
    and every fault cause of each kind, with the cause remapped for an LR."""
    env = quiet(dut, 1)
    await env.start()
    rng = env.rng
    rob_id = 0x0F0
    for kind in (LR, SC, AMO):
        for size, offset in ((SIZE_W, 0), (SIZE_W, 4), (SIZE_D, 0)):
            for fail_rate in ((0.0, 1.0) if kind == SC else (0.0,)):
                for _ in range(3):
                    env.sc_fail_rate = fail_rate
                    op = make_op(rng, kind, rob_id, quick=True, fault=False, size=size)
                    op.va = (op.va & ~7) | offset
                    op.dword = (op.dword & ~0x1FF) | ((op.va & 0xFFF) >> 3)
                    await run_op(env, op)
                    assert op.completed_at is not None, f"{op.name()} did not complete"
                    rob_id = rob_add(rob_id, 1)
    for _ in range(3):
        op = make_op(rng, FENCE, rob_id, quick=True)
        await run_op(env, op)
        rob_id = rob_add(rob_id, 1)
    for kind in (LR, SC, AMO):
        for cause in STORE_CAUSES:
            op = make_op(rng, kind, rob_id, quick=True, fault=True)
            op.cause = cause
            if kind != LR:
                op.data_delay = 10_000  # completes without its STD
            await run_op(env, op)
            rob_id = rob_add(rob_id, 1)
    check_cover(env, ("result LR", "result SC", "result AMO", "sc fail", "sc success", "fence",
                      "fault LR", "fault SC", "fault AMO", "perform"))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def retries_and_mshr_waits(dut):
    """RETRY repeats at once, MSHR waits for the busy bit, also when it is
    already low as the answer arrives, and other MSHRs' bits are ignored."""
    env = quiet(dut, 2, answer_delay=(1, 4), busy_len=9)
    await env.start()
    rng = env.rng
    rob_id = 0x1F8
    scripts = [
        [(ATOM_RETRY, None), (ATOM_RETRY, None), (ATOM_DONE, None)],
        [(ATOM_MSHR, False), (ATOM_DONE, None)],
        [(ATOM_MSHR, True), (ATOM_DONE, None)],
        [(ATOM_MSHR, True), (ATOM_RETRY, None), (ATOM_MSHR, False), (ATOM_DONE, None)],
    ]
    for script in scripts:
        for kind in (LR, SC, AMO):
            env.script = list(script)
            op = make_op(rng, kind, rob_id, quick=True, fault=False)
            await run_op(env, op)
            assert op.completed_at is not None and not env.script
            rob_id = rob_add(rob_id, 1)
    check_cover(env, ("retry", "mshr", "busy already low", "busy fell", "result LR", "result SC",
                      "result AMO"))


def sweep_op(rng, kind, rob_id, fault=False):
    op = make_op(rng, kind, rob_id, quick=True, fault=fault)
    op.addr_delay = 2
    op.data_delay = 3
    op.rob_delay = 3
    return op


@cocotb.test(timeout_time=2 * WATCHDOG_US, timeout_unit="us")
async def flush_in_every_cycle(dut):
    """A flush that removes the micro-op in each cycle from its arrival at
    the head to its completion. SC and AMO are not flushed after the cycle
    that announces their write. ROB ids cross both wrap points."""
    env = quiet(dut, 3, ready_rate=1.0, answer_delay=(3, 3), busy_len=3)
    await env.start()
    cases = [(LR, False, 0.0), (SC, False, 0.0), (SC, False, 1.0), (AMO, False, 0.0), (FENCE, False, 0.0),
             (LR, True, 0.0), (AMO, True, 0.0)]
    script = [(ATOM_RETRY, None), (ATOM_MSHR, False), (ATOM_DONE, None)]
    for number, (kind, fault, fail_rate) in enumerate(cases):
        # The swept micro-op gets id 0x100 or 0x000, so older flush ids wrap
        rob_id = (0x0FF, 0x1FF)[number % 2]
        env.sc_fail_rate = fail_rate
        # The same seed for every offset gives each run the same timeline
        env.rng = random.Random(100 + kind)
        env.script = list(script)
        reference = sweep_op(env.rng, kind, rob_id, fault)
        await run_op(env, reference)
        length = reference.completed_at - reference.head_at
        rob_id = rob_add(rob_id, 1)
        for offset in range(length + 1):
            env.rng = random.Random(100 + kind)
            env.script = list(script)
            op = sweep_op(env.rng, kind, rob_id, fault)
            # Older flush ids also remove it, until it is at the ROB head
            older = offset % 3 if offset < op.rob_delay else 0
            flush_id = rob_add(rob_id, -older)
            target = env.cycle + offset

            def policy(op=op, target=target, flush_id=flush_id):
                if env.cycle == target and op.performed_at is None and op.completed_at is None:
                    return flush_id
                return None

            await run_op(env, op, policy)
            assert op.removed_at == target or op.performed_at is not None, (
                f"{op.name()} offset {offset}: not removed")
            # The ROB allocates again from the flush id
            rob_id = flush_id if op.removed_at is not None else rob_add(rob_id, 1)
        dut._log.info("kind %d fault %s: %d cycles swept", kind, fault, length + 1)
    check_cover(env, ("flush before start", "flush with request offered", "flush with request in L1",
                      "flush in MSHR wait", "flush in perform cycle", "flush in slot wait",
                      "flush at grant+0", "flush at grant+1", "flush at grant+2", "flush at grant+3",
                      "flush at grant+4", "reservation clear", "cancel", "removed across the wrap"))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def flush_between_completion_and_retire(dut):
    """A micro-op stays removable from its completion until it leaves the SQ
    head. An LR or SC removed in that time clears the reservation, one that
    retires clears nothing, and nothing else of either follows."""
    env = quiet(dut, 8, retire_wait=(6, 6))
    await env.start()
    rng = env.rng
    rob_id = 0x1FC
    cases = [(LR, False, 0.0), (SC, False, 1.0), (FENCE, False, 0.0), (LR, True, 0.0)]
    for kind, fault, fail_rate in cases:
        env.sc_fail_rate = fail_rate
        for delay in range(7):
            op = make_op(rng, kind, rob_id, quick=True, fault=fault)
            if fault:
                op.data_delay = 10_000

            def completion(op=op, fault=fault):
                # Result at grant plus 4, and a FENCE or fault the cycle after its start
                if kind in (LR, SC) and not fault:
                    return None if op.granted_at is None else op.granted_at + 4
                return None if op.ready_at is None else op.ready_at + 1

            def policy(op=op, delay=delay, completion=completion):
                if delay < 6 and completion() is not None and env.cycle == completion() + delay:
                    return op.rob_id
                return None

            await run_op(env, op, policy)
            assert op.completed_at is not None, f"{op.name()} did not complete"
            if delay < 6:
                assert op.removed_at == op.completed_at + delay, f"{op.name()} not removed"
                wanted = int(kind in (LR, SC) and not fault)
            else:
                assert op.removed_at is None
                wanted = 0
            assert op.clear_seen == wanted, (
                f"{op.name()} removed {delay} cycles after completion: {op.clear_seen} clears")
            rob_id = op.rob_id if op.removed_at is not None else rob_add(rob_id, 1)
            # The next micro-op starts as soon as the head shows it
            follower = make_op(rng, FENCE, rob_id, quick=True)
            await run_op(env, follower)
            assert follower.completed_at == follower.head_at + 1, "sequencer not free for the next head"
            rob_id = rob_add(rob_id, 1)
    check_cover(env, ("flush before retire", "flush at grant+4", "reservation clear"))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def younger_flush_changes_nothing(dut):
    """Flushes younger than the micro-op in every cycle leave it untouched."""
    env = quiet(dut, 4, ready_rate=0.6, status_weights=(4, 2, 2), answer_delay=(1, 5))
    await env.start()
    rng = env.rng
    rob_id = 0x1FD
    for n in range(24):
        kind = (LR, SC, AMO, FENCE)[n % 4]
        op = make_op(rng, kind, rob_id)
        await run_op(env, op, lambda op=op: rob_add(op.rob_id, rng.randrange(1, 5)))
        assert op.completed_at is not None and op.removed_at is None
        rob_id = rob_add(rob_id, rng.randrange(1, 4))
    assert env.cover["flush"] > 100 and env.cover["reservation clear"] == 0


def random_flush(env, rate):
    """A flush in about `rate` of the cycles: older or the same as the head
    micro-op (never once its write is announced), or younger."""
    rng = env.rng
    if rng.random() >= rate:
        return None
    op = env.head
    if op is None or op.kind == STA:
        return rng.randrange(ROB_IDS)
    at_rob = env.cycle - op.head_at >= op.rob_delay
    if rng.random() < 0.5 and op.performed_at is None:
        return rob_add(op.rob_id, 0 if at_rob else -rng.randrange(3))
    return rob_add(op.rob_id, rng.randrange(1, 6))


async def random_traffic(env, count, flush_rate, reset_rate=0.0):
    rng = env.rng
    rob_id = rng.randrange(ROB_IDS)
    for _ in range(count):
        kind = rng.choice((LR, SC, AMO, AMO, FENCE, STA))
        op = make_op(rng, kind, rob_id)
        if kind == STA:
            op.pending = False
            op.retire_at = env.cycle + rng.randint(2, 6)
        env.push(op)
        reset_at = env.cycle + rng.randrange(40) if rng.random() < reset_rate else None
        for _ in range(OP_LIMIT):
            if env.idle():
                break
            if env.cycle == reset_at:
                await env.reset(rng.randint(1, 3))
                env.cover["reset"] += 1
                break
            await env.step(random_flush(env, flush_rate))
        else:
            raise AssertionError(f"watchdog: {op.name()} not done in {OP_LIMIT} cycles: {op.log}")
        removed = op.removed_at is not None
        rob_id = rob_add(rob_id, rng.randrange(0, 3) if removed else rng.randrange(1, 4))
        for _ in range(rng.choice((0, 0, 1, 3))):
            await env.step(random_flush(env, flush_rate))


@cocotb.test(timeout_time=4 * WATCHDOG_US, timeout_unit="us")
async def random_operations(dut):
    """Random micro-ops with random operand, ROB-head and CSB delays, L1
    answers, busy bits, slot grants and flushes."""
    env = Environment(dut, random.Random(5), MSHRS)
    await env.start()
    await random_traffic(env, 600, flush_rate=0.04)
    dut._log.info("%d completed, %d removed, cover %s", len(env.completed), len(env.removed),
                  dict(env.cover))
    check_cover(env, ("request LR", "request SC", "request AMO", "retry", "mshr", "busy already low",
                      "busy fell", "perform", "cancel", "reservation clear", "csb close", "stray grant",
                      "flush with request in L1", "flush in slot wait", "flush before retire", "fence",
                      "fault LR", "fault AMO",
                      "sc fail", "sc success", "result LR", "result SC", "result AMO",
                      "removed across the wrap"))


@cocotb.test(timeout_time=4 * WATCHDOG_US, timeout_unit="us")
async def reset_in_mid_operation(dut):
    """Resets in mid-operation leave nothing behind, and a micro-op that is
    ready in the first cycle after reset starts in that cycle."""
    env = Environment(dut, random.Random(6), MSHRS)
    await env.start()
    rng = env.rng
    rob_id = 0x100
    for n in range(40):
        # Some traffic, then a reset somewhere inside an operation
        await random_traffic(env, 3, flush_rate=0.03)
        op = make_op(rng, rng.choice((LR, SC, AMO)), rob_id, quick=True, fault=False)
        env.push(op)
        stop = env.cycle + rng.randrange(1, 14)
        while env.cycle < stop and not env.idle():
            await env.step()
        await env.reset(rng.randint(1, 3))

        # Ready at once after reset
        kind = (FENCE, LR, AMO, SC)[n % 4]
        first = make_op(rng, kind, rob_add(rob_id, 7), quick=True, fault=False)
        env.push(first)
        await env.step()
        assert first.ready_at == first.head_at, "not ready in the first cycle after reset"
        await env.run_until_idle(OP_LIMIT)
        assert first.completed_at is not None
        if kind == FENCE:
            assert first.completed_at == first.head_at + 1, "FENCE did not start in the first cycle"
        else:
            assert first.offered_at == first.head_at + 1, "request not sent after the first cycle"
        rob_id = rob_add(rob_id, 11)
    dut._log.info("cover %s", dict(env.cover))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_clears_outputs(dut):
    """After a reset with a request in the L1 and a result waiting for its
    slot, every output of the sequencer is idle."""
    env = quiet(dut, 7, answer_delay=(6, 6), grant_rate=0.0)
    await env.start()
    op = make_op(env.rng, AMO, 0x20, quick=True, fault=False)
    env.push(op)
    while op.done_at is None:
        await env.step()
    for _ in range(3):
        await env.step()
    assert int(dut.o_seq_slot_req.value) == 1
    await env.reset(1)
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    for name in ("o_atom_req_valid", "o_seq_slot_req", "o_seq_wakeup_valid", "o_seq_data_valid",
                 "o_seq_cmpl_valid", "o_seq_done", "o_atom_resv_clear", "o_seq_perform_valid"):
        assert int(getattr(dut, name).value) == 0, f"{name} high after reset"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rob_id_age_rule(dut):
    """The testbench's own flush rule, on ids around both wrap points."""
    cases = [(0x0FF, 0x0FF, True), (0x0FF, 0x0FE, True), (0x0FE, 0x0FF, False), (0x100, 0x0FF, True),
             (0x0FF, 0x100, False), (0x000, 0x1FF, True), (0x1FF, 0x000, False), (0x001, 0x1F0, True)]
    for rob_id, flush_id, removed in cases:
        assert same_or_younger(rob_id, flush_id) == removed, (hex(rob_id), hex(flush_id))
