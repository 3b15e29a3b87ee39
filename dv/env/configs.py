"""Scan set-ups shared by the top-level tests: ring table, zones and random frame groups."""

from model import config
from model.fw_model import OKAY
from phantom import coefficients


def linear_ring_table(rings, offset=200, pitch=32):
    return [offset + pitch * ring for ring in range(rings)]


def zone_edges(table, zones):
    """Equal zones over the span of pos_z, as (lo, hi) pairs, and the whole span."""
    low = 2 * table[0]
    high = 2 * table[-1]
    step = (high - low + 1) // zones
    edges = [(low + z * step, low + (z + 1) * step - 1) for z in range(zones)]
    edges[-1] = (edges[-1][0], high)
    return edges, (low, high)


def signed16(value):
    return value & 0xFFFF


def random_frame_group(rng, variant, table, frame_len=4, sections=0, reject=None,
                       zone_enable=None):
    """A random but sensible frame group as {register name: value}."""
    zones = variant.zones
    edges, (low, high) = zone_edges(table, zones)
    regs = {
        "FRAME_LEN": frame_len,
        "AXIAL_LO": low + rng.randrange(0, 64),
        "AXIAL_HI": high - rng.randrange(0, 64),
        "ZONE_ENABLE": zone_enable if zone_enable is not None
        else rng.randrange(1, 1 << zones),
        "MIN_COUNT": rng.randrange(0, 3),
        "BASELINE": rng.randrange(0, 7),
        "SECTIONS": sections,
        "POLARITY": rng.getrandbits(zones),
        "HYSTERESIS": rng.choice([0, 0, 20, 150]),
        "AMP_MIN": signed16(rng.choice([-0x8000, -0x8000, -1200])),
        "AMP_MAX": signed16(rng.choice([0x7FFF, 0x7FFF, 1200])),
    }
    count = rng.randrange(2, 17)
    if reject is None:
        reject = count < 16 and rng.random() < 0.5
    regs["GATE_CTRL"] = count | (int(reject) << 8) | (rng.randrange(0, 8) << 16)
    thresholds = sorted(rng.randrange(-1500, 1500) for _ in range(config.THRESHOLDS))
    for i, value in enumerate(thresholds):
        regs[f"THRESHOLD{i}"] = signed16(value)
    for z in range(config.MAX_ZONES):
        regs[f"WEIGHT{z}"] = signed16(rng.randrange(-(1 << 14), 1 << 14))
        lo, hi = edges[z] if z < zones else (0, 0)
        regs[f"ZONE_LO{z}"] = lo
        regs[f"ZONE_HI{z}"] = hi
    return regs


async def load_butterworth(bench, sections=4):
    """Low-pass Butterworth design written as the whole of rate bin 0, unused words zero."""
    words = coefficients.quantize(coefficients.design("butter_low", sections))
    for index, value in enumerate(coefficients.table_bin(words)):
        await bench.write(config.COEF_BASE + 4 * index, value & 0x3FFFF, expect=OKAY)
    return words


async def prepare(bench, regs, table=None, commit=True):
    """Load the ring table (block disabled) and padding words, write a frame group and commit
    it."""
    if table is None:
        table = linear_ring_table(bench.variant.rings)
    await bench.load_ring_table(table)
    await bench.load_padding()
    await bench.write_many(regs)
    if commit:
        await bench.commit_frame()
    return table
