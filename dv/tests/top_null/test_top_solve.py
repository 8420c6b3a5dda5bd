# ============================================================================
# test_top_solve.py
# Weight engine saturation counters on ivm_top
# ============================================================================

import os
import pathlib
import sys

import numpy as np
import pytest

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE, DV / "tests" / "engine", DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

import accuracy_groups as acc  # noqa: E402
import null_bench as nb  # noqa: E402
import test_saturation_cases as sat  # noqa: E402
from engine_bench import descriptor_term  # noqa: E402

SIM_SEED = 2
WEIGHT_ERROR_DB = -40.0


def preset():
    return os.environ.get("VNULL_PRESET", "full")


# ----------------------------------------------------------------------------
# Groups
# ----------------------------------------------------------------------------

def near_collinear_channel():
    """Two rows that differ by 100 in one lane, with no regularization. The
    Cholesky pivot of the second row falls under the floor, and the backward
    partial sums exceed the headroom of the solve."""
    own = [sat.flat_row(20000), sat.real_row([20100] + [20000] * (sat.NUM_ANT - 1))]
    return own, [], 0.0, 0.0


def channel_plan(group, channel):
    own, neighbors, dl_term, ul_term = channel
    layers = len(own)
    return nb.NullPlan(group=group, own_mask=(1 << layers) - 1,
                       null_mask=(1 << len(neighbors)) - 1, layer_map=list(range(16)),
                       mantissa=own, row_exp=[sat.ROW_EXP] * layers,
                       neighbor_mantissa=neighbors, neighbor_exp=[sat.ROW_EXP] * len(neighbors),
                       dl_reg=descriptor_term(dl_term), ul_noise=descriptor_term(ul_term))


# Seed of each class group, the one of the 69 seeds of make accuracy-tail with
# the largest solve lane in the model (75,902 at most, against a lane limit of
# 131,071)
CLASS_SEEDS = {
    ("natural", 0.0, 0): 65, ("10", 0.0, 0): 8,  ("20", 0.0, 0): 3,
    ("29", 0.0, 0): 53,      ("29weak", 0.0, 0): 31,
    ("natural", 0.0, 8): 1,  ("10", 0.0, 8): 61, ("20", 0.0, 8): 39,
    ("29", 0.0, 8): 67,      ("29weak", 0.0, 8): 36,
    ("natural", 10.0, 0): 35, ("natural", 20.0, 8): 46,
}


def class_plan(group, cond, spread, nulls):
    """A group of the accuracy sweep, drawn as make accuracy draws it."""
    seed = CLASS_SEEDS[(cond, spread, nulls)]
    point = {"cond": cond, "dl_snr": 30.0 if spread else 20.0, "spread": spread,
             "nulls": nulls, "seed": seed, "reported": False}
    drawn = acc.plan_point(point, group)
    return nb.NullPlan(group=group, own_mask=drawn.own_mask, null_mask=(1 << nulls) - 1,
                       layer_map=list(drawn.layer_map), mantissa=drawn.mantissa,
                       row_exp=list(drawn.row_exp), neighbor_mantissa=drawn.neighbor_mantissa,
                       neighbor_exp=[acc.ROW_EXP] * nulls, dl_reg=drawn.dl_reg,
                       ul_noise=drawn.ul_noise, noise_var=drawn.noise_var,
                       label=f"{acc.ul_name(point)} seed {seed}")


def class_plans():
    """The class groups and the three review channels, 15 groups in one slot
    so that the descriptor queue never fills."""
    plans = [class_plan(group, *key) for group, key in enumerate(CLASS_SEEDS)]
    for name in sat.CHANNELS:
        plan = channel_plan(len(plans), sat.CHANNELS[name]())
        plan.label = name
        plans.append(plan)
    return plans


async def run_slot(dut, slot, plans, seed, control=None):
    """Load one slot, check every write and both streams against the model, and
    compare the pivot and saturation counters with the model."""
    rng = np.random.default_rng(seed)
    env = await nb.start_env(dut, seed=seed, num_groups=len(plans), control=control)
    tap = nb.WriteTap(dut)
    for plan in plans:
        plan.compute(env.control)
    run = nb.SlotRun(env, tap, slot, plans, len(plans))
    await run.load()
    errors, words, sides = nb.check_writes(tap, slot, plans)
    errors += await run.stream(rng)
    counters = {}
    for name, want in (("CNT_PIVOT_FLOOR", sum(p.weights.pivot_hits for p in plans)),
                       ("CNT_SOLVE_SAT", sum(p.weights.solve_sat for p in plans)),
                       ("CNT_BASIS_SAT", sum(p.weights.basis_sat for p in plans))):
        counters[name] = await env.read(name)
        if counters[name] != want:
            errors.append(f"{name} reads {counters[name]}, model {want}")
    return env, errors, words, sides, counters


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test(skip=preset() != "full")
async def saturation_channels(dut):
    """The review channels that once saturated a solve lane: bit-exact weights,
    the float64 weight error target, and a solve saturation counter at zero."""
    names = list(sat.CHANNELS)
    plans = [channel_plan(group, sat.CHANNELS[name]()) for group, name in enumerate(names)]
    for plan, name in zip(plans, names):
        plan.label = name
    env, errors, words, sides, counters = await run_slot(dut, 3, plans, seed=71)
    for group, (plan, name) in enumerate(zip(plans, names)):
        dl_got, ul_got, _ = nb.captured_weights(words, sides, plan, env.num_ant)
        dl_want, ul_want = sat.Channel(group, name).reference(env.control.dl_power_limit)
        dl_error, ul_error = sat.error_db(dl_got, dl_want), sat.error_db(ul_got, ul_want)
        dut._log.info("%s: weight error %.1f dB downlink, %.1f dB uplink, %d saturated solve "
                      "operations in the model", name, dl_error, ul_error,
                      plan.weights.solve_sat)
        if max(dl_error, ul_error) > WEIGHT_ERROR_DB:
            errors.append(f"{name}: weight error {dl_error:.1f} dB downlink, {ul_error:.1f} dB "
                          f"uplink, target {WEIGHT_ERROR_DB} dB")
    if counters["CNT_SOLVE_SAT"]:
        errors.append(f"CNT_SOLVE_SAT reads {counters['CNT_SOLVE_SAT']} after the review "
                      f"channels")
    nb.report(dut._log, errors)


@cocotb.test(skip=preset() != "full")
async def saturation_counter(dut):
    """A near-singular group without regularization saturates the backward
    pass. CNT_SOLVE_SAT counts the saturated operations of the model and
    clears on a write."""
    plans = [channel_plan(0, near_collinear_channel())]
    plans[0].label = "near collinear"
    env, errors, _, _, counters = await run_slot(dut, 4, plans, seed=72)
    dut._log.info("near collinear rows: %d pivot floor hits and %d saturated solve operations "
                  "in the model, CNT_SOLVE_SAT reads %d", plans[0].weights.pivot_hits,
                  plans[0].weights.solve_sat, counters["CNT_SOLVE_SAT"])
    if not plans[0].weights.solve_sat:
        errors.append("the model saturates no solve lane, so the counter is not exercised")
    await env.write("CNT_SOLVE_SAT", 0)
    cleared = await env.read("CNT_SOLVE_SAT")
    if cleared:
        errors.append(f"CNT_SOLVE_SAT reads {cleared} after a write")
    nb.report(dut._log, errors)


@cocotb.test(skip=preset() != "full")
async def class_groups(dut):
    """Groups across the accuracy class and the review channels: every written
    word equal to the model, and no saturated operation of the solve, the
    basis or the projection."""
    plans = class_plans()
    env, errors, _, _, counters = await run_slot(dut, 5, plans, seed=73)
    for plan in plans:
        if plan.weights.solve_sat or plan.weights.basis_sat:
            errors.append(f"group {plan.group} ({plan.label}): {plan.weights.solve_sat} solve "
                          f"and {plan.weights.basis_sat} basis operations saturate in the model")
    for name in ("CNT_SOLVE_SAT", "CNT_BASIS_SAT"):
        if counters[name]:
            errors.append(f"{name} reads {counters[name]} after the class groups")
    dut._log.info("%d groups of the class, CNT_SOLVE_SAT reads %d, CNT_BASIS_SAT reads %d",
                  len(plans), counters["CNT_SOLVE_SAT"], counters["CNT_BASIS_SAT"])
    nb.report(dut._log, errors)


@cocotb.test(skip=preset() != "full")
async def basis_counter(dut):
    """Dependent neighbor rows kept with RANK_THRESHOLD at 0 make a projection
    lane clip. CNT_BASIS_SAT counts the saturated operations of the model and
    clears on a write."""
    rng = np.random.default_rng(74)
    plans = [nb.dependent_basis_plan(rng, 0, sat.NUM_ANT)]
    env, errors, _, _, counters = await run_slot(dut, 6, plans, seed=74,
                                                 control=nb.Control(rank_threshold=0))
    weights = plans[0].weights
    nulled = weights.result.detail["nulling"]
    dut._log.info("dependent basis: rank %d of 8, largest projection lane %d, %d saturated "
                  "basis operations in the model, CNT_BASIS_SAT reads %d", weights.rank,
                  nulled.lane_peak, weights.basis_sat, counters["CNT_BASIS_SAT"])
    if not weights.basis_sat:
        errors.append("the model saturates no basis or projection lane, so the counter is "
                      "not exercised")
    await env.write("CNT_BASIS_SAT", 0)
    cleared = await env.read("CNT_BASIS_SAT")
    if cleared:
        errors.append(f"CNT_BASIS_SAT reads {cleared} after a write")
    nb.report(dut._log, errors)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["saturation_channels", "saturation_counter", "class_groups", "basis_counter"]


@pytest.mark.parametrize("case", CASES)
def test_top_solve(case):
    from common import runner
    os.environ["VNULL_PRESET"] = "full"
    runner.run("ivm_top", "test_top_solve", ["ivm_top.f"], preset="full", build_name="vtop_full",
               testcase=case, seed=SIM_SEED)
