import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb_coverage.coverage import CoverPoint, coverage_db

from env.ports import start_in_reset

# beats wait while more than FRAME_LIMIT frames are in process, and after a beat that closes two
# frames until none is (Input hold)
FRAME_LIMIT = 1
LANE_W = 68
KIND_CLOSE = 2
# stream_lane_t towards the tagger, most significant field first: valid, word, retag, dwell, close
BEAT_LANE_W = 68
FRAMES_SHIFT = 1
STALL_BIT = 3
FRAME_LEN_W = 16
TAG = 1 << 62
WATCHDOG = 400_000


def tag_word(count):
    return TAG | (count & 0xFFFF_FFFF)


@CoverPoint("ingress.drain_hold", bins=[True])
def _drain_hold(hit):
    pass


def write_cover(bench, name):
    """A cover file for a test that held a beat on the drain alone. cocotb-coverage keeps one
    database per simulator process, so the count in a file also holds the hits of earlier tests
    of the suite, and only a test that hit the bin writes one."""
    if bench.drain_holds:
        _drain_hold(True)
        coverage_db.export_to_yaml(filename=f"coverage_{name}.yml")


class FramePathModel:
    """Returns a bank credit some cycles after each close item leaves ingress, and the marker
    pulse of every frame later, in frame order and at most one a cycle."""

    def __init__(self, rng, credit_delay, marker_delay):
        self.rng = rng
        self.credit_delay = credit_delay
        self.marker_delay = marker_delay
        self.credits = deque()
        self.markers = deque()
        self.last_marker = 0

    def release(self, cycle, closes):
        self.credits.append(cycle + self.rng.randint(*self.credit_delay))
        for _ in range(closes):
            due = max(self.last_marker + 1, cycle + self.rng.randint(*self.marker_delay))
            self.markers.append(due)
            self.last_marker = due

    def pulses(self, cycle):
        credit = bool(self.credits) and self.credits[0] <= cycle
        if credit:
            self.credits.popleft()
        marker = bool(self.markers) and self.markers[0] <= cycle
        if marker:
            self.markers.popleft()
        return credit, marker

    def busy(self):
        return bool(self.markers)

    def clear(self):
        self.credits.clear()
        self.markers.clear()
        self.last_marker = 0


def make_beats(lanes, count, rng, p_event, p_empty_lane):
    """Tags and events. With frame length 1 every tag after the first closes a one-tag frame,
    and a total-body beat with two tags closes two frames."""
    beats = []
    tag = 0
    for _ in range(count):
        words = []
        keep = 0
        tags = 0
        for lane in range(lanes):
            if lane > 0 and rng.random() < p_empty_lane:
                words.append(0)
                continue
            keep |= 0xFF << (8 * lane)
            if rng.random() < p_event:
                words.append(rng.getrandbits(62))
            else:
                words.append(tag_word(tag))
                tag += 1
                tags += 1
        beats.append((words, keep, tags))
    return beats


class HoldBench:
    """Drives beats into fw_ingress and checks the Input hold rule in every cycle against the
    testbench's own count of frames in process and bank credits."""

    def __init__(self, dut, rng, model, exact):
        self.dut = dut
        self.rng = rng
        self.model = model
        self.exact = exact
        self.lanes = len(dut.i_s_tdata) // 64
        self.errors = []

        # state as the rule defines it, at the start of a cycle
        self.credit = 1
        self.closed = 0
        self.markers_seen = 0
        self.pending = deque()
        self.started = False
        self.enabled = True
        self.draining = False
        self.last_two = False
        self.discarded = 0
        self.action = None
        self.held_before = None

        # what was reached
        self.cycle = 0
        self.accepted = 0
        self.peak = 0
        self.at_limit = 0
        self.count_holds = 0
        self.bank_wait_cycles = 0
        self.bank_waited_items = 0
        self.blocked_valid = 0
        self.stalls = 0
        self.frames_counted = 0
        self.released = 0
        self.disables = []
        self.extra_waits = 0
        self.resets = 0
        self.drains = 0
        self.drain_holds = 0
        self.drain_cycles = 0
        self.drained_takes = 0
        self.last_close_cycle = None
        self.reset_release = None
        self.first_after_reset = None

        # beats towards the tagger, as expected from the accepted beats
        self.tagger_queue = deque()
        self.tagger_beats = 0
        self.tagger_closes = 0
        self.closes_held = 0

    def error(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")

    async def reset(self):
        dut = self.dut
        cfg_w = len(dut.i_frame_cfg)
        start_in_reset(dut, dict(i_s_tvalid=0, i_s_tdata=0, i_s_tkeep=0, i_s_tlast=0,
                                 i_beat_ready=1, i_bank_credit=0, i_marker_sent=0, i_enable=0,
                                 i_frame_cfg=1 << (cfg_w - FRAME_LEN_W), i_frame_pending=0,
                                 i_ring_count=0, i_xtal_count=0))
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut.i_enable.value = 1
        for _ in range(2):
            await FallingEdge(dut.i_clk)

    def sample_stats(self):
        stats = int(self.dut.o_stats.value)
        stall = (stats >> STALL_BIT) & 1
        self.stalls += stall
        self.frames_counted += (stats >> FRAMES_SHIFT) & 3
        return stall

    def item_closes(self):
        if not int(self.dut.o_geom_valid.value):
            return 0
        value = int(self.dut.o_geom_lanes.value)
        return sum(1 for i in range(self.lanes)
                   if (value >> (LANE_W * i + LANE_W - 2)) & 3 == KIND_CLOSE)

    def expected_lanes(self, words, keep):
        """The lanes of an accepted beat as the tagger must get them. With frame length 1 every
        tag accepted while enabled closes a frame, except the tag that starts the scan."""
        lanes = []
        started = self.started
        for lane in range(self.lanes):
            present = (keep >> (8 * lane)) & 0xFF == 0xFF
            word = words[lane] if present else 0
            tag = present and word >> 62 == 1 and self.enabled
            lanes.append((int(present), word, 0, int(tag), int(tag and started)))
            started = started or tag
        return lanes

    def check_tagger_beat(self, beat_ready):
        """Compares the beat offered to the tagger with the oldest accepted beat once the
        tagger takes it, and counts the cycles in which a closing beat waits for the tagger."""
        dut = self.dut
        if not int(dut.o_beat_valid.value):
            return
        value = int(dut.o_beat_lanes.value)
        lanes = []
        for lane in range(self.lanes):
            field = value >> (BEAT_LANE_W * lane)
            valid = (field >> 67) & 1
            word = (field >> 3) & ((1 << 64) - 1) if valid else 0
            lanes.append((valid, word, (field >> 2) & 1, (field >> 1) & 1, field & 1))
        closes = sum(lane[4] for lane in lanes)
        if not beat_ready:
            self.closes_held += closes > 0
            return
        if not self.tagger_queue:
            self.error("beat offered to the tagger with none accepted")
            return
        expected = self.tagger_queue.popleft()
        if lanes != expected:
            self.error(f"beat to the tagger {lanes}, expected {expected}")
        self.tagger_beats += 1
        self.tagger_closes += closes

    async def run(self, beats, p_valid, p_ready):
        """p_ready is the probability that the tagger takes a beat, or a function of the
        cycle that gives it."""
        dut, rng = self.dut, self.rng
        index = 0
        presented = False
        credit_now = marker_now = False
        while index < len(beats) or self.model.busy() or self.pending:
            if self.cycle >= WATCHDOG:
                raise AssertionError(f"watchdog: {index} of {len(beats)} beats in "
                                     f"{self.cycle} cycles, {len(self.pending)} close items "
                                     f"waiting, first error: {self.errors[:1]}")
            self.cycle += 1

            # a pulse counts from the cycle after it, and a frame is in process up to and
            # including the cycle of its marker pulse
            if credit_now:
                self.credit += 1
            if marker_now:
                self.markers_seen += 1
            if self.action is not None and await self.action(self):
                presented = False
            credit_now, marker_now = self.model.pulses(self.cycle)
            dut.i_bank_credit.value = int(credit_now)
            dut.i_marker_sent.value = int(marker_now)
            ready_odds = p_ready(self.cycle) if callable(p_ready) else p_ready
            beat_ready = rng.random() < ready_odds
            dut.i_beat_ready.value = int(beat_ready)
            if index < len(beats) and (presented or rng.random() < p_valid):
                words, keep, _ = beats[index]
                dut.i_s_tdata.value = sum(w << (64 * i) for i, w in enumerate(words))
                dut.i_s_tkeep.value = keep
                dut.i_s_tvalid.value = 1
                presented = True
            else:
                dut.i_s_tvalid.value = 0
            await ReadOnly()

            in_process = self.closed - self.markers_seen
            if in_process < 0:
                self.error(f"marker pulse for a frame not in process ({in_process})")
            self.peak = max(self.peak, in_process)
            bank_wait = bool(self.pending) and (self.credit == 0 or self.pending[0][2] > 0)
            count_hold = in_process > FRAME_LIMIT
            if in_process == 0:
                self.draining = False
            blocked = bank_wait or count_hold or self.draining
            ready = int(dut.o_s_tready.value)
            tagger_free = not int(dut.o_beat_valid.value) or beat_ready
            self.check_ready(ready, blocked, tagger_free, in_process)
            self.check_tagger_beat(beat_ready)

            # the stall increment of a cycle shows in the next one
            stall = self.sample_stats()
            if self.held_before is not None and stall != self.held_before:
                state = "held" if self.held_before else "not held"
                self.error(f"stall pulse {stall} for a beat {state} in the cycle before")
            self.held_before = presented and blocked

            if presented and blocked:
                self.blocked_valid += 1
                self.count_holds += count_hold
                self.drain_holds += self.draining and not count_hold and not bank_wait
            if bank_wait:
                self.bank_wait_cycles += 1
            self.drain_cycles += self.draining

            # the close item goes on as soon as a bank is free, whatever the count
            closes = self.item_closes()
            if self.pending and self.credit > 0:
                want, waited, extra = self.pending[0]
                if closes != want:
                    self.error(f"close item of {want} frames not sent with a free bank "
                               f"({in_process} frames in process), item carries {closes}")
                else:
                    self.pending.popleft()
                    self.extra_waits += extra
                    self.bank_waited_items += waited
                    self.model.release(self.cycle, closes)
                    self.released += closes
                    self.credit -= 1
            elif closes:
                self.error(f"close item of {closes} frames sent with credit {self.credit}")
            if bank_wait and self.pending:
                self.pending[0] = (self.pending[0][0], 1, self.pending[0][2])

            # every accepted beat, with the frames in process before its own closes
            if presented and ready:
                self.tagger_queue.append(self.expected_lanes(*beats[index][:2]))
                tags = beats[index][2] if self.enabled else 0
                beat_closes = tags - (0 if self.started or tags == 0 else 1)
                self.started = self.started or tags > 0
                if in_process > FRAME_LIMIT:
                    self.error(f"beat accepted with {in_process} frames in process")
                if self.last_two and in_process:
                    self.error(f"beat accepted with {in_process} frames in process behind a beat "
                               f"that closed two")
                if self.resets and self.first_after_reset is None:
                    self.first_after_reset = self.cycle
                if beat_closes:
                    if in_process == FRAME_LIMIT:
                        self.at_limit += 1
                    if self.last_two:
                        self.drained_takes += 1
                    self.closed += beat_closes
                    self.pending.append((beat_closes, 0, 0))
                    self.last_two = beat_closes == 2
                    self.draining = self.last_two
                    self.drains += self.last_two
                    self.last_close_cycle = self.cycle
                self.accepted += 1
                index += 1
                presented = False
            await FallingEdge(dut.i_clk)

        dut.i_s_tvalid.value = 0
        dut.i_bank_credit.value = 0
        dut.i_marker_sent.value = 0
        dut.i_beat_ready.value = 1
        for _ in range(4):
            await ReadOnly()
            self.sample_stats()
            self.check_tagger_beat(True)
            await FallingEdge(dut.i_clk)

    def disable(self):
        """Clear the enable in this cycle. A close item waiting for a bank still leaves in the
        first cycle with a credit held, but the beats behind it wait one cycle more."""
        self.dut.i_enable.value = 0
        self.enabled = False
        self.started = False
        waiting = bool(self.pending) and self.credit == 0
        if waiting:
            want, waited, _ = self.pending[0]
            self.pending[0] = (want, waited, 1)
        self.disables.append((self.cycle, waiting, self.closed - self.markers_seen))

    def enable(self):
        self.dut.i_enable.value = 1
        self.enabled = True

    async def reset_during_run(self, cycles=4):
        """Reset with a beat presented. tready must be low in reset and in the first cycle
        after it, and the frame path starts over with no frame in process."""
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_enable.value = 0
        dut.i_bank_credit.value = 0
        dut.i_marker_sent.value = 0
        for step in range(cycles + 1):
            if step == cycles:
                dut.i_rst_n.value = 1
                dut.i_enable.value = 1
            await ReadOnly()
            if int(dut.o_s_tready.value):
                where = "in reset" if step < cycles else "in the first cycle after reset"
                self.error(f"tready high {where}")
            if step == cycles:
                self.sample_stats()
            await FallingEdge(dut.i_clk)
            self.cycle += 1
        # a stall pulse of the cycles just before reset may be lost with the counters, which
        # reset clears anyway, so the stall tally starts over here
        self.blocked_valid = self.stalls
        self.discarded += sum(item[0] for item in self.pending)
        self.pending.clear()
        self.tagger_queue.clear()
        self.model.clear()
        self.markers_seen = self.closed
        self.credit = 1
        self.started = False
        self.enabled = True
        self.draining = False
        self.last_two = False
        self.held_before = None
        self.resets += 1
        self.reset_release = self.cycle

    def check_ready(self, ready, blocked, tagger_free, in_process):
        if ready and blocked:
            self.error(f"tready high with {in_process} frames in process, credit {self.credit}, "
                       f"{len(self.pending)} close items waiting")
        if not ready and not blocked and (self.exact or tagger_free):
            self.error(f"tready low with {in_process} frames in process, credit {self.credit}, "
                       f"nothing waiting and the tagger free")

    def finish(self, min_at_limit=0, min_bank_waits=0, reach=True):
        dut = self.dut
        dut._log.info(
            f"{self.accepted} beats, {self.closed} frames closed in {self.cycle} cycles, "
            f"peak {self.peak} frames in process, {self.at_limit} closing beats taken at the "
            f"limit, {self.count_holds} cycles held for the count, {self.bank_wait_cycles} "
            f"cycles and {self.bank_waited_items} close items waiting for a bank, "
            f"{self.drains} two-close beats, {self.drain_holds} cycles held by the drain alone, "
            f"{self.stalls} stall pulses")
        for message in self.errors[:10]:
            dut._log.error(message)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        assert self.released + self.discarded == self.closed, \
            f"{self.released} of {self.closed} closes left, {self.discarded} discarded in reset"
        assert self.frames_counted == self.closed, \
            f"{self.frames_counted} frames counted for {self.closed} closed"
        assert self.stalls == self.blocked_valid, \
            f"{self.stalls} stall pulses for {self.blocked_valid} held cycles"
        assert not self.tagger_queue, f"{len(self.tagger_queue)} beats never offered to the tagger"
        if not self.resets:
            assert self.tagger_beats == self.accepted, \
                f"{self.tagger_beats} beats to the tagger for {self.accepted} accepted"
            assert self.tagger_closes == self.closed, \
                f"{self.tagger_closes} close flags to the tagger for {self.closed} frames closed"
        if not reach:
            return
        assert self.peak == FRAME_LIMIT + self.lanes, \
            f"peak of {self.peak} frames in process, {FRAME_LIMIT + self.lanes} reachable"
        assert self.at_limit >= min_at_limit, \
            f"only {self.at_limit} closing beats taken at the frame limit"
        assert self.count_holds >= 20 * min_at_limit, \
            f"only {self.count_holds} cycles held for the count"
        assert self.bank_waited_items >= min_bank_waits, \
            f"only {self.bank_waited_items} close items waited for a bank"


@cocotb.test()
async def test_frames_in_process_limit(dut):
    """Frame length 1, input valid in every cycle and the tagger always ready. Credits come
    back 20 to 150 cycles after a close item leaves and markers 200 to 600 cycles after it, so
    the frame ahead is often still draining its bank. tready must follow the hold rule exactly
    in every cycle."""
    rng = random.Random(61)
    bench = HoldBench(dut, rng, FramePathModel(rng, (20, 150), (200, 600)), exact=True)
    await bench.reset()
    beats = make_beats(bench.lanes, 250, rng, p_event=0.2, p_empty_lane=0.1)
    await bench.run(beats, p_valid=1.0, p_ready=1.0)
    bench.finish(min_at_limit=50, min_bank_waits=20)


@cocotb.test()
async def test_frames_in_process_backpressure(dut):
    """Gaps on the input and a tagger ready 60% of the time. Credits and markers come back
    after 2 to 300 and 20 to 500 cycles, so either can come first. tready must be low whenever
    the rule holds the input, high whenever nothing holds it and the tagger can take a beat,
    and every held cycle with a beat presented is a stall."""
    rng = random.Random(73)
    bench = HoldBench(dut, rng, FramePathModel(rng, (2, 300), (20, 500)), exact=False)
    await bench.reset()
    beats = make_beats(bench.lanes, 300, rng, p_event=0.3, p_empty_lane=0.1)
    await bench.run(beats, p_valid=0.7, p_ready=0.6)
    bench.finish(min_at_limit=40, min_bank_waits=20)


@cocotb.test()
async def test_close_flags_through_stalls(dut):
    """The tagger takes nothing for 300 cycles at a time, with 40 ready cycles between, so
    closing beats wait in the beat slice behind other beats. Every accepted beat must reach the
    tagger once, in order, with its words and with a close flag on exactly the lanes whose tags
    close a frame. Closing beats must wait at the tagger in at least 50 cycles."""
    rng = random.Random(137)
    bench = HoldBench(dut, rng, FramePathModel(rng, (4, 40), (20, 200)), exact=False)
    await bench.reset()
    beats = make_beats(bench.lanes, 200, rng, p_event=0.6, p_empty_lane=0.2)
    await bench.run(beats, p_valid=0.8,
                    p_ready=lambda cycle: 0.0 if cycle % 340 < 300 else 1.0)
    bench.finish(reach=False)
    dut._log.info(f"{bench.tagger_closes} close flags to the tagger, closing beats waited "
                  f"{bench.closes_held} cycles")
    assert bench.tagger_closes >= 50, f"only {bench.tagger_closes} frames closed"
    assert bench.closes_held >= 50, f"closing beats waited only {bench.closes_held} cycles"


def single_tag_beats(lanes, count):
    return [([tag_word(tag)] + [0] * (lanes - 1), 0xFF, 1) for tag in range(count)]


def waiting_action(trigger, act, resume):
    """Acts once in the cycle in which trigger(bench) first holds, checks that the scan ended
    by the next cycle after a disable, and enables again once resume(bench) holds."""
    state = dict(done=None)

    async def action(bench):
        if state["done"] is None and trigger(bench):
            state["done"] = bench.cycle
            return await act(bench)
        if state["done"] == bench.cycle - 1 and not bench.enabled:
            if int(bench.dut.o_scanning.value):
                bench.error("still scanning in the cycle after the disable")
        if state["done"] is not None and not bench.enabled and resume(bench):
            bench.enable()
        return False

    return action


async def disable_now(bench):
    bench.disable()
    return False


async def reset_now(bench):
    await bench.reset_during_run()
    return True


@cocotb.test()
async def test_disable_during_bank_wait(dut):
    """Single-tag beats with markers back 4 cycles and credits 80 cycles after a close item
    leaves, so the second close waits for a bank alone. The enable is cleared 20 cycles into
    that wait. The item must leave in the first cycle with a credit held, tready must stay low
    in that cycle and rise in the next, and the beats behind close nothing until the enable is
    set again."""
    rng = random.Random(83)
    bench = HoldBench(dut, rng, FramePathModel(rng, (80, 80), (4, 4)), exact=True)
    await bench.reset()
    bench.action = waiting_action(
        lambda b: b.bank_wait_cycles >= 20 and b.closed - b.markers_seen <= FRAME_LIMIT,
        disable_now, lambda b: not b.pending)
    await bench.run(single_tag_beats(bench.lanes, 12), p_valid=1.0, p_ready=1.0)
    bench.finish(reach=False)
    assert bench.disables and bench.disables[0][1], "no disable during a bank wait"
    assert bench.extra_waits == 1, f"{bench.extra_waits} extra bank wait cycles"


@cocotb.test()
async def test_disable_during_count_hold(dut):
    """Single-tag beats with credits back 4 cycles and markers 150 cycles after a close item
    leaves, so the beat behind the second close waits for the count alone. The enable is
    cleared 30 cycles into that hold. tready must stay low until the marker of the frame ahead
    allows the beat, exactly as without the disable."""
    rng = random.Random(89)
    bench = HoldBench(dut, rng, FramePathModel(rng, (4, 4), (150, 150)), exact=True)
    await bench.reset()
    bench.action = waiting_action(
        lambda b: b.count_holds >= 30 and not b.pending,
        disable_now, lambda b: b.closed - b.markers_seen <= FRAME_LIMIT and not b.pending)
    await bench.run(single_tag_beats(bench.lanes, 12), p_valid=1.0, p_ready=1.0)
    bench.finish(reach=False)
    assert bench.disables and bench.disables[0][2] > FRAME_LIMIT, \
        f"no disable during a count hold ({bench.disables})"
    assert bench.extra_waits == 0, f"{bench.extra_waits} extra wait cycles after the disable"


@cocotb.test()
async def test_reset_during_wait(dut):
    """Single-tag beats with credits 80 and markers 150 cycles after a close item leaves, so
    the beat behind the second close waits for both. Reset is asserted for 4 cycles 20 cycles
    into the wait with the beat still presented. tready must be low in reset and in the first
    cycle after it, and the new scan must start with no frame in process and a free bank."""
    rng = random.Random(97)
    bench = HoldBench(dut, rng, FramePathModel(rng, (80, 80), (150, 150)), exact=True)
    await bench.reset()
    bench.action = waiting_action(lambda b: b.bank_wait_cycles >= 20, reset_now,
                                  lambda b: False)
    await bench.run(single_tag_beats(bench.lanes, 12), p_valid=1.0, p_ready=1.0)
    bench.finish(reach=False)
    assert bench.resets == 1, f"{bench.resets} resets"
    assert bench.discarded == 1, f"{bench.discarded} closes discarded in reset"


def paired_tag_beats(lanes, pairs, rng, p_events):
    """Every tag doubled. The total-body variant carries both tags of a pair in one beat, so
    every pair after the first closes two frames in one beat, and the clinical variant sends
    them in consecutive beats. A beat of events follows a pair with probability p_events."""
    beats = []
    for pair in range(pairs):
        first, second = tag_word(2 * pair), tag_word(2 * pair + 1)
        if lanes == 2:
            beats.append(([first, second], 0xFFFF, 2))
        else:
            beats += [([first], 0xFF, 1), ([second], 0xFF, 1)]
        if rng.random() < p_events:
            beats.append(([rng.getrandbits(62) for _ in range(lanes)], (1 << 8 * lanes) - 1, 0))
    return beats


def in_process(bench):
    return bench.closed - bench.markers_seen


def hold_trigger(lanes, after):
    """A beat held by the drain flag alone (one frame in process) in the total-body variant, and
    in the clinical variant, where no beat closes two frames, a beat held for the count. Either
    once after closes have been accepted, with no close item waiting for a bank."""
    if lanes == 2:
        return lambda b: (b.closed >= after and b.draining and 0 < in_process(b) <= FRAME_LIMIT
                          and not b.pending)
    return lambda b: b.closed >= after and in_process(b) > FRAME_LIMIT and not b.pending


def hold_released(lanes):
    if lanes == 2:
        return lambda b: not b.draining
    return lambda b: in_process(b) <= FRAME_LIMIT


def check_drains(bench, pairs):
    """Every pair after the first closes two frames in one total-body beat, and the beat behind
    each of them is held by the drain alone for at least one cycle, since markers leave one a
    cycle. No clinical beat closes two frames, so the flag must never hold the input there."""
    if bench.lanes == 2:
        assert bench.drains >= pairs, f"only {bench.drains} beats closed two frames"
        assert bench.drain_holds >= bench.drains, \
            f"{bench.drain_holds} cycles held by the drain alone for {bench.drains} drains"
        assert bench.drained_takes >= pairs - 1, \
            f"only {bench.drained_takes} closing beats taken behind a drain"
    else:
        assert bench.drains == 0 and bench.drain_cycles == 0, \
            f"{bench.drains} two-close beats in the clinical variant"
        assert bench.count_holds > 0, "no beat held for the count"


async def paired_scan(dut, seed, credit, marker, pairs, p_events, action=None, exact=True,
                      p_valid=1.0, p_ready=1.0):
    """A scan of pairs doubled tags with credits and markers back after credit and marker
    cycles, and the bench action made by action(bench). Returns the finished bench."""
    rng = random.Random(seed)
    bench = HoldBench(dut, rng, FramePathModel(rng, credit, marker), exact=exact)
    await bench.reset()
    if action is not None:
        bench.action = action(bench)
    beats = paired_tag_beats(bench.lanes, pairs, rng, p_events=p_events)
    await bench.run(beats, p_valid=p_valid, p_ready=p_ready)
    bench.finish(reach=False)
    return bench


@cocotb.test()
async def test_drain_after_two_closes(dut):
    """Every tag doubled with the input valid in every cycle and the tagger always ready, so a
    two-close beat follows at once behind the last one. Markers leave 100 to 300 cycles after
    their close item. tready must follow the rule exactly in every cycle: after a beat that
    closes two frames it stays low until no frame is in process, and the stall flag counts
    every held cycle, the drain included."""
    bench = await paired_scan(dut, 101, (4, 40), (100, 300), 40, p_events=0.3)
    check_drains(bench, 30)
    assert bench.peak == FRAME_LIMIT + bench.lanes, \
        f"peak of {bench.peak} frames in process, {FRAME_LIMIT + bench.lanes} reachable"
    write_cover(bench, "test_drain_after_two_closes")


@cocotb.test()
async def test_drain_backpressure(dut):
    """The scan of test_drain_after_two_closes with gaps on the input, a tagger ready 60% of
    the time, and credits and markers back after 2 to 300 and 20 to 500 cycles. tready must be
    low whenever the rule holds the input and high whenever nothing holds it and the tagger
    can take a beat."""
    bench = await paired_scan(dut, 107, (2, 300), (20, 500), 40, p_events=0.5, exact=False,
                              p_valid=0.7, p_ready=0.6)
    check_drains(bench, 30)
    write_cover(bench, "test_drain_backpressure")


@cocotb.test()
async def test_disable_while_draining(dut):
    """The enable is cleared while a beat is held by the drain flag alone. The frames in
    process still finish, so the beat behind waits until none is in process, exactly as
    without the disable, and passes through closing nothing. The enable is set again once the
    flag has cleared, and the new scan drains again behind its two-close beats."""
    bench = await paired_scan(
        dut, 109, (4, 4), (150, 400), 16, p_events=0.0,
        action=lambda bench: waiting_action(hold_trigger(bench.lanes, 8), disable_now,
                                            hold_released(bench.lanes)))
    assert len(bench.disables) == 1, f"{len(bench.disables)} disables"
    cycle, waiting, frames = bench.disables[0]
    expected = range(1, FRAME_LIMIT + 1) if bench.lanes == 2 else range(FRAME_LIMIT + 1, 3)
    assert frames in expected and not waiting, \
        f"disable in cycle {cycle} with {frames} frames in process, bank wait {waiting}"
    assert bench.extra_waits == 0, f"{bench.extra_waits} extra wait cycles after the disable"
    check_drains(bench, 10)


@cocotb.test()
async def test_reset_while_draining(dut):
    """Reset for 4 cycles while a beat is held by the drain flag alone, with the beat still
    presented. tready must be low in reset and in the first cycle after it, the flag must be
    clear after it, so the held beat is taken in the next cycle, and the new scan drains again
    behind its two-close beats."""
    bench = await paired_scan(
        dut, 113, (4, 4), (150, 400), 16, p_events=0.0,
        action=lambda bench: waiting_action(hold_trigger(bench.lanes, 8), reset_now,
                                            lambda b: False))
    assert bench.resets == 1, f"{bench.resets} resets"
    assert bench.first_after_reset == bench.reset_release, \
        f"first beat after the reset taken in cycle {bench.first_after_reset}, tready allowed " \
        f"from cycle {bench.reset_release}"
    check_drains(bench, 10)


def commit_action(trigger):
    """Raises i_frame_pending once trigger(bench) holds. o_frame_taken must stay low until the
    next closing beat is accepted, pulse once in the cycle after it, and stay low after the
    commit is dropped."""
    state = dict(raised=None, closed=None, taken=[], missed=False)

    async def action(bench):
        dut = bench.dut
        taken = int(dut.o_frame_taken.value)
        if state["raised"] is None:
            if taken:
                bench.error("frame group taken with no commit pending")
            if trigger(bench):
                dut.i_frame_pending.value = 1
                state["raised"] = bench.cycle
                state["closed"] = bench.closed
            return False
        if taken:
            state["taken"].append(bench.cycle)
            if bench.closed == state["closed"] or bench.last_close_cycle != bench.cycle - 1:
                bench.error(f"frame group taken with no closing beat in the cycle before "
                            f"(last in cycle {bench.last_close_cycle})")
            dut.i_frame_pending.value = 0
        elif not state["taken"] and bench.closed > state["closed"] and not state["missed"]:
            state["missed"] = True
            bench.error(f"frame group not taken with the closing beat of cycle "
                        f"{bench.last_close_cycle}")
        return False

    return action, state


@cocotb.test()
async def test_commit_while_draining(dut):
    """A frame group commit arrives while a beat is held by the drain flag alone. It must be
    taken with the next closing beat, which is accepted only once no frame is in process, and
    the scan goes on draining behind its two-close beats."""
    rng = random.Random(127)
    bench = HoldBench(dut, rng, FramePathModel(rng, (4, 4), (150, 400)), exact=True)
    await bench.reset()
    bench.action, state = commit_action(hold_trigger(bench.lanes, 8))
    beats = paired_tag_beats(bench.lanes, 16, rng, p_events=0.3)
    await bench.run(beats, p_valid=1.0, p_ready=1.0)
    bench.finish(reach=False)
    assert state["raised"] is not None, "no commit raised during a hold"
    assert len(state["taken"]) == 1, f"frame group taken in cycles {state['taken']}"
    assert state["taken"][0] > state["raised"] + 1, \
        f"commit raised in cycle {state['raised']} taken in cycle {state['taken'][0]}, " \
        f"within the hold"
    check_drains(bench, 10)


class LoggedFramePath(FramePathModel):
    """FramePathModel that keeps the cycles of its marker pulses."""

    def __init__(self, rng, credit_delay, marker_delay):
        super().__init__(rng, credit_delay, marker_delay)
        self.marker_cycles = set()

    def pulses(self, cycle):
        credit, marker = super().pulses(cycle)
        if marker:
            self.marker_cycles.add(cycle)
        return credit, marker


@cocotb.test()
async def test_two_closes_at_marker_pulse(dut):
    """A beat that closes one frame, N event beats, then a beat that closes two, for N around
    the marker delay of the first frame, with the input valid in every cycle, credits back in 4
    cycles and markers exactly 30 cycles after their close item. The two-close beat is then
    taken before, in and after the cycle of the first frame's marker pulse, so the drain flag is
    set together with the frame limit, with a pulse, and alone, and the beat behind each drain is
    presented in the cycle in which the count reaches zero. tready and the stall flag must follow
    the rule exactly in every cycle."""
    rng = random.Random(131)
    delay = 30
    model = LoggedFramePath(rng, (4, 4), (delay, delay))
    bench = HoldBench(dut, rng, model, exact=True)
    await bench.reset()
    lanes = bench.lanes
    events = (1 << 8 * lanes) - 1
    tags = iter(range(1 << 20))

    def event_beat():
        return ([rng.getrandbits(62) for _ in range(lanes)], events, 0)

    beats = [([tag_word(next(tags))] + [rng.getrandbits(62)] * (lanes - 1), events, 1)]
    for gap in range(delay - 4, delay + 5):
        beats.append(([rng.getrandbits(62)] * (lanes - 1) + [tag_word(next(tags))], events, 1))
        beats += [event_beat() for _ in range(gap)]
        if lanes == 2:
            beats.append(([tag_word(next(tags)), tag_word(next(tags))], events, 2))
        else:
            beats += [([tag_word(next(tags))], 0xFF, 1), ([tag_word(next(tags))], 0xFF, 1)]
        beats += [event_beat() for _ in range(3)]

    taken = []

    async def watch(b):
        if b.last_close_cycle == b.cycle - 1 and b.last_two:
            taken.append((b.last_close_cycle, b.closed - b.markers_seen))
        return False

    bench.action = watch
    await bench.run(beats, p_valid=1.0, p_ready=1.0)
    bench.finish(reach=False)
    if lanes == 1:
        assert bench.drains == 0 and bench.drain_cycles == 0, \
            f"{bench.drains} two-close beats in the clinical variant"
        return
    at_pulse = [cycle for cycle, _ in taken if cycle in model.marker_cycles]
    frames_after = sorted({frames for _, frames in taken})
    dut._log.info(f"two-close beats taken (cycle, frames in process after): {taken}, "
                  f"{len(at_pulse)} in the cycle of a marker pulse")
    assert len(taken) == 9, f"{len(taken)} two-close beats taken, 9 sent"
    assert at_pulse, "no two-close beat taken in the cycle of a marker pulse"
    assert frames_after == [2, 3], f"frames in process after a two-close beat: {frames_after}"
    assert bench.drain_holds >= 9 and bench.count_holds > 0, \
        f"{bench.drain_holds} cycles held by the drain alone, {bench.count_holds} for the count"
