import random

import cocotb
from cocotb.triggers import Timer

BENCH = [
    dict(name=f"parity_{width}", toplevel="rfa_parity_chk", sources=["rtl/rfa.f"],
         parameters={"W": width}, defines={}, sva=True, timeout_s=300)
    for width in (32, 55, 338)
]


def slices(data, width):
    count = (width + 31) // 32
    return [bin((data >> (32 * i)) & 0xFFFFFFFF).count("1") & 1 for i in range(count)]


def pack(bits):
    return sum(b << i for i, b in enumerate(bits))


@cocotb.test()
async def generator_and_checker(dut):
    width = int(dut.W.value)
    count = (width + 31) // 32
    words = [0, (1 << width) - 1] + [random.getrandbits(width) for _ in range(1000)]
    for data in words:
        par = pack(slices(data, width))
        dut.data.value = data
        dut.par.value = par
        await Timer(1, unit="ns")
        assert int(dut.u_gen.par.value) == par
        assert int(dut.error.value) == 0
        assert int(dut.slice_err.value) == 0

        bit = random.randrange(width)
        dut.data.value = data ^ (1 << bit)
        await Timer(1, unit="ns")
        assert int(dut.error.value) == 1
        assert int(dut.slice_err.value) == 1 << (bit // 32)

        wrong = random.randrange(count)
        dut.data.value = data
        dut.par.value = par ^ (1 << wrong)
        await Timer(1, unit="ns")
        assert int(dut.error.value) == 1
        assert int(dut.slice_err.value) == 1 << wrong
