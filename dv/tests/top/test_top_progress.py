import cocotb

from tb import spec
from tb.defs import D
from tb.model import line_of
from tb.scenarios import line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=2400)
NAME = "top_progress"
OPTIONS = BENCH["parameters"]

HOME_LATENCY = 120
MESH_CREDIT_DELAY = 1
NO_RESEND = 10 ** 6
FP64_ONE = 0x3FF0000000000000


def worst_latencies(env, group_of):
    """Worst cycles from the last clean copy before the final response, per group."""
    worst = {}
    for request in env.finals:
        group = group_of(request)
        if group is None:
            continue
        accepted = max(cycle for _, cycle in request.deliveries if cycle < request.final[0])
        worst[group] = max(worst.get(group, 0), request.final[0] - accepted)
    return worst


async def finish_with_report(env, title, group_of, reached=None):
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY)
    try:
        await env.finish(bound=bound)
    finally:
        worst = worst_latencies(env, group_of)
        groups = ", ".join(f"{group} {cycles}" for group, cycles in sorted(worst.items()))
        text = (f"PROGRESS {title}: worst response {groups} cycles, bound {bound} cycles, "
                f"{env.home.grants} grants, {env.home.writebacks} writebacks, "
                f"{env.home.snoop_count} snoops")
        if reached is not None:
            text += f", {reached()}"
        env.log.info("%s", text)
        print(text, flush=True)


# SET PRESSURE IN SEVERAL SETS

PRESSURE_SETS = (20, 21, 22, 23)
PRESSURE_LINES = 6  # per set, two more than the ways
PRESSURE_OPS = 24   # per requester


@cocotb.test()
async def test_set_pressure_several_sets(dut):
    """Four sets with six hot lines each and no snoops, every requester's window full, so
    every set yields at once and the yields of one set can stand behind another's."""
    env = await make_env(dut, NAME, seed=301, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)
    lines = [line_addr(set_index, tag) for tag in range(1, PRESSURE_LINES + 1)
             for set_index in PRESSURE_SETS]
    for addr in lines:
        env.counter(addr)

    for requester in env.add_requesters(64, timeout=NO_RESEND):
        for step in range(PRESSURE_OPS):
            addr = lines[(requester.rid * 5 + step) % len(lines)]
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1 + step)

    def set_of_request(request):
        return f"set {line_of(request.addr) % D.NUM_SET}"

    def sets_yielding_together():
        # The final sweep only snoops, so every WRITEBACK is an eviction or a yield
        times = [(cycle, line % D.NUM_SET) for cycle, line, *_ in env.home.writeback_log]
        most = max((len({s for c, s in times if start <= c < start + HOME_LATENCY})
                    for start, _ in times), default=0)
        return f"at most {most} sets wrote back within {HOME_LATENCY} cycles"

    await finish_with_report(env, "set pressure in four sets", set_of_request,
                             sets_yielding_together)


# RE-ACQUIRE AFTER A SNOOP WITH NO FREE WAY

REACQUIRE_SET = 30
HOT_TAGS = (10, 11, 12, 13)
WAITING_TAGS = (20, 21)
HOT_OPS = 96      # per hot requester
WAITING_OPS = 40  # per waiting requester
WAITING_START = 600


@cocotb.test()
async def test_reacquire_after_snoop_older_head_waiting(dut):
    """Four hot lines hold every way of a set and are snooped after every grant. Two more
    lines of the set wait for a way with heads older than the work that keeps arriving
    on the hot lines, so each snooped line that acquires again passes an older head."""
    env = await make_env(dut, NAME, seed=302, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)
    hot = [line_addr(REACQUIRE_SET, tag) for tag in HOT_TAGS]
    waiting = [line_addr(REACQUIRE_SET, tag) for tag in WAITING_TAGS]
    for addr in hot + waiting:
        env.counter(addr)
    hot_lines = {line_of(addr) for addr in hot}

    def snoop_next_grant(cycle, line):
        if line in hot_lines:
            env.home.snoop_next_grant[line] = (D.SNP_INV_RET_DIRTY, 1)

    env.home.acquire_hooks.append(snoop_next_grant)
    for index, requester in enumerate(env.add_requesters(8, first=1, timeout=NO_RESEND)):
        for step in range(HOT_OPS):
            requester.push(D.OP_ADD, D.SIZE_64, hot[(index + step) % len(hot)], 1 + step)

    # waiting lines join once the hot lines hold the set
    await env.run(cycles=WAITING_START)
    for index, addr in enumerate(waiting):
        requester = env.requester(20 + index, timeout=NO_RESEND)
        for step in range(WAITING_OPS):
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1)

    def kind(request):
        return "waiting line" if request.addr in waiting else "hot line"

    def passed_heads():
        # An acquire of a hot line while a request on a waiting line, older than every
        # unanswered request of that hot line, is still unanswered
        requests = [r for r in env.finals if r.addr in hot + waiting]
        passed = 0
        for cycle, line, _ in env.home.acquire_log:
            if line not in hot_lines:
                continue
            pending = [r for r in requests if r.deliveries[0][1] < cycle < r.final[0]]
            own = [r.deliveries[0][1] for r in pending if line_of(r.addr) == line]
            older = [r for r in pending if r.addr in waiting
                     and r.deliveries[0][1] < min(own, default=cycle)]
            passed += bool(older)
        return f"{passed} hot-line acquires passed an older waiting head"

    await finish_with_report(env, "re-acquire after a snoop, older heads waiting", kind,
                             passed_heads)


# INTEGER HEADS ON THE BANK OF AN FADD STREAM

FADD_BANK = 3
FADD_REQUESTERS = 56
FADD_OPS = 64       # per FADD requester
INTEGER_LINES = 4
INTEGER_OPS = 32    # per integer requester

# WAIT OF A RESIDENT INTEGER HEAD
# With every line resident and no snoop, no ownership is lost, so the K ownerships of the
# response bound do not apply and a request waits only for the issue of the entries ahead
# of it. The oldest unissued entry is a chain head. It becomes ready at most four cycles
# after the FADD before it on its granule, and the bank hold then issues it at most 15
# cycles after the limits first hold it back. Each entry ahead therefore costs at most
# ISSUE_STEP cycles, and the request's own issue one more. Its answer then leaves within
# the hit path and the response term of the bound.
FADD_SPACING = 4
BANK_HOLD_WAIT = 15
ISSUE_STEP = FADD_SPACING + BANK_HOLD_WAIT


@cocotb.test()
async def test_integer_head_on_fadd_bank(dut):
    """A one-word FADD stream from 56 full windows on bank 3 and integer ADDs on four other
    resident lines, at the same bank, so every integer head competes with an FADD picked
    in every cycle."""
    env = await make_env(dut, NAME, seed=303, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    word = line_addr(40, 1, 8 * FADD_BANK)
    integers = [line_addr(41 + index, 1, 8 * FADD_BANK) for index in range(INTEGER_LINES)]
    for addr in integers:
        env.counter(addr)

    # FADD word set to 0.0 and every line resident before the stream
    await env.do(0, D.OP_SWAP, D.SIZE_64, word, 0)
    for addr in integers:
        await env.do(0, D.OP_LOAD, D.SIZE_64, addr)

    for requester in env.add_requesters(FADD_REQUESTERS, first=1, timeout=NO_RESEND):
        for _ in range(FADD_OPS):
            requester.push(D.OP_FADD, D.SIZE_64, word, FP64_ONE)
    for index, addr in enumerate(integers):
        requester = env.requester(80 + index, timeout=NO_RESEND)
        for step in range(INTEGER_OPS):
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1 + step)

    await finish_integer_heads(env, "integer heads on the bank of an FADD stream", integers)


async def finish_integer_heads(env, title, integers):
    def kind(request):
        if request.opc == D.OP_FADD:
            return "FADD"
        return "integer" if request.addr in integers and request.opc == D.OP_ADD else None

    waits = []

    def integer_waits():
        waits.extend(head_waits(env, integers))
        over = [wait for wait in waits if wait[0] > wait[1]]
        closest = max(waits, key=lambda wait: wait[0] / wait[1], default=None)
        text = f"{len(over)} of {len(waits)} integer ADDs over their issue bound"
        if closest is not None:
            text += f", closest {closest[0]} of {closest[1]} cycles with {closest[2]} ahead"
            env.log.info("closest integer ADD: %s", closest[3].history())
        return text

    await finish_with_report(env, title, kind, integer_waits)
    over = [wait for wait in waits if wait[0] > wait[1]]
    assert not over, (f"{len(over)} integer ADDs waited past their issue bound, first "
                      f"{over[0][0]} cycles against {over[0][1]} with {over[0][2]} ahead")


# INTEGER HEADS BESIDE FOUR FADD STREAMS ON ONE BANK
# Each FADD stream issues at most every four cycles on its own granule, so four of them on
# bank 3 can write its S12 slot in every cycle. That slot is the S10 slot of an integer
# atomic picked two cycles later, so an integer head on bank 3 finds its write slot taken
# for as long as the streams last, and only the bank hold lets it issue.

FADD_SETS = (36, 37, 38, 39)
STREAM_OPS = 128    # per FADD requester, so the streams outlast the response bound


@cocotb.test()
async def test_integer_head_beside_fadd_streams(dut):
    """Four one-word FADD streams on bank 3 of four lines, from 14 full windows each and
    longer than the response bound, and integer ADDs on four other resident lines at the
    same bank. Every integer ADD must be answered within its issue bound."""
    env = await make_env(dut, NAME, seed=304, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    words = [line_addr(set_index, 1, 8 * FADD_BANK) for set_index in FADD_SETS]
    integers = [line_addr(41 + index, 1, 8 * FADD_BANK) for index in range(INTEGER_LINES)]
    for addr in integers:
        env.counter(addr)

    # FADD words set to 0.0 and every line resident before the streams
    for word in words:
        await env.do(0, D.OP_SWAP, D.SIZE_64, word, 0)
    for addr in integers:
        await env.do(0, D.OP_LOAD, D.SIZE_64, addr)

    requesters = env.add_requesters(FADD_REQUESTERS, first=1, timeout=NO_RESEND)
    for index, requester in enumerate(requesters):
        for _ in range(STREAM_OPS):
            requester.push(D.OP_FADD, D.SIZE_64, words[index % len(words)], FP64_ONE)
    for index, addr in enumerate(integers):
        requester = env.requester(80 + index, timeout=NO_RESEND)
        for step in range(INTEGER_OPS):
            requester.push(D.OP_ADD, D.SIZE_64, addr, 1 + step)

    await finish_integer_heads(env, "integer heads beside four FADD streams", integers)


def head_waits(env, addresses):
    """Latency, bound and entries ahead of every answered request on these addresses. The
    entries ahead are the requests accepted before it and answered after its acceptance."""
    spans = []
    for request in env.finals:
        accepted = max(cycle for _, cycle in request.deliveries if cycle < request.final[0])
        spans.append((accepted, request.final[0], request))
    response_term = 64 * (MESH_CREDIT_DELAY + 1) + spec.HIT_LATENCY_TARGET
    waits = []
    for start, end, request in spans:
        if request.addr not in addresses or request.opc != D.OP_ADD:
            continue
        ahead = sum(1 for other_start, other_end, _ in spans
                    if other_start < start < other_end)
        waits.append((end - start, ISSUE_STEP * (ahead + 1) + response_term, ahead, request))
    return waits
