import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

BENCH = [
    dict(name="credit_cnt_8", toplevel="rfa_credit_cnt", sources=["rtl/rfa.f"],
         parameters={"INIT": 8, "MAX": 8}, defines={}, sva=True, timeout_s=300),
    dict(name="credit_cnt_part", toplevel="rfa_credit_cnt", sources=["rtl/rfa.f"],
         parameters={"INIT": 2, "MAX": 5}, defines={}, sva=True, timeout_s=300),
]


async def reset(dut):
    dut.rst_n.value = 0
    dut.credit.value = 0
    dut.send.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def step(dut, credit, send, expected):
    dut.credit.value = credit
    dut.send.value = send
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.count.value) == expected, f"count {int(dut.count.value)}, expected {expected}"
    assert int(dut.has_credit.value) == (expected > 0)
    await FallingEdge(dut.clk)


@cocotb.test()
async def random_traffic(dut):
    init = int(dut.INIT.value)
    top = int(dut.MAX.value)
    await reset(dut)
    assert int(dut.count.value) == init
    count = init
    for _ in range(3000):
        send = count > 0 and random.random() < 0.5
        outstanding = top - count + (1 if send else 0)
        credit = outstanding > 0 and random.random() < 0.5
        count += (1 if credit else 0) - (1 if send else 0)
        await step(dut, int(credit), int(send), count)


@cocotb.test()
async def drain_and_refill(dut):
    init = int(dut.INIT.value)
    top = int(dut.MAX.value)
    await reset(dut)
    count = init
    while count:
        count -= 1
        await step(dut, 0, 1, count)
    await step(dut, 0, 0, 0)
    await step(dut, 1, 0, 1)
    await step(dut, 1, 1, 1)
    await step(dut, 0, 1, 0)
    count = 0
    while count < top:
        count += 1
        await step(dut, 1, 0, count)


@cocotb.test()
async def reset_in_traffic(dut):
    init = int(dut.INIT.value)
    await reset(dut)
    await step(dut, 0, 1, init - 1)
    dut.rst_n.value = 0
    dut.send.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.count.value) == init
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await step(dut, 0, 1, init - 1)
