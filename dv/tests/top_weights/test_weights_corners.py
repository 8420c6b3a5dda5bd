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

from common import regmap, runner  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from model import memory_image as image  # noqa: E402
from model import numerics as num  # noqa: E402
from weights_bench import (MAX_WRITE_BURSTS, OKAY, PAGE, PIVOT_FLOOR, SLVERR,  # noqa: E402
                           STATUS_BASE, Job, ScoreboardError, WeightsBench, gate_after,
                           hold_channels, plans_lib, preset, wait_cycles_until)

# The ring starts on a 4 KB boundary, so no burst below is cut by a page
RING_BASE   = 0x2_0000_0000

QUEUE_DEPTH = 16
MAX_HELD    = 32
DEST_BASE   = 0x1_0000_0000

# AXI_STATUS bits
SLOT_BUSY      = 1 << 5
STATUS_PENDING = 1 << 6

# Write latency that keeps a status record outstanding while the test reads
SLOW_RESPONSE  = 1500

# 0x3FFF x 2^18 lies just below 2^32. Its bit length is even, so a real lane
# at the power limit rounds to 2048 and is written as 2047.
EVEN_POWER_LIMIT = 0x3FFF
WEIGHT_MAX       = (1 << (num.WEIGHT_W - 1)) - 1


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


def ring_reads(bench, first, last):
    """Ring entries from ``first`` to ``last`` that have been read."""
    low, high = bench.ring_address(first), bench.ring_address(last + 1)
    return sorted({(address - bench.ring_base) // 64 for _, address, _ in bench.memory.reads
                   if low <= address < high})


@cocotb.test()
async def ring_stops_at_prod(dut):
    """RING_SIZE 64, RING_CONS 0 and RING_PROD 1, with descriptors of an older
    pass left in entries 1 to 3. The first read burst takes entry 0 alone, and
    no entry from RING_PROD on is read until the doorbell passes it. The
    doorbell then moves to 3, and the next burst reads entries 1 and 2."""
    bench = WeightsBench(dut, seed=95, preset=preset(), latency=(20, 60), stall=0.0,
                         model=True)
    await bench.start(RING_BASE, ring_size=64, status_base=STATUS_BASE, status_size=8)
    env = bench.env
    checker = env.checker
    layers = bench.num_layer
    for index in range(1, 4):
        stale = Descriptor(slot=33, first_group=index, last_group=index, own_mask=1,
                           end_of_slot=index == 3, dest_addr=bench.allocate(1))
        bench.memory.write(bench.ring_address(index), image.ring_entry(stale))
    jobs = [bench.job(32, 0, 1, layers, end_of_slot=False),
            bench.job(32, 2, 3, layers, end_of_slot=False),
            bench.job(32, 4, 5, max(1, layers // 2))]

    # Entry 0 alone
    bench.queue(jobs[:1], chan=False)
    await bench.fill_ring()
    await bench.wait_fetched()
    await env.core_cycles(2000)
    bursts = [(address, length) for _, address, length in checker.ar_log]
    assert bursts == [(RING_BASE, 0)], f"read bursts {bursts} with RING_PROD 1"
    assert ring_reads(bench, 1, 3) == [], f"entries {ring_reads(bench, 1, 3)} read"
    assert await env.read("RING_CONS") == 1

    # Entries 1 and 2, with entry 3 still stale
    bench.queue(jobs[1:], chan=False)
    await bench.fill_ring()
    await bench.wait_fetched()
    await env.core_cycles(2000)
    bursts = [(address, length) for _, address, length in checker.ar_log]
    assert bursts == [(RING_BASE, 0), (bench.ring_address(1), 1)], \
        f"read bursts {bursts} with RING_PROD 3"
    for job in jobs:
        bench.send_groups(job)
    bench.computed(32)
    await check_all(bench)
    assert ring_reads(bench, 3, 3) == [], "stale entry 3 read"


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
# Hold, status order and registers
# ----------------------------------------------------------------------------

def status_entries(bench):
    """(n, slot, status, ring index) of every status record written, in write order."""
    entries = []
    for _, _, data in bench.status_writes():
        record, number, _, _ = image.parse_status(data)
        entries.append((number, record.slot, record.status, record.ring_index))
    return entries


def bursts_in(checker, first, last):
    return [(address, length + 1) for _, address, length in checker.aw_log
            if first <= address < last]


@cocotb.test()
async def held_until_started(dut):
    """Write responses are held, so the write-out stops at eight bursts: the
    records of groups 0 to 6 and the first burst of group 7, whose record is
    split at a 4 KB boundary. A descriptor stays held only until the write-out
    of its last group has started, so descriptors 0 to 7 are released with
    every response still held, and fetching pauses with descriptors 8 to 39
    held."""
    bench = WeightsBench(dut, seed=96, preset=preset(), latency=(20, 60), stall=0.0,
                         model=True)
    await bench.start(RING_BASE, ring_size=64, status_base=STATUS_BASE, status_size=8)
    env = bench.env
    checker = env.checker
    size = bench.image.record_size
    assert size <= 16 * 64, "a record of more than one burst leaves no room for this case"
    response = bench.memory.write_if.b_channel.channel
    hold_channels([response], True)

    # One group per descriptor, each record at a page start except the split one
    split = MAX_WRITE_BURSTS - 1
    count = MAX_WRITE_BURSTS + MAX_HELD + 8
    jobs = []
    for group in range(count):
        page = DEST_BASE + PAGE * (group + (group > split))
        bench.dest = page + PAGE - size // 2 if group == split else page
        jobs.append(bench.job(20, group, group, bench.num_layer, end_of_slot=group == count - 1))
    bench.queue(jobs)
    await bench.fill_ring()

    cons = await settled_cons(bench)
    split_base = DEST_BASE + PAGE * (split + 1) - size // 2
    want = [(DEST_BASE + PAGE * group, size // 64) for group in range(split)]
    want.append((split_base, size // 128))
    seen = bursts_in(checker, DEST_BASE, DEST_BASE + PAGE * (count + 1))
    assert seen == want, f"write bursts {seen} with the responses held, expected {want}"
    assert cons == MAX_WRITE_BURSTS + MAX_HELD, \
        f"RING_CONS {cons} with descriptors 0 to 7 started, expected {MAX_WRITE_BURSTS + MAX_HELD}"
    assert entries_read(bench) == cons, f"{entries_read(bench)} entries read, RING_CONS {cons}"

    hold_channels([response], False)
    bench.computed(20)
    await check_all(bench)


@cocotb.test()
async def status_ready_together(dut):
    """The status record of slot 50 is kept outstanding by a long write latency.
    A descriptor read fails while the record writes of slot 51 are still
    unanswered, and those are answered only afterwards, so the fetch-failure
    record and the slot record of slot 51 both wait for the response of slot
    50. The slot record must be issued first, although the fetch failure came
    first."""
    bench = WeightsBench(dut, seed=97, preset=preset(), latency=(20, 40), stall=0.0,
                         model=True)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=8)
    env = bench.env
    checker = env.checker
    layers = bench.num_layer
    delay = bench.memory.write_if.b_channel
    status_area = (STATUS_BASE, STATUS_BASE + 64 * 8)
    first = bench.job(50, 0, 0, layers)
    second = bench.job(51, 0, 0, layers)
    bench.queue([first, second], chan=False)
    await bench.fill_ring()
    await bench.wait_fetched()

    # Slot 51 is written while the responses of slot 50 are on their way
    spans = {}
    for job in (first, second):
        address, data = bench.image.records[(job.slot, 0)]
        spans[job.slot] = (address, address + len(data))
    delay.latency = (SLOW_RESPONSE, SLOW_RESPONSE)
    limit = [1 << 30]
    delay.channel.set_pause_generator(gate_after(checker.b_log, limit))
    for job in (first, second):
        bench.send_groups(job)
        bench.computed(job.slot)
    lines = set(range(*spans[51], 64))
    await wait_cycles_until(env, lambda: lines <= bench.memory.written_lines(), 20000,
                            "record of slot 51 not written")
    assert not checker.b_log, "slot 50 answered before slot 51 was written"

    # Only the responses of slot 50 pass, then its status record is issued
    limit[0] = len(bursts_in(checker, *spans[50]))
    await wait_cycles_until(env, lambda: len(checker.b_log) >= limit[0], 2 * SLOW_RESPONSE,
                            "responses of slot 50 not taken")
    await wait_cycles_until(env, lambda: bursts_in(checker, *status_area), 2000,
                            "status record of slot 50 not issued")

    # The fetch failure comes ahead of the responses of slot 51
    lost = bench.job(52, 0, 0, layers)
    lost.fetch_fails = True
    bench.image.forget_group(52, 0)
    index = bench.prod
    fault = bench.memory.fail_read(bench.ring_address(index), bench.ring_address(index) + 63)
    bench.queue([lost], chan=False)
    await bench.fill_ring()
    await wait_cycles_until(env, lambda: fault.hits and checker.read_bursts == 0, 2000,
                            "failing entry not read")
    await env.core_cycles(300)
    assert len(bursts_in(checker, *status_area)) == 1, \
        "a second status record issued while the first is outstanding"
    assert len(checker.b_log) == limit[0], "slot 51 answered before the fetch failure"
    bench.ring.fetch_failed(index, SLVERR)
    delay.channel.set_pause_generator(None)
    delay.channel.pause = False

    await check_all(bench)
    order = [(slot, status) for _, slot, status, _ in status_entries(bench)]
    assert order == [(50, image.STATUS_OK), (51, image.STATUS_OK),
                     (0, image.STATUS_FETCH_FAILED)], f"status records (slot, status) {order}"


@cocotb.test()
async def fetch_failure_keeps_banks(dut):
    """Both banks are held by slots whose estimates are withheld, and slot 12
    waits at the head of the queue. A failed descriptor read then gets its
    status record, which must release no bank, so slot 12 keeps waiting until
    the estimates arrive."""
    bench = WeightsBench(dut, seed=101, preset=preset(), latency=(20, 60), stall=0.0,
                         model=True)
    await bench.start(RING_BASE, ring_size=16, status_base=STATUS_BASE, status_size=8)
    env = bench.env
    held = [one_group_jobs(bench, slot, 1)[0] for slot in (10, 11)]
    waiting = one_group_jobs(bench, 12, 2)
    lost = bench.job(13, 0, 0, bench.num_layer)
    lost.fetch_fails = True
    bench.image.forget_group(13, 0)
    index = len(held) + len(waiting)
    fault = bench.memory.fail_read(bench.ring_address(index), bench.ring_address(index) + 63)
    bench.queue(held + waiting + [lost], chan=False)
    await bench.fill_ring()
    bench.ring.fetch_failed(index, SLVERR)

    await bench.wait_status(1, timeout=20000, period=100)
    await env.core_cycles(2000)
    assert fault.hits, "the failing entry was never read"
    slots = await env.read("SLOT_STATUS")
    level = await env.read("DESC_LEVEL")
    assert (slots & 0xFF, slots >> 8 & 0xFF) == (10, 11), \
        f"SLOT_STATUS {slots:#x} after the fetch-failure record"
    assert level == len(waiting), f"DESC_LEVEL {level}, slot 12 left the queue"

    for job in held + waiting:
        bench.send_groups(job)
        bench.computed(job.slot)
    await check_all(bench)


@cocotb.test()
async def size_write_strobes(dut):
    """Writes of RING_SIZE and STATUS_SIZE with one byte strobe clear RING_PROD,
    RING_CONS and STATUS_COUNT whatever the strobe, and change only the strobed
    byte. Status records then start again at entry 0 of a status area of the
    new size, and the third wraps with its phase inverted."""
    bench = WeightsBench(dut, seed=98, preset=preset(), latency=(20, 60), stall=0.2)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    layers = bench.num_layer
    bench.queue_ok([bench.job(60, 0, 1, layers)])
    await bench.fill_ring()
    await bench.finish(1)
    assert await env.read("RING_CONS") == 1
    await env.write("CTRL", 0)

    # Register, value, strobed byte, RING_PROD before, expected values after
    steps = [
        ("RING_SIZE", 0x0000_0100, 1, 5, {"RING_SIZE": 0x108, "RING_PROD": 0, "RING_CONS": 0}),
        ("RING_SIZE", 0xAB00_0000, 3, 5, {"RING_SIZE": 0x108, "RING_PROD": 0}),
        ("RING_SIZE", 0x0000_0000, 1, 0, {"RING_SIZE": 8, "RING_PROD": 0}),
        ("STATUS_SIZE", 0x00CD_0000, 2, 0, {"STATUS_SIZE": 4, "STATUS_COUNT": 0}),
        ("STATUS_SIZE", 0x0000_0002, 0, 0, {"STATUS_SIZE": 2, "STATUS_COUNT": 0}),
    ]
    for name, value, byte, prod, want in steps:
        if prod:
            await env.write("RING_PROD", prod)
            assert await env.read("RING_PROD") == prod
        resp = await env.write_resp(name, value, strobe_bytes=(byte, 1))
        assert resp == OKAY, f"{name} byte {byte} write answered {resp}"
        seen = {register: await env.read(register) for register in want}
        assert seen == want, f"after {name} byte {byte} = {value:#x}: {seen}, expected {want}"

    # Three slots through the restarted ring and the status area of two, checked
    # on the writes from here on
    for group in (0, 1):
        bench.image.forget_group(60, group)
    bench.prod = 0
    bench.status_size = 2
    bench.status_start = len(bench.memory.writes)
    bench.status, bench.slot_jobs = [], []
    await env.write("CTRL", 1)
    for slot in (61, 62, 63):
        bench.queue_ok([bench.job(slot, 0, 0, layers)])
    await bench.fill_ring()
    await bench.finish(3)


@cocotb.test()
async def slot_busy_bit(dut):
    """AXI_STATUS[5] over one slot of two groups. It is clear while the slot
    holds its bank with no group computed and again between the groups. It is
    set while a computed group waits for the held address and data channels,
    and while the complete bank waits for the responses ahead of its status
    record. Once that record is issued, only bit 6 and the count remain."""
    bench = WeightsBench(dut, seed=99, preset=preset(), latency=(40, 60), stall=0.0)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    checker = env.checker
    write = bench.memory.write_if
    response = write.b_channel.channel
    job = bench.job(70, 0, 1, bench.num_layer)
    bench.queue([job], chan=False)
    bench.expect_ok([job])
    await bench.fill_ring()
    await bench.wait_fetched()
    await env.core_cycles(500)
    status = await env.read("AXI_STATUS")
    assert status == 0, f"AXI_STATUS {status:#x} before any group is computed"

    # Group 0 computed behind the held channels
    hold_channels([write.aw_channel, write.w_channel], True)
    bench.send_groups(Job(job.descriptor, job.plans[:1]))
    for _ in range(100):
        status = await env.read("AXI_STATUS")
        if status & SLOT_BUSY:
            break
        await env.core_cycles(200)
    assert status & SLOT_BUSY and not checker.aw_log, \
        f"AXI_STATUS {status:#x} with group 0 computed and {len(checker.aw_log)} bursts issued"

    # Between the groups
    hold_channels([write.aw_channel, write.w_channel], False)
    await wait_cycles_until(env, lambda: checker.aw_log and len(checker.b_log) ==
                            len(checker.aw_log) and not checker.w_beats, 20000,
                            "record of group 0 not answered")
    await env.core_cycles(200)
    status = await env.read("AXI_STATUS")
    assert status == 0, f"AXI_STATUS {status:#x} between the groups"

    # Complete bank waiting for its responses
    hold_channels([response], True)
    issued = len(checker.aw_log)
    bench.send_groups(Job(job.descriptor, job.plans[1:]))
    address, data = bench.image.records[(70, 1)]
    lines = set(range(address, address + len(data), 64))
    await wait_cycles_until(env, lambda: lines <= bench.memory.written_lines(), 20000,
                            "record of group 1 not written")
    await env.core_cycles(200)
    bursts = len(checker.aw_log) - issued
    status = await env.read("AXI_STATUS")
    assert status == SLOT_BUSY | bursts, \
        f"AXI_STATUS {status:#x} with {bursts} bursts of group 1 unanswered"

    # Status record outstanding
    write.b_channel.latency = (SLOW_RESPONSE, SLOW_RESPONSE)
    hold_channels([response], False)
    await wait_cycles_until(env, lambda: bursts_in(checker, STATUS_BASE, STATUS_BASE + 64 * 4),
                            2000, "status record not issued")
    await env.core_cycles(50)
    status = await env.read("AXI_STATUS")
    assert status == STATUS_PENDING | 1, f"AXI_STATUS {status:#x} with the status record out"
    await bench.finish(1, timeout=20000, period=200)


@cocotb.test()
async def group_active_ignored(dut):
    """GROUP_ACTIVE and WATCHDOG read back what was written and change nothing.
    With GROUP_ACTIVE 1 and WATCHDOG 1, a slot of four groups is written whole."""
    bench = WeightsBench(dut, seed=100, preset=preset(), latency=(20, 60), stall=0.2)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    for name in ("GROUP_ACTIVE", "WATCHDOG"):
        await env.write(name, 1)
        seen = await env.read(name)
        assert seen == 1, f"{name} reads {seen:#x} after a write of 1"
    bench.queue_ok([bench.job(80, 0, 3, bench.num_layer)])
    await bench.fill_ring()
    await bench.finish(1)


@cocotb.test()
async def slot_timeout_ignored(dut):
    """SLOT_TIMEOUT holds its 28 bits and expires nothing in this build. With a
    count of 16 cycles, slot 60 stays the slot of the last accepted descriptor
    while its bank waits for its estimates, so a descriptor of slot 55 fetched
    2,000 cycles later is still rejected as older."""
    bench = WeightsBench(dut, seed=101, preset=preset(), latency=(20, 60), stall=0.2,
                         model=True)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env

    # Register
    reset = regmap.REGISTERS["SLOT_TIMEOUT"].reset
    seen = await env.read("SLOT_TIMEOUT")
    assert seen == reset, f"SLOT_TIMEOUT reads {seen:#x} after reset, expected {reset:#x}"
    await env.write("SLOT_TIMEOUT", 0xFFFF_FFFF)
    assert await env.read("SLOT_TIMEOUT") == 0x0FFF_FFFF
    assert await env.write_resp("SLOT_TIMEOUT", 0x0000_0000, strobe_bytes=(1, 2)) == OKAY
    assert await env.read("SLOT_TIMEOUT") == 0x0F00_00FF
    await env.write("SLOT_TIMEOUT", 16)
    assert await env.read("SLOT_TIMEOUT") == 16

    # Slot held writing, then an older slot
    held = bench.job(60, 0, 1, bench.num_layer)
    bench.queue([held], chan=False)
    await bench.fill_ring()
    await bench.wait_fetched()
    await env.core_cycles(2000)
    older = bench.raw_job(Descriptor(slot=55, first_group=0, last_group=0, own_mask=1,
                                     end_of_slot=True))
    bench.queue([older], chan=False)
    await bench.fill_ring()
    await bench.wait_fetched()
    await env.core_cycles(200)
    reasons = [reason for _, reason in bench.ring.rejected]
    assert reasons == ["slot older than the previous descriptor"], reasons

    bench.send_groups(held)
    bench.computed(60)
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

CASES = ["ring_queue_room", "ring_held_limit", "status_with_completion", "numeric_clamps",
         "ring_stops_at_prod", "held_until_started", "status_ready_together",
         "fetch_failure_keeps_banks", "size_write_strobes", "slot_busy_bit",
         "group_active_ignored", "slot_timeout_ignored"]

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
