# ============================================================================
# test_slot_errors.py
# Slot and descriptor order errors of ivm_top
# ============================================================================

import pathlib
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
TOP = DV / "tests" / "top"
for path in (DV, TOP):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

from common.regmap import err_first  # noqa: E402
from model.control import (DL, ERR_DESC_REJECT, ERR_LATE_JOB, ERR_SYMBOL_COUNT, UL,  # noqa: E402
                           WRITING)
from top_bench import TopBench  # noqa: E402

CURRENT = 100
HELD    = 163
FAR     = 36


async def served_slot(dut, seed, slot):
    """Bench with ``slot`` written and one symbol of each stream served from its
    bank."""
    bench = TopBench(dut, seed=seed, group_active=2)
    await bench.start()
    plan = bench.plan(slot, 1, 1)
    await bench.push_slot(plan)
    await bench.send_estimates(plan)
    await bench.wait_complete(slot)
    for direction in (DL, UL):
        assert (await bench.symbol(direction, slot)).serving_slot == slot
    return bench


@cocotb.test()
async def held_slot_rejected(dut):
    """Slot 163 is closed while its bank is still being written. A downlink
    symbol of slot 36, 64 behind the stream, begins a new slot and leaves the
    last accepted slot outside the record window, so the next descriptors pass
    the order checks. A descriptor of slot 100 is then rejected only because
    its bank, which both streams have started, still holds it. A descriptor of
    slot 163 instead drops the bank of 163, which no stream has started, and
    begins that slot anew in the freed bank."""
    bench = await served_slot(dut, 81, CURRENT)
    env = bench.env

    # Slot 163 closed, group 1 withheld
    held = bench.plan(HELD, 1, 1)
    await bench.push(bench.descriptor(held, 0, 1, eos=True))
    bench.send_group(held, 0)
    await env.chan_source.wait_idle()
    await env.core_cycles(3000)
    record_held = bench.model.slot(HELD)
    assert record_held.closed and bench.model.banks[record_held.bank].state == WRITING
    dropped = record_held.bank

    decision = await bench.symbol(DL, FAR)
    assert decision.late and decision.serving_slot == CURRENT, decision
    assert bench.model.previous_slot is None, "the model kept the last accepted slot"

    # Held-slot check alone, with a started bank
    served = bench.descriptor(bench.plans[CURRENT], 0, 0, eos=True)
    assert bench.model.reject_reason(served) == "slot still held by a bank"
    await bench.push(served)
    await env.core_cycles(100)
    first = await env.read("ERR_FIRST")
    assert first == err_first(ERR_LATE_JOB, FAR, 0), f"ERR_FIRST {first:#x}"
    assert await env.read("CNT_DESC_REJECT") == 1, "the descriptor of the held slot was taken"

    # Unstarted bank of the same number dropped
    again = bench.descriptor(held, 2, 2, eos=True)
    assert bench.model.reject_reason(again) is None
    await bench.push(again)
    record_again = bench.model.slot(HELD)
    assert record_again.bank == dropped and record_again.accepted_groups == [2], \
        (record_again.bank, record_again.accepted_groups)
    bench.send_group(held, 2)
    await env.chan_source.wait_idle()
    await bench.wait_complete(HELD)
    events = [(event.code, event.slot, event.group) for event in bench.regs.log]
    assert events == [(ERR_LATE_JOB, FAR, 0), (ERR_DESC_REJECT, CURRENT, 0)], events
    await bench.check_error_registers()


@cocotb.test()
async def late_slot_declared_again(dut):
    """The downlink runs through slots 11, 12 and 13 without weights, so each is
    declared late and the third declaration makes the sequencer forget slot 11.
    The uplink then reaches slot 11 and declares it late a second time, while
    slots 12 and 13 are still remembered and add no error. Every symbol is
    served from the bank of slot 10."""
    bench = await served_slot(dut, 82, 10)

    for slot in (11, 12, 13):
        decision = await bench.symbol(DL, slot)
        assert decision.late and decision.serving_slot == 10, decision
    decisions = [await bench.symbol(UL, slot) for slot in (11, 12, 13)]
    assert [decision.late for decision in decisions] == [True, False, False], decisions
    assert all(decision.serving_slot == 10 for decision in decisions), decisions

    events = [(event.code, event.slot) for event in bench.regs.log]
    assert events == [(ERR_LATE_JOB, 11), (ERR_LATE_JOB, 12), (ERR_LATE_JOB, 13),
                      (ERR_LATE_JOB, 11)], events
    assert await bench.env.read("CNT_LATE_JOB") == 4
    await bench.check_error_registers()


@cocotb.test()
async def counts_of_rejected_descriptor(dut):
    """Slot 21 is declared late by the downlink before any descriptor names it.
    Its end-of-slot descriptor, pushed afterwards, is rejected because the slot
    has started, and its symbol counts of 2 downlink and 1 uplink symbols still
    apply. The symbols beyond them leave as zeros with SYMBOL_COUNT."""
    bench = await served_slot(dut, 83, 20)

    late = bench.plan(21, 2, 1)
    assert (await bench.symbol(DL, 21)).late
    await bench.push(bench.descriptor(late, 0, 1, eos=True))
    await bench.env.core_cycles(50)
    assert bench.model.slot(21).counts == {DL: 2, UL: 1}

    outcomes = [await bench.symbol(direction, 21) for direction in (DL, DL, UL, UL)]
    assert [decision.excess for decision in outcomes] == [False, True, False, True], outcomes
    assert [decision.serving_slot for decision in outcomes] == [20, None, 20, None], outcomes
    events = [(event.code, event.slot) for event in bench.regs.log]
    assert events == [(ERR_LATE_JOB, 21), (ERR_DESC_REJECT, 21), (ERR_SYMBOL_COUNT, 21),
                      (ERR_SYMBOL_COUNT, 21)], events
    await bench.check_error_registers()


async def zero_count_late_slot(dut, first, earlier):
    """Slot 31 declares no symbols on either stream, so its bank is released as
    soon as it completes. One symbol of it on the stream ``first`` declares it
    late, and the other stream then joins the late slot with two symbols. Each
    stream finished slot 31 on a declared count of zero, so all three symbols
    leave as zeros with SYMBOL_COUNT, whether or not slot 30 could serve as
    the fallback."""
    slot = 31
    if earlier:
        bench = await served_slot(dut, 84 + first, slot - 1)
    else:
        bench = TopBench(dut, seed=86 + first, group_active=2)
        await bench.start()
    plan = bench.plan(slot, 0, 0)
    await bench.push_slot(plan)
    await bench.send_estimates(plan)
    await bench.wait_complete(slot)
    assert bench.model.slot(slot).bank is None, "the model holds the bank of a slot of no symbols"

    second = UL if first == DL else DL
    decisions = [await bench.symbol(first, slot)]
    decisions += [await bench.symbol(second, slot) for _ in range(2)]
    assert decisions[0].late, decisions
    assert all(decision.zero and decision.excess for decision in decisions), decisions
    events = [(event.code, event.slot) for event in bench.regs.log]
    assert events == [(ERR_LATE_JOB, slot)] + [(ERR_SYMBOL_COUNT, slot)] * 3, events
    assert await bench.env.read("ERR_COUNT") == 4
    await bench.check_error_registers()


@cocotb.test()
async def zero_count_late_downlink_first(dut):
    await zero_count_late_slot(dut, DL, earlier=True)


@cocotb.test()
async def zero_count_late_uplink_first(dut):
    await zero_count_late_slot(dut, UL, earlier=True)


@cocotb.test()
async def zero_count_late_no_fallback(dut):
    await zero_count_late_slot(dut, DL, earlier=False)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["held_slot_rejected", "late_slot_declared_again",
         "counts_of_rejected_descriptor", "zero_count_late_downlink_first",
         "zero_count_late_uplink_first", "zero_count_late_no_fallback"]


@pytest.mark.parametrize("case", CASES)
def test_slot_errors(case):
    from common import runner
    runner.run("ivm_top", "test_slot_errors", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)
