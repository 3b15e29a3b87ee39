import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env.fields import pack, unpack, width_of

COD_SLOTS = 48
SOLVE_SLOTS = 40
WATCHDOG_CYCLES = 20000

HDR_FIELDS = [("frame", 16), ("zone", 4), ("last", 1), ("epoch", 1), ("abort", 1)]
COD_REQ_FIELDS = [("hdr", 23), ("sum_z", 48), ("sum_w", 48), ("sum_x", 48), ("sum_y", 48)]
COD_RES_FIELDS = [("hdr", 23), ("below", 1), ("net", 48), ("cod", 32)]
COD_SIDE_FIELDS = [("sum_z", 48), ("sum_x", 48), ("sum_y", 48), ("cod_x", 32), ("cod_y", 32)]
SOLVE_REQ_FIELDS = [("tag", 16), ("num", 64), ("den", 48), ("floor", 48)]
SOLVE_RES_FIELDS = [("tag", 16), ("below", 1), ("quot", 32)]
FRAME_CFG_FIELDS = [
    ("frame_len", 16), ("axial_lo", 17), ("axial_hi", 17), ("zone_enable", 16),
    ("zone_lo", 16 * 17), ("zone_hi", 16 * 17), ("min_count", 32), ("baseline_shift", 4),
    ("sections", 3), ("coef_swap", 1), ("polarity", 16), ("weight", 16 * 16),
    ("gate_count", 5), ("reject_en", 1), ("pred_en", 1), ("gate_mode", 2), ("delay_comp", 3),
    ("hysteresis", 16), ("amp_min", 16), ("amp_max", 16), ("threshold", 15 * 16),
    ("window_len", 11), ("quiescent", 16), ("resid_limit", 32), ("rate_edge", 15 * 16),
    ("rate_hyst", 16), ("rate_smooth", 4), ("hist_shift", 4), ("tof_ctrl", 32),
    ("pol_auto", 16), ("pol_rearm", 1), ("pol_ref_sign", 1), ("pol_k", 4), ("pol_lock_len", 16),
    ("pol_hold", 8), ("pol_rho2", 8), ("pol_floor", 32),
]

# the total-body build divides z, x and y for every center-of-distribution request
TRANSAXIAL = int(os.environ.get("FW_DIV_VARIANT", "0")) == 1
COD_PARTS = 3 if TRANSAXIAL else 1

Q_MAX = (1 << 31) - 1
Q_MIN = -(1 << 31)


# reference arithmetic, written from the division rules

def trunc_div(num, den):
    quotient = abs(num) // abs(den)
    return -quotient if (num < 0) != (den < 0) else quotient


def saturate32(value):
    return max(Q_MIN, min(Q_MAX, value))


def solve_quotient(num, den):
    if den == 0:
        return Q_MAX if num >= 0 else Q_MIN
    return saturate32(trunc_div(num, den))


def cod_expected(item, min_count, zone_enable, transaxial):
    hdr = item["hdr"]
    if hdr["abort"]:
        return dict(hdr=hdr, below=0, net=0, cod=0), False, {}
    sum_z, sum_w = item["sum_z"], item["sum_w"]
    below = sum_w < max(min_count, 1)
    cod = 0 if below else saturate32(trunc_div(sum_z * 256, sum_w))
    low = below and bool((zone_enable >> hdr["zone"]) & 1)
    side = dict(sum_z=sum_z, sum_x=item["sum_x"], sum_y=item["sum_y"], cod_x=0, cod_y=0)
    if transaxial and not below:
        side["cod_x"] = saturate32(trunc_div(item["sum_x"] * 256, sum_w))
        side["cod_y"] = saturate32(trunc_div(item["sum_y"] * 256, sum_w))
    return dict(hdr=hdr, below=int(below), net=sum_w, cod=cod), low, side


def solve_expected(item):
    return dict(tag=item["tag"], below=int(item["den"] < item["floor"]),
                quot=solve_quotient(item["num"], item["den"]))


def random_signed(rng, max_bits):
    bits = rng.randint(0, max_bits)
    magnitude = rng.getrandbits(bits) if bits else 0
    value = -magnitude if rng.random() < 0.5 else magnitude
    limit = 1 << max_bits
    return max(-limit, min(limit - 1, value))


# environment

class Requester:
    def __init__(self, env, port, fields, encode):
        self.env = env
        self.valid = getattr(env.dut, f"i_{port}_valid")
        self.data = getattr(env.dut, f"i_{port}")
        self.ready = getattr(env.dut, f"o_{port}_ready")
        self.width = width_of(fields)
        self.encode = encode
        self.queue = deque()
        self.current = None
        self.valid_prob = 1.0
        self.accepted = 0
        self.on_accept = None

    def drive(self, hold=False):
        if not hold and self.current is None and self.queue and (
                self.env.rng.random() < self.valid_prob):
            self.current = self.queue.popleft()
        if hold or self.current is None:
            self.valid.value = 0
            self.data.value = self.env.rng.getrandbits(self.width)
        else:
            self.valid.value = 1
            self.data.value = self.encode(self.current)

    def sample(self):
        if self.current is not None and int(self.ready.value):
            self.on_accept(self.current)
            self.accepted += 1
            self.current = None
            return True
        return False

    def idle(self):
        return self.current is None and not self.queue


class Destination:
    def __init__(self, env, port, fields, slots):
        self.env = env
        self.name = port
        self.valid = getattr(env.dut, f"o_{port}_res_valid")
        self.data = getattr(env.dut, f"o_{port}_res")
        self.side = getattr(env.dut, f"o_{port}_side", None)
        self.credit = getattr(env.dut, f"i_{port}_res_credit")
        self.fields = fields
        self.slots = slots
        self.buffer = deque()
        self.expected = deque()
        self.drain_prob = 1.0
        self.received = 0
        self.peak = 0

    def drive(self, hold=False):
        if not hold and self.buffer and self.env.rng.random() < self.drain_prob:
            self.buffer.popleft()
            self.credit.value = 1
        else:
            self.credit.value = 0

    def sample(self):
        if not int(self.valid.value):
            return
        got = unpack(self.fields, int(self.data.value))
        if self.side is not None:
            got["side"] = unpack(COD_SIDE_FIELDS, int(self.side.value))
        self.buffer.append(got)
        self.peak = max(self.peak, len(self.buffer))
        self.received += 1
        if len(self.buffer) > self.slots:
            self.env.fail(f"{self.name}: result arrived with {self.slots} slots full")
        if not self.expected:
            self.env.fail(f"{self.name}: unexpected result {got}")
            return
        want = self.expected.popleft()
        if got != want:
            self.env.fail(f"{self.name}: got {got}, expected {want}")


class DivEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.transaxial = TRANSAXIAL
        self.errors = []
        self.cycle = 0
        self.shadow = dict(min_count=0, zone_enable=0)
        self.active = dict(epoch=0, min_count=0, zone_enable=0)
        self.taken_expected = 0
        self.taken_seen = 0
        self.low_expected = 0
        self.low_seen = 0
        self.cod = Requester(self, "cod", COD_REQ_FIELDS, self.encode_cod)
        self.solve = Requester(self, "solve", SOLVE_REQ_FIELDS, self.encode_solve)
        self.cod_dest = Destination(self, "cod", COD_RES_FIELDS, COD_SLOTS)
        self.solve_dest = Destination(self, "solve", SOLVE_RES_FIELDS, SOLVE_SLOTS)
        self.cod.on_accept = self.cod_accepted
        self.solve.on_accept = self.solve_accepted
        self.both_cycles = 0
        self.take_log = []
        self.previous_rst_n = 1
        self.reset_cycles = 0
        self.quiet_cycles = 0

    def fail(self, message):
        if len(self.errors) < 20:
            self.dut._log.error(message)
        self.errors.append(message)

    # encoders
    @staticmethod
    def encode_cod(item):
        hdr = pack(HDR_FIELDS, item["hdr"])
        return pack(COD_REQ_FIELDS, dict(hdr=hdr, sum_z=item["sum_z"], sum_w=item["sum_w"],
                                         sum_x=item["sum_x"], sum_y=item["sum_y"]))

    @staticmethod
    def encode_solve(item):
        return pack(SOLVE_REQ_FIELDS, item)

    def decode_cod(self, item, side):
        masks = dict(sum_z=48, sum_x=48, sum_y=48, cod_x=32, cod_y=32)
        return dict(hdr=pack(HDR_FIELDS, item["hdr"]), below=item["below"],
                    net=item["net"] & ((1 << 48) - 1), cod=item["cod"] & 0xFFFFFFFF,
                    side={name: side.get(name, 0) & ((1 << width) - 1)
                          for name, width in masks.items()})

    # reference model of acceptance
    def cod_accepted(self, item):
        if item["hdr"]["epoch"] != self.active["epoch"]:
            self.active = dict(epoch=item["hdr"]["epoch"], **self.shadow)
            self.taken_expected += 1
        expected, low, side = cod_expected(item, self.active["min_count"],
                                           self.active["zone_enable"], self.transaxial)
        self.cod_dest.expected.append(self.decode_cod(expected, side))
        self.low_expected += int(low)

    def solve_accepted(self, item):
        expected = solve_expected(item)
        expected["quot"] &= 0xFFFFFFFF
        self.solve_dest.expected.append(expected)

    def drive_cfg(self):
        self.dut.i_frame_cfg.value = pack(FRAME_CFG_FIELDS, self.shadow)

    async def start(self):
        assert len(self.dut.i_frame_cfg) == width_of(FRAME_CFG_FIELDS), "frame_cfg_t layout"
        assert len(self.dut.i_cod) == width_of(COD_REQ_FIELDS), "cod_req_t layout"
        assert len(self.dut.o_cod_res) == width_of(COD_RES_FIELDS), "cod_res_t layout"
        assert len(self.dut.o_cod_side) == width_of(COD_SIDE_FIELDS), "cod_side_t layout"
        assert len(self.dut.i_solve) == width_of(SOLVE_REQ_FIELDS), "div_req_t layout"
        assert len(self.dut.o_solve_res) == width_of(SOLVE_RES_FIELDS), "div_res_t layout"
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start(start_high=False))
        await self.reset()
        cocotb.start_soon(self.run())

    async def reset(self, cycles=5):
        self.dut.i_rst_n.value = 0
        self.dut.i_cod_valid.value = 0
        self.dut.i_solve_valid.value = 0
        self.dut.i_cod_res_credit.value = 0
        self.dut.i_solve_res_credit.value = 0
        self.dut.i_cod.value = 0
        self.dut.i_solve.value = 0
        self.drive_cfg()
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    async def run(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            rst_n = int(self.dut.i_rst_n.value)
            quiet = not rst_n or not self.previous_rst_n
            self.reset_cycles = 0 if rst_n else self.reset_cycles + 1
            self.previous_rst_n = rst_n
            self.drive_cfg()
            self.cod.drive(hold=not rst_n)
            self.solve.drive(hold=not rst_n)
            self.cod_dest.drive(hold=not rst_n)
            self.solve_dest.drive(hold=not rst_n)
            await ReadOnly()

            # nothing may leave in reset or in the first cycle after it
            if quiet:
                self.quiet_cycles += 1
                self.check_quiet(rst_n)
                if not rst_n:
                    continue
            both = self.cod.current is not None and self.solve.current is not None
            cod_took = self.cod.sample()
            solve_took = self.solve.sample()
            if both:
                self.both_cycles += 1
            self.take_log.append((cod_took, solve_took))
            if quiet:
                continue
            self.cod_dest.sample()
            self.solve_dest.sample()
            if int(self.dut.o_low_zone.value):
                self.low_seen += 1
            if int(self.dut.o_frame_taken.value):
                self.taken_seen += 1

    def check_quiet(self, rst_n):
        where = f"in reset cycle {self.reset_cycles}" if not rst_n else \
            "in the first cycle after reset"
        outputs = ["o_cod_res_valid", "o_solve_res_valid", "o_low_zone", "o_frame_taken"]
        for name in outputs:
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value):
                self.fail(f"cycle {self.cycle}: {name} is {value} {where}")

    def flush_for_reset(self):
        """Drop every request, result slot and expectation, as a reset of the block and of
        both destinations does. Results that leave during the reset are flagged, never matched."""
        for requester in (self.cod, self.solve):
            requester.queue.clear()
            requester.current = None
        for destination in (self.cod_dest, self.solve_dest):
            destination.buffer.clear()
            destination.expected.clear()
        self.active = dict(epoch=0, min_count=0, zone_enable=0)
        self.shadow = dict(min_count=0, zone_enable=0)
        self.next_epoch = 0
        self.low_expected = self.low_seen
        self.taken_expected = self.taken_seen

    async def reset_mid_traffic(self, cycles):
        """Assert reset right after the present clock edge and release it cycles edges later."""
        self.dut.i_rst_n.value = 0
        self.flush_for_reset()
        await self.cycles(cycles)
        self.dut.i_rst_n.value = 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    async def drain(self, limit=WATCHDOG_CYCLES):
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
            if (self.cod.idle() and self.solve.idle() and not self.cod_dest.expected
                    and not self.solve_dest.expected):
                break
        else:
            raise AssertionError(f"watchdog: not drained after {limit} cycles, "
                                 f"cod left {len(self.cod_dest.expected)}, "
                                 f"solve left {len(self.solve_dest.expected)}")
        await self.cycles(4)

    def check(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        assert self.low_seen == self.low_expected, \
            f"low_zone pulses {self.low_seen}, expected {self.low_expected}"
        assert self.taken_seen == self.taken_expected, \
            f"frame_taken pulses {self.taken_seen}, expected {self.taken_expected}"

    # item builders
    def cod_item(self, sum_z, sum_w, zone=0, frame=0, abort=0, last=0, epoch=None, sum_x=None,
                 sum_y=None):
        assert -(1 << 47) <= sum_z < (1 << 47) and -(1 << 47) <= sum_w < (1 << 47)
        if epoch is None:
            epoch = self.next_epoch
        # transaxial sums default to values of the same size as sum_z
        if sum_x is None:
            sum_x = self.rng.randint(-abs(sum_z), abs(sum_z))
        if sum_y is None:
            sum_y = self.rng.choice([-sum_z, sum_z, self.rng.randint(-abs(sum_z), abs(sum_z))])
        sum_y = max(-(1 << 47), min((1 << 47) - 1, sum_y))
        hdr = dict(frame=frame, zone=zone, last=last, epoch=epoch, abort=abort)
        return dict(hdr=hdr, sum_z=sum_z, sum_w=sum_w, sum_x=sum_x, sum_y=sum_y)

    def solve_item(self, num, den, floor=None, tag=None):
        assert -(1 << 63) <= num < (1 << 63) and -(1 << 47) <= den < (1 << 47)
        if tag is None:
            tag = self.rng.getrandbits(16)
        if floor is None:
            floor = self.rng.choice([-(1 << 47), 0, 1, random_signed(self.rng, 20)])
        return dict(tag=tag, num=num, den=den, floor=floor)

    def commit(self, min_count, zone_enable):
        self.shadow = dict(min_count=min_count, zone_enable=zone_enable)
        self.next_epoch ^= 1

    next_epoch = 0


async def setup(dut, seed):
    env = DivEnv(dut, seed)
    await env.start()
    return env


def random_cod(env, zones=16):
    rng = env.rng
    style = rng.random()
    if style < 0.4:
        sum_w = random_signed(rng, 47)
        sum_z = random_signed(rng, 47)
    elif style < 0.8:
        sum_w = rng.randint(-8, 1 << rng.randint(1, 30))
        sum_z = sum_w * rng.randint(0, 1 << 17) + rng.randint(-abs(sum_w), abs(sum_w))
    else:
        sum_w = rng.choice([0, 1, -1, 2, -(1 << 47), (1 << 47) - 1, rng.randint(-4, 4)])
        sum_z = rng.choice([0, 1, -1, -(1 << 47), (1 << 47) - 1, random_signed(rng, 47)])
    sum_z = max(-(1 << 47), min((1 << 47) - 1, sum_z))
    return env.cod_item(sum_z, sum_w, zone=rng.randrange(zones), frame=rng.getrandbits(16),
                        last=rng.getrandbits(1))


def random_solve(env):
    rng = env.rng
    style = rng.random()
    if style < 0.4:
        num = random_signed(rng, 63)
        den = random_signed(rng, 47)
    elif style < 0.8:
        den = random_signed(rng, 47) or 1
        quotient = random_signed(rng, 32)
        num = quotient * den + rng.randint(-abs(den) + 1, abs(den) - 1)
    else:
        num = rng.choice([0, 1, -1, -(1 << 63), (1 << 63) - 1, random_signed(rng, 63)])
        den = rng.choice([0, 1, -1, -(1 << 47), (1 << 47) - 1, random_signed(rng, 47)])
    num = max(-(1 << 63), min((1 << 63) - 1, num))
    return env.solve_item(num, den)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_cod_random(dut):
    """random center-of-distribution operands of many magnitudes, random gaps and drains"""
    env = await setup(dut, 101)
    env.commit(min_count=5, zone_enable=0xA5C3)
    env.cod.valid_prob = 0.7
    env.cod_dest.drain_prob = 0.6
    for _ in range(3000):
        env.cod.queue.append(random_cod(env))
    await env.drain()
    env.check()
    assert env.cod_dest.received == 3000
    assert env.low_expected > 100, "too few below-threshold cases to mean anything"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_solve_random(dut):
    """random solve operands of many magnitudes, tags passed through"""
    env = await setup(dut, 202)
    env.solve.valid_prob = 0.8
    env.solve_dest.drain_prob = 0.7
    for _ in range(3000):
        env.solve.queue.append(random_solve(env))
    await env.drain()
    env.check()
    assert env.solve_dest.received == 3000


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_edge_operands(dut):
    """zero, unit and most negative operands, saturation, exact and truncated quotients"""
    env = await setup(dut, 303)
    env.commit(min_count=0, zone_enable=0xFFFF)
    top_z, top_w = (1 << 47) - 1, (1 << 47) - 1
    low_z, low_w = -(1 << 47), -(1 << 47)
    cod_cases = [
        (0, 1), (0, 5), (1, 1), (-1, 1), (7, 2), (-7, 2), (-1, 3), (1, 3), (-255, 256),
        (-257, 256), (top_z, 1), (low_z, 1), (top_z, top_w), (low_z, top_w),
        (1 << 23, 1), ((1 << 23) - 1, 1), (-(1 << 23), 1), (-(1 << 23) - 1, 1),
        (12345 * 77, 77), (-12345 * 77, 77), (5, 0), (-5, 0), (0, 0), (5, -1), (-5, -1),
        (low_z, low_w), (top_z, -3), (100, -(1 << 40)), (3, 7), (-3, 7),
    ]
    for zone, (sum_z, sum_w) in enumerate(cod_cases):
        env.cod.queue.append(env.cod_item(sum_z, sum_w, zone=zone % 16, frame=zone))

    top_n, low_n = (1 << 63) - 1, -(1 << 63)
    top_d, low_d = (1 << 47) - 1, -(1 << 47)
    solve_cases = [
        (0, 1), (0, -1), (0, 0), (1, 0), (-1, 0), (1, 1), (1, -1), (-1, 1), (-1, -1),
        (low_n, 1), (low_n, -1), (top_n, 1), (top_n, -1), (low_n, low_d), (top_n, low_d),
        (low_n, top_d), (Q_MAX, 1), (Q_MAX + 1, 1), (Q_MIN, 1), (Q_MIN - 1, 1), (Q_MIN, -1),
        (-Q_MAX, -1), (Q_MAX * 3, 3), (Q_MAX * 3 + 2, 3), (Q_MAX * 3 + 3, 3),
        (Q_MIN * 3, 3), (Q_MIN * 3 - 2, 3), (Q_MIN * 3 - 3, 3), (Q_MIN * -5, -5),
        (Q_MIN * -5 + 4, -5), (-7, 2), (7, -2), (-7, -2), (-9, 10), (9, -10),
        (top_n, top_d), (low_n, top_d), (top_n, low_d), (low_n, low_d),
        (Q_MAX * (Q_MAX + 2), Q_MAX + 2), (Q_MAX * (Q_MAX + 2) + Q_MAX + 1, Q_MAX + 2),
        (Q_MIN * (Q_MAX + 2), Q_MAX + 2), (Q_MIN * (Q_MAX + 2) - Q_MAX - 1, Q_MAX + 2),
        (Q_MIN * (Q_MAX + 2) - Q_MAX - 2, Q_MAX + 2), ((Q_MAX + 1) * (Q_MAX + 2), Q_MAX + 2),
        (Q_MIN * -(Q_MAX + 2), -(Q_MAX + 2)), (Q_MAX * -(Q_MAX + 2), -(Q_MAX + 2)),
        (123456789, 1000), (-123456789, 1000),
    ]
    for index, (num, den) in enumerate(solve_cases):
        env.solve.queue.append(env.solve_item(num, den, floor=env.rng.choice([0, 1, -2]),
                                              tag=index))
    # floors at the boundary
    for den, floor in [(5, 5), (4, 5), (-6, -5), (-5, -5), (-4, -5), (0, 0), (-1, 0),
                       (low_d, low_d), (top_d, top_d), (top_d - 1, top_d)]:
        env.solve.queue.append(env.solve_item(1000, den, floor=floor, tag=0x8000 | den & 0xFF))
    await env.drain()
    env.check()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_full_rate_both_ports(dut):
    """both requesters valid every cycle: one division per cycle, alternating grants"""
    env = await setup(dut, 404)
    env.commit(min_count=3, zone_enable=0x00FF)
    for _ in range(1500):
        env.cod.queue.append(random_cod(env))
        env.solve.queue.append(random_solve(env))
    start = len(env.take_log)
    await env.drain()
    log = env.take_log[start:]
    busy = [entry for entry in log if entry[0] or entry[1]]
    first = log.index(busy[0])
    if TRANSAXIAL:
        # slots alternate, so solve takes every other cycle and cod every sixth
        window = log[first:first + 1400]
        solve_cycles = [index for index, entry in enumerate(window) if entry[1]]
        cod_cycles = [index for index, entry in enumerate(window) if entry[0]]
        assert all(b - a == 2 for a, b in zip(solve_cycles, solve_cycles[1:])), \
            "solve port not served every other cycle"
        assert all(b - a == 6 for a, b in zip(cod_cycles, cod_cycles[1:])), \
            "cod requests not taken every sixth cycle"
        assert len(solve_cycles) >= 690 and len(cod_cycles) >= 230
    else:
        window = log[first:first + 2900]
        idle = sum(1 for cod_took, solve_took in window if not (cod_took or solve_took))
        assert idle == 0, f"{idle} cycles without a grant while both ports were waiting"
        for previous, current in zip(window, window[1:]):
            assert previous != current, "grants did not alternate between the ports"
    env.check()
    assert env.cod_dest.received == 1500 and env.solve_dest.received == 1500


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_credits_withheld(dut):
    """full destinations stop their own port only, release resumes without loss"""
    env = await setup(dut, 505)
    env.commit(min_count=100, zone_enable=0xFFFF)

    # cod destination full, solve keeps flowing
    env.cod_dest.drain_prob = 0.0
    for _ in range(COD_SLOTS + 30):
        env.cod.queue.append(random_cod(env))
    for _ in range(300):
        env.solve.queue.append(random_solve(env))
    await env.cycles(400 * COD_PARTS)
    assert env.cod.accepted == COD_SLOTS, f"cod accepted {env.cod.accepted} with no credit back"
    assert env.solve.accepted == 300, "solve port blocked by the full cod destination"
    assert len(env.cod_dest.buffer) == COD_SLOTS
    env.cod_dest.drain_prob = 0.3
    await env.drain()

    # solve destination full, cod keeps flowing
    accepted_before = env.solve.accepted
    env.cod_dest.drain_prob = 1.0
    env.solve_dest.drain_prob = 0.0
    for _ in range(SOLVE_SLOTS + 30):
        env.solve.queue.append(random_solve(env))
    for _ in range(300):
        env.cod.queue.append(random_cod(env))
    await env.cycles(400 * COD_PARTS)
    assert env.solve.accepted - accepted_before == SOLVE_SLOTS
    assert env.cod.idle(), "cod port blocked by the full solve destination"
    env.solve_dest.drain_prob = 1.0
    await env.drain()

    # both full with random release
    env.cod_dest.drain_prob = 0.0
    env.solve_dest.drain_prob = 0.0
    for _ in range(500):
        env.cod.queue.append(random_cod(env))
        env.solve.queue.append(random_solve(env))
    await env.cycles(200)
    env.cod_dest.drain_prob = 0.05
    env.solve_dest.drain_prob = 0.08
    await env.cycles(2000)
    env.cod_dest.drain_prob = 0.9
    env.solve_dest.drain_prob = 0.9
    await env.drain()
    env.check()
    assert env.cod_dest.peak == COD_SLOTS and env.solve_dest.peak == SOLVE_SLOTS


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_abort_order(dut):
    """abort items pass in order between divisions and never count as low zones"""
    env = await setup(dut, 606)
    env.commit(min_count=1000, zone_enable=0xFFFF)
    env.cod.valid_prob = 0.8
    for frame in range(60):
        if env.rng.random() < 0.3:
            env.cod.queue.append(env.cod_item(env.rng.getrandbits(40), 0, frame=frame,
                                              abort=1, last=1))
        for zone in range(4):
            item = env.cod_item(env.rng.randint(0, 1 << 30), env.rng.randint(-50, 2000),
                                zone=zone, frame=frame, last=int(zone == 3))
            env.cod.queue.append(item)
        env.solve.queue.append(random_solve(env))
    await env.drain()
    env.check()
    assert env.low_expected > 20


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_threshold_boundary(dut):
    """sum_w at MIN_COUNT and one below, MIN_COUNT 0 and the largest MIN_COUNT"""
    env = await setup(dut, 707)
    cases = {
        0: [0, 1, -1, 2, -(1 << 47)],
        1: [0, 1, 2, -1],
        77: [76, 77, 78, -77, 0],
        (1 << 32) - 1: [(1 << 32) - 2, (1 << 32) - 1, 1 << 32, (1 << 47) - 1, 5],
        1 << 31: [(1 << 31) - 1, 1 << 31, -(1 << 31)],
    }
    frame = 0
    for min_count, weights in cases.items():
        env.commit(min_count=min_count, zone_enable=0x5555)
        for zone, sum_w in enumerate(weights):
            sum_z = max(-(1 << 47), min((1 << 47) - 1, sum_w * 300 + zone))
            env.cod.queue.append(env.cod_item(sum_z, sum_w, zone=zone, frame=frame))
        frame += 1
        await env.drain()
    env.check()
    assert env.taken_expected == len(cases)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_epoch_swap(dut):
    """MIN_COUNT and ZONE_ENABLE change on the first item of a new epoch, not before"""
    env = await setup(dut, 808)
    env.commit(min_count=10, zone_enable=0x000F)
    env.cod.valid_prob = 0.5
    for frame in range(40):
        for zone in range(16):
            env.cod.queue.append(env.cod_item(env.rng.randint(-1 << 20, 1 << 20),
                                              env.rng.randint(-5, 40), zone=zone, frame=frame,
                                              last=int(zone == 15)))
        if frame % 3 == 2:
            # shadow changes while items of the old epoch are still queued
            env.commit(min_count=env.rng.choice([0, 1, 10, 20, 30, 35]),
                       zone_enable=env.rng.getrandbits(16))
            while not env.cod.idle():
                await env.cycles(1)
            await env.cycles(3)
        if frame == 21:
            # an abort item carries a new epoch as well
            env.commit(min_count=25, zone_enable=0xF0F0)
            env.cod.queue.append(env.cod_item(0, 0, frame=frame, abort=1, last=1))
    await env.drain()
    env.check()
    assert env.taken_expected == 15


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_low_zone_count(dut):
    """low_zone pulses once per below-threshold result of an enabled zone"""
    env = await setup(dut, 909)
    env.commit(min_count=8, zone_enable=0x0F0F)
    below_enabled = 0
    for frame in range(50):
        for zone in range(16):
            sum_w = env.rng.randint(-3, 16)
            if sum_w < 8 and (0x0F0F >> zone) & 1:
                below_enabled += 1
            env.cod.queue.append(env.cod_item(sum_w * 1000, sum_w, zone=zone, frame=frame))
    await env.drain()
    env.check()
    assert env.low_seen == below_enabled


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """reset with divisions in flight restores every credit and drops the old results"""
    env = await setup(dut, 1010)
    env.commit(min_count=2, zone_enable=0xFFFF)
    env.cod_dest.drain_prob = 0.5
    for _ in range(200):
        env.cod.queue.append(random_cod(env))
        env.solve.queue.append(random_solve(env))
    await env.cycles(60)
    in_flight = len(env.cod_dest.expected) + len(env.solve_dest.expected)
    assert in_flight > 0 and env.cod.queue, "no division in flight when the reset comes"

    # requests queued during the reset are presented in the first cycle after it
    await env.reset_mid_traffic(3)
    env.commit(min_count=4, zone_enable=0x00F0)
    env.cod_dest.drain_prob = 0.0
    env.solve_dest.drain_prob = 0.0
    for _ in range(COD_SLOTS + 5):
        env.cod.queue.append(random_cod(env))
    for _ in range(SOLVE_SLOTS + 5):
        env.solve.queue.append(random_solve(env))
    await env.cycles(300)
    assert env.quiet_cycles == 4, f"{env.quiet_cycles} cycles checked quiet, expected 4"
    assert len(env.cod_dest.buffer) == COD_SLOTS, "cod credits not restored by reset"
    assert len(env.solve_dest.buffer) == SOLVE_SLOTS, "solve credits not restored by reset"
    env.cod_dest.drain_prob = 1.0
    env.solve_dest.drain_prob = 1.0
    await env.drain()
    env.check()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reset_defaults(dut):
    """before any swap the active copy holds the reset values, whatever the shadow says"""
    env = await setup(dut, 919)
    env.shadow = dict(min_count=1000, zone_enable=0xFFFF)
    for zone, sum_w in enumerate([0, 1, 5, -3, 999, 1000, 1 << 40]):
        env.cod.queue.append(env.cod_item(sum_w * 17, sum_w, zone=zone, epoch=0))
    await env.drain()
    env.check()
    assert env.taken_expected == 0
