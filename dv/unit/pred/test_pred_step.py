import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ZONES = 16
MAX_ORDER = 8
MAX_HORIZON = 8
THETA_W = 32
SAMPLE_W = 24
STEP_SPACING = 8
WATCHDOG_CYCLES = 5000

OPERAND_FIELDS = [("ctx", 4), ("tap", 3), ("step", 3), ("use_pred", 1), ("src_step", 3),
                  ("negate", 1), ("value", 25)]
OPERAND_W = sum(width for _, width in OPERAND_FIELDS)
OPERAND_LANES = 2

SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1
SAMPLE_MIN = -(1 << (SAMPLE_W - 1))


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


class Context:
    """One context: its sample history up to frame k, taps (lag, src_u, negate), theta."""

    def __init__(self, ys, us, taps, theta):
        self.ys = list(ys)
        self.us = list(us)
        self.taps = list(taps)
        self.theta = list(theta) + [0] * (MAX_ORDER - len(theta))

    @property
    def k(self):
        return len(self.ys) - 1

    def sample(self, source, t):
        """Sample t of the history, 0 before the first sample after the reset."""
        return source[t] if t >= 0 else 0

    def expected(self, horizon):
        """Predictions yhat(k+1) .. yhat(k+H) from the prediction rule, in NumPy int64."""
        k = self.k
        yhat = {}
        for h in range(1, horizon + 1):
            phi = np.zeros(MAX_ORDER, dtype=np.int64)
            for i, (lag, src_u, negate) in enumerate(self.taps):
                t = k + h - lag
                if lag == 0:
                    continue
                if src_u:
                    value = self.sample(self.us, min(t, k))
                else:
                    value = yhat[t] if t > k else self.sample(self.ys, t)
                phi[i] = -value if negate else value
            theta = np.array(self.theta[:MAX_ORDER], dtype=np.int64)
            theta[len(self.taps):] = 0
            acc = int(np.sum(theta * phi))
            yhat[k + h] = int(np.clip((acc + (1 << 23)) >> 24, SAMPLE_MIN, SAMPLE_MAX))
        return [yhat[k + h] for h in range(1, horizon + 1)]

    def operands(self, ctx, horizon):
        """Bank writes as the tap unit forms them: a value, or a pointer to an earlier step."""
        k = self.k
        writes = []
        for h in range(1, horizon + 1):
            for i, (lag, src_u, negate) in enumerate(self.taps):
                t = k + h - lag
                entry = dict(ctx=ctx, tap=i, step=h - 1, negate=negate)
                if lag == 0 and src_u:
                    entry.update(value=0)
                elif not src_u and t > k:
                    entry.update(use_pred=1, src_step=t - k - 1)
                else:
                    value = self.sample(self.us if src_u else self.ys, min(t, k))
                    entry.update(value=-value if negate else value)
                writes.append(entry)
        return writes


class StepBench:
    def __init__(self, dut):
        self.dut = dut
        self.theta_by_ctx = {}
        self.results = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=False))
        dut.i_rst_n.value = 0
        dut.i_operand_valid.value = 0
        dut.i_operand.value = 0
        dut.i_clear.value = 0
        dut.i_issue_valid.value = 0
        dut.i_issue_ctx.value = 0
        dut.i_issue_step.value = 0
        dut.i_theta.value = 0
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if dut.o_result_valid.value:
                self.results.append((int(dut.o_result_ctx.value), int(dut.o_result_step.value),
                                     signed(int(dut.o_result.value), SAMPLE_W)))

    async def write_operands(self, writes):
        """Each operand goes on the lane of its step's lowest bit, one write per lane and
        cycle, so the even and odd steps of a frame are written side by side."""
        dut = self.dut
        lanes = [[e for e in writes if e["step"] % OPERAND_LANES == lane]
                 for lane in range(OPERAND_LANES)]
        for cycle in range(max(len(queue) for queue in lanes)):
            valid = 0
            word = 0
            for lane, queue in enumerate(lanes):
                if cycle < len(queue):
                    valid |= 1 << lane
                    word |= pack(OPERAND_FIELDS, queue[cycle]) << (lane * OPERAND_W)
            dut.i_operand_valid.value = valid
            dut.i_operand.value = word
            await RisingEdge(dut.i_clk)
        dut.i_operand_valid.value = 0

    async def clear(self):
        self.dut.i_clear.value = 1
        await RisingEdge(self.dut.i_clk)
        self.dut.i_clear.value = 0

    async def predict(self, contexts, horizon):
        """Issues every step of every context, one per cycle, a round per step. theta follows the
        issue by one cycle, as from the theta store."""
        dut = self.dut
        self.results = []
        schedule = []
        for h in range(horizon):
            row = [(ctx, h) for ctx in sorted(contexts)]
            row += [None] * max(0, STEP_SPACING - len(row))
            schedule += row
        previous = None
        for slot in schedule + [None]:
            if slot is None:
                dut.i_issue_valid.value = 0
            else:
                dut.i_issue_valid.value = 1
                dut.i_issue_ctx.value = slot[0]
                dut.i_issue_step.value = slot[1]
            if previous is not None:
                dut.i_theta.value = theta_word(contexts[previous[0]].theta)
            previous = slot
            await RisingEdge(dut.i_clk)
        dut.i_issue_valid.value = 0
        expected_count = len(contexts) * horizon
        for _ in range(WATCHDOG_CYCLES):
            if len(self.results) >= expected_count:
                break
            await RisingEdge(dut.i_clk)
        await RisingEdge(dut.i_clk)
        return self.results


def theta_word(theta):
    word = 0
    for i, value in enumerate(theta):
        word |= (value & ((1 << THETA_W) - 1)) << (THETA_W * i)
    return word


def check(dut, contexts, horizon, results):
    expected = {(ctx, h): value for ctx, c in contexts.items()
                for h, value in enumerate(c.expected(horizon))}
    seen = {(ctx, step): value for ctx, step, value in results}
    assert len(results) == len(expected), f"{len(results)} results, expected {len(expected)}"
    misses = [(key, expected[key], seen.get(key)) for key in sorted(expected)
              if seen.get(key) != expected[key]]
    for (ctx, step), want, got in misses[:8]:
        dut._log.error(f"context {ctx} step {step + 1}: expected {want}, seen {got}")
    assert not misses, f"{len(misses)} of {len(expected)} predictions differ"


async def run_frame(bench, contexts, horizon):
    writes = []
    for ctx, context in contexts.items():
        writes += context.operands(ctx, horizon)
    await bench.write_operands(writes)
    results = await bench.predict(contexts, horizon)
    await bench.clear()
    check(bench.dut, contexts, horizon, results)


def random_history(rng, length, scale):
    return [int(v) for v in rng.integers(-scale, scale + 1, size=length)]


def theta_fixed(values):
    return [int(round(v * (1 << 24))) for v in values]


@cocotb.test()
async def test_u_taps_past_newest(dut):
    """Taps y lag 1, y lag 2, u lag 1 with H = 3: steps 2 and 3 hold the newest u, and y
    taps past the newest sample use earlier steps."""
    bench = StepBench(dut)
    await bench.start()
    rng = np.random.default_rng(11)
    taps = [(1, 0, 1), (2, 0, 0), (1, 1, 0)]
    contexts = {}
    for ctx in range(ZONES):
        ys = random_history(rng, 40, 200_000)
        us = random_history(rng, 40, 300_000)
        contexts[ctx] = Context(ys, us, taps, theta_fixed([-1.5, 0.75, 1.3]))
    await run_frame(bench, contexts, 3)

    # every step beyond the u lag repeats u(k), so a u-only model predicts a constant
    only_u = {0: Context([5, 6, 7], [100, -4_000, 1_234_567], [(1, 1, 0)], theta_fixed([0.5]))}
    assert only_u[0].expected(3) == [617_284] * 3
    await run_frame(bench, only_u, 3)


@cocotb.test()
async def test_eight_long_taps_horizon_eight(dut):
    """Eight taps at lags up to 32 with H = 8, every context, all operands of a step read in the
    cycle of its issue and one step issued per cycle."""
    bench = StepBench(dut)
    await bench.start()
    rng = np.random.default_rng(12)
    taps = [(1, 0, 0), (3, 0, 1), (5, 1, 0), (8, 0, 0), (13, 1, 1), (21, 0, 0), (27, 0, 1),
            (32, 1, 0)]
    contexts = {}
    for ctx in range(ZONES):
        ys = random_history(rng, 64, SAMPLE_MAX)
        us = random_history(rng, 64, SAMPLE_MAX)
        theta = [int(v) for v in rng.integers(-(1 << 25), 1 << 25, size=MAX_ORDER)]
        contexts[ctx] = Context(ys, us, taps, theta)
    await run_frame(bench, contexts, 8)


@cocotb.test()
async def test_saturation_and_short_history(dut):
    """Saturation at both limits, most negative samples negated, history shorter than the lags,
    and two contexts at the minimum round spacing."""
    bench = StepBench(dut)
    await bench.start()
    big = (1 << 31) - 1
    taps = [(1, 0, 0), (2, 0, 1), (4, 1, 1), (6, 0, 0)]
    contexts = {
        3: Context([SAMPLE_MAX, SAMPLE_MIN, SAMPLE_MAX], [SAMPLE_MIN, 0, SAMPLE_MIN], taps,
                   [big, big, -big - 1, big]),
        9: Context([SAMPLE_MIN, SAMPLE_MIN], [SAMPLE_MAX, SAMPLE_MAX], taps,
                   [-big - 1, big, big, -big - 1]),
    }
    await run_frame(bench, contexts, 8)
    assert any(abs(v) == SAMPLE_MAX or v == SAMPLE_MIN
               for c in contexts.values() for v in c.expected(8))


@cocotb.test()
async def test_random_frames(dut):
    """Random orders, taps, horizons and subsets of contexts over several frames. Taps above a
    frame's order were written in an earlier frame and must read as zero after the clear."""
    bench = StepBench(dut)
    await bench.start()
    rng = np.random.default_rng(13)
    for _ in range(12):
        horizon = int(rng.integers(1, MAX_HORIZON + 1))
        active = sorted(int(c) for c in rng.choice(ZONES, size=int(rng.integers(1, ZONES + 1)),
                                                   replace=False))
        contexts = {}
        for ctx in active:
            order = int(rng.integers(1, MAX_ORDER + 1))
            taps = [(int(rng.integers(1, 33)), int(rng.integers(0, 2)), int(rng.integers(0, 2)))
                    for _ in range(order)]
            length = int(rng.integers(1, 48))
            ys = random_history(rng, length, 1 << 22)
            us = random_history(rng, length, 1 << 22)
            theta = [int(v) for v in rng.integers(-(1 << 26), 1 << 26, size=MAX_ORDER)]
            contexts[ctx] = Context(ys, us, taps, theta)
        await run_frame(bench, contexts, horizon)


@cocotb.test()
async def test_lag_zero(dut):
    """A y tap of lag 0 points at its own step, and every tap of lag 0 gives 0."""
    bench = StepBench(dut)
    await bench.start()
    taps = [(0, 0, 0), (1, 0, 0), (0, 1, 1), (2, 1, 0)]
    contexts = {5: Context([1000, -2000, 3000], [400, 500, 600], taps,
                           theta_fixed([3.0, 0.5, -2.0, 0.25]))}
    operands = contexts[5].operands(5, 4)
    assert any(e.get("use_pred") and e["src_step"] == e["step"] for e in operands)
    await run_frame(bench, contexts, 4)
