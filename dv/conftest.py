# =============================================================================
# conftest.py : how make test spreads tests over pytest-xdist workers
# =============================================================================

import pytest

TOP = "dv/tb/"

# Slowest top-level cases, longest first, from measured run times
LONGEST = (
    "late_first_512x256x3",
    "test_mode_change",
    "test_pose_grid_aligned",
    "test_pose_fast_yaw_stale",
    "test_watchdog_boundary",
    "road_128x64x3",
    "test_record_conservation",
    "test_busy_discard",
    "road_200x33x2",
    "stale_can_128x32x2",
    "road_128x32x1",
    "clip_dc_512x32x1",
)


def rank(item):
    return next((n for n, name in enumerate(LONGEST) if name in item.nodeid), len(LONGEST))


def pytest_collection_modifyitems(config, items):
    # Unit tests of one file share a build folder, so they stay on one worker.
    # Top-level cases share one locked build and are spread one by one.
    groups = {}
    for item in items:
        path = item.nodeid.split("::")[0]
        group = item.nodeid if path.startswith(TOP) else path
        item.add_marker(pytest.mark.xdist_group(group))
        groups.setdefault(group, []).append(item)

    # Longest top-level cases first, each followed by a unit file, so that the
    # workers are not all waiting for the top-level build at the start. Workers
    # take groups in this order with --no-loadscope-reorder.
    top = sorted((g for g in groups if g.startswith(TOP)), key=lambda g: rank(groups[g][0]))
    units = [g for g in groups if not g.startswith(TOP)]
    order = []
    for n in range(max(len(top), len(units))):
        order += [top[n]] if n < len(top) else []
        order += [units[n]] if n < len(units) else []
    items[:] = [item for group in order for item in groups[group]]
