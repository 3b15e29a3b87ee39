import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env.fields import pack, unpack
from env.ports import start_in_reset

MAX_ORDER = 8
THETA_W = 32
CTX_W = 4
TAP_IDX_W = 3
MODEL_OFFSET_W = 9
THETA_OFFSET = 0x180

THETA_RET_FIELDS = [("ctx", CTX_W), ("kept", 1), ("theta", MAX_ORDER * THETA_W)]
DIV_RES_FIELDS = [("tag", 16), ("below", 1), ("quot", 32)]
SOLVE_TAG_FIELDS = [("ctx", CTX_W), ("index", TAP_IDX_W), ("last", 1)]


def theta_vector(words):
    vector = 0
    for i, value in enumerate(words):
        vector |= (value & ((1 << THETA_W) - 1)) << (THETA_W * i)
    return vector


def theta_words(vector):
    return [(vector >> (THETA_W * i)) & ((1 << THETA_W) - 1) for i in range(MAX_ORDER)]


class SolveBench:
    def __init__(self, dut):
        self.dut = dut
        self.returns = []
        self.pivots = []

    async def start(self):
        dut = self.dut
        start_in_reset(dut, dict(i_pair_valid=0, i_pair=0, i_theta_ready=1, i_theta_load_valid=0,
                                 i_theta_load=0, i_div_ready=1, i_div_res_valid=0, i_div_res=0,
                                 i_record=0, i_snap=0, i_snap_half=0, i_snap_slot=0, i_release=0, i_release_half=0,
                                 i_pred_rd_en=0, i_pred_rd_half=0, i_pred_rd_ctx=0,
                                 i_host_rd_valid=0, i_host_rd_addr=0))
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(2):
            await FallingEdge(dut.i_clk)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if dut.o_theta_valid.value and dut.i_theta_ready.value:
                fields = unpack(THETA_RET_FIELDS, int(dut.o_theta.value))
                self.returns.append((fields["ctx"], fields["kept"], theta_words(fields["theta"])))
            if dut.o_pivot_valid.value:
                self.pivots.append(int(dut.o_pivot_ctx.value))

    async def idle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    async def load(self, ctx, words):
        dut = self.dut
        dut.i_theta_load_valid.value = 1
        dut.i_theta_load.value = pack(THETA_RET_FIELDS,
                                      dict(ctx=ctx, kept=0, theta=theta_vector(words)))
        await FallingEdge(dut.i_clk)
        dut.i_theta_load_valid.value = 0
        await self.idle(10)

    async def quotient(self, ctx, index, last, quot, below):
        """A divider result, as for the solve pair of one parameter at a block end."""
        dut = self.dut
        tag = pack(SOLVE_TAG_FIELDS, dict(ctx=ctx, index=index, last=last))
        dut.i_div_res_valid.value = 1
        dut.i_div_res.value = pack(DIV_RES_FIELDS, dict(tag=tag, below=below, quot=quot))
        await FallingEdge(dut.i_clk)
        dut.i_div_res_valid.value = 0
        await self.idle(20)

    async def strobe(self, pulse, half_select, half):
        pulse.value = 1
        half_select.value = half
        await FallingEdge(self.dut.i_clk)
        pulse.value = 0
        await self.idle(2)

    async def snap(self, half):
        await self.strobe(self.dut.i_snap, self.dut.i_snap_half, half)

    async def release(self, half):
        await self.strobe(self.dut.i_release, self.dut.i_release_half, half)

    async def pred_read(self, half, ctx):
        dut = self.dut
        dut.i_pred_rd_en.value = 1
        dut.i_pred_rd_half.value = half
        dut.i_pred_rd_ctx.value = ctx
        await FallingEdge(dut.i_clk)
        dut.i_pred_rd_en.value = 0
        await FallingEdge(dut.i_clk)
        return theta_words(int(dut.o_pred_rd_data.value))

    async def host_read(self, ctx, word):
        dut = self.dut
        dut.i_host_rd_valid.value = 1
        dut.i_host_rd_addr.value = (ctx << MODEL_OFFSET_W) | (THETA_OFFSET + 4 * word)
        await FallingEdge(dut.i_clk)
        dut.i_host_rd_valid.value = 0
        for _ in range(10):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if dut.o_host_rd_valid.value:
                value = int(dut.o_host_rd_data.value)
                await FallingEdge(dut.i_clk)
                return value
        assert False, "host read gave no data"


@cocotb.test()
async def test_load_after_kept_theta(dut):
    """Both halves hold a snapshot of context 0 when a full reset follows a block end whose
    pivot was below the floor. The load must take the version the kept solve left behind and
    leave both snapshots as they were."""
    bench = SolveBench(dut)
    await bench.start()
    theta0 = [0x100] * MAX_ORDER
    frame_k = [0x111] + theta0[1:]
    after = [0x222] + theta0[1:]

    # frames k-1 and k handed over around one block end
    await bench.load(0, theta0)
    await bench.snap(0)
    await bench.quotient(0, 0, 1, 0x111, 0)
    await bench.snap(1)

    # block end, then one with its pivot below the floor
    await bench.quotient(0, 0, 1, 0x222, 0)
    await bench.quotient(0, 0, 1, 0x333, 1)
    assert bench.returns == [(0, 0, frame_k), (0, 0, after), (0, 1, after)], bench.returns
    assert bench.pivots == [0], bench.pivots

    # full reset with both halves live
    await bench.load(0, [0x999] * MAX_ORDER)
    assert await bench.host_read(0, 0) == 0x999

    got = await bench.pred_read(1, 0)
    assert got == frame_k, f"frame k reads theta {[hex(v) for v in got]}"
    got = await bench.pred_read(0, 0)
    assert got == theta0, f"frame k-1 reads theta {[hex(v) for v in got]}"

    await bench.release(0)
    await bench.release(1)
