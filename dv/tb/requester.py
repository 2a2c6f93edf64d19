import collections
import random

from cocotb.utils import get_sim_time

from .defs import D
from .flits import REQ
from .links import TestFailure
from .model import EXECUTED, op_name, status_name, line_of
from . import spec

SEQ_MOD = 1 << D.SEQ_W


class Request:
    __slots__ = ("rid", "abs_seq", "opc", "size", "addr", "opnd", "ack", "flit", "nbytes",
                 "sends", "deliveries", "retries", "responses", "final", "tag", "accept_cycle",
                 "first_send", "expect_error", "hit")

    def __init__(self, rid, abs_seq, opc, size, addr, opnd, ack, tag=None):
        self.rid = rid
        self.abs_seq = abs_seq
        self.opc = opc
        self.size = size
        self.addr = addr
        self.opnd = opnd
        self.ack = ack
        self.nbytes = 16 if opc == D.OP_CAS128 else spec.SIZE_BYTES.get(size, 8)
        self.flit = REQ.pack(rid=rid, seq=abs_seq % SEQ_MOD, ack=ack % SEQ_MOD, opc=opc,
                             size=size, addr=addr, opnd=opnd)
        self.sends = []           # cycles the flit left the requester
        self.deliveries = []      # (arrival index, cycle) of clean copies at the unit
        self.retries = []         # cycles of RETRY responses
        self.responses = []       # (cycle, status, value)
        self.final = None         # first executed or PROTOCOL_ERROR response
        self.tag = tag
        self.accept_cycle = None
        self.first_send = None
        self.expect_error = False
        self.hit = None

    @property
    def seq(self):
        return self.abs_seq % SEQ_MOD

    @property
    def line(self):
        return line_of(self.addr)

    def describe(self):
        return (f"rid {self.rid} seq {self.seq} ({self.abs_seq}) {op_name(self.opc)} "
                f"size {self.size} addr {self.addr:#x} opnd {self.opnd:#x}")

    def history(self):
        responses = ", ".join(f"{status_name(status)} {value:#x} at {cycle}"
                              for cycle, status, value in self.responses)
        return (f"sent at {self.sends}, clean arrivals (index, cycle) {self.deliveries}, "
                f"RETRY at {self.retries}, responses [{responses}]")

    def candidates(self):
        """Arrivals at which the unit may have accepted this request as NEW: every clean
        copy before the final response and after the last RETRY but one, because a
        RETRY can be dropped on m_rsp or cross a copy in flight."""
        answer = self.final[0]
        retries = [cycle for cycle in self.retries if cycle < answer]
        floor = retries[-2] if len(retries) >= 2 else -1
        return [index for index, cycle in self.deliveries if floor < cycle < answer]

    def primary_candidate(self):
        """The arrival the unit accepted if no RETRY was lost: the first clean copy after
        the last RETRY seen, else the last copy before it."""
        answer = self.final[0]
        retries = [cycle for cycle in self.retries if cycle < answer]
        copies = [(index, cycle) for index, cycle in self.deliveries if cycle < answer]
        if not copies:
            return None
        if not retries:
            return copies[0][0]
        after = [index for index, cycle in copies if cycle > retries[-1]]
        return after[0] if after else copies[-1][0]


class Requester:
    def __init__(self, env, rid, seed, timeout=2000, backoff=(16, 64), window=D.WINDOW,
                 ack_idle=32, echo=0.0, late_copy=0.0):
        self.env = env
        self.rid = rid
        self.random = random.Random(seed)
        self.timeout = timeout
        self.backoff = backoff
        self.window = window
        self.ack_idle = ack_idle
        self.echo = echo
        self.late_copy = late_copy        # share of completed requests sent once more
        self.reset()

    def reset(self):
        self.pending = collections.deque()    # operations not yet given a sequence
        self.outstanding = {}                 # abs_seq -> Request
        self.all = []                         # every Request since reset
        self.next_abs = 0
        self.ack_abs = 0                      # oldest sequence without a final response
        self.ack_sent = 0
        self.send_queue = collections.deque() # (Request, kind)
        self.timers = []                      # (deadline, abs_seq)
        self.hold_until = 0
        self.idle_since = 0
        self.answers = {}                     # abs_seq -> (status, value)

    # OPERATIONS FROM THE TEST
    def push(self, opc, size, addr, opnd=0, tag=None):
        self.pending.append((opc, size, addr, opnd, tag))

    def busy(self):
        return bool(self.pending or self.outstanding)

    # SENDING
    def next_flit(self, cycle):
        """Flit to offer to the s_req arbiter this cycle, or None."""
        if cycle < self.hold_until:
            return None
        if self.send_queue:
            return self.send_queue[0]
        if self.pending and self.next_abs < self.ack_abs + self.window:
            opc, size, addr, opnd, tag = self.pending.popleft()
            if callable(opnd):
                # operand fixed when the sequence is given, from what the test knows by then
                opnd = opnd()
            request = Request(self.rid, self.next_abs, opc, size, addr, opnd, self.ack_abs, tag)
            self.next_abs += 1
            self.outstanding[request.abs_seq] = request
            self.all.append(request)
            self.ack_sent = max(self.ack_sent, self.ack_abs)
            self.send_queue.append((request, "new"))
            return self.send_queue[0]
        if (self.ack_abs > self.ack_sent and not self.outstanding and not self.pending
                and cycle - self.idle_since >= self.ack_idle):
            self.ack_sent = self.ack_abs
            flit = REQ.pack(rid=self.rid, seq=0, ack=self.ack_abs % SEQ_MOD, opc=D.OP_ACK)
            self.send_queue.append((flit, "ack"))
            return self.send_queue[0]
        return None

    def sent(self, cycle, item):
        """The arbiter put item on s_req."""
        self.send_queue.popleft()
        request, kind = item
        if kind == "ack":
            return
        request.sends.append(cycle)
        if request.first_send is None:
            request.first_send = cycle
            if self.echo and self.random.random() < self.echo:
                self.send_queue.appendleft((request, "echo"))
        self.env.schedule_timer(cycle + self.timeout, self, request.abs_seq, len(request.sends))

    def timer(self, cycle, abs_seq, send_number):
        request = self.outstanding.get(abs_seq)
        if request is None or len(request.sends) != send_number:
            return
        if any(item[0] is request for item in self.send_queue):
            return
        self.env.stats["timeouts"] += 1
        self.send_queue.append((request, "resend"))

    # RESPONSES
    def on_response(self, cycle, seq, status, value):
        request = self._match(seq)
        if request is None:
            earlier = "; ".join(f"{r.describe()}: {r.history()}" for r in self.all
                                if r.seq == seq)
            raise TestFailure(
                f"rid {self.rid}: response seq {seq} {status_name(status)} {value:#x} "
                f"at cycle {cycle} for no request sent in the window (ack {self.ack_abs}, "
                f"next {self.next_abs}, ack sent {self.ack_sent}; earlier with this seq: "
                f"{earlier or 'none'})")
        request.responses.append((cycle, status, value))
        self.count_response(request, cycle, status)
        self.env.coverage.status(request, status)
        if status == D.ST_RETRY:
            if request.final is not None:
                # an earlier copy's RETRY may leave after the final answer of a later copy,
                # because the order of responses is free
                self.env.stats["late_retries"] += 1
                return
            request.retries.append(cycle)
            self.env.stats["retries"] += 1
            self.env.coverage.event("retry")
            if request.abs_seq in self.outstanding and not any(
                    item[0] is request for item in self.send_queue):
                self.hold_until = cycle + self.random.randint(*self.backoff)
                self.send_queue.append((request, "retry"))
            return
        previous = self.answers.get(request.abs_seq)
        if previous is not None and status == D.ST_PROT_ERR:
            return
        if previous is not None:
            if previous != (status, value) and not self.env.replay_poison_allowed(
                    previous, status):
                raise TestFailure(
                    f"{request.describe()}: response {status_name(status)} {value:#x} "
                    f"differs from the earlier {status_name(previous[0])} {previous[1]:#x}")
            self.env.stats["replays_seen"] += 1
            self.env.coverage.event("replay")
            return
        self.answers[request.abs_seq] = (status, value)
        request.final = (cycle, status, value)
        self.outstanding.pop(request.abs_seq, None)
        self.send_queue = collections.deque(
            item for item in self.send_queue if item[0] is not request)
        while self.ack_abs < self.next_abs and self.ack_abs not in self.outstanding:
            self.ack_abs += 1
        if self.late_copy and self.random.random() < self.late_copy:
            # ahead of every flit that carries the new ack, so the unit replays it
            self.send_queue.appendleft((request, "echo"))
        self.idle_since = cycle
        self.env.on_final(request, cycle)

    def same_sequence(self, request):
        return [request]

    def count_response(self, request, cycle, status):
        """Each copy that reached the unit is answered at most once, so the responses up to
        this one cannot outnumber the clean copies that arrived before it."""
        group = self.same_sequence(request)
        copies = sum(1 for r in group for _, arrived in r.deliveries if arrived < cycle)
        answers = sum(len(r.responses) for r in group)
        if answers > copies:
            raise TestFailure(
                f"rid {self.rid} seq {request.seq}: {status_name(status)} at cycle {cycle} "
                f"({get_sim_time('ns'):.0f} ns) is response {answers} to {copies} copies "
                f"that reached the unit, so no send asked for it ({request.history()})")

    def _match(self, seq):
        # Half the sequence space back, because the replay of a late copy has no bound of
        # its own and can leave after the ack has moved on by more than two windows. Half
        # the space keeps the match unique, and count_response still catches a response
        # that no copy asked for.
        for abs_seq in range(max(0, self.ack_abs - SEQ_MOD // 2), self.next_abs):
            if abs_seq % SEQ_MOD == seq:
                request = self._request(abs_seq)
                if request is not None:
                    return request
        return None

    def _request(self, abs_seq):
        request = self.outstanding.get(abs_seq)
        if request is not None:
            return request
        for request in reversed(self.all):
            if request.abs_seq == abs_seq:
                return request
        return None


class RawRequester(Requester):
    """Sends flits exactly as the test gives them, with no window or timer of its own."""

    def __init__(self, env, rid, seed):
        super().__init__(env, rid, seed, timeout=10 ** 9)

    def send(self, seq, ack, opc, size=D.SIZE_64, addr=0, opnd=0, expect_error=False):
        request = Request(self.rid, seq, opc, size, addr, opnd, ack)
        request.expect_error = expect_error
        self.all.append(request)
        self.outstanding[len(self.all)] = request
        self.send_queue.append((request, "new"))
        return request

    def resend(self, request):
        self.send_queue.append((request, "resend"))

    def send_ack(self, ack):
        self.send_queue.append((REQ.pack(rid=self.rid, ack=ack % SEQ_MOD, opc=D.OP_ACK), "ack"))

    def same_sequence(self, request):
        # A raw test may reuse a sequence for a new flit, and a response is matched to the
        # latest one, so responses are counted against every flit of the sequence.
        return [r for r in self.all if r.seq == request.seq]

    def busy(self):
        return bool(self.send_queue) or any(
            r.final is None and not r.expect_error for r in self.outstanding.values())

    def next_flit(self, cycle):
        return self.send_queue[0] if self.send_queue else None

    def timer(self, cycle, abs_seq, send_number):
        pass

    def on_response(self, cycle, seq, status, value):
        for request in reversed(self.all):
            if request.seq == seq and request.deliveries:
                break
        else:
            raise TestFailure(f"rid {self.rid}: response seq {seq} for no request sent")
        request.responses.append((cycle, status, value))
        self.count_response(request, cycle, status)
        self.env.coverage.status(request, status)
        if request.final is not None:
            poison_allowed = (value == spec.POISONED_VALUE
                              and self.env.replay_poison_allowed(request.final[1:], status))
            if (status, value) != request.final[1:] and not poison_allowed:
                raise TestFailure(f"{request.describe()}: response {status_name(status)} "
                                  f"{value:#x} differs from the earlier "
                                  f"{status_name(request.final[1])} {request.final[2]:#x}")
            return
        if status == D.ST_RETRY:
            request.retries.append(cycle)
            return
        request.final = (cycle, status, value)
        self.env.on_final(request, cycle)
