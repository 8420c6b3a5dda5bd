# ============================================================================
# conftest.py
# Import path of the calibration tests
# ============================================================================

import pathlib
import sys

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))
