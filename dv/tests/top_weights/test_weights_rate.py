# ============================================================================
# test_weights_rate.py
# Weights-only rate at the full preset
# ============================================================================

import pytest

from test_top_weights import run_preset


def test_top_weights_throughput():
    run_preset("full", "throughput")


@pytest.mark.xfail(strict=True, reason="the weights-only build does not yet contain the "
                   "orthonormalizer and projection, so no neighbor row is kept")
def test_top_weights_throughput_nulls():
    run_preset("full", "throughput_nulls")
