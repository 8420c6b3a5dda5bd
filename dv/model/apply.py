# ============================================================================
# apply.py
# Transaction model of the apply array
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from .control import (DL, UL, ERR_PORT_MISMATCH, ERR_SYMBOL_LENGTH, ERR_WATCHDOG,
                      ErrorEvent)

GROUP_SC     = 48
NUM_LANE     = 16
WS_ANT_WORD  = 16
SAMPLE_MAX   = (1 << 15) - 1
SAMPLE_MIN   = -(1 << 15)
SINR_NONE    = 0x80
SINR_SCALE   = 1541
SINR_LIMIT   = 127
SYMBOL_START = 1 << 8

# Right shifts this long round every 40-bit sum to zero, and any left shift of
# 16 or more saturates every nonzero sum, so both are cut short to stay in int64
SHIFT_ZERO   = 48
SHIFT_SAT    = 20


# ----------------------------------------------------------------------------
# Arithmetic
# ----------------------------------------------------------------------------

def scale(total, exponent):
    """sat16(round(total 2^(exponent - 11))) per element, and the saturated flags."""
    total = np.asarray(total, dtype=np.int64)
    shift = 11 - int(exponent)
    if shift >= SHIFT_ZERO:
        value = np.zeros_like(total)
    elif shift > 0:
        value = (total + (1 << (shift - 1))) >> shift
    else:
        value = total << min(-shift, SHIFT_SAT)
    clamped = np.clip(value, SAMPLE_MIN, SAMPLE_MAX)
    return clamped, clamped != value


def precode(w_re, w_im, exponent, x_re, x_im):
    """Antenna samples y[a] from the layer samples x[k] of one subcarrier."""
    s_re = w_re.T @ x_re - w_im.T @ x_im
    s_im = w_re.T @ x_im + w_im.T @ x_re
    y_re, sat_re = scale(s_re, exponent)
    y_im, sat_im = scale(s_im, exponent)
    return y_re, y_im, sat_re | sat_im


def combine(v_re, v_im, exponent, s_re, s_im):
    """Layer samples z[k] from the antenna samples s[a], with conj(v).

    exponent is one value for every layer or a list with one per layer.
    """
    t_re = v_re @ s_re + v_im @ s_im
    t_im = v_re @ s_im - v_im @ s_re
    if np.ndim(exponent) == 0:
        z_re, sat_re = scale(t_re, exponent)
        z_im, sat_im = scale(t_im, exponent)
        return z_re, z_im, sat_re | sat_im
    parts = [scale(t_re[k], exponent[k]) + scale(t_im[k], exponent[k])
             for k in range(len(t_re))]
    z_re = np.array([part[0] for part in parts], dtype=np.int64)
    z_im = np.array([part[2] for part in parts], dtype=np.int64)
    saturated = np.array([part[1] | part[3] for part in parts], dtype=bool)
    return z_re, z_im, saturated


SINR_TABLE = [int(np.floor(256 * np.log2(1 + (2 * m + 1) / 64) + 0.5)) for m in range(32)]


def sinr_log(value):
    position = int(value).bit_length() - 1
    fraction = ((int(value) << (31 - position)) >> 26) & 0x1F
    return 256 * position + SINR_TABLE[fraction]


def sinr_code(gain_sum, error_sum):
    """No estimate without gain, the largest code without error."""
    if gain_sum == 0:
        return SINR_NONE
    if error_sum == 0:
        return SINR_LIMIT
    difference = sinr_log(gain_sum) - sinr_log(error_sum)
    value = (SINR_SCALE * difference + (1 << 15)) >> 16
    return max(-SINR_LIMIT, min(SINR_LIMIT, value)) & 0xFF


# ----------------------------------------------------------------------------
# Bank image
# ----------------------------------------------------------------------------

def active_users(own_mask):
    return [user for user in range(NUM_LANE) if own_mask >> user & 1]


@dataclass
class GroupEntry:
    """Side entry and both weight sets of one scheduled group.

    ``weights[direction]`` holds (re, im) arrays of active layers by antennas.
    """

    own_mask: int
    layer_map: list
    dl_exp: int
    ul_exp: object
    weights: dict
    muted: bool = False
    collapsed: int = 0
    rank: int = 0
    words: dict = field(default_factory=dict, repr=False)

    @property
    def users(self):
        return active_users(self.own_mask)

    @property
    def lanes(self):
        return [self.layer_map[user] for user in self.users]

    @property
    def computed(self):
        return not self.muted and self.own_mask != 0

    def exponent(self, direction):
        """The downlink exponent, or the uplink exponents of the active layers."""
        if direction == DL:
            return self.dl_exp
        if np.ndim(self.ul_exp) == 0:
            return self.ul_exp
        return [int(value) for value in self.ul_exp[:len(self.users)]]

    def word(self, direction, layer, quarter):
        key = (direction, layer, quarter)
        if key not in self.words:
            re, im = self.weights[direction]
            word = 0
            for lane in range(WS_ANT_WORD):
                antenna = WS_ANT_WORD * quarter + lane
                word |= (int(re[layer, antenna]) & 0xFFF) << (24 * lane)
                word |= (int(im[layer, antenna]) & 0xFFF) << (24 * lane + 12)
            self.words[key] = word
        return self.words[key]


class BankImage:
    """Groups of one weight store bank and its uplink gain and error sums by
    stream lane, with the lanes that two users share."""

    def __init__(self):
        self.groups = {}
        self.gain_sum = [0] * NUM_LANE
        self.error_sum = [0] * NUM_LANE
        self.mixed = [False] * NUM_LANE

    def entry(self, group):
        return self.groups.get(group)


def random_entry(rng, num_ant, own_mask, layer_map, dl_exp, ul_exp, muted=False,
                 weight_max=2047):
    layers = len(active_users(own_mask))
    weights = {}
    for direction in (DL, UL):
        shape = (layers, num_ant)
        weights[direction] = (rng.integers(-weight_max - 1, weight_max + 1, size=shape),
                              rng.integers(-weight_max - 1, weight_max + 1, size=shape))
    return GroupEntry(own_mask=own_mask, layer_map=list(layer_map), dl_exp=dl_exp,
                      ul_exp=ul_exp, weights=weights, muted=muted)


# ----------------------------------------------------------------------------
# Stream records
# ----------------------------------------------------------------------------

@dataclass(frozen=True)
class Answer:
    """Sequencer answer to one symbol request."""

    bank_valid: bool = True
    bank: int = 0
    stale: bool = False

    @property
    def served(self):
        return self.bank_valid and not self.stale


@dataclass
class InBeat:
    """One subcarrier offered on a stream.

    ``user`` and ``last`` hold one value per port (one for the downlink).
    ``answer`` is what the sequencer will say if this beat opens a symbol.
    """

    re: np.ndarray
    im: np.ndarray
    user: list
    last: list
    answer: Answer = None

    @property
    def start(self):
        return bool(self.user[0] & SYMBOL_START)

    @property
    def mismatch(self):
        return len(set(self.user)) > 1 or len(set(self.last)) > 1


@dataclass
class OutBeat:
    re: np.ndarray
    im: np.ndarray
    user: int
    last: bool
    saturated: list
    symbol: int
    position: int
    sinr: list = None


@dataclass
class SymbolRecord:
    slot: int
    length: int
    answer: Answer
    reads: list = field(default_factory=list)
    side_reads: list = field(default_factory=list)
    visited: set = field(default_factory=set)
    sinr: list = None


# ----------------------------------------------------------------------------
# One stream: framing, zero rules, arithmetic and reads
# ----------------------------------------------------------------------------

class StreamModel:
    def __init__(self, direction, num_ant, banks, num_group=68):
        self.direction = direction
        self.num_ant = num_ant
        self.banks = banks
        self.num_group = num_group
        self.outputs = []
        self.errors = []
        self.symbols = []
        self.open = False
        self.position = 0
        self.length = 0

    @property
    def width(self):
        return self.num_ant if self.direction == DL else NUM_LANE

    def symbol_length(self, group_active):
        return GROUP_SC * min(max(group_active, 1), self.num_group)

    def _error(self, code, position):
        self.errors.append(ErrorEvent(code, self.symbols[-1].slot, position // GROUP_SC))

    def _zero(self):
        return np.zeros(self.width, dtype=np.int64)

    def _emit(self, re, im, user, last, saturated):
        record = self.symbols[-1]
        beat = OutBeat(re, im, user, last, saturated, len(self.symbols) - 1, self.position)
        self.outputs.append(beat)
        self.position += 1
        if last:
            self._close()
            if self.direction == UL:
                beat.sinr = record.sinr

    def _close(self):
        self.open = False
        record = self.symbols[-1]
        if self.direction == UL:
            record.sinr = self._sinr(record)

    def _open(self, beat, group_active):
        answer = beat.answer or Answer(bank_valid=False)
        record = SymbolRecord(slot=beat.user[0] & 0xFF,
                              length=self.symbol_length(group_active), answer=answer)
        self.symbols.append(record)
        self.open = True
        self.position = 0
        self.length = record.length
        if answer.served:
            bank = self.banks[answer.bank]
            for group in range(record.length // GROUP_SC):
                record.side_reads.append((answer.bank, group))
                entry = bank.entry(group)
                if entry is None or not entry.computed:
                    continue
                for layer in range(len(entry.users)):
                    for quarter in range(self.num_ant // WS_ANT_WORD):
                        record.reads.append((answer.bank, self.direction, group, layer,
                                             quarter))

    def _complete(self):
        """Zero beats from the current position to the end of the symbol."""
        slot = self.symbols[-1].slot
        while self.open:
            last = self.position == self.length - 1
            self._emit(self._zero(), self._zero(), slot, last, self._no_saturation())

    def _no_saturation(self):
        count = self.num_ant // 8 if self.direction == DL else NUM_LANE
        return [False] * count

    def _entry(self, position):
        answer = self.symbols[-1].answer
        if not answer.served:
            return None
        entry = self.banks[answer.bank].entry(position // GROUP_SC)
        if entry is None or not entry.computed:
            return None
        return entry

    def _compute(self, beat):
        entry = self._entry(self.position)
        if entry is None or beat.mismatch:
            return self._zero(), self._zero(), self._no_saturation()
        w_re, w_im = entry.weights[self.direction]
        exponent = entry.exponent(self.direction)
        if self.direction == DL:
            lanes = entry.lanes
            re, im, sat = precode(w_re, w_im, exponent, beat.re[lanes], beat.im[lanes])
            ports = [bool(sat[8 * port:8 * port + 8].any()) for port in range(self.num_ant // 8)]
            return re, im, ports
        z_re, z_im, z_sat = combine(w_re, w_im, exponent, beat.re, beat.im)
        re, im = self._zero(), self._zero()
        sat = [False] * NUM_LANE
        for layer, lane in enumerate(entry.lanes):
            re[lane], im[lane], sat[lane] = z_re[layer], z_im[layer], bool(z_sat[layer])
        return re, im, sat

    def _sinr(self, record):
        codes = [SINR_NONE] * NUM_LANE
        if not record.answer.served:
            return codes
        bank = self.banks[record.answer.bank]
        lanes = set()
        for group in range(record.length // GROUP_SC):
            entry = bank.entry(group)
            if entry is not None and entry.computed:
                lanes.update(entry.lanes)
        for lane in lanes:
            if not bank.mixed[lane]:
                codes[lane] = sinr_code(bank.gain_sum[lane], bank.error_sum[lane])
        return codes

    # ---- inputs ------------------------------------------------------------

    def expire(self):
        """Watchdog expiry before the next beat."""
        if self.open:
            self._error(ERR_WATCHDOG, self.position)
            self._complete()

    def feed(self, beat, group_active):
        if beat.start:
            if self.open:
                self._error(ERR_SYMBOL_LENGTH, self.position)
                self._complete()
            self._open(beat, group_active)
        elif not self.open:
            return
        position = self.position
        self.symbols[-1].visited.add(position // GROUP_SC)
        re, im, sat = self._compute(beat)
        if beat.mismatch:
            self._error(ERR_PORT_MISMATCH, position)
        last = bool(beat.last[0])
        if position == self.length - 1:
            if not last:
                self._error(ERR_SYMBOL_LENGTH, position)
            self._emit(re, im, beat.user[0], True, sat)
        elif last:
            self._error(ERR_SYMBOL_LENGTH, position)
            self._emit(re, im, beat.user[0], False, sat)
            self._complete()
        else:
            self._emit(re, im, beat.user[0], False, sat)


class ApplyModel:
    """Both streams of the apply array over one bank image pair."""

    def __init__(self, num_ant, banks, num_group=68):
        self.banks = banks
        self.streams = {direction: StreamModel(direction, num_ant, banks, num_group)
                        for direction in (DL, UL)}

    def __getitem__(self, direction):
        return self.streams[direction]


# ----------------------------------------------------------------------------
# Expected counters
# ----------------------------------------------------------------------------

def saturation_counts(outputs, count):
    totals = [0] * count
    for beat in outputs:
        for index, flag in enumerate(beat.saturated):
            totals[index] += int(flag)
    return totals

