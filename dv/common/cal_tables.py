# ============================================================================
# cal_tables.py
# Calibration tables as software writes them
# ============================================================================

import numpy as np

from model import numerics as num

RANDOM_MAGNITUDE = (0.5, 1.0)
AXIS_POINTS      = (1.0, 1.0j, -1.0, -1.0j)


def coefficient_word(value, limit=num.CAL_MAG_LIMIT):
    """CAL_COEF word nearest a complex value in units of 1.0, with the larger
    part stepped towards zero until I^2 + Q^2 is within ``limit``."""
    coef_re = int(round(value.real * num.CAL_ONE))
    coef_im = int(round(value.imag * num.CAL_ONE))
    while coef_re * coef_re + coef_im * coef_im > limit:
        if abs(coef_re) >= abs(coef_im):
            coef_re -= int(np.sign(coef_re))
        else:
            coef_im -= int(np.sign(coef_im))
    return num.cal_word(coef_re, coef_im)


def random_table(rng, num_ant, low=RANDOM_MAGNITUDE[0], high=RANDOM_MAGNITUDE[1]):
    """Any phase, magnitude uniform from low to high."""
    values = rng.uniform(low, high, num_ant) * np.exp(2j * np.pi * rng.random(num_ant))
    return tuple(coefficient_word(value) for value in values)


def circle_table(rng, num_ant, magnitude):
    """One magnitude on random phases. The first four antennas sit on the
    axes, where the integers give the magnitude exactly, and the others are
    the nearest integers within it."""
    values = magnitude * np.exp(2j * np.pi * rng.random(num_ant))
    values[:len(AXIS_POINTS)] = magnitude * np.array(AXIS_POINTS)
    limit = int(round(magnitude * magnitude * num.CAL_MAG_LIMIT))
    return tuple(coefficient_word(value, limit) for value in values)


def table_magnitudes(table):
    magnitude = np.abs(num.cal_coefficients(table))
    return float(magnitude.min()), float(magnitude.max())
