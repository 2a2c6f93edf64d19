import os

from cocotb_coverage.coverage import CoverPoint, coverage_db

from .defs import D
from .model import op_name, status_name, INTEGER_OPS

HIT_MISS = ("hit", "miss")
OP_BINS = [(op_name(op), size, where) for op in INTEGER_OPS + [D.OP_FADD]
           for size in ("32", "64") for where in HIT_MISS]
OP_BINS += [("CAS128", "128", where) for where in HIT_MISS]
OP_BINS += [("CAS_FAIL", size, where) for size in ("32", "64") for where in HIT_MISS]
STATUS_BINS = ["OK", "CMP_FAIL", "POISONED", "RETRY", "PROT_ERR"]
FLOW_BINS = ["merge", "replay", "retry", "home_retry", "resend", "sync_req", "sync_rsp",
             "sync_evt", "wake", "release", "late_writeback", "wb_ack_withheld"]
SNOOP_BINS = [(kind, state) for kind in ("CLEAN_INV", "INV_RET_DIRTY")
              for state in ("queued_work", "fill_in_flight", "writeback", "idle")]
SNOOP_RESULT_BINS = [(kind, data) for kind in ("CLEAN_INV", "INV_RET_DIRTY")
                     for data in ("data", "no_data")]
CORNER_BINS = ["snoop_between_read_and_write", "retransmit_before_complete",
               "cas_poisoned_word_clean_neighbours", "dbe_line_with_20_queued",
               "barrier_generation_wrap_late_arrival"]
SIZE_NAMES = {D.SIZE_32: "32", D.SIZE_64: "64", D.SIZE_128: "128"}
SNOOP_NAMES = {D.SNP_CLEAN_INV: "CLEAN_INV", D.SNP_INV_RET_DIRTY: "INV_RET_DIRTY"}


@CoverPoint("rfa.op_size_hit", xf=lambda key: key, bins=OP_BINS)
def _sample_op(key):
    pass


@CoverPoint("rfa.status", xf=lambda key: key, bins=STATUS_BINS)
def _sample_status(key):
    pass


@CoverPoint("rfa.flow", xf=lambda key: key, bins=FLOW_BINS)
def _sample_flow(key):
    pass


@CoverPoint("rfa.snoop_crossing", xf=lambda key: key, bins=SNOOP_BINS)
def _sample_snoop(key):
    pass


@CoverPoint("rfa.snoop_result", xf=lambda key: key, bins=SNOOP_RESULT_BINS)
def _sample_snoop_result(key):
    pass


@CoverPoint("rfa.corner", xf=lambda key: key, bins=CORNER_BINS)
def _sample_corner(key):
    pass


class Coverage:
    def __init__(self):
        self.corners = set()

    def executed(self, request, status, hit):
        name = op_name(request.opc)
        if request.opc in (D.OP_CAS,) and status == D.ST_CMP_FAIL:
            name = "CAS_FAIL"
        _sample_op((name, SIZE_NAMES.get(request.size, "?"), "hit" if hit else "miss"))

    def status(self, request, status):
        _sample_status(status_name(status))

    def event(self, name):
        _sample_flow(name)

    def snoop_crossed_writeback(self, kind):
        _sample_snoop((SNOOP_NAMES[kind], "writeback"))

    def snoop_sent(self, env, line, kind):
        if env.home.grant_queued(line):
            state = "fill_in_flight"
        elif line in env.lines_with_queued_work():
            state = "queued_work"
            if env.accepted_unanswered(line):
                self.corner("snoop_between_read_and_write")
        else:
            state = "idle"
        _sample_snoop((SNOOP_NAMES[kind], state))

    def snoop_done(self, kind, data_flag):
        _sample_snoop_result((SNOOP_NAMES[kind], "data" if data_flag else "no_data"))

    def corner(self, name):
        self.corners.add(name)
        _sample_corner(name)


def report(log, bench):
    """Write the coverage of this bench to the build folder and log one line."""
    folder = os.environ.get("RFA_COVERAGE_DIR", os.getcwd())
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, f"coverage_{bench}.xml")
    coverage_db.export_to_xml(filename=path)
    parts = []
    for name in ("op_size_hit", "status", "flow", "snoop_crossing", "snoop_result", "corner"):
        item = coverage_db[f"rfa.{name}"]
        parts.append(f"{name} {item.coverage}/{item.size}")
    log.info("COVERAGE %s: %s (%s)", bench, ", ".join(parts), path)
    return path
