from tb.defs import D
from tb.flits import HGNT
from tb.links import TestFailure
from tb.model import LineImage, execute_memory_op, line_of, status_name
from tb import spec

CURRENT = "current"                      # compare value is the word as serial order leaves it
LINE = D.LINE_BYTES


def require(condition, message):
    if not condition:
        raise TestFailure(message)


# CASE VERDICTS

class Verdicts:
    """One row per case. A wrong value fails its case and the test goes on, so one run
    shows every offset that fails. A failure of the environment's own checks stops the
    test and is raised again with the name of the case."""

    def __init__(self, env, title):
        self.env = env
        self.title = title
        self.rows = []

    def case(self, label, errors, note=""):
        self.rows.append((label, list(errors), note))

    async def guard(self, label, step):
        try:
            return await step
        except TestFailure as failure:
            self.print()
            raise TestFailure(f"{self.title}, case {label}: {failure}") from None

    def print(self):
        failed = [row for row in self.rows if row[1]]
        for label, errors, note in self.rows:
            verdict = f"FAIL {errors[0]}" if errors else "pass"
            if note:
                verdict += f" ({note})"
            self.env.log.info("RACE %s | %s | %s", self.title, label, verdict)
            for error in errors[1:4]:
                self.env.log.info("RACE %s | %s |   %s", self.title, label, error)
        text = f"RACE {self.title}: {len(self.rows)} cases, {len(failed)} failed"
        if failed:
            names = [row[0] for row in failed]
            more = f" and {len(names) - 6} more" if len(names) > 6 else ""
            text += " (" + "; ".join(names[:6]) + more + ")"
        self.env.log.info("%s", text)
        print(text, flush=True)
        return failed

    def close(self):
        failed = self.print()
        if failed:
            label, errors, _ = failed[0]
            raise TestFailure(f"{self.title}: {len(failed)} of {len(self.rows)} cases failed, "
                              f"first {label}: {errors[0]}")


# SERIAL ORDER OF ONE TRIAL

class Probe:
    def __init__(self, opc, size, addr, opnd):
        self.opc = opc
        self.size = size
        self.addr = addr
        self.opnd = opnd
        self.nbytes = 16 if opc == D.OP_CAS128 else spec.SIZE_BYTES[size]


def resolve(images, plan):
    """Operands of plan (opcode, size, address, operand) in serial order, with each
    CURRENT compare value filled in from the images, so a CAS or CAS128 passes only where
    it executes in that order."""
    scratch = {line: image.copy() for line, image in images.items()}
    operands = []
    for index, (opc, size, addr, operand) in enumerate(plan):
        image = scratch[line_of(addr)]
        if operand == CURRENT:
            wide = opc == D.OP_CAS128
            current = image.read(addr % LINE, 16 if wide else spec.SIZE_BYTES[size])
            shift = spec.OPND_B128_LSB if wide else spec.OPND_B_LSB
            operand = current | (0x5A00 + index) << shift
        operands.append(operand)
        execute_memory_op(image, Probe(opc, size, addr, operand))
    return operands


def arrival(request):
    return request.deliveries[0][1] if request.deliveries else float("inf")


def serial_states(image, requests):
    scratch = image.copy()
    states = [scratch.copy()]
    for request in sorted(requests, key=arrival):
        execute_memory_op(scratch, request)
        states.append(scratch.copy())
    return states


def serial_errors(image, requests):
    """Each response against serial execution in arrival order from image."""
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


def seed_line(env, addr, nbytes, value):
    """Every word of a line the unit has not seen yet set to value, in the home image
    and in the initial image of the end checks."""
    for memory in (env.memory, env.initial_memory):
        image = memory.line(line_of(addr))
        for offset in range(0, LINE, nbytes):
            image.write(offset, nbytes, value)


# LINES LEAVING THE UNIT

class Leave:
    __slots__ = ("what", "first", "last", "line", "image", "dirty", "tag", "clean")

    def __init__(self, what, first, last, line, image, dirty, tag=None, clean=None):
        self.what = what
        self.first = first                # cycle of the first flit
        self.last = last                  # cycle of the last flit
        self.line = line
        self.image = image                # None for INV without data
        self.dirty = dirty
        self.tag = tag                    # writeback slot of a WRITEBACK
        self.clean = clean                # home image when answered without data


def leave_errors(leave, image, ordered, accepted=arrival, tolerance=None):
    """A line leaves (snoop answer or WRITEBACK) as it stands after a prefix of its serial
    order, ordered here by the cycle each request was accepted. An operation answered
    before the first flit is in it: it executed while the unit held the line, and the
    line cannot come back before the answer has left, because the home holds a new
    ACQUIRE_UNIQUE until the snoop is answered and the unit waits for the WB_ACK of its
    WRITEBACK (Home-node protocol, Messages and Crossing cases). An operation accepted
    after the last flit is not in it. An answer without data stands for the clean line,
    which is the home image when the answer arrives."""
    states = [image.copy()]
    scratch = image.copy()
    for request in ordered:
        execute_memory_op(scratch, request)
        states.append(scratch.copy())
    low = max((index + 1 for index, request in enumerate(ordered)
               if request.final is not None and request.final[0] < leave.first), default=0)
    high = sum(1 for request in ordered if accepted(request) < leave.last)
    high = max(high, low)
    target = leave.image if leave.image is not None else leave.clean
    found = [count for count in range(low, high + 1)
             if same_image(states[count], target, leave.line, tolerance)]
    if found:
        return [], found[0]
    others = [count for count, state in enumerate(states)
              if same_image(state, target, leave.line, tolerance)]
    shape = "without data" if leave.image is None else "with data"
    return [f"{leave.what} of line {leave.line:#x} {shape} (flits at {leave.first} to "
            f"{leave.last}) holds the line after {others or 'none'} of its {len(ordered)} "
            f"operations, allowed {low} to {high}"], None


def same_image(model, seen, line, tolerance):
    if tolerance is None:
        return model == seen
    for granule in range(8):
        span = slice(8 * granule, 8 * granule + 8)
        model_poison = model.poison >> granule & 1
        seen_poison = seen.poison >> granule & 1
        if seen_poison and not model_poison and tolerance.final_poison_allowed(line, granule):
            continue
        if model_poison != seen_poison:
            return False
        if not model_poison and model.data[span] != seen.data[span]:
            return False
    return True


def beat_image(first, second):
    image = LineImage(bytes(LINE))
    image.set_beat(0, first["data"], first["poison"])
    image.set_beat(1, second["data"], second["poison"])
    return image


# HOME CHANNEL RULES

class HomeChannel:
    """Rules of m_hreq that the home model and the port rules leave out, and a log of
    every line that leaves the unit with the cycles of its first and last flit.

    * At most one ACQUIRE_UNIQUE per line at a time: none while an earlier one is
      unanswered or parked after RETRY, and none for a line the home records as owned
      unless a snoop of it is open (the answer and the new acquire cross on two
      channels).
    * A first ACQUIRE_UNIQUE never takes the tag of a miss buffer whose acquire is
      unanswered or parked.
    * No WRITEBACK of a line while its ACQUIRE_UNIQUE is open.
    """

    def __init__(self, env):
        self.env = env
        self.reset()
        home = env.home
        on_hreq, on_snprsp, drive, home_reset = (home.on_hreq, home.on_snprsp,
                                                 env.s_hgnt.drive, home.reset)

        def seen_hreq(cycle, fields):
            self.hreq(cycle, fields)
            on_hreq(cycle, fields)

        def seen_snprsp(cycle, fields):
            sid = fields["id"]
            snoop = home.snoops.get(sid)
            last = not fields["data_flag"] or fields["beat"] == 1
            if snoop is not None and (not fields["data_flag"] or fields["beat"] == 0):
                self.answer_first[sid] = cycle
            clean = home.memory.line(snoop[0]).copy() if snoop is not None else None
            on_snprsp(cycle, fields)
            if snoop is not None and last:
                _, line, _, image = home.snoop_log[-1]
                first = self.answer_first.pop(sid, cycle)
                dirty = bool(fields["dirty"] or self.answer_dirty.pop(sid, 0))
                self.leaves.append(Leave("snoop answer", first, cycle, line, image, dirty,
                                         clean=clean))
            elif fields["data_flag"]:
                self.answer_dirty[sid] = fields["dirty"]

        def seen_hgnt(cycle, flit):
            if flit is not None:
                self.hgnt(HGNT.unpack(flit))
            return drive(cycle, flit)

        def reset():
            home_reset()
            self.reset()

        home.on_hreq = seen_hreq
        home.on_snprsp = seen_snprsp
        env.s_hgnt.drive = seen_hgnt
        home.reset = reset

    def reset(self):
        self.open_tags = {}               # tag -> line, first acquire not answered
        self.parked = {}                  # tag -> line, after RETRY until the resend
        self.open_lines = {}              # line -> tag
        self.beat0 = {}                   # tag -> (cycle, fields) of WRITEBACK beat 0
        self.answer_first = {}
        self.answer_dirty = {}
        self.leaves = []
        self.acquires = []                # (cycle, line, tag, credit)
        self.wb_acks = []                 # (cycle, tag)

    def fail(self, cycle, message):
        raise TestFailure(f"cycle {cycle}: home channel: {message}")

    def hreq(self, cycle, fields):
        line, tag = fields["line"], fields["tag"]
        home = self.env.home
        if fields["type"] == D.HREQ_ACQUIRE:
            self.acquires.append((cycle, line, tag, fields["credit"]))
            if fields["credit"]:
                self.parked.pop(tag, None)
            else:
                if tag in self.open_tags or tag in self.parked:
                    held = self.open_tags.get(tag, self.parked.get(tag))
                    self.fail(cycle, f"ACQUIRE_UNIQUE tag {tag} line {line:#x} while the "
                                     f"acquire of line {held:#x} with that tag is open")
                if line in self.open_lines or line in self.parked.values():
                    self.fail(cycle, f"second ACQUIRE_UNIQUE of line {line:#x} while one is "
                                     f"open")
                if line in home.owned and line not in home.snoop_line:
                    self.fail(cycle, f"ACQUIRE_UNIQUE of line {line:#x}, which the unit owns "
                                     f"with no snoop open")
            self.open_tags[tag] = line
            self.open_lines[line] = tag
        elif fields["type"] == D.HREQ_WRITEBACK:
            if line in self.open_lines:
                self.fail(cycle, f"WRITEBACK of line {line:#x} while its ACQUIRE_UNIQUE tag "
                                 f"{self.open_lines[line]} is open")
            if fields["beat"] == 0:
                self.beat0[tag] = (cycle, fields)
                return
            first = self.beat0.pop(tag, None)
            if first is None:
                return                    # the home model fails it
            dirty = bool(first[1]["dirty"] or fields["dirty"])
            self.leaves.append(Leave("WRITEBACK", first[0], cycle, line,
                                     beat_image(first[1], fields), dirty, tag))

    def hgnt(self, fields):
        kind, tag = fields["type"], fields["tag"]
        if kind == D.HGNT_GRANT and fields["beat"] == 1 or kind == D.HGNT_RETRY:
            line = self.open_tags.pop(tag, None)
            if line is not None:
                self.open_lines.pop(line, None)
                if kind == D.HGNT_RETRY:
                    self.parked[tag] = line
        elif kind == D.HGNT_WB_ACK:
            self.wb_acks.append((self.env.cycle, tag))

    def of_line(self, line, since=0):
        return [leave for leave in self.leaves if leave.line == line and leave.last >= since]


def replay_leave_errors(env, result, leaves, limit=20):
    """Every line that left the unit during a stream, against the serial order the end
    checks found for it."""
    errors = []
    for leave in leaves:
        order = result.order.get(leave.line, [])
        positions = {id(execution.request): execution.position for execution in order}

        def accepted(request):
            position = positions[id(request)]
            return next(cycle for index, cycle in request.deliveries if index == position)

        found, _ = leave_errors(leave, env.initial_memory.line(leave.line),
                                [execution.request for execution in order], accepted,
                                env.tolerance)
        errors += found
        if len(errors) >= limit:
            break
    return errors
