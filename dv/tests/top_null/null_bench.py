# ============================================================================
# null_bench.py
# Nulling groups, weight-store tap and figures on ivm_top
# ============================================================================

import pathlib
import sys
from dataclasses import dataclass

import numpy as np

DV = pathlib.Path(__file__).resolve().parents[2]
for path in (DV, DV / "tests" / "engine", DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

import engine_bench  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from common.env import IvmEnv, unpack_iq  # noqa: E402
from model import numerics as num  # noqa: E402
from model import nulling  # noqa: E402
from model import reference as ref  # noqa: E402
from solve_bench import SIDE_WR, WS_WR, compare_writes  # noqa: E402

GROUP_SC        = 48
ENG_ORTH        = 2
ENG_PROJ        = 3
IRQ_SLOT_READY  = 1 << 1

NULL_DEPTH_DB   = -30.0
LANE_LIMIT      = 1 << 17
NEIGHBOR_TOP    = (1 << 14) - 1
CLASS_COND      = 30.0
EVM_TARGET_DB   = -40.0
SINR_TARGET_DB  = 0.3
GROUP_TARGET    = 2400
SLOT_TARGET     = 184320


@dataclass
class Control:
    """Registers that the weights depend on, at their reset values."""

    pivot_floor: int = 0x100
    dl_power_limit: int = 0x4000
    rank_threshold: int = 0x100
    collapse_ratio: int = 0x100


# ----------------------------------------------------------------------------
# Groups
# ----------------------------------------------------------------------------

def popcount(mask):
    return bin(mask).count("1")


def quantize(rows, rms):
    scaled = np.atleast_2d(rows) * rms
    re = np.clip(np.round(scaled.real), -32767, 32767).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -32767, 32767).astype(np.int64)
    return [(re[k], im[k]) for k in range(scaled.shape[0])]


def true_rows(mantissa, exponents):
    if not mantissa:
        return np.zeros((0, 0), dtype=complex)
    return np.array([(re + 1j * im) * 2.0 ** exponent
                     for (re, im), exponent in zip(mantissa, exponents)])


@dataclass
class NullPlan(engine_bench.PlanTerms):
    """One group: own rows in layer order, neighbor rows in index order."""

    group: int
    own_mask: int
    null_mask: int
    layer_map: list
    mantissa: list
    row_exp: list
    neighbor_mantissa: list
    neighbor_exp: list
    dl_reg: int = 0
    ul_noise: int = 0
    noise_var: float = 0.0
    label: str = ""
    muted: bool = False
    weights: num.GroupWeights = None
    cal: num.Calibration = None

    @property
    def neighbors(self):
        return [index for index in range(8) if self.null_mask >> index & 1]

    @property
    def channel(self):
        return true_rows(self.mantissa, self.row_exp)

    @property
    def neighbor(self):
        return true_rows(self.neighbor_mantissa, self.neighbor_exp)

    @property
    def rows_per_group(self):
        return len(self.users) + len(self.neighbors)

    def chan_rows(self):
        rows, exponents = {}, {}
        for index, (re, im), exponent in zip(self.neighbors, self.neighbor_mantissa,
                                             self.neighbor_exp):
            rows[("n", index)] = [complex(int(a), int(b)) for a, b in zip(re, im)]
            exponents[("n", index)] = exponent
        own_rows, own_exponents = super().chan_rows()
        rows.update(own_rows)
        exponents.update(own_exponents)
        return rows, exponents

    def compute(self, control):
        """Model weights from the rows as the ingest normalizes them."""
        ordered = list(self.neighbor_mantissa) + list(self.mantissa)
        exponents = list(self.neighbor_exp) + list(self.row_exp)
        count = len(self.neighbor_mantissa)
        normalized, group_exp = num.normalize_group(ordered, exponents, count)
        self.weights = num.engine_group(
            self.own_mask, self.layer_map, self.dl_reg, self.ul_noise,
            dict(zip(self.users, normalized[count:])), group_exp, control.pivot_floor,
            control.dl_power_limit, muted=self.muted,
            neighbor_rows=dict(zip(self.neighbors, normalized[:count])),
            rank_threshold=control.rank_threshold,
            collapse_ratio=control.collapse_ratio, cal=self.cal)
        return self.weights

    @property
    def coefficients(self):
        """c_a of an enabled calibration, or None."""
        if self.cal is None or not self.cal.enable:
            return None
        return num.cal_coefficients(self.cal.table)


def random_mask(rng, count, width):
    return sum(1 << int(bit) for bit in rng.choice(width, size=count, replace=False))


def plan_group(rng, group, own_mask, null_mask, num_ant, own=None, neighbor=None, cond=None,
               max_cond=30.0, rms=4096.0, own_exp=-12, neighbor_exp=-12, snr_db=20.0,
               layer_map=None, label=""):
    """Float rows of the own and neighbor users, quantized to s_chan mantissas.

    Missing rows are drawn as one stacked matrix, Rayleigh below ``max_cond`` or
    shaped to ``cond``. The exponents are one value or one per row.
    """
    layers, nulls = popcount(own_mask), popcount(null_mask)
    if own is None or neighbor is None:
        drawn_own, drawn_neighbor = ref.stacked_channel(rng, layers, nulls, num_ant,
                                                        max_cond, cond)
        own = drawn_own if own is None else own
        neighbor = drawn_neighbor if neighbor is None else neighbor
    own_exp = [own_exp] * layers if np.isscalar(own_exp) else list(own_exp)
    neighbor_exp = [neighbor_exp] * nulls if np.isscalar(neighbor_exp) else list(neighbor_exp)
    mantissa = quantize(own, rms) if layers else []
    neighbor_mantissa = quantize(neighbor, rms) if nulls else []
    noise_var = rms ** 2 * np.mean(4.0 ** np.array(own_exp)) * 10 ** (-snr_db / 10)
    if layer_map is None:
        layer_map = [int(lane) for lane in rng.permutation(16)]
    return NullPlan(group=group, own_mask=own_mask, null_mask=null_mask,
                    layer_map=list(layer_map), mantissa=mantissa, row_exp=[int(e) for e in own_exp],
                    neighbor_mantissa=neighbor_mantissa,
                    neighbor_exp=[int(e) for e in neighbor_exp],
                    dl_reg=engine_bench.descriptor_term(noise_var * layers),
                    ul_noise=engine_bench.descriptor_term(noise_var), noise_var=noise_var,
                    label=label)


def steering_row(num_ant, angle, phase=0.0):
    """Line-of-sight row of a uniform half-wavelength array, unit magnitude."""
    lanes = np.arange(num_ant)
    return np.exp(1j * (np.pi * np.sin(angle) * lanes + phase))


def spike_neighbor(row, lane):
    """Neighbor row equal to ``row`` except at ``lane``, where it is turned
    against it and raised by the norm of the row.

    Its projection leaves ``row`` with lane ``lane`` at ``(|h_l| + ||h||) / 2``,
    the largest that any projection can give. The result is scaled to a peak
    component of 1.
    """
    neighbor = np.array(row, dtype=complex)
    neighbor[lane] -= np.linalg.norm(row) * row[lane] / abs(row[lane])
    return neighbor / np.max(np.abs(np.concatenate([neighbor.real, neighbor.imag])))


def line_of_sight(rng, num_ant, layers, nulls, kind):
    """Own rows in line of sight with unit magnitude on every antenna and lane
    0 real, and neighbor rows of one kind: ``spike`` (spike_neighbor of the own
    rows in turn), ``near`` (line of sight within 0.02 to 0.16 rad of an own
    row) or ``collinear`` (one neighbor equal to own row 0, the rest
    ``near``). Quantized with an RMS of 32767, both are at full scale."""
    angles = rng.uniform(-1.0, 1.0, layers)
    own = np.array([steering_row(num_ant, angle) for angle in angles])
    neighbor = []
    for j in range(nulls):
        k = j % layers
        if kind == "spike":
            neighbor.append(spike_neighbor(own[k], (5 * j) % num_ant))
        elif kind == "collinear" and j == 0:
            neighbor.append(own[0])
        else:
            neighbor.append(steering_row(num_ant, angles[k] + 0.02 * (j + 1)))
    return own, np.array(neighbor)


# ----------------------------------------------------------------------------
# Neighbor rows at the edges of the basis argument
# ----------------------------------------------------------------------------

def neighbor_integers(row):
    """A neighbor row scaled to the top of the neighbor block and rounded. With
    every row at one row_exp the ingest passes these integers on unchanged."""
    row = np.asarray(row, dtype=complex)
    row = row / np.max(np.abs(np.concatenate([row.real, row.imag]))) * NEIGHBOR_TOP
    return np.round(row.real).astype(np.int64), np.round(row.imag).astype(np.int64)


def spike_pairs(rng, num_ant, nulls):
    """Pairs of a spike neighbor and the row that it was made from, in that
    order, so that the first pass removes the spike from a full-scale row
    whose other lanes all sit at the top of the block. Each removal then
    lands at the largest lane that one projection allows."""
    rows = []
    for pair in range((nulls + 1) // 2):
        lane = (7 * pair + 3) % num_ant
        row = NEIGHBOR_TOP * (rng.choice([-1, 1], num_ant) + 1j * rng.choice([-1, 1], num_ant))
        row[lane] = NEIGHBOR_TOP
        rows += [neighbor_integers(spike_neighbor(row, lane)), neighbor_integers(row)]
    return rows[:nulls]


def threshold_rows(rng, num_ant, nulls, margin=1.2, chain=False):
    """Full-scale neighbor rows in which every second row is the row before it
    plus a new direction of ``margin`` times the power that RANK_THRESHOLD
    (reset value) just keeps. With ``chain`` every row after the first is a
    random mix of all the rows before it plus such a direction.
    The mixes take removal coefficients near their largest. In pairs the
    neighbor rows keep a condition number near 2 / sqrt(margin 2^-8), while a
    chain compounds the dependence."""
    directions = ref.random_unitary(rng, num_ant)[:nulls]
    fresh = np.sqrt(margin * 2.0 ** -8)
    rows = []
    for j in range(nulls):
        if j == 0 or not chain and j % 2 == 0:
            rows.append(neighbor_integers(directions[j]))
            continue
        mix = ref.rayleigh(rng, 1, j)[0] @ directions[:j] if chain else directions[j - 1]
        mix = mix / np.linalg.norm(mix) * np.sqrt(1.0 - fresh ** 2)
        rows.append(neighbor_integers(mix + fresh * directions[j]))
    return rows


def weak_rows(rng, num_ant, nulls):
    """One full-scale row equal on every lane, then rows of 0 and 1 on half of
    the lanes, 87 to 90 dB below it at the same row_exp. Scaled by one shift
    shared with the flat row, a weak row would keep its 0 and 1, and its
    component along the flat row, half a unit per lane, would round away in
    the first pass."""
    rows = [(np.full(num_ant, NEIGHBOR_TOP, dtype=np.int64),
             np.full(num_ant, NEIGHBOR_TOP, dtype=np.int64))]
    for _ in range(nulls - 1):
        half = np.zeros(num_ant, dtype=np.int64)
        half[rng.permutation(num_ant)[:num_ant // 2]] = 1
        kind = int(rng.integers(3))
        imag = half.copy() if kind == 0 else 1 - half if kind == 1 else 0 * half
        rows.append((half, imag))
    return rows


# ----------------------------------------------------------------------------
# Dependent neighbor rows that saturate the projection
# ----------------------------------------------------------------------------

# Eight neighbor rows on four antennas and an own row at full scale there.
# With RANK_THRESHOLD at 0 the rounding residues of the dependent rows are kept
# as basis rows that are not orthogonal to the others, and the projection takes
# one lane of the own row to 141,992. The figure does not depend on which four
# antennas carry the rows.
DEPENDENT_ANTENNAS = [1, 6, 11, 14]
DEPENDENT_NEIGHBORS = [
    [11848 + 2842j,   1451 - 3040j,    5836 + 3835j,   11610 + 5718j],
    [7240 - 3294j,    6413 - 14731j,   7324 - 11555j,  -1008 + 2346j],
    [-6845 + 5140j,   5300 - 4724j,    -323 + 11324j,  14965 + 13380j],
    [-13366 + 13128j, -9795 - 7541j,   -9652 - 1839j,  -10361 - 1530j],
    [9094 - 13625j,   -14742 + 12304j, -11002 - 1376j, 13363 - 11394j],
    [-2457 - 15005j,  -7070 + 11723j,  -11353 + 6528j, -534 - 4222j],
    [4162 + 10328j,   -6644 - 6836j,   454 - 7792j,    -15098 + 11468j],
    [-15557 - 13898j, -3385 - 10167j,  -1493 - 11351j, 13228 - 12980j],
]
DEPENDENT_OWN = [-32767 - 32767j, 32767 + 32767j, -32767, -32767 - 32767j]


def dependent_basis_plan(rng, group, num_ant, layers=4):
    """The dependent neighbor rows, the full-scale own row and Rayleigh rows for
    the other layers, with the noise terms of 20 dB SNR."""
    def on_antennas(values):
        row = np.zeros(num_ant, dtype=complex)
        row[DEPENDENT_ANTENNAS] = values
        return row

    own = np.vstack([on_antennas(DEPENDENT_OWN),
                     ref.rayleigh(rng, layers - 1, num_ant) * 4096.0])
    neighbor = np.array([on_antennas(values) for values in DEPENDENT_NEIGHBORS])
    plan = plan_group(rng, group, (1 << layers) - 1, 0xFF, num_ant, own=own,
                      neighbor=neighbor, rms=1.0, layer_map=list(range(16)),
                      label="dependent basis")
    noise_var = float(np.mean(np.abs(plan.channel) ** 2)) / 100.0
    plan.dl_reg = engine_bench.descriptor_term(noise_var * layers)
    plan.ul_noise = engine_bench.descriptor_term(noise_var)
    plan.noise_var = noise_var
    return plan


def stacked_condition(plan):
    """Condition number of the own and neighbor rows stacked, each at unit
    norm, as the channels of the accuracy class are drawn."""
    rows = np.concatenate([plan.channel, plan.neighbor])
    return ref.condition_number(rows / np.linalg.norm(rows, axis=1, keepdims=True))


def descriptors(slot, plans, num_dl_symbols, num_ul_symbols):
    """One descriptor per run of consecutive groups that share one job."""
    def job(plan):
        return (plan.own_mask, plan.null_mask, plan.dl_reg, plan.ul_noise, plan.layer_map)

    result = []
    start = 0
    for index in range(1, len(plans) + 1):
        if index < len(plans) and job(plans[index]) == job(plans[start]) \
                and plans[index].group == plans[index - 1].group + 1:
            continue
        first = plans[start]
        result.append(Descriptor(slot=slot, first_group=first.group,
                                 last_group=plans[index - 1].group, own_mask=first.own_mask,
                                 null_mask=first.null_mask, dl_reg=first.dl_reg,
                                 ul_noise=first.ul_noise, layer_map=first.layer_map))
        start = index
    result[-1].end_of_slot = True
    result[-1].num_dl_symbols = num_dl_symbols
    result[-1].num_ul_symbols = num_ul_symbols
    return result


# ----------------------------------------------------------------------------
# Weight-store tap
# ----------------------------------------------------------------------------

class WriteTap:
    """Weight words, side entries and unit activity at the weight engine ports."""

    def __init__(self, dut):
        self.dut = dut
        self.unit = dut.u_core.u_weight_engine
        self.words = []
        self.sides = []
        self.side_cycles = []
        self.active_cycles = {ENG_ORTH: 0, ENG_PROJ: 0}
        self.cycle = 0
        self.task = cocotb.start_soon(self._monitor())

    def clear(self):
        self.words.clear()
        self.sides.clear()
        self.side_cycles.clear()
        self.active_cycles = {ENG_ORTH: 0, ENG_PROJ: 0}

    async def _monitor(self):
        unit = self.unit
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            word = int(unit.ws_wr_o.value)
            if word >> (WS_WR.width - 1):
                fields = WS_WR.unpack(word)
                del fields["valid"]
                self.words.append(fields)
            side = int(unit.side_wr_o.value)
            if side >> (SIDE_WR.width - 1):
                fields = SIDE_WR.unpack(side)
                del fields["valid"]
                self.sides.append(fields)
                self.side_cycles.append(self.cycle)
            active = int(unit.unit_active_o.value)
            for unit_index in self.active_cycles:
                self.active_cycles[unit_index] += active >> unit_index & 1

    def of_slot(self, slot):
        words = [dict(w) for w in self.words if w["slot"] == slot]
        sides = [dict(s) for s in self.sides if s["slot"] == slot]
        banks = {w["bank"] for w in words} | {s["bank"] for s in sides}
        for entry in words + sides:
            del entry["bank"]
        return words, sides, banks


def expected_writes(slot, plans):
    words, sides, labels = [], [], []
    for plan in plans:
        weights = plan.weights
        common = {"slot": slot, "group": plan.group}
        if not weights.muted:
            for direction, layers in ((0, weights.dl_words), (1, weights.ul_words)):
                for layer, layer_words in enumerate(layers):
                    for quarter, data in enumerate(layer_words):
                        words.append(dict(common, dir=direction, layer=layer, quarter=quarter,
                                          data=data))
        sides.append(dict(common, side=weights.side(), gain=list(weights.gain),
                          error=list(weights.error)))
        labels.append(f"group {plan.group} {plan.label}")
    return words, sides, labels


def captured_weights(words, sides, plan, num_ant):
    """Downlink W (antennas by layers) and uplink V (layers by antennas) in float,
    from the words that the engine wrote for one group."""
    side = next(s["side"] for s in sides if s["group"] == plan.group)
    layers = len(plan.users)
    mantissa = {0: np.zeros((layers, num_ant), dtype=complex),
                1: np.zeros((layers, num_ant), dtype=complex)}
    for word in words:
        if word["group"] != plan.group:
            continue
        re, im = num.unpack_weight_word(word["data"])
        lanes = slice(16 * word["quarter"], 16 * word["quarter"] + 16)
        mantissa[word["dir"]][word["layer"], lanes] = np.array(re) + 1j * np.array(im)
    dl_exp = num.to_signed(side["dl_exp"], 8)

    # One uplink exponent per group, or one per layer
    ul_exp = np.array([num.to_signed(e, 8) for e in np.atleast_1d(side["ul_exp"])], dtype=float)
    ul_exp = np.broadcast_to(ul_exp, (16,)) if ul_exp.size == 1 else ul_exp
    ul_scale = 2.0 ** (ul_exp[:layers] - 11)
    return (mantissa[0] * 2.0 ** (dl_exp - 11)).T, mantissa[1] * ul_scale[:, np.newaxis], side


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def null_depths(plan, dl_weights, ul_weights, collapsed, coefficients=None):
    """Null depth of both weight sets against unprojected float64 weights.

    The unprojected weights serve only the layers that are not collapsed.
    With a collapsed layer left in, they would already null a neighbor that
    is parallel to it, and the ratio would say nothing about the projection.
    With calibration coefficients the downlink nulls are measured on the true
    downlink rows h_n[a] / c_a, and the unprojected weights are calibrated
    as well. Without them the coefficients of the plan apply.
    """
    if coefficients is None:
        coefficients = plan.coefficients
    neighbor = plan.neighbor
    active = [not (collapsed >> k & 1) for k in range(len(plan.users))]
    own = plan.channel[active]
    dl_plain = ref.rzf_weights(own, plan.alpha)
    ul_plain = ref.mmse_weights(own, plan.sigma2)
    dl_neighbor = neighbor
    if coefficients is not None:
        dl_neighbor = ref.downlink_channel(neighbor, coefficients)
        if plan.coefficients is not None:
            dl_plain = ref.calibrate(dl_plain, coefficients)
    dl = ref.null_depth_db(ref.downlink_leakage(dl_weights, dl_neighbor, active),
                           ref.downlink_leakage(dl_plain, dl_neighbor))
    ul = ref.null_depth_db(ref.uplink_leakage(ul_weights, neighbor, active),
                           ref.uplink_leakage(ul_plain, neighbor))
    return dl, ul


def accuracy(plan, dl_weights, ul_weights, collapsed, dl_power_limit):
    """Downlink weight error and the worst uplink SINR difference in dB against
    float64 weights of the projected rows, over the layers not collapsed."""
    active = [not (collapsed >> k & 1) for k in range(len(plan.users))]
    if not any(active):
        return None
    own = plan.channel[active]
    dl_want = ref.calibrated_downlink(own, plan.alpha, dl_power_limit / 2.0 ** 14,
                                      plan.neighbor, plan.coefficients)
    dl_got = np.asarray(dl_weights)[:, active]
    dl_error = 10 * np.log10(np.sum(np.abs(dl_got - dl_want) ** 2) / np.sum(np.abs(dl_want) ** 2))
    ul_want = ref.nulled_mmse_weights(own, plan.neighbor, plan.sigma2)
    ul_got = np.asarray(ul_weights)[active]
    sinr_got = ref.post_combining_sinr_db(ul_got, own, plan.noise_var)
    sinr_want = ref.post_combining_sinr_db(ul_want, own, plan.noise_var)
    return dl_error, float(np.max(np.abs(sinr_got - sinr_want)))


def basis_errors(plans):
    """Largest |Q^H Q - I| of the model basis of every group with nulls."""
    return {plan.group: ref.orthonormality_error(
                nulling.basis_matrix(plan.weights.result.detail["nulling"]))
            for plan in plans if plan.computed and plan.neighbors}


# ----------------------------------------------------------------------------
# Slot runner
# ----------------------------------------------------------------------------

async def start_env(dut, seed, num_groups, control=None, sink_ready=1.0, source_gap=0.0):
    control = control or Control()
    env = IvmEnv(dut, seed=seed, sink_ready=sink_ready, source_gap=source_gap)
    await env.start()
    await env.write("IRQ_ENABLE", IRQ_SLOT_READY)
    await env.write("GROUP_ACTIVE", num_groups)
    await env.write("PIVOT_FLOOR", control.pivot_floor)
    await env.write("DL_POWER_LIMIT", control.dl_power_limit)
    await env.write("RANK_THRESHOLD", control.rank_threshold)
    await env.write("COLLAPSE_RATIO", control.collapse_ratio)
    await env.write("CTRL", 1)
    env.control = control
    return env


class SlotRun(engine_bench.SlotRun):
    """One slot: descriptors, estimates with neighbor rows, completion and rates."""

    def __init__(self, env, tap, slot, plans, num_groups):
        super().__init__(env, slot, plans, num_groups)
        self.tap = tap

    def descriptors(self, dl_symbols, ul_symbols):
        return descriptors(self.slot, self.plans, dl_symbols, ul_symbols)

    def send_group(self, plan):
        rows, exponents = plan.chan_rows()
        return self.env.chan.send_group(self.slot, plan.group, plan.null_mask, plan.own_mask,
                                        rows=rows, row_exp=exponents)

    async def load(self, dl_symbols=1, ul_symbols=1, limit=400000):
        await super().load(dl_symbols, ul_symbols, limit)
        await self.env.write("IRQ_STATUS", IRQ_SLOT_READY)

    def steady_rate(self, first, last):
        starts = self.group_cycles
        return (starts[last] - starts[first]) / (last - first)

    async def stream(self, rng, amplitude=4096.0, limit=300000):
        """One downlink and one uplink symbol through the apply array, checked
        beat for beat against the model."""
        env = self.env
        dl_symbol = engine_bench.downlink_symbol(rng, self.plans, self.num_groups, env.num_ant,
                                                 amplitude)
        ul_symbol = engine_bench.uplink_symbol(rng, self.plans, self.num_groups, env.num_ant)
        dl_start, ul_start = await self.send_symbols(dl_symbol, ul_symbol, limit)
        errors = check_downlink(env, self.slot, dl_symbol, dl_start)
        errors += check_uplink(env, self.slot, ul_symbol, expected_sinr(self.plans), ul_start)
        return errors


def expected_sinr(plans):
    computed = [plan for plan in plans if plan.computed]
    return num.sinr_lanes([plan.weights for plan in plans],
                          [plan.weights for plan in computed])


def check_downlink(env, slot, symbol, start):
    errors = []
    length = len(symbol.expected)
    for port in range(env.ports):
        beats = env.ant_sink.beats[port][start:start + length]
        if len(beats) != length:
            errors.append(f"m_ant[{port}]: {len(beats)} beats of slot {slot}, expected {length}")
            continue
        for index, beat in enumerate(beats):
            want = symbol.expected[index][8 * port:8 * port + 8]
            got = np.array(unpack_iq(beat.data, 8))
            if beat.user != (slot | (index == 0) << 8) or beat.last != (index == length - 1):
                errors.append(f"m_ant[{port}] beat {index}: tuser {beat.user:#x} "
                              f"tlast {int(beat.last)}")
            if np.any(got != want):
                errors.append(f"m_ant[{port}] subcarrier {index} (group {index // GROUP_SC}): "
                              f"{got.tolist()}, model {want.tolist()}")
    return errors


def check_uplink(env, slot, symbol, sinr_codes, start):
    errors = []
    length = len(symbol.expected)
    beats = env.layer_sink.beats[start:start + length]
    if len(beats) != length:
        return [f"m_layer: {len(beats)} beats of slot {slot}, expected {length}"]
    for index, beat in enumerate(beats):
        last = index == length - 1
        want_user = engine_bench.uplink_tuser(slot, index, length, sinr_codes)
        if beat.user != want_user or beat.last != last:
            errors.append(f"m_layer beat {index}: tuser {beat.user:#x} tlast {int(beat.last)}, "
                          f"model {want_user:#x}")
        got = np.array(unpack_iq(beat.data, 16))
        if np.any(got != symbol.expected[index]):
            errors.append(f"m_layer subcarrier {index} (group {index // GROUP_SC}): "
                          f"{got.tolist()}, model {symbol.expected[index].tolist()}")
    return errors


def check_writes(tap, slot, plans):
    """Every weight word and side entry of the slot, bit for bit, and one bank."""
    got_words, got_sides, banks = tap.of_slot(slot)
    want_words, want_sides, labels = expected_writes(slot, plans)
    errors = compare_writes(got_words, want_words, got_sides, want_sides, labels)
    if len(banks) > 1:
        errors.append(f"slot {slot} written into banks {sorted(banks)}")
    return errors, got_words, got_sides


def report(log, errors, limit=15):
    for line in errors[:limit]:
        log.error(line)
    assert not errors, f"{len(errors)} mismatches against the model, first: {errors[0]}"
