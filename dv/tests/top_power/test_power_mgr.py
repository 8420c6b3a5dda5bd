# ============================================================================
# test_power_mgr.py
# Power manager gates and counters against a cycle model
# ============================================================================

import pathlib
import random
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer  # noqa: E402

from common import runner  # noqa: E402

NUM_COLUMN   = runner.PRESETS["layout"][4]
MAX_COLUMN   = 8
NUM_ENG_UNIT = 7
PM_COUNT_W   = 32

# A narrow counter fills its window within a short run
COUNT_W = 6
WINDOW_MAX = (1 << COUNT_W) - 1


# ----------------------------------------------------------------------------
# Status word
# ----------------------------------------------------------------------------

def unpack_status(word):
    """Fields of ivm_pm_status_t, least significant field first."""
    def take(position, width):
        return (word >> position) & ((1 << width) - 1)

    unit_base = 0
    column_base = NUM_ENG_UNIT * PM_COUNT_W
    window_base = column_base + MAX_COLUMN * PM_COUNT_W
    return {
        "unit_cycles": [take(unit_base + u * PM_COUNT_W, PM_COUNT_W)
                        for u in range(NUM_ENG_UNIT)],
        "column_cycles": [take(column_base + c * PM_COUNT_W, PM_COUNT_W)
                          for c in range(MAX_COLUMN)],
        "window": take(window_base, PM_COUNT_W),
        "unit_enable": take(window_base + PM_COUNT_W, NUM_ENG_UNIT),
        "column_enable": take(window_base + PM_COUNT_W + NUM_ENG_UNIT, MAX_COLUMN),
    }


# ----------------------------------------------------------------------------
# Cycle model
# ----------------------------------------------------------------------------

class PowerModel:
    def __init__(self, column_gates):
        self.gates = NUM_COLUMN if column_gates else 0
        self.column_enable = 0
        self.unit_enable = 0
        self.window = 0
        self.column_cycles = [0] * MAX_COLUMN
        self.unit_cycles = [0] * NUM_ENG_UNIT

    def column_gate(self, column_active, force_on):
        mask = (1 << self.gates) - 1
        return (column_active | (mask if force_on else 0)) & mask

    def unit_gate(self, unit_active, force_on):
        return unit_active | ((1 << NUM_ENG_UNIT) - 1 if force_on else 0)

    def clock(self, column_active, unit_active, force_on, freeze, clear):
        column_enable = self.column_enable
        unit_enable = self.unit_enable
        if clear:
            self.window = 0
            self.column_cycles = [0] * MAX_COLUMN
            self.unit_cycles = [0] * NUM_ENG_UNIT
        elif not freeze and self.window != WINDOW_MAX:
            self.window += 1
            for c in range(self.gates):
                self.column_cycles[c] += (column_enable >> c) & 1
            for u in range(NUM_ENG_UNIT):
                self.unit_cycles[u] += (unit_enable >> u) & 1
        self.column_enable = self.column_gate(column_active, force_on)
        self.unit_enable = self.unit_gate(unit_active, force_on)

    def status(self):
        return {
            "unit_cycles": self.unit_cycles,
            "column_cycles": self.column_cycles,
            "window": self.window,
            "unit_enable": self.unit_enable,
            "column_enable": self.column_enable,
        }


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

def drive(dut, column_active, unit_active, force_on, freeze, clear):
    dut.ctrl_i.value = (force_on << 2) | (freeze << 1) | clear
    dut.column_active_i.value = column_active & ((1 << len(dut.column_active_i)) - 1)
    dut.unit_active_i.value = unit_active


@cocotb.test()
async def gates_and_counters(dut):
    """Random activity, force, freeze and clear, with runs that fill the window:
    gated clocks low in the low phase and open after an enabled edge, unit
    enables, registered enables and every counter against the model."""
    column_gates = int(dut.COLUMN_GATES.value)
    model = PowerModel(column_gates)
    rng = random.Random(31 + column_gates)
    ports = len(dut.column_clk_o)

    drive(dut, 0, 0, 0, 0, 0)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    checks = 0
    full_seen = 0
    for cycle in range(1500):
        # Long quiet stretches let the window fill between clears
        phase = (cycle // 150) % 4
        clear = int(phase != 3 and rng.random() < 0.01)
        freeze = int(rng.random() < (0.4 if phase == 1 else 0.05))
        force_on = int(rng.random() < (0.3 if phase == 2 else 0.05))
        column_active = rng.getrandbits(NUM_COLUMN)
        unit_active = rng.getrandbits(NUM_ENG_UNIT)
        await Timer(1, unit="ns")
        assert int(dut.column_clk_o.value) == 0, f"cycle {cycle}: gated clock high while clk is low"
        drive(dut, column_active, unit_active, force_on, freeze, clear)

        await Timer(2, unit="ns")
        expected_units = model.unit_gate(unit_active, force_on)
        assert int(dut.unit_clk_en_o.value) == expected_units, f"cycle {cycle}: unit enables"

        await RisingEdge(dut.clk)
        model.clock(column_active, unit_active, force_on, freeze, clear)
        await Timer(1, unit="ns")
        expected_clocks = model.column_gate(column_active, force_on) if column_gates else 0
        assert int(dut.column_clk_o.value) == expected_clocks & ((1 << ports) - 1), \
            f"cycle {cycle}: gated clocks {int(dut.column_clk_o.value):b}, " \
            f"expected {expected_clocks:b}"
        seen = unpack_status(int(dut.status_o.value))
        assert seen == model.status(), f"cycle {cycle}: status {seen}, model {model.status()}"
        full_seen += model.window == WINDOW_MAX
        checks += 1
        await FallingEdge(dut.clk)

    assert full_seen > 50, "the window never stayed full"
    assert any(model.column_cycles) or not column_gates
    dut._log.info(f"{checks} cycles checked, {full_seen} with a full window")


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("column_gates", [1, 0], ids=["columns", "no_columns"])
def test_power_mgr(column_gates):
    runner.run("ivm_power_mgr", "test_power_mgr",
               ["ivm_pkg.sv", "ivm_clock_gate.sv", "ivm_power_mgr.sv"], preset="layout",
               params={"COLUMN_GATES": column_gates, "COUNT_W": COUNT_W},
               build_name=f"power_mgr_{column_gates}")
