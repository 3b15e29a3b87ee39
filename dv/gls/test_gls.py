import cocotb
import pyuvm
from cocotb.triggers import Timer

from test_stream import test_event_and_tag_same_beat

IDLE_INPUTS = ("s_axis_tdata", "s_axis_tkeep", "s_axis_tlast", "s_axis_tvalid", "m_axis_tready",
               "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata",
               "s_axil_wstrb", "s_axil_wvalid", "s_axil_bready", "s_axil_araddr",
               "s_axil_arprot", "s_axil_arvalid", "s_axil_rready", "m_axi_awready",
               "m_axi_wready", "m_axi_bresp", "m_axi_bvalid")
PRE_RESET_EDGES = 2


class NetlistStart:
    """Clocks the netlist in reset before the bench starts. Its flops start unknown, and the
    bench sampler reads the port flags from the first edge on."""

    # the objection must be raised before the first await, or pyuvm ends the run phase at once
    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        for name in IDLE_INPUTS:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(PRE_RESET_EDGES):
            dut.clk.value = 0
            await Timer(1, "ns")
            dut.clk.value = 1
            await Timer(1, "ns")
        dut.clk.value = 0
        await Timer(1, "ns")
        await super().run_phase()
        self.drop_objection()


# the test takes 3,777 cycles on the clinical RTL and 6,981 on the total-body RTL
@pyuvm.test(timeout_time=80, timeout_unit="us")
class test_event_and_tag_same_beat_netlist(NetlistStart, test_event_and_tag_same_beat):
    pass
