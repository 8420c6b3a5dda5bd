# ============================================================================
# test_null_model.py
# Nulling model against float64 and its own rules
# ============================================================================

import pathlib
import sys

import numpy as np
import pytest

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import null_bench as nb  # noqa: E402
from model import nulling  # noqa: E402
from model import numerics as num  # noqa: E402
from model import reference as ref  # noqa: E402

PRESETS = {"full": (64, 16), "layout": (16, 4)}


def normalized(plan):
    count = len(plan.neighbor_mantissa)
    rows, group_exp = num.normalize_group(list(plan.neighbor_mantissa) + list(plan.mantissa),
                                          list(plan.neighbor_exp) + list(plan.row_exp), count)
    return dict(zip(plan.neighbors, rows[:count])), rows[count:], group_exp


def null_only(plan, rank_threshold=0x100, collapse_ratio=0x100):
    neighbors, own, _ = normalized(plan)
    own_re = np.array([re for re, _ in own])
    own_im = np.array([im for _, im in own])
    return nulling.null_group(own_re, own_im, neighbors, rank_threshold, collapse_ratio)


def as_complex(rows):
    return np.array([np.asarray(re) + 1j * np.asarray(im) for re, im in rows])


# ----------------------------------------------------------------------------
# Float64 agreement
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", PRESETS)
def test_basis_bound(preset):
    """Q Q^H within 2^-12 of identity on Rayleigh, shaped, weak and nearly
    parallel neighbor rows."""
    num_ant, num_layer = PRESETS[preset]
    rng = np.random.default_rng(71)
    worst = 0.0
    for trial in range(48):
        nulls = 1 + trial % 8
        kind = trial // 8 % 3
        plan = nb.plan_group(rng, 0, 1, (1 << nulls) - 1, num_ant,
                             cond=29.0 if kind == 1 else None,
                             rms=8.0 if kind == 2 and trial % 2 else 4096.0)
        threshold = 0x100
        if nulls > 1 and trial % 3 == 0:
            # Twins closer than 1/16 in amplitude are dropped at the reset threshold
            base = plan.neighbor[0] / 2.0 ** plan.neighbor_exp[0]
            spread = 0.01 + 0.09 * rng.random()
            twin = base + spread * np.linalg.norm(base) / np.sqrt(num_ant) * \
                ref.rayleigh(rng, 1, num_ant)[0]
            plan.neighbor_mantissa[1] = nb.quantize(twin[np.newaxis, :], 1.0)[0]
            threshold = 0

        # A twin of weak rows can round to an exact copy, which must be dropped
        same = threshold == 0 and all(np.array_equal(a, b) for a, b in
                                      zip(plan.neighbor_mantissa[0], plan.neighbor_mantissa[1]))
        _, _, result = null_only(plan, rank_threshold=threshold)
        assert result.rank == nulls - same, f"trial {trial}: rank {result.rank} of {nulls}"
        worst = max(worst, ref.orthonormality_error(nulling.basis_matrix(result)))
    assert worst < nulling.BASIS_BOUND, f"|Q Q^H - I| reaches {worst:.3g}"


@pytest.mark.parametrize("preset", PRESETS)
def test_projection_against_float(preset):
    """Projected rows against H - (H Q) Q^H from a SciPy QR, and the SciPy QR
    against the null-space form."""
    num_ant, num_layer = PRESETS[preset]
    rng = np.random.default_rng(72)
    for trial in range(16):
        nulls = 1 + trial % 8
        layers = 1 + trial % num_layer
        plan = nb.plan_group(rng, 0, (1 << layers) - 1, (1 << nulls) - 1, num_ant,
                             cond=29.0 if trial % 2 else None)
        neighbors, own, _ = normalized(plan)
        projected_re, projected_im, result = null_only(plan)
        own_float = as_complex(own)
        neighbor_float = as_complex([neighbors[n] for n in sorted(neighbors)])
        want = ref.project(own_float, ref.nulling_basis(neighbor_float))
        check = ref.project_null_space(own_float, neighbor_float)
        assert np.max(np.abs(want - check)) < 1e-6 * np.max(np.abs(own_float))
        got = (projected_re + 1j * projected_im) * 2.0 ** result.exp_shift
        error = np.linalg.norm(got - want) / np.linalg.norm(own_float)
        assert error < 2.0 ** -10, f"trial {trial}: projection error {error:.3g}"
        assert not any(result.flagged)


@pytest.mark.parametrize("preset", PRESETS)
def test_null_depth_model(preset):
    """Model weights of 1 to 8 nulls against unprojected float64 weights."""
    num_ant, num_layer = PRESETS[preset]
    rng = np.random.default_rng(73)
    control = nb.Control()
    depths = []
    for trial in range(32):
        nulls = 1 + trial % 8
        layers = int(rng.integers(1, num_layer + 1))
        plan = nb.plan_group(rng, 0, nb.random_mask(rng, layers, num_layer),
                             nb.random_mask(rng, nulls, 8), num_ant,
                             cond=29.0 if trial % 2 else None)
        weights = plan.compute(control)
        depths.append(nb.null_depths(plan, weights.result.dl_float(),
                                     weights.result.ul_float(), weights.collapsed))
    worst = max(max(pair) for pair in depths)
    assert worst <= nb.NULL_DEPTH_DB, f"null depth only {worst:.1f} dB"


# ----------------------------------------------------------------------------
# Rank and collapse rules
# ----------------------------------------------------------------------------

def test_rank_rules():
    rng = np.random.default_rng(74)
    plan = nb.plan_group(rng, 0, 0b11, 0b1111, 64)
    rows = plan.neighbor_mantissa
    zero = np.zeros(64, dtype=np.int64)
    rows[1] = (zero, zero)
    rows[3] = (rows[0][0] + rows[2][0], rows[0][1] + rows[2][1])
    _, _, result = null_only(plan)
    assert result.kept == [0, 2], result.kept

    # A threshold of 0 drops only a first-pass diagonal of exactly zero, which the
    # sum does not reach after two rounded removals
    _, _, result = null_only(plan, rank_threshold=0)
    assert result.kept == [0, 2, 3], result.kept
    assert result.first_diagonal[1] == 0 and result.first_diagonal[3] > 0

    # A row with 1/4 of its power outside the first row: kept at 2^-8, dropped at 2^-1
    plan = nb.plan_group(rng, 0, 0b1, 0b11, 64)
    first = plan.neighbor[0]
    other = plan.neighbor[1] - (plan.neighbor[1] @ first.conj()) / np.vdot(first, first) * first
    mixed = np.sqrt(0.75) * first / np.linalg.norm(first) + \
        np.sqrt(0.25) * other / np.linalg.norm(other)
    plan.neighbor_mantissa[1] = nb.quantize(mixed[np.newaxis, :] * 20000 / np.abs(mixed).max(),
                                            1.0)[0]
    plan.neighbor_exp[1] = plan.neighbor_exp[0]
    _, _, result = null_only(plan, rank_threshold=0x0100)
    assert result.kept == [0, 1]
    _, _, result = null_only(plan, rank_threshold=0x8000)
    assert result.kept == [0]


def test_collapse_rules():
    rng = np.random.default_rng(75)
    own, neighbor = ref.stacked_channel(rng, 3, 2, 64)
    neighbor[1] = ref.collinear_row(rng, own[2])
    plan = nb.plan_group(rng, 0, 0b111, 0b11, 64, own=own, neighbor=neighbor)
    zero = np.zeros(64, dtype=np.int64)
    plan.mantissa[0] = (zero, zero)
    weights = plan.compute(nb.Control())
    result = weights.result.detail["nulling"]
    assert result.flagged == [True, False, True]
    assert weights.collapsed == 0b101
    assert not np.any(weights.result.dl_re[[0, 2]]) and not np.any(weights.result.ul_re[[0, 2]])
    assert weights.gain[0] == weights.error[0] == 0 and weights.gain[2] == weights.error[2] == 0

    # A ratio of 0 flags only rows that project to exactly zero
    plan.mantissa[0] = plan.mantissa[1]
    _, _, result = null_only(plan, collapse_ratio=0)
    assert result.flagged[0] is False and result.flagged[1] is False


def test_empty_null_set_is_plain_solve():
    rng = np.random.default_rng(76)
    plan = nb.plan_group(rng, 0, 0b1011, 0, 64)
    weights = plan.compute(nb.Control())
    rows = dict(zip(plan.users, num.normalize_group(plan.mantissa, plan.row_exp)[0]))
    plain = num.engine_group(plan.own_mask, plan.layer_map, plan.dl_reg, plan.ul_noise, rows,
                             weights.group_exp, 0x100, 0x4000)
    assert weights.dl_words == plain.dl_words and weights.ul_words == plain.ul_words
    assert weights.side() == plain.side() and weights.rank == 0
    assert weights.result.detail["nulling"] is None
