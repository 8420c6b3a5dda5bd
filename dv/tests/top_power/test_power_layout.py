# ============================================================================
# test_power_layout.py
# Power tests at the layout preset
# ============================================================================

import pytest

from test_top_power import run_preset


def test_top_power_layout():
    run_preset("layout", ["weight_store_selects"])


def test_top_power_layout_counters():
    run_preset("layout", ["counter_clear"])


def test_top_power_layout_idle():
    run_preset("layout", ["idle_enables"])


@pytest.mark.xfail(strict=True, reason="the layout preset has two columns, so 4 layers take two "
                   "passes: column gate enable duty 13.3% downlink, 13.5% uplink and 13.6% "
                   "in TDD operation, above the 12% requirement (Interface Specification, "
                   "section 7.10.4)")
def test_top_power_layout_duty():
    run_preset("layout", ["column_duty"])
