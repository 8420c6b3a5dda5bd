# ============================================================================
# reference.py
# Float64 weights, outputs and error figures
# ============================================================================

import numpy as np
from scipy.linalg import cho_factor, cho_solve, null_space, qr


# ----------------------------------------------------------------------------
# Channels
# ----------------------------------------------------------------------------

def rayleigh(rng, rows, num_ant):
    shape = (rows, num_ant)
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)


def condition_number(channel):
    singular = np.linalg.svd(channel, compute_uv=False)
    return singular[0] / singular[-1]


def conditioned_channel(rng, num_layer, num_ant, cond=None, one_weak=False):
    """Rayleigh rows with their singular values respaced to the given condition number.

    The singular values are spaced geometrically, or all but the smallest are
    made equal with one_weak. The singular vectors and the total power of the
    draw are kept. Without a condition number the draw is returned as it is.
    """
    channel = rayleigh(rng, num_layer, num_ant)
    if cond is None or num_layer == 1:
        return channel
    left, singular, right = np.linalg.svd(channel, full_matrices=False)
    if one_weak:
        shaped = np.ones(num_layer)
        shaped[-1] = 1.0 / cond
    else:
        shaped = np.geomspace(1.0, 1.0 / cond, num_layer)
    shaped *= np.sqrt(np.sum(singular ** 2) / np.sum(shaped ** 2))
    return (left * shaped) @ right


def rayleigh_channel(rng, num_layer, num_ant, max_cond=30.0):
    while True:
        channel = rayleigh(rng, num_layer, num_ant)
        if num_layer == 1 or condition_number(channel) < max_cond:
            return channel


def random_unitary(rng, size):
    """Haar-distributed unitary matrix."""
    q, r = np.linalg.qr(rayleigh(rng, size, size))
    phases = np.diag(r) / np.abs(np.diag(r))
    return q * phases[np.newaxis, :]


def shaped_channel(rng, rows, num_ant, cond):
    """Rows with singular values spread evenly in dB from 1 down to 1 / cond,
    on random singular vectors, scaled to the mean row power of a Rayleigh draw."""
    left = random_unitary(rng, rows)
    right = random_unitary(rng, num_ant)[:rows]
    singular = np.geomspace(1.0, 1.0 / cond, rows) if rows > 1 else np.ones(1)
    channel = left @ (singular[:, np.newaxis] * right)
    return channel * np.sqrt(num_ant * rows / np.sum(np.abs(channel) ** 2))


def stacked_channel(rng, own_rows, neighbor_rows, num_ant, max_cond=30.0, cond=None):
    """Own and neighbor rows whose stacked matrix has a condition number below
    ``max_cond`` (Rayleigh draws) or equal to ``cond`` (shaped)."""
    rows = own_rows + neighbor_rows
    if cond is not None:
        stacked = shaped_channel(rng, rows, num_ant, cond)
    else:
        stacked = rayleigh_channel(rng, rows, num_ant, max_cond)
    order = rng.permutation(rows)
    stacked = stacked[order]
    return stacked[:own_rows], stacked[own_rows:]


def collinear_row(rng, row, scale=None):
    """A row parallel to ``row``, with a random complex factor."""
    if scale is None:
        scale = np.exp(2j * np.pi * rng.random()) * (0.5 + rng.random())
    return scale * np.asarray(row)


# ----------------------------------------------------------------------------
# Nulling
# ----------------------------------------------------------------------------

def nulling_basis(neighbor, rank_tol=1e-9):
    """Orthonormal rows q_j spanning the neighbor rows, from a pivoted QR.

    Rows whose QR diagonal falls under ``rank_tol`` times the largest are left
    out, so the result has as many rows as the numerical rank.
    """
    neighbor = np.atleast_2d(np.asarray(neighbor, dtype=complex))
    if neighbor.shape[0] == 0:
        return np.zeros((0, neighbor.shape[1]), dtype=complex)
    q, r, _ = qr(neighbor.T, mode="economic", pivoting=True)
    diagonal = np.abs(np.diag(r))
    rank = int(np.sum(diagonal > rank_tol * diagonal.max())) if diagonal.max() > 0 else 0
    return q[:, :rank].T


def project(own, basis):
    """H_p = H - (H Q) Q^H, with the basis rows q_j as the columns q_j^H of Q."""
    own = np.asarray(own, dtype=complex)
    if len(basis) == 0:
        return own.copy()
    return own - (own @ basis.conj().T) @ basis


def project_null_space(own, neighbor):
    """The same projection through the null space of the neighbor rows, as a
    cross-check of the basis: a row h becomes h Z Z^H with H_n Z = 0."""
    own = np.asarray(own, dtype=complex)
    neighbor = np.atleast_2d(np.asarray(neighbor, dtype=complex))
    if neighbor.shape[0] == 0:
        return own.copy()
    complement = null_space(neighbor)
    return own @ complement @ complement.conj().T


def orthonormality_error(basis):
    """Largest entry magnitude of Q^H Q - I, with the basis as rows."""
    basis = np.asarray(basis, dtype=complex)
    if len(basis) == 0:
        return 0.0
    return float(np.max(np.abs(basis @ basis.conj().T - np.eye(len(basis)))))


def nulled_rzf_weights(own, neighbor, alpha):
    """RZF weights of the projected own rows, antennas by layers."""
    return rzf_weights(project(own, nulling_basis(neighbor)), alpha)


def nulled_mmse_weights(own, neighbor, sigma2):
    """MMSE weights of the projected own rows, layers by antennas."""
    return mmse_weights(project(own, nulling_basis(neighbor)), sigma2)


# ----------------------------------------------------------------------------
# Weights
# ----------------------------------------------------------------------------

def gram(channel):
    return channel @ channel.conj().T


def regularized_inverse_times(channel, term):
    """(H H^H + term I)^-1 H through a Cholesky factor."""
    num_layer = channel.shape[0]
    factor = cho_factor(gram(channel) + term * np.eye(num_layer), lower=True)
    return cho_solve(factor, channel)


def rzf_weights(channel, alpha):
    """W = H^H (H H^H + alpha I)^-1, antennas by layers."""
    return regularized_inverse_times(channel, alpha).conj().T


def mmse_weights(channel, sigma2):
    """V = (H H^H + sigma^2 I)^-1 H, layers by antennas."""
    return regularized_inverse_times(channel, sigma2)


def normalize_layers(weights, active=None):
    """Unit power per layer column, zero columns left at zero."""
    weights = np.array(weights, dtype=complex)
    power = np.sum(np.abs(weights) ** 2, axis=0)
    scale = np.zeros_like(power)
    keep = power > 0
    if active is not None:
        keep &= np.asarray(active, dtype=bool)
    scale[keep] = 1.0 / np.sqrt(power[keep])
    return weights * scale[np.newaxis, :]


def antenna_power(weights):
    return np.sum(np.abs(weights) ** 2, axis=1)


def scale_to_power_limit(weights, limit):
    """One common factor so that the largest antenna power equals the limit."""
    peak = antenna_power(weights).max()
    if peak == 0:
        return weights
    return weights * np.sqrt(limit / peak)


def mmse_gains(channel, sigma2):
    """mu_k = [V H^H]_kk and e_k = sigma^2 [(G + sigma^2 I)^-1]_kk."""
    num_layer = channel.shape[0]
    combiner = mmse_weights(channel, sigma2)
    mu = np.real(np.diag(combiner @ channel.conj().T))
    inverse = np.linalg.inv(gram(channel) + sigma2 * np.eye(num_layer))
    error = sigma2 * np.real(np.diag(inverse))
    return mu, error


# ----------------------------------------------------------------------------
# Reciprocity calibration
# ----------------------------------------------------------------------------

def calibrate(weights, coefficients):
    """Downlink weights (antennas by layers) with the row of antenna a
    multiplied by c_a."""
    return np.asarray(coefficients, dtype=complex)[:, np.newaxis] * np.asarray(weights)


def downlink_channel(channel, coefficients):
    """True downlink rows h[a] / c_a of uplink estimates h."""
    return np.asarray(channel, dtype=complex) / np.asarray(coefficients)[np.newaxis, :]


def calibrated_downlink(channel, alpha, power_limit, neighbor=None, coefficients=None,
                        active=None):
    """Downlink weights in the order of the design: RZF weights of the
    projected rows, antenna a multiplied by c_a, unit power per layer, then one
    common factor when an antenna exceeds the power limit (a float, 1.0 for one
    unit-power layer)."""
    channel = np.asarray(channel, dtype=complex)
    if neighbor is not None and len(neighbor):
        channel = project(channel, nulling_basis(neighbor))
    weights = rzf_weights(channel, alpha)
    if coefficients is not None:
        weights = calibrate(weights, coefficients)
    weights = normalize_layers(weights, active)
    if antenna_power(weights).max() > power_limit:
        weights = scale_to_power_limit(weights, power_limit)
    return weights


# ----------------------------------------------------------------------------
# Streams
# ----------------------------------------------------------------------------

def uplink_receive(channel, layers, noise):
    """s = H^T x + n, antennas by subcarriers."""
    return channel.T @ layers + noise


def complex_noise(rng, shape, variance):
    return np.sqrt(variance / 2.0) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def qpsk(rng, shape, amplitude=1.0):
    bits = rng.integers(0, 2, size=(2,) + tuple(shape))
    return amplitude * ((1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])) / np.sqrt(2.0)


# ----------------------------------------------------------------------------
# Figures of merit
# ----------------------------------------------------------------------------

def downlink_leakage(weights, neighbor, active=None):
    """Power that unit-power layers of W (antennas by layers) deliver to the
    protected users, summed over layers, per protected user."""
    weights = normalize_layers(weights, active)
    neighbor = np.atleast_2d(np.asarray(neighbor, dtype=complex))
    return np.sum(np.abs(neighbor @ weights) ** 2, axis=1)


def uplink_leakage(combiner, neighbor, active=None):
    """Power that the protected users leak into the combined layers
    z_k = conj(V_k) s, for unit-norm rows of V, summed over layers, per
    protected user."""
    rows = normalize_layers(np.asarray(combiner, dtype=complex).T, active).T
    neighbor = np.atleast_2d(np.asarray(neighbor, dtype=complex))
    return np.sum(np.abs(rows.conj() @ neighbor.T) ** 2, axis=0)


def null_depth_db(leakage, unprojected_leakage):
    """Total leakage of the projected weights against the unprojected ones."""
    return 10.0 * np.log10(np.sum(leakage) / np.sum(unprojected_leakage))


def evm_db(measured, reference):
    error = np.sum(np.abs(np.asarray(measured) - np.asarray(reference)) ** 2)
    return 10.0 * np.log10(error / np.sum(np.abs(reference) ** 2))


def post_combining_sinr_db(combiner, channel, noise_var, signal_power=1.0):
    """Per-layer SINR of z = conj(V) (H^T x + n) for independent layers."""
    response = combiner.conj() @ channel.T
    signal = signal_power * np.abs(np.diag(response)) ** 2
    interference = signal_power * (np.sum(np.abs(response) ** 2, axis=1) - np.abs(np.diag(response)) ** 2)
    noise = noise_var * np.sum(np.abs(combiner) ** 2, axis=1)
    return 10.0 * np.log10(signal / (interference + noise))


