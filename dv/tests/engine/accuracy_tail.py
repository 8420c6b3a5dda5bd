# ============================================================================
# accuracy_tail.py
# Model-only accuracy sweep over the channel class
# ============================================================================

import json
import multiprocessing
import os
import pathlib
import sys
import time

import pytest

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE, DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import accuracy_groups as acc  # noqa: E402
from common import runner  # noqa: E402

JOBS = int(os.environ.get("IVM_TAIL_JOBS", "2"))
MIN_GROUPS = 3000


# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------

def group_name(row):
    return (f"cond{row['cond']}-snr{row['dl_snr']:g}-spread{row['spread']:g}-"
            f"null{row['nulls']} seed {row['seed']}")


def depth(row):
    return max(row["dl_depth_db"], row["ul_depth_db"])


# Every figure has a bad end (the worst group) and its limit on that side
FIGURES = {
    "uplink SINR off float64": ("sinr_delta_db", max, lambda value: value <= acc.SINR_TARGET_DB,
                                "{:.3f} dB"),
    "downlink EVM": ("evm_db", max, lambda value: value <= acc.EVM_TARGET_DB, "{:.1f} dB"),
    "null depth": (depth, max, lambda value: value <= -acc.NULL_DEPTH_DB, "{:.1f} dB"),
    "saturated solve operations": ("solve_sat", max, lambda value: value == 0, "{}"),
    "saturated basis and projection operations": ("basis_sat", max, lambda value: value == 0,
                                                  "{}"),
}


def figure_of(row, key):
    return key(row) if callable(key) else row[key]


def summarize(rows):
    """Worst group and the number of groups over the limit, for every figure."""
    summary = {}
    for name, (key, worst_of, within, form) in FIGURES.items():
        scope = [row for row in rows if key is not depth or row["nulls"]]
        worst = worst_of(scope, key=lambda row: figure_of(row, key))
        value = figure_of(worst, key)
        summary[name] = {"worst": value, "group": group_name(worst), "groups": len(scope),
                         "failing": [group_name(row) for row in scope
                                     if not within(figure_of(row, key))],
                         "text": form.format(value)}
    return summary


@pytest.fixture(scope="module")
def tail():
    points = list(enumerate(acc.sweep_points("tail")))

    # One BLAS thread per process, because the machine is shared and the
    # matrices are small enough that threads only add contention
    for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
        os.environ[name] = "1"
    start = time.monotonic()
    with multiprocessing.get_context("spawn").Pool(JOBS) as pool:
        rows = pool.map(acc.model_point, points, chunksize=16)
    seconds = time.monotonic() - start

    summary = summarize(rows)
    out = runner.BUILD / "sim" / "accuracy_tail.json"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(json.dumps({"seconds": seconds, "jobs": JOBS, "summary": summary,
                               "results": rows}, indent=1))
    print(f"\naccuracy-tail: {len(rows)} groups in {seconds:.0f} s on {JOBS} processes")
    for name, figure in summary.items():
        if figure["worst"]:
            print(f"  {name}: worst {figure['text']} at {figure['group']}, "
                  f"{len(figure['failing'])} of {figure['groups']} groups over the limit")
        else:
            print(f"  {name}: none in {figure['groups']} groups")
    return rows, summary


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

def test_tail_size(tail):
    rows, _ = tail
    assert len(rows) >= MIN_GROUPS, f"{len(rows)} groups"
    assert {row["cond"] for row in rows} == set(acc.SHAPES)
    assert {row["nulls"] for row in rows} == {0, 8}
    assert {row["spread"] for row in rows} == {0.0, 10.0, 20.0}


@pytest.mark.parametrize("name", list(FIGURES))
def test_tail(tail, name):
    _, summary = tail
    figure = summary[name]
    failing = figure["failing"]
    assert not failing, (f"{name}: {len(failing)} of {figure['groups']} groups over the limit, "
                         f"worst {figure['text']} at {figure['group']}, first "
                         f"{', '.join(failing[:5])}")
