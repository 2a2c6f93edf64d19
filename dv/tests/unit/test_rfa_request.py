import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.defs import D
from tb.flits import REQ, parity
from tb.model import request_error

BENCH = dict(
    toplevel="rfa_request_tb",
    sources=["rtl/rfa.f", "dv/tests/unit/rfa_request_tb.v"],
    parameters={},
    sva=True,
    timeout_s=900,
)

FREE, IN_FLIGHT, DONE = range(3)
WINDOW = D.WINDOW
NUM_POOL = D.NUM_POOL
RESERVE = D.POOL_RESERVE
BARRIER_OPS = {D.OP_BAR_ARRIVE, D.OP_BAR_QUERY}


def legal(opc, size, addr):
    return not request_error(opc, size, addr, {})


class Flit:
    def __init__(self, rid, seq, ack, opc=D.OP_ADD, size=D.SIZE_64, addr=None, opnd=1):
        self.rid = rid
        self.seq = seq & 0xFF
        self.ack = ack & 0xFF
        self.opc = opc
        self.size = size
        if addr is None:
            addr = 0 if opc in BARRIER_OPS else ((rid << 20) | (self.seq << 8)) & ~0x7
        self.addr = addr
        self.opnd = opnd
        self.outcome = None
        self.pool = None

    def pack(self):
        return REQ.pack(rid=self.rid, seq=self.seq, ack=self.ack, opc=self.opc, size=self.size,
                        addr=self.addr, opnd=self.opnd)

    def __repr__(self):
        return f"rid {self.rid} seq {self.seq} ack {self.ack} opc {self.opc}"


class Window:
    """The sequence windows and the pool as the interface specification orders them."""

    def __init__(self):
        self.base = [0] * 128
        self.slot = [[FREE] * WINDOW for _ in range(128)]
        self.entry = {}  # (rid, slot) -> pool entry
        self.free = set(range(NUM_POOL))
        self.decided = 0  # admitted, entry not yet taken
        self.value = {}  # (rid, seq) -> captured (status, value)
        self.released = set()

    def apply_ack(self, rid, ack):
        base = self.base[rid]
        dist = (ack - base) & 0xFF
        if dist == 0 or dist >= 128:
            return False
        count = 0
        while count < dist and count < WINDOW and self.slot[rid][(base + count) % WINDOW] == DONE:
            slot = (base + count) % WINDOW
            self.slot[rid][slot] = FREE
            self.free.add(self.entry.pop((rid, slot)))
            self.released.add((rid, (base + count) & 0xFF))
            count += 1
        self.base[rid] = (base + count) & 0xFF
        return dist > count

    def classify(self, rid, seq):
        if ((seq - self.base[rid]) & 0xFF) >= WINDOW:
            return "prot"
        return {FREE: "new", IN_FLIGHT: "merge", DONE: "replay"}[self.slot[rid][seq % WINDOW]]

    def free_count(self):
        return len(self.free) - self.decided

    def pool_room(self, rid, seq):
        if seq == self.base[rid]:
            return self.free_count() >= 1
        return self.free_count() > RESERVE

    def decide(self, rid, seq):
        self.decided += 1
        self.slot[rid][seq % WINDOW] = IN_FLIGHT

    def take(self, rid, seq, entry):
        assert entry in self.free, f"pool entry {entry} given to rid {rid} seq {seq} is not free"
        self.decided -= 1
        self.free.discard(entry)
        self.entry[(rid, seq % WINDOW)] = entry

    def capture(self, rid, seq, word):
        self.slot[rid][seq % WINDOW] = DONE
        self.value[(rid, seq)] = word
        self.released.discard((rid, seq))

    def cancel(self, rid, seq):
        self.slot[rid][seq % WINDOW] = FREE
        self.free.add(self.entry.pop((rid, seq % WINDOW)))


class Bench:
    """Sends flits, plays rfa_resp and the tracker flags, and judges every flit in I1 order."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.credits = D.REQ_CREDITS
        self.send = deque()
        self.window = Window()
        self.in_flight = deque()  # sent, not yet in I1
        self.i1_cycle = {}
        self.due = deque()  # admitted, commit due in I3
        self.outcomes = []
        self.replay_expected = []
        self.live = {}
        self.cap_queue = deque()
        self.allocs = []
        self.barriers = []
        self.replays = []
        self.imms = []
        self.ack_errors = 0
        self.expect_ack_errors = 0
        self.capturing = None
        self.cancelling = None
        self.cap_rate = 0.0
        self.cancel_rate = 0.0
        self.imm_ready_rate = 1.0
        self.rpl_ready_rate = 1.0
        self.tracker_rate = 1.0
        self.tracker_fixed = None
        self.bar_ready_rate = 1.0

    async def reset(self):
        dut = self.dut
        for name in ("s_req_valid", "s_req_flit", "s_req_par", "rs_cap_valid", "rs_cap_rid",
                     "rs_cap_seq", "rs_cap_pool", "rs_cap_status", "rs_cap_value",
                     "rs_cancel_valid", "rs_cancel_rid", "rs_cancel_seq", "rs_cancel_pool"):
            getattr(dut, name).value = 0
        for name in ("tr_alloc_ok", "tr_alloc_two_ok", "sy_bar_ready", "rs_imm_ready",
                     "rs_rpl_ready"):
            getattr(dut, name).value = 1
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.watch())

    def push(self, *flits):
        self.send.extend(flits)

    # JUDGING
    # Inputs change at the falling edge, so every cycle is judged from the settled values
    # just before the rising edge that ends it.
    async def watch(self):
        dut = self.dut
        in_i2 = None
        i3_allocates = False
        while True:
            await FallingEdge(dut.clk)
            self.drive()
            await ReadOnly()
            self.cycle += 1
            self.take_commit()
            flags = (int(dut.tr_alloc_ok.value), int(dut.tr_alloc_two_ok.value),
                     int(dut.sy_bar_ready.value))
            allocates = self.judge_i2(in_i2, flags, i3_allocates)
            in_i2 = self.judge_i1()
            i3_allocates = allocates
            self.take_outputs()

    def judge_i1(self):
        head = self.dut.u_ingress
        if not int(head.dq_valid.value):
            return None
        flit = self.in_flight.popleft()
        rid, seq = int(head.dq_rid.value), int(head.dq_seq.value)
        assert (flit.rid, flit.seq) == (rid, seq), f"I1 holds rid {rid} seq {seq}, sent {flit}"
        self.i1_cycle[id(flit)] = self.cycle
        window = self.window
        if window.apply_ack(flit.rid, flit.ack):
            self.expect_ack_errors += 1
        if flit.opc == D.OP_ACK:
            flit.outcome = "ack"
            return None
        flit.outcome = window.classify(flit.rid, flit.seq)
        if flit.outcome == "new" and not legal(flit.opc, flit.size, flit.addr):
            flit.outcome = "prot"
        if flit.outcome == "replay":
            self.replay_expected.append((flit.rid, flit.seq, window.value[(flit.rid, flit.seq)]))
        if flit.outcome == "new":
            flit.pool_ok = window.pool_room(flit.rid, flit.seq)
            # held as decided until I2, so that the flit behind sees its slot and entry gone
            window.decide(flit.rid, flit.seq)
        self.outcomes.append(flit)
        return flit

    def judge_i2(self, flit, flags, i3_allocates):
        if flit is None or flit.outcome != "new":
            return False
        one, two, bar_ready = flags
        if flit.opc in BARRIER_OPS:
            room = bar_ready
        else:
            room = two if i3_allocates else one
        if flit.pool_ok and room:
            flit.outcome = "admit"
            self.due.append(flit)
            return flit.opc not in BARRIER_OPS
        flit.outcome = "retry"
        self.window.decided -= 1
        self.window.slot[flit.rid][flit.seq % WINDOW] = FREE
        return False

    def take_commit(self):
        dut = self.dut
        if not int(dut.dq_commit_new.value):
            assert not int(dut.al_valid.value) and not int(dut.bo_valid.value)
            assert not int(dut.lk_alloc.value)
            return
        rid, seq = int(dut.dq_commit_rid.value), int(dut.dq_commit_seq.value)
        pool = int(dut.dq_commit_pool.value)
        assert self.due, f"commit of rid {rid} seq {seq} not expected"
        flit = self.due.popleft()
        assert (flit.rid, flit.seq) == (rid, seq), f"commit rid {rid} seq {seq}, expected {flit}"
        self.window.take(rid, seq, pool)
        flit.pool = pool
        self.live[(rid, seq)] = flit
        self.cap_queue.append(flit)
        if flit.opc in BARRIER_OPS:
            assert int(dut.bo_valid.value) and not int(dut.al_valid.value)
            assert (int(dut.bo_rid.value), int(dut.bo_seq.value), int(dut.bo_pool.value)) == \
                (rid, seq, pool)
            self.barriers.append(flit)
        else:
            assert int(dut.al_valid.value) and int(dut.lk_alloc.value)
            assert (int(dut.al_rid.value), int(dut.al_seq.value), int(dut.al_pool.value)) == \
                (rid, seq, pool)
            self.allocs.append(flit)

    def take_outputs(self):
        # captures and cancels land at the end of the cycle, after the I1 judgement
        dut = self.dut
        if int(dut.ig_imm_valid.value) and int(dut.rs_imm_ready.value):
            self.imms.append((int(dut.ig_imm_rid.value), int(dut.ig_imm_seq.value),
                              int(dut.ig_imm_status.value)))
        if int(dut.dd_rpl_valid.value) and int(dut.rs_rpl_ready.value):
            self.replays.append((int(dut.dd_rpl_rid.value), int(dut.dd_rpl_seq.value),
                                 (int(dut.dd_rpl_status.value), int(dut.dd_rpl_value.value))))
        if int(dut.ig_ack_err.value):
            self.ack_errors += 1
        if self.capturing is not None and int(dut.dd_cap_ready.value):
            flit, word = self.capturing
            self.window.capture(flit.rid, flit.seq, word)
            del self.live[(flit.rid, flit.seq)]
            self.capturing = None
        if self.cancelling is not None:
            flit = self.cancelling
            self.window.cancel(flit.rid, flit.seq)
            del self.live[(flit.rid, flit.seq)]
            self.cancelling = None
        if int(dut.s_req_credit.value):
            self.credits += 1

    # DRIVING
    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.s_req_valid.value = 0
        if self.send and self.credits > 0:
            flit = self.send.popleft()
            word = flit.pack()
            dut.s_req_valid.value = 1
            dut.s_req_flit.value = word
            dut.s_req_par.value = parity(word, D.REQ_PAR_W)
            self.credits -= 1
            self.in_flight.append(flit)
        dut.rs_imm_ready.value = int(rng.random() < self.imm_ready_rate)
        dut.rs_rpl_ready.value = int(rng.random() < self.rpl_ready_rate)
        if self.tracker_fixed is not None:
            one, two = self.tracker_fixed
        else:
            one = int(rng.random() < self.tracker_rate)
            two = int(one and rng.random() < self.tracker_rate)
        dut.tr_alloc_ok.value = one
        dut.tr_alloc_two_ok.value = two
        dut.sy_bar_ready.value = int(rng.random() < self.bar_ready_rate)
        self.drive_resp()

    def drive_resp(self):
        # rfa_resp holds a capture until the pool port takes it
        dut = self.dut
        rng = self.rng
        if self.capturing is None:
            dut.rs_cap_valid.value = 0
            while self.cap_queue and (self.cap_queue[0].rid, self.cap_queue[0].seq) not in self.live:
                self.cap_queue.popleft()
            if self.cap_queue and rng.random() < self.cap_rate:
                flit = self.cap_queue.popleft()
                word = (rng.choice([D.ST_OK, D.ST_CMP_FAIL, D.ST_POISONED]), rng.getrandbits(128))
                self.capturing = (flit, word)
                dut.rs_cap_valid.value = 1
                dut.rs_cap_rid.value = flit.rid
                dut.rs_cap_seq.value = flit.seq
                dut.rs_cap_pool.value = flit.pool
                dut.rs_cap_status.value = word[0]
                dut.rs_cap_value.value = word[1]
        dut.rs_cancel_valid.value = 0
        if len(self.cap_queue) > 1 and rng.random() < self.cancel_rate:
            flit = self.cap_queue.pop()
            self.cancelling = flit
            dut.rs_cancel_valid.value = 1
            dut.rs_cancel_rid.value = flit.rid
            dut.rs_cancel_seq.value = flit.seq
            dut.rs_cancel_pool.value = flit.pool

    async def run(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def drain(self, limit=5000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.send and not self.in_flight and not self.due \
                    and self.credits == D.REQ_CREDITS:
                break
        else:
            raise AssertionError(f"not drained: {len(self.send)} to send, "
                                 f"{len(self.in_flight)} in the unit")
        await self.run(20)

    async def capture_all(self, rids=None):
        kept = deque()
        if rids is not None:
            kept = deque(f for f in self.cap_queue if f.rid not in rids)
            self.cap_queue = deque(f for f in self.cap_queue if f.rid in rids)
        self.cap_rate = 1.0
        for _ in range(4 * len(self.cap_queue) + 10):
            await RisingEdge(self.dut.clk)
        self.cap_rate = 0.0
        self.cap_queue.extend(kept)

    def check(self):
        expected = [(f.rid, f.seq, D.ST_RETRY if f.outcome == "retry" else D.ST_PROT_ERR)
                    for f in self.outcomes if f.outcome in ("retry", "prot")]
        assert self.imms == expected, f"immediate responses {self.imms}, expected {expected}"
        assert self.ack_errors == self.expect_ack_errors, \
            f"{self.ack_errors} ack errors, expected {self.expect_ack_errors}"
        expected_replays = list(self.replay_expected)
        for replay in self.replays:
            assert replay in expected_replays, f"replay {replay} not asked for"
            expected_replays.remove(replay)
        assert not expected_replays, f"replays not sent: {expected_replays}"
        admitted = [(f.rid, f.seq) for f in self.allocs + self.barriers]
        live = [key for key in admitted if key in self.live]
        assert len(live) == len(set(live)), "a live sequence was admitted twice"


async def start(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


# DIRECTED CASES

@cocotb.test()
async def copy_behind_at_gaps(dut):
    """A copy 1, 2, 3 and 4 flits behind its NEW original is merged, never admitted."""
    bench = await start(dut)
    filler_seq = {}
    for gap in (1, 2, 3, 4):
        rid = 10 + gap
        original = Flit(rid, 0, 0)
        fillers = []
        for index in range(gap - 1):
            other = 40 + index
            seq = filler_seq.get(other, 0)
            filler_seq[other] = seq + 1
            fillers.append(Flit(other, seq, 0))
        copy = Flit(rid, 0, 0)
        bench.push(original, *fillers, copy)
        await bench.drain()
        assert original.outcome == "admit", f"gap {gap}: original {original.outcome}"
        assert copy.outcome == "merge", f"gap {gap}: copy {copy.outcome}"
        cycles = bench.i1_cycle[id(copy)] - bench.i1_cycle[id(original)]
        assert cycles == gap, f"gap {gap}: the copy left I1 {cycles} cycles behind"
    bench.check()


@cocotb.test()
async def ack_covers_sequence_ahead(dut):
    """A flit whose ack covers the NEW or the REPLAY sequence one flit ahead of it."""
    bench = await start(dut)
    # NEW ahead: the ack stops at the slot still to be committed
    first, second = Flit(3, 0, 0), Flit(3, 1, 1)
    bench.push(first, second)
    await bench.drain()
    assert (first.outcome, second.outcome) == ("admit", "admit")
    assert bench.ack_errors == 1, f"{bench.ack_errors} ack errors"
    # REPLAY ahead: the ack releases the slot, and the queued replay is still sent
    await bench.capture_all()
    copy, later = Flit(3, 0, 0), Flit(3, 2, 1)
    bench.push(copy, later)
    await bench.drain()
    assert (copy.outcome, later.outcome) == ("replay", "admit")
    assert bench.window.base[3] == 1
    bench.check()


async def fill_pool(bench, free_left):
    """Admit requests until free_left pool entries are free, keeping to the reserve rule."""
    flits = []
    rid = 0
    while NUM_POOL - len(flits) > RESERVE:
        for seq in range(WINDOW):
            if NUM_POOL - len(flits) > RESERVE:
                flits.append(Flit(rid, seq, 0))
        rid += 1
    while NUM_POOL - len(flits) > free_left:
        flits.append(Flit(rid, 0, 0))
        rid += 1
    bench.push(*flits)
    await bench.drain()
    assert all(f.outcome == "admit" for f in flits), "the pool did not fill"
    assert bench.window.free_count() == free_left
    return rid


async def free_entries(bench, rids):
    """Capture the first request of each requester and acknowledge it with an ACK."""
    await bench.capture_all(rids)
    bench.push(*[Flit(rid, 1, 1, opc=D.OP_ACK) for rid in rids])
    await bench.drain()


@cocotb.test()
async def last_pool_entries(dut):
    """Two NEW requests back to back that both need the last pool entries."""
    bench = await start(dut)
    rid = await fill_pool(bench, 1)
    # one entry left: the first is admitted and the second answered RETRY
    first, second = Flit(rid, 0, 0), Flit(rid + 1, 0, 0)
    bench.push(first, second)
    await bench.drain()
    assert (first.outcome, second.outcome) == ("admit", "retry")
    # two entries left: both admitted
    await free_entries(bench, [first.rid, rid - 1])
    assert bench.window.free_count() == 2
    third, fourth = Flit(rid + 1, 0, 0), Flit(rid + 2, 0, 0)
    bench.push(third, fourth)
    await bench.drain()
    assert (third.outcome, fourth.outcome) == ("admit", "admit")
    # one entry left and the request ahead takes none: the second is admitted
    await free_entries(bench, [third.rid])
    assert bench.window.free_count() == 1
    illegal, fifth = Flit(rid + 3, 0, 0, size=D.SIZE_128), Flit(rid + 4, 0, 0)
    bench.push(illegal, fifth)
    await bench.drain()
    assert (illegal.outcome, fifth.outcome) == ("prot", "admit")
    # empty pool: a request whose own ack frees an entry is admitted
    assert bench.window.free_count() == 0
    await bench.capture_all([fourth.rid])
    own = Flit(fourth.rid, 1, 1)
    bench.push(own)
    await bench.drain()
    assert own.outcome == "admit", f"request freeing its own entry: {own.outcome}"
    # empty pool and nothing freed: RETRY
    last = Flit(rid + 5, 0, 0)
    bench.push(last)
    await bench.drain()
    assert last.outcome == "retry"
    bench.check()


@cocotb.test()
async def last_tracker_entry(dut):
    """Two atomics back to back when the tracker has room for one."""
    bench = await start(dut)
    bench.tracker_fixed = (1, 0)
    for index in range(4):
        pair = [Flit(20 + index, 0, 0), Flit(60 + index, 0, 0)]
        bench.push(*pair)
        await bench.drain()
        assert [f.outcome for f in pair] == ["admit", "retry"], [f.outcome for f in pair]
    bench.check()


@cocotb.test()
async def immediate_queue_full(dut):
    """PROTOCOL_ERRORs pile up while rfa_resp takes none, and none is lost."""
    bench = await start(dut)
    bench.imm_ready_rate = 0.0
    flits = [Flit(rid, 0, 0, size=D.SIZE_128) for rid in range(16)]
    bench.push(*flits)
    await bench.run(60)
    assert bench.send, "the head went on without room in the immediate queue"
    bench.imm_ready_rate = 1.0
    await bench.drain()
    assert all(f.outcome == "prot" for f in flits)
    bench.check()


@cocotb.test()
async def replay_queue_full(dut):
    """Copies of completed requests pile up while rfa_resp takes no replay."""
    bench = await start(dut)
    bench.push(*[Flit(7, seq, 0) for seq in range(WINDOW)])
    await bench.drain()
    await bench.capture_all()
    bench.rpl_ready_rate = 0.0
    copies = [Flit(7, seq, 0) for seq in range(WINDOW)] * 3
    bench.push(*copies)
    await bench.run(80)
    assert bench.send, "the head went on without room in the replay queue"
    bench.rpl_ready_rate = 1.0
    await bench.drain()
    await bench.run(100)
    assert all(f.outcome == "replay" for f in copies)
    assert len(bench.replays) == len(copies)
    bench.check()


# RANDOM TRAFFIC

def good_ack(window, rid):
    """The first sequence from the base without a response, as a requester acknowledges."""
    base = window.base[rid]
    count = 0
    while count < WINDOW and window.slot[rid][(base + count) % WINDOW] == DONE:
        count += 1
    return (base + count) & 0xFF


def random_flit(rng, bench, rid, next_seq):
    base = bench.window.base[rid]
    choice = rng.random()
    if choice < 0.1:
        return Flit(rid, 0, good_ack(bench.window, rid), opc=D.OP_ACK)
    if choice < 0.35 and next_seq[rid] != base:
        seq = (base + rng.randrange(0, (next_seq[rid] - base) & 0xFF)) & 0xFF
    else:
        seq = next_seq[rid]
        if ((seq + 1 - base) & 0xFF) < WINDOW:
            next_seq[rid] = (seq + 1) & 0xFF
    if rng.random() < 0.8:
        ack = good_ack(bench.window, rid)
    else:
        ack = (base + rng.randrange(0, 3)) & 0xFF
    opc = rng.choice([D.OP_ADD] * 6 + [D.OP_SWAP, D.OP_BAR_ARRIVE])
    size = D.SIZE_32 if opc in BARRIER_OPS else rng.choice([D.SIZE_64] * 9 + [D.SIZE_128])
    return Flit(rid, seq, ack, opc=opc, size=size)


async def random_run(dut, seed, rids, count, **rates):
    bench = await start(dut, seed)
    for name, value in rates.items():
        setattr(bench, name, value)
    rng = random.Random(seed)
    next_seq = {rid: 0 for rid in rids}
    for _ in range(count):
        if len(bench.send) < 3:
            bench.push(random_flit(rng, bench, rng.choice(rids), next_seq))
        await RisingEdge(dut.clk)
    bench.cap_rate = 0.5
    await bench.drain()
    bench.check()
    counts = {}
    for flit in bench.outcomes:
        counts[flit.outcome] = counts.get(flit.outcome, 0) + 1
    dut._log.info(f"outcomes {sorted(counts.items())}, {len(bench.replays)} replays sent, "
                  f"{bench.ack_errors} ack errors")
    for outcome in ("admit", "merge", "replay", "retry", "prot"):
        assert counts.get(outcome, 0) > 0, f"no {outcome} in the run"
    return bench


@cocotb.test()
async def random_few_requesters(dut):
    """Random traffic from four requesters with copies, acks, captures and cancels."""
    await random_run(dut, 31, [1, 2, 3, 4], 5000, cap_rate=0.3, cancel_rate=0.02,
                     imm_ready_rate=0.7, rpl_ready_rate=0.7, tracker_rate=0.9,
                     bar_ready_rate=0.9)


@cocotb.test()
async def random_one_requester(dut):
    """Random traffic from one requester, so that its flits meet in every stage."""
    await random_run(dut, 32, [5], 5000, cap_rate=0.4, cancel_rate=0.02, tracker_rate=0.8)


@cocotb.test()
async def replay_after_release_and_reuse(dut):
    """A queued replay of s whose slot is released and then holds s + 8 still sends s."""
    bench = await start(dut)
    bench.push(*[Flit(9, seq, 0) for seq in range(6)])
    await bench.drain()
    await bench.capture_all()
    first = bench.outcomes[0]
    # replays of 1 to 5 fill the read pipe, so the replay of 0 waits in the request queue
    bench.rpl_ready_rate = 0.0
    bench.push(*[Flit(9, seq, 0) for seq in range(1, 6)])
    # seq 6 releases 0, and seq 8 comes when the entry of 0 would be the lowest free one
    copy, release, reuse = Flit(9, 0, 0), Flit(9, 6, 1), Flit(9, WINDOW, 1)
    bench.push(copy, release, reuse)
    await bench.drain()
    assert (copy.outcome, release.outcome, reuse.outcome) == ("replay", "admit", "admit")
    await bench.capture_all()
    assert bench.window.slot[9][0] == DONE
    bench.rpl_ready_rate = 1.0
    await bench.run(60)
    sent = [r for r in bench.replays if r[:2] == (9, 0)]
    assert sent == [(9, 0, bench.window.value[(9, 0)])], f"replays {bench.replays}"
    assert reuse.pool != first.pool, "the entry of a queued replay was reused"
    bench.check()


@cocotb.test()
async def replay_after_release_gap_one(dut):
    """The flit right behind a REPLAY of s acknowledges s, and s + 8 takes the slot."""
    bench = await start(dut)
    bench.push(*[Flit(3, seq, 0) for seq in range(2)])
    await bench.drain()
    await bench.capture_all()
    first = bench.outcomes[0]
    bench.rpl_ready_rate = 0.0
    copy, ack, reuse = Flit(3, 0, 0), Flit(3, 1, 1), Flit(3, WINDOW, 1)
    bench.push(copy, ack, reuse)
    await bench.drain()
    assert (copy.outcome, ack.outcome, reuse.outcome) == ("replay", "replay", "admit")
    assert reuse.pool != first.pool, "the entry of a queued replay was reused"
    await bench.capture_all()
    bench.rpl_ready_rate = 1.0
    await bench.run(60)
    sent = [r for r in bench.replays if r[:2] == (3, 0)]
    assert sent == [(3, 0, bench.window.value[(3, 0)])], f"replays {bench.replays}"
    bench.check()


@cocotb.test()
async def ack_flit_hold_released_behind(dut):
    """An ACK flit names a DONE slot, and the flit 1 or 2 behind releases it at a full pool."""
    bench = await start(dut)
    rid = await fill_pool(bench, 0)
    for gap in (1, 2):
        owner = rid - gap
        await bench.capture_all([owner])

        # the ACK flit holds the entry until I3, so the release makes it an orphan
        hold = Flit(owner, 0, 0, opc=D.OP_ACK)
        fillers = [Flit(rid + 8 + index, 0, 0, opc=D.OP_ACK) for index in range(gap - 1)]
        release = Flit(owner, 1, 1, opc=D.OP_ACK)
        bench.push(hold, *fillers, release)
        await bench.drain()
        cycles = bench.i1_cycle[id(release)] - bench.i1_cycle[id(hold)]
        assert cycles == gap, f"gap {gap}: the release left I1 {cycles} cycles behind"
        assert bench.window.free_count() == 1

        # the entry freed at the I3 drop takes the next request
        request = Flit(rid + gap, 0, 0)
        bench.push(request)
        await bench.drain()
        assert request.outcome == "admit", \
            f"gap {gap}: request on the freed entry: {request.outcome}"
    bench.check()
