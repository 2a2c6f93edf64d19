import random

import cocotb
from cocotb.triggers import RisingEdge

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
WB_RDO = 1          # writeback slot state waiting for its line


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


# DIRECT WRITEBACK SNOOPED AT ONCE
# Ten lines a set over four sets, so most misses evict a dirty line that is asked for again
# soon. The home answers WB_ACK as soon as it has beat 1 and snoops the victim line with
# beat 0 of its WRITEBACK, while the slot still waits for the line to reach its RAM rows.
# Random snoops of resident lines bring snoop read-out data back while a writeback slot of
# the same index waits for its victim.
SNOOPED_REQUESTERS = 16
SNOOPED_OPS = 60
SNOOPED_SETS = 4
SNOOPED_LINES = 40
SNOOPED_SNOOP_RATE = 0.05
SNOOPED_MIN_EARLY = 100
SNOOPED_MIN_SNOOPS = 50
SNOOPED_MIN_BESIDE = 5


async def count_early_directs(dut, counts):
    """Direct writebacks started in the cycle the cache returns the line, and snoop
    read-out data returned to an empty read-out queue while the writeback slot with the
    snoop slot's number waits for its line."""
    coh = dut.u_coh
    wb = coh.u_wb
    snoop_bit = 1 << D.MB_W
    while True:
        await RisingEdge(dut.clk)
        if not int(wb.rdo_empty.value):
            continue
        if int(wb.direct_start.value):
            counts["early"] += 1
        dest = int(coh.ca_rdo_dest.value)
        if int(coh.ca_rdo_data_valid.value) and dest & snoop_bit:
            state = int(wb.state_reg[dest & (snoop_bit - 1)].value)
            if state == WB_RDO:
                counts["beside"] += 1


@cocotb.test()
async def test_direct_writeback_snooped_at_once(dut):
    """Every snoop of a line whose WRITEBACK has left is answered with the data of that
    WRITEBACK, each eviction is written back once, and requests to the victim lines right
    after see their data."""
    seed = 61
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(GRANT_DELAY, GRANT_DELAY))
    env.home.wb_ack_delay = (0, 0)
    rng = random.Random(seed)
    sets = rng.sample(range(D.NUM_SET), SNOOPED_SETS)
    lines = [line_addr(sets[index % SNOOPED_SETS], 1 + index) for index in range(SNOOPED_LINES)]

    aimed = {}                 # snoop id -> (line, cycle sent, WRITEBACKs logged before)
    answers = []               # (line, cycle sent, WRITEBACKs logged before, answer entry)

    def aim(cycle, line):
        kind = D.SNP_INV_RET_DIRTY if len(aimed) % 2 else D.SNP_CLEAN_INV
        if env.home.snoop(cycle, line, kind):
            aimed[env.home.snoop_line[line]] = (line, cycle, len(env.home.writeback_log))

    on_snprsp = env.home.on_snprsp

    def on_answer(cycle, fields):
        logged = len(env.home.snoop_log)
        target = aimed.get(fields["id"]) if fields["id"] in env.home.snoops else None
        on_snprsp(cycle, fields)
        if target is not None and len(env.home.snoop_log) > logged:
            del aimed[fields["id"]]
            answers.append(target + (env.home.snoop_log[-1],))

    env.home.on_snprsp = on_answer
    env.home.writeback_hooks.append(aim)
    env.home.snoop_rate = SNOOPED_SNOOP_RATE
    counts = {"early": 0, "beside": 0}
    cocotb.start_soon(count_early_directs(dut, counts))
    for requester in env.add_requesters(SNOOPED_REQUESTERS, timeout=NO_RESEND):
        for _ in range(SNOOPED_OPS):
            requester.push(*random_int_op(rng, lines))
    await env.drain()
    env.home.writeback_hooks.remove(aim)
    env.home.snoop_rate = 0.0

    # each aimed snoop against the WRITEBACK it met
    mismatches = []
    answered = 0
    for line, sent, logged, (cycle, _, _, image) in answers:
        written = [entry for entry in env.home.writeback_log[logged:] if entry[1] == line][:1]
        if image is None or not written:
            continue
        answered += 1
        _, _, _, first, second = written[0]
        expected = image.copy()
        expected.set_beat(0, first["data"], first["poison"])
        expected.set_beat(1, second["data"], second["poison"])
        if image.data != expected.data or image.poison != expected.poison:
            mismatches.append(f"line {line:#x} snooped in cycle {sent} answered in cycle "
                              f"{cycle}")
    text = (f"SNOOPED direct writebacks: {counts['early']} started in the data cycle, "
            f"{len(answers)} snoops sent with beat 0 answered, "
            f"{answered} answered with data after their WRITEBACK, "
            f"{env.home.writebacks} WRITEBACKs, {env.home.withheld_wb_acks} WB_ACKs withheld, "
            f"{counts['beside']} snoop lines returned beside a waiting writeback slot")
    env.log.info("%s", text)
    print(text, flush=True)
    require(not mismatches, "snoop answers differ from their WRITEBACK: " + "; ".join(mismatches[:4]))
    require(counts["early"] >= SNOOPED_MIN_EARLY,
            f"only {counts['early']} direct writebacks started in the data cycle")
    require(answered >= SNOOPED_MIN_SNOOPS, f"only {answered} snoops met a WRITEBACK")
    require(counts["beside"] >= SNOOPED_MIN_BESIDE,
            f"only {counts['beside']} snoop lines returned beside a waiting writeback slot")
    log = await env.read_reg("HOME_ERR_LOG")
    require(not log & 1, f"HOME_ERR_LOG {log:#x}: a home-channel error or unexpected message")
    await env.finish()
