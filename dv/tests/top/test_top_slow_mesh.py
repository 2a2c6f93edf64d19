import random

import cocotb

from tb import spec
from tb.coverage import report
from tb.defs import D
from tb.flits import HGNT
from tb.links import TestFailure
from tb.model import BARRIER_OPS, op_name, status_name
from tb.scenarios import BarrierGenerations, line_addr, make_env, random_int_op

from test_top_fadd_bank import (PortTimes, image_errors, setup_lines, snoop_events, word,
                                writeback_events)

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1200)
NAME = "top_slow_mesh"
OPTIONS = BENCH["parameters"]

# The home queues a GRANT at its delay and sends its beats behind those of earlier GRANTs,
# so the delay is set short of L to keep bursts of misses within L at the ports.
HOME_LATENCY = 120
HOME_GRANT_DELAY = 104
NO_RESEND = 10 ** 6
WARMUP = 200
ACTIVITY = 2000
WATCH_EVERY = 16
EXTRA_CYCLES = 60000                          # drain after the traffic stops

FP32_HALF = 0x3F000000
FP32_TENTH = 0x3DCCCCCD
FP32_ONE_AND_HALF = 0x3FC00000
FP64_ONE = 0x3FF0000000000000
FP64_TENTH = 0x3FB999999999999A
FP64_QUARTER = 0x3FD0000000000000

# FADD STREAMS
# One word per stream in a line of its own, either stream k on bank k or all six on one
# bank. The integer ADDs use the bank of the first stream, on a line of their own and
# beside its FP32 word.
STREAM_WORDS = (                              # set, size, offset in the granule, addend
    (8, D.SIZE_32, 0, FP32_ONE_AND_HALF),
    (9, D.SIZE_64, 0, FP64_ONE),
    (10, D.SIZE_32, 4, FP32_TENTH),
    (11, D.SIZE_64, 0, FP64_TENTH),
    (12, D.SIZE_64, 0, FP64_QUARTER),
    (13, D.SIZE_32, 0, FP32_HALF),
)
STREAM_BANKS = {"six banks": (0, 1, 2, 3, 4, 5), "one bank": (0, 0, 0, 0, 0, 0)}
STREAM_REQUESTERS = 6                         # per word, more windows than tracker entries
STREAM_WINDOW = 2
STREAM_LATE_COPY = 0.2                        # share of FADDs sent again after their answer
INTEGER_BANK = 0
INTEGER_WORDS = (                             # set, size, offset in the granule, requesters
    (14, D.SIZE_64, 0, 6),
    (8, D.SIZE_32, 4, 4),
)
INTEGER_WINDOW = 2
FIRST_RID = 1


def require(condition, message):
    if not condition:
        raise TestFailure(message)


def describe_delay(delay):
    low, high = delay
    return f"{high}" if low == high else f"random {low} to {high}"


# TRAFFIC

class Feeds:
    """Requesters that keep their windows full until a stop cycle of their own, each
    going round a list of operations."""

    def __init__(self, env):
        self.env = env
        self.items = []                       # [requester, stop, operations, next index]

    def add(self, requester, stop, *operations):
        self.items.append([requester, stop, operations, 0])

    def top_up(self):
        for item in self.items:
            requester, stop, operations, index = item
            if self.env.cycle >= stop:
                continue
            while len(requester.pending) < 2 * requester.window:
                requester.push(*operations[index % len(operations)])
                index += 1
            item[3] = index

    def running(self):
        return any(self.env.cycle < item[1] for item in self.items)


def stream_words(layout="six banks"):
    return [(word(set_index, 1, bank, offset), size, addend)
            for (set_index, size, offset, addend), bank in zip(STREAM_WORDS,
                                                               STREAM_BANKS[layout])]


def integer_words():
    return [(word(set_index, 1, INTEGER_BANK, offset), size, count)
            for set_index, size, offset, count in INTEGER_WORDS]


def add_streams(env, feeds, layout, requesters, window, stream_stop, integer_stop,
                late_copy=0.0):
    rid = FIRST_RID
    for addr, size, addend in stream_words(layout):
        for _ in range(requesters):
            feeds.add(env.requester(rid, timeout=NO_RESEND, window=window, late_copy=late_copy),
                      stream_stop, (D.OP_FADD, size, addr, addend))
            rid += 1
    for addr, size, count in integer_words():
        env.counter(addr, size)
        for index in range(count):
            feeds.add(env.requester(rid, timeout=NO_RESEND, window=INTEGER_WINDOW),
                      integer_stop, (D.OP_ADD, size, addr, 1 + index))
            rid += 1
    return rid


async def setup_stream_lines(env, layout="six banks"):
    await setup_lines(env, [(D.OP_SWAP, size, addr, 0)
                            for addr, size, _ in stream_words(layout)]
                      + [(D.OP_LOAD, size, addr, 0) for addr, size, _ in integer_words()])


# RESPONSE TIMES

def copy_waits(env):
    """(wait, arrival, answer cycle, status, request) for every copy that reached the
    unit. Requesters here resend only after RETRY, so the first response after a copy
    is its answer. A copy still open has answer None and its wait up to now."""
    waits = []
    for requester in env.requesters.values():
        for request in requester.all:
            for _, arrived in request.deliveries:
                answer = next(((cycle, status) for cycle, status, _ in request.responses
                               if cycle > arrived), None)
                if answer is None:
                    waits.append((env.cycle - arrived, arrived, None, None, request))
                else:
                    waits.append((answer[0] - arrived, arrived, answer[0], answer[1],
                                  request))
    return waits


def wait_text(item):
    wait, arrived, answered, status, request = item
    if answered is None:
        ending = "still open"
    else:
        ending = f"answered {status_name(status)} in cycle {answered}"
    return (f"{wait} cycles for rid {request.rid} seq {request.seq} {op_name(request.opc)} "
            f"at {request.addr:#x} (on s_req in cycle {arrived}, {ending})")


class Overdue:
    """Logs the first copy found open for longer than the bound, while the traffic runs.
    The end checks fail it."""

    def __init__(self, env, bound):
        self.env = env
        self.bound = bound
        self.first = None

    def look(self):
        if self.first is not None:
            return
        env = self.env
        for requester in env.requesters.values():
            for request in requester.outstanding.values():
                if not request.deliveries:
                    continue
                arrived = request.deliveries[-1][1]
                if any(cycle > arrived for cycle, _, _ in request.responses):
                    continue
                if env.cycle - arrived > self.bound:
                    self.first = (env.cycle, request, arrived)
                    env.log.warning("cycle %d: rid %d seq %d %s at %#x open since cycle %d, "
                                    "more than B = %d%s", env.cycle, request.rid, request.seq,
                                    op_name(request.opc), request.addr, arrived, self.bound,
                                    env.stuck())
                    return


async def run_traffic(env, feeds, bound):
    """Keep the feeds topped up until they stop, then drain with a cycle limit."""
    overdue = Overdue(env, bound)
    while feeds.running():
        if env.cycle % WATCH_EVERY == 0:
            feeds.top_up()
            overdue.look()
        await env.run(cycles=1)
    await drain(env, overdue)


async def drain(env, overdue):
    """Run until every requester is idle, within EXTRA_CYCLES."""
    limit = env.cycle + EXTRA_CYCLES
    while any(r.busy() for r in env.requesters.values()):
        require(env.cycle < limit, f"requests still open {EXTRA_CYCLES} cycles after the "
                f"traffic stopped ({env.summary()}){env.stuck()}")
        overdue.look()
        await env.run(cycles=WATCH_EVERY)


def group_worst(waits, test):
    chosen = [item for item in waits if test(item[4])]
    return max(chosen, key=lambda item: item[0], default=None)


async def finish(env, times, title, bound, figures, snoop_bound=None):
    """Model and image checks, every copy answered within the bound, and one figure
    line with the worst response of the test."""
    errors = []
    waits = []
    try:
        await env.drain()
        # Late copies are replayed behind the queued responses, which a slow mesh lets out
        # more slowly than the end checks allow for.
        limit = env.cycle + bound
        while env.cycle < limit and any(item[2] is None for item in copy_waits(env)):
            await env.run(cycles=WATCH_EVERY)
        await env.sweep()
        result = env.check(bound=float("inf"))
        report(env.log, env.bench)
        waits = copy_waits(env)
        late = sorted((item for item in waits if item[0] > bound), key=lambda item: item[1])
        errors += [f"answer after {wait_text(item)}, more than B = {bound}"
                   for item in late[:5]]
        if len(late) > 5:
            errors.append(f"{len(late)} copies in all answered later than B = {bound}")
        errors += [f"copy without an answer: {wait_text(item)}" for item in waits
                   if item[2] is None][:5]
        if snoop_bound is not None:
            errors += [f"snoop answer of line {line:#x} {answered - sent} cycles after its "
                       f"snoop in cycle {sent}, more than {snoop_bound}"
                       for sent, answered, line, _, _ in times.snoops
                       if answered - sent > snoop_bound][:5]
        events = snoop_events(times) + writeback_events(env)
        errors += image_errors(env, result, events)
        for error in errors[:10]:
            env.log.error("%s", error)
    finally:
        waits = waits or copy_waits(env)
        worst = max(waits, key=lambda item: item[0], default=None)
        over = sum(1 for item in waits if item[0] > bound)
        if worst is None:
            headline = "no response times"
        else:
            headline = (f"worst response {wait_text(worst)} against B = {bound} "
                        f"({100.0 * worst[0] / bound:.0f}%)")
        text = (f"SLOW_MESH {title}: {headline}, {over} copies over B, {len(waits)} copies, "
                f"{env.stats['retries']} RETRY answers, {figures(waits)}")
        env.log.info("%s", text)
        print(text, flush=True)
    if errors:
        raise TestFailure(f"{len(errors)} failed checks, first: {errors[0]}")


def credit_text(env):
    return (f"m_rsp credits back within {env.m_rsp.longest_return} cycles, m_hreq within "
            f"{env.m_hreq.longest_return or 1}, m_snprsp within "
            f"{env.m_snprsp.longest_return or 1}")


# SLOW M_RSP CREDITS BESIDE FADD STREAMS

def stream_figures(env, layout, start, stop):
    words = {addr for addr, _, _ in stream_words(layout)}
    integers = {addr for addr, _, _ in integer_words()}

    def figures(waits):
        fadd = group_worst(waits, lambda request: request.opc == D.OP_FADD
                           and request.addr in words)
        integer = group_worst(waits, lambda request: request.opc == D.OP_ADD
                              and request.addr in integers)
        done = sum(1 for r in env.finals if r.opc == D.OP_FADD and start <= r.final[0] < stop)
        adds = sum(1 for r in env.finals if r.opc == D.OP_ADD and r.addr in integers
                   and start <= r.final[0] < stop)
        return (f"worst FADD {fadd[0] if fadd else '-'} cycles, worst integer ADD "
                f"{integer[0] if integer else '-'} cycles, {done} FADDs and {adds} ADDs "
                f"answered while the streams ran ({(done + adds) / (stop - start):.3f} per "
                f"cycle), {credit_text(env)}")
    return figures


async def slow_mesh_streams(dut, seed, layout, delay, spacing=1, phases=None):
    """Six FADD streams and integer ADDs on the bank of the first, with the mesh
    returning m_rsp credits after delay cycles, at most one every spacing cycles and,
    with phases, only in the open cycles of a period. The streams run for longer than
    the bound after the last integer ADD is placed, so a starved ADD is late while they
    run."""
    # A burst of RSP_CREDITS flits gets its credits back at the spacing, so the last one
    # can come back that much later than the delay. Closed cycles of a period add at
    # most one period.
    cr = delay[1] + (spacing - 1) * (spec.RSP_CREDITS - 1)
    if phases is not None:
        cr += phases[0]
    bound = spec.response_bound(HOME_LATENCY, cr)
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(HOME_GRANT_DELAY, HOME_GRANT_DELAY))
    env.m_rsp.return_delay = delay
    env.m_rsp.return_spacing = spacing
    env.m_rsp.return_phases = phases
    times = PortTimes(env)
    await setup_stream_lines(env, layout)

    start = env.cycle
    integer_stop = start + WARMUP + ACTIVITY
    stream_stop = integer_stop + bound + 300
    feeds = Feeds(env)
    add_streams(env, feeds, layout, STREAM_REQUESTERS, STREAM_WINDOW, stream_stop,
                integer_stop, STREAM_LATE_COPY)
    await run_traffic(env, feeds, bound)
    every = "" if spacing == 1 else f" at most one every {spacing} cycles"
    if phases is not None:
        every += f" in cycles {sorted(phases[1])} of every {phases[0]}"
    await finish(env, times, f"FADD streams on {layout}, Cr {describe_delay(delay)}{every}",
                 bound, stream_figures(env, layout, start + WARMUP, stream_stop))
    require(env.m_rsp.longest_return <= cr, f"an m_rsp credit came back after "
            f"{env.m_rsp.longest_return} cycles, more than the Cr = {cr} of the bound")


@cocotb.test()
async def test_one_bank_mesh_credit_10(dut):
    """Streams on one bank, every m_rsp credit back 10 cycles after its flit."""
    await slow_mesh_streams(dut, seed=701, layout="one bank", delay=(10, 10))


@cocotb.test()
async def test_one_bank_mesh_credit_30(dut):
    """Streams on one bank, every m_rsp credit back 30 cycles after its flit."""
    await slow_mesh_streams(dut, seed=702, layout="one bank", delay=(30, 30))


@cocotb.test()
async def test_one_bank_mesh_credit_100(dut):
    """Streams on one bank, every m_rsp credit back 100 cycles after its flit."""
    await slow_mesh_streams(dut, seed=703, layout="one bank", delay=(100, 100))


@cocotb.test()
async def test_one_bank_mesh_credit_random_10(dut):
    """Streams on one bank, each m_rsp credit back 1 to 10 cycles after its flit."""
    await slow_mesh_streams(dut, seed=704, layout="one bank", delay=(1, 10))


@cocotb.test()
async def test_one_bank_mesh_credit_random_30(dut):
    """Streams on one bank, each m_rsp credit back 1 to 30 cycles after its flit."""
    await slow_mesh_streams(dut, seed=705, layout="one bank", delay=(1, 30))


@cocotb.test()
async def test_one_bank_mesh_credit_random_100(dut):
    """Streams on one bank, each m_rsp credit back 1 to 100 cycles after its flit."""
    await slow_mesh_streams(dut, seed=706, layout="one bank", delay=(1, 100))


@cocotb.test()
async def test_six_banks_mesh_credit_10(dut):
    """Streams on six banks, every m_rsp credit back 10 cycles after its flit."""
    await slow_mesh_streams(dut, seed=711, layout="six banks", delay=(10, 10))


@cocotb.test()
async def test_six_banks_mesh_credit_30(dut):
    """Streams on six banks, every m_rsp credit back 30 cycles after its flit."""
    await slow_mesh_streams(dut, seed=712, layout="six banks", delay=(30, 30))


@cocotb.test()
async def test_six_banks_mesh_credit_100(dut):
    """Streams on six banks, every m_rsp credit back 100 cycles after its flit."""
    await slow_mesh_streams(dut, seed=713, layout="six banks", delay=(100, 100))


@cocotb.test()
async def test_six_banks_mesh_credit_random_10(dut):
    """Streams on six banks, each m_rsp credit back 1 to 10 cycles after its flit."""
    await slow_mesh_streams(dut, seed=714, layout="six banks", delay=(1, 10))


@cocotb.test()
async def test_six_banks_mesh_credit_random_30(dut):
    """Streams on six banks, each m_rsp credit back 1 to 30 cycles after its flit."""
    await slow_mesh_streams(dut, seed=715, layout="six banks", delay=(1, 30))


@cocotb.test()
async def test_six_banks_mesh_credit_random_100(dut):
    """Streams on six banks, each m_rsp credit back 1 to 100 cycles after its flit."""
    await slow_mesh_streams(dut, seed=716, layout="six banks", delay=(1, 100))


@cocotb.test()
async def test_one_bank_mesh_credit_every_other_cycle(dut):
    """Streams on one bank, each m_rsp credit back 10 cycles after its flit and never two
    in adjacent cycles, so the unit's response queue frees an entry every other cycle."""
    await slow_mesh_streams(dut, seed=717, layout="one bank", delay=(10, 10), spacing=2)


@cocotb.test()
async def test_six_banks_mesh_credit_six_in_eight(dut):
    """Streams on six banks and the integer ADDs on the bank of one stream, with m_rsp
    credits back 8 to 10 cycles after their flits, in six cycles of every eight and never
    in the other two."""
    await slow_mesh_streams(dut, seed=718, layout="six banks", delay=(8, 8),
                            phases=(8, {6, 7, 0, 1, 2, 3}))


# MIXED TRAFFIC

MIXED_DELAY = (1, 30)
MIXED_REQUESTERS = 48
MIXED_OPS = 48                                # per requester
MIXED_HOT_SETS = (16, 17)
MIXED_HOT_TAGS = (1, 2, 3)
MIXED_MISS_SETS = (20, 21, 22, 23)
MIXED_MISS_TAGS = range(1, 9)                 # twice the ways, so misses evict
MIXED_BARRIERS = {12: 3, 13: 5}
MIXED_SNOOP_RATE = 0.01


def cas128_operand(rng):
    return rng.randrange(3) | rng.randrange(3) << 64 | rng.randrange(3) << 128


@cocotb.test()
async def test_mixed_mesh_credit_random_30(dut):
    """48 requesters with full windows of FADDs on the six stream words, integer and
    CAS128 operations on hot lines, ADDs that miss and evict, barrier operations and
    random snoops of lines with queued work, with m_rsp credits back 1 to 30 cycles
    after their flits."""
    bound = spec.response_bound(HOME_LATENCY, MIXED_DELAY[1])
    env = await make_env(dut, NAME, seed=731, options=OPTIONS,
                         home_latency=(HOME_GRANT_DELAY, HOME_GRANT_DELAY))
    env.m_rsp.return_delay = MIXED_DELAY
    times = PortTimes(env)
    rng = random.Random(731)
    for bar, members in MIXED_BARRIERS.items():
        await env.stage_barrier(bar, members)
    await setup_stream_lines(env)
    env.home.snoop_rate = MIXED_SNOOP_RATE
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)

    streams = stream_words()
    hot = [line_addr(set_index, tag) for set_index in MIXED_HOT_SETS for tag in MIXED_HOT_TAGS]
    misses = [line_addr(set_index, tag, 8 * rng.randrange(D.NUM_BANK))
              for set_index in MIXED_MISS_SETS for tag in MIXED_MISS_TAGS]
    for addr in misses:
        env.counter(addr)
    generations = BarrierGenerations(env, MIXED_BARRIERS)
    for requester in env.add_requesters(MIXED_REQUESTERS, first=FIRST_RID, timeout=NO_RESEND):
        for _ in range(MIXED_OPS):
            pick = rng.random()
            if pick < 0.35:
                addr, size, addend = rng.choice(streams)
                requester.push(D.OP_FADD, size, addr, addend)
            elif pick < 0.7:
                requester.push(*random_int_op(rng, hot))
            elif pick < 0.8:
                requester.push(D.OP_ADD, D.SIZE_64, rng.choice(misses), rng.randrange(1, 99))
            elif pick < 0.9:
                base = rng.choice(hot) + 16 * rng.randrange(D.LINE_BYTES // 16)
                requester.push(D.OP_CAS128, D.SIZE_128, base, cas128_operand(rng))
            else:
                bar = rng.choice(sorted(MIXED_BARRIERS))
                if rng.random() < 0.2:
                    requester.push(D.OP_BAR_QUERY, D.SIZE_32, 0, bar)
                else:
                    requester.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, generations.operand(bar))
    start = env.cycle
    overdue = Overdue(env, bound)
    await drain(env, overdue)
    stop = env.cycle

    def figures(waits):
        barrier = group_worst(waits, lambda request: request.opc in BARRIER_OPS)
        releases = sum(1 for _, fields in env.events if fields["kind"] == D.EVT_RELEASE)
        snoop_waits = [answered - sent for sent, answered, _, _, _ in times.snoops]
        return (f"worst barrier operation {barrier[0] if barrier else '-'} cycles, "
                f"{len(env.finals)} executed in {stop - start} cycles, {env.home.snoop_count} "
                f"snoops answered within {max(snoop_waits, default=0)} cycles, "
                f"{env.home.writebacks} writebacks, {releases} releases, "
                f"{credit_text(env)}")

    await finish(env, times, f"mixed traffic, Cr {describe_delay(MIXED_DELAY)}", bound,
                 figures)
    require(env.home.snoop_count and env.home.writebacks and env.stats["retries"],
            "no snoop, no writeback or no RETRY, so the mix missed part of its aim")


# SLOW HOME CREDITS WITH SNOOPS OF BUSY LINES
# The home returns m_hreq and m_snprsp credits as late as L allows and acknowledges
# WRITEBACKs as late as L allows. Every GRANT is followed by a snoop, so every ownership
# ends in a snoop answer.

HOME_SNOOP_DELAY = (1, 40)                    # cycles from a GRANT to its snoop
HOME_STREAM_REQUESTERS = 3                    # per word
HOME_VICTIM_SETS = (40, 41, 42, 43)
HOME_VICTIM_TAGS = range(1, 7)                # more lines than ways, so misses evict
HOME_VICTIM_RIDS = range(60, 68)


class HomeAnswers:
    """The home's answer times as the bound counts L, from the ACQUIRE_UNIQUE to its second
    GRANT beat and from the last WRITEBACK beat to its WB_ACK, less the cycles in which
    the home had a flit but no s_hgnt credit. The Home-node protocol makes the home wait
    for the unit's snoop answers as well. Cycles in which the head of its in-order m_hreq
    queue waits for a snoop of its line are left out, and a WB_ACK is counted from the
    answer of the last snoop it waits for. The raw waits are kept for the report."""

    def __init__(self, env):
        self.env = env
        self.paused = 0                       # running total of left-out cycles
        self.held_cycle = None
        self.held = 0                         # of those, cycles held for a snoop
        self.acquired = {}                    # tag -> (cycle, line, paused, held)
        self.written = {}                     # tag -> [start, paused, open snoop ids, beat]
        self.latency = 0
        self.slowest = None                   # (raw wait, acquire cycle, line, held cycles)
        self.slowest_wb_ack = 0               # raw, from the last WRITEBACK beat
        home = env.home
        on_hreq = home.on_hreq
        drive = env.s_hgnt.drive
        tick = home.tick
        on_snprsp = home.on_snprsp

        def seen_hreq(cycle, fields):
            if fields["type"] == D.HREQ_ACQUIRE:
                self.acquired[fields["tag"]] = (cycle, fields["line"], self.paused,
                                                self.held)
            elif fields["beat"] == 1:
                # WB_ACK waits for the snoops of the line sent before the WRITEBACK, so
                # L is counted from the last of their answers
                snoops = {sid for sid, snoop in home.snoops.items()
                          if snoop[0] == fields["line"]}
                self.written[fields["tag"]] = [cycle, self.paused, snoops, cycle]
            on_hreq(cycle, fields)

        def seen_snprsp(cycle, fields):
            on_snprsp(cycle, fields)
            if fields["data_flag"] and fields["beat"] == 0:
                return
            for written in self.written.values():
                if fields["id"] in written[2]:
                    written[2].discard(fields["id"])
                    if not written[2]:
                        written[0], written[1] = cycle, self.paused

        def seen_tick(cycle):
            if home.requests and home.requests[0][0] <= cycle:
                line = home.requests[0][1]["line"]
                if line in home.owned and line in home.snoop_line:
                    self.paused += 1
                    self.held += 1
                    self.held_cycle = cycle
            tick(cycle)

        def seen_hgnt(cycle, flit):
            if (flit is None and home.out and not env.s_hgnt.credits
                    and self.held_cycle != cycle):
                self.paused += 1
            if flit is not None:
                fields = HGNT.unpack(flit)
                kind, tag = fields["type"], fields["tag"]
                if kind == D.HGNT_GRANT and fields["beat"] == 1 and tag in self.acquired:
                    sent, line, paused, held = self.acquired.pop(tag)
                    self.latency = max(self.latency, cycle - sent - (self.paused - paused))
                    if self.slowest is None or cycle - sent > self.slowest[0]:
                        self.slowest = (cycle - sent, sent, line, self.held - held)
                elif kind == D.HGNT_WB_ACK and tag in self.written:
                    sent, paused, _, written = self.written.pop(tag)
                    self.latency = max(self.latency, cycle - sent - (self.paused - paused))
                    self.slowest_wb_ack = max(self.slowest_wb_ack, cycle - written)
            return drive(cycle, flit)

        home.on_hreq = seen_hreq
        home.on_snprsp = seen_snprsp
        home.tick = seen_tick
        env.s_hgnt.drive = seen_hgnt

    def describe(self, times):
        if self.slowest is None:
            return "no acquire granted"
        wait, sent, line, held = self.slowest
        snoops = [(snooped, answered) for snooped, answered, snooped_line, _, _ in times.snoops
                  if snooped_line == line and snooped < sent < answered]
        return (f"home answered within L = {self.latency} less its holds, slowest "
                f"ACQUIRE_UNIQUE line {line:#x} in cycle {sent} granted after {wait} cycles, "
                f"{held} of them with the home holding its queue for a snoop, snoop of the "
                f"line open then (sent, answered) {snoops}, slowest WB_ACK "
                f"{self.slowest_wb_ack} cycles after its WRITEBACK")


def snoop_credit_wait(home_delay):
    """A snoop answer with data can wait for two m_snprsp credits that the home returns
    as late as it may, 2L - 4 cycles after the unit could otherwise send."""
    return 2 * home_delay - 4


async def slow_home(dut, seed, home_delay, mesh_delay):
    bound = spec.response_bound(
        HOME_LATENCY, mesh_delay[1],
        line_work=spec.BOUND_LINE_WORK + snoop_credit_wait(home_delay[1]))
    # The snoop answer bound of the other benches, line work and the read-out wait of a
    # snoop slot, plus the wait for m_snprsp credits
    snoop_bound = (spec.BOUND_LINE_WORK + spec.BOUND_SNOOP_READOUT_WAIT
                   + snoop_credit_wait(home_delay[1]))
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(HOME_GRANT_DELAY, HOME_GRANT_DELAY))
    env.m_rsp.return_delay = mesh_delay
    env.m_hreq.return_delay = home_delay
    env.m_snprsp.return_delay = home_delay
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)
    home = HomeAnswers(env)
    times = PortTimes(env)
    await setup_stream_lines(env)
    victims = [word(set_index, tag, 1 + tag % (D.NUM_BANK - 1))
               for set_index in HOME_VICTIM_SETS for tag in HOME_VICTIM_TAGS]
    for addr in victims:
        env.counter(addr)
    env.home.snoop_every_fill = HOME_SNOOP_DELAY

    start = env.cycle
    integer_stop = start + WARMUP + ACTIVITY
    stream_stop = integer_stop + bound + 300
    feeds = Feeds(env)
    add_streams(env, feeds, "six banks", HOME_STREAM_REQUESTERS, STREAM_WINDOW, stream_stop,
                integer_stop)
    for index, rid in enumerate(HOME_VICTIM_RIDS):
        addresses = victims[index::len(HOME_VICTIM_RIDS)]
        feeds.add(env.requester(rid, timeout=NO_RESEND, window=STREAM_WINDOW), integer_stop,
                  *[(D.OP_ADD, D.SIZE_64, addr, 1 + step) for step, addr in enumerate(addresses)])
    await run_traffic(env, feeds, bound)
    stop = env.cycle

    def figures(waits):
        snoop_waits = [answered - sent for sent, answered, _, _, _ in times.snoops]
        fadd = group_worst(waits, lambda request: request.opc == D.OP_FADD)
        return (f"worst FADD {fadd[0] if fadd else '-'} cycles, {len(times.snoops)} snoops "
                f"answered within {max(snoop_waits, default=0)} cycles of {snoop_bound}, "
                f"{env.home.writebacks} writebacks, {env.home.grants} grants, "
                f"{home.describe(times)}, {len(env.finals)} executed in {stop - start} "
                f"cycles, {credit_text(env)}")

    await finish(env, times, f"snoops of busy lines, home credits back after "
                 f"{describe_delay(home_delay)}, Cr {describe_delay(mesh_delay)}", bound,
                 figures, snoop_bound=snoop_bound)
    require(home.latency <= HOME_LATENCY, f"the home answered within {home.latency} cycles "
            f"less its holds, more than the L = {HOME_LATENCY} of the bound")
    require(env.m_snprsp.longest_return >= home_delay[1] - 10,
            f"m_snprsp credits came back within {env.m_snprsp.longest_return} cycles, so "
            f"the home never used the L it may take")
    require(env.home.writebacks and env.home.snoop_count > len(STREAM_WORDS),
            "no writeback or too few snoops, so the stimulus missed its aim")


@cocotb.test()
async def test_home_credits_latest(dut):
    """m_hreq and m_snprsp credits back L = 120 cycles after their flits, m_rsp credits
    in the next cycle."""
    await slow_home(dut, seed=741, home_delay=(HOME_LATENCY, HOME_LATENCY),
                    mesh_delay=(1, 1))


@cocotb.test()
async def test_home_credits_random_slow_mesh(dut):
    """m_hreq and m_snprsp credits back 1 to 120 cycles after their flits, m_rsp credits
    1 to 10 cycles after theirs."""
    await slow_home(dut, seed=742, home_delay=(1, HOME_LATENCY), mesh_delay=(1, 10))
