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

from common import regmap  # noqa: E402
from model.control import DL, FREE, UL  # noqa: E402
from top_bench import TopBench  # noqa: E402

GROUPS = 8

# Well above the gap between symbol decisions of these tests
SLOT_TIMEOUT = 20000


def outcome_kinds(bench, slot):
    return {o.group: o.kind for o in bench.ingest.outcomes if o.slot == slot}


async def run_symbols(bench, slot):
    await bench.wait_complete(slot)
    for direction in (DL, UL):
        decision = await bench.symbol(direction, slot)
        assert decision.serving_slot == slot, decision


async def late_symbols(bench, steps):
    """Symbols of slots that no descriptor has named, each declared late."""
    for direction, slot in steps:
        decision = await bench.symbol(direction, slot)
        assert decision.late and decision.zero, decision


async def drained_at_once(bench, plan, groups=16, cycles=2000):
    """Send groups of a remembered slot while no group is expected. The ingest
    must drain them at once, so that they do not hold s_chan. More groups are
    sent than the input of the ingest can take while it holds the first."""
    for group in range(groups):
        outcomes = bench.send_group(plan, group)
        assert [outcome.kind for outcome in outcomes] == ["silent"], outcomes
    try:
        await bench.env.chan_source.wait_idle(timeout=cycles)
    except AssertionError as error:
        raise AssertionError(f"the groups of slot {plan.slot} still wait on s_chan after "
                             f"{cycles} cycles") from error


async def expire_records(bench):
    """Let the slot records expire, with every bank free and no slot open."""
    model = bench.model
    assert model.open_slot is None and all(bank.state == FREE for bank in model.banks), \
        "the expiry is meant to find every bank free"
    await bench.env.core_cycles(SLOT_TIMEOUT + 500)
    bench.advance_model()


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


# ----------------------------------------------------------------------------
# Abandoned slots
# ----------------------------------------------------------------------------

@cocotb.test()
async def abandon_named_again(dut):
    """Slot 40 is declared late by the downlink, forgotten by the sequencer
    after two more late slots, and declared late again by the uplink. It is
    then among the last four distinct slots named by an abandon when slots 43
    and 44 follow, so a group of it is drained at once without an error."""
    bench = TopBench(dut, seed=25, group_active=2)
    await bench.start()
    slot = 40
    await late_symbols(bench, [(UL, slot - 5), (DL, slot), (DL, slot + 1), (DL, slot + 2),
                               (UL, slot), (DL, slot + 3), (DL, slot + 4)])
    await drained_at_once(bench, bench.plan(slot, 1, 1))

    after = bench.plan(slot + 7, 1, 1)
    await bench.push_slot(after)
    await bench.send_estimates(after)
    await run_symbols(bench, after.slot)
    await bench.check_error_registers()


@cocotb.test()
async def late_slot_far_behind(dut):
    """Slot 20 is served on both streams. The downlink then begins slot 176,
    100 behind, which is declared late while it lies 64 or more slots behind
    the newest slot of the ingest. A group of it is drained at once without an
    error, and slot 177 is served afterwards."""
    bench = TopBench(dut, seed=26, group_active=2)
    await bench.start()
    first = bench.plan(20, 1, 1)
    await bench.push_slot(first)
    await bench.send_estimates(first)
    await run_symbols(bench, first.slot)

    far = bench.plan(176, 1, 1)
    await late_symbols(bench, [(DL, far.slot)])
    await drained_at_once(bench, far)

    after = bench.plan(177, 1, 1)
    await bench.push_slot(after)
    await bench.send_estimates(after)
    await run_symbols(bench, after.slot)
    await bench.check_error_registers()


@cocotb.test()
async def late_slot_far_behind_after_expiry(dut):
    """The downlink declares slot 20 late, and after the slot records expire it
    begins slot 176, 100 behind slot 20. The expiry has cleared the newest slot
    of the ingest, so slot 176 is remembered as the first slot named. A group
    of it is drained at once without an error, and slot 177 is served
    afterwards."""
    bench = TopBench(dut, seed=29, group_active=2)
    await bench.start()
    await bench.set_slot_timeout(SLOT_TIMEOUT)
    await late_symbols(bench, [(DL, 20)])

    await expire_records(bench)
    far = bench.plan(176, 1, 1)
    await late_symbols(bench, [(DL, far.slot)])
    await drained_at_once(bench, far)

    after = bench.plan(177, 1, 1)
    await bench.push_slot(after)
    await bench.send_estimates(after)
    await run_symbols(bench, after.slot)
    await bench.check_error_registers()


async def accepted_anew(bench, plan):
    """Post a slot that the ingest still remembers as abandoned. Its group is
    computed and its bank completes. Returns the bank."""
    await bench.push_slot(plan)
    bank = bench.model.slot(plan.slot).bank
    assert bank is not None, "the descriptor was not accepted"
    outcomes = bench.send_group(plan, 0)
    assert [outcome.kind for outcome in outcomes] == ["accept"], outcomes
    await bench.env.chan_source.wait_idle()
    await bench.wait_complete(plan.slot)
    return bank


@cocotb.test()
async def slot_accepted_after_jump_back(dut):
    """The downlink declares slots 40 and 43 late, then begins slot 172, 127
    behind, which drops the late records ahead of it. The descriptor of slot
    43 is then accepted anew, its group is computed and its bank completes.
    Slot 43 lies outside the record window, so the bank is released at once."""
    bench = TopBench(dut, seed=27, group_active=1)
    await bench.start()
    plan = bench.plan(43, 1, 1)
    await late_symbols(bench, [(DL, 40), (DL, plan.slot), (DL, plan.slot - 127)])

    bank = await accepted_anew(bench, plan)
    assert bench.model.bank_states()[bank] == (FREE, plan.slot), bench.model.bank_states()
    await bench.env.core_cycles(100)
    status = await bench.env.read("STATUS")
    assert regmap.field("STATUS", f"BANK{bank}_STATE", status) == FREE, f"STATUS {status:#x}"
    await bench.check_error_registers()


@cocotb.test()
async def slot_accepted_after_expiry(dut):
    """As slot_accepted_after_jump_back, with the jump back replaced by an
    expiry of the slot records after SLOT_TIMEOUT cycles without a symbol.
    Slot 43 is then computed and served from its own bank on both streams."""
    bench = TopBench(dut, seed=28, group_active=1)
    await bench.start()
    await bench.set_slot_timeout(SLOT_TIMEOUT)
    plan = bench.plan(43, 1, 1)
    await late_symbols(bench, [(DL, 40), (DL, plan.slot)])

    await expire_records(bench)
    await accepted_anew(bench, plan)
    for direction in (DL, UL):
        decision = await bench.symbol(direction, plan.slot)
        assert decision.swap and decision.serving_slot == plan.slot, decision
    await bench.check_error_registers()


CASES = ["malformed_groups", "order_and_stale_groups", "lost_tlast", "estimates_of_late_slot"]

ABANDON_CASES = ["abandon_named_again", "late_slot_far_behind", "late_slot_far_behind_after_expiry",
                 "slot_accepted_after_jump_back", "slot_accepted_after_expiry"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("preset", ["layout", "full"])
@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_top_ingest(case, preset):
    from common import runner
    runner.run("ivm_top", "test_top_ingest", ["ivm_top.f"], preset=preset,
               build_name=f"vtop_{preset}", testcase=case)


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in ABANDON_CASES])
def test_top_ingest_abandon(case):
    from common import runner
    runner.run("ivm_top", "test_top_ingest", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)
