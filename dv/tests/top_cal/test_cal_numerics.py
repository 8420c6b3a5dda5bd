# ============================================================================
# test_cal_numerics.py
# Calibrated model against its own rules and float64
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

import accuracy_bench as ab  # noqa: E402
from accuracy_bench import nb, num, ref  # noqa: E402
from common.cal_tables import coefficient_word  # noqa: E402

PRESETS = {"full": (64, 16), "layout": (16, 4)}


def class_weights(preset, binding, seed=91):
    num_ant, num_layer = PRESETS[preset]
    plans = ab.with_binding(ab.class_plans(np.random.default_rng(seed), num_ant, num_layer),
                            binding)
    for plan in plans:
        plan.compute(nb.Control())
    return plans


# ----------------------------------------------------------------------------
# Vector product
# ----------------------------------------------------------------------------

def test_cmul_lanes():
    """VOP_CMUL of full-scale lanes against the exact product with the
    conjugate, rounded half up and saturated, on every shift of the
    calibrated prescale."""
    rng = np.random.default_rng(92)
    num_ant = 64
    engine = num.VectorEngine(num_ant)
    top = (1 << 17) - 1
    a = rng.integers(-top - 1, top + 1, (2, num_ant))
    b = rng.integers(-(1 << 16), (1 << 16) + 1, (2, num_ant))
    a[:, :4] = [[-top - 1, top, -top - 1, top], [-top - 1, -top - 1, top, top]]
    b[:, :4] = [[1 << 16, -(1 << 16), 0, 1 << 16], [0, 0, -(1 << 16), 1 << 16]]
    engine.load_row(1, *a)
    engine.load_row(num.ROW_CAL, *b)
    for shift in range(25):
        clipped = engine.cmul(1, num.ROW_CAL, 2, shift)
        want_clipped = False
        for lane in range(num_ant):
            value = complex(int(a[0, lane]), int(a[1, lane])) * \
                complex(int(b[0, lane]), -int(b[1, lane]))
            rounded = [(int(part) + (1 << shift >> 1)) >> shift
                       for part in (value.real, value.imag)]
            want = [min(max(part, -(1 << 17)), top) for part in rounded]
            want_clipped |= want != rounded
            got = [int(engine.re[2, lane]), int(engine.im[2, lane])]
            assert got == want, f"shift {shift} lane {lane}: {got}, expected {want}"
        assert clipped == want_clipped, f"shift {shift}: sat {clipped}"
    assert engine.saturated and not clipped


def test_cal_row_format():
    """Lane a of a calibration row holds 4 I_a and 4 Q_a, and the register
    range admits exactly the coefficients of magnitude 1.0 or less."""
    table = (num.CAL_ONE, 0xC000, num.cal_word(0, -num.CAL_ONE), num.cal_word(0x2D41, 0x2D41),
             num.cal_word(-0x8000, 0))
    re, im = num.cal_row_lanes(table, len(table))
    assert re.tolist() == [1 << 16, -(1 << 16), 0, 4 * 0x2D41, -(1 << 17)]
    assert im.tolist() == [0, 0, -(1 << 16), 4 * 0x2D41, 0]
    assert [num.cal_in_range(word) for word in table] == [True, True, True, True, False]
    assert not num.cal_in_range(num.cal_word(0x2D41, 0x2D42))
    assert num.cal_in_range(num.cal_word(0x4000, 0)) and num.cal_in_range(num.cal_word(0, -0x4000))
    assert not num.cal_in_range(num.cal_word(0x4000, 1))
    assert coefficient_word(np.exp(0.25j * np.pi)) == num.cal_word(0x2D41, 0x2D41)


def test_cal_row_scale():
    """A table within magnitude 0.5, 0.25 or 0.125 is held 2, 4 or 8 times
    higher, so that its largest part reaches 2^16, and an entry just above
    a bound keeps the table one step lower."""
    cases = [
        ((num.cal_word(0x2000, 0), num.cal_word(0, -0x2000), num.cal_word(0x16A0, 0x16A0)), 1),
        ((num.cal_word(0x2000, 1), num.cal_word(0, 0x0800)), 0),
        ((num.cal_word(-0x1000, 0), num.cal_word(0x0B50, 0x0B50)), 2),
        ((num.cal_word(1, 0x1000), num.cal_word(0, 0)), 1),
        ((num.cal_word(0, 0x0800), num.cal_word(-0x0800, 0), 0), 3),
        ((num.cal_word(-0x0800, -1), 0), 2),
        ((0, 0), 3),
        ((num.CAL_ONE, num.cal_word(0, 0x0800)), 0),
    ]
    for table, shift in cases:
        assert num.cal_table_shift(table) == shift, [hex(word) for word in table]
        re, im = num.cal_row_lanes(table, len(table))
        parts = [num.cal_parts(word) for word in table]
        assert re.tolist() == [part[0] << (2 + shift) for part in parts]
        assert im.tolist() == [part[1] << (2 + shift) for part in parts]
        assert max(np.abs(re).max(), np.abs(im).max()) <= 1 << 16
    for phase in np.random.default_rng(96).uniform(0, 2 * np.pi, 1000):
        word = coefficient_word(np.exp(1j * phase))
        assert num.cal_in_range(word)
        assert abs(num.cal_coefficients([word])[0]) >= 1 - 2 ** -13


# ----------------------------------------------------------------------------
# Disabled and unit tables
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", PRESETS)
def test_unit_table_exact(preset):
    """A table of 1.0 on every antenna, enabled, gives the words of the
    uncalibrated solve bit for bit, and a random table with the enable clear
    does too. The side entry carries the enable and the count."""
    num_ant, _ = PRESETS[preset]
    table = ab.random_table(np.random.default_rng(93), num_ant)
    plain = class_weights(preset, None)
    unit = class_weights(preset, num.Calibration(True, 7, 1, (num.CAL_ONE,) * num_ant))
    clear = class_weights(preset, num.Calibration(False, 200, 0, table))
    for base, one, off in zip(plain, unit, clear):
        for other, enable, count in ((one, 1, 7), (off, 0, 200)):
            assert other.weights.dl_words == base.weights.dl_words, other.label
            assert other.weights.ul_words == base.weights.ul_words, other.label
            side = other.weights.side()
            assert (side.pop("cal_enable"), side.pop("cal_count")) == (enable, count)
            assert {key: value for key, value in base.weights.side().items()
                    if not key.startswith("cal_")} == side


def test_muted_side():
    weights = num.engine_group(1, list(range(16)), 0, 0, {}, 0, 0x100, 0x4000, muted=True,
                               cal=num.Calibration(True, 5, 1, ()))
    assert (weights.side()["cal_enable"], weights.side()["cal_count"]) == (1, 5)


# ----------------------------------------------------------------------------
# Calibrated weights against float64
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", PRESETS)
@pytest.mark.parametrize("table", ["random", "unit", "half"])
def test_calibrated_class(preset, table):
    """The class groups with a table: downlink EVM against the calibrated
    float64 weights, uplink words equal to those without calibration, nulls
    on the true downlink rows and no saturated solve operation."""
    num_ant, _ = PRESETS[preset]
    rng = np.random.default_rng(94)
    words = {"random": ab.random_table(rng, num_ant),
             "unit": ab.circle_table(rng, num_ant, 1.0),
             "half": ab.circle_table(rng, num_ant, 0.5)}[table]
    plain = class_weights(preset, None)
    plans = class_weights(preset, num.Calibration(True, 1, 1, words))
    errors = []
    for plan, base in zip(plans, plain):
        weights = plan.weights
        result = weights.result
        figures = ab.group_figures(plan, result.dl_re, result.dl_im, result.dl_exp,
                                   result.ul_float(), weights.collapsed, 0x4000, rng)
        if figures["evm_db"] > nb.EVM_TARGET_DB or figures["sinr_delta_db"] > nb.SINR_TARGET_DB:
            errors.append(f"{plan.label}: EVM {figures['evm_db']:.1f} dB, uplink SINR off by "
                          f"{figures['sinr_delta_db']:.3f} dB")
        if plan.neighbors and max(figures["dl_depth_db"], figures["ul_depth_db"]) > \
                nb.NULL_DEPTH_DB:
            errors.append(f"{plan.label}: null depth {figures['dl_depth_db']:.1f} dB downlink")
        if weights.ul_words != base.weights.ul_words or weights.gain != base.weights.gain:
            errors.append(f"{plan.label}: uplink set changed by the table")
        if weights.solve_sat:
            errors.append(f"{plan.label}: {weights.solve_sat} saturated solve operations")
    assert not errors, errors


def test_reference_nulls_true_channel():
    """The calibrated float64 weights null the true downlink rows exactly as
    the uncalibrated ones null the estimates, and keep the own users apart."""
    rng = np.random.default_rng(95)
    own, neighbor = ref.stacked_channel(rng, 8, 4, 32)
    coefficients = num.cal_coefficients(ab.random_table(rng, 32))
    weights = ref.calibrated_downlink(own, 1e-9, 1.0, neighbor, coefficients)
    true_own = ref.downlink_channel(own, coefficients)
    true_neighbor = ref.downlink_channel(neighbor, coefficients)
    assert np.max(np.abs(true_neighbor @ weights)) < 1e-9
    response = true_own @ weights
    off_diagonal = response - np.diag(np.diag(response))
    assert np.max(np.abs(off_diagonal)) < 1e-6 * np.min(np.abs(np.diag(response)))
