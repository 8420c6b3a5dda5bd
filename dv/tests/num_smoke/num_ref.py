# ============================================================================
# num_ref.py
# Integer formulas shared by the numerics smoke tests
# ============================================================================

import math

Y_MAX = (1 << 17) - 1


def bitlen(value):
    return int(value).bit_length()


def rnd(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sats(value, width):
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, value))


def seed(index):
    """round(2^16 sqrt(512 / (index + 0.5))), half up, exact."""
    # floor(sqrt(floor(q))) equals floor(sqrt(q)) for a rational q
    root = math.isqrt((4 << 42) // (2 * index + 1))
    return (root + 1) // 2


SEEDS = {index: seed(index) for index in range(128, 512)}


def rsqrt(x):
    """Mantissa y (Q1.16) and exponent k with 1/sqrt(x) ~ y 2^(-16-k)."""
    if x == 0:
        return Y_MAX, 0
    length = bitlen(x)
    k = (length + (length & 1)) // 2
    m = x << (17 - 2 * k) if 2 * k <= 17 else x >> (2 * k - 17)
    y0 = SEEDS[m >> 8]
    u = (m * y0) >> 16
    p = (u * y0) >> 17
    t = 3 * (1 << 16) - p
    return min((y0 * t + (1 << 16)) >> 17, Y_MAX), k


def block_shift(diag_max):
    length = bitlen(diag_max)
    return length + (length & 1) - 34


def cholesky(gram, reg, pivot_floor):
    """Integer factor of one set. gram[k][j] = (re, im) for k <= j."""
    size = len(gram)
    diag_max = max(gram[k][k][0] for k in range(size)) + reg
    sh = block_shift(diag_max)

    def norm(value):
        return value >> sh if sh >= 0 else value << -sh

    lower = {}
    for k in range(size):
        for j in range(k, size):
            re, im = gram[k][j]
            if k == j:
                re += reg
            # lower entry (j, k) is the conjugate of the normalized upper one
            lower[(j, k)] = (norm(re), -norm(im))
    floor = max(pivot_floor, 1)
    factor = {}
    recip = []
    hits = 0
    for j in range(size):
        pivot = lower[(j, j)][0] - sum(factor[(j, m)][0] ** 2 + factor[(j, m)][1] ** 2
                                       for m in range(j))
        if pivot < floor:
            pivot = floor
            hits += 1
        y, k = rsqrt(pivot)
        recip.append((y, k))
        for i in range(j + 1, size):
            s_re = lower[(i, j)][0] - sum(factor[(i, m)][0] * factor[(j, m)][0]
                                          + factor[(i, m)][1] * factor[(j, m)][1]
                                          for m in range(j))
            s_im = lower[(i, j)][1] - sum(factor[(i, m)][1] * factor[(j, m)][0]
                                          - factor[(i, m)][0] * factor[(j, m)][1]
                                          for m in range(j))
            factor[(i, j)] = tuple(sats(rnd(sats(rnd(s, k), 18) * y, 16), 18)
                                   for s in (s_re, s_im))
    return {"sh": sh, "factor": factor, "recip": recip, "hits": hits}


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def quant_shift(peak):
    length = bitlen(peak)
    return (length - 21) >> 1 if length > 22 else 0


def complex_product(coef, value):
    return (coef[0] * value[0] - coef[1] * value[1], coef[0] * value[1] + coef[1] * value[0])


class Rows:
    """Row file with the operation semantics of the Numerics Specification."""

    def __init__(self):
        self.rows = {}

    def scale(self, row_a, row_b, coef, shift):
        self.rows[row_b] = [tuple(sat(rnd(part, shift), 18) for part in complex_product(coef, lane))
                            for lane in self.rows[row_a]]

    def update(self, row_a, row_b, coef, shift):
        self.rows[row_b] = [tuple(sat(old - rnd(part, shift), 18)
                                  for old, part in zip(lane_b, complex_product(coef, lane_a)))
                            for lane_a, lane_b in zip(self.rows[row_a], self.rows[row_b])]

    def dot(self, row_a, row_b):
        re = sum(a[0] * b[0] + a[1] * b[1] for a, b in zip(self.rows[row_a], self.rows[row_b]))
        im = sum(a[1] * b[0] - a[0] * b[1] for a, b in zip(self.rows[row_a], self.rows[row_b]))
        return re, im

    def power_max(self, rows):
        total = [0] * len(self.rows[rows[0]])
        for row in rows:
            total = [acc + lane[0] ** 2 + lane[1] ** 2 for acc, lane in zip(total, self.rows[row])]
        return max(total)


def scale_term(term, group_exp):
    shift = -2 * group_exp
    value = term << shift if shift >= 0 else rnd(term, -shift)
    return min(value, (1 << 47) - 1)


def solve_group(rows, group_exp, dl_reg, ul_noise, pivot_floor, power_limit):
    """Weights, exponents and gains of one group from its own rows h."""
    size = len(rows)
    file = Rows()
    for k in range(size):
        file.rows[("own", k)] = list(rows[k])
    gram = [[file.dot(("own", k), ("own", j)) if j >= k else None for j in range(size)]
            for k in range(size)]
    collapsed = [gram[k][k][0] == 0 for k in range(size)]
    result = {"collapsed": collapsed, "hits": 0}
    terms = {"dl": scale_term(dl_reg, group_exp), "ul": scale_term(ul_noise, group_exp)}
    for name in ("dl", "ul"):
        factor = cholesky(gram, terms[name], pivot_floor)
        result["hits"] += factor["hits"]
        sh = factor["sh"]
        kmin = min([factor["recip"][k][1] for k in range(size) if not collapsed[k]], default=17)
        work = [(name, k) for k in range(size)]
        for k in range(size):
            file.rows[work[k]] = list(rows[k])
        for j in range(size):
            y, k = factor["recip"][j]
            file.scale(work[j], work[j], (y, 0), max(k + sh // 2, 0))
            for i in range(j + 1, size):
                file.update(work[j], work[i], factor["factor"][(i, j)], 16 - sh // 2)
        base = max(14 + kmin, 16)
        for j in reversed(range(size)):
            y, k = factor["recip"][j]
            file.scale(work[j], work[j], (y, 0), 32 + k - base)
            for i in reversed(range(j)):
                re, im = factor["factor"][(j, i)]
                file.update(work[j], work[i], (re, -im), base - 16)
        result[name + "_row_exp"] = base + sh // 2

    # Downlink
    work = [("dl", k) for k in range(size)]
    for k in range(size):
        power = file.dot(work[k], work[k])[0]
        if power == 0:
            file.scale(work[k], work[k], (0, 0), 0)
        else:
            y, shift = rsqrt(power)
            file.scale(work[k], work[k], (y, 0), shift)
    peak = file.power_max(work)
    limit = power_limit << 18
    if peak <= limit:
        beta = 1 << 16
    else:
        y_limit, k_limit = rsqrt(power_limit)
        root = (power_limit * y_limit) >> (k_limit + 8)
        y_peak, k_peak = rsqrt(peak)
        beta = min(rnd(root * y_peak, k_peak - 1), 1 << 16)
    for k in range(size):
        file.scale(work[k], work[k], (beta, 0), 16)
    dl_shift = quant_shift(min(peak, limit))
    result["dl_exp"] = dl_shift - 5
    result["dl"] = [[(sat(rnd(lane[0], dl_shift), 12), sat(-rnd(lane[1], dl_shift), 12))
                     for lane in file.rows[work[k]]] for k in range(size)]

    # Uplink
    work = [("ul", k) for k in range(size)]
    dots = [file.dot(work[k], ("own", k))[0] for k in range(size)]
    peak = file.power_max(work)
    ul_shift = quant_shift(peak)
    row_exp = result["ul_row_exp"]
    result["ul_exp"] = max(-128, min(127, ul_shift - row_exp - group_exp + 11))
    result["ul"] = [[(sat(rnd(lane[0], ul_shift), 12), sat(rnd(lane[1], ul_shift), 12))
                     for lane in file.rows[work[k]]] for k in range(size)]
    gain_shift = row_exp - 23
    gains = []
    for k in range(size):
        value = rnd(dots[k], gain_shift) if gain_shift >= 0 else dots[k] << -gain_shift
        gains.append(0 if collapsed[k] else max(0, min(1 << 23, value)))
    result["gain"] = gains
    result["error"] = [0 if collapsed[k] else (1 << 23) - gains[k] for k in range(size)]
    return result
