from .defs import D

# OPERANDS (Requests, Operands, alignment and values)
OPND_B_LSB = 64
OPND_B128_LSB = 128
SIZE_BYTES = {D.SIZE_32: 4, D.SIZE_64: 8, D.SIZE_128: 16}
OP_SIZES = {
    D.OP_CAS128: {D.SIZE_128},
    D.OP_BAR_ARRIVE: {D.SIZE_32},
    D.OP_BAR_QUERY: {D.SIZE_32},
}
POISONED_VALUE = 0

# CREDIT RECOVERY
SYNC_COUNT_MOD = 1 << D.CNT_W
SYNC_IDLE_RESET = 0x40

# INITIAL CREDITS HELD BY THE UNIT FOR ITS OUTPUTS (rfa_top defaults)
RSP_CREDITS = D.RSP_CREDITS
EVT_CREDITS = D.EVT_CREDITS
HREQ_CREDITS = D.HREQ_CREDITS
SNPRSP_CREDITS = D.SNPRSP_CREDITS

# TARGETS OF THE REQUIREMENTS
HIT_LATENCY_TARGET = 14
CONTENDED_ADD_TARGET = 0.9
DISTINCT_MISS_TARGET = 0.12
MISS_HOME_LATENCY = 120


BOUND_OWNERSHIPS = 16            # ceil(N / H), every way of the set usable
BOUND_OWNERSHIPS_QUARANTINE = D.NUM_TRK
BOUND_LINE_WORK = 64             # line work of the benches, stricter than E
BOUND_RESEND = 16
BOUND_READOUT_TURN = 47          # T
BOUND_SNOOP_READOUT_WAIT = 9 * BOUND_READOUT_TURN   # V of a snoop slot


def output_wait(mesh_credit_delay, credits=RSP_CREDITS):
    """O (Response bound): from the write of a response into the completion queue to its
    flit on m_rsp."""
    entries = 2 * D.NUM_TRK
    shortfall = max(0, mesh_credit_delay + 2 - credits)
    return entries + 13 + -(-(entries + 8) // credits) * shortfall


def response_bound(home_latency, mesh_credit_delay, credit_grant_delay=None,
                   quarantined=False, line_work=BOUND_LINE_WORK):
    """B = K * (2A + 2E) + O + 14 (Response bound), where the acquire A is L, or
    2L + D + R when every first acquire is answered RETRY, K is N when a way of the
    request's set is quarantined, and E is the benches' line work unless given."""
    acquire = home_latency
    if credit_grant_delay is not None:
        acquire = 2 * home_latency + credit_grant_delay + BOUND_RESEND
    ownerships = BOUND_OWNERSHIPS_QUARANTINE if quarantined else BOUND_OWNERSHIPS
    ownership = 2 * (acquire + line_work)
    return ownerships * ownership + output_wait(mesh_credit_delay) + 14


# BARRIERS
BAR_GEN_MOD = 1 << D.GEN_W
BAR_WALK_CYCLES = 256


def barrier_fields(opnd):
    return opnd & 0xFF, (opnd >> 8) & 0xFF


def barrier_word(arrivals, generation, members, released=False):
    return arrivals | generation << 8 | members << 16 | int(released) << 24


# APB REGISTER MAP
REG = {
    "ID": 0x000,
    "BUILD": 0x004,
    "CTRL": 0x008,
    "SCRUB_INTERVAL": 0x00C,
    "IRQ_STATUS": 0x010,
    "IRQ_ENABLE": 0x014,
    "MISS_TIMEOUT": 0x018,
    "SYNC_IDLE": 0x01C,
    "CORR_COUNT": 0x020,
    "UNCORR_COUNT": 0x024,
    "REQ_PAR_DROPS": 0x028,
    "PROT_ERR_COUNT": 0x02C,
    "RETRY_COUNT": 0x030,
    "COMPLETION_COUNT": 0x034,
    "ERR_LOG": 0x040,
    "ERR_LOG_ROW": 0x044,
    "HOME_ERR_LOG": 0x048,
    "QUARANTINE_COUNT": 0x04C,
    "BAR_STAGE": 0x050,
    "BAR_STATUS": 0x054,
}
REG_RESET = {
    "ID": 0x52464101,
    "CTRL": 0,
    "SCRUB_INTERVAL": 0x0400,
    "IRQ_STATUS": 0,
    "IRQ_ENABLE": 0x0E,
    "MISS_TIMEOUT": 0x004000,
    "SYNC_IDLE": 0x0040,
    "CORR_COUNT": 0,
    "UNCORR_COUNT": 0,
    "REQ_PAR_DROPS": 0,
    "PROT_ERR_COUNT": 0,
    "RETRY_COUNT": 0,
    "COMPLETION_COUNT": 0,
    "ERR_LOG": 0,
    "ERR_LOG_ROW": 0,
    "HOME_ERR_LOG": 0,
    "QUARANTINE_COUNT": 0,
    "BAR_STAGE": 0,
}
IRQ = {"CORR": 0, "UNCORR": 1, "HOME_ERR": 2, "MISS_TIMEOUT": 3, "PROT_ERR": 4,
       "REQ_PARITY": 5}
UNMAPPED_ADDRESSES = (0x038, 0x03C, 0x058, 0x100, 0x7FC, 0xFFC)


def build_word(options):
    return (int(options.get("ENABLE_FP", 1)) | int(options.get("ENABLE_CAS128", 1)) << 1
            | int(options.get("ENABLE_SYNC", 1)) << 2)


# SIMULATION-ONLY RAM INJECTION (Microarchitecture, RAM instances)
RAM_INSTANCES = {
    "cache_data": [f"u_cache.gen_bank[{bank}].u_ram" for bank in range(D.NUM_BANK)],
    "operand": ["u_tracker.u_opnd.u_opnd_ram"],
    "pool": ["u_dedupe.u_pool_ram0", "u_dedupe.u_pool_ram1"],
    "writeback": ["u_coh.u_wb_ram"],
    "barrier": ["gen_sync.u_sync.u_bar_ram"],
}


def cache_row(set_index, way):
    return set_index << D.WAY_W | way
