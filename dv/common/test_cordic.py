# =============================================================================
# test_cordic.py : vectoring CORDIC stages against atan2 and hypot
# =============================================================================

import math
import random

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.runner import ROOT, common_files, run
from dv.common.tb import reset, start_clock

IN_W = 16
GUARD = 3
ANGLE_W = 20
STAGES = 16
VECTORS = 3000
MIN_MAGNITUDE = 1024

GAIN = math.prod(math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(STAGES))

# The angle error is bounded by the residual rotation atan(2^-15), plus half
# an LSB (pi / 2^19 rad) for each of the 16 rounded constants, plus one LSB of
# y truncation per stage seen against the grown magnitude.
ANGLE_FIXED_BOUND = math.atan(2.0 ** -(STAGES - 1)) + STAGES * 0.5 * math.pi / 2 ** (ANGLE_W - 1)
ANGLE_TRUNC_BOUND = STAGES / (2**GUARD * GAIN)

# The magnitude after gain correction is allowed 2e-4 relative plus 2 LSB.
MAG_REL_BOUND = 2e-4
MAG_ABS_BOUND = 2.0


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def random_vector():
    limit = (1 << (IN_W - 1)) - 1
    while True:
        x = random.randint(-limit - 1, limit)
        y = random.randint(-limit - 1, limit)
        if random.random() < 0.1:
            # axes and diagonals
            x, y = random.choice([(x, 0), (0, y), (x, x), (x, -x)])
        if math.hypot(x, y) >= MIN_MAGNITUDE:
            return x, y


@cocotb.test()
async def vectoring_accuracy(dut):
    """Random vectors in every quadrant, matched by sideband tag."""
    start_clock(dut)
    dut.i_valid.value = 0
    await reset(dut)

    sent = {}
    worst_angle = 0.0
    worst_mag = 0.0
    checked = 0
    tag = 0
    while checked < VECTORS:
        if tag < VECTORS and random.random() < 0.8:
            x, y = random_vector()
            sent[tag] = (x, y)
            dut.i_valid.value = 1
            dut.i_x.value = x
            dut.i_y.value = y
            dut.i_side.value = tag
            tag += 1
        else:
            dut.i_valid.value = 0
        await FallingEdge(dut.i_clk)

        if int(dut.o_valid.value):
            x, y = sent.pop(int(dut.o_side.value))
            angle = signed(int(dut.o_angle.value), ANGLE_W) * math.pi / 2 ** (ANGLE_W - 1)
            true_mag = math.hypot(x, y)
            magnitude = signed(int(dut.o_mag.value), len(dut.o_mag)) / 2**GUARD / GAIN
            error = math.remainder(angle - math.atan2(y, x), 2 * math.pi)
            worst_angle = max(worst_angle, abs(error))
            worst_mag = max(worst_mag, abs(magnitude - true_mag) / true_mag)
            angle_bound = ANGLE_FIXED_BOUND + ANGLE_TRUNC_BOUND / true_mag
            assert abs(error) <= angle_bound, f"({x}, {y}): angle error {error:.3g} rad"
            assert abs(magnitude - true_mag) <= MAG_REL_BOUND * true_mag + MAG_ABS_BOUND, (
                f"({x}, {y}): magnitude {magnitude:.2f} expected {true_mag:.2f}"
            )
            checked += 1
    assert not sent, "vectors left in the pipeline"
    dut._log.info("worst angle error %.3g rad, worst magnitude error %.3g", worst_angle, worst_mag)


def test_cordic_vector():
    run(
        "tb_cordic_vector",
        sources=common_files() + [ROOT / "dv" / "common" / "tb_cordic_vector.sv"],
        parameters={"IN_W": IN_W, "GUARD": GUARD, "ANGLE_W": ANGLE_W, "STAGES": STAGES},
    )
