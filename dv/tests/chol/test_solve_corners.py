# ============================================================================
# test_solve_corners.py
# Uplink exponent clamp through ivm_solve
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
from model import numerics as num  # noqa: E402
from test_chol import RESET_CTRL, CaseMaker, run_cases, sizes, solve_sources  # noqa: E402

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


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", ["full", "layout"])
def test_solve_corners(preset):
    os.environ["VNUM_PRESET"] = preset
    runner.run("ivm_solve", "test_solve_corners", solve_sources(), preset=preset,
               build_name=f"vnum_solve_{preset}")
