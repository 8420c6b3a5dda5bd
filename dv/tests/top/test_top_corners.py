# ============================================================================
# test_top_corners.py
# Late and passed slots that are still open
# ============================================================================

import pathlib
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402

from model.control import DL, UL  # noqa: E402
from top_bench import TopBench  # noqa: E402


def served_by(decision, slot):
    assert not decision.zero and decision.serving_slot == slot, \
        f"{decision} should carry the weights of slot {slot}"


async def ready_slot(bench, plan):
    await bench.push_slot(plan)
    await bench.send_estimates(plan)
    await bench.wait_complete(plan.slot)


async def open_slot(bench, plan):
    """First range of the slot without end of slot, its estimates all sent, so
    the bank stays writing until the slot is closed."""
    await bench.push(bench.descriptor(plan, 0, 0))
    bench.send_group(plan, 0)
    await bench.env.chan_source.wait_idle()
    await bench.env.core_cycles(3000)
    assert bench.model.open_slot == plan.slot, f"slot {plan.slot} is not the open slot"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def late_open_slot(dut):
    """The first symbol of a slot arrives while its slot is still open, so the
    slot is declared late with its bank in the writing state and abandoned.
    The rest of the slot is rejected and the next slot runs as usual."""
    bench = TopBench(dut, seed=31, group_active=2)
    await bench.start()
    n = 60
    plans = [bench.plan(n + index, 1, 1) for index in range(3)]
    await ready_slot(bench, plans[0])
    served_by(await bench.symbol(DL, n), n)

    await open_slot(bench, plans[1])
    decision = await bench.symbol(DL, n + 1)
    assert decision.late, f"{decision} was not declared late"
    served_by(decision, n)

    # The closing range of n+1 comes after its first symbol
    await bench.push(bench.descriptor(plans[1], 1, 1, eos=True))
    await bench.env.core_cycles(50)
    assert bench.model.regs.counters["CNT_DESC_REJECT"] == 1
    served_by(await bench.symbol(UL, n), n)
    served_by(await bench.symbol(UL, n + 1), n)

    await ready_slot(bench, plans[2])
    for direction in (DL, UL):
        decision = await bench.symbol(direction, n + 2)
        assert not decision.late
        served_by(decision, n + 2)
    assert bench.model.regs.counters["CNT_LATE_JOB"] == 1
    await bench.check_error_registers()


@cocotb.test()
async def passed_open_slot(dut):
    """Both streams begin a later slot while the open slot is still being
    written, so its bank is abandoned without an error and the slot closed.
    The later slot has no descriptor yet and is declared late."""
    bench = TopBench(dut, seed=32, group_active=2)
    await bench.start()
    n = 140
    plans = [bench.plan(n + index, 1, 1) for index in range(4)]
    await ready_slot(bench, plans[0])
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, n), n)

    await open_slot(bench, plans[1])
    decision = await bench.symbol(DL, n + 2)
    assert decision.late, f"{decision} was not declared late"
    served_by(decision, n)
    decision = await bench.symbol(UL, n + 2)
    assert not decision.late
    served_by(decision, n)
    await bench.env.core_cycles(50)
    assert bench.model.slot(n + 1).bank is None, f"slot {n + 1} kept its bank"

    # Both later descriptors of the passed slot are rejected
    await bench.push(bench.descriptor(plans[1], 1, 1, eos=True))
    await bench.push(bench.descriptor(plans[2], 0, 1, eos=True))
    await bench.env.core_cycles(50)
    assert bench.model.regs.counters["CNT_DESC_REJECT"] == 2

    await ready_slot(bench, plans[3])
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, n + 3), n + 3)
    assert bench.model.regs.counters["CNT_LATE_JOB"] == 1
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["late_open_slot", "passed_open_slot"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_top_corners(case):
    from common import runner
    runner.run("ivm_top", "test_top_corners", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)
