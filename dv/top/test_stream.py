import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.bench import FLAG_M_READY, FLAG_S_READY
from env.configs import linear_ring_table, load_butterworth, prepare, random_frame_group
from env.uvm import FwTest
from env.words import (Beat, StreamGenerator, StreamMix, beats_of_words, event_word,
                       marker_word, reserved_word, time_tag_word)
from model import config
from model.breathing import ModelGroup, Tap
from model.frame_path import marker_word as gate_marker
from model.fw_model import GATE_MASK, GATE_SHIFT, OKAY, event_indices

LATENCY_LIMIT = 4096
FRAME_BEATS = 4200


def generator(bench, rng, **kwargs):
    return StreamGenerator(bench.variant.lanes, rng, rings=bench.variant.rings, **kwargs)


def lane_beat(bench, *words, tlast=0):
    words = list(words) + [None] * (bench.variant.lanes - len(words))
    return Beat(words, tlast=tlast)


LIVE_REGISTERS = ["CNT_KEEP", "CNT_TYPE", "CNT_RANGE", "CNT_GAP", "CNT_FRAMES", "CNT_MARKERS",
                  "GATE_EVENTS0", "GATE_EVENTS1", "GATE_DWELL0", "GATE_DWELL1", "IRQ_STATUS"]


async def read_while_sending(bench, names):
    """Reads while s_axis is busy. The sampler checks each against the model's window for
    increments still on their way to the register. Returns the number of reads."""
    reads = 0
    while not bench.source.idle():
        for name in names:
            await bench.read(name)
            reads += 1
    return reads


async def check_registers(bench):
    """Every register read once after the stream has drained, all compared with the model."""
    await bench.read_all()
    for name in ("CNT_FRAMES", "CNT_MARKERS", "CNT_KEEP", "CNT_TYPE", "CNT_RANGE", "CNT_GAP",
                 "CNT_LOW_ZONE", "CNT_REJECT", "CNT_ABORT", "TIME_LO", "TIME_HI",
                 "INLINE_GATE"):
        await bench.read_exact(name)


@pyuvm.test()
class test_passthrough_random(FwTest):
    seed = 11
    seeded = True
    gaps = 0.3
    backpressure = 0.3
    max_cycles = 150_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=rng.randrange(3, 7))
        await bench.write("RING_COUNT", variant.rings - 8, expect=OKAY)
        await bench.write("XTAL_COUNT", 1000, expect=OKAY)
        await prepare(bench, regs, table)
        mix = StreamMix(event=1.0, delayed=0.3, range_error=0.05, reserved=0.03, marker=0.03,
                        partial_keep=0.03, empty_lane=0.05, empty_beat=0.01, tlast=0.05,
                        tag_every=8, tag_gap=0.02)
        stream = generator(bench, rng, first_tag=rng.getrandbits(32))

        # words before enable pass untouched
        bench.send(stream.beats(40, mix))
        await bench.wait_sent()
        await bench.enable()
        live_reads = 0
        for round_index in range(3):
            bench.send(stream.beats(700, mix))
            reader = cocotb.start_soon(read_while_sending(bench, LIVE_REGISTERS))
            await bench.wait_sent()
            live_reads += await reader
            changes = random_frame_group(rng, variant, table, frame_len=rng.randrange(2, 9))
            await bench.wait_commit(1 << config.COMMIT_FRAME)
            await bench.write_many(changes)
            await bench.commit_frame(wait=False)
        bench.send(stream.beats(700, mix))
        await bench.drain()
        await check_registers(bench)
        bench.check(live_reads >= 100, f"only {live_reads} register reads during traffic")

        markers = len(bench.scoreboard.markers_out)
        bench.check(markers >= 50, f"only {markers} markers in the random stream")
        gates = {m.result["inline_gate"] for m, _ in bench.scoreboard.markers_out}
        bench.check(len(gates) > 1, f"the inline gate never changed ({gates})")


class ReadyTrace:
    """m_axis.tready per cycle from the sampled flags, with prefix counts of ready cycles."""

    def __init__(self, bench, end):
        self.ready = [0]
        for cycle in range(1, end + 1):
            high = 1 if bench.flags_at(cycle) & FLAG_M_READY else 0
            self.ready.append(self.ready[-1] + high)

    def high(self, first, last):
        """Cycles first to last (inclusive) with m_axis.tready high."""
        if last < first:
            return 0
        return self.ready[last] - self.ready[first - 1]

    def always_high(self, first, last):
        return self.high(first, last) == last - first + 1


def pipeline_latency(bench, trace, first, last):
    """Longest time from s_axis to m_axis of a beat accepted and forwarded within cycles first
    to last while m_axis.tready stayed high throughout."""
    longest = 0
    for accepted, left in bench.scoreboard.beat_log:
        if first <= accepted and left <= last and trace.always_high(accepted, left):
            longest = max(longest, left - accepted)
    return longest


def handshake_levels(flags):
    return "".join(str(flags >> bit & 1) for bit in range(4))


def window_end(trace, left, latency, last):
    """Last cycle that is at most latency ready cycles after cycle left."""
    cycle = left
    while cycle < last and trace.high(left + 1, cycle + 1) <= latency:
        cycle += 1
    return cycle


def pair_stalls(bench, first, last, label):
    """Input ready rule over cycles first to last. Every cycle with s_axis.tvalid high,
    s_axis.tready low and m_axis.tready high is paired with one inserted marker, and a marker
    takes at most one. A stall can belong to a marker whose closing beat was accepted before
    it and which left m_axis at most one pipeline latency of ready cycles before it, because the
    slot the marker takes reaches s_axis no later than a beat crosses the block. Stalls are
    paired from the last, each with the open marker whose window starts last, which pairs as
    many as any assignment can. Returns (stall cycles, markers, paired stalls)."""
    trace = ReadyTrace(bench, last)
    latency = pipeline_latency(bench, trace, first, last)
    stalls = [cycle for cycle in bench.stall_log if first <= cycle <= last]
    markers = [(marker.close_cycle, left) for marker, left in bench.scoreboard.markers_out
               if first <= marker.close_cycle and left <= last]
    ends = [window_end(trace, left, latency, last) for _, left in markers]
    used = [False] * len(markers)
    unpaired = []
    for cycle in reversed(stalls):
        open_markers = [index for index, (close, _) in enumerate(markers)
                        if not used[index] and close < cycle <= ends[index]]
        if open_markers:
            used[max(open_markers, key=lambda index: markers[index][0])] = True
        else:
            unpaired.insert(0, cycle)
    paired = len(stalls) - len(unpaired)
    bench.dut._log.info(f"{label}: {len(stalls)} cycles with s_axis.tvalid and m_axis.tready "
                        f"high and s_axis.tready low, {paired} paired with one of {len(markers)} "
                        f"markers, pipeline latency {latency}, first stalls {stalls[:8]}, "
                        f"markers (close, left) {markers[:8]}")
    if unpaired:
        # ready cycles since m_axis.tready was last low, for each stall left over
        runs = {}
        for cycle in unpaired:
            run = 0
            while cycle - run > first and bench.flags_at(cycle - run) & FLAG_M_READY:
                run += 1
            runs[run] = runs.get(run, 0) + 1
        around = range(unpaired[0] - 4, unpaired[0] + 3)
        levels = " ".join(f"{cycle}:{handshake_levels(bench.flags_at(cycle))}"
                          for cycle in around)
        bench.error(f"{label}: {len(unpaired)} cycles with s_axis.tvalid and m_axis.tready "
                    f"high and s_axis.tready low that no inserted marker accounts for (first "
                    f"in cycles {unpaired[:6]}). By the number of cycles m_axis.tready had been "
                    f"high, up to and including the stall: {dict(sorted(runs.items()))}. "
                    f"Cycle:levels of s_axis.tvalid, s_axis.tready, m_axis.tvalid, "
                    f"m_axis.tready around the first: {levels}")
    return stalls, markers, paired


def frames_long_enough(bench, scan_start, first, last, label, length=4096):
    """The rule applies only to frames of at least length cycles, so check the premise from the
    closing beats."""
    closes = [scan_start] + sorted(marker.close_cycle for marker, _ in bench.scoreboard.markers_out
                                   if first <= marker.close_cycle <= last)
    short = [(a, b) for a, b in zip(closes, closes[1:]) if b - a < length]
    bench.check(not short, f"{label}: frames shorter than {length} cycles between closes "
                           f"{short[:4]}, so the input ready rule does not apply")


@pyuvm.test()
class test_ready_rule(FwTest):
    seed = 12
    seeded = True
    max_cycles = 120_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=8, sections=4,
                                  zone_enable=(1 << variant.zones) - 1)
        await load_butterworth(bench)
        await prepare(bench, regs, table)
        await bench.enable()
        bench.scoreboard.latency_limit = 4096
        stream = generator(bench, rng)
        events_per_tag = 550 * variant.lanes

        # 8 tags per frame, about 4,400 beats per frame at one beat per cycle
        phases = []
        for phase, backpressure, tags in (("m_axis.tready high", 0.0, 8 * 5 + 1),
                                          ("random m_axis backpressure", 0.3, 8 * 5)):
            bench.set_backpressure(backpressure)
            if backpressure:
                bench.scoreboard.latency_limit = None
            first = bench.cycle
            bench.send(stream.frame_beats(tags=tags, events_per_tag=events_per_tag))
            await bench.drain()
            phases.append((phase, first, bench.cycle))
        frames_long_enough(bench, bench.model.scan_start_cycle, phases[0][1], bench.cycle,
                           "ready rule")

        for phase, first, last in phases:
            stalls, markers, paired = pair_stalls(bench, first, last, phase)
            bench.check(len(markers) >= 4, f"{phase}: {len(markers)} markers, expected at least 4")
            bench.check(paired > 0, f"{phase}: no cycle with s_axis.tready low and m_axis.tready "
                                    f"high, so the rule was not exercised")
        stall = await bench.read("CNT_STALL")
        bench.check(stall == 0, f"CNT_STALL = {stall} with frames of 4,096 cycles or more")
        await check_registers(bench)


def order8_group():
    lags = (1, 2, 5, 9, 14, 20, 27, 32)
    return ModelGroup(order=8, block_len=4, sigma0=0x100, taps=tuple(Tap(lag) for lag in lags))


@pyuvm.test()
class test_ready_rule_order8(FwTest):
    """The input ready rule where the frame path works hardest: order 8 with eight taps at lags
    up to 32, H = 8, every zone and blocks of 4, so that frames 3 and 7 end a block, with
    frames of more than 4,096 beats at full rate and m_axis.tready high."""

    seed = 23
    seeded = True
    max_cycles = 120_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=1, sections=4,
                                  zone_enable=(1 << variant.zones) - 1)
        regs["MIN_COUNT"] = 2
        regs["GATE_CTRL"] = 8 | (1 << 8) | (1 << 9) | (7 << 16)
        await load_butterworth(bench)
        await bench.write_many(order8_group().registers())
        await bench.commit(1 << config.COMMIT_MODEL)
        await prepare(bench, regs, table)
        await bench.enable()
        bench.scoreboard.latency_limit = LATENCY_LIMIT

        # both crystals on one ring, so that events spread evenly over the zones
        def same_ring(pick):
            ring = pick.randrange(variant.rings)
            return ring, ring

        stream = generator(bench, rng, ring_pick=same_ring)
        beats = stream.frame_beats(tags=9, events_per_tag=FRAME_BEATS * variant.lanes)
        bench.send(beats)
        await bench.drain()
        first = bench.scoreboard.beat_log[0][0]
        last = bench.cycle
        frames_long_enough(bench, bench.model.scan_start_cycle, first, last, "order 8")

        # s_axis.tready low with m_axis.tready high, whatever s_axis.tvalid
        low = [cycle for cycle in range(first, last + 1)
               if bench.flags_at(cycle) & FLAG_M_READY and not bench.flags_at(cycle) & FLAG_S_READY]
        markers = len(bench.scoreboard.markers_out)
        ended = [len(context.blocks) for context in bench.model.breathing.contexts]
        bench.dut._log.info(f"order 8, {variant.zones} zones, H 8: {len(low)} cycles with "
                            f"s_axis.tready low for {markers} markers (first {low[:6]}), largest "
                            f"marker latency {bench.scoreboard.max_latency}, block ends per "
                            f"context {ended}")
        bench.check(len(low) <= markers,
                    f"s_axis.tready low in {len(low)} cycles with m_axis.tready high, for "
                    f"{markers} markers")
        bench.check(markers == 8, f"{markers} markers, expected 8")
        bench.check(min(ended) >= 1, f"a context ended no block, block ends {ended}")
        pair_stalls(bench, first, last, "order 8")
        stall = await bench.read("CNT_STALL")
        bench.check(stall == 0, f"CNT_STALL = {stall} with frames of 4,096 cycles or more")
        await check_registers(bench)


@pyuvm.test()
class test_malformed_classes(FwTest):
    seed = 13
    seeded = True
    gaps = 0.2
    backpressure = 0.2

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        lanes = variant.lanes
        table = linear_ring_table(variant.rings)
        await bench.write("RING_COUNT", variant.rings - 1, expect=OKAY)
        await bench.write("XTAL_COUNT", 1000, expect=OKAY)
        await prepare(bench, random_frame_group(rng, variant, table, frame_len=2), table)
        last_ring = variant.rings - 1
        good = event_word(1, 2, 3, 4, gate=9)
        bad_ring = event_word(last_ring, 2, 3, 4, gate=5)
        bad_xtal = event_word(1, 1000, 3, 4, gate=6)
        bad_xtal_b = event_word(1, 2, 3, 1023, gate=7)
        reserved = reserved_word(0x123456789)
        foreign = marker_word(0, 0x2AAAAAAAAAAAAAA)
        other_marker = marker_word(7, 0x155)

        def phase(first_tag):
            beats = []
            tag = first_tag
            words = [good, bad_ring, bad_xtal, bad_xtal_b, reserved, foreign, other_marker]
            for word in words:
                for lane in range(lanes):
                    lane_words = [None] * lanes
                    lane_words[lane] = word
                    beats.append(Beat(lane_words))
                    beats.append(lane_beat(bench, time_tag_word(tag)))
                    tag += 1
            for keep in (0x01, 0x7F, 0x80, 0xFE):
                for tlast in (0, 1):
                    for lane in range(lanes):
                        keeps = [0xFF] * lanes
                        keeps[lane] = keep
                        lane_words = [rng.getrandbits(64) for _ in range(lanes)]
                        if lanes == 2:
                            lane_words[1 - lane] = good
                        beats.append(Beat(lane_words, keeps, tlast))
                    lone = Beat([rng.getrandbits(64)] + [None] * (lanes - 1),
                                [keep] + [0] * (lanes - 1), tlast)
                    beats.append(lone)
            beats.append(Beat([None] * lanes, [0] * lanes, 1))
            beats.append(Beat([None] * lanes, [0] * lanes, 0))
            beats.append(lane_beat(bench, time_tag_word(tag), tlast=1))
            return beats, tag + 1

        beats, tag = phase(100)
        bench.send(beats)
        await bench.drain()
        await check_registers(bench)
        counts = [await bench.read(name) for name in ("CNT_KEEP", "CNT_TYPE", "CNT_RANGE")]
        expected = [8 * lanes + 8, lanes, 3 * lanes]
        bench.check(counts == expected, f"disabled counts {counts}, expected {expected}")
        status = await bench.read("IRQ_STATUS")
        bench.check(status & (1 << config.IRQ_MALFORMED), "MALFORMED not set")

        await bench.enable()
        beats, tag = phase(tag)
        bench.send(beats)
        await bench.drain()
        await check_registers(bench)
        closes = (7 * lanes) // 2
        bench.check(len(bench.scoreboard.markers_out) == closes,
                    f"{len(bench.scoreboard.markers_out)} markers while enabled, expected {closes}")


@pyuvm.test()
class test_time_tag_wrap(FwTest):
    seed = 14
    seeded = True
    gaps = 0.1
    backpressure = 0.1

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        await prepare(bench, random_frame_group(rng, variant, table, frame_len=3), table)

        # first tag after reset is never a gap
        bench.send([lane_beat(bench, time_tag_word(0xFFFF_FFF0), tlast=1)])
        await bench.drain()
        await check_registers(bench)
        bench.check(await bench.read("CNT_GAP") == 0, "first tag after reset counted as a gap")

        await bench.enable()
        words = []
        for tag in range(0xFFFF_FFF1, 0xFFFF_FFFF + 12):
            words += [StreamGenerator(1, rng, rings=variant.rings).event() for _ in range(3)]
            words.append(time_tag_word(tag & 0xFFFF_FFFF))
        bench.send(beats_of_words(words, variant.lanes))
        await bench.drain()
        await check_registers(bench)
        bench.check(await bench.read("TIME_HI") == 1, "TIME_HI did not count the wrap")
        bench.check(await bench.read("CNT_GAP") == 0, "a wrap by one was counted as a gap")

        # gaps, backward jumps and a second wrap
        words = [time_tag_word(t) for t in (20, 21, 30, 29, 0xFFFF_FFFF, 5, 6)]
        bench.send(beats_of_words(words, variant.lanes))
        await bench.drain()
        await check_registers(bench)
        gaps = await bench.read("CNT_GAP")
        bench.check(gaps == 5, f"CNT_GAP {gaps}, expected 5")
        bench.check(await bench.read("TIME_HI") == 3, "TIME_HI after backward jumps")
        status = await bench.read("IRQ_STATUS")
        bench.check(status & (1 << config.IRQ_TAG_GAP), "TAG_GAP not set")
        bench.check(len(bench.scoreboard.markers_out) >= 8, "frames did not close across the wrap")


@pyuvm.test()
class test_event_and_tag_same_beat(FwTest):
    seed = 15
    seeded = True
    backpressure = 0.2

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=1, zone_enable=1, reject=True)
        regs.update(MIN_COUNT=1, AXIAL_LO=0, AXIAL_HI=0x1FFFF, ZONE_LO0=0, ZONE_HI0=0x1FFFF,
                    GATE_CTRL=4 | (1 << 8))
        await prepare(bench, regs, table)
        await bench.enable()
        event = event_word(10, 1, 12, 2)
        tag = 1000
        beats = [lane_beat(bench, time_tag_word(tag))]
        expected_low = []
        # the event goes with the frame that is open when it is reached in word order
        for order in range(6):
            tag += 1
            if variant.lanes == 2 and order % 2 == 0:
                beats.append(lane_beat(bench, event, time_tag_word(tag)))
                expected_low.append(False)
            elif variant.lanes == 2:
                beats.append(lane_beat(bench, time_tag_word(tag), event))
                expected_low.append(True)
            else:
                beats.append(lane_beat(bench, event))
                beats.append(lane_beat(bench, time_tag_word(tag)))
                expected_low.append(False)
        tag += 1
        beats.append(lane_beat(bench, time_tag_word(tag), tlast=1))
        bench.send(beats)
        await bench.drain()
        flags = [m.result["reject"] & 1 == 1 for m, _ in bench.scoreboard.markers_out]
        if variant.lanes == 2:
            # [tag, event] puts the event in the next frame, which the next beat then closes
            expected = [False, True, False, True, False, True, False]
            bench.check(flags[:7] == expected,
                        f"low-count flags {flags}, expected {expected}")
        else:
            bench.check(flags[:6] == expected_low, f"low-count flags {flags}")
        await check_registers(bench)


@pyuvm.test()
class test_two_closes_one_beat(FwTest):
    seed = 16
    seeded = True
    backpressure = 0.1

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=1)
        regs["MIN_COUNT"] = 0
        await prepare(bench, regs, table)
        await bench.enable()
        stream = generator(bench, rng)
        beats = [lane_beat(bench, stream.next_tag())]
        pairs = 0
        for _ in range(20):
            beats += [lane_beat(bench, *[stream.event() for _ in range(variant.lanes)])
                      for _ in range(3)]
            beats.append(lane_beat(bench, stream.next_tag(), stream.next_tag())
                         if variant.lanes == 2 else lane_beat(bench, stream.next_tag()))
            beats.append(lane_beat(bench, stream.next_tag(), stream.next_tag())
                         if variant.lanes == 2 else lane_beat(bench, stream.next_tag()))
            pairs += 2
        beats[-1].tlast = 1
        bench.send(beats)
        await bench.drain()
        await check_registers(bench)
        expected = pairs * variant.lanes
        frames = await bench.read("CNT_FRAMES")
        bench.check(frames == expected, f"CNT_FRAMES {frames}, expected {expected}")
        stamps = [m.closed for m, _ in bench.scoreboard.markers_out]
        bench.check(stamps == list(range(expected)), f"marker frames {stamps}")
        if variant.lanes == 2:
            bench.check(bench.coverage.two_closes >= 20, "no beat with two closing tags")
            empty = [m.result["reject"] & 1 for m, _ in bench.scoreboard.markers_out[1::2]]
            bench.check(all(empty), "inner frames of double closes not low-count")


@pyuvm.test()
class test_reset_mid_traffic(FwTest):
    seed = 17
    seeded = True
    gaps = 0.2
    backpressure = 0.3
    max_cycles = 150_000

    async def body(self, bench):
        bench.check(not bench.reset_violations, "; ".join(bench.reset_violations[:3]))
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        mix = StreamMix(event=1.0, reserved=0.02, partial_keep=0.02, tag_every=6)
        for round_index in range(3):
            regs = random_frame_group(rng, variant, table, frame_len=rng.randrange(2, 5))
            await prepare(bench, regs, table)
            await bench.enable()
            stream = generator(bench, rng, first_tag=rng.getrandbits(32))
            bench.send(stream.beats(2000, mix))
            await bench.cycles(rng.randrange(300, 2500))
            bench.check(bench.model.beat_index > 0, "no traffic before the reset")

            # first access on every port in the first cycle it may be accepted
            bench.set_gaps(0.0)
            bench.set_backpressure(0.0)
            await bench.reset_first_access(rng.randrange(1, 6))
            await check_registers(bench)
            bench.set_gaps(self.gaps)
            bench.set_backpressure(self.backpressure)
            await bench.write("IRQ_ENABLE", 0)


@pyuvm.test()
class test_short_frames_stall(FwTest):
    seed = 18
    seeded = True
    max_cycles = 150_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=1)
        regs["ZONE_ENABLE"] = (1 << variant.zones) - 1
        await prepare(bench, regs, table)
        await bench.enable()
        stream = generator(bench, rng)
        beats = stream.frame_beats(tags=120, events_per_tag=3)

        # m_axis.tready stays high, so the beat behind a closing beat waits for a bank or for a
        # marker
        waits_before = len(bench.closing_wait_log)
        bench.count_stalls_strictly()
        bench.send(beats)
        reader = cocotb.start_soon(read_while_sending(bench, ["CNT_STALL", "IRQ_STATUS"]))
        await bench.drain(limit=40_000)
        reads = await reader
        strict = bench.strict_stalls
        unsure = bench.stall_unsure
        bench.count_stalls_strictly(False)
        await check_registers(bench)

        # every counted cycle shows at the ports as a beat held with tready low behind a closing
        # beat
        waits = len(bench.closing_wait_log) - waits_before
        markers = len(bench.scoreboard.markers_out)
        stall = await bench.read("CNT_STALL")
        bench.dut._log.info(f"CNT_STALL {stall}: {waits} cycles with tready low behind a "
                            f"closing beat, {unsure} of them possibly for one of {markers} "
                            f"markers, {reads} reads during traffic")
        bench.check(strict, "m_axis.tready went low, so the stall count is not bounded below")
        bench.check(waits > 0 and stall > 0, "frames of a few cycles never stalled s_axis")
        bench.check(waits - unsure <= stall <= waits,
                    f"CNT_STALL {stall}, expected {waits - unsure} to {waits}: {waits} cycles "
                    f"with a beat waiting behind a closing beat, of which at most one per "
                    f"marker ({unsure}) can be a marker's")
        bench.check(reads >= 20, f"only {reads} reads of CNT_STALL and IRQ_STATUS during traffic")
        status = await bench.read("IRQ_STATUS")
        bench.check(status & (1 << config.IRQ_STALL), "STALL not set")
        bench.check(markers == 119, f"{markers} markers, expected 119: a frame was lost")


@pyuvm.test()
class test_enable_toggle_midframe(FwTest):
    seed = 19
    seeded = True
    backpressure = 0.0
    max_cycles = 150_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=4, zone_enable=1, reject=False)
        regs.update(MIN_COUNT=40, AXIAL_LO=0, AXIAL_HI=0x1FFFF, ZONE_LO0=0, ZONE_HI0=0x1FFFF)
        await prepare(bench, regs, table)
        await bench.enable()
        stream = generator(bench, rng)

        # two full frames, then a heavy partial frame that is abandoned
        bench.send(stream.frame_beats(tags=9, events_per_tag=12))
        await bench.drain()
        bench.send(beats_of_words([stream.event(delayed=0) for _ in range(60)], variant.lanes))
        await bench.drain()
        await bench.enable(False)
        abort = await bench.read("CNT_ABORT")
        bench.check(abort == 1, f"CNT_ABORT {abort} after a disable mid-frame")
        bench.send(stream.frame_beats(tags=3, events_per_tag=5))
        await bench.drain()

        # the first frame after enable holds only its own 8 events, below MIN_COUNT
        await bench.enable()
        bench.send(beats_of_words([stream.next_tag()] + [stream.event(delayed=0)
                                                         for _ in range(8)]
                                  + [stream.next_tag() for _ in range(4)], variant.lanes))
        await bench.drain()
        first = bench.scoreboard.markers_out[-1][0]
        bench.check(first.closed == 0 and first.result["reject"] & 1,
                    f"first frame after re-enable {first.result}, expected frame 0, low count")
        await check_registers(bench)

        # re-enable while markers of the previous scan are still to leave
        bench.send(stream.frame_beats(tags=8, events_per_tag=20))
        await bench.wait_sent()
        await bench.enable(False)
        await bench.enable()
        bench.send(stream.frame_beats(tags=9, events_per_tag=20))
        await bench.drain()
        await check_registers(bench)


MARKER = 2
TIME_TAG = 1


def held_word(bench):
    """Lane 0 word that m_axis offers while tready is low, or None."""
    dut = bench.dut
    if int(dut.m_axis_tvalid.value) and not int(dut.m_axis_tready.value):
        return int(dut.m_axis_tdata.value) & ((1 << 64) - 1)
    return None


async def wait_held(bench, kind, cycles=4, limit=6000):
    """Wait until m_axis holds a word of this type with tready low for some cycles."""
    run = 0
    for _ in range(limit):
        await RisingEdge(bench.clock)
        word = held_word(bench)
        run = run + 1 if word is not None and word >> 62 == kind else 0
        if run >= cycles:
            return word
    return None


async def wait_until(bench, condition, limit=2000):
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(bench.clock)
    return False


def gate_thresholds(gate):
    """Sixteen gates with the amplitude 0 of a scan without zones in gate number gate."""
    regs = {"GATE_CTRL": 16, "ZONE_ENABLE": 0}
    for i in range(config.THRESHOLDS):
        regs[f"THRESHOLD{i}"] = (-100 if i < gate else 100) & 0xFFFF
    return regs


async def check_gate_counters(bench, gates):
    for gate in sorted(set(gates)):
        await bench.read_exact(f"GATE_EVENTS{gate}")
        await bench.read_exact(f"GATE_DWELL{gate}")


async def enable_with_held_marker(bench, stream, order, words_behind=False):
    """One scan whose first marker is on m_axis, held by tready low, when an enable takes
    effect. order "before": the marker takes the output register before the disable and
    enable. order "after": the closing beat holds the register, so the marker can only take
    it after the enable. words_behind sends disabled words behind the held marker first.
    Returns what the ports showed and where the marker and the first beat of the new scan
    left."""
    lanes = bench.variant.lanes
    result = dict(order=order, held_at_enable=None, marker=None, first=None, behind=0,
                  inline_read=None)

    # scan start and a few events, all out
    await bench.enable()
    result["scan"] = bench.model.scan
    bench.send(beats_of_words([stream.next_tag()] + [stream.event() for _ in range(3 * lanes)],
                              lanes))
    await bench.drain()
    markers_before = len(bench.scoreboard.markers_out)

    # closing tag of frame 0
    if order == "after":
        bench.sink.pause = True
        await bench.cycles(4)
    bench.send(beats_of_words([stream.next_tag()], lanes))
    if order == "before":
        await wait_until(bench, lambda: not bench.model.beats and bench.source.idle())
        bench.sink.pause = True
        closed = bench.model.closed_frames[-1]["closed"] if bench.model.closed_frames else None
    else:
        await wait_held(bench, TIME_TAG)
    if len(bench.scoreboard.markers_out) != markers_before:
        bench.error(f"{order}: the marker left before m_axis.tready was held low")
        bench.sink.pause = False
        return result

    # disable, then the marker (before) or the tag (after) sits on m_axis
    await bench.enable(False)
    if order == "before":
        await wait_held(bench, MARKER)
        bench.check(closed == 0, f"{order}: closed frame {closed}, expected 0")
    else:
        # long enough for the frame path to finish, so the marker waits behind the tag
        await bench.cycles(4200)
    start = bench.model.beat_index
    if words_behind:
        behind = [stream.event(), reserved_word(0x5A5A), stream.event(), stream.next_tag(),
                  stream.event(), stream.event()]
        bench.send(beats_of_words(behind, lanes))
        await bench.cycles(40)

    # enable with the output still held
    await bench.enable()
    result["enable"] = bench.write_log[-1][0]
    result["new_scan"] = bench.model.scan
    result["held_at_enable"] = held_word(bench)

    # no beat of the new scan taken yet, so the tagger holds the gate of the marker it sent
    if order == "before":
        gate = await bench.read("INLINE_GATE")
        if bench.model.scan_clear == result["new_scan"]:
            result["inline_read"] = gate

    # events, a scan start and one closed frame
    words = [stream.event() for _ in range(2 * lanes)] + [stream.next_tag()]
    words += [stream.event() for _ in range(3 * lanes)] + [stream.next_tag()]
    words += [stream.event() for _ in range(3 * lanes)]
    bench.send(beats_of_words(words, lanes))
    await bench.cycles(30)
    bench.sink.pause = False
    await bench.drain()
    await bench.enable(False)
    await bench.drain()

    # the marker of frame 0 and the first beat of the new scan in output order
    for position, change in enumerate(bench.scoreboard.gate_changes):
        if (change["kind"] == "marker" and change["scan"] == result["scan"]
                and change["frame"] == 0 and result["marker"] is None):
            result["marker"] = dict(change, position=position)
        if change["kind"] == "scan" and change["scan"] == result["new_scan"]:
            result["first"] = dict(change, position=position)
    if result["first"] is not None:
        result["behind"] = result["first"]["beat"] - start
    return result


async def threshold_scan(bench, seed):
    """Frames of one tag without zones or reject, so that the thresholds alone set the gate.
    Returns the stream generator."""
    rng = random.Random(seed)
    table = linear_ring_table(bench.variant.rings)
    regs = random_frame_group(rng, bench.variant, table, frame_len=1, zone_enable=0,
                              reject=False)
    await prepare(bench, regs, table)
    return generator(bench, rng)


def held_case(bench, result, gate, label):
    """Checks that the marker of frame 0 (inline gate gate) was held across the enable and
    left before the first beat of the new scan, whose events then carried 0. Returns True
    if the case was exercised."""
    order = result["order"]
    held = result["held_at_enable"]
    marker = result["marker"]
    first = result["first"]
    if order == "before":
        shown = held is not None and held >> 62 == MARKER and (held >> 58) & 0xF == 0
    else:
        shown = held is not None and held >> 62 == TIME_TAG
    bench.check(shown, f"{label}: m_axis held {held if held is None else hex(held)} at the "
                       f"enable, expected a {'marker' if order == 'before' else 'time tag'}")
    if not bench.check(marker is not None and first is not None,
                       f"{label}: marker of frame 0 {marker}, first beat of the new scan "
                       f"{first}"):
        return False
    bench.check(marker["gate"] == gate,
                f"{label}: marker of frame 0 announced {marker['gate']}, configured {gate}")
    bench.check(marker["cycle"] >= result["enable"],
                f"{label}: marker left at cycle {marker['cycle']}, before the enable took "
                f"effect at cycle {result['enable']}")

    # the marker was ready at the tagger before any beat of the new scan, so it goes first
    bench.check(marker["position"] < first["position"],
                f"{label}: first beat of the new scan (#{first['beat']}, accepted at cycle "
                f"{first['accepted']}) left at cycle {first['cycle']}, before the marker of "
                f"frame 0 (cycle {marker['cycle']})")
    bench.check(first["events"] > 0, f"{label}: no event behind the first beat of the scan")
    if result["inline_read"] is not None:
        bench.check(result["inline_read"] == gate,
                    f"{label}: INLINE_GATE read {result['inline_read']} after the enable with "
                    f"the marker of gate {gate} on m_axis and no beat of the new scan taken")
    return (shown and marker["gate"] == gate and marker["cycle"] >= result["enable"]
            and marker["position"] < first["position"] and first["events"] > 0)


@pyuvm.test()
class test_enable_with_marker_held(FwTest):
    """A marker held on m_axis across an enable, taken before and after the enable. The marker
    leaves ahead of the first beat of the new scan, so its gate does not reach the new scan and
    the events from that beat on carry 0."""

    seed = 20
    seeded = True
    max_cycles = 200_000

    async def body(self, bench):
        stream = await threshold_scan(bench, self.seed)
        exercised = {"before": 0, "after": 0}
        inline_reads = 0
        repetitions = 4
        for repetition in range(2 * repetitions):
            order = ("before", "after")[repetition % 2]
            gate = 1 + (7 * repetition) % 15
            await bench.write_many(gate_thresholds(gate))
            await bench.commit_frame()
            errors = len(bench.errors)
            result = await enable_with_held_marker(bench, stream, order)
            label = f"repetition {repetition} ({order})"
            if held_case(bench, result, gate, label) and len(bench.errors) == errors:
                exercised[order] += 1
            inline_reads += result["inline_read"] is not None
            await check_gate_counters(bench, (0, gate))
            bench.dut._log.info(f"{label}: {result}")

        bench.dut._log.info(f"marker held across an enable: {exercised}, INLINE_GATE read "
                            f"{inline_reads} times with the marker on m_axis")
        for order, count in exercised.items():
            bench.check(count == repetitions,
                        f"marker held {order} the enable exercised {count} of {repetitions} "
                        f"times")
        bench.check(inline_reads == repetitions,
                    f"INLINE_GATE read with the marker held {inline_reads} of {repetitions} "
                    f"times")
        await check_registers(bench)


@pyuvm.test()
class test_enable_with_words_behind_marker(FwTest):
    """A marker held on m_axis with disabled words queued behind it when the enable takes
    effect. The first beat of the new scan comes after the marker and the disabled words, so
    the events from that beat on carry 0 and the disabled words leave unchanged."""

    seed = 21
    seeded = True
    max_cycles = 200_000

    async def body(self, bench):
        stream = await threshold_scan(bench, self.seed)
        repetitions = 3
        exercised = 0
        for repetition in range(repetitions):
            gate = 3 + 5 * repetition
            await bench.write_many(gate_thresholds(gate))
            await bench.commit_frame()
            errors = len(bench.errors)
            result = await enable_with_held_marker(bench, stream, "before", words_behind=True)
            label = f"repetition {repetition}"
            case = held_case(bench, result, gate, label)
            bench.check(result["behind"] > 0,
                        f"{label}: no disabled beat between the marker and the first beat of "
                        f"the new scan")
            if case and result["behind"] > 0 and len(bench.errors) == errors:
                exercised += 1
            await check_gate_counters(bench, (0, gate))
            bench.dut._log.info(f"{label}: {result}")
        bench.check(exercised == repetitions,
                    f"words behind a held marker exercised {exercised} of {repetitions} times")
        await check_registers(bench)


# event beats ahead of each stalled closing beat, and the gate that the thresholds of its frame
# give
STALL_CYCLES = 6000
STALL_ROUNDS = ((1, 5), (2, 9), (3, 2), (4, 12), (1, 7))


class OutputLog:
    """Every beat that leaves m_axis, in order, next to the scoreboard's own matching."""

    def __init__(self, bench):
        self.beats = []
        matched = bench.scoreboard.output_beat

        def output_beat(cycle, data, keep, tlast):
            self.beats.append((cycle, data, keep, tlast))
            matched(cycle, data, keep, tlast)

        bench.scoreboard.output_beat = output_beat


def gated_beat(bench, data, keep, tlast, gate):
    """An accepted beat as it must leave while enabled, every well-formed event with gate."""
    rings = bench.model.reg("RING_COUNT")
    xtals = bench.model.reg("XTAL_COUNT")
    out = 0
    for lane in range(bench.variant.lanes):
        if (keep >> (8 * lane)) & 0xFF != 0xFF:
            continue
        word = (data >> (64 * lane)) & ((1 << 64) - 1)
        ring_a, xtal_a, ring_b, xtal_b = event_indices(word)
        if word >> 62 == 0 and max(ring_a, ring_b) < rings and max(xtal_a, xtal_b) < xtals:
            word = (word & ~GATE_MASK) | (gate << GATE_SHIFT)
        out |= word << (64 * lane)
    return out, keep, tlast


def describe_beats(beats):
    return ", ".join(f"{data:x}/{keep:x}/{tlast}" for data, keep, tlast in beats)


@pyuvm.test()
class test_marker_after_stalled_close(FwTest):
    """A closing beat sent while m_axis.tready is held low, with one to four event beats ahead
    of it. Where the block takes the closing beat during the stall, the marker of its frame can
    be ready before the output moves again, and it must still leave after the closing beat,
    whose events keep the gate of the marker before."""

    seed = 22
    seeded = True
    max_cycles = 150_000

    async def body(self, bench):
        stream = await threshold_scan(bench, self.seed)
        bench.track_beats = True
        log = OutputLog(bench)
        lanes = bench.variant.lanes
        held = []

        # gates set by thresholds alone, with no hysteresis to hold the old one
        def thresholds(gate):
            return dict(gate_thresholds(gate), HYSTERESIS=0)

        await bench.write_many(thresholds(STALL_ROUNDS[0][1]))
        await bench.commit_frame()
        await bench.enable()
        bench.send([lane_beat(bench, stream.next_tag())])
        await bench.drain()

        for round_index, (count, gate) in enumerate(STALL_ROUNDS):
            label = f"round {round_index} ({count} event beats)"

            # the filler tag captures the commit, so the new thresholds reach the next frame
            if round_index:
                await bench.wait_commit(1 << config.COMMIT_FRAME)
                await bench.write_many(thresholds(gate))
                await bench.commit_frame(wait=False)
                bench.send([lane_beat(bench, stream.next_tag())])
                await bench.drain()
            scan = bench.model.scan
            closed = [frame for frame in bench.model.closed_frames if frame["scan"] == scan]
            before = closed[-1]["inline_gate"] if closed else 0

            # output stalled, then the events and the closing beat
            beats = [lane_beat(bench, *[stream.event() for _ in range(lanes)])
                     for _ in range(count)]
            closing = [stream.event(), stream.next_tag()] if lanes == 2 else [stream.next_tag()]
            beats.append(lane_beat(bench, *closing))
            first_out = len(log.beats)
            first_in = len(bench.s_accepted)
            frames = len(bench.model.closed_frames)
            bench.sink.pause = True
            stalled = bench.cycle
            bench.send(beats)
            await bench.cycles(STALL_CYCLES)
            bench.sink.pause = False
            released = bench.cycle
            await bench.drain()

            accepted = bench.s_accepted[first_in:]
            new = bench.model.closed_frames[frames:]
            if not bench.check(len(accepted) == count + 1 and len(new) == 1,
                               f"{label}: {len(accepted)} beats taken and {len(new)} frames "
                               f"closed, expected {count + 1} beats and one frame"):
                continue
            frame = new[0]
            bench.check(frame["inline_gate"] != before,
                        f"{label}: the marker announces gate {frame['inline_gate']}, as did "
                        f"the one before it, so a misplaced marker would not show")
            if accepted[-1][0] < released:
                held.append((count, before))

            # the stalled beats, then the marker, and nothing else
            expected = [gated_beat(bench, data, keep, tlast, before)
                        for _, data, keep, tlast in accepted]
            expected.append((gate_marker(frame), 0xFF, 0))
            seen = [(data, keep, tlast) for _, data, keep, tlast in log.beats[first_out:]]
            marker_cycle = next((cycle for cycle, data, keep, _ in log.beats[first_out:]
                                 if keep == 0xFF and data >> 62 == 2), None)
            bench.dut._log.info(f"{label}: stalled from cycle {stalled} to {released}, beats "
                                f"taken at {[cycle for cycle, *_ in accepted]}, marker of frame "
                                f"{frame['closed']} left at {marker_cycle}, gate {before} then "
                                f"{frame['inline_gate']}")
            bench.check(seen == expected,
                        f"{label}: output after the stall [{describe_beats(seen)}], expected "
                        f"[{describe_beats(expected)}] (data/keep/last), events with gate "
                        f"{before} and then the marker of gate {frame['inline_gate']}")

        # the block may hold s_axis during a stall, but it must take enough for the case
        bench.dut._log.info(f"closing beat taken during the stall (event beats ahead, gate "
                            f"before): {held}")
        bench.check(any(count >= 2 and before for count, before in held),
                    f"no closing beat taken during the stall behind two or more event beats "
                    f"and a gate other than 0 (event beats ahead, gate before: {held})")
        await bench.wait_commit(1 << config.COMMIT_FRAME)
        await check_registers(bench)


@pyuvm.test()
class test_marker_after_held_close_cases(FwTest):
    """FRAME_LEN 1 and m_axis.tready low for 6,000 cycles while the closing beat waits in the
    ingress slice and the frame path finishes. Rounds with up to three beats ahead of it, two
    closes in one beat, a disable or a reset while it is held, and a close accepted after the
    disable. The scoreboard checks that every marker follows its closing beat."""

    seed = 91
    max_cycles = 600_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        lanes = variant.lanes
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=1)
        regs["ZONE_ENABLE"] = (1 << variant.zones) - 1
        await prepare(bench, regs, table)
        stream = generator(bench, rng)
        cases = ["plain", "disable", "double", "double_disable", "ahead3", "reset", "plain",
                 "double", "disable_before_close"]
        for index, case in enumerate(cases):
            await bench.enable()
            bench.send(beats_of_words([stream.next_tag()] +
                                      [stream.event() for _ in range(2 * lanes - 1)], lanes))
            await bench.drain()
            before = len(bench.scoreboard.markers_out)
            bench.sink.pause = True
            await bench.cycles(4)

            # beats ahead of the closing beat, the closing beat and the beats behind it
            ahead = 3 if case == "ahead3" else rng.randrange(0, 3)
            words = [stream.event() for _ in range(ahead * lanes)]
            closes = 2 if case.startswith("double") and lanes == 2 else 1
            words += [stream.next_tag() for _ in range(closes)]
            if closes % lanes:
                words += [stream.event() for _ in range(lanes - closes % lanes)]
            words += [stream.event() for _ in range(3 * lanes)]
            if case == "disable_before_close":
                bench.send(beats_of_words(words[:ahead * lanes], lanes))
                await bench.cycles(20)
                await bench.enable(False)
                bench.send(beats_of_words(words[ahead * lanes:], lanes))
            else:
                bench.send(beats_of_words(words, lanes))
            await bench.cycles(6000)
            if "disable" in case and case != "disable_before_close":
                await bench.enable(False)
                await bench.cycles(100)
            if case == "reset":
                await bench.reset()
                bench.sink.pause = False
                await prepare(bench, regs, table)
                continue

            bench.sink.pause = False
            await bench.drain(limit=20_000)
            got = len(bench.scoreboard.markers_out) - before
            want = 0 if case == "disable_before_close" else closes
            bench.check(got == want, f"{case}: {got} markers, expected {want}")
            bench.dut._log.info(f"round {index} {case}: ahead {ahead}, closes {closes}, "
                                f"markers {got}")
            await bench.enable(False)
            await bench.drain()
        await check_registers(bench)
