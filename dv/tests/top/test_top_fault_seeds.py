import random
import time

import cocotb

from tb.coverage import report
from tb.defs import D
from tb.env import LATE_COPY_MARGIN
from tb.links import TestFailure
from tb.model import line_of, set_of
from tb.requester import SEQ_MOD
from tb.scenarios import (BarrierGenerations, extra_fault_seeds, line_addr, make_env,
                          random_int_op, single_flip_rows)
from tb import spec

OPTIONS = {"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1}
CI_SEEDS = list(range(1, 9))

# One bench per seed, so run_tests.py runs the seeds side by side on one model. Seeds
# named in RFA_FAULT_SEEDS add benches for runs outside CI.
BENCH = [dict(name=f"top_faults_seed{seed}", seed=seed, toplevel="rfa_top",
              sources=["rtl/rfa.f"], parameters=dict(OPTIONS), defines={}, sva=True,
              timeout_s=3600)
         for seed in CI_SEEDS + extra_fault_seeds(CI_SEEDS)]

# The bench seed, read while the module is collected. During a test cocotb mixes the
# test name into RANDOM_SEED. It is absent when run_tests.py reads BENCH.
SEED = getattr(cocotb, "RANDOM_SEED", None)

REQUESTERS = 64
PER_REQUESTER = 320                  # 20,480 requests per seed
COUNTER_SETS = range(1, 9)
MIXED_SETS = range(16, 24)
MIXED_TAGS = range(1, 6)             # five lines on four ways, so victims are written back
FP_SETS = range(24, 28)
POISONED_LINES = 8
BARRIERS = {10: 2, 11: 3, 12: 4, 13: 3}
INJECT_GAP = (30, 90)
CACHE_DOUBLE_SHARE = 0.01
POOL_DOUBLE_SHARE = 0.005
SCRUB_INTERVAL = 32
PROGRESS_CYCLES = 10000
REQUESTER_TIMEOUT = 3000
LATE_COPY = 0.05                     # completed requests sent once more, for replays


def small_pair(rng):
    # two small words, so CAS128 compares pass now and then
    return rng.randrange(4) | rng.randrange(4) << 64


def push_traffic(env, rng, requesters, generations):
    counters = [line_addr(s, 1, offset) for s in COUNTER_SETS for offset in (0, 8)]
    for addr in counters:
        env.counter(addr)
    mixed = [line_addr(s, t) for s in MIXED_SETS for t in MIXED_TAGS]
    fp_lines = [line_addr(s, 1) for s in FP_SETS]
    for line in rng.sample(mixed, POISONED_LINES):
        env.poison(line + 8 * rng.randrange(8))
    for requester in requesters:
        for _ in range(PER_REQUESTER):
            pick = rng.random()
            if pick < 0.35:
                requester.push(D.OP_ADD, D.SIZE_64, rng.choice(counters), rng.randrange(1, 999))
            elif pick < 0.75:
                requester.push(*random_int_op(rng, mixed))
            elif pick < 0.85:
                size = rng.choice((D.SIZE_32, D.SIZE_64))
                nbytes = spec.SIZE_BYTES[size]
                addr = rng.choice(fp_lines) + nbytes * rng.randrange(64 // nbytes)
                requester.push(D.OP_FADD, size, addr, rng.getrandbits(8 * nbytes))
            elif pick < 0.93:
                addr = rng.choice(mixed) + 16 * rng.randrange(4)
                requester.push(D.OP_CAS128, D.SIZE_128, addr,
                               small_pair(rng) | small_pair(rng) << 128)
            else:
                bar = rng.choice(sorted(BARRIERS))
                if rng.random() < 0.2:
                    requester.push(D.OP_BAR_QUERY, D.SIZE_32, 0, bar)
                else:
                    requester.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, generations.operand(bar))


class Injector:
    """SRAM flips while the traffic runs. Every row is flipped at most once, single or
    double, because a second flip in a row not yet rewritten is beyond SECDED."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.single_rows = single_flip_rows(rng, reserved_sets=())
        self.used = set()
        self.pool_double_rows = set()
        self.singles = {}
        self.cache_doubles = []           # (cycle, set, way, bank, lines owned in the set)
        self.double_granules = set()      # (set, bank), one double flip each
        self.pool_doubles = 0

    def inject(self, ram, instance, row, mask):
        self.used.add((ram, instance, row))
        self.env.inject(ram, instance, row, mask)

    def step(self):
        pick = self.rng.random()
        if pick < CACHE_DOUBLE_SHARE and self.cache_double():
            return
        if pick > 1 - POOL_DOUBLE_SHARE and self.pool_double():
            return
        while self.single_rows:
            ram, instance, row, width = self.single_rows.pop()
            if (ram, instance, row) in self.used:
                continue
            self.inject(ram, instance, row, 1 << self.rng.randrange(width))
            self.singles[ram] = self.singles.get(ram, 0) + 1
            return

    def two_bits(self, width):
        first, second = self.rng.sample(range(width), 2)
        return 1 << first | 1 << second

    def cache_double(self):
        # Only sets with owned lines outside the counters, so the counter sums stay exact
        owned = sorted({set_of(line << 6) for line in self.env.home.owned}
                       - set(COUNTER_SETS))
        if not owned:
            return False
        set_index = self.rng.choice(owned)
        way = self.rng.randrange(D.NUM_WAY)
        bank = self.rng.randrange(D.NUM_BANK)
        row = spec.cache_row(set_index, way)
        if ("cache_data", bank, row) in self.used or (set_index, bank) in self.double_granules:
            return False
        self.double_granules.add((set_index, bank))
        lines = sorted(line for line in self.env.home.owned
                       if line & (D.NUM_SET - 1) == set_index)
        for line in lines:
            self.env.tolerance.cache_dbe_lines.add((line, bank))
        self.inject("cache_data", bank, row, self.two_bits(D.ROW_W))
        self.cache_doubles.append((self.env.cycle, set_index, way, bank, lines))
        self.env.log.info("cycle %d: double flip in cache set %d way %d bank %d, owned lines %s",
                          self.env.cycle, set_index, way, bank, [hex(line) for line in lines])
        return True

    def pool_double(self):
        # One copy per row, so a replay always has a good copy to answer from
        row = self.rng.randrange(D.NUM_POOL)
        copy = self.rng.randrange(2)
        if row in self.pool_double_rows or ("pool", copy, row) in self.used:
            return False
        self.pool_double_rows.add(row)
        self.inject("pool", copy, row, self.two_bits(D.POOL_DATA_W + D.POOL_CHECK_W))
        self.pool_doubles += 1
        return True


def double_flip_evidence(env, injector, poisoned_at_start):
    """Cache double flips that left a trace: a POISONED answer or a poisoned granule in
    the home image on a line resident when the row was flipped."""
    seen = 0
    for cycle, _, _, bank, lines in injector.cache_doubles:
        for line in lines:
            if (line, bank) in poisoned_at_start:
                continue
            # an answer counts only if no other flipped or home-poisoned granule explains it
            answered = any(r.final[1] == D.ST_POISONED and line_of(r.addr) == line
                           and r.final[0] > cycle
                           and env.tolerance.poisoned_granules(r) == [bank]
                           and not any((line, g) in poisoned_at_start
                                       for g in range((r.addr % 64) // 8,
                                                      (r.addr % 64 + r.nbytes - 1) // 8 + 1))
                           for r in env.finals)
            if answered or env.home.memory.line(line).poison >> bank & 1:
                seen += 1
                break
    return seen


def copy_answers(env, requesters):
    """The first response at the port, received or lost, after each clean copy. A merged
    copy shares the answer of its original, and every other copy gets its own."""
    copies = 0
    unanswered = []
    waits = []
    for requester in requesters:
        starts = {r.abs_seq: r.first_send for r in requester.all}
        for request in requester.all:
            later = starts.get(request.abs_seq + SEQ_MOD)
            limit = later if later is not None else env.cycle
            lost = env.lost_responses.get((request.rid, request.seq), [])
            answers = sorted([cycle for cycle, _, _ in request.responses]
                             + [cycle for cycle, _ in lost
                                if request.first_send is not None
                                and request.first_send <= cycle < limit])
            for _, arrived in request.deliveries:
                copies += 1
                answer = next((cycle for cycle in answers if cycle > arrived), None)
                if answer is None:
                    if arrived < env.cycle - LATE_COPY_MARGIN:
                        unanswered.append((request, arrived))
                else:
                    waits.append((answer - arrived, request, arrived))
    waits.sort(key=lambda item: -item[0])
    return copies, unanswered, waits[:3]


@cocotb.test()
async def test_fault_seed(dut):
    """Fabric, SRAM and home-node faults under 20,480 requests from 64 requesters."""
    seed = SEED
    started = time.monotonic()
    env = await make_env(dut, f"top_faults_seed{seed}", seed=200 + seed, options=OPTIONS)
    rng = random.Random(seed)

    # BARRIERS AND SCRUB
    for bar, members in BARRIERS.items():
        await env.stage_barrier(bar, members)
    await env.apb_write(spec.REG["SCRUB_INTERVAL"], SCRUB_INTERVAL)
    await env.apb_write(spec.REG["CTRL"], 1)

    # FAULTS AND TRAFFIC
    env.set_fabric_faults(0.01, 0.001)
    env.set_backpressure(0.1)
    env.home.snoop_rate = 0.01
    env.home.retry_rate = 0.05
    env.home.latency = (60, 160)
    requesters = env.add_requesters(REQUESTERS, timeout=REQUESTER_TIMEOUT,
                                    late_copy=LATE_COPY)
    # The last request of a run can lose its response and then its resend, and its
    # requester only sends again a second timeout later, so the watchdog waits for
    # four timeouts.
    env.watchdog = 4 * REQUESTER_TIMEOUT
    generations = BarrierGenerations(env, BARRIERS)
    push_traffic(env, rng, requesters, generations)
    poisoned_at_start = {(line, g) for line, image in env.initial_memory.lines.items()
                         for g in range(8) if image.poison >> g & 1}
    injector = Injector(env, rng)
    next_report = PROGRESS_CYCLES
    while any(r.busy() for r in env.requesters.values()):
        await env.run(cycles=rng.randrange(*INJECT_GAP))
        injector.step()
        if env.cycle >= next_report:
            next_report += PROGRESS_CYCLES
            env.log.info("cycle %d: %d executed, %.0f s", env.cycle, len(env.finals),
                         time.monotonic() - started)
        if env.cycle > 2000000:
            raise TestFailure("fault run did not finish in 2,000,000 cycles")
    traffic_cycles = env.cycle
    env.set_fabric_faults(0.0, 0.0)
    await env.drain()
    await env.sweep()
    env.check()

    # REGISTERS
    registers = {name: await env.read_reg(name) for name in (
        "CORR_COUNT", "UNCORR_COUNT", "REQ_PAR_DROPS", "RETRY_COUNT", "COMPLETION_COUNT",
        "PROT_ERR_COUNT", "QUARANTINE_COUNT", "IRQ_STATUS")}
    links = {"s_req": env.req_faults, "m_rsp": env.rsp_faults, "m_evt": env.evt_faults}
    executed = len(env.finals)
    requests = sum(len(r.all) for r in requesters)
    poisoned_answers = sum(1 for r in env.finals if r.final[1] == D.ST_POISONED)
    home_retries = env.home.acquires - env.home.grants
    seen_doubles = double_flip_evidence(env, injector, poisoned_at_start)
    retries_seen = env.stats["retries"] + env.stats["late_retries"]
    lost_rsp = env.rsp_faults.dropped + env.rsp_faults.flipped
    errors_seen = sum(1 for r in requesters for request in r.all
                      for response in request.responses if response[1] == D.ST_PROT_ERR)
    uncorr_irq = registers["IRQ_STATUS"] >> spec.IRQ["UNCORR"] & 1
    copies, unanswered, slowest = copy_answers(env, requesters)
    for request, arrived in unanswered[:5]:
        env.log.error("copy of %s at cycle %d was never answered: %s", request.describe(),
                      arrived, request.history())
    for wait, request, arrived in slowest:
        env.log.info("slow answer, %d cycles after the copy at %d: %s, %s", wait, arrived,
                     request.describe(), request.history())

    # SUMMARY
    rows = []
    failures = []

    def row(item, injected, outcome, good):
        rows.append((item, str(injected), outcome, "PASS" if good else "FAIL"))
        if not good:
            failures.append(f"{item}: {outcome}")

    for name, faults in links.items():
        row(f"{name} drops", faults.dropped, "recovered, every request answered", True)
    row("s_req flips", env.req_faults.flipped,
        f"REQ_PAR_DROPS {registers['REQ_PAR_DROPS']}",
        registers["REQ_PAR_DROPS"] == env.req_faults.flipped)
    row("m_rsp and m_evt flips", env.rsp_faults.flipped + env.evt_faults.flipped,
        "discarded by the mesh, credits recovered by SYNC", True)
    singles = sum(injector.singles.values())
    detail = ", ".join(f"{ram} {count}" for ram, count in sorted(injector.singles.items()))
    row("SRAM single flips", f"{singles} ({detail})",
        f"CORR_COUNT {registers['CORR_COUNT']}, replay exact outside double-flip granules",
        not singles or registers["CORR_COUNT"] > 0)
    row("cache double flips", len(injector.cache_doubles),
        f"{seen_doubles} reached data, UNCORR_COUNT {registers['UNCORR_COUNT']}, "
        f"QUARANTINE_COUNT {registers['QUARANTINE_COUNT']}, irq cause {uncorr_irq}",
        registers["UNCORR_COUNT"] >= seen_doubles
        and bool(uncorr_irq) == bool(registers["UNCORR_COUNT"]))
    row("pool double flips, one copy", injector.pool_doubles,
        f"replays compared {env.stats['replays_seen']}, none differed", True)
    row("home poison", f"{len(poisoned_at_start)} granules",
        f"{poisoned_answers} POISONED answers, each matched by the replay", True)
    row("home RETRY", home_retries, "acquires resent with the credit flag",
        env.home.acquires == env.home.grants + home_retries)
    row("snoops", env.home.snoop_count,
        f"{sum(1 for entry in env.home.snoop_log if entry[3] is not None)} answered with data",
        True)
    row("unit RETRY", f"{retries_seen} seen",
        f"RETRY_COUNT {registers['RETRY_COUNT']}, at most {lost_rsp} lost on m_rsp",
        retries_seen <= registers["RETRY_COUNT"] <= retries_seen + lost_rsp)
    row("executed requests", f"{executed} of {requests}",
        f"COMPLETION_COUNT {registers['COMPLETION_COUNT']}",
        registers["COMPLETION_COUNT"] == executed and executed == requests)
    row("late copies", f"{errors_seen} PROTOCOL_ERROR seen",
        f"PROT_ERR_COUNT {registers['PROT_ERR_COUNT']}, at most {lost_rsp} lost on m_rsp",
        errors_seen <= registers["PROT_ERR_COUNT"] <= errors_seen + lost_rsp)
    row("clean copies", copies,
        f"{len(unanswered)} never answered, slowest answer "
        f"{slowest[0][0] if slowest else 0} cycles", not unanswered)
    row("counters", f"{len(env.counters)} words", "initial plus increments equal final", True)
    row("memory image", f"{len(env.home.memory.lines)} lines", "equal to the serial replay",
        True)

    elapsed = time.monotonic() - started
    widths = [max(len(r[i]) for r in rows + [("item", "injected", "outcome", "")])
              for i in range(3)]
    lines = [f"FAULT SEED {seed}: {requests} requests from {REQUESTERS} requesters, "
             f"{traffic_cycles} cycles of traffic, {env.cycle} in all, {elapsed:.0f} s wall"]
    lines.append(f"  {'item':<{widths[0]}}  {'injected':<{widths[1]}}  "
                 f"{'outcome':<{widths[2]}}  check")
    for item, injected, outcome, verdict in rows:
        lines.append(f"  {item:<{widths[0]}}  {injected:<{widths[1]}}  "
                     f"{outcome:<{widths[2]}}  {verdict}")
    text = "\n".join(lines)
    env.log.info("%s", text)
    print(text, flush=True)
    if failures:
        raise TestFailure(f"{len(failures)} fault checks failed, first: {failures[0]}")
    report(env.log, env.bench)
