import pathlib
import re

from tb.defs import D
from tb.flits import HGNT
from tb.links import TestFailure
from tb.model import line_of
from tb.requester import RawRequester, Request
from tb.scenarios import line_addr
from tb import spec

CASE_DIR = pathlib.Path(__file__).resolve().parents[1] / "cases"

HOME_LATENCY = 40
SHORT_TIMEOUT = 150                  # above HOME_LATENCY, far below a held grant
AGENT_RID = 127                      # label of the other agent in the serial replay
AGENT_ADDEND = 0x1000
FILLER_TAG = 200
POISON_BANK = 7                      # granule used to quarantine fillers, never by the case
POISON_MASK = 0b11
WORD = 0                             # byte offset of the case word inside each line

OPCODES = {"ADD": D.OP_ADD, "LOAD": D.OP_LOAD}
SNOOPS = {"CLEAN_INV": D.SNP_CLEAN_INV, "INV_RET_DIRTY": D.SNP_INV_RET_DIRTY}
STATUSES = {"OK": D.ST_OK, "RETRY": D.ST_RETRY, "PROTOCOL_ERROR": D.ST_PROT_ERR,
            "CMP_FAIL": D.ST_CMP_FAIL, "POISONED": D.ST_POISONED}

_PAIR = re.compile(r"(\w+)=(\S+)")


# CASE FILES

class Step:
    __slots__ = ("number", "text", "cycle", "words", "fields")

    def __init__(self, number, text):
        self.number = number
        self.text = text
        body = text
        self.cycle = None
        match = re.match(r"cycle=(\S+)\s+(.*)$", body)
        if match:
            self.cycle = match.group(1)
            body = match.group(2)
        elif body.startswith("step "):
            body = body[len("step "):]
        self.words = [w for w in body.split() if "=" not in w]
        self.fields = {}
        for key, value in _PAIR.findall(body):
            self.fields.setdefault(key, value)

    def __repr__(self):
        return f"line {self.number}: {self.text}"


class Case:
    def __init__(self, name):
        self.name = name
        self.path = CASE_DIR / f"model_{name}.txt"
        if not self.path.is_file():
            raise TestFailure(f"case file {self.path.name} is missing")
        self.ways = 4
        self.short_timeout = False
        self.sweep = None
        self.pre = []                # steps before a sweep line
        self.body = []               # steps of one sweep iteration, or every step
        self.expects = []
        target = self.body
        for number, raw in enumerate(self.path.read_text().splitlines(), 1):
            text = raw.strip()
            if not text:
                continue
            step = Step(number, text)
            if text.startswith("setup "):
                if "ways" in step.fields:
                    self.ways = int(step.fields["ways"])
                if step.fields.get("miss_timeout") == "short":
                    self.short_timeout = True
                unknown = set(step.fields) - {"ways", "miss_timeout"}
                if unknown:
                    raise TestFailure(f"{self.path.name} {step!r}: unknown setup {unknown}")
            elif text.startswith("sweep "):
                match = re.fullmatch(r"sweep (\w+)=(-?\d+)\.\.(-?\d+)", text)
                if not match:
                    raise TestFailure(f"{self.path.name} {step!r}: unparsed sweep")
                self.sweep = (match.group(1), range(int(match.group(2)), int(match.group(3)) + 1))
                self.pre = self.body
                self.body = target = []
            elif text.startswith("expect "):
                self.expects.append(step)
            else:
                target.append(step)


# TESTBENCH PIECES

class CaseRequester(RawRequester):
    """Raw requester that keeps every response and follows the requester rule that a
    PROTOCOL_ERROR for a sequence with a final response is a late copy, to be ignored."""

    def __init__(self, env, rid, seed):
        super().__init__(env, rid, seed)
        self.late_errors = []

    def on_response(self, cycle, seq, status, value):
        for request in reversed(self.all):
            if request.seq == seq and request.deliveries:
                break
        else:
            raise TestFailure(f"rid {self.rid}: response seq {seq} for no request sent")
        if request.final is not None and status == D.ST_PROT_ERR:
            request.responses.append((cycle, status, value))
            self.count_response(request, cycle, status)
            self.late_errors.append((cycle, request))
            return
        super().on_response(cycle, seq, status, value)


class Replay:
    """Drives a case through the environment, with the home-node and mesh holds that the
    case files name, and logs what crosses the home-node ports."""

    def __init__(self, env, case, set_index):
        self.env = env
        self.case = case
        self.set_index = set_index
        self.lines = {}
        self.requests = {}                      # (rid, seq) -> latest Request
        self.seq_base = {}                      # rid -> added to every seq of the case
        self.seq_span = {}
        self.hreq_log = []                      # (cycle, fields) as the home took them
        self.hgnt_log = []                      # (cycle, fields) as driven into the unit
        self.held_grants = {}                   # line -> flits held back
        self.hreq_hold = None                   # line whose WRITEBACK starts an m_hreq hold
        self.hreq_stash = []
        self.held_snoops = {}                   # line -> snoop flits
        self.wb_ack_hold = set()                # lines whose WB_ACK the home keeps back
        self.held_wb_acks = {}                  # line -> home.wb_waiting entries
        self.wb_ack_windows = {}                # line -> (WRITEBACK cycle, release cycle)
        self.mesh_held = []
        self.hold_cycles = 0
        self.hold_started = {}
        self.variable = {}
        self.pause_before = {}                  # step words -> cycles to run before it
        for step in case.pre + case.body:
            if "rid" in step.fields and "seq" in step.fields:
                rid = int(step.fields["rid"])
                self.seq_span[rid] = max(self.seq_span.get(rid, 0), int(step.fields["seq"]) + 1)
        self._wrap()

    # HOOKS INTO THE ENVIRONMENT
    def _wrap(self):
        home = self.env.home
        on_hreq = home.on_hreq
        grant = home.grant
        drive = self.env.s_hgnt.drive

        def hreq(cycle, fields):
            if (self.hreq_hold is not None and not self.hreq_stash
                    and fields["type"] == D.HREQ_WRITEBACK and fields["line"] == self.hreq_hold):
                self.hreq_stash.append(fields)
                return
            if self.hreq_stash:
                self.hreq_stash.append(fields)
                return
            self.hreq_log.append((cycle, fields))
            on_hreq(cycle, fields)
            if (fields["type"] == D.HREQ_WRITEBACK and fields["beat"] == 1
                    and fields["line"] in self.wb_ack_hold):
                self._keep_wb_ack(cycle, fields["line"], fields["tag"])

        def grant_held(cycle, line, tag):
            grant(cycle, line, tag)
            if line in self.held_grants:
                kept = [item for item in home.out if item[1] == line]
                home.out = type(home.out)(item for item in home.out if item[1] != line)
                self.held_grants[line].extend(kept)

        def drive_logged(cycle, flit):
            outcome = drive(cycle, flit)
            if flit is not None:
                self.hgnt_log.append((cycle, HGNT.unpack(flit)))
            return outcome

        home.on_hreq = hreq
        home.grant = grant_held
        self.env.s_hgnt.drive = drive_logged

    def _keep_wb_ack(self, cycle, line, tag):
        kept = [entry for entry in self.env.home.wb_waiting if entry[:2] == (line, tag)]
        for entry in kept:
            self.env.home.wb_waiting.remove(entry)
        self.held_wb_acks.setdefault(line, []).extend(kept)
        self.wb_ack_windows[line] = (cycle, None)
        self._hold_begin(("wb_ack", line))

    def requester(self, rid):
        requester = self.env.requesters.get(rid)
        if requester is None:
            requester = CaseRequester(self.env, rid, self.env.seed * 1000 + rid)
            self.env.requesters[rid] = requester
            self.env.order = sorted(self.env.requesters)
        return requester

    def addr(self, name):
        if name not in self.lines:
            raise TestFailure(f"line {name} is not placed")
        return self.lines[name]

    def place(self, iteration):
        """Fresh lines A and B in the case set for each sweep iteration."""
        self.lines = {"A": line_addr(self.set_index, 1 + 2 * iteration, WORD),
                      "B": line_addr(self.set_index, 2 + 2 * iteration, WORD)}
        for rid, span in self.seq_span.items():
            self.seq_base[rid] = span * iteration

    def line(self, name):
        return line_of(self.addr(name))

    # SETUP
    async def setup(self, filler_rid=120):
        env = self.env
        if self.case.short_timeout:
            await env.apb_write(spec.REG["MISS_TIMEOUT"], SHORT_TIMEOUT)
        if self.case.ways < D.NUM_WAY:
            await self.quarantine(D.NUM_WAY - self.case.ways, filler_rid)

    async def quarantine(self, count, rid):
        """Leave fewer usable ways in the case set. Filler lines are made dirty with an ADD,
        a double-bit error is injected in one granule of every way of the set, and a LOAD
        of that granule poisons each filler, which the unit then quarantines."""
        env = self.env
        raw = self.requester(rid)
        fillers = [line_addr(self.set_index, FILLER_TAG + index, 8 * POISON_BANK)
                   for index in range(count)]
        seq = 0
        # Dirty fillers, because the home node keeps its own copy of a clean line
        # returned with poison, and the serial replay then expects a poison bit that
        # the home image does not show.
        for addr in fillers:
            request = raw.send(seq, seq, D.OP_ADD, D.SIZE_64, addr - 8 * POISON_BANK, 1)
            seq += 1
            await env.run(until=lambda r=request: r.final is not None, max_cycles=4000,
                          what="filler ADD")
        env.tolerance.cache_dbe_sets.add((self.set_index, POISON_BANK))
        for way in range(D.NUM_WAY):
            env.inject("cache_data", POISON_BANK, spec.cache_row(self.set_index, way),
                       POISON_MASK)
        await env.run(cycles=D.NUM_WAY + 2)
        for addr in fillers:
            request = raw.send(seq, seq, D.OP_LOAD, D.SIZE_64, addr)
            seq += 1
            await env.run(until=lambda r=request: r.final is not None, max_cycles=4000,
                          what="poisoned filler LOAD")
            if request.final[1] != D.ST_POISONED:
                raise TestFailure(f"setup: LOAD of {addr:#x} after a double-bit error in "
                                  f"its granule answered {request.final[1]}, POISONED "
                                  f"expected")
        raw.send_ack(seq)
        for _ in range(200):
            quarantined = await env.read_reg("QUARANTINE_COUNT")
            if quarantined >= count:
                break
            await env.run(cycles=10)
        else:
            raise TestFailure(f"setup: QUARANTINE_COUNT is {quarantined}, {count} ways "
                              f"expected after poisoning the fillers")
        if quarantined != count:
            raise TestFailure(f"setup: QUARANTINE_COUNT is {quarantined}, {count} expected")

    # STEPS
    def seq(self, rid, seq):
        return (seq + self.seq_base.get(rid, 0)) % (1 << D.SEQ_W)

    def send(self, step):
        rid = int(step.fields["rid"])
        seq = self.seq(rid, int(step.fields["seq"]))
        raw = self.requester(rid)
        if step.words[0] == "req":
            ack = self.seq(rid, int(step.fields["ack"]))
            opc = OPCODES[step.fields["op"]]
            operand = 1 if opc == D.OP_ADD else 0
            request = raw.send(seq, ack, opc, D.SIZE_64, self.addr(step.fields["line"]), operand)
            self.requests[(rid, seq)] = request
            return request
        request = self.requests.get((rid, seq))
        if request is None:
            raise TestFailure(f"{step!r}: resend of a sequence never sent")
        raw.resend(request)
        return request

    def snoop(self, step):
        line = self.line(step.fields["line"])
        kind = SNOOPS[step.fields["type"]]
        if not self.env.home.snoop(self.env.cycle, line, kind):
            raise TestFailure(f"{step!r}: the home node does not record the unit as owner, "
                              f"or a snoop of the line is already out")

    def request_of(self, step):
        rid = int(step.fields["rid"])
        seq = self.seq(rid, int(step.fields["seq"]))
        request = self.requests.get((rid, seq))
        if request is None:
            raise TestFailure(f"{step!r}: no such request")
        return request

    def agent_write(self, name):
        """The other agent adds to the case word while it owns the line. The write goes into
        the serial replay as an execution placed after every request accepted so far."""
        env = self.env
        addr = self.addr(name)
        line = line_of(addr)
        if line in env.home.owned or line in env.home.snoop_line:
            raise TestFailure(f"agent write to line {line:#x} while the unit still owns it")
        image = env.home.memory.line(line)
        old = image.read(addr % 64, 8)
        image.write(addr % 64, 8, (old + AGENT_ADDEND) % (1 << 64))
        request = Request(AGENT_RID, 0, D.OP_ADD, D.SIZE_64, addr, AGENT_ADDEND, 0)
        request.deliveries.append((env.arrivals + 0.5, env.cycle - 1))
        request.final = (env.cycle, D.ST_OK, old)
        env.finals.append(request)

    def release_grant(self, line):
        flits = self.held_grants.pop(line, [])
        self.env.home.out.extend(flits)
        self._hold_end(("grant", line))
        return bool(flits)

    def _hold_begin(self, key):
        self.hold_started[key] = self.env.cycle

    def _hold_end(self, key):
        started = self.hold_started.pop(key, None)
        if started is not None:
            self.hold_cycles = max(self.hold_cycles, self.env.cycle - started)

    async def wait(self, until, what, max_cycles=6000):
        await self.env.run(until=until, max_cycles=max_cycles, what=what)

    async def run_step(self, step):
        env = self.env
        fields = step.fields
        words = step.words
        pause = self.pause_before.get(" ".join(words[:2]))
        if pause:
            await env.run(cycles=pause)
        if words[:1] in (["req"], ["resend"]):
            self.send(step)
        elif words[:1] == ["snoop"]:
            self.snoop(step)
        elif words[:1] == ["after"]:
            pass                                # the home node's default behaviour
        elif words[:2] == ["hold", "grant"]:
            line = self.line(fields["line"])
            self.held_grants.setdefault(line, [])
            self._hold_begin(("grant", line))
        elif words[:2] == ["release", "grant"]:
            line = self.line(fields["line"])
            if not self.held_grants.get(line):
                await self.wait(lambda: self.held_grants.get(line), "held grant to exist")
            self.release_grant(line)
        elif words[:3] == ["home", "hold", "m_hreq"]:
            self.hreq_hold = self.line(fields["writeback"])
            self._hold_begin("m_hreq")
        elif words[:3] == ["home", "release", "m_hreq"]:
            stash, self.hreq_stash, self.hreq_hold = self.hreq_stash, [], None
            if not stash:
                raise TestFailure(f"{step!r}: no WRITEBACK was held on m_hreq")
            for item in stash:
                env.home.on_hreq(env.cycle, item)
            self._hold_end("m_hreq")
        elif words[:3] == ["home", "hold", "wb_ack"]:
            self.wb_ack_hold.add(self.line(fields["line"]))
        elif words[:3] == ["home", "release", "wb_ack"]:
            line = self.line(fields["line"])
            self.wb_ack_hold.discard(line)
            kept = self.held_wb_acks.pop(line, [])
            if not kept:
                raise TestFailure(f"{step!r}: no WB_ACK of the line was held")
            # Restart the home node's WB_ACK delay from the release.
            for entry in kept:
                env.home.wb_waiting.append(entry[:3] + (env.cycle,))
            self.wb_ack_windows[line] = (self.wb_ack_windows[line][0], env.cycle)
            self._hold_end(("wb_ack", line))
        elif words[:3] == ["home", "hold", "s_snp"]:
            line = self.line(fields["line"])
            held = [flit for flit in env.home.snoop_out
                    if (flit >> D.SNP_LINE_LSB) & ((1 << D.LINE_W) - 1) == line]
            if not held:
                raise TestFailure(f"{step!r}: no snoop of the line waits to be sent")
            for flit in held:
                env.home.snoop_out.remove(flit)
            self.held_snoops[line] = held
            self._hold_begin("s_snp")
        elif words[:3] == ["home", "release", "s_snp"]:
            line = self.line(fields["line"])
            env.home.snoop_out.extend(self.held_snoops.pop(line))
            self._hold_end("s_snp")
        elif words[:3] == ["mesh", "hold", "resend"]:
            self.mesh_held.append(self.request_of(step))
        elif words[:3] == ["mesh", "release", "resend"]:
            request = self.request_of(step)
            if request not in self.mesh_held:
                raise TestFailure(f"{step!r}: the mesh holds no copy of it")
            self.mesh_held.remove(request)
            after = re.search(r"after the flit of rid=(\d+) seq=(\d+)", step.text)
            if after:
                later = self.requests.get((int(after.group(1)),
                                           self.seq(int(after.group(1)), int(after.group(2)))))
                if later is None or not (later.sends or any(
                        item[0] is later for item in self.requester(later.rid).send_queue)):
                    raise TestFailure(f"{step!r}: the later flit was never sent")
            self.requester(request.rid).resend(request)
        elif words[:2] == ["agent", "acquire"]:
            # With a WRITEBACK held on m_hreq the agent asks once it waits at the home.
            if self.hreq_hold is not None:
                await self.wait(lambda: self.hreq_stash, "WRITEBACK held at the home node")
            self.line(fields["line"])
        elif words[:2] == ["agent", "write"]:
            self.agent_write(fields["line"])
        elif words[:2] == ["agent", "release"]:
            pass                                # the home image is the agent's copy
        elif words[:3] == ["wait", "until", "response"]:
            request = self.request_of(step)
            wanted = STATUSES.get(fields.get("status", ""), None)

            def answered():
                if wanted is None:
                    return request.final is not None
                return any(status == wanted for _, status, _ in request.responses)

            await self.wait(answered, step.text)
        elif words[:4] == ["wait", "until", "home", "has"]:
            line = self.line(fields["writeback"])
            await self.wait(lambda: any(f["type"] == D.HREQ_WRITEBACK and f["line"] == line
                                        for _, f in self.hreq_log), step.text)
        elif words[:4] == ["wait", "until", "snoop", "response"]:
            line = self.line(fields["line"])
            await self.wait(lambda: any(entry[1] == line for entry in env.home.snoop_log),
                            step.text)
        elif words[:1] == ["wait"] and "cycles" in fields:
            await env.run(cycles=int(fields["cycles"]))
        else:
            raise TestFailure(f"{self.case.path.name} {step!r}: step not understood")

    async def run_steps(self, steps, timing=None):
        """Run steps in order. A run of cycle= steps is placed on consecutive cycles from a
        common start, with timing(step) giving each one's offset where the test overrides it."""
        index = 0
        while index < len(steps):
            if steps[index].cycle is None:
                await self.run_step(steps[index])
                index += 1
                continue
            group = []
            while index < len(steps) and steps[index].cycle is not None:
                group.append(steps[index])
                index += 1
            offsets = [self.offset(step, timing) for step in group]
            start = self.env.cycle + 4 - min(0, min(offsets))
            for step, offset in zip(group, offsets):
                self.env.at(start + offset, lambda s=step: self._now(s))
            await self.env.run(cycles=start + max(offsets) + 1 - self.env.cycle)

    def offset(self, step, timing):
        if timing is not None:
            value = timing(step)
            if value is not None:
                return value
        text = step.cycle
        if text in self.variable:
            return self.variable[text]
        return int(text)

    def _now(self, step):
        if step.words and step.words[0] == "snoop":
            self.snoop(step)
        else:
            self.send(step)

    async def run_case(self, timing=None, sweep=None, after_iteration=None):
        """The case, once, or once per sweep value on fresh lines of the same set."""
        name, values = (self.case.sweep if sweep is None else sweep) or (None, [None])
        for iteration, value in enumerate(values):
            self.place(iteration)
            if name is not None:
                self.variable = {name: value}
            await self.run_steps(self.case.pre + self.case.body, timing)
            await self.env.drain()
            if after_iteration is not None:
                await after_iteration(iteration, value)

    # LOGS
    def writebacks(self, line):
        return [(cycle, f) for cycle, f in self.hreq_log
                if f["type"] == D.HREQ_WRITEBACK and f["line"] == line and f["beat"] == 0]

    def acquires(self, line):
        return [cycle for cycle, f in self.hreq_log
                if f["type"] == D.HREQ_ACQUIRE and f["line"] == line]

    def writeback_image(self, line):
        """The line as carried by its first WRITEBACK, or None."""
        beats = {}
        for _, f in self.hreq_log:
            if f["type"] == D.HREQ_WRITEBACK and f["line"] == line and f["beat"] not in beats:
                beats[f["beat"]] = (f["data"], f["poison"])
        if len(beats) < 2:
            return None
        image = self.env.home.memory.line(line).copy()
        for beat, (data, poison) in beats.items():
            image.set_beat(beat, data, poison)
        return image

    def snoop_answers(self, line):
        return [entry for entry in self.env.home.snoop_log if entry[1] == line]


# CHECKS

def executed_adds(env, addr):
    return [r for r in env.finals
            if r.opc == D.OP_ADD and r.addr == addr and r.final[1] == D.ST_OK]


async def common_checks(env, replay, protocol_errors=0):
    """Register checks that hold in every case: no home-channel error, exactly one capture
    per executed request, and the expected count of PROTOCOL_ERROR responses."""
    errors = []
    log = await env.read_reg("HOME_ERR_LOG")
    if log & 1:
        errors.append(f"HOME_ERR_LOG {log:#x}: a home-channel error or unexpected message")
    executed = sum(1 for r in env.finals if r.rid != AGENT_RID)
    completions = await env.read_reg("COMPLETION_COUNT")
    if completions != executed:
        errors.append(f"COMPLETION_COUNT {completions}, {executed} requests executed "
                      f"(a duplicate execution or a lost capture)")
    count = await env.read_reg("PROT_ERR_COUNT")
    if count != protocol_errors:
        errors.append(f"PROT_ERR_COUNT {count}, {protocol_errors} expected")
    if errors:
        raise TestFailure("; ".join(errors))


def response_bound(replay):
    """The specification's bound, with L stretched by the longest home-node hold."""
    return spec.response_bound(HOME_LATENCY + replay.hold_cycles, 1)


def check_memory_expects(env, replay, iteration_lines):
    """'expect memory line=X adds=N [agent_writes=M]' per iteration."""
    for step in replay.case.expects:
        match = re.fullmatch(r"expect memory line=(\w) adds=(\d+)(?: agent_writes=(\d+))?",
                             step.text)
        if not match:
            continue
        for lines in iteration_lines:
            addr = lines[match.group(1)]
            adds = [r for r in executed_adds(env, addr) if r.rid != AGENT_RID]
            agents = [r for r in executed_adds(env, addr) if r.rid == AGENT_RID]
            if len(adds) != int(match.group(2)):
                raise TestFailure(f"{step!r} at {addr:#x}: {len(adds)} ADDs executed")
            if len(agents) != int(match.group(3) or 0):
                raise TestFailure(f"{step!r} at {addr:#x}: {len(agents)} agent writes")
            env.counter(addr)


def claim(replay, handled):
    """Every expect line of the case must be checked by the test."""
    for step in replay.case.expects:
        if step.text.startswith("expect memory "):
            continue
        if not any(re.search(pattern, step.text) for pattern in handled):
            raise TestFailure(f"{replay.case.path.name} {step!r}: no check written for it")
