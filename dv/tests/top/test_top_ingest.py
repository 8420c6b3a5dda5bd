# ============================================================================
# test_top_ingest.py
# Channel group checks of ivm_top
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

GROUPS = 8


def outcome_kinds(bench, slot):
    return {o.group: o.kind for o in bench.ingest.outcomes if o.slot == slot}


async def run_symbols(bench, slot):
    await bench.wait_complete(slot)
    for direction in (DL, UL):
        decision = await bench.symbol(direction, slot)
        assert decision.serving_slot == slot, decision


@cocotb.test()
async def malformed_groups(dut):
    bench = TopBench(dut, seed=21, group_active=GROUPS)
    await bench.start()
    plan = bench.plan(5, 1, 1, two_layers=True)
    await bench.push_slot(plan)

    # one fault per group, the others well formed
    faults = {
        1: {"missing_row": ("u", plan.second[0])},
        2: {"swap_rows": True},
        3: {"extra_beat": True},
        5: {"drop_tlast": True},
    }
    if bench.env.num_ant > 16:
        faults[6] = {"tuser_change": True}
    await bench.send_estimates(plan, corrupt=faults)
    kinds = outcome_kinds(bench, 5)
    assert [g for g, k in kinds.items() if k == "muted"] == sorted(faults), kinds

    await run_symbols(bench, 5)
    await bench.check_error_registers()


@cocotb.test()
async def order_and_stale_groups(dut):
    bench = TopBench(dut, seed=22, group_active=GROUPS)
    await bench.start()
    old = bench.plan(8, 1, 1)
    plan = bench.plan(9, 1, 1)
    await bench.push_slot(plan)

    # a stale group of an older slot, a skipped group, then one sent again
    bench.send_group(old, 0)
    for group in (0, 1, 3, 4):
        bench.send_group(plan, group)
    bench.send_group(plan, 1)
    for group in range(5, GROUPS):
        bench.send_group(plan, group)
    await bench.env.chan_source.wait_idle()
    kinds = outcome_kinds(bench, 9)
    assert kinds[2] == "muted" and kinds[1] == "drain", kinds
    assert outcome_kinds(bench, 8) == {0: "drain"}

    await run_symbols(bench, 9)
    await bench.check_error_registers()


@cocotb.test()
async def lost_tlast(dut):
    bench = TopBench(dut, seed=23, group_active=GROUPS)
    await bench.start()
    plan = bench.plan(11, 1, 1)
    await bench.push_slot(plan)

    # groups 2 and 3 run together: no tlast on 2, no group_start on 3
    for group in range(GROUPS):
        if group == 2:
            bench.send_group(plan, group, {"merge": True})
        elif group == 3:
            bench.send_group(plan, group, expect=False)
        else:
            bench.send_group(plan, group)
    await bench.env.chan_source.wait_idle()
    kinds = outcome_kinds(bench, 11)
    assert sorted(g for g, k in kinds.items() if k == "muted") == [2, 3], kinds

    await run_symbols(bench, 11)
    await bench.check_error_registers()


@cocotb.test()
async def estimates_of_late_slot(dut):
    bench = TopBench(dut, seed=24, group_active=4)
    await bench.start()
    first = bench.plan(14, 1, 1)
    late = bench.plan(15, 1, 1)
    await bench.push_slot(first)
    await bench.send_estimates(first)
    await run_symbols(bench, 14)

    # slot 15 is late with half of its estimates in, the rest arrive afterwards
    await bench.push_slot(late)
    await bench.send_estimates(late, groups=range(2))
    decision = await bench.symbol(DL, 15)
    assert decision.late and decision.serving_slot == 14
    await bench.send_estimates(late, groups=range(2, 4))
    assert [o.kind for o in bench.ingest.outcomes if o.slot == 15][-2:] == ["silent", "silent"]
    await bench.env.core_cycles(200)
    await bench.check_error_registers()


CASES = ["malformed_groups", "order_and_stale_groups", "lost_tlast", "estimates_of_late_slot"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("preset", ["layout", "full"])
@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_top_ingest(case, preset):
    from common import runner
    runner.run("ivm_top", "test_top_ingest", ["ivm_top.f"], preset=preset,
               build_name=f"vtop_{preset}", testcase=case)
