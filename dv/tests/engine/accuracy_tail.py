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

# Every point runs without calibration and again with each table
CAL_RUNS = (None, "random", "half")

# Figures of a table that miss their target, with the worst group measured
KNOWN_ISSUES = {}


# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------

def group_name(row):
    table = f" {row['cal']} table" if row["cal"] else ""
    return (f"cond{row['cond']}-snr{row['dl_snr']:g}-spread{row['spread']:g}-"
            f"null{row['nulls']} seed {row['seed']}{table}")


def table_name(cal):
    return cal or "no"


def plain_key(row):
    return (row["cond"], row["dl_snr"], row["spread"], row["nulls"], row["seed"])


def mark_uplink(rows):
    """uplink_changed of a calibrated row: its uplink words, exponents, gains
    and errors differ from those of the same point without a table."""
    plain = {plain_key(row): row["ul_digest"] for row in rows if row["cal"] is None}
    for row in rows:
        row["uplink_changed"] = int(row["cal"] is not None
                                    and row["ul_digest"] != plain.get(plain_key(row)))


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
    "uplink changed by calibration": ("uplink_changed", max, lambda value: value == 0, "{}"),
}


def figure_of(row, key):
    return key(row) if callable(key) else row[key]


def in_scope(row, key):
    if key is depth:
        return bool(row["nulls"])
    if key == "uplink_changed":
        return row["cal"] is not None
    return True


def summarize(rows):
    """Worst group and the number of groups over the limit, for every figure."""
    summary = {}
    for name, (key, worst_of, within, form) in FIGURES.items():
        scope = [row for row in rows if in_scope(row, key)]
        if not scope:
            summary[name] = {"worst": None, "group": "", "groups": 0, "failing": [],
                             "text": "none"}
            continue
        worst = worst_of(scope, key=lambda row: figure_of(row, key))
        value = figure_of(worst, key)
        summary[name] = {"worst": value, "group": group_name(worst), "groups": len(scope),
                         "failing": [group_name(row) for row in scope
                                     if not within(figure_of(row, key))],
                         "text": form.format(value)}
    return summary


@pytest.fixture(scope="module")
def tail():
    points = list(enumerate(dict(point, cal=cal) for cal in CAL_RUNS
                            for point in acc.sweep_points("tail")))

    # One BLAS thread per process, because the machine is shared and the
    # matrices are small enough that threads only add contention
    for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
        os.environ[name] = "1"
    start = time.monotonic()
    with multiprocessing.get_context("spawn").Pool(JOBS) as pool:
        rows = pool.map(acc.model_point, points, chunksize=16)
    seconds = time.monotonic() - start

    mark_uplink(rows)
    by_table = {table_name(cal): summarize([row for row in rows if row["cal"] == cal])
                for cal in CAL_RUNS}
    out = runner.BUILD / "sim" / "accuracy_tail.json"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(json.dumps({"seconds": seconds, "jobs": JOBS, "by_table": by_table,
                               "results": rows}, indent=1))
    print(f"\naccuracy-tail: {len(rows)} groups in {seconds:.0f} s on {JOBS} processes")
    for table, summary in by_table.items():
        print(f" {table} table:")
        for name, figure in summary.items():
            if figure["groups"] == 0:
                continue
            if figure["worst"]:
                print(f"  {name}: worst {figure['text']} at {figure['group']}, "
                      f"{len(figure['failing'])} of {figure['groups']} groups over the limit")
            else:
                print(f"  {name}: none in {figure['groups']} groups")
    return rows, by_table


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("cal", CAL_RUNS, ids=table_name)
def test_tail_size(tail, cal):
    rows = [row for row in tail[0] if row["cal"] == cal]
    assert len(rows) >= MIN_GROUPS, f"{len(rows)} groups"
    assert {row["cond"] for row in rows} == set(acc.SHAPES)
    assert {row["nulls"] for row in rows} == {0, 8}
    assert {row["spread"] for row in rows} == {0.0, 10.0, 20.0}


def figure_cases():
    """Every figure of every table run, the uplink comparison only where a
    table is set."""
    for cal in CAL_RUNS:
        for name in FIGURES:
            if cal is None and name == "uplink changed by calibration":
                continue
            reason = KNOWN_ISSUES.get((cal, name))
            marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
            yield pytest.param(table_name(cal), name, marks=marks,
                               id=f"{table_name(cal)} table-{name}")


@pytest.mark.parametrize("table,name", list(figure_cases()))
def test_tail(tail, table, name):
    _, by_table = tail
    figure = by_table[table][name]
    failing = figure["failing"]
    assert figure["groups"], f"{name}: no group measured"
    assert not failing, (f"{name}: {len(failing)} of {figure['groups']} groups over the limit, "
                         f"worst {figure['text']} at {figure['group']}, first "
                         f"{', '.join(failing[:5])}")
