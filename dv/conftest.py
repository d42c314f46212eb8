# =============================================================================
# conftest.py : how make test spreads tests over pytest-xdist workers
# =============================================================================

import pytest

TOP = "dv/tb/"


def pytest_collection_modifyitems(config, items):
    # Unit tests of one file share a build folder, so they stay on one worker.
    # Top-level cases share one locked build and are spread one by one, the
    # top level first because its cases are the longest.
    for item in items:
        path = item.nodeid.split("::")[0]
        group = item.nodeid if path.startswith(TOP) else path
        item.add_marker(pytest.mark.xdist_group(group))
    items.sort(key=lambda item: not item.nodeid.startswith(TOP))
