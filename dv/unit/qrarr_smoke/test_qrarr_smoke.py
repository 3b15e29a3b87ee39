import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env.fields import pack, signed, unpack
from env.ports import start_in_reset

MODEL_CFG_FIELDS = [
    ("order", 4), ("block_len", 11), ("forget_en", 1), ("forget", 16), ("sigma0", 24),
    ("pivot_floor", 32), ("host_sample", 16), ("ext_source", 16), ("taps", 64), ("theta0", 256),
]
ZONE_FIELDS = [
    ("frame", 16), ("zone", 4), ("last", 1), ("epoch", 1), ("abort", 1),
    ("valid_sample", 1), ("restart", 1), ("y", 24), ("u", 24),
]
MFRAME_FIELDS = [("frame", 16), ("abort", 1), ("fresh", 16)]

THETA_ONE = 1 << 24
SAMPLE_ONE = 1 << 8
REFERENCE_THETA = [-1.5, 0.75, -0.125, 1.3]
REFERENCE_TAPS = [(1, 0, 1), (2, 0, 1), (3, 0, 1), (1, 1, 0)]
TIMEOUT = 20000


def model_cfg(order, block_len, taps, sigma0=SAMPLE_ONE, theta0=(), host_sample=0, ext_source=0):
    tap_word = 0
    for i in reversed(range(8)):
        lag, src_u, negate = taps[i] if i < len(taps) else (1, 0, 0)
        tap_word = (tap_word << 8) | (lag << 2) | (src_u << 1) | negate
    theta_word = 0
    for i in reversed(range(8)):
        value = int(round(theta0[i] * THETA_ONE)) if i < len(theta0) else 0
        theta_word = (theta_word << 32) | (value & 0xFFFFFFFF)
    return pack(MODEL_CFG_FIELDS, dict(
        order=order, block_len=block_len, sigma0=sigma0, host_sample=host_sample,
        ext_source=ext_source, taps=tap_word, theta0=theta_word))


def regressor(ys, us, taps, t):
    """Row of sample t, samples before the first one read as zero."""
    row = []
    for lag, src_u, negate in taps:
        source = us if src_u else ys
        value = source[t - lag] if t - lag >= 0 else 0
        row.append(-value if negate else value)
    return row


def block_lstsq(rows, targets, sigma0, theta_prev):
    """Least squares of the block system augmented by sigma0 I and sigma0 theta_prev."""
    n = len(theta_prev)
    scale = sigma0 / SAMPLE_ONE
    a = np.vstack([scale * np.eye(n), np.array(rows, dtype=float)])
    c = np.concatenate([scale * np.array(theta_prev), np.array(targets, dtype=float)])
    return np.linalg.lstsq(a, c, rcond=None)[0]


async def edges_until(dut, signal):
    """Clock edges until signal reads high, with no limit."""
    edges = 0
    while True:
        await ReadOnly()
        if signal.value:
            return edges
        await RisingEdge(dut.i_clk)
        edges += 1


async def offer(dut, valid, ready, what):
    """Holds valid high until ready is seen, then lowers it after that clock edge."""
    valid.value = 1
    for _ in range(TIMEOUT):
        await ReadOnly()
        if ready.value:
            break
        await RisingEdge(dut.i_clk)
    else:
        raise AssertionError(f"{what} not taken")
    await RisingEdge(dut.i_clk)
    valid.value = 0


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.zones = 16 if int(dut.VARIANT.value) == 1 else 4

    async def start(self, cfg):
        dut = self.dut
        start_in_reset(dut, dict(i_zone_valid=0, i_zone=0, i_host_push_valid=0, i_host_push_ctx=0,
                                 i_host_y=0, i_host_u=0, i_model_cfg=cfg, i_model_pending=0,
                                 i_scanning=0, i_zone_enable=0, i_mframe_ready=1,
                                 i_model_rd_valid=0, i_model_rd_addr=0, i_theta_rd_ctx=0),
                       start_high=True)
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(400):
            await RisingEdge(dut.i_clk)

    async def push(self, ctx, y, u):
        dut = self.dut
        dut.i_host_push_ctx.value = ctx
        dut.i_host_y.value = y & 0xFFFFFF
        dut.i_host_u.value = u & 0xFFFFFF
        await offer(dut, dut.i_host_push_valid, dut.o_host_taken,
                    f"host sample to context {ctx}")
        await RisingEdge(dut.i_clk)

    async def settle(self, cycles=3000):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)

    async def theta(self, ctx):
        dut = self.dut
        dut.i_theta_rd_ctx.value = ctx
        await RisingEdge(dut.i_clk)
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        word = int(dut.o_theta_rd.value)
        await RisingEdge(dut.i_clk)
        return [signed(word >> (32 * i), 32) / THETA_ONE for i in range(8)]

    async def read(self, ctx, offset):
        dut = self.dut
        await RisingEdge(dut.i_clk)
        dut.i_model_rd_valid.value = 1
        dut.i_model_rd_addr.value = (ctx << 9) | offset
        await RisingEdge(dut.i_clk)
        dut.i_model_rd_valid.value = 0
        for cycle in range(64):
            await ReadOnly()
            if dut.o_model_rd_valid.value:
                data = int(dut.o_model_rd_data.value)
                await RisingEdge(dut.i_clk)
                return data
            await RisingEdge(dut.i_clk)
        raise AssertionError(f"model window read of context {ctx} offset {offset:#x} not answered")


def reference_plant(samples, seed):
    """Fourth-order plant driven by four sinusoids, in sample LSB."""
    rng = np.random.default_rng(seed)
    t = np.arange(samples)
    u = sum(1500.0 * np.sin(2 * np.pi * f * t + p)
            for f, p in zip([0.013, 0.071, 0.19, 0.33], rng.uniform(0, 6.28, 4)))
    us = [int(round(v)) for v in u]
    ys = []
    for k in range(samples):
        row = regressor(ys, us, REFERENCE_TAPS, k)
        ys.append(int(round(float(np.dot(row, REFERENCE_THETA)))))
    return ys, us


@cocotb.test()
async def reference_plant_host_samples(dut):
    """Reference plant through the host sample port against lstsq of each block."""
    harness = Harness(dut)
    ctx = harness.zones - 1
    block = 10
    cfg = model_cfg(4, block, REFERENCE_TAPS, host_sample=1 << ctx)
    await harness.start(cfg)
    blocks = 20
    ys, us = reference_plant(block * blocks + 1, seed=3)
    theta_prev = [0.0] * 4
    worst = 0.0
    for b in range(blocks):
        rows, targets = [], []
        for t in range(b * block, (b + 1) * block):
            await harness.push(ctx, ys[t], us[t])
            rows.append(regressor(ys, us, REFERENCE_TAPS, t))
            targets.append(ys[t])
        await harness.settle(1500)
        theta = (await harness.theta(ctx))[:4]
        expected = block_lstsq(rows, targets, SAMPLE_ONE, theta_prev)
        error = np.linalg.norm(np.array(theta) - expected) / np.linalg.norm(expected)
        worst = max(worst, error)
        assert error < 1e-3, f"block {b}: theta {theta}, lstsq {list(expected)}, relative {error:.2e}"
        theta_prev = theta
    final = np.linalg.norm(np.array(theta_prev) - REFERENCE_THETA) / np.linalg.norm(REFERENCE_THETA)
    dut._log.info(f"worst block error {worst:.2e}, final theta {theta_prev}, error {final:.2e}")
    assert final < 0.01, f"theta {theta_prev} not within 1% of {REFERENCE_THETA} after {blocks} blocks"


OPERAND_FIELDS = [
    ("half", 1), ("ctx", 4), ("tap", 3), ("step", 3), ("use_pred", 1), ("src_step", 3), ("negate", 1),
    ("value", 25),
]
OPERAND_W = sum(width for _, width in OPERAND_FIELDS)
OPERAND_LANES = 2


class Context:
    """Float reference of one context: its samples since the last full reset and its block."""

    def __init__(self, order, theta0):
        self.order = order
        self.theta = list(theta0)
        self.ys, self.us = [], []
        self.rows, self.targets = [], []

    def take(self, taps, y, u):
        self.ys.append(y)
        self.us.append(u)
        t = len(self.ys) - 1
        self.rows.append(regressor(self.ys, self.us, taps, t))
        self.targets.append(y)

    def operands(self, taps):
        k = len(self.ys) - 1
        expected = {}
        for h in range(1, 9):
            for i, (lag, src_u, negate) in enumerate(taps):
                source = self.us if src_u else self.ys
                if lag >= h:
                    back = k - (lag - h)
                    value = source[back] if back >= 0 else 0
                    expected[(i, h - 1)] = (0, 0, -value if negate else value)
                elif not src_u:
                    expected[(i, h - 1)] = (1, h - lag - 1, 0)
                else:
                    expected[(i, h - 1)] = (0, 0, -self.us[k] if negate else self.us[k])
        return expected


async def frame_mode(dut, seed, order, forget=None):
    harness = Harness(dut)
    zones = harness.zones
    rng = np.random.default_rng(seed)
    block = 3 * order
    # distinct sources and short lags, so every direction is excited within the first block
    choices = [(lag, src_u) for lag in range(1, 5) for src_u in (0, 1) if (lag, src_u) != (1, 0)]
    picks = rng.choice(len(choices), size=order - 1, replace=False)
    taps = [(1, 0, 1)] + [(choices[p][0], choices[p][1], int(rng.integers(0, 2))) for p in picks]
    theta0 = [0.1 * (i + 1) for i in range(order)]
    cfg = model_cfg(order, block, taps, theta0=theta0)
    if forget is not None:
        cfg = pack(MODEL_CFG_FIELDS, {**unpack(MODEL_CFG_FIELDS, cfg), "forget_en": 1,
                                      "forget": int(forget * 65536)})
    dut._log.info(f"order {order}, taps {taps}, forget {forget}")
    await harness.start(cfg)
    dut.i_scanning.value = 1
    dut.i_zone_enable.value = (1 << zones) - 1
    contexts = [Context(order, theta0) for _ in range(zones)]
    operands = []
    mframes = []

    async def monitor():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            valid = int(dut.o_operand_valid.value)
            for lane in range(OPERAND_LANES):
                if (valid >> lane) & 1:
                    word = int(dut.o_operand.value) >> (lane * OPERAND_W)
                    operands.append(unpack(OPERAND_FIELDS, word & ((1 << OPERAND_W) - 1)))
            if dut.o_mframe_valid.value and dut.i_mframe_ready.value:
                mframes.append(unpack(MFRAME_FIELDS, int(dut.o_mframe.value)))

    cocotb.start_soon(monitor())
    level = [0.0] * zones
    frames = 60
    weight = forget if forget is not None else 1.0
    for frame in range(frames):
        u = int(rng.integers(-3000, 3000))
        dut.i_host_u.value = u & 0xFFFFFF
        ended = []
        restart_zone = 1 if frame == 17 else -1
        for z in range(zones):
            level[z] = 0.8 * level[z] + float(rng.normal(0, 2000))
            y = int(level[z])
            valid = bool(rng.random() < 0.9)
            item = dict(frame=frame, zone=z, last=int(z == zones - 1), valid_sample=int(valid),
                        restart=int(z == restart_zone), y=y, u=u)
            dut.i_zone.value = pack(ZONE_FIELDS, item)
            await offer(dut, dut.i_zone_valid, dut.o_zone_ready,
                        f"zone item {z} of frame {frame}")
            context = contexts[z]
            if z == restart_zone:
                contexts[z] = context = Context(order, theta0)
            if valid:
                context.take(taps, y, u)
                if len(context.rows) == block:
                    ended.append(z)
        for _ in range(TIMEOUT):
            await RisingEdge(dut.i_clk)
            if len(mframes) > frame:
                break
        else:
            raise AssertionError(f"no model frame for frame {frame}")
        got = mframes[frame]
        assert got["frame"] == frame and got["abort"] == 0, f"model frame {got}, expected {frame}"

        # prefetched operands of every context that took a sample
        by_ctx = {}
        for operand in operands:
            by_ctx.setdefault(operand["ctx"], {})[(operand["tap"], operand["step"])] = operand
        operands.clear()
        for z, context in enumerate(contexts):
            if not context.ys or z not in by_ctx:
                continue
            for key, (use_pred, src_step, value) in context.operands(taps).items():
                seen = by_ctx[z].get(key)
                assert seen is not None, f"frame {frame} context {z}: operand {key} missing"
                seen_value = signed(seen["value"], 25)
                assert (seen["use_pred"], seen["src_step"] if use_pred else 0, seen_value) == \
                    (use_pred, src_step, value), \
                    f"frame {frame} context {z} tap {key[0]} step {key[1] + 1}: {seen}, expected " \
                    f"use_pred {use_pred} src_step {src_step} value {value}"

        for z in ended:
            context = contexts[z]
            theta = (await harness.theta(z))[:order]
            n = len(context.rows)
            weights = np.array([weight ** (n - 1 - t) for t in range(n)])
            rows = np.array(context.rows, dtype=float) * weights[:, None]
            targets = np.array(context.targets, dtype=float) * weights
            prior = np.array(context.theta) * weight ** n
            scale = weight ** n
            a = np.vstack([scale * np.eye(order), rows])
            c = np.concatenate([prior, targets])
            expected = np.linalg.lstsq(a, c, rcond=None)[0]
            error = np.linalg.norm(np.array(theta) - expected) / np.linalg.norm(expected)
            assert error < 1e-3, \
                f"frame {frame} context {z}: theta {theta}, lstsq {list(expected)}, relative {error:.2e}"
            context.theta = theta
            context.rows, context.targets = [], []
    dut._log.info(f"{frames} frames, {sum(len(c.ys) for c in contexts)} samples taken")


@cocotb.test()
async def frame_samples(dut):
    """Zone samples of every context with missed samples and a restart, against lstsq per block."""
    await frame_mode(dut, seed=11, order=8)


@cocotb.test()
async def frame_samples_forgetting(dut):
    """Exponential forgetting against lstsq on the weighted block system."""
    await frame_mode(dut, seed=12, order=5, forget=0.97)


@cocotb.test()
async def block_end_latency(dut):
    """Cycles from the first zone item of a frame to its model frame, order 8, every zone."""
    harness = Harness(dut)
    zones = harness.zones
    block = 4
    taps = [(lag, src_u, 0) for lag in range(1, 5) for src_u in (0, 1)]
    await harness.start(model_cfg(8, block, taps))
    dut.i_scanning.value = 1
    dut.i_zone_enable.value = (1 << zones) - 1
    rng = np.random.default_rng(5)
    cycles = []
    for frame in range(2 * block):
        dut.i_host_u.value = int(rng.integers(-3000, 3000)) & 0xFFFFFF
        count = 0
        for z in range(zones):
            item = dict(frame=frame, zone=z, last=int(z == zones - 1), valid_sample=1,
                        y=int(rng.integers(-20000, 20000)))
            dut.i_zone.value = pack(ZONE_FIELDS, item)
            dut.i_zone_valid.value = 1
            count += await edges_until(dut, dut.o_zone_ready)
            await RisingEdge(dut.i_clk)
            count += 1
            dut.i_zone_valid.value = 0
        count += await edges_until(dut, dut.o_mframe_valid)
        await RisingEdge(dut.i_clk)
        cycles.append(count)
    dut._log.info(f"cycles per frame, {zones} contexts at order 8, block {block}: {cycles}")
    assert max(cycles) < 4096, f"a frame took {max(cycles)} cycles in the array"


def element_index(i, j):
    """Model window element of R_ij (j < 8) or of b_i (j = 8)."""
    start = 9 * i - i * (i - 1) // 2
    return start + (j - i)


async def read_rb(harness, ctx, order):
    r = np.zeros((order, order))
    b = np.zeros(order)
    for i in range(order):
        for j in list(range(i, order)) + [8]:
            e = element_index(i, j)
            lo = await harness.read(ctx, 8 * e)
            hi = await harness.read(ctx, 8 * e + 4)
            value = signed(((hi & 0xFF) << 32) | lo, 40)
            assert signed(hi, 32) == value >> 32, f"element {e} upper word {hi:#x} not sign-extended"
            if j == 8:
                b[i] = value
            else:
                r[i, j] = value
    return r, b


@cocotb.test()
async def model_window_and_norm(dut):
    """Reset contents and the norm invariant of one update, read through the model window."""
    harness = Harness(dut)
    ctx = 1
    order = 4
    sigma0 = 3 * SAMPLE_ONE // 2
    taps = REFERENCE_TAPS
    theta0 = [0.5, -0.25, 0.125, 2.0]
    await harness.start(model_cfg(order, 50, taps, sigma0=sigma0, theta0=theta0,
                                  host_sample=1 << ctx))
    r, b = await read_rb(harness, ctx, order)
    assert np.array_equal(r, sigma0 * np.eye(order)), f"R after reset {r}"
    expected_b = np.floor(sigma0 * np.array(theta0) + 0.5)
    assert np.max(np.abs(b - expected_b)) <= 1, f"b after reset {b}, expected {expected_b}"
    theta_words = [await harness.read(ctx, 0x180 + 4 * i) for i in range(8)]
    assert [signed(w, 32) / THETA_ONE for w in theta_words[:order]] == theta0, \
        f"theta window {theta_words}"
    status = await harness.read(ctx, 0x1A0)
    assert status & 0x7FF == 0 and status >> 16 & 1 == 1, f"status {status:#x} after reset"

    ys, us = reference_plant(12, seed=9)
    for t in range(10):
        await harness.push(ctx, ys[t], us[t])
    await harness.settle(300)
    status = await harness.read(ctx, 0x1A0)
    assert status & 0x7FF == 10 and status >> 16 & 1 == 0, f"status {status:#x} after 10 samples"
    for t in range(10, 12):
        r, b = await read_rb(harness, ctx, order)
        before = float(np.sum(r.astype(float) ** 2) + np.sum(b.astype(float) ** 2))
        row = np.array(regressor(ys, us, taps, t) + [ys[t]], dtype=float) * SAMPLE_ONE
        await harness.push(ctx, ys[t], us[t])
        await harness.settle(300)
        r, b = await read_rb(harness, ctx, order)
        after = float(np.sum(r.astype(float) ** 2) + np.sum(b.astype(float) ** 2))
        exact = before + float(np.sum(row ** 2))
        allowed = 2.0 ** -20 * exact + 2 * (order + 1) * (order + 2) * np.sqrt(exact)
        assert abs(after - exact) <= allowed, \
            f"sample {t}: squared norm {after:.6e}, expected {exact:.6e} within {allowed:.3e}"
        assert np.all(np.diag(r) >= 0), f"negative diagonal {np.diag(r)}"


@cocotb.test()
async def model_commit(dut):
    """A model commit: idle contexts take it at once, running ones at their block end."""
    harness = Harness(dut)
    zones = harness.zones
    taps = [(1, 0, 1), (2, 0, 1), (1, 1, 0), (3, 0, 0)]
    await harness.start(model_cfg(4, 6, taps))
    dut.i_scanning.value = 1
    running = 0b11
    dut.i_zone_enable.value = running
    new_theta0 = [0.25, -0.5, 0.75]
    new_cfg = model_cfg(3, 5, taps[:3], theta0=new_theta0)
    rng = np.random.default_rng(4)
    taken_at = None
    cycle = 0
    for frame in range(14):
        for z in range(zones):
            item = dict(frame=frame, zone=z, last=int(z == zones - 1),
                        valid_sample=int(bool(running >> z & 1)), y=int(rng.integers(-9000, 9000)))
            dut.i_zone.value = pack(ZONE_FIELDS, item)
            dut.i_zone_valid.value = 1
            while True:
                await ReadOnly()
                ready = dut.o_zone_ready.value
                if dut.o_model_taken.value and taken_at is None:
                    taken_at = frame
                await RisingEdge(dut.i_clk)
                cycle += 1
                if ready:
                    break
            dut.i_zone_valid.value = 0
        while True:
            await ReadOnly()
            valid = dut.o_mframe_valid.value
            if dut.o_model_taken.value and taken_at is None:
                taken_at = frame
            await RisingEdge(dut.i_clk)
            if valid:
                break
        if frame == 2:
            dut.i_model_cfg.value = new_cfg
            dut.i_model_pending.value = 1
            await harness.settle(20)
            for z in range(2, zones):
                theta = (await harness.theta(z))[:3]
                assert theta == new_theta0, f"idle context {z} theta {theta} after the commit"
            for z in range(2):
                theta = (await harness.theta(z))[:3]
                assert theta != new_theta0, f"running context {z} took the commit before its block end"
        if taken_at is not None and dut.i_model_pending.value:
            dut.i_model_pending.value = 0
    assert taken_at is not None, "model_taken never pulsed"
    assert taken_at == 5, f"model_taken in frame {taken_at}, the running contexts end their block in frame 5"
    await harness.settle(500)
    status = await harness.read(0, 0x1A0)
    assert status & 0x7FF == (14 - 6) % 5, \
        f"context 0 status {status:#x}, the new block length of 5 applies from frame 6"
