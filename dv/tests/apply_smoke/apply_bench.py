# ============================================================================
# apply_bench.py
# Apply array bench, sequencer and weight store stand-ins, NumPy reference
# ============================================================================

import collections
import math
import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

DL = 0
UL = 1

SUBCARRIERS = 48
NUM_LANE = 16
READ_LATENCY = 2
SYM_LATENCY = 2

ERR_SYMBOL_LENGTH = 6
ERR_PORT_MISMATCH = 7
ERR_WATCHDOG = 10

NO_ESTIMATE = 0x80

# ----------------------------------------------------------------------------
# Packing, most significant field first
# ----------------------------------------------------------------------------

CTRL_FIELDS = [("enable", 1), ("num_group_active", 7), ("rank_threshold", 16),
               ("collapse_ratio", 16), ("pivot_floor", 32), ("dl_power_limit", 16),
               ("watchdog_limit", 24)]
SYM_REQ_FIELDS = [("valid", 1), ("dir", 1), ("slot", 8)]
SYM_RSP_FIELDS = [("ready", 1), ("valid", 1), ("bank_valid", 1), ("bank", 1), ("stale", 1)]
SYM_END_FIELDS = [("valid", 1), ("dir", 1)]
WS_REQ_FIELDS = [("valid", 1), ("bank", 1), ("dir", 1), ("group", 7), ("layer", 4),
                 ("quarter", 2)]
SIDE_REQ_FIELDS = [("valid", 1), ("bank", 1), ("group", 7)]
SIDE_RSP_FIELDS = [("valid", 1), ("scheduled", 1), ("muted", 1), ("own_mask", 16),
                   ("layer_map", 64), ("dl_exp", 8), ("ul_exp", 128), ("collapsed", 16),
                   ("rank", 4)]
STATUS_FIELDS = [("err_valid", 1), ("err_code", 4), ("err_slot", 8), ("err_group", 7),
                 ("sat_ant", 8), ("sat_layer", 16), ("sinr_valid", 1), ("sinr", 128)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_samples(re, im):
    """Complex samples, real part in the low 16 bits of each 32-bit lane."""
    word = 0
    for lane in reversed(range(len(re))):
        word = (word << 32) | ((int(im[lane]) & 0xFFFF) << 16) | (int(re[lane]) & 0xFFFF)
    return word


def unpack_samples(word, lanes):
    re = np.zeros(lanes, dtype=np.int64)
    im = np.zeros(lanes, dtype=np.int64)
    for lane in range(lanes):
        re[lane] = signed(word >> (32 * lane), 16)
        im[lane] = signed(word >> (32 * lane + 16), 16)
    return re, im


# ----------------------------------------------------------------------------
# Reference, written from the Interface Specification, section 7
# ----------------------------------------------------------------------------

def scale(total, exponent):
    """sat16(floor(total * 2^(exponent - 11) + 1/2)) and whether it saturated."""
    shift = 11 - exponent
    if shift > 0:
        value = (int(total) + (1 << (shift - 1))) >> shift
    else:
        value = int(total) << (-shift)
    clamped = max(-32768, min(32767, value))
    return clamped, clamped != value


def active_users(mask):
    return [u for u in range(16) if (mask >> u) & 1]


def log2_fixed(value):
    exponent = value.bit_length() - 1
    normalized = (value << (31 - exponent)) & 0xFFFFFFFF
    index = (normalized >> 26) & 31
    table = math.floor(256 * math.log2(1 + (2 * index + 1) / 64) + 0.5)
    return exponent * 256 + table


def sinr_code(gain, error):
    if gain == 0 or error == 0:
        return NO_ESTIMATE
    diff = log2_fixed(gain) - log2_fixed(error)
    value = (diff * 1541 + (1 << 15)) >> 16
    value = max(-127, min(127, value))
    return value & 0xFF


class Group:
    """Side entry and weights of one group in one bank."""

    def __init__(self, rng, num_ant, own_mask, layer_map, dl_exp, ul_exp,
                 scheduled=True, muted=False, weight_max=2047):
        self.scheduled = scheduled
        self.muted = muted
        self.own_mask = int(own_mask)
        self.layer_map = [int(lane) for lane in layer_map]
        self.dl_exp = int(dl_exp)
        self.ul_exp = int(ul_exp)
        layers = len(active_users(own_mask))
        shape = (2, layers, num_ant)
        # weights[dir][k][a] as (re, im) integer arrays
        self.re = rng.integers(-weight_max - 1, weight_max + 1, size=shape)
        self.im = rng.integers(-weight_max - 1, weight_max + 1, size=shape)

    @property
    def live(self):
        return self.scheduled and not self.muted

    def lanes(self):
        """Stream lane of every active layer k."""
        return [self.layer_map[u] for u in active_users(self.own_mask)]

    def word(self, direction, layer, quarter):
        word = 0
        for j in reversed(range(16)):
            a = 16 * quarter + j
            re = int(self.re[direction, layer, a]) & 0xFFF
            im = int(self.im[direction, layer, a]) & 0xFFF
            word = (word << 24) | (im << 12) | re
        return word

    def side(self):
        layer_map = 0
        for u in reversed(range(16)):
            layer_map = (layer_map << 4) | self.layer_map[u]
        return dict(valid=1, scheduled=int(self.scheduled), muted=int(self.muted),
                    own_mask=self.own_mask, layer_map=layer_map, dl_exp=self.dl_exp,
                    ul_exp=sum((self.ul_exp & 0xFF) << (8 * k) for k in range(16)))

    def downlink(self, x_re, x_im):
        """Antenna outputs and saturation flags for one layer subcarrier."""
        lanes = self.lanes()
        w_re = self.re[DL]
        w_im = self.im[DL]
        xr = x_re[lanes]
        xi = x_im[lanes]
        total_re = (w_re * xr[:, None] - w_im * xi[:, None]).sum(axis=0)
        total_im = (w_re * xi[:, None] + w_im * xr[:, None]).sum(axis=0)
        return self._scale(total_re, total_im, self.dl_exp)

    def uplink(self, s_re, s_im):
        """Per-layer outputs and saturation flags for one antenna subcarrier."""
        v_re = self.re[UL]
        v_im = self.im[UL]
        total_re = (v_re * s_re[None, :] + v_im * s_im[None, :]).sum(axis=1)
        total_im = (v_re * s_im[None, :] - v_im * s_re[None, :]).sum(axis=1)
        return self._scale(total_re, total_im, self.ul_exp)

    @staticmethod
    def _scale(total_re, total_im, exponent):
        count = len(total_re)
        re = np.zeros(count, dtype=np.int64)
        im = np.zeros(count, dtype=np.int64)
        sat = np.zeros(count, dtype=bool)
        for i in range(count):
            re[i], sat_re = scale(total_re[i], exponent)
            im[i], sat_im = scale(total_im[i], exponent)
            sat[i] = sat_re or sat_im
        return re, im, sat


class Bank:
    def __init__(self):
        self.groups = {}
        self.gain = [0] * 16
        self.error = [0] * 16


class Symbol:
    """One symbol on one stream, as sent and as expected.

    Faults: early_last (index carrying an early tlast, the rest is not sent),
    truncate (beats sent, without tlast), late (extra beats after the length,
    tlast on the last one), stall ((index, cycles) pause before a beat) and
    mismatch (index whose last antenna port disagrees on tuser).
    """

    def __init__(self, direction, slot, samples_re, samples_im, serve=(1, 0, 0)):
        self.direction = direction
        self.slot = slot
        self.re = samples_re
        self.im = samples_im
        self.length = len(samples_re)
        self.serve = serve
        self.faults = {}
        self.watchdog = None

    @property
    def sent(self):
        if "early_last" in self.faults:
            return self.faults["early_last"] + 1
        if "truncate" in self.faults:
            return self.faults["truncate"]
        return self.length + self.faults.get("late", 0)

    @property
    def fill_from(self):
        """First subcarrier completed with zeros, or None."""
        if "early_last" in self.faults:
            return self.faults["early_last"] + 1
        if "truncate" in self.faults:
            return self.faults["truncate"]
        if "stall" in self.faults and self.watchdog:
            return self.faults["stall"][0]
        return None

    def zero(self, index):
        fill = self.fill_from
        return (fill is not None and index >= fill) or index == self.faults.get("mismatch")


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, num_ant, num_col, seed=1):
        self.dut = dut
        self.num_ant = num_ant
        self.num_col = num_col
        self.ports = num_ant // 8
        self.rng = np.random.default_rng(seed)
        self.random = random.Random(seed)
        self.banks = [Bank(), Bank()]
        self.cycle = 0
        self.num_group = 68
        self.watchdog = 0
        self.schedule = collections.defaultdict(dict)
        self.streams = {DL: collections.deque(), UL: collections.deque()}
        self.current = {DL: None, UL: None}
        self.ready_after = {DL: 0, UL: 0}
        self.pace = {DL: 1, UL: 1}
        self.out_ready_prob = 1.0
        self.sym_requests = []
        self.sym_ends = collections.Counter()
        self.ws_reads = []
        self.side_reads = []
        self.errors = []
        self.sat_ant = collections.Counter()
        self.sat_lane = collections.Counter()
        self.sinr_reports = []
        self.ant_beats = [[] for _ in range(self.ports)]
        self.layer_beats = []
        self.running = True
        self.last_in = {DL: [], UL: []}
        self.enable_trace = []
        self.count_enables = False
        self.first_input = {DL: None, UL: None}
        self.sent = {DL: [], UL: []}

    # ------------------------------------------------------------------
    # Setup
    # ------------------------------------------------------------------

    def ctrl(self):
        return pack(CTRL_FIELDS, dict(enable=1, num_group_active=self.num_group,
                                      watchdog_limit=self.watchdog))

    def gain_sums(self):
        word = 0
        for bank in reversed(self.banks):
            sums = 0
            for k in reversed(range(16)):
                sums = (sums << 32) | bank.gain[k]
            for k in reversed(range(16)):
                sums = (sums << 32) | bank.error[k]
            word = (word << 1024) | sums
        return word

    async def start(self, clock=True, reset_check=False):
        """Reset and start the bench. With reset_check, a symbol start offered
        in the first cycle after the release must not be taken."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.ctrl_i.value = self.ctrl()
        dut.s_layer_tvalid.value = 0
        dut.s_layer_tdata.value = 0
        dut.s_layer_tuser.value = 0
        dut.s_layer_tlast.value = 0
        dut.s_ant_tvalid.value = 0
        dut.s_ant_tdata.value = 0
        dut.s_ant_tuser.value = 0
        dut.s_ant_tlast.value = 0
        dut.m_layer_tready.value = 0
        dut.m_ant_tready.value = 0
        dut.sym_rsp_i.value = 0
        dut.ws_rd_rsp_i.value = 0
        dut.side_rd_rsp_i.value = 0
        dut.gain_sum_i.value = self.gain_sums()
        if clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.check_quiet()
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        if reset_check:
            dut.s_layer_tvalid.value = 1
            dut.s_layer_tuser.value = 1 << 8
            dut.s_ant_tvalid.value = (1 << self.ports) - 1
            dut.s_ant_tuser.value = sum((1 << 8) << (16 * p) for p in range(self.ports))
            await ReadOnly()
            self.check_quiet()
            await RisingEdge(dut.clk)
            dut.s_layer_tvalid.value = 0
            dut.s_ant_tvalid.value = 0
        cocotb.start_soon(self.loop())

    def check_quiet(self):
        """No port takes or offers a beat."""
        dut = self.dut
        assert int(dut.s_layer_tready.value) == 0, "s_layer_tready during reset"
        assert int(dut.s_ant_tready.value) == 0, "s_ant_tready during reset"
        assert int(dut.m_ant_tvalid.value) == 0, "m_ant_tvalid during reset"
        assert int(dut.m_layer_tvalid.value) == 0, "m_layer_tvalid during reset"

    def make_symbol(self, direction, slot, serve=(1, 0, 0), amplitude=32767, extra=0):
        lanes = NUM_LANE if direction == DL else self.num_ant
        count = self.num_group * SUBCARRIERS + extra
        re = self.rng.integers(-amplitude - 1, amplitude + 1, size=(count, lanes))
        im = self.rng.integers(-amplitude - 1, amplitude + 1, size=(count, lanes))
        return Symbol(direction, slot, re, im, serve)

    def send(self, symbol):
        symbol.watchdog = self.watchdog
        if "late" in symbol.faults:
            symbol.length -= symbol.faults["late"]
        self.streams[symbol.direction].append(symbol)
        self.sent[symbol.direction].append(symbol)

    # ------------------------------------------------------------------
    # Per-cycle loop: drive after the edge, sample when settled
    # ------------------------------------------------------------------

    def next_beat(self, direction):
        """(data, user, last, mismatch) of the beat to offer, or None."""
        state = self.current[direction]
        if state is None:
            if not self.streams[direction]:
                return None
            symbol = self.streams[direction][0]
            state = self.current[direction] = dict(symbol=symbol, index=0)
        symbol = state["symbol"]
        index = state["index"]
        count = symbol.sent
        if index >= count:
            return "end"
        if self.cycle < self.ready_after[direction]:
            return None
        stall = symbol.faults.get("stall")
        if stall and index == stall[0] and self.cycle < state.setdefault(
                "stall_until", self.cycle + stall[1]):
            return None
        user = symbol.slot | ((1 << 8) if index == 0 else 0)
        last = int(index == count - 1 and "truncate" not in symbol.faults)
        data = pack_samples(symbol.re[index], symbol.im[index])
        return data, user, last, index == symbol.faults.get("mismatch")

    async def loop(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            if not self.running:
                break
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        scheduled = self.schedule.pop(self.cycle, {})
        dut.sym_rsp_i.value = pack(SYM_RSP_FIELDS, dict(ready=1, **scheduled.get("sym", {})))
        dut.ws_rd_rsp_i.value = scheduled.get("ws", 0)
        dut.side_rd_rsp_i.value = scheduled.get("side", 0)

        self.offer = {}
        for direction in (DL, UL):
            beat = self.next_beat(direction)
            while beat == "end":
                self.streams[direction].popleft()
                self.current[direction] = None
                beat = self.next_beat(direction)
            self.offer[direction] = beat

        beat = self.offer[DL]
        dut.s_layer_tvalid.value = int(beat is not None)
        if beat is not None:
            dut.s_layer_tdata.value = beat[0]
            dut.s_layer_tuser.value = beat[1]
            dut.s_layer_tlast.value = beat[2]

        beat = self.offer[UL]
        ports = self.ports
        if beat is None:
            dut.s_ant_tvalid.value = 0
        else:
            data, user, last, mismatch = beat
            users = [user] * ports
            if mismatch:
                users[ports - 1] ^= 1
            dut.s_ant_tvalid.value = (1 << ports) - 1
            dut.s_ant_tdata.value = data
            dut.s_ant_tuser.value = sum(u << (16 * p) for p, u in enumerate(users))
            dut.s_ant_tlast.value = ((1 << ports) - 1) if last else 0

        ready = 0
        for port in range(ports):
            if self.random.random() < self.out_ready_prob:
                ready |= 1 << port
        dut.m_ant_tready.value = ready
        dut.m_layer_tready.value = int(self.random.random() < self.out_ready_prob)

    def sample(self):
        dut = self.dut
        cycle = self.cycle

        # Stream handshakes
        if self.offer[DL] is not None and int(dut.s_layer_tready.value):
            self._advance(DL)
        if self.offer[UL] is not None:
            ready = int(dut.s_ant_tready.value)
            assert ready in (0, (1 << self.ports) - 1), "antenna ports not in lockstep"
            if ready:
                self._advance(UL)

        # Sequencer stand-in, ready at once and answering SYM_LATENCY later
        req = unpack(SYM_REQ_FIELDS, int(dut.sym_req_o.value))
        if req["valid"]:
            symbol = self._serving(req["dir"], req["slot"])
            bank_valid, bank, stale = symbol.serve
            self.sym_requests.append((cycle, req["dir"], req["slot"]))
            self.schedule[cycle + SYM_LATENCY]["sym"] = dict(
                valid=1, bank_valid=bank_valid, bank=bank, stale=stale)
        end = unpack(SYM_END_FIELDS, int(dut.sym_end_o.value))
        if end["valid"]:
            self.sym_ends[end["dir"]] += 1

        # Weight store stand-in
        req = unpack(WS_REQ_FIELDS, int(dut.ws_rd_req_o.value))
        if req["valid"]:
            self.ws_reads.append((cycle, req))
            group = self.banks[req["bank"]].groups[req["group"]]
            word = group.word(req["dir"], req["layer"], req["quarter"])
            self.schedule[cycle + READ_LATENCY]["ws"] = (1 << 384) | word
        req = unpack(SIDE_REQ_FIELDS, int(dut.side_rd_req_o.value))
        if req["valid"]:
            self.side_reads.append((cycle, req))
            group = self.banks[req["bank"]].groups.get(req["group"])
            side = group.side() if group else dict(valid=1, scheduled=0)
            self.schedule[cycle + READ_LATENCY]["side"] = pack(SIDE_RSP_FIELDS, side)

        # Outputs
        valid = int(dut.m_ant_tvalid.value)
        ready = int(dut.m_ant_tready.value)
        if valid & ready:
            data = int(dut.m_ant_tdata.value)
            user = int(dut.m_ant_tuser.value)
            last = int(dut.m_ant_tlast.value)
            for port in range(self.ports):
                if (valid & ready) >> port & 1:
                    self.ant_beats[port].append(
                        (cycle, (data >> (256 * port)) & ((1 << 256) - 1),
                         (user >> (16 * port)) & 0xFFFF, (last >> port) & 1))
        if int(dut.m_layer_tvalid.value) and int(dut.m_layer_tready.value):
            self.layer_beats.append((cycle, int(dut.m_layer_tdata.value),
                                     int(dut.m_layer_tuser.value),
                                     int(dut.m_layer_tlast.value)))

        status = unpack(STATUS_FIELDS, int(dut.status_o.value))
        if status["err_valid"]:
            self.errors.append((status["err_code"], status["err_slot"], status["err_group"]))
        for port in range(8):
            self.sat_ant[port] += status["sat_ant"] >> port & 1
        for lane in range(16):
            self.sat_lane[lane] += status["sat_layer"] >> lane & 1
        if status["sinr_valid"]:
            self.sinr_reports.append(status["sinr"])
        if self.count_enables:
            self.enable_trace.append((cycle, int(dut.column_enable_o.value)))

    def _advance(self, direction):
        if self.first_input[direction] is None:
            self.first_input[direction] = self.cycle
        state = self.current[direction]
        state["index"] += 1
        if state["index"] == state["symbol"].sent:
            self.last_in[direction].append(self.cycle)
        self.ready_after[direction] = self.cycle + self.pace[direction]

    def _serving(self, direction, slot):
        for symbol in self.sent[direction]:
            if symbol.slot == slot and not getattr(symbol, "requested", False):
                symbol.requested = True
                return symbol
        raise AssertionError(f"symbol request for unknown slot {slot} on stream {direction}")

    async def wait_idle(self, limit=200000):
        """Until both streams are sent and every expected beat has left."""
        dut = self.dut
        quiet = 0
        for _ in range(limit):
            await RisingEdge(dut.clk)
            busy = any(self.streams.values()) or int(dut.m_ant_tvalid.value) \
                or int(dut.m_layer_tvalid.value)
            quiet = 0 if busy else quiet + 1
            if quiet > 400:
                return
        raise AssertionError("bench did not settle")

    # ------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------

    def expected_downlink(self, symbol):
        """Per subcarrier: (re, im, sat) over all antennas, or None for zero."""
        bank_valid, bank, stale = symbol.serve
        rows = []
        for index in range(symbol.length):
            group = self.banks[bank].groups.get(index // SUBCARRIERS)
            forced = symbol.zero(index)
            if not bank_valid or stale or group is None or not group.live or forced:
                rows.append(None)
            else:
                rows.append(group.downlink(symbol.re[index], symbol.im[index]))
        return rows

    def expected_uplink(self, symbol):
        """Per subcarrier: (lane re, lane im, lane sat), and the tlast SINR word."""
        bank_valid, bank, stale = symbol.serve
        rows = []
        last_group = None
        for index in range(symbol.length):
            group = self.banks[bank].groups.get(index // SUBCARRIERS)
            forced = symbol.zero(index)
            re = np.zeros(NUM_LANE, dtype=np.int64)
            im = np.zeros(NUM_LANE, dtype=np.int64)
            sat = np.zeros(NUM_LANE, dtype=bool)
            if bank_valid and not stale and group is not None and group.live:
                last_group = group
                if not forced:
                    z_re, z_im, z_sat = group.uplink(symbol.re[index], symbol.im[index])
                    for k, lane in enumerate(group.lanes()):
                        re[lane], im[lane], sat[lane] = z_re[k], z_im[k], z_sat[k]
            rows.append((re, im, sat))
        sinr = [NO_ESTIMATE] * NUM_LANE
        if bank_valid and not stale and last_group is not None:
            sums = self.banks[bank]
            for k, lane in enumerate(last_group.lanes()):
                sinr[lane] = sinr_code(sums.gain[k], sums.error[k])
        word = 0
        for lane in reversed(range(NUM_LANE)):
            word = (word << 8) | sinr[lane]
        return rows, word

    def check_downlink(self):
        """Compares every antenna port beat; returns the saturation counts."""
        expected_sat = collections.Counter()
        beats = [list(port) for port in self.ant_beats]
        for symbol in self.sent[DL]:
            rows = self.expected_downlink(symbol)
            for index, row in enumerate(rows):
                for port in range(self.ports):
                    assert beats[port], f"port {port} missing beats of slot {symbol.slot}"
                    _, data, user, last = beats[port].pop(0)
                    re, im = unpack_samples(data, 8)
                    expect_user = symbol.slot | ((1 << 8) if index == 0 else 0)
                    if symbol.fill_from is not None and index >= symbol.fill_from:
                        expect_user = symbol.slot
                    assert user == expect_user, f"tuser {user:#x} at {index}"
                    assert last == int(index == len(rows) - 1), f"tlast at {index}"
                    if row is None:
                        assert not re.any() and not im.any(), \
                            f"slot {symbol.slot} subcarrier {index} port {port} not zero"
                        continue
                    a = slice(8 * port, 8 * port + 8)
                    assert np.array_equal(re, row[0][a]) and np.array_equal(im, row[1][a]), \
                        (f"slot {symbol.slot} subcarrier {index} port {port}: "
                         f"got {re} {im}, expected {row[0][a]} {row[1][a]}")
                    expected_sat[port] += int(row[2][a].any())
        assert all(not port for port in beats), "extra antenna beats"
        return expected_sat

    def check_uplink(self):
        expected_sat = collections.Counter()
        beats = list(self.layer_beats)
        sinr_words = []
        for symbol in self.sent[UL]:
            rows, sinr = self.expected_uplink(symbol)
            sinr_words.append(sinr)
            for index, (e_re, e_im, e_sat) in enumerate(rows):
                assert beats, f"missing layer beats of slot {symbol.slot}"
                _, data, user, last = beats.pop(0)
                re, im = unpack_samples(data, NUM_LANE)
                is_last = index == len(rows) - 1
                expect_user = symbol.slot | ((1 << 8) if index == 0 else 0)
                if symbol.fill_from is not None and index >= symbol.fill_from:
                    expect_user = symbol.slot
                assert user & 0xFFFF == expect_user, f"tuser {user:#x} at {index}"
                assert user >> 16 == (sinr if is_last else 0), \
                    f"slot {symbol.slot} SINR field {user >> 16:#x}, expected {sinr:#x}"
                assert last == int(is_last)
                assert np.array_equal(re, e_re) and np.array_equal(im, e_im), \
                    (f"slot {symbol.slot} subcarrier {index}: got {re} {im}, "
                     f"expected {e_re} {e_im}")
                for lane in range(NUM_LANE):
                    expected_sat[lane] += int(e_sat[lane])
        assert not beats, "extra layer beats"
        assert self.sinr_reports == sinr_words, "status SINR reports differ"
        return expected_sat

    def column_duty(self, direction):
        """Share of cycles with each column enable set, from the first input beat
        to the last output beat of the stream."""
        beats = self.ant_beats[0] if direction == DL else self.layer_beats
        first = self.first_input[direction]
        last = beats[-1][0]
        window = [enable for cycle, enable in self.enable_trace if first <= cycle <= last]
        return [sum(e >> c & 1 for e in window) / len(window) for c in range(self.num_col)], \
            len(window)

    def symbol_timing(self, direction):
        """Per symbol: (first out cycle, last out cycle, subcarriers)."""
        beats = self.ant_beats[0] if direction == DL else self.layer_beats
        result = []
        start = 0
        for symbol in self.sent[direction]:
            count = symbol.length
            chunk = beats[start:start + count]
            result.append((chunk[0][0], chunk[-1][0], count))
            start += count
        return result
