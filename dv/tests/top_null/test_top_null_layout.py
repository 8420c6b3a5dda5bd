# ============================================================================
# test_top_null_layout.py
# Nulling tests of ivm_top at the layout preset
# ============================================================================

import pathlib
import sys

import pytest

HERE = pathlib.Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

from test_top_null import cases, run_case  # noqa: E402


@pytest.mark.parametrize("case", cases("layout"))
def test_top_null_layout(case):
    run_case("layout", case)
