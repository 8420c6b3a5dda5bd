# ============================================================================
# test_top_weights.py
# Weights-only build against the memory image model
# ============================================================================

import dataclasses
import os
import pathlib
import sys

import pytest

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
for path in (DV, HERE, HERE.parent / "top_cal"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import accuracy_bench as ab  # noqa: E402
import cocotb  # noqa: E402
import numpy as np  # noqa: E402
from cocotb.triggers import FallingEdge, RisingEdge  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402

from common import runner  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from common.env import BUS_FAST_PS, CLK_PERIOD_PS  # noqa: E402
from model import memory_image as image  # noqa: E402
from model import reference as ref  # noqa: E402
from model.control import ERR_AXI, ERR_DESC_REJECT, ERR_QUEUE_FULL  # noqa: E402
from weights_bench import (AXI_CTRL, AXI_STOP, NULL_CONTROL, OKAY, RING_BASE,  # noqa: E402
                           SLVERR, STATUS_BASE, Job, ScoreboardError, WeightsBench,
                           null_bench, preset, record_bursts, wait_cycles_until)

GROUP_TARGET = 2400

# Calibrated slot of the 8-null rate test: its groups and the steady window
CAL_RATE_GROUPS = 34
CAL_RATE_WINDOW = (10, 30)

# Slow unaligned write-out
SLOW_WRITES      = (550, 650)
UNALIGNED_LINES  = 5
UNALIGNED_GROUPS = 20
STEADY_FROM      = 4

# Group numbers logged with an AXI error outside a group record
GROUP_FETCH_FAILED  = 126
GROUP_STATUS_FAILED = 127

# Status of a slot record with rejected descriptors and no write error
STATUS_INCOMPLETE = 3


async def read_accepted(dut):
    """Picoseconds until the register port takes a read, counted from the call."""
    start = get_sim_time("ps")
    while True:
        await RisingEdge(dut.s_axil_aclk)
        if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
            return get_sim_time("ps") - start


def ready_bound(env):
    """Latest read acceptance after a reset release: the ready rises within 12 core
    cycles plus 4 bus cycles, and the read is taken at the next bus edge."""
    return 12 * CLK_PERIOD_PS + 5 * env.bus_period_ps


# ----------------------------------------------------------------------------
# Slots in a row
# ----------------------------------------------------------------------------

@cocotb.test()
async def many_slots(dut):
    """Six slots through a ring of five entries and a status area of four."""
    bench = WeightsBench(dut, seed=11, preset=preset(), latency=(20, 80), stall=0.3)
    await bench.start(RING_BASE, ring_size=5, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    layers = bench.num_layer

    # Descriptors come only from the ring, so a push is refused as into a full queue
    build = await env.read("BUILD")
    assert build >> 31 == 1 and build & 0xFF == bench.num_ant and build >> 8 & 0xFF == layers, \
        f"BUILD {build:#x}"
    staged = Descriptor(slot=0x34, first_group=5, last_group=6, own_mask=1)
    await env.push_descriptor(staged, expect_resp=SLVERR)
    assert await env.read("DESC_DATA[0]") == staged.to_words()[0]
    assert await env.read("STATUS") >> 5 & 1, "STATUS[5] clear in the weights-only build"
    bench.errors.append((ERR_QUEUE_FULL, 0x34, 5))

    # Slot 12 has no end-of-slot descriptor and is closed by the first one of slot 13
    slots = [
        [bench.job(10, 0, 3, layers)],
        [bench.job(11, 0, 1, 2, end_of_slot=False),
         bench.job(11, 2, 5, min(3, layers), muted={3})],
        [bench.job(12, 5, 6, 1, end_of_slot=False)],
        [bench.job(13, 0, 0, layers, misalign=0x2C)],
        [bench.job(14, 0, 2, 2)],
        [bench.job(15, 3, 4, layers, muted={4})],
    ]
    for jobs in slots:
        bench.queue_ok(jobs)
    bench.start_feeder()
    await bench.wait_status(len(slots))
    await bench.feeder
    await bench.env.core_cycles(500)
    await bench.check()


# ----------------------------------------------------------------------------
# Rejected descriptors
# ----------------------------------------------------------------------------

@cocotb.test()
async def rejected_in_ring(dut):
    """A descriptor rejected inside a slot and one of a slot without a bank, between
    accepted ones: only the accepted ranges are written, and the slot record counts
    the first as rejected and the second as lost."""
    bench = WeightsBench(dut, seed=18, preset=preset(), latency=(20, 80), stall=0.3)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    layers = bench.num_layer

    # Slot 70: groups 0..1, a range that is not above it, then groups 3..4
    first = bench.job(70, 0, 1, layers, end_of_slot=False)
    overlap = Job(Descriptor(slot=70, first_group=1, last_group=2, own_mask=1,
                             dest_addr=bench.allocate(2)), [])
    second = bench.job(70, 3, 4, layers)

    # Slot 71 with an empty own mask takes no bank, then slot 72 goes on
    empty = Job(Descriptor(slot=71, first_group=0, last_group=0, own_mask=0, end_of_slot=True,
                           dest_addr=bench.allocate(1)), [])
    later = bench.job(72, 0, 1, layers)
    for job in (first, overlap, second, empty, later):
        bench.queue([job], chan=False)
    record = bench.expect_ok([first, second])
    record.status, record.code, record.rejected, record.lost = \
        STATUS_INCOMPLETE, ERR_DESC_REJECT, 1, 1
    bench.expect_ok([later])
    bench.errors += [(ERR_DESC_REJECT, 70, 1), (ERR_DESC_REJECT, 71, 0)]

    # Estimates follow the fetch, so both rejections precede the slot 70 record
    await bench.fill_ring()
    await wait_cycles_until(env, lambda: int(dut.m_axi_arvalid.value) == 0
                            and env.checker.read_bursts == 0 and len(env.checker.ar_log) > 0,
                            20000, "ring not read")
    for _ in range(100):
        if await env.read("RING_CONS") == bench.prod and await env.read("DESC_LEVEL") == 0:
            break
        await env.core_cycles(100)
    else:
        raise ScoreboardError(f"ring not consumed; {await bench.snapshot()}")
    for job in (first, second, later):
        bench.send_groups(job)
    await bench.finish(2)


# ----------------------------------------------------------------------------
# Error responses
# ----------------------------------------------------------------------------

@cocotb.test()
async def axi_errors(dut):
    """SLVERR on a descriptor read, a weight write and a status record write, each
    followed by good slots."""
    bench = WeightsBench(dut, seed=12, preset=preset(), latency=(10, 60), stall=0.2)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=16)
    env = bench.env
    layers = bench.num_layer

    # A good slot first
    jobs = [bench.job(20, 0, 2, layers)]
    bench.queue_ok(jobs)
    await bench.fill_ring()
    await bench.wait_status(1)

    # The descriptor of slot 21 fails on its read, slot 22 behind it goes on
    lost = bench.job(21, 0, 1, layers)
    bench.image.forget_group(21, 0)
    bench.image.forget_group(21, 1)
    bench.queue([lost], chan=False)
    fetch_fault = bench.memory.fail_read(bench.ring_address(bench.prod),
                                         bench.ring_address(bench.prod) + 63)
    bench.status.append(image.StatusRecord(slot=0, status=image.STATUS_FETCH_FAILED,
                                           groups=0, code=ERR_AXI,
                                           ring_index=bench.prod, resp=SLVERR))
    bench.errors.append((ERR_AXI, 0, GROUP_FETCH_FAILED))
    jobs = [bench.job(22, 1, 3, layers)]
    bench.queue_ok(jobs)
    await bench.fill_ring()
    await bench.wait_status(3)
    assert fetch_fault.hits, "the ring entry of slot 21 was never read"
    assert int(dut.irq.value), "irq low after an AXI error"
    first = await env.read("ERR_FIRST")
    assert first == (ERR_AXI | GROUP_FETCH_FAILED << 16 | 1 << 31), \
        f"ERR_FIRST {first:#x} after the fetch failure"
    await bench.check()

    # Clear the error log so that the write failure is the first error again
    await bench.clear_errors()

    # Slot 23 fails on a write inside the record of group 2, slot 24 goes on
    jobs = [bench.job(23, 0, 1, layers, end_of_slot=False), bench.job(23, 2, 4, layers)]
    address, data = bench.image.records[(23, 2)]
    write_fault = bench.memory.fail_write(address + len(data) // 2,
                                          address + len(data) // 2 + 63)
    for group in (2, 3, 4):
        start, record = bench.image.records.pop((23, group))
        bench.undefined.update(range(start, start + len(record), 64))
    record = bench.expect_ok(jobs)
    record.status, record.groups = image.STATUS_WRITE_FAILED, 2
    record.code, record.resp = ERR_AXI, SLVERR
    bench.errors.append((ERR_AXI, 23, 2))
    bench.queue(jobs)
    later = [bench.job(24, 0, 3, layers)]
    bench.queue_ok(later)
    await bench.fill_ring()
    await bench.wait_status(5)
    assert write_fault.hits, "the record of slot 23 group 2 was never written"
    assert int(dut.irq.value), "irq low after an AXI error"
    await env.core_cycles(300)
    await bench.check()

    # The status record of slot 25 is refused, and it still counts as written
    await bench.clear_errors([(ERR_AXI, 25, GROUP_STATUS_FAILED)])
    jobs = [bench.job(25, 0, 1, layers)]
    bench.queue_ok(jobs)
    bench.status[-1].written = False
    bench.lost_status.add(len(bench.status) - 1)
    status_fault = bench.memory.fail_write(STATUS_BASE + 64 * 5, STATUS_BASE + 64 * 5 + 63)
    later = [bench.job(26, 2, 3, layers)]
    bench.queue_ok(later)
    await bench.fill_ring()
    await bench.wait_status(7)
    assert status_fault.hits, "the status record of slot 25 was never written"
    await env.core_cycles(300)
    await bench.check()


# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------

@cocotb.test()
async def core_reset(dut):
    """rst_n with write bursts outstanding, a register read in the first cycle
    after it, then a fresh ring and slot."""
    bench = WeightsBench(dut, seed=13, preset=preset(), latency=(60, 120), stall=0.3)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=8)
    env = bench.env
    jobs = [bench.job(30, 0, 5, bench.num_layer)]
    bench.queue(jobs)
    await bench.fill_ring()
    await wait_cycles_until(env, lambda: env.checker.write_bursts >= 2, 200000,
                            "no two write bursts outstanding")

    # Reset the core alone, mid-slot
    await bench.core_reset()
    accepted = cocotb.start_soon(read_accepted(dut))
    read = cocotb.start_soon(env.read_resp("RING_CONS"))
    handshakes = env.checker.handshakes
    value, resp = await read
    assert resp == OKAY and value == 0, f"RING_CONS {value} resp {resp} after the core reset"
    delay = await accepted
    assert delay <= ready_bound(env), f"read taken {delay} ps after the core reset"
    dut._log.info("first read taken %d ps after the core reset, bound %d ps", delay,
                  ready_bound(env))

    # Slot 30 is forgotten, slot 31 goes through a fresh ring
    await bench.restart_after_core_reset(
        31, ("CTRL", "RING_SIZE", "RING_BASE_HI", "STATUS_COUNT", "AXI_STATUS", "DESC_LEVEL",
             "ERR_STATUS", "IRQ_STATUS"),
        handshakes, RING_BASE + 0x1000, STATUS_BASE + 0x1000)


@cocotb.test()
async def bus_reset(dut):
    """s_axil_aresetn alone while slots are written out and a read is in flight."""
    bench = WeightsBench(dut, seed=14, preset=preset(), latency=(20, 80), stall=0.3,
                         bus_period_ps=BUS_FAST_PS)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=8)
    env = bench.env
    layers = bench.num_layer
    for slot in (40, 41, 42):
        jobs = [bench.job(slot, 0, 3, layers)]
        bench.queue_ok(jobs)
    await bench.fill_ring()
    await wait_cycles_until(env, lambda: env.checker.write_bursts >= 1, 200000,
                            "no write burst outstanding")

    read = cocotb.start_soon(env.read_resp("STATUS_COUNT"))
    await env.core_cycles(env.rng.randint(2, 20))
    dut.s_axil_aresetn.value = 0
    await env.bus_cycles(4)
    await FallingEdge(dut.s_axil_aclk)
    dut.s_axil_aresetn.value = 1
    accepted = cocotb.start_soon(read_accepted(dut))
    first = cocotb.start_soon(env.read_resp("CTRL"))
    value, resp = await read
    assert resp in (None, OKAY), f"read in flight at the bus reset answered {resp}"
    value, resp = await first
    assert resp == OKAY and value == 1, f"CTRL {value} resp {resp} after the bus reset"
    delay = await accepted
    assert delay <= ready_bound(env), f"read taken {delay} ps after the bus reset"
    dut._log.info("first read taken %d ps after the bus reset, bound %d ps", delay,
                  ready_bound(env))

    # A doorbell after the bus reset is taken as before
    jobs = [bench.job(43, 0, 1, layers)]
    bench.queue_ok(jobs)
    await bench.fill_ring()
    await bench.finish(4)


# ----------------------------------------------------------------------------
# Stop
# ----------------------------------------------------------------------------

@cocotb.test()
async def stop_port(dut):
    """AXI_CTRL.STOP mid-slot: the port goes quiet, starts nothing while stopped,
    and resumes where it stopped."""
    bench = WeightsBench(dut, seed=17, preset=preset(), latency=(40, 100), stall=0.3)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=8)
    env = bench.env
    checker = env.checker
    for slot in (60, 61, 62):
        jobs = [bench.job(slot, 0, 3, bench.num_layer)]
        bench.queue_ok(jobs)
    await bench.fill_ring()
    await wait_cycles_until(env, lambda: checker.write_bursts >= 2, 200000,
                            "no two write bursts outstanding")

    await env.write(AXI_CTRL, AXI_STOP)
    await bench.wait_quiet(tries=100)
    assert checker.write_bursts == 0 and checker.read_bursts == 0, \
        f"{checker.write_bursts} writes and {checker.read_bursts} reads outstanding when quiet"
    bursts = (len(checker.aw_log), len(checker.ar_log))
    stopped_at = await env.read("STATUS_COUNT")
    await env.core_cycles(3000)
    assert (len(checker.aw_log), len(checker.ar_log)) == bursts, "a burst started while stopped"
    assert await env.read("AXI_STATUS") >> 7 & 1, "AXI_STATUS[7] fell while stopped"
    dut._log.info("port quiet with %d status records written, %d write and %d read bursts",
                  stopped_at, *bursts)

    await env.write(AXI_CTRL, 0)
    await bench.finish(3)


# ----------------------------------------------------------------------------
# Throughput
# ----------------------------------------------------------------------------

@cocotb.test()
async def throughput(dut):
    """68 groups at the preset's full layer count, memory latency 50 to 200 cycles."""
    bench = WeightsBench(dut, seed=15, preset=preset(), latency=(50, 200), stall=0.25,
                         source_gap=0.0)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    groups = env.cfg["NUM_GROUP"]
    jobs = [bench.job(50, 0, groups - 1, bench.num_layer, row_exp=[-12] * bench.num_layer)]
    bench.queue_ok(jobs)
    await bench.fill_ring()

    # The rate is taken as soon as record 60 is out, ahead of the end-of-slot checks
    done = await bench.wait_record(lambda: bench.record_done_cycles(jobs), 60, tries=200)
    steady = (done[60] - done[10]) / 50
    dut._log.info("%s preset, %d antennas, %d layers, empty nulling set: %.0f cycles per "
                  "group between records 10 and 60 (target %d), peak %d write bursts "
                  "outstanding", preset(), bench.num_ant, bench.num_layer, steady, GROUP_TARGET,
                  env.checker.peak_writes)

    await bench.finish(1, timeout=200000, period=1000)
    assert steady <= GROUP_TARGET, f"{steady:.0f} cycles per group"


def send_nulled(bench, job, rng, cal=None):
    """Random neighbor rows at the scale of the own rows for every group of a
    descriptor of 8 nulls, sent on s_chan, and the expected records from the
    nulling model on the rows as sent. Returns the nulling plans and the
    beats of each group."""
    nulled_plans, beats = [], []
    for plan in job.plans:
        rows, exps = plan.chan_rows()
        neighbors = ref.rayleigh(rng, 8, bench.num_ant) * 4096.0
        for k in range(8):
            rows[("n", k)] = [complex(int(np.clip(round(v.real), -32767, 32767)),
                                      int(np.clip(round(v.imag), -32767, 32767)))
                              for v in neighbors[k]]
            exps[("n", k)] = -12
        neighbor = [(np.array([int(v.real) for v in rows[("n", k)]]),
                     np.array([int(v.imag) for v in rows[("n", k)]])) for k in range(8)]
        nulled = null_bench.NullPlan(
            group=plan.group, own_mask=plan.own_mask, null_mask=0xFF,
            layer_map=plan.layer_map, mantissa=plan.mantissa, row_exp=plan.row_exp,
            neighbor_mantissa=neighbor, neighbor_exp=[-12] * 8, dl_reg=plan.dl_reg,
            ul_noise=plan.ul_noise, cal=cal)
        nulled.sent = (rows, exps)
        beats.append(len(bench.env.chan.send_group(job.slot, plan.group, 0xFF,
                                                   job.descriptor.own_mask, rows=rows,
                                                   row_exp=exps)))
        bench.image.expect_group(job.descriptor, plan.group, nulled.compute(NULL_CONTROL))
        nulled_plans.append(nulled)
    return nulled_plans, beats


def resend_nulled(bench, job, nulled_plans, cal):
    """The rows of earlier nulling plans again, for the groups of ``job``, with
    the records of the calibration binding. Returns the beats of each group."""
    beats = []
    for nulled in nulled_plans[:len(job.plans)]:
        rows, exps = nulled.sent
        beats.append(len(bench.env.chan.send_group(job.slot, nulled.group, 0xFF,
                                                   job.descriptor.own_mask, rows=rows,
                                                   row_exp=exps)))
        again = dataclasses.replace(nulled, cal=cal, weights=None)
        bench.image.expect_group(job.descriptor, nulled.group, again.compute(NULL_CONTROL))
    return beats


def nulled_job(bench, slot, groups, misalign_lines=0):
    """One descriptor of 16 layers and 8 nulls over ``groups`` groups, its
    records starting ``misalign_lines`` lines past the next free address."""
    bench.dest += 64 * misalign_lines
    job = bench.job(slot, 0, groups - 1, bench.num_layer, row_exp=[-12] * bench.num_layer)
    job.descriptor.null_mask = 0xFF
    bench.image.records.clear()
    bench.pending.append(job)
    bench.expect_ok([job])
    return job


@cocotb.test()
async def throughput_nulls(dut):
    """68 groups of 16 layers with 8 neighbor rows each: the rate, every side beat
    shows the 8 neighbor rows kept, and every word matches the nulling model.
    A second slot commits a random calibration table with the enable set and
    repeats the channels of the first 34 groups, which must take the same
    cycles as without it."""
    bench = WeightsBench(dut, seed=16, preset=preset(), latency=(50, 200), stall=0.25,
                         source_gap=0.0)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    groups = env.cfg["NUM_GROUP"]
    rng = np.random.default_rng(16)
    jobs = [bench.job(50, 0, groups - 1, bench.num_layer, row_exp=[-12] * bench.num_layer)]
    job = jobs[0]
    job.descriptor.null_mask = 0xFF
    record_size = bench.image.record_size
    base = job.descriptor.dest_addr & ~0x3F
    bench.image.records.clear()
    bench.pending.append(job)
    bench.expect_ok(jobs)

    nulled, beats = send_nulled(bench, job, rng)
    starts = ab.GroupStarts(env, beats)
    await bench.fill_ring()

    def done_cycles():
        done = [0] * groups
        for cycle, address, _ in bench.memory.writes:
            group = (address - base) // record_size
            if 0 <= group < groups:
                done[group] = max(done[group], cycle)
        return done

    done = await bench.wait_record(done_cycles, 60, tries=400)
    steady = (done[60] - done[10]) / 50
    dut._log.info("%s preset, %d antennas, %d layers, 8 nulls: %.0f cycles per group between "
                  "records 10 and 60 (target %d)", preset(), bench.num_ant, bench.num_layer,
                  steady, GROUP_TARGET)
    await bench.wait_status(1, timeout=200000, period=1000)
    await env.core_cycles(300)

    ranks = [bench.memory.read(base + group * record_size + 16, 4)[2] & 0xF
             for group in range(groups)]
    assert ranks == [8] * groups, f"neighbor rows kept per group: {ranks}"
    await bench.check()
    assert steady <= GROUP_TARGET, f"{steady:.0f} cycles per group"

    # Calibrated slot on the channels of the first groups
    regs = ab.CalRegisters(bench.num_ant)
    binding = await ab.commit(env, regs, ab.Commits(bench.num_ant),
                              ab.random_table(rng, bench.num_ant), True)
    first = job.descriptor
    cal_job = Job(Descriptor(slot=51, first_group=0, last_group=CAL_RATE_GROUPS - 1,
                             own_mask=first.own_mask, null_mask=0xFF, end_of_slot=True,
                             dl_reg=first.dl_reg, ul_noise=first.ul_noise,
                             layer_map=list(first.layer_map),
                             dest_addr=bench.allocate(CAL_RATE_GROUPS)),
                  job.plans[:CAL_RATE_GROUPS])
    bench.pending.append(cal_job)
    bench.expect_ok([cal_job])
    cal_starts = ab.GroupStarts(env, resend_nulled(bench, cal_job, nulled, binding))
    await bench.fill_ring()
    await bench.wait_status(2, timeout=200000, period=1000)
    await env.core_cycles(300)
    await bench.check()
    seen = await env.read("CNT_SOLVE_SAT")
    assert seen == 0, f"CNT_SOLVE_SAT reads {seen}"
    cal_steady = cal_starts.rate(*CAL_RATE_WINDOW)
    plain_steady = starts.rate(*CAL_RATE_WINDOW)
    dut._log.info("%s preset, 8 nulls: engine takes a group every %.1f cycles with "
                  "calibration and %.1f without (groups %d to %d on s_chan)", preset(),
                  cal_steady, plain_steady, *CAL_RATE_WINDOW)
    assert cal_steady <= GROUP_TARGET, f"{cal_steady:.0f} cycles per group with calibration"
    assert cal_steady == plain_steady, \
        f"{cal_steady:.1f} cycles per group with calibration, {plain_steady:.1f} without"


@cocotb.test()
async def throughput_unaligned(dut):
    """20 groups of 16 layers with 8 neighbor rows, in records that start five
    lines past a 1 KB boundary, at a write latency of 550 to 650 cycles. The
    rate stays within the target, every record is written whole in bursts of
    its own, and every word matches the nulling model."""
    bench = WeightsBench(dut, seed=19, preset=preset(), latency=SLOW_WRITES, stall=0.0,
                         source_gap=0.0)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    env = bench.env
    checker = env.checker
    job = nulled_job(bench, 50, UNALIGNED_GROUPS, misalign_lines=UNALIGNED_LINES)
    send_nulled(bench, job, np.random.default_rng(19))
    await bench.fill_ring()

    last = UNALIGNED_GROUPS - 1
    done = await bench.wait_record(lambda: bench.record_done_cycles([job]), last, tries=200)
    steady = (done[last] - done[STEADY_FROM]) / (last - STEADY_FROM)
    await bench.finish(1, timeout=100000, period=1000)

    # Every record written whole in bursts of its own
    counts = []
    for group in range(UNALIGNED_GROUPS):
        address, data = bench.image.records[(50, group)]
        end = address + len(data)
        seen = [(start, length + 1) for _, start, length in checker.aw_log
                if address <= start < end]
        position = address
        for start, beats in seen:
            assert start == position, f"group {group}: bursts {seen}"
            position += 64 * beats
        assert position == end, f"group {group}: bursts {seen} end at {position:#x}"
        counts.append(len(seen))
    dut._log.info("%s preset, 8 nulls, write latency %d to %d, records of %d to %d bursts: "
                  "%.0f cycles per group between records %d and %d (target %d), peak %d "
                  "write bursts outstanding", preset(), *SLOW_WRITES, min(counts), max(counts),
                  steady, STEADY_FROM, last, GROUP_TARGET, checker.peak_writes)
    assert steady <= GROUP_TARGET, f"{steady:.0f} cycles per group"


@cocotb.test()
async def record_split(dut):
    """Three records that start five lines past a 1 KB boundary. Each burst
    takes 16 beats and also ends at a 4 KB boundary, so a record of 132 beats
    that crosses two or three boundaries takes 9 or 10 bursts."""
    bench = WeightsBench(dut, seed=20, preset=preset(), latency=(20, 60), stall=0.2)
    await bench.start(RING_BASE, ring_size=8, status_base=STATUS_BASE, status_size=4)
    checker = bench.env.checker
    bench.dest += 64 * UNALIGNED_LINES
    jobs = [bench.job(55, 0, 2, bench.num_layer)]
    bench.queue_ok(jobs)
    await bench.fill_ring()
    await bench.finish(1)
    errors = []
    for group in range(3):
        address, data = bench.image.records[(55, group)]
        want = record_bursts(address, len(data) // 64)
        seen = [(start, length + 1) for _, start, length in checker.aw_log
                if address <= start < address + len(data)]
        if seen != want:
            errors.append(f"group {group} at {address:#x}: {len(seen)} bursts of "
                          f"{[beats for _, beats in seen]} beats, expected {len(want)} of "
                          f"{[beats for _, beats in want]}")
    for line in errors:
        dut._log.error(line)
    assert not errors, errors[0]


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

LAYOUT_CASES = ["many_slots", "rejected_in_ring", "axi_errors", "core_reset", "bus_reset",
                "stop_port"]

# Records of more than 16 beats exist only at the full preset
FULL_CASES = ["record_split"]

KNOWN_ISSUES = {}


def run_preset(name, case):
    os.environ["VWEIGHTS_PRESET"] = name
    runner.run("ivm_top_weights", "test_top_weights", ["ivm_top_weights.f"], preset=name,
               build_name=f"vweights_{name}", testcase=case, seed=2)


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in LAYOUT_CASES])
def test_top_weights(case):
    run_preset("layout", case)


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in FULL_CASES])
def test_top_weights_full(case):
    run_preset("full", case)
