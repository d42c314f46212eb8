# =============================================================================
# conftest.py : marker for the top-level cases kept out of CI
# =============================================================================

LONG_PREFIX = "long case"


def pytest_configure(config):
    config.addinivalue_line("markers", "long: top-level case run by make test-long (TDBS_LONG=1)")


def pytest_collection_modifyitems(config, items):
    # cases marked by units.long_case carry the reason; -m long selects them
    for item in items:
        for mark in item.iter_markers("skipif"):
            if str(mark.kwargs.get("reason", "")).startswith(LONG_PREFIX):
                item.add_marker("long")
                break
