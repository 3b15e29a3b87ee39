from bisect import bisect_left, bisect_right

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env.bench import FLAG_M_READY
from env.hostmem import DECERR, SLVERR, HostMemory
from env.uvm import stimulus_seed
from model import config
from model.breathing import ModelGroup, Tap
from model.frame_path import MODE_FIXED, FramePath
from model.trace import record_length
from phantom import coefficients, pack_beats, time_tag_word
from test_frame import LATENCY_LIMIT, FrameTest, gate_ctrl
from test_gating import gating_ctrl, prediction_model

TRACE_BASE = 0x0000_0012_3456_7000
ENABLE_ALL = (1 << config.CTRL_ENABLE) | (1 << config.CTRL_TRACE_ENABLE)
PRED_EN = 1 << 9
FRAME_LIMIT = 8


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

    async def load_transaxial(self):
        """A transaxial table, so that the total-body sums are defined."""
        if self.zones != 16:
            return
        for crystal in range(1024):
            x = (crystal % 32) * 3 - 48
            y = (crystal // 32) * 3 - 48
            await self.bench.write(config.XTAL_BASE + 4 * crystal,
                                   (x & 0xFFFF) | ((y & 0xFFFF) << 16), expect=0)

    async def setup_trace(self, slots, base=TRACE_BASE, tail=0):
        bench = self.bench
        await bench.write("TRACE_BASE_LO", base & 0xFFFF_FFFF, expect=0)
        await bench.write("TRACE_BASE_HI", base >> 32, expect=0)
        await bench.write("TRACE_TAIL", tail, expect=0)
        await bench.write("TRACE_SLOTS", slots, expect=0)

    async def setup_scan(self, frame_len=1, model=True, sections=2,
                         gate=gate_ctrl(4, reject=1, delay=2), **fields):
        await self.load_transaxial()
        regs = self.regs(FRAME_LEN=frame_len, SECTIONS=sections, BASELINE=4, MIN_COUNT=2,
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
        self.log.info(f"trace: {bench.model.trace_produced} records, head {head}, overflow "
                      f"{overflow}, dropped {drop}, {self.memory.bursts_seen} bursts, at most "
                      f"{self.memory.max_outstanding} outstanding, {self.checked_slots} slots "
                      f"checked in memory")
        return head, overflow, drop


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
        done = []
        consumer = cocotb.start_soon(self.consume(every=300, stop=lambda: done))
        await self.finish(45)
        done.append(True)
        await consumer
        _, overflow, drop = await self.settle()
        assert drop == 0, f"{drop} records dropped without an error response"
        assert self.checked_slots >= 30, f"only {self.checked_slots} slots checked"
        assert overflow < bench.model.trace_produced // 2, f"{overflow} overflows"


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
        done = []
        consumer = cocotb.start_soon(self.consume(every=1500, stop=lambda: done))
        await self.finish(39)
        done.append(True)
        await consumer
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
    than the four outstanding bursts and eight held records can cover. Input ready may drop
    only for markers, and markers keep their latency."""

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
        await self.start_scan()
        bench.count_stalls_strictly()
        stalls_before = bench.ready_stalls
        self.send(phantom.beats(self.lanes))

        async def release_later():
            while len(bench.scoreboard.markers_out) < 14:
                await ClockCycles(bench.clock, 64)
            self.memory.release()
        cocotb.start_soon(release_later())
        frames = await self.finish(15)
        _, overflow, _ = await self.settle()
        markers = len(bench.scoreboard.markers_out)
        stalls = bench.ready_stalls - stalls_before
        self.log.info(f"stalled master: {stalls} input-ready drops with output ready, "
                      f"{markers} markers, {overflow} records lost to overflow, max marker "
                      f"latency {bench.scoreboard.max_latency}")
        assert stalls <= markers, f"{stalls} input-ready drops for {markers} markers"
        assert overflow > 0, "the stalled responses never filled the record queue"
        assert len(frames) == markers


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


def hold_runs(cycles):
    """Runs of consecutive cycles, as (first, last)."""
    runs = []
    for cycle in cycles:
        if runs and cycle == runs[-1][1] + 1:
            runs[-1][1] = cycle
        else:
            runs.append([cycle, cycle])
    return runs


@pyuvm.test()
class test_frames_in_flight_hold(TraceTest):
    """One-tag frames much shorter than the frame path at order 8 and H = 8, with random output
    backpressure, to hold the input at the frame limit many times. Every beat must be accepted
    with at most 8 frames in process, and the stream, the markers and the records must be
    whole."""

    seed = 47
    seeded = True
    backpressure = 0.3
    frame_path_factory = FramePath
    frame_count = 64

    async def run(self):
        bench = self.bench
        lags = (1, 2, 5, 9, 14, 20, 27, 32)
        group = ModelGroup(order=8, block_len=8, sigma0=0x100,
                           taps=tuple(Tap(lag) for lag in lags))
        await self.setup_scan(frame_len=1, model=False, sections=4,
                              gate=gate_ctrl(8, reject=1, delay=7) | PRED_EN)
        await bench.write_many(group.registers())
        await bench.commit(1 << config.COMMIT_MODEL)
        await self.setup_trace(slots=32)
        rate = 4.0 * self.lanes / self.zones
        phantom = self.phantom(self.frame_count, stimulus_seed(47), rate, 12.0)
        await self.start_scan()
        self.send(phantom.beats(self.lanes, single=0.1))
        done = []
        consumer = cocotb.start_soon(self.consume(every=400, stop=lambda: done))
        frames = await self.finish(self.frame_count)
        done.append(True)
        await consumer
        _, overflow, drop = await self.settle()
        stall = await bench.read("CNT_STALL")

        # the limit at every accepted beat
        process = FramesInProcess(bench)
        accepted = [cycle for cycle, _ in bench.scoreboard.beat_log]
        over = [(cycle, process.before(cycle)) for cycle in accepted
                if process.before(cycle) > FRAME_LIMIT]
        bench.check(not over, f"{len(over)} beats accepted with more than {FRAME_LIMIT} frames "
                              f"in process, (cycle, frames) {over[:6]}")
        peak = max((process.before(close) for close in process.closes), default=0)
        full_closes = sum(1 for close in process.closes if process.before(close) == FRAME_LIMIT)

        # waits behind a closing beat with the limit exceeded, those with m_axis.tready high
        # seen as holds
        waits = [cycle for cycle in bench.closing_wait_log if process.at(cycle) > FRAME_LIMIT]
        ready = [cycle for cycle in waits if bench.flags_at(cycle) & FLAG_M_READY]
        holds = hold_runs(ready)
        bench.coverage.frame_limit_holds = len(holds)
        self.log.info(f"frame limit: {len(frames)} frames, {full_closes} closed with "
                      f"{FRAME_LIMIT} in process, at most {peak} in process at a close, "
                      f"{len(waits)} cycles waiting over the limit, {len(holds)} holds with "
                      f"m_axis.tready high (first {holds[:4]}), CNT_STALL {stall}, "
                      f"{len(bench.closing_wait_log)} cycles waiting behind a closing beat")
        bench.check(stall >= len(waits),
                    f"CNT_STALL {stall}, below the {len(waits)} cycles in which a beat waited "
                    f"behind a closing beat with more than {FRAME_LIMIT} frames in process")
        bench.check(full_closes >= self.frame_count // 2,
                    f"only {full_closes} of {len(frames)} frames closed with {FRAME_LIMIT} in "
                    f"process, at most {peak} were in process at a closing beat")
        bench.check(len(holds) >= self.frame_count // 4,
                    f"the input was held at the frame limit with m_axis.tready high only "
                    f"{len(holds)} times")

        # nothing lost on the trace side
        bench.check(overflow == 0 and drop == 0,
                    f"{overflow} records overflowed and {drop} dropped with the ring released")
        bench.check(self.checked_slots == bench.model.trace_produced,
                    f"{self.checked_slots} of {bench.model.trace_produced} records checked in "
                    f"memory")


@pyuvm.test()
class test_frames_in_flight_paired_tags(TraceTest):
    """Input hold at the frame limit with every tag doubled in one beat: one-tag frames at order
    8 with H = 8, every zone, and random output backpressure, so frames close far faster than
    the model array takes them.
    At every beat accepted on s_axis at most FRAME_LIMIT frames closed by earlier beats may be
    in process, counting a frame until the cycle after its marker leaves, and many closing
    beats must be taken with the count at the limit. Every marker and record is checked
    against the model, and no record may be lost."""

    seed = 47
    backpressure = 0.3
    ready = 1.0
    delay = (0, 6)
    frame_path_factory = FramePath
    max_cycles = 600_000
    tags = 40

    async def run(self):
        bench = self.bench
        start, frames, overflow, drop = await self.paired_scan()

        # frames in process at each accepted beat, from the ports
        process = FramesInProcess(bench)
        closes = set(process.closes)
        worst = 0
        at_limit = 0
        for cycle, *_ in bench.s_accepted:
            if cycle < start:
                continue
            count = process.before(cycle)
            worst = max(worst, count)
            if cycle in closes and count == FRAME_LIMIT:
                at_limit += 1
        stall = await bench.read("CNT_STALL")
        self.log.info(f"at most {worst} frames in process at an accepted beat, {at_limit} "
                      f"closing beats taken at the limit, CNT_STALL {stall}, "
                      f"{len(bench.closing_wait_log)} cycles held behind a closing beat, "
                      f"max marker latency {bench.scoreboard.max_latency}")
        assert worst <= FRAME_LIMIT, f"a beat was accepted with {worst} frames in process"
        assert at_limit >= 20, f"only {at_limit} closing beats taken at the frame limit"
        assert stall, "CNT_STALL reads 0"
        assert overflow == 0 and drop == 0, f"{overflow} records lost, {drop} dropped"
        assert self.checked_slots == len(frames), \
            f"{self.checked_slots} records checked in memory for {len(frames)} frames"

    async def paired_scan(self):
        """Order 8 with eight taps, H = 8, every zone and one-tag frames from a phantom whose
        tags are doubled. Returns the first cycle of the scan, the frames, and the records
        lost to overflow and dropped."""
        bench = self.bench
        bench.track_beats = True
        await self.load_transaxial()
        lags = (1, 2, 5, 9, 14, 20, 27, 32)
        await bench.write_many(prediction_model(order=8, block_len=4, lags=lags).registers())
        await bench.commit(1 << config.COMMIT_MODEL)
        words = coefficients.quantize(coefficients.design("butter_low", 4))
        regs = self.regs(FRAME_LEN=1, SECTIONS=4, BASELINE=4, MIN_COUNT=2,
                         GATE_CTRL=gating_ctrl(8, mode=MODE_FIXED, delay=7),
                         RATE_CTRL=(2 << 16) | 20)
        for i, edge in enumerate((0x40, 0x80, 0xC0)):
            regs[f"RATE_EDGE{i}"] = edge
        await self.program(regs, commit=False)
        for rate_bin in range(4):
            await self.coefficients(rate_bin, words)
        await self.commit()
        await self.setup_trace(slots=1024)

        phantom = self.phantom(self.tags, 47, 24.0 * self.lanes / self.zones, 12.0)
        await self.start_scan()
        start = bench.cycle
        self.send(self.paired_tags(phantom.words))
        frames = await self.finish(2 * self.tags - 2)
        _, overflow, drop = await self.settle()
        self.log.info(f"{len(frames)} frames in {bench.cycle - start} cycles")
        return start, frames, overflow, drop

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
            if self.lanes == 2:
                beats.append((time_tag_word(tag) | (time_tag_word(tag + 1) << 64), 0xFFFF))
            else:
                beats += [(time_tag_word(tag), 0xFF), (time_tag_word(tag + 1), 0xFF)]
            tag += 2
        return beats + pack_beats(events, self.lanes)


@pyuvm.test()
class test_latency_short_frames(test_frames_in_flight_paired_tags):
    """Marker latency with one-tag frames, every tag doubled, at order 8 with H = 8 and every
    zone, and m_axis.tready always high. Frames close far faster than the frame path takes
    them, and every marker must still leave within 4,096 cycles of its closing tag."""

    backpressure = 0.0

    async def run(self):
        bench = self.bench
        _, frames, overflow, drop = await self.paired_scan()
        markers = bench.scoreboard.markers_out
        late = [cycle - marker.close_cycle for marker, cycle in markers
                if cycle - marker.close_cycle > LATENCY_LIMIT]
        self.log.info(f"{len(markers)} markers, largest latency {bench.scoreboard.max_latency} "
                      f"cycles, {len(late)} over {LATENCY_LIMIT}")
        assert len(markers) == len(frames), f"{len(markers)} markers for {len(frames)} frames"
        assert overflow == 0 and drop == 0, f"{overflow} records lost, {drop} dropped"
        assert not late, f"{len(late)} markers later than {LATENCY_LIMIT} cycles, largest " \
            f"{bench.scoreboard.max_latency}"
