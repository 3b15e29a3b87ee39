import bisect
import copy
import os
import random
import sys
from collections import deque
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model.breathing import (MAX_ORDER, WINDOW_STATUS, Block, Context, ModelGroup,  # noqa: E402
                             Tap, lstsq_theta, plant_group, plant_samples, relative_error,
                             theta_float, wrap)
from model.fixed import saturate  # noqa: E402

VARIANT = int(os.environ.get("FW_DDG_VARIANT", "0"))
ZONES = 16 if VARIANT else 4
STEPS = 8
OPERAND_LANES = 2
READ_LIMIT = 64
PUSH_LIMIT = 4_000
WATCHDOG = 40_000

# largest block length, and the lstsq agreement that the requirements ask of a block solve
BLOCK_LIMIT = 1024
LSTSQ_LIMIT = 1e-3

# frame slots of the array
SLOTS = 4

# the specification's bound on the take of the pair at the head of the pair FIFO
T_TAKE = 40

# the testbench ties the open frame number to 0, so every model commit is stamped at frame 0
OPEN_FRAME = 0

# latency budget of the specification at order 8 with 16 contexts: a frame without a block
# end must finish within the QR update row, one with a block end within update, solve and the
# parameter divisions with the theta return
MAX_BLOCK = 20
SETTLE = 4_096
RESET_SETTLE = 256
UPDATE_BOUND = 600
BLOCK_END_BOUND = 600 + 1_400 + 200


def signed(value, bits):
    return wrap(int(value), bits)


def closed_before(frame, stamp):
    """A frame that closed before a commit stamped at frame stamp, in 16-bit serial order."""
    return bool(((frame - stamp) >> 15) & 1)


class LoggedContext(Context):
    """A context that logs every full reset, which fw_qrarr answers with a theta load."""

    log = None

    def full_reset(self, group=None):
        super().full_reset(group)
        if self.log is not None:
            self.log.append((self.index, list(self.theta)))


class QrarrBench:
    """fw_qrarr with the testbench playing fw_cond, fw_csr and fw_pred around it."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.pair_ready_rate = 1.0
        self.pair_stall = 0
        self.pair_stall_low = False
        self.pair_stall_end = 0
        self.pair_period = 0
        self.waits = dict(deepest=0, wraps=0, grant_push=0)
        self.commit_waits = 0
        self.frame_budget = True
        self.mframe_ready_rate = 1.0
        self.first_take = {}
        self.mframe_cycle = {}
        self.theta_delay = (0, 8)
        self.theta_gate = None
        self.scanning = 0
        self.zone_enable = 0
        self.host_u = 0
        self.held_u = None
        self.lane_rule = False
        self.last_operand = None
        self.operand_counts = dict(sets=0, references=0)
        self.host_fresh_bits = 0
        self.quiet = False
        self.resetting = False
        self.reset_model(ModelGroup())

    # model

    def reset_model(self, group):
        self.theta_loads = []
        LoggedContext.log = None
        self.block = Block(ZONES, group)
        self.block.contexts = [LoggedContext(c, group) for c in range(ZONES)]
        LoggedContext.log = self.theta_loads
        self.group = group
        self.host_before = 0
        self.committed = False
        self.checked_blocks = [0] * ZONES
        self.pairs = {}
        self.theta_queue = deque()
        self.theta_current = None
        self.zone_queue = deque()
        self.zone_current = None
        self.push_queue = deque()
        self.push_current = None
        self.push_start = None
        self.pending_frames = deque()
        self.frame_taken = {}
        self.host_block_ends = {}
        self.offered = False
        self.offer_cycle = {}
        self.theta_take_cycles = {}
        self.operands = {}
        self.expected_operands = {}
        self.sample_frame = {}
        self.frame_close = {}
        self.context_latency = {}
        self.reads = deque()
        self.read_current = None
        self.commit_request = None
        self.pending = False
        self.pending_low = 0
        self.latency = dict(update=[], block_end=[], push=[])
        self.solves = 0
        self.host_events = [[] for _ in range(ZONES)]
        self.next_tags = {}
        self.host_flips = []
        self.loads_seen = 0
        self.progress = 0

    def fail(self, message):
        self.errors.append(message)
        self.dut._log.error(message)
        if len(self.errors) > 20:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def check(self, condition, message):
        if not condition:
            self.fail(message)
        return condition

    def idle(self, context):
        ctx = self.block.contexts[context]
        if (ctx.group.host_sample >> context) & 1:
            return ctx.idle_host
        return not self.scanning or not (self.zone_enable >> context) & 1

    # setup

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.drive_idle()
        self.drive_cfg(self.group)
        self.dut.rst_n.value = 0
        for _ in range(6):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await RisingEdge(self.dut.clk)

    def drive_idle(self):
        dut = self.dut
        dut.host_u.value = self.host_u & 0xFF_FFFF
        for name in ("zone_valid", "host_push_valid", "model_pending", "theta_valid",
                     "rd_valid", "pair_ready", "mframe_ready", "scanning", "zone_enable"):
            getattr(dut, name).value = 0

    def drive_cfg(self, group):
        dut = self.dut
        dut.cfg_order.value = group.order
        dut.cfg_block_len.value = group.block_len
        dut.cfg_forget_en.value = int(group.forget_enable)
        dut.cfg_forget.value = group.forget
        dut.cfg_sigma0.value = group.sigma0
        dut.cfg_pivot_floor.value = group.pivot_floor
        dut.cfg_host_sample.value = group.host_sample
        dut.cfg_ext_source.value = group.ext_source
        dut.cfg_tap_lag.value = sum(t.lag << (8 * i) for i, t in enumerate(group.taps))
        dut.cfg_tap_src_u.value = sum(int(t.src_u) << i for i, t in enumerate(group.taps))
        dut.cfg_tap_negate.value = sum(int(t.negate) << i for i, t in enumerate(group.taps))
        dut.cfg_theta0.value = sum((v & 0xFFFF_FFFF) << (32 * i)
                                   for i, v in enumerate(group.theta0))

    # per-cycle loop

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.resetting:
                self.drive_idle()
                await ReadOnly()
                if self.quiet:
                    self.check_quiet()
                continue
            self.drive()
            await ReadOnly()
            self.sample()
            if self.cycle - self.progress > WATCHDOG and self.busy():
                self.fail(f"cycle {self.cycle}: no progress for {WATCHDOG} cycles, "
                          f"{len(self.pending_frames)} frames and {len(self.push_queue)} pushes "
                          f"open")
                self.progress = self.cycle

    def drive(self):
        dut = self.dut
        rng = self.rng

        if self.zone_current is None and self.zone_queue:
            self.zone_current = self.zone_queue.popleft()
        item = self.zone_current
        dut.zone_valid.value = int(item is not None)
        if item is not None:
            for name in ("frame", "zone", "last", "epoch", "abort", "valid_sample", "restart"):
                getattr(dut, f"zone_{name}").value = int(item.get(name, 0))
            dut.zone_y.value = item.get("y", 0) & 0xFF_FFFF
            dut.zone_u.value = item.get("u", 0) & 0xFF_FFFF

        if self.push_current is None and self.push_queue:
            self.push_current = self.push_queue.popleft()
            self.push_start = self.cycle
        push = self.push_current
        dut.host_push_valid.value = int(push is not None)
        if push is not None:
            dut.host_push_ctx.value = push[0]
            dut.host_y.value = push[1] & 0xFF_FFFF
            dut.host_u.value = push[2] & 0xFF_FFFF
            self.host_u = push[2]

        if not self.pending:
            self.pending_low += 1
        if self.commit_request is not None and not self.pending and self.pending_low > 4:
            group = self.commit_request
            self.commit_request = None
            self.host_before = self.group.host_sample
            flipped = (self.host_before ^ group.host_sample) & ((1 << ZONES) - 1)
            if flipped:
                self.host_flips.append([flipped, self.cycle, None])
            self.drive_cfg(group)
            self.group = group
            self.block.commit(group, self.idle)
            self.commit_waits = int(dut.sched_wait_count.value)
            self.committed = True
            self.pending = True
            self.pending_low = 0
        dut.model_pending.value = int(self.pending)
        dut.scanning.value = self.scanning
        dut.zone_enable.value = self.zone_enable

        if self.pair_period:
            dut.pair_ready.value = int(self.cycle % self.pair_period == 0)
        elif self.pair_stall:
            if self.cycle >= self.pair_stall_end:
                self.pair_stall_low = not self.pair_stall_low
                length = rng.randint(1, self.pair_stall) if self.pair_stall_low else \
                    rng.randint(1, 3)
                self.pair_stall_end = self.cycle + length
            dut.pair_ready.value = int(not self.pair_stall_low)
        else:
            dut.pair_ready.value = int(rng.random() < self.pair_ready_rate)
        dut.mframe_ready.value = int(rng.random() < self.mframe_ready_rate)

        if self.theta_current is None and self.theta_queue and \
                self.theta_queue[0][0] <= self.cycle and \
                (self.theta_gate is None or self.theta_gate(self.theta_queue[0])):
            self.theta_current = self.theta_queue.popleft()
        theta = self.theta_current
        dut.theta_valid.value = int(theta is not None)
        if theta is not None:
            _, context, kept, values = theta
            dut.theta_ctx.value = context
            dut.theta_kept.value = int(kept)
            dut.theta_values.value = sum((v & 0xFFFF_FFFF) << (32 * i)
                                         for i, v in enumerate(values))

        dut.rd_valid.value = 0
        if self.read_current is None and self.reads:
            self.read_current = self.reads.popleft()
            self.read_current["start"] = self.cycle
            dut.rd_valid.value = 1
            dut.rd_addr.value = self.read_current["address"]

    def sample(self):
        dut = self.dut
        self.check_offer_cycle()
        depth = int(dut.sched_wait_count.value)
        self.waits["deepest"] = max(self.waits["deepest"], depth)
        self.waits["wraps"] += int(dut.sched_head_wrap.value)
        self.waits["grant_push"] += int(dut.sched_grant_push.value)
        if int(dut.last_started.value):
            self.last_started()
        if self.push_current is not None and int(dut.host_taken.value):
            self.tag_push(self.push_current[0])
        if self.zone_current is not None and int(dut.zone_ready.value):
            self.take_item(self.zone_current)
            self.zone_current = None
            self.progress = self.cycle
        if self.push_current is not None and int(dut.host_taken.value):
            context, y, u = self.push_current
            self.latency["push"].append(self.cycle - self.push_start)
            if self.block.host_push(context, y, u) is not None:
                self.host_block_ends[context] = self.cycle
            self.push_current = None
            self.progress = self.cycle
        if int(dut.model_taken.value):
            self.check(self.pending, f"cycle {self.cycle}: model_taken without a pending commit")
            self.check(not self.block.pending(),
                       f"cycle {self.cycle}: model_taken while contexts "
                       f"{[c.index for c in self.block.contexts if c.committing]} still owe the "
                       f"group")
            self.pending = False
            for flip in self.host_flips:
                if flip[2] is None:
                    flip[2] = self.cycle
        if int(dut.pair_valid.value) and int(dut.pair_ready.value):
            self.take_pair()
            self.progress = self.cycle
        if self.theta_current is not None and int(dut.theta_ready.value):
            context = self.theta_current[1]
            self.host_block_ends.pop(context, None)
            self.theta_take_cycles.setdefault(context, []).append(self.cycle)
            frame = self.sample_frame.get(context)
            if frame is not None:
                closed, alone = self.frame_close.get(frame, (self.cycle, True))
                if alone:
                    self.context_latency.setdefault(context, []).append(
                        max(0, self.cycle - closed))
            self.theta_current = None
        if int(dut.theta_load_valid.value):
            self.take_theta_load()
        valid = int(dut.operand_valid.value)
        if self.lane_rule and valid:
            self.check_lanes(valid)
        for lane in range(OPERAND_LANES):
            if (valid >> lane) & 1:
                self.take_operand(lane)
        if int(dut.mframe_valid.value) and not self.offered:
            self.offered = True
            self.check_offer()
        if int(dut.mframe_valid.value) and int(dut.mframe_ready.value):
            self.offered = False
            self.take_mframe()
            self.progress = self.cycle
        read = self.read_current
        if read is not None:
            if int(dut.rd_data_valid.value) and self.cycle > read["start"]:
                read["data"] = int(dut.rd_data.value)
                read["cycles"] = self.cycle - read["start"]
                self.read_current = None
            elif self.cycle - read["start"] > READ_LIMIT:
                self.fail(f"model read {read['address']:#x} unanswered after {READ_LIMIT} "
                          f"cycles")
                read["data"] = None
                self.read_current = None

    def check_quiet(self):
        """From the first edge that samples the reset until the edge that samples its release,
        no output may carry a transfer."""
        for name in ("host_taken", "model_taken", "pair_valid", "theta_ready",
                     "theta_load_valid", "operand_valid", "mframe_valid", "rd_data_valid",
                     "zone_ready"):
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value):
                self.fail(f"cycle {self.cycle}: {name} is {value} in reset")

    async def hardware_reset(self, cycles=5):
        """Reset in the middle of traffic. Everything in flight is dropped, and the model
        restarts from the reset group, as every context takes a full reset."""
        self.resetting = True
        self.dut.rst_n.value = 0
        await self.cycles(1)
        self.quiet = True
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await self.cycles(1)
        self.quiet = False
        self.reset_model(ModelGroup())
        self.drive_cfg(self.group)
        self.resetting = False
        await self.cycles(RESET_SETTLE)

    def busy(self):
        return bool(self.zone_queue or self.zone_current or self.push_queue or self.push_current
                    or self.pending_frames)

    # zone items and frames

    def take_item(self, item):
        if item.get("abort"):
            self.next_tags = {}
            fresh = sum(1 << c.index for c in self.block.contexts if c.fresh)
            self.pending_frames.append(dict(frame=item["frame"], abort=True, fresh=fresh,
                                             closed=self.cycle, block_end=False,
                                             last_take=self.cycle))
            return
        context = self.block.contexts[item["zone"]]
        if item["frame"] not in self.frame_taken:
            alone = not (self.pending_frames or self.pairs or self.theta_queue
                         or self.theta_current or self.push_current
                         or len(self.zone_queue) >= ZONES)
            self.frame_taken[item["frame"]] = dict(fresh=0, block_end=False, alone=alone,
                                                   opened=self.cycle, tags=self.next_tags)
            self.next_tags = {}
            self.first_take[item["frame"]] = self.cycle
        frame = self.frame_taken[item["frame"]]
        # a frame closed before the commit keeps the old HOST_SAMPLE bit
        host = (context.group.host_sample >> context.index) & 1
        if closed_before(item["frame"], OPEN_FRAME):
            host |= (self.host_before >> context.index) & 1
        if not host:
            if item.get("restart"):
                context.full_reset()
            if item.get("valid_sample"):
                # HOST_U is the u of a frame sample unless the total-body variant takes the
                # zone's transaxial signal
                external = VARIANT and (context.group.ext_source >> context.index) & 1
                record = context.take(item["y"], item["u"] if external else self.host_u)
                self.sample_frame[context.index] = item["frame"]
                self.frame_close.pop(item["frame"], None)
                frame["block_end"] |= record is not None
                self.expected_operands.setdefault(context.index, deque()).append(
                    (item["frame"], context.operands(STEPS), context.fresh))
        if item.get("last"):
            # fresh marks the contexts that predict, those with a sample since their last
            # full reset
            frame["fresh"] = sum(1 << c.index for c in self.block.contexts if c.fresh)
            # contexts still host-sample under their own group when the frame closes
            frame["host"] = sum(1 << c.index for c in self.block.contexts
                                if (c.group.host_sample >> c.index) & 1)
            self.frame_close[item["frame"]] = (self.cycle, frame["alone"])
            del self.frame_taken[item["frame"]]
            self.pending_frames.append(dict(frame, frame=item["frame"], abort=False,
                                            closed=self.cycle, starting=not host,
                                            last_take=self.cycle))

    def last_started(self):
        """The array parks zone items and starts them when their context is free, so a frame
        is timed from the start of its last item, as it was while items were taken only then."""
        for frame in self.pending_frames:
            if frame.get("starting"):
                frame["starting"] = False
                frame["closed"] = self.cycle
                if frame["frame"] in self.frame_close:
                    self.frame_close[frame["frame"]] = (self.cycle, frame["alone"])
                return

    def tag_push(self, context):
        """A host sample counts for the frame that is still taking items when it is taken, or
        for the next frame to arrive. A push to a context whose HOST_SAMPLE bit may be changing
        under a pending commit is logged as unsure."""
        if context >= ZONES:
            return
        if any(end is None and (mask >> context) & 1 for mask, _, end in self.host_flips):
            kind = "unsure"
        elif (self.group.host_sample >> context) & 1:
            kind = "sample"
        else:
            return
        event = (self.cycle, kind)
        bisect.insort(self.host_events[context], event)
        frame = next(iter(self.frame_taken.values()), None)
        tags = frame["tags"] if frame is not None else self.next_tags
        tags.setdefault(context, []).append(event)

    def host_fresh(self, frame, offer):
        """Fresh bits of the host-sample contexts that make no record in the frame's slot, as
        the architecture gives them at the hand-over: the sampled flag in the offer cycle, but 0
        after a full reset (a theta load one cycle later) in that cycle or after the latest host
        sample that counts for the frame. Returns the contexts whose bit is known and the bits.
        A context whose HOST_SAMPLE bit may have changed since the frame opened is left out."""
        unsure = 0
        for mask, _, end in self.host_flips:
            if end is None or end >= frame["opened"]:
                unsure |= mask
        known = bits = 0
        for c in range(ZONES):
            if (unsure >> c) & 1 or not (self.group.host_sample >> c) & 1:
                continue
            events = self.host_events[c]
            before = events[:bisect.bisect_left(events, (offer,))]
            tags = frame["tags"].get(c)
            latest = tags[-1] if tags else None
            if (before and before[-1][1] == "unsure") or (latest and latest[1] == "unsure"):
                continue
            known |= 1 << c
            if not before or before[-1][1] == "reset" or (offer, "reset") in events:
                continue
            if latest and any(e[1] == "reset" for e in before if e[0] > latest[0]):
                continue
            bits |= 1 << c
        return known, bits

    def head_host_block_ends(self):
        """Host block ends that count for the oldest frame and await their theta take: those
        taken up to the cycle in which its last item was taken."""
        if not self.pending_frames:
            return {}
        closed = self.pending_frames[0]["last_take"]
        return {c: cycle for c, cycle in self.host_block_ends.items() if cycle <= closed}

    def check_offer(self):
        """A host-sample context gives its current theta at the hand-over, and a host sample
        counts for the frame slot that was taking items when it was taken, or for the next one.
        The offer must therefore follow the theta take of every host block end taken up to the
        cycle in which the frame's last item was taken, and may come before the theta take of
        one taken later."""
        frame = int(self.dut.mframe_frame.value)
        self.offer_cycle[frame] = self.cycle
        head = self.pending_frames[0] if self.pending_frames else None
        if head is not None and not head["abort"]:
            head["host_fresh"] = self.host_fresh(head, self.cycle - 1)
        early = self.head_host_block_ends()
        self.check(not early, f"cycle {self.cycle}: mframe {frame} offered before the theta take "
                              f"of host block ends of the frame, context: push cycle {early}")

    def check_offer_cycle(self):
        """The offer comes in the first cycle in which the head slot is done and no host block end
        of the head frame is in flight, so one of a later frame delays it by no cycle. The head
        slot's own progress is read from the array (head_done), so only the host part of the
        rule is checked here, against the takes of the cycles before."""
        inner = self.dut.dut
        due = (not int(inner.mframe_valid_r.value) and int(inner.head_done.value)
               and not self.head_host_block_ends())
        self.check(int(inner.offer.value) == due,
                   f"cycle {self.cycle}: offer {int(inner.offer.value)} with the head slot done "
                   f"{int(inner.head_done.value)} and host block ends of the head frame "
                   f"{self.head_host_block_ends()}")

    def take_mframe(self):
        dut = self.dut
        frame = int(dut.mframe_frame.value)
        abort = bool(int(dut.mframe_abort.value))
        fresh = int(dut.mframe_fresh.value)
        if not self.check(self.pending_frames, f"cycle {self.cycle}: mframe {frame} with no "
                                               f"frame open"):
            return
        expected = self.pending_frames.popleft()
        self.mframe_cycle[frame] = self.cycle

        # Host-sample contexts follow the hand-over rule of host_fresh. A context whose
        # HOST_SAMPLE bit changed while the frame was in the array is not compared, as the block
        # end that takes the change can fall on either side of the frame.
        known, bits = expected.get("host_fresh", (0, 0))
        self.host_fresh_bits += bin(known).count("1")
        care = (~(self.group.host_sample | expected.get("host", 0)) | known) & ((1 << ZONES) - 1)
        want = (expected["fresh"] & ~known) | bits
        self.check(frame == expected["frame"] and abort == expected["abort"]
                   and (fresh ^ want) & care == 0,
                   f"cycle {self.cycle}: mframe frame {frame} abort {abort} fresh {fresh:#x}, "
                   f"expected frame {expected['frame']} abort {expected['abort']} fresh "
                   f"{want:#x} in bits {care:#x}")
        if expected.get("alone"):
            cycles = self.cycle - expected["closed"]
            self.latency["block_end" if expected["block_end"] else "update"].append(cycles)

    def take_operand(self, lane):
        """Operands of one context arrive as a set of every tap and step after each of its
        frame samples, and each set is compared with the model's operands after that sample.
        A set ends when a key repeats, which starts the next one, or at the end of the test.
        Only the value of a plain operand and the step of a prediction reference carry
        meaning, so the other field is not compared. Lane 0 is taken before lane 1."""
        dut = self.dut

        def field(name, width):
            value = int(getattr(dut, f"operand_{name}").value)
            return (value >> (lane * width)) & ((1 << width) - 1)

        context = field("ctx", 4)
        key = (field("tap", 3), field("step", 3))
        got = dict(use_pred=bool(field("use_pred", 1)), src_step=field("src_step", 3),
                   negate=bool(field("negate", 1)), value=signed(field("value", 25), 25))
        collected = self.operands.get(context)
        if collected is not None and key in collected:
            self.close_operands(context)
        self.operands.setdefault(context, {})[key] = got

    def check_lanes(self, valid):
        """Lane 0 carries the even steps and lane 1 the next step of the same tap beside it,
        both steps of a pair in one cycle, and the taps of a step pair follow in order in
        consecutive cycles."""
        dut = self.dut

        def field(name, width, lane):
            value = int(getattr(dut, f"operand_{name}").value)
            return (value >> (lane * width)) & ((1 << width) - 1)

        lanes = [dict(ctx=field("ctx", 4, lane), tap=field("tap", 3, lane),
                      step=field("step", 3, lane)) for lane in range(OPERAND_LANES)]
        first, second = lanes
        where = f"cycle {self.cycle}: operand lanes {valid:#b} {lanes}"
        if not self.check(valid == 3, f"{where}, one lane alone"):
            return
        self.check(first["step"] % 2 == 0, f"{where}, odd step on lane 0")
        self.check(second == dict(first, step=first["step"] + 1),
                   f"{where}, lane 1 not the next step of the tap on lane 0")
        if first["tap"]:
            self.check(self.last_operand == (self.cycle - 1, first["ctx"], first["tap"] - 1,
                                             first["step"]),
                       f"{where}, tap {first['tap']} does not follow tap {first['tap'] - 1} "
                       f"of its step pair in the cycle before (last {self.last_operand})")
        self.last_operand = (self.cycle, first["ctx"], first["tap"], first["step"])

    def close_operands(self, context):
        collected = self.operands.pop(context, {})
        expected = self.expected_operands.get(context)
        model = self.block.contexts[context]
        if not expected:
            # a context without a sample since its full reset predicts 0, so a set that
            # refreshes its operands after a reset carries no expectation
            self.check((model.group.host_sample >> context) & 1 or not model.fresh,
                       f"cycle {self.cycle}: operands of context {context} with no frame "
                       f"sample waiting for them (host sample {model.group.host_sample:#x}, "
                       f"zones {self.zone_enable:#x})")
            return
        frame, entries, fresh = expected.popleft()

        # a context with no sample since its full reset predicts 0 whatever its operands
        if not fresh:
            return
        for entry in entries:
            key = (entry["tap"], entry["step"])
            want = dict(use_pred=entry["use_pred"], src_step=entry["src_step"],
                        negate=entry["negate"], value=entry["value"])
            seen = collected.get(key)
            if seen is not None:
                if entry["use_pred"]:
                    want["value"] = seen["value"]
                else:
                    want["src_step"] = seen["src_step"]
            if not self.check(seen == want, f"frame {frame} context {context}: operand tap "
                                            f"{key[0]} step {key[1]} is {seen}, expected {want}"):
                return
        if self.check(len(collected) == len(entries),
                      f"frame {frame} context {context}: {len(collected)} operands, expected "
                      f"{len(entries)}"):
            self.operand_counts["sets"] += 1
            self.operand_counts["references"] += sum(e["use_pred"] for e in entries)

    def operands_since(self, before):
        """Sets and prediction references compared since the counts in before, once every
        context's open set is closed (a set otherwise closes only when the next one starts)."""
        for context in list(self.operands):
            self.close_operands(context)
        return (self.operand_counts["sets"] - before["sets"],
                self.operand_counts["references"] - before["references"])

    # fw_pred role

    def take_pair(self):
        dut = self.dut
        context = int(dut.pair_ctx.value)
        pair = dict(index=int(dut.pair_index.value), last=bool(int(dut.pair_last.value)),
                    rhs=signed(dut.pair_rhs.value, 40), pivot=signed(dut.pair_pivot.value, 40),
                    floor=int(dut.pair_floor.value))
        pairs = self.pairs.setdefault(context, [])
        pairs.append(pair)
        if not pair["last"]:
            return
        del self.pairs[context]
        model = self.block.contexts[context]
        index = self.checked_blocks[context]
        if not self.check(index < len(model.blocks),
                          f"cycle {self.cycle}: solve of context {context} with no block "
                          f"ended in the model"):
            return
        record = model.blocks[index]
        self.checked_blocks[context] += 1
        self.solves += 1
        n = record.order
        want = [dict(index=k, last=k == 0, rhs=record.pairs[k][0], pivot=record.pairs[k][1],
                     floor=record.floor) for k in range(n - 1, -1, -1)]
        self.check(pairs == want,
                   f"context {context} block {index}: solve pairs {pairs}, expected {want}")

        # theta as fw_pred forms it, from the pairs the array sent
        low = any(abs(p["pivot"]) < max(p["floor"], 1) for p in pairs)
        theta = list(record.theta_prev)
        if not low:
            for p in pairs:
                theta[p["index"]] = Context.quotient(p["rhs"], p["pivot"]) if p["pivot"] else 0
        self.check(theta == record.theta,
                   f"context {context} block {index}: theta from the pairs {theta}, model "
                   f"{record.theta}")
        delay = self.rng.randint(*self.theta_delay)
        self.theta_queue.append((self.cycle + delay, context, low, record.theta))

    def take_theta_load(self):
        dut = self.dut
        context = int(dut.theta_load_ctx.value)
        values = [signed(int(dut.theta_load_values.value) >> (32 * i), 32)
                  for i in range(MAX_ORDER)]
        self.loads_seen += 1
        if context < ZONES:
            bisect.insort(self.host_events[context], (self.cycle - 1, "reset"))
        if not self.committed:
            return
        expected = [entry for entry in self.theta_loads if entry[0] == context]
        if self.check(expected, f"cycle {self.cycle}: theta load of context {context} with no "
                                f"full reset in the model"):
            self.theta_loads.remove(expected[0])
            self.check(values == expected[0][1],
                       f"context {context}: theta load {values}, expected {expected[0][1]}")

    # stimulus

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, what):
        for _ in range(LOAD_BOUND):
            if condition():
                return True
            await self.cycles(1)
        return self.check(False, f"{what} not within {LOAD_BOUND} cycles")

    def pushed(self):
        return self.push_current is None and not self.push_queue

    async def commit(self, group, limit=PUSH_LIMIT):
        """Request a commit and wait until it is taken. The pending level drops for a few
        cycles after each taken pulse, as a register write cannot follow sooner."""
        self.commit_request = group
        await self.cycles(2)
        start = self.cycle
        while self.pending or self.commit_request is not None:
            if self.cycle - start > limit:
                return False
            await self.cycles(1)
        await self.cycles(4)
        return True

    def push(self, context, y, u):
        if self.held_u is not None:
            u = self.held_u
        self.push_queue.append((context, y, u))

    def frame(self, number, samples, restart=0, epoch=0):
        """samples: {zone: (y, u)} of the zones that give a sample."""
        for zone in range(ZONES):
            item = dict(frame=number & 0xFFFF, zone=zone, last=zone == ZONES - 1, epoch=epoch,
                        restart=(restart >> zone) & 1)
            if zone in samples:
                item.update(valid_sample=1, y=samples[zone][0], u=samples[zone][1])
            self.zone_queue.append(item)

    def set_host_u(self, value):
        """HOST_U for the frame samples that follow. Change it only while drained, as the
        array may read it at any point before it stores the sample."""
        self.host_u = value
        self.dut.host_u.value = value & 0xFF_FFFF

    def abort(self, number):
        self.zone_queue.append(dict(frame=number & 0xFFFF, zone=0, last=1, abort=1))

    async def drain(self, limit=WATCHDOG):
        """Wait until every item, push, solve and theta return is done; fail after limit
        cycles without progress."""
        start = self.cycle
        while self.busy() or self.theta_queue or self.theta_current or self.pairs:
            if self.cycle - max(start, self.progress) > limit:
                self.fail(f"not drained after {limit} cycles: {len(self.pending_frames)} frames,"
                          f" {len(self.push_queue) + bool(self.push_current)} pushes, "
                          f"{len(self.theta_queue)} theta returns open")
                return
            await self.cycles(1)
        await self.cycles(16)

    async def finish_blocks(self, frame):
        """Feed every running context that still owes a pending group until its block ends."""
        for step in range(MAX_BLOCK):
            owing = [c.index for c in self.block.contexts if c.committing]
            if not owing and self.commit_request is None:
                return
            samples = {}
            for context in owing:
                if (self.block.contexts[context].group.host_sample >> context) & 1:
                    self.push(context, sample(self.rng), sample(self.rng))
                else:
                    samples[context] = (sample(self.rng), sample(self.rng))
            self.frame(frame + step, samples)
            await self.drain()

    async def read(self, address):
        request = dict(address=address, data=None)
        self.reads.append(request)
        while "cycles" not in request and (request in self.reads or
                                           self.read_current is request):
            await self.cycles(1)
        return request["data"]

    async def compare_state(self, contexts=None):
        """Read [R | b] and the status word of each context until they equal the model, at
        most SETTLE cycles, as a host sample can still be in its update after it was taken."""
        for context in contexts if contexts is not None else range(ZONES):
            start = self.cycle
            while True:
                mismatch = await self.context_mismatch(context)
                if mismatch is None or self.cycle - start > SETTLE:
                    break
                await self.cycles(32)
            if not self.check(mismatch is None, mismatch or ""):
                return
            base = context << 9
            for offset in (0x160, 0x17C, WINDOW_STATUS + 4):
                value = await self.read(base + offset)
                self.check(value == 0, f"context {context}: offset {offset:#x} reads {value}")

    async def context_mismatch(self, context):
        model = self.block.contexts[context]
        base = context << 9
        for e, value in enumerate(model.rb_elements()):
            if value is None:
                continue
            low = await self.read(base + 8 * e)
            high = await self.read(base + 8 * e + 4)
            if low is None or high is None:
                return f"context {context}: element {e} read unanswered"
            got = wrap(((high & 0xFF) << 32) | low, 40)
            if got != value or wrap(high, 32) != wrap(value >> 32, 8):
                return (f"context {context} (order {model.order}, count {model.count}): "
                        f"element {e} reads {got} (high word {high:#x}), model {value}")
        status = await self.read(base + WINDOW_STATUS)
        want = model.window(WINDOW_STATUS, idle=self.idle(context))
        if status != want:
            return f"context {context}: status {status}, model {want}"
        return None

    def finish(self, label):
        self.dut._log.info(f"{label}: {self.host_fresh_bits} fresh bits of host-sample contexts "
                           f"compared")
        for kind, values in self.latency.items():
            if values:
                self.dut._log.info(f"{label}: {kind} {len(values)} samples, max {max(values)} "
                                   f"cycles, mean {sum(values) / len(values):.0f}")
        for context, values in sorted(self.context_latency.items()):
            self.dut._log.info(f"{label}: context {context} block end done at most "
                               f"{max(values)} cycles after its frame closed ({len(values)} "
                               f"block ends)")
            self.check(not self.frame_budget or max(values) <= BLOCK_END_BOUND,
                       f"context {context}: block end took {max(values)} cycles, bound "
                       f"{BLOCK_END_BOUND}")
        self.check(not self.frame_budget or not self.latency["update"]
                   or max(self.latency["update"]) <= UPDATE_BOUND,
                   f"frame update took {max(self.latency['update'] or [0])} cycles, bound "
                   f"{UPDATE_BOUND}")
        self.check(not self.frame_budget or not self.latency["block_end"]
                   or max(self.latency["block_end"]) <= BLOCK_END_BOUND,
                   f"block end took {max(self.latency['block_end'] or [0])} cycles, bound "
                   f"{BLOCK_END_BOUND}")
        self.check(self.solves > 0, "no solve was checked")
        for context in list(self.operands):
            self.close_operands(context)
        missing = {c: len(q) for c, q in self.expected_operands.items() if q}
        self.check(not missing, f"operand sets never received (context: count) {missing}")
        leftover = [entry[0] for entry in self.theta_loads]
        self.check(not leftover, f"full resets without a theta load on contexts {leftover}")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


def random_group(rng, host_sample=0, order=None, block_len=None, forget=None):
    order = order or rng.randrange(1, MAX_ORDER + 1)
    taps = tuple(Tap(rng.randrange(1, 33), bool(rng.getrandbits(1)), bool(rng.getrandbits(1)))
                 for _ in range(MAX_ORDER))
    return ModelGroup(order=order, block_len=block_len or rng.randrange(4, MAX_BLOCK),
                      forget_enable=bool(rng.getrandbits(1)) if forget is None else forget,
                      forget=rng.randrange(58000, 65536), sigma0=rng.randrange(1 << 10, 1 << 24),
                      pivot_floor=rng.choice([0, 0, 1 << 12]), host_sample=host_sample,
                      taps=taps,
                      theta0=tuple(rng.randrange(-(1 << 26), 1 << 26) for _ in range(MAX_ORDER)))


def sample(rng, scale=1 << 18):
    return int(max(-(1 << 23), min((1 << 23) - 1, rng.gauss(0, scale))))


async def host_order2_scan(bench, rng, context, name, taps=()):
    """One host-sample context at order 2 with blocks of 4, HOST_U 77 and a scan with every zone
    enabled, whose model group is returned. The first taps of the group can be given."""
    group = random_group(rng, host_sample=1 << context, order=2, block_len=4, forget=False)
    group = replace(group, taps=tuple(taps) + group.taps[len(taps):])
    if not bench.check(await bench.commit(group), "commit not taken"):
        bench.finish(name)
    bench.frame_budget = False
    bench.held_u = 77
    bench.set_host_u(77)
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1
    return group


async def setup(dut, seed, group=None):
    bench = QrarrBench(dut, seed)
    await bench.start()
    await bench.cycles(RESET_SETTLE)
    if group is not None:
        if not bench.check(await bench.commit(group), "first commit never taken"):
            raise AssertionError(bench.errors[0])
    return bench


@cocotb.test()
async def test_host_random_orders(dut):
    """Host samples to every context, interleaved, random orders and block lengths, with and
    without forgetting; [R | b] compared through the read port after each configuration."""
    bench = await setup(dut, 11)
    rng = bench.rng
    for trial in range(4):
        group = random_group(rng, host_sample=(1 << ZONES) - 1, forget=trial % 2 == 1)
        if not bench.check(await bench.commit(group), f"trial {trial}: commit not taken"):
            break
        order = [c for c in range(ZONES) for _ in range(group.block_len * 3)]
        rng.shuffle(order)
        for context in order:
            bench.push(context, sample(rng), sample(rng))
        await bench.drain()
        await bench.compare_state()
    bench.finish("host random orders")


@cocotb.test()
async def test_frame_all_contexts(dut):
    """Every context active through zone items at order 8, interleaved updates and solves
    with all contexts ending their blocks in the same frame, and the latency bounds."""
    bench = await setup(dut, 12)
    rng = bench.rng
    group = random_group(rng, order=MAX_ORDER, block_len=6, forget=False)
    if not bench.check(await bench.commit(group), "commit not taken"):
        bench.finish("frame contexts")
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1
    for frame in range(24):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
        await bench.drain()
    await bench.compare_state()
    for frame in range(24, 40):
        present = {z: (sample(rng), sample(rng)) for z in range(ZONES) if rng.random() < 0.7}
        bench.frame(frame, present)
    await bench.drain()
    await bench.compare_state()
    bench.finish("frame contexts")


@cocotb.test()
async def test_staggered_block_ends(dut):
    """Blocks of 4 at order 8 whose ends fall in different frames: the zones give their first
    sample in frames 0, 1 and 2, so each frame ends the blocks of about a third of the
    contexts. Three frames arrive back to back, as behind a one-tag beat and a beat that closes
    two, and the block ends of the second and third frame must not wait for those of the first.
    The third model frame must come within one block-end frame and two update frames of the
    first item of the first. A run with every frame back to back fills the parking."""
    bench = await setup(dut, 14)
    rng = bench.rng
    group = random_group(rng, order=MAX_ORDER, block_len=4, forget=False)
    if not bench.check(await bench.commit(group), "commit not taken"):
        bench.finish("staggered")
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1
    first = {z: z % 3 for z in range(ZONES)}
    spans = []
    for start in range(0, 24, 3):
        for frame in range(start, start + 3):
            bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)
                                if frame >= first[z]})
        await bench.drain()
        if start >= 3:
            spans.append(bench.mframe_cycle[start + 2] - bench.first_take[start])
    bound = BLOCK_END_BOUND + 2 * UPDATE_BOUND
    bench.dut._log.info(f"staggered: first item of a frame to the model frame two behind, "
                        f"cycles {spans}, bound {bound}")
    bench.check(max(spans) <= bound, f"three frames with staggered block ends took "
                                     f"{max(spans)} cycles, bound {bound}")
    for frame in range(24, 48):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)
                            if rng.random() < 0.9})
    await bench.drain()
    await bench.compare_state()
    bench.finish("staggered")


@cocotb.test()
async def test_reset_mid_block(dut):
    """A restart in mid-block resets a context with its history, and an abort item passes
    through without samples."""
    bench = await setup(dut, 13)
    rng = bench.rng
    group = random_group(rng, order=4, block_len=10)
    bench.check(await bench.commit(group), "commit not taken")
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1
    for frame in range(30):
        restart = (1 << rng.randrange(ZONES)) if frame in (7, 15, 16) else 0
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)}, restart)
        if frame == 20:
            bench.abort(frame + 1)
    await bench.drain()
    await bench.compare_state()
    bench.finish("reset mid-block")


@cocotb.test()
async def test_hardware_reset_mid_block(dut):
    """A reset with samples, solves and theta returns in flight. Outputs stay quiet in
    reset and in the cycle after it, and the array works from a fresh commit afterwards."""
    bench = await setup(dut, 17)
    rng = bench.rng
    bench.held_u = sample(rng)
    for round_ in range(2):
        group = random_group(rng, host_sample=1, order=5, block_len=6)
        bench.check(await bench.commit(group), f"round {round_}: commit not taken")
        bench.scanning = 1
        bench.zone_enable = (1 << ZONES) - 2
        for frame in range(14):
            bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
            bench.push(0, sample(rng), sample(rng))
        await bench.cycles(300 + 200 * round_)
        bench.scanning = 0
        await bench.hardware_reset()
    group = random_group(rng, host_sample=1, order=4, block_len=5)
    bench.check(await bench.commit(group), "commit after reset not taken")
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 2
    for frame in range(12):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
        bench.push(0, sample(rng), sample(rng))
    await bench.drain()
    await bench.compare_state()
    bench.finish("hardware reset")


@cocotb.test()
async def test_model_commits(dut):
    """Commits taken at once by idle contexts (block off, zones off, host contexts with no
    sample), and at the block end by running ones, with and without a change of structure."""
    bench = await setup(dut, 14)
    rng = bench.rng
    bench.held_u = sample(rng)
    host = 1
    bench.check(await bench.commit(random_group(rng, host_sample=host, block_len=8)),
                "commit with the block off not taken at once")
    bench.scanning = 1
    bench.zone_enable = 0
    bench.check(await bench.commit(random_group(rng, host_sample=host, block_len=8)),
                "commit with every zone off not taken at once")
    bench.scanning = 0
    group = random_group(rng, host_sample=host, order=3, block_len=8)
    bench.check(await bench.commit(group), "third commit with the block off not taken at once")
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 2
    for frame in range(3):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
        bench.push(0, sample(rng), sample(rng))
    await bench.drain()

    # same structure: block reset at each block end
    same = replace(group, sigma0=group.sigma0 // 2 + 1, block_len=5)
    bench.commit_request = same
    await bench.cycles(4)
    bench.check(bench.pending, "commit with running contexts completed at once")
    for frame in range(3, 12):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
        bench.push(0, sample(rng), sample(rng))
        await bench.drain()
    bench.check(not bench.pending, "commit still pending after every block end")

    # new order: full reset at the block end
    bench.commit_request = replace(same, order=6)
    for frame in range(12, 30):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
        bench.push(0, sample(rng), sample(rng))
        await bench.drain()
    bench.check(not bench.pending, "order change still pending after every block end")
    await bench.compare_state()
    bench.finish("model commits")


@cocotb.test()
async def test_plant_sweep(dut):
    """The reference plant on every context with long runs and several block lengths."""
    bench = await setup(dut, 15)
    for block_len in (5, 10, 15, 64):
        unit = 1 << 12
        group = plant_group(block_len, 1.0, unit, host_sample=(1 << ZONES) - 1)
        bench.check(await bench.commit(group), f"N={block_len}: commit not taken")
        ys, us = plant_samples((3 if block_len > 16 else 6) * block_len, unit)
        for y, u in zip(ys, us):
            for context in range(ZONES):
                bench.push(context, y, u)
        await bench.drain(limit=200_000)
        await bench.compare_state([0, ZONES - 1])
    bench.finish("plant sweep")


@cocotb.test()
async def test_reset_group_scan(dut):
    """A scan right after reset with the reset values of the model group, whose taps have
    lag 0. The model reads a tap of lag 0 as 0, the value of a sample before the reset."""
    bench = await setup(dut, 18)
    rng = bench.rng
    bench.held_u = sample(rng)
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1
    for frame in range(2 * ModelGroup().block_len + 3):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
        await bench.drain()
    await bench.compare_state()
    bench.finish("reset group scan")


@cocotb.test()
async def test_random_sweep(dut):
    """Long random sweep: configurations, host and frame contexts mixed, backpressure on the
    pair and frame outputs, slow theta returns."""
    bench = await setup(dut, 16)
    rng = bench.rng
    bench.held_u = sample(rng)
    bench.pair_ready_rate = 0.6
    bench.mframe_ready_rate = 0.7
    bench.theta_delay = (0, 40)
    bench.scanning = 1
    frame = 0

    # the host contexts stay the same, as a push that meets a change of sample source at a
    # block end may be taken or discarded
    host = rng.getrandbits(ZONES)
    for trial in range(6):
        bench.zone_enable = rng.getrandbits(ZONES)
        group = random_group(rng, host_sample=host)
        await bench.drain()
        for context in bench.block.contexts:
            if (host >> context.index) & 1 and context.count:
                for _ in range(context.group.block_len - context.count):
                    bench.push(context.index, sample(rng), sample(rng))
        await bench.drain()

        # commit with every context idle, as a commit that meets a push in flight may find
        # the context idle or running
        bench.scanning = 0
        bench.check(await bench.commit(group), f"trial {trial}: commit not taken at once")
        bench.scanning = 1
        for _ in range(group.block_len * 4):
            samples = {z: (sample(rng), sample(rng)) for z in range(ZONES)
                       if (bench.zone_enable >> z) & 1 and rng.random() < 0.9}
            bench.frame(frame, samples)
            frame += 1
            for context in range(ZONES):
                if (host >> context) & 1 and rng.random() < 0.5:
                    bench.push(context, sample(rng), sample(rng))
        await bench.drain(limit=400_000)
        await bench.finish_blocks(frame)
        frame += 2 * MAX_BLOCK
        bench.check(not bench.pending and bench.commit_request is None,
                    f"trial {trial}: commit still pending after four blocks of samples")
        await bench.compare_state()
    bench.finish("random sweep")


async def pair_wait_scan(bench, depth):
    """Order 8 with every context ending its block in the same frame, then a hardware reset
    and a model commit that each meet at least depth waiting places, with the state compared
    after each. Returns the wait queue figures seen."""
    dut = bench.dut
    rng = bench.rng

    # The frame budget assumes fw_pred takes pairs at the rate of its divider, far faster than
    # a take every T_take cycles, so only the scheduler bound of the assertions applies here.
    bench.frame_budget = False
    bench.theta_delay = (0, 40)

    group = random_group(rng, order=MAX_ORDER, block_len=4, forget=False)
    bench.check(await bench.commit(group), "commit not taken")
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1

    async def deep_wait():
        start = bench.cycle
        while int(dut.sched_wait_count.value) < 2 and bench.cycle - start < 4_000:
            await bench.cycles(1)
        bench.progress = bench.cycle
        return int(dut.sched_wait_count.value)

    def frames(first, count):
        for frame in range(first, first + count):
            bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})

    # block ends only
    frames(0, 3 * group.block_len)
    await bench.drain(limit=200_000)
    await bench.compare_state()

    # hardware reset among waiting places
    frames(100, group.block_len)
    waiting = await deep_wait()
    if depth:
        bench.check(waiting >= depth, f"{waiting} places waited at the hardware reset")
    bench.scanning = 0
    await bench.hardware_reset()
    await bench.drain(limit=200_000)
    group = random_group(rng, order=MAX_ORDER, block_len=4, forget=True)
    bench.check(await bench.commit(group), "commit after reset not taken")
    bench.scanning = 1
    frames(200, 2 * group.block_len)
    await bench.drain(limit=200_000)
    await bench.compare_state()

    # model commit among waiting places, with a new order at the block end
    frames(300, group.block_len)
    await deep_wait()
    bench.commit_request = replace(group, order=MAX_ORDER - 2, sigma0=group.sigma0 // 2 + 1)
    await bench.cycles(8)
    bench.check(bench.commit_request is None, "commit not presented")
    if depth:
        bench.check(bench.commit_waits >= depth,
                    f"commit presented with {bench.commit_waits} places waiting")
    frames(400, 2 * group.block_len)
    await bench.drain(limit=200_000)
    await bench.finish_blocks(500)
    bench.check(not bench.pending, "commit still pending after every block end")
    await bench.compare_state()

    waits = bench.waits
    dut._log.info(f"pair waits: deepest queue {waits['deepest']}, head wraps {waits['wraps']}, "
                  f"grants with a push {waits['grant_push']}")
    return waits


@cocotb.test()
async def test_pair_stall_waits(dut):
    """Every context ends its block in the same frame at order 8 while the pair consumer
    holds its ready low for up to 39 cycles at a time, one cycle short of T_take, so places
    queue for the pair slots. A hardware reset and a model commit each meet several waiting
    places, and the state is compared with the model after each."""
    bench = await setup(dut, 19)
    bench.pair_stall = T_TAKE - 1

    # no place waited with four contexts, so the wait checks apply to 16 only
    deep = ZONES == 16

    waits = await pair_wait_scan(bench, 2 if deep else 0)
    if deep:
        bench.check(waits["deepest"] >= 2, f"deepest wait queue {waits['deepest']}")
        bench.check(waits["wraps"] > 0, "the wait queue head never wrapped")
        bench.check(waits["grant_push"] > 0, "no grant from the queue met a push")
    bench.finish("pair stall waits")


@cocotb.test()
async def test_pair_slow_consumer(dut):
    """The scan of test_pair_stall_waits with the pair consumer taking one pair every T_take
    cycles, the slowest that the specification allows. The first place of every context holds
    a slot, and at most two of those pairs are taken before the second places become ready,
    one load and one solve level later, so at least two places wait with four contexts too."""
    bench = await setup(dut, 20)
    bench.pair_period = T_TAKE
    waits = await pair_wait_scan(bench, 2)
    bench.check(waits["wraps"] > 0, "the wait queue head never wrapped")
    bench.finish("pair slow consumer")


@cocotb.test()
async def test_fetch_every_step(dut):
    """Order 8 with lags 1 to 32 on every context, 27 frames with about a fifth of the samples
    missing after the first two. HOST_U changes from frame to frame, and in the total-body
    variant the even zones take their own u. Every operand set must hold all eight steps,
    whatever horizon a later frame predicts, with the lane pairing and tap order of the fetch."""
    bench = await setup(dut, 21)
    rng = bench.rng
    bench.lane_rule = True
    group = random_group(rng, order=MAX_ORDER, block_len=5, forget=True)

    # y taps at even and u taps at odd positions, so the short lags reach past the newest sample
    lags = (1, 2, 3, 4, 6, 8, 16, 32)
    group = replace(group, taps=tuple(Tap(lag, i % 2 == 1, bool(rng.getrandbits(1)))
                                      for i, lag in enumerate(lags)),
                    ext_source=0x5555 & ((1 << ZONES) - 1) if VARIANT else 0)
    if not bench.check(await bench.commit(group), "commit not taken"):
        bench.finish("fetch every step")
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1
    before = dict(bench.operand_counts)
    samples = 0
    for frame in range(27):
        present = {z: (sample(rng), sample(rng)) for z in range(ZONES)
                   if frame < 2 or rng.random() < 0.8}
        bench.set_host_u(sample(rng))
        bench.frame(frame, present)
        samples += len(present)
        await bench.drain()

    # a y tap of lag L refers to the prediction at steps L + 1 to 8
    sets, references = bench.operands_since(before)
    per_set = sum(max(0, STEPS - tap.lag) for tap in group.taps if not tap.src_u)
    dut._log.info(f"{sets} operand sets, {references} prediction references")
    bench.check(sets == samples, f"{sets} operand sets compared, {samples} samples taken")
    bench.check(references == per_set * sets,
                f"{references} operands refer to a prediction step in {sets} sets, expected "
                f"{per_set} a set")
    await bench.compare_state()
    bench.finish("fetch every step")


@cocotb.test()
async def test_taps_past_newest(dut):
    """Taps y lag 1, y lag 2 and u lag 1, so steps 2 to 8 take the newest u, held, and the
    predictions of the steps before. Then the same lags with y lag 1 and u lag 1 negated and a
    fourth tap of u lag 2. HOST_U changes from frame to frame, so the newest u differs from the
    one before, and in the total-body variant the even zones take their own u instead."""
    bench = await setup(dut, 22)
    rng = bench.rng
    bench.lane_rule = True
    external = 0x5555 & ((1 << ZONES) - 1) if VARIANT else 0
    first = replace(random_group(rng, order=3, block_len=8, forget=False),
                    ext_source=external)
    first = replace(first, taps=(Tap(1, False, False), Tap(2, False, False),
                                 Tap(1, True, False)) + first.taps[3:])
    second = replace(first, order=4, taps=(Tap(1, False, True), Tap(2, False, False),
                                           Tap(1, True, True), Tap(2, True, False))
                     + first.taps[4:])
    frame = 0
    for phase, group in enumerate((first, second)):
        bench.scanning = 0
        if not bench.check(await bench.commit(group), f"phase {phase}: commit not taken"):
            break
        bench.scanning = 1
        bench.zone_enable = (1 << ZONES) - 1
        before = dict(bench.operand_counts)
        for _ in range(12):
            bench.set_host_u(sample(rng))
            bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
            frame += 1
            await bench.drain()
        sets, references = bench.operands_since(before)

        # y lag 1 refers at steps 2 to 8, y lag 2 at steps 3 to 8
        bench.check(sets == 12 * ZONES, f"phase {phase}: {sets} operand sets compared")
        bench.check(references == 13 * sets, f"phase {phase}: {references} operands refer to "
                                             f"a prediction step in {sets} sets")
        await bench.compare_state()
    bench.finish("taps past newest")


@cocotb.test()
async def test_ext_source_every_context(dut):
    """EXT_SOURCE set for every context, with u taps at lags 1 and 2 beside a y tap. The
    clinical variant has no transaxial signal and takes HOST_U whatever EXT_SOURCE holds, the
    total-body variant takes the zone's own u. HOST_U and the zone u differ in every frame, so
    [R | b] and every operand set show which one the array took."""
    bench = await setup(dut, 24)
    rng = bench.rng
    group = random_group(rng, order=3, block_len=8, forget=False)
    group = replace(group, ext_source=0xFFFF,
                    taps=(Tap(1, True, False), Tap(2, True, True), Tap(1, False, False))
                    + group.taps[3:])
    if not bench.check(await bench.commit(group), "commit not taken"):
        bench.finish("external source")
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1
    for frame in range(3 * group.block_len):
        bench.set_host_u(sample(rng))
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
        await bench.drain()
    await bench.compare_state()
    bench.finish("external source")


@cocotb.test()
async def test_block_len_limit(dut):
    """BLOCK_LEN 1,024, the largest block, on one host-sample context with the reference plant.
    The status word counts to 1,023, the 1,024th sample ends the block with a solve, and the
    count starts again from 0."""
    bench = await setup(dut, 23)
    unit = 1 << 12
    group = plant_group(BLOCK_LIMIT, 1.0, unit, host_sample=1)
    if not bench.check(await bench.commit(group), "commit not taken"):
        bench.finish("block length limit")
    ys, us = plant_samples(BLOCK_LIMIT + 1, unit)
    context = bench.block.contexts[0]
    pushed = 0
    for point in (BLOCK_LIMIT - 1, BLOCK_LIMIT, BLOCK_LIMIT + 1):
        for y, u in zip(ys[pushed:point], us[pushed:point]):
            bench.push(0, y, u)
        pushed = point
        await bench.drain()
        await bench.compare_state([0])
        bench.check(context.count == point % BLOCK_LIMIT and bench.solves == point // BLOCK_LIMIT,
                    f"after {point} samples: model count {context.count} and {bench.solves} "
                    f"solves, expected {point % BLOCK_LIMIT} and {point // BLOCK_LIMIT}")
    bench.check(len(context.blocks) == 1, f"{len(context.blocks)} blocks ended in the model")
    for index, record in enumerate(context.blocks):
        error = relative_error(theta_float(record.theta[:group.order]), lstsq_theta(record, unit))
        dut._log.info(f"block {index} of {len(record.rows)} samples: theta "
                      f"{theta_float(record.theta[:group.order])}, {error:.2e} from lstsq")
        bench.check(len(record.rows) == BLOCK_LIMIT and error < LSTSQ_LIMIT,
                    f"block {index} of {len(record.rows)} samples: theta {error:.2e} from lstsq")
    bench.finish("block length limit")


async def host_load(bench, contexts, state, floor=None):
    """Pushes a host sample to the next of contexts that is not engaged whenever no push is
    waiting, until state["done"]. With floor, a sample that ends a block goes first while fewer
    than floor host block ends are in flight, and waits while floor or more are. Counts the
    cycles with host_quiet high, those in which a host block end of contexts is in flight, and
    those with neither such a block end nor a row of contexts in the tap unit (gaps)."""
    dut = bench.dut
    inner = dut.dut
    rng = bench.rng
    mask = sum(1 << c for c in contexts)

    def ends_block(context):
        model = bench.block.contexts[context]
        return model.count + 1 >= model.group.block_len

    while not state["done"]:
        await RisingEdge(dut.clk)
        state["cycles"] += 1
        state["quiet"] += int(inner.host_quiet.value)
        solving = bool(int(inner.solving.value) & mask)
        row = (not int(inner.taps_idle.value) and (mask >> int(inner.taps_ctx.value)) & 1) \
            or (int(inner.row_done.value) and (mask >> int(inner.row_ctx.value)) & 1)
        state["solving"] += int(solving)
        state["gaps"] += int(not solving and not row)
        if bench.push_current is not None or bench.push_queue:
            continue
        engaged = int(inner.engaged.value)
        free = [(state["turn"] + k) % len(contexts) for k in range(len(contexts))
                if not (engaged >> contexts[(state["turn"] + k) % len(contexts)]) & 1]
        if floor is not None:
            in_flight = bin(int(inner.solving.value) & mask).count("1")
            ending = [index for index in free if ends_block(contexts[index])]
            others = [index for index in free if index not in ending]
            free = ending + others if in_flight < floor else others
        if free:
            bench.push(contexts[free[0]], sample(rng), sample(rng))
            state["turn"] = free[0] + 1


async def host_load_scan(bench, host, floor=None):
    """Order 8 with blocks of 4 and the contexts of host host-sample and kept busy by
    host_load with floor. Returns the load state."""
    rng = bench.rng
    group = random_group(rng, host_sample=host, order=MAX_ORDER, block_len=4, forget=False)
    bench.check(await bench.commit(group), "commit not taken")
    bench.frame_budget = False
    bench.held_u = 1234
    bench.set_host_u(1234)
    contexts = [c for c in range(ZONES) if (host >> c) & 1]
    state = dict(done=False, quiet=0, solving=0, gaps=0, cycles=0, turn=0)
    cocotb.start_soon(host_load(bench, contexts, state, floor))
    return state


@cocotb.test()
async def test_host_solves_frame_handover(dut):
    """Three host-sample contexts at order 8 with blocks of 4 are pushed again as soon as each
    is free, so a host solve is in flight most of the time. The frames of the frame-path
    contexts are still handed over within 4,096 cycles."""
    bench = await setup(dut, 21)
    rng = bench.rng
    hosts = int(os.environ.get("HOST_CONTEXTS", "3"))
    host = (1 << hosts) - 1
    state = await host_load_scan(bench, host)
    await bench.cycles(6000)
    quiet_before = state["quiet"]
    bench.scanning = 1
    bench.zone_enable = ((1 << ZONES) - 1) & ~host
    start = bench.cycle
    for frame in range(2):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)
                            if not (host >> z) & 1})
    await bench.cycles(20000)
    took = [bench.mframe_cycle.get(f) for f in range(2)]
    solves = bench.solves
    dut._log.info(f"host hold: host_quiet high in {quiet_before} of the first 6000 cycles and "
                  f"{state['quiet'] - quiet_before} of the next 20000, model frames at "
                  f"{[None if t is None else t - start for t in took]} cycles after the first "
                  f"item, {solves} solves checked")
    bench.check(all(t is not None and t - start <= 4096 for t in took),
                f"model frames {took} not handed over within 4096 cycles of cycle {start}")
    state["done"] = True
    await bench.drain()
    bench.finish("host hold")


# Frames of the frame-path contexts under a host load in every other context. They come
# further apart than the bound, so the host samples taken while one waits never wait for its
# bank half, and the load goes on until it is handed over.
LOAD_FRAMES = 4
LOAD_SPACING = 5000
LOAD_BOUND = 4096
LOAD_FLOOR = 6
LOAD_SHARE = 0.95

# theta returns at the end of the 200 cycles that the latency budget gives the parameter
# divisions and the return, which keeps each host block end in flight for longest
THETA_SLOW = (150, 200)


@cocotb.test()
async def test_host_block_ends_every_context(dut):
    """Every context but 0 and 1 is host-sample at order 8 with blocks of 4. The host pushes as
    fast as the contexts take samples and ends another block whenever fewer than six host block
    ends are in flight, so in the total-body variant one is in flight in nearly every cycle.
    Contexts 0 and 1 take a frame every 5,000 cycles. Every model frame must be handed over
    within 4,096 cycles of its first item, as a frame waits only for the host block ends taken
    up to its last item, at most one of each context."""
    bench = await setup(dut, 26)
    rng = bench.rng
    path = 0x3
    host = ((1 << ZONES) - 1) & ~path
    state = await host_load_scan(bench, host, floor=LOAD_FLOOR)
    bench.theta_delay = THETA_SLOW
    await bench.cycles(2000)
    bench.scanning = 1
    bench.zone_enable = path
    start = bench.cycle
    before = dict(state)
    for frame in range(LOAD_FRAMES):
        while bench.cycle < start + frame * LOAD_SPACING:
            await bench.cycles(1)
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(2)})
    limit = start + (LOAD_FRAMES - 1) * LOAD_SPACING + LOAD_BOUND + 1000
    while len(bench.mframe_cycle) < LOAD_FRAMES and bench.cycle < limit:
        await bench.cycles(1)
    cycles, solving, gaps = (state[key] - before[key] for key in ("cycles", "solving", "gaps"))
    state["done"] = True
    await bench.drain()
    spans = [bench.mframe_cycle[f] - bench.first_take[f] if f in bench.mframe_cycle else None
             for f in range(LOAD_FRAMES)]
    dut._log.info(f"host block ends: a host block end in flight in {solving} of {cycles} cycles, "
                  f"{gaps} cycles without a host block end or row, model frames {spans} cycles "
                  f"after their first item, {bench.solves} solves checked")

    # Two host-sample contexts (clinical) cannot keep a block end in flight in every cycle,
    # because each takes three plain updates between its block ends.
    bench.check(not VARIANT or solving >= LOAD_SHARE * cycles,
                f"a host block end in flight in only {solving} of {cycles} cycles")
    bench.check(all(span is not None and span <= LOAD_BOUND for span in spans),
                f"model frames {spans} cycles after their first item, bound {LOAD_BOUND}")
    bench.finish("host block ends")


async def host_block_end_at_frame(dut, seed, name, head):
    """The last context is host-sample at order 8 with blocks of 4, and its fourth host sample
    is taken while the items of frame 0 of the other contexts go in, with head set while frame 0
    still takes items, else once its last item has been taken. Theta comes back at the end of
    its 200 cycles. Returns the bench and what was seen."""
    bench = await setup(dut, seed)
    rng = bench.rng
    inner = dut.dut
    h = ZONES - 1
    group = random_group(rng, host_sample=1 << h, order=MAX_ORDER, block_len=4, forget=False)
    bench.check(await bench.commit(group), "commit not taken")
    bench.frame_budget = False
    bench.theta_delay = THETA_SLOW
    bench.held_u = 77
    bench.set_host_u(77)
    bench.scanning = 1
    bench.zone_enable = ((1 << ZONES) - 1) & ~(1 << h)
    for _ in range(group.block_len - 1):
        bench.push(h, sample(rng), 77)
    await bench.drain()
    await bench.wait_for(lambda: not (int(inner.engaged.value) >> h) & 1,
                         f"context {h} free of its block")
    seen = dict(tag=None, head=None, solving=None, done=None)

    # the values that the next rising edge samples, as the bench drives at the falling edge
    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(inner.host_take.value) and int(inner.tap_start.value) \
                    and int(inner.tap_ctx.value) == h:
                seen["tag"] = int(inner.tap_slot.value)
            if int(inner.head_done.value) and seen["done"] is None:
                seen["done"] = bench.cycle
            if int(inner.offer.value) and seen["head"] is None:
                seen["head"] = int(inner.head_slot_r.value)
                seen["solving"] = (int(inner.solving.value) >> h) & 1

    async def items_taken():
        for _ in range(READ_LIMIT + ZONES):
            if not bench.zone_queue and bench.zone_current is None:
                return
            await bench.cycles(1)
        bench.check(False, f"items of frame 0 not taken within {READ_LIMIT + ZONES} cycles")

    cocotb.start_soon(watch())
    bench.frame(0, {z: (sample(rng), sample(rng)) for z in range(ZONES) if z != h})
    last = bench.zone_queue.pop() if head else None
    await items_taken()
    bench.push(h, sample(rng), 77)
    if head:
        await bench.wait_for(bench.pushed, f"the push to context {h}")
        bench.zone_queue.append(last)
        await items_taken()
    closed = bench.cycle

    def takes():
        return [t for t in bench.theta_take_cycles.get(h, []) if t >= closed]

    while not (0 in bench.mframe_cycle and takes()) and bench.cycle < closed + LOAD_BOUND:
        await bench.cycles(1)
    await bench.drain()
    takes = takes()
    seen.update(closed=closed, take=takes[0] if takes else None,
                offer=bench.offer_cycle.get(0), taken=bench.mframe_cycle.get(0))
    dut._log.info(f"{name}: last item at {closed}, context {h} tagged slot {seen['tag']}, head "
                  f"slot {seen['head']} done at {seen['done']} and offered at {seen['offer']} "
                  f"with the context solving {seen['solving']}, model frame taken at "
                  f"{seen['taken']}, theta take at {seen['take']}")
    bench.check(all(seen[key] is not None for key in ("tag", "head", "done", "take", "taken")),
                f"{name}: push, hand-over or theta take missing: {seen}")
    return bench, seen


@cocotb.test()
async def test_host_block_end_later_slot(dut):
    """The block-end host sample of the last context is taken after the last item of frame 0,
    so it counts for the slot after that frame. The model frame of frame 0 is handed over while
    that block end is in flight, before its theta take."""
    name = "host block end of a later slot"
    bench, seen = await host_block_end_at_frame(dut, 27, name, head=False)
    if seen["take"] is not None and seen["taken"] is not None:
        bench.check(seen["taken"] < seen["take"],
                    f"model frame taken at {seen['taken']}, after the theta take at "
                    f"{seen['take']} of a block end of a later slot")
        bench.check(seen["tag"] != seen["head"],
                    f"the host sample was tagged with the head slot {seen['head']}")
        bench.check(seen["solving"] == 1, "the context was not solving at the offer")
    bench.finish(name)


@cocotb.test()
async def test_host_block_end_head_slot(dut):
    """The block-end host sample of the last context is taken while frame 0 still takes items,
    so it counts for frame 0. Frame 0 is done before that block end, and its model frame is
    offered only after the theta take, and then within the update budget."""
    name = "host block end of the head slot"
    bench, seen = await host_block_end_at_frame(dut, 28, name, head=True)
    if seen["take"] is not None and seen["offer"] is not None and seen["done"] is not None:
        bench.check(seen["tag"] == seen["head"],
                    f"the host sample was tagged with slot {seen['tag']}, not the head slot "
                    f"{seen['head']}")
        bench.check(seen["done"] < seen["take"] < seen["offer"] <= seen["take"] + UPDATE_BOUND,
                    f"frame 0 done at {seen['done']}, model frame offered at {seen['offer']}, "
                    f"theta take at {seen['take']}")
    bench.finish(name)


# offsets of a later host row's end from the offer, one frame each
ROW_OFFSETS = range(-12, 13)


@cocotb.test()
async def test_host_row_ends_at_handover(dut):
    """The last context is host-sample with blocks of 32 and takes one host sample before the
    first item of each frame, so its latest sample counts for the head slot but it does not
    solve until the end. Frame 0 gives the cycles from the last item to the offer and from a push to the end
    of its row. In each later frame the second-last context, host-sample too, is pushed so that
    its row, which counts for the next slot, ends from 12 cycles before the offer to 12 after
    it. The bench checks the offer cycle throughout, and the model frame must be offered in the
    cycle in which the head slot is done, whatever that row does. Both host contexts then end
    their blocks."""
    bench = await setup(dut, 29)
    rng = bench.rng
    inner = dut.dut
    h = ZONES - 1
    g = ZONES - 2
    hosts = (1 << h) | (1 << g)
    group = random_group(rng, host_sample=hosts, order=MAX_ORDER, block_len=32, forget=False)
    bench.check(await bench.commit(group), "commit not taken")
    bench.frame_budget = False
    bench.held_u = 77
    bench.set_host_u(77)
    bench.scanning = 1
    bench.zone_enable = ((1 << ZONES) - 1) & ~hosts
    rows = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(inner.row_done.value) and int(inner.row_ctx.value) == g:
                rows.append(bench.cycle)

    def free():
        return not int(inner.engaged.value) & hosts

    cocotb.start_soon(watch())
    lead = span = None
    met = []
    for frame in range(len(ROW_OFFSETS) + 1):
        await bench.wait_for(free, f"frame {frame}: host contexts free")
        bench.push(h, sample(rng), 77)
        await bench.wait_for(bench.pushed, f"frame {frame}: push to context {h}")
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)
                            if not (hosts >> z) & 1})
        await bench.wait_for(lambda: frame in bench.offer_cycle or bench.pending_frames,
                             f"frame {frame}: last item")
        closed = bench.pending_frames[0]["last_take"] if bench.pending_frames else None
        if frame == 0:
            await bench.wait_for(lambda: 0 in bench.offer_cycle, "frame 0: offer")
            lead = bench.offer_cycle[0] - closed
            await bench.drain()
            start = bench.cycle + 1
            bench.push(g, sample(rng), 77)
            await bench.wait_for(lambda: rows and rows[-1] > start, f"row of context {g}")
            span = rows[-1] - start
        elif closed is not None:
            offset = ROW_OFFSETS[frame - 1]
            while bench.cycle + 1 < closed + lead - span + offset:
                await bench.cycles(1)
            bench.push(g, sample(rng), 77)
            await bench.wait_for(
                lambda: frame in bench.offer_cycle and rows and rows[-1] > closed,
                f"frame {frame}: offer and row of context {g}")
            if frame in bench.offer_cycle and bench.offer_cycle[frame] == rows[-1] + 1:
                met.append(offset)
        await bench.drain()
    for context in (h, g):
        model = bench.block.contexts[context]
        for _ in range(model.group.block_len - model.count):
            bench.push(context, sample(rng), 77)
    await bench.drain()
    dut._log.info(f"host row at the hand-over: offer {lead} cycles after the last item, row "
                  f"{span} cycles after its push, rows of context {g} ended in the cycle of the "
                  f"offer at offsets {met}")
    bench.check(len(bench.mframe_cycle) == len(ROW_OFFSETS) + 1,
                f"{len(bench.mframe_cycle)} of {len(ROW_OFFSETS) + 1} model frames handed over")
    bench.check(met, f"no row of context {g} ended in the cycle of an offer")
    bench.finish("host row at the hand-over")


@cocotb.test()
async def test_host_sample_off_old_frame(dut):
    """A commit clears HOST_SAMPLE of the last context with the stamp at frame 0, and the block
    end that takes it falls after the first item of frame 0 while the item of frame 0xFFFF is
    still parked. Frame 0xFFFF closed before the commit and keeps the old HOST_SAMPLE bit, so
    the context starts no frame-path row for it and predicts 0 there. The sample of frame 0
    follows the block end, so the context takes it from the frame path."""
    bench = await setup(dut, 22)
    rng = bench.rng
    c = ZONES - 1
    group = await host_order2_scan(bench, rng, c, "host sample off")
    for f in range(0xFFF0, 0xFFF4):
        bench.frame(f, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
        await bench.drain()
    for _ in range(3):
        bench.push(c, sample(rng), 77)
    await bench.drain()
    events = []

    async def watch():
        inner = dut.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(inner.theta_take.value) and int(inner.theta_ctx.value) == c:
                events.append((bench.cycle, "theta take", int(inner.theta_full.value)))
            if int(inner.park_pop.value) and int(inner.park_ctx.value) == c:
                events.append((bench.cycle, "park pop", int(inner.park_skip.value)))
            if int(inner.tap_start.value) and int(inner.tap_ctx.value) == c:
                events.append((bench.cycle, "row", int(inner.tap_after.value)))

    cocotb.start_soon(watch())
    bench.theta_delay = (10**7, 10**7)
    bench.commit_request = replace(group, host_sample=0)
    await bench.cycles(20)
    bench.push(c, sample(rng), 77)
    while not any(entry[1] == c for entry in bench.theta_queue):
        await bench.cycles(1)
    last_place = bench.cycle

    # The operand set of the last host row, if its fetch runs before the full theta take clears
    # it, carries no expectation. It is closed before the first frame-path set of the context
    # opens, as sets are matched to frame samples in order.
    taps = dut.dut.u_taps
    for _ in range(READ_LIMIT):
        fetched = int(taps.fetch_active_r.value) and int(taps.fetch_ctx_r.value) == c
        if not (int(taps.fetch_r.value) >> c) & 1 and not fetched:
            break
        await bench.cycles(1)
    else:
        raise AssertionError(f"cycle {bench.cycle}: context {c} still marked or fetched "
                             f"{READ_LIMIT} cycles after its last place")
    await bench.cycles(4)
    bench.close_operands(c)
    bench.frame(0xFFFF, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
    bench.frame(0, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
    while len(bench.zone_queue) > ZONES - 2:
        await bench.cycles(1)
    entry = next(e for e in bench.theta_queue if e[1] == c)
    bench.theta_queue.remove(entry)
    bench.theta_queue.appendleft((bench.cycle,) + entry[1:])
    dut._log.info(f"host sample off: theta released {bench.cycle - last_place} cycles after "
                  f"the last pair")
    await bench.cycles(600)
    for event in events:
        dut._log.info(f"host sample off: {event}")
    old_rows = [e for e in events if e[1] == "row" and e[2] == 0
                and any(t[1] == "theta take" and t[0] < e[0] for t in events)]
    assert not old_rows, f"frame-path rows of a frame before the commit: {old_rows}"
    bench.theta_delay = (0, 8)
    bench.theta_queue = deque((bench.cycle,) + e[1:] for e in bench.theta_queue)
    await bench.drain()
    bench.finish("host sample off")


@cocotb.test()
async def test_host_sample_off_item_before_push(dut):
    """A commit clears HOST_SAMPLE of the last context, whose next host sample ends its block.
    Its item of frame 0 reaches the array while the rows of the lower zones hold the taps, and
    that host sample is pushed only then, so it starts ahead of the parked item. The context
    is host-sample until that block end, so it ignores the item of frame 0 and starts no
    frame-path row for it, and its state after the full reset is compared with the model."""
    bench = await setup(dut, 24)
    rng = bench.rng
    inner = dut.dut
    c = ZONES - 1
    group = await host_order2_scan(bench, rng, c, "host item before push")
    for _ in range(3):
        bench.push(c, sample(rng), 77)
    await bench.drain()

    # the frames fetch the last host sample, so the context is neither busy nor marked
    for f in range(0xFFF0, 0xFFF4):
        bench.frame(f, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
        await bench.drain()
    assert not (int(inner.engaged.value) >> c) & 1, f"context {c} still engaged"
    events = []

    def field(signal, index, width):
        return (int(signal.value) >> (index * width)) & ((1 << width) - 1)

    # the values that the next rising edge samples, as the bench drives at the falling edge
    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(inner.theta_take.value) and int(inner.theta_ctx.value) == c:
                events.append((bench.cycle, "theta take", int(inner.theta_full.value)))
            if int(inner.park_pop.value) and int(inner.park_ctx.value) == c:
                events.append((bench.cycle, "park pop", int(inner.park_skip.value)))
            if int(inner.host_take.value) and int(inner.host_ctx.value) == c:
                events.append((bench.cycle, "push", int(inner.tap_start.value)))
            if int(inner.tap_start.value) and int(inner.tap_ctx.value) == c:
                slot = int(inner.tap_slot.value)
                events.append((bench.cycle, "row", field(inner.slot_frame_r, slot, 16)))

    cocotb.start_soon(watch())
    bench.commit_request = replace(group, host_sample=0)
    await bench.cycles(20)
    assert int(inner.live_r.value), "commit not live"

    # every item of frame 0 is in, and the one of the last context is still parked
    bench.frame(0, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
    for _ in range(READ_LIMIT):
        if not bench.zone_queue and bench.zone_current is None:
            break
        await bench.cycles(1)
    else:
        raise AssertionError(f"items of frame 0 not taken within {READ_LIMIT} cycles")
    await bench.cycles(1)
    parked = field(inner.park_count_r, c, 2)
    assert parked == 1, f"context {c} has {parked} parked items when its sample is pushed"
    bench.push(c, sample(rng), 77)
    await bench.drain()
    await bench.compare_state([c])
    for event in events:
        dut._log.info(f"host item before push: {event}")
    pushes = [e for e in events if e[1] == "push" and e[2]]
    pops = [e for e in events if e[1] == "park pop"]
    assert pushes and pops and pushes[0][0] < pops[0][0], \
        f"the push did not start ahead of the parked item: {events}"
    assert any(e[1] == "theta take" and e[2] for e in events), \
        f"no full theta take of context {c}: {events}"
    rows = [e for e in events if e[1] == "row" and e[0] > pushes[0][0] and e[2] == 0]
    assert not rows, (f"context {c} starts a frame-path row for frame 0, whose item reached "
                      f"it before the block-end host sample: {rows}")
    bench.finish("host item before push")


@cocotb.test()
async def test_fresh_flag_full_reset(dut):
    """Context 0 is host-sample with its block just ended, and frame 0x10 is offered with
    mframe_ready low. A commit with a new THETA0 is then requested. The model frame is taken
    with a fresh bit for context 0 that matches the theta snapshot of the take, so a fresh bit
    of 1 is never taken after a THETA0 load that followed the offer."""
    bench = await setup(dut, 23)
    rng = bench.rng
    h = 0
    group = await host_order2_scan(bench, rng, h, "fresh flag")
    for _ in range(4):
        bench.push(h, sample(rng), 77)
    await bench.drain()
    loads = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.theta_load_valid.value) and int(dut.theta_load_ctx.value) == h:
                loads.append(bench.cycle)

    cocotb.start_soon(watch())
    bench.mframe_ready_rate = 0.0
    bench.frame(0x10, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
    while not int(dut.mframe_valid.value):
        await bench.cycles(1)
    offered = bench.cycle
    fresh = int(dut.mframe_fresh.value) >> h & 1
    bench.commit_request = replace(group, theta0=tuple(v + 1 for v in group.theta0))
    for _ in range(200):
        if loads:
            break
        await bench.cycles(1)
    await bench.cycles(4)
    bench.mframe_ready_rate = 1.0
    while 0x10 not in bench.mframe_cycle:
        await bench.cycles(1)
    taken = bench.mframe_cycle[0x10]
    dut._log.info(f"fresh flag: offered at {offered} with fresh bit {fresh} for context {h}, full "
                  f"reset loads of context {h} at {loads}, model frame taken at {taken}")
    assert not (fresh and loads and offered < loads[0] < taken), \
        "model frame taken after a THETA0 load of a host-sample context still marks it fresh"
    await bench.drain()
    bench.finish("fresh flag")


@cocotb.test()
async def test_full_take_at_fetch_start(dut):
    """Every context ends its block of 4 in one frame after a commit that changes the order,
    so each block end takes a full theta take. The frame two ahead of it is held at the
    hand-over while the rows and solves run, so the fetches of the block-end frame wait for
    their bank half. The theta return of context 0 is then held until its fetch is picked and
    offered in the cycle of the pick, in the cycle in which the fetch would start, and in the
    first cycle of the fetch, one commit each. A take before the start clears the mark, so the
    fetch never starts and the frame predicts 0 for the context. A take in the cycle of the
    start holds the start. The operand sets of every later sample are compared with the model,
    which takes the new order and an empty history."""
    bench = await setup(dut, 25)
    rng = bench.rng
    inner = dut.dut
    taps = inner.u_taps
    c = 0
    slot_w = 2
    ctx_w = 4 if ZONES == 16 else 2
    group = random_group(rng, order=4, block_len=4, forget=False)
    if not bench.check(await bench.commit(group), "commit not taken"):
        bench.finish("full take at fetch start")
    bench.frame_budget = False
    bench.held_u = sample(rng)
    bench.scanning = 1
    bench.zone_enable = (1 << ZONES) - 1
    frame = 0
    for _ in range(group.block_len):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
        frame += 1
    await bench.drain()

    state = dict(mode=None, released=None, takes=[], starts=[])

    def bit(signal, index, width=1):
        return (int(signal.value) >> (index * width)) & ((1 << width) - 1)

    def go_ready(context):
        """The start conditions of the pick register other than the theta hold."""
        return (int(taps.pick_valid_r.value) and int(taps.pick_ctx_r.value) == context
                and bit(taps.fetch_r, context) and not int(taps.fetch_active_r.value)
                and bit(inner.fetch_open, int(taps.pick_slot_r.value))
                and not (int(taps.row_phase_r.value) != 0
                         and int(taps.row_ctx_r.value) == context))

    def gate(entry):
        if entry[1] != c or state["released"] is not None:
            return True
        mode = state["mode"]
        if mode == "pick":
            slot = int(taps.pick_slot.value)
            ready = (int(taps.pick_any.value) and bit(taps.slot_first, slot, ctx_w) == c
                     and not int(taps.fetch_active_r.value) and not go_ready(c))
        elif mode == "start":
            ready = go_ready(c)
        else:
            ready = (int(taps.fetch_active_r.value) and int(taps.fetch_ctx_r.value) == c
                     and int(taps.fetch_tap_r.value) == 0 and int(taps.pair_r.value) == 0)
        if ready:
            state["released"] = bench.cycle
        return bool(ready)

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(taps.fetch_go.value):
                state["starts"].append((bench.cycle, int(taps.pick_ctx_r.value)))
            if not int(inner.theta_take.value):
                continue
            context = int(inner.theta_ctx.value)
            full = int(inner.theta_full.value)
            marked = bit(taps.fetch_r, context)
            state["takes"].append(dict(cycle=bench.cycle, ctx=context, full=full,
                                       marked=marked, hold=int(inner.fetch_hold.value),
                                       go=int(taps.fetch_go.value)))
            if full and marked:
                # the take clears the mark, so the fetch of that sample never starts and the
                # frame predicts 0 for the context, whose model entry is not fresh
                slot = bit(inner.mark_slot, context, slot_w)
                number = bit(inner.slot_frame_r, slot, 16)
                queue = bench.expected_operands.get(context, deque())
                entry = next((e for e in queue if e[0] == number), None)
                if bench.check(entry is not None and not entry[2],
                               f"cycle {bench.cycle}: full take clears the mark of context "
                               f"{context} for frame {number}, model entry {entry}"):
                    queue.remove(entry)

    cocotb.start_soon(watch())
    bench.theta_gate = gate
    order = group.order
    for mode in ("pick", "start", "fetch"):
        order = order % MAX_ORDER + 1
        group = replace(group, order=order)
        bench.commit_request = group
        await bench.cycles(8)
        bench.check(bench.commit_request is None, f"{mode}: commit not presented")
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
        frame += 1
        await bench.drain()
        await bench.cycles(400)
        state.update(mode=mode, released=None)
        del state["takes"][:]
        del state["starts"][:]
        bench.mframe_ready_rate = 0.0
        for _ in range(group.block_len - 1):
            bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
            frame += 1
        start = bench.cycle
        while not (any(e[1] == c for e in bench.theta_queue) or bench.cycle - start > 20_000):
            await bench.cycles(1)
        bench.check(any(e[1] == c for e in bench.theta_queue),
                    f"{mode}: no theta return of context {c} while its fetch waits")
        bench.check(bit(taps.fetch_r, c), f"{mode}: context {c} not marked at its theta return")
        del state["starts"][:]
        bench.mframe_ready_rate = 1.0
        start = bench.cycle
        while state["released"] is None and bench.cycle - start < 20_000:
            await bench.cycles(1)
        await bench.drain()
        released = state["released"]
        take = next((t for t in state["takes"] if t["ctx"] == c), None)
        starts = [s for s in state["starts"] if s[1] == c]
        dut._log.info(f"{mode}: theta of context {c} offered at {released}, take {take}, "
                      f"fetch starts of context {c} at {starts}")
        if not bench.check(released is not None and take is not None and take["full"]
                           and take["cycle"] == released,
                           f"{mode}: theta of context {c} offered at {released}, take {take}"):
            continue
        if mode == "pick":
            bench.check(take["marked"] and not starts,
                        f"{mode}: a take in the cycle of the pick must clear the mark before "
                        f"the start, fetch starts {starts}")
        elif mode == "start":
            bench.check(take["marked"] and take["hold"] and not take["go"] and not starts,
                        f"{mode}: a take in the cycle of the start must hold the start, "
                        f"take {take}, fetch starts {starts}")
        else:
            bench.check(not take["marked"] and starts and starts[0][0] == released - 1,
                        f"{mode}: the take must meet the fetch in its first cycle, fetch "
                        f"starts {starts}")
        bench.check(not bench.pending, f"{mode}: commit still pending after the block end")

    bench.theta_gate = None
    bench.operands_since(bench.operand_counts)
    before = dict(bench.operand_counts)
    for _ in range(2 * group.block_len):
        bench.frame(frame, {z: (sample(rng), sample(rng)) for z in range(ZONES)})
        frame += 1
    await bench.drain()
    sets, _ = bench.operands_since(before)
    bench.check(sets == 2 * group.block_len * ZONES,
                f"{sets} operand sets compared after the full takes, expected "
                f"{2 * group.block_len * ZONES}")
    await bench.compare_state()
    bench.finish("full take at fetch start")



async def watch_offer(bench, context, state):
    """Offers, theta takes, full starts and THETA0 loads of one context, and the first cycle,
    fresh bit and take of every model frame, all at the values the next rising edge samples."""
    dut = bench.dut
    inner = dut.dut
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        state["cycle"] += 1
        now = state["cycle"]
        if int(inner.offer.value):
            state["offers"].append((now, int(inner.head_slot_r.value),
                                    (int(inner.head_fresh.value) >> context) & 1))
        if int(inner.theta_take.value) and int(inner.theta_ctx.value) == context:
            state["takes"].append((now, int(inner.theta_full.value)))
        if int(inner.full_start.value) and int(inner.full_ctx.value) == context:
            state["starts"].append(now)
        if int(inner.tap_start.value) and int(inner.host_take.value) \
                and int(inner.tap_ctx.value) == context:
            state["pushes"].append((now, int(inner.tap_slot.value)))
        if int(dut.theta_load_valid.value) and int(dut.theta_load_ctx.value) == context:
            state["loads"].append(now)
        if int(dut.mframe_valid.value):
            number = int(dut.mframe_frame.value)
            seen = state["frames"].setdefault(number, dict(
                first=now, fresh=(int(dut.mframe_fresh.value) >> context) & 1, taken=None,
                slot=int(inner.head_slot_r.value), half=int(dut.mframe_half.value)))
            if int(dut.mframe_ready.value) and seen["taken"] is None:
                seen["taken"] = now


def offer_state():
    return dict(cycle=0, offers=[], takes=[], starts=[], pushes=[], loads=[], frames={})


async def wait_items(bench):
    for _ in range(4 * READ_LIMIT):
        if not bench.zone_queue and bench.zone_current is None:
            break
        await bench.cycles(1)
    await bench.cycles(1)


async def frames_around_push(bench, rng, context):
    """Frame 0x20, one host sample of the context once every item of it has been taken, so the
    sample is tagged with the slot after, and frame 0x21 once the sample has been taken."""
    bench.frame(0x20, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
    await wait_items(bench)
    bench.push(context, sample(rng), 77)
    while bench.push_queue or bench.push_current is not None:
        await bench.cycles(1)
    bench.frame(0x21, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
    await wait_items(bench)


def stale_loads(state, number):
    """THETA0 loads that fw_pred_solve makes current between the first cycle of a model frame
    that marks the context fresh and its take, so that the take snapshots THETA0."""
    frame = state["frames"][number]
    if not frame["fresh"] or frame["taken"] is None:
        return []
    return [c for c in state["loads"] if frame["first"] <= c < frame["taken"]]


async def hold_second_offer(bench, dut, context, state, name, label, key):
    """Frame 0x20 is taken, then 0x21 is offered and held for 20 cycles. Checks that 0x21 does
    not mark the context fresh and is taken after a THETA0 load of it."""
    bench.mframe_ready_rate = 1.0
    while 0x20 not in state["frames"] or state["frames"][0x20]["taken"] is None:
        await RisingEdge(dut.clk)
    bench.mframe_ready_rate = 0.0
    while 0x21 not in state["frames"]:
        await bench.cycles(1)
    await bench.cycles(20)
    bench.mframe_ready_rate = 1.0
    await bench.drain()
    dut._log.info(f"{name}: host rows of context {context} (cycle, slot) {state['pushes']}, "
                  f"offers {state['offers']}, {label} {state[key]}, THETA0 loads "
                  f"{state['loads']}, frame 0x21 {state['frames'][0x21]}")
    stale = stale_loads(state, 0x21)
    bench.check(not stale, f"frame 0x21 marks context {context} fresh and is taken after the "
                           f"THETA0 load at {stale}: {state['frames'][0x21]}")


@cocotb.test()
async def test_full_take_in_offer_cycle(dut):
    """Context 0 is host-sample and owes a commit that changes the order and THETA0. One host
    sample is tagged with the slot of frame 0x21, and the block-end sample after it is pushed
    once every item of 0x21 has been taken, so it is tagged with the slot after. Frame 0x20 is
    held at the hand-over until the theta return of that block end is waiting, which is then
    offered in the cycle in which 0x21 is offered. The take is full. Frame 0x21 carries the
    operands of the earlier sample, so a fresh flag of 1 with the new THETA0, which
    fw_pred_solve snapshots when the frame is taken after the load, predicts neither with the
    theta before the block end nor 0."""
    bench = await setup(dut, 26)
    rng = bench.rng
    inner = dut.dut
    h = 0
    group = await host_order2_scan(bench, rng, h, "full take in offer cycle")
    for _ in range(group.block_len - 2):
        bench.push(h, sample(rng), 77)
    await bench.drain()
    await bench.cycles(400)
    bench.commit_request = replace(group, order=3, theta0=tuple(v + 1 for v in group.theta0))
    for _ in range(64):
        if int(inner.live_r.value):
            break
        await bench.cycles(1)
    assert int(inner.live_r.value), "commit not live"

    state = offer_state()
    gate_start = []

    def gate(entry):
        if entry[1] != h:
            return True
        if not gate_start:
            gate_start.append(bench.cycle)
        # the old RTL offers only after the take, so the return is released after a while
        return bool(int(inner.offer.value)) or bench.cycle - gate_start[0] > 3000

    cocotb.start_soon(watch_offer(bench, h, state))
    bench.theta_gate = gate
    bench.mframe_ready_rate = 0.0
    await frames_around_push(bench, rng, h)
    bench.push(h, sample(rng), 77)
    while not any(e[1] == h for e in bench.theta_queue) and bench.theta_current is None:
        await bench.cycles(1)
    await bench.cycles(200)

    await hold_second_offer(bench, dut, h, state, "full take in offer cycle", "theta takes",
                            "takes")
    bench.theta_gate = None
    await bench.finish_blocks(0x22)
    await bench.drain()
    bench.finish("full take in offer cycle")


@cocotb.test()
async def test_idle_full_take_in_offer_cycle(dut):
    """Context 0 is host-sample, and its block-end host sample is tagged with the slot of
    frame 0x21, so it is idle with its sampled flag set and its operands in the half of 0x21.
    Frame 0x20 is held at the hand-over, and a commit with a new THETA0 rises in the cycle in
    which 0x20 is taken, so the idle context takes it with a full reset in the cycle in which
    0x21 is offered. A fresh flag of 1 with the new THETA0, which fw_pred_solve snapshots when
    the frame is taken after the load, predicts neither with the solved theta nor 0."""
    bench = await setup(dut, 27)
    rng = bench.rng
    inner = dut.dut
    h = 0
    group = await host_order2_scan(bench, rng, h, "idle full take in offer cycle")
    for _ in range(group.block_len - 1):
        bench.push(h, sample(rng), 77)
    await bench.drain()
    await bench.cycles(400)
    state = offer_state()
    cocotb.start_soon(watch_offer(bench, h, state))
    bench.mframe_ready_rate = 0.0
    await frames_around_push(bench, rng, h)
    while 0x20 not in state["frames"] or bench.theta_queue or bench.theta_current is not None:
        await bench.cycles(1)
    await bench.cycles(600)
    assert int(inner.idle_ctx.value) >> h & 1, f"context {h} not idle after its block end"

    # the take of 0x20 and the commit in one cycle, then 0x21 is held for 20 cycles
    bench.commit_request = replace(group, theta0=tuple(v + 1 for v in group.theta0))
    await hold_second_offer(bench, dut, h, state, "idle full take in offer cycle",
                            "full starts", "starts")
    await bench.finish_blocks(0x22)
    await bench.drain()
    bench.finish("idle full take in offer cycle")


def handed_prediction(operands, theta):
    """Steps 1 to STEPS of a prediction formed from one operand set as fw_pred_step sums it, over
    the taps of the set, with a reference taking the result of an earlier step."""
    results = []
    for step in range(STEPS):
        total = 0
        for (tap, index), entry in sorted(operands.items()):
            if index != step:
                continue
            if entry["use_pred"]:
                value = results[entry["src_step"]]
                phi = -value if entry["negate"] else value
            else:
                phi = entry["value"]
            total += theta[tap] * phi
        results.append(saturate((total + (1 << 23)) >> 24, 24))
    return results


async def full_take_before_handover(dut, name, lead=0, discard=None):
    """Context 0 is host-sample at order 2 with blocks of 4, a y tap of lag 1 and a u tap of lag
    2, so its operands are not 0. lead frames without samples are handed over first, so frame
    0x21 takes slot lead + 1 of the ring. Frame 0x20 is offered and held at the hand-over while
    the context has no sample since its full reset, so the offer holds back none of its full
    takes. The first three host samples of its block are tagged with the slot of frame 0x21,
    the third after a commit that changes the order and THETA0. Once every item of 0x21 has
    been taken, the fourth ends the block with a full theta take, and a fifth host sample
    follows, both before 0x21 is handed over. With discard set, a push to that context, which
    is not host-sample, is discarded between the full take and the fifth sample. Frame 0x21
    must then predict with the theta of the hand-over and with the third sample and every one
    before it read as 0, as they are older than that full reset."""
    bench = await setup(dut, 30)
    rng = bench.rng
    inner = dut.dut
    taps = inner.u_taps
    h = 0
    group = await host_order2_scan(bench, rng, h, name, taps=(Tap(1), Tap(2, src_u=True)))
    seen = dict(rows=[], fetches=[], takes=[], loads=[], offers=[], frames={}, sets=[],
                discards=[])

    def lane(name, width, index):
        value = int(getattr(dut, f"operand_{name}").value)
        return (value >> (index * width)) & ((1 << width) - 1)

    def values(signal):
        return [signed(int(signal.value) >> (32 * i), 32) for i in range(MAX_ORDER)]

    # the values that the next rising edge samples, as the bench drives at the falling edge
    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            now = bench.cycle
            if int(inner.tap_start.value) and int(inner.host_take.value) \
                    and int(inner.tap_ctx.value) == h:
                seen["rows"].append((now, int(inner.tap_slot.value)))
            if int(taps.fetch_go.value) and int(taps.pick_ctx_r.value) == h:
                seen["fetches"].append((now, int(taps.pick_slot_r.value)))
            if int(inner.theta_take.value) and int(inner.theta_ctx.value) == h:
                seen["takes"].append((now, int(inner.theta_full.value), values(dut.theta_values)))
            if int(dut.theta_load_valid.value) and int(dut.theta_load_ctx.value) == h:
                seen["loads"].append((now, values(dut.theta_load_values)))
            if int(inner.offer.value):
                seen["offers"].append((now, int(inner.head_slot_r.value)))
            if int(inner.host_take.value) and not int(inner.tap_start.value):
                seen["discards"].append(now)
            valid = int(dut.operand_valid.value)
            if valid & 1 and lane("ctx", 4, 0) == h:
                if lane("tap", 3, 0) == 0 and lane("step", 3, 0) == 0:
                    fetch = seen["fetches"][-1] if seen["fetches"] else None
                    seen["sets"].append(dict(fetch=fetch, operands={}))
                for index in range(OPERAND_LANES):
                    if (valid >> index) & 1 and seen["sets"]:
                        key = (lane("tap", 3, index), lane("step", 3, index))
                        seen["sets"][-1]["operands"][key] = dict(
                            use_pred=bool(lane("use_pred", 1, index)),
                            src_step=lane("src_step", 3, index),
                            negate=bool(lane("negate", 1, index)),
                            value=signed(lane("value", 25, index), 25))
            if int(dut.mframe_valid.value) and int(dut.mframe_ready.value):
                seen["frames"][int(dut.mframe_frame.value)] = dict(
                    cycle=now, slot=int(inner.head_slot_r.value),
                    fresh=(int(dut.mframe_fresh.value) >> h) & 1)

    def wait_for(condition, what):
        return bench.wait_for(condition, f"{name}: {what}")

    pushed = bench.pushed

    cocotb.start_soon(watch())
    if lead:
        for number in range(0x20 - lead, 0x20):
            bench.frame(number, {})
        await bench.drain()

    # frame 0x20 held at the hand-over before the context takes a sample
    bench.mframe_ready_rate = 0.0
    bench.frame(0x20, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
    await wait_for(lambda: int(dut.mframe_valid.value), "offer of frame 0x20")
    held_fresh = (int(dut.mframe_fresh.value) >> h) & 1

    # three samples of frame 0x21, the last one after the commit
    for _ in range(group.block_len - 2):
        bench.push(h, sample(rng), 77)
    await wait_for(pushed, "first host samples")
    bench.commit_request = replace(group, order=3, theta0=tuple(v + 1 for v in group.theta0))
    await wait_for(lambda: int(inner.live_r.value), "commit")
    bench.push(h, sample(rng), 77)
    await wait_for(pushed, "last host sample of frame 0x21")
    bench.frame(0x21, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
    await wait_items(bench)

    # the block end with its full take, then one more host sample
    bench.push(h, sample(rng), 77)
    await wait_for(pushed, "block-end host sample")
    model = bench.block.contexts[h]
    after_reset = copy.deepcopy(model)
    await wait_for(lambda: any(take[1] for take in seen["takes"]), "full theta take")
    if discard is not None:
        bench.push(discard, sample(rng), 77)
        await wait_for(pushed, "discarded push")
    bench.push(h, sample(rng), 77)
    await wait_for(pushed, "host sample after the full take")
    after_reset.theta = list(model.theta)
    after_reset.fresh = model.fresh
    want = after_reset.predict(STEPS)

    bench.mframe_ready_rate = 1.0
    await wait_for(lambda: 0x21 in seen["frames"], "hand-over of frame 0x21")
    await bench.cycles(4)
    frame = seen["frames"].get(0x21)
    rows = seen["rows"]
    full = next((take[0] for take in seen["takes"] if take[1]), None)
    dut._log.info(f"{name}: frame 0x20 offered with fresh bit {held_fresh}, host rows (cycle, "
                  f"slot) {rows}, fetches {seen['fetches']}, theta takes "
                  f"{[take[:2] for take in seen['takes']]}, THETA0 loads "
                  f"{[load[0] for load in seen['loads']]}, offers {seen['offers']}, frame 0x21 "
                  f"{frame}")

    # the case: the fetch into the half of 0x21, the full take and the next host sample, in
    # that order before the hand-over
    if bench.check(frame is not None and len(rows) == group.block_len + 1 and full is not None,
                   f"{name}: frame 0x21 {frame}, {len(rows)} host rows, full take at {full}"):
        slot = frame["slot"]
        sets = [s for s in seen["sets"] if s["fetch"] is not None and s["fetch"][1] == slot
                and s["fetch"][0] < frame["cycle"]]
        offer = max((o[0] for o in seen["offers"] if o[1] == slot and o[0] <= frame["cycle"]),
                    default=None)
        fetched = sets[-1]["fetch"][0] if sets else None
        reached = (slot == (lead + 1) % SLOTS and rows[2][1] == slot and rows[3][1] != slot
                   and fetched is not None
                   and rows[2][0] < fetched < rows[3][0] < full < rows[4][0]
                   and offer is not None and rows[4][0] < offer
                   and (discard is None or any(full < d < rows[4][0] for d in seen["discards"])))
        if bench.check(reached, f"{name}: case not reached, host rows {rows} with frame 0x21 "
                                f"in slot {slot}, its last fetch at {fetched}, full take at "
                                f"{full}, discarded pushes at {seen['discards']}, offer at "
                                f"{offer}"):
            # what fw_pred_solve snapshots at the take, the latest THETA0 load or solve
            versions = [(load[0], load[1]) for load in seen["loads"]] + \
                [(take[0], take[2]) for take in seen["takes"] if not take[1]]
            theta = max((v for v in versions if v[0] < frame["cycle"]), key=lambda v: v[0],
                        default=(None, None))[1]
            operands = sets[-1]["operands"]
            plain = {key: e["value"] for key, e in sorted(operands.items()) if not e["use_pred"]}
            got = handed_prediction(operands, theta) if frame["fresh"] and theta is not None \
                else [0] * STEPS
            bench.check(theta == after_reset.theta,
                        f"{name}: frame 0x21 handed over with theta {theta}, the context has "
                        f"{after_reset.theta} at the hand-over")
            bench.check(got == want,
                        f"{name}: frame 0x21 handed over with fresh bit {frame['fresh']}, theta "
                        f"{theta} and the operands fetched at {fetched} before the full take at "
                        f"{full} {plain} predicts {got}, expected {want}, as every sample of "
                        f"the frame is older than that reset")
    await bench.drain()
    await bench.finish_blocks(0x22)
    await bench.drain()
    bench.finish(name)


@cocotb.test()
async def test_full_take_before_handover(dut):
    """The case of full_take_before_handover with frame 0x21 in slot 1."""
    await full_take_before_handover(dut, "full take before the hand-over")


@cocotb.test()
async def test_discarded_push_after_full_take(dut):
    """The case of full_take_before_handover with frame 0x21 in slot 0 and a push to context 1,
    a frame-path context, between the full take and the hand-over. A discarded push is not a
    host sample, so frame 0x21 must still predict 0 for context 0."""
    await full_take_before_handover(dut, "discarded push after the full take", lead=SLOTS - 1,
                                    discard=1)


@cocotb.test()
async def test_host_sample_of_abort(dut):
    """Context 0 is host-sample, and frames 0x30 to 0x33 of the other zones take every frame
    slot once. Context 0 then takes one host sample while no frame is in the array, so the
    sample is tagged with the next slot, which abort 0x34 takes. Frame 0x35 follows in the slot
    after it, with the bank half of the abort, which holds the operands of that sample. The
    context has taken no host sample of 0x35 and no full reset since its sample, so 0x35 must
    be handed over with its sampled flag, a fresh bit of 1."""
    name = "host sample of an abort"
    bench = await setup(dut, 31)
    rng = bench.rng
    h = 0
    await host_order2_scan(bench, rng, h, name)
    state = offer_state()
    cocotb.start_soon(watch_offer(bench, h, state))
    for number in range(0x30, 0x30 + SLOTS):
        bench.frame(number, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
    await bench.drain()
    bench.push(h, sample(rng), 77)
    await bench.drain()
    bench.abort(0x34)
    bench.frame(0x35, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
    await bench.drain()

    frames = state["frames"]
    abort, frame = frames.get(0x34), frames.get(0x35)
    dut._log.info(f"{name}: host rows of context {h} (cycle, slot) {state['pushes']}, full "
                  f"starts {state['starts']}, theta takes {state['takes']}, abort {abort}, "
                  f"frame 0x35 {frame}, earlier frames "
                  f"{[frames.get(n) for n in range(0x30, 0x30 + SLOTS)]}")
    if bench.check(abort is not None and frame is not None, f"{name}: 0x34 or 0x35 not offered"):
        bench.check(len(state["pushes"]) == 1 and state["pushes"][0][1] == abort["slot"]
                    and frame["slot"] == (abort["slot"] + 1) % SLOTS
                    and frame["half"] == abort["half"]
                    and not [c for c in state["starts"] + state["loads"]
                             if c > state["pushes"][0][0]]
                    and not state["takes"],
                    f"{name}: case not reached, host rows {state['pushes']}, abort in slot "
                    f"{abort['slot']} half {abort['half']}, 0x35 in slot {frame['slot']} half "
                    f"{frame['half']}, full starts {state['starts']}, THETA0 loads "
                    f"{state['loads']}")
        bench.check(frame["fresh"] == 1,
                    f"{name}: frame 0x35 handed over with fresh bit {frame['fresh']} for context "
                    f"{h}, which has a host sample since its last full reset")
    bench.finish(name)


@cocotb.test()
async def test_host_load_handover_latency(dut):
    """Zones 0 and 1 on the frame path at order 8 with blocks of 4, every other context
    host-sample. The host tries a push every HOST_PERIOD cycles, HOST_RUN tries per context in
    turn, and a try while a push is pending is refused and counts. Frames of two zone samples
    follow with at most two frames waiting for their model frame, as under the frame limit,
    and each hand-over is timed from the last item of its frame."""
    bench = await setup(dut, 28)
    rng = bench.rng
    host = ((1 << ZONES) - 1) & ~0x3
    run = int(os.environ.get("HOST_RUN", "1"))
    period = int(os.environ.get("HOST_PERIOD", "6"))
    frames = int(os.environ.get("HOST_FRAMES", "40"))
    gap = int(os.environ.get("HOST_GAP", "12"))
    group = random_group(rng, host_sample=host, order=MAX_ORDER, block_len=4, forget=False)
    if not bench.check(await bench.commit(group), "commit not taken"):
        bench.finish("host load")
    bench.frame_budget = False
    bench.held_u = 12345
    bench.set_host_u(12345)
    bench.scanning = 1
    bench.zone_enable = 0x3
    hosts = [c for c in range(ZONES) if (host >> c) & 1]
    state = dict(done=False, tries=0, refused=0)

    async def host_load():
        turn = 0
        while not state["done"]:
            await bench.cycles(period)
            context = hosts[(turn // run) % len(hosts)]
            turn += 1
            state["tries"] += 1
            if bench.pushed():
                bench.push(context, sample(rng), 12345)
            else:
                state["refused"] += 1

    # Every host row is followed from its start to the end of its fetch and, at a block end,
    # to its theta take. No model frame may be offered while a host row of its slot is still
    # in flight, whatever fw_qrarr keeps of the slot.
    inner = dut.dut
    flight = {}
    misses = []
    theta_wait = [0] * ZONES
    longest = [0] * ZONES

    def bit(signal, index, width=1):
        return (int(signal.value) >> (index * width)) & ((1 << width) - 1)

    async def follow():
        while not state["done"]:
            await FallingEdge(dut.clk)
            await ReadOnly()
            for context, row in list(flight.items()):
                if not row["done"] and int(inner.row_done.value) \
                        and int(inner.row_ctx.value) == context:
                    row["done"] = True
                if row["done"] and (bit(inner.marked, context) or bit(inner.fetching, context)):
                    row["marked"] = True
                if row["done"] and bit(inner.solving, context):
                    row["solve"] = True
                if int(inner.theta_take.value) and int(inner.theta_ctx.value) == context:
                    row["solve"] = False
                    row["taken"] = True
                fetched = row["marked"] and not bit(inner.marked, context) \
                    and not bit(inner.fetching, context)
                if fetched and not row["solve"] and not (row["done"] and bit(inner.solving,
                                                                              context)):
                    del flight[context]
            if int(inner.offer.value):
                head = int(inner.head_slot_r.value)
                for context, row in flight.items():
                    if row["slot"] == head:
                        misses.append((bench.cycle, context, dict(row)))
            waiting = int(inner.wait_theta.value)
            for context in range(ZONES):
                if (waiting >> context) & 1:
                    theta_wait[context] += 1
                    longest[context] = max(longest[context], theta_wait[context])
                else:
                    theta_wait[context] = 0
            if int(inner.tap_start.value) and int(inner.host_take.value):
                context = int(inner.tap_ctx.value)
                flight[context] = dict(slot=int(inner.tap_slot.value), done=False,
                                       marked=False, solve=False, taken=False)

    cocotb.start_soon(host_load())
    cocotb.start_soon(follow())
    await bench.cycles(4000)
    closed = {}
    for f in range(frames):
        while sum(1 for g in closed if g not in bench.mframe_cycle) >= 2:
            await bench.cycles(1)
        bench.frame(f, {z: (sample(rng), sample(rng)) for z in range(2)})
        await wait_items(bench)
        closed[f] = bench.cycle
        await bench.cycles(gap)
    while any(g not in bench.mframe_cycle for g in closed):
        await bench.cycles(1)
    state["done"] = True
    waits = [bench.mframe_cycle[f] - closed[f] for f in range(frames)]
    dut._log.info(f"host load: {run} per context, a try every {period} cycles, {gap} cycles "
                  f"between frames, "
                  f"{state['tries']} tries, {state['refused']} refused, hand-over cycles after "
                  f"the last item {waits}, max {max(waits)}, longest theta wait of the frame "
                  f"path {max(longest[:2])} and of host contexts {max(longest[2:])} cycles")
    bench.check(not misses, f"model frames offered with a host row of their slot in "
                            f"flight: {misses[:4]}")
    await bench.drain(limit=200_000)
    bench.finish("host load")


@cocotb.test()
async def test_full_reset_before_offer_then_push(dut):
    """Context 0 is host-sample at order 2 with blocks of 4 and taps at lags 1 and 2, with no
    sample since its reset. Frame 0x20 of the other zones is offered and held at the hand-over,
    so it does not mark the context fresh. Four host samples follow, tagged with the slot of
    frame 0x21, with a commit that changes the order after the first, so the fourth ends the
    block with a full theta take. The items of 0x21 go in after the fourth sample and its fetch,
    and a fifth host sample, tagged with the slot after 0x21, follows the full take. The only
    samples of the context that count for 0x21 are older than its last full reset, so 0x21
    must not mark it fresh, or the prediction of 0x21 uses the new group's theta with the
    operands fetched before the reset."""
    bench = await setup(dut, 30)
    rng = bench.rng
    inner = dut.dut
    h = 0
    group = random_group(rng, host_sample=1 << h, order=2, block_len=4, forget=False)
    group = replace(group, taps=(Tap(1), Tap(2, True)) + group.taps[2:])
    bench.check(await bench.commit(group), "commit not taken")
    bench.frame_budget = False
    bench.held_u = 77
    bench.set_host_u(77)
    bench.scanning = 1
    bench.zone_enable = ((1 << ZONES) - 1) & ~(1 << h)
    await bench.cycles(400)

    state = offer_state()
    operands = []

    async def watch_operands():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            valid = int(dut.operand_valid.value)
            for lane in range(OPERAND_LANES):
                if (valid >> lane) & 1 and \
                        (int(dut.operand_ctx.value) >> (4 * lane)) & 0xF == h:
                    value = signed((int(dut.operand_value.value) >> (25 * lane))
                                   & ((1 << 25) - 1), 25)
                    operands.append((state["cycle"], value))

    async def pushed():
        await bench.wait_for(bench.pushed, f"the push to context {h}")

    cocotb.start_soon(watch_offer(bench, h, state))
    cocotb.start_soon(watch_operands())

    # 0x20 offered and held, without the context fresh
    bench.mframe_ready_rate = 0.0
    bench.frame(0x20, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
    for _ in range(LOAD_BOUND):
        if 0x20 in state["frames"]:
            break
        await bench.cycles(1)
    fresh_20 = state["frames"].get(0x20, {}).get("fresh")

    # four samples of 0x21, the commit after the first, then the items of 0x21
    bench.push(h, sample(rng), 77)
    await pushed()
    bench.commit_request = replace(group, order=3)
    for _ in range(64):
        if int(inner.live_r.value):
            break
        await bench.cycles(1)
    bench.check(int(inner.live_r.value), "commit not live")
    for _ in range(group.block_len - 1):
        bench.push(h, sample(rng), 77)
    await pushed()
    for _ in range(LOAD_BOUND):
        if state["takes"] and not (int(inner.marked.value) >> h) & 1 \
                and not (int(inner.fetching.value) >> h) & 1:
            break
        await bench.cycles(1)
    bench.frame(0x21, {z: (sample(rng), sample(rng)) for z in range(1, ZONES)})
    await wait_items(bench)
    await bench.cycles(8)

    # one more host sample after the full take
    bench.push(h, sample(rng), 77)
    await pushed()
    await bench.cycles(100)
    fetched = list(operands)
    offered_early = 0x21 in state["frames"]
    bench.mframe_ready_rate = 1.0
    for _ in range(LOAD_BOUND):
        if 0x21 in state["frames"] and state["frames"][0x21]["taken"] is not None:
            break
        await bench.cycles(1)
    frame = state["frames"].get(0x21)
    full = [t for t in state["takes"] if t[1]]
    dut._log.info(f"full reset before offer: host rows of context {h} (cycle, slot) "
                  f"{state['pushes']}, theta takes (cycle, full) {state['takes']}, THETA0 "
                  f"loads {state['loads']}, {len(fetched)} operands of context {h} before the "
                  f"offer, {sum(1 for _, v in fetched if v)} nonzero, frame 0x20 "
                  f"{state['frames'].get(0x20)}, frame 0x21 {frame}")
    pushes = state["pushes"]
    bench.check(fresh_20 == 0 and not offered_early and len(pushes) == 5 and full
                and pushes[3][0] < full[0][0] < pushes[4][0] and pushes[3][1] != pushes[4][1]
                and any(v for c, v in fetched if c < full[0][0]),
                f"stimulus not reached: 0x20 fresh {fresh_20}, 0x21 offered early "
                f"{offered_early}, pushes {pushes}, full takes {full}")
    bench.check(frame is not None and not frame["fresh"],
                f"frame 0x21 marks context {h} fresh, though its samples of 0x21 (slot "
                f"{pushes[3][1] if len(pushes) > 3 else None}) are older than its full theta "
                f"take at {full[:1]}, and its operands in the half were fetched before it: "
                f"{frame}")
    await bench.finish_blocks(0x22)
    await bench.drain()
    bench.finish("full reset before offer")
