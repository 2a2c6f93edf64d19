from .defs import D
from .flits import EVT, HGNT, HREQ, RSP, SNP, SNPRSP, parity_ok
from .links import TestFailure, read_int
from .model import status_name
from . import spec

RULES = {
    "beats": "no other flit between the two beats of a WRITEBACK or a snoop answer",
    "unused_fields": "unused fields zero, no reserved status, event kind or m_hreq type",
    "sync_count": "SYNC count on m_rsp and m_evt equal to the credited flits since reset",
    "snoop_credit": "no s_snp credit before the last flit of a snoop answer",
    "writeback_ack": "no acquire of a line or reuse of a WRITEBACK tag before its WB_ACK",
    "clean_inv_data": "CLEAN_INV answered with data only for a dirty line",
}


class PortRules:
    """Link-layer rules of the unit's outputs, checked in every cycle the environment
    steps. It watches the home-node inputs at the ports, so a bench that drives them
    itself is still judged against what the unit was sent."""

    def __init__(self, dut, log=None):
        self.dut = dut
        self.log = log
        self.off = {}                     # rule -> reason it is left off
        self.reset()

    def leave_off(self, rule, reason):
        if rule not in RULES:
            raise KeyError(f"no port rule {rule}")
        if not reason:
            raise ValueError(f"port rule {rule} left off without a reason")
        self.off[rule] = reason
        if self.log is not None:
            self.log.warning("port rule not checked (%s): %s", RULES[rule], reason)

    def on(self, rule):
        return rule not in self.off

    def reset(self):
        self.rsp_credited = 0
        self.evt_credited = 0
        self.rsp_log = []                 # (cycle, is SYNC)
        self.evt_log = []
        self.hreq_beat1 = None            # (tag, line) whose WRITEBACK beat 1 is due
        self.snprsp_beat1 = None          # snoop id whose second beat is due
        self.writeback_tag = {}           # tag -> line, WRITEBACK without WB_ACK
        self.snoop_type = {}              # snoop id -> type, from s_snp
        self.snoop_answers = 0
        self.snoops_dropped = 0
        self.snoop_credits = 0
        self.acquires = []                # (cycle, tag, line, credit)
        self.writebacks = []              # (cycle, tag, line, dirty)
        self.wb_acks = []                 # (cycle, tag, line)
        self.snoop_answer_log = []        # (cycle, id, data flag, dirty)
        self.flits = 0                    # every flit the unit sent, SYNC included

    def fail(self, cycle, message):
        raise TestFailure(f"cycle {cycle}: {message}")

    def check(self, cycle):
        # The inputs read here were driven in the cycle before the outputs read below,
        # so they are taken first: an acquire in the cycle after its WB_ACK is legal.
        self._hgnt_input(cycle)
        self._snp_input()
        self._rsp(cycle)
        self._evt(cycle)
        self._hreq(cycle)
        self._snprsp(cycle)
        self._snoop_credit(cycle)

    # HOME-NODE INPUTS
    def _hgnt_input(self, cycle):
        dut = self.dut
        if not read_int(dut.s_hgnt_valid):
            return
        flit = dut.s_hgnt_flit.value.to_unsigned()
        if not parity_ok(flit, dut.s_hgnt_par.value.to_unsigned(), HGNT.parity_width):
            return
        fields = HGNT.unpack(flit)
        if fields["type"] == D.HGNT_WB_ACK:
            line = self.writeback_tag.pop(fields["tag"], None)
            if line is not None:
                self.wb_acks.append((cycle, fields["tag"], line))

    def _snp_input(self):
        dut = self.dut
        if not read_int(dut.s_snp_valid):
            return
        flit = dut.s_snp_flit.value.to_unsigned()
        if not parity_ok(flit, dut.s_snp_par.value.to_unsigned(), SNP.parity_width):
            self.snoops_dropped += 1
            return
        fields = SNP.unpack(flit)
        self.snoop_type[fields["id"]] = fields["type"]

    def _snoop_credit(self, cycle):
        if not read_int(self.dut.s_snp_credit):
            return
        self.snoop_credits += 1
        allowed = self.snoop_answers + self.snoops_dropped
        if self.snoop_credits > allowed and self.on("snoop_credit"):
            self.fail(cycle, f"s_snp credit {self.snoop_credits} returned with only "
                             f"{self.snoop_answers} snoops answered and "
                             f"{self.snoops_dropped} dropped")

    # UNIT OUTPUTS
    def _rsp(self, cycle):
        if not read_int(self.dut.m_rsp_valid):
            return
        self.flits += 1
        fields = RSP.unpack(self.dut.m_rsp_flit.value.to_unsigned())
        status = fields["status"]
        if status == D.ST_SYNC:
            if (fields["rid"] or fields["value"]) and self.on("unused_fields"):
                self.fail(cycle, f"m_rsp SYNC with rid {fields['rid']} value "
                                 f"{fields['value']:#x}, both must be zero")
            if fields["seq"] != self.rsp_credited % spec.SYNC_COUNT_MOD and self.on("sync_count"):
                self.fail(cycle, f"m_rsp SYNC count {fields['seq']}, {self.rsp_credited} "
                                 f"credited flits sent since reset")
            self.rsp_log.append((cycle, True))
            return
        if self.on("unused_fields"):
            if status not in (D.ST_OK, D.ST_CMP_FAIL, D.ST_POISONED, D.ST_RETRY, D.ST_PROT_ERR):
                self.fail(cycle, f"m_rsp status {status} is never sent")
            if status in (D.ST_POISONED, D.ST_RETRY, D.ST_PROT_ERR) and fields["value"]:
                self.fail(cycle, f"m_rsp {status_name(status)} for rid {fields['rid']} seq "
                                 f"{fields['seq']} carries value {fields['value']:#x}, zero "
                                 f"expected")
        self.rsp_credited += 1
        self.rsp_log.append((cycle, False))

    def _evt(self, cycle):
        if not read_int(self.dut.m_evt_valid):
            return
        self.flits += 1
        fields = EVT.unpack(self.dut.m_evt_flit.value.to_unsigned())
        kind = fields["kind"]
        check = self.on("unused_fields")
        if kind == D.EVT_SYNC:
            if (fields["rid"] or fields["bar"]) and check:
                self.fail(cycle, f"m_evt SYNC with nonzero fields {fields}")
            if fields["gen"] != self.evt_credited % spec.SYNC_COUNT_MOD and self.on("sync_count"):
                self.fail(cycle, f"m_evt SYNC count {fields['gen']}, {self.evt_credited} "
                                 f"credited flits sent since reset")
            self.evt_log.append((cycle, True))
            return
        if check:
            if kind == D.EVT_WAKE and (fields["bar"] or fields["gen"]):
                self.fail(cycle, f"WAKE with barrier or generation set: {fields}")
            if kind == D.EVT_RELEASE and fields["rid"]:
                self.fail(cycle, f"RELEASE with rid set: {fields}")
            if kind not in (D.EVT_WAKE, D.EVT_RELEASE):
                self.fail(cycle, f"m_evt kind {kind} is reserved")
        self.evt_credited += 1
        self.evt_log.append((cycle, False))

    def _hreq(self, cycle):
        if not read_int(self.dut.m_hreq_valid):
            return
        self.flits += 1
        fields = HREQ.unpack(self.dut.m_hreq_flit.value.to_unsigned())
        kind, tag, line = fields["type"], fields["tag"], fields["line"]
        if self.hreq_beat1 is not None:
            expected = (D.HREQ_WRITEBACK, 1) + self.hreq_beat1
            if (kind, fields["beat"], tag, line) != expected and self.on("beats"):
                self.fail(cycle, f"m_hreq flit type {kind} tag {tag} line {line:#x} beat "
                                 f"{fields['beat']} between the beats of WRITEBACK tag "
                                 f"{self.hreq_beat1[0]}")
            if fields["credit"] and self.on("unused_fields"):
                self.fail(cycle, f"WRITEBACK tag {tag} beat 1 with the credit flag set")
            self.hreq_beat1 = None
            return
        if kind == D.HREQ_ACQUIRE:
            if ((fields["dirty"] or fields["beat"] or fields["data"] or fields["poison"])
                    and self.on("unused_fields")):
                self.fail(cycle, f"ACQUIRE_UNIQUE line {line:#x} with unused fields set")
            if line in self.writeback_tag.values() and self.on("writeback_ack"):
                self.fail(cycle, f"ACQUIRE_UNIQUE for line {line:#x} before the WB_ACK of "
                                 f"its WRITEBACK")
            self.acquires.append((cycle, tag, line, fields["credit"]))
        elif kind == D.HREQ_WRITEBACK:
            if fields["beat"] != 0 and self.on("beats"):
                self.fail(cycle, f"WRITEBACK tag {tag} starts with beat 1")
            if fields["credit"] and self.on("unused_fields"):
                self.fail(cycle, f"WRITEBACK tag {tag} beat 0 with the credit flag set")
            if tag in self.writeback_tag and self.on("writeback_ack"):
                self.fail(cycle, f"WRITEBACK tag {tag} sent again before its WB_ACK")
            self.writeback_tag[tag] = line
            self.writebacks.append((cycle, tag, line, fields["dirty"]))
            self.hreq_beat1 = (tag, line)
        elif self.on("unused_fields"):
            self.fail(cycle, f"m_hreq type {kind} is unused")

    def _snprsp(self, cycle):
        if not read_int(self.dut.m_snprsp_valid):
            return
        self.flits += 1
        fields = SNPRSP.unpack(self.dut.m_snprsp_flit.value.to_unsigned())
        ident = fields["id"]
        if self.snprsp_beat1 is not None:
            if ((not fields["data_flag"] or fields["beat"] != 1 or ident != self.snprsp_beat1)
                    and self.on("beats")):
                self.fail(cycle, f"m_snprsp flit id {ident} between the beats of the answer "
                                 f"to snoop {self.snprsp_beat1}")
            self.snprsp_beat1 = None
            self.snoop_answers += 1
            return
        if not fields["data_flag"]:
            if ((fields["beat"] or fields["dirty"] or fields["data"] or fields["poison"])
                    and self.on("unused_fields")):
                self.fail(cycle, f"INV without data for snoop {ident} with unused fields set")
            self.snoop_answers += 1
            self.snoop_answer_log.append((cycle, ident, 0, 0))
            return
        if fields["beat"] != 0 and self.on("beats"):
            self.fail(cycle, f"snoop answer {ident} starts with beat 1")
        if (self.snoop_type.get(ident) == D.SNP_CLEAN_INV and not fields["dirty"]
                and self.on("clean_inv_data")):
            self.fail(cycle, f"CLEAN_INV {ident} answered with data of a clean line")
        self.snprsp_beat1 = ident
        self.snoop_answer_log.append((cycle, ident, 1, fields["dirty"]))
