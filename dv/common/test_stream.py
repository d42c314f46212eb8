# =============================================================================
# test_stream.py : skid buffer and FIFO scoreboard tests
# =============================================================================

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.triggers import FallingEdge

from dv.common.runner import common_files, run
from dv.common.tb import reset, start_clock

# (valid probability, ready probability, cycles)
PHASES = [
    (1.0, 1.0, 200),
    (0.5, 0.5, 1500),
    (0.9, 0.2, 800),
    (0.2, 0.9, 800),
    (1.0, 0.0, 700),
    (0.0, 1.0, 700),
    (0.8, 0.7, 1500),
]

THROUGHPUT_WINDOW = 100


class StreamBench:
    """Drives both sides at the falling edge and scores every handshake."""

    def __init__(self, dut):
        self.dut = dut
        self.depth = int(os.environ["TB_DEPTH"])
        self.has_count = hasattr(dut, "o_count")
        self.exact_valid = os.environ["TB_KIND"] == "tdbs_fifo"
        self.width = len(dut.i_data)
        self.queue = deque()
        self.pending = None
        self.pushes = 0
        self.pops = 0

    async def reset(self, cycles=4):
        dut = self.dut
        dut.i_valid.value = 0
        dut.i_ready.value = 0
        dut.i_data.value = 0
        self.pending = None
        await reset(dut, cycles)
        assert int(dut.o_valid.value) == 0, "o_valid high in reset"
        assert int(dut.o_ready.value) == 0, "o_ready high in reset"
        self.queue.clear()
        await FallingEdge(dut.i_clk)

    def step(self, p_valid, p_ready):
        """Set this cycle's inputs and score the handshakes of the next edge."""
        dut = self.dut
        ready = int(dut.o_ready.value)
        valid = int(dut.o_valid.value)

        if self.has_count:
            assert int(dut.o_count.value) == len(self.queue), "o_count mismatch"
            assert ready == (len(self.queue) < self.depth), "o_ready does not follow count"
        assert len(self.queue) <= self.depth, "more entries than DEPTH"
        if self.exact_valid:
            assert valid == (len(self.queue) > 0), "o_valid does not follow count"

        # source keeps an offered beat until it is taken
        if self.pending is None and random.random() < p_valid:
            self.pending = random.getrandbits(self.width)
        dut.i_valid.value = int(self.pending is not None)
        dut.i_data.value = self.pending if self.pending is not None else 0
        take = random.random() < p_ready
        dut.i_ready.value = int(take)

        if valid and take:
            assert self.queue, "output valid with nothing queued"
            expected = self.queue.popleft()
            got = int(dut.o_data.value)
            assert got == expected, f"data {got:#x} expected {expected:#x}"
            self.pops += 1
        if self.pending is not None and ready:
            self.queue.append(self.pending)
            self.pending = None
            self.pushes += 1
        return valid and take

    async def run_phase(self, p_valid, p_ready, cycles):
        popped = []
        for _ in range(cycles):
            popped.append(self.step(p_valid, p_ready))
            await FallingEdge(self.dut.i_clk)
        return popped


@cocotb.test()
async def random_traffic(dut):
    """Random valid and ready with a scoreboard and a full-rate window."""
    start_clock(dut)
    bench = StreamBench(dut)
    await bench.reset()

    for p_valid, p_ready, cycles in PHASES:
        popped = await bench.run_phase(p_valid, p_ready, cycles)
        if p_valid == 1.0 and p_ready == 1.0:
            window = popped[-THROUGHPUT_WINDOW:]
            assert all(window), "no beat a cycle at full rate"
        if p_valid == 1.0 and p_ready == 0.0:
            assert len(bench.queue) == bench.depth, "did not fill to DEPTH"
            assert int(dut.o_ready.value) == 0, "o_ready high when full"
        if p_valid == 0.0:
            assert not bench.queue and int(dut.o_valid.value) == 0, "did not drain"
    assert bench.pops > 2000, "too few beats checked"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic empties the queue, then traffic resumes cleanly."""
    start_clock(dut)
    bench = StreamBench(dut)
    await bench.reset()
    for _ in range(5):
        await bench.run_phase(0.7, 0.4, random.randint(20, 200))
        await bench.reset(cycles=random.randint(1, 3))
        assert int(dut.o_valid.value) == 0, "o_valid high after reset"
        # first cycle after reset: offer a beat at once
        await bench.run_phase(1.0, 1.0, 1)
        await bench.run_phase(0.6, 0.6, 300)
    await bench.run_phase(0.0, 1.0, 50)
    assert not bench.queue, "beats lost after reset"


CONFIGS = [
    ("tdbs_skid", {"WIDTH": 16}, 2),
    ("tdbs_fifo", {"WIDTH": 8, "DEPTH": 2}, 2),
    ("tdbs_fifo", {"WIDTH": 12, "DEPTH": 5}, 5),
    ("tdbs_fifo", {"WIDTH": 32, "DEPTH": 16}, 16),
    ("tdbs_fifo_ram", {"WIDTH": 8, "DEPTH": 20}, 20),
    ("tdbs_fifo_ram", {"WIDTH": 40, "DEPTH": 600}, 600),
]


@pytest.mark.parametrize("toplevel,parameters,depth", CONFIGS)
def test_stream(toplevel, parameters, depth):
    run(
        toplevel,
        sources=common_files(),
        parameters=parameters,
        extra_env={"TB_DEPTH": str(depth), "TB_KIND": toplevel},
    )
