import collections
import random
import re

import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import EXECUTED, execute_memory_op, line_of, status_name
from tb.scenarios import line_addr, make_env
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_pipeline"
OPTIONS = BENCH["parameters"]

SHORT_LATENCY = 24                       # home latency of every miss in a trial
QUIET_TIMEOUT = 100000                   # requester timer, so no resend moves a stimulus
NO_ACK = 10 ** 6                         # idle cycles before an ACK flit, so none moves one
SETTLE = 12                              # idle cycles after a trial
WALK_WAIT = 280                          # cycles after reset before a BAR_QUERY is admitted
KINDS = (D.SNP_INV_RET_DIRTY, D.SNP_CLEAN_INV)
SEQ_MOD = 1 << D.SEQ_W
STALE_ACK = 128
POOL_RESERVE = 64
CURRENT = "current"                      # CAS compares with the word as serial order leaves it


def require(condition, message):
    if not condition:
        raise TestFailure(message)


# CASE VERDICTS

class Report:
    """Verdict of every case of a test. A failure names its case, so a test goes on to the
    next case after a wrong response and prints one table at the end."""

    def __init__(self, env, title):
        self.env = env
        self.title = title
        self.rows = []
        self.owners = {}                  # line -> label of the case that uses it

    def own(self, label, *addresses):
        for addr in addresses:
            self.owners.setdefault(line_of(addr), label)

    def case(self, label, errors, note=""):
        self.rows.append((label, list(errors), note))

    def print(self):
        failed = [row for row in self.rows if row[1]]
        for label, errors, note in self.rows:
            verdict = f"FAIL {errors[0]}" if errors else "pass"
            if note:
                verdict += f" ({note})"
            self.env.log.info("PIPELINE %s | %s | %s", self.title, label, verdict)
            for error in errors[1:4]:
                self.env.log.info("PIPELINE %s | %s |   %s", self.title, label, error)
        text = f"PIPELINE {self.title}: {len(self.rows)} cases, {len(failed)} failed"
        if failed:
            names = [row[0] for row in failed]
            more = f" and {len(names) - 6} more" if len(names) > 6 else ""
            text += " (" + "; ".join(names[:6]) + more + ")"
        self.env.log.info("%s", text)
        print(text, flush=True)
        return failed

    def owners_of(self, text):
        labels = []
        for match in re.finditer(r"(line|addr|counter) (0x[0-9a-f]+)", text):
            value = int(match.group(2), 16)
            line = value if match.group(1) == "line" else line_of(value)
            label = self.owners.get(line)
            if label and label not in labels:
                labels.append(label)
        return labels

    async def guard(self, label, step):
        """Run one case. A failure of the environment's own checks stops the test, so it
        is raised again with the name of the case."""
        try:
            return await step
        except TestFailure as failure:
            self.print()
            raise TestFailure(f"{self.title}, case {label}: {failure}") from None

    async def finish(self, **kwargs):
        try:
            result = await self.env.finish(**kwargs)
        except TestFailure as failure:
            self.print()
            labels = self.owners_of(str(failure))
            where = f" (case {', '.join(labels)})" if labels else ""
            raise TestFailure(f"{self.title}, end checks{where}: {failure}") from None
        return result

    def close(self):
        failed = self.print()
        if failed:
            label, errors, _ = failed[0]
            raise TestFailure(f"{self.title}: {len(failed)} of {len(self.rows)} cases failed, "
                              f"first {label}: {errors[0]}")


# LINES AND OPERANDS

class Lines:
    """Lines no trial has touched, so the home image is the line's value at trial start."""

    def __init__(self, sets, first_tag=1):
        self.sets = list(sets)
        self.first_tag = first_tag
        self.count = 0

    def take(self):
        set_index = self.sets[self.count % len(self.sets)]
        tag = self.first_tag + self.count // len(self.sets)
        self.count += 1
        return line_addr(set_index, tag)


class Probe:
    """The fields of a request that serial execution reads."""

    def __init__(self, opc, size, addr, opnd):
        self.opc = opc
        self.size = size
        self.addr = addr
        self.opnd = opnd
        self.nbytes = 16 if opc == D.OP_CAS128 else spec.SIZE_BYTES[size]


def resolve(image, addr, ops):
    """Operands of ops in serial order, with each CURRENT compare value filled in, so a CAS
    passes only where it executes in that order."""
    scratch = image.copy()
    operands = []
    for index, (opc, size, offset, operand) in enumerate(ops):
        if operand == CURRENT:
            current = scratch.read((addr + offset) % D.LINE_BYTES, spec.SIZE_BYTES[size])
            operand = current | (0x5A00 + index) << spec.OPND_B_LSB
        operands.append(operand)
        execute_memory_op(scratch, Probe(opc, size, addr + offset, operand))
    return operands


def arrival(request):
    return request.deliveries[0][1] if request.deliveries else float("inf")


def serial_states(image, requests):
    """Line images after each prefix of the requests in arrival order."""
    scratch = image.copy()
    states = [scratch.copy()]
    for request in sorted(requests, key=arrival):
        execute_memory_op(scratch, request)
        states.append(scratch.copy())
    return states


def serial_errors(image, requests):
    """Responses of the requests to one line against their serial execution in arrival
    order, from the line's image before the first of them."""
    errors = []
    scratch = image.copy()
    for request in sorted(requests, key=arrival):
        if not request.deliveries or request.final is None:
            errors.append(f"{request.describe()}: no answer ({request.history()})")
            continue
        status, value = execute_memory_op(scratch, request)
        if request.final[1:] != (status, value):
            errors.append(f"{request.describe()}: {status_name(request.final[1])} "
                          f"{request.final[2]:#x}, arrival order gives {status_name(status)} "
                          f"{value:#x}")
    return errors


# TRIALS

class Trial:
    """Requests, copies and snoops of one case, each at a fixed cycle from the base."""

    def __init__(self, env, label, lead=4):
        self.env = env
        self.label = label
        self.base = env.cycle + lead
        self.plan = []                    # (offset, requester, tag)
        self.copies = []                  # (offset, tag)
        self.snoops = []
        self.acquire_mark = len(env.home.acquire_log)
        self.snoop_mark = len(env.home.snoop_log)

    def request(self, offset, rid, opc, size, addr, opnd, **settings):
        requester = self.env.requester(rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK, **settings)
        tag = object()
        self.env.at(self.base + offset, lambda: requester.push(opc, size, addr, opnd, tag))
        self.plan.append((offset, requester, tag))
        return tag

    def resend(self, offset, tag):
        """A copy of an earlier request of the trial, bit for bit."""
        def send():
            request = self.find(tag)
            if request is not None and request.sends:
                self.env.requesters[request.rid].send_queue.append((request, "resend"))
        self.env.at(self.base + offset, send)
        self.copies.append((offset, tag))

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

    def requests(self, addr=None):
        found = [self.find(tag) for _, _, tag in self.plan]
        if addr is None:
            return found
        return [r for r in found if r is not None and r.line == line_of(addr)]

    def sent(self):
        return all(r is not None and r.deliveries for r in self.requests())

    def answered(self):
        return all(r is not None and r.final is not None for r in self.requests())

    async def settle(self, extra=SETTLE, max_cycles=6000):
        env = self.env
        await env.run(until=lambda: not env.hooks and self.sent(), max_cycles=400,
                      what=f"{self.label}: stimulus sent")
        await env.run(until=lambda: self.answered() and not env.home.snoops,
                      max_cycles=max_cycles, what=f"{self.label}: answers")
        await env.run(cycles=extra)

    def timing_errors(self):
        errors = []
        for offset, _, tag in self.plan:
            request = self.find(tag)
            if request is None or not request.sends:
                errors.append(f"request planned at {offset:+d} was not sent")
            elif request.sends[0] != self.base + offset:
                errors.append(f"request planned at {offset:+d} was sent at "
                              f"{request.sends[0] - self.base:+d}")
        for offset, tag in self.copies:
            request = self.find(tag)
            if request is None or self.base + offset not in request.sends:
                errors.append(f"copy planned at {offset:+d} was not sent then")
        for record in self.snoops:
            if not record["taken"]:
                errors.append(f"snoop planned at {record['offset']:+d} was not sent, because "
                              f"the home node did not record the line as owned")
        return errors

    def acquires(self, addr):
        return sum(1 for _, line, _ in self.env.home.acquire_log[self.acquire_mark:]
                   if line == line_of(addr))

    def snoop_answer(self, line, since):
        for cycle, answered, _, data in self.env.home.snoop_log[self.snoop_mark:]:
            if answered == line and cycle >= since:
                return cycle, data
        return None


async def start(dut, seed):
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(SHORT_LATENCY, SHORT_LATENCY))
    env.requester(0, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    return env


async def warm(env, addr):
    """Make the line resident and clean, then let the unit go idle."""
    await env.do(0, D.OP_LOAD, D.SIZE_64, addr)
    await env.run(cycles=SETTLE)


def placement_errors(trial, addr, miss):
    expected = 1 if miss else 0
    errors = []
    acquires = trial.acquires(addr)
    if acquires != expected:
        errors.append(f"{acquires} ACQUIRE_UNIQUE of line {line_of(addr):#x} in the trial, "
                      f"{expected} expected")
    first = trial.requests(addr)[0]
    if first is not None and first.deliveries and bool(first.hit) == miss:
        errors.append(f"the first request found the line {'held' if first.hit else 'missing'}, "
                      f"the trial needs it {'missing' if miss else 'held'}")
    return errors


# SAME LINE, DIFFERENT REQUESTERS

PAIRS = [
    ("ADD, ADD on one word", [(D.OP_ADD, D.SIZE_64, 0, 3), (D.OP_ADD, D.SIZE_64, 0, 5)]),
    ("ADD, CAS on the sum", [(D.OP_ADD, D.SIZE_64, 0, 7), (D.OP_CAS, D.SIZE_64, 0, CURRENT)]),
    ("SWAP, LOAD", [(D.OP_SWAP, D.SIZE_64, 8, 0x1234), (D.OP_LOAD, D.SIZE_64, 8, 0)]),
    ("ADD32, SWAP32 in one granule", [(D.OP_ADD, D.SIZE_32, 16, 9),
                                      (D.OP_SWAP, D.SIZE_32, 20, 0x77)]),
    ("ADD, ADD on the next granule", [(D.OP_ADD, D.SIZE_64, 24, 11),
                                      (D.OP_ADD, D.SIZE_64, 32, 13)]),
]
RUNS = [
    ("ADD, ADD, CAS", (0, 1, 2),
     [(D.OP_ADD, D.SIZE_64, 0, 1), (D.OP_ADD, D.SIZE_64, 0, 2), (D.OP_CAS, D.SIZE_64, 0, CURRENT)]),
    ("ADD, SWAP, CAS, LOAD", (0, 1, 2, 3),
     [(D.OP_ADD, D.SIZE_64, 0, 4), (D.OP_SWAP, D.SIZE_64, 0, 0x99),
      (D.OP_CAS, D.SIZE_64, 0, CURRENT), (D.OP_LOAD, D.SIZE_64, 0, 0)]),
    ("ADD, ADD32, CAS, LOAD at gaps 1 2 1", (0, 1, 3, 4),
     [(D.OP_ADD, D.SIZE_64, 8, 6), (D.OP_ADD, D.SIZE_32, 12, 1),
      (D.OP_CAS, D.SIZE_64, 8, CURRENT), (D.OP_LOAD, D.SIZE_64, 8, 0)]),
    ("CAS, ADD, ADD, LOAD at gaps 2 1 1", (0, 2, 3, 4),
     [(D.OP_CAS, D.SIZE_64, 0, CURRENT), (D.OP_ADD, D.SIZE_64, 0, 8),
      (D.OP_ADD, D.SIZE_64, 56, 8), (D.OP_LOAD, D.SIZE_64, 0, 0)]),
    ("SWAP, CAS, CAS, ADD", (0, 1, 2, 3),
     [(D.OP_SWAP, D.SIZE_64, 0, 0x42), (D.OP_CAS, D.SIZE_64, 0, CURRENT),
      (D.OP_CAS, D.SIZE_64, 0, CURRENT), (D.OP_ADD, D.SIZE_64, 0, 1)]),
]


async def same_line_trial(env, report, lines, label, offsets, ops, miss):
    addr = lines.take()
    report.own(label, addr)
    if not miss:
        await warm(env, addr)
    image = env.home.memory.line(line_of(addr)).copy()
    trial = Trial(env, label)
    for index, (offset, op, operand) in enumerate(zip(offsets, ops, resolve(image, addr, ops))):
        opc, size, where, _ = op
        trial.request(offset, 1 + index, opc, size, addr + where, operand)
    await trial.settle()
    errors = trial.timing_errors() + placement_errors(trial, addr, miss)
    errors += serial_errors(image, trial.requests())
    granted = next((cycle for cycle, line in env.home.grant_log
                    if line == line_of(addr) and cycle >= trial.base), None)
    note = ""
    if miss and granted is not None:
        note = f"last request at {arrival(trial.requests()[-1]) - granted:+d} from the GRANT"
    report.case(label, errors, note)
    return granted - trial.base if granted is not None else None


FILL_OFFSETS = range(-4, 13)
FILL_PAIR = [(D.OP_ADD, D.SIZE_64, 0, 21), (D.OP_CAS, D.SIZE_64, 0, CURRENT)]


async def fill_sweep(env, report, lines):
    """A second request to a missing line placed from 4 cycles before to 12 cycles after
    the GRANT of the first one's miss, so it meets the fill and the first issue."""
    label = "miss, GRANT calibration"
    granted = await same_line_trial(env, report, lines, label, (0,), FILL_PAIR[:1], True)
    require(granted is not None, "the calibration miss was never granted")
    for offset in FILL_OFFSETS:
        label = f"miss, ADD then CAS at {offset:+d} from the GRANT"
        await report.guard(label, same_line_trial(env, report, lines, label,
                                                  (0, granted + offset), FILL_PAIR, True))


@cocotb.test()
async def test_same_line_different_requesters(dut):
    """Two requests to one line from different requesters 1 to 4 cycles apart, and runs of
    three and four, on a held line and on a missing one, and a second request swept across
    the GRANT of the first one's miss. Each must take effect in arrival order."""
    env = await start(dut, 201)
    report = Report(env, "same line")
    lines = Lines(range(0, 32))
    for miss in (False, True):
        where = "miss" if miss else "hit"
        for gap in range(1, 5):
            for name, ops in PAIRS:
                label = f"{where}, {name}, gap {gap}"
                await report.guard(label, same_line_trial(env, report, lines, label, (0, gap),
                                                          ops, miss))
        for name, offsets, ops in RUNS:
            label = f"{where}, run {name}"
            await report.guard(label, same_line_trial(env, report, lines, label, offsets, ops,
                                                      miss))
    await report.guard("fill sweep", fill_sweep(env, report, lines))
    await report.finish()
    report.close()


# COPIES BEHIND THE ORIGINAL

COPY_PATTERNS = [(1,), (2,), (3,), (4,), (1, 2), (1, 3), (2, 3), (2, 4), (1, 4), (3, 4)]


async def copy_trial(env, report, lines, label, copies, miss, between=False, open_before=False):
    addr = lines.take()
    report.own(label, addr)
    env.counter(addr)
    if not miss:
        await warm(env, addr)
    image = env.home.memory.line(line_of(addr)).copy()
    trial = Trial(env, label)
    if open_before:
        # an older sequence of the same requester stays open, so the copied one is not base
        other = lines.take()
        report.own(label, other)
        env.counter(other)
        trial.request(-2, 5, D.OP_ADD, D.SIZE_64, other, 1)
    tag = trial.request(0, 5, D.OP_ADD, D.SIZE_64, addr, 0x100 + len(report.rows))
    if between:
        trial.request(1, 6, D.OP_ADD, D.SIZE_64, addr, 3)
    for offset in copies:
        trial.resend(offset, tag)
    await trial.settle(extra=40)
    errors = trial.timing_errors() + placement_errors(trial, addr, miss)
    errors += serial_errors(image, trial.requests(addr))

    # A copy one cycle behind is merged, and so is every copy that arrives while a miss
    # waits for its grant. A later copy on a hit may find the response captured already.
    original = trial.find(tag)
    statuses = [status for _, status, _ in original.responses]
    allowed = 1 if miss else 1 + sum(1 for offset in copies if offset >= 2)
    if D.ST_RETRY in statuses or not 1 <= len(statuses) <= allowed:
        errors.append(f"{len(statuses)} responses ({', '.join(map(status_name, statuses))}) "
                      f"to the original and {len(copies)} copies, 1 to {allowed} allowed")
    report.case(label, errors, f"{len(statuses)} responses")


@cocotb.test()
async def test_copy_behind_original(dut):
    """Copies of a sequence 1 to 4 cycles behind the original, and a copy behind a copy, on
    a held line and on a missing one. The request must execute once and every response
    must be the same."""
    env = await start(dut, 202)
    report = Report(env, "copies")
    lines = Lines(range(32, 64))
    for miss in (False, True):
        where = "miss" if miss else "hit"
        for copies in COPY_PATTERNS:
            label = f"{where}, copies at {' '.join(f'+{c}' for c in copies)}"
            await report.guard(label, copy_trial(env, report, lines, label, copies, miss))
        label = f"{where}, another requester between original and copy"
        await report.guard(label, copy_trial(env, report, lines, label, (2,), miss,
                                             between=True))
        label = f"{where}, copies at +1 +2 of a sequence above base"
        await report.guard(label, copy_trial(env, report, lines, label, (1, 2), miss,
                                             open_before=True))
    await report.finish()
    report.close()


# CUMULATIVE ACK OVER THE PREVIOUS SEQUENCE

class Flits:
    """Flits of a raw requester placed at fixed cycles, each kept by name."""

    def __init__(self, env, raw, base):
        self.env = env
        self.raw = raw
        self.base = base
        self.sent = {}
        self.plan = []

    def send(self, offset, name, seq, ack, opc, addr=0, opnd=0, size=D.SIZE_64,
             expect_error=False):
        def go():
            self.sent[name] = self.raw.send(seq, ack, opc, size, addr, opnd, expect_error)
        self.env.at(self.base + offset, go)
        self.plan.append((offset, name))

    def resend(self, offset, request):
        self.env.at(self.base + offset, lambda: self.raw.resend(request))

    def ack(self, offset, ack):
        self.env.at(self.base + offset, lambda: self.raw.send_ack(ack))

    def timing_errors(self):
        errors = []
        for offset, name in self.plan:
            request = self.sent.get(name)
            if request is None or not request.sends or request.sends[0] != self.base + offset:
                errors.append(f"{name} planned at {offset:+d} was sent at "
                              f"{[s - self.base for s in request.sends] if request else None}")
        return errors


async def answers(env, what, condition, max_cycles=4000):
    await env.run(until=condition, max_cycles=max_cycles, what=what)


async def ack_over_in_flight(env, report, lines, label, rid, gap, miss, same_line):
    """Sequence 0, then sequence 1 whose ack of 1 runs into sequence 0 still in flight."""
    addr = lines.take()
    second_addr = addr if same_line else lines.take()
    report.own(label, addr, second_addr)
    if not miss:
        await warm(env, addr)
        if not same_line:
            await warm(env, second_addr)
    images = {line_of(a): env.home.memory.line(line_of(a)).copy() for a in (addr, second_addr)}
    before = await env.read_reg("PROT_ERR_COUNT")
    raw = env.raw(rid)
    flits = Flits(env, raw, env.cycle + 4)
    flits.send(0, "sequence 0", 0, 0, D.OP_ADD, addr, 0x11)
    flits.send(gap, "sequence 1", 1, 1, D.OP_ADD, second_addr, 0x22)
    await answers(env, f"{label}: answers", lambda: len(flits.sent) == 2 and all(
        r.final is not None for r in flits.sent.values()))
    first, second = flits.sent["sequence 0"], flits.sent["sequence 1"]
    errors = flits.timing_errors()
    for line, image in images.items():
        errors += serial_errors(image, [r for r in (first, second) if r.line == line])

    # the ack stopped at sequence 0, so its slot stays DONE and a copy replays
    raw.resend(first)
    await answers(env, f"{label}: replay of sequence 0", lambda: len(first.responses) >= 2,
                  max_cycles=400)

    # both released, then a copy behind base
    raw.send_ack(2)
    late = raw.send(0, 2, D.OP_ADD, D.SIZE_64, addr, 0x11, expect_error=True)
    await answers(env, f"{label}: late copy", lambda: late.final is not None, max_cycles=400)
    await env.run(cycles=8)
    after = await env.read_reg("PROT_ERR_COUNT")
    if after - before != 2:
        errors.append(f"PROT_ERR_COUNT rose by {after - before}, 2 expected (the ack over "
                      f"sequence 0 in flight, and the copy behind base)")
    report.case(label, errors)


async def ack_over_replay(env, report, lines, label, rid, gap, second, stalled):
    """A copy of DONE sequence 0, then a flit whose ack of 1 releases it, either sequence 1
    or an ACK flit. The replay must still carry the stored response."""
    addr = lines.take()
    report.own(label, addr)
    await warm(env, addr)
    image = env.home.memory.line(line_of(addr)).copy()
    raw = env.raw(rid)
    original = raw.send(0, 0, D.OP_ADD, D.SIZE_64, addr, 0x31)
    await answers(env, f"{label}: original", lambda: original.final is not None)
    await env.run(cycles=SETTLE)
    before = await env.read_reg("PROT_ERR_COUNT")

    if stalled:
        # The unit's m_rsp credits are spent on replays of another requester first, so the
        # replay of sequence 0 waits in the unit while sequence 1 executes and is captured.
        spare = env.raw(rid + 1)
        filler = spare.send(0, 0, D.OP_LOAD, D.SIZE_64, addr + 32)
        await answers(env, f"{label}: spare request", lambda: filler.final is not None)
        env.m_rsp.withhold_rate = 1.0
        env.m_rsp.max_hold = 10 ** 9
        for _ in range(env.m_rsp.unit_credits):
            spare.resend(filler)
        await answers(env, f"{label}: m_rsp credits spent",
                      lambda: env.m_rsp.unit_credits == 0 and not spare.send_queue,
                      max_cycles=200)

    flits = Flits(env, raw, env.cycle + 4)
    flits.resend(0, original)
    if second == "request":
        flits.send(gap, "sequence 1", 1, 1, D.OP_ADD, addr, 0x42)
    else:
        flits.ack(gap, 1)
    if stalled:
        def release():
            env.m_rsp.withhold_rate = 0.0
            env.m_rsp.max_hold = 16
        env.at(flits.base + 60, release)
    await answers(env, f"{label}: replay", lambda: len(original.responses) >= 2 and all(
        r.final is not None for r in flits.sent.values()) and not env.hooks)
    errors = flits.timing_errors()
    if flits.base not in original.sends:
        errors.append(f"the copy of sequence 0 was sent at "
                      f"{[s - flits.base for s in original.sends]}")
    replay = original.responses[1][1:]
    if replay != original.final[1:]:
        errors.append(f"replay {status_name(replay[0])} {replay[1]:#x}, stored "
                      f"{status_name(original.final[1])} {original.final[2]:#x}")
    errors += serial_errors(image, [original] + list(flits.sent.values()))
    replayed_at = original.responses[1][0] - flits.base
    if stalled and replayed_at < 60:
        errors.append(f"the replay left at {replayed_at:+d}, before m_rsp credits came back")

    # sequence 0 is behind base now
    late = raw.send(0, 1, D.OP_ADD, D.SIZE_64, addr, 0x31, expect_error=True)
    await answers(env, f"{label}: late copy", lambda: late.final is not None, max_cycles=400)
    await env.run(cycles=8)
    after = await env.read_reg("PROT_ERR_COUNT")
    if after - before != 1:
        errors.append(f"PROT_ERR_COUNT rose by {after - before}, 1 expected (the copy behind "
                      f"base)")
    if second == "request":
        raw.send_ack(2)
    if stalled:
        env.requesters[rid + 1].send_ack(1)
    report.case(label, errors, f"replay at {replayed_at:+d}")


@cocotb.test()
async def test_ack_covers_previous_sequence(dut):
    """Two flits of one requester back to back, the second acknowledging the first one's
    sequence while it is in flight, or while it is being replayed."""
    env = await start(dut, 203)
    report = Report(env, "acks")
    lines = Lines(range(0, 64), first_tag=40)
    rid = 40
    for miss in (False, True):
        for gap in range(1, 5):
            label = f"ack over sequence in flight, {'miss' if miss else 'hit'}, gap {gap}"
            await report.guard(label, ack_over_in_flight(env, report, lines, label, rid, gap,
                                                         miss, True))
            rid += 1
    for gap in (1, 2):
        label = f"ack over sequence in flight, other line, gap {gap}"
        await report.guard(label, ack_over_in_flight(env, report, lines, label, rid, gap,
                                                     False, False))
        rid += 1
    for second, stalled in (("request", False), ("ACK flit", False), ("request", True)):
        for gap in range(1, 5):
            label = (f"ack over a replay by {second}{', m_rsp stalled' if stalled else ''}, "
                     f"gap {gap}")
            await report.guard(label, ack_over_replay(env, report, lines, label, rid, gap,
                                                      second, stalled))
            rid += 2
    await report.finish()
    report.close()


# ADMISSION AT THE TRACKER LIMIT

FILL_DELAY = 700                         # extra home latency of the lines that fill the tracker
FILL_ENTRIES = D.NUM_TRK - 3
REFUSED_BACKOFF = (900, 900)             # a refused requester resends after the slow grants
BAD_OPCODE = 20
RAW_RID = 40                             # added to the rid of a burst flit sent raw


def first_answer(request, after):
    """Status of the first response to the copy sent in cycle after, or None."""
    if request is None:
        return None
    later = [status for cycle, status, _ in request.responses if cycle > after]
    return later[0] if later else None


class Entry:
    __slots__ = ("offset", "name", "expected", "find", "copy_of", "rid")

    def __init__(self, offset, name, expected, find, copy_of=None, rid=None):
        self.offset = offset
        self.name = name
        self.expected = expected
        self.find = find
        self.copy_of = copy_of
        self.rid = rid


async def tracker_burst(env, trial, entries, fillers):
    """Send a burst and check the first answer of each flit that the limit decides now."""
    raw_flits = {}
    for entry in entries:
        if entry.copy_of is not None:
            requester, request = fillers[entry.copy_of]
            env.at(trial.base + entry.offset,
                   lambda r=requester, q=request: r.send_queue.append((q, "resend")))
        elif entry.rid is not None:
            raw_flits[entry.name] = Flits(env, env.raw(entry.rid), trial.base)
            raw_flits[entry.name].send(entry.offset, entry.name, 0, 0, BAD_OPCODE,
                                       fillers[0][1].addr, 0, expect_error=True)
    await env.run(until=lambda: not env.hooks, max_cycles=200, what=f"{trial.label}: sent")
    await env.run(cycles=60)
    errors = trial.timing_errors()
    for entry in entries:
        sent_at = trial.base + entry.offset
        if entry.copy_of is not None:
            request = fillers[entry.copy_of][1]
            if sent_at not in request.sends:
                errors.append(f"{entry.name}: copy not sent at {entry.offset:+d}")
            elif request.responses:
                errors.append(f"{entry.name}: answered {status_name(request.responses[0][1])} "
                              f"while its original waits for the grant")
            continue
        if entry.name in raw_flits:
            request = raw_flits[entry.name].sent.get(entry.name)
            errors += raw_flits[entry.name].timing_errors()
        else:
            request = entry.find()
        answer = first_answer(request, sent_at - 1)
        if entry.expected == "admit":
            if answer is not None:
                errors.append(f"{entry.name} at {entry.offset:+d}: answered "
                              f"{status_name(answer)}, admitted and waiting expected")
        elif answer != entry.expected:
            errors.append(f"{entry.name} at {entry.offset:+d}: "
                          f"{status_name(answer) if answer is not None else 'no answer'}, "
                          f"{status_name(entry.expected)} expected")
    return errors


async def tracker_case(env, report):
    slow = [line_addr(20, 1), line_addr(21, 1)]
    fresh = line_addr(22, 1)
    report.own("tracker fill", *slow)
    report.own("tracker bursts", fresh)
    for addr in slow + [fresh]:
        env.counter(addr)
        env.home.delay_for_line[line_of(addr)] = FILL_DELAY
    await env.run(cycles=WALK_WAIT)

    # fill, every entry waiting for the two slow grants
    fillers = [env.requester(rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK) for rid in range(1, 9)]
    for index in range(FILL_ENTRIES):
        fillers[index % len(fillers)].push(D.OP_ADD, D.SIZE_64, slow[index % 2], 1)
    await env.run(until=lambda: sum(len(r.all) for r in fillers) == FILL_ENTRIES and all(
        r.deliveries for f in fillers for r in f.all) and env.s_req.credits == D.REQ_CREDITS,
        max_cycles=400, what="tracker fill sent")
    await env.run(cycles=20)
    filled = [(f, r) for f in fillers for r in f.all]
    answered = [r.describe() for _, r in filled if r.responses]
    report.case(f"tracker fill, {FILL_ENTRIES} entries", [f"{name} answered before its grant"
                                                          for name in answered[:3]])

    # 3 free entries, then none
    burst = Trial(env, "tracker burst at 3 free entries")
    plan = [
        ("ADD on a waiting line", "admit", (D.OP_ADD, D.SIZE_64, slow[0], 2)),
        ("BAR_QUERY", D.ST_OK, (D.OP_BAR_QUERY, D.SIZE_32, 0, 7)),
        ("ADD on the other waiting line", "admit", (D.OP_ADD, D.SIZE_64, slow[1], 3)),
        ("copy of an entry in flight", "merge", 0),
        ("ADD taking the last entry", "admit", (D.OP_ADD, D.SIZE_64, slow[0], 4)),
        ("ADD with the tracker full", D.ST_RETRY, (D.OP_ADD, D.SIZE_64, slow[0], 5)),
        ("bad opcode with the tracker full", D.ST_PROT_ERR, None),
        ("ADD on a new line", D.ST_RETRY, (D.OP_ADD, D.SIZE_64, fresh, 6)),
        ("BAR_QUERY with the tracker full", D.ST_OK, (D.OP_BAR_QUERY, D.SIZE_32, 0, 9)),
        ("LOAD on a waiting line", D.ST_RETRY, (D.OP_LOAD, D.SIZE_64, slow[1], 0)),
    ]
    entries = burst_entries(burst, plan, first_rid=20)
    errors = await tracker_burst(env, burst, entries, filled)
    report.case(burst.label, errors)

    again = Trial(env, "tracker burst at 0 free entries")
    plan = [
        ("ADD on a new line", D.ST_RETRY, (D.OP_ADD, D.SIZE_64, fresh, 7)),
        ("copy of an entry in flight", "merge", 1),
        ("BAR_QUERY", D.ST_OK, (D.OP_BAR_QUERY, D.SIZE_32, 0, 11)),
        ("ADD on a waiting line", D.ST_RETRY, (D.OP_ADD, D.SIZE_64, slow[0], 8)),
        ("bad opcode", D.ST_PROT_ERR, None),
    ]
    more = burst_entries(again, plan, first_rid=30)
    errors = await tracker_burst(env, again, more, filled)
    report.case(again.label, errors)

    # every entry admitted in a burst executes from that copy alone
    await env.drain()
    errors = []
    for entry in entries + more:
        if entry.expected == "admit":
            request = entry.find()
            if request.retries or len(request.sends) != 1 or request.final[1] not in EXECUTED:
                errors.append(f"{entry.name}: {request.history()}")
    for entry in entries + more:
        if entry.expected == "merge":
            request = filled[entry.copy_of][1]
            if len(request.responses) != 1:
                errors.append(f"{entry.name}: {len(request.responses)} responses to the "
                              f"original and its merged copy")
    report.case("tracker bursts, after the grants", errors)


def burst_entries(trial, plan, first_rid):
    entries = []
    for offset, (name, expected, what) in enumerate(plan):
        if expected == "merge":
            entries.append(Entry(offset, name, expected, None, copy_of=what))
        elif what is None:
            entries.append(Entry(offset, name, expected, None, rid=RAW_RID + first_rid + offset))
        else:
            opc, size, addr, opnd = what
            tag = trial.request(offset, first_rid + offset, opc, size, addr, opnd,
                                backoff=REFUSED_BACKOFF)
            entries.append(Entry(offset, name, expected, lambda t=tag: trial.find(t)))
    return entries


@cocotb.test()
async def test_admission_tracker_full(dut):
    """Back-to-back requests while the tracker fills up behind a slow home node. Each must
    be admitted or answered RETRY exactly as the count of free entries says, while copies
    are merged and barrier operations, which take no entry, are admitted."""
    env = await start(dut, 204)
    report = Report(env, "tracker full")
    await report.guard("tracker", tracker_case(env, report))
    await report.finish()
    report.close()


# ADMISSION AT THE POOL LIMITS

class Admission:
    """Response pool and sequence windows of the requesters of a test, handled flit by flit
    in arrival order as the specification describes. It decides only what the pool does,
    so a test keeps the tracker below full."""

    def __init__(self):
        self.free = D.NUM_POOL
        self.base = collections.defaultdict(int)
        self.slots = {}                   # (rid, seq) -> "IN_FLIGHT" or "DONE"

    def flit(self, rid, seq, ack, opc):
        base = self.base[rid]
        if 0 < (ack - base) % SEQ_MOD < STALE_ACK:
            while base != ack and self.slots.get((rid, base)) == "DONE":
                del self.slots[(rid, base)]
                self.free += 1
                base = (base + 1) % SEQ_MOD
            self.base[rid] = base
        if opc == D.OP_ACK:
            return None
        if (seq - base) % SEQ_MOD >= D.WINDOW:
            return "PROTOCOL_ERROR"
        state = self.slots.get((rid, seq))
        if state is not None:
            return "merge" if state == "IN_FLIGHT" else "replay"
        if self.free == 0 or (seq != base and self.free <= POOL_RESERVE):
            return "RETRY"
        self.free -= 1
        self.slots[(rid, seq)] = "IN_FLIGHT"
        return "admit"

    def done(self, rid, seq):
        if self.slots.get((rid, seq)) == "IN_FLIGHT":
            self.slots[(rid, seq)] = "DONE"

    def follow(self, rid, seq, expected, answer):
        """Take the unit's outcome where it differs from the expected one, so the next
        case is judged from the pool as the unit left it."""
        if expected == "admit" and answer == D.ST_RETRY:
            del self.slots[(rid, seq)]
            self.free += 1
        elif expected == "RETRY" and answer in EXECUTED:
            self.slots[(rid, seq)] = "DONE"
            self.free -= 1

    def done_slots(self, rid):
        return sum(1 for (owner, _), state in self.slots.items()
                   if owner == rid and state == "DONE")


class PoolTrial:
    """Raw flits at fixed cycles, each with the outcome the model gives in arrival order."""

    def __init__(self, env, model, label, lead=4):
        self.env = env
        self.model = model
        self.label = label
        self.base = env.cycle + lead
        self.items = []

    def request(self, offset, name, rid, seq, ack, addr):
        item = dict(offset=offset, name=name, request=None,
                    expected=self.model.flit(rid, seq, ack, D.OP_ADD))

        def go():
            item["request"] = self.env.raw(rid).send(seq, ack, D.OP_ADD, D.SIZE_64, addr, 1)
        self.env.at(self.base + offset, go)
        self.items.append(item)
        return item

    def resend(self, offset, name, request):
        item = dict(offset=offset, name=name, request=request,
                    expected=self.model.flit(request.rid, request.seq, request.ack % SEQ_MOD,
                                             request.opc))
        self.env.at(self.base + offset, lambda: self.env.raw(request.rid).resend(request))
        self.items.append(item)
        return item

    def ack(self, offset, rid, ack):
        self.model.flit(rid, 0, ack, D.OP_ACK)
        self.env.at(self.base + offset, lambda: self.env.raw(rid).send_ack(ack))

    def settled(self):
        if self.env.hooks:
            return False
        for item in self.items:
            request = item["request"]
            if request is None:
                return False
            if item["expected"] in ("admit", "RETRY", "replay") and first_answer(
                    request, self.base + item["offset"] - 1) is None:
                return False
        return True

    async def run(self):
        await self.env.run(until=self.settled, max_cycles=2000, what=f"{self.label}: answers")
        await self.env.run(cycles=SETTLE)
        errors = []
        for item in self.items:
            request = item["request"]
            sent_at = self.base + item["offset"]
            if sent_at not in request.sends:
                errors.append(f"{item['name']} planned at {item['offset']:+d} was sent at "
                              f"{[s - self.base for s in request.sends]}")
                continue
            answer = first_answer(request, sent_at - 1)
            expected = item["expected"]
            if expected == "admit":
                good = answer in EXECUTED
            elif expected == "RETRY":
                good = answer == D.ST_RETRY
            elif expected == "replay":
                good = answer == request.final[1]
            else:
                good = answer != D.ST_RETRY
            if not good:
                seen = status_name(answer) if answer is not None else "no answer"
                errors.append(f"{item['name']} at {item['offset']:+d}: {seen}, {expected} "
                              f"expected")
            self.model.follow(request.rid, request.seq, expected, answer)
            if answer in EXECUTED:
                self.model.done(request.rid, request.seq)
        return errors


POOL_LINES = [line_addr(set_index, 1) for set_index in range(1, 5)]


async def fill_pool(env, report, model, plan):
    """Each (rid, count) sends sequences 0 to count - 1 with ack 0, so they stay DONE. The
    sends go in waves that keep the tracker below full."""
    errors = []
    wave = []
    for addr in POOL_LINES:
        env.counter(addr)
        report.own("pool fill", addr)
    for index, (rid, count) in enumerate(plan):
        raw = env.raw(rid)
        for seq in range(count):
            expected = model.flit(rid, seq, 0, D.OP_ADD)
            if expected != "admit":
                errors.append(f"rid {rid} seq {seq} would get {expected} in the fill")
            wave.append(raw.send(seq, 0, D.OP_ADD, D.SIZE_64,
                                 POOL_LINES[(rid + seq) % len(POOL_LINES)], 1))
        # Arrivals within a wave are in any order, so a wave never mixes base requests with
        # requests above base, whose admission depends on the entries left.
        last = index + 1 == len(plan)
        if len(wave) >= 40 or last or plan[index + 1][1] != count:
            await env.run(until=lambda: all(r.final is not None or r.retries for r in wave),
                          max_cycles=3000, what="pool fill wave")
            for request in wave:
                if request.retries:
                    errors.append(f"fill {request.describe()} answered RETRY")
                else:
                    model.done(request.rid, request.seq)
            wave = []
    await env.run(cycles=SETTLE)
    report.case(f"pool fill to {model.free} free entries", errors)
    require(not errors, f"pool fill: {errors[0] if errors else ''}")


async def release_pool(env, model):
    """Acknowledge every DONE sequence and resend every refused one, so the test drains."""
    raws = [r for r in env.requesters.values() if hasattr(r, "send_ack") and r.all]
    for raw in raws:
        for request in raw.all:
            if request.final is not None and request.final[1] in EXECUTED:
                model.done(raw.rid, request.seq)
        base = model.base[raw.rid]
        ack = base
        while model.slots.get((raw.rid, ack)) == "DONE":
            ack = (ack + 1) % SEQ_MOD
        if ack != base:
            model.flit(raw.rid, 0, ack, D.OP_ACK)
            raw.send_ack(ack)
    await env.run(until=lambda: not any(r.send_queue for r in raws), max_cycles=2000,
                  what="release ACKs sent")
    for raw in raws:
        for request in raw.all:
            if request.final is None and not request.expect_error:
                raw.resend(request)
    await env.drain()


async def shift_free(env, model, target, donors, fresh_rids):
    """Bring the free count to target with ACKs of DONE slots or with base requests."""
    while model.free < target:
        rid = next(r for r in donors if model.done_slots(r))
        count = min(model.done_slots(rid), target - model.free)
        ack = (model.base[rid] + count) % SEQ_MOD
        model.flit(rid, 0, ack, D.OP_ACK)
        env.raw(rid).send_ack(ack)
        await env.run(cycles=4)
    while model.free > target:
        rid = fresh_rids.pop(0)
        require(model.flit(rid, 0, 0, D.OP_ADD) == "admit", "shift_free: base request refused")
        request = env.raw(rid).send(0, 0, D.OP_ADD, D.SIZE_64, POOL_LINES[0], 1)
        await env.run(until=lambda: request.final is not None, max_cycles=400,
                      what="shift_free request")
        model.done(rid, 0)
    await env.run(cycles=SETTLE)


@cocotb.test()
async def test_admission_pool_reserve(dut):
    """Back-to-back requests around the pool reserve, where a sequence that is not its
    requester's base is refused with 64 or fewer free entries, and around ACKs that move
    base or free entries in the cycle before."""
    env = await start(dut, 205)
    report = Report(env, "pool reserve")
    model = Admission()
    fillers = list(range(1, 24))
    await report.guard("pool fill", fill_pool(env, report, model,
                                              [(rid, D.WINDOW) for rid in fillers] + [(24, 6)]))
    require(model.free == POOL_RESERVE + 2, f"the fill left {model.free} entries free")
    line = POOL_LINES[1]
    first = 30

    # across the reserve boundary, back to back
    trial = PoolTrial(env, model, "reserve boundary burst")
    trial.request(0, "rid 30 base", first, 0, 0, line)
    trial.request(1, "rid 30 seq 1 at 65 free", first, 1, 0, line)
    trial.request(2, "rid 30 seq 2 at 64 free", first, 2, 0, line)
    held = []
    for index, rid in enumerate(range(first + 1, first + 5)):
        trial.request(3 + 2 * index, f"rid {rid} base", rid, 0, 0, line)
        held.append(trial.request(4 + 2 * index, f"rid {rid} seq 1", rid, 1, 0, line))
        if index == 1:
            trial.items.append(None)
    trial.items = [item for item in trial.items if item is not None]
    await report.guard(trial.label, trial_case(report, trial))

    # an ACK makes the refused sequence base, gap g later it is sent again
    for gap, item in zip(range(1, 5), held):
        request = item["request"]
        trial = PoolTrial(env, model, f"ACK then the refused sequence, gap {gap}")
        trial.ack(0, request.rid, 1)
        trial.resend(gap, f"rid {request.rid} seq 1 again", request)
        await report.guard(trial.label, trial_case(report, trial))

    # a flit whose own ack makes it base, or leaves it above base
    trial = PoolTrial(env, model, "own ack releases all eight, then base")
    trial.request(0, "rid 1 seq 8 ack 8", 1, 8, 8, line)
    await report.guard(trial.label, trial_case(report, trial))
    trial = PoolTrial(env, model, "own ack releases one, still above base")
    trial.request(0, "rid 2 seq 8 ack 1", 2, 8, 1, line)
    await report.guard(trial.label, trial_case(report, trial))
    for gap in (1, 2):
        rid = 2 + gap
        trial = PoolTrial(env, model, f"ACK of eight then sequence 8, gap {gap}")
        trial.ack(0, rid, 8)
        trial.request(gap, f"rid {rid} seq 8", rid, 8, 8, line)
        await report.guard(trial.label, trial_case(report, trial))

    # an ACK frees the 65th entry, gap g later a sequence above base
    fresh = list(range(40, 60))
    await report.guard("shift to 64 free", shift_free(env, model, POOL_RESERVE,
                                                      list(range(6, 24)), fresh))
    for gap in range(1, 5):
        donor = 5
        above = first + gap
        trial = PoolTrial(env, model, f"ACK frees the 65th entry, seq above base at gap {gap}")
        trial.ack(0, donor, model.base[donor] + 1)
        trial.request(gap, f"rid {above} seq 2", above, 2, 1, line)
        trial.request(gap + 1, f"rid {above} seq 3", above, 3, 1, line)
        await report.guard(trial.label, trial_case(report, trial))

    await report.guard("release", release_pool(env, model))
    await report.finish()
    report.close()


async def trial_case(report, trial):
    errors = await trial.run()
    report.case(trial.label, errors, f"{trial.model.free} free after")


@cocotb.test()
async def test_admission_pool_full(dut):
    """Back-to-back base requests as the last pool entries are taken, and a request right
    after an ACK frees one entry of a full pool. Flits are handled in arrival order, so the
    freed entry must be there for the request that follows the ACK, and for a flit whose own
    ack frees it."""
    env = await start(dut, 206)
    report = Report(env, "pool full")
    model = Admission()
    plan = [(rid, D.WINDOW) for rid in range(1, 25)] + [(rid, 1) for rid in range(25, 87)]
    await report.guard("pool fill", fill_pool(env, report, model, plan))
    require(model.free == 2, f"the fill left {model.free} entries free")
    line = POOL_LINES[2]

    trial = PoolTrial(env, model, "last entries taken back to back")
    for offset, rid in enumerate(range(87, 91)):
        trial.request(offset, f"rid {rid} base", rid, 0, 0, line)
    await report.guard(trial.label, trial_case(report, trial))

    trial = PoolTrial(env, model, "own ack frees an entry of the full pool")
    trial.request(0, "rid 25 seq 1 ack 1", 25, 1, 1, line)
    await report.guard(trial.label, trial_case(report, trial))

    fresh = list(range(100, 110))
    for gap in range(1, 5):
        await report.guard("shift to a full pool", shift_free(env, model, 0, [], fresh))
        trial = PoolTrial(env, model, f"ACK frees an entry of the full pool, gap {gap}")
        trial.ack(0, 25 + gap, 1)
        trial.request(gap, f"rid {90 + 2 * gap} base", 90 + 2 * gap, 0, 0, line)
        trial.request(gap + 1, f"rid {91 + 2 * gap} base", 91 + 2 * gap, 0, 0, line)
        await report.guard(trial.label, trial_case(report, trial))

    await report.guard("release", release_pool(env, model))
    await report.finish()
    report.close()


# SNOOPS AROUND A REQUEST

SNOOP_OFFSETS = range(-3, 16)
SNOOP_SHAPES = [
    ("ADD", (0,), [(D.OP_ADD, D.SIZE_64, 0, 5)]),
    ("CAS", (0,), [(D.OP_CAS, D.SIZE_64, 8, CURRENT)]),
    ("chain of four", (0, 1, 2, 3),
     [(D.OP_ADD, D.SIZE_64, 0, 1), (D.OP_ADD, D.SIZE_64, 0, 2), (D.OP_SWAP, D.SIZE_64, 8, 3),
      (D.OP_CAS, D.SIZE_64, 0, CURRENT)]),
]
GRANT_SNOOP_OFFSETS = range(0, 16)


def prefix_errors(trial, image, requests, sent, answer):
    """Snoop data must be the line after a prefix of its serial order, holding every
    operation answered before the snoop was sent and none that arrived after the answer."""
    if answer is None:
        return ["the snoop was not answered"], "no answer"
    cycle, data = answer
    if data is None:
        return [], "answered without data"
    ordered = sorted(requests, key=arrival)
    low = sum(1 for r in ordered if r.final is not None and r.final[0] < sent)
    high = sum(1 for r in ordered if arrival(r) < cycle)
    states = serial_states(image, ordered)
    matches = [count for count in range(low, high + 1) if states[count] == data]
    if not matches:
        return [f"snoop data answered at {cycle - trial.base:+d} is the line after none of "
                f"the first {low} to {high} operations"], "data matches no prefix"
    return [], f"data after {matches[0]} of {len(ordered)} operations"


async def snoop_trial(env, report, lines, label, offset, kind, offsets, ops):
    addr = lines.take()
    report.own(label, addr)
    await warm(env, addr)
    image = env.home.memory.line(line_of(addr)).copy()
    trial = Trial(env, label)
    for index, (when, op, operand) in enumerate(zip(offsets, ops, resolve(image, addr, ops))):
        opc, size, where, _ = op
        trial.request(when, 1 + index, opc, size, addr + where, operand)
    record = trial.snoop(offset, line_of(addr), kind)
    await trial.settle()
    errors = trial.timing_errors() + serial_errors(image, trial.requests())
    more, note = prefix_errors(trial, image, trial.requests(), record["cycle"],
                               trial.snoop_answer(line_of(addr), record["cycle"] or 0))
    report.case(label, errors + more, note)


async def grant_snoop_trial(env, report, lines, label, offset, kind):
    """Two ADDs on a missing line and a snoop offset cycles after the home node sends the
    GRANT, so it meets the fill and the first issues."""
    addr = lines.take()
    report.own(label, addr)
    line = line_of(addr)
    image = env.home.memory.line(line).copy()
    env.home.snoop_next_grant[line] = (kind, offset)
    trial = Trial(env, label)
    trial.request(0, 1, D.OP_ADD, D.SIZE_64, addr, 3)
    trial.request(1, 2, D.OP_ADD, D.SIZE_64, addr, 4)
    await trial.settle()
    errors = trial.timing_errors() + serial_errors(image, trial.requests())
    granted = [cycle for cycle, granted_line in env.home.grant_log if granted_line == line]
    if not granted:
        report.case(label, errors + ["the line was never granted"])
        return
    sent = granted[0] + offset
    more, note = prefix_errors(trial, image, trial.requests(), sent,
                               trial.snoop_answer(line, sent))
    report.case(label, errors + more, note)


@cocotb.test()
async def test_snoop_offsets_around_request(dut):
    """A snoop of a held line from 3 cycles before to 15 cycles after a request to it
    arrives, for one ADD, one CAS and a chain of four, and a snoop 0 to 15 cycles after the
    GRANT of a missing line with two ADDs queued. The snoop data must be the line after a
    prefix of the serial order, and every response must match that order."""
    env = await start(dut, 207)
    report = Report(env, "snoop offsets")
    lines = Lines(range(0, 64), first_tag=20)
    serial = 0
    for name, offsets, ops in SNOOP_SHAPES:
        for offset in SNOOP_OFFSETS:
            kind = KINDS[serial % 2]
            serial += 1
            label = f"{name}, snoop at {offset:+d}"
            await report.guard(label, snoop_trial(env, report, lines, label, offset, kind,
                                                  offsets, ops))
    for offset in GRANT_SNOOP_OFFSETS:
        kind = KINDS[serial % 2]
        serial += 1
        label = f"miss with two ADDs, snoop at {offset:+d} from the GRANT"
        await report.guard(label, grant_snoop_trial(env, report, lines, label, offset, kind))

    # the generator aims at lines with queued work
    label = "snoop generator on two hot lines"
    hot = [lines.take(), lines.take()]
    report.own(label, *hot)
    for addr in hot:
        env.counter(addr)
    env.home.snoop_rate = 0.05
    rng = random.Random(207)
    for rid in range(1, 9):
        requester = env.requester(rid)
        for _ in range(8):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(hot), rng.randrange(1, 1000))
    await report.guard(label, env.drain())
    env.home.snoop_rate = 0.0
    report.case(label, [] if "snoop_between_read_and_write" in env.coverage.corners else
                ["no snoop was sent while an accepted atomic on its line was unanswered"])
    await report.finish()
    report.close()


# SET PRESSURE AND MISS BURSTS

HOT_SET = 60
HOT_LINES = 5
HOT_OPS = 10
AIMED_MISSES = 10


async def burst_trial(env, report, label, addresses, residents=()):
    """One ADD to each address in consecutive cycles. Each new line must be acquired
    once, and every line must see its requests in arrival order."""
    for addr in residents:
        await warm(env, addr)
    images = {}
    for addr in addresses:
        images.setdefault(line_of(addr), env.home.memory.line(line_of(addr)).copy())
        report.own(label, addr)
    trial = Trial(env, label)
    for offset, addr in enumerate(addresses):
        trial.request(offset, 1 + offset, D.OP_ADD, D.SIZE_64, addr, 1 + offset)
    await trial.settle()
    errors = trial.timing_errors()
    resident_lines = {line_of(addr) for addr in residents}
    for line, image in images.items():
        requests = [r for r in trial.requests() if r.line == line]
        errors += serial_errors(image, requests)
        acquires = trial.acquires(line << 6)
        if line not in resident_lines and acquires != 1:
            errors.append(f"line {line:#x} acquired {acquires} times")
    report.case(label, errors)


async def hot_set_case(env, report, label):
    """Five hot lines in one set, so chains yield to each other, and misses to new lines of
    the set aimed at each WRITEBACK and each new ACQUIRE_UNIQUE of a hot line."""
    hot = [line_addr(HOT_SET, tag) for tag in range(1, HOT_LINES + 1)]
    hot_lines = {line_of(addr) for addr in hot}
    report.own(label, *hot)
    for addr in hot:
        env.counter(addr)
    aimed = []
    newcomers = iter(line_addr(HOT_SET, tag) for tag in range(10, 10 + 2 * AIMED_MISSES))

    def aim(cycle, line):
        if line not in hot_lines or len(aimed) >= AIMED_MISSES:
            return
        offset = len(aimed) % 7
        addr = next(newcomers)
        report.own(label, addr)
        env.counter(addr)
        rid = 40 + len(aimed)
        aimed.append((cycle, offset, rid))
        env.at(cycle + offset, lambda: env.requester(
            rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK).push(D.OP_ADD, D.SIZE_64, addr, rid))

    env.home.writeback_hooks.append(aim)
    env.home.acquire_hooks.append(aim)
    rng = random.Random(HOT_SET)
    requesters = [env.requester(rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
                  for rid in range(1, 9)]
    for requester in requesters:
        for _ in range(HOT_OPS):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(hot), rng.randrange(1, 1000))
    start_writebacks = len(env.home.writeback_log)
    await env.drain()
    env.home.writeback_hooks.remove(aim)
    env.home.acquire_hooks.remove(aim)
    yields = sum(1 for entry in env.home.writeback_log[start_writebacks:]
                 if entry[1] in hot_lines)
    errors = []
    if yields < 2:
        errors.append(f"only {yields} WRITEBACK of a hot line, so the set never yielded")
    if len(aimed) < AIMED_MISSES:
        errors.append(f"only {len(aimed)} misses aimed")
    report.case(label, errors, f"{yields} hot-line WRITEBACKs, {len(aimed)} misses aimed")


@cocotb.test()
async def test_set_pressure_and_miss_bursts(dut):
    """Misses in consecutive cycles to distinct sets and to one set, with repeats and with
    hits on the set's residents between them, and five hot lines in one set with new misses
    aimed at the cycles after each yield."""
    env = await start(dut, 208)
    report = Report(env, "set pressure")
    label = "6 misses to distinct sets"
    await report.guard(label, burst_trial(env, report, label,
                                          [line_addr(40 + index, 1) for index in range(6)]))
    label = "20 misses to distinct sets"
    await report.guard(label, burst_trial(env, report, label,
                                          [line_addr(index, 2) for index in range(20)]))
    label = "6 misses to one full set"
    residents = [line_addr(50, tag) for tag in range(1, 5)]
    await report.guard(label, burst_trial(env, report, label,
                                          [line_addr(50, tag) for tag in range(5, 11)],
                                          residents))
    label = "8 misses to one set with repeated lines"
    pattern = [1, 2, 1, 3, 2, 4, 1, 5]
    await report.guard(label, burst_trial(env, report, label,
                                          [line_addr(51, tag) for tag in pattern]))
    label = "misses and hits alternating in one full set"
    residents = [line_addr(52, tag) for tag in range(1, 5)]
    mixed = []
    for index in range(5):
        mixed.append(line_addr(52, 5 + index))
        if index < 4:
            mixed.append(residents[index])
    await report.guard(label, burst_trial(env, report, label, mixed, residents))
    label = "five hot lines in one set"
    await report.guard(label, hot_set_case(env, report, label))
    await report.finish()
    report.close()


# CHAIN END AND A NEW REQUEST

CHAIN_VARIANTS = [
    # name, missing line, chain ops, new request, offsets from the last response
    ("chain of 3 ADDs, ADD", False, [(D.OP_ADD, D.SIZE_64, 0, 1)] * 3,
     (D.OP_ADD, D.SIZE_64, 0, 9), range(-14, 5)),
    ("chain of 1 ADD, ADD", False, [(D.OP_ADD, D.SIZE_64, 0, 1)],
     (D.OP_ADD, D.SIZE_64, 0, 9), range(-4, 5)),
    ("chain of 5, CAS on the result", False,
     [(D.OP_ADD, D.SIZE_64, 0, 1), (D.OP_ADD, D.SIZE_64, 0, 2), (D.OP_SWAP, D.SIZE_64, 0, 7),
      (D.OP_ADD, D.SIZE_64, 0, 3), (D.OP_ADD, D.SIZE_64, 0, 4)],
     (D.OP_CAS, D.SIZE_64, 0, CURRENT), range(-4, 5)),
    ("chain of 3 ADDs, ADD on another granule", False, [(D.OP_ADD, D.SIZE_64, 0, 1)] * 3,
     (D.OP_ADD, D.SIZE_64, 40, 9), range(-4, 5)),
    ("chain of 3 ADDs on a missing line, ADD", True, [(D.OP_ADD, D.SIZE_64, 0, 1)] * 3,
     (D.OP_ADD, D.SIZE_64, 0, 9), range(-4, 5)),
]


async def chain_trial(env, report, lines, label, miss, chain, newcomer, at):
    """A chain in consecutive cycles and, at cycle at (None for none), a request from
    another requester to the same line. Returns the trial and the last chain response."""
    addr = lines.take()
    report.own(label, addr)
    if not miss:
        await warm(env, addr)
    image = env.home.memory.line(line_of(addr)).copy()
    ops = chain + ([newcomer] if at is not None else [])
    operands = resolve(image, addr, ops)
    trial = Trial(env, label)
    for index, (op, operand) in enumerate(zip(ops, operands)):
        opc, size, where, _ = op
        offset = index if index < len(chain) else at
        trial.request(offset, 1 + index, opc, size, addr + where, operand)
    await trial.settle()
    errors = trial.timing_errors() + placement_errors(trial, addr, miss)
    errors += serial_errors(image, trial.requests())
    last = max(r.final[0] for r in trial.requests()[:len(chain)])
    return trial, last, errors


async def chain_variant(env, report, lines, name, miss, chain, newcomer, gaps):
    calibration, last, errors = await chain_trial(env, report, lines, f"{name}, calibration",
                                                  miss, chain, newcomer, None)
    report.case(f"{name}, calibration", errors, f"last response at {last - calibration.base:+d}")
    end = last - calibration.base
    reached = set()
    for gap in gaps:
        at = end + gap
        if at < len(chain):
            continue
        label = f"{name}, new request at {gap:+d} from the end"
        trial, last, errors = await chain_trial(env, report, lines, label, miss, chain,
                                                newcomer, at)
        actual = arrival(trial.requests()[-1]) - last
        reached.add(actual)
        report.case(label, errors, f"arrived {actual:+d} from the last chain response")
    missing = sorted(set(range(-4, 5)) - reached)
    report.case(f"{name}, offsets reached", [f"no trial arrived at {missing} from the last "
                                             f"chain response"] if missing else [])


@cocotb.test()
async def test_chain_end_meets_new_request(dut):
    """A chain whose last request completes while a new request to its line arrives, 4
    cycles before to 4 cycles after the last response, and further back for one chain. The
    new request must take effect after the whole chain."""
    env = await start(dut, 209)
    report = Report(env, "chain end")
    lines = Lines(range(0, 64), first_tag=30)
    for name, miss, chain, newcomer, gaps in CHAIN_VARIANTS:
        await report.guard(name, chain_variant(env, report, lines, name, miss, chain, newcomer,
                                               gaps))
    await report.finish()
    report.close()
