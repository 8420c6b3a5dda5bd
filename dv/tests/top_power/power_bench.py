# ============================================================================
# power_bench.py
# Paced streams and enable traces on ivm_top
# ============================================================================

import pathlib
import sys

import numpy as np
from cocotb.triggers import RisingEdge

ENGINE_TESTS = pathlib.Path(__file__).resolve().parents[1] / "engine"
if str(ENGINE_TESTS) not in sys.path:
    sys.path.insert(0, str(ENGINE_TESTS))

import engine_bench as plans_lib  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from common.duty import DutyCounter  # noqa: E402
from common.env import IvmEnv, PortArraySource, StreamSource, unpack_iq  # noqa: E402
from model import numerics as num  # noqa: E402

PIVOT_FLOOR    = 0x100
DL_POWER_LIMIT = 0x4000
IRQ_SLOT_READY = 1 << 1
GROUP_SC       = 48

# Full-band rate: 28,000 symbols per second of 3,264 subcarriers at 368.64 MHz
FULL_BAND_PERIOD = 4


# ----------------------------------------------------------------------------
# Paced sources
# ----------------------------------------------------------------------------

class PacedSource(StreamSource):
    """Offers a beat at most once every ``period`` cycles."""

    def __init__(self, env, prefix, period):
        super().__init__(env, prefix, gap=0.0)
        self.period = period
        self.next_cycle = 0
        self.accepted = []

    def due(self):
        return self.env.cycle + 1 >= self.next_cycle

    def sample(self):
        if self.current is not None and int(self.ready.value):
            self.next_cycle = self.env.cycle + self.period
            self.accepted.append(self.env.cycle)
        super().sample()


class PacedPortSource(PortArraySource):
    """Antenna ports, each offering a beat at most once every ``period`` cycles."""

    def __init__(self, env, prefix, ports, period):
        super().__init__(env, prefix, ports, gap=0.0)
        self.period = period
        self.next_cycle = [0] * ports
        self.accepted = []

    def due(self, port):
        return self.env.cycle + 1 >= self.next_cycle[port]

    def sample(self):
        ready = int(self.ready.value)
        for port in range(self.ports):
            if self.current[port] is not None and ready >> port & 1:
                self.next_cycle[port] = self.env.cycle + self.period
                if port == 0:
                    self.accepted.append(self.env.cycle)
        super().sample()


def pace_streams(env, period):
    """Swap the symbol sources of ``env`` for paced ones."""
    env.components.remove(env.layer_source)
    env.components.remove(env.ant_source)
    env.layer_source = PacedSource(env, "s_layer", period)
    env.ant_source = PacedPortSource(env, "s_ant", env.ports, period)


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class PowerBench:
    """One slot of ``num_groups`` groups, of which ``scheduled`` carry weights of
    ``layers`` active layers, and enable traces over paced symbols."""

    def __init__(self, dut, seed, num_groups, scheduled, layers, signals, traced):
        self.dut = dut
        self.log = dut._log
        self.rng = np.random.default_rng(seed)
        self.env = IvmEnv(dut, seed=seed, sink_ready=1.0, source_gap=0.0)
        pace_streams(self.env, FULL_BAND_PERIOD)
        self.num_groups = num_groups
        self.scheduled = list(scheduled)
        self.layers = layers
        self.plans = []
        self.counter = DutyCounter(signals, lambda: self.env.cycle, traced)
        self.env.components.append(self.counter)
        self.dl_out = 0
        self.ul_out = 0

    async def start(self):
        env = self.env
        await env.start()
        await env.write("IRQ_ENABLE", IRQ_SLOT_READY)
        await env.write("GROUP_ACTIVE", self.num_groups)
        await env.write("PIVOT_FLOOR", PIVOT_FLOOR)
        await env.write("DL_POWER_LIMIT", DL_POWER_LIMIT)
        await env.write("CTRL", 1)

    async def load_slot(self, slot, dl_symbols, ul_symbols, limit=200000):
        env = self.env
        users = sorted(int(u) for u in self.rng.choice(env.num_layer, self.layers, replace=False))
        own_mask = sum(1 << user for user in users)
        layer_map = [int(lane) for lane in self.rng.permutation(16)]
        self.plans = [plans_lib.plan_group(self.rng, group, own_mask, layer_map, env.num_ant)
                      for group in self.scheduled]
        for index, plan in enumerate(self.plans):
            plans_lib.compute_weights(plan, PIVOT_FLOOR, DL_POWER_LIMIT)
            last = index == len(self.plans) - 1
            await env.push_descriptor(Descriptor(
                slot=slot, first_group=plan.group, last_group=plan.group, own_mask=own_mask,
                dl_reg=plan.dl_reg, ul_noise=plan.ul_noise, layer_map=layer_map,
                end_of_slot=last, num_dl_symbols=dl_symbols if last else 0,
                num_ul_symbols=ul_symbols if last else 0))
        for plan in self.plans:
            rows, exps = plan.chan_rows()
            env.chan.send_group(slot, plan.group, 0, own_mask, rows=rows, row_exp=exps)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if int(self.dut.irq.value):
                break
        else:
            raise AssertionError(f"slot {slot} not ready after {limit} cycles")
        await env.write("IRQ_STATUS", IRQ_SLOT_READY)

    def symbols(self, slot, direction):
        env = self.env
        if direction == "dl":
            symbol = plans_lib.downlink_symbol(self.rng, self.plans, self.num_groups, env.num_ant)
            return symbol, plans_lib.layer_beats(slot, symbol)
        symbol = plans_lib.uplink_symbol(self.rng, self.plans, self.num_groups, env.num_ant)
        return symbol, plans_lib.ant_beats(slot, symbol, env.ports)

    async def stream(self, slot, downlink=0, uplink=0, alternate=False, limit=200000):
        """Send symbols, wait for their outputs and check them. Returns the window
        from the first input beat to the last output beat.

        The streams run side by side, or with ``alternate`` one symbol at a time,
        downlink first, each symbol starting as soon as the last beat of the one
        before has been taken, as on a TDD air interface.
        """
        env = self.env
        dl_start = len(env.layer_source.accepted)
        ul_start = len(env.ant_source.accepted)
        sent = []
        order = ["dl"] * downlink + ["ul"] * uplink
        if alternate:
            order = [d for pair in zip(["dl"] * downlink, ["ul"] * uplink) for d in pair]
            order += ["dl"] * (downlink - uplink) + ["ul"] * (uplink - downlink)
        for direction in order:
            symbol, beats = self.symbols(slot, direction)
            source = env.layer_source if direction == "dl" else env.ant_source
            if alternate:
                await env.layer_source.wait_idle(limit)
                await env.ant_source.wait_idle(limit)
            source.send(beats)
            sent.append((direction, symbol))
        length = self.num_groups * GROUP_SC
        dl_want = self.dl_out + downlink * length
        ul_want = self.ul_out + uplink * length
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if min(len(beats) for beats in env.ant_sink.beats) >= dl_want and \
                    len(env.layer_sink.beats) >= ul_want:
                break
        else:
            raise AssertionError("symbols did not leave the array")
        last = env.cycle
        firsts = []
        if downlink:
            firsts.append(env.layer_source.accepted[dl_start])
        if uplink:
            firsts.append(env.ant_source.accepted[ul_start])

        errors = []
        for direction, symbol in sent:
            if direction == "dl":
                errors += self.check_downlink(slot, symbol, self.dl_out)
                self.dl_out += length
            else:
                errors += self.check_uplink(slot, symbol, self.ul_out)
                self.ul_out += length
        for line in errors[:10]:
            self.log.error(line)
        assert not errors, f"{len(errors)} output mismatches, first: {errors[0]}"
        return min(firsts), last

    def check_downlink(self, slot, symbol, start):
        env = self.env
        errors = []
        for index, expected in enumerate(symbol.expected):
            samples = []
            for port in range(env.ports):
                beat = env.ant_sink.beats[port][start + index]
                samples += unpack_iq(beat.data, 8)
                if beat.user != (slot | (index == 0) << 8) or \
                        beat.last != (index == len(symbol.expected) - 1):
                    errors.append(f"m_ant[{port}] beat {index}: tuser {beat.user:#x} "
                                  f"tlast {int(beat.last)}")
            wrong = np.nonzero(np.array(samples) != expected)[0]
            if len(wrong):
                errors.append(f"downlink subcarrier {index} (group {index // GROUP_SC}): "
                              f"antenna {int(wrong[0])} got {samples[wrong[0]]}, model "
                              f"{expected[wrong[0]]}")
        return errors

    def check_uplink(self, slot, symbol, start):
        env = self.env
        errors = []
        computed = [plan for plan in self.plans if plan.computed]
        codes = num.sinr_lanes([plan.weights for plan in self.plans],
                               [plan.weights for plan in computed])
        for index, expected in enumerate(symbol.expected):
            beat = env.layer_sink.beats[start + index]
            samples = np.array(unpack_iq(beat.data, 16))
            last = index == len(symbol.expected) - 1
            want_user = plans_lib.uplink_tuser(slot, index, len(symbol.expected), codes)
            if beat.user != want_user or beat.last != last:
                errors.append(f"m_layer beat {index}: tuser {beat.user:#x} tlast "
                              f"{int(beat.last)}, model tuser {want_user:#x}")
            wrong = np.nonzero(samples != expected)[0]
            if len(wrong):
                errors.append(f"uplink subcarrier {index} (group {index // GROUP_SC}): "
                              f"lane {int(wrong[0])} got {samples[wrong[0]]}, model "
                              f"{expected[wrong[0]]}")
        return errors


# ----------------------------------------------------------------------------
# Weight store selects
# ----------------------------------------------------------------------------

def _field(value, width, msb_offset, size):
    """Field of ``size`` bits whose top bit lies ``msb_offset`` bits below the top."""
    return value >> (width - msb_offset - size) & ((1 << size) - 1)


class SelectChecker:
    """Checks the weight store against the groups and layers that a test scheduled.

    Every weight write and read request at the ports of ivm_weight_store must be
    for a scheduled group and an active layer (``layer < layers``). A chip
    select of a weight macro must follow a request of its bank and direction,
    and one of a side macro a side write or a side read of a scheduled group of
    its bank, each in the same cycle or up to ``lag`` cycles before.
    """

    def __init__(self, env, store, scheduled, layers, lag=2):
        self.env = env
        self.store = store
        self.scheduled = set(scheduled)
        self.layers = layers
        self.lag = lag
        self.errors = []
        self.requests = {}
        self.selects = {}
        self.recent = []
        self.weight_cs = {(bank, direction): store.g_bank[bank].g_dir[direction].u_ram.cs
                          for bank in range(2) for direction in range(2)}
        self.side_cs = {bank: store.g_side[bank].u_ram.cs for bank in range(2)}

    def drive(self):
        pass

    def clear(self):
        pass

    def _error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.env.cycle}: {text}")

    def sample(self):
        store = self.store
        events = set()

        # ws_wr_t: valid, bank, slot, dir, group, layer, quarter, data
        handle = store.ws_wr_i
        value, width = int(handle.value), len(handle)
        if _field(value, width, 0, 1):
            bank, direction = _field(value, width, 1, 1), _field(value, width, 10, 1)
            group, layer = _field(value, width, 11, 7), _field(value, width, 18, 4)
            self._request("write", bank, direction, group, layer)
            events.add(("weight", bank, direction))

        # ws_rd_req_t: valid, bank, dir, group, layer, quarter
        handle = store.ws_rd_req_i
        value, width = int(handle.value), len(handle)
        if _field(value, width, 0, 1):
            bank, direction = _field(value, width, 1, 1), _field(value, width, 2, 1)
            group, layer = _field(value, width, 3, 7), _field(value, width, 10, 4)
            self._request("read", bank, direction, group, layer)
            events.add(("weight", bank, direction))

        # ivm_side_wr_t: valid, bank, slot, group, ...
        handle = store.side_wr_i
        value, width = int(handle.value), len(handle)
        if _field(value, width, 0, 1):
            events.add(("side", _field(value, width, 1, 1)))

        # ivm_side_rd_req_t: valid, bank, group
        handle = store.side_rd_req_i
        value, width = int(handle.value), len(handle)
        if _field(value, width, 0, 1) and _field(value, width, 2, 7) in self.scheduled:
            events.add(("side", _field(value, width, 1, 1)))

        self.recent.append(events)
        del self.recent[:-self.lag - 1]
        allowed = set().union(*self.recent)
        for (bank, direction), cs in self.weight_cs.items():
            if int(cs.value):
                key = ("weight", bank, direction)
                self.selects[key] = self.selects.get(key, 0) + 1
                if key not in allowed:
                    self._error(f"weight macro of bank {bank} direction {direction} selected "
                                f"with no request for it")
        for bank, cs in self.side_cs.items():
            if int(cs.value):
                key = ("side", bank)
                self.selects[key] = self.selects.get(key, 0) + 1
                if key not in allowed:
                    self._error(f"side macro of bank {bank} selected with no side write or "
                                f"side read of a scheduled group")

    def _request(self, kind, bank, direction, group, layer):
        key = (kind, group, layer)
        self.requests[key] = self.requests.get(key, 0) + 1
        if group not in self.scheduled:
            self._error(f"weight {kind} of unscheduled group {group} (bank {bank}, "
                        f"direction {direction}, layer {layer})")
        if layer >= self.layers:
            self._error(f"weight {kind} of unused layer {layer} (bank {bank}, group {group})")
