import dataclasses

import cocotb
import pyuvm
from cocotb.triggers import Lock

from model import config
from model.breathing import ModelGroup, Tap
from model.frame_path import MODE_EQUAL, MODE_FIXED, MODE_QUIESCENT, FramePath
from model.fw_model import OKAY, SLVERR
from phantom import coefficients
from test_counters import split_frames
from test_frame import gate_ctrl
from test_trace import ENABLE_ALL, TraceTest

TRACE_ONLY = 1 << config.CTRL_TRACE_ENABLE
COMMIT_FRAME = 1 << config.COMMIT_FRAME
COMMIT_MODEL = 1 << config.COMMIT_MODEL
POLL = 48
SETTLE = 64
IDLE_TAKE = 64
FORGET_ENABLE = 1 << 16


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

    # set-up

    def base_regs(self, **fields):
        regs = self.regs(FRAME_LEN=2, SECTIONS=2, BASELINE=4, MIN_COUNT=2, HYSTERESIS=10,
                         GATE_CTRL=gate_ctrl(4, reject=1, delay=2) | (1 << 9),
                         WINDOW_LEN=24, HIST_SHIFT=5, AMP_MIN=0xF000, AMP_MAX=0x0FFF,
                         QUIESCENT=0x4000)
        regs.update(fields)
        return regs

    async def prepare(self, group=None):
        bench = self.bench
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

    async def start(self, periods, rate=10.0, period=14.0):
        phantom = self.phantom(periods, int(self.rng.integers(1 << 16)), rate, period)
        await self.bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send(phantom.beats(self.lanes, single=0.1))
        return phantom

    # changes

    def frame_change(self):
        """A random frame-group change: gate count and mode, zones, zone map, weights,
        polarity and, at times, a new coefficient table."""
        rng = self.rng
        zones = self.zones
        mode = int(rng.choice([MODE_FIXED, MODE_EQUAL, MODE_QUIESCENT]))
        count = int(rng.integers(2, 9))
        regs = {"GATE_CTRL": gate_ctrl(count, reject=1, delay=2, mode=mode) | (1 << 9),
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
        only those that still take samples from the frame path, because the specification does
        not say when a context that owes the group and then turns idle takes it."""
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
            # a COMMIT read answered after a commit write that it overlaps confuses the
            # pending state of the register model, so reads and commits never overlap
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
        start = bench.cycle
        while bench.model.frame < frame:
            assert bench.cycle - start < limit, f"frame {bench.model.frame}, waiting for {frame}"
            await bench.cycles(8)

    async def finish_scan(self, minimum):
        frames = await self.finish(minimum)
        await self.settle()
        return frames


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
        phantom = self.phantom(2 * 24, 83, 10.0, 14.0)
        frames = split_frames(phantom.words)
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send_words(phantom.words[:1], single=0.0)
        done = []
        watcher = cocotb.start_soon(self.watch_commit(lambda: done))
        ending = []
        for index, words in enumerate(frames):
            if index >= 6 and not ending:
                await bench.wait_sent()
                enabled = bench.model.frame_cfg.zone_enable
                ending = [c.index for c in bench.model.breathing.contexts
                          if (enabled >> c.index) & 1 and c.count == c.group.block_len - 1]
                if ending:
                    await self.change_model_group(dataclasses.replace(group, order=5))
                    self.log.info(f"commit in frame {bench.model.frame}, the last of the block "
                                  f"of contexts {ending}; contexts owing {self.model_owed()}")
            self.send_words(words, single=0.0)
        await self.finish(20)
        done.append(True)
        await watcher
        await self.settle()
        assert ending, "no frame closed a block"
        assert not self.model_owed(), f"contexts {self.model_owed()} never took the group"


@pyuvm.test()
class test_commit_with_disable(ReconfigTest):
    """A model and a frame commit written together with a disable: the abandoned frame carries
    the frame group, every context turns idle and takes the model group, and both commits
    complete without another frame."""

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


@pyuvm.test()
class test_reconfig_random(ReconfigTest):
    """Use case 4 and DR-1: frame and model groups change at random frames under traffic
    with gaps and backpressure. Markers, tags and every trace record follow the model frame by
    frame, and COMMIT.MODEL is judged against the contexts that still owe the group."""

    seed = 81

    async def run(self):
        bench, rng = self.bench, self.rng
        await self.prepare()
        await self.start(periods=2 * 70)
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
        frames = await self.finish(60)
        done.append(True)
        await watcher
        await consumer
        await self.settle()
        kinds = [kind for kind, _, resp in self.commits if resp == OKAY]
        self.log.info(f"{len(frames)} frames, commits {self.commits}, {self.pending_reads} "
                      f"COMMIT reads judged")
        assert kinds.count("model") >= 3 and kinds.count("frame") >= 3, \
            f"too few accepted commits: {self.commits}"
        restarts = sum(1 for f in frames if f["restart"])
        assert restarts > 0, "no frame change reset a context"
