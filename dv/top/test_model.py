import random

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from env.uvm import FwTest
from env.words import Beat, time_tag_word
from model import config
from model.breathing import (MAX_ORDER, PLANT_THETA, WINDOW_STATUS, WINDOW_THETA, ModelGroup,
                             Tap, element_offset, join_element, lstsq_theta, plant_group,
                             plant_samples, relative_error, scale, theta_float, wrap)
from model.frame_path import FramePath
from model.fw_model import OKAY, SLVERR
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
        await self.setup_trace(slots=16)

        self.samples = [round(HOST_AMPLITUDE * np.sin(omega * t + 0.3)) for t in range(64)]
        self.taken = 0
        self.history_based = []
        counts = np.zeros(self.zones, dtype=int)
        counts[zone] = 24
        frames = [self.zone_events(counts, np.zeros(self.zones, dtype=int))
                  for _ in range(frame_count)]
        words = scripted_words(self.table, frames, self.rng)
        self.periods = split_frames(words)
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send_words(words[:1], single=0.0)
        await bench.drain()
        return True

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
