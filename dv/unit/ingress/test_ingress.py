"""Input hold of fw_ingress at its own ports: bank credits and markers come back from a model of
the frame path with random delays, so the frames in process reach the limit of the Input hold
section and the hold is taken many times."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# frames in process that the specification allows at an accepted beat (Input hold)
FRAME_LIMIT = 8
LANE_W = 68
KIND_CLOSE = 2
STALL_BIT = 3
FRAME_LEN_W = 16
TAG = 1 << 62
WATCHDOG = 200_000


def tag_word(count):
    return TAG | (count & 0xFFFF_FFFF)


class FramePathModel:
    """Returns the bank credit a few cycles after a close leaves ingress, and the marker of
    every frame some hundred cycles later, in frame order and at most one a cycle."""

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


def tag_beats(lanes, tags, rng):
    """Tags only, so every tag after the first closes a one-tag frame. In the total-body
    variant most beats carry two tags, and the inner frame opens and closes in the beat."""
    beats = []
    count = 0
    while count < tags:
        if lanes == 2 and rng.random() < 0.8:
            beats.append(([tag_word(count), tag_word(count + 1)], 0xFFFF))
            count += 2
        else:
            beats.append(([tag_word(count)], 0xFF))
            count += 1
    return beats


@cocotb.test()
async def test_frames_in_process_limit(dut):
    """Frame length 1, tags only and input valid in every cycle, the tagger always ready,
    credits back 2 to 12 cycles after a close leaves and markers 40 to 400 cycles after.
    tready must follow the Input hold rule in every cycle: low exactly while the last closing
    beat waits for a bank or for more than FRAME_LIMIT frames in process, a frame counting up
    to and including the cycle after its marker. Every held cycle is a stall, and closing
    beats must be taken at the limit many times."""
    rng = random.Random(61)
    lanes = len(dut.i_s_tdata) // 64
    model = FramePathModel(rng, (2, 12), (40, 400))
    beats = tag_beats(lanes, 600, rng)

    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
    cfg_w = len(dut.i_frame_cfg)
    dut.i_rst_n.value = 0
    dut.i_s_tvalid.value = 0
    dut.i_s_tdata.value = 0
    dut.i_s_tkeep.value = 0
    dut.i_s_tlast.value = 0
    dut.i_beat_ready.value = 1
    dut.i_bank_credit.value = 0
    dut.i_marker_sent.value = 0
    dut.i_enable.value = 0
    dut.i_frame_cfg.value = 1 << (cfg_w - FRAME_LEN_W)
    dut.i_frame_pending.value = 0
    dut.i_ring_count.value = 0
    dut.i_xtal_count.value = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    dut.i_enable.value = 1
    for _ in range(2):
        await FallingEdge(dut.i_clk)

    credit = 1
    closes_before = 0
    markers_before = 0
    pending = False
    started = False
    index = 0
    cycle = 0
    at_limit = 0
    held = 0
    stalls = 0
    worst = 0
    released = 0
    errors = []
    credit_now = marker_now = False
    while index < len(beats) or model.markers or pending:
        assert cycle < WATCHDOG, f"watchdog: {index} of {len(beats)} beats in {cycle} cycles"
        cycle += 1
        # counts at the start of this cycle
        if credit_now:
            credit += 1
        if marker_now:
            markers_before += 1
        credit_now, marker_now = model.pulses(cycle)
        dut.i_bank_credit.value = int(credit_now)
        dut.i_marker_sent.value = int(marker_now)
        if index < len(beats):
            words, keep = beats[index]
            dut.i_s_tdata.value = sum(w << (64 * i) for i, w in enumerate(words))
            dut.i_s_tkeep.value = keep
            dut.i_s_tvalid.value = 1
        else:
            dut.i_s_tvalid.value = 0
        await ReadOnly()

        in_process = closes_before - markers_before
        blocked = pending and (credit == 0 or in_process > FRAME_LIMIT)
        ready = int(dut.o_s_tready.value)
        valid = index < len(beats)
        if ready == blocked:
            errors.append(f"cycle {cycle}: tready {ready} with credit {credit}, {in_process} "
                          f"frames in process, closing beat {'waiting' if pending else 'none'}")
        stalls += (int(dut.o_stats.value) >> STALL_BIT) & 1
        if valid and not ready:
            held += 1

        # a close leaving towards geometry spends the credit
        if int(dut.o_geom_valid.value):
            lanes_value = int(dut.o_geom_lanes.value)
            closes = sum(1 for i in range(lanes)
                         if (lanes_value >> (LANE_W * i + LANE_W - 2)) & 3 == KIND_CLOSE)
            if closes:
                model.release(cycle, closes)
                credit -= 1
                released += closes
                pending = False
        if valid and ready:
            tags = len(beats[index][0])
            closes = tags - (0 if started else 1)
            started = True
            worst = max(worst, in_process)
            if closes and in_process == FRAME_LIMIT:
                at_limit += 1
            closes_before += closes
            pending = closes > 0
            index += 1
        await FallingEdge(dut.i_clk)

    dut.i_bank_credit.value = 0
    dut.i_marker_sent.value = 0
    for _ in range(4):
        stalls += (int(dut.o_stats.value) >> STALL_BIT) & 1
        await FallingEdge(dut.i_clk)
    dut._log.info(f"{closes_before} frames closed in {cycle} cycles, at most {worst} frames in "
                  f"process at an accepted beat, {at_limit} closing beats taken at the limit, "
                  f"{held} cycles held, {stalls} stall pulses")
    for message in errors[:10]:
        dut._log.error(message)
    assert not errors, f"{len(errors)} cycles break the ready rule, first: {errors[0]}"
    assert worst <= FRAME_LIMIT, f"a beat was accepted with {worst} frames in process"
    assert released == closes_before, f"{released} of {closes_before} closes left ingress"
    assert at_limit >= 50, f"only {at_limit} closing beats taken at the frame limit"
    assert stalls == held, f"{stalls} stall pulses for {held} held cycles"
