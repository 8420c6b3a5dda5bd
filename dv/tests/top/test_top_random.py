# ============================================================================
# test_top_random.py
# Random slot sequences on ivm_top against the control model
# ============================================================================

import os
import pathlib
import random
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402

from model.control import COMPLETE, DL, UL  # noqa: E402
from top_bench import TopBench  # noqa: E402

FAULTS = [{"missing_row": "second"}, {"swap_rows": True}, {"extra_beat": True},
          {"drop_tlast": True}]


async def random_run(dut, seed, slots=14, group_active=3, lag=False):
    """Random slots, one after another, or with the uplink of each slot played
    together with the downlink of the next one when ``lag`` is set."""
    rng = random.Random(seed)
    bench = TopBench(dut, seed=seed, group_active=group_active,
                     sink_ready=rng.choice([0.5, 0.9]), source_gap=rng.choice([0.0, 0.3]))
    await bench.start()
    bench.env.ant_source.skew = [rng.randint(0, 3) for _ in range(bench.env.ports)]
    slot = rng.randint(0, 255)
    state = {"late": 0, "held": [], "plan": None}
    pending_uplink = []

    async def play(events):
        for direction, symbol_slot in events:
            decision = await bench.symbol(direction, symbol_slot)
            if decision.late:
                state["late"] += 1
            if decision.late and state["held"] and symbol_slot == state["plan"].slot:
                for group in state["held"]:
                    bench.send_group(state["plan"], group)
                state["held"] = []

    for step in range(slots + int(lag)):
        downlink, uplink = [], []
        if step < slots:
            plan = bench.plan(slot, rng.choice([0, 1, 2]), rng.choice([0, 1, 2]),
                              two_layers=rng.random() < 0.7)
            split = rng.randint(0, group_active - 1)
            ranges = [(0, split), (split + 1, group_active - 1)] if split < group_active - 1 \
                else [(0, group_active - 1)]
            for index, (first, last) in enumerate(ranges):
                if index and rng.random() < 0.3:
                    await bench.push(bench.descriptor(plan, last, first - 1))
                await bench.push(bench.descriptor(plan, first, last,
                                                  eos=index == len(ranges) - 1))

            # estimates, with a fault now and then and the last one held back for a
            # late slot, which the downlink of this step must then declare
            late = rng.random() < 0.2 and (plan.dl_symbols or not lag)
            groups = list(range(group_active))
            state["held"] = groups[-1:] if late else []
            state["plan"] = plan
            sent = [group for group in groups if group not in state["held"]]
            for group in sent:
                # A group without tlast is judged only at the next group_start
                fault = rng.choice(FAULTS) if rng.random() < 0.15 else None
                if fault and "drop_tlast" in fault and group == sent[-1]:
                    fault = None
                if fault and "missing_row" in fault:
                    fault = {"missing_row": ("u", plan.second[0])} if plan.second else None
                if fault and "swap_rows" in fault and not plan.second:
                    fault = None
                bench.send_group(plan, group, fault)

            # Without a bank yet the estimates wait in s_chan until one is free
            record = bench.model.slot(slot)
            if record.bank is not None:
                await bench.env.chan_source.wait_idle()
            if not late and record.bank is not None:
                await bench.wait_complete(slot)
            downlink = [(DL, slot)] * plan.dl_symbols
            uplink = [(UL, slot)] * plan.ul_symbols

        # a stale symbol now and then
        if lag:
            uplink, pending_uplink = pending_uplink, uplink
        else:
            downlink, uplink = downlink + uplink, []
        if downlink and rng.random() < 0.2:
            downlink.append((downlink[0][0], (downlink[0][1] - 1) % 256))

        held_slot = state["plan"].slot if state["held"] else None
        await bench.settle_banks(skip={held_slot})
        tasks = [cocotb.start_soon(play(events)) for events in (downlink, uplink) if events]
        for task in tasks:
            await task

        if state["held"]:
            held_plan = state["plan"]
            for group in state["held"]:
                bench.send_group(held_plan, group)
            state["held"] = []
            record = bench.model.slot(held_plan.slot)
            if record.bank is not None and bench.model.banks[record.bank].state != COMPLETE:
                await bench.wait_complete(held_plan.slot)
        slot = (slot + 1) % 256

    await bench.env.core_cycles(100)
    await bench.check_error_registers()
    bench.log.info("seed %d: %d symbols checked, %d late, counters %s", seed,
                   bench.checked_symbols, state["late"], bench.regs.counters)


@cocotb.test()
async def random_slots(dut):
    seed = int(os.environ.get("IVM_TOP_SEED", "5"))
    await random_run(dut, seed)


@cocotb.test()
async def random_frames(dut):
    seed = int(os.environ.get("IVM_TOP_SEED", "5"))
    await random_run(dut, seed, lag=True)


# One seed of each runs in CI, the others in make test-long
@pytest.mark.parametrize("case,seed", [
    ("random_slots", 5),
    pytest.param("random_slots", 23, marks=pytest.mark.long),
    ("random_frames", 41),
    pytest.param("random_frames", 59, marks=pytest.mark.long),
])
def test_top_random(case, seed):
    from common import runner
    os.environ["IVM_TOP_SEED"] = str(seed)
    runner.run("ivm_top", "test_top_random", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)
