import os
import random

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env.fields import pack, signed, unpack
from env.ports import start_in_reset

from test_geom_shift import positions

TOTAL_BODY = int(os.environ.get("FW_GEOM_VARIANT", "0")) == 1
LANES = 2 if TOTAL_BODY else 1
RINGS = 1024 if TOTAL_BODY else 256
CRYSTALS = 1024
ZONES = 16 if TOTAL_BODY else 4
LATENCY = 32 if TOTAL_BODY else 4

KIND_NONE, KIND_EVENT, KIND_CLOSE, KIND_ABORT = range(4)
INGRESS_FIELDS = [("kind", 2), ("epoch", 1), ("frame", 16), ("ring_a", 10), ("xtal_a", 10),
                  ("ring_b", 10), ("xtal_b", 10), ("tof", 8), ("delayed", 1)]
GEOM_FIELDS = [("kind", 2), ("epoch", 1), ("frame", 16), ("zone", 4), ("delayed", 1),
               ("pos_z", 17), ("pos_x", 18), ("pos_y", 18)]
# leading fields of frame_cfg_t, most significant first
CFG_HEAD = [("frame_len", 16), ("axial_lo", 17), ("axial_hi", 17), ("zone_enable", 16),
            ("zone_lo", 16 * 17), ("zone_hi", 16 * 17)]
# trailing fields of frame_cfg_t after TOF_CTRL, the automatic polarity group
CFG_TAIL = [("pol_auto", 16), ("pol_rearm", 1), ("pol_ref_sign", 1), ("pol_k", 4),
            ("pol_lock_len", 16), ("pol_hold", 8), ("pol_rho2", 8), ("pol_floor", 32)]


def pack_lanes(fields, lanes):
    word = 0
    for lane in reversed(range(len(lanes))):
        word = (word << sum(w for _, w in fields)) | pack(fields, lanes[lane])
    return word


def unpack_lanes(fields, word, count):
    width = sum(w for _, w in fields)
    return [unpack(fields, (word >> (lane * width)) & ((1 << width) - 1)) for lane in range(count)]


class GeomEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.z = [0] * RINGS
        self.xy = [(0, 0)] * CRYSTALS
        self.width = 0
        self.epoch_width = {0: 0, 1: 0}
        # the unit leaves reset with epoch 0 active and an all-zero configuration
        self.epoch_cfg = {0: dict(axial_lo=0, axial_hi=0, zone_enable=0, zone_lo=[0] * 16,
                                  zone_hi=[0] * 16), 1: None}
        self.cfg = dict(axial_lo=0, axial_hi=(1 << 17) - 1, zone_enable=1,
                        zone_lo=[0] * 16, zone_hi=[(1 << 17) - 1] + [0] * 15)

    async def start(self):
        dut = self.dut
        start_in_reset(dut, dict(i_valid=0, i_lanes=0, i_ring_wr_valid=0, i_ring_wr_addr=0,
                                 i_ring_wr_data=0, i_xtal_wr_valid=0, i_xtal_wr_addr=0,
                                 i_xtal_wr_data=0))
        self.drive_cfg()
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)

    def drive_cfg(self):
        total = len(self.dut.i_frame_cfg)
        head = sum(w for _, w in CFG_HEAD)
        values = dict(self.cfg)
        values["zone_lo"] = pack([(str(i), 17) for i in range(16)],
                                 {str(i): values["zone_lo"][15 - i] for i in range(16)})
        values["zone_hi"] = pack([(str(i), 17) for i in range(16)],
                                 {str(i): values["zone_hi"][15 - i] for i in range(16)})
        # TOF_CTRL sits right above the polarity group, which stays 0
        tail = sum(w for _, w in CFG_TAIL)
        self.dut.i_frame_cfg.value = (pack(CFG_HEAD, values) << (total - head)) | \
            (self.width << tail)

    async def write_tables(self, gaps, ascending=False):
        """every ring and crystal written, some twice, back to back or with gaps. In ascending
        order every write but the first of a packed word follows a write to the same word."""
        dut = self.dut
        ring_order = list(range(RINGS)) + self.rng.sample(range(RINGS), RINGS // 8)
        self.rng.shuffle(ring_order)
        if ascending:
            ring_order = list(range(RINGS))
        for ring in ring_order:
            self.z[ring] = self.rng.choice([self.rng.getrandbits(16), 0, 0xFFFF])
            await FallingEdge(dut.i_clk)
            dut.i_ring_wr_valid.value = 1
            dut.i_ring_wr_addr.value = ring
            dut.i_ring_wr_data.value = self.z[ring]
            if gaps and self.rng.random() < 0.3:
                await FallingEdge(dut.i_clk)
                dut.i_ring_wr_valid.value = 0
        await FallingEdge(dut.i_clk)
        dut.i_ring_wr_valid.value = 0
        if not TOTAL_BODY:
            return
        # neighbours within one packed word, written in the same and next cycles
        crystal_order = list(range(CRYSTALS)) + [c ^ 1 for c in range(0, CRYSTALS, 7)]
        self.rng.shuffle(crystal_order)
        if ascending:
            crystal_order = list(range(CRYSTALS))
        for crystal in crystal_order:
            x = self.rng.choice([self.rng.randrange(-32768, 32768), -32768, 32767])
            y = self.rng.choice([self.rng.randrange(-32768, 32768), -32768, 32767])
            self.xy[crystal] = (x, y)
            await FallingEdge(dut.i_clk)
            dut.i_xtal_wr_valid.value = 1
            dut.i_xtal_wr_addr.value = crystal
            dut.i_xtal_wr_data.value = ((y & 0xFFFF) << 16) | (x & 0xFFFF)
            if gaps and self.rng.random() < 0.3:
                await FallingEdge(dut.i_clk)
                dut.i_xtal_wr_valid.value = 0
        await FallingEdge(dut.i_clk)
        dut.i_xtal_wr_valid.value = 0
        await FallingEdge(dut.i_clk)

    def expected(self, lanes):
        """output lanes of the unit for a list of input lanes, positions computed in one batch"""
        events = [lane for lane in lanes if lane["kind"] == KIND_EVENT]
        za = [self.z[lane["ring_a"]] for lane in events]
        zb = [self.z[lane["ring_b"]] for lane in events]
        if TOTAL_BODY and events:
            xa = [self.xy[lane["xtal_a"]][0] for lane in events]
            ya = [self.xy[lane["xtal_a"]][1] for lane in events]
            xb = [self.xy[lane["xtal_b"]][0] for lane in events]
            yb = [self.xy[lane["xtal_b"]][1] for lane in events]
            tof = [signed(lane["tof"], 8) for lane in events]
            width = [lane["width"] for lane in events]
            placed = zip(*(column.tolist() for column in positions(za, zb, xa, ya, xb, yb, tof,
                                                                   width)))
        else:
            placed = ((a + b, 0, 0) for a, b in zip(za, zb))
        placed = iter(list(placed))
        results = []
        for lane in lanes:
            result = dict(kind=lane["kind"], epoch=lane["epoch"], frame=lane["frame"])
            if lane["kind"] == KIND_EVENT:
                pos_z, pos_x, pos_y = next(placed)
                result["kind"] = KIND_NONE
                cfg = lane["cfg"]
                if cfg["axial_lo"] <= pos_z <= cfg["axial_hi"]:
                    for index in range(ZONES):
                        if ((cfg["zone_enable"] >> index) & 1 and
                                cfg["zone_lo"][index] <= pos_z <= cfg["zone_hi"][index]):
                            result.update(kind=KIND_EVENT, zone=index, delayed=lane["delayed"],
                                          pos_z=pos_z, pos_x=pos_x & 0x3FFFF,
                                          pos_y=pos_y & 0x3FFFF)
                            break
            results.append(result)
        return results

    def random_lane(self, epoch, frame):
        roll = self.rng.random()
        kind = KIND_EVENT if roll < 0.9 else (KIND_NONE if roll < 0.97 else KIND_CLOSE)
        return dict(kind=kind, epoch=epoch, frame=frame,
                    ring_a=self.rng.randrange(RINGS), ring_b=self.rng.randrange(RINGS),
                    xtal_a=self.rng.randrange(CRYSTALS), xtal_b=self.rng.randrange(CRYSTALS),
                    tof=self.rng.randrange(256), delayed=self.rng.getrandbits(1))

    async def stream(self, beats):
        """drives beats, one per cycle or with gaps, and checks every output lane in order"""
        dut = self.dut
        driven = []
        seen = []
        mismatches = []

        async def monitor():
            while True:
                await RisingEdge(dut.i_clk)
                await ReadOnly()
                if int(dut.o_valid.value):
                    seen.append(unpack_lanes(GEOM_FIELDS, int(dut.o_lanes.value), LANES))

        task = cocotb.start_soon(monitor())
        for beat in beats:
            if isinstance(beat, tuple):
                _, epoch, width = beat
                self.epoch_width[epoch] = width
                self.epoch_cfg[epoch] = dict(self.cfg)
                self.width = width
                self.drive_cfg()
                continue
            await FallingEdge(dut.i_clk)
            if beat is None:
                dut.i_valid.value = 0
                continue
            dut.i_valid.value = 1
            dut.i_lanes.value = pack_lanes(INGRESS_FIELDS, beat)
            # each lane is judged by the configuration of its own epoch at the time it is sent
            driven.append([dict(lane, width=self.epoch_width[lane["epoch"]],
                                cfg=self.epoch_cfg[lane["epoch"]]) for lane in beat])
        await FallingEdge(dut.i_clk)
        dut.i_valid.value = 0
        for _ in range(LATENCY + 3):
            await RisingEdge(dut.i_clk)
        task.cancel()
        flat = self.expected([lane for beat in driven for lane in beat])
        pending = [flat[index:index + LANES] for index in range(0, len(flat), LANES)]
        assert len(seen) == len(pending), f"{len(seen)} output beats for {len(pending)} inputs"
        for index, (got, want) in enumerate(zip(seen, pending)):
            for lane in range(LANES):
                check = {name: got[lane][name] for name in want[lane]}
                if check != want[lane]:
                    mismatches.append(f"beat {index} lane {lane}: expected {want[lane]}, "
                                      f"seen {got[lane]}")
        return mismatches


@cocotb.test()
async def test_positions_and_zones(dut):
    """tables written back to back and with gaps, random pairs and TOF bins, zones by pos_z"""
    env = GeomEnv(dut, 31)
    await env.start()
    await env.write_tables(gaps=False, ascending=True)
    await env.write_tables(gaps=True)
    env.width = 0x0123
    env.epoch_width[1] = env.width
    bounds = sorted(env.rng.sample(range(1, 1 << 17), 2 * ZONES))
    env.cfg = dict(axial_lo=bounds[0], axial_hi=bounds[-1], zone_enable=(1 << ZONES) - 2,
                   zone_lo=bounds[0::2] + [0] * (16 - ZONES),
                   zone_hi=bounds[1::2] + [0] * (16 - ZONES))
    env.cfg["zone_lo"][3] = bounds[0]
    env.epoch_cfg[1] = dict(env.cfg)
    env.drive_cfg()
    # epoch 1 makes the unit take the configuration with the first lane
    beats = [[env.random_lane(1, frame) for _ in range(LANES)] for frame in range(3000)]
    for index in range(0, len(beats), 17):
        beats.insert(index, None)
    mismatches = await env.stream(beats)
    assert not mismatches, f"{len(mismatches)} lanes wrong, first: {mismatches[0]}"


@cocotb.test()
async def test_bin_width_epoch(dut):
    """a new bin width applies from the first lane of its epoch, lane 1 of a beat included"""
    env = GeomEnv(dut, 32)
    await env.start()
    await env.write_tables(gaps=False, ascending=True)
    beats = []
    epoch = 0
    for width in (0x0800, 0xFFFF, 0, 1, 0x0123):
        epoch ^= 1
        # the shadow changes while lanes of the previous epoch are still on their way
        beats.append(("width", epoch, width))
        if LANES == 2 and width != 0x0800:
            beats.append([env.random_lane(epoch ^ 1, 9), env.random_lane(epoch, 10)])
        beats += [[env.random_lane(epoch, 10) for _ in range(LANES)] for _ in range(25)]
    mismatches = await env.stream(beats)
    assert not mismatches, f"{len(mismatches)} lanes wrong, first: {mismatches[0]}"
