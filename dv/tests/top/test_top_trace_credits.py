import cocotb

from test_top_trace import credit_counts, credits_env, mixed_traffic

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1,
                         "RSP_CREDITS": 3, "EVT_CREDITS": 2, "HREQ_CREDITS": 3,
                         "SNPRSP_CREDITS": 2},
             defines={}, sva=True, timeout_s=900)
NAME = "top_trace_credits"
COUNTS = {"m_rsp": 3, "m_evt": 2, "m_hreq": 3, "m_snprsp": 2}


@cocotb.test()
async def test_credit_parameters(dut):
    """A build with small credit parameters sends exactly that many flits on each output
    while no credit comes back."""
    env = await credits_env(dut, 901, COUNTS, NAME)
    await credit_counts(env, COUNTS)


@cocotb.test()
async def test_small_credits_mixed_traffic(dut):
    """Mixed traffic on the small credit counts, with the link rules checked every cycle."""
    env = await credits_env(dut, 902, COUNTS, NAME)
    await mixed_traffic(env, 902)
