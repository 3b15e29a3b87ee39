import os
import random

import cocotb
from cocotb.triggers import Timer

TERMS = int(os.environ["FW_BOOTH_TERMS"])
A_W = int(os.environ["FW_BOOTH_A_W"])
B_W = int(os.environ["FW_BOOTH_B_W"])
OUT_W = int(os.environ["FW_BOOTH_OUT_W"])
SUBTRACT = int(os.environ["FW_BOOTH_SUBTRACT"])
OFFSET = int(os.environ["FW_BOOTH_OFFSET"])
SWEEP_LIMIT = 1 << 16


def corners(width):
    """zero, one, all ones, the extremes and alternating bits, as signed values"""
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    alternate = int("10" * width, 2) & ((1 << width) - 1)
    values = {0, 1, -1, low, high, low + 1, high - 1, to_signed(alternate, width),
              to_signed(alternate >> 1, width)}
    if width > 2:
        values |= {2, -2}
    return sorted(values)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def expected(a, b):
    exact = OFFSET
    for t in range(TERMS):
        product = a[t] * b[t]
        exact += -product if (SUBTRACT >> t) & 1 else product
    return exact % (1 << OUT_W)


def pack(values, width):
    word = 0
    for t, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (t * width)
    return word


async def apply(dut, a, b):
    """Drives one set of operands and returns the two output rows added modulo 2^OUT_W."""
    dut.i_a.value = pack(a, A_W)
    dut.i_b.value = pack(b, B_W)
    await Timer(1, unit="ns")
    return (dut.o_sum.value.to_unsigned() + dut.o_carry.value.to_unsigned()) % (1 << OUT_W)


async def check_all(dut, cases):
    mismatches = []
    for a, b in cases:
        seen = await apply(dut, a, b)
        want = expected(a, b)
        if seen != want:
            mismatches.append(f"a={a} b={b}: expected {want:#x}, seen {seen:#x}")
    assert cases, "no operands were applied"
    assert not mismatches, (f"{len(mismatches)} of {len(cases)} results wrong, first: "
                            f"{mismatches[0]}")
    dut._log.info(f"{len(cases)} operand sets checked")


def random_operand(rng, width):
    return rng.randrange(-(1 << (width - 1)), 1 << (width - 1))


@cocotb.test()
async def test_corner_operands(dut):
    """every pair of corner values in each product, alone and in every product at once"""
    rng = random.Random(1)
    a_corners, b_corners = corners(A_W), corners(B_W)
    cases = []
    for a in a_corners:
        for b in b_corners:
            cases.append(([a] * TERMS, [b] * TERMS))
            if TERMS == 1:
                continue
            for t in range(TERMS):
                only_a = [0] * TERMS
                only_b = [0] * TERMS
                only_a[t], only_b[t] = a, b
                cases.append((only_a, only_b))
    for _ in range(2000):
        cases.append(([rng.choice(a_corners) for _ in range(TERMS)],
                      [rng.choice(b_corners) for _ in range(TERMS)]))
    await check_all(dut, cases)


@cocotb.test()
async def test_random_operands(dut):
    """uniform operands over the whole range, some products mixed with corner values"""
    rng = random.Random(2)
    a_corners, b_corners = corners(A_W), corners(B_W)
    cases = []
    for index in range(4000):
        a = [random_operand(rng, A_W) for _ in range(TERMS)]
        b = [random_operand(rng, B_W) for _ in range(TERMS)]
        if index % 4 == 3:
            t = rng.randrange(TERMS)
            a[t] = rng.choice(a_corners)
            b[rng.randrange(TERMS)] = rng.choice(b_corners)
        cases.append((a, b))
    await check_all(dut, cases)


# only shapes small enough to sweep get this test, since a skipped test counts as failed
if (1 << (TERMS * (A_W + B_W))) <= SWEEP_LIMIT:

    @cocotb.test()
    async def test_every_operand(dut):
        """every operand combination"""
        cases = []
        for word in range(1 << (TERMS * (A_W + B_W))):
            a = [to_signed(word >> (t * A_W), A_W) for t in range(TERMS)]
            b_word = word >> (TERMS * A_W)
            b = [to_signed(b_word >> (t * B_W), B_W) for t in range(TERMS)]
            cases.append((a, b))
        await check_all(dut, cases)
