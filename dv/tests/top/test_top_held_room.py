import heapq
import math
import random

import cocotb

from tb import spec
from tb.defs import D
from tb.links import TestFailure
from tb.scenarios import make_env

from test_top_fadd_bank import (FADD_BANK, NO_RESEND, FaddStreams, PortTimes, finish,
                                latency, setup_lines, word, worst_latency)

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1200)
NAME = "top_held_room"
OPTIONS = BENCH["parameters"]

HOME_LATENCY = 120
HOME_GRANT_DELAY = 104

# A mesh that returns each m_rsp credit 8 to 10 cycles after its flit, longer than the
# RSP_CREDITS - 2 cycles in which the unit never runs short of credits.
CREDIT_DELAYS = (8, 9, 10)
BOUND = spec.response_bound(HOME_LATENCY, max(CREDIT_DELAYS))

# Six one-word FADD streams on FADD_BANK and an integer ADD word on the same bank, whose
# head the FADD writes keep from its write slot until a hold is made for it.
FADD_STREAMS = tuple((set_index, D.SIZE_64, 0, 0x3FF0000000000000) for set_index in range(8, 14))
FADD_REQUESTERS = 6                           # per stream
FADD_WINDOW = 3
INTEGER_WORD = word(14, 1, FADD_BANK)
INTEGER_RIDS = range(60, 68)
INTEGER_WINDOW = 2
STREAM_CYCLES = 4000
HELD_PICKS_MIN = 50


def held_wait_bound(credits, credit_delay):
    """Cycles from the first pick that holds the oldest ready head back to its issue, when
    no barrier response waits: at most one immediate response goes ahead of the atomic
    response that frees an entry, within the 33 cycles of its own wait."""
    gap = max(0, credit_delay + 2 - credits)
    sends = 2
    send_wait = (sends - 1) + math.ceil(sends / credits) * gap
    assert send_wait < 33
    return 19 + send_wait


HELD_WAIT = held_wait_bound(spec.RSP_CREDITS, max(CREDIT_DELAYS))


def require(condition, message):
    if not condition:
        raise TestFailure(message)


class SlowCredits:
    """Returns each m_rsp credit a chosen number of cycles after its flit. The link
    drives a credit in the cycle after it is released, one per cycle."""

    def __init__(self, env, delays, seed):
        link = env.m_rsp
        self.env = env
        self.random = random.Random(seed)
        self.due = []
        self.delays = delays
        release = link.release
        drive_credit = link.drive_credit

        def delayed_release(count=1):
            for _ in range(count):
                heapq.heappush(self.due, env.cycle + self.random.choice(self.delays) - 1)

        def drive_due_credits():
            while self.due and self.due[0] <= env.cycle:
                heapq.heappop(self.due)
                release()
            drive_credit()

        link.release = delayed_release
        link.drive_credit = drive_due_credits


class HeldPicks:
    """Records, in every held pick, whether the completion queue has room for it, and the
    wait of every head that stays the claimed one until it issues. The claim and the issue
    register both come a cycle after their pick."""

    def __init__(self, env):
        dut = env.dut
        issue = dut.u_cache.u_issue
        self.picks = []
        self.lacking = []
        self.short = 0                        # picks without room
        self.waits = []                       # (cycles, entry, first claim cycle)
        self.claim = None                     # (entry, first claim cycle)
        step = env.step

        def step_and_watch():
            step()
            room = int(issue.cq_room.value)
            self.short += not room
            if int(issue.hold_due.value):
                self.picks.append(env.cycle)
                if not room:
                    self.lacking.append(env.cycle)
            issued = int(dut.is_entry.value) if int(dut.is_valid.value) else None
            if self.claim is not None and issued == self.claim[0]:
                self.waits.append((env.cycle - self.claim[1], issued, self.claim[1]))
                self.claim = None
            claimed = int(dut.tr_claim_entry.value) if int(dut.tr_claim_valid.value) else None
            if claimed is None:
                self.claim = None
            elif self.claim is None or self.claim[0] != claimed:
                self.claim = (claimed, env.cycle)

        env.step = step_and_watch


@cocotb.test()
async def test_held_integer_beside_fadd_streams(dut):
    """An integer ADD word shares its bank with six one-word FADD streams while the mesh
    returns m_rsp credits 8 to 10 cycles after each flit, so the completion queue fills and
    every freed entry is wanted. Each held pick of the integer head must find room, and the
    integer ADDs must keep completing."""
    env = await make_env(dut, NAME, seed=1, options=OPTIONS,
                         home_latency=(HOME_GRANT_DELAY, HOME_GRANT_DELAY))
    streams = FaddStreams(env, streams=FADD_STREAMS, requesters=FADD_REQUESTERS,
                          window=FADD_WINDOW, cycles=STREAM_CYCLES)
    integers = [env.requester(rid, timeout=NO_RESEND, window=INTEGER_WINDOW)
                for rid in INTEGER_RIDS]
    env.counter(INTEGER_WORD)
    times = PortTimes(env)
    await setup_lines(env, [(D.OP_SWAP, size, addr, 0) for addr, size in streams.words]
                      + [(D.OP_LOAD, D.SIZE_64, INTEGER_WORD, 0)])

    SlowCredits(env, CREDIT_DELAYS, seed=7)
    held = HeldPicks(env)
    streams.start()
    start = env.cycle
    while streams.running():
        streams.top_up()
        for requester in integers:
            while len(requester.pending) < 2 * requester.window:
                requester.push(D.OP_ADD, D.SIZE_64, INTEGER_WORD, 1)
        await env.run(cycles=16)
    end = env.cycle

    adds = [r for r in env.finals if r.opc == D.OP_ADD and r.addr == INTEGER_WORD
            and start <= r.final[0] < end]
    fadds = [r for r in env.finals if r.opc == D.OP_FADD and start <= r.final[0] < end]

    def figures():
        return (f"{len(held.picks)} held picks, {len(held.lacking)} of them without "
                f"completion-queue room, {held.short} picks without room, "
                f"{len(held.waits)} claimed heads issued after at most "
                f"{max(held.waits)[0] if held.waits else 0} cycles (bound {HELD_WAIT}), "
                f"{len(adds)} integer ADDs and {len(fadds)} FADDs in {end - start} cycles, "
                f"worst integer ADD latency {worst_latency(adds)}")

    await finish(env, times, "held integer head", figures, bound=BOUND)
    require(len(held.picks) >= HELD_PICKS_MIN,
            f"only {len(held.picks)} held picks, the case was not reached")
    require(held.short > 0, "the completion queue never ran short of room")
    require(not held.lacking,
            f"held picks without completion-queue room in cycles {held.lacking[:12]}")
    late = [wait for wait in held.waits if wait[0] > HELD_WAIT]
    require(not late, f"claimed heads issued more than {HELD_WAIT} cycles after the first "
            f"pick that held them back: {sorted(late)[-5:]}")
    require(adds and max(latency(r) for r in adds) < BOUND,
            "the integer ADDs stopped completing beside the streams")
