# ============================================================================
# test_chol.py
# Cholesky, rsqrt and solve bit-exact through ivm_solve
# ============================================================================

import os
import pathlib
import random
import sys

import numpy as np
import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

from common import runner  # noqa: E402
from model import numerics as num  # noqa: E402
from solve_bench import GroupCase, SolveBench  # noqa: E402

RTL = DV.parent / "rtl"
RESET_CTRL = {"enable": 1, "num_group_active": 68, "rank_threshold": 0x100,
              "collapse_ratio": 0x100, "pivot_floor": 0x100, "dl_power_limit": 0x4000,
              "watchdog_limit": 0x4000}


# ----------------------------------------------------------------------------
# Channel rows
# ----------------------------------------------------------------------------

def gaussian_rows(rng, count, num_ant):
    return [rng.normal(size=num_ant) + 1j * rng.normal(size=num_ant) for _ in range(count)]


def quantize(vectors, peak=2 ** 14.5):
    """Rows as ingest leaves them, largest component in [2^14, 2^15)."""
    top = max(max(np.abs(v.real).max(), np.abs(v.imag).max()) for v in vectors)
    scale = peak / top if top else 0.0
    return [(np.clip(np.round(v.real * scale), -32768, 32767).astype(np.int64),
             np.clip(np.round(v.imag * scale), -32768, 32767).astype(np.int64))
            for v in vectors]


def random_mask(rng, layers, max_layer):
    users = sorted(rng.choice(max_layer, size=layers, replace=False).tolist())
    return sum(1 << user for user in users)


def descriptor_term(value, group_exp):
    """A term in the units of G as the descriptor holds it, 16 fraction bits."""
    return int(min(max(round(value * 2.0 ** (2 * group_exp + 16)), 0), 0xFFFFFFFF))


def term_for(rows, ratio_db, group_exp):
    """Descriptor term at ratio_db below the mean diagonal of G."""
    diagonal = np.mean([np.sum(re * re + im * im) for re, im in rows])
    return descriptor_term(diagonal * 10 ** (-ratio_db / 10), group_exp)


class CaseMaker:
    def __init__(self, seed, num_ant, max_layer):
        self.rng = np.random.default_rng(seed)
        self.num_ant = num_ant
        self.max_layer = max_layer
        self.group = 0

    def make(self, label, rows, own_mask, dl_reg, ul_noise, group_exp=0, muted=False,
             layer_map=None):
        users = num.active_users(own_mask)
        case = GroupCase(slot=(self.group // 68 + 3) & 0xFF, group=self.group % 68,
                         bank=self.group % 2, own_mask=own_mask, dl_reg=dl_reg,
                         ul_noise=ul_noise, group_exp=group_exp,
                         rows=dict(zip(users, rows)), muted=muted, label=label,
                         layer_map=layer_map or self.rng.permutation(16).tolist())
        self.group += 1
        return case

    def random(self, layers=None, group_exp=None, dl_db=None, ul_db=None):
        layers = layers or int(self.rng.integers(1, self.max_layer + 1))
        group_exp = int(self.rng.integers(-17, -10)) if group_exp is None else group_exp
        rows = quantize(gaussian_rows(self.rng, layers, self.num_ant))
        dl_db = float(self.rng.uniform(5, 40)) if dl_db is None else dl_db
        ul_db = float(self.rng.uniform(5, 40)) if ul_db is None else ul_db
        return self.make(f"random K={layers}", rows,
                         random_mask(self.rng, layers, self.max_layer),
                         term_for(rows, dl_db, group_exp), term_for(rows, ul_db, group_exp),
                         group_exp)

    def collinear(self, layers, perturbation, dl_reg=0, ul_noise=0):
        vectors = gaussian_rows(self.rng, layers, self.num_ant)
        vectors[1] = vectors[0] * np.exp(0.7j) + perturbation * vectors[1]
        rows = quantize(vectors)
        return self.make(f"collinear K={layers} eps={perturbation}", rows,
                         random_mask(self.rng, layers, self.max_layer), dl_reg, ul_noise)

    def zero_row(self, layers, zero_rows):
        rows = quantize(gaussian_rows(self.rng, layers, self.num_ant))
        for index in zero_rows:
            rows[index] = (np.zeros(self.num_ant, dtype=np.int64),) * 2
        return self.make(f"zero rows {zero_rows} of K={layers}", rows,
                         random_mask(self.rng, layers, self.max_layer),
                         term_for(rows, 20, 0), term_for(rows, 20, 0))

    def full_scale(self, layers):
        signs = self.rng.choice([-32768, 32767], size=(2, layers, self.num_ant))
        rows = [(signs[0, k].astype(np.int64), signs[1, k].astype(np.int64))
                for k in range(layers)]
        return self.make(f"full-scale K={layers}", rows,
                         random_mask(self.rng, layers, self.max_layer), 0xFFFFFFFF, 1, -16)

    def tiny(self, layers, group_exp=127):
        rows = [(self.rng.integers(-1, 2, self.num_ant), self.rng.integers(-1, 2, self.num_ant))
                for _ in range(layers)]
        return self.make(f"tiny K={layers}", rows,
                         random_mask(self.rng, layers, self.max_layer), 0, 1, group_exp)

    def muted(self, layers):
        return self.make("muted", [], random_mask(self.rng, layers, self.max_layer), 5, 7,
                         muted=True)


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

async def run_cases(dut, cases, seed, floor_hits=False, **ctrl_changes):
    ctrl = dict(RESET_CTRL, **ctrl_changes)
    if floor_hits:
        hits = sum(case.expected(ctrl["pivot_floor"], ctrl["dl_power_limit"]).pivot_hits
                   for case in cases)
        assert hits > 0, "the cases no longer reach the pivot floor"
    bench = SolveBench(dut, random.Random(seed), num_ant=sizes()[0])
    await bench.start(ctrl)
    trace_file = os.environ.get("VNUM_TRACE")
    if trace_file:
        bench.engine.trace = []
    try:
        await bench.run_groups(cases)
    finally:
        bench.stop()
        if trace_file:
            pathlib.Path(trace_file).write_text(repr(bench.engine.trace))
    bench.check(cases, ctrl["pivot_floor"], ctrl["dl_power_limit"])
    return bench


def sizes():
    """Antennas and layers of the preset that the pytest function built."""
    if os.environ.get("VNUM_PRESET", "full") == "full":
        return 64, 16
    return 16, 4


@cocotb.test()
async def solve_random(dut):
    num_ant, max_layer = sizes()
    maker = CaseMaker(21, num_ant, max_layer)
    cases = [maker.random(layers=1), maker.random(layers=max_layer)]
    cases += [maker.random() for _ in range(8)]
    await run_cases(dut, cases, seed=21)


@cocotb.test()
async def solve_pivot_floor(dut):
    num_ant, max_layer = sizes()
    maker = CaseMaker(22, num_ant, max_layer)
    cases = [maker.collinear(max_layer, 0.0), maker.collinear(2, 0.0),
             maker.collinear(max_layer, 1e-3), maker.collinear(max_layer, 1e-2, 50, 5000),
             maker.zero_row(max_layer, [0]), maker.zero_row(2, [1]),
             maker.zero_row(max_layer, list(range(max_layer))), maker.zero_row(1, [0]),
             maker.random()]
    await run_cases(dut, cases, seed=22, floor_hits=True)


@cocotb.test()
async def solve_floor_everywhere(dut):
    num_ant, max_layer = sizes()
    maker = CaseMaker(23, num_ant, max_layer)
    cases = [maker.random(layers=max_layer), maker.random(layers=1), maker.random()]
    await run_cases(dut, cases, seed=23, pivot_floor=0xFFFFFFFF, floor_hits=True)


@cocotb.test()
async def solve_floor_zero(dut):
    num_ant, max_layer = sizes()
    maker = CaseMaker(24, num_ant, max_layer)
    cases = [maker.collinear(max_layer, 0.0), maker.zero_row(max_layer, [2]), maker.random()]
    await run_cases(dut, cases, seed=24, pivot_floor=0, floor_hits=True)


@cocotb.test()
async def solve_extreme(dut):
    num_ant, max_layer = sizes()
    maker = CaseMaker(25, num_ant, max_layer)
    cases = [maker.random(group_exp=-128), maker.random(group_exp=127),
             maker.random(group_exp=-20, dl_db=0, ul_db=-10), maker.muted(max_layer),
             maker.random(dl_db=60, ul_db=60), maker.muted(1), maker.full_scale(1)]
    await run_cases(dut, cases, seed=25)


@cocotb.test()
async def solve_all_rows_zero(dut):
    num_ant, max_layer = sizes()
    maker = CaseMaker(26, num_ant, max_layer)
    cases = [maker.zero_row(max_layer, list(range(max_layer))), maker.random(),
             maker.zero_row(max_layer, list(range(max_layer))), maker.zero_row(1, [0]),
             maker.random(layers=1), maker.zero_row(1, [0])]
    await run_cases(dut, cases, seed=26)


# At 64 antennas these rows give an exact rounding tie in L[5][0] of the uplink factor
@cocotb.test()
async def solve_rounding_tie(dut):
    num_ant, max_layer = sizes()
    maker = CaseMaker(25, num_ant, max_layer)
    await run_cases(dut, [maker.full_scale(max_layer)], seed=27)


@cocotb.test()
async def solve_small_rows(dut):
    num_ant, max_layer = sizes()
    maker = CaseMaker(28, num_ant, max_layer)
    cases = [maker.tiny(max_layer, group_exp=-8), maker.tiny(1, group_exp=-8),
             maker.random(), maker.tiny(max_layer), maker.tiny(1)]
    await run_cases(dut, cases, seed=28)


@cocotb.test()
async def solve_power_limit(dut):
    num_ant, max_layer = sizes()
    for seed, limit in ((30, 0x0400), (31, 0), (32, 0xFFFF), (33, 0x0001)):
        maker = CaseMaker(seed, num_ant, max_layer)
        cases = [maker.random(layers=max_layer), maker.random(layers=1), maker.random()]
        await run_cases(dut, cases, seed=seed, dl_power_limit=limit)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

def solve_sources():
    names = ["ivm_pkg.sv", "ivm_num_pkg.sv", "ivm_fifo.sv", "ivm_ram_pkg.sv", "ivm_ram_1rw.sv",
             "ivm_ram_pkg.sv",
             "ivm_ram_1r1w.sv", "ivm_rsqrt_table.sv", "ivm_rsqrt.sv", "ivm_chol.sv"]
    names += sorted(path.name for path in RTL.glob("ivm_solve*.sv"))
    return [name for name in names if (RTL / name).exists()]


@pytest.mark.parametrize("preset", ["full", "layout"])
def test_chol(preset):
    os.environ["VNUM_PRESET"] = preset
    runner.run("ivm_solve", "test_chol", solve_sources(), preset=preset,
               build_name=f"vnum_solve_{preset}")


@pytest.mark.parametrize("num_ant,layers", [(64, 16), (64, 1), (16, 4)])
def test_model_against_float(num_ant, layers):
    """The fixed-point weights of the model stay close to float64 RZF and MMSE."""
    from model import reference as ref
    rng = np.random.default_rng(layers)
    for _ in range(3):
        channel = ref.rayleigh_channel(rng, layers, num_ant)
        re, im = zip(*quantize(list(channel)))
        rows = np.array(re) + 1j * np.array(im)
        group_exp = -14
        term = descriptor_term(np.mean(np.sum(np.abs(rows) ** 2, axis=1)) / 100, group_exp)
        result = num.solve_group(np.array(re), np.array(im), term, term, group_exp, 0x100,
                                 0x4000)

        # Float64 in s_chan units, where the descriptor term is term / 2^16
        channel = rows * 2.0 ** group_exp
        sigma2 = term / 65536.0
        downlink = ref.normalize_layers(ref.rzf_weights(channel, sigma2))
        uplink = ref.mmse_weights(channel, sigma2)
        assert ref.evm_db(result.dl_float(), downlink) < -45
        assert ref.evm_db(result.ul_float(), uplink) < -45
        mu, _ = ref.mmse_gains(channel, sigma2)
        assert np.max(np.abs(np.array(result.gain) / 2 ** 23 - mu)) < 1e-3
