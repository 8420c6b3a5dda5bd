# ============================================================================
# numerics.py
# Bit-exact model of the weight engine numerics
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

VEC_ELEM_W   = 18
VEC_POWER_W  = 40
WEIGHT_W     = 12
EXP_W        = 8
GAIN_W       = 24
GAIN_ONE     = 1 << 23
GRAM_W       = 48
TERM_LIMIT   = (1 << 47) - 1
TERM_FRAC_W  = 16
RSQRT_Y_MAX  = (1 << 17) - 1
NUM_ROW      = 74

ROW_BASIS    = 0
ROW_OWN0     = 8
ROW_OWN1     = 24
ROW_DL       = 40
ROW_UL       = 56
ROW_CAL      = 72

LANE_MASK    = (1 << VEC_ELEM_W) - 1

CAL_W         = 16
CAL_FRAC      = 14
CAL_ONE       = 1 << CAL_FRAC
CAL_MAG_LIMIT = 1 << 28
CAL_COUNT_W   = 8
CAL_SHIFT_MAX = 3


# ----------------------------------------------------------------------------
# Integer operators
# ----------------------------------------------------------------------------

def rnd(x, n):
    """Round half up by n bits, on ints or int64 arrays."""
    if n < 0:
        raise ValueError(f"negative rounding shift {n}")
    if n == 0:
        return x
    return (x + (1 << (n - 1))) >> n


def sat(x, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, low, high)
    return min(max(x, low), high)


def sats(x, width):
    high = (1 << (width - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, -high, high)
    return min(max(x, -high), high)


def bitlen(x):
    return int(x).bit_length()


def even(n):
    return n + (n % 2)


def ceil_half(n):
    return -((-n) // 2)


def shift_left(x, n):
    """x 2^n for a signed n, with floor for right shifts."""
    return x << n if n >= 0 else x >> -n


def cmul(c_re, c_im, a_re, a_im):
    return c_re * a_re - c_im * a_im, c_re * a_im + c_im * a_re


def to_signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


# ----------------------------------------------------------------------------
# Reciprocal square root
# ----------------------------------------------------------------------------

def rsqrt_table_entry(index):
    """round(2^16 sqrt(512 / (index + 0.5))), half up, in exact integers."""
    # n is the largest integer with (2n - 1)^2 (2 index + 1) <= 2^44
    bound = (1 << 44) // (2 * index + 1)
    odd = int(np.floor(np.sqrt(float(bound))))
    while odd * odd > bound:
        odd -= 1
    while (odd + 1) * (odd + 1) <= bound:
        odd += 1
    return (odd + 1) // 2


RSQRT_TABLE = {index: rsqrt_table_entry(index) for index in range(128, 512)}


def rsqrt(x):
    """Mantissa y (Q1.16) and exponent k with 1/sqrt(x) ~ y 2^(-16-k)."""
    x = int(x)
    if x < 0:
        raise ValueError("rsqrt of a negative value")
    if x == 0:
        return RSQRT_Y_MAX, 0
    k = even(bitlen(x)) // 2
    m = shift_left(x, 17 - 2 * k)
    y0 = RSQRT_TABLE[m >> 8]
    u = (m * y0) >> 16
    p = (u * y0) >> 17
    t = 3 * (1 << 16) - p
    y = min((y0 * t + (1 << 16)) >> 17, RSQRT_Y_MAX)
    return y, k


# ----------------------------------------------------------------------------
# Ingest normalization
# ----------------------------------------------------------------------------

SAMPLE_MIN = -(1 << 15)

# Bit of the largest magnitude after normalization. Neighbor rows sit one bit
# lower, which keeps the removals of the basis inside 18 bits.
OWN_TARGET_MSB       = 14
NEIGHBOR_TARGET_MSB  = 13


def group_exponent(rows, row_exps, target=OWN_TARGET_MSB):
    """Block exponent of rows of 16-bit mantissas with their row exponents."""
    keys = []
    for (re, im), exponent in zip(rows, row_exps):
        parts = np.abs(np.maximum(np.concatenate([re, im]), SAMPLE_MIN + 1))
        peak = int(parts.max()) if len(parts) else 0
        if peak:
            keys.append(bitlen(peak) - 1 + exponent)
    if not keys:
        return max(row_exps, default=0)
    return max(keys) - target


def normalize_component(mantissa, shift):
    if shift >= 0:
        return mantissa << shift
    return (mantissa + (1 << (-shift - 1))) >> -shift


def normalize_block(rows, row_exps, target):
    block_exp = group_exponent(rows, row_exps, target)
    result = []
    for (re, im), exponent in zip(rows, row_exps):
        re = np.maximum(np.asarray(re, dtype=np.int64), SAMPLE_MIN + 1)
        im = np.maximum(np.asarray(im, dtype=np.int64), SAMPLE_MIN + 1)
        shift = exponent - block_exp
        result.append((normalize_component(re, shift), normalize_component(im, shift)))
    return result, block_exp


def normalize_group(rows, row_exps, neighbors=0):
    """Rows as the engine reads them from the buffer, and the group exponent.

    The first ``neighbors`` rows are neighbor rows. Each is normalized alone,
    with an exponent that the basis does not need, and the group exponent is
    that of the own rows as one block.
    """
    rows, row_exps = list(rows), list(row_exps)
    neighbor_rows = []
    for row, exponent in zip(rows[:neighbors], row_exps[:neighbors]):
        neighbor_rows += normalize_block([row], [exponent], NEIGHBOR_TARGET_MSB)[0]
    own_rows, group_exp = normalize_block(rows[neighbors:], row_exps[neighbors:],
                                          OWN_TARGET_MSB)
    return neighbor_rows + own_rows, group_exp


# ----------------------------------------------------------------------------
# Vector engine
# ----------------------------------------------------------------------------

def pack_lanes(re, im):
    """Sixteen 18-bit I/Q lanes into the 576-bit data field."""
    word = 0
    for lane, (part_re, part_im) in enumerate(zip(re, im)):
        word |= ((int(part_re) & LANE_MASK) | (int(part_im) & LANE_MASK) << 18) << (36 * lane)
    return word


def unpack_lanes(word, count=16):
    word = int(word)
    re = np.zeros(count, dtype=np.int64)
    im = np.zeros(count, dtype=np.int64)
    for lane in range(count):
        chunk = word >> (36 * lane)
        re[lane] = to_signed(chunk, 18)
        im[lane] = to_signed(chunk >> 18, 18)
    return re, im


class VectorEngine:
    """Row file and accumulators, one operation at a time in request order."""

    def __init__(self, num_ant, num_row=NUM_ROW):
        self.num_ant = num_ant
        self.re = np.zeros((num_row, num_ant), dtype=np.int64)
        self.im = np.zeros((num_row, num_ant), dtype=np.int64)
        self.acc = np.zeros(num_ant, dtype=np.int64)
        self.trace = None
        self.saturated = 0

    def log(self, *entry):
        if self.trace is not None:
            self.trace.append(entry)

    def load_row(self, row, re, im):
        self.re[row] = np.asarray(re, dtype=np.int64)
        self.im[row] = np.asarray(im, dtype=np.int64)

    def row(self, row):
        return self.re[row].copy(), self.im[row].copy()

    def dot(self, row_a, row_b):
        a_re, a_im = self.re[row_a], self.im[row_a]
        b_re, b_im = self.re[row_b], self.im[row_b]
        dot_re = int(np.sum(a_re * b_re + a_im * b_im))
        dot_im = int(np.sum(a_im * b_re - a_re * b_im))
        return dot_re, dot_im

    def write_saturated(self, row_b, wide_re, wide_im):
        """Row write through the 18-bit lane saturation; True when a lane clipped."""
        new_re, new_im = sat(wide_re, VEC_ELEM_W), sat(wide_im, VEC_ELEM_W)
        clipped = bool(np.any(new_re != wide_re) or np.any(new_im != wide_im))
        self.saturated += int(clipped)
        self.re[row_b], self.im[row_b] = new_re, new_im
        return clipped

    def update(self, row_a, row_b, coef_re, coef_im, shift):
        self.log("VOP_UPDATE", row_a, row_b, coef_re, coef_im, shift)
        prod_re, prod_im = cmul(coef_re, coef_im, self.re[row_a], self.im[row_a])
        return self.write_saturated(row_b, self.re[row_b] - rnd(prod_re, shift),
                                    self.im[row_b] - rnd(prod_im, shift))

    def scale(self, row_a, row_b, coef_re, coef_im, shift):
        self.log("VOP_SCALE", row_a, row_b, coef_re, coef_im, shift)
        prod_re, prod_im = cmul(coef_re, coef_im, self.re[row_a], self.im[row_a])
        return self.write_saturated(row_b, rnd(prod_re, shift), rnd(prod_im, shift))

    def power(self, row_a, first):
        lane_power = self.re[row_a] ** 2 + self.im[row_a] ** 2
        self.acc = lane_power if first else self.acc + lane_power
        if int(self.acc.max()) >> VEC_POWER_W:
            raise OverflowError("power accumulator beyond 40 bits")
        return int(self.acc.max())

    def write(self, row_b, quarter, data):
        re, im = unpack_lanes(data)
        lanes = slice(16 * quarter, 16 * quarter + 16)
        self.re[row_b, lanes] = re
        self.im[row_b, lanes] = im

    def read(self, row_a, quarter):
        lanes = slice(16 * quarter, 16 * quarter + 16)
        return pack_lanes(self.re[row_a, lanes], self.im[row_a, lanes])

    def copy(self, row_a, row_b):
        self.re[row_b] = self.re[row_a]
        self.im[row_b] = self.im[row_a]

    def cmul(self, row_a, row_b, row_w, shift):
        self.log("VOP_CMUL", row_a, row_b, row_w, shift)
        a_re, a_im = self.re[row_a], self.im[row_a]
        b_re, b_im = self.re[row_b], self.im[row_b]
        return self.write_saturated(row_w, rnd(a_re * b_re + a_im * b_im, shift),
                                    rnd(a_im * b_re - a_re * b_im, shift))

    def execute(self, op, row_a=0, row_b=0, coef_re=0, coef_im=0, shift=0,
                first=False, last=False, quarter=0, data=0, row_w=0):
        """One request by its ivm_vop_e name; returns the defined response fields."""
        if op == "VOP_DOT":
            dot_re, dot_im = self.dot(row_a, row_b)
            return {"dot_re": dot_re, "dot_im": dot_im}
        if op == "VOP_UPDATE":
            return {"sat": int(self.update(row_a, row_b, coef_re, coef_im, shift))}
        if op == "VOP_SCALE":
            return {"sat": int(self.scale(row_a, row_b, coef_re, coef_im, shift))}
        if op == "VOP_CMUL":
            return {"sat": int(self.cmul(row_a, row_b, row_w, shift))}
        if op == "VOP_POWER":
            power_max = self.power(row_a, first)
            return {"power_max": power_max} if last else {}
        if op == "VOP_WRITE":
            self.write(row_b, quarter, data)
        elif op == "VOP_READ":
            return {"data": self.read(row_a, quarter)}
        elif op == "VOP_COPY":
            self.copy(row_a, row_b)
        else:
            raise ValueError(op)
        return {}


# ----------------------------------------------------------------------------
# Reciprocity calibration
# ----------------------------------------------------------------------------

@dataclass(frozen=True)
class Calibration:
    """Binding of a bank: the enable, commit count and calibration row it was
    written with, and the table of CAL_COEF words copied into that row."""
    enable: bool = False
    count: int = 0
    row: int = 0
    table: tuple = ()


def cal_word(coef_re, coef_im):
    """CAL_COEF word of a coefficient, I in bits 15:0 and Q in bits 31:16."""
    return (int(coef_re) & 0xFFFF) | (int(coef_im) & 0xFFFF) << 16


def cal_parts(word):
    return to_signed(word, CAL_W), to_signed(int(word) >> CAL_W, CAL_W)


def cal_in_range(word):
    coef_re, coef_im = cal_parts(word)
    return coef_re * coef_re + coef_im * coef_im <= CAL_MAG_LIMIT


def cal_coefficients(table):
    """c_a of every antenna as complex floats."""
    return np.array([complex(*cal_parts(word)) for word in table]) / CAL_ONE


def cal_table_shift(table):
    """Table scale k, the largest k up to 3 with I^2 + Q^2 <= 2^(28 - 2k) on
    every entry. A table with an entry above 0.5 in magnitude has k = 0."""
    peak = max(coef_re * coef_re + coef_im * coef_im
               for coef_re, coef_im in (cal_parts(word) for word in table))
    shift = 0
    while shift < CAL_SHIFT_MAX and peak <= CAL_MAG_LIMIT >> (2 * (shift + 1)):
        shift += 1
    return shift


def cal_row_lanes(table, num_ant):
    """Calibration row as ivm_load writes it: 2^(2 + k) I_a and 2^(2 + k) Q_a,
    so 1.0 at k = 0 reads 2^16."""
    if len(table) != num_ant:
        raise ValueError(f"calibration table of {len(table)} entries for {num_ant} antennas")
    parts = np.array([cal_parts(word) for word in table], dtype=np.int64)
    scale = 4 << cal_table_shift(table)
    return scale * parts[:, 0], scale * parts[:, 1]


def cal_prescale_shift(pre):
    """Shift of the calibrated prescale, 16 - pre, from 0 to 24."""
    shift = 16 - pre
    if not 0 <= shift <= 24:
        raise ValueError(f"calibrated prescale shift {shift} for pre {pre}")
    return shift


# ----------------------------------------------------------------------------
# Gram matrix and regularization
# ----------------------------------------------------------------------------

def scale_term(term, group_exp):
    """Descriptor term, squared s_chan units with 16 fraction bits, into the units of G."""
    shift = -2 * group_exp - TERM_FRAC_W
    value = term << shift if shift >= 0 else rnd(term, -shift)
    return min(value, TERM_LIMIT)


def gram_upper(engine, rows):
    """Entries (k, j, re, im) for k <= j in row-major order."""
    entries = []
    for k in range(len(rows)):
        for j in range(k, len(rows)):
            dot_re, dot_im = engine.dot(rows[k], rows[j])
            entries.append((k, j, dot_re, 0 if k == j else dot_im))
    return entries


def gram_matrix(entries, num_layer):
    matrix = [[(0, 0)] * num_layer for _ in range(num_layer)]
    for k, j, re, im in entries:
        matrix[k][j] = (re, im)
    return matrix


# ----------------------------------------------------------------------------
# Cholesky
# ----------------------------------------------------------------------------

@dataclass
class Factor:
    lower: list
    y: list
    k: list
    sh: int
    hits: int
    kmin: int
    pivots: list = field(default_factory=list)
    pre: int = 0


def block_shift(max_diagonal):
    return 2 * ceil_half(bitlen(max_diagonal) - 34)


def prescale_shift(max_diagonal):
    """p with 2^p sqrt(D) below 2^16.5, so forward partial sums keep a lane bit spare."""
    return (33 - bitlen(max_diagonal)) // 2


def cholesky(gram, term, pivot_floor, collapsed=None):
    """Factor of G + term I from the upper triangle of G (pairs of ints)."""
    num_layer = len(gram)
    if collapsed is None:
        collapsed = [gram[k][k][0] == 0 for k in range(num_layer)]

    # Block normalization
    max_diagonal = max(gram[k][k][0] + term for k in range(num_layer))
    sh = block_shift(max_diagonal)
    upper = [[None] * num_layer for _ in range(num_layer)]
    for k in range(num_layer):
        for j in range(k, num_layer):
            re, im = gram[k][j]
            if j == k:
                re, im = re + term, 0
            upper[k][j] = (shift_left(re, -sh), shift_left(im, -sh))

    # Columns
    floor = max(int(pivot_floor), 1)
    lower = [[(0, 0)] * num_layer for _ in range(num_layer)]
    y_list, k_list, pivots = [], [], []
    hits = 0
    for j in range(num_layer):
        d = upper[j][j][0] - sum(re * re + im * im for re, im in lower[j][:j])
        if d < floor:
            d = floor
            hits += 1
        pivots.append(d)
        y_j, k_j = rsqrt(d)
        y_list.append(y_j)
        k_list.append(k_j)
        for i in range(j + 1, num_layer):
            s_re, s_im = upper[j][i][0], -upper[j][i][1]
            for m in range(j):
                p_re, p_im = cmul(lower[i][m][0], lower[i][m][1], lower[j][m][0], -lower[j][m][1])
                s_re -= p_re
                s_im -= p_im
            lower[i][j] = tuple(
                sats(rnd(sats(rnd(part, k_j), 18) * y_j, 16), 18) for part in (s_re, s_im))

    live = [k_list[k] for k in range(num_layer) if not collapsed[k]]
    kmin = min(live) if live else 17
    return Factor(lower, y_list, k_list, sh, hits, kmin, pivots, prescale_shift(max_diagonal))


# ----------------------------------------------------------------------------
# Triangular solves
# ----------------------------------------------------------------------------

# Forward rows hold Y 2^FWD_ROW_BITS, and the backward pass starts from
# Y 2^(FWD_ROW_BITS - BWD_HEADROOM)
FWD_ROW_BITS = 16
BWD_HEADROOM = 4
BWD_ROW_BITS = FWD_ROW_BITS - BWD_HEADROOM


ROW_GAIN_MAX = 2


def prescale_coef(pre):
    """Coefficient and shift of the VOP_SCALE that forms h 2^pre."""
    return (1 << pre, 0) if pre >= 0 else (1, -pre)


def peak_exponent(power):
    """Largest q with 2^(2q) power below 2^32."""
    return (32 - bitlen(power)) // 2


def row_peak_exponents(engine, own_rows):
    """q_k of every own row from its largest lane power, in ascending k, and
    None for a zero row."""
    peaks = [engine.power(row, first=True) for row in own_rows]
    return [peak_exponent(peak) if peak else None for peak in peaks]


def row_prescales(factor, exponents):
    """pre_k of every row: the set prescale raised by at most two bits, and
    never for a zero row."""
    return [factor.pre if q is None else factor.pre + min(max(q - factor.pre, 0), ROW_GAIN_MAX)
            for q in exponents]


def solve_shifts(factor, prescales):
    half = factor.sh // 2
    fb = max(14 + factor.kmin, 16) - half
    return {
        "pre": factor.pre,
        "prescales": list(prescales),
        "fs": [k_j + half + pre_j + 16 - FWD_ROW_BITS for k_j, pre_j in zip(factor.k, prescales)],
        "fu": [FWD_ROW_BITS - pre_i - half for pre_i in prescales],
        "rs": BWD_HEADROOM,
        "fb": fb,
        "bs": [16 + BWD_ROW_BITS - half + k_j - fb for k_j in factor.k],
        "bu": fb - BWD_ROW_BITS + half,
        "repeated": False,
    }


def forward_pass(engine, own_rows, rows, factor, shifts, cal_row=None):
    """Prescale and forward substitution of one set; True when any operation
    clipped. With a calibration row the prescale is the product with that row."""
    lower = factor.lower
    clipped = False
    for k, pre_k in enumerate(shifts["prescales"]):
        if cal_row is None:
            coef, shift = prescale_coef(pre_k)
            clipped |= engine.scale(own_rows[k], rows[k], coef, 0, shift)
        else:
            clipped |= engine.cmul(own_rows[k], cal_row, rows[k], cal_prescale_shift(pre_k))
    for j in range(len(rows)):
        clipped |= engine.scale(rows[j], rows[j], factor.y[j], 0, shifts["fs"][j])
        for i in range(j + 1, len(rows)):
            clipped |= engine.update(rows[j], rows[i], lower[i][j][0], lower[i][j][1],
                                     shifts["fu"][i])
    return clipped


def solve_set(engine, own_rows, rows, factor, exponents=None, cal_row=None):
    """Prescale, forward substitution, headroom shift and backward substitution
    of one set, in place. The uplink set passes q_k of row_peak_exponents, and
    the downlink set None, which keeps every row at the set prescale. A
    calibrated downlink set names its calibration row."""
    if exponents is None:
        shifts = solve_shifts(factor, [factor.pre] * len(rows))
    else:
        shifts = solve_shifts(factor, row_prescales(factor, exponents))

    # One repeat at the set prescale when an uplink pass with a row gain clipped
    gained = any(pre_k != factor.pre for pre_k in shifts["prescales"])
    if forward_pass(engine, own_rows, rows, factor, shifts, cal_row) and gained:
        shifts = solve_shifts(factor, [factor.pre] * len(rows))
        shifts["repeated"] = True
        forward_pass(engine, own_rows, rows, factor, shifts)

    # Backward headroom
    for j in range(len(rows)):
        engine.scale(rows[j], rows[j], 1, 0, shifts["rs"])

    # Backward
    lower = factor.lower
    for j in reversed(range(len(rows))):
        engine.scale(rows[j], rows[j], factor.y[j], 0, shifts["bs"][j])
        for i in range(j):
            engine.update(rows[j], rows[i], lower[j][i][0], -lower[j][i][1], shifts["bu"])
    return shifts


# ----------------------------------------------------------------------------
# Weight forming
# ----------------------------------------------------------------------------

def quant_shift(power):
    return max(0, ceil_half(bitlen(power) - 22))


def power_sweep(engine, rows):
    power_max = 0
    for index, row in enumerate(rows):
        power_max = engine.power(row, first=(index == 0))
    return power_max


def common_factor(pmax, dl_power_limit):
    if pmax <= dl_power_limit << 18:
        return 1 << 16
    y_limit, k_limit = rsqrt(dl_power_limit)
    y_peak, k_peak = rsqrt(pmax)
    s2 = (dl_power_limit * y_limit) >> (k_limit + 8)
    return min(rnd(s2 * y_peak, k_peak - 1), 1 << 16)


def downlink_weights(engine, rows):
    """Per-layer and common power normalization, then 12-bit quantization."""
    layer_power = []
    for row in rows:
        power, _ = engine.dot(row, row)
        layer_power.append(power)
        if power == 0:
            engine.scale(row, row, 0, 0, 0)
        else:
            y, k = rsqrt(power)
            engine.scale(row, row, y, 0, k)
    return layer_power


def downlink_finish(engine, rows, dl_power_limit):
    pmax = power_sweep(engine, rows)
    cb = common_factor(pmax, dl_power_limit)
    for row in rows:
        engine.scale(row, row, cb, 0, 16)
    qd = quant_shift(min(pmax, dl_power_limit << 18))
    mant_re = np.array([sat(rnd(engine.re[row], qd), WEIGHT_W) for row in rows])
    mant_im = np.array([sat(-rnd(engine.im[row], qd), WEIGHT_W) for row in rows])
    return mant_re, mant_im, qd - 5, pmax, cb


def uplink_finish(engine, rows, own_rows, shifts, sh, group_exp, collapsed):
    gains = [engine.dot(row, own)[0] for row, own in zip(rows, own_rows)]

    # One exponent per layer, from the largest lane of its own row
    peaks = [engine.power(row, first=True) for row in rows]
    shifts_q = [quant_shift(peak) for peak in peaks]
    ul_exp = [sat(qu - shifts["fb"] - sh - group_exp + 11, EXP_W) for qu in shifts_q]
    mant_re = np.array([sat(rnd(engine.re[row], qu), WEIGHT_W)
                        for row, qu in zip(rows, shifts_q)])
    mant_im = np.array([sat(rnd(engine.im[row], qu), WEIGHT_W)
                        for row, qu in zip(rows, shifts_q)])

    gain_shift = shifts["fb"] + sh - 23
    gain, error = [], []
    for k, g_k in enumerate(gains):
        if collapsed[k]:
            gain.append(0)
            error.append(0)
            continue
        value = rnd(g_k, gain_shift) if gain_shift >= 0 else g_k << -gain_shift
        value = min(max(value, 0), GAIN_ONE)
        gain.append(value)
        error.append(GAIN_ONE - value)
    return mant_re, mant_im, ul_exp, gain, error, gains, peaks


# ----------------------------------------------------------------------------
# One group
# ----------------------------------------------------------------------------

@dataclass
class GroupResult:
    num_layer: int
    dl_re: np.ndarray
    dl_im: np.ndarray
    ul_re: np.ndarray
    ul_im: np.ndarray
    dl_exp: int
    ul_exp: list
    gain: list
    error: list
    collapsed: list
    pivot_hits: int
    solve_sat: int = 0
    alpha: int = 0
    sigma2: int = 0
    gram: list = None
    dl_factor: Factor = None
    ul_factor: Factor = None
    detail: dict = field(default_factory=dict)

    def collapsed_mask(self):
        return sum(1 << k for k, flag in enumerate(self.collapsed) if flag)

    def dl_float(self):
        """W as antennas by layers."""
        return ((self.dl_re + 1j * self.dl_im) * 2.0 ** (self.dl_exp - 11)).T

    def ul_float(self):
        """V as layers by antennas, each layer with its own exponent."""
        scale = 2.0 ** (np.asarray(self.ul_exp, dtype=float) - 11)
        return (self.ul_re + 1j * self.ul_im) * scale[:, np.newaxis]


def solve_group(own_re, own_im, dl_reg, ul_noise, group_exp, pivot_floor, dl_power_limit,
                cal=None):
    """Weights of one unmuted group from its normalized own rows, layer order.
    With an enabled calibration the downlink prescale takes its table."""
    own_re = np.asarray(own_re, dtype=np.int64)
    own_im = np.asarray(own_im, dtype=np.int64)
    num_layer, num_ant = own_re.shape
    engine = VectorEngine(num_ant)
    own_rows = [ROW_OWN0 + k for k in range(num_layer)]
    dl_rows = [ROW_DL + k for k in range(num_layer)]
    ul_rows = [ROW_UL + k for k in range(num_layer)]
    for k in range(num_layer):
        engine.load_row(own_rows[k], own_re[k], own_im[k])
    cal_row = None
    if cal is not None and cal.enable:
        cal_row = ROW_CAL + cal.row
        engine.load_row(cal_row, *cal_row_lanes(cal.table, num_ant))

    # Gram and terms
    entries = gram_upper(engine, own_rows)
    gram = gram_matrix(entries, num_layer)
    alpha = scale_term(int(dl_reg), group_exp)
    sigma2 = scale_term(int(ul_noise), group_exp)
    collapsed = [gram[k][k][0] == 0 for k in range(num_layer)]

    # Factors
    dl_factor = cholesky(gram, alpha, pivot_floor, collapsed)
    ul_factor = cholesky(gram, sigma2, pivot_floor, collapsed)

    # Solves, the uplink set with its row gains
    dl_shifts = solve_set(engine, own_rows, dl_rows, dl_factor, cal_row=cal_row)
    exponents = row_peak_exponents(engine, own_rows)
    ul_shifts = solve_set(engine, own_rows, ul_rows, ul_factor, exponents)

    # Weights
    layer_power = downlink_weights(engine, dl_rows)
    dl_re, dl_im, dl_exp, dl_pmax, cb = downlink_finish(engine, dl_rows, dl_power_limit)
    ul_re, ul_im, ul_exp, gain, error, raw_gain, ul_peaks = uplink_finish(
        engine, ul_rows, own_rows, ul_shifts, ul_factor.sh, group_exp, collapsed)

    # The error sigma^2 [(G + sigma^2 I)^-1]_kk is exactly zero without a noise
    # term. The engine reads the 32-bit descriptor field of the task.
    if int(ul_noise) & 0xFFFFFFFF == 0:
        error = [0] * len(error)

    return GroupResult(
        num_layer=num_layer,
        dl_re=dl_re, dl_im=dl_im, ul_re=ul_re, ul_im=ul_im,
        dl_exp=dl_exp, ul_exp=ul_exp, gain=gain, error=error,
        collapsed=collapsed, pivot_hits=dl_factor.hits + ul_factor.hits,
        solve_sat=engine.saturated, alpha=alpha, sigma2=sigma2, gram=gram,
        dl_factor=dl_factor, ul_factor=ul_factor,
        detail={"dl_shifts": dl_shifts, "ul_shifts": ul_shifts,
                "layer_power": layer_power, "dl_pmax": dl_pmax, "cb": cb,
                "ul_peaks": ul_peaks, "raw_gain": raw_gain})


# ----------------------------------------------------------------------------
# Weight store words and side entry
# ----------------------------------------------------------------------------

def weight_words(mant_re, mant_im):
    """Per layer, the N/16 weight words of 16 antennas, quarter 0 first."""
    words = []
    for layer in range(mant_re.shape[0]):
        layer_words = []
        for quarter in range(mant_re.shape[1] // 16):
            word = 0
            for lane in range(16):
                antenna = 16 * quarter + lane
                word |= (int(mant_re[layer, antenna]) & 0xFFF) << (24 * lane)
                word |= (int(mant_im[layer, antenna]) & 0xFFF) << (24 * lane + 12)
            layer_words.append(word)
        words.append(layer_words)
    return words


def unpack_weight_word(word):
    re = [to_signed(int(word) >> (24 * lane), 12) for lane in range(16)]
    im = [to_signed(int(word) >> (24 * lane + 12), 12) for lane in range(16)]
    return re, im


# ----------------------------------------------------------------------------
# Engine job
# ----------------------------------------------------------------------------

def active_users(own_mask):
    return [user for user in range(16) if own_mask >> user & 1]


@dataclass
class GroupWeights:
    """Everything one group writes into the weight store."""
    muted: bool
    own_mask: int
    layer_map: list
    dl_words: list
    ul_words: list
    dl_exp: int = 0
    ul_exp: list = field(default_factory=lambda: [0] * 16)
    collapsed: int = 0
    rank: int = 0
    gain: list = field(default_factory=lambda: [0] * 16)
    error: list = field(default_factory=lambda: [0] * 16)
    pivot_hits: int = 0
    solve_sat: int = 0
    basis_sat: int = 0
    group_exp: int = 0
    cal_enable: int = 0
    cal_count: int = 0
    result: GroupResult = None

    @property
    def lanes(self):
        return [self.layer_map[user] for user in active_users(self.own_mask)]

    def side(self):
        return {"muted": int(self.muted), "own_mask": self.own_mask,
                "layer_map": list(self.layer_map), "dl_exp": self.dl_exp & 0xFF,
                "ul_exp": [exponent & 0xFF for exponent in self.ul_exp],
                "collapsed": self.collapsed, "rank": self.rank,
                "cal_enable": self.cal_enable, "cal_count": self.cal_count}


def engine_group(own_mask, layer_map, dl_reg, ul_noise, rows, group_exp,
                 pivot_floor, dl_power_limit, muted=False, neighbor_rows=None,
                 rank_threshold=0x100, collapse_ratio=0x100, cal=None):
    """Weights of one job.

    rows maps own user u to its normalized (re, im) lanes, and neighbor_rows
    maps neighbor index n to its lanes (or lists them in ascending index order).
    cal is the Calibration of the bank, None for the reset binding.
    """
    cal = cal or Calibration()
    if muted:
        return GroupWeights(True, own_mask, list(layer_map), [], [],
                            cal_enable=int(cal.enable), cal_count=cal.count)
    users = active_users(own_mask)
    own_re = np.array([rows[user][0] for user in users], dtype=np.int64)
    own_im = np.array([rows[user][1] for user in users], dtype=np.int64)

    # Basis and projection, only with neighbor rows. The projection shifts the
    # own rows, and the solve takes the exponent of the shifted rows.
    nulled = None
    solve_exp = group_exp
    if neighbor_rows is not None and len(neighbor_rows):
        from . import nulling
        if not isinstance(neighbor_rows, dict):
            neighbor_rows = dict(enumerate(neighbor_rows))
        own_re, own_im, nulled = nulling.null_group(own_re, own_im, neighbor_rows,
                                                    rank_threshold, collapse_ratio)
        solve_exp = group_exp + nulled.exp_shift

    result = solve_group(own_re, own_im, dl_reg, ul_noise, solve_exp, pivot_floor,
                         dl_power_limit, cal)
    result.detail["nulling"] = nulled
    gain = result.gain + [0] * (16 - len(users))
    error = result.error + [0] * (16 - len(users))
    weights = GroupWeights(
        muted=False, own_mask=own_mask, layer_map=list(layer_map),
        dl_words=weight_words(result.dl_re, result.dl_im),
        ul_words=weight_words(result.ul_re, result.ul_im),
        dl_exp=result.dl_exp, ul_exp=list(result.ul_exp) + [0] * (16 - len(users)),
        collapsed=result.collapsed_mask(), gain=gain, error=error,
        pivot_hits=result.pivot_hits, solve_sat=result.solve_sat, group_exp=group_exp,
        cal_enable=int(cal.enable), cal_count=cal.count, result=result)
    if nulled is not None:
        weights.rank = nulled.rank
        weights.basis_sat = nulled.saturated
    return weights


# ----------------------------------------------------------------------------
# Apply array
# ----------------------------------------------------------------------------

def apply_scale(acc, exponent):
    """sat16(round(acc 2^(exponent - 11))), exponent signed."""
    shift = 11 - exponent
    if shift > 0:
        return sat(rnd(acc, shift), 16)

    # Clamp first so that a large left shift cannot overflow int64
    acc = np.clip(acc, -(1 << 16), 1 << 16)
    return sat(acc * (1 << min(-shift, 16)), 16)


def apply_downlink(w_re, w_im, dl_exp, x_re, x_im):
    """Antenna samples from layer samples (layer order), one subcarrier or many.

    w_re, w_im are layers by antennas mantissas, x_re, x_im layers by subcarriers.
    """
    w_re = np.asarray(w_re, dtype=np.int64)
    w_im = np.asarray(w_im, dtype=np.int64)
    acc_re = w_re.T @ x_re - w_im.T @ x_im
    acc_im = w_re.T @ x_im + w_im.T @ x_re
    return apply_scale(acc_re, dl_exp), apply_scale(acc_im, dl_exp)


def apply_uplink(v_re, v_im, ul_exp, s_re, s_im):
    """Layer samples from antenna samples (antennas by subcarriers), one exponent per layer."""
    v_re = np.asarray(v_re, dtype=np.int64)
    v_im = np.asarray(v_im, dtype=np.int64)
    acc_re = v_re @ s_re + v_im @ s_im
    acc_im = v_re @ s_im - v_im @ s_re
    exponents = np.broadcast_to(np.asarray(ul_exp), (v_re.shape[0],))
    out_re = np.array([apply_scale(acc_re[k], int(e)) for k, e in enumerate(exponents)])
    out_im = np.array([apply_scale(acc_im[k], int(e)) for k, e in enumerate(exponents)])
    return out_re, out_im


# ----------------------------------------------------------------------------
# SINR estimate
# ----------------------------------------------------------------------------

SINR_NONE = 0x80
SINR_MAX  = 127
SINR_TABLE = [int(np.floor(256 * np.log2(1 + (2 * m + 1) / 64) + 0.5)) for m in range(32)]


def sinr_log(value):
    position = bitlen(value) - 1
    fraction = ((value << (31 - position)) >> 26) & 0x1F
    return 256 * position + SINR_TABLE[fraction]


def sinr_code(gain_sum, error_sum):
    """8-bit SINR estimate in 0.5 dB units from the bank sums of one lane."""
    if gain_sum == 0:
        return SINR_NONE
    if error_sum == 0:
        return SINR_MAX
    difference = sinr_log(gain_sum) - sinr_log(error_sum)
    value = (1541 * difference + (1 << 15)) >> 16
    return min(max(value, -SINR_MAX), SINR_MAX) & 0xFF


def lane_sums(groups):
    """Gain and error sums of a bank by stream lane, and the lanes that carry
    more than one user.

    groups lists (own_mask, layer_map, gain, error) of the unmuted groups,
    with gain and error indexed by active layer.
    """
    gain_sum = [0] * 16
    error_sum = [0] * 16
    owner = [None] * 16
    mixed = [False] * 16
    for own_mask, layer_map, gain, error in groups:
        for k, user in enumerate(active_users(own_mask)):
            lane = layer_map[user]
            gain_sum[lane] = (gain_sum[lane] + gain[k]) & 0xFFFFFFFF
            error_sum[lane] = (error_sum[lane] + error[k]) & 0xFFFFFFFF
            if owner[lane] is None:
                owner[lane] = user
            elif owner[lane] != user:
                mixed[lane] = True
    return gain_sum, error_sum, mixed


def lane_codes(gain_sum, error_sum, mixed, lanes):
    """Codes of one symbol: lanes lists the lanes of its computed groups."""
    codes = [SINR_NONE] * 16
    for lane in set(lanes):
        if not mixed[lane]:
            codes[lane] = sinr_code(gain_sum[lane], error_sum[lane])
    return codes


def sinr_lanes(groups, symbol_groups):
    """Per stream lane SINR codes for a bank of scheduled groups.

    groups lists the GroupWeights of the bank, and symbol_groups the computed
    groups of the symbol (one GroupWeights, a list, or None), whose lanes
    report.
    """
    gain_sum, error_sum, mixed = lane_sums(
        [(weights.own_mask, weights.layer_map, weights.gain, weights.error)
         for weights in groups if weights is not None and not weights.muted])
    if symbol_groups is None:
        symbol_groups = []
    elif not isinstance(symbol_groups, (list, tuple)):
        symbol_groups = [symbol_groups]
    lanes = [lane for weights in symbol_groups for lane in weights.lanes]
    return lane_codes(gain_sum, error_sum, mixed, lanes)
