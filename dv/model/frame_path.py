from dataclasses import dataclass, field

from model.config import VARIANTS

REJECT_LOW_COUNT = 1 << 0
REJECT_AMPLITUDE = 1 << 2
REJECT_GATE = 15

SECTIONS_MAX = 4
COEF_PER_SECTION = 5


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    return high if value > high else low if value < low else value


def divide_toward_zero(numerator, denominator):
    quotient = abs(numerator) // abs(denominator)
    return quotient if (numerator < 0) == (denominator < 0) else -quotient


def signed16(value):
    return wrap(value, 16)


@dataclass
class EventFields:
    ring_a: int
    xtal_a: int
    ring_b: int
    xtal_b: int
    tof: int
    delayed: int
    gate: int


def decode_event(word):
    return EventFields(
        ring_a=(word >> 52) & 0x3FF,
        xtal_a=(word >> 42) & 0x3FF,
        ring_b=(word >> 32) & 0x3FF,
        xtal_b=(word >> 22) & 0x3FF,
        tof=wrap(word >> 14, 8),
        delayed=(word >> 13) & 1,
        gate=(word >> 9) & 0xF,
    )


def marker_word(result):
    """Gate marker word (subtype 0) of one close_frame result."""
    return ((0b10 << 62)
            | ((result["frame"] & 0xFFFF) << 42)
            | ((result["retro_gate"] & 0xF) << 38)
            | ((result["inline_gate"] & 0xF) << 34)
            | ((result["reject"] & 0xF) << 30)
            | ((result["amplitude"] & 0xFFFF) << 14))


def decode_marker(word):
    return dict(
        type=(word >> 62) & 3,
        subtype=(word >> 58) & 0xF,
        frame=(word >> 42) & 0xFFFF,
        retro_gate=(word >> 38) & 0xF,
        inline_gate=(word >> 34) & 0xF,
        reject=(word >> 30) & 0xF,
        amplitude=wrap(word >> 14, 16),
        reserved=word & 0x3FFF,
    )


def gate_of(amplitude, cfg):
    count = cfg.gate_count
    return sum(1 for i in range(count - 1) if signed16(cfg.threshold[i]) <= amplitude)


def section_coefficients(cfg, section, rate_bin=0):
    words = cfg.coef[rate_bin]
    base = COEF_PER_SECTION * section
    return [wrap(words[base + c], 18) for c in range(COEF_PER_SECTION)]


def zone_of(pos_z, cfg, zones):
    if not cfg.axial_lo <= pos_z <= cfg.axial_hi:
        return None
    for zone in range(zones):
        if (cfg.zone_enable >> zone) & 1 and cfg.zone_lo[zone] <= pos_z <= cfg.zone_hi[zone]:
            return zone
    return None


def accumulate(events, cfg, zones):
    """Per-zone net count and weighted position sums, 48-bit wrapped."""
    sum_w = [0] * zones
    sum_z = [0] * zones
    for word in events:
        event = decode_event(word)
        pos_z = cfg.ring_z[event.ring_a] + cfg.ring_z[event.ring_b]
        zone = zone_of(pos_z, cfg, zones)
        if zone is None:
            continue
        weight = -1 if event.delayed else 1
        sum_w[zone] = wrap(sum_w[zone] + weight, 48)
        sum_z[zone] = wrap(sum_z[zone] + weight * pos_z, 48)
    return sum_w, sum_z


def hysteresis_gate(amplitude, old, direct, rejected, cfg):
    """Inline gate of a frame. direct is set for the first frame of a scan and after a rejected
    frame. An old gate of 15 is not a restart, because with 16 gates it is an ordinary gate."""
    if rejected:
        return REJECT_GATE
    if direct:
        return gate_of(amplitude, cfg)
    up = gate_of(amplitude - cfg.hysteresis, cfg)
    down = gate_of(amplitude + cfg.hysteresis, cfg)
    if up > old:
        return up
    if down < old:
        return down
    return old


@dataclass
class ZoneState:
    valid: bool = False
    held: int = 0
    baseline: int = 0
    sections: list = field(default_factory=lambda: [[0, 0, 0, 0] for _ in range(SECTIONS_MAX)])


class FramePath:
    """Bit-exact frame path of one variant."""

    def __init__(self, variant):
        self.variant = VARIANTS[variant] if isinstance(variant, int) else variant
        self.zones = self.variant.zones
        self.low_zone = 0
        self.rejected_frames = 0
        self.history = []
        self.abort()

    def abort(self, cfg=None):
        self.state = [ZoneState() for _ in range(self.zones)]
        self.inline_gate = 0
        self.direct = True
        self.enabled_before = 0
        self.last = None

    def close_frame(self, frame, events, cfg):
        zones = self.zones
        enabled = [(cfg.zone_enable >> z) & 1 == 1 for z in range(zones)]

        # newly enabled zones start over
        for z in range(zones):
            if enabled[z] and not (self.enabled_before >> z) & 1:
                self.state[z] = ZoneState()
        self.enabled_before = cfg.zone_enable & ((1 << zones) - 1)

        sum_w, sum_z = accumulate(events, cfg, zones)

        # center of distribution
        threshold = max(cfg.min_count, 1)
        below = [sum_w[z] < threshold for z in range(zones)]
        cod = [None if below[z] else saturate(divide_toward_zero(sum_z[z] << 8, sum_w[z]), 32)
               for z in range(zones)]
        self.low_zone += sum(1 for z in range(zones) if enabled[z] and below[z])

        d = [0] * zones
        y = [0] * zones
        s = [0] * zones
        for z in range(zones):
            if enabled[z]:
                d[z], y[z] = self._condition(z, below[z], cod[z], cfg)
                s[z] = saturate(-y[z], 24) if (cfg.polarity >> z) & 1 else y[z]

        total = sum(signed16(cfg.weight[z]) * s[z] for z in range(zones) if enabled[z])
        combined = saturate(total >> 14, 24)
        amplitude = saturate(combined >> 4, 16)

        # gate
        low_count = all(below[z] for z in range(zones) if enabled[z])
        flags = REJECT_LOW_COUNT if low_count else 0
        if amplitude < cfg.amp_min or amplitude > cfg.amp_max:
            flags |= REJECT_AMPLITUDE
        rejected = bool(cfg.reject_en and flags)
        if flags:
            self.rejected_frames += 1
        retro = REJECT_GATE if rejected else gate_of(amplitude, cfg)
        self.inline_gate = hysteresis_gate(amplitude, self.inline_gate, self.direct, rejected, cfg)
        self.direct = rejected

        result = dict(frame=(frame - cfg.delay) & 0xFFFF, retro_gate=retro,
                      inline_gate=self.inline_gate, reject=flags, amplitude=amplitude)
        self.last = dict(result, cfg=cfg, closed=frame & 0xFFFF, sum_w=sum_w, sum_z=sum_z, below=below,
                         cod=cod, d=d, y=y, s=s, combined=combined, low_count=low_count)
        self.history.append(self.last)
        return result

    def _condition(self, zone, below, cod, cfg):
        state = self.state[zone]
        if not state.valid:
            if below:
                return 0, 0
            self.state[zone] = state = ZoneState(valid=True, held=cod, baseline=wrap(cod << 16, 48))
            x = cod
        else:
            if not below:
                state.held = cod
            x = state.held

        # baseline
        d = wrap(x - (state.baseline >> 16), 33)
        state.baseline = wrap(state.baseline + ((d << 16) >> cfg.baseline), 48)
        d = saturate(d, 24)

        # biquad cascade
        u = wrap(d << 8, 32)
        for section in range(min(cfg.sections, SECTIONS_MAX)):
            b0, b1, b2, a1, a2 = section_coefficients(cfg, section)
            u1, u2, v1, v2 = state.sections[section]
            acc = b0 * u + b1 * u1 + b2 * u2 - a1 * v1 - a2 * v2
            v = saturate((acc + (1 << 15)) >> 16, 32)
            state.sections[section] = [u, u1, v, v1]
            u = v
        y = saturate((u + (1 << 7)) >> 8, 24)
        return d, y


class FloatFramePath:
    """The same chain in floating point with the same coefficients and no quantization."""

    def __init__(self, variant):
        self.variant = VARIANTS[variant] if isinstance(variant, int) else variant
        self.zones = self.variant.zones
        self.history = []
        self.abort()

    def abort(self, cfg=None):
        self.state = [ZoneState() for _ in range(self.zones)]
        self.inline_gate = 0
        self.direct = True
        self.enabled_before = 0
        self.last = None

    def close_frame(self, frame, events, cfg):
        zones = self.zones
        enabled = [(cfg.zone_enable >> z) & 1 == 1 for z in range(zones)]
        for z in range(zones):
            if enabled[z] and not (self.enabled_before >> z) & 1:
                self.state[z] = ZoneState()
        self.enabled_before = cfg.zone_enable & ((1 << zones) - 1)

        sum_w, sum_z = accumulate(events, cfg, zones)
        threshold = max(cfg.min_count, 1)
        below = [sum_w[z] < threshold for z in range(zones)]
        cod = [None if below[z] else 256.0 * sum_z[z] / sum_w[z] for z in range(zones)]

        y = [0.0] * zones
        s = [0.0] * zones
        for z in range(zones):
            if enabled[z]:
                y[z] = self._condition(z, below[z], cod[z], cfg)
                s[z] = -y[z] if (cfg.polarity >> z) & 1 else y[z]
        combined = sum(signed16(cfg.weight[z]) / 16384.0 * s[z] for z in range(zones) if enabled[z])
        amplitude = combined / 16.0

        low_count = all(below[z] for z in range(zones) if enabled[z])
        flags = REJECT_LOW_COUNT if low_count else 0
        if amplitude < cfg.amp_min or amplitude > cfg.amp_max:
            flags |= REJECT_AMPLITUDE
        rejected = bool(cfg.reject_en and flags)
        retro = REJECT_GATE if rejected else gate_of(amplitude, cfg)
        self.inline_gate = hysteresis_gate(amplitude, self.inline_gate, self.direct, rejected, cfg)
        self.direct = rejected

        result = dict(frame=(frame - cfg.delay) & 0xFFFF, retro_gate=retro,
                      inline_gate=self.inline_gate, reject=flags, amplitude=amplitude)
        self.last = dict(result, closed=frame & 0xFFFF, below=below, cod=cod, y=y, s=s,
                         combined=combined)
        self.history.append(self.last)
        return result

    def _condition(self, zone, below, cod, cfg):
        state = self.state[zone]
        if not state.valid:
            if below:
                return 0.0
            self.state[zone] = state = ZoneState(valid=True, held=cod, baseline=cod)
            state.sections = [[0.0] * 4 for _ in range(SECTIONS_MAX)]
            x = cod
        else:
            if not below:
                state.held = cod
            x = state.held

        d = x - state.baseline
        state.baseline += d / (1 << cfg.baseline)

        u = d
        for section in range(min(cfg.sections, SECTIONS_MAX)):
            b0, b1, b2, a1, a2 = (c / 65536.0 for c in section_coefficients(cfg, section))
            u1, u2, v1, v2 = state.sections[section]
            v = b0 * u + b1 * u1 + b2 * u2 - a1 * v1 - a2 * v2
            state.sections[section] = [u, u1, v, v1]
            u = v
        return u
