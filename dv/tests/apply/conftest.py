# ============================================================================
# conftest.py
# Import path of the apply array tests
# ============================================================================

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
