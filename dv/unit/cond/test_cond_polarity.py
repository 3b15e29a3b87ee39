import copy
import math
from collections import deque
from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from model.frame_path import ZoneState, frame_weight
from polarity_reference import PolarityReference, PolSettings
from test_cond import CONFIG, RATE_BINS, SECTIONS, CondBench, first_group

ZONES = 16
ALL = (1 << ZONES) - 1
BIG = (1 << 23) - 1


class PolarityBench(CondBench):
    """The conditioning bench with automatic polarity: every frame is checked for its polarity
    vector, lock flag and disagreements, the decisions are checked in order on the event port,
    and the effective vector after every frame."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.polarity = PolarityReference(self.zones)
        self.pol = PolSettings()
        self.expected_events = []
        self.seen_events = []
        self.expected_effective = deque()
        self.effective = 0
        self.outcomes = {}
        self.cod_state = [0] * self.zones
        self.cod_y_state = [0] * self.zones
        self.last_event_cycle = None

    # settings and commits

    def apply(self, cfg):
        self.dut.i_frame_cfg.value = CONFIG.pack(dict(
            zone_enable=cfg.zone_enable, zone_lo=cfg.zone_lo, zone_hi=cfg.zone_hi,
            baseline_shift=cfg.baseline, sections=cfg.sections, coef_swap=int(cfg.coef_swap),
            polarity=cfg.polarity, weight=cfg.weight, **cfg.pol.fields()))
        self.epoch ^= 1
        return self.epoch

    def take(self, cfg):
        old = self.active
        super().take(cfg)
        changed = (getattr(old, "pol", PolSettings()).auto ^ cfg.pol.auto) & ALL
        self.pending |= {z for z in range(self.zones) if (changed >> z) & 1}

    def config(self, pol, sections=0, enable=ALL, polarity=0, baseline=0, weights=None):
        cfg = self.random_config(sections=sections, enable=enable)
        cfg.polarity = polarity
        cfg.baseline = baseline
        if weights is not None:
            cfg.weight = list(weights)
        cfg.pol = copy.copy(pol)
        return cfg

    def queue_abort(self, frame, cfg=None):
        super().queue_abort(frame, cfg)
        self.polarity.abort()
        self.expected_effective.append(self.effective)

    def queue_new_scan(self, frame, cfg=None):
        """An abort in frame, and cods from zero in the scan after it."""
        self.queue_abort(frame, cfg)
        self.cod_state = [0] * ZONES
        self.cod_y_state = [0] * ZONES

    # one frame

    def queue_frame(self, frame, cfg=None, below=None, cods=None, cod_ys=None, below_share=0.0,
                    rate_bin=None, plan=None):
        """Results of one frame. Cods are drawn at random unless given per zone or planned per
        zone by plan(z), which runs after the frame start has cleared what it clears, and a zone
        is below threshold where below says so."""
        zones = self.zones
        epoch = self.epoch
        old = self.active
        taken = cfg is not None
        if taken:
            epoch = self.apply(cfg)
            self.take(cfg)
        cfg = self.active
        pol = cfg.pol
        outcome = self.polarity.start_frame(cfg, pol, old, getattr(old, "pol", PolSettings()),
                                            taken)
        self.frame_before[frame] = self.last_frame
        self.last_frame = frame
        cfg_model = copy.copy(cfg)
        cfg_model.coef = self.coef
        cfg_model.polarity = outcome.vector
        enabled = [(cfg.zone_enable >> z) & 1 == 1 for z in range(zones)]
        restart = self.pending
        self.pending = set()
        for z in range(zones):
            if enabled[z] and not (self.enabled_before >> z) & 1:
                self.path.state[z] = ZoneState()
        self.enabled_before = cfg.zone_enable

        path = self.path
        net = []
        ys, us, valid, s = [0] * zones, [0] * zones, [False] * zones, [0] * zones
        below_all = []
        for z in range(zones):
            is_below = below[z] if below is not None else self.rng.random() < below_share
            count = self.rng.randrange(1, 1 << 20)
            net.append(0 if is_below else count)
            if plan is not None and not is_below:
                cod, cod_y = plan(z)
            else:
                cod = 0 if is_below else (cods[z] if cods is not None
                                          else self.rng.randrange(-(1 << 24), 1 << 24))
                cod_y = 0 if is_below else (cod_ys[z] if cod_ys is not None
                                            else self.rng.randrange(-(1 << 24), 1 << 24))
            below_all.append(is_below)
            if enabled[z]:
                first = not is_below and not path.state[z].valid
                d, ys[z] = path._condition(z, is_below, None if is_below else cod, cfg_model,
                                           self.bin)
                us[z] = path._transaxial(z, is_below, cod_y, cfg_model)
                s[z] = path._polarity(ys[z], z, cfg_model)
                valid[z] = path.state[z].valid
                self.polarity.zone(z, pol, True, is_below, first, d, us[z])
            result = dict(hdr=dict(frame=frame, zone=z, last=int(z == zones - 1), epoch=epoch,
                                   abort=0), below=int(is_below), net=net[-1], cod=cod)
            self.items.append((result, cod_y, frame))
            self.expected_zones.append(dict(
                frame=frame, zone=z, valid_sample=int(valid[z]), restart=int(z in restart),
                y=ys[z] if enabled[z] else None, u=us[z] if enabled[z] else None))
        outcome = self.polarity.end_frame()
        self.outcomes[frame] = outcome
        combined, amplitude = path._combine(s, enabled, cfg_model)
        low_count = all(below_all[z] for z in range(zones) if enabled[z])
        self.expected_frames.append(dict(
            frame=frame, epoch=epoch, abort=0, low_count=int(low_count),
            clear_window=int(bool(restart) or outcome.rearm), weight=frame_weight(net, enabled),
            combined=combined, amplitude=amplitude, polarity=outcome.vector,
            lock=int(outcome.lock), disagree=outcome.disagree))
        self.expected_events += [(frame, z, flip) for z, flip in outcome.events]
        self.effective = outcome.vector ^ outcome.flips
        self.expected_effective.append(self.effective)
        next_bin = self.rng.randrange(RATE_BINS) if rate_bin is None else rate_bin
        self.rate_bins.append(next_bin)
        self.bin = next_bin
        return outcome

    def queue_steps(self, frame, cfg=None, steps_a=None, steps_v=None, below=None):
        """A frame whose zone inputs move by the given steps. With BASELINE 0 the baseline is the
        previous input, so a zone's d24 and v_z are its steps (saturated)."""
        cods, cod_ys = [], []
        for z in range(self.zones):
            if below is None or not below[z]:
                self.cod_state[z] += steps_a[z] if steps_a else 0
                self.cod_y_state[z] += steps_v[z] if steps_v else 0
            cods.append(self.cod_state[z])
            cod_ys.append(self.cod_y_state[z])
        return self.queue_frame(frame, cfg, below=below or [False] * self.zones, cods=cods,
                                cod_ys=cod_ys)

    def queue_deviations(self, frame, cfg=None, ea=None, ev=None, below=None):
        """A frame whose updated zones get the given deviations from their means. It needs
        BASELINE 0, where d24 is the step of the cod, and K 0, where each mean is the last input,
        so a zone's input is its deviation plus its mean."""
        below = below or [False] * self.zones

        def plan(z):
            state = self.polarity.state[z]
            a = (ea[z] if ea else 0) + (state.ma >> 8)
            v = (ev[z] if ev else 0) + (state.mv >> 8)
            self.cod_state[z] += a
            self.cod_y_state[z] += v
            return self.cod_state[z], self.cod_y_state[z]

        return self.queue_frame(frame, cfg, below=below, plan=plan)

    # checks

    async def watch_events(self):
        """Decisions on the event port. Two zones decide at least five cycles apart, so every
        decision is a pulse of its own."""
        dut = self.dut
        while True:
            await RisingEdge(dut.o_pol_event_valid)
            await FallingEdge(dut.i_clk)
            self.seen_events.append((int(dut.o_pol_event_zone.value),
                                     int(dut.o_pol_event_flip.value)))
            if int(dut.o_pol_event_valid.value) and self.last_event_cycle == self.cycle - 1:
                self.fail("two decisions in consecutive cycles")
            self.last_event_cycle = self.cycle

    def check_frame(self, got):
        super().check_frame(got)
        if self.expected_effective:
            want = self.expected_effective.popleft()
            effective = int(self.dut.o_pol_effective.value)
            if effective != want:
                self.fail(f"frame {got['frame']}: effective vector {effective:#06x}, "
                          f"reference {want:#06x}")

    def check_events(self):
        want = [(z, flip) for _, z, flip in self.expected_events]
        if self.seen_events != want:
            for i, (seen, expected) in enumerate(zip(self.seen_events, self.expected_events)):
                if seen != expected[1:]:
                    self.fail(f"event {i}: zone {seen[0]} flip {seen[1]}, reference frame "
                              f"{expected[0]} zone {expected[1]} flip {expected[2]}")
                    break
            else:
                self.fail(f"{len(self.seen_events)} events, reference {len(want)}")
        self.expected_events = []
        self.seen_events = []

    async def settle(self):
        await self.drain()
        self.check_events()


async def start_bench(dut, seed, cfg, reset=True):
    bench = PolarityBench(dut, seed)
    if reset:
        await bench.start()
    cfg = await first_group(bench, cfg(bench))
    bench.tasks = [cocotb.start_soon(bench.run()), cocotb.start_soon(bench.watch_events())]
    return bench, cfg


async def start_deviations(dut, seed, pol, **settings):
    """A bench at BASELINE 0 whose frame 0 takes the first group. Returns the bench and the
    next frame."""
    bench, cfg = await start_bench(dut, seed,
                                   lambda bench: bench.config(pol, baseline=0, **settings))
    bench.queue_deviations(0, cfg)
    return bench, 1


def queue_cases(bench, frame, cases):
    """Steps of one frame from (axial step, transaxial step, reason) per zone. The reference
    must decide each zone for the reason its case was meant to reach."""
    outcome = bench.queue_steps(frame, None, [a for a, _, _ in cases], [v for _, v, _ in cases])
    for z, (_, _, reason) in enumerate(cases):
        got = outcome.decisions[z].reason
        assert got == reason, f"zone {z}: reference gives {got}, case meant {reason}"


def finish(bench, frames):
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    assert bench.frames_done == frames, f"{bench.frames_done} frames, expected {frames}"


def breathing(bench, frame, signs, amplitude=3000, noise=200, drift=(0, 0)):
    """Cods of a breathing phantom: the axial position moves with the given sign per zone and
    the transaxial one always up on inspiration, both with noise and drift."""
    rng = bench.rng
    phase = math.sin(2 * math.pi * frame / 11.0 + 0.3 * math.sin(frame / 7.0))
    cods, cod_ys = [], []
    for z in range(bench.zones):
        axial = (z + 1) * 20000 + signs[z] * amplitude * phase + drift[0] * frame
        transaxial = -(z + 1) * 15000 + amplitude * phase + drift[1] * frame
        cods.append(int(axial + rng.gauss(0, noise)))
        cod_ys.append(int(transaxial + rng.gauss(0, noise)))
    return cods, cod_ys


async def added_latency(dut, seed, periods, frames):
    """Cycles from the first result of a frame to its frame sample at 16 zones, with automatic
    polarity off and then on in every zone (K 0, so every zone is updated and tested in every
    frame), for every result period and 4 down to 0 sections, over frames breathing frames each.
    Returns the bench, the next frame and the cycles added by automatic polarity, keyed by
    (period, sections)."""
    off = PolSettings()
    on = PolSettings(auto=ALL, k=0, lock_len=0xFFFF, hold=3, rho2=64, floor=0)

    def first(bench):
        return bench.config(off, sections=SECTIONS, baseline=3)

    bench, cfg = await start_bench(dut, seed, first)
    frame = 0
    bench.queue_frame(frame, cfg)
    frame += 1
    await bench.settle()
    added = {}
    for period in periods:
        bench.result_period = period
        rate = "results back to back" if period == 1 else f"one result every {period} cycles"
        for sections in (4, 3, 2, 1, 0):
            worst = {}
            for label, pol in (("off", off), ("on", on)):
                new = copy.copy(bench.active)
                new.pol = pol
                new.sections = sections
                new.coef_swap = False
                bench.queue_frame(frame, new)
                frame += 1
                await bench.settle()
                measured = []
                for _ in range(frames):
                    cods, cod_ys = breathing(bench, frame,
                                             [1 if z % 3 else -1 for z in range(16)])
                    bench.queue_frame(frame, cods=cods, cod_ys=cod_ys)
                    await bench.settle()
                    measured.append(frame)
                    frame += 1
                worst[label] = max(r[1] for r in bench.latencies(measured))
            added[(period, sections)] = worst["on"] - worst["off"]
            dut._log.info(f"16 zones, {sections} sections, {rate}: first result to frame "
                          f"sample {worst['off']} cycles with automatic polarity off, "
                          f"{worst['on']} with it on in every zone, "
                          f"{added[(period, sections)]} added")
    return bench, frame, added


@cocotb.test()
async def test_polarity_latency(dut):
    """Frames of every zone enabled and not below threshold, with automatic polarity off and then
    on in every zone (K 0, so every zone is updated and tested in every frame), for 4 sections
    and then 3 to 0. Prints the cycles from the first result of a frame to its frame sample in
    both cases, and fails if automatic polarity adds more than 20 at 4 sections."""
    bench, frame, added = await added_latency(dut, 31, periods=(1,), frames=8)
    finish(bench, frame)
    assert added[(1, 4)] <= 20, f"automatic polarity adds {added[(1, 4)]} cycles at 4 sections"


@cocotb.test()
async def test_polarity_phantom(dut):
    """A breathing phantom with drift in both directions, four zones moving against breathing
    and started with the wrong POLARITY there, K 4, HOLD 4, rho^2 0.25 and a lock phase of 60
    frames, against the reference frame by frame. Every zone must lock to its true polarity and
    keep it, and no flip may follow the lock phase."""
    signs = [1] * ZONES
    for z in (2, 5, 11, 14):
        signs[z] = -1
    truth = sum(1 << z for z in range(ZONES) if signs[z] < 0)
    wrong_start = truth ^ 0b0000_0000_0010_0001
    pol = PolSettings(auto=ALL, k=4, lock_len=60, hold=4, rho2=64, floor=1000)

    def first(bench):
        return bench.config(pol, sections=2, polarity=wrong_start, baseline=4)

    bench, cfg = await start_bench(dut, 41, first)
    frames = 140
    for frame in range(frames):
        cods, cod_ys = breathing(bench, frame, signs, drift=(3.0, -2.0))
        bench.queue_frame(frame, cfg if frame == 0 else None, cods=cods, cod_ys=cod_ys,
                          below=[bench.rng.random() < 0.05 for _ in range(ZONES)])
        await bench.settle()
    flips = [(f, z) for f in range(frames) for z, flip in bench.outcomes[f].events if flip]
    dut._log.info(f"flips (frame, zone): {flips}")
    finish(bench, frames)
    assert bench.outcomes[frames - 1].vector == truth, \
        f"locked to {bench.outcomes[frames - 1].vector:#06x}, truth {truth:#06x}"
    assert all(f < 60 for f, _ in flips), f"flip after the lock phase: {flips}"


@cocotb.test()
async def test_polarity_edges(dut):
    """Directed zones with BASELINE 0, so each zone's d24 and v_z are the steps of its cods, and
    K 0, so the first update after the clear gives Saa = ea^2, Svv = ev^2 and Sav = ea*ev exactly.
    HOLD 1 flips a zone at its first wrong test. Covers the floor at 65,535^2 and at 2^32 - 1 with
    averages up to 2^46, the largest averages (Saa = 2^46, shift 24, and (2^23 - 1)^2, shift 23),
    a zero covariance, variances cut below 2^12 by the shift, and a right zone. Then K 1 with two updates and rho^2 at its edge: one
    zone on an exact tie, passing, and pairs of zones one step on either side of RHO2."""
    floor = 65535 * 65535
    pol = PolSettings(auto=ALL, k=0, lock_len=1000, hold=1, rho2=255, floor=floor)

    def first(bench):
        return bench.config(pol, baseline=0)

    bench, cfg = await start_bench(dut, 51, first)
    cases = [
        (65535, -65535, "wrong"),              # both variances on the floor
        (65534, -65535, "floor"),              # Saa one step below it
        (65535, -65534, "floor"),              # Svv one step below it
        (-(1 << 23), BIG, "wrong"),            # Saa = 2^46, common shift 24
        (BIG, -BIG, "wrong"),                  # (2^23 - 1)^2, shift 23, terms at 2^23 - 2
        (BIG, 65535, "truncated variance"),    # pv = 511 after shift 23
        (0, 65535, "floor"),                   # Saa = 0
        (65535, 0, "floor"),                   # Svv = 0
        (1 << 16, -(1 << 16), "wrong"),        # 2^32 on the floor of 65,535^2
        (-(1 << 23), -(1 << 23), "right"),     # both at the negative limit
        (BIG, -(1 << 23), "wrong"),
        (-(1 << 23), 1, "floor"),
        (3, -(1 << 23), "floor"),
        (65536, -BIG, "truncated variance"),   # pa = 512 after shift 23
        (-65535, 65536, "wrong"),
        (65535, 65535, "right"),
    ]
    frame = 0
    bench.queue_steps(frame, cfg, [0] * ZONES, [0] * ZONES)
    frame += 1
    queue_cases(bench, frame, cases)
    frame += 1
    await bench.settle()

    # floor 2^32 - 1 against averages of 2^32 and 2^46
    top = PolSettings(auto=ALL, k=0, lock_len=1000, hold=1, rho2=255, floor=(1 << 32) - 1)
    new = bench.config(top, baseline=0)
    bench.queue_new_scan(frame, new)
    frame += 1
    bench.queue_steps(frame, None, [0] * ZONES, [0] * ZONES)
    frame += 1
    cases = [(1 << 16, -(1 << 16), "wrong"), (65535, -(1 << 16), "floor"),
             (-(1 << 23), BIG, "wrong"), (1 << 16, -65535, "floor")] * 4
    queue_cases(bench, frame, cases)
    frame += 1
    await bench.settle()

    # the floor one above 65,535^2: an average one below the floor makes no test
    edge_floor = PolSettings(auto=ALL, k=0, lock_len=1000, hold=1, rho2=255,
                             floor=65535 * 65535 + 1)
    bench.queue_new_scan(frame, bench.config(edge_floor, baseline=0))
    frame += 1
    bench.queue_steps(frame, None, [0] * ZONES, [0] * ZONES)
    frame += 1
    cases = [(65535, -65536, "floor"), (65536, -65535, "floor"), (65536, -65536, "wrong"),
             (-65536, 65536, "wrong")] * 4
    queue_cases(bench, frame, cases)
    frame += 1
    await bench.settle()

    # rho^2 at its edge, K 1, two updates after the clear
    tie, pairs = rho2_cases(bench.rng)
    rho2 = tie[0]
    edge = PolSettings(auto=ALL, k=1, lock_len=1000, hold=1, rho2=rho2, floor=0)
    zone_steps = [tie[1]]
    for pass_steps, fail_steps in pairs:
        zone_steps += [pass_steps, fail_steps]
    zone_steps = (zone_steps * ZONES)[:ZONES]
    new = bench.config(edge, baseline=0)
    bench.queue_new_scan(frame, new)
    frame += 1
    bench.queue_steps(frame, None, [0] * ZONES, [0] * ZONES)
    frame += 1
    bench.queue_steps(frame, None, [s[0] for s in zone_steps], [s[1] for s in zone_steps])
    frame += 1
    outcome = bench.queue_steps(frame, None, [s[2] for s in zone_steps],
                                [s[3] for s in zone_steps])
    frame += 1
    margins = [outcome.decisions[z].margin for z in range(ZONES)]
    dut._log.info(f"RHO2 {rho2}, margins {margins}, shifts "
                  f"{[outcome.decisions[z].shift for z in range(ZONES)]}")
    assert margins[0] == 0, f"the tie case gives a margin of {margins[0]}"
    for z in range(1, ZONES):
        c, pa, pv = outcome.decisions[z].terms
        assert -pa * pv <= margins[z] < 0 or margins[z] >= 0, f"zone {z} misses the edge"
    assert any(m < 0 for m in margins) and any(m > 0 for m in margins[1:])
    await bench.settle()

    # zero covariance: K 1, Sav = 0 after two updates, both variances above the floor
    bench.queue_new_scan(frame, changed(bench, rho2=0))
    frame += 1
    bench.queue_deviations(frame, None)
    bench.queue_deviations(frame + 1, None, [10] * ZONES, [10] * ZONES)
    outcome = bench.queue_deviations(frame + 2, None, [5] * ZONES, [-10] * ZONES)
    frame += 3
    assert outcome.decisions[0].reason == "zero covariance", outcome.decisions[0]
    await bench.settle()
    finish(bench, frame)


def zone_terms(k, steps):
    """The reference state of one zone after its first valid cod and the given input steps, and
    the terms of its test."""
    reference = PolarityReference(1)
    pol = PolSettings(auto=1, k=k)
    cfg = SimpleNamespace(polarity=0)
    for index, (a, v) in enumerate([(0, 0)] + list(zip(steps[0::2], steps[1::2]))):
        reference.start_frame(cfg, pol, cfg, pol, False)
        reference.zone(0, pol, True, False, index == 0, a, v)
        reference.end_frame()
    st = reference.state[0]
    shift = 0
    while not all(-(1 << 23) <= (x >> shift) < (1 << 23) for x in (st.sav, st.saa, st.svv)):
        shift += 1
    return st.sav >> shift, st.saa >> shift, st.svv >> shift, st


def rho2_cases(rng):
    """Input steps (a1, v1, a2, v2) of a zone for two updates at K 1: one case whose test ends
    on an exact tie, c^2 * 256 = RHO2 * pa * pv, with its RHO2, and pairs of cases with an
    average near 2^46 on either side of that RHO2, one passing and one failing."""
    tie = None
    while tie is None:
        steps = [rng.randrange(-12, 13) for _ in range(4)]
        c, pa, pv, st = zone_terms(1, steps)
        if c and pa > 0 and pv > 0 and (c * c * 256) % (pa * pv) == 0:
            rho2 = c * c * 256 // (pa * pv)
            if 16 <= rho2 <= 240:
                tie = (rho2, steps)
    rho2 = tie[0]
    pairs = []
    found = {}
    while len(pairs) < 4:
        steps = [rng.choice([-1, 1]) * rng.randrange(1 << 21, 1 << 23) for _ in range(4)]
        c, pa, pv, st = zone_terms(1, steps)
        if not (c and pa > 0 and pv > 0) or max(st.saa, st.svv) < (1 << 45):
            continue
        best = c * c * 256 // (pa * pv)
        if best == rho2:
            found["pass"] = steps
        elif best == rho2 - 1:
            found["fail"] = steps
        if len(found) == 2:
            pairs.append((found.pop("pass"), found.pop("fail")))
    return tie, pairs


def changed(bench, **fields):
    """A copy of the active frame group with the given polarity or frame fields changed."""
    cfg = copy.copy(bench.active)
    cfg.pol = copy.copy(cfg.pol)
    cfg.weight = list(cfg.weight)
    cfg.coef_swap = False
    for name, value in fields.items():
        if hasattr(cfg.pol, name) and name != "polarity":
            setattr(cfg.pol, name, value)
        else:
            setattr(cfg, name, value)
    return cfg


def signs(wrong, size=5000):
    """Deviations of a frame: zones in wrong get ea and ev of opposite signs, the others the same
    sign. Callers alternate the size from frame to frame so the inputs stay bounded."""
    ea, ev = [], []
    for z in range(ZONES):
        ea.append(size)
        ev.append(-size if z in wrong else size)
    return ea, ev


def verdicts(bench, wrong, size=4000):
    """Deviations that make the zones in wrong wrong and every other zone right for the
    polarity it has now (REF_SIGN 0: right when the covariance has the sign of the zone's bit)."""
    vector = bench.polarity.vector
    negated = {z for z in range(ZONES) if (vector >> z) & 1}
    return signs(negated ^ set(wrong), size)


@cocotb.test()
async def test_polarity_runs(dut):
    """Runs of wrong frames at K 0 (every update tested) and HOLD 255: an unbroken run flips its
    zone at the 255th wrong frame; a run broken by one right frame starts again; frames below
    threshold inside a run and frames with zero covariance leave the count; a run that
    completes after the lock phase raises a disagreement instead of a flip. Then HOLD 1, where
    every wrong frame decides, and HOLD 0, which acts as 1."""
    pol = PolSettings(auto=ALL, k=0, lock_len=300, hold=255, rho2=200, floor=0)
    bench, frame = await start_deviations(dut, 61, pol)
    await bench.settle()
    wrong_zones = {0, 1, 2, 4, 6, 9}
    for step in range(1, 380):
        sign = 1 if step % 2 else -1
        wrong = set(wrong_zones)
        if step == 100:
            wrong.discard(1)
        ea, ev = signs(wrong, 5000 * sign)
        if step % 7 == 0:
            ev[4] = 0
        below = [False] * ZONES
        if 50 <= step < 60:
            below[2] = True
        bench.queue_deviations(frame, None, ea, ev, below)
        frame += 1
        if step % 20 == 0:
            await bench.settle()
    await bench.settle()
    decided = {}
    for f in range(frame):
        for z, flip in bench.outcomes[f].events:
            decided.setdefault(z, []).append((f, flip))
    dut._log.info(f"decisions (frame, flip) per zone: {decided}")
    assert decided[0][0] == (255, 1), decided[0]
    assert decided[1][0] == (355, 0), decided[1]
    assert decided[2][0] == (265, 1), decided[2]
    assert 3 not in decided

    # HOLD 1 and then HOLD 0 with no lock phase: every wrong test raises a disagreement
    for hold in (1, 0):
        bench.queue_deviations(frame, changed(bench, hold=hold, lock_len=0), *signs({5, 7}))
        frame += 1
        for step in range(6):
            sign = 1 if step % 2 else -1
            bench.queue_deviations(frame, None, *signs({5, 7}, 5000 * sign))
            frame += 1
        await bench.settle()
        fires = [(f, z, flip) for f in range(frame - 6, frame)
                 for z, flip in bench.outcomes[f].events]
        assert not any(flip for _, _, flip in fires), f"HOLD {hold}: {fires}"
        assert sum(1 for _, z, _ in fires if z in (5, 7)) == 12, f"HOLD {hold}: {fires}"
    finish(bench, frame)


@cocotb.test()
async def test_polarity_hold_lowered(dut):
    """HOLD lowered below a running count inside the lock phase, at K 0 so every update is
    tested. Zones 3 and 9 give six wrong frames at HOLD 10, and a commit then lowers HOLD to 3
    and changes nothing else. Zone 3 is below threshold in the commit frame and has a zero
    covariance in the next, so neither frame decides, and its next wrong frame flips it with
    w = 7. Zone 9 is right in the commit frame, which clears its count, so it flips only at its
    third wrong frame after that."""
    pol = PolSettings(auto=ALL, k=0, lock_len=1000, hold=10, rho2=128, floor=0)
    bench, frame = await start_deviations(dut, 141, pol)
    await bench.settle()
    start = frame
    counts = {3: [], 9: []}
    seen = []
    effective = []

    async def step(wrong, new=None, below=(), flat=()):
        nonlocal frame
        if new is not None:
            await bench.group_taken()
        ea, ev = verdicts(bench, wrong, 4000 * (-1) ** frame)
        for z in flat:
            ev[z] = 0
        outcome = bench.queue_deviations(frame, new, ea, ev, [z in below for z in range(ZONES)])
        for z in counts:
            counts[z].append(bench.polarity.state[z].w)
        await bench.drain()
        seen.append(list(bench.seen_events))
        effective.append(int(dut.o_pol_effective.value))
        bench.check_events()
        frame += 1
        return outcome

    # six wrong frames at HOLD 10
    for _ in range(6):
        await step({3, 9})

    # HOLD 3, zone 3 below threshold and then with a zero covariance, zone 9 right
    lowered = await step(set(), changed(bench, hold=3), below={3})
    untested = await step({9}, flat={3})

    # wrong frames at the lowered HOLD
    await step({3, 9})
    await step({9})
    await step(set())

    outcomes = [bench.outcomes[f] for f in range(start, frame)]
    events = [(f - start, z, flip) for f in range(start, frame) for z, flip in
              bench.outcomes[f].events]
    dut._log.info(f"w of zone 3 {counts[3]}, zone 9 {counts[9]}, decisions (frame after the "
                  f"first test, zone, flip) {events}, event port per frame {seen}")
    finish(bench, frame)
    assert all(o.lock for o in outcomes), [o.lock for o in outcomes]
    assert counts[3][:8] == [1, 2, 3, 4, 5, 6, 6, 6], counts[3]
    assert counts[9][:7] == [1, 2, 3, 4, 5, 6, 0], counts[9]
    assert 3 not in lowered.decisions and lowered.decisions[9].reason == "right"
    assert untested.decisions[3].reason == "zero covariance", untested.decisions[3]
    assert events == [(8, 3, 1), (9, 9, 1)], f"reference decisions {events}"
    assert seen == [[]] * 8 + [[(3, 1)], [(9, 1)], []], f"event port per frame {seen}"
    assert all((e >> 3 & 1) == 0 for e in effective[:8]) and effective[8] >> 3 & 1, \
        f"zone 3 effective polarity per frame {[e >> 3 & 1 for e in effective]}"
    assert all((e >> 9 & 1) == 0 for e in effective[:9]) and effective[9] >> 9 & 1, \
        f"zone 9 effective polarity per frame {[e >> 9 & 1 for e in effective]}"


@cocotb.test()
async def test_polarity_commits(dut):
    """Commits against the reference: POLARITY and AUTO changed in the frame after a flip (the
    commit wins), a flip kept where the commit changes another zone, a disagreement after the
    lock phase, a re-arm that starts a new lock phase and clears the learning window, REARM left
    set so a later commit re-arms again, LEN cut below the lock count, a zone disabled and
    enabled again while LEN is raised after the lock phase has ended, and an abort followed by a
    new scan."""
    pol = PolSettings(auto=ALL, k=0, lock_len=40, hold=2, rho2=128, floor=0)
    bench, frame = await start_deviations(dut, 71, pol, polarity=0x0100)
    for step in range(2):
        bench.queue_deviations(frame, None, *verdicts(bench, {3, 4, 5, 9}, 4000 * (-1) ** step))
        frame += 1
    await bench.settle()
    flipped = bench.outcomes[frame - 1].flips
    assert flipped == 0b1000111000, f"flips {flipped:#x}"

    # the commit of the frame after the flips: zone 3 takes POLARITY, zone 4 leaves automatic
    # polarity and takes POLARITY, zones 5 and 9 keep their flips
    meet = changed(bench, polarity=0x0108, auto=ALL & ~(1 << 4))
    outcome = bench.queue_deviations(frame, meet, *verdicts(bench, set()))
    frame += 1
    assert outcome.vector & 0b1000111000 == 0b1000101000, f"vector {outcome.vector:#x}"
    await bench.settle()

    # past the lock phase: a disagreement, no flip
    while bench.polarity.lock_count < 40:
        bench.queue_deviations(frame, None, *verdicts(bench, set(), 4000 * (-1) ** frame))
        frame += 1
    for _ in range(3):
        bench.queue_deviations(frame, None, *verdicts(bench, {6}, 4000 * (-1) ** frame))
        frame += 1
    await bench.settle()
    assert any(bench.outcomes[f].disagree >> 6 & 1 for f in range(frame - 3, frame))
    assert not any(bench.outcomes[f].flips for f in range(frame - 3, frame))

    # re-arm: a new lock phase from the stamped frame, zone 6 locks
    outcome = bench.queue_deviations(frame, changed(bench, rearm=1), *verdicts(bench, {6}))
    frame += 1
    assert outcome.lock and outcome.rearm
    for _ in range(3):
        bench.queue_deviations(frame, None, *verdicts(bench, {6}, 4000 * (-1) ** frame))
        frame += 1
    await bench.settle()
    assert any(bench.outcomes[f].flips >> 6 & 1 for f in range(frame - 4, frame))

    # REARM still set: another commit re-arms again; then LEN cut below the count
    for _ in range(5):
        bench.queue_deviations(frame, None, *verdicts(bench, set(), 4000 * (-1) ** frame))
        frame += 1
    weights = list(bench.active.weight)
    weights[2] ^= 0x10
    await bench.group_taken()
    outcome = bench.queue_deviations(frame, changed(bench, weight=weights),
                                     *verdicts(bench, set()))
    frame += 1
    assert outcome.rearm and bench.polarity.lock_count == 1
    for _ in range(4):
        bench.queue_deviations(frame, None, *verdicts(bench, set(), 4000 * (-1) ** frame))
        frame += 1
    await bench.group_taken()
    outcome = bench.queue_deviations(frame, changed(bench, rearm=0, lock_len=3),
                                     *verdicts(bench, {10}))
    frame += 1
    assert not outcome.lock
    await bench.settle()

    # zone 8 disabled and enabled again: its first valid cod clears it, its polarity stays, and
    # LEN raised after the lock phase has ended opens none, so its wrong frames disagree
    kept = bench.polarity.vector >> 8 & 1
    bench.queue_deviations(frame, changed(bench, zone_enable=ALL & ~(1 << 8)),
                           *verdicts(bench, {8}))
    frame += 1
    bench.queue_deviations(frame, None, *verdicts(bench, {8}, -4000))
    frame += 1
    await bench.group_taken()
    outcome = bench.queue_deviations(frame, changed(bench, zone_enable=ALL, lock_len=1000),
                                     *verdicts(bench, {8}))
    frame += 1
    assert outcome.vector >> 8 & 1 == kept and not outcome.lock
    for _ in range(4):
        bench.queue_deviations(frame, None, *verdicts(bench, {8}, 4000 * (-1) ** frame))
        frame += 1
    await bench.settle()
    assert any(bench.outcomes[f].disagree >> 8 & 1 for f in range(frame - 4, frame))
    assert not any(bench.outcomes[f].flips for f in range(frame - 5, frame))

    # abort and a new scan: the vector is POLARITY again
    bench.queue_new_scan(frame, changed(bench, polarity=0x00F0))
    frame += 1
    outcome = bench.queue_deviations(frame, None, *verdicts(bench, set()))
    frame += 1
    assert outcome.vector == 0x00F0 and outcome.lock
    for _ in range(3):
        bench.queue_deviations(frame, None, *verdicts(bench, {0}, 4000 * (-1) ** frame))
        frame += 1
    await bench.settle()
    finish(bench, frame)


@cocotb.test()
async def test_polarity_random(dut):
    """Random frame groups every few frames (zones taking part, K 0 to 3, HOLD 0 to 5, lock
    lengths, RHO2, floors, the reference sign, re-arms, POLARITY and zone enables), aborts,
    below-threshold zones, random sections and breathing cods with random signs and noise,
    against the reference frame by frame."""
    def first(bench):
        return bench.config(PolSettings(auto=ALL, k=2, lock_len=30, hold=2, rho2=100, floor=100),
                            sections=2, baseline=3)

    bench, cfg = await start_bench(dut, 81, first)
    rng = bench.rng
    zone_signs = [rng.choice([1, -1]) for _ in range(ZONES)]
    noise = [rng.choice([50, 400, 3000]) for _ in range(ZONES)]
    frame = 0
    new = cfg
    for step in range(220):
        roll = rng.random()
        if step and roll < 0.03:
            bench.queue_abort(frame, None)
            frame += 1
            continue
        if step and roll < 0.2:
            pol = PolSettings(auto=rng.getrandbits(ZONES) | rng.choice([0, ALL]),
                              rearm=int(rng.random() < 0.3), ref_sign=rng.getrandbits(1),
                              k=rng.randrange(4), lock_len=rng.choice([0, 5, 20, 100]),
                              hold=rng.randrange(6), rho2=rng.randrange(256),
                              floor=rng.choice([0, 100, 10000, rng.getrandbits(32)]))
            new = changed(bench, polarity=rng.getrandbits(ZONES) if rng.random() < 0.3
                          else bench.active.polarity,
                          zone_enable=ALL if rng.random() < 0.7 else rng.getrandbits(ZONES),
                          sections=rng.randrange(5))
            new.pol = pol
        if rng.random() < 0.05:
            zone_signs[rng.randrange(ZONES)] *= -1
        cods, cod_ys = [], []
        phase = math.sin(2 * math.pi * frame / 9.0)
        for z in range(ZONES):
            cods.append(int(20000 * z + zone_signs[z] * 2000 * phase + rng.gauss(0, noise[z])))
            cod_ys.append(int(-9000 * z + 2000 * phase + rng.gauss(0, noise[z])))
        if new is not None:
            await bench.group_taken()
        bench.queue_frame(frame, new, cods=cods, cod_ys=cod_ys,
                          below=[rng.random() < 0.08 for _ in range(ZONES)])
        new = None
        frame += 1
        if step % 10 == 9:
            await bench.settle()
    await bench.settle()
    made = sum(1 for f in bench.outcomes.values() for d in f.decisions.values() if d.made)
    fired = sum(len(f.events) for f in bench.outcomes.values())
    reasons = {}
    for f in bench.outcomes.values():
        for d in f.decisions.values():
            reasons[d.reason] = reasons.get(d.reason, 0) + 1
    dut._log.info(f"{made} tests made, {fired} decisions, outcomes {reasons}")
    finish(bench, frame)
    assert fired and all(reasons.get(r) for r in ("floor", "rho2", "right", "wrong", "warm-up"))


@cocotb.test()
async def test_polarity_reset(dut):
    """Reset while zones are in the polarity pipeline, then a new scan whose first result comes
    in the first cycle after the reset, against a fresh reference: the vector is POLARITY, and
    no state survives the reset."""
    pol = PolSettings(auto=ALL, k=0, lock_len=100, hold=1, rho2=64, floor=0)
    bench, frame = await start_deviations(dut, 91, pol, polarity=0x5A5A)
    for _ in range(3):
        bench.queue_deviations(frame, None, *signs({1, 2, 3}, 4000 * (-1) ** frame))
        frame += 1
    await bench.settle()
    assert not bench.errors, bench.errors[0]
    bench.queue_deviations(frame, None, *signs({4, 5}, 4000))
    for _ in range(14):
        await RisingEdge(dut.i_clk)
    assert int(dut.g_auto.u_polarity.o_busy.value), "no zone in the polarity pipeline"
    for task in bench.tasks:
        task.cancel()
    dut.i_rst_n.value = 0
    dut.i_res_valid.value = 0
    dut.i_rate_valid.value = 0
    dut.i_coef_wr_valid.value = 0
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    def again(fresh):
        fresh.epoch = 0
        return fresh.config(pol, baseline=0, polarity=0x0F0F)

    fresh, cfg = await start_bench(dut, 92, again, reset=False)
    fresh.queue_deviations(0, cfg)
    for f in range(1, 6):
        fresh.queue_deviations(f, None, *signs({6, 7}, 4000 * (-1) ** f))
    await fresh.settle()
    assert fresh.outcomes[0].vector == 0x0F0F
    assert any(fresh.outcomes[f].flips for f in range(1, 6))
    finish(fresh, 6)


@cocotb.test()
async def test_polarity_latency_every_rate(dut):
    """The added conditioning latency at 16 zones for every section count, with results back to
    back and one every third cycle (the total-body divider rate). Frames of every zone enabled
    and not below threshold, automatic polarity off and then on in every zone with K 0, so every
    zone is updated and tested in every frame. Fails if automatic polarity adds more than 20
    cycles from the first result of a frame to its frame sample in any case."""
    bench, frame, added = await added_latency(dut, 33, periods=(1, 3), frames=6)
    finish(bench, frame)
    over = {case: cycles for case, cycles in added.items() if cycles > 20}
    assert not over, f"more than 20 cycles added, (result period, sections): cycles {over}"


@cocotb.test()
async def test_polarity_no_second_lock(dut):
    """Once the lock phase has ended, the polarity is held for the rest of the scan, and only a
    commit with REARM starts a new lock phase. LEN 4 ends the lock phase at frame 4; at frame 8 a
    commit raises LEN to 1,000 with REARM clear and zone 3 gives a wrong frame at HOLD 1, and
    three right frames follow. Expected: a disagreement of zone 3 and no flip, so its polarity
    stays as it was."""
    pol = PolSettings(auto=ALL, k=0, lock_len=4, hold=1, rho2=128, floor=0)
    bench, frame = await start_deviations(dut, 101, pol)
    for _ in range(7):
        bench.queue_deviations(frame, None, *verdicts(bench, set(), 4000 * (-1) ** frame))
        frame += 1
    await bench.settle()
    assert not bench.outcomes[frame - 1].lock
    before = int(dut.o_pol_effective.value) >> 3 & 1

    await bench.group_taken()
    bench.queue_deviations(frame, changed(bench, lock_len=1000), *verdicts(bench, {3}))
    frame += 1
    for _ in range(3):
        bench.queue_deviations(frame, None, *verdicts(bench, set(), 4000 * (-1) ** frame))
        frame += 1
    await bench.drain()
    seen = list(bench.seen_events)
    bench.check_events()
    after = int(dut.o_pol_effective.value) >> 3 & 1
    locks = [int(bench.outcomes[f].lock) for f in range(frame - 4, frame)]
    dut._log.info(f"decisions after the LEN commit (zone, flip): {seen}, lock flags {locks}, "
                  f"zone 3 polarity {before} before, {after} after")
    finish(bench, frame)
    assert not any(flip for _, flip in seen), f"flip after the lock phase ended: {seen}"
    assert after == before, "zone 3 changed its polarity after the lock phase ended"


@cocotb.test()
async def test_polarity_rho2_truncated_variance(dut):
    """The rho^2 test compares the squared correlation coefficient with RHO2 / 256. Zone 3 gets
    axial steps of +-2^21 and transaxial steps of +-700 in a pattern uncorrelated with them
    (period 4 against period 2), with BASELINE 0, K 2, RHO2 255, POL_FLOOR 1,000 and HOLD 1. Both
    variances are above the floor and the exact r^2 of the averages stays below 0.2, so no test
    may pass. Fails where the common shift truncates Svv to 0 and the test passes anyway."""
    auto = 1 << 3
    pol = PolSettings(auto=auto, k=2, lock_len=1000, hold=1, rho2=255, floor=1000)

    def first(bench):
        return bench.config(pol, baseline=0)

    bench, cfg = await start_bench(dut, 111, first)
    pattern = (700, 700, -700, -700)
    frames = 24
    for frame in range(frames):
        steps_a = [0] * ZONES
        steps_v = [0] * ZONES
        steps_a[3] = (1 << 21) if frame % 2 else -(1 << 21)
        steps_v[3] = pattern[frame % 4]
        bench.queue_steps(frame, cfg if frame == 0 else None, steps_a, steps_v)
    await bench.drain()
    seen = list(bench.seen_events)
    bench.check_events()
    passed = []
    for frame in range(frames):
        decision = bench.outcomes[frame].decisions.get(3)
        if decision is not None and decision.made:
            passed.append((frame, decision.shift, decision.terms))
    state = bench.polarity.state[3]
    r2 = state.sav ** 2 / (state.saa * state.svv)
    dut._log.info(f"zone 3: tests passed (frame, shift, (c, pa, pv)) {passed}, decisions on "
                  f"the event port {seen}, r^2 of the last averages {r2:.5f}")
    finish(bench, frames)
    assert r2 < 0.2
    assert not seen, f"{len(seen)} decisions for a zone with r^2 below 0.2 at RHO2 255: {seen}"


@cocotb.test()
async def test_polarity_lock_done(dut):
    """The lock-done flag at K 0 and HOLD 1, where zone 3 gives a wrong frame after every change
    and its decision shows whether the frame is in a lock phase. LEN 4: the lock phase ends, a
    commit raising LEN to 1,000 opens none, AUTO taken to 0 and back keeps the flag, and a re-arm
    clears it, so zone 3 flips again until L reaches 4. A new scan with AUTO 0 for six frames and LEN 10: enabling
    automatic polarity at L 6 still locks and the lock ends at L 10. A new scan with LEN 0: the
    first frame sets the flag, and LEN raised in the next frame opens no lock phase."""
    pol = PolSettings(auto=ALL, k=0, lock_len=4, hold=1, rho2=128, floor=0)

    def first(bench):
        return bench.config(pol, baseline=0)

    bench, cfg = await start_bench(dut, 121, first)
    frame = 0

    async def frames(count, wrong=(), new=None):
        nonlocal frame
        if new is not None:
            await bench.settle()
            await bench.group_taken()
        outcomes = []
        for index in range(count):
            outcomes.append(bench.queue_deviations(
                frame, new if index == 0 else None,
                *verdicts(bench, set(wrong) if index == 0 else set(), 4000 * (-1) ** frame)))
            frame += 1
        await bench.settle()
        return outcomes

    def flipped(outcomes, zone=3):
        return any(o.flips >> zone & 1 for o in outcomes)

    def disagreed(outcomes, zone=3):
        return any(o.disagree >> zone & 1 for o in outcomes)

    # lock phase of frames 0 to 3, then LEN raised after its end
    outcomes = [bench.queue_deviations(frame, cfg)]
    frame += 1
    outcomes += await frames(7)
    assert [o.lock for o in outcomes] == [True] * 4 + [False] * 4, [o.lock for o in outcomes]
    outcomes = await frames(3, {3}, changed(bench, lock_len=1000))
    assert not any(o.lock for o in outcomes), "LEN raised after the lock phase opened another"
    assert disagreed(outcomes) and not flipped(outcomes)

    # AUTO to 0 and back leaves the flag set
    outcomes = await frames(2, (), changed(bench, auto=0))
    assert not any(o.lock for o in outcomes)
    outcomes = await frames(3, {3}, changed(bench, auto=ALL))
    assert not any(o.lock for o in outcomes), "AUTO enabled again reopened the lock phase"
    assert disagreed(outcomes) and not flipped(outcomes)

    # a re-arm with LEN 4 again clears the flag: a lock phase from the stamped frame
    outcomes = await frames(3, {3}, changed(bench, rearm=1, lock_len=4))
    assert outcomes[0].rearm and all(o.lock for o in outcomes)
    assert flipped(outcomes) and not disagreed(outcomes)
    outcomes = await frames(1, {3}, changed(bench, rearm=0))
    assert outcomes[0].lock and not outcomes[0].rearm and flipped(outcomes)
    outcomes = await frames(2)
    assert not any(o.lock for o in outcomes), "the lock phase after the re-arm went past LEN"

    # new scan, AUTO 0 for six frames with LEN 10: those frames leave the flag clear
    bench.queue_new_scan(frame, changed(bench, auto=0, lock_len=10, polarity=0))
    frame += 1
    outcomes = await frames(6)
    assert not any(o.lock for o in outcomes)
    outcomes = await frames(4, {3}, changed(bench, auto=ALL))
    assert all(o.lock for o in outcomes), "AUTO enabled at L 6 below LEN 10 did not lock"
    assert flipped(outcomes)
    outcomes = await frames(2)
    assert not any(o.lock for o in outcomes), "the lock phase went past L 10"
    outcomes = await frames(3, {3}, changed(bench, lock_len=1000))
    assert not any(o.lock for o in outcomes) and disagreed(outcomes) and not flipped(outcomes)

    # new scan with LEN 0: no lock phase, and the flag is set after the first frame
    bench.queue_new_scan(frame, changed(bench, lock_len=0, polarity=0))
    frame += 1
    outcomes = await frames(1)
    assert not outcomes[0].lock
    outcomes = await frames(3, {3}, changed(bench, lock_len=1000))
    assert not any(o.lock for o in outcomes), "LEN raised after a frame at LEN 0 opened a lock"
    assert disagreed(outcomes) and not flipped(outcomes)
    finish(bench, frame)


@cocotb.test()
async def test_polarity_variance_guard(dut):
    """The guard on the shifted variances at its edge, with BASELINE 0 and K 0, so one update
    after the clear gives Saa = ea^2, Svv = ev^2 and Sav = ea*ev, and every pair has opposite
    signs (a wrong frame at r^2 = 1, HOLD 1). With a shift s > 0 a test is made only when pa and
    pv both reach 2^12: pa or pv at 2^12 - 1 and 2^12 after shifts of 14 and 23, small variances
    after a shift of 1, and at s = 0 variances far below 2^12 that are tested."""
    pol = PolSettings(auto=ALL, k=0, lock_len=1000, hold=1, rho2=255, floor=0)

    def first(bench):
        return bench.config(pol, baseline=0)

    bench, cfg = await start_bench(dut, 131, first)
    cases = [
        (8191, -(1 << 18), 14, "truncated variance"),      # pa = 4095
        (8192, -(1 << 18), 14, "wrong"),                   # pa = 4096
        (-(1 << 18), 8191, 14, "truncated variance"),      # pv = 4095
        (-(1 << 18), 8192, 14, "wrong"),                   # pv = 4096
        (185363, -BIG, 23, "truncated variance"),          # pa = 4095
        (185364, -BIG, 23, "wrong"),                       # pa = 4096
        (-BIG, 185363, 23, "truncated variance"),          # pv = 4095
        (-BIG, 185364, 23, "wrong"),                       # pv = 4096
        (90, -3000, 1, "truncated variance"),              # pa = 4050
        (91, -3000, 1, "wrong"),                           # pa = 4140
        (-3000, 90, 1, "truncated variance"),
        (3, -2000, 0, "wrong"),                            # pa = 9, exact
        (-2000, 3, 0, "wrong"),                            # pv = 9, exact
        (1, -1, 0, "wrong"),
        (-(1 << 23), 1 << 12, 24, "truncated variance"),   # pv = 1
        (65535, -65535, 9, "wrong"),
    ]
    frame = 0
    bench.queue_steps(frame, cfg, [0] * ZONES, [0] * ZONES)
    frame += 1
    outcome = bench.queue_steps(frame, None, [a for a, _, _, _ in cases],
                                [v for _, v, _, _ in cases])
    frame += 1
    for z, (a, v, shift, reason) in enumerate(cases):
        decision = outcome.decisions[z]
        assert (decision.reason, decision.shift) == (reason, shift), \
            f"zone {z} ({a}, {v}): reference gives {decision.reason} at shift {decision.shift}"
    await bench.settle()
    want = {z for z, case in enumerate(cases) if case[3] == "wrong"}
    assert {z for z in range(ZONES) if outcome.flips >> z & 1} == want, f"{outcome.flips:#x}"
    finish(bench, frame)
