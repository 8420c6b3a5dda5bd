# ============================================================================
# conftest.py
# Markers and run order shared by every testbench
# ============================================================================

import csv
import pathlib

DURATIONS = pathlib.Path(__file__).with_name("durations.csv")


def pytest_configure(config):
    config.addinivalue_line(
        "markers", "long: extra random seeds, run by make test-long and not by make test")


# The longest files start first, so that the workers finish together. A file
# keeps its own case order, and a file without a recorded time counts as the
# longest, because it is new.
def pytest_collection_modifyitems(session, config, items):
    if not DURATIONS.exists():
        return
    with DURATIONS.open() as handle:
        seconds = {row["file"]: float(row["seconds"]) for row in csv.DictReader(handle)}
    position = {id(item): index for index, item in enumerate(items)}
    items.sort(key=lambda item: (-seconds.get(item.nodeid.split("::")[0], float("inf")),
                                 position[id(item)]))
