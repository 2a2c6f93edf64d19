import os
import random

from .defs import D
from .env import Env
from .errors import double_flip
from .links import TestFailure
from .model import INTEGER_OPS, line_of
from . import spec

LINE = D.LINE_BYTES


def line_addr(set_index, tag, offset=0):
    """Byte address of offset in the line with this set and tag."""
    return ((tag << D.SET_W | set_index) << 6) | offset


def word_offsets(size):
    step = 4 if size == D.SIZE_32 else 8
    return range(0, LINE, step)


def random_operand(rng, opc, size):
    bits = 32 if size == D.SIZE_32 else 64
    if opc in (D.OP_SMIN, D.OP_SMAX, D.OP_UMIN, D.OP_UMAX, D.OP_AND, D.OP_OR, D.OP_XOR):
        return rng.getrandbits(bits)
    if opc == D.OP_CAS:
        # small values so compares pass now and then
        return rng.randrange(4) | rng.randrange(4) << 64
    if opc == D.OP_SWAP:
        return rng.randrange(4)
    return rng.randrange(1, 1 << 16)


def random_int_op(rng, addresses, sizes=(D.SIZE_32, D.SIZE_64), ops=INTEGER_OPS):
    opc = rng.choice(ops)
    size = rng.choice(sizes)
    base = rng.choice(addresses) & ~(LINE - 1)
    offset = rng.choice(list(word_offsets(size)))
    return opc, size, base + offset, random_operand(rng, opc, size)


def extra_fault_seeds(known):
    """Seeds named in RFA_FAULT_SEEDS (for example "9-24" or "9,12,30"), less the
    known ones. CI does not set the variable."""
    seeds = []
    for part in os.environ.get("RFA_FAULT_SEEDS", "").replace(",", " ").split():
        first, _, last = part.partition("-")
        seeds += [s for s in range(int(first), int(last or first) + 1)
                  if s not in known and s not in seeds]
    return seeds


def single_flip_rows(rng, reserved_sets):
    """Every RAM row once, shuffled, so two flips never meet in one word."""
    rows = []
    for set_index in range(D.NUM_SET):
        if set_index in reserved_sets:
            continue
        for way in range(D.NUM_WAY):
            for bank in range(D.NUM_BANK):
                rows.append(("cache_data", bank, spec.cache_row(set_index, way), D.ROW_W))
    rows += [("operand", 0, row, D.OPND_W + D.OPND_CHECK_W) for row in range(D.NUM_TRK)]
    for copy in range(2):
        rows += [("pool", copy, row, D.POOL_DATA_W + D.POOL_CHECK_W)
                 for row in range(D.NUM_POOL)]
    rows += [("writeback", 0, row, D.WB_DATA_W + D.WB_CHECK_W) for row in range(2 * D.NUM_MB)]
    rng.shuffle(rows)
    return rows


async def make_env(dut, bench, seed=1, options=None, **kwargs):
    env = Env(dut, seed=seed, options=options, bench=bench, **kwargs)
    await env.start()
    return env


async def quarantine_three_ways(env, set_index, bank):
    """Double flips in one bank of a full set, each read once, leave one usable way."""
    residents = [line_addr(set_index, tag) for tag in range(1, D.NUM_WAY + 1)]
    for resident in residents:
        await env.do(0, D.OP_LOAD, D.SIZE_64, resident)
    mask, _ = double_flip("cache_data")
    env.tolerance.cache_dbe_sets.add((set_index, bank))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", bank, spec.cache_row(set_index, way), mask)
    await env.run(cycles=D.NUM_WAY + 2)
    for resident in residents:
        answer = await env.do(0, D.OP_LOAD, D.SIZE_64, resident + 8 * bank)
        if answer.final[1] != D.ST_POISONED:
            raise TestFailure(f"LOAD on a double flip answered {answer.final[1:]}")
    for _ in range(200):
        if await env.read_reg("QUARANTINE_COUNT") == D.NUM_WAY - 1:
            return
    raise TestFailure("three ways of the set were never quarantined")


PARK_RESIDENT_TAG = 1                   # tag of the resident line whose chain ends
PARK_TAGS = (2, 3, 4)                   # tags of the three lines parked in the set
PARK_EXTRA = 150                        # extra home latency on the parked acquires


async def park_three_ways(env, set_index, latency, timeout, ack_idle):
    """One ADD to the resident line of a set, then three misses of the set whose fills the
    home node delays, so the resident line's way is the only one a new miss can take."""
    resident = line_addr(set_index, PARK_RESIDENT_TAG)
    env.home.latency = (latency, latency)
    env.counter(resident)
    env.requester(0, ack_idle=ack_idle)
    await env.do(0, D.OP_ADD, D.SIZE_64, resident, 1)
    start = len(env.home.acquire_log)
    for index, tag in enumerate(PARK_TAGS):
        addr = line_addr(set_index, tag)
        env.counter(addr)
        env.home.delay_for_line[line_of(addr)] = PARK_EXTRA
        env.requester(1 + index, timeout=timeout, ack_idle=ack_idle).push(
            D.OP_ADD, D.SIZE_64, addr, 1)
    await env.run(until=lambda: len(env.home.acquire_log) - start == len(PARK_TAGS),
                  max_cycles=200, what="three acquires parked")
    await env.run(cycles=4)
    return resident


class BarrierGenerations:
    """Latest generation of each barrier known from RELEASE events, for the next arrivals."""

    def __init__(self, env, barriers):
        self.env = env
        self.seen = 0
        self.current = {bar: 0 for bar in barriers}

    def operand(self, bar):
        def value():
            events = self.env.events
            for _, fields in events[self.seen:]:
                if fields["kind"] == D.EVT_RELEASE and fields["bar"] in self.current:
                    self.current[fields["bar"]] = (fields["gen"] + 1) % spec.BAR_GEN_MOD
            self.seen = len(events)
            return bar | self.current[bar] << 8
        return value


def fill_random(env, requesters, count, addresses, seed, **kwargs):
    rng = random.Random(seed)
    for requester in requesters:
        for _ in range(count):
            requester.push(*random_int_op(rng, addresses, **kwargs))


def fill_counter(requesters, count, addr, size=D.SIZE_64, seed=1):
    rng = random.Random(seed)
    for requester in requesters:
        for _ in range(count):
            requester.push(D.OP_ADD, size, addr, rng.randrange(1, 1 << 12))


def completions_between(env, start, end, statuses=(D.ST_OK,)):
    return sum(1 for r in env.finals if start <= r.final[0] < end and r.final[1] in statuses)


def target_line(env, name, measured, target, higher_is_better=True, unit=""):
    good = measured >= target if higher_is_better else measured <= target
    text = (f"TARGET {name}: measured {measured:.3f}{unit} target {target}{unit} "
            f"{'PASS' if good else 'FAIL'}")
    env.log.info(text)
    print(text, flush=True)
    return good
