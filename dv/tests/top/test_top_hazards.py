import cocotb

from tb.defs import D
from tb.errors import double_flip
from tb.flits import HGNT
from tb.links import TestFailure
from tb.model import LineImage, execute_memory_op, line_of, status_name
from tb.scenarios import line_addr, make_env
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_hazards"
OPTIONS = BENCH["parameters"]

SHORT_LATENCY = 24                       # home latency of every acquire
QUIET_TIMEOUT = 100000                   # requester timer, so no resend moves a stimulus
NO_ACK = 10 ** 6                         # idle cycles before an ACK flit, so none moves one
NEVER = 10 ** 9
SETTLE = 12
KINDS = (D.SNP_INV_RET_DIRTY, D.SNP_CLEAN_INV)

# FIGURES OF THE SPECIFICATION
HIT_PATH = spec.HIT_LATENCY_TARGET       # s_req flit to m_rsp flit of a hit
LINE_WORK = spec.BOUND_LINE_WORK         # line work of one ownership, stricter than E
HOLD = D.HOLD_OPS                        # H, operations a held or yielding chain completes

# Every stage of a request, from its lookup to its write, lies between its s_req cycle and
# its response, which the hit-latency target puts at most 14 cycles apart. A read-out lies
# between the event that starts it and the answer or WRITEBACK that carries its data. A
# request sent from 14 cycles before that event up to that answer therefore meets the
# read-out in each of its own stages, whatever the depth of either pipeline. The sweeps
# below are built from this rule and the answer cycle seen in a calibration trial.


def require(condition, message):
    if not condition:
        raise TestFailure(message)


# CASE VERDICTS

class Report:
    """Verdict of every trial of a test, printed as one table at the end."""

    def __init__(self, env, title):
        self.env = env
        self.title = title
        self.rows = []

    def case(self, label, errors, note=""):
        self.rows.append((label, list(errors), note))

    def close(self):
        failed = [row for row in self.rows if row[1]]
        for label, errors, note in self.rows:
            verdict = f"FAIL {errors[0]}" if errors else "pass"
            if note:
                verdict += f" ({note})"
            self.env.log.info("HAZARD %s | %s | %s", self.title, label, verdict)
            for error in errors[1:4]:
                self.env.log.info("HAZARD %s | %s |   %s", self.title, label, error)
        text = f"HAZARD {self.title}: {len(self.rows)} trials, {len(failed)} failed"
        self.env.log.info("%s", text)
        print(text, flush=True)
        if failed:
            label, errors, _ = failed[0]
            raise TestFailure(f"{self.title}: {len(failed)} of {len(self.rows)} trials failed, "
                              f"first {label}: {errors[0]}")


async def guarded(env, report, label, step, recover=None):
    """Run one trial. A failure of the environment's own checks (a watchdog, a response
    that no copy asked for) is the trial's verdict, and the unit is reset for the next."""
    try:
        errors, note = await step
    except TestFailure as failure:
        errors, note = [str(failure)], "stopped, unit reset"
        env.hooks.clear()
        env.counters.clear()
        await env.reset(cycles=8)
        if recover is not None:
            await recover()
    report.case(label, errors, note)


# TRIALS

class Trial:
    """Requests and snoops of one case, each at a fixed cycle from the base, and the marks
    of the home-node logs when it started."""

    def __init__(self, env, label, lead=4):
        self.env = env
        self.label = label
        self.base = env.cycle + lead
        self.plan = []                    # (offset, requester, tag)
        self.snoops = []
        home = env.home
        self.acquire_mark = len(home.acquire_log)
        self.grant_mark = len(home.grant_log)
        self.writeback_mark = len(home.writeback_log)
        self.snoop_mark = len(home.snoop_log)

    def request(self, offset, rid, addr, operand, **settings):
        settings.setdefault("timeout", QUIET_TIMEOUT)
        settings.setdefault("ack_idle", NO_ACK)
        requester = self.env.requester(rid, **settings)
        tag = object()
        self.env.at(self.base + offset,
                    lambda: requester.push(D.OP_ADD, D.SIZE_64, addr, operand, tag))
        self.plan.append((offset, requester, tag))
        return tag

    def snoop(self, offset, line, kind):
        record = dict(offset=offset, line=line, kind=kind, taken=None, cycle=None)

        def send():
            record["taken"] = self.env.home.snoop(self.env.cycle, line, kind)
            record["cycle"] = self.env.cycle
        self.env.at(self.base + offset, send)
        self.snoops.append(record)
        return record

    def find(self, tag):
        for _, requester, planned in self.plan:
            if planned is tag:
                return next((r for r in requester.all if r.tag is tag), None)
        return None

    def requests(self, line=None):
        found = [self.find(tag) for _, _, tag in self.plan]
        return [r for r in found if r is not None and (line is None or r.line == line)]

    def answered(self):
        return all(r.final is not None for r in self.requests()) and len(
            self.requests()) == len(self.plan)

    async def settle(self, max_cycles=3000, others=()):
        env = self.env
        await env.run(until=lambda: not env.hooks and self.answered()
                      and all(r.final is not None for r in others)
                      and not env.home.snoops, max_cycles=max_cycles,
                      what=f"{self.label}: answers")
        await env.run(cycles=SETTLE)

    def timing_errors(self):
        errors = []
        for offset, _, tag in self.plan:
            request = self.find(tag)
            if request is None or not request.sends:
                errors.append(f"request planned at {offset:+d} was not sent")
            elif request.sends[0] != self.base + offset:
                errors.append(f"request planned at {offset:+d} was sent at "
                              f"{request.sends[0] - self.base:+d}")
        for record in self.snoops:
            if not record["taken"]:
                errors.append(f"snoop planned at {record['offset']:+d} was not sent, because "
                              f"the home node did not record the line as owned")
        return errors

    def acquires(self, line, since=None):
        return [cycle for cycle, acquired, _ in self.env.home.acquire_log[self.acquire_mark:]
                if acquired == line and (since is None or cycle > since)]

    def grants(self, line):
        return [cycle for cycle, granted in self.env.home.grant_log[self.grant_mark:]
                if granted == line]

    def departures(self, line):
        """WRITEBACKs and snoop answers of the line, as (cycle, what, data or None)."""
        found = []
        for cycle, written, _, first, second in self.env.home.writeback_log[
                self.writeback_mark:]:
            if written == line:
                image = LineImage(bytes(D.LINE_BYTES))
                image.set_beat(0, first["data"], first["poison"])
                image.set_beat(1, second["data"], second["poison"])
                found.append((cycle, "WRITEBACK", image))
        for cycle, answered, _, image in self.env.home.snoop_log[self.snoop_mark:]:
            if answered == line:
                found.append((cycle, "snoop answer", image))
        return sorted(found, key=lambda entry: entry[0])


def record_grant_beats(env):
    """Cycles in which GRANT beats reach the unit, as (cycle, tag, beat)."""
    beats = []
    drive = env.s_hgnt.drive

    def recording(cycle, flit):
        if flit is not None:
            fields = HGNT.unpack(flit)
            if fields["type"] == D.HGNT_GRANT:
                beats.append((cycle, fields["tag"], fields["beat"]))
        return drive(cycle, flit)
    env.s_hgnt.drive = recording
    return beats


# LINE CHECKS

def accepted(request):
    """Cycle of the copy the unit took as NEW, the last clean copy before the final answer."""
    return max(cycle for _, cycle in request.deliveries if cycle < request.final[0])


def serial_check(image, requests):
    """Responses of the requests to one line against their serial execution in the order
    their accepted copies arrived. Returns the errors, that order and the line after each
    of its prefixes."""
    errors = []
    missing = [r for r in requests if r.final is None]
    for request in missing:
        errors.append(f"{request.describe()}: no final answer ({request.history()})")
    ordered = sorted((r for r in requests if r.final is not None), key=accepted)
    scratch = image.copy()
    states = [scratch.copy()]
    for request in ordered:
        status, value = execute_memory_op(scratch, request)
        if request.final[1:] != (status, value):
            errors.append(f"{request.describe()}: {status_name(request.final[1])} "
                          f"{request.final[2]:#x}, serial order gives {status_name(status)} "
                          f"{value:#x}")
        states.append(scratch.copy())
    return errors, ordered, states


def ownership_check(trial, line, ordered, states):
    """Every WRITEBACK and snoop answer of the line carries the line after a prefix of its
    serial order, the prefixes never shrink, and an operation outside a prefix that left is
    answered only after a later GRANT, because no atomic executes without the line Unique.
    Returns the errors and the prefix of each departure that carried data."""
    errors = []
    prefixes = []
    floor = 0
    grants = trial.grants(line)
    for cycle, what, image in trial.departures(line):
        when = f"{what} of line {line:#x} at {cycle - trial.base:+d}"
        if image is None:
            prefixes.append((cycle, None))
            continue
        matches = [count for count in range(floor, len(states)) if states[count] == image]
        if not matches:
            errors.append(f"{when} is the line after none of the first {floor} to "
                          f"{len(ordered)} operations")
            continue
        count = matches[0]
        prefixes.append((cycle, count))
        floor = count
        later = next((grant for grant in grants if grant > cycle), None)
        for request in ordered[count:]:
            if later is None or request.final[0] <= later:
                errors.append(f"{when} holds {count} operations, but {request.describe()} "
                              f"was answered at {request.final[0] - trial.base:+d} before any "
                              f"later GRANT (GRANTs at "
                              f"{[grant - trial.base for grant in grants]})")
                break
    return errors, prefixes


def answer_counts(requests):
    """Each request here is sent once or resent once after RETRY, so it must get exactly
    one executed response."""
    errors = []
    for request in requests:
        executed = [entry for entry in request.responses if entry[1] != D.ST_RETRY]
        if len(executed) != 1:
            errors.append(f"{request.describe()}: {len(executed)} executed responses "
                          f"({request.history()})")
    return errors


async def set_keeps_four_ways(env, set_index, first_tag, first_rid):
    """Four new lines of a set, sent in consecutive cycles, must each be acquired once and
    then hit. A way left pinned with no line would make one of them wait for another's
    way and be written back and acquired again."""
    addresses = [line_addr(set_index, first_tag + index) for index in range(D.NUM_WAY)]
    lines = {line_of(addr) for addr in addresses}
    acquire_mark = len(env.home.acquire_log)
    writeback_mark = len(env.home.writeback_log)
    requesters = [env.requester(first_rid + index, timeout=QUIET_TIMEOUT)
                  for index in range(D.NUM_WAY)]
    for requester, addr in zip(requesters, addresses):
        requester.push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.run(until=lambda: not any(r.busy() for r in requesters), max_cycles=2000,
                  what="four new lines of the set")
    for requester, addr in zip(requesters, addresses):
        requester.push(D.OP_LOAD, D.SIZE_64, addr)
    await env.run(until=lambda: not any(r.busy() for r in requesters), max_cycles=2000,
                  what="LOADs on the four new lines")
    acquired = [line for _, line, _ in env.home.acquire_log[acquire_mark:] if line in lines]
    written = [line for _, line, *_ in env.home.writeback_log[writeback_mark:] if line in lines]
    errors = []
    if sorted(acquired) != sorted(lines) or written:
        errors.append(f"four new lines of set {set_index} were acquired "
                      f"{len(acquired)} times and written back {len(written)} times, so the "
                      f"set no longer holds four lines")
    return errors


# TP1: REQUEST AGAINST THE SNOOP READ-OUT OF AN IDLE LINE

class Sets:
    """Each trial takes a set of its own in turn and lines of tags no trial used."""

    def __init__(self, first_set=0):
        self.count = 0
        self.first_set = first_set

    def take(self):
        set_index = (self.first_set + self.count) % D.NUM_SET
        tag = 16 + 8 * (self.count // D.NUM_SET)
        self.count += 1
        return set_index, tag


async def snoop_readout_trial(env, sets, label, offset, kind):
    """A resident dirty line with nothing queued is snooped in cycle 0 and an ADD for it
    arrives in cycle offset (None for no ADD)."""
    set_index, tag = sets.take()
    addr = line_addr(set_index, tag)
    line = line_of(addr)
    image = env.home.memory.line(line).copy()
    warm = await env.do(0, D.OP_ADD, D.SIZE_64, addr, 0x101)
    await env.run(cycles=SETTLE)
    trial = Trial(env, label, lead=HIT_PATH + 4)
    record = trial.snoop(0, line, kind)
    if offset is not None:
        trial.request(offset, 1, addr, 0x20000 + offset + 64)
    await trial.settle()
    errors = trial.timing_errors()
    requests = [warm] + trial.requests(line)
    more, ordered, states = serial_check(image, requests)
    errors += more + answer_counts(trial.requests())
    owned, prefixes = ownership_check(trial, line, ordered, states)
    errors += owned
    answers = [cycle for cycle, what, _ in trial.departures(line) if what == "snoop answer"]
    answer = answers[0] - record["cycle"] if answers else None
    if answer is None:
        errors.append("the snoop was not answered")
    elif answer > LINE_WORK:
        errors.append(f"the snoop of an idle line was answered after {answer} cycles, more "
                      f"than the {LINE_WORK} of one ownership")
    if offset is not None:
        await env.drain()
        errors += await set_keeps_four_ways(env, set_index, tag + 1, 10)
    held = [count for _, count in prefixes if count is not None]
    again = len(trial.acquires(line, since=record["cycle"]))
    note = (f"answered {answer} cycles after the snoop with {held[0] if held else '?'} "
            f"operations, line acquired again {again} times")
    return errors, note, answer


@cocotb.test()
async def test_request_meets_snoop_readout(dut):
    """An ADD for an idle resident line swept across the snoop read-out of that line, so
    the read-out falls in each stage of the request that starts the line's chain. The ADD
    must be answered once with the serial value, after a new GRANT when the snoop took the
    line without it, the snoop must carry a prefix of the serial order, and the set must
    still hold four lines afterwards."""
    env = await make_env(dut, NAME, seed=251, options=OPTIONS,
                         home_latency=(SHORT_LATENCY, SHORT_LATENCY))
    env.requester(0, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    report = Report(env, "request against the snoop read-out of an idle line")
    sets = Sets()
    _, _, answer = await snoop_readout_trial(env, sets, "calibration", None, KINDS[0])
    require(answer is not None, "calibration: the snoop of an idle line was not answered")
    env.log.info("snoop of an idle line answered %d cycles after it was sent", answer)
    for index, offset in enumerate(range(-HIT_PATH, answer + 1)):
        kind = KINDS[index % 2]
        label = f"ADD at {offset:+d} from the snoop"

        async def step(offset=offset, kind=kind, label=label):
            errors, note, _ = await snoop_readout_trial(env, sets, label, offset, kind)
            return errors, note
        await guarded(env, report, label, step())
    await env.finish()
    report.close()


# TP1: REQUEST AGAINST A YIELD READ-OUT
# Three ways of the set wait for fills that the home node holds back, so the resident
# line's way is the only one a miss of the set can take, and a miss makes it yield.

PARKED_EXTRA = 90                        # extra home latency of the three parked acquires
PARKED_TAGS = (2, 3, 4)
RESIDENT_TAG = 1
WAITING_TAG = 5
YIELD_CHAIN = 6


async def park_three_ways(env, set_index, tag_base):
    resident = line_addr(set_index, tag_base + RESIDENT_TAG)
    image = env.home.memory.line(line_of(resident)).copy()
    warm = await env.do(0, D.OP_ADD, D.SIZE_64, resident, 0x101)
    parked = [line_addr(set_index, tag_base + tag) for tag in PARKED_TAGS]
    start = len(env.home.acquire_log)
    for index, addr in enumerate(parked):
        env.home.delay_for_line[line_of(addr)] = PARKED_EXTRA
        env.requester(1 + index, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK).push(
            D.OP_ADD, D.SIZE_64, addr, 1)
    await env.run(until=lambda: len(env.home.acquire_log) - start == len(parked),
                  max_cycles=300, what="three acquires parked")
    await env.run(cycles=4)
    return resident, image, warm


def chain_cycles(count, taken):
    """Send cycles of a chain of count flits from cycle 0, one per cycle, stepping over the
    cycles in taken."""
    cycles = []
    cycle = 0
    while len(cycles) < count:
        if cycle not in taken:
            cycles.append(cycle)
        cycle += 1
    return cycles


async def yield_readout_trial(env, set_index, tag_base, label, offset):
    """A chain of six ADDs on the resident line, a miss of a fifth line of the set in cycle
    1, which makes the chain yield, and one more ADD on the resident line in cycle offset
    (None for none)."""
    resident, image, warm = await park_three_ways(env, set_index, tag_base)
    line = line_of(resident)
    waiting = line_addr(set_index, tag_base + WAITING_TAG)
    trial = Trial(env, label)
    taken = {1} | ({offset} if offset is not None else set())
    for index, cycle in enumerate(chain_cycles(YIELD_CHAIN, taken)):
        trial.request(cycle, 10 + index, resident, 1 + index)
    trial.request(1, 30, waiting, 7)
    if offset is not None:
        trial.request(offset, 31, resident, 0x300 + offset + 64)
    await trial.settle()
    errors = trial.timing_errors()
    requests = [warm] + trial.requests(line)
    more, ordered, states = serial_check(image, requests)
    errors += more + answer_counts(trial.requests())
    errors += serial_check(env.initial_memory.line(line_of(waiting)),
                           trial.requests(line_of(waiting)))[0]
    owned, prefixes = ownership_check(trial, line, ordered, states)
    errors += owned
    written = [cycle for cycle, what, _ in trial.departures(line) if what == "WRITEBACK"]
    if not written:
        errors.append("the resident line was never written back, so it did not yield")
    last_held = None
    if written:
        before = [r.final[0] for r in ordered if r.final[0] < written[0]]
        last_held = max(before) if before else None
    if offset is not None:
        await env.drain()
        errors += await set_keeps_four_ways(env, set_index, tag_base + 8, 40)
    held = [count for _, count in prefixes if count is not None]
    again = len(trial.acquires(line, since=written[0] if written else None))
    note = (f"WRITEBACK at {written[0] - trial.base if written else '?'} with "
            f"{held[0] if held else '?'} operations, line acquired again {again} times")
    return errors, note, trial, written, last_held


@cocotb.test()
async def test_request_meets_yield_readout(dut):
    """An ADD for a line that yields its way to a waiting miss, swept across the yield
    read-out. Its answer must match the serial order, it must come after a new GRANT when
    the WRITEBACK left without it, and the set must still hold four lines afterwards."""
    env = await make_env(dut, NAME, seed=252, options=OPTIONS,
                         home_latency=(SHORT_LATENCY, SHORT_LATENCY))
    env.requester(0, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    report = Report(env, "request against a yield read-out")
    serial = 0

    def place():
        nonlocal serial
        set_index = serial % D.NUM_SET
        tag_base = 16 * (1 + serial // D.NUM_SET)
        serial += 1
        return set_index, tag_base

    _, note, trial, written, last_held = await yield_readout_trial(
        env, *place(), "calibration", None)
    require(written and last_held is not None,
            f"calibration: no yield WRITEBACK after an answer of the chain ({note})")
    env.log.info("calibration: %s, last answer before it at %+d", note,
                 last_held - trial.base)

    # The read-out follows the write of the last operation answered before the WRITEBACK,
    # which is at most 14 cycles before its answer, and ends before the WRITEBACK.
    first = last_held - trial.base - 2 * HIT_PATH
    last = written[0] - trial.base
    for offset in range(max(first, 0), last + 1):
        if offset == 1:
            continue                     # the miss has cycle 1
        label = f"ADD at {offset:+d} from the chain's first flit"

        async def step(offset=offset, label=label):
            errors, note, *_ = await yield_readout_trial(env, *place(), label, offset)
            return errors, note
        await guarded(env, report, label, step())
    await env.finish()
    report.close()


# TP1: REQUEST AGAINST A SNOOP READ-OUT IN A CROWDED SET
# The resident line is snooped while the other three ways of its set wait for held-back
# fills. An ADD for a fifth line of the set arrives one or two cycles before the ADD for
# the snooped line, so both chains need the snooped way. Which of them gets it depends on
# whether the read-out started before either was waiting, which the ports do not show, so
# the order is only reported.

CROWD_GAPS = (1, 2)                      # cycles from the fifth line's ADD to the resident's


async def crowded_snoop_trial(env, set_index, tag_base, label, offset, gap, kind):
    """A snoop of the idle resident line in cycle 0, an ADD for a fifth line of the set in
    cycle offset - gap and an ADD for the resident line in cycle offset (None for none)."""
    resident, image, warm = await park_three_ways(env, set_index, tag_base)
    line = line_of(resident)
    other = line_addr(set_index, tag_base + WAITING_TAG)
    other_line = line_of(other)
    trial = Trial(env, label, lead=HIT_PATH + 4)
    record = trial.snoop(0, line, kind)
    if offset is not None:
        trial.request(offset - gap, 30, other, 7)
        trial.request(offset, 31, resident, 0x400 + offset + 64)
    await trial.settle()

    errors = trial.timing_errors()
    requests = [warm] + trial.requests(line)
    more, ordered, states = serial_check(image, requests)
    errors += more + answer_counts(trial.requests())
    errors += serial_check(env.initial_memory.line(other_line), trial.requests(other_line))[0]
    owned, prefixes = ownership_check(trial, line, ordered, states)
    errors += owned
    answers = [cycle for cycle, what, _ in trial.departures(line) if what == "snoop answer"]
    answer = answers[0] - record["cycle"] if answers else None
    if answer is None:
        errors.append("the snoop was not answered")

    again = trial.acquires(line, since=record["cycle"])
    first_other = trial.acquires(other_line)
    if offset is not None:
        await env.drain()
        errors += await set_keeps_four_ways(env, set_index, tag_base + 8, 40)
    held = [count for _, count in prefixes if count is not None]
    note = (f"snoop answered after {answer} cycles with {held[0] if held else '?'} "
            f"operations, resident acquired again at "
            f"{[cycle - trial.base for cycle in again]}, fifth line at "
            f"{[cycle - trial.base for cycle in first_other]}")
    return errors, note, answer


@cocotb.test()
async def test_request_meets_snoop_readout_in_crowded_set(dut):
    """ADDs for the snooped line and for a fifth line of its set, the fifth one or two
    cycles ahead, swept across the snoop read-out while the other ways wait for fills.
    Every answer must match the serial order, the snoop must carry a prefix of it, and the
    set must still hold four lines afterwards."""
    env = await make_env(dut, NAME, seed=254, options=OPTIONS,
                         home_latency=(SHORT_LATENCY, SHORT_LATENCY))
    env.requester(0, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    report = Report(env, "request against a snoop read-out in a crowded set")
    serial = 0

    def place():
        nonlocal serial
        set_index = serial % D.NUM_SET
        tag_base = 16 * (1 + serial // D.NUM_SET)
        serial += 1
        return set_index, tag_base

    _, note, answer = await crowded_snoop_trial(env, *place(), "calibration", None, 0,
                                                KINDS[0])
    require(answer is not None, f"calibration: the snoop was not answered ({note})")
    env.log.info("calibration: %s", note)
    for gap in CROWD_GAPS:
        for index, offset in enumerate(range(-HIT_PATH, answer + 1)):
            kind = KINDS[index % 2]
            label = f"ADDs at {offset - gap:+d} and {offset:+d} from the snoop"

            async def step(offset=offset, gap=gap, kind=kind, label=label):
                errors, note, _ = await crowded_snoop_trial(env, *place(), label, offset,
                                                            gap, kind)
                return errors, note
            await guarded(env, report, label, step())
    await env.finish()
    report.close()


# TP6: SNOOP AND RESEND ON A TIMED-OUT ACQUIRE
# The home node records the GRANT at once and the beats spend GRANT_TRANSIT cycles in
# transit, so the miss timeout answers the chain RETRY, the snoop finds the acquire still
# outstanding with no chain, and the resends start a new chain behind the same fill.

MISS_TIMEOUT = 100
GRANT_TRANSIT = 260
TIMED_OUT_OPS = 6
SNOOP_AFTER_RETRY = 2 * HIT_PATH         # snoop cycle after the last RETRY


async def timeout_trial(env, sets, label, offset, kind):
    """Six ADDs on a missing line time out. A snoop of the line is sent in cycle 0 and the
    six resends from cycle offset, one per cycle."""
    set_index, tag = sets.take()
    addr = line_addr(set_index, tag)
    line = line_of(addr)
    image = env.home.memory.line(line).copy()
    env.home.grant_transit[line] = GRANT_TRANSIT
    requesters = [env.requester(10 + index, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK,
                                backoff=(NEVER, NEVER)) for index in range(TIMED_OUT_OPS)]
    marks = [len(requester.all) for requester in requesters]
    for index, requester in enumerate(requesters):
        requester.push(D.OP_ADD, D.SIZE_64, addr, 0x10 << index)

    def timed_out():
        return all(len(r.all) > mark and r.all[mark].retries
                   for r, mark in zip(requesters, marks))
    await env.run(until=timed_out, max_cycles=MISS_TIMEOUT + 400,
                  what=f"{label}: RETRY from the miss timeout")
    requests = [r.all[mark] for r, mark in zip(requesters, marks)]
    retried = max(r.retries[0] for r in requests)
    trial = Trial(env, label, lead=retried + SNOOP_AFTER_RETRY - env.cycle)
    trial.snoop(0, line, kind)

    def release():
        for requester in requesters:
            requester.backoff = (16, 64)
            requester.hold_until = 0
    env.at(trial.base + offset, release)
    beats = len(env.grant_beats)
    await trial.settle(max_cycles=GRANT_TRANSIT + 2000, others=requests)

    errors = trial.timing_errors()
    resends = sorted(r.sends[1] for r in requests if len(r.sends) > 1)
    if not resends or resends[0] != trial.base + offset:
        errors.append(f"the resends were sent at {[c - trial.base for c in resends]}, "
                      f"planned from {offset:+d}")
    more, ordered, states = serial_check(image, requests)
    errors += more + answer_counts(requests)
    for request in requests:
        if len(request.retries) != 1 or len(request.sends) != 2:
            errors.append(f"{request.describe()}: {len(request.retries)} RETRY answers and "
                          f"{len(request.sends)} sends, one RETRY from the miss timeout and "
                          f"one resend expected ({request.history()})")
    owned, prefixes = ownership_check(trial, line, ordered, states)
    errors += owned

    # The fill is the first GRANT of the line after the RETRYs.
    fills = [cycle for cycle, _, beat in env.grant_beats[beats:] if beat == 1]
    if not fills or not prefixes:
        errors.append(f"no fill ({fills}) or no snoop answer ({prefixes})")
        return errors, ""
    fill = fills[0]
    linked = sum(1 for r in ordered if accepted(r) <= fill - 1 - HIT_PATH)
    if any(fill - 1 - HIT_PATH < accepted(r) < fill for r in ordered):
        errors.append("a resend arrived within 14 cycles of the fill, so the count the "
                      "snoop hold takes is not known")
    cycle, count = prefixes[0]
    expected = min(HOLD, linked)
    if count is None:
        errors.append(f"the snoop was answered without data, so before any of the "
                      f"{linked} resends linked at the fill, {expected} expected")
    elif count > expected:
        errors.append(f"the snoop answer holds {count} operations, beyond the hold of "
                      f"{expected} for the {linked} resends linked at the fill")
    elif count < expected:
        errors.append(f"the snoop answer holds {count} operations, {expected} expected "
                      f"for the {linked} resends linked at the fill")
    if cycle - fill > LINE_WORK:
        errors.append(f"the snoop was answered {cycle - fill} cycles after the fill, more "
                      f"than the {LINE_WORK} of one ownership")
    note = (f"snoop answered {cycle - fill} cycles after the fill with {count} of "
            f"{linked} operations, line acquired again {len(trial.acquires(line))} times")
    return errors, note


async def program_timeout(env):
    slverr = await env.apb_write(spec.REG["MISS_TIMEOUT"], MISS_TIMEOUT)
    require(not slverr, "MISS_TIMEOUT write answered PSLVERR")
    env.bound_skipped = "a miss timeout is provoked"


@cocotb.test()
async def test_snoop_and_resend_on_timed_out_acquire(dut):
    """A miss timeout answers six ADDs RETRY while the GRANT is in transit. A snoop of the
    line and the six resends are swept across each other. The snoop is held until the fill
    and must then answer with the line after exactly four of the resent ADDs, within one
    ownership of the fill, and every resend must be answered once with its serial value."""
    env = await make_env(dut, NAME, seed=256, options=OPTIONS,
                         home_latency=(SHORT_LATENCY, SHORT_LATENCY))
    env.grant_beats = record_grant_beats(env)
    env.requester(0, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    await program_timeout(env)
    report = Report(env, "snoop and resend on a timed-out acquire")
    sets = Sets(first_set=32)
    _, _, answer = await snoop_readout_trial(env, sets, "calibration", None, KINDS[0])
    require(answer is not None, "calibration: the snoop of an idle line was not answered")

    # The snoop matches no later than an idle line's answer, so resends from 14 cycles
    # before the snoop to that answer place the match in each stage of the first resend.
    for index, offset in enumerate(range(-HIT_PATH, answer + 1)):
        kind = KINDS[index % 2]
        label = f"resends from {offset:+d} after the snoop"
        await guarded(env, report, label, timeout_trial(env, sets, label, offset, kind),
                      recover=lambda: program_timeout(env))
    status = await env.read_reg("IRQ_STATUS")
    require(status >> spec.IRQ["MISS_TIMEOUT"] & 1,
            f"IRQ_STATUS {status:#x} without the MISS_TIMEOUT cause")
    await env.finish()
    report.close()


# TP2: RETRY STREAM ON THE LAST USABLE WAY
# Three ways of one set are quarantined, so the set has one way. Line X takes it with an
# acquire that the home node holds back, while 63 ADDs on line Y fill the tracker and wait
# for that way. From an offset around X's fill a stream of ADDs for X arrives in every
# cycle and is answered RETRY while the tracker is full.

STREAM_SET = 45
FLIP_BANK = 7                            # granule of the double flips, which no trial uses
HELD_EXTRA = 100                         # extra home latency of X's acquire
WAITING_OPS = D.NUM_TRK - 1
WAITING_REQUESTERS = 8
STREAM_REQUESTERS = 6
# The oldest waiting operation needs one ownership of the way: the hold and read-out of X
# (E), the WB_ACK of X's WRITEBACK (L), the acquire of Y (A) and Y's own line work (E).
# Its answer then leaves within the response terms of the bound, so the response bound
# with one ownership in place of K applies from X's fill.
MESH_CREDIT_DELAY = 1                    # Cr, the mesh returns each credit in the next cycle
ONE_OWNERSHIP = (SHORT_LATENCY + SHORT_LATENCY + 2 * LINE_WORK
                 + 64 * (MESH_CREDIT_DELAY + 1) + HIT_PATH)


async def keep_one_way(env, set_index):
    """Double flips in three ways of a full set, each read once, so the scan quarantines
    them and the fourth way is the only one the set can use until reset."""
    residents = [line_addr(set_index, tag) for tag in range(1, D.NUM_WAY + 1)]
    for addr in residents:
        await env.do(0, D.OP_LOAD, D.SIZE_64, addr)
    mask, _ = double_flip("cache_data")
    env.tolerance.cache_dbe_sets.add((set_index, FLIP_BANK))
    for way in range(D.NUM_WAY - 1):
        env.inject("cache_data", FLIP_BANK, spec.cache_row(set_index, way), mask)
    await env.run(cycles=D.NUM_WAY + 2)
    answers = [await env.do(0, D.OP_LOAD, D.SIZE_64, addr + 8 * FLIP_BANK)
               for addr in residents]
    poisoned = sum(1 for answer in answers if answer.final[1] == D.ST_POISONED)
    require(poisoned == D.NUM_WAY - 1,
            f"{poisoned} of the four lines answered POISONED after flips in three ways")
    for _ in range(200):
        if await env.read_reg("QUARANTINE_COUNT") == D.NUM_WAY - 1:
            return
    raise TestFailure("three ways of the set were never quarantined")


class Stream:
    """Requesters that send ADDs for one address in every cycle. After RETRY each sends
    again at once, until stopped."""

    def __init__(self, env, first_rid, addr):
        self.env = env
        self.addr = addr
        self.requesters = [env.requester(first_rid + index, timeout=QUIET_TIMEOUT,
                                         ack_idle=NO_ACK, backoff=(1, 1))
                           for index in range(STREAM_REQUESTERS)]
        self.marks = [len(requester.all) for requester in self.requesters]
        self.started = None
        self.stopped = None

    def start(self):
        self.started = self.env.cycle
        for index, requester in enumerate(self.requesters):
            requester.backoff = (1, 1)
            for step in range(D.WINDOW):
                requester.push(D.OP_ADD, D.SIZE_64, self.addr, 1 + step + 8 * index)

    def stop(self):
        self.stopped = self.env.cycle
        for requester in self.requesters:
            requester.backoff = (NEVER, NEVER)
            requester.hold_until = NEVER

    def release(self):
        for requester in self.requesters:
            requester.backoff = (16, 64)
            requester.hold_until = 0

    def requests(self):
        return [request for requester, mark in zip(self.requesters, self.marks)
                for request in requester.all[mark:]]

    def idle_cycles(self, until):
        """Cycles from the first flit of the stream up to until that carried none of it."""
        sent = {cycle for request in self.requests() for cycle in request.sends
                if cycle <= until}
        return (until - min(sent) + 1 - len(sent)) if sent else None

    def refused(self, until):
        return sum(1 for request in self.requests() for cycle in request.retries
                   if cycle <= until)


async def stream_trial(env, serial, label, offset):
    """X's ADD, 63 ADDs on Y behind it, and the stream for X from offset cycles after the
    cycle in which the home node sends X's GRANT (None for no stream)."""
    x_addr = line_addr(STREAM_SET, 16 + 2 * serial)
    y_addr = line_addr(STREAM_SET, 17 + 2 * serial)
    x_line, y_line = line_of(x_addr), line_of(y_addr)
    images = {x_line: env.home.memory.line(x_line).copy(),
              y_line: env.home.memory.line(y_line).copy()}
    env.home.delay_for_line[x_line] = HELD_EXTRA
    env.counter(y_addr)
    env.counter(x_addr + 8)
    first = env.requester(1, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    first.push(D.OP_ADD, D.SIZE_64, x_addr, 0x55)
    await env.run(until=lambda: any(fields["line"] == x_line
                                    for _, fields in env.home.requests),
                  max_cycles=400, what=f"{label}: acquire of X")
    grant = next(ready for ready, fields in env.home.requests if fields["line"] == x_line)
    x_request = first.all[-1]

    waiting = [env.requester(10 + index, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
               for index in range(WAITING_REQUESTERS)]
    for index in range(WAITING_OPS):
        waiting[index % WAITING_REQUESTERS].push(D.OP_ADD, D.SIZE_64, y_addr, 1 + index)

    def y_requests():
        return [r for requester in waiting for r in requester.all if r.line == y_line]

    trial = Trial(env, label)
    stream = Stream(env, 20, x_addr + 8)
    deadline = grant + ONE_OWNERSHIP
    if offset is not None:
        env.at(grant + offset, stream.start)

    def first_y():
        answers = [r.final[0] for r in y_requests() if r.final is not None]
        return min(answers) if answers else None

    await env.run(until=lambda: first_y() is not None or env.cycle >= deadline,
                  max_cycles=HELD_EXTRA + 4 * ONE_OWNERSHIP, what=f"{label}: first Y answer")
    errors = []
    if offset is not None:
        if stream.started is None:
            errors.append("the stream had not started when Y was first answered")
        stream.stop()
    served = first_y()
    if served is None:
        errors.append(f"no waiting ADD on Y was answered within {ONE_OWNERSHIP} cycles of "
                      f"X's GRANT while the stream lasted")
    await env.run(until=lambda: all(r.final is not None for r in y_requests())
                  and len(y_requests()) == WAITING_OPS, max_cycles=6000,
                  what=f"{label}: waiting ADDs after the stream stopped")
    stream.release()
    await env.drain()

    x_requests = [x_request] + stream.requests()
    for line, requests in ((x_line, x_requests), (y_line, y_requests())):
        more, ordered, states = serial_check(images[line], requests)
        errors += more + answer_counts(requests)
        errors += ownership_check(trial, line, ordered, states)[0]
    refused = stream.refused(served) if served is not None else 0
    if offset is not None and not refused:
        errors.append("no ADD of the stream was answered RETRY before Y was served, so "
                      "the tracker was never full under the stream")
    stream_cycles = (stream.stopped - stream.started) if stream.started is not None else 0
    idle = stream.idle_cycles(served) if served is not None else None
    note = (f"X answered at {x_request.final[0] - grant:+d} and Y first at "
            f"{served - grant if served is not None else '?'} from X's GRANT, stream of "
            f"{stream_cycles} cycles with {refused} RETRY and {idle} cycles without a flit")
    return errors, note, x_request.final[0] - grant


@cocotb.test()
async def test_retry_stream_on_last_usable_way(dut):
    """A stream of ADDs answered RETRY for the line in the last usable way of a set, while
    the tracker is full of ADDs waiting for that way, swept in its start across the end of
    the line's chain. The oldest waiting ADD must be answered within one ownership of the
    way while the stream lasts, every waiting ADD once the stream stops, and every answer
    must match the serial order."""
    env = await make_env(dut, NAME, seed=253, options=OPTIONS,
                         home_latency=(SHORT_LATENCY, SHORT_LATENCY))
    env.requester(0, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    await keep_one_way(env, STREAM_SET)
    report = Report(env, "RETRY stream on the last usable way")
    _, note, answered = await stream_trial(env, 0, "calibration", None)
    env.log.info("calibration: %s", note)

    # X's chain ends after its write, at most 14 cycles before its answer, and the way is
    # given up after that. A stream that starts 14 cycles before the write puts a refused
    # request in each of its stages at the chain end, and one that starts after the answer
    # meets the chain end with none.
    for serial, offset in enumerate(range(answered - 2 * HIT_PATH, answered + 3), start=1):
        label = f"stream from {offset:+d} after X's GRANT"

        async def step(serial=serial, offset=offset, label=label):
            errors, note, _ = await stream_trial(env, serial, label, offset)
            return errors, note
        await guarded(env, report, label, step(), recover=lambda: keep_one_way(env, STREAM_SET))
    await env.finish()
    report.close()


# TP2: RETRY STREAM ON A LINE WHOSE EMPTY CHAIN ENDS AT ITS FILL
# The set has one usable way. A miss timeout answers the ADD on line X RETRY while its GRANT
# is in transit, so X's chain waits for the fill with no entry. 64 ADDs on line Y then fill
# the tracker and wait for the way, and a stream of ADDs for X, answered RETRY because the
# tracker is full, runs from an offset around the fill. X's chain must end at the fill and
# give its way to Y, although refused lookups of X name the way in every cycle.

TIMED_OUT_SET = 46
FILL_OFFSETS = range(-8, 3)              # stream start from the expected fill cycle
EXPECTED_FILL = SHORT_LATENCY + GRANT_TRANSIT


async def timed_out_stream_trial(env, serial, label, offset):
    x_addr = line_addr(TIMED_OUT_SET, 16 + 2 * serial)
    y_addr = line_addr(TIMED_OUT_SET, 17 + 2 * serial)
    x_line, y_line = line_of(x_addr), line_of(y_addr)
    images = {x_line: env.home.memory.line(x_line).copy(),
              y_line: env.home.memory.line(y_line).copy()}
    env.home.grant_transit[x_line] = GRANT_TRANSIT
    beats = len(env.grant_beats)

    trial = Trial(env, label, lead=0)
    first = env.requester(1, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK, backoff=(NEVER, NEVER))
    mark = len(first.all)
    first.push(D.OP_ADD, D.SIZE_64, x_addr, 0x55)
    start = env.cycle
    await env.run(until=lambda: len(first.all) > mark and first.all[mark].retries,
                  max_cycles=MISS_TIMEOUT + 400, what=f"{label}: RETRY from the miss timeout")
    x_request = first.all[mark]

    waiting = [env.requester(10 + index, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
               for index in range(WAITING_REQUESTERS)]
    for index in range(D.NUM_TRK):
        waiting[index % WAITING_REQUESTERS].push(D.OP_ADD, D.SIZE_64, y_addr, 1 + index)

    def y_requests():
        return [r for requester in waiting for r in requester.all if r.line == y_line]

    stream = Stream(env, 20, x_addr + 8)
    env.at(start + EXPECTED_FILL + offset, stream.start)

    def fills():
        return [cycle for cycle, _, beat in env.grant_beats[beats:] if beat == 1]

    def first_y():
        answers = [r.final[0] for r in y_requests() if r.final is not None]
        return min(answers) if answers else None

    await env.run(until=lambda: fills(), max_cycles=EXPECTED_FILL + 400,
                  what=f"{label}: fill of X")
    fill = fills()[0]
    await env.run(until=lambda: first_y() is not None or env.cycle >= fill + ONE_OWNERSHIP,
                  max_cycles=2 * ONE_OWNERSHIP, what=f"{label}: first Y answer")
    errors = []
    if stream.started is None:
        errors.append("the stream had not started when Y was first answered")
    stream.stop()
    served = first_y()
    if served is None:
        errors.append(f"no waiting ADD on Y was answered within {ONE_OWNERSHIP} cycles of "
                      f"X's fill while the stream lasted")
    await env.run(until=lambda: all(r.final is not None for r in y_requests())
                  and len(y_requests()) == D.NUM_TRK, max_cycles=6000,
                  what=f"{label}: waiting ADDs after the stream stopped")
    stream.release()
    first.backoff = (16, 64)
    first.hold_until = 0
    await env.drain()

    x_requests = [x_request] + stream.requests()
    for line, requests in ((x_line, x_requests), (y_line, y_requests())):
        more, ordered, states = serial_check(images[line], requests)
        errors += more + answer_counts(requests)
        errors += ownership_check(trial, line, ordered, states)[0]
    until = served if served is not None else stream.stopped
    refused = stream.refused(until)
    if not refused:
        errors.append("no ADD of the stream was answered RETRY before Y was served, so "
                      "the tracker was never full under the stream")
    idle = stream.idle_cycles(until)
    note = (f"stream from {stream.started - fill if stream.started else '?'} after X's fill, "
            f"Y first answered at {served - fill if served is not None else '?'}, "
            f"{refused} RETRY and {idle} cycles without a flit")
    return errors, note


@cocotb.test()
async def test_retry_stream_on_timed_out_line(dut):
    """A stream of ADDs answered RETRY for a line whose chain a miss timeout emptied, while
    the tracker is full of ADDs waiting for the line's way, the only usable way of its set.
    The stream starts at offsets around the fill. The oldest waiting ADD must be answered
    within one ownership of the fill while the stream lasts, and every answer must match
    the serial order."""
    env = await make_env(dut, NAME, seed=255, options=OPTIONS,
                         home_latency=(SHORT_LATENCY, SHORT_LATENCY))
    env.grant_beats = record_grant_beats(env)
    env.requester(0, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    await keep_one_way(env, TIMED_OUT_SET)
    await program_timeout(env)
    report = Report(env, "RETRY stream on a timed-out line")
    for serial, offset in enumerate(FILL_OFFSETS):
        label = f"stream from {offset:+d} after the expected fill"

        async def step(serial=serial, offset=offset, label=label):
            return await timed_out_stream_trial(env, serial, label, offset)

        async def recover():
            await keep_one_way(env, TIMED_OUT_SET)
            await program_timeout(env)
        await guarded(env, report, label, step(), recover=recover)
    await env.finish()
    report.close()
