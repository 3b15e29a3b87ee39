import dataclasses

import numpy as np
import pyuvm
from scipy import signal

from env.hostmem import HostMemory
from env.uvm import FwTest
from env.words import Beat
from model import config
from model.config import (COEF_BASE, FRAME_GROUP, build_register_map, decode_frame_config,
                          register_address)
from model.frame_path import FloatFramePath, FramePath, decode_marker
from model.fw_model import OKAY
from phantom import (BreathingTrace, Phantom, coefficients, event_word, pack_beats, ring_table,
                     scripted_words, time_tag_word, zone_bounds)

LATENCY_LIMIT = 4096
AGREEMENT_TARGET = 0.99
FILTER_TOLERANCE = 4
RECORD_BASE = 0x0000_0012_3456_7000
RECORD_SLOTS = 256

# a section of gain -2, exact because b0 = -2.0 is a power of two in the coefficient format
GAIN_SECTION = [-(1 << 17), 0, 0, 0, 0]
WEIGHT_ONE = 1 << 14
WEIGHT_MINUS_TWO = 0x8000

# uniform ring table of the resolution scans, so that zones can carry translated copies of one
# event pattern; each zone spans BAND ring sums
UNIFORM_OFFSET = 200
UNIFORM_PITCH = 4
BAND = 128


class TwinFramePath(FramePath):
    """The bit-exact frame path with the floating-point twin run on the same frames."""

    def __init__(self, variant):
        self.twin = FloatFramePath(variant, leader=self)
        super().__init__(variant)

    def abort(self, cfg=None):
        super().abort(cfg)
        self.twin.abort(cfg)

    def close_frame(self, frame, events, cfg):
        result = super().close_frame(frame, events, cfg)
        self.last["float"] = self.twin.close_frame(frame, events, cfg)
        self.last["cfg"] = cfg
        self.last["events"] = events
        return result


class FrameTest(FwTest):
    frame_path_factory = TwinFramePath
    max_cycles = 600_000

    async def body(self, bench):
        self.bench = bench
        self.sizes = bench.variant
        self.zones = bench.variant.zones
        self.lanes = bench.variant.lanes
        self.rng = np.random.default_rng(self.seed)
        self.log = bench.dut._log
        self.table = ring_table(self.sizes.rings)
        self.bounds, (self.low, self.high) = zone_bounds(self.table, self.zones)
        await bench.load_ring_table(self.table)
        await bench.load_padding()
        await self.run()

    async def run(self):
        raise NotImplementedError

    # set-up

    def regs(self, **fields):
        regs = {
            "FRAME_LEN": 1,
            "AXIAL_LO": self.low,
            "AXIAL_HI": self.high,
            "ZONE_ENABLE": (1 << self.zones) - 1,
            "MIN_COUNT": 3,
            "BASELINE": 4,
            "SECTIONS": 0,
            "POLARITY": sum(1 << z for z in range(self.zones) if z % 3 == 2),
            "GATE_CTRL": gate_ctrl(4),
            "HYSTERESIS": 0,
            "AMP_MIN": 0x8000,
            "AMP_MAX": 0x7FFF,
        }
        for i, value in enumerate([-600, 0, 600] + [30000] * 12):
            regs[f"THRESHOLD{i}"] = value & 0xFFFF
        for z in range(16):
            regs[f"WEIGHT{z}"] = (16384 // self.zones) if z < self.zones else 0
        for z, (lo, hi) in enumerate(self.bounds):
            regs[f"ZONE_LO{z}"] = lo
            regs[f"ZONE_HI{z}"] = hi
        regs.update(fields)
        return regs

    async def program(self, regs, coefs=None, commit=True, wait=True):
        bench = self.bench
        if wait:
            await bench.wait_commit(1)
        await bench.write_many(regs)
        if coefs is not None:
            await self.coefficients(0, coefs)
        if commit:
            await self.commit(wait=not self.scanning())

    async def commit(self, wait=True):
        bench = self.bench
        resp = await bench.commit_frame(wait=False)
        if resp == OKAY and wait:
            await bench.wait_commit(1)
        return resp

    async def coefficients(self, rate_bin, words, start=0):
        for i, value in enumerate(words):
            address = COEF_BASE + 4 * (32 * rate_bin + start + i)
            await self.bench.write(address, value & 0x3FFFF, expect=OKAY)

    def scanning(self):
        return self.bench.model.scanning

    async def load_transaxial(self):
        """A transaxial table, so that the total-body sums are defined."""
        if self.zones != 16:
            return
        for crystal in range(1024):
            x = (crystal % 32) * 3 - 48
            y = (crystal // 32) * 3 - 48
            await self.bench.write(config.XTAL_BASE + 4 * crystal,
                                   (x & 0xFFFF) | ((y & 0xFFFF) << 16), expect=0)

    # stimulus

    def send(self, pairs):
        beats = []
        for data, keep in pairs:
            words, keeps = [], []
            for lane in range(self.lanes):
                lane_keep = (keep >> (8 * lane)) & 0xFF
                keeps.append(lane_keep)
                words.append((data >> (64 * lane)) & ((1 << 64) - 1) if lane_keep else None)
            beats.append(Beat(words, keeps))
        self.bench.send(beats)
        return len(beats)

    def send_words(self, words, single=0.1):
        return self.send(pack_beats(words, self.lanes, self.rng, single))

    async def send_phases(self, phases):
        """Enables the block and sends scripted frames in phases, each phase after its register
        changes are committed. The frames of all phases form one scan."""
        await self.bench.enable()
        tag = 0
        for change, frames in phases:
            if change:
                await self.bench.wait_sent()
                await self.program(change)
            words = scripted_words(self.table, frames, self.rng, start_tag=tag)
            self.send_words(words if tag == 0 else words[1:])
            tag += len(frames)

    async def wait_beats(self, count, limit=400_000):
        bench = self.bench
        await bench.until(lambda: bench.model.beat_index >= count, limit,
                          lambda: f"{bench.model.beat_index} of {count} beats", step=16)

    def zone_events(self, counts, delayed, spread=0.25, bounds=None):
        """Scripted events of one frame, prompts near each zone centre and delayed ones spread."""
        events = []
        for z, (lo, hi) in enumerate(bounds or self.bounds):
            middle = (lo + hi) / 2
            width = (hi - lo) * spread
            events += [(self.rng.uniform(middle - width, middle + width), 0)
                       for _ in range(int(counts[z]))]
            events += [(self.rng.uniform(lo, hi), 1) for _ in range(int(delayed[z]))]
        order = self.rng.permutation(len(events))
        return [events[i] for i in order]

    def phantom(self, periods, seed, rate_per_zone, period, **extra):
        return Phantom(self.table, periods=periods, seed=seed, zones=self.zones,
                       rate=rate_per_zone * self.zones, period=period, **extra)

    # results

    def frames(self):
        """Frames of the model that the scoreboard matched to an output marker, in order."""
        history = self.bench.model.frame_path.history
        matched = len(self.bench.scoreboard.markers_out)
        return history[:matched]

    def latencies(self):
        return [cycle - marker.close_cycle for marker, cycle in self.bench.scoreboard.markers_out]

    async def finish(self, minimum_frames):
        bench = self.bench
        await bench.drain()
        bench.coverage.sample_bench(bench)
        frames = self.frames()
        assert len(bench.model.frame_path.history) == len(frames), \
            f"{len(frames)} of {len(bench.model.frame_path.history)} markers matched"
        assert len(frames) >= minimum_frames, f"only {len(frames)} frames closed"
        for name in ("CNT_FRAMES", "CNT_MARKERS", "CNT_LOW_ZONE", "CNT_REJECT"):
            await bench.read_exact(name)
        return frames


def gate_ctrl(count, reject=0, delay=0, mode=0):
    return count | (reject << 8) | (mode << 12) | (delay << 16)


def with_tag_offset(words, offset):
    return [(w & ~0xFFFF_FFFF) | ((w + offset) & 0xFFFF_FFFF) if w >> 62 == 1 else w
            for w in words]


def group_delay(words, sections, frequency):
    if sections == 0:
        return 0.0
    b, a = signal.sos2tf(coefficients.quantized_sos(words, sections))
    _, delay = signal.group_delay((b, a), w=[2 * np.pi * frequency])
    return float(delay[0])


def phase_delay(words, sections, frequency):
    """Delay in frames of a sinusoid of the given frequency through the quantized cascade."""
    omega = 2 * np.pi * frequency
    _, response = signal.freqz(*signal.sos2tf(coefficients.quantized_sos(words, sections)),
                               worN=np.linspace(0.0, omega, 64))
    return float(-np.unwrap(np.angle(response))[-1] / omega)


def frame_config(sizes, table, regs, words):
    full = {a: r.reset for a, r in build_register_map(sizes).items() if r.access == FRAME_GROUP}
    for name, value in regs.items():
        full[register_address(name)] = value
    bank = [coefficients.table_bin(words)] + [[0] * 32 for _ in range(15)]
    bank = [[w & 0x3FFFF for w in row] for row in bank]
    return decode_frame_config(full, bank, table, sizes.zones)


def true_gate_report(frames, truth, log, label):
    """Retrospective gate of each stamped frame against the phantom's gate of that frame."""
    pairs = []
    for frame in frames:
        stamped = frame["frame"]
        if stamped < len(truth) and frame["retro_gate"] != 15:
            pairs.append((truth[stamped], frame["retro_gate"]))
    if not pairs:
        log.info(f"{label}: no frame to compare with the phantom")
        return None
    exact = np.mean([a == b for a, b in pairs])
    near = np.mean([abs(a - b) <= 1 for a, b in pairs])
    log.info(f"{label}: retrospective gate equals the phantom's true gate in {100 * exact:.1f}% "
             f"of {len(pairs)} frames, within one gate in {100 * near:.1f}%")
    return exact


def held_cod_changes(words, table, lo, hi, min_count):
    """Per frame of a one-tag-per-frame word list (opening tag first), the change of the zone's
    held center of distribution, worked out from the words alone: x(k) - x(k-1), 0 on the
    first valid frame, before it and while the zone holds."""
    frames, current = [], []
    for word in words[1:]:
        if word >> 62 == 1:
            frames.append(current)
            current = []
        elif word >> 62 == 0:
            current.append(word)
    changes, held = [], None
    for events in frames:
        net = total = 0
        for word in events:
            position = table[(word >> 52) & 0x3FF] + table[(word >> 32) & 0x3FF]
            if lo <= position <= hi:
                weight = -1 if (word >> 13) & 1 else 1
                net += weight
                total += weight * position
        if net < max(min_count, 1):
            changes.append(0)
            continue
        quotient = abs(total) * 256 // abs(net)
        cod = quotient if (total < 0) == (net < 0) else -quotient
        cod = max(-(1 << 31), min((1 << 31) - 1, cod))
        changes.append(0 if held is None else cod - held)
        held = cod
    return changes


@pyuvm.test()
class test_cod_sums_exact(FrameTest):
    seed = 11
    gaps = 0.2

    async def run(self):
        bench, zones, rng = self.bench, self.zones, self.rng

        # overlapping zones, a narrower window, one zone off
        regs = self.regs(MIN_COUNT=3, BASELINE=2, FRAME_LEN=2, AXIAL_LO=self.low + 300,
                         AXIAL_HI=self.high - 300,
                         ZONE_ENABLE=((1 << zones) - 1) & ~(1 << 1),
                         POLARITY=int(rng.integers(0, 1 << zones)))
        for z, (lo, hi) in enumerate(self.bounds):
            regs[f"ZONE_LO{z}"] = max(0, lo - 150)
            regs[f"ZONE_HI{z}"] = hi + 150
            regs[f"WEIGHT{z}"] = int(rng.integers(-12000, 12000)) & 0xFFFF
        await self.program(regs)

        frames = []
        for _ in range(40):
            events = self.zone_events(rng.integers(0, 30, zones), rng.integers(0, 6, zones),
                                      spread=0.6)
            events += [(rng.uniform(2 * self.table[0], 2 * self.table[-1]),
                        int(rng.integers(0, 2))) for _ in range(int(rng.integers(0, 10)))]
            frames.append(events)
        words = scripted_words(self.table, frames, rng, frame_len=2)
        await bench.enable()
        self.send_words(words, single=0.2)
        tag = 80

        # one zone alone at unit weight and a slow baseline, so A follows its cod
        for zone in (0, zones - 1):
            await bench.wait_sent()
            solo = dict(regs, ZONE_ENABLE=1 << zone, BASELINE=15, POLARITY=0, AXIAL_LO=0,
                        AXIAL_HI=0x1FFFF, FRAME_LEN=1)
            solo[f"WEIGHT{zone}"] = WEIGHT_ONE
            await self.program(solo)
            frames = [self.zone_events(rng.integers(5, 40, zones), rng.integers(0, 4, zones),
                                       spread=0.5) for _ in range(12)]
            more = scripted_words(self.table, frames, rng, frame_len=1, start_tag=tag)[1:]
            tag += 12
            self.send_words(more, single=0.2)

        # A resolves the cod to its LSB: a scan per zone with BASELINE 0, so d = x(k) - x(k-1),
        # and four sections of gain -2 at weight 1.0, so y = 16 d, C = 16 d and A = d exactly
        # while |d| < 2^15
        exact = []
        min_count = 6
        for zone in (0, zones - 1):
            await bench.drain()
            await bench.enable(False)
            setting = dict(regs, ZONE_ENABLE=1 << zone, BASELINE=0, SECTIONS=4, POLARITY=0,
                           AXIAL_LO=0, AXIAL_HI=0x1FFFF, FRAME_LEN=1, MIN_COUNT=min_count)
            setting[f"WEIGHT{zone}"] = WEIGHT_ONE
            setting[f"ZONE_LO{zone}"], setting[f"ZONE_HI{zone}"] = self.bounds[zone]
            await self.program(setting, coefs=GAIN_SECTION * 4)
            words = scripted_words(self.table, self.drifting_frames(zone, 20), rng,
                                   frame_len=1, start_tag=tag + 1)
            tag += 21
            first = len(bench.model.frame_path.history)
            await bench.enable()
            self.send_words(words, single=0.2)
            exact.append((zone, words, first))

        frames = await self.finish(95)
        valid = sum(1 for f in frames for z in range(zones) if not f["below"][z])
        self.log.info(f"cod: {len(frames)} frames, {valid} zone results exact, low zones "
                      f"{bench.model.frame_path.low_zone}")

        history = bench.model.frame_path.history
        for zone, words, first in exact:
            lo, hi = self.bounds[zone]
            wanted = held_cod_changes(words, self.table, lo, hi, min_count)
            scan = history[first:first + len(wanted)]
            model = [f["amplitude"] for f in scan]
            held = sum(1 for f in scan if f["below"][zone])
            self.log.info(f"cod LSB scan of zone {zone}: {len(scan)} frames, {held} held, "
                          f"A = {model}")
            assert len(scan) == len(wanted), f"zone {zone}: {len(scan)} of {len(wanted)} frames"
            assert max(abs(a) for a in wanted) < 1 << 15, f"zone {zone}: cod change too large"
            assert model == wanted, f"zone {zone}: model A {model}, cod changes {wanted}"
            assert held >= 2 and sum(1 for a in wanted if a) >= 12, \
                f"zone {zone}: stimulus missed held frames or cod changes"

    def drifting_frames(self, zone, count):
        """Frames whose prompts sit within 50 of a centre that wanders by up to 30, so the cod
        changes by less than 2^15 of its LSBs. Every fifth frame is below MIN_COUNT 6, and every
        frame has strays in the other zones."""
        rng = self.rng
        lo, hi = self.bounds[zone]
        frames = []
        for k in range(count):
            centre = (lo + hi) / 2 + 30 * np.sin(0.9 * k)
            prompts = int(rng.integers(0, 5)) if k % 5 == 3 else int(rng.integers(12, 30))
            events = [(rng.uniform(centre - 50, centre + 50), 0) for _ in range(prompts)]
            events += [(rng.uniform(centre - 50, centre + 50), 1)
                       for _ in range(int(rng.integers(0, 3)))]
            for other, (other_lo, other_hi) in enumerate(self.bounds):
                if other != zone:
                    events.append((rng.uniform(other_lo + 100, other_hi - 100),
                                   int(rng.integers(0, 2))))
            frames.append([events[i] for i in rng.permutation(len(events))])
        return frames


@pyuvm.test()
class test_filter_vs_sosfilt(FrameTest):
    seed = 12

    async def run(self):
        bench, zones, rng = self.bench, self.zones, self.rng
        designs = [("butter_low", 4, 0), ("cheby_low", 3, zones - 1),
                   ("random", 2, zones // 2), ("butter_band", 2, 1)]
        phantom = self.phantom(48, 12, 11.0, 10.0)
        await self.record_setup()
        programmed = []
        for kind, sections, zone in designs:
            words = coefficients.quantize(coefficients.design(kind, sections, rng))
            regs = self.regs(ZONE_ENABLE=1 << zone, POLARITY=0, BASELINE=3, SECTIONS=sections,
                             MIN_COUNT=2)
            for z in range(16):
                regs[f"WEIGHT{z}"] = WEIGHT_ONE if z == zone else 0
            await bench.enable(False)
            await self.program(regs, coefs=words)
            first = len(bench.model.frame_path.history)
            await bench.write("CTRL", (1 << config.CTRL_ENABLE)
                              | (1 << config.CTRL_TRACE_ENABLE), expect=OKAY)
            self.send(phantom.beats(self.lanes, single=0.1))
            await bench.drain()
            await self.memory.wait_idle()
            programmed.append((kind, sections, zone, words, first,
                               len(bench.model.frame_path.history)))
        await bench.cycles(16)
        _, overflow, drop = bench.model.trace_settle()
        for message in bench.model.trace.errors:
            bench.error(message)
        assert overflow == 0 and drop == 0, f"{overflow} records overflowed, {drop} dropped"
        resolved = await self.resolution_scans()
        await bench.enable(False)

        frames = await self.finish(340)
        failures = []
        worst = 0.0
        for kind, sections, zone, words, first, last in programmed:
            scan = frames[first:last]
            d = np.array([f["d"][zone] for f in scan], dtype=float)
            y = np.array([f["y"][zone] for f in scan], dtype=float)
            seen = np.array([f["amplitude"] for f in scan], dtype=float)
            written = self.combined_written(first, scan)
            valid = [i for i, f in enumerate(scan) if not f["below"][zone]]
            assert valid, f"{kind}: zone {zone} never valid"
            start = valid[0]
            reference = signal.sosfilt(coefficients.quantized_sos(words, sections), d[start:])
            model_error = np.max(np.abs(y[start:] - reference))

            # the record carries C, which is y itself for one zone at weight 1.0
            block_error = np.max(np.abs(written[start:] - reference))
            worst = max(worst, block_error)

            # the marker carries y / 16 rounded down
            low = 16 * seen[start:] - FILTER_TOLERANCE
            high = 16 * seen[start:] + 15 + FILTER_TOLERANCE
            outside = np.nonzero((reference < low) | (reference > high))[0]
            self.log.info(f"{kind} S={sections} zone {zone}: {len(scan)} frames, model "
                          f"|y - sosfilt| max {model_error:.3f} LSB, block |C - sosfilt| max "
                          f"{block_error:.3f} LSB, peak |y| {np.max(np.abs(y)):.0f}, markers "
                          f"outside the bound {len(outside)}")
            if model_error > FILTER_TOLERANCE:
                failures.append(f"{kind}: y differs from sosfilt by {model_error:.2f} LSB")
            if block_error > FILTER_TOLERANCE:
                failures.append(f"{kind}: the written C differs from sosfilt by "
                                f"{block_error:.2f} LSB")
            for i in outside[:5]:
                failures.append(f"{kind}: frame {scan[start + i]['closed']} amplitude "
                                f"{seen[start + i]:.0f} vs sosfilt y {reference[i]:.2f}")
            assert np.max(np.abs(y)) > 200, f"{kind}: filter output too small to test"
            assert np.max(np.abs(seen)) < 32767, f"{kind}: amplitude saturated"
        self.log.info(f"block filter output against sosfilt: worst {worst:.3f} LSB over "
                      f"{len(programmed)} designs, from the records")
        failures += self.check_resolved(frames, resolved)
        assert not failures, f"{len(failures)} failures, first: {failures[0]}"

    async def record_setup(self):
        """A ring for the records of the one-zone scans, large enough for all of them."""
        bench = self.bench
        await self.load_transaxial()
        self.memory = HostMemory(bench, seed=self.seed, ready=1.0, delay=(0, 12))
        self.memory.start()
        await bench.write("TRACE_BASE_LO", RECORD_BASE & 0xFFFF_FFFF, expect=OKAY)
        await bench.write("TRACE_BASE_HI", RECORD_BASE >> 32, expect=OKAY)
        await bench.write("TRACE_TAIL", 0, expect=OKAY)
        await bench.write("TRACE_SLOTS", RECORD_SLOTS, expect=OKAY)

    def combined_written(self, first, scan):
        """The combined signal C of the frames of scan, the first of them frame first of the
        test, as the block wrote it, read from host memory."""
        bench = self.bench
        ring = bench.model.trace
        values = []
        for closed, frame in zip(bench.model.closed_frames[first:first + len(scan)], scan):
            assert closed["closed"] == frame["closed"], \
                f"closed frame {closed['closed']} against history frame {frame['closed']}"
            record = closed["trace_record"]
            assert record is not None and record.burst is not None \
                and record.burst.published, f"frame {closed['closed']} has no written record"
            address = ring.slot_address(record.burst.slot)
            word = self.memory.read_words(address + 16, 1)[0]
            combined = word & 0xFFFFFF
            values.append(combined - (1 << 24) if combined >> 23 else combined)
        return np.array(values, dtype=float)

    async def resolution_scans(self):
        """Scans in which the marker amplitude A carries the output y of the filter under test
        to one LSB, so the block's filter is compared with sosfilt through the ports.

        A uniform ring table lets several zones carry translated copies of one event pattern,
        so their cod differ by a whole number of LSBs and their d and y are equal. Clinical:
        the four zones at weight -2.0 behind a final section of gain -2 give C = -8 y' with y'
        the output after that section, and A = floor(-y' / 2), which lies within 1 LSB of y
        (A - y is 0 or -1). Total-body: eight zones at weight -2.0 with their polarity set and
        no extra section give C = 16 y and A = y exactly. Only the clinical Butterworth low pass
        is cut to three sections, to leave room for the gain section."""
        bench, rng = self.bench, self.rng
        rings = self.sizes.rings
        table = [UNIFORM_OFFSET + UNIFORM_PITCH * r for r in range(rings)]
        clinical = self.zones == 4
        replicas = list(range(4)) if clinical else list(range(0, 16, 2))
        mask = sum(1 << z for z in replicas)
        await bench.enable(False)
        await bench.load_ring_table(table)

        base = self.regs(ZONE_ENABLE=mask, POLARITY=0 if clinical else mask, BASELINE=3,
                         MIN_COUNT=2, AXIAL_LO=0, AXIAL_HI=0x1FFFF)
        for z in range(16):
            base[f"WEIGHT{z}"] = WEIGHT_MINUS_TWO if z in replicas else 0
            base[f"ZONE_LO{z}"] = 2 * UNIFORM_OFFSET + UNIFORM_PITCH * BAND * z
            base[f"ZONE_HI{z}"] = 2 * UNIFORM_OFFSET + UNIFORM_PITCH * (BAND * z + BAND - 1)

        runs = []
        designs = [("butter_low", 3 if clinical else 4), ("cheby_low", 3), ("random", 2),
                   ("butter_band", 2)]
        for kind, sections in designs:
            words = coefficients.quantize(coefficients.design(kind, sections, rng))
            table_words = words + (GAIN_SECTION if clinical else [])
            regs = dict(base, SECTIONS=len(table_words) // 5)
            await bench.enable(False)
            await self.program(regs, coefs=table_words)
            first = len(bench.model.frame_path.history)
            await bench.enable()
            self.send_words(self.replica_words(48, replicas, rings), single=0.1)
            await bench.drain()
            runs.append(dict(kind=kind, sections=sections, words=words, replicas=replicas,
                             first=first, last=len(bench.model.frame_path.history),
                             clinical=clinical))
        return runs

    def replica_words(self, count, replicas, rings):
        """One scan of count frames. Each frame draws prompts at ring sums around a breathing
        centre and places the same pattern in every replica zone, BAND ring sums apart."""
        rng = self.rng
        trace = BreathingTrace(count, rng, period=10.0)
        breathing, drift = trace.at(np.arange(count) + 0.5)
        tag = int(self.bench.model.previous_tag or 0) + 1
        words = [time_tag_word(tag)]
        for k in range(count):
            prompts = int(rng.integers(12, 25))
            centre = BAND / 2 - 6 + 12 * breathing[k] + 8 * drift[k]
            local = np.clip(np.round(centre + rng.uniform(-20, 20, prompts)), 0, BAND - 1)
            events = []
            for zone in replicas:
                for ring_sum in BAND * zone + local.astype(int):
                    ring_a = int(rng.integers(max(0, ring_sum - rings + 1),
                                              min(rings - 1, ring_sum) + 1))
                    ring_b = int(ring_sum) - ring_a
                    if rng.random() < 0.5:
                        ring_a, ring_b = ring_b, ring_a
                    events.append(event_word(ring_a, int(rng.integers(0, 1024)), ring_b,
                                             int(rng.integers(0, 1024)),
                                             int(rng.integers(-128, 128)), 0,
                                             int(rng.integers(0, 16)), int(rng.integers(0, 512))))
            words += [events[i] for i in rng.permutation(len(events))]
            tag += 1
            words.append(time_tag_word(tag))
        return words

    def check_resolved(self, frames, runs):
        """The model's y of the filter under test against sosfilt, and the marker amplitude,
        which the scoreboard has matched to the model on every frame, against that y."""
        failures = []
        for run in runs:
            kind, sections, replicas = run["kind"], run["sections"], run["replicas"]
            scan = frames[run["first"]:run["last"]]
            zone = replicas[0]
            assert len(scan) == 48, f"{kind}: {len(scan)} of 48 resolution frames matched"
            assert all(len({f["y"][z] for z in replicas}) == 1 for f in scan), \
                f"{kind}: replica zones do not carry the same signal"

            # the filter under test alone, replayed on the same frames
            alone = FramePath(self.sizes)
            d, y = [], []
            for f in scan:
                alone.close_frame(f["closed"], f["events"],
                                  dataclasses.replace(f["cfg"], sections=sections))
                d.append(alone.last["d"][zone])
                y.append(alone.last["y"][zone])
            d, y = np.array(d, dtype=float), np.array(y, dtype=float)
            amplitude = np.array([f["amplitude"] for f in scan], dtype=float)
            start = next(i for i, f in enumerate(scan) if not f["below"][zone])
            reference = signal.sosfilt(coefficients.quantized_sos(run["words"], sections),
                                       d[start:])
            model_error = np.max(np.abs(y[start:] - reference))
            offset = amplitude - y
            allowed = (-1, 0) if run["clinical"] else (0,)
            port_error = np.max(np.abs(amplitude[start:] - reference))
            offsets = sorted({int(value) for value in offset})
            self.log.info(f"{kind} S={sections} at 1 LSB: {len(scan)} frames, model "
                          f"|y - sosfilt| max {model_error:.3f}, A - y in {offsets}, "
                          f"|A - sosfilt| max {port_error:.3f}, peak |y| "
                          f"{np.max(np.abs(y)):.0f}")
            if model_error > FILTER_TOLERANCE:
                failures.append(f"{kind} at 1 LSB: y differs from sosfilt by {model_error:.2f}")
            if not set(offsets) <= set(allowed):
                failures.append(f"{kind} at 1 LSB: A - y takes {offsets}, expected {allowed}")
            if port_error > FILTER_TOLERANCE + len(allowed) - 1:
                failures.append(f"{kind} at 1 LSB: A differs from sosfilt by {port_error:.2f}")
            assert np.max(np.abs(y)) > 200, f"{kind}: filter output too small to test"
            assert np.max(np.abs(amplitude)) < 32767, f"{kind}: amplitude saturated"
        return failures


@pyuvm.test()
class test_below_threshold(FrameTest):
    seed = 13

    async def run(self):
        zones, rng = self.zones, self.rng
        await self.program(self.regs(MIN_COUNT=20, BASELINE=3, GATE_CTRL=gate_ctrl(4)))

        def frames_of(count, choices, all_below, quiet=0):
            result = []
            for k in range(count):
                counts = rng.choice(choices, zones)
                if k % 4 == 2:
                    counts[:] = rng.choice(all_below, zones)
                if k < quiet:
                    counts[1] = 0
                result.append(self.zone_events(counts, np.zeros(zones, int)))
            return result

        # zone 1 starts below, then reject on, then a threshold of zero that acts as one
        first = frames_of(20, [0, 3, 19, 20, 21, 35], [0, 5, 19], quiet=3)
        phases = [
            ({}, first),
            (dict(GATE_CTRL=gate_ctrl(4, reject=1)), frames_of(18, [0, 5, 19, 20, 40], [3, 19])),
            (dict(MIN_COUNT=0), frames_of(12, [0, 1, 2, 30], [0])),
        ]
        await self.send_phases(phases)

        frames = await self.finish(49)
        low = sum(1 for f in frames if f["reject"] & 1)
        held = sum(1 for f in frames for z in range(zones) if f["below"][z] and f["d"][z])
        rejected = sum(1 for f in frames if f["retro_gate"] == 15)
        self.log.info(f"below threshold: {len(frames)} frames, low-count {low}, rejected "
                      f"{rejected}, held zones with nonzero d {held}")
        assert low >= 8 and held >= 10 and rejected >= 3, "stimulus missed the corner"


@pyuvm.test()
class test_delayed_outnumber_prompts(FrameTest):
    seed = 14

    async def run(self):
        zones, rng = self.zones, self.rng
        low, high = self.low, self.high
        await self.program(self.regs(MIN_COUNT=0, BASELINE=6, GATE_CTRL=gate_ctrl(4, reject=1),
                                     AMP_MIN=(-20000) & 0xFFFF, AMP_MAX=20000))

        def ordinary(count):
            result = []
            for _ in range(count):
                prompts = rng.integers(2, 12, zones)
                delayed = np.maximum(prompts + rng.integers(-3, 6, zones), 0)
                result.append(self.zone_events(prompts, delayed))
            return result

        # zone 0 alone over the whole axis, so prompts far from delayed events saturate cod
        pairs = int(1.3 * 2**31 / (256 * (high - low - 20))) + 1
        wide = []
        for k in range(12):
            if k % 3 == 0:
                wide.append([(high - 10, 0)] * (pairs + 1) + [(low + 10, 1)] * pairs)
            elif k % 3 == 1:
                wide.append([(low + 10, 0)] * (pairs + 2) + [(high - 10, 1)] * (pairs + 1))
            else:
                wide.append(self.zone_events([30], [34], bounds=[(low, high)]))
        phases = [
            ({}, ordinary(24)),
            (dict(ZONE_ENABLE=1, ZONE_LO0=low, ZONE_HI0=high), wide),
            (dict(ZONE_ENABLE=(1 << zones) - 1, ZONE_LO0=self.bounds[0][0],
                  ZONE_HI0=self.bounds[0][1], MIN_COUNT=0x8000_0000), ordinary(8)),
        ]
        await self.send_phases(phases)

        frames = await self.finish(42)
        negative = sum(1 for f in frames for z in range(zones) if f["sum_w"][z] < 0)
        saturated = sum(1 for f in frames for z in range(zones)
                        if f["cod"][z] in (2**31 - 1, -2**31))
        unsigned = [f for f in frames if f["cfg"].min_count == 0x8000_0000]
        self.log.info(f"delayed: {len(frames)} frames, negative net counts {negative}, "
                      f"saturated cod {saturated}, frames with MIN_COUNT 2^31 {len(unsigned)}")
        assert negative >= 10 and saturated >= 4 and unsigned, "stimulus missed the corner"
        assert all(f["reject"] & 1 for f in unsigned), "model: unsigned threshold not applied"


@pyuvm.test()
class test_polarity_flip(FrameTest):
    seed = 15

    async def run(self):
        bench, zones, rng = self.bench, self.zones, self.rng
        words = coefficients.quantize(coefficients.design("butter_low", 2))
        regs = self.regs(SECTIONS=2, BASELINE=4, HYSTERESIS=40)
        await self.program(regs, coefs=words)
        phantom = self.phantom(120, 15, 9.0, 12.0)
        await bench.enable()
        total = self.send(phantom.beats(self.lanes, single=0.1))

        for step in range(3):
            await self.wait_beats(int(total * rng.uniform(0.2 + 0.25 * step, 0.3 + 0.25 * step)))
            mask = (1 << zones) - 1 if step != 1 else int(rng.integers(1, 1 << zones))
            regs["POLARITY"] ^= mask
            await self.program(dict(POLARITY=regs["POLARITY"]))

        frames = await self.finish(100)
        polarities = [f["cfg"].polarity for f in frames]
        changes = sum(1 for a, b in zip(polarities, polarities[1:]) if a != b)
        self.log.info(f"polarity: {len(frames)} frames, {changes} flips applied mid-scan")
        assert changes == 3, f"{changes} of 3 polarity flips reached a frame"


@pyuvm.test()
class test_gate_agreement(FrameTest):
    seed = 16
    gaps = 0.05
    backpressure = 0.1

    async def run(self):
        bench, zones = self.bench, self.zones
        count = 4 if zones == 4 else 6
        frame_len = 2
        phantom = self.phantom(2 * 160, 16, 7.5, 24.0)
        words = coefficients.quantize(coefficients.design("butter_low", 2))
        delay = int(round(group_delay(words, 2, 1 / 12)))
        regs = self.regs(SECTIONS=2, BASELINE=5, FRAME_LEN=frame_len, HYSTERESIS=30,
                         GATE_CTRL=gate_ctrl(count, delay=delay))

        # equal-count thresholds of the float model over this scan, set before the run
        cfg = frame_config(self.sizes, self.table, regs, words)
        model = FloatFramePath(self.sizes.number)
        amplitudes = [model.close_frame(k, events, cfg)["amplitude"]
                      for k, events in enumerate(phantom.frame_events(frame_len))]
        edges = np.quantile(amplitudes[4:], np.arange(1, count) / count)
        thresholds = [int(np.round(e)) for e in edges]
        for i, value in enumerate(thresholds):
            regs[f"THRESHOLD{i}"] = value & 0xFFFF

        await self.program(regs, coefs=words)
        await bench.enable()
        self.send(phantom.beats(self.lanes, single=0.1))
        frames = await self.finish(150)

        misses = []
        for f in frames:
            other = f["float"]
            if (f["retro_gate"], f["inline_gate"]) != (other["retro_gate"], other["inline_gate"]):
                misses.append(f"frame {f['closed']}: retro {f['retro_gate']} inline "
                              f"{f['inline_gate']} amplitude {f['amplitude']}, float retro "
                              f"{other['retro_gate']} inline {other['inline_gate']} amplitude "
                              f"{other['amplitude']:.2f}")
        agreement = 1 - len(misses) / len(frames)
        self.log.info(f"gates equal to the float model in {100 * agreement:.2f}% of "
                      f"{len(frames)} frames ({len(misses)} misses), thresholds {thresholds}, "
                      f"delay {delay}")
        for line in misses:
            self.log.info("float miss: " + line)
        true_gate_report(frames, phantom.true_gates(frame_len, count), self.log, "phantom")
        assert agreement >= AGREEMENT_TARGET, f"float agreement {100 * agreement:.2f}%"


@pyuvm.test()
class test_marker_latency(FrameTest):
    seed = 17
    max_cycles = 900_000

    async def run(self):
        bench = self.bench
        bench.scoreboard.latency_limit = LATENCY_LIMIT
        words = coefficients.quantize(coefficients.design("butter_low", 4))
        await self.program(self.regs(SECTIONS=4, BASELINE=4, MIN_COUNT=1,
                                     GATE_CTRL=gate_ctrl(8, reject=1)), coefs=words)

        # frames of a few hundred cycles, then frames far shorter than the processing time
        long_scan = self.phantom(40, 17, 300.0 * self.lanes / self.zones, 10.0)
        short_scan = self.phantom(40, 18, 1.5, 10.0)
        await bench.enable()
        self.send(long_scan.beats(self.lanes))
        self.send_words(with_tag_offset(short_scan.words[1:], 40), single=0.0)
        frames = await self.finish(78)

        latencies = self.latencies()
        closes = [marker.close_cycle for marker, _ in bench.scoreboard.markers_out]
        lengths = np.diff(closes)
        worst = max(latencies)
        self.log.info(f"marker latency: {len(latencies)} markers, {self.zones} zones, "
                      f"4 sections, max {worst} cycles, mean {np.mean(latencies):.0f}, frames "
                      f"{int(np.min(lengths))} to {int(np.max(lengths))} cycles apart, limit "
                      f"{LATENCY_LIMIT}")
        assert worst <= LATENCY_LIMIT, f"marker latency {worst} cycles"
        assert len(frames) == len(latencies)


def random_frame_changes(rng, zones, bounds, low, high):
    regs = {}
    pick = rng.random
    if pick() < 0.5:
        regs["FRAME_LEN"] = int(rng.integers(1, 4))
    if pick() < 0.5:
        regs["ZONE_ENABLE"] = int(rng.integers(0, 1 << zones))
    if pick() < 0.3:
        regs["MIN_COUNT"] = int(rng.choice([0, 1, 5, 15, 40]))
    if pick() < 0.3:
        regs["BASELINE"] = int(rng.integers(0, 16))
    if pick() < 0.4:
        regs["SECTIONS"] = int(rng.integers(0, 5))
    if pick() < 0.4:
        regs["POLARITY"] = int(rng.integers(0, 1 << zones))
    if pick() < 0.5:
        count = int(rng.integers(2, 17))
        reject = int(count < 16 and pick() < 0.5)
        regs["GATE_CTRL"] = gate_ctrl(count, reject, int(rng.integers(0, 8)),
                                      int(rng.integers(0, 3)))
    if pick() < 0.3:
        regs["HYSTERESIS"] = int(rng.integers(0, 300))
    if pick() < 0.3:
        regs["AMP_MIN"] = int(rng.integers(-8000, -500)) & 0xFFFF
        regs["AMP_MAX"] = int(rng.integers(500, 8000))
    if pick() < 0.4:
        for i, value in enumerate(np.sort(rng.integers(-3000, 3000, 15))):
            regs[f"THRESHOLD{i}"] = int(value) & 0xFFFF
    if pick() < 0.4:
        for z in range(zones):
            regs[f"WEIGHT{z}"] = int(rng.integers(-16384, 16384)) & 0xFFFF
    if pick() < 0.3:
        z = int(rng.integers(0, zones))
        lo, hi = bounds[z]
        regs[f"ZONE_LO{z}"] = int(lo + rng.integers(-400, 400))
        regs[f"ZONE_HI{z}"] = int(hi + rng.integers(-400, 400))
    if pick() < 0.2:
        regs["AXIAL_LO"] = int(low + rng.integers(0, 800))
        regs["AXIAL_HI"] = int(high - rng.integers(0, 800))
    return regs


@pyuvm.test()
class test_commit_random_midscan(FrameTest):
    seed = 19
    gaps = 0.1
    backpressure = 0.2

    async def run(self):
        bench, zones, rng = self.bench, self.zones, self.rng
        words = coefficients.quantize(coefficients.design("butter_low", 4))
        await self.program(self.regs(SECTIONS=2, BASELINE=4, HYSTERESIS=20), coefs=words)
        phantom = self.phantom(200, 19, 7.5, 12.0)
        await bench.enable()
        total = self.send(phantom.beats(self.lanes, single=0.15))

        commits = 0
        while bench.model.beat_index < total * 0.9:
            await bench.cycles(int(rng.integers(50, 900)))
            await bench.wait_commit(1)
            if bench.model.beat_index >= total * 0.9:
                break
            changes = random_frame_changes(rng, zones, self.bounds, self.low, self.high)
            coefs = None
            if rng.random() < 0.3:
                kind = str(rng.choice(["butter_low", "cheby_low", "random", "butter_band"]))
                sections = 2 if kind == "butter_band" else int(rng.integers(1, 5))
                coefs = coefficients.quantize(coefficients.design(kind, sections, rng))
            await self.program(changes, coefs=coefs)
            commits += 1

        frames = await self.finish(80)
        applied = sum(1 for a, b in zip(frames, frames[1:]) if a["cfg"] != b["cfg"])
        self.log.info(f"random commits: {commits} commits, {applied} frames with a new "
                      f"configuration, {len(frames)} frames")
        assert commits >= 8 and applied >= 8, "too few commits reached a frame"


@pyuvm.test()
class test_marker_delay_stamp(FrameTest):
    seed = 20

    async def run(self):
        bench = self.bench
        words = coefficients.quantize(coefficients.design("butter_low", 2))
        period = 14.0
        phantom = self.phantom(70, 20, 7.5, period)
        truth = phantom.true_gates(1, 4)
        filter_delay = int(round(phase_delay(words, 2, 1 / period)))
        agreement = {}
        for delay in (0, filter_delay):
            await bench.enable(False)
            await self.program(self.regs(SECTIONS=2, BASELINE=5,
                                         GATE_CTRL=gate_ctrl(4, delay=delay)), coefs=words)
            first = len(bench.model.frame_path.history)
            await bench.enable()
            self.send(phantom.beats(self.lanes))
            await bench.drain()
            scan = bench.model.frame_path.history[first:]
            stamps = [f["frame"] for f in scan]
            want = [(k - delay) & 0xFFFF for k in range(len(scan))]
            assert stamps == want, f"delay {delay}: model stamps {stamps[:6]}, rule {want[:6]}"
            matched = self.frames()[first:]
            seen = [decode_marker(m.word)["frame"]
                    for m, _ in bench.scoreboard.markers_out[first:]]
            assert seen == want[:len(seen)] and len(matched) == len(scan), \
                f"delay {delay}: marker stamps {seen[:6]}, expected {want[:6]}"
            agreement[delay] = true_gate_report(scan, truth, self.log, f"delay {delay}")

        # the filter lags the breathing by about its phase delay, so the stamp at that delay
        # names the frame whose breathing the gate describes and must match the truth better
        assert None not in agreement.values(), f"no frame compared with the phantom, {agreement}"
        assert agreement[filter_delay] > agreement[0], \
            f"true gate agreement {agreement[filter_delay]:.3f} at the filter delay " \
            f"{filter_delay}, not above {agreement[0]:.3f} at delay 0"
        await self.finish(130)


@pyuvm.test()
class test_coef_partial_update(FrameTest):
    seed = 21

    async def run(self):
        bench, rng = self.bench, self.rng
        await self.program(self.regs(SECTIONS=2, BASELINE=4), commit=False)

        # full table with every bin different
        kinds = ["butter_low", "cheby_low", "butter_band", "butter_low_narrow"]
        for rate_bin in range(16):
            words = coefficients.quantize(coefficients.design(kinds[rate_bin % 4], 2, rng))
            await self.coefficients(rate_bin, coefficients.table_bin(words))
        await self.commit()
        phantom = self.phantom(90, 21, 7.5, 12.0)
        pairs = phantom.beats(self.lanes)
        third = len(pairs) // 3
        await bench.enable()
        self.send(pairs[:third])
        await bench.wait_sent()

        # another bin and a padding word rewritten, bin 0 must survive the swap and copy
        await self.coefficients(7, coefficients.quantize(coefficients.design("random", 4, rng)))
        await self.coefficients(3, [5], start=20)
        await self.commit(wait=False)
        self.send(pairs[third:2 * third])
        await bench.wait_commit(1)
        await bench.wait_sent()

        # only section 1 of bin 0 rewritten
        section = coefficients.quantize(coefficients.design("random", 1, rng))
        await self.coefficients(0, section, start=5)
        await self.commit(wait=False)
        self.send(pairs[2 * third:])
        frames = await self.finish(80)
        sets = len({tuple(f["cfg"].coef[0][:10]) for f in frames})
        self.log.info(f"coefficient update: {len(frames)} frames, {sets} bin 0 sets in use")
        assert sets == 2, f"{sets} bin 0 sets in use, expected 2"


LEVEL_COUNT = 48
LOW_COUNT = 3
STEP_THRESHOLDS = [-1800, -1200, -600, 0, 600, 1200, 1800]
TOP_THRESHOLDS = [1200 - 400 * (14 - i) for i in range(15)]


def level_table(ring_z, lo, hi, spread=6):
    """Every pos_z in [lo, hi] that one ring pair gives, with the pairs that give it."""
    pairs = {}
    rings = len(ring_z)
    for a in range(rings):
        for b in range(max(0, a - spread), min(rings, a + spread + 1)):
            position = ring_z[a] + ring_z[b]
            if lo <= position <= hi:
                pairs.setdefault(position, []).append((a, b))
    return pairs


def threshold_regs(values):
    padded = list(values) + [30000] * (15 - len(values))
    return {f"THRESHOLD{i}": v & 0xFFFF for i, v in enumerate(padded)}


def gate_at(amplitude, cfg):
    return sum(1 for t in cfg.threshold[:cfg.gate_count - 1] if t <= amplitude)


def hysteresis_step(amplitude, old, cfg):
    up = gate_at(amplitude - cfg.hysteresis, cfg)
    down = gate_at(amplitude + cfg.hysteresis, cfg)
    return up if up > old else down if down < old else old


def inline_gates(scan, restart_at_15=False):
    """Inline gates of one scan by the specification's rule or, for contrast, by a rule that
    takes gate(A) after an inline gate of 15 instead of after a rejected frame."""
    gates = []
    gate, rejected = 0, False
    for k, frame in enumerate(scan):
        cfg = frame["cfg"]
        direct = k == 0 or (gate == 15 if restart_at_15 else rejected)
        rejected = bool(cfg.reject_en and frame["reject"])
        if rejected:
            gate = 15
        elif direct:
            gate = gate_at(frame["amplitude"], cfg)
        else:
            gate = hysteresis_step(frame["amplitude"], gate, cfg)
        gates.append(gate)
    return gates


def dwell(rng, centre, count, low, high):
    """Amplitudes on both sides of centre, offsets drawn from [low, high]."""
    signs = np.resize([1, -1], count)
    rng.shuffle(signs)
    return [int(round(centre + s * rng.uniform(low, high))) for s in signs]


def changes(values):
    return sum(1 for a, b in zip(values, values[1:]) if a != b)


@pyuvm.test()
class test_hysteresis(FrameTest):
    seed = 22
    gaps = 0.1
    backpressure = 0.1

    async def run(self):
        rng = self.rng

        # zone 0 alone at unit weight and a frozen baseline, so A is 16 times the pos_z offset
        lo, hi = self.bounds[0]
        self.pairs = level_table(self.table, lo, hi)
        self.levels = np.array(sorted(self.pairs))
        self.origin = int(self.levels[np.searchsorted(self.levels, (lo + hi) // 2)])
        self.tag = 0
        base = self.regs(ZONE_ENABLE=1, POLARITY=0, SECTIONS=0, BASELINE=15, MIN_COUNT=10,
                         WEIGHT0=16384, HYSTERESIS=200, GATE_CTRL=gate_ctrl(8),
                         **threshold_regs(STEP_THRESHOLDS))
        scans = {}

        # staircase through every threshold with jitter inside the band, then no band, then a
        # band of 0xFFFF whose A - h needs all 18 bits
        steps = [0]
        for t in STEP_THRESHOLDS:
            steps += dwell(rng, t, 7, 40, 170)
        steps += [2400, 2300]
        for t in reversed(STEP_THRESHOLDS):
            steps += dwell(rng, t, 7, 40, 170)
        steps += [-2400, -2300]
        free = [int(a) for a in rng.uniform(-2400, 2400, 16)]
        wide = [int(a) for a in rng.uniform(-3000, 3000, 14)] + [-3000, 3000]
        scans["steps"] = await self.scan([(base, steps), (dict(HYSTERESIS=0), free),
                                          (dict(HYSTERESIS=0xFFFF), wide)])

        # 16 gates, A held in gate 15 while it jitters across THRESHOLD[14]
        top = [0]
        for _ in range(4):
            top += [800, 1600] + dwell(rng, TOP_THRESHOLDS[14], 12, 30, 220) + [400, -600]
        top += [1600, 1450, 1300]
        after = [1250, 1100, 1100, 1300, 1000] + dwell(rng, 1200, 6, 40, 170)
        sixteen = dict(base, HYSTERESIS=250, GATE_CTRL=gate_ctrl(16),
                       **threshold_regs(TOP_THRESHOLDS))
        scans["top"] = await self.scan([(sixteen, top),
                                        (dict(GATE_CTRL=gate_ctrl(8), HYSTERESIS=200,
                                              **threshold_regs(STEP_THRESHOLDS)), after)])

        # rejects by low count and range, alone and back to back, then flags without reject
        reject = dict(base, GATE_CTRL=gate_ctrl(8, reject=1), AMP_MIN=(-2600) & 0xFFFF,
                      AMP_MAX=2600)
        pattern = [1500, 1300, 1100, None, 1100, 1100,
                   900, 1300, 2900, 1300, 1100,
                   -300, -900, None, -2900, -700, -700]
        plan = [0]
        for shift in (0, -1200, 600):
            plan += [a if a is None or abs(a) > 2600 else a + shift + int(rng.integers(-30, 31))
                     for a in pattern]
        flagged = [None, 1100, 1500, 2900, 1700, None, 1700, -300, -2900, -700, -700]
        scans["reject"] = await self.scan([(reject, plan),
                                           (dict(GATE_CTRL=gate_ctrl(8)), flagged)])

        frames = await self.finish(240)
        self.check_scans(frames, scans)

    async def scan(self, chunks):
        """One scan from the disabled block, each chunk of frames under its own commit. The
        first frame after a mid-scan commit still uses the old values."""
        bench = self.bench
        await bench.enable(False)
        first = len(bench.model.frame_path.history)
        frames = 0
        for index, (regs, amplitudes) in enumerate(chunks):
            if index == 0:
                await self.program(regs)
                await bench.enable()
            else:
                await bench.wait_sent()
                await self.program(regs)
            self.send_words(self.amplitude_words(amplitudes, opening=index == 0))
            frames += len(amplitudes)
        await bench.drain()
        gate = await bench.read_exact("INLINE_GATE")
        last = bench.model.frame_path.history[-1]["inline_gate"]
        assert gate == last, f"INLINE_GATE reads {gate} after a last marker of {last}"
        return first, first + frames

    def amplitude_words(self, amplitudes, opening):
        """Frames of zone 0 events, one tag each. None is a low-count frame. The first frame of
        a scan sits at the origin and sets the baseline, so A counts from there."""
        words = [time_tag_word(self.tag)] if opening else []
        level = 0
        for amplitude in amplitudes:
            if amplitude is None:
                words += self.level_events(self.origin + level / 16, LOW_COUNT)
            else:
                level = amplitude
                words += self.level_events(self.origin + amplitude / 16, LEVEL_COUNT)
            self.tag += 1
            words.append(time_tag_word(self.tag))
        return words

    def level_events(self, position, count):
        """count prompts on the two nearest ring-pair levels, mixed to the mean position."""
        rng = self.rng
        i = int(np.searchsorted(self.levels, position, side="right")) - 1
        below, above = int(self.levels[i]), int(self.levels[i + 1])
        upper = int(round(count * (position - below) / (above - below)))
        words = []
        for k in range(count):
            options = self.pairs[above if k < upper else below]
            a, b = options[int(rng.integers(len(options)))]
            if rng.random() < 0.5:
                a, b = b, a
            words.append(event_word(a, int(rng.integers(0, 1024)), b, int(rng.integers(0, 1024)),
                                    int(rng.integers(-128, 128)), 0, int(rng.integers(0, 16)),
                                    int(rng.integers(0, 512))))
        return [words[j] for j in rng.permutation(count)]

    def check_scans(self, frames, scans):
        history = self.bench.model.frame_path.history
        log = self.log
        failures = []

        def scan_of(name):
            first, last = scans[name]
            return history[first:last]

        # the model against the rule written out here, and the restart-at-15 rule beside it
        spec, contrast = [], []
        for name in scans:
            spec += inline_gates(scan_of(name))
            contrast += inline_gates(scan_of(name), restart_at_15=True)
        counted = [f for name in scans for f in scan_of(name)]
        assert len(counted) == len(frames), f"{len(counted)} of {len(frames)} frames in scans"
        model = [f["inline_gate"] for f in counted]
        wrong = [k for k in range(len(model)) if model[k] != spec[k]]
        assert not wrong, f"model inline gate differs from the rule at {len(wrong)} frames, " \
                          f"first {counted[wrong[0]]['closed']}"

        # first frames take gate(A) where a step from gate 0 would not
        starts = [scan_of(name)[0] for name in scans]
        if any(hysteresis_step(f["amplitude"], 0, f["cfg"]) == f["inline_gate"] for f in starts):
            failures.append("a scan start does not discriminate gate(A) from a step from 0")

        # gates held against a no-hysteresis gate
        held = sum(1 for f in frames if f["inline_gate"] != f["retro_gate"])
        rule_split = sum(1 for a, b in zip(spec, contrast) if a != b)

        # staircase
        steps = scan_of("steps")
        band = [f for f in steps if f["cfg"].hysteresis == 200]
        free = [f for f in steps if f["cfg"].hysteresis == 0]
        wide = [f for f in steps if f["cfg"].hysteresis == 0xFFFF]
        inline = [f["inline_gate"] for f in band]
        retro = [f["retro_gate"] for f in band]
        band_held = sum(1 for a, b in zip(inline, retro) if a != b)
        ups = sum(1 for a, b in zip(inline, inline[1:]) if b > a)
        downs = sum(1 for a, b in zip(inline, inline[1:]) if b < a)
        log.info(f"staircase: {len(band)} frames, gate(A) changes {changes(retro)}, inline "
                 f"changes {changes(inline)} ({ups} up, {downs} down), held {band_held}")
        if band_held < 30 or 2 * changes(inline) > changes(retro):
            failures.append("staircase: hysteresis held too few frames")
        if ups < 5 or downs < 5 or set(inline) != set(range(8)):
            failures.append(f"staircase: inline gates {sorted(set(inline))}, {ups} up, "
                            f"{downs} down")
        if len(free) < 12 or changes([f["retro_gate"] for f in free]) < 5 or any(
                f["inline_gate"] != f["retro_gate"] for f in free):
            failures.append("no band: inline gate must equal gate(A) on every frame")
        if len(wide) < 12 or len({f["inline_gate"] for f in wide}) != 1 or len(
                {f["retro_gate"] for f in wide}) < 4:
            failures.append("band 0xFFFF: inline gate must never move")

        # gate 15 with 16 gates
        top = scan_of("top")
        restarted = inline_gates(top, restart_at_15=True)
        split = [a != b for a, b in zip(inline_gates(top), restarted)]
        sixteen = [f for f in top if f["cfg"].gate_count == 16]
        kept = sum(1 for f in sixteen if f["inline_gate"] == 15 and f["retro_gate"] == 14)
        switch = next(k for k, f in enumerate(top) if f["cfg"].gate_count == 8)
        log.info(f"16 gates: {len(sixteen)} frames, held in gate 15 below THRESHOLD[14] {kept}, "
                 f"frames where the restart-at-15 rule differs {sum(split)}, at the switch to 8 "
                 f"gates {top[switch]['inline_gate']} against {restarted[switch]}")
        if kept < 20 or sum(split) < 20:
            failures.append(f"16 gates: held in gate 15 {kept}, rule differences {sum(split)}")
        if top[switch - 1]["inline_gate"] != 15 or not split[switch]:
            failures.append("16 gates: the switch to 8 gates does not start from gate 15")

        # rejects
        scan = scan_of("reject")
        rejected = [bool(f["cfg"].reject_en and f["reject"]) for f in scan]
        restarts = from_top = from_kept = 0
        previous = 0
        for k, f in enumerate(scan):
            gate = f["inline_gate"]
            if k and rejected[k - 1] and not rejected[k]:
                restarts += 1
                from_top += hysteresis_step(f["amplitude"], 15, f["cfg"]) != gate
                from_kept += hysteresis_step(f["amplitude"], previous, f["cfg"]) != gate
            if not rejected[k]:
                previous = gate
        unflagged_run = sum(1 for k in range(1, len(scan)) if scan[k - 1]["reject"]
                            and not rejected[k - 1] and not rejected[k]
                            and scan[k]["inline_gate"] != scan[k]["retro_gate"])
        flagged = sum(1 for k, f in enumerate(scan) if f["reject"] and not rejected[k])
        late = next(k for k, f in enumerate(scan) if not f["cfg"].reject_en)
        log.info(f"reject: {len(scan)} frames, rejected {sum(rejected)}, restarts {restarts}, "
                 f"of which differ from a band from gate 15 {from_top} and from the last gate "
                 f"{from_kept}, flagged without reject {flagged}, held after those "
                 f"{unflagged_run}")
        if sum(rejected) < 10 or restarts < 8 or from_top < 4 or from_kept < 4:
            failures.append("reject: too few restarts that differ from a hysteresis step")
        if flagged < 3 or unflagged_run < 1:
            failures.append("reject: flags without reject must not restart the gate")
        if not rejected[late - 1] or scan[late]["inline_gate"] == hysteresis_step(
                scan[late]["amplitude"], 15, scan[late]["cfg"]):
            failures.append("reject: a reject before REJECT_EN is cleared must restart the gate")

        log.info(f"hysteresis: {len(frames)} frames, inline gate differs from gate(A) in "
                 f"{held}, the restart-at-15 rule differs from the specification's in {rule_split}")
        if held < len(frames) // 4 or rule_split < 20:
            failures.append(f"hysteresis changed {held} frames, rule differences {rule_split}")
        assert not failures, "; ".join(failures)
