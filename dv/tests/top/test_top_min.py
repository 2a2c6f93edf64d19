import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.scenarios import line_addr, make_env
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa_min.f"],
             parameters={"ENABLE_FP": 0, "ENABLE_CAS128": 0, "ENABLE_SYNC": 0},
             defines={}, sva=True, timeout_s=600)
NAME = "top_min"
OPTIONS = BENCH["parameters"]


@cocotb.test()
async def test_min_options_absent(dut):
    """Opcodes of absent options get PROTOCOL_ERROR, integers still work, BUILD is 0."""
    env = await make_env(dut, NAME, seed=71, options=OPTIONS)
    addr = line_addr(3, 1)
    raw = env.raw(9)
    absent = [(D.OP_FADD, D.SIZE_64, addr), (D.OP_FADD, D.SIZE_32, addr),
              (D.OP_CAS128, D.SIZE_128, addr), (D.OP_MON_ARM, D.SIZE_64, addr),
              (D.OP_BAR_ARRIVE, D.SIZE_32, 0), (D.OP_BAR_QUERY, D.SIZE_32, 0)]
    for opc, size, where in absent:
        request = raw.send(0, 0, opc, size, where, 0, expect_error=True)
        await env.run(until=lambda: request.final is not None, max_cycles=2000,
                      what=f"PROTOCOL_ERROR for opcode {opc}")
    for opc in (D.OP_ADD, D.OP_CAS, D.OP_SWAP, D.OP_LOAD):
        await env.do(1, opc, D.SIZE_64, addr, 1)
    build = await env.read_reg("BUILD")
    if build != 0:
        raise TestFailure(f"BUILD reads {build:#x} in the minimal build")
    status = await env.read_reg("BAR_STATUS")
    if status != 0:
        raise TestFailure(f"BAR_STATUS reads {status:#x} without the sync option")
    await env.run(cycles=300)
    if env.events or env.m_evt.syncs:
        raise TestFailure(f"m_evt carried {len(env.events)} events and {env.m_evt.syncs} SYNCs")
    await env.finish()


@cocotb.test()
async def test_min_int_traffic(dut):
    """Random integer traffic with snoops on the minimal build."""
    from tb.scenarios import fill_random
    env = await make_env(dut, NAME, seed=72, options=OPTIONS)
    env.home.snoop_rate = 0.01
    requesters = env.add_requesters(16, timeout=4000)
    fill_random(env, requesters, 20, [line_addr(s, t) for s in range(4) for t in range(1, 7)],
                seed=72)
    await env.finish()
    if env.events or env.m_evt.syncs:
        raise TestFailure("m_evt was not idle in the minimal build")
