import itertools
import math
import random
from collections import Counter

import cocotb
import pyuvm

from env.bench import BenchError
from env.words import Beat, StreamGenerator, time_tag_word
from model import config
from model.breathing import ModelGroup, Tap
from model.fw_model import OKAY, SLVERR
from model.frame_path import FramePath
from phantom import zone_bounds
from test_frame import gate_ctrl
from test_stream import LATENCY_LIMIT, frames_long_enough, pair_stalls
from test_trace import PRED_EN, TraceTest

HOST_PUSH = 1 << config.HOST_PUSH_BIT
IDENTITY_SECTION = [1 << 16, 0, 0, 0, 0]
SECTIONS = 4
CIRCLE_RADIUS = 400
FRAMES = 15
FRAME_BEATS = 4300

# the watchdog polls every WATCHDOG_STEP cycles, well inside its margin
WATCHDOG_MARGIN = 64
WATCHDOG_STEP = 8


def host_model(host_sample):
    lags = (1, 5, 9, 13, 17, 21, 25, 32)
    taps = tuple(Tap(lag, src_u=i in (2, 5), negate=i % 2 == 1) for i, lag in enumerate(lags))
    return ModelGroup(order=8, block_len=4, sigma0=0x1000, host_sample=host_sample, taps=taps)


class HostReadyTest(TraceTest):
    """Frames of 4,300 beats at full rate with m_axis.tready high, zones 0 and 1 on the frame
    path and every other context taking host samples, pushed as fast as the register port
    takes them. Each marker may take at most one cycle of s_axis.tready and must leave within
    4,096 cycles of its closing tag."""

    ready = 1.0
    delay = (0, 6)
    frame_path_factory = FramePath
    max_cycles = 400_000
    pushes_per_context = 1

    async def run(self):
        bench = self.bench
        await self.setup_host_scan()
        contexts = list(range(2, self.zones))
        self.responses = Counter()
        self.stopped = False
        beats = self.scan_beats()

        await self.start_scan()
        bench.scoreboard.latency_limit = LATENCY_LIMIT
        first = bench.cycle
        host = cocotb.start_soon(self.host_load(contexts))
        bench.send(beats)
        try:
            await self.watch_markers(first)
        finally:
            self.stopped = True
        await host
        _, overflow, drop = await self.settle()
        last = bench.cycle
        self.check_rule(first, last, contexts)
        bench.check(overflow == 0 and drop == 0, f"{overflow} records lost, {drop} dropped")
        stall = await bench.read("CNT_STALL")
        bench.check(stall == 0, f"CNT_STALL = {stall} with frames of 4,096 cycles or more")

    # set-up

    async def setup_host_scan(self):
        bench = self.bench
        self.table = [100 + 2 * ring for ring in range(self.sizes.rings)]
        self.bounds, (self.low, self.high) = zone_bounds(self.table, self.zones)
        await bench.load_ring_table(self.table)
        await self.load_circle()

        regs = self.regs(FRAME_LEN=1, MIN_COUNT=1, SECTIONS=SECTIONS,
                         GATE_CTRL=gate_ctrl(4, delay=7) | PRED_EN)
        regs.pop("ZONE_ENABLE")
        await self.program(regs, commit=False)
        for rate_bin in range(config.RATE_BINS):
            await self.coefficients(rate_bin, IDENTITY_SECTION * SECTIONS)
        await self.commit()

        host_sample = ((1 << self.zones) - 1) & ~0x3
        await bench.write_many(host_model(host_sample).registers())
        await bench.commit(1 << config.COMMIT_MODEL)
        await self.program(dict(ZONE_ENABLE=0x3))
        await bench.write("HOST_U", 12345, expect=OKAY)
        await self.setup_trace(slots=32)

    async def load_circle(self):
        if self.zones != 16:
            return
        for crystal in range(1024):
            angle = 2 * math.pi * crystal / 1024
            x = round(CIRCLE_RADIUS * math.cos(angle))
            y = round(CIRCLE_RADIUS * math.sin(angle))
            await self.bench.write(config.XTAL_BASE + 4 * crystal,
                                   (x & 0xFFFF) | ((y & 0xFFFF) << 16), expect=OKAY)

    def scan_beats(self):
        """The opening tag, then every frame as FRAME_BEATS beats of events and a beat that
        carries its closing tag alone."""
        lanes = self.lanes
        stream = StreamGenerator(lanes, random.Random(self.seed), rings=self.sizes.rings)
        beats = [Beat([time_tag_word(0)] + [None] * (lanes - 1))]
        for frame in range(FRAMES):
            for _ in range(FRAME_BEATS):
                beats.append(Beat([stream.event(delayed=0) for _ in range(lanes)]))
            beats.append(Beat([time_tag_word(frame + 1)] + [None] * (lanes - 1)))
        for index in range(15, len(beats), 16):
            beats[index].tlast = 1
        return beats

    # host side

    async def host_load(self, contexts):
        """HOST_Y and HOST_PUSH back to back, pushes_per_context pushes to each context in
        turn. A push refused while the one before is pending counts as one of them."""
        bench = self.bench
        rng = random.Random(self.seed + 1)
        turns = itertools.cycle([c for c in contexts for _ in range(self.pushes_per_context)])
        for context in turns:
            if self.stopped:
                return
            await bench.write("HOST_Y", rng.getrandbits(24), expect=OKAY)
            resp = await bench.write("HOST_PUSH", HOST_PUSH | context)
            self.responses[resp] += 1

    # checks

    def figures(self, first, pending=None):
        bench = self.bench
        low = sum(1 for cycle in bench.stall_log if cycle >= first)
        markers = len(bench.scoreboard.markers_out)
        worst = bench.scoreboard.max_latency
        if pending is not None:
            worst = max(worst, bench.cycle - pending.close_cycle)
        blocks = [len(context.blocks) for context in bench.model.breathing.contexts]
        self.log.info(f"host load, {self.pushes_per_context} pushes per context: {low} cycles "
                      f"with s_axis.tvalid and m_axis.tready high and s_axis.tready low for "
                      f"{markers} markers inserted, largest marker latency {worst} cycles, "
                      f"pushes {self.responses[OKAY]} taken and {self.responses[SLVERR]} "
                      f"refused, block ends per context {blocks}")
        return low, markers, worst, blocks

    async def watch_markers(self, first):
        """Waits until the scan has left the block. The test ends with a failure once a marker
        is WATCHDOG_MARGIN cycles past the limit."""
        bench = self.bench
        while not bench.source.idle() or bench.scoreboard.pending():
            if bench.model.markers:
                oldest = bench.model.markers[0]
                late = bench.cycle - oldest.close_cycle
                if late > LATENCY_LIMIT + WATCHDOG_MARGIN:
                    self.figures(first, oldest)
                    bench.error(f"watchdog: marker of frame {oldest.closed} not presented "
                                f"{late} cycles after its closing tag in cycle "
                                f"{oldest.close_cycle} (limit {LATENCY_LIMIT}, margin "
                                f"{WATCHDOG_MARGIN})")
                    raise BenchError("marker watchdog")
            await bench.cycles(WATCHDOG_STEP)

    def check_rule(self, first, last, contexts):
        bench = self.bench
        low, markers, worst, blocks = self.figures(first)
        frames_long_enough(bench, bench.model.scan_start_cycle, first, last, "host load")
        bench.check(markers == FRAMES, f"{markers} markers, {FRAMES} frames closed")
        bench.check(low <= markers, f"s_axis.tready low in {low} cycles with s_axis.tvalid and "
                                    f"m_axis.tready high, for {markers} markers")
        pair_stalls(bench, first, last, "host load")
        bench.check(worst <= LATENCY_LIMIT, f"largest marker latency {worst} cycles")

        # the host kept the port full and every host-sample context ending blocks
        bench.check(self.responses[SLVERR] > 0, "no push was refused, so the host never "
                                                "pushed as fast as the port takes them")
        idle = [c for c in contexts if not blocks[c]]
        bench.check(not idle, f"contexts {idle} ended no block, block ends {blocks}")


@pyuvm.test()
class test_host_ready_one_push(HostReadyTest):
    """One push to each host-sample context in turn."""

    seed = 81
    pushes_per_context = 1


@pyuvm.test()
class test_host_ready_four_pushes(HostReadyTest):
    """Four pushes to each host-sample context in turn."""

    seed = 82
    pushes_per_context = 4
