# ============================================================================
# test_top_pause.py
# Slot number jumps on ivm_top
# ============================================================================

import pathlib
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402

from model.control import (DL, ERR_DESC_REJECT, ERR_LATE_JOB, ERR_STALE_SLOT,  # noqa: E402
                           SLOT_TIMEOUT_RESET, UL)
from top_bench import TopBench  # noqa: E402

# The first slot sits just below the wrap, so every jump also crosses slot 255
FIRST_SLOT = 250

# Expiry cases, in core cycles. The long idle time expires the records once
# and ends well before a second expiry, and the short one ends well before
# the first, so that the few hundred cycles between a symbol_start beat and
# its decision cannot move an expiry across a descriptor or a symbol.
SLOT_TIMEOUT = 30_000
IDLE_LONG    = 38_000
IDLE_SHORT   = 5_000
SLOT_LEAD    = 8_000


def served_by(decision, slot):
    assert not decision.zero and decision.serving_slot == slot and not decision.late, \
        f"{decision} should carry the weights of slot {slot}"


async def ready_slot(bench, plan):
    await bench.push_slot(plan)
    await bench.send_estimates(plan)
    await bench.wait_complete(plan.slot)


async def pause_run(dut, pause):
    bench = TopBench(dut, seed=60 + pause, group_active=2)
    await bench.start()
    near = FIRST_SLOT
    far = (near + pause) % 256

    # Both streams finish the near slot
    await ready_slot(bench, bench.plan(near, 2, 2))
    for direction in (DL, UL, DL, UL):
        served_by(await bench.symbol(direction, near), near)

    # Descriptors of the far slot, then its symbols
    plan = bench.plan(far, 1, 1, two_layers=True)
    await bench.push_slot(plan)
    accepted = bench.model.slot(far).bank is not None
    if accepted:
        await bench.send_estimates(plan)
        await bench.wait_complete(far)
    decisions = [await bench.symbol(direction, far) for direction in (DL, UL)]

    # The slot after that goes on as usual
    after = (far + 1) % 256
    await ready_slot(bench, bench.plan(after, 1, 1))
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, after), after)
    await bench.check_error_registers()
    return bench, accepted, decisions


@cocotb.test()
async def pause_63(dut):
    _, accepted, decisions = await pause_run(dut, 63)
    assert accepted
    for decision in decisions:
        served_by(decision, (FIRST_SLOT + 63) % 256)


@cocotb.test()
async def pause_64(dut):
    _, accepted, decisions = await pause_run(dut, 64)
    assert accepted
    for decision in decisions:
        served_by(decision, (FIRST_SLOT + 64) % 256)


@cocotb.test()
async def pause_65(dut):
    """A slot 65 ahead of the newest slot begun lies outside the slot record
    window, so its bank is released as soon as it completes. Its first symbol
    then finds no bank, the fallback has left the window, and the slot is late
    with zero output."""
    _, accepted, decisions = await pause_run(dut, 65)
    assert accepted
    assert decisions[0].late and all(decision.zero for decision in decisions), decisions


@cocotb.test()
async def pause_128(dut):
    """A slot 128 ahead reads as older. Its descriptor is rejected, and its first
    symbol, being 64 or more slots behind the stream's slot, begins a new slot
    that is late with zero output. The next slot is served."""
    _, accepted, decisions = await pause_run(dut, 128)
    assert not accepted
    assert decisions[0].late and all(decision.zero for decision in decisions), decisions


@cocotb.test()
async def pause_150(dut):
    """A slot 150 ahead reads as 106 behind, so it is handled as the slot 128 ahead."""
    _, accepted, decisions = await pause_run(dut, 150)
    assert not accepted
    assert decisions[0].late and all(decision.zero for decision in decisions), decisions


@cocotb.test()
async def pause_300(dut):
    _, accepted, decisions = await pause_run(dut, 300)
    assert accepted
    for decision in decisions:
        served_by(decision, (FIRST_SLOT + 300) % 256)


# ----------------------------------------------------------------------------
# Slot record expiry
# ----------------------------------------------------------------------------

async def served_start(dut, pause, timeout, group_active=1):
    """Bench with SLOT_TIMEOUT set (None keeps the reset value) and one symbol
    of each stream served from the bank of the first slot."""
    bench = TopBench(dut, seed=70 + pause % 256, group_active=group_active)
    await bench.start()
    if timeout is not None:
        await bench.set_slot_timeout(timeout)
    await ready_slot(bench, bench.plan(FIRST_SLOT, 1, 1))
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, FIRST_SLOT), FIRST_SLOT)
    return bench


async def posted_slot(bench, slot):
    """The descriptor and, if it is accepted, the estimates of one slot, then
    one symbol of each stream once the slot lead has passed."""
    env = bench.env
    posted = env.cycle
    plan = bench.plan(slot, 1, 1)
    rejected = bench.regs.counters["CNT_DESC_REJECT"]
    await bench.push_slot(plan)
    if bench.regs.counters["CNT_DESC_REJECT"] == rejected:
        await bench.send_estimates(plan)
        await bench.wait_complete(slot)
    await env.core_cycles(max(0, posted + SLOT_LEAD - env.cycle))
    return [await bench.symbol(direction, slot) for direction in (DL, UL)]


async def timeout_run(dut, pause, timeout, idle):
    """Slot s served, no symbol for ``idle`` cycles, then slots s + pause and
    the two after it, each posted in time."""
    bench = await served_start(dut, pause, timeout)
    await bench.env.core_cycles(idle)
    decisions = {}
    for offset in range(3):
        slot = (FIRST_SLOT + pause + offset) % 256
        decisions[slot] = await posted_slot(bench, slot)
    await bench.check_error_registers()
    return bench, decisions


def window_errors(bench):
    return [event for event in bench.regs.log
            if event.code in (ERR_DESC_REJECT, ERR_LATE_JOB, ERR_STALE_SLOT)]


async def expired_pause(dut, pause, timeout=SLOT_TIMEOUT, idle=IDLE_LONG):
    bench, decisions = await timeout_run(dut, pause, timeout, idle)
    for slot, pair in decisions.items():
        for decision in pair:
            served_by(decision, slot)
    assert not window_errors(bench), [str(event) for event in bench.regs.log]


async def window_pause(dut, pause, timeout, idle):
    """The records have not expired, so the window rules decide. The far slot
    is never served from its own bank."""
    bench, decisions = await timeout_run(dut, pause, timeout, idle)
    far = (FIRST_SLOT + pause) % 256
    assert all(decision.serving_slot != far for decision in decisions[far]), decisions[far]
    assert window_errors(bench), "the window rules gave no error"
    return bench, decisions


@cocotb.test()
async def timeout_100(dut):
    await expired_pause(dut, 100)


@cocotb.test()
async def timeout_192(dut):
    await expired_pause(dut, 192)


@cocotb.test()
async def timeout_200(dut):
    await expired_pause(dut, 200)


@cocotb.test()
async def timeout_255(dut):
    await expired_pause(dut, 255)


@cocotb.test()
async def timeout_384(dut):
    await expired_pause(dut, 384)


@cocotb.test()
async def timeout_reset_value(dut):
    """SLOT_TIMEOUT at its reset value of 32 slot periods."""
    await expired_pause(dut, 192, timeout=None, idle=SLOT_TIMEOUT_RESET + IDLE_LONG - SLOT_TIMEOUT)


@cocotb.test()
async def within_100(dut):
    bench, decisions = await window_pause(dut, 100, SLOT_TIMEOUT, IDLE_SHORT)
    far = (FIRST_SLOT + 100) % 256
    assert decisions[far][0].late and all(d.zero for d in decisions[far]), decisions[far]


@cocotb.test()
async def within_192(dut):
    bench, decisions = await window_pause(dut, 192, SLOT_TIMEOUT, IDLE_SHORT)
    for slot, pair in decisions.items():
        assert all(d.serving_slot == FIRST_SLOT for d in pair), (slot, pair)


@cocotb.test()
async def within_200(dut):
    bench, decisions = await window_pause(dut, 200, SLOT_TIMEOUT, IDLE_SHORT)
    assert all(d.stale for pair in decisions.values() for d in pair), decisions


@cocotb.test()
async def within_384(dut):
    bench, decisions = await window_pause(dut, 384, SLOT_TIMEOUT, IDLE_SHORT)
    far = (FIRST_SLOT + 384) % 256
    assert decisions[far][0].late and all(d.zero for d in decisions[far]), decisions[far]


@cocotb.test()
async def disabled_100(dut):
    bench, decisions = await window_pause(dut, 100, 0, IDLE_LONG)
    far = (FIRST_SLOT + 100) % 256
    assert decisions[far][0].late and all(d.zero for d in decisions[far]), decisions[far]


@cocotb.test()
async def disabled_192(dut):
    bench, decisions = await window_pause(dut, 192, 0, IDLE_LONG)
    for slot, pair in decisions.items():
        assert all(d.serving_slot == FIRST_SLOT for d in pair), (slot, pair)


@cocotb.test()
async def disabled_255(dut):
    bench, decisions = await window_pause(dut, 255, 0, IDLE_LONG)
    far = (FIRST_SLOT + 255) % 256
    assert all(d.stale for d in decisions[far]), decisions[far]


@cocotb.test()
async def expiry_open_slot(dut):
    """The first descriptor of a slot 100 ahead is accepted with its estimates
    before the expiry, and the second after it. The expiry starts a pause,
    which abandons the writing bank of the slot and closes it. The second
    descriptor therefore begins a new slot of the same number, and the slot
    is served from its new bank with only group 1 computed."""
    bench = await served_start(dut, 100, SLOT_TIMEOUT, group_active=2)
    env = bench.env
    far = (FIRST_SLOT + 100) % 256
    plan = bench.plan(far, 1, 1)
    await bench.push(bench.descriptor(plan, 0, 0))
    await bench.send_estimates(plan, groups=[0])
    await env.core_cycles(IDLE_LONG)
    bench.advance_model()
    assert bench.model.open_slot is None and bench.model.newest is None
    assert bench.model.slot(far).bank is None
    await bench.check_banks()

    await bench.push(bench.descriptor(plan, 1, 1, eos=True))
    await bench.send_estimates(plan, groups=[1])
    await bench.wait_complete(far)
    assert bench.model.slot(far).accepted_groups == [1]
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, far), far)

    after = (far + 1) % 256
    await ready_slot(bench, bench.plan(after, 1, 1))
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, after), after)
    assert not bench.regs.log, [str(event) for event in bench.regs.log]
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["pause_63", "pause_64", "pause_65", "pause_128", "pause_150", "pause_300",
         "timeout_100", "timeout_192", "timeout_200", "timeout_255", "timeout_384",
         "within_100", "within_192", "within_200", "within_384",
         "disabled_100", "disabled_192", "disabled_255", "expiry_open_slot"]

# One idle period at the reset value of SLOT_TIMEOUT takes about 23 minutes
LONG_CASES = ["timeout_reset_value"]

KNOWN_ISSUES = {}


def cases():
    return [pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
            if case in KNOWN_ISSUES else case for case in CASES]


@pytest.mark.parametrize("case", cases())
def test_top_pause(case):
    from common import runner
    runner.run("ivm_top", "test_top_pause", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)


@pytest.mark.long
@pytest.mark.parametrize("case", LONG_CASES)
def test_top_pause_long(case):
    from common import runner
    runner.run("ivm_top", "test_top_pause", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)


@pytest.mark.long
@pytest.mark.parametrize("case", cases())
def test_top_pause_full(case):
    from common import runner
    runner.run("ivm_top", "test_top_pause", ["ivm_top.f"], preset="full",
               build_name="vtop_full", testcase=case)
