import cocotb

from tb import spec
from tb.defs import D
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import fill_counter, line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1200)
NAME = "top_starve"
OPTIONS = BENCH["parameters"]

STREAM_REQUESTERS = 48
STREAM_OPS = 84  # per requester, about 4,000 cycles at one per cycle
OUTSIDE_LINES = 24
FIRST_OUTSIDE = 100


def require(condition, message):
    if not condition:
        raise TestFailure(message)


class SnoopTimes:
    """Send cycle of every snoop, kept per line until its answer is logged."""

    def __init__(self, home):
        self.home = home
        self.sent = {}
        self.waits = []
        self.original = home.snoop
        home.snoop = self.snoop

    def snoop(self, cycle, line, kind):
        taken = self.original(cycle, line, kind)
        if taken:
            self.sent[line] = cycle
        return taken

    def collect(self):
        for cycle, line, _, _ in self.home.snoop_log:
            if line in self.sent and cycle >= self.sent[line]:
                self.waits.append((cycle - self.sent.pop(line), line))


# TESTS

@cocotb.test()
async def test_held_snoops_beside_bank_stream(dut):
    """Held snoops on bank-0 lines are answered in time beside a one-word ADD stream on bank 0."""
    env = await make_env(dut, NAME, seed=30, options=OPTIONS)
    times = SnoopTimes(env.home)

    # STREAM ON BANK 0
    hot = line_addr(43, 1)
    env.counter(hot)
    env.home.snoop_exclude.add(line_of(hot))
    await env.do(0, D.OP_LOAD, D.SIZE_64, hot)
    streams = env.add_requesters(STREAM_REQUESTERS, timeout=20000)
    fill_counter(streams, STREAM_OPS, hot, seed=30)

    # OUTSIDE WORK ON BANK 0 UNDER SNOOPS
    others = [line_addr(44 + i % 8, 2 + i) for i in range(OUTSIDE_LINES)]
    for index, addr in enumerate(others):
        env.requester(FIRST_OUTSIDE + index % 4, timeout=20000).push(D.OP_ADD, D.SIZE_64, addr, 1)
        env.counter(addr)
    env.home.snoop_rate = 0.02

    start = env.cycle
    while any(r.busy() for r in streams):
        await env.run(cycles=16)
        times.collect()
        require(env.cycle - start < 40000, "stream never drained")
    env.home.snoop_rate = 0.0
    await env.finish()
    times.collect()

    # HELD SNOOP ANSWERS
    # A snoop on a line still being acquired waits for its fill, so the bound is L plus the
    # line work of the benches.
    bound = env.home.latency[1] + spec.BOUND_LINE_WORK
    worst, line = max(times.waits, default=(0, None))
    env.log.info("%d snoops answered, worst after %d cycles (line %s), stream of %d cycles",
                 len(times.waits), worst, line, env.cycle - start)
    require(len(times.waits) >= 4, f"only {len(times.waits)} snoops answered")
    require(worst <= bound, f"a snoop was answered after {worst} cycles, bound {bound}")
