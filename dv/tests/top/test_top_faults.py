import os
import random

import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import Execution, Memory, replay
from tb.requester import Request
from tb.scenarios import (extra_fault_seeds, line_addr, make_env, random_int_op,
                          single_flip_rows)
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1200)
NAME = "top_faults"
OPTIONS = BENCH["parameters"]
LONG = os.environ.get("RFA_LONG") == "1"
SEEDS = [1, 2, 3, 4, 5, 6, 7, 8] if LONG else [1, 2, 3]
SEEDS += extra_fault_seeds(SEEDS)


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_fault_injection_seeds(dut, seed):
    """1% drops and 1/1000 flips on s_req, m_rsp and m_evt with SRAM flips."""
    env = await make_env(dut, NAME, seed=100 + seed, options=OPTIONS)
    rng = random.Random(seed)
    env.set_fabric_faults(0.01, 0.001)
    env.set_backpressure(0.1)
    env.home.snoop_rate = 0.005
    requesters = env.add_requesters(32, timeout=1500)
    counters = [line_addr(1 + i, 1) for i in range(8)]
    for addr in counters:
        env.counter(addr)
    mixed = [line_addr(s, t) for s in range(16, 24) for t in range(1, 4)]
    per_requester = 80 if LONG else 30
    for requester in requesters:
        for _ in range(per_requester):
            if rng.random() < 0.5:
                requester.push(D.OP_ADD, D.SIZE_64, rng.choice(counters), rng.randrange(1, 999))
            else:
                requester.push(*random_int_op(rng, mixed))

    # single flips while the traffic runs, each row at most once
    rows = single_flip_rows(rng, reserved_sets={30, 31})
    injected = 0
    while any(r.busy() for r in env.requesters.values()):
        await env.run(cycles=rng.randrange(20, 60))
        if rows:
            ram, instance, row, width = rows.pop()
            env.inject(ram, instance, row, 1 << rng.randrange(width))
            injected += 1
        if env.cycle > 400000:
            raise TestFailure("fault run did not finish in 400000 cycles")
    env.set_fabric_faults(0.0, 0.0)
    await env.drain()
    await env.sweep()
    env.check()
    uncorrected = await env.read_reg("UNCORR_COUNT")
    if uncorrected:
        raise TestFailure(f"UNCORR_COUNT {uncorrected} after single-bit flips only")
    drops = await env.read_reg("REQ_PAR_DROPS")
    if drops != env.req_faults.flipped:
        raise TestFailure(f"REQ_PAR_DROPS {drops}, the fabric flipped {env.req_faults.flipped}")

    # one directed single flip on a resident word, which must be corrected
    before = await env.read_reg("CORR_COUNT")
    probe = line_addr(30, 1, 8)
    await env.do(1, D.OP_LOAD, D.SIZE_64, probe)
    for way in range(D.NUM_WAY):
        env.inject("cache_data", 1, spec.cache_row(30, way), 1 << rng.randrange(64))
    await env.run(cycles=2)
    await env.do(1, D.OP_ADD, D.SIZE_64, probe, 1)
    after = await env.read_reg("CORR_COUNT")
    if after <= before:
        raise TestFailure(f"CORR_COUNT stayed at {after} after a single flip was read")

    # one directed double flip, reported and contained to its granule
    victim = line_addr(31, 1)
    await env.do(1, D.OP_LOAD, D.SIZE_64, victim)
    env.tolerance.cache_dbe_sets.add((31, 2))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", 2, spec.cache_row(31, way), 0b11 << rng.randrange(60))
    await env.run(cycles=2)
    poisoned = await env.do(1, D.OP_ADD, D.SIZE_64, victim + 16, 1)
    clean = await env.do(1, D.OP_ADD, D.SIZE_64, victim + 8, 1)
    if poisoned.final[1:] != (D.ST_POISONED, 0):
        raise TestFailure(f"ADD on the double-flipped granule answered {poisoned.final[1:]}")
    if clean.final[1] != D.ST_OK:
        raise TestFailure(f"ADD beside the double-flipped granule answered {clean.final[1:]}")
    if not await env.read_reg("UNCORR_COUNT"):
        raise TestFailure("UNCORR_COUNT zero after a double flip was read")
    env.log.info("seed %d: %d single flips injected, %d fabric drops, %d fabric flips",
                 seed, injected, sum(f.dropped for f in (env.req_faults, env.rsp_faults,
                                                         env.evt_faults)),
                 sum(f.flipped for f in (env.req_faults, env.rsp_faults, env.evt_faults)))
    await env.finish()


@cocotb.test()
async def test_replay_search_backtracks(dut):
    """The order search keeps each execution at its own arrivals after backtracking."""
    word = line_addr(5, 1)
    add = Request(1, 0, D.OP_ADD, D.SIZE_64, word, 1, 0)
    load = Request(2, 0, D.OP_LOAD, D.SIZE_64, word, 0, 0)

    # ADD first at arrival 1 fits its own answer and leaves the LOAD wrong, so the
    # search must back out of it and place the LOAD at 2 and the ADD at 4
    executions = [Execution(add, [1, 4], D.ST_OK, 0, primary=1),
                  Execution(load, [2], D.ST_OK, 0, primary=2)]
    result = replay(Memory(fill=0), executions)
    if result.errors:
        raise TestFailure(f"no order found: {result.errors}")
    placed = {e.request.rid: e.position for e in executions}
    if placed != {1: 4, 2: 2}:
        raise TestFailure(f"search placed the requests at {placed}, expected ADD 4, LOAD 2")


@cocotb.test()
async def test_poisoned_grant_not_quarantined(dut):
    """Poison that comes with a GRANT is no SRAM error and quarantines no way."""
    env = await make_env(dut, NAME, seed=41, options=OPTIONS)
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], 4)
    await env.apb_write(spec.REG["CTRL"], 1)
    base = line_addr(40, 1)
    env.poison(base + 8)
    for _ in range(4):
        poisoned = await env.do(1, D.OP_ADD, D.SIZE_64, base + 8, 1)
        clean = await env.do(1, D.OP_ADD, D.SIZE_64, base, 1)
        if poisoned.final[1] != D.ST_POISONED or clean.final[1] != D.ST_OK:
            raise TestFailure(f"ADD on the poisoned granule answered {poisoned.final[1:]}, "
                              f"beside it {clean.final[1:]}")

        # a full scrub pass over the resident line, then take it back
        await env.run(cycles=D.NUM_SET * D.NUM_WAY * 4 + 64)
        env.home.snoop(env.cycle, base >> 6, D.SNP_INV_RET_DIRTY)
        await env.run(until=lambda: env.home.quiet() and base >> 6 not in env.home.owned,
                      max_cycles=2000, what="snoop of the poisoned line")
    counts = {name: await env.read_reg(name)
              for name in ("QUARANTINE_COUNT", "UNCORR_COUNT", "CORR_COUNT")}
    env.log.info("after four grants of a poisoned line: %s", counts)
    if counts["QUARANTINE_COUNT"] or counts["UNCORR_COUNT"]:
        raise TestFailure(f"poison from the home node counted as an SRAM error: {counts}")
    await env.finish()


@cocotb.test()
async def test_three_quarantined_ways(dut):
    """Double flips on all four lines of a set quarantine three ways, and the set still
    serves every line through the last one."""
    env = await make_env(dut, NAME, seed=43, options=OPTIONS)
    set_index = 44
    resident = [line_addr(set_index, tag) for tag in range(1, 5)]
    for rid, base in enumerate(resident):
        await env.do(rid, D.OP_LOAD, D.SIZE_64, base + 8)

    # one double flip in bank 0 of every way, read by an ADD on each line
    env.tolerance.cache_dbe_sets.add((set_index, 0))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", 0, spec.cache_row(set_index, way), 0b101 << (7 * way))
    await env.run(cycles=2)
    for rid, base in enumerate(resident):
        answer = await env.do(rid, D.OP_ADD, D.SIZE_64, base, 1)
        if answer.final[1] != D.ST_POISONED:
            raise TestFailure(f"ADD on a double-flipped granule answered {answer.final[1:]}")
    await env.run(cycles=200)
    quarantined = await env.read_reg("QUARANTINE_COUNT")
    if quarantined != D.NUM_WAY - 1:
        raise TestFailure(f"QUARANTINE_COUNT {quarantined} after double flips on every way "
                          f"of one set, {D.NUM_WAY - 1} expected")

    # six lines through the last way, with snoops
    env.home.snoop_rate = 0.01
    requesters = env.add_requesters(16, first=8, timeout=3000)
    rng = random.Random(43)
    lines = [line_addr(set_index, tag) for tag in range(1, 7)]
    for requester in requesters:
        for _ in range(20):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(lines) + 8, rng.randrange(1, 99))
    await env.finish()


@cocotb.test()
async def test_quarantine_keeps_last_way(dut):
    """A poisoned grant into the last usable way of a set keeps that way, and traffic to
    the set completes through it."""
    env = await make_env(dut, NAME, seed=47, options=OPTIONS)
    set_index = 46
    lines = [line_addr(set_index, tag) for tag in range(1, 7)]
    for rid, base in enumerate(lines[:4]):
        await env.do(rid, D.OP_LOAD, D.SIZE_64, base + 8)

    # three ways lost to double flips in bank 0
    env.tolerance.cache_dbe_sets.add((set_index, 0))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", 0, spec.cache_row(set_index, way), 0b101 << (7 * way))
    await env.run(cycles=2)
    for rid, base in enumerate(lines[:4]):
        await env.do(rid, D.OP_ADD, D.SIZE_64, base, 1)
    await env.run(cycles=200)
    before = await env.read_reg("QUARANTINE_COUNT")

    # a poisoned line through the last way, then every line from 16 requesters
    env.poison(lines[4] + 16)
    await env.do(0, D.OP_ADD, D.SIZE_64, lines[4] + 24, 1)
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], 32)
    await env.apb_write(spec.REG["CTRL"], 1)
    env.home.snoop_rate = 0.01
    env.home.retry_rate = 0.05
    env.home.latency = (60, 160)
    env.set_backpressure(0.1)
    requesters = env.add_requesters(48, first=8, timeout=3000)
    rng = random.Random(47)
    for requester in requesters:
        for _ in range(20):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(lines) + 8 * rng.randrange(1, 4),
                           rng.randrange(1, 99))
    await env.drain()
    after = await env.read_reg("QUARANTINE_COUNT")
    env.log.info("QUARANTINE_COUNT %d after the double flips, %d at the end", before, after)
    if before != D.NUM_WAY - 1 or after != before:
        raise TestFailure(f"QUARANTINE_COUNT {before} after double flips on every way, "
                          f"{after} at the end, {D.NUM_WAY - 1} both times expected")
    await env.finish()
