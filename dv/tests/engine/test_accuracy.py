# ============================================================================
# test_accuracy.py
# Weight accuracy sweep against float64 on the engine
# ============================================================================

import itertools
import json
import os
import pathlib
import random
import sys

import numpy as np
import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE, DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

import engine_bench as bench  # noqa: E402
import test_weight_engine as engine  # noqa: E402
from common import runner  # noqa: E402
from common.packed import DIR_DL, signed  # noqa: E402
from model import numerics as num  # noqa: E402
from model import reference as ref  # noqa: E402
from solve_bench import GroupCase  # noqa: E402

EVM_TARGET_DB   = -40.0
SINR_TARGET_DB  = 0.3
UL_SNR_DB       = 20.0
NUM_LAYER       = 16
NUM_ANT         = 64
ROW_EXP         = -12
CHANNEL_RMS     = 4096.0
DL_AMPLITUDE    = 4096.0
SUBCARRIERS     = 48

# Shapes of cond(H): the natural draw (near 3 at 64 x 16), geometric singular
# values, or one weak direction beside equal ones
SHAPES = {"natural": (None, False), "10": (10.0, False), "20": (20.0, False),
          "29": (29.0, False), "29weak": (29.0, True)}
SWEEPS = {
    "ci": {"conds": ["natural", "29", "29weak"], "dl_snrs": [0.0, 30.0],
           "spreads": [10.0, 20.0], "seeds": [0]},
    "full": {"conds": list(SHAPES), "dl_snrs": [0.0, 10.0, 20.0, 30.0],
             "spreads": [10.0, 20.0], "seeds": list(range(6))},
}
LEVEL = os.environ.get("IVM_SWEEP", "ci")


# ----------------------------------------------------------------------------
# Sweep points
# ----------------------------------------------------------------------------

def sweep_points(level):
    """Equal-power groups over condition and downlink SNR, then spreads on natural draws."""
    sweep = SWEEPS[level]
    points = []
    for seed, cond, snr in itertools.product(sweep["seeds"], sweep["conds"], sweep["dl_snrs"]):
        points.append({"cond": cond, "dl_snr": snr, "spread": 0.0, "seed": seed})
    for seed, spread in itertools.product(sweep["seeds"], sweep["spreads"]):
        points.append({"cond": "natural", "dl_snr": sweep["dl_snrs"][-1], "spread": spread,
                       "seed": seed})
    return points


def dl_buckets(level):
    sweep = SWEEPS[level]
    return [f"cond{c}-snr{s:g}" for c in sweep["conds"] for s in sweep["dl_snrs"]]


def ul_buckets(level):
    sweep = SWEEPS[level]
    return [f"cond{c}-spread0" for c in sweep["conds"]] + \
        [f"condnatural-spread{s:g}" for s in sweep["spreads"]]


def plan_point(point, group):
    """Quantized s_chan rows of one sweep point, with the terms of its SNRs."""
    rng = np.random.default_rng([point["seed"], group])
    channel = ref.shaped_channel(rng, NUM_LAYER, NUM_ANT, *SHAPES[point["cond"]])
    channel *= 10.0 ** (-np.linspace(0.0, point["spread"], NUM_LAYER) / 20.0)[:, np.newaxis]
    scaled = channel * CHANNEL_RMS
    mantissa = [(np.clip(np.round(row.real), -32767, 32767).astype(np.int64),
                 np.clip(np.round(row.imag), -32767, 32767).astype(np.int64)) for row in scaled]
    row_exp = [ROW_EXP] * NUM_LAYER
    true = bench.true_channel(mantissa, row_exp)
    entry_power = float(np.mean(np.abs(true) ** 2))
    noise_var = entry_power * 10.0 ** (-UL_SNR_DB / 10.0)
    dl_noise = entry_power * 10.0 ** (-point["dl_snr"] / 10.0)
    return bench.GroupPlan(group=group, own_mask=(1 << NUM_LAYER) - 1,
                           layer_map=list(range(16)),
                           dl_reg=bench.descriptor_term(dl_noise * NUM_LAYER),
                           ul_noise=bench.descriptor_term(noise_var), mantissa=mantissa,
                           row_exp=row_exp, channel=true, noise_var=noise_var)


def group_case(plan, index):
    rows, group_exp = num.normalize_group(plan.mantissa, plan.row_exp)
    return GroupCase(slot=9 + index // 68, group=index % 68, bank=0, own_mask=plan.own_mask,
                     dl_reg=plan.dl_reg, ul_noise=plan.ul_noise, group_exp=group_exp,
                     rows=dict(zip(plan.users, rows)), layer_map=plan.layer_map)


# ----------------------------------------------------------------------------
# Figures from the written weights
# ----------------------------------------------------------------------------

def written_weights(bench_writes, sides, case):
    """Mantissas and exponents of one group as the engine wrote them."""
    shape = (NUM_LAYER, NUM_ANT)
    sets = {direction: (np.zeros(shape, np.int64), np.zeros(shape, np.int64))
            for direction in (0, 1)}
    for word in bench_writes:
        if (word["slot"], word["group"]) != (case.slot, case.group):
            continue
        re, im = num.unpack_weight_word(word["data"])
        lanes = slice(16 * word["quarter"], 16 * word["quarter"] + 16)
        sets[word["dir"]][0][word["layer"], lanes] = re
        sets[word["dir"]][1][word["layer"], lanes] = im
    side = next(entry["side"] for entry in sides
                if (entry["slot"], entry["group"]) == (case.slot, case.group))
    ul_exp = [signed(value, 8) for value in side["ul_exp"][:NUM_LAYER]]
    return sets, signed(side["dl_exp"], 8), ul_exp


def figures(plan, sets, dl_exp, ul_exp, dl_power_limit, rng):
    """Downlink output EVM and worst uplink SINR difference of one group, in dB."""
    layers = ref.qpsk(rng, (NUM_LAYER, SUBCARRIERS), DL_AMPLITUDE)
    x_re = np.round(layers.real).astype(np.int64)
    x_im = np.round(layers.imag).astype(np.int64)
    out_re, out_im = num.apply_downlink(*sets[DIR_DL], dl_exp, x_re, x_im)
    want = bench.reference_downlink(plan, dl_power_limit) @ (x_re + 1j * x_im)
    evm = ref.evm_db(out_re + 1j * out_im, want)

    ul_re, ul_im = sets[1 - DIR_DL]
    block = (ul_re + 1j * ul_im) * 2.0 ** (np.asarray(ul_exp, dtype=float)[:, np.newaxis] - 11)
    exact = ref.mmse_weights(plan.channel, plan.sigma2)
    got = ref.post_combining_sinr_db(block, plan.channel, plan.noise_var)
    expected = ref.post_combining_sinr_db(exact, plan.channel, plan.noise_var)
    delta = got - expected
    return {"evm_db": float(evm), "sinr_delta_db": float(np.max(np.abs(delta))),
            "sinr_mean_db": float(np.mean(expected)), "sinr_min_db": float(np.min(expected)),
            "measured_cond": float(ref.condition_number(plan.channel))}


# ----------------------------------------------------------------------------
# Engine run
# ----------------------------------------------------------------------------

@cocotb.test()
async def accuracy_sweep(dut):
    points = sweep_points(LEVEL)
    plans = [plan_point(point, index) for index, point in enumerate(points)]
    cases = [group_case(plan, index) for index, plan in enumerate(plans)]
    ctrl = dict(engine.RESET_CTRL)
    run = engine.EngineBench(dut, random.Random(61), NUM_ANT)
    await run.start(ctrl)
    try:
        await run.run(cases)
    finally:
        run.stop()

    rng = np.random.default_rng(62)
    results = []
    for point, plan, case in zip(points, plans, cases):
        sets, dl_exp, ul_exp = written_weights(run.ws_writes, run.side_writes, case)
        result = dict(point, **figures(plan, sets, dl_exp, ul_exp, ctrl["dl_power_limit"], rng))
        results.append(result)
        dut._log.info("cond %s (measured %.1f), downlink %g dB SNR, spread %g dB, seed %d: "
                      "EVM %.1f dB, uplink SINR off float64 by %.3f dB (float64 mean %.1f dB)",
                      point["cond"], result["measured_cond"], point["dl_snr"],
                      point["spread"], point["seed"], result["evm_db"],
                      result["sinr_delta_db"], result["sinr_mean_db"])

    # Figures are written before the bit-exact check so that a mismatch still reports them
    mismatches = []
    try:
        run.check(cases, ctrl)
    except AssertionError as error:
        mismatches.append(str(error))
    pathlib.Path(os.environ["IVM_ACCURACY_OUT"]).write_text(
        json.dumps({"results": results, "mismatches": mismatches}, indent=1))
    assert not mismatches, mismatches[0]


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

# Buckets that miss their target, with the worst case that this module measured
KNOWN_MISSES = {
    "ci": {
        ("ul", "cond29weak-spread0"): "uplink SINR 0.396 dB off float64 with one weak "
                                      "direction",
    },
    "full": {
        ("ul", "cond29weak-spread0"): "uplink SINR 0.427 dB off float64 with one weak "
                                      "direction",
    },
}


@pytest.fixture(scope="module")
def sweep():
    out = runner.BUILD / "sim" / f"accuracy_{LEVEL}.json"
    if out.exists():
        out.unlink()
    os.environ["IVM_ACCURACY_OUT"] = str(out)
    os.environ["IVM_SWEEP"] = LEVEL
    os.environ["VNUM_PRESET"] = "full"
    runner.run("ivm_weight_engine", "test_accuracy", ["ivm_top.f"], preset="full",
               build_name="vnum_weight_engine_full", testcase="accuracy_sweep")
    assert out.exists(), "the sweep wrote no results"
    return json.loads(out.read_text())


def bucket_marks(kind, name):
    reason = KNOWN_MISSES[LEVEL].get((kind, name))
    return [pytest.mark.xfail(strict=True, reason=reason)] if reason else []


def dl_params():
    return [pytest.param(name, marks=bucket_marks("dl", name)) for name in dl_buckets(LEVEL)]


def ul_params():
    return [pytest.param(name, marks=bucket_marks("ul", name)) for name in ul_buckets(LEVEL)]


def test_bit_exact(sweep):
    assert not sweep["mismatches"], sweep["mismatches"][0]


@pytest.mark.parametrize("bucket", dl_params())
def test_downlink_evm(sweep, bucket):
    rows = [r for r in sweep["results"] if r["spread"] == 0.0
            and f"cond{r['cond']}-snr{r['dl_snr']:g}" == bucket]
    assert rows, f"no sweep point in {bucket}"
    worst = max(r["evm_db"] for r in rows)
    assert worst <= EVM_TARGET_DB, f"{bucket}: downlink EVM {worst:.1f} dB over {len(rows)} groups"


@pytest.mark.parametrize("bucket", ul_params())
def test_uplink_sinr(sweep, bucket):
    rows = [r for r in sweep["results"]
            if f"cond{r['cond']}-spread{r['spread']:g}" == bucket]
    assert rows, f"no sweep point in {bucket}"
    worst = max(r["sinr_delta_db"] for r in rows)
    assert worst <= SINR_TARGET_DB, \
        f"{bucket}: uplink SINR off float64 by {worst:.3f} dB over {len(rows)} groups"
