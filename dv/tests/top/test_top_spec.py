import random

import cocotb

from tb.defs import D
from tb.errors import clear_error_state, compare, err_log, hgnt_flit, home_log, raise_errors
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1800)
NAME = "top_spec"
OPTIONS = BENCH["parameters"]

CORR = 1 << spec.IRQ["CORR"]
HOME_ERR = 1 << spec.IRQ["HOME_ERR"]


def require(condition, message):
    if not condition:
        raise TestFailure(message)


# SECDED CODE (Errors and containment, SECDED code)

ROW_BITS = {
    "cache_data": (D.ROW_DATA_W, D.ROW_CHECK_W),
    "operand": (D.OPND_W, D.OPND_CHECK_W),
    "pool": (D.POOL_DATA_W, D.POOL_CHECK_W),
    "writeback": (D.WB_DATA_W, D.WB_CHECK_W),
    "barrier": (D.BAR_DATA_W, D.BAR_CHECK_W),
}


def hamming_position(index):
    """Position of data bit index: the index-th integer from 3 up that is no power of two."""
    position = 2
    for _ in range(index + 1):
        position += 1
        while position & (position - 1) == 0:
            position += 1
    return position


def flip(ram, data_bits=(), check_bits=()):
    """Row mask, expected SYNDROME and whether the read is uncorrectable, for these flips."""
    data_width, check_width = ROW_BITS[ram]
    hamming = check_width - 1
    mask = 0
    syndrome = 0
    for bit in data_bits:
        mask |= 1 << bit
        syndrome ^= hamming_position(bit)
    for bit in check_bits:
        mask |= 1 << (data_width + bit)
        if bit < hamming:
            syndrome ^= 1 << bit
    overall = (len(data_bits) + len(check_bits)) & 1
    return mask, overall << hamming | syndrome, not overall


def cache_log_row(bank, set_index, way):
    return bank << (D.SET_W + D.WAY_W) | spec.cache_row(set_index, way)


@cocotb.test()
async def test_secded_syndrome_every_ram(dut):
    """SYNDROME in ERR_LOG for flips of data and check bits, single and double, computed
    from the extended Hamming code of the specification."""
    env = await make_env(dut, NAME, seed=401, options=OPTIONS)
    errors = []
    rng = random.Random(401)

    # the two examples of the specification
    require(flip("cache_data", [0])[1] == 0x83, "model: bit 0 of a granule is not 0x83")
    require(flip("cache_data", [64])[1] == 0xC8, "model: the poison bit is not 0xC8")

    async def logged(case, ram, mask_syndrome, rows):
        _, syndrome, uncorrectable = mask_syndrome
        await env.run(cycles=8)
        compare(errors, f"{case}: ERR_LOG", await env.read_reg("ERR_LOG"),
                err_log(ram, uncorrectable, syndrome))
        row = await env.read_reg("ERR_LOG_ROW")
        if row not in rows:
            errors.append(f"{case}: ERR_LOG_ROW {row:#x} is not a row that was flipped")
        compare(errors, f"{case}: CORR_COUNT", await env.read_reg("CORR_COUNT"),
                int(not uncorrectable))
        compare(errors, f"{case}: UNCORR_COUNT", await env.read_reg("UNCORR_COUNT"),
                int(uncorrectable))

    # CACHE DATA
    # Each case has a set of its own with one resident line, so the three empty ways that
    # are flipped too are never read.
    data_width, check_width = ROW_BITS["cache_data"]
    hamming = check_width - 1
    cases = [
        ("data bit 0", [0], []),
        ("poison bit", [data_width - 1], []),
        ("random data bit", [rng.randrange(1, data_width - 1)], []),
        ("random check bit", [], [rng.randrange(hamming)]),
        ("overall parity bit", [], [hamming]),
        ("two data bits", rng.sample(range(data_width), 2), []),
        ("data and check bit", [rng.randrange(data_width)], [rng.randrange(hamming)]),
    ]
    for index, (case, data_bits, check_bits) in enumerate(cases):
        set_index = 8 + index
        bank = index % D.NUM_BANK
        addr = line_addr(set_index, 1, 8 * bank)
        await env.do(0, D.OP_LOAD, D.SIZE_64, addr)
        await clear_error_state(env)
        result = flip("cache_data", data_bits, check_bits)
        if result[2]:
            env.tolerance.cache_dbe_sets.add((set_index, bank))
        else:
            env.counter(addr)
        for way in range(D.NUM_WAY):
            env.inject("cache_data", bank, spec.cache_row(set_index, way), result[0])
        await env.run(cycles=D.NUM_WAY + 4)
        answer = await env.do(0, D.OP_ADD, D.SIZE_64, addr, 0)
        if result[2]:
            compare(errors, f"cache {case}: status", answer.final[1], D.ST_POISONED)
        await logged(f"cache {case} {data_bits} {check_bits}", "cache_data", result,
                     [cache_log_row(bank, set_index, way) for way in range(D.NUM_WAY)])

    # TRACKER OPERANDS, flipped while the ADD waits for its grant
    data_width, _ = ROW_BITS["operand"]
    for index, (case, data_bits) in enumerate((("single", [rng.randrange(data_width)]),
                                               ("double", rng.sample(range(data_width), 2)))):
        await clear_error_state(env)
        result = flip("operand", data_bits)
        target = line_addr(30, 1 + index)
        env.counter(target)
        requester = env.requester(4, timeout=100000)
        requester.push(D.OP_ADD, D.SIZE_64, target, 77)
        await env.run(cycles=20)
        request = requester.all[-1]
        require(request.deliveries and request.final is None,
                f"operand {case}: the ADD was not waiting for its grant at the flip")
        for entry in range(D.NUM_TRK):
            env.inject("operand", 0, entry, result[0])
        await env.run(until=lambda: request.final is not None, max_cycles=2000,
                      what=f"operand {case}")
        if result[2]:
            compare(errors, f"operand {case}: status", request.final[1], D.ST_POISONED)
            env.finals.remove(request)
        await logged(f"operand {case} {data_bits}", "operand", result, range(D.NUM_TRK))

    # RESPONSE POOL, flipped under a stored response and read by its replay
    raw = env.raw(9)
    original = raw.send(0, 0, D.OP_ADD, D.SIZE_64, line_addr(31, 1), 9)
    await env.run(until=lambda: original.final is not None, max_cycles=2000, what="original")
    data_width, _ = ROW_BITS["pool"]
    for copy in (0, 1):
        for case, data_bits in (("single", [rng.randrange(data_width)]),
                                ("double", rng.sample(range(data_width), 2))):
            await clear_error_state(env)
            result = flip("pool", data_bits)
            for entry in range(D.NUM_POOL):
                env.inject("pool", copy, entry, result[0])
            await env.run(cycles=D.NUM_POOL + 4)
            seen = len(original.responses)
            raw.resend(original)
            await env.run(until=lambda: len(original.responses) > seen, max_cycles=2000,
                          what=f"replay, pool copy {copy} {case}")
            if original.responses[-1][1:] != original.final[1:]:
                errors.append(f"pool copy {copy} {case}: replay {original.responses[-1][1:]}, "
                              f"original {original.final[1:]}")
            await logged(f"pool copy {copy} {case} {data_bits}", f"pool{copy}", result,
                         range(D.NUM_POOL))
            for entry in range(D.NUM_POOL):
                env.inject("pool", copy, entry, result[0])
            await env.run(cycles=D.NUM_POOL + 4)
    raw.send_ack(1)

    # BARRIER TABLE
    data_width, _ = ROW_BITS["barrier"]
    for bar, (case, data_bits) in ((42, ("single", [rng.randrange(data_width)])),
                                   (43, ("double", rng.sample(range(data_width), 2)))):
        await env.stage_barrier(bar, 3)
        await clear_error_state(env)
        result = flip("barrier", data_bits)
        env.inject("barrier", 0, bar, result[0])
        await env.run(cycles=4)
        query = await env.do(5, D.OP_BAR_QUERY, D.SIZE_32, 0, bar)
        if result[2]:
            compare(errors, f"barrier {case}: status", query.final[1], D.ST_POISONED)
            env.finals.remove(query)
        else:
            compare(errors, f"barrier {case}: status", query.final[1], D.ST_OK)
        await logged(f"barrier {case} {data_bits}", "barrier", result, [bar])
        if result[2]:
            # a staging write rewrites the bad row, so the model's barrier state holds again
            await env.stage_barrier(bar, 3)

    raise_errors(env, errors)
    await env.finish()


# QUARANTINE WRITE-BACK (Errors and containment, Quarantine)

SCAN_ROUND = D.NUM_SET * D.NUM_WAY  # one way per cycle
POLL_SLACK = 16                     # cycles between two QUARANTINE_COUNT reads, and more


async def quarantine_case(env, errors, set_index, bank, dirty):
    """One resident line with a double flip in one granule: its way is quarantined within
    a scan round of the read, and the line is written back at the next visit, one round
    later, with its dirty flag and poison bit."""
    case = f"quarantine {'dirty' if dirty else 'clean'} line"
    addr = line_addr(set_index, 1)
    line = line_of(addr)
    other = addr + 8 * ((bank + 1) % D.NUM_BANK)
    if dirty:
        await env.do(0, D.OP_ADD, D.SIZE_64, other, 5)
    else:
        await env.do(0, D.OP_LOAD, D.SIZE_64, other)
    await clear_error_state(env)
    before = await env.read_reg("QUARANTINE_COUNT")
    mask, _, _ = flip("cache_data", [3, 40])
    env.tolerance.cache_dbe_sets.add((set_index, bank))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", bank, spec.cache_row(set_index, way), mask)
    await env.run(cycles=D.NUM_WAY + 2)

    written = []
    env.home.writeback_hooks.append(
        lambda cycle, written_line: written.append(cycle) if written_line == line else None)
    answer = await env.do(0, D.OP_LOAD, D.SIZE_64, addr + 8 * bank)
    compare(errors, f"{case}: LOAD status", answer.final[1], D.ST_POISONED)
    read_at = answer.final[0]

    # quarantined within a round of the read
    while await env.read_reg("QUARANTINE_COUNT") == before:
        require(env.cycle - read_at < 4 * SCAN_ROUND, f"{case}: never quarantined")
    quarantined = env.cycle
    if quarantined - read_at > SCAN_ROUND + POLL_SLACK:
        errors.append(f"{case}: quarantined {quarantined - read_at} cycles after the read, "
                      f"one scan round is {SCAN_ROUND}")

    # still a hit until the write-back
    acquires = len(env.home.acquire_log)
    hit = await env.do(0, D.OP_LOAD, D.SIZE_64, other)
    if len(env.home.acquire_log) != acquires or written:
        errors.append(f"{case}: LOAD after the quarantine was not a hit before the write-back")
    compare(errors, f"{case}: LOAD status after the quarantine", hit.final[1], D.ST_OK)

    await env.run(until=lambda: written, max_cycles=4 * SCAN_ROUND, what=f"{case}: write-back")
    delay = written[0] - quarantined
    if not SCAN_ROUND - POLL_SLACK <= delay <= SCAN_ROUND + 4 * POLL_SLACK:
        errors.append(f"{case}: WRITEBACK {delay} cycles after QUARANTINE_COUNT rose, expected "
                      f"one scan round of {SCAN_ROUND} on an idle unit")
    await env.run(until=lambda: any(entry[1] == line for entry in env.home.writeback_log),
                  max_cycles=200, what=f"{case}: WRITEBACK beat 1")
    _, _, _, first, second = [entry for entry in env.home.writeback_log if entry[1] == line][-1]
    compare(errors, f"{case}: WRITEBACK dirty flag", first["dirty"], int(dirty))
    poison = first["poison"] | second["poison"] << 4
    compare(errors, f"{case}: WRITEBACK poison", poison, 1 << bank)

    # a later request acquires the line again into another way
    acquires = len(env.home.acquire_log)
    after = await env.do(0, D.OP_ADD, D.SIZE_64, other, 1)
    compare(errors, f"{case}: ADD after the write-back", after.final[1], D.ST_OK)
    if not any(entry[1] == line for entry in env.home.acquire_log[acquires:]):
        errors.append(f"{case}: ADD after the write-back did not acquire the line again")
    env.log.info("%s: quarantined %d cycles after the read, written back %d cycles later",
                 case, quarantined - read_at, delay)


@cocotb.test()
async def test_quarantine_writeback_timing(dut):
    """A quarantined way keeps its line for a scan round, then writes it back with its
    dirty flag and poison, clean or dirty, and the line is acquired again elsewhere."""
    env = await make_env(dut, NAME, seed=402, options=OPTIONS)
    errors = []
    await quarantine_case(env, errors, 50, 2, dirty=False)
    await quarantine_case(env, errors, 51, 5, dirty=True)
    compare(errors, "QUARANTINE_COUNT", await env.read_reg("QUARANTINE_COUNT"), 2)
    raise_errors(env, errors)
    await env.finish()


STREAM_REQUESTERS = 8
STREAM_OPS = 48     # per requester, about one per cycle on a hit
STREAM_START = 150  # cycles after the quarantine, so the stream covers the next visit


async def quarantined_line(env, errors, set_index, bank, case):
    """A resident line whose way has just been quarantined. Returns (address, cycle the
    count was seen to rise, list of WRITEBACK cycles of the line)."""
    addr = line_addr(set_index, 1)
    line = line_of(addr)
    other = addr + 8 * ((bank + 1) % D.NUM_BANK)
    await env.do(0, D.OP_ADD, D.SIZE_64, other, 5)
    before = await env.read_reg("QUARANTINE_COUNT")
    mask, _, _ = flip("cache_data", [3, 40])
    env.tolerance.cache_dbe_sets.add((set_index, bank))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", bank, spec.cache_row(set_index, way), mask)
    await env.run(cycles=D.NUM_WAY + 2)
    written = []
    env.home.writeback_hooks.append(
        lambda cycle, written_line: written.append(cycle) if written_line == line else None)
    answer = await env.do(0, D.OP_LOAD, D.SIZE_64, addr + 8 * bank)
    compare(errors, f"{case}: LOAD status", answer.final[1], D.ST_POISONED)
    while await env.read_reg("QUARANTINE_COUNT") == before:
        require(env.cycle - answer.final[0] < 4 * SCAN_ROUND, f"{case}: never quarantined")
    return other, env.cycle, written


@cocotb.test()
async def test_quarantine_writeback_deferred(dut):
    """A quarantined line whose chain holds work at the scan's next visit is written back a
    round later, and one that a snoop takes first leaves with the snoop answer and is not
    written back."""
    env = await make_env(dut, NAME, seed=405, options=OPTIONS)
    errors = []

    # BUSY CHAIN AT THE VISIT
    case = "quarantine with a busy chain"
    other, quarantined, written = await quarantined_line(env, errors, 54, 4, case)
    await env.run(cycles=STREAM_START)
    stream = env.add_requesters(STREAM_REQUESTERS, first=60, timeout=100000)
    for requester in stream:
        for step in range(STREAM_OPS):
            requester.push(D.OP_ADD, D.SIZE_64, other, 1 + step)
    await env.run(until=lambda: written, max_cycles=8 * SCAN_ROUND, what=f"{case}: write-back")
    await env.drain()
    requests = [r for requester in stream for r in requester.all]
    answers = sorted(r.final[0] for r in requests)
    visit = quarantined + SCAN_ROUND
    require(answers[0] < visit - POLL_SLACK and answers[-1] > visit + 4 * POLL_SLACK,
            f"{case}: the stream ran from {answers[0]} to {answers[-1]}, so it did not cover "
            f"the visit near {visit}")
    delay = written[0] - quarantined
    if delay < 2 * SCAN_ROUND - POLL_SLACK:
        errors.append(f"{case}: WRITEBACK {delay} cycles after the quarantine, while the "
                      f"chain held work at the visit one round after it")
    held = [r for r in requests if r.deliveries[0][1] < written[0] - POLL_SLACK
            and r.final[0] > written[0]]
    if len(held) > D.HOLD_OPS:
        errors.append(f"{case}: {len(held)} operations that arrived before the write-back "
                      f"were answered after it, the hold allows {D.HOLD_OPS}")
    env.log.info("%s: stream answered from %d to %d cycles after the quarantine, WRITEBACK "
                 "after %d", case, answers[0] - quarantined, answers[-1] - quarantined, delay)

    # SNOOP BEFORE THE WRITE-BACK
    case = "quarantine taken by a snoop"
    other, quarantined, written = await quarantined_line(env, errors, 55, 6, case)
    line = line_of(other)
    await env.run(cycles=SCAN_ROUND // 4)
    answered = len(env.home.snoop_log)
    require(env.home.snoop(env.cycle, line, D.SNP_INV_RET_DIRTY), f"{case}: snoop not sent")
    await env.run(until=lambda: any(entry[1] == line for entry in env.home.snoop_log[answered:]),
                  max_cycles=500, what=f"{case}: snoop answer")
    _, _, _, image = [entry for entry in env.home.snoop_log[answered:] if entry[1] == line][0]
    if image is None or image.poison != 1 << 6:
        errors.append(f"{case}: snoop answered with poison "
                      f"{None if image is None else image.poison}, expected granule 6 only")
    await env.run(cycles=3 * SCAN_ROUND)
    if written:
        errors.append(f"{case}: WRITEBACK of the line {written[0] - quarantined} cycles after "
                      f"the quarantine, after a snoop took it")

    compare(errors, "QUARANTINE_COUNT", await env.read_reg("QUARANTINE_COUNT"), 2)
    raise_errors(env, errors)
    await env.finish()


# BAR_STAGE AGAINST BARRIER OPERATIONS IN FLIGHT (Requests, Barrier operations)

STAGE_OFFSETS = range(-40, 4, 3)
BURST = (D.OP_BAR_ARRIVE, D.OP_BAR_ARRIVE, D.OP_BAR_QUERY, D.OP_BAR_ARRIVE, D.OP_BAR_ARRIVE)
BURST_RID = 40


class BarrierRow:
    def __init__(self, members):
        self.members = members
        self.arrivals = 0
        self.generation = 0
        self.staged = None
        self.releases = []

    def word(self, released=False):
        return spec.barrier_word(self.arrivals, self.generation, self.members, released)

    def stage(self, members):
        if self.arrivals == 0:
            self.members = members
            self.staged = None
        else:
            self.staged = members

    def apply(self, opc, generation):
        word = self.word()
        if opc == D.OP_BAR_QUERY:
            return D.ST_OK, word
        if generation != self.generation or self.members == 0:
            return D.ST_CMP_FAIL, word
        if self.arrivals + 1 < self.members:
            self.arrivals += 1
            return D.ST_OK, word
        self.releases.append(self.generation)
        self.generation = (self.generation + 1) % spec.BAR_GEN_MOD
        self.arrivals = 0
        if self.staged is not None:
            self.members = self.staged
            self.staged = None
        return D.ST_OK, word | 1 << 24


def stage_splits(requests, members, staged, releases):
    """Positions in s_req order at which the staging write explains every answer."""
    fits = []
    for split in range(len(requests) + 1):
        row = BarrierRow(members)
        answers = []
        for index, request in enumerate(requests):
            if index == split:
                row.stage(staged)
            answers.append(row.apply(request.opc, spec.barrier_fields(request.opnd)[1]))
        if split == len(requests):
            row.stage(staged)
        if answers == [r.final[1:] for r in requests] and row.releases == releases:
            fits.append(split)
    return fits


async def apb_offset(env):
    """Cycles from queueing an APB write to the step that sees its PREADY."""
    transfer = env.apb.queue(spec.REG["ERR_LOG"], 0, 0xF)
    start = env.cycle
    await env.run(until=lambda: transfer.done, max_cycles=64, what="APB calibration")
    return env.cycle - start


async def timed_write(env, name, data, event_offset, event):
    """Queue a register write and call event at the step event_offset after the one that
    sees PREADY. Returns (queue step, PREADY step)."""
    lead = await apb_offset(env)
    queued = env.cycle + 8 + max(0, -event_offset - lead)
    box = {}

    def start():
        box["transfer"] = env.apb.queue(spec.REG[name], data, 0xF)

    env.at(queued, start)
    env.at(queued + lead + event_offset, event)
    await env.run(until=lambda: "transfer" in box and box["transfer"].done, max_cycles=200,
                  what=f"timed write of {name}")
    done = env.cycle
    require(done == queued + lead, f"{name} write took {done - queued} cycles, calibrated "
                                   f"{lead}")
    require(not box["transfer"].slverr, f"{name} write answered PSLVERR")
    return queued, done


@cocotb.test()
async def test_bar_stage_against_operations_in_flight(dut):
    """A BAR_STAGE write placed among five barrier operations in flight: one serial
    point explains every answer and RELEASE, operations answered before its setup phase
    come before it, and operations arriving after its PREADY cycle come after it."""
    env = await make_env(dut, NAME, seed=403, options=OPTIONS)
    errors = []
    splits = {}
    requesters = env.add_requesters(len(BURST), first=BURST_RID, timeout=100000)
    for index, offset in enumerate(STAGE_OFFSETS):
        bar = 70 + index
        await env.stage_barrier(bar, 3)
        await env.run(cycles=64)
        first_request = len(env.finals)
        events_before = len(env.events)

        def burst(bar=bar):
            for requester, opc in zip(requesters, BURST):
                requester.push(opc, D.SIZE_32, 0, bar)

        queued, done = await timed_write(env, "BAR_STAGE", bar | 2 << 8, offset, burst)
        await env.run(until=lambda: len(env.finals) - first_request >= len(BURST),
                      max_cycles=2000, what=f"barrier {bar}: burst")
        await env.run(cycles=64)
        requests = [r for r in env.finals[first_request:]
                    if spec.barrier_fields(r.opnd)[0] == bar]
        require(len(requests) == len(BURST) and not any(r.retries for r in requests),
                f"barrier {bar}: burst answered RETRY or lost ({len(requests)} answers)")
        requests.sort(key=lambda r: r.deliveries[0][0])
        releases = [f["gen"] for _, f in env.events[events_before:]
                    if f["kind"] == D.EVT_RELEASE and f["bar"] == bar]
        fits = stage_splits(requests, 3, 2, releases)
        before = sum(1 for r in requests if r.final[0] <= queued)
        after = sum(1 for r in requests if r.deliveries[0][1] > done)
        allowed = [split for split in fits if before <= split <= len(requests) - after]
        arrivals = [r.deliveries[0][1] - done for r in requests]
        if not allowed:
            errors.append(f"barrier {bar}: no serial point of the BAR_STAGE write explains "
                          f"the answers {[r.final[1:] for r in requests]} and releases "
                          f"{releases} (flits at {arrivals} cycles from PREADY, {before} "
                          f"answered before the setup phase, {after} after PREADY, fits "
                          f"{fits})")
            continue
        split = allowed[0]
        splits[offset] = split
        position = (requests[split - 1].deliveries[0][0] if split
                    else requests[0].deliveries[0][0] - 1)
        env.barrier_stages.append((position, bar, 2))
        env.log.info("barrier %d: flits at %s cycles from PREADY, staging write fits after "
                     "%s of %d operations", bar, arrivals, allowed, len(requests))
    require(len(set(splits.values())) > 1 or errors,
            f"the staging write fell at one point for every offset: {splits}")
    raise_errors(env, errors)
    await env.finish()


# ERRORS IN THE CYCLE OF A CLEAR (Registers)

CLEAR_OFFSETS = range(-16, 3)
FIRST_SET, SECOND_SET, LOG_BANK = 52, 53, 1


def step_of(outcomes, what):
    """Smallest offset from which every outcome is True, for a sweep that has one step."""
    ordered = sorted(outcomes.items())
    values = [value for _, value in ordered]
    if values != sorted(values) or not values[-1] or values[0]:
        raise TestFailure(f"{what}: outcomes by offset are not one step: {ordered}")
    return next(offset for offset, value in ordered if value)


async def flip_and_read(env, set_index, rid, later=False):
    """Single flip in one granule of the set's resident line, then an ADD of zero on it.
    With later, the ADD is left to the returned hook."""
    mask, _, _ = flip("cache_data", [7])
    for way in range(D.NUM_WAY):
        env.inject("cache_data", LOG_BANK, spec.cache_row(set_index, way), mask)
    await env.run(cycles=D.NUM_WAY + 2)
    addr = line_addr(set_index, 1, 8 * LOG_BANK)
    requester = env.requester(rid)
    if not later:
        return await env.do(rid, D.OP_ADD, D.SIZE_64, addr, 0)
    return lambda: requester.push(D.OP_ADD, D.SIZE_64, addr, 0)


async def sram_clear_sweep(env, register, value, outcome):
    results = {}
    for offset in CLEAR_OFFSETS:
        await clear_error_state(env)
        await flip_and_read(env, FIRST_SET, 1)
        event = await flip_and_read(env, SECOND_SET, 2, later=True)
        requester = env.requesters[2]
        sent = len(requester.all)
        _, done = await timed_write(env, register, value, offset, event)
        await env.run(until=lambda: len(requester.all) > sent and requester.all[-1].final,
                      max_cycles=500, what=f"{register} sweep ADD")
        arrived = requester.all[-1].deliveries[0][1]
        await env.run(cycles=32)
        results[arrived - done] = await outcome()
    return results


async def home_clear_sweep(env, register, value, outcome):
    results = {}
    for offset in CLEAR_OFFSETS:
        # Nothing leaves the unit in this sweep, so its watchdog restarts at every offset
        env.last_progress = env.cycle
        await clear_error_state(env)
        env.home.out.append((hgnt_flit(D.HGNT_WB_ACK, 5), None))
        await env.run(cycles=32)
        sent = {}

        def event():
            sent["cycle"] = env.cycle
            env.home.out.append((hgnt_flit(D.HGNT_WB_ACK, 6), None))

        require(env.s_hgnt.credits == D.HGNT_CREDITS, "s_hgnt credits not back")
        _, done = await timed_write(env, register, value, offset, event)
        await env.run(cycles=32)
        results[sent["cycle"] - done] = await outcome()
    return results


@cocotb.test()
async def test_error_in_cycle_of_log_clear(dut):
    """Errors swept across the cycle of a W1C clear. An error found in the cycle of the
    clear is logged and keeps its IRQ cause, where a counter loses the event of its
    clearing cycle, so the log and IRQ steps must sit one offset before the counter's.
    HOME_ERR_LOG and its cause must step at the same offset."""
    env = await make_env(dut, NAME, seed=404, options=OPTIONS)
    for set_index in (FIRST_SET, SECOND_SET):
        await env.do(0, D.OP_LOAD, D.SIZE_64, line_addr(set_index, 1))
    second_rows = {cache_log_row(LOG_BANK, SECOND_SET, way) for way in range(D.NUM_WAY)}
    errors = []

    async def second_logged():
        log = await env.read_reg("ERR_LOG")
        row = await env.read_reg("ERR_LOG_ROW")
        if log & 1 and row in second_rows:
            return True
        if not log & 1:
            return False
        errors.append(f"ERR_LOG {log:#x} row {row:#x} after the clear names neither the "
                      f"second error nor nothing")
        return False

    async def corr_cause():
        return bool(await env.read_reg("IRQ_STATUS") & CORR)

    async def counted():
        count = await env.read_reg("CORR_COUNT")
        if count > 1:
            errors.append(f"CORR_COUNT {count} after one error past the clear")
        return count == 1

    log_results = await sram_clear_sweep(env, "ERR_LOG", 1, second_logged)
    cause_results = await sram_clear_sweep(env, "IRQ_STATUS", CORR, corr_cause)
    count_results = await sram_clear_sweep(env, "CORR_COUNT", 0, counted)

    expected_home = home_log("s_hgnt", "unexpected", D.HGNT_WB_ACK, 0, 6)

    async def home_logged():
        log = await env.read_reg("HOME_ERR_LOG")
        if log == expected_home:
            return True
        if not log & 1:
            return False
        errors.append(f"HOME_ERR_LOG {log:#x} after the clear names neither the second error "
                      f"nor nothing")
        return False

    async def home_cause():
        return bool(await env.read_reg("IRQ_STATUS") & HOME_ERR)

    home_log_results = await home_clear_sweep(env, "HOME_ERR_LOG", 1, home_logged)
    home_cause_results = await home_clear_sweep(env, "IRQ_STATUS", HOME_ERR, home_cause)

    steps = {}
    for name, results in (("ERR_LOG", log_results), ("IRQ CORR", cause_results),
                          ("CORR_COUNT", count_results), ("HOME_ERR_LOG", home_log_results),
                          ("IRQ HOME_ERR", home_cause_results)):
        try:
            steps[name] = step_of(results, name)
        except TestFailure as failure:
            errors.append(str(failure))
    env.log.info("first offset from PREADY that keeps the new error: %s", steps)
    if {"ERR_LOG", "CORR_COUNT"} <= set(steps) and steps["ERR_LOG"] != steps["CORR_COUNT"] - 1:
        errors.append(f"ERR_LOG keeps an error from offset {steps['ERR_LOG']}, CORR_COUNT "
                      f"counts one from {steps['CORR_COUNT']}: the error found in the cycle of "
                      f"the clear must be logged, where the counter loses it")
    if {"ERR_LOG", "IRQ CORR"} <= set(steps) and steps["ERR_LOG"] != steps["IRQ CORR"]:
        errors.append(f"ERR_LOG keeps an error from offset {steps['ERR_LOG']}, the CORR cause "
                      f"from {steps['IRQ CORR']}")
    if ({"HOME_ERR_LOG", "IRQ HOME_ERR"} <= set(steps)
            and steps["HOME_ERR_LOG"] != steps["IRQ HOME_ERR"]):
        errors.append(f"HOME_ERR_LOG keeps an error from offset {steps['HOME_ERR_LOG']}, the "
                      f"HOME_ERR cause from {steps['IRQ HOME_ERR']}")
    raise_errors(env, errors)
    await env.finish()
