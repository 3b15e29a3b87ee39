import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env.fields import pack, signed
from env.ports import start_in_reset

ZONES = 16
MAX_ORDER = 8
MAX_HORIZON = 8
THETA_W = 32
SAMPLE_W = 24
WATCHDOG_CYCLES = 5000

OPERAND_FIELDS = [("half", 1), ("ctx", 4), ("tap", 3), ("step", 3), ("use_pred", 1), ("src_step", 3),
                  ("negate", 1), ("value", 25)]
OPERAND_W = sum(width for _, width in OPERAND_FIELDS)
OPERAND_LANES = 2

SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1
SAMPLE_MIN = -(1 << (SAMPLE_W - 1))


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

    def operands(self, ctx, horizon, half=0):
        """Bank writes as the tap unit forms them: a value, or a pointer to an earlier step."""
        k = self.k
        writes = []
        for h in range(1, horizon + 1):
            for i, (lag, src_u, negate) in enumerate(self.taps):
                t = k + h - lag
                entry = dict(ctx=ctx, half=half, tap=i, step=h - 1, negate=negate)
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
        self.results = []
        self.run_cycles = None
        self.theta = {}
        self.theta_noise = None

    async def start(self):
        dut = self.dut
        start_in_reset(dut, dict(i_operand_valid=0, i_operand=0, i_operand_half=0,
                                 i_theta_rd_data=0, i_release=0, i_release_half=0, i_start=0,
                                 i_half=0))
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.serve_theta())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if dut.o_result_valid.value:
                self.results.append((int(dut.o_result_ctx.value), int(dut.o_result_step.value),
                                     signed(int(dut.o_result.value), SAMPLE_W)))

    async def serve_theta(self):
        """The theta store: a read returns the snapshot of its half and context in the next
        cycle, and the data holds until the next read. With theta_noise set, the solve and host
        reads of the store take every cycle without a prediction read, so the data changes after
        its cycle."""
        dut = self.dut
        while True:
            await ReadOnly()
            request = None
            if dut.o_theta_rd_en.value:
                request = (int(dut.o_theta_rd_half.value), int(dut.o_theta_rd_ctx.value))
            await RisingEdge(dut.i_clk)
            if request is not None:
                dut.i_theta_rd_data.value = theta_word(self.theta.get(request, [0] * MAX_ORDER))
            elif self.theta_noise is not None:
                noise = self.theta_noise.integers(-(1 << 31), 1 << 31, size=MAX_ORDER)
                dut.i_theta_rd_data.value = theta_word([int(v) for v in noise])

    async def write_operands(self, writes):
        """Each operand goes on the lane of its step's lowest bit, one write per lane and
        cycle, so the even and odd steps of a frame are written side by side, tap by tap as
        the tap unit fetches them."""
        dut = self.dut
        cycles = {}
        for entry in writes:
            key = (entry["ctx"], entry["step"] // OPERAND_LANES, entry["tap"])
            cycles.setdefault(key, {})[entry["step"] % OPERAND_LANES] = entry
        for key in sorted(cycles):
            dut.i_operand_half.value = next(iter(cycles[key].values()))["half"]
            valid = 0
            word = 0
            for lane, entry in cycles[key].items():
                valid |= 1 << lane
                word |= pack(OPERAND_FIELDS, entry) << (lane * OPERAND_W)
            dut.i_operand_valid.value = valid
            dut.i_operand.value = word
            await RisingEdge(dut.i_clk)
        dut.i_operand_valid.value = 0

    async def write_theta(self, contexts, half):
        """The theta snapshot of every context of the frame, as taken at its hand-over."""
        for ctx, context in sorted(contexts.items()):
            self.theta[(half, ctx)] = list(context.theta)
        await RisingEdge(self.dut.i_clk)

    async def release(self, half):
        self.dut.i_release.value = 1
        self.dut.i_release_half.value = half
        await RisingEdge(self.dut.i_clk)
        self.dut.i_release.value = 0

    async def predict(self, half, during=None):
        """Runs every step of every context from one half. `during` runs alongside, as the
        fetch of the next frame into the other half does."""
        dut = self.dut
        self.results = []
        dut.i_start.value = 1
        dut.i_half.value = half
        await RisingEdge(dut.i_clk)
        dut.i_start.value = 0
        if during is not None:
            await during
        for cycle in range(1, WATCHDOG_CYCLES):
            await ReadOnly()
            if dut.o_done.value:
                self.run_cycles = cycle
                break
            await RisingEdge(dut.i_clk)
        else:
            assert False, "prediction did not finish"
        await RisingEdge(dut.i_clk)
        return self.results


def theta_word(theta):
    word = 0
    for i, value in enumerate(theta):
        word |= (value & ((1 << THETA_W) - 1)) << (THETA_W * i)
    return word


def check(dut, contexts, horizon, results):
    """Every step of every context comes out once. Steps past the horizon and contexts with
    no operands in the half read only zero operands, so they predict 0."""
    expected = {(ctx, step): 0 for ctx in range(ZONES) for step in range(MAX_HORIZON)}
    for ctx, c in contexts.items():
        for h, value in enumerate(c.expected(horizon)):
            expected[(ctx, h)] = value
    seen = {(ctx, step): value for ctx, step, value in results}
    assert len(results) == len(expected), f"{len(results)} results, expected {len(expected)}"
    misses = [(key, expected[key], seen.get(key)) for key in sorted(expected)
              if seen.get(key) != expected[key]]
    for (ctx, step), want, got in misses[:8]:
        dut._log.error(f"context {ctx} step {step + 1}: expected {want}, seen {got}")
    assert not misses, f"{len(misses)} of {len(expected)} predictions differ"


async def run_frame(bench, contexts, horizon, half=0):
    writes = []
    for ctx, context in contexts.items():
        writes += context.operands(ctx, horizon, half)
    await bench.write_operands(writes)
    await bench.write_theta(contexts, half)
    results = await bench.predict(half)
    await bench.release(half)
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
    """Random orders, taps, horizons and subsets of contexts over several frames, in both halves
    in turn. Taps above a frame's order were written in an earlier frame of the half and must
    read as zero once the half has been emptied."""
    bench = StepBench(dut)
    await bench.start()
    rng = np.random.default_rng(13)
    for frame in range(12):
        horizon = int(rng.integers(1, MAX_HORIZON + 1))
        active = sorted(int(c) for c in rng.choice(ZONES, size=int(rng.integers(1, ZONES + 1)),
                                                   replace=False))
        await run_frame(bench, random_contexts(rng, active), horizon, frame % 2)


@cocotb.test()
async def test_theta_from_other_readers(dut):
    """Every context at order 8 and H = 8 while the other readers of the theta store take each
    cycle that the prediction leaves free. The theta words of taps 4 to 7 are used in the cycle
    after their data, so they must have been kept from the cycle of the read."""
    bench = StepBench(dut)
    await bench.start()
    rng = np.random.default_rng(16)
    bench.theta_noise = np.random.default_rng(17)
    taps = [(lag, int(lag % 3 == 0), lag % 2) for lag in range(1, MAX_ORDER + 1)]
    for half in (0, 1):
        contexts = {ctx: random_context(rng, taps, 40) for ctx in range(ZONES)}
        await run_frame(bench, contexts, MAX_HORIZON, half)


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


def random_context(rng, taps, length):
    ys = random_history(rng, length, 1 << 22)
    us = random_history(rng, length, 1 << 22)
    theta = [int(v) for v in rng.integers(-(1 << 26), 1 << 26, size=MAX_ORDER)]
    return Context(ys, us, taps, theta)


def random_contexts(rng, active, horizon_taps=MAX_ORDER):
    contexts = {}
    for ctx in active:
        order = int(rng.integers(1, horizon_taps + 1))
        taps = [(int(rng.integers(1, 33)), int(rng.integers(0, 2)), int(rng.integers(0, 2)))
                for _ in range(order)]
        length = int(rng.integers(1, 48))
        contexts[ctx] = random_context(rng, taps, length)
    return contexts


@cocotb.test()
async def test_fetch_overlaps_prediction(dut):
    """The operands and theta of frame k + 1 are written into the other half while frame k is
    predicted, and frame k keeps its own operands and theta. Prints the cycles of a run."""
    bench = StepBench(dut)
    await bench.start()
    rng = np.random.default_rng(14)
    frames = [random_contexts(rng, range(ZONES)) for _ in range(4)]
    half = 0
    writes = []
    for ctx, context in frames[0].items():
        writes += context.operands(ctx, MAX_HORIZON, half)
    await bench.write_operands(writes)
    await bench.write_theta(frames[0], half)
    for index, contexts in enumerate(frames):
        during = None
        if index + 1 < len(frames):
            following = frames[index + 1]
            writes = []
            for ctx, context in following.items():
                writes += context.operands(ctx, MAX_HORIZON, 1 - half)

            async def fill(writes=writes, following=following, other=1 - half):
                await bench.write_theta(following, other)
                await bench.write_operands(writes)

            during = cocotb.start_soon(fill())
        results = await bench.predict(half, during)
        await bench.release(half)
        check(dut, contexts, MAX_HORIZON, results)
        half = 1 - half
    dut._log.info(f"prediction of {ZONES} contexts, {MAX_HORIZON} steps, {MAX_ORDER} taps: "
                  f"{bench.run_cycles} cycles from start to done")
    assert bench.run_cycles is not None


async def second_fetch(dut, ctx, first_order, first_horizon, second_order, second_horizon):
    """Fetch one context twice into half 0, with every theta word at 1.0, and check that the
    prediction follows the second fetch alone."""
    bench = StepBench(dut)
    await bench.start()
    one = theta_fixed([1.0] * MAX_ORDER)
    first = Context([0] * first_order, [1000] * first_order,
                    [(lag, 1, 0) for lag in range(1, first_order + 1)], one)
    second = Context([0] * second_order, [10] * second_order,
                     [(lag, 1, 0) for lag in range(1, second_order + 1)], one)
    assert second.expected(second_horizon) == [10 * second_order] * second_horizon

    # fetches
    await bench.write_operands(first.operands(ctx, first_horizon))
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    await bench.write_operands(second.operands(ctx, second_horizon))
    await bench.write_theta({ctx: second}, 0)

    results = await bench.predict(0)
    await bench.release(0)
    check(dut, {ctx: second}, second_horizon, results)


@cocotb.test()
async def test_second_fetch_lower_order(dut):
    """A host sample context fetched twice into one half, at order 4 and then at order 2. Taps 2
    and 3 of the first fetch must read as zero."""
    await second_fetch(dut, 0, 4, 2, 2, 2)


@cocotb.test()
async def test_second_fetch_lower_word_and_horizon(dut):
    """A context fetched twice into one half, at order 8 and H = 8 and then at order 4 and
    H = 2. The second fetch writes no word of taps 4 to 7 and no step past 2, so the operands
    that the first fetch left there must read as zero."""
    await second_fetch(dut, 5, 8, MAX_HORIZON, 4, 2)


# prediction line of the marker latency budget at 16 contexts, H = 8 and eight taps
PREDICTION_BUDGET_CYCLES = 310


def chained_context(rng, horizon_taps):
    """y taps at lags 1 to 7 and one u tap, so every step past the first reads each earlier
    step of its context, the step just before it among them."""
    taps = [(lag, 0, lag % 2) for lag in range(1, horizon_taps)] + [(1, 1, 0)]
    ys = random_history(rng, 12, 1 << 21)
    us = random_history(rng, 12, 1 << 21)
    theta = [int(v) for v in rng.integers(-(1 << 23), 1 << 23, size=MAX_ORDER)]
    return Context(ys, us, taps, theta)


@cocotb.test()
async def test_chained_steps_any_context_count(dut):
    """Each step reads the prediction of the step before it as soon as the schedule allows, with
    1 to 16 contexts at H = 1 and H = 8. Contexts that share a slot of the earlier predictions
    in different groups (0, 4, 8 and 12) get different histories and theta, so a read of the
    slot's earlier owner changes the result."""
    bench = StepBench(dut)
    await bench.start()
    rng = np.random.default_rng(15)
    half = 0
    for count in (1, 2, 3, 4, 5, 8, 13, 16):
        for horizon in (1, MAX_HORIZON):
            active = sorted(int(c) for c in rng.choice(ZONES, size=count, replace=False))
            if count == 2:
                active = [0, 4]
            contexts = {ctx: chained_context(rng, MAX_ORDER) for ctx in active}
            await run_frame(bench, contexts, horizon, half)
            assert bench.run_cycles <= PREDICTION_BUDGET_CYCLES, \
                f"a run took {bench.run_cycles} cycles"
            half = 1 - half
    dut._log.info(f"{bench.run_cycles} cycles from start to done")


# fixed schedule: groups of four contexts, every step of a context, rounds of max(2 x 4, 5)
# cycles, and the done pulse 5 cycles after the last issue in the last cycle of the last round
ROUND_CYCLES = max(2 * 4, 5)
DONE_DELAY_CYCLES = 5
RUN_CYCLES = (ZONES // 4) * MAX_HORIZON * ROUND_CYCLES + DONE_DELAY_CYCLES


@cocotb.test()
async def test_run_length(dut):
    """Every run takes the fixed schedule's cycle count from start to done, whatever the number
    of contexts and the horizon, with results checked as usual."""
    bench = StepBench(dut)
    await bench.start()
    rng = np.random.default_rng(23)
    half = 0
    for count, horizon in ((1, 1), (5, 3), (ZONES, MAX_HORIZON)):
        active = sorted(int(c) for c in rng.choice(ZONES, size=count, replace=False))
        contexts = {ctx: chained_context(rng, MAX_ORDER) for ctx in active}
        await run_frame(bench, contexts, horizon, half)
        assert bench.run_cycles == RUN_CYCLES, \
            f"{count} contexts at H = {horizon} took {bench.run_cycles} cycles, not {RUN_CYCLES}"
        half = 1 - half
