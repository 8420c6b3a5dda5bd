# ============================================================================
# test_top_solve.py
# Solve saturation counters and zero own rows on ivm_top
# ============================================================================

import dataclasses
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
from common.env import PRESETS  # noqa: E402
from engine_bench import descriptor_term  # noqa: E402
from model import reference as ref  # noqa: E402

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
# Zero own rows
# ----------------------------------------------------------------------------

# Equal spike rows of this height on antenna 0 keep every row at the set
# prescale, and without a noise term and with PIVOT_FLOOR at 0 their uplink
# forward pass clips one lane. A gain on a zero row beside them would repeat
# that pass and add one count to CNT_SOLVE_SAT.
SPIKE           = 16869
SINR_NO_GAIN    = 0x80


def zero_user():
    return 5 if preset() == "full" else 1


def preset_size():
    cfg = PRESETS[preset()]
    return cfg["NUM_ANT"], cfg["NUM_LAYER"]


def zero_row_plans(rng):
    """Groups of the class in which the own row of zero_user() is all zeros,
    with every user on the lane of its own index."""
    num_ant, num_layer = preset_size()
    user = zero_user()
    full = (1 << num_layer) - 1
    sparse = 1 | 1 << user | 1 << (num_layer - 1)
    cases = ((full, 0x00, None), (full, 0x00, 29.0), (full, 0xFF, None), (full, 0xFF, 29.0),
             (sparse, 0xA5, None))
    plans = []
    for group, (own_mask, null_mask, cond) in enumerate(cases):
        layers, nulls = nb.popcount(own_mask), nb.popcount(null_mask)
        plan = nb.plan_group(rng, group, own_mask, null_mask, num_ant, cond=cond,
                             layer_map=list(range(16)),
                             label=f"K={layers} L={nulls} {'cond 29' if cond else 'Rayleigh'}")
        zeros = np.zeros(num_ant, dtype=np.int64)
        plan.mantissa[plan.users.index(user)] = (zeros, zeros.copy())
        plans.append(plan)
    return plans


def spike_plans():
    """Two equal spike rows beside the zero row, which lies between them in the
    first group and ahead of them in the second. The two neighbor rows of the
    second group are zero on antenna 0, so the projection leaves the own rows
    as they are."""
    num_ant, _ = preset_size()
    user = zero_user()
    rng = np.random.default_rng(75)
    spike = np.zeros(num_ant, dtype=np.int64)
    spike[0] = SPIKE
    plans = []
    for group, (users, nulls) in enumerate((((user - 1, user, user + 1), 0),
                                            ((user, user + 1, user + 2), 2))):
        neighbors = nb.quantize(ref.rayleigh(rng, nulls, num_ant), 4096.0) if nulls else []
        for re, im in neighbors:
            re[0] = im[0] = 0
        mantissa = [(np.zeros_like(spike), np.zeros_like(spike)) if u == user
                    else (spike.copy(), np.zeros_like(spike)) for u in users]
        plans.append(nb.NullPlan(group=group, own_mask=sum(1 << u for u in users),
                                 null_mask=(1 << nulls) - 1, layer_map=list(range(16)),
                                 mantissa=mantissa, row_exp=[sat.ROW_EXP] * 3,
                                 neighbor_mantissa=neighbors,
                                 neighbor_exp=[sat.ROW_EXP] * nulls,
                                 label=f"K=3 L={nulls} equal spike rows"))
    return plans


def without_user(plan, user, control):
    """The same group with the row of one own user left out, solved by the model."""
    keep = [k for k, u in enumerate(plan.users) if u != user]
    reduced = dataclasses.replace(plan, own_mask=plan.own_mask & ~(1 << user),
                                  mantissa=[plan.mantissa[k] for k in keep],
                                  row_exp=[plan.row_exp[k] for k in keep], weights=None)
    reduced.compute(control)
    return reduced


def check_zero_row(plan, reduced, words, sides, user):
    """The written group against the rules for an own row that is zero on
    arrival. The layer is collapsed with zero weights, gain and error, and
    every other layer is written as in the group without that user."""
    name = f"group {plan.group} ({plan.label})"
    layer = plan.users.index(user)
    entry = next((s for s in sides if s["group"] == plan.group), None)
    if entry is None:
        return [f"{name}: no side entry"]
    side, want = entry["side"], reduced.weights
    others = [k for k in range(len(plan.users)) if k != layer]
    errors = []

    # Collapse flag, gain and error of the zero layer
    below = want.collapsed & ((1 << layer) - 1)
    want_collapsed = below | 1 << layer | (want.collapsed ^ below) << 1
    if side["collapsed"] != want_collapsed:
        errors.append(f"{name}: side.collapsed {side['collapsed']:#x}, expected "
                      f"{want_collapsed:#x}")
    if entry["gain"][layer] or entry["error"][layer]:
        errors.append(f"{name}: zero layer {layer} has gain {entry['gain'][layer]} and error "
                      f"{entry['error'][layer]}")

    # Weight words, all zero for the zero layer
    written = {}
    for word in words:
        if word["group"] == plan.group:
            written.setdefault((word["dir"], word["layer"]), []).append(word["data"])
    for direction, layers in ((0, want.dl_words), (1, want.ul_words)):
        if written.get((direction, layer), [1]) != [0] * len(layers[0]):
            errors.append(f"{name}: words of zero layer {layer} in direction {direction} are "
                          f"missing or not zero")
        for k, layer_words in zip(others, layers):
            if written.get((direction, k)) != layer_words:
                errors.append(f"{name}: direction {direction} layer {k} differs from the group "
                              f"without user {user}")

    # Exponents, gains and rank of the other layers
    count = len(others)
    if side["dl_exp"] != want.dl_exp & 0xFF or \
            [side["ul_exp"][k] for k in others] != [e & 0xFF for e in want.ul_exp[:count]]:
        errors.append(f"{name}: exponents differ from the group without user {user}")
    if [entry["gain"][k] for k in others] != want.gain[:count] or \
            [entry["error"][k] for k in others] != want.error[:count]:
        errors.append(f"{name}: gains differ from the group without user {user}")
    if side["rank"] != want.rank:
        errors.append(f"{name}: rank {side['rank']}, {want.rank} without user {user}")
    return errors


async def check_zero_row_status(env, plans, reduced, user):
    """Counters, error log and the SINR code of the lane of the zero user. The
    saturation counters must equal those of the groups without that user."""
    errors = []
    for name, want in (("ERR_STATUS", 0), ("CNT_GROUP_MALFORMED", 0),
                       ("CNT_RANK_DROP", sum(len(p.neighbors) - p.weights.rank for p in reduced)),
                       ("CNT_LAYER_COLLAPSE", sum(nb.popcount(p.weights.collapsed) + 1
                                                  for p in reduced)),
                       ("CNT_SOLVE_SAT", sum(p.weights.solve_sat for p in reduced)),
                       ("CNT_BASIS_SAT", sum(p.weights.basis_sat for p in reduced))):
        seen = await env.read(name)
        if seen != want:
            errors.append(f"{name} reads {seen}, expected {want}")
    code = env.layer_sink.beats[-1].user >> (16 + 8 * user) & 0xFF
    register = await env.read(f"SINR[{user}]")
    if code != SINR_NO_GAIN or register != (1 << 8 | SINR_NO_GAIN):
        errors.append(f"lane {user} of the zero user: code {code:#x} on tlast, SINR[{user}] "
                      f"reads {register:#x}, expected {SINR_NO_GAIN:#x} and valid")
    return errors


@cocotb.test()
async def zero_row(dut):
    """One own row of zeros in groups of the class with 0, 4 and 8 nulls. Every
    word is checked against the model and against the group without that
    user, with the collapse flag, no saturated operation, and the accuracy
    targets of the other users against float64 without the zero user."""
    rng = np.random.default_rng(76)
    user = zero_user()
    plans = zero_row_plans(rng)
    env, errors, words, sides, _ = await run_slot(dut, 7, plans, seed=76)
    reduced = [without_user(plan, user, env.control) for plan in plans]
    for plan, alone in zip(plans, reduced):
        errors += check_zero_row(plan, alone, words, sides, user)
    errors += await check_zero_row_status(env, plans, reduced, user)
    for alone in reduced:
        if alone.weights.solve_sat or alone.weights.basis_sat:
            errors.append(f"group {alone.group} ({alone.label}): saturated operations in the "
                          f"model without user {user}")

    # Accuracy of the other users, with the zero layer left out of float64
    for plan in plans:
        dl_weights, ul_weights, _ = nb.captured_weights(words, sides, plan, env.num_ant)
        zero_mask = 1 << plan.users.index(user)
        weight_error, sinr = nb.accuracy(plan, dl_weights, ul_weights, zero_mask,
                                         env.control.dl_power_limit)
        depth = max(nb.null_depths(plan, dl_weights, ul_weights, zero_mask)) \
            if plan.neighbors else None
        dut._log.info("group %d (%s), user %d zero: downlink weight error %.1f dB, uplink SINR "
                      "within %.3f dB of float64%s", plan.group, plan.label, user, weight_error,
                      sinr, "" if depth is None else f", null depth {depth:.1f} dB")
        if weight_error > WEIGHT_ERROR_DB or sinr > nb.SINR_TARGET_DB:
            errors.append(f"group {plan.group} ({plan.label}): downlink weight error "
                          f"{weight_error:.1f} dB, uplink SINR off float64 by {sinr:.3f} dB")
        if depth is not None and depth > nb.NULL_DEPTH_DB:
            errors.append(f"group {plan.group} ({plan.label}): null depth {depth:.1f} dB")
    nb.report(dut._log, errors)


@cocotb.test()
async def zero_row_spikes(dut):
    """A zero own row beside two equal spike rows, with no noise terms and
    PIVOT_FLOOR at 0, so that the uplink forward pass clips a lane while every
    other row keeps the set prescale. The zero row takes no gain, so the pass
    is not repeated and CNT_SOLVE_SAT reads what the groups without the zero
    user give."""
    user = zero_user()
    plans = spike_plans()
    control = nb.Control(pivot_floor=0)
    env, errors, words, sides, counters = await run_slot(dut, 8, plans, seed=77,
                                                         control=control)
    reduced = [without_user(plan, user, control) for plan in plans]
    for plan, alone in zip(plans, reduced):
        errors += check_zero_row(plan, alone, words, sides, user)
    errors += await check_zero_row_status(env, plans, reduced, user)
    dut._log.info("equal spike rows: CNT_SOLVE_SAT reads %d, %d in the groups without user %d",
                  counters["CNT_SOLVE_SAT"], sum(p.weights.solve_sat for p in reduced), user)
    if not all(alone.weights.solve_sat for alone in reduced):
        errors.append("the model saturates no solve lane without the zero user, so a repeat "
                      "could not be seen")
    nb.report(dut._log, errors)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["saturation_channels", "saturation_counter", "class_groups", "basis_counter",
         "zero_row", "zero_row_spikes"]
LAYOUT_CASES = ["zero_row", "zero_row_spikes"]


def run_case(preset_name, case):
    from common import runner
    os.environ["VNULL_PRESET"] = preset_name
    runner.run("ivm_top", "test_top_solve", ["ivm_top.f"], preset=preset_name,
               build_name=f"vtop_{preset_name}", testcase=case, seed=SIM_SEED)


@pytest.mark.parametrize("case", CASES)
def test_top_solve(case):
    run_case("full", case)


@pytest.mark.parametrize("case", LAYOUT_CASES)
def test_top_solve_layout(case):
    run_case("layout", case)
