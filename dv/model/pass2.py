# =============================================================================
# pass2.py : ego, mapper and grid arithmetic
# =============================================================================

# Section 9 of the interface specification is not written yet, so the model
# raises here and the tests that need it are listed as expected failures.
SPEC_READY = False


class NotSpecified(NotImplementedError):
    pass


def ego(cfg, detections, can):
    raise NotSpecified("interface specification section 9 (ego) is not written")


def dbsm(cfg, cellmap, ego_result):
    raise NotSpecified("interface specification section 9 (mapper) is not written")


def grid(cfg, polar, ego_result, state):
    raise NotSpecified("interface specification section 9 (grid) is not written")


def arcsine(x):
    raise NotSpecified("interface specification section 9 (arcsine) is not written")
