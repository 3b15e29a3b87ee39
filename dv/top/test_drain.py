from bisect import bisect_left
from collections import Counter

import numpy as np
import pyuvm

from env.bench import FLAG_M_READY
from model import config
from model.breathing import ModelGroup, Tap
from model.config import FRAME_LIMIT
from model.frame_path import MODE_FIXED
from phantom import event_word, pack_beats, scripted_words, time_tag_word
from test_frame import LATENCY_LIMIT
from test_gating import gating_ctrl
from test_trace import LimitCheck, LimitWaitTest, ShortFrameTest, block_end_frames


@pyuvm.test()
class test_drain_after_block_end(ShortFrameTest):
    """A beat that closes two frames, the second of which ends a block in every context, and
    right behind it a second beat that closes two frames, at order 8 with blocks of 4, H = 8,
    eight taps with lags up to 32 and every zone, m_axis.tready high. The first rounds start
    with the stream drained, the later ones follow the round before at once. The clinical run
    sends each pair of tags as two consecutive one-tag beats, so it meets the frame limit
    instead of the drain. Every marker must leave within 4,096 cycles of its closing tag."""

    seed = 53
    rounds = 6
    drained_rounds = 3

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        await self.order8_setup(block_len=4)

        # frames 0 to 2 and the frame ahead of every round carry events in every zone, and
        # round r closes frames 4r + 2 to 4r + 5 with the block end at 4r + 3
        busy = {0, 1, 2} | {4 * r + 2 for r in range(self.rounds)}
        frames = [self.zone_events(self.rng.integers(4, 9, self.zones), [0] * self.zones)
                  if frame in busy else [] for frame in range(4 * self.rounds + 2)]
        words = scripted_words(self.table, frames, self.rng, frame_len=1)
        tags = [index for index, word in enumerate(words) if word >> 62 == 1]

        await self.start_scan()
        start = bench.cycle
        bench.scoreboard.latency_limit = LATENCY_LIMIT
        self.send(pack_beats(words[:tags[2] + 1], self.lanes))
        ends = []
        for round_index in range(self.rounds):
            end = 4 * round_index + 3
            ends.append(end)
            self.send(pack_beats(words[tags[end - 1] + 1:tags[end]], self.lanes))
            if round_index < self.drained_rounds:
                await bench.drain()
            self.send(self.tag_pair(words[tags[end]], words[tags[end + 1]])
                      + self.tag_pair(words[tags[end + 2]], words[tags[end + 3]]))
        closed = await self.finish(len(frames))
        _, overflow, drop = await self.settle()

        limit = LimitCheck(bench, start)
        limit.check(bench, "two closes after a block end")
        left = {marker.closed: (marker.close_cycle, cycle)
                for marker, cycle in bench.scoreboard.markers_out}
        latencies = [(out - close, frame) for frame, (close, out) in left.items()]
        worst = max(latencies)
        report = []
        for end in ends:
            ended = block_end_frames(bench, end)
            bench.check(len(ended) == self.zones,
                        f"frame {end} ends a block in contexts {ended} only")
            first_beat = left[end][0]
            second_beat = left[end + 2][0]
            block_left = left[end][1]
            report.append((end, first_beat, block_left, second_beat,
                           [left[frame][1] - left[frame][0] for frame in range(end - 1, end + 3)]))

            # the second beat waits until the block end has left
            if self.lanes == 2:
                waited = [cycle for cycle in limit.drain_waits
                          if first_beat < cycle < second_beat
                          and bench.flags_at(cycle) & FLAG_M_READY]
                bench.check(second_beat > block_left + 1 and waited,
                            f"round at frame {end}: second beat taken in cycle {second_beat}, "
                            f"the block end left in cycle {block_left}, {len(waited)} cycles "
                            f"held at the drain")
        self.log.info(f"two closes after a block end: (block end, first beat, block end left, "
                      f"second beat, latencies of frames end - 1 to end + 2) {report}")
        self.log.info(f"{len(latencies)} markers, largest latency {worst[0]} cycles (frame "
                      f"{worst[1]}), {limit.describe()}")
        bench.check(worst[0] <= LATENCY_LIMIT, f"largest marker latency {worst[0]} cycles")
        if self.lanes == 2:
            bench.check(limit.double_beats == 2 * self.rounds,
                        f"{limit.double_beats} beats closed two frames, {2 * self.rounds} sent")
        self.check_closes(len(left), len(closed), limit, overflow, drop)


@pyuvm.test()
class test_drain_staggered_block_ends(ShortFrameTest):
    """Every tag doubled from the scan start, at order 8 with blocks of 4, H = 8, eight taps
    with lags up to 32 and m_axis.tready high. Half of the zones get events from frame 1 and
    the other half from frame 3, so that from frame 4 on the second frame of every beat ends a
    block in half of the contexts. Without the drain rule the beat behind such a frame is taken
    while it is still in process, and its second frame waits for that block end and its own.
    Every marker must leave within 4,096 cycles of its closing tag. The clinical run sends
    each pair of tags as two consecutive one-tag beats."""

    seed = 60
    pairs = 24

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        await self.order8_setup(block_len=4)

        # the frame between the two tags of a beat is even and has no event
        starts = [1 + 2 * (zone % 2) for zone in range(self.zones)]
        frames = []
        for frame in range(2 * self.pairs - 1):
            counts = [int(self.rng.integers(4, 9)) if frame % 2 and frame >= start else 0
                      for start in starts]
            frames.append(self.zone_events(counts, [0] * self.zones) if any(counts) else [])
        words = scripted_words(self.table, frames, self.rng, frame_len=1)
        beats = []
        events = []
        first = None
        for word in words:
            if word >> 62 != 1:
                events.append(word)
            elif first is None:
                beats += pack_beats(events, self.lanes)
                events = []
                first = word
            else:
                beats += self.tag_pair(first, word)
                first = None

        await self.start_scan()
        start = bench.cycle
        self.send(beats)
        closed = await self.finish(len(frames))
        _, overflow, drop = await self.settle()

        limit = LimitCheck(bench, start)
        limit.check(bench, "staggered block ends")
        for frame in range(4, len(frames), 2):
            wanted = [zone for zone, begin in enumerate(starts)
                      if frame >= begin + 3 and (frame - begin + 1) % 4 == 0]
            ended = block_end_frames(bench, frame)
            bench.check(ended == wanted and wanted,
                        f"frame {frame} ends a block in contexts {ended}, the stimulus "
                        f"expects {wanted}")
        markers = bench.scoreboard.markers_out
        latencies = [(cycle - marker.close_cycle, marker.closed) for marker, cycle in markers]
        late = [pair for pair in latencies if pair[0] > LATENCY_LIMIT]
        worst = max(latencies)
        self.log.info(f"staggered block ends: {len(markers)} markers, largest latency "
                      f"{worst[0]} cycles (frame {worst[1]}), {len(late)} over {LATENCY_LIMIT}, "
                      f"{limit.describe()}")
        bench.check(not late, f"{len(late)} markers later than {LATENCY_LIMIT} cycles, "
                              f"(latency, frame) {late[:6]}")
        if self.lanes == 2:
            bench.check(limit.double_beats == self.pairs - 1 and
                        limit.drained_beats >= self.pairs - 2,
                        f"{limit.double_beats} beats closed two frames, the input was held at "
                        f"the drain behind {limit.drained_beats} of them")
        self.check_closes(len(markers), len(closed), limit, overflow, drop)


STAGGERED_LAGS = (1, 5, 9, 13, 17, 21, 25, 32)
STAGGERED_U_TAPS = (1, 4, 6)
STAGGERED_NEGATED = (0, 2, 5, 7)


class StaggeredBlockEndTest(ShortFrameTest):
    """One-tag frames at order 8 with blocks of 4, H = 8, eight taps at lags 1 to 32 of which
    three take u and four are negated, MIN_COUNT 1, every zone and m_axis.tready high. The
    contexts take their first valid cod in different frames, so their block ends fall in
    different frames, and a beat that closes one frame is followed by a beat that closes two.
    The clinical runs send each pair of tags as two consecutive one-tag beats."""

    async def staggered_setup(self):
        taps = tuple(Tap(lag, src_u=index in STAGGERED_U_TAPS, negate=index in STAGGERED_NEGATED)
                     for index, lag in enumerate(STAGGERED_LAGS))
        group = ModelGroup(order=8, block_len=4, sigma0=0x100, taps=taps,
                           ext_source=0xFFFF if self.zones == 16 else 0)
        if self.zones != 16:
            await self.bench.write("HOST_U", 1500, expect=0)
        await self.order8_setup(block_len=4, group=group, min_count=1)

    def tag_beat(self, tag):
        return pack_beats([time_tag_word(tag)], self.lanes)

    def random_events(self):
        # scaled so that a zone is hit as often in the clinical variant as with 16 zones
        count = 2 * self.event_beats * self.zones // 16
        rings = self.sizes.rings
        words = []
        for _ in range(count):
            ring_a, ring_b = (int(ring) for ring in self.rng.integers(0, rings, 2))
            xtal_a, xtal_b = (int(xtal) for xtal in self.rng.integers(0, 1024, 2))
            words.append(event_word(ring_a, xtal_a, ring_b, xtal_b,
                                    tof=int(self.rng.integers(-128, 128)),
                                    gate=int(self.rng.integers(0, 16)),
                                    reserved=int(self.rng.integers(0, 512))))
        return words

    def marker_latencies(self):
        """(latency, frame, place) of every marker, the latency counted from the cycle in which
        its closing beat was accepted to the cycle in which the marker was first presented.
        place is "single", "first" or "second" within the closing beat."""
        markers = self.bench.scoreboard.markers_out
        beat_closes = Counter(marker.close_cycle for marker, _ in markers)
        seen = Counter()
        latencies = []
        for marker, _ in markers:
            close = marker.close_cycle
            seen[close] += 1
            place = "single" if beat_closes[close] == 1 else ("first", "second")[seen[close] - 1]
            latencies.append((marker.presented - close, marker.closed, place))
        return latencies

    def check_latencies(self, label, limit):
        latencies = self.marker_latencies()
        late = [entry for entry in latencies if entry[0] > LATENCY_LIMIT]
        worst = max(latencies, default=(0, None, None))
        self.log.info(f"{label}: {len(latencies)} markers, largest latency {worst[0]} cycles "
                      f"(frame {worst[1]}, {worst[2]} close of its beat), {len(late)} over "
                      f"{LATENCY_LIMIT}, {limit.describe()}")
        if late:
            self.log.info(f"{label}: late markers (latency, frame, place) {late}")
        self.bench.check(not late, f"{len(late)} of {len(latencies)} markers later than "
                                   f"{LATENCY_LIMIT} cycles, largest {worst[0]} (frame "
                                   f"{worst[1]}, {worst[2]} close), (latency, frame, place) "
                                   f"{late[:8]}")
        return latencies


@pyuvm.test()
class test_latency_staggered_block_ends(StaggeredBlockEndTest):
    """Random events, rings and crystals uniform, in twelve rounds of event beats, a beat with
    one tag, event beats and a beat with two tags. The zones are hit at random, so the
    contexts end their blocks in different frames, and the three frames in process behind a
    beat with two tags carry the block ends of different contexts. Every marker must leave
    within 4,096 cycles of its closing beat, and the stream and records must equal the model."""

    seed = 61
    rounds = 12
    event_beats = 10

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        await self.staggered_setup()

        # the first tag opens the scan, so round r closes frame 3r - 1 alone and 3r, 3r + 1
        # in one beat
        beats = []
        tag = 0
        for _ in range(self.rounds):
            beats += pack_beats(self.random_events(), self.lanes)
            beats += self.tag_beat(tag)
            beats += pack_beats(self.random_events(), self.lanes)
            beats += self.tag_pair(time_tag_word(tag + 1), time_tag_word(tag + 2))
            tag += 3
        frame_count = 3 * self.rounds - 1

        await self.start_scan()
        start = bench.cycle
        self.send(beats)
        closed = await self.finish(frame_count)
        _, overflow, drop = await self.settle()

        limit = LimitCheck(bench, start)
        limit.check(bench, "random staggered block ends")
        ended = {frame: block_end_frames(bench, frame) for frame in range(frame_count)}
        rounds = [(frame, ended[frame], ended[frame + 1], ended[frame + 2])
                  for frame in range(2, frame_count - 2, 3)]
        staggered = [entry[0] for entry in rounds if all(entry[1:])]
        pattern = [(entry[0], *map(len, entry[1:])) for entry in rounds]
        self.log.info(f"random staggered block ends: (first frame, contexts ending a block in "
                      f"the single, first and second close) {pattern}, a block end in every "
                      f"frame of the rounds from frames {staggered}")

        # four clinical zones stagger only by chance, so the directed test carries that case
        if self.lanes == 2:
            bench.check(staggered, "no round had a block end in each of its three frames")
            bench.check(limit.double_beats == self.rounds,
                        f"{limit.double_beats} beats closed two frames, {self.rounds} sent")

        self.check_latencies("random staggered block ends", limit)
        self.check_closes(len(bench.scoreboard.markers_out), len(closed), limit, overflow, drop)


@pyuvm.test()
class test_latency_staggered_block_ends_directed(StaggeredBlockEndTest):
    """Directed block ends in three consecutive frames: the zones are split into three sets
    that get their first events in frames 0, 1 and 2, so from frame 3 on the sets end their
    blocks in frames 4r + 3, 4r + 4 and 4r + 5. Frame 4r + 3 is closed by a beat of its own
    and frames 4r + 4 and 4r + 5 by the next beat, and frame 4r + 6 by a beat of its own.
    The first rounds start with the stream drained, the later ones follow the round before at
    once. Every marker must leave within 4,096 cycles of its closing beat."""

    seed = 62
    rounds = 6
    drained_rounds = 3

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        await self.staggered_setup()

        # zone sets with their first valid cod in frames 0, 1 and 2
        sets = [list(map(int, zones)) for zones in np.array_split(np.arange(self.zones), 3)]
        first = {zone: index for index, zones in enumerate(sets) for zone in zones}
        frame_count = 3 + 4 * self.rounds
        frames = []
        for frame in range(frame_count):
            inner = frame >= 5 and frame % 4 == 1
            counts = [0 if inner or frame < first[zone] else int(self.rng.integers(1, 4))
                      for zone in range(self.zones)]
            frames.append(self.zone_events(counts, [0] * self.zones) if any(counts) else [])
        words = scripted_words(self.table, frames, self.rng, frame_len=1)
        tags = [index for index, word in enumerate(words) if word >> 62 == 1]

        def events(frame):
            return pack_beats(words[tags[frame] + 1:tags[frame + 1]], self.lanes)

        def single(frame):
            return events(frame) + pack_beats([words[tags[frame + 1]]], self.lanes)

        await self.start_scan()
        start = bench.cycle
        self.send(pack_beats([words[0]], self.lanes) + single(0) + single(1) + single(2))
        for round_index in range(self.rounds):
            end = 4 * round_index + 3
            if round_index < self.drained_rounds:
                await bench.drain()
            self.send(single(end) + events(end + 1)
                      + self.tag_pair(words[tags[end + 2]], words[tags[end + 3]])
                      + single(end + 3))
        closed = await self.finish(frame_count)
        _, overflow, drop = await self.settle()

        limit = LimitCheck(bench, start)
        limit.check(bench, "directed staggered block ends")
        left = {marker.closed: (marker.close_cycle, marker.presented)
                for marker, _ in bench.scoreboard.markers_out}
        report = []
        for round_index in range(self.rounds):
            end = 4 * round_index + 3
            for offset, zones in enumerate(sets + [[]]):
                ended = block_end_frames(bench, end + offset)
                bench.check(ended == zones,
                            f"frame {end + offset} ends a block in contexts {ended}, the "
                            f"stimulus expects {zones}")

            # the beat with two tags is taken while the frame ahead is in process
            pair_close = left[end + 1][0]
            bench.check(pair_close <= left[end][1],
                        f"frames {end + 1} and {end + 2} closed in cycle {pair_close}, after "
                        f"the marker of frame {end} was presented in cycle {left[end][1]}")
            report.append((end, [out - close for close, out in
                                 (left[frame] for frame in range(end, end + 4))]))
        self.log.info(f"directed staggered block ends: (frame 4r + 3, latencies of frames "
                      f"4r + 3 to 4r + 6) {report}")

        self.check_latencies("directed staggered block ends", limit)
        if self.lanes == 2:
            bench.check(limit.double_beats == self.rounds,
                        f"{limit.double_beats} beats closed two frames, {self.rounds} sent")
        self.check_closes(len(left), len(closed), limit, overflow, drop)


@pyuvm.test()
class test_drain_backpressure(ShortFrameTest):
    """One-tag frames at order 8 with H = 8 and every zone, about half of the tags doubled in
    one beat and the rest alone or beside events, under random m_axis backpressure of 15%, 40%
    and 70%. No beat may be taken while a frame is in process behind a beat that closed two
    frames. The clinical run sends each pair of tags as two consecutive one-tag beats and
    checks the frame limit only."""

    seed = 54
    seeded = True
    backpressure = 0.15
    phases = (0.15, 0.4, 0.7)
    tags = 24
    pair = 0.5

    def mixed_beats(self, words):
        """Each tag of the phantom after the first of the scan doubled with probability pair,
        tags renumbered to stay consecutive. A tag that stays single is packed with the events
        around it. Returns the beats and the tags doubled."""
        beats = []
        events = []
        tag = self.next_tag
        pairs = 0
        for word in words:
            if word >> 62 != 1:
                events.append(word)
                continue
            if tag and self.rng.random() < self.pair:
                beats += pack_beats(events, self.lanes, self.rng, 0.2)
                beats += self.tag_pair(time_tag_word(tag), time_tag_word(tag + 1))
                events = []
                tag += 2
                pairs += 1
            else:
                events.append(time_tag_word(tag))
                tag += 1
        self.next_tag = tag
        return beats + pack_beats(events, self.lanes, self.rng, 0.2), pairs

    @staticmethod
    def double_closes(beats):
        """Two-lane beats that carry two tags, none of them the tag that starts the scan."""
        return sum(1 for data, keep in beats
                   if keep == 0xFFFF and data >> 62 & 3 == 1 and data >> 126 == 1
                   and data & 0xFFFF_FFFF)

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        await self.order8_setup()
        await self.start_scan()
        start = bench.cycle
        self.next_tag = 0
        pairs = doubles = 0
        for phase, backpressure in enumerate(self.phases):
            bench.set_backpressure(backpressure)
            phantom = self.phantom_scan(self.tags, 54 + phase)
            beats, count = self.mixed_beats(phantom.words)
            pairs += count
            doubles += self.double_closes(beats)
            self.send(beats)
            await bench.wait_sent()
        frames = await self.finish(self.next_tag - 1)
        _, overflow, drop = await self.settle()
        stall = await bench.read("CNT_STALL")

        limit = LimitCheck(bench, start)
        limit.check(bench, "drain under backpressure")
        self.log.info(f"drain under backpressure: {pairs} tag pairs, {limit.describe()}, "
                      f"CNT_STALL {stall}, largest marker latency "
                      f"{bench.scoreboard.max_latency}")
        bench.check(stall >= len(limit.waits) + len(limit.drain_waits),
                    f"CNT_STALL {stall}, below the {len(limit.waits)} cycles held over the "
                    f"limit and {len(limit.drain_waits)} held at the drain")
        if self.lanes == 2:
            bench.check(limit.double_beats == doubles >= pairs,
                        f"{limit.double_beats} beats closed two frames, {doubles} sent with "
                        f"two tags for {pairs} tag pairs")
            bench.check(limit.drain_holds >= pairs // 2,
                        f"the input was held at the drain with m_axis.tready high behind "
                        f"only {limit.drain_holds} of {pairs} beats that closed two frames")

            # a beat that closed one frame drains nothing
            bench.check(limit.limit_beats >= pairs // 4,
                        f"only {limit.limit_beats} closing beats taken with a frame in process")
        else:
            bench.check(limit.limit_frames >= pairs,
                        f"only {limit.limit_frames} frames closed at the limit for {pairs} "
                        f"tag pairs")
        self.check_closes(len(bench.scoreboard.markers_out), len(frames), limit, overflow, drop)


class DrainWaitTest(LimitWaitTest):
    """Frames closed in pairs of tags, and a change that arrives while the input waits on the
    drain behind a beat that closed two frames. The clinical variant has no such beat, so it
    sends each pair as two consecutive one-tag beats and takes the change while the input waits
    at the frame limit behind them."""

    @property
    def hold(self):
        return "the drain" if self.lanes == 2 else "the frame limit"

    def scan_beats(self, count, seed):
        return self.paired_tags(self.phantom_scan(count, seed).words)

    def closes(self, count):
        return 2 * count - 2

    def frames_allowed(self):
        return FRAME_LIMIT if self.lanes == 1 else 0

    def waiting(self, cycle):
        """A beat waits in cycle behind a beat that closed two frames, with a frame in process
        but no more than FRAME_LIMIT, so that only the drain holds it."""
        if self.lanes == 1:
            return super().waiting(cycle)
        bench = self.bench
        log = bench.closing_wait_log
        index = bisect_left(log, cycle)
        if index == len(log) or log[index] != cycle:
            return False
        closes = bench.model.close_cycles
        last = bisect_left(closes, cycle)
        double = last >= 2 and closes[last - 1] == closes[last - 2]
        return double and 0 < bench.model.frames_in_process(cycle) <= FRAME_LIMIT

    def check_held(self, limit, pairs, label):
        """Held at the drain behind at least half of the pairs, or at the frame limit for half
        of the frames in the clinical variant."""
        bench = self.bench
        if self.lanes == 2:
            bench.check(limit.drained_beats >= pairs // 2,
                        f"{label}: held at the drain behind {limit.drained_beats} of "
                        f"{limit.double_beats} beats that closed two frames")
        else:
            bench.check(limit.limit_frames >= pairs,
                        f"{label}: only {limit.limit_frames} of {limit.frames} frames closed "
                        f"at the limit")


@pyuvm.test()
class test_drain_wait_disable(DrainWaitTest):
    """A disable while the input waits on the drain ends the scan at once. The frames in
    process still finish, the waiting beat is taken only once none is left, and a new scan of
    tag pairs follows."""

    seed = 55

    async def run(self):
        await self.disable_in_wait((16, 55), (12, 56), before=4)


@pyuvm.test()
class test_drain_wait_frame_commit(DrainWaitTest):
    """A frame commit while the input waits on the drain, with a new gate count, floor and
    thresholds. The next tag taken captures it, the frame that tag opens closes it, and every
    marker and record equals the model."""

    seed = 57

    async def run(self):
        bench = self.bench
        start = await self.send_scan(24, 57)
        change = dict(MIN_COUNT=4, GATE_CTRL=gating_ctrl(6, mode=MODE_FIXED, delay=7))
        for index, value in enumerate((-900, -300, 300, 900, 1500)):
            change[f"THRESHOLD{index}"] = value & 0xFFFF
        await bench.write_many(change)
        wait, effect = await self.write_in_wait("COMMIT", 1 << config.COMMIT_FRAME)
        frames = await self.finish(self.closes(24))
        await bench.wait_commit(1 << config.COMMIT_FRAME)
        _, overflow, drop = await self.settle()

        # the frame opened by the next tag taken is the first of the new group
        entry = bench.model.commit_log[-1]
        captured = entry["captured"]
        later = [marker for marker, _ in bench.scoreboard.markers_out
                 if captured is not None and marker.close_cycle > captured]
        self.log.info(f"frame commit in cycle {effect} during the wait from cycle {wait}: "
                      f"captured in cycle {captured}, closed in cycle {entry['closed']}, "
                      f"{len(later)} of {len(frames)} markers on the new group")
        bench.check(captured is not None and captured > effect and entry["closed"] is not None,
                    f"frame commit written in cycle {effect}: log {entry}")
        bench.check(len(later) >= 8, f"only {len(later)} frames closed on the new group")
        self.check_hold(start, 24, "frame commit")
        self.check_records(overflow, drop)


@pyuvm.test()
class test_drain_wait_model_commit(DrainWaitTest):
    """A model commit while the input waits on the drain, with a new order and block length.
    Every context takes it at a later block end or at the end of the scan, and the stream and
    records stay exact."""

    seed = 58

    async def run(self):
        await self.model_commit_in_wait(24, 58)


@pyuvm.test()
class test_drain_wait_reset(DrainWaitTest):
    """A reset while the input waits on the drain, a beat, a write and a read in the first
    cycle after it, and a new scan of tag pairs from the reset state."""

    seed = 59

    async def run(self):
        await self.reset_in_wait((16, 59), (12, 60))
