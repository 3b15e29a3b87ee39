import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

MODEL_CFG_FIELDS = [
    ("order", 4), ("block_len", 11), ("forget_en", 1), ("forget", 16), ("sigma0", 16),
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


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    shift = sum(w for _, w in fields)
    for name, width in fields:
        shift -= width
        values[name] = (word >> shift) & ((1 << width) - 1)
    return values


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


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


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.zones = 16 if int(dut.VARIANT.value) == 1 else 4

    async def start(self, cfg):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_zone_valid.value = 0
        dut.i_zone.value = 0
        dut.i_host_push_valid.value = 0
        dut.i_host_push_ctx.value = 0
        dut.i_host_y.value = 0
        dut.i_host_u.value = 0
        dut.i_model_cfg.value = cfg
        dut.i_model_pending.value = 0
        dut.i_scanning.value = 0
        dut.i_zone_enable.value = 0
        dut.i_mframe_ready.value = 1
        dut.i_model_rd_valid.value = 0
        dut.i_model_rd_addr.value = 0
        dut.i_theta_rd_ctx.value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(400):
            await RisingEdge(dut.i_clk)

    async def push(self, ctx, y, u):
        dut = self.dut
        dut.i_host_push_valid.value = 1
        dut.i_host_push_ctx.value = ctx
        dut.i_host_y.value = y & 0xFFFFFF
        dut.i_host_u.value = u & 0xFFFFFF
        for _ in range(TIMEOUT):
            await ReadOnly()
            if dut.o_host_taken.value:
                break
            await RisingEdge(dut.i_clk)
        else:
            raise AssertionError(f"host sample to context {ctx} not taken")
        await RisingEdge(dut.i_clk)
        dut.i_host_push_valid.value = 0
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

