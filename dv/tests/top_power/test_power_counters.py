# ============================================================================
# test_power_counters.py
# Power manager enable counters against a cycle model
# ============================================================================

import pathlib
import random
import sys

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge  # noqa: E402

from common import runner  # noqa: E402
from common.packed import Array, Layout  # noqa: E402

# The counters are built 8 bits wide here, so a window fills after 255 cycles.
# The product keeps 32 bits (PM_COUNT_W).
COUNT_W      = 8
COUNT_MAX    = (1 << COUNT_W) - 1
PM_COUNT_W   = 32
MAX_COLUMN   = 8
NUM_UNIT     = 7
NUM_COLUMN   = 2

CLK_PERIOD_PS = 2712

PM_CTRL = Layout("ivm_pm_ctrl_t", [
    ("force_on", 1),
    ("freeze",   1),
    ("clear",    1),
])

PM_STATUS = Layout("ivm_pm_status_t", [
    ("column_enable", MAX_COLUMN),
    ("unit_enable",   NUM_UNIT),
    ("window",        PM_COUNT_W),
    ("column_cycles", Array(PM_COUNT_W, MAX_COLUMN)),
    ("unit_cycles",   Array(PM_COUNT_W, NUM_UNIT)),
])


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------

class CounterModel:
    """Enables registered one cycle, then counted while FREEZE is clear and the
    window is not full. A clear wins over counting in its cycle."""

    def __init__(self):
        self.column_q = 0
        self.unit_q = 0
        self.window = 0
        self.columns = [0] * MAX_COLUMN
        self.units = [0] * NUM_UNIT

    def step(self, ctrl, column_active, unit_active):
        column_en = (column_active | (((1 << NUM_COLUMN) - 1) if ctrl["force_on"] else 0))
        unit_en = unit_active | (((1 << NUM_UNIT) - 1) if ctrl["force_on"] else 0)
        if ctrl["clear"]:
            self.window = 0
            self.columns = [0] * MAX_COLUMN
            self.units = [0] * NUM_UNIT
        elif not ctrl["freeze"] and self.window != COUNT_MAX:
            self.window += 1
            for c in range(MAX_COLUMN):
                self.columns[c] += self.column_q >> c & 1
            for u in range(NUM_UNIT):
                self.units[u] += self.unit_q >> u & 1
        self.column_q = column_en
        self.unit_q = unit_en

    def status(self):
        return {"column_enable": self.column_q, "unit_enable": self.unit_q,
                "window": self.window, "column_cycles": list(self.columns),
                "unit_cycles": list(self.units)}


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------

@cocotb.test()
async def window_stop(dut):
    """Random enables, FORCE_ON, FREEZE and clears around full windows: every
    counter follows the model, and all of them stop together when the window
    is full and start again after a clear."""
    rng = random.Random(81)
    cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
    dut.rst_n.value = 0
    dut.ctrl_i.value = PM_CTRL.pack(force_on=0, freeze=1, clear=0)
    dut.column_active_i.value = 0
    dut.unit_active_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    model = CounterModel()
    mismatches = []
    full_cycles = 0
    stopped_windows = []
    column_rate = [0.1, 0.6]
    schedule = []
    # Phases: one window that fills with enables still active, a freeze inside
    # a window, a clear while full, FORCE_ON across a full window, and a clear
    # in the same cycle as counting
    for length, freeze, force, clear_at_end in [(40, 1, 0, True), (300, 0, 0, False),
                                                (120, 0, 0, True), (100, 0, 0, False),
                                                (50, 1, 0, False), (200, 0, 0, False),
                                                (30, 0, 1, True), (400, 0, 1, False),
                                                (10, 0, 0, True), (260, 0, 0, True)]:
        for index in range(length):
            schedule.append((freeze, force, clear_at_end and index == length - 1))

    for cycle, (freeze, force, clear) in enumerate(schedule):
        ctrl = {"force_on": force, "freeze": freeze, "clear": int(clear)}
        column_active = sum(int(rng.random() < column_rate[c]) << c for c in range(NUM_COLUMN))
        unit_active = rng.getrandbits(NUM_UNIT)
        dut.ctrl_i.value = PM_CTRL.pack(**ctrl)
        dut.column_active_i.value = column_active
        dut.unit_active_i.value = unit_active
        was_full = model.window == COUNT_MAX
        before = model.status()
        await RisingEdge(dut.clk)
        model.step(ctrl, column_active, unit_active)
        await FallingEdge(dut.clk)
        seen = PM_STATUS.unpack(int(dut.status_o.value))
        want = model.status()
        if seen != want and len(mismatches) < 5:
            mismatches.append(f"cycle {cycle}: {seen}, model {want}")
        if was_full and not clear:
            full_cycles += 1
            for name in ("window", "column_cycles", "unit_cycles"):
                if seen[name] != before[name] and len(mismatches) < 5:
                    mismatches.append(f"cycle {cycle}: {name} moved in a full window")
            if not stopped_windows or stopped_windows[-1] != before["column_cycles"][:NUM_COLUMN]:
                stopped_windows.append(before["column_cycles"][:NUM_COLUMN])

    assert not mismatches, "; ".join(mismatches)
    assert full_cycles > 300, f"only {full_cycles} cycles with a full window"
    assert len(stopped_windows) >= 2, f"windows that filled: {stopped_windows}"
    duties = [[count / COUNT_MAX for count in columns] for columns in stopped_windows]
    dut._log.info("%d cycles checked, %d of them with a full window; column counts of the "
                  "full windows %s, duty %s", len(schedule), full_cycles, stopped_windows,
                  [[f"{value:.1%}" for value in duty] for duty in duties])


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

def test_power_counters():
    runner.run("ivm_power_mgr", "test_power_counters",
               ["ivm_pkg.sv", "ivm_clock_gate.sv", "ivm_power_mgr.sv"], preset="layout",
               params={"COUNT_W": COUNT_W}, build_name="vpm_counters")
