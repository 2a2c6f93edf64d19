import random
import time

import cocotb

from tb.defs import D
from tb.errors import (LOG_RAM, clear_error_state, compare, double_flip, err_log,
                       raise_errors)
from tb.links import TestFailure
from tb.model import BARRIER_OPS, MEMORY_OPS, line_of
from tb.scenarios import (BarrierGenerations, line_addr, make_env, quarantine_three_ways,
                          random_int_op)
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1200)
NAME = "top_reach"
OPTIONS = BENCH["parameters"]
BUFFER_HOLD = 150                        # cycles the input buffer is held full


def require(condition, message):
    if not condition:
        raise TestFailure(message)


async def read_registers(env, names):
    return {name: await env.read_reg(name) for name in names}


# INPUT BUFFER

@cocotb.test()
async def test_buffer_full_behind_retry(dut):
    """RETRY answers wait for m_rsp credits with the tracker full, until all eight s_req
    credits are held in the input buffer."""
    env = await make_env(dut, NAME, seed=91, options=OPTIONS, home_latency=(1500, 1500))

    # 64 misses to distinct lines fill the tracker while the home node sits on them
    fillers = env.add_requesters(8, timeout=100000)
    for index, requester in enumerate(fillers):
        for step in range(D.WINDOW):
            requester.push(D.OP_ADD, D.SIZE_64, line_addr(index * D.WINDOW + step, 1), 1 + step)
    await env.run(until=lambda: sum(len(r.all) for r in fillers) == D.NUM_TRK
                  and env.s_req.credits == D.REQ_CREDITS, max_cycles=400,
                  what="tracker filled with misses")
    fill = [request for requester in fillers for request in requester.all]
    require(all(request.final is None for request in fill), "a miss was answered early")

    # no m_rsp credit comes back, so the RETRY answers back up into the input buffer
    env.m_rsp.withhold_rate = 1.0
    env.m_rsp.max_hold = 10 ** 9
    late = env.add_requesters(8, first=40, timeout=100000)
    for index, requester in enumerate(late):
        for step in range(D.WINDOW):
            requester.push(D.OP_ADD, D.SIZE_64, line_addr(index, 2, 8 * step), 1)
    await env.run(until=lambda: env.s_req.credits == 0 and env.m_rsp.unit_credits == 0,
                  max_cycles=600, what="m_rsp credits and s_req credits used up")
    held_from = env.cycle
    returned = env.s_req.credits_returned
    await env.run(cycles=BUFFER_HOLD)
    require(env.s_req.credits == 0 and env.s_req.credits_returned == returned,
            f"an s_req credit came back with the head stalled on a RETRY "
            f"({env.s_req.credits_returned - returned} returned in {env.cycle - held_from} "
            f"cycles)")
    retries_before = env.stats["retries"]

    # the credits return, every RETRY leaves and the resends complete after the fills
    env.m_rsp.withhold_rate = 0.0
    env.m_rsp.max_hold = 16
    await env.finish()
    registers = await read_registers(env, ("RETRY_COUNT", "PROT_ERR_COUNT", "COMPLETION_COUNT"))
    retries = env.stats["retries"] + env.stats["late_retries"]
    errors = []
    compare(errors, "RETRY_COUNT", registers["RETRY_COUNT"], retries)
    compare(errors, "PROT_ERR_COUNT", registers["PROT_ERR_COUNT"], 0)
    compare(errors, "COMPLETION_COUNT", registers["COMPLETION_COUNT"], len(env.finals))
    if retries_before < spec.RSP_CREDITS:
        errors.append(f"only {retries_before} RETRY answers before the buffer filled")
    env.log.info("buffer held %d flits for %d cycles, %d RETRY answers in all",
                 D.REQ_CREDITS, BUFFER_HOLD, retries)
    raise_errors(env, errors)


# QUARANTINE

QUARANTINE_BANK = 0
QUARANTINE_CASES = [
    # name, set, lines read one at a time first, gap between the reads that meet, misses
    # to new lines of the set sent with those reads
    ("four ways back to back", 33, 0, 1, False),
    ("four ways two cycles apart", 34, 0, 2, False),
    ("two ways back to back after two", 35, 2, 1, False),
    ("two ways three cycles apart after two", 36, 2, 3, False),
    ("four ways back to back beside misses", 37, 0, 1, True),
    ("two ways back to back after two beside misses", 38, 2, 1, True),
]


def push_set_traffic(env, set_index, residents):
    """ADDs from eight requesters to the old lines and to new ones of the set."""
    newcomers = [line_addr(set_index, tag) for tag in range(5, 9)]
    addresses = residents + newcomers
    for addr in addresses:
        env.counter(addr + 8)
    rng = random.Random(set_index)
    for requester in env.add_requesters(8, first=20, timeout=8000):
        for _ in range(6):
            addr = rng.choice(addresses)
            offset = 8 if rng.random() < 0.7 else 8 * rng.randrange(8)
            requester.push(D.OP_ADD, D.SIZE_64, addr + offset, rng.randrange(1, 999))


async def quarantine_case(env, name, set_index, serial, gap, misses, errors):
    residents = [line_addr(set_index, tag) for tag in range(1, D.NUM_WAY + 1)]
    for resident in residents:
        await env.do(0, D.OP_LOAD, D.SIZE_64, resident + 8)
    await clear_error_state(env)
    cleared_at = env.cycle

    # one double flip in the same bank of every way, one way per cycle
    mask, syndrome = double_flip("cache_data")
    env.tolerance.cache_dbe_sets.add((set_index, QUARANTINE_BANK))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", QUARANTINE_BANK, spec.cache_row(set_index, way), mask)
    await env.run(cycles=D.NUM_WAY + 2)

    # some lines quarantined one at a time, then the rest read close together
    for count, resident in enumerate(residents[:serial], 1):
        answer = await env.do(count, D.OP_ADD, D.SIZE_64, resident, 1)
        require(answer.final[1] == D.ST_POISONED, f"{name}: ADD on a double flip answered "
                f"{answer.final[1:]}")
        for _ in range(100):
            if await env.read_reg("QUARANTINE_COUNT") == count:
                break
        else:
            errors.append(f"{name}: QUARANTINE_COUNT not {count} after {count} reads one at "
                          f"a time")
        env.log.info("%s: way %d quarantined %d cycles after its POISONED answer", name, count,
                     env.cycle - answer.final[0])
    together = []
    start = env.cycle + 2
    for index, resident in enumerate(residents[serial:]):
        requester = env.requester(10 + index, timeout=100000)

        def push(requester=requester, resident=resident):
            requester.push(D.OP_ADD, D.SIZE_64, resident, 1)
        env.at(start + index * gap, push)
        together.append(requester)
    if misses:
        env.at(start, lambda: push_set_traffic(env, set_index, residents))
    await env.run(until=lambda: all(r.all and r.all[-1].final for r in together),
                  max_cycles=400, what=f"{name}: reads close together")
    sent = [r.all[-1].sends[0] for r in together]
    for requester in together:
        answer = requester.all[-1]
        if answer.final[1] != D.ST_POISONED:
            errors.append(f"{name}: {answer.describe()} answered {answer.final[1:]}")
    env.log.info("%s: reads sent at %s, answered at %s", name, sent,
                 [r.all[-1].final[0] for r in together])
    await env.run(cycles=400)

    # Three ways quarantined and the last usable one refused. Beside misses a line may be
    # taken as a victim before its chain drains, so only the last way is certain.
    registers = await read_registers(env, ("QUARANTINE_COUNT", "UNCORR_COUNT", "CORR_COUNT",
                                           "ERR_LOG", "ERR_LOG_ROW", "COMPLETION_COUNT"))
    if misses:
        quarantined = registers["QUARANTINE_COUNT"]
        if quarantined > D.NUM_WAY - 1 or registers["UNCORR_COUNT"] < D.NUM_WAY:
            errors.append(f"{name}: QUARANTINE_COUNT {quarantined}, UNCORR_COUNT "
                          f"{registers['UNCORR_COUNT']}, at most {D.NUM_WAY - 1} and at "
                          f"least {D.NUM_WAY} expected")
    else:
        quarantined = D.NUM_WAY - 1
        compare(errors, f"{name}: QUARANTINE_COUNT", registers["QUARANTINE_COUNT"], quarantined)
        compare(errors, f"{name}: UNCORR_COUNT", registers["UNCORR_COUNT"], D.NUM_WAY)
    compare(errors, f"{name}: CORR_COUNT", registers["CORR_COUNT"], 0)
    compare(errors, f"{name}: ERR_LOG", registers["ERR_LOG"],
            err_log("cache_data", True, syndrome))
    row = registers["ERR_LOG_ROW"]
    if row >> D.WAY_W != QUARANTINE_BANK << D.SET_W | set_index:
        errors.append(f"{name}: ERR_LOG_ROW {row:#x} is not bank {QUARANTINE_BANK} of set "
                      f"{set_index}")
    executed = sum(1 for r in env.finals if r.final[0] > cleared_at)
    if not misses:
        compare(errors, f"{name}: COMPLETION_COUNT", registers["COMPLETION_COUNT"], executed)
        push_set_traffic(env, set_index, residents)
    try:
        await env.drain(max_cycles=60000)
    except TestFailure as failure:
        errors.append(f"{name}: traffic to set {set_index} did not complete "
                      f"(QUARANTINE_COUNT {await env.read_reg('QUARANTINE_COUNT')}): {failure}")
        return False
    after = await env.read_reg("QUARANTINE_COUNT")
    if after > D.NUM_WAY - 1 or (after != quarantined and not misses):
        errors.append(f"{name}: QUARANTINE_COUNT {after} after traffic, {quarantined} before")
    executed = sum(1 for r in env.finals if r.final[0] > cleared_at)
    compare(errors, f"{name}: COMPLETION_COUNT after traffic",
            await env.read_reg("COMPLETION_COUNT"), executed)
    return True


@cocotb.test()
async def test_quarantine_ways_together(dut):
    """Double flips in every way of a set in consecutive cycles, read by ADDs close
    together, leave exactly one usable way, and traffic to the set completes."""
    env = await make_env(dut, NAME, seed=92, options=OPTIONS)
    errors = []
    for name, set_index, serial, gap, misses in QUARANTINE_CASES:
        finished = await quarantine_case(env, name, set_index, serial, gap, misses, errors)
        if finished:
            await env.finish()
        await env.reset(cycles=8)
    raise_errors(env, errors)


# RANDOM DOUBLE FLIPS OUTSIDE THE CACHE

FLIP_REQUESTERS = 32
FLIP_PER_REQUESTER = 200
FLIP_COUNTER_SETS = range(1, 5)
FLIP_MIXED_SETS = range(16, 20)
FLIP_MIXED_TAGS = range(1, 7)            # six lines on four ways, so victims are written back
FLIP_FP_LINES = (line_addr(24, 1), line_addr(25, 1))
FLIP_BARRIERS = {20: 2, 21: 3, 22: 4, 23: 2, 24: 3, 25: 4}
FLIP_BARRIERS_HIT = 4                    # barriers whose row is flipped, at most
FLIP_GAP = (40, 120)
BACKPRESSURE = 0.1
DROUGHT_CYCLES = 80                      # m_hreq credits held back around a slot flip
DROUGHT_FLIP = 40
FLIP_RAMS = ("operand", "writeback", "barrier")
BEAT_GRANULES = 4
ALL_POISON = (1 << BEAT_GRANULES) - 1


def push_mixed_traffic(env, rng, requesters, generations):
    counters = [line_addr(s, 1, offset) for s in FLIP_COUNTER_SETS for offset in (0, 8)]
    for addr in counters:
        env.counter(addr)
    mixed = [line_addr(s, t) for s in FLIP_MIXED_SETS for t in FLIP_MIXED_TAGS]
    for requester in requesters:
        for _ in range(FLIP_PER_REQUESTER):
            pick = rng.random()
            if pick < 0.25:
                requester.push(D.OP_ADD, D.SIZE_64, rng.choice(counters), rng.randrange(1, 999))
            elif pick < 0.6:
                requester.push(*random_int_op(rng, mixed))
            elif pick < 0.7:
                size = rng.choice((D.SIZE_32, D.SIZE_64))
                nbytes = spec.SIZE_BYTES[size]
                addr = rng.choice(FLIP_FP_LINES) + nbytes * rng.randrange(64 // nbytes)
                requester.push(D.OP_FADD, size, addr, rng.getrandbits(8 * nbytes))
            elif pick < 0.82:
                addr = rng.choice(mixed) + 16 * rng.randrange(4)
                pair = rng.randrange(4) | rng.randrange(4) << 64
                requester.push(D.OP_CAS128, D.SIZE_128, addr,
                               pair | (rng.randrange(4) | rng.randrange(4) << 64) << 128)
            else:
                bar = rng.choice(sorted(FLIP_BARRIERS))
                if rng.random() < 0.2:
                    requester.push(D.OP_BAR_QUERY, D.SIZE_32, 0, bar)
                else:
                    requester.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, generations.operand(bar))


def barrier_of(request):
    return spec.barrier_fields(request.opnd)[0]


class DoubleFlips:
    """Double flips in the operand RAM, the writeback slots and the barrier table, each
    row at most once. Poisoned beats that leave the unit are matched to the flipped slot
    rows as they are sent."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.rows = {"operand": list(range(D.NUM_TRK)), "writeback": list(range(2 * D.NUM_MB))}
        for rows in self.rows.values():
            rng.shuffle(rows)
        self.flipped = {ram: {} for ram in FLIP_RAMS}     # row -> cycle
        self.barrier_flips = {}                           # barrier -> cycle
        self.slot_pending = set()                         # flipped rows not yet sent
        self.slot_new = []                                # (cycle, line, source, row)
        self.slot_hidden = 0                              # flipped beats sent already poisoned
        self.home_poison = {}                             # (line, granule) -> cycle stored
        self.errors = []
        self.logged = {ram: 0 for ram in FLIP_RAMS}
        self.acquired = {}                                # miss buffer -> line acquired
        self.drought = False
        home = env.home
        self.forward_hreq = home.on_hreq
        self.forward_snprsp = home.on_snprsp
        home.on_hreq = self.on_hreq
        home.on_snprsp = self.on_snprsp

    # WRITEBACK AND SNOOP DATA
    def on_hreq(self, cycle, fields):
        if fields["type"] == D.HREQ_ACQUIRE:
            self.acquired[fields["tag"]] = fields["line"]
        else:
            if fields["beat"] == 1:
                self.acquired.pop(fields["tag"], None)
            row = fields["tag"] << 1 | fields["beat"]
            self.beat_sent(cycle, fields["line"], fields["beat"], fields["poison"], row,
                           "WRITEBACK")
        self.forward_hreq(cycle, fields)

    def on_snprsp(self, cycle, fields):
        snoop = self.env.home.snoops.get(fields["id"])
        if fields["data_flag"] and snoop is not None:
            self.beat_sent(cycle, snoop[0], fields["beat"], fields["poison"], None, "snoop",
                           fields["dirty"])
        self.forward_snprsp(cycle, fields)

    def beat_sent(self, cycle, line, beat, poison, row, source, dirty=False):
        """A flipped slot row is settled by the first WRITEBACK beat sent from it: poisoned
        if the victim was in the slot when it was flipped, clean if a later read-out wrote
        over it. A snoop answered from a slot names no slot, so it is matched to any
        unsettled flipped row of its beat and settles none."""
        held = self.env.home.memory.line(line).poison >> (BEAT_GRANULES * beat) & ALL_POISON
        if row is not None:
            rows = [row] if row in self.slot_pending else []
            self.slot_pending.discard(row)
        else:
            rows = sorted(r for r in self.slot_pending if r & 1 == beat)
        if poison == ALL_POISON and held != ALL_POISON and rows:
            self.slot_new.append((cycle, line, source, rows[0]))
            stored = line in self.env.home.owned and (source == "WRITEBACK" or dirty)
            for granule in range(BEAT_GRANULES):
                self.env.tolerance.cache_dbe_lines.add((line, BEAT_GRANULES * beat + granule))
                if stored:
                    self.home_poison.setdefault((line, BEAT_GRANULES * beat + granule), cycle)
        elif poison == ALL_POISON and rows:
            self.slot_hidden += 1
        elif poison & ~held:
            self.errors.append(f"{source} of line {line:#x} beat {beat} sent with poison "
                               f"{poison:#x}, the home image holds {held:#x} and no flipped "
                               f"slot row explains it")

    # INJECTION
    def barrier_idle(self, bar):
        """No operation on the barrier in flight or answered lately, so nothing can write
        its row over the flip."""
        for requester in self.env.requesters.values():
            for request in requester.outstanding.values():
                if request.opc in BARRIER_OPS and request.sends and barrier_of(request) == bar:
                    return False
        return not any(request.opc in BARRIER_OPS and barrier_of(request) == bar
                       and request.final[0] > self.env.cycle - 16
                       for request in self.env.finals[-64:])

    def step(self):
        ram = self.rng.choice(FLIP_RAMS)
        if ram == "barrier":
            if len(self.barrier_flips) >= FLIP_BARRIERS_HIT:
                return
            bar = self.rng.choice(sorted(set(FLIP_BARRIERS) - set(self.barrier_flips)))
            if not self.barrier_idle(bar):
                return
            row = bar
            self.barrier_flips[bar] = self.env.cycle
        elif ram == "writeback":
            self.writeback_drought()
            return
        else:
            if not self.rows[ram]:
                return
            row = self.rows[ram].pop()
        data_width, check_width = {"operand": (D.OPND_W, D.OPND_CHECK_W),
                                   "writeback": (D.WB_DATA_W, D.WB_CHECK_W),
                                   "barrier": (D.BAR_DATA_W, D.BAR_CHECK_W)}[ram]
        self.flip(ram, row, data_width + check_width)

    def flip(self, ram, row, width):
        first, second = self.rng.sample(range(width), 2)
        self.flipped[ram][row] = self.env.cycle
        if ram == "writeback":
            self.slot_pending.add(row)
        self.env.inject(ram, 0, row, 1 << first | 1 << second)

    def writeback_drought(self):
        """A victim is read out into its slot just before its WRITEBACK leaves, so the
        m_hreq credits are held back for a while and a slot waiting to send is flipped."""
        if self.drought or not self.rows["writeback"]:
            return
        env = self.env
        self.drought = True
        started = env.cycle
        env.m_hreq.withhold_rate = 1.0
        env.m_hreq.max_hold = 10 ** 9

        def flip_waiting():
            granted = {line for cycle, line in env.home.grant_log[-16:] if cycle >= started}
            waiting = [tag << 1 | beat for tag, line in sorted(self.acquired.items())
                       if line in granted for beat in range(2)]
            waiting = [row for row in waiting if row in self.rows["writeback"]]
            row = self.rng.choice(waiting) if waiting else self.rows["writeback"][-1]
            self.rows["writeback"].remove(row)
            self.flip("writeback", row, D.WB_DATA_W + D.WB_CHECK_W)

        def end():
            env.m_hreq.withhold_rate = BACKPRESSURE
            env.m_hreq.max_hold = 16
            self.drought = False

        env.at(env.cycle + DROUGHT_FLIP, flip_waiting)
        env.at(env.cycle + DROUGHT_CYCLES, end)

    async def poll_log(self):
        """Every uncorrectable error logged must be in a row flipped before it."""
        value = await self.env.read_reg("ERR_LOG")
        if not value & 1:
            return
        row = await self.env.read_reg("ERR_LOG_ROW")
        await self.env.apb_write(spec.REG["ERR_LOG"], 1)
        ram = {code: name for name, code in LOG_RAM.items()}.get(value >> 4 & 0x7)
        if not value >> 1 & 1 or ram not in self.flipped or row not in self.flipped[ram]:
            self.errors.append(f"cycle {self.env.cycle}: ERR_LOG {value:#x} row {row:#x} "
                               f"matches no double flip made")
            return
        self.logged[ram] += 1


@cocotb.test()
async def test_random_double_flips(dut):
    """Double flips at random in the operand RAM, the writeback slots and the barrier
    table under mixed traffic, each reported as the specification says."""
    started = time.monotonic()
    env = await make_env(dut, NAME, seed=93, options=OPTIONS)
    rng = random.Random(93)
    for bar, members in FLIP_BARRIERS.items():
        await env.stage_barrier(bar, members)
    await clear_error_state(env)
    env.home.snoop_rate = 0.005
    env.set_backpressure(BACKPRESSURE)
    requesters = env.add_requesters(FLIP_REQUESTERS, timeout=3000)
    generations = BarrierGenerations(env, FLIP_BARRIERS)
    push_mixed_traffic(env, rng, requesters, generations)
    flips = DoubleFlips(env, rng)
    while any(r.busy() for r in env.requesters.values()):
        await env.run(cycles=rng.randrange(*FLIP_GAP))
        flips.step()
        await flips.poll_log()
        if env.cycle > 200000:
            raise TestFailure("double flip run did not finish in 200,000 cycles")
    traffic_cycles = env.cycle
    await env.drain()
    await env.sweep()
    await flips.poll_log()
    errors = list(flips.errors)

    # BARRIER TABLE
    # After its flip, every operation on a barrier reads the bad row and is answered
    # POISONED. Those answers leave the replay, because they change nothing.
    barrier_poisoned = []
    for request in [r for r in env.finals if r.opc in BARRIER_OPS]:
        flipped_at = flips.barrier_flips.get(barrier_of(request))
        poisoned = request.final[1] == D.ST_POISONED
        after = flipped_at is not None and request.final[0] > flipped_at
        if poisoned != after:
            errors.append(f"{request.describe()}: answered {request.final[1:]} at "
                          f"{request.final[0]}, barrier row flipped at {flipped_at}")
        if poisoned:
            if request.final[2] != spec.POISONED_VALUE:
                errors.append(f"{request.describe()}: POISONED with value {request.final[2]:#x}")
            barrier_poisoned.append(request)
    for request in barrier_poisoned:
        env.finals.remove(request)

    # OPERAND RAM
    # A POISONED atomic answered before the home image held poison in its granules lost its
    # operands. Each needs its own operand flip made while it was in the unit, and leaves
    # the replay.
    def granule_poisoned(request):
        offset = request.addr % 64
        answered = request.final[0]
        return any(flips.home_poison.get((request.line, granule), answered) < answered
                   for granule in range(offset // 8, (offset + request.nbytes - 1) // 8 + 1))

    operand_poisoned = [r for r in env.finals if r.opc in MEMORY_OPS
                        and r.final[1] == D.ST_POISONED and not granule_poisoned(r)]
    unmatched = sorted(flips.flipped["operand"].values())
    for request in sorted(operand_poisoned, key=lambda r: r.final[0]):
        arrived = min(cycle for _, cycle in request.deliveries)
        match = next((cycle for cycle in unmatched if arrived <= cycle <= request.final[0]),
                     None)
        if match is None:
            errors.append(f"{request.describe()}: POISONED at {request.final[0]} with no "
                          f"operand flip made while it was in the unit")
            continue
        unmatched.remove(match)
        if request.final[2] != spec.POISONED_VALUE:
            errors.append(f"{request.describe()}: POISONED with value {request.final[2]:#x}")
    for request in operand_poisoned:
        env.finals.remove(request)

    # An operand flip can also hit an atomic whose granule the home image already held
    # poisoned. rfa_err counts that error, but the answer is POISONED either way, so each
    # such request with an unmatched flip made while it was in the unit counts toward the
    # upper end only.
    operand_hidden = 0
    granule_answers = sorted((r for r in env.finals if r.opc in MEMORY_OPS
                              and r.final[1] == D.ST_POISONED and granule_poisoned(r)),
                             key=lambda r: r.final[0])
    for request in granule_answers:
        arrived = min(cycle for _, cycle in request.deliveries)
        match = next((cycle for cycle in unmatched if arrived <= cycle <= request.final[0]),
                     None)
        if match is not None:
            unmatched.remove(match)
            operand_hidden += 1

    # Counters in a granule that a slot flip poisoned have no final value to check
    for addr, size in list(env.counters):
        if env.tolerance.granule_allowed(line_of(addr), addr % 64 // 8):
            env.counters.remove((addr, size))
            env.log.info("counter %#x dropped from the sum check, its granule was poisoned",
                         addr)
    env.check()

    # REGISTERS
    registers = await read_registers(env, ("UNCORR_COUNT", "CORR_COUNT", "QUARANTINE_COUNT",
                                           "COMPLETION_COUNT", "IRQ_STATUS"))
    # A slot flip under a beat that already carried poison leaves no trace at the ports,
    # so those count toward the upper end only.
    low = len(operand_poisoned) + len(barrier_poisoned) + len(flips.slot_new)
    high = low + flips.slot_hidden + operand_hidden
    if not low <= registers["UNCORR_COUNT"] <= high:
        errors.append(f"UNCORR_COUNT {registers['UNCORR_COUNT']}, expected {low} to {high} "
                      f"from {len(operand_poisoned)} operand and {len(barrier_poisoned)} "
                      f"barrier POISONED answers, {len(flips.slot_new)} newly poisoned beats "
                      f"and {flips.slot_hidden} flipped beats sent poisoned already, and "
                      f"{operand_hidden} operand flips under granules poisoned already")
    compare(errors, "CORR_COUNT", registers["CORR_COUNT"], 0)
    compare(errors, "QUARANTINE_COUNT", registers["QUARANTINE_COUNT"], 0)
    compare(errors, "COMPLETION_COUNT", registers["COMPLETION_COUNT"],
            len(env.finals) + len(barrier_poisoned) + len(operand_poisoned))
    uncorr_cause = registers["IRQ_STATUS"] >> spec.IRQ["UNCORR"] & 1
    if uncorr_cause != bool(registers["UNCORR_COUNT"]) or registers["IRQ_STATUS"] & 1:
        errors.append(f"IRQ_STATUS {registers['IRQ_STATUS']:#x} with UNCORR_COUNT "
                      f"{registers['UNCORR_COUNT']} and no single flip")
    if not (operand_poisoned and barrier_poisoned and flips.slot_new):
        errors.append(f"a RAM had no flip that reached data: {len(operand_poisoned)} operand, "
                      f"{len(barrier_poisoned)} barrier, {len(flips.slot_new)} slot beats")
    text = (f"DOUBLE FLIPS: {sum(len(rows) for rows in flips.flipped.values())} made "
            f"({', '.join(f'{ram} {len(rows)}' for ram, rows in flips.flipped.items())}), "
            f"{len(operand_poisoned)} operand POISONED, {len(barrier_poisoned)} barrier "
            f"POISONED, {len(flips.slot_new)} beats newly poisoned and {flips.slot_hidden} "
            f"already poisoned from flipped slots, UNCORR_COUNT {registers['UNCORR_COUNT']}, "
            f"logged {flips.logged}, {len(env.finals)} executed in {traffic_cycles} cycles, "
            f"{time.monotonic() - started:.0f} s")
    env.log.info("%s", text)
    print(text, flush=True)
    raise_errors(env, errors)


# RESPONSE BOUND WITH SNOOPED WAYS

BOUND_LATENCY = 120
BOUND_SET = 50
BOUND_POISON_BANK = 7


async def starved_side_line(dut, seed, quarantine, deep_ops):
    """Hot lines snooped after every grant hold every usable way of a set, while a side
    line of the set waits for one."""
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(BOUND_LATENCY, BOUND_LATENCY))
    bound = spec.response_bound(BOUND_LATENCY, 1, quarantined=quarantine)
    usable = D.NUM_WAY
    if quarantine:
        await quarantine_three_ways(env, BOUND_SET, BOUND_POISON_BANK)
        usable = 1
    env.home.wb_ack_delay = (BOUND_LATENCY - 8, BOUND_LATENCY - 8)
    hot = [line_addr(BOUND_SET, 10 + index) for index in range(usable)]
    side = line_addr(BOUND_SET, 20)
    for addr in hot + [side]:
        env.counter(addr)

    def snoop_next_grant(cycle, line):
        if line in {line_of(addr) for addr in hot}:
            env.home.snoop_next_grant[line] = (D.SNP_INV_RET_DIRTY, 1)

    env.home.acquire_hooks.append(snoop_next_grant)
    start = len(env.finals)
    for index, requester in enumerate(env.add_requesters(7, first=1, timeout=100000)):
        for step in range(deep_ops):
            requester.push(D.OP_ADD, D.SIZE_64, hot[(index + step) % usable], 1 + step)
    side_requester = env.requester(8, timeout=100000)
    for step in range(40):
        side_requester.push(D.OP_ADD, D.SIZE_64, side, 1)
    try:
        await env.finish(bound=bound)
    finally:
        latencies = {}
        for request in env.finals[start:]:
            accepted = max(cycle for _, cycle in request.deliveries if cycle < request.final[0])
            kind = "side" if request.addr == side else "hot"
            latencies[kind] = max(latencies.get(kind, 0), request.final[0] - accepted)
        text = (f"BOUND response with {usable} usable way{'s' if usable > 1 else ''} held "
                f"by snooped chains: worst {latencies.get('hot', 0)} cycles on a hot line, "
                f"{latencies.get('side', 0)} on the side line, bound {bound} cycles, "
                f"{env.home.grants} grants, {env.home.snoop_count} snoops")
        env.log.info("%s", text)
        print(text, flush=True)


@cocotb.test()
async def test_bound_one_usable_way(dut):
    """One usable way held by a chain snooped after every grant."""
    await starved_side_line(dut, seed=94, quarantine=True, deep_ops=64)


@cocotb.test()
async def test_bound_four_snooped_ways(dut):
    """Four usable ways held by chains snooped after every grant."""
    await starved_side_line(dut, seed=95, quarantine=False, deep_ops=128)
