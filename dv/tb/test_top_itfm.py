# =============================================================================
# test_top_itfm.py : whole-chirp interference through the whole block
# =============================================================================

import cocotb
import numpy as np

from dv.model import ingest as ing
from dv.model.cube import cube_addr
from dv.tb import harness
from dv.tb.checks import Report, burst_bytes, check_all, split_cube_writes
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import IRQ_ALL, REG
from dv.tb.scenario import BASES, make_config, make_samples, make_stream
from dv.tb.units import FULL, needs

ITFM_RESET = 0x000B_7021
BURST_LOOP = 10

# Bursts as (loop, tx, rx, start, length) of amplitude 20,000, over 20 dB above the road
# scene at amplitude 200; rx None is every RX
CASES = {
    "all_rx": dict(name="itfm_whole_chirp_all_rx", n_s=128, n_l=32, n_tx=1, seed=71,
                   amplitude=200.0, itfm_ctrl=ITFM_RESET, interference=[[BURST_LOOP, 0, None, 0, 128]]),
    "one_rx": dict(name="itfm_whole_chirp_one_rx", n_s=128, n_l=32, n_tx=1, seed=72,
                   amplitude=200.0, itfm_ctrl=ITFM_RESET, interference=[[BURST_LOOP, 0, 2, 0, 128]]),
}


def chirp_bins(env, model, frame, loop, tx):
    """The block's cube words of one chirp as [rx, range bin], None where not written."""
    cfg = frame.cfg
    assigned, _ = split_cube_writes(env, model, [frame])
    got = assigned.get(frame.seq, [])
    if not got:
        return None
    base = next((b for b in BASES if b <= got[0].addr < b + cfg.cube_bytes), None)
    seen = {b.addr: burst_bytes(b) for b in got}
    words = np.zeros((4, cfg.n_r), dtype=np.int64)
    for r in range(cfg.n_r):
        addr = cube_addr(cfg, base, r, loop, tx)
        burst = seen.get(addr & ~0xFF)
        if burst is None:
            return None
        beat = np.frombuffer(burst[addr & 0xFF:(addr & 0xFF) + 16], dtype="<u4")
        words[:, r] = beat
    return words


async def run_case(dut, case):
    env = TopEnv(dut, seed=case["seed"])
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    stream = make_stream(case, cfg, samples)
    env.watchdog(int(stream.arrays()[0][-1]) + 900_000, case["name"])
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(stream)
    model = env.build_model()
    await env.wait_records(len(model.started()), 900_000)
    model = env.build_model()

    report = Report(env)
    check_all(env, model, report, BASES)
    kept = model.kept()
    if len(kept) != 1 or len(env.host.captures) != 1:
        report.fail(f"{len(kept)} frames kept and {len(env.host.captures)} records, expected one")
    else:
        frame = kept[0]
        record = env.host.captures[0].record
        _, tx, rx, _, _ = case["interference"][0]
        hit = list(range(4)) if rx is None else [rx]

        # the scene's only bursts are the whole-chirp ones
        if frame.itfm_bursts != len(hit):
            report.fail(f"the model counts {frame.itfm_bursts} bursts, the scene holds {len(hit)}")
        if record["itfm_bursts"] < len(hit) or not record["quality"] & (1 << ing.Q_INTERFERENCE):
            report.fail(f"record counts {record['itfm_bursts']} bursts with quality {record['quality']:#06x}, "
                        f"expected at least {len(hit)} and INTERFERENCE")

        # the burst RX leave the range FFT as zero, the others do not
        words = chirp_bins(env, model, frame, BURST_LOOP, tx)
        if words is None:
            report.fail(f"the cube of loop {BURST_LOOP} was not written whole")
        else:
            for r in range(4):
                zero = not words[r].any()
                env.note(f"loop {BURST_LOOP} RX {r}: {'zero' if zero else 'kept'} in the cube")
                if zero != (r in hit):
                    report.fail(f"loop {BURST_LOOP} RX {r}: cube {'zero' if zero else 'not zero'}, "
                                f"the burst covers RX {hit}")
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@cocotb.test()
async def whole_chirp_all_rx(dut):
    """A burst over a whole chirp on all four RX is zeroed and counted."""
    await run_case(dut, CASES["all_rx"])


@cocotb.test()
async def whole_chirp_one_rx(dut):
    """A burst over a whole chirp on one RX zeroes that RX alone."""
    await run_case(dut, CASES["one_rx"])


@needs(FULL)
def test_itfm_whole_chirp_all_rx():
    harness.run("dv.tb.test_top_itfm", "whole_chirp_all_rx", name="itfm_whole_chirp_all_rx")


@needs(FULL)
def test_itfm_whole_chirp_one_rx():
    harness.run("dv.tb.test_top_itfm", "whole_chirp_one_rx", name="itfm_whole_chirp_one_rx")
