"""Automatic polarity of the total-body variant: correlation state per zone, the test, the
lock phase and the effective polarity vector, in integer arithmetic."""

from dataclasses import dataclass, field

from model.fixed import saturate

MEAN_FRACTION = 8
SAMPLE_BITS = 24
OPERAND_BITS = 24
OPERAND_MAX = (1 << (OPERAND_BITS - 1)) - 1
OPERAND_MIN = -(1 << (OPERAND_BITS - 1))
RHO_FRACTION = 8
LOCK_MAX = (1 << 16) - 1
SHIFTED_MIN = 1 << 12

# outcome of the test of one zone in one frame
MADE = "made"
WARMING = "warm-up"
FLOOR = "floor"
ZERO = "zero covariance"
WEAK = "strength"
COARSE = "shifted variance"


@dataclass
class Correlation:
    """Leaky averages of one zone: means with 8 fraction bits, mean squares of the deviations,
    mean cross product, warm-up count and wrong-frame count."""

    mean_a: int = 0
    mean_v: int = 0
    square_a: int = 0
    square_v: int = 0
    cross: int = 0
    count: int = 0
    wrong: int = 0

    def clear(self):
        self.mean_a = self.mean_v = 0
        self.square_a = self.square_v = self.cross = 0
        self.count = self.wrong = 0

    def update(self, a, v, k):
        deviation_a = saturate(a - (self.mean_a >> MEAN_FRACTION), SAMPLE_BITS)
        deviation_v = saturate(v - (self.mean_v >> MEAN_FRACTION), SAMPLE_BITS)
        self.square_a += (deviation_a * deviation_a - self.square_a) >> k
        self.square_v += (deviation_v * deviation_v - self.square_v) >> k
        self.cross += (deviation_a * deviation_v - self.cross) >> k
        self.mean_a += ((a << MEAN_FRACTION) - self.mean_a) >> k
        self.mean_v += ((v << MEAN_FRACTION) - self.mean_v) >> k
        self.count = min(self.count + 1, 1 << k)


def common_shift(terms):
    """Smallest right shift that brings every term within the signed operand width."""
    shift = 0
    while any(not OPERAND_MIN <= (term >> shift) <= OPERAND_MAX for term in terms):
        shift += 1
    return shift


@dataclass
class Verdict:
    """The test of one zone after its update. margin is (c c << 8) - RHO2 pa pv where the
    strength was compared, and floor_gap POL_FLOOR less the smaller variance where the floor
    stopped the test. After a common shift above 0, a variance below 2^12 stops the test
    (outcome COARSE) with its shifted moments kept."""

    outcome: str
    floor_gap: int = None
    shift: int = None
    cross: int = None
    square_a: int = None
    square_v: int = None
    margin: int = None
    wrong: bool = False

    @property
    def made(self):
        return self.outcome == MADE


def correlation_test(state, cfg, polarity):
    if state.count != 1 << cfg.pol_k:
        return Verdict(WARMING)
    if state.square_a < cfg.pol_floor or state.square_v < cfg.pol_floor:
        return Verdict(FLOOR, cfg.pol_floor - min(state.square_a, state.square_v))
    if state.cross == 0:
        return Verdict(ZERO)
    shift = common_shift((state.cross, state.square_a, state.square_v))
    cross = state.cross >> shift
    square_a = state.square_a >> shift
    square_v = state.square_v >> shift
    if shift > 0 and min(square_a, square_v) < SHIFTED_MIN:
        return Verdict(COARSE, None, shift, cross, square_a, square_v)
    margin = ((cross * cross) << RHO_FRACTION) - cfg.pol_rho2 * (square_a * square_v)
    verdict = Verdict(MADE if margin >= 0 else WEAK, None, shift, cross, square_a, square_v,
                      margin)
    verdict.wrong = verdict.made and bool((state.cross < 0) ^ polarity ^ cfg.pol_ref_sign)
    return verdict


@dataclass
class FrameVector:
    """What automatic polarity gives one frame: the effective polarity vector that the frame's
    combination and prediction use, its lock flag, whether it sets the lock-done flag, whether a re-arm clears the learning window
    at it, and, once the zones are tested, the flips and disagreements decided in it."""

    vector: int
    lock: bool = False
    rearm: bool = False
    lock_count: int = 0
    flips: int = 0
    disagree: int = 0
    broken: int = 0
    overridden: int = 0
    ends_lock: bool = False
    verdicts: dict = field(default_factory=dict)


class AutoPolarity:
    """Effective polarity of every zone across the frames of a scan."""

    def __init__(self, zones):
        self.zones = zones
        self.mask = (1 << zones) - 1
        self.state = [Correlation() for _ in range(zones)]
        self.effective = 0
        self.lock_count = 0
        self.lock_done = False
        self.scan_start = True
        self.rearm = False
        self.changed = set()
        self.flips = 0
        self.disagreements = 0
        self.tests = 0
        self.last_flips = 0

    def restart(self):
        """A scan start or an abandoned scan: the next frame is the first of a scan."""
        self.scan_start = True

    def note_commit(self, old, new):
        """A frame group made active. A commit with REARM set re-arms at its stamped frame, and
        one that changes POLARITY[z] or POL_AUTO[z] sets zone z there."""
        if new.pol_rearm:
            self.rearm = True
        self.changed |= polarity_changes(old, new, self.zones)

    def begin(self, cfg, previous):
        """Vector and lock flag of a frame, after the commits stamped on it."""
        rearm = False
        overridden = 0
        if self.scan_start:
            self.scan_start = False
            self.effective = cfg.polarity & self.mask
            for state in self.state:
                state.clear()
            self.lock_count = 0
            self.lock_done = False
        else:
            changed = set(self.changed)
            if previous is not None:
                changed |= polarity_changes(previous, cfg, self.zones)

            # the commit wins over a flip decided in the frame before
            for zone in changed:
                bit = 1 << zone
                overridden |= bit & self.last_flips
                self.effective = (self.effective & ~bit) | (cfg.polarity & bit)
                self.state[zone].clear()
            if self.rearm:
                rearm = True
                self.lock_count = 0
                self.lock_done = False
                for zone in range(self.zones):
                    if (cfg.pol_auto >> zone) & 1:
                        self.state[zone].clear()
        self.changed = set()
        self.rearm = False

        # the lock phase ends once, so a larger LEN later does not open it again
        lock = bool(cfg.pol_auto) and self.lock_count < cfg.pol_lock_len and not self.lock_done
        frame = FrameVector(self.effective, lock, rearm, self.lock_count)
        frame.overridden = overridden
        frame.ends_lock = bool(cfg.pol_auto) and self.lock_count >= cfg.pol_lock_len
        return frame

    def zone(self, frame, zone, a, v, first, cfg):
        """An enabled zone with automatic polarity that is not below threshold. a is its
        baseline-removed axial value and v its transaxial signal, first marks its first valid
        cod."""
        state = self.state[zone]
        if first:
            state.clear()
            return
        state.update(a, v, cfg.pol_k)
        polarity = (frame.vector >> zone) & 1
        verdict = correlation_test(state, cfg, polarity)
        frame.verdicts[zone] = verdict
        if not verdict.made:
            return
        self.tests += 1
        if not verdict.wrong:
            if state.wrong:
                frame.broken |= 1 << zone
            state.wrong = 0
            return
        state.wrong += 1
        if state.wrong < max(cfg.pol_hold, 1):
            return
        state.wrong = 0
        if frame.lock:
            frame.flips |= 1 << zone
        else:
            frame.disagree |= 1 << zone

    def end(self, frame):
        """A flip decided in the frame applies from the next frame."""
        self.effective ^= frame.flips
        self.last_flips = frame.flips
        self.lock_done |= frame.ends_lock
        self.flips += bin(frame.flips).count("1")
        self.disagreements += bin(frame.disagree).count("1")
        self.lock_count = min(self.lock_count + 1, LOCK_MAX)


def polarity_changes(old, new, zones):
    """Zones whose POLARITY or POL_AUTO bit differs between two frame configurations."""
    differ = (old.polarity ^ new.polarity) | (old.pol_auto ^ new.pol_auto)
    return {zone for zone in range(zones) if (differ >> zone) & 1}
