import random

import cocotb

from tb.defs import D
from tb.links import TestFailure
from tb.model import INTEGER_OPS, op_name
from tb.flits import REQ, SNP, parity
from tb.scenarios import line_addr, make_env, fill_random, random_operand
from tb import spec

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=900)
NAME = "top_basic"
OPTIONS = BENCH["parameters"]


async def one_of_each(env, rid, addr_of, sizes=(D.SIZE_32, D.SIZE_64), warm=True):
    """Every integer opcode at both sizes, CAS both passing and failing."""
    rng = random.Random(rid)
    for size in sizes:
        for index, opc in enumerate(INTEGER_OPS):
            addr = addr_of(index, size)
            if warm:
                await env.do(rid, D.OP_LOAD, size, addr)
            if opc == D.OP_CAS:
                loaded = await env.do(rid, D.OP_LOAD, size, addr)
                old = loaded.final[2]
                passing = await env.do(rid, D.OP_CAS, size, addr, old | rng.getrandbits(16) << 64)
                if passing.final[1] != D.ST_OK:
                    raise TestFailure(f"CAS with the loaded value answered {passing.final[1]}")
                failing = await env.do(rid, D.OP_CAS, size, addr, (old ^ 1) | 5 << 64)
                if failing.final[1] != D.ST_CMP_FAIL:
                    raise TestFailure(f"CAS with a wrong compare answered {failing.final[1]}")
                continue
            request = await env.do(rid, opc, size, addr, random_operand(rng, opc, size))
            if warm and not request.hit:
                raise TestFailure(f"{request.describe()} was not a hit after the warming LOAD")


@cocotb.test()
async def test_reset_quiet(dut):
    """Outputs quiet in reset with inputs driven, a request in the first cycle after."""
    env = await make_env(dut, NAME, seed=11, options=OPTIONS)
    env.in_reset = True
    env.rst_n.set(0)
    junk = REQ.pack(rid=99, seq=0, opc=D.OP_ADD, size=D.SIZE_64, addr=0x1000, opnd=1)
    dut.s_req_valid.value = 1
    dut.s_req_flit.value = junk
    dut.s_req_par.value = parity(junk, D.REQ_PAR_W)
    snoop = SNP.pack(type=1, id=3, line=0x40)
    dut.s_snp_valid.value = 1
    dut.s_snp_flit.value = snoop
    dut.s_snp_par.value = parity(snoop, D.SNP_PAR_W)
    for link in (env.s_req, env.s_snp):
        link.valid.last = None
        link.flit.last = None
        link.par.last = None
    await env.reset(cycles=40, idle_inputs=False)
    requester = env.requester(1)
    addr = line_addr(3, 7, 8)
    requester.push(D.OP_ADD, D.SIZE_64, addr, 5)
    identity = env.apb.queue(spec.REG["ID"], None, 0)
    await env.run(cycles=1)
    first = requester.all[0] if requester.all else None
    if first is None or not first.sends or first.sends[0] != env.cycle:
        raise TestFailure("the first request did not leave in the first cycle after reset")
    await env.run(until=lambda: identity.done, max_cycles=64, what="APB read after reset")
    if identity.data != spec.REG_RESET["ID"] or identity.slverr:
        raise TestFailure(f"ID read in the first cycle after reset gave {identity.data:#x}")
    await env.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with misses, hits and snoops in flight, then traffic again."""
    env = await make_env(dut, NAME, seed=12, options=OPTIONS)
    env.home.snoop_rate = 0.02
    requesters = env.add_requesters(16, timeout=3000)
    addresses = [line_addr(s, t) for s in range(4) for t in range(6)]
    fill_random(env, requesters, 40, addresses, seed=12)
    await env.run(cycles=1500)
    await env.reset(cycles=12)
    env.check_quiet = True
    fill_random(env, requesters, 30, addresses, seed=13)
    await env.do(40, D.OP_ADD, D.SIZE_64, addresses[0], 3)
    await env.finish()


@cocotb.test()
async def test_int_ops_hit(dut):
    """Every integer opcode at 32 and 64 bits on resident lines."""
    env = await make_env(dut, NAME, seed=13, options=OPTIONS)
    await one_of_each(env, 2, lambda i, size: line_addr(9, 1 + i % 3, (8 * i) % 64
                                                         + (4 if size == D.SIZE_32 else 0)))
    await env.finish()


@cocotb.test()
async def test_int_ops_miss(dut):
    """Every integer opcode on missing lines, twelve lines in one set so ways are evicted."""
    env = await make_env(dut, NAME, seed=14, options=OPTIONS)
    tags = iter(range(1, 1000))

    def fresh(index, size):
        return line_addr(21, next(tags), (8 * index) % 64)

    await one_of_each(env, 4, fresh, warm=False)
    if env.home.writebacks == 0:
        raise TestFailure(f"{env.home.grants} lines granted into one set with no WRITEBACK")
    await env.finish()


@cocotb.test()
async def test_protocol_errors(dut):
    """Bad opcode, size, alignment, window and acks, counted in PROT_ERR_COUNT."""
    env = await make_env(dut, NAME, seed=15, options=OPTIONS)
    raw = env.raw(6)
    addr = line_addr(2, 3)
    cases = [
        dict(opc=20, size=D.SIZE_64, addr=addr),
        dict(opc=31, size=D.SIZE_32, addr=addr),
        dict(opc=D.OP_ADD, size=3, addr=addr),
        dict(opc=D.OP_ADD, size=D.SIZE_128, addr=addr),
        dict(opc=D.OP_ADD, size=D.SIZE_64, addr=addr + 4),
        dict(opc=D.OP_ADD, size=D.SIZE_32, addr=addr + 2),
        dict(opc=D.OP_CAS128, size=D.SIZE_64, addr=addr),
        dict(opc=D.OP_CAS128, size=D.SIZE_128, addr=addr + 8),
        dict(opc=D.OP_BAR_QUERY, size=D.SIZE_32, addr=64),
        dict(opc=D.OP_BAR_ARRIVE, size=D.SIZE_64, addr=0),
    ]
    for case in cases:
        request = raw.send(0, 0, expect_error=True, opnd=1, **case)
        await env.run(until=lambda: request.final is not None, max_cycles=400,
                      what=f"PROTOCOL_ERROR for {op_name(case['opc'])}")
    outside = raw.send(8, 0, D.OP_ADD, D.SIZE_64, addr, 1, expect_error=True)
    await env.run(until=lambda: outside.final is not None, max_cycles=400, what="window")
    errors = len(cases) + 1

    # ack over an in-flight slot is applied below it and answered with nothing
    first = raw.send(0, 0, D.OP_ADD, D.SIZE_64, line_addr(4, 9), 7)
    await env.run(cycles=4)
    raw.send_ack(1)
    errors += 1
    await env.run(until=lambda: first.final is not None, max_cycles=2000, what="seq 0")
    raw.resend(first)
    await env.run(cycles=200)
    if len(first.responses) != 2:
        raise TestFailure(f"seq 0 resent after a bad ack got {len(first.responses)} responses, "
                          f"expected the original and one replay")

    # ack over a FREE slot
    raw.send_ack(3)
    errors += 1
    await env.run(cycles=20)
    count = await env.read_reg("PROT_ERR_COUNT")
    if count != errors:
        raise TestFailure(f"PROT_ERR_COUNT {count}, expected {errors}")
    status = await env.read_reg("IRQ_STATUS")
    if not status >> spec.IRQ["PROT_ERR"] & 1:
        raise TestFailure(f"IRQ_STATUS {status:#x} without PROT_ERR")
    raw.send_ack(1)
    await env.run(cycles=20)
    await env.finish()


@cocotb.test()
async def test_apb_registers(dut):
    """ID, BUILD, reset values, read-write fields, W1C status and PSLVERR."""
    env = await make_env(dut, NAME, seed=16, options=OPTIONS)
    errors = []
    for name, value in spec.REG_RESET.items():
        data, slverr = await env.apb_read(spec.REG[name])
        if slverr or data != value:
            errors.append(f"{name} reads {data:#x} PSLVERR {slverr} after reset, expected {value:#x}")
    build, _ = await env.apb_read(spec.REG["BUILD"])
    if build != spec.build_word(OPTIONS):
        errors.append(f"BUILD reads {build:#x}, expected {spec.build_word(OPTIONS):#x}")
    writable = {"CTRL": 0x1, "SCRUB_INTERVAL": 0xFFFF, "IRQ_ENABLE": 0x3F,
                "MISS_TIMEOUT": 0xFFFFFF, "SYNC_IDLE": 0xFFFF}
    for name, mask in writable.items():
        for pattern in (0xFFFFFFFF, 0xA5A5A5A5, spec.REG_RESET[name]):
            await env.apb_write(spec.REG[name], pattern)
            data, slverr = await env.apb_read(spec.REG[name])
            if slverr or data != pattern & mask:
                errors.append(f"{name} wrote {pattern:#x} read {data:#x}")
    slverr = await env.apb_write(spec.REG["ID"], 0)
    data, _ = await env.apb_read(spec.REG["ID"])
    if slverr or data != spec.REG_RESET["ID"]:
        errors.append(f"write to ID: PSLVERR {slverr}, reads {data:#x} after")
    for addr in spec.UNMAPPED_ADDRESSES:
        data, slverr = await env.apb_read(addr)
        if not slverr or data:
            errors.append(f"read of unmapped {addr:#x}: PSLVERR {slverr}, data {data:#x}")
        if not await env.apb_write(addr, 0xFFFFFFFF):
            errors.append(f"write to unmapped {addr:#x} without PSLVERR")
    if env.apb.last_access_cycles != 2:
        errors.append(f"APB access phase took {env.apb.last_access_cycles} cycles, "
                      f"the specification gives one wait state")

    # W1C status: raise PROT_ERR with a bad opcode, then clear it
    raw = env.raw(8)
    bad = raw.send(0, 0, 25, D.SIZE_64, 0, expect_error=True)
    await env.run(until=lambda: bad.final is not None, max_cycles=400, what="bad opcode")
    await env.run(cycles=4)
    status = await env.read_reg("IRQ_STATUS")
    bit = 1 << spec.IRQ["PROT_ERR"]
    if not status & bit:
        errors.append(f"IRQ_STATUS {status:#x} without PROT_ERR after a bad opcode")
    if env.dut.irq.value:
        errors.append("irq high for PROT_ERR, which IRQ_ENABLE does not enable at reset")
    await env.apb_write(spec.REG["IRQ_ENABLE"], bit)
    await env.run(cycles=2)
    if not int(env.dut.irq.value):
        errors.append("irq low with PROT_ERR pending and enabled")
    await env.apb_write(spec.REG["IRQ_STATUS"], 0)
    if not await env.read_reg("IRQ_STATUS") & bit:
        errors.append("writing 0 to IRQ_STATUS cleared PROT_ERR")
    await env.apb_write(spec.REG["IRQ_STATUS"], bit)
    if await env.read_reg("IRQ_STATUS") & bit:
        errors.append("writing 1 to IRQ_STATUS did not clear PROT_ERR")
    await env.run(cycles=2)
    if int(env.dut.irq.value):
        errors.append("irq still high after IRQ_STATUS was cleared")
    await env.apb_write(spec.REG["PROT_ERR_COUNT"], 0)
    if await env.read_reg("PROT_ERR_COUNT"):
        errors.append("a write did not clear PROT_ERR_COUNT")
    if errors:
        for error in errors:
            env.log.error(error)
        raise TestFailure(f"{len(errors)} register errors, first: {errors[0]}")
    await env.finish()
