# ============================================================================
# test_top_null_rate.py
# Engine rate with eight nulls on ivm_top
# ============================================================================

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

from test_top_null import run_case  # noqa: E402


# Kept in a file of its own, so that a parallel run gives it a worker of its own
def test_top_null_rate():
    run_case("full", "engine_rate")
