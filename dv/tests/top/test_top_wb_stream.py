import random

import cocotb

from tb.defs import D
from tb.errors import double_flip
from tb.home import HomeLatency
from tb.scenarios import line_addr
from tb import spec

from race_checks import replay_leave_errors, require
from test_top_wb_turn import (CREDIT_GRANT_DELAY, FAST_GRANT, MESH_CREDIT_DELAY, ONE_64,
                              SLOW_GRANT, fill_cache, start)

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_wb_stream"


# STREAMS IN A FULL CACHE

STREAM_REQUESTERS = 32
STREAM_OPS = 24
STREAM_SETS = range(0, D.NUM_SET, 4)     # 16 sets
STREAM_TAGS = range(1, 9)                # eight lines a set, twice the ways


def stream_ops(rng, requesters, fadd_share=0.25):
    lines = [line_addr(set_index, tag) for set_index in STREAM_SETS for tag in STREAM_TAGS]
    for requester in requesters:
        for _ in range(STREAM_OPS):
            addr = rng.choice(lines) + 8 * rng.randrange(8)
            if rng.random() < fadd_share:
                requester.push(D.OP_FADD, D.SIZE_64, addr, ONE_64)
            else:
                requester.push(D.OP_ADD, D.SIZE_64, addr, rng.randrange(1, 1 << 12))


async def stream_end(env, channel, latency, profile, what, retry=False):
    """End checks with the bound taken at the longest home answer seen (L), or none."""
    await env.drain(max_cycles=400000)
    await env.sweep()
    bound = float("inf")
    if latency is not None:
        _, grant, wb_ack = profile
        longest = max(latency.latency(), grant[1], wb_ack[1])
        bound = spec.response_bound(longest, MESH_CREDIT_DELAY,
                                    CREDIT_GRANT_DELAY[1] if retry else None)
        env.log.info("RACE %s: bound %d cycles from L = %d", what, bound, longest)
    result = env.check(bound)
    errors = replay_leave_errors(env, result, channel.leaves)
    writebacks = sum(1 for leave in channel.leaves if leave.what == "WRITEBACK")
    answers = len(channel.leaves) - writebacks
    text = (f"RACE {what}: {len(env.finals)} executed, {writebacks} WRITEBACKs and "
            f"{answers} snoop answers against the serial order, {env.stats['retries']} "
            f"RETRY answers, {env.home.discarded_writebacks} WRITEBACKs discarded")
    env.log.info("%s", text)
    print(text, flush=True)
    require(not errors, f"{len(errors)} lines left the unit off their serial order, first: "
                        f"{errors[0] if errors else ''}")


async def poisoned_stream(dut, seed, profile):
    env, channel = await start(dut, seed, profile, NAME)
    latency = HomeLatency(env)
    rng = random.Random(seed)

    # Home poison on some lines before the unit sees them
    poisoned = [line_addr(set_index, tag, 8 * rng.randrange(8))
                for set_index in STREAM_SETS for tag in (1, 6)]
    for addr in poisoned:
        env.poison(addr)
    await fill_cache(env)

    # Double flips in bank 3 of every way of two stream sets, so the victims they give
    # are uncorrectable in that granule
    mask, _ = double_flip("cache_data")
    for set_index in STREAM_SETS[:2]:
        env.tolerance.cache_dbe_sets.add((set_index, 3))
        for way in range(D.NUM_WAY):
            env.inject("cache_data", 3, spec.cache_row(set_index, way), mask)
    env.home.snoop_rate = 0.02
    stream_ops(rng, env.add_requesters(STREAM_REQUESTERS, first=32, timeout=20000))
    await stream_end(env, channel, latency, profile, f"poisoned victims, {profile[0]}")
    uncorrectable = await env.read_reg("UNCORR_COUNT")
    require(uncorrectable > 0, "no double flip was read")


@cocotb.test()
async def test_poisoned_victims_fast_grant(dut):
    """A full cache with home poison on some lines and double flips in two sets, then
    ADD and FADD traffic on twice as many lines as ways in 16 sets, with snoops, under
    GRANT after 8 and WB_ACK after 300. Every WRITEBACK and snoop answer must carry the
    poison and the serial-order data."""
    await poisoned_stream(dut, 905, FAST_GRANT)


@cocotb.test()
async def test_poisoned_victims_slow_grant(dut):
    """The same under GRANT after 160 and WB_ACK after 1."""
    await poisoned_stream(dut, 906, SLOW_GRANT)


async def retry_stream(dut, seed, profile):
    env, channel = await start(dut, seed, profile, NAME)
    rng = random.Random(seed)
    latency = HomeLatency(env)
    await fill_cache(env)
    env.home.retry_rate = 0.5
    env.home.credit_delay = CREDIT_GRANT_DELAY
    env.home.snoop_rate = 0.01
    stream_ops(rng, env.add_requesters(STREAM_REQUESTERS, first=32, timeout=20000))
    await stream_end(env, channel, latency, profile, f"home RETRY, {profile[0]}", retry=True)
    resent = sum(1 for _, _, _, credit in channel.acquires if credit)
    require(resent, "no ACQUIRE_UNIQUE was resent after CREDIT_GRANT")


@cocotb.test()
async def test_home_retry_fast_grant(dut):
    """Half of the first acquires answered RETRY and credited 20 to 80 cycles later,
    while WRITEBACKs wait 300 cycles for WB_ACK, in a full cache under ADD and FADD
    traffic. Checked against the bound with RETRY."""
    await retry_stream(dut, 907, FAST_GRANT)


@cocotb.test()
async def test_home_retry_slow_grant(dut):
    """The same with GRANT after 160 and WB_ACK after 1."""
    await retry_stream(dut, 908, SLOW_GRANT)


TIMEOUT_PROFILE = ("GRANT after 40 to 160, WB_ACK after 400", (40, 160), (400, 400))
MISS_TIMEOUT = 100


@cocotb.test()
async def test_miss_timeout_slow_wb_ack(dut):
    """MISS_TIMEOUT of 100 cycles with GRANT after 40 to 160 cycles and WB_ACK after 400,
    in a full cache under ADD and FADD traffic. Timed-out entries are answered RETRY and
    sent again, the late GRANTs are no home-channel error, and no update is lost or
    doubled. The response bound does not apply, because the home breaks the timeout's
    assumption on purpose."""
    env, channel = await start(dut, 909, TIMEOUT_PROFILE, NAME)
    rng = random.Random(909)
    await fill_cache(env)
    slverr = await env.apb_write(spec.REG["MISS_TIMEOUT"], MISS_TIMEOUT)
    require(not slverr, "MISS_TIMEOUT write answered PSLVERR")
    env.home.snoop_rate = 0.01
    stream_ops(rng, env.add_requesters(STREAM_REQUESTERS, first=32, timeout=20000))
    await stream_end(env, channel, None, TIMEOUT_PROFILE, f"miss timeout, {TIMEOUT_PROFILE[0]}")
    status = await env.read_reg("IRQ_STATUS")
    home_error = await env.read_reg("HOME_ERR_LOG")
    require(status >> spec.IRQ["MISS_TIMEOUT"] & 1, "no miss timeout fired")
    require(not home_error & 1, f"HOME_ERR_LOG {home_error:#x} after late GRANTs")
