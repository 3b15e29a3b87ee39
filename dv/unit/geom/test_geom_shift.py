import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

LATENCY = 28
ROUNDS = 4000


# reference rule, written from the total-body position rules of the specification

def isqrt(values):
    values = np.asarray(values, dtype=np.int64)
    roots = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    roots = np.where(roots * roots > values, roots - 1, roots)
    roots = np.where((roots + 1) * (roots + 1) <= values, roots + 1, roots)
    return roots


SEED = isqrt((1 << 45) // (2 * np.arange(48, dtype=np.int64) + 33))


def floor_shift(values, amounts):
    """floor(values / 2^amounts) for signed values and per-element amounts"""
    return np.right_shift(values, amounts)


def positions(za, zb, xa, ya, xb, yb, tof, width):
    za, zb, xa, ya, xb, yb, tof = (np.asarray(v, dtype=np.int64)
                                   for v in (za, zb, xa, ya, xb, yb, tof))
    dx, dy, dz = xb - xa, yb - ya, zb - za
    s = dx * dx + dy * dy + dz * dz
    nonzero = s > 0
    safe = np.where(nonzero, s, 1)
    e = np.zeros_like(safe)
    for bit in range(34):
        e = np.where((safe >> bit) > 0, bit // 2, e)
    up = 22 - 2 * e
    m = np.where(up >= 0, safe << np.maximum(up, 0), safe >> np.maximum(-up, 0))
    index = (m >> 18) - 16
    y = SEED[index]
    for _ in range(2):
        t1 = (y * y) >> 20
        t2 = (t1 * m) >> 22
        t3 = 3 * (1 << 20) - t2
        assert np.all(t3 > 0)
        y = (y * t3) >> 21
    assert np.all(y <= 1 << 20)
    cosines = []
    for d in (dx, dy, dz):
        c = np.clip(floor_shift(d * y, e), -(1 << 20), 1 << 20)
        cosines.append(np.where(nonzero, c, 0))
    offset = tof * np.int64(width)
    shifts = [(offset * c + (1 << 22)) >> 23 for c in cosines]
    pos_x = np.clip(xa + xb + shifts[0], -(1 << 17), (1 << 17) - 1)
    pos_y = np.clip(ya + yb + shifts[1], -(1 << 17), (1 << 17) - 1)
    pos_z = np.clip(za + zb + shifts[2], 0, (1 << 17) - 1)
    return pos_z, pos_x, pos_y


# stimulus

def random_events(rng, count):
    za = rng.integers(0, 1 << 16, count)
    zb = rng.integers(0, 1 << 16, count)
    xa, ya, xb, yb = (rng.integers(-(1 << 15), 1 << 15, count) for _ in range(4))
    tof = rng.integers(-128, 128, count)
    width = rng.integers(0, 1 << 16, count)
    return [za, zb, xa, ya, xb, yb, tof, width]


def scanner_events(rng, count):
    """crystals on a ring of radius 4000 and an axial extent of 20,000 units"""
    angle_a = rng.uniform(0, 2 * np.pi, count)
    angle_b = angle_a + np.pi + rng.uniform(-1.2, 1.2, count)
    xa, ya = np.round(4000 * np.cos(angle_a)), np.round(4000 * np.sin(angle_a))
    xb, yb = np.round(4000 * np.cos(angle_b)), np.round(4000 * np.sin(angle_b))
    za = rng.integers(20000, 40000, count)
    zb = rng.integers(20000, 40000, count)
    tof = rng.integers(-128, 128, count)
    width = rng.choice([0, 1, 16, 240, 1000, 4095], count)
    return [za, zb, xa.astype(np.int64), ya.astype(np.int64), xb.astype(np.int64),
            yb.astype(np.int64), tof, width]


def extreme_events():
    low, high = -(1 << 15), (1 << 15) - 1
    zmax = (1 << 16) - 1
    rows = []
    for tof in (-128, -127, -1, 0, 1, 127):
        for width in (0, 1, 0x8000, 0xFFFF):
            rows += [
                (0, 0, 0, 0, 0, 0, tof, width),                      # L = 0 at the origin
                (zmax, zmax, high, high, high, high, tof, width),    # L = 0 at the far corner
                (0, zmax, low, low, high, high, tof, width),         # longest LOR
                (zmax, 0, high, high, low, low, tof, width),
                (0, 1, 0, 0, 0, 0, tof, width),                      # L = 1, axial
                (5, 5, 0, 0, 1, 0, tof, width),                      # L = 1, transaxial
                (7, 7, 3, 4, 3, 3, tof, width),                      # L = 1, negative y
                (0, zmax, 0, 0, 0, 0, tof, width),                   # one axis only
                (100, 100, low, 0, high, 0, tof, width),
                (100, 100, 0, high, 0, low, tof, width),
                (0, 0, low, low, low + 1, low + 1, tof, width),      # range edges
                (zmax, zmax, high, high, high - 1, high - 2, tof, width),
                (3, 3, 0, 0, 2, 1, tof, width),                      # s = 5
                (0, 3, 0, 0, 4, 0, tof, width),                      # s = 25, exact length
            ]
    for value in (1, 2, 3, 4, 15, 16, 17, 255, 256, 65535):
        rows.append((0, 0, 0, 0, value, 0, 100, 0xFFFF))
        rows.append((0, value, 0, 0, 0, 0, -100, 0xFFFF))
    return [np.array(column, dtype=np.int64) for column in zip(*rows)]


def to_unsigned(values, width):
    return [int(v) & ((1 << width) - 1) for v in values]


def from_unsigned(value, width):
    return value - (1 << width) if value >> (width - 1) else value


async def run_stream(dut, columns):
    za, zb, xa, ya, xb, yb, tof, width = columns
    count = len(za)
    pos_z, pos_x, pos_y = positions(za, zb, xa, ya, xb, yb, tof, width)
    inputs = dict(
        i_sum_z=to_unsigned(za + zb, 17),
        i_sum_x=to_unsigned(xa + xb, 18),
        i_sum_y=to_unsigned(ya + yb, 18),
        i_diff_z=to_unsigned(zb - za, 17),
        i_diff_x=to_unsigned(xb - xa, 17),
        i_diff_y=to_unsigned(yb - ya, 17),
        i_offset=to_unsigned(tof * width, 24),
    )
    mismatches = []
    for cycle in range(count + LATENCY):
        await FallingEdge(dut.i_clk)
        if cycle < count:
            for name, values in inputs.items():
                getattr(dut, name).value = values[cycle]
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        index = cycle - LATENCY + 1
        if 0 <= index < count:
            got = (int(dut.o_pos_z.value), from_unsigned(int(dut.o_pos_x.value), 18),
                   from_unsigned(int(dut.o_pos_y.value), 18))
            want = (int(pos_z[index]), int(pos_x[index]), int(pos_y[index]))
            if got != want:
                mismatches.append(
                    f"A=({xa[index]},{ya[index]},{za[index]}) B=({xb[index]},{yb[index]},"
                    f"{zb[index]}) tof={tof[index]} width={width[index]}: expected (z,x,y) "
                    f"{want}, seen {got}")
    return mismatches


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
    await RisingEdge(dut.i_clk)


def report(mismatches, count):
    assert not mismatches, f"{len(mismatches)} of {count} positions wrong, first: {mismatches[0]}"


@cocotb.test()
async def test_extremes(dut):
    """L = 0, the longest LOR, L = 1, single-axis LORs, every TOF extreme, range clamps"""
    await start(dut)
    columns = extreme_events()
    report(await run_stream(dut, columns), len(columns[0]))


@cocotb.test()
async def test_every_tof_bin(dut):
    """every TOF bin on scanner-like crystal pairs, back to back"""
    await start(dut)
    rng = np.random.default_rng(11)
    columns = scanner_events(rng, 256 * 4)
    columns[6] = np.tile(np.arange(-128, 128, dtype=np.int64), 4)
    report(await run_stream(dut, columns), len(columns[0]))


@cocotb.test()
async def test_random_pairs(dut):
    """random crystal coordinates over the whole range and random bin widths"""
    await start(dut)
    rng = np.random.default_rng(12)
    columns = random_events(rng, ROUNDS)
    report(await run_stream(dut, columns), ROUNDS)


@cocotb.test()
async def test_short_lors(dut):
    """short LORs over every exponent of the squared length"""
    await start(dut)
    rng = np.random.default_rng(13)
    count = 2000
    spread = 1 << rng.integers(0, 16, count)
    za = rng.integers(0, 1 << 15, count)
    xa = rng.integers(-(1 << 14), 1 << 14, count)
    ya = rng.integers(-(1 << 14), 1 << 14, count)
    zb = np.clip(za + rng.integers(-1, 2, count) * rng.integers(0, spread + 1), 0, (1 << 16) - 1)
    xb = np.clip(xa + rng.integers(-1, 2, count) * rng.integers(0, spread + 1), -(1 << 15),
                 (1 << 15) - 1)
    yb = np.clip(ya + rng.integers(-1, 2, count) * rng.integers(0, spread + 1), -(1 << 15),
                 (1 << 15) - 1)
    tof = rng.integers(-128, 128, count)
    width = rng.integers(0, 1 << 16, count)
    report(await run_stream(dut, [za, zb, xa, ya, xb, yb, tof, width]), count)
