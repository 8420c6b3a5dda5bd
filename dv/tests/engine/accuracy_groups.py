# ============================================================================
# accuracy_groups.py
# Accuracy sweep channels and float64 figures
# ============================================================================

import hashlib
import itertools
import pathlib
import sys

import numpy as np

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE, DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import engine_bench as bench  # noqa: E402
from common.cal_tables import circle_table, random_table  # noqa: E402
from common.packed import DIR_DL  # noqa: E402
from model import numerics as num  # noqa: E402
from model import reference as ref  # noqa: E402
from solve_bench import GroupCase  # noqa: E402

EVM_TARGET_DB   = -40.0
SINR_TARGET_DB  = 0.3
NULL_DEPTH_DB   = 30.0
UL_SNR_DB       = 20.0
NUM_LAYER       = 16
NUM_ANT         = 64
ROW_EXP         = -12
CHANNEL_RMS     = 4096.0
DL_AMPLITUDE    = 4096.0
SUBCARRIERS     = 48

# Shapes of cond(H): the natural draw (near 3 at 64 x 16), geometric singular
# values, or one weak direction beside equal ones. With nulls the shape is
# that of the own and neighbor rows stacked.
SHAPES = {"natural": (None, False), "10": (10.0, False), "20": (20.0, False),
          "29": (29.0, False), "29weak": (29.0, True)}

# The tail sweep repeats the grid of the full sweep on 69 seeds (3,036 groups),
# without the reported points, for the transaction model alone
SWEEPS = {
    "ci": {"conds": ["natural", "29", "29weak"], "dl_snrs": [0.0, 20.0, 30.0],
           "spreads": [10.0, 20.0], "nulls": [0], "seeds": [0, 1], "reported": []},
    "full": {"conds": list(SHAPES), "dl_snrs": [0.0, 10.0, 20.0, 30.0],
             "spreads": [10.0, 20.0], "nulls": [0, 8], "seeds": list(range(6)),
             "reported": [("20", 20.0), ("29", 20.0)]},
    "tail": {"conds": list(SHAPES), "dl_snrs": [0.0, 10.0, 20.0, 30.0],
             "spreads": [10.0, 20.0], "nulls": [0, 8], "seeds": list(range(69)),
             "reported": []},
}


# ----------------------------------------------------------------------------
# Sweep points
# ----------------------------------------------------------------------------

def sweep_points(level):
    """Equal-power groups over condition and downlink SNR, then spreads on natural draws.

    The reported points put a layer power spread on a shaped channel. They lie
    outside the class that the targets cover, so their figures are reported
    and not asserted.
    """
    sweep = SWEEPS[level]
    points = []
    for nulls in sweep["nulls"]:
        for seed, cond, snr in itertools.product(sweep["seeds"], sweep["conds"],
                                                 sweep["dl_snrs"]):
            points.append({"cond": cond, "dl_snr": snr, "spread": 0.0, "nulls": nulls,
                           "seed": seed, "reported": False})
        for seed, spread in itertools.product(sweep["seeds"], sweep["spreads"]):
            points.append({"cond": "natural", "dl_snr": sweep["dl_snrs"][-1],
                           "spread": spread, "nulls": nulls, "seed": seed, "reported": False})
        for seed, (cond, spread) in itertools.product(sweep["seeds"], sweep["reported"]):
            points.append({"cond": cond, "dl_snr": sweep["dl_snrs"][-1], "spread": spread,
                           "nulls": nulls, "seed": seed, "reported": True})
    return points


def dl_name(point):
    return f"cond{point['cond']}-snr{point['dl_snr']:g}-null{point['nulls']}"


def ul_name(point):
    return f"cond{point['cond']}-spread{point['spread']:g}-null{point['nulls']}"


def null_name(point):
    return f"cond{point['cond']}-null{point['nulls']}"


def buckets(level, name, spread_zero=False, nulled=False):
    names = []
    for point in sweep_points(level):
        if spread_zero and point["spread"] != 0.0 or nulled and not point["nulls"]:
            continue
        if point["reported"]:
            continue
        if name(point) not in names:
            names.append(name(point))
    return names


def point_key(point):
    return [point["seed"], list(SHAPES).index(point["cond"]), int(point["dl_snr"]),
            int(point["spread"]), point["nulls"]]


def quantize(channel):
    scaled = channel * CHANNEL_RMS
    return [(np.clip(np.round(row.real), -32767, 32767).astype(np.int64),
             np.clip(np.round(row.imag), -32767, 32767).astype(np.int64)) for row in scaled]


def plan_point(point, group):
    """Quantized s_chan rows of one sweep point, with the terms of its SNRs.

    The draw depends on the point alone, so a point of the short set sees the
    same channel in the whole sweep.
    """
    rng = np.random.default_rng(point_key(point))
    nulls = point["nulls"]
    cond, one_weak = SHAPES[point["cond"]]
    channel = ref.conditioned_channel(rng, NUM_LAYER + nulls, NUM_ANT, cond, one_weak)
    if nulls:
        channel = channel[rng.permutation(NUM_LAYER + nulls)]
    neighbor, channel = channel[NUM_LAYER:], channel[:NUM_LAYER]
    channel *= 10.0 ** (-np.linspace(0.0, point["spread"], NUM_LAYER) / 20.0)[:, np.newaxis]
    mantissa = quantize(channel)
    row_exp = [ROW_EXP] * NUM_LAYER
    true = bench.true_channel(mantissa, row_exp)
    entry_power = float(np.mean(np.abs(true) ** 2))
    noise_var = entry_power * 10.0 ** (-UL_SNR_DB / 10.0)
    dl_noise = entry_power * 10.0 ** (-point["dl_snr"] / 10.0)
    plan = bench.GroupPlan(group=group, own_mask=(1 << NUM_LAYER) - 1,
                           layer_map=list(range(16)),
                           dl_reg=bench.descriptor_term(dl_noise * NUM_LAYER),
                           ul_noise=bench.descriptor_term(noise_var), mantissa=mantissa,
                           row_exp=row_exp, channel=true, noise_var=noise_var)
    plan.neighbor_mantissa = quantize(neighbor)
    plan.neighbor = bench.true_channel(plan.neighbor_mantissa, [ROW_EXP] * nulls) if nulls \
        else np.zeros((0, NUM_ANT), dtype=complex)
    return plan


def group_case(plan, index):
    """The rows as the ingest hands them over, neighbor and own rows as two blocks."""
    nulls = len(plan.neighbor_mantissa)
    rows, group_exp = num.normalize_group(plan.neighbor_mantissa + plan.mantissa,
                                          [ROW_EXP] * nulls + plan.row_exp, neighbors=nulls)
    return GroupCase(slot=9 + index // 68, group=index % 68, bank=0, own_mask=plan.own_mask,
                     dl_reg=plan.dl_reg, ul_noise=plan.ul_noise, group_exp=group_exp,
                     rows=dict(zip(plan.users, rows[nulls:])), layer_map=plan.layer_map,
                     neighbors=dict(enumerate(rows[:nulls])))


# ----------------------------------------------------------------------------
# Float64 figures
# ----------------------------------------------------------------------------

def reference_weights(plan, active, dl_power_limit, coefficients=None):
    """Float64 downlink and uplink weights of the projected rows of the kept
    layers, the downlink weights calibrated with ``coefficients``."""
    own = plan.channel[active]
    if len(plan.neighbor):
        own = ref.project(own, ref.nulling_basis(plan.neighbor))
    downlink = ref.calibrated_downlink(own, plan.alpha, dl_power_limit / 2.0 ** 14,
                                       coefficients=coefficients)
    return downlink, ref.mmse_weights(own, plan.sigma2)


def figures(plan, sets, dl_exp, ul_exp, collapsed, dl_power_limit, rng, coefficients=None):
    """Downlink output EVM, worst uplink SINR difference and null depths of one
    group. With calibration coefficients the downlink nulls are taken on the
    true downlink rows h_n[a] / c_a."""
    active = np.array([not (collapsed >> k & 1) for k in range(NUM_LAYER)])
    downlink, uplink = reference_weights(plan, active, dl_power_limit, coefficients)

    layers = ref.qpsk(rng, (NUM_LAYER, SUBCARRIERS), DL_AMPLITUDE)
    x_re = np.round(layers.real).astype(np.int64)[active]
    x_im = np.round(layers.imag).astype(np.int64)[active]
    dl_re, dl_im = (part[active] for part in sets[DIR_DL])
    out_re, out_im = num.apply_downlink(dl_re, dl_im, dl_exp, x_re, x_im)
    evm = ref.evm_db(out_re + 1j * out_im, downlink @ (x_re + 1j * x_im))

    ul_re, ul_im = sets[1 - DIR_DL]
    scale = 2.0 ** (np.asarray(ul_exp, dtype=float)[:, np.newaxis] - 11)
    block = ((ul_re + 1j * ul_im) * scale)[active]
    own = plan.channel[active]
    got = ref.post_combining_sinr_db(block, own, plan.noise_var)
    expected = ref.post_combining_sinr_db(uplink, own, plan.noise_var)
    result = {"evm_db": float(evm), "sinr_delta_db": float(np.max(np.abs(got - expected))),
              "sinr_mean_db": float(np.mean(expected)), "sinr_min_db": float(np.min(expected)),
              "measured_cond": float(ref.condition_number(np.vstack([plan.channel,
                                                                      plan.neighbor]))),
              "collapsed": int(collapsed)}
    if len(plan.neighbor):
        dl_block = ((dl_re + 1j * dl_im) * 2.0 ** (dl_exp - 11)).T
        dl_plain = ref.rzf_weights(own, plan.alpha)
        dl_neighbor = plan.neighbor
        if coefficients is not None:
            dl_plain = ref.calibrate(dl_plain, coefficients)
            dl_neighbor = ref.downlink_channel(plan.neighbor, coefficients)
        result["dl_depth_db"] = float(ref.null_depth_db(
            ref.downlink_leakage(dl_block, dl_neighbor),
            ref.downlink_leakage(dl_plain, dl_neighbor)))
        result["ul_depth_db"] = float(ref.null_depth_db(
            ref.uplink_leakage(block, plan.neighbor),
            ref.uplink_leakage(ref.mmse_weights(own, plan.sigma2), plan.neighbor)))
    return result


# ----------------------------------------------------------------------------
# Model run
# ----------------------------------------------------------------------------

# Calibration tables of the model sweep, drawn per point from its own seed
CAL_TABLES = {
    "random": lambda rng: random_table(rng, NUM_ANT),
    "unit":   lambda rng: circle_table(rng, NUM_ANT, 1.0),
    "half":   lambda rng: circle_table(rng, NUM_ANT, 0.5),
}


def point_calibration(point):
    """Enabled binding of the table named by the point, or None."""
    name = point.get("cal")
    if name is None:
        return None
    table = CAL_TABLES[name](np.random.default_rng(point_key(point) + [2]))
    return num.Calibration(True, 1, 0, table)


def model_point(indexed_point, control=None):
    """Figures of one sweep point from the transaction model alone, with the
    saturated operations of the solve and of the basis and projection. A
    point with a calibration table also gives a digest of its uplink words,
    which must equal that of the same point without the table."""
    index, point = indexed_point
    control = control or {"pivot_floor": 0x100, "dl_power_limit": 0x4000,
                          "rank_threshold": 0x100, "collapse_ratio": 0x100}
    plan = plan_point(point, index)
    case = group_case(plan, index)
    cal = point_calibration(point)
    weights = num.engine_group(case.own_mask, case.layer_map, case.dl_reg, case.ul_noise,
                               case.rows, case.group_exp, control["pivot_floor"],
                               control["dl_power_limit"], neighbor_rows=case.neighbors or None,
                               rank_threshold=control["rank_threshold"],
                               collapse_ratio=control["collapse_ratio"], cal=cal)
    result = weights.result
    sets = {DIR_DL: (result.dl_re, result.dl_im), 1 - DIR_DL: (result.ul_re, result.ul_im)}
    symbols = np.random.default_rng(point_key(point) + [1])
    coefficients = num.cal_coefficients(cal.table) if cal else None
    measured = figures(plan, sets, result.dl_exp, result.ul_exp, weights.collapsed,
                       control["dl_power_limit"], symbols, coefficients)
    digest = hashlib.sha1(repr((weights.ul_words, weights.ul_exp, weights.gain,
                                weights.error)).encode()).hexdigest()
    return dict(point, index=index, solve_sat=weights.solve_sat,
                basis_sat=weights.basis_sat, ul_digest=digest, **measured)
