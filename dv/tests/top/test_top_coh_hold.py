import cocotb

from tb.defs import D
from tb.flits import SNP
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_coh_hold"
OPTIONS = BENCH["parameters"]

PRESS_SET = 30
FILLER_SETS = (50, 51, 52, 53)
MISS_SET = 61
WB_ACK_HELD = 1 << 30
RELEASE_TO_YIELD = 2  # cycles from a WB_ACK release in the home node to the yield taken


def require(condition, message):
    if not condition:
        raise TestFailure(message)


# WHITE-BOX VIEW
# The yield and the hold requests cannot be seen at the ports, so the test reads them.

class View:
    def __init__(self, dut):
        self.coh = dut.u_coh
        self.checker = dut.u_rfa_coh_hold_sva

    def yield_waits_for_room(self):
        return (int(self.coh.ca_yld_valid.value) and not int(self.coh.co_yld_ready.value)
                and not int(self.coh.yield_busy_reg.value))

    def yield_fires(self):
        return int(self.coh.ca_yld_valid.value) and int(self.coh.co_yld_ready.value)

    def oldest_request(self):
        return int(self.checker.oldest.value)


# HOME NODE CONTROL

class WritebackGate:
    """Holds every WB_ACK until the test lets one go, so the writeback slots stay full."""

    def __init__(self, env):
        self.home = env.home
        self.saved = self.home.wb_ack_delay

    def hold(self):
        self.home.wb_ack_delay = (WB_ACK_HELD, WB_ACK_HELD)

    def held(self):
        return len([item for item in self.home.wb_waiting if not item[2]])

    def release_one(self, cycle):
        for index, (line, tag, waiting, _) in enumerate(self.home.wb_waiting):
            if not waiting:
                self.home.wb_waiting[index] = (line, tag, waiting, cycle - WB_ACK_HELD)
                return True
        return False

    def release_all(self):
        self.home.wb_ack_delay = self.saved
        for index, (line, tag, waiting, arrived) in enumerate(self.home.wb_waiting):
            self.home.wb_waiting[index] = (line, tag, waiting, 0)


def miss_snoop(env, line):
    """A CLEAN_INV snoop to a line the unit never held, answered without data."""
    home = env.home
    sid = home.next_snoop_id
    while sid in home.snoops:
        sid = (sid + 1) % (1 << D.SNP_ID_W)
    home.next_snoop_id = (sid + 1) % (1 << D.SNP_ID_W)
    home.snoops[sid] = (line, D.SNP_CLEAN_INV, env.cycle)
    home.snoop_line[line] = sid
    home.snoop_out.append(SNP.pack(type=D.SNP_CLEAN_INV, id=sid, line=line))


# TESTS

@cocotb.test()
async def test_hold_request_behind_yield(dut):
    """A snoop hold request waits two cycles behind a yield and a lower snoop slot."""
    env = await make_env(dut, NAME, seed=91, options=OPTIONS)
    view = View(dut)
    gate = WritebackGate(env)
    rid = iter(range(128))

    press_lines = [line_addr(PRESS_SET, tag) for tag in range(1, 6)]
    snoop_pair = (line_addr(10, 1), line_addr(11, 1))
    for addr in press_lines + list(snoop_pair):
        env.counter(addr)

    # RESIDENT LINES
    for addr in press_lines[:4] + list(snoop_pair):
        env.requester(next(rid), timeout=20000).push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.drain()

    # WRITEBACK SLOTS FULL
    # Dirty lines in four sets are evicted by four more lines each, and the home node holds
    # every WB_ACK, so no writeback slot is free when the yield asks for one.
    gate.hold()
    fillers = [line_addr(s, tag) for s in FILLER_SETS for tag in range(1, 5)]
    evictors = [line_addr(s, tag) for s in FILLER_SETS for tag in range(5, 9)]
    for addr in fillers:
        env.requester(next(rid), timeout=20000).push(D.OP_ADD, D.SIZE_64, addr, 1)
    await env.drain()
    for addr in evictors:
        env.requester(next(rid), timeout=20000).push(D.OP_LOAD, D.SIZE_64, addr)
    await env.drain()
    env.log.info("writebacks held %d", gate.held())
    require(gate.held() >= D.NUM_MB, f"only {gate.held()} writebacks held")

    # QUEUED WORK
    # Both snoop targets get queued work first. Then queued work keeps the four resident
    # lines of the set pinned, and a few operations on the fifth line press for a way.
    targets = env.add_requesters(4, first=64, timeout=40000)
    for index, requester in enumerate(targets):
        for count in range(300):
            requester.push(D.OP_ADD, D.SIZE_64, snoop_pair[index % 2], 1)
    await env.run(until=lambda: all(env.accepted_unanswered(line_of(addr)) >= 4
                                    for addr in snoop_pair),
                  max_cycles=2000, what="queued work on the snoop targets")
    workers = env.add_requesters(8, first=72, timeout=40000)
    for index, requester in enumerate(workers):
        for count in range(80):
            requester.push(D.OP_ADD, D.SIZE_64, press_lines[(index + count) % 4], 1)
    env.requester(80, timeout=40000).push(D.OP_ADD, D.SIZE_64, press_lines[4], 1)

    # TIMED SNOOPS
    # The miss takes slot 0 and is answered at once, the first held snoop takes slot 1, and
    # the second arrives in slot 0 just after it frees. The tag stage answers each snoop one
    # cycle after it is presented, so the first is presented in the cycle before the yield
    # is taken, and its hold request meets the yield's. The second follows it in slot 0, so
    # the first waits behind both.
    def ready():
        return view.yield_waits_for_room() and all(
            env.accepted_unanswered(line_of(addr)) >= 4 for addr in snoop_pair)

    await env.run(until=ready, max_cycles=20000, what="yield waiting beside queued work")
    fire = env.cycle + 8
    first_line, second_line = (line_of(addr) for addr in snoop_pair)
    env.at(fire - 7, lambda: miss_snoop(env, line_of(line_addr(MISS_SET, 0x100))))
    env.at(fire - 3, lambda: require(env.home.snoop(env.cycle, first_line, D.SNP_INV_RET_DIRTY),
                                     "first snoop line not owned"))
    env.at(fire - 2, lambda: require(env.home.snoop(env.cycle, second_line, D.SNP_INV_RET_DIRTY),
                                     "second snoop line not owned"))
    env.at(fire - RELEASE_TO_YIELD, lambda: gate.release_one(env.cycle))
    fired = []
    waited = 0
    while env.cycle < fire + 12:
        await env.run(cycles=1)
        waited = max(waited, view.oldest_request())
        if view.yield_fires():
            fired.append(env.cycle)
    env.log.info("yield fired at %s, planned %d, oldest hold request %d cycles", fired, fire,
                 waited)

    gate.release_all()
    await env.finish()
    require(fire in fired, f"the yield fired at {fired}, not at cycle {fire}")
    require(waited >= 2, f"the longest wait of a hold request was {waited} cycles")
