import random

import cocotb

from tb.defs import D
from tb.env import Env
from tb.flits import HGNT, REQ
from tb.links import Drive, TestFailure, read_int
from tb.model import line_of, status_name
from tb.requester import Request
from tb.scenarios import line_addr, random_int_op
from tb import spec
from test_top_credit_sync import SyncCorruption, as_request_bits, warm_up

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_trace"
OPTIONS = BENCH["parameters"]

NEVER = 10 ** 7
QUIET = 10 ** 6          # requester timer that never fires within a test
SETTLE = 200
SEQ_MOD = 1 << D.SEQ_W


def require(condition, message):
    if not condition:
        raise TestFailure(message)


async def make_env(dut, seed, **kwargs):
    env = Env(dut, seed=seed, options=OPTIONS, bench=NAME, **kwargs)
    await env.start()
    return env


class DropNext:
    """Fabric that drops the next count flits of one channel, SYNC included."""

    def __init__(self):
        self.count = 0
        self.dropped = 0
        self.flipped = 0
        self.drop_rate = 0.0
        self.flip_rate = 0.0

    def apply(self, flit, par, width, parity_width, is_sync=False):
        if self.count:
            self.count -= 1
            self.dropped += 1
            return None
        return flit, par


class FlipNext:
    """Fabric that flips one parity bit of each of the next count flits, SYNC included."""

    def __init__(self):
        self.count = 0
        self.dropped = 0
        self.flipped = 0
        self.drop_rate = 0.0
        self.flip_rate = 0.0

    def apply(self, flit, par, width, parity_width, is_sync=False):
        if self.count:
            self.count -= 1
            self.flipped += 1
            return flit, par ^ 1
        return flit, par


class DropThenMisread:
    """s_req fabric that drops credited flits, then flips two opcode bits of the next SYNC
    so that it reads as an ADD with good parity."""

    def __init__(self):
        self.dropping = 0
        self.armed = False
        self.misread = None
        self.dropped = 0
        self.flipped = 0
        self.drop_rate = 0.0
        self.flip_rate = 0.0

    def apply(self, flit, par, width, parity_width, is_sync=False):
        if not is_sync:
            if self.dropping:
                self.dropping -= 1
                self.dropped += 1
                return None
            return flit, par
        if self.armed:
            self.armed = False
            self.misread = flit >> D.REQ_SEQ_LSB & (SEQ_MOD - 1)
            flit ^= 1 << D.REQ_OPC_LSB | 1 << (D.REQ_OPC_LSB + 4)
        return flit, par


# HELPERS

def send_variant(env, raw, request, **changes):
    """Put a copy of request on s_req with some fields changed. The copy counts as a
    copy of request, so its answers are judged against the original."""
    fields = dict(rid=request.rid, seq=request.seq, ack=request.ack % SEQ_MOD, opc=request.opc,
                  size=request.size, addr=request.addr, opnd=request.opnd)
    fields.update(changes)
    original = request.flit
    request.flit = REQ.pack(**fields)
    raw.resend(request)

    def restore():
        if not any(item[0] is request for item in raw.send_queue):
            request.flit = original
            return True
        return False
    return restore


async def sent(env, restore, what):
    await env.run(until=restore, max_cycles=400, what=what)


def wakes(env, rid):
    return [cycle for cycle, fields in env.events
            if fields["kind"] == D.EVT_WAKE and fields["rid"] == rid]


def barrier(bar, generation):
    return bar | generation << 8


async def snoop_and_wait(env, addr, kind):
    line = line_of(addr)
    require(env.home.snoop(env.cycle, line, kind), f"line {line:#x} is not owned, no snoop sent")
    await env.run(until=lambda: line not in env.home.snoop_line, max_cycles=2000,
                  what=f"snoop answer for line {line:#x}")
    return env.rules.snoop_answer_log[-1]


# DIRTY FLAG AND WRITES OF AN EQUAL VALUE

@cocotb.test()
async def test_dirty_flag_equal_value_writes(dut):
    """An OK atomic writes even an equal value and makes the line dirty. Reads, failed
    and poisoned atomics leave it clean, and CLEAN_INV returns data only when dirty."""
    env = await make_env(dut, 801, home_latency=(24, 24))
    env.poison(line_addr(13, 1))
    writer = 1
    cases = []

    async def case(label, set_index, ops, snoop, data, dirty):
        addr = line_addr(set_index, 1)
        for opc, size, offset, opnd in ops:
            operand = opnd(addr) if callable(opnd) else opnd
            await env.do(writer, opc, size, addr + offset, operand)
        await env.run(cycles=20)
        _, _, flag, answer_dirty = await snoop_and_wait(env, addr, snoop)
        cases.append((label, flag, answer_dirty, data, dirty))

    async def current(addr):
        return (await env.do(writer, D.OP_LOAD, D.SIZE_64, addr)).final[2]

    load = (D.OP_LOAD, D.SIZE_64, 0, 0)
    await case("LOAD, CLEAN_INV", 1, [load], D.SNP_CLEAN_INV, 0, 0)
    await case("LOAD, INV_RET_DIRTY", 2, [load], D.SNP_INV_RET_DIRTY, 1, 0)
    await case("MON_ARM, CLEAN_INV", 3, [(D.OP_MON_ARM, D.SIZE_64, 8, 0)], D.SNP_CLEAN_INV, 0, 0)
    await case("ADD 0, CLEAN_INV", 4, [(D.OP_ADD, D.SIZE_64, 0, 0)], D.SNP_CLEAN_INV, 1, 1)
    await case("ADD 0, INV_RET_DIRTY", 5, [(D.OP_ADD, D.SIZE_32, 4, 0)],
               D.SNP_INV_RET_DIRTY, 1, 1)
    await case("AND all ones", 6, [(D.OP_AND, D.SIZE_64, 16, (1 << 64) - 1)],
               D.SNP_CLEAN_INV, 1, 1)

    swap_addr = line_addr(7, 1)
    old = await current(swap_addr)
    await case("SWAP of the value held", 7, [(D.OP_SWAP, D.SIZE_64, 0, old)],
               D.SNP_CLEAN_INV, 1, 1)
    cas_addr = line_addr(8, 1)
    old = await current(cas_addr)
    await case("passing CAS of the value held", 8, [(D.OP_CAS, D.SIZE_64, 0, old | old << 64)],
               D.SNP_CLEAN_INV, 1, 1)
    fail_addr = line_addr(9, 1)
    old = await current(fail_addr)
    await case("failing CAS", 9, [(D.OP_CAS, D.SIZE_64, 0, (old ^ 1) | 3 << 64)],
               D.SNP_CLEAN_INV, 0, 0)
    await case("SMIN with the largest signed value", 10,
               [(D.OP_SMIN, D.SIZE_64, 0, (1 << 63) - 1)], D.SNP_CLEAN_INV, 1, 1)
    await case("ADD on a poisoned granule", 13, [(D.OP_ADD, D.SIZE_64, 0, 1)],
               D.SNP_CLEAN_INV, 0, 0)

    # written, taken by a snoop, granted again: the new grant is clean
    regrant = line_addr(11, 1)
    await env.do(writer, D.OP_ADD, D.SIZE_64, regrant, 0)
    await snoop_and_wait(env, regrant, D.SNP_CLEAN_INV)
    await case("granted again after a snoop", 11, [load], D.SNP_CLEAN_INV, 0, 0)

    errors = []
    for label, flag, answer_dirty, data, dirty in cases:
        if (flag, answer_dirty) != (data, dirty):
            errors.append(f"{label}: snoop answered with data flag {flag} dirty "
                          f"{answer_dirty}, expected {data} and {dirty}")

    # EVICTIONS
    # Five lines in set 20, one written with an equal value, then misses to four more
    # lines one at a time, so every WRITEBACK names the miss buffer that evicted it.
    written = set()
    for tag in range(1, 5):
        addr = line_addr(20, tag)
        await env.do(writer, D.OP_LOAD, D.SIZE_64, addr)
        if tag % 2:
            await env.do(writer, D.OP_ADD, D.SIZE_64, addr, 0)
            written.add(line_of(addr))
    for tag in range(5, 9):
        acquires = len(env.rules.acquires)
        writebacks = len(env.rules.writebacks)
        await env.do(writer, D.OP_LOAD, D.SIZE_64, line_addr(20, tag))
        await env.run(cycles=60)
        new_acquires = env.rules.acquires[acquires:]
        new_writebacks = env.rules.writebacks[writebacks:]
        if len(new_acquires) != 1 or len(new_writebacks) != 1:
            errors.append(f"miss of tag {tag} in a full set: {len(new_acquires)} acquires and "
                          f"{len(new_writebacks)} writebacks, one of each expected")
            continue
        _, acquire_tag, _, _ = new_acquires[0]
        _, writeback_tag, victim, flag = new_writebacks[0]
        if writeback_tag != acquire_tag:
            errors.append(f"WRITEBACK of victim {victim:#x} has tag {writeback_tag}, the miss "
                          f"buffer that evicted it has tag {acquire_tag}")
        if flag != (victim in written):
            errors.append(f"WRITEBACK of line {victim:#x} dirty {flag}, the line was "
                          f"{'written' if victim in written else 'only read'} since its grant")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} dirty-flag errors, first: {errors[:1]}")
    await env.finish()


# DUPLICATES

@cocotb.test()
async def test_duplicate_fields_not_compared(dut):
    """Copies with another operand, opcode, size or address are merged or replayed by
    their (rid, seq) alone, never executed and never answered PROTOCOL_ERROR."""
    env = await make_env(dut, 802, home_latency=(120, 120))
    addr = line_addr(30, 1)
    await env.do(1, D.OP_LOAD, D.SIZE_64, addr)
    before = await env.read_reg("PROT_ERR_COUNT")

    # DONE sequence, copies replayed
    raw = env.raw(20)
    original = raw.send(0, 0, D.OP_ADD, D.SIZE_64, addr, 5)
    await env.run(until=lambda: original.final is not None, max_cycles=2000, what="original")
    variants = [dict(opnd=0x100), dict(opc=D.OP_SWAP, opnd=7), dict(opc=25),
                dict(size=3), dict(addr=addr + 4), dict(opc=D.OP_BAR_ARRIVE, addr=0)]
    for changes in variants:
        await sent(env, send_variant(env, raw, original, **changes), f"copy {changes}")
        await env.run(cycles=60)
    require(len(original.responses) == 1 + len(variants),
            f"{len(variants)} changed copies of a DONE sequence got "
            f"{len(original.responses) - 1} replays ({original.history()})")

    # IN_FLIGHT sequence on a missing line, copies merged
    miss = line_addr(31, 1)
    raw2 = env.raw(21)
    flight = raw2.send(0, 0, D.OP_ADD, D.SIZE_64, miss, 9)
    await env.run(until=lambda: flight.sends, max_cycles=100, what="original on the miss")
    for changes in (dict(opnd=0x1000), dict(opc=25), dict(opc=D.OP_SWAP, opnd=1 << 40)):
        await sent(env, send_variant(env, raw2, flight, **changes), f"in-flight copy {changes}")
    await env.run(until=lambda: flight.final is not None, max_cycles=2000, what="miss answered")
    await env.run(cycles=SETTLE)
    require(len(flight.responses) == 1,
            f"three changed copies of an in-flight request gave {len(flight.responses)} "
            f"responses, the original's one expected ({flight.history()})")
    after = await env.read_reg("PROT_ERR_COUNT")
    require(after == before, f"PROT_ERR_COUNT rose by {after - before} for copies that "
                             f"must be merged or replayed")
    raw.send_ack(1)
    raw2.send_ack(1)
    await env.finish()


# ACK RULES

@cocotb.test()
async def test_ack_applied_every_outcome(dut):
    """The ack of every flit is applied whatever happens to the flit. A bad ack and a
    PROTOCOL_ERROR in one flit count twice, an ack past the open slots stops at the
    window, and an ack behind base is ignored."""
    env = await make_env(dut, 803, home_latency=(120, 120))
    resident = line_addr(33, 1)
    await env.do(1, D.OP_LOAD, D.SIZE_64, resident)
    errors = []

    async def prot_err_delta(start, what, expected):
        await env.run(cycles=20)
        count = await env.read_reg("PROT_ERR_COUNT")
        if count - start != expected:
            errors.append(f"{what}: PROT_ERR_COUNT rose by {count - start}, {expected} expected")
        return count

    count = await env.read_reg("PROT_ERR_COUNT")

    # bad ack and outside window in one flit
    raw = env.raw(30)
    first = raw.send(0, 0, D.OP_ADD, D.SIZE_64, line_addr(34, 1), 3)
    await env.run(until=lambda: first.sends, max_cycles=100, what="sequence 0")
    both = raw.send(9, 1, D.OP_ADD, D.SIZE_64, resident, 1, expect_error=True)
    await env.run(until=lambda: both.final is not None and first.final is not None,
                  max_cycles=2000, what="window error with a bad ack")
    count = await prot_err_delta(count, "bad ack with a sequence outside the window", 2)
    raw.resend(first)
    await env.run(until=lambda: len(first.responses) >= 2, max_cycles=400,
                  what="replay of sequence 0 after the bad ack")

    # ack past the eight open slots
    raw = env.raw(31)
    done = [raw.send(seq, 0, D.OP_ADD, D.SIZE_64, resident + 8, 1) for seq in range(8)]
    await env.run(until=lambda: all(r.final is not None for r in done), max_cycles=2000,
                  what="eight DONE sequences")
    raw.send_ack(10)
    count = await prot_err_delta(count, "ack 10 with sequences 0 to 7 DONE", 1)
    late = raw.send(7, 8, D.OP_ADD, D.SIZE_64, resident + 8, 1, expect_error=True)
    nxt = raw.send(8, 8, D.OP_ADD, D.SIZE_64, resident + 8, 1)
    await env.run(until=lambda: late.final is not None and nxt.final is not None,
                  max_cycles=2000, what="sequences 7 and 8 after the ack")
    if nxt.final[1] != D.ST_OK:
        errors.append(f"sequence 8 after base moved to 8 answered {status_name(nxt.final[1])}")
    count = await prot_err_delta(count, "copy of released sequence 7", 1)

    # stale acks, behind base and equal to it
    raw.send_ack(3)
    raw.send_ack(9)
    count = await prot_err_delta(count, "ack 3 behind base 8, then ack 9 over DONE 8", 0)

    # ack of a flit answered PROTOCOL_ERROR releases DONE slots
    raw = env.raw(32)
    done = [raw.send(seq, 0, D.OP_ADD, D.SIZE_64, resident + 16, 1) for seq in range(4)]
    await env.run(until=lambda: all(r.final is not None for r in done), max_cycles=2000,
                  what="four DONE sequences")
    bad = raw.send(4, 4, 25, D.SIZE_64, resident + 16, 1, expect_error=True)
    await env.run(until=lambda: bad.final is not None, max_cycles=400, what="bad opcode")
    count = await prot_err_delta(count, "bad opcode with a good ack", 1)
    behind = raw.send(0, 4, D.OP_ADD, D.SIZE_64, resident + 16, 1, expect_error=True)
    await env.run(until=lambda: behind.final is not None, max_cycles=400,
                  what="copy of released sequence 0")
    count = await prot_err_delta(count, "copy of sequence 0 released by a bad opcode's ack", 1)
    again = raw.send(4, 4, D.OP_ADD, D.SIZE_64, resident + 16, 1)
    await env.run(until=lambda: again.final is not None, max_cycles=400, what="sequence 4")
    if again.final[1] != D.ST_OK:
        errors.append(f"sequence 4 reused after its PROTOCOL_ERROR answered "
                      f"{status_name(again.final[1])}")
    raw.send_ack(5)
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} ack errors, first: {errors[:1]}")
    await env.finish()


# MISS TIMEOUT

async def wait_retries(env, requests, what, max_cycles=3000):
    await env.run(until=lambda: all(r.retries for r in requests), max_cycles=max_cycles,
                  what=what)


def acquire_cycles(env, line, credit=None):
    return [cycle for cycle, _, acquired, flag in env.rules.acquires
            if acquired == line and (credit is None or flag == credit)]


def release(requesters):
    for requester in requesters:
        requester.backoff = (1, 4)
        requester.hold_until = 0


@cocotb.test()
async def test_miss_timeout_timing(dut):
    """RETRY answers come MISS_TIMEOUT cycles after the ACQUIRE_UNIQUE, or after the
    resend that follows CREDIT_GRANT. A late fill with an empty chain stays resident,
    a resend joins the kept chain, and MISS_TIMEOUT = 0 turns the timeout off."""
    env = await make_env(dut, 804, home_latency=(24, 24))
    env.bound_skipped = "miss timeouts are provoked"
    timeout = 300
    slack = 64
    errors = []
    await env.apb_write(spec.REG["MISS_TIMEOUT"], timeout)
    await env.apb_write(spec.REG["IRQ_STATUS"], 0x3F)

    def waiting(first, count, addr, opnd=1):
        requesters = [env.requester(first + index, timeout=QUIET, backoff=(NEVER, NEVER))
                      for index in range(count)]
        for requester in requesters:
            requester.push(D.OP_ADD, D.SIZE_64, addr, opnd)
        return requesters

    def check_window(label, start, requests):
        env.log.info("%s: RETRY %s cycles after the timed acquire", label,
                     [request.retries[0] - start for request in requests])
        for request in requests:
            seen = request.retries[0] - start
            if not timeout < seen <= timeout + slack:
                errors.append(f"{label}: RETRY {seen} cycles after the acquire it times, "
                              f"expected after {timeout} and within {timeout + slack}")

    # first acquire timed, late fill keeps the line
    addr = line_addr(40, 1)
    line = line_of(addr)
    env.counter(addr)
    env.home.delay_for_line[line] = 2 * timeout - 60
    requesters = waiting(40, 3, addr)
    await env.run(cycles=4)
    requests = [r.all[-1] for r in requesters]
    await wait_retries(env, requests, "RETRY after the first acquire")
    check_window("plain acquire", acquire_cycles(env, line)[0], requests)
    status = await env.read_reg("IRQ_STATUS")
    if not status >> spec.IRQ["MISS_TIMEOUT"] & 1:
        errors.append(f"IRQ_STATUS {status:#x} without MISS_TIMEOUT after the timeout")
    grants = env.home.grants
    await env.run(until=lambda: env.home.grants > grants and not env.home.out,
                  max_cycles=2 * timeout, what="late grant")
    await env.run(cycles=60)
    release(requesters)
    await env.drain()
    if len(acquire_cycles(env, line)) != 1:
        errors.append(f"resends after a late fill of an empty chain acquired the line again "
                      f"({len(acquire_cycles(env, line))} acquires)")

    # resends before the late grant join the kept chain
    addr = line_addr(41, 1)
    line = line_of(addr)
    env.counter(addr)
    env.home.delay_for_line[line] = 2 * timeout - 60
    requesters = waiting(44, 2, addr)
    await env.run(cycles=4)
    requests = [r.all[-1] for r in requesters]
    await wait_retries(env, requests, "RETRY before the resends")
    release(requesters)
    await env.drain()
    if len(acquire_cycles(env, line)) != 1:
        errors.append(f"resends that arrived before the late grant acquired the line "
                      f"{len(acquire_cycles(env, line))} times, once expected")
    for request in requests:
        if len(request.retries) != 1:
            errors.append(f"{request.describe()}: {len(request.retries)} RETRY answers, one "
                          f"from the timeout expected")

    # credited resend restarts the timer
    addr = line_addr(42, 1)
    line = line_of(addr)
    env.counter(addr)
    env.home.retry_rate = 1.0
    env.home.credit_delay = (150, 150)

    def hold_credited(cycle, acquired):
        if acquired == line and env.home.retry_rate and len(acquire_cycles(env, line)) > 1:
            env.home.delay_for_line[line] = 2 * timeout - 100
            env.home.retry_rate = 0.0
    env.home.acquire_hooks.append(hold_credited)
    requesters = waiting(48, 2, addr)
    await env.run(cycles=4)
    requests = [r.all[-1] for r in requesters]
    await wait_retries(env, requests, "RETRY after the credited resend")
    env.home.acquire_hooks.remove(hold_credited)
    first, credited = acquire_cycles(env, line, 0), acquire_cycles(env, line, 1)
    if len(first) != 1 or len(credited) != 1:
        errors.append(f"acquires of the refused line: {first} and credited {credited}")
    else:
        if credited[0] - first[0] >= timeout:
            errors.append(f"credited resend {credited[0] - first[0]} cycles after the first "
                          f"acquire, the case needs less than {timeout}")
        check_window("credited resend", credited[0], requests)
    release(requesters)
    await env.drain()

    # zero turns the timeout off
    await env.apb_write(spec.REG["MISS_TIMEOUT"], 0)
    await env.apb_write(spec.REG["IRQ_STATUS"], 0x3F)
    addr = line_addr(43, 1)
    env.counter(addr)
    env.home.delay_for_line[line_of(addr)] = 5 * timeout
    requesters = waiting(52, 2, addr)
    await env.drain()
    retried = [r.all[-1].describe() for r in requesters if r.all[-1].retries]
    if retried:
        errors.append(f"RETRY with MISS_TIMEOUT 0: {retried}")
    status = await env.read_reg("IRQ_STATUS")
    if status >> spec.IRQ["MISS_TIMEOUT"] & 1:
        errors.append(f"IRQ_STATUS {status:#x} shows MISS_TIMEOUT with the timeout off")
    retries = await env.read_reg("RETRY_COUNT")
    if retries != env.stats["retries"]:
        errors.append(f"RETRY_COUNT {retries}, {env.stats['retries']} RETRY answers seen")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} miss-timeout errors, first: {errors[:1]}")
    await env.finish()


def held_requesters(env, first, count, addr):
    """Requesters that send one ADD each and hold any resend until released."""
    requesters = [env.requester(first + index, timeout=QUIET, backoff=(NEVER, NEVER))
                  for index in range(count)]
    for requester in requesters:
        requester.push(D.OP_ADD, D.SIZE_64, addr, 1)
    return requesters


async def timeout_cause(env):
    return await env.read_reg("IRQ_STATUS") >> spec.IRQ["MISS_TIMEOUT"] & 1


@cocotb.test()
async def test_miss_timeout_while_parked(dut):
    """The home node answers RETRY at once and holds the CREDIT_GRANT for two timeouts.
    The count runs while the buffer is parked, so the waiting entries are answered RETRY
    MISS_TIMEOUT cycles after the ACQUIRE_UNIQUE, before the credited resend."""
    env = await make_env(dut, 822, home_latency=(24, 24))
    env.bound_skipped = "miss timeouts are provoked"
    timeout = 300
    slack = 64
    errors = []
    await env.apb_write(spec.REG["MISS_TIMEOUT"], timeout)
    await env.apb_write(spec.REG["IRQ_STATUS"], 0x3F)

    addr = line_addr(44, 1)
    line = line_of(addr)
    env.counter(addr)
    env.home.retry_rate = 1.0
    env.home.credit_delay = (2 * timeout, 2 * timeout)
    requesters = held_requesters(env, 56, 3, addr)
    await env.run(until=lambda: env.home.retried, max_cycles=400, what="home RETRY")
    env.home.retry_rate = 0.0
    requests = [r.all[-1] for r in requesters]
    await wait_retries(env, requests, "RETRY while parked")

    first = acquire_cycles(env, line, 0)
    require(len(first) == 1, f"acquires of the refused line: {first}")
    require(not acquire_cycles(env, line, 1),
            "the credited resend left before the timeout, the case needs it later")
    delays = [request.retries[0] - first[0] for request in requests]
    env.log.info("RETRY %s cycles after the acquire, parked since the home RETRY", delays)
    for request, delay in zip(requests, delays):
        if not timeout < delay <= timeout + slack:
            errors.append(f"{request.describe()}: RETRY {delay} cycles after the acquire, "
                          f"expected after {timeout} and within {timeout + slack} while "
                          f"parked")
    if not await timeout_cause(env):
        errors.append("IRQ_STATUS without MISS_TIMEOUT after the timeout while parked")
    await env.apb_write(spec.REG["IRQ_STATUS"], 1 << spec.IRQ["MISS_TIMEOUT"])

    release(requesters)
    await env.drain()
    credited = acquire_cycles(env, line, 1)
    if len(credited) != 1 or len(acquire_cycles(env, line)) != 2:
        errors.append(f"acquires {acquire_cycles(env, line)}, credited {credited}: one of "
                      f"each expected")
    for request in requests:
        if len(request.retries) != 1:
            errors.append(f"{request.describe()}: {len(request.retries)} RETRY answers, one "
                          f"from the timeout expected")
    if await timeout_cause(env):
        errors.append("MISS_TIMEOUT set again after the credited resend and its grant")
    retries = await env.read_reg("RETRY_COUNT")
    if retries != len(requests):
        errors.append(f"RETRY_COUNT {retries}, {len(requests)} RETRY answers expected")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} errors, first: {errors[:1]}")
    await env.finish()


@cocotb.test()
async def test_miss_timeout_once_per_allocation(dut):
    """A miss times out before the home node answers it RETRY. After the CREDIT_GRANT the
    acquire is resent, and its grant comes two timeouts later. The buffer times out only
    once: resends and a new request on its chain get no RETRY, and the MISS_TIMEOUT cause
    is not set again."""
    env = await make_env(dut, 823, home_latency=(24, 24))
    env.bound_skipped = "miss timeouts are provoked"
    timeout = 300
    errors = []
    await env.apb_write(spec.REG["MISS_TIMEOUT"], timeout)
    await env.apb_write(spec.REG["IRQ_STATUS"], 0x3F)

    addr = line_addr(45, 1)
    line = line_of(addr)
    env.counter(addr)
    env.home.retry_rate = 1.0
    env.home.credit_delay = (40, 40)
    env.home.delay_for_line[line] = timeout + 100

    def hold_credited(cycle, acquired):
        if acquired == line and acquire_cycles(env, line, 1):
            env.home.delay_for_line[line] = 2 * timeout
            env.home.retry_rate = 0.0
    env.home.acquire_hooks.append(hold_credited)
    requesters = held_requesters(env, 60, 3, addr)
    await env.run(cycles=4)
    requests = [r.all[-1] for r in requesters]
    await wait_retries(env, requests, "RETRY from the timeout")
    require(not env.home.retried and not acquire_cycles(env, line, 1),
            "the home RETRY came before the timeout, the case needs it later")
    if not await timeout_cause(env):
        errors.append("IRQ_STATUS without MISS_TIMEOUT after the first timeout")
    await env.apb_write(spec.REG["IRQ_STATUS"], 1 << spec.IRQ["MISS_TIMEOUT"])
    release(requesters)

    await env.run(until=lambda: acquire_cycles(env, line, 1), max_cycles=2 * timeout,
                  what="credited resend")
    env.home.acquire_hooks.remove(hold_credited)
    late = env.requester(63, timeout=QUIET, backoff=(NEVER, NEVER))
    late.push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.run(until=lambda: late.all and late.all[-1].sends, max_cycles=100,
                  what="new request behind the credited resend")
    requests.append(late.all[-1])
    grants = env.home.grants
    await env.run(until=lambda: env.home.grants > grants, max_cycles=4 * timeout,
                  what="grant of the credited resend")
    resent = acquire_cycles(env, line, 1)[0]
    granted = env.home.grant_log[-1][0]
    env.log.info("acquire at %d, RETRY answers at %s, credited resend at %d, grant at %d",
                 acquire_cycles(env, line, 0)[0], [r.retries[0] for r in requests[:-1]],
                 resent, granted)
    require(granted - resent > timeout + 60,
            f"grant {granted - resent} cycles after the credited resend, the case needs "
            f"more than one timeout")
    release([late])
    await env.drain()

    first = acquire_cycles(env, line, 0)
    if len(first) != 1 or len(acquire_cycles(env, line, 1)) != 1:
        errors.append(f"acquires {acquire_cycles(env, line)}: one plain and one credited "
                      f"expected")
    for request in requests:
        expected = 1 if request is not requests[-1] else 0
        if len(request.retries) != expected:
            errors.append(f"{request.describe()}: {len(request.retries)} RETRY answers, "
                          f"{expected} expected")
    if await timeout_cause(env):
        errors.append("MISS_TIMEOUT set a second time before the grant")
    retries = await env.read_reg("RETRY_COUNT")
    if retries != len(requesters):
        errors.append(f"RETRY_COUNT {retries}, {len(requesters)} RETRY answers expected "
                      f"from one timeout")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} errors, first: {errors[:1]}")
    await env.finish()


# REPLAY OF A RELEASED SLOT

async def spend_rsp_credits(env, rid, addr):
    spare = env.raw(rid)
    filler = spare.send(0, 0, D.OP_LOAD, D.SIZE_64, addr)
    await env.run(until=lambda: filler.final is not None, max_cycles=2000, what="spare request")
    env.m_rsp.withhold_rate = 1.0
    env.m_rsp.max_hold = NEVER
    for _ in range(env.m_rsp.unit_credits):
        spare.resend(filler)
    await env.run(until=lambda: env.m_rsp.unit_credits == 0 and not spare.send_queue,
                  max_cycles=400, what="m_rsp credits spent")
    return spare


@cocotb.test()
async def test_replay_survives_slot_reuse(dut):
    """A replay waits for m_rsp while an ack releases its slot and the next window puts
    a new sequence there. The replay still carries the stored response, and the new
    sequence executes once with its own."""
    env = await make_env(dut, 805, home_latency=(24, 24))
    env.bound_skipped = "m_rsp credits are withheld on purpose"
    errors = []
    for case, (rid, via_ack) in enumerate(((60, False), (62, True))):
        addr = line_addr(50 + case, 1)
        await env.do(1, D.OP_LOAD, D.SIZE_64, addr)
        raw = env.raw(rid)
        original = raw.send(0, 0, D.OP_ADD, D.SIZE_64, addr, 0x11)
        await env.run(until=lambda: original.final is not None, max_cycles=2000,
                      what="original")
        spare = await spend_rsp_credits(env, rid + 1, addr + 32)
        raw.resend(original)
        if via_ack:
            raw.send_ack(1)
        reuse = raw.send(8, 1, D.OP_SWAP, D.SIZE_64, addr, 0x22)
        await env.run(until=lambda: not raw.send_queue, max_cycles=400, what="copy and reuse")
        await env.run(cycles=60)
        env.m_rsp.withhold_rate = 0.0
        env.m_rsp.max_hold = 16
        await env.run(until=lambda: reuse.final is not None and len(original.responses) >= 2,
                      max_cycles=2000, what="replay and the reused slot")
        await env.run(cycles=SETTLE)
        label = "ACK flit then sequence 8" if via_ack else "sequence 8 with ack 1"
        if len(original.responses) != 2:
            errors.append(f"{label}: sequence 0 has {len(original.responses)} responses, the "
                          f"original and one replay expected")
        elif original.responses[1][1:] != original.final[1:]:
            errors.append(f"{label}: replay {original.responses[1][1:]}, stored "
                          f"{original.final[1:]}")
        expected = (original.final[2] + 0x11) % (1 << 64)
        if reuse.final[1:] != (D.ST_OK, expected):
            errors.append(f"{label}: sequence 8 answered {status_name(reuse.final[1])} "
                          f"{reuse.final[2]:#x}, OK {expected:#x} expected")
        if len(reuse.responses) != 1:
            errors.append(f"{label}: sequence 8 has {len(reuse.responses)} responses")
        raw.send_ack(9)
        spare.send_ack(1)
        await env.run(cycles=40)
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} replay errors, first: {errors[:1]}")
    await env.finish()


async def wave(env, requests, what):
    await env.run(until=lambda: all(r.final is not None or r.retries for r in requests),
                  max_cycles=4000, what=what)
    refused = [r.describe() for r in requests if r.retries]
    require(not refused, f"{what}: RETRY for {refused[:3]}")


@cocotb.test()
async def test_queued_replay_keeps_entry_in_full_pool(dut):
    """With every pool entry taken, a replay waits for m_rsp while a flit's ack releases
    its slot and the same flit asks for a pool entry. The entry is still taken by the
    queued replay, so the replay must carry the stored response whatever the flit gets."""
    env = await make_env(dut, 816, home_latency=(24, 24))
    env.bound_skipped = "m_rsp credits are withheld on purpose"
    lines = [line_addr(set_index, 1) for set_index in range(1, 5)]
    for addr in lines:
        env.counter(addr)
        await env.do(1, D.OP_LOAD, D.SIZE_64, addr)
    await env.run(cycles=100)

    # FILL
    # 24 full windows take 192 entries, the last one with 65 free, then 64 bases.
    window_rids = range(20, 44)
    base_rids = range(44, 108)
    for first in range(window_rids.start, window_rids.stop, 5):
        requests = [env.raw(rid).send(seq, 0, D.OP_ADD, D.SIZE_64, lines[(rid + seq) % 4], 1)
                    for rid in range(first, min(first + 5, window_rids.stop))
                    for seq in range(D.WINDOW)]
        await wave(env, requests, "window fill")
    for first in range(base_rids.start, base_rids.stop, 32):
        requests = [env.raw(rid).send(0, 0, D.OP_ADD, D.SIZE_64, lines[rid % 4], 1)
                    for rid in range(first, min(first + 32, base_rids.stop))]
        await wave(env, requests, "base fill")
    await env.run(cycles=SETTLE)
    probe = env.raw(108).send(0, 0, D.OP_ADD, D.SIZE_64, lines[0], 1)
    await env.run(until=lambda: probe.responses, max_cycles=400, what="probe")
    require(probe.responses[0][1] == D.ST_RETRY,
            f"a base request with every entry taken answered "
            f"{status_name(probe.responses[0][1])}, RETRY expected")

    # QUEUED REPLAY
    filler = env.raw(44).all[0]
    target = env.raw(45).all[0]
    env.m_rsp.withhold_rate = 1.0
    env.m_rsp.max_hold = NEVER
    for _ in range(env.m_rsp.unit_credits):
        env.raw(44).resend(filler)
    await env.run(until=lambda: env.m_rsp.unit_credits == 0 and not env.raw(44).send_queue,
                  max_cycles=400, what="m_rsp credits spent")
    env.raw(45).resend(target)
    second = env.raw(45).send(1, 1, D.OP_SWAP, D.SIZE_64, lines[2] + 8, 0x5A)
    await env.run(until=lambda: not env.raw(45).send_queue, max_cycles=400, what="flits sent")
    await env.run(cycles=60)
    env.m_rsp.withhold_rate = 0.0
    env.m_rsp.max_hold = 16
    await env.run(until=lambda: len(target.responses) >= 2 and second.responses,
                  max_cycles=2000, what="replay and the new sequence")
    errors = []
    replay = target.responses[1][1:]
    if replay != target.final[1:]:
        errors.append(f"replay {status_name(replay[0])} {replay[1]:#x}, stored "
                      f"{status_name(target.final[1])} {target.final[2]:#x}")
    env.log.info("sequence 1 behind the queued replay answered %s",
                 status_name(second.responses[0][1]))

    # RELEASE
    for rid in window_rids:
        env.raw(rid).send_ack(D.WINDOW)
    for rid in base_rids:
        if rid != 45:
            env.raw(rid).send_ack(1)
    await env.run(until=lambda: not any(env.raw(rid).send_queue
                                        for rid in list(window_rids) + list(base_rids)),
                  max_cycles=2000, what="release ACKs")
    await env.run(cycles=40)
    for request in (second, probe):
        if request.final is None:
            env.raw(request.rid).resend(request)
    await env.drain()
    env.raw(45).send_ack(2)
    env.raw(108).send_ack(1)
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} replay errors, first: {errors[:1]}")
    await env.finish()


# CREDIT SYNC TIMING

@cocotb.test()
async def test_sync_idle_interval(dut):
    """After a lost flit the unit sends a SYNC once the channel has been idle for
    SYNC_IDLE cycles, SYNC_IDLE + 1 cycles after the flit before, on m_rsp and m_evt. SYNC_IDLE = 0
    stops them."""
    env = await make_env(dut, 806, home_latency=(24, 24))
    idle = 48
    errors = []
    for link, faults_name in ((env.m_rsp, "rsp_faults"), (env.m_evt, "evt_faults")):
        faults = DropNext()
        link.faults = faults
        setattr(env, faults_name, faults)
    await env.apb_write(spec.REG["SYNC_IDLE"], idle)
    addr = line_addr(55, 1)
    await env.do(1, D.OP_LOAD, D.SIZE_64, addr)
    await env.stage_barrier(9, 1)

    def gaps(log):
        return [later - earlier for (earlier, _), (later, _) in zip(log, log[1:])]

    def judge(label, log, start):
        tail = [entry for entry in log if entry[0] >= start]
        syncs = [cycle for cycle, is_sync in tail if is_sync]
        spacing = gaps(tail)
        env.log.info("%s: flits at %s cycles after the first, SYNC last two", label,
                     [cycle - tail[0][0] for cycle, _ in tail] if tail else [])
        if len(syncs) != 2:
            errors.append(f"{label}: {len(syncs)} SYNC flits after two drops, 2 expected "
                          f"(flits at {tail})")
        elif not all(gap == idle + 1 for gap in spacing[-2:]):
            errors.append(f"{label}: SYNC flits {spacing[-2:]} cycles after the flit before, "
                          f"SYNC_IDLE is {idle}")

    # m_rsp: the response and the first SYNC are lost
    requester = env.requester(2, timeout=12 * idle)
    start = env.cycle
    env.m_rsp.faults.count = 2
    requester.push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.run(cycles=6 * idle)
    judge("m_rsp", env.rules.rsp_log, start)

    # m_evt: the RELEASE and the first SYNC are lost
    start = env.cycle
    env.m_evt.faults.count = 2
    await env.do(3, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(9, 0))
    await env.run(cycles=6 * idle)
    judge("m_evt", env.rules.evt_log, start)

    # SYNC_IDLE = 0, then back on
    await env.apb_write(spec.REG["SYNC_IDLE"], 0)
    start = env.cycle
    env.m_rsp.faults.count = 1
    await env.do(2, D.OP_ADD, D.SIZE_64, addr, 1, max_cycles=20 * idle)
    await env.run(until=lambda: env.m_rsp.faults.count == 0, max_cycles=100, what="drop")
    await env.run(cycles=8 * idle)
    syncs = [cycle for cycle, is_sync in env.rules.rsp_log if is_sync and cycle >= start]
    if syncs:
        errors.append(f"m_rsp SYNC at {[c - start for c in syncs]} with SYNC_IDLE 0")
    await env.apb_write(spec.REG["SYNC_IDLE"], idle)
    written = env.cycle
    await env.run(cycles=2 * idle)
    syncs = [cycle for cycle, is_sync in env.rules.rsp_log if is_sync and cycle >= written]
    if not syncs:
        errors.append(f"no m_rsp SYNC within {2 * idle} cycles of SYNC_IDLE set again, with "
                      f"a credit missing and the channel idle")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} SYNC timing errors, first: {errors[:1]}")
    await env.finish()


# REQUEST PARITY

@cocotb.test()
async def test_request_parity_drops(dut):
    """Eight credited flits and the SYNC that follows them arrive with bad parity. Each
    is dropped without a response or credit, counts in REQ_PAR_DROPS and sets the
    REQ_PARITY cause, which drives irq only once enabled. The next SYNC returns the
    eight credits."""
    env = await make_env(dut, 817, home_latency=(24, 24))
    errors = []
    cause = 1 << spec.IRQ["REQ_PARITY"]
    faults = FlipNext()
    env.s_req.faults = faults
    env.req_faults = faults
    addr = line_addr(60, 3)
    await env.do(1, D.OP_LOAD, D.SIZE_64, addr)
    env.counter(addr)
    faults.count = D.REQ_CREDITS + 1
    requester = env.requester(2, timeout=400)
    for _ in range(D.REQ_CREDITS):
        requester.push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.run(until=lambda: faults.count == 0, max_cycles=1000, what="flipped flits")
    require(env.s_req.sync_sent == 1, f"{env.s_req.sync_sent} SYNC flits among the flips")
    await env.run(cycles=40)
    drops = await env.read_reg("REQ_PAR_DROPS")
    if drops != D.REQ_CREDITS + 1:
        errors.append(f"REQ_PAR_DROPS {drops} after {D.REQ_CREDITS} flits and a SYNC with "
                      f"bad parity")
    if env.s_req.credits:
        errors.append(f"the mesh got {env.s_req.credits} credits back for flits with bad "
                      f"parity")
    if any(r.responses for r in requester.all):
        errors.append("a flit with bad parity was answered")
    status = await env.read_reg("IRQ_STATUS")
    if status != cause:
        errors.append(f"IRQ_STATUS {status:#x} after parity drops, {cause:#x} expected")
    if read_int(dut.irq):
        errors.append("irq high for REQ_PARITY, which IRQ_ENABLE does not enable at reset")
    await env.apb_write(spec.REG["IRQ_ENABLE"], spec.REG_RESET["IRQ_ENABLE"] | cause)
    await env.run(cycles=2)
    if not read_int(dut.irq):
        errors.append("irq low with REQ_PARITY pending and enabled")
    await env.apb_write(spec.REG["IRQ_STATUS"], cause)
    await env.run(cycles=2)
    if read_int(dut.irq):
        errors.append("irq high after REQ_PARITY was cleared")
    await env.drain()
    if env.s_req.sync_sent < 2:
        errors.append("no second SYNC was needed to return the credits")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} parity-drop errors, first: {errors[:1]}")
    await env.finish()


@cocotb.test()
async def test_sync_read_as_request_with_credits_owed_below_eight(dut):
    """A SYNC that two flips turn into an ADD, arriving after eight credited flits were
    lost, is counted and handled as that request: rid 0 gets PROTOCOL_ERROR for the
    count as a sequence outside its window, nothing counts as a parity drop, and the
    mesh ends with exactly eight credits."""
    env = await make_env(dut, 818, home_latency=(24, 24))
    addr = line_addr(61, 1)
    env.counter(addr)
    for _ in range(20):
        env.requester(1).push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.drain()
    fault = DropThenMisread()
    env.s_req.faults = fault
    env.req_faults = fault
    fault.dropping = D.REQ_CREDITS
    fault.armed = True
    requester = env.requester(2, timeout=300)
    for _ in range(12):
        requester.push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.run(until=lambda: fault.misread is not None, max_cycles=3000,
                  what="corrupted SYNC")
    require(fault.misread >= D.WINDOW, f"SYNC count {fault.misread} falls in the window of "
                                       f"rid 0, so the case would execute an ADD")
    ghost = Request(0, fault.misread, D.OP_ADD, D.SIZE_32, 0, 0, 0)
    ghost.expect_error = True
    ghost.deliveries.append((0, env.cycle))
    raw = env.raw(0)
    raw.all.append(ghost)
    await env.run(until=lambda: ghost.final is not None, max_cycles=400,
                  what="answer to the SYNC read as an ADD")
    await env.drain()
    held = env.s_req.credits

    # One more lost flit leaves the mesh dry, so it sends the next SYNC, which must
    # return every credit but the one the misread SYNC took.
    fault.dropping = held
    for _ in range(held):
        env.requester(3, timeout=300).push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.drain()
    await env.finish()
    await env.run(cycles=20)
    errors = []
    if env.s_req.credits != D.REQ_CREDITS or env.s_req.sync_sent != 2:
        errors.append(f"the mesh holds {env.s_req.credits} s_req credits after the next "
                      f"SYNC ({env.s_req.sync_sent} SYNC flits), {held} held after the "
                      f"misread one")
    drops = await env.read_reg("REQ_PAR_DROPS")
    if drops:
        errors.append(f"REQ_PAR_DROPS {drops}, the misread SYNC is no parity drop")
    count = await env.read_reg("PROT_ERR_COUNT")
    if count != 1:
        errors.append(f"PROT_ERR_COUNT {count}, one PROTOCOL_ERROR expected")
    env.log.info("SYNC count %d read as an ADD, %d flits dropped, %d SYNC flits",
                 fault.misread, fault.dropped, env.s_req.sync_sent)
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} misread-SYNC errors, first: {errors[:1]}")


@cocotb.test()
async def test_overfill_sets_req_parity(dut):
    """A SYNC read as an ADD while the input buffer holds every flit the mesh sent is
    dropped as an overfill, counted in REQ_PAR_DROPS and sets the REQ_PARITY cause."""
    env = await make_env(dut, 819, home_latency=(24, 24))
    fault = SyncCorruption()
    env.s_req.faults = fault
    addr = line_addr(4, 5)
    await warm_up(env, 1, addr, 40)
    await env.apb_write(spec.REG["IRQ_STATUS"], 0x3F)
    env.m_rsp.withhold_rate = 1.0
    env.m_rsp.max_hold = NEVER
    fault.pick_bits = as_request_bits
    raw = env.raw(6)
    for _ in range(40):
        raw.send(0, 0, 20, D.SIZE_64, addr, expect_error=True)
    await env.run(until=lambda: fault.flit is not None, max_cycles=4000, what="SYNC as ADD")
    await env.run(cycles=40)
    status = await env.read_reg("IRQ_STATUS")
    drops = await env.read_reg("REQ_PAR_DROPS")
    env.m_rsp.withhold_rate = 0.0
    env.m_rsp.max_hold = 16
    await env.run(until=lambda: not raw.send_queue, max_cycles=8000, what="error requests")
    require(drops == 1, f"REQ_PAR_DROPS {drops} after one overfill")
    require(status >> spec.IRQ["REQ_PARITY"] & 1,
            f"IRQ_STATUS {status:#x} without REQ_PARITY after an overfill drop")
    await env.finish()


# MONITORS

@cocotb.test()
async def test_monitor_arm_rules(dut):
    """An equal-value write wakes, a new arm replaces the old line, a POISONED MON_ARM
    keeps the monitor as it was, one WAKE is queued at most and a re-arm keeps it,
    an eviction wakes, and reset disarms."""
    env = await make_env(dut, 807, home_latency=(24, 24))
    writer = 1
    errors = []
    poisoned = line_addr(19, 1)
    env.poison(poisoned)

    async def settle():
        await env.run(cycles=SETTLE)

    def expect(rid, count, label):
        seen = len(wakes(env, rid))
        if seen != count:
            errors.append(f"{label}: rid {rid} has {seen} WAKEs, {count} expected")

    async def arm(rid, addr, status=D.ST_OK):
        request = await env.do(rid, D.OP_MON_ARM, D.SIZE_64, addr)
        if request.final[1] != status:
            errors.append(f"MON_ARM at {addr:#x} answered {status_name(request.final[1])}")

    async def write(addr, opnd=0):
        await env.do(writer, D.OP_ADD, D.SIZE_64, addr, opnd)

    line_a, line_b = line_addr(14, 1), line_addr(15, 1)
    for addr in (line_a, line_b, poisoned + 8):
        await env.do(writer, D.OP_LOAD, D.SIZE_64, addr)

    # equal value
    await arm(70, line_a)
    await write(line_a + 8, 0)
    await settle()
    expect(70, 1, "ADD of zero on the armed line")

    # a new arm replaces the old line
    await arm(71, line_a)
    await arm(71, line_b)
    await write(line_a, 1)
    await settle()
    expect(71, 0, "write to the line armed first")
    await write(line_b, 1)
    await settle()
    expect(71, 1, "write to the line armed last")

    # POISONED MON_ARM keeps the monitor
    await arm(72, line_a)
    await arm(72, poisoned, D.ST_POISONED)
    await write(line_a, 1)
    await settle()
    expect(72, 1, "write to the line armed before a POISONED MON_ARM")
    await arm(72, poisoned, D.ST_POISONED)
    await write(poisoned + 8, 1)
    await settle()
    expect(72, 1, "write to a line whose MON_ARM was POISONED")

    # one WAKE queued at most, and a re-arm keeps it
    env.m_evt.withhold_rate = 1.0
    env.m_evt.max_hold = NEVER
    for index in range(D.EVT_CREDITS):
        addr = line_addr(24 + index, 1)
        await arm(80 + index, addr)
        await write(addr, 1)
    await settle()
    require(env.m_evt.unit_credits == 0, f"the unit holds {env.m_evt.unit_credits} m_evt "
                                         f"credits after {D.EVT_CREDITS} WAKEs")
    line_d, line_e = line_addr(28, 1), line_addr(29, 1)
    await arm(73, line_d)
    await write(line_d, 1)
    await arm(73, line_d)
    await write(line_d, 1)
    await arm(74, line_e)
    await write(line_e, 1)
    await arm(74, line_e)
    await settle()
    env.m_evt.withhold_rate = 0.0
    env.m_evt.max_hold = 16
    await settle()
    expect(73, 1, "two wakes while m_evt had no credit")
    expect(74, 1, "a wake queued before a re-arm")
    await write(line_e, 1)
    await settle()
    expect(74, 2, "write after the queued WAKE left, monitor re-armed")

    # eviction
    victim = line_addr(33, 1)
    await arm(75, victim)
    for tag in range(2, 10):
        await env.do(writer, D.OP_LOAD, D.SIZE_64, line_addr(33, tag))
        await env.run(cycles=40)
        if any(line == line_of(victim) for _, _, line, _ in env.rules.writebacks):
            break
    else:
        errors.append("eight more lines in the set never evicted the armed line")
    await settle()
    expect(75, 1, "eviction of the armed line")

    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} monitor errors, first: {errors[:1]}")
    await env.finish()

    # reset disarms
    line_f = line_addr(35, 1)
    await arm(76, line_f)
    await env.drain()
    await env.reset()
    await env.do(writer, D.OP_ADD, D.SIZE_64, line_f, 1)
    await settle()
    require(not wakes(env, 76), f"WAKE to rid 76 after reset, its monitor was armed before")
    await env.finish()


# BARRIERS

@cocotb.test()
async def test_barrier_walk_stage_and_queue(dut):
    """Staging is refused during the clearing walk and while STAGE_BUSY is set, a second
    staging write replaces the first, five arrivals in a row are never answered RETRY,
    and a long burst is."""
    env = await make_env(dut, 808, home_latency=(24, 24))
    released = env.cycle
    errors = []

    # WALK
    slverr = await env.apb_write(spec.REG["BAR_STAGE"], 4 | 6 << 8)
    if not slverr:
        errors.append("BAR_STAGE during the clearing walk was not answered PSLVERR")
    status = await env.read_reg("BAR_STATUS")
    if status & 1:
        errors.append(f"BAR_STATUS {status:#x} shows WALK_DONE {env.cycle - released} cycles "
                      f"after reset")
    while not status & 1 and env.cycle - released < 600:
        status = await env.read_reg("BAR_STATUS")
    walk = env.cycle - released
    env.log.info("WALK_DONE read %d cycles after reset", walk)
    if not spec.BAR_WALK_CYCLES - 8 <= walk <= spec.BAR_WALK_CYCLES + 32:
        errors.append(f"WALK_DONE read {walk} cycles after reset, the walk takes "
                      f"{spec.BAR_WALK_CYCLES}")
    query = await env.do(1, D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(4, 0))
    if query.final[1:] != (D.ST_OK, 0):
        errors.append(f"barrier 4 after a refused staging reads {query.final[2]:#x}")

    # a second staging write replaces the first
    await env.stage_barrier(11, 3)
    await env.do(2, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(11, 0))
    await env.stage_barrier(11, 5)
    await env.stage_barrier(11, 2)
    for rid in (3, 4):
        await env.do(rid, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(11, 0))
    query = await env.do(1, D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(11, 0))
    if query.final[2] != spec.barrier_word(0, 1, 2):
        errors.append(f"barrier 11 after a release with 5 then 2 staged reads "
                      f"{query.final[2]:#x}, {spec.barrier_word(0, 1, 2):#x} expected")

    # staging writes back to back
    addr = spec.REG["BAR_STAGE"]
    first = env.apb.queue(addr, 12 | 7 << 8, 0xF)
    second = env.apb.queue(addr, 12 | 9 << 8, 0xF)
    position = env.arrivals
    await env.run(until=lambda: first.done and second.done, max_cycles=100, what="staging")
    await env.run(cycles=20)
    query = await env.do(1, D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(12, 0))
    members = query.final[2] >> 16 & 0xFF
    expected = 7 if second.slverr else 9
    env.barrier_stages.append((position, 12, 7))
    if not second.slverr:
        env.barrier_stages.append((position, 12, 9))
    env.log.info("second staging write back to back: PSLVERR %d", second.slverr)
    if first.slverr or members != expected:
        errors.append(f"staging 7 then 9 back to back: PSLVERR {first.slverr} and "
                      f"{second.slverr}, barrier 12 has {members} members")

    # QUEUE
    await env.stage_barrier(13, 200)
    await env.drain()
    burst = env.add_requesters(5, first=20, timeout=QUIET)
    for requester in burst:
        requester.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(13, 0))
    await env.drain()
    retried = [r.rid for r in burst if r.all[-1].retries]
    sends = sorted(r.all[-1].sends[0] for r in burst)
    if sends[-1] - sends[0] != len(burst) - 1:
        errors.append(f"the five arrivals left at {sends}, not in consecutive cycles")
    if retried:
        errors.append(f"five arrivals in a row answered RETRY for rids {retried}")
    burst = env.add_requesters(24, first=40, timeout=QUIET)
    for requester in burst:
        requester.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(13, 0))
    await env.drain()
    retried = [r.rid for r in burst if r.all[0].retries]
    if not retried:
        errors.append("24 arrivals in a row were all admitted, although a counted arrival "
                      "takes the table port twice")
    env.log.info("24 arrivals in a row: %d answered RETRY", len(retried))
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} barrier errors, first: {errors[:1]}")
    await env.finish()


# REGISTERS

class HeldDrive(Drive):
    """An APB input held at one value whatever the master drives."""

    def __init__(self, handle, value):
        self.held = value
        super().__init__(handle, value)

    def set(self, value):
        super().set(self.held)


@cocotb.test()
async def test_register_access_rules(dut):
    """PADDR[1:0], PSTRB and PPROT are ignored, every transfer has one wait state,
    writes to read-only fields are ignored without PSLVERR, and writing 0 to a log's
    VALID bit changes nothing."""
    env = await make_env(dut, 809)
    errors = []

    async def read(addr):
        data, slverr = await env.apb_read(addr)
        waits = env.apb.last_access_cycles
        if waits != 2:
            errors.append(f"read of {addr:#x}: access phase of {waits} cycles")
        return data, slverr

    async def write(addr, data, strb=0xF):
        slverr = await env.apb_write(addr, data, strb)
        waits = env.apb.last_access_cycles
        if waits != 2:
            errors.append(f"write of {addr:#x}: access phase of {waits} cycles")
        return slverr

    for low in (1, 2, 3):
        data, slverr = await read(spec.REG["ID"] | low)
        if slverr or data != spec.REG_RESET["ID"]:
            errors.append(f"ID read at offset {low}: {data:#x} PSLVERR {slverr}")
    await write(spec.REG["SCRUB_INTERVAL"] | 3, 0x1234)
    data, _ = await read(spec.REG["SCRUB_INTERVAL"])
    if data != 0x1234:
        errors.append(f"SCRUB_INTERVAL written at offset 3 reads {data:#x}")

    for strb in (0x0, 0x1, 0x8):
        value = 0xA00000 | strb << 8 | 0x5A
        await write(spec.REG["MISS_TIMEOUT"], value, strb)
        data, _ = await read(spec.REG["MISS_TIMEOUT"])
        if data != value:
            errors.append(f"MISS_TIMEOUT written with PSTRB {strb:#x} reads {data:#x}, "
                          f"{value:#x} expected")

    env.apb.pprot = HeldDrive(dut.s_apb_pprot, 0x7)
    await write(spec.REG["SYNC_IDLE"], 0x77)
    data, slverr = await read(spec.REG["SYNC_IDLE"])
    if slverr or data != 0x77:
        errors.append(f"SYNC_IDLE with PPROT 7 reads {data:#x} PSLVERR {slverr}")
    env.apb.pprot = HeldDrive(dut.s_apb_pprot, 0)

    for name in ("BUILD", "QUARANTINE_COUNT", "BAR_STATUS", "ERR_LOG_ROW"):
        before, _ = await read(spec.REG[name])
        slverr = await write(spec.REG[name], 0xFFFFFFFF)
        after, _ = await read(spec.REG[name])
        if slverr or after != before:
            errors.append(f"write to read-only {name}: PSLVERR {slverr}, {before:#x} became "
                          f"{after:#x}")

    # unexpected WB_ACK fills HOME_ERR_LOG
    env.home.out.append((HGNT.pack(type=D.HGNT_WB_ACK, tag=5), None))
    await env.run(cycles=20)
    logged, _ = await read(spec.REG["HOME_ERR_LOG"])
    if not logged & 1:
        errors.append(f"HOME_ERR_LOG {logged:#x} without VALID after an unexpected WB_ACK")
    for value in (0, 0xFFFFFFFE):
        await write(spec.REG["HOME_ERR_LOG"], value)
        data, _ = await read(spec.REG["HOME_ERR_LOG"])
        if data != logged:
            errors.append(f"HOME_ERR_LOG {logged:#x} became {data:#x} after writing "
                          f"{value:#x}")
    await write(spec.REG["HOME_ERR_LOG"], 1)
    data, _ = await read(spec.REG["HOME_ERR_LOG"])
    if data & 1:
        errors.append(f"HOME_ERR_LOG {data:#x} after writing 1 to VALID")
    status, _ = await read(spec.REG["IRQ_STATUS"])
    await write(spec.REG["IRQ_STATUS"], 0xFFFFFFFF & ~0x3F)
    data, _ = await read(spec.REG["IRQ_STATUS"])
    if data != status:
        errors.append(f"IRQ_STATUS {status:#x} became {data:#x} after writing ones above "
                      f"the causes")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} register errors, first: {errors[:1]}")
    await env.finish()


# SCRUB INTERVAL

@cocotb.test()
async def test_scrub_interval_rate(dut):
    """With a single flip in every resident line, CORR_COUNT follows one line read per
    SCRUB_INTERVAL cycles, never faster. SCRUB_INTERVAL = 0 reads nothing, and the scrub
    sends nothing on the ports."""
    env = await make_env(dut, 810, home_latency=(24, 24))
    interval = 16
    rng = random.Random(810)
    errors = []
    fillers = env.add_requesters(16, first=100, timeout=8000)
    for index, (set_index, tag) in enumerate((s, t) for s in range(D.NUM_SET)
                                             for t in range(1, D.NUM_WAY + 1)):
        fillers[index % len(fillers)].push(D.OP_LOAD, D.SIZE_64, line_addr(set_index, tag))
    await env.drain()
    await env.run(cycles=100)
    require(len(env.home.owned) == D.NUM_SET * D.NUM_WAY and not env.home.writebacks,
            "the fill did not leave every way holding an idle line")
    env.watchdog = NEVER
    for set_index in range(D.NUM_SET):
        for way in range(D.NUM_WAY):
            env.inject("cache_data", rng.randrange(D.NUM_BANK), spec.cache_row(set_index, way),
                       1 << rng.randrange(D.GRAN_W))
    await env.run(until=lambda: not env.injections, max_cycles=2000, what="flips")
    await env.apb_write(spec.REG["CORR_COUNT"], 0)
    flits = env.rules.flits

    # enabled with interval 0
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], 0)
    await env.apb_write(spec.REG["CTRL"], 1)
    await env.run(cycles=2000)
    count = await env.read_reg("CORR_COUNT")
    if count:
        errors.append(f"CORR_COUNT {count} with SCRUB_INTERVAL 0")

    # interval set: one line per interval
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], interval)
    written = env.cycle
    total = D.NUM_SET * D.NUM_WAY
    worst_ahead, worst_behind, samples = 0, 0, 0
    count = 0
    done = written
    while count < total and env.cycle - written < total * interval + 400:
        count = await env.read_reg("CORR_COUNT")
        done = env.cycle
        due = (env.cycle - written) // interval
        worst_ahead = max(worst_ahead, count - due)
        if count < total:
            worst_behind = max(worst_behind, due - count)
        samples += 1
    env.log.info("scrub: %d of %d corrected %d cycles after the interval write, %d samples, "
                 "at most %d ahead of and %d behind one per %d cycles",
                 count, total, env.cycle - written, samples, worst_ahead, worst_behind,
                 interval)
    # one read per interval visits every resident line within one pass, and the interval
    # counter runs freely, so the first read can come at once
    if count != total or done - written > total * interval + 64:
        errors.append(f"CORR_COUNT {count} of {total} after {done - written} cycles, one "
                      f"pass is {total * interval}")
    if worst_ahead > 1:
        errors.append(f"CORR_COUNT ran {worst_ahead} lines ahead of one read per "
                      f"{interval} cycles")
    await env.apb_write(spec.REG["CTRL"], 0)
    if env.rules.flits != flits:
        errors.append(f"{env.rules.flits - flits} flits left the unit while only the scrub "
                      f"ran")
    env.watchdog = 4000
    env.last_progress = env.cycle
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} scrub errors, first: {errors[:1]}")
    await env.finish()


# QUARANTINE AND RESET

@cocotb.test()
async def test_quarantine_and_registers_cleared_by_reset(dut):
    """A way quarantined after a double flip is usable again after reset, and every
    register written away from its reset value is back at it."""
    env = await make_env(dut, 812, home_latency=(24, 24))
    set_index = 44
    errors = []
    addr = line_addr(set_index, 1)
    await env.do(1, D.OP_LOAD, D.SIZE_64, addr)
    env.tolerance.cache_dbe_sets.add((set_index, 0))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", 0, spec.cache_row(set_index, way), 0b11)
    await env.run(until=lambda: not env.injections, max_cycles=100, what="flips")
    poisoned = await env.do(1, D.OP_ADD, D.SIZE_64, addr, 1)
    if poisoned.final[1] != D.ST_POISONED:
        errors.append(f"ADD on the double flip answered {status_name(poisoned.final[1])}")
    quarantined = 0
    for _ in range(200):
        quarantined = await env.read_reg("QUARANTINE_COUNT")
        if quarantined:
            break
    if quarantined != 1:
        errors.append(f"QUARANTINE_COUNT {quarantined} after a double flip in one resident way")

    written = {"CTRL": 1, "SCRUB_INTERVAL": 0, "IRQ_ENABLE": 0x3F, "MISS_TIMEOUT": 0x1234,
               "SYNC_IDLE": 0x99}
    for name, value in written.items():
        await env.apb_write(spec.REG[name], value)
    await env.drain()
    await env.reset()
    for name, value in spec.REG_RESET.items():
        data = await env.read_reg(name)
        if data != value:
            errors.append(f"{name} reads {data:#x} after reset, {value:#x} expected")

    # four lines of the set held at once, so the quarantined way is in use again
    writebacks = len(env.rules.writebacks)
    for tag in range(2, 2 + D.NUM_WAY):
        request = await env.do(1, D.OP_ADD, D.SIZE_64, line_addr(set_index, tag), 1)
        if request.final[1] != D.ST_OK:
            errors.append(f"ADD on tag {tag} after reset answered "
                          f"{status_name(request.final[1])}")
    await env.run(cycles=100)
    if len(env.rules.writebacks) != writebacks:
        errors.append(f"four lines in set {set_index} after reset caused a WRITEBACK, so a "
                      f"way is still out of use")
    quarantined = await env.read_reg("QUARANTINE_COUNT")
    if quarantined:
        errors.append(f"QUARANTINE_COUNT {quarantined} after reset and four fills")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} quarantine and reset errors, first: {errors[:1]}")
    await env.finish()


# POISONED GRANULE

@cocotb.test()
async def test_every_opcode_on_poisoned_granule(dut):
    """Every opcode that reads a poisoned granule, at both sizes and on both halves, and
    CAS128 with only its second granule poisoned, is POISONED with value zero and writes
    nothing. The line then leaves with the poison bit of that granule alone."""
    env = await make_env(dut, 813, home_latency=(24, 24))
    rng = random.Random(813)
    base = line_addr(46, 1)
    env.poison(base + 8)
    errors = []
    operations = [(opc, size, offset) for opc in (D.OP_ADD, D.OP_AND, D.OP_OR, D.OP_XOR,
                                                  D.OP_SMIN, D.OP_SMAX, D.OP_UMIN, D.OP_UMAX,
                                                  D.OP_SWAP, D.OP_CAS, D.OP_LOAD, D.OP_FADD,
                                                  D.OP_MON_ARM)
                  for size, offset in ((D.SIZE_64, 8), (D.SIZE_32, 8), (D.SIZE_32, 12))]
    operations.append((D.OP_CAS128, D.SIZE_128, 0))
    for opc, size, offset in operations:
        request = await env.do(2, opc, size, base + offset, rng.getrandbits(256))
        if request.final[1:] != (D.ST_POISONED, 0):
            errors.append(f"{request.describe()}: {status_name(request.final[1])} "
                          f"{request.final[2]:#x} on a poisoned granule")
    for offset in (0, 16, 56):
        request = await env.do(2, D.OP_ADD, D.SIZE_64, base + offset, 1)
        if request.final[1] != D.ST_OK:
            errors.append(f"ADD on clean granule at +{offset} answered "
                          f"{status_name(request.final[1])}")
    await snoop_and_wait(env, base, D.SNP_INV_RET_DIRTY)
    _, _, _, returned = env.home.snoop_log[-1]
    if returned is None or returned.poison != 0b10:
        errors.append(f"snoop answer poison {None if returned is None else bin(returned.poison)}"
                      f", granule 1 alone expected")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} poison errors, first: {errors[:1]}")
    await env.finish()


# UNUSED FIELDS

def garbage_operand(rng, opc, size, opnd):
    """Operand with every bit the opcode does not use set at random."""
    noise = rng.getrandbits(256)
    if opc in (D.OP_LOAD, D.OP_MON_ARM):
        return noise
    if opc in (D.OP_BAR_ARRIVE, D.OP_BAR_QUERY):
        return opnd & 0xFFFF | noise & ~0xFFFF
    if opc == D.OP_CAS128:
        return opnd
    width = 32 if size == D.SIZE_32 else 64
    used = (1 << width) - 1
    if opc == D.OP_CAS:
        used |= used << spec.OPND_B_LSB
    return opnd & used | noise & ~used


@cocotb.test()
async def test_unused_fields_ignored(dut):
    """Random bits in every field a flit does not use: operand bits an opcode ignores,
    the seq, size, address and operand of ACK flits, and the beat, data and poison of
    RETRY, CREDIT_GRANT and WB_ACK. None of them may change an outcome."""
    env = await make_env(dut, 815, home_latency=(20, 60))
    rng = random.Random(815)
    env.home.retry_rate = 0.3
    env.home.credit_delay = (10, 40)

    send_request = env.s_req.drive
    noisy = {"count": 0, "acks": 0}

    def noisy_request(cycle, flit):
        if flit is not None and REQ.unpack(flit)["opc"] == D.OP_ACK:
            noisy["acks"] += 1
            ack = REQ.unpack(flit)["ack"]
            flit = REQ.pack(rid=REQ.unpack(flit)["rid"], seq=rng.getrandbits(8), ack=ack,
                            opc=D.OP_ACK, size=rng.getrandbits(2), addr=rng.getrandbits(52),
                            opnd=rng.getrandbits(256))
        return send_request(cycle, flit)
    env.s_req.drive = noisy_request

    send_grant = env.s_hgnt.drive

    def noisy_grant(cycle, flit):
        if flit is not None and HGNT.unpack(flit)["type"] != D.HGNT_GRANT:
            fields = HGNT.unpack(flit)
            flit = HGNT.pack(type=fields["type"], tag=fields["tag"], beat=rng.getrandbits(1),
                             data=rng.getrandbits(256), poison=rng.getrandbits(4))
            noisy["count"] += 1
        return send_grant(cycle, flit)
    env.s_hgnt.drive = noisy_grant

    await env.stage_barrier(21, 3)
    addresses = [line_addr(set_index, tag) for set_index in (50, 51) for tag in range(1, 7)]
    requesters = env.add_requesters(12, timeout=3000, ack_idle=8)
    for requester in requesters:
        for _ in range(30):
            if rng.random() < 0.1:
                requester.push(D.OP_BAR_QUERY, D.SIZE_32, 0,
                               garbage_operand(rng, D.OP_BAR_QUERY, D.SIZE_32, barrier(21, 0)))
                continue
            opc, size, addr, opnd = random_int_op(rng, addresses)
            if rng.random() < 0.1:
                opc = D.OP_MON_ARM
            requester.push(opc, size, addr, garbage_operand(rng, opc, size, opnd))
    await env.drain()
    for generation in range(2):
        for rid in (40, 41, 42):
            env.requester(rid).push(D.OP_BAR_ARRIVE, D.SIZE_32, 0,
                                    garbage_operand(rng, D.OP_BAR_ARRIVE, D.SIZE_32,
                                                    barrier(21, generation)))
        await env.drain()
    await env.run(cycles=100)
    env.log.info("%d home messages and %d ACK flits carried random unused fields",
                 noisy["count"], noisy["acks"])
    require(noisy["count"], "no RETRY, CREDIT_GRANT or WB_ACK was sent")
    status = await env.read_reg("IRQ_STATUS")
    require(not status >> spec.IRQ["HOME_ERR"] & 1 and not status >> spec.IRQ["PROT_ERR"] & 1,
            f"IRQ_STATUS {status:#x}: unused fields were taken as an error")
    await env.finish()


# SNOOPED LINES AND NEW GRANTS

def new_epoch(env):
    """Check everything so far and start the serial replay again from the home image."""
    env.initial_memory = env.memory.snapshot()
    env.finals = []


@cocotb.test()
async def test_snooped_line_not_written_back(dut):
    """A line answered to a snoop from the cache is never written back before its next
    GRANT, whether it was idle or held for queued work, even when its set fills up."""
    env = await make_env(dut, 820, home_latency=(40, 40))
    errors = []

    # idle dirty line
    idle = line_addr(47, 1)
    await env.do(1, D.OP_ADD, D.SIZE_64, idle, 3)
    await snoop_and_wait(env, idle, D.SNP_INV_RET_DIRTY)

    # line with queued work, snooped after its grant, taken again by its chain
    busy = line_addr(48, 1)
    env.counter(busy)
    env.home.snoop_next_grant[line_of(busy)] = (D.SNP_CLEAN_INV, 2)
    for rid in range(10, 18):
        env.requester(rid).push(D.OP_ADD, D.SIZE_64, busy, 1)
    await env.drain()
    grants = [cycle for cycle, line in env.home.grant_log if line == line_of(busy)]
    if len(grants) < 2:
        errors.append(f"the busy line was granted {len(grants)} times, the snoop after its "
                      f"first grant should have taken it once")
    await snoop_and_wait(env, busy, D.SNP_CLEAN_INV)

    # fill both sets
    for set_index in (47, 48):
        for tag in range(2, 2 + D.NUM_WAY + 1):
            await env.do(1, D.OP_LOAD, D.SIZE_64, line_addr(set_index, tag))
    await env.run(cycles=100)
    for cycle, _, line, _ in env.rules.writebacks:
        if line not in (line_of(idle), line_of(busy)):
            continue
        answers = [c for c, snooped, _, _ in env.home.snoop_log if snooped == line and c < cycle]
        if not answers:
            continue
        if not any(max(answers) < g < cycle for g, granted in env.home.grant_log
                   if granted == line):
            errors.append(f"WRITEBACK of line {line:#x} at {cycle} after its snoop answer "
                          f"at {max(answers)} with no GRANT in between")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} errors, first: {errors[:1]}")
    await env.finish()


@cocotb.test()
async def test_poison_cleared_by_new_grant(dut):
    """Poison on a granule stays while the unit holds the line and goes only with a new
    GRANT of clean data from the home node."""
    env = await make_env(dut, 821, home_latency=(24, 24))
    addr = line_addr(49, 1)
    env.poison(addr + 8)
    errors = []
    for _ in range(2):
        request = await env.do(1, D.OP_SWAP, D.SIZE_64, addr + 8, 5)
        if request.final[1:] != (D.ST_POISONED, 0):
            errors.append(f"SWAP on the poisoned granule answered {request.final[1:]}")
    await env.do(1, D.OP_ADD, D.SIZE_64, addr, 1)
    await snoop_and_wait(env, addr, D.SNP_INV_RET_DIRTY)
    await env.finish()

    # the home node repairs the granule, the next grant brings it clean
    image = env.memory.line(line_of(addr))
    image.poison = 0
    image.write(8, 8, 0x1234)
    new_epoch(env)
    request = await env.do(1, D.OP_SWAP, D.SIZE_64, addr + 8, 5)
    if request.final[1:] != (D.ST_OK, 0x1234):
        errors.append(f"SWAP after a clean grant answered {status_name(request.final[1])} "
                      f"{request.final[2]:#x}, OK 0x1234 expected")
    await snoop_and_wait(env, addr, D.SNP_INV_RET_DIRTY)
    _, _, _, returned = env.home.snoop_log[-1]
    if returned is None or returned.poison:
        errors.append(f"snoop answer after the clean grant has poison "
                      f"{None if returned is None else bin(returned.poison)}")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} poison errors, first: {errors[:1]}")
    await env.finish()


# CREDIT COUNTS

DEFAULT_CREDITS = {"m_rsp": D.RSP_CREDITS, "m_evt": D.EVT_CREDITS, "m_hreq": D.HREQ_CREDITS,
                   "m_snprsp": D.SNPRSP_CREDITS}


async def credits_env(dut, seed, counts, bench=NAME):
    env = Env(dut, seed=seed, options=OPTIONS, bench=bench, home_latency=(24, 24))
    for name, count in counts.items():
        getattr(env, name).initial_credits = count
        getattr(env, name).reset()
    await env.start()
    return env


async def credit_counts(env, counts):
    """With no credit returned, each output sends exactly its initial credit count of
    credited flits, then waits until credits come back."""
    errors = []
    env.bound_skipped = "credits are withheld on purpose"

    async def stalled(name, start):
        await env.run(cycles=300)
        link = getattr(env, name)
        sent = link.received - start
        env.log.info("%s: %d credited flits sent with no credit returned", name, sent)
        if sent != counts[name]:
            errors.append(f"{name} sent {sent} credited flits on its initial credits, "
                          f"{counts[name]} expected")
        link.withhold_rate = 0.0
        link.max_hold = 16
        await env.drain()

    async def hold(name):
        link = getattr(env, name)
        await env.run(until=lambda: link.unit_credits == link.initial_credits, max_cycles=100,
                      what=f"{name} credits back before the hold")
        link.withhold_rate = 1.0
        link.max_hold = NEVER
        return link.received

    # m_rsp
    hot = line_addr(57, 1)
    await env.do(1, D.OP_LOAD, D.SIZE_64, hot)
    start = await hold("m_rsp")
    for index in range(counts["m_rsp"] + 3):
        env.requester(10 + index % 2, timeout=QUIET).push(D.OP_ADD, D.SIZE_64, hot, 1)
    await stalled("m_rsp", start)

    # m_hreq
    start = await hold("m_hreq")
    for index in range(counts["m_hreq"] + 2):
        env.requester(12 + index, timeout=QUIET).push(D.OP_LOAD, D.SIZE_64,
                                                      line_addr(58 + index, 1))
    await stalled("m_hreq", start)

    # m_evt
    lines = [line_addr(16 + index, 2) for index in range(counts["m_evt"] + 1)]
    for index, addr in enumerate(lines):
        await env.do(20 + index, D.OP_MON_ARM, D.SIZE_64, addr)
    start = await hold("m_evt")
    for addr in lines:
        env.requester(1).push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.drain()
    await stalled("m_evt", start)

    # m_snprsp, two flits for each INV_RET_DIRTY answer
    owned = [line_addr(58 + index, 1) for index in range(counts["m_snprsp"] // 2 + 1)]
    start = await hold("m_snprsp")
    for addr in owned:
        env.home.snoop(env.cycle, line_of(addr), D.SNP_INV_RET_DIRTY)
    await stalled("m_snprsp", start)
    await env.run(until=env.home.quiet, max_cycles=2000, what="snoop answers")
    for error in errors:
        env.log.error(error)
    require(not errors, f"{len(errors)} credit-count errors, first: {errors[:1]}")
    await env.finish()


@cocotb.test()
async def test_initial_credit_counts(dut):
    """Each output sends exactly its initial credit count while no credit comes back."""
    env = await credits_env(dut, 814, DEFAULT_CREDITS)
    await credit_counts(env, DEFAULT_CREDITS)


# PORT RULES UNDER MIXED TRAFFIC

async def mixed_traffic(env, seed):
    """Integer, FP, CAS128, monitor and barrier traffic on crowded sets with snoops,
    home RETRY, poison, evictions and credit backpressure."""
    rng = random.Random(seed)
    env.home.latency = (20, 90)
    env.home.retry_rate = 0.1
    env.home.credit_delay = (10, 60)
    env.home.wb_ack_delay = (4, 40)
    env.home.snoop_rate = 0.03
    env.set_backpressure(0.2)
    addresses = [line_addr(set_index, tag) for set_index in (3, 4, 5) for tag in range(1, 7)]
    for addr in addresses[::7]:
        env.poison(addr + 16)
    await env.stage_barrier(20, 4)
    requesters = env.add_requesters(24, timeout=3000)
    for requester in requesters:
        for _ in range(40):
            pick = rng.random()
            if pick < 0.08:
                base = rng.choice(addresses)
                requester.push(D.OP_CAS128, D.SIZE_128, base + 16 * rng.randrange(4),
                               rng.getrandbits(256))
            elif pick < 0.14:
                requester.push(D.OP_FADD, D.SIZE_64, rng.choice(addresses) + 8 * rng.randrange(8),
                               rng.getrandbits(52) | 0x3FF << 52)
            elif pick < 0.2:
                requester.push(D.OP_MON_ARM, D.SIZE_64, rng.choice(addresses))
            elif pick < 0.24:
                requester.push(D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(20, 0))
            else:
                requester.push(*random_int_op(rng, addresses))
    await env.drain()
    env.set_backpressure(0.0)
    rules = env.rules
    env.log.info("port rules held over %d m_rsp, %d m_evt flits, %d acquires, %d writebacks, "
                 "%d snoop answers", len(rules.rsp_log), len(rules.evt_log),
                 len(rules.acquires), len(rules.writebacks), rules.snoop_answers)
    require(rules.writebacks and rules.snoop_answers,
            "the traffic made no writeback or snoop answer")
    await env.finish()


@cocotb.test()
async def test_port_rules_mixed_traffic(dut):
    """Mixed traffic with the link rules of every output checked in every cycle."""
    env = await make_env(dut, 811)
    await mixed_traffic(env, 811)
