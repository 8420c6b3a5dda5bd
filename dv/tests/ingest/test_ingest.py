# ============================================================================
# test_ingest.py
# Unit tests of the channel ingest
# ============================================================================

import collections
import pathlib
import random
import sys

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from common import packed, runner  # noqa: E402
from model import numerics as num  # noqa: E402

SOURCES = [
    "ivm_pkg.sv",
    "ivm_fifo.sv",
    "ivm_ram_pkg.sv",
    "ivm_ram_1rw.sv",
    "ivm_chan_ingest_exp.sv",
    "ivm_chan_ingest_buf.sv",
    "ivm_chan_ingest_match.sv",
    "ivm_chan_ingest.sv",
]

ERR_GROUP_MALFORMED = 4
ERR_GROUP_ORDER = 5
BUF_READ_LATENCY = 3
BEAT_FIFO_DEPTH = 2

# ----------------------------------------------------------------------------
# Packing
# ----------------------------------------------------------------------------

def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def chan_user(slot, group, neighbor, row, row_exp, group_start):
    return (slot | group << 8 | neighbor << 15 | row << 16 | (row_exp & 0x3F) << 20
            | group_start << 26)


def pack_beat(components):
    """components: 32 signed 16-bit values, lane i real at 2i, imaginary at 2i + 1."""
    word = 0
    for index, value in enumerate(components):
        word |= (value & 0xFFFF) << (16 * index)
    return word


def unpack_beat(word):
    return [signed((word >> (16 * index)) & 0xFFFF, 16) for index in range(32)]


# ----------------------------------------------------------------------------
# Reference normalization
# ----------------------------------------------------------------------------

def normalize(rows):
    """rows: {buffer row: (row_exp, [components])}. Returns (group_exp, rows out)
    from the model. Buffer rows below 8 are neighbor rows."""
    order = sorted(rows)
    neighbors = sum(row < 8 for row in order)
    lanes = [(np.array(rows[row][1], dtype=np.int64), np.zeros(0, dtype=np.int64))
             for row in order]
    normalized, group_exp = num.normalize_group(lanes, [rows[row][0] for row in order],
                                                neighbors=neighbors)
    return group_exp, {row: re.tolist() for row, (re, _) in zip(order, normalized)}


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

class Bench:
    """Stream source, task feeder and an engine stand-in that reads and releases."""

    def __init__(self, dut, beats_per_row):
        self.dut = dut
        self.beats_per_row = beats_per_row
        self.groups = []
        self.errors = []
        self.malformed = 0
        self.reads = []
        self.beat_queue = collections.deque()
        self.accepted_cycles = []
        self.cycle = 0
        self.engine_ready = True
        self.ready_rate = 1.0
        self.valid_rate = 1.0
        self.source_held = False
        self.rng = random.Random(1)

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ctrl_i.value = 0
        dut.s_chan_tvalid.value = 0
        dut.s_chan_tdata.value = 0
        dut.s_chan_tuser.value = 0
        dut.s_chan_tlast.value = 0
        dut.task_req_i.value = 0
        dut.abandon_i.value = 0
        dut.group_rsp_i.value = 0
        dut.buf_rd_req_i.value = 0
        dut.buf_release_i.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1

    def start(self):
        cocotb.start_soon(self.engine())
        cocotb.start_soon(self.source())

    def group_beats(self, slot, group, null_mask, own_mask, exponents, data,
                    drop_last=False, drop_start=False):
        """data[row] = list of beats_per_row lists of 32 components."""
        rows = [n for n in range(8) if null_mask >> n & 1]
        rows += [8 + u for u in range(16) if own_mask >> u & 1]
        beats = []
        for row_number, row in enumerate(rows):
            neighbor = int(row < 8)
            index = row if row < 8 else row - 8
            for beat in range(self.beats_per_row):
                start = int(row_number == 0 and beat == 0 and not drop_start)
                last = int(row_number == len(rows) - 1 and beat == self.beats_per_row - 1
                           and not drop_last)
                user = chan_user(slot, group, neighbor, index, exponents[row], start)
                beats.append((pack_beat(data[row][beat]), user, last))
        return beats

    def send(self, beats):
        self.beat_queue.extend(beats)

    def feed_tasks(self, tasks):
        async def feeder():
            for task in tasks:
                await self.push_task(**task)
        cocotb.start_soon(feeder())

    async def push_task(self, **task):
        dut = self.dut
        dut.task_req_i.value = packed.TASK_REQ.pack(valid=1, task_info=task)
        while True:
            await ReadOnly()
            taken = int(dut.task_rsp_o.value) & 1
            await RisingEdge(dut.clk)
            if taken:
                break
        dut.task_req_i.value = 0

    async def abandon(self, slot):
        self.dut.abandon_i.value = packed.ABANDON.pack(valid=1, slot=slot)
        await RisingEdge(self.dut.clk)
        self.dut.abandon_i.value = 0

    async def renew(self, renewed, **task):
        """Renew a slot, with a task handed over in the same cycle when given."""
        dut = self.dut
        dut.abandon_i.value = packed.ABANDON.pack(renew=1, slot=renewed)
        if task:
            dut.task_req_i.value = packed.TASK_REQ.pack(valid=1, task_info=task)
            await ReadOnly()
            assert int(dut.task_rsp_o.value) & 1, "task not taken in the cycle of its renew"
        await RisingEdge(dut.clk)
        dut.abandon_i.value = 0
        dut.task_req_i.value = 0

    async def expire(self):
        """The slot records of the sequencer expire in this cycle."""
        self.dut.abandon_i.value = packed.ABANDON.pack(expire=1)
        await RisingEdge(self.dut.clk)
        self.dut.abandon_i.value = 0

    async def forget(self, forgotten, **fields):
        """Forget a slot, beside an abandon or a renew given in ``fields``."""
        self.dut.abandon_i.value = packed.ABANDON.pack(forget=1, forget_slot=forgotten, **fields)
        await RisingEdge(self.dut.clk)
        self.dut.abandon_i.value = 0

    async def start_beat_with_renew(self, beats, slot, delay=0):
        """Offer a group start beat alone and renew the slot ``delay`` cycles
        after the matching judges it, then send the rest of the group."""
        await self.start_beat_with(beats, lambda: self.renew(slot), delay)

    async def start_beat_with(self, beats, event, delay=0):
        """Offer a group start beat alone and run ``event``, one cycle of
        abandon_i, ``delay`` cycles after the matching judges the beat. The
        rest of the group follows."""
        dut = self.dut
        self.source_held = True
        await RisingEdge(dut.clk)
        data, user, last = beats[0]
        dut.s_chan_tvalid.value = 1
        dut.s_chan_tdata.value = data
        dut.s_chan_tuser.value = user
        dut.s_chan_tlast.value = last
        await ReadOnly()
        assert int(dut.s_chan_tready.value), "start beat not taken"
        await RisingEdge(dut.clk)
        dut.s_chan_tvalid.value = 0
        # The beat reaches the matching one cycle after s_chan takes it
        await ClockCycles(dut.clk, delay)
        await event()
        self.source_held = False
        self.send(beats[1:])

    async def push_task_abandoned(self, **task):
        """Hand a task over in the cycle of the abandon of its slot."""
        dut = self.dut
        await ReadOnly()
        assert int(dut.task_rsp_o.value) & 1, "task queue not ready for the same-cycle case"
        await RisingEdge(dut.clk)
        dut.task_req_i.value = packed.TASK_REQ.pack(valid=1, task_info=task)
        dut.abandon_i.value = packed.ABANDON.pack(valid=1, slot=task["slot"])
        await ReadOnly()
        assert int(dut.task_rsp_o.value) & 1, "task not taken in the cycle of its abandon"
        await RisingEdge(dut.clk)
        dut.task_req_i.value = 0
        dut.abandon_i.value = 0

    async def source(self):
        dut = self.dut
        while True:
            if self.source_held:
                await RisingEdge(dut.clk)
                continue
            if self.beat_queue and self.rng.random() < self.valid_rate:
                data, user, last = self.beat_queue[0]
                dut.s_chan_tvalid.value = 1
                dut.s_chan_tdata.value = data
                dut.s_chan_tuser.value = user
                dut.s_chan_tlast.value = last
            else:
                dut.s_chan_tvalid.value = 0
            await ReadOnly()
            if int(dut.s_chan_tvalid.value) and int(dut.s_chan_tready.value):
                self.beat_queue.popleft()
                self.accepted_cycles.append(self.cycle)
            await RisingEdge(dut.clk)

    async def engine(self):
        """Engine stand-in: takes groups, reads their rows, releases in order."""
        dut = self.dut
        actions = collections.deque()
        in_flight = collections.deque()
        while True:
            request = 0
            release = 0
            if actions:
                kind, value = actions.popleft()
                if kind == "read":
                    index, row, beat, _ = value
                    request = packed.BUF_RD_REQ.pack(valid=1, buf_index=index, row=row,
                                                     beat=beat)
                    in_flight.append((self.cycle + BUF_READ_LATENCY, value))
                else:
                    release = packed.BUF_RELEASE.pack(valid=1, buf_index=value)
            dut.buf_rd_req_i.value = request
            dut.buf_release_i.value = release
            ready = self.engine_ready and self.rng.random() < self.ready_rate
            dut.group_rsp_i.value = int(ready)
            await ReadOnly()
            request = packed.GROUP_REQ.unpack(int(dut.group_req_o.value))
            info = request["group_info"]
            group = dict(info["task_info"], valid=request["valid"], muted=info["muted"],
                         buf_index=info["buf_index"], group_exp=info["group_exp"])
            if group["valid"] and ready:
                group["group_exp"] = signed(group["group_exp"], 8)
                self.groups.append(group)
                if not group["muted"]:
                    rows = [n for n in range(8) if group["null_mask"] >> n & 1]
                    rows += [8 + u for u in range(16) if group["own_mask"] >> u & 1]
                    for row in rows:
                        for beat in range(self.beats_per_row):
                            actions.append(("read", (group["buf_index"], row, beat,
                                                     (group["slot"], group["group"]))))
                    actions.append(("release", group["buf_index"]))
            response = packed.BUF_RD_RSP.unpack(int(dut.buf_rd_rsp_o.value))
            response_valid = response["valid"]
            if in_flight and in_flight[0][0] == self.cycle:
                assert response_valid, "read response missing at its latency"
                _, (_, row, beat, key) = in_flight.popleft()
                self.reads.append((key, row, beat, unpack_beat(response["data"])))
            else:
                assert not response_valid, "read response without a request"
            status = packed.INGEST_STATUS.unpack(int(dut.status_o.value))
            error = status["err"]
            if error["valid"]:
                self.errors.append((error["code"], error["slot"], error["group"]))
            self.malformed += status["malformed"]
            await RisingEdge(dut.clk)
            self.cycle += 1


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    beats_per_row = runner.PRESETS[cocotb.plusargs["preset"]][0] // 16
    bench = Bench(dut, beats_per_row)
    await bench.reset()
    bench.start()
    return bench


def zero_row(bench):
    return [[0] * 32 for _ in range(bench.beats_per_row)]


def one_row(bench, value):
    row = zero_row(bench)
    row[0][0] = value
    return row


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=200, timeout_unit="us")
async def normalization_by_hand(dut):
    """The example rows of the normalization rules worked by hand, then an
    all-zero group."""
    bench = await setup(dut)
    exponents = {0: -3, 2: -3, 5: 7, 8: 2, 10: 0}
    data = {row: zero_row(bench) for row in exponents}
    data[0][0][0] = 1000
    data[0][0][2] = 1004
    data[0][0][3] = -1004
    data[0][0][4] = -1005
    data[2][0][0] = 1
    data[2][0][1] = -1
    data[5][0][0] = 32767
    data[5][0][1] = -32768
    data[5][0][2] = 3
    data[8][0][0] = 300
    data[8][0][3] = -301
    data[10][0][0] = -32768
    data[10][0][6] = 5
    await bench.push_task(slot=3, group=5, own_mask=0b101, null_mask=0b100101)
    bench.send(bench.group_beats(3, 5, 0b100101, 0b101, exponents, data))
    await ClockCycles(dut.clk, 80)

    assert len(bench.groups) == 1
    group = bench.groups[0]
    assert (group["slot"], group["group"], group["muted"]) == (3, 5, 0)

    # Own key 14 from row 10 gives group exponent 0. Each neighbor row takes
    # the shift 14 - bitlen of its largest magnitude: 4, 13 and -1.
    assert group["group_exp"] == 0
    values = {(row, beat): components for _, row, beat, components in bench.reads}
    assert values[(10, 0)][0] == -32767
    assert values[(10, 0)][6] == 5
    assert values[(8, 0)][0] == 1200
    assert values[(8, 0)][3] == -1204
    assert values[(0, 0)][0] == 16000
    assert values[(0, 0)][2] == 16064
    assert values[(0, 0)][3] == -16064
    assert values[(0, 0)][4] == -16080
    assert sum(abs(v) for v in values[(0, 0)][5:]) == 0
    assert values[(2, 0)][:2] == [8192, -8192]
    assert values[(5, 0)][:3] == [16384, -16383, 2]
    for row in (2, 5):
        assert sum(abs(v) for v in values[(row, 0)][3:]) == 0
    _, expected = normalize({row: (exponents[row], sum(data[row], [])) for row in exponents})
    for (row, beat), components in values.items():
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"row {row} beat {beat}"
    assert len(values) == len(exponents) * bench.beats_per_row
    assert bench.errors == []

    # A lone -32768 sets the shift as 32767 does, and an all-zero neighbor row
    # beside others stays zero
    bench.reads.clear()
    exponents = {1: 0, 3: 9, 4: -20, 8: 0}
    data = {row: zero_row(bench) for row in exponents}
    data[1][0][:2] = [-32768, 5]
    data[4][0][:2] = [2, -3]
    data[8][0][0] = 7
    await bench.push_task(slot=3, group=6, own_mask=0b1, null_mask=0b11010)
    bench.send(bench.group_beats(3, 6, 0b11010, 0b1, exponents, data))
    await ClockCycles(dut.clk, 60)
    assert [(g["group"], g["muted"], g["group_exp"]) for g in bench.groups[1:]] == [(6, 0, -12)]
    values = {(row, beat): components for _, row, beat, components in bench.reads}
    assert values[(1, 0)][:2] == [-16383, 3]
    assert values[(4, 0)][:2] == [8192, -12288]
    assert not any(any(values[(3, beat)]) for beat in range(bench.beats_per_row))
    _, expected = normalize({row: (exponents[row], sum(data[row], [])) for row in exponents})
    for (row, beat), components in values.items():
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"row {row} beat {beat}"
    assert len(values) == len(exponents) * bench.beats_per_row
    del bench.groups[1:]

    # All zero: the group exponent is the largest row exponent
    bench.reads.clear()
    await bench.push_task(slot=3, group=7, own_mask=0b11)
    zeros = {8: zero_row(bench), 9: zero_row(bench)}
    bench.send(bench.group_beats(3, 7, 0, 0b11, {8: -5, 9: 3}, zeros))
    await ClockCycles(dut.clk, 40)
    assert [(g["group"], g["muted"], g["group_exp"]) for g in bench.groups[1:]] == [(7, 0, 3)]
    assert len(bench.reads) == 2 * bench.beats_per_row
    assert all(components == [0] * 32 for _, _, _, components in bench.reads)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def exponent_range_ends(dut):
    """A full-scale row at row_exp 31 and rows of magnitude one at row_exp -32, so
    the group exponent lands on each end of its range."""
    bench = await setup(dut)
    cases = [(7, 0b1, {8: 31}, {8: [32767, -5, 0, 100]}),
             (8, 0b11, {8: -32, 9: -32}, {8: [1, 0, -1, 0], 9: [0, 1, 0, 0]})]
    for group, own_mask, exponents, values in cases:
        bench.reads.clear()
        data = {row: zero_row(bench) for row in exponents}
        for row, components in values.items():
            data[row][0][:len(components)] = components
        await bench.push_task(slot=4, group=group, own_mask=own_mask)
        bench.send(bench.group_beats(4, group, 0, own_mask, exponents, data))
        await ClockCycles(dut.clk, 40)

        group_exp, expected = normalize({row: (exponents[row], sum(data[row], []))
                                         for row in exponents})
        assert bench.groups[-1]["group"] == group, f"group {group} not handed over"
        assert bench.groups[-1]["group_exp"] == group_exp, \
            f"group {group}: group_exp {bench.groups[-1]['group_exp']}, expected {group_exp}"
        assert len(bench.reads) == len(exponents) * bench.beats_per_row
        for _, row, beat, components in bench.reads:
            assert components == expected[row][32 * beat:32 * (beat + 1)], \
                f"group {group} row {row} beat {beat}"
    assert [g["group_exp"] for g in bench.groups] == [31, -46]
    assert bench.errors == []


@cocotb.test(timeout_time=200, timeout_unit="us")
async def lost_groups_mute_only_themselves(dut):
    """Groups 30 and 31 merged by a missing tlast mute 30 and 31 only."""
    bench = await setup(dut)
    rng = random.Random(11)
    slot = 7
    sent = {}
    bench.feed_tasks([dict(slot=slot, group=group, own_mask=0b11) for group in range(28, 36)])
    # Group 27 is older than every dispatched group and is drained
    stale = {8: one_row(bench, 99), 9: one_row(bench, 98)}
    bench.send(bench.group_beats(slot, 27, 0, 0b11, {8: 0, 9: 0}, stale))
    for group in range(28, 36):
        exponents = {8: rng.randint(-4, 4), 9: rng.randint(-4, 4)}
        data = {row: [[rng.randint(-2000, 2000) for _ in range(32)]
                      for _ in range(bench.beats_per_row)] for row in exponents}
        sent[group] = (exponents, data)
        bench.send(bench.group_beats(slot, group, 0, 0b11, exponents, data,
                                     drop_last=(group == 30), drop_start=(group == 31)))
    await ClockCycles(dut.clk, 120)

    order = [(g["group"], g["muted"]) for g in bench.groups]
    assert order == [(28, 0), (29, 0), (30, 1), (31, 1), (32, 0), (33, 0), (34, 0), (35, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, slot, 27), (ERR_GROUP_MALFORMED, slot, 30),
                            (ERR_GROUP_ORDER, slot, 31)]
    assert bench.malformed == 3
    checked = 0
    for key, row, beat, components in bench.reads:
        exponents, data = sent[key[1]]
        group_exp, expected = normalize({r: (exponents[r], sum(data[r], [])) for r in exponents})
        got = [g["group_exp"] for g in bench.groups if g["group"] == key[1]][0]
        assert got == group_exp
        assert components == expected[row][32 * beat:32 * (beat + 1)]
        checked += 1
    assert checked == 6 * 2 * bench.beats_per_row


@cocotb.test(timeout_time=200, timeout_unit="us")
async def abandon_and_reset(dut):
    """An abandoned slot leaves no trace, a reset resumes at the next group start."""
    bench = await setup(dut)
    tasks = [dict(slot=9, group=group, own_mask=0b1) for group in range(4)]
    tasks += [dict(slot=10, group=group, own_mask=0b1) for group in range(2)]
    bench.feed_tasks(tasks)
    row = {8: one_row(bench, 64)}
    bench.send(bench.group_beats(9, 0, 0, 0b1, {8: 1}, row))
    await ClockCycles(dut.clk, 10)
    await bench.abandon(9)
    for group in (1, 2):
        bench.send(bench.group_beats(9, group, 0, 0b1, {8: 1}, row))
    for group in (0, 1):
        bench.send(bench.group_beats(10, group, 0, 0b1, {8: 1}, row))
    await ClockCycles(dut.clk, 40)
    assert [(g["slot"], g["group"], g["muted"]) for g in bench.groups] == \
        [(9, 0, 0), (10, 0, 0), (10, 1, 0)]
    # 64 has its top bit at 6, so the key is 7 and the group exponent -7
    assert [g["group_exp"] for g in bench.groups] == [-7, -7, -7]
    assert len(bench.reads) == 3 * bench.beats_per_row
    for _, _, beat, components in bench.reads:
        assert components == [64 << 8 if (beat, index) == (0, 0) else 0 for index in range(32)]
    assert bench.errors == []

    # Reset with a group half sent, then its tail and a whole group
    two_rows = {8: one_row(bench, 5), 9: one_row(bench, 6)}
    beats = bench.group_beats(11, 0, 0, 0b11, {8: 0, 9: 0}, two_rows)
    dut.rst_n.value = 0
    bench.beat_queue.clear()
    await ClockCycles(dut.clk, 2)
    assert int(dut.s_chan_tready.value) == 0
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_chan_tready.value) == 0
    await RisingEdge(dut.clk)
    bench.groups.clear()
    bench.reads.clear()
    await bench.push_task(slot=11, group=0, own_mask=0b11)
    bench.send(beats[len(beats) // 2:])
    bench.send(beats)
    await ClockCycles(dut.clk, 40)
    assert [(g["slot"], g["group"], g["muted"]) for g in bench.groups] == [(11, 0, 0)]
    assert bench.errors == []


@cocotb.test(timeout_time=200, timeout_unit="us")
async def abandon_mid_group(dut):
    """A group cut by the abandon of its slot is drained and its entry reused."""
    bench = await setup(dut)
    tasks = [dict(slot=12, group=group, own_mask=0b111) for group in range(2)]
    tasks += [dict(slot=13, group=group, own_mask=0b1) for group in range(6)]
    bench.feed_tasks(tasks)
    rows = {8 + u: one_row(bench, 100 + u) for u in range(3)}
    cut = bench.group_beats(12, 0, 0, 0b111, {8: 0, 9: 0, 10: 0}, rows)
    half = len(cut) // 2
    bench.send(cut[:half])
    await ClockCycles(dut.clk, 20)
    assert len(bench.accepted_cycles) == half
    await bench.abandon(12)
    bench.send(cut[half:])
    bench.send(bench.group_beats(12, 1, 0, 0b111, {8: 0, 9: 0, 10: 0}, rows))
    for group in range(6):
        bench.send(bench.group_beats(13, group, 0, 0b1, {8: 0}, {8: one_row(bench, group + 1)}))
    await ClockCycles(dut.clk, 120)
    assert [(g["slot"], g["group"], g["muted"]) for g in bench.groups] == \
        [(13, group, 0) for group in range(6)]
    assert [g["buf_index"] for g in bench.groups] == [0, 1, 2, 3, 0, 1]
    for key, _, beat, components in bench.reads:
        value = key[1] + 1
        # Value v has its top bit at floor(log2 v), so the row is shifted up to bit 14
        expected = value << (14 - (value.bit_length() - 1))
        assert components == [expected if (beat, index) == (0, 0) else 0 for index in range(32)]
    assert bench.errors == []


def single_row_group(bench, slot, group, value=1):
    return bench.group_beats(slot, group, 0, 0b1, {8: 0}, {8: one_row(bench, value)})


def outcomes(bench):
    return [(g["slot"], g["group"], g["muted"]) for g in bench.groups]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def abandoned_slots_drain(dut):
    """Estimates of two abandoned slots drain silently, with and without a task
    queued."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    await bench.abandon(5)
    await ClockCycles(dut.clk, 2)
    await bench.abandon(6)
    await ClockCycles(dut.clk, 2)
    await bench.push_task(slot=7, group=0, own_mask=0b1)
    for slot, group in [(5, 3), (5, 4), (6, 0), (7, 0)]:
        bench.send(single_row_group(bench, slot, group))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(7, 0, 0)]
    assert bench.errors == []

    # Nothing expected: the groups drain at once and never hold the stream
    await bench.abandon(20)
    await ClockCycles(dut.clk, 2)
    await bench.abandon(21)
    await ClockCycles(dut.clk, 2)
    sent = len(bench.accepted_cycles)
    groups = [single_row_group(bench, 20, 1), single_row_group(bench, 21, 0),
              single_row_group(bench, 21, 1)]
    bench.send(sum(groups, []))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == sum(len(beats) for beats in groups)
    assert outcomes(bench) == [(7, 0, 0)]
    assert bench.errors == []

    await bench.push_task(slot=22, group=0, own_mask=0b1)
    bench.send(single_row_group(bench, 22, 0))
    await ClockCycles(dut.clk, 60)
    assert not bench.beat_queue
    assert outcomes(bench) == [(7, 0, 0), (22, 0, 0)]
    assert bench.errors == []
    assert bench.malformed == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def abandoned_slots_capacity(dut):
    """Four abandoned slots are kept, a repeated abandon takes no entry."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    for slot in (30, 31, 32, 33, 34, 34):
        await bench.abandon(slot)
        await ClockCycles(dut.clk, 1)
    bench.feed_tasks([dict(slot=35, group=0, own_mask=0b1)])
    await ClockCycles(dut.clk, 4)
    for slot in (31, 34, 30, 35):
        bench.send(single_row_group(bench, slot, 0))
    await ClockCycles(dut.clk, 80)
    # Slot 30 was pushed out by the fifth abandon and counts as earlier than slot 35
    assert outcomes(bench) == [(35, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 30, 0)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def abandoned_slot_ages_out(dut):
    """An abandoned slot is forgotten 64 slots on, and its number is live after the wrap."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    await bench.abandon(40)
    await bench.push_task(slot=103, group=0, own_mask=0b1)
    bench.send(single_row_group(bench, 40, 0))
    bench.send(single_row_group(bench, 103, 0))
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(103, 0, 0)]
    assert bench.errors == []

    # Slot 104 puts slot 40 64 slots behind the newest one
    await bench.push_task(slot=104, group=0, own_mask=0b1)
    await bench.push_task(slot=104, group=1, own_mask=0b1)
    for slot, group in [(104, 0), (40, 1), (104, 1)]:
        bench.send(single_row_group(bench, slot, group))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench)[1:] == [(104, 0, 0), (104, 1, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 40, 1)]

    # Slot numbers run on through 200 and wrap round to 40
    for slot in (200, 40):
        await bench.push_task(slot=slot, group=0, own_mask=0b1)
        bench.send(single_row_group(bench, slot, 0, value=slot))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench)[3:] == [(200, 0, 0), (40, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 40, 1)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def dead_task_passes_marks(dut):
    """A calibration take or an order start of a task whose slot is abandoned
    leaves with the next task taken from the head, whether the task was still
    queued or its group was being received."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)

    def marks(**values):
        return {"cal": dict({"take": 0, "row": 1, "enable": 1, "count": 7}, **values)}

    def seen(group):
        return (group["slot"], group["group"], group["muted"], group["order_start"],
                group["cal"]["take"], group["cal"]["count"])

    # Queued task of slot 50 dropped, group of slot 51 has three rows
    await bench.push_task(slot=50, group=0, own_mask=0b1, order_start=1, **marks(take=1))
    await bench.abandon(50)
    await bench.push_task(slot=51, group=0, own_mask=0b111, **marks(count=8))
    await bench.push_task(slot=51, group=1, own_mask=0b1, **marks(count=8))
    rows = {8 + u: one_row(bench, 10 + u) for u in range(3)}
    bench.send(bench.group_beats(51, 0, 0, 0b111, {8: 0, 9: 0, 10: 0}, rows))
    bench.send(single_row_group(bench, 51, 1))
    await ClockCycles(dut.clk, 60)
    assert [seen(group) for group in bench.groups] == [(51, 0, 0, 1, 1, 8), (51, 1, 0, 0, 0, 8)]

    # Group of slot 52 cut by its abandon, the take goes to a muted group of slot 53
    bench.groups.clear()
    await bench.push_task(slot=52, group=0, own_mask=0b111, **marks(take=1, count=9))
    await bench.push_task(slot=53, group=0, own_mask=0b1, **marks(count=9))
    await bench.push_task(slot=53, group=1, own_mask=0b1, **marks(count=9))
    cut = bench.group_beats(52, 0, 0, 0b111, {8: 0, 9: 0, 10: 0}, rows)
    bench.send(cut[:1])
    await ClockCycles(dut.clk, 20)
    await bench.abandon(52)
    bench.send(cut[1:])
    bench.send(single_row_group(bench, 53, 1))
    await ClockCycles(dut.clk, 60)
    assert [seen(group) for group in bench.groups] == [(53, 0, 1, 0, 1, 9), (53, 1, 0, 0, 0, 9)]
    assert bench.errors == [(ERR_GROUP_ORDER, 53, 0)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def slot_named_again(dut):
    """A slot named again by an abandon moves to the newest place, so the slot
    that is then oldest leaves first."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    for slot in (10, 15, 16, 17, 15):
        await bench.abandon(slot)
        await ClockCycles(dut.clk, 1)

    # Slot 15 named again takes no second place, so slot 10 is still kept and
    # its groups drain silently against the task of slot 22
    await bench.push_task(slot=22, group=0, own_mask=0b1)
    sent = len(bench.accepted_cycles)
    groups = [single_row_group(bench, 10, group) for group in range(3)]
    bench.send(sum(groups, []))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == sum(len(beats) for beats in groups)
    assert bench.errors == []

    for slot in (18, 19):
        await bench.abandon(slot)
        await ClockCycles(dut.clk, 1)

    # Slot 15 is among the last four distinct slots named (19, 18, 15, 17)
    sent = len(bench.accepted_cycles)
    groups = [single_row_group(bench, 15, group) for group in range(3)]
    bench.send(sum(groups, []))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == sum(len(beats) for beats in groups)
    assert bench.errors == []

    # Slots 16 and 10 were forgotten, so their groups are earlier than the
    # expected one
    bench.send(single_row_group(bench, 16, 0))
    bench.send(single_row_group(bench, 10, 3))
    bench.send(single_row_group(bench, 22, 0))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(22, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 16, 0), (ERR_GROUP_ORDER, 10, 3)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def abandon_far_behind(dut):
    """An abandon 64 or more slots behind the newest slot becomes the newest
    slot and is remembered. One 0 to 63 slots behind leaves it alone."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    await bench.push_task(slot=200, group=0, own_mask=0b1)
    bench.send(single_row_group(bench, 200, 0))
    await ClockCycles(dut.clk, 30)
    assert outcomes(bench) == [(200, 0, 0)]

    # Slot 190 is 10 behind and remembered. Slot 100 is 100 behind, becomes
    # the newest slot and forgets 190, which now lies later than it. Slot 70
    # is 30 behind 100 and leaves the newest slot at 100. The order restarts
    # at 101, and the groups of 100 and 70 drain against its task.
    for slot in (190, 100, 70):
        await bench.abandon(slot)
        await ClockCycles(dut.clk, 1)
    await bench.push_task(slot=101, group=0, own_mask=0b1, order_start=1)
    sent = len(bench.accepted_cycles)
    groups = [single_row_group(bench, 100, 0), single_row_group(bench, 100, 1),
              single_row_group(bench, 70, 0)]
    bench.send(sum(groups, []))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == sum(len(beats) for beats in groups)
    assert bench.errors == []
    bench.send(single_row_group(bench, 101, 0))
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(200, 0, 0), (101, 0, 0)]
    assert bench.errors == []

    # The order restarts at 195, and the group of the forgotten slot 190 is
    # compared with it like any other
    await bench.push_task(slot=195, group=0, own_mask=0b1, order_start=1)
    bench.send(single_row_group(bench, 190, 0))
    bench.send(single_row_group(bench, 195, 0))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(200, 0, 0), (101, 0, 0), (195, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 190, 0)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def abandon_drops_held_tasks(dut):
    """An abandon drops the tasks of its slot held at that time, a task handed
    over in the same cycle included. After a renew of the slot its tasks are
    taken again, and its groups are matched with them."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)

    def seen(group):
        return (group["slot"], group["group"], group["muted"], group["order_start"],
                group["cal"]["take"])

    # Slot 40 accepted anew after its abandon: its stale group drains, the
    # group sent after its order start is computed
    await bench.push_task(slot=38, group=0, own_mask=0b1)
    await bench.abandon(40)
    bench.send(single_row_group(bench, 40, 0))
    bench.send(single_row_group(bench, 38, 0))
    await ClockCycles(dut.clk, 40)
    await bench.renew(40, slot=40, group=0, own_mask=0b1, order_start=1)
    bench.send(single_row_group(bench, 40, 0, value=3))
    await ClockCycles(dut.clk, 40)
    assert [seen(group) for group in bench.groups] == [(38, 0, 0, 0, 0), (40, 0, 0, 1, 0)]
    assert bench.errors == []

    # Two tasks of slot 50 queued before its abandon are dropped, the later
    # task of slot 50 is taken and carries the take of the first
    bench.groups.clear()
    await bench.push_task(slot=50, group=0, own_mask=0b1, cal={"take": 1})
    await bench.push_task(slot=50, group=1, own_mask=0b1)
    await ClockCycles(dut.clk, 4)
    await bench.abandon(50)
    await ClockCycles(dut.clk, 2)
    await bench.renew(50)
    await bench.push_task(slot=50, group=0, own_mask=0b1, order_start=1)
    bench.send(single_row_group(bench, 50, 0))
    await ClockCycles(dut.clk, 40)
    assert [seen(group) for group in bench.groups] == [(50, 0, 0, 1, 1)]
    assert bench.errors == []

    # A task of slot 60 handed over in the cycle of the abandon of slot 60 is
    # dropped. Its group drains against the task of slot 61, and a task of
    # slot 60 after its renew is computed.
    bench.groups.clear()
    await bench.push_task_abandoned(slot=60, group=0, own_mask=0b1)
    await bench.push_task(slot=61, group=0, own_mask=0b1)
    bench.send(single_row_group(bench, 60, 0))
    bench.send(single_row_group(bench, 61, 0))
    await ClockCycles(dut.clk, 30)
    await bench.renew(60, slot=60, group=5, own_mask=0b1, order_start=1)
    bench.send(single_row_group(bench, 60, 5))
    await ClockCycles(dut.clk, 40)
    assert [seen(group) for group in bench.groups] == [(61, 0, 0, 0, 0), (60, 5, 0, 1, 0)]
    assert bench.errors == []
    assert bench.malformed == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def remembered_group_before_renew(dut):
    """A group of a remembered slot drains silently at once, also with no group
    expected. After the renew of its slot a group sent anew is matched with
    the slot's task and computed, whether the task comes with the renew or
    later."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    await bench.push_task(slot=5, group=0, own_mask=0b1)
    bench.send(single_row_group(bench, 5, 0))
    await ClockCycles(dut.clk, 30)
    assert outcomes(bench) == [(5, 0, 0)]

    # Slot 6 declared late, its estimates sent before its descriptor
    exponents = {8: 1, 9: -2, 10: 0}
    stale = bench.group_beats(6, 0, 0, 0b111, exponents,
                              {8 + u: one_row(bench, 20 + u) for u in range(3)})
    await bench.abandon(6)
    sent = len(bench.accepted_cycles)
    bench.send(stale)
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == len(stale)
    assert outcomes(bench) == [(5, 0, 0)]
    assert bench.errors == []

    # Task with the renew, group sent after it
    bench.reads.clear()
    rows = {8 + u: one_row(bench, 50 - 3 * u) for u in range(3)}
    await bench.renew(6, slot=6, group=0, own_mask=0b111, order_start=1)
    bench.send(bench.group_beats(6, 0, 0, 0b111, exponents, rows))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(5, 0, 0), (6, 0, 0)]
    assert bench.errors == []
    group_exp, expected = normalize({row: (exponents[row], sum(rows[row], [])) for row in rows})
    assert bench.groups[-1]["group_exp"] == group_exp
    assert len(bench.reads) == 3 * bench.beats_per_row
    for _, row, beat, components in bench.reads:
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"row {row} beat {beat}"

    # Slot 7 renewed well before its task, as when the task queue is full. The
    # stale group drains, the groups sent after the renew wait for the tasks.
    await bench.abandon(7)
    sent = len(bench.accepted_cycles)
    stale = bench.group_beats(7, 0, 0, 0b111, exponents,
                              {8 + u: one_row(bench, 30 + u) for u in range(3)})
    bench.send(stale)
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == len(stale)
    await bench.renew(7)
    sent = len(bench.accepted_cycles)
    bench.reads.clear()
    bench.send(bench.group_beats(7, 0, 0, 0b111, exponents, rows))
    bench.send(single_row_group(bench, 7, 1, value=6))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == BEAT_FIFO_DEPTH
    assert outcomes(bench) == [(5, 0, 0), (6, 0, 0)]
    await bench.push_task(slot=7, group=0, own_mask=0b111)
    await bench.push_task(slot=7, group=1, own_mask=0b1)
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(5, 0, 0), (6, 0, 0), (7, 0, 0), (7, 1, 0)]
    assert bench.errors == []
    assert bench.malformed == 0
    seven = [read for read in bench.reads if read[0] == (7, 0)]
    assert len(seven) == 3 * bench.beats_per_row
    for _, row, beat, components in seven:
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"row {row} beat {beat}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def dead_head_expects_no_group(dut):
    """A group of a remembered slot drains at once with no task at the head. A
    task dropped at the head is not an expected group, so a waiting group of
    another slot does not mute it and is matched with its own task."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    await bench.abandon(12)
    sent = len(bench.accepted_cycles)
    drained = single_row_group(bench, 12, 0, value=7)
    waiting = single_row_group(bench, 13, 0, value=8)
    bench.send(drained + waiting)
    await ClockCycles(dut.clk, 20)
    assert len(bench.accepted_cycles) - sent == len(drained) + min(len(waiting), BEAT_FIFO_DEPTH)

    # Slot 11 is abandoned in the cycle in which its task reaches the head
    await bench.push_task(slot=11, group=0, own_mask=0b1)
    await bench.abandon(11)
    await ClockCycles(dut.clk, 20)
    assert outcomes(bench) == []
    assert bench.errors == []

    await bench.push_task(slot=13, group=0, own_mask=0b1)
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(13, 0, 0)]
    assert bench.errors == []
    _, expected = normalize({8: (0, sum(one_row(bench, 8), []))})
    assert len(bench.reads) == bench.beats_per_row
    for _, row, beat, components in bench.reads:
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"row {row} beat {beat}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def renew_with_start_beat(dut):
    """A renew frees its slot for a group start judged in the same cycle, so
    that group waits for its task or is compared with the expected group of
    another slot. A renew one cycle later finds the group drained."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)

    # No group expected: the group waits for the task of its slot
    await bench.abandon(70)
    await ClockCycles(dut.clk, 2)
    await bench.start_beat_with_renew(single_row_group(bench, 70, 0, value=9), 70)
    await ClockCycles(dut.clk, 10)
    assert outcomes(bench) == []
    await bench.push_task(slot=70, group=0, own_mask=0b1, order_start=1)
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(70, 0, 0)]
    assert bench.errors == []

    # The group of slot 72 overtakes the expected group of slot 71, which is
    # written as muted. The group then waits for its own task.
    await bench.abandon(72)
    await bench.push_task(slot=71, group=0, own_mask=0b1)
    await ClockCycles(dut.clk, 2)
    rows = {8: one_row(bench, 300), 9: one_row(bench, -41)}
    beats = bench.group_beats(72, 0, 0, 0b11, {8: 2, 9: 3}, rows)
    await bench.start_beat_with_renew(beats, 72)
    await ClockCycles(dut.clk, 10)
    assert outcomes(bench) == [(70, 0, 0), (71, 0, 1)]
    bench.reads.clear()
    await bench.push_task(slot=72, group=0, own_mask=0b11)
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(70, 0, 0), (71, 0, 1), (72, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 71, 0)]
    group_exp, expected = normalize({8: (2, sum(rows[8], [])), 9: (3, sum(rows[9], []))})
    assert bench.groups[-1]["group_exp"] == group_exp
    assert len(bench.reads) == 2 * bench.beats_per_row
    for _, row, beat, components in bench.reads:
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"row {row} beat {beat}"

    # Renewed one cycle late: the group of slot 74 is drained, and its task
    # takes the group sent again
    await bench.abandon(74)
    await ClockCycles(dut.clk, 2)
    await bench.start_beat_with_renew(single_row_group(bench, 74, 0, value=5), 74, delay=1)
    await ClockCycles(dut.clk, 10)
    assert not bench.beat_queue
    await bench.push_task(slot=74, group=0, own_mask=0b1)
    await ClockCycles(dut.clk, 10)
    assert outcomes(bench) == [(70, 0, 0), (71, 0, 1), (72, 0, 0)]
    bench.reads.clear()
    bench.send(single_row_group(bench, 74, 0, value=11))
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(70, 0, 0), (71, 0, 1), (72, 0, 0), (74, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 71, 0)]
    _, expected = normalize({8: (0, sum(one_row(bench, 11), []))})
    assert len(bench.reads) == bench.beats_per_row
    for _, row, beat, components in bench.reads:
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"row {row} beat {beat}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def renew_names_one_slot(dut):
    """A renew of a slot that is not remembered changes nothing, and a renew of
    a remembered slot forgets that slot alone."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    for slot in (80, 81):
        await bench.abandon(slot)
    await bench.renew(82)
    await bench.push_task(slot=83, group=0, own_mask=0b1)
    for slot in (80, 81, 83):
        bench.send(single_row_group(bench, slot, 0))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(83, 0, 0)]
    assert bench.errors == []

    # Slot 84 renewed with 85 and 86 remembered
    for slot in (84, 85, 86):
        await bench.abandon(slot)
    await bench.renew(84, slot=84, group=0, own_mask=0b1)
    await bench.push_task(slot=87, group=0, own_mask=0b1)
    for slot in (85, 84, 86, 87):
        bench.send(single_row_group(bench, slot, 0))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(83, 0, 0), (84, 0, 0), (87, 0, 0)]
    assert bench.errors == []


@cocotb.test(timeout_time=200, timeout_unit="us")
async def abandon_after_renew(dut):
    """An abandon after a renew remembers the slot again and drops the tasks of
    the slot queued since the renew."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)

    def seen(group):
        return (group["slot"], group["group"], group["muted"], group["order_start"],
                group["cal"]["take"])

    await bench.abandon(90)
    await ClockCycles(dut.clk, 2)
    await bench.renew(90, slot=90, group=0, own_mask=0b1, order_start=1, cal={"take": 1})
    await bench.push_task(slot=90, group=1, own_mask=0b1)
    await bench.abandon(90)
    await bench.push_task(slot=91, group=0, own_mask=0b1)
    for slot, group in [(90, 0), (90, 1), (91, 0)]:
        bench.send(single_row_group(bench, slot, group))
    await ClockCycles(dut.clk, 60)
    assert [seen(group) for group in bench.groups] == [(91, 0, 0, 1, 1)]
    assert bench.errors == []

    # Renewed with its task and abandoned in the next cycle
    await bench.renew(92, slot=92, group=0, own_mask=0b1)
    await bench.abandon(92)
    await bench.push_task(slot=93, group=0, own_mask=0b1)
    for slot in (92, 93):
        bench.send(single_row_group(bench, slot, 0))
    await ClockCycles(dut.clk, 60)
    assert [seen(group) for group in bench.groups][1:] == [(93, 0, 0, 0, 0)]
    assert bench.errors == []
    assert bench.malformed == 0


# ----------------------------------------------------------------------------
# Forget on a descriptor push
# ----------------------------------------------------------------------------

def check_reads(bench, key, exponents, rows):
    """Group exponent and reads of a computed group against the model."""
    group_exp, expected = normalize({row: (exponents[row], sum(rows[row], [])) for row in rows})
    assert [g["group_exp"] for g in bench.groups if (g["slot"], g["group"]) == key] == [group_exp]
    reads = [read for read in bench.reads if read[0] == key]
    assert len(reads) == len(rows) * bench.beats_per_row, f"group {key}"
    for _, row, beat, components in reads:
        assert components == expected[row][32 * beat:32 * (beat + 1)], \
            f"group {key} row {row} beat {beat}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def forget_frees_slot(dut):
    """A forget frees a remembered slot from the next cycle on. A group of the
    slot that started before it drains silently to its end, and one that
    starts after it waits for its task or is matched with a queued one. The
    other remembered slots stay remembered."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    exponents = {8: 1, 9: -2, 10: 0}

    # Newest slot 32, so that the tasks of slots 30 and 31 leave it in place
    for slot in (32, 31, 30):
        await bench.abandon(slot)
        await ClockCycles(dut.clk, 1)

    # Started two cycles before the forget. The start beat is offered outside
    # the source, so the source counts the other beats only.
    stale = bench.group_beats(30, 0, 0, 0b111, exponents,
                              {8 + u: one_row(bench, 20 + u) for u in range(3)})
    sent = len(bench.accepted_cycles)
    await bench.start_beat_with(stale, lambda: bench.forget(30), delay=2)
    await ClockCycles(dut.clk, 30)
    assert len(bench.accepted_cycles) - sent == len(stale) - 1
    assert outcomes(bench) == []
    assert bench.errors == []

    # Sent after the forget with no group expected
    rows = {8 + u: one_row(bench, 40 - 3 * u) for u in range(3)}
    sent = len(bench.accepted_cycles)
    bench.send(bench.group_beats(30, 0, 0, 0b111, exponents, rows))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == BEAT_FIFO_DEPTH
    assert outcomes(bench) == []
    await bench.push_task(slot=30, group=0, own_mask=0b111)
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(30, 0, 0)]
    assert bench.errors == []
    check_reads(bench, (30, 0), exponents, rows)

    # Slot 31 forgotten with its task queued next. The group of slot 32,
    # still remembered, drains silently ahead of it.
    await bench.forget(31)
    await bench.push_task(slot=31, group=0, own_mask=0b1)
    rows = {8: one_row(bench, 77)}
    bench.send(single_row_group(bench, 32, 0, value=5))
    bench.send(bench.group_beats(31, 0, 0, 0b1, {8: -1}, rows))
    await ClockCycles(dut.clk, 60)
    assert not bench.beat_queue
    assert outcomes(bench) == [(30, 0, 0), (31, 0, 0)]
    assert bench.errors == []
    assert bench.malformed == 0
    check_reads(bench, (31, 0), {8: -1}, rows)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def forget_with_abandon_keeps_slot(dut):
    """A forget and an abandon of the same slot in one cycle leave the slot
    remembered, whether or not it was remembered before, and a group start
    judged in that cycle drains."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    await bench.abandon(50)
    await ClockCycles(dut.clk, 1)
    await bench.forget(50, valid=1, slot=50)
    await ClockCycles(dut.clk, 1)
    await bench.forget(52, valid=1, slot=52)
    await ClockCycles(dut.clk, 2)

    # No group expected: the groups drain at once
    sent = len(bench.accepted_cycles)
    groups = [single_row_group(bench, 50, 0), single_row_group(bench, 52, 0)]
    bench.send(sum(groups, []))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == sum(len(beats) for beats in groups)
    assert outcomes(bench) == []
    assert bench.errors == []

    # With slot 53 expected they drain silently, not as earlier groups
    await bench.push_task(slot=53, group=0, own_mask=0b1)
    for slot, group in [(50, 1), (52, 1), (53, 0)]:
        bench.send(single_row_group(bench, slot, group))
    await ClockCycles(dut.clk, 60)
    assert not bench.beat_queue
    assert outcomes(bench) == [(53, 0, 0)]
    assert bench.errors == []

    # Start beat of slot 55 judged in the cycle of both, with slot 56
    # expected. It drains silently then and there, not as an earlier group.
    await bench.push_task(slot=56, group=0, own_mask=0b1)
    beats = bench.group_beats(55, 0, 0, 0b111, {8: 0, 9: 0, 10: 0},
                              {8 + u: one_row(bench, 9 + u) for u in range(3)})
    await bench.start_beat_with(beats, lambda: bench.forget(55, valid=1, slot=55))
    await ClockCycles(dut.clk, 20)
    assert not bench.beat_queue
    bench.send(single_row_group(bench, 55, 1))
    bench.send(single_row_group(bench, 56, 0))
    await ClockCycles(dut.clk, 40)
    assert not bench.beat_queue
    assert outcomes(bench) == [(53, 0, 0), (56, 0, 0)]
    assert bench.errors == []
    assert bench.malformed == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def forget_with_start_beat(dut):
    """A forget frees its slot for a group start judged in the same cycle, so
    that group waits for its task or is compared with the expected group of
    another slot. A forget one cycle later finds the group drained."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)

    # No group expected: the group waits for the task of its slot
    await bench.abandon(110)
    await ClockCycles(dut.clk, 2)
    rows = {8: one_row(bench, 300), 9: one_row(bench, -41)}
    exponents = {8: 2, 9: 3}
    await bench.start_beat_with(bench.group_beats(110, 0, 0, 0b11, exponents, rows),
                                lambda: bench.forget(110))
    await ClockCycles(dut.clk, 10)
    assert outcomes(bench) == []
    await bench.push_task(slot=110, group=0, own_mask=0b11, order_start=1)
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(110, 0, 0)]
    assert bench.errors == []
    check_reads(bench, (110, 0), exponents, rows)

    # The group of slot 112 overtakes the expected group of slot 111, which is
    # written as muted. The group then waits for its own task.
    await bench.abandon(112)
    await bench.push_task(slot=111, group=0, own_mask=0b1)
    await ClockCycles(dut.clk, 2)
    rows = {8: one_row(bench, -1000), 9: one_row(bench, 17)}
    await bench.start_beat_with(bench.group_beats(112, 0, 0, 0b11, exponents, rows),
                                lambda: bench.forget(112))
    await ClockCycles(dut.clk, 10)
    assert outcomes(bench) == [(110, 0, 0), (111, 0, 1)]
    await bench.push_task(slot=112, group=0, own_mask=0b11)
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(110, 0, 0), (111, 0, 1), (112, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 111, 0)]
    check_reads(bench, (112, 0), exponents, rows)

    # Forgotten one cycle late: the group of slot 114 drains, and its task
    # takes the group sent again
    await bench.abandon(114)
    await ClockCycles(dut.clk, 2)
    await bench.start_beat_with(single_row_group(bench, 114, 0, value=5),
                                lambda: bench.forget(114), delay=1)
    await ClockCycles(dut.clk, 10)
    assert not bench.beat_queue
    await bench.push_task(slot=114, group=0, own_mask=0b1)
    await ClockCycles(dut.clk, 10)
    assert outcomes(bench) == [(110, 0, 0), (111, 0, 1), (112, 0, 0)]
    rows = {8: one_row(bench, 11)}
    bench.send(bench.group_beats(114, 0, 0, 0b1, {8: 0}, rows))
    await ClockCycles(dut.clk, 40)
    assert outcomes(bench) == [(110, 0, 0), (111, 0, 1), (112, 0, 0), (114, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 111, 0)]
    check_reads(bench, (114, 0), {8: 0}, rows)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def forget_names_one_slot(dut):
    """A forget of a slot that is not remembered changes nothing, neither the
    remembered slots nor the newest slot, even 80 slots ahead of them."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    for slot in (40, 41):
        await bench.abandon(slot)
        await ClockCycles(dut.clk, 1)
    for slot in (120, 42):
        await bench.forget(slot)
        await ClockCycles(dut.clk, 1)

    # No group expected: the groups drain at once
    sent = len(bench.accepted_cycles)
    groups = [single_row_group(bench, 40, 0), single_row_group(bench, 41, 0)]
    bench.send(sum(groups, []))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == sum(len(beats) for beats in groups)
    assert outcomes(bench) == []

    await bench.push_task(slot=43, group=0, own_mask=0b1)
    for slot, group in [(40, 1), (41, 1), (43, 0)]:
        bench.send(single_row_group(bench, slot, group))
    await ClockCycles(dut.clk, 60)
    assert not bench.beat_queue
    assert outcomes(bench) == [(43, 0, 0)]
    assert bench.errors == []
    assert bench.malformed == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def forget_with_renew(dut):
    """A forget and a renew of two different remembered slots in one cycle
    free both, each way round, and leave a third slot remembered. The third
    slot is the earliest, so that it stays behind the newest slot."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    sent = {}
    for kept, first, second in [(60, 61, 62), (64, 65, 66)]:
        for slot in (kept, first, second):
            await bench.abandon(slot)
            await ClockCycles(dut.clk, 1)
        if kept == 60:
            await bench.forget(first, renew=1, slot=second)
        else:
            await bench.forget(second, renew=1, slot=first)
        await bench.push_task(slot=first, group=0, own_mask=0b1)
        await bench.push_task(slot=second, group=0, own_mask=0b11)
        bench.send(single_row_group(bench, kept, 0, value=3))
        for slot, mask in [(first, 0b1), (second, 0b11)]:
            rows = {8 + u: one_row(bench, slot * (u + 1)) for u in range(mask.bit_length())}
            exponents = {row: slot % 5 - row % 3 for row in rows}
            sent[(slot, 0)] = (exponents, rows)
            bench.send(bench.group_beats(slot, 0, 0, mask, exponents, rows))
        await ClockCycles(dut.clk, 60)

    assert not bench.beat_queue
    assert outcomes(bench) == [(61, 0, 0), (62, 0, 0), (65, 0, 0), (66, 0, 0)]
    assert bench.errors == []
    assert bench.malformed == 0
    for key, (exponents, rows) in sent.items():
        check_reads(bench, key, exponents, rows)


# ----------------------------------------------------------------------------
# Expiry of the slot records
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=200, timeout_unit="us")
async def expiry_forgets_drained_slot(dut):
    """A group of a remembered slot drains at once with no group expected.
    After an expiry the slot is forgotten, so a group of it sent with no group
    expected waits, and its task after the pause is matched with it."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    exponents = {8: 1, 9: -2, 10: 0}
    await bench.abandon(12)
    stale = bench.group_beats(12, 0, 0, 0b111, exponents,
                              {8 + u: one_row(bench, 20 + u) for u in range(3)})
    sent = len(bench.accepted_cycles)
    bench.send(stale)
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == len(stale)
    assert outcomes(bench) == []
    assert bench.errors == []

    await bench.expire()
    await ClockCycles(dut.clk, 2)
    rows = {8 + u: one_row(bench, 40 - u) for u in range(3)}
    sent = len(bench.accepted_cycles)
    bench.send(bench.group_beats(12, 0, 0, 0b111, exponents, rows))
    await ClockCycles(dut.clk, 40)
    assert len(bench.accepted_cycles) - sent == BEAT_FIFO_DEPTH
    assert outcomes(bench) == []

    await bench.push_task(slot=12, group=0, own_mask=0b111, order_start=1)
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(12, 0, 0)]
    assert bench.errors == []
    group_exp, expected = normalize({row: (exponents[row], sum(rows[row], [])) for row in rows})
    assert bench.groups[-1]["group_exp"] == group_exp
    assert len(bench.reads) == 3 * bench.beats_per_row
    for _, row, beat, components in bench.reads:
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"row {row} beat {beat}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def expiry_forgets_remembered(dut):
    """Slots 20 and 21 are remembered when the slot records expire, and both
    are forgotten. A late group of slot 20 after the pause is compared with the
    expected group of slot 21 and logged, and slot 21 runs as usual."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    for slot in (20, 21):
        await bench.abandon(slot)
        await ClockCycles(dut.clk, 1)
    await bench.expire()
    await ClockCycles(dut.clk, 2)
    await bench.renew(21, slot=21, group=0, own_mask=0b1, order_start=1)
    for slot in (20, 21):
        bench.send(single_row_group(bench, slot, 0))
    await ClockCycles(dut.clk, 60)
    assert outcomes(bench) == [(21, 0, 0)]
    assert bench.errors == [(ERR_GROUP_ORDER, 20, 0)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def expiry_clears_newest(dut):
    """The newest slot is 100 when the slot records expire, and the expiry
    clears it. The abandon of slot 50 then becomes the newest slot, so slot
    30, abandoned next and 20 slots behind it, leaves 50 remembered. The
    groups of both drain silently against the task of slot 51."""
    bench = await setup(dut)
    await ClockCycles(dut.clk, 2)
    await bench.push_task(slot=100, group=0, own_mask=0b1)
    bench.send(single_row_group(bench, 100, 0))
    await ClockCycles(dut.clk, 30)
    assert outcomes(bench) == [(100, 0, 0)]

    await bench.expire()
    for slot in (50, 30):
        await bench.abandon(slot)
        await ClockCycles(dut.clk, 1)
    await bench.push_task(slot=51, group=0, own_mask=0b1, order_start=1)
    for slot in (50, 30, 51):
        bench.send(single_row_group(bench, slot, 0))
    await ClockCycles(dut.clk, 60)
    assert not bench.beat_queue
    assert outcomes(bench) == [(100, 0, 0), (51, 0, 0)]
    assert bench.errors == []


@cocotb.test(timeout_time=200, timeout_unit="us")
async def queues_full(dut):
    """A stalled engine fills the buffer and the group queue, and nothing is lost."""
    bench = await setup(dut)
    bench.engine_ready = False
    masks = [0b1] * 12 + [0b111] * 2
    bench.feed_tasks([dict(slot=2, group=group, own_mask=masks[group]) for group in range(14)])
    for group in list(range(4)) + [12, 13]:
        rows = [8 + u for u in range(3) if masks[group] >> u & 1]
        bench.send(bench.group_beats(2, group, 0, masks[group], {row: 0 for row in rows},
                                     {row: one_row(bench, group + 1) for row in rows}))
    await ClockCycles(dut.clk, 60)
    assert len(bench.beat_queue) > 0, "stream not held with the queues full"
    assert int(dut.s_chan_tready.value) == 0
    bench.engine_ready = True
    await ClockCycles(dut.clk, 150)
    expected = [(group, int(4 <= group < 12)) for group in range(14)]
    assert [(g["group"], g["muted"]) for g in bench.groups] == expected
    assert bench.errors == [(ERR_GROUP_ORDER, 2, group) for group in range(4, 12)]
    assert len(bench.reads) == 10 * bench.beats_per_row
    for key, _, beat, components in bench.reads:
        value = key[1] + 1
        expected_value = value << (14 - (value.bit_length() - 1))
        assert components == [expected_value if (beat, index) == (0, 0) else 0
                              for index in range(32)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def full_rate(dut):
    """Back-to-back groups are taken one beat per cycle, full-scale values included."""
    bench = await setup(dut)
    rng = random.Random(5)
    sent = {}
    beats = []
    for group in range(4):
        await bench.push_task(slot=1, group=group, own_mask=0b1001, null_mask=0b100)
        exponents = {2: rng.randint(-31, 31), 8: rng.randint(-3, 3), 11: rng.randint(-3, 3)}
        data = {row: [[rng.choice([-32768, 32767, rng.randint(-300, 300)])
                       for _ in range(32)] for _ in range(bench.beats_per_row)]
                for row in exponents}
        sent[group] = (exponents, data)
        beats += bench.group_beats(1, group, 0b100, 0b1001, exponents, data)
    bench.engine_ready = False
    bench.send(beats)
    await ClockCycles(dut.clk, len(beats) + 10)
    cycles = bench.accepted_cycles
    assert len(cycles) == len(beats)
    assert cycles[-1] - cycles[0] == len(beats) - 1, "s_chan_tready dropped inside the burst"
    bench.engine_ready = True
    await ClockCycles(dut.clk, 80)
    assert [g["group"] for g in bench.groups] == [0, 1, 2, 3]
    for key, row, beat, components in bench.reads:
        exponents, data = sent[key[1]]
        group_exp, expected = normalize({r: (exponents[r], sum(data[r], [])) for r in exponents})
        assert [g["group_exp"] for g in bench.groups if g["group"] == key[1]][0] == group_exp
        assert components == expected[row][32 * beat:32 * (beat + 1)]
        assert max(abs(v) for v in components) < 1 << 15
    assert len(bench.reads) == 4 * 3 * bench.beats_per_row
    assert bench.errors == []


# ----------------------------------------------------------------------------
# Random stream and matching model
# ----------------------------------------------------------------------------

def task_rows(null_mask, own_mask):
    return [n for n in range(8) if null_mask >> n & 1] + \
        [8 + u for u in range(16) if own_mask >> u & 1]


def user_fields(user):
    return {"slot": user & 0xFF, "group": user >> 8 & 0x7F, "neighbor": user >> 15 & 1,
            "row": user >> 16 & 0xF, "row_exp": signed(user >> 20 & 0x3F, 6),
            "start": user >> 26 & 1}


def split_arrivals(beats):
    """Groups as seen on the stream: from a group start to tlast or the next start."""
    arrivals = []
    current = None
    for beat in beats:
        start = user_fields(beat[1])["start"]
        if start:
            if current is not None:
                arrivals.append((current, False))
            current = [beat]
        elif current is not None:
            current.append(beat)
        if current is not None and beat[2]:
            arrivals.append((current, True))
            current = None
    if current is not None:
        arrivals.append((current, False))
    return arrivals


def well_formed(arrival, ended, task, beats_per_row):
    if not ended:
        return False
    rows = task_rows(task["null_mask"], task["own_mask"])
    if len(arrival) != len(rows) * beats_per_row:
        return False
    for index, (_, user, last) in enumerate(arrival):
        fields = user_fields(user)
        row = rows[index // beats_per_row]
        if (fields["slot"], fields["group"]) != (task["slot"], task["group"]):
            return False
        if fields["neighbor"] != int(row < 8) or fields["row"] != (row if row < 8 else row - 8):
            return False
        if index % beats_per_row and (user & ~(1 << 26)) != (arrival[index - 1][1] & ~(1 << 26)):
            return False
        if fields["start"] != int(index == 0) or last != int(index == len(arrival) - 1):
            return False
    return True


def slot_later(a, b):
    diff = (a - b) & 0xFF
    return diff != 0 and not diff & 0x80


def expected_outcome(tasks, beats, beats_per_row):
    """Expected groups and errors over whole arrivals, with every task dispatched."""
    pending = collections.deque(tasks)
    outputs = []
    errors = []
    for arrival, ended in split_arrivals(beats):
        fields = user_fields(arrival[0][1])
        key = (fields["slot"], fields["group"])
        while pending:
            head = pending[0]
            head_key = (head["slot"], head["group"])
            later = slot_later(key[0], head_key[0]) or (key[0] == head_key[0]
                                                        and key[1] > head_key[1])
            if later:
                outputs.append((head_key, 1))
                errors.append((ERR_GROUP_ORDER,) + head_key)
                pending.popleft()
                continue
            if key == head_key:
                pending.popleft()
                if well_formed(arrival, ended, head, beats_per_row):
                    outputs.append((head_key, 0))
                else:
                    outputs.append((head_key, 1))
                    errors.append((ERR_GROUP_MALFORMED,) + head_key)
            else:
                errors.append((ERR_GROUP_ORDER,) + key)
            break
    return outputs, errors


def random_group(bench, rng, task):
    rows = task_rows(task["null_mask"], task["own_mask"])
    exponents = {row: rng.randint(-32, 31) for row in rows}
    data = {}
    for row in rows:
        scale = 1 << rng.randint(0, 15)
        data[row] = [[max(-32768, min(32767, rng.randint(-scale, scale))) for _ in range(32)]
                     for _ in range(bench.beats_per_row)]
        if rng.random() < 0.1:
            data[row][0][rng.randrange(32)] = -32768
    return exponents, data


def apply_fault(bench, rng, fault, beats):
    beats = list(beats)
    per_row = bench.beats_per_row
    row_count = len(beats) // per_row
    if fault == "lost":
        return []
    if fault == "no_tlast":
        beats[-1] = beats[-1][:2] + (0,)
    elif fault == "early_tlast" and len(beats) > 1:
        cut = rng.randrange(len(beats) - 1)
        beats = beats[:cut + 1]
        beats[-1] = beats[-1][:2] + (1,)
    elif fault in ("drop_row", "dup_row", "swap_rows") and row_count > 1:
        rows = [beats[r * per_row:(r + 1) * per_row] for r in range(row_count)]
        pick = rng.randrange(row_count - 1)
        if fault == "drop_row":
            del rows[pick + 1]
        elif fault == "dup_row":
            rows.insert(pick, rows[pick])
        else:
            rows[pick], rows[pick + 1] = rows[pick + 1], rows[pick]
        flat = [beat for row in rows for beat in row]
        beats = []
        for index, (data, user, _) in enumerate(flat):
            user = (user & ~(1 << 26)) | (int(index == 0) << 26)
            beats.append((data, user, int(index == len(flat) - 1)))
    elif fault == "bad_id" and len(beats) > 1:
        index = rng.randrange(1, len(beats))
        data, user, last = beats[index]
        beats[index] = (data, user ^ (1 << 8), last)
    elif fault == "tuser_glitch" and per_row > 1:
        index = rng.choice([i for i in range(len(beats)) if i % per_row])
        data, user, last = beats[index]
        beats[index] = (data, user ^ (1 << 20), last)
    elif fault == "swap_no_tlast" and row_count > 1:
        beats = apply_fault(bench, rng, "swap_rows", beats)
        beats[-1] = beats[-1][:2] + (0,)
    elif fault == "stray":
        data, user, _ = beats[-1]
        beats.append((data, user & ~(1 << 26), 0))
    return beats


# ----------------------------------------------------------------------------
# Random test
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=2000, timeout_unit="us")
async def random_faults(dut):
    """Random masks, data, stream faults and backpressure against the matching rules."""
    bench = await setup(dut)
    rng = random.Random(2024)
    bench.ready_rate = 0.6
    bench.valid_rate = 0.8
    num_layer = runner.PRESETS[cocotb.plusargs["preset"]][1]
    count = 70 if bench.beats_per_row == 1 else 30
    keys = [(255, 68 - count // 2 + g) for g in range(count // 2)]
    keys += [(0, g) for g in range(count - count // 2)]
    tasks = []
    for slot, group in keys:
        own_mask = rng.randrange(1, 1 << num_layer)
        null_mask = rng.choice([0, rng.randrange(256)])
        tasks.append(dict(slot=slot, group=group, own_mask=own_mask, null_mask=null_mask))
    faults = ["ok"] * 10 + ["lost", "no_tlast", "early_tlast", "drop_row", "dup_row",
                            "swap_rows", "swap_no_tlast", "bad_id", "tuser_glitch", "stray",
                            "stale"]
    beats = []
    sent = {}
    accepted_beats = []
    for index, task in enumerate(tasks):
        exponents, data = random_group(bench, rng, task)
        key = (task["slot"], task["group"])
        sent[key] = (exponents, data)
        group_beats = bench.group_beats(task["slot"], task["group"], task["null_mask"],
                                        task["own_mask"], exponents, data)
        fault = "ok" if index == len(tasks) - 1 else rng.choice(faults)
        if fault == "stale" and accepted_beats:
            beats += rng.choice(accepted_beats)
            fault = "ok"
        beats += apply_fault(bench, rng, fault, group_beats)
        if fault == "ok":
            accepted_beats.append(group_beats)
    outputs, errors = expected_outcome(tasks, beats, bench.beats_per_row)
    assert sum(muted for _, muted in outputs) >= 5

    bench.feed_tasks(tasks)
    bench.send(beats)
    for _ in range(400):
        await ClockCycles(dut.clk, 100)
        if not bench.beat_queue and len(bench.groups) >= len(outputs):
            break
    await ClockCycles(dut.clk, 200)

    got = [((g["slot"], g["group"]), g["muted"]) for g in bench.groups]
    assert got == outputs
    assert bench.errors == errors
    assert bench.malformed == len(errors)
    checked = 0
    group_exps = {(g["slot"], g["group"]): g["group_exp"] for g in bench.groups
                  if not g["muted"]}
    for key, row, beat, components in bench.reads:
        exponents, data = sent[key]
        group_exp, expected = normalize({r: (exponents[r], sum(data[r], [])) for r in exponents})
        assert group_exps[key] == group_exp, f"group {key}"
        assert components == expected[row][32 * beat:32 * (beat + 1)], f"group {key} row {row}"
        checked += 1
    expected_reads = sum(len(task_rows(t["null_mask"], t["own_mask"])) for t in tasks
                         if ((t["slot"], t["group"]), 0) in outputs) * bench.beats_per_row
    assert checked == expected_reads


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", ["layout", "full"])
def test_ingest(preset):
    runner.run(
        "ivm_chan_ingest",
        "test_ingest",
        SOURCES,
        preset=preset,
        build_name=f"ingest_{preset}",
        plusargs=[f"+preset={preset}"],
    )
