# ============================================================================
# test_num_chol.py
# Cholesky unit against the integer formula and NumPy
# ============================================================================

import pathlib
import random
import sys

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "common"))

import num_ref  # noqa: E402
import runner  # noqa: E402

SOURCES = ["ivm_pkg.sv", "ivm_num_pkg.sv", "ivm_fifo.sv", "ivm_ram_pkg.sv", "ivm_ram_1r1w.sv",
           "ivm_rsqrt_table.sv", "ivm_rsqrt.sv", "ivm_chol.sv", "ivm_solve_gram.sv",
           str(HERE / "ivm_num_chol_tb.sv")]

GRAM_FIELDS = [("valid", 1), ("first", 1), ("last", 1), ("row", 4), ("col", 4),
               ("re", 48), ("im", 48), ("num_layer", 5), ("dl_reg", 48), ("ul_noise", 48)]
CTRL_FIELDS = [("enable", 1), ("num_group_active", 7), ("rank_threshold", 16),
               ("collapse_ratio", 16), ("pivot_floor", 32), ("dl_power_limit", 16),
               ("watchdog_limit", 24)]
SET_FIELDS = [("sh", 7), ("kmin", 5), ("hits", 5)]
PIVOT_FLOOR = 0x100


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------

def gram_of(rows):
    size = len(rows)
    gram = [[None] * size for _ in range(size)]
    for k in range(size):
        for j in range(k, size):
            re = sum(a[0] * b[0] + a[1] * b[1] for a, b in zip(rows[k], rows[j]))
            im = sum(a[1] * b[0] - a[0] * b[1] for a, b in zip(rows[k], rows[j]))
            gram[k][j] = (re, im)
    return gram


def random_rows(rng, size, antennas, peak):
    rows = [[(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in range(antennas)] for _ in range(size)]
    top = max(max(abs(a), abs(b)) for row in rows for a, b in row)
    return [[(round(a * peak / top), round(b * peak / top)) for a, b in row] for row in rows]


def make_cases(rng, layers, antennas):
    cases = []
    for _ in range(3):
        rows = random_rows(rng, layers, antennas, rng.randrange(1 << 14, 1 << 15))
        diag = sum(rows[0][a][0] ** 2 + rows[0][a][1] ** 2 for a in range(antennas))
        cases.append(("random", rows, diag // 20, diag // 100))
    rows = random_rows(rng, layers, antennas, 30000)
    rows[layers // 2] = [(0, 0)] * antennas
    cases.append(("zero row", rows, 1 << 20, 1 << 18))
    rows = random_rows(rng, 2, antennas, 30000)
    rows[1] = list(rows[0])
    cases.append(("repeated row", rows, 0, 0))
    rows = random_rows(rng, layers, antennas, 32767)
    rows[1] = list(rows[0])
    cases.append(("repeated full-scale row", rows, 0, 1 << 36))
    cases.append(("one layer", random_rows(rng, 1, antennas, 20000), 5, 7))
    cases.append(("small", random_rows(rng, layers, antennas, 9), 3, 1))
    cases.append(("large term", random_rows(rng, layers, antennas, 32767), (1 << 47) - 1,
                  1 << 40))
    return cases


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

async def send_gram(dut, rng, gram, dl_reg, ul_noise):
    size = len(gram)
    while not int(dut.factor_ready_o.value):
        await FallingEdge(dut.clk)
    entries = [(k, j) for k in range(size) for j in range(k, size)]
    for index, (k, j) in enumerate(entries):
        while rng.random() < 0.3:
            dut.gram_i.value = 0
            await FallingEdge(dut.clk)
        re, im = gram[k][j]
        dut.gram_i.value = pack(GRAM_FIELDS, {
            "valid": 1, "first": index == 0, "last": index == len(entries) - 1,
            "row": k, "col": j, "re": re, "im": im, "num_layer": size,
            "dl_reg": dl_reg, "ul_noise": ul_noise})
        await FallingEdge(dut.clk)
    dut.gram_i.value = 0
    await FallingEdge(dut.clk)


async def read_factor(dut, size):
    info = int(dut.fac_info_o.value)
    sets = []
    for set_index in range(2):
        word = info >> (17 * set_index)
        values = {}
        for name, width in reversed(SET_FIELDS):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        values["sh"] = signed(values["sh"], 7)
        sets.append(values)
    collapsed = (info >> 34) & 0xFFFF
    num_layer = info >> 50
    addresses = [(i, m) for i in range(size) for m in range(i + 1)]
    words = {}
    for i, m in addresses:
        dut.fac_read_i.value = 1
        dut.fac_addr_i.value = i * (i + 1) // 2 + m
        await RisingEdge(dut.clk)
        await ReadOnly()
        words[(i, m)] = int(dut.fac_data_o.value)
        await FallingEdge(dut.clk)
    dut.fac_read_i.value = 0
    dut.fac_release_i.value = 1
    await FallingEdge(dut.clk)
    dut.fac_release_i.value = 0
    return num_layer, collapsed, sets, words


def check_set(dut, name, gram, reg, rtl_set, words, set_index):
    size = len(gram)
    expected = num_ref.cholesky(gram, reg, PIVOT_FLOOR)
    assert rtl_set["sh"] == expected["sh"], f"{name}: sh"
    assert rtl_set["hits"] == expected["hits"], f"{name}: floor hits"
    factor = {}
    for (i, m), word in words.items():
        entry = (word >> (36 * set_index)) & ((1 << 36) - 1)
        if i == m:
            recip = (entry & 0x1FFFF, (entry >> 17) & 0x1F)
            assert recip == expected["recip"][i], f"{name}: recip {i}"
        else:
            value = (signed(entry & 0x3FFFF, 18), signed(entry >> 18, 18))
            factor[(i, m)] = value
            assert value == expected["factor"][(i, m)], f"{name}: L[{i}][{m}]"

    # Independent float64 check where the matrix is well inside its range
    matrix = np.zeros((size, size), complex)
    for k in range(size):
        for j in range(k, size):
            matrix[k, j] = complex(*gram[k][j])
            matrix[j, k] = np.conj(matrix[k, j])
    matrix = (matrix + reg * np.eye(size)) * 2.0 ** -rtl_set["sh"]
    if expected["hits"] == 0 and np.linalg.cond(matrix) < 1e3:
        reference = np.linalg.cholesky(matrix)
        worst = 0.0
        for (i, m), value in factor.items():
            worst = max(worst, abs(complex(*value) - reference[i, m]))
        assert worst < 16, f"{name}: L off NumPy by {worst}"
        for j in range(size):
            y, k = expected["recip"][j]
            ratio = y * 2.0 ** (-16 - k) * reference[j, j].real
            assert abs(ratio - 1) < 1e-3, f"{name}: pivot {j} ratio {ratio}"


async def run_cases(dut, layers, antennas, seed):
    rng = random.Random(seed)
    # A falling reset edge before the clock starts clears every flop
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2714, unit="ps").start())
    dut.gram_i.value = 0
    dut.ctrl_i.value = pack(CTRL_FIELDS, {"pivot_floor": PIVOT_FLOOR})
    dut.fac_release_i.value = 0
    dut.fac_read_i.value = 0
    dut.fac_addr_i.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)

    cases = make_cases(rng, layers, antennas)
    grams = [gram_of(rows) for _, rows, _, _ in cases]

    async def producer():
        for gram, (_, _, dl_reg, ul_noise) in zip(grams, cases):
            await send_gram(dut, rng, gram, dl_reg, ul_noise)

    cocotb.start_soon(producer())

    busy = []

    async def measure():
        # Cycles from the start of each factorization to its finish
        count = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            running = int(dut.u_chol.state_q.value) != 0
            if running:
                count = (count or 0) + 1
            elif count:
                busy.append(count)
                count = None

    cocotb.start_soon(measure())

    for (name, rows, dl_reg, ul_noise), gram in zip(cases, grams):
        waited = 0
        while not int(dut.fac_valid_o.value):
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < 20000, f"{name}: no factor"
        # Let the next factorization overlap the read-out now and then
        await ClockCycles(dut.clk, rng.randrange(0, 300))
        await FallingEdge(dut.clk)
        num_layer, collapsed, sets, words = await read_factor(dut, len(rows))
        assert num_layer == len(rows)
        expected_collapsed = sum(1 << k for k in range(len(rows)) if gram[k][k][0] == 0)
        assert collapsed == expected_collapsed, name
        check_set(dut, name + " dl", gram, dl_reg, sets[0], words, 0)
        check_set(dut, name + " ul", gram, ul_noise, sets[1], words, 1)
        dut._log.info("%s: K=%d sh=%d/%d hits=%d/%d", name, len(rows), sets[0]["sh"],
                      sets[1]["sh"], sets[0]["hits"], sets[1]["hits"])
    dut._log.info("factorization cycles: %s", busy)


@cocotb.test()
async def chol_cases(dut):
    layers = int(cocotb.plusargs["layers"])
    antennas = int(cocotb.plusargs["antennas"])
    await run_cases(dut, layers, antennas, 7 + layers)


@pytest.mark.parametrize("preset", ["layout", "full"])
def test_num_chol(preset):
    antennas, layers = runner.PRESETS[preset][:2]
    runner.run(
        toplevel="ivm_num_chol_tb",
        test_module="test_num_chol",
        sources=SOURCES,
        preset=preset,
        build_name=f"num_chol_{preset}",
        plusargs=[f"+layers={layers}", f"+antennas={antennas}"],
    )
