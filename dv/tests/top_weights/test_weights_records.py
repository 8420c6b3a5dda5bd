# ============================================================================
# test_weights_records.py
# Nulled group records of ivm_top_weights, word by word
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
import numpy as np  # noqa: E402

from common import runner  # noqa: E402
from model import reference as ref  # noqa: E402
from weights_bench import (DL_POWER_LIMIT, PIVOT_FLOOR, RING_BASE, STATUS_BASE,  # noqa: E402
                           WeightsBench, null_bench as nb, preset)


def own_mask(rng, num_layer, layers):
    return nb.random_mask(rng, layers, num_layer)


def plans_of(bench, rng, mask, null_mask, count, **options):
    layer_map = [int(lane) for lane in rng.permutation(16)]
    return [nb.plan_group(rng, 0, mask, null_mask, bench.num_ant, layer_map=layer_map,
                          **options) for _ in range(count)]


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def nulled_records(dut):
    """Two slots of groups with 0 to 8 neighbor rows, a muted group, a layer
    collinear with a neighbor, dependent neighbor rows and an own row that is
    zero on arrival. Every word of every record is compared with the model."""
    bench = WeightsBench(dut, seed=71, preset=preset(), latency=(20, 120), stall=0.25)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    rng = np.random.default_rng(71)
    layers = bench.num_layer
    full = (1 << layers) - 1

    # Slot 90: one descriptor per size of the nulling set
    muted = plans_of(bench, rng, full, 0xFF, 2)
    muted[1].muted = True
    first = [
        bench.null_job(90, 0, plans_of(bench, rng, full, 0x00, 2), end_of_slot=False),
        bench.null_job(90, 2, plans_of(bench, rng, full, nb.random_mask(rng, 1, 8), 2),
                       end_of_slot=False),
        bench.null_job(90, 4, plans_of(bench, rng, own_mask(rng, layers, max(1, layers // 2)),
                                       nb.random_mask(rng, 4, 8), 1),
                       end_of_slot=False, misalign=0x24),
        bench.null_job(90, 5, muted),
    ]

    # Slot 91, group 0: a neighbor row parallel to one own row
    count = min(3, layers)
    own, neighbor = ref.stacked_channel(rng, count, 4, bench.num_ant)
    target = int(rng.integers(count))
    neighbor[2] = ref.collinear_row(rng, own[target])
    collinear = nb.plan_group(rng, 0, own_mask(rng, layers, count), nb.random_mask(rng, 4, 8),
                              bench.num_ant, own=own, neighbor=neighbor)

    # Group 1: a repeated neighbor row and the sum of two others
    dependent = nb.plan_group(rng, 1, own_mask(rng, layers, 2), nb.random_mask(rng, 5, 8),
                              bench.num_ant, rms=2048.0)
    rows = dependent.neighbor_mantissa
    rows[-1] = (rows[0][0].copy(), rows[0][1].copy())
    rows[-2] = (rows[0][0] + rows[1][0], rows[0][1] + rows[1][1])

    # Group 2: one own row all zero, so that layer is collapsed on arrival
    silent = nb.plan_group(rng, 2, own_mask(rng, layers, min(2, layers)),
                           nb.random_mask(rng, 2, 8), bench.num_ant)
    silent.mantissa[0] = (np.zeros(bench.num_ant, dtype=np.int64),) * 2
    second = [bench.null_job(91, 0, [collinear], end_of_slot=False),
              bench.null_job(91, 1, [dependent], end_of_slot=False),
              bench.null_job(91, 2, [silent])]

    # The stimulus has to make the cases that it names
    assert collinear.weights.collapsed == 1 << target, \
        f"model collapsed mask {collinear.weights.collapsed:#x}, layer {target} expected"
    assert dependent.weights.rank == 3, f"model kept {dependent.weights.rank} of 5 rows"
    assert silent.weights.collapsed & 1, "model kept a layer with a zero row"
    assert all(plan.weights.rank == 8 for plan in muted[:1])

    for jobs in (first, second):
        bench.queue_ok(jobs)
    await bench.fill_ring()
    await bench.finish(2)

    # Engine counters of the written groups
    plans = [plan for job in first + second for plan in job.plans if plan.computed]
    want = {
        "CNT_RANK_DROP": sum(len(plan.neighbors) - plan.weights.rank for plan in plans),
        "CNT_LAYER_COLLAPSE": sum(bin(plan.weights.collapsed).count("1") for plan in plans),
        "CNT_PIVOT_FLOOR": sum(plan.weights.pivot_hits for plan in plans),
    }
    seen = {name: await env.read(name) for name in want}
    assert seen == want, f"counters {seen}, model {want}"
    dut._log.info("%d groups compared word by word, counters %s", len(plans) + 1, seen)


@cocotb.test()
async def zero_noise(dut):
    """A descriptor with ul_noise 0, with and without neighbor rows: its error
    words are zero, as the model has them, and a plain descriptor follows."""
    bench = WeightsBench(dut, seed=72, preset=preset(), latency=(20, 120), stall=0.25)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    rng = np.random.default_rng(72)
    layers = bench.num_layer
    full = (1 << layers) - 1
    quiet = [plans_of(bench, rng, full, 0x00, 2), plans_of(bench, rng, full, 0x0F, 2)]
    for plans in quiet:
        plans[0].ul_noise = 0
    jobs = [bench.null_job(92, 0, quiet[0], end_of_slot=False),
            bench.null_job(92, 2, quiet[1], end_of_slot=False),
            bench.null_job(92, 4, plans_of(bench, rng, full, 0x0F, 1))]
    for plans in quiet:
        assert all(not any(plan.weights.error) for plan in plans), "model error not zero"
    bench.queue_ok(jobs)
    await bench.fill_ring()
    await bench.finish(1)


@cocotb.test()
async def basis_counter(dut):
    """Dependent neighbor rows kept with RANK_THRESHOLD at 0 make a projection
    lane clip. The record words and CNT_BASIS_SAT follow the model, and the
    counter clears on a write."""
    bench = WeightsBench(dut, seed=73, preset=preset(), latency=(20, 120), stall=0.25)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    await env.write("RANK_THRESHOLD", 0)
    control = nb.Control(pivot_floor=PIVOT_FLOOR, dl_power_limit=DL_POWER_LIMIT,
                         rank_threshold=0)
    rng = np.random.default_rng(73)
    plans = [nb.dependent_basis_plan(rng, 0, bench.num_ant,
                                     layers=min(4, bench.num_layer))]
    jobs = [bench.null_job(93, 0, plans, control=control)]
    assert plans[0].weights.basis_sat, "the model saturates no basis or projection lane"
    bench.queue_ok(jobs)
    await bench.fill_ring()
    await bench.finish(1)

    want = {"CNT_BASIS_SAT": plans[0].weights.basis_sat,
            "CNT_SOLVE_SAT": plans[0].weights.solve_sat}
    seen = {name: await env.read(name) for name in want}
    assert seen == want, f"counters {seen}, model {want}"
    await env.write("CNT_BASIS_SAT", 0)
    cleared = await env.read("CNT_BASIS_SAT")
    assert cleared == 0, f"CNT_BASIS_SAT reads {cleared} after a write"
    dut._log.info("dependent basis record compared word by word, counters %s", seen)


def random_plans(bench, rng, count):
    """Groups of one descriptor with random sizes, and now and then a dependent
    or collinear neighbor row or a muted group."""
    layers = int(rng.integers(1, bench.num_layer + 1))
    nulls = int(rng.integers(0, 9))
    mask = own_mask(rng, bench.num_layer, layers)
    null_mask = nb.random_mask(rng, nulls, 8) if nulls else 0
    plans = plans_of(bench, rng, mask, null_mask, count)
    for plan in plans:
        draw = rng.random()
        if nulls >= 2 and draw < 0.2:
            rows = plan.neighbor_mantissa
            rows[-1] = (rows[0][0].copy(), rows[0][1].copy())
        elif nulls and draw < 0.35:
            own = plan.channel / 2.0 ** plan.row_exp[0]
            neighbor = plan.neighbor / 2.0 ** plan.neighbor_exp[0]
            neighbor[-1] = ref.collinear_row(rng, own[int(rng.integers(layers))])
            plan.neighbor_mantissa = nb.quantize(neighbor, 1.0)
        plan.muted = rng.random() < 0.1
    return plans


@cocotb.test()
async def random_records(dut):
    """Random slots of nulled and plain groups, every word compared."""
    seed = int(os.environ.get("VWEIGHTS_SEED", "1"))
    bench = WeightsBench(dut, seed=seed, preset=preset(), latency=(10, 200), stall=0.3)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=3)
    rng = np.random.default_rng(seed)
    num_group = bench.env.cfg["NUM_GROUP"]
    slot = int(rng.integers(256))
    for _ in range(4):
        jobs = []
        group = int(rng.integers(num_group - 12))
        descriptors = int(rng.integers(1, 4))
        for index in range(descriptors):
            count = int(rng.integers(1, 4))
            jobs.append(bench.null_job(slot, group, random_plans(bench, rng, count),
                                       end_of_slot=index == descriptors - 1,
                                       misalign=int(rng.integers(64))))
            group += count
        bench.queue_ok(jobs)
        slot = (slot + int(rng.integers(1, 4))) % 256
    bench.start_feeder()
    await bench.wait_status(4)
    await bench.feeder
    await bench.env.core_cycles(300)
    await bench.check()


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

KNOWN_ISSUES = {}


def run_case(name, case):
    os.environ["VWEIGHTS_PRESET"] = name
    runner.run("ivm_top_weights", "test_weights_records", ["ivm_top_weights.f"], preset=name,
               build_name=f"vweights_{name}", testcase=case, seed=2)


@pytest.mark.parametrize("name", [
    pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[name]))
    if name in KNOWN_ISSUES else name for name in ("layout", "full")])
def test_weights_records(name):
    run_case(name, "nulled_records")


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in ["zero_noise", "basis_counter"]])
def test_weights_records_layout(case):
    run_case("layout", case)


@pytest.mark.long
@pytest.mark.parametrize("name", ["layout", "full"])
@pytest.mark.parametrize("seed", [3, 4, 5])
def test_weights_records_random(name, seed):
    os.environ["VWEIGHTS_SEED"] = str(seed)
    run_case(name, "random_records")
