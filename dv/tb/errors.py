from .defs import D
from .flits import HGNT, SNP
from .links import TestFailure
from . import spec

# HOME_ERR_LOG FIELDS (Registers)
HOME_CHANNEL = {"s_hgnt": 0, "s_snp": 1}
HOME_KIND = {"parity": 0, "unexpected": 1}

# ERR_LOG RAM FIELD (Registers)
LOG_RAM = {"cache_data": 0, "operand": 1, "pool0": 2, "pool1": 3, "writeback": 4, "barrier": 5}

# SECDED WORD WIDTHS, DATA THEN CHECK BITS
CODE_WIDTHS = {
    "cache_data": (D.ROW_DATA_W, D.ROW_CHECK_W),
    "operand": (D.OPND_W, D.OPND_CHECK_W),
    "pool": (D.POOL_DATA_W, D.POOL_CHECK_W),
    "writeback": (D.WB_DATA_W, D.WB_CHECK_W),
    "barrier": (D.BAR_DATA_W, D.BAR_CHECK_W),
}

COUNTERS = ("CORR_COUNT", "UNCORR_COUNT", "REQ_PAR_DROPS", "PROT_ERR_COUNT", "RETRY_COUNT",
            "COMPLETION_COUNT")


def home_log(channel, kind, message_type, beat, ident):
    return (1 | HOME_CHANNEL[channel] << 1 | HOME_KIND[kind] << 2 | message_type << 4
            | beat << 6 | ident << 8)


def err_log(ram, uncorrectable, syndrome):
    return 1 | int(uncorrectable) << 1 | LOG_RAM[ram] << 4 | syndrome << 16


def check_flip(ram, bits):
    """Mask and expected syndrome for a single flip of the overall parity bit (the top
    check bit) or a double flip of two Hamming check bits below it. SYNDROME is then
    the top bit alone, or the two flipped bits. The bench top_spec covers data bits."""
    data_width, check_width = CODE_WIDTHS[ram]
    top = check_width - 1
    if len(bits) == 1 and bits[0] != top:
        raise ValueError("a single flip must be in the top check bit")
    if len(bits) == 2 and top in bits:
        raise ValueError("a double flip must stay below the top check bit")
    mask = 0
    syndrome = 0
    for bit in bits:
        mask |= 1 << (data_width + bit)
        syndrome |= 1 << bit
    return mask, syndrome


def single_flip(ram):
    return check_flip(ram, [CODE_WIDTHS[ram][1] - 1])


def double_flip(ram):
    return check_flip(ram, [0, 1])


class ParityFault:
    """Inverts parity bits of the next flit that matches, once. It stands in for the
    fault model of an InLink, so the flit fields arrive exactly as sent."""

    def __init__(self, mask, match=None):
        self.mask = mask
        self.match = match
        self.hit = None

    def apply(self, flit, par, width, parity_width, is_sync=False):
        if self.mask and (self.match is None or self.match(flit)):
            self.hit = flit
            par ^= self.mask
            self.mask = 0
        return flit, par


def hgnt_flit(message_type, tag, beat=0, data=0, poison=0):
    return HGNT.pack(type=message_type, tag=tag, beat=beat, data=data, poison=poison)


def snoop_flit(kind, ident, line):
    return SNP.pack(type=kind, id=ident, line=line)


async def read_counters(env):
    return {name: await env.read_reg(name) for name in COUNTERS}


async def clear_error_state(env):
    """Counters, both logs and every IRQ cause back to zero."""
    for name in COUNTERS:
        await env.apb_write(spec.REG[name], 0)
    await env.apb_write(spec.REG["ERR_LOG"], 1)
    await env.apb_write(spec.REG["HOME_ERR_LOG"], 1)
    await env.apb_write(spec.REG["IRQ_STATUS"], (1 << len(spec.IRQ)) - 1)


def compare(errors, what, seen, expected):
    if seen != expected:
        errors.append(f"{what}: read {seen:#x}, expected {expected:#x}")


def raise_errors(env, errors):
    if errors:
        for error in errors:
            env.log.error(error)
        raise TestFailure(f"{len(errors)} errors, first: {errors[0]}")
