# =============================================================================
# tb.py : clock and reset helpers for cocotb testbenches
# =============================================================================

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge

CLOCK_NS = 3.0


def start_clock(dut, period_ns=CLOCK_NS, clock="i_clk"):
    """Start the clock low at time zero.

    The clock is forced low before the simulator's first evaluation, because a
    random initial 1 would otherwise give an extra rising edge at time zero,
    before reset is applied.
    """
    signal = getattr(dut, clock)
    signal.value = Immediate(0)
    Clock(signal, period_ns, unit="ns").start(start_high=False)


async def reset(dut, cycles=4, reset_name="i_rst_n", clock="i_clk"):
    """Hold the active-low reset for `cycles` edges, release it at a falling edge."""
    signal = getattr(dut, reset_name)
    signal.value = Immediate(0)
    for _ in range(cycles):
        await FallingEdge(getattr(dut, clock))
    signal.value = 1
