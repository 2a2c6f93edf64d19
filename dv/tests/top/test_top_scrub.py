import random

import cocotb
from cocotb.triggers import RisingEdge

from tb.defs import D
from tb.errors import clear_error_state, err_log
from tb.links import TestFailure
from tb.scenarios import line_addr, make_env
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_scrub"
OPTIONS = BENCH["parameters"]

SCRUB_INTERVAL = 8
HOME_LATENCY = 24
RESIDENT = D.NUM_SET * D.NUM_WAY  # every way holds a line
STREAM_SETS = range(4)
IDLE_SETS = range(4, D.NUM_SET)
STREAM_REQUESTERS = 6
FILL_REQUESTERS = 16

# One pass reads every resident line once, so a flip that lands before the scrub is
# enabled is read within RESIDENT intervals. The slack covers the phase of the interval
# counter at enable, the read and write-back of the last line and the APB read that
# sees the count.
PASS_CYCLES = RESIDENT * SCRUB_INTERVAL
SLACK = 64
BOUND = PASS_CYCLES + SLACK
STREAM_CAP = 4 * BOUND  # stream kept on this long at most, then stopped
RECOVERY_CAP = 2 * BOUND  # after the stream stops

CORR = 1 << spec.IRQ["CORR"]


def hamming_position(index):
    position = 2
    for _ in range(index + 1):
        position += 1
        while position & (position - 1) == 0:
            position += 1
    return position


def single_syndrome(bit):
    return 1 << (D.ROW_CHECK_W - 1) | hamming_position(bit)


def log_row(bank, row):
    return bank << (D.SET_W + D.WAY_W) | row


class Stream:
    """ADDs on the stream words, with every requester's window kept full."""

    def __init__(self, env, requesters, words, rng):
        self.env = env
        self.requesters = requesters
        self.words = words
        self.rng = rng
        self.running = True
        self.started = env.cycle
        self.stopped = None

    def refill(self):
        if not self.running:
            return
        for requester in self.requesters:
            while len(requester.pending) < D.WINDOW:
                requester.push(D.OP_ADD, D.SIZE_64, self.rng.choice(self.words),
                               self.rng.randrange(1, 1 << 16))

    def stop(self):
        self.running = False
        self.stopped = self.env.cycle
        for requester in self.requesters:
            requester.pending.clear()

    def rate(self, start, end):
        done = sum(1 for request in self.env.finals
                   if request.rid < STREAM_REQUESTERS and start <= request.final[0] < end)
        return done / max(1, end - start)


async def fill_cache(env):
    """One LOAD per line, four lines in every set, so every way is resident and idle."""
    lines = [line_addr(set_index, tag) for set_index in range(D.NUM_SET)
             for tag in range(1, D.NUM_WAY + 1)]
    fillers = env.add_requesters(FILL_REQUESTERS, first=100, timeout=8000)
    for index, addr in enumerate(lines):
        fillers[index % FILL_REQUESTERS].push(D.OP_LOAD, D.SIZE_64, addr)
    await env.drain()
    if len(env.home.owned) != RESIDENT or env.home.writebacks:
        raise TestFailure(f"fill left {len(env.home.owned)} lines owned and sent "
                          f"{env.home.writebacks} writebacks, {RESIDENT} and none expected")


async def poll_corrections(env, target, deadline, stream=None):
    """CORR_COUNT read back to back until it reaches target or the deadline passes.
    Returns (cycle, count) at every step of the count."""
    steps = []
    seen = 0
    while seen < target and env.cycle < deadline:
        if stream is not None:
            stream.refill()
        count = await env.read_reg("CORR_COUNT")
        if count != seen:
            steps.append((env.cycle, count))
            seen = count
    return steps


def reached(steps, count):
    return next((cycle for cycle, seen in steps if seen >= count), None)


async def scrub_run(dut, seed, title, granules=()):
    stream_on = bool(granules)
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    rng = random.Random(seed)
    errors = []
    await fill_cache(env)

    # REGISTERS
    await clear_error_state(env)
    await env.apb_write(spec.REG["IRQ_ENABLE"], spec.REG_RESET["IRQ_ENABLE"] | CORR)
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], SCRUB_INTERVAL)
    irq_rise = []

    async def watch_irq():
        await RisingEdge(dut.irq)
        irq_rise.append(env.cycle)

    cocotb.start_soon(watch_irq())

    # STREAM
    stream = None
    if stream_on:
        words = [line_addr(set_index, tag, 8 * granule) for set_index in STREAM_SETS
                 for tag in range(1, D.NUM_WAY + 1) for granule in granules]
        for word in words:
            env.counter(word)
        requesters = env.add_requesters(STREAM_REQUESTERS, timeout=8000)
        stream = Stream(env, requesters, words, rng)
        stream.refill()
        await env.run(cycles=200)
        stream.refill()
    else:
        # nothing leaves the unit while only the scrub runs
        env.watchdog = 10 ** 7

    # FLIPS
    # One data bit in one granule of every idle line. All four ways of an idle set hold
    # idle lines, so the way a line sits in does not matter.
    flips = {}
    for set_index in IDLE_SETS:
        for way in range(D.NUM_WAY):
            bank = rng.randrange(D.NUM_BANK)
            bit = rng.randrange(D.GRAN_W)
            row = spec.cache_row(set_index, way)
            flips[log_row(bank, row)] = bit
            env.inject("cache_data", bank, row, 1 << bit)
    await env.run(until=lambda: not env.injections, max_cycles=200, what="flips")
    await env.run(cycles=2)
    if stream is not None:
        stream.refill()
    early = await env.read_reg("CORR_COUNT")
    if early:
        errors.append(f"CORR_COUNT {early} before the scrub was enabled, although no "
                      f"request reads an idle line")

    # SCRUB
    await env.apb_write(spec.REG["CTRL"], 1)
    enabled = env.cycle
    target = len(flips)
    deadline = enabled + (STREAM_CAP if stream_on else RECOVERY_CAP)
    steps = await poll_corrections(env, target, deadline, stream)
    during = reached(steps, target)
    count_at_stop = steps[-1][1] if steps else 0
    stream_rate = None
    recovery = None
    if stream is not None:
        stream_rate = stream.rate(stream.started + 100, env.cycle)
        stream.stop()
        env.watchdog = 10 ** 7
        if during is None:
            more = await poll_corrections(env, target, env.cycle + RECOVERY_CAP)
            steps += more
            recovery = reached(more, target)
    done = reached(steps, target)
    half = reached(steps, (target + 1) // 2)
    spacing = None
    if done is not None and recovery is None:
        quarter, three_quarters = target // 4, 3 * target // 4
        spacing = ((reached(steps, three_quarters) - reached(steps, quarter))
                   / (three_quarters - quarter))

    # REPORT
    def cycles_from_enable(cycle):
        return "not reached" if cycle is None else f"{cycle - enabled} cycles"

    text = (f"SCRUB {title}: {target} flipped "
            f"idle lines of {RESIDENT} resident, SCRUB_INTERVAL {SCRUB_INTERVAL}, "
            f"all corrected after {cycles_from_enable(done)} "
            f"(half after {cycles_from_enable(half)}, first irq after "
            f"{cycles_from_enable(irq_rise[0] if irq_rise else None)}), "
            f"one pass {PASS_CYCLES} cycles by the specification, bound {BOUND} cycles")
    if spacing is not None:
        text += f", one correction every {spacing:.2f} cycles over the middle half"
    if stream is not None:
        text += (f", stream {stream_rate:.3f} ADD completions per cycle over "
                 f"{stream.stopped - stream.started} cycles, CORR_COUNT {count_at_stop} "
                 f"when it stopped")
        if recovery is not None:
            text += f", last correction {recovery - stream.stopped} cycles after it stopped"
    env.log.info("%s", text)
    print(text, flush=True)

    # CHECKS
    if done is None:
        errors.append(f"CORR_COUNT {steps[-1][1] if steps else 0} of {target} flipped idle "
                      f"lines when the poll gave up, bound {BOUND} cycles")
    elif done - enabled > BOUND:
        errors.append(f"{target} flipped idle lines corrected {done - enabled} cycles after "
                      f"the scrub enable, bound {BOUND} cycles")
    if not irq_rise or irq_rise[0] < enabled:
        errors.append(f"irq rose at {irq_rise}, scrub enabled at {enabled}")

    # every flip written back, so another full pass counts nothing
    await env.run(cycles=PASS_CYCLES + SLACK)
    corrected = await env.read_reg("CORR_COUNT")
    if corrected != target:
        errors.append(f"CORR_COUNT {corrected} a full pass after the corrections, {target} "
                      f"single flips made, each read once and written back")
    uncorrected = await env.read_reg("UNCORR_COUNT")
    if uncorrected:
        errors.append(f"UNCORR_COUNT {uncorrected} after single flips only")
    log = await env.read_reg("ERR_LOG")
    row = await env.read_reg("ERR_LOG_ROW")
    if row not in flips:
        errors.append(f"ERR_LOG_ROW {row:#x} is not a flipped row")
    elif log != err_log("cache_data", False, single_syndrome(flips[row])):
        errors.append(f"ERR_LOG {log:#x} for row {row:#x}, bit {flips[row]} was flipped")
    status = await env.read_reg("IRQ_STATUS")
    if not status & CORR:
        errors.append(f"IRQ_STATUS {status:#x} without the CORR cause")

    await env.apb_write(spec.REG["CTRL"], 0)
    env.watchdog = 4000
    env.last_progress = env.cycle
    await env.finish()
    if errors:
        for error in errors:
            env.log.error(error)
        raise TestFailure(f"{len(errors)} scrub checks failed, first: {errors[0]}")


@cocotb.test()
async def test_scrub_idle_lines_no_stream(dut):
    """Single flips in every idle line of a full cache, corrected by the scrub alone."""
    await scrub_run(dut, 501, "no stream")


@cocotb.test()
async def test_scrub_idle_lines_dense_stream(dut):
    """The same flips while six requesters keep ADDs on every granule of the other
    resident lines, so every bank is written, one per cycle where credits allow."""
    await scrub_run(dut, 502, "dense ADD stream on every bank", granules=range(8))


@cocotb.test()
async def test_scrub_idle_lines_bank0_stream(dut):
    """The same with the ADDs on granule 0 of the other lines, so only bank 0 is written."""
    await scrub_run(dut, 503, "ADD stream on bank 0", granules=[0])
