import itertools

import cocotb
import numpy as np
import pyuvm

from env.configs import linear_ring_table, zone_edges
from model import config
from model.breathing import ModelGroup, Tap
from model.fw_model import OKAY
from model.geometry import transaxial_word
from phantom import pack_beats
from test_drain import StaggeredBlockEndTest
from test_frame import LATENCY_LIMIT, gate_ctrl
from test_model import HOST_PUSH
from test_trace import ENABLE_ALL, PRED_EN, LimitCheck

FRAMES = 100
RING_OFFSET = 100
RING_PITCH = 2
CIRCLE_RADIUS = 400
FRAME_ZONES = 0x3
BLOCK_LEN = 4
HOST_U_VALUE = 12345
LAGS = (1, 5, 9, 13, 17, 21, 25, 32)
U_TAPS = (2, 5)
NEGATED = (1, 3, 5, 7)
IDENTITY_SECTION = (1 << 16, 0, 0, 0, 0)

# the host goes on pushing up to this many cycles past the latency limit of the last frame,
# which covers the write in flight when the limit passes
WATCH_MARGIN = 64


class HostLoadTest(StaggeredBlockEndTest):
    """Host-sample contexts kept busy by the host behind one-tag frames. Zones 0 and 1 take
    their samples from the frame path, every other context is a host-sample context whose zone
    is disabled, so the markers and records do not depend on when a host sample is taken.
    Order 8, blocks of 4, H = 8 with PRED_EN, four identity sections, and m_axis.tready high.
    The stream is 100 frames of ten beats of random events (five events, one to a beat, in the
    clinical variant) and a beat with one tag, back to back. From the first beat on, the host writes HOST_Y and HOST_PUSH back to back, visiting
    the host-sample contexts in turn, until every marker has been presented or until the
    latency limit of the last frame has passed by WATCH_MARGIN cycles."""

    max_cycles = 400_000
    event_beats = 10
    per_context = 1
    retry = False

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        label = self.load_label()
        await self.host_load_setup()

        beats = self.tag_beat(0)
        for tag in range(1, FRAMES + 1):
            beats += pack_beats(self.random_events(), self.lanes) + self.tag_beat(tag)

        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        start = bench.cycle
        self.stopped = False
        self.host_stop = bench.cycle
        self.pushes = dict(written=0, taken=0, refused=0)
        self.send(beats)
        host = cocotb.start_soon(self.host())
        await self.watch(label)
        await host
        stop = self.host_stop

        closed = await self.finish(FRAMES)
        _, overflow, drop = await self.settle()
        limit = LimitCheck(bench, start)
        limit.check(bench, label)
        last_close = bench.model.close_cycles[-1]
        samples = [self.samples_at_close[c] for c in self.host_contexts()]
        self.log.info(f"{label}: {self.pushes['written']} pushes, {self.pushes['taken']} "
                      f"taken and {self.pushes['refused']} refused, host samples per context "
                      f"up to the last closing tag {samples}, last push {stop - last_close} "
                      f"cycles after it")
        self.check_latencies(label, limit)

        # the host must have reached every host-sample context and ended blocks in them
        bench.check(min(samples) >= 1 and sum(samples) >= 2 * BLOCK_LEN * len(samples),
                    f"{label}: host samples per context up to the last closing tag {samples}")
        bench.check(stop > last_close, f"{label}: the host stopped in cycle {stop}, before the "
                                       f"last closing tag in cycle {last_close}")
        self.check_closes(len(bench.scoreboard.markers_out), len(closed), limit, overflow, drop)

    def load_label(self):
        kind = ("sample", "samples") if self.retry else ("push", "pushes")
        count = "one" if self.per_context == 1 else str(self.per_context)
        return f"{count} {kind[self.per_context > 1]} per context in turn"

    def host_contexts(self):
        return [c for c in range(self.zones) if not (FRAME_ZONES >> c) & 1]

    # set-up

    async def host_load_setup(self):
        bench = self.bench
        self.table = linear_ring_table(self.sizes.rings, offset=RING_OFFSET, pitch=RING_PITCH)
        self.bounds, (self.low, self.high) = zone_edges(self.table, self.zones)
        await bench.load_ring_table(self.table)
        if self.zones == 16:
            for crystal in range(self.sizes.xtals):
                angle = 2 * np.pi * crystal / self.sizes.xtals
                x = int(round(CIRCLE_RADIUS * np.cos(angle)))
                y = int(round(CIRCLE_RADIUS * np.sin(angle)))
                await bench.write(config.XTAL_BASE + 4 * crystal, transaxial_word(x, y),
                                  expect=OKAY)

        regs = self.regs(FRAME_LEN=1, MIN_COUNT=1, SECTIONS=4,
                         GATE_CTRL=gate_ctrl(4, delay=7) | PRED_EN)
        await self.program(regs, coefs=list(IDENTITY_SECTION) * 4)

        taps = tuple(Tap(lag, src_u=index in U_TAPS, negate=index in NEGATED)
                     for index, lag in enumerate(LAGS))
        mask = (1 << self.zones) - 1
        group = ModelGroup(order=8, block_len=BLOCK_LEN, sigma0=0x1000, taps=taps,
                           host_sample=mask & ~FRAME_ZONES)
        await bench.write_many(group.registers())
        await bench.commit(1 << config.COMMIT_MODEL)

        await self.program(dict(ZONE_ENABLE=FRAME_ZONES))
        await bench.write("HOST_U", HOST_U_VALUE, expect=OKAY)
        await self.setup_trace(slots=1024)

    # host and watchdog

    async def host(self):
        """With retry a refused push is written again until it is taken, otherwise it counts
        as one of the pushes of its context."""
        bench = self.bench
        contexts = itertools.cycle(self.host_contexts())
        while not self.stopped:
            context = next(contexts)
            done = 0
            while done < self.per_context and not self.stopped:
                y = int(self.rng.integers(-(1 << 23), 1 << 23))
                await bench.write("HOST_Y", y & 0xFF_FFFF, expect=OKAY)
                resp = await bench.write("HOST_PUSH", HOST_PUSH | context)
                self.host_stop = bench.cycle
                self.pushes["written"] += 1
                self.pushes["taken" if resp == OKAY else "refused"] += 1
                if resp == OKAY or not self.retry:
                    done += 1

    async def watch(self, label):
        bench = self.bench
        closes = bench.model.close_cycles
        markers = bench.scoreboard.markers_out
        await bench.until(lambda: len(closes) >= FRAMES, self.max_cycles,
                          lambda: f"{label}: {len(closes)} of {FRAMES} frames closed, "
                                  f"{bench.port_state()}", step=16)
        self.samples_at_close = list(bench.model.breathing.host_samples)
        deadline = closes[-1] + LATENCY_LIMIT + WATCH_MARGIN
        while len(markers) < FRAMES and bench.cycle < deadline:
            await bench.cycles(1)
        self.stopped = True
        missing = FRAMES - len(markers)
        bench.check(not missing, f"{label}, watchdog: {missing} markers not presented "
                                 f"{bench.cycle - closes[-1]} cycles after the last closing "
                                 f"tag in cycle {closes[-1]}, while the host was pushing")


@pyuvm.test()
class test_latency_host_four_pushes(HostLoadTest):
    """Four pushes per context, contexts 2 and up in turn, a refused push counted as one of
    the four."""

    seed = 92
    per_context = 4


@pyuvm.test()
class test_latency_host_one_push(HostLoadTest):
    """One push per context, contexts 2 and up in turn, refused or not."""

    seed = 72


@pyuvm.test()
class test_latency_host_one_sample(HostLoadTest):
    """One host sample per context in turn, each push written again at once until it is
    taken, so the contexts take their samples in step and end their blocks in the same round
    of pushes."""

    seed = 73
    retry = True


@pyuvm.test()
class test_latency_host_four_samples(HostLoadTest):
    """Four host samples per context in turn, each push written again at once until it is
    taken, so every visit ends a block of its context."""

    seed = 201
    per_context = 4
    retry = True
