# =============================================================================
# fcov.py : functional coverage bins of the top-level tests
# =============================================================================

import json
import os
from collections import Counter

import numpy as np

from dv.model import ingest as ing
from dv.model import itfm
from dv.model import pass2 as p2
from dv.model.config import REG, STAGED, TABLES

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
# TDBS_FCOV=1 records the bins on the plain build as well, under build/fcov
ENABLED = bool(os.environ.get("TDBS_COVERAGE") or os.environ.get("TDBS_FCOV"))
OUT_DIR = os.path.join(ROOT, "build", "coverage", "fcov") if os.environ.get("TDBS_COVERAGE") else \
    os.path.join(ROOT, "build", "fcov")

TIME_BASE = 1_700_000_000_000_000_000
TIME_STEP = 3
OKAY = 0
SLVERR = 2
DECERR = 3
ACQ_DRAIN = 5_000

# =============================================================================
# Bins
# =============================================================================
DROP_NAMES = {
    ing.DROP_BAD_CONFIG: "BAD_CONFIG",
    ing.DROP_INPUT_OVERFLOW: "INPUT_OVERFLOW",
    ing.DROP_BUSY: "BUSY",
    ing.DROP_NO_DESCRIPTOR: "NO_DESCRIPTOR",
    ing.DROP_MISSING: "MISSING",
    ing.DROP_AXI_ERROR: "AXI_ERROR",
    ing.DROP_DESC_ERROR: "DESC_ERROR",
    ing.DROP_WATCHDOG: "WATCHDOG",
}
STAGE_NAMES = ("acquisition", "pass 1", "ego", "pass 2")

# reasons decided at the frame start or during acquisition carry no stage field
DROP_BINS = [
    "BAD_CONFIG at start",
    "BUSY at start",
    "NO_DESCRIPTOR at start",
    "DESC_ERROR at start",
    "INPUT_OVERFLOW in acquisition",
    "MISSING in acquisition",
    "AXI_ERROR in acquisition",
    "AXI_ERROR in pass 1",
    "AXI_ERROR in pass 2",
] + [f"WATCHDOG in {s}" for s in STAGE_NAMES]

HEALTH_BITS = {
    "GOOD": p2.H_GOOD,
    "IN_RANGE": p2.H_IN_RANGE,
    "SPEED_FRESH": p2.H_SPEED_FRESH,
    "YAW_FRESH": p2.H_YAW_FRESH,
    "SRC_CAN": p2.H_SRC_CAN,
    "SRC_RADAR": p2.H_SRC_RADAR,
    "YAW_HELD": p2.H_YAW_HELD,
    "YAW_RADAR": p2.H_YAW_RADAR,
    "FIT_VALID": p2.H_FIT_VALID,
    "DISAGREE": p2.H_DISAGREE,
    "JUMP": p2.H_JUMP,
    "PRED_CAN": p2.H_PRED_CAN,
    "PRED_PREV": p2.H_PRED_PREV,
}

POSE_SOURCES = {"RESULT": p2.POSE_RESULT, "CAN": p2.POSE_CAN, "KEPT": p2.POSE_KEPT,
                "NONE": p2.POSE_NONE}

FAULTS = ("missing", "duplicate", "backward", "short", "long", "CRC", "clipped", "interference",
          "whole-chirp burst")

WRITE_CLASSES = {0: "cube write", 1: "cell-map write", 2: "image write", 3: "grid write",
                 4: "list write", 5: "record write"}
READ_CLASSES = ("cube read", "cell-map read", "descriptor read")
WID_RECORD = 5
LOST_CLASSES = [c for c in WRITE_CLASSES.values() if c != "record write"] + \
    ["record body write", "record word 0 write"] + list(READ_CLASSES)

BINS = (
    ["N_s 128", "N_s not a power of two", "N_s 512"]
    + ["N_l 32", "N_l odd", "N_l 256"]
    + [f"N_tx {n}" for n in (1, 2, 3)]
    + [f"drop {b}" for b in DROP_BINS]
    + [f"chirp {f}" for f in FAULTS]
    + [f"health {name}" for name in HEALTH_BITS]
    + [f"pose {name}" for name in POSE_SOURCES]
    + ["alias index -1", "alias index 0", "alias index +1", "alias index overridden by unwrap"]
    + ["TABLE_BUSY table write refused", "staged write refused"]
    + [f"soft reset in {s}" for s in ("idle",) + STAGE_NAMES]
    + [f"{resp} on {cls}" for cls in list(WRITE_CLASSES.values()) + list(READ_CLASSES)
       for resp in ("SLVERR", "DECERR")]
    + ["reorder buffer full", "ring full", "doorbell refused", "descriptor not owned",
       "descriptor misaligned"]
    + [f"lost response on {cls}" for cls in LOST_CLASSES]
)

# whole-chirp decisions of the model's mitigation, counted while a model is built
_whole_chirps = [0]
_plain_chirp = itfm.Mitigation.chirp


def _counting_chirp(self, samples, n_s):
    flags, whole = _plain_chirp(self, samples, n_s)
    _whole_chirps[0] += int(np.count_nonzero(whole))
    return flags, whole


if ENABLED:
    itfm.Mitigation.chirp = _counting_chirp


def before_model():
    _whole_chirps[0] = 0


# =============================================================================
# Sampling
# =============================================================================
def cycle_of(time_ns):
    return (time_ns - TIME_BASE) // TIME_STEP


def read_class(arid):
    return "cube read" if arid < 16 else "cell-map read" if arid == 16 else "descriptor read"


def write_stage(awid):
    return {0: "acquisition", 1: "pass 1"}.get(awid, "pass 2")


def read_stage(arid):
    return "pass 1" if arid < 16 else "pass 2"


def sample_sizes(hits, env, model):
    if model is None:
        return
    for cap in env.host.captures:
        frame = model.by_seq(cap.record["seq"])
        if frame is None or cap.record["dropped"]:
            continue
        cfg = frame.cfg
        hits["N_s 128"] += cfg.n_s == 128
        hits["N_s 512"] += cfg.n_s == 512
        hits["N_s not a power of two"] += cfg.n_s & (cfg.n_s - 1) != 0
        hits["N_l 32"] += cfg.n_l == 32
        hits["N_l 256"] += cfg.n_l == 256
        hits["N_l odd"] += cfg.n_l % 2 == 1
        hits[f"N_tx {cfg.n_tx}"] += 1


def sample_drops(hits, env):
    # record writes and descriptor reads set RING_ERROR and drop nothing by AXI_ERROR
    errors = [(b.aw_cycle, write_stage(b.awid)) for b in env.dram.write_history if b.resp != OKAY and b.awid < 5]
    errors += [(b.ar_cycle, read_stage(b.arid)) for b in env.dram.read_history if b.resp != OKAY and b.arid < 17]
    errors.sort()
    for cap in env.host.history:
        record = cap.record
        if not record["dropped"]:
            continue
        name = DROP_NAMES.get(record["reason"])
        if name in ("BAD_CONFIG", "BUSY", "NO_DESCRIPTOR", "DESC_ERROR"):
            hits[f"drop {name} at start"] += 1
        elif name in ("INPUT_OVERFLOW", "MISSING"):
            hits[f"drop {name} in acquisition"] += 1
        elif name == "WATCHDOG":
            hits[f"drop WATCHDOG in {STAGE_NAMES[record['stage']]}"] += 1
        elif name == "AXI_ERROR":
            start = cycle_of(record["t_start"])
            end = cycle_of(record["t_last"]) if record["t_last"] else cap.cycle
            stages = [s for c, s in errors if start <= c <= cap.cycle and own_error(s, c, end)]
            if stages:
                hits[f"drop AXI_ERROR in {stages[0]}"] += 1


def own_error(stage, cycle, end):
    """Whether an error burst can be the dropped frame's own. Its cube writes
    come before the drop drains them, and its processing starts after its end,
    so the bursts of the frames before and after it are left out."""
    if stage == "acquisition":
        return cycle <= end + ACQ_DRAIN
    return cycle > end


def chirps(beat_log):
    """(start cycle, loop, tx, beats, crc, clipped) of every chirp in the beat log."""
    found = []
    for cycle, tuser, tdata in beat_log:
        start, tx, loop, crc = ing.tuser_fields(tuser)
        if start or not found:
            found.append([cycle, loop, tx, 0, False, False])
        chirp = found[-1]
        chirp[3] += 1
        chirp[4] |= bool(crc)
        if not chirp[5]:
            for lane in range(8):
                half = (tdata >> (16 * lane)) & 0xFFFF
                if half in (0x7FFF, 0x8000):
                    chirp[5] = True
                    break
    return found


def sample_chirps(hits, env, model):
    if model is None:
        return
    frames = [f for f in model.started() if f.acquiring or f.end_cycle is not None]
    all_chirps = chirps(env.beat_log)
    for frame in frames:
        end = frame.end_cycle if frame.end_cycle is not None else float("inf")
        cfg = frame.cfg
        previous = None
        for cycle, loop, tx, beats, crc, clipped in all_chirps:
            if not frame.start_cycle <= cycle <= end:
                continue
            position = loop * cfg.n_tx + tx
            if previous is not None:
                hits["chirp duplicate"] += position == previous
                hits["chirp backward"] += position < previous
                hits["chirp missing"] += position > previous + 1
            hits["chirp short"] += beats < cfg.n_s
            hits["chirp long"] += beats > cfg.n_s
            hits["chirp CRC"] += crc
            hits["chirp clipped"] += clipped
            previous = position if previous is None or position > previous else previous
    for cap in env.host.history:
        hits["chirp interference"] += cap.record["itfm_bursts"] > 0
        hits["chirp missing"] += cap.record["missing"] > 0
    hits["chirp whole-chirp burst"] += _whole_chirps[0]


def sample_health(hits, env):
    for cap in env.host.history:
        if cap.record["dropped"]:
            continue
        for name, bit in HEALTH_BITS.items():
            hits[f"health {name}"] += bool(cap.record["ego_health"] & bit)


def sample_alias(hits, model):
    if model is None:
        return
    for frame in model.kept():
        pass1 = frame._expect.get("pass1")
        if pass1 is None:
            continue
        words = pass1.words.astype(np.int64)
        det = (words >> 31) & 1 == 1
        code = (words >> 28) & 3
        hits["alias index 0"] += int(np.count_nonzero(det & (code == 0)))
        hits["alias index +1"] += int(np.count_nonzero(det & (code == 1)))
        hits["alias index -1"] += int(np.count_nonzero(det & (code == 3)))
        mapped = frame._expect.get("pass2", {}).get("map")
        if mapped is not None:
            k_s = np.where(code == 1, 1, np.where(code == 3, -1, 0))
            hits["alias index overridden by unwrap"] += int(np.count_nonzero(det & (mapped.k != k_s)))


def sample_pose(hits, model):
    if model is None:
        return
    for frame in model.kept():
        ego = frame._expect.get("pass2", {}).get("ego")
        if ego is None:
            continue
        for name, source in POSE_SOURCES.items():
            hits[f"pose {name}"] += ego.pose_src == source


def sample_registers(hits, env, model):
    staged = {REG[name] for name in STAGED}
    for _, addr, _, resp in env.reg_log:
        if resp == SLVERR:
            if any(base <= addr < base + 4 * words for base, words in TABLES.values()):
                hits["TABLE_BUSY table write refused"] += 1
            elif addr in staged:
                hits["staged write refused"] += 1
            elif addr == REG["RING_DOORBELL"]:
                hits["doorbell refused"] += 1
    for stage in env.soft_resets:
        hits[f"soft reset in {stage}"] += 1

    if model is None:
        return

    # every descriptor of the ring claimed at a frame start, no record back yet
    returned = {cap.record["seq"]: cap.cycle for cap in env.host.captures}
    claimed = [f for f in model.started()
               if f.ring_pos is not None and (f.acquiring or f.drop == ing.DROP_DESC_ERROR)]
    edges = [(f.start_cycle, 1) for f in claimed]
    edges += [(returned.get(f.seq, float("inf")), -1) for f in claimed]
    edges.sort(key=lambda e: (e[0], e[1]))
    held = 0
    for _, change in edges:
        held += change
        if model.ring_size and held >= model.ring_size:
            hits["ring full"] += 1
            break

    for frame in claimed:
        descriptor = frame.descriptor
        if descriptor is None:
            continue
        if not descriptor.own:
            hits["descriptor not owned"] += 1
        elif any(a & 0xFF for a in (descriptor.image_addr, descriptor.grid_addr, descriptor.list_addr)):
            hits["descriptor misaligned"] += 1


def soft_reset_stage(env, cycle):
    """The stage whose traffic was in flight when a soft reset was written."""
    stages = set()
    for b in env.dram.write_history:
        if b.aw_cycle <= cycle and (not b.b_cycle or b.b_cycle >= cycle):
            stages.add(write_stage(b.awid))
    for b in env.dram.read_history:
        if b.ar_cycle <= cycle and (not b.done_cycle or b.done_cycle >= cycle):
            if b.arid != 17:
                stages.add(read_stage(b.arid))
    if any(cycle - 2000 <= c <= cycle for c, _, _ in env.beat_log[-2000:]):
        stages.add("acquisition")
    for stage in ("acquisition", "pass 1", "pass 2"):
        if stage in stages:
            return stage
    # pass 1's cell map written and no pass-2 read yet: ego is running
    last_map = max((b.b_cycle for b in env.dram.write_history if b.awid == 1 and b.b_cycle), default=None)
    first_pass2 = [b.ar_cycle for b in env.dram.read_history if b.arid == 16 and b.ar_cycle > (last_map or 0)]
    if last_map is not None and not first_pass2 and cycle - last_map < 100_000:
        return "ego"
    return "idle"


def sample_axi(hits, env):
    for b in env.dram.write_history:
        if b.resp in (SLVERR, DECERR) and b.awid in WRITE_CLASSES:
            hits[f"{'SLVERR' if b.resp == SLVERR else 'DECERR'} on {WRITE_CLASSES[b.awid]}"] += 1
    for b in env.dram.read_history:
        if b.resp in (SLVERR, DECERR):
            hits[f"{'SLVERR' if b.resp == SLVERR else 'DECERR'} on {read_class(b.arid)}"] += 1

    # all 16 cube-read IDs in flight at once
    edges = []
    for b in env.dram.read_history:
        if b.arid < 16:
            edges.append((b.ar_cycle, 1))
            edges.append((b.done_cycle or float("inf"), -1))
    edges.sort(key=lambda e: (e[0], e[1]))
    level = 0
    for _, change in edges:
        level += change
        if level >= 16:
            hits["reorder buffer full"] += 1
            break


def sample_lost(hits, env):
    for burst in env.dram.withheld:
        if hasattr(burst, "awid"):
            if burst.awid == WID_RECORD:
                name = "record word 0 write" if burst.addr % 128 < 64 else "record body write"
            else:
                name = WRITE_CLASSES.get(burst.awid)
        else:
            name = read_class(burst.arid)
        if name:
            hits[f"lost response on {name}"] += 1


def sample(env):
    """Every bin this test reached, from its logs, records and last model."""
    hits = Counter({name: 0 for name in BINS})
    model = getattr(env, "model", None)
    sample_sizes(hits, env, model)
    sample_drops(hits, env)
    sample_chirps(hits, env, model)
    sample_health(hits, env)
    sample_alias(hits, model)
    sample_pose(hits, model)
    sample_registers(hits, env, model)
    sample_axi(hits, env)
    sample_lost(hits, env)
    unknown = set(hits) - set(BINS)
    if unknown:
        raise KeyError(f"functional coverage bins not declared: {sorted(unknown)}")
    return hits


_written = [0]


def write(env, name):
    """Write this test's hits to its own file under build/coverage/fcov."""
    if not ENABLED:
        return
    hits = sample(env)
    os.makedirs(OUT_DIR, exist_ok=True)
    path = os.path.join(OUT_DIR, f"{name}-{os.getpid()}-{_written[0]}.json")
    _written[0] += 1
    with open(path, "w") as handle:
        json.dump({"test": name, "bins": dict(hits)}, handle, indent=1)
