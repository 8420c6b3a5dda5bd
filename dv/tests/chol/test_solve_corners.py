# ============================================================================
# test_solve_corners.py
# Exponent clamp, forward repeat and prescale corners of ivm_solve
# ============================================================================

import os
import pathlib
import sys

import numpy as np
import pytest

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

from common import runner  # noqa: E402
from model import numerics as num  # noqa: E402
from test_chol import RESET_CTRL, CaseMaker, run_cases, sizes, solve_sources, term_for  # noqa: E402

EXP_MAX = (1 << (num.EXP_W - 1)) - 1


def unclamped_ul_exp(case, pivot_floor, dl_power_limit):
    """Uplink exponents of the model before the 8-bit clamp."""
    seen = []
    finish = num.uplink_finish

    def spy(engine, rows, own_rows, shifts, sh, group_exp, collapsed):
        result = finish(engine, rows, own_rows, shifts, sh, group_exp, collapsed)
        seen.extend(num.quant_shift(peak) - shifts["fb"] - sh - group_exp + 11
                    for peak in result[6])
        return result

    num.uplink_finish = spy
    try:
        case.expected(pivot_floor, dl_power_limit)
    finally:
        num.uplink_finish = finish
    return seen


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def ul_exp_clamp(dut):
    """Small repeated rows without terms at group exponent -128 give uplink
    exponents above 127, which are written as 127. The ingest gives no group
    exponent below -46 and the projection only raises it, so the top level
    stays at 67 or below and only this bench reaches the clamp."""
    num_ant, max_layer = sizes()
    maker = CaseMaker(31, num_ant, max_layer)
    cases = [maker.repeated(max_layer, 20, 0, 0, group_exp=-128),
             maker.repeated(2, 20, 0, 0, group_exp=-128),
             maker.random(group_exp=-128)]
    floor, limit = RESET_CTRL["pivot_floor"], RESET_CTRL["dl_power_limit"]
    raw = [unclamped_ul_exp(case, floor, limit) for case in cases[:2]]
    assert all(max(values) > EXP_MAX for values in raw), \
        f"uplink exponents {raw} no longer pass {EXP_MAX}"
    await run_cases(dut, cases, seed=31)


def repeat_rows(num_ant):
    """A row with one antenna turned against a flat row, without terms. The
    rows differ mostly at that antenna, so the forward sums of the flat row
    crowd into it and clip at the raised prescale of section 7.1."""
    spike = np.array([-32767] + [6000] * (num_ant - 1), dtype=np.int64)
    flat = np.full(num_ant, 16000, dtype=np.int64)
    zeros = np.zeros(num_ant, dtype=np.int64)
    return num.normalize_group([(spike, zeros), (flat, zeros)], [-12, -12])


@cocotb.test()
async def forward_repeat(dut):
    """The uplink set clips a forward lane and runs its forward pass again at
    the set prescale, between two random groups."""
    num_ant, max_layer = sizes()
    maker = CaseMaker(33, num_ant, max_layer)
    rows, group_exp = repeat_rows(num_ant)
    cases = [maker.random(),
             maker.make("forward repeat", rows, 0b11, 0, 0, group_exp),
             maker.random()]
    floor, limit = RESET_CTRL["pivot_floor"], RESET_CTRL["dl_power_limit"]
    weights = cases[1].expected(floor, limit)
    detail = weights.result.detail
    assert detail["ul_shifts"]["repeated"] and not detail["dl_shifts"]["repeated"], \
        "the directed rows no longer clip an uplink forward lane"
    assert weights.solve_sat > 0, "the model counts no clipped operation"
    bench = await run_cases(dut, cases, seed=33)
    layers = [len(case.rows) for case in cases]
    repeat = (2 * 2 + 3 * 2) // 2
    want = sum(2 * k * k + 12 * k + k * num_ant // 8 for k in layers) + repeat
    want += sum(k for case, k in zip(cases, layers)
                if case.expected(floor, limit).result.detail["cb"] != 1 << 16)
    assert bench.requests == want, f"{bench.requests} solve requests, stated {want}"


@cocotb.test()
async def prescale_minus_one(dut):
    """Strong flat rows whose largest diagonal gives the set prescale -1 in
    both sets, so that the prescale shifts each row right by one, between two
    random groups."""
    num_ant, max_layer = sizes()
    maker = CaseMaker(35, num_ant, max_layer)
    amplitude = 20000 if num_ant == 64 else 32767
    signs = maker.rng.choice([-1, 1], size=(max_layer, num_ant))
    zeros = np.zeros(num_ant, dtype=np.int64)
    rows = [((amplitude * signs[k]).astype(np.int64), zeros) for k in range(max_layer)]
    group_exp = -14
    cases = [maker.random(),
             maker.make("prescale -1", rows, (1 << max_layer) - 1,
                        term_for(rows, 20, group_exp), term_for(rows, 20, group_exp), group_exp),
             maker.random()]
    floor, limit = RESET_CTRL["pivot_floor"], RESET_CTRL["dl_power_limit"]
    detail = cases[1].expected(floor, limit).result.detail
    assert detail["dl_shifts"]["pre"] == -1 and detail["ul_shifts"]["pre"] == -1, \
        "the directed rows no longer give the set prescale -1"
    await run_cases(dut, cases, seed=35)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", ["full", "layout"])
def test_solve_corners(preset):
    os.environ["VNUM_PRESET"] = preset
    runner.run("ivm_solve", "test_solve_corners", solve_sources(), preset=preset,
               build_name=f"vnum_solve_{preset}")
