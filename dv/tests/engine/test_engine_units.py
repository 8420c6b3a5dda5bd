# ============================================================================
# test_engine_units.py
# Vector engine, load and Gram runs of the engine bench
# ============================================================================

import pathlib
import sys

import pytest

HERE = pathlib.Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import test_weight_engine as bench  # noqa: E402


# Kept in its own file so that the parallel test run places it beside the engine runs
@pytest.mark.parametrize("preset", ["full", "layout"])
@pytest.mark.parametrize("unit", sorted(bench.UNIT_RUNS))
def test_engine_unit(unit, preset):
    bench.run_unit(unit, preset)
