import pathlib
import random

import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import fadd
from tb.scenarios import line_addr, make_env
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_sync"
OPTIONS = BENCH["parameters"]

CASES = pathlib.Path(__file__).resolve().parents[1] / "cases"


def special_values(format_name):
    values = []
    for line in (CASES / "fadd_special_values.txt").read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields and fields[0] == format_name:
            values.append(int(fields[1], 16))
    if not values:
        raise TestFailure(f"no {format_name} values in fadd_special_values.txt")
    return values


def barrier(bar, generation):
    return bar | generation << 8


async def fadd_sequence(env, size, specials):
    """Every pair of special values, then random values, then eight requesters at once."""
    fadd(0, 0, 4)  # softfloat must import, or the test fails here
    rng = random.Random(size)
    bits = 32 if size == D.SIZE_32 else 64
    addr = line_addr(5, 1, 8 if bits == 64 else 4)
    for old in specials:
        for addend in specials:
            await env.do(1, D.OP_SWAP, size, addr, old)
            request = await env.do(1, D.OP_FADD, size, addr, addend)
            if request.final[1] != D.ST_OK:
                raise TestFailure(f"{request.describe()}: status {request.final[1]}")
    for _ in range(60):
        await env.do(1, D.OP_SWAP, size, addr, rng.getrandbits(bits))
        await env.do(1, D.OP_FADD, size, addr, rng.getrandbits(bits))
    value = 0x3F800000 if bits == 32 else 0x3FF0000000000000
    await env.do(1, D.OP_SWAP, size, addr, value)
    for rid in range(8, 16):
        for _ in range(8):
            env.requester(rid, timeout=6000).push(D.OP_FADD, size, addr,
                                                  rng.choice(specials[8:]))
    await env.finish()


@cocotb.test()
async def test_fadd_fp32(dut):
    """FADD on binary32, checked result by result against softfloat."""
    env = await make_env(dut, NAME, seed=61, options=OPTIONS)
    await fadd_sequence(env, D.SIZE_32, special_values("fp32"))


@cocotb.test()
async def test_fadd_fp64(dut):
    """FADD on binary64, checked result by result against softfloat."""
    env = await make_env(dut, NAME, seed=62, options=OPTIONS)
    await fadd_sequence(env, D.SIZE_64, special_values("fp64"))


@cocotb.test()
async def test_dr4_fadd_then_op_every_gap(dut):
    """SWAP, LOAD, CAS and ADD behind an FADD on one granule, issue gaps 1 to 5."""
    env = await make_env(dut, NAME, seed=63, options=OPTIONS)
    first, second = env.requester(1, timeout=6000), env.requester(2, timeout=6000)
    addr = line_addr(6, 1)
    await env.do(3, D.OP_SWAP, D.SIZE_64, addr, 0x3FF0000000000000)
    for size in (D.SIZE_64, D.SIZE_32):
        for opc in (D.OP_SWAP, D.OP_LOAD, D.OP_CAS, D.OP_ADD):
            for gap in range(1, 6):
                start = env.cycle + 3
                env.at(start, lambda s=size: first.push(D.OP_FADD, s, addr, 0x3FF0000000000000
                                                        if s == D.SIZE_64 else 0x3F800000))
                env.at(start + gap, lambda o=opc, s=size: second.push(o, s, addr, 0x40000000))
                await env.run(cycles=gap + 4)
                await env.drain()
    await env.finish()


@cocotb.test()
async def test_monitor_wake(dut):
    """MON_ARM wakes on a write by anyone and on loss of the line, not on reads."""
    env = await make_env(dut, NAME, seed=64, options=OPTIONS)
    addr = line_addr(7, 1)

    def wakes(rid):
        return [f for _, f in env.events if f["kind"] == D.EVT_WAKE and f["rid"] == rid]

    async def expect_wake(rid, count, why):
        await env.run(until=lambda: len(wakes(rid)) >= count, max_cycles=500,
                      what=f"WAKE to rid {rid} after {why}")

    await env.do(5, D.OP_MON_ARM, D.SIZE_64, addr)
    await env.do(6, D.OP_ADD, D.SIZE_64, addr + 8, 1)
    await expect_wake(5, 1, "an ADD to the line")
    await env.do(5, D.OP_MON_ARM, D.SIZE_64, addr)
    await env.do(6, D.OP_LOAD, D.SIZE_64, addr)
    await env.do(6, D.OP_CAS, D.SIZE_64, addr, 0x5555 | 1 << 64)
    await env.run(cycles=200)
    if len(wakes(5)) != 1:
        raise TestFailure("WAKE after a LOAD or a failing CAS, which write nothing")
    env.home.snoop(env.cycle, addr >> 6, D.SNP_CLEAN_INV)
    await expect_wake(5, 2, "a snoop took the line")
    await env.do(5, D.OP_MON_ARM, D.SIZE_32, addr + 4)
    await env.do(5, D.OP_SWAP, D.SIZE_32, addr + 4, 9)
    await expect_wake(5, 3, "its own SWAP")
    await env.finish()


@cocotb.test()
async def test_barrier_release(dut):
    """Arrivals, one RELEASE per generation, mismatched generations and staging."""
    env = await make_env(dut, NAME, seed=65, options=OPTIONS)
    await env.stage_barrier(3, 4)
    for generation in range(3):
        for rid in range(4):
            env.requester(rid, timeout=6000).push(D.OP_BAR_ARRIVE, D.SIZE_32, 0,
                                                  barrier(3, generation))
        await env.drain()
    wrong = await env.do(9, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(3, 7))
    if wrong.final[1] != D.ST_CMP_FAIL:
        raise TestFailure(f"arrival for the wrong generation answered {wrong.final[1:]}")
    await env.do(0, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(3, 3))
    await env.stage_barrier(3, 2)
    for rid in (1, 2, 3):
        await env.do(rid, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(3, 3))
    for rid in (4, 5):
        await env.do(rid, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(3, 4))
    await env.do(6, D.OP_BAR_QUERY, D.SIZE_32, 0, barrier(3, 0))
    unconfigured = await env.do(7, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(200, 0))
    if unconfigured.final[1] != D.ST_CMP_FAIL:
        raise TestFailure("arrival at a barrier with no members was not CMP_FAIL")
    await env.run(cycles=100)
    await env.finish()


@cocotb.test()
async def test_barrier_generation_wrap_late_arrival(dut):
    """256 generations wrap the counter, then an arrival for generation 255 comes late."""
    env = await make_env(dut, NAME, seed=66, options=OPTIONS)
    await env.stage_barrier(7, 2)
    first, second = env.requester(1, timeout=6000), env.requester(2, timeout=6000)
    for generation in range(256):
        first.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(7, generation))
        second.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(7, generation))
        await env.drain()
    late = await env.do(3, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(7, 255))
    if late.final[1] != D.ST_CMP_FAIL or (late.final[2] >> 8) & 0xFF != 0:
        raise TestFailure(f"late arrival after the wrap answered {late.final[1:]}")
    if "barrier_generation_wrap_late_arrival" not in env.coverage.corners:
        raise TestFailure("corner not reached")
    await env.run(cycles=100)
    await env.finish()


@cocotb.test()
async def test_dr9_reset_mid_barrier(dut):
    """Reset with arrivals counted, then BAR_ARRIVE in the first cycle after reset."""
    env = await make_env(dut, NAME, seed=67, options=OPTIONS)
    await env.stage_barrier(5, 3)
    for rid in (1, 2):
        await env.do(rid, D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(5, 0))
    await env.reset(cycles=8)
    requester = env.requester(1)
    requester.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier(5, 0))
    await env.run(cycles=1)
    request = requester.all[-1]
    if request.sends[0] != env.cycle:
        raise TestFailure("BAR_ARRIVE did not leave in the first cycle after reset")
    await env.run(until=lambda: request.final is not None, max_cycles=3000,
                  what="BAR_ARRIVE after reset")
    if not request.retries:
        raise TestFailure("BAR_ARRIVE during the clearing walk was not answered RETRY")
    if request.final[1:] != (D.ST_CMP_FAIL, 0):
        raise TestFailure(f"BAR_ARRIVE after the walk answered {request.final[1:]}, the "
                          f"cleared barrier has no members")
    await env.finish()
