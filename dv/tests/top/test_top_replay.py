import cocotb

from tb.defs import D
from tb.flits import REQ
from tb.links import TestFailure
from tb.scenarios import line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=600)
NAME = "top_replay"
OPTIONS = BENCH["parameters"]

REPLAY_BACKLOG = 4  # replays held inside the unit once m_rsp has no credit


def send_ack(raw, ack, seq):
    """An ACK flit whose sequence field is set. Only its ack field may have an effect."""
    raw.send_queue.append((REQ.pack(rid=raw.rid, seq=seq, ack=ack, opc=D.OP_ACK), "ack"))


def expect_responses(requests, counts, what):
    for request, count in zip(requests, counts):
        seen = len(request.responses)
        if seen != count:
            raise TestFailure(f"{what}: {request.describe()} has {seen} responses, expected "
                              f"{count} ({request.history()})")


async def flits_delivered(env, raw):
    await env.run(until=lambda: not raw.send_queue, max_cycles=2000, what="flits sent")
    await env.run(cycles=100)


async def original_adds(env, raw, count, addr):
    requests = [raw.send(seq, 0, D.OP_ADD, D.SIZE_64, addr + 8 * seq, seq + 1)
                for seq in range(count)]
    await env.run(until=lambda: all(r.final is not None for r in requests), max_cycles=4000,
                  what="original ADDs")
    return requests


@cocotb.test()
async def test_ack_flit_sends_nothing(dut):
    """ACK flits whose sequence field names a DONE slot, with a stale ack and with an ack
    that releases the slots below it, get no response. Resends of the DONE slots that
    stay open are replayed once each."""
    env = await make_env(dut, NAME, seed=71, options=OPTIONS)
    raw = env.raw(9)
    requests = await original_adds(env, raw, 4, line_addr(40, 1))
    expect_responses(requests, [1, 1, 1, 1], "original ADDs")

    # stale ack, sequence field on every DONE slot and on a FREE one
    for seq in range(6):
        send_ack(raw, 0, seq)
    await flits_delivered(env, raw)
    expect_responses(requests, [1, 1, 1, 1], "ACK flits with a stale ack")

    # ack releases sequences 0 and 1, sequence field on the DONE slots left
    send_ack(raw, 2, 3)
    send_ack(raw, 2, 2)
    await flits_delivered(env, raw)
    expect_responses(requests, [1, 1, 1, 1], "ACK flits that release two slots")

    # the open DONE slots still replay
    raw.resend(requests[2])
    raw.resend(requests[3])
    await flits_delivered(env, raw)
    expect_responses(requests, [1, 1, 2, 2], "resends of the open DONE slots")

    raw.send_ack(4)
    await env.finish()


@cocotb.test()
async def test_new_request_behind_stalled_replays(dut):
    """With m_rsp credits withheld, resends of a DONE sequence spend every credit and back
    up inside the unit. A NEW request that executes meanwhile, and an ACK flit, must still
    get exactly one response and none once credits come back."""
    env = await make_env(dut, NAME, seed=72, options=OPTIONS)
    raw = env.raw(11)
    addr = line_addr(41, 1)
    first = (await original_adds(env, raw, 1, addr))[0]
    env.bound_skipped = "m_rsp credits are withheld on purpose"

    # spend every m_rsp credit on replays, then fill the backlog
    env.m_rsp.withhold_rate = 1.0
    env.m_rsp.max_hold = 10 ** 9
    copies = env.m_rsp.unit_credits + REPLAY_BACKLOG
    for _ in range(copies):
        raw.resend(first)
    await flits_delivered(env, raw)
    if env.m_rsp.unit_credits:
        raise TestFailure(f"the unit kept {env.m_rsp.unit_credits} m_rsp credits with "
                          f"{copies} replays asked for")

    # a hit that executes while no response can leave
    second = raw.send(1, 0, D.OP_ADD, D.SIZE_64, addr + 8, 5)
    send_ack(raw, 0, 0)
    await flits_delivered(env, raw)
    await env.run(cycles=200)
    expect_responses([first, second], [1 + copies - REPLAY_BACKLOG, 0], "m_rsp stalled")

    # credits back
    env.m_rsp.withhold_rate = 0.0
    await env.run(until=lambda: second.final is not None, max_cycles=2000,
                  what="NEW request after the stall")
    await env.run(cycles=200)
    expect_responses([first, second], [1 + copies, 1], "credits returned")

    raw.send_ack(2)
    await env.finish()
