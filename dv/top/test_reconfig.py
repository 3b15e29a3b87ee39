import dataclasses
import os

import cocotb
import pyuvm
from cocotb.triggers import Lock, RisingEdge

from env.bench import FLAG_M_READY, FLAG_RST_N
from env.ports import read_int
from model import config
from model.breathing import Context, ModelGroup, Tap
from model.frame_path import (MODE_EQUAL, MODE_FIXED, MODE_QUIESCENT, REJECT_LEARNING,
                              FramePath)
from model.fw_model import CAPTURED, OKAY, SLVERR, WAITING
from phantom import coefficients
from test_counters import split_frames
from test_frame import gate_ctrl
from test_gating import prediction_model
from test_model import ModelBench
from test_trace import ENABLE_ALL, TraceTest, block_end_frames

TRACE_ONLY = 1 << config.CTRL_TRACE_ENABLE
COMMIT_FRAME = 1 << config.COMMIT_FRAME
COMMIT_MODEL = 1 << config.COMMIT_MODEL
POLL = 48
SETTLE = 64
IDLE_TAKE = 64
FORGET_ENABLE = 1 << 16
FRAME_TAGS = 2
PRED_EN = 1 << 9
AHEAD = 6
LEARN_WINDOW = 12

# latency budget steps ahead of the array and behind the prediction
FRONT_BUDGET = 40 + 90 + 100
GATE_BUDGET = 180
RESET_LAGS = (1, 2, 5, 9, 14, 20, 27, 32)
RESET_DELAY = 7
RESPONSE_HOLD = 24


def model_group(rng, zones, order=None, block_len=None):
    """A random legal model group: order, block length, taps, forgetting and sample source."""
    order = order or int(rng.integers(1, 9))
    taps = tuple(Tap(int(rng.integers(1, 9)), src_u=bool(rng.random() < 0.2),
                     negate=bool(rng.random() < 0.5)) for _ in range(8))
    forget = int(rng.integers(0xF000, 0x10000)) if rng.random() < 0.4 else 0
    ext = int(rng.integers(0, 1 << zones)) if zones == 16 else 0
    host = (1 << int(rng.integers(zones))) if rng.random() < 0.25 else 0
    return ModelGroup(order=order, block_len=block_len or int(rng.choice([4, 5, 8, 12])),
                      forget_enable=bool(forget), forget=forget, sigma0=0x100, taps=taps,
                      ext_source=ext, host_sample=host)


class ReconfigTest(TraceTest):
    frame_path_factory = FramePath
    gaps = 0.15
    backpressure = 0.15
    ready = 0.8
    max_cycles = 900_000

    def build_phase(self):
        # a suite seed other than 1 draws new stimulus, so seed 1 keeps the listed cases
        suite_seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        if suite_seed != 1:
            self.seed = self.seed + 1000 * suite_seed
        super().build_phase()

    # set-up

    def base_regs(self, **fields):
        regs = self.regs(FRAME_LEN=FRAME_TAGS, SECTIONS=2, BASELINE=4, MIN_COUNT=2, HYSTERESIS=10,
                         GATE_CTRL=gate_ctrl(4, reject=1, delay=2) | PRED_EN,
                         WINDOW_LEN=24, HIST_SHIFT=5, AMP_MIN=0xF000, AMP_MAX=0x0FFF,
                         QUIESCENT=0x4000)
        regs.update(fields)
        return regs

    def output_stalls(self, since, now):
        """Cycles after since, up to now, in which m_axis.tready was low. The count is kept
        from one call to the next, because the model asks at every beat."""
        trace = self.bench.flag_trace
        start, upto, count = getattr(self, "stall_count", (None, 0, 0))
        if start != since or upto > now:
            upto, count = since, 0
        for cycle in range(upto + 1, min(now, len(trace)) + 1):
            if not trace[cycle - 1] & FLAG_M_READY:
                count += 1
        self.stall_count = (since, max(upto, min(now, len(trace))), count)
        return count

    async def prepare(self, group=None):
        bench = self.bench
        self.log.info(f"stimulus seed {self.seed}")
        bench.model.output_stalls = self.output_stalls
        self.commits = []
        self.access = Lock()
        await self.load_transaxial()
        self.words = coefficients.quantize(coefficients.design("butter_low", 2))
        await self.program(self.base_regs(), commit=False)
        for rate_bin in range(4):
            await self.coefficients(rate_bin, self.words)
        await self.commit()
        self.group = group or model_group(self.rng, self.zones, order=3, block_len=8)
        await bench.write_many(self.group.registers())
        await bench.commit(COMMIT_MODEL)
        await self.setup_trace(slots=32)

    async def start(self, periods, rate=10.0, period=14.0, send=True, **extra):
        phantom = self.phantom(periods, int(self.rng.integers(1 << 16)), rate, period, **extra)
        await self.bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        if send:
            self.send(phantom.beats(self.lanes, single=0.1))
        return phantom

    async def feed(self, phantom, stop, minimum=0, start=0):
        """Send the scan from tag period start on, one period at a time and a few periods
        ahead of the open frame, until at least minimum frames have been sent and stop()
        holds. Returns the number of periods sent."""
        bench = self.bench
        periods = split_frames(phantom.words)
        if start == 0:
            self.send_words(phantom.words[:1])
        for sent in range(start, len(periods)):
            if sent >= FRAME_TAGS * minimum and stop():
                return sent
            while sent > FRAME_TAGS * bench.model.frame + AHEAD:
                await bench.cycles(16)
            self.send_words(periods[sent])
        self.log.info(f"the scan ran out after {len(periods)} tag periods")
        return len(periods)

    def commits_due(self):
        """No running context owes the model group and no frame commit waits for a frame."""
        frame_state = self.bench.model.pending[config.COMMIT_FRAME]
        return not self.model_owed(running_only=True) and frame_state not in (WAITING, CAPTURED)

    # changes

    def frame_change(self):
        """A random frame-group change: gate count and mode, zones, zone map, weights,
        polarity and, at times, a new coefficient table."""
        rng = self.rng
        zones = self.zones
        mode = int(rng.choice([MODE_FIXED, MODE_EQUAL, MODE_QUIESCENT]))
        count = int(rng.integers(2, 9))
        regs = {"GATE_CTRL": gate_ctrl(count, reject=1, delay=2, mode=mode) | PRED_EN,
                "ZONE_ENABLE": int(rng.integers(1, 1 << zones)),
                "POLARITY": int(rng.integers(0, 1 << zones))}
        for z in range(zones):
            lo, hi = self.bounds[z]
            shift = int(rng.integers(-40, 41))
            regs[f"ZONE_LO{z}"] = max(0, lo + shift)
            regs[f"ZONE_HI{z}"] = hi + shift
            regs[f"WEIGHT{z}"] = int(rng.integers(-16384, 16384)) & 0xFFFF
        return regs

    async def change_frame_group(self, regs, new_table=False):
        bench = self.bench
        await bench.wait_commit(COMMIT_FRAME, limit=40_000)
        await bench.write_many(regs)
        if new_table:
            kind = str(self.rng.choice(["butter_low", "cheby_low"]))
            words = coefficients.quantize(coefficients.design(kind, 2))
            await self.coefficients(0, words)
        async with self.access:
            resp = await bench.commit_frame(wait=False)
        self.commits.append(("frame", bench.model.frame, resp))
        self.log.info(f"cycle {bench.cycle}: frame commit in frame {bench.model.frame}, {resp}")
        return resp

    async def change_model_group(self, group):
        bench = self.bench
        await self.wait_model_taken()
        await bench.write_many(group.registers())
        async with self.access:
            resp = await bench.write("COMMIT", COMMIT_MODEL)
        self.commits.append(("model", bench.model.frame, resp))
        self.log.info(f"cycle {bench.cycle}: model commit in frame {bench.model.frame}, {resp}, "
                      f"order {group.order}, block {group.block_len}, contexts owing "
                      f"{self.model_owed()}")
        if resp == OKAY:
            self.group = group
        return resp

    # COMMIT.MODEL against the contexts of the model

    def model_owed(self, running_only=False):
        """Contexts of the model that have not taken the last model commit. With running_only,
        only frame-path contexts whose zone is on in the open frame of a running scan. The
        others take the group at a frame still on its way, or hold it open for host samples."""
        model = self.bench.model
        cfg = model.frame_cfg
        owed = []
        for context in model.breathing.contexts:
            if not context.committing:
                continue
            if running_only:
                host = (context.group.host_sample >> context.index) & 1
                enabled = cfg is not None and (cfg.zone_enable >> context.index) & 1
                if host or not enabled or not model.scanning:
                    continue
            owed.append(context.index)
        return owed

    def markers_out(self):
        bench = self.bench
        return len(bench.scoreboard.markers_out) >= len(bench.model.closed_frames)

    async def read_model_pending(self):
        """One read of COMMIT, judged by the contexts: pending while the model still owes a
        context the group, clear once every context has taken it and the markers of every
        closed frame have left."""
        bench = self.bench
        owed_before = self.model_owed()
        running_before = self.model_owed(running_only=True)
        value = await bench.read("COMMIT")
        if value is None:
            return None
        pending = bool(value & COMMIT_MODEL)
        owed = self.model_owed(running_only=True)
        if running_before and owed:
            bench.check(pending, f"frame {bench.model.frame}: COMMIT.MODEL reads 0 while "
                                 f"contexts {owed} have not reached their block end")
        elif not owed_before and self.quiet_since is not None and \
                bench.cycle - self.quiet_since > SETTLE:
            bench.check(not pending, f"frame {bench.model.frame}: COMMIT.MODEL reads 1 after "
                                     f"every context took the group and every marker left")
        self.pending_reads += 1
        return pending

    async def watch_commit(self, stop):
        self.quiet_since = None
        self.pending_reads = 0
        while not stop():
            if self.markers_out() and not self.model_owed():
                if self.quiet_since is None:
                    self.quiet_since = self.bench.cycle
            else:
                self.quiet_since = None
            # the read is judged by the contexts owed before and after it, so no commit may
            # land in between
            async with self.access:
                await self.read_model_pending()
            await self.bench.cycles(POLL)

    async def wait_model_taken(self, limit=200_000):
        bench = self.bench
        start = bench.cycle
        while True:
            value = await bench.read("COMMIT")
            if value is not None and not value & COMMIT_MODEL:
                return bench.cycle - start
            assert bench.cycle - start < limit, \
                f"COMMIT.MODEL pending for {limit} cycles, contexts owed {self.model_owed()}"
            await bench.cycles(POLL)

    async def wait_frame(self, frame, limit=400_000):
        bench = self.bench
        await bench.until(lambda: bench.model.frame >= frame, limit,
                          lambda: f"frame {bench.model.frame}, waiting for {frame}", step=8)

    async def finish_scan(self, minimum):
        frames = await self.finish(minimum)
        await self.settle()
        return frames

    # context state against the model

    def open_contexts(self):
        """Contexts that owe the model group while idle. The rules leave none, so any that
        shows up is logged and left out of the state comparison."""
        model = self.bench.model
        return [c.index for c in model.breathing.contexts
                if c.committing and model._context_idle(c.index)]

    async def check_contexts(self, label, reference=None):
        """Read [R | b], theta and the status word of every context and compare them with the
        model, or with reference[c] (a Context) where given. The frame path must be quiet."""
        bench = self.bench
        model = bench.model
        reader = ModelBench(bench)
        skipped = self.open_contexts()
        await bench.cycles(SETTLE)
        for context in model.breathing.contexts:
            index = context.index
            if index in skipped:
                continue
            want = reference[index] if reference and index in reference else context
            order = want.order
            rb, theta, status = await reader.read_state(index, order)
            want_rb = want.rb_matrix()
            want_status = want.count | (int(model._context_idle(index)) << 16)
            elements = [(i, j, int(rb[i, j]), int(want_rb[i, j])) for i in range(order)
                        for j in range(i, order + 1) if rb[i, j] != want_rb[i, j]]
            if theta != want.theta[:order] or status != want_status or elements:
                bench.error(f"{label}: context {index} (order {order}) theta {theta}, expected "
                            f"{want.theta[:order]}; status {status:#x}, expected "
                            f"{want_status:#x}; [R | b] (row, column, seen, expected) "
                            f"{elements[:4]}; model: {model.breathing.timeline(index)}")
        self.log.info(f"{label}: contexts checked against the "
                      f"{'reference' if reference else 'model'}, open cases {skipped} left out")

    def log_timelines(self):
        breathing = self.bench.model.breathing
        for context in breathing.contexts:
            self.log.info(f"context {context.index}: {breathing.timeline(context.index)}")


@pyuvm.test()
class test_commit_idle_contexts(ReconfigTest):
    """DR-3: a model commit with some zones disabled completes once the running contexts reach
    their block end, one with the block disabled completes at once, and a second commit is
    then accepted."""

    seed = 82

    async def run(self):
        bench, rng = self.bench, self.rng
        await self.prepare()
        half = (1 << (self.zones // 2)) - 1
        await self.change_frame_group({"ZONE_ENABLE": half})
        await bench.wait_commit(COMMIT_FRAME)
        await self.start(periods=2 * 30)
        done = []
        watcher = cocotb.start_soon(self.watch_commit(lambda: done))
        await self.wait_frame(5)
        resp = await self.change_model_group(model_group(rng, self.zones, order=4))
        assert resp == OKAY, "model commit refused"
        taken = await self.wait_model_taken()
        self.log.info(f"model commit with zones {half:#x} enabled taken after {taken} cycles")
        resp = await self.change_model_group(model_group(rng, self.zones, order=8))
        assert resp == OKAY, "second model commit refused"
        await self.finish(25)
        done.append(True)
        await watcher
        await self.check_contexts(f"scan with zones {half:#x} enabled")

        # the block disabled: every context idle
        await bench.write("CTRL", TRACE_ONLY, expect=OKAY)
        await self.wait_model_taken()
        await bench.write_many(model_group(rng, self.zones, order=2).registers())
        resp = await bench.write("COMMIT", COMMIT_MODEL)
        assert resp == OKAY, "model commit refused while disabled"
        await bench.cycles(IDLE_TAKE)
        value = await bench.read("COMMIT")
        bench.check(not value & COMMIT_MODEL,
                    f"COMMIT.MODEL still pending {IDLE_TAKE} cycles after a commit while disabled")
        resp = await bench.write("COMMIT", COMMIT_MODEL)
        bench.check(resp == OKAY, "a second model commit while disabled was refused")
        await self.settle()
        await self.check_contexts("two commits while disabled")
        self.log_timelines()


@pyuvm.test()
class test_commit_last_frame_of_block(ReconfigTest):
    """A model commit written while the frame that holds the last sample of a context's block
    is open: that context takes the group at this block end, the others at theirs."""

    seed = 83
    gaps = 0.0
    backpressure = 0.0

    async def run(self):
        bench, rng = self.bench, self.rng
        group = dataclasses.replace(model_group(rng, self.zones, order=3, block_len=5),
                                    host_sample=0)
        await self.prepare(group)
        phantom = self.phantom(2 * 24, self.seed, 10.0, 14.0)
        periods = split_frames(phantom.words)
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send_words(phantom.words[:1], single=0.0)
        done = []
        watcher = cocotb.start_soon(self.watch_commit(lambda: done))
        ending = []
        commit_frame = None
        for index, words in enumerate(periods):
            if index >= 6 and not ending:
                await bench.wait_sent()
                enabled = bench.model.frame_cfg.zone_enable
                ending = [c.index for c in bench.model.breathing.contexts
                          if (enabled >> c.index) & 1 and c.count == c.group.block_len - 1]
                if ending:
                    await self.change_model_group(dataclasses.replace(group, order=5))
                    commit_frame = bench.model.frame
                    self.log.info(f"commit in frame {commit_frame}, the last of the block "
                                  f"of contexts {ending}; contexts owing {self.model_owed()}")
            self.send_words(words, single=0.0)

            # stop once the frame of the commit has closed and look at every context
            if commit_frame is not None:
                await bench.wait_sent()
                if bench.model.frame > commit_frame:
                    await bench.drain()
                    owing = [c for c in ending if c in self.model_owed()]
                    assert not owing, f"contexts {owing} of the model kept owing the group"
                    await self.check_contexts(f"frame {commit_frame} closed, the block end "
                                              f"of contexts {ending}")
                    commit_frame = None
        await self.finish(20)
        done.append(True)
        await watcher
        await self.settle()
        assert ending, "no frame closed a block"
        assert not self.model_owed(), f"contexts {self.model_owed()} never took the group"
        await self.check_contexts("end of the scan")
        self.log_timelines()


@pyuvm.test()
class test_commit_with_disable(ReconfigTest):
    """A model and a frame commit written together, followed at once by a disable. The
    abandoned frame carries the frame group, so that commit completes without another frame.
    The contexts that owed the model group turn idle, and the commit is required to complete
    as the DR-3 fix intends, although the specification does not say when such a context
    takes the group, so their state is not compared."""

    seed = 84

    async def run(self):
        bench, rng = self.bench, self.rng
        await self.prepare()
        await self.start(periods=2 * 12)
        await self.wait_frame(6)
        await bench.write_many(self.frame_change())
        await bench.write_many(model_group(rng, self.zones).registers())
        resp = await bench.write("COMMIT", COMMIT_FRAME | COMMIT_MODEL)
        await bench.write("CTRL", TRACE_ONLY, expect=OKAY)
        assert resp == OKAY, "commit refused"
        frame_wait = await bench.wait_commit(COMMIT_FRAME, limit=6000)
        model_wait = await self.wait_model_taken(limit=6000)
        self.log.info(f"after the disable: frame commit {frame_wait}, model commit {model_wait} "
                      f"cycles")
        await bench.drain()
        await self.settle()
        await self.check_contexts("after the disable")
        self.log_timelines()


@pyuvm.test()
class test_commit_then_zone_off(ReconfigTest):
    """A model commit while every zone runs, then a frame commit that turns one zone off before
    its context reaches a block end. That context takes the group at the stamped frame with a
    full reset, COMMIT.MODEL clears once the other contexts reach their block ends, and the
    zone, turned on again, starts from the new group."""

    seed = 87
    backpressure = 0.0

    async def run(self):
        bench, rng = self.bench, self.rng
        group = dataclasses.replace(model_group(rng, self.zones, order=3, block_len=12),
                                    host_sample=0, ext_source=0)
        await self.prepare(group)
        phantom = await self.start(2 * 80, send=False)
        done = []
        watcher = cocotb.start_soon(self.watch_commit(lambda: done))
        sent = await self.feed(phantom, lambda: bench.model.frame >= 4)
        await self.wait_frame(4)

        # the commit, then the zone off in the next frame
        theta0 = tuple((i + 1) << 20 for i in range(8))
        new = dataclasses.replace(group, order=5, block_len=4, theta0=theta0)
        await self.change_model_group(new)
        zone = int(rng.integers(self.zones))
        assert zone in self.model_owed(running_only=True), \
            f"context {zone} does not owe the group: {self.model_owed()}"
        enables = ((1 << self.zones) - 1) & ~(1 << zone)
        await self.change_frame_group({"ZONE_ENABLE": enables})
        off = bench.model.frame + 1
        sent = await self.feed(phantom, lambda: bench.model.frame > off, start=sent)
        await bench.drain()
        context = bench.model.breathing.contexts[zone]
        assert not context.committing and context.order == 5 and context.count == 0, \
            f"context {zone} of the model after frame {off}: " \
            f"{bench.model.breathing.timeline(zone)}"
        await self.check_contexts(f"zone {zone} off from frame {off}")

        # the others take the group at their block ends, then the zone comes back
        sent = await self.feed(phantom, self.commits_due, start=sent)
        await self.wait_model_taken()
        await self.change_frame_group({"ZONE_ENABLE": (1 << self.zones) - 1})
        await self.feed(phantom, lambda: False, start=sent)
        await self.finish(60)
        done.append(True)
        await watcher
        await self.settle()
        await self.check_contexts("end of the scan")
        self.log_timelines()


@pyuvm.test()
class test_commit_outside_scan(ReconfigTest):
    """Two frame commits between scans: the first flips the polarity of one zone, the second
    restores it and flips another. Both contexts reset at the first frame of the next scan,
    and the others carry their state into it."""

    seed = 88
    backpressure = 0.0

    async def run(self):
        bench, rng = self.bench, self.rng
        group = dataclasses.replace(model_group(rng, self.zones, order=2, block_len=4),
                                    host_sample=0, ext_source=0)
        await self.prepare(group)
        phantom = await self.start(2 * 16, send=False)
        await self.feed(phantom, lambda: False)
        await self.finish(15)
        await bench.write("CTRL", TRACE_ONLY, expect=OKAY)

        # the two commits while disabled
        first, second = (int(z) for z in rng.choice(self.zones, 2, replace=False))
        polarity = bench.model.reg("POLARITY")
        await self.change_frame_group({"POLARITY": polarity ^ (1 << first)})
        await self.change_frame_group({"POLARITY": polarity ^ (1 << second)})
        await bench.wait_commit(COMMIT_FRAME)
        await self.check_contexts("between the scans")

        # the next scan
        opened = len(bench.model.frame_path.history)
        tags = len(split_frames(phantom.words)) + 1
        phantom = await self.start(2 * 16, send=False, start_tag=tags)
        await self.feed(phantom, lambda: False)
        frames = await self.finish_scan(30)
        restart = frames[opened]["restart"]
        assert restart == sorted((first, second)), \
            f"first frame of the second scan resets contexts {restart}, expected " \
            f"{sorted((first, second))}"
        assert not any(f["restart"] for f in frames[opened + 1:]), "a later frame reset a context"
        await self.check_contexts("end of the second scan")
        self.log_timelines()


@pyuvm.test()
class test_commits_back_to_back(ReconfigTest):
    """Frame and model commits as close as the pending rule allows: a frame commit, one
    written while it is pending (SLVERR), one as soon as it clears, a model commit in the next
    frame and another as soon as that one clears."""

    seed = 85
    backpressure = 0.0

    async def run(self):
        bench, rng = self.bench, self.rng
        group = dataclasses.replace(model_group(rng, self.zones, order=2, block_len=4),
                                    host_sample=0)
        await self.prepare(group)
        await self.start(periods=2 * 40)
        await self.wait_frame(4)
        regs = self.frame_change()
        await self.change_frame_group(regs)
        first = bench.model.frame
        resp = await bench.write("COMMIT", COMMIT_FRAME)
        assert resp == SLVERR, f"a frame commit while one is pending answered {resp}"
        await self.change_frame_group(self.frame_change())
        second = bench.model.frame
        await self.change_model_group(dataclasses.replace(group, order=3))
        await self.wait_frame(bench.model.frame + 1)
        await self.change_model_group(dataclasses.replace(group, order=4, block_len=5))
        self.log.info(f"frame commits in frames {first} and {second}; commits {self.commits}")
        accepted = [kind for kind, _, resp in self.commits if resp == OKAY]
        assert accepted.count("frame") == 2 and accepted.count("model") == 2, \
            f"commits refused: {self.commits}"
        await self.finish(30)
        await self.settle()
        await self.check_contexts("end of the scan")
        self.log_timelines()


@pyuvm.test()
class test_reconfig_random(ReconfigTest):
    """Use case 4 and DR-1: frame and model groups change at random frames under traffic
    with gaps and backpressure. Markers, tags and every trace record follow the model frame by
    frame, and COMMIT.MODEL is judged against the contexts that still owe the group."""

    seed = 81

    async def run(self):
        bench, rng = self.bench, self.rng
        await self.prepare()
        phantom = await self.start(2 * 160, send=False)
        changing = []
        feeder = cocotb.start_soon(self.feed(phantom, lambda: not changing and
                                             self.commits_due(), minimum=64))
        changing.append(True)
        done = []
        watcher = cocotb.start_soon(self.watch_commit(lambda: done))
        consumer = cocotb.start_soon(self.consume(every=400, stop=lambda: done))
        frame = 2
        while frame < 58:
            frame += int(rng.integers(2, 7))
            await self.wait_frame(frame)
            if rng.random() < 0.5:
                await self.change_model_group(model_group(rng, self.zones))
            else:
                await self.change_frame_group(self.frame_change(),
                                              new_table=rng.random() < 0.4)

        # traffic goes on until the last commits are due
        changing.clear()
        sent = await feeder
        frames = await self.finish(60)
        done.append(True)
        await watcher
        await consumer
        await self.settle()
        kinds = [kind for kind, _, resp in self.commits if resp == OKAY]
        self.log.info(f"{len(frames)} frames from {sent} tag periods, commits {self.commits}, "
                      f"{self.pending_reads} COMMIT reads judged")
        assert kinds.count("model") >= 3 and kinds.count("frame") >= 3, \
            f"too few accepted commits: {self.commits}"
        restarts = sum(1 for f in frames if f["restart"])
        assert restarts > 0, "no frame change reset a context"
        await self.check_contexts("end of the scan")
        self.log_timelines()


@pyuvm.test()
class test_commit_unaffected_zones(ReconfigTest):
    """A frame commit that flips the polarity and weight of one zone and changes the gate
    count. Only that zone's context resets, at the stamped frame, and every context ends
    where a run of its own samples without the commit (and, for the flipped zone, with a full
    reset at the stamped frame) ends."""

    seed = 86

    async def run(self):
        bench, rng = self.bench, self.rng
        group = dataclasses.replace(model_group(rng, self.zones, order=3, block_len=5),
                                    host_sample=0, ext_source=0)
        await self.prepare(group)
        await self.start(periods=2 * 36)
        await self.wait_frame(int(rng.integers(8, 13)))
        zone = int(rng.integers(self.zones))
        weight = bench.model.reg(f"WEIGHT{zone}")
        regs = {"POLARITY": bench.model.reg("POLARITY") ^ (1 << zone),
                f"WEIGHT{zone}": (-config.sext(weight, 16) // 2) & 0xFFFF,
                "GATE_CTRL": gate_ctrl(3, reject=1, delay=2) | PRED_EN}
        await self.change_frame_group(regs)
        stamped = bench.model.frame + 1
        frames = await self.finish_scan(30)

        # frame 0 carries the changes of the set-up commits
        restarts = [(f["closed"], f["restart"]) for f in frames[1:] if f["restart"]]
        assert restarts == [(stamped, [zone])], \
            f"frames with reset contexts {restarts}, expected zone {zone} at frame {stamped}"

        # each context's own samples, replayed without the commit
        reference = {}
        for context in range(self.zones):
            replay = Context(context, group)
            replay.record_updates = False
            valid = False
            for f in frames:
                if context == zone and f["closed"] == stamped:
                    replay.full_reset()
                valid = valid or f["cod"][context] is not None
                if valid and (f["zone_enable"] >> context) & 1:
                    replay.take(f["y"][context], 0)
            reference[context] = replay
            model = bench.model.breathing.contexts[context]
            bench.check(replay.theta == model.theta and replay.count == model.count,
                        f"context {context}: the model ends with theta {model.theta} after "
                        f"{model.count} samples, its replay with {replay.theta} after "
                        f"{replay.count}")
        await self.check_contexts(f"zone {zone} flipped at frame {stamped}", reference)
        self.log_timelines()


@pyuvm.test()
class test_learned_state_reset(ReconfigTest):
    """SR-4: equal-count gating with a full learning window and every context in mid-block.
    A frame commit changes the weight of one zone, a second changes nothing of learned state,
    and a third moves the lower edge of one zone and the upper edge of another into its
    neighbour. Each change clears the window and fully resets the contexts of the changed
    zones, history included, at the stamped frame, and no other context."""

    seed = 89
    gaps = 0.1
    backpressure = 0.1

    def base_regs(self, **fields):
        gate = gate_ctrl(4, reject=1, delay=2, mode=MODE_EQUAL) | PRED_EN
        return super().base_regs(GATE_CTRL=gate, WINDOW_LEN=LEARN_WINDOW, **fields)

    async def advance(self, frames):
        """Send the tag periods of the next frames and wait until the block has taken them,
        so that the open frame has no word yet."""
        for _ in range(frames * FRAME_TAGS):
            assert self.sent < len(self.periods), "the scan ran out"
            self.send_words(self.periods[self.sent])
            self.sent += 1
        await self.bench.wait_sent()

    def window_held(self):
        history = self.bench.model.frame_path.history
        return history[-1]["window"] if history else 0

    async def fill_window(self, limit=40):
        for _ in range(limit):
            if self.window_held() == LEARN_WINDOW:
                return
            await self.advance(1)
        raise AssertionError(f"the learning window holds {self.window_held()} frames after "
                             f"{limit} more frames")

    def positions(self, zones):
        """Samples in the block of each context when the frame after the open one starts."""
        length = self.group.block_len
        return {z: (self.bench.model.breathing.contexts[z].count + 1) % length for z in zones}

    async def commit_mid_block(self, regs, zones, label):
        """Wait until the contexts of zones will be at least two samples from either block
        boundary at the stamped frame, commit regs and close the stamped frame. Returns the
        stamped frame."""
        bench = self.bench
        length = self.group.block_len
        for _ in range(length):
            if all(2 <= p <= length - 2 for p in self.positions(zones).values()):
                break
            await self.advance(1)
        else:
            raise AssertionError(f"contexts {zones} never in mid-block together: "
                                 f"{self.positions(zones)}")
        positions = self.positions(zones)
        await self.change_frame_group(regs)
        stamped = (bench.model.frame + 1) & 0xFFFF
        self.log.info(f"{label}: commit in frame {bench.model.frame}, stamped frame {stamped}, "
                      f"samples in the block of contexts {positions}")
        await self.advance(2)
        await bench.drain()
        return stamped

    def frame_of(self, closed):
        found = [f for f in self.bench.model.frame_path.history if f["closed"] == closed]
        assert len(found) == 1, f"frame {closed} closed {len(found)} times"
        return found[0]

    def check_window(self, stamped, cleared):
        bench = self.bench
        before, after = self.frame_of((stamped - 1) & 0xFFFF), self.frame_of(stamped)
        bench.check(before["window"] == LEARN_WINDOW,
                    f"frame {stamped - 1}: window {before['window']} before the change, "
                    f"{LEARN_WINDOW} expected")
        if cleared:
            bench.check(after["window"] <= 1 and after["reject"] & REJECT_LEARNING,
                        f"frame {stamped}: window {after['window']}, flags {after['reject']:#x}"
                        f" after a change of learned state")
        else:
            bench.check(after["window"] == LEARN_WINDOW and not after["reject"] & REJECT_LEARNING,
                        f"frame {stamped}: window {after['window']}, flags {after['reject']:#x}"
                        f" after a change of no learned state")

    def check_reset(self, stamped, zones):
        """The model reset exactly zones at the stamped frame, each now holding the one sample
        of that frame and THETA0."""
        bench = self.bench
        restart = self.frame_of(stamped)["restart"]
        bench.check(restart == sorted(zones),
                    f"frame {stamped} resets contexts {restart}, expected {sorted(zones)}")
        for z in zones:
            context = bench.model.breathing.contexts[z]
            bench.check(context.count == 1 and context.theta == list(self.group.theta0),
                        f"context {z} after frame {stamped}: {context.count} samples, theta "
                        f"{context.theta}; {bench.model.breathing.timeline(z)}")

    def replay(self, frames, resets):
        """Each context run on its own samples with a full reset where resets (frame: zones)
        says. Returns the contexts and, for each reset, the samples its block held before."""
        references = {}
        held = {}
        for z in range(self.zones):
            replay = Context(z, self.group)
            replay.record_updates = False
            valid = False
            for f in frames:
                if z in resets.get(f["closed"], ()):
                    held[(f["closed"], z)] = replay.count
                    replay.full_reset()
                valid = valid or f["cod"][z] is not None
                if valid and (f["zone_enable"] >> z) & 1:
                    replay.take(f["y"][z], 0)
            references[z] = replay
        return references, held

    async def run(self):
        bench, rng, zones = self.bench, self.rng, self.zones
        theta0 = tuple(int(rng.integers(-1 << 22, 1 << 22)) for _ in range(8))
        group = dataclasses.replace(model_group(rng, zones, order=3, block_len=8),
                                    host_sample=0, ext_source=0, theta0=theta0)
        await self.prepare(group)
        phantom = await self.start(2 * 80, send=False)
        self.periods = split_frames(phantom.words)
        self.sent = 0
        self.send_words(phantom.words[:1])
        done = []
        consumer = cocotb.start_soon(self.consume(every=500, stop=lambda: done))

        # zones of the weight, the lower edge and the upper edge, which reaches into the next
        edge_zone = int(rng.integers(zones - 1))
        low_zone = int(rng.choice([z for z in range(zones)
                                   if z not in (edge_zone, edge_zone + 1)]))
        weight_zone = int(rng.choice([z for z in range(zones) if z not in (low_zone, edge_zone)]))

        # weight
        await self.fill_window()
        weight = bench.model.reg(f"WEIGHT{weight_zone}")
        changed = (config.sext(weight, 16) * 3 // 2 + 700) & 0xFFFF
        first = await self.commit_mid_block({f"WEIGHT{weight_zone}": changed}, [weight_zone],
                                            "weight")
        self.check_window(first, cleared=True)
        self.check_reset(first, [weight_zone])
        await self.check_contexts(f"weight of zone {weight_zone} changed at frame {first}")

        # the same values again, and entries above the zones in the clinical variant
        await self.fill_window()
        same = {f"WEIGHT{weight_zone}": changed, "HYSTERESIS": 25,
                f"ZONE_LO{low_zone}": bench.model.reg(f"ZONE_LO{low_zone}")}
        if zones < 16:
            same.update({f"WEIGHT{zones}": 0x1234, f"ZONE_LO{zones}": 5, f"ZONE_HI{zones}": 90})
        neutral = await self.commit_mid_block(same, [low_zone], "no learned state")
        self.check_window(neutral, cleared=False)
        restart = self.frame_of(neutral)["restart"]
        bench.check(not restart, f"frame {neutral} resets contexts {restart} after a commit "
                                 f"that changes no zone's entry")

        # zone edges
        await self.fill_window()
        lo, hi = self.bounds[low_zone]
        edge_lo, edge_hi = self.bounds[edge_zone]
        edges = {f"ZONE_LO{low_zone}": lo + (hi - lo) // 6,
                 f"ZONE_HI{edge_zone}": edge_hi + (edge_hi - edge_lo) // 6}
        third = await self.commit_mid_block(edges, [low_zone, edge_zone], "zone edges")
        self.check_window(third, cleared=True)
        self.check_reset(third, [low_zone, edge_zone])
        await self.check_contexts(f"lower edge of zone {low_zone} and upper edge of zone "
                                  f"{edge_zone} moved at frame {third}")

        # the scan goes on, then every context against its own replay
        await self.advance(12)
        frames = await self.finish(40)
        done.append(True)
        await consumer
        await self.settle()
        resets = {first: {weight_zone}, third: {low_zone, edge_zone}}
        later = [(f["closed"], f["restart"]) for f in frames[1:] if f["restart"]]
        assert later == [(first, [weight_zone]), (third, sorted((low_zone, edge_zone)))], \
            f"frames with reset contexts {later}"
        references, held = self.replay(frames, resets)
        for (frame, z), count in held.items():
            bench.check(0 < count < self.group.block_len,
                        f"context {z} held {count} samples when frame {frame} reset it, so the "
                        f"reset did not fall in mid-block")
        for z, replay in references.items():
            context = bench.model.breathing.contexts[z]
            bench.check(replay.theta == context.theta and replay.count == context.count,
                        f"context {z}: the model ends with theta {context.theta} after "
                        f"{context.count} samples, its replay with {replay.theta} after "
                        f"{replay.count}")
        await self.check_contexts("end of the scan", references)
        self.log_timelines()


@pyuvm.test()
class test_reset_mid_prediction(ReconfigTest):
    """CR-27: order 8 with eight taps at lags up to 32, blocks of 4 and H = 8. A run from reset
    gives the marker and record times of a frame that ends a block in most contexts. Then, in
    turn, a reset lands at each offset of a sweep after that frame's closing tag, through the
    array update and solve, the prediction, the marker and the record, and the block is
    configured again with a new THETA0 and runs the same events again. Registers read their
    reset values, and the scan after every reset equals the model from reset. A scan of new
    events follows the last reset."""

    seed = 90
    gaps = 0.0
    backpressure = 0.0
    ready = 1.0
    delay = (RESPONSE_HOLD, RESPONSE_HOLD)
    max_cycles = 1_500_000
    target = 3
    frame_count = 12

    def base_regs(self, **fields):
        gate = gate_ctrl(4, reject=1, delay=RESET_DELAY) | PRED_EN
        return super().base_regs(GATE_CTRL=gate, **fields)

    async def watch_bursts(self):
        """Cycles of the last data beat and of the response of every burst since the last
        reset."""
        dut = self.bench.dut
        rst_n, wvalid, wready, wlast, bvalid, bready = (
            dut.rst_n, dut.m_axi_wvalid, dut.m_axi_wready, dut.m_axi_wlast, dut.m_axi_bvalid,
            dut.m_axi_bready)
        while True:
            await RisingEdge(dut.clk)
            if not read_int(rst_n):
                self.burst_log = {"wlast": [], "b": []}
                continue
            cycle = self.bench.cycle
            if read_int(wvalid) and read_int(wready) and read_int(wlast):
                self.burst_log["wlast"].append(cycle)
            if read_int(bvalid) and read_int(bready):
                self.burst_log["b"].append(cycle)

    # one scan from reset

    async def check_theta(self, label):
        """Theta and the status word of every context against the model."""
        bench = self.bench
        model = bench.model
        reader = ModelBench(bench)
        await bench.cycles(SETTLE)
        for context in model.breathing.contexts:
            index, order = context.index, context.order
            _, theta, status = await reader.read_state(index, order, elements=False)
            want_status = context.count | (int(model._context_idle(index)) << 16)
            bench.check(theta == context.theta[:order] and status == want_status,
                        f"{label}: context {index} theta {theta}, status {status:#x}, expected "
                        f"{context.theta[:order]} and {want_status:#x}; model: "
                        f"{model.breathing.timeline(index)}")

    async def scan_to_target(self, label, stream_seed, full_check=False):
        """Tables, groups with a new THETA0 and ring, then the frames ahead of the target frame,
        drained and checked, then the target frame up to its closing tag and the first tag
        period of the frame after it. Returns the tag periods and the cycle in which the
        target frame's closing tag was accepted."""
        bench, rng = self.bench, self.rng
        theta0 = tuple(int(rng.integers(-1 << 22, 1 << 22)) for _ in range(8))
        group = dataclasses.replace(prediction_model(order=8, block_len=4, lags=RESET_LAGS),
                                    theta0=theta0)
        await bench.load_ring_table(self.table)
        await bench.load_padding()
        await self.prepare(group)
        if full_check:
            await self.check_contexts(f"{label}: configured")
        else:
            await self.check_theta(f"{label}: configured")

        phantom = self.phantom(FRAME_TAGS * self.frame_count, stream_seed, 10.0, 14.0)
        periods = split_frames(phantom.words)
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        head = FRAME_TAGS * self.target
        self.send_words(phantom.words[:1] + [w for p in periods[:head] for w in p], single=0.0)
        await bench.drain()
        closed = len(bench.model.closed_frames)
        assert closed == self.target, f"{label}: {closed} frames closed, {self.target} expected"
        await self.settle()
        await self.check_theta(f"{label}: {closed} frames out")

        self.send_words([w for p in periods[head:head + FRAME_TAGS + 1] for w in p], single=0.0)
        await bench.until(lambda: len(bench.model.close_cycles) > self.target, 20_000,
                          lambda: f"{label}: frame {self.target} never closed", step=1)
        return periods, bench.model.close_cycles[self.target]

    async def finish_scan_from(self, periods, label):
        bench = self.bench
        rest = periods[FRAME_TAGS * self.target + FRAME_TAGS + 1:]
        self.send_words([w for p in rest for w in p], single=0.0)
        frames = await self.finish(self.frame_count - 1)
        checked = self.checked_slots
        _, overflow, drop = await self.settle()
        checked = self.checked_slots - checked
        bench.check(overflow == 0 and drop == 0 and checked == len(frames),
                    f"{label}: {overflow} records lost, {drop} dropped, {checked} slots "
                    f"checked in memory for {len(frames)} frames")
        bench.check(bench.model.trace_produced == len(frames),
                    f"{label}: {bench.model.trace_produced} records for {len(frames)} frames")
        return frames

    # the reset

    async def check_reset_values(self, label):
        """Every register of the map, read right after reset. Where the model knows the value
        exactly it must be the reset value of the map."""
        bench = self.bench
        loose = []
        exact = 0
        for address in sorted(bench.model.regmap):
            register = bench.model.regmap[address]
            data, record = await bench.read_record(address)
            if not bench.check(record is not None and record.expect is not None,
                               f"{label}: read of {register.name} abandoned"):
                continue
            if not record.expect.exact:
                loose.append(register.name)
                continue
            exact += 1
            bench.check(data == register.reset,
                        f"{label}: {register.name} reads {data:#x} after reset, reset value "
                        f"{register.reset:#x}")
        bench.check(exact > len(loose), f"{label}: only {exact} registers exact after reset")
        return exact, loose

    async def reset_after(self, close, offset, phase):
        """Reset with its first low edge offset cycles after the closing tag, and check from
        the ports where it landed. Returns the measured offset."""
        bench = self.bench
        markers = bench.scoreboard.markers_out
        ring = bench.model.trace
        while bench.cycle < close + offset - 1:
            await RisingEdge(bench.clock)
        await bench.reset(int(self.rng.integers(1, 5)))
        edge = next(c for c in range(close + 1, bench.cycle + 1)
                    if not bench.flags_at(c) & FLAG_RST_N)
        landed = edge - close

        # the records checked before the reset, and where the reset fell
        for message in ring.errors:
            bench.error(message)
        left = [cycle for marker, cycle in markers if marker.close_cycle == close]
        record = ring.bursts[self.target] if len(ring.bursts) > self.target else None
        label = f"reset {landed} cycles after the closing tag ({phase})"
        if phase in ("frame path", "array", "prediction"):
            bench.check(not left, f"{label}: the marker had left in cycle {left}")
        elif phase == "record":
            bench.check(left and record is not None and record.resp is None,
                        f"{label}: marker out {left}, record issued "
                        f"{record is not None}, answered {record and record.resp}")
        exact, loose = await self.check_reset_values(label)
        await self.check_theta(f"{label}, before any write")
        self.log.info(f"{label}: marker {'out' if left else 'not out'}, record "
                      f"{'not issued' if record is None else 'issued'}, {exact} registers at "
                      f"their reset value, not exact in the model {loose}")
        return landed

    def sweep(self, latency, issue, last_beat, response):
        """(phase, offset) pairs from the latency budget, the prediction schedule and the
        times measured in the run from reset."""
        prediction = max(self.zones, 4) // 4 * 64 + 5
        array_end = latency - GATE_BUDGET - prediction
        points = [("frame path", 1), ("frame path", FRONT_BUDGET // 2)]
        points += [("array", FRONT_BUDGET + (array_end - FRONT_BUDGET) * k // 4)
                   for k in (1, 2, 3)]
        points += [("prediction", offset)
                   for offset in range(array_end, latency - 2, prediction // 2)]
        points += [("marker", latency - 1), ("marker", latency)]
        points += [("record", issue + 1), ("record", (issue + last_beat) // 2),
                   ("record", last_beat + (response - last_beat) // 2)]
        return points

    async def run(self):
        bench = self.bench
        self.burst_log = {"wlast": [], "b": []}
        cocotb.start_soon(self.watch_bursts())

        # the run from reset
        stream_seed = int(self.rng.integers(1 << 16))
        periods, close = await self.scan_to_target("run from reset", stream_seed)
        # The frames behind the target go in only after its record has been answered, as in
        # the runs with a reset, because they share the model array with it and move its marker.
        await bench.until(lambda: len(self.burst_log["b"]) > self.target, 20_000,
                          lambda: "run from reset: the target record was never answered", step=1)
        await self.finish_scan_from(periods, "run from reset")
        marker, out = bench.scoreboard.markers_out[self.target]
        frame = bench.model.frame_path.history[self.target]
        ended = block_end_frames(bench, marker.closed)
        assert marker.close_cycle == close, "markers out of order"
        assert 2 * len(ended) >= self.zones, \
            f"frame {marker.closed} ends a block in contexts {ended} only"
        assert frame.get("chat"), f"frame {marker.closed} predicts nothing: {frame.get('chat')}"
        burst = bench.model.trace.bursts[self.target]
        assert burst.frame == marker.closed, f"burst {self.target} holds frame {burst.frame}"
        latency = out - close
        issue = burst.aw_cycle - close
        last_beat = self.burst_log["wlast"][self.target] - close
        response = self.burst_log["b"][self.target] - close
        self.log.info(f"run from reset: frame {marker.closed} closed in cycle {close} and ended "
                      f"a block in contexts {ended}, marker after {latency} cycles, record "
                      f"issued after {issue}, last beat after {last_beat}, response after "
                      f"{response}")
        assert 0 < latency < issue < last_beat < response, "marker and record out of order"
        await bench.reset(int(self.rng.integers(1, 5)))
        await self.check_reset_values("reset after the run from reset")
        await self.check_theta("reset after the run from reset, before any write")

        # a reset at each offset, each after the same events with a new THETA0, so that the
        # marker and record times of the run from reset hold
        landed = []
        for phase, offset in self.sweep(latency, issue, last_beat, response):
            periods, close = await self.scan_to_target(f"before the reset at {offset}",
                                                       stream_seed)
            landed.append((phase, await self.reset_after(close, offset, phase)))

        periods, close = await self.scan_to_target("after the last reset",
                                                   int(self.rng.integers(1 << 16)),
                                                   full_check=True)
        await self.finish_scan_from(periods, "after the last reset")
        await self.check_contexts("end of the scan after the last reset")
        self.log.info(f"resets (phase, cycles after the closing tag): {landed}")
