import copy
import random
from dataclasses import dataclass

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from env.uvm import FwTest
from env.words import Beat, time_tag_word
from model import config
from model.breathing import (MAX_ORDER, PLANT_THETA, WINDOW_STATUS, WINDOW_THETA, ModelGroup,
                             Tap, element_offset, join_element, lstsq_theta, plant_group,
                             plant_samples, relative_error, scale, theta_float, wrap)
from model.frame_path import FramePath, decode_marker
from model.fw_model import OKAY, SLVERR, FwModel
from model.trace import describe_difference
from phantom import scripted_words
from test_counters import split_frames
from test_frame import WEIGHT_ONE, gate_ctrl
from test_trace import ENABLE_ALL, TraceTest

# plant samples carry 2^12 LSB per plant unit, so sigma0 = 1 is SIGMA0 = 2^20 and the
# largest plant output (about 40) stays far inside the 24-bit host sample
UNIT = 1 << 12
LSTSQ_LIMIT = 1e-3
CONVERGED_LIMIT = 0.01
CONVERGED_BLOCK = 20
PUSH_LIMIT = 2_000
HOST_PUSH = 1 << config.HOST_PUSH_BIT


def window(context, offset):
    return config.MODEL_BASE + config.MODEL_STRIDE * context + offset


class ModelBench:
    """Host-sample access to the model contexts, checked against the bit-exact model that the
    register model keeps (bench.model.breathing)."""

    def __init__(self, bench):
        self.bench = bench
        self.block = bench.model.breathing
        self.lstsq_worst = 0.0
        self.norm_worst = 0.0
        self.rows_checked = 0
        self.blocks_checked = 0
        self.failed = False

    def fail(self, message):
        self.failed = True
        self.bench.error(message)

    async def program(self, group, expect_idle=True):
        for name, value in group.registers().items():
            resp = await self.bench.write(name, value)
            if resp != OKAY:
                self.fail(f"model group write {name} <= {value:#x} refused ({resp})")
                return False
        resp = await self.bench.write("COMMIT", 1 << config.COMMIT_MODEL)
        if resp != OKAY:
            self.fail(f"COMMIT.MODEL refused ({resp})")
            return False
        if expect_idle:
            return await self.wait_commit()
        return True

    async def wait_commit(self, limit=config.MODEL_SETTLE):
        start = self.bench.cycle
        while self.bench.cycle - start <= limit:
            if not await self.bench.read("COMMIT") & (1 << config.COMMIT_MODEL):
                return True
            await ClockCycles(self.bench.clock, 8)
        self.fail(f"COMMIT.MODEL still pending {limit} cycles after a commit that every "
                  f"context takes at once")
        return False

    async def push(self, context, y, u):
        bench = self.bench
        await bench.write("HOST_Y", y & 0xFF_FFFF, expect=OKAY)
        await bench.write("HOST_U", u & 0xFF_FFFF, expect=OKAY)
        resp = await bench.write("HOST_PUSH", HOST_PUSH | context)
        if resp != OKAY:
            self.fail(f"push to context {context} refused ({resp})")
            return False
        start = bench.cycle
        while await bench.read("HOST_PUSH") & HOST_PUSH:
            if bench.cycle - start > PUSH_LIMIT:
                self.fail(f"HOST_PUSH still pending {PUSH_LIMIT} cycles after a push to "
                          f"context {context}")
                return False
        return True

    async def read_element(self, context, row, column):
        offset = element_offset(row, column)
        low = await self.bench.read(window(context, offset))
        high = await self.bench.read(window(context, offset + 4))
        return join_element(low, high)

    async def read_state(self, context, order, elements=True):
        rb = np.zeros((order, order + 1), dtype=object)
        if elements:
            for i in range(order):
                for j in range(i, order):
                    rb[i, j] = await self.read_element(context, i, j)
                rb[i, order] = await self.read_element(context, i, MAX_ORDER)
        theta = [wrap(await self.bench.read(window(context, WINDOW_THETA + 4 * i)), 32)
                 for i in range(order)]
        status = await self.bench.read(window(context, WINDOW_STATUS))
        return rb, theta, status

    async def settled_state(self, context, elements=True):
        """Read the context until it equals the model, at most MODEL_SETTLE cycles. Returns
        the last read and whether it matched."""
        model = self.block.contexts[context]
        order = model.order
        want_rb = model.rb_matrix()
        want_theta = model.theta[:order]
        start = self.bench.cycle
        while True:
            rb, theta, status = await self.read_state(context, order, elements)
            same = (theta == want_theta and status & 0x7FF == model.count
                    and (not elements or (rb == want_rb).all()))
            if same or self.bench.cycle - start > config.MODEL_SETTLE:
                return rb, theta, status, same
            await ClockCycles(self.bench.clock, 32)

    async def take(self, context, y, u, read_rows=False, previous=None):
        """Push one sample, compare theta (and [R | b] when read_rows) with the model, and
        check the norm growth of the row from the read-back. Returns the read-back [R | b]."""
        model = self.block.contexts[context]
        updates = len(model.updates)
        blocks = len(model.blocks)
        if not await self.push(context, y, u):
            return None
        if len(model.blocks) == blocks and not read_rows:
            return None
        rb, theta, status, same = await self.settled_state(context, elements=read_rows)
        if not same:
            self.fail(self.describe(context, y, u, rb, theta, status, read_rows))
            return rb
        ended = len(model.blocks) > blocks
        if read_rows:
            self.rows_checked += 1
            # the row that ends a block is followed by the reset, so only earlier rows show
            # their update in the read-back
            if previous is not None and len(model.updates) > updates and not ended:
                self.check_norm(context, previous, rb, model.updates[-1])
        if ended and model.theta == model.blocks[-1].theta:
            self.check_block(model.blocks[-1], theta)
        return rb

    def describe(self, context, y, u, rb, theta, status, read_rows):
        model = self.block.contexts[context]
        text = (f"context {context}, sample {model.count} of block {len(model.blocks)} "
                f"(y {y}, u {u}, order {model.order}, N {model.group.block_len}): theta read "
                f"{theta}, model {model.theta[:model.order]}; status {status:#x}, model count "
                f"{model.count}")
        if read_rows:
            want = model.rb_matrix()
            diff = [(i, j, rb[i, j], want[i, j]) for i in range(want.shape[0])
                    for j in range(want.shape[1]) if rb[i, j] != want[i, j]]
            text += f"; [R|b] (row, col, read, model) {diff[:4]}"
        return text

    def check_norm(self, context, previous, rb, update):
        model = self.block.contexts[context]
        stored = previous
        if model.group.forget_enable:
            stored = np.vectorize(lambda v: scale(int(v), model.group.forget),
                                  otypes=[object])(previous)
        stored2 = int(sum(int(v) ** 2 for v in stored.flat))
        after2 = int(sum(int(v) ** 2 for v in rb.flat))
        error = after2 + update.residual ** 2 - stored2 - update.row_norm2
        exact = stored2 + update.row_norm2
        bound = exact / (1 << 20) + 2 * (update.order + 1) * (update.order + 2) * exact ** 0.5
        self.norm_worst = max(self.norm_worst, abs(error) / bound)
        if abs(error) > bound:
            self.fail(f"context {context}: squared norm of [R|b] off by {error} after the row "
                      f"{update.row}, bound {bound:.0f}")

    def check_block(self, record, theta):
        n = record.order
        self.blocks_checked += 1
        if record.pivot_low:
            return
        error = relative_error(theta_float(theta), lstsq_theta(record, UNIT))
        self.lstsq_worst = max(self.lstsq_worst, error)
        if error > LSTSQ_LIMIT:
            self.fail(f"context {record.context} block {self.blocks_checked}: theta "
                      f"{theta_float(theta)} is {error:.2e} from lstsq "
                      f"{lstsq_theta(record, UNIT)} (order {n})")

    def report(self, label):
        self.bench.dut._log.info(
            f"{label}: {self.blocks_checked} blocks, {self.rows_checked} rows read back, worst "
            f"lstsq relative error {self.lstsq_worst:.2e} (limit {LSTSQ_LIMIT}), worst norm "
            f"error {self.norm_worst:.3f} of its bound")


async def run_plant(models, context, block_len, noise, sigma0=1.0, blocks=CONVERGED_BLOCK,
                    rows_read=2, seed=1):
    """The reference plant through the host sample port. Returns the theta read after each
    block, in plant units."""
    bench = models.bench
    group = plant_group(block_len, sigma0, UNIT, host_sample=1 << context)
    if not await models.program(group):
        return []
    ys, us = plant_samples(block_len * blocks, UNIT, noise, np.random.default_rng(seed))
    estimates = []
    previous = None
    model = models.block.contexts[context]
    for index, (y, u) in enumerate(zip(ys, us)):
        read_rows = index < rows_read * block_len
        if read_rows and previous is None:
            previous, _, _, _ = await models.settled_state(context)
        blocks_before = len(model.blocks)
        rb = await models.take(context, y, u, read_rows, previous)
        if models.failed:
            return estimates
        previous = rb if read_rows else None
        if len(model.blocks) > blocks_before:
            estimates.append(theta_float(model.theta[:4]))
    bench.dut._log.info(f"plant N={block_len} noise {noise} sigma0 {sigma0}: theta after block "
                        f"{len(estimates)} {estimates[-1] if estimates else None}")
    return estimates


@pyuvm.test()
class test_plant_noiseless(FwTest):
    seed = 41
    max_cycles = 2_000_000

    async def body(self, bench):
        models = ModelBench(bench)
        for block_len in (5, 10, 15):
            estimates = await run_plant(models, 0, block_len, 0.0)
            if models.failed:
                break
            error = relative_error(estimates[CONVERGED_BLOCK - 1], PLANT_THETA)
            bench.dut._log.info(f"N={block_len}: block {CONVERGED_BLOCK} estimate is "
                                f"{error:.2e} from theta (limit {CONVERGED_LIMIT})")
            bench.check(error <= CONVERGED_LIMIT,
                        f"noiseless plant, N={block_len}: block {CONVERGED_BLOCK} estimate "
                        f"{estimates[CONVERGED_BLOCK - 1]} is {error:.2e} from {PLANT_THETA}")
        models.report("noiseless plant")


@pyuvm.test()
class test_plant_noise(FwTest):
    seed = 42
    max_cycles = 2_000_000

    async def body(self, bench):
        models = ModelBench(bench)
        for block_len in (5, 10, 15):
            estimates = await run_plant(models, 0, block_len, 0.5, blocks=12, rows_read=1,
                                        seed=block_len)
            if models.failed:
                break
            bench.dut._log.info(f"N={block_len}, noise variance 0.5: last estimate "
                                f"{estimates[-1]} is {relative_error(estimates[-1], PLANT_THETA):.2e}"
                                f" from theta (reported, not required)")
        models.report("plant with noise")


@pyuvm.test()
class test_sigma0_convention(FwTest):
    """The reset matrix is sigma0 I and the right-hand side sigma0 theta_prev, at sigma0 = 1
    and 8 plant units, each against lstsq of the augmented block system."""

    seed = 43
    max_cycles = 1_000_000

    async def body(self, bench):
        models = ModelBench(bench)
        for sigma0 in (1.0, 8.0):
            await run_plant(models, 1 % bench.variant.zones, 10, 0.0, sigma0=sigma0, blocks=4,
                            rows_read=1)
            if models.failed:
                break
            context = 1 % bench.variant.zones
            model = models.block.contexts[context]
            rb, theta, _, same = await models.settled_state(context)
            sigma0_lsb = model.group.sigma0
            expected_b = [(sigma0_lsb * t + (1 << 23)) >> 24 for t in theta]
            diagonal = [rb[i, i] for i in range(4)]
            bench.check(same and diagonal == [sigma0_lsb] * 4
                        and list(rb[:, 4]) == expected_b,
                        f"sigma0 {sigma0}: reset [R|b] diagonal {diagonal}, b {list(rb[:, 4])}, "
                        f"expected {sigma0_lsb} and {expected_b}")
        models.report("sigma0 convention")


@pyuvm.test()
class test_random_orders(FwTest):
    """Random orders, taps and block lengths, forgetting on and off, with every host context
    fed in an interleaved order."""

    seed = 44
    max_cycles = 2_000_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        models = ModelBench(bench)
        contexts = list(range(min(bench.variant.zones, 4)))
        for trial in range(3):
            order = rng.randrange(1, MAX_ORDER + 1)
            taps = tuple(Tap(rng.randrange(1, 33), bool(rng.getrandbits(1)),
                             bool(rng.getrandbits(1))) for _ in range(order))
            group = ModelGroup(order=order, block_len=rng.randrange(4, 13),
                               forget_enable=trial == 1, forget=rng.randrange(60000, 65536),
                               sigma0=rng.randrange(1 << 12, 1 << 24),
                               taps=taps + (Tap(lag=1),) * (MAX_ORDER - order),
                               theta0=tuple(rng.randrange(-(1 << 25), 1 << 25)
                                            for _ in range(MAX_ORDER)),
                               host_sample=sum(1 << c for c in contexts))
            if not await models.program(group):
                break
            previous = {c: (await models.settled_state(c))[0] for c in contexts}
            schedule = [c for c in contexts for _ in range(3 * group.block_len)]
            rng.shuffle(schedule)
            for context in schedule:
                y = int(rng.gauss(0, 1 << 18))
                u = int(rng.gauss(0, 1 << 18))
                previous[context] = await models.take(context, y, u, True, previous[context])
                if models.failed:
                    break
            bench.dut._log.info(f"trial {trial}: order {order}, N {group.block_len}, "
                                f"forgetting {group.forget_enable}")
            if models.failed:
                break
        models.report("random orders")


@pyuvm.test()
class test_breath_hold(FwTest):
    """A zero input leaves the u column without data, so its solve pivot stays at sigma0,
    below a floor of 1.25 sigma0 that the excited blocks clear: theta is kept, and the flag,
    counter and interrupt are raised."""

    seed = 45
    max_cycles = 1_000_000

    async def body(self, bench):
        models = ModelBench(bench)
        context = 0
        block_len = 10
        await bench.write("IRQ_ENABLE", 1 << config.IRQ_PIVOT, expect=OKAY)
        group = plant_group(block_len, 1.0, UNIT, host_sample=1, pivot_floor=5 * UNIT * 64)
        if not await models.program(group):
            return
        model = models.block.contexts[context]
        ys, us = plant_samples(4 * block_len, UNIT)
        held = None
        for index, (y, u) in enumerate(zip(ys, us)):
            hold = 2 * block_len - 1 <= index < 3 * block_len
            if index == 2 * block_len:
                held = list(model.theta)
            await models.take(context, 0 if hold else y, 0 if hold else u)
            if models.failed:
                return
            if index == 3 * block_len - 1:
                record = model.blocks[-1]
                bench.check(record.pivot_low and model.theta == held,
                            f"breath hold block: pivots {record.pairs}, theta {model.theta} "
                            f"expected kept {held}")
                await ClockCycles(bench.clock, config.MODEL_SETTLE)
                flags = await bench.read("PIVOT_FLAGS")
                count = await bench.read("CNT_PIVOT")
                status = await bench.read("IRQ_STATUS")
                bench.check(flags == 1 << context and count == 1
                            and status & (1 << config.IRQ_PIVOT),
                            f"after one pivot below the floor: PIVOT_FLAGS {flags:#x}, CNT_PIVOT "
                            f"{count}, IRQ_STATUS {status:#x}")
                bench.check(bench.irq_level(bench.cycle - 2), "o_irq low with PIVOT enabled")
        await bench.write("PIVOT_FLAGS", 1 << context, expect=OKAY)
        await bench.write("IRQ_STATUS", 1 << config.IRQ_PIVOT, expect=OKAY)
        flags = await bench.read("PIVOT_FLAGS")
        bench.check(flags == 0, f"PIVOT_FLAGS {flags:#x} after its W1C")
        bench.check(model.blocks[-1].theta != held, "theta did not move after the hold")
        models.report("breath hold")


@pyuvm.test()
class test_block_end_theta(FwTest):
    """At every block end the new theta comes back to the array: the next block starts from
    sigma0 I and sigma0 theta with the theta that the solve gave."""

    seed = 46
    max_cycles = 1_000_000

    async def body(self, bench):
        models = ModelBench(bench)
        context = bench.variant.zones - 1
        group = plant_group(6, 2.0, UNIT, host_sample=1 << context)
        if not await models.program(group):
            return
        model = models.block.contexts[context]
        ys, us = plant_samples(5 * 6, UNIT)
        for index, (y, u) in enumerate(zip(ys, us)):
            await models.take(context, y, u)
            if models.failed:
                return
            if (index + 1) % 6:
                continue
            rb, theta, status, same = await models.settled_state(context)
            expected_b = [(group.sigma0 * t + (1 << 23)) >> 24 for t in model.theta[:4]]
            bench.check(same and status & 0x7FF == 0 and list(rb[:, 4]) == expected_b,
                        f"block {(index + 1) // 6}: reset b {list(rb[:, 4])}, expected "
                        f"{expected_b} from theta {model.theta[:4]}, status {status:#x}")
        models.report("block-end theta")


@pyuvm.test()
class test_model_commit_idle(FwTest):
    """Model commits taken by idle contexts: block disabled, then enabled and scanning with
    every zone disabled. A second commit must be accepted each time."""

    seed = 47
    max_cycles = 400_000

    async def body(self, bench):
        models = ModelBench(bench)
        for order in (6, 3):
            if not await models.program(ModelGroup(order=order, block_len=8,
                                                   taps=tuple(Tap(lag=i + 1) for i in range(8)))):
                return
        await bench.write("ZONE_ENABLE", 0, expect=OKAY)
        await bench.commit_frame()
        await bench.enable()
        lanes = [None] * (bench.variant.lanes - 1)
        bench.send([Beat([time_tag_word(100 + i)] + lanes, tlast=1) for i in range(3)])
        await bench.drain()
        for order in (8, 2):
            if not await models.program(ModelGroup(order=order, block_len=4,
                                                   taps=tuple(Tap(lag=i + 1) for i in range(8)))):
                return
        status = await bench.read(window(0, WINDOW_STATUS))
        bench.check(status & (1 << 16), f"context 0 status {status:#x}, idle expected")


@pyuvm.test()
class test_model_commit_running(FwTest):
    """A running host-sample context holds COMMIT.MODEL pending until its block ends; shadow
    writes and a second commit are refused meanwhile, and a change of order then gives a full
    reset to THETA0."""

    seed = 48
    max_cycles = 400_000

    async def body(self, bench):
        models = ModelBench(bench)
        context = 0
        block_len = 8
        first = plant_group(block_len, 1.0, UNIT, host_sample=1)
        if not await models.program(first):
            return
        ys, us = plant_samples(2 * block_len, UNIT)
        for y, u in zip(ys[:3], us[:3]):
            await models.take(context, y, u)
        theta0 = tuple((i + 1) << 20 for i in range(MAX_ORDER))
        second = plant_group(block_len, 1.0, UNIT, host_sample=1, order=3, theta0=theta0)
        if not await models.program(second, expect_idle=False):
            return
        await ClockCycles(bench.clock, 64)
        pending = await bench.read("COMMIT")
        bench.check(pending & (1 << config.COMMIT_MODEL),
                    f"COMMIT {pending:#x}: model commit should wait for the running context")
        await bench.write("ORDER", 5, expect=SLVERR)
        await bench.write("COMMIT", 1 << config.COMMIT_MODEL, expect=SLVERR)
        for y, u in zip(ys[3:block_len], us[3:block_len]):
            await models.take(context, y, u)
        if models.failed:
            return
        await models.wait_commit()
        model = models.block.contexts[context]
        rb, theta, status, same = await models.settled_state(context)
        bench.check(same and model.order == 3 and theta == list(theta0[:3]),
                    f"after the block end: order {model.order}, theta {theta}, expected "
                    f"THETA0 {list(theta0[:3])}")
        resp = await bench.write("COMMIT", 1 << config.COMMIT_MODEL)
        bench.check(resp == OKAY, f"second commit refused ({resp})")


# host-sample scans: one zone at unit weight on a host-sample context, the host samples a
# sampled sine, and H = 3
HOST_ZONE = 2
HOST_PERIOD = 10
HOST_AMPLITUDE = 20000
PREDICT_DELAY = 2
PRED_ENABLE = 1 << 9
GATE_THRESHOLDS = (-100, 100, 30000)

# host samples ahead of each closed frame, none ahead of frame 0
SILENT_PUSHES = (0, 3, 0, 0, 0, 2, 1, 0, 1)
LEARNED_PUSHES = (0, 1, 1, 1, 1, 1, 1, 1)
LEARNED_CHANGE = 4


def signed(value, bits):
    return wrap(value & ((1 << bits) - 1), bits)


def record_prediction(words):
    """Inline gate, Chat, Ahat and residual of a trace record."""
    return dict(inline=(words[0] >> 36) & 0xF, chat=signed(words[2] >> 24, 24),
                ahat=signed(words[2] >> 48, 16), residual=signed(words[3], 25))


def threshold_gate(value):
    return sum(1 for threshold in GATE_THRESHOLDS if threshold <= value)


class HostSampleScan(TraceTest):
    """A scan whose only enabled zone has a host-sample context. Each frame closes after its
    host samples and with every output of the frame before gone, so the order of pushes and
    frames is fixed. The prediction of every frame reaches the marker (inline gate, with
    PRED_EN) and the trace record, and both are compared with the model."""

    frame_path_factory = FramePath
    max_cycles = 400_000

    async def start_host_scan(self, frame_count):
        if not await self.prepare_host_context():
            return False
        words = self.frame_words(frame_count)
        self.periods = split_frames(words)
        await self.bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send_words(words[:1], single=0.0)
        await self.bench.drain()
        return True

    async def prepare_host_context(self, slots=16, samples=64):
        bench = self.bench
        bench.max_errors = 60
        self.models = ModelBench(bench)
        zone = HOST_ZONE
        self.context = self.models.block.contexts[zone]
        await self.load_transaxial()

        # fixed thresholds, prediction steering the inline gate
        regs = self.regs(FRAME_LEN=1, ZONE_ENABLE=1 << zone, POLARITY=0, SECTIONS=0,
                         MIN_COUNT=3, HYSTERESIS=0,
                         GATE_CTRL=gate_ctrl(4, delay=PREDICT_DELAY) | PRED_ENABLE)
        for i, value in enumerate(GATE_THRESHOLDS):
            regs[f"THRESHOLD{i}"] = value & 0xFFFF
        for z in range(self.zones):
            regs[f"WEIGHT{z}"] = WEIGHT_ONE if z == zone else 0
        await self.program(regs)

        # taps y lag 1 and 2 with THETA0 of the sampled sine
        omega = 2 * np.pi / HOST_PERIOD
        theta0 = (round(2 * np.cos(omega) * (1 << 24)), -(1 << 24)) + (0,) * 6
        group = ModelGroup(order=2, block_len=4, sigma0=0x100,
                           taps=(Tap(1), Tap(2)) + (Tap(1),) * 6, theta0=theta0,
                           host_sample=1 << zone)
        if not await self.models.program(group):
            return False
        await self.setup_trace(slots=slots)

        self.samples = [round(HOST_AMPLITUDE * np.sin(omega * t + 0.3)) for t in range(samples)]
        self.taken = 0
        self.history_based = []
        return True

    def frame_words(self, frame_count, start_tag=0):
        """Words of frame_count frames of the host zone, opening tag first."""
        counts = np.zeros(self.zones, dtype=int)
        counts[HOST_ZONE] = 24
        frames = [self.zone_events(counts, np.zeros(self.zones, dtype=int))
                  for _ in range(frame_count)]
        return scripted_words(self.table, frames, self.rng, start_tag=start_tag)

    async def close_frame(self, k, pushes):
        """Push the host samples of frame k, then close it and wait for its outputs. Keeps
        the prediction that the context's samples and theta give, whatever the frame rule."""
        for _ in range(pushes):
            if not await self.models.push(HOST_ZONE, self.samples[self.taken], 0):
                return False
            self.taken += 1
        self.history_based.append(self.context.predict(1 + PREDICT_DELAY)[-1])
        self.send_words(self.periods[k], single=0.0)
        await self.bench.drain()
        return True

    def compare_frames(self, pushes):
        """Marker inline gate and trace record of every frame against the model, one line per
        frame in the log and an error for each frame that differs."""
        bench = self.bench
        history = bench.model.frame_path.history
        markers = bench.scoreboard.markers_out
        expected = {record.frame: record.words for record in bench.model.trace.records}
        seen = {burst.frame: burst.words for burst in bench.model.trace.bursts
                if burst.published}
        assert len(history) == len(markers) == len(pushes), \
            f"{len(history)} frames closed and {len(markers)} markers for {len(pushes)}"
        for k, count in enumerate(pushes):
            frame = history[k]
            want = dict(inline=frame["inline_gate"], chat=frame["chat"], ahat=frame["ahat"],
                        residual=frame["residual"])
            record = seen.get(k)
            got = record_prediction(record) if record is not None else None
            marker_gate = markers[k][0].result["inline_gate"]
            line = (f"frame {k}: {count} host samples before it (learned state invalidated "
                    f"here: {HOST_ZONE in frame['restart']}), yhat from the context's samples "
                    f"{self.history_based[k]}; model {want}; record {got}; marker inline "
                    f"gate {marker_gate}")
            self.log.info(line)
            if record != expected.get(k) or marker_gate != frame["inline_gate"]:
                bench.error(f"host-sample prediction differs from the model, {line}")


@pyuvm.test()
class test_host_context_without_sample(HostSampleScan):
    """A host-sample context takes samples, frames close with no host sample in between,
    and the samples resume, once across a block end and once after it."""

    seed = 49

    async def run(self):
        if not await self.start_host_scan(len(SILENT_PUSHES)):
            return
        for k, pushes in enumerate(SILENT_PUSHES):
            if not await self.close_frame(k, pushes):
                return
        await self.settle()

        # the stimulus must reach the case and tell a prediction of 0 from the context's own
        silent = [k for k, pushes in enumerate(SILENT_PUSHES)
                  if not pushes and sum(SILENT_PUSHES[:k])]
        resumed = [k for k in range(1, len(SILENT_PUSHES))
                   if SILENT_PUSHES[k] and k - 1 in silent]
        apart = [k for k in silent
                 if threshold_gate(self.history_based[k] >> 4) != threshold_gate(0)]
        assert len(silent) >= 3 and len(resumed) >= 2 and apart == silent, \
            f"frames without a host sample {silent}, resumed {resumed}, told apart {apart}"
        self.compare_frames(SILENT_PUSHES)


@pyuvm.test()
class test_host_context_learned_state(HostSampleScan):
    """A host-sample context with a sample before every frame, and a frame commit in mid-scan
    that changes the weight of its zone, which invalidates the zone's learned state."""

    seed = 50

    async def run(self):
        if not await self.start_host_scan(len(LEARNED_PUSHES)):
            return
        for k, pushes in enumerate(LEARNED_PUSHES):
            if k == LEARNED_CHANGE:
                await self.program({f"WEIGHT{HOST_ZONE}": WEIGHT_ONE * 3 // 4})
            if not await self.close_frame(k, pushes):
                return
        await self.settle()

        history = self.bench.model.frame_path.history
        resets = [k for k, frame in enumerate(history) if k and HOST_ZONE in frame["restart"]]
        assert len(resets) == 1 and sum(LEARNED_PUSHES[:resets[0]]) >= 2, \
            f"learned state of zone {HOST_ZONE} invalidated at frames {resets}"
        self.compare_frames(LEARNED_PUSHES)


# scans of the host zone, each as (cycles from the disable before it to its first host sample
# while disabled, host samples while disabled, host samples ahead of each of its frames, host
# samples in the frame that its disable abandons)
SCAN_SERIES = (
    (0, 2, (0, 1, 1), 1),
    (1000, 0, (0, 1, 0), 0),
    (0, 1, (0, 1, 1), 0),
    (1000, 1, (0, 0, 1), 2),
    (1000, 1, (0, 1), 0),
    (0, 0, (0, 1), 1),
)
TRACE_ONLY = 1 << config.CTRL_TRACE_ENABLE


class HostScanSeries(HostSampleScan):
    """Host-sample scans with the host sample port driven between and inside them."""

    async def push_next(self):
        """One host sample. Returns the BVALID cycle of its push, or None."""
        bench = self.bench
        if not await self.models.push(HOST_ZONE, self.samples[self.taken], 0):
            return None
        self.taken += 1
        address = config.register_address("HOST_PUSH")
        return next(entry[0] for entry in reversed(bench.write_log) if entry[1] == address)

    async def check_window(self, when):
        """The context read back through the model window equals the model."""
        rb, theta, status, same = await self.models.settled_state(HOST_ZONE)
        model = self.context
        want = model.rb_matrix()
        diff = [(i, j, rb[i, j], want[i, j]) for i in range(want.shape[0])
                for j in range(want.shape[1]) if rb[i, j] != want[i, j]]
        self.bench.check(same, f"context {HOST_ZONE} {when}: theta {theta}, model "
                               f"{model.theta[:model.order]}; status {status:#x}, model count "
                               f"{model.count}; [R|b] (row, col, read, model) {diff[:4]}")
        self.log.info(f"context {HOST_ZONE} {when}: {self.taken} host samples taken, "
                      f"{model.count} in the block, theta {theta}, read back "
                      f"{'as the model' if same else 'different from the model'}")


@pyuvm.test()
class test_host_context_between_scans(HostScanSeries):
    """Host samples with the block disabled and in frames that a disable abandons. The first
    frame of a scan gets host samples from before the first scan, from the frame abandoned
    before it, from the time between the scans (soon after the disable or long after it), from
    the abandoned frame and between, or none."""

    seed = 51
    max_cycles = 600_000

    async def run(self):
        bench = self.bench
        if not await self.prepare_host_context(slots=32):
            return
        labels = []
        abandoned = 0
        disabled_at = None
        tag = 0
        for scan, (wait, idle, pushes, dropped) in enumerate(SCAN_SERIES):
            # host samples while disabled
            await ClockCycles(bench.clock, wait + 1)
            after = None
            for index in range(idle):
                written = await self.push_next()
                if written is None:
                    return
                if index == 0 and disabled_at is not None:
                    after = written - disabled_at
            if idle:
                await self.check_window(f"after {idle} host samples before scan {scan}")

            words = self.frame_words(len(pushes) + 1, start_tag=tag)
            self.periods = split_frames(words)
            await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
            self.send_words(words[:1], single=0.0)
            await bench.drain()
            for k, count in enumerate(pushes):
                before = dict(abandoned=abandoned, disabled=idle, after=after) if k == 0 else {}
                labels.append(dict(scan=scan, frame=k, pushes=count, **before))
                if not await self.close_frame(k, count):
                    return

            # the open frame, abandoned by the disable after its host samples
            self.send_words(self.periods[-1][:-1], single=0.0)
            await bench.drain()
            for _ in range(dropped):
                if await self.push_next() is None:
                    return
            await bench.write("CTRL", TRACE_ONLY, expect=OKAY)
            disabled_at = bench.write_log[-1][0]
            await bench.drain()
            abandoned = dropped
            tag += len(pushes) + 1
        await self.settle()
        await self.check_window("after the last scan")

        # the stimulus must reach every source of first-frame samples and tell a prediction of
        # 0 from the context's own in each first frame
        firsts = [(index, label) for index, label in enumerate(labels) if label["frame"] == 0]
        sources = {(label["abandoned"] > 0, label["disabled"] > 0,
                    None if label["after"] is None else label["after"] < 200)
                   for _, label in firsts}
        apart = [index for index, _ in firsts
                 if threshold_gate(self.history_based[index] >> 4) != threshold_gate(0)]
        assert len(sources) == 6 and all(not label["pushes"] for _, label in firsts) \
            and apart == [index for index, _ in firsts], \
            f"first frames {firsts}, told apart {apart}"
        self.compare_series(labels)

    def compare_series(self, labels):
        lines = []
        for index, label in enumerate(labels):
            before = ""
            if label["frame"] == 0:
                before = (f", {label['abandoned']} in the abandoned frame before the scan and "
                          f"{label['disabled']} while disabled")
                if label["after"] is not None and label["disabled"]:
                    before += f" (the first of them {label['after']} cycles after the disable)"
            lines.append(f"scan {label['scan']} frame {label['frame']}: {label['pushes']} host "
                         f"samples ahead of it in the scan{before}; yhat from the context's "
                         f"samples {self.history_based[index]}")
        compare_predictions(self, lines)


# launch of each push against the closing beat of its frame, in cycles: ahead of the frame, a
# sweep through the closing cycle, points inside the processing, and a sweep around the cycle
# after the marker, offset from the shortest marker latency of the frames before
AHEAD = -200
CLOSE_SWEEP = tuple(range(-10, 11))
INSIDE = (30, 90, 200)
MARKER_SWEEP = tuple(range(-5, 4))
PUSH_SCHEDULE = ((("close", AHEAD),) + tuple(("close", d) for d in CLOSE_SWEEP)
                 + tuple(("close", d) for d in INSIDE)
                 + tuple(("marker", e) for e in MARKER_SWEEP) + (("close", AHEAD),))
CLOSE_CYCLES = (-1, 0, 1, 2)


def allowed_frames(cycle, closes, markers):
    """First and last frame that a host sample taken in cycle may count for: the frame in
    process or the next while one is in process, else the next frame to close."""
    for frame, (close, marker) in enumerate(zip(closes, markers)):
        if close <= cycle <= marker + 1:
            return frame, frame + 1
    later = [frame for frame, close in enumerate(closes) if close > cycle]
    frame = later[0] if later else len(closes)
    return frame, frame


@dataclass
class ReplayState:
    model: object
    position: int
    applied: int


class PushReplay:
    """The writes and beats of the test replayed on a fresh model, with the host pushes counted
    for chosen frames: the pushes counted up to frame k go in ahead of its closing beat and the
    others after it. A depth-first search finds counts that give the marker and record seen
    for every frame."""

    def __init__(self, bench, pushes):
        self.bench = bench
        self.pushes = pushes
        self.group_of = {index: p for p, push in enumerate(pushes) for index in push["writes"]}
        events = [(cycle, 0, index, "write", (address, data, strb, resp))
                  for index, (cycle, address, data, strb, resp) in enumerate(bench.write_log)]
        events += [(cycle, 1, index, "beat", (data, keep, tlast))
                   for index, (cycle, data, keep, tlast) in enumerate(bench.s_accepted)]
        self.events = sorted(events)
        self.replays = 0

    def apply_write(self, model, index):
        cycle, address, data, strb, resp = self.bench.write_log[index]
        model.now = cycle
        model.write(address, data, strb, seen=resp)

    def apply_pushes(self, model, applied, upto):
        for p in range(applied, upto):
            for index in self.pushes[p]["writes"]:
                self.apply_write(model, index)
        return max(applied, upto)

    def advance(self, state, counted):
        """Replay up to the next closing beat with pushes 0 .. counted-1 taken ahead of it.
        Returns the new state, the marker word and the record words, or None."""
        self.replays += 1
        model = copy.deepcopy(state.model, {id(state.model.regmap): state.model.regmap})
        applied = state.applied
        for position in range(state.position, len(self.events)):
            cycle, _, index, kind, payload = self.events[position]
            if kind == "write":
                group = self.group_of.get(index)
                if group is None:
                    self.apply_write(model, index)
                elif applied <= group < counted and index == self.pushes[group]["writes"][-1]:
                    applied = self.apply_pushes(model, applied, group + 1)
                continue
            data, keep, tlast = payload
            closes = model.would_close(data, keep)
            if closes:
                applied = self.apply_pushes(model, applied, counted)
            model.now = cycle
            model.accept_beat(cycle, data, keep, tlast)
            model.beats.clear()
            if closes:
                marker = model.markers.pop()
                return ReplayState(model, position + 1, applied), marker, model.trace.records[-1]
        return None

    def start(self):
        return ReplayState(FwModel(self.bench.variant, FramePath), 0, 0)

    def outcomes(self, counts):
        """Marker words and record words of every frame with counts[k] pushes counted up to
        frame k."""
        state = self.start()
        markers, records = [], []
        for counted in counts:
            state, marker, record = self.advance(state, counted)
            markers.append(marker.word)
            records.append(record.words)
        return markers, records

    def search(self, seen_markers, seen_records, bounds):
        """bounds[k] gives the fewest and most pushes that may count up to frame k. Returns the
        per-frame choices of the first full match (counted, number of allowed outcomes) and,
        where none exists, the frame at which every allowed choice failed with its options."""
        path = []
        failure = {"frame": -1}

        def visit(state, frame):
            if frame == len(seen_markers):
                return True
            low, high = bounds[frame]
            options = []
            for counted in range(max(state.applied, low), high + 1):
                step = self.advance(state, counted)
                if step is None:
                    continue
                following, marker, record = step
                options.append((counted, following, marker, record.words))
            outcomes = {(marker.word, tuple(words)) for _, _, marker, words in options}
            for counted, following, marker, words in options:
                if marker.word != seen_markers[frame] or words != seen_records[frame]:
                    continue
                path.append(dict(counted=counted, outcomes=len(outcomes),
                                 options=[option[0] for option in options]))
                if visit(following, frame + 1):
                    return True
                path.pop()
            if frame > failure["frame"]:
                failure.update(frame=frame, options=options)
            return False

        if visit(self.start(), 0):
            return path, None
        return None, failure


@pyuvm.test()
class test_host_push_in_process(HostScanSeries):
    """One host sample per frame, pushed at a sweep of cycles around the closing beat and
    through the frame's processing. Every frame must match the model with each push counted
    for a frame that the specification allows: the frame in process or the next, while one is
    in process, and otherwise the next frame to close."""

    seed = 52
    max_cycles = 800_000

    async def run(self):
        bench = self.bench
        bench.track_beats = True
        bench.scoreboard.deferred_markers = []
        bench.model.trace.deferred = []
        frames = len(PUSH_SCHEDULE)
        if not await self.prepare_host_context(slots=64, samples=frames):
            return
        words = self.frame_words(frames)
        self.periods = split_frames(words)
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send_words(words[:1], single=0.0)
        await bench.drain()

        self.pushes = []
        self.lead = None
        for k, launch in enumerate(PUSH_SCHEDULE):
            if not await self.timed_frame(k, launch):
                return
        await self.settle()
        await self.check_window("after the last frame")
        self.judge()

    async def timed_frame(self, k, launch):
        bench = self.bench
        period = self.periods[k]
        first_write = len(bench.write_log)
        await bench.write("HOST_Y", self.samples[self.taken] & 0xFF_FFFF, expect=OKAY)
        self.taken += 1
        self.send_words(period[:-1], single=0.0)
        await bench.wait_sent()
        await ClockCycles(bench.clock, 8)

        # the offset from the closing beat to BVALID is the launch plus a fixed lead, which
        # the frames before measure
        kind, offset = launch
        if kind == "marker":
            offset += min(self.latencies()) - self.lead
        if offset < 0:
            push = cocotb.start_soon(self.timed_push(first_write))
            await ClockCycles(bench.clock, -offset)
            self.send_words(period[-1:], single=0.0)
        else:
            self.send_words(period[-1:], single=0.0)
            await ClockCycles(bench.clock, offset)
            push = cocotb.start_soon(self.timed_push(first_write))
        record = await push
        if record is None:
            return False
        await bench.drain()
        record.update(launch=launch, offset=offset, close=bench.model.close_cycles[-1],
                      marker=bench.model.marker_cycles[-1])
        self.lead = record["written"] - record["close"] - offset
        self.pushes.append(record)
        return True

    async def timed_push(self, first_write):
        """Push and poll until taken. Returns the BVALID cycle of the push and the cycles
        between which it was taken, from the last read of bit 31 as 1 and the first as 0."""
        bench = self.bench
        index = len(bench.write_log)
        resp = await bench.write("HOST_PUSH", HOST_PUSH | HOST_ZONE)
        if resp != OKAY:
            self.models.fail(f"push {len(self.pushes)} refused ({resp})")
            return None
        written = bench.write_log[index][0]
        low = written
        while True:
            data, read = await bench.read_record("HOST_PUSH")
            view = read.accepted + config.READ_VIEW_DELAY
            if not data & HOST_PUSH:
                return dict(writes=(first_write, index), written=written, low=low, high=view)
            low = max(low, view)
            if bench.cycle - written > PUSH_LIMIT:
                self.models.fail(f"HOST_PUSH still pending {PUSH_LIMIT} cycles after push "
                                 f"{len(self.pushes)}")
                return None

    def judge(self):
        bench = self.bench
        pushes = self.pushes
        markers = [marker.seen for marker, _ in bench.scoreboard.markers_out]
        published = [burst for burst in bench.model.trace.bursts if burst.published]
        closes = list(bench.model.close_cycles)
        ends = list(bench.model.marker_cycles)
        assert len(markers) == len(published) == len(closes) == len(pushes), \
            f"{len(markers)} markers, {len(published)} records and {len(closes)} closes for " \
            f"{len(pushes)} frames"
        assert all(ends[k] + 1 < closes[k + 1] for k in range(len(closes) - 1)), \
            "a frame closed while the one before was in process"

        # frames each push may count for, and the one the model counts it for
        for push in pushes:
            push["first"] = allowed_frames(push["low"], closes, ends)[0]
            push["last"] = allowed_frames(push["high"], closes, ends)[1]
            push["model"] = next(k for k, close in enumerate(closes) if close >= push["written"])
        bounds = [(sum(1 for push in pushes if push["last"] <= k),
                   sum(1 for push in pushes if push["first"] <= k)) for k in range(len(closes))]
        replay = PushReplay(bench, pushes)
        path, failure = replay.search(markers, [burst.words for burst in published], bounds)
        self.log.info(f"{replay.replays} replays of the scan searched")

        if path is None:
            self.report_failure(failure, markers, published, closes, ends)
            return
        counted = [step["counted"] for step in path]
        for k, push in enumerate(pushes):
            frame = next(j for j, count in enumerate(counted) if count > k)
            push["counted"] = frame
        for k, (push, step) in enumerate(zip(pushes, path)):
            self.log.info(
                f"frame {k}: push {k} ({push['launch'][0]} {push['launch'][1]:+d}) written at "
                f"close {push['written'] - closes[k]:+d}, taken in close "
                f"{push['low'] - closes[k]:+d} to {push['high'] - closes[k]:+d}, marker at "
                f"close {ends[k] - closes[k]:+d}; may count for frames {push['first']} to "
                f"{push['last']}, counted for frame {push['counted']} (model rule "
                f"{push['model']}); {step['outcomes']} allowed outcomes of frame {k}, marker "
                f"inline gate {(markers[k] >> 34) & 0xF}")

        # the sweep must reach the closing cycle and give frames two allowed outcomes that the
        # check tells apart
        offsets = {push["written"] - closes[k] for k, push in enumerate(pushes)}
        either = [k for k, push in enumerate(pushes) if push["first"] != push["last"]]
        alike = [k for k, step in enumerate(path)
                 if len(step["options"]) > 1 and step["outcomes"] < 2]
        other = [k for k, push in enumerate(pushes) if push["counted"] != push["model"]]
        self.log.info(f"pushes with two allowed frames {either}, counted other than by the "
                      f"model rule {other} ({len(bench.scoreboard.deferred_markers)} markers "
                      f"and {len(bench.model.trace.deferred)} records unlike the model's), "
                      f"frames whose allowed choices give one outcome {alike}")
        assert set(CLOSE_CYCLES) <= offsets and len(either) >= 10 and not alike, \
            f"write offsets from the closing beat {sorted(offsets)}, two allowed frames for " \
            f"pushes {either}, alternatives alike in frames {alike}"

        # the outcomes of a push counted one frame late where only its own frame is allowed,
        # and one frame early past the allowed frames, must be refused
        unique = next(k for k in range(1, len(counted)) if bounds[k][0] == bounds[k][1]
                      and counted[k] - 1 >= counted[k - 1])
        early = next(k for k in either if k + 1 < len(counted)
                     and bounds[k][1] < counted[k] + 1 <= counted[k + 1])
        for frame, change in ((unique, -1), (early, 1)):
            counts = list(counted)
            counts[frame] += change
            control = replay.search(*replay.outcomes(counts), bounds)
            refused = control[0] is None
            self.log.info(f"control: {counts[frame]} pushes counted up to frame {frame} "
                          f"instead of {counted[frame]}, refused at frame "
                          f"{control[1]['frame'] if refused else None}")
            bench.check(refused, f"the outcomes with {counts[frame]} pushes counted up to frame "
                                 f"{frame}, outside its bounds {bounds[frame]}, were accepted")

    def report_failure(self, failure, markers, published, closes, ends):
        frame = failure["frame"]
        push = self.pushes[frame]
        lines = []
        for counted, _, marker, words in failure.get("options", []):
            diff = describe_difference(published[frame].words, words, self.zones)
            lines.append(f"{counted} pushes counted: marker {decode_marker(marker.word)}, "
                         f"record {record_prediction(words)}, differs in {diff[:4]}")
        self.bench.error(
            f"frame {frame}: no allowed count of host samples gives the marker and record "
            f"seen. Push {frame} written at close {push['written'] - closes[frame]:+d}, "
            f"taken in close {push['low'] - closes[frame]:+d} to "
            f"{push['high'] - closes[frame]:+d}, marker at close "
            f"{ends[frame] - closes[frame]:+d}. Seen marker {decode_marker(markers[frame])}, "
            f"record {record_prediction(published[frame].words)}. Allowed: "
            + "; ".join(lines))


def compare_predictions(test, labels):
    """Marker and trace record of every frame against the model, one line per frame."""
    bench = test.bench
    history = bench.model.frame_path.history
    markers = bench.scoreboard.markers_out
    published = [burst for burst in bench.model.trace.bursts if burst.published]
    expected = bench.model.trace.records
    assert len(history) == len(markers) == len(expected) == len(published) == len(labels), \
        (f"{len(history)} frames closed, {len(markers)} markers and {len(published)} of "
         f"{len(expected)} records for {len(labels)} frames")
    for index, label in enumerate(labels):
        frame = history[index]
        marker = markers[index][0]
        want = dict(inline=frame["inline_gate"], chat=frame["chat"], ahat=frame["ahat"],
                    residual=frame["residual"])
        line = (f"{label}: model {want}; record {record_prediction(published[index].words)}; "
                f"marker inline gate {(marker.seen >> 34) & 0xF}")
        test.log.info(line)
        if published[index].words != expected[index].words or marker.seen != marker.word:
            bench.error(f"prediction differs from the model, {line}")


# frame-path contexts whose one tap is u at lag 1, with THETA0 making each prediction 3 u.
# EXT_SOURCE selects the transaxial signal in zones 0 to 3 of the total-body variant only.
INPUT_U = 1000
INPUT_FRAMES = 6
INPUT_GROUP = ModelGroup(order=1, block_len=64, sigma0=0x1000,
                         taps=(Tap(1, src_u=True),) + (Tap(1),) * 7,
                         theta0=(3 << 24,) + (0,) * 7, ext_source=0xF)


@pyuvm.test()
class test_host_input_ext_source(TraceTest):
    """Every zone enabled on a frame-path context with HOST_U held at 1000 and EXT_SOURCE set
    for zones 0 to 3. Each context is read back after every frame and compared with the
    model, which takes HOST_U as u in every clinical context and in total-body zones 4 to 15,
    and the transaxial signal in total-body zones 0 to 3."""

    seed = 53
    frame_path_factory = FramePath

    async def run(self):
        bench = self.bench
        models = ModelBench(bench)
        await self.load_transaxial()
        regs = self.regs(POLARITY=0, GATE_CTRL=gate_ctrl(4, delay=PREDICT_DELAY) | PRED_ENABLE)
        for i, value in enumerate(GATE_THRESHOLDS):
            regs[f"THRESHOLD{i}"] = value & 0xFFFF
        await self.program(regs)
        if not await models.program(INPUT_GROUP):
            return
        await self.setup_trace(slots=16)
        await bench.write("HOST_U", INPUT_U, expect=OKAY)

        # every zone above MIN_COUNT in every frame
        counts = np.full(self.zones, 24)
        frames = [self.zone_events(counts, np.zeros(self.zones, dtype=int))
                  for _ in range(INPUT_FRAMES)]
        words = scripted_words(self.table, frames, self.rng)
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send_words(words[:1], single=0.0)
        await bench.drain()

        # the marker has left, so the frame's update is in the context
        host_zones = [z for z in range(self.zones)
                      if self.zones != 16 or not (INPUT_GROUP.ext_source >> z) & 1]
        diagonal = {z: [] for z in range(self.zones)}
        for k, period in enumerate(split_frames(words)):
            self.send_words(period, single=0.0)
            await bench.drain()
            for zone in range(self.zones):
                model = models.block.contexts[zone]
                rb, theta, status = await models.read_state(zone, model.order)
                want = model.rb_matrix()
                diagonal[zone].append(int(want[0, 0]))
                if (rb == want).all() and theta == model.theta[:model.order] \
                        and status & 0x7FF == model.count:
                    continue
                models.fail(f"frame {k}, context {zone} ({model.count} samples, u "
                            f"{model.history_u[-1]}): [R|b] read {rb.tolist()}, model "
                            f"{want.tolist()}; theta read {theta}, model "
                            f"{model.theta[:model.order]}; status {status:#x}")
        await self.settle()

        # HOST_U reaches R_00 from the second sample on
        self.log.info(f"R_00 of every context after each frame: {diagonal}")
        grown = [z for z in host_zones
                 if all(b > a for a, b in zip(diagonal[z][1:], diagonal[z][2:]))
                 and diagonal[z][1] > INPUT_GROUP.sigma0]
        assert grown == host_zones, f"R_00 grows with HOST_U in zones {grown} of {host_zones}"

        # every clinical prediction is 3 HOST_U, which must move the inline gate
        history = bench.model.frame_path.history
        moved = [k for k, frame in enumerate(history)
                 if threshold_gate(frame["ahat"]) != threshold_gate(0)]
        assert self.zones == 16 or len(moved) == INPUT_FRAMES, \
            f"the prediction moved the inline gate only in frames {moved}"
        compare_predictions(self, [f"frame {k}" for k in range(INPUT_FRAMES)])


# a host-sample context at order 8 where only tap 5 (y at lag 2) has weight, so that
# yhat(k+H) is theta_5^(H/2) y(k) for even H and theta_5^((H-1)/2) y(k-1) for odd H
DELAY_ZONE = 3
DELAY_TAPS = (0x203, 3, 4, 0x11, 2, 2, 1, 4)
DELAY_GROUP = ModelGroup(order=8, block_len=64, sigma0=0x1000,
                         taps=tuple(Tap.decode(value) for value in DELAY_TAPS),
                         theta0=(0,) * 5 + (25_243_800,) + (0,) * 2,
                         host_sample=1 << DELAY_ZONE)
DELAY_SAMPLES = (13_642, -12_000)
DELAY_BEFORE = 2
DELAY_AFTER = 5


@pyuvm.test()
class test_host_sample_before_delay_commit(TraceTest):
    """A host sample taken before a frame commit that raises GATE_CTRL.DELAY from 2 to 5, and
    counted by the first frame of the next scan at H = 6. The commit is applied at once while
    enabled with no scan, and then left pending in the frame in which the sample was taken and
    completed by the disable that abandons that frame."""

    seed = 54
    frame_path_factory = FramePath

    def gate(self, delay):
        return gate_ctrl(4, delay=delay) | PRED_ENABLE

    def frame_words(self, frames, start_tag):
        counts = np.zeros(self.zones, dtype=int)
        counts[0] = 1
        events = [self.zone_events(counts, np.zeros(self.zones, dtype=int))
                  for _ in range(frames)]
        return scripted_words(self.table, events, self.rng, start_tag=start_tag)

    def predicted(self):
        return self.models.block.contexts[DELAY_ZONE].predict(1 + DELAY_AFTER)[-1]

    async def run(self):
        bench = self.bench
        self.models = models = ModelBench(bench)
        await self.load_transaxial()
        regs = self.regs(POLARITY=0, GATE_CTRL=self.gate(DELAY_BEFORE))
        for i, value in enumerate(GATE_THRESHOLDS):
            regs[f"THRESHOLD{i}"] = value & 0xFFFF
        await self.program(regs)
        if not await models.program(DELAY_GROUP):
            return
        await self.setup_trace(slots=16)
        labels = []
        cases = []

        # sample while enabled with no scan, then the commit, applied at once
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        if not await models.push(DELAY_ZONE, DELAY_SAMPLES[0], 0):
            return
        await self.program({"GATE_CTRL": self.gate(DELAY_AFTER)})
        self.send_words(self.frame_words(1, 0), single=0.0)
        await bench.drain()
        cases.append(len(labels))
        labels.append(f"scan 1 frame 0, commit outside the scan, context {DELAY_ZONE} yhat "
                      f"{self.predicted()}")

        # a scan at the old delay, a sample in its open frame and the commit pending there
        await bench.write("CTRL", TRACE_ONLY, expect=OKAY)
        await self.program({"GATE_CTRL": self.gate(DELAY_BEFORE)})
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        words = self.frame_words(2, 2)
        self.send_words(words[:-1], single=0.0)
        await bench.drain()
        labels.append("scan 2 frame 0, no host sample")
        if not await models.push(DELAY_ZONE, DELAY_SAMPLES[1], 0):
            return
        await bench.write("GATE_CTRL", self.gate(DELAY_AFTER), expect=OKAY)
        await self.commit(wait=False)
        pending = await bench.read("COMMIT")
        bench.check(pending & (1 << config.COMMIT_FRAME),
                    f"COMMIT {pending:#x} before the disable, the frame commit should wait for "
                    f"a closing tag")

        # the disable abandons frame 1 and completes the commit
        await bench.write("CTRL", TRACE_ONLY, expect=OKAY)
        await bench.wait_commit(1 << config.COMMIT_FRAME)
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send_words(self.frame_words(1, 4), single=0.0)
        await bench.drain()
        cases.append(len(labels))
        labels.append(f"scan 3 frame 0, commit completed by the disable, context {DELAY_ZONE} "
                      f"yhat {self.predicted()}")
        await self.settle()
        await self.check_window()

        # the sample must reach the inline gate in both cases
        history = bench.model.frame_path.history
        moved = [index for index in cases
                 if threshold_gate(history[index]["ahat"]) != threshold_gate(0)]
        assert moved == cases, f"the prediction moved the inline gate only in frames {moved}"
        compare_predictions(self, labels)

    async def check_window(self):
        rb, theta, status, same = await self.models.settled_state(DELAY_ZONE)
        model = self.models.block.contexts[DELAY_ZONE]
        self.bench.check(same, f"context {DELAY_ZONE}: theta {theta}, model "
                               f"{model.theta[:model.order]}; status {status:#x}, model count "
                               f"{model.count}; [R|b] {rb.tolist()}, model "
                               f"{model.rb_matrix().tolist()}")
