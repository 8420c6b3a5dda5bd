# ============================================================================
# test_cal_records.py
# Calibrated group records of ivm_top_weights
# ============================================================================

import os
import pathlib
import sys

import numpy as np
import pytest

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE, DV / "tests" / "top_weights"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402

import accuracy_bench as ab  # noqa: E402
from accuracy_bench import nb  # noqa: E402
from common import runner  # noqa: E402
from weights_bench import (NULL_CONTROL, RING_BASE, STATUS_BASE, ScoreboardError,  # noqa: E402
                           WeightsBench)

SIM_SEED = 2
FIRST_SLOT = 30

# Slots in order: table, enable. The second slot commits the table of the
# first with the enable clear, so both solve the same channels.
SLOTS = (("random", True), ("random", False), ("unit", True), ("half", True))


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

@cocotb.test()
async def calibrated_records(dut):
    """The class groups in four slots, each committed through CAL_CTRL as in
    the inline test. Every record word is compared with the model, and the
    figures are taken from the records in memory."""
    bench = WeightsBench(dut, seed=82, preset="layout", latency=(20, 120), stall=0.25)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    rng = np.random.default_rng(82)
    regs = ab.CalRegisters(env.num_ant)
    commits = ab.Commits(env.num_ant)
    base = ab.class_plans(rng, env.num_ant, env.num_layer)
    tables = {"random": ab.random_table(rng, env.num_ant),
              "unit": ab.circle_table(rng, env.num_ant, 1.0),
              "half": ab.circle_table(rng, env.num_ant, 0.5)}
    results = {"preset": env.preset, "slots": []}

    for index, (name, enable) in enumerate(SLOTS):
        slot = FIRST_SLOT + index
        binding = await ab.commit(env, regs, commits, tables[name], enable)
        plans = ab.with_binding(base, binding)
        for counter in ab.COUNTERS:
            await env.write(counter, 0)
        jobs = [bench.null_job(slot, plan.group, [plan], end_of_slot=plan is plans[-1])
                for plan in plans]
        bench.queue_ok(jobs)
        await bench.fill_ring()
        errors = []
        try:
            await bench.finish(index + 1)
        except ScoreboardError as error:
            errors.append(str(error))

        want = {counter: ab.model_count(counter, plans) for counter in ab.COUNTERS}
        seen = {counter: await env.read(counter) for counter in want}
        errors += [f"{key} reads {seen[key]}, model {want[key]}" for key in want
                   if seen[key] != want[key]]

        # Stream counts read 0 in this build
        status = regs.status_fields(await env.read(regs.status))
        expected_status = {"PENDING": 0, "COUNT": binding.count, "DL_COUNT": 0, "UL_COUNT": 0}

        figures, uplink = [], {}
        true_coefficients = None if enable else ab.num.cal_coefficients(tables["random"])
        for plan in plans:
            address, want_bytes = bench.image.records[(slot, plan.group)]
            record = ab.record_weights(bench.memory.read(address, len(want_bytes)),
                                       env.num_layer, env.num_ant, len(plan.users))
            uplink[str(plan.group)] = record["uplink"]
            figures.append(ab.group_figures(
                plan, record["dl_re"], record["dl_im"], record["dl_exp"], record["ul_weights"],
                record["collapsed"], NULL_CONTROL.dl_power_limit, rng, true_coefficients))
        for line in errors[:10]:
            dut._log.error("slot %d: %s", slot, line)
        for entry in figures:
            dut._log.info("slot %d %s (table %s, enable %d): EVM %.1f dB, uplink SINR off "
                          "float64 by %.3f dB%s", slot, entry["label"], name, enable,
                          entry["evm_db"], entry["sinr_delta_db"],
                          f", null depth {entry['dl_depth_db']:.1f} dB downlink, "
                          f"{entry['ul_depth_db']:.1f} dB uplink" if entry["nulls"] else "")
        results["slots"].append({
            "slot": slot, "table": name, "enable": enable, "count": binding.count,
            "errors": errors, "figures": figures, "status": status,
            "expected_status": expected_status, "solve_sat": seen["CNT_SOLVE_SAT"],
            "uplink": uplink})
    ab.write_results(results)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

# The cases read one simulation run, so they are kept on one worker
pytestmark = pytest.mark.xdist_group("cal_records")


@pytest.fixture(scope="module")
def results():
    out = runner.BUILD / "sim" / "cal_records_layout.json"
    if out.exists():
        out.unlink()
    os.environ["IVM_CAL_OUT"] = str(out)
    os.environ["VWEIGHTS_PRESET"] = "layout"
    runner.run("ivm_top_weights", "test_cal_records", ["ivm_top_weights.f"], preset="layout",
               build_name="vweights_layout", testcase="calibrated_records", seed=SIM_SEED)
    return ab.read_results(out)


def calibrated(results):
    return [slot for slot in results["slots"] if slot["enable"]]


@pytest.mark.parametrize("slot", range(len(SLOTS)))
def test_records(results, slot):
    """Every record word, with the commit count and enable of its bank, and
    the engine counters equal the model."""
    entry = results["slots"][slot]
    assert not entry["errors"], \
        f"slot {entry['slot']} ({entry['table']}, enable {entry['enable']}): " \
        f"{len(entry['errors'])} mismatches, first: {entry['errors'][0]}"


@pytest.mark.parametrize("slot", range(len(SLOTS)))
def test_cal_status(results, slot):
    entry = results["slots"][slot]
    assert entry["status"] == entry["expected_status"], \
        f"slot {entry['slot']}: CAL_STATUS {entry['status']}, model {entry['expected_status']}"


@pytest.mark.parametrize("table", ["random", "unit", "half"])
def test_downlink_evm(results, table):
    slot = next(slot for slot in calibrated(results) if slot["table"] == table)
    worst = max(entry["evm_db"] for entry in slot["figures"])
    assert worst <= nb.EVM_TARGET_DB, f"{table} table: downlink EVM {worst:.1f} dB"


@pytest.mark.parametrize("table", ["random", "unit", "half"])
def test_uplink_sinr(results, table):
    slot = next(slot for slot in calibrated(results) if slot["table"] == table)
    worst = max(entry["sinr_delta_db"] for entry in slot["figures"])
    assert worst <= nb.SINR_TARGET_DB, f"{table} table: uplink SINR off float64 by {worst:.3f} dB"


def test_uplink_unchanged(results):
    """The uplink block of every calibrated record equals that of the same
    group written with the enable clear."""
    plain = next(slot for slot in results["slots"] if not slot["enable"])
    assert plain["uplink"], "no record read with the enable clear"
    for slot in calibrated(results):
        assert slot["uplink"] == plain["uplink"], \
            f"slot {slot['slot']} ({slot['table']}): uplink records differ"


def test_solve_saturation(results):
    seen = {slot["slot"]: slot["solve_sat"] for slot in results["slots"]}
    assert not any(seen.values()), f"CNT_SOLVE_SAT by slot {seen}"


@pytest.mark.parametrize("table", ["random", "unit", "half"])
def test_null_depth(results, table):
    slot = next(slot for slot in calibrated(results) if slot["table"] == table)
    nulled = [entry for entry in slot["figures"] if entry["nulls"]]
    assert nulled, "no group with nulls"
    worst = max(max(entry["dl_depth_db"], entry["ul_depth_db"]) for entry in nulled)
    assert worst <= nb.NULL_DEPTH_DB, f"{table} table: null depth only {-worst:.1f} dB"
    user = max(max(entry["dl_user_depth_db"]) for entry in nulled)
    assert user <= nb.NULL_DEPTH_DB, f"{table} table: one protected user only {-user:.1f} dB down"


def test_null_depth_enable_clear(results):
    slot = next(slot for slot in results["slots"] if not slot["enable"])
    nulled = [entry for entry in slot["figures"] if entry["nulls"]]
    assert nulled, "no group with nulls"
    deepest = min(entry["dl_depth_db"] for entry in nulled)
    assert deepest > nb.NULL_DEPTH_DB, \
        f"null depth {-deepest:.1f} dB on the true downlink rows with the enable clear"
    user = min(min(entry["dl_user_depth_db"]) for entry in nulled)
    assert user > nb.NULL_DEPTH_DB, \
        f"one protected user {-user:.1f} dB down on its true downlink row with the enable clear"
