import copy
import dataclasses

import numpy as np
import pyuvm

from env.hostmem import HostMemory
from env.uvm import stimulus_seed
from model import config
from model.breathing import ModelGroup, Tap
from model.frame_path import (MODE_EQUAL, MODE_QUIESCENT, REJECT_GATE, REJECT_IRREGULAR,
                              REJECT_LEARNING, FramePath, wrap)
from model.trace import record_length
from phantom import BreathingTrace, Phantom, coefficients
from test_frame import (AGREEMENT_TARGET, LATENCY_LIMIT, FrameTest, TwinFramePath, gate_ctrl,
                        group_delay, true_gate_report)

HIST_SHIFT = 5
AMP_SPAN = 4096
TRANSAXIAL_PITCH = 3


def prediction_model(order=3, block_len=16, lags=(1, 2, 3), sources=None, negate=False):
    taps = []
    for i in range(8):
        lag = lags[i] if i < len(lags) else 1
        taps.append(Tap(lag, src_u=bool(sources and i < len(sources) and sources[i]),
                        negate=negate))
    return ModelGroup(order=order, block_len=block_len, sigma0=0x100, taps=tuple(taps))


def gating_ctrl(count, mode=MODE_EQUAL, delay=2, reject=1, pred=1):
    return gate_ctrl(count, reject=reject, delay=delay, mode=mode) | (pred << 9)


class GatingTest(FrameTest):
    seeded = True
    frame_path_factory = TwinFramePath
    max_cycles = 900_000

    def gating_regs(self, count=4, mode=MODE_EQUAL, window=48, delay=2, **fields):
        regs = self.regs(SECTIONS=2, BASELINE=5, MIN_COUNT=3, HYSTERESIS=20,
                         GATE_CTRL=gating_ctrl(count, mode, delay), WINDOW_LEN=window,
                         HIST_SHIFT=HIST_SHIFT, AMP_MIN=(-AMP_SPAN) & 0xFFFF,
                         AMP_MAX=AMP_SPAN - 1, QUIESCENT=0x4000)
        regs.update(fields)
        return regs

    async def program_model(self, group):
        """The model group, committed while the block is disabled, so every context is idle
        and takes it at once, in the float twin as well."""
        bench = self.bench
        await bench.write_many(group.registers())
        await bench.commit(1 << config.COMMIT_MODEL)
        bench.model.frame_path.twin.models.commit(group, lambda zone: True)

    async def load_transaxial(self):
        """A transaxial table for the total-body sums (x, y per crystal index)."""
        if self.zones != 16:
            return
        for crystal in range(1024):
            x = (crystal % 32) * TRANSAXIAL_PITCH - 48
            y = (crystal // 32) * TRANSAXIAL_PITCH - 48
            await self.bench.write(config.XTAL_BASE + 4 * crystal,
                                   (x & 0xFFFF) | ((y & 0xFFFF) << 16), expect=0)

    def agreement(self, frames):
        misses = []
        for f in frames:
            other = f["float"]
            if (f["retro_gate"], f["inline_gate"]) != (other["retro_gate"],
                                                       other["inline_gate"]):
                misses.append(f"frame {f['closed']}: retro {f['retro_gate']} inline "
                              f"{f['inline_gate']} A {f['amplitude']} Ahat {f['ahat']}, float "
                              f"retro {other['retro_gate']} inline {other['inline_gate']} A "
                              f"{other['amplitude']:.2f} Ahat {self.twin_ahat(f)}")
        for line in misses:
            self.log.info("float miss: " + line)
        return 1 - len(misses) / max(len(frames), 1), misses

    def twin_ahat(self, frame):
        twin = self.bench.model.frame_path.twin.history
        index = self.bench.model.frame_path.history.index(frame)
        value = twin[index].get("ahat")
        return "none" if value is None else f"{value:.2f}"

    def require_prediction(self, frames):
        assert all(f["ahat"] is not None for f in frames), "model gave no prediction"


@pyuvm.test()
class test_gated_full_rate(GatingTest):
    """Use case 1 with prediction and histogram gating: four long frames at full rate with
    output ready high (input ready rule), then a scan of short frames for the float
    agreement."""

    seed = 51

    async def run(self):
        bench = self.bench
        await self.program_model(prediction_model())
        words = coefficients.quantize(coefficients.design("butter_low", 2))
        delay = int(round(group_delay(words, 2, 1 / 12)))
        regs = self.gating_regs(count=4, delay=delay, FRAME_LEN=8, WINDOW_LEN=4)
        await self.program(regs, coefs=words)

        # long frames, output ready high
        long_scan = self.phantom(8 * 4, stimulus_seed(51), 550.0 * self.lanes / self.zones, 40.0)
        await bench.enable()
        bench.count_stalls_strictly()
        drops = bench.ready_stalls
        self.send(long_scan.beats(self.lanes))
        await bench.drain()
        long_markers = len(bench.scoreboard.markers_out)
        drops = bench.ready_stalls - drops
        self.log.info(f"full rate: {drops} input-ready drops with output ready for "
                      f"{long_markers} markers")
        assert drops <= long_markers, f"{drops} input-ready drops for {long_markers} markers"

        # short frames for the agreement count, a new scan
        await bench.enable(False)
        await self.program(dict(FRAME_LEN=2, WINDOW_LEN=16))
        phantom = self.phantom(2 * 160, stimulus_seed(16), 7.5, 24.0)
        await bench.enable()
        self.send(phantom.beats(self.lanes, single=0.1))
        frames = (await self.finish(150))[long_markers:]
        self.require_prediction(frames)
        agreement, misses = self.agreement(frames)
        self.log.info(f"gates equal to the float model in {100 * agreement:.2f}% of "
                      f"{len(frames)} frames ({len(misses)} misses), delay {delay}")
        true_gate_report(frames, phantom.true_gates(2, 4), self.log, "phantom")
        assert agreement >= AGREEMENT_TARGET, f"float agreement {100 * agreement:.2f}%"


@pyuvm.test()
class test_latency_order8(GatingTest):
    """Use case 3, DR-11 and DR-12: order 8, every zone, H = 8, eight taps with lags up to 32
    and a block end on measured frames, output ready high."""

    seed = 52
    gaps = 0.97

    async def run(self):
        bench = self.bench
        bench.scoreboard.latency_limit = LATENCY_LIMIT
        lags = (1, 2, 5, 9, 14, 20, 27, 32)
        await self.program_model(prediction_model(order=8, block_len=4, lags=lags))
        words = coefficients.quantize(coefficients.design("butter_low", 4))
        regs = self.gating_regs(count=8, delay=7, SECTIONS=4, FRAME_LEN=1)
        await self.program(regs, coefs=words)
        phantom = self.phantom(16, stimulus_seed(52), 150.0 * self.lanes / self.zones, 12.0)
        await bench.enable()
        self.send(phantom.beats(self.lanes))
        frames = await self.finish(15)
        self.require_prediction(frames)
        worst = bench.scoreboard.max_latency
        block_ends = [f["closed"] for f in frames if f["closed"] % 4 == 3]
        self.log.info(f"order 8, {self.zones} zones, H 8, lags to 32: largest marker latency "
                      f"{worst} cycles over {len(frames)} frames, {len(block_ends)} block ends")
        assert worst <= LATENCY_LIMIT, f"marker latency {worst} cycles"


@pyuvm.test()
class test_u_taps_past_newest(GatingTest):
    """DR-8: taps y lag 1, y lag 2 and u lag 1 with H = 3, so steps 2 and 3 need u beyond the
    newest sample. u is HOST_U (clinical) or the transaxial signal (total-body)."""

    seed = 53

    async def run(self):
        bench = self.bench
        await self.load_transaxial()
        group = prediction_model(order=3, block_len=8, lags=(1, 2, 1),
                                 sources=(False, False, True))
        if self.zones == 16:
            group = dataclasses.replace(group, ext_source=0xFFFF)
        else:
            await bench.write("HOST_U", 1500, expect=0)
        await self.program_model(group)
        regs = self.gating_regs(count=6, delay=2, FRAME_LEN=1, WINDOW_LEN=8,
                                GATE_CTRL=gating_ctrl(6, delay=2, reject=0))
        await self.program(regs, coefs=coefficients.quantize(
            coefficients.design("butter_low", 2)))
        phantom = self.phantom(60, stimulus_seed(53), 8.0, 10.0)
        await bench.enable()
        self.send(phantom.beats(self.lanes))
        frames = await self.finish(59)
        self.require_prediction(frames)
        moving = sum(1 for f in frames if f["ahat"] != frames[0]["ahat"])
        led = sum(1 for f in frames if f["inline_gate"] != f["retro_gate"])
        self.log.info(f"u taps: prediction moved in {moving} frames, inline gate apart from "
                      f"the retrospective gate in {led}")
        assert moving > 20 and led > 5, "prediction never steered the inline gate"


@pyuvm.test()
class test_histogram_thresholds(GatingTest):
    """DR-14: equal-count thresholds for G from 2 to 16 and quiescent thresholds, with the
    window partly and fully learned; every marker is compared with the model."""

    seed = 54

    async def run(self):
        bench = self.bench
        await self.program_model(prediction_model())
        regs = self.gating_regs(count=2, window=24, FRAME_LEN=1)
        await self.program(regs, coefs=coefficients.quantize(
            coefficients.design("butter_low", 2)))
        phantom = self.phantom(15 * 8 + 24, stimulus_seed(54), 8.0, 10.0)
        beats = phantom.beats(self.lanes)
        tags = [i for i, (data, _) in enumerate(beats)
                if any((data >> (64 * lane + 62)) & 3 == 1 for lane in range(self.lanes))]
        await bench.enable()
        step = len(tags) // 17
        bounds = [0] + [tags[step * (i + 1)] for i in range(16)] + [len(beats)]
        self.send(beats[:bounds[1]])
        for index, count in enumerate(list(range(3, 17)) + [2, 2]):
            await bench.wait_sent()
            mode = MODE_QUIESCENT if index >= 14 else MODE_EQUAL
            change = dict(GATE_CTRL=gating_ctrl(count, mode, reject=int(count < 16)),
                          QUIESCENT=0x2000 + 0x3000 * (index - 14) if index >= 14 else 0)
            await self.program(change)
            self.send(beats[bounds[index + 1]:bounds[index + 2]])
        frames = await self.finish(100)
        counts = {f["cfg"].gate_count for f in frames if f["cfg"].gate_mode == MODE_EQUAL}
        learning = sum(1 for f in frames if f["reject"] & REJECT_LEARNING)
        quiescent = [f for f in frames if f["cfg"].gate_mode == MODE_QUIESCENT]
        self.log.info(f"thresholds: G {sorted(counts)}, {learning} learning frames, "
                      f"{len(quiescent)} quiescent frames")
        assert len(counts) >= 12 and learning >= 10 and quiescent, "stimulus missed a case"


@pyuvm.test()
class test_polarity_flip_learned(GatingTest):
    """SR-4: polarity flips mid-scan with prediction and histogram gating on. The flip must
    clear the learning window and reset the flipped zones' contexts at the stamped frame."""

    seed = 55

    async def run(self):
        bench = self.bench
        await self.program_model(prediction_model())
        regs = self.gating_regs(count=4, window=16, FRAME_LEN=1)
        await self.program(regs, coefs=coefficients.quantize(
            coefficients.design("butter_low", 2)))
        phantom = self.phantom(120, stimulus_seed(55), 9.0, 12.0)
        await bench.enable()
        total = self.send(phantom.beats(self.lanes, single=0.1))
        for step in range(2):
            await self.wait_beats(int(total * (0.35 + 0.3 * step)))
            mask = (1 << self.zones) - 1 if step == 0 else 0b101
            regs["POLARITY"] ^= mask
            await self.program(dict(POLARITY=regs["POLARITY"]))
        frames = await self.finish(110)
        self.require_prediction(frames)
        # frame 0 also resets the zones that the set-up commits changed
        flips = [i for i, f in enumerate(frames) if f["restart"] and i > 0]
        assert len(flips) == 2, f"{len(flips)} of 2 flips reached a frame"
        for i in flips:
            assert frames[i]["window"] <= 1, f"frame {i} after a flip kept its window"
            assert frames[i]["reject"] & REJECT_LEARNING, f"frame {i} after a flip not learning"


@pyuvm.test()
class test_rate_switch_padding(GatingTest):
    """SR-5: two coefficient sets of different filter delay, each padded to the same total,
    and a breathing-rate change that switches the rate bin between them."""

    seed = 56

    async def run(self):
        bench = self.bench
        await self.program_model(prediction_model())
        slow = coefficients.quantize(coefficients.design("butter_low_narrow", 1))
        fast = coefficients.quantize(coefficients.design("butter_low", 1))
        delays = [int(round(group_delay(slow, 1, 1 / 24))), int(round(group_delay(fast, 1, 1 / 8)))]
        total = max(delays) + 1
        regs = self.gating_regs(count=4, delay=total, FRAME_LEN=1, SECTIONS=1,
                                RATE_CTRL=(1 << 16) | 150, RATE_EDGE0=16 * 14)
        await self.program(regs, commit=False)
        assert total <= 7, f"total delay {total} beyond GATE_CTRL.DELAY"
        await self.coefficients(0, coefficients.table_bin(fast)[:20] + [total - delays[1]])
        await self.coefficients(1, coefficients.table_bin(slow)[:20] + [total - delays[0]])
        await self.commit()
        fast_scan = self.phantom(70, stimulus_seed(56), 8.0, 8.0)
        slow_scan = self.phantom(90, stimulus_seed(57), 8.0, 24.0, start_tag=70)
        await bench.enable()
        self.send(fast_scan.beats(self.lanes))
        self.send_words(slow_scan.words[1:], single=0.0)
        frames = await self.finish(150)
        bins = [f["used_bin"] for f in frames]
        switches = sum(1 for a, b in zip(bins, bins[1:]) if a != b)
        self.log.info(f"rate: delays {delays}, total {total}, bins used {sorted(set(bins))}, "
                      f"{switches} switches, periods {[f['period'] for f in frames[::20]]}")
        assert set(bins) == {0, 1}, f"bins used {sorted(set(bins))}"


@pyuvm.test()
class test_corners_predicted(GatingTest):
    """Below-threshold frames and delayed events outnumbering prompts with prediction and
    histogram gating on."""

    seed = 57

    async def run(self):
        zones, rng = self.zones, self.rng
        await self.program_model(prediction_model())
        await self.program(self.gating_regs(count=4, window=12, MIN_COUNT=20, FRAME_LEN=1),
                           coefs=coefficients.quantize(coefficients.design("butter_low", 2)))

        def frames_of(count, prompts, delayed):
            result = []
            for k in range(count):
                counts = rng.choice(prompts, zones)
                extra = rng.choice(delayed, zones)
                if k % 5 == 3:
                    counts[:] = 0
                result.append(self.zone_events(counts, extra))
            return result

        phases = [({}, frames_of(30, [0, 10, 25, 40], [0, 2])),
                  (dict(MIN_COUNT=0), frames_of(30, [2, 8, 12], [6, 14, 20]))]
        await self.send_phases(phases)
        frames = await self.finish(59)
        self.require_prediction(frames)
        low = sum(1 for f in frames if f["reject"] & 1)
        negative = sum(1 for f in frames for z in range(zones) if f["sum_w"][z] < 0)
        self.log.info(f"corners: {low} low-count frames, {negative} negative zone counts")
        assert low >= 6 and negative >= 10, "stimulus missed the corner"


# limits that no 25-bit residual exceeds, with 1 in the low bits, so that a compare of fewer
# bits or a signed compare would flag almost every frame
RESID_BEYOND = ((1 << 31) | 1, (1 << 24) | 1)
RESID_LOW_BITS = (1 << 24) - 1
RESID_TRACE_BASE = 0x0000_0040_0000_0000
RESID_FRAMES = 180


@dataclasses.dataclass
class ResidualPhase:
    start: int
    limit: int = 0
    pred: int = 1
    reject: int = 1
    label: str = ""


@pyuvm.test()
class test_residual_limit(GatingTest):
    """RESID_LIMIT through the register port over one phantom scan whose breathing steps to
    2.5 times its depth, pauses at a peak and jumps by half a breath. The limit is 0, then
    the largest residual of the regular frames ahead of the step, then past every residual,
    then set with PRED_EN clear, and last at the median residual with rejection off. The
    stream stops after every closing beat until the marker has left."""

    seed = 58
    gaps = 0.1
    backpressure = 0.1
    frame_path_factory = FramePath
    max_cycles = 1_500_000

    async def run(self):
        bench = self.bench
        await self.load_transaxial()
        await bench.write_many(prediction_model().registers())
        await bench.commit(1 << config.COMMIT_MODEL)
        regs = self.gating_regs(count=4, window=16, FRAME_LEN=1, HIST_SHIFT=8,
                                AMP_MIN=0x8000, AMP_MAX=0x7FFF, RESID_LIMIT=0)
        await self.program(regs, coefs=coefficients.quantize(
            coefficients.design("butter_low", 2)))
        await self.setup_trace(RESID_FRAMES + 16)
        self.memory = HostMemory(bench, seed=self.seed, ready=0.7, delay=(0, 12))
        self.memory.start()

        phantom, events = self.irregular_scan()
        residuals = self.dry_residuals(events)
        phases = self.phases(residuals)
        self.log.info("residual phases: " + ", ".join(
            f"{p.label} from frame {p.start} limit {p.limit:#x} pred {p.pred} reject {p.reject}"
            for p in phases))

        await bench.write("CTRL", (1 << config.CTRL_ENABLE) | (1 << config.CTRL_TRACE_ENABLE),
                          expect=0)
        await self.stream_by_frame(phantom.beats(self.lanes, single=0.1), phases, regs)
        frames = await self.finish(RESID_FRAMES)
        await self.settle_trace()
        self.check_frames(frames, residuals, phases)

    # stimulus

    def irregular_scan(self):
        """The phantom and the event words of each frame that the block accumulates."""
        period = 12.0
        args = dict(period=period, period_spread=0.03, depth_spread=0.05,
                    steps=((84.0, 24.0, 2.5),))
        seed = stimulus_seed(58)

        # each later event is placed at a breath peak of the trace with the earlier ones
        trace = BreathingTrace(RESID_FRAMES, np.random.default_rng([seed, 1]), **args)
        args["holds"] = ((trace.peak_after(122.0), 10.0),)
        trace = BreathingTrace(RESID_FRAMES, np.random.default_rng([seed, 1]), **args)
        args["jumps"] = ((trace.peak_after(158.0), period / 2),)
        trace = BreathingTrace(RESID_FRAMES, np.random.default_rng([seed, 1]), **args)

        rate = 20.0 if self.zones == 4 else 12.0
        phantom = Phantom(self.table, periods=RESID_FRAMES, seed=seed, zones=self.zones,
                          rate=rate * self.zones, trace=trace)
        rings = self.bench.model.reg("RING_COUNT")
        xtals = self.bench.model.reg("XTAL_COUNT")

        def in_range(word):
            return ((word >> 52) & 0x3FF < rings and (word >> 32) & 0x3FF < rings
                    and (word >> 42) & 0x3FF < xtals and (word >> 22) & 0x3FF < xtals)

        events = [[w for w in frame if in_range(w)] for frame in phantom.frame_events(1)]
        return phantom, events

    def dry_residuals(self, events):
        """Residuals of the scan from a copy of the model as it stands before the scan. The
        limits and enables that the phases change do not enter the residual."""
        path = self.bench.model.frame_path
        host_u, path.host_u = path.host_u, None
        try:
            dry = copy.deepcopy(path)
        finally:
            path.host_u = host_u
        dry.host_u = lambda zone: 0
        dry.abort(None)
        cfg = self.bench.model.frame_config()
        residuals = []
        for k, words in enumerate(events):
            dry.close_frame(k, words, cfg)
            residuals.append(dry.last["residual"])
        return residuals

    def phases(self, residuals):
        size = [abs(r) for r in residuals]
        regular = max(size[60:84])
        median = sorted(size[155:RESID_FRAMES])[(RESID_FRAMES - 155) // 2]
        return [ResidualPhase(0, 0, label="disabled"),
                ResidualPhase(60, regular, label="crossed"),
                ResidualPhase(120, RESID_BEYOND[0], label="beyond, bit 31"),
                ResidualPhase(130, RESID_BEYOND[1], label="beyond, bit 24"),
                ResidualPhase(140, 1, pred=0, label="prediction off"),
                ResidualPhase(155, median, reject=0, label="rejection off")]

    async def setup_trace(self, slots):
        bench = self.bench
        await bench.write("TRACE_BASE_LO", RESID_TRACE_BASE & 0xFFFF_FFFF, expect=0)
        await bench.write("TRACE_BASE_HI", RESID_TRACE_BASE >> 32, expect=0)
        await bench.write("TRACE_TAIL", 0, expect=0)
        await bench.write("TRACE_SLOTS", slots, expect=0)

    async def stream_by_frame(self, beats, phases, regs):
        """Sends the beats up to each closing beat, then checks the counters once its marker
        has left. A phase's registers are committed while the frame before its first frame is
        open, so they apply from its first frame on."""
        bench = self.bench
        upcoming = list(phases[1:])
        start = 0
        for index, (data, keep) in enumerate(beats):
            tags = [(data >> (64 * lane)) & 0xFFFF_FFFF for lane in range(self.lanes)
                    if (keep >> (8 * lane)) & 0xFF and (data >> (64 * lane + 62)) & 3 == 1]
            if not tags and index + 1 < len(beats):
                continue
            self.send(beats[start:index + 1])
            start = index + 1
            await bench.drain()
            await self.check_counters()
            if tags and upcoming and max(tags) + 1 >= upcoming[0].start:
                phase = upcoming.pop(0)
                change = dict(RESID_LIMIT=phase.limit,
                              GATE_CTRL=gating_ctrl(4, MODE_EQUAL, 2, phase.reject, phase.pred))
                regs.update(change)
                await self.program(change)
        assert not upcoming, f"{len(upcoming)} phases never started"

    async def check_counters(self):
        """CNT_REJECT equals the frames with a flag so far, and INLINE_GATE and the gate 15
        counters equal the model."""
        bench = self.bench
        history = bench.model.frame_path.history
        flagged = sum(1 for f in history if f["reject"])
        seen = await bench.read_exact("CNT_REJECT")
        bench.check(seen == flagged, f"CNT_REJECT reads {seen} after {len(history)} frames, "
                                     f"{flagged} frames carry a flag")
        await bench.read_exact("INLINE_GATE")
        await bench.read_exact(f"GATE_EVENTS{REJECT_GATE}")
        await bench.read_exact(f"GATE_DWELL{REJECT_GATE}")

    async def settle_trace(self):
        bench = self.bench
        await self.memory.wait_idle()
        await bench.cycles(16)
        head, overflow, drop = bench.model.trace_settle()
        for message in bench.model.trace.errors:
            bench.error(message)
        await bench.read_exact("TRACE_HEAD")
        await bench.read_exact("CNT_TRACE_OVF")
        assert overflow == 0 and drop == 0, f"{overflow} records overflowed, {drop} dropped"

    # checks

    def record(self, slot):
        ring = self.bench.model.trace
        words = self.memory.read_words(ring.slot_address(slot), record_length(self.zones))
        header, residual = words[0], words[3]
        return dict(closed=header & 0xFFFF, retro_gate=(header >> 32) & 0xF,
                    inline_gate=(header >> 36) & 0xF, reject=(header >> 40) & 0xF,
                    residual=wrap(residual, 25))

    def check_frames(self, frames, residuals, phases):
        bench = self.bench
        assert len(frames) == RESID_FRAMES, f"{len(frames)} of {RESID_FRAMES} frames closed"
        assert bench.model.trace.head == len(frames), \
            f"{bench.model.trace.head} records published for {len(frames)} frames"
        tally = {p.label: dict(frames=0, flagged=0, unflagged=0, alone=0, equal=0, above=0,
                               narrow=0, irregular=[]) for p in phases}
        for k, f in enumerate(frames):
            cfg = f["cfg"]
            phase = [p for p in phases if p.start <= k][-1]
            assert (cfg.resid_limit, cfg.pred_en, cfg.reject_en) == (
                phase.limit, phase.pred, phase.reject), \
                f"frame {k}: limit {cfg.resid_limit:#x} pred {cfg.pred_en} reject " \
                f"{cfg.reject_en} active, phase {phase.label} planned"
            assert f["residual"] == residuals[k], \
                f"frame {k}: residual {f['residual']}, {residuals[k]} when the limits were chosen"

            # the rule as the specification states it
            irregular = bool(cfg.pred_en and cfg.resid_limit
                             and abs(f["residual"]) > cfg.resid_limit)
            flagged = bool(f["reject"] & REJECT_IRREGULAR)
            bench.check(flagged == irregular, f"frame {k}: model irregular flag {flagged}, "
                        f"residual {f['residual']} limit {cfg.resid_limit:#x} pred "
                        f"{cfg.pred_en}")
            rejected = bool(cfg.reject_en and f["reject"])
            bench.check((f["retro_gate"] == REJECT_GATE) == rejected
                        and (not rejected or f["inline_gate"] == REJECT_GATE),
                        f"frame {k}: flags {f['reject']:04b}, reject enable {cfg.reject_en}, "
                        f"gates {f['retro_gate']} and {f['inline_gate']}")

            # the block's record of the frame
            seen = self.record(k)
            wanted = {name: f[name] for name in seen}
            bench.check(seen == wanted, f"frame {k}: record {seen}, model {wanted}")

            count = tally[phase.label]
            count["frames"] += 1
            count["flagged" if flagged else "unflagged"] += 1
            count["alone"] += int(f["reject"] == REJECT_IRREGULAR)
            count["equal"] += int(abs(f["residual"]) == cfg.resid_limit)
            count["above"] += int(abs(f["residual"]) > phases[1].limit)
            count["narrow"] += int(abs(f["residual"]) > (cfg.resid_limit & RESID_LOW_BITS))
            if flagged:
                count["irregular"].append(k)
        for label, count in tally.items():
            self.log.info(f"residual phase {label}: {count}")

        # every check above can fail with this stimulus
        disabled, crossed = tally["disabled"], tally["crossed"]
        assert disabled["above"] >= 3 and disabled["flagged"] == 0, f"disabled {disabled}"
        assert crossed["flagged"] >= 3 and crossed["unflagged"] >= 3 and crossed["equal"] >= 1 \
            and crossed["alone"] >= 1, f"crossed {crossed}"
        for label in ("beyond, bit 31", "beyond, bit 24", "prediction off"):
            assert tally[label]["flagged"] == 0 and tally[label]["narrow"] >= 3, \
                f"{label}: {tally[label]}"
        late = tally["rejection off"]
        assert late["flagged"] >= 3 and late["unflagged"] >= 3 and late["alone"] >= 1, \
            f"rejection off {late}"
        events, _ = bench.model.counter_bounds(f"GATE_EVENTS{REJECT_GATE}")
        assert events > 0, "no event left with the reject gate"
