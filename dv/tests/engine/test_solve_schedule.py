# ============================================================================
# test_solve_schedule.py
# Solve requests and cycles per group against the stated schedule
# ============================================================================

import json
import os
import pathlib
import random
import sys

import numpy as np
import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE, DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import engine_bench as bench  # noqa: E402
import test_weight_engine as engine  # noqa: E402
from common import runner  # noqa: E402
from common.packed import VOP_NAMES, VOP_REQ  # noqa: E402
from model import numerics as num  # noqa: E402
from solve_bench import GroupCase  # noqa: E402

# Solve cycles per group at (antennas, layers) with a common factor of one,
# without and with a repeated uplink pass (Numerics Specification, section 7.5)
STATED_CYCLES = {(64, 16): {"plain": 919, "repeat": 1131}, (16, 4): {"plain": 153}}
PLAIN_GROUPS = 6
REPEAT_SEEDS = {(64, 16): [1, 3], (16, 4): []}
NULLS = 8


def stated_requests(num_ant, num_layer, kind):
    requests = 2 * num_layer ** 2 + 12 * num_layer + num_layer * num_ant // 8
    if kind == "repeat":
        requests += (num_layer ** 2 + 3 * num_layer) // 2
    return requests


def quantize(vector):
    return (np.clip(np.round(vector.real), -32767, 32767).astype(np.int64),
            np.clip(np.round(vector.imag), -32767, 32767).astype(np.int64))


def repeat_case(index, seed, num_ant, num_layer):
    """Two flat rows, one with an antenna turned against it, beside Rayleigh
    rows and neighbors. The projection leaves the flat row small beside the
    turned antenna, so its raised uplink prescale clips a forward lane."""
    rng = np.random.default_rng(seed)
    spike = np.full(num_ant, 4600.0) + 0j
    spike[0] = -32767
    own = [spike, np.full(num_ant, 4600.0) + 0j]
    own += [(rng.standard_normal(num_ant) + 1j * rng.standard_normal(num_ant)) * 4096 / np.sqrt(2)
            for _ in range(num_layer - 2)]
    neighbors = [(rng.standard_normal(num_ant) + 1j * rng.standard_normal(num_ant)) * 4096
                 / np.sqrt(2) for _ in range(NULLS)]
    rows, group_exp = num.normalize_group([quantize(v) for v in neighbors + own],
                                          [-12] * (NULLS + num_layer), neighbors=NULLS)
    entry = np.mean(np.abs(np.array(own)) ** 2) * 2.0 ** -24
    return GroupCase(slot=7, group=index, bank=index % 2, own_mask=(1 << num_layer) - 1,
                     dl_reg=bench.descriptor_term(entry * num_layer * 0.01),
                     ul_noise=bench.descriptor_term(entry * 0.01), group_exp=group_exp,
                     rows=dict(enumerate(rows[NULLS:])), layer_map=list(range(16)),
                     neighbors=dict(enumerate(rows[:NULLS])), label=f"repeat seed {seed}")


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class ScheduleBench(engine.EngineBench):
    """Counts the requests that the solve has accepted and the cycles from the
    factorization it takes to done_o, group by group."""

    def __init__(self, dut, rng, num_ant):
        super().__init__(dut, rng, num_ant)
        self.solve = dut.u_solve
        self.requests = 0
        self.start_cycle = None
        self.groups = []
        self.products = 0

    def _sample(self):
        super()._sample()
        solve = self.solve
        if int(solve.accepted.value):
            self.requests += 1
            request = VOP_REQ.unpack(int(solve.vop_req_o.value))
            self.products += int(VOP_NAMES[request["op"]] == "VOP_CMUL")
        if int(solve.factor_start.value):
            self.start_cycle = self.cycle
            self.requests = 0
        if int(solve.done_o.value) and self.start_cycle is not None:
            self.groups.append({"requests": self.requests,
                                "cycles": self.cycle - self.start_cycle})
            self.start_cycle = None


async def run_schedule(dut, calibrated):
    """Back-to-back groups at the preset maximum of layers. A calibrated run
    binds every group to one enabled commit of unit-magnitude coefficients,
    taken by the first group, so the antenna powers and with them the common
    factor stay those of the plain run."""
    num_ant, max_layer = engine.sizes()
    rng = np.random.default_rng(91)
    full = (1 << max_layer) - 1
    cases = [engine.make_case(rng, index, full, num_ant, row_exp=[0] * max_layer)
             for index in range(PLAIN_GROUPS)]
    cases += [repeat_case(len(cases) + index, seed, num_ant, max_layer)
              for index, seed in enumerate(REPEAT_SEEDS[(num_ant, max_layer)])]
    if calibrated:
        cal = num.Calibration(enable=True, count=1, row=1,
                              table=engine.cal_table(random.Random(93), num_ant, phase_only=True))
        engine.bind(cases, cal)
    ctrl = dict(engine.RESET_CTRL)
    bench = ScheduleBench(dut, random.Random(91), num_ant)
    await bench.start(ctrl)
    try:
        await bench.run(cases)
        await ClockCycles(dut.clk, 4)
    finally:
        bench.stop()
    bench.check(cases, ctrl)

    # The stated figures hold only for a common factor of one, and the kind of
    # a group is taken from the model
    kinds = []
    for case in cases:
        result = case.expected(ctrl["pivot_floor"], ctrl["dl_power_limit"],
                               rank_threshold=ctrl["rank_threshold"],
                               collapse_ratio=ctrl["collapse_ratio"]).result
        if result.detail["cb"] != 1 << 16 or result.detail["dl_shifts"]["repeated"]:
            kinds.append("out of scope")
        else:
            kinds.append("repeat" if result.detail["ul_shifts"]["repeated"] else "plain")
    out = pathlib.Path(os.environ["IVM_SCHEDULE_OUT"])
    out.write_text(json.dumps({"num_ant": num_ant, "num_layer": max_layer,
                               "groups": bench.groups, "kinds": kinds,
                               "products": bench.products}, indent=1))
    for index, (group, kind) in enumerate(zip(bench.groups, kinds)):
        dut._log.info("group %d (%s): %d solve requests in %d cycles", index, kind,
                      group["requests"], group["cycles"])


@cocotb.test()
async def solve_schedule(dut):
    await run_schedule(dut, calibrated=False)


@cocotb.test()
async def solve_schedule_cal(dut):
    await run_schedule(dut, calibrated=True)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

@pytest.fixture(scope="module", params=[("full", "plain"), ("layout", "plain"),
                                        ("full", "calibrated"), ("layout", "calibrated")],
                ids=lambda param: "-".join(param))
def schedule(request):
    preset, mode = request.param
    out = runner.BUILD / "sim" / f"solve_schedule_{preset}_{mode}.json"
    if out.exists():
        out.unlink()
    os.environ["IVM_SCHEDULE_OUT"] = str(out)
    os.environ["VNUM_PRESET"] = preset
    runner.run("ivm_weight_engine", "test_solve_schedule", ["ivm_top.f"], preset=preset,
               build_name=f"vnum_weight_engine_{preset}",
               testcase="solve_schedule_cal" if mode == "calibrated" else "solve_schedule")
    assert out.exists(), "the schedule run wrote no results"
    return dict(json.loads(out.read_text()), mode=mode)


def test_solve_schedule(schedule):
    key = (schedule["num_ant"], schedule["num_layer"])
    groups, kinds = schedule["groups"], schedule["kinds"]

    # A calibrated run issues one product per downlink layer of every group
    want_products = len(kinds) * key[1] if schedule["mode"] == "calibrated" else 0
    assert schedule["products"] == want_products, \
        f"{schedule['products']} calibrated prescales, expected {want_products}"
    want_kinds = ["plain"] * PLAIN_GROUPS + ["repeat"] * len(REPEAT_SEEDS[key])
    assert kinds == want_kinds, f"groups by kind {kinds}, expected {want_kinds}"
    assert len(groups) == len(kinds), f"{len(groups)} groups timed of {len(kinds)}"
    for index, (group, kind) in enumerate(zip(groups, kinds)):
        want_requests = stated_requests(*key, kind)
        want_cycles = STATED_CYCLES[key][kind]
        assert group["requests"] == want_requests, \
            f"group {index} ({kind}): {group['requests']} solve requests, stated {want_requests}"
        assert group["cycles"] == want_cycles, \
            f"group {index} ({kind}): {group['cycles']} solve cycles, stated {want_cycles}"
