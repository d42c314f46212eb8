# =============================================================================
# units.py : which RTL units a top-level test needs
# =============================================================================

import os

import pytest

UNITS = ("ingest", "itfm", "rfft", "cube", "dfft", "cfar", "dbf", "ego", "dbsm", "grid", "dma", "ctl")

# Units whose RTL has landed and runs at the top level. A test needing a unit
# outside this set is listed as an expected failure that names the unit.
# TDBS_LANDED=all (or a comma list) overrides it to run such tests anyway.
LANDED = set(UNITS)

# Known mismatches, each written up with inputs, expected and seen values. A test
# listed here runs and is reported as an expected failure until the issue is fixed.
KNOWN = {
    "frame_start_timing": "the frame start of a chirp start in cycle b takes a COMMIT or a RING_SETUP that "
                          "takes effect (the cycle before BVALID) in cycle b + 1, and refuses staged writes that "
                          "take effect in cycles b + 1 and b + 2, where section 5.1 gives a chirp start before a "
                          "CTRL write's cycle the old CTRL, as the block does for ENABLE (sections 4.2, 5.1, 5.2 "
                          "and 10)",
    "gap_edge": "a chirp start exactly CHIRP_GAP cycles after the last one is taken into the acquiring "
                "frame, where section 5.1 says a chirp start in cycle c + CHIRP_GAP or later finds the frame "
                "ended",
}

REGISTERS = ("ctl",)
ACQUISITION = ("ingest", "itfm", "rfft", "cube", "dma", "ctl")
PASS1 = ACQUISITION + ("dfft", "cfar", "dbf")
FULL = UNITS


def landed():
    value = os.environ.get("TDBS_LANDED")
    if value == "all":
        return set(UNITS)
    if value:
        return {u.strip() for u in value.split(",")}
    return set(LANDED)


def needs(*units):
    """Mark a pytest test with the units it needs."""
    flat = []
    for unit in units:
        flat.extend(unit if isinstance(unit, (tuple, list)) else [unit])
    missing = [u for u in flat if u not in landed()]
    if not missing:
        return lambda fn: fn
    names = ", ".join(f"tdbs_{u}" for u in missing)
    return pytest.mark.xfail(reason=f"unit not built yet: {names}", run=False, strict=False)


def long_case(reason):
    """Keep a slow case out of make test; make test-long sets TDBS_LONG=1 to run it."""
    return pytest.mark.skipif(not os.environ.get("TDBS_LONG"), reason=f"long case, run by make test-long: {reason}")


def known(*keys):
    reason = "; ".join(KNOWN[k] for k in keys)
    return pytest.mark.xfail(reason=f"known issue: {reason}", strict=False)
