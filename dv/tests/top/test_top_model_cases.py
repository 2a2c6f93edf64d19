import random

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import Timer

from tb.defs import D
from tb.flits import REQ
from tb.links import TestFailure
from tb.scenarios import line_addr, make_env
from tb import spec

from model_replay import (Case, Replay, HOME_LATENCY, SHORT_TIMEOUT, common_checks,
                          response_bound, check_memory_expects, claim)

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1500)
NAME = "top_model_cases"
OPTIONS = BENCH["parameters"]

# CASE SETS
SET_OF = {"wb_discard": 21, "wb_ack_hold": 22, "req_order": 23, "msg_timeout_pin": 24,
          "alloc_bypass": 25, "seq_bypass": 26, "same_cycle_pin": 27, "forward": 28,
          "timeout_pin": 29, "snoop_pin": 30, "miss_skip": 31, "link_behind": 32,
          "copy_behind": 33, "record_veto": 34, "read_pin": 35, "end_guard": 36,
          "snoop_meets_lookup": 37, "snoop_veto": 38, "ack_gap": 39, "miss_new": 40,
          "wait_carry": 41}


def require(condition, message):
    if not condition:
        raise TestFailure(message)


async def start(dut, name, seed):
    # Hold reset and the clock low before the first edge, so that no checker samples
    # the random power-up value of rst_n.
    dut.rst_n.value = Immediate(0)
    dut.clk.value = Immediate(0)
    await Timer(1, unit="ns")
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    case = Case(name)
    replay = Replay(env, case, SET_OF[name])
    await replay.setup()
    return env, case, replay


async def finish(env, replay, lines, bound=True, protocol_errors=0):
    """The three checks of the requirements, the response bound where it applies, and the
    register checks that every case shares."""
    check_memory_expects(env, replay, lines)
    await common_checks(env, replay, protocol_errors)
    if bound:
        await env.finish(bound=response_bound(replay))
    else:
        await env.finish()


def initial_word(env, addr):
    return env.initial_memory.line(addr >> 6).read(addr % 64, 8)


def relative_old(env, request):
    require(request.final is not None, f"{request.describe()}: no final response")
    return (request.final[2] - initial_word(env, request.addr)) % (1 << 64)


# MESSAGE MODEL CASES

@cocotb.test()
async def test_mc1_wb_discard(dut):
    """A WRITEBACK of A held at the home node while a snoop of A is answered from the
    writeback slot and the other agent writes A. The late WRITEBACK must be discarded and
    still acknowledged, and a LOAD of A afterwards (which needs the WB_ACK) must see the
    agent's write."""
    env, case, replay = await start(dut, "wb_discard", seed=101)
    replay.place(0)
    await replay.run_steps(case.body)
    await env.drain()
    line_a = replay.line("A")
    writebacks = replay.writebacks(line_a)
    require(len(writebacks) == 1, f"{len(writebacks)} WRITEBACKs of line A, one expected")
    arrived, fields = writebacks[0]
    acks = [cycle for cycle, f in replay.hgnt_log
            if f["type"] == D.HGNT_WB_ACK and f["tag"] == fields["tag"] and cycle > arrived]
    require(acks, "no WB_ACK reached the unit for the late WRITEBACK of line A")
    require(env.home.discarded_writebacks == 1,
            f"{env.home.discarded_writebacks} WRITEBACKs discarded, one expected")
    load = replay.requester(1).send(0, 0, D.OP_LOAD, D.SIZE_64, replay.addr("A"))
    await env.run(until=lambda: load.final is not None, max_cycles=4000, what="LOAD of A")
    claim(replay, [r"expect wb_ack line=A$"])
    await finish(env, replay, [replay.lines])


@cocotb.test()
async def test_mc2_wb_ack_hold(dut):
    """A snoop of A is held on s_snp while the unit evicts A. The home withholds WB_ACK,
    the unit must not acquire A again before it, and the snoop is answered from the
    writeback slot once it arrives."""
    env, case, replay = await start(dut, "wb_ack_hold", seed=102)
    replay.place(0)
    await replay.run_steps(case.body)
    await env.drain()
    line_a = replay.line("A")
    writebacks = replay.writebacks(line_a)
    require(writebacks, "line A was never written back")
    arrived, fields = writebacks[0]
    answers = replay.snoop_answers(line_a)
    require(len(answers) == 1, f"{len(answers)} answers to the snoop of line A")
    acks = [cycle for cycle, f in replay.hgnt_log
            if f["type"] == D.HGNT_WB_ACK and f["tag"] == fields["tag"] and cycle > arrived]
    require(acks, "no WB_ACK for the WRITEBACK of line A")
    # The home model answers in the cycle that takes the last beat of the snoop answer.
    require(acks[0] >= answers[0][0], f"WB_ACK of line A at cycle {acks[0]} before the snoop "
                                      f"answer at cycle {answers[0][0]}")
    require(answers[0][3] is not None, "CLEAN_INV on line A, dirty in its writeback slot, was "
                                       "answered without data")
    require(answers[0][3] == replay.writeback_image(line_a),
            "the snoop answer for line A differs from its WRITEBACK data")
    early = [cycle for cycle in replay.acquires(line_a) if arrived < cycle <= acks[0]]
    require(not early, f"ACQUIRE_UNIQUE of line A at cycles {early}, before the WB_ACK of "
                       f"its WRITEBACK at cycle {acks[0]}")
    claim(replay, [r"expect wb_ack line=A only after", r"response bound"])
    await finish(env, replay, [replay.lines])


@cocotb.test()
async def test_mc3_req_order(dut):
    """A resent copy delivered after a later flit that acknowledges its sequence is
    answered PROTOCOL_ERROR, which the requester rule ignores. Then a random run with
    drops, echoes and short resend timers checks that the testbench mesh never delivers
    a copy behind a flit whose ack passed it."""
    env, case, replay = await start(dut, "req_order", seed=103)
    replay.place(0)
    await replay.run_steps(case.body)
    await env.drain()
    await env.run(cycles=40)
    late = replay.requester(0).late_errors
    require(len(late) == 1 and late[0][1].seq == 0,
            f"late copy of rid 0 seq 0: {len(late)} PROTOCOL_ERROR answers, one expected")
    original = late[0][1]
    require(original.final[1] == D.ST_OK, "the original of rid 0 seq 0 was not answered OK")

    # RANDOM RUN
    deliveries = []
    drive = env.s_req.drive

    def logged(cycle, flit):
        outcome = drive(cycle, flit)
        if flit is not None and outcome == "sent":
            deliveries.append(REQ.unpack(flit))
        return outcome

    env.s_req.drive = logged
    env.req_faults.drop_rate = 0.03
    env.rsp_faults.drop_rate = 0.03
    rng = random.Random(103)
    addresses = [line_addr(SET_OF["req_order"], 10 + index, 8 * index) for index in range(3)]
    requesters = env.add_requesters(4, first=10, timeout=90, echo=0.2)
    for requester in requesters:
        for _ in range(30):
            requester.push(D.OP_ADD, D.SIZE_64, rng.choice(addresses), rng.randrange(1, 99))
    for addr in addresses:
        env.counter(addr)
    await env.drain()
    env.set_fabric_faults(0.0, 0.0)
    overtaken = []
    for requester in requesters:
        acked = None
        for fields in (f for f in deliveries if f["rid"] == requester.rid):
            if fields["opc"] == D.OP_SYNC:
                continue
            if fields["opc"] != D.OP_ACK and acked is not None:
                distance = (acked - fields["seq"]) % (1 << D.SEQ_W)
                if 0 < distance < 128:
                    overtaken.append((requester.rid, fields["seq"], acked))
            if acked is None or 0 < (fields["ack"] - acked) % (1 << D.SEQ_W) < 128:
                acked = fields["ack"]
    require(not overtaken, f"the mesh delivered copies behind acks that passed them: "
                           f"{overtaken[:5]}")
    require(env.stats["timeouts"] > 0, "the random run made no resend")
    claim(replay, [r"PROTOCOL_ERROR for the late copy", r"never delivers this order"])
    await finish(env, replay, [replay.lines], protocol_errors=1)


@cocotb.test()
async def test_mc4_timeout_keeps_buffer(dut):
    """Two ADDs wait on a miss whose grant is held past the miss timeout. Both are answered
    RETRY, the late grant is accepted without a home-channel error, and the resends
    execute once each. The response bound does not apply, because the specification's
    bound assumes no miss timeout."""
    env, case, replay = await start(dut, "msg_timeout_pin", seed=104)
    replay.place(0)
    await replay.run_steps(case.body)
    await env.drain()
    status = await env.read_reg("IRQ_STATUS")
    require(status >> spec.IRQ["MISS_TIMEOUT"] & 1, f"IRQ_STATUS {status:#x} without "
                                                    f"MISS_TIMEOUT")
    require(not status >> spec.IRQ["HOME_ERR"] & 1, f"IRQ_STATUS {status:#x} shows HOME_ERR "
                                                    f"for the late grant")
    for rid in (0, 1):
        request = replay.requests[(rid, 0)]
        require(request.retries, f"rid {rid} seq 0 was never answered RETRY")
        require(request.final is not None and request.final[1] == D.ST_OK,
                f"rid {rid} seq 0: final {request.final}, OK expected")
    retries = await env.read_reg("RETRY_COUNT")
    require(retries == 2, f"RETRY_COUNT {retries}, two RETRY responses were seen")
    claim(replay, [r"no protocol error logged", r"status=OK"])
    env.bound_skipped = "a miss timeout is provoked"
    await finish(env, replay, [replay.lines], bound=False)


# PIPELINE MODEL CASES

@cocotb.test()
async def test_mc5_alloc_bypass(dut):
    """Two ADDs to a missing line A in consecutive cycles from two requesters. Both must
    join one chain and execute in arrival order. The consecutive cycles are forced at
    the ports, so there is no sweep."""
    env, case, replay = await start(dut, "alloc_bypass", seed=105)
    replay.place(0)
    await replay.run_steps(case.body)
    await env.drain()
    first = replay.requests[(0, 0)]
    second = replay.requests[(1, 0)]
    require(first.sends[0] + 1 == second.sends[0],
            f"the pair left at cycles {first.sends[0]} and {second.sends[0]}")
    require(relative_old(env, first) == 0 and relative_old(env, second) == 1,
            f"old values {relative_old(env, first)} and {relative_old(env, second)} above "
            f"the initial word, 0 and 1 expected")
    require(env.home.acquires == 1, f"{env.home.acquires} ACQUIRE_UNIQUE for one line")
    claim(replay, [r"expect responses rid=0 seq=0 old=0 and rid=1 seq=0 old=1"])
    await finish(env, replay, [replay.lines])


@cocotb.test()
async def test_mc6_seq_bypass(dut):
    """An ADD to resident A and its copy one cycle later. The copy must be merged (or
    replayed), never executed again. The consecutive cycles are forced at the ports."""
    env, case, replay = await start(dut, "seq_bypass", seed=106)
    replay.place(0)
    await replay.run_steps(case.body)
    await env.drain()
    await env.run(cycles=40)
    request = replay.requests[(0, 1)]
    cycles = [cycle for _, cycle in request.deliveries]
    require(len(cycles) == 2 and cycles[1] == cycles[0] + 1,
            f"original and copy delivered at cycles {cycles}")
    require(all(r[1:] == request.final[1:] for r in request.responses),
            f"responses differ: {request.responses}")
    claim(replay, [r"expect one execution", r"identical if two arrive"])
    await finish(env, replay, [replay.lines])


@cocotb.test()
async def test_mc7_same_cycle_pin(dut):
    """With one usable way holding idle line A, an ADD to B (victim pick of A's way) and an
    ADD to A (hit that must pin the way) meet. The victim pick happens a few cycles after
    B's flit, and s_req carries one flit per cycle, so the ports cannot force the
    colliding cycle. The test sweeps A's offset G from -3 to 8 cycles after B (the case
    file lists 0 to 3), each time on fresh lines A and B of the same set. A write to a way
    whose line is not held shows in the final image and in the home node's check of
    clean data, and the bound checkers run with assertions on."""
    env, case, replay = await start(dut, "same_cycle_pin", seed=107)
    lines = []

    async def keep(iteration, value):
        lines.append(dict(replay.lines))

    await replay.run_case(sweep=("G", range(-3, 9)), after_iteration=keep)
    claim(replay, [r"no write to a way unless"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc8_forward(dut):
    """Three ADDs to resident A in consecutive cycles from three requesters. Each must see
    the previous one's result through forwarding. Forced at the ports."""
    env, case, replay = await start(dut, "forward", seed=108)
    replay.place(0)
    await replay.run_steps(case.body)
    await env.drain()
    group = [replay.requests[(0, 1)], replay.requests[(1, 0)], replay.requests[(2, 0)]]
    order = sorted(group, key=lambda r: r.deliveries[0][0])
    sends = [r.sends[0] for r in order]
    require(sends[1] == sends[0] + 1 and sends[2] == sends[1] + 1,
            f"the ADDs left at cycles {sends}, consecutive expected")
    olds = [relative_old(env, r) for r in order]
    require(olds == [0, 1, 2], f"old values {olds} above the initial word in allocation "
                               f"order, [0, 1, 2] expected")
    claim(replay, [r"old=0 then old=1 then old=2"])
    await finish(env, replay, [replay.lines])


@cocotb.test()
async def test_mc9_timeout_pin(dut):
    """With one usable way, a miss on A times out while its grant is held. The way must
    stay reserved for A, so no ACQUIRE_UNIQUE of B leaves before A's late grant has
    arrived. The case is replayed as written, then the moment of the late grant is swept
    from 4 cycles before to 4 cycles after the miss timeout of A, because the cycle in
    which the timeout fires cannot be seen at the ports. The response bound does not
    apply, because the specification's bound assumes no miss timeout."""
    env, case, replay = await start(dut, "timeout_pin", seed=109)
    env.bound_skipped = "a miss timeout is provoked"
    lines = []
    timed_out = []

    # Hold the late grant long enough for B to ask for the way, as in the model trace.
    replay.pause_before["release grant"] = 100

    def check_order(where):
        line_a = replay.line("A")
        acquired = replay.acquires(line_a)
        require(acquired, f"{where}: no ACQUIRE_UNIQUE of line A")
        tag = [f["tag"] for c, f in replay.hreq_log
               if f["type"] == D.HREQ_ACQUIRE and f["line"] == line_a][0]
        granted = [cycle for cycle, f in replay.hgnt_log
                   if f["type"] == D.HGNT_GRANT and f["tag"] == tag and f["beat"] == 1
                   and cycle > acquired[0]]
        require(granted, f"{where}: the late grant of line A never reached the unit")
        early = [cycle for cycle in replay.acquires(replay.line("B")) if cycle <= granted[0]]
        require(not early, f"{where}: ACQUIRE_UNIQUE of line B at {early}, before the late "
                           f"grant of line A at cycle {granted[0]}")

    replay.place(0)
    await replay.run_steps(case.body)
    await env.drain()
    check_order("case as written")
    lines.append(dict(replay.lines))

    # SWEEP OF THE LATE GRANT AROUND THE TIMEOUT
    for iteration, offset in enumerate(range(-4, 5), start=1):
        replay.place(iteration)
        line_a = replay.line("A")
        replay.held_grants[line_a] = []
        original = replay.requester(0).send(replay.seq(0, 0), replay.seq(0, 0), D.OP_ADD,
                                            D.SIZE_64, replay.addr("A"), 1)
        await env.run(until=lambda: replay.acquires(line_a), max_cycles=2000,
                      what="ACQUIRE_UNIQUE of A")
        acquired = replay.acquires(line_a)[-1]
        second = replay.requester(1).send(replay.seq(1, 0), replay.seq(1, 0), D.OP_ADD,
                                          D.SIZE_64, replay.addr("B"), 1)
        due = acquired + SHORT_TIMEOUT + offset
        await env.run(until=lambda: env.cycle >= due and replay.held_grants[line_a],
                      max_cycles=4000, what="grant due")
        replay.release_grant(line_a)
        await env.run(until=lambda: original.final is not None or (
            original.retries and not replay.requester(0).send_queue), max_cycles=4000,
            what="answer to A")
        if original.final is None:
            timed_out.append(offset)
            replay.requester(0).resend(original)
        await env.run(until=lambda: original.final is not None and second.final is not None,
                      max_cycles=6000, what="both answered")
        check_order(f"late grant {offset:+d} cycles from the timeout")
        lines.append(dict(replay.lines))
    env.log.info("late grant offsets answered RETRY: %s", timed_out)
    require(timed_out and len(timed_out) < 9, f"the sweep did not straddle the timeout "
                                              f"(RETRY at offsets {timed_out})")
    claim(replay, [r"no ACQUIRE_UNIQUE for line=B before"])
    await finish(env, replay, lines, bound=False)


@cocotb.test()
async def test_mc10_snoop_pin(dut):
    """With one usable way holding idle line A, INV_RET_DIRTY on A and a miss on B meet.
    A way being read out for a snoop must not become B's victim, so A is answered once
    and never written back. The snoop match and the victim pick are internal cycles, so
    the test sweeps B's request from 3 cycles before to 8 cycles after the snoop. When B
    comes first, the victim pick may legally take A first, and the snoop is then answered
    from the writeback slot with the WRITEBACK still sent, so the check that A is never
    written back is applied from the case's own timing (B one cycle after the snoop)
    onwards. On every offset A is answered exactly once, with its data, and any
    WRITEBACK of A carries the same data."""
    env, case, replay = await start(dut, "snoop_pin", seed=110)
    lines = []
    outcomes = []

    def timing(step):
        return replay.variable["G"] if step.words[0] == "req" else None

    async def check(iteration, offset):
        line_a = replay.line("A")
        await env.run(until=lambda: not env.home.snoops, max_cycles=4000, what="snoop answer")
        answers = replay.snoop_answers(line_a)
        require(len(answers) == 1, f"offset {offset}: {len(answers)} answers for line A")
        require(answers[0][3] is not None, f"offset {offset}: INV_RET_DIRTY on A answered "
                                           f"without data")
        writebacks = replay.writebacks(line_a)
        require(len(writebacks) <= 1, f"offset {offset}: {len(writebacks)} WRITEBACKs of A")
        for _, fields in writebacks:
            data, poison = answers[0][3].beat(0)
            require((fields["data"], fields["poison"]) == (data, poison),
                    f"offset {offset}: WRITEBACK of A differs from the snoop answer")
        if offset >= 1:
            require(not writebacks, f"offset {offset}: line A was written back after its "
                                    f"snoop was taken")
        outcomes.append((offset, len(writebacks)))
        lines.append(dict(replay.lines))

    await replay.run_case(timing=timing, sweep=("G", range(-3, 9)), after_iteration=check)
    env.log.info("WRITEBACKs of A per offset: %s", outcomes)
    claim(replay, [r"exactly one snoop response for line=A and no WRITEBACK"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc11_miss_skip(dut):
    """With one usable way holding A, a miss on B waits for a way while a CLEAN_INV takes A
    and a new ADD to A arrives, so A's chain must acquire its own pinned way again. The
    miss arbiter must not wait on B's head. The snoop is swept from 2 cycles before to 5
    cycles after B's request (the case has it in B's cycle, with A one cycle later),
    because the snoop match and A's lookup are internal cycles."""
    env, case, replay = await start(dut, "miss_skip", seed=111)
    lines = []

    def timing(step):
        return replay.variable["G"] if step.words[0] == "snoop" else None

    async def keep(iteration, value):
        lines.append(dict(replay.lines))

    await replay.run_case(timing=timing, sweep=("G", range(-2, 6)), after_iteration=keep)
    claim(replay, [r"response bound"])
    await finish(env, replay, lines)


# REGISTERED PIPELINE CASES

def request_at(replay, rid, seq):
    return replay.requests[(rid, replay.seq(rid, seq))]


def word_in(image, env, addr):
    return (image.read(addr % 64, 8) - initial_word(env, addr)) % (1 << 64)


@cocotb.test()
async def test_mc14_link_behind(dut):
    """Two ADDs to a missing line A from two requesters, the second G cycles behind. The
    second must join the chain of the first, so A is acquired once and the ADDs run in
    arrival order. The case lists G from 1 to 3, and the test sweeps 1 to 8 because the
    I2 compare sits behind the RTL's ingress stages."""
    env, case, replay = await start(dut, "link_behind", seed=114)
    lines = []

    async def check(iteration, offset):
        line_a = replay.line("A")
        acquired = replay.acquires(line_a)
        require(len(acquired) == 1, f"offset {offset}: {len(acquired)} ACQUIRE_UNIQUE of A")
        olds = [relative_old(env, request_at(replay, rid, 0)) for rid in (0, 1)]
        require(olds == [0, 1], f"offset {offset}: old values {olds} above the initial "
                                f"word, [0, 1] expected")
        lines.append(dict(replay.lines))

    await replay.run_case(sweep=("G", range(1, 9)), after_iteration=check)
    claim(replay, [r"exactly one ACQUIRE_UNIQUE for line=A$",
                   r"rid=0 seq=0 old=0 and rid=1 seq=0 old=1"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc15_copy_behind(dut):
    """An ADD to resident A and its copy G cycles behind. The copy must be merged or
    replayed, never executed again. The case lists G from 1 to 3, and the test sweeps 1
    to 8."""
    env, case, replay = await start(dut, "copy_behind", seed=115)
    lines = []

    async def check(iteration, offset):
        await env.run(cycles=40)
        request = request_at(replay, 0, 1)
        require(len(request.deliveries) == 2, f"offset {offset}: {len(request.deliveries)} "
                                              f"copies delivered, two expected")
        require(all(r[1:] == request.final[1:] for r in request.responses),
                f"offset {offset}: responses differ: {request.responses}")
        lines.append(dict(replay.lines))

    await replay.run_case(sweep=("G", range(1, 9)), after_iteration=check)
    claim(replay, [r"expect one execution", r"identical if two arrive"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc7_record_veto(dut):
    """With one usable way holding idle line A, an ADD to B (victim pick of A's way) and an
    ADD to A G cycles later (allocating hit on that way) meet. The pick must not take the
    way of an allocating I3 record, and a hit that loses the way must miss. The case lists
    G from 0 to 8, and the test sweeps -3 to 12. A write to a way whose line is not held
    shows in the final image and in the home node's check of clean data, and the bound
    checkers run with assertions on."""
    env, case, replay = await start(dut, "record_veto", seed=117)
    lines = []

    async def keep(iteration, value):
        lines.append(dict(replay.lines))

    await replay.run_case(sweep=("G", range(-3, 13)), after_iteration=keep)
    claim(replay, [r"no write to a way unless"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc13_read_pin(dut):
    """With one usable way holding idle line A, INV_RET_DIRTY on A and an ADD to A G cycles
    later meet, so the snoop read-out and the lookup of the ADD share a way. The chain must
    acquire A again and leave the way unpinned once it is answered. A pinned INV way shows
    at the ports as a set with no usable way, so after each iteration an ADD to B must
    miss, take the way and be answered. The case lists G from 0 to 12, and the test sweeps
    -2 to 16."""
    env, case, replay = await start(dut, "read_pin", seed=113)
    probe = replay.requester(9)
    lines = []

    async def check(iteration, offset):
        line_a = replay.line("A")
        await env.run(until=lambda: not env.home.snoops, max_cycles=4000, what="snoop answer")
        answers = replay.snoop_answers(line_a)
        require(len(answers) == 1, f"offset {offset}: {len(answers)} answers for line A")
        request = probe.send(iteration, iteration, D.OP_ADD, D.SIZE_64, replay.addr("B"), 1)
        await env.run(until=lambda: request.final is not None, max_cycles=2000,
                      what=f"ADD to B after offset {offset}")
        require(request.final[1] == D.ST_OK, f"offset {offset}: ADD to B answered "
                                             f"{request.final[1]}")
        await env.drain()
        outcomes.append((offset, len(replay.acquires(line_a))))
        lines.append(dict(replay.lines))

    outcomes = []
    await replay.run_case(sweep=("G", range(-2, 17)), after_iteration=check)
    env.log.info("ACQUIRE_UNIQUE of A per offset: %s", outcomes)
    require({count for _, count in outcomes} == {1, 2}, f"the sweep did not straddle the "
                                                       f"snoop ({outcomes})")
    claim(replay, [r"no chain pin on an INV way", r"response bound"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc16_end_guard(dut):
    """Two ADDs to resident idle A, the second G cycles behind the first, so it reaches the
    line CAM around the cycle the first one's chain ends. The second must either join the
    live chain or start a new one, and both run in arrival order within the response
    bound. The case lists G from 6 to 24, and the test sweeps 2 to 30."""
    env, case, replay = await start(dut, "end_guard", seed=116)
    lines = []

    async def check(iteration, offset):
        first, second = (request_at(replay, rid, 0) for rid in (1, 2))
        olds = [relative_old(env, first), relative_old(env, second)]
        require(olds == [0, 1], f"offset {offset}: old values {olds} above the initial "
                                f"word, [0, 1] expected")
        margins.append(second.deliveries[0][1] - first.final[0])
        lines.append(dict(replay.lines))

    margins = []
    await replay.run_case(sweep=("G", range(2, 31)), after_iteration=check)
    env.log.info("second ADD delivered this many cycles after the first answer: %s", margins)
    require(min(margins) < 0 < max(margins), f"the sweep did not straddle the first answer "
                                             f"({margins})")
    claim(replay, [r"rid=1 seq=0 old=0 and rid=2 seq=0 old=1", r"response bound"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc17_snoop_meets_lookup(dut):
    """An ADD to resident idle A and INV_RET_DIRTY on A G cycles later. If the snoop answer
    holds A without the ADD, the snoop took the idle line, and the ADD must then wait for
    A to be acquired again. The case lists G from 0 to 5, and the test sweeps -4 to 12."""
    env, case, replay = await start(dut, "snoop_meets_lookup", seed=118)
    lines = []
    outcomes = []

    async def check(iteration, offset):
        line_a = replay.line("A")
        await env.run(until=lambda: not env.home.snoops, max_cycles=4000, what="snoop answer")
        answers = replay.snoop_answers(line_a)
        require(len(answers) == 1 and answers[0][3] is not None,
                f"offset {offset}: INV_RET_DIRTY on A gave {answers}")
        taken = word_in(answers[0][3], env, replay.addr("A"))
        require(taken in (0, 1), f"offset {offset}: the snoop answer holds {taken} ADDs")
        request = request_at(replay, 1, 0)
        acquired = replay.acquires(line_a)
        if taken == 0:
            require(len(acquired) == 2 and request.final[0] > acquired[-1],
                    f"offset {offset}: the snoop answer holds no ADD, and the ADD was "
                    f"answered at cycle {request.final[0]} with ACQUIRE_UNIQUE of A at "
                    f"{acquired}")
        outcomes.append((offset, taken))
        lines.append(dict(replay.lines))

    await replay.run_case(sweep=("G", range(-4, 13)), after_iteration=check)
    env.log.info("ADDs in the snoop answer per offset: %s", outcomes)
    claim(replay, [r"no ADD on line=A issued after the snoop"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc20_snoop_veto(dut):
    """With one usable way holding idle line A, an ADD to B (victim pick of A's way) and
    INV_RET_DIRTY on A G cycles later meet. Exactly one read-out of A may run. When the
    victim pick wins, A is written back and the snoop is answered from the writeback slot.
    When the snoop wins, A is never written back. Both read-outs carry the same clean
    data here, so at the ports the test requires one snoop answer with data, at most one
    WRITEBACK of A with the same data, and a clean home image, and it leaves the read-out
    count to the bound checkers. The case lists G from 0 to 8, and the test sweeps -3 to
    12."""
    env, case, replay = await start(dut, "snoop_veto", seed=120)
    lines = []
    outcomes = []

    async def check(iteration, offset):
        line_a = replay.line("A")
        await env.run(until=lambda: not env.home.snoops, max_cycles=4000, what="snoop answer")
        answers = replay.snoop_answers(line_a)
        require(len(answers) == 1, f"offset {offset}: {len(answers)} answers for line A")
        require(answers[0][3] is not None, f"offset {offset}: INV_RET_DIRTY on A answered "
                                           f"without data")
        writebacks = replay.writebacks(line_a)
        require(len(writebacks) <= 1, f"offset {offset}: {len(writebacks)} WRITEBACKs of A")
        data, poison = answers[0][3].beat(0)
        for _, fields in writebacks:
            require((fields["data"], fields["poison"]) == (data, poison),
                    f"offset {offset}: WRITEBACK of A differs from the snoop answer")
        outcomes.append((offset, len(writebacks)))
        lines.append(dict(replay.lines))

    await replay.run_case(sweep=("G", range(-3, 13)), after_iteration=check)
    env.log.info("WRITEBACKs of A per offset: %s", outcomes)
    claim(replay, [r"exactly one read-out of line=A"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc21_ack_gap(dut):
    """With two usable ways, a miss on A must be acknowledged once, so A is acquired once.
    The case is replayed as written, then with an ADD to B of the same set G cycles behind
    A for G from 1 to 6, so that another candidate is presented in the cycles after A's
    acknowledge."""
    env, case, replay = await start(dut, "ack_gap", seed=121)
    lines = []

    def check(where, names):
        for name in names:
            acquired = replay.acquires(replay.line(name))
            require(len(acquired) == 1, f"{where}: {len(acquired)} ACQUIRE_UNIQUE of {name}")

    await replay.run_case()
    check("case as written", ["A"])
    lines.append(dict(replay.lines))

    # SECOND MISS BEHIND A
    for iteration, offset in enumerate(range(1, 7), start=1):
        replay.place(iteration)
        start_cycle = env.cycle + 4
        first = second = None

        def send_a():
            nonlocal first
            first = replay.requester(0).send(replay.seq(0, 0), replay.seq(0, 0), D.OP_ADD,
                                             D.SIZE_64, replay.addr("A"), 1)

        def send_b(seq=iteration - 1):
            nonlocal second
            second = replay.requester(1).send(seq, seq, D.OP_ADD, D.SIZE_64,
                                              replay.addr("B"), 1)

        env.at(start_cycle, send_a)
        env.at(start_cycle + offset, send_b)
        await env.run(cycles=offset + 5)
        await env.drain()
        require(first.final[1] == D.ST_OK and second.final[1] == D.ST_OK,
                f"offset {offset}: answers {first.final} and {second.final}")
        check(f"B {offset} cycles behind A", ["A", "B"])
        lines.append(dict(replay.lines))
    claim(replay, [r"exactly one ACQUIRE_UNIQUE for line=A$"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc22_miss_new(dut):
    """With one usable way, B's miss evicts A and the home node keeps back the WB_ACK of
    A's WRITEBACK. A new ADD to A must not acquire A before that WB_ACK. The new ADD is
    sent G cycles after B is answered, for G from 0 to 4, because its miss must meet the
    first cycle in which a miss is presented."""
    env, case, replay = await start(dut, "miss_new", seed=122)
    lines = []
    split = next(index for index, step in enumerate(case.body)
                 if step.words == ["req"] and step.fields["seq"] == "1")

    for iteration, gap in enumerate(range(5)):
        replay.place(iteration)
        await replay.run_steps(case.body[:split])
        await env.run(cycles=gap + 1)
        await replay.run_steps(case.body[split:])
        await env.drain()
        line_a = replay.line("A")
        held, released = replay.wb_ack_windows[line_a]
        early = [cycle for cycle in replay.acquires(line_a) if held < cycle <= released]
        require(not early, f"gap {gap}: ACQUIRE_UNIQUE of A at {early}, while its WRITEBACK "
                           f"waited for WB_ACK from cycle {held} to {released}")
        require(replay.acquires(line_a)[-1] > released,
                f"gap {gap}: A was not acquired again after its WB_ACK")
        lines.append(dict(replay.lines))
    claim(replay, [r"no ACQUIRE_UNIQUE for line=A while the WRITEBACK"])
    await finish(env, replay, lines)


@cocotb.test()
async def test_mc23_wait_carry(dut):
    """A miss on A times out and its ADD is answered RETRY while the grant is held, then
    INV_RET_DIRTY on A meets the PEND way with no chain, and the resend and five more ADDs
    start a chain. At most four of them may run between the fill and the snoop answer.
    The five ADDs are swept from 0 to 8 cycles behind the resend. The response bound
    does not apply, because the specification's bound assumes no miss timeout."""
    env, case, replay = await start(dut, "wait_carry", seed=123)
    env.bound_skipped = "a miss timeout is provoked"
    lines = []
    outcomes = []

    for iteration, offset in enumerate(range(9)):
        replay.place(iteration)
        await replay.run_steps(case.body,
                               lambda step: int(step.cycle) + offset if step.cycle else None)
        await env.drain()
        line_a = replay.line("A")
        answers = replay.snoop_answers(line_a)
        require(len(answers) == 1 and answers[0][3] is not None,
                f"offset {offset}: INV_RET_DIRTY on A gave {answers}")
        taken = word_in(answers[0][3], env, replay.addr("A"))
        require(taken <= D.HOLD_OPS, f"offset {offset}: the snoop answer holds {taken} ADDs, "
                                     f"at most {D.HOLD_OPS} expected")
        outcomes.append((offset, taken))
        lines.append(dict(replay.lines))
    env.log.info("ADDs in the snoop answer per offset: %s", outcomes)
    claim(replay, [r"at most 4 adds issued after the snoop matched"])
    await finish(env, replay, lines, bound=False)


# LINK AND HOME PROTOCOL REVIEW

def barrier_operand(bar, generation):
    return bar | generation << 8


@cocotb.test()
async def test_sr1_credit_sync_under_drops(dut):
    """Barrier releases on m_evt with 30% of events dropped or corrupted, together with
    drops on s_req and m_rsp. Every dropped event loses its credit, so after four the
    unit can send no event unless its SYNC flits recover them. Every RELEASE the barrier
    model expects must leave the unit exactly once."""
    dut.rst_n.value = Immediate(0)
    dut.clk.value = Immediate(0)
    await Timer(1, unit="ns")
    env = await make_env(dut, NAME, seed=121, options=OPTIONS)
    barriers = range(8)
    for bar in barriers:
        await env.stage_barrier(bar, 2)

    sent = []
    sample = env.m_evt.sample

    def watched():
        if int(dut.m_evt_valid.value):
            flit = dut.m_evt_flit.value.to_unsigned()
            kind = flit >> D.EVT_KIND_LSB & 3
            if kind == D.EVT_RELEASE:
                sent.append((flit >> D.EVT_BAR_LSB & 0xFF, flit >> D.EVT_GEN_LSB & 0xFF))
        return sample()

    env.m_evt.sample = watched
    env.req_faults.drop_rate = 0.05
    env.rsp_faults.drop_rate = 0.1
    env.evt_faults.drop_rate = 0.25
    env.evt_faults.flip_rate = 0.05
    requesters = env.add_requesters(16, timeout=400)
    expected = []
    for generation in range(6):
        for bar in barriers:
            for requester in requesters[2 * bar:2 * bar + 2]:
                requester.push(D.OP_BAR_ARRIVE, D.SIZE_32, 0, barrier_operand(bar, generation))
            expected.append((bar, generation))
        await env.drain()
    await env.run(until=lambda: len(sent) >= len(expected), max_cycles=4000,
                  what="every RELEASE sent")
    await env.run(cycles=200)
    lost = env.evt_faults.dropped + env.evt_faults.flipped
    require(lost > spec.EVT_CREDITS, f"only {lost} events lost, too few to need a SYNC")
    require(sorted(sent) == sorted(expected),
            f"RELEASE flits sent {len(sent)}, {len(expected)} expected; missing "
            f"{sorted(set(expected) - set(sent))[:4]}, extra or repeated "
            f"{[item for item in sent if sent.count(item) > 1 or item not in expected][:4]}")
    require(env.m_evt.syncs >= 1, "no SYNC reached the testbench on m_evt")
    require(env.m_rsp.syncs >= 1, "no SYNC reached the testbench on m_rsp")
    require(env.s_req.sync_sent >= 1, "the testbench never needed an s_req SYNC")
    await env.finish()


@cocotb.test()
async def test_sr2_fast_grant_dirty_victim(dut):
    """Grants one to three cycles after the acquire, into ways whose dirty victims are
    still to be read out. Thirty-two lines of one set are updated by eight requesters,
    so nearly every miss evicts a dirty line. A fill written before its victim's
    read-out shows as a lost update in the counters and the final image."""
    dut.rst_n.value = Immediate(0)
    dut.clk.value = Immediate(0)
    await Timer(1, unit="ns")
    env = await make_env(dut, NAME, seed=122, options=OPTIONS, home_latency=(1, 3))
    addresses = [line_addr(46, 1 + tag, 8 * (tag % 8)) for tag in range(32)]
    for addr in addresses:
        env.counter(addr)
    requesters = env.add_requesters(8, timeout=8000)
    rng = random.Random(122)
    for index, requester in enumerate(requesters):
        for step in range(24):
            requester.push(D.OP_ADD, D.SIZE_64, addresses[(index * 5 + step * 3) % 32],
                           rng.randrange(1, 1 << 12))
    await env.drain()
    require(env.home.writebacks >= 32, f"only {env.home.writebacks} WRITEBACKs, the set "
                                       f"did not thrash")
    await env.finish()
