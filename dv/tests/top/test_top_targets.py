import os
import random

import cocotb

from tb.defs import D
from tb.flits import HGNT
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
HOME_LEAD = 16                          # cycles a home answer is planned ahead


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


class AnswerSlots:
    """Home queue for s_hgnt that puts GRANT beat 1 and WB_ACK exactly at the home
    latency. The home hands each answer over lead cycles early. When the cycle before a
    GRANT's beat 1 is taken, both beats move to the latest two free cycles before it. When
    the lead cycles hold no such pair, the answer goes to the first free cycles after the
    latency and is counted in late."""

    def __init__(self, env, lead):
        self.env = env
        self.lead = lead
        self.pending = {}                     # s_hgnt cycle -> (flit, line)
        self.late = 0                         # answers placed after the latency

    def append(self, item):
        self.place([item])

    def extend(self, items):
        self.place(list(items))

    def place(self, items):
        last = self.env.cycle + self.lead
        while any(cycle in self.pending for cycle in range(last - len(items) + 1, last + 1)):
            last -= 1
        if last - len(items) + 1 < self.env.cycle:
            # No room before the latency, so the answer goes late, into the first free
            # cycles after it. HomeAnswers counts it as over the latency.
            self.late += 1
            last = self.env.cycle + self.lead + len(items)
            while any(cycle in self.pending for cycle in range(last - len(items) + 1, last + 1)):
                last += 1
        for offset, item in enumerate(items):
            self.pending[last - len(items) + 1 + offset] = item

    def popleft(self):
        """The oldest answer due by this cycle, or no flit."""
        due = [cycle for cycle in self.pending if cycle <= self.env.cycle]
        if not due:
            return None, None
        return self.pending.pop(min(due))

    def __len__(self):
        return len(self.pending)

    def __iter__(self):
        return iter([self.pending[cycle] for cycle in sorted(self.pending)])


class HomeAnswers:
    """Cycles from each ACQUIRE_UNIQUE to its GRANT beat 1 and from beat 1 of each
    WRITEBACK to its WB_ACK, as seen on the ports."""

    def __init__(self, env):
        self.grants = []
        self.wb_acks = []
        home = env.home
        drive = env.s_hgnt.drive

        def seen(cycle, flit):
            if flit is not None:
                fields = HGNT.unpack(flit)
                if fields["type"] == D.HGNT_GRANT and fields["beat"] == 1:
                    asked = next(entry[0] for entry in reversed(home.acquire_log)
                                 if entry[2] == fields["tag"])
                    self.grants.append(cycle - asked)
                elif fields["type"] == D.HGNT_WB_ACK:
                    asked = next(entry[0] for entry in reversed(home.writeback_log)
                                 if entry[2] == fields["tag"])
                    self.wb_acks.append(cycle - asked)
            return drive(cycle, flit)

        env.s_hgnt.drive = seen

    def describe(self, latency):
        parts = []
        for name, waits in (("GRANT", self.grants), ("WB_ACK", self.wb_acks)):
            late = sum(1 for wait in waits if wait > latency)
            parts.append(f"{len(waits)} {name} after {min(waits, default=0)} to "
                         f"{max(waits, default=0)} cycles ({late} over {latency})")
        return ", ".join(parts)


@cocotb.test()
async def test_target_distinct_miss(dut):
    """Atomics to distinct missing lines in a full cache with a 120-cycle home latency,
    counted to GRANT beat 1 and to WB_ACK."""
    latency = spec.MISS_HOME_LATENCY
    env = await make_env(dut, NAME, seed=53, options=OPTIONS)
    env.home.latency = (latency - HOME_LEAD, latency - HOME_LEAD)
    env.home.wb_ack_delay = (latency - HOME_LEAD, latency - HOME_LEAD)
    env.home.out = AnswerSlots(env, HOME_LEAD)
    answers = HomeAnswers(env)
    requesters = env.add_requesters(32, timeout=8000)
    per_requester = 120 if LONG else 60
    tag = 1
    for requester in requesters:
        for _ in range(per_requester):
            requester.push(D.OP_ADD, D.SIZE_64, line_addr(tag % 64, 1 + tag // 64), 1)
            tag += 1

    # The count starts with the first WRITEBACK, once the cache is full and every miss
    # evicts a line. The fills into free ways before it would raise the rate.
    await env.run(until=lambda: env.home.writeback_log, max_cycles=100000,
                  what="first eviction")
    start = env.home.writeback_log[0][0]
    await env.run(until=lambda: sum(len(r.pending) for r in requesters) < 32 * 4,
                  max_cycles=100000, what="distinct misses")
    end = env.cycle
    completed = completions_between(env, start, end)
    rate = completed / max(1, end - start)
    home = f"{answers.describe(latency)}, {env.home.out.late} placed late"
    env.log.info("distinct misses: %d completions in cycles %d to %d, home answers %s",
                 completed, start, end, home)
    print(f"distinct misses: home answers {home}", flush=True)
    good = target_line(env, "distinct_miss", rate, spec.DISTINCT_MISS_TARGET,
                       unit=" per cycle")
    await env.finish(bound=spec.response_bound(latency, 1))
    if not good:
        raise TestFailure(f"distinct misses {rate:.3f} per cycle, target "
                          f"{spec.DISTINCT_MISS_TARGET}")
