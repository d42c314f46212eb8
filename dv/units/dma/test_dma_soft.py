# =============================================================================
# test_dma_soft.py : descriptor ring behaviour during a soft reset
# =============================================================================

import cocotb

from dv.common.runner import common_files, ROOT, run
from dv.units.dma.test_dma import Bench, claim, descriptor, pack_record

RING = 0x10000
REC_OWN_AW = 4
IMG, GRID, LIST = 0x20000, 0x40000, 0x60000


def offer_record(bench, index, fields):
    """Hook that offers one record until the ring writer takes it."""
    dut = bench.dut
    state = {"sent": False}

    def hook():
        dut.i_rec_valid.value = int(not state["sent"])
        dut.i_rec_index.value = index
        dut.i_rec.value = pack_record(fields)
        if int(dut.o_rec_ready.value):
            state["sent"] = True

    return hook


def hold(dut, **values):
    """Hook that drives fixed input values."""

    def hook():
        for name, value in values.items():
            getattr(dut, name).value = value

    return hook


async def drain(bench, limit=5_000):
    """Run with the soft reset held until the master is idle; return the outputs seen."""
    seen = []
    hook = hold(bench.dut, i_soft_reset=1, i_rec_valid=0, i_claim_valid=0)
    for _ in range(limit):
        outs = await bench.tick(hook)
        seen.append(outs)
        if int(bench.dut.o_idle.value) and not bench.slave.b_pending and not bench.slave.r_pending:
            return seen
    raise AssertionError("dma did not drain during the soft reset")


@cocotb.test()
async def test_record_abandoned(dut):
    """A record whose body is in flight when a soft reset begins gets no own word."""
    bench = Bench(dut, 41)
    await bench.start()
    base = RING + 128 * 3
    bench.slave.write_bytes(base, descriptor(1, IMG, GRID, LIST, 4))
    hook = offer_record(bench, 3, dict(seq=7, t_start=0x1234))
    for _ in range(2_000):
        await bench.tick(hook)
        if any(e[1] == "aw" and e[3] == base + 64 for e in bench.slave.log):
            break
    else:
        raise AssertionError("record body AW never issued")
    start = bench.cycle
    seen = await drain(bench)
    await bench.tick(hold(dut, i_soft_reset=0))

    assert not any("o_rec_done_valid" in outs for outs in seen), "record completed during the soft reset"
    word0 = int.from_bytes(bench.slave.read_bytes(base, 4), "little")
    assert word0 == 1, f"word 0 {word0:#x} written during the soft reset"
    late = [e for e in bench.slave.log if e[0] >= start]
    assert not any(e[1] == "aw" and e[3] == base for e in late), "own-word AW issued during the soft reset"


@cocotb.test()
async def test_first_word_and_done_agree(dut):
    """A soft reset near the first-word write: the record is done exactly when word 0 was written."""
    bench = Bench(dut, 47)
    await bench.start()
    outcomes = set()
    for index in range(8):
        base = RING + 128 * index
        bench.slave.write_bytes(base, descriptor(1, IMG, GRID, LIST, 4))
        hook = offer_record(bench, index, dict(seq=index))
        seen = []
        # the writer's state is watched so the soft reset lands around the first word
        for _ in range(2_000):
            outs = await bench.tick(hook)
            seen.append(outs)
            if int(dut.u_ring.rec_state_r.value) == REC_OWN_AW:
                break
        else:
            raise AssertionError(f"record {index}: first-word AW never issued")
        for _ in range(index % 4):
            seen.append(await bench.tick(hold(dut, i_rec_valid=0)))
        seen += await drain(bench)
        await bench.tick(hold(dut, i_soft_reset=0))
        done = any("o_rec_done_valid" in outs for outs in seen)
        word0 = int.from_bytes(bench.slave.read_bytes(base, 4), "little")
        assert word0 in (1, 0b010), f"record {index}: word 0 {word0:#x}"
        assert done == (word0 == 0b010), f"record {index}: done {done} with word 0 {word0:#x}"
        outcomes.add(done)
    assert outcomes == {False, True}, f"only outcome {outcomes} reached"


@cocotb.test()
async def test_claim_held_in_soft_reset(dut):
    """A claim made during a soft reset reads nothing; the ring works after it."""
    bench = Bench(dut, 43)
    await bench.start()
    bench.slave.write_bytes(RING + 128 * 5, descriptor(1, IMG, GRID, LIST, 4))
    await bench.tick(hold(dut, i_soft_reset=1, i_claim_valid=1, i_claim_tag=1, i_claim_index=5))
    seen = await drain(bench)
    for _ in range(200):
        seen.append(await bench.tick(hold(dut, i_soft_reset=1)))
    await bench.tick(hold(dut, i_soft_reset=0))
    assert not any(e[1] == "ar" for e in bench.slave.log), "descriptor read during the soft reset"
    assert not any("o_claim_done_valid" in outs for outs in seen), "claim answered during the soft reset"

    # normal claim and record afterwards
    assert await claim(bench, 2, 5) == (2, 0), "claim after the soft reset refused"
    err = await bench.wait_for("o_rec_done_valid", hook=offer_record(bench, 5, dict(seq=9)))
    assert err == 0
    word0 = int.from_bytes(bench.slave.read_bytes(RING + 128 * 5, 4), "little")
    assert word0 == 0b010, f"word 0 {word0:#x} after the soft reset"


def release_held(slave):
    """Deliver every held response from the current cycle on."""
    slave.b_pending = [(slave.cycle if when == 1 << 40 else when, bid, resp)
                       for when, bid, resp in slave.b_pending]
    for r in slave.r_pending:
        if r["time"] == 1 << 40:
            r["time"] = slave.cycle


async def short_soft_reset(bench, cycles=5):
    """A soft reset that ends before the ring is idle, as one whose drain expires."""
    seen = []
    for _ in range(cycles):
        seen.append(await bench.tick(hold(bench.dut, i_soft_reset=1, i_rec_valid=0,
                                          i_claim_valid=0)))
    return seen


@cocotb.test()
async def test_record_late_response(dut):
    """A soft reset that ends with the body's B missing: the late B writes no own word."""
    bench = Bench(dut, 59)
    await bench.start()
    base = RING + 128 * 6
    bench.slave.write_bytes(base, descriptor(1, IMG, GRID, LIST, 4))
    bench.slave.hold_b = {1}
    hook = offer_record(bench, 6, dict(seq=3))
    for _ in range(2_000):
        await bench.tick(hook)
        if bench.slave.b_pending:
            break
    else:
        raise AssertionError("record body never completed")
    start = bench.cycle
    seen = await short_soft_reset(bench)
    for _ in range(20):
        seen.append(await bench.tick(hold(dut, i_soft_reset=0, i_rec_valid=0)))
    release_held(bench.slave)
    for _ in range(500):
        seen.append(await bench.tick(hold(dut, i_rec_valid=0)))

    late = [e for e in bench.slave.log if e[0] >= start]
    assert not any(e[1] == "aw" for e in late), "AW issued for a record abandoned by a soft reset"
    assert not any("o_rec_done_valid" in outs for outs in seen), "abandoned record reported done"
    word0 = int.from_bytes(bench.slave.read_bytes(base, 4), "little")
    assert word0 == 1, f"word 0 {word0:#x} written after the soft reset"
    assert int(dut.o_idle.value), "ring not idle after the late response"

    # the ring writes the next record normally
    base = RING + 128 * 7
    bench.slave.write_bytes(base, descriptor(1, IMG, GRID, LIST, 4))
    err = await bench.wait_for("o_rec_done_valid", hook=offer_record(bench, 7, dict(seq=4)))
    assert err == 0
    word0 = int.from_bytes(bench.slave.read_bytes(base, 4), "little")
    assert word0 == 0b010, f"word 0 {word0:#x} of the next record"


@cocotb.test()
async def test_claim_late_response(dut):
    """A soft reset that ends with a descriptor read missing: queued claims read nothing."""
    bench = Bench(dut, 61)
    await bench.start()
    for index in (2, 3):
        bench.slave.write_bytes(RING + 128 * index, descriptor(1, IMG, GRID, LIST, 4))
    bench.slave.hold_r = {1}
    await bench.tick(hold(dut, i_claim_valid=1, i_claim_tag=0, i_claim_index=2))
    await bench.tick(hold(dut, i_claim_valid=1, i_claim_tag=1, i_claim_index=3))
    for _ in range(2_000):
        await bench.tick(hold(dut, i_claim_valid=0))
        if bench.slave.r_pending:
            break
    else:
        raise AssertionError("first descriptor read never issued")
    start = bench.cycle
    await short_soft_reset(bench)
    for _ in range(20):
        await bench.tick(hold(dut, i_soft_reset=0))
    release_held(bench.slave)
    for _ in range(500):
        await bench.tick()

    late = [e for e in bench.slave.log if e[0] >= start]
    assert not any(e[1] == "ar" for e in late), "descriptor read after an expired soft reset"
    assert int(dut.o_idle.value), "ring not idle after the late response"

    # a new claim is read normally
    assert await claim(bench, 2, 3) == (2, 0), "claim after the late response refused"


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    """A claim and a record made in the first cycle after a hardware reset and after
    a soft reset of the shortest length ctl gives are served normally."""
    bench = Bench(dut, 67)
    await bench.start()
    for index in (1, 2, 3, 4):
        bench.slave.write_bytes(RING + 128 * index, descriptor(1, IMG, GRID, LIST, 4))

    # the start leaves the bench at the falling edge that ends the reset
    dut.i_claim_valid.value = 1
    dut.i_claim_tag.value = 1
    dut.i_claim_index.value = 1
    assert await bench.wait_for("o_claim_done_valid", hook=hold(dut, i_claim_valid=0)) == (1, 0), \
        "claim in the first cycle after the hardware reset"

    def after_soft_reset(hook):
        def both():
            dut.i_soft_reset.value = 0
            hook()

        return both

    await short_soft_reset(bench)
    state = {"cycle": 0}

    def claim_once():
        dut.i_claim_valid.value = int(state["cycle"] == 0)
        dut.i_claim_tag.value = 2
        dut.i_claim_index.value = 2
        state["cycle"] += 1

    assert await bench.wait_for("o_claim_done_valid", hook=after_soft_reset(claim_once)) == \
        (2, 0), "claim in the first cycle after the soft reset"

    await short_soft_reset(bench)
    err = await bench.wait_for("o_rec_done_valid",
                               hook=after_soft_reset(offer_record(bench, 3, dict(seq=5))))
    assert err == 0
    word0 = int.from_bytes(bench.slave.read_bytes(RING + 128 * 3, 4), "little")
    assert word0 == 0b010, f"word 0 {word0:#x} of a record offered in the first cycle after"


def test_dma_soft():
    files = [f for f in common_files()] + [
        ROOT / "rtl" / "tdbs_dma_age.sv",
        ROOT / "rtl" / "tdbs_dma_wr.sv",
        ROOT / "rtl" / "tdbs_dma_rd.sv",
        ROOT / "rtl" / "tdbs_dma_wbuf.sv",
        ROOT / "rtl" / "tdbs_dma_out.sv",
        ROOT / "rtl" / "tdbs_dma_ring.sv",
        ROOT / "rtl" / "tdbs_dma.sv",
    ]
    run("tdbs_dma", name="tdbs_dma_soft", sources=files)
