import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

BENCH = [
    dict(name="fifo_4", toplevel="rfa_fifo", sources=["rtl/rfa.f"],
         parameters={"DEPTH": 4, "WIDTH": 32}, defines={}, sva=True, timeout_s=300),
    dict(name="fifo_5", toplevel="rfa_fifo", sources=["rtl/rfa.f"],
         parameters={"DEPTH": 5, "WIDTH": 70}, defines={}, sva=True, timeout_s=300),
    dict(name="fifo_1", toplevel="rfa_fifo", sources=["rtl/rfa.f"],
         parameters={"DEPTH": 1, "WIDTH": 8}, defines={}, sva=True, timeout_s=300),
]


async def reset(dut):
    dut.rst_n.value = 0
    dut.push.value = 0
    dut.pop.value = 0
    dut.push_data.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def step(dut, model, depth, push, pop, data):
    dut.push.value = push
    dut.pop.value = pop
    dut.push_data.value = data
    await RisingEdge(dut.clk)
    if pop:
        model.popleft()
    if push:
        model.append(data)
    await ReadOnly()
    assert int(dut.count.value) == len(model)
    assert int(dut.empty.value) == (len(model) == 0)
    assert int(dut.full.value) == (len(model) == depth)
    if model:
        assert int(dut.head.value) == model[0], f"head {int(dut.head.value):#x}, expected {model[0]:#x}"
    await FallingEdge(dut.clk)


async def traffic(dut, push_rate, pop_rate, cycles):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    model = deque()
    for _ in range(cycles):
        pop = bool(model) and random.random() < pop_rate
        push = len(model) < depth and random.random() < push_rate
        await step(dut, model, depth, int(push), int(pop), random.getrandbits(width))
    return model


@cocotb.test()
async def balanced_traffic(dut):
    await reset(dut)
    await traffic(dut, 0.5, 0.5, 3000)


@cocotb.test()
async def fills_up(dut):
    await reset(dut)
    await traffic(dut, 0.9, 0.2, 2000)


@cocotb.test()
async def drains(dut):
    await reset(dut)
    await traffic(dut, 0.2, 0.9, 2000)


@cocotb.test()
async def pop_then_push_and_pop_at_full(dut):
    depth = int(dut.DEPTH.value)
    model = deque()
    await reset(dut)
    for value in range(depth):
        await step(dut, model, depth, 1, 0, value + 1)
    assert int(dut.full.value) == 1
    await step(dut, model, depth, 0, 1, 0)
    if depth > 1:
        await step(dut, model, depth, 1, 1, 99)
    await step(dut, model, depth, 1, 0, 98)
    assert int(dut.full.value) == 1


@cocotb.test()
async def reset_in_traffic(dut):
    depth = int(dut.DEPTH.value)
    await reset(dut)
    await traffic(dut, 0.7, 0.3, 50)
    dut.rst_n.value = 0
    dut.push.value = 0
    dut.pop.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.empty.value) == 1 and int(dut.count.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    model = deque()
    await step(dut, model, depth, 1, 0, 0x5A)
    await step(dut, model, depth, 0, 1, 0)
