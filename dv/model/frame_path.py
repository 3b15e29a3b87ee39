import dataclasses
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from model.breathing import Block, ModelGroup
from model.config import VARIANTS
from model.fixed import divide_toward_zero, saturate, wrap
from model.geometry import positions
from model.polarity import AutoPolarity, FrameVector

REJECT_LOW_COUNT = 1 << 0
REJECT_IRREGULAR = 1 << 1
REJECT_AMPLITUDE = 1 << 2
REJECT_LEARNING = 1 << 3
REJECT_GATE = 15

MODE_FIXED = 0
MODE_EQUAL = 1
MODE_QUIESCENT = 2
HIST_BINS = 256
WINDOW_MAX = 1024
WEIGHT_MAX = (1 << 48) - 1
PERIOD_LIMIT = 4095
PAD_WORD = 20
PAD_MASK = 7
PAD_MAX = 8
HISTORY = 32
THETA_ONE = float(1 << 24)

SECTIONS_MAX = 4
COEF_PER_SECTION = 5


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
    return threshold_gate(amplitude, fixed_thresholds(cfg))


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


def accumulate_sums(events, cfg, zones, total_body=False):
    """Per-zone sum_w, sum_z, sum_x and sum_y, 48-bit wrapped."""
    sums = [[0] * zones for _ in range(4)]
    for word in events:
        event = decode_event(word)
        pos_x, pos_y, pos_z = positions(event, cfg, total_body)
        zone = zone_of(pos_z, cfg, zones)
        if zone is None:
            continue
        weight = -1 if event.delayed else 1
        for index, position in enumerate((1, pos_z, pos_x, pos_y)):
            sums[index][zone] = wrap(sums[index][zone] + weight * position, 48)
    return sums


def accumulate(events, cfg, zones, total_body=False):
    """Per-zone net count and weighted position sums, 48-bit wrapped."""
    sum_w, sum_z, _, _ = accumulate_sums(events, cfg, zones, total_body)
    return sum_w, sum_z


def threshold_gate(amplitude, thresholds):
    return sum(1 for value in thresholds if value <= amplitude)


def fixed_thresholds(cfg):
    return [signed16(cfg.threshold[i]) for i in range(cfg.gate_count - 1)]


def hysteresis_gate(amplitude, old, direct, rejected, cfg, thresholds=None):
    """Inline gate of a frame. direct is set for the first frame of a scan and after a rejected
    frame. An old gate of 15 is not a restart, because with 16 gates it is an ordinary gate."""
    if thresholds is None:
        thresholds = fixed_thresholds(cfg)
    if rejected:
        return REJECT_GATE
    if direct:
        return threshold_gate(amplitude, thresholds)
    up = threshold_gate(amplitude - cfg.hysteresis, thresholds)
    down = threshold_gate(amplitude + cfg.hysteresis, thresholds)
    if up > old:
        return up
    if down < old:
        return down
    return old


def histogram_bin(amplitude, cfg):
    """Bin of an amplitude at or above AMP_MIN (floor, so a float amplitude bins alike)."""
    return int((amplitude - cfg.amp_min) // (1 << cfg.hist_shift))


def frame_weight(sum_w, enabled):
    net = sum(sum_w[z] for z in range(len(sum_w)) if enabled[z])
    return min(max(net, 0), WEIGHT_MAX)


def learned_state_zones(old, new, zones):
    """Zones whose past samples change meaning between two frame configurations. A change of
    POL_AUTO[z] counts as a change of POLARITY[z]."""
    changed = set()
    for z in range(zones):
        bit = 1 << z
        if ((old.polarity ^ new.polarity) & bit or (old.zone_enable ^ new.zone_enable) & bit
                or (old.pol_auto ^ new.pol_auto) & bit
                or signed16(old.weight[z]) != signed16(new.weight[z])
                or old.zone_lo[z] != new.zone_lo[z] or old.zone_hi[z] != new.zone_hi[z]):
            changed.add(z)
    return changed


class LearningWindow:
    """The last W admitted frames as (bin, weight), with per-bin totals."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.entries = deque()
        self.bins = [0] * HIST_BINS

    def admit(self, bin_index, weight, length):
        # one admission removes at most one entry, as the fixed-step tree does
        if len(self.entries) >= length:
            old_bin, old_weight = self.entries.popleft()
            self.bins[old_bin] -= old_weight
        self.entries.append((bin_index, weight))
        self.bins[bin_index] += weight

    def total(self):
        return sum(self.bins)

    def cut(self, target):
        below = 0
        best = 0
        for p in range(HIST_BINS):
            if below > target:
                break
            best = p
            below += self.bins[p]
        return best

    def threshold(self, target, cfg):
        return cfg.amp_min + (self.cut(target) << cfg.hist_shift)

    def thresholds(self, cfg):
        total = self.total()
        if cfg.gate_mode == MODE_QUIESCENT:
            return [self.threshold((total * cfg.quiescent) >> 16, cfg)]
        count = cfg.gate_count
        return [self.threshold((total * equal_count_fraction(count, i)) >> 16, cfg)
                for i in range(1, count)]


def equal_count_fraction(count, i):
    return (i << 16) // count


def window_length(cfg):
    return min(max(cfg.window_len, 1), WINDOW_MAX)


class GateStage:
    """Flags, learning window, thresholds, retrospective and inline gate of one frame."""

    def __init__(self):
        self.window = LearningWindow()
        self.restart()

    def restart(self):
        self.window.clear()
        self.inline_gate = 0
        self.direct = True
        self.window_key = None

    def decide(self, frame, amplitude, low_count, irregular, weight, clear_window,
               inline_amplitude, cfg, lock=False):
        # a new window length, AMP_MIN or bin shift empties the window, as does the caller
        key = (cfg.window_len, cfg.amp_min, cfg.hist_shift)
        if clear_window or (self.window_key is not None and key != self.window_key):
            self.window.clear()
        self.window_key = key
        flags = REJECT_LOW_COUNT if low_count else 0
        if irregular:
            flags |= REJECT_IRREGULAR
        histogram = cfg.gate_mode in (MODE_EQUAL, MODE_QUIESCENT)
        bin_index = None
        if amplitude < cfg.amp_min or amplitude > cfg.amp_max:
            flags |= REJECT_AMPLITUDE
        elif histogram:
            bin_index = histogram_bin(amplitude, cfg)
            if bin_index >= HIST_BINS:
                flags |= REJECT_AMPLITUDE
        if histogram:
            # a frame of the polarity lock phase is not admitted
            if not flags and not lock:
                self.window.admit(bin_index, weight, window_length(cfg))
            thresholds = self.window.thresholds(cfg)
            if len(self.window.entries) < window_length(cfg):
                flags |= REJECT_LEARNING
        else:
            thresholds = fixed_thresholds(cfg)

        rejected = bool(cfg.reject_en and flags)
        retro = REJECT_GATE if rejected else threshold_gate(amplitude, thresholds)
        self.inline_gate = hysteresis_gate(inline_amplitude, self.inline_gate, self.direct,
                                           rejected, cfg, thresholds)
        self.direct = rejected
        return dict(frame=(frame - cfg.delay) & 0xFFFF, retro_gate=retro,
                    inline_gate=self.inline_gate, reject=flags, amplitude=amplitude,
                    thresholds=thresholds, window=len(self.window.entries),
                    total=self.window.total())


class RateEstimate:
    """Upward crossings of C with hysteresis, smoothed period and rate bin."""

    def __init__(self):
        self.restart()

    def restart(self):
        self.armed = False
        self.firings = 0
        self.since = 0
        self.period = None
        self.rate_bin = 0

    def update(self, combined, low_count, cfg):
        self.since = min(self.since + 1, PERIOD_LIMIT)
        if not low_count:
            if self.armed and combined >= cfg.rate_hyst:
                self._fire(cfg)
            elif combined <= -cfg.rate_hyst:
                self.armed = True
        if self.period is not None:
            self.rate_bin = sum(1 for edge in cfg.rate_edge if edge and self.period >= edge)
        return self.rate_bin

    def _fire(self, cfg):
        self.armed = False
        self.firings += 1
        interval = self.since
        self.since = 0
        if self.firings == 2:
            self.period = interval << 4
        elif self.firings > 2:
            self.period += ((interval << 4) - self.period) >> cfg.rate_smooth

    @property
    def period_field(self):
        return self.period or 0


@dataclass
class ZoneState:
    valid: bool = False
    held: int = 0
    baseline: int = 0
    sections: list = field(default_factory=lambda: [[0, 0, 0, 0] for _ in range(SECTIONS_MAX)])
    delayed: deque = field(default_factory=lambda: deque([0] * PAD_MAX, maxlen=PAD_MAX))
    held_y: int = 0
    baseline_y: int = None


class FramePath:
    """Bit-exact frame path of one variant.

    models holds the breathing-model contexts (BreathingModels unless given). With models None
    the prediction fields of a frame are None and prediction cannot be enabled. host_u gives
    the external input of a context for the frame being processed.
    """

    float_arithmetic = False

    def __init__(self, variant, models="default"):
        self.variant = VARIANTS[variant] if isinstance(variant, int) else variant
        self.zones = self.variant.zones
        if models == "default":
            models = (FloatModels if self.float_arithmetic else BreathingModels)(self.zones)
        self.models = models
        self.host_u = lambda zone: 0
        self.low_zone = 0
        self.rejected_frames = 0
        self.history = []
        self.previous_cfg = None
        self.pending_restart = set()
        self.gate = GateStage()
        self.rate = RateEstimate()
        self.polarity = AutoPolarity(self.zones)
        self.abort()

    def abort(self, cfg=None):
        self.polarity.restart()
        self.state = [ZoneState() for _ in range(self.zones)]
        self.inline_gate = 0
        self.enabled_before = 0
        self.last = None
        self.one_step = None
        self.gate.restart()
        self.rate.restart()

    def close_frame(self, frame, events, cfg):
        zones = self.zones
        enabled = [(cfg.zone_enable >> z) & 1 == 1 for z in range(zones)]

        # learned state invalidated at the stamped frame
        previous = self.previous_cfg
        restart = set(self.pending_restart)
        self.pending_restart = set()
        if previous is not None:
            restart |= learned_state_zones(previous, cfg, zones)
        self.previous_cfg = cfg

        # newly enabled zones start over
        for z in range(zones):
            if enabled[z] and not (self.enabled_before >> z) & 1:
                self.state[z] = self._zone_state()
        self.enabled_before = cfg.zone_enable & ((1 << zones) - 1)

        total_body = zones == 16
        sum_w, sum_z, sum_x, sum_y = accumulate_sums(events, cfg, zones, total_body)
        threshold = max(cfg.min_count, 1)
        below = [sum_w[z] < threshold for z in range(zones)]
        cod = [None if below[z] else self._cod(sum_z[z], sum_w[z]) for z in range(zones)]
        cod_x = [0 if below[z] else self._cod(sum_x[z], sum_w[z]) for z in range(zones)]
        cod_y = [0 if below[z] else self._cod(sum_y[z], sum_w[z]) for z in range(zones)]
        self.low_zone += sum(1 for z in range(zones) if enabled[z] and below[z])

        # effective polarity of the frame
        auto = self._polarity_frame(cfg, previous)
        vector = auto.vector

        rate_bin = self.rate.rate_bin
        d = [0] * zones
        y = [0] * zones
        s = [0] * zones
        v = [0] * zones
        for z in range(zones):
            if enabled[z]:
                first = not self.state[z].valid
                d[z], y[z] = self._condition(z, below[z], cod[z], cfg, rate_bin)
                v[z] = self._transaxial(z, below[z], cod_y[z], cfg)
                s[z] = self._polarity(y[z], z, cfg, vector)
                if (cfg.pol_auto >> z) & 1 and not below[z]:
                    self._polarity_zone(auto, z, d[z], v[z], first and self.state[z].valid,
                                        cfg)
        self._polarity_end(auto)
        combined, amplitude = self._combine(s, enabled, cfg)
        low_count = all(below[z] for z in range(zones) if enabled[z])

        # prediction
        prediction = self._predict(frame, y, v, enabled, restart, cfg, vector)
        if prediction is None:
            chat = ahat = residual = None
        else:
            chat, ahat, chat_one = prediction
            residual = 0 if self.one_step is None else combined - self.one_step
            self.one_step = chat_one
        irregular = bool(cfg.pred_en and cfg.resid_limit and residual is not None
                         and abs(residual) > cfg.resid_limit)
        if cfg.pred_en and prediction is None:
            raise RuntimeError("prediction enabled without a breathing model")

        next_bin = self.rate.update(combined, low_count, cfg)

        weight = frame_weight(sum_w, enabled)
        decision = self.gate.decide(frame, amplitude, low_count, irregular, weight,
                                    bool(restart) or auto.rearm,
                                    ahat if cfg.pred_en else amplitude, cfg, lock=auto.lock)
        if decision["reject"]:
            self.rejected_frames += 1
        retro = decision["retro_gate"]
        flags = decision["reject"]
        thresholds = decision["thresholds"]
        self.inline_gate = decision["inline_gate"]

        result = dict(frame=(frame - cfg.delay) & 0xFFFF, retro_gate=retro,
                      inline_gate=self.inline_gate, reject=flags, amplitude=amplitude)
        self.last = dict(result, cfg=cfg, closed=frame & 0xFFFF, sum_w=sum_w, sum_z=sum_z,
                         below=below, cod=cod, sum_x=sum_x, sum_y=sum_y, cod_x=cod_x,
                         cod_y=cod_y, d=d, y=y, s=s, v=v, combined=combined,
                         low_count=low_count, chat=chat, ahat=ahat, residual=residual,
                         period=self.rate.period_field, rate_bin=next_bin, used_bin=rate_bin,
                         weight=weight, thresholds=thresholds, window=decision["window"],
                         restart=sorted(restart), zone_enable=cfg.zone_enable,
                         pivots=list(getattr(self.models, "pivots", [])),
                         polarity=vector, lock=auto.lock, rearm=auto.rearm,
                         lock_count=auto.lock_count, flips=auto.flips,
                         disagree=auto.disagree, broken=auto.broken,
                         overridden=auto.overridden,
                         verdicts=auto.verdicts, effective=self.polarity.effective)
        self.history.append(self.last)
        return result

    def note_commit(self, old, new):
        """A frame group made active. Its changes of learned state reach the next closed
        frame, even where a later commit outside a scan restores the old values."""
        self.pending_restart |= learned_state_zones(old, new, self.zones)
        self.polarity.note_commit(old, new)

    # steps

    def _zone_state(self):
        return ZoneState()

    def _cod(self, sum_z, sum_w):
        return saturate(divide_toward_zero(sum_z << 8, sum_w), 32)

    def _polarity(self, value, zone, cfg, vector=None):
        polarity = cfg.polarity if vector is None else vector
        return saturate(-value, 24) if (polarity >> zone) & 1 else value

    def _polarity_frame(self, cfg, previous):
        return self.polarity.begin(cfg, previous)

    def _polarity_zone(self, frame, zone, a, v, first, cfg):
        self.polarity.zone(frame, zone, a, v, first, cfg)

    def _polarity_end(self, frame):
        self.polarity.end(frame)

    def _combine(self, s, enabled, cfg):
        total = sum(signed16(cfg.weight[z]) * s[z] for z in range(self.zones) if enabled[z])
        combined = saturate(total >> 14, 24)
        return combined, saturate(combined >> 4, 16)

    def _predict(self, frame, y, v, enabled, restart, cfg, vector=None):
        models = self.models
        if models is None:
            return None
        models.pivots = []
        for z in sorted(restart):
            models.restart(z)
        for z in range(self.zones):
            if not enabled[z]:
                models.idle(z)
        sampled = [False] * self.zones
        for z in range(self.zones):
            if enabled[z] and self.state[z].valid:
                external = self.zones == 16 and models.external(z)
                models.sample(z, y[z], v[z] if external else self.host_u(z))
                sampled[z] = True
        host_taken = models.host_frame_samples()
        models.frame_done(frame)
        horizon = 1 + cfg.delay
        final = [0] * self.zones
        first = [0] * self.zones
        for z in range(self.zones):
            if enabled[z]:
                # a context with no sample of this frame predicts 0, whether its newest
                # sample belongs to an earlier scan or to an earlier frame of the host
                if not (host_taken[z] if models.host_sampled(z) else sampled[z]):
                    continue
                steps = models.predict(z, horizon)
                if steps is None:
                    return None
                final[z] = steps[horizon - 1]
                first[z] = steps[0]
        s_final = [self._polarity(final[z], z, cfg, vector) for z in range(self.zones)]
        s_first = [self._polarity(first[z], z, cfg, vector) for z in range(self.zones)]
        chat, ahat = self._combine(s_final, enabled, cfg)
        chat_one, _ = self._combine(s_first, enabled, cfg)
        return chat, ahat, chat_one

    def _held_input(self, zone, below, cod, first_state):
        """The zone's state and its conditioning input: the result itself, or the held one
        while results are below the floor. The first result above it replaces the state with
        first_state(cod). The input is None while the zone has had no such result."""
        state = self.state[zone]
        if state.valid:
            if not below:
                state.held = cod
            return state, state.held
        if below:
            return state, None
        valid = first_state(cod)
        valid.delayed = state.delayed
        self.state[zone] = valid
        return valid, cod

    def _condition(self, zone, below, cod, cfg, rate_bin=0):
        state, x = self._held_input(
            zone, below, cod,
            lambda cod: ZoneState(valid=True, held=cod, baseline=wrap(cod << 16, 48)))
        if x is None:
            state.delayed.append(0)
            return 0, 0

        # baseline
        d = wrap(x - (state.baseline >> 16), 33)
        state.baseline = wrap(state.baseline + ((d << 16) >> cfg.baseline), 48)
        d = saturate(d, 24)

        # biquad cascade
        u = wrap(d << 8, 32)
        for section in range(min(cfg.sections, SECTIONS_MAX)):
            b0, b1, b2, a1, a2 = section_coefficients(cfg, section, rate_bin)
            u1, u2, v1, v2 = state.sections[section]
            acc = b0 * u + b1 * u1 + b2 * u2 - a1 * v1 - a2 * v2
            v = saturate((acc + (1 << 15)) >> 16, 32)
            state.sections[section] = [u, u1, v, v1]
            u = v
        w = saturate((u + (1 << 7)) >> 8, 24)
        return d, self._pad(state, w, cfg, rate_bin)

    def _transaxial(self, zone, below, cod_y, cfg):
        state = self.state[zone]
        if not state.valid:
            return 0
        if state.baseline_y is None:
            state.held_y = cod_y
            state.baseline_y = wrap(cod_y << 16, 48)
        elif not below:
            state.held_y = cod_y
        delta = wrap(state.held_y - (state.baseline_y >> 16), 33)
        state.baseline_y = wrap(state.baseline_y + ((delta << 16) >> cfg.baseline), 48)
        return saturate(delta, 24)

    def _pad(self, state, w, cfg, rate_bin):
        state.delayed.append(w)
        pad = padding_delay(cfg, rate_bin)
        return state.delayed[-1 - pad]


def padding_delay(cfg, rate_bin):
    return cfg.coef[rate_bin][PAD_WORD] & PAD_MASK


class FloatFramePath(FramePath):
    """The same chain in floating point with the same coefficients and no quantization. The
    histogram, rate and gate rules are those of the bit-exact path applied to float values, and
    the breathing model is a float least-squares fit (FloatModels)."""

    float_arithmetic = True

    def __init__(self, variant, models="default", leader=None):
        self.leader = leader
        self.own_leader = None
        super().__init__(variant, models)

    def abort(self, cfg=None):
        super().abort(cfg)
        if self.own_leader is not None:
            self.own_leader.abort(cfg)

    def note_commit(self, old, new):
        super().note_commit(old, new)
        if self.own_leader is not None:
            self.own_leader.note_commit(old, new)

    def close_frame(self, frame, events, cfg):
        # without a leader the vector comes from a bit-exact path of its own
        if self.leader is None:
            if self.own_leader is None:
                self.own_leader = FramePath(self.variant, models=None)
            self.own_leader.close_frame(frame, events, dataclasses.replace(cfg, pred_en=0))
        return super().close_frame(frame, events, cfg)

    # the polarity vector, lock flag and re-arm of the bit-exact path
    def _polarity_frame(self, cfg, previous):
        last = (self.leader or self.own_leader).last
        return FrameVector(last["polarity"], last["lock"], last["rearm"], last["lock_count"])

    def _polarity_zone(self, frame, zone, a, v, first, cfg):
        pass

    def _polarity_end(self, frame):
        pass

    def _zone_state(self):
        state = ZoneState()
        state.sections = [[0.0] * 4 for _ in range(SECTIONS_MAX)]
        return state

    def _cod(self, sum_z, sum_w):
        return 256.0 * sum_z / sum_w

    def _transaxial(self, zone, below, cod_y, cfg):
        state = self.state[zone]
        if not state.valid:
            return 0.0
        if state.baseline_y is None:
            state.held_y = state.baseline_y = cod_y
        elif not below:
            state.held_y = cod_y
        delta = state.held_y - state.baseline_y
        state.baseline_y += delta / (1 << cfg.baseline)
        return delta

    def _polarity(self, value, zone, cfg, vector=None):
        polarity = cfg.polarity if vector is None else vector
        return -value if (polarity >> zone) & 1 else value

    def _combine(self, s, enabled, cfg):
        combined = sum(signed16(cfg.weight[z]) / 16384.0 * s[z]
                       for z in range(self.zones) if enabled[z])
        return combined, combined / 16.0

    def _condition(self, zone, below, cod, cfg, rate_bin=0):
        def first_state(cod):
            valid = ZoneState(valid=True, held=cod, baseline=cod)
            valid.sections = [[0.0] * 4 for _ in range(SECTIONS_MAX)]
            return valid

        state, x = self._held_input(zone, below, cod, first_state)
        if x is None:
            state.delayed.append(0.0)
            return 0.0, 0.0

        d = x - state.baseline
        state.baseline += d / (1 << cfg.baseline)

        u = d
        for section in range(min(cfg.sections, SECTIONS_MAX)):
            b0, b1, b2, a1, a2 = (c / 65536.0
                                  for c in section_coefficients(cfg, section, rate_bin))
            u1, u2, v1, v2 = state.sections[section]
            v = b0 * u + b1 * u1 + b2 * u2 - a1 * v1 - a2 * v2
            state.sections[section] = [u, u1, v, v1]
            u = v
        return d, self._pad(state, u, cfg, rate_bin)


def regressor(history_y, history_u, taken, group, step, predicted, newest_u):
    """Regressor of the sample step places after the newest one in the history (1 for the row
    of the next sample). A y tap past the newest sample uses predicted[step - lag - 1], the
    prediction of an earlier step, and a u tap the newest u."""
    phi = []
    for i in range(group.order):
        tap = group.taps[i]
        lag, source_u, negate = tap.lag, tap.src_u, tap.negate
        back = lag - step
        if not 1 <= lag <= HISTORY:
            value = 0
        elif back < 0:
            value = newest_u if source_u else predicted[-back - 1]
        elif back < taken:
            value = (history_u if source_u else history_y)[-1 - back]
        else:
            value = 0
        phi.append(-value if negate else value)
    return phi


def legal_taps(group):
    return all(1 <= group.taps[i].lag <= HISTORY for i in range(group.order))


class FloatContext:
    """Block least squares of one context in floating point, [R | b] started at
    [sigma0 I | sigma0 theta] and every row weighted like the fixed-point update."""

    def __init__(self, group):
        self.theta = [v / THETA_ONE for v in group.theta0]
        self.full_reset(group)

    def full_reset(self, group):
        self.theta = [v / THETA_ONE for v in group.theta0]
        self.history_y = deque(maxlen=HISTORY)
        self.history_u = deque(maxlen=HISTORY)
        self.taken = 0
        self.block_reset(group)

    def block_reset(self, group):
        n = group.order
        sigma = group.sigma0 / 256.0
        self.rows = [[sigma if j == i else 0.0 for j in range(n)] + [sigma * self.theta[i]]
                     for i in range(n)]
        self.count = 0

    def sample(self, y, u, group):
        n = group.order
        phi = regressor(self.history_y, self.history_u, self.taken, group, 1, [], u)
        if group.forget_enable:
            scale = group.forget / 65536.0
            self.rows = [[value * scale for value in row] for row in self.rows]
        self.rows.append([float(v) for v in phi[:n]] + [float(y)])
        self.history_y.append(y)
        self.history_u.append(u)
        self.taken += 1
        self.count += 1
        if self.count >= max(group.block_len, 1):
            matrix = np.array(self.rows)
            solution, *_ = np.linalg.lstsq(matrix[:, :n], matrix[:, n], rcond=None)
            self.theta[:n] = [float(v) for v in solution]
            self.block_reset(group)
            return True
        return False

    def predict(self, horizon, group):
        if not self.taken:
            return [0.0] * horizon
        newest_u = self.history_u[-1]
        steps = []
        for step in range(1, horizon + 1):
            phi = regressor(self.history_y, self.history_u, self.taken, group, step, steps,
                            newest_u)
            steps.append(sum(t * p for t, p in zip(self.theta, phi)))
        return steps


class BreathingModels:
    """The bit-exact contexts of every zone, as the frame path drives them."""

    def __init__(self, zones, group=None):
        self.block = Block(zones, group or ModelGroup())
        self.host_counted = [0] * zones
        self.pivots = []
        for context in self.block.contexts:
            context.record_updates = False

    def attach(self, block):
        """Share the contexts of the register model, which also takes host samples."""
        self.block = block
        self.host_counted = list(block.host_samples)

    @property
    def contexts(self):
        return self.block.contexts

    def commit(self, group, idle):
        return self.block.commit(group, idle)

    def host_frame_samples(self):
        """Per zone, whether its context took a host sample since the previous closed frame.
        A push while a frame is in process counts for the next frame, which the frame rule
        allows."""
        taken = [count != seen for count, seen in zip(self.block.host_samples,
                                                      self.host_counted)]
        self.host_counted = list(self.block.host_samples)
        return taken

    def restart(self, zone):
        # a host-sample context ignores the frame path, and with it the learned state
        context = self.contexts[zone]
        if not (context.group.host_sample >> zone) & 1:
            context.full_reset_for("learned state invalidated")

    def idle(self, zone):
        self.contexts[zone].take_pending("idle, zone off")

    def sample(self, zone, y, u):
        context = self.contexts[zone]
        if not (context.group.host_sample >> zone) & 1:
            record = context.take(y, u)
            if record is not None and record.pivot_low:
                self.pivots.append(zone)

    def frame_done(self, frame):
        self.block.tag(f"frame {frame}")

    def external(self, zone):
        return (self.contexts[zone].group.ext_source >> zone) & 1

    def host_sampled(self, zone):
        return (self.contexts[zone].group.host_sample >> zone) & 1

    def predict(self, zone, horizon):
        context = self.contexts[zone]
        if legal_taps(context.group):
            return context.predict(horizon)

        # a tap of lag 0 (the reset value of TAP) contributes 0 to every step
        if not context.fresh:
            return [0] * horizon
        group = context.group
        newest_u = context.history_u[-1]
        steps = []
        for step in range(1, horizon + 1):
            phi = regressor(context.history_y, context.history_u, HISTORY, group, step, steps,
                            newest_u)
            total = sum(theta * value for theta, value in zip(context.theta, phi))
            steps.append(saturate((total + (1 << 23)) >> 24, 24))
        return steps

    @property
    def pivot_events(self):
        return sum(context.pivot_events for context in self.contexts)


class FloatModels(BreathingModels):
    """Float least-squares contexts of every zone, with the same commits and resets."""

    def attach(self, block):
        pass

    def frame_done(self, frame):
        pass

    def __init__(self, zones, group=None):
        self.pivots = []
        self.group = group or ModelGroup()
        self.float_contexts = [FloatContext(self.group) for _ in range(zones)]
        self.groups = [self.group] * zones
        self.waiting = [None] * zones

    def commit(self, group, idle):
        for zone in range(len(self.float_contexts)):
            if idle(zone):
                self.groups[zone] = group
                self.float_contexts[zone] = FloatContext(group)
            else:
                self.waiting[zone] = group
        return True

    def restart(self, zone):
        if not (self.groups[zone].host_sample >> zone) & 1:
            self.float_contexts[zone].full_reset(self.groups[zone])

    def host_frame_samples(self):
        return [False] * len(self.float_contexts)

    def idle(self, zone):
        new = self.waiting[zone]
        if new is not None and not (self.groups[zone].host_sample >> zone) & 1:
            self.waiting[zone] = None
            self.groups[zone] = new
            self.float_contexts[zone] = FloatContext(new)

    def sample(self, zone, y, u):
        group = self.groups[zone]
        if (group.host_sample >> zone) & 1:
            return
        context = self.float_contexts[zone]
        if context.sample(y, u, group) and self.waiting[zone] is not None:
            new, self.waiting[zone] = self.waiting[zone], None
            if new.structure(zone) != group.structure(zone):
                self.float_contexts[zone] = FloatContext(new)
            else:
                context.block_reset(new)
            self.groups[zone] = new

    def external(self, zone):
        return (self.groups[zone].ext_source >> zone) & 1

    def host_sampled(self, zone):
        return (self.groups[zone].host_sample >> zone) & 1

    def predict(self, zone, horizon):
        return self.float_contexts[zone].predict(horizon, self.groups[zone])

    @property
    def pivot_events(self):
        return 0
