# =============================================================================
# stages.py : stage times of kept frames from the AXI logs
# =============================================================================

import json
import os
from dataclasses import asdict, dataclass

from .checks import WID_CMAP, WID_CUBE
from .env import TIME_BASE, TIME_STEP
from .host import GRID_BASE, GRID_STRIDE, IMAGE_BASE, IMAGE_STRIDE, LIST_BASE, LIST_STRIDE

RID_CMAP = 16
STAGES = ("acq", "pass1", "ego", "pass2")


@dataclass
class StageTimes:
    """Cycles of a frame's stage events as seen on the master port.

    The events themselves are internal. Each is taken from the bus cycle that
    bounds it: the frame end from T_LAST, the pass-1 start from the first cube
    AR, the pass-1 end from the last cell-map B and the ego result from the
    first cell-map AR. Each port cycle trails its event by a few cycles.
    """
    seq: int
    detections: int
    frame_end: int
    cube_last_b: int
    p1_start: int
    p1_end: int
    ego_end: int
    p2_end: int

    def times(self):
        return {
            "acq": self.cube_last_b - self.frame_end,
            "pass1": self.p1_end - self.p1_start,
            "ego": self.ego_end - self.p1_end,
            "pass2": self.p2_end - self.ego_end,
        }


def _in(addr, base, stride, index):
    return base + stride * index <= addr < base + stride * (index + 1)


def stage_times(env, bases):
    """StageTimes of every kept frame the host holds a record of, in order.

    Processing of one frame ends before the next frame's pass 1 starts, so
    each frame's processing traffic lies between the previous kept frame's
    last output B and its own.
    """
    writes = env.dram.write_history
    reads = env.dram.read_history
    found = []
    previous_end = -1
    for cap in env.host.captures:
        if cap.record["dropped"] or cap.descriptor is None:
            continue
        index = cap.index
        outputs = [w.b_cycle for w in writes if w.b_cycle and any(s for _, s in w.beats) and (
            _in(w.addr, IMAGE_BASE, IMAGE_STRIDE, index) or _in(w.addr, GRID_BASE, GRID_STRIDE, index)
            or _in(w.addr, LIST_BASE, LIST_STRIDE, index)) and w.aw_cycle > previous_end]
        if not outputs:
            continue
        p2_end = max(outputs)
        cube_reads = [r for r in reads if r.arid != RID_CMAP and any(b <= r.addr < b + 0x0100_0000 for b in bases)
                      and previous_end < r.ar_cycle <= p2_end]
        cmap_writes = [w for w in writes if w.awid == WID_CMAP and previous_end < w.aw_cycle <= p2_end]
        cmap_reads = [r for r in reads if r.arid == RID_CMAP and previous_end < r.ar_cycle <= p2_end]
        if not cube_reads or not cmap_writes or not cmap_reads:
            previous_end = p2_end
            continue
        p1_start = min(r.ar_cycle for r in cube_reads)
        bank = next(b for b in bases if b <= cube_reads[0].addr < b + 0x0100_0000)
        frame_end = (cap.record["t_last"] - TIME_BASE) // TIME_STEP
        cube = [w.b_cycle for w in writes if w.awid == WID_CUBE and bank <= w.addr < bank + 0x0100_0000
                and frame_end - 100_000 < w.aw_cycle < p1_start and w.b_cycle]
        found.append(StageTimes(
            seq=cap.record["seq"],
            detections=cap.record["det_count"],
            frame_end=frame_end,
            cube_last_b=max(cube) if cube else frame_end,
            p1_start=p1_start,
            p1_end=max(w.b_cycle for w in cmap_writes),
            ego_end=min(r.ar_cycle for r in cmap_reads),
            p2_end=p2_end))
        previous_end = p2_end
    return found


def save_stage_times(env, bases, name="stage_times.json"):
    """Note each kept frame's stage times and keep them beside the run's log."""
    found = stage_times(env, bases)
    for frame in found:
        env.note(f"frame {frame.seq} with {frame.detections} detections: stage times {frame.times()}")
    with open(os.path.join(os.getcwd(), name), "w") as out:
        json.dump([dict(asdict(f), times=f.times()) for f in found], out, indent=1)
    return found
