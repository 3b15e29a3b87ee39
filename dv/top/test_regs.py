import random
import re
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env.configs import linear_ring_table, prepare, random_frame_group
from env.ports import read_int
from env.uvm import FwTest
from env.words import Beat, beats_of_words, event_word, reserved_word, time_tag_word
from model import config
from model.breathing import WINDOW_STATUS
from model.fw_model import CAPTURED, FLIGHT, OKAY, SLVERR, WAITING
from test_trace import ENABLE_ALL, TraceTest

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "fw_ddg_regs.h"

# outputs held low in reset and in the first cycle after it
RESET_LOW = ("s_axis_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready",
             "s_axil_bvalid", "s_axil_rvalid", "m_axis_tvalid", "m_axi_awvalid",
             "m_axi_wvalid", "m_axi_bready", "irq")


def lane_beat(bench, *words, tlast=0):
    words = list(words) + [None] * (bench.variant.lanes - len(words))
    return Beat(words, tlast=tlast)


async def start_scan(bench, frame_len=1000, tag=100):
    """Enable and open frame 0 so that a frame commit waits for the next close."""
    await bench.enable()
    bench.send([lane_beat(bench, time_tag_word(tag), tlast=1)])
    await bench.drain()
    return tag + 1


async def expect_write(bench, register, value, resp, strb=0xF):
    got = await bench.write(register, value, strb=strb)
    name = register if isinstance(register, str) else f"{register:#06x}"
    bench.check(got == resp, f"write {name} <= {value:#x} strb {strb:x}: {got}, expected {resp}")
    return got


def register_alias(register, offset):
    """Byte address offset bytes into a register (address bits [1:0] are ignored)."""
    address = register if isinstance(register, int) else config.register_address(register)
    return address + offset


async def check_aliases(bench):
    """Unaligned reads and writes act on the register that holds the byte, by read-back."""
    variant = bench.variant
    model = bench.model
    rng = bench.rng

    # read-only registers read through every alias, and refuse writes through them
    for name in ("ID", "CONFIG", "STATUS", "TRACE_HEAD"):
        reg = model.regmap[config.register_address(name)]
        for offset in (1, 2, 3):
            data = await bench.read(register_alias(name, offset), expect_resp=OKAY)
            if name in ("ID", "CONFIG"):
                bench.check(data == reg.reset, f"{name} + {offset} reads {data:#x}, expected "
                                               f"{reg.reset:#x}")
            await expect_write(bench, register_alias(name, offset), 0x1234_5678, SLVERR)

    # read-write registers: write through one alias, read back through the others
    for name in ("HYSTERESIS", "IRQ_ENABLE", "TRACE_TAIL", "TRACE_SLOTS", "TRACE_BASE_HI",
                 "WEIGHT3", "ZONE_HI2", "THETA0_5"):
        reg = model.regmap[config.register_address(name)]
        before = await bench.read(name)
        for offset in (1, 2, 3):
            value = rng.getrandbits(32)
            await expect_write(bench, register_alias(name, offset), value, OKAY)
            wanted = value & reg.writable(variant)
            for read_offset in (0, (offset + 1) % 4):
                data = await bench.read(register_alias(name, read_offset), expect_resp=OKAY)
                bench.check(data == wanted,
                            f"{name}: wrote {value:#x} at +{offset}, read {data:#x} at "
                            f"+{read_offset}, expected {wanted:#x}")
        await expect_write(bench, name, before, OKAY)

    # a counter cleared and an interrupt bit acknowledged through aliases
    words = [reserved_word(i) for i in range(5 * variant.lanes)]
    bench.send(beats_of_words(words, variant.lanes))
    await bench.drain()
    count = await bench.read(register_alias("CNT_TYPE", 3))
    expected = await bench.read("CNT_TYPE")
    bench.check(count == expected == len(words),
                f"CNT_TYPE + 3 reads {count}, CNT_TYPE {expected}, {len(words)} words sent")
    await expect_write(bench, register_alias("CNT_TYPE", 2), 0xFFFF_FFFF, OKAY)
    count = await bench.read("CNT_TYPE")
    bench.check(count == 0, f"CNT_TYPE {count} after a clear through CNT_TYPE + 2")
    status = await bench.read(register_alias("IRQ_STATUS", 1))
    bench.check(status & (1 << config.IRQ_MALFORMED), f"IRQ_STATUS + 1 reads {status:#x}, "
                                                       f"MALFORMED expected")
    await expect_write(bench, register_alias("IRQ_STATUS", 3), 1 << config.IRQ_MALFORMED, OKAY)
    status = await bench.read("IRQ_STATUS")
    bench.check(not status & (1 << config.IRQ_MALFORMED),
                f"IRQ_STATUS {status:#x} after MALFORMED was cleared through IRQ_STATUS + 3")

    # table windows: writes through aliases, reads refused
    enabled = bench.model.enabled
    for address in (config.RING_BASE + 2, config.RING_BASE + 4 * (variant.rings - 1) + 3):
        await bench.read(address, expect_resp=SLVERR)
        ring = (address - config.RING_BASE) // 4
        await expect_write(bench, address, bench.model.ring_table[ring],
                           SLVERR if enabled else OKAY)
    await bench.read(config.COEF_BASE + 5, expect_resp=SLVERR)


@pyuvm.test()
class test_slverr_cases(FwTest):
    seed = 21

    async def body(self, bench):
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        await prepare(bench, {"FRAME_LEN": 1000}, table)

        # unmapped, read and write
        unmapped = [0x03C, 0x07C, 0x1D4, 0x1FC, 0x2BC, 0x2FC, 0x360, 0x3FC, 0x400, 0x514, 0x800,
                    0x0FFC, 0x6000, 0x8000, 0xFFFC]
        unmapped_aliases = [0x03E, 0x07D, 0x1D7, 0x2BF, 0x515, 0x6001, 0xFFFF]
        for address in unmapped + unmapped_aliases:
            await expect_write(bench, address, 0xFFFF_FFFF, SLVERR)
            await bench.read(address, expect_resp=SLVERR)

        # unaligned addresses reach the whole register around them
        await check_aliases(bench)

        # read-only registers
        for name in ("ID", "CONFIG", "STATUS", "TIME_LO", "TIME_HI", "FRAME", "INLINE_GATE",
                     "TRACE_HEAD"):
            await expect_write(bench, name, 0x1234_5678, SLVERR)
            await bench.read(name, expect_resp=OKAY)

        # windows are write only
        for address in (config.COEF_BASE, config.COEF_END - 4, config.RING_BASE,
                        config.RING_BASE + 4 * (variant.rings - 1), config.XTAL_BASE,
                        config.XTAL_END - 4):
            await bench.read(address, expect_resp=SLVERR)

        # byte strobes
        for strb in (0x0, 0x1, 0x3, 0x7, 0x8, 0xE):
            await expect_write(bench, "HYSTERESIS", 0x55, SLVERR, strb=strb)
            await expect_write(bench, "CTRL", 1, SLVERR, strb=strb)
            await expect_write(bench, config.RING_BASE, 7, SLVERR, strb=strb)
        await expect_write(bench, register_alias("HYSTERESIS", 2), 0x55, SLVERR, strb=0x3)

        # illegal field values
        illegal = [("FRAME_LEN", 0), ("FRAME_LEN", 0x10000), ("SECTIONS", 5), ("SECTIONS", 7),
                   ("GATE_CTRL", 0), ("GATE_CTRL", 1), ("GATE_CTRL", 17), ("GATE_CTRL", 31),
                   ("GATE_CTRL", 4 | 3 << 12), ("GATE_CTRL", 16 | 1 << 8), ("ORDER", 0),
                   ("ORDER", 9), ("ORDER", 15), ("BLOCK_LEN", 0), ("BLOCK_LEN", 3),
                   ("BLOCK_LEN", 1025), ("BLOCK_LEN", 2047), ("TAP0", 0), ("TAP3", 33),
                   ("TAP7", 63 | 1 << 8), ("RING_COUNT", variant.rings + 1),
                   ("RING_COUNT", 2047), ("XTAL_COUNT", 1025), ("XTAL_COUNT", 2047)]
        for name, value in illegal:
            await expect_write(bench, name, value, SLVERR)
        for name, value in (("GATE_CTRL", 1), ("SECTIONS", 6), ("TAP2", 0)):
            await expect_write(bench, register_alias(name, 3), value, SLVERR)
        legal = [("GATE_CTRL", 16), ("GATE_CTRL", 15 | 1 << 8 | 2 << 12 | 7 << 16),
                 ("SECTIONS", 4), ("ORDER", 8), ("BLOCK_LEN", 1024), ("BLOCK_LEN", 4),
                 ("TAP0", 32 | 3 << 8), ("RING_COUNT", variant.rings), ("XTAL_COUNT", 1024)]
        for name, value in legal:
            await expect_write(bench, name, value, OKAY)
        await expect_write(bench, "GATE_CTRL", 2, OKAY)
        await expect_write(bench, "SECTIONS", 0, OKAY)

        # table windows by variant
        if variant.rings < 1024:
            await expect_write(bench, config.RING_BASE + 4 * variant.rings, 1, SLVERR)
            await expect_write(bench, config.RING_BASE + 4 * variant.rings + 3, 1, SLVERR)
            await expect_write(bench, config.RING_END - 4, 1, SLVERR)
        xtal = OKAY if variant.number == config.VARIANT_TOTAL_BODY else SLVERR
        await expect_write(bench, config.XTAL_BASE + 8, 0x1234, xtal)
        await expect_write(bench, config.XTAL_BASE + 10, 0x1234, xtal)

        # writes refused while enabled
        await bench.commit_frame()
        tag = await start_scan(bench)
        for register in ("RING_COUNT", "XTAL_COUNT", config.RING_BASE, config.RING_BASE + 40,
                         config.XTAL_BASE, register_alias("RING_COUNT", 2),
                         register_alias("XTAL_COUNT", 1), config.RING_BASE + 41,
                         config.XTAL_BASE + 3):
            await expect_write(bench, register, 3, SLVERR)
        await expect_write(bench, config.COEF_BASE + 4, 0x100, OKAY)
        await expect_write(bench, config.COEF_BASE + 7, 0x100, OKAY)

        # frame group pending until the next close
        await expect_write(bench, "HYSTERESIS", 9, OKAY)
        await expect_write(bench, "COMMIT", 1, OKAY)
        for name in ("FRAME_LEN", "ZONE_ENABLE", "THRESHOLD3", "ZONE_HI15", "RATE_EDGE14",
                     "WINDOW_LEN"):
            await expect_write(bench, name, 1, SLVERR)
        await expect_write(bench, config.COEF_BASE + 4 * 33, 0x100, SLVERR)
        await expect_write(bench, config.COEF_BASE + 4 * 33 + 2, 0x100, SLVERR)
        await expect_write(bench, register_alias("HYSTERESIS", 1), 9, SLVERR)
        await expect_write(bench, "COMMIT", 1, SLVERR)
        await expect_write(bench, "COMMIT", 3, SLVERR)
        await expect_write(bench, register_alias("COMMIT", 3), 1, SLVERR)
        await expect_write(bench, "COMMIT", 0, OKAY)
        await expect_write(bench, "ORDER", 5, OKAY)
        await expect_write(bench, "TAP1", 2, OKAY)
        await expect_write(bench, register_alias("TAP1", 2), 3, OKAY)
        pending = await bench.read("COMMIT")
        bench.check(pending == 1, f"COMMIT reads {pending:#x} while the frame group waits")
        pending = await bench.read(register_alias("COMMIT", 1))
        bench.check(pending == 1, f"COMMIT alias reads {pending:#x} while the frame group waits")
        tap = await bench.read("TAP1")
        bench.check(tap == 3, f"TAP1 reads {tap:#x} after a write to its alias, expected 0x3")
        await bench.read_all()

        # the close captures the commit, which completes once the stamped frame has passed
        bench.send([lane_beat(bench, time_tag_word(tag + i)) for i in range(2001)])
        await bench.drain()
        await bench.wait_commit(1 << config.COMMIT_FRAME)
        await expect_write(bench, "FRAME_LEN", 2, OKAY)
        await bench.enable(False)
        await bench.read_all()

        # aliases again, with the block disabled after a scan
        await check_aliases(bench)
        reasons = set(bench.coverage.slverr)
        bench.check({"wstrb", "unmapped", "read only", "write only", "enabled", "pending",
                     "illegal value"} <= reasons, f"SLVERR reasons covered: {sorted(reasons)}")


# (AW delay, W delay, AR delay) in cycles from the start of both accesses
READ_WRITE_TIMINGS = [(0, 0, 0), (0, 0, 1), (0, 0, 2), (0, 0, 3), (0, 0, 4), (1, 1, 0),
                      (0, 2, 2), (0, 2, 3), (2, 0, 1), (2, 0, 2), (2, 0, 3)]


@pyuvm.test()
class test_read_write_same_cycle(FwTest):
    seed = 22

    async def body(self, bench):
        rng = random.Random(self.seed)
        registers = ["HYSTERESIS", "IRQ_ENABLE", "TRACE_BASE_LO", "THRESHOLD2", "ORDER",
                     "WEIGHT7", "TRACE_TAIL"]
        seen = set()
        for aw_delay, w_delay, ar_delay in READ_WRITE_TIMINGS:
            for name in registers:
                reg = bench.model.regmap[config.register_address(name)]
                old = await bench.read(name)
                value = old
                while value == old:
                    value = (rng.randrange(1, 9) if name == "ORDER"
                             else rng.getrandbits(32) & reg.writable(bench.variant))
                await RisingEdge(bench.clock)
                marks = len(bench.handshakes)
                write = cocotb.start_soon(bench.write(name, value, aw_delay=aw_delay,
                                                      w_delay=w_delay))
                read = cocotb.start_soon(bench.read(name, ar_delay=ar_delay))
                resp = await write
                data = await read
                bench.check(resp == OKAY, f"{name} <= {value:#x}: response {resp}")
                log = bench.handshakes[marks:]
                cycles = {kind: [c for c, k in log if k == kind] for kind in ("aw", "w", "ar", "b")}
                if not bench.check(all(cycles.values()), f"{name}: handshakes missing ({log})"):
                    continue
                later = max(cycles["aw"][0], cycles["w"][0])
                lead = cycles["ar"][0] - later
                planned = ar_delay - max(aw_delay, w_delay)
                bench.check(lead == planned, f"{name}: read accepted {lead} cycles after the "
                                             f"write, planned {planned} ({log})")
                bench.check(cycles["b"][0] == later + config.WRITE_RESPONSE_DELAY,
                            f"{name}: BVALID in cycle {cycles['b'][0]}, write accepted in "
                            f"{later}")
                wanted = value if lead >= 1 else old
                bench.check(data == wanted,
                            f"{name}: read accepted {lead} cycles after the write (AW "
                            f"{cycles['aw'][0]}, W {cycles['w'][0]}, AR {cycles['ar'][0]}) "
                            f"returned {data:#x}, expected the {'new' if lead >= 1 else 'old'} "
                            f"value {wanted:#x}")
                seen.add(lead)
                await bench.commit(2)
        bench.check({-1, 0, 1, 2, 3, 4} <= seen, f"read leads covered: {sorted(seen)}")

        # counter read while it counts
        await bench.enable()
        words = [reserved_word(i) for i in range(400)]
        bench.send(beats_of_words(words, bench.variant.lanes))
        for _ in range(10):
            await bench.read("CNT_TYPE")
        await bench.drain()
        await bench.read_exact("CNT_TYPE")


@pyuvm.test()
class test_commit_pending(FwTest):
    seed = 23
    backpressure = 0.1
    # One-tag frames wait at the bank for the whole frame path, which with 16 model contexts
    # takes over a thousand cycles a frame, so the watchdog allows for about 1,000 such frames.
    max_cycles = 2_000_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        regs = random_frame_group(rng, variant, table, frame_len=1)
        await prepare(bench, regs, table)
        tag = await start_scan(bench)

        # with one tag per frame every tag is a close, so the BVALID cycle decides the frame
        done_cycles = []
        for round_index in range(12):
            changes = random_frame_group(rng, variant, table, frame_len=rng.choice([1, 1, 2]))
            for name in ("GATE_CTRL", "THRESHOLD0", "THRESHOLD1", "HYSTERESIS", "POLARITY",
                         "FRAME_LEN", "AMP_MAX"):
                await bench.write(name, changes[name], expect=OKAY)
            tag = send_tags(bench, rng, tag, 80, lambda: rng.randrange(0, 4))
            await bench.cycles(rng.randrange(0, 30))
            await bench.write("COMMIT", 1, expect=OKAY)
            await bench.write("HYSTERESIS", 1)
            await bench.write(config.COEF_BASE + 8, 5)
            await bench.write("ORDER", rng.randrange(1, 9), expect=OKAY)
            cycles = await bench.wait_commit(1 << config.COMMIT_FRAME)
            done_cycles.append(cycles)
            await bench.drain()
            status = await bench.read("IRQ_STATUS")
            bench.check(status & (1 << config.IRQ_COMMIT_DONE), "COMMIT_DONE not set")
            await bench.write("IRQ_STATUS", 1 << config.IRQ_COMMIT_DONE)
        await bench.read_all()
        bench.dut._log.info(f"frame commits completed after {done_cycles} cycles of polling")
        bench.check(len(bench.scoreboard.markers_out) > 300, "too few frames")

        # pending until the first frame that uses the group has closed, and at most
        # COMMIT_PROCESSING cycles after that close
        for frame_len in (24, 40):
            await bench.write_many({"FRAME_LEN": frame_len, "HYSTERESIS": frame_len})
            tag = send_tags(bench, rng, tag, 3 * frame_len, 2)
            await bench.cycles(20)
            await bench.write("COMMIT", 1, expect=OKAY)
            polls = []
            while True:
                data, record = await bench.read_record("COMMIT")
                if record is None or data is None:
                    bench.error("COMMIT poll abandoned")
                    break
                polls.append((record.accepted + config.READ_VIEW_DELAY, data & 1))
                if not data & 1 or len(polls) > 4000:
                    break
            entry = bench.model.commit_log[-1]
            await bench.drain()
            if not bench.check(entry["captured"] is not None and entry["closed"] is not None,
                               f"commit {entry} was not captured and closed by the stream"):
                continue
            captured, closed = entry["captured"], entry["closed"]
            early = [view for view, pending in polls if view < closed and not pending]
            late = [view for view, pending in polls
                    if view > closed + config.COMMIT_PROCESSING and pending]
            inside = [view for view, _ in polls if captured <= view < closed]
            cleared = [view for view, pending in polls if not pending]
            bench.dut._log.info(f"FRAME_LEN {frame_len}: commit in {entry['effect']}, captured "
                                f"{captured}, stamped frame closed {closed}, {len(inside)} polls "
                                f"between, first read of 0 viewed {cleared[:1]}")
            bench.check(not early, f"COMMIT.FRAME read 0 in cycles {early[:4]}, before the first "
                                   f"frame that uses the group closed in cycle {closed}")
            bench.check(not late, f"COMMIT.FRAME read 1 in cycles {late[:4]}, more than "
                                  f"{config.COMMIT_PROCESSING} cycles after cycle {closed}")
            bench.check(inside and cleared,
                        f"polls did not cover the pending window ({len(inside)} between capture "
                        f"and close, cleared {bool(cleared)})")


def last_bvalid(bench):
    return [cycle for cycle, kind in bench.handshakes if kind == "b"][-1]


async def poll_commit(bench, since, label, bits=1 << config.COMMIT_FRAME):
    """Poll COMMIT back to back until the bits read 0. Outside a scan the frame commit must
    read 0 in every read whose value is taken COMMIT_PROCESSING cycles or more after cycle
    since (the commit or the disable taking effect), so the polls run on through that cycle
    if needed. Returns the cycles from since to the first read of 0, or None."""
    deadline = since + config.COMMIT_PROCESSING
    polls = []
    while True:
        data, record = await bench.read_record("COMMIT")
        if record is None:
            bench.error(f"{label}: COMMIT poll abandoned")
            return None
        polls.append((record.accepted + config.READ_VIEW_DELAY, data & bits))
        if not data & bits or polls[-1][0] >= deadline + 16:
            break
    cleared = [view for view, pending in polls if not pending]
    late = [view for view, pending in polls if pending and view >= deadline]
    bench.dut._log.info(f"{label}: {len(polls)} polls of COMMIT from cycle {polls[0][0]}, "
                        f"bits {bits:#x} first read 0 in cycle {cleared[:1]}, limit {deadline}")
    bench.check(polls[0][0] < deadline, f"{label}: first COMMIT poll in cycle {polls[0][0]}, "
                                        f"after the limit {deadline}")
    bench.check(cleared and not late,
                f"{label}: COMMIT bits {bits:#x} read pending in cycles {late[:4]}, more than "
                f"{config.COMMIT_PROCESSING} cycles after it took effect in cycle {since}")
    return cleared[0] - since if cleared else None


async def commit_and_poll(bench, label, bits=1 << config.COMMIT_FRAME):
    resp = await bench.write("COMMIT", bits)
    bench.check(resp == OKAY, f"{label}: commit {bits:#x} answered {resp}")
    return await poll_commit(bench, last_bvalid(bench), label, bits)


def bench_event(rng, variant):
    return event_word(rng.randrange(variant.rings), rng.randrange(1024),
                      rng.randrange(variant.rings), rng.randrange(1024),
                      delayed=int(rng.random() < 0.3))


def send_tags(bench, rng, tag, tags, events):
    """Sends tags time tags from tag on, each behind random events (a count, or a callable
    that draws one for every tag). Returns the next tag."""
    words = []
    for _ in range(tags):
        count = events() if callable(events) else events
        words += [bench_event(rng, bench.variant) for _ in range(count)]
        words.append(time_tag_word(tag))
        tag += 1
    bench.send(beats_of_words(words, bench.variant.lanes))
    return tag


@pyuvm.test()
class test_commit_while_disabled(FwTest):
    seed = 24

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        await bench.load_ring_table(table)

        # frame commit while disabled completes without any frame
        regs = random_frame_group(rng, variant, table, frame_len=3)
        await bench.write_many(regs)
        await commit_and_poll(bench, "disabled")
        await commit_and_poll(bench, "disabled, again")
        status = await bench.read("IRQ_STATUS")
        bench.check(status & (1 << config.IRQ_COMMIT_DONE), "COMMIT_DONE not set")

        # model commits with the block disabled, then with zones disabled while enabled
        await bench.write_many({"ORDER": 8, "BLOCK_LEN": 32, "TAP0": 1})
        bench.check(await bench.commit(2) == OKAY, "model commit refused while disabled")
        bench.check(await bench.commit(2) == OKAY, "second model commit refused")
        await bench.write("ZONE_ENABLE", 1, expect=OKAY)
        await commit_and_poll(bench, "disabled, zone 0")
        await bench.enable()
        bench.check(await bench.commit(2) == OKAY, "model commit refused, zones disabled")
        await commit_and_poll(bench, "enabled before the first tag, both groups", bits=3)
        await bench.write("ORDER", 2, expect=OKAY)

        # enabled but not yet scanning: applied at once, the scan uses it
        regs = random_frame_group(rng, variant, table, frame_len=2)
        await bench.write_many(regs)
        await commit_and_poll(bench, "enabled before the first tag")
        send_tags(bench, rng, 50, 30, 6)
        await bench.drain()
        frames = len(bench.scoreboard.markers_out)
        bench.check(frames == 14, f"{frames} markers with FRAME_LEN 2 over 30 tags, expected 14")
        await bench.read_all()


@pyuvm.test()
class test_disable_after_capture(FwTest):
    seed = 25

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        await prepare(bench, random_frame_group(rng, variant, table, frame_len=4), table)
        tag = await start_scan(bench)

        # capture at the next close, then disable inside the captured frame
        new = random_frame_group(rng, variant, table, frame_len=3)
        await bench.write_many(new)
        await bench.write("COMMIT", 1, expect=OKAY)
        tag = send_tags(bench, rng, tag, 5, 4)
        await bench.drain()
        bench.check(bench.model.pending[config.COMMIT_FRAME] == CAPTURED,
                    "the commit was not captured by the close, or its frame already closed")
        await bench.enable(False)
        await poll_commit(bench, last_bvalid(bench), "disable after capture")
        await bench.read_all()

        # the next scan runs with the new values everywhere
        await bench.enable()
        tag = send_tags(bench, rng, tag, 31, 5)
        await bench.drain()
        frames = [m.closed for m, _ in bench.scoreboard.markers_out[-10:]]
        bench.check(frames == list(range(10)), f"new scan frames {frames}")

        # a commit still waiting for a close completes at the disable
        await bench.write("HYSTERESIS", 77, expect=OKAY)
        await bench.write("COMMIT", 1, expect=OKAY)
        bench.check(bench.model.pending[config.COMMIT_FRAME] == WAITING,
                    "the commit is not waiting for a close")
        await bench.enable(False)
        await poll_commit(bench, last_bvalid(bench), "disable while waiting")
        await bench.read_all()


@pyuvm.test()
class test_commit_read_overlap(FwTest):
    """A COMMIT read sampled while one model commit may have completed, whose data arrives in
    the BVALID cycle of the next model commit. The 0 it returns completes the first commit
    only, and the second stays pending while zone 0 scans without a block end."""

    seed = 29

    async def body(self, bench):
        await bench.load_ring_table(linear_ring_table(bench.variant.rings))
        model_bit = 1 << config.COMMIT_MODEL
        await bench.write("ZONE_ENABLE", 1, expect=OKAY)
        await bench.commit_frame()

        # taken at once by the idle contexts, and left unread so it stays open in the model
        await bench.write("ORDER", 2, expect=OKAY)
        await bench.write("COMMIT", model_bit, expect=OKAY)
        await start_scan(bench)
        await ClockCycles(bench.clock, 200)
        bench.check(bench.model.pending[config.COMMIT_MODEL] == FLIGHT,
                    "the first model commit is no longer open in the register model")

        # read and second commit in the same cycle, so the data arrives with BVALID
        read = cocotb.start_soon(bench.read_record("COMMIT"))
        write = cocotb.start_soon(bench.write("COMMIT", model_bit))
        data, record = await read
        resp = await write
        bvalid = last_bvalid(bench)
        if not bench.check(record is not None and record.rvalid == bvalid,
                           f"read data at cycle {record and record.rvalid}, BVALID of the "
                           f"second commit at {bvalid}: the accesses did not overlap"):
            return
        bench.check(resp == OKAY and not data & model_bit,
                    f"first model commit still pending 200 cycles after every context was "
                    f"idle (COMMIT {data:#x}, second commit answered {resp})")
        bench.check(bench.model.pending[config.COMMIT_MODEL] == FLIGHT,
                    "the read of the first commit completed the second one in the model")

        # zone 0 runs and takes no sample, so the second commit cannot complete
        value = await bench.read("COMMIT")
        bench.check(value & model_bit, f"COMMIT {value:#x}: the model commit cleared while "
                                       f"context 0 runs without a block end")
        await expect_write(bench, "ORDER", 3, SLVERR)
        await bench.read_all()


@pyuvm.test()
class test_irq(FwTest):
    seed = 26

    async def body(self, bench):
        dut = bench.dut
        variant = bench.variant

        async def irq_after(expected, before=None):
            """o_irq settles to expected, and if before is given, it changes exactly one cycle
            after the BVALID cycle of the last write."""
            await ClockCycles(bench.clock, 3)
            level = int(dut.irq.value)
            bench.check(level == expected, f"o_irq {level}, expected {expected}")
            if before is not None:
                bvalid = [c for c, kind in bench.handshakes if kind == "b"][-1]
                levels = (bench.irq_level(bvalid), bench.irq_level(bvalid + 1))
                bench.check(levels == (before, expected),
                            f"o_irq {levels} in the BVALID cycle {bvalid} of the write and the "
                            f"cycle after, expected {(before, expected)}")

        # status bits set whether or not enabled
        bench.send([lane_beat(bench, reserved_word(1), tlast=1)])
        await bench.drain()
        status = await bench.read("IRQ_STATUS")
        bench.check(status == 1 << config.IRQ_MALFORMED, f"IRQ_STATUS {status:#x}")
        await irq_after(0)
        await bench.write("IRQ_ENABLE", 1 << config.IRQ_MALFORMED, expect=OKAY)
        await irq_after(1, before=0)
        await bench.write("IRQ_STATUS", 0xFD, expect=OKAY)
        await irq_after(1, before=1)
        await bench.write("IRQ_STATUS", 1 << config.IRQ_MALFORMED, expect=OKAY)
        await irq_after(0, before=1)
        await bench.read("IRQ_STATUS")

        # tag gap, commit done, frame done
        bench.send(beats_of_words([time_tag_word(5), time_tag_word(9)], variant.lanes))
        await bench.drain()
        await bench.write("IRQ_ENABLE", 0xFF, expect=OKAY)
        await bench.commit_frame()
        await irq_after(1)
        status = await bench.read("IRQ_STATUS")
        expected = 1 << config.IRQ_TAG_GAP | 1 << config.IRQ_COMMIT_DONE
        bench.check(status == expected, f"IRQ_STATUS {status:#x}, expected {expected:#x}")
        await bench.write("IRQ_STATUS", 0xFF)
        await irq_after(0, before=1)
        await bench.enable()
        bench.send(beats_of_words([time_tag_word(10), time_tag_word(11)], variant.lanes))
        await bench.drain()
        status = await bench.read("IRQ_STATUS")
        bench.check(status == 1 << config.IRQ_FRAME_DONE, f"IRQ_STATUS {status:#x} after a marker")
        await irq_after(1)

        # W1C against sets around its BVALID cycle
        await bench.write("IRQ_STATUS", 0xFF)
        outcomes = await sweep_clear(
            bench, "IRQ_STATUS", 1 << config.IRQ_MALFORMED,
            lambda status: (status >> config.IRQ_MALFORMED) & 1, removed=0, kept=1)
        dut._log.info(f"MALFORMED after a W1C, by beat cycle minus BVALID cycle: {outcomes}")
        await bench.read_all()


async def sweep_clear(bench, register, data, outcome, removed, kept):
    """Clear a register while one malformed beat is accepted at offsets around the clear's
    BVALID cycle, and check both edges of the window: a beat more than four cycles before the
    BVALID cycle is removed, a beat in or after it is kept, and one in between may go either way.
    Returns {beat cycle - BVALID cycle: outcome(read value)}."""
    outcomes = {}
    for lead in range(-10, 6):
        await bench.write(register, data)
        await bench.drain()
        await RisingEdge(bench.clock)
        beat = [lane_beat(bench, reserved_word(lead & 0xFF), tlast=1)]
        if lead < 0:
            bench.send(beat)
            await ClockCycles(bench.clock, -lead)
            await bench.write(register, data)
        else:
            write = cocotb.start_soon(bench.write(register, data))
            await ClockCycles(bench.clock, lead)
            bench.send(beat)
            await write
        await bench.drain()
        accepted = bench.model.last_beat_cycle
        bvalid = [c for c, kind in bench.handshakes if kind == "b"][-1]
        value = outcome(await bench.read(register))
        offset = accepted - bvalid
        outcomes[offset] = value
        if offset >= 0:
            bench.check(value == kept, f"{register}: beat accepted {offset} cycles after the "
                                       f"clear's BVALID cycle {bvalid} was removed ({value})")
        elif offset < -config.REACH_MAX:
            bench.check(value == removed, f"{register}: beat accepted {-offset} cycles before "
                                          f"the clear's BVALID cycle {bvalid} was kept ({value})")
    offsets = set(outcomes)
    bench.check(any(o >= 0 for o in offsets) and any(o < -config.REACH_MAX for o in offsets)
                and set(range(-config.REACH_MAX, 0)) <= offsets,
                f"{register}: beat offsets around the clear covered {sorted(offsets)}")
    return dict(sorted(outcomes.items()))


@pyuvm.test()
class test_counter_clear(FwTest):
    seed = 27

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        bench.track_beats = True

        # clear in the middle of traffic: both bounds of the window on the final count
        for trial in range(10):
            words = [reserved_word(i) for i in range(300)]
            beats = beats_of_words(words, variant.lanes)
            bench.s_accepted.clear()
            bench.send(beats)
            await ClockCycles(bench.clock, rng.randrange(20, len(beats) - 20))
            await bench.write("CNT_TYPE", rng.getrandbits(32), expect=OKAY)
            await bench.drain()
            bvalid = [c for c, kind in bench.handshakes if kind == "b"][-1]
            kept = either = removed = 0
            for cycle, _, keep, _ in bench.s_accepted:
                words_in_beat = sum(1 for lane in range(variant.lanes)
                                    if (keep >> (8 * lane)) & 0xFF == 0xFF)
                if cycle >= bvalid:
                    kept += words_in_beat
                elif cycle >= bvalid - config.REACH_MAX:
                    either += words_in_beat
                else:
                    removed += words_in_beat
            low, high = bench.model.counter_bounds("CNT_TYPE")
            value = await bench.read("CNT_TYPE")
            bench.dut._log.info(f"trial {trial}: cleared at {bvalid}, CNT_TYPE {value}, "
                                f"{kept} words kept, {either} either way, {removed} removed")
            bench.check(kept > 0 and removed > 0, f"clear missed the traffic ({kept} words "
                                                  f"after, {removed} before)")
            bench.check(kept <= value <= kept + either,
                        f"CNT_TYPE {value} after a clear in cycle {bvalid}, expected {kept} to "
                        f"{kept + either}")
            bench.check((low, high) == (kept, kept + either),
                        f"model range {low} to {high}, beats give {kept} to {kept + either}")
            await bench.write("CNT_TYPE", 0)

        # one beat at offsets around the clear
        outcomes = await sweep_clear(bench, "CNT_TYPE", 0, lambda count: count,
                                     removed=0, kept=1)
        bench.dut._log.info(f"CNT_TYPE after a clear, by beat cycle minus BVALID cycle: "
                            f"{outcomes}")


HEADER_REG = re.compile(r"#define\s+FW_DDG_REG_(\w+?)(\(\w\))?\s+\(?(0x[0-9A-Fa-f]+)u"
                        r"(?:\s*\+\s*(\d+)u\s*\*\s*\(\w\)\))?")
HEADER_RESET = re.compile(r"#define\s+FW_DDG_(\w+)_RESET\s+(0x[0-9A-Fa-f]+)u")
HEADER_MASK = re.compile(r"#define\s+FW_DDG_(\w+)_MASK\s+(0x[0-9A-Fa-f]+)u")
HEADER_ENTRIES = re.compile(r"#define\s+FW_DDG_(\w+)_ENTRIES\s+(\d+)u")


def header_registers(text):
    """{model register name: address} from the register header."""
    entries = {name: int(count) for name, count in HEADER_ENTRIES.findall(text)}
    registers = {}
    for name, index, base, stride in HEADER_REG.findall(text):
        base = int(base, 16)
        if not index:
            registers[name] = base
            continue
        count = entries.get(name, 16)
        model_name = "THETA0_" if name == "THETA0" else name
        for i in range(count):
            registers[f"{model_name}{i}"] = base + int(stride) * i
    return registers


@pyuvm.test()
class test_regmap_header(FwTest):
    seed = 28

    async def body(self, bench):
        variant = bench.variant
        text = HEADER.read_text()
        registers = header_registers(text)
        model = {reg.name: reg for reg in bench.model.regmap.values()}
        bench.check(len(registers) >= 150, f"only {len(registers)} registers in the header")

        # header against the specification's map
        for name, address in registers.items():
            reg = model.get(name)
            if bench.check(reg is not None, f"header register {name} not in the specification"):
                bench.check(reg.address == address,
                            f"{name}: header {address:#06x}, specification {reg.address:#06x}")
        for name in model:
            bench.check(name in registers, f"register {name} missing from the header")
        resets = dict(HEADER_RESET.findall(text))
        for name, value in resets.items():
            key = name if name in model else f"{name}0"
            if key in model and model[key].reset != int(value, 16) and name != "RING_COUNT":
                bench.error(f"{name}: header reset {value}, specification "
                            f"{model[key].reset:#x}")

        # the header is checked name for name against the register package in the regmap suite

        # header against the block: every register answers, resets and masks read back
        for address in sorted(set(registers.values())):
            await bench.read(address, expect_resp=OKAY)
        masks = dict(HEADER_MASK.findall(text))
        for name, mask in masks.items():
            reg = model.get(name) or model.get(f"{name}0")
            if reg is None or reg.access not in (config.RW, config.FRAME_GROUP,
                                                 config.MODEL_GROUP) or reg.check:
                continue
            if name == "CTRL":
                continue
            await bench.write(reg.address, 0xFFFF_FFFF, expect=OKAY)
            value = await bench.read(reg.address)
            expected = int(mask, 16) & reg.writable(variant)
            bench.check(value == expected,
                        f"{name}: all ones read back {value:#x}, header mask {expected:#x}")
        await bench.read_all()


class ResetWatch:
    """Port values at every edge: each output of RESET_LOW while rst_n is sampled low and at
    the first edge that samples it high, and after that BREADY low, register responses
    offered with no ready, and trace bursts started before any frame of the new scan closed."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.reset_edges = 0
        self.violations = []
        self.faults = []
        self.early_bursts = []
        self.after = False
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        previous = 1
        while self.running:
            await RisingEdge(dut.clk)
            rst_n = read_int(dut.rst_n)
            if not rst_n or not previous:
                self.reset_edges += 1
                high = [name for name in RESET_LOW if read_int(getattr(dut, name))]
                if high:
                    self.violations.append(f"edge {self.reset_edges} of the reset "
                                           f"(rst_n {rst_n}): {', '.join(high)} high")
                self.after = bool(rst_n)
                previous = rst_n
                continue
            previous = rst_n
            if not self.after:
                continue
            if not read_int(dut.m_axi_bready):
                self.faults.append(f"cycle {self.bench.cycle}: m_axi_bready low outside reset")
            for valid, ready in (("s_axil_bvalid", "s_axil_bready"),
                                 ("s_axil_rvalid", "s_axil_rready")):
                if read_int(getattr(dut, valid)) and not read_int(getattr(dut, ready)):
                    self.faults.append(f"cycle {self.bench.cycle}: {valid} with no access "
                                      f"waiting for it")
            if (read_int(dut.m_axi_awvalid) or read_int(dut.m_axi_wvalid)) \
                    and not self.bench.model.closed_frames:
                self.early_bursts.append(self.bench.cycle)

    def stop(self):
        self.running = False


@pyuvm.test()
class test_reset_all_in_flight(TraceTest):
    """A reset while a trace burst, a register write and a model window read are in flight,
    stream beats are inside the block and o_irq is high. A beat, a write and a read are
    offered in the first cycle in which they may be accepted, and a new scan then writes its
    records to a new ring."""

    seed = 29
    ready = 0.3
    delay = (300, 600)
    backpressure = 0.3

    async def run(self):
        bench, rng = self.bench, self.rng
        dut = bench.dut
        await self.setup_scan()
        await self.setup_trace(slots=8)
        await bench.write("IRQ_ENABLE", 1 << config.IRQ_FRAME_DONE, expect=OKAY)
        await self.start_scan()
        self.send(self.phantom(40, self.seed, 8.0, 8.0).beats(self.lanes))

        # a burst in progress on m_axi and o_irq raised by the first markers
        await bench.until(lambda: self.memory.writing and int(dut.irq.value), 100_000,
                          lambda: "no trace burst in progress with o_irq high")
        bursts = (len(self.memory.addresses) + len(self.memory.writing)
                  + len(self.memory.waiting))

        # a write and a model window read with their handshakes done, then the reset
        status_address = config.MODEL_BASE + WINDOW_STATUS
        mark = len(bench.handshakes)
        write = cocotb.start_soon(bench.write("HOST_Y", 0x5A5A5))
        read = cocotb.start_soon(bench.read(status_address))
        start = bench.cycle
        while True:
            await RisingEdge(bench.clock)
            taken = bench.handshakes[mark:]
            if {"aw", "w", "ar"} <= {kind for _, kind in taken}:
                break
            assert bench.cycle - start < 200_000, "register accesses never accepted"
        latest = max(cycle for cycle, _ in taken)
        assert bench.cycle <= latest + 1, \
            f"handshakes up to cycle {latest}, too late for a reset at cycle {bench.cycle + 1}"
        held = len(bench.model.beats) + len(bench.model.markers)
        assert held, "no stream word inside the block at the reset"
        self.log.info(f"reset after cycle {bench.cycle}: {bursts} bursts in progress, stream "
                      f"words and markers still to leave {held}, register handshakes "
                      f"{taken}")

        # the reset, with the register master idle as AXI requires
        watch = ResetWatch(bench)
        bench.set_gaps(0.0)
        bench.set_backpressure(0.0)
        cycles = int(rng.integers(2, 6))
        first = [lane_beat(bench, reserved_word(0x42), tlast=1)]
        await bench.reset(cycles, on_release=lambda: bench.send(first))
        reset_cycle = bench.cycle
        assert await write is None and await read is None, \
            "a register access in flight at the reset was answered"

        # the first accesses after the reset
        enable = 1 << config.IRQ_COMMIT_DONE
        sigma0 = config.register_address("SIGMA0")
        write = cocotb.start_soon(bench.write("IRQ_ENABLE", enable))
        read = cocotb.start_soon(bench.read_record(sigma0))
        resp = await write
        data, record = await read
        bench.check(resp == OKAY, f"first write after the reset answered {resp}")
        reset_value = bench.model.regmap[sigma0].reset
        bench.check(record is not None and record.resp == OKAY and data == reset_value,
                    f"first read after the reset: SIGMA0 {data}, reset value {reset_value:#x}")
        await bench.drain()
        for port in ("s_axis", "aw", "w", "ar"):
            delay = bench.first_access.get(port)
            bench.check(delay == 1, f"first {port} transfer accepted {delay} cycles after the "
                                    f"reset cycle {reset_cycle}, expected 1")
        for name in ("HOST_Y", "IRQ_ENABLE", "CTRL", "CNT_FRAMES", "CNT_TYPE",
                     "TRACE_HEAD", "IRQ_STATUS"):
            await bench.read_exact(name)

        # a new ring and scan after the tables are loaded again
        self.memory.delay = (0, 10)
        self.memory.ready = 0.7
        await self.setup_trace(slots=16)
        await bench.load_ring_table(self.table)
        await bench.load_padding()
        await self.setup_scan()
        await self.start_scan()
        self.send(self.phantom(10, self.seed + 1, 8.0, 8.0).beats(self.lanes))
        frames = await self.finish(9)
        head, overflow, drop = await self.settle()
        watch.stop()
        self.log.info(f"reset of {cycles} cycles: {watch.reset_edges} edges watched, "
                      f"{len(frames)} frames after it, head {head}")
        bench.check(watch.reset_edges == cycles + 1,
                    f"{watch.reset_edges} reset edges watched, {cycles + 1} expected")
        for message in watch.violations + watch.faults:
            bench.error(message)
        bench.check(not watch.early_bursts,
                    f"m_axi valid before any frame of the new scan closed, cycles "
                    f"{watch.early_bursts[:4]}")
        bench.check(drop == 0 and overflow == 0 and head == len(frames) > 0,
                    f"after the reset: head {head}, {overflow} overflows, {drop} dropped, "
                    f"{len(frames)} frames")
        bench.check(self.checked_slots >= len(frames),
                    f"{self.checked_slots} slots checked for {len(frames)} frames")


FRAME_LEN_MAX = 0xFFFF


def tag_beats(bench, rng, tags, event_rate):
    """Beats of the given time tags, each behind an event with probability event_rate."""
    words = []
    for tag in tags:
        if rng.random() < event_rate:
            words.append(bench_event(rng, bench.variant))
        words.append(time_tag_word(tag))
    return beats_of_words(words, bench.variant.lanes, tlast_every=512)


@pyuvm.test()
class test_frame_len_limit(FwTest):
    """FRAME_LEN 65,535, the longest frame, committed during a scan of three-tag frames. The
    long frame is checked one tag before its close and at its close."""

    seed = 31
    max_cycles = 300_000

    async def body(self, bench):
        rng = random.Random(self.seed)
        variant = bench.variant
        table = linear_ring_table(variant.rings)
        await prepare(bench, random_frame_group(rng, variant, table, frame_len=3), table)
        bench.scoreboard.latency_limit = 4096

        # frame 0 of three tags, then the commit, captured at the close of frame 1
        tag = await start_scan(bench, tag=rng.getrandbits(31))
        tag = send_tags(bench, rng, tag, 4, 2)
        await bench.drain()
        await bench.write("FRAME_LEN", FRAME_LEN_MAX, expect=OKAY)
        await bench.write("COMMIT", 1 << config.COMMIT_FRAME, expect=OKAY)
        tag = send_tags(bench, rng, tag, 2, 2)
        await bench.drain()
        before = len(bench.scoreboard.markers_out)
        bench.check(before == 2, f"{before} markers before the long frame, expected 2")

        # every tag of the long frame but its last
        bench.send(tag_beats(bench, rng, range(tag, tag + FRAME_LEN_MAX - 1), 1 / 64))
        tag += FRAME_LEN_MAX - 1
        await bench.drain()
        for name in ("CNT_FRAMES", "FRAME", "CNT_MARKERS"):
            await bench.read_exact(name)
        await bench.read("COMMIT")
        open_frame = await bench.read("FRAME")
        bench.check(len(bench.scoreboard.markers_out) == before and open_frame == before,
                    f"{len(bench.scoreboard.markers_out)} markers and frame {open_frame} open "
                    f"one tag before the close of frame {before}")

        # the closing tag and two tags of the next frame
        bench.send(tag_beats(bench, rng, range(tag, tag + 3), 0.5))
        tag += 3
        await bench.drain()
        for name in ("CNT_FRAMES", "FRAME", "CNT_MARKERS"):
            await bench.read_exact(name)
        open_frame = await bench.read("FRAME")
        closed = bench.model.closed_frames[-1]
        bench.check(len(bench.scoreboard.markers_out) == before + 1 and open_frame == before + 1
                    and closed["events"] > 0,
                    f"{len(bench.scoreboard.markers_out)} markers and frame {open_frame} open "
                    f"after the close of frame {before} ({closed['events']} events in it)")
        await bench.wait_commit(1 << config.COMMIT_FRAME)

        # the next frame of 65,535 tags is abandoned
        await bench.enable(False)
        await bench.drain()
        await bench.read_exact("CNT_ABORT")
        await bench.read_all()
        bench.dut._log.info(f"long frame of {FRAME_LEN_MAX} tags with {closed['events']} "
                            f"events closed, {len(bench.scoreboard.markers_out)} markers")


@pyuvm.test()
class test_time_hi_wrap(TraceTest):
    """Time tags that each fall below the one before, so every tag after the first counts into
    TIME_HI, 65,531 of them with the block disabled and then one-tag frames whose closing tags
    carry the high part through 0xFFFF and its wrap to 0 into the trace records."""

    seed = 32
    max_cycles = 300_000

    async def run(self):
        bench = self.bench
        rng = random.Random(self.seed)
        await self.setup_scan(frame_len=1, model=False)
        await self.setup_trace(slots=16)

        # tag i is 2^32 - 1 - i, so the extended time after it has the high part i mod 2^16
        def tags(first, last):
            return [0xFFFF_FFFF - i for i in range(first, last)]

        disabled = 0xFFFB
        bench.send(tag_beats(bench, rng, tags(0, disabled), 0.0))
        await bench.drain()
        high = await bench.read_exact("TIME_HI")
        gaps = await bench.read_exact("CNT_GAP")
        await bench.read_exact("TIME_LO")
        bench.check(high == disabled - 1 and gaps == disabled - 1,
                    f"after {disabled} falling tags: TIME_HI {high:#x} and CNT_GAP {gaps}, "
                    f"expected {disabled - 1:#x} and {disabled - 1}")

        # frames close on tags 0xFFFC to 0xFFFF, then on the wrap and two more
        await self.start_scan()
        wrap_tag = 1 << 16
        for first, last in ((disabled, wrap_tag), (wrap_tag, wrap_tag + 1),
                            (wrap_tag + 1, wrap_tag + 3)):
            bench.send(tag_beats(bench, rng, tags(first, last), 0.7))
            await bench.drain()
            high = await bench.read_exact("TIME_HI")
            bench.check(high == (last - 1) & 0xFFFF,
                        f"after {last} falling tags: TIME_HI {high:#x}, expected "
                        f"{(last - 1) & 0xFFFF:#x}")
        await bench.read_exact("CNT_GAP")
        await bench.read_exact("TIME_LO")
        head, overflow, drop = await self.settle()

        # word 1 of record k holds the extended time of the tag that closed frame k
        expected = [((i & 0xFFFF) << 32) | (0xFFFF_FFFF - i)
                    for i in range(disabled + 1, wrap_tag + 3)]
        seen = [self.slot_words(slot)[1] & ((1 << 48) - 1) for slot in range(len(expected))]
        self.log.info(f"closing times in the records: {[f'{t:012x}' for t in seen]}")
        bench.check(head == len(expected) and not overflow and not drop,
                    f"trace head {head}, {overflow} overflows, {drop} dropped, expected "
                    f"{len(expected)} records")
        bench.check(seen == expected, f"record times {[f'{t:012x}' for t in seen]}, expected "
                                      f"{[f'{t:012x}' for t in expected]}")
