import dataclasses
import random

import numpy as np
import pyuvm

from model import config
from model.breathing import MAX_ORDER, ModelGroup, Tap
from model.fixed import saturate
from model.frame_path import FramePath
from model.fw_model import OKAY
from phantom import event_word, rings_for, time_tag_word
from env.uvm import FwTest
from test_frame import gate_ctrl
from test_model import HOST_ZONE, PREDICT_DELAY, HostSampleScan, ModelBench
from test_trace import ENABLE_ALL, FramesInProcess, TraceTest

PRED_ENABLE = 1 << 9
COMMIT_MODEL = 1 << config.COMMIT_MODEL
PIVOT_IRQ = 1 << config.IRQ_PIVOT


# breath hold through the frame path: every zone carries two fixed event sets, and the share
# of the second set sets the zone's cod in each frame, so a zone that keeps its share keeps its
# cod to the last bit
HOLD_FRAMES = 56
HOLDS = ((14, 24), (32, 42))
HOLD_EVENTS = 16
HOLD_BLOCK = 6
HOLD_FLOOR = 16 * 0x100
HOLD_THETA0 = (3 << 22, -(1 << 22)) + (0,) * 6


def hold_groups():
    """The group of the scan, y taps at lags 1 to 3, and the one that the commit in the
    second hold block brings, of another order and with its own THETA0."""
    first = ModelGroup(order=3, block_len=HOLD_BLOCK, sigma0=0x100, pivot_floor=HOLD_FLOOR,
                       taps=(Tap(1), Tap(2), Tap(3)) + (Tap(1),) * 5)
    second = dataclasses.replace(first, order=2, block_len=5, theta0=HOLD_THETA0,
                                 taps=(Tap(1), Tap(2, negate=True)) + (Tap(1),) * 6)
    return first, second


def held_zones(zones):
    return [z for z in range(zones) if z % 2 == 0]


def zone_event_sets(table, bounds, rng, count=HOLD_EVENTS):
    """Per zone two lists of event words at TOF bin 0, one each side of the zone middle, every
    event inside its zone."""
    sets = []
    for lo, hi in bounds:
        middle = (lo + hi) / 2
        width = hi - lo
        pair = []
        for side in (-0.18, 0.18):
            words = []
            while len(words) < count:
                positions = rng.uniform(middle + (side - 0.06) * width,
                                        middle + (side + 0.06) * width, 4 * count)
                ring_a, ring_b = rings_for(table, positions, rng, 4)
                for a, b in zip(ring_a, ring_b):
                    if lo <= table[a] + table[b] <= hi and len(words) < count:
                        words.append(event_word(int(a), int(rng.integers(0, 1024)), int(b),
                                                int(rng.integers(0, 1024)), 0, 0,
                                                int(rng.integers(0, 16)),
                                                int(rng.integers(0, 512))))
            pair.append(words)
        sets.append(pair)
    return sets


def hold_shares(zones, rng, frames=HOLD_FRAMES, count=HOLD_EVENTS):
    """Events from the second set per frame and zone: a jittered breath, frozen in the held
    zones over each span of HOLDS. The frame after a span always moves."""
    held = held_zones(zones)
    shares = np.zeros((frames, zones), dtype=int)
    for z in range(zones):
        for k in range(frames):
            breath = count / 2 + 0.35 * count * np.sin(2 * np.pi * k / 7 + z)
            shares[k, z] = int(np.clip(round(breath + rng.normal(0, 0.12 * count)), 0, count))
        if z not in held:
            continue
        for start, end in HOLDS:
            shares[start:end, z] = shares[start, z]
            if shares[end, z] == shares[start, z]:
                shares[end, z] = (shares[start, z] + count // 4) % (count + 1)
    return shares


def hold_words(sets, shares, rng):
    """Word stream of the scan: an opening tag, then each frame's events and its closing tag."""
    words = [time_tag_word(0)]
    for k, row in enumerate(shares):
        events = []
        for z, share in enumerate(row):
            first, second = sets[z]
            events += second[:share] + first[:len(first) - share]
        words += [events[i] for i in rng.permutation(len(events))]
        words.append(time_tag_word(k + 1))
    return words


@pyuvm.test()
class test_breath_hold_frame_path(TraceTest):
    """A breath hold in every even zone through the frame path, with PRED_EN and every zone
    enabled. Each held context meets the pivot floor at two block ends, keeps its theta at the
    first and takes a model commit of another order with a full reset at the second."""

    seed = 61
    frame_path_factory = FramePath
    gaps = 0.0
    backpressure = 0.0
    ready = 1.0
    max_cycles = 1_500_000

    async def run(self):
        bench = self.bench
        bench.max_errors = 40
        zones = self.zones
        held = held_zones(zones)
        first, second = hold_groups()
        models = ModelBench(bench)
        contexts = models.block.contexts

        await self.load_transaxial()
        await self.program(self.regs(FRAME_LEN=1, SECTIONS=0, BASELINE=0, MIN_COUNT=3,
                                     HYSTERESIS=0, GATE_CTRL=gate_ctrl(4, delay=2) | PRED_ENABLE))
        if not await models.program(first):
            return
        await bench.write("IRQ_ENABLE", PIVOT_IRQ, expect=OKAY)
        await self.setup_trace(slots=64)

        sets = zone_event_sets(self.table, self.bounds, self.rng)
        shares = hold_shares(zones, self.rng)
        words = hold_words(sets, shares, self.rng)
        periods = split_periods(words)
        await bench.write("CTRL", ENABLE_ALL, expect=OKAY)
        self.send_words(words[:1], single=0.0)

        # up to the block end of the first hold, frames back to back
        first_end = first_hold_end(HOLDS[0][0], HOLD_BLOCK)
        second_end = first_hold_end(HOLDS[1][0], HOLD_BLOCK)
        assert first_end < HOLDS[0][1] and second_end < HOLDS[1][1], (first_end, second_end)
        self.send_words(sum(periods[:first_end + 1], []), single=0.0)
        await bench.drain()
        low = [z for z in range(zones) if contexts[z].blocks and contexts[z].blocks[-1].pivot_low]
        assert low == held, \
            f"frame {first_end}: contexts {low} met the floor, the stimulus holds {held}"
        kept = {z: contexts[z].blocks[-2].theta for z in held}
        low_blocks = len(contexts[held[0]].blocks)
        for z in held:
            record = contexts[z].blocks[-1]
            solved = [contexts[z].quotient(rhs, pivot) for rhs, pivot in record.pairs]
            assert solved != kept[z][:record.order], \
                f"context {z}: the solve of the hold block gives the kept theta {solved}"
            bench.check(contexts[z].theta == kept[z],
                        f"context {z} of the model: theta {contexts[z].theta} after the low "
                        f"pivot, kept {kept[z]} expected")
        await self.check_contexts(f"after the block end of frame {first_end}")
        await self.check_pivot_report(held, len(held), f"frame {first_end}")

        # flags and status cleared, so the second hold must raise them again
        await bench.write("PIVOT_FLAGS", (1 << zones) - 1, expect=OKAY)
        await bench.write("IRQ_STATUS", PIVOT_IRQ, expect=OKAY)
        flags = await bench.read("PIVOT_FLAGS")
        bench.check(flags == 0, f"PIVOT_FLAGS {flags:#x} after the W1C")

        # breathing again on the kept theta, up to the first frame of the last hold block
        opened = second_end - HOLD_BLOCK + 1
        self.send_words(sum(periods[first_end + 1:opened + 1], []), single=0.0)
        await bench.drain()
        history = bench.model.frame_path.history
        resumed = [z for z in held if history[HOLDS[0][1]]["y"][z] != 0]
        later = [z for z in range(zones)
                 if any(block.pivot_low for block in contexts[z].blocks[low_blocks:])]
        assert resumed == held and not later, \
            f"frame {HOLDS[0][1]}: held zones {resumed} move again, contexts {later} met " \
            f"the floor outside the hold"

        # a commit of another order in the last hold block, taken at its end
        await bench.write_many(second.registers())
        resp = await bench.write("COMMIT", COMMIT_MODEL)
        assert resp == OKAY, f"model commit refused ({resp})"
        owing = [c.index for c in contexts if c.committing]
        assert owing == list(range(zones)), f"contexts {owing} owe the group"
        self.send_words(sum(periods[opened + 1:second_end + 1], []), single=0.0)
        await bench.drain()
        low = [z for z in range(zones) if contexts[z].blocks[-1].pivot_low]
        assert low == held, f"frame {second_end}: contexts {low} met the floor"
        taken = [c.index for c in contexts
                 if not c.committing and c.order == second.order and c.count == 0]
        assert taken == list(range(zones)), f"contexts {taken} took the group at {second_end}"
        await bench.wait_commit(COMMIT_MODEL, limit=config.MODEL_SETTLE)
        await self.check_contexts(f"after the full reset at frame {second_end}")
        await self.check_pivot_report(held, 2 * len(held), f"frame {second_end}")
        process = FramesInProcess(bench)
        close = bench.scoreboard.markers_out[second_end][0].close_cycle
        self.log.info(f"frame {second_end} closed with {process.at(close)} frames in process")

        # the rest of the scan under the new group
        self.send_words(sum(periods[second_end + 1:], []), single=0.0)
        await self.finish(HOLD_FRAMES)
        await self.settle()
        await self.check_contexts("end of the scan")
        self.log.info(f"held contexts {held}; blocks per context "
                      f"{[len(c.blocks) for c in contexts]}; pivot-low blocks "
                      f"{[sum(b.pivot_low for b in c.blocks) for c in contexts]}")

    async def check_contexts(self, label):
        """theta, status and [R | b] of every context against the model, with the frame path
        quiet."""
        bench = self.bench
        reader = ModelBench(bench)
        await bench.cycles(64)
        for context in bench.model.breathing.contexts:
            order = context.order
            rb, theta, status = await reader.read_state(context.index, order)
            want = context.rb_matrix()
            elements = [(i, j, int(rb[i, j]), int(want[i, j])) for i in range(order)
                        for j in range(i, order + 1) if rb[i, j] != want[i, j]]
            bench.check(theta == context.theta[:order] and status & 0x7FF == context.count
                        and not elements,
                        f"{label}: context {context.index} (order {order}) theta {theta}, "
                        f"model {context.theta[:order]}; status {status:#x}, model count "
                        f"{context.count}; [R | b] (row, column, seen, model) {elements[:4]}; "
                        f"{bench.model.breathing.timeline(context.index)}")

    async def check_pivot_report(self, held, count, label):
        bench = self.bench
        await bench.cycles(config.MODEL_SETTLE)
        flags = await bench.read("PIVOT_FLAGS")
        pivots = await bench.read("CNT_PIVOT")
        status = await bench.read("IRQ_STATUS")
        want = sum(1 << z for z in held)
        bench.check(flags == want and pivots == count and status & PIVOT_IRQ,
                    f"{label}: PIVOT_FLAGS {flags:#x}, CNT_PIVOT {pivots}, IRQ_STATUS "
                    f"{status:#x}; expected flags {want:#x}, {count} solves below the floor")
        bench.check(bench.irq_level(bench.cycle - 2) == 1, f"{label}: o_irq low with PIVOT set "
                                                             f"and enabled")


def split_periods(words):
    """The words after the opening tag, one list per frame, each ending with its tag."""
    periods, current = [], []
    for word in words[1:]:
        current.append(word)
        if word >> 62 == 1:
            periods.append(current)
            current = []
    return periods


def first_hold_end(start, block_len, lags=3):
    """The first frame that ends a block whose rows all fall at least lags frames after the
    frame at which the cod stops moving, counting blocks from frame 0."""
    block = -(-(start + 1 + lags) // block_len)
    return (block + 1) * block_len - 1


# two fetches of one host-sample context into one frame half: host samples ahead of each
# frame but the first, and in SECOND_FETCH_FRAME a sample, the block end that takes a commit
# to order 3, and the first sample after that full reset
SECOND_FETCH_PUSHES = (0, 3, 3, 3, 2, 1)
SECOND_FETCH_FRAME = 3
SECOND_FETCH_WAIT = 64
STALE_TAPS = (4, 5)


def second_fetch_groups():
    """Order 6 with y taps at lags 1 to 6, then order 3, whose THETA0 is large at taps 4 and 5
    so that operands left there by the order-6 fetch would move the prediction."""
    omega = 2 * np.pi / 10
    wide = ModelGroup(order=6, block_len=8, sigma0=0x100,
                      taps=tuple(Tap(lag) for lag in range(1, 7)) + (Tap(1),) * 2,
                      theta0=(round(2 * np.cos(omega) * (1 << 24)), -(1 << 24)) + (0,) * 6,
                      host_sample=1 << HOST_ZONE)
    narrow = dataclasses.replace(
        wide, order=3, taps=(Tap(1), Tap(2), Tap(3)) + (Tap(1),) * 5,
        theta0=(round(1.5 * (1 << 24)), -(1 << 23), 1 << 21, 0, 1 << 23, -(3 << 21), 0, 0))
    return wide, narrow


def stale_prediction(context, stale, horizon):
    """yhat(k+1) .. yhat(k+H) of a context if the operands that an earlier fetch left at
    STALE_TAPS were summed with its own, each step from the predictions before it."""
    steps = []
    for step in range(1, horizon + 1):
        total = sum(t * phi for t, phi in zip(context.theta, context.prediction_regressor(
            step, steps)))
        for entry in stale:
            if entry["tap"] not in STALE_TAPS or entry["step"] != step - 1:
                continue
            value = entry["value"]
            if entry["use_pred"]:
                value = steps[entry["src_step"]]
                value = -value if entry["negate"] else value
            total += context.theta[entry["tap"]] * value
        steps.append(saturate((total + (1 << 23)) >> 24, 24))
    return steps


@pyuvm.test()
class test_second_fetch_lower_order(HostSampleScan):
    """A host-sample context of order 6 takes a sample, ends its block with a model commit to
    order 3 and takes the first sample after that full reset, all in one frame, so its
    operands are fetched into one frame half twice, the second time at the lower order. The
    prediction of that frame must use taps 0 to 2 only."""

    seed = 62

    async def run(self):
        bench = self.bench
        if not await self.start_host_scan(len(SECOND_FETCH_PUSHES)):
            return
        wide, narrow = second_fetch_groups()
        if not await self.models.program(wide, expect_idle=False):
            return
        horizon = 1 + PREDICT_DELAY
        stale = None
        for k, pushes in enumerate(SECOND_FETCH_PUSHES):
            if k != SECOND_FETCH_FRAME:
                if not await self.close_frame(k, pushes):
                    return

                # idle frame-path contexts may take the group as late as the close of the
                # frame that was open at the commit
                if k == 0:
                    await bench.wait_commit(COMMIT_MODEL, limit=config.MODEL_SETTLE)
                continue

            # one sample at order 6, then the commit and the sample that ends the block
            assert self.context.count == wide.block_len - 2, \
                f"context at count {self.context.count} before frame {k}"
            if not await self.take_next():
                return
            stale = self.context.operands(horizon)
            if not await self.models.program(narrow, expect_idle=False):
                return
            if not await self.take_next():
                return
            assert self.context.order == narrow.order and self.context.count == 0, \
                f"context after the block end: {bench.model.breathing.timeline(HOST_ZONE)}"
            rb, theta, status, same = await self.models.settled_state(HOST_ZONE)
            if not bench.check(same, f"frame {k}: context {HOST_ZONE} after the full reset "
                                     f"reads theta {theta}, status {status:#x}, [R | b] "
                                     f"{rb.tolist()}"):
                return
            if not await self.take_next():
                return
            self.history_based.append(self.context.predict(horizon)[-1])
            wrong = stale_prediction(self.context, stale, horizon)
            self.log.info(f"frame {k}: yhat {self.context.predict(horizon)}, with the "
                          f"order-6 operands at taps {STALE_TAPS} {wrong}")
            assert abs(wrong[-1] - self.history_based[-1]) >= 64, \
                f"stale operands would move yhat only from {self.history_based[-1]} to " \
                f"{wrong[-1]}"
            self.send_words(self.periods[k], single=0.0)
            await bench.drain()
        await bench.wait_commit(COMMIT_MODEL, limit=config.MODEL_SETTLE)
        await self.settle()
        self.compare_frames(SECOND_FETCH_PUSHES)
        rb, theta, status, same = await self.models.settled_state(HOST_ZONE)
        bench.check(same, f"context {HOST_ZONE} at the end: theta {theta}, status {status:#x}, "
                          f"model {self.context.theta[:self.context.order]}")

    async def take_next(self):
        pushed = await self.models.push(HOST_ZONE, self.samples[self.taken], 0)
        self.taken += 1
        await self.bench.cycles(SECOND_FETCH_WAIT)
        return pushed


# lstsq on every order, short blocks and one long block, through the host-sample port
ORDER_BLOCKS = 2
LONG_ORDER = 8
LONG_BLOCK = 80
ROWS_READ = 10

# two taps on one source and lag would leave their difference unexcited, and lstsq agreement
# is expected only for excited parameters, so every tap of a group gets its own pair
REGRESSORS = [(src_u, lag) for src_u in (False, True) for lag in range(1, 33)]


@pyuvm.test()
class test_every_order_lstsq(FwTest):
    """Every order 1 to 8 in a random sequence, two blocks each on its own host context, random
    distinct taps, sigma0 and THETA0, forgetting on every other order, and order 8 with blocks
    of 80. Theta is bit-exact with the model after every block and within 1e-3 of lstsq on the
    block's augmented system. The first rows of each first block are read back for the norm
    growth."""

    seed = 63
    max_cycles = 3_000_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        models = ModelBench(bench)
        orders = list(range(1, MAX_ORDER + 1))
        rng.shuffle(orders)
        worst = {}
        longest = 0
        for trial, order in enumerate(orders):
            context = trial % bench.variant.zones
            block_len = LONG_BLOCK if order == LONG_ORDER else rng.randrange(4, 17)
            rows = min(block_len, ROWS_READ)
            taps = tuple(Tap(lag, src_u, bool(rng.getrandbits(1)))
                         for src_u, lag in rng.sample(REGRESSORS, order))
            group = ModelGroup(order=order, block_len=block_len, forget_enable=trial % 2 == 1,
                               forget=rng.randrange(60000, 65536),
                               sigma0=rng.randrange(1 << 12, 1 << 24),
                               taps=taps + (Tap(lag=1),) * (MAX_ORDER - order),
                               theta0=tuple(rng.randrange(-(1 << 25), 1 << 25)
                                            for _ in range(MAX_ORDER)),
                               host_sample=1 << context)
            if not await models.program(group):
                break
            models.lstsq_worst = 0.0
            checked = models.blocks_checked
            previous = (await models.settled_state(context))[0]
            for index in range(ORDER_BLOCKS * block_len):
                y = int(rng.gauss(0, 1 << 18))
                u = int(rng.gauss(0, 1 << 18))
                read_rows = index < rows
                rb = await models.take(context, y, u, read_rows, previous if read_rows else None)
                previous = rb if read_rows else None
                if models.failed:
                    break
            if models.failed:
                break
            compared = models.blocks_checked - checked
            worst[order] = models.lstsq_worst
            if compared == ORDER_BLOCKS:
                longest = max(longest, block_len)
            bench.dut._log.info(f"order {order} on context {context}: N {block_len}, "
                                f"forgetting {group.forget_enable}, {compared} blocks, worst "
                                f"lstsq error {models.lstsq_worst:.2e}")
            bench.check(compared == ORDER_BLOCKS,
                        f"order {order}: {compared} of {ORDER_BLOCKS} blocks compared")
        models.lstsq_worst = max(worst.values(), default=0.0)
        models.report("every order")
        assert models.failed or (sorted(worst) == list(range(1, MAX_ORDER + 1))
                                 and longest >= 64), \
            f"orders compared {sorted(worst)}, longest block {longest}"

