# ============================================================================
# axi_mem.py
# AXI4 memory with latency, backpressure and error responses
# ============================================================================

import itertools
import random
from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory


SLVERR = 2
DECERR = 3


class AccessError(Exception):
    pass


class FaultWindow:
    """Answers ``resp`` (SLVERR or DECERR) for accesses inside [first, last] until
    ``count`` have failed."""

    def __init__(self, first, last, count=1, resp=SLVERR):
        self.first = first
        self.last = last
        self.count = count
        self.resp = resp
        self.hits = []

    def take(self, address, cycle):
        if self.count and self.first <= address <= self.last:
            self.count -= 1
            self.hits.append((cycle, address))
            return True
        return False


class DelayLine:
    """Stands in for a response channel and hands each response on after a
    random latency, keeping their order."""

    def __init__(self, channel, clock, rng, latency, now, field=None):
        self.channel = channel
        self.clock = clock
        self.rng = rng
        self.latency = latency
        self.now = now
        self.field = field
        self.override = None
        self.queue = deque()
        self.last_due = 0
        self.wake = Event()
        cocotb.start_soon(self._run())

    def _transaction_obj(self):
        return self.channel._transaction_obj()

    async def send(self, item):
        # The slave answers every failed access SLVERR, so a DECERR window swaps it here
        if self.override is not None and int(getattr(item, self.field)) == SLVERR:
            setattr(item, self.field, self.override)
            self.override = None
        due = max(self.last_due, self.now() + self.rng.randint(*self.latency))
        self.last_due = due
        self.queue.append((due, item))
        self.wake.set()

    def clear(self):
        self.queue.clear()
        self.channel.clear()

    async def _run(self):
        while True:
            if not self.queue:
                self.wake.clear()
                await self.wake.wait()
            await RisingEdge(self.clock)

            # Never hold a response across a wait, so that a reset clears them all
            while self.queue and self.queue[0][0] <= self.now() and not self.channel.full():
                self.channel.send_nowait(self.queue.popleft()[1])


# ----------------------------------------------------------------------------
# Memory ports
# ----------------------------------------------------------------------------

class _WritePort(AxiRamWrite):
    def __init__(self, owner, *args, **kwargs):
        self.owner = owner
        super().__init__(*args, **kwargs)

    async def _write(self, address, data):
        owner = self.owner
        for window in owner.write_faults:
            if window.take(address, owner.cycle):
                owner.errors.append(("write", owner.cycle, address))
                self.b_channel.override = window.resp
                raise AccessError(f"write fault at {address:#x}")
        owner.writes.append((owner.cycle, address, bytes(data)))
        await super()._write(address, data)


class _ReadPort(AxiRamRead):
    def __init__(self, owner, *args, **kwargs):
        self.owner = owner
        super().__init__(*args, **kwargs)

    async def _read(self, address, length):
        owner = self.owner
        for window in owner.read_faults:
            if window.take(address, owner.cycle):
                owner.errors.append(("read", owner.cycle, address))
                self.r_channel.override = window.resp
                raise AccessError(f"read fault at {address:#x}")
        owner.reads.append((owner.cycle, address, length))
        return await super()._read(address, length)


class SlaveMemory(Memory):
    """AxiRam of cocotbext-axi on an AXI4 master port, with a random response
    latency of ``latency`` = (low, high) cycles, random stalls on every channel
    at ``stall`` probability, and error windows. ``writes`` and ``reads`` log
    every accepted data beat with its cycle."""

    def __init__(self, dut, prefix, clock, reset, seed=1, size=2 ** 48,
                 latency=(20, 60), stall=0.25):
        super().__init__(size)
        self.rng = random.Random(seed)
        self.write_faults = []
        self.read_faults = []
        self.errors = []
        self.writes = []
        self.reads = []
        self.cycle = 0
        bus = AxiBus.from_prefix(dut, prefix)
        self.write_if = _WritePort(self, bus.write, clock, reset, reset_active_level=False,
                                   mem=self.mem)
        self.read_if = _ReadPort(self, bus.read, clock, reset, reset_active_level=False,
                                 mem=self.mem)
        now = lambda: self.cycle  # noqa: E731
        self.write_if.b_channel = DelayLine(self.write_if.b_channel, clock, self.rng, latency, now,
                                            field="bresp")
        self.read_if.r_channel = DelayLine(self.read_if.r_channel, clock, self.rng, latency, now,
                                           field="rresp")
        self.set_stall(stall)
        cocotb.start_soon(self._count(clock))

    async def _count(self, clock):
        while True:
            await RisingEdge(clock)
            self.cycle += 1

    def _pauses(self, probability):
        rng = random.Random(self.rng.random())
        return (rng.random() < probability for _ in itertools.count())

    def set_stall(self, probability):
        write_if, read_if = self.write_if, self.read_if
        channels = [write_if.aw_channel, write_if.w_channel, write_if.b_channel.channel,
                    read_if.ar_channel, read_if.r_channel.channel]
        for channel in channels:
            channel.set_pause_generator(self._pauses(probability) if probability else None)

    def set_latency(self, low, high):
        self.write_if.b_channel.latency = (low, high)
        self.read_if.r_channel.latency = (low, high)

    def fail_write(self, first, last, count=1, resp=SLVERR):
        window = FaultWindow(first, last, count, resp)
        self.write_faults.append(window)
        return window

    def fail_read(self, first, last, count=1, resp=SLVERR):
        window = FaultWindow(first, last, count, resp)
        self.read_faults.append(window)
        return window

    def written_lines(self, line=64):
        return {address // line * line for _, address, _ in self.writes}
