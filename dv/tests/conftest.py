# ============================================================================
# conftest.py
# Markers shared by every testbench
# ============================================================================


def pytest_configure(config):
    config.addinivalue_line(
        "markers", "long: extra random seeds, run by make test-long and not by make test")
