# ============================================================================
# test_null_corners.py
# Nulling sets that leave the projection without a basis
# ============================================================================

import os
import pathlib
import sys

import numpy as np
import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE, DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

import engine_bench as bench  # noqa: E402
import test_weight_engine as engine  # noqa: E402
from common import runner  # noqa: E402
from model import numerics as num  # noqa: E402
from solve_bench import GroupCase  # noqa: E402

ROW_EXP = -12


def null_case(rng, index, num_ant, own_mask, neighbors, label):
    """Rayleigh own rows beside the given neighbor rows."""
    layers = bin(own_mask).count("1")
    own = bench.rayleigh_mantissa(rng, layers, num_ant, 4096.0)
    exps = [ROW_EXP] * (len(neighbors) + layers)
    rows, group_exp = num.normalize_group(neighbors + own, exps, neighbors=len(neighbors))
    noise = bench.descriptor_term(4096.0 ** 2 * 4.0 ** ROW_EXP / 100.0)
    return GroupCase(slot=5, group=index, bank=index % 2, own_mask=own_mask,
                     dl_reg=noise * layers, ul_noise=noise, group_exp=group_exp,
                     rows=dict(enumerate(rows[len(neighbors):])),
                     neighbors=dict(enumerate(rows[:len(neighbors)])), label=label)


def zero_row(num_ant):
    return (np.zeros(num_ant, dtype=np.int64), np.zeros(num_ant, dtype=np.int64))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def empty_basis(dut):
    """Every neighbor row is zero, so orth keeps no basis row and the
    projection goes from the original powers straight to its final step.
    Groups with a real neighbor follow, so the engine runs on afterwards."""
    num_ant, max_layer = engine.sizes()
    rng = np.random.default_rng(83)
    full = (1 << max_layer) - 1
    real = bench.rayleigh_mantissa(rng, 1, num_ant, 4096.0)
    cases = [
        null_case(rng, 0, num_ant, full, [zero_row(num_ant)], "one zero neighbor"),
        null_case(rng, 1, num_ant, 0b11, [zero_row(num_ant)] * 3, "three zero neighbors"),
        null_case(rng, 2, num_ant, full, real, "one real neighbor"),
        null_case(rng, 3, num_ant, 0b1, [zero_row(num_ant)] * 2, "two zero neighbors"),
    ]
    await engine.run_cases(dut, cases, seed=83)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", ["full", "layout"])
def test_null_corners(preset):
    os.environ["VNUM_PRESET"] = preset
    runner.run("ivm_weight_engine", "test_null_corners", ["ivm_top.f"], preset=preset,
               build_name=f"vnum_weight_engine_{preset}", testcase="empty_basis")
