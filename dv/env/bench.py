"""Top-level testbench of fw_ddg_tb: drivers, the per-cycle sampler, scoreboard and watchdog.

Typical use from a test:

    bench = Bench(cocotb.top, seed=7)
    await bench.start()                      # clock, sampler, reset
    await bench.load_ring_table(table)       # block must be disabled
    await bench.write("FRAME_LEN", 8)        # name or byte address, response checked
    await bench.commit_frame()               # waits until the commit has completed
    await bench.write("CTRL", 1)
    bench.send(beats)                        # list of words.Beat, queued on s_axis
    await bench.drain()                      # every expected word and marker has left
    value = await bench.read("CNT_FRAMES")   # checked against the model where it is exact
    bench.finish()                           # raises on any error seen

Every write is applied to the model at the edge where BVALID is first seen, which must be
WRITE_RESPONSE_DELAY edges after the later of its AW and W handshakes, and its response must be
one that the model allows. Every read is compared with the model's value READ_VIEW_DELAY edges
after its AR handshake, under the model's care mask or range, and its RVALID must rise
READ_RESPONSE_DELAY edges after that handshake. Every beat accepted on s_axis goes to the
model, and every output beat is matched by the scoreboard. Errors are collected in
bench.errors, logged as they happen and raised by finish() and by the watchdog.
"""

import itertools
import logging
import random
from collections import deque

from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from env.axil import AxilMaster
from env.coverage import Coverage
from env.ports import read_int
from env.words import Beat, reserved_word
from model import config
from model.config import (FRAME_LIMIT, READ_RESPONSE_DELAY, READ_VIEW_DELAY, VARIANTS,
                          WRITE_RESPONSE_DELAY, register_address)
from model.frame_path import FramePath, decode_marker
from model.fw_model import GATE_MASK, GATE_SHIFT, OKAY, SLVERR, TIME_TAG, FwModel
from model.trace import HANDOFF_SPAN

CLOCK_NS = 2
PAD_WORD = 20

FLAG_S_VALID = 1 << 0
FLAG_S_READY = 1 << 1
FLAG_M_VALID = 1 << 2
FLAG_M_READY = 1 << 3
FLAG_RST_N = 1 << 4
FLAG_AXIL = 1 << 5
FLAG_PORTS = 1 << 6
FLAG_IRQ = 1 << 7

MASK64 = (1 << 64) - 1


class BenchError(AssertionError):
    pass


class ReadySink(AxiStreamSink):
    """m_axis.tready driver with the tready sequence of AxiStreamSink. It keeps no copy of the
    output stream, because the sampler checks every output beat from tb_m_beat, and the
    copy cost more than the checks."""

    async def _run(self):
        in_frame = False
        self.active = False
        clock_edge_event = RisingEdge(self.clock)
        wake_event = self.wake_event.wait()

        while True:
            pause_sample = bool(self.pause)

            await clock_edge_event

            tready_sample = read_int(self.bus.tready)
            tvalid_sample = read_int(self.bus.tvalid)
            if tready_sample and tvalid_sample:
                self.active = True
                in_frame = not read_int(self.bus.tlast)
            else:
                self.active = in_frame

            paused = self.full() or pause_sample
            self.bus.tready.value = not paused
            if (not tvalid_sample or paused) and (pause_sample == bool(self.pause)):
                self.wake_event.clear()
                await wake_event


@dataclass
class ReadRecord:
    """One read seen on the bus: AR cycle, the model's expectation and what the block returned."""

    address: int
    accepted: int
    expect: object = None
    rvalid: int = None
    data: int = None
    resp: int = None


def name_to_address(register):
    return register if isinstance(register, int) else register_address(register)


class Scoreboard:
    """Matches output beats against the model's expected beats and markers.

    Every input word must leave exactly once and in order, with only the gate field of a
    tagged event changed; empty and dropped lanes leave with tkeep 0 and tdata 0. Inserted
    markers must equal the model's markers, in frame order, after their closing beat.
    latency_limit, when set, bounds the cycles from a closing beat to its marker.

    The inline gate follows the output stream. A marker sets it to its inline_gate and the
    first beat of a scan sets it to 0, and each tagged event must carry it. gate_changes lists
    those beats in output order, with the events and enabled time tags that left under each.

    Where the specification allows more than one marker for a frame, a test sets
    deferred_markers to a list. A marker that differs from the model's then goes on that list
    with the word seen, instead of being an error, and the test must judge every one of them.
    """

    def __init__(self, bench):
        self.bench = bench
        self.model = bench.model
        self.lanes = bench.variant.lanes
        self.latency_limit = None
        self.strict_empty = True
        self.deferred_markers = None
        self.reset()

    def reset(self):
        self.last_index = -1
        self.markers_out = []
        self.words_out = 0
        self.max_latency = 0
        self.gate_changes = []
        self.beat_log = []

    def _gate_change(self, cycle, **fields):
        self.gate_changes.append(dict(fields, cycle=cycle, gate=self.model.inline_gate,
                                      events=0, tags=0))

    def error(self, message):
        self.bench.error(message)

    def output_beat(self, cycle, data, keep, tlast):
        model = self.model
        lanes = [((data >> (64 * i)) & MASK64, (keep >> (8 * i)) & 0xFF)
                 for i in range(self.lanes)]
        if model.beats and self._matches(model.beats[0], lanes, tlast):
            self._consume_beat(model.beats.popleft(), lanes, cycle)
            return
        if model.markers and self._is_marker(lanes, tlast, model.markers[0].word):
            self._consume_marker(model.markers.popleft(), cycle)
            return
        if model.markers and self._is_marker_form(lanes, tlast) and (
                lanes[0][0] >> 58) & 0xF == 0:
            marker = model.markers.popleft()
            seen = decode_marker(lanes[0][0])
            wanted = decode_marker(marker.word)
            diff = {k: (seen[k], wanted[k]) for k in seen if seen[k] != wanted[k]}
            if self.deferred_markers is not None:
                self.deferred_markers.append((marker, lanes[0][0], cycle))
            else:
                self.error(f"marker of frame {marker.closed} at cycle {cycle}: "
                           f"{lanes[0][0]:016x}, expected {marker.word:016x}, "
                           f"(seen, expected) {diff}")
            marker.result = dict(marker.result, inline_gate=seen["inline_gate"])
            self._consume_marker(marker, cycle, lanes[0][0])
            return
        expected_beat = model.beats[0] if model.beats else None
        expected_marker = model.markers[0] if model.markers else None
        self.error(f"unexpected output beat at cycle {cycle}: "
                   f"{self._describe(lanes, tlast)}; expected input beat "
                   f"{self._describe_expected(expected_beat)} or marker "
                   f"{self._describe_marker(expected_marker)}")
        if expected_beat is not None and not self._is_marker_form(lanes, tlast):
            model.beats.popleft()
            self.last_index = expected_beat.index

    def _presentation(self, marker, cycle):
        """The cycle in which the marker beat that left in cycle was first presented, and the
        first cycle of its hand-off to the tagger where m_axis.tready was high from there on."""
        bench = self.bench
        presented = cycle
        while presented > 1:
            flags = bench.flags_at(presented - 1)
            if not flags & FLAG_M_VALID or flags & FLAG_M_READY:
                break
            presented -= 1
        marker.presented = presented
        span = HANDOFF_SPAN
        ready = presented > span and all(bench.flags_at(c) & FLAG_M_READY
                                         for c in range(presented - span, presented + 1))
        marker.handoff_from = presented - span if ready else None

    def _is_marker_form(self, lanes, tlast):
        if tlast or lanes[0][1] != 0xFF or (lanes[0][0] >> 62) != 2:
            return False
        return all(k == 0 and (w == 0 or not self.strict_empty) for w, k in lanes[1:])

    def _is_marker(self, lanes, tlast, word):
        return self._is_marker_form(lanes, tlast) and lanes[0][0] == word

    def _matches(self, beat, lanes, tlast):
        if beat.tlast != tlast:
            return False
        for expected, (word, lane_keep) in zip(beat.lanes, lanes):
            if expected is None:
                if lane_keep != 0 or (self.strict_empty and word != 0):
                    return False
                continue
            if lane_keep != 0xFF:
                return False
            if expected.taggable:
                if (word ^ expected.value) & ~GATE_MASK & MASK64:
                    return False
            elif word != expected.value:
                return False
        return True

    def _consume_beat(self, beat, lanes, cycle):
        model = self.model
        self.last_index = beat.index
        self.beat_log.append((beat.cycle, cycle))
        if beat.scan_first is not None:
            model.observe_scan_first()
            self._gate_change(cycle, kind="scan", scan=beat.scan_first, beat=beat.index,
                              accepted=beat.cycle)
        change = self.gate_changes[-1] if self.gate_changes else None
        for expected, (word, _) in zip(beat.lanes, lanes):
            if expected is None:
                continue
            self.words_out += 1
            if expected.taggable:
                gate = (word & GATE_MASK) >> GATE_SHIFT
                self.bench.coverage.event_gate[gate] += 1
                if gate != model.inline_gate:
                    self.error(f"event {word:016x} at cycle {cycle} carries gate {gate}, "
                               f"expected {model.inline_gate} ({self._describe_change(change)})")
                model.observe_event()
                if change is not None:
                    change["events"] += 1
            elif expected.kind == TIME_TAG and expected.enabled:
                model.observe_time_tag()
                if change is not None:
                    change["tags"] += 1

    def _consume_marker(self, marker, cycle, seen=None):
        marker.seen = marker.word if seen is None else seen
        self._presentation(marker, cycle)
        latency = cycle - marker.close_cycle
        self.max_latency = max(self.max_latency, latency)
        if self.last_index < marker.close_beat:
            self.error(f"marker of frame {marker.closed} at cycle {cycle} left before its "
                       f"closing beat {marker.close_beat}")
        if self.latency_limit is not None and latency > self.latency_limit:
            self.error(f"marker of frame {marker.closed} left {latency} cycles after its "
                       f"closing tag (limit {self.latency_limit})")
        self.markers_out.append((marker, cycle))
        coverage = self.bench.coverage
        coverage.markers += 1
        coverage.marker_inline[marker.result["inline_gate"]] += 1
        coverage.marker_retro[marker.result["retro_gate"]] += 1
        self.model.observe_marker(marker)
        self._gate_change(cycle, kind="marker", scan=marker.scan, frame=marker.closed)

    def _describe_change(self, change):
        if change is None:
            return "no marker since reset"
        if change["kind"] == "scan":
            return (f"first beat of scan {change['scan']}, #{change['beat']}, left at cycle "
                    f"{change['cycle']}")
        return (f"marker of frame {change['frame']} of scan {change['scan']}, left at cycle "
                f"{change['cycle']}")

    def _describe(self, lanes, tlast):
        text = " ".join(f"{w:016x}/{k:02x}" for w, k in lanes)
        return f"[{text} last={tlast}]"

    def _describe_expected(self, beat):
        if beat is None:
            return "none"
        text = " ".join("empty" if w is None else f"{w.value:016x}({w.kind}"
                        f"{',gate' if w.taggable else ''})" for w in beat.lanes)
        return f"#{beat.index} [{text} last={beat.tlast}]"

    def _describe_marker(self, marker):
        if marker is None:
            return "none"
        return f"{marker.word:016x} {decode_marker(marker.word)}"

    def pending(self):
        return len(self.model.beats) + len(self.model.markers)


class Bench:
    """Top-level testbench. See the module docstring for the usual sequence.

    Arguments: dut (the fw_ddg_tb handle), seed (all random choices of the bench),
    gaps (probability that s_axis is idle in a cycle), backpressure (probability that
    m_axis.tready is low in a cycle), frame_path_factory (frame-path model class),
    max_cycles (watchdog: the test fails past this many cycles).
    """

    def __init__(self, dut, seed=1, gaps=0.0, backpressure=0.0, frame_path_factory=FramePath,
                 max_cycles=200_000, name="bench"):
        self.dut = dut
        self.name = name
        self.variant_number = int(dut.VARIANT.value) if hasattr(dut, "VARIANT") else 0
        self.variant = VARIANTS[self.variant_number]
        self.rng = random.Random(seed)
        self.seed = seed
        self.clock = dut.clk
        self.model = FwModel(self.variant, frame_path_factory)
        self.coverage = Coverage(self)
        self.scoreboard = Scoreboard(self)
        self.axil = AxilMaster(dut, dut.clk)
        self.errors = []
        self.cycle = 0
        self.max_cycles = max_cycles
        self.max_errors = 20
        self.reset_edges = 0
        self.after_reset = False
        self.pending_aw = []
        self.pending_w = []
        self.b_seen = False
        self.pending_reads = []
        self.read_records = []
        self.read_lock = Lock()
        self.r_seen = False
        self.write_log = []
        self.handshakes = []
        self.reset_violations = []
        self.read_log = []
        self.irq_levels = deque(maxlen=256)
        self.s_accepted = []
        self.m_beats = 0
        self.ready_stalls = 0
        self.stall_log = []
        self.closing_waits = 0
        self.closing_wait_log = []
        self.closing_held = False
        self.last_closes = 0
        self.flag_trace = bytearray()
        self.strict_stalls = False
        self.stall_credits = 0
        self.stall_credit_base = 0
        self.stall_unsure = 0
        self.track_beats = False
        self.first_access = {}
        self.reset_cycle = 0
        self.last_progress = 0
        self.stall_limit = 20_000
        self.gaps = gaps
        self.backpressure = backpressure
        self.source = None
        self.sink = None
        self.sampler_task = None

    # setup

    async def start(self, reset_cycles=8):
        """Start clock and sampler, reset the block and return after reset ends."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        dut.m_axis_tready.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_bresp.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk,
                                      dut.rst_n, reset_active_level=False)
        self.sink = ReadySink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk,
                              dut.rst_n, reset_active_level=False)

        # a frame log line holds the whole frame, megabytes per test
        self.source.log.setLevel(logging.WARNING)
        self.set_gaps(self.gaps)
        self.set_backpressure(self.backpressure)
        self.sampler_task = cocotb.start_soon(self._sampler())
        await self.reset(reset_cycles)

    def set_gaps(self, probability):
        """Random idle cycles on s_axis (0 keeps tvalid up whenever beats are queued)."""
        self.gaps = probability
        self._pause(self.source, probability)

    def set_backpressure(self, probability):
        """Random cycles with m_axis.tready low (0 keeps it high)."""
        self.backpressure = probability
        self._pause(self.sink, probability)

    def _pause(self, port, probability):
        rng = random.Random(self.rng.getrandbits(32))
        if probability:
            port.set_pause_generator(rng.random() < probability for _ in itertools.count())
        else:
            port.clear_pause_generator()
            port.pause = False

    async def reset(self, cycles=8, on_release=None):
        """Hold rst_n low for cycles edges; returns just after the first edge that samples it
        high, so an access started then is the first that may be accepted. Register accesses in
        progress are abandoned (they return None) and queued beats are dropped."""
        self.coverage.reset_seen(self)
        self.source.clear()
        self.axil.abandon()
        self.dut.rst_n.value = 0
        await ClockCycles(self.clock, cycles)
        if on_release is not None:
            on_release()
        self.dut.rst_n.value = 1
        await RisingEdge(self.clock)

    async def reset_first_access(self, cycles):
        """A reset, then a beat, a write and a read offered from the first cycle after it. Each
        port must take its first transfer in that cycle."""
        first = [Beat([reserved_word(0x42)] + [None] * (self.variant.lanes - 1), tlast=1)]
        await self.reset(cycles, on_release=lambda: self.send(first))
        reset_cycle = self.cycle
        write = cocotb.start_soon(self.write("IRQ_ENABLE", 0x5A))
        read = cocotb.start_soon(self.read("CTRL"))
        await write
        await read
        await self.drain()
        for port in ("s_axis", "aw", "w", "ar"):
            delay = self.first_access.get(port)
            self.check(delay == 1, f"first {port} transfer accepted {delay} cycles after the "
                                   f"reset cycle {reset_cycle}, expected 1")

    # errors

    def error(self, message):
        self.errors.append(message)
        self.dut._log.error(message)
        if len(self.errors) >= self.max_errors:
            raise BenchError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def check(self, condition, message):
        """Record an error unless condition holds; returns condition."""
        if not condition:
            self.error(message)
        return bool(condition)

    # per-cycle sampler

    async def _sampler(self):
        dut = self.dut
        flags_handle = dut.tb_flags
        s_handle = dut.tb_s_beat
        m_handle = dut.tb_m_beat
        width = self.variant.width
        data_mask = (1 << width) - 1
        keep_mask = (1 << (width // 8)) - 1
        edge = RisingEdge(self.clock)
        previous_rst = 0
        armed = False
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            self.model.now = cycle
            flags = read_int(flags_handle)
            self.flag_trace.append(flags)
            rst_n = flags & FLAG_RST_N
            self.irq_levels.append((cycle, 1 if flags & FLAG_IRQ else 0))

            # nothing is defined before the first reset
            if not armed:
                if rst_n:
                    continue
                armed = True

            # reset rules
            if not rst_n or not previous_rst:
                if flags & FLAG_PORTS:
                    self._reset_violation(cycle, rst_n)
                if not rst_n:
                    if previous_rst or self.reset_edges == 0:
                        self._enter_reset()
                    self.reset_edges += 1
                    previous_rst = 0
                    continue
                previous_rst = 1
                self.after_reset = True
                self.reset_cycle = cycle
                continue

            if cycle > self.max_cycles:
                self.error(f"watchdog: {cycle} cycles, limit {self.max_cycles}")
                raise BenchError("watchdog")
            if self.strict_stalls and not flags & FLAG_M_READY:
                self.strict_stalls = False

            # registers first, then the stream
            if flags & FLAG_AXIL:
                self._sample_axil(cycle)
            elif self.pending_reads:
                self._evaluate_reads(cycle)
                self._sample_rvalid(cycle)

            s_fire = flags & FLAG_S_VALID and flags & FLAG_S_READY
            m_fire = flags & FLAG_M_VALID and flags & FLAG_M_READY
            if flags & FLAG_S_VALID and not flags & FLAG_S_READY:
                if flags & FLAG_M_READY:
                    self.ready_stalls += 1
                    self.stall_log.append(cycle)
                # a closing beat is taken at once and the beats behind it wait for its bank, for
                # the frame limit or, behind two closes, until no frame is in process
                if self.closing_held:
                    self.closing_waits += 1
                    self.closing_wait_log.append(cycle)
                    count = self.model.frames_in_process(cycle)
                    held = count > FRAME_LIMIT
                    drain = not held and self.last_closes > 1 and count > 0
                    bank = not held and not drain and self._bank_wait_certain(cycle, flags)
                    self.model.stall_wait(cycle, certain=bank or drain)
            if s_fire:
                value = read_int(s_handle)
                data = value & data_mask
                keep = (value >> width) & keep_mask
                tlast = (value >> (width + width // 8)) & 1
                self._note_first("s_axis", cycle)
                closes = self.model.accept_beat(cycle, data, keep, tlast)
                self.closing_held = bool(closes)
                if closes:
                    self.last_closes = len(closes)
                self._cover_beat()
                if len(closes) > 1:
                    self.coverage.two_closes += 1
                if self.track_beats:
                    self.s_accepted.append((cycle, data, keep, tlast))
                self.last_progress = cycle
            if m_fire:
                value = read_int(m_handle)
                data = value & data_mask
                keep = (value >> width) & keep_mask
                tlast = (value >> (width + width // 8)) & 1
                self.m_beats += 1
                self.scoreboard.output_beat(cycle, data, keep, tlast)
                self.last_progress = cycle

    def count_stalls_strictly(self, on=True):
        """With on, m_axis.tready must stay high from now, so a beat behind a closing beat can
        wait only for a bank, for the frame limit, for the drain or for a marker, and each
        marker takes at most one such cycle. Waits beyond the markers closed since then are
        certain CNT_STALL increments. Any cycle with m_axis.tready low makes every later wait
        uncertain again, apart from waits at the frame limit and at the drain behind two
        closes, which are always certain."""
        self.strict_stalls = on
        self.stall_credit_base = len(self.model.closed_frames)
        self.stall_credits = 0
        self.stall_unsure = 0

    def _bank_wait_certain(self, cycle, flags):
        if not self.strict_stalls or not flags & FLAG_M_READY:
            self.strict_stalls = False
            self.stall_unsure += 1
            return False
        closed = len(self.model.closed_frames) - self.stall_credit_base
        if self.stall_credits < closed:
            self.stall_credits += 1
            self.stall_unsure += 1
            return False
        return True

    def flags_at(self, cycle):
        """Handshake flags sampled at the edge of a cycle."""
        return self.flag_trace[cycle - 1]

    def irq_level(self, cycle):
        """o_irq as sampled at the edge of a recent cycle (None if no longer kept)."""
        for seen, level in self.irq_levels:
            if seen == cycle:
                return level
        return None

    def _reset_violation(self, cycle, rst_n):
        names = ["s_axis_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready",
                 "m_axis_tvalid", "m_axi_awvalid", "m_axi_wvalid", "irq"]
        high = [name for name in names if int(getattr(self.dut, name).value)]
        where = "with rst_n low" if not rst_n else "in the first cycle rst_n is sampled high"
        message = f"cycle {cycle}: {', '.join(high)} high {where}"
        self.reset_violations.append(message)
        self.error(message)

    def _enter_reset(self):
        self.strict_stalls = False
        self.closing_held = False
        self.last_closes = 0
        self.model.reset()
        self.scoreboard.reset()
        self.pending_aw.clear()
        self.pending_w.clear()
        self.pending_reads.clear()
        self.b_seen = False
        self.r_seen = False
        self.first_access = {}

    def _note_first(self, port, cycle):
        if port not in self.first_access:
            self.first_access[port] = cycle - self.reset_cycle

    def _cover_beat(self):
        tally = self.coverage.word_class
        for kind in self.model.last_kinds:
            tally[kind] += 1

    def _sample_axil(self, cycle):
        sig = self.axil.sig
        if read_int(sig["awvalid"]) and read_int(sig["awready"]):
            self.handshakes.append((cycle, "aw"))
            self.pending_aw.append((read_int(sig["awaddr"]), cycle))
            self._note_first("aw", cycle)
        if read_int(sig["wvalid"]) and read_int(sig["wready"]):
            self.handshakes.append((cycle, "w"))
            self.pending_w.append((read_int(sig["wdata"]), read_int(sig["wstrb"]), cycle))
            self._note_first("w", cycle)
        if read_int(sig["bvalid"]):
            if not self.b_seen:
                self.b_seen = True
                self.handshakes.append((cycle, "b"))
                if not self.pending_aw or not self.pending_w:
                    self.error(f"cycle {cycle}: BVALID without a complete write")
                else:
                    address, aw_cycle = self.pending_aw.pop(0)
                    data, strb, w_cycle = self.pending_w.pop(0)
                    due = max(aw_cycle, w_cycle) + WRITE_RESPONSE_DELAY
                    if cycle != due:
                        self.error(f"cycle {cycle}: BVALID of write {address:#06x} (AW {aw_cycle}"
                                   f", W {w_cycle}), expected in cycle {due}")
                    resp = read_int(sig["bresp"])
                    reason = self.model.slverr_reason(address, data, strb)
                    allowed = self.model.write(address, data, strb, seen=resp)
                    if (address & ~3) == config.register_address("COMMIT") and resp == OKAY \
                            and data & (1 << config.COMMIT_FRAME):
                        self.coverage.commit_written(self.model)
                    self.write_log.append((cycle, address, data, strb, resp))
                    if resp == SLVERR and reason:
                        self.coverage.slverr[reason if reason != "maybe pending"
                                             else "pending"] += 1
                    if resp not in allowed:
                        self.error(f"cycle {cycle}: write {address:#06x} <= {data:#010x} "
                                   f"strb {strb:x} answered {resp}, expected {sorted(allowed)}"
                                   f" ({reason or 'accepted'})")
            if read_int(sig["bready"]):
                self.b_seen = False
        self._evaluate_reads(cycle)
        if read_int(sig["arvalid"]) and read_int(sig["arready"]):
            self.handshakes.append((cycle, "ar"))
            record = ReadRecord(read_int(sig["araddr"]), cycle)
            self.pending_reads.append(record)
            self.read_records.append(record)
            self._note_first("ar", cycle)
        self._sample_rvalid(cycle)

    def _evaluate_reads(self, cycle):
        """Model values of the reads whose register value is taken in this cycle."""
        for record in self.pending_reads:
            if record.expect is None and cycle >= record.accepted + READ_VIEW_DELAY:
                record.expect = self.model.read(record.address)

    def _sample_rvalid(self, cycle):
        sig = self.axil.sig
        if not read_int(sig["rvalid"]):
            return
        if not self.pending_reads:
            if read_int(sig["rready"]):
                self.error(f"cycle {cycle}: RVALID without a read")
            return
        record = self.pending_reads[0]
        if not self.r_seen:
            self.r_seen = True
            record.rvalid = cycle
            if record.expect is None:
                record.expect = self.model.read(record.address)
            due = record.accepted + READ_RESPONSE_DELAY
            limit = record.expect.read_limit
            if limit is not None and due <= cycle <= record.accepted + limit:
                due = cycle
            if cycle != due:
                self.error(f"cycle {cycle}: RVALID of read {record.address:#06x} (AR "
                           f"{record.accepted}), expected in cycle {due}")
        if not read_int(sig["rready"]):
            return
        self.r_seen = False
        self.pending_reads.pop(0)
        expect = record.expect
        data = read_int(sig["rdata"])
        resp = read_int(sig["rresp"])
        record.data = data
        record.resp = resp
        self.read_log.append((cycle, record.address, data, resp))
        if resp == SLVERR and expect.reason:
            self.coverage.slverr[expect.reason] += 1
        if not expect.matches(data, resp):
            self.error(f"cycle {cycle}: read {record.address:#06x} (AR {record.accepted}) gave "
                       f"{data:#010x} resp {resp}, expected {expect.describe()} resp "
                       f"{expect.resp}")
        elif expect.on_read is not None:
            expect.on_read(data)

    # register access

    async def write(self, register, value, strb=0xF, expect=None, **delays):
        """Write a register by name or address. expect, if given, is the response the test
        requires (OKAY or SLVERR) on top of the model's check. Returns the response."""
        address = name_to_address(register)
        resp = await self.axil.write(address, value, strb, **delays)
        if expect is not None:
            self.check(resp == expect, f"write {register} <= {value:#x}: response {resp}, "
                                       f"test expects {expect}")
        return resp

    async def read(self, register, expect_resp=None, **delays):
        """Read a register by name or address; checked against the model. Returns the data."""
        data, _ = await self.read_record(register, expect_resp, **delays)
        return data

    async def read_record(self, register, expect_resp=None, **delays):
        """As read, and also the ReadRecord of the access (None if a reset abandoned it)."""
        address = name_to_address(register)
        async with self.read_lock:
            first = len(self.read_records)
            data, resp = await self.axil.read(address, **delays)
            record = self.read_records[first] if len(self.read_records) > first else None
        if expect_resp is not None:
            self.check(resp == expect_resp, f"read {register}: response {resp}, "
                                            f"test expects {expect_resp}")
        return data, record

    def expected(self, register):
        """The model's present value of a register (as read, ignoring care masks)."""
        return self.model.read(name_to_address(register)).value

    async def read_exact(self, register):
        """Read a register that the test knows to be exact now, and require full agreement."""
        data, record = await self.read_record(register)
        expect = record.expect if record is not None else None
        if self.check(expect is not None, f"{register}: read abandoned"):
            self.check(expect.exact and expect.matches(data, OKAY),
                       f"{register}: read {data:#x}, model {expect.describe()}")
        return data

    async def read_all(self):
        """Read every register of the map; the sampler compares each with the model."""
        for address in sorted(self.model.regmap):
            await self.read(address)

    async def write_many(self, values):
        for register, value in values.items():
            await self.write(register, value, expect=OKAY)

    async def load_ring_table(self, table):
        for ring, value in enumerate(table):
            await self.write(config.RING_BASE + 4 * ring, value, expect=OKAY)

    async def load_padding(self, delays=None):
        """Padding delay word of every rate bin (0 unless given); the table is not reset."""
        for rate_bin in range(config.RATE_BINS):
            delay = delays[rate_bin] if delays else 0
            await self.write(config.COEF_BASE + 4 * (32 * rate_bin + PAD_WORD), delay,
                             expect=OKAY)

    async def load_coefficients(self, bank):
        """bank: 16 lists of 32 signed coefficients (written to the shadow bank)."""
        for rate_bin, words in enumerate(bank):
            for index, value in enumerate(words):
                await self.write(config.COEF_BASE + 4 * (32 * rate_bin + index),
                                 value & 0x3FFFF, expect=OKAY)

    async def commit(self, bits, wait=True, limit=20_000):
        """Request a commit (bit 0 frame, bit 1 model) and, if wait, poll until it completes."""
        resp = await self.write("COMMIT", bits)
        if wait and resp == OKAY:
            await self.wait_commit(bits, limit)
        return resp

    async def commit_frame(self, wait=True, limit=20_000):
        return await self.commit(1 << config.COMMIT_FRAME, wait, limit)

    async def wait_commit(self, bits, limit=20_000):
        start = self.cycle
        while True:
            pending = await self.read("COMMIT")
            if not pending & bits:
                return self.cycle - start
            if self.cycle - start > limit:
                self.error(f"commit {bits:b} still pending after {limit} cycles")
                return None
            await ClockCycles(self.clock, 8)

    async def enable(self, on=True):
        return await self.write("CTRL", 1 if on else 0, expect=OKAY)

    # stream

    def send(self, beats):
        """Queue beats on s_axis; consecutive beats up to a tlast go as one packet."""
        packet = []
        for beat in beats:
            packet.append(beat)
            if beat.tlast:
                self._send_packet(packet)
                packet = []
        if packet:
            packet[-1].tlast = 1
            self._send_packet(packet)

    def _send_packet(self, beats):
        tdata = bytearray()
        tkeep = []
        for beat in beats:
            data, keep, _ = beat.pack()
            tdata += data.to_bytes(8 * self.variant.lanes, "little")
            tkeep += [(keep >> i) & 1 for i in range(8 * self.variant.lanes)]
        self.source.send_nowait(AxiStreamFrame(tdata, tkeep=tkeep))

    async def wait_sent(self, limit=None):
        limit = limit or self.stall_limit
        start = self.cycle
        while not self.source.idle():
            if self.cycle - self.last_progress > limit and self.cycle - start > limit:
                self.error(f"s_axis made no progress for {limit} cycles: {self.port_state()}")
                raise BenchError("stream stuck")
            await ClockCycles(self.clock, 16)

    async def drain(self, limit=None, settle=64):
        """Wait until every queued beat was accepted and every expected output has left, then
        settle idle cycles; stream-derived registers are exact afterwards."""
        limit = limit or self.stall_limit
        await self.wait_sent(limit)
        start = self.cycle
        while self.scoreboard.pending():
            if self.cycle - max(start, self.last_progress) > limit:
                self.error(f"output stuck: {len(self.model.beats)} beats and "
                           f"{len(self.model.markers)} markers never left: {self.port_state()}")
                raise BenchError("output stuck")
            await ClockCycles(self.clock, 16)
        await ClockCycles(self.clock, settle)
        if self.scoreboard.pending():
            return await self.drain(limit, settle)
        self.model.set_quiescent()

    def port_state(self):
        names = ["rst_n", "s_axis_tvalid", "s_axis_tready", "m_axis_tvalid", "m_axis_tready"]
        state = " ".join(f"{n}={int(getattr(self.dut, n).value)}" for n in names)
        return (f"{state}, {self.model.beat_index} beats accepted, {self.m_beats} beats out, "
                f"{len(self.model.closed_frames)} frames closed, "
                f"{len(self.scoreboard.markers_out)} markers out")

    async def cycles(self, count):
        await ClockCycles(self.clock, count)

    async def until(self, condition, limit, describe, step=1):
        """Poll condition every step cycles. After limit cycles the test fails with the text
        that describe returns."""
        start = self.cycle
        while not condition():
            assert self.cycle - start < limit, describe()
            await self.cycles(step)

    # end of test

    def finish(self, coverage_file=None):
        """Final checks: nothing left unmatched, no error. Raises BenchError."""
        if self.scoreboard.pending():
            self.errors.append(f"{len(self.model.beats)} expected beats and "
                               f"{len(self.model.markers)} markers never left")
        self.coverage.flush(coverage_file)
        if self.errors:
            for message in self.errors:
                self.dut._log.error(message)
            raise BenchError(f"{len(self.errors)} errors, first: {self.errors[0]}")
