# ============================================================================
# test_cal_model.py
# Calibration rules of the control model
# ============================================================================

import pathlib
import sys

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from common.descriptor import Descriptor  # noqa: E402
from model import control  # noqa: E402
from model.control import (DL, ERR_CAL_PENDING, ERR_CAL_RANGE, UL,  # noqa: E402
                           CalRegisters, ControlModel, RegisterModel)
from model.numerics import cal_word  # noqa: E402

NUM_ANT = 16


def make(weights_only=False):
    regs = RegisterModel()
    calibration = CalRegisters(NUM_ANT, regs=regs)
    model = ControlModel(num_group=68, num_layer=4, regs=regs, weights_only=weights_only,
                         calibration=calibration)
    model.set_enable(True)
    return model, calibration, regs


def slot_descriptor(slot, first=0, last=1, eos=True):
    return Descriptor(slot=slot, first_group=first, last_group=last, own_mask=1,
                      end_of_slot=eos, num_dl_symbols=1 if eos else 0,
                      num_ul_symbols=1 if eos else 0)


def complete(model, slot):
    record = model.slot(slot)
    while model.task_dispatched() is not None:
        pass
    for group in record.accepted_groups:
        model.group_done(record.bank, slot, group)


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------

def test_range_boundary():
    _, calibration, regs = make()
    accepted = [cal_word(0x4000, 0), cal_word(0, -0x4000), cal_word(0x2D41, 0x2D41)]
    refused = [cal_word(0x4000, 1), cal_word(0x2D42, 0x2D41), cal_word(0x7FFF, 0),
               cal_word(-0x8000, 0)]
    for antenna, word in enumerate(accepted):
        assert calibration.write_coef(antenna, word)
    for antenna, word in enumerate(refused):
        assert not calibration.write_coef(8 + antenna, word)
    assert calibration.table[:3] == accepted
    assert calibration.table[8:12] == [control.CAL_ONE_WORD] * 4
    assert [(event.code, event.slot, event.group) for event in regs.log] == \
        [(ERR_CAL_RANGE, 0, 8 + antenna) for antenna in range(4)]


def test_byte_strobes_merge():
    _, calibration, _ = make()
    assert not calibration.write_coef(5, 0x0001_0000, strobes=0b0100)
    assert calibration.table[5] == control.CAL_ONE_WORD
    assert calibration.write_coef(5, cal_word(0x2000, 0))
    assert calibration.write_coef(5, 0x1234_0000, strobes=0b1000)
    assert calibration.table[5] == 0x1200_2000


def test_pending_refusal():
    _, calibration, regs = make()
    assert calibration.write_ctrl(control.CAL_CTRL_ENABLE | control.CAL_CTRL_COMMIT)
    assert calibration.pending and calibration.commit and calibration.commit_enable
    assert not calibration.write_coef(3, cal_word(0x1000, 0))
    assert not calibration.write_ctrl(0)
    assert calibration.read_ctrl() == 1 and calibration.table[3] == control.CAL_ONE_WORD
    assert [(event.code, event.group) for event in regs.log] == \
        [(ERR_CAL_PENDING, 3), (ERR_CAL_PENDING, 0)]


# ----------------------------------------------------------------------------
# Commit binding
# ----------------------------------------------------------------------------

def test_take_with_first_bank():
    model, calibration, _ = make()
    calibration.write_coef(1, cal_word(0, 0x4000))
    calibration.write_ctrl(control.CAL_CTRL_ENABLE | control.CAL_CTRL_COMMIT)
    model.push(slot_descriptor(4))
    tasks = [model.task_dispatched(), model.task_dispatched()]
    assert [task.cal_take for task in tasks] == [True, False]
    assert tasks[0].cal == tasks[1].cal == model.bank_binding(0)
    assert (tasks[0].cal.row, tasks[0].cal.enable, tasks[0].cal.count) == (1, True, 1)
    assert tasks[0].cal.table[1] == cal_word(0, 0x4000)
    assert model.cal_status() & 0xFFFF == 0x0101
    for group in (0, 1):
        model.group_done(0, 4, group)
    assert model.cal_status() & 0xFFFF == 0x0100


def test_commit_in_mid_bank_waits():
    model, calibration, _ = make()
    model.push(slot_descriptor(4, 0, 0, eos=False))
    model.task_dispatched()
    model.group_done(0, 4, 0)
    calibration.write_ctrl(control.CAL_CTRL_COMMIT)
    model.push(slot_descriptor(4, 1, 1))
    assert model.task_dispatched().cal_take is False
    model.group_done(0, 4, 1)
    assert calibration.commit and model.bank_binding(0).count == 0
    model.push(slot_descriptor(5))
    assert model.task_dispatched().cal_take
    assert model.bank_binding(1).count == 1 and not model.bank_binding(1).enable


def test_slot_number_reused():
    model, calibration, _ = make(weights_only=True)
    counts = []
    for enable in (True, False, None, True):
        if enable is not None:
            calibration.write_ctrl(control.CAL_CTRL_COMMIT | int(enable))
        model.push(slot_descriptor(7))
        counts.append((model.slot_binding(7).count, model.slot_binding(7).enable))
        complete(model, 7)
        model.status_written(7)
    assert counts == [(1, True), (2, False), (2, False), (3, True)]
    assert model.cal_status() == 3 << 8


def test_late_slot_and_reassigned_bank():
    model, calibration, _ = make()
    calibration.write_ctrl(control.CAL_CTRL_ENABLE | control.CAL_CTRL_COMMIT)
    model.push(slot_descriptor(20))
    complete(model, 20)
    for direction in (DL, UL):
        model.sym_start(direction, 20)
        model.sym_end(direction)
    calibration.write_ctrl(control.CAL_CTRL_ENABLE | control.CAL_CTRL_COMMIT)
    model.push(slot_descriptor(21))
    assert model.slot_binding(21).count == 2 and calibration.pending

    # Late slot on the fallback bank
    for direction in (DL, UL):
        decision = model.sym_start(direction, 21)
        assert decision.late == (direction == DL) and decision.serving_slot == 20
        assert model.cal_status() >> 16 == 0x0101
        model.sym_end(direction)
    assert calibration.pending

    # Bank handed on keeps the binding
    model.push(slot_descriptor(22))
    assert model.slot_binding(22) == model.slot_binding(21)
    assert not model.task_dispatched().cal_take
    complete(model, 22)
    assert not calibration.pending
    for direction in (DL, UL):
        model.sym_start(direction, 22)
    assert model.cal_status() == 0x0202_0200


def test_core_reset_clears():
    model, calibration, _ = make()
    calibration.write_coef(0, cal_word(0, 0x4000))
    calibration.write_ctrl(control.CAL_CTRL_ENABLE | control.CAL_CTRL_COMMIT)
    model.push(slot_descriptor(4))
    model.reset()
    model.set_enable(True)
    assert model.cal_status() == 0 and calibration.read_ctrl() == 0
    assert calibration.table == [control.CAL_ONE_WORD] * NUM_ANT
    model.push(slot_descriptor(9))
    assert model.slot_binding(9) == control.Calibration()
