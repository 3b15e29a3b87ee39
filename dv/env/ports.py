"""Clock and reset of a unit bench."""

import cocotb
from cocotb.clock import Clock


def start_in_reset(dut, rest, start_high=False):
    """Starts the 2 ns clock on i_clk and holds i_rst_n low with every input of rest at its
    value."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=start_high))
    dut.i_rst_n.value = 0
    for name, value in rest.items():
        getattr(dut, name).value = value
