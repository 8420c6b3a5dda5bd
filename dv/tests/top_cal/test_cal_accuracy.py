# ============================================================================
# test_cal_accuracy.py
# Calibrated weights, accuracy and nulls on ivm_top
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

import accuracy_bench as ab  # noqa: E402
from accuracy_bench import nb  # noqa: E402
from common import runner  # noqa: E402
from common.packed import DIR_UL  # noqa: E402

SIM_SEED = 2
FIRST_SLOT = 20

# Slots in order: table, enable. The second slot commits the table of the
# first with the enable clear, so both solve the same channels.
SLOTS = (("random", True), ("random", False), ("unit", True), ("half", True))


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

def uplink_words(words):
    return {f"{w['group']}.{w['layer']}.{w['quarter']}": w["data"]
            for w in words if w["dir"] == DIR_UL}


@cocotb.test()
async def calibrated_slots(dut):
    """The class groups in four slots, each committed through CAL_CTRL: a
    random table, the same table with the enable clear, a table of
    magnitude 1.0 and one of magnitude 0.5. Every write, both streams and
    the counters are compared with the model, and the figures go to the
    result file."""
    rng = np.random.default_rng(81)
    groups = len(ab.CLASS_GROUPS)
    env = await nb.start_env(dut, seed=81, num_groups=groups, sink_ready=0.9, source_gap=0.05)
    tap = nb.WriteTap(dut)
    regs = ab.CalRegisters(env.num_ant)
    commits = ab.Commits(env.num_ant)
    base = ab.class_plans(rng, env.num_ant, env.num_layer)
    tables = {"random": ab.random_table(rng, env.num_ant),
              "unit": ab.circle_table(rng, env.num_ant, 1.0),
              "half": ab.circle_table(rng, env.num_ant, 0.5)}
    plain = ab.with_binding(base, None)
    for plan in plain:
        plan.compute(env.control)
    results = {"preset": env.preset, "slots": []}

    for index, (name, enable) in enumerate(SLOTS):
        slot = FIRST_SLOT + index
        binding = await ab.commit(env, regs, commits, tables[name], enable)
        plans = ab.with_binding(base, binding)
        for plan in plans:
            plan.compute(env.control)
        for counter in ab.COUNTERS:
            await env.write(counter, 0)
        run = nb.SlotRun(env, tap, slot, plans, groups)
        await run.load()
        errors, words, sides = nb.check_writes(tap, slot, plans)
        errors += await run.stream(rng)

        # Counters and calibration status after both symbols
        want = {counter: ab.model_count(counter, plans) for counter in ab.COUNTERS}
        want["ERR_STATUS"] = 0
        seen = {counter: await env.read(counter) for counter in want}
        errors += [f"{key} reads {seen[key]}, model {want[key]}" for key in want
                   if seen[key] != want[key]]
        status = regs.status_fields(await env.read(regs.status))
        expected_status = {"PENDING": 0, "COUNT": binding.count, "DL_COUNT": binding.count,
                           "UL_COUNT": binding.count}

        # Figures from the written weights
        figures = []
        true_coefficients = None if enable else ab.num.cal_coefficients(tables["random"])
        for plan in plans:
            dl_re, dl_im = ab.mantissas(words, plan, env.num_ant, 0)
            _, ul_weights, side = nb.captured_weights(words, sides, plan, env.num_ant)
            figures.append(ab.group_figures(
                plan, dl_re, dl_im, ab.num.to_signed(side["dl_exp"], 8), ul_weights,
                side["collapsed"], env.control.dl_power_limit, rng, true_coefficients))
        magnitudes = ab.table_magnitudes(tables[name])
        for line in errors[:10]:
            dut._log.error("slot %d: %s", slot, line)
        for entry in figures:
            dut._log.info("slot %d %s (table %s, enable %d): EVM %.1f dB, weight error %.1f "
                          "dB, uplink SINR off float64 by %.3f dB%s", slot, entry["label"],
                          name, enable, entry["evm_db"], entry["weight_error_db"],
                          entry["sinr_delta_db"],
                          f", null depth {entry['dl_depth_db']:.1f} dB downlink, "
                          f"{entry['ul_depth_db']:.1f} dB uplink" if entry["nulls"] else "")
        results["slots"].append({
            "slot": slot, "table": name, "enable": enable, "count": binding.count,
            "magnitudes": magnitudes, "errors": errors, "figures": figures,
            "status": status, "expected_status": expected_status,
            "solve_sat": seen["CNT_SOLVE_SAT"], "uplink": uplink_words(words),
            "model_uplink_plain": all(plan.weights.ul_words == other.weights.ul_words
                                      for plan, other in zip(plans, plain))})
    ab.write_results(results)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

# The cases read one simulation run, so they are kept on one worker
pytestmark = pytest.mark.xdist_group("cal_accuracy")


@pytest.fixture(scope="module")
def results():
    out = runner.BUILD / "sim" / "cal_accuracy_layout.json"
    if out.exists():
        out.unlink()
    os.environ["IVM_CAL_OUT"] = str(out)
    os.environ["VNULL_PRESET"] = "layout"
    runner.run("ivm_top", "test_cal_accuracy", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase="calibrated_slots", seed=SIM_SEED)
    return ab.read_results(out)


def calibrated(results):
    return [slot for slot in results["slots"] if slot["enable"]]


@pytest.mark.parametrize("slot", range(len(SLOTS)))
def test_words(results, slot):
    """Every weight word, side entry, stream beat and counter equals the model
    with the table of its bank."""
    entry = results["slots"][slot]
    assert not entry["errors"], \
        f"slot {entry['slot']} ({entry['table']}, enable {entry['enable']}): " \
        f"{len(entry['errors'])} mismatches, first: {entry['errors'][0]}"


def test_tables(results):
    """The random table lies within magnitudes 0.5 to 1.0, and the circle
    tables reach 1.0 and 0.5 exactly and stay within 2^-13 below."""
    spans = {slot["table"]: slot["magnitudes"] for slot in results["slots"]}
    low, high = spans["random"]
    assert 0.5 - 2 ** -14 <= low and high <= 1.0, f"random table {low}, {high}"
    for name, magnitude in (("unit", 1.0), ("half", 0.5)):
        low, high = spans[name]
        assert magnitude - 2 ** -13 <= low and high == magnitude, f"{name} table {low}, {high}"


@pytest.mark.parametrize("slot", range(len(SLOTS)))
def test_cal_status(results, slot):
    """PENDING clear, COUNT and both stream counts at the commit of the slot,
    once both of its symbols have left the array."""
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
    """The uplink words of every calibrated slot equal those that the engine
    wrote for the same groups with the enable clear, and the model gives the
    same words without any calibration."""
    plain = next(slot for slot in results["slots"] if not slot["enable"])
    assert plain["uplink"], "no uplink word captured with the enable clear"
    for slot in calibrated(results):
        differ = [key for key in plain["uplink"] if slot["uplink"].get(key) != plain["uplink"][key]]
        assert not differ and len(slot["uplink"]) == len(plain["uplink"]), \
            f"slot {slot['slot']} ({slot['table']}): uplink words {differ[:5]} differ"
    assert all(slot["model_uplink_plain"] for slot in results["slots"])


def test_solve_saturation(results):
    seen = {slot["slot"]: slot["solve_sat"] for slot in results["slots"]}
    assert not any(seen.values()), f"CNT_SOLVE_SAT by slot {seen}"


@pytest.mark.parametrize("table", ["random", "unit", "half"])
def test_null_depth(results, table):
    """Leakage to the protected users on their true downlink rows
    h_n[a] / c_a, and of the uplink weights on the uplink rows, against the
    unprojected weights formed the same way, summed and user by user."""
    slot = next(slot for slot in calibrated(results) if slot["table"] == table)
    nulled = [entry for entry in slot["figures"] if entry["nulls"]]
    assert nulled, "no group with nulls"
    worst = max(max(entry["dl_depth_db"], entry["ul_depth_db"]) for entry in nulled)
    assert worst <= nb.NULL_DEPTH_DB, f"{table} table: null depth only {-worst:.1f} dB"
    user = max(max(entry["dl_user_depth_db"]) for entry in nulled)
    assert user <= nb.NULL_DEPTH_DB, f"{table} table: one protected user only {-user:.1f} dB down"


def test_null_depth_enable_clear(results):
    """With the enable clear the weights null the uplink estimates, so the
    true downlink rows of the random table see no 30 dB null, summed or for
    any one user."""
    slot = next(slot for slot in results["slots"] if not slot["enable"])
    nulled = [entry for entry in slot["figures"] if entry["nulls"]]
    assert nulled, "no group with nulls"
    deepest = min(entry["dl_depth_db"] for entry in nulled)
    assert deepest > nb.NULL_DEPTH_DB, \
        f"null depth {-deepest:.1f} dB on the true downlink rows with the enable clear"
    user = min(min(entry["dl_user_depth_db"]) for entry in nulled)
    assert user > nb.NULL_DEPTH_DB, \
        f"one protected user {-user:.1f} dB down on its true downlink row with the enable clear"
