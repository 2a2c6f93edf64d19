import random

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from tb.defs import D
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1500)
NAME = "top_hold"
OPTIONS = BENCH["parameters"]

# Snoop match kinds of the tag stage, as in the shared definitions.
CHAIN, PEND = 2, 3


# WHITE-BOX MONITOR
# The hold count cannot be seen at the ports: every count up to four gives a
# legal serial order. This monitor therefore watches the cache and tracker
# interfaces inside rfa_top and counts issues between a snoop match and its
# read-out.


class Monitor:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.fills, self.issues, self.matches, self.rdos, self.yields, self.arms = [], [], [], [], [], []

    async def run(self):
        dut = self.dut
        cache = dut.u_cache
        tracker = dut.u_tracker
        snoop_before = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            c = self.cycle
            ev = int(cache.ca_ev_valid.value)
            if ev & 1:
                s = int(cache.ca_ev_set.value) & 63
                w = int(cache.ca_ev_way.value) & 3
                self.fills.append((c, s, w))
            if int(tracker.is_valid.value):
                self.issues.append((c, int(tracker.is_set.value), int(tracker.is_way.value)))
            # The match result is registered, so it is read one cycle after the snoop and
            # counted in the cycle of the match.
            if snoop_before:
                kind = int(cache.ca_snp_kind.value)
                if kind in (CHAIN, PEND):
                    self.matches.append((c - 1, int(cache.ca_snp_set.value), int(cache.ca_snp_way.value), kind))
            snoop_before = int(cache.co_snp_valid.value)
            if int(cache.ca_rdo_ready.value) and int(cache.co_rdo_lose.value):
                self.rdos.append((c, int(cache.co_rdo_set.value), int(cache.co_rdo_way.value)))
            if int(cache.ca_yld_valid.value) and int(cache.co_yld_ready.value):
                self.yields.append((c, int(cache.ca_yld_set.value), int(cache.ca_yld_way.value)))
            hv = int(cache.ca_hold_valid.value)
            if hv:
                self.arms.append((c, hv))

    def check_holds(self, log):
        worst = 0
        for m, s, w, kind in self.matches:
            later = [r for r in self.rdos if r[0] > m and r[1:] == (s, w)]
            if not later:
                continue
            end = later[0][0]
            start = m + 2
            if kind == PEND:
                fill = [f for f in self.fills if f[0] > m and f[1:] == (s, w)]
                if not fill:
                    continue
                start = fill[0][0] + 1
            count = sum(1 for i in self.issues if start <= i[0] <= end and i[1:] == (s, w))
            worst = max(worst, count)
            log.info("match c%d (%d,%d) kind %d: %d ops after, read-out c%d", m, s, w, kind, count, end)
            if count > 4:
                raise TestFailure(f"match at c{m} on ({s},{w}): {count} ops after the snoop")
        return worst


async def start(dut, seed):
    dut.rst_n.value = Immediate(0)
    dut.clk.value = Immediate(0)
    await Timer(1, unit="ns")
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS)
    mon = Monitor(dut)
    cocotb.start_soon(mon.run())
    return env, mon


@cocotb.test()
async def test_mc12_hold_count_late(dut):
    """Case model_hold_count_late: eight ADDs on one line, a snoop 0 to 7 cycles after the fill."""
    env, mon = await start(dut, 71)
    for g in range(0, 8):
        addr = line_addr(40, 1 + g)
        env.counter(addr)
        line = line_of(addr)
        for rid in range(8):
            env.requester(rid, timeout=8000).push(D.OP_ADD, D.SIZE_64, addr, rid + 1)
        before = len(mon.fills)
        await env.run(until=lambda: any(f[1] == 40 for f in mon.fills[before:]), max_cycles=3000, what="fill")
        await env.run(cycles=g)
        if not env.home.snoop(env.cycle, line, D.SNP_INV_RET_DIRTY):
            raise TestFailure("snoop not sent")
        await env.drain()
    await env.finish()
    worst = mon.check_holds(dut._log)
    dut._log.info("worst %d matches %d arms %d", worst, len(mon.matches), len(mon.arms))


@cocotb.test()
async def test_dr5_yield_under_snoops(dut):
    """Five hot lines in one set under 64 requesters and snoops: yields happen and each hold runs at most four ops."""
    env, mon = await start(dut, 26)
    env.home.snoop_rate = 0.003
    lines = [line_addr(30, tag) for tag in range(1, 6)]
    for addr in lines:
        env.counter(addr)
    requesters = env.add_requesters(64, timeout=8000)
    rng = random.Random(26)
    for requester in requesters:
        for _ in range(10):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(lines), rng.randrange(1, 1000))
    await env.finish()
    worst = mon.check_holds(dut._log)
    dut._log.info("yields %d worst %d matches %d", len(mon.yields), worst, len(mon.matches))
    if not mon.yields:
        raise TestFailure("no yield")
