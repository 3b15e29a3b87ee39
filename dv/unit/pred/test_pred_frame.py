import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env.packages import frame_path_packages
from env.ports import start_in_reset

PACKAGES = frame_path_packages()
FRAME = PACKAGES.layout("frame_sample_t")
PRED = PACKAGES.layout("pred_fields_t")
CONFIG = PACKAGES.layout("frame_cfg_t")
MFRAME = PACKAGES.layout("model_frame_t")
OPERAND = PACKAGES.layout("pred_operand_t")
THETA = PACKAGES.layout("theta_ret_t")

MAX_ORDER = 8
MAX_HORIZON = 8
LANES = 2
SAMPLE_W = 24
SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1
SAMPLE_MIN = -(1 << (SAMPLE_W - 1))
AMP_MAX = (1 << 15) - 1
AMP_MIN = -(1 << 15)
WEIGHT_FRAC = 14
WATCHDOG_CYCLES = 20000


def sat(value, low, high):
    return max(low, min(high, value))


def polarize(value, flip):
    """s(y) of the specification: the sample, or its negation saturated to 24 bits."""
    return sat(-value, SAMPLE_MIN, SAMPLE_MAX) if flip else value


def signed16(value):
    return value - (1 << 16) if value >> 15 else value


class Frame:
    """One frame of the prediction: operands of every step and tap of every context, theta
    from the loads, and the frame sample with its polarity vector."""

    def __init__(self, rng, zones, number, theta):
        self.number = number
        self.zones = zones
        self.values = [[[rng.randrange(SAMPLE_MIN, SAMPLE_MAX + 1) for _ in range(MAX_ORDER)]
                        for _ in range(MAX_HORIZON)] for _ in range(zones)]
        self.fresh = rng.getrandbits(zones) | rng.getrandbits(zones)
        self.polarity = rng.getrandbits(16)
        self.combined = rng.randrange(SAMPLE_MIN, SAMPLE_MAX + 1)
        self.theta = theta

    def yhat(self, ctx, step):
        acc = sum(t * v for t, v in zip(self.theta[ctx], self.values[ctx][step]))
        return sat((acc + (1 << 23)) >> 24, SAMPLE_MIN, SAMPLE_MAX)

    def combination(self, step, cfg, polarity):
        """Chat of the specification at one step, with the given polarity vector."""
        total = 0
        for z in range(self.zones):
            if (cfg["zone_enable"] >> z) & 1 and (self.fresh >> z) & 1:
                s = polarize(self.yhat(z, step), (polarity >> z) & 1)
                total += signed16(cfg["weight"][z]) * s
        return sat(total >> WEIGHT_FRAC, SAMPLE_MIN, SAMPLE_MAX)


class PredBench:

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.zones = 16 if int(dut.VARIANT.value) == 1 else 4
        self.epoch = 0
        self.cycle = 0
        self.frames_done = 0

    async def start(self):
        dut = self.dut
        for name, layout in (("i_frame", FRAME), ("o_pred", PRED), ("i_frame_cfg", CONFIG),
                             ("i_mframe", MFRAME), ("i_theta_load", THETA)):
            width = len(getattr(dut, name))
            assert width == layout.width, f"{name} is {width} bits, package gives {layout.width}"
        start_in_reset(dut, dict(
            i_frame_valid=0, i_frame=0, i_frame_ready=1, i_mframe_valid=0, i_mframe=0,
            i_operand_valid=0, i_operand=0, i_pair_valid=0, i_pair=0, i_theta_ready=1,
            i_theta_load_valid=0, i_theta_load=0, i_div_ready=1, i_div_res_valid=0, i_div_res=0,
            i_frame_cfg=0, i_host_rd_valid=0, i_host_rd_addr=0, i_record=0))
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)

    def configure(self, **fields):
        """A frame group that the next frame takes with a new epoch."""
        cfg = dict(zone_enable=self.rng.getrandbits(self.zones) | 1,
                   weight=[self.rng.randrange(1 << 16) for _ in range(16)],
                   delay_comp=self.rng.randrange(MAX_HORIZON), pred_en=1,
                   polarity=self.rng.getrandbits(16))
        cfg.update(fields)
        self.cfg = cfg
        self.epoch ^= 1
        self.dut.i_frame_cfg.value = CONFIG.pack(cfg)

    async def load_theta(self):
        """A full reset of every context with a random theta, as the array loads it."""
        dut = self.dut
        theta = []
        for ctx in range(self.zones):
            values = [self.rng.randrange(-(1 << 25), 1 << 25) for _ in range(MAX_ORDER)]
            theta.append(values)
            dut.i_theta_load_valid.value = 1
            dut.i_theta_load.value = THETA.pack(dict(ctx=ctx, kept=0, theta=values))
            await RisingEdge(dut.i_clk)
        dut.i_theta_load_valid.value = 0
        await RisingEdge(dut.i_clk)
        return theta

    async def write_operands(self, frame):
        """The even and odd steps of a context side by side, tap by tap, as the tap unit
        fetches them, into the half of the frame's model frame."""
        dut = self.dut
        for ctx in range(self.zones):
            for pair in range(MAX_HORIZON // LANES):
                for tap in range(MAX_ORDER):
                    word = 0
                    for lane in range(LANES):
                        step = pair * LANES + lane
                        word |= OPERAND.pack(dict(
                            half=frame.number % 2, ctx=ctx, tap=tap, step=step,
                            value=frame.values[ctx][step][tap])) << (lane * OPERAND.width)
                    dut.i_operand_valid.value = (1 << LANES) - 1
                    dut.i_operand.value = word
                    await RisingEdge(dut.i_clk)
        dut.i_operand_valid.value = 0

    async def handshake(self, valid, ready, what):
        dut = self.dut
        getattr(dut, valid).value = 1
        for _ in range(WATCHDOG_CYCLES):
            await ReadOnly()
            taken = int(getattr(dut, ready).value)
            await RisingEdge(dut.i_clk)
            if taken:
                getattr(dut, valid).value = 0
                return
        raise AssertionError(f"{what} not taken")

    async def run_frame(self, frame):
        """Operands, model frame and frame sample of one frame, then its prediction."""
        dut = self.dut
        await self.write_operands(frame)
        dut.i_mframe.value = MFRAME.pack(dict(half=frame.number % 2, frame=frame.number,
                                              abort=0, fresh=frame.fresh))
        await self.handshake("i_mframe_valid", "o_mframe_ready", f"model frame {frame.number}")
        dut.i_frame.value = FRAME.pack(dict(frame=frame.number, epoch=self.epoch,
                                            polarity=frame.polarity, combined=frame.combined))
        await self.handshake("i_frame_valid", "o_frame_ready", f"frame {frame.number}")
        for _ in range(WATCHDOG_CYCLES):
            await ReadOnly()
            if int(dut.o_frame_valid.value):
                seen = PRED.unpack(int(dut.o_pred.value))
                sample = FRAME.unpack(int(dut.o_frame.value))
                await RisingEdge(dut.i_clk)
                return seen, sample
            await RisingEdge(dut.i_clk)
        raise AssertionError(f"no prediction of frame {frame.number}")


@cocotb.test()
async def test_frame_polarity_vector(dut):
    """Every frame carries its own random polarity vector, unrelated to POLARITY of the frame
    group, and the predicted combination of frame k, Chat and Ahat, and the one-step Chat1
    behind the residual of frame k + 1 use the vector of frame k."""
    bench = PredBench(dut, 71)
    await bench.start()
    theta = await bench.load_theta()
    rng = bench.rng
    differ = 0
    previous = None
    for number in range(24):
        if number % 6 == 0:
            bench.configure()
        frame = Frame(rng, bench.zones, number, theta)
        if number == 20:
            frame.polarity = bench.cfg["polarity"] ^ 0xFFFF
        seen, sample = await bench.run_frame(frame)
        cfg = bench.cfg
        last = cfg["delay_comp"]
        chat = frame.combination(last, cfg, frame.polarity)
        ahat = sat(chat >> 4, AMP_MIN, AMP_MAX)
        resid = 0 if previous is None else frame.combined - previous
        expected = dict(pred_combined=chat, pred_amplitude=ahat, residual=resid)
        got = {name: seen[name] for name in expected}
        assert got == expected, f"frame {number}: seen {got}, expected {expected}"
        assert sample["polarity"] == frame.polarity, f"frame {number}: vector changed on the way"
        # the same frame with the group's POLARITY would have given another Chat
        differ += frame.combination(last, cfg, cfg["polarity"]) != chat
        previous = frame.combination(0, cfg, frame.polarity)
    dut._log.info(f"{bench.zones} zones, 24 frames, {differ} with a Chat that POLARITY of the "
                  f"frame group would have changed")
    assert differ >= 12, f"only {differ} frames tell the two vectors apart"
