import cocotb

from tb import spec
from tb.defs import D
from tb.flits import REQ
from tb.links import TestFailure
from tb.scenarios import line_addr, make_env, fill_counter

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_credit_sync"
OPTIONS = BENCH["parameters"]

COUNT_MASK = (1 << D.CNT_W) - 1
BAD_OPCODE = 20


def require(condition, message):
    if not condition:
        raise TestFailure(message)


def signed_count(value):
    value &= COUNT_MASK
    return value - (1 << D.CNT_W) if value >> (D.CNT_W - 1) else value


class SyncCorruption:
    """s_req fabric that drops credited flits on request and flips two bits of the next
    SYNC. Both bits sit in the first parity slice, so the flit still has good parity."""

    def __init__(self):
        self.dropping = False
        self.pick_bits = None
        self.dropped = 0
        self.sent_count = None
        self.seen_count = None
        self.flit = None

    def apply(self, flit, par, width, parity_width, is_sync=False):
        if not is_sync:
            if self.dropping:
                self.dropped += 1
                return None
            return flit, par
        if self.pick_bits is None:
            return flit, par
        count = flit >> D.REQ_SEQ_LSB & COUNT_MASK
        bits = self.pick_bits(count)
        require(len(bits) == 2 and all(bit < 32 for bit in bits),
                f"corruption {bits} is not two bits of the first slice")
        for bit in bits:
            flit ^= 1 << bit
        self.pick_bits = None
        self.dropping = False
        self.sent_count = count
        self.seen_count = flit >> D.REQ_SEQ_LSB & COUNT_MASK
        self.flit = flit
        return flit, par


def count_bits(count, value, limit):
    """Two count bits that hold value, lowest first, whose weights add up to at most limit."""
    bits = [b for b in range(D.CNT_W) if (count >> b & 1) == value]
    for first in range(len(bits)):
        for second in range(first + 1, len(bits)):
            if (1 << bits[first]) + (1 << bits[second]) <= limit:
                return [D.REQ_SEQ_LSB + bits[first], D.REQ_SEQ_LSB + bits[second]]
    raise TestFailure(f"SYNC count {count:#x} has no two bits to flip")


def ahead_bits(count):
    # Any step below 128 reads as ahead. How many flits the unit takes before the mesh runs
    # dry depends on its queues, so the count is not fixed.
    return count_bits(count, 0, 127)


def behind_bits(count):
    # High weights first, so the count lands well behind the flits received.
    bits = [b for b in range(D.CNT_W) if count >> b & 1]
    require(len(bits) >= 2 and (1 << bits[-1]) + (1 << bits[-2]) > 2 * D.REQ_CREDITS,
            f"SYNC count {count:#x} is too small to go behind")
    return [D.REQ_SEQ_LSB + bits[-1], D.REQ_SEQ_LSB + bits[-2]]


def as_request_bits(count):
    # SYNC (10001b) with opcode bits 0 and 4 flipped reads as ADD.
    return [D.REQ_OPC_LSB, D.REQ_OPC_LSB + 4]


async def setup(dut, seed):
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS)
    fault = SyncCorruption()
    env.s_req.faults = fault
    return env, fault


async def warm_up(env, rid, addr, count):
    """Enough traffic that the SYNC count has high bits set."""
    env.counter(addr)
    fill_counter([env.requester(rid, timeout=3000)], count, addr, seed=rid)
    await env.drain()


async def wait_for_corruption(env, fault, what):
    await env.run(until=lambda: fault.flit is not None, max_cycles=4000, what=what)


async def finish_with_all_credits(env, fault):
    await env.finish()
    await env.run(cycles=20)
    require(env.s_req.credits == D.REQ_CREDITS,
            f"the mesh holds {env.s_req.credits} s_req credits after the drain, "
            f"expected all {D.REQ_CREDITS}")
    env.log.info(f"SYNC count {fault.sent_count} seen as {fault.seen_count}, "
                 f"{fault.dropped} flits dropped, {env.s_req.sync_sent} SYNC flits sent")


async def lost_window(dut, seed, pick_bits, what):
    """Drop every credited flit until the mesh runs dry and sends a SYNC, then corrupt it."""
    env, fault = await setup(dut, seed)
    addr = line_addr(3, 2)
    await warm_up(env, 1, addr, 40)
    fault.dropping = True
    fault.pick_bits = pick_bits
    fill_counter([env.requester(2, timeout=3000)], 24, addr, seed=seed)
    await wait_for_corruption(env, fault, what)
    require(fault.dropped >= D.REQ_CREDITS,
            f"only {fault.dropped} flits dropped before the SYNC")
    await finish_with_all_credits(env, fault)
    return env, fault


async def full_buffer(dut, seed, pick_bits, what):
    """Hold m_rsp credits so the input buffer fills with PROTOCOL_ERROR requests behind a
    stalled immediate response, then corrupt the SYNC the dry mesh sends."""
    env, fault = await setup(dut, seed)
    addr = line_addr(4, 5)
    await warm_up(env, 1, addr, 40)
    env.m_rsp.withhold_rate = 1.0
    env.m_rsp.max_hold = 10 ** 9
    fault.pick_bits = pick_bits
    raw = env.raw(6)
    for _ in range(40):
        raw.send(0, 0, BAD_OPCODE, D.SIZE_64, addr, expect_error=True)
    await wait_for_corruption(env, fault, what)
    require(fault.dropped == 0, f"{fault.dropped} flits dropped")
    await env.run(cycles=40)
    env.m_rsp.withhold_rate = 0.0
    await env.run(until=lambda: not raw.send_queue, max_cycles=8000, what="error requests")
    await finish_with_all_credits(env, fault)
    return env, fault


@cocotb.test()
async def test_sync_ahead_after_losses(dut):
    """A SYNC count pushed ahead by two flips returns only the eight lost credits."""
    env, fault = await lost_window(dut, 71, ahead_bits, "corrupted SYNC ahead")
    gap = signed_count(fault.seen_count - fault.sent_count)
    require(gap > 0, f"the corruption moved the count by {gap}, not ahead")


@cocotb.test()
async def test_sync_behind_after_losses(dut):
    """A SYNC count pulled behind R withholds credits, and the next SYNC pays them back."""
    env, fault = await lost_window(dut, 72, behind_bits, "corrupted SYNC behind")
    gap = signed_count(fault.seen_count - (fault.sent_count - D.REQ_CREDITS))
    require(gap < 0, f"the corrupted count is {gap} from R, not behind")
    require(env.s_req.sync_sent >= 2, "no second SYNC paid back the withheld credits")


@cocotb.test()
async def test_sync_ahead_full_buffer(dut):
    """A SYNC count pushed ahead while the buffer holds all eight flits returns nothing."""
    await full_buffer(dut, 73, ahead_bits, "corrupted SYNC ahead, buffer full")


@cocotb.test()
async def test_sync_behind_full_buffer(dut):
    """A SYNC count pulled behind while the buffer is full withholds credits of freed
    buffers until the next SYNC."""
    await full_buffer(dut, 74, behind_bits, "corrupted SYNC behind, buffer full")


@cocotb.test()
async def test_sync_read_as_request_full_buffer(dut):
    """A SYNC misread as an ADD while every credit is owed is dropped as an overfill and
    counted in REQ_PAR_DROPS, and no response goes to requester 0."""
    env, fault = await full_buffer(dut, 75, as_request_bits, "SYNC read as ADD")
    opcode = fault.flit >> D.REQ_OPC_LSB & ((1 << D.OPC_W) - 1)
    require(opcode == D.OP_ADD, f"the corrupted SYNC reads as opcode {opcode}, not ADD")
    drops = await env.read_reg("REQ_PAR_DROPS")
    require(drops == 1, f"REQ_PAR_DROPS {drops}, expected 1 for the overfill")


# SYNC BEHIND AS THE LAST CREDIT LEAVES

RACE_RID = 1
RACE_LOST = D.REQ_CREDITS - 1
RACE_BEHIND = 32
RACE_IDLE = 30                                # cycles before the good SYNC


class ScriptedSends:
    """Takes over s_req from the requesters while a script of (kind, flit) steps runs,
    one step a cycle, and records every cycle in which s_req_credit is high."""

    def __init__(self, env, fault):
        self.env = env
        self.fault = fault
        self.script = []
        self.sent = {}                        # step name -> cycle driven
        self.credits = []
        own_drive = env.drive_requests
        sample = env.s_req.sample_credit

        def drive(cycle):
            if not self.script:
                own_drive(cycle)
                return
            name, kind, flit = self.script.pop(0)
            link = env.s_req
            if kind == "sync":
                link.drive_sync()
            elif kind in ("flit", "lost"):
                require(link.credits > 0, f"script step {name} in cycle {cycle} has no credit")
                self.fault.dropping = kind == "lost"
                link.drive(cycle, flit)
                self.fault.dropping = False
            else:
                link.drive(cycle, None)
            self.sent[name] = cycle
            if name != "idle":
                env.log.info("cycle %d: s_req %s, mesh holds %d credits", cycle, name,
                             link.credits)

        def seen_credit():
            if int(env.dut.s_req_credit.value):
                self.credits.append(env.cycle)
                if self.script:
                    env.log.info("cycle %d: s_req_credit high", env.cycle)
            sample()

        env.drive_requests = drive
        env.s_req.sample_credit = seen_credit

    async def play(self, steps):
        self.script = list(steps)
        await self.env.run(until=lambda: not self.script, max_cycles=len(steps) + 10,
                           what="scripted s_req steps")

    def credits_from(self, first, last=None):
        return [cycle for cycle in self.credits
                if cycle >= first and (last is None or cycle <= last)]


def ack_flit(requester):
    return REQ.pack(rid=requester.rid, seq=0, ack=requester.ack_abs % (1 << D.SEQ_W),
                    opc=D.OP_ACK)


@cocotb.test()
async def test_sync_behind_as_last_credit_leaves(dut):
    """Seven credited flits lost, an ACK with the last credit, and a SYNC 32 behind the
    flits sent, placed in the cycle the ACK leaves the input buffer. The SYNC must
    withhold nine credits, the ACK's first, and the next good SYNC must give the mesh its
    eight credits back."""
    env, fault = await setup(dut, 76)
    script = ScriptedSends(env, fault)
    addr = line_addr(5, 3)
    await warm_up(env, RACE_RID, addr, 40)
    requester = env.requesters[RACE_RID]
    await env.run(until=lambda: env.s_req.credits == D.REQ_CREDITS, max_cycles=200,
                  what="s_req credits back after the warm-up")
    await env.run(cycles=10)

    # ACK TO CREDIT TIMING
    await script.play([("probe", "flit", ack_flit(requester))])
    await env.run(cycles=20)
    probe = script.credits_from(script.sent["probe"])
    require(len(probe) == 1, f"one ACK gave credits in cycles {probe}")
    credit_gap = probe[0] - script.sent["probe"]
    require(credit_gap >= 2, f"the ACK's credit came {credit_gap} cycles after it, too soon "
            f"for a SYNC to follow it")

    # PAD SO THAT TWO FLIPS TAKE 32 OFF THE COUNT
    # The SYNC count must have bit 6 set and bit 5 clear, so that flipping both takes 32 off.
    def count_at_sync():
        return (env.s_req.count + RACE_LOST + 1) % spec.SYNC_COUNT_MOD

    while count_at_sync() % 128 not in range(64, 96):
        await script.play([("pad", "flit", ack_flit(requester))])
        await env.run(until=lambda: env.s_req.credits == D.REQ_CREDITS, max_cycles=100,
                      what="credit of a padding ACK")
    await env.run(cycles=10)
    require(count_at_sync() % 128 in range(64, 96), "a flit was sent during the padding")

    # LOSSES, THE ACK AND THE SYNC BEHIND
    fault.pick_bits = lambda count: [D.REQ_SEQ_LSB + 5, D.REQ_SEQ_LSB + 6]
    steps = [(f"lost {index}", "lost", ack_flit(requester)) for index in range(RACE_LOST)]
    steps.append(("ack", "flit", ack_flit(requester)))
    steps += [("gap", "idle", None)] * (credit_gap - 2)
    steps.append(("bad sync", "sync", None))
    steps += [("idle", "idle", None)] * RACE_IDLE
    steps.append(("good sync", "sync", None))
    await script.play(steps)
    await env.run(cycles=40)

    require(fault.dropped == RACE_LOST, f"{fault.dropped} flits dropped, expected {RACE_LOST}")
    sent = fault.sent_count
    seen = fault.seen_count
    require(signed_count(seen - sent) == -RACE_BEHIND,
            f"the SYNC count {sent} was seen as {seen}, not {RACE_BEHIND} behind")
    require(script.sent["bad sync"] - script.sent["ack"] == credit_gap - 1,
            "the SYNC did not arrive in the cycle the ACK leaves the input buffer")

    # CREDITS AGAINST THE RULE
    # At the SYNC, R is the flits sent less the seven lost and O is 1, so d = -25 and
    # min(25, 8 + 1) = 9 credits are withheld: the ACK's and eight of the next SYNC's 16.
    bad = script.sent["bad sync"]
    good = script.sent["good sync"]
    early = script.credits_from(bad, good)
    require(not early, f"s_req_credit high in cycles {[c - bad for c in early]} after the "
            f"SYNC {RACE_BEHIND} behind, with O at 1 in its cycle, when the ACK's credit "
            f"and eight more must be withheld")
    returned = script.credits_from(good + 1)
    require(len(returned) == D.REQ_CREDITS,
            f"{len(returned)} credits after the next good SYNC, expected {D.REQ_CREDITS}")
    require(env.s_req.credits == D.REQ_CREDITS,
            f"the mesh holds {env.s_req.credits} s_req credits, expected {D.REQ_CREDITS}")

    # TRAFFIC AFTER THE RECOVERY
    fill_counter([env.requester(2, timeout=3000)], 24, addr, seed=76)
    await finish_with_all_credits(env, fault)
