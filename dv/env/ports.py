"""Clock and reset of a unit bench, and a fast signal read for every bench."""

import cocotb
from cocotb.clock import Clock


def start_in_reset(dut, rest, start_high=False):
    """Starts the 2 ns clock on i_clk and holds i_rst_n low with every input of rest at its
    value."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start(start_high=start_high))
    dut.i_rst_n.value = 0
    for name, value in rest.items():
        getattr(dut, name).value = value


def read_int(handle):
    """Unsigned value of a signal. The binary string is read straight from the simulator
    handle (cocotb 2.1), because building a LogicArray for every read costs more than the
    checks of a per-cycle monitor. A bit that is not 0 or 1 raises ValueError, as int() of the
    value does."""
    return int(handle._handle.get_signal_val_binstr(), 2)
