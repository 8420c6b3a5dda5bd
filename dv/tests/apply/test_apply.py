# ============================================================================
# test_apply.py
# Unit tests of ivm_apply_array against the transaction model
# ============================================================================

import os
import pathlib
import sys

import pytest

HERE = pathlib.Path(__file__).resolve().parent
for path in (HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402

from apply_tb import ApplyBench, ReadyPattern  # noqa: E402
from common import runner  # noqa: E402
import numpy as np  # noqa: E402

from model.apply import (DL, UL, GROUP_SC, NUM_LANE, SINR_NONE, Answer,  # noqa: E402
                         GroupEntry, saturation_counts)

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
    "ivm_apply_row_group.sv",
    "ivm_apply_delay_line.sv",
    "ivm_apply_front.sv",
    "ivm_apply_loader.sv",
    "ivm_apply_issue.sv",
    "ivm_apply_dl_out.sv",
    "ivm_apply_ul_out.sv",
    "ivm_apply_sinr.sv",
    "ivm_apply_array.sv",
    "ivm_clock_gate.sv",
    "ivm_power_mgr.sv",
    str(HERE.parents[1] / "common" / "ivm_apply_gated_tb.sv"),
]

REPORT = pathlib.Path(os.environ.get("IVM_APPLY_UNIT_REPORT",
                                     HERE.parents[2] / "build" / "apply_unit_figures.txt"))

# Interface Specification, section 7.8: cycles per subcarrier inside a symbol and
# the symbol period of 192 subcarriers, with the sequencer answering 2 cycles
# after each request
RATE_TARGET   = {16: 3.0, 12: 2.0, 6: 1.0, 4: 2.0}
PERIOD_TARGET = {16: 663, 12: 455, 6: 239, 4: 410}
RATE_SLACK    = 0.01

# Cycles allowed for switching the array between streams at a group boundary
ARBITRATION_SLACK = 8

# Customer requirement: column enables active in at most 12% of cycles
DUTY_LIMIT  = 0.12

# Both streams use their own slot numbers, so errors can be told apart
DL_SLOTS = range(10, 60, 2)
UL_SLOTS = range(11, 61, 2)


def note(text):
    REPORT.parent.mkdir(parents=True, exist_ok=True)
    with REPORT.open("a") as handle:
        handle.write(text + "\n")


def slot_sets(dl, ul):
    return {DL: set(dl), UL: set(ul)}


def stress(bench, ready=0.7):
    """Random gaps, skew and backpressure on every port."""
    bench.layer_gap = 0.15
    bench.ant_gap = 0.15
    bench.ant_skew = 5
    bench.sym_ready = 0.6
    bench.sym_latency = (1, 6)
    bench.ant_ready = [ReadyPattern(bench.random, ready, run=8) for _ in range(bench.ports)]
    bench.layer_ready = ReadyPattern(bench.random, ready, run=8)


# ----------------------------------------------------------------------------
# Random traffic
# ----------------------------------------------------------------------------

@cocotb.test()
async def random_traffic(dut):
    """Random weights, layer maps, exponents and answers, both streams interleaved."""
    bench = ApplyBench(dut, seed=101, watchdog=400, group_active=3)
    groups = range(bench.group_active)
    layers = (1, bench.num_layer)
    bench.fill_bank(0, [0, 2], layers, extreme=0.15)
    bench.fill_bank(1, groups, layers, muted=[2], extreme=0.15)
    # a scheduled, unmuted group without active layers
    bench.banks[1].groups[1].own_mask = 0
    # one group that saturates often in each direction
    bench.banks[0].groups[0].dl_exp = 2
    bench.banks[0].groups[0].ul_exp = 1
    stress(bench)
    await bench.start()

    answers = [Answer(True, 0), Answer(True, 1), Answer(True, 1), Answer(True, 0),
               Answer(False, 0), Answer(True, 1, stale=True), Answer(True, 0),
               Answer(True, 1)]
    dl_slots = list(DL_SLOTS)
    ul_slots = list(UL_SLOTS)
    for index, answer in enumerate(answers):
        bench.send(DL, dl_slots[index], answer)
        bench.send(UL, ul_slots[index], answers[(index + 3) % len(answers)])
    await bench.wait_done()

    sat_ant, sat_layer = bench.check_all(slots=slot_sets(dl_slots, ul_slots))
    codes = [code for record in bench.model[UL].symbols for code in record.sinr]
    assert sat_ant and sat_layer, "no saturation exercised"
    assert any(code != SINR_NONE for code in codes), "no SINR value exercised"
    assert bench.ws_reads, "no weight read"
    dut._log.info(f"{len(bench.ant_out[0])} downlink and {len(bench.layer_out)} uplink beats, "
                  f"{sat_ant} port and {sat_layer} lane saturations")


@cocotb.test()
async def layer_maps(dut):
    """Every layer count with random sparse masks and lane permutations."""
    bench = ApplyBench(dut, seed=103, group_active=2)
    stress(bench, ready=0.8)
    # one slow port throttles the others through its full buffer
    bench.ant_ready[-1] = ReadyPattern(bench.random, 0.3, run=30)
    await bench.start()
    slot = 100
    for count in range(1, bench.num_layer + 1):
        bench.fill_bank(count & 1, range(bench.group_active), count)
        bench.apply_settings()
        bench.send(DL, slot, Answer(True, count & 1))
        bench.send(UL, slot + 1, Answer(True, count & 1))
        await bench.wait_done(settle=20)
        bench.check_all()
        slot += 2


# ----------------------------------------------------------------------------
# Zero output
# ----------------------------------------------------------------------------

@cocotb.test()
async def zero_groups(dut):
    """Unscheduled, muted and empty groups, symbols without a bank and stale
    symbols: zero output, no weight read, no column enable."""
    bench = ApplyBench(dut, seed=107, group_active=4)
    bench.fill_bank(0, [1, 3], (1, bench.num_layer), muted=[1, 3])
    bench.fill_bank(1, [0, 1, 2], (1, bench.num_layer))
    for group in (0, 1, 2):
        bench.banks[1].groups[group].own_mask = 0
    stress(bench)
    bench.sym_ready = 0.2
    bench.sym_latency = (1, 60)
    await bench.start()

    answers = [Answer(True, 0), Answer(False, 0), Answer(True, 1, stale=True),
               Answer(True, 1), Answer(False, 1, stale=True)]
    for index, answer in enumerate(answers):
        bench.send(DL, 20 + 2 * index, answer, amplitude=32767)
        bench.send(UL, 21 + 2 * index, answer, amplitude=32767)
    await bench.wait_done()
    bench.check_all()

    assert not bench.ws_reads, f"{len(bench.ws_reads)} weight reads for zero groups"
    enabled = [cycle + 1 for cycle, value in enumerate(bench.enables) if value]
    assert not enabled, f"column enables in {len(enabled)} cycles, first {enabled[:5]}"
    for port in bench.ant_out:
        assert not any(beat[1] for beat in port), "nonzero downlink data"
    assert not any(beat[1] for beat in bench.layer_out), "nonzero uplink data"
    served = sum(1 for d in (DL, UL) for s in bench.model[d].symbols if s.answer.served)
    assert len(bench.side_reads) == served * bench.group_active


# ----------------------------------------------------------------------------
# Symbol faults
# ----------------------------------------------------------------------------

@cocotb.test()
async def symbol_faults(dut):
    """Early and missing tlast, symbol start inside a symbol, watchdog stall and a
    truncated symbol, on both streams."""
    watchdog = 120
    bench = ApplyBench(dut, seed=109, watchdog=watchdog, group_active=3)
    bench.fill_bank(0, range(3), (1, bench.num_layer))
    bench.fill_bank(1, [0, 2], (1, bench.num_layer))
    stress(bench, ready=0.8)
    await bench.start()
    length = GROUP_SC * bench.group_active

    for direction, slots in ((DL, iter(DL_SLOTS)), (UL, iter(UL_SLOTS))):
        bench.send(direction, next(slots), Answer(True, 0), early=70)
        bench.send(direction, next(slots), Answer(True, 1))
        bench.send(direction, next(slots), Answer(True, 0), missing=3)
        bench.send(direction, next(slots), Answer(True, 1), early=0)
        bench.send(direction, next(slots), Answer(True, 0), cut=100)
        bench.send(direction, next(slots), Answer(True, 1), missing=0)
        bench.send(direction, next(slots), Answer(True, 0), stall=(50, watchdog + 40))
        bench.send(direction, next(slots), Answer(True, 1), truncate=length - 1)
        bench.send(direction, next(slots), Answer(True, 0), early=length - 2)
        bench.send(direction, next(slots), Answer(True, 1), cut=1)
        bench.send(direction, next(slots), Answer(False, 0), early=5)
        bench.send(direction, next(slots), Answer(True, 0))
    await bench.wait_done()
    bench.check_all(slots=slot_sets(DL_SLOTS, UL_SLOTS))
    assert len(bench.errors) == 20, f"{len(bench.errors)} error events"


@cocotb.test()
async def port_mismatch(dut):
    """Antenna ports disagreeing on tuser or tlast, alone, with an early end and
    in a burst of one per cycle, while the watchdog is off."""
    bench = ApplyBench(dut, seed=113, watchdog=0, group_active=2)
    bench.fill_bank(0, range(2), 2)
    stress(bench, ready=0.8)
    await bench.start()
    bench.send(UL, 31, Answer(True, 0), mismatch=[(3, "user"), (47, "last"), (60, "user")])
    bench.send(UL, 33, Answer(True, 0), mismatch=[(95, "last")])
    bench.send(UL, 35, Answer(True, 0), mismatch=[(20, "early")])
    bench.send(UL, 37, Answer(False, 0), mismatch=[(10, "user")])
    bench.send(UL, 39, Answer(True, 0), stall=(30, 1500))
    bench.send(UL, 41, Answer(True, 0), mismatch=[(p, "user") for p in range(1, 41)])
    bench.send(DL, 30, Answer(True, 0))
    bench.send(DL, 32, Answer(True, 0), early=20)
    bench.send(DL, 34, Answer(True, 0), cut=2)
    bench.send(DL, 36, Answer(True, 0), cut=1)
    bench.send(DL, 38, Answer(True, 0))
    await bench.wait_done()
    bench.check_all(slots=slot_sets([30, 32, 34, 36, 38], [31, 33, 35, 37, 39, 41]))
    assert len(bench.errors) == 50, f"{len(bench.errors)} error events"

    # The stall delays one subcarrier only, never the rest of its symbol
    long_gaps = [gap for gap in np.diff(bench.in_cycles[UL]) if gap > 1500]
    assert len(long_gaps) == 1, f"uplink input gaps above 1500 cycles: {long_gaps}"


@cocotb.test()
async def watchdog_boundary(dut):
    """An idle gap of WATCHDOG - 1 cycles is tolerated, one of WATCHDOG expires."""
    watchdog = 40
    bench = ApplyBench(dut, seed=127, watchdog=watchdog, group_active=2)
    bench.fill_bank(0, range(2), 2)
    await bench.start()
    bench.send(DL, 40, Answer(True, 0), stall=(30, watchdog - 1))
    bench.send(DL, 42, Answer(True, 0), stall=(30, watchdog))
    bench.send(UL, 41, Answer(True, 0), stall=(60, watchdog - 1))
    bench.send(UL, 43, Answer(True, 0), stall=(60, watchdog))
    bench.send(DL, 44, Answer(True, 0))
    await bench.wait_done()
    bench.check_all(slots=slot_sets([40, 42, 44], [41, 43]))


@cocotb.test()
async def watchdog_truncated(dut):
    """A truncated downlink symbol while the uplink waits: the uplink goes on
    before the watchdog fires, and the downlink symbol is completed after it."""
    watchdog = 3000
    bench = ApplyBench(dut, seed=131, watchdog=watchdog, group_active=3)
    bench.fill_bank(0, range(3), 2)
    await bench.start()
    bench.send(DL, 50, Answer(True, 0), truncate=60)
    for slot in (51, 53):
        bench.send(UL, slot, Answer(True, 0))
    await bench.wait_done(limit=20000)
    bench.check_all(slots=slot_sets([50], [51, 53]))
    uplink_done = bench.last_beats(UL)[-1]
    downlink_done = bench.last_beats(DL)[-1]
    last_input = bench.in_cycles[DL][-1]
    assert downlink_done >= last_input + watchdog, "downlink completed before its watchdog"
    assert uplink_done < last_input + watchdog, \
        f"uplink finished at {uplink_done}, after the downlink watchdog"


@cocotb.test()
async def watchdog_backpressure(dut):
    """Offered beats held back by full outputs never count towards the watchdog."""
    bench = ApplyBench(dut, seed=129, watchdog=30, group_active=3)
    bench.fill_bank(0, range(3), (1, bench.num_layer))
    bench.ant_ready = [ReadyPattern(bench.random, 0.0) for _ in range(bench.ports)]
    bench.layer_ready = ReadyPattern(bench.random, 0.0)
    await bench.start()
    for index in range(3):
        bench.send(DL, 120 + 2 * index, Answer(True, 0))
        bench.send(UL, 121 + 2 * index, Answer(True, 0))
    await bench.wait_quiet(600)
    assert len(bench.in_cycles[DL]) < 3 * 144 and len(bench.in_cycles[UL]) < 3 * 144, \
        "inputs were never held back"
    bench.ant_ready = [ReadyPattern(bench.random, 0.5) for _ in range(bench.ports)]
    bench.layer_ready = ReadyPattern(bench.random, 0.5)
    await bench.wait_done()
    bench.check_all()
    assert not bench.errors


# ----------------------------------------------------------------------------
# Arithmetic edges
# ----------------------------------------------------------------------------

EXPONENT_EDGES = [-128, -40, -12, 0, 8, 9, 10, 11, 12, 13, 127]


@cocotb.test()
async def exponent_edges(dut):
    """Exponents around the rounding point (ties at a shift of one), exact left
    shifts, and the extremes, at small and full-scale samples."""
    bench = ApplyBench(dut, seed=173, group_active=len(EXPONENT_EDGES))
    image = bench.banks[0]
    bench.fill_bank(0, range(len(EXPONENT_EDGES)), (1, bench.num_layer))
    for group, exponent in enumerate(EXPONENT_EDGES):
        image.groups[group].dl_exp = exponent
        image.groups[group].ul_exp = EXPONENT_EDGES[-1 - group]
    stress(bench, ready=0.9)
    await bench.start()
    for index, amplitude in enumerate([3, 300, 32767]):
        bench.send(DL, 140 + 2 * index, Answer(True, 0), amplitude=amplitude)
        bench.send(UL, 141 + 2 * index, Answer(True, 0), amplitude=amplitude)
    await bench.wait_done()
    sat_ant, sat_layer = bench.check_all()
    assert sat_ant and sat_layer


@cocotb.test()
async def saturation_edge(dut):
    """Sums of exactly 32767 and -32768 leave unsaturated, a sum of 32768 saturates."""
    bench = ApplyBench(dut, seed=175, group_active=1)
    num_ant = bench.num_ant
    weights = {}
    for direction in (DL, UL):
        weights[direction] = (np.zeros((1, num_ant), dtype=np.int64),
                              np.zeros((1, num_ant), dtype=np.int64))
    weights[DL][0][0, :] = 1
    weights[UL][0][0, 0:2] = 1
    bench.banks[0].groups[0] = GroupEntry(own_mask=1, layer_map=list(range(NUM_LANE)),
                                          dl_exp=11, ul_exp=11, weights=weights)
    await bench.start()

    # Lane 0 carries 32767, -32768, 32767 in turn
    edge = np.resize(np.array([32767, -32768, 32767]), GROUP_SC)
    layer_re = np.zeros((GROUP_SC, NUM_LANE), dtype=np.int64)
    layer_re[:, 0] = edge
    bench.send(DL, 5, Answer(True, 0), samples=(layer_re, np.zeros_like(layer_re)))

    # Antennas 0 and 1 sum to 32767, -32768 and 32768
    ant_re = np.zeros((GROUP_SC, num_ant), dtype=np.int64)
    ant_re[:, 0] = edge
    ant_re[:, 1] = np.resize(np.array([0, 0, 1]), GROUP_SC)
    bench.send(UL, 6, Answer(True, 0), samples=(ant_re, np.zeros_like(ant_re)))
    await bench.wait_done()
    bench.check_all()
    assert sum(saturation_counts(bench.model[DL].outputs, bench.ports)) == 0
    assert saturation_counts(bench.model[UL].outputs, NUM_LANE)[0] == GROUP_SC // 3


@cocotb.test()
async def mixed_layers(dut):
    """Groups of 1, 7, 13 and 16 layers in one symbol, so the pass count changes
    at every group boundary, paced at 3 cycles per subcarrier with backpressure."""
    bench = ApplyBench(dut, seed=177, group_active=4)
    counts = (1, 7, 13, 16)
    for group, layers in enumerate(counts):
        bench.fill_bank(1, [group], layers, dl_exp=(-1, -1), ul_exp=(-2, -2))
    bench.ant_ready = [ReadyPattern(bench.random, 0.9) for _ in range(bench.ports)]
    bench.layer_ready = ReadyPattern(bench.random, 0.9)
    await bench.start()
    bench.send(DL, 60, Answer(True, 1), hold=2)
    bench.send(UL, 61, Answer(True, 1), hold=2)
    await bench.wait_done()
    bench.check_all()
    assert len(bench.ws_reads) == 2 * sum(counts) * bench.quarters


@cocotb.test()
async def overlap_16(dut):
    """Both streams at 16 layers and 4 cycles per subcarrier need 6 cycles of
    array time per 4. The downlink keeps its pace and the uplink falls behind."""
    bench = ApplyBench(dut, seed=179, group_active=4)
    bench.fill_bank(0, range(4), 16)
    await bench.start()
    for index in range(3):
        bench.send(DL, 40 + 2 * index, Answer(True, 0), hold=3)
        bench.send(UL, 41 + 2 * index, Answer(True, 0), hold=3)
    await bench.wait_done()
    bench.check_all()
    assert not bench.errors

    # A downlink group waits at most for two uplink groups and its own load
    bound = 3 * GROUP_SC * 3 + 200
    length = GROUP_SC * bench.group_active
    inputs = [bench.in_cycles[DL][length * (index + 1) - 1] for index in range(3)]
    lag = [out - last for out, last in zip(bench.last_beats(DL), inputs)]
    text = f"downlink last-beat latency {lag} cycles at 16 layers on both streams"
    dut._log.info(text)
    note("overlap: " + text)
    assert max(lag) <= bound, text


# ----------------------------------------------------------------------------
# Random faults
# ----------------------------------------------------------------------------

FAULTS = ["none", "none", "none", "early", "missing", "cut", "stall", "truncate",
          "mismatch", "quiet"]


async def random_fault_run(dut, seed, group_active, symbols):
    watchdog = 90
    bench = ApplyBench(dut, seed=seed, watchdog=watchdog, group_active=group_active)
    layers = (1, bench.num_layer)
    bench.fill_bank(0, range(group_active), layers, extreme=0.1)
    bench.fill_bank(1, range(1, group_active + 1, 2), layers, extreme=0.1)
    stress(bench, ready=0.75)
    bench.sym_ready = 0.4
    bench.sym_latency = (1, 40)
    await bench.start()
    length = GROUP_SC * bench.group_active
    choice = bench.random.choice
    answers = [Answer(True, 0), Answer(True, 1), Answer(True, 0), Answer(False, 1),
               Answer(True, 1, stale=True)]
    slots = {DL: iter(DL_SLOTS), UL: iter(UL_SLOTS)}
    for _ in range(symbols):
        for direction in (DL, UL):
            fault = choice(FAULTS)
            position = bench.random.randrange(length)
            options = {}
            if fault == "early":
                options["early"] = position
            elif fault == "missing":
                options["missing"] = bench.random.randrange(3)
            elif fault == "cut":
                options["cut"] = max(position, 1)
            elif fault == "stall":
                options["stall"] = (position, watchdog + bench.random.randrange(30))
            elif fault == "truncate":
                options["truncate"] = max(position, 1)
            elif fault == "mismatch" and direction == UL:
                spots = sorted(bench.random.sample(range(1, length), 3))
                options["mismatch"] = [(spot, choice(["user", "last", "early"]))
                                       for spot in spots]
            elif fault == "quiet":
                options["stall"] = (position, watchdog - 1 - bench.random.randrange(8))
            bench.send(direction, next(slots[direction]), choice(answers), **options)
    await bench.wait_done(limit=60000)
    bench.check_all(slots=slot_sets(DL_SLOTS, UL_SLOTS))
    dut._log.info(f"{len(bench.errors)} error events, "
                  f"{len(bench.model[DL].symbols)} + {len(bench.model[UL].symbols)} symbols")


@cocotb.test()
async def random_faults(dut):
    """Random symbols with random framing faults and answers on both streams."""
    await random_fault_run(dut, 179, 2, 12)


@cocotb.test()
async def random_faults_short(dut):
    """The same with one group per symbol, so every group is a first group."""
    await random_fault_run(dut, 181, 1, 16)


# ----------------------------------------------------------------------------
# Symbol length setting
# ----------------------------------------------------------------------------

@cocotb.test()
async def group_active_limits(dut):
    """GROUP_ACTIVE of 0 counts as 1 and values above NUM_GROUP as NUM_GROUP."""
    bench = ApplyBench(dut, seed=137, group_active=0)
    bench.fill_bank(0, [0, 67], 2)
    await bench.start()
    bench.send(DL, 60, Answer(True, 0))
    bench.send(UL, 61, Answer(True, 0))
    await bench.wait_done()
    bench.group_active = 127
    bench.apply_settings()
    await bench.wait_quiet(4)
    bench.send(DL, 62, Answer(True, 0), amplitude=2000)
    bench.send(UL, 63, Answer(True, 0), amplitude=2000)
    await bench.wait_done(limit=40000)

    # GROUP_ACTIVE changes in mid-symbol and counts only from the next symbol
    bench.group_active = 2
    bench.apply_settings()
    await bench.wait_quiet(4)
    bench.send(DL, 64, Answer(True, 0))
    bench.send(UL, 65, Answer(True, 0))
    done = GROUP_SC * 69 + 20
    while len(bench.in_cycles[DL]) < done or len(bench.in_cycles[UL]) < done:
        await RisingEdge(dut.clk)
    bench.group_active = 3
    bench.apply_settings()
    bench.send(DL, 66, Answer(True, 0))
    bench.send(UL, 67, Answer(True, 0))
    await bench.wait_done()
    bench.check_all()
    lengths = [record.length for record in bench.model[DL].symbols]
    assert lengths == [GROUP_SC, 68 * GROUP_SC, 2 * GROUP_SC, 3 * GROUP_SC], lengths


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

@cocotb.test()
async def reset_mid_symbol(dut):
    """A core reset with both streams inside a symbol; the rest of those symbols
    is dropped and new symbols run from scratch."""
    bench = ApplyBench(dut, seed=139, group_active=3)
    bench.fill_bank(0, range(3), (1, bench.num_layer))
    bench.fill_bank(1, range(3), (1, bench.num_layer))
    stress(bench, ready=0.8)
    await bench.start()
    bench.send(DL, 70, Answer(True, 0))
    bench.send(UL, 71, Answer(True, 1))
    bench.send(DL, 72, Answer(True, 1))
    bench.send(UL, 73, Answer(True, 0))
    while len(bench.in_cycles[DL]) < 200 or len(bench.in_cycles[UL]) < 200:
        await RisingEdge(dut.clk)
    assert bench.ant_out[0] or bench.layer_out, "no output before the reset"
    await bench.reset()

    # the tails of the interrupted symbols carry no symbol start and are dropped
    tail = ApplyBench(dut, seed=140, group_active=3)
    for direction, slot in ((DL, 72), (UL, 73)):
        tail.send(direction, slot, Answer(True, 0), cut=GROUP_SC)
        beats = list(tail.queues[direction])[1:]
        bench.queues[direction].extend(beats)
    bench.send(DL, 74, Answer(True, 1))
    bench.send(UL, 75, Answer(True, 0))
    await bench.wait_done()
    bench.check_all(slots=slot_sets([74], [75]))
    assert [s.slot for s in bench.model[DL].symbols] == [74]


# ----------------------------------------------------------------------------
# Rates and power
# ----------------------------------------------------------------------------

async def rate_run(dut, layers):
    bench = ApplyBench(dut, seed=150 + layers, group_active=4)
    bench.sym_latency = (2, 2)
    bench.fill_bank(0, range(4), layers)
    await bench.start()
    for direction in (DL, UL):
        for slot in (80, 82):
            bench.send(direction, slot + direction, Answer(True, 0))
        await bench.wait_done(settle=20)
    bench.check_all()
    target = RATE_TARGET[layers]
    for direction in (DL, UL):
        spacing = bench.spacing(direction)
        ends = bench.last_beats(direction)
        period = ends[1] - ends[0]
        text = (f"{bench.num_ant} antennas, {layers} layers, {('downlink', 'uplink')[direction]}: "
                f"{max(spacing):.3f} cycles per subcarrier in a symbol (target {target}), "
                f"symbol period {period} cycles for {4 * GROUP_SC} subcarriers "
                f"(target {PERIOD_TARGET[layers]})")
        dut._log.info(text)
        note("rate: " + text)
        assert max(spacing) <= target + RATE_SLACK, text
        assert period <= PERIOD_TARGET[layers], text


@cocotb.test()
async def rate_16(dut):
    await rate_run(dut, 16)


@cocotb.test()
async def rate_12(dut):
    await rate_run(dut, 12)


@cocotb.test()
async def rate_6(dut):
    await rate_run(dut, 6)


@cocotb.test()
async def rate_4(dut):
    await rate_run(dut, 4)


def group_waits(bench, first_symbol):
    """Per downlink group from ``first_symbol`` on: cycles from its last input beat
    to its first output beat."""
    waits = []
    start = sum(record.length for record in bench.model[DL].symbols[:first_symbol])
    for index in range(start // GROUP_SC, len(bench.ant_out[0]) // GROUP_SC):
        buffered = bench.in_cycles[DL][GROUP_SC * index + GROUP_SC - 1]
        waits.append(bench.ant_out[0][GROUP_SC * index][0] - buffered)
    return waits


@cocotb.test()
async def downlink_priority(dut):
    """A buffered downlink group waits at most for two uplink groups longer than
    with the uplink idle, downlink at 4 cycles per subcarrier and uplink unpaced,
    all layers active."""
    bench = ApplyBench(dut, seed=167, group_active=4)
    layers = bench.num_layer
    bench.fill_bank(0, range(4), layers)
    await bench.start()

    # downlink alone
    bench.send(DL, 200, Answer(True, 0))
    for queue_item in bench.queues[DL]:
        queue_item.hold = 3
    await bench.wait_done(settle=20)
    alone = group_waits(bench, 0)

    # downlink against a busy uplink
    for index in range(3):
        bench.send(UL, 201 + 2 * index, Answer(True, 0))
    await bench.wait_quiet(20)
    for index in range(2):
        bench.send(DL, 202 + 2 * index, Answer(True, 0))
    for queue_item in bench.queues[DL]:
        queue_item.hold = 3
    await bench.wait_done()
    bench.check_all()
    shared = group_waits(bench, 1)

    passes = -(-layers // bench.columns)
    allowance = 2 * GROUP_SC * passes + ARBITRATION_SLACK
    text = (f"{bench.num_ant} antennas, {layers} layers: downlink group waits {alone} alone, "
            f"{shared} against the uplink (allowance {allowance} cycles)")
    dut._log.info(text)
    note("priority: " + text)
    # The first group of a symbol also waits for the end of the symbol before it
    # (Interface Specification, section 7.6), so only later groups are bounded.
    for index, wait in enumerate(shared):
        if index % bench.group_active:
            assert wait <= alone[index % bench.group_active] + allowance, text


@cocotb.test()
async def rate_zero(dut):
    """Subcarriers that leave as zero take one cycle each."""
    bench = ApplyBench(dut, seed=165, group_active=4)
    bench.fill_bank(0, [3], bench.num_layer, muted=[3])
    await bench.start()
    for direction in (DL, UL):
        bench.send(direction, 84 + direction, Answer(True, 0))
        bench.send(direction, 86 + direction, Answer(False, 0))
        bench.send(direction, 88 + direction, Answer(True, 1, stale=True))
        await bench.wait_done(settle=20)
    bench.check_all()
    for direction in (DL, UL):
        spacing = bench.spacing(direction)
        text = (f"{bench.num_ant} antennas, zero groups, {('downlink', 'uplink')[direction]}: "
                + ", ".join(f"{value:.3f}" for value in spacing) + " cycles per subcarrier")
        dut._log.info(text)
        assert max(spacing) <= 1.0 + RATE_SLACK, text


@cocotb.test()
async def column_duty(dut):
    """4 layers, 2 of 8 groups scheduled, each stream alone at 4 cycles per
    subcarrier: every column enable at most 12% of the stream window."""
    bench = ApplyBench(dut, seed=160, group_active=8)
    bench.fill_bank(0, [1, 6], 4)
    await bench.start()
    figures = []
    for direction in (DL, UL):
        first_output = len(bench.last_beats(direction))
        for slot in (90, 92):
            bench.send(direction, slot + direction, Answer(True, 0))
        for queue_item in bench.queues[direction]:
            queue_item.hold = max(queue_item.hold, 3)
        await bench.wait_done(settle=0)
        end = bench.last_beats(direction)[-1]
        assert len(bench.last_beats(direction)) == first_output + 2
        duty, cycles = bench.duty(bench.in_cycles[direction][-2 * 8 * GROUP_SC], end)
        figures.append((("downlink", "uplink")[direction], duty, cycles))
        await bench.wait_quiet(50)

    # Both streams at once is recorded only, because the requirement does not
    # say whether the streams overlap.
    for direction in (DL, UL):
        for slot in (94, 96):
            bench.send(direction, slot + direction, Answer(True, 0))
        for queue_item in bench.queues[direction]:
            queue_item.hold = max(queue_item.hold, 3)
    await bench.wait_done(settle=0)
    first = min(bench.in_cycles[d][-2 * 8 * GROUP_SC] for d in (DL, UL))
    both, cycles = bench.duty(first, max(bench.last_beats(d)[-1] for d in (DL, UL)))
    bench.check_all()

    failed = []
    for name, duty, cycles in figures + [("both streams", both, cycles)]:
        text = (f"{bench.num_ant} antennas, {name}, 4 layers, 2 of 8 groups, 4 cycles per "
                f"subcarrier: column enable duty "
                + ", ".join(f"{value:.1%}" for value in duty) + f" over {cycles} cycles")
        dut._log.info(text)
        note("duty: " + text)
        if max(duty) > DUTY_LIMIT and name != "both streams":
            failed.append(text)
        # one pass uses the first 4 columns, the others stay gated
        if bench.columns > 4:
            assert not any(duty[4:]), text
    assert not failed, "above the 12% requirement: " + "; ".join(failed)


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

# The framing and zero rules do not depend on the preset and run at the layout
# preset only. The full preset keeps the 8-port, 16-layer and rate cases.
TESTS = {
    "full": ["random_traffic", "layer_maps", "port_mismatch", "exponent_edges",
             "random_faults", "downlink_priority", "rate_16", "rate_12", "rate_6",
             "column_duty", "saturation_edge", "mixed_layers", "overlap_16"],
    "layout": ["random_traffic", "layer_maps", "zero_groups", "symbol_faults",
               "port_mismatch", "random_faults", "random_faults_short", "exponent_edges",
               "watchdog_boundary", "watchdog_truncated", "watchdog_backpressure",
               "group_active_limits", "reset_mid_symbol", "rate_zero", "downlink_priority",
               "rate_4", "saturation_edge"],
}


def run(preset, tests):
    runner.run("ivm_apply_gated_tb", "test_apply", SOURCES, preset=preset,
               build_name=f"vapp_{preset}", testcase=tests)


@pytest.mark.parametrize("preset", ["full", "layout"])
def test_apply(preset):
    run(preset, TESTS[preset])


@pytest.mark.xfail(strict=True, reason="the layout preset has two columns, so 4 layers take "
                   "two passes and the column duty exceeds 12% (Interface Specification, "
                   "section 7.10.4)")
def test_apply_layout_duty():
    run("layout", ["column_duty"])

