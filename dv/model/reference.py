# ============================================================================
# reference.py
# Float64 weights, outputs and error figures
# ============================================================================

import numpy as np
from scipy.linalg import cho_factor, cho_solve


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


