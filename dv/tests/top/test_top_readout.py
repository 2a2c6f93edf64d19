import random

import cocotb

from tb import spec
from tb.coverage import report
from tb.defs import D
from tb.home import HomeLatency
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env, random_int_op

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_readout"
OPTIONS = BENCH["parameters"]

# FAST HOME
# GRANT beat 1 two cycles after the ACQUIRE_UNIQUE, WB_ACK one cycle after the last
# WRITEBACK beat, no snoops and no RETRY.
GRANT_DELAY = 1
WB_ACK_DELAY = 1
MESH_CREDIT_DELAY = 1

# CROWDED SETS
REQUESTERS = 64
OPS_PER_REQUESTER = 48
LINES = 400
SETS = 32
TAG_BITS = 36
NO_RESEND = 10 ** 6


def require(condition, message):
    if not condition:
        raise TestFailure(message)


def crowded_lines(rng, count):
    sets = rng.sample(range(D.NUM_SET), count)
    tags = rng.sample(range(1, 1 << TAG_BITS), LINES)
    return [line_addr(sets[index % count], tag) for index, tag in enumerate(tags)]


def line_story(env, request):
    """Arrival of the request and the home's view of its line around it."""
    if request is None:
        return ""
    line = line_of(request.addr)
    arrived = max(cycle for _, cycle in request.deliveries if cycle < request.final[0])
    acquires = [cycle for cycle, acquired, _ in env.home.acquire_log if acquired == line]
    writebacks = [entry[0] for entry in env.home.writeback_log if entry[1] == line]
    before = [cycle for cycle in acquires if cycle <= arrived][-1:]
    after = [cycle for cycle in acquires if cycle > arrived][:2]
    written = [cycle for cycle in writebacks if cycle > (before or [0])[0]][:2]
    return (f"; it arrived in cycle {arrived} and was answered in cycle {request.final[0]}, "
            f"its line {line:#x} (set {line % D.NUM_SET}) acquired in cycles {before + after} "
            f"and written back in cycles {written}")


def worst(requests):
    def latency(request):
        accepted = max(cycle for _, cycle in request.deliveries if cycle < request.final[0])
        return request.final[0] - accepted, request
    return max((latency(request) for request in requests), key=lambda item: item[0],
               default=(0, None))


async def crowded_sets(dut, seed, sets=SETS, ops=OPS_PER_REQUESTER):
    """64 full windows of integer atomics and LOADs over 400 lines in a few sets, with a
    home that answers at once and MISS_TIMEOUT 0. Every request must be answered within
    B at the home latency seen."""
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(GRANT_DELAY, GRANT_DELAY))
    env.home.wb_ack_delay = (WB_ACK_DELAY, WB_ACK_DELAY)
    home = HomeLatency(env)
    await env.apb_write(spec.REG["MISS_TIMEOUT"], 0)
    rng = random.Random(seed)
    lines = crowded_lines(rng, sets)
    start = len(env.finals)
    for requester in env.add_requesters(REQUESTERS, timeout=NO_RESEND):
        for _ in range(ops):
            requester.push(*random_int_op(rng, lines))

    await env.drain()
    await env.sweep()
    bound = spec.response_bound(home.latency(), MESH_CREDIT_DELAY)
    latency, request = worst(env.finals[start:])
    described = request.describe() if request else "none"
    text = (f"READOUT {sets} crowded sets, seed {seed}: {len(env.finals) - start} requests, "
            f"worst {latency} cycles ({described}{line_story(env, request)}), home answered "
            f"within L = {home.latency()} with {home.credit_wait} cycles short of an s_hgnt "
            f"credit, B = {bound}, {env.home.acquires} acquires, {env.home.writebacks} "
            f"WRITEBACKs, last answer in cycle {env.finals[-1].final[0]}")
    env.log.info("%s", text)
    print(text, flush=True)
    env.check(bound=bound)
    report(env.log, env.bench)
    require(env.home.writebacks >= LINES, f"only {env.home.writebacks} WRITEBACKs, the sets "
            f"were not crowded")


@cocotb.test()
async def test_readout_crowded_sets(dut):
    """About twelve lines a set over 32 sets."""
    await crowded_sets(dut, seed=56)


@cocotb.test()
async def test_readout_crowded_sets_sixteen(dut):
    """About 25 lines a set over 16 sets."""
    await crowded_sets(dut, seed=1, sets=16)
