# ============================================================================
# test_seq_model.py
# Slot record expiry and late-slot rules of the control model
# ============================================================================

import pathlib
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from common.descriptor import Descriptor  # noqa: E402
from model.control import (COMPLETE, DL, ERR_DESC_REJECT, ERR_LATE_JOB,  # noqa: E402
                           ERR_STALE_SLOT, ERR_SYMBOL_COUNT, FREE, SLOT_TIMEOUT_RESET,
                           TAKE_ACCEPTED, TAKE_DISCARDED, UL, WRITING, ControlModel)

TIMEOUT = 40_000
NEAR    = 250


def make(weights_only=False):
    model = ControlModel(num_group=68, num_layer=4, weights_only=weights_only)
    model.set_enable(True)
    return model


def descriptor(slot, first=0, last=0, eos=True, dl=1, ul=1):
    return Descriptor(slot=slot % 256, first_group=first, last_group=last, own_mask=1,
                      end_of_slot=eos, num_dl_symbols=dl if eos else 0,
                      num_ul_symbols=ul if eos else 0)


def written(model, slot):
    while model.task_dispatched() is not None:
        pass
    record = model.slot(slot)
    for group in record.accepted_groups:
        model.group_done(record.bank, slot % 256, group)


def ready(model, slot, dl=1, ul=1):
    model.push(descriptor(slot, dl=dl, ul=ul))
    written(model, slot)


def symbol(model, direction, slot):
    decision = model.sym_start(direction, slot % 256)
    model.sym_end(direction)
    return decision


def errors(model):
    return [(event.code, event.slot) for event in model.regs.log]


def served_near_slot(timeout=TIMEOUT):
    model = make()
    model.write_slot_timeout(timeout)
    ready(model, NEAR)
    for direction in (DL, UL):
        assert symbol(model, direction, NEAR).serving_slot == NEAR
    return model


# ----------------------------------------------------------------------------
# SLOT_TIMEOUT
# ----------------------------------------------------------------------------

def test_register():
    model = make()
    assert model.slot_timeout == SLOT_TIMEOUT_RESET == 5_898_240
    model.write_slot_timeout(0xFFFF_FFFF)
    assert model.slot_timeout == 0x0FFF_FFFF
    model.write_slot_timeout(0x0012_3456, strobes=0b0010)
    assert model.slot_timeout == 0x0FFF_34FF
    model.reset()
    assert model.slot_timeout == SLOT_TIMEOUT_RESET


@pytest.mark.parametrize("pause", [100, 192, 200, 255, 460])
def test_expired_pause(pause):
    model = served_near_slot()
    model.elapse(TIMEOUT)
    assert model.streams[DL].slot == NEAR
    model.elapse(1)
    assert model.newest is None and model.previous_slot is None
    assert all(model.streams[d].slot is None for d in (DL, UL))

    for offset in range(3):
        slot = (NEAR + pause + offset) % 256
        ready(model, slot)
        model.elapse(TIMEOUT // 2)
        for direction in (DL, UL):
            decision = symbol(model, direction, slot)
            assert decision.serving_slot == slot and not decision.late, decision
    assert errors(model) == []


def test_pause_shorter_than_timeout():
    model = served_near_slot()
    model.elapse(TIMEOUT - 1)
    far = (NEAR + 192) % 256
    model.push(descriptor(far))
    assert [event[2] for event in model.events if event[0] == "reject"] == \
        ["slot older than the previous descriptor"]
    decision = symbol(model, DL, far)
    assert decision.late and decision.serving_slot == NEAR
    assert errors(model) == [(ERR_DESC_REJECT, far), (ERR_LATE_JOB, far)]


def test_timeout_zero():
    model = served_near_slot(timeout=0)
    model.elapse(1 << 30)
    assert model.streams[DL].slot == NEAR and model.previous_slot == NEAR
    far = (NEAR + 200) % 256
    decision = symbol(model, DL, far)
    assert decision.stale and decision.zero
    assert errors(model) == [(ERR_STALE_SLOT, far)]


def test_count_restarts_at_decision():
    model = served_near_slot()
    model.elapse(TIMEOUT - 10)
    symbol(model, DL, NEAR)
    model.elapse(TIMEOUT - 10)
    assert model.streams[UL].slot == NEAR
    model.elapse(11)
    assert model.streams[UL].slot is None


def test_open_slot_kept():
    """An open slot posted after the start of a pause stays open across a
    further expiry, and its bank takes the rest of it, but it is no longer the
    last accepted slot."""
    model = served_near_slot()
    model.elapse(TIMEOUT + 1)
    slot = (NEAR + 100) % 256
    model.push(descriptor(slot, 0, 0, eos=False))
    model.elapse(2 * TIMEOUT)
    assert model.open_slot == slot and model.previous_slot is None
    model.push(descriptor(slot, 1, 1))
    assert [task.order_start for task in model.pending_tasks] == [True, True]
    written(model, slot)
    assert model.slot(slot).accepted_groups == [0, 1]
    for direction in (DL, UL):
        assert symbol(model, direction, slot).serving_slot == slot
    assert errors(model) == []


def test_open_slot_closed_at_pause_start():
    """The start of a pause closes the open slot and abandons its bank, which
    no stream has started, without an error."""
    model = served_near_slot()
    slot = (NEAR + 1) % 256
    model.push(descriptor(slot, 0, 0, eos=False))
    model.take_events()
    model.elapse(TIMEOUT + 1)
    events = model.take_events()
    assert ("abandon", slot, 1) in events, events
    assert model.open_slot is None and slot not in model.slots
    assert [state for state, _ in model.bank_states()] == [FREE, FREE]
    assert errors(model) == []


def test_open_slot_dropped():
    """An open slot posted after the start of a pause is kept by a further
    expiry. An older slot accepted after it closes the open slot and drops its
    bank, which no stream has started, without an error."""
    model = served_near_slot()
    model.elapse(TIMEOUT + 1)
    slot = (NEAR + 1) % 256
    model.push(descriptor(slot, 0, 0, eos=False))
    model.elapse(TIMEOUT)
    assert model.open_slot == slot
    model.take_events()
    older = (NEAR - 20) % 256
    model.push(descriptor(older))
    events = model.take_events()
    assert [event[:2] for event in events if event[0] == "abandon"] == [("abandon", slot)], events
    assert model.open_slot is None and slot not in model.slots
    assert model.bank_states()[model.slot(older).bank] == (WRITING, older)
    assert errors(model) == []


def test_queue_discarded_at_pause_start():
    """Descriptors queued at the start of a pause are discarded with CTRL.ENABLE
    clear, the invalid one unchecked, and name their slots without an error.
    One pushed after the expiry waits for the enable and is accepted."""
    model = served_near_slot()
    model.set_enable(False)
    later = (NEAR + 1) % 256
    bad = Descriptor(slot=later, first_group=1, last_group=0, own_mask=0)
    for desc in (descriptor(later, 0, 0, eos=False), bad):
        model.push(desc)
    model.take_events()
    model.elapse(TIMEOUT + 1)
    events = model.take_events()
    assert [event[2] for event in events if event[0] == "take"] == [TAKE_DISCARDED] * 2
    assert [event for event in events if event[0] == "abandon"] == [("abandon", later, None)] * 2
    assert model.queue_level == 0 and errors(model) == []
    assert model.regs.counters["CNT_DESC_REJECT"] == 0
    model.push(descriptor(later))
    assert model.queue_level == 1
    model.set_enable(True)
    assert [event[2] for event in model.take_events() if event[0] == "take"] == [TAKE_ACCEPTED]


def test_expiry_without_decision_ends_nothing():
    """Slots posted after the core reset wait for the streams across an expiry
    with no decision since the reset, and so does a queued descriptor."""
    model = make()
    model.write_slot_timeout(TIMEOUT)
    ready(model, NEAR)
    ready(model, NEAR + 1)
    model.push(descriptor(NEAR + 2))
    model.elapse(TIMEOUT + 1)
    assert model.bank_states() == [(COMPLETE, NEAR), (COMPLETE, (NEAR + 1) % 256)]
    assert model.queue_level == 1
    assert symbol(model, DL, NEAR).swap
    assert errors(model) == []


def test_started_bank_not_dropped():
    """A complete bank that a stream started is kept by the drop while a
    symbol still reads it."""
    model = make()
    model.write_slot_timeout(TIMEOUT)
    ready(model, NEAR, dl=2)
    for direction in (DL, UL):
        symbol(model, direction, NEAR)
    model.sym_start(DL, NEAR)
    model.elapse(TIMEOUT + 1)
    model.push(descriptor(NEAR - 10))
    bank = model.streams[DL].open_symbols[0][1]
    assert model.bank_states()[bank] == (COMPLETE, NEAR)
    model.sym_end(DL)
    assert model.bank_states()[bank][0] == FREE


def test_banks_after_expiry():
    """The bank of the near slot was held only as the fallback and is released.
    A complete bank of a slot that no stream has started is released at the
    start of a pause with no abandon, and a symbol of that slot is late."""
    model = served_near_slot()
    next_slot = (NEAR + 1) % 256
    ready(model, next_slot)
    assert [state for state, _ in model.bank_states()] == [COMPLETE, COMPLETE]
    model.take_events()
    model.elapse(TIMEOUT + 1)
    assert [state for state, _ in model.bank_states()] == [FREE, FREE]
    assert not [event for event in model.take_events() if event[0] == "abandon"]
    decision = symbol(model, DL, next_slot)
    assert decision.late and decision.zero and not decision.swap, decision
    assert NEAR not in model.slots


def test_bank_kept_by_later_expiry():
    """A complete bank posted after the start of a pause keeps its slot across
    a further expiry, with no decision between, and swaps in."""
    model = served_near_slot()
    model.elapse(TIMEOUT + 1)
    next_slot = (NEAR + 1) % 256
    ready(model, next_slot)
    model.elapse(TIMEOUT)
    assert model.bank_states()[model.slot(next_slot).bank] == (COMPLETE, next_slot)
    assert symbol(model, DL, next_slot).swap
    assert errors(model) == []


def test_bank_in_flight_at_expiry():
    """A symbol still reading the near bank holds it across the expiry, but the
    uplink that begins the near slot again declares it late."""
    model = make()
    model.write_slot_timeout(TIMEOUT)
    ready(model, NEAR, dl=2)
    for direction in (DL, UL):
        symbol(model, direction, NEAR)
    model.sym_start(DL, NEAR)
    model.elapse(TIMEOUT + 1)
    bank = model.streams[DL].open_symbols[0][1]
    assert model.bank_states()[bank] == (COMPLETE, NEAR)
    decision = model.sym_start(UL, NEAR)
    assert decision.late and decision.zero and not decision.swap, decision
    model.sym_end(DL)
    assert model.bank_states()[bank][0] == FREE


def test_slot_begun_again_after_expiry():
    """The record of the near slot is dropped with its counts, so the slot
    begun again is late with unknown counts and serves both symbols from the
    bank of the slot before it."""
    model = served_near_slot()
    ready(model, NEAR + 1)
    for direction in (DL, UL):
        symbol(model, direction, NEAR + 1)
    model.elapse(TIMEOUT + 1)
    assert model.fallback_bank() is None
    decisions = [symbol(model, DL, NEAR) for _ in range(2)]
    assert decisions[0].late and all(d.zero and not d.excess for d in decisions), decisions
    assert errors(model) == [(ERR_LATE_JOB, NEAR)]


def test_weights_only_keeps_records():
    model = make(weights_only=True)
    model.write_slot_timeout(1)
    model.push(descriptor(NEAR))
    model.elapse(10 * TIMEOUT)
    assert model.previous_slot == NEAR
    model.push(descriptor(NEAR - 5))
    assert errors(model) == [(ERR_DESC_REJECT, NEAR - 5)]
    assert model.bank_states()[0][0] == WRITING


# ----------------------------------------------------------------------------
# Late slot joined on a declared count of zero
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("first", [DL, UL])
@pytest.mark.parametrize("with_earlier", [True, False])
def test_zero_count_late_slot(first, with_earlier):
    model = make()
    slot = 20
    if with_earlier:
        ready(model, slot - 1)
        for direction in (DL, UL):
            symbol(model, direction, slot - 1)
    ready(model, slot, dl=0, ul=0)
    assert model.slot(slot).bank is None
    second = UL if first == DL else DL
    decisions = [symbol(model, first, slot), symbol(model, second, slot),
                 symbol(model, second, slot)]
    assert decisions[0].late and all(d.zero and d.excess for d in decisions), decisions
    assert errors(model) == [(ERR_LATE_JOB, slot)] + [(ERR_SYMBOL_COUNT, slot)] * 3
    assert model.regs.err_count == 4


@pytest.mark.parametrize("first", [DL, UL])
def test_passed_taken_at_declaration(first):
    """The joining stream counts as past the late slot by what it remembered
    when the slot was declared, not by what it learns later."""
    second = UL if first == DL else DL
    model = make()
    ready(model, 40)
    for direction in (DL, UL):
        symbol(model, direction, 40)
    assert symbol(model, first, 41).late
    ready(model, 42, dl=0, ul=0)
    assert model.streams[second].zero_slot == 42
    decision = symbol(model, second, 41)
    assert decision.serving_slot == 40 and not decision.excess, decision


def test_late_slot_declared_anew_has_unknown_counts():
    """Slot 11 has counts of one symbol. After two more late slots it is
    forgotten, so the uplink declares it anew without counts and its second
    symbol is served."""
    model = make()
    ready(model, 10)
    for direction in (DL, UL):
        symbol(model, direction, 10)
    model.push(descriptor(11, 0, 0))
    symbol(model, DL, 11)
    assert model.slot(11).counts == {DL: 1, UL: 1}
    for slot in (12, 13):
        symbol(model, DL, slot)
    decisions = [symbol(model, UL, 11) for _ in range(2)]
    assert decisions[0].late and not any(d.excess for d in decisions), decisions
    assert all(d.serving_slot == 10 for d in decisions), decisions
