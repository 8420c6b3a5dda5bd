# ============================================================================
# test_apply_model.py
# Apply model arithmetic against the rules and float64
# ============================================================================

import math
import pathlib
import random
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
if str(HERE.parents[1]) not in sys.path:
    sys.path.insert(0, str(HERE.parents[1]))

from model import numerics  # noqa: E402
from model.apply import (DL, UL, SINR_NONE, SINR_TABLE, Answer, BankImage, GroupEntry,  # noqa: E402
                         InBeat, StreamModel, combine, precode, scale, sinr_code)


def test_rounding_and_saturation():
    # shift of one: ties round up, also below zero
    values, saturated = scale([3, -3, 5, -5, 4], 10)
    assert list(values) == [2, -1, 3, -2, 2]
    assert not saturated.any()

    # no shift, then left shifts that stay in range or clamp
    values, saturated = scale([32767, 32768, -32768, -32769], 11)
    assert list(values) == [32767, 32767, -32768, -32768]
    assert list(saturated) == [False, True, False, True]
    values, saturated = scale([16383, -16384, 16384, 1, 0], 12)
    assert list(values) == [32766, -32768, 32767, 2, 0]
    assert list(saturated) == [False, False, True, False, False]

    # extreme exponents
    values, saturated = scale([1, -1, 0], 127)
    assert list(values) == [32767, -32768, 0] and list(saturated) == [True, True, False]
    values, saturated = scale([2 ** 35, -2 ** 35], -128)
    assert list(values) == [0, 0] and not saturated.any()


def test_weighted_sums_against_float():
    rng = np.random.default_rng(5)
    for _ in range(50):
        layers = int(rng.integers(1, 17))
        exponent = int(rng.integers(-4, 3))
        w_re, w_im = (rng.integers(-2048, 2048, size=(layers, 64)) for _ in range(2))
        x_re, x_im = (rng.integers(-32768, 32768, size=layers) for _ in range(2))
        s_re, s_im = (rng.integers(-32768, 32768, size=64) for _ in range(2))
        gain = 2.0 ** (exponent - 11)

        y_re, y_im, _ = precode(w_re, w_im, exponent, x_re, x_im)
        exact = ((w_re + 1j * w_im).T @ (x_re + 1j * x_im)) * gain
        clipped = np.clip(exact.real, -32768, 32767) + 1j * np.clip(exact.imag, -32768, 32767)
        assert np.abs(y_re + 1j * y_im - clipped).max() <= 0.71

        z_re, z_im, _ = combine(w_re, w_im, exponent, s_re, s_im)
        exact = (np.conj(w_re + 1j * w_im) @ (s_re + 1j * s_im)) * gain
        clipped = np.clip(exact.real, -32768, 32767) + 1j * np.clip(exact.imag, -32768, 32767)
        assert np.abs(z_re + 1j * z_im - clipped).max() <= 0.71


def test_sinr_table_and_codes():
    assert SINR_TABLE[0] == 6 and SINR_TABLE[31] == 253
    # no gain is no estimate, and gain without error (zero noise term) is the top code
    assert sinr_code(0, 5) == SINR_NONE and sinr_code(0, 0) == SINR_NONE
    assert sinr_code(5, 0) == 127
    assert sinr_code(0xFFFFFFFF, 1) == 127
    assert sinr_code(1, 0xFFFFFFFF) == 0x81
    assert sinr_code(12345, 12345) == 0

    # the log-domain estimate stays within one code of 20 log10(G / E)
    rng = random.Random(9)
    for _ in range(2000):
        gain = rng.getrandbits(rng.choice([8, 20, 32])) or 1
        error = rng.getrandbits(rng.choice([8, 20, 32])) or 1
        code = sinr_code(gain, error)
        value = code - 256 if code >= 128 else code
        reference = max(-127.0, min(127.0, 20 * math.log10(gain / error)))
        assert abs(value - reference) <= 1.0, (gain, error, value, reference)


def test_symbol_framing():
    """A symbol with an early tlast is completed with zeros and tlast."""
    banks = [BankImage(), BankImage()]
    weights = {direction: (np.ones((1, 16), dtype=np.int64), np.zeros((1, 16), dtype=np.int64))
               for direction in (DL, UL)}
    banks[0].groups[0] = GroupEntry(own_mask=1, layer_map=list(range(16)), dl_exp=11,
                                    ul_exp=11, weights=weights)
    stream = StreamModel(UL, 16, banks)
    ones = np.ones(16, dtype=np.int64)
    for position in range(3):
        user = 7 | (0x100 if position == 0 else 0)
        stream.feed(InBeat(ones, ones, [user, user], [int(position == 2)] * 2,
                           answer=Answer(True, 0) if position == 0 else None), 1)
    assert len(stream.outputs) == 48
    assert [beat.last for beat in stream.outputs].count(True) == 1 and stream.outputs[-1].last
    assert stream.outputs[0].re[0] == 16 and stream.outputs[0].im[0] == 16
    assert stream.outputs[3].user == 7 and not stream.outputs[3].re.any()
    assert [(e.code, e.slot, e.group) for e in stream.errors] == [(6, 7, 0)]


def test_lane_sums_of_two_descriptors():
    """Sums follow the stream lane of each layer: one user on one lane across two
    descriptors pools, and two users on one lane mark it mixed."""
    first = (0b0111, [5, 2, 9, 0] + list(range(4, 16)), [100, 200, 300], [10, 20, 30])
    second = (0b1010, [0, 2, 4, 9] + list(range(4, 16)), [1000, 2000], [1, 2])
    gain, error, mixed = numerics.lane_sums([first, first, second])
    assert gain[5] == 200 and error[5] == 20
    assert gain[2] == 400 + 1000 and error[2] == 40 + 1
    assert gain[9] == 600 + 2000 and error[9] == 60 + 2
    assert [lane for lane in range(16) if mixed[lane]] == [9]
    codes = numerics.lane_codes(gain, error, mixed, [5, 2, 9, 3])
    assert codes[9] == SINR_NONE and codes[3] == SINR_NONE
    assert codes[5] == sinr_code(200, 20) and codes[2] == sinr_code(1400, 41)
    assert numerics.lane_codes([7] * 16, [0] * 16, [False] * 16, [1])[1] == 127
