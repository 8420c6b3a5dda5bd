# ============================================================================
# test_top_null.py
# Nulling weights, null depth and engine rate on ivm_top
# ============================================================================

import os
import pathlib
import sys

import numpy as np
import pytest

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE, HERE.parent / "top_cal"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

import accuracy_bench as ab  # noqa: E402
import null_bench as nb  # noqa: E402
from model import nulling  # noqa: E402
from model import reference as ref  # noqa: E402

# Random-init seed of the simulator, as in the other top-level tests
SIM_SEED = 2


def preset():
    return os.environ.get("VNULL_PRESET", "full")


# ----------------------------------------------------------------------------
# Common checks
# ----------------------------------------------------------------------------

async def run_and_check(dut, env, tap, rng, slot, plans, num_groups, limit=600000,
                        depth_groups=None, accuracy_groups=None, stream=True):
    """Load a slot, check every write and both streams against the model, the
    basis bound and the counters, and the null depth and accuracy of the groups
    named (all groups by default)."""
    for plan in plans:
        plan.compute(env.control)
    run = nb.SlotRun(env, tap, slot, plans, num_groups)
    await run.load(limit=limit)
    errors, words, sides = nb.check_writes(tap, slot, plans)
    if stream:
        errors += await run.stream(rng)

    # Q^H Q of the model basis
    bounds = nb.basis_errors(plans)
    for group, error in bounds.items():
        if error > nulling.BASIS_BOUND:
            errors.append(f"group {group}: model basis |Q^H Q - I| {error:.3g} above "
                          f"{nulling.BASIS_BOUND:.3g}")
    if bounds:
        dut._log.info("largest model |Q^H Q - I| %.3g over %d groups (bound %.3g)",
                      max(bounds.values()), len(bounds), nulling.BASIS_BOUND)

    # Counters, and descriptors with nulls taken without an error
    for name in ("ERR_STATUS", "CNT_DESC_REJECT", "CNT_PIVOT_FLOOR"):
        seen = await env.read(name)
        want = sum(p.weights.pivot_hits for p in plans if p.computed) \
            if name == "CNT_PIVOT_FLOOR" else 0
        if seen != want:
            errors.append(f"{name} reads {seen:#x}, model {want:#x}")
    drops = sum(len(p.neighbors) - p.weights.rank for p in plans if p.computed)
    collapsed = sum(bin(p.weights.collapsed).count("1") for p in plans if p.computed)
    for name, want in (("CNT_RANK_DROP", drops), ("CNT_LAYER_COLLAPSE", collapsed)):
        seen = await env.read(name)
        if seen != want:
            errors.append(f"{name} reads {seen}, model {want}")

    # Null depth and accuracy from the weights the engine wrote
    depths = {}
    for plan in plans:
        if not plan.computed or not plan.neighbors:
            continue
        if not any(side["group"] == plan.group for side in sides):
            errors.append(f"group {plan.group}: no side entry, so no null depth")
            continue
        dl_weights, ul_weights, side = nb.captured_weights(words, sides, plan, env.num_ant)
        collapsed_mask = side["collapsed"]
        if collapsed_mask == (1 << len(plan.users)) - 1:
            continue

        # Zero weights have no leakage, so they must not count as deep nulls
        live = [k for k in range(len(plan.users)) if not collapsed_mask >> k & 1]
        if not all(np.any(dl_weights[:, k]) and np.any(ul_weights[k]) for k in live):
            errors.append(f"group {plan.group}: a layer that is not collapsed has zero weights")
            continue
        depths[plan.group] = nb.null_depths(plan, dl_weights, ul_weights, collapsed_mask)
        label = plan.label
        asserted = depth_groups is None or plan.group in depth_groups
        accurate = accuracy_groups is None or plan.group in accuracy_groups
        dl, ul = depths[plan.group]
        evm, sinr = nb.accuracy(plan, dl_weights, ul_weights, collapsed_mask,
                                env.control.dl_power_limit)
        dut._log.info("group %d (%s): null depth %.1f dB downlink, %.1f dB uplink%s, weight "
                      "error %.1f dB, uplink SINR within %.3f dB of float64%s", plan.group,
                      label, dl, ul, "" if asserted else " (not asserted)", evm, sinr,
                      "" if accurate else " (not asserted)")
        if asserted and (dl > nb.NULL_DEPTH_DB or ul > nb.NULL_DEPTH_DB):
            errors.append(f"group {plan.group} ({label}): null depth {dl:.1f} dB downlink, "
                          f"{ul:.1f} dB uplink, target {nb.NULL_DEPTH_DB} dB")
        if accurate and (evm > nb.EVM_TARGET_DB or sinr > nb.SINR_TARGET_DB):
            errors.append(f"group {plan.group} ({label}): downlink weight error {evm:.1f} dB, "
                          f"uplink SINR off float64 by {sinr:.3f} dB")
    asserted = [pair for group, pair in depths.items()
                if depth_groups is None or group in depth_groups]
    if asserted:
        worst = max(max(pair) for pair in asserted)
        dut._log.info("worst asserted null depth %.1f dB over %d groups", worst, len(asserted))
    nb.report(dut._log, errors)
    return run, depths


def own_masks(rng, env, layers):
    return nb.random_mask(rng, layers, env.num_layer)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def null_depth(dut):
    """One to eight nulls, natural Rayleigh draws and stacked channels shaped to a
    condition number of 29, random layer counts, downlink and uplink."""
    rng = np.random.default_rng(61)
    groups = 16
    env = await nb.start_env(dut, seed=61, num_groups=groups, sink_ready=0.9, source_gap=0.05)
    tap = nb.WriteTap(dut)
    plans = []
    for nulls in range(1, 9):
        for shaped in (False, True):
            group = len(plans)
            layers = int(rng.integers(1, env.num_layer + 1))
            plans.append(nb.plan_group(
                rng, group, own_masks(rng, env, layers), nb.random_mask(rng, nulls, 8),
                env.num_ant, cond=29.0 if shaped else None,
                label=f"K={layers} L={nulls} {'cond 29' if shaped else 'Rayleigh'}"))
    await run_and_check(dut, env, tap, rng, 3, plans, groups)
    for plan in plans:
        assert plan.weights.rank == len(plan.neighbors), \
            f"{plan.label}: model kept {plan.weights.rank} of {len(plan.neighbors)} rows"
    assert tap.active_cycles[nb.ENG_ORTH] and tap.active_cycles[nb.ENG_PROJ], \
        f"orth and proj activity {tap.active_cycles}"


@cocotb.test()
async def empty_null_set(dut):
    """No neighbor rows: weights equal those of the path without nulling, and the
    orthonormalizer and projection never become active."""
    rng = np.random.default_rng(62)
    groups = 4
    env = await nb.start_env(dut, seed=62, num_groups=groups)
    tap = nb.WriteTap(dut)
    plans = []
    for group in range(groups):
        layers = int(rng.integers(1, env.num_layer + 1))
        plans.append(nb.plan_group(rng, group, own_masks(rng, env, layers), 0, env.num_ant,
                                   label=f"K={layers} L=0"))
    await run_and_check(dut, env, tap, rng, 4, plans, groups)

    # The nulling model must reduce to the plain group solve
    for plan in plans:
        rows = dict(zip(plan.users, nb.num.normalize_group(plan.mantissa, plan.row_exp)[0]))
        group_exp = plan.weights.group_exp
        plain = nb.num.engine_group(plan.own_mask, plan.layer_map, plan.dl_reg, plan.ul_noise,
                                    rows, group_exp, env.control.pivot_floor,
                                    env.control.dl_power_limit)
        assert plain.dl_words == plan.weights.dl_words and \
            plain.ul_words == plan.weights.ul_words and plain.side() == plan.weights.side(), \
            f"group {plan.group}: nulling model differs from the plain solve"
    assert tap.active_cycles == {nb.ENG_ORTH: 0, nb.ENG_PROJ: 0}, \
        f"orth and proj active for {tap.active_cycles} cycles with an empty nulling set"


@cocotb.test()
async def collinear_neighbor(dut):
    """A neighbor row parallel to one own row: that layer is flagged and gets
    zero weights, the other layers keep their nulls."""
    rng = np.random.default_rng(63)
    groups = 3
    env = await nb.start_env(dut, seed=63, num_groups=groups)
    tap = nb.WriteTap(dut)
    plans = []
    for group, (layers, nulls) in enumerate(((env.num_layer, 1), (min(3, env.num_layer), 4),
                                             (2, 8))):
        own, neighbor = ref.stacked_channel(rng, layers, nulls, env.num_ant)
        target = int(rng.integers(layers))
        neighbor[int(rng.integers(nulls))] = ref.collinear_row(rng, own[target])
        plan = nb.plan_group(rng, group, own_masks(rng, env, layers),
                             nb.random_mask(rng, nulls, 8), env.num_ant, own=own,
                             neighbor=neighbor, label=f"K={layers} L={nulls} layer {target}")
        plan.collinear_layer = target
        plans.append(plan)
    await run_and_check(dut, env, tap, rng, 5, plans, groups)
    for plan in plans:
        assert plan.weights.collapsed == 1 << plan.collinear_layer, \
            f"{plan.label}: model collapsed mask {plan.weights.collapsed:#x}"


@cocotb.test()
async def rank_deficient_full_load(dut):
    """Every layer plus eight nulls, with the stacked rows near rank deficiency
    and one own row close to the span of the neighbor rows."""
    rng = np.random.default_rng(64)
    groups = 4
    env = await nb.start_env(dut, seed=64, num_groups=groups)
    tap = nb.WriteTap(dut)
    layers = env.num_layer
    mask = (1 << layers) - 1
    plans = []
    for group, cond in enumerate((29.0, 300.0, 3000.0)):
        plans.append(nb.plan_group(rng, group, mask, 0xFF, env.num_ant, cond=cond,
                                   label=f"K={layers} L=8 cond {cond:.0f}"))
    own, neighbor = ref.stacked_channel(rng, layers, 8, env.num_ant)
    mix = ref.rayleigh(rng, 1, 8)[0] @ neighbor
    own[0] = mix / np.linalg.norm(mix) * np.linalg.norm(own[0]) + 0.02 * own[0]
    plans.append(nb.plan_group(rng, 3, mask, 0xFF, env.num_ant, own=own, neighbor=neighbor,
                               label=f"K={layers} L=8 own row near the span"))
    await run_and_check(dut, env, tap, rng, 6, plans, groups, depth_groups={0},
                        accuracy_groups={0})
    assert plans[3].weights.collapsed & 1, \
        f"model kept layer 0 near the neighbor span (collapsed {plans[3].weights.collapsed:#x})"


@cocotb.test()
async def dependent_neighbors(dut):
    """Neighbor rows that depend on each other: repeated, a rotated copy and a
    sum of two. The model drops them under the rank threshold."""
    rng = np.random.default_rng(65)
    groups = 3
    env = await nb.start_env(dut, seed=65, num_groups=groups)
    tap = nb.WriteTap(dut)
    layers = min(3, env.num_layer)
    plans = []
    for group, nulls in enumerate((2, 5, 8)):
        plan = nb.plan_group(rng, group, own_masks(rng, env, layers),
                             nb.random_mask(rng, nulls, 8), env.num_ant, rms=2048.0,
                             label=f"K={layers} L={nulls} dependent")
        rows = plan.neighbor_mantissa

        # Exact integer combinations, so the dependence survives quantization
        rows[-1] = (rows[0][0].copy(), rows[0][1].copy())
        if nulls >= 5:
            rows[-2] = (rows[1][0] - rows[1][1], rows[1][0] + rows[1][1])
            rows[-3] = (rows[0][0] + rows[1][0], rows[0][1] + rows[1][1])
        plans.append(plan)
    await run_and_check(dut, env, tap, rng, 7, plans, groups)
    for plan, drops in zip(plans, (1, 3, 3)):
        assert len(plan.neighbors) - plan.weights.rank == drops, \
            f"{plan.label}: model dropped {len(plan.neighbors) - plan.weights.rank} rows, " \
            f"expected {drops}"


def neighbor_offset(db, own_exp=-12):
    """Neighbor exponent and float factor that put the neighbor rows ``db``
    above the own rows."""
    step = int(np.floor(db / (20 * np.log10(2))))
    return own_exp + step, 10 ** (db / 20) / 2.0 ** step


@cocotb.test()
async def extreme_exponents(dut):
    """Group exponents at both ends of their range, and neighbor rows from 60 dB
    below to 36 dB above the own rows. Neighbor rows are normalized with an
    exponent of their own, so every null is asserted. The group with
    exponent -46 has rows of single-bit mantissas."""
    rng = np.random.default_rng(66)
    layers = 4
    full = 32767
    cases = [(31, 31, 1.0, 4096.0, full, "row_exp 31"),
             (-32, -32, 1.0, 4096.0, full, "row_exp -32"),
             (-12, -6, 1.0, 4096.0, full, "neighbors +6"),
             (-6, -16, 1.0, 4096.0, full, "neighbors -10")]
    for db in (-54, -48, -30, 20):
        neighbor_exp, factor = neighbor_offset(db)
        cases.append((-12, neighbor_exp, factor, 4096.0, full, f"neighbors {db:+d} dB"))
    cases += [(31, 31, 1.0, 16384.0, full, "group_exp 31"),
              (-32, -32, 1.0, 0.8, 1, "group_exp -46")]
    groups = len(cases)
    env = await nb.start_env(dut, seed=66, num_groups=groups)
    tap = nb.WriteTap(dut)
    layers = min(layers, env.num_layer)
    plans = []
    for group, (own_exp, neighbor_exp, factor, rms, limit, label) in enumerate(cases):
        own, neighbor = ref.stacked_channel(rng, layers, 4, env.num_ant)
        plan = nb.plan_group(rng, group, own_masks(rng, env, layers), nb.random_mask(rng, 4, 8),
                             env.num_ant, own=own, neighbor=neighbor * factor, rms=rms,
                             own_exp=own_exp, neighbor_exp=neighbor_exp, label=label)
        for rows in (plan.mantissa, plan.neighbor_mantissa):
            rows[:] = [(np.clip(re, -limit, limit), np.clip(im, -limit, limit))
                       for re, im in rows]
        plans.append(plan)
    await run_and_check(dut, env, tap, rng, 8, plans, groups)
    for plan in plans:
        dut._log.info("%s: group_exp %d, rank %d, dl_exp %d, ul_exp %s", plan.label,
                      plan.weights.group_exp, plan.weights.rank, plan.weights.dl_exp,
                      plan.weights.ul_exp)
    exponents = [plan.weights.group_exp for plan in plans]
    assert max(exponents) == 31 and min(exponents) == -46, f"group exponents {exponents}"


@cocotb.test()
async def line_of_sight(dut):
    """Own rows at full scale in line of sight, with neighbor rows equal to
    them but for one antenna, close to them in angle, or parallel to one.
    No lane of the projection may saturate, and every null must be 30 dB
    deep. The accuracy is asserted where the model keeps every neighbor
    direction, because the float64 reference keeps them all."""
    rng = np.random.default_rng(68)
    groups = 5
    env = await nb.start_env(dut, seed=68, num_groups=groups)
    tap = nb.WriteTap(dut)
    layers = min(4, env.num_layer)
    cases = ((1, 1, "spike"), (layers, 4, "spike"), (layers, 8, "spike"), (layers, 8, "near"),
             (layers, 4, "collinear"))
    plans = []
    for group, (own_layers, nulls, kind) in enumerate(cases):
        own, neighbor = nb.line_of_sight(rng, env.num_ant, own_layers, nulls, kind)
        plan = nb.plan_group(rng, group, own_masks(rng, env, own_layers),
                             nb.random_mask(rng, nulls, 8), env.num_ant, own=own,
                             neighbor=neighbor, rms=32767.0,
                             label=f"K={own_layers} L={nulls} {kind}")
        plan.compute(env.control)
        plans.append(plan)
    full_rank = {plan.group for plan in plans if plan.weights.rank == len(plan.neighbors)}
    await run_and_check(dut, env, tap, rng, 10, plans, groups, accuracy_groups=full_rank)
    for plan in plans:
        nulled = plan.weights.result.detail["nulling"]
        dut._log.info("%s: rank %d, largest projected lane %d, guard %d, row shift %d",
                      plan.label, plan.weights.rank, nulled.lane_peak, nulled.guard,
                      nulled.row_shift)
        assert nulled.lane_peak < nb.LANE_LIMIT, \
            f"{plan.label}: a projected lane reaches {nulled.lane_peak}"
    assert plans[-1].weights.collapsed & 1, \
        f"model kept own row 0 parallel to a neighbor (collapsed {plans[-1].weights.collapsed:#x})"


@cocotb.test()
async def pass_sweep(dut):
    """Every null count, 0 to 8, at every pass count of the apply array, and
    every layer count once, over two slots checked against the model."""
    rng = np.random.default_rng(69)
    env = await nb.start_env(dut, seed=69, num_groups=1)
    columns = env.cfg["NUM_COLUMN"]
    passes = -(-env.num_layer // columns)
    counts = []
    for pass_count in range(1, passes + 1):
        choices = list(range((pass_count - 1) * columns + 1,
                             min(pass_count * columns, env.num_layer) + 1))
        counts += [(choices[nulls % len(choices)], nulls) for nulls in range(9)]
    if len(counts) % 2:
        counts.append((env.num_layer, 8))
    groups = len(counts) // 2
    await env.write("GROUP_ACTIVE", groups)
    tap = nb.WriteTap(dut)

    for slot, chunk in ((12, counts[:groups]), (13, counts[groups:])):
        plans = [nb.plan_group(rng, group, own_masks(rng, env, layers),
                               nb.random_mask(rng, nulls, 8), env.num_ant,
                               label=f"K={layers} L={nulls}")
                 for group, (layers, nulls) in enumerate(chunk)]
        for name in ("CNT_RANK_DROP", "CNT_LAYER_COLLAPSE", "CNT_PIVOT_FLOOR"):
            await env.write(name, 0)
        await run_and_check(dut, env, tap, rng, slot, plans, groups)
        for plan, (layers, nulls) in zip(plans, chunk):
            assert plan.weights.rank == nulls, \
                f"{plan.label}: model kept {plan.weights.rank} neighbor rows"


def threshold_margin(plan):
    """Smallest first-pass d_j of the later rows, in units of the power that the
    rank threshold just keeps."""
    nulled = plan.weights.result.detail["nulling"]
    return min(d * 2 ** 16 / (nb.Control.rank_threshold * power) for d, power
               in zip(nulled.first_diagonal[1:], nulled.original_power[1:]))


def check_basis_lanes(log, plans):
    """No lane of the basis or of the projection saturates in the model, whose
    writes the design must match bit for bit, and every direction is kept."""
    errors = []
    for plan in plans:
        nulled = plan.weights.result.detail["nulling"]
        log.info("%s: rank %d, smallest first-pass diagonal %.2f times the rank threshold, "
                 "largest basis lane %d, largest projected lane %d, stacked condition "
                 "number %.1f", plan.label, plan.weights.rank, threshold_margin(plan),
                 nulled.basis_peak, nulled.lane_peak, nb.stacked_condition(plan))
        if nulled.saturated or max(nulled.basis_peak, nulled.lane_peak) >= nb.LANE_LIMIT:
            errors.append(f"{plan.label}: {nulled.saturated} saturated basis or projection "
                          f"operations, largest lanes {nulled.basis_peak} and "
                          f"{nulled.lane_peak}")
        if plan.weights.rank != len(plan.neighbors):
            errors.append(f"{plan.label}: model kept {plan.weights.rank} of "
                          f"{len(plan.neighbors)} neighbor rows")
    nb.report(log, errors)


async def check_solve_saturation(env, plans):
    want = sum(plan.weights.solve_sat for plan in plans)
    seen = await env.read("CNT_SOLVE_SAT")
    assert seen == want, f"CNT_SOLVE_SAT reads {seen}, model {want}"


def edge_plans(rng, env, builders):
    """One group of every layer and eight nulls for each neighbor builder."""
    plans = []
    for group, (label, build) in enumerate(builders):
        plan = nb.plan_group(rng, group, (1 << env.num_layer) - 1, 0xFF, env.num_ant,
                             label=f"K={env.num_layer} L=8 {label}")
        plan.neighbor_mantissa[:] = build(rng, env.num_ant, 8)
        plans.append(plan)
    return plans


def in_class(plans):
    return {plan.group for plan in plans if nb.stacked_condition(plan) < nb.CLASS_COND}


@cocotb.test()
async def basis_edges(dut):
    """Neighbor rows at the limits of the basis argument: spike neighbors
    removed from full-scale rows, which drive a first-pass lane to the
    largest that one projection allows, and full-scale rows whose new
    direction lies just above the rank threshold, in pairs and in a chain.
    Every direction must be kept, no lane may saturate and every null must
    be 30 dB deep. The accuracy is asserted where the stacked rows lie in
    the class of the Numerics Specification, section 12."""
    rng = np.random.default_rng(70)
    env = await nb.start_env(dut, seed=70, num_groups=3)
    tap = nb.WriteTap(dut)
    plans = edge_plans(rng, env, (
        ("spike pairs", nb.spike_pairs),
        ("threshold pairs", nb.threshold_rows),
        ("threshold chain", lambda rng, num_ant, nulls: nb.threshold_rows(rng, num_ant, nulls,
                                                                        chain=True))))
    for plan in plans:
        plan.compute(env.control)
    check_basis_lanes(dut._log, plans)
    for plan in plans[1:]:
        assert 1.0 < threshold_margin(plan) < 1.3, \
            f"{plan.label}: rows not just above the rank threshold"
    await run_and_check(dut, env, tap, rng, 14, plans, 3, accuracy_groups=in_class(plans))
    await check_solve_saturation(env, plans)


@cocotb.test()
async def weak_neighbor_rows(dut):
    """One full-scale neighbor row equal on every lane and seven rows of 0
    and 1 at the same row_exp, 87 to 90 dB below it. Each row is normalized
    with its own shift, so the weak rows reach the basis at full scale and
    the first pass removes the flat row from them. The basis bound, the
    nulls and, where the stacked rows lie in the class, the accuracy are
    asserted."""
    rng = np.random.default_rng(71)
    env = await nb.start_env(dut, seed=71, num_groups=2)
    tap = nb.WriteTap(dut)
    plans = edge_plans(rng, env, (("weak rows", nb.weak_rows), ("weak rows", nb.weak_rows)))
    for plan in plans:
        plan.compute(env.control)
    check_basis_lanes(dut._log, plans)
    await run_and_check(dut, env, tap, rng, 15, plans, 2, accuracy_groups=in_class(plans))
    await check_solve_saturation(env, plans)


@cocotb.test()
async def ports_only_slot(dut):
    """One slot of three groups with 0, 3 and 8 nulls, then one downlink and
    one uplink symbol, every output beat against the model. The test reads
    the ports alone, so it also runs on the gate netlist."""
    rng = np.random.default_rng(72)
    groups = 3
    env = await nb.start_env(dut, seed=72, num_groups=groups, sink_ready=0.9, source_gap=0.05)
    plans = []
    for group, nulls in enumerate((0, 3, 8)):
        layers = int(rng.integers(1, env.num_layer + 1))
        plans.append(nb.plan_group(rng, group, own_masks(rng, env, layers),
                                   nb.random_mask(rng, nulls, 8), env.num_ant,
                                   label=f"K={layers} L={nulls}"))
    for plan in plans:
        plan.compute(env.control)
    run = nb.SlotRun(env, None, 16, plans, groups)
    await run.load()
    errors = await run.stream(rng)

    drops = sum(len(p.neighbors) - p.weights.rank for p in plans if p.computed)
    collapsed = sum(bin(p.weights.collapsed).count("1") for p in plans if p.computed)
    pivots = sum(p.weights.pivot_hits for p in plans if p.computed)
    for name, want in (("ERR_STATUS", 0), ("CNT_DESC_REJECT", 0), ("CNT_RANK_DROP", drops),
                       ("CNT_LAYER_COLLAPSE", collapsed), ("CNT_PIVOT_FLOOR", pivots)):
        seen = await env.read(name)
        if seen != want:
            errors.append(f"{name} reads {seen:#x}, model {want:#x}")
    dut._log.info("%d groups, %d subcarriers per symbol on %d antenna ports checked",
                  groups, groups * nb.GROUP_SC, env.ports)
    nb.report(dut._log, errors)


# Calibrated slot of the rate test: its groups and the steady window
CAL_RATE_GROUPS = 34
CAL_RATE_WINDOW = (10, 30)


@cocotb.test(skip=preset() != "full")
async def engine_rate(dut):
    """68 groups of 16 layers and 8 nulls: cycles per group in steady state and
    slot completion after the last estimate. A second slot commits a random
    calibration table with the enable set and repeats the channels of the
    first 34 groups, which must take the same cycles as without it."""
    rng = np.random.default_rng(67)
    groups = 68
    env = await nb.start_env(dut, seed=67, num_groups=groups)
    tap = nb.WriteTap(dut)
    plans = [nb.plan_group(rng, group, 0xFFFF, 0xFF, env.num_ant, layer_map=list(range(16)),
                           label="K=16 L=8") for group in range(groups)]
    run, _ = await run_and_check(dut, env, tap, rng, 9, plans, groups, limit=900000,
                                 stream=False)
    steady = run.steady_rate(10, 60)
    completion = run.ready_cycle - run.last_estimate
    dut._log.info("engine rate %.0f cycles per group in steady state (groups 10 to 60, "
                  "target %d), slot ready %d cycles after the last estimate (target %d)",
                  steady, nb.GROUP_TARGET, completion, nb.SLOT_TARGET)
    assert steady <= nb.GROUP_TARGET, f"{steady:.0f} cycles per group"
    assert completion <= nb.SLOT_TARGET, f"slot ready {completion} cycles after the last estimate"

    # Calibrated slot on the same channels
    regs = ab.CalRegisters(env.num_ant)
    binding = await ab.commit(env, regs, ab.Commits(env.num_ant),
                              ab.random_table(rng, env.num_ant), True)
    calibrated = ab.with_binding(plans[:CAL_RATE_GROUPS], binding)
    for counter in ab.COUNTERS:
        await env.write(counter, 0)
    cal_run, _ = await run_and_check(dut, env, tap, rng, 10, calibrated, CAL_RATE_GROUPS,
                                     limit=900000, stream=False)
    seen = await env.read("CNT_SOLVE_SAT")
    assert seen == ab.model_count("CNT_SOLVE_SAT", calibrated) == 0, \
        f"CNT_SOLVE_SAT reads {seen} with calibration"
    cal_steady = cal_run.steady_rate(*CAL_RATE_WINDOW)
    plain_steady = run.steady_rate(*CAL_RATE_WINDOW)
    dut._log.info("engine rate with calibration %.1f cycles per group, without %.1f (groups "
                  "%d to %d)", cal_steady, plain_steady, *CAL_RATE_WINDOW)
    assert cal_steady <= nb.GROUP_TARGET, f"{cal_steady:.0f} cycles per group with calibration"
    assert cal_steady == plain_steady, \
        f"{cal_steady:.1f} cycles per group with calibration, {plain_steady:.1f} without"


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["null_depth", "empty_null_set", "collinear_neighbor", "rank_deficient_full_load",
         "dependent_neighbors", "extreme_exponents", "line_of_sight", "pass_sweep",
         "basis_edges", "weak_neighbor_rows", "ports_only_slot", "engine_rate"]

KNOWN_ISSUES = {}


def run_case(preset_name, case):
    from common import runner
    os.environ["VNULL_PRESET"] = preset_name
    runner.run("ivm_top", "test_top_null", ["ivm_top.f"], preset=preset_name,
               build_name=f"vtop_{preset_name}", testcase=case, seed=SIM_SEED)


def cases(preset_name):
    selected = [c for c in CASES if c != "engine_rate"]
    return [pytest.param(c, marks=pytest.mark.xfail(strict=True,
                                                    reason=KNOWN_ISSUES[(preset_name, c)]))
            if (preset_name, c) in KNOWN_ISSUES else c for c in selected]


@pytest.mark.parametrize("case", cases("full"))
def test_top_null_full(case):
    run_case("full", case)
