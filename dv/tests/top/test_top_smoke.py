import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import Timer

from tb.defs import D
from tb.links import TestFailure
from tb.scenarios import line_addr, make_env

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=600)
NAME = "top_smoke"

MASK64 = (1 << 64) - 1


class Word:
    """One 64-bit word as the unit must leave it after each operation."""

    def __init__(self, value):
        self.value = value

    def add(self, addend):
        old = self.value
        self.value = (old + addend) & MASK64
        return D.ST_OK, old

    def cas(self, compare, swap):
        old = self.value
        if old != compare:
            return D.ST_CMP_FAIL, old
        self.value = swap
        return D.ST_OK, old

    def load(self):
        return D.ST_OK, self.value


def expect(request, status, value, hit, what):
    if request.final is None:
        raise TestFailure(f"{what}: no final response")
    _, seen_status, seen_value = request.final
    if (seen_status, seen_value) != (status, value):
        raise TestFailure(f"{what}: answered status {seen_status} value {seen_value:#x}, "
                          f"expected status {status} value {value:#x}")
    if request.hit != hit:
        raise TestFailure(f"{what}: hit {request.hit}, expected {hit}")


@cocotb.test()
async def test_add_miss_hit_cas_load(dut):
    """ADD to a missing line, ADD as a hit, CAS pass and fail, then LOAD."""
    # Hold reset and the clock low before the first edge, so that no checker samples
    # the random power-up value of rst_n.
    dut.rst_n.value = Immediate(0)
    dut.clk.value = Immediate(0)
    await Timer(1, unit="ns")
    env = await make_env(dut, NAME, seed=3, options=BENCH["parameters"])
    rid = 5
    addr = line_addr(12, 34, 16)
    home = env.memory.line(addr >> 6).read(addr % 64, 8)
    word = Word(home)

    first = await env.do(rid, D.OP_ADD, D.SIZE_64, addr, 0x1234, max_cycles=2000)
    expect(first, *word.add(0x1234), hit=False, what="ADD to a missing line")
    if env.home.grants != 1:
        raise TestFailure(f"{env.home.grants} grants for one missing line")

    second = await env.do(rid, D.OP_ADD, D.SIZE_64, addr, 0x10, max_cycles=200)
    expect(second, *word.add(0x10), hit=True, what="second ADD")

    swap = 0xFEED_0000_0000_0001
    passing = await env.do(rid, D.OP_CAS, D.SIZE_64, addr, word.value | swap << 64,
                           max_cycles=200)
    expect(passing, *word.cas(word.value, swap), hit=True, what="passing CAS")

    wrong = word.value ^ 1
    failing = await env.do(rid, D.OP_CAS, D.SIZE_64, addr, wrong | 7 << 64, max_cycles=200)
    expect(failing, *word.cas(wrong, 7), hit=True, what="failing CAS")

    load = await env.do(rid, D.OP_LOAD, D.SIZE_64, addr, max_cycles=200)
    expect(load, *word.load(), hit=True, what="LOAD")

    hit_latency = second.final[0] - second.deliveries[0][1]
    env.log.info(f"hit latency {hit_latency} cycles, miss latency "
                 f"{first.final[0] - first.deliveries[0][1]} cycles")
    await env.finish()
