# ============================================================================
# test_weights_pause.py
# Slot number jumps on ivm_top_weights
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
from weights_bench import RING_BASE, STATUS_BASE, WeightsBench, preset  # noqa: E402


# The first slot sits just below the wrap, so every jump also crosses slot 255
FIRST_SLOT  = 250


def slot_jobs(bench, slot):
    """Two descriptors of one slot, the second with fewer layers."""
    bench.image.retire(slot)
    layers = bench.num_layer
    return [bench.job(slot, 0, 1, layers, end_of_slot=False),
            bench.job(slot, 2, 3, max(1, layers // 2))]


async def run_slots(bench, slots):
    """Put the descriptors of ``slots`` in the ring together, and send their
    channel estimates only once every descriptor has been fetched. A slot's
    first descriptor reaches the head of the queue before the last group of
    the slot ahead of it is dispatched, so it is checked against that slot.
    Returns the slots that the model rejects, whose records are not expected."""
    jobs = {slot: slot_jobs(bench, slot) for slot in slots}
    for slot in slots:
        bench.queue(jobs[slot], chan=False)
    await bench.fill_ring()
    await bench.wait_fetched()
    accepted = {id(descriptor) for descriptor in bench.ring.accepted}
    refused = []
    for slot in slots:
        taken = [job for job in jobs[slot] if id(job.descriptor) in accepted]
        for job in jobs[slot]:
            if job not in taken:
                for group in job.descriptor.groups():
                    bench.image.forget_group(slot, group)
        if not taken:
            refused.append(slot)
            continue
        for job in taken:
            bench.send_groups(job)
        bench.computed(slot)
    bench.expect_model()
    await bench.finish(len(bench.status))
    assert not await bench.check_model_counters()
    return refused


async def pause_run(dut, pause):
    bench = WeightsBench(dut, seed=40 + pause, preset=preset(), latency=(20, 80), stall=0.25,
                         model=True)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    near = FIRST_SLOT
    far = (near + pause) % 256

    # One slot at a time, the far slot after the record of the near one
    for slot in (near, far):
        assert not await run_slots(bench, [slot]), f"slot {slot} rejected"
        dut._log.info("slot %d written, %d status records", slot, len(bench.status))

    # The same jump again, named before the slot ahead of it has its record. A
    # distance of 128 or more reads as older, so that slot is rejected.
    after = (far + 1) % 256
    refused = await run_slots(bench, [after, (after + pause) % 256])
    want = [(after + pause) % 256] if pause % 256 >= 128 else []
    assert refused == want, f"slots {refused} rejected, expected {want}"
    reasons = {reason for _, reason in bench.ring.rejected}
    assert reasons <= {"slot older than the previous descriptor"}, reasons


@cocotb.test()
async def pause_63(dut):
    await pause_run(dut, 63)


@cocotb.test()
async def pause_64(dut):
    await pause_run(dut, 64)


@cocotb.test()
async def pause_65(dut):
    await pause_run(dut, 65)


@cocotb.test()
async def pause_128(dut):
    await pause_run(dut, 128)


@cocotb.test()
async def pause_300(dut):
    await pause_run(dut, 300)


@cocotb.test()
async def reopen_forgotten(dut):
    """A slot named again after a later slot has been forgotten opens afresh,
    although it is older than the slot before it."""
    bench = WeightsBench(dut, seed=46, preset=preset(), latency=(20, 80), stall=0.25,
                         model=True)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    for slot in (FIRST_SLOT, (FIRST_SLOT + 10) % 256, FIRST_SLOT):
        assert not await run_slots(bench, [slot]), f"slot {slot} rejected"
        dut._log.info("slot %d written, %d status records", slot, len(bench.status))


@cocotb.test()
async def random_jumps(dut):
    """Random forward jumps of 1 to 127 slots, some plus 256, one slot at a time
    or two back to back. Jumps that read as backward are left to the cases above."""
    seed = int(os.environ.get("VWEIGHTS_SEED", "1"))
    bench = WeightsBench(dut, seed=seed, preset=preset(), latency=(10, 150), stall=0.3,
                         model=True)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=3)
    rng = bench.env.rng
    slot = rng.randint(0, 255)
    for _ in range(6):
        slots = []
        for _ in range(rng.choice([1, 2])):
            slot = (slot + rng.randint(1, 127) + rng.choice([0, 256])) % 256
            slots.append(slot)
        assert not await run_slots(bench, slots)
        dut._log.info("slots %s written, %d status records", slots, len(bench.status))


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["pause_63", "pause_64", "pause_65", "pause_128", "pause_300", "reopen_forgotten"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_weights_pause(case):
    os.environ["VWEIGHTS_PRESET"] = "layout"
    runner.run("ivm_top_weights", "test_weights_pause", ["ivm_top_weights.f"], preset="layout",
               build_name="vweights_layout", testcase=case, seed=2)


@pytest.mark.long
@pytest.mark.parametrize("seed", [3, 4, 5, 6])
def test_weights_pause_random(seed):
    os.environ["VWEIGHTS_PRESET"] = "layout"
    os.environ["VWEIGHTS_SEED"] = str(seed)
    runner.run("ivm_top_weights", "test_weights_pause", ["ivm_top_weights.f"], preset="layout",
               build_name="vweights_layout", testcase="random_jumps", seed=2)
