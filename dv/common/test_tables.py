# =============================================================================
# test_tables.py : constant tables against the model's formulas
# =============================================================================

import math

import cocotb
from cocotb.triggers import Timer

from dv.common.runner import ROOT, run
from dv.model.fixed import LOG_LUT, round_half_away, twiddle
from dv.model.pass2 import ASIN_T, COS_T, EXP_T

TABLES = [
    "rtl/common/tdbs_cos_lut.sv",
    "rtl/common/tdbs_log_lut.sv",
    "rtl/common/tdbs_exp_lut.sv",
    "rtl/tdbs_dbsm_asin_lut.sv",
    "rtl/tdbs_dbf_quarter_rom.sv",
    "rtl/tdbs_rfft_twiddle_rom.sv",
    "rtl/tdbs_dfft_twiddle_rom.sv",
]


def pair(c, s):
    return ((c & 0xFFFF) << 16) | (s & 0xFFFF)


def quarter(index):
    return round_half_away(32768.0 * math.cos(2.0 * math.pi * index / 1536)) & 0xFFFF


async def sweep(dut, port, outputs, indices):
    """Drive every index and compare each output with its expected value."""
    wrong = []
    for index in indices:
        port.value = index
        await Timer(1, "ns")
        for name, expect in outputs.items():
            seen = int(getattr(dut, name).value)
            if seen != expect(index):
                wrong.append(f"{name}[{index}] = {seen:#x}, expected {expect(index):#x}")
    assert not wrong, f"{len(wrong)} entries wrong: " + "; ".join(wrong[:10])


@cocotb.test()
async def sine_tables(dut):
    """Cosine and arcsine of every sine code, 0 above 1024."""
    await sweep(dut, dut.i_sine, {
        "o_cos": lambda s: int(COS_T[s]) if s <= 1024 else 0,
        "o_asin": lambda s: int(ASIN_T[s]) if s <= 1024 else 0,
    }, range(2048))


@cocotb.test()
async def log_table(dut):
    """log2 fraction of every mantissa."""
    await sweep(dut, dut.i_mant, {"o_frac": lambda m: int(LOG_LUT[m])}, range(256))


@cocotb.test()
async def exp_table(dut):
    """exp2 mantissa of every fraction."""
    await sweep(dut, dut.i_mant, {"o_exp": lambda f: int(EXP_T[f])}, range(256))


@cocotb.test()
async def twiddle_tables(dut):
    """Beam-transform quarter wave and the range and Doppler FFT twiddles over
    the indices the units use."""
    await sweep(dut, dut.i_index, {"o_quarter": quarter}, range(385))
    await sweep(dut, dut.i_index, {"o_rfft_twiddle": lambda e: pair(*twiddle(e, 512))}, range(384))
    await sweep(dut, dut.i_dfft_index, {"o_dfft_twiddle": lambda e: pair(*twiddle(e, 256))}, range(192))


def test_tables():
    run("tb_tables", sources=[ROOT / t for t in TABLES] + [ROOT / "dv" / "common" / "tb_tables.sv"])
