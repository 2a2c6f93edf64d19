import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.defs import D
from tb.flits import parity

# The s_req receiver as rfa_ingress builds it
BENCH = dict(toplevel="rfa_link_rx", sources=["rtl/rfa.f"],
             parameters={"FLIT_W": 338, "CREDITS": 8, "DROP_BAD": 1, "DROP_CREDIT": 0,
                         "CREDIT_SYNC": 1, "SYNC_TYPE_LSB": 23, "SYNC_TYPE_W": 5,
                         "SYNC_TYPE": "5'd17", "SYNC_COUNT_LSB": 7, "COUNT_W": 8},
             defines={}, sva=True, timeout_s=300)

COUNT_MOD = 1 << D.CNT_W
CREDITS = D.REQ_CREDITS


def signed_count(value):
    value %= COUNT_MOD
    return value - COUNT_MOD if value >= COUNT_MOD // 2 else value


def request_flit(opcode):
    return opcode << D.REQ_OPC_LSB


def sync_flit(count):
    return request_flit(D.OP_SYNC) | (count % COUNT_MOD) << D.REQ_SEQ_LSB


class Mesh:
    """Drives s_req one cycle at a time and keeps the owed count O and the received count R
    of the interface specification (Corrupted SYNC on s_req), from what the ports show."""

    def __init__(self, dut):
        self.dut = dut
        self.credits = CREDITS
        self.sent = 0
        self.received = 0
        self.owed = 0
        self.step = 0
        self.returned = 0
        self.cycle = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_valid.value = 0
        dut.s_flit.value = 0
        dut.s_par.value = 0
        dut.rx_free.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def lose(self, count):
        """Credited flits dropped by the fabric before they reach the unit."""
        assert self.credits >= count
        self.credits -= count
        self.sent += count

    async def tick(self, flit=None, credited=False, free=0):
        dut = self.dut
        dut.s_valid.value = int(flit is not None)
        dut.s_flit.value = flit or 0
        dut.s_par.value = parity(flit or 0, D.REQ_PAR_W)
        dut.rx_free.value = free
        if credited:
            assert self.credits > 0, "the mesh sends without a credit"
            self.credits -= 1
            self.sent += 1
        await ReadOnly()

        # Steps of a SYNC reach R and O one cycle after it, and a credit counts as returned
        # in the cycle it is on the wire.
        self.received += self.step
        self.owed += self.step
        self.step = 0
        credit = int(dut.s_credit.value)
        self.credits += credit
        self.returned += credit
        self.owed -= credit
        assert self.credits <= CREDITS, f"cycle {self.cycle}: the mesh holds {self.credits} credits"
        assert -CREDITS <= self.owed <= CREDITS, f"cycle {self.cycle}: O is {self.owed}"

        valid = int(dut.rx_valid.value)
        drop = int(dut.rx_drop.value)
        if flit is not None and flit >> D.REQ_OPC_LSB & 0x1F == D.OP_SYNC:
            assert not valid and not drop
            difference = signed_count((flit >> D.REQ_SEQ_LSB) - self.received)
            if difference > 0:
                self.step = min(difference, CREDITS - self.owed)
            elif difference < 0:
                self.step = -min(-difference, CREDITS + self.owed)
        elif flit is not None:
            expect_drop = self.owed == CREDITS
            assert drop == expect_drop, (f"cycle {self.cycle}: rx_drop {drop} with O at "
                                         f"{self.owed}")
            assert valid == (not expect_drop)
            if valid:
                self.received += 1
                self.owed += 1
        await FallingEdge(dut.clk)
        self.cycle += 1
        return credit

    async def idle(self, cycles):
        credits = 0
        for _ in range(cycles):
            credits += await self.tick()
        return credits

    async def sync(self, count, free=0):
        assert self.credits == 0, "the mesh sends a SYNC only while it holds no credit"
        return await self.tick(sync_flit(count), free=free)

    def check_owed(self):
        owed = self.dut.g_sync.owed_reg.value.to_signed() - int(self.dut.credit_reg.value)
        assert owed == self.owed, f"the receiver owes {owed}, expected {self.owed}"


@cocotb.test()
async def test_sync_behind_as_last_buffer_frees(dut):
    """Seven flits lost, an ACK with the last credit, and a SYNC 32 behind the flits sent in
    the cycle the ACK leaves the buffer: nine credits withheld, the ACK's among them."""
    mesh = Mesh(dut)
    await mesh.reset()
    await mesh.idle(2)
    mesh.lose(CREDITS - 1)
    await mesh.tick(request_flit(D.OP_ACK), credited=True)
    await mesh.sync(mesh.sent - 32, free=1)
    assert mesh.step == -(CREDITS + 1), f"step {mesh.step}, expected -{CREDITS + 1}"
    withheld = await mesh.idle(20)
    assert withheld == 0, f"{withheld} credits returned after the SYNC, expected none"
    mesh.check_owed()
    assert mesh.owed == -CREDITS

    # A correct SYNC pays back the withheld credits and the lost ones.
    await mesh.sync(mesh.sent)
    returned = await mesh.idle(20)
    assert returned == CREDITS, f"{returned} credits returned, expected {CREDITS}"
    mesh.check_owed()


@cocotb.test()
async def test_sync_behind_twice_in_a_row(dut):
    """Two SYNCs far behind in back-to-back cycles with the buffer full: the second one finds
    O at -8 and withholds nothing."""
    mesh = Mesh(dut)
    await mesh.reset()
    await mesh.idle(2)
    for _ in range(CREDITS):
        await mesh.tick(request_flit(D.OP_ADD), credited=True)
    await mesh.sync(mesh.sent - 40)
    await mesh.sync(mesh.sent - 40)
    assert mesh.step == 0, f"the second SYNC steps by {mesh.step}"
    await mesh.idle(2)
    mesh.check_owed()
    for _ in range(CREDITS):
        await mesh.tick(free=1)
    withheld = await mesh.idle(10)
    assert withheld == 0, f"{withheld} credits returned, expected none"
    await mesh.sync(mesh.sent)
    returned = await mesh.idle(20)
    assert returned == CREDITS, f"{returned} credits returned, expected {CREDITS}"
    mesh.check_owed()


@cocotb.test()
async def test_request_after_sync_that_fills(dut):
    """A SYNC ahead that brings O to 8, then in the next cycle a SYNC that reads as an ADD:
    the ADD is an overfill and is dropped."""
    mesh = Mesh(dut)
    await mesh.reset()
    await mesh.idle(2)
    mesh.lose(CREDITS - 1)
    await mesh.tick(request_flit(D.OP_ADD), credited=True)
    await mesh.idle(2)
    await mesh.sync(mesh.sent)
    assert mesh.step == CREDITS - 1, f"step {mesh.step}, expected {CREDITS - 1}"
    await mesh.tick(request_flit(D.OP_ADD))
    await mesh.idle(20)
    mesh.check_owed()
    assert mesh.credits == CREDITS - 1, f"the mesh holds {mesh.credits} credits"


@cocotb.test()
async def test_sync_in_every_cycle(dut):
    """A mesh with no credit that sends the same SYNC in every cycle still gets its credits
    back while its flits leave the buffer."""
    mesh = Mesh(dut)
    await mesh.reset()
    await mesh.idle(2)
    mesh.lose(1)
    for _ in range(CREDITS - 1):
        await mesh.tick(request_flit(D.OP_ADD), credited=True)
    frees = CREDITS - 1
    for _ in range(30):
        if mesh.credits:
            await mesh.tick(free=int(frees > 0))
        else:
            await mesh.sync(mesh.sent, free=int(frees > 0))
        frees = max(frees - 1, 0)
    assert mesh.credits == CREDITS, f"the mesh holds {mesh.credits} credits"
    mesh.check_owed()
