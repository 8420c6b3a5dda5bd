# ============================================================================
# test_weights_corners.py
# Ring room, record order and numeric clamps of ivm_top_weights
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
from cocotb.triggers import Combine, RisingEdge  # noqa: E402

from common import runner  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from model import memory_image as image  # noqa: E402
from model import numerics as num  # noqa: E402
from weights_bench import (PIVOT_FLOOR, STATUS_BASE, Job, ScoreboardError,  # noqa: E402
                           WeightsBench, plans_lib, preset, wait_cycles_until)

# The ring starts on a 4 KB boundary, so no burst below is cut by a page
RING_BASE   = 0x2_0000_0000

QUEUE_DEPTH = 16
MAX_HELD    = 32

# 0x3FFF x 2^18 lies just below 2^32. Its bit length is even, so a real lane
# at the power limit rounds to 2048 and is written as 2047.
EVEN_POWER_LIMIT = 0x3FFF
WEIGHT_MAX       = (1 << (num.WEIGHT_W - 1)) - 1


def hold_channels(channels, hold):
    for channel in channels:
        channel.set_pause_generator(None)
        channel.pause = hold


def entries_read(bench):
    return sum(length + 1 for _, _, length in bench.env.checker.ar_log)


async def settled_cons(bench, period=1000, timeout=100000):
    """RING_CONS once it has stayed the same over three reads."""
    env = bench.env
    last, same = None, 0
    for _ in range(timeout // period):
        cons = await env.read("RING_CONS")
        same = same + 1 if cons == last else 0
        if same == 2:
            return cons
        last = cons
        await env.core_cycles(period)
    raise ScoreboardError(f"RING_CONS never settled; {await bench.snapshot()}")


async def check_all(bench):
    bench.expect_model()
    await bench.finish(len(bench.status), timeout=200000)
    errors = await bench.check_model_counters()
    assert not errors, errors


async def fill_ring_unseen(bench, jobs):
    """Ring entries and doorbell for jobs that the ring model is told of later."""
    for job in jobs:
        bench.memory.write(bench.ring_address(bench.prod), image.ring_entry(job.descriptor))
        job.ring_index = bench.prod
        bench.prod = (bench.prod + 1) % bench.ring_size
    await bench.env.write("RING_PROD", bench.prod)


def one_group_jobs(bench, slot, count):
    return [bench.job(slot, group, group, bench.num_layer, end_of_slot=group == count - 1)
            for group in range(count)]


# ----------------------------------------------------------------------------
# Ring room
# ----------------------------------------------------------------------------

@cocotb.test()
async def ring_queue_room(dut):
    """Both banks are held by slots whose estimates are withheld, so the next
    slot waits at the head of the queue. Reads stop when the queue is full,
    which cuts a burst short at 2 + 16 entries."""
    bench = WeightsBench(dut, seed=91, preset=preset(), latency=(20, 60), stall=0.0,
                         model=True)
    await bench.start(RING_BASE, ring_size=64, status_base=STATUS_BASE, status_size=8)
    held = [one_group_jobs(bench, slot, 1) for slot in (10, 11)]
    waiting = one_group_jobs(bench, 12, 24)
    jobs = held[0] + held[1] + waiting
    await fill_ring_unseen(bench, jobs)

    # The model takes no more than the design can fetch before a bank frees
    fetched = 2 + QUEUE_DEPTH
    for job in jobs[:fetched]:
        bench.ring.fetch(job.ring_index, job.descriptor)

    cons = await settled_cons(bench)
    level = await bench.env.read("DESC_LEVEL")
    assert level == QUEUE_DEPTH, f"DESC_LEVEL {level} with the head waiting for a bank"
    assert cons == fetched, f"RING_CONS {cons}, expected {fetched}"
    assert entries_read(bench) == cons, f"{entries_read(bench)} entries read, RING_CONS {cons}"

    for slot_jobs in held:
        bench.send_groups(slot_jobs[0])
        bench.computed(slot_jobs[0].slot)
    for job in jobs[fetched:]:
        bench.ring.fetch(job.ring_index, job.descriptor)
    for job in waiting:
        bench.send_groups(job)
    bench.computed(waiting[0].slot)
    await check_all(bench)
    assert await bench.env.read("RING_CONS") == bench.prod


@cocotb.test()
async def ring_held_limit(dut):
    """Group records cannot be written while the write channels are held, so
    every descriptor after the first stays held. Fetching pauses at 32 held
    descriptors, one entry past a multiple of the burst length, and goes on
    once the records drain."""
    bench = WeightsBench(dut, seed=92, preset=preset(), latency=(20, 60), stall=0.0,
                         model=True)
    await bench.start(RING_BASE, ring_size=64, status_base=STATUS_BASE, status_size=8)
    write = bench.memory.write_if
    hold_channels([write.aw_channel, write.w_channel], True)
    jobs = one_group_jobs(bench, 20, 40)
    bench.queue(jobs)
    await bench.fill_ring()

    # Only the write-out of group 0 has started
    cons = await settled_cons(bench)
    assert cons == MAX_HELD + 1, f"RING_CONS {cons} with the records held, expected {MAX_HELD + 1}"
    assert entries_read(bench) == cons, f"{entries_read(bench)} entries read, RING_CONS {cons}"
    assert any(length < 3 for _, _, length in bench.env.checker.ar_log), \
        "no read burst was cut short"

    hold_channels([write.aw_channel, write.w_channel], False)
    bench.computed(jobs[0].slot)
    await check_all(bench)
    assert await bench.env.read("RING_CONS") == bench.prod


# ----------------------------------------------------------------------------
# Record order
# ----------------------------------------------------------------------------

def record_written(bench, job):
    address, data = bench.image.records[(job.slot, job.plans[0].group)]
    return set(range(address, address + len(data), 64)) <= bench.memory.written_lines()


async def release_after(bench, channels, cycles):
    for _ in range(cycles):
        await RisingEdge(bench.dut.clk)
    hold_channels(channels, False)


@cocotb.test()
async def status_with_completion(dut):
    """The status record of one slot starts in the cycle in which the bank of
    the next slot completes. Slot n is complete and waits for the write
    response of its record, and slot n+1 has been written but is open until
    the descriptor of n+2 arrives. The response and the read data of that
    descriptor are released with offsets from -8 to 12 cycles, and every
    status record must still come out in slot order."""
    bench = WeightsBench(dut, seed=93, preset=preset(), latency=(20, 40), stall=0.0,
                         model=True)
    await bench.start(RING_BASE, ring_size=64, status_base=STATUS_BASE, status_size=64)
    env = bench.env
    layers = bench.num_layer
    response = bench.memory.write_if.b_channel.channel
    read_data = bench.memory.read_if.r_channel.channel
    for attempt, offset in enumerate(range(-8, 13)):
        slot = 3 * attempt + 100
        hold_channels([response], True)
        first = [bench.job(slot, 0, 0, layers, end_of_slot=False)]
        second = [bench.job(slot + 1, 0, 0, layers, end_of_slot=False)]
        bench.queue(first + second)
        await bench.fill_ring()
        await wait_cycles_until(env, lambda: record_written(bench, second[0]), 50000,
                                f"record of slot {slot + 1} not written")
        bench.computed(slot)
        bench.computed(slot + 1)

        # The descriptor of n+2 is read but its data held
        hold_channels([read_data], True)
        reads = len(env.checker.ar_log)
        third = [bench.job(slot + 2, 0, 0, layers)]
        bench.queue(third, chan=False)
        await bench.fill_ring()
        await wait_cycles_until(env, lambda: len(env.checker.ar_log) > reads, 5000,
                                f"entry of slot {slot + 2} not read")
        await env.core_cycles(20)
        await Combine(
            cocotb.start_soon(release_after(bench, [read_data], max(0, -offset))),
            cocotb.start_soon(release_after(bench, [response], max(0, offset))))

        bench.send_groups(third[0])
        bench.computed(slot + 2)
        bench.expect_model()
        await bench.wait_status(len(bench.status), timeout=50000, period=100)
    await check_all(bench)


# ----------------------------------------------------------------------------
# Numeric clamps
# ----------------------------------------------------------------------------

def weight_clamps(plan, dl_power_limit):
    """Mantissas above 2047 that the model clamps, per weight set."""
    clamps = {"dl": 0, "ul": 0}
    phase = []
    saturate, finishes = num.sat, {"dl": num.downlink_finish, "ul": num.uplink_finish}

    def spy_sat(value, width):
        if width == num.WEIGHT_W and phase:
            clamps[phase[-1]] += int(np.sum(np.asarray(value) > WEIGHT_MAX))
        return saturate(value, width)

    def spy_finish(name):
        def finish(*args):
            phase.append(name)
            try:
                return finishes[name](*args)
            finally:
                phase.pop()
        return finish

    num.sat = spy_sat
    num.downlink_finish, num.uplink_finish = spy_finish("dl"), spy_finish("ul")
    try:
        plans_lib.compute_weights(plan, PIVOT_FLOOR, dl_power_limit)
    finally:
        num.sat = saturate
        num.downlink_finish, num.uplink_finish = finishes["dl"], finishes["ul"]
    return clamps


def dominant_plan(rng, group, num_ant, peak, small):
    """One layer with a real peak on antenna 0 and small values elsewhere."""
    re = rng.integers(-small, small + 1, num_ant)
    im = rng.integers(-small, small + 1, num_ant)
    re[0], im[0] = peak, 0
    mantissa, row_exp = [(re, im)], [-12]
    return plans_lib.GroupPlan(group=group, own_mask=1, layer_map=list(range(16)),
                               dl_reg=0x40, ul_noise=0x40, mantissa=mantissa,
                               row_exp=row_exp,
                               channel=plans_lib.true_channel(mantissa, row_exp))


def plan_job(bench, slot, plan, end_of_slot):
    descriptor = Descriptor(slot=slot, first_group=plan.group, last_group=plan.group,
                            own_mask=plan.own_mask, end_of_slot=end_of_slot,
                            dl_reg=plan.dl_reg, ul_noise=plan.ul_noise,
                            layer_map=list(plan.layer_map), dest_addr=bench.allocate(1))
    bench.image.expect_group(descriptor, plan.group, plan.weights)
    return Job(descriptor, [plan])


@cocotb.test()
async def numeric_clamps(dut):
    """Weights at the 12-bit limit and regularization terms shifted out of the
    Gram units. Two groups carry one real antenna far above the others, with
    DL_POWER_LIMIT just below 2^32, so their peak lanes round to 2048 and are
    written as 2047 (Numerics Specification, sections 8 and 9). A third group
    has row exponents of 20, so its group exponent passes 8 and both terms
    shift right past their 32 bits to zero (section 4)."""
    bench = WeightsBench(dut, seed=94, preset=preset(), latency=(20, 60), stall=0.2)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    await bench.env.write("DL_POWER_LIMIT", EVEN_POWER_LIMIT)
    rng = np.random.default_rng(94)
    num_ant = bench.num_ant

    plans = [dominant_plan(rng, 0, num_ant, 30000, 50), dominant_plan(rng, 1, num_ant, 16384, 50)]
    clamps = [weight_clamps(plan, EVEN_POWER_LIMIT) for plan in plans]
    assert clamps[0]["dl"] and clamps[1]["ul"], f"model clamps {clamps}, expected both sets"

    layers = bench.num_layer
    own_mask = (1 << layers) - 1
    large = plans_lib.plan_group(rng, 2, own_mask, list(range(16)), num_ant,
                                 row_exp=[20] * layers, dl_reg=0x10000, ul_noise=0x10000)
    weights = plans_lib.compute_weights(large, PIVOT_FLOOR, EVEN_POWER_LIMIT)
    shift = 2 * weights.group_exp + num.TERM_FRAC_W
    assert shift > 32 and num.scale_term(large.dl_reg, weights.group_exp) == 0, \
        f"group exponent {weights.group_exp} keeps the terms"
    plans.append(large)

    jobs = [plan_job(bench, 50, plan, index == len(plans) - 1)
            for index, plan in enumerate(plans)]
    bench.queue_ok(jobs)
    await bench.fill_ring()
    await bench.finish(1)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["ring_queue_room", "ring_held_limit", "status_with_completion", "numeric_clamps"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_weights_corners(case):
    run_case("layout", case)


def run_case(name, case):
    os.environ["VWEIGHTS_PRESET"] = name
    runner.run("ivm_top_weights", "test_weights_corners", ["ivm_top_weights.f"], preset=name,
               build_name=f"vweights_{name}", testcase=case, seed=2)
