import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.defs import D

BENCH = dict(
    toplevel="rfa_tracker",
    sources=["rtl/rfa.f", "rtl/rfa_tracker_age.v", "rtl/rfa_tracker_opnd.v", "rtl/rfa_tracker.v",
             "rtl/sva/rfa_tracker_sva.sv", "rtl/sva/rfa_tracker_age_sva.sv"],
    parameters={},
    sva=True,
    timeout_s=900,
)

# Tag states and event channels as rfa_tracker reads them
TAG_INV, TAG_PEND, TAG_VALID, TAG_HELD, TAG_SNOOPED, TAG_REACQ = range(6)
EV_FILL, EV_LOST = 0, 1

TRACE = bool(os.environ.get("TRACKER_TRACE"))
HOLD_OPS = D.HOLD_OPS
NUM_ENTRIES = D.NUM_TRK
MINMAX = {D.OP_SMIN, D.OP_SMAX, D.OP_UMIN, D.OP_UMAX}

# line index -> (set, way); three lines share set 5 and two share set 9
LINE_PLACES = [(5, 0), (5, 1), (5, 2), (9, 0), (9, 3), (33, 1)]
# lines from MANY_FIRST on, one per way of sets 16 to 31, for cases that need many chains
MANY_FIRST = len(LINE_PLACES)
LINE_PLACES += [(16 + index // 4, index % 4) for index in range(64)]


def line_address(index):
    place_set, _ = LINE_PLACES[index]
    return ((0x1234500 + index) << 6) | place_set


ADDRESS_LINE = {line_address(i): i for i in range(len(LINE_PLACES))}
PLACE_LINE = {place: i for i, place in enumerate(LINE_PLACES)}


class Request:
    def __init__(self, tag, line, opc, size, offset, operand):
        self.tag = tag
        self.line = line
        self.opc = opc
        self.size = size
        self.offset = offset
        self.operand = operand
        self.rid = tag & 0x7F
        self.seq = (tag >> 7) & 0xFF
        self.pool = (tag * 37) & 0xFF
        self.alloc_cycle = None
        self.entry = None

    @property
    def wide(self):
        return self.size == D.SIZE_128

    @property
    def bank(self):
        return self.offset >> 3

    def banks(self):
        return {self.bank, self.bank + 1} if self.wide else {self.bank}


class TrackerModel:
    """Chains, holds and picks of the tracker, from the interface and unit contract."""

    def __init__(self):
        lines = range(len(LINE_PLACES))
        self.queued = {l: [] for l in lines}
        self.live = {l: set() for l in lines}
        self.state = {l: TAG_VALID if l % 2 == 0 else TAG_INV for l in lines}
        self.hold = {l: None for l in lines}
        self.budget = {l: 0 for l in lines}
        self.hold_issues = {l: 0 for l in lines}
        self.history = [None] * 5
        self.order = []
        self.pending_done = {l: 0 for l in lines}
        self.expected_tret = set()
        self.last_free = {l: -100 for l in lines}
        self.issued_count = {l: 0 for l in lines}
        self.acked = {l: False for l in lines}
        self.done_sent = {l: False for l in lines}
        self.yielded = {l: False for l in lines}
        self.no_way = {l: False for l in lines}

    def note_done(self, line):
        """A done goes back once the budget is spent and rfa_coh has sent its hold."""
        if self.hold[line] == "done" and self.acked[line] and not self.done_sent[line]:
            self.pending_done[line] += 1
            self.done_sent[line] = True

    def press_waiter(self, usable, state):
        """Oldest head of a chain without a way on a set with no usable way."""
        best = None
        for line, queue in self.queued.items():
            if not queue or state[line] != TAG_INV:
                continue
            if (usable >> LINE_PLACES[line][0]) & 1:
                continue
            if best is None or queue[0].alloc_cycle < best.alloc_cycle:
                best = queue[0]
        return best

    def press_victim(self, set_index, state):
        """Oldest head of a chain running on set_index with no hold."""
        best = None
        for line, queue in self.queued.items():
            if not queue or LINE_PLACES[line][0] != set_index:
                continue
            if state[line] != TAG_VALID or self.hold[line] is not None:
                continue
            if best is None or queue[0].alloc_cycle < best.alloc_cycle:
                best = queue[0]
        return best

    def head_ok(self, request, limits):
        rd_ok, wr_int, wr_fp, cmp_int, cmp_fp = limits
        line = request.line
        if self.state[line] not in (TAG_VALID, TAG_HELD) or self.hold[line] not in (None, "run"):
            return False, (0, 0)
        skip = [False, False]
        granules = [request.bank] + ([request.bank + 1] if request.wide else [])
        for age, old in enumerate(self.history, start=1):
            if old is None or old.line != line:
                continue
            common = request.banks() & old.banks()
            for position, bank in enumerate(granules):
                if bank in old.banks():
                    skip[position] = True
            if common and old.opc == D.OP_FADD and age < 4:
                return False, (0, 0)
            if common and old.opc in MINMAX and age == 1:
                return False, (0, 0)
        for position, bank in enumerate(granules):
            if not skip[position] and not (rd_ok >> bank) & 1:
                return False, (0, 0)
        write_ok = wr_fp if request.opc == D.OP_FADD else wr_int
        if any(not (write_ok >> bank) & 1 for bank in request.banks()):
            return False, (0, 0)
        if not (cmp_fp if request.opc == D.OP_FADD else cmp_int):
            return False, (0, 0)
        return True, (int(skip[0]), int(skip[1]))

    def expected_pick(self, limits):
        best = None
        for line, queue in self.queued.items():
            if not queue:
                continue
            ok, skip = self.head_ok(queue[0], limits)
            if ok and (best is None or queue[0].alloc_cycle < best[0].alloc_cycle):
                best = (queue[0], skip)
        return best

    def miss_candidate(self, usable, acked_line, state):
        best = None
        for line, queue in self.queued.items():
            if not queue or line == acked_line:
                continue
            if state[line] not in (TAG_INV, TAG_REACQ):
                continue
            set_index = LINE_PLACES[line][0]
            if not ((usable >> set_index) & 1 or state[line] == TAG_REACQ):
                continue
            if best is None or queue[0].alloc_cycle < best.alloc_cycle:
                best = queue[0]
        return best

    def start_budget(self, line, queued):
        self.budget[line] = min(HOLD_OPS, queued)
        self.hold_issues[line] = 0
        if self.budget[line] == 0:
            self.hold[line] = "done"
            self.note_done(line)
        else:
            self.hold[line] = "run"


PULSED = ("lk_valid", "lk_admit", "al_valid", "ca_miss_ack", "ca_ev_valid",
          "ca_ev_lost_yield", "rs_free_valid", "ca_hold_valid", "co_hold_valid", "co_tmo_valid")


async def reset(dut, start_clock=True):
    for name in ("lk_valid", "lk_admit", "al_valid", "ca_lk_hit", "ca_lk_set", "ca_lk_way",
                 "ca_lk_state", "lk_line", "al_rid", "al_seq", "al_opc", "al_size", "al_addr",
                 "al_opnd", "al_pool", "ca_rd_ok", "ca_wr_ok_int", "ca_wr_ok_fp", "ca_cmp_ok_int",
                 "ca_cmp_ok_fp", "rs_free_valid", "rs_free_entry", "ca_set_usable", "ca_miss_ack",
                 "ca_miss_set", "ca_miss_way", "ca_ev_valid", "ca_ev_set", "ca_ev_way",
                 "co_hold_valid", "co_hold_set", "co_hold_way", "co_tmo_valid", "co_tmo_set",
                 "co_tmo_way", "rs_tret_ready", "ca_ev_lost_yield", "ca_hold_valid", "ca_hold_set",
                 "ca_hold_way"):
        getattr(dut, name).value = 0
    if start_clock:
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def drive_allocation(dut, request):
    dut.al_rid.value = request.rid
    dut.al_seq.value = request.seq
    dut.al_opc.value = request.opc
    dut.al_size.value = request.size
    dut.al_addr.value = (line_address(request.line) << 6) | request.offset
    dut.al_opnd.value = request.operand
    dut.al_pool.value = request.pool


def drive_record(dut, line, state):
    """The lookup record of the request in I3, as the tag stage registers it."""
    dut.ca_lk_hit.value = int(state != TAG_INV)
    dut.ca_lk_set.value = LINE_PLACES[line][0]
    dut.ca_lk_way.value = LINE_PLACES[line][1]
    dut.ca_lk_state.value = state


def random_request(tag, line, rng, ops):
    opc = rng.choice(ops)
    if opc == D.OP_CAS128:
        size = D.SIZE_128
        offset = rng.choice(range(0, 64, 16))
    else:
        size = rng.choice([D.SIZE_32, D.SIZE_64])
        step = 4 if size == D.SIZE_32 else 8
        offset = rng.choice(range(0, 64, step)[: max(1, rng.choice([1, 2, 16]))])
    return Request(tag, line, opc, size, offset, rng.getrandbits(256))


def line_needs_way(model, line, state):
    return bool(model.queued[line]) and state[line] in (TAG_INV, TAG_REACQ)


async def run_random(dut, seed, cycles, lines, ops, p_req=0.6, p_hold=0.01, p_tmo=0.004,
                     full_limits=False, free_delay=(7, 20), p_arm=0.0, p_unusable=0.0):
    rng = random.Random(seed)
    model = TrackerModel()
    await reset(dut)

    tag = 1
    i2_request = None  # looked up in the last cycle, admitted or not in this one
    i3_request = None  # admitted, allocated in this cycle
    expected_issue = None
    expected_miss = None  # line presented in this cycle
    expected_new = False
    ack_due = None  # line the cache acknowledged in the last cycle
    issued = []  # (free_cycle, request)
    fills = {}  # line -> cycle of FILL_DONE
    losts = {}  # line -> cycle of LOST
    operands = []  # (cycle due, request)
    by_tag = {}
    stats = dict(issues=0, holds=0, timeouts=0, misses=0, bypass=0, rets=0, dones=0, arms=0,
                 yields=0, presses=0, kept=0)
    acks = {}  # line -> cycle of the co_hold that follows an arm
    press_wait = [None]  # set named by the waiter stage, one per cycle
    press_expected = [None]  # (set, way) expected on tr_press, one per cycle
    line_issue_order = {l: [] for l in lines}
    line_alloc_order = {l: [] for l in lines}
    recent_i3 = []  # lines allocated in the last cycles, for the stale-chain allowance

    for cycle in range(cycles):
        draining = cycle > cycles - 400
        # REGISTERED OUTPUTS
        if expected_issue is None:
            assert not dut.is_valid.value, f"cycle {cycle}: unexpected issue"
        else:
            request, skip = expected_issue
            assert dut.is_valid.value, f"cycle {cycle}: expected issue of tag {request.tag}"
            got = (int(dut.is_rid.value), int(dut.is_seq.value))
            assert got == (request.rid, request.seq), \
                f"cycle {cycle}: issued {got}, expected tag {request.tag} {(request.rid, request.seq)}"
            place = LINE_PLACES[request.line]
            assert (int(dut.is_set.value), int(dut.is_way.value)) == place
            assert int(dut.is_offset.value) == request.offset
            assert int(dut.is_bank.value) == request.bank
            assert int(dut.is_opc.value) == request.opc
            assert int(dut.is_size.value) == request.size
            assert int(dut.is_pool.value) == request.pool
            got_skip = int(dut.is_skip_read.value)
            assert got_skip == skip[0] | (skip[1] << 1), \
                f"cycle {cycle}: skip {got_skip:02b}, expected {skip}"
            request.entry = int(dut.is_entry.value)
            delay = rng.randint(*free_delay) + (2 if request.opc == D.OP_FADD else 0)
            issued.append((cycle + delay, request))
            operands.append((cycle + 3, request))
            line_issue_order[request.line].append(request.tag)
            stats["issues"] += 1

        for due, request in list(operands):
            if due == cycle:
                assert dut.op_valid.value, f"cycle {cycle}: operands missing"
                assert int(dut.op_opnd.value) == request.operand
                assert not dut.op_dbe.value
                operands.remove((due, request))

        if expected_miss is None:
            assert not dut.tr_miss_valid.value, f"cycle {cycle}: unexpected miss request"
        else:
            assert dut.tr_miss_valid.value, f"cycle {cycle}: miss request for line {expected_miss} missing"
            got_line = ADDRESS_LINE[int(dut.tr_miss_line.value)]
            assert got_line == expected_miss, \
                f"cycle {cycle}: miss for line {got_line}, expected {expected_miss}"
            assert bool(dut.tr_miss_new.value) == expected_new, \
                f"cycle {cycle}: tr_miss_new {int(dut.tr_miss_new.value)}, expected {int(expected_new)}"

        expected_press = press_expected.pop(0)
        if expected_press is None:
            assert not dut.tr_press_valid.value, f"cycle {cycle}: unexpected set pressure"
        else:
            assert dut.tr_press_valid.value, f"cycle {cycle}: set pressure {expected_press} missing"
            got = (int(dut.tr_press_set.value), int(dut.tr_press_way.value))
            assert got == expected_press, f"cycle {cycle}: pressure on {got}, expected {expected_press}"
            stats["presses"] += 1

        if dut.tr_chain_end_valid.value:
            place = (int(dut.tr_chain_end_set.value), int(dut.tr_chain_end_way.value))
            line = PLACE_LINE[place]
            assert not model.live[line], f"cycle {cycle}: chain end of line {line} with live entries"
            assert not model.no_way[line], f"cycle {cycle}: chain end of line {line} after its yield"
            if model.state[line] == TAG_REACQ:
                model.state[line] = TAG_INV

        if dut.tr_hold_done_valid.value:
            place = (int(dut.tr_hold_done_set.value), int(dut.tr_hold_done_way.value))
            line = PLACE_LINE[place]
            assert model.pending_done[line] > 0, f"cycle {cycle}: unexpected hold done on {line}"
            model.pending_done[line] -= 1
            stats["dones"] += 1
            if model.state[line] == TAG_HELD and line not in losts:
                losts[line] = cycle + rng.randint(1, 6)
                stats["yields"] += int(model.yielded[line])

        tret_valid = bool(dut.tr_tret_valid.value)
        tret_ready = rng.random() < 0.6
        tret_done = None
        if tret_valid:
            key = (int(dut.tr_tret_rid.value), int(dut.tr_tret_seq.value))
            match = [r for r in model.expected_tret if (r.rid, r.seq) == key]
            assert match, f"cycle {cycle}: unexpected RETRY of {key}"
            assert int(dut.tr_tret_pool.value) == match[0].pool
            if tret_ready:
                tret_done = match[0]

        alloc_ok = bool(dut.tr_alloc_ok.value)
        alloc_two_ok = bool(dut.tr_alloc_two_ok.value)
        assert alloc_ok or not alloc_two_ok, f"cycle {cycle}: room for two but not for one"
        live = sum(len(s) for s in model.live.values())
        if not alloc_ok:
            assert live >= NUM_ENTRIES - 2, f"cycle {cycle}: alloc_ok low with {live} live"
        if not alloc_two_ok:
            assert live >= NUM_ENTRIES - 3, f"cycle {cycle}: alloc_two_ok low with {live} live"

        # STIMULUS
        limits = (
            0xFF if full_limits else rng.choice([0xFF, 0xFF, 0xFF, rng.getrandbits(8)]),
            0xFF if full_limits else rng.choice([0xFF, 0xFF, 0xFF, rng.getrandbits(8)]),
            0xFF if full_limits else rng.choice([0xFF, 0xFF, rng.getrandbits(8)]),
            full_limits or rng.random() < 0.9,
            full_limits or rng.random() < 0.85,
        )
        usable = rng.choice([(1 << 64) - 1] * 3 + [rng.getrandbits(64)])
        if p_unusable and rng.random() < p_unusable:
            usable &= ~((1 << 5) | (1 << 9))
        dut.ca_rd_ok.value = limits[0]
        dut.ca_wr_ok_int.value = limits[1]
        dut.ca_wr_ok_fp.value = limits[2]
        dut.ca_cmp_ok_int.value = int(limits[3])
        dut.ca_cmp_ok_fp.value = int(limits[4])
        dut.ca_set_usable.value = usable
        # the pick of this cycle sees the line states from before its events
        state_before = dict(model.state)
        next_issue = model.expected_pick(limits)

        # cache events
        ev_valid = 0
        ev_set = 0
        ev_way = 0
        fill_line = None
        lost_line = None
        for line, due in list(fills.items()):
            if due <= cycle and fill_line is None:
                fill_line = line
                del fills[line]
        for line, due in list(losts.items()):
            if due <= cycle and lost_line is None:
                lost_line = line
                del losts[line]
        if fill_line is not None:
            ev_valid |= 1 << EV_FILL
            ev_set |= LINE_PLACES[fill_line][0] << (6 * EV_FILL)
            ev_way |= LINE_PLACES[fill_line][1] << (2 * EV_FILL)
        if lost_line is not None:
            ev_valid |= 1 << EV_LOST
            ev_set |= LINE_PLACES[lost_line][0] << (6 * EV_LOST)
            ev_way |= LINE_PLACES[lost_line][1] << (2 * EV_LOST)
        dut.ca_ev_valid.value = ev_valid
        dut.ca_ev_set.value = ev_set
        dut.ca_ev_way.value = ev_way
        lost_yield = lost_line is not None and model.yielded[lost_line]
        dut.ca_ev_lost_yield.value = int(lost_yield)
        if fill_line is not None:
            model.state[fill_line] = TAG_HELD if model.hold[fill_line] == "pend" else TAG_VALID
        if lost_line is not None:
            if lost_yield:
                # the way left the chain with the read-out, so the chain needs a new one
                model.state[lost_line] = TAG_INV
                model.no_way[lost_line] = True
            else:
                model.state[lost_line] = TAG_REACQ if model.live[lost_line] else TAG_INV
            model.yielded[lost_line] = False
        state_events = dict(model.state)

        # miss acknowledge, registered by the cache in the cycle after its decision
        acked_line = ack_due
        dut.ca_miss_ack.value = int(acked_line is not None)
        if acked_line is not None:
            assert model.state[acked_line] in (TAG_INV, TAG_REACQ)
            dut.ca_miss_set.value = LINE_PLACES[acked_line][0]
            dut.ca_miss_way.value = LINE_PLACES[acked_line][1]
            model.state[acked_line] = TAG_PEND
            model.no_way[acked_line] = False
            fills[acked_line] = cycle + rng.randint(3, 40)
            stats["misses"] += 1
        ack_due = None
        if expected_miss is not None and not expected_new and acked_line is None:
            set_index = LINE_PLACES[expected_miss][0]
            takeable = (usable >> set_index) & 1 or state_before[expected_miss] == TAG_REACQ
            if takeable and rng.random() < 0.5:
                ack_due = expected_miss

        # hold, either armed by the tag stage and sent by rfa_coh later, or sent alone
        hold_line = None
        arm_line = None
        ack_line = None
        for line, due in list(acks.items()):
            if due <= cycle and ack_line is None:
                ack_line = line
                del acks[line]
        if rng.random() < p_hold and not draining:
            candidates = [l for l in lines if model.hold[l] is None and l not in losts and (
                model.state[l] == TAG_VALID or (model.state[l] == TAG_PEND and model.queued[l]
                                               and l not in (fill_line,)))]
            candidates = [l for l in candidates
                          if l != fill_line and l != lost_line and l not in acks and l != ack_line]
            if candidates:
                line = rng.choice(candidates)
                # the tag stage arms one cycle after a match, so never on a line acked now
                if p_arm and rng.random() < p_arm:
                    if line != acked_line:
                        arm_line = line
                elif ack_line is None:
                    hold_line = line
        arm_yield = arm_line is not None and model.state[arm_line] == TAG_VALID and rng.random() < 0.5
        arm_bit = 1 if arm_yield else 0
        dut.ca_hold_valid.value = (1 << arm_bit) if arm_line is not None else 0
        if arm_line is not None:
            dut.ca_hold_set.value = LINE_PLACES[arm_line][0] << (6 * arm_bit)
            dut.ca_hold_way.value = LINE_PLACES[arm_line][1] << (2 * arm_bit)
            acks[arm_line] = cycle + rng.randint(1, 4)
            stats["arms"] += 1
        sent_line = hold_line if hold_line is not None else ack_line
        dut.co_hold_valid.value = int(sent_line is not None)
        if sent_line is not None:
            dut.co_hold_set.value = LINE_PLACES[sent_line][0]
            dut.co_hold_way.value = LINE_PLACES[sent_line][1]
            stats["holds"] += 1

        # timeout
        tmo_line = None
        if rng.random() < p_tmo:
            candidates = [l for l in lines if model.state[l] == TAG_PEND and l != fill_line
                          and model.hold[l] is None and l != hold_line and l != acked_line]
            if candidates:
                tmo_line = rng.choice(candidates)
        dut.co_tmo_valid.value = int(tmo_line is not None)
        if tmo_line is not None:
            dut.co_tmo_set.value = LINE_PLACES[tmo_line][0]
            dut.co_tmo_way.value = LINE_PLACES[tmo_line][1]
            stats["timeouts"] += 1

        # free
        free_request = None
        ready = [item for item in issued if item[0] <= cycle]
        if ready and rng.random() < 0.8:
            item = rng.choice(ready)
            issued.remove(item)
            free_request = item[1]
        dut.rs_free_valid.value = int(free_request is not None)
        dut.rs_free_entry.value = free_request.entry if free_request else 0
        dut.rs_tret_ready.value = int(tret_ready)

        # allocation in I3, with a record that may or may not hold this cycle's events
        dut.al_valid.value = int(i3_request is not None)
        if i3_request is not None:
            drive_allocation(dut, i3_request)
            line = i3_request.line
            drive_record(dut, line, rng.choice([state_before[line], state_events[line]]))

        # admission in I2, two entries needed when the request ahead is allocated now
        room = alloc_two_ok if i3_request is not None else alloc_ok
        take = i2_request is not None and room and rng.random() < 0.95
        dut.lk_admit.value = int(take)

        # lookup in I1
        new_request = None
        if rng.random() < p_req and not draining:
            line = rng.choice(lines)
            new_request = random_request(tag, line, rng, ops)
            tag += 1
        dut.lk_valid.value = int(new_request is not None)
        if new_request is not None:
            dut.lk_line.value = line_address(new_request.line)

        await ReadOnly()

        # CHAIN LOOKUP
        # Whether the allocation starts a chain has no port of its own, so it is read inside.
        # A chain may outlive its last entry for a few cycles while lookups name it.
        if i3_request is not None:
            line = i3_request.line
            starts = bool(dut.u_chain.u_lookup.i3_start_reg.value)
            if model.live[line]:
                assert not starts, f"cycle {cycle}: second chain for line {line}"
            elif not starts:
                recent = cycle - model.last_free[line] <= 6 or line in recent_i3
                assert recent, f"cycle {cycle}: stale chain joined for line {line}"
                stats["bypass"] += 1

        if TRACE:
            dut._log.info(
                "c%d i1=%s i2=%s take=%d i3=%s fill=%s lost=%s ack=%s hold=%s arm=%s hack=%s "
                "tmo=%s free=%s exp=%s miss=%s/%d states=%s q=%s", cycle,
                (new_request.tag, new_request.line) if new_request else None,
                (i2_request.tag, i2_request.line) if i2_request else None, take,
                (i3_request.tag, i3_request.line) if i3_request else None, fill_line, lost_line,
                acked_line, hold_line, arm_line, ack_line, tmo_line,
                free_request.tag if free_request else None,
                expected_issue[0].tag if expected_issue else None, expected_miss, expected_new,
                model.state, {l: [r.tag for r in q] for l, q in model.queued.items() if q})

        # MODEL STEP
        # set pressure: the waiter stage reads this cycle's state, the yield stage the next
        waiter = model.press_waiter(usable, state_before)
        stage_set = press_wait.pop(0)
        victim = None
        if stage_set is not None and not (usable >> stage_set) & 1:
            victim = model.press_victim(stage_set, state_before)
        press_expected.append(LINE_PLACES[victim.line] if victim is not None else None)
        press_wait.append(LINE_PLACES[waiter.line][0] if waiter is not None else None)

        expected_issue = next_issue

        # A new miss is shown again while its chain needs a line, else the oldest miss that
        # can take a way, leaving out the one acknowledged now.
        shown = expected_miss
        if shown is not None and expected_new and line_needs_way(model, shown, state_before):
            expected_new = False
            stats["kept"] += 1
        else:
            pick = model.miss_candidate(usable, acked_line, state_before)
            expected_miss = pick.line if pick is not None else None
            expected_new = expected_miss is not None and expected_miss != shown

        if fill_line is not None and model.hold[fill_line] == "pend":
            model.start_budget(fill_line, len(model.queued[fill_line]))
        if lost_line is not None:
            model.hold[lost_line] = None
            model.acked[lost_line] = False
            model.done_sent[lost_line] = False
        # an armed hold counts the entries queued before this cycle's pick, which it charges
        if arm_line is not None:
            model.yielded[arm_line] = arm_yield
            if model.state[arm_line] == TAG_PEND:
                model.hold[arm_line] = "pend"
            else:
                model.state[arm_line] = TAG_HELD
                if model.live[arm_line]:
                    model.start_budget(arm_line, len(model.queued[arm_line]))
                else:
                    model.hold[arm_line] = "done"
        if expected_issue is not None:
            request = expected_issue[0]
            line = request.line
            model.queued[line].pop(0)
            model.history = [request] + model.history[:4]
            if model.hold[line] == "run":
                model.budget[line] -= 1
                model.hold_issues[line] += 1
                if model.budget[line] == 0:
                    model.hold[line] = "done"
                    model.note_done(line)
        else:
            model.history = [None] + model.history[:4]
        if hold_line is not None:
            model.acked[hold_line] = True
            if model.state[hold_line] == TAG_PEND:
                model.hold[hold_line] = "pend"
            else:
                model.state[hold_line] = TAG_HELD
                if model.live[hold_line] or (i3_request is not None and i3_request.line == hold_line):
                    model.start_budget(hold_line, len(model.queued[hold_line]))
                else:
                    model.hold[hold_line] = "done"
                    model.note_done(hold_line)
        if ack_line is not None:
            model.acked[ack_line] = True
            model.note_done(ack_line)
        if i3_request is not None:
            r = i3_request
            r.alloc_cycle = cycle
            model.queued[r.line].append(r)
            model.live[r.line].add(r)
            line_alloc_order[r.line].append(r.tag)
            by_tag[r.tag] = r
        if tmo_line is not None:
            for r in model.queued[tmo_line]:
                model.expected_tret.add(r)
            model.queued[tmo_line] = []
        if free_request is not None:
            model.live[free_request.line].discard(free_request)
            model.last_free[free_request.line] = cycle
        if tret_done is not None:
            model.expected_tret.discard(tret_done)
            model.live[tret_done.line].discard(tret_done)
            model.last_free[tret_done.line] = cycle
            line_alloc_order[tret_done.line].remove(tret_done.tag)
            stats["rets"] += 1

        recent_i3 = [i3_request.line] if i3_request is not None else []
        i3_request = i2_request if take else None
        i2_request = new_request

        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    # END STATE
    for line in lines:
        assert line_issue_order[line] == line_alloc_order[line][: len(line_issue_order[line])], \
            f"line {line}: issue order differs from allocation order"
        assert model.pending_done[line] == 0, f"line {line}: hold done never came"
    dut._log.info("stats %s", stats)
    return stats


ALL_OPS = [D.OP_ADD, D.OP_AND, D.OP_SWAP, D.OP_CAS, D.OP_LOAD, D.OP_SMIN, D.OP_UMAX, D.OP_FADD,
           D.OP_CAS128, D.OP_MON_ARM]


@cocotb.test()
async def hits_one_line_back_to_back(dut):
    stats = await run_random(dut, 11, 1500, [0], [D.OP_ADD], p_req=1.0, p_hold=0, p_tmo=0,
                             full_limits=True)
    assert stats["issues"] > 800


@cocotb.test()
async def few_lines_all_ops(dut):
    stats = await run_random(dut, 23, 6000, list(range(6)), ALL_OPS, p_req=0.7, p_hold=0.004,
                             p_tmo=0.001)
    assert stats["issues"] > 2000 and stats["misses"] > 0


@cocotb.test()
async def holds_and_timeouts(dut):
    stats = await run_random(dut, 37, 8000, list(range(6)), ALL_OPS, p_req=0.8, p_hold=0.03,
                             p_tmo=0.01, free_delay=(7, 60))
    assert stats["holds"] > 20 and stats["timeouts"] > 3 and stats["rets"] > 0


@cocotb.test()
async def full_tracker(dut):
    stats = await run_random(dut, 41, 5000, [1, 3, 5], ALL_OPS, p_req=1.0, p_hold=0.01,
                             p_tmo=0.002, free_delay=(30, 200))
    assert stats["issues"] > 500


@cocotb.test()
async def armed_holds_and_set_pressure(dut):
    """Holds armed by the tag stage one cycle after the match and sent by rfa_coh one to four
    cycles later, half of them yields, with sets 5 and 9 often out of usable ways."""
    stats = await run_random(dut, 53, 8000, list(range(6)), ALL_OPS, p_req=0.8, p_hold=0.04,
                             p_tmo=0.004, free_delay=(7, 60), p_arm=0.8, p_unusable=0.3)
    assert stats["arms"] > 50 and stats["yields"] > 10 and stats["presses"] > 10


@cocotb.test()
async def armed_hold_on_one_hot_line(dut):
    """Back-to-back ADDs on one line with armed holds, so that ops are picked in every cycle
    between the arm and the hold from rfa_coh and each must be charged to the budget."""
    stats = await run_random(dut, 59, 3000, [0], [D.OP_ADD], p_req=1.0, p_hold=0.02, p_tmo=0,
                             full_limits=True, p_arm=1.0)
    assert stats["arms"] > 20


async def one_request(dut, request, flip_mask):
    """Allocate one hit on a VALID line, flip operand RAM bits before the read, and return
    the S7 outputs."""
    dut.ca_rd_ok.value = 0xFF
    dut.ca_wr_ok_int.value = 0xFF
    dut.ca_wr_ok_fp.value = 0xFF
    dut.ca_cmp_ok_int.value = 1
    dut.ca_cmp_ok_fp.value = 1
    dut.lk_valid.value = 1
    dut.lk_line.value = line_address(request.line)
    await FallingEdge(dut.clk)
    dut.lk_valid.value = 0
    dut.lk_admit.value = 1
    await FallingEdge(dut.clk)
    dut.lk_admit.value = 0
    dut.al_valid.value = 1
    drive_allocation(dut, request)
    drive_record(dut, request.line, TAG_VALID)
    await FallingEdge(dut.clk)
    dut.al_valid.value = 0
    ram = dut.u_opnd.u_opnd_ram
    ram.inj_addr.value = 0
    ram.inj_mask.value = flip_mask
    ram.inj_req.value = 1
    await FallingEdge(dut.clk)
    ram.inj_req.value = 0
    assert dut.is_valid.value and int(dut.is_entry.value) == 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert dut.op_valid.value
    return (int(dut.op_opnd.value), int(dut.op_dbe.value), int(dut.tr_ce.value),
            int(dut.tr_ue.value), int(dut.tr_err_row.value))


@cocotb.test()
async def operand_ram_errors(dut):
    await reset(dut)
    operand = random.Random(5).getrandbits(256)
    clean = Request(1, 0, D.OP_ADD, D.SIZE_64, 8, operand)
    assert await one_request(dut, clean, 0) == (operand, 0, 0, 0, 0)

    await reset(dut, start_clock=False)
    single = Request(2, 0, D.OP_ADD, D.SIZE_64, 8, operand)
    got = await one_request(dut, single, 1 << 77)
    assert got == (operand, 0, 1, 0, 0), f"single flip: {got}"

    await reset(dut, start_clock=False)
    double = Request(3, 0, D.OP_ADD, D.SIZE_64, 8, operand)
    got = await one_request(dut, double, (1 << 3) | (1 << 200))
    assert got[1:] == (1, 0, 1, 0), f"double flip: {got}"


# DIRECTED HAZARD CASES
# Each case drives the ports cycle by cycle from a schedule, and a small cache model answers
# misses: it acknowledges a miss that is shown and not new, never in two cycles in a row, and
# the tracker sees the acknowledge one cycle later.

class Directed:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.schedule = {}
        self.usable = (1 << 64) - 1
        self.usable_at = {}
        self.ack_ways = {}  # line -> way the cache gives it
        self.ack_allowed = lambda cycle, line: True
        self.ack_due = None
        self.acked = []  # (cycle seen, line)
        self.shown = []  # (cycle, line, new)
        self.issues = []  # (cycle, tag, set, way)
        self.ends = []  # (cycle, set, way)
        self.dones = []  # (cycle, set, way) of tr_hold_done
        self.entry_of = {}  # tag -> entry
        self.requests = {}
        self.tag = 1

    def at(self, cycle, **values):
        self.schedule.setdefault(cycle, []).append(values)

    def request(self, cycle, line, state, admit=True, opc=D.OP_ADD):
        """Look a request up in cycle, allocate it two cycles later with this record."""
        request = Request(self.tag, line, opc, D.SIZE_64, 8, self.tag * 0x1111)
        self.tag += 1
        self.requests[request.tag] = request
        self.at(cycle, lk_valid=1, lk_line=line_address(line))
        if admit:
            self.at(cycle + 1, lk_admit=1)
            self.at(cycle + 2, alloc=request, record=(line, state))
        return request

    def free(self, cycle, request):
        self.at(cycle, free=request)

    def event(self, cycle, channel, line, way=None, lost_yield=False):
        self.at(cycle, event=(channel, line, way, lost_yield))

    async def run(self, cycles, start_clock=True):
        dut = self.dut
        await reset(dut, start_clock)
        for name in ("ca_rd_ok", "ca_wr_ok_int", "ca_wr_ok_fp"):
            getattr(dut, name).value = 0xFF
        dut.ca_cmp_ok_int.value = 1
        dut.ca_cmp_ok_fp.value = 1
        dut.rs_tret_ready.value = 1
        for _ in range(cycles):
            self.observe()
            self.stimulate()
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1

    def observe(self):
        dut = self.dut
        cycle = self.cycle
        if dut.is_valid.value:
            tag = int(dut.is_rid.value) | (int(dut.is_seq.value) << 7)
            self.entry_of[tag] = int(dut.is_entry.value)
            self.issues.append((cycle, tag, int(dut.is_set.value), int(dut.is_way.value)))
        if dut.tr_chain_end_valid.value:
            self.ends.append((cycle, int(dut.tr_chain_end_set.value), int(dut.tr_chain_end_way.value)))
        if dut.tr_hold_done_valid.value:
            self.dones.append((cycle, int(dut.tr_hold_done_set.value),
                               int(dut.tr_hold_done_way.value)))
        self.shown_now = None
        self.new_now = False
        if dut.tr_miss_valid.value:
            self.shown_now = ADDRESS_LINE[int(dut.tr_miss_line.value)]
            self.new_now = bool(dut.tr_miss_new.value)
            self.shown.append((cycle, self.shown_now, self.new_now))

    def stimulate(self):
        dut = self.dut
        cycle = self.cycle
        for name in PULSED:
            getattr(dut, name).value = 0

        # the acknowledge decided in the last cycle
        if self.ack_due is not None:
            line, way = self.ack_due
            dut.ca_miss_ack.value = 1
            dut.ca_miss_set.value = LINE_PLACES[line][0]
            dut.ca_miss_way.value = way
            self.acked.append((cycle, line))
            self.ack_due = None
        elif self.shown_now is not None and not self.new_now \
                and self.ack_allowed(cycle, self.shown_now):
            line = self.shown_now
            self.ack_due = (line, self.ack_ways.get(line, LINE_PLACES[line][1]))
        if cycle in self.usable_at:
            self.usable = self.usable_at[cycle]
        dut.ca_set_usable.value = self.usable

        ev_valid = ev_set = ev_way = 0
        for values in self.schedule.get(cycle, []):
            for name, value in values.items():
                if name == "alloc":
                    dut.al_valid.value = 1
                    drive_allocation(dut, value)
                elif name == "record":
                    drive_record(dut, *value)
                elif name == "free":
                    dut.rs_free_valid.value = 1
                    dut.rs_free_entry.value = self.entry_of[value.tag]
                elif name == "event":
                    channel, line, way, lost_yield = value
                    way = LINE_PLACES[line][1] if way is None else way
                    ev_valid |= 1 << channel
                    ev_set |= LINE_PLACES[line][0] << (6 * channel)
                    ev_way |= way << (2 * channel)
                    if lost_yield:
                        dut.ca_ev_lost_yield.value = 1
                else:
                    getattr(dut, name).value = value
        dut.ca_ev_valid.value = ev_valid
        dut.ca_ev_set.value = ev_set
        dut.ca_ev_way.value = ev_way

    def issue_of(self, request):
        found = [item for item in self.issues if item[1] == request.tag]
        assert len(found) == 1, f"tag {request.tag} issued {len(found)} times"
        return found[0]


@cocotb.test()
async def same_line_one_and_two_cycles_apart(dut):
    """Two requests for one missing line, one, two and three cycles apart, also with the
    first answered RETRY: one chain, one miss, issue in order on the filled way."""
    first_run = True
    for gap in (1, 2, 3):
        for admit_first in (True, False):
            bench = Directed(dut)
            line = 0
            first = bench.request(2, line, TAG_INV, admit=admit_first)
            second = bench.request(2 + gap, line, TAG_INV)
            bench.ack_allowed = lambda cycle, shown: not bench.acked and not bench.ack_due
            bench.event(30, EV_FILL, line)
            await bench.run(45, start_clock=first_run)
            first_run = False
            assert len(bench.acked) == 1, f"gap {gap}: {len(bench.acked)} misses acknowledged"
            ack_cycle = bench.acked[0][0]
            late = [item for item in bench.shown if item[0] > ack_cycle]
            assert not late, f"gap {gap}: line shown again after its acknowledge: {late}"
            place = LINE_PLACES[line]
            second_issue = bench.issue_of(second)
            assert second_issue[2:] == place and second_issue[0] > 30
            if admit_first:
                first_issue = bench.issue_of(first)
                assert first_issue[2:] == place and first_issue[0] < second_issue[0]


@cocotb.test()
async def chain_end_with_request_in_flight(dut):
    """The last entry of a chain is freed while the next request for its line is in I1, I2
    or I3. From I2 on the admitted request keeps the chain. In I1 its admission is not known
    yet, so the chain may end, and the request then starts a new chain on the same way."""
    for stage in (1, 2, 3):
        bench = Directed(dut)
        line = 1
        first = bench.request(2, line, TAG_VALID)
        free_cycle = 12
        # the chain could end in the cycle after the free
        lookup_cycle = free_cycle + 1 - (stage - 1)
        second = bench.request(lookup_cycle, line, TAG_VALID)
        bench.free(free_cycle, first)
        bench.at(30, free=second)
        await bench.run(40, start_clock=(stage == 1))
        place = LINE_PLACES[line]
        issue = bench.issue_of(second)
        assert issue[2:] == place, f"stage I{stage}: issued on {issue[2:]}"
        assert all(tuple(where) == place for _, *where in bench.ends), f"ends {bench.ends}"
        early = [cycle for cycle, *_ in bench.ends if cycle <= 30]
        if stage == 1:
            # the end arrives before the new chain pins the way at the end of its I3
            assert early == [lookup_cycle + 1], f"stage I1: ends {bench.ends}"
        else:
            assert not early, f"stage I{stage}: chain end {early} while a request joined it"
        assert [cycle for cycle, *_ in bench.ends if cycle > 30], f"stage I{stage}: no final end"


@cocotb.test()
async def miss_ack_after_the_shown_miss_changed(dut):
    """The cache acknowledges A, and in the next cycle the tracker shows an older miss B
    whose set became usable. The acknowledge belongs to A, and B is still shown."""
    bench = Directed(dut)
    line_b = 3  # set 9, allocated first
    line_a = 1  # set 5
    request_b = bench.request(2, line_b, TAG_INV)
    request_a = bench.request(3, line_a, TAG_INV)
    bench.usable = ((1 << 64) - 1) & ~(1 << 9)
    state = {}

    def allow(cycle, shown):
        # acknowledge A once, in the cycle set 9 comes back, then B once
        if shown == line_a and "a" not in state:
            state["a"] = cycle
            bench.usable_at[cycle] = (1 << 64) - 1
            return True
        if shown == line_b and "b" not in state:
            state["b"] = cycle
            return True
        return False

    bench.ack_allowed = allow
    bench.event(25, EV_FILL, line_a)
    bench.event(28, EV_FILL, line_b)
    await bench.run(40)
    assert [line for _, line in bench.acked] == [line_a, line_b], f"acknowledged {bench.acked}"
    seen_a = bench.acked[0][0]
    shown_after = [(cycle, line, new) for cycle, line, new in bench.shown if cycle >= seen_a]
    assert shown_after[0] == (seen_a, line_b, True), f"shown {shown_after[:3]}"
    assert shown_after[1] == (seen_a + 1, line_b, False), f"shown {shown_after[:3]}"
    assert all(line != line_a for _, line, _ in bench.shown if _ > seen_a), "A shown again"
    assert bench.issue_of(request_a)[2:] == LINE_PLACES[line_a]
    assert bench.issue_of(request_b)[2:] == LINE_PLACES[line_b]


@cocotb.test()
async def yield_read_out_and_new_miss_on_one_way(dut):
    """A yield takes way (5, 0) from the chain of line 0, and the next miss of set 5 gets
    that way two cycles later. The old chain must never send a chain end for the way."""
    bench = Directed(dut)
    old_line = 0  # (5, 0)
    new_line = 2  # set 5, missing
    old = bench.request(2, old_line, TAG_VALID)
    # yield taken in cycle 9, armed in 10, hold request from rfa_coh in 11
    bench.at(10, ca_hold_valid=0b10, ca_hold_set=5 << 6, ca_hold_way=0 << 2)
    bench.at(11, co_hold_valid=1, co_hold_set=5, co_hold_way=0)
    # read-out in 15, LOST with the yield flag in 16, the old entry freed then too
    bench.event(16, EV_LOST, old_line, lost_yield=True)
    bench.free(16, old)
    new = bench.request(10, new_line, TAG_INV)
    bench.ack_ways[new_line] = 0
    bench.ack_allowed = lambda cycle, shown: cycle >= 16 and shown == new_line
    bench.event(24, EV_FILL, new_line, way=0)
    bench.at(34, free=new)
    await bench.run(45)
    seen = bench.acked[0][0]
    assert seen == 17, f"acknowledge seen in {seen}"
    stale = [item for item in bench.ends if item[1:] == (5, 0) and item[0] < 34]
    assert not stale, f"chain end {stale} for the yielded way"
    assert bench.issue_of(new)[2:] == (5, 0)


@cocotb.test()
async def empty_chain_ends_under_refused_lookups(dut):
    """The last entry of line 1 is freed while a lookup of line 1 arrives in every cycle and
    is never admitted. The empty chain must end and not hold its way for as long as the
    lookups come."""
    bench = Directed(dut)
    line = 1
    first = bench.request(2, line, TAG_VALID)
    free_cycle = 12
    bench.free(free_cycle, first)
    for cycle in range(free_cycle - 3, free_cycle + 30):
        bench.request(cycle, line, TAG_VALID, admit=False)
    await bench.run(free_cycle + 35)
    ends = [cycle for cycle, *where in bench.ends if tuple(where) == LINE_PLACES[line]]
    assert ends == [free_cycle + 2], f"chain ends {ends}, the last entry was freed in {free_cycle}"


@cocotb.test()
async def snoop_wait_on_a_pend_record(dut):
    """A chain starts from a HELD record, as the tag stage reports a PEND way under a snoop
    wait. Six requests join, and none may issue after FILL_DONE, because the read-out takes
    the line before the chain owns it again."""
    bench = Directed(dut)
    line = 1
    joined = [bench.request(2, line, TAG_HELD)]
    joined += [bench.request(3 + index, line, TAG_HELD) for index in range(5)]
    bench.event(20, EV_FILL, line)
    bench.at(22, co_hold_valid=1, co_hold_set=LINE_PLACES[line][0], co_hold_way=LINE_PLACES[line][1])
    await bench.run(40)
    issued = [tag for _, tag, *_ in bench.issues]
    assert not issued, f"{len(issued)} operations issued under the snoop"


@cocotb.test()
async def snoop_on_a_timed_out_acquire_counts_resends(dut):
    """A miss timeout answers the six entries of line 1 RETRY while its way is PEND. A snoop
    then matches the PEND way, and six resends follow it. The emptied chain must still be
    there for the snoop, so the resends link behind its hold, exactly four of them issue
    after FILL_DONE, and the hold done follows the fourth."""
    bench = Directed(dut)
    line = 1
    place = LINE_PLACES[line]
    first = [bench.request(2 + index, line, TAG_INV) for index in range(6)]
    bench.at(20, co_tmo_valid=1, co_tmo_set=place[0], co_tmo_way=place[1])
    # snoop match in 39, armed in 40, hold request from rfa_coh in 42
    bench.at(40, ca_hold_valid=0b01, ca_hold_set=place[0], ca_hold_way=place[1])
    bench.at(42, co_hold_valid=1, co_hold_set=place[0], co_hold_way=place[1])
    # the tag stage reports the PEND way under the snoop wait as HELD
    resends = [bench.request(40 + index, line, TAG_HELD) for index in range(6)]
    bench.event(60, EV_FILL, line)
    await bench.run(80)
    assert len(bench.acked) == 1, f"{len(bench.acked)} misses acknowledged"
    early = [item for item in bench.issues if item[0] < 60]
    assert not early, f"issued before the fill: {early}"
    issued = [tag for _, tag, *_ in bench.issues]
    assert issued == [request.tag for request in resends[:HOLD_OPS]], \
        f"issued {issued}, the first {HOLD_OPS} resends expected"
    assert not [request for request in first if request.tag in issued]
    ends = [item for item in bench.ends if item[1:] == place]
    assert not ends, f"chain end {ends} while the fill was outstanding or the hold ran"
    dones = [cycle for cycle, *where in bench.dones if tuple(where) == place]
    last_issue = bench.issues[-1][0]
    assert dones and dones[0] > last_issue, \
        f"hold done in {dones}, the last held operation issued in {last_issue}"



@cocotb.test()
async def lost_in_i3_takes_the_way_of_a_new_chain(dut):
    """The snoop read-out of line 1 reads its banks in the I2 of the line's first request,
    so the record shows SNOOPED and LOST arrives in I3. No chain pin held the way, so it is
    INV, and the new chain must wait for a usable way of set 5 like any missing line."""
    bench = Directed(dut)
    line = 1
    set_index = LINE_PLACES[line][0]
    bench.usable = ((1 << 64) - 1) & ~(1 << set_index)
    bench.usable_at[30] = (1 << 64) - 1
    bench.ack_allowed = lambda cycle, shown: False
    bench.request(2, line, TAG_SNOOPED)
    bench.event(4, EV_LOST, line)
    await bench.run(40)
    early = [item for item in bench.shown if item[0] <= 30]
    assert not early, f"miss shown while set {set_index} had no usable way: {early[:3]}"
    assert any(shown == line for _, shown, _ in bench.shown), "miss never shown"


@cocotb.test()
async def empty_chain_ends_beside_a_stream_of_chains(dut):
    """Chain X sits in slot 20 while a stream of one-entry chains, one new line per cycle
    freed 10 cycles after its lookup, runs on the low slots. A hold request in the cycle one
    stream chain frees delays its end, so from then on two chains are empty in every cycle.
    X must still end within NUM_ENTRIES - 1 passed picks of its free, and a hold on an empty
    chain must give exactly one hold done and not keep the chain."""
    bench = Directed(dut)
    first_slots = 21
    setup = [bench.request(2 + index, MANY_FIRST + index, TAG_VALID)
             for index in range(first_slots)]
    for index, request in enumerate(setup[:-1]):
        bench.free(40 + index, request)
    chain_x = setup[-1]
    place_x = LINE_PLACES[chain_x.line]

    # stream over 30 lines, each requested again only after its chain has ended, with no
    # stream free in the cycle X is freed
    stream_start, stream_end = 70, 370
    free_x = 120
    stream_lines = [MANY_FIRST + first_slots + index for index in range(30)]
    stream = {}
    for cycle in range(stream_start, stream_end):
        if cycle + 10 == free_x:
            continue
        line = stream_lines[(cycle - stream_start) % len(stream_lines)]
        request = bench.request(cycle, line, TAG_VALID)
        bench.free(cycle + 10, request)
        stream[cycle] = request

    # hold request on a stream chain in the cycle of its free, and on X once it is empty
    held_line = stream[100].line
    held_place = LINE_PLACES[held_line]
    bench.at(110, co_hold_valid=1, co_hold_set=held_place[0], co_hold_way=held_place[1])
    bench.free(free_x, chain_x)
    bench.at(free_x + 1, co_hold_valid=1, co_hold_set=place_x[0], co_hold_way=place_x[1])

    await bench.run(stream_end + 30)
    ends_x = [cycle for cycle, *where in bench.ends
              if tuple(where) == place_x and cycle > free_x]
    limit = free_x + 2 + (NUM_ENTRIES - 1)
    assert ends_x and ends_x[0] <= limit, \
        f"chain X freed in {free_x} ended in {ends_x[:1] or 'no cycle'}, limit {limit}"
    dones_x = [cycle for cycle, *where in bench.dones if tuple(where) == place_x]
    assert len(dones_x) == 1, f"hold dones for X in {dones_x}"
    dones_held = [cycle for cycle, *where in bench.dones if tuple(where) == held_place]
    assert len(dones_held) == 1, f"hold dones for the held stream chain in {dones_held}"
    issued = {tag for _, tag, *_ in bench.issues}
    assert all(request.tag in issued for request in stream.values()), "a stream entry never issued"



@cocotb.test()
async def hold_requests_on_empty_chains(dut):
    """Hold requests from rfa_coh on chains with no entry left, or losing their last entry.
    Every hold gives exactly one hold done, in the cycle after it when the chain is empty,
    and a chain that already had a hold gives none. Slot 0 keeps a chain throughout, so the
    rotating end pick starts above it."""

    def hold(bench, cycle, line):
        place = LINE_PLACES[line]
        bench.at(cycle, co_hold_valid=1, co_hold_set=place[0], co_hold_way=place[1])

    def cycles_at(items, line):
        return [cycle for cycle, *where in items if tuple(where) == LINE_PLACES[line]]

    first_run = True
    for case in ("picked", "other_picked", "second_hold", "last_free", "joined"):
        bench = Directed(dut)
        bench.request(2, 3, TAG_VALID)  # slot 0, never freed
        joined = None
        if case == "picked":
            # the only candidate ends in the cycle of its hold
            chain = bench.request(3, 0, TAG_VALID)
            bench.free(12, chain)
            hold(bench, 13, 0)
            expected = {0: ([14], [14])}
        elif case in ("other_picked", "second_hold"):
            # line 0 waits for the done of a hold that came with its last free, line 1 frees
            # a cycle later, and both are candidates in cycle 16
            order = (0, 1) if case == "other_picked" else (1, 0)
            chains = {line: bench.request(3 + index, line, TAG_VALID)
                      for index, line in enumerate(order)}
            bench.free(14, chains[0])
            hold(bench, 14, 0)
            bench.free(15, chains[1])
            if case == "other_picked":
                # line 0 sits in slot 1 and ends first, the hold on line 1 does not keep it
                hold(bench, 16, 1)
                expected = {0: ([16], [17]), 1: ([17], [18])}
            else:
                # line 1 sits in slot 1 and ends first, the second hold on line 0 gives no done
                hold(bench, 16, 0)
                expected = {0: ([16], [18]), 1: ([], [17])}
        elif case == "last_free":
            # the hold meets the last free, so the done is owed before the chain ends
            chain = bench.request(3, 0, TAG_VALID)
            bench.free(12, chain)
            hold(bench, 12, 0)
            expected = {0: ([14], [15])}
        else:
            # a request joins the empty chain in the cycle of the hold and must wait
            chain = bench.request(3, 0, TAG_VALID)
            bench.free(12, chain)
            joined = bench.request(11, 0, TAG_VALID)
            hold(bench, 13, 0)
            expected = {0: ([14], [])}
        await bench.run(40, start_clock=first_run)
        first_run = False
        for line, (dones, ends) in expected.items():
            assert cycles_at(bench.dones, line) == dones, \
                f"{case}: line {line} hold dones in {cycles_at(bench.dones, line)}, expected {dones}"
            assert cycles_at(bench.ends, line) == ends, \
                f"{case}: line {line} chain ends in {cycles_at(bench.ends, line)}, expected {ends}"
        if joined is not None:
            assert not [item for item in bench.issues if item[1] == joined.tag], \
                f"{case}: the joined request issued under the hold"
