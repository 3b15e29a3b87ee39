import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env.fields import pack, width_of

# packed struct layouts, first field is the most significant
CLOSE_FIELDS = [("frame", 16), ("time_ext", 48)]
HDR_FIELDS = [("frame", 16), ("zone", 4), ("last", 1), ("epoch", 1), ("abort", 1)]
COD_RES_FIELDS = [("hdr", 23), ("below", 1), ("net", 48), ("cod", 32)]
COD_SIDE_FIELDS = [("sum_z", 48), ("sum_x", 48), ("sum_y", 48), ("cod_x", 32), ("cod_y", 32)]
PRED_FIELDS = [
    ("irregular", 1), ("pred_combined", 24), ("pred_amplitude", 16), ("residual", 25),
    ("period", 16), ("rate_bin", 4),
]
RESULT_FIELDS = [
    ("frame", 16), ("stamp", 16), ("retro_gate", 4), ("inline_gate", 4), ("reject", 4),
    ("combined", 24), ("amplitude", 16), ("pred", 86), ("zone_enable", 16), ("polarity", 16),
    ("disagree", 16),
]

HEADER = Path(__file__).resolve().parents[3] / "include" / "fw_ddg_regs.h"

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
MAX_OUTSTANDING = 4
WATCHDOG_CYCLES = 400000


def rand_bits(rng, width):
    return rng.getrandbits(width)


class Variant:
    """Sizes of the record, from the motion trace section of the specification."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.total_body = lanes == 2
        self.zones = 16 if self.total_body else 4
        self.zone_words = 6 if self.total_body else 3
        self.words = 4 + self.zones * self.zone_words
        self.slot_bytes = 1024 if self.total_body else 128


class Frame:
    """One closed frame as the frame path presents it, and the record it must give."""

    def __init__(self, rng, variant, number):
        self.number = number
        self.time_ext = rand_bits(rng, 48)
        self.zones = []
        for _ in range(variant.zones):
            below = rng.random() < 0.25
            self.zones.append(dict(
                below=int(below), net=rand_bits(rng, 48), cod=rand_bits(rng, 32),
                sum_z=rand_bits(rng, 48), sum_x=rand_bits(rng, 48), sum_y=rand_bits(rng, 48),
                cod_x=rand_bits(rng, 32), cod_y=rand_bits(rng, 32)))
        self.pred = {name: rand_bits(rng, width) for name, width in PRED_FIELDS}
        self.result = {name: rand_bits(rng, width) for name, width in RESULT_FIELDS
                       if name != "pred"}
        self.result["frame"] = number & 0xFFFF
        self.result["pred"] = pack(PRED_FIELDS, self.pred)
        self.record = self.expected_record(variant)

    def expected_record(self, variant):
        r, p = self.result, self.pred
        below = sum(z["below"] << i for i, z in enumerate(self.zones))
        words = [
            r["frame"] | r["stamp"] << 16 | r["retro_gate"] << 32 | r["inline_gate"] << 36
            | r["reject"] << 40 | p["rate_bin"] << 44 | p["period"] << 48,
            self.time_ext | r["amplitude"] << 48,
            r["combined"] | p["pred_combined"] << 24 | p["pred_amplitude"] << 48,
            p["residual"] | below << 32 | r["zone_enable"] << 48,
        ]
        for index, z in enumerate(self.zones):
            cod = 0 if z["below"] else z["cod"]
            cod_x = 0 if z["below"] else z["cod_x"]
            cod_y = 0 if z["below"] else z["cod_y"]
            if variant.total_body:
                # effective polarity and disagreement of the zone in bits 32 and 33
                flags = ((r["polarity"] >> index) & 1) << 32 | ((r["disagree"] >> index) & 1) << 33
                words += [z["net"], z["sum_z"], z["sum_x"], z["sum_y"], cod | cod_x << 32,
                          cod_y | flags]
            else:
                words += [z["net"], z["sum_z"], cod]
        return words


class FramePath:
    """Closes, zone results and frame results in the order the frame path gives them."""

    def __init__(self, env):
        self.env = env
        self.variant = env.variant
        self.frames = {}
        self.next_number = 0
        self.closed = deque()
        self.zoned = deque()
        self.zone_frame = None
        self.zone_index = 0
        self.zone_done_cycle = {}
        self.to_send = 0
        self.gap = 0
        self.min_gap = 0
        # at most 1 + LANES frames in process (Input hold), from the close to the frame result
        self.max_inflight = 1 + self.variant.lanes
        self.peak_inflight = 0
        self.p_close = 0.1
        self.p_zone = 0.7
        self.p_result = 0.2
        self.p_abort = 0.05
        self.p_double = 0.3
        self.results_sent = 0
        self.enabled_results = 0
        self.paused = False

    def inflight(self):
        return len(self.closed) + len(self.zoned) + (self.zone_frame is not None)

    def idle(self):
        return self.to_send == 0 and self.inflight() == 0

    def drive(self, quiet):
        dut, rng = self.env.dut, self.env.rng
        close_valid, close_data = 0, 0
        cod_valid, cod, side = 0, 0, 0
        result_valid, result = 0, 0
        self.gap += 1
        if not quiet and not self.paused:
            # closes, two in one beat now and then in the total-body variant
            lanes = self.variant.lanes
            lane = 0
            while (lane < lanes and self.to_send > 0 and self.inflight() < self.max_inflight
                   and self.gap >= self.min_gap
                   and rng.random() < (self.p_close if lane == 0 else self.p_double)):
                frame = Frame(rng, self.variant, self.next_number)
                self.frames[self.next_number] = frame
                self.next_number += 1
                self.to_send -= 1
                self.closed.append(frame)
                close_valid |= 1 << lane
                close_data |= pack(CLOSE_FIELDS, dict(frame=frame.number, time_ext=frame.time_ext)) \
                    << (64 * lane)
                lane += 1
                self.gap = 0
            self.peak_inflight = max(self.peak_inflight, self.inflight())

            # zone results of the oldest closed frame, aborts only between frames
            if self.zone_frame is None and rng.random() < self.p_abort:
                cod_valid = 1
                cod = pack(COD_RES_FIELDS, dict(
                    hdr=pack(HDR_FIELDS, dict(frame=rand_bits(rng, 16), zone=0, last=1, abort=1)),
                    net=rand_bits(rng, 48), cod=rand_bits(rng, 32)))
                side = rand_bits(rng, width_of(COD_SIDE_FIELDS))
            elif rng.random() < self.p_zone:
                if self.zone_frame is None and self.closed:
                    self.zone_frame = self.closed.popleft()
                    self.zone_index = 0
                if self.zone_frame is not None:
                    frame, z = self.zone_frame, self.zone_index
                    last = z == self.variant.zones - 1
                    values = frame.zones[z]
                    cod_valid = 1
                    cod = pack(COD_RES_FIELDS, dict(
                        hdr=pack(HDR_FIELDS, dict(frame=frame.number, zone=z, last=int(last))),
                        below=values["below"], net=values["net"], cod=values["cod"]))
                    side = pack(COD_SIDE_FIELDS, values)
                    self.zone_index += 1
                    if last:
                        self.zoned.append((frame, self.env.cycle))
                        self.zone_frame = None

            # frame result, a few cycles after its last zone
            if self.zoned and self.env.cycle - self.zoned[0][1] >= 3 and rng.random() < self.p_result:
                frame, _ = self.zoned.popleft()
                result_valid = 1
                result = pack(RESULT_FIELDS, frame.result)
                self.results_sent += 1
                if self.env.trace_enable:
                    self.enabled_results += 1
                    self.env.produced.add(frame.number)
        dut.i_close_valid.value = close_valid
        dut.i_close.value = close_data
        dut.i_cod_valid.value = cod_valid
        dut.i_cod_res.value = cod
        dut.i_cod_side.value = side
        dut.i_result_valid.value = result_valid
        dut.i_result.value = result

    def reset(self):
        self.closed.clear()
        self.zoned.clear()
        self.zone_frame = None
        self.to_send = 0


class HostMemory:
    """AXI4 write slave with random ready on every channel and held-back responses."""

    def __init__(self, env):
        self.env = env
        self.memory = {}
        self.p_awready = 0.6
        self.p_wready = 0.6
        self.p_bvalid = 0.6
        self.hold = (0, 20)
        self.error_prob = 0.0
        self.error_bursts = set()
        self.frozen = False
        self.reset()

    def reset(self):
        self.aw = deque()
        self.w_bursts = deque()
        self.w_current = []
        self.responses = deque()
        self.b_current = None
        self.burst_count = 0

    def drive(self, quiet):
        dut, rng = self.env.dut, self.env.rng
        dut.i_awready.value = int(not quiet and rng.random() < self.p_awready)
        dut.i_wready.value = int(not quiet and rng.random() < self.p_wready)
        if self.b_current is None and self.responses and not self.frozen and not quiet:
            resp, due = self.responses[0]
            if self.env.cycle >= due and rng.random() < self.p_bvalid:
                self.b_current = self.responses.popleft()[0]
        dut.i_bvalid.value = int(self.b_current is not None and not quiet)
        dut.i_bresp.value = self.b_current if self.b_current is not None else rand_bits(rng, 2)

    def take_aw(self, addr, length):
        self.aw.append((addr, length))
        self.complete()

    def take_w(self, data, last):
        self.w_current.append(data)
        if last:
            self.w_bursts.append(self.w_current)
            self.w_current = []
            self.complete()

    def complete(self):
        while self.aw and self.w_bursts:
            addr, length = self.aw.popleft()
            beats = self.w_bursts.popleft()
            index = self.burst_count
            self.burst_count += 1
            if len(beats) != length + 1:
                self.env.fail(f"burst {index}: {len(beats)} beats for AWLEN {length}")
            resp = OKAY
            if index in self.error_bursts or self.env.rng.random() < self.error_prob:
                resp = self.env.rng.choice([SLVERR, DECERR])
            for i, data in enumerate(beats):
                # a failed burst leaves garbage that must never be published
                value = data if resp == OKAY else self.env.rng.getrandbits(64)
                self.memory[addr + 8 * i] = value
            due = self.env.cycle + self.env.rng.randint(*self.hold)
            self.responses.append((resp, due))
            self.env.burst_done(addr, beats, resp)

    def take_b(self):
        self.b_current = None

    def read_record(self, addr, words):
        return [self.memory.get(addr + 8 * i) for i in range(words)]


class TraceEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.variant = Variant(len(dut.i_close_valid))
        self.errors = []
        self.cycle = 0
        self.frames = None
        self.host = None

        # ring registers as the host writes them
        self.trace_enable = 1
        self.base = 0
        self.slots = 64
        self.tail = 0
        self.restart = 0
        self.p_read = 0.05

        # model of the ring, written from the specification
        self.clear_ring()

        # counts
        self.produced = set()
        self.written = []
        self.published = []
        self.overflows = 0
        self.drops = 0
        self.errors_seen = 0
        self.drops_expected = 0
        self.errors_expected = 0
        self.last_issued_frame = -1
        self.first_valid_frame = 0
        self.peak_outstanding = 0
        self.previous_rst_n = 1

    def fail(self, message):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {message}")

    # ring helpers
    def ring_next(self, ptr):
        return 0 if ptr + 1 == self.slots else ptr + 1

    def ring_distance(self, start, end):
        return (end - start) % self.slots

    def slot_addr(self, slot):
        return (self.base & ~0xFFF) + slot * self.variant.slot_bytes

    async def start(self):
        assert len(self.dut.i_close) == 64 * self.variant.lanes, "frame_close_t layout"
        assert len(self.dut.i_cod_res) == width_of(COD_RES_FIELDS), "cod_res_t layout"
        assert len(self.dut.i_cod_side) == width_of(COD_SIDE_FIELDS), "cod_side_t layout"
        assert len(self.dut.i_result) == width_of(RESULT_FIELDS), "frame_result_t layout"
        self.frames = FramePath(self)
        self.host = HostMemory(self)
        self.dut.i_rst_n.value = 0
        self.drive_registers()
        self.frames.drive(quiet=True)
        self.host.drive(quiet=True)
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start(start_high=False))
        cocotb.start_soon(self.run())
        await self.reset()

    async def reset(self, cycles=5):
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def clear_ring(self):
        self.issue = 0
        self.head = 0
        self.head_expected = 0
        self.error_mode = False
        self.aw_taken = 0
        self.b_taken = 0
        self.stale = 0
        self.stale_aw = 0
        self.aw_prev = None
        self.w_prev = None

    def reset_model(self):
        self.tail = 0
        self.clear_ring()
        self.host.reset()
        self.frames.reset()
        self.first_valid_frame = self.frames.next_number
        self.last_issued_frame = self.frames.next_number - 1

    def drive_registers(self):
        d = self.dut
        d.i_trace_enable.value = self.trace_enable
        d.i_trace_base.value = self.base
        d.i_trace_slots.value = self.slots
        d.i_trace_tail.value = self.tail
        d.i_trace_restart.value = self.restart

    async def run(self):
        d = self.dut
        while True:
            await FallingEdge(d.i_clk)
            self.cycle += 1
            rst_n = int(d.i_rst_n.value)
            quiet = not rst_n or not self.previous_rst_n
            self.previous_rst_n = rst_n
            if not rst_n:
                self.reset_model()
            self.host_read()
            self.drive_registers()
            self.frames.drive(quiet)
            self.host.drive(quiet)
            await ReadOnly()
            if quiet:
                self.check_quiet(rst_n)
            if not rst_n:
                continue
            self.sample()
            self.restart = 0

    def check_quiet(self, rst_n):
        where = "in reset" if not rst_n else "in the first cycle after reset"
        for name in ["o_awvalid", "o_wvalid", "o_bready"]:
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value):
                self.fail(f"{name} not low {where}")

    def sample(self):
        d = self.dut

        # head moves in the cycle after the response that publishes
        head = int(d.o_trace_head.value)
        if head != self.head_expected:
            self.fail(f"TRACE_HEAD {head}, expected {self.head_expected}")

        self.overflows += int(d.o_trace_overflow.value)
        self.drops += int(d.o_trace_drop.value)
        self.errors_seen += int(d.o_trace_error.value)

        # write address: held until taken, fixed burst shape, slot from the issue pointer
        awvalid = int(d.o_awvalid.value)
        aw = (int(d.o_awaddr.value), int(d.o_awlen.value), int(d.o_awsize.value),
              int(d.o_awburst.value)) if awvalid else None
        if self.aw_prev is not None and aw != self.aw_prev:
            self.fail(f"write address changed before it was taken: {self.aw_prev} to {aw}")
        if aw is not None:
            if int(d.i_awready.value):
                self.take_aw(*aw)
                self.aw_prev = None
            else:
                self.aw_prev = aw
        else:
            self.aw_prev = None
        pending = awvalid and not int(d.i_awready.value)
        outstanding = self.aw_taken - self.b_taken + (1 if pending else 0)
        self.peak_outstanding = max(self.peak_outstanding, outstanding)
        if outstanding > MAX_OUTSTANDING:
            self.fail(f"{outstanding} bursts outstanding")

        # write data: held until taken, all strobes
        wvalid = int(d.o_wvalid.value)
        w = (int(d.o_wdata.value), int(d.o_wlast.value)) if wvalid else None
        if self.w_prev is not None and w != self.w_prev:
            self.fail(f"write data changed before it was taken: {self.w_prev} to {w}")
        if w is not None:
            if int(d.o_wstrb.value) != 0xFF:
                self.fail(f"WSTRB {int(d.o_wstrb.value):#x}")
            if int(d.i_wready.value):
                self.host.take_w(*w)
                self.w_prev = None
            else:
                self.w_prev = w
        else:
            self.w_prev = None

        # write response
        if int(d.i_bvalid.value) and int(d.o_bready.value):
            resp = int(d.i_bresp.value)
            self.host.take_b()
            self.take_b(resp)

        # restart pulse: bursts still outstanding answer into the old ring
        if self.restart:
            self.stale_aw = 1 if awvalid and not int(d.i_awready.value) else 0
            self.stale = self.aw_taken - self.b_taken + self.stale_aw
            self.issue = 0
            self.head = 0
            self.error_mode = False
        self.head_expected = self.head

    def take_aw(self, addr, length, size, burst):
        v = self.variant
        if length != v.words - 1 or size != 3 or burst != 1:
            self.fail(f"burst shape AWLEN {length} AWSIZE {size} AWBURST {burst}")
        if addr // 4096 != (addr + 8 * v.words - 1) // 4096:
            self.fail(f"burst at {addr:#x} crosses a 4 KB boundary")
        self.aw_taken += 1
        self.host.take_aw(addr, length)
        if self.stale_aw:
            self.stale_aw = 0
            return
        offset = addr - self.slot_addr(0)
        slot = offset // v.slot_bytes
        if offset % v.slot_bytes or slot != self.issue:
            self.fail(f"burst at {addr:#x} is slot {offset / v.slot_bytes}, issue pointer {self.issue}")
        # the slot is neither unread nor the one that would fill the ring
        used = self.ring_distance(self.tail, self.head)
        if self.ring_distance(self.tail, slot) < used or self.ring_next(slot) == self.tail:
            self.fail(f"slot {slot} written with tail {self.tail} and head {self.head}")
        self.issue = self.ring_next(self.issue)

    def take_b(self, resp):
        self.b_taken += 1
        if self.stale:
            self.stale -= 1
            return
        if resp != OKAY:
            self.errors_expected += 1
        if self.error_mode or resp != OKAY:
            self.error_mode = True
            self.drops_expected += 1
        else:
            self.head = self.ring_next(self.head)
        pending = int(self.dut.o_awvalid.value) and not int(self.dut.i_awready.value)
        if self.error_mode and self.aw_taken == self.b_taken and not pending:
            self.error_mode = False
            self.issue = self.head

    def burst_done(self, addr, beats, resp):
        frame_number = beats[0] & 0xFFFF if beats else None
        if frame_number not in self.produced or frame_number <= self.last_issued_frame:
            self.fail(f"burst at {addr:#x} carries frame {frame_number}, not the next record due")
            return
        self.last_issued_frame = frame_number
        want = self.frames.frames[frame_number].record
        if beats != want:
            bad = [i for i, (a, b) in enumerate(zip(beats, want)) if a != b]
            self.fail(f"frame {frame_number} record differs in words {bad[:8]}")
        self.written.append(frame_number)

    def host_read(self, force=False):
        if self.frames is None or (not force and self.rng.random() >= self.p_read):
            return
        v = self.variant
        while self.tail != self.head_expected:
            words = self.host.read_record(self.slot_addr(self.tail), v.words)
            number = None if words[0] is None else words[0] & 0xFFFF
            newest = self.published[-1][0] if self.published else -1
            if (number not in self.produced or number <= newest or number < self.first_valid_frame
                    or words != self.frames.frames[number].record):
                self.fail(f"slot {self.tail} published with a record that matches no frame")
            else:
                self.published.append((number, self.tail))
            self.tail = self.ring_next(self.tail)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.i_clk)

    async def send(self, count, limit=WATCHDOG_CYCLES):
        self.frames.to_send += count
        start = self.cycle
        while not self.frames.idle():
            await self.cycles(50)
            assert self.cycle - start < limit, "frame path did not finish"

    async def drain(self, limit=WATCHDOG_CYCLES):
        """Let every response through and the host read everything."""
        self.host.frozen = False
        self.host.hold = (0, 4)
        self.p_read = 0.2
        start = self.cycle
        quiet = 0
        while quiet < 300:
            await self.cycles(10)
            busy = (int(self.dut.o_awvalid.value) or int(self.dut.o_wvalid.value)
                    or self.aw_taken != self.b_taken or self.tail != self.head_expected)
            quiet = 0 if busy else quiet + 10
            assert self.cycle - start < limit, "writer did not drain"
        self.host_read(force=True)

    def set_ring(self, slots):
        self.slots = slots
        self.tail = 0
        self.restart = 1

    def clear_counts(self):
        self.produced = set()
        self.published = []
        self.written = []
        self.overflows = self.drops = self.errors_seen = 0
        self.drops_expected = self.errors_expected = 0
        self.first_valid_frame = self.frames.next_number

    def finish(self, exact=False):
        published = len(self.published)
        lines = [
            f"produced {len(self.produced)}, written {len(self.written)}, published {published}, "
            f"overflow {self.overflows}, dropped {self.drops}, errors {self.errors_seen}, "
            f"peak outstanding {self.peak_outstanding}, cycle {self.cycle}, "
            f"frames {self.frames.next_number}, first {self.first_valid_frame}",
        ]
        self.dut._log.info(lines[0])
        if self.drops != self.drops_expected:
            self.fail(f"{self.drops} drops counted, {self.drops_expected} expected")
        if self.errors_seen != self.errors_expected:
            self.fail(f"{self.errors_seen} errors flagged, {self.errors_expected} expected")
        if published + self.overflows + self.drops != len(self.produced):
            self.fail(f"published {published} + overflow {self.overflows} + dropped {self.drops} "
                      f"!= produced {len(self.produced)}")
        numbers = [n for n, _ in self.published]
        if numbers != sorted(set(numbers)):
            self.fail("published records out of frame order or repeated")
        if exact and (self.overflows or self.drops or published != len(self.produced)):
            self.fail("records lost where none may be")
        assert not self.errors, "\n".join(self.errors)


async def setup(dut, seed, **regs):
    env = TraceEnv(dut, seed)
    for name, value in regs.items():
        setattr(env, name, value)
    await env.start()
    return env


@cocotb.test()
async def test_every_record_lands(dut):
    """Spaced frames, random ready on every channel: every record is published intact."""
    env = await setup(dut, 11, base=0x0000_1234_5678_9ABC, slots=40)
    env.frames.min_gap = 400 if env.variant.total_body else 80
    env.p_read = 0.02
    await env.send(60)
    await env.drain()
    env.finish(exact=True)


@cocotb.test()
async def test_full_rate_four_outstanding(dut):
    """Frames back to back with slow responses: four bursts in flight, overflows whole."""
    env = await setup(dut, 22, base=0xFFFF_FFFF_FFF0_0000, slots=200)
    env.frames.p_close = 0.5
    env.frames.p_result = 0.6
    env.host.p_awready = 1.0
    env.host.p_wready = 1.0
    env.host.hold = (30, 120)
    env.p_read = 0.1
    await env.send(120)
    await env.drain()
    env.finish()
    assert env.peak_outstanding == MAX_OUTSTANDING, f"peak {env.peak_outstanding} outstanding"
    assert env.frames.peak_inflight == env.frames.max_inflight, \
        f"peak of {env.frames.peak_inflight} frames in flight"


@cocotb.test()
async def test_error_rewind(dut):
    """SLVERR and DECERR with responses held back: rewind, drops and head from the model."""
    env = await setup(dut, 33, base=0x8000_0000, slots=9)
    env.frames.p_close = 0.2
    env.frames.min_gap = 120 if env.variant.total_body else 20
    env.host.hold = (0, 60)
    env.host.error_prob = 0.12
    env.host.error_bursts = {0, 5, 6}
    env.p_read = 0.3
    await env.send(150)
    await env.drain()
    env.finish()
    assert env.errors_expected > 5, "too few error responses"


@cocotb.test()
async def test_ring_full(dut):
    """Small ring and a slow host: overflow is counted and no unread slot is written."""
    env = await setup(dut, 44, base=0x40_0000, slots=4)
    env.frames.p_close = 0.2
    env.p_read = 0.003
    await env.send(120)
    await env.drain()
    env.finish()
    assert env.overflows > 10, f"only {env.overflows} overflows"


@cocotb.test()
async def test_responses_held(dut):
    """Responses held back for many frames: the frame path never waits and records drop whole."""
    env = await setup(dut, 55, base=0x1000, slots=300)
    env.frames.p_close = 0.3
    env.frames.p_result = 0.5
    env.host.frozen = True
    await env.send(40)
    await env.cycles(3000)
    env.host.frozen = False
    await env.send(40)
    await env.drain()
    env.finish()
    assert env.overflows >= 20, f"only {env.overflows} overflows"


@cocotb.test()
async def test_tiny_rings(dut):
    """Two slots hold one record, one or no slot holds none."""
    env = await setup(dut, 66, base=0x2000, slots=0)
    env.p_read = 0.05
    await env.send(10)
    await env.drain()
    assert len(env.written) == 0, "a record was written to a ring of no slots"
    env.set_ring(1)
    await env.send(10)
    await env.drain()
    assert len(env.written) == 0, "a record was written to a ring of one slot"
    env.set_ring(2)
    env.frames.min_gap = 400 if env.variant.total_body else 80
    await env.send(20)
    await env.drain()
    env.finish()
    assert len(env.published) > 10, "two slots published too few records"


@cocotb.test()
async def test_disable_and_restart(dut):
    """Disable with bursts in flight, then a slots write: late responses move nothing."""
    env = await setup(dut, 77, base=0x3_0000, slots=16)
    env.frames.p_close = 0.4
    env.frames.p_result = 0.5
    env.host.hold = (100, 200)
    env.p_read = 0.05
    await env.send(30)
    env.trace_enable = 0
    await env.cycles(10)
    env.host_read(force=True)
    env.set_ring(12)
    await env.cycles(2)
    stale = env.stale
    assert stale > 0, "no burst outstanding at the slots write"
    await env.cycles(600)
    assert env.stale == 0, "old responses did not arrive"
    # records taken but not issued at the disable are left out, uncounted
    if len(env.written) + env.overflows > len(env.produced):
        env.fail("more records issued or dropped than produced")
    dut._log.info(f"{stale} responses after the slots write, "
                  f"{len(env.produced) - len(env.written) - env.overflows} records left out")
    env.clear_counts()
    env.trace_enable = 1
    env.host.hold = (0, 20)
    await env.send(40)
    await env.drain()
    env.finish()


@cocotb.test()
async def test_reset_mid_burst(dut):
    """Reset with bursts and responses outstanding: the master is idle, then starts clean."""
    env = await setup(dut, 88, base=0x5_0000, slots=32)
    env.frames.p_close = 0.5
    env.frames.p_result = 0.6
    env.host.hold = (50, 150)
    env.host.p_wready = 0.3
    await env.send(20)
    for _ in range(2000):
        await env.cycles(1)
        if env.aw_taken - env.b_taken >= 2 and int(dut.o_wvalid.value):
            break
    assert env.aw_taken - env.b_taken >= 2, "no reset in mid-burst"
    await env.reset(cycles=4)
    env.clear_counts()
    env.host.hold = (0, 30)
    env.host.p_wready = 0.6
    await env.send(40)
    await env.drain()
    env.finish()


def record_macros():
    """Numeric record layout macros of the register header, without their prefix."""
    text = HEADER.read_text()
    return {name: int(value, 0) for name, value in
            re.findall(r"^#define\s+FW_DDG_TRACE_REC_(\w+)\s+(0x[0-9a-fA-F]+|\d+)u\s*$", text, re.M)}


def field(words, word, lsb, bits):
    return (words[word] >> lsb) & ((1 << bits) - 1)


@cocotb.test()
async def test_header_layout(dut):
    """The register header's record layout macros agree with the record the testbench expects."""
    variant = Variant(len(dut.i_close_valid))
    macros = record_macros()
    name = "TOTAL_BODY" if variant.total_body else "CLINICAL"
    assert macros["WORDS_" + name] == variant.words, "record length"
    assert macros["SLOT_BYTES_" + name] == variant.slot_bytes, "slot size"
    assert macros["ZONE_WORDS_" + name] == variant.zone_words, "zone words"
    assert macros["HDR_WORDS"] == 4, "header words"
    rng = random.Random(99)
    for number in range(20):
        frame = Frame(rng, variant, number)
        words = frame.record
        r, p = frame.result, frame.pred
        below = sum(z["below"] << i for i, z in enumerate(frame.zones))
        sources = dict(
            FRAME=r["frame"], STAMP=r["stamp"], RETRO_GATE=r["retro_gate"],
            INLINE_GATE=r["inline_gate"], REJECT=r["reject"], RATE_BIN=p["rate_bin"],
            PERIOD=p["period"], TIME=frame.time_ext, AMPLITUDE=r["amplitude"],
            COMBINED=r["combined"], PRED_COMBINED=p["pred_combined"],
            PRED_AMPLITUDE=p["pred_amplitude"], RESIDUAL=p["residual"], BELOW=below,
            ZONE_ENABLE=r["zone_enable"])
        for key, value in sources.items():
            got = field(words, macros[key + "_WORD"], macros[key + "_LSB"], macros[key + "_BITS"])
            assert got == value, f"header field {key}"
        sums, cods = macros["SUM_BITS"], macros["COD_BITS"]
        for z, values in enumerate(frame.zones):
            base = macros["HDR_WORDS"] + z * variant.zone_words
            zone = dict(values)
            if zone["below"]:
                zone.update(cod=0, cod_x=0, cod_y=0)
            checks = [("SUM_W", "net", 0, sums), ("SUM_Z", "sum_z", 0, sums)]
            if variant.total_body:
                checks += [("SUM_X", "sum_x", 0, sums), ("SUM_Y", "sum_y", 0, sums),
                           ("COD_X", "cod_x", macros["COD_X_LSB"], cods),
                           ("COD_Y", "cod_y", 0, cods)]
            for key, member, lsb, bits in checks:
                assert field(words, base + macros[key + "_WORD"], lsb, bits) == zone[member], \
                    f"zone {z} {key}"
            cod_word = macros["COD_WORD_" + name]
            assert field(words, base + cod_word, 0, cods) == zone["cod"], f"zone {z} COD"
            # the polarity bits are carried in the total-body record only
            for key, vector in (("POLARITY", r["polarity"]), ("DISAGREE", r["disagree"])):
                expected = (vector >> z) & 1 if variant.total_body else 0
                got = field(words, base + macros[f"{key}_WORD_{name}"], macros[key + "_LSB"],
                            macros[key + "_BITS"])
                assert got == expected, f"zone {z} {key}"
