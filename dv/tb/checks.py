# =============================================================================
# checks.py : compare the simulated block with the model
# =============================================================================

import numpy as np

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.model.cube import cube_read
from dv.model.pass1 import pass1
from dv.model.records import compare_record
from dv.model.top import TopModel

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


def split_cube_writes(env, model, kept):
    """Assign the cube writer's bursts to frames in order. Every frame that acquired
    writes the pairs known before its end or drop (section 7.4); a frame dropped
    during acquisition takes what the others leave."""
    bursts = frame_writes(env, WID_CUBE)
    out = {}
    acquired = [f for f in model.started() if f.acquiring or f.drop == ing.DROP_DESC_ERROR]
    by_seq = {f.seq: f for f in acquired + list(kept)} if kept else {}
    order = [by_seq[seq] for seq in sorted(by_seq)]
    partial = {f.seq for f in order if f.drop in PARTIAL_CUBE}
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
def check_cellmap(env, model, report, frames=None):
    kept = frames if frames is not None else model.kept()
    bursts = frame_writes(env, WID_CMAP)
    pos = 0
    for frame in kept:
        p1 = frame.expect_pass1()
        expected = p1.cellmap_bytes()
        need = len(expected)
        got = bytearray(need)
        filled = 0
        while filled < need and pos < len(bursts):
            burst = bursts[pos]
            offset = burst.addr - frame.cfg.cmap_base
            data = burst_bytes(burst)
            if offset < 0 or offset + len(data) > need:
                report.fail(f"frame {frame.seq}: cell-map write at {burst.addr:#x} outside the map")
                break
            got[offset:offset + len(data)] = data
            filled += len(data)
            pos += 1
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
    for cycle, addr, data, want, got in getattr(model, "reg_mismatch", []):
        report.fail(f"register write {addr:#06x} <- {data:#x} at cycle {cycle}: resp {got}, expected {want}")


def drop_name(code):
    names = {v: k for k, v in vars(ing).items() if k.startswith("DROP_")}
    return names.get(code, str(code))
