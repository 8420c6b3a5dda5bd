# ============================================================================
# test_top_slots.py
# Descriptors, bank swaps and late slots on ivm_top
# ============================================================================

import pathlib
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402

from common.frames import frame_counts, frame_events, symbol_batches  # noqa: E402
from model import control  # noqa: E402
from model.control import DL, UL  # noqa: E402
from top_bench import TopBench  # noqa: E402


def served_by(decision, slot):
    assert not decision.zero and decision.serving_slot == slot, \
        f"{decision} should carry the weights of slot {slot}"


async def ready_slot(bench, plan, ranges=None):
    await bench.push_slot(plan, ranges)
    await bench.send_estimates(plan)
    await bench.wait_complete(plan.slot)


# ----------------------------------------------------------------------------
# Normal operation
# ----------------------------------------------------------------------------

@cocotb.test()
async def slot_end_without_next(dut):
    bench = TopBench(dut, seed=11, group_active=4)
    await bench.start()
    plan = bench.plan(30, 1, 1)
    await ready_slot(bench, plan)
    served_by(await bench.symbol(DL, 30), 30)
    served_by(await bench.symbol(UL, 30), 30)
    await bench.check_error_registers()


@cocotb.test()
async def dddsu_frame(dut):
    bench = TopBench(dut, seed=12, group_active=2)
    await bench.start()
    pattern = "DDDSUD"
    first = 254
    plans = []
    for index, kind in enumerate(pattern):
        plans.append(bench.plan(first + index, *frame_counts(kind)))

    # descriptors and estimates go in ahead, the ingest takes them as banks free up
    for plan in plans:
        await bench.push_slot(plan)
        for group in range(bench.group_active):
            bench.send_group(plan, group)

    # neighbouring downlink and uplink symbols run at the same time
    events = [(direction, slot % 256) for direction, slot in frame_events(pattern, first)]
    started = {DL: set(), UL: set()}
    for batch in symbol_batches(events):
        for direction, slot in batch:
            record = bench.model.slot(slot)
            if slot not in started[direction] and (
                    record.bank is None
                    or bench.model.banks[record.bank].state != control.COMPLETE):
                await bench.wait_complete(slot)
            started[direction].add(slot)
        tasks = [cocotb.start_soon(bench.symbol(direction, slot)) for direction, slot in batch]
        for task, (direction, slot) in zip(tasks, batch):
            decision = await task
            assert not decision.late, f"{decision} was declared late"
            served_by(decision, slot)
    await bench.check_error_registers()


@cocotb.test()
async def slot_without_symbols(dut):
    bench = TopBench(dut, seed=13, group_active=2)
    await bench.start()
    plans = [bench.plan(70, 1, 1), bench.plan(71, 0, 0), bench.plan(72, 1, 1)]
    for plan in plans:
        await bench.push_slot(plan)
        for group in range(bench.group_active):
            bench.send_group(plan, group)
    await bench.wait_complete(70)
    served_by(await bench.symbol(DL, 70), 70)
    served_by(await bench.symbol(UL, 70), 70)
    await bench.wait_complete(71)
    await bench.wait_complete(72)
    served_by(await bench.symbol(DL, 72), 72)
    served_by(await bench.symbol(UL, 72), 72)
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# Late slots
# ----------------------------------------------------------------------------

@cocotb.test()
async def late_slot_then_on_time(dut):
    bench = TopBench(dut, seed=14, group_active=3)
    await bench.start()
    n = 90
    plans = [bench.plan(n + index, 2, 2) for index in range(4)]
    await ready_slot(bench, plans[0])
    for direction in (DL, DL, UL):
        served_by(await bench.symbol(direction, n), n)

    # n+1 misses its last estimate, n+2 and n+3 wait behind it
    for plan in plans[1:]:
        await bench.push_slot(plan)
    for group in range(bench.group_active - 1):
        bench.send_group(plans[1], group)
    await bench.env.chan_source.wait_idle()
    await bench.env.core_cycles(3000)

    # n+1 runs on the weights of n on both streams
    decision = await bench.symbol(DL, n + 1)
    assert decision.late
    served_by(decision, n)
    await bench.send_estimates(plans[2])
    await bench.wait_complete(n + 2)
    served_by(await bench.symbol(UL, n), n)
    served_by(await bench.symbol(UL, n + 1), n)
    served_by(await bench.symbol(DL, n + 1), n)
    served_by(await bench.symbol(DL, n + 2), n + 2)

    # the bank of n is held until the uplink has finished n+1
    assert bench.model.slot(n + 3).bank is None
    status = await bench.env.read("SLOT_STATUS")
    assert n in (status & 0xFF, status >> 8 & 0xFF), f"slot {n} left its bank early ({status:#x})"
    served_by(await bench.symbol(UL, n + 1), n)
    await bench.send_estimates(plans[3])
    await bench.wait_complete(n + 3)
    for direction, slot in ((DL, n + 2), (UL, n + 2), (UL, n + 2), (DL, n + 3), (DL, n + 3),
                            (UL, n + 3)):
        served_by(await bench.symbol(direction, slot), slot)
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# Descriptor rules
# ----------------------------------------------------------------------------

@cocotb.test()
async def descriptor_rules(dut):
    bench = TopBench(dut, seed=15, group_active=6)
    await bench.start()
    n = 120
    plan = bench.plan(n, 1, 1)
    num_group = bench.env.cfg["NUM_GROUP"]
    same_lane = bench.descriptor(plan, 0, 0).layer_map

    # one descriptor for each rejection rule around the good ranges 0..1 and 4
    descriptors = [
        bench.descriptor(plan, 0, 1),
        bench.descriptor(plan, 3, 2),
        bench.descriptor(plan, 3, 3, own_mask=0),
        bench.descriptor(plan, 3, 3, own_mask=1 << bench.env.num_layer)
        if bench.env.num_layer < 16 else bench.descriptor(plan, 3, 3, own_mask=0),
        bench.descriptor(plan, 1, 3),
        bench.descriptor(plan, 4, 4),
    ]
    other_user = (plan.user + 1) % bench.env.num_layer
    collide = bench.descriptor(plan, 5, 5, own_mask=(1 << plan.user) | (1 << other_user))
    collide.layer_map = list(same_lane)
    collide.layer_map[other_user] = plan.lane
    descriptors.append(collide)
    descriptors.append(bench.descriptor(plan, 6, num_group, eos=True))
    for desc in descriptors:
        await bench.push(desc)

    # only groups 0, 1 and 4 are scheduled; the rejected end of slot closes it
    for group in (0, 1, 4):
        bench.send_group(plan, group)
    await bench.env.chan_source.wait_idle()
    await bench.wait_complete(n)
    served_by(await bench.symbol(DL, n), n)
    served_by(await bench.symbol(UL, n), n)

    # an older slot, the closed slot again, and a slot both streams have passed
    older = bench.plan(n - 1, 1, 1)
    await bench.push(bench.descriptor(older, 0, 0, eos=True))
    await bench.push(bench.descriptor(plan, 5, 5, eos=True))
    await bench.env.core_cycles(50)
    assert bench.model.regs.counters["CNT_DESC_REJECT"] == 8

    # slot n+2 starts without weights, then descriptors for it and for n+1 arrive
    assert (await bench.symbol(DL, n + 2)).late
    await bench.push(bench.descriptor(bench.plan(n + 1, 1, 1), 0, 0, eos=True))
    await bench.push(bench.descriptor(bench.plan(n + 2, 1, 1), 0, 0, eos=True))
    await bench.env.core_cycles(50)
    assert bench.model.regs.counters["CNT_DESC_REJECT"] == 10
    await bench.check_error_registers()


@cocotb.test()
async def stale_and_excess_symbols(dut):
    bench = TopBench(dut, seed=16, group_active=2)
    await bench.start()
    for slot in (40, 41):
        await ready_slot(bench, bench.plan(slot, 1, 1))
        served_by(await bench.symbol(DL, slot), slot)
        served_by(await bench.symbol(UL, slot), slot)
    assert (await bench.symbol(UL, 41)).excess
    assert (await bench.symbol(DL, 40)).stale
    assert (await bench.symbol(UL, 40)).stale
    await bench.check_error_registers()


@cocotb.test()
async def zero_count_symbol_after_release(dut):
    bench = TopBench(dut, seed=17, group_active=2)
    await bench.start()
    await ready_slot(bench, bench.plan(80, 1, 0))
    await ready_slot(bench, bench.plan(81, 1, 1))
    served_by(await bench.symbol(DL, 80), 80)
    served_by(await bench.symbol(DL, 81), 81)
    await bench.env.core_cycles(100)

    # the uplink never carried 80, whose bank is gone; a stray symbol of it is zero
    decision = await bench.symbol(UL, 80)
    assert decision.late and decision.excess and decision.zero
    served_by(await bench.symbol(UL, 81), 81)
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["slot_end_without_next", "dddsu_frame", "slot_without_symbols",
         "late_slot_then_on_time", "descriptor_rules", "stale_and_excess_symbols",
         "zero_count_symbol_after_release"]

KNOWN_ISSUES = {}


def cases(names):
    return [pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
            if case in KNOWN_ISSUES else case for case in names]


@pytest.mark.parametrize("case", cases(CASES))
def test_top_slots(case):
    from common import runner
    runner.run("ivm_top", "test_top_slots", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)


@pytest.mark.parametrize("case", cases(["dddsu_frame", "late_slot_then_on_time",
                                         "descriptor_rules"]))
def test_top_slots_full(case):
    from common import runner
    runner.run("ivm_top", "test_top_slots", ["ivm_top.f"], preset="full",
               build_name="vtop_full", testcase=case)
