import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import monitor_wakes
from tb.scenarios import line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_monitor"
OPTIONS = BENCH["parameters"]

WRITER = 1
FIRST_ARMER = 16
GAPS = range(1, 7)
SETTLE = 80
ONE_64 = 0x3FF0000000000000

# Operations on word 0 of a line whose words 0 and 1 hold zero
WRITES = {
    "FADD": (D.OP_FADD, ONE_64),
    "ADD": (D.OP_ADD, 3),
    "SWAP": (D.OP_SWAP, 7),
    "CAS": (D.OP_CAS, 0 | 5 << 64),
}
NON_WRITES = {
    "LOAD": (D.OP_LOAD, 0),
    "failing CAS": (D.OP_CAS, 9 | 5 << 64),
}


class MonitorBench:
    """One line and one arming requester per case, so every case is judged alone."""

    def __init__(self, env):
        self.env = env
        self.cases = {}
        self.snoops = []
        self.writer = env.requester(WRITER, ack_idle=10 ** 6)
        original = env.home.snoop

        def logged_snoop(cycle, line, kind):
            sent = original(cycle, line, kind)
            if sent:
                self.snoops.append((cycle, line))
            return sent

        env.home.snoop = logged_snoop

    def new_case(self, label):
        index = len(self.cases)
        if index >= D.NUM_SET:
            raise TestFailure("more cases than sets, so lines would be evicted")
        rid = FIRST_ARMER + index
        self.cases[rid] = label
        return rid, line_addr(index, 1 + index % 3)

    async def warm(self, base):
        await self.env.do(WRITER, D.OP_SWAP, D.SIZE_64, base, 0)
        await self.env.do(WRITER, D.OP_SWAP, D.SIZE_64, base + 8, 0)

    async def pair(self, first, second, gap):
        """Send first, then second gap cycles later, and wait until both are answered."""
        start = self.env.cycle + 2
        self.env.at(start, first)
        self.env.at(start + gap, second)
        await self.env.run(cycles=gap + 3)
        await self.env.drain()
        await self.env.run(cycles=SETTLE)

    def arm(self, rid, addr):
        return lambda: self.env.requester(rid, ack_idle=10 ** 6).push(
            D.OP_MON_ARM, D.SIZE_64, addr)

    def write(self, opc, addr, opnd):
        return lambda: self.writer.push(opc, D.SIZE_64, addr, opnd)

    async def rearm(self, rid, addr):
        # The re-arm replaces the monitor, so a WAKE that was missed before it never
        # turns up later, and an extra one before it adds to the count.
        await self.env.do(rid, D.OP_MON_ARM, D.SIZE_64, addr)

    def check(self, result):
        env = self.env
        if env.home.writeback_log:
            raise TestFailure("a line was evicted, and the bench places no eviction")
        orders = {line: [execution.request for execution in order]
                  for line, order in result.order.items()}
        grants = [(cycle, line) for cycle, line in env.home.grant_log]
        expected = monitor_wakes(orders, self.snoops, grants)
        received = {}
        for cycle, fields in env.events:
            if fields["kind"] == D.EVT_WAKE:
                received.setdefault(fields["rid"], []).append(cycle)
        errors = []
        for rid in sorted(set(received) | set(expected)):
            label = self.cases.get(rid, "no case")
            causes = expected.get(rid, [])
            wakes = received.get(rid, [])
            if len(wakes) != len(causes):
                errors.append(f"rid {rid} ({label}): {len(wakes)} WAKEs at {wakes}, the model "
                              f"gives {len(causes)} for {[text for _, text in causes]}")
                continue
            for wake, (cause_cycle, text) in zip(wakes, causes):
                if wake <= cause_cycle:
                    errors.append(f"rid {rid} ({label}): WAKE at {wake} ahead of its cause "
                                  f"{text} at {cause_cycle}")
        for error in errors[:20]:
            env.log.error(error)
        if errors:
            raise TestFailure(f"{len(errors)} monitor errors, first: {errors[0]}")
        env.log.info("%d cases, WAKEs as the model gives them", len(self.cases))


async def finish(bench):
    result = await bench.env.finish()
    bench.check(result)


@cocotb.test()
async def test_write_before_arm(dut):
    """A write ordered just ahead of MON_ARM on its line does not wake the new monitor."""
    env = await make_env(dut, NAME, seed=71, options=OPTIONS)
    bench = MonitorBench(env)
    for name, (opc, opnd) in WRITES.items():
        for word in (0, 8):
            for gap in GAPS:
                rid, base = bench.new_case(f"{name} then MON_ARM on word {word // 8}, gap {gap}")
                await bench.warm(base)
                await bench.pair(bench.write(opc, base, opnd), bench.arm(rid, base + word), gap)
                await bench.rearm(rid, base + word)
    await finish(bench)


async def arm_then(dut, seed, operations):
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS)
    bench = MonitorBench(env)
    for name, (opc, opnd) in operations.items():
        for word in (0, 8):
            for gap in GAPS:
                rid, base = bench.new_case(f"MON_ARM on word {word // 8} then {name}, gap {gap}")
                await bench.warm(base)
                await bench.pair(bench.arm(rid, base + word), bench.write(opc, base, opnd), gap)
                await bench.rearm(rid, base + word)
    await finish(bench)


@cocotb.test()
async def test_write_after_arm(dut):
    """A write ordered just behind MON_ARM on its line wakes the monitor."""
    await arm_then(dut, 72, WRITES)


@cocotb.test()
async def test_read_after_arm(dut):
    """A LOAD or a failing CAS just behind MON_ARM leaves the monitor armed."""
    await arm_then(dut, 74, NON_WRITES)


@cocotb.test()
async def test_snoop_near_arm(dut):
    """A snoop on the line close before or after MON_ARM wakes it only when it is later."""
    env = await make_env(dut, NAME, seed=73, options=OPTIONS)
    bench = MonitorBench(env)
    for kind in (D.SNP_CLEAN_INV, D.SNP_INV_RET_DIRTY):
        for offset in range(-8, 9):
            rid, base = bench.new_case(f"snoop kind {kind}, MON_ARM {offset} cycles after it")
            await bench.warm(base)
            snoop = lambda line=base >> 6, k=kind: env.home.snoop(env.cycle, line, k)
            if offset < 0:
                await bench.pair(bench.arm(rid, base + 8), snoop, -offset)
            else:
                start = env.cycle + 2
                env.at(start, snoop)
                env.at(start + offset, bench.arm(rid, base + 8))
                await env.run(cycles=offset + 3)
                await env.drain()
                await env.run(cycles=SETTLE)
            await bench.rearm(rid, base + 8)
    await finish(bench)
