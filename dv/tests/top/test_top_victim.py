import collections
import random

import cocotb
from cocotb.triggers import RisingEdge

from tb.defs import D
from tb.errors import double_flip
from tb.links import TestFailure
from tb.model import line_of, status_name
from tb.scenarios import (PARK_EXTRA, PARK_RESIDENT_TAG, PARK_TAGS, line_addr, make_env,
                          park_three_ways, quarantine_three_ways, random_int_op)
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=2400)
NAME = "top_victim"
OPTIONS = BENCH["parameters"]

SHORT_LATENCY = 24
QUIET_TIMEOUT = 100000                   # requester timer, so no resend moves a stimulus
NO_ACK = 10 ** 6                         # idle cycles before an ACK flit, so none moves one
KINDS = (D.SNP_INV_RET_DIRTY, D.SNP_CLEAN_INV)


def require(condition, message):
    if not condition:
        raise TestFailure(message)


def writebacks_since(env, mark):
    return [(cycle, line) for cycle, line, *_ in env.home.writeback_log[mark:]]


# QUARANTINE SCAN AGAINST THE VICTIM PICK
# The scan visits one way per cycle, all 256 in turn (interface specification, Quarantine).
# Every trial starts from reset with the same stimulus up to the miss, so the visits fall in
# the same cycles in each. A marked line is quarantined at the first visit after its chain
# empties and written back at the visit one round later. A miss of its set that takes the
# marked line's way before that first visit clears the mark with the line, and one that
# comes at or after it must take another way. The ports do not show the visit, so the
# trials below find the send cycle of the miss at which the outcome switches, and step one
# cycle at a time across it.

SCAN_ROUND = 256
SCAN_SET = 45
FLIP_BANK = 3                            # bank of the double flip in every way of the set
HIT_OFFSET = 8                           # granule of the ADDs that must not read the flip
WRITEBACK_LAG = 48                       # most cycles from a scan visit to its WRITEBACK seen
POISON_LEAD = 180                        # cycles from the poisoning ADD to the visit aimed at
WATCH = 2 * SCAN_ROUND + 2 * WRITEBACK_LAG
FINE_STEPS = range(-3, 4)


class ScanTrial:
    """One reset-to-reset trial: four lines fill the set, a double flip in one bank of every
    way, an ADD that reads the flip in the first line only, hits on the other three, then a
    miss to a fifth line of the set sent miss_at cycles after reset (None for none)."""

    def __init__(self, env, poison_at, miss_at):
        self.env = env
        self.poison_at = poison_at
        self.miss_at = miss_at
        self.residents = [line_addr(SCAN_SET, tag) for tag in range(1, D.NUM_WAY + 1)]
        self.newcomer = line_addr(SCAN_SET, D.NUM_WAY + 1)
        self.marked = line_of(self.residents[0])

    async def run(self):
        env = self.env
        start = env.cycle
        self.start = start
        env.home.latency = (SHORT_LATENCY, SHORT_LATENCY)
        mark = len(env.home.writeback_log)
        for addr in self.residents:
            env.counter(addr + HIT_OFFSET)
            await env.do(0, D.OP_ADD, D.SIZE_64, addr + HIT_OFFSET, 1)
        mask, _ = double_flip("cache_data")
        env.tolerance.cache_dbe_sets.add((SCAN_SET, FLIP_BANK))
        for way in range(D.NUM_WAY):
            env.inject("cache_data", FLIP_BANK, spec.cache_row(SCAN_SET, way), mask)
        await env.run(cycles=D.NUM_WAY + 2)
        self.filled = env.cycle - start
        require(self.filled < self.poison_at, f"the set filled at cycle {self.filled}, after "
                                              f"the poisoning ADD was due at {self.poison_at}")
        await env.run(until=lambda: env.cycle >= start + self.poison_at, what="poison slot")

        answer = await env.do(1, D.OP_ADD, D.SIZE_64, self.residents[0] + 8 * FLIP_BANK, 1)
        require(answer.final[1] == D.ST_POISONED,
                f"ADD on the flipped granule answered {status_name(answer.final[1])}")
        self.poisoned = answer.final[0] - start
        for addr in self.residents[1:]:
            await env.do(2, D.OP_ADD, D.SIZE_64, addr + HIT_OFFSET, 1)
        self.touched = env.cycle - start

        self.miss = None
        if self.miss_at is not None:
            require(self.touched < self.miss_at, f"the hits ended at cycle {self.touched}, "
                                                 f"after the miss was due at {self.miss_at}")
            env.counter(self.newcomer + HIT_OFFSET)
            requester = env.requester(3, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
            tag = object()
            env.at(start + self.miss_at,
                   lambda: requester.push(D.OP_ADD, D.SIZE_64, self.newcomer + HIT_OFFSET, 1,
                                          tag))
            await env.run(until=lambda: any(r.tag is tag and r.final for r in requester.all),
                          max_cycles=2000, what="miss answered")
            self.miss = next(r for r in requester.all if r.tag is tag)
            end = start + self.miss_at + WATCH
        else:
            end = start + self.poisoned + 2 * SCAN_ROUND + 2 * WRITEBACK_LAG
        await env.run(until=lambda: env.cycle >= end, what="scan rounds")
        self.quarantined = await env.read_reg("QUARANTINE_COUNT")
        self.writebacks = [(cycle - start, line) for cycle, line in writebacks_since(env, mark)]
        await env.finish()
        env.counters.clear()
        await env.reset(cycles=8)
        return self

    def sent(self):
        return self.miss.sends[0] - self.start if self.miss else None

    def outcome(self):
        """Port verdict of the trial, or an error text for an outcome the specification
        does not allow."""
        residents = [line_of(addr) for addr in self.residents]
        newcomer = line_of(self.newcomer)
        after = [(cycle, line) for cycle, line in self.writebacks
                 if self.miss_at is None or cycle >= self.miss_at]
        marked = [cycle for cycle, line in after if line == self.marked]
        if self.miss_at is None:
            if self.quarantined != 1 or len(marked) != 1:
                return None, (f"no miss: QUARANTINE_COUNT {self.quarantined}, marked line "
                              f"written back at {marked}, one quarantine and one WRITEBACK "
                              f"expected")
            return "marked line quarantined and written back", None
        if any(line == newcomer for _, line in after):
            return None, ("the new line was written back with no request pressing its set, "
                          "so its way was quarantined")
        victims = [line for _, line in after if line in residents]
        if self.quarantined == 0 and victims == [self.marked]:
            return "miss took the marked way", None
        if (self.quarantined == 1 and len(marked) == 1 and len(victims) == 2
                and victims[0] != self.marked):
            return "scan quarantined the marked way first", None
        return None, (f"QUARANTINE_COUNT {self.quarantined}, resident lines written back "
                      f"{[hex(line) for line in victims]}, marked line {self.marked:#x}")


async def scan_trial(env, poison_at, miss_at, lines, label):
    trial = await ScanTrial(env, poison_at, miss_at).run()
    outcome, error = trial.outcome()
    lines.append(f"{label}: miss due at {miss_at}, sent at {trial.sent()}, poisoned at "
                 f"{trial.poisoned}, QUARANTINE_COUNT {trial.quarantined}: "
                 f"{outcome or 'FAIL ' + error}")
    require(error is None, f"{label}: {error}")
    return outcome


@cocotb.test()
async def test_scan_meets_victim_pick(dut):
    """A miss to a full set swept one cycle at a time across the scan visit that
    quarantines the set's marked line, which is the set's least recently used way."""
    env = await make_env(dut, NAME, seed=151, options=OPTIONS)
    lines = []

    # The WRITEBACK of the calibration trial follows the quarantine visit by one round and
    # at most WRITEBACK_LAG cycles, which gives the scan phase of the set's first way.
    calibration = await ScanTrial(env, 320, None).run()
    outcome, error = calibration.outcome()
    require(error is None, f"calibration: {error}")
    evicted = next(cycle for cycle, line in calibration.writebacks if line == calibration.marked)
    phase = (evicted - SCAN_ROUND - WRITEBACK_LAG // 2) % SCAN_ROUND
    lines.append(f"calibration: poisoned at {calibration.poisoned}, hits done at "
                 f"{calibration.touched}, marked line written back at {evicted}, scan phase "
                 f"about {phase}")

    # poison so that the visit aimed at comes POISON_LEAD cycles later
    poison_at = calibration.filled + (phase - POISON_LEAD - calibration.filled) % SCAN_ROUND
    visit = poison_at + POISON_LEAD
    early = visit - WRITEBACK_LAG - 24
    late = visit + WRITEBACK_LAG // 2 + 8
    low = await scan_trial(env, poison_at, early, lines, "early bound")
    high = await scan_trial(env, poison_at, late, lines, "late bound")
    require(low == "miss took the marked way" and high == "scan quarantined the marked way first",
            f"the bounds gave '{low}' and '{high}', so the visit is not between them")

    # bisection to the first send cycle at which the scan wins
    while late - early > 1:
        middle = (early + late) // 2
        outcome = await scan_trial(env, poison_at, middle, lines, "bisection")
        if outcome == "miss took the marked way":
            early = middle
        else:
            late = middle

    # one cycle at a time across the switch
    outcomes = {}
    for step in FINE_STEPS:
        outcomes[late + step] = await scan_trial(env, poison_at, late + step, lines,
                                                 f"step {step:+d}")
    for text in lines:
        env.log.info("SCAN %s", text)
    tally = collections.Counter(outcomes.values())
    print(f"SCAN AND VICTIM PICK: switch at miss cycle {late}, {dict(tally)}", flush=True)
    won = [cycle for cycle, outcome in outcomes.items() if outcome == "miss took the marked way"]
    lost = [cycle for cycle, outcome in outcomes.items() if outcome != "miss took the marked way"]
    require(won and lost and max(won) < min(lost),
            f"the miss won at {won} and lost at {lost}, not a single switch")


# VICTIM PICKS UNDER PRESSURE
# Six lines per set on four ways, from many requesters, with the scrub at every cycle,
# snoops of resident lines at random gaps and double flips in one bank of a few sets. The
# misses then meet scrub starts, snoop takes, set-pressure yields, quarantines and full sets
# in the cycles around their victim picks, at positions the ports do not show.

PRESSURE_SETS = range(8, 24)
PRESSURE_TAGS = range(1, 7)
PRESSURE_FLIP_SETS = (9, 14, 19)
PRESSURE_FLIP_BANK = 5
PRESSURE_FLIP_AT = 1500
PRESSURE_REQUESTERS = 32
PRESSURE_OPS = 150
SNOOP_GAP = (4, 24)
PRESSURE_SEEDS = (152, 153)


async def pressure_run(dut, seed):
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS, home_latency=(16, 48))
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], 1)
    await env.apb_write(spec.REG["CTRL"], 1)
    rng = random.Random(seed)
    addresses = [line_addr(s, t) for s in PRESSURE_SETS for t in PRESSURE_TAGS]
    requesters = env.add_requesters(PRESSURE_REQUESTERS, first=8, timeout=8000)
    for requester in requesters:
        for _ in range(PRESSURE_OPS):
            requester.push(*random_int_op(rng, addresses))

    def snoop_some():
        owned = sorted(line for line in env.home.owned if line % D.NUM_SET in PRESSURE_SETS)
        if owned:
            env.home.snoop(env.cycle, rng.choice(owned), rng.choice(KINDS))
        if any(requester.busy() for requester in requesters):
            env.at(env.cycle + rng.randint(*SNOOP_GAP), snoop_some)

    def flip_sets():
        mask, _ = double_flip("cache_data")
        for set_index in PRESSURE_FLIP_SETS:
            env.tolerance.cache_dbe_sets.add((set_index, PRESSURE_FLIP_BANK))
            for way in range(D.NUM_WAY):
                env.inject("cache_data", PRESSURE_FLIP_BANK, spec.cache_row(set_index, way), mask)

    env.at(env.cycle + 20, snoop_some)
    env.at(env.cycle + PRESSURE_FLIP_AT, flip_sets)
    await env.finish()
    quarantined = await env.read_reg("QUARANTINE_COUNT")
    executed = len(env.finals)
    text = (f"PRESSURE seed {seed}: {executed} executed, {env.home.acquires} acquires, "
            f"{env.home.writebacks} writebacks, {env.home.snoop_count} snoops, "
            f"QUARANTINE_COUNT {quarantined}")
    env.log.info("%s", text)
    print(text, flush=True)
    require(quarantined <= (D.NUM_WAY - 1) * len(PRESSURE_FLIP_SETS),
            f"QUARANTINE_COUNT {quarantined} with double flips in {len(PRESSURE_FLIP_SETS)} "
            f"sets, at most {D.NUM_WAY - 1} each")


@cocotb.test()
@cocotb.parametrize(seed=PRESSURE_SEEDS)
async def test_victim_pick_under_pressure(dut, seed):
    """Random integer traffic on six lines per set, with scrub, snoops and double flips."""
    await pressure_run(dut, seed)


# YIELD READ-OUT AGAINST THE END OF ITS CHAIN
# Three ways of a set wait for fills that the home node delays, so a miss to a fifth line
# presses for the way of the resident line's chain. A chain of one to six operations, sent
# one or two cycles apart and ending in an ADD, LOAD, FADD or CAS128, ends close to the
# yield read-out, with the miss arriving at every slot of the chain. A stream of ADDs on
# another set moves the bank slot of the read-out, copies of answered requests from other
# requesters are replayed while the chain's last response is captured, and a snoop of the
# resident line turns the read-out into one that meets the chain's last operations. The
# ports show the read-out as a WRITEBACK of the resident line and the new acquire of that
# line when work was left behind.

WAITING_TAG = 5
YIELD_SETS = range(26, 34)


LAST_OPS = (                             # opcode, size, offset in the line, operand
    (D.OP_ADD, D.SIZE_64, 0, 5),
    (D.OP_LOAD, D.SIZE_64, 0, 0),
    (D.OP_FADD, D.SIZE_64, 16, 0x3FF0000000000000),
    (D.OP_CAS128, D.SIZE_128, 32, 0),
)
STREAM_REQUESTERS = 4
STREAM_OPS = 6
COPY_FIRST_RID = 50
COPY_COUNTS = (2, 3, 4, 6)
COPY_OFFSETS = range(0, 10)


async def yield_trial(env, set_index, ops, gap, miss_at, last=LAST_OPS[0], snoop_at=None,
                      stream=False, copies=None):
    """ops operations on the resident line, gap cycles apart, the last one of kind last, a
    miss of a fifth line of the set in cycle miss_at of the chain, a snoop of the resident
    line snoop_at cycles after the last operation (None for none), with stream set ADDs
    from four requesters on a line of another set, which shift the bank slots that the
    read-out can take, and with copies given as (count, offset) that many requesters
    sending a copy of an answered request offset cycles after the last operation, which
    the unit replays from the pool while the chain's last response is captured."""
    answered = []
    if copies:
        echo_side = line_addr(set_index + len(YIELD_SETS), WAITING_TAG)
        env.counter(echo_side)
        for index in range(copies[0]):
            rid = COPY_FIRST_RID + index
            env.requester(rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
            answered.append((env.requesters[rid],
                             await env.do(rid, D.OP_ADD, D.SIZE_64, echo_side, 1)))
    resident = await park_three_ways(env, set_index, SHORT_LATENCY, QUIET_TIMEOUT, NO_ACK)
    if stream:
        side = line_addr(set_index + len(YIELD_SETS), PARK_RESIDENT_TAG)
        env.counter(side)
        await env.do(40, D.OP_ADD, D.SIZE_64, side, 1)
    waiting = line_addr(set_index, WAITING_TAG)
    env.counter(waiting)
    marks = (len(env.home.acquire_log), len(env.home.writeback_log))
    base = env.cycle + 4
    chain = [index * gap for index in range(ops)]
    if miss_at in chain:
        chain = [cycle + (cycle >= miss_at) for cycle in chain]
    requesters = []
    for index, cycle in enumerate(chain):
        requester = env.requester(10 + index, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
        requesters.append(requester)
        opc, size, offset, operand = last if index == ops - 1 else (D.OP_ADD, D.SIZE_64, 0,
                                                                    1 + index)
        env.at(base + cycle, lambda r=requester, o=opc, z=size, a=resident + offset,
               v=operand: r.push(o, z, a, v))
    miss = env.requester(30, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    env.at(base + miss_at, lambda: miss.push(D.OP_ADD, D.SIZE_64, waiting, 7))
    if snoop_at is not None:
        env.at(base + chain[-1] + snoop_at,
               lambda: env.home.snoop(env.cycle, line_of(resident), KINDS[snoop_at % 2]))
    if copies:
        def send_copies():
            for requester, request in answered:
                requester.send_queue.appendleft((request, "echo"))
        env.at(base + chain[-1] + copies[1], send_copies)
    if stream:
        for index in range(STREAM_REQUESTERS):
            requester = env.requester(41 + index, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
            env.at(base - 2 + index, lambda r=requester: [r.push(D.OP_ADD, D.SIZE_64, side, 1)
                                                          for _ in range(STREAM_OPS)])
    await env.run(until=lambda: not env.hooks, max_cycles=200, what="stimulus sent")
    await env.drain()
    acquires = [line for _, line, _ in env.home.acquire_log[marks[0]:]]
    written = [line for _, line, *_ in env.home.writeback_log[marks[1]:]]
    sent = [r.all[-1].sends[0] - base for r in requesters] + [miss.all[-1].sends[0] - base]
    require(stream or copies or sent == chain + [miss_at],
            f"sent at {sent}, not as scheduled {chain + [miss_at]}")
    await env.finish()
    env.counters.clear()
    await env.reset(cycles=8)
    line = line_of(resident)
    if line in written and acquires.count(line):
        return "yielded with work left, resident line acquired again"
    if line in written:
        return "resident line written back once"
    return "resident line kept"


@cocotb.test()
async def test_yield_readout_meets_chain_end(dut):
    """A set-pressure yield on a chain that ends close to its read-out, swept over the
    chain length, the gap between its operations, the kind of the last one and the arrival
    of the pressing miss, then with a stream beside it, with replays around the chain's
    last response and with a snoop of the line."""
    env = await make_env(dut, NAME, seed=154, options=OPTIONS)
    tally = collections.Counter()
    lines = []
    trial = 0
    for last, stream in [(last, False) for last in LAST_OPS] + [(LAST_OPS[0], True)]:
        for ops in range(1, 7):
            for gap in (1, 2) if last == LAST_OPS[0] and not stream else (1,):
                for miss_at in range(0, (ops - 1) * gap + 4):
                    set_index = YIELD_SETS[trial % len(YIELD_SETS)]
                    outcome = await yield_trial(env, set_index, ops, gap, miss_at, last,
                                                stream=stream)
                    tally[outcome] += 1
                    lines.append(f"last op {last[0]}{' with stream' if stream else ''} ops "
                                 f"{ops} gap {gap} miss at {miss_at:+d}: {outcome}")
                    trial += 1

    # replays of answered requests around the chain's last response, four ADDs and the
    # miss in the chain's first slot
    for count in COPY_COUNTS:
        for offset in COPY_OFFSETS:
            set_index = YIELD_SETS[trial % len(YIELD_SETS)]
            outcome = await yield_trial(env, set_index, 4, 1, 0, copies=(count, offset))
            tally[f"with replays, {outcome}"] += 1
            lines.append(f"{count} copies {offset:+d} after the last op: {outcome}")
            trial += 1

    # a snoop of the resident line across the chain's last operations, with the miss
    # waiting, so that its read-out leaves work behind or meets the chain's end
    for ops in (2, 3, 4, 5):
        for miss_after in (0, 1):
            for snoop_at in range(-2, 7):
                set_index = YIELD_SETS[trial % len(YIELD_SETS)]
                outcome = await yield_trial(env, set_index, ops, 1, ops - 1 + miss_after,
                                            snoop_at=snoop_at)
                tally[f"snooped, {outcome}"] += 1
                lines.append(f"ops {ops} miss after the last {miss_after:+d} snoop at "
                             f"{snoop_at:+d}: {outcome}")
                trial += 1
    for text in lines:
        env.log.info("YIELD %s", text)
    print(f"YIELD READ-OUT AND CHAIN END, {trial} trials: {dict(tally)}", flush=True)
    require(tally["resident line written back once"] and
            tally["yielded with work left, resident line acquired again"],
            "the sweep did not reach both a yield that emptied the chain and one that left "
            "work behind")


# MISSES TO A SET WITH ONE USABLE WAY
# Three ways of a set are quarantined, so a miss of the set finds no victim whenever the
# last way holds a chain. New lines then pass through that way one at a time, while the
# candidate of the set can only name a quarantined or pinned way.

ONE_WAY_SET = 40
ONE_WAY_BANK = 6
ONE_WAY_TAGS = range(5, 13)
ONE_WAY_REQUESTERS = 12
ONE_WAY_OPS = 16


@cocotb.test()
async def test_misses_to_set_with_one_usable_way(dut):
    """Misses of eight new lines of a set with three ways quarantined, from twelve
    requesters, with snoops of the set's lines."""
    env = await make_env(dut, NAME, seed=155, options=OPTIONS, home_latency=(16, 40))
    await quarantine_three_ways(env, ONE_WAY_SET, ONE_WAY_BANK)

    # A quarantined way is never filled again, so at most one new line is held at a time
    newcomers = {line_of(line_addr(ONE_WAY_SET, tag)) for tag in ONE_WAY_TAGS}
    held_peak = [0]
    step = env.step

    def step_and_count():
        step()
        held_peak[0] = max(held_peak[0], len(newcomers & env.home.owned))

    env.step = step_and_count
    rng = random.Random(155)
    addresses = [line_addr(ONE_WAY_SET, tag) for tag in ONE_WAY_TAGS]
    for addr in addresses:
        env.counter(addr + 8)
    requesters = env.add_requesters(ONE_WAY_REQUESTERS, first=8, timeout=8000)
    for requester in requesters:
        for _ in range(ONE_WAY_OPS):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(addresses) + 8, rng.randrange(1, 999))

    def snoop_some():
        owned = sorted(newcomers & env.home.owned)
        if owned:
            env.home.snoop(env.cycle, rng.choice(owned), rng.choice(KINDS))
        if any(requester.busy() for requester in requesters):
            env.at(env.cycle + rng.randint(20, 60), snoop_some)

    env.at(env.cycle + 30, snoop_some)
    await env.drain()
    quarantined = await env.read_reg("QUARANTINE_COUNT")
    require(quarantined == D.NUM_WAY - 1, f"QUARANTINE_COUNT {quarantined} after the traffic, "
                                          f"{D.NUM_WAY - 1} before")
    require(held_peak[0] <= 1, f"{held_peak[0]} new lines of the set held at once with one "
                               f"usable way")
    await env.finish()


# VICTIM TAKEN RIGHT AFTER AN FADD
# A clean resident line gets one FADD while the three other ways of its set wait for
# delayed fills. A miss to a fifth line of the set, sent a few cycles after the FADD, can
# only take the FADD's way, and it does so as soon as the FADD's chain ends.
FADD_VICTIM_SETS = range(34, 50)
FADD_VICTIM_LAGS = range(1, 9)
FADD_VICTIM_OPS = ((D.SIZE_64, 16, 0x3FF8000000000000), (D.SIZE_32, 20, 0x3FC00000))


class WriteToVictim:
    """Cycles from the last atomic write of a way to the victim pick that takes it."""

    def __init__(self, dut):
        self.gaps = []
        cocotb.start_soon(self.watch(dut.u_cache))

    async def watch(self, cache):
        last_write = {}
        cycle = 0
        while True:
            await RisingEdge(cache.clk)
            cycle += 1
            if int(cache.write_valid.value):
                last_write[int(cache.write_index.value)] = cycle
            if int(cache.u_tags.victim_take.value):
                index = int(cache.u_tags.victim_index.value)
                if index in last_write:
                    self.gaps.append(cycle - last_write.pop(index))


@cocotb.test()
async def test_victim_takes_way_after_fadd(dut):
    """An FADD, FP64 or FP32, is the only write of a clean line, and a miss waits for the
    set's one usable way, which is the FADD's once its chain ends. The FADD is answered
    two cycles before its write, so the victim pick follows the write closely. Every
    resident line must be written back with the FADD's sum."""
    env = await make_env(dut, NAME, seed=158, options=OPTIONS, home_latency=(SHORT_LATENCY,
                                                                             SHORT_LATENCY))
    watch = WriteToVictim(dut)
    cases = [(lag, op) for lag in FADD_VICTIM_LAGS for op in FADD_VICTIM_OPS]
    residents = []
    for set_index, (lag, (size, offset, operand)) in zip(FADD_VICTIM_SETS, cases):
        resident = line_addr(set_index, PARK_RESIDENT_TAG)
        residents.append(line_of(resident))
        await env.do(0, D.OP_LOAD, D.SIZE_64, resident)
        start = len(env.home.acquire_log)
        for index, tag in enumerate(PARK_TAGS):
            addr = line_addr(set_index, tag)
            env.home.delay_for_line[line_of(addr)] = PARK_EXTRA
            env.requester(1 + index, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK).push(
                D.OP_ADD, D.SIZE_64, addr, 1)
        await env.run(until=lambda: len(env.home.acquire_log) - start == len(PARK_TAGS),
                      max_cycles=200, what="three acquires parked")
        await env.run(cycles=4)
        base = env.cycle + 2
        fadd = env.requester(10, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
        miss = env.requester(11, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
        env.at(base, lambda: fadd.push(D.OP_FADD, size, resident + offset, operand))
        env.at(base + lag, lambda: miss.push(D.OP_ADD, D.SIZE_64,
                                             line_addr(set_index, WAITING_TAG), 3))
        await env.drain()
    written = {line for _, line, *_ in env.home.writeback_log}
    await env.finish()
    env.log.info("FADD victim: %d cases, write to victim pick %s cycles", len(cases),
                 sorted(set(watch.gaps)))
    require(set(residents) <= written, f"lines {sorted(set(residents) - written)} were not "
            f"written back, so the miss did not take the FADD's way")
    require(watch.gaps and max(watch.gaps) > 0, "no victim pick followed an FADD write")
