import collections
import random

from .defs import D
from .flits import HGNT, SNP
from .links import TestFailure


class Home:
    def __init__(self, env, memory, seed, latency=(120, 120), retry_rate=0.0,
                 credit_delay=(20, 80), wb_ack_delay=(4, 4)):
        self.env = env
        self.memory = memory
        self.random = random.Random(seed)
        self.latency = latency
        self.retry_rate = retry_rate
        self.credit_delay = credit_delay
        self.wb_ack_delay = wb_ack_delay
        self.snoop_rate = 0.0
        self.snoop_dirty_share = 0.5
        self.snoop_every_fill = None          # (min, max) delay after a grant, or None
        self.delay_for_line = {}              # line -> extra cycles on its next acquire
        self.max_extra = 0
        self.grant_beat_gap = 0               # idle cycles between the two GRANT beats
        self.snoop_next_grant = {}            # line -> (snoop type, delay), one shot
        self.snoop_exclude = set()            # lines the snoop generator leaves alone
        self.grant_transit = {}               # line -> cycles its next GRANT spends in transit
        self.acquire_hooks = []               # called with (cycle, line) on ACQUIRE_UNIQUE
        self.writeback_hooks = []             # called with (cycle, line) on WRITEBACK beat 0
        self.grant_hooks = []                 # called with (cycle, line, flits) before a GRANT
        self.credit_burst = None              # (count, longest hold) for CREDIT_GRANT bursts
        self.credit_burst_shuffle = False     # send a burst in random order, not in due order
        self.reset()

    def reset(self):
        self.owned = set()                    # lines recorded as owned by the unit
        self.snooped_owner = {}               # line -> (answer image or None, dirty flag)
        self.reacquired = set()               # snooped_owner lines acquired since the answer
        self.requests = collections.deque()   # (ready cycle, kind, fields)
        self.out = collections.deque()        # s_hgnt flits in order
        self.timed = []                       # (cycle, kind, payload) for later sends
        self.snoops = {}                      # snoop id -> (line, type, cycle)
        self.snoop_out = collections.deque()
        self.snoop_line = {}                  # line -> snoop id
        self.next_snoop_id = 0
        self.writeback_beats = {}             # tag -> (line, beat0 fields)
        self.wb_waiting = []                  # (line, tag, snoop ids that must answer first)
        self.snprsp_beats = {}                # snoop id -> first beat
        self.retried = {}                     # tag -> line awaiting a credited resend
        self.last_ready = 0
        self.grants = 0
        self.acquires = 0
        self.writebacks = 0
        self.snoop_count = 0
        self.protocol_log = []
        self.acquire_log = []                 # (cycle, line, tag)
        self.grant_log = []                   # (cycle, line)
        self.writeback_log = []               # (cycle, line, tag, beat 0 fields, beat 1 fields)
        self.snoop_log = []                   # (cycle, line, type, LineImage or None)
        self.discarded_writebacks = 0
        self.last_snoop_kind = {}
        self.withheld_wb_acks = 0
        self.gap_until = 0
        self.held_credits = []                # (due cycle, tag) kept for the next burst
        self.credit_bursts = []               # (cycle, tags) of every burst sent

    # MESSAGES FROM THE UNIT
    def on_hreq(self, cycle, fields):
        kind = fields["type"]
        if kind == D.HREQ_ACQUIRE:
            self.acquires += 1
            self.acquire_log.append((cycle, fields["line"], fields["tag"]))
            if fields["line"] in self.snooped_owner:
                self.reacquired.add(fields["line"])
            if fields["credit"]:
                if self.retried.get(fields["tag"]) != fields["line"]:
                    self.fail(f"credited ACQUIRE_UNIQUE tag {fields['tag']} line "
                              f"{fields['line']:#x} without a matching CREDIT_GRANT")
                del self.retried[fields["tag"]]
            for hook in list(self.acquire_hooks):
                hook(cycle, fields["line"])
            low, high = self.latency
            extra = self.delay_for_line.pop(fields["line"], 0)
            self.max_extra = max(self.max_extra, extra)
            ready = max(self.last_ready, cycle + self.random.randint(low, high) + extra)
            self.last_ready = ready
            self.requests.append((ready, fields))
        elif kind == D.HREQ_WRITEBACK:
            tag = fields["tag"]
            if fields["beat"] == 0:
                for hook in list(self.writeback_hooks):
                    hook(cycle, fields["line"])
                if tag in self.writeback_beats:
                    self.fail(f"WRITEBACK tag {tag} beat 0 twice")
                self.writeback_beats[tag] = fields
                return
            first = self.writeback_beats.pop(tag, None)
            if first is None or first["line"] != fields["line"]:
                self.fail(f"WRITEBACK tag {tag} beat 1 without its beat 0")
            self.writebacks += 1
            line = fields["line"]
            self.writeback_log.append((cycle, line, tag, first, fields))
            if line in self.owned:
                image = self.memory.line(line)
                if not (first["dirty"] or fields["dirty"]) and not self.clean_matches(
                        line, first, fields):
                    self.fail(f"clean WRITEBACK of line {line:#x} differs from memory")
                image.set_beat(0, first["data"], first["poison"])
                image.set_beat(1, fields["data"], fields["poison"])
                self.owned.discard(line)
            elif line in self.snooped_owner:
                self.check_late_writeback(line, tag, first, fields)
                self.discarded_writebacks += 1
                self.env.coverage.event("late_writeback")
                self.env.coverage.snoop_crossed_writeback(self.last_snoop_kind[line])
            else:
                self.fail(f"WRITEBACK for line {line:#x}, which the unit does not own")
            waiting = {sid for sid, snoop in self.snoops.items() if snoop[0] == line}
            if waiting:
                self.env.coverage.snoop_crossed_writeback(self.last_snoop_kind[line])
                self.withheld_wb_acks += 1
                self.env.coverage.event("wb_ack_withheld")
            self.wb_waiting.append((line, tag, waiting, cycle))
        else:
            self.fail(f"m_hreq type {kind} is not defined")

    def on_snprsp(self, cycle, fields):
        sid = fields["id"]
        if sid not in self.snoops:
            self.fail(f"snoop response id {sid} for no outstanding snoop")
        line, kind, sent = self.snoops[sid]
        if fields["data_flag"]:
            if fields["beat"] == 0:
                self.snprsp_beats[sid] = fields
                return
            first = self.snprsp_beats.pop(sid, None)
            if first is None:
                self.fail(f"snoop response id {sid} beat 1 without beat 0")
            returned = self.memory.line(line).copy()
            returned.set_beat(0, first["data"], first["poison"])
            returned.set_beat(1, fields["data"], fields["poison"])
            returned_dirty = bool(first["dirty"] or fields["dirty"])
            self.snoop_log.append((cycle, line, kind, returned))
            if line in self.owned:
                image = self.memory.line(line)
                if fields["dirty"] or first["dirty"]:
                    image.set_beat(0, first["data"], first["poison"])
                    image.set_beat(1, fields["data"], fields["poison"])
                else:
                    if not self.clean_matches(line, first, fields):
                        self.fail(f"snoop id {sid} line {line:#x} returned clean data that "
                                  f"differs from memory")
        else:
            returned, returned_dirty = None, False
            self.snoop_log.append((cycle, line, kind, None))
        if not fields["data_flag"] and kind == D.SNP_INV_RET_DIRTY and line in self.owned and not any(
                w[0] == line for w in self.wb_waiting):
            self.fail(f"INV_RET_DIRTY on owned line {line:#x} answered without data")
        if line in self.owned:
            self.owned.discard(line)
            self.snooped_owner[line] = (returned, returned_dirty)
            self.reacquired.discard(line)
        del self.snoops[sid]
        del self.snoop_line[line]
        self.env.coverage.snoop_done(kind, fields["data_flag"])

    def check_late_writeback(self, line, tag, first, second):
        """A WRITEBACK that follows the snoop answer of its line, with no GRANT between,
        must come from the writeback slot that answered the snoop. It then carries the
        answer's data and dirty flag, and the line cannot have been acquired since,
        because the unit waits for this WRITEBACK's WB_ACK first. A line answered from
        the cache and written back later with the same data is not caught here."""
        answer, answer_dirty = self.snooped_owner.pop(line)
        acquired = line in self.reacquired
        self.reacquired.discard(line)
        dirty = bool(first["dirty"] or second["dirty"])
        what = f"WRITEBACK tag {tag} of line {line:#x} after its snoop answer"
        if acquired:
            self.fail(f"{what}, with an ACQUIRE_UNIQUE of the line between them")
        if answer is None:
            if dirty:
                self.fail(f"{what} is dirty, but the snoop was answered without data")
            if not self.clean_matches(line, first, second):
                self.fail(f"{what} is clean and differs from memory")
            return
        if dirty != answer_dirty:
            self.fail(f"{what} has dirty flag {int(dirty)}, the answer from its writeback "
                      f"slot had {int(answer_dirty)}")
        if not self.clean_matches(line, first, second, answer):
            self.fail(f"{what} carries other data or poison than the answer from its "
                      f"writeback slot")

    def clean_matches(self, line, first, second, reference=None):
        """Data must equal the reference (memory by default), except granules poisoned
        by an injected flip."""
        image = self.memory.line(line) if reference is None else reference
        returned = image.copy()
        returned.set_beat(0, first["data"], first["poison"])
        returned.set_beat(1, second["data"], second["poison"])
        for granule in range(8):
            span = slice(8 * granule, 8 * granule + 8)
            new_poison = returned.poison >> granule & 1
            old_poison = image.poison >> granule & 1
            if new_poison and not old_poison:
                if not self.env.tolerance.final_poison_allowed(line, granule):
                    return False
            elif new_poison != old_poison or (not new_poison
                                              and returned.data[span] != image.data[span]):
                return False
        return True

    def fail(self, message):
        raise TestFailure(f"home node: {message}")

    # EACH CYCLE
    def tick(self, cycle):
        while self.requests and self.requests[0][0] <= cycle:
            ready, fields = self.requests[0]
            line = fields["line"]
            if line in self.owned:
                if line in self.snoop_line:
                    break
                self.fail(f"second ACQUIRE_UNIQUE for line {line:#x}, already granted")
            self.requests.popleft()
            tag = fields["tag"]
            if not fields["credit"] and self.retry_rate and self.random.random() < self.retry_rate:
                self.out.append((HGNT.pack(type=D.HGNT_RETRY, tag=tag), None))
                self.retried[tag] = line
                low, high = self.credit_delay
                self.timed.append((cycle + self.random.randint(low, high), "credit", tag))
                self.env.coverage.event("home_retry")
                continue
            self.grant(cycle, line, tag)
        for index in range(len(self.wb_waiting) - 1, -1, -1):
            line, tag, waiting, arrived = self.wb_waiting[index]
            waiting &= set(self.snoops)
            if not waiting and cycle >= arrived + self.random.randint(*self.wb_ack_delay):
                self.out.append((HGNT.pack(type=D.HGNT_WB_ACK, tag=tag), None))
                del self.wb_waiting[index]
        if self.timed:
            due = [item for item in self.timed if item[0] <= cycle]
            if due:
                self.timed = [item for item in self.timed if item[0] > cycle]
                for _, kind, payload in due:
                    if kind == "credit" and self.credit_burst is not None:
                        self.held_credits.append((cycle, payload))
                    elif kind == "credit":
                        self.out.append((HGNT.pack(type=D.HGNT_CREDIT, tag=payload), None))
                    elif kind == "grant":
                        self.out.extend(payload)
                    elif kind == "snoop":
                        line, snoop_type = payload
                        self.snoop(cycle, line, snoop_type)
        if self.held_credits:
            self.send_credit_burst(cycle)
        if self.snoop_rate and self.random.random() < self.snoop_rate:
            line = self.pick_snoop_line()
            if line is not None:
                dirty = self.random.random() < self.snoop_dirty_share
                self.snoop(cycle, line, D.SNP_INV_RET_DIRTY if dirty else D.SNP_CLEAN_INV)

    def send_credit_burst(self, cycle):
        """Queue the held CREDIT_GRANTs together once count of them are due or the first
        has been held for the longest hold, so they go out back to back when the unit
        returns its s_hgnt credits in time."""
        count, longest = self.credit_burst or (1, 0)
        if len(self.held_credits) < count and cycle - self.held_credits[0][0] < longest:
            return
        tags = [tag for _, tag in self.held_credits]
        if self.credit_burst_shuffle:
            self.random.shuffle(tags)
        for tag in tags:
            self.out.append((HGNT.pack(type=D.HGNT_CREDIT, tag=tag), None))
        self.credit_bursts.append((cycle, tags))
        self.held_credits = []

    def grant(self, cycle, line, tag):
        image = self.memory.line(line)
        flits = []
        for beat in range(2):
            data, poison = image.beat(beat)
            flits.append((HGNT.pack(type=D.HGNT_GRANT, tag=tag, beat=beat, data=data,
                                    poison=poison), line))
        for hook in list(self.grant_hooks):
            hook(cycle, line, flits)
        transit = self.grant_transit.pop(line, 0)
        if transit:
            self.timed.append((cycle + transit, "grant", flits))
        else:
            self.out.extend(flits)
        self.owned.add(line)
        self.snooped_owner.pop(line, None)
        self.reacquired.discard(line)
        self.grants += 1
        self.grant_log.append((cycle, line))
        if line in self.snoop_next_grant:
            kind, delay = self.snoop_next_grant.pop(line)
            self.timed.append((cycle + delay, "snoop", (line, kind)))
        elif self.snoop_every_fill is not None:
            delay = self.random.randint(*self.snoop_every_fill)
            kind = (D.SNP_INV_RET_DIRTY if self.random.random() < self.snoop_dirty_share
                    else D.SNP_CLEAN_INV)
            self.timed.append((cycle + delay, "snoop", (line, kind)))

    def extra_latency_max(self):
        return max([self.max_extra] + list(self.delay_for_line.values()))

    def grant_queued(self, line):
        return any(queued == line for _, queued in self.out) or any(
            item[1] == "grant" and item[2][0][1] == line for item in self.timed)

    # SNOOPS
    def pick_snoop_line(self):
        busy = (self.env.lines_with_queued_work() & self.owned) - self.snoop_exclude
        choices = [line for line in busy if line not in self.snoop_line]
        if not choices:
            return None
        return self.random.choice(sorted(choices))

    def snoop(self, cycle, line, kind):
        """Send a snoop if the unit owns the line and none is outstanding; else skip."""
        if line not in self.owned or line in self.snoop_line:
            return False
        sid = self.next_snoop_id
        while sid in self.snoops:
            sid = (sid + 1) % (1 << D.SNP_ID_W)
        self.next_snoop_id = (sid + 1) % (1 << D.SNP_ID_W)
        self.snoops[sid] = (line, kind, cycle)
        self.snoop_line[line] = sid
        self.last_snoop_kind[line] = kind
        self.snoop_out.append(SNP.pack(type=kind, id=sid, line=line))
        self.snoop_count += 1
        self.env.coverage.snoop_sent(self.env, line, kind)
        return True

    def quiet(self):
        return not (self.requests or self.out or self.snoops or self.snoop_out
                    or self.wb_waiting or self.writeback_beats or self.retried
                    or self.held_credits
                    or any(item[1] in ("credit", "grant") for item in self.timed))


class HomeLatency:
    """The home's answer times as the specification counts L: from the ACQUIRE_UNIQUE to
    its second GRANT beat and from the last WRITEBACK beat to its WB_ACK, less the cycles
    in which the home had a flit to send but no s_hgnt credit."""

    def __init__(self, env):
        self.env = env
        self.starved = 0                      # cycles without a credit, running total
        self.acquired = {}                    # tag -> (cycle, starved)
        self.written = {}
        self.acquire = 0
        self.wb_ack = 0
        self.credit_wait = 0                  # cycles the home held flits with no credit
        on_hreq = env.home.on_hreq
        drive = env.s_hgnt.drive

        def seen_hreq(cycle, fields):
            if fields["type"] == D.HREQ_ACQUIRE:
                self.acquired[fields["tag"]] = (cycle, self.starved)
            elif fields["beat"] == 1:
                self.written[fields["tag"]] = (cycle, self.starved)
            on_hreq(cycle, fields)

        def seen_hgnt(cycle, flit):
            if flit is None and env.home.out and not env.s_hgnt.credits:
                self.starved += 1
                self.credit_wait += 1
            if flit is not None:
                fields = HGNT.unpack(flit)
                kind, tag = fields["type"], fields["tag"]
                if kind == D.HGNT_GRANT and fields["beat"] == 1 and tag in self.acquired:
                    self.acquire = max(self.acquire, self.wait(cycle, self.acquired.pop(tag)))
                elif kind == D.HGNT_WB_ACK and tag in self.written:
                    self.wb_ack = max(self.wb_ack, self.wait(cycle, self.written.pop(tag)))
            return drive(cycle, flit)

        env.home.on_hreq = seen_hreq
        env.s_hgnt.drive = seen_hgnt

    def wait(self, cycle, start):
        sent, starved = start
        return cycle - sent - (self.starved - starved)

    def latency(self):
        return max(self.acquire, self.wb_ack)
