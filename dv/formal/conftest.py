# =============================================================================
# conftest.py : markers of the formal proofs
# =============================================================================


def pytest_configure(config):
    config.addinivalue_line("markers", "long: proof run by make test-long (TDBS_LONG=1)")
