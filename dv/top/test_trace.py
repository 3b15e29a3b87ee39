import itertools
from bisect import bisect_left, bisect_right
from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env.bench import FLAG_M_READY
from env.hostmem import DECERR, SLVERR, HostMemory
from env.polarity import RECORD_DISAGREE_BIT, RECORD_POLARITY_BIT
from env.uvm import stimulus_seed
from model import config
from model.config import FRAME_LIMIT
from model.breathing import ModelGroup, Tap
from model.fw_model import OKAY
from model.frame_path import MODE_FIXED, FramePath, decode_marker
from model.trace import MASK48, OUTSTANDING_MAX, WAITING_MAX, record_length
from phantom import coefficients, event_word, pack_beats, scripted_words, time_tag_word
from test_frame import LATENCY_LIMIT, FrameTest, gate_ctrl
from test_gating import gating_ctrl, prediction_model

TRACE_BASE = 0x0000_0012_3456_7000
POLARITY_BITS = (1 << RECORD_POLARITY_BIT) | (1 << RECORD_DISAGREE_BIT)
ENABLE_ALL = (1 << config.CTRL_ENABLE) | (1 << config.CTRL_TRACE_ENABLE)
PRED_EN = 1 << 9


def small_model():
    taps = (Tap(1, negate=True), Tap(2, negate=True)) + (Tap(1),) * 6
    return ModelGroup(order=2, block_len=8, sigma0=0x400, taps=taps)


class TraceTest(FrameTest):
    ready = 0.7
    delay = (0, 12)
    errors = None
    max_cycles = 400_000

    async def body(self, bench):
        self.memory = HostMemory(bench, seed=self.seed, ready=self.ready, delay=self.delay,
                                 errors=self.errors)
        self.memory.start()
        self.checked_slots = 0
        await super().body(bench)

    # set-up

    async def setup_trace(self, slots, base=TRACE_BASE, tail=0):
        bench = self.bench
        await bench.write("TRACE_BASE_LO", base & 0xFFFF_FFFF, expect=0)
        await bench.write("TRACE_BASE_HI", base >> 32, expect=0)
        await bench.write("TRACE_TAIL", tail, expect=0)
        await bench.write("TRACE_SLOTS", slots, expect=0)

    async def setup_scan(self, frame_len=1, model=True, sections=2,
                         gate=gate_ctrl(4, reject=1, delay=2), min_count=2, **fields):
        await self.load_transaxial()
        regs = self.regs(FRAME_LEN=frame_len, SECTIONS=sections, BASELINE=4, MIN_COUNT=min_count,
                         GATE_CTRL=gate, RATE_CTRL=(2 << 16) | 20, **fields)
        for i, edge in enumerate((0x40, 0x80, 0xC0)):
            regs[f"RATE_EDGE{i}"] = edge
        words = coefficients.quantize(coefficients.design("butter_low", sections))
        await self.program(regs, commit=False)
        for rate_bin in range(4):
            await self.coefficients(rate_bin, words)
        await self.commit(wait=not self.scanning())
        if model:
            await self.bench.write_many(small_model().registers())
            await self.bench.commit(1 << config.COMMIT_MODEL)

    async def start_scan(self):
        await self.bench.write("CTRL", ENABLE_ALL, expect=0)

    # host side

    def slot_words(self, slot):
        ring = self.bench.model.trace
        return self.memory.read_words(ring.slot_address(slot), record_length(self.zones))

    def check_published(self):
        """Every slot from the tail to the head holds a whole OKAY record of the model."""
        ring = self.bench.model.trace
        for slot, burst in ring.published_slots():
            self.checked_slots += 1
            if not self.bench.check(burst is not None and burst.published,
                                    f"slot {slot} behind the head holds no OKAY record"):
                continue
            self.bench.check(self.slot_words(slot) == burst.words,
                             f"slot {slot} in memory differs from its OKAY burst")

    async def consume(self, every=600, stop=None):
        """The host reads the head, checks the records up to it and releases them."""
        bench = self.bench
        while stop is None or not stop():
            await ClockCycles(bench.clock, every)
            head = await bench.read("TRACE_HEAD")
            if head is None:
                continue
            ring = bench.model.trace
            ring_head = ring.head
            if head != ring_head:
                continue
            self.check_published()
            await bench.write("TRACE_TAIL", head, expect=0)

    async def finish_consuming(self, frames, every):
        """finish() with the host releasing records every so many cycles until it returns."""
        done = []
        consumer = cocotb.start_soon(self.consume(every=every, stop=lambda: done))
        finished = await self.finish(frames)
        done.append(True)
        await consumer
        return finished

    async def settle(self):
        bench = self.bench
        await bench.drain()
        await self.memory.wait_idle()
        await ClockCycles(bench.clock, 16)
        head, overflow, drop = bench.model.trace_settle()
        for message in bench.model.trace.errors:
            bench.error(message)
        await bench.read_exact("TRACE_HEAD")
        await bench.read_exact("CNT_TRACE_OVF")
        await bench.read_exact("CNT_TRACE_DROP")
        await bench.read("IRQ_STATUS")
        self.check_published()
        (written, written_open), (dropped, dropped_open) = bench.model.trace.outcomes()
        self.log.info(f"trace: {bench.model.trace_produced} records, head {head}, overflow "
                      f"{overflow}, dropped {drop}, {self.memory.bursts_seen} bursts, at most "
                      f"{self.memory.max_outstanding} outstanding, {self.checked_slots} slots "
                      f"checked in memory, by the issue rules {len(written)} written and "
                      f"{len(dropped)} left out as required, {len(written_open)} written and "
                      f"{len(dropped_open)} left out where timing decides")
        return head, overflow, drop

    def check_decided(self):
        """Every record's outcome follows from the issue rules, so the drops are exact."""
        (_, written_open), (dropped, dropped_open) = self.bench.model.trace.outcomes()
        open_records = sorted(written_open + dropped_open)
        assert not open_records, f"records {open_records[:8]} are left to timing by the issue " \
            f"rules, so the stimulus does not fix the drops"
        return dropped


@pyuvm.test()
class test_trace_records(TraceTest):
    """Use case 5: every record matches the model, with the host releasing slots."""

    seed = 41
    seeded = True
    gaps = 0.1
    backpressure = 0.1

    async def run(self):
        bench = self.bench
        await self.setup_scan()
        await self.setup_trace(slots=16)
        phantom = self.phantom(48, stimulus_seed(41), 10.0, 8.0)
        await self.start_scan()
        self.send(phantom.beats(self.lanes, single=0.1))
        await self.finish_consuming(45, every=300)
        _, overflow, drop = await self.settle()
        required = self.check_decided()
        assert drop == 0, f"{drop} records dropped without an error response"
        assert self.checked_slots >= 30, f"only {self.checked_slots} slots checked"
        assert overflow == len(required) == 0, \
            f"{overflow} overflows, {len(required)} required by the releases of the host"


@pyuvm.test()
class test_trace_overflow(TraceTest):
    """A ring that the host never releases: slots - 1 records, the rest counted, none torn."""

    seed = 42
    seeded = True
    ready = 0.5

    async def run(self):
        bench = self.bench
        slots = 4
        await self.setup_scan()
        await self.setup_trace(slots=slots, tail=0)
        phantom = self.phantom(20, stimulus_seed(42), 8.0, 8.0)
        await bench.write("IRQ_STATUS", 0xFF, expect=0)
        await self.start_scan()
        self.send(phantom.beats(self.lanes))
        frames = await self.finish(19)
        head, overflow, drop = await self.settle()
        required = self.check_decided()
        assert required == list(range(slots - 1, len(frames))), \
            f"records {required} required to overflow"
        assert head == slots - 1, f"head {head}, expected {slots - 1}"
        assert overflow == len(frames) - (slots - 1), f"{overflow} overflows"
        status = await bench.read("IRQ_STATUS")
        assert status >> config.IRQ_TRACE_OVERFLOW & 1, "TRACE_OVERFLOW not set"


@pyuvm.test()
class test_trace_error_rewind(TraceTest):
    """DR-4: SLVERR and DECERR on chosen bursts with responses held back and the ring nearly
    full. Only whole OKAY records may stand behind the head."""

    seed = 43
    seeded = True
    delay = (150, 450)
    errors = {2: SLVERR, 7: DECERR, 8: SLVERR}

    async def run(self):
        bench = self.bench
        await self.setup_scan()
        await self.setup_trace(slots=8, tail=0)
        phantom = self.phantom(40, stimulus_seed(43), 8.0, 8.0)
        await self.start_scan()
        self.send(phantom.beats(self.lanes))
        await self.finish_consuming(39, every=1500)
        _, _, drop = await self.settle()
        ring = bench.model.trace
        assert ring.error_seen, "no error response reached the ring"
        assert drop >= 3, f"{drop} records dropped, at least the three failed ones expected"
        assert self.memory.max_outstanding >= 2, "responses never overlapped"
        status = await bench.read("IRQ_STATUS")
        assert status >> config.IRQ_TRACE_ERROR & 1, "TRACE_ERROR not set"


@pyuvm.test()
class test_trace_reset_midburst(TraceTest):
    """Reset while bursts are outstanding and responses held, then an access in the first
    cycle after reset and a new ring whose records must all match."""

    seed = 44
    seeded = True
    delay = (200, 400)

    async def run(self):
        bench = self.bench
        await self.setup_scan()
        await self.setup_trace(slots=8)
        phantom = self.phantom(16, stimulus_seed(44), 8.0, 8.0)
        await self.start_scan()
        self.send(phantom.beats(self.lanes))
        start = bench.cycle
        while self.memory.idle() and bench.cycle - start < 100_000:
            await RisingEdge(bench.clock)
        while not self.memory.writing and not self.memory.waiting \
                and bench.cycle - start < 100_000:
            await RisingEdge(bench.clock)
        outstanding = len(self.memory.waiting) + len(self.memory.writing)
        assert outstanding, "no burst in progress to reset"
        await bench.reset(3)

        # first cycle after reset: configure the ring again
        await self.setup_trace(slots=5)
        await bench.load_ring_table(self.table)
        self.memory.delay = (0, 10)
        await self.setup_scan()
        await self.start_scan()
        self.send(self.phantom(10, stimulus_seed(45), 8.0, 8.0).beats(self.lanes))
        await self.finish(9)
        head, _, drop = await self.settle()
        assert drop == 0 and head == 4, f"after reset head {head}, {drop} dropped"
        self.log.info(f"reset with {outstanding} bursts in progress")


@pyuvm.test()
class test_trace_stalled_master(TraceTest):
    """DR-5: the host holds every write response for 14 frames at full stream rate, longer
    than the four outstanding bursts and eight held records can cover. The first twelve
    records are written, every record formed after them and before the held responses
    return is dropped, and every later one is written. Input ready may drop only for markers,
    and markers keep their latency."""

    seed = 46
    seeded = True
    ready = 1.0
    max_cycles = 900_000

    async def run(self):
        bench = self.bench
        bench.scoreboard.latency_limit = LATENCY_LIMIT
        self.memory.hold = True
        await self.setup_scan(frame_len=8, sections=4)
        await self.setup_trace(slots=32)
        phantom = self.phantom(8 * 16, stimulus_seed(46), 540.0 * self.lanes / self.zones, 40.0)
        await bench.write("IRQ_STATUS", 0xFF, expect=0)
        await self.start_scan()
        bench.count_stalls_strictly()
        stalls_before = bench.ready_stalls
        self.send(phantom.beats(self.lanes))

        released = []

        async def release_later():
            while len(bench.scoreboard.markers_out) < 14:
                await ClockCycles(bench.clock, 64)
            released.append(bench.cycle)
            self.memory.release()
        cocotb.start_soon(release_later())
        frames = await self.finish(15)
        head, overflow, drop = await self.settle()
        markers = len(bench.scoreboard.markers_out)
        stalls = bench.ready_stalls - stalls_before
        self.log.info(f"stalled master: {stalls} input-ready drops with output ready, "
                      f"{markers} markers, {overflow} records lost to overflow, max marker "
                      f"latency {bench.scoreboard.max_latency}")
        assert stalls <= markers, f"{stalls} input-ready drops for {markers} markers"
        assert len(frames) == markers

        # four bursts outstanding and eight records held while no response returns
        ring = bench.model.trace
        records = ring.records
        assert len(records) == len(frames), f"{len(records)} records for {len(frames)} frames"
        kept = OUTSTANDING_MAX + WAITING_MAX
        release = released[0]
        freed = records[OUTSTANDING_MAX].burst
        assert freed is not None and freed.last_beat is not None, \
            f"record {OUTSTANDING_MAX} was never written"
        expected = []
        for index, record in enumerate(records):
            first, last = record.formed
            if index < kept or first > freed.last_beat:
                expected.append("written")
            elif last < release:
                expected.append("dropped")
            else:
                raise AssertionError(f"record {index} formed in cycles {first} to {last}, "
                                     f"between the release in cycle {release} and the last "
                                     f"beat of record {OUTSTANDING_MAX} in cycle "
                                     f"{freed.last_beat}")
        seen = ["written" if record.burst is not None else "dropped" for record in records]
        lost = [index for index, outcome in enumerate(expected) if outcome == "dropped"]
        self.log.info(f"stalled master: responses released in cycle {release}, records {lost} "
                      f"dropped as required, head {head}")
        assert lost and lost == list(range(kept, lost[-1] + 1)) and lost[-1] + 1 < len(records), \
            f"records {lost} dropped by the rule: the stimulus must drop a run after record " \
            f"{kept - 1} and write records after it"
        assert seen == expected, f"records written or dropped {seen}, expected {expected}"
        assert self.check_decided() == lost
        assert overflow == len(lost) and drop == 0, f"{overflow} overflows, {drop} dropped"
        assert head == (len(records) - len(lost)) % 32, f"head {head}"
        status = await bench.read("IRQ_STATUS")
        assert status >> config.IRQ_TRACE_OVERFLOW & 1, "TRACE_OVERFLOW not set"


class FramesInProcess:
    """Frames in process as the ports show them: from the cycle in which the closing tag is
    accepted on s_axis up to and including the cycle after the one in which the marker is
    accepted on m_axis."""

    def __init__(self, bench):
        pairs = sorted((marker.close_cycle, left) for marker, left in bench.scoreboard.markers_out)
        self.closes = [close for close, _ in pairs]
        self.ends = sorted(left + 1 for _, left in pairs)

    def at(self, cycle):
        return bisect_right(self.closes, cycle) - bisect_left(self.ends, cycle)

    def before(self, cycle):
        """In process in cycle, apart from the frames that a beat accepted in it closes."""
        return bisect_left(self.closes, cycle) - bisect_left(self.ends, cycle)


class LimitCheck:
    """The input hold over the beats accepted from cycle first on, counted at the ports. A
    closing beat is at the limit when it is taken with FRAME_LIMIT frames in process besides
    its own closes, and a hold is such a beat with the beat behind it waiting over the limit
    while m_axis.tready is high. Behind a beat that closes two frames the input drains: no
    beat may be taken while a frame is in process, and a drain hold is such a beat with the
    beat behind it waiting with one frame in process while m_axis.tready is high."""

    def __init__(self, bench, first=0):
        process = FramesInProcess(bench)
        self.lanes = bench.variant.lanes
        accepted = [cycle for cycle, *_ in bench.s_accepted if cycle >= first]
        self.beats = len(accepted)
        self.over = [(cycle, process.before(cycle)) for cycle in accepted
                     if process.before(cycle) > FRAME_LIMIT]
        every_close = Counter(process.closes)
        closed = Counter({close: count for close, count in every_close.items() if close >= first})
        closes = sorted(closed)
        self.frames = sum(closed.values())
        self.closing_beats = len(closes)
        self.peak = max((process.at(close) for close in closes), default=0)
        at_limit = [close for close in closes if process.before(close) == FRAME_LIMIT]
        self.limit_beats = len(at_limit)
        self.limit_frames = sum(closed[close] for close in at_limit)
        self.full_frames = sum(closed[close] for close in closes
                               if process.at(close) == 1 + self.lanes)
        self.waits = [cycle for cycle in bench.closing_wait_log
                      if cycle >= first and process.at(cycle) > FRAME_LIMIT]
        held = {bisect_right(closes, cycle) - 1 for cycle in self.waits
                if bench.flags_at(cycle) & FLAG_M_READY}
        self.holds = len(held)
        bench.coverage.frame_limit_holds += self.holds

        # the drain behind every beat that closed two frames
        closing = sorted(every_close)
        doubles = {close for close, count in every_close.items() if count > 1}

        def behind_double(cycle):
            index = bisect_left(closing, cycle) - 1
            return index >= 0 and closing[index] in doubles

        self.double_beats = sum(1 for close in doubles if close >= first)
        self.drain_over = [(cycle, process.before(cycle)) for cycle in accepted
                           if behind_double(cycle) and process.before(cycle) > 0]
        self.drain_waits = [cycle for cycle in bench.closing_wait_log
                            if cycle >= first and behind_double(cycle)
                            and 0 < process.at(cycle) <= FRAME_LIMIT]
        drained = [bisect_left(closing, cycle) - 1 for cycle in self.drain_waits]
        self.drained_beats = len(set(drained))
        self.drain_holds = len({beat for beat, cycle in zip(drained, self.drain_waits)
                                if bench.flags_at(cycle) & FLAG_M_READY})
        bench.coverage.drain_holds += self.drain_holds

    def check(self, bench, label):
        bench.check(self.beats > 0, f"{label}: no beat accepted")
        bench.check(not self.over, f"{label}: {len(self.over)} beats accepted with more than "
                                   f"{FRAME_LIMIT} frame in process besides their own closes, "
                                   f"(cycle, frames) {self.over[:6]}")
        bench.check(not self.drain_over,
                    f"{label}: {len(self.drain_over)} beats accepted with frames in process "
                    f"behind a beat that closed two frames, (cycle, frames) "
                    f"{self.drain_over[:6]}")
        bench.check(self.peak <= 1 + self.lanes,
                    f"{label}: {self.peak} frames in process, limit {1 + self.lanes}")

    def describe(self):
        return (f"{self.frames} frames in {self.closing_beats} closing beats, "
                f"{self.limit_frames} frames closed at the limit by {self.limit_beats} beats, "
                f"{self.full_frames} closed with {1 + self.lanes} in process, at most "
                f"{self.peak} in process, {len(self.waits)} cycles held over the limit, "
                f"{self.holds} holds with m_axis.tready high, {self.double_beats} beats "
                f"closed two frames, {len(self.drain_waits)} cycles held at the drain behind "
                f"{self.drained_beats} of them, {self.drain_holds} drain holds with "
                f"m_axis.tready high")


def hold_model():
    lags = (1, 2, 5, 9, 14, 20, 27, 32)
    return ModelGroup(order=8, block_len=8, sigma0=0x100, taps=tuple(Tap(lag) for lag in lags))


@pyuvm.test()
class test_frames_in_flight_hold(TraceTest):
    """One-tag frames much shorter than the frame path at order 8 and H = 8, with random output
    backpressure, so that the input is held at the frame limit behind almost every frame. No
    beat may be taken with more than one frame in process besides its own closes, and the
    stream, the markers and the records must be whole."""

    seed = 47
    seeded = True
    backpressure = 0.3
    frame_path_factory = FramePath
    frame_count = 64

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        await self.setup_scan(frame_len=1, model=False, sections=4,
                              gate=gate_ctrl(8, reject=1, delay=7) | PRED_EN)
        await bench.write_many(hold_model().registers())
        await bench.commit(1 << config.COMMIT_MODEL)
        await self.setup_trace(slots=32)
        rate = 4.0 * self.lanes / self.zones
        phantom = self.phantom(self.frame_count, stimulus_seed(47), rate, 12.0)
        await self.start_scan()
        start = bench.cycle
        self.send(phantom.beats(self.lanes, single=0.1))
        frames = await self.finish_consuming(self.frame_count, every=400)
        _, overflow, drop = await self.settle()
        stall = await bench.read("CNT_STALL")

        limit = LimitCheck(bench, start)
        limit.check(bench, "frame limit")
        self.log.info(f"frame limit: {limit.describe()}, CNT_STALL {stall}")

        # every frame closes a few beats after the one before, long before the earlier
        # frame's marker can have been formed
        bench.check(limit.limit_frames >= self.frame_count // 2,
                    f"only {limit.limit_frames} of {len(frames)} frames closed at the limit")
        bench.check(limit.holds >= self.frame_count // 4,
                    f"the input was held at the limit with m_axis.tready high behind only "
                    f"{limit.holds} closing beats")
        bench.check(stall >= len(limit.waits),
                    f"CNT_STALL {stall}, below the {len(limit.waits)} cycles in which a beat "
                    f"waited with more than {FRAME_LIMIT} frame in process")

        # nothing lost or repeated
        bench.check(len(bench.scoreboard.markers_out) == len(frames) == limit.frames,
                    f"{len(bench.scoreboard.markers_out)} markers, {len(frames)} frames, "
                    f"{limit.frames} closes")
        bench.check(overflow == 0 and drop == 0,
                    f"{overflow} records overflowed and {drop} dropped with the ring released")
        bench.check(self.checked_slots == bench.model.trace_produced == len(frames),
                    f"{self.checked_slots} of {bench.model.trace_produced} records checked in "
                    f"memory for {len(frames)} frames")


class ShortFrameTest(TraceTest):
    """One-tag frames at order 8 with eight taps at lags up to 32, H = 8, every zone and four
    sections, with a ring large enough for every record."""

    seeded = True
    ready = 1.0
    delay = (0, 6)
    frame_path_factory = FramePath
    max_cycles = 600_000

    async def order8_setup(self, block_len=4, group=None, min_count=2):
        bench = self.bench
        await self.load_transaxial()
        if group is None:
            lags = (1, 2, 5, 9, 14, 20, 27, 32)
            group = prediction_model(order=8, block_len=block_len, lags=lags)
        await bench.write_many(group.registers())
        await bench.commit(1 << config.COMMIT_MODEL)
        words = coefficients.quantize(coefficients.design("butter_low", 4))
        regs = self.regs(FRAME_LEN=1, SECTIONS=4, BASELINE=4, MIN_COUNT=min_count,
                         GATE_CTRL=gating_ctrl(8, mode=MODE_FIXED, delay=7),
                         RATE_CTRL=(2 << 16) | 20)
        for i, edge in enumerate((0x40, 0x80, 0xC0)):
            regs[f"RATE_EDGE{i}"] = edge
        await self.program(regs, commit=False)
        for rate_bin in range(4):
            await self.coefficients(rate_bin, words)
        await self.commit()
        await self.setup_trace(slots=1024)

    def phantom_scan(self, count, seed):
        """A phantom scan of count one-tag frames."""
        return self.phantom(count, stimulus_seed(seed), 4.0 * self.lanes / self.zones, 12.0)

    def paired_tags(self, words):
        """Every tag of the scan followed by a second one in the same beat (lane 1 in the
        total-body variant, so the frame between them opens and closes in one beat and takes
        no bank), events two to a beat between them. Tags are renumbered to stay consecutive."""
        beats = []
        events = []
        tag = 0
        for word in words:
            if word >> 62 != 1:
                events.append(word)
                continue
            beats += pack_beats(events, self.lanes)
            events = []
            beats += self.tag_pair(time_tag_word(tag), time_tag_word(tag + 1))
            tag += 2
        return beats + pack_beats(events, self.lanes)

    def check_closes(self, markers, frames, limit, overflow, drop):
        """A marker and a record checked in memory for every frame closed, and no record
        lost."""
        bench = self.bench
        bench.check(markers == frames == limit.frames,
                    f"{markers} markers, {frames} frames, {limit.frames} closes")
        bench.check(overflow == 0 and drop == 0, f"{overflow} records lost, {drop} dropped")
        bench.check(self.checked_slots == frames,
                    f"{self.checked_slots} records checked in memory for {frames} frames")

    def tag_pair(self, first, second):
        """Two tag words in one beat, or in two consecutive one-tag beats in the clinical
        variant."""
        if self.lanes == 2:
            return [(first | (second << 64), 0xFFFF)]
        return [(first, 0xFF), (second, 0xFF)]


@pyuvm.test()
class test_frames_in_flight_paired_tags(ShortFrameTest):
    """Input hold with every tag doubled (in one beat in the total-body variant, so that the
    inner frame takes no bank): one-tag frames at order 8 with H = 8, every zone, and random
    output backpressure, so frames close far faster than the frame path takes them. Every
    beat must be taken with at most one frame in process besides its own closes, and in the
    total-body variant with none behind a beat that closed two frames. The clinical closing
    beats must take the count to 1 + LANES, the total-body ones must drain the input, and every
    marker and record is checked."""

    seed = 47
    backpressure = 0.3
    tags = 40

    async def run(self):
        bench = self.bench
        start, frames, overflow, drop = await self.paired_scan()
        stall = await bench.read("CNT_STALL")
        limit = LimitCheck(bench, start)
        limit.check(bench, "paired tags")
        self.log.info(f"paired tags: {limit.describe()}, CNT_STALL {stall}, max marker latency "
                      f"{bench.scoreboard.max_latency}")

        # each pair closes a few beats after the last, long before a marker can leave
        if self.lanes == 1:
            bench.check(limit.full_frames >= self.tags,
                        f"only {limit.full_frames} of {len(frames)} frames closed with "
                        f"{1 + self.lanes} in process")
        else:
            bench.check(limit.drained_beats >= self.tags - 2,
                        f"the input was held at the drain behind only {limit.drained_beats} "
                        f"of {limit.double_beats} beats that closed two frames")
        waits = len(limit.waits) + len(limit.drain_waits)
        bench.check(stall >= waits and stall > 0,
                    f"CNT_STALL {stall}, {len(limit.waits)} cycles waited over the limit and "
                    f"{len(limit.drain_waits)} at the drain")
        self.check_closes(len(bench.scoreboard.markers_out), len(frames), limit, overflow, drop)

    async def paired_scan(self):
        """Order 8 with eight taps, H = 8, every zone and one-tag frames from a phantom whose
        tags are doubled. Returns the first cycle of the scan, the frames, and the records
        lost to overflow and dropped."""
        bench = self.bench
        bench.track_beats = True
        await self.order8_setup()
        phantom = self.phantom(self.tags, stimulus_seed(47), 24.0 * self.lanes / self.zones,
                               12.0)
        await self.start_scan()
        start = bench.cycle
        self.send(self.paired_tags(phantom.words))
        frames = await self.finish(2 * self.tags - 2)
        _, overflow, drop = await self.settle()
        self.log.info(f"{len(frames)} frames in {bench.cycle - start} cycles")
        return start, frames, overflow, drop


@pyuvm.test()
class test_latency_short_frames(test_frames_in_flight_paired_tags):
    """Marker latency with one-tag frames, every tag doubled, at order 8 with H = 8 and every
    zone, and m_axis.tready always high. Frames close far faster than the frame path takes
    them, and every marker must still leave within 4,096 cycles of its closing tag."""

    backpressure = 0.0

    async def run(self):
        bench = self.bench
        start, frames, overflow, drop = await self.paired_scan()
        markers = bench.scoreboard.markers_out
        latencies = [(cycle - marker.close_cycle, marker.closed) for marker, cycle in markers]
        late = [pair for pair in latencies if pair[0] > LATENCY_LIMIT]
        worst = max(latencies, default=(0, None))
        limit = LimitCheck(bench, start)
        limit.check(bench, "short frames")
        self.log.info(f"{len(markers)} markers, largest latency {worst[0]} cycles (frame "
                      f"{worst[1]}), {len(late)} over {LATENCY_LIMIT}, {limit.describe()}")
        self.log_queues(markers)
        assert len(markers) == len(frames), f"{len(markers)} markers for {len(frames)} frames"
        assert overflow == 0 and drop == 0, f"{overflow} records lost, {drop} dropped"
        assert not late, f"{len(late)} markers later than {LATENCY_LIMIT} cycles, (latency, " \
            f"frame) {late[:6]}, largest {worst[0]}"

    def log_queues(self, markers):
        """Each late marker with the frames in process at its closing beat. A frame is in
        process from its closing beat up to the cycle after its marker left."""
        for marker, cycle in markers:
            close = marker.close_cycle
            if cycle - close <= LATENCY_LIMIT:
                continue
            queue = [f"frame {other.closed} closed {other.close_cycle - close:+d}, "
                     f"left {left - close:+d}"
                     for other, left in markers
                     if other is not marker and other.close_cycle <= close <= left + 1]
            self.log.info(f"frame {marker.closed} closed at cycle {close}, left after "
                          f"{cycle - close} cycles, in process at its close: "
                          f"{'; '.join(queue) or 'none'}")


@pyuvm.test()
class test_paired_tags_ready_high(test_frames_in_flight_paired_tags):
    """DR-16: the scan of test_latency_short_frames, every tag doubled and m_axis.tready always
    high, with the checks of test_frames_in_flight_paired_tags. Every marker and record must
    equal the model, every beat must keep the frame limit, and the scan must finish before the
    watchdog with no port stuck. The marker latency is only printed here, because
    test_latency_short_frames checks it."""

    backpressure = 0.0

    async def run(self):
        await super().run()
        bench = self.bench
        closed = [marker.closed for marker, _ in bench.scoreboard.markers_out]
        bench.check(closed == list(range(len(closed))),
                    f"markers out of frame order, frames {closed[:12]}")
        self.log.info(f"ready high: {len(closed)} markers in frame order, largest latency "
                      f"{bench.scoreboard.max_latency} cycles (not checked), {bench.cycle} "
                      f"cycles, watchdog at {self.max_cycles}")


def lane_pair(words):
    """(tdata, tkeep) of one beat from its lane words, None for an empty lane."""
    data = keep = 0
    for lane, word in enumerate(words):
        if word is not None:
            data |= word << (64 * lane)
            keep |= 0xFF << (8 * lane)
    return data, keep


@pyuvm.test()
class test_double_closes_back_to_back(TraceTest):
    """DR-2: one-tag frames in runs of two to four consecutive beats that each close two
    frames, and in runs whose double-close beats are kept apart by one event beat, with events
    beside the tags in the beats at either end of a run. The clinical variant sends each pair
    of tags as two one-tag beats. Output backpressure, a slow host memory, and a ring of 32
    slots that the host releases. Every marker and record must equal the model, and every
    record must carry exactly the events that the stimulus puts in its frame, so a frame that
    opens and closes inside one beat has zero sums."""

    seed = 52
    seeded = True
    backpressure = 0.3
    ready = 0.6
    delay = (20, 150)
    groups = 24
    gate_delay = 2
    slots = 32

    def scan_beats(self):
        """Two-lane beats of the scan as lane words (None for an empty lane), each group made
        of event beats, an optional beat with an event ahead of a closing tag, a run of
        double-close beats and an optional beat with an event behind a closing tag."""
        rng = self.rng
        rings = self.sizes.rings
        tags = itertools.count()

        def tag():
            return time_tag_word(next(tags))

        def event():
            return event_word(int(rng.integers(0, rings)), int(rng.integers(0, 1024)),
                              int(rng.integers(0, rings)), int(rng.integers(0, 1024)),
                              gate=int(rng.integers(0, 16)), reserved=int(rng.integers(0, 512)))

        beats = [[tag(), event()]]
        for group in range(self.groups):
            for _ in range(int(rng.integers(1, 4))):
                beats.append([event(), event()])
            if rng.random() < 0.5:
                beats.append([event(), tag()])
            apart = group % 3 == 2
            for index in range(int(rng.integers(2, 5))):
                if apart and index:
                    beats.append([event(), event()])
                beats.append([tag(), tag()])
            if rng.random() < 0.5:
                beats.append([tag(), event()])
        beats += [[event(), event()], [tag(), None]]
        return beats

    @staticmethod
    def frames_of(beats):
        """Events of every frame in word order, and the frames that open and close inside
        one beat."""
        frames, current, inner = [], None, set()
        for beat in beats:
            opened_here = False
            for word in beat:
                if word is None:
                    continue
                if word >> 62 == 1:
                    if current is not None:
                        if opened_here:
                            inner.add(len(frames))
                        frames.append(current)
                    current, opened_here = [], True
                elif current is not None:
                    current.append(word)
        return frames, inner

    def zone_sums(self, events):
        """Per-zone net count and sum of pos_z of prompts with a TOF bin of 0."""
        count = [0] * self.zones
        position_sum = [0] * self.zones
        for word in events:
            position = self.table[(word >> 52) & 0x3FF] + self.table[(word >> 32) & 0x3FF]
            zone = next(z for z, (lo, hi) in enumerate(self.bounds) if lo <= position <= hi)
            count[zone] += 1
            position_sum[zone] += position
        return count, position_sum

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        await self.setup_scan(min_count=0, gate=gate_ctrl(4, reject=1, delay=self.gate_delay))
        await self.setup_trace(slots=self.slots)
        beats = self.scan_beats()
        frames, inner = self.frames_of(beats)
        doubles = [index for index, beat in enumerate(beats)
                   if None not in beat and all(word >> 62 == 1 for word in beat)]
        back_to_back = sum(1 for index in doubles if index - 1 in doubles)
        if self.lanes == 2:
            pairs = [lane_pair(beat) for beat in beats]
        else:
            pairs = [lane_pair([word]) for beat in beats for word in beat if word is not None]

        await self.start_scan()
        start = bench.cycle
        self.send(pairs)
        await self.finish_consuming(len(frames), every=250)
        _, overflow, drop = await self.settle()
        limit = LimitCheck(bench, start)
        limit.check(bench, "double closes")
        self.log.info(f"double closes: {len(frames)} frames, {len(doubles)} tag pairs "
                      f"({back_to_back} right behind another), {len(inner)} frames without "
                      f"events between the tags of a pair, {self.memory.max_outstanding} bursts "
                      f"outstanding at most, max marker latency {bench.scoreboard.max_latency}, "
                      f"{limit.describe()}")
        bench.check(overflow == 0 and drop == 0, f"{overflow} records lost, {drop} dropped")
        bench.check(self.checked_slots == len(frames),
                    f"{self.checked_slots} records checked in memory for {len(frames)} frames")
        if self.lanes == 2:
            bench.check(bench.coverage.two_closes == len(doubles),
                        f"{bench.coverage.two_closes} beats closed two frames, "
                        f"{len(doubles)} sent")
            bench.check(limit.drained_beats >= len(doubles) - 1,
                        f"the input was held at the drain behind only {limit.drained_beats} of "
                        f"{len(doubles)} beats that closed two frames")

        # markers in frame order with the stamp rule and the low-count flag of the stimulus
        markers = bench.scoreboard.markers_out
        bench.check(len(markers) == len(frames), f"{len(markers)} markers for {len(frames)} "
                                                 f"frames")
        for frame, (marker, _) in enumerate(markers):
            stamp = decode_marker(marker.word)["frame"]
            low = marker.result["reject"] & 1
            bench.check(marker.closed == frame and stamp == (frame - self.gate_delay) & 0xFFFF,
                        f"marker {frame} closes frame {marker.closed}, stamped {stamp}")
            if frame < len(frames):
                bench.check(low == (not frames[frame]),
                            f"frame {frame} with {len(frames[frame])} events, low count {low}")

        # every record against the events of its own frame
        records = {burst.frame: burst.words for burst in bench.model.trace.bursts
                   if burst.published}
        per_zone = 6 if self.zones == 16 else 3
        for frame, events in enumerate(frames):
            words = records.get(frame)
            if not bench.check(words is not None, f"no published record of frame {frame}"):
                continue
            count, position_sum = self.zone_sums(events)
            header = words[0]
            below = [bool(words[3] >> (32 + z) & 1) for z in range(self.zones)]
            seen = [(words[4 + per_zone * z], words[5 + per_zone * z]) for z in range(self.zones)]
            want = [(count[z] & MASK48, position_sum[z] & MASK48) for z in range(self.zones)]
            bench.check(header & 0xFFFF == frame
                        and header >> 16 & 0xFFFF == (frame - self.gate_delay) & 0xFFFF
                        and words[1] & MASK48 == frame + 1,
                        f"record of frame {frame}: header {header:#x}, time "
                        f"{words[1] & MASK48}")
            bench.check(seen == want, f"record of frame {frame}: (sum_w, sum_z) {seen}, events "
                                      f"of the frame give {want}")
            bench.check(below == [c < 1 for c in count],
                        f"record of frame {frame}: below-threshold flags {below}, counts {count}")
            # the polarity bits of the last zone word stay, and the ring model checks them
            if not events:
                bare = [word & ~POLARITY_BITS if index % per_zone == per_zone - 1 else word
                        for index, word in enumerate(words[4:])]
                bench.check(not any(bare),
                            f"record of frame {frame} without events has zone words "
                            f"{[hex(w) for w in bare if w][:6]}")


def block_end_frames(bench, frame):
    """Contexts whose model journal has a block end at frame."""
    label = f"frame {frame}"
    return [context.index for context in bench.model.breathing.contexts
            if any(entry == label and event.startswith("block end")
                   for entry, event in context.journal)]


@pyuvm.test()
class test_two_closes_after_block_end(ShortFrameTest):
    """DR-18 and DR-19: a beat that closes two frames right behind a frame that ends a block in
    every context, at order 8 with H = 8, eight taps with lags up to 32 and every zone, with
    m_axis.tready high. The clinical run sends the two closing tags in consecutive beats. Both
    markers must leave within 4,096 cycles of their closing beat, and every inline gate and
    record must equal the model."""

    seed = 48
    rounds = 3
    block = 4

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        await self.order8_setup(block_len=self.block)

        # every zone valid from frame 0, so every context ends a block at frames 3, 7, 11
        frames = []
        for frame in range(4 * self.rounds + 3):
            quiet = frame % 4 in (0, 1) and frame > 0
            counts = self.rng.integers(4, 9, self.zones)
            frames.append([] if quiet else self.zone_events(counts, [0] * self.zones))
        words = scripted_words(self.table, frames, self.rng, frame_len=1)
        tags = [index for index, word in enumerate(words) if word >> 62 == 1]

        await self.start_scan()
        bench.scoreboard.latency_limit = LATENCY_LIMIT
        cases = []
        self.send(pack_beats(words[:tags[3] + 1], self.lanes))
        await bench.drain()
        for round_index in range(self.rounds):
            end = 4 * round_index + 3
            closing = words[tags[end] + 1:tags[end + 1] + 1]
            self.send(pack_beats(closing, self.lanes))
            pair = (words[tags[end + 1] + 1], words[tags[end + 2] + 1])
            if self.lanes == 2:
                self.send([(pair[0] | (pair[1] << 64), 0xFFFF)])
            else:
                self.send([(pair[0], 0xFF), (pair[1], 0xFF)])
            await bench.drain()
            cases.append(end)
            after = words[tags[end + 3] + 1:tags[end + 4] + 1]
            self.send(pack_beats(after, self.lanes))
            await bench.drain()
        frames_closed = await self.finish(len(frames))
        _, overflow, drop = await self.settle()

        # the block ends and the two closes behind them
        left = {marker.closed: (marker.close_cycle, cycle)
                for marker, cycle in bench.scoreboard.markers_out}
        report = []
        for end in cases:
            ended = block_end_frames(bench, end)
            bench.check(len(ended) == self.zones,
                        f"frame {end} ends a block in contexts {ended} only")
            block_close, block_left = left[end]
            report.append((end, block_left - block_close))
            for frame in (end + 1, end + 2):
                close, out = left[frame]
                report.append((frame, out - close))
                bench.check(out - close <= LATENCY_LIMIT,
                            f"marker of frame {frame} left {out - close} cycles after its "
                            f"closing beat, behind the block end of frame {end}")
            first_close = left[end + 1][0]
            bench.check(first_close <= block_left,
                        f"frame {end + 1} closed in cycle {first_close}, after the marker of "
                        f"block end frame {end} left in cycle {block_left}")
        self.log.info(f"two closes behind a block end of every context: (frame, latency) "
                      f"{report}, largest latency {bench.scoreboard.max_latency}")
        bench.check(overflow == 0 and drop == 0, f"{overflow} records lost, {drop} dropped")
        bench.check(self.checked_slots == len(frames_closed),
                    f"{self.checked_slots} records checked for {len(frames_closed)} frames")


class LimitWaitTest(ShortFrameTest):
    """Short frames that hold the input at the frame limit, and a change that arrives while a
    beat waits there."""

    backpressure = 0.2
    frames_before = 8
    hold = "the frame limit"

    def scan_beats(self, count, seed):
        """The beats of a phantom scan of count one-tag frames."""
        return self.phantom_scan(count, seed).beats(self.lanes)

    def closes(self, count):
        """Frames closed by a scan of count tags."""
        return count

    def frames_allowed(self):
        """Frames in process that still let the waiting beat be taken."""
        return FRAME_LIMIT

    def waiting(self, cycle):
        """A beat waits behind a closing beat in cycle, with more than FRAME_LIMIT frames in
        process."""
        bench = self.bench
        log = bench.closing_wait_log
        index = bisect_left(log, cycle)
        held = index < len(log) and log[index] == cycle
        return held and bench.model.frames_in_process(cycle) > FRAME_LIMIT

    def released(self, effect):
        """The first cycle from effect on in which the waiting beat may be taken."""
        free = effect
        while self.bench.model.frames_in_process(free) > self.frames_allowed():
            free += 1
        return free

    async def wait_at_limit(self, limit=200_000):
        bench = self.bench
        await bench.until(lambda: len(bench.model.closed_frames) >= self.frames_before
                          and self.waiting(bench.cycle), limit,
                          lambda: f"the input never waited at {self.hold}")
        return bench.cycle

    async def write_in_wait(self, register, value):
        """The write as soon as a beat waits at the hold. It must take effect in the wait."""
        bench = self.bench
        wait = await self.wait_at_limit()
        await bench.write(register, value, expect=OKAY)
        effect = bench.write_log[-1][0]
        bench.check(self.waiting(effect),
                    f"{register} took effect in cycle {effect}, after the beat that waited at "
                    f"{self.hold} from cycle {wait} was taken")
        return wait, effect

    async def send_scan(self, count, seed):
        """A new scan of count tags. Returns its first cycle."""
        bench = self.bench
        bench.track_beats = True
        await self.order8_setup()
        await self.start_scan()
        start = bench.cycle
        self.send(self.scan_beats(count, seed))
        return start

    def check_hold(self, first, count, label):
        """The hold over a scan of count tags from cycle first on."""
        bench = self.bench
        limit = LimitCheck(bench, first)
        limit.check(bench, label)
        self.log.info(f"{label}: {limit.describe()}")
        self.check_held(limit, count, label)

    def check_held(self, limit, frame_count, label):
        """At the limit again for at least half of the frames."""
        self.bench.check(limit.limit_frames >= frame_count // 2,
                         f"{label}: only {limit.limit_frames} frames closed at the limit")

    def check_records(self, overflow, drop):
        bench = self.bench
        bench.check(overflow == 0 and drop == 0, f"{overflow} records lost, {drop} dropped")
        bench.check(self.checked_slots == bench.model.trace_produced,
                    f"{self.checked_slots} of {bench.model.trace_produced} records checked in "
                    f"memory")

    async def disable_in_wait(self, first, second, before=None):
        """A disable while a beat waits at the hold in a scan of first (tags, seed), and a new
        scan of second after it. The first scan's hold is checked over before tags, or over
        every frame it closed."""
        bench = self.bench
        start = await self.send_scan(*first)
        wait, effect = await self.write_in_wait("CTRL", 1 << config.CTRL_TRACE_ENABLE)
        await bench.drain()

        # the disable does not release the waiting beat before the hold allows it
        free = self.released(effect)
        allowed = self.frames_allowed()
        in_process = f"at most {allowed} frame" if allowed else "no frame"
        taken = next(cycle for cycle, *_ in bench.s_accepted if cycle > effect)
        self.log.info(f"disable in cycle {effect} during the wait from cycle {wait}: "
                      f"{in_process} in process from cycle {free}, beat taken in cycle {taken}")
        bench.check(taken >= free,
                    f"the beat held at {self.hold} was taken in cycle {taken}, before cycle "
                    f"{free}, the first cycle with {in_process} in process after the disable "
                    f"in cycle {effect}")
        await bench.read_exact("CNT_ABORT")
        closed = len(bench.model.closed_frames)
        self.check_hold(start, closed if before is None else before, "before the disable")

        count, seed = second
        restart = bench.cycle
        await self.start_scan()
        self.send(self.scan_beats(count, seed))
        await self.finish(closed + self.closes(count))
        _, overflow, drop = await self.settle()
        self.check_hold(restart, count, "after the disable")
        self.check_records(overflow, drop)

    async def model_commit_in_wait(self, count, seed):
        """A model commit with a new order and block length while a beat waits at the hold in
        a scan of count tags. Every context must take it."""
        bench = self.bench
        group = prediction_model(order=6, block_len=6, lags=(1, 3, 6, 10, 18, 30))
        start = await self.send_scan(count, seed)
        await bench.write_many(group.registers())
        wait, effect = await self.write_in_wait("COMMIT", 1 << config.COMMIT_MODEL)
        await self.finish(self.closes(count))

        # a zone that never had a valid cod keeps its context running until the scan ends
        await bench.write("CTRL", 1 << config.CTRL_TRACE_ENABLE, expect=OKAY)
        await bench.wait_commit(1 << config.COMMIT_MODEL)
        _, overflow, drop = await self.settle()

        contexts = bench.model.breathing.contexts
        old = [context.index for context in contexts if context.group.order != group.order]
        self.log.info(f"model commit in cycle {effect} during the wait from cycle {wait}, "
                      f"contexts still on the old group {old}")
        bench.check(not old, f"contexts {old} never took the model group")
        self.check_hold(start, count, "model commit")
        self.check_records(overflow, drop)

    async def reset_in_wait(self, first, second):
        """A reset while a beat waits at the hold in a scan of first (tags, seed), with a
        first access on every port right after it, and a new scan of second from the reset
        state."""
        bench = self.bench
        await self.send_scan(*first)
        wait = await self.wait_at_limit()

        # first access on every port in the first cycle it may be accepted
        bench.set_backpressure(0.0)
        cycles = int(self.rng.integers(1, 6))
        await bench.reset_first_access(cycles)
        self.log.info(f"reset of {cycles} cycles from the wait at {self.hold} in cycle {wait}")
        bench.check(not bench.reset_violations, "; ".join(bench.reset_violations[:3]))
        bench.set_backpressure(self.backpressure)

        # tables are kept through reset, but the model starts from nothing
        count, seed = second
        await bench.load_ring_table(self.table)
        await bench.load_padding()
        start = await self.send_scan(count, seed)
        await self.finish(self.closes(count))
        _, overflow, drop = await self.settle()
        self.check_hold(start, count, "after the reset")
        self.check_records(overflow, drop)


@pyuvm.test()
class test_limit_wait_disable(LimitWaitTest):
    """A disable while a beat waits at the frame limit ends the scan at once. The frames in
    process still finish, the beat waits until the count allows it, and a new scan follows."""

    seed = 49

    async def run(self):
        await self.disable_in_wait((24, 49), (16, 50))


@pyuvm.test()
class test_limit_wait_model_commit(LimitWaitTest):
    """A model commit while a beat waits at the frame limit, with a new order and block length.
    Every context takes it at a later block end or at the end of the scan, and the stream and
    records stay exact."""

    seed = 50

    async def run(self):
        await self.model_commit_in_wait(40, 50)


@pyuvm.test()
class test_limit_wait_reset(LimitWaitTest):
    """A reset while a beat waits at the frame limit, a beat, a write and a read in the first
    cycle after it, and a new scan from the reset state."""

    seed = 51

    async def run(self):
        await self.reset_in_wait((24, 51), (16, 52))
