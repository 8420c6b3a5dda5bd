# ============================================================================
# test_engine_layout.py
# Top-level numerics tests at the layout preset
# ============================================================================

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import test_engine as top  # noqa: E402


# Kept in its own file so that the parallel test run places it beside the full preset
def test_engine_layout():
    top.run_preset("layout")
