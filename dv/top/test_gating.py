import dataclasses

import pyuvm

from env.uvm import stimulus_seed
from model import config
from model.breathing import ModelGroup, Tap
from model.frame_path import MODE_EQUAL, MODE_QUIESCENT, REJECT_LEARNING
from phantom import coefficients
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
