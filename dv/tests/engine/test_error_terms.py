# ============================================================================
# test_error_terms.py
# Uplink error terms of the solve model against float64
# ============================================================================

import json
import pathlib
import sys

import numpy as np

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE, DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import accuracy_groups as acc  # noqa: E402
from common import runner  # noqa: E402
from model import numerics as num  # noqa: E402
from model import reference as ref  # noqa: E402

PIVOT_FLOOR = 0x100

# Stages in solve order. Each figure keeps every stage up to its own in fixed
# point and the rest in float64, so the step from one figure to the next is
# the error that the stage adds.
STAGES = ["block normalization", "factor", "substitution", "quantization"]


# ----------------------------------------------------------------------------
# Stages
# ----------------------------------------------------------------------------

def factor_matrix(factor):
    """Ln with the diagonal that the reciprocal square roots stand for."""
    size = len(factor.y)
    lower = np.zeros((size, size), dtype=complex)
    for j in range(size):
        lower[j, j] = 2.0 ** (16 + factor.k[j]) / factor.y[j]
        for i in range(j + 1, size):
            lower[i, j] = complex(*factor.lower[i][j])
    return lower


def stage_weights(case):
    """Uplink weights of one group after each stage, layers by antennas."""
    users = num.active_users(case.own_mask)
    h_re = np.array([case.rows[user][0] for user in users], dtype=np.int64)
    h_im = np.array([case.rows[user][1] for user in users], dtype=np.int64)
    h = h_re + 1j * h_im
    num_layer = len(users)
    engine = num.VectorEngine(h.shape[1])
    own_rows = [num.ROW_OWN0 + k for k in range(num_layer)]
    ul_rows = [num.ROW_UL + k for k in range(num_layer)]
    for k in range(num_layer):
        engine.load_row(own_rows[k], h_re[k], h_im[k])
    gram = num.gram_matrix(num.gram_upper(engine, own_rows), num_layer)
    sigma2 = num.scale_term(int(case.ul_noise), case.group_exp)
    factor = num.cholesky(gram, sigma2, PIVOT_FLOOR)
    unit = 2.0 ** -case.group_exp

    # Block normalization: An as the factorization reads it
    normalized = np.zeros((num_layer, num_layer), dtype=complex)
    for k in range(num_layer):
        for j in range(k, num_layer):
            re, im = gram[k][j]
            if j == k:
                re += sigma2
            value = num.shift_left(re, -factor.sh) + 1j * num.shift_left(im, -factor.sh)
            normalized[k, j], normalized[j, k] = value, np.conj(value)
    weights = {"block normalization": np.linalg.solve(normalized, h) * 2.0 ** -factor.sh}

    # Factor: L entries, pivots, floor and reciprocal square roots
    lower = factor_matrix(factor)
    weights["factor"] = np.linalg.solve(lower @ lower.conj().T, h) * 2.0 ** -factor.sh

    # Substitution in the lanes, before the 12-bit quantization
    exponents = num.row_peak_exponents(engine, own_rows)
    shifts = num.solve_set(engine, own_rows, ul_rows, factor, exponents)
    rows = np.array([engine.re[row] + 1j * engine.im[row] for row in ul_rows])
    weights["substitution"] = rows * 2.0 ** (-shifts["fb"] - factor.sh)

    # Quantization with one exponent per layer
    result = num.solve_group(h_re, h_im, case.dl_reg, case.ul_noise, case.group_exp,
                             PIVOT_FLOOR, 0x4000)
    weights["quantization"] = result.ul_float() * 2.0 ** case.group_exp
    return {stage: value * unit for stage, value in weights.items()}, factor.hits


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

def weak_points():
    return [(index, point) for index, point in enumerate(acc.sweep_points("full"))
            if point["cond"] == "29weak" and not point["nulls"]]


def test_error_terms():
    """Worst uplink SINR difference after each stage on the groups with one weak
    direction. The last stage is the whole model, which must meet the target."""
    worst = dict.fromkeys(STAGES, 0.0)
    hits = 0
    for index, point in weak_points():
        plan = acc.plan_point(point, index)
        case = acc.group_case(plan, index)
        weights, group_hits = stage_weights(case)
        hits += group_hits
        want = ref.post_combining_sinr_db(ref.mmse_weights(plan.channel, plan.sigma2),
                                          plan.channel, plan.noise_var)
        for stage in STAGES:
            got = ref.post_combining_sinr_db(weights[stage], plan.channel, plan.noise_var)
            worst[stage] = max(worst[stage], float(np.max(np.abs(got - want))))
    out = runner.BUILD / "sim" / "error_terms.json"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(json.dumps({"worst_sinr_db": worst, "pivot_floor_hits": hits}, indent=1))
    assert len(weak_points()) == 24, f"{len(weak_points())} groups with one weak direction"
    assert worst["quantization"] <= acc.SINR_TARGET_DB, worst

