import random

import cocotb

from tb import spec
from tb.coverage import report
from tb.defs import D
from tb.errors import clear_error_state, err_log
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env

from test_top_fadd_bank import (FADD_BANK, OTHER_BANK, STREAMS, WARMUP, FaddStreams,
                                PortTimes, image_errors, latency, run_with_streams,
                                setup_lines, snoop_events, word, worst_latency,
                                writeback_events)
from test_top_scrub import (BOUND as SCRUB_BOUND, PASS_CYCLES as SCRUB_PASS_CYCLES,
                            RESIDENT, SCRUB_INTERVAL, fill_cache, log_row, single_syndrome)

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1500)
NAME = "top_bank_claim"
OPTIONS = BENCH["parameters"]

# The home queues a GRANT at its delay and sends its beats behind those of earlier GRANTs,
# so the delay is set short of L to keep bursts of misses within L at the ports.
HOME_LATENCY = 120
HOME_GRANT_DELAY = {120: 104, 20: 18}
MESH_CREDIT_DELAY = 1
BOUND = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY)
NO_RESEND = 10 ** 6

# A snoop answer gets the benches' line work and the read-out wait V of a snoop slot.
SNOOP_BOUND = spec.BOUND_LINE_WORK + spec.BOUND_SNOOP_READOUT_WAIT

# Every fill beat 1 and read-out takes one slot of the stream bank through its claim, so
# the streams cannot keep the one-per-cycle rate of the other benches.
STREAM_RATE_MIN = 0.8
STREAM_REQUESTERS = 4                         # per stream word
STREAM_WINDOW = 2

# One integer word on the stream bank, because same-word forwarding completes one ADD per
# cycle there. ADDs spread over the four FADD words reached only 0.635 per cycle.
INTEGER_STREAMS = ((STREAMS[0][0], D.SIZE_64, 0, 1),)
INTEGER_REQUESTERS = 16


def require(condition, message):
    if not condition:
        raise TestFailure(message)


class IntegerStreams(FaddStreams):
    def top_up(self):
        if not self.running():
            return
        for requester, addr, _, addend in self.feeds:
            while len(requester.pending) < 2 * requester.window:
                requester.push(D.OP_ADD, D.SIZE_64, addr, addend)

    def rate(self):
        first = self.start_cycle + WARMUP
        words = {addr for addr, _ in self.words}
        done = sum(1 for r in self.env.finals if r.opc == D.OP_ADD and r.addr in words
                   and first <= r.final[0] < self.end_cycle)
        return done / (self.end_cycle - first)


def make_streams(env, kind, cycles):
    if kind == "FADD":
        return FaddStreams(env, requesters=STREAM_REQUESTERS, window=STREAM_WINDOW,
                           cycles=cycles)
    streams = IntegerStreams(env, streams=INTEGER_STREAMS, requesters=INTEGER_REQUESTERS,
                             window=STREAM_WINDOW, cycles=cycles)
    for addr, size in streams.words:
        env.counter(addr, size)
    return streams


async def prepare_stream_lines(env, streams):
    """FADD words start at zero. Integer words are counters and keep their value, and the
    FADD lines are loaded as well, so that both kinds start with the same lines."""
    if isinstance(streams, IntegerStreams):
        await setup_lines(env, [(D.OP_LOAD, size, word(set_index, 1, FADD_BANK, offset), 0)
                                for set_index, size, offset, _ in STREAMS])
    else:
        await setup_lines(env, [(D.OP_SWAP, size, addr, 0) for addr, size in streams.words])


async def claims_finish(env, times, title, figures, streams_end, bound=BOUND):
    """End checks of the environment, the snoop bound and the line images, then one
    report line."""
    errors = []
    compared = ""
    try:
        await env.drain()
        await env.sweep()
        try:
            result = env.check(bound=bound)
        except TestFailure as failure:
            # Checked again without the bound so that the line images are still compared
            errors.append(str(failure))
            result = env.check(bound=float("inf"))
        report(env.log, env.bench)

        for sent, answered, line, _, _ in times.snoops:
            if sent < streams_end and answered - sent > SNOOP_BOUND:
                errors.append(f"snoop answer of line {line:#x} {answered - sent} cycles "
                              f"after its snoop in cycle {sent}, more than "
                              f"{SNOOP_BOUND}")
        events = snoop_events(times) + writeback_events(env)
        errors += image_errors(env, result, events)
        compared = (f", {len(times.snoops)} snoop answers and {len(env.home.writeback_log)} "
                    f"WRITEBACKs compared with the model")
        for error in errors[:10]:
            env.log.error("%s", error)
    finally:
        over = sum(1 for request in env.finals if latency(request) > bound)
        text = (f"BANK_CLAIM {title}: {figures()}, {over} requests over B = {bound} cycles, "
                f"home answered within L = {times.home_latency}{compared}")
        env.log.info("%s", text)
        print(text, flush=True)
    if errors:
        raise TestFailure(f"{len(errors)} failed checks, first: {errors[0]}")


# COLD FILLS BESIDE THE STREAMS
# After a reset only the four stream lines, the hot line and one idle line are resident,
# so the misses find an empty way in their set and every fill is victimless.

HOT_SET = 12
IDLE_SET = 13
RESIDENT_SETS = {set_index for set_index, _, _, _ in STREAMS} | {HOT_SET, IDLE_SET}
COLD_LINES = 248
COLD_RIDS = range(40, 52)
COLD_WINDOW = 2
HOT_RIDS = (60, 61)
HOT_WINDOW = 2
FIRST_SNOOP = 300                             # into the misses, once the fills queue up
SNOOP_SPACING = 200                           # at least, from the previous snoop
IDLE_SNOOP = 1000
COLD_ACTIVITY = 4000


def cold_lines():
    lines = []
    for tag in range(1, D.NUM_WAY + 1):
        for set_index in range(D.NUM_SET):
            if tag == 1 and set_index in RESIDENT_SETS:
                continue
            lines.append(word(set_index, tag, OTHER_BANK))
    return lines[:COLD_LINES]


async def cold_fill_run(dut, seed, kind, home_latency=HOME_LATENCY):
    grant_delay = HOME_GRANT_DELAY[home_latency]
    bound = spec.response_bound(home_latency, MESH_CREDIT_DELAY)
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(grant_delay, grant_delay))
    streams = make_streams(env, kind, WARMUP + COLD_ACTIVITY + bound + 300)
    times = PortTimes(env)

    # RESIDENT LINES
    hot_word = word(HOT_SET, 1, OTHER_BANK)
    hot_line = line_of(hot_word)
    idle_line = line_of(word(IDLE_SET, 1, FADD_BANK))
    for addr in (hot_word, word(HOT_SET, 1, FADD_BANK), word(IDLE_SET, 1, FADD_BANK)):
        env.counter(addr)
    await prepare_stream_lines(env, streams)
    await setup_lines(env, [(D.OP_ADD, D.SIZE_64, word(HOT_SET, 1, FADD_BANK), 0x11),
                            (D.OP_ADD, D.SIZE_64, word(IDLE_SET, 1, FADD_BANK), 0x22)])
    owned = len(env.home.owned)
    require(owned == len(RESIDENT_SETS), f"{owned} lines owned after the setup, "
            f"{len(RESIDENT_SETS)} expected")

    # MISSES AND HOT LINE
    misses = cold_lines()
    for addr in misses:
        env.counter(addr)
    cold = [env.requester(rid, timeout=NO_RESEND, window=COLD_WINDOW) for rid in COLD_RIDS]
    hot = [env.requester(rid, timeout=NO_RESEND, window=HOT_WINDOW) for rid in HOT_RIDS]
    snooped = []                              # cycles the snoops were queued
    writebacks_before = len(env.home.writeback_log)

    def misses_done():
        return not any(requester.busy() for requester in cold)

    def winding_down():
        # The hot-line chains stop in the last cycle of the streams as well, so that misses
        # still open then are judged by the end checks.
        return misses_done() or env.cycle >= streams.end_cycle - 1

    def start_misses(waiting):
        for index, addr in enumerate(misses):
            cold[index % len(cold)].push(D.OP_ADD, D.SIZE_64, addr, 1 + index)
        feed_hot(waiting)

    def feed_hot(waiting):
        if winding_down():
            return
        for requester in hot:
            while len(requester.pending) < requester.window:
                requester.push(D.OP_ADD, D.SIZE_64, hot_word, 1 + len(requester.all) % 7)
        waiting.append((lambda: True, lambda: feed_hot(waiting)))

    def hot_working(after):
        """The unit owns the hot line with ADDs queued on it, and one of them has been
        answered since the last second GRANT beat of the line, so its fill is written."""
        grants = times.grant_done.get(hot_line)
        if not grants or env.cycle < after:
            return False
        answered = any(request.final is not None and request.final[0] > grants[-1]
                       for requester in hot for request in requester.all[-8:])
        return (answered and hot_line in env.home.owned and hot_line not in env.home.snoop_line
                and env.accepted_unanswered(hot_line) > 0)

    def snoop_hot(waiting, after):
        def action():
            if winding_down():
                return
            snoop_type = D.SNP_INV_RET_DIRTY if len(snooped) % 2 else D.SNP_CLEAN_INV
            require(env.home.snoop(env.cycle, hot_line, snoop_type),
                    f"snoop on the hot line {hot_line:#x} not sent")
            snooped.append(env.cycle)
            waiting.append(snoop_hot(waiting, env.cycle + SNOOP_SPACING))
        return (lambda: winding_down() or hot_working(after)), action

    def first_hot_snoop(waiting):
        waiting.append(snoop_hot(waiting, env.cycle))

    def snoop_idle(waiting):
        require(env.home.snoop(env.cycle, idle_line, D.SNP_INV_RET_DIRTY),
                f"snoop on the idle line {idle_line:#x} not sent")
        snooped.append(env.cycle)

    schedule = [(WARMUP, start_misses), (WARMUP + FIRST_SNOOP, first_hot_snoop),
                (WARMUP + IDLE_SNOOP, snoop_idle)]
    await run_with_streams(env, streams, times, schedule, bound=bound)

    answered = [r for r in env.finals if r.addr in misses]
    hot_answered = [r for r in env.finals if r.addr == hot_word]
    victims = len(env.home.writeback_log) - writebacks_before

    def snoop_waits():
        # the sweep after the streams snoops these lines again, and those are left out
        return [(answered_at - sent, line) for sent, answered_at, line, _, _ in times.snoops
                if line in (hot_line, idle_line) and sent < streams.end_cycle]

    def figures():
        waits = snoop_waits()
        last_miss = max((r.final[0] for r in answered), default=streams.start_cycle)
        return (f"{kind} streams, {len(answered)} ADDs on {len(misses)} new lines answered "
                f"within {worst_latency(answered)} cycles, the last "
                f"{last_miss - streams.start_cycle} cycles into the streams, {victims} "
                f"WRITEBACKs meanwhile, {len(waits)} snoops answered within "
                f"{max((w for w, _ in waits), default=0)} cycles "
                f"({sum(1 for w, _ in waits if w > spec.BOUND_LINE_WORK)} over "
                f"{spec.BOUND_LINE_WORK}, bound {SNOOP_BOUND}), "
                f"{len(hot_answered)} hot-line ADDs within {worst_latency(hot_answered)} "
                f"cycles, worst request {worst_latency(env.finals)} cycles, {streams.rate():.3f} "
                f"stream completions per cycle")

    await claims_finish(env, times, f"cold fills beside {kind} streams, L = {home_latency}",
                        figures, streams.end_cycle, bound)
    require(len(answered) == len(misses), "not every ADD to a new line was answered")
    require(len(snoop_waits()) == len(snooped), f"{len(snoop_waits())} of {len(snooped)} "
            f"snoops answered")
    require(len(snooped) >= 2, f"only {len(snooped)} snoops were sent during the misses")
    require(streams.rate() >= STREAM_RATE_MIN, f"the streams reached {streams.rate():.3f} "
            f"completions per cycle, below {STREAM_RATE_MIN}, so the bank was not kept busy")


@cocotb.test()
async def test_cold_fills_snoop_fadd_streams(dut):
    """After reset, 248 ADDs to new lines whose fills find an empty way, beside four FADD
    streams on bank 6, and snoops on a hot line with queued ADDs and on an idle dirty
    line. Every snoop answer must leave within SNOOP_BOUND cycles of its snoop."""
    await cold_fill_run(dut, 701, "FADD")


@cocotb.test()
async def test_cold_fills_snoop_fadd_streams_fast_home(dut):
    """The same with the home answering in 20 cycles, so that GRANT beats wait at the
    unit for most of the misses and a read-out always meets a waiting fill."""
    await cold_fill_run(dut, 703, "FADD", home_latency=20)


@cocotb.test()
async def test_cold_fills_snoop_integer_streams(dut):
    """The same beside sixteen requesters with ADDs on one word of bank 6."""
    await cold_fill_run(dut, 702, "ADD")


# SCRUB BESIDE THE STREAMS
# The cache is full of idle lines, every line outside the stream sets carries a single
# flip in its granule on the stream bank, and the scrub must correct them all while the
# streams keep that bank written.

SCRUB_HOME_LATENCY = 24
PRE_SCRUB = 400                               # streams alone, with the flips placed
SCRUB_STREAM_CYCLES = WARMUP + PRE_SCRUB + 200 + 2 * SCRUB_BOUND
SCRUB_STREAM_RATE_MIN = 0.9                   # before the scrub starts
SCRUB_RECOVERY = 2 * SCRUB_BOUND
STREAM_SETS = {set_index for set_index, _, _, _ in STREAMS}
CORR = 1 << spec.IRQ["CORR"]


def stream_rate(env, streams, start, end):
    words = {addr for addr, _ in streams.words}
    done = sum(1 for r in env.finals if r.addr in words and start <= r.final[0] < end)
    return done / max(1, end - start)


async def poll_corrections(env, streams, target, deadline):
    """CORR_COUNT read back to back until it reaches target or the deadline passes.
    Returns the cycle it reached target, or None, and the last count."""
    count = 0
    while env.cycle < deadline:
        streams.top_up()
        count = await env.read_reg("CORR_COUNT")
        if count >= target:
            return env.cycle, count
    return None, count


async def scrub_run(dut, seed, kind):
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(SCRUB_HOME_LATENCY, SCRUB_HOME_LATENCY))
    rng = random.Random(seed)
    errors = []
    await fill_cache(env)
    streams = make_streams(env, kind, SCRUB_STREAM_CYCLES)
    await prepare_stream_lines(env, streams)

    # REGISTERS
    await clear_error_state(env)
    await env.apb_write(spec.REG["IRQ_ENABLE"], spec.REG_RESET["IRQ_ENABLE"] | CORR)
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], SCRUB_INTERVAL)

    # STREAMS
    streams.start()
    while env.cycle - streams.start_cycle < WARMUP:
        streams.top_up()
        await env.run(cycles=16)

    # FLIPS
    # One data bit in the stream-bank granule of every line outside the stream sets. The
    # four ways of those sets all hold idle lines, so the way a line sits in does not
    # matter. One flip per cycle goes into the bank.
    flips = {}
    for set_index in range(D.NUM_SET):
        if set_index in STREAM_SETS:
            continue
        for way in range(D.NUM_WAY):
            bit = rng.randrange(D.GRAN_W)
            row = spec.cache_row(set_index, way)
            flips[log_row(FADD_BANK, row)] = bit
            env.inject("cache_data", FADD_BANK, row, 1 << bit)
    while env.injections or env.cycle - streams.start_cycle < WARMUP + PRE_SCRUB:
        streams.top_up()
        await env.run(cycles=16)
    early = await env.read_reg("CORR_COUNT")
    if early:
        errors.append(f"CORR_COUNT {early} before the scrub was enabled, although no "
                      f"request reads an idle line")

    # SCRUB
    await env.apb_write(spec.REG["CTRL"], 1)
    enabled = env.cycle
    rate_before = stream_rate(env, streams, streams.start_cycle + WARMUP, enabled)
    target = len(flips)
    require(streams.end_cycle - enabled > 2 * SCRUB_BOUND - 200,
            "the streams end too soon after the scrub enable")
    done, count = await poll_corrections(env, streams, target, enabled + 2 * SCRUB_BOUND)
    stopped = env.cycle
    rate_during = stream_rate(env, streams, enabled, stopped)
    streams.end_cycle = min(streams.end_cycle, stopped)
    for requester, _, _, _ in streams.feeds:
        requester.pending.clear()
    recovery = None
    if done is None:
        env.watchdog = 10 ** 7
        recovery, _ = await poll_corrections(env, streams, target, env.cycle + SCRUB_RECOVERY)

    # REPORT
    if done is not None:
        progress = f"all corrected {done - enabled} cycles after the enable"
    else:
        progress = (f"CORR_COUNT {count} when the streams stopped {stopped - enabled} cycles "
                    f"after the enable, ")
        progress += ("the rest not corrected" if recovery is None
                     else f"all corrected {recovery - stopped} cycles after that")
    text = (f"BANK_CLAIM scrub beside {kind} streams: {target} flipped idle lines on bank "
            f"{FADD_BANK} of {RESIDENT} resident, SCRUB_INTERVAL {SCRUB_INTERVAL}, "
            f"{progress}, bound {SCRUB_BOUND} cycles (one pass {SCRUB_PASS_CYCLES}), "
            f"{rate_before:.3f} stream completions per cycle before the scrub and "
            f"{rate_during:.3f} with it")
    env.log.info("%s", text)
    print(text, flush=True)

    # CHECKS
    if done is None:
        errors.append(f"CORR_COUNT {count} of {target} flipped idle lines after "
                      f"{stopped - enabled} cycles of scrub beside the streams, bound "
                      f"{SCRUB_BOUND} cycles")
    elif done - enabled > SCRUB_BOUND:
        errors.append(f"{target} flipped idle lines corrected {done - enabled} cycles after "
                      f"the scrub enable, bound {SCRUB_BOUND} cycles")
    if rate_before < SCRUB_STREAM_RATE_MIN:
        errors.append(f"the streams reached {rate_before:.3f} completions per cycle before "
                      f"the scrub, below {SCRUB_STREAM_RATE_MIN}, so the bank was not kept busy")

    # every flip written back, so another full pass counts nothing
    env.watchdog = 10 ** 7
    await env.run(cycles=SCRUB_PASS_CYCLES + 64)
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
async def test_scrub_beside_fadd_streams(dut):
    """A single flip on bank 6 in each of 240 idle lines of a full cache, corrected by
    the scrub while four FADD streams write bank 6."""
    await scrub_run(dut, 711, "FADD")


@cocotb.test()
async def test_scrub_beside_integer_streams(dut):
    """The same beside sixteen requesters with ADDs on one word of bank 6."""
    await scrub_run(dut, 712, "ADD")
