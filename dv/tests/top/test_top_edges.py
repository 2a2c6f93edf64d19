import random

import cocotb

from tb.defs import D
from tb.errors import (COUNTERS, ParityFault, clear_error_state, compare, double_flip, err_log,
                       hgnt_flit, home_log, raise_errors, read_counters, single_flip,
                       snoop_flit)
from tb.flits import HGNT
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import fill_random, line_addr, make_env
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_edges"
OPTIONS = BENCH["parameters"]

HOME_ERR = 1 << spec.IRQ["HOME_ERR"]
CORR = 1 << spec.IRQ["CORR"]
UNCORR = 1 << spec.IRQ["UNCORR"]


def require(condition, message):
    if not condition:
        raise TestFailure(message)


def barrier(bar, generation):
    return bar | generation << 8


def cache_log_row(bank, set_index, way):
    return bank << (D.SET_W + D.WAY_W) | spec.cache_row(set_index, way)


def hgnt_type(flit):
    return HGNT.unpack(flit)["type"]


def hgnt_beat(flit):
    return HGNT.unpack(flit)["beat"]


def returned_poison(env, line):
    """Poison bits of the line in the last WRITEBACK or snoop answer that carried it."""
    found = [(cycle, image.poison) for cycle, logged, _, image in env.home.snoop_log
             if logged == line and image is not None]
    found += [(cycle, first["poison"] | second["poison"] << 4)
              for cycle, logged, _, first, second in env.home.writeback_log if logged == line]
    return max(found)[1] if found else None


def require_poison(env, line, granules):
    poison = returned_poison(env, line)
    mask = sum(1 << granule for granule in granules)
    require(poison is not None and poison & mask == mask,
            f"line {line:#x} left the unit with poison {poison}, granules {list(granules)} "
            f"must be poisoned")


async def links_idle(env, what):
    await env.run(until=lambda: (env.s_hgnt.credits == D.HGNT_CREDITS
                                 and env.s_snp.credits == D.SNP_CREDITS
                                 and not env.home.out and not env.home.snoop_out),
                  max_cycles=400, what=f"{what}: s_hgnt and s_snp credits back")


async def check_home_error(env, errors, case, expected_log, completions=0):
    """HOME_ERR_LOG, IRQ cause, irq and every counter after one home-channel error."""
    await env.run(cycles=16)
    await links_idle(env, case)
    compare(errors, f"{case}: HOME_ERR_LOG", await env.read_reg("HOME_ERR_LOG"), expected_log)
    compare(errors, f"{case}: IRQ_STATUS", await env.read_reg("IRQ_STATUS"), HOME_ERR)
    if not int(env.dut.irq.value):
        errors.append(f"{case}: irq low with HOME_ERR pending and enabled at reset")
    counters = await read_counters(env)
    for name in COUNTERS:
        expected = completions if name == "COMPLETION_COUNT" else 0
        compare(errors, f"{case}: {name}", counters[name], expected)


async def traffic_after(env, rid, hit, fresh):
    """One hit and one miss, both checked by the model at the end of the test."""
    await env.do(rid, D.OP_ADD, D.SIZE_64, hit, 1)
    await env.do(rid, D.OP_ADD, D.SIZE_64, fresh, 1)


# HOME-CHANNEL ERRORS

@cocotb.test()
async def test_home_channel_errors(dut):
    """Parity errors and unexpected messages on s_hgnt and s_snp, HOME_ERR_LOG and its clear."""
    env = await make_env(dut, NAME, seed=71, options=OPTIONS)
    errors = []
    hot = line_addr(3, 1)
    env.counter(hot)
    await env.do(1, D.OP_ADD, D.SIZE_64, hot, 1)
    fresh = (line_addr(4, tag) for tag in range(1, 100))

    # parity errors and unexpected messages that involve no line
    cases = [
        ("s_hgnt slice 0 parity, WB_ACK", hgnt_flit(D.HGNT_WB_ACK, 5), 0b1,
         home_log("s_hgnt", "parity", D.HGNT_WB_ACK, 0, 5)),
        ("s_hgnt slice 0 parity, RETRY", hgnt_flit(D.HGNT_RETRY, 6), 0b1,
         home_log("s_hgnt", "parity", D.HGNT_RETRY, 0, 6)),
        ("s_hgnt slice 0 parity, CREDIT_GRANT", hgnt_flit(D.HGNT_CREDIT, 10), 0b1,
         home_log("s_hgnt", "parity", D.HGNT_CREDIT, 0, 10)),
        ("s_hgnt slice 0 parity, GRANT beat 1", hgnt_flit(D.HGNT_GRANT, 12, 1, 0x5A5A), 0b1,
         home_log("s_hgnt", "parity", D.HGNT_GRANT, 1, 12)),
        ("GRANT beat 0 for no miss buffer", hgnt_flit(D.HGNT_GRANT, 7, 0, 0x1234), 0,
         home_log("s_hgnt", "unexpected", D.HGNT_GRANT, 0, 7)),
        ("GRANT beat 1 not after beat 0", hgnt_flit(D.HGNT_GRANT, 3, 1, 0x77), 0,
         home_log("s_hgnt", "unexpected", D.HGNT_GRANT, 1, 3)),
        ("RETRY for no miss buffer", hgnt_flit(D.HGNT_RETRY, 2), 0,
         home_log("s_hgnt", "unexpected", D.HGNT_RETRY, 0, 2)),
        ("CREDIT_GRANT with no RETRY", hgnt_flit(D.HGNT_CREDIT, 4), 0,
         home_log("s_hgnt", "unexpected", D.HGNT_CREDIT, 0, 4)),
        ("WB_ACK for no writeback", hgnt_flit(D.HGNT_WB_ACK, 9), 0,
         home_log("s_hgnt", "unexpected", D.HGNT_WB_ACK, 0, 9)),
    ]
    for case, flit, parity_mask, expected in cases:
        await clear_error_state(env)
        if parity_mask:
            env.s_hgnt.faults = ParityFault(parity_mask)
        env.home.out.append((flit, None))
        await check_home_error(env, errors, case, expected)
        env.s_hgnt.faults = None
        await traffic_after(env, 2, hot, next(fresh))

    # a snoop with bad parity on a resident line is neither answered nor applied
    for case, kind, mask, ident in (("s_snp parity, slice 0", D.SNP_INV_RET_DIRTY, 0b01, 0x92),
                                    ("s_snp parity, slice 1", D.SNP_CLEAN_INV, 0b10, 0x44)):
        await clear_error_state(env)
        acquires = env.home.acquires
        env.s_snp.faults = ParityFault(mask)
        env.home.snoop_out.append(snoop_flit(kind, ident, line_of(hot)))
        await check_home_error(env, errors, case, home_log("s_snp", "parity", kind, 0, ident))
        env.s_snp.faults = None
        await env.do(2, D.OP_ADD, D.SIZE_64, hot, 1)
        if env.home.acquires != acquires:
            errors.append(f"{case}: the line was acquired again, so the dropped snoop took it")

    # data-slice parity error in a GRANT beat poisons that beat's four granules
    await clear_error_state(env)
    target = line_addr(5, 1)
    for granule in range(4, 8):
        env.tolerance.cache_dbe_sets.add((5, granule))
    env.s_hgnt.faults = ParityFault(1 << 3, match=lambda f: hgnt_type(f) == D.HGNT_GRANT
                                    and hgnt_beat(f) == 1)
    first = await env.do(3, D.OP_ADD, D.SIZE_64, target, 1)
    require(first.final[1] == D.ST_OK, f"ADD in the clean beat answered {first.final[1:]}")
    tag = env.home.acquire_log[-1][2]
    await check_home_error(env, errors, "GRANT beat 1 data-slice parity",
                           home_log("s_hgnt", "parity", D.HGNT_GRANT, 1, tag), completions=1)
    env.s_hgnt.faults = None
    for granule in range(4, 8):
        poisoned = await env.do(3, D.OP_ADD, D.SIZE_64, target + 8 * granule, 1)
        if poisoned.final[1:] != (D.ST_POISONED, spec.POISONED_VALUE):
            errors.append(f"ADD on granule {granule} of the bad beat answered {poisoned.final[1:]}")
    clean = await env.do(3, D.OP_ADD, D.SIZE_64, target + 8, 1)
    if clean.final[1] != D.ST_OK:
        errors.append(f"ADD on granule 1 of the good beat answered {clean.final[1:]}")
    compare(errors, "UNCORR_COUNT after a GRANT data-slice parity error",
            await env.read_reg("UNCORR_COUNT"), 0)

    # the first error is kept, and a write of 0 clears nothing
    await clear_error_state(env)
    env.home.out.append((hgnt_flit(D.HGNT_GRANT, 8, 0, 0x99), None))
    await env.run(cycles=8)
    env.home.out.append((hgnt_flit(D.HGNT_WB_ACK, 1), None))
    first_log = home_log("s_hgnt", "unexpected", D.HGNT_GRANT, 0, 8)
    await check_home_error(env, errors, "two errors", first_log)
    await env.apb_write(spec.REG["HOME_ERR_LOG"], 0)
    compare(errors, "HOME_ERR_LOG after writing 0", await env.read_reg("HOME_ERR_LOG"), first_log)

    # a corrected error in ERR_LOG, so the clear can be seen to leave it alone
    bank = (hot % 64) // 8
    mask, syndrome = single_flip("cache_data")
    for way in range(D.NUM_WAY):
        env.inject("cache_data", bank, spec.cache_row(3, way), mask)
    await env.run(cycles=D.NUM_WAY + 4)
    await env.do(2, D.OP_ADD, D.SIZE_64, hot, 0)
    await env.run(cycles=8)
    row = await env.read_reg("ERR_LOG_ROW")
    for way in range(D.NUM_WAY):
        if cache_log_row(bank, 3, way) != row:
            env.inject("cache_data", bank, spec.cache_row(3, way), mask)
    await env.run(cycles=D.NUM_WAY + 4)
    before = {name: await env.read_reg(name)
              for name in ("ERR_LOG", "ERR_LOG_ROW", "IRQ_STATUS") + COUNTERS}
    compare(errors, "ERR_LOG before the home log clear", before["ERR_LOG"],
            err_log("cache_data", False, syndrome))
    compare(errors, "IRQ_STATUS before the home log clear", before["IRQ_STATUS"], HOME_ERR | CORR)

    # W1C of VALID clears the home log and nothing else
    await env.apb_write(spec.REG["HOME_ERR_LOG"], 1)
    await env.run(cycles=4)
    if await env.read_reg("HOME_ERR_LOG") & 1:
        errors.append("HOME_ERR_LOG.VALID still set after writing 1")
    for name, value in before.items():
        compare(errors, f"{name} after the home log clear", await env.read_reg(name), value)
    if not int(dut.irq.value):
        errors.append("irq fell when HOME_ERR_LOG was cleared, IRQ_STATUS still holds HOME_ERR")

    # the next error is logged again in full
    env.home.out.append((hgnt_flit(D.HGNT_RETRY, 11), None))
    await env.run(cycles=16)
    await links_idle(env, "error after the clear")
    compare(errors, "HOME_ERR_LOG after the clear and a new error",
            await env.read_reg("HOME_ERR_LOG"),
            home_log("s_hgnt", "unexpected", D.HGNT_RETRY, 0, 11))
    await env.apb_write(spec.REG["IRQ_STATUS"], HOME_ERR)
    await env.run(cycles=2)
    if int(dut.irq.value):
        errors.append("irq high after HOME_ERR was cleared in IRQ_STATUS")
    raise_errors(env, errors)
    await env.finish()
    require_poison(env, line_of(target), range(4, 8))


@cocotb.test()
async def test_home_errors_on_live_lines(dut):
    """Errors on the grant of a waiting miss buffer, each followed by a reset."""
    env = await make_env(dut, NAME, seed=74, options=OPTIONS)
    errors = []
    notes = []

    def credit_grant_while_waiting(line):
        def hook(cycle, acquired):
            if acquired == line:
                tag = env.home.acquire_log[-1][2]
                env.home.out.append((hgnt_flit(D.HGNT_CREDIT, tag), None))
        env.home.acquire_hooks.append(hook)
        return lambda tag: home_log("s_hgnt", "unexpected", D.HGNT_CREDIT, 0, tag)

    def beat_zero_twice(line):
        def hook(cycle, granted, flits):
            if granted == line:
                flits.insert(1, flits[0])
        env.home.grant_hooks.append(hook)
        return lambda tag: home_log("s_hgnt", "unexpected", D.HGNT_GRANT, 0, tag)

    def slice_zero_parity(line):
        env.s_hgnt.faults = ParityFault(0b1, match=lambda f: hgnt_type(f) == D.HGNT_GRANT)
        return lambda tag: home_log("s_hgnt", "parity", D.HGNT_GRANT, 0, tag)

    class RepeatRetry:
        """Sends the home's RETRY a second time, to a miss buffer already parked."""

        def apply(self, flit, par, width, parity_width, is_sync=False):
            if hgnt_type(flit) == D.HGNT_RETRY and env.home.retry_rate:
                env.home.retry_rate = 0.0
                env.home.out.append((flit, None))
            return flit, par

    def retry_to_parked(line):
        env.home.retry_rate = 1.0
        env.s_hgnt.faults = RepeatRetry()
        return lambda tag: home_log("s_hgnt", "unexpected", D.HGNT_RETRY, 0, tag)

    for index, (case, arm) in enumerate((("CREDIT_GRANT to a waiting miss buffer",
                                          credit_grant_while_waiting),
                                         ("GRANT beat 0 twice", beat_zero_twice),
                                         ("GRANT beat 0 slice 0 parity", slice_zero_parity),
                                         ("RETRY to a parked miss buffer", retry_to_parked))):
        addr = line_addr(6, 1 + index)
        expected = arm(line_of(addr))
        requester = env.requester(1, timeout=100000)
        requester.push(D.OP_ADD, D.SIZE_64, addr, 1)
        await env.run(until=lambda: env.home.acquire_log, max_cycles=400, what=f"{case}: acquire")
        tag = env.home.acquire_log[-1][2]
        await env.run(until=lambda: env.home.grants and not env.home.out, max_cycles=600,
                      what=f"{case}: grant sent")
        await env.run(cycles=300)
        compare(errors, f"{case}: HOME_ERR_LOG", await env.read_reg("HOME_ERR_LOG"),
                expected(tag))
        compare(errors, f"{case}: IRQ_STATUS", await env.read_reg("IRQ_STATUS"), HOME_ERR)
        if env.s_hgnt.credits != D.HGNT_CREDITS:
            errors.append(f"{case}: {env.s_hgnt.credits} s_hgnt credits back, expected "
                          f"{D.HGNT_CREDITS}")
        # the specification leaves the line's fate open, but an answer must be right
        answered = requester.all[-1].final
        notes.append(f"{case}: the ADD on the line was "
                     f"{'answered' if answered else 'not answered'}")
        old = env.memory.line(line_of(addr)).read(addr % 64, 8)
        if answered and answered[1:] != (D.ST_OK, old):
            errors.append(f"{case}: the ADD answered {answered[1:]}, the line held {old:#x}")
        env.home.acquire_hooks.clear()
        env.home.grant_hooks.clear()
        env.s_hgnt.faults = None
        env.home.retry_rate = 0.0

        # a reset recovers, and traffic after it is checked against a fresh model
        await env.reset(cycles=8)
        compare(errors, f"{case}: HOME_ERR_LOG after reset",
                await env.read_reg("HOME_ERR_LOG"), 0)
        env.counter(addr)
        await env.do(2, D.OP_ADD, D.SIZE_64, addr, 5)
        await env.do(2, D.OP_ADD, D.SIZE_64, line_addr(7, 1 + index), 5)
        await env.finish()
    for note in notes:
        env.log.info(note)
    raise_errors(env, errors)


# ERR_LOG CONTENTS

@cocotb.test()
async def test_err_log_every_ram(dut):
    """ERR_LOG, ERR_LOG_ROW and counts for single and double flips in every SECDED RAM."""
    env = await make_env(dut, NAME, seed=72, options=OPTIONS)
    errors = []

    async def logged(case, ram, uncorrectable, syndrome, rows, corrected=0, uncorrected=0):
        await env.run(cycles=8)
        compare(errors, f"{case}: ERR_LOG", await env.read_reg("ERR_LOG"),
                err_log(ram, uncorrectable, syndrome))
        row = await env.read_reg("ERR_LOG_ROW")
        if row not in rows:
            errors.append(f"{case}: ERR_LOG_ROW {row:#x}, expected one of "
                          f"{[hex(r) for r in list(rows)[:4]]}")
        compare(errors, f"{case}: CORR_COUNT", await env.read_reg("CORR_COUNT"), corrected)
        compare(errors, f"{case}: UNCORR_COUNT", await env.read_reg("UNCORR_COUNT"), uncorrected)
        status = (CORR if corrected else 0) | (UNCORR if uncorrected else 0)
        compare(errors, f"{case}: IRQ_STATUS", await env.read_reg("IRQ_STATUS"), status)
        return row

    def forget(request):
        """A POISONED answer that executed nothing leaves the replay."""
        env.finals.remove(request)

    # CACHE DATA
    set_index, bank = 20, 3
    addr = line_addr(set_index, 1, 8 * bank)
    env.counter(addr)
    await env.do(0, D.OP_LOAD, D.SIZE_64, addr)
    await clear_error_state(env)
    mask, syndrome = single_flip("cache_data")
    for way in range(D.NUM_WAY):
        env.inject("cache_data", bank, spec.cache_row(set_index, way), mask)
    await env.run(cycles=D.NUM_WAY + 4)
    await env.do(0, D.OP_ADD, D.SIZE_64, addr, 0)
    row = await logged("cache single", "cache_data", False, syndrome,
                       [cache_log_row(bank, set_index, way) for way in range(D.NUM_WAY)],
                       corrected=1)
    way = row & (D.NUM_WAY - 1)
    for other in range(D.NUM_WAY):
        if other != way:
            env.inject("cache_data", bank, spec.cache_row(set_index, other), mask)
    await env.run(cycles=D.NUM_WAY + 4)

    await clear_error_state(env)
    mask2, syndrome2 = double_flip("cache_data")
    env.tolerance.cache_dbe_sets.add((set_index, bank))
    env.inject("cache_data", bank, spec.cache_row(set_index, way), mask2)
    await env.run(cycles=4)
    poisoned = await env.do(0, D.OP_ADD, D.SIZE_64, addr, 1)
    require(poisoned.final[1:] == (D.ST_POISONED, spec.POISONED_VALUE),
            f"ADD on a double-flipped cache row answered {poisoned.final[1:]}")
    await logged("cache double", "cache_data", True, syndrome2,
                 [cache_log_row(bank, set_index, way)], uncorrected=1)

    # an uncorrectable error replaces a logged correctable one, never the reverse
    await clear_error_state(env)
    env.tolerance.cache_dbe_sets.add((set_index, 6))
    env.inject("cache_data", 5, spec.cache_row(set_index, way), mask)
    await env.run(cycles=4)
    await env.do(0, D.OP_ADD, D.SIZE_64, addr - 8 * bank + 40, 0)
    await logged("cache single before double", "cache_data", False, syndrome,
                 [cache_log_row(5, set_index, way)], corrected=1)
    env.inject("cache_data", 6, spec.cache_row(set_index, way), mask2)
    await env.run(cycles=4)
    await env.do(0, D.OP_ADD, D.SIZE_64, addr - 8 * bank + 48, 0)
    await logged("double after single", "cache_data", True, syndrome2,
                 [cache_log_row(6, set_index, way)], corrected=1, uncorrected=1)
    env.inject("cache_data", 7, spec.cache_row(set_index, way), mask)
    await env.run(cycles=4)
    await env.do(0, D.OP_ADD, D.SIZE_64, addr - 8 * bank + 56, 0)
    await logged("single after double", "cache_data", True, syndrome2,
                 [cache_log_row(6, set_index, way)], corrected=2, uncorrected=1)

    # TRACKER OPERANDS, flipped while the operation waits for its grant
    for case, flip, uncorrectable in (("operand single", single_flip, False),
                                      ("operand double", double_flip, True)):
        await clear_error_state(env)
        target = line_addr(21, 1 + int(uncorrectable))
        env.counter(target)
        requester = env.requester(4, timeout=100000)
        requester.push(D.OP_ADD, D.SIZE_64, target, 77)
        await env.run(cycles=20)
        request = requester.all[-1]
        require(request.deliveries and request.final is None,
                f"{case}: the ADD was not waiting for its grant when the flip went in")
        mask, syndrome = flip("operand")
        for entry in range(D.NUM_TRK):
            env.inject("operand", 0, entry, mask)
        await env.run(until=lambda: request.final is not None, max_cycles=2000, what=case)
        if uncorrectable:
            require(request.final[1:] == (D.ST_POISONED, spec.POISONED_VALUE),
                    f"{case}: ADD answered {request.final[1:]}")
            forget(request)
        await logged(case, "operand", uncorrectable, syndrome, range(D.NUM_TRK),
                     corrected=int(not uncorrectable), uncorrected=int(uncorrectable))

    # RESPONSE POOL COPIES, flipped under a stored response and read by its replay
    raw = env.raw(9)
    original = raw.send(0, 0, D.OP_ADD, D.SIZE_64, line_addr(22, 1), 9)
    await env.run(until=lambda: original.final is not None, max_cycles=2000, what="original")
    pool_rows = set()
    for copy in (0, 1):
        for case, flip, uncorrectable in (("single", single_flip, False),
                                          ("double", double_flip, True)):
            await clear_error_state(env)
            mask, syndrome = flip("pool")
            for entry in range(D.NUM_POOL):
                env.inject("pool", copy, entry, mask)
            await env.run(cycles=D.NUM_POOL + 4)
            seen = len(original.responses)
            raw.resend(original)
            await env.run(until=lambda: len(original.responses) > seen, max_cycles=2000,
                          what=f"replay, pool copy {copy} {case}")
            if original.responses[-1][1:] != original.final[1:]:
                errors.append(f"pool copy {copy} {case}: replay {original.responses[-1][1:]}, "
                              f"original {original.final[1:]}")
            pool_rows.add(await logged(f"pool copy {copy} {case}", f"pool{copy}", uncorrectable,
                                       syndrome, range(D.NUM_POOL),
                                       corrected=int(not uncorrectable),
                                       uncorrected=int(uncorrectable)))
            for entry in range(D.NUM_POOL):
                env.inject("pool", copy, entry, mask)
            await env.run(cycles=D.NUM_POOL + 4)
    if len(pool_rows) != 1:
        errors.append(f"one stored response logged at pool rows {sorted(pool_rows)}")
    raw.send_ack(1)

    # WRITEBACK SLOTS, flipped while the WRITEBACK waits for an m_hreq credit
    for index, (case, flip, uncorrectable, beat) in enumerate(
            (("writeback single", single_flip, False, 1),
             ("writeback double", double_flip, True, 0))):
        await clear_error_state(env)
        residents = [line_addr(23, tag) for tag in range(1, 5)]
        for resident in residents:
            await env.do(0, D.OP_ADD, D.SIZE_64, resident, 1)
        if uncorrectable:
            for granule in range(4):
                env.tolerance.cache_dbe_sets.add((23, granule))
        env.m_hreq.withhold_rate = 1.0
        env.m_hreq.max_hold = 10 ** 9
        for step in range(3):
            await env.run(cycles=2)
            env.requester(10 + step).push(D.OP_ADD, D.SIZE_64, line_addr(24 + step, 1 + index), 1)
        await env.run(until=lambda: env.m_hreq.unit_credits <= 1, max_cycles=2000,
                      what=f"{case}: acquires to use the m_hreq credits")
        newcomer = line_addr(23, 9 + index)
        env.requester(20).push(D.OP_ADD, D.SIZE_64, newcomer, 1)
        await env.run(until=lambda: env.home.acquire_log[-1][1] == line_of(newcomer),
                      max_cycles=2000, what=f"{case}: acquire of the fifth line")
        await env.run(cycles=40)
        mask, syndrome = flip("writeback")
        for slot in range(D.NUM_MB):
            env.inject("writeback", 0, slot << 1 | beat, mask)
        await env.run(cycles=40)
        written = len(env.home.writeback_log)
        env.m_hreq.withhold_rate = 0.0
        env.m_hreq.max_hold = 16
        await env.run(until=lambda: len(env.home.writeback_log) > written, max_cycles=2000,
                      what=f"{case}: WRITEBACK")
        _, line, tag, *beats = env.home.writeback_log[-1]
        await env.drain()
        await logged(case, "writeback", uncorrectable, syndrome, [tag << 1 | beat],
                     corrected=int(not uncorrectable), uncorrected=int(uncorrectable))
        if uncorrectable and beats[beat]["poison"] != 0xF:
            errors.append(f"{case}: WRITEBACK beat {beat} of line {line:#x} sent with poison "
                          f"{beats[beat]['poison']:#x}, expected all four granules poisoned")

    # BARRIER TABLE
    await env.stage_barrier(40, 3)
    await env.stage_barrier(41, 3)
    await clear_error_state(env)
    mask, syndrome = single_flip("barrier")
    env.inject("barrier", 0, 40, mask)
    await env.run(cycles=4)
    query = await env.do(5, D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(40, 0))
    require(query.final[1] == D.ST_OK, f"BAR_QUERY on a single flip answered {query.final[1:]}")
    await logged("barrier single", "barrier", False, syndrome, [40], corrected=1)
    for rid in (5, 6, 7):
        await env.do(rid, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(40, 0))

    await clear_error_state(env)
    mask, syndrome = double_flip("barrier")
    env.inject("barrier", 0, 41, mask)
    await env.run(cycles=4)
    query = await env.do(5, D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(41, 0))
    require(query.final[1:] == (D.ST_POISONED, spec.POISONED_VALUE),
            f"BAR_QUERY on a double flip answered {query.final[1:]}")
    forget(query)
    await logged("barrier double", "barrier", True, syndrome, [41], uncorrected=1)

    # a staging write rewrites the bad row, with N and G zero, so the model's staging holds
    await env.stage_barrier(41, 2)
    for generation in range(3):
        for rid in (5, 6):
            await env.do(rid, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(41, generation))
    await env.do(7, D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(41, 0))
    raise_errors(env, errors)
    await env.finish()
    require_poison(env, line_of(addr), (bank, 6))


# BARRIERS UNDER FLIT DROPS

@cocotb.test()
async def test_barrier_wrap_under_drops(dut):
    """Arrivals and queries past a generation wrap with 1% drops, staging and late arrivals."""
    env = await make_env(dut, NAME, seed=73, options=OPTIONS)
    bar = 17
    await env.stage_barrier(bar, 3)
    env.set_fabric_faults(0.01, 0.001)
    members = [env.requester(rid, timeout=300) for rid in (1, 2, 3)]
    watcher = env.requester(4, timeout=300)
    late = env.requester(5, timeout=300)
    count = 3
    rng = random.Random(73)
    for generation in range(spec.BAR_GEN_MOD):
        current = generation
        order = members[:count]
        rng.shuffle(order)

        # a deferred staging write: one arrival counted, then the member count changes
        if generation in (60, 180):
            order[0].push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(bar, current))
            await env.drain()
            count = 2 if generation == 60 else 3
            await env.stage_barrier(bar, count)
            order = order[1:]
        for member in order:
            member.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(bar, current))
        if generation % 5 == 0:
            watcher.push(D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(bar, 0))
        if generation in (1, 120, 254):
            late.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(bar, (current - 2) % 256))
        await env.drain()

        # an immediate staging write with nothing counted, twice before one release
        if generation == 100:
            await env.stage_barrier(bar, 3)
            await env.stage_barrier(bar, count)

    # after the wrap: arrivals short of a release, queries, and late arrivals for 254 and 255
    for member in members[:count - 1]:
        member.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(bar, 0))
        watcher.push(D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(bar, 0))
    for generation in (254, 255):
        late.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(bar, generation))
    await env.drain()

    # RELEASE events stay faulted, so the end check takes them as a subset
    env.req_faults.drop_rate = env.req_faults.flip_rate = 0.0
    env.rsp_faults.drop_rate = env.rsp_faults.flip_rate = 0.0
    await env.run(cycles=200)
    require("barrier_generation_wrap_late_arrival" in env.coverage.corners,
            "no late arrival after the generation wrapped")
    drops = await env.read_reg("REQ_PAR_DROPS")
    require(drops == env.req_faults.flipped,
            f"REQ_PAR_DROPS {drops}, the fabric flipped {env.req_faults.flipped} s_req flits")
    dropped = sum(f.dropped for f in (env.req_faults, env.rsp_faults, env.evt_faults))
    env.log.info("barrier wrap: %d flits dropped, %d timeouts", dropped, env.stats["timeouts"])
    require(dropped > 0 and env.stats["timeouts"] > 0, "no flit was dropped, nothing resent")
    await env.finish()


# QUARANTINE

@cocotb.test()
async def test_quarantine_last_way_refused(dut):
    """Double flips in all four ways of a set: three quarantined, the last way refused."""
    env = await make_env(dut, NAME, seed=75, options=OPTIONS)
    set_index = 25
    residents = [line_addr(set_index, tag) for tag in range(1, 5)]
    for resident in residents:
        await env.do(0, D.OP_LOAD, D.SIZE_64, resident)
    await clear_error_state(env)
    mask, syndrome = double_flip("cache_data")
    env.tolerance.cache_dbe_sets.add((set_index, 0))
    for way in range(D.NUM_WAY):
        env.inject("cache_data", 0, spec.cache_row(set_index, way), mask)
    await env.run(cycles=D.NUM_WAY + 4)
    for resident in residents:
        request = await env.do(1, D.OP_ADD, D.SIZE_64, resident, 1)
        require(request.final[1:] == (D.ST_POISONED, spec.POISONED_VALUE),
                f"{request.describe()} on a double flip answered {request.final[1:]}")
    await env.run(cycles=400)
    errors = []
    compare(errors, "QUARANTINE_COUNT", await env.read_reg("QUARANTINE_COUNT"), D.NUM_WAY - 1)
    compare(errors, "UNCORR_COUNT", await env.read_reg("UNCORR_COUNT"), D.NUM_WAY)
    compare(errors, "ERR_LOG", await env.read_reg("ERR_LOG"),
            err_log("cache_data", True, syndrome))
    row = await env.read_reg("ERR_LOG_ROW")
    if row >> D.WAY_W != set_index:
        errors.append(f"ERR_LOG_ROW {row:#x} is not bank 0 of set {set_index}")
    kept = [resident for resident in residents if line_of(resident) in env.home.owned]
    env.log.info("%d of the four lines held after the quarantines", len(kept))
    raise_errors(env, errors)

    # Traffic through the one usable way, on the old lines and on new ones. A quarantined
    # way is never filled again, so at most one new line of the set is ever held.
    newcomers = [line_addr(set_index, tag) for tag in range(5, 13)]
    held_peak = [0]
    step = env.step

    def step_and_count():
        step()
        held = sum(1 for addr in newcomers if line_of(addr) in env.home.owned)
        held_peak[0] = max(held_peak[0], held)

    env.step = step_and_count
    requesters = env.add_requesters(8, first=8, timeout=8000)
    addresses = residents + newcomers
    for addr in addresses:
        env.counter(addr + 8)
    rng = random.Random(75)
    for requester in requesters:
        for _ in range(12):
            addr = rng.choice(addresses)
            offset = 8 if rng.random() < 0.7 else 8 * rng.randrange(8)
            requester.push(D.OP_ADD, D.SIZE_64, addr + offset, rng.randrange(1, 999))
    await env.drain()
    compare(errors, "QUARANTINE_COUNT after traffic", await env.read_reg("QUARANTINE_COUNT"),
            D.NUM_WAY - 1)
    if held_peak[0] > 1:
        errors.append(f"{held_peak[0]} new lines of set {set_index} held at once with one "
                      f"usable way")
    raise_errors(env, errors)
    await env.finish()
    for resident in residents:
        require_poison(env, line_of(resident), (0,))


# RESET

def drive_apb_setup(env, addr):
    """Start an APB read outside the APB master, whose loop would idle the bus."""
    if env.apb.task is not None:
        env.apb.task.cancel()
        env.apb.task = None
    env.apb.psel.set(1)
    env.apb.penable.set(0)
    env.apb.pwrite.set(0)
    env.apb.paddr.set(addr)


async def finish_apb_read(env):
    env.apb.penable.set(1)
    for _ in range(8):
        await env.run(cycles=1)
        if int(env.dut.s_apb_pready.value):
            data = env.dut.s_apb_prdata.value.to_unsigned()
            slverr = int(env.dut.s_apb_pslverr.value)
            await env.run(cycles=1)
            env.apb.idle()
            return data, slverr
    raise TestFailure("PREADY not seen for the APB read after reset")


def open_snoop(env, line, kind, ident):
    """Register a snoop with the home model and put it on s_snp now."""
    env.home.snoops[ident] = (line, kind, env.cycle)
    env.home.snoop_line[line] = ident
    env.home.last_snoop_kind[line] = kind
    env.s_snp.drive(env.cycle, snoop_flit(kind, ident, line))


@cocotb.test()
async def test_reset_first_cycle_every_input(dut):
    """s_req, s_hgnt, s_snp and APB all transfer in the first cycle after reset."""
    env = await make_env(dut, NAME, seed=76, options=OPTIONS)
    held = line_addr(8, 1)
    await env.do(1, D.OP_ADD, D.SIZE_64, held, 1)
    await env.reset(cycles=10)

    # the first rising edge with rst_n high samples every input below
    requester = env.requester(1)
    target = line_addr(9, 1)
    env.counter(target)
    requester.push(D.OP_ADD, D.SIZE_64, target, 5)
    env.drive_requests(env.cycle)
    first_cycle = env.cycle
    env.s_hgnt.drive(env.cycle, hgnt_flit(D.HGNT_WB_ACK, 6))
    open_snoop(env, line_of(held), D.SNP_INV_RET_DIRTY, 5)
    drive_apb_setup(env, spec.REG["ID"])
    await env.run(cycles=1)
    data, slverr = await finish_apb_read(env)

    errors = []
    request = requester.all[-1]
    if request.sends != [first_cycle]:
        errors.append(f"the ADD left at {request.sends}, not with rst_n rising at {first_cycle}")
    if slverr or data != spec.REG_RESET["ID"]:
        errors.append(f"ID read in the first cycle after reset: {data:#x}, PSLVERR {slverr}")
    await env.run(until=lambda: not env.home.snoops, max_cycles=200,
                  what="answer to the snoop of a line discarded by reset")
    answer = env.home.snoop_log[-1]
    if answer[1] != line_of(held) or answer[3] is not None:
        errors.append("INV_RET_DIRTY on a line dropped by reset was not answered INV without "
                      "data")
    await links_idle(env, "first cycle after reset")
    compare(errors, "HOME_ERR_LOG after a WB_ACK in the first cycle",
            await env.read_reg("HOME_ERR_LOG"),
            home_log("s_hgnt", "unexpected", D.HGNT_WB_ACK, 0, 6))
    await env.run(until=lambda: request.final is not None, max_cycles=2000, what="first ADD")
    if request.final[1] != D.ST_OK:
        errors.append(f"ADD in the first cycle after reset answered {request.final[1:]}")
    raise_errors(env, errors)
    await env.finish()


@cocotb.test()
async def test_reset_mid_traffic_everything(dut):
    """Reset with misses, writebacks, held snoops and barrier operations in flight."""
    env = await make_env(dut, NAME, seed=77, options=OPTIONS)
    await env.stage_barrier(12, 4)
    env.home.snoop_rate = 0.05
    env.home.wb_ack_delay = (100, 200)
    env.m_hreq.withhold_rate = 0.5
    requesters = env.add_requesters(16, timeout=3000)
    addresses = [line_addr(s, t) for s in range(26, 29) for t in range(1, 9)]
    fill_random(env, requesters, 30, addresses, seed=77)
    for rid in (40, 41, 42):
        env.requester(rid, timeout=3000).push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(12, 0))

    def in_flight():
        outstanding = sum(len(r.outstanding) for r in env.requesters.values())
        return (outstanding, len(env.home.requests), len(env.home.snoops),
                len(env.home.wb_waiting) + len(env.home.writeback_beats))

    await env.run(until=lambda: all(in_flight()), max_cycles=6000,
                  what="misses, snoops and writebacks open together")
    for rid in (43, 44):
        env.requester(rid, timeout=3000).push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(12, 0))
    env.requester(45, timeout=3000).push(D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(12, 0))
    await env.run(cycles=2)
    env.log.info("reset with %d requests, %d acquires, %d snoops, %d writebacks open",
                 *in_flight())
    await env.reset(cycles=12)
    env.m_hreq.withhold_rate = 0.0
    env.home.wb_ack_delay = (4, 4)

    errors = []
    for name, value in spec.REG_RESET.items():
        compare(errors, f"{name} after reset", await env.read_reg(name), value)
    raise_errors(env, errors)

    # the model restarts from the home image
    fill_random(env, requesters, 20, addresses, seed=78)
    await env.stage_barrier(12, 2)
    for generation in range(2):
        for rid in (40, 41):
            env.requester(rid).push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(12, generation))
        await env.drain()
    await env.finish()


# COVER POINTS

@cocotb.test()
async def test_input_buffer_full(dut):
    """Immediate responses wait for m_rsp credits until the eight-flit buffer fills."""
    env = await make_env(dut, NAME, seed=78, options=OPTIONS)
    idle = line_addr(10, 1)
    await env.do(1, D.OP_ADD, D.SIZE_64, idle, 1)
    env.m_rsp.withhold_rate = 1.0
    env.m_rsp.max_hold = 10 ** 9
    raws = [env.raw(20 + index) for index in range(4)]
    bad = []
    for raw in raws:
        for seq in range(D.WINDOW):
            bad.append(raw.send(seq, 0, 25, D.SIZE_64, 0, expect_error=True))
    await env.run(until=lambda: env.s_req.credits == 0 and env.m_rsp.unit_credits == 0,
                  max_cycles=2000, what="input buffer and m_rsp credits used up")
    await env.run(cycles=100)
    require(env.s_req.credits == 0, "the input buffer drained with no m_rsp credit")

    # snoops are not blocked behind the stalled requests
    require(env.home.snoop(env.cycle, line_of(idle), D.SNP_CLEAN_INV), "snoop not sent")
    await env.run(until=lambda: not env.home.snoops, max_cycles=200,
                  what="snoop answer with the request buffer full")

    env.m_rsp.withhold_rate = 0.0
    env.m_rsp.max_hold = 16
    await env.run(until=lambda: all(r.final is not None for r in bad), max_cycles=4000,
                  what="PROTOCOL_ERROR for every flit")
    require(all(r.final[1] == D.ST_PROT_ERR for r in bad), "a bad opcode was not PROTOCOL_ERROR")
    count = await env.read_reg("PROT_ERR_COUNT")
    require(count == len(bad), f"PROT_ERR_COUNT {count}, {len(bad)} bad opcodes sent")
    for raw in raws:
        raw.outstanding.clear()
    await env.do(1, D.OP_ADD, D.SIZE_64, idle, 2)
    await env.finish()
