"""List-mode words and beats for stimulus.

A beat is a Beat(words, keeps, tlast): one entry per lane, words[i] the 64-bit lane value (None for
an empty lane) and keeps[i] its 8 tkeep bits. pack() gives the (tdata, tkeep, tlast) integers.
"""

import random
from dataclasses import dataclass

MASK64 = (1 << 64) - 1


def event_word(ring_a, xtal_a, ring_b, xtal_b, tof=0, delayed=0, gate=0, reserved=0):
    return ((ring_a & 0x3FF) << 52 | (xtal_a & 0x3FF) << 42 | (ring_b & 0x3FF) << 32
            | (xtal_b & 0x3FF) << 22 | (tof & 0xFF) << 14 | (delayed & 1) << 13
            | (gate & 0xF) << 9 | (reserved & 0x1FF))


def time_tag_word(tag, reserved=0):
    return 1 << 62 | (reserved & ((1 << 30) - 1)) << 32 | (tag & 0xFFFF_FFFF)


def marker_word(subtype, payload):
    return 2 << 62 | (subtype & 0xF) << 58 | (payload & ((1 << 58) - 1))


def reserved_word(payload):
    return 3 << 62 | (payload & ((1 << 62) - 1))


@dataclass
class Beat:
    words: list
    keeps: list = None
    tlast: int = 0
    note: str = ""

    def __post_init__(self):
        if self.keeps is None:
            self.keeps = [0 if w is None else 0xFF for w in self.words]

    def pack(self):
        data = keep = 0
        for lane, (word, lane_keep) in enumerate(zip(self.words, self.keeps)):
            data |= ((word or 0) & MASK64) << (64 * lane)
            keep |= (lane_keep & 0xFF) << (8 * lane)
        return data, keep, self.tlast


def beats_of_words(words, lanes, tlast_every=0):
    """Pack a word list into full beats, lane 0 first; the last beat may be half empty."""
    beats = []
    for i in range(0, len(words), lanes):
        chunk = list(words[i:i + lanes])
        chunk += [None] * (lanes - len(chunk))
        beats.append(Beat(chunk))
    for i, beat in enumerate(beats):
        if tlast_every and (i + 1) % tlast_every == 0:
            beat.tlast = 1
    if beats:
        beats[-1].tlast = 1
    return beats


@dataclass
class StreamMix:
    """Relative weights of lane contents in a random stream, and the tag spacing.

    tag_every is the mean number of words between time tags. A tag gap skips tags, a wrap
    jumps close to 2^32.
    """

    event: float = 1.0
    delayed: float = 0.3
    range_error: float = 0.0
    reserved: float = 0.0
    marker: float = 0.0
    partial_keep: float = 0.0
    empty_lane: float = 0.0
    empty_beat: float = 0.0
    tlast: float = 0.05
    tag_every: float = 16.0
    tag_gap: float = 0.0
    tag_wrap: float = 0.0


class StreamGenerator:
    """Random list-mode beats of one variant from a seeded generator.

    rings and xtals bound the crystal indices of well-formed events; ring_pick, if given, picks
    (ring_a, ring_b) so that events land where the frame path can see them.
    """

    def __init__(self, lanes, rng=None, rings=256, xtals=1024, first_tag=0, ring_pick=None):
        self.lanes = lanes
        self.rng = rng or random.Random(1)
        self.rings = rings
        self.xtals = xtals
        self.tag = first_tag & 0xFFFF_FFFF
        self.ring_pick = ring_pick

    def next_tag(self, mix=None):
        mix = mix or StreamMix()
        rng = self.rng
        if mix.tag_wrap and rng.random() < mix.tag_wrap:
            self.tag = (0xFFFF_FFFF - rng.randrange(3)) & 0xFFFF_FFFF
        elif mix.tag_gap and rng.random() < mix.tag_gap:
            self.tag = (self.tag + rng.choice([2, 3, 17, 1 << 20, -5])) & 0xFFFF_FFFF
        else:
            self.tag = (self.tag + 1) & 0xFFFF_FFFF
        return time_tag_word(self.tag, reserved=rng.getrandbits(30))

    def event(self, delayed=None, in_range=True):
        rng = self.rng
        if self.ring_pick:
            ring_a, ring_b = self.ring_pick(rng)
        else:
            ring_a, ring_b = rng.randrange(self.rings), rng.randrange(self.rings)
        xtal_a, xtal_b = rng.randrange(self.xtals), rng.randrange(self.xtals)
        if not in_range:
            field_index = rng.randrange(4)
            if field_index in (0, 2) and self.rings < 1024:
                bad = rng.randrange(self.rings, 1024)
            elif field_index in (1, 3) and self.xtals < 1024:
                bad = rng.randrange(self.xtals, 1024)
            else:
                bad = None
            if bad is None:
                return None
            values = [ring_a, xtal_a, ring_b, xtal_b]
            values[field_index] = bad
            ring_a, xtal_a, ring_b, xtal_b = values
        if delayed is None:
            delayed = 1 if rng.random() < 0.3 else 0
        return event_word(ring_a, xtal_a, ring_b, xtal_b, tof=rng.getrandbits(8),
                          delayed=delayed, gate=rng.getrandbits(4), reserved=rng.getrandbits(9))

    def lane(self, mix):
        """One lane: (word, keep)."""
        rng = self.rng
        if rng.random() < 1.0 / max(mix.tag_every, 1.0):
            return self.next_tag(mix), 0xFF
        choices = [("event", mix.event), ("range", mix.range_error), ("reserved", mix.reserved),
                   ("marker", mix.marker), ("keep", mix.partial_keep), ("empty", mix.empty_lane)]
        total = sum(weight for _, weight in choices)
        pick = rng.random() * total
        for kind, weight in choices:
            pick -= weight
            if pick < 0:
                break
        if kind == "range":
            word = self.event(in_range=False)
            if word is not None:
                return word, 0xFF
            kind = "event"
        if kind == "event":
            return self.event(delayed=1 if rng.random() < mix.delayed else 0), 0xFF
        if kind == "reserved":
            return reserved_word(rng.getrandbits(62)), 0xFF
        if kind == "marker":
            return marker_word(rng.getrandbits(4), rng.getrandbits(58)), 0xFF
        if kind == "keep":
            keep = rng.randrange(1, 0xFF)
            return rng.getrandbits(64), keep
        return rng.getrandbits(64), 0x00

    def beats(self, count, mix=None):
        mix = mix or StreamMix()
        out = []
        for _ in range(count):
            if mix.empty_beat and self.rng.random() < mix.empty_beat:
                out.append(Beat([None] * self.lanes, [0] * self.lanes, 1, note="empty"))
                continue
            words, keeps = [], []
            for _ in range(self.lanes):
                word, keep = self.lane(mix)
                words.append(word)
                keeps.append(keep)
            out.append(Beat(words, keeps, 1 if self.rng.random() < mix.tlast else 0))
        if out:
            out[-1].tlast = 1
        return out

    def frame_beats(self, tags, events_per_tag, mix=None):
        """Events with a time tag after every events_per_tag words, tags count tags."""
        words = []
        for _ in range(tags):
            for _ in range(events_per_tag):
                words.append(self.event(delayed=1 if self.rng.random() < 0.3 else 0))
            words.append(self.next_tag(mix))
        return beats_of_words(words, self.lanes, tlast_every=16)
