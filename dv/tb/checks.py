# =============================================================================
# checks.py : compare the simulated block with the model
# =============================================================================

import numpy as np

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.model.cube import cube_read
from dv.model.pass1 import pass1
from dv.model.records import compare_record
from dv.model.top import EGO_START_SLACK, STAGE_PASS1, TopModel

WID_CUBE = 0
WID_CMAP = 1
WID_IMAGE = 2
WID_GRID = 3
WID_LIST = 4
WID_RECORD = 5


class Report:
    def __init__(self, env):
        self.env = env
        self.lines = []

    def fail(self, text):
        self.lines.append(text)
        self.env.fail(text)

    def ok(self):
        return not self.lines


def frame_writes(env, awid):
    """Write bursts of one ID, in AW order, with all-strobe-off drains removed."""
    return [b for b in env.dram.write_log if b.awid == awid and any(s for _, s in b.beats)]


def burst_bytes(burst):
    return b"".join(d for d, _ in burst.beats)


# =============================================================================
# Records
# =============================================================================
def check_records(env, model: TopModel, report, frames=None):
    """One record per started frame, in ring order, with the expected fields."""
    captures = {}
    for cap in env.host.captures:
        seq = cap.record["seq"]
        if seq in captures:
            report.fail(f"record of frame {seq} handed back twice")
        captures[seq] = cap
    started = frames if frames is not None else model.started()
    seqs = [f.seq for f in started]
    extra = sorted(set(captures) - set(f.seq for f in model.started()))
    if extra:
        report.fail(f"records for frames the model never started: {extra}")
    order = [c.record["seq"] for c in env.host.captures]
    if order != sorted(order):
        report.fail(f"records out of sequence order: {order}")
    for frame in started:
        cap = captures.get(frame.seq)
        if cap is None:
            report.fail(f"frame {frame.seq} started at cycle {frame.start_cycle} has no record")
            continue
        if frame.desc_index is not None and cap.index != frame.desc_index:
            report.fail(f"frame {frame.seq}: record in descriptor {cap.index}, expected {frame.desc_index}")
        expected = frame.expect_record()
        bad = compare_record(expected, cap.desc)
        for name, want, got in bad:
            report.fail(f"frame {frame.seq} record {name}: expected {want:#x} seen {got:#x}"
                        if isinstance(want, int) and isinstance(got, int) else
                        f"frame {frame.seq} record {name}: expected {want} seen {got}")
    return seqs


def check_record_order(env, report):
    """Body B before word 0, word 0 of descriptor i before i+1, data B before body."""
    records = [b for b in env.dram.write_log if b.awid == WID_RECORD]
    last_word0 = -1
    body_b = {}
    for burst in records:
        desc = burst.addr & ~0x7F
        if burst.addr & 0x7F:
            body_b[desc] = burst.b_cycle
        else:
            if burst.beats[0][1] != 0x000F:
                report.fail(f"record word 0 at {burst.addr:#x} with strobes {burst.beats[0][1]:#06x}")
            if desc not in body_b or body_b[desc] == 0 or burst.aw_cycle <= body_b[desc]:
                report.fail(f"record word 0 at {burst.addr:#x} issued before the body's B response")
            if burst.aw_cycle < last_word0:
                report.fail("record word 0 writes out of order")
            last_word0 = burst.aw_cycle


# =============================================================================
# Cube
# =============================================================================
# Drops after which the number of pairs written is not known (a watchdog or AXI
# error can end the acquisition drain)
PARTIAL_CUBE = (ing.DROP_INPUT_OVERFLOW, ing.DROP_DESC_ERROR, ing.DROP_WATCHDOG, ing.DROP_AXI_ERROR)


def partial_cube(frame):
    """A frame whose cube may be cut short: a watchdog drop in pass 1 or later
    comes after the frame's last cube write response (section 5.8)."""
    if frame.drop == ing.DROP_WATCHDOG and frame.drop_stage is not None and frame.drop_stage >= STAGE_PASS1:
        return False
    return frame.drop in PARTIAL_CUBE


def split_cube_writes(env, model, kept):
    """Assign the cube writer's bursts to frames in order. Every frame that acquired
    writes the pairs known before its end or drop (section 7.4); a frame dropped
    during acquisition takes what the others leave."""
    bursts = frame_writes(env, WID_CUBE)
    out = {}
    acquired = [f for f in model.started() if f.acquiring or f.drop == ing.DROP_DESC_ERROR]
    by_seq = {f.seq: f for f in acquired + list(kept)}
    order = [by_seq[seq] for seq in sorted(by_seq)]
    partial = {f.seq for f in order if f.drop in PARTIAL_CUBE}
    if len(partial) > 1:
        # several drops: only those in acquisition can have cut their cube short
        partial = {f.seq for f in order if partial_cube(f)}
    known = sum(len(f.expect_cube(0)) for f in order if f.seq not in partial)
    spare = len(bursts) - known
    if len(partial) > 1:
        env.fail(f"{len(partial)} frames dropped during acquisition: their cube bursts cannot be told apart")
    pos = 0
    for frame in order:
        n = max(0, spare) if frame.seq in partial else len(frame.expect_cube(0))
        out[frame.seq] = bursts[pos:pos + n]
        pos += n
    return out, bursts[pos:]


def cube_diff_summary(cfg, base, expected, seen, wrong, limit=12):
    """Which chirps and RX the differing cube beats belong to."""
    hits = {}
    for addr in wrong:
        burst = (addr - base) // 256
        pair8 = burst % 8
        rest = burst // 8
        t = rest % cfg.n_tx
        rest //= cfg.n_tx
        group = rest % cfg.groups
        for beat in range(16):
            e = expected[addr][16 * beat:16 * beat + 16]
            g = seen[addr][16 * beat:16 * beat + 16]
            if e == g:
                continue
            loop = group * 16 + pair8 * 2 + beat // 8
            for rx in range(4):
                if e[4 * rx:4 * rx + 4] != g[4 * rx:4 * rx + 4]:
                    hits[(loop, t, rx)] = hits.get((loop, t, rx), 0) + 1
    items = sorted(hits.items())
    return ", ".join(f"{k}:{v}" for k, v in items[:limit]) + (" ..." if len(items) > limit else "")


def rebase_pass1(frame, base, seen):
    """Take pass 1's expectation from the cube the block really wrote, so later
    units are still checked bit for bit when an earlier one differs."""
    cfg = frame.cfg
    n_pairs = cfg.n_l_even // 2
    words = np.zeros((cfg.n_l_even, cfg.n_tx, 4, cfg.n_r), dtype=np.int64)
    for pair in range(n_pairs):
        for t in range(cfg.n_tx):
            for col in range(cfg.n_r // 8):
                from dv.model.cube import cube_addr
                addr = cube_addr(cfg, base, col * 8, 2 * pair, t)
                if addr not in seen:
                    continue
                block = np.frombuffer(seen[addr], dtype="<u4").reshape(2, 8, 4).astype(np.int64)
                for parity in range(2):
                    words[2 * pair + parity, t, :, col * 8:col * 8 + 8] = block[parity].T
    re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    cre, cim = cube_read(cfg, re, im, frame.received)
    frame._expect["pass1"] = pass1(cfg, cre, cim)
    frame._expect.pop("pass2", None)
    frame.rebased = "cube"


def check_cube(env, model, report, bases, frames=None):
    """Every kept frame's cube bursts equal the model's, none lost or duplicated."""
    kept = frames if frames is not None else model.kept()
    assigned, rest = split_cube_writes(env, model, kept)
    for frame in kept:
        got = assigned[frame.seq]
        if not got:
            report.fail(f"frame {frame.seq}: no cube writes")
            continue
        base = None
        for candidate in bases:
            if candidate <= got[0].addr < candidate + frame.cfg.cube_bytes:
                base = candidate
        if base is None:
            report.fail(f"frame {frame.seq}: cube write at {got[0].addr:#x} outside both buffers")
            continue
        expected = frame.expect_cube(base)
        seen = {}
        for burst in got:
            if burst.addr in seen:
                report.fail(f"frame {frame.seq}: cube burst {burst.addr:#x} written twice")
            seen[burst.addr] = burst_bytes(burst)
        missing = sorted(set(expected) - set(seen))
        extra = sorted(set(seen) - set(expected))
        if missing:
            report.fail(f"frame {frame.seq}: {len(missing)} cube bursts not written, first {missing[0]:#x}")
        if extra:
            report.fail(f"frame {frame.seq}: {len(extra)} unexpected cube bursts, first {extra[0]:#x}")
        wrong = [a for a in expected if a in seen and seen[a] != expected[a]]
        if (wrong or missing) and not extra:
            rebase_pass1(frame, base, seen)
        if wrong:
            report.fail(f"frame {frame.seq}: differing cube beats by (loop, tx, rx): "
                        f"{cube_diff_summary(frame.cfg, base, expected, seen, wrong)}")
            a = wrong[0]
            diff = next(i for i in range(256) if seen[a][i] != expected[a][i])
            report.fail(f"frame {frame.seq}: {len(wrong)} cube bursts differ, first {a:#x} byte {diff} "
                        f"expected {expected[a][diff & ~3:(diff & ~3) + 4].hex()} "
                        f"seen {seen[a][diff & ~3:(diff & ~3) + 4].hex()}")
    if rest:
        report.fail(f"{len(rest)} cube bursts beyond the kept frames")


# =============================================================================
# Pass 1 and pass 2 outputs
# =============================================================================
def output_spans(frame):
    """Image, grid and list buffers of a frame's descriptor, by write ID."""
    d = frame.descriptor
    if d is None:
        return {}
    spans = {WID_IMAGE: (d.image_addr, 1280 * frame.cfg.n_r), WID_GRID: (d.grid_addr, 512 * 256)}
    if d.list_cap:
        spans[WID_LIST] = (d.list_addr, 16 * d.list_cap)
    return spans


def frame_outputs(env, frame, captures=None):
    """A collected frame's image, grid and list bursts, found by its descriptor's
    buffers between the host's previous collection from that descriptor and its
    own. None when the frame has no record or no descriptor."""
    if captures is None:
        captures = {c.record["seq"]: c for c in env.host.captures}
    cap = captures.get(frame.seq)
    spans = output_spans(frame)
    if cap is None or not spans:
        return None
    since = max((c.cycle for c in env.host.captures if c.index == cap.index and c.cycle < cap.cycle), default=-1)
    return [b for b in env.dram.write_log
            if b.awid in spans and since < b.aw_cycle <= cap.cycle
            and spans[b.awid][0] <= b.addr < spans[b.awid][0] + spans[b.awid][1]
            and any(s for _, s in b.beats)]


def split_cellmap_writes(env, model, kept):
    """Assign the cell-map writer's bursts to kept frames by the frame's buffer
    and its pass-2 writes, not by order.

    Pass 2 of a frame starts after its last cell-map B, and the next frame's
    pass 1 starts after its processing has ended (interface specification,
    section 5.8), so a kept frame's cell map is the last bursts before its own
    first image, grid or list write. Bursts left over belong to frames dropped
    in processing. Returns ({seq: bursts}, {seq: burst indices}, bursts)."""
    start = env.reset_log[-1] if env.reset_log else -1
    bursts = [b for b in frame_writes(env, WID_CMAP) if b.aw_cycle > start]
    captures = {c.record["seq"]: c for c in env.host.captures}
    used = set()
    out, where = {}, {}
    for frame in sorted(kept, key=lambda f: f.seq):
        need = frame.cfg.n_r * frame.cfg.n_d * 4
        outputs = frame_outputs(env, frame, captures)
        if outputs:
            bound = min(b.aw_cycle for b in outputs)
            candidates = [i for i, b in enumerate(bursts) if i not in used and b.aw_cycle < bound]
            picked, filled = [], 0
            for i in reversed(candidates):
                if filled >= need:
                    break
                picked.insert(0, i)
                filled += 16 * len(bursts[i].beats)
        else:
            # no pass-2 writes to bound it: the bursts that follow the previous kept frame's
            later = max((i for seq in where for i in where[seq] if seq < frame.seq), default=-1)
            picked, filled = [], 0
            for i in range(later + 1, len(bursts)):
                if filled >= need:
                    break
                if i not in used:
                    picked.append(i)
                    filled += 16 * len(bursts[i].beats)
        used.update(picked)
        where[frame.seq] = picked
        out[frame.seq] = [bursts[i] for i in picked]
    return out, where, bursts


def ego_start_cycles(env, model, kept=None):
    """Each kept frame's ego start as seen on the port: its last cell-map B
    response, which ends pass 1 (section 5.8)."""
    kept = model.kept() if kept is None else kept
    out, _, _ = split_cellmap_writes(env, model, kept)
    return {seq: max(b.b_cycle for b in got) + 1 for seq, got in out.items() if got and all(b.b_cycle for b in got)}


def check_cellmap(env, model, report, frames=None):
    kept = frames if frames is not None else model.kept()
    assigned, where, bursts = split_cellmap_writes(env, model, kept)
    for frame in kept:
        p1 = frame.expect_pass1()
        expected = p1.cellmap_bytes()
        need = len(expected)
        got = bytearray(need)
        filled = 0
        for burst in assigned[frame.seq]:
            offset = burst.addr - frame.cfg.cmap_base
            data = burst_bytes(burst)
            if offset < 0 or offset + len(data) > need:
                report.fail(f"frame {frame.seq}: cell-map write at {burst.addr:#x} outside the map")
                break
            got[offset:offset + len(data)] = data
            filled += len(data)
        if filled != need:
            report.fail(f"frame {frame.seq}: cell map {filled} of {need} bytes written")
            continue
        if bytes(got) != expected:
            exp = np.frombuffer(expected, dtype="<u4")
            seen = np.frombuffer(bytes(got), dtype="<u4")
            idx = int(np.flatnonzero(exp != seen)[0])
            n_d = frame.cfg.n_d
            report.fail(f"frame {frame.seq}: {int((exp != seen).sum())} cell words differ, first "
                        f"(r {idx // n_d}, d {idx % n_d}) expected {int(exp[idx]):#010x} seen {int(seen[idx]):#010x}")

    # bursts of no kept frame need a frame that acquired and is not checked here
    checked = {f.seq for f in kept}
    others = [f for f in model.started() if f.acquiring and f.seq not in checked]
    owner = sorted((i, seq) for seq, idx in where.items() for i in idx)
    taken = {i for i, _ in owner}
    for i, burst in enumerate(bursts):
        if i in taken:
            continue
        before = max((seq for j, seq in owner if j < i), default=-1)
        after = min((seq for j, seq in owner if j > i), default=1 << 40)
        hosts = [f for f in others if before < f.seq < after]
        if not hosts:
            report.fail(f"cell-map burst {burst.addr:#x} at cycle {burst.aw_cycle} belongs to no frame "
                        f"between frames {before} and {after}")
            break
        if not any(f.cfg.cmap_base <= burst.addr < f.cfg.cmap_base + 4 * f.cfg.n_r * f.cfg.n_d for f in hosts):
            report.fail(f"cell-map burst {burst.addr:#x} at cycle {burst.aw_cycle} outside the cell map of "
                        f"frames {[f.seq for f in hosts]}")
            break


def check_output_order(env, model, report, frames=None):
    """Every image, grid and list write of a kept frame has its B response before
    the frame's record body is issued (section 5.5)."""
    kept = frames if frames is not None else model.kept()
    captures = {c.record["seq"]: c for c in env.host.captures}
    base = env.host.ring_base
    for frame in kept:
        cap = captures.get(frame.seq)
        outputs = frame_outputs(env, frame, captures)
        if cap is None or outputs is None:
            continue
        body = [b for b in env.dram.write_log if b.awid == WID_RECORD and b.aw_cycle <= cap.cycle
                and b.addr & ~0x7F == base + 128 * cap.index and b.addr & 0x7F]
        if not body:
            continue
        issued = max(b.aw_cycle for b in body)
        late = [b for b in outputs if not b.b_cycle or b.b_cycle >= issued]
        if late:
            report.fail(f"frame {frame.seq}: {len(late)} output bursts answered after the record body was "
                        f"issued, first {late[0].addr:#x}")


def check_outputs(env, model, report, frames=None):
    """Image, grid and target list of every kept frame."""
    kept = frames if frames is not None else model.kept()
    model.expect_pass2()
    captures = {c.record["seq"]: c for c in env.host.captures}
    for frame in kept:
        cap = captures.get(frame.seq)
        if cap is None or cap.record["dropped"]:
            continue
        out = frame._expect["pass2"]
        image = p2.image_bytes(out["map"].image)
        if cap.image[:len(image)] != image:
            exp = np.frombuffer(image, dtype="<u2").reshape(-1, 640)
            seen = np.frombuffer(cap.image[:len(image)], dtype="<u2").reshape(-1, 640)
            r, j = np.argwhere(exp != seen)[0]
            report.fail(f"frame {frame.seq}: {int((exp != seen).sum())} image pixels differ, first row {r} "
                        f"pixel {j} expected {exp[r, j]:#06x} seen {seen[r, j]:#06x}")
        grid = p2.grid_bytes(out["grid"])
        if cap.grid != grid:
            exp = np.frombuffer(grid, dtype="<u2").reshape(256, 256)
            seen = np.frombuffer(cap.grid, dtype="<u2").reshape(256, 256)
            y, x = np.argwhere(exp != seen)[0]
            report.fail(f"frame {frame.seq}: {int((exp != seen).sum())} grid cells differ, first row {y} "
                        f"column {x} expected {exp[y, x]:#06x} seen {seen[y, x]:#06x}")
        cap_n = frame.descriptor.list_cap if frame.descriptor else 0
        entries = out["map"].entries[:cap_n]
        want = b"".join(entries)
        if cap.list != want:
            n = min(len(cap.list), len(want)) // 16
            first = next((i for i in range(n) if cap.list[16 * i:16 * i + 16] != want[16 * i:16 * i + 16]), n)
            report.fail(f"frame {frame.seq}: list differs at entry {first} of {len(entries)} "
                        f"(seen {len(cap.list) // 16})")


def check_all(env, model, report, bases, cube=True, cellmap=True, outputs=True, frames=None):
    if cube:
        check_cube(env, model, report, bases, frames)
    if cellmap:
        check_cellmap(env, model, report, frames)
    if outputs:
        model.expect_pass2()
    check_records(env, model, report, frames)
    check_record_order(env, report)
    if outputs:
        check_outputs(env, model, report, frames)
        check_output_order(env, model, report, frames)
    for seq in sorted(set(getattr(model, "can_ambiguous", []))):
        report.fail(f"frame {seq}: a CAN write within {EGO_START_SLACK} cycles of the ego start, "
                    f"so the expected sample is not known")
    for cycle, addr, data, want, got in getattr(model, "reg_mismatch", []):
        report.fail(f"register write {addr:#06x} <- {data:#x} at cycle {cycle}: resp {got}, expected {want}")


def drop_name(code):
    names = {v: k for k, v in vars(ing).items() if k.startswith("DROP_")}
    return names.get(code, str(code))
