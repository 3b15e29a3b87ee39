import copy
import dataclasses
import random as random_module

import pyuvm

from env.polarity import (ALL_ZONES, LOCK_FOREVER, load_transaxial_table, pol_ctrl, polarity_regs,
                          record_polarity)
from env.uvm import stimulus_seed
from model import config
from model.frame_path import MODE_EQUAL, REJECT_LEARNING
from model.polarity import (COARSE, FLOOR, MADE, RHO_FRACTION, SHIFTED_MIN, WARMING, WEAK, ZERO,
                            Correlation, common_shift)
from phantom import Phantom, coefficients, directed, polarity_sources
from test_frame import AGREEMENT_TARGET, TwinFramePath
from test_gating import GatingTest, gating_ctrl, prediction_model
from test_trace import TraceTest

# zones whose activity moves axially against the anterior-posterior motion, so their true
# polarity is 1 with REF_SIGN 0
OPPOSITE = (1, 2, 5, 8, 11, 14)
PERIOD = 12.0
RATE = 16.0
RANDOMS = 0.1
AP_MOTION = 240.0
ZONE_SPAN = 4096
PLAIN_COUNT = 8
WEIGHT = 512


def bits(zones):
    return sum(1 << z for z in zones)


def zone_list(mask):
    return [z for z in range(16) if (mask >> z) & 1]


class PolarityTest(TraceTest, GatingTest):
    """Total-body scans with automatic polarity: a transaxial table on a line in y, phantom
    zones that move in y with the breath, histogram gating with prediction, and every record
    kept in a ring that is never released."""

    frame_path_factory = TwinFramePath
    ready = 1.0
    delay = (0, 6)
    max_cycles = 1_500_000
    slots = 1024

    async def load_transaxial(self):
        self.transaxial = await load_transaxial_table(self.bench)

    async def setup(self, regs, model=True):
        await self.load_transaxial()
        if model:
            await self.program_model(prediction_model())
        words = self.filter_words()
        await self.program(regs, coefs=words)
        await self.setup_trace(slots=self.slots)

    def filter_words(self):
        return coefficients.quantize(coefficients.design("butter_low", 2))

    def scan_regs(self, polarity=0, **fields):
        regs = self.gating_regs(count=4, mode=MODE_EQUAL, window=32, delay=2, FRAME_LEN=1,
                                POLARITY=polarity)
        for z in range(16):
            regs[f"WEIGHT{z}"] = WEIGHT
        regs.update(fields)
        return regs

    def polarity_phantom(self, frames, seed, opposite=OPPOSITE, still=(), start_tag=0,
                         **extra):
        sources = polarity_sources(self.table, self.zones, RATE * self.zones, RANDOMS,
                                   opposite=set(opposite), still=set(still),
                                   ap_motion=AP_MOTION)
        return Phantom(self.table, periods=frames, seed=seed, zones=self.zones,
                       rate=RATE * self.zones, sources=sources, transaxial=self.transaxial,
                       period=PERIOD, start_tag=start_tag, **extra)

    # results

    def records(self, frames):
        """(polarity vector, disagreement bits) of each frame from the records in host memory,
        slot k holding frame k of the first scan of the ring."""
        seen = []
        for k in range(len(frames)):
            seen.append(record_polarity(self.slot_words(k), self.zones))
        return seen

    def flips_of(self, frames):
        return [(f["closed"], zone_list(f["flips"])) for f in frames if f["flips"]]

    def lock_end(self, frames):
        return next((k for k, f in enumerate(frames) if not f["lock"]), len(frames))

    async def read_polarity_registers(self):
        bench = self.bench
        values = {}
        for name in ("POL_EFFECTIVE", "CNT_POL_FLIP", "CNT_POL_DISAGREE"):
            values[name] = await bench.read_exact(name)
        values["POL_DISAGREE"] = await bench.read("POL_DISAGREE")
        values["IRQ_STATUS"] = await bench.read("IRQ_STATUS")
        return values

    def check_records(self, frames):
        """The polarity bits of every record in memory against the model's vector."""
        seen = self.records(frames)
        for k, (f, (vector, disagree)) in enumerate(zip(frames, seen)):
            self.bench.check((vector, disagree) == (f["polarity"], f["disagree"]),
                             f"record {k}: polarity {vector:04x} disagreement {disagree:04x}, "
                             f"model {f['polarity']:04x} {f['disagree']:04x}")
        return seen

    def window_clears(self, frames):
        """Frames at which the learning window was emptied after it had held frames."""
        clears = []
        for k in range(1, len(frames)):
            if frames[k]["window"] < frames[k - 1]["window"] or (
                    frames[k]["window"] <= 1 and frames[k - 1]["window"] > 1):
                clears.append(k)
        return clears


@pyuvm.test()
class test_lock_phantom(PolarityTest):
    """A phantom scan whose zones 1, 2, 5, 8, 11 and 14 move axially against the
    anterior-posterior motion, with axial and AP drift of opposite signs that alternate from
    zone to zone. The scan starts with POLARITY wrong in zones 2, 3, 5, 8, 11 and 14. Every
    zone takes part, the lock phase is 60 frames, K 4, HOLD 4 and rho^2 40/256."""

    seed = 71
    length = 200
    lock = 60

    async def run(self):
        bench = self.bench
        truth = bits(OPPOSITE)
        start = bits((1, 3))
        regs = self.scan_regs(polarity=start, **polarity_regs(ALL_ZONES, k=4, length=self.lock,
                                                              hold=4, rho2=40))
        await self.setup(regs)
        phantom = self.polarity_phantom(self.length, stimulus_seed(self.seed))
        await self.start_scan()
        self.send(phantom.beats(self.lanes, single=0.1))
        frames = await self.finish(self.length - 1)
        await self.settle()
        registers = await self.read_polarity_registers()
        seen = self.check_records(frames)

        lock_end = self.lock_end(frames)
        flips = self.flips_of(frames)
        for frame, zones in flips:
            self.log.info(f"flip decided in frame {frame}, zones {zones}")
        agreement, misses = self.agreement(frames)
        self.log.info(f"lock phase frames 0 to {lock_end - 1}, vector after it "
                      f"{frames[lock_end]['polarity']:04x}, true {truth:04x}, started "
                      f"{start:04x}; gates equal to the float model in {100 * agreement:.2f}% "
                      f"of {len(frames)} frames ({len(misses)} misses)")

        # locked within the lock phase to the phantom's truth, and kept
        wrong = [(k, vector) for k, (vector, _) in enumerate(seen[lock_end:], lock_end)
                 if vector != truth]
        assert lock_end == self.lock, f"lock phase ended at frame {lock_end}"
        assert not wrong, f"frames after the lock phase with a vector other than " \
                          f"{truth:04x}: {wrong[:6]}"
        assert all(frame < lock_end for frame, _ in flips), f"flip after the lock phase {flips}"
        flipped = {zone for _, zones in flips for zone in zones}
        assert flipped == set(zone_list(truth ^ start)), f"zones flipped {sorted(flipped)}"
        assert registers["POL_EFFECTIVE"] == truth and registers["CNT_POL_DISAGREE"] == 0
        assert registers["CNT_POL_FLIP"] == sum(len(zones) for _, zones in flips)
        assert registers["POL_DISAGREE"] == 0, "disagreement raised in a clean scan"

        # the window takes no frame in the lock phase and fills once after it
        learning = [k for k, f in enumerate(frames) if f["reject"] & REJECT_LEARNING]
        assert all(frames[k]["window"] == 0 for k in range(lock_end)), "window filled in lock"
        assert set(range(lock_end)) <= set(learning), "lock-phase frame not learning"
        assert not self.window_clears(frames), f"window cleared at {self.window_clears(frames)}"
        assert max(f["window"] for f in frames) == 32, "window never filled after the lock"
        assert agreement >= AGREEMENT_TARGET, f"float agreement {100 * agreement:.2f}%"


@pyuvm.test()
class test_noise_zone_floor(PolarityTest):
    """DR-24: zones 4, 9 and 14 have no anterior-posterior motion, so their transaxial signal
    is noise, and zone 14 moves axially against the others. The lock phase lasts the whole
    scan with K 4, HOLD 4 and rho^2 26/256, and the variance floor lies between the noise
    zones' Svv and the moving zones' Svv. The noise zones must never make a test or flip,
    and every other zone must lock to its true polarity."""

    seed = 72
    length = 160
    still = (4, 9, 14)
    floor = 240_000_000

    async def run(self):
        bench = self.bench
        truth = bits(set(OPPOSITE) - set(self.still))
        regs = self.scan_regs(polarity=0, **polarity_regs(ALL_ZONES, k=4, length=LOCK_FOREVER,
                                                          hold=4, rho2=26, floor=self.floor))
        await self.setup(regs)
        phantom = self.polarity_phantom(self.length, stimulus_seed(self.seed), still=self.still)
        unfloored = self.dry_run(phantom, dict(regs, POL_FLOOR=0))
        await self.start_scan()
        self.send(phantom.beats(self.lanes, single=0.1))
        frames = await self.finish(self.length - 1)
        await self.settle()
        registers = await self.read_polarity_registers()
        self.check_records(frames)

        outcomes = {z: {} for z in range(self.zones)}
        for f in frames:
            for zone, verdict in f["verdicts"].items():
                outcomes[zone][verdict.outcome] = outcomes[zone].get(verdict.outcome, 0) + 1
        for zone in self.still:
            self.log.info(f"noise zone {zone}: outcomes {outcomes[zone]}, without the floor "
                          f"{unfloored['outcomes'][zone]}")
        self.log.info(f"flips {self.flips_of(frames)}, without the floor "
                      f"{unfloored['flips']}; vector {registers['POL_EFFECTIVE']:04x}, "
                      f"true {truth:04x}")
        for zone in self.still:
            assert set(outcomes[zone]) <= {WARMING, FLOOR}, \
                f"noise zone {zone} made a test: {outcomes[zone]}"
            assert all(((f["polarity"] >> zone) & 1) == 0 for f in frames), \
                f"noise zone {zone} flipped"
        moving = [z for z in range(self.zones) if z not in self.still]
        assert all(outcomes[z].get(MADE, 0) > self.length // 2 for z in moving), \
            "a moving zone made too few tests above the floor"
        assert registers["POL_EFFECTIVE"] == truth, \
            f"vector {registers['POL_EFFECTIVE']:04x}, expected {truth:04x}"

        # the stimulus reaches past the floor: without it the noise zones make tests
        assert all(unfloored["outcomes"][z].get(MADE, 0) > 0 for z in self.still), \
            f"noise zones make no test even without the floor {unfloored['outcomes']}"

    def dry_run(self, phantom, regs):
        """The scan on a copy of the model with other frame-group values."""
        path = self.bench.model.frame_path
        host_u, path.host_u = path.host_u, None
        try:
            dry = copy.deepcopy(path)
        finally:
            path.host_u = host_u
        dry.host_u = lambda zone: 0
        dry.abort(None)
        model = self.bench.model
        active = dict(model.active)
        for name, value in regs.items():
            active[config.register_address(name)] = value
        cfg = config.decode_frame_config(active, model.coef_active, model.ring_table,
                                         zones=self.zones, xtal_table=model.xtal_table)
        outcomes = {z: {} for z in range(self.zones)}
        flips = []
        for k, events in enumerate(phantom.frame_events(1)):
            dry.close_frame(k, events, cfg)
            for zone, verdict in dry.last["verdicts"].items():
                outcomes[zone][verdict.outcome] = outcomes[zone].get(verdict.outcome, 0) + 1
            if dry.last["flips"]:
                flips.append((k, zone_list(dry.last["flips"])))
        return dict(outcomes=outcomes, flips=flips)


@pyuvm.test()
class test_disagree_rearm(PolarityTest):
    """The phantom of test_lock_phantom locks in a lock phase of 40 frames. From frame 80
    the activity of zones 8 and 11 moves with the AP motion and that of zone 3 against it, so
    the locked polarity is wrong there. Each must raise disagreements (sticky bit, counter,
    interrupt) and keep its polarity. A frame commit with REARM set then starts a new lock
    phase, in which the three zones flip to the new truth, and empties the learning window
    once."""

    seed = 73
    first = 80
    second = 120
    lock = 40
    rearm_after = 140

    async def run(self):
        bench = self.bench
        late = (1, 2, 3, 5, 14)
        truth, truth_late = bits(OPPOSITE), bits(late)
        pol = dict(k=4, length=self.lock, hold=4, rho2=40)
        regs = self.scan_regs(polarity=0, **polarity_regs(ALL_ZONES, **pol))
        await self.setup(regs)
        await bench.write("IRQ_ENABLE", 1 << config.IRQ_POLARITY, expect=0)
        early_scan = self.polarity_phantom(self.first, stimulus_seed(self.seed))
        late_scan = self.polarity_phantom(self.second, stimulus_seed(self.seed) + 500,
                                          opposite=late, start_tag=self.first)
        await self.start_scan()
        self.send(early_scan.beats(self.lanes, single=0.1))
        self.send_words(late_scan.words[1:], single=0.1)

        # re-arm once the disagreements have been raised
        await bench.until(lambda: len(bench.model.frame_path.history) >= self.rearm_after,
                          400_000, lambda: "scan never reached the re-arm", step=16)
        await self.program(dict(POL_CTRL=pol_ctrl(ALL_ZONES, k=4, rearm=True)))
        frames = await self.finish(self.first + self.second - 1)
        await self.settle()
        registers = await self.read_polarity_registers()
        self.check_records(frames)

        rearms = [k for k, f in enumerate(frames) if f["rearm"]]
        disagreements = [(f["closed"], zone_list(f["disagree"])) for f in frames
                         if f["disagree"]]
        flips = self.flips_of(frames)
        self.log.info(f"disagreements {disagreements}")
        self.log.info(f"flips {flips}, re-arm at frame {rearms}, window clears at "
                      f"{self.window_clears(frames)}, registers {registers}")
        assert len(rearms) == 1, f"re-arm frames {rearms}"
        rearm = rearms[0]
        second_lock = [k for k in range(rearm, len(frames)) if frames[k]["lock"]]
        assert second_lock == list(range(rearm, rearm + self.lock)), "second lock phase"

        # disagreements after the first lock phase, each keeping the vector
        raised = {zone for _, zones in disagreements for zone in zones}
        assert raised == set(zone_list(truth ^ truth_late)), f"zones disagreeing {raised}"
        assert all(self.lock <= frame < rearm for frame, _ in disagreements)
        assert all(f["polarity"] == truth for f in frames[self.lock:rearm + 1]), \
            "vector changed between the lock phases"
        assert all(not (self.lock <= frame < rearm) for frame, _ in flips), \
            f"flip outside a lock phase {flips}"
        assert frames[-1]["polarity"] == truth_late == registers["POL_EFFECTIVE"], \
            f"vector after the re-arm {registers['POL_EFFECTIVE']:04x}, true {truth_late:04x}"
        count = sum(len(zones) for _, zones in disagreements)
        assert registers["CNT_POL_DISAGREE"] == count
        assert registers["POL_DISAGREE"] == truth ^ truth_late
        assert registers["IRQ_STATUS"] >> config.IRQ_POLARITY & 1
        assert int(bench.dut.irq.value) == 1, "o_irq low with POLARITY raised and enabled"

        # the window empties once, at the re-arm, and takes no frame in either lock phase
        assert self.window_clears(frames) == [rearm], \
            f"window cleared at {self.window_clears(frames)}, re-arm at {rearm}"
        assert all(frames[k]["window"] == 0 for k in second_lock)

        # the sticky bits and the interrupt clear by W1C
        await bench.write("POL_DISAGREE", ALL_ZONES, expect=0)
        await bench.write("IRQ_STATUS", 1 << config.IRQ_POLARITY, expect=0)
        await bench.cycles(8)
        assert await bench.read_exact("POL_DISAGREE") == 0
        await bench.read("IRQ_STATUS")
        assert int(bench.dut.irq.value) == 0, "o_irq high after the W1C"


class DirectedTest(PolarityTest):
    """Scans of directed frames on the tables of phantom.directed, where every zone's cod and
    cod_y are placed exactly. BASELINE 0 makes a = cod(k) - cod(k - 1) and likewise v, no
    filter, fixed thresholds and the default model group."""

    max_cycles = 1_200_000
    slots = 1024

    async def load_transaxial(self):
        bench = self.bench
        for crystal, word in enumerate(directed.transaxial_words()):
            await bench.write(config.XTAL_BASE + 4 * crystal, word, expect=0)

    async def directed_setup(self, zones, wide=False):
        """zones: the zones that take part. wide gives zone 0 the whole axis, else zone z
        spans [4096 z, 4096 z + 4095]."""
        bench = self.bench
        self.rng_words = random_module.Random(self.seed)
        self.table = directed.ring_table(self.sizes.rings)
        await bench.load_ring_table(self.table)
        await self.load_transaxial()
        regs = self.regs(SECTIONS=0, BASELINE=0, MIN_COUNT=1, POLARITY=0, AXIAL_LO=0,
                         AXIAL_HI=0x1FFFF, GATE_CTRL=gating_ctrl(4, mode=0, delay=0, reject=0,
                                                                 pred=0),
                         ZONE_ENABLE=bits(zones))
        for z in range(16):
            lo, hi = ((0, 0x1FFFF) if wide else (ZONE_SPAN * z, ZONE_SPAN * z + ZONE_SPAN - 1))
            regs[f"ZONE_LO{z}"], regs[f"ZONE_HI{z}"] = lo, hi
            regs[f"WEIGHT{z}"] = 1024
        await self.setup_trace(slots=self.slots)
        return regs

    def words_of(self, frames, continuing=False):
        """Words of the frames after the last tag sent. A continuing stream leaves out its
        opening tag, so its first tag closes the open frame."""
        tag = self.bench.model.previous_tag
        start = 0 if tag is None else tag + (0 if continuing else 1)
        words = directed.frame_words(frames, start_tag=start)
        return words[1:] if continuing else words

    def plan_frames(self, plans, count=PLAIN_COUNT):
        """Event words of each frame from SignPlan positions of several zones."""
        frames = []
        for k in range(max(len(p.positions) for p in plans.values())):
            events = []
            for zone, plan in plans.items():
                spot = plan.positions[k] if k < len(plan.positions) else None
                if spot is not None:
                    events += directed.plain_events(spot[0], spot[1], count, self.rng_words)
            self.rng_words.shuffle(events)
            frames.append(events)
        return frames

    async def scan_frames(self, frames):
        """A scan of the frames, from the disabled block, drained. Returns its history."""
        bench = self.bench
        first = len(bench.model.frame_path.history)
        await self.start_scan()
        self.send_words(self.words_of(frames), single=0.1)
        await bench.drain()
        await bench.enable(False)
        return bench.model.frame_path.history[first:]


def sign_plans(symbols):
    plans = {}
    for zone, sequence in symbols.items():
        plan = directed.SignPlan(Correlation(), ZONE_SPAN * zone + ZONE_SPAN // 2)
        for symbol in sequence:
            plan.add(symbol)
        plans[zone] = plan
    return plans


@dataclasses.dataclass
class Edge:
    """One directed scan: zone 0 at three frames of chosen a and v, tested in the third at
    K 1, and a fourth frame below threshold that shows the resulting vector."""

    label: str
    values: tuple
    rho2: int = 0
    floor: int = 0
    polarity: int = 0
    ref_sign: int = 0
    outcome: str = MADE
    flip: bool = True
    margin: object = None
    largest: bool = False


EDGE_M = 274_000


def edge_cases():
    """The rho^2 test at its edge with every moment's top bit set at the largest common shift
    (23), the floor at its edges on either variance and at its largest value, a zero
    covariance and the two signs that make a test right."""
    solve = directed.solve_moments
    m = EDGE_M
    equal = solve(Correlation, common_shift, (16 * m, 16 * m, -15 * m))
    below = solve(Correlation, common_shift, (16 * m, 16 * m, -15 * m + 1))
    small_v = floor_values(equal, axial=False)
    small_a = floor_values(equal, axial=True)
    zero = (7_000_000, 0, 3_500_000, 3_000_000)
    svv = directed.two_updates(Correlation, *small_v).square_v
    saa = directed.two_updates(Correlation, *small_a).square_a

    # the shifted variance at 2^12 and one below, and the same with a and v swapped
    shifted = solve(Correlation, common_shift, (16 * m, SHIFTED_MIN, -100_000))
    shifted_below = solve(Correlation, common_shift, (16 * m, SHIFTED_MIN - 1, -100_000))
    return [
        Edge("rho^2 at the edge", equal, rho2=225, margin=0, largest=True),
        Edge("rho^2 one above", equal, rho2=226, outcome=WEAK, flip=False, margin="one step",
             largest=True),
        Edge("covariance one below", below, rho2=225, outcome=WEAK, flip=False, largest=True),
        Edge("right polarity", equal, rho2=225, polarity=1, flip=False, margin=0, largest=True),
        Edge("reference sign 1", equal, rho2=225, ref_sign=1, flip=False, margin=0,
             largest=True),
        Edge("Svv at the floor", small_v, floor=svv),
        Edge("Svv one below the floor", small_v, floor=svv + 1, outcome=FLOOR, flip=False),
        Edge("Saa at the floor", small_a, floor=saa),
        Edge("Saa one below the floor", small_a, floor=saa + 1, outcome=FLOOR, flip=False),
        Edge("largest floor", equal, floor=0xFFFF_FFFF),
        Edge("zero covariance", zero, polarity=1, outcome=ZERO, flip=False),
        Edge("pv at 2^12 after the shift", shifted, rho2=128),
        Edge("pv one below 2^12", shifted_below, rho2=128, outcome=COARSE, flip=False),
        Edge("pa at 2^12 after the shift", swap(shifted), rho2=128),
        Edge("pa one below 2^12", swap(shifted_below), rho2=128, outcome=COARSE, flip=False),
    ]


def swap(values):
    """The same moments with a and v exchanged."""
    a1, v1, a2, v2 = values
    return v1, a1, v2, a2


def floor_values(large, axial):
    """Values whose axial (axial True) or transaxial variance lies just under 2^32 while the
    other takes an eighth of the large values, with a negative covariance. The eighth keeps the
    common shift at 17, so the small variance stays above 2^12 after it and the test is made."""
    a1, v1, a2, v2 = (value // 8 for value in large)
    small = -40_000
    for step in range(4000):
        e = 60_000 + 25 * step
        if axial:
            values = (small, v1, -e + (small >> 1), v2)
        else:
            values = (a1, small, a2, e + (small >> 1))
        state = directed.two_updates(Correlation, *values)
        square = state.square_a if axial else state.square_v
        if 0xF000_0000 <= square < 0xFFFF_FFFF and state.cross < 0:
            return values
    raise ValueError("no floor values")


@pyuvm.test()
class test_edges_directed(DirectedTest):
    """DR-26, DR-24 and the shifted-variance limit at their edges, each in a scan of its own
    with zone 0 alone, HOLD 1 and the whole scan in the lock phase, so a test that is made and
    wrong flips the zone."""

    seed = 74

    async def run(self):
        bench = self.bench
        base = await self.directed_setup((0,), wide=True)
        await self.program(base)
        cases = edge_cases()
        failures = []
        for case in cases:
            a1, v1, a2, v2 = case.values
            axial = directed.cods([a1, a2], 0, directed.COD_TOP)
            lateral = directed.cods([v1, v2], directed.COD_Y_LOW, directed.COD_Y_TOP)
            frames = [directed.zone_events(x, y, self.rng_words) for x, y in zip(axial, lateral)]
            frames.append([])
            regs = dict(POLARITY=case.polarity, **polarity_regs(
                1, k=1, length=LOCK_FOREVER, hold=1, rho2=case.rho2, floor=case.floor,
                ref_sign=case.ref_sign))
            await self.program(regs)
            scan = await self.scan_frames(frames)
            vector = await bench.read_exact("POL_EFFECTIVE")
            await bench.read_exact("CNT_POL_FLIP")

            verdict = scan[2]["verdicts"].get(0)
            flipped = bool(scan[2]["flips"] & 1)
            self.log.info(f"{case.label}: a {a1} {a2}, v {v1} {v2}, verdict {verdict}, "
                          f"flip {flipped}, vector {vector:04x}")
            wanted_margin = case.margin
            if wanted_margin == "one step":
                wanted_margin = -(verdict.square_a * verdict.square_v)
            if verdict is None or verdict.outcome != case.outcome or flipped != case.flip:
                failures.append(f"{case.label}: model verdict {verdict}, flip {flipped}")
            elif wanted_margin is not None and verdict.margin != wanted_margin:
                failures.append(f"{case.label}: margin {verdict.margin}, not {wanted_margin}")
            elif case.largest and (verdict.shift != 23 or min(
                    verdict.square_a, verdict.square_v) < 1 << 22):
                failures.append(f"{case.label}: shift {verdict.shift}, not at the largest")
            if scan[3]["polarity"] != case.polarity ^ int(case.flip):
                failures.append(f"{case.label}: vector of frame 3 {scan[3]['polarity']:04x}")
        assert not failures, "; ".join(failures)


def run_of(wrong, right_at=None, gaps=None, gap_every=0):
    """Symbols of a zone: its first valid frame, then wrong frames (Sav < 0 with polarity 0),
    one right frame at right_at, and a gap symbol after every gap_every wrong frames."""
    symbols = ["f"]
    count = 0
    while count < wrong:
        if right_at is not None and count == right_at:
            symbols.append("+")
            right_at = None
            continue
        symbols.append("-")
        count += 1
        if gap_every and count % gap_every == 0 and count < wrong:
            symbols.append(gaps)
    return "".join(symbols)


@pyuvm.test()
class test_hold_and_k_ends(DirectedTest):
    """HOLD 255 at K 0 in four zones: a plain run of wrong frames, a run broken by one right
    frame, a run with below-threshold frames in it and a run with frames that make no test
    (Sav = 0) in it. Then K 15, where no test is made, followed by a commit of K 0 that
    tests at once with the means that K 15 left, and HOLD 0, which acts as 1."""

    seed = 75

    async def run(self):
        bench = self.bench
        hold = 255
        base = await self.directed_setup((0, 1, 2, 3))
        symbols = {0: run_of(hold + 8), 1: run_of(hold + 8, right_at=100),
                   2: run_of(hold, gaps="b", gap_every=10), 3: run_of(hold, gaps="0",
                                                                    gap_every=12)}
        length = max(len(s) for s in symbols.values()) + 1
        plans = sign_plans({z: s.ljust(length, "-") for z, s in symbols.items()})
        await self.program(dict(base, **polarity_regs(0xF, k=0, length=LOCK_FOREVER,
                                                      hold=hold)))
        long_scan = await self.scan_frames(self.plan_frames(plans))
        await bench.read_exact("POL_EFFECTIVE")
        await bench.read_exact("CNT_POL_FLIP")

        # a flip at the hold-th wrong frame of each run, none in the broken run
        flips = {z: [f["closed"] for f in long_scan if (f["flips"] >> z) & 1] for z in range(4)}
        wanted = {0: [hold], 1: [], 2: [hold + (hold - 1) // 10],
                  3: [hold + (hold - 1) // 12]}
        self.log.info(f"HOLD {hold}: flips {flips}, planned {wanted}, broken runs at "
                      f"{[f['closed'] for f in long_scan if f['broken']]}")
        assert flips == wanted, f"flips {flips}, planned {wanted}"
        below = [f["closed"] for f in long_scan if f["below"][2]]
        untested = [f["closed"] for f in long_scan if 3 not in f["verdicts"]
                    or f["verdicts"][3].outcome != MADE]
        assert len(below) >= 25 and len(untested) >= 21, "runs without their gaps"

        # K 15: no test, then K 0 from a commit in the scan
        plans = sign_plans({0: run_of(60)})
        frames = self.plan_frames(plans)
        await self.program(dict(base, ZONE_ENABLE=1, **polarity_regs(1, k=15,
                                                                     length=LOCK_FOREVER,
                                                                     hold=1)))
        first = len(bench.model.frame_path.history)
        await self.start_scan()
        self.send_words(self.words_of(frames[:40]), single=0.1)
        await bench.drain()
        await self.program(polarity_regs(1, k=0, length=LOCK_FOREVER, hold=1))
        self.send_words(self.words_of(frames[40:], continuing=True), single=0.1)
        await bench.drain()
        await bench.enable(False)
        await bench.read_exact("POL_EFFECTIVE")
        scan = bench.model.frame_path.history[first:]
        slow = [f for f in scan if f["cfg"].pol_k == 15]
        fast = [f for f in scan if f["cfg"].pol_k == 0]
        self.log.info(f"K 15: {len(slow)} frames without a test, then K 0: flips at "
                      f"{[f['closed'] for f in fast if f['flips']]}")
        assert len(slow) >= 39 and all(verdict.outcome == WARMING for f in slow
                                       for verdict in f["verdicts"].values()), "a test at K 15"
        assert fast and fast[0]["verdicts"].get(0) is not None, "no test at the first K 0"

        # HOLD 0 acts as 1
        plans = sign_plans({0: "f++-+"})
        await self.program(polarity_regs(1, k=0, length=LOCK_FOREVER, hold=0))
        scan = await self.scan_frames(self.plan_frames(plans) + [[]])
        flips = [f["closed"] for f in scan if f["flips"]]
        await bench.read_exact("POL_EFFECTIVE")
        await bench.read_exact("CNT_POL_FLIP")
        self.log.info(f"HOLD 0: flips at {flips}, vectors {[f['polarity'] for f in scan]}")
        assert flips == [3, 4], f"HOLD 0 flips at {flips}"


@pyuvm.test()
class test_commit_meets_flip(DirectedTest):
    """DR-25 at K 0 and HOLD 1. Zones 0, 1 and 2 decide a flip in frame 6, zone 0 for the
    second time. A frame commit stamped on frame 7 changes POLARITY[0], clears AUTO[1] and
    changes POLARITY[3], and leaves zone 2 alone: zones 0 and 1 take POLARITY, zone 2
    flips. A later commit sets AUTO[1] again, and zone 1 then flips on its own."""

    seed = 76

    async def run(self):
        bench = self.bench
        base = await self.directed_setup((0, 1, 2, 3))
        # zone 0 is polarity 1 from frame 4, so "+" is wrong for it from there, and the
        # commits clear zones 0 and 3 at frame 7 and zone 1 at frame 12 (N)
        symbols = {0: "f++---+" + "N" + "-" * 8, 1: "f+++++-" + "+" * 5 + "N" + "-" * 3,
                   2: "f+++++-" + "-" * 9, 3: "f" + "+" * 6 + "N" + "-" * 8}
        plans = sign_plans(symbols)
        frames = self.plan_frames(plans)
        await self.program(dict(base, **polarity_regs(0xF, k=0, length=LOCK_FOREVER, hold=1)))
        first = len(bench.model.frame_path.history)
        await self.start_scan()

        # the commit takes effect while frame 6 is open, so the close of frame 6 stamps 7
        self.send_words(self.words_of(frames[:6]), single=0.0)
        await bench.drain()
        await self.program(dict(POLARITY=0b1001, **polarity_regs(0b1101, k=0,
                                                                 length=LOCK_FOREVER, hold=1)))
        self.send_words(self.words_of(frames[6:11], continuing=True), single=0.0)
        await bench.drain()
        await self.program(polarity_regs(0xF, k=0, length=LOCK_FOREVER, hold=1))
        self.send_words(self.words_of(frames[11:] + [[]], continuing=True), single=0.0)
        await bench.drain()
        await bench.enable(False)
        registers = await self.read_polarity_registers()
        scan = bench.model.frame_path.history[first:]

        vectors = [f["polarity"] for f in scan]
        flips = [(f["closed"], zone_list(f["flips"])) for f in scan if f["flips"]]
        stamped = [k for k in range(1, len(scan)) if scan[k]["cfg"] != scan[k - 1]["cfg"]]
        self.log.info(f"vectors {[f'{v:04b}' for v in vectors]}, flips {flips}, commits "
                      f"stamped on {stamped}, registers {registers}")
        assert stamped[0] == 7, f"first commit stamped on frame {stamped[0]}"
        assert (3, [0]) in flips and (6, [0, 1, 2]) in flips, f"flips {flips}"
        assert vectors[7] == 0b1101, f"vector of frame 7 {vectors[7]:04b}, expected 1101"
        assert registers["CNT_POL_FLIP"] == sum(len(z) for _, z in flips)
        rejoined = stamped[1]
        assert any(frame >= rejoined and 1 in zones for frame, zones in flips), \
            "zone 1 did not flip after AUTO[1] was set again"


@pyuvm.test()
class test_no_second_lock(DirectedTest):
    """Zone 0 at K 0 and HOLD 1 with LEN 4 and equal-count gating, so the lock phase ends at
    frame 4 and the window takes every frame after it. A commit stamped on frame 11 raises LEN
    to 1,000 with REARM clear, and frame 11 is wrong: the zone must raise a disagreement and
    keep its polarity, and the window must go on taking frames. A commit with REARM set and
    LEN 4, stamped on frame 17, then opens a lock phase of frames 17 to 20 in which the wrong
    frame 17 flips the zone."""

    seed = 79
    raised = 11
    rearm = 17
    lock = 4

    async def run(self):
        bench = self.bench
        base = await self.directed_setup((0,))
        base.update(GATE_CTRL=gating_ctrl(4, mode=MODE_EQUAL, delay=0, reject=0, pred=0),
                    WINDOW_LEN=64, HIST_SHIFT=8, AMP_MIN=0x8000, AMP_MAX=0x7FFF)

        # polarity 1 from frame 18, where Sav < 0 is right
        symbols = "f" + "+" * 10 + "-" + "+" * 5 + "N" + "-" * 6
        frames = self.plan_frames(sign_plans({0: symbols}))
        pol = dict(k=0, hold=1)
        await self.program(dict(base, **polarity_regs(1, length=self.lock, **pol)))
        first = len(bench.model.frame_path.history)
        await self.start_scan()

        # a commit made while frame n is open is stamped on frame n + 1
        self.send_words(self.words_of(frames[:self.raised - 1]), single=0.0)
        await bench.drain()
        await self.program(polarity_regs(1, length=1000, **pol))
        self.send_words(self.words_of(frames[self.raised - 1:self.rearm - 1], continuing=True),
                        single=0.0)
        await bench.drain()
        await self.program(polarity_regs(1, length=self.lock, rearm=True, **pol))
        self.send_words(self.words_of(frames[self.rearm - 1:] + [[]], continuing=True),
                        single=0.0)
        await bench.drain()
        await bench.enable(False)
        await self.settle()
        registers = await self.read_polarity_registers()
        scan = bench.model.frame_path.history[first:]
        self.check_records(scan)

        stamped = [k for k in range(1, len(scan)) if scan[k]["cfg"] != scan[k - 1]["cfg"]]
        lock = [k for k, f in enumerate(scan) if f["lock"]]
        windows = [f["window"] for f in scan]
        disagreements = [(f["closed"], zone_list(f["disagree"])) for f in scan if f["disagree"]]
        flips = self.flips_of(scan)
        self.log.info(f"commits stamped on {stamped}, lock frames {lock}, windows {windows}, "
                      f"disagreements {disagreements}, flips {flips}, registers {registers}")
        assert stamped == [self.raised, self.rearm], f"commits stamped on {stamped}"
        assert scan[self.raised]["lock_count"] < scan[self.raised]["cfg"].pol_lock_len, \
            "the raised LEN does not reach past the lock count"

        # one lock phase before the raise and one after the re-arm
        assert lock == list(range(self.lock)) + list(range(self.rearm, self.rearm + self.lock)), \
            f"lock frames {lock}"
        assert disagreements == [(self.raised, [0])], f"disagreements {disagreements}"
        assert flips == [(self.rearm, [0])], f"flips {flips}"
        assert all(f["polarity"] == 0 for f in scan[:self.rearm + 1])
        assert all(f["polarity"] == 1 for f in scan[self.rearm + 1:])
        assert registers["POL_DISAGREE"] == 1 and registers["CNT_POL_DISAGREE"] == 1
        assert registers["CNT_POL_FLIP"] == 1 and registers["POL_EFFECTIVE"] == 1

        # the window takes every frame from the end of the lock phase to the re-arm
        grown = [windows[k] - windows[k - 1] for k in range(self.lock + 1, self.rearm)]
        assert windows[self.lock] == 1 and grown == [1] * len(grown), f"windows {windows}"
        assert self.window_clears(scan) == [self.rearm], \
            f"window cleared at {self.window_clears(scan)}"
        assert windows[self.rearm + self.lock] == 1, f"windows {windows}"


@pyuvm.test()
class test_coarse_variance(DirectedTest):
    """Zone 0 alone with axial steps of +-2^21 and transaxial steps of +-2^11 in a pattern of
    period 4 against period 2, so Saa is about 2^20 times Svv and the true correlation is 0.
    K 2, RHO2 16, POL_FLOOR 1,000, HOLD 1 and the whole scan in the lock phase. The common
    shift of about 20 leaves pv below 2^12, so no test may be made and the zone never flips,
    although the shifted moments alone would pass RHO2 in alternate frames."""

    seed = 80
    updates = 28
    rho2 = 16

    async def run(self):
        bench = self.bench
        base = await self.directed_setup((0,), wide=True)
        pattern = (1, 1, -1, -1)
        steps_a = [(1 << 21) * (-1) ** k for k in range(self.updates)]
        steps_v = [(1 << 11) * pattern[k % 4] for k in range(self.updates)]
        axial = directed.cods(steps_a, 0, directed.COD_TOP)
        lateral = directed.cods(steps_v, directed.COD_Y_LOW, directed.COD_Y_TOP)
        frames = [directed.zone_events(x, y, self.rng_words) for x, y in zip(axial, lateral)]
        frames.append([])
        await self.program(dict(base, POLARITY=0, **polarity_regs(
            1, k=2, length=LOCK_FOREVER, hold=1, rho2=self.rho2, floor=1000)))
        scan = await self.scan_frames(frames)
        await self.settle()
        registers = await self.read_polarity_registers()
        self.check_records(scan)

        verdicts = [f["verdicts"][0] for f in scan if 0 in f["verdicts"]]
        outcomes = {}
        for verdict in verdicts:
            outcomes[verdict.outcome] = outcomes.get(verdict.outcome, 0) + 1
        coarse = [v for v in verdicts if v.outcome == COARSE]
        unguarded = [v for v in coarse if v.cross < 0 and (v.cross * v.cross << RHO_FRACTION)
                     >= self.rho2 * v.square_a * v.square_v]
        state = bench.model.frame_path.polarity.state[0]
        ratio = state.square_a / state.square_v
        r2 = state.cross ** 2 / (state.square_a * state.square_v)
        self.log.info(f"outcomes {outcomes}, (shift, c, pa, pv) "
                      f"{[(v.shift, v.cross, v.square_a, v.square_v) for v in coarse[-4:]]}, "
                      f"{len(unguarded)} would pass RHO2 {self.rho2} and be wrong without the limit, "
                      f"Saa / Svv {ratio:.3g}, last r^2 {r2:.4f}, registers {registers}")
        assert len(verdicts) == self.updates, f"{len(verdicts)} updates"
        assert set(outcomes) <= {WARMING, COARSE, ZERO} and len(coarse) >= self.updates - 8, \
            f"outcomes {outcomes}"
        assert all(v.shift > 0 and v.square_v < SHIFTED_MIN <= v.square_a for v in coarse)
        assert not any(f["flips"] for f in scan), "a flip without a test"
        assert registers["CNT_POL_FLIP"] == 0 and registers["POL_EFFECTIVE"] == 0
        assert 2 ** 19 < ratio < 2 ** 21, f"Saa / Svv {ratio:.3g}"

        # the stimulus reaches past the limit: the shifted moments alone would flip the zone
        assert len(unguarded) >= 4, "too few frames would flip without the limit"


def tag_positions(words):
    return [index for index, word in enumerate(words) if word >> 62 == 1]


@pyuvm.test()
class test_restart_and_reset(PolarityTest):
    """Automatic polarity turned off and on again for zones 2 and 3 inside the lock phase, a
    disable and re-enable that starts a new scan with POLARITY and a new lock phase, and a
    reset in the middle of that scan with a beat, a write and a read in the first cycle after
    it. A third scan after the reset locks again from the reset state."""

    seed = 77
    lock = 100
    off = (2, 3)

    async def run(self):
        bench = self.bench
        truth = bits(OPPOSITE)
        start = bits((1, 3))
        pol = dict(k=4, length=self.lock, hold=4, rho2=40)
        regs = self.scan_regs(polarity=start, **polarity_regs(ALL_ZONES, **pol))
        await self.setup(regs)

        # scan 1: zones 2 and 3 leave at frame 25 and come back at frame 35
        first = self.polarity_phantom(120, stimulus_seed(self.seed))
        words = first.words
        tags = tag_positions(words)
        await self.start_scan()
        self.send_words(words[:tags[24] + 1])
        await bench.drain()
        await self.program(polarity_regs(ALL_ZONES & ~bits(self.off), **pol))
        self.send_words(words[tags[24] + 1:tags[34] + 1])
        await bench.drain()
        await self.program(polarity_regs(ALL_ZONES, **pol))
        self.send_words(words[tags[34] + 1:tags[90] + 1])
        await bench.wait_sent()
        await bench.enable(False)
        await bench.drain()
        scan_one = list(bench.model.frame_path.history)
        vector_one = await bench.read_exact("POL_EFFECTIVE")

        # scan 2, reset while its frames are in flight
        second = self.polarity_phantom(90, stimulus_seed(self.seed) + 1,
                                       start_tag=(words[tags[90]] & 0xFFFF_FFFF) + 1)
        begin = len(bench.model.frame_path.history)
        await self.start_scan()
        self.send(second.beats(self.lanes, single=0.1))
        await bench.until(lambda: len(bench.model.frame_path.history) >= begin + 40, 400_000,
                          lambda: "scan 2 never reached frame 40", step=16)
        scan_two = list(bench.model.frame_path.history[begin:])
        await bench.reset_first_access(3)
        after = {name: await bench.read_exact(name)
                 for name in ("POL_EFFECTIVE", "POL_CTRL", "POL_LOCK", "POL_FLOOR",
                              "POL_DISAGREE", "CNT_POL_FLIP", "CNT_POL_DISAGREE")}

        # scan 3 from the reset state, every table loaded again
        await bench.load_ring_table(self.table)
        await bench.load_padding()
        await self.setup(regs)
        third = self.polarity_phantom(80, stimulus_seed(self.seed) + 2, start_tag=0x1000)
        await self.start_scan()
        self.send(third.beats(self.lanes, single=0.1))
        scan_three = await self.finish(79)
        await self.settle()
        vector_three = await bench.read_exact("POL_EFFECTIVE")

        def trail(scan):
            return [(f["closed"], zone_list(f["flips"])) for f in scan if f["flips"]]

        self.log.info(f"scan 1: flips {trail(scan_one)}, vector {vector_one:04x}")
        self.log.info(f"scan 2: flips {trail(scan_two)}, first vector "
                      f"{scan_two[0]['polarity']:04x}; after the reset {after}")
        self.log.info(f"scan 3: flips {trail(scan_three)}, vector {vector_three:04x}")

        # zones 2 and 3 take POLARITY while they are out, then lock again
        out = [f for f in scan_one if not (f["cfg"].pol_auto >> 2) & 1]
        assert out and all((f["polarity"] ^ start) & bits(self.off) == 0 for f in out), \
            "zones 2 and 3 kept a flipped polarity while out"
        back = out[-1]["closed"] + 1
        assert all(frame > back for frame, zones in trail(scan_one) if set(zones) & set(self.off)
                   and frame > out[0]["closed"]), "zones 2 and 3 flipped while out"
        assert vector_one == truth, f"scan 1 ended with {vector_one:04x}, true {truth:04x}"

        # a new scan starts from POLARITY with a new lock phase
        assert scan_two[0]["polarity"] == start and scan_two[0]["lock"]
        assert scan_two[-1]["polarity"] == truth, "scan 2 did not lock before the reset"
        assert all(value == 0 for value in after.values()), f"after reset {after}"
        assert scan_three[0]["polarity"] == start and vector_three == truth
