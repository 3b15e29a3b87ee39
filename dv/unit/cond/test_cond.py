import copy
import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env.packages import frame_path_packages
from env.ports import start_in_reset
from model.config import VARIANTS, FrameConfig
from model.fixed import wrap
from model.frame_path import FramePath, ZoneState, frame_weight, learned_state_zones
from phantom import coefficients

PACKAGES = frame_path_packages()
CONFIG = PACKAGES.layout("frame_cfg_t")
RESULT = PACKAGES.layout("cod_res_t")
SIDE = PACKAGES.layout("cod_side_t")
ZONE = PACKAGES.layout("zone_sample_t")
FRAME = PACKAGES.layout("frame_sample_t")

RES_SLOTS = 8
RATE_BINS = 16
BIN_WORDS = 21
PAD_WORD = 20
SECTIONS = 4
WATCHDOG = 200000
VARIANT = int(os.environ.get("FW_COND_VARIANT", "0"))
DESIGNS = ["butter_low", "butter_low_narrow", "butter_band", "cheby_low"]


class CondBench:
    """Drives center-of-distribution results into fw_cond and checks its zone and frame
    samples against the conditioning steps of the transaction model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.zones = VARIANTS[VARIANT].zones
        self.errors = []
        self.stopped = False
        self.cycle = 0
        self.credits = RES_SLOTS
        self.items = deque()
        self.expected_zones = deque()
        self.expected_frames = deque()
        self.rate_bins = deque()
        self.rate_due = deque()
        self.rate_delay = (3, 3)
        self.bins_given = set()
        self.frame_before = {}
        self.last_frame = None
        self.zone_ready = 1.0
        self.result_rate = 1.0
        self.result_period = 1
        self.frames_done = 0
        self.first_in = {}
        self.last_zone_out = {}
        self.frame_out = {}
        self.taken = 0
        self.takes = 0
        self.cod_bits = 24
        self.watchdog = WATCHDOG

        # frame sample output flow, drawn apart from the stimulus
        self.flow = random.Random(f"flow {seed}")
        self.frame_pattern = "always"
        self.frame_ready_rate = 1.0
        self.stall_left = 0
        self.held = {}
        self.frame_stalls = 0
        self.offer_stalls = 0
        self.longest_hold = 0
        self.hold_run = 0
        self.results_waiting = 0

        # reference state
        self.path = FramePath(VARIANT, models=None)
        self.active = FrameConfig(zones=self.zones)
        self.pending = set()
        self.enabled_before = 0
        self.bin = 0
        self.epoch = 0
        self.coef = [[0] * 32 for _ in range(RATE_BINS)]

    def fail(self, message):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    # setup

    async def start(self):
        dut = self.dut
        for name, layout in (("i_frame_cfg", CONFIG), ("i_res", RESULT), ("i_side", SIDE),
                             ("o_zone", ZONE), ("o_frame", FRAME)):
            width = len(getattr(dut, name))
            assert width == layout.width, f"{name} is {width} bits, package gives {layout.width}"
        start_in_reset(dut, dict(i_res_valid=0, i_res=0, i_side=0, i_frame_ready=1, i_zone_ready=1,
                                 i_rate_valid=0, i_rate_bin=0, i_frame_cfg=0, i_coef_wr_valid=0,
                                 i_coef_wr_addr=0, i_coef_wr_data=0), start_high=True)
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)

    async def write_coefficients(self, bins):
        """Shadow bank writes of every rate bin, one word per cycle."""
        dut = self.dut
        for rate_bin, words in enumerate(bins):
            for word in range(BIN_WORDS):
                await FallingEdge(dut.i_clk)
                dut.i_coef_wr_valid.value = 1
                dut.i_coef_wr_addr.value = (rate_bin << 5) | word
                dut.i_coef_wr_data.value = words[word] & ((1 << 18) - 1)
        await FallingEdge(dut.i_clk)
        dut.i_coef_wr_valid.value = 0
        self.shadow_coef = [[wrap(w, 18) for w in words] + [0] * (32 - BIN_WORDS)
                            for words in bins]

    def coefficient_bins(self, pads=None):
        bins = []
        for rate_bin in range(RATE_BINS):
            kind = DESIGNS[rate_bin % len(DESIGNS)]
            words = coefficients.quantize(coefficients.design(kind, SECTIONS))
            words += [0] * (PAD_WORD - len(words))
            pad = pads[rate_bin] if pads else self.rng.randrange(8)
            bins.append(words + [pad])
        return bins

    def random_config(self, sections=SECTIONS, enable=None, swap=False):
        zones = self.zones
        cfg = FrameConfig(zones=zones)
        cfg.zone_enable = ((1 << zones) - 1) if enable is None else enable
        cfg.baseline = self.rng.randrange(2, 9) if self.cod_bits == 24 else self.rng.randrange(16)
        cfg.sections = sections
        cfg.polarity = self.rng.getrandbits(zones)
        cfg.weight = [self.rng.randrange(-0x4000, 0x4000) for _ in range(16)]
        cfg.zone_lo = [self.rng.getrandbits(17) for _ in range(16)]
        cfg.zone_hi = [self.rng.getrandbits(17) for _ in range(16)]
        cfg.min_count = 0
        cfg.coef_swap = swap
        return cfg

    def apply(self, cfg):
        """Drive a frame group and return the epoch that stamps it."""
        self.dut.i_frame_cfg.value = CONFIG.pack(dict(
            zone_enable=cfg.zone_enable, zone_lo=cfg.zone_lo, zone_hi=cfg.zone_hi,
            baseline_shift=cfg.baseline, sections=cfg.sections, coef_swap=int(cfg.coef_swap),
            polarity=cfg.polarity, weight=cfg.weight))
        self.epoch ^= 1
        return self.epoch

    # reference

    def take(self, cfg):
        self.takes += 1
        self.pending |= learned_state_zones(self.active, cfg, self.zones)
        if cfg.coef_swap:
            self.coef = self.shadow_coef
        self.active = cfg

    def queue_abort(self, frame, cfg=None):
        epoch = self.epoch
        if cfg is not None:
            epoch = self.apply(cfg)
            self.take(cfg)
        self.items.append((dict(hdr=dict(frame=frame, zone=0, last=1, epoch=epoch, abort=1)),
                           0, frame))
        self.path.abort()
        self.last_frame = None
        self.enabled_before = 0
        self.bin = 0
        self.expected_zones.append(dict(frame=frame, abort=1))
        self.expected_frames.append(dict(frame=frame, epoch=epoch, abort=1))

    def queue_frame(self, frame, cfg=None, below_share=0.2, rate_bin=None, cods=None):
        """Results of one frame, and the samples the model gives for them. Cods are drawn at
        random unless given for every zone."""
        zones = self.zones
        epoch = self.epoch
        if cfg is not None:
            epoch = self.apply(cfg)
            self.take(cfg)
        cfg = self.active
        self.frame_before[frame] = self.last_frame
        self.last_frame = frame
        cfg_model = copy.copy(cfg)
        cfg_model.coef = self.coef
        enabled = [(cfg.zone_enable >> z) & 1 == 1 for z in range(zones)]
        restart = self.pending
        self.pending = set()
        for z in range(zones):
            if enabled[z] and not (self.enabled_before >> z) & 1:
                self.path.state[z] = ZoneState()
        self.enabled_before = cfg.zone_enable

        path = self.path
        net = []
        ys, us, valid = [0] * zones, [0] * zones, [False] * zones
        s = [0] * zones
        below_all = []
        for z in range(zones):
            below = self.rng.random() < below_share
            count = self.rng.randrange(0, 1 << 20)
            net.append(-count if below and self.rng.random() < 0.3 else (0 if below else count))
            cod = 0 if below else self.rng.randrange(-(1 << self.cod_bits), 1 << self.cod_bits)
            if cods is not None and not below:
                cod = cods[z]
            cod_y = 0
            if zones == 16 and not below:
                cod_y = self.rng.randrange(-(1 << self.cod_bits), 1 << self.cod_bits)
            below_all.append(below)
            if enabled[z]:
                _, ys[z] = path._condition(z, below, None if below else cod, cfg_model, self.bin)
                us[z] = path._transaxial(z, below, cod_y, cfg_model)
                s[z] = path._polarity(ys[z], z, cfg_model)
                valid[z] = path.state[z].valid
            result = dict(hdr=dict(frame=frame, zone=z, last=int(z == zones - 1), epoch=epoch,
                                   abort=0), below=int(below), net=net[-1], cod=cod)
            self.items.append((result, cod_y, frame))
            self.expected_zones.append(dict(
                frame=frame, zone=z, valid_sample=int(valid[z]), restart=int(z in restart),
                y=ys[z] if enabled[z] else None, u=us[z] if enabled[z] else None))
        combined, amplitude = path._combine(s, enabled, cfg_model)
        low_count = all(below_all[z] for z in range(zones) if enabled[z])
        self.expected_frames.append(dict(
            frame=frame, epoch=epoch, abort=0, low_count=int(low_count),
            clear_window=int(bool(restart)), weight=frame_weight(net, enabled),
            combined=combined, amplitude=amplitude))
        next_bin = self.rng.randrange(RATE_BINS) if rate_bin is None else rate_bin
        self.rate_bins.append(next_bin)
        self.bin = next_bin

    # cycle loop

    async def run(self):
        dut = self.dut
        current = None
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            if self.cycle > self.watchdog:
                self.fail(f"watchdog: {len(self.items)} results and "
                          f"{len(self.expected_frames)} frames left")
                self.stopped = True
                return

            # credits, taken groups
            if int(dut.o_res_credit.value):
                self.credits += 1
            if int(dut.o_frame_taken.value):
                self.taken += 1

            # results
            dut.i_res_valid.value = 0
            offered = (self.cycle % self.result_period == 0
                       and self.rng.random() < self.result_rate)
            if self.items and self.credits and offered:
                result, cod_y, frame = self.items.popleft()
                dut.i_res_valid.value = 1
                dut.i_res.value = RESULT.pack(result)
                dut.i_side.value = SIDE.pack(dict(cod_y=cod_y))
                self.credits -= 1
                self.first_in.setdefault(frame, self.cycle)

            # zone samples
            ready = int(self.rng.random() < self.zone_ready)
            dut.i_zone_ready.value = ready
            valid = int(dut.o_zone_valid.value)
            word = int(dut.o_zone.value) if valid else None
            self.check_held("zone", word, ready)
            if valid and ready:
                self.check_zone(ZONE.unpack(word))

            # rate bins, each answering a taken frame sample
            dut.i_rate_valid.value = 0
            if self.rate_due and self.cycle >= self.rate_due[0][0]:
                dut.i_rate_valid.value = 1
                dut.i_rate_bin.value = self.rate_bins.popleft()
                self.bins_given.add(self.rate_due.popleft()[1])

            # frame samples
            valid = int(dut.o_frame_valid.value)
            ready = self.frame_ready(valid)
            dut.i_frame_ready.value = ready
            word = int(dut.o_frame.value) if valid else None
            self.check_held("frame", word, ready)
            self.count_stalls(valid, ready)
            if valid and ready:
                got = FRAME.unpack(word)
                self.check_frame(got)
                if not got["abort"]:
                    low, high = self.rate_delay
                    delay = low if low == high else self.flow.randint(low, high)
                    self.rate_due.append((self.cycle + delay, got["frame"]))

    def frame_ready(self, valid):
        """Ready of the frame sample output in this cycle. A sample is offered in the first
        cycle it is valid, or in the cycle after a transfer when the next one follows."""
        offer = valid and self.held.get("frame") is None
        ready = 1
        if self.stall_left:
            self.stall_left -= 1
            ready = 0
        elif self.frame_pattern == "random":
            ready = int(self.flow.random() < self.frame_ready_rate)
        elif self.frame_pattern == "long":
            if self.flow.random() < 0.01 or (offer and self.flow.random() < 0.5):
                self.stall_left = self.flow.randrange(100, 1500)
                ready = 0
        elif self.frame_pattern == "offer" and offer:
            self.stall_left = self.flow.choice([0, 0, 1, 2, 5, self.flow.randrange(6, 80)])
            ready = 0
        if offer and not ready:
            self.offer_stalls += 1
        return ready

    def count_stalls(self, valid, ready):
        if valid and not ready:
            self.frame_stalls += 1
            self.hold_run += 1
            self.longest_hold = max(self.longest_hold, self.hold_run)
            if self.items and not self.credits:
                self.results_waiting += 1
        else:
            self.hold_run = 0

    def check_held(self, name, word, ready):
        """A sample not taken must stay valid with the same data up to its transfer."""
        held = self.held.get(name)
        if held is not None and word != held:
            now = "withdrawn" if word is None else f"changed to {word:#x}"
            self.fail(f"{name} sample {held:#x} {now} before it was taken")
        self.held[name] = word if word is not None and not ready else None

    def check_zone(self, got):
        if not self.expected_zones:
            self.fail(f"unexpected zone sample {got}")
            return
        want = self.expected_zones.popleft()
        hdr = got["hdr"]
        if want.get("abort"):
            if not hdr["abort"] or hdr["frame"] != want["frame"]:
                self.fail(f"zone sample {got}, expected the abort item of frame {want['frame']}")
            return

        # the biquads of a frame wait for the rate bin of the frame before
        before = self.frame_before[want["frame"]]
        if before is not None and before not in self.bins_given:
            self.fail(f"frame {want['frame']} zone {want['zone']} left before the rate bin of "
                      f"frame {before} was given")
        self.last_zone_out[want["frame"]] = self.cycle
        label = f"frame {want['frame']} zone {want['zone']}"
        checks = [("frame", hdr["frame"], want["frame"]), ("zone", hdr["zone"], want["zone"]),
                  ("abort", hdr["abort"], 0),
                  ("last", hdr["last"], int(want["zone"] == self.zones - 1)),
                  ("valid_sample", got["valid_sample"], want["valid_sample"]),
                  ("restart", got["restart"], want["restart"])]
        if want["y"] is not None:
            checks += [("y", got["y"], want["y"]), ("u", got["u"], want["u"])]
        for name, value, expected in checks:
            if value != expected:
                self.fail(f"{label}: {name} {value}, model {expected}")

    def check_frame(self, got):
        if not self.expected_frames:
            self.fail(f"unexpected frame sample {got}")
            return
        want = self.expected_frames.popleft()
        self.frame_out[want["frame"]] = self.cycle
        self.frames_done += 1
        for name, expected in want.items():
            if got[name] != expected:
                self.fail(f"frame {want['frame']}: {name} {got[name]}, model {expected}")

    async def drain(self):
        """Every queued result in and every sample out, every group taken, and the coefficient
        fetch of the next rate bin given time to finish."""
        while (self.items or self.expected_frames or self.expected_zones
               or self.taken < self.takes):
            await RisingEdge(self.dut.i_clk)
            if self.errors and self.errors[0].startswith("watchdog"):
                break
        for _ in range(50):
            await RisingEdge(self.dut.i_clk)
        while self.rate_due and not self.stopped:
            await RisingEdge(self.dut.i_clk)

    async def group_taken(self):
        """The frame group input holds until fw_cond has taken the group on it."""
        while self.taken < self.takes and not self.stopped:
            await RisingEdge(self.dut.i_clk)

    def latencies(self, frames):
        return [(self.last_zone_out[f] - self.first_in[f], self.frame_out[f] - self.first_in[f])
                for f in frames]


async def first_group(bench, cfg):
    """Coefficients into the shadow bank, then the first frame carries the swap."""
    await bench.write_coefficients(bench.coefficient_bins())
    cfg.coef_swap = True
    return cfg


@cocotb.test()
async def test_conditioning_latency(dut):
    """Frames of every zone enabled at 4 sections, results offered back to back and every third
    cycle (the total-body divider rate), checked against the model. Prints the cycles
    from the first result of a frame to its last zone sample and to its frame sample."""
    bench = CondBench(dut, 11)
    await bench.start()
    cfg = await first_group(bench, bench.random_config())
    cocotb.start_soon(bench.run())

    frames = 12
    bench.queue_frame(0, cfg, below_share=0.0)
    await bench.drain()
    for period, label in ((1, "back to back"), (3, "one result every third cycle")):
        bench.result_period = period
        measured = []
        for frame in range(100 * period + 1, 100 * period + frames):
            bench.queue_frame(frame, below_share=0.1)
            await bench.drain()
            measured.append(frame)
        results = bench.latencies(measured)
        zone_worst = max(r[0] for r in results)
        frame_worst = max(r[1] for r in results)
        dut._log.info(f"{bench.zones} zones, {SECTIONS} sections, results {label}: first result "
                      f"to last zone sample {zone_worst} cycles, to frame sample "
                      f"{frame_worst} cycles (worst of {len(results)} frames)")
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    assert bench.frames_done == 2 * frames - 1


@cocotb.test()
async def test_reconfig_and_backpressure(dut):
    """Frame groups that change the sections, zones, polarity, weights and coefficient bank,
    aborts, below-threshold zones and back-pressure on both outputs, against the model."""
    bench = CondBench(dut, 23)
    await bench.start()
    cfg = await first_group(bench, bench.random_config())
    cocotb.start_soon(bench.run())
    bench.queue_frame(0, cfg)
    await bench.drain()

    rng = bench.rng
    frame = 1
    for step in range(40):
        bench.zone_ready = rng.choice([1.0, 0.5, 0.2])
        bench.dut.i_frame_ready.value = 1
        bench.result_rate = rng.choice([1.0, 0.5])
        roll = rng.random()
        if roll < 0.08:
            bench.queue_abort(frame, bench.random_config(sections=rng.randrange(5))
                              if rng.random() < 0.5 else None)
        elif roll < 0.25:
            enable = rng.getrandbits(bench.zones) | 1
            new = bench.random_config(sections=rng.randrange(5), enable=enable)
            if rng.random() < 0.3:
                await bench.drain()
                await bench.write_coefficients(bench.coefficient_bins())
                new.coef_swap = True
            bench.queue_frame(frame, new, below_share=rng.choice([0.0, 0.3, 0.8]))
        else:
            bench.queue_frame(frame, below_share=rng.choice([0.0, 0.3, 0.8, 1.0]))
        frame += 1
        await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    assert bench.frames_done == frame


@cocotb.test()
async def test_extremes(dut):
    """Coefficient words at the 18-bit extremes (a1 = -2^17, a2 = -2^17 or 2^17 - 1) so the
    feedback saturates, cods over 2^31, every baseline length, long holds, random pads per bin
    and zones toggled."""
    bench = CondBench(dut, 77)
    bench.cod_bits = 31
    await bench.start()
    rng = bench.rng
    bins = []
    for rate_bin in range(RATE_BINS):
        words = []
        for s in range(SECTIONS):
            words += [rng.choice([-(1 << 17), (1 << 17) - 1, rng.randrange(-(1 << 17), 1 << 17)])
                      for _ in range(3)]
            words += [-(1 << 17), rng.choice([-(1 << 17), (1 << 17) - 1, 0])]
        bins.append(words + [rng.randrange(8) | (rng.getrandbits(15) << 3)])
    await bench.write_coefficients(bins)
    cfg = bench.random_config()
    cfg.coef_swap = True
    cocotb.start_soon(bench.run())
    bench.queue_frame(0, cfg, below_share=0.0)
    await bench.drain()
    frame = 1
    for step in range(80):
        bench.zone_ready = rng.choice([1.0, 0.3])
        roll = rng.random()
        if roll < 0.1:
            enable = rng.getrandbits(bench.zones)
            new = bench.random_config(sections=rng.randrange(5), enable=enable)
            bench.queue_frame(frame, new, below_share=rng.choice([0.0, 0.5, 1.0]))
        elif roll < 0.14:
            bench.queue_abort(frame)
        else:
            bench.queue_frame(frame, below_share=rng.choice([0.0, 0.9, 1.0]))
        frame += 1
        await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    assert bench.frames_done == frame


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset while a frame is halfway through the zone pipeline, with every RAM row holding live
    state, then a new scan against a fresh model."""
    bench = CondBench(dut, 91)
    await bench.start()
    cfg = await first_group(bench, bench.random_config())
    task = cocotb.start_soon(bench.run())
    bench.queue_frame(0, cfg, below_share=0.0)
    await bench.drain()
    for frame in range(1, 6):
        bench.queue_frame(frame, below_share=0.0)
        await bench.drain()
    assert not bench.errors, bench.errors[0]
    bench.queue_frame(6, below_share=0.0)
    for _ in range(bench.zones // 2 + 8):
        await RisingEdge(dut.i_clk)
    task.cancel()
    dut.i_rst_n.value = 0
    dut.i_res_valid.value = 0
    dut.i_rate_valid.value = 0
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)
    fresh = CondBench(dut, 92)
    fresh.epoch = 0
    cfg = await first_group(fresh, fresh.random_config())
    cocotb.start_soon(fresh.run())
    fresh.queue_frame(0, cfg, below_share=0.3)
    await fresh.drain()
    for frame in range(1, 12):
        fresh.queue_frame(frame, below_share=0.3)
        await fresh.drain()
    assert not fresh.errors, f"{len(fresh.errors)} mismatches, first: {fresh.errors[0]}"
    assert fresh.frames_done == 12


@cocotb.test()
async def test_full_weight_range(dut):
    """Zone weights over the whole signed 16-bit range, both ends included, and weights from 1.5
    up and below -1.5, whose top Booth digit is +2 or -2. Cods reach 2^31, so the zone samples
    also reach their limits. Every frame takes a new frame group."""
    bench = CondBench(dut, 131)
    bench.cod_bits = 31
    await bench.start()
    rng = bench.rng
    edges = [-0x8000, -0x7FFF, -0x6001, -0x4000, -1, 0, 1, 0x4000, 0x6000, 0x7FFF]

    def weights():
        return [rng.choice(edges) if rng.random() < 0.4 else rng.randrange(-0x8000, 0x8000)
                for _ in range(16)]

    cfg = await first_group(bench, bench.random_config())
    cfg.weight = weights()
    cocotb.start_soon(bench.run())
    bench.queue_frame(0, cfg, below_share=0.0)
    await bench.drain()
    frames = 40
    for frame in range(1, frames):
        new = bench.random_config()
        new.weight = weights()
        bench.queue_frame(frame, new, below_share=rng.choice([0.0, 0.2]))
        await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    assert bench.frames_done == frames


@cocotb.test()
async def test_rounding_ties(dut):
    """One section with b0 of one LSB and the other coefficients 0, then b0 of minus one LSB,
    and zone inputs d = 32640 and then d = -32640. Each puts the section sum exactly on the
    rounding tie of v and gives v = 128, which is again a tie for y, so y = 1. A sum one LSB
    low, as from a lost negation bit of a Booth row, gives y = 0."""
    bench = CondBench(dut, 141)
    await bench.start()
    zones = bench.zones
    tie = 32640

    def single_section(b0):
        words = [b0, 0, 0, 0, 0] + [0] * (PAD_WORD - 5)
        return [words + [0] for _ in range(RATE_BINS)]

    def ties_reached():
        got = [entry["y"] for entry in list(bench.expected_zones)[-zones:]]
        assert got == [1] * zones, f"model gives y = {got}, the cods miss the tie"

    cfg = bench.random_config(sections=1)
    cfg.baseline = 0
    await bench.write_coefficients(single_section(1))
    cfg.coef_swap = True
    cocotb.start_soon(bench.run())
    bench.queue_frame(0, cfg, below_share=0.0, cods=[0] * zones)
    bench.queue_frame(1, below_share=0.0, cods=[tie] * zones)
    ties_reached()
    await bench.drain()

    await bench.write_coefficients(single_section(-1))
    swap = copy.copy(cfg)
    swap.coef_swap = True
    bench.queue_frame(2, swap, below_share=0.0, cods=[0] * zones)
    ties_reached()
    await bench.drain()
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    assert bench.frames_done == 3


@cocotb.test()
async def test_frame_backpressure(dut):
    """Frame samples held back as the prediction unit holds them: ready at random, low for long
    stalls and low in the cycle a sample is first offered, with rate bins answered up to 400
    cycles after the transfer. Frames come in bursts, so the results of later frames wait behind
    a held sample. Every sample must equal the model and stay on its port unchanged until it is
    taken, and no zone of a frame may leave before the rate bin of the frame before."""
    bench = CondBench(dut, 151)
    await bench.start()
    cfg = await first_group(bench, bench.random_config())
    cocotb.start_soon(bench.run())
    bench.queue_frame(0, cfg)
    await bench.drain()

    rng = bench.rng
    frame = 1
    seen = {}
    for pattern in ("random", "long", "offer"):
        bench.frame_pattern = pattern
        before = (bench.frame_stalls, bench.offer_stalls, bench.results_waiting)
        bench.longest_hold = 0
        for burst in range(8):
            bench.zone_ready = rng.choice([1.0, 0.5])
            bench.result_rate = rng.choice([1.0, 0.5])
            bench.frame_ready_rate = rng.choice([0.5, 0.2, 0.05])
            bench.rate_delay = rng.choice([(3, 3), (1, 40), (100, 400)])

            # aborts and coefficient writes only with nothing in flight
            roll = rng.random()
            if roll < 0.15:
                bench.queue_abort(frame, bench.random_config(sections=rng.randrange(5))
                                  if rng.random() < 0.5 else None)
                frame += 1
            elif roll < 0.3:
                await bench.write_coefficients(bench.coefficient_bins())
                new = bench.random_config()
                new.coef_swap = True
                bench.queue_frame(frame, new, below_share=0.1)
                frame += 1

            for _ in range(rng.randrange(3, 7)):
                if rng.random() < 0.25:
                    await bench.group_taken()
                    enable = rng.getrandbits(bench.zones) | 1
                    new = bench.random_config(sections=rng.randrange(5), enable=enable)
                    bench.queue_frame(frame, new, below_share=rng.choice([0.0, 0.3]))
                else:
                    bench.queue_frame(frame, below_share=rng.choice([0.0, 0.3, 1.0]))
                frame += 1
            await bench.drain()
        seen[pattern] = (bench.frame_stalls - before[0], bench.offer_stalls - before[1],
                         bench.results_waiting - before[2], bench.longest_hold)
        dut._log.info(f"{pattern}: {seen[pattern][0]} cycles held, {seen[pattern][1]} offers "
                      f"held, {seen[pattern][2]} cycles with results waiting for a credit, "
                      f"longest hold {seen[pattern][3]} cycles")

    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    assert bench.frames_done == frame
    for pattern, (stalls, offers, waiting, longest) in seen.items():
        assert stalls and offers and waiting, f"{pattern}: the frame output was never held " \
            f"with results waiting ({stalls} held, {offers} offers held, {waiting} waiting)"
    assert seen["long"][3] >= 100, f"longest hold {seen['long'][3]} cycles"
