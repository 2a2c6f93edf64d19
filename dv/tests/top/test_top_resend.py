import random

import cocotb

from tb.defs import D
from tb.flits import HGNT, SNP
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env, random_int_op
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1800)
NAME = "top_resend"
OPTIONS = BENCH["parameters"]

HOME_LATENCY = 120
CREDIT_GRANT_DELAY = 80
MESH_CREDIT_DELAY = 1
RESEND_WAITS_FROM = 2      # cycles from a CREDIT_GRANT until its resend waits
ACQUIRE_LAG = 1            # an acquire taken in cycle t is on m_hreq in t + 1
WRITEBACK_LAG = 4          # longest start of a writeback to its beat 0 on m_hreq
REPORT_LIMIT = 5


class ResendMonitor:
    """Times every credited ACQUIRE_UNIQUE on m_hreq from its CREDIT_GRANT on s_hgnt. No
    younger resend and no first acquire may leave while one waits, and no writeback may
    start. A WRITEBACK whose beat 0 comes up to WRITEBACK_LAG cycles into the wait may have
    started before it, so one such WRITEBACK is let through."""

    def __init__(self, env):
        self.env = env
        self.waiting = {}               # tag -> cycle of its CREDIT_GRANT
        self.writebacks_passing = {}    # tag -> WRITEBACKs begun while its resend waited
        self.resends = []               # (CREDIT_GRANT cycle, resend cycle, tag)
        self.credit_cycles = []
        self.order_errors = []
        self.acquire_errors = []
        self.writeback_errors = []
        self.first_acquires = 0
        self.writebacks_started = 0
        self.writeback_beats = []       # cycles of WRITEBACK flits
        self.snoops_open = {}           # snoop id -> cycle on s_snp
        self.snoop_data = {}            # cycle on s_snp -> answered with data
        self.open_at_credit = []        # s_snp cycles of the snoops open at each CREDIT_GRANT
        home = env.home
        on_hreq = home.on_hreq
        on_snprsp = home.on_snprsp
        drive_hgnt = env.s_hgnt.drive
        drive_snp = env.s_snp.drive

        def seen_hreq(cycle, fields):
            self.hreq(cycle, fields)
            on_hreq(cycle, fields)

        def seen_snprsp(cycle, fields):
            if not fields["data_flag"] or fields["beat"] == 1:
                sent = self.snoops_open.pop(fields["id"], None)
                if sent is not None:
                    self.snoop_data[sent] = bool(fields["data_flag"])
            on_snprsp(cycle, fields)

        def seen_hgnt(cycle, flit):
            if flit is not None:
                fields = HGNT.unpack(flit)
                if fields["type"] == D.HGNT_CREDIT:
                    self.waiting[fields["tag"]] = cycle
                    self.writebacks_passing[fields["tag"]] = 0
                    self.credit_cycles.append(cycle)
                    self.open_at_credit.append(tuple(self.snoops_open.values()))
            return drive_hgnt(cycle, flit)

        def seen_snp(cycle, flit):
            if flit is not None:
                self.snoops_open[SNP.unpack(flit)["id"]] = cycle
            return drive_snp(cycle, flit)

        home.on_hreq = seen_hreq
        home.on_snprsp = seen_snprsp
        env.s_hgnt.drive = seen_hgnt
        env.s_snp.drive = seen_snp

    def hreq(self, cycle, fields):
        tag = fields["tag"]
        if fields["type"] == D.HREQ_WRITEBACK:
            self.writeback_beats.append(cycle)
            if fields["beat"] == 0:
                self.writebacks_started += 1
                self.writeback_begins(cycle, tag, fields["line"])
            return
        if fields["type"] != D.HREQ_ACQUIRE:
            return
        if fields["credit"]:
            granted = self.waiting.pop(tag, None)
            self.writebacks_passing.pop(tag, None)
            if granted is None:
                return
            older = sorted((other_granted, other) for other, other_granted in self.waiting.items()
                           if other_granted < granted)
            if older:
                self.order_errors.append(
                    f"resend of miss buffer {tag} (CREDIT_GRANT at {granted}) left at {cycle} "
                    f"ahead of the older resends (CREDIT_GRANT cycle, buffer) {older}")
            self.resends.append((granted, cycle, tag))
            return
        self.first_acquires += 1
        waiting = self.ready(cycle - ACQUIRE_LAG)
        if waiting:
            self.acquire_errors.append(
                f"first ACQUIRE_UNIQUE of miss buffer {tag} line {fields['line']:#x} left at "
                f"{cycle} while the resends (CREDIT_GRANT cycle, buffer) {waiting} waited")

    def ready(self, taken):
        """Resends that waited in cycle taken, oldest first."""
        return sorted((granted, tag) for tag, granted in self.waiting.items()
                      if taken - granted >= RESEND_WAITS_FROM)

    def writeback_begins(self, cycle, slot, line):
        what = f"WRITEBACK beat 0 of slot {slot} line {line:#x} left at {cycle}"
        started = self.ready(cycle - WRITEBACK_LAG)
        if started:
            self.writeback_errors.append(f"{what}, so it started while the resends "
                                         f"(CREDIT_GRANT cycle, buffer) {started} waited")
            return
        waiting = self.ready(cycle - ACQUIRE_LAG)
        for _, tag in waiting:
            self.writebacks_passing[tag] += 1
        passed = [(granted, tag) for granted, tag in waiting if self.writebacks_passing[tag] > 1]
        if passed:
            self.writeback_errors.append(f"{what}, the second WRITEBACK to pass the waiting "
                                         f"resends (CREDIT_GRANT cycle, buffer) {passed}")

    # RESULTS
    def waits(self):
        return [sent - granted for granted, sent, _ in self.resends]

    def late(self):
        return [(sent - granted, tag, granted) for granted, sent, tag in self.resends
                if sent - granted > spec.BOUND_RESEND]

    def longest(self):
        return max(self.waits(), default=0)

    def back_to_back_runs(self):
        """Runs of CREDIT_GRANTs in consecutive cycles on s_hgnt, as lists of indices."""
        runs = []
        for index, cycle in enumerate(self.credit_cycles):
            if index and cycle == self.credit_cycles[index - 1] + 1:
                runs[-1].append(index)
            else:
                runs.append([index])
        return runs

    def crowded_runs(self, length):
        """Runs of at least length back-to-back CREDIT_GRANTs with a WRITEBACK beat on
        m_hreq before their last resend left, while a snoop later answered with data (so
        read out from the unit) was outstanding."""
        sent_after = {}
        for granted, sent, _ in self.resends:
            sent_after[granted] = sent
        crowded = []
        for run in self.back_to_back_runs():
            if len(run) < length:
                continue
            first = self.credit_cycles[run[0]]
            last = max(sent_after.get(self.credit_cycles[index], first) for index in run)
            beats = sum(1 for cycle in self.writeback_beats if first <= cycle <= last)
            snoops = len({sent for index in run for sent in self.open_at_credit[index]
                          if self.snoop_data.get(sent)})
            if beats and snoops:
                crowded.append((first, len(run), beats, snoops, last - first))
        return crowded

    def describe(self):
        waits = self.waits()
        late = self.late()
        runs = [len(run) for run in self.back_to_back_runs()]
        return (f"longest resend {self.longest()} cycles, {len(late)} of {len(waits)} resends "
                f"over R = {spec.BOUND_RESEND}, mean {sum(waits) / max(1, len(waits)):.1f}, "
                f"shortest {min(waits, default=0)}, {len(self.order_errors)} out of "
                f"CREDIT_GRANT order, {len(self.acquire_errors)} of {self.first_acquires} "
                f"first acquires past a waiting resend, {len(self.writeback_errors)} of "
                f"{self.writebacks_started} writebacks started while one waited, longest "
                f"CREDIT_GRANT run {max(runs, default=0)}")

    def check(self):
        errors = []
        late = sorted(self.late(), reverse=True)
        if late:
            wait, tag, granted = late[0]
            errors.append(f"a credited ACQUIRE_UNIQUE of miss buffer {tag} left {wait} cycles "
                          f"after its CREDIT_GRANT at cycle {granted}, more than R = "
                          f"{spec.BOUND_RESEND} ({len(late)} of {len(self.resends)} resends)")
        errors += self.order_errors[:REPORT_LIMIT]
        errors += self.acquire_errors[:REPORT_LIMIT]
        errors += self.writeback_errors[:REPORT_LIMIT]
        if self.waiting:
            errors.append(f"CREDIT_GRANTs never followed by their resend: {self.waiting}")
        for error in errors:
            self.env.log.error(error)
        if errors:
            raise TestFailure(f"{len(errors)} resend errors, first: {errors[0]}")


def report(env, text):
    env.log.info(text)
    print(text, flush=True)


# WORST CASE

FLOOD_SETS = range(0, 60)
HOT_SETS = range(60, 64)
HOT_TAGS = (1, 2)
FLOOD_REQUESTERS = 16
FLOOD_MISSES = 24          # per flood requester
HOT_REQUESTERS = 8
HOT_OPS = 24               # per hot requester
BURST_HOLD = 76            # cycles the first held CREDIT_GRANT waits for a full burst
WORST_SNOOP_RATE = 0.05


async def fill_dirty(env, sets, tags, first_rid):
    """One ADD to every listed line, so each is resident and dirty."""
    requesters = env.add_requesters(len(tags), first=first_rid, timeout=100000)
    for set_index in sets:
        for requester, tag in zip(requesters, tags):
            addr = line_addr(set_index, tag)
            env.counter(addr)
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1 + set_index)
    await env.drain()


@cocotb.test()
async def test_resend_worst_case(dut):
    """Every way dirty, then 16 requesters whose misses each evict a dirty victim, with
    every first acquire answered RETRY and the CREDIT_GRANTs of all 16 miss buffers held
    and sent back to back in random order. Hot lines with deep chains are snooped when a
    burst starts, and at random, so snoop read-outs are pending as well."""
    env = await make_env(dut, NAME, seed=91, options=OPTIONS, home_latency=(1, 3))
    env.home.wb_ack_delay = (1, 3)
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY, CREDIT_GRANT_DELAY)

    # every way resident and dirty
    await fill_dirty(env, FLOOD_SETS, range(1, D.NUM_WAY + 1), first_rid=100)
    hot = [line_addr(set_index, tag) for set_index in HOT_SETS for tag in HOT_TAGS]
    await fill_dirty(env, HOT_SETS, HOT_TAGS, first_rid=110)

    # home RETRY and credit bursts
    monitor = ResendMonitor(env)
    env.home.retry_rate = 1.0
    env.home.credit_delay = (1, 1)
    env.home.credit_burst = (D.NUM_MB, BURST_HOLD)
    env.home.credit_burst_shuffle = True
    env.home.snoop_rate = WORST_SNOOP_RATE
    send_burst = env.home.send_credit_burst

    def burst_with_snoops(cycle):
        bursts = len(env.home.credit_bursts)
        send_burst(cycle)
        if len(env.home.credit_bursts) == bursts:
            return
        busy = env.lines_with_queued_work()
        for addr in hot:
            if line_of(addr) in busy:
                env.home.snoop(cycle, line_of(addr), D.SNP_INV_RET_DIRTY)

    env.home.send_credit_burst = burst_with_snoops

    # misses to new lines, one set after another
    flood = env.add_requesters(FLOOD_REQUESTERS, first=0, timeout=100000)
    for step in range(FLOOD_MISSES):
        for index, requester in enumerate(flood):
            serial = step * FLOOD_REQUESTERS + index
            addr = line_addr(FLOOD_SETS[serial % len(FLOOD_SETS)],
                             D.NUM_WAY + 1 + serial // len(FLOOD_SETS))
            env.counter(addr)
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1 + step)

    # deep chains on the hot lines
    rng = random.Random(91)
    for addr in hot:
        env.counter(addr)
    for requester in env.add_requesters(HOT_REQUESTERS, first=FLOOD_REQUESTERS,
                                        timeout=100000):
        for _ in range(HOT_OPS):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(hot), rng.randrange(1, 1 << 12))

    try:
        await env.finish(bound=bound)
    finally:
        full = [tags for _, tags in env.home.credit_bursts if len(tags) == D.NUM_MB]
        crowded = monitor.crowded_runs(D.NUM_MB)
        report(env, f"RESEND worst case: {monitor.describe()}, {len(full)} bursts of "
                    f"{D.NUM_MB} CREDIT_GRANTs of {len(env.home.credit_bursts)}, "
                    f"{len(crowded)} of them back to back beside writebacks and snoop "
                    f"read-outs (first cycle, length, WRITEBACK beats, snoops answered "
                    f"with data, cycles to the last resend) {crowded[:4]}, "
                    f"{env.home.acquires} acquires, "
                    f"{env.home.writebacks} writebacks, {env.home.snoop_count} snoops, "
                    f"{env.cycle} cycles")
    monitor.check()
    if not crowded:
        raise TestFailure(f"no run of {D.NUM_MB} back-to-back CREDIT_GRANTs met a WRITEBACK "
                          f"and a snoop read-out, so the worst case was not reached")


# LONG RANDOM RUN

RANDOM_REQUESTERS = 48
RANDOM_OPS = 128           # per requester
RANDOM_TAGS = range(1, 7)  # six lines on the four ways of every set
RANDOM_HOT = 8             # counter lines, one word each
RANDOM_HOT_SHARE = 0.3
RANDOM_LATENCIES = ((1, 4), (1, 40), (1, HOME_LATENCY))
RANDOM_PHASE = 1500        # cycles between changes of the home latency
RANDOM_CREDIT_DELAY = (1, 56)
RANDOM_BURST = (8, 24)     # up to 8 CREDIT_GRANTs held for at most 24 cycles


@cocotb.test()
async def test_resend_random_long(dut):
    """Random integer atomics from 48 requesters on six lines of every set, with counter
    lines, snoops on lines with queued work and dirty evictions. Every first acquire is
    answered RETRY, and CREDIT_GRANTs come after a random delay and in shuffled bursts,
    within the specification's D. The home latency range changes every RANDOM_PHASE
    cycles, so that short answers crowd m_hreq now and then."""
    env = await make_env(dut, NAME, seed=93, options=OPTIONS,
                         home_latency=RANDOM_LATENCIES[-1])
    monitor = ResendMonitor(env)
    env.home.retry_rate = 1.0
    env.home.credit_delay = RANDOM_CREDIT_DELAY
    env.home.credit_burst = RANDOM_BURST
    env.home.credit_burst_shuffle = True
    env.home.wb_ack_delay = (1, HOME_LATENCY - 8)
    env.home.snoop_rate = 0.03
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY, CREDIT_GRANT_DELAY)

    rng = random.Random(93)

    def next_phase():
        env.home.latency = rng.choice(RANDOM_LATENCIES)
        env.at(env.cycle + RANDOM_PHASE, next_phase)

    next_phase()
    lines = [line_addr(set_index, tag) for set_index in range(D.NUM_SET) for tag in RANDOM_TAGS]
    hot = rng.sample(lines, RANDOM_HOT)
    for addr in hot:
        env.counter(addr)
    others = [addr for addr in lines if addr not in hot]
    for requester in env.add_requesters(RANDOM_REQUESTERS, first=0, timeout=100000):
        for _ in range(RANDOM_OPS):
            if rng.random() < RANDOM_HOT_SHARE:
                requester.push(D.OP_ADD, D.SIZE_64, rng.choice(hot), rng.randrange(1, 1 << 12))
            else:
                requester.push(*random_int_op(rng, others))

    try:
        await env.finish(bound=bound)
    finally:
        report(env, f"RESEND random: {monitor.describe()}, "
                    f"{len(env.home.credit_bursts)} CREDIT_GRANT bursts, {len(env.finals)} "
                    f"executed, {env.home.acquires} acquires, {env.home.writebacks} "
                    f"writebacks, {env.home.snoop_count} snoops, {env.cycle} cycles")
    monitor.check()
    if not monitor.resends or not env.home.writebacks or not env.home.snoop_count:
        raise TestFailure("no resend, no writeback or no snoop in the run")
