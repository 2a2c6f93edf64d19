import collections
import random

from .defs import D
from .flits import parity, parity_ok
from . import spec


class TestFailure(AssertionError):
    pass


class Drive:
    """An input of the DUT, written only when its value changes."""

    def __init__(self, handle, idle=0):
        self.handle = handle
        self.last = None
        self.set(idle)

    def set(self, value):
        if value != self.last:
            self.handle.value = value
            self.last = value


def read_int(handle):
    return int(handle.value)


class Faults:
    """Fabric faults applied after the sender spent its credit."""

    def __init__(self, drop_rate=0.0, flip_rate=0.0, seed=0, faults_on_sync=True):
        self.drop_rate = drop_rate
        self.flip_rate = flip_rate
        self.random = random.Random(seed)
        self.faults_on_sync = faults_on_sync
        self.dropped = 0
        self.flipped = 0

    def apply(self, flit, par, width, parity_width, is_sync=False):
        """Return None for a drop, else (flit, par) with at most one bit flipped."""
        if is_sync and not self.faults_on_sync:
            return flit, par
        if self.drop_rate and self.random.random() < self.drop_rate:
            self.dropped += 1
            return None
        if self.flip_rate and self.random.random() < self.flip_rate:
            self.flipped += 1
            bit = self.random.randrange(width + parity_width)
            if bit < width:
                flit ^= 1 << bit
            else:
                par ^= 1 << (bit - width)
        return flit, par


class InLink:
    """Testbench sender into the unit (s_req, s_hgnt, s_snp)."""

    def __init__(self, dut, prefix, layout, credits, faults=None, sync_flit=None,
                 sync_wait=64):
        self.prefix = prefix
        self.layout = layout
        self.initial_credits = credits
        self.valid = Drive(getattr(dut, prefix + "_valid"))
        self.flit = Drive(getattr(dut, prefix + "_flit"))
        self.par = Drive(getattr(dut, prefix + "_par"))
        self.credit_in = getattr(dut, prefix + "_credit")
        self.faults = faults
        self.sync_flit = sync_flit          # count -> flit, for s_req only
        self.sync_wait = sync_wait
        self.reset()

    def reset(self):
        self.credits = self.initial_credits
        self.count = 0
        self.stalled_since = None
        self.sync_sent = 0
        self.sent = 0
        self.credits_returned = 0

    def quiet(self):
        self.valid.set(0)

    def sample_credit(self):
        if read_int(self.credit_in):
            self.credits += 1
            self.stalled_since = None
            self.credits_returned += 1
            if self.credits > self.initial_credits:
                raise TestFailure(
                    f"{self.prefix}_credit returned {self.credits} credits, more than the "
                    f"{self.initial_credits} buffers the unit has")

    def drive(self, cycle, flit):
        """Send flit (an int) or nothing; return 'sent', 'dropped', 'flipped' or None."""
        if flit is None:
            self.valid.set(0)
            return None
        if self.credits == 0:
            raise TestFailure(f"{self.prefix}: send without credit")
        self.credits -= 1
        self.count = (self.count + 1) % spec.SYNC_COUNT_MOD
        self.sent += 1
        return self._put(flit, is_sync=False)

    def _put(self, flit, is_sync):
        par = parity(flit, self.layout.parity_width)
        outcome = "sent"
        if self.faults is not None:
            faulted = self.faults.apply(flit, par, self.layout.width,
                                        self.layout.parity_width, is_sync)
            if faulted is None:
                self.valid.set(0)
                return "dropped"
            if faulted != (flit, par):
                outcome = "flipped"
            flit, par = faulted
        self.valid.set(1)
        self.flit.set(flit)
        self.par.set(par)
        return outcome

    def want_sync(self, cycle, waiting):
        """True when the sender has work, is short of credits, and none came back for a
        while, so some may have been lost with dropped or corrupted flits."""
        if self.sync_flit is None or not waiting or self.credits >= self.initial_credits:
            self.stalled_since = None
            return False
        if self.stalled_since is None:
            self.stalled_since = cycle
            return False
        if cycle - self.stalled_since >= self.sync_wait:
            self.stalled_since = cycle
            return True
        return False

    def drive_sync(self):
        self.sync_sent += 1
        return self._put(self.sync_flit(self.count), is_sync=True)


class OutLink:
    """Testbench receiver of a unit output (m_rsp, m_evt, m_hreq, m_snprsp)."""

    def __init__(self, dut, prefix, layout, credits, seed, faults=None, is_sync=None,
                 sync_count=None):
        self.prefix = prefix
        self.layout = layout
        self.initial_credits = credits
        self.valid_in = getattr(dut, prefix + "_valid")
        self.flit_in = getattr(dut, prefix + "_flit")
        self.par_in = getattr(dut, prefix + "_par")
        self.credit = Drive(getattr(dut, prefix + "_credit"))
        self.faults = faults
        self.is_sync = is_sync
        self.sync_count = sync_count
        self.random = random.Random(seed)
        self.withhold_rate = 0.0
        self.max_hold = 16
        self.return_delay = None          # (fewest, most) cycles from a flit to its credit
        self.return_spacing = 1           # fewest cycles between two delayed credits
        self.return_phases = None         # (period, cycles of the period open to credits)
        self.reset()

    def reset(self):
        self.unit_credits = self.initial_credits
        self.pending_returns = 0
        self.fresh_returns = 0
        self.held = 0
        self.received_count = 0
        self.received = 0
        self.syncs = 0
        self.parity_errors = 0
        self.lost = None                  # fields of a credited flit the fabric lost this cycle
        self.now = 0                      # cycles sampled since reset
        self.returns_due = collections.deque()   # (due cycle, flit cycle) of delayed credits
        self.returning = collections.deque()     # flit cycles of delayed credits now due
        self.last_due = 0
        self.longest_return = 0
        self.credit.set(0)

    def quiet(self):
        self.credit.set(0)

    def sample(self):
        """Return the decoded fields of a good credited flit this cycle, or None."""
        self.lost = None
        self.now += 1
        if not read_int(self.valid_in):
            return None
        flit = self.flit_in.value.to_unsigned()
        par = self.par_in.value.to_unsigned()
        if not parity_ok(flit, par, self.layout.parity_width):
            raise TestFailure(f"{self.prefix}: the unit sent a flit with bad parity")
        sync = self.is_sync is not None and self.is_sync(flit)
        if not sync:
            if self.unit_credits == 0:
                raise TestFailure(f"{self.prefix}: the unit sent a flit without a credit")
            self.unit_credits -= 1
        sent = flit
        if self.faults is not None:
            faulted = self.faults.apply(flit, par, self.layout.width,
                                        self.layout.parity_width, sync)
            if faulted is None:
                self.lost = None if sync else self.layout.unpack(sent)
                return None
            flit, par = faulted
        if not parity_ok(flit, par, self.layout.parity_width):
            self.parity_errors += 1
            self.lost = None if sync else self.layout.unpack(sent)
            return None
        if sync:
            self.syncs += 1
            count = self.sync_count(flit)
            missing = (count - self.received_count) % spec.SYNC_COUNT_MOD
            if missing > self.initial_credits:
                raise TestFailure(f"{self.prefix}: SYNC count {count} is {missing} ahead of "
                                  f"the {self.received_count} flits received")
            self.received_count = count
            self.pending_returns += missing
            return "sync"
        self.received += 1
        self.received_count = (self.received_count + 1) % spec.SYNC_COUNT_MOD
        return self.layout.unpack(flit)

    def release(self, count=1):
        """The consumer freed count buffers. Their credits go back from the next cycle, or
        when return_delay is set, after a delay drawn from it and no sooner than the
        spacing and the open phases allow."""
        if self.return_delay is None:
            self.fresh_returns += count
            return
        for _ in range(count):
            # Credits fall due in order and at most one per cycle, so at a spacing of one a
            # credit pushed past its own draw is still back within the longest delay.
            due = max(self.last_due + self.return_spacing,
                      self.now + self.random.randint(*self.return_delay))
            if self.return_phases is not None:
                period, open_phases = self.return_phases
                while due % period not in open_phases:
                    due += 1
            self.last_due = due
            self.returns_due.append((due, self.now))

    def drive_credit(self):
        while self.returns_due and self.returns_due[0][0] <= self.now:
            self.pending_returns += 1
            self.returning.append(self.returns_due.popleft()[1])
        withhold = (self.withhold_rate and self.held < self.max_hold
                    and self.random.random() < self.withhold_rate)
        if self.pending_returns and not withhold:
            self.pending_returns -= 1
            self.unit_credits += 1
            self.held = 0
            self.credit.set(1)
            if self.returning:
                self.longest_return = max(self.longest_return,
                                          self.now - self.returning.popleft())
        else:
            if self.pending_returns:
                self.held += 1
            self.credit.set(0)
        self.pending_returns += self.fresh_returns
        self.fresh_returns = 0
