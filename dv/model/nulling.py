# ============================================================================
# nulling.py
# Bit-exact neighbor basis and projection
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from .numerics import ROW_BASIS, ROW_OWN0, VectorEngine, bitlen, ceil_half, cmul, rnd, rsqrt

RATIO_FRAC_W     = 16
COEF_BITS        = 16
BASIS_SHIFT      = 32
BASIS_BOUND      = 2.0 ** -12

# Projection guard and row shift (Numerics Specification, section 14)
GUARD_POWER_W    = 35
LANE_POWER_W     = 32
ROW_SHIFT_MIN    = -2


@dataclass
class NullResult:
    """Basis and projection of one group, with the quantities behind each decision."""

    neighbors: list
    kept: list
    original_power: list
    first_diagonal: list
    basis_re: np.ndarray
    basis_im: np.ndarray
    own_power: list = field(default_factory=list)
    projected_power: list = field(default_factory=list)
    flagged: list = field(default_factory=list)
    guard: int = 0
    lane_power: int = 0
    row_shift: int = 0
    lane_peak: int = 0
    basis_peak: int = 0
    saturated: int = 0

    @property
    def exp_shift(self):
        """Amount added to the group exponent by the projection."""
        return self.guard - self.row_shift

    @property
    def rank(self):
        return len(self.kept)

    @property
    def dropped(self):
        return len(self.neighbors) - self.rank


# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------

def remove(engine, row_b, row_q, coef, guard=0):
    """Take the component along basis row q out of row b, with c = b q^H exact
    and row b scaled by 2^-guard since c was taken. Returns the largest part
    that the update forms before it saturates."""
    c_re, c_im = coef
    magnitude = max(abs(c_re), abs(c_im))
    shift = max(0, bitlen(magnitude) - COEF_BITS)
    coef_re, coef_im = rnd(c_re, shift), rnd(c_im, shift)
    update_shift = BASIS_SHIFT - shift + guard
    prod_re, prod_im = cmul(coef_re, coef_im, engine.re[row_q], engine.im[row_q])
    peak = int(max(np.max(np.abs(engine.re[row_b] - rnd(prod_re, update_shift))),
                   np.max(np.abs(engine.im[row_b] - rnd(prod_im, update_shift)))))
    engine.update(row_q, row_b, coef_re, coef_im, update_shift)
    return peak


def guard_shift(power):
    """Smallest g with power 2^-2g below 2^GUARD_POWER_W."""
    return max(0, ceil_half(bitlen(power) - GUARD_POWER_W))


def row_shift(lane_power, guard):
    """Largest t up to the guard with lane_power 2^2t below 2^LANE_POWER_W."""
    return min(guard, max(ROW_SHIFT_MIN, (LANE_POWER_W - bitlen(lane_power)) // 2))


def scale_to_unit(engine, row, power):
    y, k = rsqrt(power)
    engine.scale(row, row, y, 0, k)


def orthonormalize(engine, rows, rank_threshold):
    """Modified Gram-Schmidt with one re-orthogonalization pass, in place.
    Returns the kept positions in ascending order, P_j, d_j and the largest
    part that a removal formed before it saturated."""
    original = [engine.dot(row, row)[0] for row in rows]
    first_diagonal = []
    kept = []
    peak = 0

    # First pass with the rank test
    for j, row in enumerate(rows):
        d = engine.dot(row, row)[0]
        first_diagonal.append(d)
        if (d << RATIO_FRAC_W) <= rank_threshold * original[j]:
            continue
        scale_to_unit(engine, row, d)
        for later in rows[j + 1:]:
            peak = max(peak, remove(engine, later, row, engine.dot(later, row)))
        kept.append(j)

    # Second pass over the kept rows
    for position, j in enumerate(kept):
        row = rows[j]
        scale_to_unit(engine, row, engine.dot(row, row)[0])
        for i in kept[position + 1:]:
            peak = max(peak, remove(engine, rows[i], row, engine.dot(rows[i], row)))
    return kept, original, first_diagonal, peak


def project(engine, own_rows, basis_rows, collapse_ratio):
    """H_p = H - (H Q^H) Q with every coefficient from the original rows, under
    a guard shift, then the collapse test and the row shift."""
    power = [engine.dot(row, row)[0] for row in own_rows]
    coefs = [[engine.dot(row, basis) for basis in basis_rows] for row in own_rows]
    guard = guard_shift(max(power)) if basis_rows else 0
    if guard:
        for row in own_rows:
            engine.scale(row, row, 1, 0, guard)
    peak = 0
    for row, row_coefs in zip(own_rows, coefs):
        for basis, coef in zip(basis_rows, row_coefs):
            peak = max(peak, remove(engine, row, basis, coef, guard))
    projected = [engine.dot(row, row)[0] for row in own_rows]
    lane_power = max(engine.power(row, first=True) for row in own_rows)
    shift = row_shift(lane_power, guard)
    flagged = []
    for row, before, after in zip(own_rows, power, projected):
        flag = (after << (RATIO_FRAC_W + 2 * guard)) <= collapse_ratio * before
        if flag:
            engine.scale(row, row, 0, 0, 0)
        elif shift > 0:
            engine.scale(row, row, 1 << shift, 0, 0)
        elif shift < 0:
            engine.scale(row, row, 1, 0, -shift)
        flagged.append(flag)
    return power, projected, flagged, {"guard": guard, "lane_power": lane_power,
                                       "row_shift": shift, "lane_peak": peak}


def null_group(own_re, own_im, neighbor_rows, rank_threshold, collapse_ratio):
    """Projected own rows of one group and the basis that produced them.

    ``neighbor_rows`` maps neighbor index n_j to its normalized (re, im) lanes.
    The own rows are in layer order.
    """
    own_re = np.asarray(own_re, dtype=np.int64)
    own_im = np.asarray(own_im, dtype=np.int64)
    num_layer, num_ant = own_re.shape
    engine = VectorEngine(num_ant)
    neighbors = sorted(neighbor_rows)
    basis_rows = [ROW_BASIS + index for index in neighbors]
    own_rows = [ROW_OWN0 + k for k in range(num_layer)]
    for row, index in zip(basis_rows, neighbors):
        engine.load_row(row, *neighbor_rows[index])
    for k, row in enumerate(own_rows):
        engine.load_row(row, own_re[k], own_im[k])

    kept, original, first_diagonal, basis_peak = orthonormalize(engine, basis_rows,
                                                                int(rank_threshold))
    kept_rows = [basis_rows[j] for j in kept]
    power, projected, flagged, shifts = project(engine, own_rows, kept_rows,
                                                int(collapse_ratio))

    result = NullResult(
        neighbors=neighbors, kept=kept, original_power=original,
        first_diagonal=first_diagonal,
        basis_re=np.array([engine.re[row] for row in kept_rows]).reshape(len(kept), num_ant),
        basis_im=np.array([engine.im[row] for row in kept_rows]).reshape(len(kept), num_ant),
        own_power=power, projected_power=projected, flagged=flagged, basis_peak=basis_peak,
        saturated=engine.saturated, **shifts)
    rows_re = np.array([engine.re[row] for row in own_rows])
    rows_im = np.array([engine.im[row] for row in own_rows])
    return rows_re, rows_im, result


# ----------------------------------------------------------------------------
# Basis accuracy
# ----------------------------------------------------------------------------

def basis_matrix(result):
    """Q as complex rows in units of a unit norm."""
    return (result.basis_re + 1j * result.basis_im) / 2.0 ** (BASIS_SHIFT // 2)
