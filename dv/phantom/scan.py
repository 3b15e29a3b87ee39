from dataclasses import dataclass

import numpy as np

from phantom.breathing import BreathingTrace

TYPE_EVENT = 0
TYPE_TIME_TAG = 1
KEEP_LANE = 0xFF


@dataclass
class Source:
    """A blob of activity on the axis, in pos_z units (twice the LOR midpoint).

    motion is the displacement at a breathing value of 1 (signed, so a source can move against
    the others), drift scales the slow drift, rate is the mean count per time-tag period, and a
    delayed source stands in for randoms (prompt randoms come from a prompt source with the same
    spread). The ap_ fields place the source in pos_y (anterior-posterior) the same way, and
    are used only by a scan with a transaxial table. A negative ap_spread spreads it uniformly.
    """

    center: float
    spread: float
    motion: float = 0.0
    drift: float = 0.0
    rate: float = 1.0
    delayed: bool = False
    ap_center: float = 0.0
    ap_spread: float = 0.0
    ap_motion: float = 0.0
    ap_drift: float = 0.0


def ring_table(rings, pitch=32, module=8, gap=6, offset=200):
    """Axial ring coordinates with a gap between detector modules."""
    index = np.arange(rings)
    return [int(v) for v in offset + index * pitch + (index // module) * gap]


def zone_bounds(ring_z, zones, margin=0):
    """Equal axial zones over the scanner, as (lo, hi) pairs of pos_z, plus the axial window."""
    low = 2 * ring_z[0] + margin
    high = 2 * ring_z[-1] - margin
    edges = np.linspace(low, high + 1, zones + 1).astype(int)
    bounds = [(int(edges[z]), int(edges[z + 1]) - 1) for z in range(zones)]
    return bounds, (low, high)


def default_sources(ring_z, zones, rate=40.0, randoms=0.25):
    """One moving source per zone, some moving against the breath, over uniform randoms."""
    bounds, (low, high) = zone_bounds(ring_z, zones)
    width = (high - low) / zones
    sources = []
    trues = rate * (1 - randoms)
    for z, (lo, hi) in enumerate(bounds):
        sign = -1.0 if z % 3 == 2 else 1.0
        sources.append(Source(center=(lo + hi) / 2, spread=width / 10, motion=sign * width / 6,
                              drift=width / 12, rate=trues / zones))
    uniform = dict(center=(low + high) / 2, spread=-(high - low) / 2)
    sources.append(Source(rate=rate * randoms, **uniform))
    sources.append(Source(rate=rate * randoms, delayed=True, **uniform))
    return sources


class TransaxialTable:
    """Crystals on a line in y with x on a short ramp, so that the sum of two crystals' y can
    take every multiple of pitch in [-1024 pitch, 1022 pitch]. pos_y of an event is then placed
    by its crystal pair."""

    def __init__(self, crystals=1024, pitch=1, x_pitch=5):
        self.crystals = crystals
        self.pitch = pitch
        self.middle = crystals // 2
        self.y = [pitch * (c - self.middle) for c in range(crystals)]
        self.x = [x_pitch * ((c % 64) - 32) for c in range(crystals)]

    def words(self):
        return [(x & 0xFFFF) | ((y & 0xFFFF) << 16) for x, y in zip(self.x, self.y)]

    def pairs(self, pos_y, rng):
        """Crystal pairs whose summed y comes closest to each pos_y, in random order."""
        last = self.crystals - 1
        total = np.clip(np.round(np.asarray(pos_y, dtype=float) / self.pitch), -2 * self.middle,
                        2 * (last - self.middle)).astype(np.int64) + 2 * self.middle
        low = np.maximum(0, total - last)
        high = np.minimum(last, total)
        first = low + np.floor(rng.random(len(total)) * (high - low + 1)).astype(np.int64)
        return first, total - first


def polarity_sources(ring_z, zones, rate=40.0, randoms=0.25, opposite=(), still=(),
                     ap_motion=120.0, ap_spread=60.0, drift_signs=None):
    """One source per zone for automatic polarity. Every source moves the same way in pos_y
    (anterior-posterior) with the breath, and the zones in opposite move axially against it,
    as activity above and below the diaphragm does. The zones in still have no AP motion, so
    their transaxial signal is noise. Axial and AP drift have opposite signs, and the sign of
    both alternates from zone to zone unless drift_signs gives one per zone. The true polarity
    of a zone with the reference sign 0 is 1 exactly for the zones in opposite."""
    bounds, (low, high) = zone_bounds(ring_z, zones)
    width = (high - low) / zones
    sources = []
    trues = rate * (1 - randoms)
    for z, (lo, hi) in enumerate(bounds):
        sign = -1.0 if z in opposite else 1.0
        drift = drift_signs[z] if drift_signs is not None else (1.0 if z % 2 == 0 else -1.0)
        sources.append(Source(center=(lo + hi) / 2, spread=width / 10, motion=sign * width / 6,
                              drift=drift * width / 8, rate=trues / zones,
                              ap_center=40.0 * ((z % 5) - 2), ap_spread=ap_spread,
                              ap_motion=0.0 if z in still else ap_motion,
                              ap_drift=-drift * 0.75 * ap_motion))
    uniform = dict(center=(low + high) / 2, spread=-(high - low) / 2, ap_center=0.0,
                   ap_spread=-4 * ap_spread)
    sources.append(Source(rate=rate * randoms, **uniform))
    sources.append(Source(rate=rate * randoms, delayed=True, **uniform))
    return sources


def event_word(ring_a, xtal_a, ring_b, xtal_b, tof=0, delayed=0, gate=0, reserved=0):
    return ((TYPE_EVENT << 62) | (ring_a << 52) | (xtal_a << 42) | (ring_b << 32)
            | (xtal_b << 22) | ((tof & 0xFF) << 14) | (delayed << 13) | ((gate & 0xF) << 9)
            | (reserved & 0x1FF))


def time_tag_word(tag):
    return (TYPE_TIME_TAG << 62) | (tag & 0xFFFF_FFFF)


def equal_count_gates(values, count):
    """Gate of each value by equal-count thresholds over all values."""
    values = np.asarray(values, dtype=float)
    if len(values) == 0:
        return []
    edges = np.quantile(values, np.arange(1, count) / count)
    return [int(np.sum(edges <= v)) for v in values]


def pack_beats(words, lanes, rng=None, single=0.0):
    """Beats of (tdata, tkeep). In two-lane beats a word may travel alone in either lane."""
    beats = []
    if lanes == 1:
        return [(w, KEEP_LANE) for w in words]
    i = 0
    while i < len(words):
        alone = rng is not None and single > 0 and rng.random() < single
        if alone or i + 1 == len(words):
            if rng is not None and alone and rng.random() < 0.5:
                beats.append((words[i] << 64, KEEP_LANE << 8))
            else:
                beats.append((words[i], KEEP_LANE))
            i += 1
        else:
            beats.append((words[i] | (words[i + 1] << 64), KEEP_LANE | (KEEP_LANE << 8)))
            i += 2
    return beats


def rings_for(ring_z, positions, rng, max_ring_difference=12):
    """Ring pairs whose summed coordinates come closest to each pos_z."""
    z = np.asarray(ring_z, dtype=np.int64)
    rings = len(z)
    positions = np.asarray(positions, dtype=float)
    count = len(positions)
    difference = rng.integers(-max_ring_difference, max_ring_difference + 1, count)
    middle = np.searchsorted(z, positions / 2.0)
    ring_a = np.clip(middle + difference // 2, 0, rings - 1)
    partner = positions - z[ring_a]
    ring_b = np.clip(np.searchsorted(z, partner), 0, rings - 1)
    lower = np.clip(ring_b - 1, 0, rings - 1)
    closer = np.abs(z[lower] - partner) < np.abs(z[ring_b] - partner)
    ring_b = np.where(closer, lower, ring_b)
    swap = rng.random(count) < 0.5
    return np.where(swap, ring_b, ring_a), np.where(swap, ring_a, ring_b)


def scripted_words(ring_z, frames, rng, frame_len=1, start_tag=0, xtals=1024,
                   max_ring_difference=4):
    """Word stream of frames given as lists of (pos_z, delayed) events.

    The stream opens with a time tag and each frame ends with its closing tag. Events of a
    frame are spread over its tag periods.
    """
    words = [time_tag_word(start_tag)]
    tag = start_tag
    for events in frames:
        positions = np.array([p for p, _ in events], dtype=float)
        ring_a, ring_b = rings_for(ring_z, positions, rng, max_ring_difference)
        split = np.sort(rng.integers(0, len(events) + 1, frame_len - 1))
        bounds = [0] + list(split) + [len(events)]
        for period in range(frame_len):
            for i in range(bounds[period], bounds[period + 1]):
                words.append(event_word(int(ring_a[i]), int(rng.integers(0, xtals)),
                                        int(ring_b[i]), int(rng.integers(0, xtals)),
                                        int(rng.integers(-128, 128)), int(events[i][1]),
                                        int(rng.integers(0, 16)), int(rng.integers(0, 512))))
            tag += 1
            words.append(time_tag_word(tag))
    return words


class Phantom:
    """A list-mode scan: time tags at a fixed period and events from moving sources.

    The stream starts with a time tag, so with the block enabled beforehand frame k spans tag
    periods [k L, (k + 1) L) for a frame length of L tags, and the tag of index (k + 1) L
    closes it.
    """

    def __init__(self, ring_z, periods, seed, sources=None, zones=4, rate=40.0, start_tag=0,
                 rings_used=None, xtals=1024, max_ring_difference=12, trace=None,
                 transaxial=None, **trace_args):
        self.rng = np.random.default_rng(seed)
        self.ring_z = np.asarray(ring_z, dtype=np.int64)
        self.rings = len(ring_z) if rings_used is None else rings_used
        self.zones = zones
        self.periods = periods
        self.start_tag = start_tag
        self.xtals = xtals
        self.max_ring_difference = max_ring_difference
        self.transaxial = transaxial
        self.sources = sources if sources is not None else default_sources(ring_z, zones, rate)
        self.trace = trace or BreathingTrace(periods, self.rng, **trace_args)
        self.words, self.times = self._generate()

    def _generate(self):
        rng = self.rng
        low = 2 * self.ring_z[0]
        high = 2 * self.ring_z[self.rings - 1]
        times, positions, delayed, lateral = [], [], [], []
        for source in self.sources:
            count = rng.poisson(source.rate * self.periods)
            t = rng.uniform(0.0, self.periods, count)
            breathing, drift = self.trace.at(t)
            if source.spread < 0:
                pos = rng.uniform(source.center + source.spread, source.center - source.spread,
                                  count)
            else:
                pos = rng.normal(source.center, source.spread, count)
            pos = pos + source.motion * breathing + source.drift * drift
            times.append(t)
            positions.append(np.clip(pos, low, high))
            delayed.append(np.full(count, int(source.delayed)))
            if self.transaxial is not None:
                lateral.append(self._lateral(source, breathing, drift, count))
        times = np.concatenate(times)
        positions = np.concatenate(positions)
        delayed = np.concatenate(delayed)
        order = np.argsort(times, kind="stable")
        times, positions, delayed = times[order], positions[order], delayed[order]

        ring_a, ring_b = rings_for(self.ring_z[:self.rings], positions, rng,
                                   self.max_ring_difference)
        count = len(times)
        if self.transaxial is None:
            xtal_a = rng.integers(0, self.xtals, count)
            xtal_b = rng.integers(0, self.xtals, count)
        else:
            xtal_a, xtal_b = self.transaxial.pairs(np.concatenate(lateral)[order], rng)
        tof = rng.integers(-128, 128, count)
        gate = rng.integers(0, 16, count)
        reserved = rng.integers(0, 512, count)

        words, stamps = [], []
        tag_index = 0
        for i in range(count + 1):
            limit = times[i] if i < count else float(self.periods)
            while tag_index <= self.periods and tag_index <= limit:
                words.append(time_tag_word(self.start_tag + tag_index))
                stamps.append(float(tag_index))
                tag_index += 1
            if i < count:
                words.append(event_word(int(ring_a[i]), int(xtal_a[i]), int(ring_b[i]),
                                        int(xtal_b[i]), int(tof[i]), int(delayed[i]),
                                        int(gate[i]), int(reserved[i])))
                stamps.append(float(times[i]))
        return words, stamps

    def _lateral(self, source, breathing, drift, count):
        rng = self.rng
        if source.ap_spread < 0:
            pos = rng.uniform(source.ap_center + source.ap_spread,
                              source.ap_center - source.ap_spread, count)
        else:
            pos = rng.normal(source.ap_center, source.ap_spread, count)
        return pos + source.ap_motion * breathing + source.ap_drift * drift

    def frame_events(self, frame_len):
        """Event words of each closed frame, for a scan that starts at the first tag."""
        frames, current, tags = [], [], -1
        for word in self.words:
            if word >> 62 == TYPE_TIME_TAG:
                tags += 1
                if tags > 0 and tags % frame_len == 0:
                    frames.append(current)
                    current = []
            elif tags >= 0:
                current.append(word)
        return frames

    def true_amplitude(self, frame_len):
        """Mean breathing value of each closed frame (no drift)."""
        count = self.periods // frame_len
        return [self.trace.mean_over(k * frame_len, (k + 1) * frame_len) for k in range(count)]

    def true_gates(self, frame_len, gate_count):
        return equal_count_gates(self.true_amplitude(frame_len), gate_count)

    def beats(self, lanes, single=0.0):
        return pack_beats(self.words, lanes, self.rng, single)
