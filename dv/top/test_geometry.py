import numpy as np
import pyuvm

from model import config
from model.frame_path import decode_event
from model.geometry import (COSINE_ONE, Steps, lor_positions, reciprocal_sqrt, transaxial_word)
from model.trace import MASK48
from phantom import event_word, pack_beats, time_tag_word
from test_frame import gate_ctrl
from test_trace import ENABLE_ALL, TraceTest

ZONE_SPAN = 1 << 13
MASK32 = (1 << 32) - 1
SLOTS = 128
EVENTS_PER_FRAME = 32
TOF_BINS = 256
RSQRT_TOLERANCE = 3e-6

# rings and crystals that reach the ends of the coordinate ranges
RING_Z_LOW, RING_Z_ONE, RING_Z_HIGH, RING_Z_NEXT, RING_Z_MID = 0, 1, 2, 3, 4
XTAL_LOW, XTAL_LOW_TWIN, XTAL_LOW_NEXT, XTAL_HIGH, XTAL_ORIGIN = 0, 1, 2, 3, 4
LADDER = 16


def special_rings():
    return {RING_Z_LOW: 0, RING_Z_ONE: 1, RING_Z_HIGH: 0xFFFF, RING_Z_NEXT: 0xFFFE,
            RING_Z_MID: 0x8000}


def transaxial_table(rng):
    table = [(int(x), int(y)) for x, y in rng.integers(-32768, 32768, (1024, 2))]
    table[XTAL_LOW] = table[XTAL_LOW_TWIN] = (-32768, -32768)
    table[XTAL_LOW_NEXT] = (-32767, -32768)
    table[XTAL_HIGH] = (32767, 32767)
    table[XTAL_ORIGIN] = (0, 0)
    for k in range(16):
        table[LADDER + k] = (min(1 << k, 32767), 0)
    return table


def special_pairs():
    """(ring_a, xtal_a, ring_b, xtal_b): L = 0, L = 1, the longest LOR and every exponent."""
    pairs = [
        (RING_Z_MID, XTAL_ORIGIN, RING_Z_MID, XTAL_ORIGIN),
        (RING_Z_LOW, XTAL_LOW, RING_Z_LOW, XTAL_LOW_TWIN),
        (RING_Z_LOW, XTAL_LOW, RING_Z_LOW, XTAL_LOW_NEXT),
        (RING_Z_LOW, XTAL_ORIGIN, RING_Z_ONE, XTAL_ORIGIN),
        (RING_Z_HIGH, XTAL_HIGH, RING_Z_NEXT, XTAL_HIGH),
        (RING_Z_LOW, XTAL_LOW, RING_Z_HIGH, XTAL_HIGH),
        (RING_Z_HIGH, XTAL_HIGH, RING_Z_LOW, XTAL_LOW),
        (RING_Z_HIGH, XTAL_LOW, RING_Z_LOW, XTAL_HIGH),
    ]
    pairs += [(RING_Z_MID, XTAL_ORIGIN, RING_Z_MID, LADDER + k) for k in range(16)]
    return pairs


def check_rsqrt_rule(rng):
    """The integer rule against floating point: y2 within 3 parts in 10^6 of 2^20 / sqrt(m /
    2^22) and never above 2^20, and the cosines of a LOR within a few LSB of d / L."""
    samples = [1, 2, 3, 4, (1 << 34) - 1, 3 * 0xFFFF ** 2]
    samples += [int(s) for s in rng.integers(1, 1 << 34, 20000)]
    samples += [1 << k for k in range(34)] + [(1 << k) - 1 for k in range(2, 35)]
    worst = 0.0
    for s in samples:
        y2, e, m = reciprocal_sqrt(s)
        exact = 2 ** 20 / np.sqrt(m / 2 ** 22)
        worst = max(worst, abs(y2 - exact) / exact)
        assert y2 <= COSINE_ONE, f"s {s}: y2 {y2} above 2^20"
        assert m >> 22 in (1, 2, 3) and 4 ** e <= s < 4 ** (e + 1), f"s {s}: e {e}, m {m}"
    assert worst < RSQRT_TOLERANCE, f"reciprocal square root off by {worst:.2e}"
    for deltas in rng.integers(-65535, 65536, (2000, 3)):
        deltas = [int(d) for d in deltas]
        steps = Steps()
        lor_positions(0, deltas[2], (0, 0), (deltas[0], deltas[1]), 1, 1, steps=steps)
        length = np.sqrt(sum(d * d for d in deltas))
        if length == 0:
            continue
        for d, c in zip(deltas, steps.cosines):
            assert abs(c - d / length * COSINE_ONE) < 8, f"cosine {c} for {deltas}"
    return worst


class GeometryTest(TraceTest):
    ready = 1.0
    delay = (0, 4)
    gaps = 0.1
    backpressure = 0.1
    max_cycles = 900_000

    async def load_geometry(self):
        bench = self.bench
        for ring, z in special_rings().items():
            self.table[ring] = z
            await bench.write(config.RING_BASE + 4 * ring, z, expect=0)
        self.xtal = transaxial_table(self.rng)
        for crystal, (x, y) in enumerate(self.xtal):
            await bench.write(config.XTAL_BASE + 4 * crystal, transaxial_word(x, y), expect=0)

    def geometry_regs(self, bin_width):
        regs = self.regs(FRAME_LEN=1, AXIAL_LO=0, AXIAL_HI=0x1FFFF, MIN_COUNT=1, BASELINE=0,
                         SECTIONS=0, ZONE_ENABLE=(1 << self.zones) - 1, POLARITY=0,
                         GATE_CTRL=gate_ctrl(4), TOF_CTRL=bin_width)
        for z in range(self.zones):
            regs[f"ZONE_LO{z}"] = z * ZONE_SPAN
            regs[f"ZONE_HI{z}"] = z * ZONE_SPAN + ZONE_SPAN - 1
        return regs

    def random_pair(self):
        rng = self.rng
        if rng.random() < 0.3:
            pairs = special_pairs()
            return pairs[int(rng.integers(len(pairs)))]
        ring_a, ring_b = (int(r) for r in rng.integers(0, self.sizes.rings, 2))
        xtal_a, xtal_b = (int(c) for c in rng.integers(0, 1024, 2))
        return ring_a, xtal_a, ring_b, xtal_b

    def event(self, pair, tof, delayed):
        ring_a, xtal_a, ring_b, xtal_b = pair
        return event_word(ring_a, xtal_a, ring_b, xtal_b, tof, delayed,
                          int(self.rng.integers(0, 16)), int(self.rng.integers(0, 512)))

    async def scan(self, bin_width, frames):
        """One scan of frames (lists of event words) with TOF_CTRL = bin_width, every record
        checked against the model."""
        bench = self.bench
        if bench.model.enabled:
            await self.quiet()
            await bench.write("CTRL", 0, expect=0)
        await self.program(self.geometry_regs(bin_width))
        await self.setup_trace(slots=SLOTS)
        first_burst = len(bench.model.trace.bursts)
        first_frame = len(bench.model.frame_path.history)
        await bench.write("CTRL", ENABLE_ALL, expect=0)
        words = [time_tag_word(0)]
        for tag, events in enumerate(frames, start=1):
            words += events + [time_tag_word(tag)]
        self.send(pack_beats(words, self.lanes, self.rng, 0.2))
        await self.quiet()
        history = bench.model.frame_path.history[first_frame:]
        bursts = bench.model.trace.bursts[first_burst:]
        assert len(history) == len(frames), f"{len(history)} of {len(frames)} frames closed"
        assert len(bursts) >= len(frames) - 2, \
            f"only {len(bursts)} records for {len(frames)} frames, positions went unseen"
        for burst in bursts:
            self.check_positions(burst, history, bin_width)
        self.records_checked += len(bursts)

    async def quiet(self):
        """Drain the stream and the write master. Record words outside the zone sums and
        centers are left to the trace tests, so only their memory contents are checked here."""
        await self.bench.drain()
        await self.memory.wait_idle()
        await self.bench.cycles(16)
        self.bench.model.trace_settle()
        self.check_published()

    def check_positions(self, burst, history, bin_width):
        """Zone sums of a written record against the model, with the events of a zone that
        differs and each event's expected positions."""
        entry = next((h for h in history if h["closed"] == burst.frame), None)
        if not self.bench.check(entry is not None, f"record of unknown frame {burst.frame}"):
            return
        zones = self.zones
        names = ("sum_w", "sum_z", "sum_x", "sum_y")
        labels = names + ("cod and cod_x", "cod_y")
        for z in range(zones):
            seen = burst.words[4 + 6 * z: 10 + 6 * z]
            wanted = [entry[name][z] & MASK48 for name in names]
            cod = 0 if entry["below"][z] else entry["cod"][z]
            wanted += [(cod & MASK32) | ((entry["cod_x"][z] & MASK32) << 32),
                       entry["cod_y"][z] & MASK32]
            if seen == wanted:
                continue
            lines = []
            for word in entry["events"]:
                event = decode_event(word)
                steps = Steps()
                pos = lor_positions(self.table[event.ring_a], self.table[event.ring_b],
                                    self.xtal[event.xtal_a], self.xtal[event.xtal_b],
                                    event.tof, bin_width, steps=steps)
                if z * ZONE_SPAN <= pos[2] < (z + 1) * ZONE_SPAN:
                    lines.append(f"rings {event.ring_a},{event.ring_b} crystals {event.xtal_a},"
                                 f"{event.xtal_b} tof {event.tof} delayed {event.delayed}: s "
                                 f"{steps.s} e {steps.e} y2 {steps.y2} shifts {steps.shifts} "
                                 f"-> (x, y, z) {pos}")
            diff = {n: (hex(a), hex(b)) for n, a, b in zip(labels, seen, wanted) if a != b}
            self.bench.error(f"BIN_WIDTH {bin_width}, frame {burst.frame} zone {z}: (seen, "
                             f"expected) {diff}; events: " + "; ".join(lines[:6]))

    def random_frames(self, count):
        """count frames of EVENTS_PER_FRAME events; the TOF bins of a scan are a permutation
        repeated, so every bin from -128 to 127 occurs."""
        bins = []
        while len(bins) < count * EVENTS_PER_FRAME:
            bins += [int(b) - 128 for b in self.rng.permutation(TOF_BINS)]
        frames = []
        for f in range(count):
            frame_bins = bins[f * EVENTS_PER_FRAME:(f + 1) * EVENTS_PER_FRAME]
            frames.append([self.event(self.random_pair(), tof, int(self.rng.random() < 0.2))
                           for tof in frame_bins])
        return frames


@pyuvm.test()
class test_tof_positions_random(GeometryTest):
    """Random crystal pairs at every TOF bin, for a small, a typical and the largest bin
    width, against the model's sums in every trace record."""

    seed = 61

    async def run(self):
        worst = check_rsqrt_rule(self.rng)
        self.log.info(f"reciprocal square root rule within {worst:.2e} of floating point")
        self.records_checked = 0
        await self.load_geometry()
        for bin_width in (16, int(self.rng.integers(100, 4000)), 0xFFFF):
            await self.scan(bin_width, self.random_frames(TOF_BINS // EVENTS_PER_FRAME * 2))
        self.log.info(f"{self.records_checked} records of {EVENTS_PER_FRAME} events checked")


@pyuvm.test()
class test_tof_extremes(GeometryTest):
    """DR-13: one event per frame on the shortest and longest LORs and on every exponent of
    the reciprocal square root, at the extreme TOF bins, so each record holds the event's
    exact positions; the largest bin width drives the shifted positions into their clamps."""

    seed = 62

    async def run(self):
        self.records_checked = 0
        await self.load_geometry()
        pairs = special_pairs()
        for bin_width in (0xFFFF, 1):
            bins = (-128, -1, 1, 127) if bin_width == 0xFFFF else (-128, 127)
            frames = [[self.event(pair, tof, 0)] for pair in pairs for tof in bins]
            clamped = 0
            for (event,) in frames:
                fields = decode_event(event)
                pos = lor_positions(self.table[fields.ring_a], self.table[fields.ring_b],
                                    self.xtal[fields.xtal_a], self.xtal[fields.xtal_b],
                                    fields.tof, bin_width)
                clamped += pos[2] in (0, (1 << 17) - 1) or abs(pos[0]) >= (1 << 17) - 1
            if bin_width == 0xFFFF:
                assert clamped >= 8, f"only {clamped} events reach a clamp"
            await self.scan(bin_width, frames)
        self.log.info(f"{self.records_checked} single-event records checked")
