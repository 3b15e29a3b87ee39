import pyuvm

from model.config import FRAME_LIMIT
from phantom import pack_beats, scripted_words, time_tag_word
from test_frame import FrameTest, gate_ctrl

SETTLE = 32
MARKER_GUARD = 2
FRAME_COUNTERS = ("CNT_LOW_ZONE", "CNT_REJECT")


def split_frames(words):
    """Per-frame word lists of a scripted stream (opening tag first), each ending with its
    closing tag."""
    frames, current = [], []
    for word in words[1:]:
        current.append(word)
        if word >> 62 == 1:
            frames.append(current)
            current = []
    return frames


class CounterTest(FrameTest):
    seeded = True
    max_cycles = 400_000

    def counter_regs(self):
        rng = self.rng
        enable = int(rng.integers(1, 1 << self.zones)) | 1
        regs = self.regs(FRAME_LEN=1, MIN_COUNT=int(rng.integers(2, 6)), BASELINE=1,
                         ZONE_ENABLE=enable, GATE_CTRL=gate_ctrl(4, reject=1),
                         AMP_MIN=(-300) & 0xFFFF, AMP_MAX=300)
        return regs

    def frame_events(self):
        """Zones empty, thin, dominated by delayed events or well filled, at random."""
        rng = self.rng
        counts = rng.choice([0, 1, 3, 12, 30], self.zones)
        delayed = [int(rng.integers(0, c + 3)) if rng.random() < 0.3 else 0 for c in counts]
        return self.zone_events(counts, delayed, spread=0.5)

    async def all_markers_out(self, limit=60_000):
        bench = self.bench
        await bench.until(
            lambda: len(bench.scoreboard.markers_out) >= len(bench.model.closed_frames), limit,
            lambda: f"{len(bench.scoreboard.markers_out)} of {len(bench.model.closed_frames)} "
                    f"markers", step=8)
        await bench.cycles(SETTLE)

    async def check_frame_counters(self, where):
        """Once every closed frame's marker has left and no later frame has closed, the frame
        counters hold exactly the model's tallies of those frames."""
        bench = self.bench
        closed = len(bench.model.closed_frames)
        for name in FRAME_COUNTERS:
            seen = await bench.read(name)
            wanted = bench.model._counter_value(name)
            bench.check(len(bench.model.closed_frames) == closed,
                        f"{where}: a frame closed while {name} was read, stimulus error")
            bench.check(seen == wanted, f"{where}: {name} reads {seen}, expected {wanted} after "
                                        f"{closed} frames (last frame "
                                        f"{self.describe_last()})")
        self.frame_checks += 1

    def describe_last(self):
        last = self.bench.model.frame_path.last
        if last is None:
            return "none"
        return (f"{last['closed']}: net counts {last['sum_w']}, below {last['below']}, "
                f"reject {last['reject']:04b}, amplitude {last['amplitude']}")


@pyuvm.test()
class test_frame_counters_exact(CounterTest):
    """CNT_LOW_ZONE and CNT_REJECT read exactly after every frame, mid-stream, with random
    gaps and output backpressure: each frame is followed by the first events of the next one,
    which are still flowing when the counters are read."""

    seed = 71
    gaps = 0.2
    backpressure = 0.2

    async def run(self):
        bench = self.bench
        self.frame_checks = 0
        await self.program(self.counter_regs())
        frames = [self.frame_events() for _ in range(36)]
        words = scripted_words(self.table, frames, self.rng, frame_len=1)
        chunks = split_frames(words)
        await bench.enable()
        self.send_words([words[0]])
        for index, chunk in enumerate(chunks):
            self.send_words(chunk, single=0.2)
            if index + 1 < len(chunks):
                following = chunks[index + 1]
                head = following[:len(following) // 2]
                chunks[index + 1] = following[len(head):]
                self.send_words(head, single=0.2)
            await bench.wait_sent()
            await self.all_markers_out()
            await self.check_frame_counters(f"frame {index}")
            if index == 17:
                await bench.wait_sent()
                await self.program(self.counter_regs())
        await self.finish(36)
        assert self.frame_checks == 36, f"{self.frame_checks} frame checks"
        low = bench.model._counter_value("CNT_LOW_ZONE")
        reject = bench.model._counter_value("CNT_REJECT")
        assert 0 < reject < 36 and low > 0, f"weak stimulus: {reject} rejects, {low} low zones"


@pyuvm.test()
class test_stall_count_exact(CounterTest):
    """CNT_STALL exactly: bursts of three closing tags in consecutive beats with m_axis.tready
    high, so the beats behind the second and third wait for a bank or for the frame limit.
    Every cycle with a beat presented and tready low behind a closing beat counts. A wait with
    more than one frame in process counts whatever else holds the input, and no marker leaves
    near the other waits, so none of them can be a marker's. CNT_LOW_ZONE and CNT_REJECT are
    checked after every burst as well."""

    seed = 72
    max_cycles = 300_000

    async def run(self):
        bench = self.bench
        self.frame_checks = 0
        await self.program(self.counter_regs())
        tag = 0
        await bench.enable()
        self.send([(time_tag_word(tag), 0xFF)])
        bursts = 12
        total_waits = 0
        for burst in range(bursts):
            words = scripted_words(self.table, [self.frame_events()], self.rng)[1:-1]
            tags = [time_tag_word(tag + i) for i in range(1, 4)]
            tag += 3
            waits_before = len(bench.closing_wait_log)
            markers_before = len(bench.scoreboard.markers_out)
            self.send(pack_beats(words, self.lanes, self.rng, 0.3)
                      + [(word, 0xFF) for word in tags]
                      + pack_beats(words[:6], self.lanes, self.rng, 0.3))
            await bench.wait_sent()
            await self.all_markers_out()
            waits = bench.closing_wait_log[waits_before:]
            total_waits += len(waits)
            marker_cycles = [cycle for _, cycle in bench.scoreboard.markers_out[markers_before:]]
            bank_waits = [w for w in waits if bench.model.frames_in_process(w) <= FRAME_LIMIT]
            near = [m for m in marker_cycles for w in bank_waits if abs(m - w) <= MARKER_GUARD]
            assert not near, f"burst {burst}: markers at cycles {near} left beside the bank " \
                             f"waits {bank_waits}, so the expected count is not exact"
            stall = await bench.read("CNT_STALL")
            bench.check(stall == len(bench.closing_wait_log),
                        f"burst {burst}: CNT_STALL reads {stall}, expected "
                        f"{len(bench.closing_wait_log)}: beats were held behind a closing beat "
                        f"in cycles {waits}, with m_axis.tready high and no marker near")
            await self.check_frame_counters(f"burst {burst}")
        await self.finish(bursts * 3)
        self.log.info(f"{total_waits} cycles held behind a closing beat in {bursts} bursts")
        assert total_waits >= bursts, f"only {total_waits} bank waits in {bursts} bursts"
