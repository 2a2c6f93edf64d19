import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import line_of
from tb.scenarios import line_addr, make_env
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1800)
NAME = "top_bound"
OPTIONS = BENCH["parameters"]

HOME_LATENCY = 120
MESH_CREDIT_DELAY = 1
CREDIT_GRANT_DELAY = 80


async def worst_case(dut, seed, retry):
    """A deep chain on one line, snooped after every grant, and four more hot lines in its
    set, so that the chains of the set also yield to each other."""
    env = await make_env(dut, NAME, seed=seed, options=OPTIONS,
                         home_latency=(HOME_LATENCY, HOME_LATENCY))
    if retry:
        env.home.retry_rate = 1.0
        env.home.credit_delay = (CREDIT_GRANT_DELAY, CREDIT_GRANT_DELAY)
    bound = spec.response_bound(HOME_LATENCY, MESH_CREDIT_DELAY,
                                CREDIT_GRANT_DELAY if retry else None)

    # deep chain and set pressure
    deep = line_addr(44, 1)
    others = [line_addr(44, tag) for tag in range(2, 6)]
    env.counter(deep)
    for addr in others:
        env.counter(addr)

    # Every ownership of the deep line ends in a snoop. The side lines yield to each
    # other, and their WRITEBACKs are acknowledged as late as the home latency allows.
    env.home.wb_ack_delay = (HOME_LATENCY - 8, HOME_LATENCY - 8)

    def snoop_next_grant(cycle, line):
        if line == line_of(deep):
            env.home.snoop_next_grant[line] = (D.SNP_INV_RET_DIRTY, 1)

    env.home.acquire_hooks.append(snoop_next_grant)
    chain = env.add_requesters(7, timeout=100000)
    side = env.add_requesters(4, first=7, timeout=100000)
    for requester in chain:
        for step in range(16):
            requester.push(D.OP_ADD, D.SIZE_64, deep, 1 + step)
    for index, requester in enumerate(side):
        for step in range(48):
            requester.push(D.OP_ADD, D.SIZE_64, others[(index + step) % 4], 1)

    await env.finish(bound=bound)
    worst = max(env.latencies)
    text = (f"BOUND response {'with' if retry else 'without'} home RETRY: worst seen "
            f"{worst} cycles, bound {bound} cycles ({100.0 * worst / bound:.0f}%), "
            f"{env.home.grants} grants, {env.home.acquires} acquires, "
            f"{env.home.snoop_count} snoops, {env.home.writebacks} writebacks")
    env.log.info(text)
    print(text, flush=True)
    if env.home.snoop_count < spec.BOUND_OWNERSHIPS:
        raise TestFailure(f"only {env.home.snoop_count} snoops, the chain was never held long")
    if retry and env.home.acquires <= env.home.grants:
        raise TestFailure("no acquire was answered RETRY")
    if env.home.writebacks == 0:
        raise TestFailure("no line of the set was yielded or evicted")


@cocotb.test()
async def test_response_bound_deep_chain(dut):
    """A 56-deep chain held after every grant, beside yields, within the bound."""
    await worst_case(dut, seed=81, retry=False)


@cocotb.test()
async def test_response_bound_deep_chain_home_retry(dut):
    """The same with every first acquire refused by the home node."""
    await worst_case(dut, seed=82, retry=True)
