import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

BENCH = [
    dict(name="ram_1r1w_operand", toplevel="rfa_ram_1r1w", sources=["rtl/rfa.f"],
         parameters={"DEPTH": 64, "WIDTH": 266}, defines={}, sva=True, timeout_s=300),
    dict(name="ram_1r1w_odd", toplevel="rfa_ram_1r1w", sources=["rtl/rfa.f"],
         parameters={"DEPTH": 10, "WIDTH": 17}, defines={}, sva=True, timeout_s=300),
]


class RamModel:
    """Two-cycle read, old data on a same-address read and write."""

    def __init__(self):
        self.mem = {}
        self.stage = None
        self.rd_data = None

    def edge(self, wr_en, wr_addr, wr_data, rd_en, rd_addr, inj=None):
        if self.stage is not None:
            self.rd_data = self.stage
        self.stage = self.mem.get(rd_addr) if rd_en else None
        if wr_en:
            self.mem[wr_addr] = wr_data
        if inj is not None:
            self.mem[inj[0]] ^= inj[1]


def sizes(dut):
    return int(dut.DEPTH.value), int(dut.WIDTH.value)


async def start(dut):
    dut.wr_en.value = 0
    dut.wr_addr.value = 0
    dut.wr_data.value = 0
    dut.rd_en.value = 0
    dut.rd_addr.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)


async def cycle(dut, model, wr, rd, inj=None):
    wr_en, wr_addr, wr_data = wr
    rd_en, rd_addr = rd
    dut.wr_en.value = wr_en
    dut.wr_addr.value = wr_addr
    dut.wr_data.value = wr_data
    dut.rd_en.value = rd_en
    dut.rd_addr.value = rd_addr
    if inj is not None:
        dut.inj_addr.value = inj[0]
        dut.inj_mask.value = inj[1]
        dut.inj_req.value = 1
    await RisingEdge(dut.clk)
    model.edge(wr_en, wr_addr, wr_data, rd_en, rd_addr, inj)
    await ReadOnly()
    if model.rd_data is not None:
        got = int(dut.rd_data.value)
        assert got == model.rd_data, f"rd_data {got:#x}, expected {model.rd_data:#x}"
    await FallingEdge(dut.clk)
    if inj is not None:
        dut.inj_req.value = 0


IDLE_WR = (0, 0, 0)
IDLE_RD = (0, 0)


async def fill(dut, model):
    depth, width = sizes(dut)
    for address in range(depth):
        await cycle(dut, model, (1, address, random.getrandbits(width)), IDLE_RD)


@cocotb.test()
async def random_access(dut):
    depth, width = sizes(dut)
    model = RamModel()
    await start(dut)
    await fill(dut, model)
    for _ in range(2000):
        wr = (random.random() < 0.5, random.randrange(depth), random.getrandbits(width))
        rd = (random.random() < 0.6, random.randrange(depth))
        if random.random() < 0.2:
            rd = (1, wr[1])
        await cycle(dut, model, wr, rd)


@cocotb.test()
async def same_address_returns_old(dut):
    depth, width = sizes(dut)
    model = RamModel()
    await start(dut)
    await cycle(dut, model, (1, 1, 0x55), IDLE_RD)
    await cycle(dut, model, (1, 1, 0xAA), (1, 1))
    await cycle(dut, model, IDLE_WR, (1, 1))
    assert int(dut.rd_data.value) == 0x55
    await cycle(dut, model, IDLE_WR, IDLE_RD)
    assert int(dut.rd_data.value) == 0xAA


@cocotb.test()
async def inject_one_and_two_bits(dut):
    depth, width = sizes(dut)
    model = RamModel()
    await start(dut)
    await fill(dut, model)
    for flips in (1, 2, 2, 1):
        address = random.randrange(depth)
        mask = sum(1 << b for b in random.sample(range(width), flips))
        before = model.mem[address]
        await cycle(dut, model, IDLE_WR, IDLE_RD, inj=(address, mask))
        await cycle(dut, model, IDLE_WR, (1, address))
        await cycle(dut, model, IDLE_WR, IDLE_RD)
        await cycle(dut, model, IDLE_WR, IDLE_RD)
        assert int(dut.rd_data.value) == before ^ mask
    for address in range(depth):
        await cycle(dut, model, IDLE_WR, (1, address))
    await cycle(dut, model, IDLE_WR, IDLE_RD)
    await cycle(dut, model, IDLE_WR, IDLE_RD)
