# =============================================================================
# test_block_pin_check.py : the block-pin check fails on a wrong list
# =============================================================================
"""syn/block_pin_check.py on two wrong copies of the block-pin list.

The top makes the chirp start of tdbs_ctl from i_s_axis_tvalid,
o_s_axis_tready and a bit of i_s_axis_tuser in one gate, and gives
tdbs_ctl a frame start that leaves tdbs_ingest from a flop. A list without
the first, or with the second, must fail the check and name the port.
"""

import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PINS = ROOT / "syn" / "block_pins.tcl"


def run_check(pins, work):
    for tool in ("yosys", "tclsh"):
        assert shutil.which(tool), f"{tool} not found"
    return subprocess.run(
        [sys.executable, str(ROOT / "syn" / "block_pin_check.py"), "yosys",
         str(ROOT / "rtl" / "tdbs_syn.f"), str(pins), str(work)],
        cwd=ROOT, capture_output=True, text=True, timeout=600)


def test_wrong_list_fails(tmp_path):
    text = PINS.read_text()
    wrong = re.sub(r"\bi_chirp_start\b", "i_frame_start", text)
    assert wrong != text
    pins = tmp_path / "block_pins.tcl"
    pins.write_text(wrong)

    out = run_check(pins, tmp_path / "work")
    assert out.returncode == 1, out.stdout + out.stderr
    assert ("tdbs_ctl.i_chirp_start is driven from a block pin with no flop between "
            "but is not listed") in out.stderr
    assert "tdbs_ctl.i_frame_start is listed but no block pin reaches it" in out.stderr
    assert len(out.stderr.strip().splitlines()) == 2, out.stderr
