import math
import random
import struct
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer

BENCH = dict(
    toplevel="rfa_cache",
    sources=["rtl/rfa.f"],
    parameters={},
    defines={},
    sva=True,
    timeout_s=600,
)

# ENCODINGS
OP = dict(ADD=0, AND=1, OR=2, XOR=3, SWAP=8, CAS=9, LOAD=10, FADD=11, CAS128=12, MON_ARM=13)
SIZE_32, SIZE_64, SIZE_128 = 0, 1, 2
ST_OK, ST_CMP_FAIL, ST_POISONED = 0, 1, 2
WS = dict(INV=0, PEND=1, VALID=2, HELD=3, SNOOPED=4, REACQ=5)
SK = dict(MISS=0, IDLE=1, CHAIN=2, PEND=3, GONE=4)
PS = dict(NONE=0, FILL=1, RDO=2, SCRUB=3)
EV_FILL, EV_LOST, EV_WRITE = 0, 1, 2
MASK64 = (1 << 64) - 1
NUM_BANK = 8
SKIP_WINDOW = 5

# TAG-STAGE PORT GROUPS
LOOKUP_NAMES = ("ca_lk_hit", "ca_lk_set", "ca_lk_way", "ca_lk_state")
SNOOP_NAMES = ("ca_snp_kind", "ca_snp_set", "ca_snp_way")
MISS_NAMES = ("ca_miss_ack", "ca_miss_set", "ca_miss_way", "ca_vic_valid", "ca_vic_line",
              "ca_mb_alloc", "ca_mb_line")
MISS_DRIVE = dict(tr_miss_valid=1, co_mb_ok=1)


def line_of(set_index, tag):
    return (tag << 6) | set_index


# REFERENCE OPERATIONS
# One function computes an atomic on old rows, used by the reference model and by the
# ALU stand-in, which the cache treats as its environment.
def execute(opc, size, offset, opnd, old_rows):
    """Return (status, value, new_rows, write) for old rows [row0, row1]."""
    a64 = opnd & MASK64
    b64 = (opnd >> 64) & MASK64
    if opc == OP["CAS128"]:
        old = old_rows[0] | (old_rows[1] << 64)
        compare = opnd & ((1 << 128) - 1)
        swap = opnd >> 128
        if old == compare:
            return ST_OK, old, [swap & MASK64, swap >> 64], True
        return ST_CMP_FAIL, old, list(old_rows), False
    width = 32 if size == SIZE_32 else 64
    mask = (1 << width) - 1
    shift = 32 * ((offset >> 2) & 1) if width == 32 else 0
    old = (old_rows[0] >> shift) & mask
    a = a64 & mask
    b = ((opnd >> 64) & mask) if width == 32 else b64
    write = True
    status = ST_OK
    if opc == OP["ADD"]:
        new = (old + a) & mask
    elif opc == OP["AND"]:
        new = old & a
    elif opc == OP["OR"]:
        new = old | a
    elif opc == OP["XOR"]:
        new = old ^ a
    elif opc == OP["SWAP"]:
        new = a
    elif opc == OP["CAS"]:
        if old == a:
            new = b
        else:
            new, write, status = old, False, ST_CMP_FAIL
    elif opc == OP["FADD"] and width == 64:
        total = _double(old) + _double(a)
        new = 0x7FF8000000000000 if math.isnan(total) else _bits(total)
    elif opc in (OP["LOAD"], OP["MON_ARM"]):
        new, write = old, False
    else:
        raise ValueError(f"opcode {opc} not modeled")
    row0 = (old_rows[0] & ~(mask << shift) & MASK64) | (new << shift)
    return status, old, [row0, old_rows[1]], write


def _double(bits):
    return struct.unpack("<d", struct.pack("<Q", bits))[0]


def _bits(value):
    return struct.unpack("<Q", struct.pack("<d", value))[0]


class LineModel:
    """Reference image of the data array by (set, way): eight rows and poison bits."""

    def __init__(self):
        self.rows = {}

    def fill(self, index, data, poison):
        self.rows[index] = ([(data >> (64 * g)) & MASK64 for g in range(8)],
                            [(poison >> g) & 1 for g in range(8)])

    def apply(self, op):
        rows, poison = self.rows[op["index"]]
        bank = op["bank"]
        banks = [bank, bank + 1] if op["opc"] == OP["CAS128"] else [bank]
        old_rows = [rows[bank], rows[bank + 1] if op["opc"] == OP["CAS128"] else 0]
        if any(poison[b] for b in banks) or op.get("dbe"):
            return ST_POISONED, 0
        status, value, new_rows, write = execute(op["opc"], op["size"], op["offset"], op["opnd"],
                                                 old_rows)
        if write:
            for k, b in enumerate(banks):
                rows[b] = new_rows[k]
        return status, value

    def line_data(self, index):
        rows, poison = self.rows[index]
        return sum(r << (64 * g) for g, r in enumerate(rows)), sum(p << g for g, p in enumerate(poison))


class CacheBench:
    """Drives every input of rfa_cache at the falling edge and samples outputs after it.

    The bench stands in for the tracker (issue within the exported limits), rfa_coh
    (fills, read-outs, snoops, misses) and rfa_alu (two-stage integer result with its own
    one- and two-cycle forwarding).
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.model = LineModel()
        self.pending = deque()
        self.is_next = None
        self.operands = {}
        self.results = {}
        self.done = {}
        self.alu_recent = {}
        self.last_pick = {}
        self.last_fadd = {}
        self.last_pick_cycle = -100
        self.completions = []
        self.events = []
        self.errors = []
        self.rdo_data = []
        self.mon = []
        self.qrt = []
        self.arms = []
        self.lost_yield = []
        self.fill_req = None
        self.rdo_req = None
        self.fill_takes = []
        self.rdo_takes = []
        self.requests = deque()
        self.current = None
        self.picked = []
        self.next_id = 0
        self.cq_free = 64
        self.quarantine = 0
        self.err_map = False
        self.quarantine_due = []
        self.refused = []
        self.held = {}
        self.real_alu = not hasattr(dut, "xr_valid")
        self.cache = dut.u_cache if hasattr(dut, "u_cache") else dut

    # LOW-LEVEL DRIVE
    def set(self, name, value):
        getattr(self.dut, name).value = value

    def get(self, name):
        return int(getattr(self.dut, name).value)

    def idle_inputs(self):
        for name in ("lk_valid", "lk_alloc", "tr_chain_end_valid", "co_snp_valid", "tr_miss_valid",
                     "tr_miss_new", "co_mb_ok", "tr_press_valid", "co_yld_ready", "is_valid", "op_valid",
                     "op_dbe", "co_fill_valid", "co_rdo_valid", "co_rdo_lose", "tr_rdo_wait"):
            self.set(name, 0)
        if not self.real_alu:
            self.set("xr_valid", 0)
            self.set("xc_valid", 0)

    async def start(self):
        dut = self.dut
        for name in ("lk_line", "tr_chain_end_set", "tr_chain_end_way", "co_snp_line",
                     "tr_miss_line", "tr_press_set", "tr_press_way", "is_entry", "is_set", "is_way", "is_bank",
                     "is_skip_read", "is_opc", "is_size", "is_offset", "is_rid", "is_seq",
                     "is_pool", "op_opnd", "co_fill_set", "co_fill_way",
                     "co_fill_beat", "co_fill_data", "co_fill_poison", "co_rdo_set", "co_rdo_way",
                     "co_rdo_dest", "cfg_scrub_en", "cfg_scrub_interval", "er_quarantine",
                     "tr_claim_valid", "tr_claim_mask", "tr_claim_fp"):
            self.set(name, 0)
        if not self.real_alu:
            for name in ("xr_gran", "xr_wr_en", "xr_row", "xr_row_poison", "xr_status", "xr_tag",
                         "xc_status", "xc_value", "xc_tag"):
                self.set(name, 0)
        self.idle_inputs()
        self.set("rs_cq_free", 64)
        for bank in range(NUM_BANK):
            ram = self.cache.gen_bank[bank].u_ram
            ram.inj_req.value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    # PER-CYCLE LOOP
    async def run(self):
        while True:
            self.cycle += 1
            self.sample_registered()
            self.alu_step()
            self.drive()
            await Timer(1, unit="ns")
            self.sample_comb()
            await FallingEdge(self.dut.clk)

    def sample_registered(self):
        ev_valid = self.get("ca_ev_valid")
        ev_set = self.get("ca_ev_set")
        ev_way = self.get("ca_ev_way")
        for kind in (EV_FILL, EV_LOST, EV_WRITE):
            if (ev_valid >> kind) & 1:
                self.events.append((self.cycle, kind, (ev_set >> (6 * kind)) & 63,
                                    (ev_way >> (2 * kind)) & 3))
        if (ev_valid >> EV_LOST) & 1:
            self.lost_yield.append((self.cycle, self.get("ca_ev_lost_yield")))
        arm_valid = self.get("ca_hold_valid")
        for kind in (0, 1):
            if (arm_valid >> kind) & 1:
                self.arms.append((self.cycle, kind,
                                  (((self.get("ca_hold_set") >> (6 * kind)) & 63) << 2)
                                  | ((self.get("ca_hold_way") >> (2 * kind)) & 3)))
        if self.get("ca_ce") or self.get("ca_ue"):
            self.errors.append(dict(cycle=self.cycle, ce=self.get("ca_ce"), ue=self.get("ca_ue"),
                                    ce_count=self.get("ca_ce_count"),
                                    ue_count=self.get("ca_ue_count"), row=self.get("ca_err_row")))
        if self.get("ca_rdo_data_valid"):
            self.rdo_data.append(dict(cycle=self.cycle, dest=self.get("ca_rdo_dest"),
                                      data=self.get("ca_rdo_data"),
                                      poison=self.get("ca_rdo_poison"),
                                      dirty=self.get("ca_rdo_dirty")))
        if self.get("ca_qrt_valid"):
            index = (self.get("ca_qrt_set") << 2) | self.get("ca_qrt_way")
            self.qrt.append((self.cycle, index))
            if self.err_map:
                self.take_quarantine(index)
        if self.get("ca_mon_valid"):
            self.mon.append((self.get("ca_mon_rid"), self.get("ca_mon_set"), self.get("ca_mon_way")))

    def take_quarantine(self, index):
        """Stand in for the rfa_err map: refuse the last unquarantined way of a set, and
        show a taken way in er_quarantine from the next cycle on."""
        shown = self.quarantine
        for _, way_index in self.quarantine_due:
            shown |= 1 << way_index
        set_ways = (shown >> (index & ~3)) & 15
        if set_ways | (1 << (index & 3)) == 15:
            self.refused.append((self.cycle, index))
        else:
            self.quarantine_due.append((self.cycle + 1, index))

    # ALU STAND-IN
    def alu_step(self):
        """Take the S8 operation and schedule its result for S10."""
        if self.real_alu or not self.get("ax_valid"):
            return
        opc = self.get("ax_opc")
        size = self.get("ax_size")
        offset = self.get("ax_offset")
        gran = self.get("ax_gran")
        grans = [gran & 0x7FF, gran >> 11]
        data = self.get("ax_old_data")
        poison_in = self.get("ax_old_poison")
        opnd = self.get("ax_opnd")
        dbe = self.get("ax_opnd_dbe")
        tag = self.get("ax_tag")
        two = opc == OP["CAS128"]
        rows = [data & MASK64, data >> 64]
        poison = [poison_in & 1, (poison_in >> 1) & 1]
        from_sram = [True, True]
        for age in (4, 2, 1):
            older = self.alu_recent.get(self.cycle - age)
            if older is None or (age == 4 and not older["fadd"]):
                continue
            for k in range(2 if two else 1):
                for j in range(2 if older["two"] else 1):
                    if older["grans"][j] == grans[k]:
                        rows[k] = older["rows"][j]
                        poison[k] = older["poison"][j]
                        from_sram[k] = False
        live = [0, 1] if two else [0]
        if dbe or any(poison[k] for k in live):
            status, value, new_rows = ST_POISONED, 0, list(rows)
            wr_en = sum(1 << k for k in live if poison[k] and from_sram[k])
        else:
            status, value, new_rows, write = execute(opc, size, offset, opnd, rows)
            wr_en = sum(1 << k for k in live) if write else 0
        fadd = opc == OP["FADD"]
        self.alu_recent[self.cycle] = dict(grans=grans, rows=new_rows, poison=poison, two=two,
                                           fadd=fadd)
        self.alu_recent.pop(self.cycle - 5, None)
        assert self.cycle + (4 if fadd else 2) not in self.results, "two results in one slot"
        self.results[self.cycle + (4 if fadd else 2)] = dict(
            gran=gran, wr_en=wr_en, row=new_rows[0] | (new_rows[1] << 64),
            poison=poison[0] | (poison[1] << 1), status=status, tag=tag)
        self.done[self.cycle + 2] = dict(status=status, value=value, tag=tag)

    # DRIVE
    def drive(self):
        self.idle_inputs()
        if self.real_alu:
            self.results.clear()
            self.done.clear()
        result = self.results.pop(self.cycle, None)
        if result is not None:
            self.set("xr_valid", 1)
            self.set("xr_gran", result["gran"])
            self.set("xr_wr_en", result["wr_en"])
            self.set("xr_row", result["row"])
            self.set("xr_row_poison", result["poison"])
            self.set("xr_status", result["status"])
            self.set("xr_tag", result["tag"])
        done = self.done.pop(self.cycle, None)
        if done is not None:
            self.set("xc_valid", 1)
            self.set("xc_status", done["status"])
            self.set("xc_value", done["value"])
            self.set("xc_tag", done["tag"])
        operand = self.operands.pop(self.cycle, None)
        if operand is not None:
            self.set("op_valid", 1)
            self.set("op_opnd", operand["opnd"])
            self.set("op_dbe", operand.get("dbe", 0))
        if self.is_next is not None:
            op = self.is_next
            self.is_next = None
            self.set("is_valid", 1)
            self.set("is_entry", op["entry"])
            self.set("is_set", op["index"] >> 2)
            self.set("is_way", op["index"] & 3)
            self.set("is_bank", op["bank"])
            self.set("is_skip_read", op["skip"])
            self.set("is_opc", op["opc"])
            self.set("is_size", op["size"])
            self.set("is_offset", (op["bank"] << 3) | op["offset"])
            self.set("is_rid", (op["id"] >> 8) & 127)
            self.set("is_seq", op["id"] & 255)
            self.set("is_pool", op["id"] & 255)
            self.operands[self.cycle + 3] = op
        if self.fill_req is not None:
            index, beat, data, poison = self.fill_req["args"]
            self.set("co_fill_valid", 1)
            self.set("co_fill_set", index >> 2)
            self.set("co_fill_way", index & 3)
            self.set("co_fill_beat", beat)
            self.set("co_fill_data", data)
            self.set("co_fill_poison", poison)
        if self.rdo_req is not None and self.cycle > self.rdo_req.get("until", self.cycle):
            self.rdo_req = None
        if self.rdo_req is not None and self.cycle >= self.rdo_req["first"]:
            index, dest, lose = self.rdo_req["args"]
            self.set("co_rdo_valid", 1)
            self.set("co_rdo_set", index >> 2)
            self.set("co_rdo_way", index & 3)
            self.set("co_rdo_dest", dest)
            self.set("co_rdo_lose", lose)
        for name, value in self.held.items():
            self.set(name, value)
        self.set("rs_cq_free", self.cq_free)
        for due in [d for d in self.quarantine_due if d[0] <= self.cycle]:
            self.quarantine |= 1 << due[1]
            self.quarantine_due.remove(due)
        self.set("er_quarantine", self.quarantine)
        if self.requests:
            self.current = self.requests.popleft()
            for name, value in self.current[0].items():
                self.set(name, value)

    # COMBINATIONAL SAMPLE AND PICK
    def sample_comb(self):
        if self.get("cp_valid"):
            self.completions.append(dict(cycle=self.cycle, status=self.get("cp_status"),
                                         value=self.get("cp_value"), entry=self.get("cp_entry"),
                                         key=(self.get("cp_rid") << 8) | self.get("cp_pool")))
        if self.fill_req is not None and self.get("ca_fill_ready"):
            self.fill_takes.append(self.cycle)
            self.fill_req["event"].set()
            self.fill_req = None
        if self.rdo_req is not None and self.get("ca_rdo_ready"):
            self.rdo_takes.append(self.cycle)
            self.rdo_req["cycle"] = self.cycle
            self.rdo_req["event"].set()
            if self.rdo_req.get("linger", 0) > 0 and "until" not in self.rdo_req:
                self.rdo_req["until"] = self.cycle + self.rdo_req["linger"]
            elif "until" not in self.rdo_req:
                self.rdo_req = None
        if self.current is not None:
            _, names, event, store = self.current
            store.update({name: self.get(name) for name in names})
            self.current = None
            event.set()
        self.pick()

    def pick(self):
        if not self.pending:
            return
        op = self.pending[0]
        if self.cycle < op["earliest"] or self.cycle < self.last_pick_cycle + op["gap"]:
            return
        grans = [(op["index"] << 3) | op["bank"]]
        if op["opc"] == OP["CAS128"]:
            grans.append((op["index"] << 3) | (op["bank"] + 1))
        skip = 0
        for k, gran in enumerate(grans):
            if self.cycle - self.last_pick.get(gran, -100) <= SKIP_WINDOW:
                skip |= 1 << k
            if self.cycle - self.last_fadd.get(gran, -100) < 4:
                return
        fadd = op["opc"] == OP["FADD"]
        rd_ok = self.get("ca_rd_ok")
        wr_ok = self.get("ca_wr_ok_fp" if fadd else "ca_wr_ok_int")
        if not self.get("ca_cmp_ok_fp" if fadd else "ca_cmp_ok_int"):
            return
        for k, gran in enumerate(grans):
            bank = gran & 7
            if not (wr_ok >> bank) & 1:
                return
            if not (skip >> k) & 1 and not (rd_ok >> bank) & 1:
                return
        self.pending.popleft()
        for gran in grans:
            self.last_pick[gran] = self.cycle
            if fadd:
                self.last_fadd[gran] = self.cycle
        self.last_pick_cycle = self.cycle
        op["skip"] = skip
        op["pick"] = self.cycle
        op["expected"] = self.model.apply(op)
        self.picked.append(op)
        self.is_next = op

    # TEST-SIDE HELPERS
    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def comb(self, drives, names):
        """Drive one-cycle inputs and return named outputs of that cycle."""
        store = {}
        event = Event()
        self.requests.append((dict(drives), names, event, store))
        await event.wait()
        return store

    async def script(self, steps):
        """Drive one (drives, names) step per cycle in consecutive cycles and return the
        samples of every step."""
        stores = []
        event = None
        for drives, names in steps:
            store = {}
            event = Event()
            self.requests.append((dict(drives), names, event, store))
            stores.append(store)
        await event.wait()
        return stores

    async def lookup(self, line, alloc=1, i2=None, i3=None):
        """Look a line up in I1 and return the record of I3, where lk_alloc is driven.
        i2 and i3 add drives to the two later cycles."""
        stores = await self.script([(dict(lk_valid=1, lk_line=line), ()),
                                    (dict(i2 or {}), ()),
                                    (dict(i3 or {}, lk_alloc=alloc), LOOKUP_NAMES)])
        return stores[-1]

    async def miss(self, line):
        """Present a miss in two cycles, the second without tr_miss_new, and return the
        acknowledge registered for the second."""
        stores = await self.script([(dict(MISS_DRIVE, tr_miss_line=line, tr_miss_new=1), ()),
                                    (dict(MISS_DRIVE, tr_miss_line=line), ()),
                                    ({}, MISS_NAMES)])
        return stores[-1]

    async def miss_each_cycle(self, line, limit, extra=None):
        """Present a miss in every cycle until it is acknowledged. extra(cycle) may add
        drives to a cycle. Return the acknowledge and the cycle of its decision."""
        await self.comb(dict(MISS_DRIVE, tr_miss_line=line, tr_miss_new=1), ())
        for _ in range(limit):
            drives = dict(MISS_DRIVE, tr_miss_line=line)
            if extra is not None:
                drives.update(extra(self.cycle + 1))
            got = await self.comb(drives, MISS_NAMES)
            if got["ca_miss_ack"]:
                return got, self.cycle - 1
        return got, None

    async def snoop(self, line):
        """Present a snoop and return the match registered for it."""
        stores = await self.script([(dict(co_snp_valid=1, co_snp_line=line), ()),
                                    ({}, SNOOP_NAMES)])
        return stores[-1]

    async def chain_end(self, index):
        await self.comb(dict(tr_chain_end_valid=1, tr_chain_end_set=index >> 2,
                             tr_chain_end_way=index & 3), ())

    async def fill_beat(self, index, beat, data, poison=0):
        event = Event()
        self.fill_req = dict(args=(index, beat, data, poison), event=event)
        await event.wait()

    async def fill_line(self, index, data, poison=0):
        await self.fill_beat(index, 0, data & ((1 << 256) - 1), poison & 15)
        await self.fill_beat(index, 1, data >> 256, poison >> 4)
        self.model.fill(index, data, poison)

    async def read_out(self, index, dest=0, lose=1, first=0):
        """Ask for a read-out from bench cycle first on and return its data."""
        event = Event()
        self.rdo_req = dict(args=(index, dest, lose), event=event, first=first)
        await event.wait()
        taken = self.rdo_req_cycle = self.cycle
        await self.cycles(8)
        found = [r for r in self.rdo_data if r["dest"] == dest and r["cycle"] > taken]
        assert found, "read-out returned no data"
        return found[0]

    async def acquire(self, line, data=None, poison=0):
        """Miss, fill and return the (set, way) index that now holds line."""
        if data is None:
            data = random.getrandbits(512)
        ack = await self.miss(line)
        assert ack["ca_miss_ack"], f"miss for line {line:#x} not acknowledged"
        index = (ack["ca_miss_set"] << 2) | ack["ca_miss_way"]
        await self.fill_line(index, data, poison)
        await self.cycles(2)
        return index

    def atomic(self, index, bank, opc, size=SIZE_64, offset=0, opnd=None, gap=1, dbe=0):
        if opnd is None:
            opnd = random.getrandbits(256)
        op = dict(id=self.next_id, entry=self.next_id % 64, index=index, bank=bank, opc=opc,
                  size=size, offset=offset, opnd=opnd, gap=gap, earliest=0, dbe=dbe)
        self.next_id += 1
        self.pending.append(op)
        return op

    async def drain(self, limit=400):
        for _ in range(limit):
            if not self.pending and not self.results and not self.done and self.is_next is None \
                    and not self.operands and self.get_in_flight() == 0:
                await self.cycles(3)
                return
            await self.cycles(1)
        raise AssertionError("operations did not drain")

    def get_in_flight(self):
        return sum(1 for op in self.picked if "checked" not in op and op["pick"] + 10 > self.cycle)

    def check_completions(self):
        """Every picked operation completes once, in S10, with the model's answer."""
        ops = [op for op in self.picked if "checked" not in op]
        done = [c for c in self.completions if "checked" not in c]
        assert len(done) == len(ops), f"{len(done)} completions for {len(ops)} operations"
        by_key = {}
        for comp in done:
            assert comp["key"] not in by_key, "two completions for one operation"
            by_key[comp["key"]] = comp
        for op in ops:
            comp = by_key[op["id"] & 0x7FFF]
            status, value = op["expected"]
            assert comp["cycle"] == op["pick"] + 7, "completion not in S10"
            assert comp["status"] == status, \
                f"op {op['id']} opc {op['opc']} gap {op['gap']}: status {comp['status']}, expected {status}"
            assert comp["value"] == value, \
                f"op {op['id']} opc {op['opc']} gap {op['gap']}: value {comp['value']:#x}, expected {value:#x}"
            op["checked"] = comp["checked"] = True

    async def check_line(self, index):
        """Read the line out (it leaves the cache) and compare with the model."""
        data, poison = self.model.line_data(index)
        got = await self.read_out(index, dest=0x11, lose=1)
        assert got["data"] == data, f"line {index:#x} data differs from the model"
        assert got["poison"] == poison, f"line {index:#x} poison {got['poison']:#x}, expected {poison:#x}"
        return got

    async def reset(self, cycles=3):
        """Hold rst_n low at a falling edge and drop every request the bench holds."""
        self.dut.rst_n.value = 0
        self.pending.clear()
        self.is_next = None
        self.operands.clear()
        self.results.clear()
        self.done.clear()
        self.alu_recent.clear()
        self.fill_req = None
        self.rdo_req = None
        self.held = {}
        self.model = LineModel()
        self.picked = [op for op in self.picked if "checked" in op]
        self.completions = [c for c in self.completions if "checked" in c]
        await self.cycles(cycles)
        self.pending.clear()
        self.results.clear()
        self.done.clear()
        self.operands.clear()
        self.is_next = None
        self.picked = [op for op in self.picked if "checked" in op]
        self.completions = [c for c in self.completions if "checked" in c]
        self.dut.rst_n.value = 1

    async def inject(self, bank, row, mask):
        ram = self.cache.gen_bank[bank].u_ram
        await FallingEdge(self.dut.clk)
        ram.inj_addr.value = row
        ram.inj_mask.value = mask
        ram.inj_req.value = 1
        await FallingEdge(self.dut.clk)
        ram.inj_req.value = 0


async def new_bench(dut):
    bench = CacheBench(dut)
    await bench.start()
    await bench.cycles(2)
    return bench


# TESTS
@cocotb.test()
async def miss_fill_hit(dut):
    """A miss takes an INV way, the fill makes it VALID and a lookup then hits and pins."""
    bench = await new_bench(dut)
    line = line_of(5, 0x123)
    got = await bench.lookup(line)
    assert not got["ca_lk_hit"]
    ack = await bench.miss(line)
    assert ack["ca_miss_ack"] and ack["ca_miss_set"] == 5 and ack["ca_miss_way"] == 0
    assert ack["ca_mb_alloc"] and ack["ca_mb_line"] == line and not ack["ca_vic_valid"]
    got = await bench.lookup(line, alloc=0)
    assert got["ca_lk_hit"] and got["ca_lk_state"] == WS["PEND"]
    snoop = await bench.snoop(line)
    assert snoop["ca_snp_kind"] == SK["PEND"]
    # The lookup under the snoop wait still reads PEND. Only a request that joins the
    # line's chain can meet it, and the tracker reads the record only for a new chain.
    got = await bench.lookup(line, alloc=0)
    assert got["ca_lk_hit"] and got["ca_lk_state"] == WS["PEND"], \
        f"PEND way under a snoop wait reported {got['ca_lk_state']}"
    index = (5 << 2) | 0
    data = random.getrandbits(512)
    await bench.fill_line(index, data)
    await bench.cycles(6)
    assert any(e[1] == EV_FILL and e[2] == 5 and e[3] == 0 for e in bench.events)
    # The snoop that met the acquire holds the filled line
    got = await bench.lookup(line)
    assert got["ca_lk_hit"] and got["ca_lk_way"] == 0 and got["ca_lk_state"] == WS["HELD"]
    assert [arm[1:] for arm in bench.arms] == [(0, index)], f"hold arms {bench.arms}"
    # A second snoop also sees a chain and finds the way held already
    snoop = await bench.snoop(line)
    assert snoop["ca_snp_kind"] == SK["CHAIN"]
    got = await bench.lookup(line, alloc=0)
    assert got["ca_lk_state"] == WS["HELD"]
    await bench.check_line(index)
    await bench.cycles(2)
    got = await bench.lookup(line, alloc=0)
    assert got["ca_lk_hit"] and got["ca_lk_state"] == WS["REACQ"], "chained way must stay REACQ"
    assert any(e[1] == EV_LOST and e[2] == 5 for e in bench.events)
    snoop = await bench.snoop(line)
    assert snoop["ca_snp_kind"] == SK["GONE"]
    # The chain acquires the line again into its own way, with no victim
    ack = await bench.miss(line)
    assert ack["ca_miss_ack"] and ack["ca_miss_way"] == 0
    assert ack["ca_vic_valid"] == 0
    got = await bench.lookup(line, alloc=0)
    assert got["ca_lk_state"] == WS["PEND"]


@cocotb.test()
async def forwarding_every_gap(dut):
    """Operations on one granule at every issue gap from 1 to 6 match the model."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(9, 0x40))
    for gap in range(1, 7):
        for _ in range(10):
            opc = random.choice([OP["ADD"], OP["ADD"], OP["SWAP"], OP["XOR"], OP["LOAD"], OP["CAS"]])
            opnd = random.getrandbits(256)
            if opc == OP["CAS"] and random.random() < 0.5:
                rows, _ = bench.model.rows[index]
                opnd = (opnd & ~MASK64) | rows[3]
            bench.atomic(index, 3, opc, SIZE_64, 0, opnd, gap=gap)
        await bench.drain()
        bench.check_completions()
    skipped = [op for op in bench.picked if op["skip"]]
    assert skipped, "no operation skipped its read"
    await bench.check_line(index)


@cocotb.test()
async def packed_words_one_granule(dut):
    """32-bit counters at offsets 0 and 4 share a row and must not lose updates."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(12, 0x77), data=0)
    for _ in range(60):
        offset = random.choice([0, 4])
        size = SIZE_32
        opc = OP["ADD"]
        if random.random() < 0.15:
            size, offset = SIZE_64, 0
        bench.atomic(index, 6, opc, size, offset, random.getrandbits(40), gap=random.choice([1, 1, 2, 3, 4, 6]))
    await bench.drain()
    bench.check_completions()
    # CAS128 beside 64-bit operations on either half
    for _ in range(30):
        if random.random() < 0.4:
            rows, _ = bench.model.rows[index]
            opnd = rows[4] | (rows[5] << 64) | (random.getrandbits(128) << 128)
            bench.atomic(index, 4, OP["CAS128"], SIZE_128, 0, opnd, gap=random.choice([1, 2, 5]))
        else:
            bench.atomic(index, random.choice([4, 5]), OP["ADD"], SIZE_64, 0,
                         random.getrandbits(64), gap=random.choice([1, 3, 6]))
    await bench.drain()
    bench.check_completions()
    await bench.check_line(index)


@cocotb.test()
async def victim_choice(dut):
    """Victims are INV first, then pseudo-LRU among unpinned, unquarantined ways."""
    bench = await new_bench(dut)
    set_index = 20
    lines = [line_of(set_index, 0x100 + w) for w in range(4)]
    indices = []
    for line in lines:
        indices.append(await bench.acquire(line))
    assert [i & 3 for i in indices] == [0, 1, 2, 3], f"INV ways not taken in order: {indices}"
    await bench.cycles(2)
    assert not (bench.get("ca_set_usable") >> set_index) & 1, "set with every way pinned is usable"
    # Touch order 0,1,2,3 by the misses, so the pseudo-LRU tree points at way 0 once free
    for way in (0, 1, 2, 3):
        await bench.chain_end((set_index << 2) | way)
    await bench.cycles(2)
    assert (bench.get("ca_set_usable") >> set_index) & 1
    plru = PseudoLru()
    for way in (0, 1, 2, 3):
        plru.touch(way)
    # Pin way 0 again with a lookup, quarantine way 1
    got = await bench.lookup(lines[0])
    assert got["ca_lk_hit"] and got["ca_lk_way"] == 0
    plru.touch(0)
    bench.quarantine = 1 << ((set_index << 2) | 1)
    await bench.cycles(2)
    expected = plru.pick([False, False, True, True])
    new_line = line_of(set_index, 0x200)
    ack = await bench.miss(new_line)
    assert ack["ca_miss_ack"] and ack["ca_miss_way"] == expected, \
        f"victim way {ack['ca_miss_way']}, expected {expected}"
    assert ack["ca_vic_valid"] == 1 and ack["ca_vic_line"] == lines[expected]
    victim_index = (set_index << 2) | expected
    # The fill waits for the victim's read-out
    fill_task = cocotb.start_soon(bench.fill_line(victim_index, random.getrandbits(512)))
    await bench.cycles(6)
    assert not fill_task.done(), "fill went in before the victim read-out"
    old_data, _ = bench.model.line_data(victim_index)
    got = await bench.read_out(victim_index, dest=3, lose=0)
    assert got["data"] == old_data, "victim read-out data differs from the model"
    await fill_task
    await bench.cycles(3)
    got = await bench.lookup(new_line, alloc=0)
    assert got["ca_lk_hit"] and got["ca_lk_state"] == WS["VALID"]
    got = await bench.lookup(lines[expected], alloc=0)
    assert not got["ca_lk_hit"]


class PseudoLru:
    """Three-bit tree: bit 0 selects the older pair, bits 1 and 2 the older way in a pair."""

    def __init__(self):
        self.bits = [0, 0, 0]

    def touch(self, way):
        self.bits[0] = 0 if way >= 2 else 1
        if way >= 2:
            self.bits[2] = 0 if way == 3 else 1
        else:
            self.bits[1] = 0 if way == 1 else 1

    def pick(self, allowed):
        left = allowed[0] or allowed[1]
        right = allowed[2] or allowed[3]
        go_right = right if self.bits[0] else not left
        if go_right:
            first, second, bit = 2, 3, self.bits[2]
        else:
            first, second, bit = 0, 1, self.bits[1]
        preferred = second if bit else first
        other = first if bit else second
        return preferred if allowed[preferred] else other


@cocotb.test()
async def single_and_double_flips(dut):
    """Single flips are corrected and rewritten, double flips poison the granule."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(33, 0x55))
    # Single flip in bank 2, then a LOAD and an ADD
    await bench.inject(2, index, 1 << random.randrange(73))
    bench.atomic(index, 2, OP["LOAD"], gap=1)
    bench.atomic(index, 2, OP["ADD"], opnd=5, gap=1)
    await bench.drain()
    bench.check_completions()
    ce = [e for e in bench.errors if e["ce"]]
    assert len(ce) == 1 and ce[0]["row"] == (2 << 8) | index, f"corrected reports {bench.errors}"
    # The LOAD rewrote the row, so a later read is clean
    bench.atomic(index, 2, OP["LOAD"], gap=1)
    await bench.drain()
    bench.check_completions()
    assert len(bench.errors) == 1, "corrected row was not written back"
    # Double flip in bank 5: POISONED, reported once, then stored poison
    await bench.inject(5, index, (1 << 3) | (1 << 40))
    bench.atomic(index, 5, OP["ADD"], opnd=1, gap=1)
    bench.model.rows[index][1][5] = 1
    await bench.drain()
    bench.check_completions()
    ue = [e for e in bench.errors if e["ue"]]
    assert len(ue) == 1 and ue[0]["row"] == (5 << 8) | index
    bench.atomic(index, 5, OP["SWAP"], gap=7)
    bench.atomic(index, 4, OP["ADD"], opnd=9, gap=1)
    await bench.drain()
    bench.check_completions()
    assert len([e for e in bench.errors if e["ue"]]) == 1, "stored poison reported again"
    # The line goes out with the poison bit of granule 5 and the raw data
    data, poison = bench.model.line_data(index)
    got = await bench.read_out(index, dest=0x12, lose=1)
    assert got["poison"] == poison == (1 << 5)
    keep = ~(MASK64 << (64 * 5))
    assert got["data"] & keep == data & keep


@cocotb.test()
async def fill_under_stream(dut):
    """A fill to the bank of a one-word stream gets in by reserving a slot."""
    bench = await new_bench(dut)
    hot = await bench.acquire(line_of(2, 0x10))
    other_line = line_of(3, 0x11)
    ack = await bench.miss(other_line)
    assert ack["ca_miss_ack"]
    other = (ack["ca_miss_set"] << 2) | ack["ca_miss_way"]
    for _ in range(80):
        bench.atomic(hot, 0, OP["ADD"], opnd=random.getrandbits(64), gap=1)
    await bench.cycles(12)
    start = bench.cycle
    await bench.fill_line(other, random.getrandbits(512))
    waited = bench.cycle - start
    assert waited < 30, f"fill waited {waited} cycles behind the stream"
    await bench.drain()
    bench.check_completions()
    gaps = [b["pick"] - a["pick"] for a, b in zip(bench.picked, bench.picked[1:])]
    assert sum(gaps) <= len(gaps) + 6, f"stream lost too many slots: {gaps}"
    await bench.check_line(hot)
    await bench.check_line(other)


@cocotb.test()
async def snoop_idle_and_scrub(dut):
    """An idle line is snooped at once; scrub rewrites a flipped granule on an idle line."""
    bench = await new_bench(dut)
    line_a = line_of(40, 0x31)
    index_a = await bench.acquire(line_a)
    await bench.chain_end(index_a)
    await bench.cycles(2)
    snoop = await bench.snoop(line_a)
    assert snoop["ca_snp_kind"] == SK["IDLE"]
    got = await bench.lookup(line_a, alloc=0)
    assert got["ca_lk_state"] == WS["SNOOPED"]
    await bench.check_line(index_a)
    await bench.cycles(2)
    got = await bench.lookup(line_a, alloc=0)
    assert not got["ca_lk_hit"], "snooped idle line is still present"
    # Scrub
    line_b = line_of(0, 0x32)
    index_b = await bench.acquire(line_b)
    assert index_b == 0
    await bench.chain_end(index_b)
    await bench.inject(6, index_b, 1 << 17)
    bench.dut.cfg_scrub_interval.value = 4
    bench.dut.cfg_scrub_en.value = 1
    await bench.cycles(40)
    bench.dut.cfg_scrub_en.value = 0
    ce = [e for e in bench.errors if e["ce"]]
    assert ce and ce[0]["row"] == (6 << 8) | index_b, f"scrub reports {bench.errors}"
    count = len(bench.errors)
    bench.atomic(index_b, 6, OP["LOAD"], gap=1)
    await bench.drain()
    bench.check_completions()
    assert len(bench.errors) == count, "scrub did not rewrite the corrected granule"
    got = await bench.check_line(index_b)
    assert got["dirty"] == 0, "a corrected rewrite made the line dirty"


@cocotb.test()
async def random_mix(dut):
    """Random operations on four lines of two sets, with single flips between bursts."""
    bench = await new_bench(dut)
    indices = [await bench.acquire(line_of(s, 0x900 + k)) for s in (7, 8) for k in range(2)]
    for burst in range(6):
        for _ in range(40):
            index = random.choice(indices)
            opc = random.choice([OP["ADD"], OP["AND"], OP["OR"], OP["XOR"], OP["SWAP"], OP["CAS"],
                                 OP["LOAD"], OP["CAS128"]])
            if opc == OP["CAS128"]:
                bank, size, offset = random.choice([0, 2, 4, 6]), SIZE_128, 0
            else:
                bank = random.randrange(8)
                size = random.choice([SIZE_32, SIZE_64])
                offset = random.choice([0, 4]) if size == SIZE_32 else 0
            bench.atomic(index, bank, opc, size, offset, random.getrandbits(256),
                         gap=random.choice([1, 1, 1, 2, 3, 4, 5, 6, 7]))
        await bench.drain()
        bench.check_completions()
        index = random.choice(indices)
        await bench.inject(random.randrange(8), index, 1 << random.randrange(73))
    for index in indices:
        await bench.check_line(index)


@cocotb.test()
async def fadd_then_every_op(dut):
    """FADD followed by SWAP, LOAD, CAS and ADD on its word at every gap from 1 to 6."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(17, 0x61), data=_bits(1.5))
    for gap in range(1, 7):
        for opc in (OP["SWAP"], OP["LOAD"], OP["CAS"], OP["ADD"], OP["FADD"]):
            bench.atomic(index, 0, OP["FADD"], opnd=_bits(random.uniform(-8, 8)), gap=1)
            opnd = random.getrandbits(256)
            if opc == OP["SWAP"]:
                opnd = _bits(random.uniform(-100, 100))
            if opc == OP["FADD"]:
                opnd = _bits(random.uniform(-8, 8))
            bench.atomic(index, 0, opc, opnd=opnd, gap=gap)
            bench.atomic(index, 1, OP["ADD"], opnd=1, gap=1)
        await bench.drain()
        bench.check_completions()
    fadd_gaps = [b["pick"] - a["pick"] for a, b in zip(bench.picked, bench.picked[1:])
                 if a["opc"] == OP["FADD"] and b["bank"] == 0]
    assert min(fadd_gaps) >= 4 and 4 in fadd_gaps and 5 in fadd_gaps and 6 in fadd_gaps
    await bench.check_line(index)


@cocotb.test()
async def set_pressure_yield(dut):
    """A starving set gets back the way that the tracker names. The yield arms the hold one
    cycle after it is taken, and its read-out makes the way INV and takes it from its chain."""
    bench = await new_bench(dut)
    set_index = 50
    lines = [line_of(set_index, 0x300 + w) for w in range(4)]
    for line in lines:
        await bench.acquire(line)
    await bench.cycles(2)
    assert not (bench.get("ca_set_usable") >> set_index) & 1
    target = 2
    bench.held = dict(tr_press_valid=1, tr_press_set=set_index, tr_press_way=target,
                      co_yld_ready=0)
    await bench.cycles(4)
    assert bench.get("ca_yld_valid") == 1
    assert bench.get("ca_yld_set") == set_index and bench.get("ca_yld_way") == target
    assert bench.get("ca_yld_line") == lines[target]
    got = await bench.comb(dict(co_yld_ready=1), ("ca_yld_valid",))
    assert got["ca_yld_valid"] == 1
    taken = bench.cycle
    bench.held = {}
    await bench.cycles(2)
    assert bench.get("ca_yld_valid") == 0
    index = (set_index << 2) | target
    assert bench.arms == [(taken + 1, 1, index)], f"hold arms {bench.arms}"
    got = await bench.lookup(lines[target], alloc=0)
    assert got["ca_lk_state"] == WS["HELD"]
    await bench.check_line(index)
    await bench.cycles(3)
    lost = [e for e in bench.events if e[1] == EV_LOST]
    assert lost and lost[-1][2:] == (set_index, target)
    assert bench.lost_yield and bench.lost_yield[-1] == (lost[-1][0], 1), "LOST not marked yield"
    got = await bench.lookup(lines[target], alloc=0)
    assert not got["ca_lk_hit"], "yielded line is still present"
    assert (bench.get("ca_set_usable") >> set_index) & 1, "yielded way not usable"
    ack = await bench.miss(line_of(set_index, 0x3FF))
    assert ack["ca_miss_ack"] and ack["ca_miss_way"] == target


@cocotb.test()
async def yield_dropped_by_snoop(dut):
    """A yield that waits for rfa_coh is withdrawn when a snoop holds its way, and no new
    yield is raised on the set while that way is HELD."""
    bench = await new_bench(dut)
    set_index = 51
    lines = [line_of(set_index, 0x310 + w) for w in range(4)]
    for line in lines:
        await bench.acquire(line)
    await bench.cycles(2)
    target = 1
    bench.held = dict(tr_press_valid=1, tr_press_set=set_index, tr_press_way=target,
                      co_yld_ready=0)
    await bench.cycles(4)
    assert bench.get("ca_yld_valid") == 1 and bench.get("ca_yld_way") == target
    got = await bench.snoop(lines[target])
    assert got["ca_snp_kind"] == SK["CHAIN"]
    matched = bench.cycle - 1
    for _ in range(6):
        await bench.cycles(1)
        assert bench.get("ca_yld_valid") == 0, "yield kept on a HELD way"
    bench.held = dict(tr_press_valid=1, tr_press_set=set_index, tr_press_way=(target + 1) % 4,
                      co_yld_ready=0)
    for _ in range(6):
        await bench.cycles(1)
        assert bench.get("ca_yld_valid") == 0, "yield raised on a set with a HELD way"
    bench.held = {}
    index = (set_index << 2) | target
    assert bench.arms == [(matched + 1, 0, index)], f"hold arms {bench.arms}"
    await bench.check_line(index)
    await bench.cycles(3)
    assert bench.lost_yield[-1][1] == 0, "snoop read-out marked as a yield"
    got = await bench.lookup(lines[target], alloc=0)
    assert got["ca_lk_hit"] and got["ca_lk_state"] == WS["REACQ"]


@cocotb.test()
async def snoop_frees_way_for_waiting_chain(dut):
    """A snoop read-out on a set where the tracker has a chain waiting for a way frees the
    way as a yield does, so the waiting line can take it."""
    bench = await new_bench(dut)
    set_index = 52
    lines = [line_of(set_index, 0x320 + w) for w in range(4)]
    for line in lines:
        await bench.acquire(line)
    await bench.cycles(2)
    assert not (bench.get("ca_set_usable") >> set_index) & 1
    target = 3
    got = await bench.snoop(lines[target])
    assert got["ca_snp_kind"] == SK["CHAIN"] and got["ca_snp_way"] == target
    bench.held = dict(tr_rdo_wait=1)
    index = (set_index << 2) | target
    await bench.check_line(index)
    await bench.cycles(3)
    bench.held = {}
    lost = [e for e in bench.events if e[1] == EV_LOST]
    assert lost and lost[-1][2:] == (set_index, target)
    assert bench.lost_yield and bench.lost_yield[-1] == (lost[-1][0], 1), "LOST not marked yield"
    got = await bench.lookup(lines[target], alloc=0)
    assert not got["ca_lk_hit"], "snooped line kept its way REACQ"
    assert (bench.get("ca_set_usable") >> set_index) & 1, "freed way not usable"
    ack = await bench.miss(line_of(set_index, 0x3FE))
    assert ack["ca_miss_ack"] and ack["ca_miss_way"] == target
    assert ack["ca_vic_valid"] == 0


@cocotb.test()
async def chain_end_after_yield_read(dut):
    """A miss waits for a way that a yield read-out frees. The old chain, which has not
    seen the LOST event yet, ends on the way in the cycle of that event. The miss takes the
    way in the cycle after, and keeps its chain pin after the fill."""
    bench = await new_bench(dut)
    set_index = 53
    lines = [line_of(set_index, 0x340 + w) for w in range(4)]
    for line in lines:
        await bench.acquire(line)
    await bench.cycles(2)
    target = 2
    got = await bench.snoop(lines[target])
    assert got["ca_snp_kind"] == SK["CHAIN"] and got["ca_snp_way"] == target
    index = (set_index << 2) | target
    bench.held = dict(tr_rdo_wait=1)
    reader = cocotb.start_soon(bench.read_out(index, dest=0x11, lose=1))

    # miss in every cycle, and end the old chain in the cycle after the read-out
    read_cycles = []

    def stale_end(cycle):
        if not read_cycles and int(bench.cache.u_tags.rdo_read_valid.value):
            read_cycles.append(cycle - 1)
        if read_cycles and cycle == read_cycles[0] + 1:
            return dict(tr_chain_end_valid=1, tr_chain_end_set=set_index,
                        tr_chain_end_way=target)
        return {}

    new_line = line_of(set_index, 0x3FD)
    ack, decided = await bench.miss_each_cycle(new_line, 40, stale_end)
    await reader
    bench.held = {}
    assert read_cycles, "no read-out seen"
    read_cycle = read_cycles[0]
    assert ack["ca_miss_ack"] and ack["ca_miss_way"] == target
    lost = [e for e in bench.events if e[1] == EV_LOST]
    assert lost and lost[-1] == (read_cycle + 1, EV_LOST, set_index, target)
    assert decided == read_cycle + 2, \
        f"miss taken in cycle {decided}, read-out in cycle {read_cycle}"

    await bench.fill_line(index, random.getrandbits(512))
    await bench.cycles(8)
    assert not (bench.get("ca_set_usable") >> set_index) & 1, \
        "the old chain's end unpinned the way of the new line"
    ack = await bench.miss(line_of(set_index, 0x3FC))
    assert not ack["ca_miss_ack"], "a second miss took the way of a live chain"


@cocotb.test()
async def yield_way_waits_for_lost(dut):
    """A set-pressure yield frees a way while a miss of the set asks in every cycle. The
    read-out record is applied in the cycle of the LOST event, so the miss gets the way
    one cycle later, after the tracker has dropped it from the old chain. The case needs a
    miss in the exact cycles of the read-out, which the top-level benches do not aim at, so
    it is driven here."""
    bench = await new_bench(dut)
    set_index = 54
    lines = [line_of(set_index, 0x360 + w) for w in range(4)]
    for line in lines:
        await bench.acquire(line)
    await bench.cycles(2)
    target = 1
    index = (set_index << 2) | target
    bench.held = dict(tr_press_valid=1, tr_press_set=set_index, tr_press_way=target,
                      co_yld_ready=0)
    await bench.cycles(4)
    assert bench.get("ca_yld_valid") == 1
    await bench.comb(dict(co_yld_ready=1), ())
    bench.held = {}
    reader = cocotb.start_soon(bench.read_out(index, dest=0x11, lose=1))

    read_cycles = []

    def watch(cycle):
        if not read_cycles and int(bench.cache.u_tags.rdo_read_valid.value):
            read_cycles.append(cycle - 1)
        return {}

    ack, decided = await bench.miss_each_cycle(line_of(set_index, 0x3FB), 40, watch)
    await reader
    assert read_cycles, "no yield read-out seen"
    read_cycle = read_cycles[0]
    assert ack["ca_miss_ack"] and ack["ca_miss_way"] == target
    assert decided == read_cycle + 2, \
        f"miss taken in cycle {decided}, read-out in cycle {read_cycle}"
    assert (read_cycle + 1, EV_LOST, set_index, target) in bench.events
    assert (read_cycle + 1, 1) in bench.lost_yield, "LOST not marked yield"


@cocotb.test()
async def no_victim_while_quarantine_due(dut):
    """A poisoned way with an empty chain is the only victim candidate of its set. In the
    cycle the scan asks for its quarantine and in the next, before rfa_err shows it, a miss
    of the set is refused. The window is two cycles long and depends on the scan position,
    which the top-level benches cannot aim at, so the case is driven here."""
    bench = await new_bench(dut)
    bench.err_map = True
    set_index = 58
    indices = [await bench.acquire(line_of(set_index, 0x700 + w)) for w in range(4)]
    target = indices[2]
    # two check bits, so the data of the granule stays as the model has it
    await bench.inject(6, target, (1 << 66) | (1 << 70))
    bench.atomic(target, 6, OP["ADD"], opnd=3, gap=1)
    bench.model.rows[target][1][6] = 1
    await bench.drain()
    bench.check_completions()
    await bench.chain_end(target)
    await bench.cycles(2)
    assert (bench.get("ca_set_usable") >> set_index) & 1

    # wait until the scan stands two ways before the target, present the miss, and let
    # the pick decide in the cycle of the request and in the next
    scan = bench.cache.u_tags.u_yield.qscan_reg
    for _ in range(600):
        await bench.comb({}, ())
        if int(scan.value) == target - 2:
            break
    assert int(scan.value) == target - 2
    miss_line = line_of(set_index, 0x7F0)
    stores = await bench.script([(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), ()),
                                 (dict(MISS_DRIVE, tr_miss_line=miss_line), ()),
                                 (dict(MISS_DRIVE, tr_miss_line=miss_line), MISS_NAMES),
                                 ({}, MISS_NAMES)])
    refused = [not store["ca_miss_ack"] for store in stores[2:]]
    assert bench.qrt and bench.qrt[-1][1] == target, f"quarantine requests {bench.qrt}"
    assert all(refused), f"a miss took the way while its quarantine was due: {refused}"
    await bench.cycles(2)
    assert (bench.quarantine >> target) & 1
    assert not (bench.get("ca_set_usable") >> set_index) & 1
    ack = await bench.miss(line_of(set_index, 0x7F1))
    assert not ack["ca_miss_ack"], "a miss took the quarantined way"


async def idle_line(bench, line):
    """Acquire a line and end its chain, so that it sits VALID with no pin."""
    index = await bench.acquire(line)
    await bench.chain_end(index)
    await bench.cycles(2)
    return index


async def one_candidate_set(bench, set_index, tag, free_way):
    """Fill a set and end the chain of one way only, which leaves that way as the one
    victim candidate of the set."""
    lines = [line_of(set_index, tag + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    await bench.chain_end(indices[free_way])
    await bench.cycles(2)
    return lines, indices


@cocotb.test()
async def lookup_record_follows_way(dut):
    """A lookup record takes every snoop match of I1 and I2 on its way, so the tracker
    reads in I3 the state the way has then. A snoop in I3 itself counts the pin that the
    allocated request sets, reports CHAIN and holds the way for the new chain."""
    bench = await new_bench(dut)
    snoop_drive = lambda line: dict(co_snp_valid=1, co_snp_line=line)

    # snoop in I1 and in I2 of a lookup of an idle line
    for stage, tag in (("i1", 0x410), ("i2", 0x411)):
        line = line_of(40, tag)
        index = await idle_line(bench, line)
        if stage == "i1":
            stores = await bench.script([(dict(lk_valid=1, lk_line=line, **snoop_drive(line)), ()),
                                         ({}, SNOOP_NAMES), (dict(lk_alloc=1), LOOKUP_NAMES)])
        else:
            stores = await bench.script([(dict(lk_valid=1, lk_line=line), ()),
                                         (snoop_drive(line), ()),
                                         (dict(lk_alloc=1), SNOOP_NAMES + LOOKUP_NAMES)])
        got = dict(stores[1], **stores[2])
        assert got["ca_snp_kind"] == SK["IDLE"], f"{stage}: snoop kind {got['ca_snp_kind']}"
        assert got["ca_lk_hit"] and got["ca_lk_way"] == index & 3
        assert got["ca_lk_state"] == WS["SNOOPED"], f"{stage}: lookup state {got['ca_lk_state']}"
        await bench.read_out(index, dest=0x11, lose=1)
        got = await bench.lookup(line, alloc=0)
        assert got["ca_lk_hit"] and got["ca_lk_state"] == WS["REACQ"], f"{stage}: pin lost"

    # snoop in I3 of an allocated request on an idle line
    line = line_of(41, 0x412)
    index = await idle_line(bench, line)
    arms = len(bench.arms)
    got = await bench.lookup(line, alloc=1, i3=snoop_drive(line))
    assert got["ca_lk_hit"] and got["ca_lk_state"] == WS["VALID"]
    matched = bench.cycle
    got = await bench.comb({}, SNOOP_NAMES)
    assert got["ca_snp_kind"] == SK["CHAIN"], f"snoop in I3 reported {got['ca_snp_kind']}"
    assert bench.arms[arms:] == [(matched + 1, 0, index)], f"hold arms {bench.arms[arms:]}"
    state = (int(bench.cache.u_tags.state_reg.value) >> (3 * index)) & 7
    assert state == WS["HELD"], f"way state {state} after a snoop in I3"

    # the same snoop without allocation takes the idle way
    line = line_of(41, 0x413)
    index = await idle_line(bench, line)
    got = await bench.lookup(line, alloc=0, i3=snoop_drive(line))
    assert got["ca_lk_state"] == WS["VALID"]
    got = await bench.comb({}, SNOOP_NAMES)
    assert got["ca_snp_kind"] == SK["IDLE"]

    # snoop in I1 of a lookup of a line with a chain
    line = line_of(41, 0x420)
    index = await bench.acquire(line)
    await bench.cycles(4)
    stores = await bench.script([(dict(lk_valid=1, lk_line=line, **snoop_drive(line)), ()),
                                 ({}, SNOOP_NAMES), (dict(lk_alloc=1), LOOKUP_NAMES)])
    assert stores[1]["ca_snp_kind"] == SK["CHAIN"]
    assert stores[2]["ca_lk_hit"] and stores[2]["ca_lk_state"] == WS["HELD"], \
        f"lookup state {stores[2]['ca_lk_state']}"

    # a victim pick in I1 takes the way from the lookup, which then reports a miss
    lines, indices = await one_candidate_set(bench, 42, 0x430, 1)
    miss_line = line_of(42, 0x4F0)
    stores = await bench.script([(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), ()),
                                 (dict(MISS_DRIVE, tr_miss_line=miss_line, lk_valid=1,
                                       lk_line=lines[1]), ()),
                                 ({}, MISS_NAMES), (dict(lk_alloc=0), LOOKUP_NAMES)])
    assert stores[2]["ca_miss_ack"] and stores[2]["ca_miss_way"] == 1
    assert not stores[3]["ca_lk_hit"], "lookup kept a way that the victim pick of I1 took"

    # a lookup of the miss line in the cycle of its acknowledge finds the new way
    lines, indices = await one_candidate_set(bench, 43, 0x4A0, 0)
    miss_line = line_of(43, 0x4AF)
    stores = await bench.script([(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), ()),
                                 (dict(MISS_DRIVE, tr_miss_line=miss_line, lk_valid=1,
                                       lk_line=miss_line), ()),
                                 ({}, MISS_NAMES), (dict(lk_alloc=1), LOOKUP_NAMES)])
    assert stores[2]["ca_miss_ack"]
    assert stores[3]["ca_lk_hit"] and stores[3]["ca_lk_way"] == stores[2]["ca_miss_way"]
    assert stores[3]["ca_lk_state"] == WS["PEND"]


@cocotb.test()
async def victim_vetoed_by_lookup_records(dut):
    """The victim pick gives way to a snoop that takes its candidate in the same cycle and
    to an allocated lookup in I3. A hit in I3 without allocation does not hold it back, and
    a pick in I2 wins over the lookup, whose record then reports a miss."""
    bench = await new_bench(dut)

    # snoop and victim pick on the one candidate way of a set
    set_index = 44
    lines, indices = await one_candidate_set(bench, set_index, 0x430, 1)
    miss_line = line_of(set_index, 0x4F0)
    stores = await bench.script([(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), ()),
                                 (dict(MISS_DRIVE, tr_miss_line=miss_line, co_snp_valid=1,
                                       co_snp_line=lines[1]), ()),
                                 ({}, SNOOP_NAMES + MISS_NAMES)])
    assert stores[2]["ca_snp_kind"] == SK["IDLE"]
    assert not stores[2]["ca_miss_ack"], "victim pick took the way the snoop took"
    ack = await bench.miss(miss_line)
    assert not ack["ca_miss_ack"], "victim pick took a SNOOPED way"

    # allocated lookup in I3, the same without allocation, and a pick in I2
    for set_index, alloc, decide_in, expect in ((45, 1, "i3", False), (49, 0, "i3", True),
                                                (50, 1, "i2", True)):
        lines, indices = await one_candidate_set(bench, set_index, 0x440, 2)
        miss_line = line_of(set_index, 0x4F1)
        if decide_in == "i2":
            steps = [(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1, lk_valid=1,
                           lk_line=lines[2]), ()),
                     (dict(MISS_DRIVE, tr_miss_line=miss_line), ()),
                     (dict(lk_alloc=alloc), MISS_NAMES + LOOKUP_NAMES)]
        else:
            steps = [(dict(lk_valid=1, lk_line=lines[2]), ()),
                     (dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), ()),
                     (dict(MISS_DRIVE, tr_miss_line=miss_line, lk_alloc=alloc), LOOKUP_NAMES),
                     ({}, MISS_NAMES)]
        stores = await bench.script(steps)
        got = dict(stores[-1])
        for store in stores:
            got.update({k: v for k, v in store.items() if k.startswith("ca_lk")})
        assert bool(got["ca_miss_ack"]) == expect, \
            f"alloc {alloc}, decided in {decide_in}: acknowledge {got['ca_miss_ack']}"
        if decide_in == "i2":
            assert not got["ca_lk_hit"], "lookup kept a way that the victim pick of I2 took"
        else:
            assert got["ca_lk_hit"] and got["ca_lk_way"] == 2
        if expect:
            assert got["ca_miss_way"] == 2


@cocotb.test()
async def candidate_avoids_lookup_stream(dut):
    """Hits on the candidate way of a set in every cycle, each answered without
    allocation, do not keep a miss of the set from its other usable way."""
    bench = await new_bench(dut)
    set_index = 46
    lines = [line_of(set_index, 0x460 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    for way in (0, 1):
        await bench.chain_end(indices[way])
    await bench.cycles(2)
    miss_line = line_of(set_index, 0x4FE)
    stream = dict(lk_valid=1, lk_line=lines[0])
    bench.held = dict(stream)
    await bench.cycles(4)
    ack, decided = await bench.miss_each_cycle(miss_line, 12)
    bench.held = {}
    assert decided is not None, "a stream of hits held the miss back"
    assert ack["ca_miss_way"] == 1, f"victim way {ack['ca_miss_way']}"


@cocotb.test()
async def read_out_around_new_pin(dut):
    """A snoop read-out of an idle line, and a yield read-out of a line with a chain, meet
    an allocated lookup of the line in I1 to I3. A read-out applied before I3 leaves the
    record a miss, one applied in I3 takes the way from the chain and leaves no pin, and a
    snoop read-out applied after I3 finds the pin and keeps the way REACQ. No way is ever
    left INV with a chain pin."""
    bench = await new_bench(dut)
    tags = bench.cache.u_tags
    for offset in range(8):
        set_index = 48 + (offset % 4)
        line = line_of(set_index, 0x480 + offset)
        index = await idle_line(bench, line)
        got = await bench.snoop(line)
        assert got["ca_snp_kind"] == SK["IDLE"]
        reader = cocotb.start_soon(bench.read_out(index, dest=0x11, lose=1))
        while bench.rdo_req is not None:
            await bench.cycles(1)
        await bench.cycles(offset)
        got = await bench.lookup(line, alloc=1)
        await reader
        await bench.cycles(2)
        state = (int(tags.state_reg.value) >> (3 * index)) & 7
        pin = (int(tags.chain_pin_reg.value) >> index) & 1
        assert not (state == WS["INV"] and pin), f"offset {offset}: INV way left chain pinned"
        if got["ca_lk_hit"] and pin:
            assert state == WS["REACQ"], f"offset {offset}: pinned way in state {state}"
        if pin:
            await bench.chain_end(index)
            await bench.cycles(2)

    # the same around a set-pressure yield read-out of a line with a chain, which the
    # request joins
    for offset in range(8):
        set_index = 8 + offset
        lines = [line_of(set_index, 0x490 + w) for w in range(4)]
        for line in lines:
            await bench.acquire(line)
        await bench.cycles(2)
        target = 1
        index = (set_index << 2) | target
        bench.held = dict(tr_press_valid=1, tr_press_set=set_index, tr_press_way=target,
                          co_yld_ready=0)
        await bench.cycles(4)
        assert bench.get("ca_yld_valid") == 1
        await bench.comb(dict(co_yld_ready=1), ())
        bench.held = {}
        reader = cocotb.start_soon(bench.read_out(index, dest=0x11, lose=1))
        while bench.rdo_req is not None:
            await bench.cycles(1)
        await bench.cycles(offset)
        await bench.lookup(lines[target], alloc=1)
        await reader
        await bench.cycles(2)
        state = (int(tags.state_reg.value) >> (3 * index)) & 7
        pin = (int(tags.chain_pin_reg.value) >> index) & 1
        assert not (state == WS["INV"] and pin), f"yield, offset {offset}: INV way left pinned"
        assert bench.lost_yield[-1][1] == 1, "yield read-out not marked yield"


async def watch_scrub_takes(bench, index, takes):
    """Record every cycle in which the pseudo pipeline takes a scrub of the way."""
    cache = bench.cache
    while True:
        await FallingEdge(bench.dut.clk)
        await Timer(2, unit="ns")
        if int(cache.sel_kind.value) == PS["SCRUB"] and int(cache.scrub_ptr.value) == index:
            takes.append(bench.cycle)


@cocotb.test()
async def scrub_start_and_victim_pick(dut):
    """A scrub chosen on the candidate way of a set is taken in the cycle that a miss of
    the set first shows, so the scrub start and the victim pick meet on one way. The take
    drops the scrub because the miss names its set, the pointer moves on and the miss takes
    the way in the next cycle without a scrub pin. The scrub position depends on the scrub
    pointer, which the top-level benches cannot aim at, so the cycle is chosen here from
    the pointer."""
    bench = await new_bench(dut)
    set_index = 55
    _, indices = await one_candidate_set(bench, set_index, 0x550, 1)
    target = indices[1]
    issue = bench.cache.u_issue
    tags = bench.cache.u_tags
    takes = []
    watcher = cocotb.start_soon(watch_scrub_takes(bench, target, takes))
    dut.cfg_scrub_interval.value = 1
    dut.cfg_scrub_en.value = 1
    miss_line = line_of(set_index, 0x55F)
    met = None
    for _ in range(4000):
        # read the registers of the next take, between its clock edge and its drive
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        chosen = int(issue.next_kind_reg.value) == PS["SCRUB"] \
            and int(issue.scrub_ptr_reg.value) == target
        if chosen:
            got = await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1),
                                   ("ca_miss_ack",))
            met = bench.cycle
            break
        await bench.comb({}, ())
    dut.cfg_scrub_en.value = 0
    assert met is not None, "no scrub was chosen on the candidate way"
    assert (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3 == target & 3, \
        "the scrub way is no longer the candidate"
    got = await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), MISS_NAMES)
    assert not got["ca_miss_ack"], "a new miss was acknowledged"
    got = await bench.comb({}, MISS_NAMES)
    watcher.kill()
    assert met not in takes, "the scrub started on a set that a miss names"
    assert got["ca_miss_ack"] and got["ca_miss_way"] == target & 3, \
        "the miss did not take the candidate way in the cycle after the scrub was dropped"
    assert int(issue.scrub_ptr_reg.value) != target, "the dropped scrub kept its pointer"
    assert not (int(tags.scrub_pin_reg.value) >> target) & 1, "the victim way is scrub pinned"


@cocotb.test()
async def scrub_rewrite_and_pick_in_one_slot(dut):
    """An integer atomic picked in the cycle that a scrub of a flipped line is chosen writes
    its bank in the slot of the scrub rewrite. The scrub gives way at its take, keeps its
    pointer and rewrites the corrected row a few cycles later."""
    bench = await new_bench(dut)
    hot = await bench.acquire(line_of(9, 0x91))
    target = await bench.acquire(line_of(10, 0x92))
    await bench.chain_end(target)
    await bench.cycles(2)
    bank = 3
    await bench.inject(bank, target, 1 << 21)
    issue = bench.cache.u_issue
    op = bench.atomic(hot, bank, OP["ADD"], opnd=7, gap=1)

    # pick the atomic only in the cycle the scrub of the target way is chosen
    pick = bench.pick

    def pick_with_scrub():
        if bench.pending and bench.pending[0] is op:
            if int(issue.sel_kind_next.value) != PS["SCRUB"] \
                    or int(issue.scrub_ptr_reg.value) != target:
                return
        pick()

    bench.pick = pick_with_scrub
    takes = []
    watcher = cocotb.start_soon(watch_scrub_takes(bench, target, takes))
    dut.cfg_scrub_interval.value = 1
    dut.cfg_scrub_en.value = 1
    for _ in range(4000):
        await bench.cycles(1)
        if "pick" in op:
            break
    assert "pick" in op, "the atomic was never picked with the scrub choice"
    bench.pick = pick
    await bench.cycles(12)
    dut.cfg_scrub_en.value = 0
    watcher.kill()
    assert takes, "the scrub of the flipped line was never taken"
    assert takes[0] > op["pick"] + 1, \
        f"scrub taken in cycle {takes[0]} after a pick in cycle {op['pick']}"
    await bench.drain()
    bench.check_completions()
    ce = [e for e in bench.errors if e["ce"]]
    assert len(ce) == 1 and ce[0]["row"] == (bank << 8) | target, f"corrected reports {bench.errors}"
    count = len(bench.errors)
    bench.atomic(target, bank, OP["LOAD"], gap=1)
    await bench.drain()
    bench.check_completions()
    assert len(bench.errors) == count, "scrub did not rewrite the corrected granule"
    await bench.check_line(target)
    await bench.check_line(hot)


SCRUB_WAIT = 2
SCRUB_LEAD = 4


async def watch_scrub_pointer(bench, moves):
    """Record every cycle in which the scrub pointer shows a new way."""
    issue = bench.cache.u_issue
    last = None
    while True:
        await FallingEdge(bench.dut.clk)
        await Timer(2, unit="ns")
        ptr = int(issue.scrub_ptr_reg.value)
        if last is not None and ptr != last:
            moves.append(bench.cycle)
        last = ptr


@cocotb.test()
async def scrub_interval_exact(dut):
    """With no traffic the scrub visits one way every SCRUB_INTERVAL cycles, whether it reads
    the way or passes over an empty one. A read moves the pointer a cycle later than a pass,
    so single steps may differ by one, and the span of many steps may not."""
    bench = await new_bench(dut)
    for set_index, tag in ((1, 0x21), (2, 0x22), (4, 0x23)):
        index = await bench.acquire(line_of(set_index, tag))
        await bench.chain_end(index)
    await bench.cycles(2)
    for interval in (4, 5, 9):
        moves = []
        watcher = cocotb.start_soon(watch_scrub_pointer(bench, moves))
        dut.cfg_scrub_interval.value = interval
        dut.cfg_scrub_en.value = 1
        await bench.cycles(40 * interval + 10)
        dut.cfg_scrub_en.value = 0
        watcher.kill()
        await bench.cycles(4)
        steps = [b - a for a, b in zip(moves, moves[1:])]
        assert len(steps) >= 38, f"interval {interval}: {len(moves)} pointer moves"
        assert all(abs(step - interval) <= 1 for step in steps), \
            f"interval {interval}: pointer steps {steps}"
        assert moves[-1] - moves[0] in range(interval * len(steps) - 1,
                                             interval * len(steps) + 2), \
            f"interval {interval}: {len(steps)} steps over {moves[-1] - moves[0]} cycles"


@cocotb.test()
async def scrub_wait_bounded_under_stream(dut):
    """An integer stream picks in every cycle and rotates over the banks, so some bank is read
    and another written in every slot and the scrub never finds a free pair of slots. Due
    for SCRUB_WAIT cycles, the scrub reserves both slots on every bank and is taken within
    SCRUB_WAIT + SCRUB_LEAD + 1 cycles of the first cycle it is due on the flipped way. The
    stream loses the read and the write of each reserved slot and nothing more."""
    bench = await new_bench(dut)
    hot = await bench.acquire(line_of(9, 0x91))
    target = await bench.acquire(line_of(10, 0x92))
    await bench.chain_end(target)
    await bench.cycles(2)
    bank = 5
    await bench.inject(bank, target, 1 << 9)
    issue = bench.cache.u_issue
    for k in range(700):
        bench.atomic(hot, k % NUM_BANK, OP["ADD"], opnd=random.getrandbits(64), gap=1)
    await bench.cycles(20)
    takes = []
    watcher = cocotb.start_soon(watch_scrub_takes(bench, target, takes))
    due_at = None
    dut.cfg_scrub_interval.value = 4
    dut.cfg_scrub_en.value = 1
    for _ in range(500):
        await FallingEdge(dut.clk)
        await Timer(2, unit="ns")
        if due_at is None and int(issue.scrub_owed_reg.value) \
                and int(issue.scrub_ptr_reg.value) == target \
                and int(issue.next_kind_reg.value) != PS["SCRUB"]:
            due_at = bench.cycle
        if takes:
            break
    await bench.cycles(12)
    dut.cfg_scrub_en.value = 0
    watcher.kill()
    assert due_at is not None, "the scrub never came to the flipped way"
    assert bench.pending, "the stream ended before the scrub was taken"
    assert takes, f"the scrub due on the flipped way from cycle {due_at} was never taken"
    assert takes[0] - due_at <= SCRUB_WAIT + SCRUB_LEAD + 1, \
        f"scrub due in cycle {due_at} and taken in cycle {takes[0]}"
    picks = [op["pick"] for op in bench.picked if "pick" in op and op["index"] == hot]
    window = [cycle for cycle in picks if due_at - 20 <= cycle <= takes[0] + 20]
    lost = (window[-1] - window[0] + 1) - len(window)
    assert lost <= 4, f"the stream lost {lost} picks around the scrub"
    await bench.drain(limit=1200)
    bench.check_completions()
    ce = [e for e in bench.errors if e["ce"]]
    assert len(ce) == 1 and ce[0]["row"] == (bank << 8) | target, \
        f"corrected reports {bench.errors}"
    count = len(bench.errors)
    bench.atomic(target, bank, OP["LOAD"], gap=1)
    await bench.drain()
    bench.check_completions()
    assert len(bench.errors) == count, "scrub did not rewrite the corrected granule"
    await bench.check_line(target)
    await bench.check_line(hot)


@cocotb.test()
async def yield_take_and_snoop_one_arm(dut):
    """A yield taken by rfa_coh in the cycle a snoop matches its way leaves the way HELD
    once. The snoop reports CHAIN, and only the yield arms the hold."""
    bench = await new_bench(dut)
    set_index = 47
    lines = [line_of(set_index, 0x470 + w) for w in range(4)]
    for line in lines:
        await bench.acquire(line)
    await bench.cycles(2)
    target = 3
    index = (set_index << 2) | target
    bench.held = dict(tr_press_valid=1, tr_press_set=set_index, tr_press_way=target,
                      co_yld_ready=0)
    await bench.cycles(4)
    assert bench.get("ca_yld_valid") == 1
    bench.held = {}
    arms = len(bench.arms)
    stores = await bench.script([(dict(co_yld_ready=1, co_snp_valid=1, co_snp_line=lines[target]),
                                  ("ca_yld_valid",)),
                                 ({}, SNOOP_NAMES)])
    taken = bench.cycle - 1
    assert stores[0]["ca_yld_valid"] == 1
    assert stores[1]["ca_snp_kind"] == SK["CHAIN"]
    await bench.cycles(2)
    assert bench.arms[arms:] == [(taken + 1, 1, index)], f"hold arms {bench.arms[arms:]}"
    state = (int(bench.cache.u_tags.state_reg.value) >> (3 * index)) & 7
    assert state == WS["HELD"]
    await bench.check_line(index)
    await bench.cycles(3)
    assert bench.lost_yield[-1][1] == 1, "yield read-out not marked yield"


async def miss_until_read_out(bench, index, new_line):
    """Miss in every cycle while the way is read out, and return the cycles of the read-out
    and of the acknowledge."""
    reader = cocotb.start_soon(bench.read_out(index, dest=0x11, lose=1))
    read_cycles = []

    def watch(cycle):
        if not read_cycles and int(bench.cache.u_tags.rdo_read_valid.value):
            read_cycles.append(cycle - 1)
        return {}

    ack, decided = await bench.miss_each_cycle(new_line, 60, watch)
    await reader
    assert decided is not None, "the miss was never acknowledged"
    assert read_cycles and decided > read_cycles[0], \
        f"a miss took the way in cycle {decided}, before its read-out in {read_cycles}"
    assert ack["ca_miss_way"] == index & 3
    return read_cycles[0], decided


@cocotb.test()
async def held_way_not_a_victim(dut):
    """A chain that ends around the snoop match, or under a yield, leaves its way HELD or
    SNOOPED without a chain pin. That way is no victim candidate until its read-out, even
    with a chain of the set waiting for a way."""
    bench = await new_bench(dut)
    for offset, set_index in ((-1, 44), (0, 45), (1, 46), (2, 47), (None, 48)):
        lines = [line_of(set_index, 0x450 + w) for w in range(4)]
        indices = [await bench.acquire(line) for line in lines]
        await bench.cycles(4)
        target = indices[3]
        end = dict(tr_chain_end_valid=1, tr_chain_end_set=set_index,
                   tr_chain_end_way=target & 3)
        if offset is None:
            bench.held = dict(tr_press_valid=1, tr_press_set=set_index,
                              tr_press_way=target & 3, co_yld_ready=0)
            await bench.cycles(4)
            assert bench.get("ca_yld_valid") == 1
            await bench.comb(dict(co_yld_ready=1), ())
            bench.held = {}
            await bench.comb(end, ())
        elif offset < 0:
            await bench.comb(end, ())
            await bench.snoop(lines[3])
        elif offset == 0:
            await bench.comb(dict(end, co_snp_valid=1, co_snp_line=lines[3]), ())
        else:
            await bench.snoop(lines[3])
            await bench.cycles(offset - 1)
            await bench.comb(end, ())
        state = bench.cache.u_tags.state_reg
        for _ in range(12):
            ack = await bench.miss(line_of(set_index, 0x4FF))
            assert not ack["ca_miss_ack"], \
                f"offset {offset}: victim pick took a way in state {(int(state.value) >> (3 * target)) & 7}"
        await miss_until_read_out(bench, target, line_of(set_index, 0x4FF))


@cocotb.test()
async def poisoned_line_quarantine(dut):
    """A double flip asks for quarantine when its chain drains, then is written back.

    Poison that arrives with the grant is no SRAM error, so a poisoned fill alone
    must not ask for quarantine.
    """
    bench = await new_bench(dut)
    set_index = 60
    granted = await bench.acquire(line_of(set_index + 1, 0x45), poison=1 << 3)
    bench.atomic(granted, 3, OP["ADD"], opnd=3, gap=1)
    await bench.drain()
    bench.check_completions()
    await bench.chain_end(granted)
    await bench.cycles(300)
    assert not bench.qrt, f"quarantine asked for poison from the grant: {bench.qrt}"

    index = await bench.acquire(line_of(set_index, 0x44))
    # two check bits, so the data of the granule stays as the model has it
    await bench.inject(6, index, (1 << 66) | (1 << 70))
    bench.atomic(index, 6, OP["ADD"], opnd=3, gap=1)
    bench.model.rows[index][1][6] = 1
    bench.atomic(index, 2, OP["ADD"], opnd=3, gap=1)
    await bench.drain()
    bench.check_completions()
    await bench.cycles(300)
    assert not bench.qrt, "quarantine asked while the chain is pinned"
    await bench.chain_end(index)
    await bench.cycles(300)
    assert bench.qrt and bench.qrt[0][1] == index, f"quarantine requests {bench.qrt}"
    bench.quarantine = 1 << index
    for _ in range(300):
        await bench.cycles(1)
        if bench.get("ca_yld_valid"):
            break
    assert bench.get("ca_yld_valid") and ((bench.get("ca_yld_set") << 2) | bench.get("ca_yld_way")) == index
    await bench.comb(dict(co_yld_ready=1), ())
    got = await bench.check_line(index)
    assert got["poison"] == 1 << 6
    await bench.cycles(3)
    for tag in range(3):
        ack = await bench.miss(line_of(set_index, 0x500 + tag))
        assert ack["ca_miss_ack"] and ((set_index << 2) | ack["ca_miss_way"]) != index
    await bench.cycles(2)
    assert not (bench.get("ca_set_usable") >> set_index) & 1, "quarantined way counted as usable"
    ack = await bench.miss(line_of(set_index, 0x5FF))
    assert not ack["ca_miss_ack"], "a miss took the quarantined way"


@cocotb.test()
async def quarantine_keeps_last_usable_way(dut):
    """Two poisoned ways of a set whose other two ways are quarantined come up for
    quarantine in consecutive scan cycles. Only one is asked for, although the map shows
    the first request a cycle late, so the set keeps a usable way."""
    bench = await new_bench(dut)
    bench.err_map = True
    set_index = 62
    bench.quarantine = (1 << ((set_index << 2) | 2)) | (1 << ((set_index << 2) | 3))
    await bench.cycles(2)
    indices = [await bench.acquire(line_of(set_index, 0x600 + k)) for k in range(2)]
    assert [index & 3 for index in indices] == [0, 1], f"ways taken {indices}"
    for index in indices:
        # two check bits, so the data of the granule stays as the model has it
        await bench.inject(6, index, (1 << 66) | (1 << 70))
        bench.atomic(index, 6, OP["ADD"], opnd=3, gap=1)
        bench.model.rows[index][1][6] = 1
    await bench.drain()
    bench.check_completions()
    for index in indices:
        await bench.chain_end(index)
    await bench.cycles(600)
    asked = sorted({index for _, index in bench.qrt})
    assert not bench.refused, f"last usable way asked for: {bench.refused}, all {bench.qrt}"
    assert len(asked) == 1 and asked[0] in indices, f"quarantine requests {bench.qrt}"
    assert (bench.quarantine >> (set_index << 2)) & 15 != 15


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Reset during a stream clears every way; an access in the first cycle after works."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(1, 0x21))
    for _ in range(30):
        bench.atomic(index, 0, OP["ADD"], opnd=1, gap=1)
    await bench.cycles(12)
    await bench.reset()
    line = line_of(1, 0x21)
    got = await bench.lookup(line)
    assert not got["ca_lk_hit"], "a way survived reset"
    assert bench.get("ca_set_usable") == (1 << 64) - 1
    await bench.cycles(12)
    assert not bench.results and not bench.get("ax_valid")
    index = await bench.acquire(line)
    for _ in range(20):
        bench.atomic(index, 0, OP["ADD"], opnd=random.getrandbits(64), gap=1)
    await bench.drain()
    bench.check_completions()
    await bench.check_line(index)


@cocotb.test()
async def read_out_waits_for_in_flight(dut):
    """A read-out asked while atomics on the line are in flight returns their results."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(44, 0x71))
    await bench.chain_end(index)
    for k in range(12):
        opc = OP["MON_ARM"] if k == 3 else OP["ADD"]
        bench.atomic(index, k % 8, opc, opnd=random.getrandbits(64), gap=1)
    while len(bench.picked) < 6:
        await bench.cycles(1)
    bench.pending.clear()
    await bench.cycles(1)
    got = await bench.check_line(index)
    assert got["dirty"] == 1, "written line read out clean"
    bench.check_completions()
    writes = [e for e in bench.events if e[1] == EV_WRITE]
    assert len(writes) == 5 and all(e[2] == 44 for e in writes), f"WRITE events {writes}"
    assert len(bench.mon) == 1 and bench.mon[0][1:] == (44, index & 3)
    lost = [e for e in bench.events if e[1] == EV_LOST]
    assert lost and lost[-1][0] > max(e[0] for e in writes)


@cocotb.test()
async def read_out_asked_in_s5(dut):
    """A read-out asked first in the cycle in which the line's only atomic is in S5 waits
    for that atomic's write and returns its result."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(45, 0x73))
    op = bench.atomic(index, 3, OP["ADD"], opnd=random.getrandbits(64), gap=1)
    while "pick" not in op:
        await bench.cycles(1)
    # picked in S3, issue register in S4, so S5 is two cycles after the pick
    got = await bench.read_out(index, dest=0x12, lose=1, first=op["pick"] + 2)
    assert bench.rdo_req_cycle >= op["pick"] + 2
    data, poison = bench.model.line_data(index)
    assert got["data"] == data, "read-out taken before the atomic in S5 wrote"
    assert got["poison"] == poison
    await bench.drain()
    bench.check_completions()


@cocotb.test()
async def limits_open_after_reset(dut):
    """In the first cycle after reset nothing is in flight, so every bank slot and both
    result slots are free, and an atomic picked then completes in S10."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(46, 0x74))
    for k in range(6):
        bench.atomic(index, k, OP["ADD"], opnd=k + 1, gap=1)
    await bench.cycles(4)
    await bench.reset()
    for cycle in range(12):
        await Timer(2, unit="ns")
        assert bench.get("ca_cmp_ok_int") == 1, f"cycle {cycle} after reset: integer slot taken"
        assert bench.get("ca_cmp_ok_fp") == 1, f"cycle {cycle} after reset: FADD slot taken"
        assert bench.get("ca_rd_ok") == 0xFF and bench.get("ca_wr_ok_int") == 0xFF
        assert bench.get("ca_wr_ok_fp") == 0xFF
        await FallingEdge(dut.clk)
    index = await bench.acquire(line_of(46, 0x75))
    op = bench.atomic(index, 0, OP["ADD"], opnd=5, gap=1)
    await bench.drain()
    assert op["pick"] <= bench.cycle
    bench.check_completions()


@cocotb.test()
async def traffic_with_misses_and_scrub(dut):
    """Atomic traffic on resident lines while lines of another set are evicted and
    refilled, scrub runs and single flips land on idle lines."""
    bench = await new_bench(dut)
    hot = [await bench.acquire(line_of(s, 0xA00 + s)) for s in (3, 11, 19)]
    churn_set = 27
    churn = [await bench.acquire(line_of(churn_set, 0xB00 + w)) for w in range(4)]
    for index in churn:
        await bench.chain_end(index)
    dut.cfg_scrub_interval.value = 3
    dut.cfg_scrub_en.value = 1

    flipped = set()

    async def evict_and_refill(rounds):
        for round_index in range(rounds):
            ack = await bench.miss(line_of(churn_set, 0xC00 + round_index))
            assert ack["ca_miss_ack"]
            index = (churn_set << 2) | ack["ca_miss_way"]
            old_data, old_poison = bench.model.line_data(index)
            got = await bench.read_out(index, dest=round_index & 15, lose=0)
            differ = [g for g in range(8)
                      if (got["data"] >> (64 * g)) & MASK64 != (old_data >> (64 * g)) & MASK64]
            assert got["data"] == old_data and got["poison"] == old_poison, \
                f"victim {index:#x} round {round_index}: granules {differ} differ, " \
                f"poison {got['poison']:#x}, flips {flipped}"
            await bench.fill_line(index, random.getrandbits(512))
            flipped.difference_update({(bank, index) for bank in range(8)})
            await bench.cycles(4)
            for _ in range(3):
                bench.atomic(index, random.randrange(8), OP["ADD"], opnd=random.getrandbits(64),
                             gap=random.choice([1, 2, 6]))
            while any(op["index"] == index for op in bench.pending):
                await bench.cycles(1)
            await bench.cycles(12)
            await bench.chain_end(index)
            # One flip per row at most, so that every flip stays correctable
            if random.random() < 0.5:
                idle = random.choice([i for i in churn if i != index])
                bank = random.randrange(8)
                if (bank, idle) not in flipped:
                    flipped.add((bank, idle))
                    await bench.inject(bank, idle, 1 << random.randrange(73))

    churn_task = cocotb.start_soon(evict_and_refill(12))
    while not churn_task.done():
        if len(bench.pending) < 8:
            index = random.choice(hot)
            bench.atomic(index, random.randrange(8), random.choice([OP["ADD"], OP["SWAP"], OP["XOR"]]),
                         random.choice([SIZE_32, SIZE_64]), random.choice([0, 4]) if False else 0,
                         random.getrandbits(64), gap=random.choice([1, 1, 1, 2, 4]))
        await bench.cycles(1)
    await churn_task
    dut.cfg_scrub_en.value = 0
    await bench.drain()
    bench.check_completions()
    assert any(e["ce"] for e in bench.errors) or not bench.errors
    for index in hot:
        await bench.check_line(index)


@cocotb.test()
async def fill_beats_in_consecutive_cycles(dut):
    """Beat 1, presented in the cycle after beat 0 is taken, is taken in that cycle."""
    bench = await new_bench(dut)
    ack = await bench.miss(line_of(9, 0x77))
    assert ack["ca_miss_ack"]
    index = (ack["ca_miss_set"] << 2) | ack["ca_miss_way"]
    await bench.cycles(2)
    await bench.fill_line(index, random.getrandbits(512))
    first, second = bench.fill_takes[-2:]
    assert second == first + 1, f"beats taken in cycles {first} and {second}"
    await bench.cycles(8)
    await bench.check_line(index)


@cocotb.test()
async def readout_taken_once(dut):
    """A read-out request left in place for a cycle after its take is not taken again."""
    bench = await new_bench(dut)
    index = await bench.acquire(line_of(12, 0x51))
    await bench.chain_end(index)
    await bench.cycles(4)
    event = Event()
    takes = len(bench.rdo_takes)
    bench.rdo_req = dict(args=(index, 3, 0), event=event, first=0, linger=1)
    await event.wait()
    await bench.cycles(12)
    bench.rdo_req = None
    assert len(bench.rdo_takes) == takes + 1, f"read-out taken in cycles {bench.rdo_takes[takes:]}"
    assert len([r for r in bench.rdo_data if r["dest"] == 3]) == 1


@cocotb.test()
async def snoop_take_then_victim_pick(dut):
    """A snoop takes the candidate way of a set in the cycle before a victim pick of the
    set. The candidate of the pick cycle was chosen without that snoop, so the pick refuses
    it on the registered take, and the miss takes the other free way one cycle later."""
    bench = await new_bench(dut)
    tags = bench.cache.u_tags
    set_index = 36
    lines = [line_of(set_index, 0x360 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    for way in (1, 2):
        await bench.chain_end(indices[way])
    await bench.cycles(2)
    candidate = (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3
    assert candidate in (1, 2), f"candidate way {candidate}"
    other = 3 - candidate
    miss_line = line_of(set_index, 0x36F)

    await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1, co_snp_valid=1,
                          co_snp_line=lines[candidate]), ())
    got = await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), SNOOP_NAMES)
    assert got["ca_snp_kind"] == SK["IDLE"], f"snoop kind {got['ca_snp_kind']}"
    reached = (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3
    assert reached == candidate, "the pick after the snoop did not meet the snooped way"
    first = await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), MISS_NAMES)
    second = await bench.comb({}, MISS_NAMES)
    assert not first["ca_miss_ack"], "the pick took the way that the snoop took a cycle before"
    assert second["ca_miss_ack"] and second["ca_miss_way"] == other, \
        f"acknowledge {second['ca_miss_ack']} way {second['ca_miss_way']}, expected way {other}"
    assert second["ca_vic_valid"] and second["ca_vic_line"] == lines[other]
    state = (int(tags.state_reg.value) >> (3 * indices[candidate])) & 7
    assert state == WS["SNOOPED"], f"snooped way in state {state}"


@cocotb.test()
async def acknowledged_miss_shown_again(dut):
    """The tracker still shows a miss in the cycle after its acknowledge. The candidate of
    that cycle was chosen without the pick and names the way just taken, and no pick is
    made because an acknowledge never follows another. The next miss takes the other way."""
    bench = await new_bench(dut)
    tags = bench.cache.u_tags
    set_index = 37
    lines = [line_of(set_index, 0x370 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    for way in (0, 3):
        await bench.chain_end(indices[way])
    await bench.cycles(2)
    candidate = (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3
    assert candidate in (0, 3), f"candidate way {candidate}"
    miss_line = line_of(set_index, 0x37E)

    await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), ())
    await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), ())
    first = await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), MISS_NAMES)
    reached = (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3
    second = await bench.comb({}, MISS_NAMES)
    assert first["ca_miss_ack"] and first["ca_miss_way"] == candidate
    assert first["ca_vic_valid"] and first["ca_vic_line"] == lines[candidate]
    assert reached == candidate, "the candidate after the pick left the picked way out"
    assert not second["ca_miss_ack"], "a second acknowledge followed the first"

    ack = await bench.miss(line_of(set_index, 0x37D))
    assert ack["ca_miss_ack"] and ack["ca_miss_way"] == 3 - candidate, \
        f"second miss took way {ack['ca_miss_way']}"


@cocotb.test()
async def scan_passes_clean_candidate(dut):
    """The quarantine scan stands on the candidate way in the cycle of a victim pick. The
    line carries no uncorrectable mark, so the pick takes the way at once."""
    bench = await new_bench(dut)
    bench.err_map = True
    set_index = 60
    _, indices = await one_candidate_set(bench, set_index, 0x600, 2)
    target = indices[2]
    scan = bench.cache.u_tags.u_yield.qscan_reg
    for _ in range(600):
        await bench.comb({}, ())
        if int(scan.value) == target - 2:
            break
    assert int(scan.value) == target - 2
    miss_line = line_of(set_index, 0x60F)
    await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), ())
    await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), ())
    assert int(scan.value) == target, "the scan did not stand on the candidate in the pick"
    got = await bench.comb({}, MISS_NAMES)
    assert got["ca_miss_ack"] and got["ca_miss_way"] == target & 3, \
        "the scan pointer refused a pick of a clean line"
    assert not bench.qrt, f"quarantine requests {bench.qrt}"


async def watch_record(bench, upd, index, cycles):
    """Record every cycle in which the update record upd of the tag stage names the way."""
    tags = bench.cache.u_tags
    while True:
        await FallingEdge(bench.dut.clk)
        await Timer(2, unit="ns")
        if (int(tags.upd_valid.value) >> upd) & 1 \
                and (int(tags.upd_index.value) >> (8 * upd)) & 255 == index:
            cycles.append(bench.cycle)


@cocotb.test()
async def freed_way_picked_next_cycle(dut):
    """A way leaves the pins in the cycle its record is applied, once by the read-out of a
    snoop on an idle line (the way turns INV) and once by the late fill of an acquire whose
    chain has ended (the way turns VALID with no chain). A miss waiting on the set takes the
    way in the next cycle, and the victim read-out flag follows the state the record left."""
    bench = await new_bench(dut)
    upd_fill, upd_read = 8, 6

    # snoop read-out of an idle line
    set_index = 61
    lines = [line_of(set_index, 0x610 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    target = indices[2]
    await bench.chain_end(target)
    await bench.cycles(2)
    got = await bench.snoop(lines[2])
    assert got["ca_snp_kind"] == SK["IDLE"]
    applied = []
    watcher = cocotb.start_soon(watch_record(bench, upd_read, target, applied))
    reader = cocotb.start_soon(bench.read_out(target, dest=0x12, lose=1))
    ack, decided = await bench.miss_each_cycle(line_of(set_index, 0x61F), 60)
    await reader
    watcher.kill()
    assert decided is not None and applied, "the freed way was never picked"
    assert decided == applied[0] + 1, f"record applied in {applied[0]}, picked in {decided}"
    assert ack["ca_miss_way"] == target & 3 and ack["ca_vic_valid"] == 0

    # late fill of an acquire whose chain has ended
    set_index = 62
    lines = [line_of(set_index, 0x620 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines[:3]]
    ack = await bench.miss(lines[3])
    assert ack["ca_miss_ack"] and ack["ca_miss_way"] == 3
    target = (set_index << 2) | 3
    await bench.cycles(2)
    await bench.chain_end(target)
    await bench.cycles(2)
    applied = []
    watcher = cocotb.start_soon(watch_record(bench, upd_fill, target, applied))
    filler = cocotb.start_soon(bench.fill_line(target, random.getrandbits(512)))
    ack, decided = await bench.miss_each_cycle(line_of(set_index, 0x62F), 60)
    await filler
    watcher.kill()
    assert decided is not None and applied, "the filled way was never picked"
    assert decided == applied[0] + 1, f"record applied in {applied[0]}, picked in {decided}"
    assert ack["ca_miss_way"] == 3 and ack["ca_vic_valid"] == 1
    assert ack["ca_vic_line"] == lines[3]


@cocotb.test()
async def quarantine_request_then_pick(dut):
    """A poisoned way with an empty chain is the candidate of a set that has one more free
    way. The scan asks for its quarantine in the cycle of a victim pick, which gives way to
    the scan pointer. The candidate of the next cycle was chosen without that request and
    still names the way, so the pick refuses it on ca_qrt_valid, and the miss takes the
    other free way one cycle later."""
    bench = await new_bench(dut)
    bench.err_map = True
    tags = bench.cache.u_tags
    set_index = 57
    lines = [line_of(set_index, 0x570 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    plru = PseudoLru()
    for way in range(4):
        plru.touch(way)
    free = (1, 2)
    target = indices[plru.pick([way in free for way in range(4)])]
    other = [indices[way] for way in free if indices[way] != target][0]

    # two check bits, so the data of the granule stays as the model has it
    await bench.inject(6, target, (1 << 66) | (1 << 70))
    bench.atomic(target, 6, OP["ADD"], opnd=5, gap=1)
    bench.model.rows[target][1][6] = 1
    await bench.drain()
    bench.check_completions()
    for way in free:
        await bench.chain_end(indices[way])
    await bench.cycles(2)
    candidate = (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3
    assert candidate == target & 3, f"candidate way {candidate}, expected {target & 3}"

    scan = tags.u_yield.qscan_reg
    for _ in range(600):
        await bench.comb({}, ())
        if int(scan.value) == target - 2:
            break
    assert int(scan.value) == target - 2
    miss_line = line_of(set_index, 0x57F)
    await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), ())
    await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), ())
    first = await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), MISS_NAMES)
    reached = (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3
    asked = int(bench.get("ca_qrt_valid"))
    second = await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), MISS_NAMES)
    third = await bench.comb({}, MISS_NAMES)
    assert asked and bench.qrt and bench.qrt[-1][1] == target, f"quarantine requests {bench.qrt}"
    assert reached == target & 3, "the pick after the request did not meet the asked-for way"
    assert not first["ca_miss_ack"], "the pick took the way under the scan pointer"
    assert not second["ca_miss_ack"], "the pick took the way asked for in the cycle before"
    assert third["ca_miss_ack"] and third["ca_miss_way"] == other & 3, \
        f"acknowledge {third['ca_miss_ack']} way {third['ca_miss_way']}, expected {other & 3}"
    await bench.cycles(2)
    assert (bench.quarantine >> target) & 1


async def pressure_yield_open(bench, set_index, way):
    """Open a set-pressure yield on a way of a full set and leave it waiting for the port."""
    bench.held = dict(tr_press_valid=1, tr_press_set=set_index, tr_press_way=way,
                      co_yld_ready=0)
    await bench.cycles(4)
    bench.held = {}
    assert bench.get("ca_yld_valid") == 1
    assert (bench.get("ca_yld_set") << 2) | bench.get("ca_yld_way") == (set_index << 2) | way


@cocotb.test()
async def yield_take_then_victim_pick(dut):
    """The chain of a way under an open pressure yield ends in the cycle before the yield
    is taken. The keep flag missed the chain end, so the take goes ahead, and the candidate
    chosen in the take cycle sees the way VALID and unpinned but not the take. The pick of
    the next cycle refuses it on the yield take record, and the miss takes the other free
    way one cycle later."""
    bench = await new_bench(dut)
    tags = bench.cache.u_tags
    set_index = 21
    lines = [line_of(set_index, 0x210 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    assert [index & 3 for index in indices] == [0, 1, 2, 3], f"ways taken {indices}"
    target, other = indices[0], indices[3]
    await bench.cycles(2)
    assert not (bench.get("ca_set_usable") >> set_index) & 1
    await pressure_yield_open(bench, set_index, target & 3)
    await bench.chain_end(other)
    await bench.cycles(2)
    assert (bench.get("ca_set_usable") >> set_index) & 1

    miss_line = line_of(set_index, 0x21F)
    end = dict(tr_chain_end_valid=1, tr_chain_end_set=set_index, tr_chain_end_way=target & 3)
    stores = await bench.script([
        (end, ()),
        (dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1, co_yld_ready=1),
         ("ca_yld_valid",)),
        (dict(MISS_DRIVE, tr_miss_line=miss_line), ()),
    ])
    reached = (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3
    first = await bench.comb(dict(MISS_DRIVE, tr_miss_line=miss_line), MISS_NAMES)
    second = await bench.comb({}, MISS_NAMES)
    assert stores[1]["ca_yld_valid"], "the yield was not taken after the chain end"
    assert reached == target & 3, "the pick after the take did not meet the yielded way"
    assert not first["ca_miss_ack"], "the pick took the way whose yield was taken a cycle before"
    assert second["ca_miss_ack"] and second["ca_miss_way"] == other & 3, \
        f"acknowledge {second['ca_miss_ack']} way {second['ca_miss_way']}, expected {other & 3}"
    state = (int(tags.state_reg.value) >> (3 * target)) & 7
    assert state == WS["HELD"], f"yielded way in state {state}"


@cocotb.test()
async def yield_take_beside_victim_pick(dut):
    """A yield is taken on the candidate of a victim pick in the pick cycle. The set's last
    free way was snooped two cycles before, so the candidate was chosen from a set with no
    allowed way and the replacement tree named the yielded way, whose chain ends in the
    cycle before the take. The pick refuses the way on the take and on ca_set_usable."""
    bench = await new_bench(dut)
    tags = bench.cache.u_tags
    set_index = 22
    lines = [line_of(set_index, 0x220 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    assert [index & 3 for index in indices] == [0, 1, 2, 3], f"ways taken {indices}"
    target, free = indices[3], indices[0]
    await bench.cycles(2)
    await pressure_yield_open(bench, set_index, target & 3)
    await bench.chain_end(free)
    await bench.cycles(2)
    assert (bench.get("ca_set_usable") >> set_index) & 1

    miss_line = line_of(set_index, 0x22F)
    end = dict(tr_chain_end_valid=1, tr_chain_end_set=set_index, tr_chain_end_way=target & 3)
    stores = await bench.script([
        (dict(co_snp_valid=1, co_snp_line=lines[0]), ()),
        (dict(end, **MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), SNOOP_NAMES),
        (dict(MISS_DRIVE, tr_miss_line=miss_line, co_yld_ready=1), ("ca_yld_valid",)),
        ({}, MISS_NAMES),
    ])
    assert stores[1]["ca_snp_kind"] == SK["IDLE"], f"snoop kind {stores[1]['ca_snp_kind']}"
    assert stores[2]["ca_yld_valid"], "the yield was not taken in the pick cycle"
    assert not stores[3]["ca_miss_ack"], "the pick took the way of the yield taken with it"
    await bench.cycles(1)
    state = (int(tags.state_reg.value) >> (3 * target)) & 7
    assert state == WS["HELD"], f"yielded way in state {state}"


@cocotb.test()
async def quarantined_candidate_of_full_set(dut):
    """A set holds one quarantined way, two chain-pinned ways and one idle way. A snoop
    takes the idle way while a miss of the set is shown, so the candidate of the pick
    cycle is chosen from no allowed way, and the replacement tree names the quarantined
    way. The pick refuses it, and no later pick takes it."""
    bench = await new_bench(dut)
    bench.err_map = True
    tags = bench.cache.u_tags
    set_index = 59
    lines = [line_of(set_index, 0x590 + w) for w in range(4)]
    indices = [await bench.acquire(line) for line in lines]
    assert [index & 3 for index in indices] == [0, 1, 2, 3], f"ways taken {indices}"
    target, free = indices[3], indices[0]

    # two check bits, so the data of the granule stays as the model has it
    await bench.inject(6, target, (1 << 66) | (1 << 70))
    bench.atomic(target, 6, OP["ADD"], opnd=7, gap=1)
    bench.model.rows[target][1][6] = 1
    await bench.drain()
    bench.check_completions()
    await bench.chain_end(target)
    for _ in range(600):
        await bench.cycles(1)
        if (bench.quarantine >> target) & 1:
            break
    assert (bench.quarantine >> target) & 1, f"quarantine requests {bench.qrt}"
    await bench.chain_end(free)
    await bench.cycles(2)
    assert (bench.get("ca_set_usable") >> set_index) & 1

    miss_line = line_of(set_index, 0x59F)
    stores = await bench.script([
        (dict(co_snp_valid=1, co_snp_line=lines[0]), ()),
        (dict(MISS_DRIVE, tr_miss_line=miss_line, tr_miss_new=1), SNOOP_NAMES),
        (dict(MISS_DRIVE, tr_miss_line=miss_line), ()),
    ])
    reached = (int(tags.u_victim.cand_way_reg.value) >> (2 * set_index)) & 3
    got = await bench.comb({}, MISS_NAMES)
    assert stores[1]["ca_snp_kind"] == SK["IDLE"], f"snoop kind {stores[1]['ca_snp_kind']}"
    assert reached == target & 3, f"candidate way {reached}, expected the quarantined way"
    assert not got["ca_miss_ack"], "the pick took the quarantined way"
    for _ in range(4):
        ack = await bench.miss(miss_line)
        assert not ack["ca_miss_ack"], f"a miss took way {ack['ca_miss_way']} of a full set"


@cocotb.test()
async def free_fill_claims_no_slot(dut):
    """A fill presented while its banks are free is chosen at once and claims nothing, so
    the atomic limits close only for the fill slot of each beat, and no write limit
    closes."""
    bench = await new_bench(dut)
    ack = await bench.miss(line_of(21, 0x6A))
    assert ack["ca_miss_ack"]
    index = (ack["ca_miss_set"] << 2) | ack["ca_miss_way"]
    await bench.cycles(2)
    limits = []
    watching = True

    async def watch():
        while watching:
            await Timer(2, unit="ns")
            limits.append((bench.get("ca_rd_ok"), bench.get("ca_wr_ok_int"),
                           bench.get("ca_wr_ok_fp")))
            await FallingEdge(dut.clk)

    cocotb.start_soon(watch())
    await bench.fill_line(index, random.getrandbits(512))
    await bench.cycles(16)
    watching = False
    closed_reads = [rd for rd, _, _ in limits if rd != 0xFF]
    closed_writes = [(wr_int, wr_fp) for _, wr_int, wr_fp in limits
                     if wr_int != 0xFF or wr_fp != 0xFF]
    assert sorted(closed_reads) == [0x0F, 0xF0], f"read limits closed as {closed_reads}"
    assert not closed_writes, f"write limits closed as {closed_writes}"
    await bench.check_line(index)


@cocotb.test()
async def held_pick_keeps_room(dut):
    """An integer stream on bank 5 fills the completion queue, and a slow response link then
    frees one entry every third cycle. The tracker claims bank 2 for a held head in every
    pick while the stream takes each freed entry it is allowed. Every held pick must still
    find room for the held head, and no freed entry may be left unused. The bench picks the
    stream in the held picks too, where the tracker would pick the held head."""
    bench = await new_bench(dut)
    hot = await bench.acquire(line_of(12, 0x3C))
    issue = bench.cache.u_issue
    held_bank, stream_bank = 2, 5

    # rfa_resp stand-in, which sends nothing until the queue is full
    queue = dict(count=0, sends=0, every=0)
    held_picks = []
    pick = bench.pick

    def pick_beside_queue():
        if bench.get("cp_valid"):
            queue["count"] += 1
        if queue["every"] and queue["count"] and bench.cycle % queue["every"] == 0:
            queue["count"] -= 1
            queue["sends"] += 1
        bench.cq_free = 64 - queue["count"]
        if int(issue.hold_due.value):
            held_picks.append((bench.cycle, bench.get("ca_cmp_ok_int"),
                               (bench.get("ca_rd_ok") >> held_bank) & 1,
                               (bench.get("ca_wr_ok_int") >> held_bank) & 1))
        pick()

    bench.pick = pick_beside_queue
    for _ in range(400):
        bench.atomic(hot, stream_bank, OP["ADD"], opnd=random.getrandbits(64), gap=1)
    for _ in range(200):
        await bench.cycles(1)
        if queue["count"] == 64:
            break
    assert queue["count"] == 64, f"the queue holds {queue['count']} responses"

    queue["every"] = 3
    bench.held.update(tr_claim_valid=1, tr_claim_mask=1 << held_bank, tr_claim_fp=0)
    first = len(bench.picked)
    await bench.cycles(240)
    bench.held.update(tr_claim_valid=0, tr_claim_mask=0)
    stream_picks = len(bench.picked) - first
    sends = queue["sends"]

    # empty the queue and check the stream
    bench.pending.clear()
    queue["every"] = 1
    await bench.drain()
    await bench.cycles(70)
    bench.pick = pick
    bench.check_completions()

    dut._log.info(f"{sends} entries freed, {len(held_picks)} held picks, "
                  f"{stream_picks} stream picks")
    assert len(held_picks) >= 20, f"only {len(held_picks)} held picks in 240 cycles"
    lacking = [cycle for cycle, room, _, _ in held_picks if not room]
    assert not lacking, \
        f"held picks without completion-queue room in cycles {lacking} of {held_picks}"
    assert all(rd_ok and wr_ok for _, _, rd_ok, wr_ok in held_picks), \
        f"held slots not open in a held pick: {held_picks}"
    assert stream_picks >= sends - 2, f"{sends} entries freed and {stream_picks} taken"
