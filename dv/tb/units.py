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
