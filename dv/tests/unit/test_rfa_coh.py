import random
from collections import defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from tb.defs import D
from tb.flits import HGNT, HREQ, SNP, SNPRSP, parity

NUM_MB = 2

BENCH = dict(
    toplevel="rfa_coh",
    sources=["rtl/rfa.f"],
    parameters={"NUM_MB": NUM_MB},
    defines={},
    sva=True,
    timeout_s=300,
)

SK = dict(MISS=0, IDLE=1, CHAIN=2, PEND=3, GONE=4)
RESEND_BOUND = 16              # R of the interface specification
WB_TURN_WAIT = 64              # writeback wait that ends the snoop read-outs' priority
SNOOP_DEST = 1 << D.MB_W
LINE_MASK = (1 << 512) - 1


def line_data(index):
    return random.Random(index).getrandbits(512)


class CohBench:
    """Drives rfa_coh at the falling edge and samples it 1 ns later.

    The bench stands in for rfa_cache and rfa_tracker with the registered handshakes of
    the microarchitecture note, and for the home node with fixed latencies. The cache
    answers a snoop one cycle after it is presented, acknowledges a miss one cycle after
    it decided, and takes a fill or read-out one cycle after the request was presented.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.snoop_kinds = {}
        self.snp_out = []
        self.snp_credits = D.SNP_CREDITS
        self.hgnt_out = []
        self.hgnt_credits = D.HGNT_CREDITS
        self.due = defaultdict(list)
        self.hreq_credit_due = []
        self.hreq_credit_delay = 3      # None keeps the credits until release_hreq_credits
        self.hreq_credits_held = 0
        self.hreq_credit_script = []
        self.snprsp_credit_due = []
        self.answers = {}
        self.answer_beats = defaultdict(list)
        self.acquires = []
        self.writebacks = defaultdict(dict)
        self.wb_done = []
        self.grant_latency = 6
        self.hold_grants = False
        self.hold_wb_ack = False
        self.held_wb_acks = []
        self.misses = []
        self.miss_line = None
        self.prev_miss_line = None
        self.acked_last = False
        self.repeat_line = None
        self.alloc_next = None
        self.allocs = []
        self.yield_next = None
        self.yield_at_ack = None
        self.yield_taken = []
        self.snp_result = None
        self.fill_go = None
        self.fills = []
        self.rdo_go = False
        self.rdo_taken = []
        self.readout_requests = []
        self.home_errors = []
        self.snoop_at_take = []
        self.rdo_again = []
        self.last_rdo_take = -10
        self.hold_readouts = False
        self.retry_tags = set()
        self.retry_credited = False
        self.credit_delay = 2
        self.credit_driven = {}
        self.resends = []
        self.retry_rate = 0.0
        self.random = random.Random(1)

    # LOW-LEVEL DRIVE
    def set(self, name, value):
        getattr(self.dut, name).value = value

    def get(self, name):
        return int(getattr(self.dut, name).value)

    async def start(self):
        for name in ("cfg_miss_timeout", "m_hreq_credit", "s_hgnt_valid", "s_hgnt_flit", "s_hgnt_par",
                     "s_snp_valid", "s_snp_flit", "s_snp_par", "m_snprsp_credit", "tr_miss_line",
                     "ca_mb_alloc", "ca_mb_set", "ca_mb_way", "ca_mb_line", "ca_vic_valid",
                     "ca_vic_line", "ca_fill_ready", "ca_rdo_ready", "ca_rdo_data_valid",
                     "ca_rdo_dest", "ca_rdo_data", "ca_rdo_poison", "ca_rdo_dirty", "ca_snp_kind",
                     "ca_snp_set", "ca_snp_way", "ca_yld_valid", "ca_yld_set", "ca_yld_way",
                     "ca_yld_line", "tr_hold_done_valid", "tr_hold_done_set", "tr_hold_done_way"):
            self.set(name, 0)
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start(start_high=False))
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            self.cycle += 1
            self.drive()
            await Timer(1, unit="ns")
            self.sample()
            await FallingEdge(self.dut.clk)

    def at(self, delay, action):
        self.due[self.cycle + delay].append(action)

    # DRIVE
    def drive(self):
        for action in self.due.pop(self.cycle, []):
            action()

        snp_valid = bool(self.snp_out) and self.snp_credits > 0
        self.set("s_snp_valid", int(snp_valid))
        if snp_valid:
            flit = self.snp_out.pop(0)
            self.snp_credits -= 1
            self.set("s_snp_flit", flit)
            self.set("s_snp_par", parity(flit, D.SNP_PAR_W))

        hgnt_valid = bool(self.hgnt_out) and self.hgnt_credits > 0
        self.set("s_hgnt_valid", int(hgnt_valid))
        if hgnt_valid:
            flit = self.hgnt_out.pop(0)
            self.hgnt_credits -= 1
            self.set("s_hgnt_flit", flit)
            self.set("s_hgnt_par", parity(flit, D.HGNT_PAR_W))
            fields = HGNT.unpack(flit)
            if fields["type"] == D.HGNT_CREDIT:
                self.credit_driven[fields["tag"]] = self.cycle

        scripted = self.hreq_credit_script.pop(0) if self.hreq_credit_script else False
        if scripted:
            assert self.hreq_credits_held > 0, "the script returns an m_hreq credit not held"
            self.hreq_credits_held -= 1
        self.set("m_hreq_credit", int(scripted or self.pop_credit(self.hreq_credit_due)))
        self.set("m_snprsp_credit", int(self.pop_credit(self.snprsp_credit_due)))

        # Snoop result of the cycle before
        kind, index = SK["MISS"], 0
        if self.snp_result is not None:
            kind, index = self.snoop_kinds.get(self.snp_result, (SK["MISS"], 0))
        self.set("ca_snp_kind", kind)
        self.set("ca_snp_set", index >> 2)
        self.set("ca_snp_way", index & 3)

        # Miss presented by the tracker, registered acknowledge of the cycle before
        self.prev_miss_line = self.miss_line
        if self.repeat_line is not None:
            self.miss_line = self.repeat_line
            self.repeat_line = None
        else:
            self.miss_line = self.misses[0]["line"] if self.misses else None
        self.set("tr_miss_line", self.miss_line if self.miss_line is not None else 0)
        alloc = self.alloc_next
        self.alloc_next = None
        self.set("ca_mb_alloc", int(alloc is not None))
        if alloc is not None:
            self.set("ca_mb_line", alloc["line"])
            self.set("ca_mb_set", alloc["index"] >> 2)
            self.set("ca_mb_way", alloc["index"] & 3)
            self.set("ca_vic_valid", int(alloc["victim"] is not None))
            self.set("ca_vic_line", alloc["victim"] or 0)
            self.allocs.append((self.cycle, alloc))

        # Yield register of the cache, raised in the cycle of an acknowledge when asked
        ack_now = (self.miss_line is not None and self.miss_line == self.prev_miss_line
                   and bool(self.misses) and self.misses[0]["line"] == self.miss_line
                   and bool(self.get("co_mb_ok")) and not self.acked_last)
        if ack_now and self.yield_at_ack is not None:
            self.yield_next = self.yield_at_ack
            self.yield_at_ack = None
        self.set("ca_yld_valid", int(self.yield_next is not None))
        if self.yield_next is not None:
            self.set("ca_yld_line", self.yield_next["line"])
            self.set("ca_yld_set", self.yield_next["index"] >> 2)
            self.set("ca_yld_way", self.yield_next["index"] & 3)

        # Fill and read-out taken one cycle after the choice
        fill_ready = 0
        if self.fill_go is not None and self.get("co_fill_valid"):
            fill_ready = int(self.fill_go == self.fill_key())
        self.set("ca_fill_ready", fill_ready)
        self.set("ca_rdo_ready", int(self.rdo_go and bool(self.get("co_rdo_valid"))
                                     and not self.hold_readouts))

    def pop_credit(self, queue):
        if queue and queue[0] <= self.cycle:
            queue.pop(0)
            return True
        return False

    def fill_key(self):
        return (self.get("co_fill_set") << 2 | self.get("co_fill_way"), self.get("co_fill_beat"))

    # SAMPLE
    def sample(self):
        get = self.get
        if get("s_snp_credit"):
            self.snp_credits += 1
        if get("s_hgnt_credit"):
            self.hgnt_credits += 1
        if get("co_home_err"):
            self.home_errors.append(self.cycle)

        # Snoop match, answered in the next cycle
        self.snp_result = get("co_snp_line") if get("co_snp_valid") else None
        if (get("co_snp_valid") and get("co_yld_ready") and self.yield_next is not None
                and get("co_snp_line") == self.yield_next["line"]):
            self.snoop_at_take.append(self.cycle)

        # Miss acknowledge: an unchanged miss, room, and no acknowledge in the cycle before
        # The tracker shows the next miss from the next cycle on, or the acknowledged one
        # once more when it has none, which the cache ignores.
        acked = False
        if (self.miss_line is not None and self.miss_line == self.prev_miss_line
                and self.misses and self.misses[0]["line"] == self.miss_line
                and get("co_mb_ok") and not self.acked_last):
            self.alloc_next = self.misses.pop(0)
            acked = True
            if not self.misses:
                self.repeat_line = self.miss_line
        self.acked_last = acked

        # Yield take. A snoop match on the yield's way in another cycle withdraws the yield.
        if self.yield_next is not None and get("co_yld_ready"):
            self.yield_taken.append((self.cycle, self.yield_next))
            self.yield_next = None
        elif (self.yield_next is not None and get("co_snp_valid")
                and get("co_snp_line") == self.yield_next["line"]):
            self.yield_next = None

        # Fills and read-outs
        taken = bool(get("ca_fill_ready"))
        key = self.fill_key()
        if taken:
            self.fills.append((self.cycle, key, get("co_fill_data")))
        if get("co_fill_valid") and not taken:
            self.fill_go = key
        elif taken and key[1] == 0:
            self.fill_go = (key[0], 1)
        else:
            self.fill_go = None

        rdo_taken = (bool(get("ca_rdo_ready")) and bool(get("co_rdo_valid"))
                     and not self.hold_readouts)
        if get("co_rdo_valid") and self.cycle == self.last_rdo_take + 1:
            self.rdo_again.append(self.cycle)
        if rdo_taken:
            self.last_rdo_take = self.cycle
            index = get("co_rdo_set") << 2 | get("co_rdo_way")
            dest = get("co_rdo_dest")
            self.rdo_taken.append((self.cycle, index, dest))
            self.at(4, lambda d=dest, i=index: self.return_line(d, i))
        self.rdo_go = bool(get("co_rdo_valid")) and not rdo_taken

        if get("co_hold_valid"):
            index = get("co_hold_set") << 2 | get("co_hold_way")
            self.at(2, lambda i=index: self.hold_done(i))

        if get("m_hreq_valid"):
            self.on_hreq(HREQ.unpack(get("m_hreq_flit")))
        if get("m_snprsp_valid"):
            self.on_snprsp(SNPRSP.unpack(get("m_snprsp_flit")))

    # CACHE AND TRACKER ACTIONS
    def return_line(self, dest, index):
        self.set("ca_rdo_data_valid", 1)
        self.set("ca_rdo_dest", dest)
        self.set("ca_rdo_data", line_data(index))
        self.set("ca_rdo_poison", 0)
        self.set("ca_rdo_dirty", 1)
        self.at(1, lambda: self.set("ca_rdo_data_valid", 0))

    def hold_done(self, index):
        self.set("tr_hold_done_valid", 1)
        self.set("tr_hold_done_set", index >> 2)
        self.set("tr_hold_done_way", index & 3)
        self.at(1, lambda: self.set("tr_hold_done_valid", 0))

    # HOME NODE
    def on_hreq(self, fields):
        if self.hreq_credit_delay is None:
            self.hreq_credits_held += 1
        else:
            self.hreq_credit_due.append(self.cycle + self.hreq_credit_delay)
        if fields["type"] == D.HREQ_ACQUIRE:
            tag = fields["tag"]
            self.acquires.append((self.cycle, tag, fields["line"]))
            if fields["credit"]:
                self.resends.append((self.cycle, tag, self.cycle - self.credit_driven.pop(tag)))
            retry = tag in self.retry_tags or (self.retry_rate
                                               and self.random.random() < self.retry_rate)
            if retry and not fields["credit"]:
                self.at(self.grant_latency, lambda t=tag: self.send_retry(t, credit=True))
            elif self.retry_credited and fields["credit"]:
                self.at(self.grant_latency, lambda t=tag: self.send_retry(t, credit=False))
            elif not self.hold_grants:
                self.at(self.grant_latency, lambda t=tag: self.send_grant(t))
        else:
            wb = self.writebacks[(fields["tag"], fields["line"])]
            wb[fields["beat"]] = fields["data"]
            if fields["beat"] == 1:
                self.wb_done.append((self.cycle, fields["tag"], fields["line"],
                                     wb[0] | (wb[1] << 256)))
                if self.hold_wb_ack:
                    self.held_wb_acks.append(fields["tag"])
                else:
                    self.at(4, lambda t=fields["tag"]: self.send_wb_ack(t))

    def send_grant(self, tag):
        for beat in (0, 1):
            self.hgnt_out.append(HGNT.pack(type=D.HGNT_GRANT, tag=tag, beat=beat,
                                           data=random.getrandbits(256), poison=0))

    def send_retry(self, tag, credit):
        self.hgnt_out.append(HGNT.pack(type=D.HGNT_RETRY, tag=tag))
        if credit:
            self.at(self.credit_delay,
                    lambda: self.hgnt_out.append(HGNT.pack(type=D.HGNT_CREDIT, tag=tag)))

    def send_wb_ack(self, tag):
        self.hgnt_out.append(HGNT.pack(type=D.HGNT_WB_ACK, tag=tag))

    def release_grants(self):
        self.hold_grants = False
        for _, tag, _ in self.acquires:
            self.send_grant(tag)

    def release_wb_acks(self):
        for tag in self.held_wb_acks:
            self.send_wb_ack(tag)
        self.held_wb_acks = []
        self.hold_wb_ack = False

    def release_hreq_credits(self, offsets):
        """Return held m_hreq credits, one in each of the given cycles counted from the next
        drive, while the credits of later flits are held too."""
        self.hreq_credit_script = [step in offsets for step in range(max(offsets) + 1)]

    def return_hreq_credits(self):
        self.hreq_credit_due += [self.cycle + 1 + k for k in range(self.hreq_credits_held)]
        self.hreq_credits_held = 0
        self.hreq_credit_delay = 1

    def on_snprsp(self, fields):
        self.snprsp_credit_due.append(self.cycle + 2)
        sid = fields["id"]
        if fields["data_flag"]:
            self.answer_beats[sid].append(fields["data"])
            if fields["beat"] == 1:
                beats = self.answer_beats.pop(sid)
                self.answers[sid] = beats[0] | (beats[1] << 256)
        else:
            self.answers[sid] = None

    # TEST-SIDE HELPERS
    def snoop(self, sid, line, kind=D.SNP_CLEAN_INV):
        self.snp_out.append(SNP.pack(type=kind, id=sid, line=line))

    def miss(self, line, index, victim=None):
        self.misses.append(dict(line=line, index=index, victim=victim))

    def raise_yield(self, line, index):
        self.yield_next = dict(line=line, index=index)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def until(self, condition, limit=400):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError("condition not reached")


async def new_bench(dut):
    bench = CohBench(dut)
    await bench.start()
    await bench.cycles(2)
    return bench


@cocotb.test()
async def snoop_results_back_to_back(dut):
    """Two snoops presented in consecutive cycles each take their own registered result."""
    bench = await new_bench(dut)
    miss_line, idle_line, idle_index = 0x1234_5601, 0x2345_6702, (2 << 2) | 1
    bench.snoop_kinds[idle_line] = (SK["IDLE"], idle_index)
    bench.snoop(1, miss_line)
    bench.snoop(2, idle_line)
    await bench.until(lambda: 1 in bench.answers and 2 in bench.answers)
    assert bench.answers[1] is None, "the missing snoop was answered with data"
    assert bench.answers[2] == line_data(idle_index), "the idle snoop got the wrong line"
    snoop_readouts = [r for r in bench.rdo_taken if r[2] & SNOOP_DEST]
    assert [r[1] for r in snoop_readouts] == [idle_index]
    assert not bench.home_errors


@cocotb.test()
async def snoop_stream_results(dut):
    """A run of snoops with mixed results keeps every answer with its own snoop."""
    bench = await new_bench(dut)
    rng = random.Random(7)
    expected = {}
    for sid in range(24):
        line = (sid << 8) | rng.randrange(64)
        if rng.random() < 0.5:
            index = ((line & 63) << 2) | rng.randrange(4)
            bench.snoop_kinds[line] = (SK["IDLE"], index)
            expected[sid] = line_data(index)
        else:
            expected[sid] = None
        bench.snoop(sid, line)
    await bench.until(lambda: len(bench.answers) == len(expected), limit=2000)
    assert bench.answers == expected
    assert not bench.home_errors


@cocotb.test()
async def snoop_in_yield_take_cycle(dut):
    """A snoop of the yield's line matched in the cycle of the take is answered from the
    yield's writeback slot, with no read-out of its own."""
    bench = await new_bench(dut)
    bench.hold_wb_ack = True
    met = 0
    for delay in range(6):
        line, index = 0x7700 + delay, (5 << 2) | (delay & 3)
        bench.snoop_kinds[line] = (SK["CHAIN"], index)
        takes, readouts = len(bench.snoop_at_take), len(bench.rdo_taken)
        bench.snoop(delay, line)
        await bench.cycles(delay)
        bench.raise_yield(line, index)
        await bench.until(lambda: delay in bench.answers)
        if len(bench.snoop_at_take) > takes:
            met += 1
            assert bench.answers[delay] == line_data(index), f"snoop {delay} got other data"
            assert not [r for r in bench.rdo_taken[readouts:] if r[2] & SNOOP_DEST], \
                f"snoop {delay} asked for a read-out of its own"
        bench.release_wb_acks()
        bench.hold_wb_ack = True
        bench.yield_next = None
        await bench.cycles(40)
    assert met, "no snoop was matched in the cycle of a yield take"
    assert not bench.home_errors


@cocotb.test()
async def yield_and_acknowledge_share_last_buffer(dut):
    """A yield raised while an acknowledge is in flight waits for a buffer of its own."""
    bench = await new_bench(dut)
    bench.hold_grants = True
    bench.hold_wb_ack = True
    # Buffer 0 holds an acquire whose victim writeback stays unacknowledged.
    bench.miss(0xA000, (1 << 2) | 0, victim=0xA100)
    await bench.until(lambda: len(bench.wb_done) == 1)
    # Buffer 1 is the last one. The yield rises in the cycle of the acknowledge.
    bench.yield_at_ack = dict(line=0xC000, index=(3 << 2) | 0)
    bench.miss(0xB000, (2 << 2) | 0, victim=0xB100)
    await bench.until(lambda: len(bench.acquires) == 2)
    await bench.cycles(40)
    taken_slots = [a for a in bench.acquires]
    assert len(taken_slots) == 2
    assert len({tag for _, tag, _ in taken_slots}) == 2
    assert not bench.yield_taken, "the yield took a writeback slot that was in use"
    bench.release_wb_acks()
    bench.release_grants()
    await bench.until(lambda: bench.yield_taken)
    await bench.until(lambda: len(bench.wb_done) == 3)
    lines = sorted(line for _, _, line, _ in bench.wb_done)
    assert lines == [0xA100, 0xB100, 0xC000]
    for _, _, line, data in bench.wb_done:
        index = {0xA100: 4, 0xB100: 8, 0xC000: 12}[line]
        assert data == line_data(index), f"writeback of {line:#x} carries other data"
    assert not bench.home_errors


@cocotb.test()
async def miss_of_victim_line_waits_for_writeback(dut):
    """A miss on the line whose writeback starts in the same cycle waits for WB_ACK."""
    bench = await new_bench(dut)
    bench.hold_wb_ack = True
    # The tracker presents the victim's line from the cycle the allocation is seen.
    bench.miss(0xD000, (4 << 2) | 2, victim=0xE000)
    bench.miss(0xE000, (4 << 2) | 3)
    await bench.until(lambda: len(bench.wb_done) == 1)
    await bench.cycles(20)
    acquired = [line for _, _, line in bench.acquires]
    assert acquired == [0xD000], "the victim's line was acquired during its writeback"
    bench.release_wb_acks()
    await bench.until(lambda: len(bench.acquires) == 2, limit=100)
    assert bench.acquires[1][2] == 0xE000
    assert not bench.home_errors


@cocotb.test()
async def readout_not_requested_twice(dut):
    """A read-out request leaves the register in the cycle after the cache took it."""
    bench = await new_bench(dut)
    for sid in range(8):
        line = 0x3000 + sid
        bench.snoop_kinds[line] = (SK["IDLE"], (sid << 2) | (sid & 3))
        bench.snoop(sid, line)
    await bench.until(lambda: len(bench.answers) == 8, limit=1000)
    assert len([r for r in bench.rdo_taken if r[2] & SNOOP_DEST]) == 8
    assert not bench.rdo_again, f"read-out presented again in {bench.rdo_again}"


@cocotb.test()
async def credit_grant_passes_stalled_grant(dut):
    """A CREDIT_GRANT behind a GRANT whose victim is not yet read out is taken at once, and
    its resend leaves within R."""
    bench = await new_bench(dut)
    bench.hold_readouts = True
    bench.retry_tags = {1}
    bench.miss(0xA100, (6 << 2) | 1, victim=0xB100)
    bench.miss(0xA200, (7 << 2) | 2)
    await bench.until(lambda: bench.resends, limit=200)
    _, tag, wait = bench.resends[0]
    assert tag == 1 and wait <= RESEND_BOUND, f"resend of buffer {tag} took {wait} cycles"
    assert not bench.fills, "the stalled GRANT filled before its victim was read out"
    bench.hold_readouts = False
    await bench.until(lambda: len(bench.fills) == 4, limit=200)
    assert not bench.home_errors


@cocotb.test()
async def retry_behind_queued_grant_dropped(dut):
    """A RETRY that arrives while a GRANT beat of its buffer waits in the beat queue is
    dropped as unexpected, and the GRANT fills once the victim is read out."""
    bench = await new_bench(dut)
    bench.hold_readouts = True
    bench.miss(0xC100, (8 << 2) | 0, victim=0xC900)
    await bench.until(lambda: bench.acquires, limit=100)
    await bench.cycles(bench.grant_latency + 4)
    bench.hgnt_out.append(HGNT.pack(type=D.HGNT_RETRY, tag=bench.acquires[0][1]))
    await bench.until(lambda: bench.home_errors, limit=50)
    bench.hold_readouts = False
    await bench.until(lambda: len(bench.fills) == 2, limit=200)
    await bench.cycles(20)
    assert len(bench.acquires) == 1, "the buffer sent another acquire"
    assert len(bench.home_errors) == 1


@cocotb.test()
async def retry_of_credited_acquire_dropped(dut):
    """A RETRY of a credited ACQUIRE_UNIQUE is dropped as unexpected, and the buffer sends
    no second resend."""
    bench = await new_bench(dut)
    bench.retry_tags = {0}
    bench.retry_credited = True
    bench.miss(0xD100, (9 << 2) | 3)
    await bench.until(lambda: bench.resends, limit=200)
    await bench.until(lambda: bench.home_errors, limit=50)
    await bench.cycles(40)
    assert len(bench.resends) == 1 and len(bench.acquires) == 2
    assert not bench.fills


@cocotb.test()
async def writeback_readouts_in_request_order(dut):
    """Two writeback slots wait for the read-out register. Buffer 1 asks for its victim's
    read-out first and buffer 0 later, and the victims are read out in that order."""
    bench = await new_bench(dut)
    bench.hold_grants = True
    bench.hold_readouts = True
    snoop_line, snoop_index = 0x5500, (13 << 2) | 3
    bench.snoop_kinds[snoop_line] = (SK["IDLE"], snoop_index)
    bench.snoop(1, snoop_line)
    await bench.until(lambda: bench.get("co_rdo_valid") and bench.get("co_rdo_dest") & SNOOP_DEST)

    # Buffer 0 waits for its grant, so the first victim goes to buffer 1.
    bench.miss(0xA200, (12 << 2) | 0)
    await bench.until(lambda: len(bench.acquires) == 1)
    first_index, second_index = (10 << 2) | 1, (11 << 2) | 2
    bench.miss(0xB200, first_index, victim=0xB900)
    await bench.until(lambda: len(bench.acquires) == 2)
    assert [tag for _, tag, _ in bench.acquires] == [0, 1]
    first_ask = bench.allocs[-1][0]

    # Buffer 0 fills and takes the second victim while the first still waits.
    bench.release_grants()
    await bench.until(lambda: len(bench.fills) == 2)
    bench.miss(0xC200, second_index, victim=0xC900)
    await bench.until(lambda: len(bench.acquires) == 3)
    assert bench.acquires[2][1] == 0
    second_ask = bench.allocs[-1][0]
    await bench.cycles(4)

    bench.hold_readouts = False
    await bench.until(lambda: len(bench.rdo_taken) == 3, limit=100)
    victims = [index for _, index, dest in bench.rdo_taken if not dest & SNOOP_DEST]
    assert victims == [first_index, second_index], (
        f"the victim of buffer 0, asked in cycle {second_ask}, was read out before the one of"
        f" buffer 1, asked in cycle {first_ask}")
    await bench.until(lambda: len(bench.fills) == 6 and 1 in bench.answers, limit=300)
    assert bench.answers[1] == line_data(snoop_index)
    assert not bench.home_errors


@cocotb.test()
async def writeback_turn_after_snoop_readouts(dut):
    """A victim read-out that has waited 64 cycles behind a snoop read-out in the register
    is loaded next, ahead of the three snoop slots that still ask."""
    bench = await new_bench(dut)
    bench.hold_readouts = True
    for sid in range(4):
        line = 0x6600 + sid
        bench.snoop_kinds[line] = (SK["IDLE"], ((20 + sid) << 2) | sid)
        bench.snoop(sid, line)
    await bench.until(lambda: bench.get("co_rdo_valid") and bench.get("co_rdo_dest") & SNOOP_DEST)

    victim_index = (30 << 2) | 1
    bench.miss(0xF300, victim_index, victim=0xF900)
    await bench.until(lambda: bench.allocs)
    await bench.cycles(WB_TURN_WAIT + 8)
    assert not bench.answers, "a snoop was answered while read-outs were held"
    bench.hold_readouts = False
    await bench.until(lambda: len(bench.rdo_taken) == 2, limit=100)
    kinds = ["snoop" if dest & SNOOP_DEST else f"writeback {index:#x}"
             for _, index, dest in bench.rdo_taken]
    assert kinds == ["snoop", f"writeback {victim_index:#x}"], (
        f"read-outs after the writeback wait were {kinds}")
    await bench.until(lambda: len(bench.answers) == 4 and len(bench.fills) == 2, limit=600)
    assert not bench.home_errors


class TurnWatch:
    """Counts the writeback starts that pass each first acquire at the head of its queue.

    A first acquire seen at the head stays there until a first acquire commits, also while
    resends go ahead of it.
    """

    def __init__(self, bench):
        self.wb = bench.dut.u_wb
        self.waiting = False
        self.passes = 0
        self.wait = 0
        self.resends = 0
        self.heads = []             # (commit cycle, starts passed, cycles waited, resends)
        cocotb.start_soon(self.run(bench))

    async def run(self, bench):
        while True:
            await FallingEdge(bench.dut.clk)
            await Timer(2, unit="ns")
            if not int(bench.dut.rst_n.value):
                continue
            get = lambda name: int(getattr(self.wb, name).value)
            first = get("acq_valid") and not get("acq_credit_flag")
            commit = get("acq_commit")
            if first or self.waiting:
                self.passes += get("wb_start") or get("direct_start")
                self.resends += commit and get("acq_credit_flag")
                self.waiting = True
            if commit and first:
                self.heads.append((bench.cycle, self.passes, self.wait, self.resends))
                self.waiting, self.passes, self.wait, self.resends = False, 0, 0, 0
            elif self.waiting:
                self.wait += 1

    def most_passed(self):
        return max(self.heads, key=lambda head: head[1])


async def turn_traffic(bench, rng, cycles, base):
    """Misses with victims, yields, snoops of writeback lines and home RETRYs, at a rate
    that keeps both miss buffers and writeback slots busy. The home returns m_hreq credits
    in the cycle after the flit for most of the run and later in some spells."""
    for step in range(cycles):
        number = base + step
        if rng.random() < 0.05:
            bench.hold_readouts = not bench.hold_readouts
        if rng.random() < 0.02:
            bench.hreq_credit_delay = rng.choice((1, 1, 1, 1, 2, 3, 6, 12))
        if len(bench.misses) < 2 and rng.random() < 0.5:
            victim = 0x40000 + number if rng.random() < 0.9 else None
            bench.miss(0x10000 + number, number & 0x7F, victim=victim)
        if bench.yield_next is None and rng.random() < 0.1:
            bench.raise_yield(0x80000 + number, 0x80 | (number & 0x7F))
        victims = [alloc["victim"] for cycle, alloc in bench.allocs[-4:]
                   if alloc["victim"] is not None and cycle < bench.cycle - 2]
        if victims and len(bench.snp_out) < 2 and rng.random() < 0.2:
            bench.snoop(number & 0x3F, rng.choice(victims))
        await bench.cycles(1)


@cocotb.test()
async def first_acquire_passed_once(dut):
    """Random traffic around the first acquires: writebacks from the RAM and direct, snoop
    reads of the RAM and resends. Every first acquire is passed by at most one writeback
    start, and the checker bounds its wait at the head while credits come back on time."""
    bench = await new_bench(dut)
    bench.hreq_credit_delay = 1
    bench.retry_rate = 0.2
    watch = TurnWatch(bench)
    for seed in range(20):
        await turn_traffic(bench, random.Random(seed), 1500, seed << 12)
    await bench.cycles(200)
    cycle, passes, wait, resends = watch.most_passed()
    assert passes <= 1, (
        f"the first acquire sent in cycle {cycle} was passed by {passes} writeback starts"
        f" in {wait} cycles at the head, with {resends} resends")
    assert len(watch.heads) > 500, f"only {len(watch.heads)} first acquires were sent"
    assert not bench.home_errors


@cocotb.test()
async def first_acquire_between_writeback_starts(dut):
    """Two first acquires and two READY writebacks wait for m_hreq credits, which the home
    then returns one by one. The first acquire leaves, a writeback is owed and starts, and
    the second acquire must leave before the other writeback starts, also when the credits
    come back only while the beats of the owed writeback hold the channel."""
    bench = await new_bench(dut)
    watch = TurnWatch(bench)

    # Four acquires without victims take every m_hreq credit, and the home keeps them.
    bench.hreq_credit_delay = None
    for number in range(4):
        bench.miss(0x2100 + number, (40 + number) << 2)
        await bench.until(lambda: len(bench.fills) == 2 * (number + 1))
    await bench.cycles(10)

    # Both buffers take a victim, and the victims are written into the RAM.
    first_line, second_line = 0x2200, 0x2300
    bench.miss(first_line, 50 << 2, victim=0x2A00)
    bench.miss(second_line, 51 << 2, victim=0x2B00)
    await bench.until(lambda: len(bench.allocs) == 6)
    await bench.cycles(30)
    assert len(bench.acquires) == 4 and not bench.wb_done

    # One credit for the first acquire, two for the owed writeback start, none in the two
    # cycles after it, then two while its beats keep the second acquire off the channel.
    bench.release_hreq_credits([0, 1, 2, 5, 6])
    await bench.cycles(20)
    bench.return_hreq_credits()
    await bench.until(lambda: len(bench.acquires) == 6 and len(bench.wb_done) == 2, limit=200)
    order = []
    for cycle, _, line in bench.acquires[4:]:
        order.append((cycle, f"acquire {line:#x}"))
    for cycle, _, line, _ in bench.wb_done:
        order.append((cycle - 1, f"writeback {line:#x}"))
    order = [name for _, name in sorted(order)]
    assert order == [f"acquire {first_line:#x}", "writeback 0x2a00", f"acquire {second_line:#x}",
                     "writeback 0x2b00"], f"m_hreq order was {order}"
    _, passes, wait, _ = watch.most_passed()
    assert passes <= 1, f"a first acquire was passed by {passes} writeback starts in {wait} cycles"
    assert not bench.home_errors
