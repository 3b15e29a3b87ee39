"""fw_cond with two zones at the longest average. Only the automatic polarity outputs are checked
here: the conditioning of the zone samples is checked by the other cond suites."""

from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env.packages import frame_path_packages
from env.ports import start_in_reset
from polarity_reference import PolarityReference, PolSettings

PACKAGES = frame_path_packages()
CONFIG = PACKAGES.layout("frame_cfg_t")
RESULT = PACKAGES.layout("cod_res_t")
SIDE = PACKAGES.layout("cod_side_t")
FRAME = PACKAGES.layout("frame_sample_t")
ZONES = 2


class LongBench:
    """Drives the two results of a frame, waits for its frame sample and answers its rate bin,
    with no per-cycle loop, so a scan of 2^15 frames runs in seconds."""

    def __init__(self, dut, pol):
        self.dut = dut
        self.pol = pol
        self.reference = PolarityReference(ZONES)
        self.cfg = SimpleNamespace(polarity=0)
        self.cod = [0] * ZONES
        self.cod_y = [0] * ZONES
        self.events = []
        self.errors = []
        self.frames = 0

    async def start(self):
        dut = self.dut
        start_in_reset(dut, dict(i_res_valid=0, i_res=0, i_side=0, i_frame_ready=1,
                                 i_zone_ready=1, i_rate_valid=0, i_rate_bin=0, i_frame_cfg=0,
                                 i_coef_wr_valid=0, i_coef_wr_addr=0, i_coef_wr_data=0))
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut.i_frame_cfg.value = CONFIG.pack(dict(zone_enable=(1 << ZONES) - 1, sections=0,
                                                 baseline_shift=0, **self.pol.fields()))
        cocotb.start_soon(self.watch_events())

    async def watch_events(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.o_pol_event_valid)
            await FallingEdge(dut.i_clk)
            self.events.append((int(dut.o_pol_event_zone.value), int(dut.o_pol_event_flip.value)))

    def fail(self, message):
        if len(self.errors) < 10:
            self.dut._log.error(message)
        self.errors.append(message)

    async def frame(self, ea, ev):
        """One frame whose updated zones get the deviations ea and ev from their means (BASELINE
        0 and both zones taking part), checked against the reference."""
        dut = self.dut
        reference = self.reference
        outcome = reference.start_frame(self.cfg, self.pol, self.cfg, self.pol, self.frames == 0)
        for z in range(ZONES):
            state = reference.state[z]
            first = self.frames == 0
            a = 0 if first else ea[z] + (state.ma >> 8)
            v = 0 if first else ev[z] + (state.mv >> 8)
            self.cod[z] += a
            self.cod_y[z] += v
            reference.zone(z, self.pol, True, False, first, a, v)
            await FallingEdge(dut.i_clk)
            dut.i_res_valid.value = 1
            dut.i_res.value = RESULT.pack(dict(
                hdr=dict(frame=self.frames & 0xFFFF, zone=z, last=int(z == ZONES - 1), epoch=1,
                         abort=0), below=0, net=1000, cod=self.cod[z]))
            dut.i_side.value = SIDE.pack(dict(cod_y=self.cod_y[z]))
        await FallingEdge(dut.i_clk)
        dut.i_res_valid.value = 0
        outcome = reference.end_frame()
        expected_events = [(z, flip) for z, flip in outcome.events]

        if not int(dut.o_frame_valid.value):
            await RisingEdge(dut.o_frame_valid)
            await FallingEdge(dut.i_clk)
        got = FRAME.unpack(int(dut.o_frame.value))
        effective = int(dut.o_pol_effective.value)
        want = dict(frame=self.frames & 0xFFFF, polarity=outcome.vector, lock=int(outcome.lock),
                    disagree=outcome.disagree)
        for name, value in want.items():
            if got[name] != value:
                self.fail(f"frame {self.frames}: {name} {got[name]}, reference {value}")
        if effective != outcome.vector ^ outcome.flips:
            self.fail(f"frame {self.frames}: effective {effective:#x}, reference "
                      f"{outcome.vector ^ outcome.flips:#x}")
        if self.events != expected_events:
            self.fail(f"frame {self.frames}: decisions {self.events}, reference {expected_events}")
        self.events = []

        # the rate bin that lets the next frame start
        await FallingEdge(dut.i_clk)
        dut.i_rate_valid.value = 1
        dut.i_rate_bin.value = 0
        await FallingEdge(dut.i_clk)
        dut.i_rate_valid.value = 0
        self.frames += 1
        return outcome


@cocotb.test()
async def test_polarity_k15(dut):
    """K 15, the longest average: the first test comes exactly when 2^15 updates have filled the
    averages, 32,768 frames after the first valid cod. Zone 0 is wrong and flips there (HOLD 1),
    zone 1 is right and keeps its polarity."""
    pol = PolSettings(auto=0b11, k=15, lock_len=0xFFFF, hold=1, rho2=16, floor=0)
    bench = LongBench(dut, pol)
    await bench.start()
    frames = (1 << 15) + 3
    made = []
    for frame in range(frames):
        outcome = await bench.frame([2000, 2000], [-2000, 2000])
        if any(d.made for d in outcome.decisions.values()):
            made.append(frame)
        if bench.errors:
            break
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    dut._log.info(f"{bench.frames} frames, first test in frame {made[0]}")
    assert made[0] == 1 << 15, made[:3]
    assert bench.reference.vector == 0b01
