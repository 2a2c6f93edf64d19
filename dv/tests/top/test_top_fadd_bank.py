import cocotb

from tb import spec
from tb.coverage import report
from tb.defs import D
from tb.flits import HGNT, SNP
from tb.home import HomeLatency
from tb.links import TestFailure
from tb.model import LineImage, execute_memory_op, line_of, op_name
from tb.scenarios import line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1200)
NAME = "top_fadd_bank"
OPTIONS = BENCH["parameters"]

HOME_LATENCY = 120
HOME_GRANT_DELAY = 104
MESH_CREDIT_DELAY = 1
BOUND = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY)
NO_RESEND = 10 ** 6

# FADD STREAMS
# Every stream has a word of its own in a line of its own, and every word sits in the
# granule of FADD_BANK. The integer ADDs placed during the streams use OTHER_BANK, so
# that only the fills and read-outs need the bank of the streams.
FADD_BANK = 6
OTHER_BANK = 1
STREAMS = (                                   # set, size, offset in the granule, addend
    (8, D.SIZE_64, 0, 0x3FF0000000000000),    # 1.0
    (9, D.SIZE_32, 0, 0x3DCCCCCD),            # 0.1
    (10, D.SIZE_32, 4, 0x3FC00000),           # 1.5
    (11, D.SIZE_64, 0, 0x3FB999999999999A),   # 0.1
)
STREAM_REQUESTERS = 6                         # per stream
STREAM_WINDOW = 2
FIRST_STREAM_RID = 1
WARMUP = 200
ACTIVITY = 1800
# A request or snoop placed at the end of the activity still sees the streams run for
# longer than the response bound, so a starved one is caught while they run.
STREAM_CYCLES = WARMUP + ACTIVITY + BOUND + 300
STREAM_RATE_MIN = 0.9                         # FADD completions per cycle
WATCH_EVERY = 16
EXTRA_CYCLES = 40000                          # drain and sweep after the streams

SETUP_RIDS = range(100, 108)
LATE_COPY = 0.2


def word(set_index, tag, bank, offset=0):
    return line_addr(set_index, tag, 8 * bank + offset)


def require(condition, message):
    if not condition:
        raise TestFailure(message)


class FaddStreams:
    def __init__(self, env, streams=STREAMS, requesters=STREAM_REQUESTERS,
                 window=STREAM_WINDOW, cycles=STREAM_CYCLES):
        self.env = env
        self.cycles = cycles
        self.words = []
        self.feeds = []
        self.start_cycle = None
        self.end_cycle = None
        self.counted = 0                      # finals scanned by completed()
        self.done = 0
        rid = FIRST_STREAM_RID
        for set_index, size, offset, addend in streams:
            addr = word(set_index, 1, FADD_BANK, offset)
            self.words.append((addr, size))
            for _ in range(requesters):
                requester = env.requester(rid, timeout=NO_RESEND, window=window)
                self.feeds.append((requester, addr, size, addend))
                rid += 1

    def start(self):
        self.start_cycle = self.env.cycle
        self.end_cycle = self.env.cycle + self.cycles
        self.top_up()

    def completed(self):
        finals = self.env.finals
        self.done += sum(1 for request in finals[self.counted:] if request.opc == D.OP_FADD)
        self.counted = len(finals)
        return self.done

    def running(self):
        return self.end_cycle is not None and self.env.cycle < self.end_cycle

    def top_up(self):
        if not self.running():
            return
        for requester, addr, size, addend in self.feeds:
            while len(requester.pending) < 2 * requester.window:
                requester.push(D.OP_FADD, size, addr, addend)

    def rate(self):
        first = self.start_cycle + WARMUP
        done = sum(1 for r in self.env.finals
                   if r.opc == D.OP_FADD and first <= r.final[0] < self.end_cycle)
        return done / (self.end_cycle - first)


class PortTimes:
    """Cycles seen at the ports: every snoop from its flit on s_snp to the last flit of
    its answer, with the line as answered, and the second GRANT beat of every acquire."""

    def __init__(self, env):
        self.env = env
        self.snoop_flits = {}                 # snoop id -> (cycle, line, type)
        self.snoops = []                      # (sent, answered, line, type, image)
        self.grant_done = {}                  # line -> cycles of the second GRANT beat
        self.home_latency = 0                 # longest ACQUIRE_UNIQUE to second GRANT beat
        self.credit_wait = 0                  # longest wait of a snoop for an s_snp credit
        home = env.home
        drive_snoop = env.s_snp.drive
        drive_grant = env.s_hgnt.drive
        on_snprsp = home.on_snprsp

        def seen_snoop(cycle, flit):
            if flit is not None:
                fields = SNP.unpack(flit)
                self.snoop_flits[fields["id"]] = (cycle, fields["line"], fields["type"])
                queued = home.snoops[fields["id"]][2]
                self.credit_wait = max(self.credit_wait, cycle - queued)
            return drive_snoop(cycle, flit)

        def seen_grant(cycle, flit):
            if flit is not None:
                fields = HGNT.unpack(flit)
                if fields["type"] == D.HGNT_GRANT and fields["beat"] == 1:
                    acquired, line, _ = next(entry for entry in reversed(home.acquire_log)
                                             if entry[2] == fields["tag"])
                    self.grant_done.setdefault(line, []).append(cycle)
                    self.home_latency = max(self.home_latency, cycle - acquired)
            return drive_grant(cycle, flit)

        def seen_answer(cycle, fields):
            last = not fields["data_flag"] or fields["beat"] == 1
            sent, line, kind = self.snoop_flits[fields["id"]]
            before = home.memory.line(line).copy()
            on_snprsp(cycle, fields)
            if last:
                del self.snoop_flits[fields["id"]]
                image = home.snoop_log[-1][3] if fields["data_flag"] else before
                self.snoops.append((sent, cycle, line, kind, image))

        env.s_snp.drive = seen_snoop
        env.s_hgnt.drive = seen_grant
        home.on_snprsp = seen_answer

    def line_story(self, line):
        acquires = [cycle for cycle, acquired, _ in self.env.home.acquire_log
                    if acquired == line]
        return (f"; line {line:#x}: acquires {acquires[-3:]}, second GRANT beats on s_hgnt "
                f"{self.grant_done.get(line, [])[-3:]}, home holds "
                f"{self.env.s_hgnt.credits} s_hgnt credits and "
                f"{len(self.env.home.out)} flits to send")

    def overdue_snoops(self, bound):
        return [(self.env.cycle - sent, line) for sent, line, _ in self.snoop_flits.values()
                if self.env.cycle - sent > bound]

    def snoop_waits(self):
        return [(answered - sent, line) for sent, answered, line, _, _ in self.snoops]

    def first_snoops(self):
        """Line -> (flit cycle, answer cycle) of the first snoop on it."""
        first = {}
        for sent, answered, line, _, _ in self.snoops:
            first.setdefault(line, (sent, answered))
        return first


def overdue_requests(env, bound):
    """Requests whose last copy on s_req has had neither a final answer nor RETRY for
    longer than the bound."""
    late = []
    for requester in env.requesters.values():
        for request in requester.outstanding.values():
            if not request.deliveries:
                continue
            arrived = request.deliveries[-1][1]
            answered = any(cycle > arrived for cycle, _, _ in request.responses)
            if not answered and env.cycle - arrived > bound:
                late.append(request)
    return late


class Overdue:
    """Logs the first request and the first snoop found open for longer than the bound,
    with the home view of their lines. The end checks fail them."""

    def __init__(self, env, times, bound=BOUND):
        self.env = env
        self.times = times
        self.bound = bound
        self.request = None
        self.snoop = None

    def look(self):
        env = self.env
        if self.snoop is None:
            snoops = self.times.overdue_snoops(self.bound)
            if snoops:
                self.snoop = (env.cycle, snoops[0][1])
                env.log.warning("cycle %d: snoop on line %#x open for %d cycles, more than "
                                "B = %d%s", env.cycle, snoops[0][1], snoops[0][0], self.bound,
                                self.times.line_story(snoops[0][1]))
        if self.request is None:
            late = overdue_requests(env, self.bound)
            if late:
                self.request = (env.cycle, late[0])
                env.log.warning("cycle %d: %d requests open for more than B = %d%s%s",
                                env.cycle, len(late), self.bound, env.stuck(),
                                self.times.line_story(line_of(late[0].addr)))


async def run_with_streams(env, streams, times, schedule, bound=BOUND):
    """Run the streams to their end, with schedule a list of (offset from the stream
    start, action) and actions free to add (condition, action) pairs to waiting."""
    waiting = []
    overdue = Overdue(env, times, bound)
    schedule = sorted(schedule, key=lambda item: item[0])
    streams.start()
    while streams.running():
        offset = env.cycle - streams.start_cycle
        while schedule and schedule[0][0] <= offset:
            schedule.pop(0)[1](waiting)
        for item in [item for item in waiting if item[0]()]:
            waiting.remove(item)
            item[1]()
        if offset % WATCH_EVERY == 0:
            streams.top_up()
            overdue.look()
        await env.run(cycles=1)
    require(not schedule and not waiting, f"{len(schedule) + len(waiting)} scheduled actions "
            f"were never taken while the streams ran")

    # DRAIN WITH A CYCLE LIMIT
    limit = env.cycle + EXTRA_CYCLES
    while any(r.busy() for r in env.requesters.values()):
        require(env.cycle < limit, f"requests still open {EXTRA_CYCLES} cycles after the "
                f"streams ended ({env.summary()})")
        overdue.look()
        await env.run(cycles=WATCH_EVERY)


async def setup_lines(env, operations):
    """Make lines resident before the streams, with operations a list of (opcode, size,
    address, operand), spread over the setup requesters."""
    requesters = [env.requester(rid, timeout=NO_RESEND) for rid in SETUP_RIDS]
    for index, operation in enumerate(operations):
        requesters[index % len(requesters)].push(*operation)
    await env.run(until=lambda: not any(r.busy() for r in requesters), max_cycles=20000,
                  what="setup of the resident lines")


async def start_env(dut, seed, grant_delay=HOME_GRANT_DELAY, **stream_options):
    # The home queues a GRANT at its latency and sends its beats behind those of earlier
    # GRANTs, so it is set short of L to keep bursts of misses within L at the ports.
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(grant_delay, grant_delay))
    streams = FaddStreams(env, **stream_options)
    times = PortTimes(env)
    await setup_lines(env, [(D.OP_SWAP, size, addr, 0) for addr, size in streams.words])
    return env, streams, times


# LINE IMAGES AGAINST THE MODEL

def prefix_images(env, order, line):
    image = env.initial_memory.line(line).copy()
    images = [image.copy()]
    for execution in order:
        execute_memory_op(image, execution.request)
        images.append(image.copy())
    return images


def accepted_cycle(execution):
    request = execution.request
    return next(cycle for index, cycle in request.deliveries if index == execution.position)


def image_errors(env, result, events):
    """Each event (what, first, last, line, image) must show the line after a prefix of
    its serial order. The prefix holds every request answered before cycle first, and
    no request that reached the unit after cycle last."""
    errors = []
    cache = {}
    for what, first, last, line, image in events:
        order = result.order.get(line, [])
        if line not in cache:
            cache[line] = prefix_images(env, order, line)
        images = cache[line]
        low = max((serial + 1 for serial, execution in enumerate(order)
                   if execution.request.final[0] < first), default=0)
        high = 0
        while high < len(order) and accepted_cycle(order[high]) < last:
            high += 1
        if not any(images[k] == image for k in range(low, high + 1)):
            found = [k for k, candidate in enumerate(images) if candidate == image]
            errors.append(f"{what} of line {line:#x} at cycle {last} holds the line after "
                          f"{found or 'no'} requests of its serial order, allowed {low} to "
                          f"{high} of {len(order)}")
    return errors


def writeback_image(first, second):
    image = LineImage(bytes(D.LINE_BYTES))
    image.set_beat(0, first["data"], first["poison"])
    image.set_beat(1, second["data"], second["poison"])
    return image


def writeback_events(env):
    return [("WRITEBACK", cycle, cycle, line, writeback_image(first, second))
            for cycle, line, _, first, second in env.home.writeback_log]


def snoop_events(times):
    return [("snoop answer", sent, answered, line, image)
            for sent, answered, line, _, image in times.snoops]


async def finish(env, times, title, figures, bound=BOUND):
    """End checks of the environment and the line images, then one report line."""
    errors = []
    compared = ""
    try:
        await env.drain()
        await env.sweep()
        try:
            result = env.check(bound=bound)
        except TestFailure as failure:
            # Checked again without the bound, so that the line images are still compared
            # when a request was late. A replay error raises here as well.
            errors.append(str(failure))
            result = env.check(bound=float("inf"))
        report(env.log, env.bench)

        # No cycle bound is given for a snoop answer, so each is held to the response bound
        errors += [f"snoop answer of line {line:#x} {wait} cycles after the snoop, more "
                   f"than B = {bound}" for wait, line in times.snoop_waits()
                   if wait > bound]
        events = snoop_events(times) + writeback_events(env)
        errors += image_errors(env, result, events)
        compared = (f", {len(times.snoops)} snoop answers and {len(env.home.writeback_log)} "
                    f"WRITEBACKs compared with the model")
        for error in errors[:10]:
            env.log.error("%s", error)
    finally:
        over = sum(1 for request in env.finals if latency(request) > bound)
        text = (f"FADD_BANK {title}: {figures()}, {over} requests over B = {bound} cycles, "
                f"home answered within L = {times.home_latency}{compared}")
        env.log.info("%s", text)
        print(text, flush=True)
    if errors:
        raise TestFailure(f"{len(errors)} failed checks, first: {errors[0]}")


def latency(request):
    accepted = max(cycle for _, cycle in request.deliveries if cycle < request.final[0])
    return request.final[0] - accepted


def worst_latency(requests):
    return max((latency(request) for request in requests), default=0)


def fill_waits(times, requests):
    """Cycles from the last second GRANT beat of its line to the answer, per request."""
    waits = []
    for request in requests:
        grants = [cycle for cycle in times.grant_done.get(line_of(request.addr), [])
                  if cycle < request.final[0]]
        if grants:
            waits.append(request.final[0] - max(grants))
    return waits


def after_streams(streams, requests):
    return sum(1 for request in requests
               if min(cycle for _, cycle in request.deliveries) < streams.end_cycle
               <= request.final[0])


# SNOOPS ON LINES BESIDE THE STREAMS

IDLE_SETS = range(20, 32)
IDLE_TAGS = (2, 3)
QUEUED_SETS = range(32, 38)
QUEUED_TAGS = (2, 3)
QUEUED_RIDS = (50, 51, 52, 53)
SNOOP_SPACING = 50


@cocotb.test()
async def test_snoop_on_fadd_bank(dut):
    """Four FADD streams write one bank while the home snoops idle resident lines and
    lines with a few queued ADDs. Every answer must come within B of its snoop and hold
    the line after a prefix of its serial order."""
    env, streams, times = await start_env(dut, seed=601)
    idle = [word(set_index, tag, FADD_BANK) for set_index in IDLE_SETS for tag in IDLE_TAGS]
    queued = [(set_index, tag) for set_index in QUEUED_SETS for tag in QUEUED_TAGS]

    # Lines dirty on the stream bank, every fourth one clean
    resident = idle + [word(set_index, tag, FADD_BANK) for set_index, tag in queued]
    setup = []
    for index, addr in enumerate(resident):
        env.counter(addr)
        if index % 4 == 3:
            setup.append((D.OP_LOAD, D.SIZE_64, addr, 0))
        else:
            setup.append((D.OP_ADD, D.SIZE_64, addr, 1 + index))
    await setup_lines(env, setup)
    queued_words = [word(set_index, tag, OTHER_BANK) for set_index, tag in queued]
    for addr in queued_words:
        env.counter(addr)
    queue_requesters = [env.requester(rid, timeout=NO_RESEND, late_copy=LATE_COPY)
                        for rid in QUEUED_RIDS]

    sent = {"idle": [], "queued": []}

    def snoop(addr, kind, group):
        line = line_of(addr)
        require(env.home.snoop(env.cycle, line, kind),
                f"snoop on line {line:#x} not sent, the unit does not hold it")
        sent[group].append(line)

    def snoop_idle(index):
        kind = D.SNP_CLEAN_INV if index % 2 == 0 else D.SNP_INV_RET_DIRTY
        return lambda waiting: snoop(idle[index], kind, "idle")

    def delivered(tag):
        return sum(1 for requester in queue_requesters for request in requester.all
                   if request.tag == tag and request.deliveries)

    def snoop_queued(index):
        # A few ADDs on the other bank, and the snoop as the chosen one reaches the unit
        addr = queued_words[index]
        count = 2 + index % 5
        reached = 1 + index % count
        kind = D.SNP_INV_RET_DIRTY if index % 3 else D.SNP_CLEAN_INV
        tag = ("queued", index)

        def place(waiting):
            for step in range(count):
                queue_requesters[(index + step) % len(queue_requesters)].push(
                    D.OP_ADD, D.SIZE_64, addr, 100 + step, tag)
            waiting.append((lambda: delivered(tag) >= reached,
                            lambda: snoop(addr, kind, "queued")))
        return place

    # Two idle-line snoops, then one on a line with queued ADDs
    schedule = []
    for serial in range(len(idle) + len(queued)):
        group, place = divmod(serial, 3)
        action = snoop_queued(group) if place == 2 else snoop_idle(2 * group + place)
        schedule.append((WARMUP + SNOOP_SPACING * serial, action))
    await run_with_streams(env, streams, times, schedule)

    def figures():
        first = times.first_snoops()
        idle_waits = [first[line][1] - first[line][0] for line in sent["idle"] if line in first]
        queued_waits = [first[line][1] - first[line][0] for line in sent["queued"]
                        if line in first]
        over = sum(1 for wait in idle_waits + queued_waits if wait > spec.BOUND_LINE_WORK)
        late = sum(1 for line in sent["idle"] + sent["queued"]
                   if line in first and first[line][1] >= streams.end_cycle)
        return (f"{len(idle_waits)} idle-line snoops answered within "
                f"{max(idle_waits, default=0)} cycles, {len(queued_waits)} snoops on lines "
                f"with queued ADDs within {max(queued_waits, default=0)} cycles, {over} over "
                f"{spec.BOUND_LINE_WORK}, {late} answered only after the streams ended, "
                f"a snoop waited up to {times.credit_wait} cycles for an s_snp credit, "
                f"worst request {worst_latency(env.finals)} cycles, {streams.rate():.3f} FADDs "
                f"per cycle over {STREAM_CYCLES} cycles")

    await finish(env, times, "snoops beside four FADD streams", figures)
    require(len(sent["idle"]) == len(idle) and len(sent["queued"]) == len(queued),
            "not every planned snoop was sent")
    require(streams.rate() >= STREAM_RATE_MIN, f"the streams reached {streams.rate():.3f} "
            f"FADDs per cycle, below {STREAM_RATE_MIN}, so the bank was not kept busy")


# MISSES WHOSE FILLS NEED THE STREAM BANK

MISS_SETS = range(16, 64)
MISS_TAG = 7
MISS_RIDS = range(40, 48)
MISS_BURST = 8
MISS_SPACING = 300


@cocotb.test()
async def test_miss_fill_on_fadd_bank(dut):
    """ADDs to missing lines in sets with free ways, in bursts of eight lines with two
    ADDs each, while four FADD streams write one bank. Every fill writes that bank, and
    every ADD must be answered within B."""
    env, streams, times = await start_env(dut, seed=602)
    misses = [word(set_index, MISS_TAG, OTHER_BANK) for set_index in MISS_SETS]
    requesters = [env.requester(rid, timeout=NO_RESEND, late_copy=LATE_COPY)
                  for rid in MISS_RIDS]
    for addr in misses:
        env.counter(addr)

    def burst(first):
        def place(waiting):
            for index in range(first, min(first + MISS_BURST, len(misses))):
                for step in range(2):
                    requesters[(index + 3 * step) % len(requesters)].push(
                        D.OP_ADD, D.SIZE_64, misses[index], 1 + index + step)
        return place

    schedule = [(WARMUP + MISS_SPACING * (first // MISS_BURST), burst(first))
                for first in range(0, len(misses), MISS_BURST)]
    require(schedule[-1][0] <= WARMUP + ACTIVITY, "miss schedule longer than the activity")
    await run_with_streams(env, streams, times, schedule)

    answered = [r for r in env.finals if r.addr in misses]

    def figures():
        return (f"{len(answered)} ADDs on {len(misses)} missing lines answered within "
                f"{worst_latency(answered)} cycles, {after_streams(streams, answered)} only "
                f"after the streams ended, at most {max(fill_waits(times, answered), default=0)} "
                f"cycles after the second GRANT beat, worst request {worst_latency(env.finals)} "
                f"cycles, {streams.rate():.3f} FADDs per cycle over {STREAM_CYCLES} cycles")

    await finish(env, times, "fills beside four FADD streams", figures)
    require(len(answered) == 2 * len(misses), "not every miss ADD was answered")
    require(streams.rate() >= STREAM_RATE_MIN, f"the streams reached {streams.rate():.3f} "
            f"FADDs per cycle, below {STREAM_RATE_MIN}, so the bank was not kept busy")


# MISSES THAT EVICT DIRTY LINES

VICTIM_SETS = range(40, 52)
VICTIM_TAGS = (1, 2, 3, 4)
NEW_TAGS = (5, 6)
VICTIM_RIDS = range(40, 48)
VICTIM_BURST = 6
VICTIM_SPACING = 250


@cocotb.test()
async def test_victim_readout_on_fadd_bank(dut):
    """Full sets of lines made dirty on the stream bank, then misses into those sets while
    four FADD streams write that bank, so every miss first reads out a dirty victim.
    Every ADD must be answered within B and every WRITEBACK must carry the model's line."""
    env, streams, times = await start_env(dut, seed=603)
    victims = [word(set_index, tag, FADD_BANK) for set_index in VICTIM_SETS
               for tag in VICTIM_TAGS]
    for addr in victims:
        env.counter(addr)
    await setup_lines(env, [(D.OP_ADD, D.SIZE_64, addr, 1 + index)
                            for index, addr in enumerate(victims)])
    require(all(line_of(addr) in env.home.owned for addr in victims),
            "a victim line was not resident after the setup")

    misses = [word(set_index, tag, OTHER_BANK) for tag in NEW_TAGS
              for set_index in VICTIM_SETS]
    requesters = [env.requester(rid, timeout=NO_RESEND, late_copy=LATE_COPY)
                  for rid in VICTIM_RIDS]
    for addr in misses:
        env.counter(addr)

    def burst(first):
        def place(waiting):
            for index in range(first, min(first + VICTIM_BURST, len(misses))):
                requesters[index % len(requesters)].push(D.OP_ADD, D.SIZE_64, misses[index],
                                                         1 + index)
        return place

    schedule = [(WARMUP + VICTIM_SPACING * (first // VICTIM_BURST), burst(first))
                for first in range(0, len(misses), VICTIM_BURST)]
    require(schedule[-1][0] <= WARMUP + ACTIVITY, "miss schedule longer than the activity")
    writebacks_before = len(env.home.writeback_log)
    await run_with_streams(env, streams, times, schedule)
    during = [entry for entry in env.home.writeback_log[writebacks_before:]
              if entry[0] < streams.end_cycle]
    answered = [r for r in env.finals if r.addr in misses]

    def figures():
        acquired = {}
        for cycle, line, tag in env.home.acquire_log:
            acquired.setdefault(tag, []).append(cycle)
        readouts = []
        for cycle, _, tag, _, _ in during:
            earlier = [start for start in acquired.get(tag, []) if start <= cycle]
            if earlier:
                readouts.append(cycle - max(earlier))
        return (f"{len(answered)} ADDs on missing lines answered within "
                f"{worst_latency(answered)} cycles, {after_streams(streams, answered)} only "
                f"after the streams ended, at most {max(fill_waits(times, answered), default=0)} "
                f"cycles after the second GRANT beat, {len(during)} victim WRITEBACKs during "
                f"the streams, at most {max(readouts, default=0)} cycles after the acquire "
                f"of their miss buffer, worst request {worst_latency(env.finals)} cycles, "
                f"{streams.rate():.3f} FADDs per cycle over {STREAM_CYCLES} cycles")

    await finish(env, times, "victim read-outs beside four FADD streams", figures)
    require(len(answered) == len(misses), "not every miss ADD was answered")
    require(len(during) >= len(misses), f"only {len(during)} WRITEBACKs during the streams "
            f"for {len(misses)} misses into full sets")
    require(streams.rate() >= STREAM_RATE_MIN, f"the streams reached {streams.rate():.3f} "
            f"FADDs per cycle, below {STREAM_RATE_MIN}, so the bank was not kept busy")


# ONE GRANULE OF FOUR LINES

GRANULE_STREAMS = tuple((set_index, D.SIZE_64, 0, 0x3FF0000000000000)   # 1.0
                        for set_index in (8, 9, 10, 11))
GRANULE_REQUESTERS = 4                        # per line
GRANULE_WINDOW = 4
MISS_RID = 40


def granule_figures(env, streams, times, home, adds):
    return (f"home answered within {home.latency()} cycles of having an s_hgnt credit and "
            f"was short of one for {home.credit_wait} cycles, {len(adds)} ADDs on missing "
            f"lines answered within {worst_latency(adds)} cycles, "
            f"{after_streams(streams, adds)} only after the streams ended, at most "
            f"{max(fill_waits(times, adds), default=0)} cycles after the second GRANT beat, "
            f"{len(env.home.writeback_log)} WRITEBACKs, worst request "
            f"{worst_latency(env.finals)} cycles, {streams.rate():.3f} FADDs per cycle over "
            f"{streams.cycles} cycles")


def require_home_within(home, home_latency):
    require(home.latency() <= home_latency, f"the home answered within {home.latency()} "
            f"cycles of having an s_hgnt credit, more than the L = {home_latency} of the "
            f"bound")


# The home answers in 20 cycles, so B is small and one starved fill shows at once. GRANT
# beats leave the home two cycles after the queued delay when s_hgnt is free.
FAST_HOME_LATENCY = 20
FAST_GRANT_DELAY = FAST_HOME_LATENCY - 2
FAST_BOUND = spec.response_bound(FAST_HOME_LATENCY, MESH_CREDIT_DELAY)
FAST_STREAM_CYCLES = WARMUP + FAST_BOUND + 300


@cocotb.test()
async def test_miss_beside_fadd_granule_fast_home(dut):
    """Sixteen requesters keep 64-bit FADDs going to one granule of four resident lines,
    so its bank is written in every cycle, and one ADD goes to a missing line. With the
    home answering in 20 cycles the ADD must be answered within B."""
    env, streams, times = await start_env(
        dut, seed=604, grant_delay=FAST_GRANT_DELAY, streams=GRANULE_STREAMS,
        requesters=GRANULE_REQUESTERS, window=GRANULE_WINDOW, cycles=FAST_STREAM_CYCLES)
    home = HomeLatency(env)
    addr = word(20, MISS_TAG, OTHER_BANK)
    env.counter(addr)
    requester = env.requester(MISS_RID, timeout=NO_RESEND)

    def place(waiting):
        requester.push(D.OP_ADD, D.SIZE_64, addr, 5)

    await run_with_streams(env, streams, times, [(WARMUP, place)], bound=FAST_BOUND)
    adds = [r for r in env.finals if r.addr == addr]
    await finish(env, times, "one fill beside a granule of four FADD lines",
                 lambda: granule_figures(env, streams, times, home, adds), bound=FAST_BOUND)
    require(len(adds) == 1, "the ADD to the missing line was not answered")
    require_home_within(home, FAST_HOME_LATENCY)
    require(streams.rate() >= STREAM_RATE_MIN, f"the streams reached {streams.rate():.3f} "
            f"FADDs per cycle, below {STREAM_RATE_MIN}, so the bank was not kept busy")


# An ADD to a line not used before goes out after every 40 FADD completions. The new
# lines share eight sets, so that later ones evict dirty lines and need read-outs too.
FADDS_PER_ADD = 40
NEW_LINE_SETS = range(16, 24)
NEW_LINE_RIDS = range(40, 48)


@cocotb.test()
async def test_new_lines_between_fadds(dut):
    """Sixteen requesters keep 64-bit FADDs going to one granule of four resident lines
    while an ADD to a new line follows every 40 FADDs, with home latency 120. Every
    request must be answered within B."""
    env, streams, times = await start_env(
        dut, seed=605, streams=GRANULE_STREAMS, requesters=GRANULE_REQUESTERS,
        window=GRANULE_WINDOW)
    home = HomeLatency(env)
    requesters = [env.requester(rid, timeout=NO_RESEND, late_copy=LATE_COPY)
                  for rid in NEW_LINE_RIDS]
    placed = []

    def activity_over():
        return env.cycle - streams.start_cycle >= WARMUP + ACTIVITY

    def place_next(waiting, threshold):
        def condition():
            return streams.completed() >= threshold or activity_over()

        def action():
            if activity_over():
                return
            index = len(placed)
            sets = len(NEW_LINE_SETS)
            addr = word(NEW_LINE_SETS[index % sets], MISS_TAG + index // sets, OTHER_BANK)
            env.counter(addr)
            placed.append(addr)
            requesters[index % len(requesters)].push(D.OP_ADD, D.SIZE_64, addr, 1 + index)
            waiting.append(place_next(waiting, threshold + FADDS_PER_ADD))
        return condition, action

    def start_adds(waiting):
        waiting.append(place_next(waiting, streams.completed() + FADDS_PER_ADD))

    await run_with_streams(env, streams, times, [(WARMUP, start_adds)])
    adds = [r for r in env.finals if r.addr in placed]
    await finish(env, times, "new lines between FADDs on one granule",
                 lambda: granule_figures(env, streams, times, home, adds))
    require(len(adds) == len(placed), "not every ADD to a new line was answered")
    require_home_within(home, HOME_LATENCY)
    require(streams.rate() >= STREAM_RATE_MIN, f"the streams reached {streams.rate():.3f} "
            f"FADDs per cycle, below {STREAM_RATE_MIN}, so the bank was not kept busy")


# OPERATIONS CLOSE BEHIND A LONE FADD
# Every case starts in an idle unit on resident lines of its own. An FADD arrives at
# offset 0 and the other requests at the offsets given, each from a requester of its own.
CLOSE_SETS = range(40, 56)
CLOSE_RIDS = range(60, 66)
CLOSE_SPACING = 48
FADD_HIT_CYCLES = 13
FP64_ONE = 0x3FF0000000000000
FP32_HALF = 0x3F000000
FADD_BANK_LOW = 0
NEIGHBOUR_BANK = 3
SECOND_FADD_BANK = 2
ARM_BANK = 5
WAKE_BANK = 6
WAKE_LEAD = 40                                # cycles from the MON_ARM to the waking ADD


class AluWatch:
    """Cycle, opcode and first granule of every operation in S8."""

    def __init__(self, env):
        self.env = env
        self.seen = []
        alu = env.dut.u_alu
        env_step = env.step

        def step():
            env_step()
            if int(alu.ax_valid.value):
                self.seen.append((env.cycle, int(alu.ax_opc.value),
                                  int(alu.ax_gran.value) & 0x7FF))

        env.step = step

    def s8_cycle(self, after, opc):
        return next(cycle for cycle, seen_opc, _ in self.seen if cycle >= after and seen_opc == opc)


def close_cases():
    """(name, [(offset, opcode, size, bank, offset in the granule, operand)], snoop offset)
    with every request on one line."""
    cases = []
    for gap in (1, 2, 3):
        cases.append((f"ADD on another bank {gap} behind", [
            (0, D.OP_FADD, D.SIZE_64, FADD_BANK_LOW, 0, FP64_ONE),
            (gap, D.OP_ADD, D.SIZE_64, NEIGHBOUR_BANK, 0, 7)], None))
        cases.append((f"FADD on another bank {gap} behind", [
            (0, D.OP_FADD, D.SIZE_64, FADD_BANK_LOW, 0, FP64_ONE),
            (gap, D.OP_FADD, D.SIZE_32, SECOND_FADD_BANK, 4, FP32_HALF)], None))
    for gap in (1, 2, 3, 4, 5):
        for opc, opnd in ((D.OP_ADD, 3), (D.OP_SWAP, 0x4000000000000000), (D.OP_LOAD, 0),
                          (D.OP_FADD, FP64_ONE)):
            cases.append((f"{op_name(opc)} on the word {gap} behind", [
                (0, D.OP_FADD, D.SIZE_64, FADD_BANK_LOW, 0, FP64_ONE),
                (gap, opc, D.SIZE_64, FADD_BANK_LOW, 0, opnd)], None))
    for snoop in range(8, 18):
        cases.append((f"snoop {snoop} behind", [
            (0, D.OP_FADD, D.SIZE_64, FADD_BANK_LOW, 0, FP64_ONE)], snoop))
    return cases


@cocotb.test()
async def test_fadd_completes_before_its_write(dut):
    """A lone FADD hit is answered in cycle 13 from the integer completion slot and writes
    two cycles after its completion. ADDs and FADDs on other banks of its line, every
    opcode on its word and snoops on its line follow it as closely as the issue rules
    allow, and an integer op that would write in the FADD's write cycle is picked later. Every answer, snoop answer and the final image must match the model."""
    env = await make_env(dut, NAME, seed=606, options=OPTIONS)
    times = PortTimes(env)
    watch = AluWatch(env)
    requesters = [env.requester(rid, timeout=NO_RESEND) for rid in CLOSE_RIDS]
    cases = close_cases()
    lines = [word(CLOSE_SETS[k % len(CLOSE_SETS)], 1 + k // len(CLOSE_SETS), 0)
             for k in range(len(cases) + 1)]
    await setup_lines(env, [(D.OP_SWAP, D.SIZE_64, line + 8 * bank, FP64_ONE)
                            for line in lines for bank in range(D.NUM_BANK)])

    # CASES
    starts = []
    for (name, requests, snoop), line in zip(cases, lines):
        base = env.cycle + 2
        starts.append(base)
        for index, (offset, opc, size, bank, byte, opnd) in enumerate(requests):
            requester = requesters[index]
            env.at(base + offset, lambda r=requester, o=(opc, size, line + 8 * bank + byte, opnd):
                   r.push(*o))
        if snoop is not None:
            env.at(base + snoop, lambda l=line_of(line): env.home.snoop(env.cycle, l,
                                                                          D.SNP_INV_RET_DIRTY))
        await env.run(cycles=CLOSE_SPACING)

    # MON_ARM ONE BEHIND, THEN A WRITE THAT WAKES IT
    arm_line = lines[-1]
    base = env.cycle + 2
    env.at(base, lambda: requesters[0].push(D.OP_FADD, D.SIZE_64, arm_line, FP64_ONE))
    env.at(base + 1, lambda: requesters[1].push(D.OP_MON_ARM, D.SIZE_64,
                                                arm_line + 8 * ARM_BANK))
    env.at(base + WAKE_LEAD, lambda: requesters[2].push(D.OP_ADD, D.SIZE_64,
                                                        arm_line + 8 * WAKE_BANK, 1))
    await env.run(cycles=CLOSE_SPACING)

    # FIGURES
    lone = [r for r in env.finals if r.opc == D.OP_FADD and r.rid == CLOSE_RIDS[0]]
    fadd_cycles = sorted({r.final[0] - r.deliveries[0][1] for r in lone})
    held = []
    for (name, requests, _), base in zip(cases, starts):
        if name == "ADD on another bank 2 behind":
            first = watch.s8_cycle(base, D.OP_FADD)
            held.append(watch.s8_cycle(first + 1, D.OP_ADD) - first)

    def wakes():
        return [cycle for cycle, fields in env.events
                if fields["kind"] == D.EVT_WAKE and fields["rid"] == CLOSE_RIDS[1]]

    def figures():
        return (f"{len(cases) + 1} cases, lone FADD answered after {fadd_cycles} cycles, "
                f"ADD two behind an FADD reached S8 {held} cycles after it, "
                f"WAKEs for the MON_ARM in cycles {wakes()}")

    await finish(env, times, "operations close behind a lone FADD", figures)
    require(fadd_cycles == [FADD_HIT_CYCLES], f"lone FADD hits answered after {fadd_cycles} "
            f"cycles, {FADD_HIT_CYCLES} expected")
    require(held and 2 not in held, f"an ADD sent two cycles behind an FADD on its line "
            f"reached S8 {held} cycles after the FADD, in the FADD's result slot")
    require(len(wakes()) == 1 and wakes()[0] > base + WAKE_LEAD,
            f"WAKEs for the MON_ARM one behind an FADD in cycles {wakes()}, one after the "
            f"ADD sent in cycle {base + WAKE_LEAD} expected")
