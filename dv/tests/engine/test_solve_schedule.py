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

import test_weight_engine as engine  # noqa: E402
from common import runner  # noqa: E402

# Solve cycles per group at (antennas, layers), without a repeated forward pass
# and with a common factor of one (Numerics Specification, section 7.5)
STATED_CYCLES = {(64, 16): 919, (16, 4): 153}
GROUPS = 6


def stated_requests(num_ant, num_layer):
    return 2 * num_layer ** 2 + 12 * num_layer + num_layer * num_ant // 8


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

    def _sample(self):
        super()._sample()
        solve = self.solve
        if int(solve.accepted.value):
            self.requests += 1
        if int(solve.factor_start.value):
            self.start_cycle = self.cycle
            self.requests = 0
        if int(solve.done_o.value) and self.start_cycle is not None:
            self.groups.append({"requests": self.requests,
                                "cycles": self.cycle - self.start_cycle})
            self.start_cycle = None


@cocotb.test()
async def solve_schedule(dut):
    """Back-to-back groups at the preset maximum of layers."""
    num_ant, max_layer = engine.sizes()
    rng = np.random.default_rng(91)
    full = (1 << max_layer) - 1
    cases = [engine.make_case(rng, index, full, num_ant, row_exp=[0] * max_layer)
             for index in range(GROUPS)]
    ctrl = dict(engine.RESET_CTRL)
    bench = ScheduleBench(dut, random.Random(91), num_ant)
    await bench.start(ctrl)
    try:
        await bench.run(cases)
        await ClockCycles(dut.clk, 4)
    finally:
        bench.stop()
    bench.check(cases, ctrl)

    # The stated figures hold only for groups without a repeat and with cb = 1
    scope = []
    for case in cases:
        result = case.expected(ctrl["pivot_floor"], ctrl["dl_power_limit"]).result
        repeated = result.detail["dl_shifts"]["repeated"] or result.detail["ul_shifts"]["repeated"]
        scope.append(not repeated and result.detail["cb"] == 1 << 16)
    out = pathlib.Path(os.environ["IVM_SCHEDULE_OUT"])
    out.write_text(json.dumps({"num_ant": num_ant, "num_layer": max_layer,
                               "groups": bench.groups, "in_scope": scope}, indent=1))
    for index, group in enumerate(bench.groups):
        dut._log.info("group %d: %d solve requests in %d cycles", index, group["requests"],
                      group["cycles"])


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

@pytest.fixture(scope="module", params=["full", "layout"])
def schedule(request):
    preset = request.param
    out = runner.BUILD / "sim" / f"solve_schedule_{preset}.json"
    if out.exists():
        out.unlink()
    os.environ["IVM_SCHEDULE_OUT"] = str(out)
    os.environ["VNUM_PRESET"] = preset
    runner.run("ivm_weight_engine", "test_solve_schedule", ["ivm_top.f"], preset=preset,
               build_name=f"vnum_weight_engine_{preset}", testcase="solve_schedule")
    assert out.exists(), "the schedule run wrote no results"
    return json.loads(out.read_text())


def test_solve_schedule(schedule):
    key = (schedule["num_ant"], schedule["num_layer"])
    groups = schedule["groups"]
    assert len(groups) == GROUPS, f"{len(groups)} groups timed of {GROUPS}"
    assert all(schedule["in_scope"]), "a group repeats its forward pass or scales its rows"
    want_requests = stated_requests(*key)
    want_cycles = STATED_CYCLES[key]
    for index, group in enumerate(groups):
        assert group["requests"] == want_requests, \
            f"group {index}: {group['requests']} solve requests, stated {want_requests}"
        assert group["cycles"] == want_cycles, \
            f"group {index}: {group['cycles']} solve cycles, stated {want_cycles}"
