import collections

import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env, park_three_ways

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=2400)
NAME = "top_tagstage"
OPTIONS = BENCH["parameters"]

SHORT_LATENCY = 24
QUIET_TIMEOUT = 100000                   # requester timer, so no resend moves a stimulus
NO_ACK = 10 ** 6                         # idle cycles before an ACK flit, so none moves one
KINDS = (D.SNP_INV_RET_DIRTY, D.SNP_CLEAN_INV)
WAITING = 5
SECOND_WAITING = 6

# Offsets from the chain's last s_req flit that aim at the case where the snoop matches in
# the cycle of the last issue and the miss asks for a way two or three cycles later. They
# take the issue three cycles after s_req (hit path) and the snoop match and victim pick
# from the boundaries of the two victim-pick sweeps. The ports do not show the match, so
# these only count the trials aimed at it, one cycle either side.
WINDOW_SNOOP = (0, 1, 2)
WORD_MOD = 1 << 64
WINDOW_MISS = (1, 2)
LONG_CHAIN = 9


def require(condition, message):
    if not condition:
        raise TestFailure(message)


# PORT RECORD OF ONE TRIAL

class Trial:
    """Cycles at which the lines of one trial crossed the home-node ports."""

    def __init__(self, env, label):
        self.env = env
        self.label = label
        home = env.home
        self.marks = (len(home.acquire_log), len(home.grant_log), len(home.writeback_log),
                      len(home.snoop_log))
        self.snoop_sent = None
        self.snoop_taken = None
        self.sends = {}

    def snoop(self, line, kind):
        def send():
            self.snoop_taken = self.env.home.snoop(self.env.cycle, line, kind)
            self.snoop_sent = self.env.cycle
        return send

    def push(self, rid, addr, operand, name):
        requester = self.env.requester(rid, timeout=QUIET_TIMEOUT, ack_idle=NO_ACK)

        def send():
            requester.push(D.OP_ADD, D.SIZE_64, addr, operand)
            self.sends.setdefault(name, []).append(requester)
        return send

    def sent(self, name):
        return self.send_cycles.get(name, [])

    def close(self):
        """Take the port logs before the sweep adds its own snoops."""
        home = self.env.home
        self.send_cycles = {name: [requester.all[-1].sends[0] for requester in requesters]
                            for name, requesters in self.sends.items()}
        self.acquires = [(cycle, line) for cycle, line, _ in home.acquire_log[self.marks[0]:]]
        self.grants = list(home.grant_log[self.marks[1]:])
        self.writebacks = [(cycle, line)
                           for cycle, line, *_ in home.writeback_log[self.marks[2]:]]
        self.answers = [(cycle, line, image is not None)
                        for cycle, line, _, image in home.snoop_log[self.marks[3]:]]
        self.images = [(cycle, line, image) for cycle, line, _, image in home.snoop_log[self.marks[3]:]]
        self.results = {name: [requester.all[-1].final for requester in requesters]
                        for name, requesters in self.sends.items()}

    def first(self, entries, line):
        return next((entry[0] for entry in entries if entry[1] == line), None)

    def count(self, entries, line):
        return sum(1 for entry in entries if entry[1] == line)


def report(env, title, tally, lines):
    text = f"{title}: " + ", ".join(f"{name} {count}" for name, count in tally.items())
    env.log.info("%s", text)
    for line in lines:
        env.log.info("  %s", line)
    print(text, flush=True)


async def end_trial(env, trial):
    await env.run(until=lambda: not env.hooks, max_cycles=200, what="stimulus sent")
    await env.drain()
    trial.close()
    await env.finish()
    env.counters.clear()
    await env.reset(cycles=8)


# SET WITH ONE USABLE WAY
# Three ways of the set wait for fills that the home node delays, so the resident line's
# way is the only one a new miss of the set can take.

def chain_schedule(ops, gap, miss_at):
    """Send cycles of the chain's operations and of the miss. The s_req arbiter sends one
    flit per cycle, so the operations from the miss's cycle on move one cycle later."""
    chain = [index * gap for index in range(ops)]
    if miss_at in chain:
        chain = [cycle + (cycle >= miss_at) for cycle in chain]
    return chain, miss_at


async def chain_end_trial(env, set_index, ops, gap, miss_at, snoop_at, kind):
    """ops ADDs on the resident line, gap cycles apart, a miss of a fifth line of the set
    in cycle miss_at of the chain, and a snoop of the resident line snoop_at cycles after
    the last operation (None for no snoop)."""
    resident = await park_three_ways(env, set_index, SHORT_LATENCY, QUIET_TIMEOUT, NO_ACK)
    waiting = line_addr(set_index, WAITING)
    env.counter(waiting)
    trial = Trial(env, (ops, gap, miss_at, snoop_at))
    base = env.cycle + 4
    chain, miss_at = chain_schedule(ops, gap, miss_at)
    for index, cycle in enumerate(chain):
        env.at(base + cycle, trial.push(10 + index, resident, 1 + index, "chain"))
    env.at(base + miss_at, trial.push(20, waiting, 7, "miss"))
    if snoop_at is not None:
        env.at(base + chain[-1] + snoop_at, trial.snoop(line_of(resident), kind))
    await end_trial(env, trial)
    require(trial.sent("chain") == [base + cycle for cycle in chain]
            and trial.sent("miss") == [base + miss_at],
            f"trial {trial.label}: sent at {trial.send_cycles}, not as scheduled")
    if snoop_at is not None:
        require(trial.snoop_taken, f"trial {trial.label}: the home node did not own the line "
                                   f"when the snoop was due")
    return trial, line_of(resident), line_of(waiting)


def snoop_prefix(trial, resident, operands):
    """Number of the chain's ADDs that the snoop answer of the resident line holds, read
    from its data against the old values the chain got back, or None without data."""
    image = next((image for _, line, image in trial.images if line == resident), None)
    if image is None:
        return None
    word = image.read(0, 8)
    olds = [final[2] for final in trial.results["chain"]]
    values = olds + [(olds[-1] + operands[-1]) % WORD_MOD]
    require(word in values, f"trial {trial.label}: snoop answer {word:#x} is the value after "
                            f"no prefix of the chain ({[hex(value) for value in values]})")
    return values.index(word)


def snoop_meeting(trial, resident, operands):
    """Where the snoop met the chain, as the ports show it. Every operation answered on
    m_rsp before the snoop was sent on s_snp executed before the snoop matched, so the
    answer must hold it."""
    held = snoop_prefix(trial, resident, operands)
    if held is None:
        return "no data"
    answered_before = sum(1 for final in trial.results["chain"] if final[0] < trial.snoop_sent)
    require(held >= answered_before,
            f"trial {trial.label}: snoop answer holds {held} of the chain's operations, but "
            f"{answered_before} were answered before the snoop was sent")
    if held < len(operands):
        return "before the last operation"
    if trial.results["chain"][-1][0] > trial.snoop_sent:
        return "with the last operation in the unit"
    return "after the last answer"


def classify_chain_end(trial, resident, waiting):
    granted = trial.first(trial.grants, waiting)
    written = trial.first(trial.writebacks, resident)
    if trial.snoop_sent is None:
        inside = "inside" if trial.sent("miss")[0] < trial.sent("chain")[-1] else "after"
        if trial.count(trial.acquires, resident):
            fate = "resident line acquired again"
        elif written is not None:
            fate = "resident line written back once"
        else:
            fate = "resident line kept"
        return f"miss {inside} the chain, {fate}"
    answered = trial.first(trial.answers, resident)
    if granted is not None and answered is not None and answered > granted:
        return "snoop answered after the waiting line's GRANT"
    if written is not None and written < answered:
        return "snoop met the writeback"
    if written is not None:
        return "snoop answered from the cache, then written back"
    return "snoop answered from the cache"


# TESTS

@cocotb.test()
async def test_snoop_at_chain_end_with_waiting_miss(dut):
    """A snoop swept across the last issues of a short chain while a fifth line of the set
    waits for the chain's way, the only usable one."""
    env = await make_env(dut, NAME, seed=131, options=OPTIONS)
    tally = collections.Counter()
    lines = []
    trial_index = 0
    for ops in range(2, 6):
        for miss_after in (-1, 0, 1, 2):
            for snoop_at in range(-2, 7):
                set_index = trial_index % D.NUM_SET
                kind = KINDS[trial_index % 2]
                miss_at = (ops - 1) + miss_after
                trial, resident, waiting = await chain_end_trial(
                    env, set_index, ops, 1, miss_at, snoop_at, kind)
                outcome = classify_chain_end(trial, resident, waiting)
                tally[outcome] += 1
                meeting = snoop_meeting(trial, resident, [1 + index for index in range(ops)])
                tally[f"snoop met the chain {meeting}"] += 1
                chain = trial.sent("chain")
                snoop_after = trial.snoop_sent - chain[-1]
                miss_after_last = trial.sent("miss")[0] - chain[-1]
                if snoop_after in WINDOW_SNOOP and miss_after_last in WINDOW_MISS:
                    tally["of which in the chain-end window"] += 1
                lines.append(f"ops {ops} miss at {trial.sent('miss')[0] - chain[0]:+d} "
                             f"snoop at {snoop_after:+d} from the last op: {outcome}, met the "
                             f"chain {meeting}")
                trial_index += 1
    report(env, f"CHAIN END AND SNOOP, {trial_index} trials", tally, lines)
    require(tally["snoop answered after the waiting line's GRANT"] == 0,
            "a snoop of the resident line was answered after the fill of the line that took "
            "its way")
    require(tally["snoop met the chain with the last operation in the unit"]
            and tally["snoop met the chain before the last operation"],
            "no snoop answer showed a snoop that met the chain's last operation in the unit "
            "and one that met the chain before it")


@cocotb.test()
async def test_yield_chain_ends_under_budget(dut):
    """A set-pressure yield on a chain of two to five operations, which ends while the
    yield runs, with the miss that pressed for it arriving at each slot of the chain."""
    env = await make_env(dut, NAME, seed=132, options=OPTIONS)

    # The ports show a yield only when it leaves work behind, so a chain longer than the
    # budget, pressed from its second slot, must get its line back by a new acquire.
    trial, resident, waiting = await chain_end_trial(env, 0, LONG_CHAIN, 1, 1, None, None)
    outcome = classify_chain_end(trial, resident, waiting)
    require(outcome == "miss inside the chain, resident line acquired again",
            f"a chain of {LONG_CHAIN} with the miss in its second slot: {outcome}")

    tally = collections.Counter()
    lines = []
    trial_index = 0
    for ops in range(2, 6):
        for gap in (1, 2):
            for miss_at in range(1, (ops - 1) * gap + 3):
                set_index = trial_index % D.NUM_SET
                trial, resident, waiting = await chain_end_trial(
                    env, set_index, ops, gap, miss_at, None, None)
                outcome = classify_chain_end(trial, resident, waiting)
                tally[outcome] += 1
                chain = trial.sent("chain")
                lines.append(f"ops {ops} gap {gap} miss at "
                             f"{trial.sent('miss')[0] - chain[0]:+d}: {outcome}")
                trial_index += 1
    report(env, f"YIELD AND CHAIN END, {trial_index} trials", tally, lines)
    require(tally["miss inside the chain, resident line written back once"] > 0,
            "no trial gave the way to the miss before the chain's last operation was sent "
            "without the resident line being acquired again")


# FULL SET OF IDLE LINES
# Four lines fill the set one after another, so the set's victim candidate is an idle
# resident line that a snoop or a hit can name in the cycle of the pick.

async def fill_idle_set(env, set_index):
    env.home.latency = (SHORT_LATENCY, SHORT_LATENCY)
    residents = [line_addr(set_index, tag) for tag in range(1, D.NUM_WAY + 1)]
    env.requester(0, ack_idle=NO_ACK)
    for addr in residents:
        env.counter(addr)
        await env.do(0, D.OP_ADD, D.SIZE_64, addr, 1)
    await env.run(cycles=40)
    return residents


async def pick_trial(env, set_index, offset, rival):
    """A miss to a fifth line, and offset cycles later a snoop of the candidate line or an
    ADD that hits it (rival is None, "snoop" or "hit")."""
    residents = await fill_idle_set(env, set_index)
    candidate = residents[0]
    miss = line_addr(set_index, WAITING)
    env.counter(miss)
    trial = Trial(env, (offset, rival))
    base = env.cycle + 4
    env.at(base, trial.push(20, miss, 3, "miss"))
    if rival == "snoop":
        env.at(base + offset, trial.snoop(line_of(candidate), KINDS[offset % 2]))
    elif rival == "hit":
        env.at(base + offset, trial.push(21, candidate, 5, "hit"))
    await end_trial(env, trial)
    return trial, [line_of(addr) for addr in residents]


def evicted(trial, residents):
    return [line for _, line in trial.writebacks if line in residents]


async def pick_sweep(env, rival, offsets):
    calibration, residents = await pick_trial(env, 7, 0, None)
    victims = evicted(calibration, residents)
    require(victims == [residents[0]], f"a miss to a full idle set wrote back {victims}, the "
                                       f"first line filled {residents[0]:#x} expected")
    tally = collections.Counter()
    lines = []
    rival_won = []
    lost = []
    for offset in offsets:
        trial, residents = await pick_trial(env, 7, offset, rival)
        victims = evicted(trial, residents)
        if rival == "snoop":
            answered = trial.first(trial.answers, residents[0])
            if not trial.snoop_taken or answered is None:
                outcome = "snoop not sent, the line had left"
            elif residents[0] not in victims:
                outcome = "snoop took the candidate, another way evicted"
            else:
                outcome = "miss took the candidate, snoop met its writeback"
        else:
            again = trial.count(trial.acquires, residents[0])
            outcome = ("hit kept the candidate, another way evicted" if not again
                       else "miss took the candidate, hit line acquired again")
        tally[outcome] += 1
        rival_cycle = (trial.snoop_sent if rival == "snoop" else trial.sent("hit")[0])
        actual = rival_cycle - trial.sent("miss")[0]
        (rival_won if outcome.startswith(rival) else lost).append(actual)
        lines.append(f"{rival} at {actual:+d} from the miss: {outcome}, written back "
                     f"{[hex(line) for line in victims]}")

    # The outcome must switch once, from the rival to the miss, and the cycle in which the
    # two decisions meet is one side of the switch.
    require(rival_won and lost and max(rival_won) < min(lost),
            f"{rival} won at offsets {rival_won} and lost at {lost}, not a single switch")
    lines.append(f"last {rival} offset that kept the candidate {max(rival_won):+d}, first "
                 f"that lost it {min(lost):+d}")
    return tally, lines


@cocotb.test()
async def test_snoop_and_victim_pick_same_way(dut):
    """A snoop of the set's victim candidate swept across the cycle in which a miss picks
    it."""
    env = await make_env(dut, NAME, seed=133, options=OPTIONS)
    tally, lines = await pick_sweep(env, "snoop", range(-3, 9))
    report(env, "SNOOP AND VICTIM PICK", tally, lines)
    require(tally["snoop took the candidate, another way evicted"]
            and tally["miss took the candidate, snoop met its writeback"],
            "the sweep did not reach both outcomes, so it missed the cycle in which they meet")


@cocotb.test()
async def test_hit_and_victim_pick_same_way(dut):
    """An ADD that hits the set's victim candidate swept across the cycle in which a miss
    picks it."""
    env = await make_env(dut, NAME, seed=134, options=OPTIONS)
    tally, lines = await pick_sweep(env, "hit", [offset for offset in range(-3, 9) if offset])
    report(env, "ALLOCATING HIT AND VICTIM PICK", tally, lines)
    require(len(tally) == 2,
            "the sweep did not reach both outcomes, so it missed the cycle in which they meet")


# YIELD READ-OUT AND A NEW MISS

YIELD_CHAIN = 12


async def yield_trial(env, set_index, second_at):
    """A long chain on the resident line, a miss that presses for its way from the second
    slot of the chain, and a second miss of the set in cycle second_at (None for none)."""
    resident = await park_three_ways(env, set_index, SHORT_LATENCY, QUIET_TIMEOUT, NO_ACK)
    first = line_addr(set_index, WAITING)
    second = line_addr(set_index, SECOND_WAITING)
    env.counter(first)
    env.counter(second)
    trial = Trial(env, second_at)
    base = env.cycle + 4
    chain, miss_at = chain_schedule(YIELD_CHAIN, 1, 1)
    for index, cycle in enumerate(chain):
        env.at(base + cycle, trial.push(10 + index, resident, 1 + index, "chain"))
    env.at(base + miss_at, trial.push(30, first, 3, "miss"))
    if second_at is not None:
        env.at(base + second_at, trial.push(31, second, 5, "second"))
    await end_trial(env, trial)
    require(trial.sent("miss") == [base + miss_at]
            and (second_at is None or trial.sent("second") == [base + second_at]),
            f"trial {trial.label}: sent at {trial.send_cycles}, not as scheduled")
    trial.base = base
    return trial, line_of(resident), line_of(first), line_of(second)


@cocotb.test()
async def test_yield_readout_and_new_miss(dut):
    """A second miss of the set swept across the yield read-out of the resident line's
    way, while the first miss waits for that way."""
    env = await make_env(dut, NAME, seed=135, options=OPTIONS)
    calibration, resident, first, _ = await yield_trial(env, 9, None)
    written = calibration.first(calibration.writebacks, resident)
    taken = calibration.first(calibration.acquires, first)
    require(written is not None and taken is not None,
            f"no yield: WRITEBACK of the resident line at {written}, ACQUIRE_UNIQUE of the "
            f"waiting line at {taken}")
    written -= calibration.base
    tally = collections.Counter()
    lines = []
    for second_at in range(max(YIELD_CHAIN + 1, written - 14), written + 3):
        trial, resident, first, second = await yield_trial(env, 9, second_at)
        names = {resident: "resident", first: "first", second: "second"}
        order = [names[line] for _, line in sorted(trial.acquires) if line in names]
        outcome = "acquires " + ", ".join(order)
        tally[outcome] += 1
        lines.append(f"second miss at {second_at - written:+d} from the calibrated "
                     f"WRITEBACK: {outcome}")
    report(env, "YIELD READ-OUT AND NEW MISS", tally, lines)
