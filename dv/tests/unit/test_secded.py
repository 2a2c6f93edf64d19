import itertools
import random

import cocotb
from cocotb.triggers import Timer

SIZES = [(33, 7), (65, 8), (131, 9), (256, 10), (260, 10)]

BENCH = [
    dict(name=f"secded_{data_w}_{check_w}", toplevel="rfa_secded_dec", sources=["rtl/rfa.f"],
         parameters={"DATA_W": data_w, "CHECK_W": check_w}, defines={}, sva=True, timeout_s=600)
    for data_w, check_w in SIZES
]

EXHAUSTIVE_LIMIT = 80  # codeword bits up to which every single and double flip is tried
RANDOM_WORDS = 300


class Secded:
    """Extended Hamming code built from a position table."""

    def __init__(self, data_w, check_w):
        self.data_w = data_w
        self.check_w = check_w
        self.ham_w = check_w - 1
        self.positions = []
        position = 3
        while len(self.positions) < data_w:
            if position & (position - 1):
                self.positions.append(position)
            position += 1
        self.last = data_w + self.ham_w

    def encode(self, data):
        syndrome = 0
        for index, position in enumerate(self.positions):
            if (data >> index) & 1:
                syndrome ^= position
        overall = (bin(data).count("1") + bin(syndrome).count("1")) & 1
        return syndrome | (overall << self.ham_w)

    def decode(self, data, check):
        ham_mask = (1 << self.ham_w) - 1
        syndrome = self.encode(data) & ham_mask ^ (check & ham_mask)
        parity = (bin(data).count("1") + bin(check).count("1")) & 1
        if syndrome == 0 and parity == 0:
            return data, 0, 0
        if parity:
            if syndrome > self.last:
                return data, 0, 1
            if syndrome in self.positions:
                data ^= 1 << self.positions.index(syndrome)
            return data, 1, 0
        return data, 0, 1


async def apply(dut, data, check):
    dut.data_in.value = data
    dut.check_in.value = check
    await Timer(1, unit="ns")
    return (int(dut.data_out.value), int(dut.single_err.value), int(dut.double_err.value),
            int(dut.syndrome.value))


def code_of(dut):
    return Secded(int(dut.DATA_W.value), int(dut.CHECK_W.value))


def flip(word, data_w, bits):
    for b in bits:
        word ^= 1 << b
    return word & ((1 << data_w) - 1), word >> data_w


async def check_word(dut, code, data, bit_sets):
    check = code.encode(data)
    codeword = data | (check << code.data_w)
    for bits in bit_sets:
        bad_data, bad_check = flip(codeword, code.data_w, bits)
        got = await apply(dut, bad_data, bad_check)
        want = code.decode(bad_data, bad_check)
        assert got[:3] == want, f"data {data:#x} flips {bits}: got {got[:3]}, expected {want}"
        if len(bits) == 1:
            assert got[0] == data and got[1] == 1 and got[2] == 0, f"single flip {bits} not corrected"
        if len(bits) == 2:
            assert got[1] == 0 and got[2] == 1, f"double flip {bits} not flagged"


@cocotb.test()
async def encoder_matches_reference(dut):
    code = code_of(dut)
    for data in [0, (1 << code.data_w) - 1] + [random.getrandbits(code.data_w) for _ in range(500)]:
        dut.data_in.value = data
        dut.check_in.value = 0
        await Timer(1, unit="ns")
        assert int(dut.u_enc.check.value) == code.encode(data), f"check bits of {data:#x}"


@cocotb.test()
async def clean_words_pass(dut):
    code = code_of(dut)
    for data in [0, (1 << code.data_w) - 1] + [random.getrandbits(code.data_w) for _ in range(500)]:
        got = await apply(dut, data, code.encode(data))
        assert got == (data, 0, 0, 0)


@cocotb.test()
async def all_zero_word_is_clean(dut):
    got = await apply(dut, 0, 0)
    assert got == (0, 0, 0, 0)


@cocotb.test()
async def single_and_double_flips(dut):
    code = code_of(dut)
    total = code.data_w + code.check_w
    words = [0, (1 << code.data_w) - 1] + [random.getrandbits(code.data_w) for _ in range(3)]
    if total <= EXHAUSTIVE_LIMIT:
        singles = [(b,) for b in range(total)]
        doubles = list(itertools.combinations(range(total), 2))
        for data in words:
            await check_word(dut, code, data, singles + doubles)
    else:
        for _ in range(RANDOM_WORDS):
            data = random.getrandbits(code.data_w)
            bit_sets = [(random.randrange(total),) for _ in range(4)]
            bit_sets += [tuple(random.sample(range(total), 2)) for _ in range(4)]
            await check_word(dut, code, data, bit_sets)
        await check_word(dut, code, random.getrandbits(code.data_w), [(b,) for b in range(total)])


@cocotb.test()
async def triple_flips_never_pass_clean(dut):
    code = code_of(dut)
    total = code.data_w + code.check_w
    for _ in range(300):
        data = random.getrandbits(code.data_w)
        bits = tuple(random.sample(range(total), 3))
        check = code.encode(data)
        bad_data, bad_check = flip(data | (check << code.data_w), code.data_w, bits)
        got = await apply(dut, bad_data, bad_check)
        assert got[:3] == code.decode(bad_data, bad_check)
        assert got[1] or got[2]
