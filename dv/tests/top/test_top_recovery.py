# ============================================================================
# test_top_recovery.py
# Recovery after pauses and late slots on ivm_top
# ============================================================================

import pathlib
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402

from model.control import (COMPLETE, DL, ERR_DESC_REJECT, ERR_GROUP_MALFORMED,  # noqa: E402
                           ERR_GROUP_ORDER, ERR_LATE_JOB, ERR_SYMBOL_COUNT, FREE, UL,
                           WRITING)
from top_bench import TopBench  # noqa: E402

# One expiry in the idle time, and every other gap between symbol decisions
# well below SLOT_TIMEOUT
SLOT_TIMEOUT = 30_000
IDLE         = 38_000

# Slot s sits just below the wrap
FIRST_SLOT = 250

# A slot period of SLOT_TIMEOUT / 32, as at the reset value, so that a pause
# of about 100 slots expires the records three times
SLOT_CYCLES = SLOT_TIMEOUT // 32
LONG_PAUSE  = 100 * SLOT_CYCLES

# A pause counts in slots as its slot numbers show. The new slot cases idle
# for at most this many slot periods, which is already past two expiries
# before the estimates ahead of a descriptor arrive, to keep the run short.
PAUSE_SPAN  = 90


def pause_cycles(slots):
    return min(slots, PAUSE_SPAN) * SLOT_CYCLES

# Estimates sent ahead of their descriptor, and the descriptor ahead of the
# symbols of its slot
ESTIMATES_AHEAD  = 2_000
DESCRIPTOR_AHEAD = 20_000


def served_by(decision, slot):
    assert not decision.zero and not decision.late and decision.serving_slot == slot, \
        f"{decision} should carry the weights of slot {slot}"


def logged(bench):
    return [(event.code, event.slot) for event in bench.regs.log]


async def ready_slot(bench, plan):
    await bench.push_slot(plan)
    await bench.send_estimates(plan)
    await bench.wait_complete(plan.slot)


async def served_slot(dut, seed, slot, timeout=None, group_active=1):
    """Bench with one symbol of each stream served from the bank of ``slot``."""
    bench = TopBench(dut, seed=seed, group_active=group_active)
    await bench.start()
    if timeout is not None:
        await bench.set_slot_timeout(timeout)
    await ready_slot(bench, bench.plan(slot, 1, 1))
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, slot), slot)
    return bench


async def expire(bench):
    await bench.env.core_cycles(IDLE)
    bench.advance_model()
    assert bench.model.newest is None and bench.model.previous_slot is None, \
        "the model kept its records across the idle time"
    await bench.check_banks()


# ----------------------------------------------------------------------------
# Pause after slots that no stream has started
# ----------------------------------------------------------------------------

async def after_pause(bench, first):
    """Slots ``first`` to ``first`` + 2 after the pause, each served from its
    own bank on both streams without a rejected descriptor or a late slot."""
    await expire(bench)
    for slot in (first, first + 1, first + 2):
        await ready_slot(bench, bench.plan(slot, 1, 1))
        for direction in (DL, UL):
            served_by(await bench.symbol(direction, slot), slot % 256)
    wrong = [event for event in logged(bench) if event[0] in (ERR_DESC_REJECT, ERR_LATE_JOB)]
    assert not wrong, wrong
    await bench.check_error_registers()


async def leave_open(bench, slot):
    plan = bench.plan(slot, 1, 1)
    await bench.push(bench.descriptor(plan, 0, 0))
    bench.send_group(plan, 0)
    await bench.env.chan_source.wait_idle()
    await bench.env.core_cycles(3000)
    record = bench.model.slot(slot)
    assert bench.model.open_slot == slot and bench.model.banks[record.bank].state == WRITING


async def open_slot_pause(dut, back):
    """Slot s + 1 is left open with its estimates in, both streams pause for
    longer than SLOT_TIMEOUT, and slots t, t + 1 and t + 2 follow, where t is
    ``back`` slots before s + 1. The start of the pause abandons the writing
    bank of s + 1 and closes the slot."""
    bench = await served_slot(dut, 100 + back, FIRST_SLOT, SLOT_TIMEOUT)
    opened = (FIRST_SLOT + 1) % 256
    await leave_open(bench, opened)
    await after_pause(bench, opened - back)


@cocotb.test()
async def open_slot_pause_193(dut):
    await open_slot_pause(dut, 63)


@cocotb.test()
async def open_slot_pause_253(dut):
    await open_slot_pause(dut, 3)


@cocotb.test()
async def complete_slot_pause_253(dut):
    """Slot s + 1 is complete and no stream has started it when both streams
    pause. The start of the pause releases its bank at once, and t, 3 slots
    before s + 1, follows."""
    bench = await served_slot(dut, 110, FIRST_SLOT, SLOT_TIMEOUT)
    following = (FIRST_SLOT + 1) % 256
    await ready_slot(bench, bench.plan(following, 1, 1))
    await after_pause(bench, following - 3)


@cocotb.test()
async def two_slots_pause_193(dut):
    """No symbol has started since reset. Slot s + 1 is complete and s + 2 is
    left open when the records expire, so both banks are taken. The descriptor
    of t, 63 slots before s + 1, drops both while it waits for a bank and then
    takes one of them."""
    bench = TopBench(dut, seed=111, group_active=1)
    await bench.start()
    await bench.set_slot_timeout(SLOT_TIMEOUT)
    following = (FIRST_SLOT + 1) % 256
    await ready_slot(bench, bench.plan(following, 1, 1))
    await leave_open(bench, following + 1)
    await after_pause(bench, following - 63)


# ----------------------------------------------------------------------------
# Slots posted before the start of a pause
# ----------------------------------------------------------------------------

async def post(bench, plan):
    """Descriptor, then estimates, of one slot. A slot given a bank is waited
    for until it completes, and the estimates of one that waits for a bank
    are held by the ingest until its group is expected."""
    await bench.push_slot(plan)
    if bench.model.slot(plan.slot).bank is None:
        for group in range(bench.group_active):
            assert not bench.send_group(plan, group), f"the group of slot {plan.slot} was not held"
        return
    await bench.send_estimates(plan)
    await bench.wait_complete(plan.slot)


async def served_pair(bench, slot):
    """One symbol of each stream served from the bank of ``slot``. Returns the
    cycle in which the uplink symbol was sent."""
    await bench.settle_banks()
    served_by(await bench.symbol(DL, slot), slot % 256)
    sent = bench.env.cycle
    served_by(await bench.symbol(UL, slot), slot % 256)
    return sent


async def idle_until(bench, cycle):
    await bench.env.core_cycles(max(0, cycle - bench.env.cycle))
    bench.advance_model()


def resumed(bench, paused):
    """The streams resume after a pause of more than twice SLOT_TIMEOUT."""
    assert bench.env.cycle - paused > 2 * SLOT_TIMEOUT, \
        f"the pause lasted only {bench.env.cycle - paused} cycles"


async def posted_ahead_pause(dut, seed, lead, pause):
    """Slot s and the ``lead`` slots after it are posted. Slot s + 1 completes
    in the other bank, and the later ones wait in the queue with their
    estimates held. One symbol of each stream serves s, and both streams then
    pause for ``pause`` slot periods. The start of the pause releases the
    bank of s + 1 and discards the queued descriptors, whose estimates are
    drained silently. Slots t = s + ``pause``, t + 1 and t + 2 are posted with
    the same lead, and each is served from its own bank without an error."""
    slot = FIRST_SLOT
    bench = TopBench(dut, seed=seed, group_active=1)
    env = bench.env
    await bench.start()
    await bench.set_slot_timeout(SLOT_TIMEOUT)
    for ahead in range(lead + 1):
        await post(bench, bench.plan(slot + ahead, 1, 1))
    paused = await served_pair(bench, slot)

    # Start of the pause
    await idle_until(bench, paused + SLOT_TIMEOUT + SLOT_CYCLES)
    queued = {(slot + ahead) % 256 for ahead in range(2, lead + 1)}
    kinds = [outcome.kind for outcome in bench.ingest.outcomes if outcome.slot in queued]
    assert kinds == ["silent"] * len(queued), kinds
    assert [state for state, _ in bench.model.bank_states()] == [FREE, FREE]
    await env.chan_source.wait_idle(timeout=2000)
    await bench.check_banks()

    first = slot + pause
    await idle_until(bench, paused + pause_cycles(pause) - lead * SLOT_CYCLES)
    for offset in range(3):
        await post(bench, fresh_plan(bench, first + offset))
    await idle_until(bench, paused + pause_cycles(pause))
    resumed(bench, paused)
    for offset in range(3):
        await served_pair(bench, first + offset)
    await check_errors(bench)


@cocotb.test()
async def posted_ahead_pause_68(dut):
    await posted_ahead_pause(dut, 151, 3, 68)


@cocotb.test()
async def posted_ahead_pause_250(dut):
    await posted_ahead_pause(dut, 152, 3, 250)


@cocotb.test()
async def posted_ahead_pause_260(dut):
    """A pause of 256 + 4 slots, so t is 4 slots after s."""
    await posted_ahead_pause(dut, 153, 2, 260)


async def open_without_estimates(dut, seed):
    """Slot s served, then one descriptor of slot n = s + 1 without end_of_slot,
    whose group is dispatched but whose estimates are never sent. The start
    of the pause abandons the writing bank of n and closes the slot, and the
    ingest remembers n. Returns the bench and the cycle in which the uplink
    symbol of s was sent."""
    bench = TopBench(dut, seed=seed, group_active=1)
    await bench.start()
    await bench.set_slot_timeout(SLOT_TIMEOUT)
    await post(bench, bench.plan(FIRST_SLOT, 1, 1))
    paused = await served_pair(bench, FIRST_SLOT)
    opened = bench.plan(FIRST_SLOT + 1, 1, 1)
    await bench.push(bench.descriptor(opened, 0, 0))
    assert bench.model.open_slot == opened.slot and bench.model.slot(opened.slot).bank is not None

    await idle_until(bench, paused + SLOT_TIMEOUT + SLOT_CYCLES)
    assert bench.model.open_slot is None and opened.slot in bench.ingest.remembered
    assert [state for state, _ in bench.model.bank_states()] == [FREE, FREE]
    await bench.check_banks()
    return bench, paused


async def estimates_first_pause(dut, seed, pause):
    """Slot n is left open without estimates, and the streams resume at
    t = n + ``pause``, 3 to 63 slots before n. For t, t + 1 and t + 2 in
    turn, the estimates come ahead of the descriptor, which comes ahead of
    one symbol of each stream. Each slot is served from its own bank without
    an error."""
    bench, paused = await open_without_estimates(dut, seed)
    env = bench.env
    first = FIRST_SLOT + 1 + pause
    await idle_until(bench, paused + pause_cycles(pause + 1) - ESTIMATES_AHEAD - DESCRIPTOR_AHEAD)
    for offset in range(3):
        plan = fresh_plan(bench, first + offset)
        assert not bench.send_group(plan, 0), f"the group of slot {plan.slot} was not held"
        await env.core_cycles(ESTIMATES_AHEAD)
        await bench.push_slot(plan)
        await env.core_cycles(DESCRIPTOR_AHEAD)
        if offset == 0:
            resumed(bench, paused)
        await served_pair(bench, plan.slot)
    await check_errors(bench)


@cocotb.test()
async def estimates_first_pause_253(dut):
    await estimates_first_pause(dut, 154, 253)


async def open_slot_caught_up(dut, seed, pause):
    """Slot n is left open without estimates, and the streams resume at
    t = n + ``pause``, a few slots before n. Slots t and t + 1 are posted, and
    then each slot from t to n + 1 is served in turn with the slot two ahead
    of it posted first, so every descriptor waits for a bank behind the two
    slots before it. Every slot, n included, is served from its own bank
    without an error."""
    bench, paused = await open_without_estimates(dut, seed)
    opened = FIRST_SLOT + 1
    slots = [opened + pause + offset for offset in range(256 - pause + 2)]
    await idle_until(bench, paused + pause_cycles(pause + 1) - 2 * SLOT_CYCLES)
    for slot in slots[:2]:
        await post(bench, fresh_plan(bench, slot))
    await idle_until(bench, paused + pause_cycles(pause + 1))
    resumed(bench, paused)
    for index, slot in enumerate(slots):
        if index + 2 < len(slots):
            await post(bench, fresh_plan(bench, slots[index + 2]))
        await served_pair(bench, slot)
    await check_errors(bench)


@cocotb.test()
async def open_slot_caught_up_252(dut):
    await open_slot_caught_up(dut, 155, 252)


@cocotb.test()
async def remembered_slot_posted_behind(dut):
    """Slot n is left open without estimates when both streams pause, so the
    start of the pause abandons it and the ingest remembers n until the next
    expiry. Before that, with CTRL.ENABLE clear, slot n - 1 is posted and n
    behind it, each descriptor followed by its estimates. The push of n,
    which no stream has reached, makes the ingest forget n, so the group of
    n waits behind that of n - 1 instead of being drained. Once CTRL.ENABLE
    is set, both slots are computed and served from their own banks."""
    bench, paused = await open_without_estimates(dut, 156)
    env = bench.env
    opened = (FIRST_SLOT + 1) % 256
    await bench.set_enable(False)
    seen = len(bench.ingest.outcomes)
    plans = [fresh_plan(bench, opened - 1), fresh_plan(bench, opened)]
    for plan in plans:
        await bench.push_slot(plan)
        assert not bench.send_group(plan, 0), f"the group of slot {plan.slot} was not held"
    assert opened not in bench.ingest.remembered
    await env.core_cycles(ESTIMATES_AHEAD)

    # The next expiry would forget n all the same
    assert env.cycle < paused + 2 * SLOT_TIMEOUT - SLOT_CYCLES, "the records expired again"
    await bench.set_enable(True)
    kinds = [(outcome.kind, outcome.slot) for outcome in bench.ingest.outcomes[seen:]]
    assert kinds == [("accept", plan.slot) for plan in plans], kinds
    for plan in plans:
        await served_pair(bench, plan.slot)
    await check_errors(bench)


# ----------------------------------------------------------------------------
# Estimates ahead of the task of a renewed slot
# ----------------------------------------------------------------------------

@cocotb.test()
async def renewed_slot_estimates_first(dut):
    """Slot x + 1 is declared late without a descriptor, so the ingest
    remembers it until an expiry forgets it. Its descriptor is then pushed
    with CTRL.ENABLE clear and its estimates arrive while no group is
    expected. The group waits for the task of the slot, which comes with the
    renew once the sequencer gives the slot a bank, so the group is computed,
    the bank completes and both streams are served from it."""
    slot = 60
    bench = await served_slot(dut, 41, slot, SLOT_TIMEOUT)
    env = bench.env
    renewed = slot + 1
    for direction in (DL, UL):
        decision = await bench.symbol(direction, renewed)
        assert decision.serving_slot == slot, decision
    assert renewed in bench.ingest.remembered
    await expire(bench)

    await bench.set_enable(False)
    plan = bench.plan(renewed, 1, 1)
    await bench.push_slot(plan)
    assert not bench.send_group(plan, 0), "the group of the renewed slot was not held"
    await env.core_cycles(2000)

    await bench.set_enable(True)
    kinds = [outcome.kind for outcome in bench.ingest.outcomes if outcome.slot == renewed]
    assert kinds == ["accept"], kinds
    await bench.wait_complete(renewed)
    for direction in (DL, UL):
        decision = await bench.symbol(direction, renewed)
        assert decision.swap, decision
        served_by(decision, renewed)
    assert logged(bench) == [(ERR_LATE_JOB, renewed)], logged(bench)
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# Late slot joined after a zero count
# ----------------------------------------------------------------------------

async def zero_count_join(dut, first):
    """Slots s + 1 and s + 2 declare no symbols and are released as they
    complete, so each stream remembers s + 2. A symbol of s + 1 on ``first``
    declares it late, and the other stream, which remembered s + 2 at that
    declaration, joins with two symbols. All three leave as zeros with
    SYMBOL_COUNT."""
    slot = 30
    bench = await served_slot(dut, 50 + first, slot)
    for zero in (slot + 1, slot + 2):
        await ready_slot(bench, bench.plan(zero, 0, 0))
        assert bench.model.slot(zero).bank is None, f"the model holds the bank of slot {zero}"

    second = UL if first == DL else DL
    late = slot + 1
    decisions = [await bench.symbol(first, late)]
    decisions += [await bench.symbol(second, late) for _ in range(2)]
    assert decisions[0].late, decisions
    assert all(decision.zero and decision.excess for decision in decisions), decisions
    assert logged(bench) == [(ERR_LATE_JOB, late)] + [(ERR_SYMBOL_COUNT, late)] * 3, \
        logged(bench)
    await bench.check_error_registers()


@cocotb.test()
async def zero_count_join_downlink_first(dut):
    await zero_count_join(dut, DL)


@cocotb.test()
async def zero_count_join_uplink_first(dut):
    await zero_count_join(dut, UL)


@cocotb.test()
async def zero_count_after_declaration(dut):
    """The downlink declares s + 1 late before any slot was finished on a zero
    count. Slot s + 2 then declares no symbols and is released, so the uplink
    remembers s + 2 only after the declaration. The uplink joins s + 1 through
    its fallback bank, the bank of s, and the next slot runs as usual."""
    slot = 70
    bench = await served_slot(dut, 55, slot)
    late = slot + 1
    decision = await bench.symbol(DL, late)
    assert decision.late and decision.serving_slot == slot, decision

    await ready_slot(bench, bench.plan(slot + 2, 0, 0))
    assert bench.model.streams[UL].zero_slot == slot + 2
    for _ in range(2):
        decision = await bench.symbol(UL, late)
        assert not decision.excess and decision.serving_slot == slot, decision

    after = slot + 3
    await ready_slot(bench, bench.plan(after, 1, 1))
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, after), after)
    assert logged(bench) == [(ERR_LATE_JOB, late)], logged(bench)
    await bench.check_error_registers()


@cocotb.test()
async def expired_bank_leaves_no_zero_count(dut):
    """Slot s declares one downlink and no uplink symbol. The downlink is
    served from its bank, which is then held only as the fallback and is
    released by the expiry. That release leaves the uplink no memory of s, so
    an uplink symbol of s afterwards is late with zero output and no
    SYMBOL_COUNT."""
    slot = 90
    bench = TopBench(dut, seed=57, group_active=1)
    await bench.start()
    await bench.set_slot_timeout(SLOT_TIMEOUT)
    await ready_slot(bench, bench.plan(slot, 1, 0))
    served_by(await bench.symbol(DL, slot), slot)
    await expire(bench)
    assert bench.model.slot(slot).bank is None and bench.model.streams[UL].zero_slot is None

    decision = await bench.symbol(UL, slot)
    assert decision.late and decision.zero and not decision.excess, decision
    after = slot + 1
    await ready_slot(bench, bench.plan(after, 1, 1))
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, after), after)
    assert logged(bench) == [(ERR_LATE_JOB, slot)], logged(bench)
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# Stale banks and estimates across a pause
# ----------------------------------------------------------------------------

def fresh_plan(bench, slot):
    """Plan whose antenna and lane differ from the default plan of the same
    number, so that weights left from before a pause cannot pass for it."""
    slot %= 256
    num_ant = bench.env.num_ant
    return bench.plan(slot, 1, 1, antenna=(3 * slot + 1 + num_ant // 2) % num_ant,
                      lane=(5 * slot + 10) % 16)


async def served_in_turn(bench, slots):
    """Each slot posted with its estimates, then served from its own bank."""
    for slot in slots:
        await ready_slot(bench, fresh_plan(bench, slot))
        for direction in (DL, UL):
            served_by(await bench.symbol(direction, slot), slot % 256)


async def check_errors(bench, codes=None):
    """No error of ``codes``, or none at all when ``codes`` is None, in the
    model's log, and the error registers equal to the model."""
    wrong = [str(event) for event in bench.regs.log if codes is None or event.code in codes]
    assert not wrong, wrong
    await bench.check_error_registers()


async def late_estimates_across_pause(dut, pause):
    """Slot s + 1 is declared late with its descriptor taken and its estimates
    not yet sent. They arrive afterwards and are drained silently at once,
    because the ingest remembers the slot. The records then expire, and the
    slots s + 1 + ``pause`` and the two after it, posted with their own
    estimates, are each served from their own bank."""
    slot = 10
    bench = await served_slot(dut, 60 + pause % 256, slot, SLOT_TIMEOUT)
    env = bench.env
    late = bench.plan(slot + 1, 1, 1)
    await bench.push_slot(late)
    for direction in (DL, UL):
        decision = await bench.symbol(direction, late.slot)
        assert decision.serving_slot == slot, decision
    assert late.slot in bench.ingest.remembered

    kinds = [outcome.kind for outcome in bench.send_group(late, 0)]
    assert kinds == ["silent"], kinds
    await env.chan_source.wait_idle(timeout=2000)
    await expire(bench)

    first = late.slot + pause
    await served_in_turn(bench, (first, first + 1, first + 2))
    assert logged(bench) == [(ERR_LATE_JOB, late.slot)], logged(bench)
    await check_errors(bench, (ERR_GROUP_ORDER, ERR_GROUP_MALFORMED, ERR_DESC_REJECT))


@cocotb.test()
async def late_estimates_across_pause_200(dut):
    await late_estimates_across_pause(dut, 200)


@cocotb.test()
async def late_estimates_across_pause_256(dut):
    await late_estimates_across_pause(dut, 256)


async def late_slots_across_pause(dut, seed, lates, groups, pause):
    """Slots ``lates`` are posted in turn with ``groups`` groups each and their
    estimates held back, and one symbol of each stream declares each of them
    late. Their groups then arrive with no group expected and are drained
    silently at once. After a pause of ``pause`` slots past the last late
    slot, which lets the records expire, that slot and the two after it are
    each served from their own bank."""
    slot = 10
    bench = await served_slot(dut, seed, slot, SLOT_TIMEOUT, group_active=groups)
    env = bench.env
    plans = [bench.plan(late, 1, 1) for late in lates]
    for plan in plans:
        await bench.push_slot(plan)
        decisions = [await bench.symbol(direction, plan.slot) for direction in (DL, UL)]
        assert decisions[0].late, decisions
        assert all(decision.serving_slot == slot for decision in decisions), decisions
        assert plan.slot in bench.ingest.remembered

    for plan in plans:
        for group in range(groups):
            kinds = [outcome.kind for outcome in bench.send_group(plan, group)]
            assert kinds == ["silent"], (plan.slot, group, kinds)
    await env.chan_source.wait_idle(timeout=2000)
    await expire(bench)

    first = lates[-1] + pause
    await served_in_turn(bench, (first, first + 1, first + 2))
    assert logged(bench) == [(ERR_LATE_JOB, late) for late in lates], logged(bench)
    await check_errors(bench, (ERR_GROUP_ORDER, ERR_GROUP_MALFORMED, ERR_DESC_REJECT))


@cocotb.test()
async def late_estimates_two_groups_pause_200(dut):
    await late_slots_across_pause(dut, 150, (11,), 2, 200)


@cocotb.test()
async def late_estimates_two_slots_pause_200(dut):
    await late_slots_across_pause(dut, 151, (11, 12), 1, 200)


@cocotb.test()
async def two_ahead_banks_pause(dut):
    """Slot s + 1 is complete and s + 2 is posted two slots ahead when both
    streams stop. Slot s + 2 waits behind the fallback bank of s with its
    estimates held. The start of the pause releases the bank of s + 1 and
    discards the descriptor of s + 2, whose estimates are then drained
    silently, so both banks are free. Slots s + 101 to s + 103 are each
    served from their own bank."""
    slot = 10
    bench = await served_slot(dut, 121, slot, SLOT_TIMEOUT)
    env = bench.env
    paused = env.cycle
    await ready_slot(bench, bench.plan(slot + 1, 1, 1))
    ahead = bench.plan(slot + 2, 1, 1)
    await bench.push_slot(ahead)
    assert bench.model.slot(ahead.slot).bank is None, "slot s + 2 did not wait for a bank"
    assert not bench.send_group(ahead, 0)

    await expire(bench)
    assert [state for state, _ in bench.model.bank_states()] == [FREE, FREE]
    kinds = [outcome.kind for outcome in bench.ingest.outcomes if outcome.slot == ahead.slot]
    assert kinds == ["silent"], kinds
    await env.chan_source.wait_idle(timeout=2000)
    await env.core_cycles(max(0, paused + LONG_PAUSE - env.cycle))
    bench.advance_model()

    await served_in_turn(bench, (slot + 101, slot + 102, slot + 103))
    await check_errors(bench)


@cocotb.test()
async def two_ahead_banks_one_expiry(dut):
    """Slot s is served and both streams stop. After the start of the pause,
    slots s + 1 and s + 2 are posted and complete, and no stream starts them.
    The descriptor of s + 101 arrives before a second expiry, so s + 2 is
    still the last accepted slot. The new slot lies 99 slots after it, which
    only a pause gives, so it drops both banks and is served from its own."""
    slot = 10
    bench = await served_slot(dut, 122, slot, SLOT_TIMEOUT)
    env = bench.env
    await expire(bench)
    for ahead in (slot + 1, slot + 2):
        await ready_slot(bench, bench.plan(ahead, 1, 1))
    assert [state for state, _ in bench.model.bank_states()] == [COMPLETE, COMPLETE]
    await bench.check_banks()

    # The model expires no later than the design, so s + 2 is still remembered there too
    first = fresh_plan(bench, slot + 101)
    bench.advance_model()
    assert bench.model.previous_slot == slot + 2, "the records expired again"
    await bench.push_slot(first)
    states = bench.model.bank_states()
    assert (WRITING, first.slot) in states and (FREE, first.slot) not in states, states
    assert [state for state, _ in states].count(FREE) == 1, states
    await bench.check_banks()
    await bench.send_estimates(first)
    await bench.wait_complete(first.slot)
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, first.slot), first.slot)
    await served_in_turn(bench, (slot + 102, slot + 103))
    await check_errors(bench)


async def same_number_256(dut, left_open):
    """Slot s + 1 is left open with its estimates in, or complete, and no
    stream has started it when both streams pause for 256 slots. The start of
    the pause drops its bank, the new descriptor of s + 1 begins a new slot
    of that number, and the slot is served with its new weights."""
    slot = 10
    bench = await served_slot(dut, 130 + left_open, slot, SLOT_TIMEOUT)
    old = slot + 1
    if left_open:
        await leave_open(bench, old)
    else:
        await ready_slot(bench, bench.plan(old, 1, 1))
    await expire(bench)

    await served_in_turn(bench, (old, old + 1))
    await check_errors(bench)


@cocotb.test()
async def same_number_open_256(dut):
    await same_number_256(dut, True)


@cocotb.test()
async def same_number_complete_256(dut):
    await same_number_256(dut, False)


@cocotb.test()
async def ahead_posting_kept(dut):
    """Slots 0 and 1 are posted and complete before the streams start, and the
    records expire. The descriptor of slot 2, compared with no earlier slot,
    keeps both banks, which lie within the 63 slots before it, and waits for
    a bank. The streams then start at slot 0, and each slot is served from
    its own bank."""
    bench = TopBench(dut, seed=141, group_active=1)
    await bench.start()
    await bench.set_slot_timeout(SLOT_TIMEOUT)
    for slot in (0, 1):
        await ready_slot(bench, bench.plan(slot, 1, 1))
    await expire(bench)

    last = bench.plan(2, 1, 1)
    await bench.push_slot(last)
    assert bench.model.bank_states() == [(COMPLETE, 0), (COMPLETE, 1)], \
        bench.model.bank_states()
    assert not bench.send_group(last, 0)
    for slot in (0, 1):
        for direction in (DL, UL):
            served_by(await bench.symbol(direction, slot), slot)
    await bench.wait_complete(last.slot)
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, last.slot), last.slot)
    await check_errors(bench)


@cocotb.test()
async def open_slot_continued_across_expiry(dut):
    """Slot 5 is left open after its group 0, and the records expire before
    any symbol. Its descriptor of group 1 follows on, so it continues the
    open slot and closes it, and both groups are served."""
    bench = TopBench(dut, seed=142, group_active=2)
    await bench.start()
    await bench.set_slot_timeout(SLOT_TIMEOUT)
    plan = bench.plan(5, 1, 1)
    await bench.push(bench.descriptor(plan, 0, 0))
    await bench.send_estimates(plan, groups=[0])
    await expire(bench)
    assert bench.model.open_slot == plan.slot

    await bench.push(bench.descriptor(plan, 1, 1, eos=True))
    await bench.send_estimates(plan, groups=[1])
    await bench.wait_complete(plan.slot)
    assert bench.model.slot(plan.slot).accepted_groups == [0, 1]
    for direction in (DL, UL):
        served_by(await bench.symbol(direction, plan.slot), plan.slot)
    await check_errors(bench)


@cocotb.test()
async def dropped_bank_leaves_no_zero_count(dut):
    """Slot s + 1 declares no downlink and one uplink symbol, so its complete
    bank is held for the uplink when both streams pause. The start of the
    pause drops that bank. The drop leaves the downlink no memory of s + 1, so
    after slot s + 201 a downlink symbol of s - 5, which no bank holds, is
    late with zero output and no SYMBOL_COUNT."""
    slot = 10
    bench = await served_slot(dut, 143, slot, SLOT_TIMEOUT)
    zero = bench.plan(slot + 1, 0, 1)
    await ready_slot(bench, zero)
    assert bench.model.slot(zero.slot).bank is not None, "the bank of s + 1 was released"
    await expire(bench)
    assert bench.model.slot(zero.slot).bank is None, "the bank of s + 1 was kept"

    far = fresh_plan(bench, slot + 201)
    await bench.push_slot(far)
    assert bench.model.slot(zero.slot).bank is None, "the bank of s + 1 was kept"
    assert bench.model.streams[DL].zero_slot is None
    await bench.send_estimates(far)
    await bench.wait_complete(far.slot)

    older = slot - 5
    decision = await bench.symbol(DL, older)
    assert decision.late and decision.zero and not decision.excess, decision
    assert logged(bench) == [(ERR_LATE_JOB, older)], logged(bench)
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["open_slot_pause_193", "open_slot_pause_253", "complete_slot_pause_253",
         "two_slots_pause_193", "renewed_slot_estimates_first",
         "zero_count_join_downlink_first", "zero_count_join_uplink_first",
         "zero_count_after_declaration", "expired_bank_leaves_no_zero_count",
         "late_estimates_across_pause_200", "late_estimates_across_pause_256",
         "late_estimates_two_groups_pause_200", "late_estimates_two_slots_pause_200",
         "two_ahead_banks_pause", "two_ahead_banks_one_expiry", "same_number_open_256",
         "same_number_complete_256",
         "ahead_posting_kept", "open_slot_continued_across_expiry",
         "dropped_bank_leaves_no_zero_count",
         "posted_ahead_pause_68", "posted_ahead_pause_250", "posted_ahead_pause_260",
         "estimates_first_pause_253", "open_slot_caught_up_252",
         "remembered_slot_posted_behind"]

KNOWN_ISSUES = {}

# The full preset runs the inputs of the three repaired defects in make test.
# The other cases run at the full preset in make test-long, because each
# takes several minutes there and the control logic is the same at both
# presets.
FULL_IN_CI = {"open_slot_pause_193", "renewed_slot_estimates_first",
              "zero_count_join_downlink_first", "zero_count_join_uplink_first"}


def cases():
    params = []
    for preset in ("layout", "full"):
        for case in CASES:
            marks = []
            if case in KNOWN_ISSUES:
                marks.append(pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
            if preset == "full" and case not in FULL_IN_CI:
                marks.append(pytest.mark.long)
            params.append(pytest.param(case, preset, marks=marks, id=f"{case}-{preset}"))
    return params


@pytest.mark.parametrize(("case", "preset"), cases())
def test_top_recovery(case, preset):
    from common import runner
    runner.run("ivm_top", "test_top_recovery", ["ivm_top.f"], preset=preset,
               build_name=f"vtop_{preset}", testcase=case)
