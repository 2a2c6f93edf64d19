import os
import random

import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import INTEGER_OPS, line_of, op_name, status_name
from tb.scenarios import line_addr, make_env, fill_counter, completions_between, target_line
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_targets"
OPTIONS = BENCH["parameters"]
LONG = os.environ.get("RFA_LONG") == "1"


HIT_OPS = INTEGER_OPS + [D.OP_FADD, D.OP_MON_ARM]
HIT_CASES = ([(opc, size) for opc in HIT_OPS for size in (D.SIZE_32, D.SIZE_64)]
             + [(D.OP_CAS128, D.SIZE_128)])
HIT_BANKS = (0, 6)                      # each case is measured on a word of each
HIT_IDLE = 48                           # cycles after the warming LOAD, past its ACK
FP_ONE = {D.SIZE_32: 0x3F800000, D.SIZE_64: 0x3FF0000000000000}


def case_name(opc, size):
    return f"{op_name(opc)} {8 * spec.SIZE_BYTES[size]}-bit"


def hit_operand(env, opc, size, addr):
    """An operand for each opcode, with the compare value of CAS and CAS128 taken from
    the line as granted, so that they write."""
    nbytes = spec.SIZE_BYTES[size]
    old = env.memory.line(line_of(addr)).read(addr % D.LINE_BYTES, nbytes)
    if opc == D.OP_CAS128:
        return old | (old ^ 0x5A5A) << spec.OPND_B128_LSB
    if opc == D.OP_CAS:
        return old | (old ^ 0x5A) << spec.OPND_B_LSB
    if opc == D.OP_FADD:
        return FP_ONE[size]
    return 0x3


@cocotb.test()
async def test_target_hit_latency(dut):
    """Every opcode that can hit, on 32 and 64 bits, alone in an idle unit: m_rsp flit
    valid by cycle 14 after the s_req flit."""
    env = await make_env(dut, NAME, seed=51, options=OPTIONS)
    figures = {}
    index = 0
    for opc, size in HIT_CASES:
        for bank in HIT_BANKS:
            addr = line_addr(index % D.NUM_SET, 1 + index // D.NUM_SET, 8 * bank)
            index += 1
            await env.do(1, D.OP_LOAD, D.SIZE_64, addr)
            await env.run(cycles=HIT_IDLE)
            request = await env.do(1, opc, size, addr, hit_operand(env, opc, size, addr))
            if not request.hit:
                raise TestFailure(f"{request.describe()} missed after its warming LOAD")
            if request.final[1] != D.ST_OK:
                raise TestFailure(f"{request.describe()} answered "
                                  f"{status_name(request.final[1])}, OK expected")
            latency = request.final[0] - request.deliveries[0][1]
            name = case_name(opc, size)
            figures[name] = max(figures.get(name, 0), latency)

    for name, latency in figures.items():
        text = f"HIT {name}: {latency} cycles"
        env.log.info(text)
        print(text, flush=True)
    worst = max(figures.values())
    good = target_line(env, "hit_latency", worst, spec.HIT_LATENCY_TARGET,
                       higher_is_better=False, unit=" cycles")
    await env.finish()
    if not good:
        over = ", ".join(f"{name} {latency}" for name, latency in figures.items()
                         if latency > spec.HIT_LATENCY_TARGET)
        raise TestFailure(f"hit latency {worst} cycles, target {spec.HIT_LATENCY_TARGET} "
                          f"cycles, over target: {over}")


@cocotb.test()
async def test_target_contended_add(dut):
    """64-bit ADD to one word from 64 requesters with full windows, after warm-up."""
    env = await make_env(dut, NAME, seed=52, options=OPTIONS)
    word = line_addr(20, 1)
    env.counter(word)
    await env.do(0, D.OP_LOAD, D.SIZE_64, word)
    requesters = env.add_requesters(64, first=1, timeout=8000, ack_idle=200)
    per_requester = 120 if LONG else 50
    fill_counter(requesters, per_requester, word, seed=52)
    start = env.cycle
    warm_up = 300
    await env.run(until=lambda: sum(len(r.pending) for r in requesters) < 64 * 8,
                  max_cycles=100000, what="contended stream")
    end = env.cycle
    completed = completions_between(env, start + warm_up, end)
    rate = completed / max(1, end - start - warm_up)
    env.log.info("contended ADD: %d completions in cycles %d to %d, %d RETRY",
                 completed, start + warm_up, end, env.stats["retries"])
    good = target_line(env, "contended_add", rate, spec.CONTENDED_ADD_TARGET,
                       unit=" per cycle")
    await env.finish()
    if not good:
        raise TestFailure(f"contended ADD {rate:.3f} per cycle, target "
                          f"{spec.CONTENDED_ADD_TARGET}")


@cocotb.test()
async def test_target_distinct_miss(dut):
    """Atomics to distinct missing lines with a 120-cycle home latency."""
    env = await make_env(dut, NAME, seed=53, options=OPTIONS,
                         home_latency=(spec.MISS_HOME_LATENCY, spec.MISS_HOME_LATENCY))
    requesters = env.add_requesters(32, timeout=8000)
    per_requester = 60 if LONG else 24
    tag = 1
    for requester in requesters:
        for _ in range(per_requester):
            requester.push(D.OP_ADD, D.SIZE_64, line_addr(tag % 64, 1 + tag // 64), 1)
            tag += 1
    start = env.cycle
    warm_up = 400
    await env.run(until=lambda: sum(len(r.pending) for r in requesters) < 32 * 4,
                  max_cycles=100000, what="distinct misses")
    end = env.cycle
    completed = completions_between(env, start + warm_up, end)
    rate = completed / max(1, end - start - warm_up)
    good = target_line(env, "distinct_miss", rate, spec.DISTINCT_MISS_TARGET,
                       unit=" per cycle")
    await env.finish()
    if not good:
        raise TestFailure(f"distinct misses {rate:.3f} per cycle, target "
                          f"{spec.DISTINCT_MISS_TARGET}")
