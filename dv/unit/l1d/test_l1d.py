"""Unit tests of the L1 data cache controller, its arrays and its MSHR file."""

import cocotb

from l1d_env import (
    AMO_ADD,
    AMO_NAMES,
    AMO_SWAP,
    ATOM_DONE,
    ATOM_MSHR,
    ATOM_RETRY,
    LR_WINDOW_CYCLES,
    UOP_AMO,
    UOP_LR,
    UOP_SC,
    A_READ_SHARED,
    A_READ_UNIQUE,
    A_UPGRADE,
    ACK_WAIT_CYCLES,
    BANKS,
    C_PROBE_ACK,
    C_PROBE_ACK_DATA,
    C_WRITEBACK,
    CSB_WR_DONE,
    CSB_WR_MSHR,
    CSB_WR_RETRY,
    D_GRANT_DATA,
    LINE_BYTES,
    MISS_FULL,
    MISS_MSHR,
    MISS_NAMES,
    MISS_PRESENT,
    L1dEnv,
    TbError,
    make_line,
    unsigned,
    set_of,
)

FULL_MASK = (1 << LINE_BYTES) - 1


async def setup(dut, seed=1, **l2_settings):
    env = L1dEnv(dut, seed)
    for name, value in l2_settings.items():
        setattr(env.l2, name, value)
    await env.start()
    return env


def new_data(env):
    return bytearray(env.rng.randbytes(LINE_BYTES))


def a_requests(env, line):
    return [entry for entry in env.l2.a_log if entry[2] == line]


async def wait_for_a(env, line, count=1, limit=200):
    await env.wait_until(lambda: len(a_requests(env, line)) >= count, limit, f"A for {line:#x}")
    return a_requests(env, line)[count - 1]


async def read_all_banks(env, line, pipe=0):
    for bank in range(BANKS):
        op = await env.load(pipe, line, bank)
        if op.result != "hit":
            raise TbError(f"{line:#x} bank {bank}: {op.result} where a hit was expected")


async def fill_set(env, set_index, count, base_tag, dirty=False):
    """Bring `count` lines of one set into the L1, written through the store
    port when dirty, and return them in order."""
    lines = [make_line(base_tag + index, set_index) for index in range(count)]
    for line in lines:
        if dirty:
            await env.store(line, new_data(env), FULL_MASK)
        else:
            await env.load_until_hit(0, line, 0)
    return lines


async def way_map(env, lines):
    """Way of each present line, read through the load tag port."""
    ways = {}
    for line in lines:
        op = await env.load(0, line, 0)
        if op.result != "hit":
            raise TbError(f"{line:#x} expected present, load gave {op.result}")
        ways[op.way] = line
    return ways


async def finish(env):
    await env.quiesce()
    env.check()
    env.dut._log.info("counts %s", env.counts)


# READS


@cocotb.test()
async def test_hit_and_miss_reads(dut):
    env = await setup(dut, seed=11, beat_gap=(0, 5), latency=(2, 12))
    lines = [make_line(0x1234 + index, 3 + index % 3) for index in range(6)]
    for line in lines:
        first = await env.load(0, line, 2)
        if first.result != "miss":
            raise TbError(f"cold line {line:#x} gave {first.result}")
        await env.load_until_hit(0, line, 2)
    for pipe in range(env.cfg["pipes"]):
        for line in lines:
            await read_all_banks(env, line, pipe)
    for line in lines:
        requests = a_requests(env, line)
        if len(requests) != 1 or requests[0][1] != A_READ_SHARED:
            raise TbError(f"{line:#x} requested as {requests}")
    if len(env.l2.e_log) != len(lines):
        raise TbError(f"{len(env.l2.e_log)} CompAcks for {len(lines)} fills")
    await finish(env)


# STORE BUFFER WRITES


@cocotb.test()
async def test_store_hits_exclusive_and_modified(dut):
    env = await setup(dut, seed=12, exclusive_p=1.0)
    line = make_line(0x4321, 17)
    await env.load_until_hit(0, line, 0)
    sent = len(env.l2.a_log)
    first = await env.csb(line, new_data(env), FULL_MASK)
    if first.status != CSB_WR_DONE:
        raise TbError(f"write to an Exclusive line answered {first.status}")
    second = await env.csb(line, new_data(env), 0x00F0_0000_FF00_0001)
    if second.status != CSB_WR_DONE:
        raise TbError(f"write to a Modified line answered {second.status}")
    if len(env.l2.a_log) != sent:
        raise TbError("a write hit sent a request on channel A")
    for pipe in range(env.cfg["pipes"]):
        await read_all_banks(env, line, pipe)
    await finish(env)


@cocotb.test()
async def test_upgrade_from_shared(dut):
    env = await setup(dut, seed=13, exclusive_p=0.0)
    line = make_line(0x777, 40)
    await env.load_until_hit(0, line, 1)
    env.l2.hold = True
    first = await env.csb(line, new_data(env), 0xFF)
    if first.status != CSB_WR_MSHR:
        raise TbError(f"write to a Shared line answered {first.status}")
    mshr = first.mshr
    request = await wait_for_a(env, line, 2)
    if request[1] != A_UPGRADE or request[3] != mshr:
        raise TbError(f"expected Upgrade from MSHR {mshr}, got {request}")
    await read_all_banks(env, line)
    again = await env.csb(line, new_data(env), 0xFF00)
    if again.status != CSB_WR_MSHR or again.mshr != mshr:
        raise TbError(f"second write during the Upgrade answered {again.status} {again.mshr}")
    present = await env.miss(line)
    if present.status != MISS_PRESENT:
        raise TbError(f"miss request for a Shared line answered {present.status}")
    await env.tick(20)
    if len(a_requests(env, line)) != 2:
        raise TbError("a second write sent another request")
    env.l2.hold = False
    env.l2.release()
    await env.wait_until(lambda: not env.mshr_busy(mshr), 100, "Upgrade grant")
    done = await env.csb(line, new_data(env), 0xFF0000)
    if done.status != CSB_WR_DONE:
        raise TbError(f"write after the Grant answered {done.status}")
    await read_all_banks(env, line)
    await finish(env)


@cocotb.test()
async def test_read_unique(dut):
    env = await setup(dut, seed=14)
    line = make_line(0xABCDE, 33)
    first = await env.csb(line, new_data(env), FULL_MASK)
    if first.status != CSB_WR_MSHR:
        raise TbError(f"write to an absent line answered {first.status}")
    request = await wait_for_a(env, line)
    if request[1] != A_READ_UNIQUE or request[3] != first.mshr:
        raise TbError(f"expected ReadUnique from MSHR {first.mshr}, got {request}")
    await env.store(line, new_data(env), 0xFFFF_0000_0000_FFFF)
    if len(a_requests(env, line)) != 1:
        raise TbError("write after the fill requested the line again")
    await read_all_banks(env, line)
    await finish(env)


# VICTIMS AND WRITEBACKS


@cocotb.test()
async def test_dirty_victim_writeback(dut):
    """A read for a written-back line goes out once the Writeback is accepted
    on C, without waiting for the WbAck."""
    env = await setup(dut, seed=15, wb_latency=(1, 3))
    ways = env.cfg["ways"]
    lines = await fill_set(env, 12, ways, 0x300, dirty=True)
    env.l2.hold_wb_ack = True
    newcomer = make_line(0x3FF, 12)
    await env.load_until_hit(0, newcomer, 0)
    await env.wait_until(lambda: env.l2.c_log, 100, "Writeback of the victim")
    writeback_cycle, victim, _ = env.l2.c_log[0]
    if victim not in lines:
        raise TbError(f"Writeback of {victim:#x}, which was not in the set")
    earlier = len(a_requests(env, victim))
    request = await env.miss(victim, oldest=True)
    if request.status != MISS_MSHR:
        raise TbError(f"miss on the evicted line answered {request.status}")
    again = await wait_for_a(env, victim, earlier + 1, 100)
    if again[0] <= writeback_cycle:
        raise TbError("request for the line sent before its Writeback was accepted")
    await env.wait_until(lambda: not env.mshr_busy(request.mshr), 200, "refill of the victim")
    await read_all_banks(env, victim)
    if not env.l2.held_wb:
        raise TbError("the WbAck was not held, so the test shows nothing")
    env.l2.hold_wb_ack = False
    env.l2.release_wb_acks()
    await finish(env)


@cocotb.test()
async def test_read_waits_for_writeback_on_c(dut):
    """With C not ready, the Writeback of a dirty victim stays in its buffer
    and a read for that line waits for it."""
    env = await setup(dut, seed=16, wb_latency=(1, 3))
    ways = env.cfg["ways"]
    lines = await fill_set(env, 13, ways, 0x340, dirty=True)
    env.l2.c_ready_p = 0.0
    newcomer = make_line(0x3FF, 13)
    first = await env.miss(newcomer, oldest=True)
    if first.status != MISS_MSHR:
        raise TbError(f"miss for the newcomer answered {first.status}")
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 100, "Writeback on C")
    victim = unsigned(env.dut.o_l2c_addr)
    if victim not in lines:
        raise TbError(f"Writeback of {victim:#x}, which was not in the set")
    earlier = len(a_requests(env, victim))
    request = await env.miss(victim, oldest=True)
    await env.tick(60)
    if len(a_requests(env, victim)) != earlier:
        raise TbError("read for the line sent while its Writeback waited on C")
    release_cycle = env.cycle
    env.l2.hold_wb_ack = True
    env.l2.c_ready_p = 1.0
    if request.status != MISS_MSHR:
        raise TbError(f"miss for the victim answered {request.status}")
    again = await wait_for_a(env, victim, earlier + 1, 100)
    writeback_cycle = [entry[0] for entry in env.l2.c_log if entry[1] == victim][0]
    if again[0] <= writeback_cycle or writeback_cycle < release_cycle:
        raise TbError("read for the line did not follow its Writeback")
    if not env.l2.held_wb:
        raise TbError("the read waited for a WbAck")
    env.l2.hold_wb_ack = False
    env.l2.release_wb_acks()
    await env.load_until_hit(0, victim, 2)
    await finish(env)


@cocotb.test()
async def test_victim_without_free_buffer(dut):
    env = await setup(dut, seed=16)
    ways = env.cfg["ways"]
    if env.cfg["mshrs"] < 4:
        env.dut._log.info("small build: the deferred read below uses the last MSHRs")
    # both buffers stay full while channel C is stalled
    crowded = await fill_set(env, 50, ways, 0x500, dirty=True)
    env.l2.c_ready_p = 0.0
    for index in range(2):
        await env.load_until_hit(0, make_line(0x5F0 + index, 50), 0, strict=False)
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 50, "stalled Writeback")

    # a set with one clean line gives that line up
    dirty = await fill_set(env, 51, ways - 1, 0x600, dirty=True)
    clean = make_line(0x6F0, 51)
    await env.load_until_hit(0, clean, 0)
    await env.load_until_hit(0, make_line(0x6F1, 51), 0)
    for line in dirty:
        op = await env.load(0, line, 0)
        if op.result != "hit":
            raise TbError(f"dirty line {line:#x} was evicted while a clean one was there")
    gone = await env.load(0, clean, 0)
    if gone.result != "miss":
        raise TbError("the clean line was not the victim")

    # an all-dirty set holds its request until a buffer frees
    stuck = await fill_set(env, 52, ways, 0x700, dirty=True)
    waiting = make_line(0x7F0, 52)
    request = await env.miss(waiting, oldest=True)
    if request.status != MISS_MSHR:
        raise TbError(f"miss with no buffer free answered {request.status}")
    await env.tick(60)
    if a_requests(env, waiting):
        raise TbError("request sent while its dirty victim had no buffer")
    released = env.cycle
    env.l2.c_ready_p = 1.0
    sent = (await wait_for_a(env, waiting, limit=300))[0]
    # The victim needs a buffer first, and one frees only when a Writeback
    # has left on channel C.
    freed = [entry for entry in env.l2.c_log if released <= entry[0] < sent]
    if not freed:
        raise TbError("request sent before any writeback buffer freed")
    await env.wait_until(
        lambda: any(entry[1] in stuck for entry in env.l2.c_log), 300, "Writeback of the victim")
    await env.wait_until(lambda: not env.mshr_busy(request.mshr), 300, "fill")
    await read_all_banks(env, waiting)
    for line in crowded + stuck:
        await env.load_until_hit(0, line, 7, strict=False)
    await finish(env)


@cocotb.test()
async def test_last_buffer_kept_for_oldest(dut):
    env = await setup(dut, seed=25, latency=(2, 4))
    ways = env.cfg["ways"]
    sets = (54, 55, 56, 57)
    for index, set_index in enumerate(sets):
        await fill_set(env, set_index, ways, 0x1200 + 0x20 * index, dirty=True)
    env.l2.c_ready_p = 0.0

    # one Writeback stalled on channel C holds one of the two buffers
    first = await env.miss(make_line(0x12F0, sets[0]))
    if first.status != MISS_MSHR:
        raise TbError(f"miss with both buffers free answered {first.status}")
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 50, "stalled Writeback")

    younger = await env.miss(make_line(0x12F1, sets[1]))
    if younger.status != MISS_FULL:
        raise TbError(f"younger miss with a dirty victim took the last buffer: {younger.status}")
    store_line = make_line(0x12F2, sets[2])
    store = await env.csb(store_line, new_data(env), FULL_MASK)
    if store.status != CSB_WR_MSHR:
        raise TbError(f"store buffer miss answered {store.status}")

    # the oldest load goes ahead of the store's victim, which waits for a buffer
    oldest_line = make_line(0x12F3, sets[3])
    oldest = await env.miss(oldest_line, oldest=True)
    if oldest.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {oldest.status}")
    sent = (await wait_for_a(env, oldest_line, limit=20))[0]
    if sent - oldest.resp_cycle > 3:
        raise TbError(f"oldest request left {sent - oldest.resp_cycle} cycles after its answer")
    await env.tick(30)
    if a_requests(env, store_line):
        raise TbError("store buffer request sent while its dirty victim had no buffer")

    env.l2.c_ready_p = 1.0
    await wait_for_a(env, store_line, limit=200)
    await env.quiesce()
    await read_all_banks(env, oldest_line)
    await env.load_until_hit(0, make_line(0x12F1, sets[1]), 2)
    await finish(env)


@cocotb.test()
async def test_victim_read_ahead_of_repeated_oldest_miss(dut):
    """The oldest load's MSHR waits for a victim read deferred for lack of a
    writeback buffer. While the load asks for its line again in every cycle
    that the port allows, the victim read still goes first once a buffer
    frees, so the read leaves on A."""
    env = await setup(dut, seed=26)
    ways = env.cfg["ways"]

    # both buffers held by Writebacks stalled on channel C
    await fill_set(env, 40, ways, 0x1400, dirty=True)
    env.l2.c_ready_p = 0.0
    for index in range(env.cfg["wb"]):
        await env.load_until_hit(0, make_line(0x14F0 + index, 40), 0, strict=False)
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 50, "stalled Writeback")

    # the oldest load's miss finds a dirty victim and no free buffer
    await fill_set(env, 41, ways, 0x1500, dirty=True)
    line = make_line(0x15F0, 41)
    first = await env.miss(line, oldest=True)
    if first.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {first.status}")
    await env.tick(20)
    if a_requests(env, line):
        raise TbError("read sent before its dirty victim had a buffer")

    # the same load asks again whenever its last request was taken
    repeats = []

    def ask_again():
        if not env.miss_queue:
            repeats.append(env.issue_miss(line, oldest=True, idx=first.idx))

    env.hooks.append(ask_again)
    await env.tick(10)
    released = env.cycle
    env.l2.c_ready_p = 1.0
    sent = (await wait_for_a(env, line, limit=40))[0]
    env.hooks.remove(ask_again)
    accepted = [request for request in repeats if request.accept_cycle is not None]
    competing = [request for request in accepted if released <= request.accept_cycle <= sent]
    if len(accepted) < 3 or not competing:
        raise TbError("no repeated request was taken while the victim read waited, "
                      "so the test shows nothing")
    env.dut._log.info("read for %#x left %d cycles after C was released, %d repeated requests, "
                      "%d of them since", line, sent - released, len(accepted), len(competing))
    for request in repeats:
        await env.finish_request(request)
        if request.status != MISS_MSHR or request.mshr != first.mshr:
            raise TbError(f"repeated request answered {MISS_NAMES.get(request.status)} "
                          f"MSHR {request.mshr}, not MSHR {first.mshr}")
    await env.wait_until(lambda: not env.mshr_busy(first.mshr), 200, "fill of the oldest load")
    await read_all_banks(env, line)
    await finish(env)


async def last_buffer_after_oldest_leaves(env, flushed, tag_base):
    """Load X, the oldest, sleeps on an MSHR whose read waits for its grant,
    and then leaves: it completes, and the next load is the oldest, or a flush
    removes it, no load is unfinished for a cycle, and the new oldest load
    takes its LQ pointer. One writeback buffer is free and channel C is
    stalled. The free buffer is kept for the new oldest load L, whose miss
    into an all-dirty set must complete within the L2 latency plus 24 cycles.
    A younger miss and a store buffer write that need a buffer for a dirty
    victim come first and are denied it."""
    ways = env.cfg["ways"]
    stalled_set, younger_set, store_set, oldest_set, first_set = 36, 37, 38, 39, 35
    for index, set_index in enumerate((stalled_set, younger_set, store_set, oldest_set)):
        await fill_set(env, set_index, ways, tag_base + 0x20 * index, dirty=True)
    tags = iter(range(tag_base + 0x100, tag_base + 0x200))

    # one Writeback stalled on channel C holds one of the two buffers
    env.l2.c_ready_p = 0.0
    stalled = await env.finish_request(env.issue_miss(make_line(next(tags), stalled_set), idx=5))
    if stalled.status != MISS_MSHR:
        raise TbError(f"miss with both buffers free answered {stalled.status}")
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 50, "stalled Writeback")

    # X sleeps on its MSHR, whose read is out and whose grant the L2 holds
    first_ptr = 2
    oldest_ptr = first_ptr if flushed else first_ptr + 1
    env.oldest_ptr = first_ptr
    first_line = make_line(next(tags), first_set)
    env.l2.hold = True
    first = await env.finish_request(env.issue_miss(first_line, oldest=True, idx=first_ptr))
    if first.status != MISS_MSHR:
        raise TbError(f"miss of the oldest load X answered {first.status}")
    await wait_for_a(env, first_line)
    env.l2.hold = False
    env.oldest_wait = (first_line, True, first.mshr)
    await env.tick(4)

    # X leaves while its MSHR still waits for the grant
    env.oldest_wait = None
    if flushed:
        env.oldest_ptr = None
        await env.tick(2)
    env.oldest_ptr = oldest_ptr
    await env.tick(2)
    if env.mshr_busy(first.mshr) == 0 or any(entry[1] == first.mshr for entry in env.l2.grant_log):
        raise TbError("the MSHR that X slept on was granted before the new oldest load's miss")

    # younger requests that would need the last buffer for a dirty victim
    if env.cfg["mshrs"] > 4:
        younger = await env.finish_request(
            env.issue_miss(make_line(next(tags), younger_set), idx=7))
        if younger.status != MISS_FULL:
            raise TbError(f"younger miss with a dirty victim answered {younger.status} while "
                          "one buffer was free for the oldest load")
    else:
        env.dut._log.info("small build: a younger miss is refused for want of MSHRs, not sent")
    store_line = make_line(next(tags), store_set)
    store = await env.csb(store_line, new_data(env), FULL_MASK)
    if store.status != CSB_WR_MSHR:
        raise TbError(f"store buffer miss answered {store.status}")

    # the new oldest load misses into an all-dirty set
    oldest_line = make_line(next(tags), oldest_set)
    op = await env.load(0, oldest_line, 1, ptr=oldest_ptr)
    if op.result != "miss":
        raise TbError(f"new oldest load gave {op.result} where a miss was expected")
    issue = op.e1_cycle
    request = await env.finish_request(env.issue_miss(oldest_line, oldest=True, idx=oldest_ptr))
    if request.status != MISS_MSHR:
        raise TbError(f"miss of the new oldest load answered {request.status}")
    limit = 200
    await env.wait_until(lambda: not env.mshr_busy(request.mshr) or env.cycle - issue > limit,
                         limit + 10, "fill of the new oldest load")
    reads = a_requests(env, oldest_line)
    if not reads:
        raise TbError(f"read of the new oldest load not sent within {limit} cycles of its "
                      "issue: its victim found no free writeback buffer")
    op = await env.load(0, oldest_line, 1, ptr=oldest_ptr)
    if op.result != "hit":
        raise TbError(f"new oldest load after its fill gave {op.result}")
    done = env.cycle
    last_beat = [entry[0] for entry in env.l2.grant_log if entry[2] == oldest_line][-1]
    bound = last_beat - reads[0][0] + 24
    env.dut._log.info("new oldest load: data %d cycles after its issue, bound %d",
                      done - issue, bound)
    if done - issue > bound:
        raise TbError(f"new oldest load had its data {done - issue} cycles after its issue, "
                      f"bound {bound}")
    if a_requests(env, store_line):
        raise TbError("store buffer request sent while its dirty victim had no buffer")

    env.oldest_ptr = None
    env.l2.release()
    env.l2.c_ready_p = 1.0
    await env.quiesce()
    await env.store(store_line, new_data(env), FULL_MASK)
    await finish(env)


@cocotb.test()
async def test_last_buffer_after_oldest_completes(dut):
    """The last free writeback buffer follows the oldest load once the load
    that slept on a waiting MSHR has completed."""
    env = await setup(dut, seed=26, latency=(30, 30), beat_gap=(0, 0))
    await last_buffer_after_oldest_leaves(env, False, 0x1300)


@cocotb.test()
async def test_last_buffer_after_oldest_flushed(dut):
    """The last free writeback buffer follows the oldest load once a flush has
    removed the load that slept on a waiting MSHR, and a new load has taken
    its LQ pointer."""
    env = await setup(dut, seed=27, latency=(30, 30), beat_gap=(0, 0))
    await last_buffer_after_oldest_leaves(env, True, 0x1600)


def first_invalid_way(set_index, invalid, ways):
    """Victim among invalid, unreserved ways: the first at or after way
    (set mod ways), wrapping."""
    for step in range(ways):
        way = (set_index + step) % ways
        if way in invalid:
            return way
    raise TbError(f"set {set_index:#x} has no invalid way to choose")


@cocotb.test()
async def test_invalid_victim_starts_at_set_offset(dut):
    env = await setup(dut, seed=28, latency=(2, 6))
    ways = env.cfg["ways"]
    sets = sorted({0, 1, ways - 1, ways, ways + 2, 2 * ways + 3, 37, 62, 63})

    # empty sets filled one line at a time
    for set_index in sets:
        invalid = set(range(ways))
        by_way = {}
        for index in range(ways):
            line = make_line(0x1A00 + index, set_index)
            expected = first_invalid_way(set_index, invalid, ways)
            placed = await env.load_until_hit(0, line, index % BANKS)
            if placed.way != expected:
                raise TbError(f"set {set_index} fill {index}: way {placed.way}, expected {expected}")
            invalid.discard(placed.way)
            by_way[placed.way] = line

        # two holes, one on each side of the start way
        holes = [(set_index - 1) % ways, (set_index + 2) % ways]
        for way in holes:
            probe = await send_probe(env, by_way[way], True)
            if probe.answer != C_PROBE_ACK:
                raise TbError(f"probe of a clean line answered {probe.answer}")
        invalid = set(holes)
        for index in range(len(holes)):
            line = make_line(0x1A40 + index, set_index)
            expected = first_invalid_way(set_index, invalid, ways)
            placed = await env.load_until_hit(0, line, 0)
            if placed.way != expected:
                raise TbError(f"set {set_index} refill {index}: way {placed.way}, expected {expected}")
            invalid.discard(placed.way)

    # misses held in flight reserve their ways, which stay Invalid until the fill
    in_flight = min(3, env.cfg["mshrs"] - 1)
    for set_index in (5, 46, 59):
        env.l2.hold = True
        invalid = set(range(ways))
        expected = []
        requests = []
        for index in range(in_flight):
            line = make_line(0x1A80 + index, set_index)
            expected.append(first_invalid_way(set_index, invalid, ways))
            invalid.discard(expected[-1])
            request = await env.miss(line, oldest=True)
            if request.status != MISS_MSHR:
                raise TbError(f"set {set_index} miss {index} answered {request.status}")
            requests.append(request)
        env.l2.hold = False
        env.l2.release()
        for request in requests:
            await env.wait_until(lambda: not env.mshr_busy(request.mshr), 200, "fill")
        for index, request in enumerate(requests):
            placed = await env.load(0, request.line, 1)
            if placed.result != "hit" or placed.way != expected[index]:
                raise TbError(f"set {set_index} held miss {index}: {placed.result} in way {placed.way}, "
                              f"expected way {expected[index]}")
    await finish(env)


# MSHR SHARING AND RESERVATION


@cocotb.test()
async def test_secondary_miss_merge(dut):
    env = await setup(dut, seed=17, hold=True)
    line = make_line(0x2468, 8)
    first = await env.miss(line)
    if first.status != MISS_MSHR:
        raise TbError(f"first miss answered {first.status}")
    for oldest in (False, True):
        again = await env.miss(line, oldest)
        if again.status != MISS_MSHR or again.mshr != first.mshr:
            raise TbError(f"secondary miss answered {again.status} {again.mshr}")
    store = await env.csb(line, new_data(env), 0x0F)
    if store.status != CSB_WR_MSHR or store.mshr != first.mshr:
        raise TbError(f"write to a line in flight answered {store.status} {store.mshr}")
    await env.tick(30)
    if len(a_requests(env, line)) != 1:
        raise TbError(f"{len(a_requests(env, line))} requests for one line")
    env.l2.hold = False
    env.l2.release()
    await env.wait_until(lambda: not env.mshr_busy(first.mshr), 100, "fill")
    for pipe in range(env.cfg["pipes"]):
        op = await env.load(pipe, line, 4)
        if op.result != "hit":
            raise TbError(f"load woken by the MSHR gave {op.result}")
    await finish(env)


@cocotb.test()
async def test_mshr_reservation(dut):
    env = await setup(dut, seed=18, hold=True)
    mshrs = env.cfg["mshrs"]
    lines = [make_line(0x9000 + index, index) for index in range(mshrs + 4)]
    taken = set()
    for index in range(mshrs - 2):
        request = await env.miss(lines[index])
        if request.status != MISS_MSHR or request.mshr in taken:
            raise TbError(f"miss {index} with free MSHRs answered {request.status} {request.mshr}")
        taken.add(request.mshr)
    if (await env.miss(lines[mshrs - 2])).status != MISS_FULL:
        raise TbError("a younger load took one of the last two MSHRs")
    store = await env.csb(lines[mshrs - 1], new_data(env), FULL_MASK)
    if store.status != CSB_WR_MSHR or store.mshr in taken:
        raise TbError(f"store buffer could not take the MSHR kept for it: {store.status}")
    taken.add(store.mshr)
    refused = await env.csb(lines[mshrs], new_data(env), FULL_MASK)
    if refused.status != CSB_WR_RETRY:
        raise TbError("store buffer took the MSHR kept for the oldest load")
    env.release_csb(refused.idx)
    if (await env.miss(lines[mshrs + 1])).status != MISS_FULL:
        raise TbError("a younger load took the last MSHR")
    oldest = await env.miss(lines[mshrs + 2], oldest=True)
    if oldest.status != MISS_MSHR or oldest.mshr in taken:
        raise TbError(f"oldest load could not take the last MSHR: {oldest.status}")
    if (await env.miss(lines[mshrs + 3], oldest=True)).status != MISS_FULL:
        raise TbError("an MSHR was given out beyond the file")
    merged = await env.miss(lines[0])
    if merged.status != MISS_MSHR or merged.mshr not in taken:
        raise TbError(f"secondary miss with the file full answered {merged.status}")
    merged_store = await env.csb(lines[1], new_data(env), 0xF)
    if merged_store.status != CSB_WR_MSHR:
        raise TbError(f"write to a line in flight with the file full answered {merged_store.status}")
    env.l2.hold = False
    env.l2.release()
    await finish(env)


@cocotb.test()
async def test_last_way_kept_for_oldest(dut):
    env = await setup(dut, seed=24, exclusive_p=0.0)
    ways = env.cfg["ways"]
    mshrs = env.cfg["mshrs"]
    set_index = 44
    resident = await fill_set(env, set_index, ways, 0x1100)
    env.l2.hold = True
    newcomers = [make_line(0x1180 + index, set_index) for index in range(ways + 1)]

    # Every way but one reserved. Where the MSHR rule leaves younger loads
    # fewer MSHRs than that, the oldest load reserves the rest.
    younger = min(ways - 1, mshrs - 3)
    for index, line in enumerate(newcomers[:ways - 1]):
        request = await env.miss(line, oldest=index >= younger)
        if request.status != MISS_MSHR:
            raise TbError(f"miss {index} with a free way answered {request.status}")
    mshrs_left = mshrs - (ways - 1)
    if mshrs_left < 3:
        env.dut._log.info("%s build: the MSHR rule alone already refuses the requests below",
                          env.build)

    refused = await env.miss(newcomers[ways - 1])
    if refused.status != MISS_FULL:
        raise TbError(f"younger miss took the last way: {refused.status}")
    store = await env.csb(newcomers[ways], new_data(env), FULL_MASK)
    if store.status != CSB_WR_RETRY:
        raise TbError(f"store buffer miss took the last way: {store.status}")
    env.release_csb(store.idx)
    left = [line for line in resident if (await env.load(0, line, 0)).result == "hit"]
    if len(left) != 1:
        raise TbError(f"{len(left)} resident lines left with {ways - 1} ways reserved")
    upgrade = await env.csb(left[0], new_data(env), 0xFF)
    if upgrade.status != CSB_WR_RETRY:
        raise TbError(f"Upgrade of the last unreserved way answered {upgrade.status}")
    env.release_csb(upgrade.idx)
    if mshrs_left >= 3:
        elsewhere = await env.miss(make_line(0x1190, set_index + 1))
        if elsewhere.status != MISS_MSHR:
            raise TbError(f"younger miss in another set answered {elsewhere.status}")

    # the oldest load finds the last way, and after that no way is left
    oldest = await env.miss(newcomers[ways - 1], oldest=True)
    if oldest.status != MISS_MSHR:
        raise TbError(f"oldest miss found no victim: {oldest.status}")
    await wait_for_a(env, newcomers[ways - 1])
    if (await env.load(0, left[0], 0)).result != "miss":
        raise TbError("the oldest miss did not take the last unreserved way")
    none_left = await env.miss(newcomers[ways], oldest=True)
    if none_left.status != MISS_FULL:
        raise TbError(f"miss with every way reserved answered {none_left.status}")

    env.l2.hold = False
    env.l2.release()
    await env.quiesce()
    for line in newcomers[:ways]:
        await read_all_banks(env, line)
    await finish(env)


# FINDING 6: FILL TAG WRITE AGAINST A LOAD TO THE OLD LINE


@cocotb.test()
async def test_fill_against_previous_occupant(dut):
    env = await setup(dut, seed=19, beat_gap=(2, 2), exclusive_p=0.5)
    ways = env.cfg["ways"]
    pipes = env.cfg["pipes"]
    offsets = range(-3, 13)
    targets = [("old", "new")] if pipes > 1 else [("old",), ("new",)]
    seen_new = {}
    for offset in offsets:
        for target in targets:
            await env.reset(2)
            env.l2.hold = False
            lines = await fill_set(env, 9, ways, 0xA00 + 0x40 * (offset + 4))
            newcomer = make_line(0xFF00 + offset + 4, 9)
            env.l2.hold = True
            request = await env.miss(newcomer, oldest=True)
            if request.status != MISS_MSHR:
                raise TbError(f"miss for the new line answered {request.status}")
            await wait_for_a(env, newcomer)
            previous = []
            for line in lines:
                if (await env.load(0, line, 0)).result == "miss":
                    previous.append(line)
            if len(previous) != 1:
                raise TbError(f"allocation evicted {previous}")
            old_line = previous[0]
            picks = {"old": old_line, "new": newcomer}

            def issue():
                return {name: env.issue_load(pipe, picks[name], 5)
                        for pipe, name in enumerate(target)}

            if offset < 0:
                loads = issue()
                await env.tick(-offset)
                env.l2.release()
            else:
                env.l2.release()
                await env.tick(offset)
                loads = issue()
            await env.wait_until(lambda: all(op.done for op in loads.values()), 50, "sweep loads")
            if "old" in loads and loads["old"].result != "miss":
                raise TbError(f"offset {offset}: load to the evicted line gave {loads['old'].result}")
            if "new" in loads:
                seen_new[offset] = loads["new"].result
            env.l2.hold = False
            await env.quiesce()
    results = [seen_new[offset] for offset in offsets]
    if "miss" not in results or results[-1] != "hit" or "nogrant" in results:
        raise TbError(f"sweep did not cross the fill: {results}")
    first_hit = results.index("hit")
    if "miss" in results[first_hit:]:
        raise TbError(f"new line missed again after it was visible: {results}")
    env.dut._log.info("new-line results by offset %s", dict(zip(offsets, results)))
    await finish(env)


# FILL BEATS AGAINST A STORE ON ONE DATA RAM


@cocotb.test()
async def test_fill_beat_store_collision(dut):
    env = await setup(dut, seed=20, beat_gap=(1, 1), exclusive_p=1.0)
    ways = env.cfg["ways"]
    retries = 0
    for offset in range(-2, 8):
        await env.reset(2)
        env.l2.hold = False
        filler = await fill_set(env, 21, ways - 1, 0xB00)
        probe = await env.load(0, make_line(0xBFF, 21), 0)
        free_ways = [way for way in range(ways) if not probe.valid_bits >> way & 1]
        if probe.result != "miss" or len(free_ways) != 1:
            raise TbError(f"set 21 should have one invalid way, has {free_ways}")
        free_way = free_ways[0]
        owners = await way_map(env, await fill_set(env, 20, ways, 0xC00))
        target = owners[free_way]
        incoming = make_line(0xBEE, 21)
        env.l2.hold = True
        request = await env.miss(incoming, oldest=True)
        if request.status != MISS_MSHR:
            raise TbError(f"miss answered {request.status}")
        await wait_for_a(env, incoming)
        data = new_data(env)
        if offset < 0:
            write = env.issue_csb(target, data, FULL_MASK)
            await env.tick(-offset)
            env.l2.release()
        else:
            env.l2.release()
            await env.tick(offset)
            write = env.issue_csb(target, data, FULL_MASK)
        await env.finish_request(write)
        if write.status == CSB_WR_RETRY:
            retries += 1
            await env.store(target, data, FULL_MASK, entry=write.idx)
        elif write.status != CSB_WR_DONE:
            raise TbError(f"write to an Exclusive line answered {write.status}")
        env.l2.hold = False
        await env.wait_until(lambda: not env.mshr_busy(request.mshr), 100, "fill")
        placed = await env.load(0, incoming, 0)
        if placed.result != "hit" or placed.way != free_way:
            raise TbError(f"fill went to way {placed.way}, the invalid way was {free_way}")
        await read_all_banks(env, incoming)
        await read_all_banks(env, target)
        for line in filler:
            await read_all_banks(env, line)
    if not retries:
        raise TbError("no write met a fill beat on its RAM across the sweep")
    env.dut._log.info("writes refused for a fill beat: %d", retries)
    await finish(env)


@cocotb.test()
async def test_refused_store_bounded(dut):
    """A store buffer write meets the fill beats of younger misses into its
    way (two, or one in the small build), whose grants are held and then
    released around it, and is sent again at once after each refusal. One
    more younger miss into the way is asked after the first refusal. Only
    grants requested before the refusal may refuse the write again, twice
    each at most, and the later miss's read waits until the write is done.
    The beat gap and the write's time against the release are swept until
    the write is refused twice or more with the later read held, which the
    test requires of its stimulus."""
    env = await setup(dut, seed=26, exclusive_p=1.0, latency=(2, 4), beat_gap=(0, 0))
    ways = env.cfg["ways"]
    target_set = 60
    target = make_line(0x1300, target_set)
    placed = await env.load_until_hit(0, target, 0)
    way = placed.way
    tags = iter(range(0x1340, 0x2000))

    # An empty set fills from way (set mod ways) upwards, so each set gives
    # one line bound for the target's way once the lines below it are in.
    # Sets that need the fewest such lines go first.
    sets = sorted((index for index in range(64) if index != target_set),
                  key=lambda index: (way - index) % ways)

    async def line_for_way():
        if not sets:
            raise TbError("no set left for a line bound for the target's way")
        set_index = sets.pop(0)
        for _ in range((way - set_index) % ways):
            await env.load_until_hit(0, make_line(next(tags), set_index), 0, oldest=False)
        return make_line(next(tags), set_index)

    # A younger miss leaves two MSHRs free, so the small build has room for
    # one earlier miss besides the later one.
    count = min(2, env.cfg["mshrs"] - 3)

    async def attempt(gap, delay):
        earlier = [await line_for_way() for _ in range(count)]
        later = await line_for_way()
        env.l2.beat_gap = (gap, gap)
        env.l2.hold = True
        for line in earlier:
            request = await env.miss(line)
            if request.status != MISS_MSHR:
                raise TbError(f"miss of {line:#x} answered {MISS_NAMES[request.status]}")
        for line in earlier:
            await wait_for_a(env, line)
        env.l2.hold = False
        data = new_data(env)
        if delay < 0:
            write = env.issue_csb(target, data, FULL_MASK)
            await env.tick(-delay)
            env.l2.release()
        else:
            env.l2.release()
            await env.tick(delay)
            write = env.issue_csb(target, data, FULL_MASK)

        # sent again at once after each refusal, as the store buffer does
        refusals = []
        held = None
        while True:
            await env.finish_request(write)
            if write.status == CSB_WR_DONE:
                break
            if write.status != CSB_WR_RETRY:
                raise TbError(f"write to an Exclusive line answered {write.status}")
            refusals.append(write.resp_cycle)
            if held is None:
                held = env.issue_miss(later)
            if len(refusals) > 8:
                raise TbError(f"write refused {len(refusals)} times")
            write = env.issue_csb(target, data, FULL_MASK, entry=write.idx)
        finished = write.resp_cycle
        if held is None:
            held = await env.miss(later)
        else:
            await env.finish_request(held)
        if held.status != MISS_MSHR:
            raise TbError(f"miss of {later:#x} answered {MISS_NAMES[held.status]}")
        sent = (await wait_for_a(env, later))[0]
        await env.quiesce()

        for line in earlier + [later]:
            op = await env.load(0, line, 0)
            if op.result != "hit" or op.way != way:
                raise TbError(f"{line:#x} gave {op.result} in way {op.way}, expected way {way}")
        await read_all_banks(env, target)
        if not refusals:
            return 0, False

        # Beats still to come at the first refusal, from requests already sent
        first = refusals[0]
        beats = 0
        for cycle, _op, _line, source in env.l2.a_log:
            if cycle > first:
                continue
            grants = [entry for entry in env.l2.d_log
                      if entry[2] == source and entry[0] > cycle and entry[1] == D_GRANT_DATA]
            beats += sum(1 for entry in grants[:2] if entry[0] >= first - 1)
        if len(refusals) - 1 > beats:
            raise TbError(f"write refused {len(refusals) - 1} times after the first, with {beats} "
                          "beats of earlier requests to come")
        if sent <= finished:
            raise TbError(f"read of {later:#x}, bound for way {way} and answered at "
                          f"{held.resp_cycle}, sent at {sent} while the write waited until "
                          f"{finished}")
        # A read answered a cycle or more before the write was done would have
        # left by then without the hold.
        held_read = held.resp_cycle + 1 < finished
        env.dut._log.info("beat gap %d, write sent %+d cycles from the release: refused %d "
                          "times over %d cycles, %d beats then due, later read answered %d and "
                          "sent %d cycles after the first refusal", gap, delay, len(refusals),
                          finished - first, beats, held.resp_cycle - first, sent - first)
        return len(refusals), held_read

    # The bound holds in every attempt. The sweep stops at the first one that
    # refuses the write twice and holds a read, and fails if none does.
    for gap in (3, 4, 2, 5):
        for delay in range(-2, 4):
            refusals, held_read = await attempt(gap, delay)
            if refusals >= 2 and held_read:
                await finish(env)
                return
    raise TbError("no attempt refused the write twice with a read held behind it")


# DATA READ ARBITRATION


@cocotb.test()
async def test_read_arbitration_by_age(dut):
    env = await setup(dut, seed=21)
    ways = env.cfg["ways"]
    lq = env.cfg["lq"]
    first = await way_map(env, await fill_set(env, 30, ways, 0xD00))
    second = await way_map(env, await fill_set(env, 31, ways, 0xE00))
    if env.cfg["pipes"] > 1:
        pointer_pairs = [(3, 10), (10, 3), (lq - 4, lq + 2), (lq + 2, lq - 4)]
        for way in range(ways):
            for bank in (0, 6):
                for ptr0, ptr1 in pointer_pairs:
                    op0 = env.issue_load(0, first[way], bank, ptr0)
                    op1 = env.issue_load(1, second[way], bank, ptr1)
                    await env.wait_until(lambda: op0.done and op1.done, 20, "paired loads")
                    older_first = env.older(ptr0, ptr1)
                    expected = ("hit", "nogrant") if older_first else ("nogrant", "hit")
                    if (op0.result, op1.result) != expected:
                        raise TbError(f"way {way} pointers {ptr0},{ptr1}: "
                                      f"{op0.result},{op1.result}")
                # one set, one RAM: the read is shared
                op0 = env.issue_load(0, first[way], bank, 5)
                op1 = env.issue_load(1, first[way], bank, 9)
                await env.wait_until(lambda: op0.done and op1.done, 20, "shared read")
                if (op0.result, op1.result) != ("hit", "hit"):
                    raise TbError(f"shared read gave {op0.result},{op1.result}")
                # different banks never collide
                op0 = env.issue_load(0, first[way], bank, 9)
                op1 = env.issue_load(1, second[way], bank + 1, 5)
                await env.wait_until(lambda: op0.done and op1.done, 20, "two banks")
                if (op0.result, op1.result) != ("hit", "hit"):
                    raise TbError(f"reads of two banks gave {op0.result},{op1.result}")
    else:
        env.dut._log.info("one load pipe: age order between pipes does not apply")
        for way in range(ways):
            op = await env.load(0, first[way], way % BANKS)
            if op.result != "hit":
                raise TbError(f"lone load gave {op.result}")
    if env.counts["unexplained_nogrant"]:
        raise TbError("a load lost its read with no older load and no controller read")

    # the controller's victim read goes ahead of loads on the same RAMs
    victims = await fill_set(env, 32, ways, 0xF00, dirty=True)
    newcomers = [make_line(0xF80 + index, 32) for index in range(ways)]
    written = len(env.l2.c_log)
    env.l2.hold = True
    # Fills held for all ways but one leave a single possible victim.
    for line in newcomers[:-1]:
        if (await env.miss(line, oldest=True)).status != MISS_MSHR:
            raise TbError("miss with free MSHRs was refused")
    await env.wait_until(lambda: len(env.l2.c_log) >= written + ways - 1, 300, "Writebacks")
    remaining = []
    for line in victims:
        op = await env.load(0, line, 0)
        if op.result == "hit":
            remaining.append(op)
    if len(remaining) != 1:
        raise TbError(f"{len(remaining)} lines left in a set with all other ways reserved")
    last = remaining[0]
    hammer_line = second[last.way]
    stop = []

    async def hammer(pipe):
        count = 0
        while not stop:
            env.issue_load(pipe, hammer_line, (count + 4 * pipe) % BANKS)
            count += 1
            await env.tick()

    before = env.counts["unexplained_nogrant"]
    tasks = [cocotb.start_soon(hammer(pipe)) for pipe in range(env.cfg["pipes"])]
    await env.tick(4)
    request = env.issue_miss(newcomers[-1], oldest=True)
    await env.finish_request(request)
    if request.status != MISS_MSHR:
        raise TbError(f"last miss answered {request.status}")
    await env.wait_until(lambda: any(entry[1] == last.line for entry in env.l2.c_log), 200,
                         "Writeback of the last line")
    stop.append(True)
    await env.tick(5)
    held_off = env.counts["unexplained_nogrant"] - before
    if not held_off:
        raise TbError("no load on the victim's way lost its read to the controller")
    env.dut._log.info("loads held off by the controller: %d", held_off)
    for task in tasks:
        if not task.done():
            raise TbError("hammer did not stop")
    env.l2.hold = False
    env.l2.release()
    await finish(env)


# RESET AND RANDOM TRAFFIC


class Traffic:
    """Random loads, misses and store buffer writes over a small line pool."""

    def __init__(self, env, sets, tags_per_set, store_p=0.3, oldest_p=0.2, probe_p=0.0,
                 head_p=0.0):
        self.env = env
        self.lines = [make_line(0x20000 + tag * 0x35, set_index)
                      for set_index in sets for tag in range(tags_per_set)]
        self.store_p = store_p
        self.oldest_p = oldest_p
        self.probe_p = probe_p
        self.head_p = head_p
        self.running = False
        self.tasks = []

    def start(self):
        self.running = True
        for pipe in range(self.env.cfg["pipes"]):
            self.tasks.append(cocotb.start_soon(self._guard(self._loads(pipe))))
        for _slot in range(3):
            self.tasks.append(cocotb.start_soon(self._guard(self._stores())))
        if self.probe_p:
            self.tasks.append(cocotb.start_soon(self._guard(self._probes())))

    async def stop(self):
        self.running = False
        await self.env.wait_until(lambda: all(task.done() for task in self.tasks), 4000,
                                  "traffic to drain")
        self.tasks = []

    async def _guard(self, coroutine):
        try:
            await coroutine
        except TbError as exc:
            if self.env.error is None:
                self.env.error = exc

    async def _loads(self, pipe):
        env = self.env
        rng = env.rng
        pending = []
        while self.running or pending:
            if self.running and rng.random() < 0.6:
                pending.append(env.issue_load(pipe, rng.choice(self.lines), rng.randrange(BANKS)))
            for op in [op for op in pending if op.done]:
                pending.remove(op)
                if op.result == "miss" and self.running and rng.random() < 0.7:
                    oldest = rng.random() < self.oldest_p
                    # With head_p set, an oldest miss also names its load as
                    # the oldest one, which holds back its CompAck.
                    if oldest and self.head_p and env.oldest_ptr is None:
                        env.oldest_ptr = op.ptr
                    env.issue_miss(op.line, oldest=oldest, idx=op.ptr)
                if op.ptr == env.oldest_ptr and (op.result == "hit" or rng.random() < 0.1):
                    env.oldest_ptr = None
            await env.tick()
        if pipe == 0:
            env.oldest_ptr = None

    async def _stores(self):
        env = self.env
        rng = env.rng
        while self.running:
            if rng.random() < self.store_p:
                line = rng.choice(self.lines)
                mask = rng.choice([FULL_MASK, rng.getrandbits(64), 0xFF << 8 * rng.randrange(8)])
                data = new_data(env)
                head = rng.random() < self.head_p
                request = await env.csb(line, data, mask or 1, head=head)
                # A refused entry is sent again, as the store buffer does.
                while request.status == CSB_WR_RETRY:
                    await env.tick(rng.randrange(3))
                    request = await env.csb(line, data, mask or 1, request.idx, head)
                if request.status == CSB_WR_MSHR:
                    mshr = request.mshr
                    await env.wait_until(lambda: not env.mshr_busy(mshr) or not self.running,
                                         3000, "MSHR for a store")
            await env.tick(rng.randrange(1, 6))

    async def _probes(self):
        env = self.env
        rng = env.rng
        while self.running:
            if rng.random() < self.probe_p and len(env.l2.probes) < 8:
                env.l2.probe(rng.choice(self.lines), rng.random() < 0.6)
            await env.tick()

    async def read_back(self):
        for line in self.lines:
            await self.env.load_until_hit(0, line, self.env.rng.randrange(BANKS), strict=False)


@cocotb.test()
async def test_reset_in_traffic(dut):
    env = await setup(dut, seed=22, latency=(2, 9), beat_gap=(0, 3), c_ready_p=0.7)
    traffic = Traffic(env, sets=(4, 5), tags_per_set=env.cfg["ways"] + 2, probe_p=0.04)
    for round_index in range(3):
        traffic.start()
        await env.tick(env.rng.randrange(150, 400))
        first = {}

        def first_cycle():
            first["load"] = env.issue_load(0, traffic.lines[0], 3)
            first["miss"] = env.issue_miss(traffic.lines[1], oldest=True)
            first["csb"] = env.issue_csb(make_line(0x31337, 6), new_data(env), FULL_MASK)
            first["probe"] = env.l2.probe(make_line(0x31338, 7), True)
            first["cycle"] = env.cycle + 1

        traffic.running = False
        await env.reset(env.rng.randrange(1, 4), after=first_cycle)
        await env.wait_until(lambda: all(first[k].done for k in ("load", "miss", "csb")), 50,
                             "first accesses after reset")
        if first["load"].result != "miss" or first["load"].valid_bits:
            raise TbError(f"load after reset saw valid ways {first['load'].valid_bits:#x}")
        if first["miss"].accept_cycle != first["cycle"]:
            raise TbError(f"miss in the first cycle after reset accepted at "
                          f"{first['miss'].accept_cycle}, not {first['cycle']}")
        if first["probe"].accept_cycle != first["cycle"]:
            raise TbError(f"probe in the first cycle after reset accepted at "
                          f"{first['probe'].accept_cycle}, not {first['cycle']}")
        if first["miss"].status != MISS_MSHR or first["csb"].status != CSB_WR_MSHR:
            raise TbError(f"first requests after reset answered {first['miss'].status}, "
                          f"{first['csb'].status}")
        await traffic.stop()
        env.dut._log.info("round %d: reset at cycle %d", round_index, first["cycle"] - 1)
    traffic.start()
    await env.tick(400)
    await traffic.stop()
    await env.quiesce()
    await traffic.read_back()
    await finish(env)


@cocotb.test()
async def test_random_traffic(dut):
    env = await setup(dut, seed=23)
    phases = [
        dict(latency=(2, 6), beat_gap=(0, 1), c_ready_p=1.0, a_ready_p=1.0, exclusive_p=0.5),
        dict(latency=(10, 40), beat_gap=(0, 6), c_ready_p=0.3, a_ready_p=0.5, exclusive_p=0.2),
        dict(latency=(1, 3), beat_gap=(0, 0), c_ready_p=0.8, a_ready_p=0.9, exclusive_p=0.9),
    ]
    traffic = Traffic(env, sets=(1, 2, 40), tags_per_set=env.cfg["ways"] + 3, store_p=0.5)
    for phase in phases:
        for name, value in phase.items():
            setattr(env.l2, name, value)
        traffic.start()
        await env.tick(2500)
        await traffic.stop()
        await env.quiesce()
        await traffic.read_back()
    for key in ("alloc", "merge", "present", "done"):
        if not env.counts[key]:
            raise TbError(f"random traffic produced no {key} answer")
    if len(env.l2.c_log) < 5:
        raise TbError(f"random traffic produced only {len(env.l2.c_log)} Writebacks")
    await finish(env)


# PROBES


async def send_probe(env, line, invalidate, limit=300):
    probe = env.l2.probe(line, invalidate)
    await env.wait_until(lambda: probe.done, limit, f"answer to the probe of {line:#x}")
    return probe


def events_for(env, line, since):
    return [entry for entry in env.event_log if entry[1] == line and entry[0] >= since]


def acks_for(env, line, source, since=0):
    return [entry[0] for entry in env.l2.e_log
            if entry[1] == line and entry[2] == source and entry[0] >= since]


async def steady_loads(env, line, flag, pipe=0):
    """A load to the line in every cycle until the flag is set. The testbench
    fails any of them that hits with its E1 at or after an invalidating event."""
    while not flag["stop"]:
        env.issue_load(pipe, line, env.rng.randrange(BANKS))
        await env.tick()


@cocotb.test()
async def test_probe_array_states(dut):
    env = await setup(dut, seed=30)
    cases = [(state, invalidate) for state in ("S", "E", "M", "I") for invalidate in (True, False)]
    for index, (state, invalidate) in enumerate(cases):
        line = make_line(0x500 + index, 20 + index)
        if state in ("S", "E"):
            env.l2.exclusive_p = 1.0 if state == "E" else 0.0
            await env.load_until_hit(0, line, 0)
        elif state == "M":
            await env.store(line, new_data(env), FULL_MASK)
        start = env.cycle
        flag = {"stop": False}
        loads = cocotb.start_soon(steady_loads(env, line, flag))
        probe = await send_probe(env, line, invalidate)
        flag["stop"] = True
        await loads
        await env.tick(4)
        name = f"{state} line, {'ProbeInvalidate' if invalidate else 'ProbeShared'}"
        expected = C_PROBE_ACK_DATA if state == "M" else C_PROBE_ACK
        if probe.answer != expected:
            raise TbError(f"{name}: answered {probe.answer}, expected {expected}")
        changes = state != "I" and (invalidate or state != "S")
        events = events_for(env, line, start)
        if changes and [entry[2] for entry in events] != [int(invalidate)]:
            raise TbError(f"{name}: line events {events}, expected one with invalid={int(invalidate)}")
        if not changes and events:
            raise TbError(f"{name}: line events {events} without a state change")
        op = await env.load(0, line, 1)
        if op.result == "nogrant":
            op = await env.load(0, line, 1)
        present = state != "I" and not invalidate
        if (op.result == "hit") != present:
            raise TbError(f"{name}: load after the probe gave {op.result}")
        if present and state != "S":
            # Shared now, so a write needs an Upgrade.
            sent = len(a_requests(env, line))
            await env.store(line, new_data(env), 0xFF)
            upgrade = a_requests(env, line)[sent:]
            if [entry[1] for entry in upgrade] != [A_UPGRADE]:
                raise TbError(f"{name}: write after the probe sent {upgrade}")
            await read_all_banks(env, line)
    await finish(env)


@cocotb.test()
async def test_probe_mshr_before_grant(dut):
    env = await setup(dut, seed=31)
    for index, invalidate in enumerate((True, False)):
        line = make_line(0x610 + index, 30 + index)
        env.l2.hold = True
        request = await env.miss(line, oldest=True)
        if request.status != MISS_MSHR:
            raise TbError(f"miss answered {request.status}")
        await wait_for_a(env, line)
        start = env.cycle
        probe = await send_probe(env, line, invalidate)
        if probe.answer != C_PROBE_ACK:
            raise TbError(f"probe of a line being read answered {probe.answer}")
        if events_for(env, line, start):
            raise TbError("line event for a line that is only being read")
        if not env.mshr_busy(request.mshr):
            raise TbError("the probe ended the read")
        env.l2.hold = False
        env.l2.release()
        await env.wait_until(lambda: not env.mshr_busy(request.mshr), 200, "fill")
        grants = [entry[0] for entry in env.l2.grant_log if entry[2] == line]
        if not grants or grants[-1] <= probe.answer_cycle:
            raise TbError("grant before the probe answer")
        await env.load_until_hit(0, line, 2)
    # A probe on B just after the request: the L2 holds the grant until the
    # answer has left.
    line = make_line(0x620, 33)
    request = env.issue_miss(line, oldest=True)
    await wait_for_a(env, line)
    probe = await send_probe(env, line, True)
    await env.finish_request(request)
    await env.wait_until(lambda: not env.mshr_busy(request.mshr), 200, "fill")
    await env.load_until_hit(0, line, 5)
    await finish(env)


@cocotb.test()
async def test_probe_writeback_before_it_leaves(dut):
    """Two dirty victims wait for C, one on the channel and one in the other
    buffer. Probes to both are answered ProbeAck, each after its Writeback."""
    env = await setup(dut, seed=32, wb_latency=(1, 3))
    ways = env.cfg["ways"]
    first_set = await fill_set(env, 14, ways, 0x700, dirty=True)
    second_set = await fill_set(env, 15, ways, 0x740, dirty=True)
    env.l2.c_ready_p = 0.0
    await env.miss(make_line(0x7F0, 14), oldest=True)
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 100, "first Writeback on C")
    first_victim = unsigned(env.dut.o_l2c_addr)
    await env.miss(make_line(0x7F1, 15), oldest=True)
    await env.tick(10)
    second_victim = None
    for line in second_set:
        op = await env.load(0, line, 0)
        if op.result == "miss":
            second_victim = line
    if first_victim not in first_set or second_victim is None:
        raise TbError(f"victims {first_victim:#x} and {second_victim} not found")
    probes = [env.l2.probe(second_victim, True), env.l2.probe(first_victim, False)]
    await env.tick(30)
    if any(probe.done for probe in probes):
        raise TbError("a probe was answered while its Writeback waited")
    env.l2.c_ready_p = 1.0
    await env.wait_until(lambda: all(probe.done for probe in probes), 200, "probe answers")
    for probe in probes:
        writebacks = [entry[0] for entry in env.l2.c_log if entry[1] == probe.line]
        if probe.answer != C_PROBE_ACK or not writebacks or writebacks[0] >= probe.answer_cycle:
            raise TbError(f"probe of {probe.line:#x} answered {probe.answer} at "
                          f"{probe.answer_cycle}, Writebacks at {writebacks}")
    await finish(env)


@cocotb.test()
async def test_probe_writeback_after_it_left(dut):
    env = await setup(dut, seed=35, wb_latency=(1, 3))
    ways = env.cfg["ways"]
    lines = await fill_set(env, 16, ways, 0x780, dirty=True)
    env.l2.hold_wb_ack = True
    await env.load_until_hit(0, make_line(0x7F2, 16), 0)
    await env.wait_until(lambda: env.l2.c_log, 100, "Writeback of the victim")
    victim = env.l2.c_log[0][1]
    if victim not in lines:
        raise TbError(f"Writeback of {victim:#x}, which was not in the set")
    probe = await send_probe(env, victim, True)
    if probe.answer != C_PROBE_ACK:
        raise TbError(f"probe after the Writeback answered {probe.answer}")
    if probe.answer_cycle - probe.accept_cycle > 12:
        raise TbError(f"probe answered {probe.answer_cycle - probe.accept_cycle} cycles after "
                      "acceptance, waiting for something other than its Writeback")
    if not env.l2.held_wb:
        raise TbError("the WbAck was not held, so the test shows nothing")
    env.l2.hold_wb_ack = False
    env.l2.release_wb_acks()
    await finish(env)


@cocotb.test()
async def test_probe_upgrade_then_same_set_misses(dut):
    """A ProbeInvalidate takes the Shared copy of a line with an Upgrade out.
    Misses to the same set must leave the Upgrade's way alone, and the
    GrantData that answers the Upgrade fills it."""
    env = await setup(dut, seed=33, exclusive_p=0.0)
    ways = env.cfg["ways"]
    set_index = 44
    line = make_line(0x900, set_index)
    await env.load_until_hit(0, line, 1)
    env.l2.hold = True
    first = await env.csb(line, new_data(env), 0xFF)
    if first.status != CSB_WR_MSHR:
        raise TbError(f"write to a Shared line answered {first.status}")
    upgrade = await wait_for_a(env, line, 2)
    if upgrade[1] != A_UPGRADE:
        raise TbError(f"expected an Upgrade, got {upgrade}")
    start = env.cycle
    probe = await send_probe(env, line, True)
    if probe.answer != C_PROBE_ACK:
        raise TbError(f"probe of the Shared line answered {probe.answer}")
    if [entry[2] for entry in events_for(env, line, start)] != [1]:
        raise TbError(f"line events {events_for(env, line, start)}")
    op = await env.load(0, line, 1)
    if op.result == "hit":
        raise TbError("load hit the invalidated copy")
    for index in range(ways + 1):
        other = make_line(0x980 + index, set_index)
        request = await env.miss(other, oldest=True)
        if request.status != MISS_MSHR:
            raise TbError(f"same-set miss {index} answered {request.status}")
        await wait_for_a(env, other)
        await env.wait_until(lambda: any(m["source"] == request.mshr for m in env.l2.held), 50,
                             "held grant")
        env.l2.release(request.mshr)
        await env.wait_until(lambda: not env.mshr_busy(request.mshr), 200, "same-set fill")
    if not env.mshr_busy(first.mshr):
        raise TbError("the Upgrade ended before its grant")
    env.l2.hold = False
    env.l2.release()
    await env.wait_until(lambda: not env.mshr_busy(first.mshr), 200, "Upgrade grant")
    kinds = [entry[3] for entry in env.l2.grant_log if entry[1] == first.mshr and entry[2] == line]
    if kinds[-1:] != [D_GRANT_DATA]:
        raise TbError(f"Upgrade answered by {kinds}, expected GrantData")
    await env.store(line, new_data(env), FULL_MASK)
    await read_all_banks(env, line)
    await finish(env)


# COMPACK TIMING


async def fill_then_wait(env, request):
    await env.wait_until(lambda: not env.mshr_busy(request.mshr), 300, "fill")
    return env.cycle


@cocotb.test()
async def test_compack_store_buffer_head(dut):
    env = await setup(dut, seed=34)
    # head entry: CompAck after its next write
    line = make_line(0xA00, 50)
    data = new_data(env)
    first = await env.csb(line, data, FULL_MASK, head=True)
    if first.status != CSB_WR_MSHR:
        raise TbError(f"head write answered {first.status}")
    filled = await fill_then_wait(env, first)
    probe = env.l2.probe(line, True)
    await env.tick(12)
    if acks_for(env, line, first.mshr):
        raise TbError("CompAck before the head entry wrote")
    if probe.valid_cycle is not None:
        raise TbError("the L2 model probed between grant and CompAck")
    write = await env.csb(line, data, FULL_MASK, entry=first.idx, head=True)
    if write.status != CSB_WR_DONE:
        raise TbError(f"head write after the fill answered {write.status}")
    await env.wait_until(lambda: acks_for(env, line, first.mshr), 20, "CompAck after the write")
    ack = acks_for(env, line, first.mshr)[0]
    if not write.accept_cycle + 2 <= ack <= write.resp_cycle + 4:
        raise TbError(f"CompAck at {ack}, write accepted {write.accept_cycle}, "
                      f"answered {write.resp_cycle}")
    await env.wait_until(lambda: probe.done, 100, "probe after CompAck")
    if probe.answer != C_PROBE_ACK_DATA:
        raise TbError(f"probe after the head's write answered {probe.answer}")
    # not the head: CompAck at fill completion
    line = make_line(0xA01, 51)
    other = await env.csb(line, data, FULL_MASK, head=False)
    filled = await fill_then_wait(env, other)
    await env.wait_until(lambda: acks_for(env, line, other.mshr), 10, "CompAck at fill")
    if acks_for(env, line, other.mshr)[0] - filled > 2:
        raise TbError("CompAck of a non-head write came late")
    await env.store(line, data, FULL_MASK, entry=other.idx)
    # the head never comes back: CompAck after the bound
    line = make_line(0xA02, 52)
    idle = await env.csb(line, data, FULL_MASK, head=True)
    filled = await fill_then_wait(env, idle)
    await env.wait_until(lambda: acks_for(env, line, idle.mshr), ACK_WAIT_CYCLES + 20,
                         "CompAck after the wait limit")
    delay = acks_for(env, line, idle.mshr)[0] - filled
    if not ACK_WAIT_CYCLES <= delay <= ACK_WAIT_CYCLES + 4:
        raise TbError(f"CompAck {delay} cycles after the fill, limit {ACK_WAIT_CYCLES}")
    env.release_csb(idle.idx)
    await finish(env)


@cocotb.test()
async def test_compack_oldest_load(dut):
    env = await setup(dut, seed=36)
    lq = env.cfg["lq"]
    # the oldest load reads the line
    pointer = lq + 5
    env.oldest_ptr = pointer
    line = make_line(0xB00, 53)
    request = await env.finish_request(env.issue_miss(line, oldest=True, idx=pointer))
    if request.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {request.status}")
    await fill_then_wait(env, request)
    probe = env.l2.probe(line, True)
    # a younger load reading the line does not release it
    younger = await env.load(0, line, 3, ptr=pointer + 1)
    await env.tick(10)
    if younger.result != "hit" or acks_for(env, line, request.mshr):
        raise TbError(f"CompAck before the oldest load's read (younger load {younger.result})")
    op = await env.load(0, line, 2, ptr=pointer)
    if op.result != "hit":
        raise TbError(f"oldest load after the fill gave {op.result}")
    await env.wait_until(lambda: acks_for(env, line, request.mshr), 10, "CompAck after the read")
    ack = acks_for(env, line, request.mshr)[0]
    if ack <= op.e1_cycle + 1:
        raise TbError(f"CompAck at {ack} before the read in E2 at {op.e1_cycle + 1}")
    await env.wait_until(lambda: probe.done, 100, "probe after CompAck")
    # the oldest load leaves before using the line
    pointer = 9
    env.oldest_ptr = pointer
    line = make_line(0xB01, 54)
    request = await env.finish_request(env.issue_miss(line, oldest=True, idx=pointer))
    await fill_then_wait(env, request)
    await env.tick(8)
    if acks_for(env, line, request.mshr):
        raise TbError("CompAck while the oldest load is still there")
    left = env.cycle
    env.oldest_ptr = pointer + 1
    await env.wait_until(lambda: acks_for(env, line, request.mshr), 10, "CompAck after it left")
    if acks_for(env, line, request.mshr)[0] - left > 5:
        raise TbError("CompAck late after the oldest load left")
    # a load that is not the oldest: CompAck at fill completion
    env.oldest_ptr = 3
    line = make_line(0xB02, 55)
    request = await env.finish_request(env.issue_miss(line, oldest=False, idx=7))
    filled = await fill_then_wait(env, request)
    await env.wait_until(lambda: acks_for(env, line, request.mshr), 10, "CompAck at fill")
    if acks_for(env, line, request.mshr)[0] - filled > 2:
        raise TbError("CompAck of a younger load's grant came late")
    env.oldest_ptr = None
    await finish(env)


@cocotb.test()
async def test_random_probes(dut):
    env = await setup(dut, seed=37)
    phases = [
        dict(latency=(2, 6), beat_gap=(0, 1), c_ready_p=1.0, a_ready_p=1.0, exclusive_p=0.5),
        dict(latency=(10, 40), beat_gap=(0, 6), c_ready_p=0.3, a_ready_p=0.5, exclusive_p=0.2),
        dict(latency=(1, 3), beat_gap=(0, 0), c_ready_p=0.8, a_ready_p=0.9, exclusive_p=0.9),
    ]
    traffic = Traffic(env, sets=(1, 2, 40), tags_per_set=env.cfg["ways"] + 3, store_p=0.5,
                      probe_p=0.08, head_p=0.5, oldest_p=0.3)
    for phase in phases:
        for name, value in phase.items():
            setattr(env.l2, name, value)
        traffic.start()
        await env.tick(3000)
        await traffic.stop()
        await env.quiesce()
        await traffic.read_back()
    answers = [probe.answer for probe in env.l2.probe_log]
    if answers.count(C_PROBE_ACK_DATA) < 5 or answers.count(C_PROBE_ACK) < 20:
        raise TbError(f"random probes gave {answers.count(C_PROBE_ACK_DATA)} ProbeAckData and "
                      f"{answers.count(C_PROBE_ACK)} ProbeAck answers")
    invalid = [entry for entry in env.event_log if entry[2]]
    shared = [entry for entry in env.event_log if not entry[2]]
    if len(invalid) < 20 or not shared:
        raise TbError(f"random probes gave {len(invalid)} invalidating and {len(shared)} "
                      "downgrading line events")
    env.dut._log.info("probes %d, line events %d, longest wait for B ready %d cycles with C ready",
                      len(answers), len(env.event_log), env.b_wait_max)
    await finish(env)


@cocotb.test()
async def test_probes_during_slow_grant_of_oldest(dut):
    """The L2 sends beat 0 of the grant that the oldest load sleeps on and
    holds beat 1 for 70, 100 or 150 idle cycles. In the cycle after beat 0 it
    offers a ProbeInvalidate to another line of the set, then five to lines
    of other sets, each as soon as the previous one is accepted. With C
    always ready, every probe must be accepted within 64 cycles."""
    env = await setup(dut, seed=76, latency=(30, 30), c_ready_p=1.0, a_ready_p=1.0)
    set_index = 5
    index = 12
    waits = {}
    for round_index, gap in enumerate((70, 100, 150)):
        env.l2.beat_gap = (0, 0)
        base = 0x6000 + 0x100 * round_index
        pages = [[make_line(base + page, other) for other in range(16)] for page in range(2)]
        for line in pages[0] + pages[1]:
            await env.load_until_hit(0, line, 0)
        targets = [pages[page][other] for page in range(2) for other in range(16)
                   if other != set_index][:5]
        env.l2.beat_gap = (gap, gap)
        env.oldest_ptr = index
        line = make_line(base + 2, set_index)
        request = await env.finish_request(env.issue_miss(line, oldest=True, idx=index))
        if request.status != MISS_MSHR:
            raise TbError(f"oldest miss answered {MISS_NAMES[request.status]}")
        env.oldest_wait = (line, True, request.mshr)
        first_beats = []

        def beat_zero():
            beats = [entry[0] for entry in env.l2.d_log if entry[0] == env.cycle
                     and entry[1] == D_GRANT_DATA and entry[2] == request.mshr and entry[3] == 0]
            if beats:
                env.hooks.remove(beat_zero)
                first_beats.append(beats[0])
                probes.append(env.l2.probe(pages[1][set_index], True))

        def next_probe():
            if probes and probes[-1].accept_cycle is not None and len(probes) < 6:
                probes.append(env.l2.probe(targets[len(probes) - 1], True))

        probes = []
        env.hooks += [beat_zero, next_probe]
        await env.wait_until(lambda: len(probes) == 6 and all(probe.done for probe in probes),
                             gap + 600, "answers to the six probes")
        env.hooks.remove(next_probe)
        if probes[0].valid_cycle != first_beats[0] + 1:
            raise TbError(f"first probe offered in cycle {probes[0].valid_cycle}, beat 0 came in "
                          f"{first_beats[0]}")
        waits[gap] = [probe.accept_cycle - probe.valid_cycle for probe in probes]
        env.dut._log.info("beats %d cycles apart: waits for B ready %s", gap, waits[gap])
        await env.wait_until(lambda: not env.mshr_busy(request.mshr), gap + 200, "oldest fill")
        env.oldest_wait = None
        env.oldest_ptr = None
        await env.quiesce()
    over = {gap: wait for gap, wait in waits.items() if max(wait) > 64}
    if over:
        raise TbError(f"probes waited past 64 cycles with C ready: {over}")
    await finish(env)


@cocotb.test()
async def test_write_while_compack_owed(dut):
    """A write to a Shared line whose grant still owes its CompAck sends no
    Upgrade until the CompAck has left, because the L2 allows one request
    per line."""
    env = await setup(dut, seed=38, exclusive_p=0.0)
    pointer = 12
    env.oldest_ptr = pointer
    line = make_line(0xC00, 56)
    request = await env.finish_request(env.issue_miss(line, oldest=True, idx=pointer))
    await fill_then_wait(env, request)
    refused = await env.csb(line, new_data(env), 0xFF)
    if refused.status != CSB_WR_RETRY:
        raise TbError(f"write before the CompAck answered {refused.status}")
    if len(a_requests(env, line)) != 1:
        raise TbError("a second request for the line went out before the CompAck")
    env.release_csb(refused.idx)
    env.oldest_ptr = None
    await env.wait_until(lambda: acks_for(env, line, request.mshr), 10, "CompAck")
    await env.store(line, new_data(env), 0xFF)
    if [entry[1] for entry in a_requests(env, line)] != [A_READ_SHARED, A_UPGRADE]:
        raise TbError(f"requests {a_requests(env, line)}")
    await finish(env)


@cocotb.test()
async def test_probe_before_upgrade_leaves(dut):
    """A probe takes the Shared copy while the Upgrade waits behind another
    request for channel A. The request that leaves is ReadUnique."""
    env = await setup(dut, seed=39, exclusive_p=0.0)
    line = make_line(0xD00, 57)
    await env.load_until_hit(0, line, 1)
    env.l2.a_ready_p = 0.0
    blocker = make_line(0xD01, 58)
    await env.miss(blocker, oldest=True)
    await env.wait_until(lambda: unsigned(env.dut.o_l2a_valid), 50, "blocking request on A")
    write = await env.csb(line, new_data(env), 0xFF)
    if write.status != CSB_WR_MSHR:
        raise TbError(f"write to the Shared line answered {write.status}")
    probe = await send_probe(env, line, True)
    if probe.answer != C_PROBE_ACK:
        raise TbError(f"probe answered {probe.answer}")
    env.l2.a_ready_p = 1.0
    await env.wait_until(lambda: not env.mshr_busy(write.mshr), 200, "fill of the line")
    sent = [entry[1] for entry in a_requests(env, line)]
    if sent != [A_READ_SHARED, A_READ_UNIQUE]:
        raise TbError(f"requests for the line {sent}, expected ReadShared then ReadUnique")
    await env.store(line, new_data(env), FULL_MASK)
    await read_all_banks(env, line)
    await finish(env)


@cocotb.test()
async def test_compack_oldest_load_joins(dut):
    """The oldest load joins a younger load's MSHR before its grant. The
    CompAck then waits for the oldest load's read."""
    env = await setup(dut, seed=40)
    line = make_line(0xE00, 59)
    env.l2.hold = True
    younger = await env.finish_request(env.issue_miss(line, oldest=False, idx=20))
    if younger.status != MISS_MSHR:
        raise TbError(f"younger miss answered {younger.status}")
    await wait_for_a(env, line)
    pointer = 4
    env.oldest_ptr = pointer
    joined = await env.finish_request(env.issue_miss(line, oldest=True, idx=pointer))
    if joined.status != MISS_MSHR or joined.mshr != younger.mshr:
        raise TbError(f"oldest miss answered {joined.status} MSHR {joined.mshr}")
    env.l2.hold = False
    env.l2.release()
    await fill_then_wait(env, younger)
    await env.tick(10)
    if acks_for(env, line, younger.mshr):
        raise TbError("CompAck before the oldest load read the line")
    op = await env.load(0, line, 6, ptr=pointer)
    if op.result != "hit":
        raise TbError(f"oldest load gave {op.result}")
    await env.wait_until(lambda: acks_for(env, line, younger.mshr), 10, "CompAck after the read")
    env.oldest_ptr = None
    await finish(env)


@cocotb.test()
async def test_oldest_load_after_held_compack(dut):
    """A younger load is refused while the oldest load's filled MSHR still
    owes its CompAck, and becomes the oldest once that load has read its line.
    Like the load queue, it asks again only when a busy bit falls or no MSHR
    is busy, and the other MSHRs wait for their grants meanwhile. Its data
    must come within the L2 latency plus 24 cycles of it becoming the oldest."""
    latency = 30
    env = await setup(dut, seed=41, latency=(latency, latency), beat_gap=(0, 0))
    mshrs = env.cfg["mshrs"]

    # all but three MSHRs wait for grants that the L2 holds back
    env.l2.hold = True
    blockers = [make_line(0xF00 + index, index) for index in range(mshrs - 3)]
    for index, line in enumerate(blockers):
        request = await env.finish_request(env.issue_miss(line, idx=30 + index))
        if request.status != MISS_MSHR:
            raise TbError(f"blocking miss {index} answered {request.status}")
    for index in range(len(blockers)):
        await wait_for_a(env, blockers[index])
    env.l2.hold = False

    # the oldest load's grant is filled and held for its read
    first_ptr, second_ptr = 2, 3
    env.oldest_ptr = first_ptr
    first_line = make_line(0xF40, 40)
    first = await env.finish_request(env.issue_miss(first_line, oldest=True, idx=first_ptr))
    if first.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {first.status}")
    await fill_then_wait(env, first)

    second_line = make_line(0xF41, 41)
    refused = await env.finish_request(env.issue_miss(second_line, idx=second_ptr))
    if refused.status != MISS_FULL:
        raise TbError(f"younger miss with two MSHRs free answered {refused.status}")
    op = await env.load(0, first_line, 1, ptr=first_ptr)
    if op.result != "hit":
        raise TbError(f"oldest load after its fill gave {op.result}")
    env.oldest_ptr = second_ptr
    start = env.cycle

    # the refused load sleeps until a busy bit falls or none is busy
    bound = latency + 24
    data = None
    while data is None and env.cycle - start <= bound:
        before = env.busy
        await env.tick()
        if not (before & ~env.busy) and env.busy:
            continue
        request = await env.finish_request(env.issue_miss(second_line, oldest=True, idx=second_ptr))
        if request.status == MISS_FULL:
            continue
        if request.status == MISS_MSHR:
            await env.wait_until(lambda: not env.mshr_busy(request.mshr), 2 * bound, "fill")
        op = await env.load(0, second_line, 5, ptr=second_ptr)
        if op.result == "hit":
            data = env.cycle
    if data is None or data - start > bound:
        waited = "no data" if data is None else f"data after {data - start} cycles"
        raise TbError(f"load that became the oldest at {start}: {waited}, bound {bound}")
    env.dut._log.info("load that became the oldest had its data after %d cycles (bound %d)",
                      data - start, bound)

    env.oldest_ptr = None
    env.l2.release()
    await finish(env)


def plru_victim_touches(way, ways):
    """Ways to read, in order, so that tree-PLRU points its set at `way`: at
    each level, deepest first, one way of the subtree beside `way`."""
    levels = ways.bit_length() - 1
    touches = []
    for level in range(levels - 1, -1, -1):
        shift = levels - 1 - level
        touches.append(((way >> shift) ^ 1) << shift)
    return touches


@cocotb.test()
async def test_oldest_fill_way_kept_from_victims(dut):
    """While the oldest load's filled line waits for its read, a younger miss
    in another set does not evict from the same way. Its victim read would
    take that way's data RAM port from the oldest load."""
    env = await setup(dut, seed=42)
    ways = env.cfg["ways"]
    crowded_set = 46
    crowded = await fill_set(env, crowded_set, ways, 0x1500, dirty=True)
    by_way = await way_map(env, crowded)

    pointer = 6
    env.oldest_ptr = pointer
    line = make_line(0x1540, 47)
    request = await env.finish_request(env.issue_miss(line, oldest=True, idx=pointer))
    if request.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {request.status}")
    await fill_then_wait(env, request)
    younger_read = await env.load(0, line, 0, ptr=pointer + 1)
    if younger_read.result != "hit":
        raise TbError(f"younger load of the filled line gave {younger_read.result}")
    held_way = younger_read.way

    # make the held way the next victim of the crowded set
    for way in plru_victim_touches(held_way, ways):
        if (await env.load(0, by_way[way], 0, ptr=pointer + 2)).result != "hit":
            raise TbError(f"{by_way[way]:#x} expected present")
    if acks_for(env, line, request.mshr):
        raise TbError("CompAck before the oldest load read its line")

    since = env.cycle
    younger = await env.finish_request(env.issue_miss(make_line(0x1541, crowded_set), idx=pointer + 3))
    if younger.status != MISS_MSHR:
        raise TbError(f"younger miss answered {younger.status}")
    await env.tick(2)
    evicted = [entry[1] for entry in env.event_log if entry[0] >= since and entry[2]]
    if len(evicted) != 1 or evicted[0] not in by_way.values():
        raise TbError(f"eviction events {evicted} for one younger miss")
    victim_way = [way for way, resident in by_way.items() if resident == evicted[0]][0]
    if victim_way == held_way:
        raise TbError(f"younger miss evicted way {held_way} while the oldest load's fill there "
                      "waited for its read")

    op = await env.load(0, line, 3, ptr=pointer)
    if op.result != "hit":
        raise TbError(f"oldest load gave {op.result}")
    env.oldest_ptr = None
    await finish(env)


async def set_with_victim(env, set_index, base_tag, victim_index):
    """Fill a set with clean lines and point its PLRU at one of them."""
    ways = env.cfg["ways"]
    lines = await fill_set(env, set_index, ways, base_tag)
    by_way = await way_map(env, lines)
    victim_way = sorted(by_way)[victim_index]
    for way in plru_victim_touches(victim_way, ways):
        if (await env.load(0, by_way[way], 0)).result != "hit":
            raise TbError(f"{by_way[way]:#x} expected present")
    return by_way, by_way[victim_way]


def evictions(env, since):
    return [entry[1] for entry in env.event_log if entry[0] >= since and entry[2]]


@cocotb.test()
async def test_oldest_present_line_kept(dut):
    """A store buffer write right behind the oldest load's MISS_PRESENT answer
    does not evict that line before the load replays, although the line is
    the PLRU victim of its set."""
    env = await setup(dut, seed=66, exclusive_p=1.0)
    set_index = 58
    _, kept = await set_with_victim(env, set_index, 0x3200, 1)
    since = env.cycle
    present = env.issue_miss(kept, oldest=True, idx=5)
    write = env.issue_csb(make_line(0x3240, set_index), new_data(env), FULL_MASK)
    await env.finish_request(present)
    await env.finish_request(write)
    if present.status != MISS_PRESENT or write.status != CSB_WR_MSHR:
        raise TbError(f"answers {present.status} and {write.status}")
    await env.tick(2)
    evicted = evictions(env, since)
    if kept in evicted:
        raise TbError(f"the write evicted {kept:#x} right after it was answered present")
    if len(evicted) != 1:
        raise TbError(f"eviction events {evicted} for one write")
    await env.wait_until(lambda: not env.mshr_busy(write.mshr), 200, "fill of the write")
    await finish(env)


async def crowd_set(env, set_index, tags, count):
    """Misses of younger loads to new lines of one set, each waited for."""
    for _ in range(count):
        request = await env.miss(make_line(next(tags), set_index))
        if request.status == MISS_MSHR:
            mshr = request.mshr
            await env.wait_until(lambda: not env.mshr_busy(mshr), 300, "MSHR clear")
        else:
            await env.tick(4)


@cocotb.test()
async def test_oldest_wait_line_kept(dut):
    """The line that the load queue names for the oldest load is no victim of
    younger misses or store buffer writes. Once it is no longer named, the
    same traffic evicts it."""
    env = await setup(dut, seed=67, exclusive_p=1.0)
    ways = env.cfg["ways"]
    set_index = 59
    _, kept = await set_with_victim(env, set_index, 0x3300, 2)
    tags = iter(range(0x3340, 0x3400))
    env.oldest_wait = (kept, False, 0)
    since = env.cycle
    await crowd_set(env, set_index, tags, 2 * ways)
    await env.store(make_line(next(tags), set_index), new_data(env), FULL_MASK)
    if kept in evictions(env, since):
        raise TbError(f"{kept:#x} evicted while named as the oldest load's line")
    if len(evictions(env, since)) < ways:
        raise TbError(f"{len(evictions(env, since))} evictions, the traffic is too light")
    env.oldest_wait = None
    since = env.cycle
    await crowd_set(env, set_index, tags, 2 * ways)
    if kept not in evictions(env, since):
        raise TbError(f"{kept:#x} never evicted once no longer named")
    await finish(env)


@cocotb.test()
async def test_oldest_sleep_mshr_first(dut):
    """A store buffer write's MSHR that the oldest load sleeps on sends its
    ReadUnique ahead of a younger load's MSHR allocated before it, as if the
    oldest load had joined it as the oldest."""
    env = await setup(dut, seed=68)
    env.l2.a_ready_p = 0.0
    lines = [make_line(0xE40 + n, 60 + n) for n in range(3)]
    requests = []
    for n, line in enumerate(lines[:2]):
        requests.append(await env.finish_request(env.issue_miss(line, idx=20 + n)))
    data = new_data(env)
    requests.append(await env.csb(lines[2], data, FULL_MASK))
    if [request.status for request in requests] != [MISS_MSHR, MISS_MSHR, CSB_WR_MSHR]:
        raise TbError(f"answers {[request.status for request in requests]}")
    env.oldest_ptr = 22
    env.oldest_wait = (lines[2], True, requests[2].mshr)
    await env.tick(4)
    env.l2.a_ready_p = 1.0
    await wait_for_a(env, lines[1])
    await wait_for_a(env, lines[2])
    order = [a_requests(env, line)[0][0] for line in lines]
    if not order[0] < order[2] < order[1]:
        raise TbError(f"A requests taken at {order}, the slept-on ReadUnique not ahead of the "
                      "younger load's read")
    await env.wait_until(lambda: not env.mshr_busy(requests[2].mshr), 200, "fill of the write")
    env.oldest_wait = None
    env.oldest_ptr = None
    await env.store(lines[2], data, FULL_MASK)
    await finish(env)


@cocotb.test()
async def test_service_order_after_oldest_leaves(dut):
    """The store buffer write's MSHR that the oldest load sleeps on goes to
    the front only while that load is the oldest. Once the load queue names
    another oldest load, the waiting requests leave in allocation order."""
    env = await setup(dut, seed=69)
    env.l2.a_ready_p = 0.0
    lines = [make_line(0xE80 + n, 52 + n) for n in range(3)]
    requests = []
    for n, line in enumerate(lines[:2]):
        requests.append(await env.finish_request(env.issue_miss(line, idx=10 + n)))
    data = new_data(env)
    requests.append(await env.csb(lines[2], data, FULL_MASK))
    if [request.status for request in requests] != [MISS_MSHR, MISS_MSHR, CSB_WR_MSHR]:
        raise TbError(f"answers {[request.status for request in requests]}")
    env.oldest_ptr = 12
    env.oldest_wait = (lines[2], True, requests[2].mshr)
    await env.tick(4)
    env.oldest_wait = None
    env.oldest_ptr = 13
    await env.tick(4)
    env.l2.a_ready_p = 1.0
    for line in lines:
        await wait_for_a(env, line)
    order = [a_requests(env, line)[0][0] for line in lines]
    if not order[0] < order[1] < order[2]:
        raise TbError(f"A requests taken at {order}, not in allocation order once the load that "
                      "slept on the write's MSHR was no longer the oldest")
    await env.wait_until(lambda: not env.mshr_busy(requests[2].mshr), 200, "fill of the write")
    env.oldest_ptr = None
    await env.store(lines[2], data, FULL_MASK)
    await finish(env)


async def held_misses(env, set_index, tags, count):
    """Younger misses to new lines of one set, whose grants the L2 holds."""
    env.l2.hold = True
    requests = []
    for _ in range(count):
        request = await env.miss(make_line(next(tags), set_index))
        if request.status != MISS_MSHR:
            raise TbError(f"younger miss answered {request.status}")
        requests.append(request)
    for request in requests:
        await wait_for_a(env, request.line)
    return requests


def on_accept(env, request, action):
    """Run `action` once, in the cycle `request` is accepted."""

    def hook():
        if request.accept_cycle is not None:
            env.hooks.remove(hook)
            action()

    env.hooks.append(hook)


@cocotb.test()
async def test_oldest_miss_ahead_of_fills(dut):
    """The oldest load's miss request is taken once its set leaves C1 and C2,
    ahead of the fills of other MSHRs to that set. The request goes out at
    each cycle around two fills that follow each other into the set."""
    env = await setup(dut, seed=71, latency=(3, 3), beat_gap=(0, 0))
    set_index = 21
    tags = iter(range(0x5100, 0x5400))
    waits = []
    for offset in range(7):
        held = await held_misses(env, set_index, tags, 2)
        since = len(env.l2.grant_log)
        env.l2.hold = False
        env.l2.release()
        await env.wait_until(lambda: len(env.l2.grant_log) > since, 50, "first held grant")
        await env.tick(offset)
        oldest = await env.finish_request(env.issue_miss(make_line(next(tags), set_index), oldest=True))
        if oldest.status != MISS_MSHR:
            raise TbError(f"oldest miss answered {oldest.status}")
        waits.append(oldest.accept_cycle - oldest.drive_cycle)
        for request in held + [oldest]:
            await env.wait_until(lambda: not env.mshr_busy(request.mshr), 300, "fill")
        await env.quiesce()
    env.dut._log.info("oldest miss request waits %s", waits)
    if max(waits) > 2:
        raise TbError(f"oldest miss request waited {waits} cycles, more than its set's two stages")
    await finish(env)


@cocotb.test()
async def test_oldest_fill_set_reserved(dut):
    """From the grant of the MSHR that the oldest load sleeps on until its fill
    enters, store buffer writes to the same set wait. The fill completes as
    many cycles after the grant's last beat as with no writes."""
    env = await setup(dut, seed=72, latency=(3, 3), beat_gap=(0, 0), exclusive_p=1.0)
    set_index = 22
    residents = await fill_set(env, set_index, 2, 0x5600)
    tags = iter(range(0x5640, 0x5700))
    running = {"on": False}

    async def writes():
        rng = env.rng
        sent = []
        while running["on"] or sent:
            if running["on"] and len(env.csb_queue) < 2 and len(env.csb_held) < env.cfg["csb"]:
                sent.append(env.issue_csb(rng.choice(residents), new_data(env), FULL_MASK))
            for request in [request for request in sent if request.done]:
                sent.remove(request)
                if request.status == CSB_WR_RETRY:
                    env.release_csb(request.idx)
            await env.tick()

    latencies = []
    for round_index in range(8):
        env.l2.hold = True
        line = make_line(next(tags), set_index)
        request = await env.finish_request(env.issue_miss(line, oldest=True, idx=12))
        if request.status != MISS_MSHR:
            raise TbError(f"oldest miss answered {request.status}")
        await wait_for_a(env, line)
        env.oldest_ptr = 12
        env.oldest_wait = (line, True, request.mshr)
        task = None
        if round_index:
            running["on"] = True
            task = cocotb.start_soon(writes())
            await env.tick(round_index % 3)
        env.l2.hold = False
        env.l2.release()
        await env.wait_until(lambda: not env.mshr_busy(request.mshr), 200, "fill")
        last_beat = [entry[0] for entry in env.l2.grant_log if entry[1] == request.mshr][-1]
        latencies.append(env.cycle - last_beat)
        running["on"] = False
        if task is not None:
            await task
        env.oldest_wait = None
        env.oldest_ptr = None
        await env.quiesce()
    env.dut._log.info("last beat to busy bit low %s, the first with no writes", latencies)
    if any(latency != latencies[0] for latency in latencies):
        raise TbError(f"fills of the slept-on MSHR took {latencies} cycles after the last beat, "
                      f"{latencies[0]} with no store buffer writes")
    await finish(env)


async def fill_mshrs(env, tags):
    """Busy MSHRs with held grants until one is left for the oldest load."""
    env.l2.hold = True
    set_index = 0
    while True:
        set_index += 1
        request = await env.miss(make_line(next(tags), set_index))
        if request.status == MISS_FULL:
            break
    request = await env.csb(make_line(next(tags), set_index + 1), new_data(env), FULL_MASK)
    if request.status != CSB_WR_MSHR:
        raise TbError(f"store buffer write answered {request.status}")


@cocotb.test()
async def test_oldest_by_pointer_takes_last_mshr(dut):
    """A miss request that is not flagged oldest, from a load that becomes the
    oldest while the request is in C1, takes the last free MSHR. Without that
    pointer the same request is refused."""
    env = await setup(dut, seed=73)
    tags = iter(range(0x5800, 0x5900))
    await fill_mshrs(env, tags)
    line = make_line(next(tags), 30)
    refused = await env.finish_request(env.issue_miss(line, idx=9))
    if refused.status != MISS_FULL:
        raise TbError(f"younger miss answered {refused.status} with one MSHR free")
    request = env.issue_miss(line, idx=9)
    on_accept(env, request, lambda: setattr(env, "oldest_ptr", 9))
    await env.finish_request(request)
    if request.status != MISS_MSHR:
        raise TbError(f"miss of the load that became the oldest in C1 answered {request.status}")
    env.oldest_ptr = None
    env.l2.hold = False
    env.l2.release()
    await finish(env)


@cocotb.test()
async def test_oldest_by_pointer_present_line_kept(dut):
    """A load whose MISS_PRESENT request was sent before it became the oldest
    keeps its line from the store buffer write right behind it, as if it had
    been flagged oldest."""
    env = await setup(dut, seed=74, exclusive_p=1.0)
    set_index = 57
    _, kept = await set_with_victim(env, set_index, 0x3500, 1)
    since = env.cycle
    present = env.issue_miss(kept, idx=5)
    sent = {}

    def become_oldest():
        env.oldest_ptr = 5
        sent["write"] = env.issue_csb(make_line(0x3540, set_index), new_data(env), FULL_MASK)

    on_accept(env, present, become_oldest)
    await env.finish_request(present)
    write = await env.finish_request(sent["write"])
    if present.status != MISS_PRESENT or write.status != CSB_WR_MSHR:
        raise TbError(f"answers {present.status} and {write.status}")
    await env.tick(2)
    env.oldest_ptr = None
    evicted = evictions(env, since)
    if kept in evicted:
        raise TbError(f"the write evicted {kept:#x} of the load that became the oldest")
    await env.wait_until(lambda: not env.mshr_busy(write.mshr), 200, "fill of the write")
    await finish(env)


def at_cycle(env, cycle, action):
    """Run `action` once, at the end of `cycle`, so that what it sets is
    driven from the next cycle."""

    def hook():
        if env.cycle >= cycle:
            env.hooks.remove(hook)
            action()

    env.hooks.append(hook)


@cocotb.test()
async def test_removed_load_miss_loses_oldest_privileges(dut):
    """The oldest load's miss request is accepted, and a flush removes the
    load while the request is in C1 or C0. The LQ index then names the
    removed load for one more cycle and a new load after that, so the pointer
    still matches the request in C2. The request must be treated as a younger
    load's and leave the last free MSHR, which the new oldest load at the same
    index then takes."""
    env = await setup(dut, seed=75)
    tags = iter(range(0x5a00, 0x5b00))
    index = 9
    for stage, delay in (("C1", 1), ("C0", 0)):
        await fill_mshrs(env, tags)
        env.oldest_ptr = index
        line = make_line(next(tags), 31)
        removed = env.issue_miss(line, oldest=True, idx=index)
        if delay:
            on_accept(env, removed, lambda: env.kill_at.setdefault(env.cycle + delay, [index]))
        else:
            # The request is accepted in its first cycle, since its set is idle.
            env.kill_at[env.cycle + 1] = [index]
        await env.finish_request(removed)
        if delay == 0 and removed.accept_cycle != removed.drive_cycle:
            raise TbError("the removed load's request was not accepted in its first cycle")
        if removed.status != MISS_FULL:
            raise TbError(f"miss of a load removed with its request in {stage} answered "
                          f"{MISS_NAMES[removed.status]} with one MSHR free")
        new_load = await env.finish_request(env.issue_miss(make_line(next(tags), 32), oldest=True,
                                                           idx=index))
        if new_load.status != MISS_MSHR:
            raise TbError(f"the new oldest load's miss at the same index answered "
                          f"{MISS_NAMES[new_load.status]}")
        env.oldest_ptr = None
        env.l2.hold = False
        env.l2.release()
        await env.quiesce()
    await finish(env)


@cocotb.test()
async def test_oldest_read_follows_its_writeback(dut):
    """The oldest load misses on a line that another miss has just evicted
    dirty. Its Writeback waits in the second buffer, behind a probe answer on
    C and beside an older Writeback in the first buffer. Once C is ready that
    Writeback leaves right after the answer, and the read is taken on A in
    the cycle after its last beat."""
    env = await setup(dut, seed=75, latency=(3, 3), wb_latency=(1, 2))
    ways = env.cfg["ways"]
    probed = (await fill_set(env, 46, 1, 0x5c00, dirty=True))[0]
    await fill_set(env, 44, ways, 0x5a00, dirty=True)
    dirty = await fill_set(env, 45, ways - 1, 0x5b00, dirty=True)
    clean = make_line(0x5bf0, 45)
    await env.load_until_hit(0, clean, 0)
    by_way = await way_map(env, dirty + [clean])
    victim_way = next(way for way, line in sorted(by_way.items()) if line != clean)
    for way in plru_victim_touches(victim_way, ways):
        await env.load(0, by_way[way], 0)
    line = by_way[victim_way]

    # the probe answer holds C, then the two buffers fill behind it
    env.l2.c_ready_p = 0.0
    env.l2.probe(probed, True)
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 100, "probe answer on C")
    since = env.cycle
    younger = await env.miss(make_line(0x5aff, 44))
    evictor = await env.miss(make_line(0x5bfe, 45), oldest=True)
    if younger.status != MISS_MSHR or evictor.status != MISS_MSHR:
        raise TbError(f"misses answered {younger.status} and {evictor.status}")
    if line not in evictions(env, since):
        raise TbError(f"{line:#x} was not evicted by the miss in its set")
    await env.tick(8)
    oldest = await env.finish_request(env.issue_miss(line, oldest=True, idx=14))
    if oldest.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {oldest.status}")
    env.oldest_ptr = 14
    env.oldest_wait = (line, True, oldest.mshr)
    await env.tick(4)
    earlier = len(a_requests(env, line))
    if [entry for entry in env.l2.c_log if entry[0] >= since]:
        raise TbError("a Writeback left while C was stalled")

    release = env.cycle
    env.l2.c_ready_p = 1.0
    read = await wait_for_a(env, line, earlier + 1)
    order = [entry[1] for entry in env.l2.c_log if entry[0] >= release]
    last_beat = [entry[0] for entry in env.l2.c_log if entry[1] == line and entry[0] >= release][0]
    env.dut._log.info("Writebacks after the answer %s, read of %#x taken %d cycles after its "
                      "Writeback's last beat", [hex(entry) for entry in order], line,
                      read[0] - last_beat)
    if order[0] != line:
        raise TbError(f"Writebacks left in the order {[hex(entry) for entry in order]}, not "
                      f"{line:#x} first")
    if read[0] != last_beat + 1:
        raise TbError(f"read of {line:#x} taken {read[0] - last_beat} cycles after the last "
                      "beat of its Writeback")
    await env.wait_until(lambda: not env.mshr_busy(oldest.mshr), 200, "fill")
    env.oldest_wait = None
    env.oldest_ptr = None
    await finish(env)


@cocotb.test()
async def test_oldest_miss_reads_unread_victim(dut):
    """A store buffer write evicts line X dirty while no spare writeback
    buffer is free, so X stays in the data RAM for a later victim read. The
    oldest load then misses on X with one buffer free. Its miss reads X into
    that buffer, and its own dirty victim waits for a victim read of its own,
    so X's Writeback, which the load's read must follow, leaves C before
    that victim's."""
    env = await setup(dut, seed=76, latency=(3, 3), wb_latency=(1, 2))
    ways = env.cfg["ways"]
    await fill_set(env, 48, ways, 0x5d00, dirty=True)
    lines = await fill_set(env, 47, ways, 0x5e00, dirty=True)

    # the first buffer holds a Writeback stalled on C
    env.l2.c_ready_p = 0.0
    await env.miss(make_line(0x5dff, 48))
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 100, "Writeback on C")
    since = env.cycle
    write = await env.csb(make_line(0x5eff, 47), new_data(env), FULL_MASK)
    if write.status != CSB_WR_MSHR:
        raise TbError(f"store buffer write answered {write.status}")
    evicted = [line for line in evictions(env, since) if line in lines]
    if len(evicted) != 1:
        raise TbError(f"the write evicted {evicted}")
    line = evicted[0]
    await env.tick(6)
    since = env.cycle
    oldest = await env.finish_request(env.issue_miss(line, oldest=True, idx=14))
    if oldest.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {oldest.status}")
    own = [entry for entry in evictions(env, since) if entry in lines and entry != line]
    if len(own) != 1:
        raise TbError(f"the oldest load's miss evicted {own}")
    env.oldest_ptr = 14
    env.oldest_wait = (line, True, oldest.mshr)
    earlier = len(a_requests(env, line))
    await env.tick(4)

    release = env.cycle
    env.l2.c_ready_p = 1.0
    read = await wait_for_a(env, line, earlier + 1, 300)
    await env.wait_until(lambda: any(entry[1] == own[0] for entry in env.l2.c_log
                                     if entry[0] >= release), 300, "Writeback of the own victim")
    order = [entry[1] for entry in env.l2.c_log if entry[0] >= release]
    env.dut._log.info("Writebacks after C was released %s, read of %#x taken at %d",
                      [hex(entry) for entry in order], line, read[0])
    if order.index(line) > order.index(own[0]):
        raise TbError(f"Writebacks left in the order {[hex(entry) for entry in order]}, the oldest "
                      f"load's own victim {own[0]:#x} ahead of {line:#x}")
    await env.wait_until(lambda: not env.mshr_busy(oldest.mshr), 300, "fill")
    env.oldest_wait = None
    env.oldest_ptr = None
    await finish(env)


@cocotb.test()
async def test_oldest_mshr_reads_line_copy_first(dut):
    """A store buffer write evicts line X dirty while no spare writeback
    buffer is free, so X stays in the data RAM. A second write asks for X,
    and its MSHR waits for X's Writeback while its own dirty victim stays
    unread too. The oldest load then sleeps on that MSHR. Its read must
    follow X's Writeback but needs its own victim only buffered, so X is
    read first and its Writeback leaves C before that of the own victim."""
    env = await setup(dut, seed=77, latency=(3, 3), wb_latency=(1, 2))
    ways = env.cfg["ways"]
    await fill_set(env, 48, ways, 0x6d00, dirty=True)
    lines = await fill_set(env, 47, ways, 0x6e00, dirty=True)

    # the first buffer holds a Writeback stalled on C
    env.l2.c_ready_p = 0.0
    await env.miss(make_line(0x6dff, 48))
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 100, "Writeback on C")
    since = env.cycle
    write = await env.csb(make_line(0x6eff, 47), new_data(env), FULL_MASK)
    if write.status != CSB_WR_MSHR:
        raise TbError(f"store buffer write answered {write.status}")
    evicted = [line for line in evictions(env, since) if line in lines]
    if len(evicted) != 1:
        raise TbError(f"the write evicted {evicted}")
    line = evicted[0]
    await env.tick(6)

    since = env.cycle
    second = await env.csb(line, new_data(env), FULL_MASK)
    if second.status != CSB_WR_MSHR:
        raise TbError(f"store buffer write to {line:#x} answered {second.status}")
    own = [entry for entry in evictions(env, since) if entry in lines and entry != line]
    if len(own) != 1:
        raise TbError(f"the write to {line:#x} evicted {own}")
    await env.tick(6)
    if [entry for entry in env.l2.c_log if entry[0] >= since]:
        raise TbError("a Writeback left while C was stalled")

    oldest = await env.finish_request(env.issue_miss(line, oldest=True, idx=14))
    if oldest.status != MISS_MSHR or oldest.mshr != second.mshr:
        raise TbError(f"oldest miss answered {oldest.status} on MSHR {oldest.mshr}, not asleep on "
                      f"MSHR {second.mshr}")
    env.oldest_ptr = 14
    env.oldest_wait = (line, True, oldest.mshr)
    earlier = len(a_requests(env, line))
    await env.tick(4)

    release = env.cycle
    env.l2.c_ready_p = 1.0
    read = await wait_for_a(env, line, earlier + 1, 300)
    await env.wait_until(lambda: any(entry[1] == own[0] for entry in env.l2.c_log
                                     if entry[0] >= release), 300, "Writeback of the own victim")
    order = [entry[1] for entry in env.l2.c_log if entry[0] >= release]
    env.dut._log.info("Writebacks after C was released %s, read of %#x taken at %d",
                      [hex(entry) for entry in order], line, read[0])
    if line not in order or order.index(line) > order.index(own[0]):
        raise TbError(f"Writebacks left in the order {[hex(entry) for entry in order]}, the oldest "
                      f"load's own victim {own[0]:#x} ahead of {line:#x}")
    await env.wait_until(lambda: not env.mshr_busy(oldest.mshr), 300, "fill")
    env.oldest_wait = None
    env.oldest_ptr = None
    await finish(env)


@cocotb.test()
async def test_probe_answers_alternate_with_writebacks(dut):
    """A Writeback holds a stalled channel C while the other buffer takes a
    second dirty victim and a ProbeInvalidate of a Modified line makes a
    ProbeAckData due. Once C is ready, the answer and the waiting Writeback
    alternate with the message ahead of them."""
    env = await setup(dut, seed=78, latency=(3, 3), wb_latency=(1, 2))
    ways = env.cfg["ways"]
    first_set = await fill_set(env, 40, ways, 0x7a00, dirty=True)
    second_set = await fill_set(env, 41, ways, 0x7b00, dirty=True)
    probed = (await fill_set(env, 42, 1, 0x7c00, dirty=True))[0]

    # the first buffer's Writeback holds C
    env.l2.c_ready_p = 0.0
    first = await env.miss(make_line(0x7aff, 40))
    if first.status != MISS_MSHR:
        raise TbError(f"miss with both buffers free answered {first.status}")
    await env.wait_until(lambda: unsigned(env.dut.o_l2c_valid), 100, "Writeback on C")
    head = (unsigned(env.dut.o_l2c_opcode), unsigned(env.dut.o_l2c_addr))
    if head[0] != C_WRITEBACK or head[1] not in first_set:
        raise TbError(f"C shows opcode {head[0]} for {head[1]:#x}, not a Writeback of set 40")

    # a second Writeback and a probe answer wait behind it
    # Only the oldest load's miss may take the last buffer. Its read has left
    # on A, so the second Writeback holds back no read and has no priority.
    since = env.cycle
    second_line = make_line(0x7bff, 41)
    second = await env.miss(second_line, oldest=True)
    if second.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {second.status}")
    victims = [line for line in evictions(env, since) if line in second_set]
    if len(victims) != 1:
        raise TbError(f"the oldest miss evicted {victims}")
    await wait_for_a(env, second_line, limit=50)
    probe = env.l2.probe(probed, True)
    await env.wait_until(lambda: probed in evictions(env, since), 100, "probe of the Modified line")

    # The victim and the probed line are read in C3 and registered in C4.
    # Twenty more cycles make both messages due long before C is ready, so
    # the order below is the channel's choice and not a race.
    await env.tick(20)
    shown = (unsigned(env.dut.o_l2c_valid), unsigned(env.dut.o_l2c_opcode),
             unsigned(env.dut.o_l2c_addr), unsigned(env.dut.o_l2c_beat))
    left = [entry for entry in env.l2.c_log if entry[0] >= since]
    if shown != (1, C_WRITEBACK, head[1], 0) or probe.done or left:
        raise TbError(f"C changed while it was stalled: {shown}")

    release = env.cycle
    env.l2.c_ready_p = 1.0
    await env.wait_until(
        lambda: probe.done and any(entry[1] == victims[0] for entry in env.l2.c_log),
        100, "answer and both Writebacks")
    sent = sorted([(cycle, "Writeback", line) for cycle, line, _ in env.l2.c_log
                   if cycle >= release]
                  + [(probe.answer_cycle, "answer", probe.line)])
    order = [(kind, line) for _, kind, line in sent]

    # expected order: the stalled message, then the two kinds in turn
    expected = [("Writeback", head[1])]
    waiting = {"Writeback": [victims[0]], "answer": [probed]}
    while any(waiting.values()):
        turn = "answer" if expected[-1][0] == "Writeback" else "Writeback"
        if not waiting[turn]:
            turn = "Writeback" if turn == "answer" else "answer"
        expected.append((turn, waiting[turn].pop(0)))
    env.dut._log.info("C after release: %s", [(kind, hex(line)) for kind, line in order])
    if order != expected:
        raise TbError(f"C carried {[(kind, hex(line)) for kind, line in order]}, expected "
                      f"{[(kind, hex(line)) for kind, line in expected]}")
    if probe.answer != C_PROBE_ACK_DATA:
        raise TbError(f"probe of the Modified line answered {probe.answer}")
    await finish(env)


# ATOMICS


def dword_of(line, bank):
    return (line << 3) | bank


def statuses(tries):
    return [op.status for op in tries]


async def unique_line(env, line):
    """Bring the line in unique by an AMO swap of its own value."""
    op, _ = await env.atom(UOP_AMO, dword_of(line, 0), 0x0F, AMO_ADD, 0)
    return op


@cocotb.test()
async def test_atomic_lr_hit_and_miss(dut):
    env = await setup(dut, seed=50, exclusive_p=0.0)
    absent = make_line(0x2100, 9)
    op, tries = await env.atom(UOP_LR, dword_of(absent, 2), 0xFF)
    if statuses(tries) != [ATOM_MSHR, ATOM_DONE]:
        raise TbError(f"LR to an absent line answered {statuses(tries)}")
    if [entry[1] for entry in a_requests(env, absent)] != [A_READ_UNIQUE]:
        raise TbError(f"LR to an absent line sent {a_requests(env, absent)}")

    shared = make_line(0x2101, 10)
    await env.load_until_hit(0, shared, 0)
    op, tries = await env.atom(UOP_LR, dword_of(shared, 5), 0x0F)
    if statuses(tries) != [ATOM_MSHR, ATOM_DONE]:
        raise TbError(f"LR to a Shared line answered {statuses(tries)}")
    if [entry[1] for entry in a_requests(env, shared)] != [A_READ_SHARED, A_UPGRADE]:
        raise TbError(f"LR to a Shared line sent {a_requests(env, shared)}")

    sent = len(env.l2.a_log)
    for bank, mask in ((7, 0xF0), (0, 0xFF), (3, 0x0F)):
        op = await env.atom_once(UOP_LR, dword_of(absent, bank), mask)
        if op.status != ATOM_DONE or op.perform_cycle is not None:
            raise TbError(f"LR to a unique line answered {op.status}")
    if len(env.l2.a_log) != sent:
        raise TbError("LR to a unique line sent a request on A")
    await finish(env)


@cocotb.test()
async def test_atomic_sc_success_and_failure(dut):
    env = await setup(dut, seed=51, exclusive_p=1.0)
    line = make_line(0x2200, 11)
    await env.atom(UOP_LR, dword_of(line, 1), 0xFF)
    sc = await env.atom_once(UOP_SC, dword_of(line, 1), 0xFF, data=0x1122334455667788)
    if sc.status != ATOM_DONE or sc.sc_fail or sc.perform_cycle is None:
        raise TbError(f"SC after LR answered {sc.status} sc_fail={sc.sc_fail}")
    await read_all_banks(env, line)
    again = await env.atom_once(UOP_SC, dword_of(line, 1), 0xFF, data=0x99)
    if again.status != ATOM_DONE or not again.sc_fail:
        raise TbError("second SC succeeded, but every SC clears the reservation")

    absent = make_line(0x2201, 12)
    sent = len(env.l2.a_log)
    fail = await env.atom_once(UOP_SC, dword_of(absent, 0), 0x0F, data=5)
    if fail.status != ATOM_DONE or not fail.sc_fail:
        raise TbError(f"SC without a reservation answered {fail.status} sc_fail={fail.sc_fail}")
    await env.tick(10)
    if len(env.l2.a_log) != sent or env.busy:
        raise TbError("failed SC asked for its line")

    await env.atom(UOP_LR, dword_of(line, 3), 0xFF)
    other = make_line(0x2202, 13)
    await env.load_until_hit(0, other, 0)
    elsewhere = await env.atom_once(UOP_SC, dword_of(other, 0), 0xFF, data=1)
    if not elsewhere.sc_fail:
        raise TbError("SC to a line other than the reserved one succeeded")
    after = await env.atom_once(UOP_SC, dword_of(line, 3), 0xFF, data=2)
    if not after.sc_fail:
        raise TbError("SC succeeded after a failed SC cleared the reservation")

    await env.atom(UOP_LR, dword_of(line, 6), 0xF0)
    word = await env.atom_once(UOP_SC, dword_of(line, 6), 0xF0, data=0xFFFF_FFFF_DEAD_BEEF)
    if word.sc_fail:
        raise TbError("word SC in the upper half failed")
    await read_all_banks(env, line)
    await finish(env)


VALUES = [0, 1, 0x7FFF_FFFF, 0x8000_0000, 0xFFFF_FFFF, 0x0000_0001_FFFF_FFFF,
          0x7FFF_FFFF_FFFF_FFFF, 0x8000_0000_0000_0000, 0xFFFF_FFFF_FFFF_FFFF,
          0x8000_0000_7FFF_FFFF]


@cocotb.test()
async def test_atomic_amo_functions(dut):
    """Every function on a word in either half and on a dword. The old value
    and the memory written are checked against the model of the A extension."""
    env = await setup(dut, seed=52)
    line = make_line(0x2300, 14)
    await unique_line(env, line)
    rng = env.rng
    for func in range(len(AMO_NAMES)):
        for mask in (0x0F, 0xF0, 0xFF):
            pairs = [(rng.choice(VALUES), rng.choice(VALUES)) for _ in range(3)]
            pairs.append((rng.getrandbits(64), rng.getrandbits(64)))
            for old, operand in pairs:
                bank = rng.randrange(BANKS)
                await env.atom_once(UOP_AMO, dword_of(line, bank), 0xFF, AMO_SWAP, old)
                op = await env.atom_once(UOP_AMO, dword_of(line, bank), mask, func, operand)
                if op.status != ATOM_DONE or op.perform_cycle is None:
                    raise TbError(f"{AMO_NAMES[func]} mask {mask:#x} answered {op.status}")
                read = await env.load(rng.randrange(env.cfg["pipes"]), line, bank)
                if read.result == "nogrant":
                    read = await env.load(0, line, bank)
                if read.result != "hit":
                    raise TbError(f"read after {AMO_NAMES[func]} gave {read.result}")
    await finish(env)


@cocotb.test()
async def test_atomic_perform_then_cancel(dut):
    """A cancel in the perform cycle drops the write, and a cancel in any other
    cycle is ignored."""
    env = await setup(dut, seed=53, exclusive_p=1.0)
    env.cancel_noise = True
    line = make_line(0x2400, 15)
    await unique_line(env, line)
    for func, mask in ((AMO_ADD, 0xFF), (AMO_SWAP, 0x0F), (AMO_ADD, 0xF0)):
        kept = await env.atom_once(UOP_AMO, dword_of(line, 4), mask, func, 0x1234_5678_9ABC_DEF0)
        dropped = await env.atom_once(UOP_AMO, dword_of(line, 4), mask, func, 0x0F0F_0F0F,
                                      cancel=True)
        if kept.cancelled or not dropped.cancelled or dropped.status != ATOM_DONE:
            raise TbError("cancel was not taken in the perform cycle only")
        if dropped.resp_data != kept.new:
            raise TbError("cancelled AMO did not return the value in memory")
        await read_all_banks(env, line)
    await env.atom(UOP_LR, dword_of(line, 2), 0xFF)
    sc = await env.atom_once(UOP_SC, dword_of(line, 2), 0xFF, data=0x5555, cancel=True)
    if sc.sc_fail or not sc.cancelled:
        raise TbError("cancelled SC was not performed")
    await read_all_banks(env, line)
    # the line is Modified by the AMOs that were kept
    probe = await send_probe(env, line, True)
    if probe.answer != C_PROBE_ACK_DATA:
        raise TbError(f"probe after the AMOs answered {probe.answer}")
    if env.atom_counts["cancelled"] != 4:
        raise TbError(f"counts {env.atom_counts}")
    await finish(env)


@cocotb.test()
async def test_atomic_write_meets_fill_beat(dut):
    """A fill beat on the data RAM of the AMO's write delays the write by a
    cycle and loses neither. Each other set is first filled up to the way
    before the AMO's, so the fill of its next line lands on the AMO's RAM."""
    env = await setup(dut, seed=54, beat_gap=(0, 0), exclusive_p=1.0)
    ways = env.cfg["ways"]
    line = make_line(0x2500, 20)
    await unique_line(env, line)
    amo_way = (await env.load_until_hit(0, line, 0)).way
    delays = []
    for offset in range(10):
        set_index = 21 + offset
        invalid = set(range(ways))
        while first_invalid_way(set_index, invalid, ways) != amo_way:
            filler = await env.load_until_hit(0, make_line(0x2520 + 0x10 * len(invalid), set_index), 0)
            invalid.discard(filler.way)
        other = make_line(0x2510 + offset, set_index)
        env.l2.hold = True
        miss = await env.miss(other)
        if miss.status != MISS_MSHR:
            raise TbError(f"miss answered {miss.status}")
        await wait_for_a(env, other)
        op = env.issue_atom(UOP_AMO, dword_of(line, 1), 0xFF, AMO_ADD, 0x0101_0101_0101_0101 + offset)
        await env.wait_until(lambda: op.accept_cycle is not None, 20, "AMO accepted")
        await env.tick(offset)
        env.l2.hold = False
        env.l2.release()
        await env.wait_until(lambda: op.done, 50, "AMO answer")
        delays.append(op.resp_cycle - op.perform_cycle)
        await env.load_until_hit(0, other, 0)
        await read_all_banks(env, line)
    env.dut._log.info("perform to answer per release offset: %s", delays)
    if min(delays) != 2 or max(delays) < 3:
        raise TbError(f"no write was delayed by a fill beat: {delays}")
    await finish(env)


@cocotb.test()
async def test_atomic_probe_during_amo(dut):
    """A probe accepted while an AMO is in the controller waits for the write
    and then carries the new data."""
    env = await setup(dut, seed=55, exclusive_p=1.0)
    for index, invalidate in enumerate((True, False, True)):
        line = make_line(0x2600 + index, 30 + index)
        if index == 2:
            await env.store(line, new_data(env), FULL_MASK)
        else:
            await env.load_until_hit(0, line, 0)
        op = env.issue_atom(UOP_AMO, dword_of(line, 6), 0xFF, AMO_ADD, 0x77)
        probe = None

        def send_on_accept():
            nonlocal probe
            if probe is None and op.accept_cycle == env.cycle:
                probe = env.l2.probe(line, invalidate)

        env.hooks.append(send_on_accept)
        await env.wait_until(lambda: op.done and probe is not None and probe.done, 200,
                             "AMO and probe")
        env.hooks.remove(send_on_accept)
        if not probe.accept_cycle < op.resp_cycle < probe.answer_cycle:
            raise TbError(f"probe accepted {probe.accept_cycle}, answered {probe.answer_cycle}, "
                          f"AMO answered {op.resp_cycle}")
        if probe.answer != C_PROBE_ACK_DATA:
            raise TbError(f"probe after the AMO answered {probe.answer}")
    await finish(env)


@cocotb.test()
async def test_atomic_probe_waits_for_lr_window(dut):
    """A probe to the reserved line waits while the window is open and no
    longer, the probes behind it keep their order, and the SC then fails."""
    env = await setup(dut, seed=56, exclusive_p=1.0)
    line = make_line(0x2700, 40)
    behind = make_line(0x2701, 41)
    await env.load_until_hit(0, line, 0)
    await env.load_until_hit(0, behind, 0)
    lr = await env.atom_once(UOP_LR, dword_of(line, 0), 0xFF)
    first = env.l2.probe(line, True)
    second = env.l2.probe(behind, True)
    await env.wait_until(lambda: first.done and second.done, 3 * LR_WINDOW_CYCLES, "probes")
    opened = lr.accept_cycle + 2
    waited = first.answer_cycle - opened
    if not LR_WINDOW_CYCLES <= waited <= LR_WINDOW_CYCLES + 12:
        raise TbError(f"probe answered {waited} cycles after the window opened")
    if second.answer_cycle <= first.answer_cycle:
        raise TbError("the probe behind the reserved line's probe was answered first")
    env.dut._log.info("probe to the reserved line answered %d cycles after the LR", waited)
    await env.load_until_hit(0, line, 0)
    sc = await env.atom_once(UOP_SC, dword_of(line, 0), 0xFF, data=3)
    if not sc.sc_fail:
        raise TbError("SC succeeded after a probe took the reserved line")
    await finish(env)


@cocotb.test()
async def test_atomic_lr_with_probe_waiting(dut):
    """An LR whose line has a probe waiting in the queue opens no window. The
    reservation moves to it, which also ends the window of the earlier line."""
    env = await setup(dut, seed=57, exclusive_p=1.0)
    first_line = make_line(0x2800, 42)
    line = make_line(0x2801, 43)
    await env.load_until_hit(0, first_line, 0)
    await env.load_until_hit(0, line, 0)
    await env.atom_once(UOP_LR, dword_of(first_line, 0), 0xFF)
    blocked = env.l2.probe(first_line, False)
    waiting = env.l2.probe(line, True)
    await env.wait_until(lambda: waiting.accept_cycle is not None, 50, "probes accepted")
    lr = await env.atom_once(UOP_LR, dword_of(line, 2), 0xFF)
    if lr.status != ATOM_DONE:
        raise TbError(f"LR with a probe waiting answered {lr.status}")
    await env.wait_until(lambda: waiting.done, 3 * LR_WINDOW_CYCLES, "probe of the LR's line")
    late = waiting.answer_cycle - lr.accept_cycle
    if late > 24:
        raise TbError(f"probe of the LR's line answered {late} cycles after the LR")
    if not blocked.done or blocked.answer_cycle - lr.accept_cycle > 24:
        raise TbError("the earlier line's probe still waited for its window")
    sc = await env.atom_once(UOP_SC, dword_of(line, 2), 0xFF, data=4)
    if not sc.sc_fail:
        raise TbError("SC succeeded after the probe of its line")
    await finish(env)


@cocotb.test()
async def test_atomic_eviction_clears_reservation(dut):
    """The reserved line's way is no victim while the window is open. An
    eviction after the window clears the reservation, and the SC fails."""
    env = await setup(dut, seed=58, exclusive_p=1.0, latency=(2, 4))
    set_index = 44
    line = make_line(0x2900, set_index)
    await env.atom(UOP_LR, dword_of(line, 5), 0xFF)
    lr = env.atom_log[-1]
    window_end = lr.accept_cycle + 3 + LR_WINDOW_CYCLES
    tags = iter(range(0x2910, 0x2A00))
    allocated = 0

    async def one_miss():
        request = await env.miss(make_line(next(tags), set_index))
        if request.status == MISS_FULL:
            await env.tick(2)
        return request.status == MISS_MSHR

    while env.cycle < window_end - 8:
        allocated += await one_miss()
    if events_for(env, line, 0):
        raise TbError("the reserved line was evicted while its window was open")
    evicted = [entry for entry in env.event_log if entry[0] < window_end and entry[2]]
    if not evicted:
        raise TbError(f"{allocated} misses in the window evicted nothing, the test is too short")
    env.dut._log.info("%d misses and %d evictions in the window", allocated, len(evicted))
    for _ in range(16 * env.cfg["ways"]):
        if events_for(env, line, 0):
            break
        await one_miss()
    if not events_for(env, line, 0):
        raise TbError("the reserved line was never evicted after its window")
    sc = await env.atom_once(UOP_SC, dword_of(line, 5), 0xFF, data=6)
    if not sc.sc_fail:
        raise TbError("SC succeeded after its line was evicted")
    await finish(env)


@cocotb.test()
async def test_atomic_miss_dirty_victim(dut):
    """An LR or AMO that misses into a set of dirty lines writes back its
    victim with the victim's own data, which the L2 model compares with the
    line's stores. The miss before it is a store's, as in a set that is
    being replaced."""
    env = await setup(dut, seed=65, exclusive_p=1.0, latency=(2, 6))
    ways = env.cfg["ways"]
    for index, kind in enumerate((UOP_AMO, UOP_LR)):
        set_index = 54 + index
        lines = await fill_set(env, set_index, ways, 0x3100 + 0x40 * index, dirty=True)
        await env.store(make_line(0x3130 + 0x40 * index, set_index), bytes([0x55] * LINE_BYTES),
                        FULL_MASK)
        await env.tick(200)
        written = len(env.l2.c_log)
        line = make_line(0x3131 + 0x40 * index, set_index)
        _, tries = await env.atom(kind, dword_of(line, 1), 0xFF, AMO_ADD, 3)
        if statuses(tries) != [ATOM_MSHR, ATOM_DONE]:
            raise TbError(f"atomic to an absent line answered {statuses(tries)}")
        await env.wait_until(lambda: len(env.l2.c_log) > written, 100, "Writeback of the victim")
        victim = env.l2.c_log[written][1]
        if victim not in lines + [make_line(0x3130 + 0x40 * index, set_index)]:
            raise TbError(f"Writeback of {victim:#x}, which was not in the set")
    await finish(env)


@cocotb.test()
async def test_atomic_resv_clear(dut):
    env = await setup(dut, seed=59, exclusive_p=1.0)
    line = make_line(0x2A00, 45)
    await env.atom(UOP_LR, dword_of(line, 0), 0xFF)
    env.resv_clear_pulse = True
    await env.tick(2)
    probe = env.l2.probe(line, False)
    await env.wait_until(lambda: probe.done, 30, "probe after the clear")
    await env.atom(UOP_AMO, dword_of(line, 1), 0xFF, AMO_ADD, 1)
    await env.atom(UOP_LR, dword_of(line, 0), 0xFF)
    env.resv_clear_pulse = True
    await env.tick(2)
    sc = await env.atom_once(UOP_SC, dword_of(line, 0), 0xFF, data=7)
    if not sc.sc_fail:
        raise TbError("SC succeeded after atom_resv_clear")
    await finish(env)


@cocotb.test()
async def test_atomic_resv_clear_after_lr(dut):
    """atom_resv_clear at a distance from the LR's answer, as the sequencer
    sends it when a flush removes an LR that completed and has not retired.
    The window ends with the clear, so a probe held by it goes ahead, and an
    SC without a new LR fails. Without the clear the SC succeeds."""
    env = await setup(dut, seed=63, exclusive_p=1.0)
    line = make_line(0x2E00, 50)
    await env.load_until_hit(0, line, 0)
    for delay in (0, 1, 3, 20, 50, LR_WINDOW_CYCLES + 8):
        _, tries = await env.atom(UOP_LR, dword_of(line, 2), 0xFF)
        lr = tries[-1]
        await env.wait_until(lambda: env.cycle >= lr.resp_cycle + delay, delay + 2, "clear delay")
        env.resv_clear_pulse = True
        await env.tick(2)
        sc = await env.atom_once(UOP_SC, dword_of(line, 2), 0xFF, data=delay)
        if sc.status != ATOM_DONE or not sc.sc_fail:
            raise TbError(f"SC after a clear {delay} cycles after the LR answered {sc.status}, "
                          f"sc_fail={sc.sc_fail}")
    for delay in (10, 30):
        _, tries = await env.atom(UOP_LR, dword_of(line, 2), 0xFF)
        lr = tries[-1]
        probe = env.l2.probe(line, False)
        await env.wait_until(lambda: env.cycle >= lr.resp_cycle + delay, delay + 2, "clear delay")
        if probe.done:
            raise TbError("probe to the reserved line answered while the window was open")
        env.resv_clear_pulse = True
        cleared = env.cycle
        await env.wait_until(lambda: probe.done, 40, "probe after the clear")
        if probe.answer_cycle - cleared > 16:
            raise TbError(f"probe answered {probe.answer_cycle - cleared} cycles after the clear")
        await env.atom(UOP_AMO, dword_of(line, 0), 0x0F, AMO_ADD, 0)
    _, tries = await env.atom(UOP_LR, dword_of(line, 2), 0xFF)
    sc = await env.atom_once(UOP_SC, dword_of(line, 2), 0xFF, data=0x5C)
    if sc.sc_fail:
        raise TbError("SC after an LR with no clear failed")
    await finish(env)


@cocotb.test()
async def test_atomic_cancel_keeps_line_clean(dut):
    """An AMO or succeeding SC whose write is cancelled leaves the line in the
    state it had. A clean Exclusive line is answered ProbeAck, and evicted
    without a Writeback. A write that is kept makes the line Modified."""
    env = await setup(dut, seed=64, exclusive_p=1.0)
    ways = env.cfg["ways"]
    for index, (kind, invalidate) in enumerate(((UOP_AMO, True), (UOP_SC, False), (UOP_AMO, False),
                                                (UOP_SC, True))):
        line = make_line(0x2F00 + index, 52 + index)
        await env.load_until_hit(0, line, 0)
        if kind == UOP_SC:
            await env.atom(UOP_LR, dword_of(line, 4), 0xFF)
        op = await env.atom_once(kind, dword_of(line, 4), 0xFF, AMO_ADD, 0x1111_2222, cancel=True)
        if op.status != ATOM_DONE or op.sc_fail or not op.cancelled:
            raise TbError(f"cancelled kind {kind} answered {op.status} sc_fail={op.sc_fail}")
        await read_all_banks(env, line)
        probe = await send_probe(env, line, invalidate)
        if probe.answer != C_PROBE_ACK:
            raise TbError(f"probe after a cancelled kind {kind} to a clean line answered "
                          f"{probe.answer}")

    # eviction of a clean line after a cancelled AMO sends no Writeback
    set_index = 60
    line = make_line(0x2F10, set_index)
    await env.load_until_hit(0, line, 0)
    await env.atom_once(UOP_AMO, dword_of(line, 1), 0xFF, AMO_SWAP, 0xDEAD, cancel=True)
    since = env.cycle
    for tag in range(0x2F20, 0x2F20 + 2 * ways):
        await env.load_until_hit(0, make_line(tag, set_index), 0)
        if events_for(env, line, since):
            break
    if not events_for(env, line, since):
        raise TbError("the line was never evicted")
    await env.quiesce()
    if any(entry[1] == line for entry in env.l2.c_log):
        raise TbError("clean line sent as a Writeback after a cancelled AMO")

    # a kept write after a cancelled one makes the line Modified
    line = make_line(0x2F30, 61)
    await env.load_until_hit(0, line, 0)
    await env.atom_once(UOP_AMO, dword_of(line, 2), 0xFF, AMO_ADD, 3, cancel=True)
    await env.atom_once(UOP_AMO, dword_of(line, 2), 0xFF, AMO_ADD, 5)
    probe = await send_probe(env, line, True)
    if probe.answer != C_PROBE_ACK_DATA:
        raise TbError(f"probe after a kept AMO answered {probe.answer}")
    if env.atom_counts["cancelled"] != 6:
        raise TbError(f"counts {env.atom_counts}")
    await finish(env)


async def reserve_ways_before_lr(env, set_index, base_tag, dirty=False):
    """Bring a line into an empty set, clean or written, reserve every other
    way of the set by misses the L2 does not answer, then set an LR on the
    line."""
    ways = env.cfg["ways"]
    mshrs = env.cfg["mshrs"]
    line = make_line(base_tag, set_index)
    if dirty:
        await env.store(line, new_data(env), FULL_MASK)
    else:
        await env.load_until_hit(0, line, 0)
    env.l2.hold = True
    # Where the MSHR rule leaves younger loads too few MSHRs, the oldest load
    # reserves the rest.
    younger = min(ways - 1, mshrs - 3)
    for index in range(ways - 1):
        request = await env.miss(make_line(base_tag + 1 + index, set_index), oldest=index >= younger)
        if request.status != MISS_MSHR:
            raise TbError(f"miss {index} answered {request.status}")
    if (await env.load(0, line, 0)).result != "hit":
        raise TbError("the misses took the line's way")
    lr = await env.atom_once(UOP_LR, dword_of(line, 1), 0xFF)
    if lr.status != ATOM_DONE:
        raise TbError(f"LR to a unique line answered {lr.status}")
    return line, lr


@cocotb.test()
async def test_atomic_window_yields_to_oldest_load(dut):
    """Every way of a set but the LR's is reserved by misses sent before the
    LR. A younger miss to the set is refused and the window keeps the line.
    The oldest load's miss takes the LR's way at once, which ends the window,
    and the SC fails. The oldest load's line is filled without waiting for
    the other misses or the window."""
    env = await setup(dut, seed=65, exclusive_p=1.0)
    for round_index, dirty in enumerate((False, True)):
        set_index = 57 + round_index
        line, lr = await reserve_ways_before_lr(env, set_index, 0x3000 + 0x40 * round_index, dirty)
        target = make_line(0x3020 + 0x40 * round_index, set_index)
        refused = await env.miss(target)
        if refused.status != MISS_FULL:
            raise TbError(f"younger miss with every way kept answered {refused.status}")
        if events_for(env, line, lr.accept_cycle):
            raise TbError("a younger miss evicted the reserved line in its window")
        asked = env.cycle
        if asked - lr.accept_cycle > LR_WINDOW_CYCLES - 16:
            raise TbError("the window is nearly over, the test is too slow")
        oldest = env.issue_miss(target, oldest=True)
        await env.finish_request(oldest)
        if oldest.status != MISS_MSHR:
            raise TbError(f"oldest miss during the window answered {oldest.status}")
        if oldest.resp_cycle - asked > 8:
            raise TbError(f"oldest miss answered {oldest.resp_cycle - asked} cycles after it was sent")
        if not events_for(env, line, asked):
            raise TbError("the oldest miss did not take the reserved line's way")
        request = await wait_for_a(env, target, limit=40)
        if request[0] - asked > 16:
            raise TbError(f"oldest load's read left on A {request[0] - asked} cycles after its miss")
        env.dut._log.info("%s reserved line: oldest load's read on A %d cycles after its miss",
                          "dirty" if dirty else "clean", request[0] - asked)
        env.l2.release(oldest.mshr)
        await env.wait_until(lambda: not env.mshr_busy(oldest.mshr), 60, "oldest load's fill")
        if (await env.load(0, target, 0)).result != "hit":
            raise TbError("oldest load's line missed after its fill")
        sc = await env.atom_once(UOP_SC, dword_of(line, 1), 0xFF, data=0x77)
        if not sc.sc_fail:
            raise TbError("SC succeeded after the window yielded its way")
        env.l2.hold = False
        env.l2.release()
        await env.quiesce()
    await finish(env)


@cocotb.test()
async def test_atomic_window_yields_to_load_oldest_in_c2(dut):
    """As in the case above, but the miss request is not flagged oldest and
    its load becomes the oldest in the request's C2 cycle, after C1 has
    passed it as a younger load's. It must still take the LR's way at once,
    and the SC fails."""
    env = await setup(dut, seed=67, exclusive_p=1.0)
    index = 9
    for round_index, dirty in enumerate((False, True)):
        set_index = 59 + round_index
        line, lr = await reserve_ways_before_lr(env, set_index, 0x3800 + 0x40 * round_index, dirty)
        target = make_line(0x3820 + 0x40 * round_index, set_index)
        asked = env.cycle
        request = env.issue_miss(target, idx=index)
        on_accept(env, request,
                  lambda: at_cycle(env, env.cycle + 1, lambda: setattr(env, "oldest_ptr", index)))
        await env.finish_request(request)
        if asked - lr.accept_cycle > LR_WINDOW_CYCLES - 16:
            raise TbError("the window is nearly over, the test is too slow")
        if request.status != MISS_MSHR:
            raise TbError(f"miss of the load that became the oldest in C2 answered "
                          f"{MISS_NAMES[request.status]}")
        if not events_for(env, line, asked):
            raise TbError("the miss did not take the reserved line's way")
        await wait_for_a(env, target, limit=40)
        env.l2.release(request.mshr)
        await env.wait_until(lambda: not env.mshr_busy(request.mshr), 60, "oldest load's fill")
        env.oldest_ptr = None
        sc = await env.atom_once(UOP_SC, dword_of(line, 1), 0xFF, data=0x78)
        if not sc.sc_fail:
            raise TbError("SC succeeded after the window yielded its way")
        env.l2.hold = False
        env.l2.release()
        await env.quiesce()
    await finish(env)


@cocotb.test()
async def test_atomic_window_kept_when_a_way_is_free(dut):
    """With a way left beside the LR's, the oldest load's miss takes that one,
    and younger misses and store buffer writes to the set never take the
    LR's. An LR/SC pair with misses and writes between them succeeds every
    time, and the probe-spin bound of the window is unchanged."""
    env = await setup(dut, seed=66, exclusive_p=1.0)
    ways = env.cfg["ways"]
    set_index = 58
    line = make_line(0x3100, set_index)
    await env.load_until_hit(0, line, 0)
    tags = iter(range(0x3110, 0x3400))
    for round_index in range(6):
        _, tries = await env.atom(UOP_LR, dword_of(line, 3), 0xFF)
        lr = tries[-1]
        env.l2.hold = round_index % 2 == 1
        for _ in range(2):
            await env.miss(make_line(next(tags), set_index))
        store = await env.csb(make_line(next(tags), set_index), new_data(env), FULL_MASK)
        env.release_csb(store.idx)
        if round_index % 2 == 1:
            oldest = await env.miss(make_line(next(tags), set_index), oldest=True)
            if ways > 2 and oldest.status == MISS_FULL:
                raise TbError("oldest miss refused with a way free beside the LR's")
        sc = await env.atom_once(UOP_SC, dword_of(line, 3), 0xFF, data=round_index)
        if sc.accept_cycle - lr.accept_cycle > LR_WINDOW_CYCLES - 4:
            raise TbError("the SC came after the window, the test is too slow")
        if sc.sc_fail:
            raise TbError(f"round {round_index}: SC failed, the window lost its line to "
                          f"{events_for(env, line, lr.accept_cycle)}")
        env.l2.hold = False
        env.l2.release()
        await env.quiesce()

    # a probe that waits for the window is still let in when it ends
    await env.atom(UOP_LR, dword_of(line, 3), 0xFF)
    lr = env.atom_log[-1]
    probe = env.l2.probe(line, True)
    await env.wait_until(lambda: probe.done, 3 * LR_WINDOW_CYCLES, "probe of the reserved line")
    if probe.answer_cycle - lr.accept_cycle > LR_WINDOW_CYCLES + 16:
        raise TbError(f"probe answered {probe.answer_cycle - lr.accept_cycle} cycles after the LR")
    await finish(env)


@cocotb.test()
async def test_atomic_mshr_reservation(dut):
    """An atomic may take the MSHR before the oldest load's last one, like the
    store buffer, and is answered ATOM_RETRY when only that one is left."""
    env = await setup(dut, seed=60, hold=True)
    mshrs = env.cfg["mshrs"]
    lines = [make_line(0x2B00 + index, index) for index in range(mshrs + 3)]
    for index in range(mshrs - 2):
        request = await env.miss(lines[index])
        if request.status != MISS_MSHR:
            raise TbError(f"miss {index} answered {request.status}")
    if (await env.miss(lines[mshrs - 2])).status != MISS_FULL:
        raise TbError("a younger load took one of the last two MSHRs")
    amo = await env.atom_once(UOP_AMO, dword_of(lines[mshrs - 1], 0), 0xFF, AMO_ADD, 1)
    if amo.status != ATOM_MSHR:
        raise TbError(f"AMO with two MSHRs free answered {amo.status}")
    for kind in (UOP_AMO, UOP_LR):
        refused = await env.atom_once(kind, dword_of(lines[mshrs], 0), 0xFF, AMO_ADD, 1)
        if refused.status != ATOM_RETRY:
            raise TbError(f"atomic with one MSHR free answered {refused.status}")
    oldest = await env.miss(lines[mshrs + 1], oldest=True)
    if oldest.status != MISS_MSHR:
        raise TbError(f"oldest load could not take the last MSHR: {oldest.status}")
    merged = await env.atom_once(UOP_LR, dword_of(lines[0], 0), 0xFF)
    if merged.status != ATOM_MSHR:
        raise TbError(f"LR to a line in flight with the file full answered {merged.status}")
    env.l2.hold = False
    env.l2.release()
    await finish(env)


@cocotb.test()
async def test_atomic_compack_hold(dut):
    """The grant of an atomic's MSHR is acknowledged after the next atomic
    request for the line, or 32 cycles after the fill."""
    env = await setup(dut, seed=61)
    line = make_line(0x2C00, 46)
    first = await env.atom_once(UOP_AMO, dword_of(line, 2), 0xFF, AMO_ADD, 9)
    if first.status != ATOM_MSHR:
        raise TbError(f"AMO to an absent line answered {first.status}")
    await fill_then_wait(env, first)
    await env.tick(12)
    if acks_for(env, line, first.mshr):
        raise TbError("CompAck before the atomic came back")
    again = await env.atom_once(UOP_AMO, dword_of(line, 2), 0xFF, AMO_ADD, 9)
    if again.status != ATOM_DONE:
        raise TbError(f"AMO after the fill answered {again.status}")
    await env.wait_until(lambda: acks_for(env, line, first.mshr), 20, "CompAck after the AMO")
    ack = acks_for(env, line, first.mshr)[0]
    if not again.accept_cycle + 2 <= ack <= again.accept_cycle + 6:
        raise TbError(f"CompAck at {ack}, AMO accepted at {again.accept_cycle}")

    idle_line = make_line(0x2C01, 47)
    idle = await env.atom_once(UOP_LR, dword_of(idle_line, 0), 0xFF)
    filled = await fill_then_wait(env, idle)
    await env.wait_until(lambda: acks_for(env, idle_line, idle.mshr), ACK_WAIT_CYCLES + 20,
                         "CompAck after the wait limit")
    delay = acks_for(env, idle_line, idle.mshr)[0] - filled
    if not ACK_WAIT_CYCLES <= delay <= ACK_WAIT_CYCLES + 4:
        raise TbError(f"CompAck {delay} cycles after the fill, limit {ACK_WAIT_CYCLES}")
    await finish(env)


@cocotb.test()
async def test_atomic_reset(dut):
    """Reset in the middle of an AMO and of an LR window, with an atomic in
    the first cycle after reset. Reset clears the reservation."""
    env = await setup(dut, seed=62, exclusive_p=1.0)
    for round_index, stage in enumerate(("accept", "perform", "window")):
        line = make_line(0x2D00 + round_index, 48 + round_index)
        await unique_line(env, line)
        if stage == "window":
            await env.atom_once(UOP_LR, dword_of(line, 0), 0xFF)
        else:
            op = env.issue_atom(UOP_AMO, dword_of(line, 3), 0xFF, AMO_ADD, 5)
            field_name = "accept_cycle" if stage == "accept" else "perform_cycle"
            await env.wait_until(lambda: getattr(op, field_name) is not None, 50, stage)
        first = {}

        def first_cycle():
            first["op"] = env.issue_atom(UOP_AMO, dword_of(line, 0), 0x0F, AMO_ADD, 0)
            first["cycle"] = env.cycle + 1

        await env.reset(2, after=first_cycle)
        await env.wait_until(lambda: first["op"].done, 50, "atomic after reset")
        if first["op"].accept_cycle != first["cycle"]:
            raise TbError(f"atomic in the first cycle after reset accepted at "
                          f"{first['op'].accept_cycle}, not {first['cycle']}")
        if first["op"].status != ATOM_MSHR:
            raise TbError(f"AMO after reset answered {first['op'].status}, the cache was cleared")
        await unique_line(env, line)
        sc = await env.atom_once(UOP_SC, dword_of(line, 0), 0xFF, data=8)
        if not sc.sc_fail:
            raise TbError("SC succeeded on a reservation from before reset")
        probe = await send_probe(env, line, True, limit=30)
        if probe.answer_cycle - probe.accept_cycle > 20:
            raise TbError("probe waited for a window that reset should have closed")
    await finish(env)


# OLDEST LOAD IN ITS FLUSH'S CYCLE AND THE SEND HOLD


@cocotb.test()
async def test_flushed_oldest_loses_last_mshr_in_flush_cycle(dut):
    """The oldest load's miss request reaches C2 in the cycle of the flush
    that removes the load, while the LQ still names the load as the oldest.
    The request has no privilege from the flush on, so it leaves the last free
    MSHR, which the next oldest load's miss then takes."""
    env = await setup(dut, seed=76)
    tags = iter(range(0x5c00, 0x5d00))
    index = 11
    await fill_mshrs(env, tags)
    env.oldest_ptr = index
    line = make_line(next(tags), 33)
    removed = env.issue_miss(line, oldest=True, idx=index)

    def flush_in_c2():
        env.kill_at[env.cycle + 2] = [index]
        at_cycle(env, env.cycle + 2, lambda: setattr(env, "oldest_ptr", None))

    on_accept(env, removed, flush_in_c2)
    await env.finish_request(removed)
    if removed.status != MISS_FULL:
        raise TbError(f"miss of a load removed with its request in C2 answered "
                      f"{MISS_NAMES[removed.status]} with one MSHR free")
    await env.tick(2)
    env.oldest_ptr = index + 1
    new_load = await env.finish_request(env.issue_miss(make_line(next(tags), 34), oldest=True,
                                                       idx=index + 1))
    if new_load.status != MISS_MSHR:
        raise TbError(f"the next oldest load's miss answered {MISS_NAMES[new_load.status]}")
    env.oldest_ptr = None
    env.l2.hold = False
    env.l2.release()
    await finish(env)


@cocotb.test()
async def test_flushed_oldest_mark_ends_in_flush_cycle(dut):
    """The oldest load's MSHR, allocated after two younger loads' MSHRs, is
    first in the service order while the load is the oldest. Channel A takes
    a request in the cycle of the flush that removes the load, so the request
    picked in that cycle leaves next, and it is the earliest allocation."""
    env = await setup(dut, seed=77)
    env.l2.a_ready_p = 0.0
    lines = [make_line(0xEC0 + n, 44 + n) for n in range(3)]
    requests = []
    for n, line in enumerate(lines[:2]):
        requests.append(await env.finish_request(env.issue_miss(line, idx=4 + n)))
    env.oldest_ptr = 6
    requests.append(await env.finish_request(env.issue_miss(lines[2], oldest=True, idx=6)))
    if [request.status for request in requests] != [MISS_MSHR] * 3:
        raise TbError(f"answers {[MISS_NAMES[request.status] for request in requests]}")
    env.oldest_wait = (lines[2], True, requests[2].mshr)
    await env.tick(4)

    flush = env.cycle + 3
    env.kill_at[flush] = [6]
    at_cycle(env, flush - 1, lambda: setattr(env.l2, "a_ready_p", 1.0))

    def removed():
        env.oldest_ptr = None
        env.oldest_wait = None

    at_cycle(env, flush, removed)
    for line in lines:
        await wait_for_a(env, line)
    order = [a_requests(env, line)[0][0] for line in lines]
    if order[0] != flush:
        raise TbError(f"first request taken at {order[0]}, not in the flush cycle {flush}")
    if not order[0] < order[1] < order[2]:
        raise TbError(f"A requests taken at {order}: the removed load's MSHR kept the front of "
                      "the service order in its flush's cycle")
    await finish(env)


@cocotb.test()
async def test_send_hold_spares_oldest_read(dut):
    """A store buffer write refused for a fill beat holds back reads whose
    fill would use its way, until it is sent again. The oldest load's miss,
    whose victim is that way, sends its read at once all the same. The store
    is then sent again while that read's grant is held, and waits until the
    grant's last beat has been written, so that grant cannot refuse it."""
    env = await setup(dut, seed=78, exclusive_p=1.0, latency=(6, 6), beat_gap=(0, 0))
    ways = env.cfg["ways"]
    way = 1
    sets = [way + ways * step for step in range(64 // ways) if way + ways * step < 64]
    target = make_line(0x6100, sets[0])
    placed = await env.load_until_hit(0, target, 0)
    if placed.way != way:
        raise TbError(f"{target:#x} placed in way {placed.way}, expected way {way}")
    oldest_set = sets[-1]

    # a fill into the same way, its beats timed against the write
    data = new_data(env)
    refused = None
    for attempt, delay in enumerate((1, 0, 2, 1, 0)):
        filler = make_line(0x6140 + attempt, sets[1 + attempt])
        env.l2.hold = True
        request = await env.miss(filler)
        if request.status != MISS_MSHR:
            raise TbError(f"filler miss answered {MISS_NAMES[request.status]}")
        await wait_for_a(env, filler)
        env.l2.hold = False
        write = env.issue_csb(target, data, FULL_MASK)
        await env.tick(delay)
        env.l2.release()
        await env.finish_request(write)
        await env.wait_until(lambda: not env.mshr_busy(request.mshr), 100, "filler fill")
        if write.status == CSB_WR_RETRY:
            refused = write
            break
        if write.status != CSB_WR_DONE:
            raise TbError(f"write to an Exclusive line answered {write.status}")
    if refused is None:
        raise TbError("no write met a fill beat of its way")
    env.dut._log.info("write refused for a fill beat at cycle %d", refused.resp_cycle)

    # the oldest load misses into an empty set whose first way is the store's
    env.oldest_ptr = 7
    line = make_line(0x6180, oldest_set)
    env.l2.hold = True
    oldest = await env.finish_request(env.issue_miss(line, oldest=True, idx=7))
    if oldest.status != MISS_MSHR:
        raise TbError(f"oldest miss answered {MISS_NAMES[oldest.status]}")
    await env.tick(20)
    if not a_requests(env, line):
        raise TbError("oldest load's read held 20 cycles by the send hold of a store refused "
                      "for a fill beat")
    sent = a_requests(env, line)[0][0]
    if sent - oldest.resp_cycle > 3:
        raise TbError(f"oldest load's read left {sent - oldest.resp_cycle} cycles after its "
                      "answer")

    # sent again, the store waits for the spared grant's beats
    again = env.issue_csb(target, data, FULL_MASK, entry=refused.idx)
    await env.tick(20)
    if again.accept_cycle is not None:
        raise TbError("refused store accepted while the oldest load's spared grant was held")
    env.l2.hold = False
    env.l2.release()
    await env.finish_request(again)
    last_beat = [entry[0] for entry in env.l2.grant_log if entry[2] == line][-1]
    if again.accept_cycle <= last_beat:
        raise TbError(f"store accepted at {again.accept_cycle}, before the spared grant's last "
                      f"beat at {last_beat}")
    if again.status != CSB_WR_DONE:
        raise TbError(f"store sent again answered {again.status}")
    env.oldest_ptr = None
    await read_all_banks(env, line)
    await finish(env)
