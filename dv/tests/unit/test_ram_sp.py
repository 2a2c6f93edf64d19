import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

BENCH = [
    dict(name="ram_sp_row", toplevel="rfa_ram_sp", sources=["rtl/rfa.f"],
         parameters={"DEPTH": 16, "WIDTH": 73}, defines={}, sva=True, timeout_s=300),
    dict(name="ram_sp_odd", toplevel="rfa_ram_sp", sources=["rtl/rfa.f"],
         parameters={"DEPTH": 12, "WIDTH": 40}, defines={}, sva=True, timeout_s=300),
]


class RamModel:
    """Two-cycle read, output held until the next read's data."""

    def __init__(self, depth, width):
        self.depth = depth
        self.mask = (1 << width) - 1
        self.mem = {}
        self.stage = None
        self.rdata = None

    def edge(self, en, we, addr, wdata, inj=None):
        if self.stage is not None:
            self.rdata = self.stage
        self.stage = self.mem.get(addr) if (en and not we) else None
        if en and we:
            self.mem[addr] = wdata
        if inj is not None:
            inj_addr, inj_mask = inj
            self.mem[inj_addr] = self.mem[inj_addr] ^ inj_mask


def sizes(dut):
    return int(dut.DEPTH.value), int(dut.WIDTH.value)


async def start(dut):
    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)


async def cycle(dut, model, en, we, addr, wdata, inj=None):
    dut.en.value = en
    dut.we.value = we
    dut.addr.value = addr
    dut.wdata.value = wdata
    if inj is not None:
        dut.inj_addr.value = inj[0]
        dut.inj_mask.value = inj[1]
        dut.inj_req.value = 1
    await RisingEdge(dut.clk)
    model.edge(en, we, addr, wdata, inj)
    await ReadOnly()
    if model.rdata is not None:
        got = int(dut.rdata.value)
        assert got == model.rdata, f"rdata {got:#x}, expected {model.rdata:#x}"
    await FallingEdge(dut.clk)
    if inj is not None:
        dut.inj_req.value = 0


async def fill(dut, model):
    depth, width = sizes(dut)
    for address in range(depth):
        await cycle(dut, model, 1, 1, address, random.getrandbits(width))


@cocotb.test()
async def random_access(dut):
    depth, width = sizes(dut)
    model = RamModel(depth, width)
    await start(dut)
    await fill(dut, model)
    for _ in range(2000):
        choice = random.random()
        if choice < 0.35:
            await cycle(dut, model, 1, 1, random.randrange(depth), random.getrandbits(width))
        elif choice < 0.8:
            await cycle(dut, model, 1, 0, random.randrange(depth), random.getrandbits(width))
        else:
            await cycle(dut, model, 0, random.getrandbits(1), random.randrange(depth), 0)


@cocotb.test()
async def read_holds_until_next_read(dut):
    depth, width = sizes(dut)
    model = RamModel(depth, width)
    await start(dut)
    await fill(dut, model)
    await cycle(dut, model, 1, 0, 3, 0)
    for _ in range(6):
        await cycle(dut, model, 1, 1, 3, random.getrandbits(width))
    assert model.rdata is not None


@cocotb.test()
async def read_latency_is_two(dut):
    depth, width = sizes(dut)
    model = RamModel(depth, width)
    await start(dut)
    await cycle(dut, model, 1, 1, 5, 0x1234)
    await cycle(dut, model, 1, 1, 6, 0x5678)
    await cycle(dut, model, 1, 0, 5, 0)
    await cycle(dut, model, 1, 0, 6, 0)
    assert int(dut.rdata.value) == 0x1234
    await cycle(dut, model, 0, 0, 0, 0)
    assert int(dut.rdata.value) == 0x5678
    await cycle(dut, model, 0, 0, 0, 0)
    assert int(dut.rdata.value) == 0x5678


@cocotb.test()
async def inject_one_and_two_bits(dut):
    depth, width = sizes(dut)
    model = RamModel(depth, width)
    await start(dut)
    await fill(dut, model)
    for flips in (1, 2, 1, 2):
        address = random.randrange(depth)
        bits = random.sample(range(width), flips)
        mask = sum(1 << b for b in bits)
        before = model.mem[address]
        await cycle(dut, model, 0, 0, 0, 0, inj=(address, mask))
        await cycle(dut, model, 1, 0, address, 0)
        await cycle(dut, model, 0, 0, 0, 0)
        await cycle(dut, model, 0, 0, 0, 0)
        assert bin(int(dut.rdata.value) ^ before).count("1") == flips
    for address in range(depth):
        await cycle(dut, model, 1, 0, address, 0)
    await cycle(dut, model, 0, 0, 0, 0)
    await cycle(dut, model, 0, 0, 0, 0)


@cocotb.test()
async def inject_on_same_cycle_write(dut):
    depth, width = sizes(dut)
    model = RamModel(depth, width)
    await start(dut)
    await fill(dut, model)
    await cycle(dut, model, 1, 1, 2, 0xABC, inj=(2, 0x11))
    await cycle(dut, model, 1, 0, 2, 0)
    await cycle(dut, model, 0, 0, 0, 0)
    await cycle(dut, model, 0, 0, 0, 0)
    assert int(dut.rdata.value) == 0xABC ^ 0x11
