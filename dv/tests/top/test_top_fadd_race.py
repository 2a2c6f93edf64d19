import cocotb

from tb.defs import D
from tb.errors import single_flip
from tb.model import fadd, line_of
from tb.scenarios import line_addr, make_env
from tb import spec

from race_checks import (CURRENT, HomeChannel, Verdicts, arrival, leave_errors, require,
                         resolve, seed_line, serial_errors, serial_states)
from test_top_pipeline import NO_ACK, QUIET_TIMEOUT, Lines, Trial, warm

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1800)
NAME = "top_fadd_race"
OPTIONS = BENCH["parameters"]

SHORT_LATENCY = 24                       # home latency of every miss
FILL_SHIFT = 2                           # FADD behind the first GRANT beat of a LOAD miss
WAKE_WAIT = 200

FADD_RID = 1
FOLLOW_RID = 2
LOAD_RID = 3
CHECK_RID = 4
ARM_RID = 5
EVICT_RIDS = range(8, 16)

# WORDS OF A TRIAL LINE
# The FADD word sits in granule 2, so a CAS128 at 16 covers it and one at 32 covers
# the other granule used (5). The other line of the same bank uses granule 2 as well.
FADD_OFFSET = 16
OTHER_OFFSET = 40
FILL_LOAD_OFFSET = 56

START = {D.SIZE_32: 0x3FC00000, D.SIZE_64: 0x3FF8000000000000}         # 1.5
ADDEND = {D.SIZE_32: 0x40100000, D.SIZE_64: 0x4002000000000000}        # 2.25
SWAPPED = {D.SIZE_32: 0x40800000, D.SIZE_64: 0x4010000000000000}       # 4.0
SIZE_BYTES = {D.SIZE_32: 4, D.SIZE_64: 8}

FOLLOWERS = ("ADD", "LOAD", "CAS", "SWAP", "FADD", "CAS128", "MON_ARM")
TARGETS = ("same granule", "other granule", "other line")
GAPS = range(1, 9)
KINDS = {D.SNP_CLEAN_INV: "CLEAN_INV", D.SNP_INV_RET_DIRTY: "INV_RET_DIRTY"}


def follower(name, size):
    if name == "CAS128":
        return D.OP_CAS128, D.SIZE_128, CURRENT
    return {
        "ADD": (D.OP_ADD, size, 5),
        "LOAD": (D.OP_LOAD, size, 0),
        "CAS": (D.OP_CAS, size, CURRENT),
        "SWAP": (D.OP_SWAP, size, SWAPPED[size]),
        "FADD": (D.OP_FADD, size, ADDEND[size]),
        "MON_ARM": (D.OP_MON_ARM, size, 0),
    }[name]


def follower_addr(name, target, line, other):
    if target == "other line":
        return other + FADD_OFFSET
    if target == "same granule":
        return line + FADD_OFFSET
    return line + (32 if name == "CAS128" else OTHER_OFFSET)


async def start(dut, seed):
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(SHORT_LATENCY, SHORT_LATENCY))
    channel = HomeChannel(env)
    # No requester may send an ACK flit of its own, which would move a planned flit
    for rid in (0, CHECK_RID):
        env.requester(rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    return env, channel


def fresh_line(env, lines, size):
    addr = lines.take()
    seed_line(env, addr, SIZE_BYTES.get(size, 8), START.get(size, START[D.SIZE_64]))
    return addr


def wakes(env, rid, since):
    return [cycle for cycle, fields in env.events
            if fields["kind"] == D.EVT_WAKE and fields["rid"] == rid and cycle >= since]


async def grant_offset(env, lines):
    """Cycles from a LOAD miss on s_req to the first GRANT beat of its line."""
    addr = fresh_line(env, lines, D.SIZE_64)
    trial = Trial(env, "GRANT calibration")
    trial.request(0, LOAD_RID, D.OP_LOAD, D.SIZE_64, addr + FILL_LOAD_OFFSET, 0)
    await trial.settle()
    granted = [cycle for cycle, line in env.home.grant_log
               if line == line_of(addr) and cycle >= trial.base]
    require(granted, "the calibration miss was never granted")
    return granted[0] - trial.base


def fadd_offset(placement, first):
    """Planned offset of the FADD. On a line just filled it follows the first GRANT beat
    of a LOAD miss sent at offset 0."""
    return first + FILL_SHIFT if placement == "fill" else 0


def fill_load(placement, line):
    if placement != "fill":
        return []
    return [(0, LOAD_RID, D.OP_LOAD, D.SIZE_64, line + FILL_LOAD_OFFSET, 0)]


def fill_note(env, trial, addr, request):
    granted = [cycle for cycle, line in env.home.grant_log
               if line == line_of(addr) and cycle >= trial.base]
    if not granted or request is None or not request.deliveries:
        return ""
    return f"FADD at {arrival(request) - granted[0]:+d} from the GRANT"


# FADD THEN ANOTHER OPERATION

async def follow_trial(env, verdicts, lines, placement, first, name, target, gap):
    size = (D.SIZE_64, D.SIZE_32)[(gap + FOLLOWERS.index(name)) % 2]
    label = f"{placement}, FADD{8 * SIZE_BYTES[size]} then {name} on the {target}, gap {gap}"
    line = fresh_line(env, lines, size)
    other = fresh_line(env, lines, size) if target == "other line" else None
    if placement == "hit":
        await warm(env, line)
    if other is not None:
        await warm(env, other)
    images = {line_of(addr): env.home.memory.line(line_of(addr)).copy()
              for addr in (line, other) if addr is not None}

    trial = Trial(env, label)
    at = fadd_offset(placement, first)
    opc, follow_size, operand = follower(name, size)
    plan = fill_load(placement, line) + [
        (at, FADD_RID, D.OP_FADD, size, line + FADD_OFFSET, ADDEND[size]),
        (at + gap, FOLLOW_RID, opc, follow_size, follower_addr(name, target, line, other),
         operand)]
    operands = resolve(images, [(o, s, a, x) for _, _, o, s, a, x in plan])
    tags = [trial.request(offset, rid, o, s, a, value)
            for (offset, rid, o, s, a, _), value in zip(plan, operands)]
    await trial.settle()

    errors = trial.timing_errors()
    for image_line, image in images.items():
        errors += serial_errors(image, [r for r in trial.requests() if r.line == image_line])
    if name == "MON_ARM":
        errors += await disarm(env, trial, follower_addr(name, target, line, other))
    note = fill_note(env, trial, line, trial.find(tags[-2])) if placement == "fill" else ""
    verdicts.case(label, errors, note)


async def disarm(env, trial, addr):
    """A MON_ARM ordered behind the FADD must not be woken by it. A write by another
    requester then wakes it exactly once, which also disarms it for later trials."""
    errors = []
    early = wakes(env, FOLLOW_RID, trial.base)
    if early:
        errors.append(f"WAKE for the MON_ARM at {early}, before any write ordered after it")
    writer = await env.do(CHECK_RID, D.OP_ADD, D.SIZE_32, line_of(addr) * 64 + 60, 1)
    await env.run(until=lambda: wakes(env, FOLLOW_RID, trial.base), max_cycles=WAKE_WAIT,
                  what="WAKE after the disarming write")
    await env.run(cycles=20)
    late = wakes(env, FOLLOW_RID, trial.base)
    if len(late) != 1:
        errors.append(f"{len(late)} WAKEs after the disarming write, one expected")
    elif late[0] <= arrival(writer):
        errors.append(f"WAKE at {late[0]} ahead of the write at {arrival(writer)}")
    return errors


async def follow_sweep(dut, seed, placement):
    env, _ = await start(dut, seed)
    verdicts = Verdicts(env, f"FADD then an operation, {placement}")
    lines = Lines(range(0, 64), first_tag=1)
    first = await grant_offset(env, lines) if placement == "fill" else 0
    for name in FOLLOWERS:
        for target in TARGETS:
            for gap in GAPS:
                label = f"{name} on the {target}, gap {gap}"
                await verdicts.guard(label, follow_trial(env, verdicts, lines, placement,
                                                         first, name, target, gap))
    await verdicts.guard("end checks", env.finish())
    verdicts.close()


@cocotb.test()
async def test_fadd_then_op_hit(dut):
    """FADD on a held line, then ADD, LOAD, CAS, SWAP, FADD, CAS128 or MON_ARM from
    another requester 1 to 8 cycles later, on the same granule, the other granule of the
    line or the same bank of another line."""
    await follow_sweep(dut, 801, "hit")


@cocotb.test()
async def test_fadd_then_op_miss(dut):
    """The same with the FADD missing, so both execute right after the fill."""
    await follow_sweep(dut, 802, "miss")


@cocotb.test()
async def test_fadd_then_op_fill(dut):
    """The same with the FADD sent two cycles after the first GRANT beat of a LOAD
    miss on its line."""
    await follow_sweep(dut, 803, "fill")


# FADD AND A SNOOP

SNOOP_OFFSETS = range(0, 17)             # through the response cycle of a hit and past it
RESPONSE_OFFSETS = range(1, 6)


async def snoop_trial(env, verdicts, lines, channel, placement, anchor, offset, kind, chain):
    label = (f"{placement}, FADD{' and FADD' if chain else ''}, {KINDS[kind]} at {offset:+d} "
             f"from the {anchor}")
    line = fresh_line(env, lines, D.SIZE_64)
    if placement == "hit":
        await warm(env, line)
    image = env.home.memory.line(line_of(line)).copy()
    trial = Trial(env, label)
    fadd_tag = trial.request(0, FADD_RID, D.OP_FADD, D.SIZE_64, line + FADD_OFFSET,
                         ADDEND[D.SIZE_64])
    if chain:
        trial.request(1, FOLLOW_RID, D.OP_FADD, D.SIZE_64, line + FADD_OFFSET,
                      ADDEND[D.SIZE_64])
    sent = []

    def snoop():
        if env.home.snoop(env.cycle, line_of(line), kind):
            sent.append(env.cycle)

    if anchor == "request":
        env.at(trial.base + offset, snoop)
    elif anchor == "GRANT":
        env.home.snoop_next_grant[line_of(line)] = (kind, offset)
    else:
        await env.run(until=lambda: trial.find(fadd_tag) is not None
                      and trial.find(fadd_tag).final is not None,
                      max_cycles=2000, what=f"{label}: FADD response")
        env.at(env.cycle + offset, snoop)  # the response was seen in this cycle
    await trial.settle()

    errors = trial.timing_errors() + serial_errors(image, trial.requests())
    answers = [leave for leave in channel.of_line(line_of(line), trial.base)
               if leave.what == "snoop answer"]
    note = ""
    if anchor != "GRANT" and not sent:
        errors.append("the snoop was not sent, the home did not record the line as owned")
    if len(answers) != 1:
        errors.append(f"{len(answers)} snoop answers for the line, one expected")
    else:
        ordered = sorted(trial.requests(), key=arrival)
        more, count = leave_errors(answers[0], image, ordered)
        errors += more
        if count is not None:
            response = trial.find(fadd_tag).final[0]
            note = (f"answer holds {count} of {len(ordered)}, FADD response "
                    f"{response - answers[0].first:+d} from its first flit")
    verdicts.case(label, errors, note)


@cocotb.test()
async def test_fadd_then_snoop(dut):
    """CLEAN_INV and INV_RET_DIRTY of the FADD's line 0 to 16 cycles after a FADD hit
    (also with a second FADD one cycle behind it), 1 to 5 cycles after the FADD's
    response, and 0 to 16 cycles after the GRANT of a FADD miss. Whenever the FADD's
    response leaves before the first flit of the answer, the answer must carry the sum."""
    env, channel = await start(dut, 804)
    verdicts = Verdicts(env, "FADD and a snoop")
    lines = Lines(range(0, 64), first_tag=1)
    for kind in KINDS:
        for chain in (False, True):
            for offset in SNOOP_OFFSETS:
                label = f"{KINDS[kind]} {offset} from the request, chain {chain}"
                await verdicts.guard(label, snoop_trial(env, verdicts, lines, channel, "hit",
                                                        "request", offset, kind, chain))
        for offset in RESPONSE_OFFSETS:
            label = f"{KINDS[kind]} {offset} from the response"
            await verdicts.guard(label, snoop_trial(env, verdicts, lines, channel, "hit",
                                                    "response", offset, kind, False))
        for offset in SNOOP_OFFSETS:
            label = f"{KINDS[kind]} {offset} from the GRANT"
            await verdicts.guard(label, snoop_trial(env, verdicts, lines, channel, "miss",
                                                    "GRANT", offset, kind, False))
    await verdicts.guard("end checks", env.finish())
    verdicts.close()


# FADD AND ITS DUPLICATE

FROM_REQUEST_HIT = range(1, 21)          # through the response cycle of a hit and past it
FROM_REQUEST_MISS = (1, 2, 4, 8, 16, 24, 32, 40)
AFTER_RESPONSE = range(1, 6)


def send_copy(env, trial, tag, offset):
    """A copy of the request in the cycle base + offset. The requester model drops a
    queued resend when the final answer comes in, and that happens ahead of the s_req
    arbiter in the same cycle, so a copy due in the cycle of the response is queued
    again behind the answer."""
    due = trial.base + offset
    requester = env.requesters[FADD_RID]
    answer = requester.on_response

    def queue():
        request = trial.find(tag)
        if request is not None and request.sends and not any(
                item[0] is request for item in requester.send_queue):
            requester.send_queue.append((request, "resend"))

    def on_response(cycle, *fields):
        answer(cycle, *fields)
        if cycle == due:
            queue()

    env.at(due, queue)
    requester.on_response = on_response
    trial.copies.append((offset, tag))


async def duplicate_trial(env, verdicts, lines, placement, anchor, offset, size):
    label = (f"{placement}, FADD{8 * SIZE_BYTES[size]} copy at {offset:+d} from the "
             f"{anchor}")
    line = fresh_line(env, lines, size)
    addr = line + FADD_OFFSET
    if placement == "hit":
        await warm(env, line)
    image = env.home.memory.line(line_of(line)).copy()
    trial = Trial(env, label)
    fadd_tag = trial.request(0, FADD_RID, D.OP_FADD, size, addr, ADDEND[size])
    if anchor == "request":
        send_copy(env, trial, fadd_tag, offset)
    else:
        await env.run(until=lambda: trial.find(fadd_tag) is not None
                      and trial.find(fadd_tag).final is not None,
                      max_cycles=2000, what=f"{label}: FADD response")
        request = trial.find(fadd_tag)
        due = env.cycle + offset         # the response was seen in this cycle
        env.at(due, lambda: env.requesters[FADD_RID].send_queue.append((request, "resend")))
        trial.copies.append((due - trial.base, fadd_tag))
    await trial.settle()
    env.requesters[FADD_RID].__dict__.pop("on_response", None)

    request = trial.find(fadd_tag)
    errors = trial.timing_errors() + serial_errors(image, [request])
    answers = len(request.responses)
    copy = request.sends[-1] if len(request.sends) > 1 else None
    if copy is not None and copy >= request.final[0]:
        # The response is captured before it leaves, so the slot is DONE by then
        if answers != 2:
            errors.append(f"{answers} responses, a copy sent at or after the response "
                          f"must be replayed")
    elif answers not in (1, 2):
        errors.append(f"{answers} responses to the original and a copy in flight")
    check = await env.do(CHECK_RID, D.OP_LOAD, size, addr)
    expected = serial_states(image, [request])[-1].read(addr % 64, SIZE_BYTES[size])
    if check.final[1:] != (D.ST_OK, expected):
        errors.append(f"LOAD after the copy found {check.final[2]:#x}, one FADD gives "
                      f"{expected:#x}")
    verdicts.case(label, errors, f"{answers} responses")


@cocotb.test()
async def test_fadd_duplicate(dut):
    """A bit-exact copy of a FADD sent 1 to 20 cycles after a hit and at spread offsets
    after a miss, and 1 to 5 cycles after its response. A copy sent in or after the cycle
    of the response must be replayed with the same response, one sent earlier may be
    merged or replayed. A LOAD afterwards must see exactly one add."""
    env, _ = await start(dut, 805)
    verdicts = Verdicts(env, "FADD and its copy")
    lines = Lines(range(0, 64), first_tag=1)
    cases = ([("hit", "request", offset) for offset in FROM_REQUEST_HIT]
             + [("miss", "request", offset) for offset in FROM_REQUEST_MISS]
             + [(placement, "response", offset) for placement in ("hit", "miss")
                for offset in AFTER_RESPONSE])
    for size in (D.SIZE_64, D.SIZE_32):
        for placement, anchor, offset in cases:
            label = f"{placement} {anchor} {offset} size {size}"
            await verdicts.guard(label, duplicate_trial(env, verdicts, lines, placement,
                                                        anchor, offset, size))
    await verdicts.guard("end checks", env.finish())
    verdicts.close()


# FADD AND SET PRESSURE

EXTRA_MISSES = 4


async def eviction_trial(env, verdicts, channel, set_index, gap, size):
    label = f"FADD{8 * SIZE_BYTES[size]} then misses of four new lines of its set, gap {gap}"
    residents = [line_addr(set_index, tag) for tag in range(1, 5)]
    for addr in residents:
        seed_line(env, addr, SIZE_BYTES[size], START[size])
        await warm(env, addr)
    target = residents[0]
    image = env.home.memory.line(line_of(target)).copy()
    trial = Trial(env, label)
    trial.request(0, FADD_RID, D.OP_FADD, size, target + FADD_OFFSET, ADDEND[size])
    for index, rid in enumerate(EVICT_RIDS[:4]):
        trial.request(gap + index, rid, D.OP_ADD, D.SIZE_64, line_addr(set_index, 5 + index), 1)
    await trial.settle()
    extra = 0
    while not channel.of_line(line_of(target), trial.base) and extra < EXTRA_MISSES:
        await env.do(EVICT_RIDS[4], D.OP_ADD, D.SIZE_64, line_addr(set_index, 9 + extra), 1)
        await env.run(cycles=40)
        extra += 1

    errors = trial.timing_errors() + serial_errors(
        image, [r for r in trial.requests() if r.line == line_of(target)])
    leaves = channel.of_line(line_of(target), trial.base)
    note = f"{extra} more misses needed" if extra else ""
    if not leaves:
        errors.append(f"line {line_of(target):#x} was never written back")
    else:
        ordered = [r for r in trial.requests() if r.line == line_of(target)]
        more, _ = leave_errors(leaves[0], image, ordered)
        errors += more
        if leaves[0].what == "WRITEBACK" and not leaves[0].dirty:
            errors.append("the WRITEBACK after the FADD is clean")
    verdicts.case(label, errors, note)


@cocotb.test()
async def test_fadd_then_eviction(dut):
    """FADD on one line of a full set of clean lines, then misses of four new lines of
    the set from 1 to 8 cycles later. The line's WRITEBACK must be dirty and carry the sum."""
    env, channel = await start(dut, 806)
    verdicts = Verdicts(env, "FADD and set pressure")
    set_index = 0
    for size in (D.SIZE_64, D.SIZE_32):
        for gap in GAPS:
            label = f"gap {gap} size {size}"
            await verdicts.guard(label, eviction_trial(env, verdicts, channel, set_index, gap,
                                                       size))
            set_index += 1
    await verdicts.guard("end checks", env.finish())
    verdicts.close()


# MON_ARM THEN FADD

async def arm_trial(env, verdicts, lines, placement, first, target, gap):
    label = f"{placement}, MON_ARM then FADD on the {target}, gap {gap}"
    line = fresh_line(env, lines, D.SIZE_64)
    if placement == "hit":
        await warm(env, line)
    image = env.home.memory.line(line_of(line)).copy()
    trial = Trial(env, label)
    at = fadd_offset(placement, first)
    for offset, rid, opc, size, addr, operand in fill_load(placement, line):
        trial.request(offset, rid, opc, size, addr, operand)
    fadd_addr = line + (FADD_OFFSET if target == "same word" else OTHER_OFFSET)
    trial.request(at, ARM_RID, D.OP_MON_ARM, D.SIZE_64, line + FADD_OFFSET, 0)
    fadd_tag = trial.request(at + gap, FADD_RID, D.OP_FADD, D.SIZE_64, fadd_addr,
                         ADDEND[D.SIZE_64])
    await trial.settle()
    await env.run(until=lambda: wakes(env, ARM_RID, trial.base), max_cycles=WAKE_WAIT,
                  what=f"{label}: WAKE")
    await env.run(cycles=20)

    errors = trial.timing_errors() + serial_errors(image, trial.requests())
    seen = wakes(env, ARM_RID, trial.base)
    write = arrival(trial.find(fadd_tag))
    if len(seen) != 1:
        errors.append(f"{len(seen)} WAKEs, the FADD must wake the monitor once")
    elif seen[0] <= write:
        errors.append(f"WAKE at {seen[0]} ahead of the FADD at {write}")
    note = f"WAKE {seen[0] - write:+d} from the FADD" if len(seen) == 1 else ""
    verdicts.case(label, errors, note)


@cocotb.test()
async def test_arm_then_fadd(dut):
    """MON_ARM on a line, then a FADD on the armed word or on another granule of the line
    1 to 8 cycles later, on a held line, a missing line and a line just filled. Exactly
    one WAKE must follow the FADD (Requests, Monitors)."""
    env, _ = await start(dut, 807)
    verdicts = Verdicts(env, "MON_ARM then FADD")
    lines = Lines(range(0, 64), first_tag=1)
    first = await grant_offset(env, lines)
    for placement in ("hit", "miss", "fill"):
        for target in ("same word", "other granule"):
            for gap in GAPS:
                label = f"{placement} {target} gap {gap}"
                await verdicts.guard(label, arm_trial(env, verdicts, lines, placement, first,
                                                      target, gap))
    await verdicts.guard("end checks", env.finish())
    verdicts.close()


# FADD BESIDE THE SCRUB

SCRUB_SET = 0
SCRUB_INTERVALS = (1, 4)
FLIP_OFFSETS = range(0, 19)


async def scrub_trial(env, verdicts, line, interval, delay):
    label = f"SCRUB_INTERVAL {interval}, single flips {delay:+d} from the FADD"
    addr = line + FADD_OFFSET
    before = await env.do(CHECK_RID, D.OP_LOAD, D.SIZE_64, addr)
    mask, _ = single_flip("cache_data")

    def flip():
        for bank in range(D.NUM_BANK):
            for way in range(D.NUM_WAY):
                env.inject("cache_data", bank, spec.cache_row(SCRUB_SET, way), mask)

    trial = Trial(env, label)
    tag = trial.request(0, FADD_RID, D.OP_FADD, D.SIZE_64, addr, ADDEND[D.SIZE_64])
    env.at(trial.base + delay, flip)
    await trial.settle(extra=2 * D.NUM_WAY + 4 * interval)
    after = await env.do(CHECK_RID, D.OP_LOAD, D.SIZE_64, addr)

    errors = trial.timing_errors()
    old = before.final[2]
    expected = fadd(old, ADDEND[D.SIZE_64], 8)
    request = trial.find(tag)
    if request.final[1:] != (D.ST_OK, old):
        errors.append(f"FADD answered {request.final[1:]}, the word held {old:#x}")
    if after.final[1:] != (D.ST_OK, expected):
        errors.append(f"LOAD after the scrub found {after.final[2]:#x}, the FADD wrote "
                      f"{expected:#x}")
    verdicts.case(label, errors)


@cocotb.test()
async def test_fadd_beside_scrub(dut):
    """The only resident line of the cache, scrubbed every cycle or every fourth cycle,
    gets a FADD while single flips are injected into every row of its set 0 to 18 cycles
    after the FADD's flit. The scrub reads a line only when nothing is in flight on it,
    and it writes back the granules it corrects, so a FADD that frees its line before
    its write lands would be overwritten by the old value."""
    env, _ = await start(dut, 808)
    verdicts = Verdicts(env, "FADD beside the scrub")
    line = line_addr(SCRUB_SET, 1)
    seed_line(env, line, 8, START[D.SIZE_64])
    await warm(env, line)
    require(await env.apb_write(spec.REG["CTRL"], 1) == 0, "CTRL write answered PSLVERR")
    for interval in SCRUB_INTERVALS:
        require(await env.apb_write(spec.REG["SCRUB_INTERVAL"], interval) == 0,
                "SCRUB_INTERVAL write answered PSLVERR")
        for delay in FLIP_OFFSETS:
            label = f"interval {interval} delay {delay}"
            await verdicts.guard(label, scrub_trial(env, verdicts, line, interval, delay))
    corrected = await env.read_reg("CORR_COUNT")
    verdicts.case("CORR_COUNT after all trials", [] if corrected else
                  ["no flip was corrected"], f"{corrected} corrected")
    await env.apb_write(spec.REG["CTRL"], 0)
    await verdicts.guard("end checks", env.finish())
    verdicts.close()
