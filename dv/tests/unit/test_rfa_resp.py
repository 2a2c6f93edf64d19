import math
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

BENCH = [
    dict(name="rfa_resp", toplevel="rfa_resp", sources=["rtl/rfa.f"], parameters={},
         defines={}, sva=True, timeout_s=600),
    dict(name="rfa_resp_two_credits", toplevel="rfa_resp", sources=["rtl/rfa.f"],
         parameters={"RSP_CREDITS": 2}, defines={}, sva=True, timeout_s=600),
]

ST_OK, ST_CMP_FAIL, ST_POISONED, ST_RETRY, ST_PROT_ERR, ST_SYNC = 0, 1, 2, 3, 4, 7
RID_W, SEQ_W, STATUS_W, VALUE_W = 7, 8, 3, 128
NUM_ENTRY = 64
BAR_SLOTS = 4
IMM_WAIT = 32
REPLAY_DEPTH = 8
REPLAY_OUT_DEPTH = 4  # replay reads in flight or waiting for rfa_resp in rfa_dedupe


# BOUNDS OF THE RESPONSE PATH
# Credit model: a send decided in cycle t has its flit in t + 1 and its credit back by
# t + 1 + Cr, usable from t + Cr + 2. From any cycle the j-th credited send is decided
# within send_span(j) cycles while a credited flit waits in every cycle.
def send_span(j, credits, credit_delay):
    gap = max(0, credit_delay + 2 - credits)
    return (j - 1) + math.ceil(j / credits) * gap


def largest_forced(queue_sends, limit, credits, credit_delay):
    """Most forced immediate sends that fit beside queue_sends completion-queue sends.
    Forced sends lie at least IMM_WAIT + 1 cycles apart."""
    best = 1
    for forced in range(1, limit + 1):
        span = send_span(queue_sends + forced, credits, credit_delay)
        if forced <= 1 + span // (IMM_WAIT + 1):
            best = forced
    return best


def completion_bound(credits, credit_delay):
    """Cycles from cp_valid to the flit, behind 63 atomic and 4 barrier entries. Replay
    reads can hold back a capture in at most REPLAY_OUT_DEPTH cycles of that wait."""
    queue_sends = NUM_ENTRY + BAR_SLOTS
    best = 1
    for forced in range(1, queue_sends + 1):
        span = send_span(queue_sends + forced, credits, credit_delay) + REPLAY_OUT_DEPTH
        if forced <= 1 + span // (IMM_WAIT + 1):
            best = forced
    return 2 + send_span(queue_sends + best, credits, credit_delay) + REPLAY_OUT_DEPTH


def atomic_send_bound(credits, credit_delay):
    """S: cycles from a captured atomic response waiting to an atomic send decision."""
    queue_sends = BAR_SLOTS + 1
    forced = largest_forced(queue_sends, queue_sends, credits, credit_delay)
    return send_span(queue_sends + forced, credits, credit_delay)


def immediate_step(credits, credit_delay):
    """D: the head is sent within D cycles of the cycle before its counter starts, with up
    to REPLAY_OUT_DEPTH cycles in which a replay read holds back the completion owed."""
    return IMM_WAIT + 2 + REPLAY_OUT_DEPTH \
        + math.ceil(2 / credits) * max(0, credit_delay + 2 - credits)


def immediate_bound(credits, credit_delay):
    """Cycles from the push into the 2-entry immediate queue to the flit."""
    return 2 * immediate_step(credits, credit_delay)


# STIMULUS ITEMS
class Item:
    def __init__(self, kind, rid, seq, status, value, cycle):
        self.kind = kind
        self.rid = rid
        self.seq = seq
        self.status = status
        self.value = value
        self.entered = cycle  # write, push or handshake cycle
        self.flit_cycle = None

    def flit(self):
        return (self.value << (RID_W + SEQ_W + STATUS_W)) | (self.status << (RID_W + SEQ_W)) \
            | (self.seq << RID_W) | self.rid


class Traffic:
    """Rates per cycle of each source and the credit return policy of the mesh."""

    def __init__(self, completion=0.0, barrier=0.0, timeout=0.0, replay=0.0, immediate=0.0,
                 credit_delay=1, credit_spread=0, credit_gap=0, capture_stall=0.0,
                 sync_idle=0):
        self.completion = completion
        self.barrier = barrier
        self.timeout = timeout
        self.replay = replay
        self.immediate = immediate
        self.credit_delay = credit_delay    # fixed part of the return delay
        self.credit_spread = credit_spread  # random extra delay
        self.credit_gap = credit_gap        # least cycles between two returns
        self.capture_stall = capture_stall  # share of cycles with dd_cap_ready low
        self.sync_idle = sync_idle


# BENCH
class RespBench:
    def __init__(self, dut):
        self.dut = dut
        self.credits = int(dut.RSP_CREDITS.value)
        self.rng = random.Random(7)
        self.next_tag = 0
        self.cycle = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start(start_high=False))

    async def reset(self, traffic):
        dut = self.dut
        self.traffic = traffic
        dut.rst_n.value = 0
        for name in ("cp_valid", "sy_cp_valid", "tr_tret_valid", "dd_rpl_valid",
                     "ig_imm_valid", "m_rsp_credit"):
            getattr(dut, name).value = 0
        dut.dd_cap_ready.value = 1
        dut.cfg_sync_idle.value = traffic.sync_idle
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle = 0
        self.tags = {}
        self.cq = deque()          # completion queue in write order: [item, captured]
        self.barrier_hold = None
        self.replay_queue = deque()
        self.replay_reads = [None, None]
        self.replay_out = deque()
        self.immediate = None
        self.imm_fifo = deque()
        self.returns = deque()
        self.last_return = -1
        self.largest_delay = 0
        self.queue_sends = []      # items sent from the completion queue, in send order
        self.sent = []
        self.errors = []
        self.head_passes = 0       # credited sends past a captured queue head
        self.aged_passes = 0       # credited sends past an aged immediate head
        self.atomic_wait_from = None
        self.atomic_waits = []
        self.sends = 0
        self.credit_cycles = 0

    def new_item(self, kind, status, value):
        while True:
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % (1 << (RID_W + SEQ_W))
            if tag not in self.tags:
                break
        item = Item(kind, tag >> SEQ_W, tag & ((1 << SEQ_W) - 1), status, value, self.cycle)
        self.tags[tag] = item
        return item

    def random_value(self):
        return self.rng.getrandbits(VALUE_W)

    # ONE CYCLE
    async def step(self, feed=True):
        dut = self.dut
        rng = self.rng
        traffic = self.traffic
        await FallingEdge(dut.clk)

        # Flit of this cycle and its credit
        if int(dut.m_rsp_valid.value):
            self.take_flit(int(dut.m_rsp_flit.value))

        credit = bool(self.returns) and self.returns[0] <= self.cycle
        if credit:
            self.returns.popleft()
        dut.m_rsp_credit.value = int(credit)

        # Sources
        completion = None
        if feed and rng.random() < traffic.completion and int(dut.rs_cq_free.value) > 0:
            status = rng.choice((ST_OK, ST_OK, ST_CMP_FAIL, ST_POISONED))
            completion = self.new_item("atomic", status, self.random_value())
            dut.cp_entry.value = rng.getrandbits(6)
            dut.cp_rid.value = completion.rid
            dut.cp_seq.value = completion.seq
            dut.cp_pool.value = rng.getrandbits(8)
            dut.cp_status.value = completion.status
            dut.cp_value.value = completion.value
        dut.cp_valid.value = int(completion is not None)

        barrier = None
        if feed and rng.random() < traffic.barrier:
            barrier = self.new_item("barrier", ST_OK, rng.getrandbits(32))
            dut.sy_cp_rid.value = barrier.rid
            dut.sy_cp_seq.value = barrier.seq
            dut.sy_cp_pool.value = rng.getrandbits(8)
            dut.sy_cp_status.value = barrier.status
            dut.sy_cp_value.value = barrier.value
        dut.sy_cp_valid.value = int(barrier is not None)

        timeout = None
        if feed and rng.random() < traffic.timeout:
            timeout = self.new_item("timeout", ST_RETRY, 0)
            dut.tr_tret_entry.value = rng.getrandbits(6)
            dut.tr_tret_rid.value = timeout.rid
            dut.tr_tret_seq.value = timeout.seq
            dut.tr_tret_pool.value = rng.getrandbits(8)
        dut.tr_tret_valid.value = int(timeout is not None)

        # Replay reads of rfa_dedupe: a read takes the pool port from a capture, and reads
        # stop while four are in the read pipe or waiting in the output queue.
        commit = None
        if feed and rng.random() < traffic.replay and len(self.replay_queue) < REPLAY_DEPTH:
            status = rng.choice((ST_OK, ST_CMP_FAIL, ST_POISONED))
            commit = self.new_item("replay", status, self.random_value())
        in_flight = len(self.replay_out) + sum(r is not None for r in self.replay_reads)
        replay_read = bool(self.replay_queue) and in_flight < REPLAY_OUT_DEPTH
        replay = self.replay_out[0] if self.replay_out else None
        if replay is not None:
            dut.dd_rpl_rid.value = replay.rid
            dut.dd_rpl_seq.value = replay.seq
            dut.dd_rpl_status.value = replay.status
            dut.dd_rpl_value.value = replay.value
        dut.dd_rpl_valid.value = int(replay is not None)

        if self.immediate is None and feed and rng.random() < traffic.immediate:
            status = rng.choice((ST_RETRY, ST_PROT_ERR))
            self.immediate = self.new_item("immediate", status, 0)
            dut.ig_imm_rid.value = self.immediate.rid
            dut.ig_imm_seq.value = self.immediate.seq
            dut.ig_imm_status.value = self.immediate.status
        dut.ig_imm_valid.value = int(self.immediate is not None)

        dut.dd_cap_ready.value = int(not replay_read and rng.random() >= traffic.capture_stall)

        # Decision of this cycle
        await ReadOnly()
        self.judge_cycle()

        if completion is not None:
            self.cq.append([completion, False])
        if int(dut.sy_insert.value):
            self.cq.append([self.barrier_hold, False])
            self.barrier_hold = None
        if barrier is not None and int(dut.rs_sy_cp_ready.value):
            self.barrier_hold = barrier
        elif barrier is not None:
            del self.tags[(barrier.rid << SEQ_W) | barrier.seq]
        if timeout is not None and not int(dut.rs_tret_ready.value):
            del self.tags[(timeout.rid << SEQ_W) | timeout.seq]
        if replay is not None and int(dut.rs_rpl_ready.value):
            replay.entered = self.cycle
            self.sent.append(self.replay_out.popleft())
        if self.replay_reads[1] is not None:
            self.replay_out.append(self.replay_reads[1])
        self.replay_reads = [self.replay_queue.popleft() if replay_read else None,
                             self.replay_reads[0]]
        if commit is not None:
            self.replay_queue.append(commit)
        if self.immediate is not None and int(dut.rs_imm_ready.value):
            self.immediate.entered = self.cycle
            self.imm_fifo.append(self.immediate)
            self.immediate = None

        await RisingEdge(dut.clk)
        self.cycle += 1
        return completion

    def judge_cycle(self):
        """Send decision of this cycle against the turn rules, read at the ports and at
        the queue pointers."""
        dut = self.dut
        cycle = self.cycle
        cap_fire = int(dut.rs_cap_valid.value) and int(dut.dd_cap_ready.value)
        credited = int(dut.credited_send.value)
        queue_send = int(dut.cq_grant.value)
        imm_send = int(dut.imm_grant.value)
        aged = (not int(dut.imm_empty.value)) and int(dut.imm_wait_reg.value) == IMM_WAIT

        # Captured atomic waiting from the start of this cycle
        atomic_waits = any(captured and item.kind == "atomic" for item, captured in self.cq)
        if atomic_waits and self.atomic_wait_from is None:
            self.atomic_wait_from = cycle

        if int(dut.has_credit.value):
            self.credit_cycles += 1

        # Capture in queue order
        if cap_fire:
            for entry in self.cq:
                if not entry[1]:
                    rid, seq = int(dut.rs_cap_rid.value), int(dut.rs_cap_seq.value)
                    if (rid, seq) != (entry[0].rid, entry[0].seq):
                        self.errors.append(f"cycle {cycle}: capture of {rid}/{seq}, queue "
                                           f"head waiting for capture is "
                                           f"{entry[0].rid}/{entry[0].seq}")
                    entry[1] = True
                    break

        # Completion-queue head captured and passed by another credited send
        head_ready = bool(self.cq) and self.cq[0][1]
        if head_ready and credited and not queue_send:
            self.head_passes += 1
            if self.head_passes > 1:
                self.errors.append(f"cycle {cycle}: captured completion {self.cq[0][0].rid}/"
                                   f"{self.cq[0][0].seq} passed by {self.head_passes} "
                                   f"credited sends in a row")
        elif queue_send or not head_ready:
            self.head_passes = 0

        # Aged immediate head passed by another credited send
        if aged and credited and not imm_send:
            self.aged_passes += 1
            if self.aged_passes > 1:
                self.errors.append(f"cycle {cycle}: aged immediate response passed by "
                                   f"{self.aged_passes} credited sends")
        elif imm_send or not aged:
            self.aged_passes = 0

        if credited:
            self.sends += 1
        if queue_send:
            if not head_ready:
                self.errors.append(f"cycle {cycle}: completion sent before capture")
            item = self.cq.popleft()[0]
            self.sent.append(item)
            self.queue_sends.append(item)
            if item.kind == "atomic" and self.atomic_wait_from is not None:
                self.atomic_waits.append(cycle - self.atomic_wait_from)
                self.atomic_wait_from = None
        if imm_send:
            self.sent.append(self.imm_fifo.popleft())

    def take_flit(self, flit):
        status = (flit >> (RID_W + SEQ_W)) & ((1 << STATUS_W) - 1)
        if status == ST_SYNC:
            return
        rid = flit & ((1 << RID_W) - 1)
        seq = (flit >> RID_W) & ((1 << SEQ_W) - 1)
        tag = (rid << SEQ_W) | seq
        item = self.tags.pop(tag, None)
        if item is None:
            self.errors.append(f"cycle {self.cycle}: flit for {rid}/{seq} that nothing sent")
        else:
            item.flit_cycle = self.cycle
            if flit != item.flit():
                self.errors.append(f"cycle {self.cycle}: {item.kind} flit {flit:#x}, "
                                   f"expected {item.flit():#x}")
            if item.kind == "timeout":
                self.sent.append(item)

        # Mesh credit return
        traffic = self.traffic
        when = self.cycle + traffic.credit_delay + self.rng.randint(0, traffic.credit_spread)
        when = max(when, self.last_return + 1 + traffic.credit_gap)
        self.last_return = when
        self.returns.append(when)
        self.largest_delay = max(self.largest_delay, when - self.cycle)

    async def run(self, cycles, drain=0):
        for _ in range(cycles):
            await self.step()
        for _ in range(drain):
            await self.step(feed=False)

    def longest(self, kind):
        return max((item.flit_cycle - item.entered for item in self.sent
                    if item.kind == kind and item.flit_cycle is not None), default=0)

    # CHECKS AFTER A RUN
    def check_bounds(self, capture_stalls):
        credits = self.credits
        delay = self.largest_delay
        waits = dict(atomic=completion_bound(credits, delay),
                     immediate=immediate_bound(credits, delay))
        late = []
        for item in self.sent:
            if item.kind not in waits or capture_stalls and item.kind == "atomic":
                continue
            if item.flit_cycle is None:
                continue
            if item.flit_cycle - item.entered > waits[item.kind]:
                late.append(f"{item.kind} {item.rid}/{item.seq} entered {item.entered} "
                            f"flit {item.flit_cycle}, bound {waits[item.kind]}")
        for item in self.tags.values():
            if item.kind in waits and self.cycle - item.entered > waits[item.kind] \
                    and item.flit_cycle is None and not (capture_stalls and item.kind == "atomic"):
                late.append(f"{item.kind} {item.rid}/{item.seq} entered {item.entered}, "
                            f"no flit by {self.cycle}, bound {waits[item.kind]}")
        send_wait = atomic_send_bound(credits, delay)
        long_waits = [w for w in self.atomic_waits if w > send_wait]
        if long_waits:
            late.append(f"captured atomic waits {long_waits[:8]} cycles, S = {send_wait}")
        return late


# TESTS
@cocotb.test()
async def slow_credits_keep_completions(dut):
    """The mesh spaces its credit returns 40 cycles apart and RETRYs always wait."""
    bench = RespBench(dut)
    await bench.start()
    traffic = Traffic(immediate=1.0, credit_delay=1, credit_gap=40)
    await bench.reset(traffic)

    # Completions written once the first credits are spent
    written = []
    for _ in range(7000):
        feed_completion = bench.cycle >= 200 and bench.cycle % 100 == 0 and len(written) < 20
        traffic.completion = 1.0 if feed_completion else 0.0
        completion = await bench.step()
        if completion is not None:
            written.append(completion)

    unsent = [item.entered for item in written if item.flit_cycle is None]
    dut._log.info("credit delay up to %d cycles, %d queue sends, %d of %d completions unsent",
                  bench.largest_delay, len(bench.queue_sends), len(unsent), len(written))
    late = bench.check_bounds(capture_stalls=False)
    assert not bench.errors and not late, (
        f"completions written in cycles {unsent} not sent by cycle {bench.cycle}; "
        f"{len(bench.errors)} turn errors, first {bench.errors[:3]}; late {late[:3]}")
    assert len(unsent) <= 1


@cocotb.test()
async def replay_reads_keep_captures(dut):
    """A copy of a completed request is committed in every cycle, so rfa_dedupe reads the
    pool for a replay whenever its output queue has room, and credits come back at once."""
    bench = RespBench(dut)
    await bench.start()
    traffic = Traffic(replay=1.0, credit_delay=max(0, bench.credits - 2))
    await bench.reset(traffic)

    written = []
    for _ in range(2000):
        traffic.completion = 1.0 if bench.cycle % 50 == 25 and bench.cycle < 1500 else 0.0
        completion = await bench.step()
        if completion is not None:
            written.append(completion)

    unsent = [item.entered for item in written if item.flit_cycle is None]
    replays = sum(1 for item in bench.sent if item.kind == "replay")
    dut._log.info("%d replays sent, %d of %d completions unsent, completion wait %d (bound %d)",
                  replays, len(unsent), len(written), bench.longest("atomic"),
                  completion_bound(bench.credits, bench.largest_delay))
    late = bench.check_bounds(capture_stalls=False)
    assert not bench.errors and not late, (
        f"completions written in cycles {unsent} not sent by cycle {bench.cycle}; "
        f"errors {bench.errors[:3]}; late {late[:3]}")
    assert replays > 1000, f"only {replays} replays sent"


@cocotb.test()
async def random_credit_timing(dut):
    """Every source at once under credit loops from one cycle to far past 33 per credit."""
    bench = RespBench(dut)
    await bench.start()
    credits = bench.credits
    phases = [
        Traffic(completion=0.6, barrier=0.02, timeout=0.02, replay=0.05, immediate=0.3,
                credit_delay=1),
        Traffic(completion=1.0, immediate=1.0, credit_delay=0),
        Traffic(completion=0.3, barrier=0.05, timeout=0.05, replay=0.1, immediate=0.5,
                credit_delay=max(0, credits - 2), credit_spread=2, sync_idle=6),
        Traffic(completion=0.5, barrier=0.03, timeout=0.03, replay=0.1, immediate=0.8,
                credit_delay=10, capture_stall=0.2),
        Traffic(completion=0.2, barrier=0.02, timeout=0.02, replay=0.05, immediate=1.0,
                credit_delay=60, credit_spread=30, sync_idle=20),
        Traffic(completion=0.05, barrier=0.01, timeout=0.02, replay=0.03, immediate=1.0,
                credit_delay=1, credit_gap=36),
        Traffic(completion=0.1, timeout=0.01, replay=0.02, immediate=1.0,
                credit_delay=33 * credits, credit_spread=40),
        Traffic(completion=0.005, timeout=0.03, replay=0.03, immediate=1.0, credit_delay=1,
                credit_gap=40),
    ]
    for number, traffic in enumerate(phases):
        await bench.reset(traffic)
        await bench.run(2500, drain=0)
        late = bench.check_bounds(capture_stalls=traffic.capture_stall > 0)
        delay = bench.largest_delay
        dut._log.info("phase %d: credit delay up to %d, %d sends in %d cycles, %d queue sends, "
                      "completion wait %d (bound %d), immediate wait %d (bound %d), "
                      "atomic send wait %d (S %d)", number, delay, bench.sends, bench.cycle,
                      len(bench.queue_sends), bench.longest("atomic"),
                      completion_bound(credits, delay), bench.longest("immediate"),
                      immediate_bound(credits, delay), max(bench.atomic_waits, default=0),
                      atomic_send_bound(credits, delay))
        assert not bench.errors, f"phase {number}: {bench.errors[:4]}"
        assert not late, f"phase {number}: {late[:4]}"
        assert len(bench.queue_sends) > 0, f"phase {number}: no completion sent"
        if bench.largest_delay <= credits - 2:
            # A credit is there in every cycle, so one response leaves per cycle.
            assert bench.credit_cycles == bench.cycle, \
                f"phase {number}: credits missing in {bench.cycle - bench.credit_cycles} cycles"


@cocotb.test()
async def full_rate_beside_retries(dut):
    """Completions in every cycle and RETRYs always waiting, credits back at once."""
    bench = RespBench(dut)
    await bench.start()
    await bench.reset(Traffic(completion=1.0, immediate=1.0,
                              credit_delay=max(0, bench.credits - 2)))
    await bench.run(2000)
    flits = [item for item in bench.sent if item.flit_cycle is not None]
    immediates = sum(1 for item in flits if item.kind == "immediate")
    assert not bench.errors, bench.errors[:4]
    assert bench.sends >= 2000 - 3, f"{bench.sends} sends in 2000 cycles"
    # An aged RETRY goes in every 34th send at the most.
    assert immediates >= 2000 // 34 - 1, f"{immediates} immediate responses in 2000 cycles"
    late = bench.check_bounds(capture_stalls=False)
    assert not late, late[:4]
