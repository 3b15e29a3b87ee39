import os

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiResp

from env.packages import frame_path_packages

from regmap.test_regmap import (CLOCK_NS, HEADER, PREFIX, RegisterMap, axil_master,
                                clock_and_reset, load_header, respond)

ZONES = {0: 4, 1: 16}

# inputs held at rest unless a test drives them
QUIET_INPUTS = ("i_frame_taken", "i_model_taken", "i_host_push_taken", "i_model_rd_done",
                "i_model_rd_data", "i_pivot_valid", "i_pivot_ctx", "i_trace_head",
                "i_trace_ovf", "i_trace_drop", "i_trace_error", "i_ingress_stats",
                "i_last_time", "i_open_frame", "i_scanning", "i_low_zone", "i_frame_reject",
                "i_marker_sent", "i_gate_stats", "i_inline_gate", "i_awprot", "i_arprot",
                "i_pol_effective", "i_pol_event_valid", "i_pol_event_zone", "i_pol_event_flip")


class PulseCounter:
    """Counts the clock edges at which a one-bit output is high and keeps what came with it."""

    def __init__(self, dut, name, *payload):
        self.signal = getattr(dut, name)
        self.payload = [getattr(dut, p) for p in payload]
        self.seen = []
        cocotb.start_soon(self._run(dut.i_clk))

    async def _run(self, clock):
        while True:
            await RisingEdge(clock)
            if self.signal.value == 1:
                self.seen.append(tuple(int(p.value) for p in self.payload))


class Bench:

    def __init__(self, dut):
        self.dut = dut
        self.variant = int(os.environ["FW_DDG_VARIANT"])
        self.zones = ZONES[self.variant]
        self.regmap = RegisterMap(load_header(HEADER))
        self.axil = axil_master(dut, "")

    def address(self, name, *index):
        if index:
            return self.regmap.arrays[name](*index)
        return self.regmap.offsets[name]

    def field(self, name, value):
        shift, mask = self.regmap.fields[name]
        return (value << shift) & mask

    async def reset(self):
        await clock_and_reset(self.dut, dict.fromkeys(QUIET_INPUTS, 0))

    async def write(self, address, value, resp=AxiResp.OKAY):
        response = await respond(self.axil.write(address, value.to_bytes(4, "little")),
                                       f"write 0x{address:04x}")
        assert response.resp == resp, f"write 0x{address:04x}: {response.resp}, expected {resp}"

    async def read(self, address, resp=AxiResp.OKAY):
        response = await respond(self.axil.read(address, 4), f"read 0x{address:04x}")
        assert response.resp == resp, f"read 0x{address:04x}: {response.resp}, expected {resp}"
        return int.from_bytes(response.data, "little")

    async def pulse(self, **values):
        """Drive inputs for one clock cycle, then return them to rest."""
        await FallingEdge(self.dut.i_clk)
        for name, value in values.items():
            getattr(self.dut, name).value = value
        await FallingEdge(self.dut.i_clk)
        for name in values:
            getattr(self.dut, name).value = 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_pivot_reports(dut):
    """Pivot pulses count CNT_PIVOT, set PIVOT_FLAGS per context and IRQ_STATUS.PIVOT."""
    bench = Bench(dut)
    await bench.reset()
    contexts = [1, bench.zones - 1, 1]
    for context in contexts:
        await bench.pulse(i_pivot_valid=1, i_pivot_ctx=context)
    await ClockCycles(dut.i_clk, 4)

    assert await bench.read(bench.address("CNT_PIVOT")) == len(contexts)
    flags = await bench.read(bench.address("PIVOT_FLAGS"))
    expected = sum(1 << c for c in set(contexts))
    assert flags == expected, f"PIVOT_FLAGS 0x{flags:x}, expected 0x{expected:x}"
    status = await bench.read(bench.address("IRQ_STATUS"))
    assert status & bench.regmap.fields["IRQ_PIVOT"][1], f"IRQ_STATUS 0x{status:x}"

    await bench.write(bench.address("PIVOT_FLAGS"), 1 << 1)
    flags = await bench.read(bench.address("PIVOT_FLAGS"))
    assert flags == expected & ~(1 << 1), f"PIVOT_FLAGS 0x{flags:x} after clearing bit 1"
    await bench.write(bench.address("CNT_PIVOT"), 0)
    assert await bench.read(bench.address("CNT_PIVOT")) == 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_trace_registers(dut):
    """Trace counters and interrupt bits, head read-back, base, slots, tail, restart pulses
    and the lock while the writer is enabled."""
    bench = Bench(dut)
    restarts = PulseCounter(dut, "o_trace_restart")
    await bench.reset()

    # counters and interrupts
    for _ in range(2):
        await bench.pulse(i_trace_ovf=1)
    for dropped in (3, 5, 7):
        await bench.pulse(i_trace_drop=dropped)
    await ClockCycles(dut.i_clk, 4)
    assert await bench.read(bench.address("CNT_TRACE_OVF")) == 2
    assert await bench.read(bench.address("CNT_TRACE_DROP")) == 15
    status = await bench.read(bench.address("IRQ_STATUS"))
    assert status & bench.regmap.fields["IRQ_TRACE_OVERFLOW"][1], f"IRQ_STATUS 0x{status:x}"
    assert not status & bench.regmap.fields["IRQ_TRACE_ERROR"][1], f"IRQ_STATUS 0x{status:x}"
    await bench.pulse(i_trace_error=1)
    await ClockCycles(dut.i_clk, 4)
    status = await bench.read(bench.address("IRQ_STATUS"))
    assert status & bench.regmap.fields["IRQ_TRACE_ERROR"][1], f"IRQ_STATUS 0x{status:x}"

    # head from the writer
    dut.i_trace_head.value = 0x1234
    assert await bench.read(bench.address("TRACE_HEAD")) == 0x1234

    # base with bits [11:0] cleared at the port, slots, tail and restart
    await bench.write(bench.address("TRACE_BASE_LO"), 0x8765_4321)
    await bench.write(bench.address("TRACE_BASE_HI"), 0x0000_00A5)
    await bench.write(bench.address("TRACE_SLOTS"), 200)
    await bench.write(bench.address("TRACE_TAIL"), 17)
    await ClockCycles(dut.i_clk, 2)
    assert int(dut.o_trace_base.value) == 0x0000_00A5_8765_4000
    assert int(dut.o_trace_slots.value) == 200
    assert int(dut.o_trace_tail.value) == 17
    assert len(restarts.seen) == 1, f"{len(restarts.seen)} restarts after one TRACE_SLOTS write"
    assert await bench.read(bench.address("TRACE_BASE_LO")) == 0x8765_4321

    # locked while enabled, except the tail
    await bench.write(bench.address("CTRL"), bench.field("CTRL_TRACE_ENABLE", 1))
    await ClockCycles(dut.i_clk, 1)
    assert dut.o_trace_enable.value == 1
    for name in ("TRACE_BASE_LO", "TRACE_BASE_HI", "TRACE_SLOTS"):
        await bench.write(bench.address(name), 0x40, resp=AxiResp.SLVERR)
    await bench.write(bench.address("TRACE_TAIL"), 18)
    await ClockCycles(dut.i_clk, 2)
    assert int(dut.o_trace_base.value) == 0x0000_00A5_8765_4000
    assert int(dut.o_trace_slots.value) == 200
    assert int(dut.o_trace_tail.value) == 18
    assert len(restarts.seen) == 1, "a refused TRACE_SLOTS write restarted the ring"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_host_push(dut):
    """A push hands the pair and context to the port and holds it until taken; a second
    push is refused; a push to a context at or above ZONES is accepted and dropped."""
    bench = Bench(dut)
    await bench.reset()
    push = bench.address("HOST_PUSH")
    await bench.write(bench.address("HOST_Y"), 0x0012_3456)
    await bench.write(bench.address("HOST_U"), 0x00AB_CDEF)
    await ClockCycles(dut.i_clk, 1)
    assert int(dut.o_host_u.value) == 0xAB_CDEF, "HOST_U is not the external input level"
    assert dut.o_host_push_valid.value == 0

    context = bench.zones - 2
    await bench.write(push, bench.field("HOST_PUSH_PUSH", 1) | context)
    await ClockCycles(dut.i_clk, 1)
    assert dut.o_host_push_valid.value == 1
    assert int(dut.o_host_push_ctx.value) == context
    assert int(dut.o_host_y.value) == 0x12_3456 and int(dut.o_host_u.value) == 0xAB_CDEF
    assert await bench.read(push) == bench.field("HOST_PUSH_PUSH", 1) | context

    # refused while pending, and a rewrite of the sample registers leaves the push alone
    await bench.write(push, bench.field("HOST_PUSH_PUSH", 1), resp=AxiResp.SLVERR)
    await bench.write(bench.address("HOST_Y"), 0x0011_1111)
    await bench.write(bench.address("HOST_U"), 0x0022_2222)
    await ClockCycles(dut.i_clk, 1)
    assert int(dut.o_host_push_ctx.value) == context
    assert int(dut.o_host_y.value) == 0x12_3456 and int(dut.o_host_u.value) == 0xAB_CDEF
    assert await bench.read(bench.address("HOST_Y")) == 0x11_1111

    await bench.pulse(i_host_push_taken=1)
    assert dut.o_host_push_valid.value == 0
    assert int(dut.o_host_u.value) == 0x22_2222
    assert await bench.read(push) == context

    # a context at or above ZONES (clinical only) is accepted and never raised
    if bench.zones < 16:
        pushes = PulseCounter(dut, "o_host_push_valid")
        await bench.write(push, bench.field("HOST_PUSH_PUSH", 1) | bench.zones)
        await ClockCycles(dut.i_clk, 4)
        assert not pushes.seen, f"push to context {bench.zones} raised the port"
        assert await bench.read(push) == bench.zones


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_model_window(dut):
    """Window reads wait for the model's answer and return its data; writes are refused."""
    bench = Bench(dut)
    requests = PulseCounter(dut, "o_model_rd_valid", "o_model_rd_addr")
    await bench.reset()

    async def responder(delay, data):
        while True:
            await RisingEdge(dut.i_clk)
            if dut.o_model_rd_valid.value == 1:
                break
        await ClockCycles(dut.i_clk, delay)
        await FallingEdge(dut.i_clk)
        dut.i_model_rd_done.value = 1
        dut.i_model_rd_data.value = data
        await FallingEdge(dut.i_clk)
        dut.i_model_rd_done.value = 0
        dut.i_model_rd_data.value = 0

    for context, offset, delay, data in ((2, 0x1A0, 3, 0x1234_5678), (15, 0x008, 60, 0xCAFE_F00D)):
        address = bench.regmap.macros[PREFIX + "MODEL_ENTRY"](context, offset)
        cocotb.start_soon(responder(delay, data))
        start = cocotb.utils.get_sim_time("ns")
        value = await bench.read(address)
        cycles = (cocotb.utils.get_sim_time("ns") - start) / CLOCK_NS
        assert value == data, f"window read 0x{address:04x} gave 0x{value:08x}"
        assert cycles > delay, f"read returned after {cycles} cycles, before the answer"
        assert requests.seen[-1] == (0x200 * context + offset,), f"request {requests.seen[-1]}"
    assert len(requests.seen) == 2, f"{len(requests.seen)} requests for two reads"

    await bench.write(bench.regmap.macros[PREFIX + "MODEL_ENTRY"](0, 0), 1, resp=AxiResp.SLVERR)
    assert len(requests.seen) == 2, "a refused write reached the model"

    # other reads keep their timing while no window read is open
    assert await bench.read(bench.address("ID")) == bench.regmap.macros[PREFIX + "ID_VALUE"]


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_model_commit_handshake(dut):
    """COMMIT.MODEL stays pending until the model takes the group, model shadows are refused
    meanwhile, and COMMIT_DONE is set when it clears."""
    bench = Bench(dut)
    await bench.reset()
    commit = bench.address("COMMIT")
    model_bit = bench.field("COMMIT_MODEL", 1)
    await bench.write(commit, model_bit)
    await ClockCycles(dut.i_clk, 20)
    assert await bench.read(commit) == model_bit
    await bench.write(bench.address("ORDER"), 6, resp=AxiResp.SLVERR)
    await bench.write(commit, model_bit, resp=AxiResp.SLVERR)
    status = await bench.read(bench.address("IRQ_STATUS"))
    assert not status & bench.regmap.fields["IRQ_COMMIT_DONE"][1]

    await bench.pulse(i_model_taken=1)
    assert await bench.read(commit) == 0
    status = await bench.read(bench.address("IRQ_STATUS"))
    assert status & bench.regmap.fields["IRQ_COMMIT_DONE"][1], f"IRQ_STATUS 0x{status:x}"
    await bench.write(bench.address("ORDER"), 6)
    assert await bench.read(bench.address("ORDER")) == 6


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_transaxial_writes(dut):
    """Transaxial window writes reach the port in the total-body variant while disabled."""
    bench = Bench(dut)
    writes = PulseCounter(dut, "o_xtal_wr_valid", "o_xtal_wr_addr", "o_xtal_wr_data")
    await bench.reset()
    crystal = bench.regmap.macros[PREFIX + "XTAL_ENTRY"](1000)
    if bench.variant == 1:
        await bench.write(crystal, 0xDEAD_BEEF)
        await ClockCycles(dut.i_clk, 2)
        assert writes.seen == [(1000, 0xDEAD_BEEF)], f"port saw {writes.seen}"
        await bench.write(bench.address("CTRL"), bench.field("CTRL_ENABLE", 1))
    await bench.write(crystal, 0x1, resp=AxiResp.SLVERR)
    await ClockCycles(dut.i_clk, 2)
    assert len(writes.seen) == (1 if bench.variant == 1 else 0), f"port saw {writes.seen}"


CONFIG_LAYOUT = frame_path_packages().layout("frame_cfg_t")

# register fields of automatic polarity and the frame_cfg_t members that carry them
POLARITY_FIELDS = {
    "POL_CTRL_AUTO": "pol_auto",
    "POL_CTRL_REARM": "pol_rearm",
    "POL_CTRL_REF_SIGN": "pol_ref_sign",
    "POL_CTRL_K": "pol_k",
    "POL_LOCK_LEN": "pol_lock_len",
    "POL_LOCK_HOLD": "pol_hold",
    "POL_LOCK_RHO2": "pol_rho2",
}


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_polarity_events(dut):
    """Flip and disagreement events count CNT_POL_FLIP and CNT_POL_DISAGREE, a disagreement
    sets POL_DISAGREE[z] and IRQ_STATUS.POLARITY, POL_EFFECTIVE reads the port. In the clinical
    variant every one of them reads 0 and the writes are accepted and change nothing, except
    the write to the read-only POL_EFFECTIVE, which is refused in both variants."""
    bench = Bench(dut)
    await bench.reset()
    total_body = bench.variant == 1
    polarity_irq = bench.regmap.fields["IRQ_POLARITY"][1]

    flips = [(3, 1), (bench.zones - 1, 1)]
    disagreements = [(2, 0), (bench.zones - 1, 0), (2, 0), (0, 0)]
    for zone, flip in flips:
        await bench.pulse(i_pol_event_valid=1, i_pol_event_zone=zone, i_pol_event_flip=flip)
    await ClockCycles(dut.i_clk, 4)
    assert await bench.read(bench.address("POL_DISAGREE")) == 0, "a flip set POL_DISAGREE"
    status = await bench.read(bench.address("IRQ_STATUS"))
    assert not status & polarity_irq, f"a flip set IRQ_STATUS.POLARITY: 0x{status:x}"
    for zone, flip in disagreements:
        await bench.pulse(i_pol_event_valid=1, i_pol_event_zone=zone, i_pol_event_flip=flip)
    # an event without valid changes nothing
    await bench.pulse(i_pol_event_valid=0, i_pol_event_zone=7, i_pol_event_flip=0)
    await ClockCycles(dut.i_clk, 4)

    expected_bits = sum(1 << z for z in {z for z, _ in disagreements}) if total_body else 0
    counts = (len(flips), len(disagreements)) if total_body else (0, 0)
    assert await bench.read(bench.address("CNT_POL_FLIP")) == counts[0]
    assert await bench.read(bench.address("CNT_POL_DISAGREE")) == counts[1]
    bits = await bench.read(bench.address("POL_DISAGREE"))
    assert bits == expected_bits, f"POL_DISAGREE 0x{bits:x}, expected 0x{expected_bits:x}"
    status = await bench.read(bench.address("IRQ_STATUS"))
    assert bool(status & polarity_irq) == total_body, f"IRQ_STATUS 0x{status:x}"

    # write 1 to clear, one bit at a time, and the counters clear on any write
    await bench.write(bench.address("POL_DISAGREE"), 1 << 2)
    bits = await bench.read(bench.address("POL_DISAGREE"))
    assert bits == expected_bits & ~(1 << 2), f"POL_DISAGREE 0x{bits:x} after clearing bit 2"
    await bench.write(bench.address("CNT_POL_FLIP"), 0x1234)
    await bench.write(bench.address("CNT_POL_DISAGREE"), 0)
    assert await bench.read(bench.address("CNT_POL_FLIP")) == 0
    assert await bench.read(bench.address("CNT_POL_DISAGREE")) == 0

    # the interrupt follows IRQ_ENABLE bit 8, which the clinical variant does not keep
    await bench.write(bench.address("IRQ_ENABLE"), polarity_irq)
    enabled = await bench.read(bench.address("IRQ_ENABLE"))
    assert enabled == (polarity_irq if total_body else 0), f"IRQ_ENABLE 0x{enabled:x}"
    await ClockCycles(dut.i_clk, 2)
    assert int(dut.o_irq.value) == int(total_body), "o_irq does not follow POLARITY"
    await bench.write(bench.address("IRQ_STATUS"), polarity_irq)
    await ClockCycles(dut.i_clk, 2)
    assert int(dut.o_irq.value) == 0, "o_irq after clearing IRQ_STATUS.POLARITY"

    # effective vector from the port, read only
    dut.i_pol_effective.value = 0xA5C3
    value = await bench.read(bench.address("POL_EFFECTIVE"))
    expected = 0xA5C3 & ((1 << bench.zones) - 1) if total_body else 0
    assert value == expected, f"POL_EFFECTIVE 0x{value:x}, expected 0x{expected:x}"
    await bench.write(bench.address("POL_EFFECTIVE"), 0xFFFF, resp=AxiResp.SLVERR)

    # CONFIG.REC_VERSION
    config = await bench.read(bench.address("CONFIG"))
    shift, mask = bench.regmap.fields["CONFIG_REC_VERSION"]
    name = "TOTAL_BODY" if total_body else "CLINICAL"
    version = bench.regmap.macros[f"{PREFIX}TRACE_REC_VERSION_{name}"]
    assert (config & mask) >> shift == version, f"CONFIG 0x{config:08x}"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_polarity_group(dut):
    """POL_CTRL, POL_LOCK and POL_FLOOR reach the frame group port field by field, are refused
    with SLVERR while the frame commit is pending and are accepted again once every owner has
    taken it. The clinical variant keeps none of their bits."""
    bench = Bench(dut)
    await bench.reset()
    total_body = bench.variant == 1
    values = {"POL_CTRL": 0x00A3_5A5A, "POL_LOCK": 0x9C07_0123, "POL_FLOOR": 0xDEAD_BEEF}

    async def check(written):
        await ClockCycles(dut.i_clk, 2)
        cfg = CONFIG_LAYOUT.unpack(int(dut.o_frame_cfg.value))
        for field, member in POLARITY_FIELDS.items():
            register = "POL_CTRL" if field.startswith("POL_CTRL") else "POL_LOCK"
            shift, mask = bench.regmap.fields[field]
            expected = (written[register] & mask) >> shift if total_body else 0
            assert cfg[member] == expected, f"{member} {cfg[member]:#x}, expected {expected:#x}"
        expected = written["POL_FLOOR"] if total_body else 0
        assert cfg["pol_floor"] == expected, f"pol_floor {cfg['pol_floor']:#x}"
        for register, value in written.items():
            mask = bench.regmap.register_mask(register) if total_body else 0
            read = await bench.read(bench.address(register))
            assert read == value & mask, f"{register} reads 0x{read:08x}"

    for register, value in values.items():
        await bench.write(bench.address(register), value)
    await check(values)

    # refused while the frame commit is pending, in both variants
    commit = bench.address("COMMIT")
    frame_bit = bench.field("COMMIT_FRAME", 1)
    await bench.write(commit, frame_bit)
    for register, value in values.items():
        await bench.write(bench.address(register), ~value & 0xFFFF_FFFF, resp=AxiResp.SLVERR)
    await check(values)

    owners = len(dut.i_frame_taken)
    await bench.pulse(i_frame_taken=(1 << owners) - 1)
    assert await bench.read(commit) == 0
    changed = {register: value ^ 0x0F0F_0F0F for register, value in values.items()}
    for register, value in changed.items():
        await bench.write(bench.address(register), value)
    await check(changed)
