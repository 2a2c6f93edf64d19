import heapq
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from .coverage import Coverage, report
from .defs import D
from .flits import REQ, RSP, EVT, HREQ, SNPRSP
from .home import Home
from .links import InLink, OutLink, Faults, Drive, TestFailure, read_int
from .port_rules import PortRules
from .model import (EXECUTED, BARRIER_OPS, MEMORY_OPS, Barriers, Execution, Memory,
                    Tolerance, replay, replay_barriers, line_of, status_name, op_name)
from .requester import Requester, RawRequester, Request, SEQ_MOD
from . import spec

LATE_COPY_MARGIN = 200  # cycles a late copy is given to be answered before the end check

VALID_OUTPUTS = ("m_rsp_valid", "m_evt_valid", "m_hreq_valid", "m_snprsp_valid")
CREDIT_OUTPUTS = ("s_req_credit", "s_hgnt_credit", "s_snp_credit")


class Env:
    def __init__(self, dut, seed=1, options=None, home_latency=(120, 120), watchdog=4000,
                 memory_fill=None, bench="top"):
        self.dut = dut
        self.seed = seed
        self.options = dict(options or {})
        self.bench = bench
        self.log = dut._log
        self.random = random.Random(seed)
        self.watchdog = watchdog
        self.clk_edge = FallingEdge(dut.clk)
        self.rst_n = Drive(dut.rst_n, 0)
        self.coverage = Coverage()
        self.stats = {"timeouts": 0, "retries": 0, "replays_seen": 0, "deliveries": 0,
                      "late_retries": 0}
        self.req_faults = Faults(seed=seed * 7 + 1)
        self.rsp_faults = Faults(seed=seed * 7 + 2)
        self.evt_faults = Faults(seed=seed * 7 + 3)
        self.s_req = InLink(dut, "s_req", REQ, D.REQ_CREDITS, self.req_faults,
                            sync_flit=lambda count: REQ.pack(opc=D.OP_SYNC, seq=count))
        self.s_hgnt = InLink(dut, "s_hgnt", HGNT_LAYOUT, D.HGNT_CREDITS)
        self.s_snp = InLink(dut, "s_snp", SNP_LAYOUT, D.SNP_CREDITS)
        self.m_rsp = OutLink(dut, "m_rsp", RSP, spec.RSP_CREDITS, seed * 7 + 4, self.rsp_faults,
                             is_sync=lambda f: RSP.unpack(f)["status"] == D.ST_SYNC,
                             sync_count=lambda f: RSP.unpack(f)["seq"])
        self.m_evt = OutLink(dut, "m_evt", EVT, spec.EVT_CREDITS, seed * 7 + 5, self.evt_faults,
                             is_sync=lambda f: EVT.unpack(f)["kind"] == D.EVT_SYNC,
                             sync_count=lambda f: EVT.unpack(f)["gen"])
        self.m_hreq = OutLink(dut, "m_hreq", HREQ, spec.HREQ_CREDITS, seed * 7 + 6)
        self.m_snprsp = OutLink(dut, "m_snprsp", SNPRSP, spec.SNPRSP_CREDITS, seed * 7 + 7)
        self.apb = Apb(dut)
        self.rules = PortRules(dut, self.log)
        self.memory = Memory(seed, memory_fill)
        self.home = Home(self, self.memory, seed * 7 + 8, latency=home_latency)
        self.requesters = {}
        self.order = []
        self.cycle = 0
        self.in_reset = True
        self.check_quiet = True
        self.hooks = []
        self.injections = []
        self.tolerance = Tolerance()
        self.counters = []
        self.extra_checks = []
        self.phase_reset()
        self.clock_started = False

    # SETUP
    def phase_reset(self):
        """State that restarts when the unit and its link partners reset."""
        self.initial_memory = self.memory.snapshot()
        self.arrivals = 0
        self.timers = []
        self.timer_serial = 0
        self.finals = []
        self.lost_responses = {}          # (rid, seq) -> [(cycle, status)] lost on m_rsp
        self.latencies = []
        self.arbiter_index = 0
        self.last_progress = self.cycle
        self.barriers = Barriers()
        self.barrier_stages = []
        self.events = []
        self.bound_skipped = None

    def add_requesters(self, count, first=0, **kwargs):
        made = []
        for rid in range(first, first + count):
            requester = self.requesters.get(rid)
            if requester is None:
                requester = Requester(self, rid, self.seed * 1000 + rid, **kwargs)
                self.requesters[rid] = requester
            else:
                for name, value in kwargs.items():
                    setattr(requester, name, value)
            made.append(requester)
        self.order = sorted(self.requesters)
        return made

    def requester(self, rid, **kwargs):
        self.add_requesters(1, first=rid, **kwargs)
        return self.requesters[rid]

    def counter(self, addr, size=D.SIZE_64):
        self.counters.append((addr, size))

    def set_fabric_faults(self, drop_rate, flip_rate):
        for faults in (self.req_faults, self.rsp_faults, self.evt_faults):
            faults.drop_rate = drop_rate
            faults.flip_rate = flip_rate

    def set_backpressure(self, rate):
        for link in (self.m_rsp, self.m_evt, self.m_hreq, self.m_snprsp):
            link.withhold_rate = rate

    # START AND RESET
    async def start(self, reset_cycles=10):
        if not self.clock_started:
            # Every unit's copy of clk powers up at its own random value, so reset and the
            # clock are forced low and settled before the first edge. Otherwise a bound
            # checker can see an edge at time 0 with rst_n still random.
            self.dut.rst_n.value = Immediate(0)
            self.dut.clk.value = Immediate(0)
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start(start_high=False))
            self.clock_started = True
            self._idle_inputs()
        await self.reset(reset_cycles)

    def _idle_inputs(self):
        for link in (self.s_req, self.s_hgnt, self.s_snp):
            link.quiet()
        for link in (self.m_rsp, self.m_evt, self.m_hreq, self.m_snprsp):
            link.quiet()
        self.apb.idle()

    async def reset(self, cycles=10, idle_inputs=True):
        """Reset the unit and every link partner together."""
        self.in_reset = True
        self.rst_n.set(0)
        if idle_inputs:
            self._idle_inputs()
        for _ in range(cycles):
            await self.clk_edge
            self.cycle += 1
            if self.check_quiet and _ > 0:
                self._check_quiet_in_reset()
        for link in (self.s_req, self.s_hgnt, self.s_snp, self.m_rsp, self.m_evt, self.m_hreq,
                     self.m_snprsp):
            link.reset()
        for requester in self.requesters.values():
            requester.reset()
        self.home.reset()
        self.apb.reset()
        self.rules.reset()
        self.phase_reset()
        self._idle_inputs()
        self.rst_n.set(1)
        self.in_reset = False

    def _check_quiet_in_reset(self):
        for name in VALID_OUTPUTS + CREDIT_OUTPUTS + ("s_apb_pready", "irq"):
            if read_int(getattr(self.dut, name)):
                raise TestFailure(f"{name} is asserted while rst_n is low")

    # THE CYCLE LOOP
    async def run(self, cycles=None, until=None, max_cycles=200000, what="run"):
        start = self.cycle
        while True:
            if until is not None and until():
                return self.cycle - start
            if cycles is not None and self.cycle - start >= cycles:
                return self.cycle - start
            if self.cycle - start >= max_cycles:
                raise TestFailure(f"{what}: not done after {max_cycles} cycles "
                                  f"({self.summary()})")
            await self.clk_edge
            self.cycle += 1
            self.step()

    def step(self):
        cycle = self.cycle
        self.rules.check(cycle)
        for hook in [h for h in self.hooks if h[0] <= cycle]:
            self.hooks.remove(hook)
            hook[1]()

        # CREDITS FROM THE UNIT
        for link in (self.s_req, self.s_hgnt, self.s_snp):
            link.sample_credit()

        # OUTPUTS OF THE UNIT
        progress = False
        fields = self.m_rsp.sample()
        if fields == "sync":
            progress = True
            self.coverage.event("sync_rsp")
        elif fields is not None:
            progress = True
            self.m_rsp.release()
            self.on_rsp(cycle, fields)
        elif self.m_rsp.lost is not None:
            lost = self.m_rsp.lost
            self.lost_responses.setdefault((lost["rid"], lost["seq"]), []).append(
                (cycle, status_name(lost["status"])))
        fields = self.m_evt.sample()
        if fields == "sync":
            progress = True
            self.coverage.event("sync_evt")
        elif fields is not None:
            progress = True
            self.m_evt.release()
            self.on_evt(cycle, fields)
        fields = self.m_hreq.sample()
        if fields is not None:
            progress = True
            self.m_hreq.release()
            self.home.on_hreq(cycle, fields)
        fields = self.m_snprsp.sample()
        if fields is not None:
            progress = True
            self.m_snprsp.release()
            self.home.on_snprsp(cycle, fields)
        self.apb.sample(cycle)

        # TIMERS AND HOME NODE
        while self.timers and self.timers[0][0] <= cycle:
            _, _, requester, abs_seq, number = heapq.heappop(self.timers)
            requester.timer(cycle, abs_seq, number)
        self.home.tick(cycle)

        # INPUTS OF THE UNIT
        if self.home.out and self.s_hgnt.credits and cycle >= self.home.gap_until:
            flit, line = self.home.out.popleft()
            self.s_hgnt.drive(cycle, flit)
            if line is not None and self.home.grant_beat_gap and not (flit >> D.HGNT_BEAT_LSB) & 1:
                self.home.gap_until = cycle + 1 + self.home.grant_beat_gap
        else:
            self.s_hgnt.drive(cycle, None)
        if self.home.snoop_out and self.s_snp.credits:
            self.s_snp.drive(cycle, self.home.snoop_out.popleft())
        else:
            self.s_snp.drive(cycle, None)
        self.drive_requests(cycle)
        for link in (self.m_rsp, self.m_evt, self.m_hreq, self.m_snprsp):
            link.drive_credit()
        self.apb.drive(cycle)
        self.drive_injections(cycle)

        # WATCHDOG
        if progress:
            self.last_progress = cycle
        elif self.busy() and cycle - self.last_progress > self.watchdog:
            raise TestFailure(f"watchdog: no flit from the unit for {self.watchdog} cycles "
                              f"with work outstanding ({self.summary()}){self.stuck()}")

    def drive_requests(self, cycle):
        waiting = False
        if self.s_req.credits:
            count = len(self.order)
            for offset in range(count):
                rid = self.order[(self.arbiter_index + offset) % count]
                requester = self.requesters[rid]
                item = requester.next_flit(cycle)
                if item is None:
                    continue
                self.arbiter_index = (self.arbiter_index + offset + 1) % count
                request, kind = item
                flit = request if kind == "ack" else request.flit
                outcome = self.s_req.drive(cycle, flit)
                requester.sent(cycle, item)
                if kind != "ack":
                    self.on_request_sent(cycle, request, kind, outcome)
                return
        else:
            waiting = any(r.send_queue or r.pending for r in self.requesters.values())
        if self.s_req.want_sync(cycle, waiting):
            self.s_req.drive_sync()
            self.coverage.event("sync_req")
            return
        self.s_req.drive(cycle, None)

    def on_request_sent(self, cycle, request, kind, outcome):
        if kind != "new":
            self.coverage.event("resend")
        if outcome != "sent":
            return
        self.arrivals += 1
        self.stats["deliveries"] += 1
        if request.deliveries:
            if request.final is None:
                self.coverage.event("merge")
                self.coverage.corner("retransmit_before_complete")
            else:
                self.coverage.event("replay")
        else:
            request.hit = line_of(request.addr) in self.home.owned
        request.deliveries.append((self.arrivals, cycle))

    def schedule_timer(self, deadline, requester, abs_seq, number):
        self.timer_serial += 1
        heapq.heappush(self.timers, (deadline, self.timer_serial, requester, abs_seq, number))

    def at(self, cycle, action):
        self.hooks.append((cycle, action))

    # RESPONSES AND EVENTS
    def on_rsp(self, cycle, fields):
        requester = self.requesters.get(fields["rid"])
        if requester is None:
            raise TestFailure(f"m_rsp for rid {fields['rid']}, which sent nothing")
        requester.on_response(cycle, fields["seq"], fields["status"], fields["value"])

    def on_final(self, request, cycle):
        status = request.final[1]
        if status == D.ST_PROT_ERR and not request.expect_error:
            raise TestFailure(f"{request.describe()}: unexpected PROTOCOL_ERROR")
        if request.expect_error and status != D.ST_PROT_ERR:
            raise TestFailure(f"{request.describe()}: answered {status_name(status)}, "
                              f"PROTOCOL_ERROR expected")
        if status in EXECUTED:
            self.finals.append(request)
            self.coverage.executed(request, status, bool(request.hit))
            if (request.opc in (D.OP_CAS, D.OP_CAS128) and status == D.ST_POISONED):
                image = self.home.memory.line(request.line)
                granules = image.granules(request.addr % 64, request.nbytes)
                own = sum(1 << g for g in granules)
                if image.poison & ~own == 0:
                    self.coverage.corner("cas_poisoned_word_clean_neighbours")
            if request.opc == D.OP_BAR_ARRIVE and status == D.ST_CMP_FAIL:
                late = spec.barrier_fields(request.opnd)[1]
                current = (request.final[2] >> 8) & 0xFF
                if late > current and (current - late) % spec.BAR_GEN_MOD < 16:
                    self.coverage.corner("barrier_generation_wrap_late_arrival")

    def on_evt(self, cycle, fields):
        self.events.append((cycle, fields))
        if fields["kind"] == D.EVT_WAKE:
            self.coverage.event("wake")
        elif fields["kind"] == D.EVT_RELEASE:
            self.coverage.event("release")
        else:
            raise TestFailure(f"m_evt kind {fields['kind']} is not defined")

    # QUERIES FOR THE HOME NODE AND COVERAGE
    def lines_with_queued_work(self):
        lines = set()
        for requester in self.requesters.values():
            for request in requester.outstanding.values():
                if request.opc in MEMORY_OPS:
                    lines.add(request.line)
        return lines

    def accepted_unanswered(self, line):
        return sum(1 for requester in self.requesters.values()
                   for request in requester.outstanding.values()
                   if request.line == line and request.deliveries)

    def replay_poison_allowed(self, previous, status):
        return self.tolerance.pool_dbe and status == D.ST_POISONED

    def busy(self):
        return (any(r.busy() for r in self.requesters.values()) or not self.home.quiet()
                or self.apb.busy())

    def summary(self):
        outstanding = sum(len(r.outstanding) for r in self.requesters.values())
        pending = sum(len(r.pending) for r in self.requesters.values())
        answered = len(self.finals)
        return (f"cycle {self.cycle}, {answered} executed, {outstanding} outstanding, "
                f"{pending} not yet sent, s_req credits {self.s_req.credits}, "
                f"m_hreq seen {self.m_hreq.received}, grants {self.home.grants}, "
                f"snoops open {len(self.home.snoops)}, timeouts {self.stats['timeouts']}, "
                f"retries {self.stats['retries']}")

    def stuck(self, limit=4):
        """The oldest outstanding requests, with their histories and the home view of
        their lines, for a watchdog message."""
        waiting = sorted((r for q in self.requesters.values() for r in q.outstanding.values()
                          if hasattr(r, "first_send") and r.first_send is not None),
                         key=lambda r: r.first_send)
        lines = []
        for request in waiting[:limit]:
            line = line_of(request.addr)
            acquires = [entry[0] for entry in self.home.acquire_log if entry[1] == line]
            grants = [entry[0] for entry in self.home.grant_log if entry[1] == line]
            writebacks = [entry[0] for entry in self.home.writeback_log if entry[1] == line]
            snoops = [entry[0] for entry in self.home.snoop_log if entry[1] == line]
            lost = self.lost_responses.get((request.rid, request.seq), [])
            lines.append(f"; {request.describe()}: {request.history()}, lost on m_rsp "
                         f"{lost[-3:]}, line {line:#x} "
                         f"owned {line in self.home.owned}, last acquires {acquires[-3:]}, "
                         f"grants {grants[-3:]}, writebacks {writebacks[-3:]}, "
                         f"snoop answers {snoops[-3:]}")
        return "".join(lines)

    # APB
    async def apb_read(self, addr):
        transfer = self.apb.queue(addr, None, 0)
        await self.run(until=lambda: transfer.done, max_cycles=64, what=f"APB read {addr:#x}")
        return transfer.data, transfer.slverr

    async def apb_write(self, addr, data, strb=0xF):
        transfer = self.apb.queue(addr, data, strb)
        await self.run(until=lambda: transfer.done, max_cycles=64, what=f"APB write {addr:#x}")
        return transfer.slverr

    async def do(self, rid, opc, size, addr, opnd=0, max_cycles=20000):
        """One request from rid, waited for until its final response."""
        requester = self.requester(rid)
        tag = object()
        requester.push(opc, size, addr, opnd, tag)

        def done():
            for request in reversed(requester.all):
                if request.tag is tag:
                    return request.final is not None
            return False

        await self.run(until=done, max_cycles=max_cycles,
                       what=f"rid {rid} {op_name(opc)} at {addr:#x}")
        for request in reversed(requester.all):
            if request.tag is tag:
                return request
        raise TestFailure("request vanished")

    def poison(self, addr):
        """Poison the granule of addr in the home image before the unit has seen it."""
        granule = (addr % 64) // 8
        self.memory.line(line_of(addr)).poison |= 1 << granule
        self.initial_memory.line(line_of(addr)).poison |= 1 << granule

    def raw(self, rid):
        if rid not in self.requesters:
            self.requesters[rid] = RawRequester(self, rid, self.seed * 1000 + rid)
            self.order = sorted(self.requesters)
        return self.requesters[rid]

    async def read_reg(self, name):
        data, slverr = await self.apb_read(spec.REG[name])
        if slverr:
            raise TestFailure(f"APB read of {name} answered PSLVERR")
        return data

    # SRAM FAULT INJECTION
    def inject(self, ram, instance, row, mask):
        self.injections.append((ram, instance, row, mask))

    def drive_injections(self, cycle):
        for handle in getattr(self, "_inj_clear", []):
            handle.value = 0
        self._inj_clear = []
        busy = set()
        waiting = []
        for ram, instance, row, mask in self.injections:
            if (ram, instance) in busy:
                waiting.append((ram, instance, row, mask))
                continue
            busy.add((ram, instance))
            base = resolve(self.dut, spec.RAM_INSTANCES[ram][instance])
            base.inj_addr.value = row
            base.inj_mask.value = mask
            base.inj_req.value = 1
            self._inj_clear.append(base.inj_req)
        self.injections = waiting

    # END OF TEST
    async def drain(self, max_cycles=200000):
        await self.run(until=lambda: not any(r.busy() for r in self.requesters.values()),
                       max_cycles=max_cycles, what="drain")

    async def sweep(self, max_cycles=20000):
        """Take every line back from the unit so the home image is final."""
        self.home.snoop_rate = 0.0
        self.home.snoop_every_fill = None
        await self.run(until=self.home.quiet, max_cycles=max_cycles, what="quiesce home")
        for line in sorted(self.home.owned):
            self.home.snoop(self.cycle, line, D.SNP_INV_RET_DIRTY)
        await self.run(until=lambda: self.home.quiet() and not self.home.owned,
                       max_cycles=max_cycles, what="final snoop sweep")
        await self.run(cycles=50)
        if not self.home.quiet() or self.home.owned:
            raise TestFailure(f"the unit kept lines after the sweep: {sorted(self.home.owned)}")

    def executions(self, errors):
        result = []
        for request in self.finals:
            candidates = request.candidates()
            if not candidates:
                errors.append(f"{request.describe()}: executed response but no clean copy "
                              f"before it ({request.history()})")
                continue
            result.append(Execution(request, candidates, request.final[1], request.final[2],
                                    request.primary_candidate()))
        return result

    def check(self, bound=None):
        errors = []
        executions = self.executions(errors)

        # SERIAL REPLAY AND FINAL IMAGE
        result = replay(self.initial_memory, executions, self.tolerance)
        errors.extend(result.errors)
        for line, image in result.final.items():
            actual = self.home.memory.line(line)
            if actual == image:
                continue
            for granule in range(8):
                a_poison = actual.poison >> granule & 1
                m_poison = image.poison >> granule & 1
                a_data = actual.data[granule * 8:granule * 8 + 8]
                m_data = image.data[granule * 8:granule * 8 + 8]
                if a_poison and not m_poison and self.tolerance.final_poison_allowed(line, granule):
                    continue
                if a_poison != m_poison or (not m_poison and a_data != m_data):
                    errors.append(f"final image line {line:#x} granule {granule}: home has "
                                  f"{a_data.hex()} poison {a_poison}, serial replay gives "
                                  f"{m_data.hex()} poison {m_poison}")

        # BARRIERS AND RELEASE EVENTS
        barriers, barrier_errors = replay_barriers(self.barriers, executions,
                                                   self.barrier_stages)
        errors.extend(barrier_errors)
        expected = sorted(barriers.releases)
        received = sorted((f["bar"], f["gen"]) for _, f in self.events
                          if f["kind"] == D.EVT_RELEASE)
        if len(set(received)) != len(received):
            errors.append(f"a RELEASE event was sent twice: {received}")
        # Rates are cleared before the drain, so the counts tell whether m_evt lost flits
        lost = self.evt_faults.dropped + self.evt_faults.flipped
        if lost:
            missing = len(set(expected) - set(received))
            if not set(received) <= set(expected):
                errors.append(f"RELEASE events {sorted(set(received) - set(expected))} "
                              f"match no release of the barrier model")
            elif missing > lost:
                errors.append(f"{missing} releases of the barrier model have no RELEASE "
                              f"event, but only {lost} m_evt flits were lost")
        elif received != expected:
            errors.append(f"RELEASE events {received}, barrier model gives {expected}")

        # COUNTER SUMS
        for addr, size in self.counters:
            nbytes = spec.SIZE_BYTES[size]
            total = sum(r.opnd & ((1 << 8 * nbytes) - 1) for r in self.finals
                        if r.opc == D.OP_ADD and r.addr == addr and r.final[1] == D.ST_OK)
            line = self.home.memory.line(line_of(addr))
            start = self.initial_memory.line(line_of(addr)).read(addr % 64, nbytes)
            final = line.read(addr % 64, nbytes)
            if (start + total) % (1 << 8 * nbytes) != final:
                errors.append(f"counter {addr:#x}: initial {start:#x} plus increments "
                              f"{total:#x} is not the final {final:#x}")

        # RESPONSES TO LATE COPIES
        errors.extend(self.late_copy_errors())

        # RESPONSE TIME
        if bound is None:
            bound = self.response_bound()
        if bound is None:
            self.log.warning("response bound not checked: %s", self.bound_skipped)
            bound = float("inf")
        late = 0
        for execution in executions:
            request = execution.request
            copies = [cycle for index, cycle in request.deliveries
                      if index <= execution.position]
            if not copies:
                errors.append(f"{request.describe()}: placed at arrival {execution.position}, "
                              f"before any clean copy of it ({request.history()})")
                continue
            accepted = max(copies)
            latency = request.final[0] - accepted
            self.latencies.append(latency)
            if latency > bound:
                late += 1
                if late <= 5:
                    errors.append(f"{request.describe()}: answered after {latency} cycles, "
                                  f"bound {bound}")
        for check in self.extra_checks:
            errors.extend(check())
        self.log.info("checked %d executed requests on %d lines, %d errors (%s)",
                      len(executions), len(result.final), len(errors), self.summary())
        if errors:
            for error in errors[:20]:
                self.log.error(error)
            raise TestFailure(f"{len(errors)} check errors, first: {errors[0]}")
        return result

    def late_copy_errors(self):
        """A copy that reaches the unit after its request's first executed response has
        left finds the slot DONE or released, so it gets exactly one response (a replay or
        PROTOCOL_ERROR). The at-most-once side is checked as each response arrives."""
        if self.rsp_faults.dropped or self.rsp_faults.flipped:
            self.log.info("responses to late copies not counted, because m_rsp lost flits")
            return []
        horizon = self.cycle - LATE_COPY_MARGIN
        errors = []
        for requester in self.requesters.values():
            if isinstance(requester, RawRequester):
                continue
            for request in requester.all:
                first = next((cycle for cycle, status, _ in request.responses
                              if status in EXECUTED), None)
                if first is None:
                    continue
                late = sum(1 for _, arrived in request.deliveries if first < arrived < horizon)
                answered = sum(1 for cycle, _, _ in request.responses if cycle > first)
                if answered < late:
                    errors.append(f"{request.describe()}: {late} copies arrived after its "
                                  f"executed response at cycle {first}, but only {answered} "
                                  f"responses followed ({request.history()})")
        return errors

    def response_bound(self):
        """The specification's bound, or None where its assumptions do not hold."""
        if self.home.retry_rate or self.bound_skipped:
            self.bound_skipped = self.bound_skipped or "the home node answers RETRY"
            return None
        mesh = 1
        if self.m_rsp.withhold_rate:
            mesh = 16 + spec.RSP_CREDITS
        return spec.response_bound(self.home.latency[1] + self.home.extra_latency_max(), mesh)

    async def stage_barrier(self, bar, members):
        """Stage a member count over APB and wait until rfa_sync has taken it."""
        for _ in range(400):
            status = await self.read_reg("BAR_STATUS")
            if status & 1 and not status & 2:
                break
        else:
            raise TestFailure("BAR_STATUS never showed WALK_DONE without STAGE_BUSY")
        slverr = await self.apb_write(spec.REG["BAR_STAGE"], bar | members << 8)
        if slverr:
            raise TestFailure(f"BAR_STAGE write for barrier {bar} answered PSLVERR")
        self.barrier_stages.append((self.arrivals, bar, members))
        for _ in range(64):
            if not await self.read_reg("BAR_STATUS") & 2:
                return
        raise TestFailure("BAR_STATUS.STAGE_BUSY stayed set")

    async def finish(self, bound=None, sweep=True):
        await self.drain()
        if sweep:
            await self.sweep()
        result = self.check(bound)
        report(self.log, self.bench)
        return result


from .flits import HGNT as HGNT_LAYOUT, SNP as SNP_LAYOUT  # noqa: E402


def resolve(dut, path):
    handle = dut
    for part in path.split("."):
        name, _, index = part.partition("[")
        try:
            handle = getattr(handle, name)
            if index:
                handle = handle[int(index.rstrip("]"))]
        except (AttributeError, IndexError, KeyError) as error:
            raise TestFailure(f"RAM instance {path} not found below rfa_top ({error})") from None
    return handle


class ApbTransfer:
    __slots__ = ("addr", "data", "strb", "done", "slverr", "write")

    def __init__(self, addr, data, strb):
        self.addr = addr
        self.write = data is not None
        self.data = data or 0
        self.strb = strb
        self.done = False
        self.slverr = None


class Apb:
    """APB4 master. It runs on the rising edge so PREADY is seen in the access cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.psel = Drive(dut.s_apb_psel)
        self.penable = Drive(dut.s_apb_penable)
        self.pwrite = Drive(dut.s_apb_pwrite)
        self.paddr = Drive(dut.s_apb_paddr)
        self.pwdata = Drive(dut.s_apb_pwdata)
        self.pstrb = Drive(dut.s_apb_pstrb)
        self.pprot = Drive(dut.s_apb_pprot)
        self.task = None
        self.last_access_cycles = None
        self.reset()

    def reset(self):
        self.access_cycles = 0
        self.pending = []
        self.current = None
        self.phase = None

    def idle(self):
        self.psel.set(0)
        self.penable.set(0)

    def busy(self):
        return bool(self.pending or self.current)

    def queue(self, addr, data, strb):
        if self.task is None or self.task.done():
            self.task = cocotb.start_soon(self._loop())
        transfer = ApbTransfer(addr, data, strb)
        self.pending.append(transfer)
        return transfer

    def sample(self, cycle):
        pass

    def drive(self, cycle):
        pass

    async def _loop(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            if not read_int(self.dut.rst_n):
                self.reset()
                self.idle()
                continue
            if self.phase == "setup":
                self.penable.set(1)
                self.phase = "access"
                self.access_cycles = 0
            elif self.phase == "access":
                pass
            elif self.pending:
                self.current = self.pending.pop(0)
                self.psel.set(1)
                self.penable.set(0)
                self.pwrite.set(1 if self.current.write else 0)
                self.paddr.set(self.current.addr)
                self.pwdata.set(self.current.data)
                self.pstrb.set(self.current.strb if self.current.write else 0)
                self.pprot.set(0)
                self.phase = "setup"
                continue
            else:
                # the loop ends while idle, so it costs nothing in long runs
                self.idle()
                self.phase = None
                return
            await ReadOnly()
            self.access_cycles += 1
            if self.access_cycles > 32:
                raise TestFailure("APB: PREADY not asserted within 32 access cycles")
            if read_int(self.dut.s_apb_pready):
                self.last_access_cycles = self.access_cycles
                self.current.slverr = read_int(self.dut.s_apb_pslverr)
                if not self.current.write:
                    self.current.data = self.dut.s_apb_prdata.value.to_unsigned()
                self.current.done = True
                self.current = None
                self.phase = "end"

