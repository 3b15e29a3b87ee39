import random
from collections import deque
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from env.packages import frame_path_packages
from model.config import COEF_WORDS, RATE_BINS, VARIANTS, build_register_map, decode_frame_config
from model.frame_path import (MODE_EQUAL, MODE_FIXED, MODE_QUIESCENT, REJECT_LEARNING,
                              GateStage)

PACKAGES = frame_path_packages()
FRAME = PACKAGES.layout("frame_sample_t")
PRED = PACKAGES.layout("pred_fields_t")
MARKER = PACKAGES.layout("marker_req_t")
RESULT = PACKAGES.layout("frame_result_t")
CONFIG = PACKAGES.layout("frame_cfg_t")
WATCHDOG = 5000
WEIGHT_MAX = (1 << 48) - 1


def config(**fields):
    """A frame group for the gate, as the model's FrameConfig and the port struct."""
    values = dict(gate_count=4, reject_en=0, pred_en=0, gate_mode=MODE_FIXED, delay_comp=0,
                  hysteresis=0, amp_min=-0x8000, amp_max=0x7FFF, threshold=[0] * 15,
                  window_len=0, quiescent=0, hist_shift=0, zone_enable=0xF)
    values.update(fields)
    model = SimpleNamespace(gate_count=values["gate_count"], reject_en=values["reject_en"],
                            pred_en=values["pred_en"], gate_mode=values["gate_mode"],
                            delay=values["delay_comp"], hysteresis=values["hysteresis"],
                            amp_min=values["amp_min"], amp_max=values["amp_max"],
                            threshold=list(values["threshold"]),
                            window_len=values["window_len"], quiescent=values["quiescent"],
                            hist_shift=values["hist_shift"], zone_enable=values["zone_enable"])
    return model, CONFIG.pack(values)


class LockGateStage(GateStage):
    """The gate stage with the lock flag of a frame: a frame of a polarity lock phase takes no
    place in the learning window and is otherwise decided as any other frame."""

    def decide(self, *args, lock=0):
        if not lock:
            return super().decide(*args)
        admit = self.window.admit
        self.window.admit = lambda *_: None
        try:
            return super().decide(*args)
        finally:
            self.window.admit = admit


def reset_config():
    """The frame group that reset leaves active, from the reset values of the register map."""
    regs = {address: register.reset
            for address, register in build_register_map(VARIANTS[0]).items()}
    active = decode_frame_config(regs, [[0] * COEF_WORDS for _ in range(RATE_BINS)], [0] * 256)
    return config(gate_count=active.gate_count, reject_en=active.reject_en,
                  pred_en=active.pred_en, gate_mode=active.gate_mode, delay_comp=active.delay,
                  hysteresis=active.hysteresis, amp_min=active.amp_min, amp_max=active.amp_max,
                  threshold=active.threshold, window_len=active.window_len,
                  quiescent=active.quiescent, hist_shift=active.hist_shift,
                  zone_enable=active.zone_enable)


class GateBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.items = deque()
        self.expected = deque()
        self.results = deque()
        self.errors = []
        self.markers = 0
        self.inline_gates = []
        self.reject_flags = []
        self.decisions = []
        self.rejects = 0
        self.expected_rejects = 0
        self.taken = 0
        self.stage = LockGateStage()
        self.epoch = 0
        self.active = None
        self.shadow = None
        self.cycle = 0
        self.marker_ready = 0.7
        self.valid_rate = 0.9

    async def start(self):
        dut = self.dut
        for name, layout in (("i_frame", FRAME), ("i_pred", PRED), ("i_frame_cfg", CONFIG)):
            width = len(getattr(dut, name))
            assert width == layout.width, f"{name} is {width} bits, package gives {layout.width}"
        dut.i_rst_n.value = 0
        dut.i_frame_valid.value = 0
        dut.i_marker_ready.value = 0
        dut.i_frame.value = 0
        dut.i_pred.value = 0
        dut.i_frame_cfg.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
        for _ in range(6):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)
        cocotb.start_soon(self._run())

    def error(self, message):
        self.errors.append(message)
        self.dut._log.error(message)

    def set_config(self, cfg):
        """The next item carries a new epoch and takes this group."""
        self.shadow = cfg
        self.epoch ^= 1
        self.dut.i_frame_cfg.value = cfg[1]

    def frame(self, k, amplitude, weight, low_count=0, irregular=0, clear=0, ahat=0,
              combined=None, abort=0, lock=0):
        combined = amplitude * 16 if combined is None else combined
        item = dict(frame=k & 0xFFFF, epoch=self.epoch, abort=abort, low_count=low_count,
                    clear_window=clear, weight=weight, combined=combined,
                    amplitude=amplitude, lock=lock)
        # the polarity fields pass through to the frame result
        if FRAME.has("polarity"):
            item.update(polarity=self.rng.getrandbits(16), disagree=self.rng.getrandbits(16))
        pred = dict(irregular=irregular, pred_combined=ahat * 16, pred_amplitude=ahat,
                    residual=self.rng.randrange(-(1 << 24), 1 << 24),
                    period=self.rng.randrange(1 << 16), rate_bin=self.rng.randrange(16))
        self.items.append((item, pred, self.shadow))

    def abort(self):
        self.frame(0, 0, 0, abort=1)

    def _model(self, item, pred, shadow):
        if self.active is None or item["epoch"] != self.active[0]:
            self.active = (item["epoch"], shadow)
        cfg = self.active[1][0]
        if item["abort"]:
            self.stage.restart()
            return
        inline = pred["pred_amplitude"] if cfg.pred_en else item["amplitude"]
        decision = self.stage.decide(item["frame"], item["amplitude"], item["low_count"],
                                     pred["irregular"], item["weight"], item["clear_window"],
                                     inline, cfg, lock=item["lock"])
        self.decisions.append(decision)
        if decision["reject"]:
            self.expected_rejects += 1
        marker = dict(frame=decision["frame"], retro_gate=decision["retro_gate"],
                      inline_gate=decision["inline_gate"], reject=decision["reject"],
                      amplitude=item["amplitude"])
        result = dict(frame=item["frame"], stamp=decision["frame"],
                      retro_gate=decision["retro_gate"], inline_gate=decision["inline_gate"],
                      reject=decision["reject"], combined=item["combined"],
                      amplitude=item["amplitude"], pred=pred, zone_enable=cfg.zone_enable)
        if RESULT.has("polarity"):
            result.update(polarity=item["polarity"], disagree=item["disagree"])
        self.expected.append((marker, result, decision))

    async def _run(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            if current is not None and int(dut.i_frame_valid.value) \
                    and int(dut.o_frame_ready.value):
                self._model(*current)
                current = None
            if int(dut.o_result_valid.value):
                self.results.append(RESULT.unpack(int(dut.o_result.value)))
            if int(dut.i_marker_ready.value) and int(dut.o_marker_valid.value):
                self._check_marker(MARKER.unpack(int(dut.o_marker.value)))
            if int(dut.o_frame_taken.value):
                self.taken += 1
            if int(dut.o_reject.value):
                self.rejects += 1
            if current is None and self.items and self.rng.random() < self.valid_rate:
                current = self.items.popleft()
                dut.i_frame.value = FRAME.pack(current[0])
                dut.i_pred.value = PRED.pack(current[1])
            dut.i_frame_valid.value = int(current is not None)
            dut.i_marker_ready.value = int(self.rng.random() < self.marker_ready)

    def _check_marker(self, seen):
        self.markers += 1
        self.inline_gates.append(seen["inline_gate"])
        self.reject_flags.append(seen["reject"])
        if not self.expected:
            self.error(f"cycle {self.cycle}: marker {seen} with no frame")
            return
        marker, result, decision = self.expected.popleft()
        if seen != marker:
            diff = {k: (seen[k], marker[k]) for k in marker if seen[k] != marker[k]}
            self.error(f"cycle {self.cycle}: marker of frame {result['frame']}: (seen, "
                       f"expected) {diff}, thresholds {decision['thresholds']}, window "
                       f"{decision['window']} frames, total {decision['total']}")
        if not self.results:
            self.error(f"cycle {self.cycle}: no result with the marker of frame "
                       f"{result['frame']}")
            return
        got = self.results.popleft()
        diff = {k: (got[k], result[k]) for k in result if got[k] != result[k]}
        if diff:
            self.error(f"cycle {self.cycle}: result of frame {result['frame']}: (seen, "
                       f"expected) {diff}")

    async def drain(self):
        """Wait until every item is taken and every marker has left; fails when neither an
        item nor a marker moves for WATCHDOG cycles."""
        last = self.cycle
        progress = (len(self.items), self.markers)
        while self.items or self.expected:
            if (len(self.items), self.markers) != progress:
                progress = (len(self.items), self.markers)
                last = self.cycle
            if self.cycle - last > WATCHDOG:
                waiting = ", ".join(f"frame {r['frame']} (retro {m['retro_gate']}, reject "
                                    f"{m['reject']})" for m, r, _ in self.expected)
                cfg = self.active[1][0] if self.active else None
                self.error(f"stuck: {len(self.items)} items left and no marker for {waiting} "
                           f"in {WATCHDOG} cycles; mode {cfg.gate_mode}, G {cfg.gate_count}, "
                           f"window {cfg.window_len}, shift {cfg.hist_shift}, o_marker_valid "
                           f"{int(self.dut.o_marker_valid.value)}, o_frame_ready "
                           f"{int(self.dut.o_frame_ready.value)}")
                break
            await RisingEdge(self.dut.i_clk)
        for _ in range(20):
            await RisingEdge(self.dut.i_clk)

    def finish(self, minimum_markers):
        if self.rejects != self.expected_rejects:
            self.error(f"o_reject pulsed {self.rejects} times, {self.expected_rejects} frames "
                       f"with a flag")
        if self.results:
            self.error(f"{len(self.results)} results without a marker")
        assert self.markers >= minimum_markers, f"only {self.markers} markers"
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def shifts():
    """Bin shifts the port can carry: HIST_SHIFT only once frame_cfg_t has the field."""
    return [0, 3, 6] if CONFIG.has("hist_shift") else [0]


def amplitude_range(shift):
    low = -(128 << shift)
    return low, low + (256 << shift) - 1


async def window_runs(bench, mode, counts, frames, window, weights, seed_offset=0):
    """One scan per gate count (or quiescent fraction): an abort, then frames whose window is
    first partly and then fully learned."""
    rng = bench.rng
    k = 0
    for index, count in enumerate(counts):
        shift = shifts()[index % len(shifts())]
        low, high = amplitude_range(shift)
        quiescent = rng.randrange(1, 1 << 16)
        bench.set_config(config(gate_count=count if mode != MODE_QUIESCENT else 2,
                                gate_mode=mode, window_len=window, hist_shift=shift,
                                amp_min=low, amp_max=min(high, 0x7FFF), quiescent=quiescent,
                                reject_en=int(rng.random() < 0.5 and count < 16),
                                hysteresis=rng.choice([0, 0, 5 << shift]),
                                delay_comp=rng.randrange(8)))
        bench.abort()
        centre = rng.uniform(low / 2, high / 2)
        for _ in range(frames):
            amplitude = int(rng.gauss(centre, (high - low) / 6))
            if rng.random() < 0.03:
                amplitude = rng.choice([low - 1, high + 1, -0x8000, 0x7FFF])
            amplitude = max(-0x8000, min(0x7FFF, amplitude))
            bench.frame(k, amplitude, weights(rng), low_count=int(rng.random() < 0.03))
            k += 1
        await bench.drain()


@cocotb.test()
async def test_equal_count_descent(dut):
    """DR-14: equal-count thresholds for G from 2 to 16, window partly and fully learned."""
    bench = GateBench(dut, 61)
    await bench.start()
    await window_runs(bench, MODE_EQUAL, list(range(2, 17)), 70, 40,
                      lambda rng: rng.randrange(0, 6000))
    dut._log.info(f"equal count: {bench.markers} markers, shifts {shifts()}")
    bench.finish(15 * 70)


@cocotb.test()
async def test_quiescent_descent(dut):
    """DR-14: quiescent thresholds at random fractions, window partly and fully learned."""
    bench = GateBench(dut, 62)
    await bench.start()
    await window_runs(bench, MODE_QUIESCENT, [2] * 10, 70, 40,
                      lambda rng: rng.randrange(0, 6000))
    bench.finish(10 * 70)


@cocotb.test()
async def test_large_window_sums(dut):
    """SR-3: frame weights near 2^47 and at the 48-bit limit, so the window total passes 2^32
    within two frames and approaches 2^54."""
    bench = GateBench(dut, 63)
    await bench.start()

    def weights(rng):
        choice = rng.random()
        if choice < 0.1:
            return WEIGHT_MAX
        if choice < 0.15:
            return 0
        return rng.randrange((1 << 47) - (1 << 44), (1 << 47) + (1 << 44))
    await window_runs(bench, MODE_EQUAL, [2, 5, 8, 16], 90, 64, weights)
    await window_runs(bench, MODE_QUIESCENT, [2, 2], 90, 64, weights)
    dut._log.info(f"large sums: {bench.markers} markers")
    bench.finish(6 * 90)


@cocotb.test()
async def test_flags_and_prediction(dut):
    """Fixed thresholds, reject flags, irregular frames, the inline gate from Ahat with
    PRED_EN, window clears and aborts in every mode, with marker backpressure."""
    bench = GateBench(dut, 64)
    bench.marker_ready = 0.4
    await bench.start()
    rng = bench.rng
    k = 0
    for round_index in range(12):
        mode = [MODE_FIXED, MODE_EQUAL, MODE_QUIESCENT][round_index % 3]
        window = rng.choice([1, 8, 30])
        count = rng.randrange(2, 17)
        thresholds = sorted(rng.randrange(-3000, 3000) for _ in range(15))
        bench.set_config(config(gate_count=count, gate_mode=mode, window_len=window,
                                reject_en=int(count < 16 and rng.random() < 0.7),
                                pred_en=int(rng.random() < 0.6), hysteresis=rng.choice([0, 40]),
                                threshold=thresholds, amp_min=-128, amp_max=127,
                                quiescent=rng.randrange(1 << 16), delay_comp=rng.randrange(8),
                                zone_enable=rng.randrange(1 << 16)))
        if round_index % 4 == 0:
            bench.abort()
        pred_en = bench.shadow[0].pred_en
        for _ in range(60):
            amplitude = rng.randrange(-160, 160)
            bench.frame(k, amplitude, rng.randrange(0, 500), low_count=int(rng.random() < 0.1),
                        irregular=int(pred_en and rng.random() < 0.15),
                        clear=int(rng.random() < 0.05), ahat=rng.randrange(-200, 200))
            k += 1
        await bench.drain()
    bench.finish(12 * 60)
    assert bench.taken >= 1, "o_frame_taken never pulsed"


@cocotb.test()
async def test_reset_group(dut):
    """Frames that arrive before the first frame group use the register reset values, a
    hysteresis of 0 among them, so the inline gate follows the amplitude across the threshold."""
    bench = GateBench(dut, 65)
    await bench.start()
    bench.shadow = reset_config()
    dut.i_frame_cfg.value = bench.shadow[1]
    rng = bench.rng
    for k in range(120):
        bench.frame(k, rng.randrange(-300, 300), rng.randrange(0, 500))
    await bench.drain()
    bench.finish(120)
    changes = sum(a != b for a, b in zip(bench.inline_gates, bench.inline_gates[1:]))
    assert changes >= 20, f"the inline gate changed only {changes} times"


def field_width(layout, name):
    return next(layout._field_width(f) for f in layout.fields if f[0] == name)


WINDOW_LIMIT = 1024


async def window_limit_scan(bench, window_len, shifted):
    """A new scan with WINDOW_LEN window_len: 1,024 frames in the low half of the bins, then
    shifted frames in the high half, so that every admission from the 1,025th on moves the
    thresholds by the entry it removes. Returns the seen reject flags and the model's
    thresholds of the frames of this scan."""
    rng = bench.rng
    bench.set_config(config(gate_count=4, gate_mode=MODE_EQUAL, window_len=window_len,
                            amp_min=-128, amp_max=127))
    bench.abort()
    first_marker, first_decision = len(bench.reject_flags), len(bench.decisions)
    for k in range(WINDOW_LIMIT + shifted):
        amplitude = rng.randrange(-128, 0) if k < WINDOW_LIMIT else rng.randrange(0, 128)
        bench.frame(k, amplitude, rng.randrange(1, 4000))
    await bench.drain()
    return (bench.reject_flags[first_marker:],
            [d["thresholds"] for d in bench.decisions[first_decision:]])


@cocotb.test()
async def test_window_len_limit(dut):
    """WINDOW_LEN 1,024, the largest window, then 2,047, which is clamped to 1,024. Each scan
    learns for 1,023 frames and from the 1,025th frame removes one entry for each it admits."""
    width = field_width(CONFIG, "window_len")
    assert width >= 11, f"window_len of frame_cfg_t is {width} bits, WINDOW_LEN has 11"
    bench = GateBench(dut, 66)
    bench.marker_ready = 0.9
    bench.valid_rate = 1.0
    await bench.start()
    for window_len, shifted in ((WINDOW_LIMIT, 400), (2047, 320)):
        flags, thresholds = await window_limit_scan(bench, window_len, shifted)
        learning = [k for k, reject in enumerate(flags) if reject & REJECT_LEARNING]
        moved = len({tuple(t) for t in thresholds[WINDOW_LIMIT:]})
        dut._log.info(f"WINDOW_LEN {window_len}: {len(flags)} markers, learning flag on "
                      f"{len(learning)} frames up to {max(learning, default=None)}, "
                      f"{moved} threshold sets after the window filled")
        assert len(flags) == WINDOW_LIMIT + shifted, \
            f"WINDOW_LEN {window_len}: {len(flags)} markers for {WINDOW_LIMIT + shifted} frames"
        assert learning == list(range(WINDOW_LIMIT - 1)), \
            f"WINDOW_LEN {window_len}: learning flag on {len(learning)} frames (last " \
            f"{max(learning, default=None)}), expected on frames 0 to {WINDOW_LIMIT - 2}"
        assert thresholds[-1][-1] >= 0 > thresholds[WINDOW_LIMIT - 1][-1], \
            f"WINDOW_LEN {window_len}: the top threshold did not move into the shifted " \
            f"amplitudes ({thresholds[WINDOW_LIMIT - 1]} to {thresholds[-1]})"
    bench.finish(2 * WINDOW_LIMIT + 720)


@cocotb.test()
async def test_lock_frames(dut):
    """Frames of a polarity lock phase are not admitted into the learning window: a lock phase
    at the scan start, then a window clear with a new lock phase behind it as a re-arm makes
    it, in both histogram modes and with fixed thresholds, with lock frames below threshold and
    a window clear inside a lock phase."""
    bench = GateBench(dut, 67)
    bench.marker_ready = 0.8
    await bench.start()
    rng = bench.rng
    window = 12
    lock_len = 20
    k = 0
    for mode in (MODE_EQUAL, MODE_QUIESCENT, MODE_FIXED):
        bench.set_config(config(gate_count=4, gate_mode=mode, window_len=window, amp_min=-128,
                                amp_max=127, quiescent=0x8000, reject_en=1,
                                threshold=sorted(rng.randrange(-100, 100) for _ in range(15))))
        bench.abort()
        first = len(bench.reject_flags)
        locks = []
        for phase in range(2):
            for index in range(lock_len + 2 * window):
                lock = int(index < lock_len)
                # the re-arm clears the window at the first frame of its lock phase
                clear = int((phase == 1 and index == 0) or (lock and rng.random() < 0.05))
                bench.frame(k, rng.randrange(-100, 100), rng.randrange(1, 3000), lock=lock,
                            clear=clear, low_count=int(lock and rng.random() < 0.1))
                locks.append((lock, clear))
                k += 1
        await bench.drain()

        # learning flag from the rule alone: set until WINDOW_LEN frames outside a lock phase
        # have been admitted since the last clear
        flags = bench.reject_flags[first:]
        assert len(flags) == len(locks), f"{len(flags)} markers for {len(locks)} frames"
        admitted = 0
        for number, ((lock, clear), reject) in enumerate(zip(locks, flags)):
            admitted = 0 if clear else admitted
            admitted += int(not lock)
            learning = mode != MODE_FIXED and admitted < window
            assert bool(reject & REJECT_LEARNING) == learning, \
                f"mode {mode}, frame {number} of the scan (lock {lock}): reject flags {reject}, " \
                f"{admitted} frames admitted"
        lock_learning = sum(1 for (lock, _), reject in zip(locks, flags)
                            if lock and reject & REJECT_LEARNING)
        dut._log.info(f"mode {mode}: {len(flags)} frames, {lock_learning} lock frames flagged "
                      f"as learning")
    bench.finish(3 * 2 * (lock_len + 2 * window))
