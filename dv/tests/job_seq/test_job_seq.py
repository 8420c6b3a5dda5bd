# ============================================================================
# test_job_seq.py
# Unit tests of the job sequencer
# ============================================================================

import os
import pathlib
import random
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402

from common import packed  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from common.frames import frame_counts, frame_events, symbol_batches  # noqa: E402
from common.packed import TAKE_DISCARDED  # noqa: E402
from model.control import (COMPLETE, DL, ERR_DESC_REJECT, ERR_LATE_JOB,  # noqa: E402
                           ERR_SYMBOL_COUNT, FREE, UL, WRITING, slot_later)

LAYOUT = {"num_group": 68, "num_layer": 4}
FULL = {"num_group": 68, "num_layer": 16}


def preset_sizes(dut):
    return FULL if int(os.environ.get("IVM_NUM_LAYER", "4")) == 16 else LAYOUT


def desc(slot, first, last, eos=False, dl=0, ul=0, own=0b1, null=0, lanes=None, **extra):
    layer_map = list(range(16)) if lanes is None else list(lanes)
    return Descriptor(slot=slot % 256, first_group=first, last_group=last, own_mask=own,
                      null_mask=null, end_of_slot=eos, num_dl_symbols=dl, num_ul_symbols=ul,
                      dl_reg=0x100 + slot, ul_noise=0x200 + first, layer_map=layer_map, **extra)


async def make_bench(dut, seed=1, **options):
    from seq_bench import SeqBench
    sizes = preset_sizes(dut)
    bench = SeqBench(dut, num_group=sizes["num_group"], num_layer=sizes["num_layer"],
                     seed=seed, **options)
    await bench.start()
    await bench.enable(True)
    return bench


async def play(bench, events, settle_each=True):
    """Run (direction, slot) symbols one after another."""
    decisions = []
    for direction, slot in events:
        if settle_each:
            await bench.settle()
        decisions.append(await bench.symbol(direction, slot, length=bench.rng.randint(2, 8)))
    return decisions


def assert_served(decision, slot):
    assert decision.serving_slot == slot and not decision.zero, \
        f"{decision} should be served with the weights of slot {slot}"


async def served_slot(bench, slot, push=True):
    """One slot with counts 1 and 1, one symbol on each stream."""
    if push:
        await bench.push(desc(slot, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
    for decision in await play(bench, [(DL, slot), (UL, slot)]):
        assert_served(decision, slot % 256)


# ----------------------------------------------------------------------------
# Descriptor acceptance
# ----------------------------------------------------------------------------

@cocotb.test()
async def rejections(dut):
    bench = await make_bench(dut)
    sizes = preset_sizes(dut)
    same_lane = list(range(16))
    same_lane[1] = same_lane[0]

    # slot 1 with one case of each range, mask and lane rule
    descriptors = [
        desc(1, 0, 3),
        desc(1, 5, 4),
        desc(1, 6, 7, own=0),
        desc(1, 8, 9, own=0b11, lanes=same_lane),
        desc(1, 10, 11, own=0b01, lanes=same_lane),
        desc(1, 11, 12),
        desc(1, 13, 13),
        desc(1, 13, 14),
        desc(1, 14, 15),
    ]
    if sizes["num_layer"] < 16:
        descriptors.insert(3, desc(1, 6, 7, own=1 << sizes["num_layer"]))
    descriptors.append(desc(1, 20, sizes["num_group"], eos=True, dl=1, ul=1))
    await bench.push_all(descriptors)
    await bench.settle()
    assert bench.model.regs.counters["CNT_DESC_REJECT"] == len(descriptors) - 4

    # slot 2, then an older slot and a closed one
    await bench.push(desc(2, 0, 1, eos=True, dl=1, ul=1))
    await bench.push(desc(1, 30, 31))
    await bench.push(desc(2, 5, 6))
    await bench.settle()

    # slot 1 swaps in although its end-of-slot descriptor was rejected
    for direction in (DL, UL):
        await bench.settle()
        decision = await bench.symbol(direction, 1)
        assert_served(decision, 1)
        assert decision.swap

    # slot 3 starts without descriptors, then its own and an earlier one arrive
    await bench.settle()
    decision = await bench.symbol(DL, 3)
    assert decision.late
    await bench.push(desc(3, 0, 1, eos=True))
    await bench.settle()
    decision = await bench.symbol(DL, 5)
    assert decision.late
    await bench.push(desc(4, 0, 1, eos=True))
    await bench.finish()


@cocotb.test()
async def closing_by_later_slot(dut):
    bench = await make_bench(dut)

    # slot 7 has no end-of-slot descriptor, slot 8 closes it
    await bench.push(desc(7, 0, 2))
    await bench.settle()
    await bench.push(desc(8, 0, 2, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.bank_states()[bench.model.slot(7).bank] == (2, 7)

    # slot 7 has unknown symbol counts, so it is finished only by a later slot
    decisions = await play(bench, [(DL, 7), (DL, 7), (UL, 7), (DL, 8), (UL, 7), (UL, 8)])
    for decision in decisions:
        assert_served(decision, decision.slot)
    await bench.finish()


@cocotb.test()
async def queue_full(dut):
    bench = await make_bench(dut)
    await bench.enable(False)
    for group in range(16):
        await bench.push(desc(9, group, group, eos=group == 15, dl=1, ul=1))
    await bench.settle()
    assert bench.model.queue_level == 16
    assert not packed.DESC_PUSH_RSP.unpack(dut.desc_push_rsp_o.value)["ready"]
    await bench.enable(True)
    await bench.settle()
    await play(bench, [(DL, 9), (UL, 9)])
    await bench.finish()


# ----------------------------------------------------------------------------
# Slots, swaps and release
# ----------------------------------------------------------------------------

@cocotb.test()
async def dddsu_frame(dut):
    bench = await make_bench(dut)
    pattern = "DDDSUDDDSU"
    first = 250
    for index, kind in enumerate(pattern):
        dl, ul = frame_counts(kind)
        await bench.push(desc(first + index, 0, 5, own=0b1, dl=0, ul=0))
        await bench.push(desc(first + index, 6, 9, own=0b10, eos=True, dl=dl, ul=ul))

    decisions = await play(bench, frame_events(pattern, first))
    for decision in decisions:
        assert not decision.late, f"{decision} declared late"
        assert_served(decision, decision.slot)
    await bench.finish()
    assert not bench.model.regs.log, bench.model.regs.log


@cocotb.test()
async def overlapping_streams(dut):
    bench = await make_bench(dut, seed=9)
    pattern = "DSUDDSUUDS"
    first = 30
    for index, kind in enumerate(pattern):
        dl, ul = frame_counts(kind)
        await bench.push(desc(first + index, 0, 3 + index % 4, eos=True, dl=dl, ul=ul))

    # a downlink and an uplink symbol are open together and end in either order
    for batch in symbol_batches(frame_events(pattern, first)):
        await bench.settle()
        decisions = [await bench.start_symbol(direction, slot) for direction, slot in batch]
        await bench.cycles(bench.rng.randint(1, 6))
        for direction, _ in sorted(batch, key=lambda _: bench.rng.random()):
            bench.end_symbol(direction)
            await bench.cycles(bench.rng.randint(0, 3))
        for decision in decisions:
            assert not decision.late
            assert_served(decision, decision.slot)
    await bench.finish()


@cocotb.test()
async def late_slot_then_on_time(dut):
    bench = await make_bench(dut)
    n = 40

    # bank A serves n, the downlink runs ahead of the uplink
    await bench.push(desc(n, 0, 7, eos=True, dl=2, ul=2))
    await bench.settle()
    await play(bench, [(DL, n), (DL, n), (UL, n)])
    bank_a = bench.model.slot(n).bank

    # n+1 is written into B but never completes in time, n+2 and n+3 are queued
    bench.hold(n + 1)
    await bench.push(desc(n + 1, 0, 7, eos=True, dl=2, ul=2))
    await bench.push(desc(n + 2, 0, 7, eos=True, dl=2, ul=2))
    await bench.push(desc(n + 3, 0, 7, eos=True, dl=2, ul=2))
    await bench.settle()
    assert bench.model.slot(n + 1).bank not in (None, bank_a)

    decision = (await play(bench, [(DL, n + 1)]))[0]
    assert decision.late and decision.bank == bank_a
    bench.release(n + 1)
    await bench.settle()
    assert bench.model.slot(n + 2).bank not in (None, bank_a)

    # both streams enter n+1 on A, and A stays until both have finished it
    decisions = await play(bench, [(UL, n), (UL, n + 1), (DL, n + 1), (DL, n + 2)])
    assert decisions[1].bank == bank_a and decisions[2].bank == bank_a
    assert_served(decisions[3], n + 2)
    await bench.settle()
    assert bench.model.banks[bank_a].state == COMPLETE and bench.model.banks[bank_a].slot == n
    assert bench.model.slot(n + 3).bank is None
    decisions = await play(bench, [(UL, n + 1)])
    assert decisions[0].bank == bank_a
    await bench.settle()
    assert bench.model.slot(n + 3).bank == bank_a

    # later slots swap in on time
    decisions = await play(bench, [(DL, n + 2), (UL, n + 2), (DL, n + 3), (UL, n + 2),
                                   (DL, n + 3), (UL, n + 3), (UL, n + 3)])
    for decision in decisions:
        assert_served(decision, decision.slot)
    await bench.finish()


@cocotb.test()
async def late_slot_bookkeeping(dut):
    bench = await make_bench(dut, seed=5)
    n = 150
    await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=1))
    await play(bench, [(DL, n), (UL, n)])

    # three slots run late on the downlink before the uplink reaches the first
    for slot in (n + 1, n + 2, n + 3):
        decision = (await play(bench, [(DL, slot)]))[0]
        assert decision.late and decision.serving_slot == n

    # the oldest is forgotten and declared again, the next two are remembered
    decisions = await play(bench, [(UL, n + 1), (UL, n + 2), (UL, n + 3)])
    assert [d.late for d in decisions] == [True, False, False]
    assert all(d.serving_slot == n for d in decisions)

    # a rejected end-of-slot descriptor still gives the late slot its counts
    await bench.push(desc(n + 3, 0, 1, eos=True, dl=1, ul=1))
    await bench.push(desc(n + 4, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.slot(n + 3).counts == {DL: 1, UL: 1}
    decisions = await play(bench, [(DL, n + 3), (UL, n + 3), (DL, n + 4), (UL, n + 4)])
    assert decisions[0].excess and decisions[1].excess
    assert_served(decisions[2], n + 4)
    await bench.finish()


@cocotb.test()
async def fallback_after_downlink_only_slot(dut):
    for declare_on in (UL, DL):
        bench = await make_bench(dut, seed=3 + declare_on)
        n = 100

        # n-1 carries uplink, n is downlink only
        await bench.push(desc(n - 1, 0, 3, eos=True, dl=1, ul=2))
        await bench.settle()
        await play(bench, [(DL, n - 1), (UL, n - 1)])
        await bench.push(desc(n, 0, 3, eos=True, dl=2, ul=0))
        await bench.settle()
        await play(bench, [(DL, n), (UL, n - 1)])
        bank_n = bench.model.slot(n).bank

        # n+1 is late while its bank is still writing
        bench.hold(n + 1)
        await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=2))
        await bench.push(desc(n + 2, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
        bank_other = bench.model.slot(n + 1).bank
        assert bank_other != bank_n

        if declare_on == UL:
            events = [(UL, n + 1), (DL, n), (DL, n + 1), (UL, n + 1)]
        else:
            events = [(DL, n + 1), (UL, n + 1), (UL, n + 1)]
        decisions = await play(bench, events)
        assert decisions[0].late
        for decision in decisions:
            if decision.slot == n + 1:
                assert decision.bank == bank_n, f"{decision} must use the bank of slot {n}"
        bench.release(n + 1)
        await bench.settle()
        if declare_on == UL:
            await play(bench, [(UL, n + 1)])
        await play(bench, [(DL, n + 2), (UL, n + 2)])
        await bench.finish()


@cocotb.test()
async def slot_without_symbols(dut):
    bench = await make_bench(dut)
    n = 60
    await bench.push(desc(n, 0, 9, eos=True, dl=1, ul=1))
    await bench.push(desc(n + 1, 0, 9, eos=True, dl=0, ul=0))
    await bench.push(desc(n + 2, 0, 9, eos=True, dl=1, ul=1))
    decisions = await play(bench, [(DL, n), (UL, n), (DL, n + 2), (UL, n + 2)])
    for decision in decisions:
        assert not decision.late
        assert_served(decision, decision.slot)
    await bench.finish()
    assert not bench.model.regs.log


@cocotb.test()
async def stale_and_excess_symbols(dut):
    bench = await make_bench(dut)
    n = 5
    await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=1))
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=2, ul=1))
    decisions = await play(bench, [(DL, n), (DL, n), (DL, n + 1), (DL, n), (UL, n),
                                   (UL, n + 1), (UL, n), (DL, n + 1), (DL, n + 1)])
    assert decisions[1].excess and decisions[1].zero
    assert decisions[3].stale and decisions[3].zero
    assert decisions[6].stale
    assert decisions[8].excess
    await bench.finish()


@cocotb.test()
async def zero_count_symbol_after_release(dut):
    bench = await make_bench(dut)
    n = 20
    await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=0))
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))

    # the uplink never carries n, so its bank goes once the downlink moves on
    await play(bench, [(DL, n), (DL, n + 1)])
    await bench.settle()
    assert bench.model.slot(n).bank is None

    # a stray uplink symbol of n is late and, with a declared count of zero, zero
    decision = (await play(bench, [(UL, n)]))[0]
    assert decision.late and decision.excess and decision.zero
    await play(bench, [(UL, n + 1)])
    await bench.finish()


@cocotb.test()
async def zero_count_older_slot(dut):
    bench = await make_bench(dut)
    n = 30
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=0, ul=1))
    await bench.push(desc(n + 2, 0, 3, eos=True, dl=1, ul=1))

    # the downlink passes n + 1 on a count of zero once its bank is released
    await play(bench, [(UL, n + 1), (UL, n + 2)])
    await bench.settle()
    assert bench.model.streams[DL].zero_slot == n + 1

    # slot n, older and never pushed, is late and leaves as zeros, not from the fallback
    decision = (await play(bench, [(DL, n)]))[0]
    assert decision.late and decision.excess and decision.zero
    assert_served((await play(bench, [(DL, n + 2)]))[0], n + 2)
    await bench.finish()


@cocotb.test()
async def record_window(dut):
    bench = await make_bench(dut)

    # slot 73 keeps the records of slot 10
    await bench.push(desc(10, 0, 3, eos=True, dl=1, ul=2))
    await bench.push(desc(73, 0, 3, eos=True, dl=1, ul=1))
    decisions = await play(bench, [(DL, 10), (UL, 10), (DL, 73), (UL, 10), (UL, 73)])
    for decision, slot in zip(decisions, (10, 10, 73, 10, 73)):
        assert_served(decision, slot)
    await bench.settle()
    await bench.reset()
    await bench.enable(True)

    # slot 74 drops them, so the uplink begins slot 10 again and finds no bank.
    # Slot 74 is posted once both streams have started 10, because a slot 64
    # after the last accepted one drops the unstarted bank of 10.
    await bench.push(desc(10, 0, 3, eos=True, dl=1, ul=2))
    decisions = await play(bench, [(DL, 10), (UL, 10)])
    await bench.push(desc(74, 0, 3, eos=True, dl=1, ul=1))
    decisions += await play(bench, [(DL, 74), (UL, 10), (UL, 74)])
    for index in (0, 1):
        assert_served(decisions[index], 10)
    assert_served(decisions[2], 74)
    assert decisions[3].late and decisions[3].serving_slot != 10
    assert_served(decisions[4], 74)
    await bench.finish()


@cocotb.test()
async def skipped_slot_abandoned(dut):
    bench = await make_bench(dut)
    n = 40
    await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    await play(bench, [(DL, n), (UL, n)])
    bench.hold(n + 1)
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    bank = bench.model.slot(n + 1).bank
    assert bank is not None and bench.model.banks[bank].state != COMPLETE

    # both streams pass n + 1 while its bank is still being written
    decisions = await play(bench, [(DL, n + 2), (UL, n + 2)])
    assert decisions[0].late
    await bench.settle()
    assert bench.model.slot(n + 1).bank is None, "bank of the skipped slot still held"

    # the next slot gets that bank at once and swaps in on time
    await bench.push(desc(n + 3, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.slot(n + 3).bank == bank
    decisions = await play(bench, [(DL, n + 3), (UL, n + 3)])
    for decision in decisions:
        assert_served(decision, n + 3)
    await bench.finish()


@cocotb.test()
async def late_slot_withdraws_task(dut):
    """The ingest takes no task, so the first task of slot n waits in dispatch
    when n is declared late. It is withdrawn with the slot, and n + 1 is
    written and served on time."""
    bench = await make_bench(dut, task_ready=0.0)
    n = 60
    await bench.push(desc(n, 0, 7, eos=True, dl=1, ul=1))
    await bench.cycles(40)
    decision = (await play(bench, [(DL, n)], settle_each=False))[0]
    assert decision.late and decision.zero

    bench.task_ready_rate = 0.9
    await bench.settle()
    assert bench.model.slot(n).bank is None, "bank of the late slot still held"
    await bench.push(desc(n + 1, 0, 7, eos=True, dl=1, ul=1))
    await bench.settle()
    decisions = await play(bench, [(UL, n), (DL, n + 1), (UL, n + 1)])
    assert decisions[0].zero
    for decision in decisions[1:]:
        assert_served(decision, n + 1)
    await bench.finish()


@cocotb.test()
async def normal_swap(dut):
    bench = await make_bench(dut)

    # every group is written, but the slot stays open until its end-of-slot descriptor
    await bench.push(desc(1, 0, 3))
    await bench.settle()
    bank = bench.model.slot(1).bank
    assert bench.model.banks[bank].state == WRITING
    await bench.push(desc(1, 4, 7, eos=True, dl=2, ul=1))
    await bench.settle()
    assert bench.model.bank_states()[bank] == (COMPLETE, 1)

    decisions = await play(bench, [(DL, 1), (UL, 1), (DL, 1), (UL, 1), (DL, 0)])
    for decision in decisions[:3]:
        assert_served(decision, 1)
    assert decisions[0].swap and decisions[1].swap and not decisions[2].swap
    assert decisions[3].excess and decisions[3].zero
    assert decisions[4].stale and decisions[4].zero
    await bench.finish()


@cocotb.test()
async def late_slot_holds_fallback(dut):
    bench = await make_bench(dut)
    await bench.push(desc(1, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    bank_a = bench.model.slot(1).bank
    await play(bench, [(DL, 1), (UL, 1)])

    # slot 2 is never written in time, slot 3 waits for a bank
    bench.hold(2)
    await bench.push(desc(2, 0, 3, eos=True, dl=1, ul=2))
    await bench.push(desc(3, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    bank_b = bench.model.slot(2).bank
    assert bank_b != bank_a and bench.model.banks[bank_b].state == WRITING

    decision = (await play(bench, [(DL, 2)]))[0]
    assert decision.late
    assert_served(decision, 1)
    await bench.settle()
    assert bench.model.bank_states()[bank_b] == (COMPLETE, 3)

    decisions = await play(bench, [(UL, 2), (DL, 3)])
    assert_served(decisions[0], 1)
    assert_served(decisions[1], 3)

    # the uplink still owes a symbol of late slot 2 on bank A, so slot 4 waits
    await bench.push(desc(4, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.slot(4).bank is None
    assert bench.model.bank_states()[bank_a] == (COMPLETE, 1)
    assert_served((await play(bench, [(UL, 2)]))[0], 1)
    await bench.settle()
    assert bench.model.slot(4).bank == bank_a
    await bench.finish()


@cocotb.test()
async def far_jump_before_late_slot(dut):
    """The downlink passes late slot n+1, whose bank A is released, and then
    jumps 64 slots back to n-62. Late slot n+1 is dropped with the newest slot,
    so reaching it again declares it late anew."""
    bench = await make_bench(dut, seed=9)
    n = 20

    # the uplink carries nothing, so only the downlink holds the banks
    await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=0))
    await bench.settle()
    assert_served((await play(bench, [(DL, n)]))[0], n)
    bank_a = bench.model.slot(n).bank

    bench.hold(n + 1)
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=0))
    await bench.settle()
    decision = (await play(bench, [(DL, n + 1)]))[0]
    assert decision.late and decision.bank == bank_a
    bench.release(n + 1)

    # slot n+2 swaps in and bank A is free again
    await bench.push(desc(n + 2, 0, 3, eos=True, dl=1, ul=0))
    await bench.settle()
    assert_served((await play(bench, [(DL, n + 2)]))[0], n + 2)
    await bench.settle()
    bank_b = bench.model.slot(n + 2).bank
    assert bench.model.banks[bank_a].state != COMPLETE

    # back to n-62, then forward to n+1 again
    decisions = await play(bench, [(DL, n - 62), (DL, n + 1)])
    assert decisions[0].late
    assert decisions[1].late, "late slot n+1 must be declared again"
    assert decisions[1].bank == bank_b
    await bench.finish()


@cocotb.test()
async def idle_uplink_ages_out(dut):
    """The uplink stops after slot 0. Its record leaves the window at slot 64,
    and the downlink runs through the slot number wrap without a rejection."""
    bench = await make_bench(dut)
    for slot in range(300):
        await bench.push(desc(slot, 0, 0, eos=True, dl=1, ul=int(slot == 0)))
        await bench.settle()
        directions = (DL, UL) if slot == 0 else (DL,)
        for decision in await play(bench, [(direction, slot % 256) for direction in directions]):
            assert_served(decision, slot % 256)
    await bench.settle()
    assert not bench.model.regs.log
    await bench.finish()


@cocotb.test()
async def descriptor_gap_ages_out(dut):
    """Software skips slots 10 to 149 while both streams run. Slot 9 serves as
    fallback up to slot 72 and leaves the window at slot 73, and the last
    accepted slot 9 no longer blocks slot 150."""
    bench = await make_bench(dut)
    for slot in range(170):
        pushed = slot < 10 or slot >= 150
        if pushed:
            await bench.push(desc(slot, 0, 0, eos=True, dl=1, ul=1))
            await bench.settle()
        decisions = await play(bench, [(DL, slot % 256), (UL, slot % 256)])
        for decision in decisions:
            if pushed:
                assert_served(decision, slot % 256)
            elif slot <= 72:
                assert_served(decision, 9)
            else:
                assert decision.zero, f"slot {slot}: {decision}"
    await bench.settle()
    codes = [event.code for event in bench.model.regs.log]
    assert codes == [1] * 140, codes
    await bench.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = await make_bench(dut)
    for slot in range(3):
        await bench.push(desc(slot, 0, 20, eos=True, dl=2, ul=2))
    await bench.settle()
    await play(bench, [(DL, 0), (UL, 0), (DL, 0), (DL, 1)])
    bench.hold(2)
    await bench.push(desc(3, 0, 20, eos=True, dl=2, ul=2))

    # reset while tasks, writes and a symbol are in flight
    open_task = cocotb.start_soon(bench.start_symbol(UL, 0))
    await bench.cycles(bench.rng.randint(1, 6))
    await bench.reset(offset_ps=bench.rng.randint(1, 2700))
    open_task.cancel()
    await bench.enable(True)
    await bench.settle()

    # the block starts again from free banks and invalid stream pointers
    await bench.push(desc(9, 0, 3, eos=True, dl=1, ul=1))
    decisions = await play(bench, [(DL, 9), (UL, 9)])
    for decision in decisions:
        assert_served(decision, 9)
    await bench.finish()


# ----------------------------------------------------------------------------
# Slot record expiry
# ----------------------------------------------------------------------------

# SLOT_TIMEOUT of these cases, and a pause well beyond it
TIMEOUT = 2000
PAUSE = TIMEOUT + 400


def design_banks(bench):
    """(state, slot) of each bank as status_o shows it."""
    status = packed.SEQ_STATUS.unpack(bench.dut.status_o.value)
    return [(status["bank_state"][bank], status["bank_slot"][bank]) for bank in range(2)]


async def pause_then_three_slots(dut, distances):
    """Slot s, a pause of P slots with no symbol and longer than SLOT_TIMEOUT,
    then slots s+P, s+P+1 and s+P+2, each posted after the pause."""
    for distance in distances:
        bench = await make_bench(dut, seed=distance)
        await bench.set_slot_timeout(TIMEOUT)
        s = 17
        await served_slot(bench, s)
        await bench.pause(PAUSE)
        for slot in range(s + distance, s + distance + 3):
            await served_slot(bench, slot)
        await bench.settle()
        assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
        await bench.finish()


@cocotb.test()
async def pause_192_expires(dut):
    await pause_then_three_slots(dut, [192])


@cocotb.test()
async def pause_far_behind_expires(dut):
    await pause_then_three_slots(dut, [193, 224, 255])


@cocotb.test()
async def pause_65_to_127_expires(dut):
    await pause_then_three_slots(dut, [65, 100, 127])


@cocotb.test()
async def expiry_keeps_unstarted_bank(dut):
    """Slot n+1 is posted after the start of a pause. It is complete and not
    started when the records expire again, with no symbol decision since, so
    it keeps its bank and swaps in. The bank of slot n, which both streams
    started, was released at the start of the pause."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 230
    await served_slot(bench, n)
    bank_n = bench.model.slot(n).bank
    await bench.pause(PAUSE)
    assert bench.model.banks[bank_n].state == FREE
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    bank_next = bench.model.slot(n + 1).bank
    expiries = len(bench.dut_expiries)
    await bench.pause(PAUSE)
    assert len(bench.dut_expiries) > expiries, "the records did not expire again"
    assert bench.model.bank_states()[bank_next] == (COMPLETE, (n + 1) % 256)
    assert design_banks(bench)[bank_next] == (COMPLETE, (n + 1) % 256)
    decisions = await play(bench, [(UL, n + 1), (DL, n + 1)])
    for decision in decisions:
        assert_served(decision, (n + 1) % 256)
        assert decision.swap
    await served_slot(bench, n + 2)
    assert not bench.model.regs.log
    await bench.finish()


@cocotb.test()
async def expiry_with_open_slot(dut):
    """Slot n+1 is opened after the start of a pause, and the records expire
    again, with no symbol decision since, while its bank is being written.
    The open slot stays open, so the rest of n+1 goes into the same bank and
    is served. The expiry forgot n+1 as the last accepted slot, so the first
    task of the rest is an order start and a further expiry forgets n+1
    again."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 40
    await served_slot(bench, n)
    await bench.pause(PAUSE)
    assert bench.model.slot(n).bank is None, "bank of slot n still held"
    bench.hold(n + 1)
    await bench.push(desc(n + 1, 0, 3))
    await bench.settle()
    bank = bench.model.slot(n + 1).bank
    assert bench.model.banks[bank].state == WRITING
    await bench.pause(PAUSE)
    assert bench.model.banks[bank].state == WRITING
    assert design_banks(bench)[bank] == (WRITING, n + 1)

    await bench.push(desc(n + 1, 4, 5))
    await bench.settle()
    assert bench.model.open_slot == n + 1 and bench.model.slot(n + 1).bank == bank
    await bench.pause(PAUSE)
    await bench.push(desc(n + 1, 6, 7, eos=True, dl=1, ul=1))
    await bench.settle()
    starts = [(group, start) for slot, group, start in bench.tasks_seen if slot == n + 1]
    assert starts == [(0, True), (1, False), (2, False), (3, False), (4, True), (5, False),
                      (6, True), (7, False)], starts
    assert bench.dut_renews == [n, n + 1], bench.dut_renews
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    bench.release(n + 1)
    await bench.settle()
    assert bench.model.bank_states()[bank] == (COMPLETE, n + 1)
    await served_slot(bench, n + 1, push=False)
    assert not bench.model.regs.log
    await bench.finish()


@cocotb.test()
async def expiry_boundary(dut):
    """A decision SLOT_TIMEOUT cycles after the one before still finds the
    records, so the second downlink symbol of slot n is served from its bank.
    One cycle later the records have expired, the symbol begins slot n anew
    and, with the bank of n released, is late with zero output."""
    timeout = 300
    for gap in (timeout, timeout + 1):
        bench = await make_bench(dut, seed=gap)
        await bench.set_slot_timeout(timeout)
        n = 120
        await bench.push(desc(n, 0, 3, eos=True, dl=2, ul=1))
        await bench.settle()
        first = await bench.timed_symbol(DL, n)
        latency = first["answer_cycle"] - first["call_cycle"]
        last = await bench.timed_symbol(UL, n)
        assert_served(last["decision"], n)

        # Queue the next symbol so that its decision follows the last by gap cycles
        start = last["answer_cycle"] + gap - latency
        await bench.cycles(1)
        assert bench.cycle < start, "the bench is late for the gap"
        await bench.cycles(start - bench.cycle)
        second = await bench.timed_symbol(DL, n)
        assert second["answer_cycle"] - last["answer_cycle"] == gap, \
            (second["answer_cycle"], last["answer_cycle"], gap)
        if gap > timeout:
            assert second["decision"].late and second["decision"].zero, second["decision"]
        else:
            assert_served(second["decision"], n)
        await bench.finish()


@cocotb.test()
async def no_expiry(dut):
    """With SLOT_TIMEOUT at 0, or a pause shorter than it, the window rules
    apply alone: after 192 slots the descriptors read as older, and every slot
    is late and served from the fallback slot s."""
    for timeout, pause in ((0, PAUSE), (TIMEOUT, TIMEOUT // 2)):
        bench = await make_bench(dut, seed=timeout)
        await bench.set_slot_timeout(timeout)
        s = 17
        await served_slot(bench, s)
        await bench.pause(pause)
        for slot in range(s + 192, s + 195):
            await bench.push(desc(slot, 0, 3, eos=True, dl=1, ul=1))
            await bench.settle()
            for decision in await play(bench, [(DL, slot), (UL, slot)]):
                assert decision.serving_slot == s and not decision.excess, decision
        await bench.settle()
        codes = [event.code for event in bench.model.regs.log]
        assert codes.count(ERR_DESC_REJECT) == 3 and codes.count(ERR_LATE_JOB) >= 3, codes
        await bench.finish()


# ----------------------------------------------------------------------------
# Banks dropped by a descriptor compared with no earlier slot
# ----------------------------------------------------------------------------

def codes(bench):
    return [event.code for event in bench.model.regs.log]


async def serve_into_pause(bench, n):
    """Slot n is served from bank 0, and a further downlink symbol of it is
    still in flight at the start of a pause. That symbol holds bank 0, so the
    next slot posted takes bank 1. The caller ends the symbol."""
    await bench.push(desc(n, 0, 3, eos=True, dl=2, ul=1))
    await bench.settle()
    await play(bench, [(DL, n), (UL, n)])
    assert_served(await bench.start_symbol(DL, n), n)
    await bench.pause(PAUSE)


@cocotb.test()
async def pause_with_open_slot(dut):
    """Slot s+1 is left open before a pause of 193 to 253 slots. The start of
    the pause closes it and abandons its bank, so the first descriptor after
    the pause, 3 to 63 slots before it, finds both banks free, and every slot
    after the pause is served from its own bank."""
    for distance in (3, 63):
        bench = await make_bench(dut, seed=distance)
        await bench.set_slot_timeout(TIMEOUT)
        s = 200
        await served_slot(bench, s)
        await bench.push(desc(s + 1, 0, 3))
        await bench.settle()
        t = s + 1 - distance
        await bench.pause(PAUSE)
        assert bench.dut_abandons == [(s + 1) % 256], bench.dut_abandons
        assert [state for state, _ in design_banks(bench)] == [FREE, FREE]
        for slot in (t, t + 1, t + 2):
            await served_slot(bench, slot)
        await bench.settle()
        assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
        assert bench.dut_abandons == [(s + 1) % 256], bench.dut_abandons
        await bench.finish()


@cocotb.test()
async def drop_writing_bank(dut):
    """Slot n+1 is posted after the start of a pause, and it is being written,
    open or closed, when the records expire again. A rejected descriptor of
    n-6 drops nothing. Slot n-5 is then taken, and the bank of n+1 is
    abandoned without an error. A symbol of n+1 finds no bank and is late."""
    for open_slot in (False, True):
        bench = await make_bench(dut, seed=11 + open_slot)
        await bench.set_slot_timeout(TIMEOUT)
        n = 12
        await serve_into_pause(bench, n)
        bench.hold(n + 1)
        await bench.push(desc(n + 1, 0, 3, eos=not open_slot, dl=1, ul=1))
        bench.end_symbol(DL)
        await bench.settle()
        bank = bench.model.slot(n + 1).bank
        await bench.pause(PAUSE)
        assert not bench.dut_abandons and design_banks(bench)[bank] == (WRITING, n + 1)
        await bench.push(desc(n - 6, 0, 3, own=0))
        await bench.settle()
        assert not bench.dut_abandons and bench.model.banks[bank].state == WRITING
        await served_slot(bench, n - 5)
        assert bench.dut_abandons == [n + 1], bench.dut_abandons
        assert codes(bench) == [ERR_DESC_REJECT], codes(bench)
        assert bench.model.banks[bank].state == FREE
        decision = (await play(bench, [(DL, n + 1)]))[0]
        assert decision.late and decision.serving_slot == n - 5, decision
        await bench.finish()


@cocotb.test()
async def drop_races_decision(dut):
    """Slot n+1 is posted after the start of a pause and is being written when
    the records expire again. A downlink symbol of slot n-10 is asked for at
    each cycle around the first descriptor after that, so that in one run its
    late decision comes in the cycle after the drop of the bank of n+1 and
    holds back its abandon. The drop is kept until the abandon is made."""
    n = 60
    for delay in range(10):
        bench = await make_bench(dut, seed=20 + delay)
        bench.ordered_abandons = False
        await bench.set_slot_timeout(TIMEOUT)
        await serve_into_pause(bench, n)
        bench.hold(n + 1)
        await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
        bench.end_symbol(DL)
        await bench.settle()
        await bench.pause(PAUSE)
        await bench.push(desc(n - 5, 0, 3, eos=True, dl=1, ul=1))
        await bench.cycles(delay)
        decision = await bench.symbol(DL, n - 10)
        assert decision.late and decision.zero, decision
        await bench.settle()
        assert sorted(bench.dut_abandons) == [n - 10, n + 1], bench.dut_abandons
        assert codes(bench) == [ERR_LATE_JOB], codes(bench)
        await bench.finish()


@cocotb.test()
async def drop_complete_bank(dut):
    """Slot n+1 is posted after the start of a pause. It is complete with
    counts 0 and 1, and no stream has started it when the records expire
    again. Slot n-5 then releases its bank at once, with no abandon and no
    memory of the count of zero. Neither stream swaps to it later: n+1 is
    late on both and served from n-5."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 77
    await serve_into_pause(bench, n)
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=0, ul=1))
    bench.end_symbol(DL)
    await bench.settle()
    bank = bench.model.slot(n + 1).bank
    await bench.pause(PAUSE)
    assert bench.model.bank_states()[bank] == (COMPLETE, n + 1)
    await bench.push(desc(n - 5, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert n + 1 not in bench.model.slots and bench.model.slot(n - 5).bank is not None
    assert not bench.dut_abandons
    await served_slot(bench, n - 5, push=False)
    decisions = await play(bench, [(DL, n + 1), (UL, n + 1)])
    assert decisions[0].late and not decisions[1].late, decisions
    for decision in decisions:
        assert decision.serving_slot == n - 5 and not decision.swap, decision
    await bench.settle()
    assert codes(bench) == [ERR_LATE_JOB], codes(bench)
    await bench.finish()


@cocotb.test()
async def started_bank_kept(dut):
    """A downlink symbol of slot n is still in flight at the start of a pause,
    and slot n+1 is being written. The start of the pause abandons the bank
    of n+1, and slot n-5 takes it. The bank of n, which a stream started,
    stays complete until the symbol ends."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 140
    await bench.push(desc(n, 0, 3, eos=True, dl=2, ul=1))
    await bench.settle()
    await play(bench, [(DL, n), (UL, n)])
    bank_n = bench.model.slot(n).bank
    bench.hold(n + 1)
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    bank_next = bench.model.slot(n + 1).bank
    await bench.settle()
    decision = await bench.start_symbol(DL, n)
    assert_served(decision, n)

    await bench.pause(PAUSE)
    assert bench.dut_abandons == [n + 1], bench.dut_abandons
    assert design_banks(bench)[bank_n] == (COMPLETE, n)
    assert design_banks(bench)[bank_next][0] == FREE
    await bench.push(desc(n - 5, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.bank_states()[bank_n] == (COMPLETE, n)
    assert bench.model.slot(n - 5).bank == bank_next
    assert bench.dut_abandons == [n + 1], bench.dut_abandons
    bench.end_symbol(DL)
    await bench.settle()
    assert bench.model.banks[bank_n].state == FREE
    await served_slot(bench, n - 5, push=False)
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    await bench.finish()


@cocotb.test()
async def drop_while_head_waits(dut):
    """Both banks hold slots that no stream has started, n+1 being written and
    n+2 complete, when the records expire. Slot n-5 waits for a bank, drops
    both, and takes bank 0."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 250
    await served_slot(bench, n)
    await bench.pause(PAUSE)
    bench.hold(n + 1)
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
    await bench.push(desc(n + 2, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert sorted(state for state, _ in bench.model.bank_states()) == [WRITING, COMPLETE]
    await bench.pause(PAUSE)
    await bench.push(desc(n - 5, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.slot(n - 5).bank == 0
    assert bench.dut_abandons == [(n + 1) % 256], bench.dut_abandons
    await served_slot(bench, n - 5, push=False)
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    await bench.finish()


@cocotb.test()
async def drop_while_dispatch_waits(dut):
    """After reset, slot n+1 takes bank 0 while the engine takes no task, so
    its groups are still to be dispatched when the records expire. Slot n-5
    then drops bank 0 with bank 1 free, and waits for the dispatch in the
    cycle of the drop. The abandon of n+1 withdraws its groups, and n-5 is
    given bank 0, free by then like bank 1."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 100
    bench.task_ready_rate = 0.0
    await bench.push(desc(n + 1, 0, 67, eos=True, dl=1, ul=1))
    await bench.cycles(PAUSE)
    banks = design_banks(bench)
    assert banks[0] == (WRITING, n + 1) and banks[1][0] == FREE, banks
    await bench.push(desc(n - 5, 0, 3, eos=True, dl=1, ul=1))
    await bench.cycles(30)
    bench.task_ready_rate = 0.8
    await bench.settle()
    assert bench.model.slot(n - 5).bank == 0
    assert design_banks(bench)[0] == (COMPLETE, n - 5), design_banks(bench)
    assert bench.dut_abandons == [n + 1], bench.dut_abandons
    await served_slot(bench, n - 5, push=False)
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    await bench.finish()


@cocotb.test()
async def late_slot_while_head_waits(dut):
    """Slot 10 takes bank 0 while the engine takes no task, and slot 11 waits
    at the head for its dispatch with bank 1 free. A downlink symbol of 10
    declares it late and abandons it, which withdraws its groups, and 11 is
    then given bank 0, free by then like bank 1."""
    bench = await make_bench(dut)
    bench.task_ready_rate = 0.0
    await bench.push(desc(10, 0, 67, eos=True, dl=1, ul=1))
    await bench.push(desc(11, 0, 3, eos=True, dl=1, ul=1))
    await bench.cycles(40)
    banks = design_banks(bench)
    assert banks[0] == (WRITING, 10) and banks[1][0] == FREE, banks
    assert bench.model.slot(11).bank is None
    decision = await bench.symbol(DL, 10)
    assert decision.late and decision.zero, decision
    await bench.cycles(30)
    bench.task_ready_rate = 0.8
    await bench.settle()
    assert bench.model.slot(11).bank == 0
    assert design_banks(bench)[0] == (COMPLETE, 11), design_banks(bench)
    assert bench.dut_abandons == [10], bench.dut_abandons
    assert codes(bench) == [ERR_LATE_JOB], codes(bench)
    await served_slot(bench, 11, push=False)
    await bench.finish()


@cocotb.test()
async def renew_after_abandon(dut):
    """Slot x+1 is declared late and abandoned. After the records expire it is
    posted again in two descriptors. abandon_o renews x+1 once, one cycle
    after the bank is given to it, in the cycle of the bank clear, and the
    second descriptor renews nothing."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    x = 33
    await served_slot(bench, x)
    decisions = await play(bench, [(DL, x + 1), (UL, x + 1)])
    assert decisions[0].late
    assert bench.dut_abandons == [x + 1] and bench.dut_renews == [x], bench.dut_renews
    await bench.pause(PAUSE)
    await bench.push(desc(x + 1, 0, 1))
    await bench.push(desc(x + 1, 2, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.dut_renews == [x, x + 1], bench.dut_renews
    await served_slot(bench, x + 1, push=False)
    assert codes(bench) == [ERR_LATE_JOB], codes(bench)
    await bench.finish()


@cocotb.test()
async def held_by_started_bank(dut):
    """A downlink symbol of slot n is in flight when the records expire. A
    descriptor of n is compared with no earlier slot, and n is held by a bank
    that a stream started, so the descriptor is rejected. The bank is released
    when the symbol ends, and slot n+1 runs as usual."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 150
    await bench.push(desc(n, 0, 3, eos=True, dl=2, ul=1))
    await bench.settle()
    await play(bench, [(DL, n), (UL, n)])
    bank = bench.model.slot(n).bank
    decision = await bench.start_symbol(DL, n)
    assert_served(decision, n)

    await bench.pause(PAUSE)
    await bench.push(desc(n, 4, 7, eos=True, dl=1, ul=1))
    await bench.settle()
    assert codes(bench) == [ERR_DESC_REJECT], codes(bench)
    assert bench.model.bank_states()[bank] == (COMPLETE, n)
    bench.end_symbol(DL)
    await bench.settle()
    assert bench.model.banks[bank].state == FREE
    await served_slot(bench, n + 1)
    assert codes(bench) == [ERR_DESC_REJECT], codes(bench)
    await bench.finish()


@cocotb.test()
async def expiry_keeps_bank_posted_ahead(dut):
    """Slot n+1 is posted after the start of a pause. It is complete and no
    stream has started it when the records expire again. The next descriptor,
    of slot n+1+d, lies 1 or 63 slots after it, so the bank of n+1 is kept.
    Both streams swap to it, and n+1+d follows."""
    for distance in (1, 63):
        bench = await make_bench(dut, seed=30 + distance)
        await bench.set_slot_timeout(TIMEOUT)
        n = 170
        await served_slot(bench, n)
        await bench.pause(PAUSE)
        await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
        bank = bench.model.slot(n + 1).bank
        await bench.pause(PAUSE)
        later = n + 1 + distance
        await bench.push(desc(later, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
        assert bench.model.bank_states()[bank] == (COMPLETE, n + 1)
        assert not bench.dut_abandons, bench.dut_abandons
        for decision in await play(bench, [(DL, n + 1), (UL, n + 1)]):
            assert_served(decision, n + 1)
            assert decision.swap
        await served_slot(bench, later, push=False)
        assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
        await bench.finish()


@cocotb.test()
async def expiry_drops_bank_64_behind(dut):
    """As in expiry_keeps_bank_posted_ahead, but slot n+1+d lies 64 or 127 slots
    after n+1. The bank of n+1 is released at once, with no abandon, and
    n+1+d is served from its own bank."""
    for distance in (64, 127):
        bench = await make_bench(dut, seed=30 + distance)
        await bench.set_slot_timeout(TIMEOUT)
        n = 20
        await serve_into_pause(bench, n)
        await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
        bench.end_symbol(DL)
        await bench.settle()
        await bench.pause(PAUSE)
        later = n + 1 + distance
        await bench.push(desc(later, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
        assert n + 1 not in [slot for state, slot in bench.model.bank_states() if state != FREE]
        assert not bench.dut_abandons, bench.dut_abandons
        await served_slot(bench, later, push=False)
        assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
        await bench.finish()


@cocotb.test()
async def open_slot_begun_again(dut):
    """Slot n+1 is opened with groups 0 to 3 after the start of a pause, and
    it is still open when the records expire again. A descriptor of n+1 with
    groups 0 to 3 does not follow on, so it begins a new slot of that number.
    The open bank is dropped and abandoned, the descriptor waits until it is
    free, and n+1 is renewed and served from the new bank."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 210
    await served_slot(bench, n)
    await bench.pause(PAUSE)
    await bench.push(desc(n + 1, 0, 3))
    await bench.settle()
    await bench.pause(PAUSE)
    assert not bench.dut_abandons, bench.dut_abandons
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.dut_abandons == [n + 1], bench.dut_abandons
    assert bench.dut_renews == [n, n + 1, n + 1], bench.dut_renews
    await served_slot(bench, n + 1, push=False)
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    await bench.finish()


# ----------------------------------------------------------------------------
# Start of a pause
# ----------------------------------------------------------------------------

def outcomes(bench):
    return [outcome for outcome, _ in bench.dut_takes]


def cycles_to_expiry(bench):
    """Cycles to the next expiry of the model with no decision in between."""
    return bench.model.slot_timeout + 1 - bench.model.idle_cycles


def first_expiry(bench):
    """Cycle of the first expiry of the model after the last symbol decision."""
    last = bench.decision_cycles[-1] if bench.decision_cycles else 0
    return next(cycle for cycle in bench.model_expiries if cycle > last)


@cocotb.test()
async def pause_start_drops_unstarted_banks(dut):
    """At the first expiry after a symbol decision, slot n+1 holds a bank that
    no stream has started: complete, writing and closed, or writing and open.
    A complete bank is released at once, and a writing one is abandoned with
    its tasks, none of which leaves. The bank of n, which a stream started,
    is held while its downlink symbol is in flight, and the uplink that
    begins n again declares it late. Slot n+1 posted again after the pause
    begins a new slot, even after the open one, and is served from its own
    bank."""
    for index, kind in enumerate(("complete", "writing", "open")):
        bench = await make_bench(dut, seed=40 + index)
        await bench.set_slot_timeout(TIMEOUT)
        n = 90
        await bench.push(desc(n, 0, 3, eos=True, dl=2, ul=1))
        await bench.settle()
        await play(bench, [(DL, n), (UL, n)])
        bank_n = bench.model.slot(n).bank

        # The ingest takes no task of n+1 unless its bank is to complete
        if kind != "complete":
            bench.task_ready_rate = 0.0
        await bench.push(desc(n + 1, 0, 3, eos=kind != "open", dl=1, ul=1))
        if kind == "complete":
            await bench.settle()
        else:
            await bench.cycles(40)
        bank_next = bench.model.slot(n + 1).bank
        state = COMPLETE if kind == "complete" else WRITING
        assert design_banks(bench)[bank_next] == (state, n + 1), design_banks(bench)
        decision = await bench.start_symbol(DL, n)
        assert_served(decision, n)

        await bench.cycles(PAUSE)
        assert bench.dut_expiries, "the records did not expire"
        dropped = [] if kind == "complete" else [n + 1]
        assert bench.dut_abandons == dropped, bench.dut_abandons
        assert design_banks(bench)[bank_n] == (COMPLETE, n), design_banks(bench)
        assert design_banks(bench)[bank_next][0] == FREE, design_banks(bench)
        bench.task_ready_rate = 0.8
        await bench.settle()
        if kind != "complete":
            assert not [slot for slot, _, _ in bench.tasks_seen if slot == n + 1]

        decision = (await play(bench, [(UL, n)]))[0]
        assert decision.late and decision.zero and not decision.swap, decision
        bench.end_symbol(DL)
        await bench.settle()
        assert design_banks(bench)[bank_n][0] == FREE, design_banks(bench)

        first = 4 if kind == "open" else 0
        await bench.push(desc(n + 1, first, first + 3, eos=True, dl=1, ul=1))
        await bench.settle()
        assert bench.dut_renews == [n, n + 1, n + 1], bench.dut_renews
        starts = [(group, start) for slot, group, start in bench.tasks_seen if slot == n + 1]
        assert starts[-4:] == [(first, True), (first + 1, False), (first + 2, False),
                               (first + 3, False)], starts
        for decision in await play(bench, [(DL, n + 1), (UL, n + 1)]):
            assert_served(decision, n + 1)
            assert decision.swap
        assert bench.dut_abandons == dropped + [n], bench.dut_abandons
        assert codes(bench) == [ERR_LATE_JOB], codes(bench)
        await bench.finish()


@cocotb.test()
async def second_expiry_drops_nothing(dut):
    """Slots n+1, n+2 and n+3 are posted after the start of a pause: n+1
    complete, n+2 being written and n+3 waiting at the head for a bank. A
    further expiry, with no symbol decision since the first, drops no bank
    and discards no descriptor. Each slot then swaps in on time."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 60
    await served_slot(bench, n)
    await bench.pause(PAUSE)
    bench.hold(n + 2)
    for slot in (n + 1, n + 2, n + 3):
        await bench.push(desc(slot, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    banks = design_banks(bench)
    assert sorted(banks) == [(WRITING, n + 2), (COMPLETE, n + 1)], banks
    assert bench.model.queue_level == 1
    takes = list(bench.dut_takes)
    expiries = len(bench.dut_expiries)

    await bench.pause(PAUSE)
    assert len(bench.dut_expiries) > expiries, "the records did not expire again"
    assert design_banks(bench) == banks, design_banks(bench)
    assert bench.dut_takes == takes, bench.dut_takes
    assert not bench.dut_abandons, bench.dut_abandons
    assert bench.model.queue_level == 1

    for decision in await play(bench, [(DL, n + 1), (UL, n + 1)]):
        assert_served(decision, n + 1)
        assert decision.swap
    bench.release(n + 2)
    await bench.settle()
    await served_slot(bench, n + 2, push=False)
    await bench.settle()
    assert bench.model.queue_level == 0
    await served_slot(bench, n + 3, push=False)
    assert TAKE_DISCARDED not in outcomes(bench), outcomes(bench)
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    await bench.finish()


@cocotb.test()
async def expiry_after_reset_drops_nothing(dut):
    """Slots posted after the core reset, before any symbol, wait for the
    streams. Slot n is complete and slot n+1 is open and being written when
    the records expire with no symbol decision since the reset. Neither bank
    is dropped, and the rest of n+1 continues the open slot in its bank."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 30
    bench.hold(n + 1)
    await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=1))
    await bench.push(desc(n + 1, 0, 3))
    await bench.settle()
    banks = design_banks(bench)
    assert banks == [(COMPLETE, n), (WRITING, n + 1)], banks

    await bench.pause(PAUSE)
    assert bench.dut_expiries, "the records did not expire"
    assert design_banks(bench) == banks, design_banks(bench)
    assert not bench.dut_abandons, bench.dut_abandons

    await bench.push(desc(n + 1, 4, 7, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.dut_renews == [n, n + 1], bench.dut_renews
    starts = [(group, start) for slot, group, start in bench.tasks_seen if slot == n + 1]
    assert starts == [(0, False), (1, False), (2, False), (3, False), (4, True), (5, False),
                      (6, False), (7, False)], starts
    bench.release(n + 1)
    await bench.settle()
    for slot in (n, n + 1):
        for decision in await play(bench, [(DL, slot), (UL, slot)]):
            assert_served(decision, slot)
            assert decision.swap
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    await bench.finish()


@cocotb.test()
async def pause_discards_queued_descriptors(dut):
    """Descriptors of n+2 and n+3 are queued at the start of a pause, with
    CTRL.ENABLE clear, or set while the head waits for a bank. They are
    discarded at the head, the one of n+3 unchecked although its own mask is
    empty, each naming its slot in an abandon and none logging an error. A
    descriptor of n+4 pushed a few cycles around the expiry is discarded
    after them when it was queued before the expiry cycle, and is taken as
    usual after them otherwise."""
    placed = set()
    for enabled in (False, True):
        for offset in range(-3, 3):
            bench = await make_bench(dut, seed=50 + offset + 10 * enabled)
            await bench.set_slot_timeout(TIMEOUT)
            n = 100
            await bench.push(desc(n, 0, 3, eos=True, dl=2, ul=1))
            await bench.settle()
            await play(bench, [(DL, n), (UL, n)])
            if enabled:
                await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
            else:
                await bench.enable(False)
            await bench.push_all([desc(n + 2, 0, 1), desc(n + 2, 2, 3, eos=True, dl=1, ul=1),
                                  desc(n + 3, 0, 1, own=0)])
            await bench.settle()
            assert bench.model.queue_level == 3
            taken = len(bench.dut_takes)

            # The push of n+4 lands a few cycles either side of the expiry
            await bench.cycles(cycles_to_expiry(bench) + offset)
            await bench.push(desc(n + 4, 0, 3, eos=True, dl=1, ul=1))
            await bench.cycles(40)
            if not enabled:
                assert outcomes(bench)[taken:taken + 3] == [TAKE_DISCARDED] * 3, outcomes(bench)
                await bench.enable(True)
            await bench.settle()
            pushed = bench.pushes[-1][0]
            before = pushed < first_expiry(bench)
            placed.add(before)

            last = TAKE_DISCARDED if before else packed.TAKE_ACCEPTED
            assert outcomes(bench)[taken:] == [TAKE_DISCARDED] * 3 + [last], outcomes(bench)
            named = [n + 2, n + 2, n + 3] + ([n + 4] if before else [])
            assert bench.dut_abandons == named, bench.dut_abandons
            assert [state for state, _ in design_banks(bench)].count(FREE) == 1 + before
            if not before:
                await served_slot(bench, n + 4, push=False)
            assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
            assert bench.model.regs.counters["CNT_DESC_REJECT"] == 0
            await bench.finish()
    assert placed == {False, True}, "the pushes of n+4 missed one side of the expiry"


def enabled_from_expiry(bench, expiry):
    """Cycle in which the design saw the last CTRL.ENABLE write, counted from
    the expiry shown on abandon_o in cycle ``expiry``."""
    return bench.enable_cycles[-1][0] + 1 - expiry


@cocotb.test()
async def no_take_in_expiry_cycle(dut):
    """CTRL.ENABLE is set for a descriptor of slot n waiting at the head a few
    cycles either side of an expiry. An ordinary expiry, the first after the
    core reset, holds nothing: the descriptor is taken in the cycle in which
    the enable is set, the expiry cycle included. A descriptor of n again is
    then rejected as out of order when n was accepted in or after the expiry
    cycle, and begins n anew when n was accepted before it. The start of a
    pause, the first expiry after the symbols of slot m, holds the head for
    its cycle. A descriptor of m+1 is accepted when the enable comes before
    that cycle and discarded in the cycle after it otherwise, never taken in
    it."""
    ordinary = set()
    for offset in range(-3, 4):
        bench = await make_bench(dut, seed=70 + offset)
        await bench.set_slot_timeout(TIMEOUT // 4)
        await bench.enable(False)
        n = 12
        await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
        assert cycles_to_expiry(bench) > 8
        await bench.cycles(cycles_to_expiry(bench) + offset - 1)
        await bench.enable(True)
        await bench.settle()
        assert outcomes(bench) == [packed.TAKE_ACCEPTED], outcomes(bench)
        assert len(bench.dut_expiries) == 1 and not bench.dut_pause_starts, bench.dut_expiries
        enabled = enabled_from_expiry(bench, bench.dut_expiries[0])
        assert bench.take_cycles[0] - bench.dut_expiries[0] == enabled, (bench.take_cycles,
                                                                        bench.dut_expiries)
        ordinary.add(enabled)

        # The expiry forgets n only when n was accepted before its cycle
        await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
        assert len(bench.dut_expiries) == 1, bench.dut_expiries
        if enabled < 0:
            assert outcomes(bench)[-1] == packed.TAKE_ACCEPTED, outcomes(bench)
            assert bench.dut_renews == [n, n], bench.dut_renews
            assert not codes(bench), codes(bench)
        else:
            assert outcomes(bench)[-1] == packed.TAKE_SLOT_ORDER, outcomes(bench)
            assert codes(bench) == [ERR_DESC_REJECT], codes(bench)
        await served_slot(bench, n, push=False)
        await bench.finish()
    assert min(ordinary) < 0 and 0 in ordinary and max(ordinary) > 0, ordinary

    paused = set()
    for offset in range(-3, 4):
        bench = await make_bench(dut, seed=80 + offset)
        await bench.set_slot_timeout(TIMEOUT // 4)
        m = 40
        await served_slot(bench, m)
        await bench.enable(False)
        bench.hold(m + 1)
        await bench.push(desc(m + 1, 0, 0, eos=True, dl=1, ul=1))
        await bench.settle()
        assert cycles_to_expiry(bench) > 8
        await bench.cycles(cycles_to_expiry(bench) + offset - 1)
        await bench.enable(True)
        await bench.settle()
        assert len(bench.dut_pause_starts) == 1, bench.dut_pause_starts
        start = bench.dut_pause_starts[0]
        enabled = enabled_from_expiry(bench, start)
        taken = bench.take_cycles[-1] - start
        if enabled < 0:
            assert (outcomes(bench)[-1], taken) == (packed.TAKE_ACCEPTED, enabled), \
                (outcomes(bench), taken)
        else:
            assert (outcomes(bench)[-1], taken) == (TAKE_DISCARDED, 1), (outcomes(bench), taken)
        paused.add(enabled)

        # The start of the pause ended m+1, whether accepted or queued
        assert bench.dut_abandons == [m + 1], bench.dut_abandons
        assert [state for state, _ in design_banks(bench)] == [FREE, FREE]
        await served_slot(bench, m + 2)
        assert not codes(bench), codes(bench)
        await bench.finish()
    assert min(paused) < 0 and 0 in paused and max(paused) > 0, paused


@cocotb.test()
async def forget_on_push(dut):
    """abandon_o names a pushed slot to be forgotten one cycle after the push
    when neither stream has started that slot or a later one, whether the
    descriptor is then accepted or rejected, and never for a slot that a
    stream has started or passed."""
    bench = await make_bench(dut)
    n = 70
    await served_slot(bench, n)
    await bench.settle()
    await bench.push_all([desc(n + 2, 0, 3, eos=True, dl=1, ul=1), desc(n, 4, 5),
                          desc(n - 1, 0, 1)])
    await bench.settle()
    decision = (await play(bench, [(DL, n + 1)]))[0]
    assert decision.late
    await bench.settle()
    await bench.push_all([desc(n + 1, 0, 1, eos=True), desc(n + 3, 0, 1, eos=True, dl=1, ul=1),
                          desc(n + 3, 2, 3, own=0)])
    await bench.settle()
    forgotten = set(bench.dut_forgets)
    seen = [(slot, (cycle + 1, slot) in forgotten) for cycle, slot, _ in bench.pushes]
    assert seen == [(n, True), (n + 2, True), (n, False), (n - 1, False), (n + 1, False),
                    (n + 3, True), (n + 3, True)], seen
    assert [slot for _, slot in bench.dut_forgets] == [n, n + 2, n + 3, n + 3], bench.dut_forgets
    await bench.finish()


@cocotb.test()
async def pause_abandon_after_discard(dut):
    """At the start of a pause the bank of slot n+1 is being written, with its
    first task waiting in dispatch, while n+2 and n+3 wait in the queue. The
    first cycle after the expiry discards n+2, so the abandon of the dropped
    bank waits for a later cycle. Each of the three slots is named once, and
    no task of n+1 leaves."""
    bench = await make_bench(dut)
    bench.ordered_abandons = False
    await bench.set_slot_timeout(TIMEOUT)
    n = 140
    await served_slot(bench, n)
    bench.task_ready_rate = 0.0
    await bench.push_all([desc(n + 1, 0, 3, eos=True, dl=1, ul=1),
                          desc(n + 2, 0, 3, eos=True, dl=1, ul=1),
                          desc(n + 3, 0, 3, eos=True, dl=1, ul=1)])
    await bench.cycles(40)
    assert bench.model.queue_level == 2
    assert WRITING in [state for state, _ in design_banks(bench)]
    await bench.cycles(PAUSE)
    bench.task_ready_rate = 0.8
    await bench.settle()
    assert outcomes(bench)[-2:] == [TAKE_DISCARDED] * 2, outcomes(bench)
    assert bench.dut_abandons[0] == n + 2, bench.dut_abandons
    assert sorted(bench.dut_abandons) == [n + 1, n + 2, n + 3], bench.dut_abandons
    assert not [slot for slot, _, _ in bench.tasks_seen if slot == n + 1]
    assert [state for state, _ in design_banks(bench)] == [FREE, FREE]
    await served_slot(bench, n + 4)
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    await bench.finish()


@cocotb.test()
async def pause_discards_open_slot_descriptor(dut):
    """Slot n+1 is open and being written at the start of a pause, and a
    further descriptor of it waits in the queue with CTRL.ENABLE clear. The
    bank is abandoned and the descriptor discarded, and each names n+1."""
    bench = await make_bench(dut)
    await bench.set_slot_timeout(TIMEOUT)
    n = 180
    await served_slot(bench, n)
    bench.task_ready_rate = 0.0
    await bench.push(desc(n + 1, 0, 3))
    await bench.cycles(20)
    await bench.enable(False)
    await bench.push(desc(n + 1, 4, 7, eos=True, dl=1, ul=1))
    await bench.cycles(20)
    assert bench.model.queue_level == 1
    await bench.cycles(PAUSE)
    bench.task_ready_rate = 0.8
    await bench.settle()
    assert outcomes(bench)[-1] == TAKE_DISCARDED, outcomes(bench)
    assert bench.dut_abandons == [n + 1, n + 1], bench.dut_abandons
    assert [state for state, _ in design_banks(bench)] == [FREE, FREE]
    assert not [slot for slot, _, _ in bench.tasks_seen if slot == n + 1]
    await bench.enable(True)
    await served_slot(bench, n + 1)
    assert not bench.model.regs.log, [str(event) for event in bench.model.regs.log]
    await bench.finish()


async def together(bench, slot):
    """One downlink and one uplink symbol of the slot asked for at once, so
    that their decisions come in consecutive cycles."""
    tasks = [cocotb.start_soon(bench.symbol(direction, slot, length=4))
             for direction in (DL, UL)]
    decisions = [await task for task in tasks]
    assert bench.decision_cycles[-1] - bench.decision_cycles[-2] == 1, bench.decision_cycles
    return decisions


@cocotb.test()
async def short_slot_timeout(dut):
    """With SLOT_TIMEOUT at 1 or 2 the records expire in every cycle, or in
    every other cycle, that has no symbol decision. Each slot is posted with
    two descriptors after the symbols of the slot before, and its downlink
    and uplink symbols are asked for together, so that their decisions are
    one cycle apart and find the records. Every descriptor is accepted as it
    reaches the head, after the same time from its push, in the cycle of an
    ordinary expiry or not, and every slot swaps in on both streams. The
    start of a pause after each slot still ends the queued descriptors.
    Queued with CTRL.ENABLE clear, or at the head waiting for a bank behind
    a slot posted ahead, they are discarded unchecked and name their slots,
    the bank posted ahead is released, and the slot posted next is served."""
    for timeout in (1, 2):
        bench = await make_bench(dut, seed=90 + timeout, slot_timeout=timeout)
        bench.task_ready_rate = 1.0
        n = 150
        played = 0
        for slot in range(n, n + 6):
            # Alternate slots are posted one cycle later, against the expiries.
            # The model takes a descriptor at its push, so the second one waits
            # until expiries have forgotten the first in the design as well.
            await bench.cycles(slot % 2)
            await bench.push(desc(slot, 0, 1))
            await bench.settle()
            await bench.push(desc(slot, 2, 3, eos=True, dl=1, ul=1))
            await bench.settle()
            for decision in await together(bench, slot):
                assert_served(decision, slot % 256)
                assert decision.swap
            played += 1
        await bench.settle()
        assert outcomes(bench) == [packed.TAKE_ACCEPTED] * 12, outcomes(bench)
        latency = {take - push for (push, _, _), take in zip(bench.pushes, bench.take_cycles)}
        assert len(latency) == 1 and min(latency) <= 4, latency
        in_expiry = [take in bench.dut_expiries for take in bench.take_cycles]
        if timeout == 1:
            assert all(in_expiry), in_expiry
        else:
            assert any(in_expiry) and not all(in_expiry), in_expiry
        assert len(bench.dut_pause_starts) == played, bench.dut_pause_starts

        # Queued with CTRL.ENABLE clear, one of them with an empty own mask
        u = n + 6
        await bench.push(desc(u, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
        await bench.enable(False)
        await bench.push_all([desc(u + 1, 0, 1), desc(u + 1, 2, 3, eos=True, dl=1, ul=1),
                              desc(u + 2, 0, 1, own=0)])
        await bench.settle()
        assert bench.model.queue_level == 3
        taken = len(bench.dut_takes)
        for decision in await together(bench, u):
            assert_served(decision, u)
        await bench.settle()
        assert outcomes(bench)[taken:] == [TAKE_DISCARDED] * 3, outcomes(bench)
        assert bench.dut_abandons == [u + 1, u + 1, u + 2], bench.dut_abandons
        assert bench.model.queue_level == 0
        await bench.enable(True)

        # At the head behind a slot posted ahead
        v = u + 3
        for slot in (v, v + 1, v + 2):
            await bench.push(desc(slot, 0, 3, eos=True, dl=1, ul=1))
            await bench.settle()
        assert sorted(design_banks(bench)) == [(COMPLETE, v), (COMPLETE, v + 1)], \
            design_banks(bench)
        assert bench.model.queue_level == 1
        taken = len(bench.dut_takes)
        for decision in await together(bench, v):
            assert_served(decision, v)
            assert decision.swap
        await bench.settle()
        assert outcomes(bench)[taken:] == [TAKE_DISCARDED], outcomes(bench)
        assert bench.dut_abandons == [u + 1, u + 1, u + 2, v + 2], bench.dut_abandons
        assert [state for state, _ in design_banks(bench)] == [FREE, FREE]

        await bench.push(desc(v + 2, 0, 3, eos=True, dl=1, ul=1))
        await bench.settle()
        for decision in await together(bench, v + 2):
            assert_served(decision, v + 2)
            assert decision.swap
        assert not codes(bench), codes(bench)
        assert bench.model.regs.counters["CNT_DESC_REJECT"] == 0
        await bench.finish()


# ----------------------------------------------------------------------------
# Late slot finished on a count of zero
# ----------------------------------------------------------------------------

@cocotb.test()
async def zero_count_late_slot_joined(dut):
    """Slot n+1 has counts 0 and 0, and its bank is released once complete. One
    stream declares it late, and the other joins the late slot that it finished
    on a count of zero, so all three symbols leave as zeros with SYMBOL_COUNT,
    with or without slot n as fallback, and with either stream first."""
    for first in (UL, DL):
        for with_fallback in (True, False):
            bench = await make_bench(dut, seed=first + 2 * with_fallback)
            n = 90
            if with_fallback:
                await served_slot(bench, n)
            await bench.push(desc(n + 1, 0, 3, eos=True, dl=0, ul=0))
            await bench.settle()
            assert bench.model.slot(n + 1).bank is None
            second = DL if first == UL else UL
            decisions = await play(bench, [(first, n + 1), (second, n + 1), (second, n + 1)])
            assert decisions[0].late
            for decision in decisions:
                assert decision.zero and decision.excess, decision
            await bench.settle()
            codes = [event.code for event in bench.model.regs.log]
            assert codes == [ERR_LATE_JOB] + [ERR_SYMBOL_COUNT] * 3, codes
            await bench.finish()


@cocotb.test()
async def zero_count_later_slot_joined(dut):
    """Slots s+1 and s+2 have counts 0 and 0, and their banks are released at
    once, so each stream remembers s+2. One stream declares s+1 late, and the
    other joins it having passed it, so every symbol of s+1 leaves as zeros
    with SYMBOL_COUNT, with either stream first."""
    for first in (DL, UL):
        bench = await make_bench(dut, seed=first)
        s = 110
        await served_slot(bench, s)
        for slot in (s + 1, s + 2):
            await bench.push(desc(slot, 0, 3, eos=True, dl=0, ul=0))
            await bench.settle()
            assert bench.model.slot(slot).bank is None
        second = DL if first == UL else UL
        decisions = await play(bench, [(first, s + 1), (second, s + 1), (second, s + 1)])
        assert decisions[0].late and not decisions[1].late
        for decision in decisions:
            assert decision.zero and decision.excess, decision
        await bench.settle()
        assert codes(bench) == [ERR_LATE_JOB] + [ERR_SYMBOL_COUNT] * 3, codes(bench)
        await bench.finish()


@cocotb.test()
async def zero_count_learned_after_declaration(dut):
    """One stream declares s+1 late. Slot s+2 then has counts 0 and 0 and is
    released at once, so the other stream remembers it only after the
    declaration and can still be behind s+1. Its symbol of s+1 is served from
    the fallback slot s, and its symbol of s+2 leaves as zeros."""
    for first in (DL, UL):
        bench = await make_bench(dut, seed=4 + first)
        s = 180
        await served_slot(bench, s)
        second = DL if first == UL else UL
        decision = (await play(bench, [(first, s + 1)]))[0]
        assert decision.late and decision.serving_slot == s, decision
        await bench.push(desc(s + 2, 0, 3, eos=True, dl=0, ul=0))
        await bench.settle()
        assert bench.model.slot(s + 2).bank is None
        assert bench.model.streams[second].zero_slot == s + 2
        decisions = await play(bench, [(second, s + 1), (second, s + 2)])
        assert not decisions[0].late and not decisions[0].excess, decisions[0]
        assert decisions[0].serving_slot == s, decisions[0]
        assert decisions[1].zero and decisions[1].excess, decisions[1]
        await bench.settle()
        assert codes(bench) == [ERR_LATE_JOB, ERR_LATE_JOB, ERR_SYMBOL_COUNT], codes(bench)
        await bench.finish()


# ----------------------------------------------------------------------------
# Calibration commit binding
# ----------------------------------------------------------------------------

def cal_status(bench):
    status = packed.SEQ_STATUS.unpack(bench.dut.status_o.value)
    return status["cal_count"], status["dl_cal_count"], status["ul_cal_count"]


def cal_tasks(bench, slot):
    """(take, row, enable, count) of every task of a slot seen by the bench."""
    return [(cal["take"], cal["row"], cal["enable"], cal["count"])
            for task_slot, _, cal in bench.cal_seen if task_slot == slot]


@cocotb.test()
async def cal_commit_before_bank(dut):
    """A commit written before slot 1 is taken with its first task, and slot 2
    keeps the binding without a take."""
    bench = await make_bench(dut)
    bench.commit(enable=True)
    await bench.push_all([desc(1, 0, 3), desc(1, 4, 6, eos=True, dl=1, ul=1)])
    await bench.settle()
    assert cal_tasks(bench, 1) == [(1, 1, 1, 1)] + [(0, 1, 1, 1)] * 6
    assert cal_status(bench) == (1, 0, 0)

    await bench.push(desc(2, 0, 2, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, 2) == [(0, 1, 1, 1)] * 3
    await play(bench, [(DL, 1), (UL, 1)])
    await bench.settle()
    assert cal_status(bench) == (1, 1, 1)

    # Slot 3 waits for the bank of slot 1, and the commit with it. That bank
    # is released as the downlink moves on, so the uplink has no bank in force.
    bench.commit(enable=False)
    await bench.push(desc(3, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, 3) == []
    await play(bench, [(DL, 2)])
    await bench.settle()
    assert cal_tasks(bench, 3) == [(1, 0, 0, 2), (0, 0, 0, 2)]
    await play(bench, [(DL, 3)])
    await bench.settle()
    assert cal_status(bench) == (2, 2, 0)
    await bench.finish()


@cocotb.test()
async def cal_commit_mid_bank(dut):
    """A commit written while slot 4 is being written waits for the bank of
    slot 5, across the later descriptors of slot 4."""
    bench = await make_bench(dut)
    bench.hold(4)
    await bench.push(desc(4, 0, 3))
    await bench.settle()
    bench.commit(enable=True)
    await bench.push(desc(4, 4, 7, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, 4) == [(0, 0, 0, 0)] * 8
    assert cal_status(bench) == (0, 0, 0)

    await bench.push(desc(5, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, 5) == [(1, 1, 1, 1), (0, 1, 1, 1)]
    bench.release(4)
    await bench.settle()
    decisions = await play(bench, [(DL, 4), (UL, 4), (DL, 5)])
    for decision in decisions[:2]:
        assert_served(decision, 4)
    await bench.settle()
    assert cal_status(bench) == (1, 1, 0)
    await bench.finish()


@cocotb.test()
async def cal_slot_reused(dut):
    """Slot 20 comes back after the streams jump far behind, and its new bank
    takes the commit although the slot number is the same."""
    bench = await make_bench(dut)
    await bench.push(desc(20, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    await play(bench, [(DL, 20), (UL, 20)])
    await bench.push(desc(100, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    await play(bench, [(DL, 100), (UL, 100)])

    # 90 slots behind is outside the window, so slot 100 is forgotten
    decisions = await play(bench, [(DL, 10), (UL, 10)])
    assert decisions[0].late
    await bench.settle()
    bench.commit(enable=True)
    await bench.push(desc(20, 0, 2, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.slot(20).bank is not None, "slot 20 was not accepted again"
    assert cal_tasks(bench, 20) == [(0, 0, 0, 0)] * 2 + [(1, 1, 1, 1)] + [(0, 1, 1, 1)] * 2
    await served_slot(bench, 20, push=False)
    await bench.settle()
    assert cal_status(bench) == (1, 1, 1)
    await bench.finish()


@cocotb.test()
async def cal_order_restart(dut):
    """The streams jump 70 slots back, the last accepted slot is forgotten, and
    the first descriptor after it restarts the order and takes the commit."""
    bench = await make_bench(dut)
    await bench.push(desc(5, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    await play(bench, [(DL, 5), (UL, 5)])
    decisions = await play(bench, [(DL, 191), (UL, 191)])
    assert decisions[0].late
    assert bench.model.previous_slot is None
    await bench.settle()
    bench.commit(enable=False)
    await bench.push(desc(192, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, 192) == [(1, 1, 0, 1)] + [(0, 1, 0, 1)] * 3
    await served_slot(bench, 192, push=False)
    await bench.settle()
    assert cal_status(bench) == (1, 1, 1)
    await bench.finish()


@cocotb.test()
async def cal_abandoned_bank_reassigned(dut):
    """Slot n + 1 takes a commit and is abandoned behind both streams. Its bank
    goes to slot n + 3 at once and takes a second commit there, and slot n + 4
    keeps that binding."""
    bench = await make_bench(dut)
    n = 40
    await bench.push(desc(n, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    await play(bench, [(DL, n), (UL, n)])
    bench.hold(n + 1)
    bench.commit(enable=True)
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    bank = bench.model.slot(n + 1).bank
    assert cal_tasks(bench, n + 1) == [(1, 1, 1, 1)] + [(0, 1, 1, 1)] * 3

    decisions = await play(bench, [(DL, n + 2), (UL, n + 2)])
    assert decisions[0].late
    await bench.settle()
    assert bench.model.slot(n + 1).bank is None
    assert cal_status(bench) == (1, 0, 0)

    bench.commit(enable=False)
    await bench.push(desc(n + 3, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.slot(n + 3).bank == bank
    assert cal_tasks(bench, n + 3) == [(1, 0, 0, 2), (0, 0, 0, 2)]
    await served_slot(bench, n + 3, push=False)
    await bench.settle()
    assert cal_status(bench) == (2, 2, 2)

    await bench.push(desc(n + 4, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.model.slot(n + 4).bank == 1 - bank
    assert cal_tasks(bench, n + 4) == [(0, 0, 0, 2)] * 2
    await bench.finish()


@cocotb.test()
async def cal_take_withdrawn(dut):
    """The first task of slot n carries the take but waits in dispatch when n is
    declared late. The take moves to the first task of slot n + 1."""
    bench = await make_bench(dut, task_ready=0.0)
    n = 60
    bench.commit(enable=True)
    await bench.push(desc(n, 0, 7, eos=True, dl=1, ul=1))
    await bench.cycles(40)
    decision = (await play(bench, [(DL, n)], settle_each=False))[0]
    assert decision.late and decision.zero

    bench.task_ready_rate = 0.9
    await bench.settle()
    assert cal_tasks(bench, n) == []
    assert cal_status(bench) == (1, 0, 0)
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, n + 1) == [(1, 1, 1, 1)] + [(0, 1, 1, 1)] * 3
    await bench.finish()


@cocotb.test()
async def cal_withdrawn_without_take(dut):
    """The first task of slot n carries no take and waits in dispatch when n is
    declared late. Nothing is passed on, so slot n + 1 takes nothing either."""
    bench = await make_bench(dut, task_ready=0.0)
    n = 60
    await bench.push(desc(n, 0, 7, eos=True, dl=1, ul=1))
    await bench.cycles(40)
    decision = (await play(bench, [(DL, n)], settle_each=False))[0]
    assert decision.late and decision.zero

    bench.task_ready_rate = 0.9
    await bench.settle()
    assert cal_tasks(bench, n) == []
    await bench.push(desc(n + 1, 0, 3, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, n + 1) == [(0, 0, 0, 0)] * 4
    assert cal_status(bench) == (0, 0, 0)
    await bench.finish()


@cocotb.test()
async def cal_reset_with_commit(dut):
    """A core reset with a commit pending clears the count, row and enable, and
    the first slot after it takes nothing."""
    bench = await make_bench(dut)
    bench.commit(enable=True)
    await bench.push(desc(1, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    await play(bench, [(DL, 1), (UL, 1)])
    await bench.settle()
    assert cal_status(bench) == (1, 1, 1)

    bench.commit(enable=False)
    await bench.reset(offset_ps=bench.rng.randint(1, 2700))
    await bench.enable(True)
    await bench.settle()
    assert cal_status(bench) == (0, 0, 0)
    await bench.push(desc(9, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, 9) == [(0, 0, 0, 0)] * 2

    bench.commit(enable=True)
    await bench.push(desc(10, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert cal_tasks(bench, 10) == [(1, 1, 1, 1), (0, 1, 1, 1)]
    decisions = await play(bench, [(DL, 9), (UL, 9), (DL, 10)])
    for decision, slot in zip(decisions, (9, 9, 10)):
        assert_served(decision, slot)
    await bench.settle()
    assert cal_status(bench) == (1, 1, 0)
    await bench.finish()


# ----------------------------------------------------------------------------
# Random sequences
# ----------------------------------------------------------------------------

def random_slot(rng, slot, num_group, num_layer, allow_reject):
    """Descriptors of one slot, with a rejected one now and then."""
    dl = rng.choice([0, 1, 2, 2, 3])
    ul = rng.choice([0, 1, 2, 2, 3])
    pieces = rng.randint(1, 3)
    bounds = sorted(rng.sample(range(1, num_group), pieces - 1)) if pieces > 1 else []
    edges = [0] + bounds + [rng.randint(max(bounds + [0]), num_group - 1) + 1]
    descriptors = []
    for index in range(pieces):
        first, last = edges[index], edges[index + 1] - 1
        if last < first:
            continue
        users = rng.randint(1, (1 << num_layer) - 1)
        lanes = rng.sample(range(16), 16)
        descriptors.append(desc(slot, first, last, own=users, lanes=lanes))
        if allow_reject and index > 0 and rng.random() < 0.3:
            bad = descriptors[-1].copy()
            choice = rng.randint(0, 3)
            if choice == 0:
                bad.own_mask = 0
            elif choice == 3:
                bad.null_mask = rng.randint(1, 255)
            elif choice == 1:
                bad.first_group, bad.last_group = bad.last_group, bad.first_group
                if bad.first_group == bad.last_group:
                    bad.own_mask = 0
            else:
                bad.own_mask |= 0b11
                bad.layer_map[1] = bad.layer_map[0]
            descriptors.insert(-1, bad)
    descriptors[-1] = descriptors[-1].copy(end_of_slot=True, num_dl_symbols=dl, num_ul_symbols=ul)
    return descriptors, dl, ul


@cocotb.test()
async def random_sequences(dut):
    seed = int(os.environ.get("IVM_SEQ_SEED", "7"))
    for run in range(4):
        rng = random.Random(seed * 100 + run)
        bench = await make_bench(dut, seed=seed * 100 + run, task_ready=rng.choice([0.5, 0.9]))
        commit_rng = random.Random(seed * 100 + run + 5000)
        sizes = preset_sizes(dut)
        slot = rng.randint(0, 255)
        dl_queue, ul_queue = [], []
        next_pushed = slot
        for step in range(20):
            # keep two slots of descriptors ahead of the streams
            while slot_later(slot + 3, next_pushed):
                descriptors, dl, ul = random_slot(rng, next_pushed, sizes["num_group"],
                                                  sizes["num_layer"], allow_reject=True)
                if rng.random() < 0.15:
                    bench.hold(next_pushed)
                await bench.push_all(descriptors)
                dl_queue += [next_pushed] * (dl + (1 if dl and rng.random() < 0.1 else 0))
                ul_queue += [next_pushed] * (ul + (1 if ul and rng.random() < 0.1 else 0))
                next_pushed = (next_pushed + 1) % 256

            # one slot of air time: downlink ahead, uplink behind, some stale symbols
            events = []
            while dl_queue and dl_queue[0] == slot:
                events.append((DL, dl_queue.pop(0)))
            while ul_queue and ul_queue[0] == (slot - 1) % 256:
                events.append((UL, ul_queue.pop(0)))
            stale = []
            direction = rng.choice([DL, UL])
            current = bench.model.streams[direction].slot
            if rng.random() < 0.2 and current is not None:
                stale = [(direction, (current - 1) % 256)]
            rng.shuffle(events)
            events = stale + events
            decisions = await play(bench, events)
            for decision in decisions:
                if decision.late:
                    bench.release(decision.slot)
            slot = (slot + 1) % 256

            # A commit is written only while the sequencer is quiet, so that the
            # bank it binds to does not depend on its latency
            if commit_rng.random() < 0.3 and not bench.cal_drive["commit"]:
                await bench.settle()
                bench.commit(commit_rng.random() < 0.5)
        await bench.finish()
        bench.log.info("run %d: %s", run, bench.model.regs.counters)


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["rejections", "closing_by_later_slot", "queue_full", "dddsu_frame", "overlapping_streams",
         "late_slot_then_on_time", "late_slot_bookkeeping", "fallback_after_downlink_only_slot",
         "slot_without_symbols", "stale_and_excess_symbols", "zero_count_symbol_after_release",
         "zero_count_older_slot", "record_window", "skipped_slot_abandoned", "normal_swap",
         "late_slot_holds_fallback", "far_jump_before_late_slot", "idle_uplink_ages_out",
         "descriptor_gap_ages_out", "reset_mid_traffic", "late_slot_withdraws_task",
         "cal_commit_before_bank", "cal_commit_mid_bank", "cal_slot_reused", "cal_order_restart",
         "cal_abandoned_bank_reassigned", "cal_take_withdrawn", "cal_withdrawn_without_take",
         "cal_reset_with_commit", "pause_192_expires", "pause_far_behind_expires",
         "pause_65_to_127_expires", "expiry_keeps_unstarted_bank", "expiry_with_open_slot",
         "expiry_boundary", "no_expiry", "zero_count_late_slot_joined", "pause_with_open_slot",
         "drop_writing_bank", "drop_races_decision", "drop_complete_bank", "started_bank_kept",
         "drop_while_head_waits", "drop_while_dispatch_waits",
         "late_slot_while_head_waits", "renew_after_abandon",
         "zero_count_later_slot_joined", "zero_count_learned_after_declaration",
         "held_by_started_bank",
         "expiry_keeps_bank_posted_ahead", "expiry_drops_bank_64_behind",
         "open_slot_begun_again", "pause_start_drops_unstarted_banks",
         "second_expiry_drops_nothing", "expiry_after_reset_drops_nothing",
         "pause_discards_queued_descriptors", "no_take_in_expiry_cycle", "forget_on_push",
         "pause_abandon_after_discard", "pause_discards_open_slot_descriptor",
         "short_slot_timeout"]

KNOWN_ISSUES = {}


def sources():
    rtl = DV.parent / "rtl"
    files = ["ivm_pkg.sv", "ivm_fifo.sv", "ivm_ram_pkg.sv", "ivm_ram_1rw.sv", "ivm_ram_1r1w.sv", "ivm_sync.sv"]
    files += sorted(path.name for path in rtl.glob("ivm_job_seq*.sv"))
    return files


def run_case(case, preset, seed=7):
    from common import runner
    os.environ["IVM_NUM_LAYER"] = "16" if preset == "full" else "4"
    os.environ["IVM_SEQ_SEED"] = str(seed)
    runner.run("ivm_job_seq", "test_job_seq", sources(), preset=preset,
               build_name=f"vseq_job_seq_{preset}", testcase=case)


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_job_seq_layout(case):
    run_case(case, "layout")


# Random descriptors carry null masks now and then
@pytest.mark.parametrize("seed", [7, 3])
def test_job_seq_random_layout(seed):
    run_case("random_sequences", "layout", seed)


@pytest.mark.parametrize("case", ["rejections", "dddsu_frame",
                                  "late_slot_then_on_time"])
def test_job_seq_full(case):
    run_case(case, "full")


def test_job_seq_random_full():
    run_case("random_sequences", "full", 11)
