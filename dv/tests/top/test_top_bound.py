import random

import cocotb

from tb.defs import D
from tb.flits import HGNT
from tb.links import TestFailure
from tb.model import BARRIER_OPS, line_of
from tb.scenarios import (BarrierGenerations, line_addr, make_env, quarantine_three_ways,
                          random_int_op)
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1800)
NAME = "top_bound"
OPTIONS = BENCH["parameters"]

HOME_LATENCY = 120
MESH_CREDIT_DELAY = 1
CREDIT_GRANT_DELAY = 80


class HomeTiming:
    """Longest home answers seen at the ports, in the cycles of the response check:
    ACQUIRE_UNIQUE to RETRY or the second GRANT beat, RETRY to CREDIT_GRANT, and the
    last WRITEBACK beat to WB_ACK. Also the longest resend of the unit, from
    CREDIT_GRANT to the credited ACQUIRE_UNIQUE."""

    def __init__(self, env):
        self.acquire = 0
        self.credit = 0
        self.wb_ack = 0
        self.resend = 0
        self.resend_tag = None
        self.resends = 0
        self.late_resends = 0
        self.acquired = {}
        self.retried = {}
        self.credited = {}
        self.written = {}
        on_hreq = env.home.on_hreq
        drive = env.s_hgnt.drive

        def seen_hreq(cycle, fields):
            if fields["type"] == D.HREQ_ACQUIRE:
                self.acquired[fields["tag"]] = cycle
                if fields["credit"]:
                    wait = cycle - self.credited.pop(fields["tag"], cycle)
                    self.resends += 1
                    self.late_resends += wait > spec.BOUND_RESEND
                    if wait > self.resend:
                        self.resend, self.resend_tag = wait, fields["tag"]
            elif fields["beat"] == 1:
                self.written[fields["tag"]] = cycle
            on_hreq(cycle, fields)

        def seen_hgnt(cycle, flit):
            if flit is not None:
                self.answer(cycle, HGNT.unpack(flit))
            return drive(cycle, flit)

        env.home.on_hreq = seen_hreq
        env.s_hgnt.drive = seen_hgnt

    def answer(self, cycle, fields):
        kind, tag = fields["type"], fields["tag"]
        if kind == D.HGNT_RETRY or (kind == D.HGNT_GRANT and fields["beat"] == 1):
            self.acquire = max(self.acquire, cycle - self.acquired.pop(tag, cycle))
            if kind == D.HGNT_RETRY:
                self.retried[tag] = cycle
        elif kind == D.HGNT_CREDIT:
            self.credit = max(self.credit, cycle - self.retried.pop(tag, cycle))
            self.credited[tag] = cycle
        elif kind == D.HGNT_WB_ACK:
            self.wb_ack = max(self.wb_ack, cycle - self.written.pop(tag, cycle))

    def describe(self, retry, quarantined=False):
        latency = max(self.acquire, self.wb_ack)
        text = f"home answered within L = {latency}"
        if retry:
            text += f", D = {self.credit}, unit resent within {self.resend} cycles"
        bound = spec.response_bound(latency, MESH_CREDIT_DELAY, self.credit if retry else None,
                                    quarantined)
        return f"{text} (B = {bound} at these values)"

    def check_resend(self):
        if self.resend > spec.BOUND_RESEND:
            raise TestFailure(f"a credited ACQUIRE_UNIQUE (tag {self.resend_tag}) left "
                              f"{self.resend} cycles after its CREDIT_GRANT, more than "
                              f"{spec.BOUND_RESEND} ({self.late_resends} of {self.resends} "
                              f"resends)")


def worst_latency(requests):
    """Cycles from the last clean copy before the final response, the longest."""
    return max((request.final[0] - max(cycle for _, cycle in request.deliveries
                                       if cycle < request.final[0])
                for request in requests), default=0)


async def worst_case(dut, seed, retry):
    """A deep chain on one line, snooped after every grant, and four more hot lines in its
    set, so that the chains of the set also yield to each other."""
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    timing = HomeTiming(env)
    if retry:
        env.home.retry_rate = 1.0
        env.home.credit_delay = (CREDIT_GRANT_DELAY, CREDIT_GRANT_DELAY)
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY,
                                CREDIT_GRANT_DELAY if retry else None)

    # deep chain and set pressure
    deep = line_addr(44, 1)
    others = [line_addr(44, tag) for tag in range(2, 6)]
    env.counter(deep)
    for addr in others:
        env.counter(addr)

    # Every ownership of the deep line ends in a snoop. The side lines yield to each
    # other, and their WRITEBACKs are acknowledged as late as the home latency allows.
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)

    def snoop_next_grant(cycle, line):
        if line == line_of(deep):
            env.home.snoop_next_grant[line] = (D.SNP_INV_RET_DIRTY, 1)

    env.home.acquire_hooks.append(snoop_next_grant)
    chain = env.add_requesters(7, timeout=100000)
    side = env.add_requesters(4, first=7, timeout=100000)
    for requester in chain:
        for step in range(16):
            requester.push(D.OP_ADD, D.SIZE_64, deep, 1 + step)
    for index, requester in enumerate(side):
        for step in range(48):
            requester.push(D.OP_ADD, D.SIZE_64, others[(index + step) % 4], 1)

    await env.finish(bound=bound)
    worst = max(env.latencies)
    text = (f"BOUND response {'with' if retry else 'without'} home RETRY: worst seen "
            f"{worst} cycles, bound {bound} cycles ({100.0 * worst / bound:.0f}%), "
            f"{env.home.grants} grants, {env.home.acquires} acquires, "
            f"{env.home.snoop_count} snoops, {env.home.writebacks} writebacks, "
            f"{timing.describe(retry)}")
    env.log.info(text)
    print(text, flush=True)
    if env.home.snoop_count < spec.BOUND_OWNERSHIPS:
        raise TestFailure(f"only {env.home.snoop_count} snoops, the chain was never held long")
    if retry and env.home.acquires <= env.home.grants:
        raise TestFailure("no acquire was answered RETRY")
    timing.check_resend()
    if env.home.writebacks == 0:
        raise TestFailure("no line of the set was yielded or evicted")


@cocotb.test()
async def test_response_bound_deep_chain(dut):
    """A 56-deep chain held after every grant, beside yields, within the bound."""
    await worst_case(dut, seed=81, retry=False)


@cocotb.test()
async def test_response_bound_deep_chain_home_retry(dut):
    """The same with every first acquire refused by the home node."""
    await worst_case(dut, seed=82, retry=True)


# ONE USABLE WAY, ONE OPERATION PER LINE

ONE_WAY_SET = 52
ONE_WAY_POISON_BANK = 7
ONE_WAY_LINES = 96
ONE_WAY_OPS = 16           # per requester


def push_one_way_lines(env):
    """Eight full windows fill the tracker, and consecutive requests take other lines of
    the one-way set."""
    addresses = [line_addr(ONE_WAY_SET, 100 + index) for index in range(ONE_WAY_LINES)]
    for addr in addresses:
        env.counter(addr)
    requesters = env.add_requesters(D.NUM_TRK // D.WINDOW, first=1, timeout=100000)
    for step in range(ONE_WAY_OPS):
        for index, requester in enumerate(requesters):
            addr = addresses[(step * len(requesters) + index) % ONE_WAY_LINES]
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1 + step)


@cocotb.test()
async def test_response_bound_one_way_many_lines(dut):
    """Three ways of a set quarantined, and every tracker entry on a line of its own in
    that set, so each ownership of the one usable way completes a single operation."""
    env = await make_env(dut, NAME, seed=85, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    timing = HomeTiming(env)
    await quarantine_three_ways(env, ONE_WAY_SET, ONE_WAY_POISON_BANK)
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY, quarantined=True)
    start = len(env.finals)
    push_one_way_lines(env)
    try:
        await env.finish(bound=bound)
    finally:
        worst = worst_latency(env.finals[start:])
        text = (f"BOUND response with one usable way and one operation per line: worst "
                f"seen {worst} cycles, bound {bound} cycles ({100.0 * worst / bound:.0f}%), "
                f"{env.home.grants} grants, {env.home.writebacks} writebacks, "
                f"{timing.describe(False, quarantined=True)}")
        env.log.info(text)
        print(text, flush=True)


# RANDOM TRAFFIC ON ONE SET

RANDOM_SET = 60
RANDOM_TAGS = range(1, 7)  # six lines on four ways
RANDOM_REQUESTERS = 64
RANDOM_OPS = 24            # per requester
RANDOM_HOT_SHARE = 0.5
RANDOM_BARRIERS = {10: 3, 11: 4}


@cocotb.test()
async def test_response_bound_random_set_home_retry(dut):
    """64 full windows on six lines of one set with a full tracker, every first acquire
    refused, random snoops on lines with queued work and a snoop after every grant of the
    hot line, WB_ACKs as late as the home latency allows, and barrier operations."""
    env = await make_env(dut, NAME, seed=87, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    timing = HomeTiming(env)
    rng = random.Random(87)
    for bar, members in RANDOM_BARRIERS.items():
        await env.stage_barrier(bar, members)
    env.home.retry_rate = 1.0
    env.home.credit_delay = (CREDIT_GRANT_DELAY, CREDIT_GRANT_DELAY)
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)
    env.home.snoop_rate = 0.02
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY, CREDIT_GRANT_DELAY)

    lines = [line_addr(RANDOM_SET, tag) for tag in RANDOM_TAGS]
    hot = lines[0]
    env.counter(hot)

    def snoop_next_grant(cycle, line):
        if line == line_of(hot):
            env.home.snoop_next_grant[line] = (D.SNP_INV_RET_DIRTY, 1)

    env.home.acquire_hooks.append(snoop_next_grant)
    generations = BarrierGenerations(env, RANDOM_BARRIERS)
    start = len(env.finals)
    for requester in env.add_requesters(RANDOM_REQUESTERS, first=1, timeout=100000):
        for _ in range(RANDOM_OPS):
            pick = rng.random()
            if pick < RANDOM_HOT_SHARE:
                requester.push(D.OP_ADD, D.SIZE_64, hot, rng.randrange(1, 999))
            elif pick < 0.9:
                requester.push(*random_int_op(rng, lines[1:]))
            else:
                bar = rng.choice(sorted(RANDOM_BARRIERS))
                if rng.random() < 0.2:
                    requester.push(D.OP_BAR_QUERY, D.SIZE_32, 0, bar)
                else:
                    requester.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, generations.operand(bar))
    try:
        await env.finish(bound=bound)
    finally:
        memory = [r for r in env.finals[start:] if r.opc not in BARRIER_OPS]
        barrier = [r for r in env.finals[start:] if r.opc in BARRIER_OPS]
        worst = worst_latency(memory)
        releases = sum(1 for _, fields in env.events if fields["kind"] == D.EVT_RELEASE)
        text = (f"BOUND response on random traffic to one set with home RETRY: worst seen "
                f"{worst} cycles on an atomic and {worst_latency(barrier)} on a barrier "
                f"operation, bound {bound} cycles ({100.0 * worst / bound:.0f}%), "
                f"{env.home.grants} grants, {env.home.acquires} acquires, "
                f"{env.home.snoop_count} snoops, {env.home.writebacks} writebacks, "
                f"{env.stats['retries']} RETRY answers to requesters, {releases} releases, "
                f"{timing.describe(True)}")
        env.log.info(text)
        print(text, flush=True)
    if env.home.acquires <= env.home.grants or not env.stats["retries"]:
        raise TestFailure("no home RETRY or no full tracker")
    if not env.home.writebacks or not releases:
        raise TestFailure("no line of the set was written back or no barrier released")
    timing.check_resend()


@cocotb.test()
async def test_response_bound_one_way_many_lines_home_retry(dut):
    """The one-usable-way stimulus with every first acquire answered RETRY and its
    CREDIT_GRANT 80 cycles later."""
    env = await make_env(dut, NAME, seed=86, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    timing = HomeTiming(env)
    await quarantine_three_ways(env, ONE_WAY_SET, ONE_WAY_POISON_BANK)
    env.home.retry_rate = 1.0
    env.home.credit_delay = (CREDIT_GRANT_DELAY, CREDIT_GRANT_DELAY)
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY, CREDIT_GRANT_DELAY,
                                quarantined=True)
    start = len(env.finals)
    acquires = env.home.acquires
    grants = env.home.grants
    push_one_way_lines(env)
    try:
        await env.finish(bound=bound)
    finally:
        worst = worst_latency(env.finals[start:])
        text = (f"BOUND response with one usable way, one operation per line and home "
                f"RETRY: worst seen {worst} cycles, bound {bound} cycles "
                f"({100.0 * worst / bound:.0f}%), {env.home.grants - grants} grants, "
                f"{env.home.acquires - acquires} acquires, {env.home.writebacks} writebacks, "
                f"{timing.describe(True, quarantined=True)}")
        env.log.info(text)
        print(text, flush=True)
    if env.home.acquires - acquires < 2 * (env.home.grants - grants):
        raise TestFailure("a first acquire was granted without RETRY")
    timing.check_resend()


# RESEND UNDER LOAD ON M_HREQ

RESEND_REQUESTERS = 64
RESEND_OPS = 48            # per requester, each on a line of its own
RESEND_HOME_LATENCY = (1, 3)
RESEND_WB_ACK_DELAY = (1, 3)
RESEND_HELD_FROM = 8       # CREDIT_GRANTs of these miss buffers and up go out together
RESEND_HOLD = 60           # cycles the first held CREDIT_GRANT waits at most


class CreditBatches:
    """Holds the CREDIT_GRANTs of the high miss buffers and sends them back to back,
    highest tag first, once every one of them is parked or the first has waited
    RESEND_HOLD cycles. The others follow their RETRY after one cycle."""

    def __init__(self, env, descending=True):
        self.held = []                 # (cycle, tag)
        self.batches = 0
        self.largest = 0
        home = env.home
        tick = home.tick

        def batched_tick(cycle):
            tick(cycle)
            keep = []
            for item in home.timed:
                if item[1] == "credit" and item[2] >= RESEND_HELD_FROM:
                    self.held.append((cycle, item[2]))
                else:
                    keep.append(item)
            home.timed = keep
            full = len(self.held) == D.NUM_MB - RESEND_HELD_FROM
            if self.held and (full or cycle - self.held[0][0] >= RESEND_HOLD):
                for _, tag in sorted(self.held, key=lambda item: item[1], reverse=descending):
                    home.out.append((HGNT.pack(type=D.HGNT_CREDIT, tag=tag), None))
                self.batches += 1
                self.largest = max(self.largest, len(self.held))
                self.held = []

        home.tick = batched_tick


async def resend_under_load(dut, seed, descending):
    """Every request on a line of its own across all sets, so every miss past the first
    256 evicts a victim, and the home answers within a few cycles. Every first acquire
    is answered RETRY, so the low miss buffers keep sending acquires and writebacks
    while the parked high ones are credited together."""
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=RESEND_HOME_LATENCY)
    timing = HomeTiming(env)
    batches = CreditBatches(env, descending)
    env.home.retry_rate = 1.0
    env.home.credit_delay = (1, 1)
    env.home.wb_ack_delay = RESEND_WB_ACK_DELAY
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY, CREDIT_GRANT_DELAY)

    requesters = env.add_requesters(RESEND_REQUESTERS, first=1, timeout=100000)
    for step in range(RESEND_OPS):
        for index, requester in enumerate(requesters):
            serial = step * RESEND_REQUESTERS + index
            addr = line_addr(serial % D.NUM_SET, 1 + serial // D.NUM_SET)
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1 + step)
    try:
        await env.finish(bound=bound)
    finally:
        text = (f"BOUND resend under load, {'highest' if descending else 'lowest'} tag "
                f"credited first: longest resend {timing.resend} cycles (tag "
                f"{timing.resend_tag}), {timing.late_resends} of {timing.resends} resends "
                f"over R = {spec.BOUND_RESEND}, {batches.batches} credit batches of up to "
                f"{batches.largest}, {env.home.acquires} acquires, {env.home.writebacks} "
                f"writebacks, {env.cycle} cycles")
        env.log.info(text)
        print(text, flush=True)
    if batches.largest < D.NUM_MB - RESEND_HELD_FROM or env.home.writebacks == 0:
        raise TestFailure("the high miss buffers were never parked together, or no victim "
                          "was written back")
    timing.check_resend()


@cocotb.test()
async def test_resend_under_load_highest_first(dut):
    """Parked high miss buffers credited together, highest first, beside new misses and
    writebacks of the low ones, each resend within R."""
    await resend_under_load(dut, seed=90, descending=True)


@cocotb.test()
async def test_resend_under_load_lowest_first(dut):
    """The same with the lowest parked buffer credited first."""
    await resend_under_load(dut, seed=89, descending=False)
