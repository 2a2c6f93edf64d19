import cocotb

from tb.defs import D
from tb.model import line_of
from tb.scenarios import line_addr, make_env
from tb import spec

from race_checks import HomeChannel, Verdicts, replay_leave_errors, require

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1800)
NAME = "top_wb_turn"
OPTIONS = BENCH["parameters"]

# HOME PROFILES
# (name, GRANT latency, WB_ACK delay after the last WRITEBACK beat)
FAST_GRANT = ("GRANT after 8, WB_ACK after 300", (8, 8), (300, 300))
SLOW_GRANT = ("GRANT after 160, WB_ACK after 1", (160, 160), (1, 1))
MESH_CREDIT_DELAY = 1
CREDIT_GRANT_DELAY = (20, 80)
QUIET_TIMEOUT = 100000
NO_ACK = 10 ** 6

FILL_RIDS = range(0, 8)                 # 64 in flight, so the tracker never answers RETRY
PRESSURE_RIDS = range(20, 28)
MISS_RID = 30
ACCESS_RID = 31
PRESSURE_SETS = range(40, 48)
TARGET_SET = 12
NEW_TAG = 5                              # first tag past the four filled ones
ONE_64 = 0x3FF0000000000000


def bound_for(profile):
    _, grant, wb_ack = profile
    return spec.response_bound(max(grant[1], wb_ack[1]), MESH_CREDIT_DELAY)


def set_profile(env, profile):
    _, grant, wb_ack = profile
    env.home.latency = grant
    env.home.wb_ack_delay = wb_ack


async def start(dut, seed, profile, name=NAME):
    env = await make_env(dut, name, seed=seed, options=OPTIONS, home_latency=profile[1])
    set_profile(env, profile)
    channel = HomeChannel(env)
    return env, channel


async def fill_cache(env, opc=D.OP_ADD):
    """Every way of every set dirty, so every later miss evicts a valid victim."""
    requesters = [env.requester(rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
                  for rid in FILL_RIDS]
    for set_index in range(D.NUM_SET):
        for tag in range(1, D.NUM_WAY + 1):
            requester = requesters[(set_index * D.NUM_WAY + tag) % len(requesters)]
            requester.push(opc, D.SIZE_64, line_addr(set_index, tag),
                           ONE_64 if opc == D.OP_FADD else 1)
    await env.drain(max_cycles=40000)
    await env.run(cycles=20)


# ONE EVICTION, SWEPT

class Turn:
    """One trial from reset: a full cache, eight misses in other sets whose writebacks
    wait for WB_ACK, then a miss of a fifth line of TARGET_SET. The victim it evicts is
    read back from the calibration trial, which is the same stimulus with nothing else
    placed, so every trial of a sweep meets the same victim at the same cycles."""

    def __init__(self, env, channel):
        self.env = env
        self.channel = channel
        self.writebacks = {}              # line -> cycle of WRITEBACK beat 0
        self.on_writeback = None
        env.home.writeback_hooks.append(self.seen_writeback)

    def seen_writeback(self, cycle, line):
        self.writebacks.setdefault(line, cycle)
        if self.on_writeback is not None:
            self.on_writeback(cycle, line)

    async def run(self, profile):
        env = self.env
        await env.reset()
        set_profile(env, profile)
        self.writebacks = {}
        self.on_writeback = None
        self.sweep_at = float("inf")
        await fill_cache(env)
        self.base = env.cycle + 4
        for index, (rid, set_index) in enumerate(zip(PRESSURE_RIDS, PRESSURE_SETS)):
            requester = env.requester(rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
            env.at(self.base + index, lambda r=requester, s=set_index: r.push(
                D.OP_ADD, D.SIZE_64, line_addr(s, NEW_TAG), 1))
        self.miss_at = self.base + len(PRESSURE_RIDS)
        requester = env.requester(MISS_RID, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
        env.at(self.miss_at, lambda: requester.push(D.OP_ADD, D.SIZE_64,
                                                    line_addr(TARGET_SET, NEW_TAG), 1))

    def victim(self):
        lines = [line for line in self.writebacks
                 if line & (D.NUM_SET - 1) == TARGET_SET and line != line_of(
                     line_addr(TARGET_SET, NEW_TAG))]
        return lines[0] if lines else None

    def home_order(self, line):
        """Cycles at which the home saw the line's flits, as text, for the case notes."""
        events = []
        for leave in self.channel.of_line(line, self.base):
            events.append((leave.first, leave.what))
            acks = [cycle for cycle, tag in self.channel.wb_acks
                    if tag == leave.tag and cycle > leave.last]
            if leave.what == "WRITEBACK" and acks:
                events.append((acks[0], "WB_ACK"))
        for cycle, acquired, _, _ in self.channel.acquires:
            if acquired == line and cycle >= self.base:
                events.append((cycle, "ACQUIRE_UNIQUE"))
        for cycle, granted in self.env.home.grant_log:
            if granted == line and cycle >= self.base:
                events.append((cycle, "GRANT"))
        return ", ".join(f"{what} {cycle - self.miss_at:+d}" for cycle, what in sorted(events)
                         if cycle < self.sweep_at)


async def placed(env, turn):
    """Wait until the miss has written back its victim, or has been answered without one
    because a snoop freed a way first, and every placed flit and snoop has gone out,
    which a WRITEBACK-anchored one does up to 250 cycles after it."""
    miss = env.requesters[MISS_RID]

    def done():
        answered = bool(miss.all) and miss.all[-1].final is not None
        return turn.victim() is not None or (answered and not env.home.snoops)
    await env.run(until=done, max_cycles=6000, what="victim WRITEBACK")
    await env.run(cycles=max(FROM_WRITEBACK + TURNOVER_HOLDS) + 2)
    await env.run(until=lambda: not env.hooks, max_cycles=400, what="placed flits")
    await env.drain()
    turn.sweep_at = env.cycle


async def calibrate(env, channel, turn, profile, bound):
    await turn.run(profile)
    await placed(env, turn)
    victim = turn.victim()
    order = turn.home_order(victim)
    written = turn.writebacks[victim] - turn.miss_at
    result = await env.finish(bound=bound)
    errors = replay_leave_errors(env, result, channel.leaves)
    require(not errors, f"calibration: {errors[:1]}")
    env.log.info("RACE calibration %s: victim line %#x, %s", profile[0], victim, order)
    return victim, written


FROM_WRITEBACK = (0, 1, 2, 4, 8, 16, 32, 64)
TURNOVER_HOLDS = (16, 64, 128, 250)      # snoop holds of top_wb_snoop


async def turn_case(env, channel, verdicts, turn, profile, bound, victim, label, place):
    """Run one trial, with place(turn) putting the stimulus on the victim, then check the
    trial's answers, its lines leaving and the order of the victim's flits at the home."""
    await turn.run(profile)
    check = place(turn)
    await placed(env, turn)
    note = ""
    if turn.victim() is None:
        note = "no victim written back, "
    elif turn.victim() != victim:
        note = f"victim line {turn.victim():#x} {turn.home_order(turn.victim())}, line {victim:#x} "
    result = await env.finish(bound=bound)
    errors = replay_leave_errors(env, result, channel.leaves) + check()
    verdicts.case(label, errors, note + turn.home_order(victim))


def access(env, victim, at=None, opc=D.OP_ADD):
    """Re-access of the victim's word 0, at a cycle or when called."""
    requester = env.requester(ACCESS_RID, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)
    operand = ONE_64 if opc == D.OP_FADD else 7

    def send():
        requester.push(opc, D.SIZE_64, victim * D.LINE_BYTES, operand)
    if at is None:
        send()
    else:
        env.at(at, send)


def reaccess_checks(env, channel, turn, victim):
    """The home must see the victim's WRITEBACK, then its WB_ACK, then the new
    ACQUIRE_UNIQUE, or the re-access joins the line before the victim pick takes it and
    no WRITEBACK is sent (Home-node protocol, Messages)."""
    def check():
        errors = []
        leaves = [leave for leave in channel.of_line(victim, turn.base)
                  if leave.what == "WRITEBACK"]
        written = leaves[0].first if leaves else None
        acquires = [cycle for cycle, line, _, _ in channel.acquires
                    if line == victim and cycle >= turn.base]
        if written is None:
            if acquires:
                errors.append(f"ACQUIRE_UNIQUE of the victim at {acquires} with no "
                              f"WRITEBACK before it")
            return errors
        acks = [cycle for cycle, tag in channel.wb_acks
                if cycle > written and tag == leaves[0].tag]
        late = [cycle for cycle in acquires if cycle > written]
        if late and (not acks or late[0] <= acks[0]):
            errors.append(f"ACQUIRE_UNIQUE of the victim at {late[0]} before the WB_ACK of "
                          f"its WRITEBACK")
        return errors
    return check


@cocotb.test()
async def test_victim_reaccess_fast_grant(dut):
    """A full cache with GRANT after 8 cycles and WB_ACK after 300. An ADD to the victim
    of a miss every second cycle from the miss to just past the victim's WRITEBACK, and
    ADD or FADD 0 to 64 cycles after that WRITEBACK, so it meets the victim pick, the
    read-out and the slot waiting for WB_ACK."""
    await reaccess_sweep(dut, 901, FAST_GRANT)


@cocotb.test()
async def test_victim_reaccess_slow_grant(dut):
    """The same with GRANT after 160 cycles and WB_ACK after 1."""
    await reaccess_sweep(dut, 902, SLOW_GRANT)


async def reaccess_sweep(dut, seed, profile):
    env, channel = await start(dut, seed, profile)
    turn = Turn(env, channel)
    bound = bound_for(profile)
    victim, written = await calibrate(env, channel, turn, profile, bound)
    verdicts = Verdicts(env, f"victim re-access, {profile[0]}")

    for offset in range(0, written + 4, 2):
        label = f"ADD {offset:+d} from the miss"

        def place(turn, offset=offset):
            access(env, victim, turn.miss_at + offset)
            return reaccess_checks(env, channel, turn, victim)
        await verdicts.guard(label, turn_case(env, channel, verdicts, turn, profile, bound,
                                              victim, label, place))

    for opc, name in ((D.OP_ADD, "ADD"), (D.OP_FADD, "FADD")):
        for offset in FROM_WRITEBACK:
            label = f"{name} {offset:+d} from the victim's WRITEBACK"

            def place(turn, offset=offset, opc=opc):
                def seen(cycle, line):
                    if line == victim:
                        env.at(cycle + offset, lambda: access(env, victim, opc=opc))
                turn.on_writeback = seen
                return reaccess_checks(env, channel, turn, victim)
            await verdicts.guard(label, turn_case(env, channel, verdicts, turn, profile,
                                                  bound, victim, label, place))
    verdicts.close()
