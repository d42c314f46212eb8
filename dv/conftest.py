# =============================================================================
# conftest.py : how make test spreads tests over pytest-xdist workers
# =============================================================================

import pytest

TOP = "dv/tb/"

# Slowest top-level cases, longest first, from measured run times
LONGEST = (
    "late_first_512x256x3",
    "test_pose_grid_aligned",
    "test_stress_soft_reset_early",
    "test_stress_soft_reset_late",
    "test_stress_random_configs",
    "test_stress_hard_reset_early",
    "test_stress_hard_reset_late",
    "test_mode_change",
    "test_pose_fast_yaw_stale",
    "test_ego_queue_yaw_stale",
    "test_probe_illegal_sizes",
    "test_probe_edge_values",
    "road_128x64x3",
    "test_watchdog_boundary",
    "test_record_conservation",
    "test_ego_stale_can",
    "half_pair_repeat_256x32x2",
    "test_ego_turn_yaw_stale",
    "test_pose_none_restart",
    "test_probe_irq_race",
    "test_probe_soft_reset_streaming",
    "test_data_errors[pass2]",
    "test_busy_discard",
    "test_probe_size_sweep",
    "clip_dc_512x32x1",
    "test_probe_ring_of_one",
    "test_ego_jam_stale",
    "test_probe_size_shrink",
    "road_200x33x2",
    "missing_dup_back_300x32x1",
    "stale_can_128x32x2",
)

# Slowest unit test files, longest first, from measured run times
LONGEST_UNITS = (
    "dv/units/p1/test_p1_flush_ready.py",
    "dv/units/cube/test_cube.py",
    "dv/units/dbsm/test_dbsm.py",
    "dv/units/dbf/test_dbf.py",
    "dv/units/ego/test_ego.py",
    "dv/units/p1/test_p1.py",
    "dv/units/itfm/test_itfm_front.py",
    "dv/units/grid/test_grid.py",
    "dv/units/itfm/test_itfm_target.py",
    "dv/units/rfft/test_rfft.py",
    "dv/common/test_ram.py",
    "dv/units/itfm/test_itfm_mitig.py",
    "dv/units/dma/test_dma_flush_hold.py",
    "dv/units/cfar/test_cfar.py",
    "dv/common/test_stream.py",
    "dv/units/ctl/test_ctl.py",
    "dv/units/itfm/test_itfm.py",
)


def rank(item):
    return next((n for n, name in enumerate(LONGEST) if name in item.nodeid), len(LONGEST))


def rank_unit(group):
    return LONGEST_UNITS.index(group) if group in LONGEST_UNITS else len(LONGEST_UNITS)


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
    # workers are not all waiting for the top-level build at the start. Unit
    # files also go longest first, so that no long one starts near the end.
    # Workers take groups in this order with --no-loadscope-reorder.
    top = sorted((g for g in groups if g.startswith(TOP)), key=lambda g: rank(groups[g][0]))
    units = sorted((g for g in groups if not g.startswith(TOP)), key=rank_unit)
    order = []
    for n in range(max(len(top), len(units))):
        order += [top[n]] if n < len(top) else []
        order += [units[n]] if n < len(units) else []
    items[:] = [item for group in order for item in groups[group]]
