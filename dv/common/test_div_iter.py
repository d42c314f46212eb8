# =============================================================================
# test_div_iter.py : iterative divider against Python integer division
# =============================================================================

import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

from dv.common.runner import common_files, run
from dv.common.tb import reset, start_clock

DIVISIONS = 400


def expected(num, den, frac, quo_w):
    """Quotient and divide-by-zero flag, saturating to all ones."""
    all_ones = (1 << quo_w) - 1
    if den == 0:
        return all_ones, 1
    return min((num << frac) // den, all_ones), 0


def operand(width):
    kind = random.random()
    if kind < 0.1:
        return 0
    if kind < 0.2:
        return (1 << width) - 1
    if kind < 0.5:
        return random.getrandbits(random.randint(1, width))
    return random.getrandbits(width)


@cocotb.test()
async def random_divisions(dut):
    """Random operands with gaps on i_valid and stalls on i_ready."""
    frac = int(os.environ["TB_FRAC"])
    num_w = len(dut.i_num)
    den_w = len(dut.i_den)
    quo_w = len(dut.o_quo)
    start_clock(dut)
    dut.i_valid.value = 0
    dut.i_ready.value = 0
    await reset(dut)
    await FallingEdge(dut.i_clk)

    sent = []
    done = 0
    pending = None
    while done < DIVISIONS:
        if pending is None and len(sent) < DIVISIONS and random.random() < 0.5:
            pending = (operand(num_w), operand(den_w))
        dut.i_valid.value = int(pending is not None)
        if pending is not None:
            dut.i_num.value, dut.i_den.value = pending
        take = random.random() < 0.6
        dut.i_ready.value = int(take)

        if int(dut.o_valid.value) and take:
            num, den = sent[done]
            quo, zero = expected(num, den, frac, quo_w)
            got = int(dut.o_quo.value)
            assert got == quo, f"{num} / {den}: {got:#x} expected {quo:#x}"
            assert int(dut.o_div_zero.value) == zero, f"{num} / {den}: wrong div-zero flag"
            done += 1
        if pending is not None and int(dut.o_ready.value):
            sent.append(pending)
            pending = None
        await FallingEdge(dut.i_clk)


CONFIGS = [
    {"NUM_W": 16, "DEN_W": 12, "QUO_W": 20, "FRAC": 8},
    {"NUM_W": 24, "DEN_W": 24, "QUO_W": 16, "FRAC": 16},
    {"NUM_W": 8, "DEN_W": 16, "QUO_W": 24, "FRAC": 0},
]


@pytest.mark.parametrize("parameters", CONFIGS, ids=lambda p: "_".join(map(str, p.values())))
def test_div_iter(parameters):
    run(
        "tdbs_div_iter",
        sources=common_files(),
        parameters=parameters,
        extra_env={"TB_FRAC": str(parameters["FRAC"])},
    )
