import bisect
import random

from .defs import D, OPCODE_NAMES, STATUS_NAMES
from . import spec

LINE_BYTES = D.LINE_BYTES
GRANULE_BYTES = D.GRAN_W // 8
MEMORY_OPS = {
    D.OP_ADD, D.OP_AND, D.OP_OR, D.OP_XOR, D.OP_SMIN, D.OP_SMAX, D.OP_UMIN, D.OP_UMAX,
    D.OP_SWAP, D.OP_CAS, D.OP_LOAD, D.OP_FADD, D.OP_CAS128, D.OP_MON_ARM,
}
INTEGER_OPS = [D.OP_ADD, D.OP_AND, D.OP_OR, D.OP_XOR, D.OP_SMIN, D.OP_SMAX, D.OP_UMIN,
               D.OP_UMAX, D.OP_SWAP, D.OP_CAS, D.OP_LOAD]
BARRIER_OPS = {D.OP_BAR_ARRIVE, D.OP_BAR_QUERY}
EXECUTED = {D.ST_OK, D.ST_CMP_FAIL, D.ST_POISONED}
CANONICAL_NAN = {4: 0x7FC00000, 8: 0x7FF8000000000000}


def line_of(addr):
    return addr >> 6


def set_of(addr):
    return (addr >> 6) & (D.NUM_SET - 1)


def op_name(opc):
    return OPCODE_NAMES.get(opc, f"OP{opc}")


def status_name(status):
    return STATUS_NAMES.get(status, f"ST{status}")


# OPERATION SEMANTICS

def _signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def fadd(old, addend, nbytes):
    """IEEE 754 add, round to nearest even, subnormals kept, canonical NaN."""
    import softfloatpy as softfloat  # a missing package fails the FP tests
    softfloat.set_rounding_mode(softfloat.RoundingMode.NEAR_EVEN)
    kind, add = ((softfloat.Float32, softfloat.f32_add) if nbytes == 4
                 else (softfloat.Float64, softfloat.f64_add))
    left = kind.from_bytes(old.to_bytes(nbytes, "big"))
    right = kind.from_bytes(addend.to_bytes(nbytes, "big"))
    result = add(left, right)
    if result.is_nan():
        return CANONICAL_NAN[nbytes]
    return int.from_bytes(result.to_bytes(), "big")


def operand_values(opnd, nbytes):
    mask = (1 << (8 * nbytes)) - 1
    second = spec.OPND_B128_LSB if nbytes == 16 else spec.OPND_B_LSB
    return opnd & mask, (opnd >> second) & mask


def apply_op(opc, nbytes, old, opnd):
    """Return (status, new value or None when memory is unchanged)."""
    bits = 8 * nbytes
    mask = (1 << bits) - 1
    first, second = operand_values(opnd, nbytes)
    if opc == D.OP_ADD:
        return D.ST_OK, (old + first) & mask
    if opc == D.OP_AND:
        return D.ST_OK, old & first
    if opc == D.OP_OR:
        return D.ST_OK, old | first
    if opc == D.OP_XOR:
        return D.ST_OK, old ^ first
    if opc == D.OP_SMIN:
        return D.ST_OK, old if _signed(old, bits) <= _signed(first, bits) else first
    if opc == D.OP_SMAX:
        return D.ST_OK, old if _signed(old, bits) >= _signed(first, bits) else first
    if opc == D.OP_UMIN:
        return D.ST_OK, min(old, first)
    if opc == D.OP_UMAX:
        return D.ST_OK, max(old, first)
    if opc == D.OP_SWAP:
        return D.ST_OK, first
    if opc in (D.OP_CAS, D.OP_CAS128):
        if old == first:
            return D.ST_OK, second
        return D.ST_CMP_FAIL, None
    if opc in (D.OP_LOAD, D.OP_MON_ARM):
        return D.ST_OK, None
    if opc == D.OP_FADD:
        return D.ST_OK, fadd(old, first, nbytes)
    raise ValueError(f"no memory semantics for {op_name(opc)}")


def request_error(opc, size, addr, options):
    """True when the unit must answer PROTOCOL_ERROR for the opcode, size or alignment."""
    if opc not in OPCODE_NAMES or opc in (D.OP_ACK, D.OP_SYNC):
        return True
    if opc == D.OP_FADD and not options.get("ENABLE_FP", 1):
        return True
    if opc == D.OP_CAS128 and not options.get("ENABLE_CAS128", 1):
        return True
    if opc in BARRIER_OPS | {D.OP_MON_ARM} and not options.get("ENABLE_SYNC", 1):
        return True
    if opc in BARRIER_OPS:
        return size != D.SIZE_32 or addr != 0
    allowed = spec.OP_SIZES.get(opc, {D.SIZE_32, D.SIZE_64})
    if size not in allowed:
        return True
    return addr % spec.SIZE_BYTES[size] != 0


# MEMORY IMAGE

class LineImage:
    __slots__ = ("data", "poison")

    def __init__(self, data, poison=0):
        self.data = bytearray(data)
        self.poison = poison

    def copy(self):
        return LineImage(self.data, self.poison)

    def read(self, offset, nbytes):
        return int.from_bytes(self.data[offset:offset + nbytes], "little")

    def write(self, offset, nbytes, value):
        self.data[offset:offset + nbytes] = value.to_bytes(nbytes, "little")

    def granules(self, offset, nbytes):
        first = offset // GRANULE_BYTES
        last = (offset + nbytes - 1) // GRANULE_BYTES
        return range(first, last + 1)

    def poisoned(self, offset, nbytes):
        return any(self.poison >> g & 1 for g in self.granules(offset, nbytes))

    def beat(self, index):
        start = index * (LINE_BYTES // 2)
        data = int.from_bytes(self.data[start:start + LINE_BYTES // 2], "little")
        return data, (self.poison >> (4 * index)) & 0xF

    def set_beat(self, index, data, poison):
        start = index * (LINE_BYTES // 2)
        self.data[start:start + LINE_BYTES // 2] = data.to_bytes(LINE_BYTES // 2, "little")
        self.poison = (self.poison & ~(0xF << (4 * index))) | (poison << (4 * index))

    def __eq__(self, other):
        return self.data == other.data and self.poison == other.poison


class Memory:
    """Line images made on first touch from a seeded generator."""

    def __init__(self, seed=1, fill=None):
        self.seed = seed
        self.fill = fill
        self.lines = {}

    def initial(self, line):
        if self.fill is not None:
            return LineImage(bytes([self.fill]) * LINE_BYTES)
        generator = random.Random(self.seed * 1000003 + line)
        return LineImage(generator.randbytes(LINE_BYTES))

    def line(self, line):
        image = self.lines.get(line)
        if image is None:
            image = self.lines[line] = self.initial(line)
        return image

    def snapshot(self):
        copy = Memory(self.seed, self.fill)
        copy.lines = {line: image.copy() for line, image in self.lines.items()}
        return copy


def execute_memory_op(image, request):
    """Serial execution of one request on a line image, as the unit must do it."""
    nbytes = request.nbytes
    offset = request.addr % LINE_BYTES
    if image.poisoned(offset, nbytes):
        return D.ST_POISONED, spec.POISONED_VALUE
    old = image.read(offset, nbytes)
    status, new = apply_op(request.opc, nbytes, old, request.opnd)
    if new is not None:
        image.write(offset, nbytes, new)
    return status, old


# BARRIERS

class Barriers:
    """Barrier table after the clearing walk, with member counts staged over APB."""

    def __init__(self):
        self.members = [0] * D.NUM_BAR
        self.staged = [None] * D.NUM_BAR
        self.arrivals = [0] * D.NUM_BAR
        self.generation = [0] * D.NUM_BAR
        self.releases = []

    def copy(self):
        other = Barriers()
        other.members = list(self.members)
        other.staged = list(self.staged)
        other.arrivals = list(self.arrivals)
        other.generation = list(self.generation)
        return other

    def stage(self, bar, count):
        if self.arrivals[bar] == 0:
            self.members[bar] = count
            self.staged[bar] = None
        else:
            self.staged[bar] = count

    def word(self, bar, released=False):
        return spec.barrier_word(self.arrivals[bar], self.generation[bar], self.members[bar],
                                 released)

    def execute(self, request):
        bar, generation = spec.barrier_fields(request.opnd)
        word = self.word(bar)
        if request.opc == D.OP_BAR_QUERY:
            return D.ST_OK, word
        if generation != self.generation[bar] or self.members[bar] == 0:
            return D.ST_CMP_FAIL, word
        if self.arrivals[bar] + 1 == self.members[bar]:
            self.releases.append((bar, self.generation[bar]))
            self.generation[bar] = (self.generation[bar] + 1) % spec.BAR_GEN_MOD
            self.arrivals[bar] = 0
            if self.staged[bar] is not None:
                self.members[bar] = self.staged[bar]
                self.staged[bar] = None
            return D.ST_OK, word | 1 << 24
        self.arrivals[bar] += 1
        return D.ST_OK, word


# SERIAL REPLAY CHECK

class Execution:
    """One executed request: its acceptance candidates and its first executed response."""

    __slots__ = ("request", "candidates", "status", "value", "position")

    def __init__(self, request, candidates, status, value, primary=None):
        self.request = request
        self.candidates = candidates
        self.position = candidates[0] if primary is None else primary
        self.status = status
        self.value = value


class ReplayResult:
    def __init__(self):
        self.errors = []
        self.final = {}
        self.order = {}


class Tolerance:
    """Unpredictable outcomes the test caused on purpose (SRAM double-bit flips)."""

    def __init__(self):
        self.cache_dbe_sets = set()       # (set, bank) of injected cache double flips
        self.cache_dbe_lines = set()      # (line, granule) resident when a bank row was flipped
        self.operand_dbe = False
        self.pool_dbe = False

    def granule_allowed(self, line, granule):
        return ((line & (D.NUM_SET - 1), granule) in self.cache_dbe_sets
                or (line, granule) in self.cache_dbe_lines)

    def poisoned_granules(self, request):
        offset = request.addr % LINE_BYTES
        return [granule for granule in range(offset // 8, (offset + request.nbytes - 1) // 8 + 1)
                if self.granule_allowed(line_of(request.addr), granule)]

    def poison_allowed(self, request):
        return self.operand_dbe or bool(self.poisoned_granules(request))

    def final_poison_allowed(self, line, granule):
        return self.granule_allowed(line, granule)


def _step(image, execution, tolerance):
    """Execute one request on image; return an error string or None."""
    request = execution.request
    before = bytes(image.data)
    status, value = execute_memory_op(image, request)
    if (execution.status, execution.value) == (status, value):
        return None
    if execution.status == D.ST_POISONED and tolerance and tolerance.poison_allowed(request):
        # A POISONED atomic writes nothing. Where two flipped granules meet in one request,
        # either may be the poisoned one.
        image.data[:] = before
        granules = tolerance.poisoned_granules(request)
        if len(granules) == 1:
            image.poison |= 1 << granules[0]
        return None
    if execution.status == D.ST_OK and status == D.ST_POISONED and tolerance:
        # A flipped granule of a clean line is poisoned in the cache only. Once a snoop or
        # write-back has taken the line, the home's copy is valid again, so the last good
        # value, and no other, may come back OK.
        cleared = image.copy()
        for granule in tolerance.poisoned_granules(request):
            cleared.poison &= ~(1 << granule)
        if execute_memory_op(cleared, request) == (execution.status, execution.value):
            image.data[:] = cleared.data
            image.poison = cleared.poison
            return None
    return (f"{request.describe()}: response {status_name(execution.status)} "
            f"{execution.value:#x}, serial replay gives {status_name(status)} {value:#x}")


def _replay_fixed(initial, order, step):
    """Replay in the given order. A mismatch is reported and the model's result kept."""
    state = initial.copy()
    errors = []
    for execution in order:
        error = step(state, execution)
        if error:
            errors.append(error)
    return state, errors


def _search_order(initial, group, step, budget):
    """Depth-first search for an acceptance order that every response agrees with.

    Each execution is placed at one of its candidate arrivals, later than the one
    placed before it, and never so late that another remaining execution has no
    candidate left after it."""
    for execution in group:
        execution.candidates = sorted(execution.candidates)
    # remaining is kept sorted by first candidate and lasts by last candidate, so a
    # step looks only at the few executions that can go next
    remaining = sorted(group, key=lambda e: (e.candidates[0], id(e)))
    lasts = sorted(e.candidates[-1] for e in remaining)
    order = []
    positions = []
    states = [initial.copy()]
    choices = []
    steps = 0

    def options(position):
        if not remaining:
            return []
        if lasts[0] <= position:
            return []
        widest = lasts[1] if len(lasts) > 1 else lasts[0]
        found = []
        for serial, execution in enumerate(remaining):
            candidates = execution.candidates
            if candidates[0] > widest:
                break
            after = candidates[bisect.bisect_right(candidates, position)]
            limit = widest if candidates[-1] == lasts[0] else lasts[0]
            if after > limit and len(remaining) > 1:
                continue
            found.append((after, serial, execution))
        found.sort(key=lambda choice: choice[:2])
        return found

    def take(execution):
        remaining.remove(execution)
        del lasts[bisect.bisect_left(lasts, execution.candidates[-1])]

    def give_back(execution):
        keys = [(e.candidates[0], id(e)) for e in remaining]
        remaining.insert(bisect.bisect_left(keys, (execution.candidates[0], id(execution))),
                         execution)
        bisect.insort(lasts, execution.candidates[-1])

    choices.append(options(-1))
    while remaining:
        steps += 1
        if steps > budget:
            return None
        if not choices[-1]:
            if not order:
                return None
            choices.pop()
            states.pop()
            positions.pop()
            give_back(order.pop())
            continue
        # Choices hold the execution itself, because backtracking reorders remaining
        position, _, execution = choices[-1].pop(0)
        state = states[-1].copy()
        execution.position = position
        if step(state, execution):
            continue
        take(execution)
        order.append(execution)
        positions.append(position)
        states.append(state)
        choices.append(options(position))
    for execution, position in zip(order, positions):
        execution.position = position
    return states[-1], order


def _replay_group(initial, group, step, budget):
    """Replay one line or barrier: the primary order first, then a search."""
    order = sorted(group, key=lambda e: e.position)
    state, errors = _replay_fixed(initial, order, step)
    if not errors:
        return state, order, []
    found = _search_order(initial, group, step, budget)
    if found is not None:
        return found[0], found[1], []
    order = sorted(group, key=lambda e: e.candidates[0])
    for execution in order:
        execution.position = execution.candidates[0]
    state, errors = _replay_fixed(initial, order, step)
    return state, order, errors or ["no acceptance order within the search budget"]


def replay(initial_memory, executions, tolerance=None, budget=200000):
    """Replay every line in acceptance order. Where a copy's acceptance is not known
    (dropped RETRY, timeout RETRY), search the legal orders for one that matches."""
    result = ReplayResult()
    by_line = {}
    for execution in executions:
        if execution.request.opc in MEMORY_OPS:
            by_line.setdefault(line_of(execution.request.addr), []).append(execution)

    def step(image, execution):
        return _step(image, execution, tolerance)

    for line, group in sorted(by_line.items()):
        image, order, errors = _replay_group(initial_memory.line(line), group, step, budget)
        result.final[line] = image
        result.order[line] = order
        result.errors.extend(f"line {line:#x}: {error}" for error in errors)
    return result


class BarrierState:
    """One barrier during replay, with the member counts staged over APB for it."""

    __slots__ = ("table", "bar", "stages", "applied")

    def __init__(self, table, bar, stages, applied=0):
        self.table = table                # a Barriers holding this barrier only
        self.bar = bar
        self.stages = stages              # (arrival count + 0.5, member count), in write order
        self.applied = applied

    def copy(self):
        table = Barriers()
        for field in ("members", "staged", "arrivals", "generation"):
            getattr(table, field)[self.bar] = getattr(self.table, field)[self.bar]
        table.releases = list(self.table.releases)
        return BarrierState(table, self.bar, self.stages, self.applied)

    def stage_until(self, position):
        while self.applied < len(self.stages) and self.stages[self.applied][0] < position:
            self.table.stage(self.bar, self.stages[self.applied][1])
            self.applied += 1


def _barrier_step(state, execution):
    state.stage_until(execution.position)
    status, value = state.table.execute(execution.request)
    if (execution.status, execution.value) == (status, value):
        return None
    if execution.status == D.ST_POISONED:
        return f"{execution.request.describe()}: POISONED from the barrier table"
    return (f"{execution.request.describe()}: response {status_name(execution.status)} "
            f"{execution.value:#x}, barrier model gives {status_name(status)} {value:#x}")


def replay_barriers(barriers, executions, stages=(), budget=200000):
    """Barrier operations replayed per barrier in acceptance order, with the member
    counts staged over APB placed at the arrival count when each staging write was
    made. Where a copy's acceptance is not known, the orders are searched as for lines."""
    errors = []
    model = barriers.copy()
    by_bar = {}
    for execution in executions:
        if execution.request.opc in BARRIER_OPS:
            bar = spec.barrier_fields(execution.request.opnd)[0]
            by_bar.setdefault(bar, []).append(execution)
    staged = {}
    for position, bar, count in stages:
        staged.setdefault(bar, []).append((position + 0.5, count))
    for bar in sorted(set(by_bar) | set(staged)):
        # Sort on the arrival count alone, because two writes at one count must keep
        # their APB order for the later one to win
        stages_in_order = sorted(staged.get(bar, []), key=lambda stage: stage[0])
        initial = BarrierState(barriers.copy(), bar, stages_in_order)
        state, _, bar_errors = _replay_group(initial, by_bar.get(bar, []), _barrier_step,
                                             budget)
        state.stage_until(float("inf"))
        errors.extend(bar_errors)
        for field in ("members", "staged", "arrivals", "generation"):
            getattr(model, field)[bar] = getattr(state.table, field)[bar]
        model.releases.extend(state.table.releases)
    return model, errors


# MONITORS

def monitor_wakes(orders, losses, grants):
    """WAKE causes by requester, as (earliest cycle, cause) in the order they must be sent.

    orders maps a line to its executed requests in serial order. losses are the
    (cycle, line) of snoops sent to the unit, grants the (cycle, line) of GRANTs.
    Nothing executes between a loss and the next grant of the line, so a request
    answered after that grant is ordered after the loss and every other one before it.
    Across lines the answers set the order, which the specification leaves free, so a
    test must not race two lines against one monitor."""
    timeline = []
    for line, order in orders.items():
        key = -1
        for serial, request in enumerate(order):
            key = max(key, request.final[0])
            timeline.append((key, 0, line, serial, request))
    for cycle, line in losses:
        later = [grant for grant, granted in grants if granted == line and grant > cycle]
        timeline.append((min(later) if later else float("inf"), 1, line, cycle, None))
    timeline.sort(key=lambda item: item[:4])

    armed = {}
    wakes = {}
    for key, kind, line, detail, request in timeline:
        if kind == 0:
            status = request.final[1]
            if request.opc == D.OP_MON_ARM:
                if status == D.ST_OK:
                    armed[request.rid] = line
                continue
            if status != D.ST_OK or request.opc == D.OP_LOAD:
                continue
            arrivals = [cycle for _, cycle in request.deliveries] or [request.final[0]]
            cause = (min(arrivals), request.describe())
        else:
            cause = (detail, f"loss of line {line:#x}")
        for rid in [rid for rid, armed_line in armed.items() if armed_line == line]:
            del armed[rid]
            wakes.setdefault(rid, []).append(cause)
    return wakes
