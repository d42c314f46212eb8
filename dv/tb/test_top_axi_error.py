# =============================================================================
# test_top_axi_error.py : SLVERR and DECERR on every frame-data client
# =============================================================================

import os

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from dv.model import ingest as ing
from dv.model.config import REG
from dv.tb import harness
from dv.tb.checks import drop_name
from dv.tb.dram import DECERR, SLVERR
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.host import GRID_BASE, GRID_STRIDE, IMAGE_BASE, IMAGE_STRIDE, LIST_BASE, LIST_STRIDE
from dv.tb.scenario import BASES, CMAP_BASE, make_config, make_samples, make_stream
from dv.tb.units import FULL, long_case, needs

CASE = {"name": "axi_error", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 53, "road": False}
RING = 8
SPAN = 0x0100_0000

# client, DRAM ranges, direction
CLIENTS = [
    ("cube write", [(base, base + SPAN) for base in BASES], "write"),
    ("cube read", [(base, base + SPAN) for base in BASES], "read"),
    ("cell-map write", [(CMAP_BASE, CMAP_BASE + SPAN)], "write"),
    ("cell-map read", [(CMAP_BASE, CMAP_BASE + SPAN)], "read"),
    ("image write", [(IMAGE_BASE, IMAGE_BASE + RING * IMAGE_STRIDE)], "write"),
    ("grid write", [(GRID_BASE, GRID_BASE + RING * GRID_STRIDE)], "write"),
    ("list write", [(LIST_BASE, LIST_BASE + RING * LIST_STRIDE)], "write"),
]
RESPONSES = {"slverr": (SLVERR, DECERR), "decerr": (DECERR, SLVERR)}


def error_bursts(env):
    return sum(1 for b in env.dram.write_log + env.dram.read_log if b.resp != 0)


@cocotb.test()
async def axi_error(dut):
    """Each frame meets one error response on one client and is dropped
    AXI_ERROR; a frame with no error after them is kept."""
    first, second = RESPONSES[os.environ["TDBS_CASE"]]
    env = TopEnv(dut, seed=CASE["seed"], ring_size=RING)
    cfg = make_config(CASE)
    samples, _ = make_samples(CASE, cfg)
    env.watchdog(4_000_000, "AXI error frames")
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], 0x3F)
    await env.host.setup()
    await env.configure(cfg)
    # no CAN data, so health is not good and every detection reaches the target list
    failures = []

    for n, (client, ranges, direction) in enumerate(CLIENTS + [("none", [], "")]):
        resp = first if n % 2 == 0 else second
        env.dram.error_ranges = [(lo, hi, resp, direction) for lo, hi in ranges]
        drops_before, _ = await env.read(REG["DROP_COUNT"])
        errors_before = error_bursts(env)
        await env.send(make_stream(CASE, cfg, samples, 1))
        if not await env.wait_records(n + 1, 900_000):
            break
        record = env.host.captures[n].record
        drops, _ = await env.read(REG["DROP_COUNT"])
        env.dram.error_ranges = []
        hit = error_bursts(env) - errors_before
        if client == "none":
            if record["dropped"]:
                failures.append(f"frame {record['seq']} without an error dropped {drop_name(record['reason'])}")
            continue
        if not hit:
            failures.append(f"{client}: no burst met the error range, so the case tested nothing")
        elif not record["dropped"] or record["reason"] != ing.DROP_AXI_ERROR:
            failures.append(f"{client}: frame {record['seq']} record {drop_name(record['reason'])} "
                            f"dropped={record['dropped']}, expected AXI_ERROR")
        if drops != drops_before + 1:
            failures.append(f"{client}: DROP_COUNT {drops_before} -> {drops}, expected one more")
        # let the drained stage settle before the next frame's error range
        await ClockCycles(dut.clk, 2000)

    seqs = [c.record["seq"] for c in env.host.captures]
    if not seqs or seqs != list(range(seqs[0], seqs[0] + len(CLIENTS) + 1)):
        failures.append(f"record sequence numbers {seqs}, expected {len(CLIENTS) + 1} in order")
    env.check()
    if failures:
        raise CheckFailure("; ".join(failures))


@needs(FULL)
@long_case("eight frames with their drains, 40 minutes on a coverage build")
@pytest.mark.parametrize("order", list(RESPONSES))
def test_axi_error(order):
    harness.run("dv.tb.test_top_axi_error", "axi_error", extra_env={"TDBS_CASE": order},
                name=f"axi_error_{order}")
