# ============================================================================
# accuracy_bench.py
# Calibration tables, commits and figures of the top-level tests
# ============================================================================

import dataclasses
import json
import os
import pathlib
import sys

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

TESTS = pathlib.Path(__file__).resolve().parents[1]
for path in (TESTS / "engine", TESTS / "chol", TESTS / "top_null"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import null_bench as nb  # noqa: E402
from common.cal_tables import circle_table, random_table, table_magnitudes  # noqa: E402, F401
from common.regs_header import read_header  # noqa: E402
from model import numerics as num  # noqa: E402
from model import reference as ref  # noqa: E402

SYMBOL_AMPLITUDE = 4096.0
SYMBOL_SC        = 48
ROW_RMS          = 4096.0
ROW_EXP          = -12
UL_SNR_DB        = 20.0

# Engine counters of a slot and the model figure of each, cleared before it
COUNTERS = ("CNT_SOLVE_SAT", "CNT_PIVOT_FLOOR", "CNT_RANK_DROP", "CNT_LAYER_COLLAPSE",
            "CNT_BASIS_SAT")

# Channel class of the accuracy targets: condition numbers up to 29, one weak
# direction, downlink SNR 0 to 30 dB, 0 and 8 nulls
CLASS_GROUPS = (
    # nulls, shape, one weak direction, downlink SNR
    (0, None, False, 0.0),
    (0, 29.0, False, 30.0),
    (0, 29.0, True, 20.0),
    (8, None, False, 10.0),
    (8, 20.0, False, 30.0),
    (8, 29.0, True, 0.0),
)


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------

class CalRegisters:
    """Offsets and fields of the calibration registers, from the C header."""

    FIELDS = ("IVM_REG_CAL_CTRL", "IVM_REG_CAL_STATUS",
              "IVM_CAL_CTRL_ENABLE_MASK", "IVM_CAL_CTRL_COMMIT_MASK",
              "IVM_CAL_STATUS_PENDING_MASK", "IVM_CAL_STATUS_COUNT_MASK",
              "IVM_CAL_STATUS_DL_COUNT_MASK", "IVM_CAL_STATUS_UL_COUNT_MASK")

    def __init__(self, num_ant):
        self.num_ant = num_ant
        coefs = [f"IVM_REG_CAL_COEF({antenna})" for antenna in range(num_ant)]
        self.hdr = read_header(list(self.FIELDS) + coefs)
        self.ctrl = self.hdr["IVM_REG_CAL_CTRL"]
        self.status = self.hdr["IVM_REG_CAL_STATUS"]

    def coef(self, antenna):
        return self.hdr[f"IVM_REG_CAL_COEF({antenna})"]

    def ctrl_word(self, enable, commit=True):
        return (self.hdr.place(int(enable), "IVM_CAL_CTRL_ENABLE")
                | self.hdr.place(int(commit), "IVM_CAL_CTRL_COMMIT"))

    def status_fields(self, value):
        return {name: self.hdr.field(value, f"IVM_CAL_STATUS_{name}")
                for name in ("PENDING", "COUNT", "DL_COUNT", "UL_COUNT")}


class Commits:
    """Table, commit count and calibration row as software and the model see
    them from core reset. Each commit is taken by the next bank."""

    def __init__(self, num_ant):
        self.table = (num.CAL_ONE,) * num_ant
        self.count = 0
        self.row = 0

    def take(self, enable):
        self.count = (self.count + 1) % (1 << num.CAL_COUNT_W)
        self.row ^= 1
        return num.Calibration(bool(enable), self.count, self.row, self.table)


async def commit(env, regs, commits, table, enable):
    """Write the table through the CAL_COEF window, read it back and commit
    it with the enable. Returns the binding that the next bank takes."""
    status = regs.status_fields(await env.read(regs.status))
    assert not status["PENDING"], f"CAL_STATUS {status} before the table is written"
    for antenna, word in enumerate(table):
        await env.write(regs.coef(antenna), word)
    for antenna, word in enumerate(table):
        seen = await env.read(regs.coef(antenna))
        assert seen == word, f"CAL_COEF({antenna}) reads {seen:#010x}, written {word:#010x}"
    await env.write(regs.ctrl, regs.ctrl_word(enable))
    status = regs.status_fields(await env.read(regs.status))
    assert status["PENDING"], f"CAL_STATUS {status} after the commit"
    commits.table = tuple(table)
    return commits.take(enable)


def model_count(name, plans):
    computed = [plan.weights for plan in plans if plan.computed]
    if name == "CNT_SOLVE_SAT":
        return sum(weights.solve_sat for weights in computed)
    if name == "CNT_PIVOT_FLOOR":
        return sum(weights.pivot_hits for weights in computed)
    if name == "CNT_RANK_DROP":
        return sum(len(plan.neighbors) - plan.weights.rank for plan in plans if plan.computed)
    if name == "CNT_LAYER_COLLAPSE":
        return sum(bin(weights.collapsed).count("1") for weights in computed)
    return sum(weights.basis_sat for weights in computed)


def with_binding(plans, binding):
    return [dataclasses.replace(plan, cal=binding, weights=None) for plan in plans]


# ----------------------------------------------------------------------------
# Groups
# ----------------------------------------------------------------------------

def class_plans(rng, num_ant, num_layer, groups=CLASS_GROUPS):
    """One group of every layer per entry of ``groups``, its own and neighbor
    rows drawn as one stacked matrix of the given shape."""
    plans = []
    for group, (nulls, cond, one_weak, dl_snr) in enumerate(groups):
        if cond is None:
            own, neighbor = ref.stacked_channel(rng, num_layer, nulls, num_ant)
        else:
            stacked = ref.conditioned_channel(rng, num_layer + nulls, num_ant, cond, one_weak)
            stacked = stacked[rng.permutation(num_layer + nulls)]
            own, neighbor = stacked[:num_layer], stacked[num_layer:]
        shape = "Rayleigh" if cond is None else f"cond {cond:g}{' weak' if one_weak else ''}"
        plan = nb.plan_group(rng, group, (1 << num_layer) - 1, (1 << nulls) - 1, num_ant,
                             own=own, neighbor=neighbor, rms=ROW_RMS, own_exp=ROW_EXP,
                             neighbor_exp=ROW_EXP, snr_db=UL_SNR_DB,
                             label=f"K={num_layer} L={nulls} {shape} dl {dl_snr:g} dB")
        dl_noise = ROW_RMS ** 2 * 4.0 ** ROW_EXP * 10 ** (-dl_snr / 10)
        plan.dl_reg = nb.engine_bench.descriptor_term(dl_noise * num_layer)
        plans.append(plan)
    return plans


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def downlink_evm(rng, dl_re, dl_im, dl_exp, want):
    """EVM of the apply array outputs of the mantissas (layers by antennas)
    against float64 weights ``want`` (antennas by layers) on QPSK layers."""
    layers = ref.qpsk(rng, (dl_re.shape[0], SYMBOL_SC), SYMBOL_AMPLITUDE)
    x_re = np.round(layers.real).astype(np.int64)
    x_im = np.round(layers.imag).astype(np.int64)
    out_re, out_im = num.apply_downlink(dl_re, dl_im, dl_exp, x_re, x_im)
    return ref.evm_db(out_re + 1j * out_im, want @ (x_re + 1j * x_im))


def group_figures(plan, dl_re, dl_im, dl_exp, ul_weights, collapsed, dl_power_limit, rng,
                  true_coefficients=None):
    """Downlink EVM and weight error against the calibrated float64 weights,
    uplink SINR off float64 and the null depths, from the written weights
    (mantissas layers by antennas). Nulls are measured on the true downlink
    rows of ``true_coefficients``, by default those of the plan."""
    active = np.array([not (collapsed >> k & 1) for k in range(len(plan.users))])
    own = plan.channel[active]
    neighbor = plan.neighbor if plan.neighbors else None
    want = ref.calibrated_downlink(own, plan.alpha, dl_power_limit / 2.0 ** 14, neighbor,
                                   plan.coefficients)
    dl_re, dl_im = np.asarray(dl_re)[active], np.asarray(dl_im)[active]
    got = ((dl_re + 1j * dl_im) * 2.0 ** (dl_exp - 11)).T
    figures = {"group": plan.group, "label": plan.label, "nulls": len(plan.neighbors),
               "collapsed": int(collapsed),
               "evm_db": float(downlink_evm(rng, dl_re, dl_im, dl_exp, want)),
               "weight_error_db": float(ref.evm_db(got, want))}
    ul_want = ref.nulled_mmse_weights(own, plan.neighbor, plan.sigma2) if neighbor is not None \
        else ref.mmse_weights(own, plan.sigma2)
    sinr_got = ref.post_combining_sinr_db(np.asarray(ul_weights)[active], own, plan.noise_var)
    sinr_want = ref.post_combining_sinr_db(ul_want, own, plan.noise_var)
    figures["sinr_delta_db"] = float(np.max(np.abs(sinr_got - sinr_want)))
    if neighbor is not None:
        full = np.zeros((len(plan.users), plan.channel.shape[1]), dtype=complex)
        full[active] = got.T
        dl_depth, ul_depth = nb.null_depths(plan, full.T, ul_weights, collapsed,
                                            true_coefficients)
        figures["dl_depth_db"] = float(dl_depth)
        figures["ul_depth_db"] = float(ul_depth)
        figures["dl_user_depth_db"] = user_depths(plan, full.T, collapsed, true_coefficients)
    return figures


def user_depths(plan, dl_weights, collapsed, true_coefficients=None):
    """Downlink leakage of each protected user on its true downlink row,
    against the mean leakage of the unprojected weights formed the same way.
    A ratio to each user's own unprojected leakage would swing with the users
    that those weights happen to miss."""
    coefficients = plan.coefficients if true_coefficients is None else true_coefficients
    active = [not (collapsed >> k & 1) for k in range(len(plan.users))]
    plain = ref.rzf_weights(plan.channel[active], plan.alpha)
    neighbor = plan.neighbor
    if coefficients is not None:
        neighbor = ref.downlink_channel(neighbor, coefficients)
        if plan.coefficients is not None:
            plain = ref.calibrate(plain, coefficients)
    leakage = ref.downlink_leakage(dl_weights, neighbor, active)
    plain_leakage = np.mean(ref.downlink_leakage(plain, neighbor))
    return [float(value) for value in 10.0 * np.log10(leakage / plain_leakage)]


def mantissas(words, plan, num_ant, direction):
    """Layers by antennas mantissas of one group and direction from the
    captured weight words."""
    layers = len(plan.users)
    mant_re = np.zeros((layers, num_ant), dtype=np.int64)
    mant_im = np.zeros((layers, num_ant), dtype=np.int64)
    for word in words:
        if word["group"] != plan.group or word["dir"] != direction:
            continue
        re, im = num.unpack_weight_word(word["data"])
        lanes = slice(16 * word["quarter"], 16 * word["quarter"] + 16)
        mant_re[word["layer"], lanes] = re
        mant_im[word["layer"], lanes] = im
    return mant_re, mant_im


# ----------------------------------------------------------------------------
# Engine rate
# ----------------------------------------------------------------------------

class GroupStarts:
    """Cycle in which s_chan takes the first beat of each group sent from
    now on. The ingest takes a group when the engine frees its buffer entry,
    so the intervals are those of the engine."""

    def __init__(self, env, beats_per_group):
        self.env = env
        self.cycles = []
        self.task = cocotb.start_soon(self._watch([int(count) for count in beats_per_group]))

    async def _watch(self, counts):
        first = self.env.chan_source.sent
        bounds = np.cumsum([0] + counts[:-1]).tolist()
        while bounds:
            await FallingEdge(self.env.dut.clk)
            sent = self.env.chan_source.sent - first
            while bounds and sent > bounds[0]:
                self.cycles.append(self.env.cycle)
                bounds.pop(0)

    def rate(self, first, last):
        return (self.cycles[last] - self.cycles[first]) / (last - first)


# ----------------------------------------------------------------------------
# Results shared by the cases of one run
# ----------------------------------------------------------------------------

def write_results(results):
    pathlib.Path(os.environ["IVM_CAL_OUT"]).write_text(json.dumps(results, indent=1))


def read_results(out):
    assert out.exists(), f"the run wrote no results to {out.name}"
    return json.loads(out.read_text())


# ----------------------------------------------------------------------------
# Group records of the weights-only build
# ----------------------------------------------------------------------------

def signed16(values):
    values = np.asarray(values, dtype=np.int64) & 0xFFFF
    return np.where(values >> 15, values - (1 << 16), values)


def record_weights(data, num_layer, num_ant, layers):
    """Mantissas (layers by antennas), exponents, collapsed mask and the
    uplink block of one group record."""
    words = np.frombuffer(bytes(data), dtype="<u4").astype(np.int64)
    block = num_layer * num_ant
    first = 64
    dl = words[first:first + block].reshape(num_layer, num_ant)[:layers]
    ul = words[first + block:first + 2 * block].reshape(num_layer, num_ant)[:layers]
    ul_exp = np.array([num.to_signed(int(words[5 + k // 4]) >> (8 * (k % 4)), 8)
                       for k in range(layers)], dtype=float)
    ul_weights = (signed16(ul) + 1j * signed16(ul >> 16)) * 2.0 ** (ul_exp[:, np.newaxis] - 11)
    return {"dl_re": signed16(dl), "dl_im": signed16(dl >> 16),
            "dl_exp": num.to_signed(int(words[4]), 8), "ul_weights": ul_weights,
            "collapsed": int(words[1]) >> 16,
            "uplink": bytes(data)[4 * (first + block):4 * (first + 2 * block)].hex()}
