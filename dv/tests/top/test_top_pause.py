# ============================================================================
# test_top_pause.py
# Slot number jumps on ivm_top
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

# The first slot sits just below the wrap, so every jump also crosses slot 255
FIRST_SLOT = 250


def served_by(decision, slot):
    assert not decision.zero and decision.serving_slot == slot and not decision.late, \
        f"{decision} should carry the weights of slot {slot}"


async def ready_slot(bench, plan):
    await bench.push_slot(plan)
    await bench.send_estimates(plan)
    await bench.wait_complete(plan.slot)


async def pause_run(dut, pause):
    bench = TopBench(dut, seed=60 + pause, group_active=2)
    await bench.start()
    near = FIRST_SLOT
    far = (near + pause) % 256

    # Both streams finish the near slot
    await ready_slot(bench, bench.plan(near, 2, 2))
    for direction in (DL, UL, DL, UL):
        served_by(await bench.symbol(direction, near), near)

    # Descriptors of the far slot, then its symbols
    plan = bench.plan(far, 1, 1, two_layers=True)
    await bench.push_slot(plan)
    accepted = bench.model.slot(far).bank is not None
    if accepted:
        await bench.send_estimates(plan)
        await bench.wait_complete(far)
    decisions = [await bench.symbol(direction, far) for direction in (DL, UL)]

    # The slot after that goes on as usual
    after = (far + 1) % 256
    await ready_slot(bench, bench.plan(after, 1, 1))
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, after), after)
    await bench.check_error_registers()
    return bench, accepted, decisions


@cocotb.test()
async def pause_63(dut):
    _, accepted, decisions = await pause_run(dut, 63)
    assert accepted
    for decision in decisions:
        served_by(decision, (FIRST_SLOT + 63) % 256)


@cocotb.test()
async def pause_64(dut):
    _, accepted, decisions = await pause_run(dut, 64)
    assert accepted
    for decision in decisions:
        served_by(decision, (FIRST_SLOT + 64) % 256)


@cocotb.test()
async def pause_65(dut):
    """A slot 65 ahead of the newest slot begun lies outside the slot record
    window, so its bank is released as soon as it completes. Its first symbol
    then finds no bank, the fallback has left the window, and the slot is late
    with zero output."""
    _, accepted, decisions = await pause_run(dut, 65)
    assert accepted
    assert decisions[0].late and all(decision.zero for decision in decisions), decisions


@cocotb.test()
async def pause_128(dut):
    """A slot 128 ahead reads as older. Its descriptor is rejected, and its first
    symbol, being 64 or more slots behind the stream's slot, begins a new slot
    that is late with zero output. The next slot is served."""
    _, accepted, decisions = await pause_run(dut, 128)
    assert not accepted
    assert decisions[0].late and all(decision.zero for decision in decisions), decisions


@cocotb.test()
async def pause_150(dut):
    """A slot 150 ahead reads as 106 behind, so it is handled as the slot 128 ahead."""
    _, accepted, decisions = await pause_run(dut, 150)
    assert not accepted
    assert decisions[0].late and all(decision.zero for decision in decisions), decisions


@cocotb.test()
async def pause_300(dut):
    _, accepted, decisions = await pause_run(dut, 300)
    assert accepted
    for decision in decisions:
        served_by(decision, (FIRST_SLOT + 300) % 256)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["pause_63", "pause_64", "pause_65", "pause_128", "pause_150", "pause_300"]

KNOWN_ISSUES = {}


def cases():
    return [pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
            if case in KNOWN_ISSUES else case for case in CASES]


@pytest.mark.parametrize("case", cases())
def test_top_pause(case):
    from common import runner
    runner.run("ivm_top", "test_top_pause", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)


@pytest.mark.long
@pytest.mark.parametrize("case", cases())
def test_top_pause_full(case):
    from common import runner
    runner.run("ivm_top", "test_top_pause", ["ivm_top.f"], preset="full",
               build_name="vtop_full", testcase=case)
