# =============================================================================
# clock.py : cycle waits that cost two simulator callbacks
# =============================================================================

from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from dv.common.tb import CLOCK_NS

PERIOD_PS = int(round(CLOCK_NS * 1000))

# time of one rising edge, taken at the first short wait
_edge_ps = None


async def cycles(clock, count):
    """Wait for `count` rising edges, like ClockCycles.

    ClockCycles resumes Python at every edge. Here a timer runs to half a cycle
    before the last edge, so a long wait costs two callbacks. The caller must
    not be between a timer and an edge of the same instant, which holds for
    every wait that starts from an edge or from a timer made here.
    """
    global _edge_ps
    if count <= 2 or _edge_ps is None:
        for _ in range(count):
            await RisingEdge(clock)
        _edge_ps = get_sim_time("ps")
        return
    now = get_sim_time("ps")
    last = now - (now - _edge_ps) % PERIOD_PS
    await Timer(last + count * PERIOD_PS - PERIOD_PS // 2 - now, "ps")
    await RisingEdge(clock)


def timeout(count):
    """A trigger `count` cycles from now, for First() and watchdogs."""
    return Timer(count * PERIOD_PS, "ps")
