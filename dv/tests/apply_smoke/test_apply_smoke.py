# ============================================================================
# test_apply_smoke.py
# Apply array smoke tests against a NumPy reference
# ============================================================================

import os
import pathlib
import sys

import numpy as np
import pytest

import cocotb
from cocotb.triggers import RisingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402
from apply_bench import (DL, UL, ERR_PORT_MISMATCH, ERR_SYMBOL_LENGTH,  # noqa: E402
                         ERR_WATCHDOG, SUBCARRIERS, Bench, Group, Symbol)

SOURCES = [
    "ivm_pkg.sv",
    "ivm_fifo.sv",
    "ivm_ram_pkg.sv",
    "ivm_ram_1r1w.sv",
    "ivm_apply_buffer.sv",
    "ivm_apply_log_table.sv",
    "ivm_apply_tree.sv",
    "ivm_apply_scale.sv",
    "ivm_apply_column.sv",
    "ivm_apply_delay_line.sv",
    "ivm_apply_front.sv",
    "ivm_apply_loader.sv",
    "ivm_apply_issue.sv",
    "ivm_apply_dl_out.sv",
    "ivm_apply_ul_out.sv",
    "ivm_apply_sinr.sv",
    "ivm_apply_array.sv",
]

REPORT = pathlib.Path(os.environ.get("IVM_APPLY_REPORT", HERE.parents[2] / "build" / "apply_rates.txt"))


TESTS = {
    "full": ["rate_16", "rate_12", "rate_6", "column_duty", "overlap_16", "mixed_layers",
             "saturation_edge"],
    "layout": ["rate_4", "mixed_streams", "symbol_faults", "column_duty", "reset_in_traffic",
               "saturation_edge"],
}


def sizes(dut):
    num_ant = len(dut.s_ant_tvalid) * 8
    num_col = len(dut.column_enable_o)
    return num_ant, num_col


def fill_bank(bench, bank, groups, layers, dl_exp=-2, ul_exp=-3, **kw):
    rng = bench.rng
    for g in groups:
        users = sorted(rng.choice(bench.num_layer, size=layers, replace=False))
        mask = sum(1 << int(u) for u in users)
        lanes = rng.permutation(16)
        bench.banks[bank].groups[g] = Group(rng, bench.num_ant, mask, lanes, dl_exp, ul_exp, **kw)
    bench.banks[bank].gain = [int(x) for x in rng.integers(1, 1 << 31, size=16)]
    bench.banks[bank].error = [int(x) for x in rng.integers(1, 1 << 27, size=16)]


def record(name, text):
    REPORT.parent.mkdir(parents=True, exist_ok=True)
    with REPORT.open("a") as handle:
        handle.write(f"{name}: {text}\n")


async def rate_run(dut, layers, symbols=2, groups=4):
    """Unpaced streams at one layer count: exact outputs and cycles per subcarrier."""
    num_ant, num_col = sizes(dut)
    bench = Bench(dut, num_ant, num_col, seed=layers)
    bench.num_layer = 16 if num_ant == 64 else 4
    bench.num_group = groups
    fill_bank(bench, 0, range(groups), layers)
    bench.dut.gain_sum_i.value = 0
    await bench.start()
    dut.gain_sum_i.value = bench.gain_sums()
    for slot in range(symbols):
        bench.send(bench.make_symbol(DL, 5, serve=(1, 0, 0)))
    await bench.wait_idle()
    for slot in range(symbols):
        bench.send(bench.make_symbol(UL, 5, serve=(1, 0, 0)))
    await bench.wait_idle()

    sat = bench.check_downlink()
    assert [bench.sat_ant[p] for p in range(bench.ports)] == [sat[p] for p in range(bench.ports)]
    sat = bench.check_uplink()
    assert [bench.sat_lane[i] for i in range(16)] == [sat[i] for i in range(16)]
    assert bench.sym_ends[DL] == symbols and bench.sym_ends[UL] == symbols
    assert not bench.errors, f"unexpected errors {bench.errors}"

    for direction, name in ((DL, "downlink"), (UL, "uplink")):
        timing = bench.symbol_timing(direction)
        inner = [(last - first) / (count - 1) for first, last, count in timing]
        period = (timing[-1][1] - timing[0][1]) / (symbols - 1) if symbols > 1 else 0
        per_sub = period / (groups * SUBCARRIERS) if period else 0
        text = (f"{num_ant} antennas, {layers} layers, {name}: "
                f"{max(inner):.3f} cycles per subcarrier inside a symbol, "
                f"symbol period {period:.0f} cycles for {groups * SUBCARRIERS} subcarriers "
                f"({per_sub:.3f} per subcarrier)")
        dut._log.info(text)
        record("rate", text)

        # One pass per cycle, ceil(K / NUM_COLUMN) passes per subcarrier
        passes = -(-layers // num_col)
        assert abs(max(inner) - passes) < 0.01, \
            f"{name}: {max(inner):.3f} cycles per subcarrier, expected {passes}"
    return bench


@cocotb.test()
async def rate_16(dut):
    """16 layers: three passes per subcarrier."""
    bench = await rate_run(dut, 16)
    timing = bench.symbol_timing(DL)
    assert max((b - a) / (n - 1) for a, b, n in timing) <= 3.05


@cocotb.test()
async def rate_12(dut):
    await rate_run(dut, 12)


@cocotb.test()
async def rate_6(dut):
    await rate_run(dut, 6)


@cocotb.test()
async def rate_4(dut):
    await rate_run(dut, 4)


def check_reads(bench):
    """Weight reads only for live groups and active layers, side reads only in served symbols."""
    for _, req in bench.ws_reads:
        group = bench.banks[req["bank"]].groups.get(req["group"])
        assert group is not None and group.live, f"weight read of a dead group {req}"
        assert req["layer"] < len(group.lanes()), f"weight read of an inactive layer {req}"


@cocotb.test()
async def mixed_streams(dut):
    """Both streams paced at the full-band rate with output backpressure, zero
    groups and zero symbols."""
    num_ant, num_col = sizes(dut)
    bench = Bench(dut, num_ant, num_col, seed=7)
    bench.num_layer = 4
    bench.num_group = 4
    fill_bank(bench, 0, [0, 1, 3], 4, dl_exp=-1, ul_exp=-2)
    bench.banks[0].groups[1].muted = True
    fill_bank(bench, 1, [0, 1, 2, 3], 2, dl_exp=1, ul_exp=0)
    bench.banks[1].error[0] = 0
    bench.pace = {DL: 4, UL: 4}
    bench.out_ready_prob = 0.7
    await bench.start()
    dut.gain_sum_i.value = bench.gain_sums()

    for slot, serve in ((10, (1, 0, 0)), (10, (1, 0, 0)), (11, (1, 1, 0)), (9, (1, 0, 1)),
                        (12, (0, 0, 0)), (11, (1, 1, 0))):
        bench.send(bench.make_symbol(DL, slot, serve=serve))
    for slot, serve in ((10, (1, 0, 0)), (11, (1, 1, 0)), (12, (0, 0, 0)), (11, (1, 1, 0))):
        bench.send(bench.make_symbol(UL, slot, serve=serve))
    await bench.wait_idle()

    sat = bench.check_downlink()
    assert [bench.sat_ant[p] for p in range(bench.ports)] == [sat[p] for p in range(bench.ports)]
    assert sum(sat.values()) > 0, "no downlink saturation exercised"
    sat = bench.check_uplink()
    assert [bench.sat_lane[i] for i in range(16)] == [sat[i] for i in range(16)]
    assert bench.sym_ends[DL] == 6 and bench.sym_ends[UL] == 4
    assert not bench.errors, f"unexpected errors {bench.errors}"
    check_reads(bench)
    live = sum(1 for d in (DL, UL) for symbol in bench.sent[d]
               if symbol.serve[0] and not symbol.serve[2])
    assert len(bench.side_reads) == live * bench.num_group, f"{len(bench.side_reads)} side reads"


@cocotb.test()
async def symbol_faults(dut):
    """Early, late and missing tlast, a port mismatch and the watchdog."""
    num_ant, num_col = sizes(dut)
    bench = Bench(dut, num_ant, num_col, seed=11)
    bench.num_layer = 4
    bench.num_group = 4
    bench.watchdog = 300
    fill_bank(bench, 0, range(4), 3, dl_exp=-3, ul_exp=-4)
    await bench.start()
    dut.gain_sum_i.value = bench.gain_sums()

    early = bench.make_symbol(DL, 20)
    early.faults["early_last"] = 100
    late = bench.make_symbol(DL, 20, extra=5)
    late.faults["late"] = 5
    cut = bench.make_symbol(DL, 20)
    cut.faults["truncate"] = 120
    for symbol in (early, late, cut, bench.make_symbol(DL, 20)):
        bench.send(symbol)

    mismatch = bench.make_symbol(UL, 20)
    mismatch.faults["mismatch"] = 50
    stall = bench.make_symbol(UL, 20)
    stall.faults["stall"] = (60, 700)
    for symbol in (mismatch, stall, bench.make_symbol(UL, 20)):
        bench.send(symbol)
    await bench.wait_idle()

    bench.check_downlink()
    bench.check_uplink()
    expected = sorted([(ERR_SYMBOL_LENGTH, 20, 100 // SUBCARRIERS),
                       (ERR_SYMBOL_LENGTH, 20, 3),
                       (ERR_SYMBOL_LENGTH, 20, 120 // SUBCARRIERS),
                       (ERR_PORT_MISMATCH, 20, 50 // SUBCARRIERS),
                       (ERR_WATCHDOG, 20, 60 // SUBCARRIERS)])
    assert sorted(bench.errors) == expected, f"errors {bench.errors}"
    assert bench.sym_ends[DL] == 4 and bench.sym_ends[UL] == 3


@cocotb.test()
async def column_duty(dut):
    """4 layers, a quarter of the groups scheduled, streams paced at 4 cycles."""
    num_ant, num_col = sizes(dut)
    bench = Bench(dut, num_ant, num_col, seed=13)
    bench.num_layer = 16 if num_ant == 64 else 4
    bench.num_group = 8
    fill_bank(bench, 0, [1, 6], 4)
    bench.pace = {DL: 4, UL: 4}
    await bench.start()
    dut.gain_sum_i.value = bench.gain_sums()
    bench.count_enables = True
    for _ in range(2):
        bench.send(bench.make_symbol(DL, 30))
    await bench.wait_idle()
    for _ in range(2):
        bench.send(bench.make_symbol(UL, 30))
    await bench.wait_idle()
    bench.check_downlink()
    bench.check_uplink()
    for direction, name in ((DL, "downlink"), (UL, "uplink")):
        duty, cycles = bench.column_duty(direction)
        text = (f"{num_ant} antennas, {name}, 4 layers, 2 of 8 groups scheduled, "
                f"4 cycles per subcarrier: column enable duty "
                + ", ".join(f"{d:.1%}" for d in duty) + f" over {cycles} cycles")
        dut._log.info(text)
        record("power", text)
        # One pass per subcarrier needs the full preset; the layout preset
        # takes two passes at 4 layers and is recorded only.
        if num_ant == 64:
            assert max(duty) <= 0.12, text


@cocotb.test()
async def overlap_16(dut):
    """Both streams at 16 layers and 4 cycles per subcarrier need 6 cycles of
    array time per 4: the downlink keeps its pace and the uplink falls behind."""
    num_ant, num_col = sizes(dut)
    bench = Bench(dut, num_ant, num_col, seed=17)
    bench.num_layer = 16
    bench.num_group = 4
    fill_bank(bench, 0, range(4), 16)
    bench.pace = {DL: 4, UL: 4}
    await bench.start()
    dut.gain_sum_i.value = bench.gain_sums()
    for _ in range(3):
        bench.send(bench.make_symbol(DL, 40))
        bench.send(bench.make_symbol(UL, 40))
    await bench.wait_idle()
    bench.check_downlink()
    bench.check_uplink()
    assert not bench.errors

    # A downlink group waits at most for two uplink groups and its own load
    bound = 3 * SUBCARRIERS * 3 + 200
    lag = [out[1] - last for out, last in zip(bench.symbol_timing(DL), bench.last_in[DL])]
    ul_lag = [out[1] - last for out, last in zip(bench.symbol_timing(UL), bench.last_in[UL])]
    text = (f"overlap at 16 layers, 4 cycles per subcarrier on both streams: "
            f"downlink last-beat latency {lag}, uplink {ul_lag} cycles")
    dut._log.info(text)
    record("overlap", text)
    assert max(lag) <= bound, text


@cocotb.test()
async def mixed_layers(dut):
    """Partial passes: 1, 7, 13 and 16 layers in one symbol, input paced at 3
    cycles per subcarrier and random output backpressure."""
    num_ant, num_col = sizes(dut)
    bench = Bench(dut, num_ant, num_col, seed=29)
    bench.num_layer = 16
    bench.num_group = 4
    for group, layers in enumerate((1, 7, 13, 16)):
        fill_bank(bench, 1, [group], layers, dl_exp=-1, ul_exp=-2)
    bench.pace = {DL: 3, UL: 3}
    bench.out_ready_prob = 0.9
    await bench.start()
    dut.gain_sum_i.value = bench.gain_sums()
    bench.send(bench.make_symbol(DL, 60, serve=(1, 1, 0)))
    bench.send(bench.make_symbol(UL, 60, serve=(1, 1, 0)))
    await bench.wait_idle()
    bench.check_downlink()
    bench.check_uplink()
    check_reads(bench)
    assert len(bench.ws_reads) == 2 * (1 + 7 + 13 + 16) * num_ant // 16
    assert not bench.errors


@cocotb.test()
async def reset_in_traffic(dut):
    """A core reset in mid-traffic, then clean symbols on both streams."""
    num_ant, num_col = sizes(dut)
    first = Bench(dut, num_ant, num_col, seed=19)
    first.num_layer = 4
    first.num_group = 2
    fill_bank(first, 0, range(2), 4)
    first.pace = {DL: 2, UL: 3}
    await first.start()
    dut.gain_sum_i.value = first.gain_sums()
    for _ in range(2):
        first.send(first.make_symbol(DL, 50))
        first.send(first.make_symbol(UL, 50))
    for _ in range(150):
        await RisingEdge(dut.clk)
    assert first.ant_beats[0] or first.layer_beats, "no traffic before the reset"
    first.running = False

    second = Bench(dut, num_ant, num_col, seed=23)
    second.num_layer = 4
    second.num_group = 2
    fill_bank(second, 1, range(2), 3)
    second.out_ready_prob = 0.8
    await second.start(clock=False, reset_check=True)
    dut.gain_sum_i.value = second.gain_sums()
    second.send(second.make_symbol(DL, 51, serve=(1, 1, 0)))
    second.send(second.make_symbol(UL, 51, serve=(1, 1, 0)))
    await second.wait_idle()
    second.check_downlink()
    second.check_uplink()
    assert second.sym_ends[DL] == 1 and second.sym_ends[UL] == 1
    assert not second.errors


@cocotb.test()
async def saturation_edge(dut):
    """Outputs of exactly 32767 and -32768 pass unsaturated, 32768 saturates."""
    num_ant, num_col = sizes(dut)
    bench = Bench(dut, num_ant, num_col, seed=99)
    bench.num_layer = 16 if num_ant == 64 else 4
    bench.num_group = 1
    group = Group(bench.rng, num_ant, 1, list(range(16)), 11, 11)
    group.re[:] = 0
    group.im[:] = 0
    group.re[DL, 0, :] = 1
    group.re[UL, 0, 0] = 1
    group.re[UL, 0, 1] = 1
    bench.banks[0].groups[0] = group
    dut.gain_sum_i.value = 0
    await bench.start()

    # Lane 0 carries 32767, -32768, then 32767 again on every subcarrier
    count = SUBCARRIERS
    edge = np.resize(np.array([32767, -32768, 32767]), count)
    layer_re = np.zeros((count, 16), dtype=np.int64)
    layer_re[:, 0] = edge
    bench.send(Symbol(DL, 5, layer_re, np.zeros_like(layer_re)))
    await bench.wait_idle()

    # Antennas 0 and 1 sum to 32767, -32768 and 32768
    ant_re = np.zeros((count, num_ant), dtype=np.int64)
    ant_re[:, 0] = np.resize(np.array([32767, -32768, 32767]), count)
    ant_re[:, 1] = np.resize(np.array([0, 0, 1]), count)
    bench.send(Symbol(UL, 5, ant_re, np.zeros_like(ant_re)))
    await bench.wait_idle()

    sat = bench.check_downlink()
    assert sum(sat.values()) == 0, "downlink edge values must not saturate"
    assert [bench.sat_ant[p] for p in range(bench.ports)] == [0] * bench.ports
    sat = bench.check_uplink()
    assert sat[0] == count // 3, "only the sum of 32768 saturates"
    assert [bench.sat_lane[i] for i in range(16)] == [sat[i] for i in range(16)]


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", ["full", "layout"])
def test_apply_smoke(preset):
    runner.run(
        "ivm_apply_array",
        "test_apply_smoke",
        SOURCES,
        preset=preset,
        build_name=f"app_{preset}",
        testcase=TESTS[preset],
    )
