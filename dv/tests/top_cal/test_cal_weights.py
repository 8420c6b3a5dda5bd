# ============================================================================
# test_cal_weights.py
# Calibration commits and resets on ivm_top_weights
# ============================================================================

import pathlib
import sys

import pytest

HERE = pathlib.Path(__file__).resolve().parent
for path in (HERE.parents[1], HERE, HERE.parent / "engine", HERE.parent / "top_weights"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

import engine_bench  # noqa: E402
from cal_bench import (CalSoftware, expect, expect_binding, group_weights,  # noqa: E402
                       random_table)
from common import regmap  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from model import control  # noqa: E402
from model.control import ERR_CAL_PENDING, ERR_CAL_RANGE  # noqa: E402
from model.numerics import cal_word  # noqa: E402
from model.ring import RingModel  # noqa: E402
from weights_bench import RING_BASE, STATUS_BASE, Job, WeightsBench, preset  # noqa: E402

GROUPS = 2
REUSED_SLOT = 7


def attach_model(bench):
    """A fresh ring model with the calibration registers beside it."""
    bench.ring = RingModel(bench.env.cfg["NUM_GROUP"], bench.num_layer)
    calibration = control.CalRegisters(bench.num_ant, regs=bench.ring.regs)
    bench.ring.control.calibration = calibration
    bench.software = CalSoftware(bench.env, calibration, bench.ring.control)


def cal_job(bench, slot, layers=2):
    """One end-of-slot descriptor of Rayleigh groups. The weights are computed
    once the model has bound its bank."""
    rng = bench.rng
    users = sorted(int(u) for u in rng.choice(bench.num_layer, layers, replace=False))
    own_mask = sum(1 << user for user in users)
    layer_map = [int(lane) for lane in rng.permutation(16)]
    exps = [int(e) for e in rng.integers(-13, -10, size=layers)]
    plans = []
    for group in range(GROUPS):
        terms = {} if not plans else {"dl_reg": plans[0].dl_reg, "ul_noise": plans[0].ul_noise}
        plans.append(engine_bench.plan_group(rng, group, own_mask, layer_map, bench.num_ant,
                                             row_exp=exps, **terms))
    descriptor = Descriptor(slot=slot, first_group=0, last_group=GROUPS - 1, own_mask=own_mask,
                            end_of_slot=True, dl_reg=plans[0].dl_reg,
                            ul_noise=plans[0].ul_noise, layer_map=layer_map,
                            dest_addr=bench.allocate(GROUPS))
    return Job(descriptor, plans)


async def run_slot(bench, slot):
    """One slot through the ring. Returns the binding of its bank."""
    job = cal_job(bench, slot)
    bench.image.retire(slot)
    bench.pending.append(job)
    bench.send_groups(job)
    await bench.fill_ring()
    binding = bench.ring.control.slot_binding(slot)
    expect(binding is not None, f"slot {slot} took no bank in the model")
    for plan in job.plans:
        group_weights(plan, binding)
        bench.image.expect_group(job.descriptor, plan.group, plan.weights)
    bench.computed(slot)
    bench.expect_model()
    await bench.finish(len(bench.status))
    await bench.software.check(where=f"slot {slot} written, count {binding.count}")
    return binding


async def start(dut, seed):
    bench = WeightsBench(dut, seed=seed, preset=preset(), latency=(20, 60), stall=0.2,
                         model=True)
    attach_model(bench)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    return bench


# ----------------------------------------------------------------------------
# One slot number for every slot
# ----------------------------------------------------------------------------

@cocotb.test()
async def slot_reuse(dut):
    """Every slot is numbered 7, and a commit is pending before most of them.
    Each commit is taken by the next bank, so the records of every slot carry
    the count and enable of their own commit. A window write refused while
    pending and a bus reset with a table written fall in between."""
    bench = await start(dut, seed=80)
    env = bench.env
    software = bench.software
    num_ant = bench.num_ant
    tables = [random_table(bench.rng, num_ant) for _ in range(3)]

    await software.write_table(tables[0])
    await software.commit(enable=True)
    binding = await run_slot(bench, REUSED_SLOT)
    expect_binding(binding, True, 1, 1, tables[0], "first slot")

    # Disabled commit, refused write
    await software.write_table(tables[1])
    await software.commit(enable=False)
    expect(not await software.write_coef(2, cal_word(0x100, 0x100)), "write accepted")
    expect(bench.ring.regs.log[-1].code == ERR_CAL_PENDING, "model logged no CAL_PENDING")
    binding = await run_slot(bench, REUSED_SLOT)
    expect_binding(binding, False, 2, 0, tables[1], "second slot")

    # No commit
    binding = await run_slot(bench, REUSED_SLOT)
    expect_binding(binding, False, 2, 0, tables[1], "third slot")

    # Bus reset with a table written
    await software.write_table(tables[2])
    expect(not await software.write_coef(num_ant - 1, cal_word(0x4000, 0x0001)),
           "coefficient above 1.0 accepted")
    await env.reset_bus(cycles=4, offset_ps=int(bench.env.rng.randint(1, 9999)))
    value = await env.read(regmap.cal_coef(1))
    expect(value == tables[2][1], f"CAL_COEF(1) {value:#010x} at the bus release")
    await software.check(table=True, where="after the bus reset")
    expect(bench.ring.regs.log[-1].code == ERR_CAL_RANGE, "model logged no CAL_RANGE")
    await software.commit(enable=True)
    binding = await run_slot(bench, REUSED_SLOT)
    expect_binding(binding, True, 3, 1, tables[2], "fourth slot")


# ----------------------------------------------------------------------------
# Core reset
# ----------------------------------------------------------------------------

@cocotb.test()
async def core_reset_commit(dut):
    """A core reset with a commit pending clears the calibration state, and the
    next slot is uncalibrated with count 0. After a second core reset, a
    commit written before the first slot is taken by it. The first access
    after each release sees the reset state or takes effect."""
    bench = await start(dut, seed=81)
    env = bench.env
    num_ant = bench.num_ant

    await bench.software.write_table(random_table(bench.rng, num_ant))
    await bench.software.commit(enable=True)
    await run_slot(bench, 50)
    await bench.software.write_table(random_table(bench.rng, num_ant))
    await bench.software.commit(enable=True)
    await bench.software.check(where="before the first core reset")

    # First core reset, read at release
    await bench.core_reset()
    value = await env.read("CAL_STATUS")
    expect(value == 0, f"CAL_STATUS {value:#x} at the release")
    restart(bench)
    await bench.software.check(table=True, where="after the first core reset")
    await bench.setup(RING_BASE + 0x1000, ring_size=4, status_base=STATUS_BASE + 0x1000,
                      status_size=2)
    binding = await run_slot(bench, 51)
    expect_binding(binding, False, 0, 0, (), "slot 51")

    # Second core reset, write at release
    await bench.core_reset()
    table = random_table(bench.rng, num_ant)
    restart(bench)
    await bench.software.write_coef(num_ant - 1, table[-1])
    await bench.software.write_table(table)
    await bench.software.commit(enable=True)
    await bench.setup(RING_BASE + 0x2000, ring_size=4, status_base=STATUS_BASE + 0x2000,
                      status_size=2)
    binding = await run_slot(bench, 52)
    expect_binding(binding, True, 1, 1, table, "slot 52")


def restart(bench):
    """Model state after a core reset. The records of earlier slots were
    checked before it, and the check starts afresh with the next ring."""
    bench.image.records.clear()
    bench.image.retired.clear()
    bench.pending.clear()
    bench.status, bench.slot_jobs, bench.errors = [], [], []
    attach_model(bench)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["slot_reuse", "core_reset_commit"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_cal_weights(case):
    from common import runner
    runner.run("ivm_top_weights", "test_cal_weights", ["ivm_top_weights.f"], preset="layout",
               build_name="vweights_layout", testcase=case, seed=2)
