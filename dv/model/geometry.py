"""Crystal coordinates and LOR positions of the specification's geometry rules.

Positions are twice the coordinate. The total-body variant shifts the LOR midpoint along the LOR
by the TOF offset with the fixed integer reciprocal square root rule; every step is an integer
operation, so the results are bit-exact.
"""

from dataclasses import dataclass
from math import isqrt

from model.fixed import clamp, wrap

SEED_ENTRIES = 48
NEWTON_STEPS = 2
COSINE_ONE = 1 << 20
THREE = 3 << 20
SHIFT_ROUND = 1 << 22
SHIFT_BITS = 23
POS_Z_MAX = (1 << 17) - 1
POS_XY_MIN = -(1 << 17)
POS_XY_MAX = (1 << 17) - 1


SEED = [isqrt((1 << 45) // (2 * i + 33)) for i in range(SEED_ENTRIES)]


# table words

def transaxial_word(x, y):
    return (x & 0xFFFF) | ((y & 0xFFFF) << 16)


def transaxial_entry(word):
    return wrap(word, 16), wrap(word >> 16, 16)


@dataclass
class Steps:
    """Intermediate values of one LOR, for error messages."""

    s: int = 0
    e: int = 0
    m: int = 0
    seed: int = 0
    y2: int = 0
    cosines: tuple = (0, 0, 0)
    shifts: tuple = (0, 0, 0)


# reciprocal square root

def normalize(s):
    """Exponent e with 4^e <= s < 4^(e+1), and the mantissa m in [2^22, 2^24)."""
    e = (s.bit_length() - 1) // 2
    return e, (s << (32 - 2 * e)) >> 10


def newton(y, m):
    t1 = (y * y) >> 20
    t2 = (t1 * m) >> 22
    return (y * (THREE - t2)) >> 21


def reciprocal_sqrt(s):
    """(y2, e, m) with y2 close to 2^20 / sqrt(m / 2^22), so that 1/L is y2 / 2^(20 + e)."""
    e, m = normalize(s)
    y = SEED[(m >> 18) - 16]
    for _ in range(NEWTON_STEPS):
        y = newton(y, m)
    return y, e, m


def reciprocal_length(s):
    y2, e, _ = reciprocal_sqrt(s)
    return y2, e


def cosines(deltas, s):
    if s == 0:
        return (0, 0, 0)
    y2, e, _ = reciprocal_sqrt(s)
    return tuple(clamp((d * y2) >> e, -COSINE_ONE, COSINE_ONE) for d in deltas)


# positions

def lor_positions(z_a, z_b, xy_a=(0, 0), xy_b=(0, 0), tof=0, bin_width=0, total_body=True,
                  steps=None):
    """(pos_x, pos_y, pos_z) of one event from its crystals' table entries."""
    if not total_body:
        return 0, 0, z_a + z_b
    x_a, y_a = xy_a
    x_b, y_b = xy_b
    deltas = (x_b - x_a, y_b - y_a, z_b - z_a)
    s = sum(d * d for d in deltas)
    direction = cosines(deltas, s)
    offset = tof * bin_width
    shifts = tuple((offset * c + SHIFT_ROUND) >> SHIFT_BITS for c in direction)
    if steps is not None:
        steps.s = s
        if s:
            steps.y2, steps.e, steps.m = reciprocal_sqrt(s)
            steps.seed = SEED[(steps.m >> 18) - 16]
        steps.cosines = direction
        steps.shifts = shifts
    return (clamp(x_a + x_b + shifts[0], POS_XY_MIN, POS_XY_MAX),
            clamp(y_a + y_b + shifts[1], POS_XY_MIN, POS_XY_MAX),
            clamp(z_a + z_b + shifts[2], 0, POS_Z_MAX))


def positions(event, cfg, total_body):
    """Positions of a decoded event under a frame configuration (ring_z, xtal_xy, tof_width)."""
    table = cfg.xtal_xy
    xy_a = table[event.xtal_a] if table else (0, 0)
    xy_b = table[event.xtal_b] if table else (0, 0)
    return lor_positions(cfg.ring_z[event.ring_a], cfg.ring_z[event.ring_b], xy_a, xy_b,
                         event.tof, cfg.tof_width, total_body)
