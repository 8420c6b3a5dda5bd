# ============================================================================
# env.py
# Top-level testbench environment of ivm_top
# ============================================================================

"""Environment of ivm_top for every top-level test.

Usage::

    env = IvmEnv(dut, seed=1)
    await env.start()
    await env.write("CTRL", 1)
    await env.push_descriptor(Descriptor(slot=3, first_group=0, last_group=3, own_mask=1))
    env.chan.send_group(slot=3, group=0, null_mask=0, own_mask=1, rows={...})
    env.layer_source.send(env.layer_symbol(3, beats))

Stream agents drive just after the rising edge of ``clk`` and sample on the
falling edge, so a transfer is counted in the cycle in which the design takes it.
"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from . import regmap
from .descriptor import DESC_WORDS, Descriptor

# 368.64 MHz, rounded to the picosecond
CLK_PERIOD_PS = 2713
CLK_HIGH_PS   = 1356

# Register port clocks used by the tests
BUS_SLOW_PS   = 10000
BUS_FAST_PS   = 2000

OKAY   = 0
SLVERR = 2

LANES        = 16
SAMPLE_MASK  = 0xFFFF
GROUP_SC     = 48

PRESETS = {
    "full":   dict(NUM_ANT=64, NUM_LAYER=16, NUM_NULL=8, NUM_GROUP=68, NUM_COLUMN=6,
                   GROUP_SUBCARRIERS=48),
    "layout": dict(NUM_ANT=16, NUM_LAYER=4, NUM_NULL=8, NUM_GROUP=68, NUM_COLUMN=2,
                   GROUP_SUBCARRIERS=48),
}


def core_clock(signal):
    return Clock(signal, CLK_PERIOD_PS, period_high=CLK_HIGH_PS, unit="ps")


# ----------------------------------------------------------------------------
# Sample packing
# ----------------------------------------------------------------------------

def pack_iq(samples):
    """Pack complex samples (or (re, im) pairs) into lanes of 32 bits, lane 0 lowest."""
    word = 0
    for lane, sample in enumerate(samples):
        re, im = (int(sample.real), int(sample.imag)) if isinstance(sample, complex) else sample
        word |= ((re & SAMPLE_MASK) | (im & SAMPLE_MASK) << 16) << (32 * lane)
    return word


def unpack_iq(word, lanes):
    result = []
    for lane in range(lanes):
        value = (word >> (32 * lane)) & 0xFFFFFFFF
        re = value & SAMPLE_MASK
        im = value >> 16
        re -= (re & 0x8000) << 1
        im -= (im & 0x8000) << 1
        result.append(complex(re, im))
    return result


def chan_tuser(slot, group, neighbor, row, row_exp=0, group_start=False):
    return (slot & 0xFF) | (group & 0x7F) << 8 | int(neighbor) << 15 | (row & 0xF) << 16 \
        | (row_exp & 0x3F) << 20 | int(group_start) << 26


def symbol_tuser(slot, symbol_start):
    return (slot & 0xFF) | int(symbol_start) << 8


# ----------------------------------------------------------------------------
# Stream agents
# ----------------------------------------------------------------------------

class Beat:
    __slots__ = ("data", "user", "last")

    def __init__(self, data, user, last):
        self.data = data
        self.user = user
        self.last = bool(last)

    def __repr__(self):
        return f"Beat(user={self.user:#x}, last={int(self.last)})"


class StreamPort:
    """Handles of one AXI4-Stream port, found by prefix."""

    def __init__(self, env, prefix):
        self.env = env
        self.name = prefix
        self.driven = {}
        for signal in ("valid", "ready", "data", "user", "last"):
            setattr(self, signal, getattr(env.dut, f"{prefix}_t{signal}"))

    # The agents drive every cycle, and most cycles repeat the last values.
    # A repeated value is not written again, because each write is a
    # simulator call from Python. Nothing else drives these inputs.
    def put(self, signal, value):
        if self.driven.get(signal) != value:
            getattr(self, signal).value = value
            self.driven[signal] = value


class PortArray(StreamPort):
    """Handles of a packed array of antenna ports."""

    def __init__(self, env, prefix, ports, width, user_width):
        super().__init__(env, prefix)
        self.ports = ports
        self.width = width
        self.user_width = user_width


class StreamSource(StreamPort):
    """AXI4-Stream source for one port, with random idle cycles between beats."""

    def __init__(self, env, prefix, gap=0.0):
        super().__init__(env, prefix)
        self.gap = gap
        self.queue = deque()
        self.current = None
        self.sent = 0
        env.components.append(self)

    def send(self, beats):
        self.queue.extend(beats)

    def clear(self):
        self.queue.clear()
        self.current = None

    @property
    def idle(self):
        return self.current is None and not self.queue

    async def wait_idle(self, timeout=100000):
        for _ in range(timeout):
            if self.idle:
                return
            await RisingEdge(self.env.dut.clk)
        raise AssertionError(f"{self.name}: {len(self.queue) + 1} beats not taken "
                             f"within {timeout} cycles")

    def due(self):
        """Whether the head of the queue goes on the bus this cycle."""
        return self.env.rng.random() >= self.gap

    def drive(self):
        if self.current is None and self.queue and self.due():
            self.current = self.queue.popleft()
        if self.current is None:
            self.put("valid", 0)
            return
        self.put("valid", 1)
        self.put("data", self.current.data)
        self.put("user", self.current.user)
        self.put("last", int(self.current.last))

    def sample(self):
        if self.current is not None and int(self.ready.value):
            self.current = None
            self.sent += 1


class StreamSink(StreamPort):
    """AXI4-Stream sink for one port with random backpressure.

    Beats are collected into symbols, a new symbol starting at every beat with
    ``symbol_start``. ``symbols`` is a list of dicts with the slot of the first
    beat and the list of beats.
    """

    def __init__(self, env, prefix, ready_rate=1.0):
        super().__init__(env, prefix)
        self.ready_rate = ready_rate
        self.beats = []
        self.symbols = []
        env.components.append(self)

    def drive(self):
        self.put("ready", int(self.env.rng.random() < self.ready_rate))

    def sample(self):
        if int(self.valid.value) and self.driven["ready"]:
            beat = Beat(int(self.data.value), int(self.user.value), int(self.last.value))
            self.beats.append(beat)
            if beat.user >> 8 & 1 or not self.symbols:
                self.symbols.append({"slot": beat.user & 0xFF, "beats": []})
            self.symbols[-1]["beats"].append(beat)

    def clear(self):
        self.beats.clear()
        self.symbols.clear()


class PortArraySource(PortArray):
    """Lockstep source on a packed array of antenna ports.

    Every port gets the same subcarriers. ``skew`` holds a port back by a
    number of cycles at the start of each symbol, and ``gap`` adds random idle
    cycles per port.
    """

    def __init__(self, env, prefix, ports, width=256, user_width=16, gap=0.0):
        super().__init__(env, prefix, ports, width, user_width)
        self.gap = gap
        self.skew = [0] * ports
        self.queues = [deque() for _ in range(ports)]
        self.current = [None] * ports
        self.hold = [0] * ports
        self.sent = [0] * ports
        env.components.append(self)

    def send(self, beats_per_port):
        """``beats_per_port[p]`` is the list of Beats of port p."""
        for port, beats in enumerate(beats_per_port):
            self.queues[port].extend(beats)

    def clear(self):
        for port in range(self.ports):
            self.queues[port].clear()
            self.current[port] = None
            self.hold[port] = 0

    @property
    def idle(self):
        return all(c is None for c in self.current) and not any(self.queues)

    async def wait_idle(self, timeout=100000):
        for _ in range(timeout):
            if self.idle:
                return
            await RisingEdge(self.env.dut.clk)
        raise AssertionError(f"{self.name}: beats not taken within {timeout} cycles")

    def due(self, port):
        """Whether the head of the queue of ``port`` goes on the bus this cycle."""
        head = self.queues[port][0]
        if head.user >> 8 & 1 and self.hold[port] == 0 and self.skew[port]:
            self.hold[port] = self.skew[port] + 1
        if self.hold[port] > 1:
            self.hold[port] -= 1
            return False
        if self.env.rng.random() >= self.gap:
            self.hold[port] = 0
            return True
        return False

    def drive(self):
        valid = data = user = last = 0
        for port in range(self.ports):
            if self.current[port] is None and self.queues[port] and self.due(port):
                self.current[port] = self.queues[port].popleft()
            beat = self.current[port]
            if beat is None:
                continue
            valid |= 1 << port
            data |= beat.data << (self.width * port)
            user |= beat.user << (self.user_width * port)
            last |= int(beat.last) << port
        self.put("valid", valid)
        self.put("data", data)
        self.put("user", user)
        self.put("last", last)

    def sample(self):
        ready = int(self.ready.value)
        for port in range(self.ports):
            if self.current[port] is not None and ready >> port & 1:
                self.current[port] = None
                self.sent[port] += 1


class PortArraySink(PortArray):
    """Sink on a packed array of antenna ports with random backpressure per port."""

    def __init__(self, env, prefix, ports, width=256, user_width=16, ready_rate=1.0):
        super().__init__(env, prefix, ports, width, user_width)
        self.ready_rate = ready_rate
        self.beats = [[] for _ in range(ports)]
        self.symbols = [[] for _ in range(ports)]
        env.components.append(self)

    def drive(self):
        ready = 0
        for port in range(self.ports):
            if self.env.rng.random() < self.ready_rate:
                ready |= 1 << port
        self.put("ready", ready)

    def sample(self):
        valid = int(self.valid.value)
        ready = self.driven["ready"]
        if not valid & ready:
            return
        data = int(self.data.value)
        user = int(self.user.value)
        last = int(self.last.value)
        for port in range(self.ports):
            if valid >> port & ready >> port & 1:
                beat = Beat((data >> (self.width * port)) & ((1 << self.width) - 1),
                            (user >> (self.user_width * port)) & ((1 << self.user_width) - 1),
                            last >> port & 1)
                self.beats[port].append(beat)
                if beat.user >> 8 & 1 or not self.symbols[port]:
                    self.symbols[port].append({"slot": beat.user & 0xFF, "beats": []})
                self.symbols[port][-1]["beats"].append(beat)

    def clear(self):
        for port in range(self.ports):
            self.beats[port].clear()
            self.symbols[port].clear()

    def symbol_count(self):
        return min(len(symbols) for symbols in self.symbols)


# ----------------------------------------------------------------------------
# Channel groups
# ----------------------------------------------------------------------------

class ChanSender:
    """Builds channel groups for s_chan (Interface Specification, sections 2.4 and 5.4).

    ``group_beats`` returns the beats of one group: neighbor rows of
    ``null_mask`` in ascending order, then own rows of ``own_mask``, each row
    NUM_ANT / 16 beats. ``rows`` maps ("n", k) or ("u", u) to a list of
    NUM_ANT complex values (missing rows are zero). Corruptions:

    ``drop_tlast``      the last beat carries no tlast
    ``merge``           no tlast, and the next group is sent without group_start
    ``missing_row``     leave out the row given by the value, e.g. ("u", 2)
    ``swap_rows``       send the first two rows in the opposite order
    ``extra_beat``      repeat the last beat of the group
    ``tuser_change``    change row_exp in the second beat of the first row
    """

    def __init__(self, env, source):
        self.env = env
        self.source = source
        self.beats_per_row = env.num_ant // 16
        self.merge_next = False

    def group_beats(self, slot, group, null_mask, own_mask, rows=None, row_exp=None,
                    corrupt=None):
        corrupt = dict(corrupt or {})
        rows = rows or {}
        row_exp = row_exp or {}
        order = [("n", k) for k in range(8) if null_mask >> k & 1]
        order += [("u", u) for u in range(16) if own_mask >> u & 1]
        if "missing_row" in corrupt:
            order.remove(corrupt["missing_row"])
        if corrupt.get("swap_rows") and len(order) > 1:
            order[0], order[1] = order[1], order[0]

        beats = []
        for index, key in enumerate(order):
            values = list(rows.get(key, [0j] * self.env.num_ant))
            exponent = row_exp.get(key, 0)
            for part in range(self.beats_per_row):
                user = chan_tuser(slot, group, key[0] == "n", key[1], exponent,
                                  group_start=not beats)
                if corrupt.get("tuser_change") and index == 0 and part == 1:
                    user ^= 1 << 20
                lanes = values[16 * part:16 * part + 16]
                beats.append(Beat(pack_iq(lanes), user, False))
        if not beats:
            return beats
        if corrupt.get("extra_beat"):
            beats.append(Beat(beats[-1].data, beats[-1].user & ~(1 << 26), False))
        if self.merge_next:
            beats[0].user &= ~(1 << 26)
            self.merge_next = False
        beats[-1].last = not (corrupt.get("drop_tlast") or corrupt.get("merge"))
        if corrupt.get("merge"):
            self.merge_next = True
        return beats

    def send_group(self, *args, **kwargs):
        beats = self.group_beats(*args, **kwargs)
        self.source.send(beats)
        return beats


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------

class IvmEnv:
    """Everything around ivm_top: clocks, resets, registers, streams.

    ``preset`` is "full" or "layout"; by default it follows the width of the
    antenna port arrays. ``bus_period_ps`` sets the s_axil_aclk period.
    """

    def __init__(self, dut, seed=1, preset=None, bus_period_ps=BUS_SLOW_PS,
                 sink_ready=0.8, source_gap=0.1):
        ports = len(dut.s_ant_tvalid)
        if preset is None:
            preset = "full" if ports == 8 else "layout"
        self.init_state(dut, seed, preset, bus_period_ps, ports)

        self.chan_source = StreamSource(self, "s_chan", gap=source_gap)
        self.layer_source = StreamSource(self, "s_layer", gap=source_gap)
        self.ant_source = PortArraySource(self, "s_ant", self.ports, gap=source_gap)
        self.layer_sink = StreamSink(self, "m_layer", ready_rate=sink_ready)
        self.ant_sink = PortArraySink(self, "m_ant", self.ports, ready_rate=sink_ready)
        self.chan = ChanSender(self, self.chan_source)

    def init_state(self, dut, seed, preset, bus_period_ps, ports):
        """Everything but the stream agents, which differ between the builds."""
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.ports = ports
        self.preset = preset
        self.cfg = dict(PRESETS[preset])
        self.num_ant = self.cfg["NUM_ANT"]
        self.num_layer = self.cfg["NUM_LAYER"]
        self.bus_period_ps = bus_period_ps
        self.components = []
        self.staged = [None] * DESC_WORDS
        self.cycle = 0
        self.axil = None

    # ---- clocks and resets -------------------------------------------------

    async def start(self, reset=True):
        """Start both clocks and the stream loop, then reset both domains."""
        from cocotbext.axi import AxiLiteBus, AxiLiteMaster

        dut = self.dut
        if reset:
            # Random initial state may leave the reset inputs low already, so
            # make a falling edge to reset every flop before the first clock
            dut.rst_n.value = 1
            dut.s_axil_aresetn.value = 1
            await Timer(1, unit="ps")
            dut.rst_n.value = 0
            dut.s_axil_aresetn.value = 0
            await Timer(1, unit="ps")
        # Both clocks start low so that the first edges see the resets asserted
        cocotb.start_soon(core_clock(dut.clk).start(start_high=False))
        high = self.bus_period_ps // 2
        cocotb.start_soon(Clock(dut.s_axil_aclk, self.bus_period_ps, period_high=high,
                                unit="ps").start(start_high=False))
        for component in self.components:
            component.drive()
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.s_axil_aclk,
                                  dut.s_axil_aresetn, reset_active_level=False)
        cocotb.start_soon(self._loop())
        if reset:
            await Timer(5 * max(self.bus_period_ps, CLK_PERIOD_PS), unit="ps")
            dut.s_axil_aresetn.value = 1
            dut.rst_n.value = 1
            await self.core_cycles(8)

    async def _loop(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            for component in self.components:
                component.drive()
            await FallingEdge(clk)
            self.cycle += 1
            for component in self.components:
                component.sample()

    async def core_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def bus_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.s_axil_aclk)

    async def reset_core(self, cycles=6, offset_ps=None):
        """Assert rst_n at any moment, hold it for ``cycles`` core cycles, release it
        just after a rising edge. Staged descriptor words are forgotten."""
        if offset_ps is not None:
            await Timer(offset_ps, unit="ps")
        self.dut.rst_n.value = 0
        self.staged = [None] * DESC_WORDS
        await self.core_cycles(cycles)
        self.dut.rst_n.value = 1

    async def reset_bus(self, cycles=4, offset_ps=None):
        """Assert s_axil_aresetn alone, hold it for ``cycles`` bus cycles."""
        if offset_ps is not None:
            await Timer(offset_ps, unit="ps")
        self.dut.s_axil_aresetn.value = 0
        await self.bus_cycles(cycles)
        self.dut.s_axil_aresetn.value = 1

    def clear_streams(self):
        for component in self.components:
            component.clear()

    # ---- registers ---------------------------------------------------------

    @staticmethod
    def offset(name_or_offset):
        if isinstance(name_or_offset, int):
            return name_or_offset
        return regmap.REGISTERS[name_or_offset].offset

    async def read_resp(self, register):
        """Read a register by name or offset. Returns (value, resp), or (None, None)
        when a bus reset dropped the access before its response."""
        result = await self.axil.read(self.offset(register), 4)
        if result is None:
            return None, None
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_resp(self, register, value, strobe_bytes=None):
        """Write a register by name or offset. Returns the resp code, or None when
        a bus reset dropped the access before its response.

        ``strobe_bytes`` writes only a run of bytes, e.g. (2, 1) writes byte 2.
        """
        address = self.offset(register)
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        if strobe_bytes is not None:
            first, count = strobe_bytes
            result = await self.axil.write(address + first, data[first:first + count])
        else:
            result = await self.axil.write(address, data)
        return None if result is None else int(result.resp)

    async def read(self, register, expect_resp=OKAY):
        value, resp = await self.read_resp(register)
        assert resp == expect_resp, f"read {register}: resp {resp}, expected {expect_resp}"
        return value

    async def write(self, register, value, expect_resp=OKAY):
        resp = await self.write_resp(register, value)
        assert resp == expect_resp, f"write {register}: resp {resp}, expected {expect_resp}"

    async def read_field(self, register, field_name):
        return regmap.field(register, field_name, await self.read(register))

    # ---- descriptors -------------------------------------------------------

    async def stage_descriptor(self, descriptor):
        """Write the DESC_DATA words that differ from the staged copy."""
        words = descriptor.to_words() if isinstance(descriptor, Descriptor) else list(descriptor)
        for index, word in enumerate(words):
            if self.staged[index] != word:
                await self.write(f"DESC_DATA[{index}]", word)
                self.staged[index] = word

    async def push_descriptor(self, descriptor, expect_resp=OKAY):
        """Stage a descriptor and push it. Returns the DESC_PUSH resp code."""
        await self.stage_descriptor(descriptor)
        resp = await self.write_resp("DESC_PUSH", 0)
        assert expect_resp is None or resp == expect_resp, \
            f"DESC_PUSH resp {resp}, expected {expect_resp}"
        return resp

    # ---- symbols -----------------------------------------------------------

    def subcarriers(self, group_active):
        return group_active * GROUP_SC

    def layer_symbol(self, slot, lanes_per_beat):
        """Beats of one downlink symbol; ``lanes_per_beat`` is a list of 16-lane lists."""
        count = len(lanes_per_beat)
        return [Beat(pack_iq(lanes), symbol_tuser(slot, index == 0), index == count - 1)
                for index, lanes in enumerate(lanes_per_beat)]

    def ant_symbol(self, slot, antennas_per_beat):
        """Beats per port of one uplink symbol; ``antennas_per_beat`` lists NUM_ANT samples."""
        count = len(antennas_per_beat)
        per_port = [[] for _ in range(self.ports)]
        for index, samples in enumerate(antennas_per_beat):
            user = symbol_tuser(slot, index == 0)
            for port in range(self.ports):
                per_port[port].append(Beat(pack_iq(samples[8 * port:8 * port + 8]), user,
                                           index == count - 1))
        return per_port
