import cocotb
from cocotb.triggers import RisingEdge

from tb.defs import D
from tb.flits import SNP
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env, fill_counter

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_snoop"
OPTIONS = BENCH["parameters"]
KINDS = (D.SNP_CLEAN_INV, D.SNP_INV_RET_DIRTY)


def stray_snoop(env, line, kind):
    """Send a snoop whether or not the home node records the unit as owner."""
    home = env.home
    sid = home.next_snoop_id
    while sid in home.snoops:
        sid = (sid + 1) % (1 << D.SNP_ID_W)
    home.next_snoop_id = (sid + 1) % (1 << D.SNP_ID_W)
    home.snoops[sid] = (line, kind, env.cycle)
    home.snoop_line[line] = sid
    home.last_snoop_kind[line] = kind
    home.snoop_out.append(SNP.pack(type=kind, id=sid, line=line))
    home.snoop_count += 1
    return sid


async def expect_miss_answer(env, line, kind):
    sid = stray_snoop(env, line, kind)
    logged = len(env.home.snoop_log)
    await env.run(until=lambda: sid not in env.home.snoops, max_cycles=500,
                  what=f"answer to snoop {sid} on line {line:#x}")
    answers = [entry for entry in env.home.snoop_log[logged:] if entry[1] == line]
    if len(answers) != 1:
        raise TestFailure(f"snoop {sid} on line {line:#x}: {len(answers)} answers")
    if answers[0][3] is not None:
        raise TestFailure(f"snoop {sid} type {kind} on line {line:#x}, which the unit does not "
                          f"hold, was answered with data")


@cocotb.test()
async def test_snoop_miss_answered_without_data(dut):
    """Snoops that find neither the line nor its writeback slot get INV without data."""
    env = await make_env(dut, NAME, seed=61, options=OPTIONS)
    env.add_requesters(4, timeout=4000)

    # never held
    for tag in range(1, 5):
        for kind in KINDS:
            await expect_miss_answer(env, line_of(line_addr(30, tag)), kind)

    # held, then taken back by a snoop that returned data
    held = line_addr(31, 1)
    env.counter(held)
    await env.do(1, D.OP_ADD, D.SIZE_64, held, 5)
    env.home.snoop(env.cycle, line_of(held), D.SNP_INV_RET_DIRTY)
    await env.run(until=lambda: not env.home.snoops, max_cycles=2000, what="first snoop")
    for kind in KINDS:
        await expect_miss_answer(env, line_of(held), kind)

    # held, then evicted by five misses to its set and acknowledged
    evicted = line_addr(32, 1)
    env.counter(evicted)
    await env.do(1, D.OP_ADD, D.SIZE_64, evicted, 7)
    for tag in range(2, 7):
        env.counter(line_addr(32, tag))
        await env.do(2, D.OP_ADD, D.SIZE_64, line_addr(32, tag), 1)
    await env.run(until=env.home.quiet, max_cycles=4000, what="writebacks acknowledged")
    if line_of(evicted) in env.home.owned:
        raise TestFailure(f"line {line_of(evicted):#x} was not written back")
    for kind in KINDS:
        await expect_miss_answer(env, line_of(evicted), kind)

    # a miss answer beside held and queued work on other lines
    hot = line_addr(33, 1)
    env.counter(hot)
    fill_counter([env.requester(rid) for rid in range(4)], 12, hot, seed=61)
    await env.run(cycles=150)
    for tag in range(10, 14):
        await expect_miss_answer(env, line_of(line_addr(33, tag)), KINDS[tag % 2])
    await env.finish()


@cocotb.test()
async def test_snoop_on_clean_line_with_one_add(dut):
    """A snoop lands on a freshly granted clean line at every cycle around the write of
    its one queued ADD, so the read-out follows the write by 0 to a few cycles. The add
    must reach the home image, whatever the snoop type."""
    env = await make_env(dut, NAME, seed=67, options=OPTIONS, home_latency=(30, 30))
    env.add_requesters(2, timeout=4000)
    gaps = []
    cocotb.start_soon(watch_write_to_readout(dut, gaps))
    for delay in range(32):
        addr = line_addr(34 + (delay % 8), 1 + delay)
        line = line_of(addr)
        env.counter(addr)
        env.requester(delay % 2).push(D.OP_ADD, D.SIZE_64, addr, delay + 1)
        await env.run(until=lambda: line in env.home.owned, max_cycles=2000,
                      what=f"grant of line {line:#x}")
        await env.run(cycles=delay)
        if not env.home.snoop(env.cycle, line, KINDS[delay % 2]):
            raise TestFailure(f"snoop on line {line:#x} was not sent")
        await env.run(until=lambda: not env.home.snoops, max_cycles=2000,
                      what=f"answer to the snoop on line {line:#x}")
    await env.finish()
    # A read-out is chosen at the earliest in the cycle after the last write, and taken in
    # the cycle after that.
    if not gaps or min(gaps) > 2:
        raise TestFailure(f"no read-out was taken right behind a write, gaps {sorted(set(gaps))}")


FADD_OPERANDS = ((D.SIZE_64, 0, 0x3FF8000000000000), (D.SIZE_32, 4, 0x3FC00000))


@cocotb.test()
async def test_snoop_on_clean_line_with_one_fadd(dut):
    """The same with one FP64 or FP32 FADD as the line's first and only write. The FADD is
    answered two cycles before its write and its chain ends soon after the answer, so the
    read-out follows the write as closely as for an ADD. The sum must reach the home
    image."""
    env = await make_env(dut, NAME, seed=68, options=OPTIONS, home_latency=(30, 30))
    env.add_requesters(2, timeout=4000)
    gaps = []
    cocotb.start_soon(watch_write_to_readout(dut, gaps))
    for delay in range(32):
        for index, (size, offset, operand) in enumerate(FADD_OPERANDS):
            addr = line_addr(34 + (delay % 8), 40 + 2 * delay + index, offset)
            line = line_of(addr)
            env.requester(delay % 2).push(D.OP_FADD, size, addr, operand)
            await env.run(until=lambda: line in env.home.owned, max_cycles=2000,
                          what=f"grant of line {line:#x}")
            await env.run(cycles=delay)
            if not env.home.snoop(env.cycle, line, KINDS[(delay + index) % 2]):
                raise TestFailure(f"snoop on line {line:#x} was not sent")
            await env.run(until=lambda: not env.home.snoops, max_cycles=2000,
                          what=f"answer to the snoop on line {line:#x}")
    await env.finish()
    if not gaps or min(gaps) > 2:
        raise TestFailure(f"no read-out was taken right behind a write, gaps {sorted(set(gaps))}")


async def watch_write_to_readout(dut, gaps):
    """Cycles from the last atomic write of a way to the take of its read-out."""
    cache = dut.u_cache
    last_write = {}
    cycle = 0
    while True:
        await RisingEdge(dut.clk)
        cycle += 1
        if int(cache.write_valid.value):
            last_write[int(cache.write_index.value)] = cycle
        if int(cache.rdo_accept_valid.value):
            index = int(cache.rdo_accept_index.value)
            if index in last_write:
                gaps.append(cycle - last_write.pop(index))
