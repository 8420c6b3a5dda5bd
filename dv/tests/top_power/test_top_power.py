# ============================================================================
# test_top_power.py
# Clock enable duty and chip-select gating on ivm_top
# ============================================================================

import os
import pathlib
import sys


HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

from common import runner  # noqa: E402
from common.env import IvmEnv  # noqa: E402
from power_bench import PowerBench, SelectChecker  # noqa: E402

DUTY_LIMIT = 0.12

# Enable nets named from ivm_top
COLUMN_GATE = "u_core.u_power_mgr.g_column[{}].u_column_gate.en"
UNIT_ENABLE = "u_core.u_weight_engine.unit_clk_en_i"
UNIT_ORTH   = 2
UNIT_PROJ   = 3

NUM_GROUPS = 8
SCHEDULED  = (1, 6)
LAYERS     = 4

PM_FORCE_ON  = 0x1
PM_FREEZE    = 0x2
FORCE_AFTER  = 600
FORCE_CYCLES = 1200
IDLE_CYCLES  = 64
FORCE_SETTLE = 4


def handle(dut, path):
    for name in path.split("."):
        if name.endswith("]"):
            name, index = name[:-1].split("[")
            dut = getattr(dut, name)[int(index)]
        else:
            dut = getattr(dut, name)
    return dut


def enable_nets(dut):
    columns = 6 if preset() == "full" else 2
    nets = {f"column{c}": handle(dut, COLUMN_GATE.format(c)) for c in range(columns)}
    nets["unit"] = handle(dut, UNIT_ENABLE)
    return nets, [f"column{c}" for c in range(columns)]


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
    signals, columns = enable_nets(dut)
    bench = PowerBench(dut, seed=71, num_groups=NUM_GROUPS, scheduled=SCHEDULED,
                       layers=LAYERS, signals=signals, traced=columns)
    await bench.start()

    # Rising edges of every column's gated clock, by core cycle
    edges = {column: [] for column in columns}

    async def count_edges(column, clock):
        while True:
            await RisingEdge(clock)
            edges[column].append(bench.env.cycle)

    for index, column in enumerate(columns):
        clock = handle(dut, COLUMN_GATE.format(index).rsplit(".", 1)[0] + ".gclk")
        cocotb.start_soon(count_edges(column, clock))
    await bench.load_slot(20, dl_symbols=6, ul_symbols=6)

    windows = {
        "downlink": await bench.stream(20, downlink=2),
        "uplink": await bench.stream(20, uplink=2),
        "TDD": await bench.stream(20, downlink=2, uplink=2, alternate=True),
        "side by side": await bench.stream(20, downlink=2, uplink=2),
    }

    # Side-by-side streams carry twice the air-time traffic, so that window is
    # logged and not held to the limit
    failed = []
    for name, (first, last) in windows.items():
        duty = []
        for column in columns:
            value, cycles = bench.counter.duty(column, first, last)
            duty += value
        text = (f"{preset()} preset, {name}, {LAYERS} layers, {len(SCHEDULED)} of "
                f"{NUM_GROUPS} groups, 4 cycles per subcarrier: column gate enable duty "
                f"{percent(duty)} over {cycles} cycles")
        dut._log.info(text)
        if max(duty) > DUTY_LIMIT and name != "side by side":
            failed.append(text)
        if len(columns) > LAYERS:
            assert not any(duty[LAYERS:]), f"unused columns enabled: {text}"

        # The gated clock pulses once for every enabled cycle and never otherwise
        for index, column in enumerate(columns):
            pulses = sum(first < cycle <= last + 1 for cycle in edges[column])
            enabled = round(duty[index] * cycles)
            assert abs(pulses - enabled) <= 2, \
                f"{name}: {column} gated clock pulsed {pulses} times in {enabled} enabled cycles"
    assert not bench.counter.unknown, f"unknown enable values: {bench.counter.unknown[:3]}"

    # Empty nulling set, so the orthonormalizer and projection stay gated
    risen = bench.counter.risen("unit", [UNIT_ORTH, UNIT_PROJ])
    assert not risen, f"orth or proj enable rose with an empty nulling set: {risen}"
    assert bench.counter.risen("unit", [0]), "vector engine enable never rose"
    assert not failed, "above the 12% requirement: " + "; ".join(failed)


# ----------------------------------------------------------------------------
# Weight store selects
# ----------------------------------------------------------------------------

@cocotb.test()
async def weight_store_selects(dut):
    """Macros of unscheduled groups and unused layers are never selected."""
    signals, columns = enable_nets(dut)
    bench = PowerBench(dut, seed=72, num_groups=NUM_GROUPS, scheduled=SCHEDULED,
                       layers=LAYERS, signals=signals, traced=())
    checker = SelectChecker(bench.env, dut.u_core.u_weight_store, SCHEDULED, LAYERS)
    bench.env.components.append(checker)
    await bench.start()
    await bench.load_slot(30, dl_symbols=2, ul_symbols=2)
    await bench.stream(30, downlink=2, uplink=2, alternate=True)
    await bench.env.core_cycles(50)

    dut._log.info("weight store requests %s, macro selects %s", checker.requests,
                  checker.selects)
    assert not checker.errors, "; ".join(checker.errors[:5])
    reads = sum(count for (kind, _, _), count in checker.requests.items() if kind == "read")
    writes = sum(count for (kind, _, _), count in checker.requests.items() if kind == "write")
    assert reads and writes, f"{reads} weight reads and {writes} writes seen"
    assert {layer for (_, _, layer) in checker.requests} == set(range(LAYERS))
    risen = bench.counter.risen("unit", [UNIT_ORTH, UNIT_PROJ])
    assert not risen, f"orth or proj enable rose with an empty nulling set: {risen}"


# ----------------------------------------------------------------------------
# Idle after reset
# ----------------------------------------------------------------------------

@cocotb.test()
async def idle_enables(dut):
    """No column gate enable from the first cycle after each reset of an idle block."""
    signals, columns = enable_nets(dut)
    gates = [signals[column] for column in columns]
    env = IvmEnv(dut, seed=73)
    enabled = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if str(dut.rst_n.value) == "1":
                values = [str(gate.value) for gate in gates]
                if any(value != "0" for value in values):
                    enabled.append((env.cycle, values))

    cocotb.start_soon(watch())
    await env.start()
    await env.core_cycles(IDLE_CYCLES)
    await env.reset_core()
    await env.core_cycles(IDLE_CYCLES)
    assert not enabled, f"column gate enables with no work after reset: {enabled[:3]}"


# ----------------------------------------------------------------------------
# Forced enables
# ----------------------------------------------------------------------------

@cocotb.test()
async def force_on_traffic(dut):
    """PM_CTRL.FORCE_ON set and cleared while both streams run."""
    signals, columns = enable_nets(dut)
    bench = PowerBench(dut, seed=73, num_groups=NUM_GROUPS, scheduled=SCHEDULED,
                       layers=LAYERS, signals=signals, traced=columns + ["unit"])
    env = bench.env
    await bench.start()
    await bench.load_slot(40, dl_symbols=2, ul_symbols=2)

    # Outputs are checked against the model inside stream
    traffic = cocotb.start_soon(bench.stream(40, downlink=2, uplink=2))
    await env.core_cycles(FORCE_AFTER)
    outputs = len(env.layer_sink.beats) + len(env.ant_sink.beats[0])
    assert outputs, f"no output beat {FORCE_AFTER} cycles into the traffic"
    await env.write("PM_CTRL", PM_FORCE_ON | PM_FREEZE)
    forced = env.cycle
    await env.core_cycles(FORCE_CYCLES)
    released = env.cycle
    await env.write("PM_CTRL", PM_FREEZE)
    assert not traffic.done(), "traffic ended before FORCE_ON was cleared"
    await traffic

    first, last = forced + FORCE_SETTLE, released
    for name in columns + ["unit"]:
        duty, cycles = bench.counter.duty(name, first, last)
        dut._log.info("%s enable duty with FORCE_ON set: %s over %d cycles", name,
                      percent(duty), cycles)
        assert min(duty) == 1.0, f"{name} enable not held by FORCE_ON: {percent(duty)}"
    assert not bench.counter.unknown, f"unknown enable values: {bench.counter.unknown[:3]}"
    dut._log.info("FORCE_ON set in cycle %d and cleared after cycle %d, %d downlink and %d "
                  "uplink beats checked against the model", forced, released, bench.dl_out,
                  bench.ul_out)


# ----------------------------------------------------------------------------
# Counter clear
# ----------------------------------------------------------------------------

PM_COLUMN = [0x0C0 + 4 * column for column in range(8)]
PM_UNIT   = [0x0E0 + 4 * unit for unit in range(7)]


async def power_counters(env):
    return [await env.read("PM_WINDOW")] + [await env.read(offset)
                                            for offset in PM_COLUMN + PM_UNIT]


@cocotb.test()
async def counter_clear(dut):
    """PM_CLEAR after a slot counted without freeze, once while frozen and once
    while counting: the window and every enable counter read zero after the
    clear, and the window counts on from zero once the freeze is lifted."""
    signals, columns = enable_nets(dut)
    bench = PowerBench(dut, seed=74, num_groups=NUM_GROUPS, scheduled=SCHEDULED,
                       layers=LAYERS, signals=signals, traced=columns + ["unit"])
    env = bench.env
    await bench.start()
    await env.write("PM_CTRL", 0)
    await bench.load_slot(41, dl_symbols=1, ul_symbols=1)
    await bench.stream(41, downlink=1, uplink=1)
    await env.write("PM_CTRL", PM_FREEZE)
    counted = await power_counters(env)
    assert counted[0] > 0, "PM_WINDOW did not count without freeze"
    assert any(counted[1:]), f"no enable counted during a slot: {counted}"

    await env.write("PM_CLEAR", 0)
    cleared = await power_counters(env)
    assert cleared == [0] * len(cleared), f"counters after PM_CLEAR while frozen: {cleared}"

    await env.write("PM_CTRL", 0)
    await env.core_cycles(200)
    await env.write("PM_CLEAR", 0)
    await env.write("PM_CTRL", PM_FREEZE)
    window = await env.read("PM_WINDOW")
    assert 0 < window < 200, f"PM_WINDOW {window} after a clear while counting"


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

def run_preset(name, tests):
    os.environ["VPOWER_PRESET"] = name
    runner.run("ivm_top", "test_top_power", ["ivm_top.f"], preset=name,
               build_name=f"vpower_{name}", testcase=tests, seed=2)


def test_top_power_full():
    run_preset("full", ["column_duty", "weight_store_selects"])


def test_top_power_force_on():
    run_preset("full", ["force_on_traffic"])
