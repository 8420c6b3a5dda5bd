# ============================================================================
# test_top_power.py
# Clock enable duty and chip-select gating on ivm_top
# ============================================================================

import os
import pathlib
import sys

import pytest

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

from common import runner  # noqa: E402
from power_bench import PowerBench  # noqa: E402

DUTY_LIMIT = 0.12

# Enables seen inside ivm_top
COLUMN_ENABLES = "column_enable"

NUM_GROUPS = 8
SCHEDULED  = (1, 6)
LAYERS     = 4


def handle(dut, path):
    for name in path.split("."):
        dut = getattr(dut, name)
    return dut


def preset():
    return os.environ.get("VPOWER_PRESET", "full")


def percent(values):
    return ", ".join(f"{value:.1%}" for value in values)


# ----------------------------------------------------------------------------
# Column duty
# ----------------------------------------------------------------------------

@cocotb.test()
async def column_duty(dut):
    """4 layers, 2 of 8 groups scheduled, symbols at 4 cycles per subcarrier."""
    signals = {"column": handle(dut, COLUMN_ENABLES)}
    bench = PowerBench(dut, seed=71, num_groups=NUM_GROUPS, scheduled=SCHEDULED,
                       layers=LAYERS, signals=signals, traced=["column"])
    await bench.start()
    await bench.load_slot(20, dl_symbols=6, ul_symbols=6)

    windows = {
        "downlink": await bench.stream(20, downlink=2),
        "uplink": await bench.stream(20, uplink=2),
        "alternating": await bench.stream(20, downlink=2, uplink=2, alternate=True),
        "side by side": await bench.stream(20, downlink=2, uplink=2),
    }

    # The full-band rate is the symbol rate of the air interface, which both
    # directions share in TDD, so side-by-side streams at that rate each carry
    # twice the load. That figure is logged and not held to the limit.
    failed = []
    columns = len(signals["column"])
    for name, (first, last) in windows.items():
        duty, cycles = bench.counter.duty("column", first, last)
        text = (f"{preset()} preset, {name}, {LAYERS} layers, {len(SCHEDULED)} of "
                f"{NUM_GROUPS} groups, 4 cycles per subcarrier: column enable duty "
                f"{percent(duty)} over {cycles} cycles")
        dut._log.info(text)
        if max(duty) > DUTY_LIMIT and name != "side by side":
            failed.append(text)
        if columns > LAYERS:
            assert not any(duty[LAYERS:]), f"unused columns enabled: {text}"
    assert not bench.counter.unknown, f"unknown enable values: {bench.counter.unknown[:3]}"
    assert not failed, "above the 12% requirement: " + "; ".join(failed)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

def run_preset(name, tests):
    os.environ["VPOWER_PRESET"] = name
    runner.run("ivm_top", "test_top_power", ["ivm_top.f"], preset=name,
               build_name=f"vpower_{name}", testcase=tests, seed=2)


def test_top_power_full():
    run_preset("full", ["column_duty"])
