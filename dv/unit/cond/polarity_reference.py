"""Integer reference of automatic polarity, written from the rule in the Fireweed-DDG interface
(Conditioning, Automatic polarity). It keeps the per-zone state, the polarity vector and the lock
count, and gives the vector, lock flag, disagreements and decisions of every frame."""

from dataclasses import dataclass, field

MEAN_W = 32
MOMENT_W = 48
WARM_W = 16
WRONG_W = 8
TERM_W = 24
VAR_BITS = 12
LOCK_COUNT_MAX = 0xFFFF


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def sat24(value):
    return max(-(1 << 23), min((1 << 23) - 1, value))


@dataclass
class PolSettings:
    """Automatic polarity fields of the frame group (POL_CTRL, POL_LOCK, POL_FLOOR)."""

    auto: int = 0
    rearm: int = 0
    ref_sign: int = 0
    k: int = 0
    lock_len: int = 0
    hold: int = 0
    rho2: int = 0
    floor: int = 0

    def fields(self):
        return dict(pol_auto=self.auto, pol_rearm=self.rearm, pol_ref_sign=self.ref_sign,
                    pol_k=self.k, pol_lock_len=self.lock_len, pol_hold=self.hold,
                    pol_rho2=self.rho2, pol_floor=self.floor)


@dataclass
class ZonePolarity:
    ma: int = 0
    mv: int = 0
    saa: int = 0
    svv: int = 0
    sav: int = 0
    n: int = 0
    w: int = 0


@dataclass
class Decision:
    """What the test of one zone found in one frame."""

    zone: int
    made: bool = False
    wrong: bool = False
    fired: bool = False
    reason: str = ""
    shift: int = 0
    margin: int = 0
    terms: tuple = ()


@dataclass
class FrameOutcome:
    vector: int
    lock: bool
    rearm: bool
    flips: int = 0
    disagree: int = 0
    events: list = field(default_factory=list)
    decisions: dict = field(default_factory=dict)
    ends_lock: bool = False


class PolarityReference:
    def __init__(self, zones):
        self.zones = zones
        self.mask = (1 << zones) - 1
        self.state = [ZonePolarity() for _ in range(zones)]
        self.vector = 0
        self.lock_count = 0
        self.lock_done = False
        self.scan_start = True
        self.frame = None

    def clear(self, zone):
        self.state[zone] = ZonePolarity()

    def abort(self):
        self.scan_start = True

    def reset(self):
        self.__init__(self.zones)

    def start_frame(self, cfg, pol, old_cfg, old_pol, taken):
        """Scan start, commit overrides, re-arm and the lock flag of a frame."""
        rearm = taken and bool(pol.rearm)
        if self.scan_start:
            self.scan_start = False
            self.vector = cfg.polarity & self.mask
            for z in range(self.zones):
                self.clear(z)
            self.lock_count = 0
            self.lock_done = False
        else:
            if taken:
                changed = (old_cfg.polarity ^ cfg.polarity) | (old_pol.auto ^ pol.auto)
                changed &= self.mask
                self.vector = (self.vector & ~changed) | (cfg.polarity & changed)
                for z in range(self.zones):
                    if (changed >> z) & 1:
                        self.clear(z)
            if rearm:
                for z in range(self.zones):
                    if (pol.auto >> z) & 1:
                        self.clear(z)
                self.lock_count = 0
                self.lock_done = False
        auto = (pol.auto & self.mask) != 0
        lock = auto and not self.lock_done and self.lock_count < pol.lock_len
        self.frame = FrameOutcome(vector=self.vector, lock=lock, rearm=rearm)
        self.frame.ends_lock = auto and self.lock_count >= pol.lock_len
        return self.frame

    def zone(self, z, pol, enabled, below, first, a, v):
        """One zone of the open frame: a is d24 and v is v_z of the zone."""
        frame = self.frame
        if not (enabled and (pol.auto >> z) & 1 and not below):
            return
        if first:
            self.clear(z)
            return
        st = self.state[z]
        k = pol.k
        ma = st.ma >> 8
        mv = st.mv >> 8
        ea = sat24(a - ma)
        ev = sat24(v - mv)
        st.saa = st.saa + ((ea * ea - st.saa) >> k)
        st.svv = st.svv + ((ev * ev - st.svv) >> k)
        st.sav = st.sav + ((ea * ev - st.sav) >> k)
        st.ma = st.ma + (((a << 8) - st.ma) >> k)
        st.mv = st.mv + (((v << 8) - st.mv) >> k)
        st.n = min(st.n + 1, 1 << k)
        for value, bits in ((st.saa, MOMENT_W), (st.svv, MOMENT_W), (st.sav, MOMENT_W),
                            (st.ma, MEAN_W), (st.mv, MEAN_W)):
            assert fits(value, bits), f"zone {z}: average {value} leaves {bits} bits"

        decision = Decision(zone=z)
        frame.decisions[z] = decision
        if st.n != 1 << k:
            decision.reason = "warm-up"
            return
        if st.saa < pol.floor or st.svv < pol.floor:
            decision.reason = "floor"
            return
        if st.sav == 0:
            decision.reason = "zero covariance"
            return
        shift = 0
        while not all(fits(x >> shift, TERM_W) for x in (st.sav, st.saa, st.svv)):
            shift += 1
        c, pa, pv = st.sav >> shift, st.saa >> shift, st.svv >> shift
        decision.shift = shift
        decision.terms = (c, pa, pv)
        if shift > 0 and (pa < (1 << VAR_BITS) or pv < (1 << VAR_BITS)):
            decision.reason = "truncated variance"
            return
        decision.margin = ((c * c) << 8) - pol.rho2 * (pa * pv)
        if decision.margin < 0:
            decision.reason = "rho2"
            return
        decision.made = True
        p = (frame.vector >> z) & 1
        decision.wrong = bool((st.sav < 0) ^ p ^ pol.ref_sign)
        if not decision.wrong:
            decision.reason = "right"
            st.w = 0
            return
        decision.reason = "wrong"
        st.w += 1
        if st.w >= max(pol.hold, 1):
            st.w = 0
            decision.fired = True
            frame.events.append((z, int(frame.lock)))
            if frame.lock:
                frame.flips |= 1 << z
            else:
                frame.disagree |= 1 << z
        assert st.w < (1 << WRONG_W)

    def end_frame(self):
        frame = self.frame
        self.vector ^= frame.flips
        self.lock_done = self.lock_done or frame.ends_lock
        self.lock_count = min(self.lock_count + 1, LOCK_COUNT_MAX)
        self.frame = None
        return frame
