# ============================================================================
# test_top_apply.py
# Apply streams through ivm_top against the transaction models
# ============================================================================

import pathlib
import sys

import numpy as np
import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge  # noqa: E402

from common import regmap, runner  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from common.packed import Array, Layout  # noqa: E402
from common.env import Beat, IvmEnv, pack_iq, unpack_iq  # noqa: E402
from model import numerics  # noqa: E402
from model.apply import (DL, UL, GROUP_SC, NUM_LANE, SINR_NONE, SYMBOL_START,  # noqa: E402
                         WS_ANT_WORD, Answer, BankImage, GroupEntry, InBeat, StreamModel,
                         saturation_counts)
from model.control import (COMPLETE, ERR_PORT_MISMATCH, ERR_STALE_SLOT,  # noqa: E402
                           ERR_SYMBOL_LENGTH, ERR_WATCHDOG)

# Register reset values that the weights depend on
PIVOT_FLOOR    = 0x100
DL_POWER_LIMIT = 0x4000

CHANNEL_RMS    = 4096.0
SNR_DB         = 20.0

# Descriptor terms carry 16 fraction bits (Ivinghoe-MIMO Numerics Specification)
TERM_ONE       = 1 << 16
TERM_MAX       = 0xFFFFFFFF

WS_READ_LATENCY = 2

WS_RD_REQ = Layout("ivm_ws_rd_req_t", [("valid", 1), ("bank", 1), ("dir", 1), ("group", 7),
                                       ("layer", 4), ("quarter", 2)])
SIDE_RD_REQ = Layout("ivm_side_rd_req_t", [("valid", 1), ("bank", 1), ("group", 7)])
SIDE_RD_RSP = Layout("ivm_side_rd_rsp_t", [
    ("valid",     1),
    ("scheduled", 1),
    ("muted",     1),
    ("own_mask",  16),
    ("layer_map", Array(4, 16)),
    ("dl_exp",    8),
    ("ul_exp",    Array(8, 16)),
    ("collapsed", 16),
    ("rank",      4),
])
GAIN_SUM = Layout("ivm_gain_sum_t", [("gain_sum", Array(32, 16)), ("error_sum", Array(32, 16))])


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# ----------------------------------------------------------------------------
# Slot preparation
# ----------------------------------------------------------------------------

class Slot:
    """Channel estimates, descriptor and expected bank image of one slot."""

    def __init__(self, number, groups, own_mask, layer_map, rng, num_ant, row_exp=(-9, -7)):
        self.number = number
        self.groups = groups
        self.own_mask = own_mask
        self.layer_map = layer_map
        self.users = [user for user in range(NUM_LANE) if own_mask >> user & 1]
        layers = len(self.users)
        self.mantissa = {}
        self.row_exp = {}
        self.image = BankImage()
        noise = CHANNEL_RMS ** 2 * 4.0 ** row_exp[1] * 10 ** (-SNR_DB / 10)
        self.ul_noise = min(int(noise * TERM_ONE), TERM_MAX)
        self.dl_reg = min(self.ul_noise * layers, TERM_MAX)
        gain_sum = [0] * NUM_LANE
        error_sum = [0] * NUM_LANE
        for group in groups:
            scale = CHANNEL_RMS / np.sqrt(2)
            rows = []
            exponents = [int(e) for e in rng.integers(row_exp[0], row_exp[1] + 1, size=layers)]
            for _ in range(layers):
                re = np.clip(np.round(rng.normal(0, scale, num_ant)), -32767, 32767)
                im = np.clip(np.round(rng.normal(0, scale, num_ant)), -32767, 32767)
                rows.append((re.astype(np.int64), im.astype(np.int64)))
            self.mantissa[group] = rows
            self.row_exp[group] = exponents
            normalized, group_exp = numerics.normalize_group(rows, exponents)
            weights = numerics.engine_group(own_mask, layer_map, self.dl_reg, self.ul_noise,
                                            dict(zip(self.users, normalized)), group_exp,
                                            PIVOT_FLOOR, DL_POWER_LIMIT)
            result = weights.result
            self.image.groups[group] = GroupEntry(
                own_mask=own_mask, layer_map=list(layer_map), dl_exp=weights.dl_exp,
                ul_exp=weights.ul_exp,
                weights={DL: (result.dl_re, result.dl_im), UL: (result.ul_re, result.ul_im)})
            for layer in range(layers):
                gain_sum[layer] = (gain_sum[layer] + weights.gain[layer]) & 0xFFFFFFFF
                error_sum[layer] = (error_sum[layer] + weights.error[layer]) & 0xFFFFFFFF
        self.image.gain_sum = gain_sum
        self.image.error_sum = error_sum

    def descriptor(self, dl_symbols, ul_symbols):
        return Descriptor(slot=self.number, first_group=self.groups[0],
                          last_group=self.groups[-1], own_mask=self.own_mask,
                          end_of_slot=True, dl_reg=self.dl_reg, ul_noise=self.ul_noise,
                          layer_map=self.layer_map, num_dl_symbols=dl_symbols,
                          num_ul_symbols=ul_symbols)

    def chan_rows(self, group):
        rows = {}
        exponents = {}
        for index, user in enumerate(self.users):
            re, im = self.mantissa[group][index]
            rows[("u", user)] = [complex(int(a), int(b)) for a, b in zip(re, im)]
            exponents[("u", user)] = self.row_exp[group][index]
        return rows, exponents


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class WeightTap:
    """Records the weight words, side entries and gain sums that the apply array
    reads from the weight store, at the ports of the unit inside the top."""

    def __init__(self, dut, num_ant):
        self.dut = dut
        self.unit = next(child for child in dut if hasattr(child, "ws_rd_rsp_i"))
        self.num_ant = num_ant
        self.clear()
        cocotb.start_soon(self._monitor())

    def clear(self):
        self.words = {}
        self.sides = {}
        self.gains = {}
        self.changed = []
        self.pending = {}
        self.cycle = 0

    async def _monitor(self):
        unit = self.unit
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            for kind, key in self.pending.pop(self.cycle, []):
                if kind == "ws":
                    self._store(self.words, key, int(unit.ws_rd_rsp_i.value) & ((1 << 384) - 1))
                else:
                    self._store(self.sides, key, SIDE_RD_RSP.unpack(int(unit.side_rd_rsp_i.value)))
            request = WS_RD_REQ.unpack(int(unit.ws_rd_req_o.value))
            if request["valid"]:
                key = (request["bank"], request["dir"], request["group"], request["layer"],
                       request["quarter"])
                self.pending.setdefault(self.cycle + WS_READ_LATENCY, []).append(("ws", key))
            request = SIDE_RD_REQ.unpack(int(unit.side_rd_req_o.value))
            if request["valid"]:
                key = (request["bank"], request["group"])
                self.pending.setdefault(self.cycle + WS_READ_LATENCY, []).append(("side", key))
                pair = int(unit.gain_sum_i.value)
                word = pair >> (GAIN_SUM.width * request["bank"]) & ((1 << GAIN_SUM.width) - 1)
                self._store(self.gains, request["bank"], GAIN_SUM.unpack(word))

    def _store(self, table, key, value):
        if key in table and table[key] != value:
            self.changed.append(key)
        table[key] = value

    def banks(self):
        """Bank images as read by the array."""
        images = [BankImage(), BankImage()]
        quarters = self.num_ant // WS_ANT_WORD
        for (bank, group), side in self.sides.items():
            if not side["scheduled"]:
                continue
            layers = bin(side["own_mask"]).count("1")
            weights = {}
            for direction in (DL, UL):
                re = np.zeros((layers, self.num_ant), dtype=np.int64)
                im = np.zeros((layers, self.num_ant), dtype=np.int64)
                for layer in range(layers):
                    for quarter in range(quarters):
                        word = self.words.get((bank, direction, group, layer, quarter))
                        if word is None:
                            continue
                        for lane in range(WS_ANT_WORD):
                            re[layer, WS_ANT_WORD * quarter + lane] = signed(word >> (24 * lane), 12)
                            im[layer, WS_ANT_WORD * quarter + lane] = signed(word >> (24 * lane + 12), 12)
                weights[direction] = (re, im)
            images[bank].groups[group] = GroupEntry(
                own_mask=side["own_mask"], layer_map=list(side["layer_map"]),
                dl_exp=signed(side["dl_exp"], 8),
                ul_exp=[signed(value, 8) for value in side["ul_exp"]],
                weights=weights, muted=bool(side["muted"]))
        for bank, sums in self.gains.items():
            images[bank].gain_sum = list(sums["gain_sum"])
            images[bank].error_sum = list(sums["error_sum"])
        return images


class TopApply:
    def __init__(self, dut, seed, group_active=2, watchdog=0x4000, sink_ready=0.8,
                 source_gap=0.1):
        self.env = IvmEnv(dut, seed=seed, sink_ready=sink_ready, source_gap=source_gap)
        self.dut = dut
        self.log = dut._log
        self.rng = np.random.default_rng(seed)
        self.group_active = group_active
        self.watchdog = watchdog
        self.num_ant = self.env.num_ant
        self.ports = self.env.ports
        self.tap = WeightTap(dut, self.num_ant)
        self.new_epoch()

    def new_epoch(self):
        self.inputs = {DL: [], UL: []}
        self.slots = {}
        self.expected_errors = []
        self.streams = None
        self.tap.clear()

    async def start(self):
        await self.env.start()
        await self.configure()

    async def configure(self):
        await self.env.write("GROUP_ACTIVE", self.group_active)
        await self.env.write("WATCHDOG", self.watchdog)
        await self.env.write("CTRL", 1)

    def slot(self, number, layers, row_exp=(-9, -7)):
        users = sorted(int(u) for u in self.rng.choice(self.env.num_layer, size=layers,
                                                       replace=False))
        own_mask = sum(1 << user for user in users)
        layer_map = [int(lane) for lane in self.rng.permutation(NUM_LANE)]
        return Slot(number, list(range(self.group_active)), own_mask, layer_map, self.rng,
                    self.num_ant, row_exp)

    def aligned(self, direction, slot, position):
        """Full-scale samples in phase with the weights of one antenna (downlink) or
        one layer (uplink) of the numerics model, so that the sum can saturate."""
        entry = slot.image.groups[position // GROUP_SC]
        w_re, w_im = entry.weights[direction]
        phase = np.angle(w_re + 1j * w_im)
        if direction == DL:
            antenna = int(self.rng.integers(self.num_ant))
            values = np.zeros(NUM_LANE, dtype=complex)
            values[entry.lanes] = np.exp(-1j * phase[:, antenna])
        else:
            values = np.exp(1j * phase[int(self.rng.integers(len(entry.users)))])
        values = np.round(values * 32767)
        return values.real.astype(np.int64), values.imag.astype(np.int64)

    async def bank_of(self, number, timeout=300000):
        """Bank that holds the slot once it is complete."""
        for _ in range(timeout // 200):
            status = await self.env.read("STATUS")
            slots = await self.env.read("SLOT_STATUS")
            for bank in (0, 1):
                state = regmap.field("STATUS", f"BANK{bank}_STATE", status)
                held = regmap.field("SLOT_STATUS", f"BANK{bank}_SLOT", slots)
                if state == COMPLETE and held == number:
                    return bank
            await self.env.core_cycles(200)
        raise AssertionError(f"slot {number} never completed")

    async def ready_slot(self, slot, dl_symbols, ul_symbols):
        await self.env.push_descriptor(slot.descriptor(dl_symbols, ul_symbols))
        for group in slot.groups:
            rows, exponents = slot.chan_rows(group)
            self.env.chan.send_group(slot.number, group, 0, slot.own_mask, rows=rows,
                                     row_exp=exponents)
        bank = await self.bank_of(slot.number)
        self.slots[bank] = slot
        return bank

    # ---- symbols -----------------------------------------------------------

    def symbol(self, direction, slot_number, answer, amplitude=9000, length=None,
               last_at=None, mismatch=(), expire=False, aligned_to=None):
        """Queue one symbol on its stream and keep it for the model.

        ``length`` beats are sent (default the symbol length), ``last_at`` puts
        tlast on that beat instead of the last one, ``mismatch`` lists beats whose
        last antenna port carries another slot number, and ``expire`` lets the
        watchdog end the symbol after the last beat sent. With ``aligned_to`` (a
        Slot), every other subcarrier is phase-aligned to its weights.
        """
        full = GROUP_SC * self.group_active
        length = full if length is None else length
        last_at = full - 1 if last_at is None else last_at
        width = NUM_LANE if direction == DL else self.num_ant
        ports = 1 if direction == DL else self.ports
        per_port = [[] for _ in range(ports)]
        for position in range(length):
            if aligned_to is not None and position % 2:
                re, im = self.aligned(direction, aligned_to, position)
            else:
                re = self.rng.integers(-amplitude, amplitude + 1, size=width)
                im = self.rng.integers(-amplitude, amplitude + 1, size=width)
            user = slot_number | (SYMBOL_START if position == 0 else 0)
            users = [user] * ports
            if position in mismatch:
                users[-1] ^= 1
            lasts = [int(position == last_at)] * ports
            beat = InBeat(re, im, users, lasts, answer=answer if position == 0 else None)
            self.inputs[direction].append(beat)
            for port in range(ports):
                lanes = slice(8 * port, 8 * port + 8) if direction == UL else slice(0, 16)
                data = pack_iq([(int(a), int(b)) for a, b in zip(re[lanes], im[lanes])])
                per_port[port].append(Beat(data, users[port], lasts[port]))
        if expire:
            self.inputs[direction].append(None)
        if direction == DL:
            self.env.layer_source.send(per_port[0])
        else:
            self.env.ant_source.send(per_port)

    def run_models(self):
        """Both streams through the model, over the banks that the array read."""
        assert not self.tap.changed, f"bank contents changed during the test: {self.tap.changed}"
        banks = self.tap.banks()
        self.streams = {direction: StreamModel(direction, self.num_ant, banks)
                        for direction in (DL, UL)}
        for direction in (DL, UL):
            for beat in self.inputs[direction]:
                if beat is None:
                    self.streams[direction].expire()
                else:
                    self.streams[direction].feed(beat, self.group_active)
        return banks

    def expected_count(self, direction):
        """Beats the stream will produce: every opened symbol leaves whole."""
        stream = StreamModel(direction, self.num_ant, [BankImage(), BankImage()])
        for beat in self.inputs[direction]:
            if beat is None:
                stream.expire()
            else:
                stream.feed(beat, self.group_active)
        return len(stream.outputs)

    async def wait_outputs(self, timeout=200000):
        counts = {direction: self.expected_count(direction) for direction in (DL, UL)}
        for _ in range(timeout):
            if all(len(port) >= counts[DL] for port in self.env.ant_sink.beats) \
                    and len(self.env.layer_sink.beats) >= counts[UL]:
                break
            await RisingEdge(self.dut.clk)
        else:
            raise AssertionError(
                f"timeout: downlink {[len(p) for p in self.env.ant_sink.beats]} of "
                f"{counts[DL]}, uplink {len(self.env.layer_sink.beats)} of {counts[UL]}")
        await self.env.core_cycles(100)

    def check_banks(self, banks):
        """What the array read from the weight store: side entries as the
        descriptors wrote them, weights and sums as the numerics model forms them."""
        for bank, slot in self.slots.items():
            for group in slot.groups:
                side = self.tap.sides.get((bank, group))
                if side is None:
                    continue
                where = f"slot {slot.number} group {group} (bank {bank})"
                assert side["scheduled"] and not side["muted"], f"{where}: side entry {side}"
                assert side["own_mask"] == slot.own_mask, \
                    f"{where}: own_mask {side['own_mask']:#x}, expected {slot.own_mask:#x}"
                assert list(side["layer_map"]) == slot.layer_map, \
                    f"{where}: layer_map {side['layer_map']}, expected {slot.layer_map}"
                entry = banks[bank].groups[group]
                wanted = slot.image.groups[group]
                for direction in (DL, UL):
                    name = ("downlink", "uplink")[direction]
                    assert entry.exponent(direction) == wanted.exponent(direction), \
                        f"{where}: {name} exponent {entry.exponent(direction)}, expected " \
                        f"{wanted.exponent(direction)}"
                    keys = [(bank, direction, group, layer, quarter)
                            for layer in range(len(entry.users))
                            for quarter in range(self.num_ant // WS_ANT_WORD)]
                    if not all(key in self.tap.words for key in keys):
                        continue
                    for part in (0, 1):
                        assert np.array_equal(entry.weights[direction][part],
                                              wanted.weights[direction][part]), \
                            f"{where}: {name} weights differ from the numerics model"
            if bank in self.tap.gains:
                sums = self.tap.gains[bank]
                assert list(sums["gain_sum"]) == slot.image.gain_sum, \
                    f"slot {slot.number}: gain sums {sums['gain_sum']}, expected " \
                    f"{slot.image.gain_sum}"
                assert list(sums["error_sum"]) == slot.image.error_sum, \
                    f"slot {slot.number}: error sums {sums['error_sum']}, expected " \
                    f"{slot.image.error_sum}"

    def check_outputs(self, prefix=False):
        expected = self.streams[DL].outputs
        for port, beats in enumerate(self.env.ant_sink.beats):
            if not prefix:
                assert len(beats) == len(expected), \
                    f"m_ant[{port}]: {len(beats)} beats, expected {len(expected)}"
            assert len(beats) <= len(expected), f"extra beats on m_ant[{port}]"
            for index, beat in enumerate(beats):
                want = expected[index]
                lanes = slice(8 * port, 8 * port + 8)
                values = unpack_iq(beat.data, 8)
                wanted = [complex(int(a), int(b)) for a, b in zip(want.re[lanes], want.im[lanes])]
                assert (beat.user, beat.last) == (want.user, want.last), \
                    f"m_ant[{port}] beat {index}: tuser {beat.user:#x} tlast {beat.last}, " \
                    f"expected {want.user:#x} {want.last}"
                assert values == wanted, \
                    f"m_ant[{port}] beat {index} (symbol {want.symbol}, subcarrier " \
                    f"{want.position}): {values}, expected {wanted}"
        expected = self.streams[UL].outputs
        beats = self.env.layer_sink.beats
        if not prefix:
            assert len(beats) == len(expected), \
                f"m_layer: {len(beats)} beats, expected {len(expected)}"
        assert len(beats) <= len(expected), "extra beats on m_layer"
        for index, beat in enumerate(beats):
            want = expected[index]
            sinr = 0
            for lane, code in enumerate(want.sinr or []):
                sinr |= code << (8 * lane)
            values = unpack_iq(beat.data, NUM_LANE)
            wanted = [complex(int(a), int(b)) for a, b in zip(want.re, want.im)]
            assert (beat.user, beat.last) == (want.user | sinr << 16, want.last), \
                f"m_layer beat {index}: tuser {beat.user:#x} tlast {beat.last}, expected " \
                f"{want.user | sinr << 16:#x} {want.last}"
            assert values == wanted, \
                f"m_layer beat {index} (symbol {want.symbol}, subcarrier {want.position}): " \
                f"{values}, expected {wanted}"

    def check(self, prefix=False):
        banks = self.run_models()
        self.check_banks(banks)
        self.check_outputs(prefix)

    def model_errors(self):
        return sorted((e.code, e.slot, e.group)
                      for d in (DL, UL) for e in self.streams[d].errors) \
            + sorted(self.expected_errors)

    async def check_error_log(self):
        """ERR_STATUS bits and ERR_COUNT against the error events of the models."""
        events = self.model_errors()
        status = 0
        for code, _, _ in events:
            status |= 1 << code
        assert await self.env.read("ERR_STATUS") == status, \
            f"ERR_STATUS differs from {status:#x} for {events}"
        count = await self.env.read("ERR_COUNT")
        assert count == len(events), f"ERR_COUNT {count}, expected {len(events)} ({events})"

    async def check_saturation(self):
        dl = saturation_counts(self.streams[DL].outputs, self.ports)
        ul = saturation_counts(self.streams[UL].outputs, NUM_LANE)
        for port in range(8):
            value = await self.env.read(f"SAT_ANT[{port}]")
            assert value == (dl[port] if port < self.ports else 0), \
                f"SAT_ANT[{port}] {value}, expected {dl[port] if port < self.ports else 0}"
        for lane in range(NUM_LANE):
            value = await self.env.read(f"SAT_LANE[{lane}]")
            assert value == ul[lane], f"SAT_LANE[{lane}] {value}, expected {ul[lane]}"
        total = await self.env.read("CNT_SATURATION")
        assert total == sum(dl) + sum(ul), \
            f"CNT_SATURATION {total}, expected {sum(dl) + sum(ul)}"
        return sum(dl), sum(ul)

    async def check_sinr_registers(self):
        codes = self.streams[UL].symbols[-1].sinr
        for lane in range(NUM_LANE):
            value = await self.env.read(f"SINR[{lane}]")
            assert value == 0x100 | codes[lane], \
                f"SINR[{lane}] {value:#x}, expected {0x100 | codes[lane]:#x}"
        return codes


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def interleaved_streams(dut):
    """Downlink and uplink symbols of one slot interleaved, with gaps, skew and
    backpressure: every subcarrier leaves once, in order, with the model values,
    and the saturation counters and SINR registers follow."""
    bench = TopApply(dut, seed=21, group_active=2)
    await bench.start()
    bench.env.ant_source.skew = [bench.env.rng.randint(0, 4) for _ in range(bench.ports)]
    # a weak channel makes uplink weights large enough to saturate
    slot = bench.slot(40, layers=bench.env.num_layer, row_exp=(-12, -12))
    bank = await bench.ready_slot(slot, dl_symbols=3, ul_symbols=3)
    answer = Answer(True, bank)
    for index in range(3):
        aligned = slot if index == 1 else None
        bench.symbol(DL, 40, answer, aligned_to=aligned)
        bench.symbol(UL, 40, answer, aligned_to=aligned)
    await bench.wait_outputs()
    bench.check()
    await bench.check_error_log()
    dl_sat, ul_sat = await bench.check_saturation()
    codes = await bench.check_sinr_registers()
    bench.log.info(f"{dl_sat} port and {ul_sat} lane saturation events, SINR codes {codes}")
    assert dl_sat and ul_sat, "no saturation at full-scale input"
    assert any(code != SINR_NONE for code in codes), "no SINR estimate"


@cocotb.test()
async def lead_and_lag(dut):
    """The downlink of the next slot runs ahead while the uplink of the current
    slot lags, so both banks serve at once and every symbol keeps its own bank."""
    bench = TopApply(dut, seed=26, group_active=2)
    await bench.start()
    current = bench.slot(44, layers=3)
    following = bench.slot(45, layers=2)
    bank = await bench.ready_slot(current, dl_symbols=2, ul_symbols=2)
    other = await bench.ready_slot(following, dl_symbols=2, ul_symbols=1)
    assert bank != other
    bench.symbol(DL, 44, Answer(True, bank))
    bench.symbol(DL, 44, Answer(True, bank))
    bench.symbol(UL, 44, Answer(True, bank))
    bench.symbol(DL, 45, Answer(True, other))
    bench.symbol(UL, 44, Answer(True, bank))
    bench.symbol(DL, 45, Answer(True, other))
    bench.symbol(UL, 45, Answer(True, other))
    await bench.wait_outputs()
    bench.check()
    await bench.check_error_log()
    await bench.check_sinr_registers()


@cocotb.test()
async def truncated_downlink(dut):
    """A truncated downlink symbol while uplink symbols wait: the uplink goes on,
    the watchdog completes the downlink symbol and WATCHDOG is logged."""
    bench = TopApply(dut, seed=22, group_active=2, watchdog=2000, source_gap=0.0)
    await bench.start()
    slot = bench.slot(50, layers=2)
    bank = await bench.ready_slot(slot, dl_symbols=2, ul_symbols=2)
    answer = Answer(True, bank)
    bench.symbol(DL, 50, answer, length=60, last_at=-1, expire=True)
    start = bench.env.cycle
    bench.symbol(UL, 50, answer)
    bench.symbol(UL, 50, answer)
    while len(bench.env.layer_sink.beats) < bench.expected_count(UL):
        await RisingEdge(dut.clk)
    assert bench.env.cycle - start < 2000, "the uplink waited for the downlink watchdog"
    await bench.wait_outputs()
    bench.check()
    bench.symbol(DL, 50, answer)
    await bench.wait_outputs()
    bench.check()
    await bench.check_error_log()
    codes = await bench.check_sinr_registers()
    assert any(code != SINR_NONE for code in codes), "no SINR estimate"
    first = await bench.env.read("ERR_FIRST")
    assert first == (1 << 31) | (1 << 16) | (50 << 8) | ERR_WATCHDOG, f"ERR_FIRST {first:#x}"


@cocotb.test()
async def symbol_length_faults(dut):
    """Early tlast on the downlink, a missing tlast and a port mismatch on the
    uplink: outputs completed or zeroed, SYMBOL_LENGTH and PORT_MISMATCH logged."""
    bench = TopApply(dut, seed=23, group_active=2, source_gap=0.05)
    await bench.start()
    slot = bench.slot(60, layers=3)
    bank = await bench.ready_slot(slot, dl_symbols=4, ul_symbols=4)
    answer = Answer(True, bank)
    bench.symbol(DL, 60, answer, length=30, last_at=29)
    bench.symbol(DL, 60, answer)
    bench.symbol(UL, 60, answer, length=GROUP_SC * 2 + 3, last_at=GROUP_SC * 2 + 2)
    bench.symbol(UL, 60, answer, mismatch=(5, 70))
    await bench.wait_outputs()
    bench.check()
    await bench.check_error_log()
    codes = {event[0] for event in bench.model_errors()}
    assert codes == {ERR_SYMBOL_LENGTH, ERR_PORT_MISMATCH}, codes


@cocotb.test()
async def stale_slot(dut):
    """A downlink symbol of an older slot after the stream moved on leaves as
    zeros and STALE_SLOT is logged by the sequencer."""
    bench = TopApply(dut, seed=24, group_active=2)
    await bench.start()
    first = bench.slot(70, layers=2)
    bank = await bench.ready_slot(first, dl_symbols=1, ul_symbols=1)
    bench.symbol(DL, 70, Answer(True, bank))
    bench.symbol(UL, 70, Answer(True, bank))
    await bench.wait_outputs()
    second = bench.slot(71, layers=2)
    other = await bench.ready_slot(second, dl_symbols=2, ul_symbols=0)
    bench.symbol(DL, 71, Answer(True, other))
    bench.symbol(DL, 70, Answer(bank_valid=False))
    bench.symbol(DL, 71, Answer(True, other))
    bench.expected_errors.append((ERR_STALE_SLOT, 70, 0))
    await bench.wait_outputs()
    bench.check()
    await bench.check_error_log()


@cocotb.test()
async def reset_mid_symbol(dut):
    """A core reset with both streams inside a symbol, then a new slot runs clean."""
    bench = TopApply(dut, seed=25, group_active=2)
    await bench.start()
    slot = bench.slot(80, layers=2)
    bank = await bench.ready_slot(slot, dl_symbols=2, ul_symbols=2)
    answer = Answer(True, bank)
    bench.symbol(DL, 80, answer)
    bench.symbol(UL, 80, answer)
    while bench.env.layer_source.sent < 60 or min(bench.env.ant_source.sent) < 60:
        await RisingEdge(dut.clk)
    await bench.env.reset_core(offset_ps=900)
    bench.check(prefix=True)
    bench.env.clear_streams()
    bench.new_epoch()
    await bench.env.core_cycles(20)
    await bench.configure()

    slot = bench.slot(81, layers=3)
    bank = await bench.ready_slot(slot, dl_symbols=1, ul_symbols=1)
    answer = Answer(True, bank)
    bench.symbol(DL, 81, answer)
    bench.symbol(UL, 81, answer)
    await bench.wait_outputs()
    bench.check()
    await bench.check_error_log()


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

TESTS = ["interleaved_streams", "lead_and_lag", "truncated_downlink", "symbol_length_faults",
         "stale_slot", "reset_mid_symbol"]


def run(tests, **options):
    runner.run("ivm_top", "test_top_apply", ["ivm_top.f"], preset="layout",
               build_name="vapp_top_layout", testcase=tests, **options)


def test_top_apply():
    run(TESTS)


def test_top_apply_second_seed():
    run(["stale_slot", "reset_mid_symbol"], seed=2)
