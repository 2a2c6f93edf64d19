import os
import random

import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import execute_memory_op, line_of
from tb.scenarios import (line_addr, make_env, fill_random, fill_counter, random_int_op,
                          completions_between)
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1500)
NAME = "top_cases"
OPTIONS = BENCH["parameters"]


async def settle(env, requests):
    await env.run(until=lambda: all(r.final is not None for r in requests), max_cycles=20000,
                  what="requests of this step")


def pushed(env, rid):
    return env.requester(rid).all[-1]


def require(condition, message):
    if not condition:
        raise TestFailure(message)


def prefix_image(env, result, line, count):
    """Line image after the first count operations of the line in acceptance order."""
    image = env.initial_memory.line(line).copy()
    for execution in result.order.get(line, [])[:count]:
        execute_memory_op(image, execution.request)
    return image


# DESIGN REVIEW

@cocotb.test()
async def test_dr1_back_to_back_same_line(dut):
    """Two requests to one line in consecutive cycles, on hits and on misses."""
    env = await make_env(dut, NAME, seed=21, options=OPTIONS)
    env.add_requesters(4, timeout=4000)
    hot = line_addr(10, 1)
    await env.do(0, D.OP_LOAD, D.SIZE_64, hot)
    env.counter(hot)
    env.counter(hot + 8)
    for round_index in range(48):
        gap = round_index % 4
        miss = round_index % 3 == 2
        base = line_addr(10, 2 + round_index) if miss else hot
        if miss:
            env.counter(base)
        first, second = env.requester(1), env.requester(2)
        start = env.cycle + 2
        second_offset = 0 if round_index % 2 else 8
        env.at(start, lambda: first.push(D.OP_ADD, D.SIZE_64, base, 3))
        env.at(start + gap, lambda: second.push(D.OP_ADD, D.SIZE_64, base + second_offset, 5))
        await env.run(cycles=gap + 3)
        await settle(env, [first.all[-1], second.all[-1]])
    await env.finish()


@cocotb.test()
async def test_dr1_original_plus_copy(dut):
    """A retransmission right behind its original is merged, never executed twice."""
    env = await make_env(dut, NAME, seed=22, options=OPTIONS)
    echo = env.requester(3, echo=1.0, timeout=4000)
    hot = line_addr(11, 1)
    env.counter(hot)
    for index in range(24):
        addr = hot if index % 2 else line_addr(11, 2 + index)
        env.counter(addr)
        request = await env.do(3, D.OP_ADD, D.SIZE_64, addr, index + 1)
        require(len(request.deliveries) >= 2, f"{request.describe()} was not copied")
    others = env.add_requesters(4, first=8, echo=0.5, timeout=4000)
    fill_counter(others, 20, hot, seed=22)
    await env.finish()


@cocotb.test()
async def test_copy_gaps_and_covering_ack(dut):
    """Copies one, two and three flits behind their original, and an ack over the one ahead."""
    env = await make_env(dut, NAME, seed=24, options=OPTIONS)
    raw = env.raw(5)
    line = line_addr(14, 1)
    env.counter(line)
    seq = 0
    for gap in (1, 2, 3):
        # the original, gap - 1 later sequences of the same requester, then the copy
        original = raw.send(seq, seq, D.OP_ADD, D.SIZE_64, line, 1)
        others = [raw.send(seq + k, seq, D.OP_ADD, D.SIZE_64, line, 1) for k in range(1, gap)]
        raw.resend(original)
        await settle(env, [original] + others)
        await env.run(cycles=40)
        require(len(original.responses) >= 1, f"gap {gap}: original not answered")
        seq += gap
    # a later sequence whose ack covers the NEW sequence one flit ahead of it
    ahead = raw.send(seq, seq, D.OP_ADD, D.SIZE_64, line, 1)
    behind = raw.send(seq + 1, seq + 1, D.OP_ADD, D.SIZE_64, line, 1)
    await settle(env, [ahead, behind])
    count = await env.read_reg("PROT_ERR_COUNT")
    require(count == 1, f"PROT_ERR_COUNT {count}, expected 1 for the ack over a pending slot")
    raw.send_ack(seq + 2)
    await env.run(cycles=40)
    await env.finish()


@cocotb.test()
async def test_dr2_snoop_same_cycle_as_hit(dut):
    """A snoop, and a victim pick, in the same cycle as a hit on the line."""
    env = await make_env(dut, NAME, seed=23, options=OPTIONS)
    requester = env.requester(1, timeout=6000)
    line = line_addr(12, 1)
    env.counter(line)
    for offset in range(-3, 4):
        for kind in (D.SNP_CLEAN_INV, D.SNP_INV_RET_DIRTY):
            if line_of(line) not in env.home.owned:
                await env.do(2, D.OP_LOAD, D.SIZE_64, line)
            await env.run(cycles=20)
            start = env.cycle + 4
            env.at(start, lambda: requester.push(D.OP_ADD, D.SIZE_64, line, 1))
            env.at(start + offset, lambda k=kind: env.home.snoop(env.cycle, line_of(line), k))
            await env.run(cycles=8)
            await settle(env, [requester.all[-1]])
            await env.run(until=lambda: not env.home.snoops, max_cycles=4000, what="snoop")

    # victim pick in the cycle of the hit
    residents = [line_addr(13, tag) for tag in range(1, 5)]
    for index, offset in enumerate(range(-3, 4)):
        for addr in residents:
            await env.do(2, D.OP_ADD, D.SIZE_64, addr, 1)
        newcomer = line_addr(13, 10 + index)
        hit = residents[index % 4]
        env.counter(newcomer)
        start = env.cycle + 4
        env.at(start, lambda a=hit: requester.push(D.OP_ADD, D.SIZE_64, a, 1))
        env.at(start + offset, lambda a=newcomer: env.requester(4).push(D.OP_ADD, D.SIZE_64, a, 1))
        await env.run(cycles=8)
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_dr3_packed_32bit_counters(dut):
    """32-bit counters at line+0 and line+4 share one granule and issue back to back."""
    env = await make_env(dut, NAME, seed=24, options=OPTIONS)
    line = line_addr(14, 1)
    env.counter(line, D.SIZE_32)
    env.counter(line + 4, D.SIZE_32)
    requesters = env.add_requesters(32, timeout=6000)
    rng = random.Random(24)
    for index, requester in enumerate(requesters):
        for step in range(16):
            offset = 4 * ((index + step) % 2)
            requester.push(D.OP_ADD, D.SIZE_32, line + offset, rng.randrange(1, 1 << 20))
            if step % 5 == 4:
                requester.push(D.OP_LOAD, D.SIZE_64, line)
    await env.finish()


@cocotb.test()
async def test_dr3_cas128_beside_64bit(dut):
    """CAS128 on two granules mixed with 64-bit operations on either half."""
    env = await make_env(dut, NAME, seed=25, options=OPTIONS)
    line = line_addr(15, 1)
    for offset in (0, 8, 16, 24):
        await env.do(0, D.OP_SWAP, D.SIZE_64, line + offset, offset)
    wide = env.add_requesters(8, first=8, timeout=6000)
    narrow = env.add_requesters(16, first=32, timeout=6000)
    rng = random.Random(25)
    for requester in narrow:
        for _ in range(16):
            opc = rng.choice([D.OP_ADD, D.OP_SWAP, D.OP_LOAD, D.OP_CAS])
            offset = rng.choice((0, 8, 16, 24))
            requester.push(opc, D.SIZE_64, line + offset,
                           rng.randrange(4) | rng.randrange(4) << 64)
    for requester in wide:
        for _ in range(12):
            offset = rng.choice((0, 16))
            compare = rng.randrange(4) | rng.randrange(4) << 64
            requester.push(D.OP_CAS128, D.SIZE_128, line + offset,
                           compare | rng.getrandbits(128) << 128)
    await env.drain()
    for offset in (0, 16):
        low = await env.do(1, D.OP_LOAD, D.SIZE_64, line + offset)
        high = await env.do(1, D.OP_LOAD, D.SIZE_64, line + offset + 8)
        old = low.final[2] | high.final[2] << 64
        request = await env.do(1, D.OP_CAS128, D.SIZE_128, line + offset, old | 0x1234 << 128)
        require(request.final[1] == D.ST_OK, f"CAS128 with the loaded value: {request.final}")
    await env.finish()


@cocotb.test()
async def test_dr5_five_hot_lines_one_set(dut):
    """Five hot lines in one four-way set under 64 requesters, within the response bound."""
    env = await make_env(dut, NAME, seed=26, options=OPTIONS)
    lines = [line_addr(30, tag) for tag in range(1, 6)]
    for addr in lines:
        env.counter(addr)
    requesters = env.add_requesters(64, timeout=8000)
    rng = random.Random(26)
    for requester in requesters:
        for _ in range(10):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(lines), rng.randrange(1, 1000))
    await env.finish()


@cocotb.test()
async def test_dr6_misses_to_pinned_set(dut):
    """Sixteen and more misses to a set whose four ways are pinned, with snoops."""
    env = await make_env(dut, NAME, seed=27, options=OPTIONS)
    env.home.snoop_rate = 0.01
    hot = [line_addr(40, tag) for tag in range(1, 5)]
    for addr in hot:
        env.counter(addr)
    streams = env.add_requesters(40, timeout=8000)
    rng = random.Random(27)
    for requester in streams:
        for _ in range(20):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(hot), rng.randrange(1, 1000))
    missers = env.add_requesters(20, first=64, timeout=8000)
    for index, requester in enumerate(missers):
        for step in range(4):
            addr = line_addr(40, 10 + 4 * index + step)
            env.counter(addr)
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.finish()


@cocotb.test()
async def test_dr7_timeout_late_grant(dut):
    """A miss timeout answers waiting entries RETRY, the late grant still fills its way."""
    env = await make_env(dut, NAME, seed=28, options=OPTIONS)
    await env.apb_write(spec.REG["MISS_TIMEOUT"], 300)
    late = line_addr(41, 1)
    env.counter(late)
    env.home.delay_for_line[line_of(late)] = 700
    env.bound_skipped = "a miss timeout is provoked"
    requesters = env.add_requesters(8, timeout=6000)
    fill_counter(requesters, 3, late, seed=28)
    await env.run(cycles=40)
    for tag in range(2, 7):
        addr = line_addr(41, tag)
        env.counter(addr)
        env.requester(20 + tag, timeout=6000).push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.drain()
    require(env.stats["retries"] > 0, "no RETRY seen although the grant came after the timeout")
    status = await env.read_reg("IRQ_STATUS")
    require(status >> spec.IRQ["MISS_TIMEOUT"] & 1, f"IRQ_STATUS {status:#x} without MISS_TIMEOUT")
    await env.finish()


@cocotb.test()
async def test_dr8_scrub_under_traffic(dut):
    """Scrub at a high rate over lines with ADDs in flight and single flips injected."""
    env = await make_env(dut, NAME, seed=46, options=OPTIONS)
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], 4)
    await env.apb_write(spec.REG["CTRL"], 1)
    lines = [line_addr(33, tag, 8 * tag) for tag in range(1, 5)]
    for addr in lines:
        env.counter(addr)
        await env.do(0, D.OP_LOAD, D.SIZE_64, addr)
    requesters = env.add_requesters(32, first=1, timeout=8000)
    rng = random.Random(46)
    for requester in requesters:
        for _ in range(16):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(lines), rng.randrange(1, 999))
    # one flip per row of the four hot granules, so no word ever holds two
    rows = [((addr % 64) // 8, way) for addr in lines for way in range(D.NUM_WAY)]
    rng.shuffle(rows)
    while any(r.busy() for r in requesters):
        await env.run(cycles=rng.randrange(5, 30))
        if rows:
            bank, way = rows.pop()
            env.inject("cache_data", bank, spec.cache_row(33, way), 1 << rng.randrange(64))
    await env.run(cycles=400)
    corrected = await env.read_reg("CORR_COUNT")
    require(corrected >= 1, "no corrected error counted with scrub on and flips injected")
    require(not await env.read_reg("UNCORR_COUNT"), "single flips counted as uncorrectable")
    await env.finish()


async def find_hot_row(env, set_index, addr):
    """Way of the line holding addr, from ERR_LOG_ROW after one flip in every way's row.

    The ADD of zero rewrites its own row, and the flips left in the other ways are undone
    by flipping the same bit again, so the line set is clean afterwards."""
    bank = (addr % 64) // 8
    rows = [spec.cache_row(set_index, way) for way in range(D.NUM_WAY)]
    for row in rows:
        env.inject("cache_data", bank, row, 1)
    await env.run(cycles=D.NUM_WAY + 4)
    await env.apb_write(spec.REG["CORR_COUNT"], 0)
    await env.apb_write(spec.REG["ERR_LOG"], 1)
    await env.do(0, D.OP_ADD, D.SIZE_64, addr, 0)
    await env.run(cycles=8)
    corrected = await env.read_reg("CORR_COUNT")
    require(corrected == 1, f"CORR_COUNT {corrected} after one read of one flipped row "
                            f"(scrub must be off while the way is looked up)")
    log = await env.read_reg("ERR_LOG")
    logged = await env.read_reg("ERR_LOG_ROW")
    row = logged & ((1 << (D.SET_W + D.WAY_W)) - 1)
    require(log & 1 and not log >> 1 & 1 and (log >> 4 & 7) == 0,
            f"ERR_LOG {log:#x} after a single flip in a cache row")
    require(logged >> (D.SET_W + D.WAY_W) == bank and row in rows,
            f"ERR_LOG_ROW {logged:#x} is not bank {bank} of set {set_index}")
    for other in rows:
        if other != row:
            env.inject("cache_data", bank, other, 1)
    await env.run(cycles=D.NUM_WAY + 4)
    return bank, row


@cocotb.test()
async def test_dr8_repeated_single_flips(dut):
    """Repeated single flips in the hot rows under fast scrub, never two pending in a row."""
    env = await make_env(dut, NAME, seed=48, options=OPTIONS)
    set_index = 33
    lines = [line_addr(set_index, tag, 8 * tag) for tag in range(1, 5)]
    for addr in lines:
        env.counter(addr)
        await env.do(0, D.OP_LOAD, D.SIZE_64, addr)
    hot_rows = {}
    for addr in lines:
        hot_rows[addr] = await find_hot_row(env, set_index, addr)
    require(len({row for _, row in hot_rows.values()}) == len(lines),
            f"the four lines of set {set_index} do not sit in four ways: {hot_rows}")
    grants = env.home.grants

    await env.apb_write(spec.REG["CORR_COUNT"], 0)
    await env.apb_write(spec.REG["UNCORR_COUNT"], 0)
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], 1)
    await env.apb_write(spec.REG["CTRL"], 1)
    requesters = env.add_requesters(16, first=1, timeout=8000)
    rng = random.Random(48)

    # Flips are never stacked in one row. Two unread flips are an uncorrectable error and
    # three or more can decode as a wrong single-bit correction that SECDED cannot detect,
    # so stacking them tests the code rather than the unit. A row gets its next flip only
    # once an ADD that reached the unit after the last flip has been answered OK, because
    # that ADD has rewritten the whole row. The margin covers the cycles between inject()
    # and the flip landing in the RAM.
    margin = 8
    pending = {}
    flips = {addr: 0 for addr in lines}
    looked_at = 0
    total = 1200
    sent = 0
    while sent < total or any(r.busy() for r in requesters):
        await env.run(cycles=rng.randrange(1, 24))
        if sent < total:
            burst = 12 if rng.random() < 0.08 else 1
            for _ in range(min(burst, total - sent)):
                requester = rng.choice(requesters)
                requester.push(D.OP_ADD, D.SIZE_64, rng.choice(lines), rng.randrange(1, 999))
                sent += 1
        for request in env.finals[looked_at:]:
            flipped = pending.get(request.addr)
            if (flipped is not None and request.opc == D.OP_ADD
                    and request.final[1] == D.ST_OK
                    and request.deliveries[0][1] > flipped + margin):
                del pending[request.addr]
        looked_at = len(env.finals)
        for addr in lines:
            if addr not in pending and sent < total:
                bank, row = hot_rows[addr]
                env.inject("cache_data", bank, row, 1 << rng.randrange(D.ROW_W))
                pending[addr] = env.cycle
                flips[addr] += 1
    await env.run(cycles=400)
    corrected = await env.read_reg("CORR_COUNT")
    uncorrected = await env.read_reg("UNCORR_COUNT")
    env.log.info("repeated single flips: %s flips per hot row, CORR_COUNT %d, %d grants",
                 list(flips.values()), corrected, env.home.grants - grants)
    require(min(flips.values()) >= 8, f"too few repeated flips per row: {flips}")
    require(corrected >= 1, "no corrected error counted with scrub on and flips injected")
    require(not uncorrected, f"UNCORR_COUNT {uncorrected} with at most one flip pending per row")
    require(env.home.grants == grants, "a hot line left the unit, so its row changed")
    await env.finish()


@cocotb.test()
async def test_dr10_full_windows(dut):
    """64 requesters with full windows on one word: sustained progress, no livelock."""
    env = await make_env(dut, NAME, seed=29, options=OPTIONS)
    word = line_addr(42, 1)
    env.counter(word)
    requesters = env.add_requesters(64, timeout=8000, ack_idle=200)
    fill_counter(requesters, 30, word, seed=29)
    start = env.cycle
    await env.drain()
    elapsed = env.cycle - start
    quarter = elapsed // 4
    last = completions_between(env, env.cycle - quarter, env.cycle + 1)
    require(last > 0, "no completion in the last quarter of the run")
    env.log.info("full windows: %d completions in %d cycles, %d RETRY",
                 len(env.finals), elapsed, env.stats["retries"])
    await env.finish()


@cocotb.test()
async def test_dr11_stream_with_bank_conflicts(dut):
    """A one-word stream on bank 0 with misses, snoops and scrub on bank 0 of other lines."""
    env = await make_env(dut, NAME, seed=30, options=OPTIONS)
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], 16)
    await env.apb_write(spec.REG["CTRL"], 1)
    hot = line_addr(43, 1)
    env.counter(hot)
    env.home.snoop_exclude.add(line_of(hot))
    await env.do(0, D.OP_LOAD, D.SIZE_64, hot)
    streams = env.add_requesters(48, timeout=8000)
    fill_counter(streams, 30, hot, seed=30)
    others = [line_addr(44 + i % 8, 2 + i) for i in range(24)]
    for index, addr in enumerate(others):
        env.requester(100 + index % 4, timeout=8000).push(D.OP_ADD, D.SIZE_64, addr, 1)
        env.counter(addr)
    env.home.snoop_rate = 0.02
    start = env.cycle
    await env.run(until=lambda: not any(r.busy() for r in streams), max_cycles=100000,
                  what="hot-bank stream")
    end = env.cycle
    warm = start + 200
    stream = sum(1 for r in env.finals if r.addr == hot and warm <= r.final[0] < end)
    rate = stream / max(1, end - warm)
    env.log.info("stream with bank conflicts: %.3f completions per cycle", rate)
    require(rate >= spec.CONTENDED_ADD_TARGET,
            f"hot-bank stream at {rate:.3f} per cycle with outside accesses to its bank, "
            f"target {spec.CONTENDED_ADD_TARGET}")
    await env.finish()


@cocotb.test()
async def test_dr12_snoop_every_fill(dut):
    """A 64-deep chain on one line with a snoop after every grant, within the bound."""
    env = await make_env(dut, NAME, seed=31, options=OPTIONS)
    env.home.snoop_every_fill = (0, 6)
    word = line_addr(45, 1)
    env.counter(word)
    requesters = env.add_requesters(64, timeout=12000)
    fill_counter(requesters, 4, word, seed=31)
    await env.drain()
    require(env.home.grants >= 4, f"only {env.home.grants} grants of the hot line")
    await env.finish()


# CORNER CASES OF THE REQUIREMENTS

@cocotb.test()
async def test_snoop_between_read_and_write(dut):
    """Snoops timed at every offset after an atomic's flit, and against a busy stream."""
    env = await make_env(dut, NAME, seed=32, options=OPTIONS)
    line = line_addr(46, 1)
    env.counter(line)
    requester = env.requester(1, timeout=6000)
    for offset in range(0, 14):
        kind = D.SNP_INV_RET_DIRTY if offset % 2 else D.SNP_CLEAN_INV
        if line_of(line) not in env.home.owned:
            await env.do(2, D.OP_LOAD, D.SIZE_64, line)
        start = env.cycle + 3
        env.at(start, lambda: requester.push(D.OP_ADD, D.SIZE_64, line, 1))
        env.at(start + offset, lambda k=kind: env.home.snoop(env.cycle, line_of(line), k))
        await env.run(cycles=offset + 4)
        await settle(env, [requester.all[-1]])
        await env.run(until=lambda: not env.home.snoops, max_cycles=4000, what="snoop")
    streams = env.add_requesters(16, first=16, timeout=6000)
    fill_counter(streams, 20, line, seed=32)
    env.home.snoop_rate = 0.05
    await env.drain()
    require("snoop_between_read_and_write" in env.coverage.corners,
            "no snoop was sent while an accepted atomic on its line was unanswered")
    await env.finish()


@cocotb.test()
async def test_retransmit_before_complete(dut):
    """Requester timers shorter than the home latency resend before the original completes."""
    env = await make_env(dut, NAME, seed=33, options=OPTIONS)
    requesters = env.add_requesters(8, timeout=60)
    for index, requester in enumerate(requesters):
        for step in range(6):
            addr = line_addr(47 + index % 4, 1 + step)
            env.counter(addr)
            requester.push(D.OP_ADD, D.SIZE_64, addr, index + 1)
    await env.drain()
    require("retransmit_before_complete" in env.coverage.corners,
            "no copy reached the unit while its original was in flight")
    await env.finish()


@cocotb.test()
async def test_cas_poisoned_word_clean_neighbours(dut):
    """CAS on a poisoned granule is POISONED and writes nothing; neighbours work."""
    env = await make_env(dut, NAME, seed=34, options=OPTIONS)
    line = line_addr(48, 1)
    env.poison(line + 16)
    cases = [(D.OP_CAS, D.SIZE_64, line + 16), (D.OP_CAS, D.SIZE_32, line + 20),
             (D.OP_CAS128, D.SIZE_128, line + 16), (D.OP_ADD, D.SIZE_64, line + 16),
             (D.OP_LOAD, D.SIZE_32, line + 16)]
    for opc, size, addr in cases:
        request = await env.do(1, opc, size, addr, 0)
        require(request.final[1:] == (D.ST_POISONED, 0),
                f"{request.describe()}: {request.final[1:]} on a poisoned granule")
    for offset in (8, 24):
        loaded = await env.do(1, D.OP_LOAD, D.SIZE_64, line + offset)
        request = await env.do(1, D.OP_CAS, D.SIZE_64, line + offset,
                               loaded.final[2] | 0x77 << 64)
        require(request.final[1] == D.ST_OK, f"{request.describe()}: {request.final[1:]}")
    loaded = await env.do(1, D.OP_LOAD, D.SIZE_64, line)
    high = await env.do(1, D.OP_LOAD, D.SIZE_64, line + 8)
    request = await env.do(1, D.OP_CAS128, D.SIZE_128, line,
                           loaded.final[2] | high.final[2] << 64 | 5 << 128)
    require(request.final[1] == D.ST_OK, f"{request.describe()}: {request.final[1:]}")
    require("cas_poisoned_word_clean_neighbours" in env.coverage.corners, "corner not reached")
    await env.finish()


@cocotb.test()
async def test_dbe_line_with_20_queued(dut):
    """A double-bit error lands on a line while twenty or more operations are queued."""
    env = await make_env(dut, NAME, seed=35, options=OPTIONS)
    line = line_addr(49, 1)
    hot, target = line, line + 24
    env.counter(hot)
    streams = env.add_requesters(40, timeout=8000)
    fill_counter(streams, 12, hot, seed=35)

    # the chain piles up behind the miss; the flip goes in once the first operation has
    # been answered, which shows that the fill has been written
    await env.run(until=lambda: any(r.line == line_of(line) for r in env.finals),
                  max_cycles=3000, what="first answer on the hot line")
    queued = env.accepted_unanswered(line_of(line))
    require(queued >= 20, f"only {queued} operations queued when the double flip went in")
    bank = (target % 64) // 8
    env.tolerance.cache_dbe_sets.add((49, bank))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", bank, spec.cache_row(49, way), 0b11 << 5)
    env.coverage.corner("dbe_line_with_20_queued")
    await env.run(cycles=2)
    probes = [await env.do(1, D.OP_ADD, D.SIZE_64, target, 1) for _ in range(3)]
    require(all(p.final[1] == D.ST_POISONED for p in probes),
            f"operations on the double-flipped granule: {[p.final[1] for p in probes]}")
    await env.drain()
    count = await env.read_reg("UNCORR_COUNT")
    require(count >= 1, "UNCORR_COUNT is zero after a double-bit error was read")
    require(int(env.dut.irq.value), "irq low with UNCORR pending and enabled at reset")
    await env.finish()


# SNOOPS AND HOME-NODE CROSSINGS

@cocotb.test()
async def test_snoop_hold_4_5_40_queued(dut):
    """A snoop held on an acquire with 4, 5 and 40 queued operations answers after min(4, q)."""
    env = await make_env(dut, NAME, seed=36, options=OPTIONS)
    cases = []
    for index, queued in enumerate((4, 5, 40)):
        addr = line_addr(50, 1 + index)
        env.counter(addr)
        line = line_of(addr)
        env.home.delay_for_line[line] = 200
        env.home.snoop_next_grant[line] = (D.SNP_INV_RET_DIRTY, 0)
        for number in range(queued):
            env.requester(number, timeout=8000).push(D.OP_ADD, D.SIZE_64, addr, number + 1)
        await env.drain()
        cases.append((line, queued))
    env.bound_skipped = "the home latency is stretched to 320 cycles on purpose"
    result = await env.finish()
    for line, queued in cases:
        answers = [entry for entry in env.home.snoop_log if entry[1] == line]
        require(answers and answers[0][3] is not None,
                f"no data answer to the snoop on line {line:#x}")
        expected = prefix_image(env, result, line, min(spec_hold(), queued))
        require(answers[0][3] == expected,
                f"line {line:#x} with {queued} queued: snoop data is not the image after "
                f"{min(spec_hold(), queued)} operations")


def spec_hold():
    return D.HOLD_OPS


async def writeback_crossing(env, snoop_kind, requeue):
    """Hold the victim's WRITEBACK in the unit (no m_hreq credit) and snoop the set."""
    residents = [line_addr(52, tag) for tag in range(1, 5)]
    for addr in residents:
        await env.do(0, D.OP_ADD, D.SIZE_64, addr, 1)
    env.m_hreq.withhold_rate = 1.0
    env.m_hreq.max_hold = 10 ** 9
    for index in range(3):
        await env.run(cycles=2)
        env.requester(10 + index).push(D.OP_ADD, D.SIZE_64, line_addr(53 + index, 1), 1)
    await env.run(until=lambda: env.m_hreq.unit_credits <= 1, max_cycles=2000,
                  what="three acquires to use the m_hreq credits")
    newcomer = line_addr(52, 9)
    snooped = []

    def on_acquire(cycle, line):
        if line == line_of(newcomer) and not snooped:
            snooped.append(cycle)
            for addr in residents:
                env.home.timed.append((cycle + 12, "snoop", (line_of(addr), snoop_kind)))

    env.home.acquire_hooks.append(on_acquire)
    env.requester(20).push(D.OP_ADD, D.SIZE_64, newcomer, 1)
    await env.run(until=lambda: snooped, max_cycles=2000, what="acquire of the fifth line")
    await env.run(until=lambda: not env.home.snoops and not any(
        item[1] == "snoop" for item in env.home.timed), max_cycles=4000, what="snoop answers")
    if requeue:
        for addr in residents:
            env.requester(30).push(D.OP_ADD, D.SIZE_64, addr, 2)
    env.m_hreq.withhold_rate = 0.0
    env.m_hreq.max_hold = 16
    env.home.acquire_hooks.clear()
    await env.drain()


@cocotb.test()
async def test_snoop_crosses_writeback(dut):
    """Snoops meet a victim whose WRITEBACK is still in the unit."""
    env = await make_env(dut, NAME, seed=37, options=OPTIONS)
    await writeback_crossing(env, D.SNP_INV_RET_DIRTY, requeue=False)
    require(env.home.discarded_writebacks >= 1,
            "no WRITEBACK arrived after its line was answered to a snoop")
    await env.finish()


@cocotb.test()
async def test_snoop_hits_outstanding_acquire(dut):
    """A snoop arrives between the two GRANT beats and is held until the fill."""
    env = await make_env(dut, NAME, seed=38, options=OPTIONS)
    env.home.grant_beat_gap = 30
    for index, queued in enumerate((1, 3, 6)):
        addr = line_addr(54, 1 + index)
        env.counter(addr)
        env.home.snoop_next_grant[line_of(addr)] = (
            D.SNP_CLEAN_INV if index % 2 else D.SNP_INV_RET_DIRTY, 2)
        for number in range(queued):
            env.requester(number, timeout=8000).push(D.OP_ADD, D.SIZE_64, addr, 1)
        await env.drain()
    result = await env.finish()
    for index, queued in enumerate((1, 3, 6)):
        line = line_of(line_addr(54, 1 + index))
        answers = [entry for entry in env.home.snoop_log if entry[1] == line]
        require(answers, f"no snoop answer for line {line:#x}")
        if answers[0][3] is not None:
            expected = prefix_image(env, result, line, min(spec_hold(), queued))
            require(answers[0][3] == expected, f"line {line:#x}: snoop data is not the image "
                                               f"after {min(spec_hold(), queued)} operations")
        else:
            require(answers[0][2] == D.SNP_CLEAN_INV,
                    f"INV_RET_DIRTY on line {line:#x} held on its acquire returned no data")


@cocotb.test()
async def test_home_retry_credit_grant(dut):
    """Half the acquires are refused with RETRY and resent after CREDIT_GRANT."""
    env = await make_env(dut, NAME, seed=39, options=OPTIONS)
    env.home.retry_rate = 0.5
    requesters = env.add_requesters(16, timeout=8000)
    addresses = [line_addr(s, t) for s in range(55, 60) for t in range(1, 9)]
    fill_random(env, requesters, 20, addresses, seed=39)
    await env.finish()
    require(env.home.acquires > env.home.grants, "no acquire was retried")


# LINK AND HOME PROTOCOL REVIEW

@cocotb.test()
async def test_sr1_credit_recovery(dut):
    """Dropped m_rsp flits with no other traffic until the unit must send a SYNC."""
    env = await make_env(dut, NAME, seed=40, options=OPTIONS)
    env.rsp_faults.drop_rate = 0.3
    env.req_faults.drop_rate = 0.1
    env.req_faults.flip_rate = 0.05
    requesters = env.add_requesters(2, timeout=400)
    for index, requester in enumerate(requesters):
        for step in range(20):
            addr = line_addr(60, 1 + step % 3)
            env.counter(addr)
            requester.push(D.OP_ADD, D.SIZE_64, addr, index + 1)
    await env.drain()
    require(env.m_rsp.syncs >= 1, "the unit sent no SYNC on m_rsp after dropped responses")
    require(env.s_req.sync_sent >= 1, "the testbench never needed an s_req SYNC")
    env.set_fabric_faults(0.0, 0.0)
    await env.run(cycles=20)
    drops = await env.read_reg("REQ_PAR_DROPS")
    require(drops == env.req_faults.flipped,
            f"REQ_PAR_DROPS {drops}, {env.req_faults.flipped} flits were flipped")
    await env.finish()


@cocotb.test()
async def test_sr2_fill_vs_unread_victim(dut):
    """Fast grants into ways whose dirty victims wait for slow WB_ACKs."""
    env = await make_env(dut, NAME, seed=41, options=OPTIONS, home_latency=(8, 12))
    env.home.wb_ack_delay = (200, 300)
    requesters = env.add_requesters(8, timeout=8000)
    for index, requester in enumerate(requesters):
        for step in range(8):
            addr = line_addr(61, 1 + (index * 8 + step) % 24, 8 * (step % 8))
            requester.push(D.OP_ADD, D.SIZE_64, addr, step + 1)
    env.bound_skipped = "WB_ACK is delayed past the grant latency on purpose"
    await env.finish()


@cocotb.test()
async def test_sr3_late_writeback(dut):
    """A WRITEBACK reaches the home after a CLEAN_INV answer moved the line on."""
    env = await make_env(dut, NAME, seed=42, options=OPTIONS)
    await writeback_crossing(env, D.SNP_CLEAN_INV, requeue=False)
    require(env.home.discarded_writebacks >= 1, "no late WRITEBACK was discarded")
    await env.finish()


POOL_LOG_RAM = (2, 3)  # ERR_LOG RAM field of pool copies 0 and 1


async def flip_pool_rows(env, flips):
    """XOR each mask into every row of its pool copy; the same call again undoes it."""
    for copy, mask in flips.items():
        for row in range(D.NUM_POOL):
            env.inject("pool", copy, row, mask)
    await env.run(cycles=D.NUM_POOL + 4)


async def counted_replay(env, raw, request):
    """Resend request once with the error counters and log cleared, and read them back."""
    await env.apb_write(spec.REG["CORR_COUNT"], 0)
    await env.apb_write(spec.REG["UNCORR_COUNT"], 0)
    await env.apb_write(spec.REG["ERR_LOG"], 1)
    seen = len(request.responses)
    raw.resend(request)
    await env.run(until=lambda: len(request.responses) > seen, max_cycles=2000, what="replay")
    await env.run(cycles=8)
    corrected = await env.read_reg("CORR_COUNT")
    uncorrected = await env.read_reg("UNCORR_COUNT")
    log = await env.read_reg("ERR_LOG")
    return request.responses[-1][1:], corrected, uncorrected, log


@cocotb.test()
async def test_sr4_pool_double_error_replay(dut):
    """Replays after single and double flips in either pool copy, then in both."""
    env = await make_env(dut, NAME, seed=43, options=OPTIONS)
    raw = env.raw(5)
    addr = line_addr(62, 1)
    first = raw.send(0, 0, D.OP_ADD, D.SIZE_64, addr, 9)
    await env.run(until=lambda: first.final is not None, max_cycles=2000, what="original")
    original = first.final[1:]
    require(original[0] == D.ST_OK, f"original ADD answered {original}")

    # Only the case with both copies bad may answer POISONED, and it must.
    poisoned = (D.ST_POISONED, spec.POISONED_VALUE)
    cases = [
        ("single flip in copy 0", {0: 0b1000}, original, 1, 0, {POOL_LOG_RAM[0]}),
        ("single flip in copy 1", {1: 0b1000}, original, 1, 0, {POOL_LOG_RAM[1]}),
        ("double flip in copy 0", {0: 0b101}, original, 0, 1, {POOL_LOG_RAM[0]}),
        ("double flip in copy 1", {1: 0b110}, original, 0, 1, {POOL_LOG_RAM[1]}),
        ("double flips in both copies", {0: 0b101, 1: 0b110}, poisoned, 0, 2, set(POOL_LOG_RAM)),
        ("both copies restored", {}, original, 0, 0, set()),
    ]
    for name, flips, expected, corrected_expected, uncorrected_expected, log_rams in cases:
        await flip_pool_rows(env, flips)
        env.tolerance.pool_dbe = len(flips) == 2
        answer, corrected, uncorrected, log = await counted_replay(env, raw, first)
        env.tolerance.pool_dbe = False
        await flip_pool_rows(env, flips)
        require(answer == expected, f"{name}: replay {answer}, expected {expected}")
        require(corrected == corrected_expected,
                f"{name}: CORR_COUNT {corrected}, expected {corrected_expected}")
        require(uncorrected == uncorrected_expected,
                f"{name}: UNCORR_COUNT {uncorrected}, expected {uncorrected_expected}")
        valid, uncorr_bit, ram = log & 1, log >> 1 & 1, log >> 4 & 7
        if log_rams:
            require(valid and ram in log_rams and uncorr_bit == int(uncorrected_expected > 0),
                    f"{name}: ERR_LOG {log:#x}, expected RAM {sorted(log_rams)} "
                    f"with UNCORR {int(uncorrected_expected > 0)}")
        else:
            require(not valid, f"{name}: ERR_LOG {log:#x} logged an error on clean copies")
    raw.send_ack(1)
    await env.finish()


@cocotb.test()
async def test_sr5_snoop_overtaken_by_wb_ack(dut):
    """WB_ACK is withheld behind a snoop of its line while the unit wants the line again."""
    env = await make_env(dut, NAME, seed=44, options=OPTIONS)
    await writeback_crossing(env, D.SNP_INV_RET_DIRTY, requeue=True)
    await env.finish()


@cocotb.test()
async def test_sr6_timeout_under_held_snoop(dut):
    """A miss timeout removes entries that a snoop held on the acquire was counting."""
    env = await make_env(dut, NAME, seed=45, options=OPTIONS)
    await env.apb_write(spec.REG["MISS_TIMEOUT"], 300)
    addr = line_addr(63, 1)
    env.counter(addr)

    # the home records the grant at once, so its snoop reaches the unit long before the
    # GRANT beats, which spend 600 cycles in transit
    env.home.grant_transit[line_of(addr)] = 600
    env.home.snoop_next_grant[line_of(addr)] = (D.SNP_INV_RET_DIRTY, 1)
    requesters = env.add_requesters(6, timeout=8000)
    fill_counter(requesters, 2, addr, seed=45)
    env.bound_skipped = "a miss timeout is provoked"
    await env.drain()
    require(env.stats["retries"] > 0, "the miss timeout answered no entry RETRY")
    await env.run(until=lambda: env.home.snoop_log, max_cycles=2000,
                  what="answer to the snoop held on the late acquire")
    require(env.home.snoop_log[0][1] == line_of(addr), "the first snoop answer is for another line")
    await env.finish()


# MIXED STRESS

@cocotb.test()
async def test_stress_mixed(dut):
    """Random opcodes, sizes and lines from 48 requesters, random home latency, snoops,
    credit backpressure on every output and echoed copies."""
    long_run = os.environ.get("RFA_LONG") == "1"
    env = await make_env(dut, NAME, seed=47, options=OPTIONS, home_latency=(40, 200))
    env.set_backpressure(0.3)
    env.home.snoop_rate = 0.01
    requesters = env.add_requesters(48, timeout=3000, echo=0.05)
    addresses = [line_addr(s, t) for s in range(8) for t in range(1, 7)]
    rng = random.Random(47)
    count = 120 if long_run else 25
    for requester in requesters:
        for _ in range(count):
            choice = rng.random()
            if choice < 0.1:
                base = rng.choice(addresses) & ~63
                requester.push(D.OP_CAS128, D.SIZE_128, base + 16 * rng.randrange(4),
                               rng.randrange(4) | rng.getrandbits(128) << 128)
            elif choice < 0.2:
                base = rng.choice(addresses) & ~63
                size = rng.choice((D.SIZE_32, D.SIZE_64))
                step = 4 if size == D.SIZE_32 else 8
                requester.push(D.OP_FADD, size, base + step * rng.randrange(64 // step),
                               rng.getrandbits(32 if size == D.SIZE_32 else 64))
            else:
                requester.push(*random_int_op(rng, addresses))
    await env.finish()
