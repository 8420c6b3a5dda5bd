# ============================================================================
# duty.py
# Per-cycle traces and duty of enable signals
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge


class DutyCounter:
    """Samples enable signals once per core cycle.

    Every bit that is ever 1 is kept in ``rises`` with its first cycle. The
    signals named in ``traced`` also keep one value per cycle, so that a duty
    can be taken over any window afterwards. ``sample`` is called on the
    falling edge of the core clock, either by an environment that lists the
    counter among its components or by ``run``.
    """

    def __init__(self, signals, now, traced=()):
        self.signals = dict(signals)
        self.widths = {name: len(handle) for name, handle in self.signals.items()}
        self.now = now
        self.traced = set(traced)
        self.trace = {name: {} for name in self.traced}
        self.rises = {}
        self.unknown = []
        self.watching = True

    # Environment hooks
    def drive(self):
        pass

    def clear(self):
        pass

    def run(self, clock):
        async def loop():
            while True:
                await FallingEdge(clock)
                self.sample()
        return cocotb.start_soon(loop())

    def sample(self):
        if not self.watching:
            return
        cycle = self.now()
        for name, handle in self.signals.items():
            raw = handle.value
            if not raw.is_resolvable:
                self.unknown.append((cycle, name, str(raw)))
                continue
            value = int(raw)
            if name in self.traced:
                self.trace[name][cycle] = value
            bit = 0
            while value >> bit:
                if value >> bit & 1 and (name, bit) not in self.rises:
                    self.rises[(name, bit)] = cycle
                bit += 1

    def duty(self, name, first, last):
        """Fraction of cycles first..last (inclusive) in which each bit of name is 1."""
        trace = self.trace[name]
        missing = [cycle for cycle in range(first, last + 1) if cycle not in trace]
        if missing or last < first:
            raise AssertionError(f"{name}: no sample in {len(missing)} cycles of "
                                 f"{first}..{last}")
        cycles = last - first + 1
        return [sum(trace[cycle] >> bit & 1 for cycle in range(first, last + 1)) / cycles
                for bit in range(self.widths[name])], cycles

    def risen(self, name, bits=None):
        """Bits of name (all, or those in bits) that were ever 1, with their first cycle."""
        bits = range(self.widths[name]) if bits is None else bits
        return {bit: self.rises[(name, bit)] for bit in bits if (name, bit) in self.rises}
