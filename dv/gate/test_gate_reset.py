import os

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, Timer

from tb.links import TestFailure

CONTROL_OUTPUTS = (
    "s_req_credit", "s_hgnt_credit", "s_snp_credit",
    "m_rsp_valid", "m_evt_valid", "m_hreq_valid", "m_snprsp_valid",
    "s_apb_pready", "s_apb_pslverr", "irq",
)
QUIET_IN_RESET = tuple(name for name in CONTROL_OUTPUTS if name != "s_apb_pslverr")
INPUTS = (
    "s_req_valid", "s_req_flit", "s_req_par", "m_rsp_credit", "m_evt_credit",
    "m_hreq_credit", "s_hgnt_valid", "s_hgnt_flit", "s_hgnt_par", "s_snp_valid",
    "s_snp_flit", "s_snp_par", "m_snprsp_credit", "s_apb_psel", "s_apb_penable",
    "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata", "s_apb_pstrb", "s_apb_pprot",
)
RESET_CYCLES = 10
CLEARING_WALK = 256

# UNIT NETLISTS
# A unit has no specified reset behaviour at its ports, so its control outputs are only
# checked to be known.
if "RFA_GATE_OUTPUTS" in os.environ:
    CONTROL_OUTPUTS = tuple(os.environ["RFA_GATE_OUTPUTS"].split())
    QUIET_IN_RESET = ()
    INPUTS = tuple(os.environ["RFA_GATE_INPUTS"].split())


def unknown(dut, names):
    return [f"{name}={getattr(dut, name).value}" for name in names
            if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output is known and quiet in reset and stays known after it."""
    # Every flop of the netlist powers up at X. Only the inputs are driven, all to zero.
    dut.rst_n.value = Immediate(0)
    dut.clk.value = Immediate(0)
    for name in INPUTS:
        getattr(dut, name).value = Immediate(0)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))

    # IN RESET
    # The first edge loads the reset values, so the outputs are checked from the second.
    await FallingEdge(dut.clk)
    for cycle in range(1, RESET_CYCLES):
        await FallingEdge(dut.clk)
        bad = unknown(dut, CONTROL_OUTPUTS)
        if bad:
            raise TestFailure(f"reset cycle {cycle}: unknown {', '.join(bad)}")
        busy = [name for name in QUIET_IN_RESET if getattr(dut, name).value != 0]
        if busy:
            raise TestFailure(f"reset cycle {cycle}: asserted {', '.join(busy)}")

    # AFTER RESET
    # Past the barrier table's clearing walk, with every input idle.
    dut.rst_n.value = 1
    for cycle in range(CLEARING_WALK + 50):
        await FallingEdge(dut.clk)
        bad = unknown(dut, CONTROL_OUTPUTS)
        if bad:
            raise TestFailure(f"cycle {cycle} after reset: unknown {', '.join(bad)}")
    dut._log.info("every control output known in reset and for %d cycles after it",
                  CLEARING_WALK + 50)
