import cocotb

from tb.defs import D
from tb.flits import SNP
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import fill_counter, line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_snoop_fair"
OPTIONS = BENCH["parameters"]

# Snoop slot states of rfa_coh_snp
SLOT_STATE_W = 3
SS_HOLD, SS_ANSWER = 5, 7

CREDIT_HOLD_MAX = 100  # below the home latency bound L


def require(condition, message):
    if not condition:
        raise TestFailure(message)


def ownership_cycles(home_latency):
    """T = 2L + 64, one ownership in the specification's response bound."""
    return 2 * home_latency + 64


# WHITE-BOX VIEW OF THE SNOOP SLOTS
# The slot a snoop takes cannot be seen at the ports, so the stimulus reads the slot states.

class Slots:
    def __init__(self, dut):
        self.flat = dut.u_coh.u_snp.state_flat

    def state(self, slot):
        return (int(self.flat.value) >> (SLOT_STATE_W * slot)) & ((1 << SLOT_STATE_W) - 1)


class CreditGate:
    """Returns an m_snprsp credit only while the unit has none and slot 0 has an answer ready.

    A credit is still returned once it has waited CREDIT_HOLD_MAX cycles, so the home node
    keeps to its latency bound.
    """

    def __init__(self, env, slots):
        self.link = env.m_snprsp
        self.slots = slots
        self.enabled = False
        self.held = 0
        self.passed_to_slot0 = 0
        self.original = self.link.drive_credit
        self.link.drive_credit = self.drive_credit

    def drive_credit(self):
        link = self.link
        slot0_ready = link.unit_credits == 0 and self.slots.state(0) == SS_ANSWER
        if self.enabled and link.pending_returns and not slot0_ready \
                and self.held < CREDIT_HOLD_MAX:
            self.held += 1
            link.credit.set(0)
            link.pending_returns += link.fresh_returns
            link.fresh_returns = 0
            return
        if link.pending_returns and slot0_ready:
            self.passed_to_slot0 += 1
        self.held = 0
        self.original()


class MissStream:
    """CLEAN_INV snoops to lines the unit never held, each answered INV without data.

    The home-node model snoops only lines it records as owned, so these are queued on its
    snoop channel directly.
    """

    def __init__(self, env, set_index):
        self.env = env
        self.home = env.home
        self.set_index = set_index
        self.lines = set()
        self.sent = 0

    def send(self):
        home = self.home
        line = line_of(line_addr(self.set_index, 0x100 + self.sent))
        sid = home.next_snoop_id
        while sid in home.snoops:
            sid = (sid + 1) % (1 << D.SNP_ID_W)
        home.next_snoop_id = (sid + 1) % (1 << D.SNP_ID_W)
        home.snoops[sid] = (line, D.SNP_CLEAN_INV, self.env.cycle)
        home.snoop_line[line] = sid
        home.snoop_out.append(SNP.pack(type=D.SNP_CLEAN_INV, id=sid, line=line))
        self.lines.add(line)
        self.sent += 1

    def idle(self):
        return not any(line in self.home.snoop_line for line in self.lines)


# TESTS

@cocotb.test()
async def test_held_snoop_beside_miss_stream(dut):
    """A held snoop in slot 1 is answered within one ownership while misses stream through slot 0."""
    env = await make_env(dut, NAME, seed=81, options=OPTIONS)
    slots = Slots(dut)
    gate = CreditGate(env, slots)
    stream = MissStream(env, set_index=61)

    # HOT LINE WITH QUEUED WORK
    word = line_addr(52, 1)
    line = line_of(word)
    env.counter(word)
    await env.do(0, D.OP_LOAD, D.SIZE_64, word)
    requesters = env.add_requesters(16, first=8, timeout=20000)
    fill_counter(requesters, 8, word, seed=81)
    await env.run(until=lambda: env.accepted_unanswered(line) >= 6, max_cycles=2000,
                  what="queued work on the hot line")

    # CREDITS USED UP BY MISSES
    # One miss at a time, so each takes slot 0.
    gate.enabled = True
    while env.m_snprsp.unit_credits:
        if stream.idle():
            stream.send()
        await env.run(cycles=1)
    await env.run(until=stream.idle, max_cycles=200, what="miss answer")

    # MISS INTO SLOT 0, THEN THE SNOOP TO HOLD INTO SLOT 1
    stream.send()
    sent = env.cycle
    require(env.home.snoop(env.cycle, line, D.SNP_INV_RET_DIRTY), "hot line not owned")
    held_in_slot1 = False

    # MISS STREAM
    stream_cycles = 3 * ownership_cycles(env.home.latency[1])
    for _ in range(stream_cycles):
        if stream.idle():
            stream.send()
        await env.run(cycles=1)
        held_in_slot1 = held_in_slot1 or slots.state(1) == SS_HOLD
    gate.enabled = False
    await env.finish()

    # HELD SNOOP ANSWER
    answers = [cycle for cycle, logged, _, image in env.home.snoop_log
               if logged == line and image is not None and cycle > sent]
    require(held_in_slot1, "the snoop to the hot line was never held in slot 1")
    require(answers, "the held snoop was never answered with data")
    bound = ownership_cycles(env.home.latency[1])
    wait = answers[0] - sent
    env.log.info("held snoop answered after %d cycles, %d misses streamed, %d credits "
                 "returned with slot 0 ready", wait, stream.sent, gate.passed_to_slot0)
    require(stream.sent >= 40, f"only {stream.sent} misses streamed")
    require(wait <= bound, f"held snoop answered after {wait} cycles, bound {bound}")
