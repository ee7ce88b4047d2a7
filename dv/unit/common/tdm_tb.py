"""Clock, reset and sampling helpers for unit testbenches."""

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

CLOCK_PERIOD_NS = 2


async def start(dut, idle, reset_cycles=4):
    """Start the clock, drive the idle values and hold reset where the design has one."""
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
    for name, value in idle.items():
        getattr(dut, name).value = value
    has_reset = hasattr(dut, "rst_n")
    if has_reset:
        dut.rst_n.value = 0
    await ClockCycles(dut.clk, reset_cycles)
    if has_reset:
        dut.rst_n.value = 1


async def next_cycle(dut):
    """Step to the next rising edge, where inputs may be driven."""
    await RisingEdge(dut.clk)


async def settle(dut):
    """Wait until the outputs of this cycle are stable."""
    await ReadOnly()
