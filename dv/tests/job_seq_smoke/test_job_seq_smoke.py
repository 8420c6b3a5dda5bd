# ============================================================================
# test_job_seq_smoke.py
# Job sequencer smoke tests
# ============================================================================

import collections
import pathlib
import random
import sys

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, ReadOnly, RisingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

SOURCES = [
    "ivm_pkg.sv",
    "ivm_fifo.sv",
    "ivm_job_seq_intake.sv",
    "ivm_job_seq_dispatch.sv",
    "ivm_job_seq_err.sv",
    "ivm_job_seq_symbol.sv",
    "ivm_job_seq_stream.sv",
    "ivm_job_seq_bank.sv",
    "ivm_job_seq.sv",
]

DL = 0
UL = 1

BANK_FREE = 0
BANK_WRITING = 1
BANK_COMPLETE = 2

ERR_LATE_JOB = 1
ERR_DESC_REJECT = 2
ERR_STALE_SLOT = 8
ERR_SYMBOL_COUNT = 9

WRITE_DELAY = 6
TIMEOUT = 400

# ----------------------------------------------------------------------------
# Packing, most significant field first
# ----------------------------------------------------------------------------

DESC_FIELDS = [("reserved_hi", 192), ("dest_addr", 64), ("reserved_w7", 32),
               ("reserved_w6", 16), ("num_ul_symbols", 8), ("num_dl_symbols", 8),
               ("layer_map", 64), ("ul_noise", 32), ("dl_reg", 32), ("reserved_w1", 8),
               ("null_mask", 8), ("own_mask", 16), ("reserved_w0b", 1), ("last_group", 7),
               ("reserved_w0a", 1), ("first_group", 7), ("reserved_w0", 7),
               ("end_of_slot", 1), ("slot", 8)]
TASK_FIELDS = [("valid", 1), ("slot", 8), ("group", 7), ("bank", 1), ("own_mask", 16),
               ("null_mask", 8), ("dl_reg", 32), ("ul_noise", 32), ("layer_map", 64)]
BANK_FIELDS = [("state", 2), ("slot", 8), ("clear", 1)]
RSP_FIELDS = [("ready", 1), ("valid", 1), ("bank_valid", 1), ("bank", 1), ("stale", 1)]
STATUS_FIELDS = [("err_valid", 1), ("err_code", 4), ("err_slot", 8), ("err_group", 7),
                 ("late_job", 1), ("desc_reject", 1), ("slot_ready", 1), ("dl_swap", 1),
                 ("ul_swap", 1), ("queue_level", 5), ("bank_state1", 2), ("bank_state0", 2),
                 ("bank_slot1", 8), ("bank_slot0", 8), ("dl_bank_valid", 1), ("dl_bank", 1),
                 ("ul_bank_valid", 1), ("ul_bank", 1), ("dl_slot", 8), ("ul_slot", 8)]
CTRL_ENABLE = 1 << 111


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def descriptor(slot, first, last, eos=False, dl=0, ul=0, null=0, lanes=0x10):
    return pack(DESC_FIELDS, dict(slot=slot % 256, end_of_slot=int(eos), first_group=first,
                                  last_group=last, own_mask=0x0003, null_mask=null,
                                  dl_reg=0x100, ul_noise=0x80, layer_map=lanes,
                                  num_dl_symbols=dl, num_ul_symbols=ul))


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.tasks = []
        self.errors = []
        self.responses = []
        self.abandons = []
        self.clears = []
        self.counts = collections.Counter()
        self.banks = [dict(state=BANK_FREE, slot=0), dict(state=BANK_FREE, slot=0)]
        self.written = collections.deque()
        self.held_slots = set()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.ctrl_i.value = CTRL_ENABLE
        dut.desc_push_i.value = 0
        dut.task_rsp_i.value = 1
        dut.group_done_i.value = 0
        dut.sym_req_i.value = 0
        dut.sym_end_i.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.weight_store())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            task = unpack(TASK_FIELDS, int(dut.task_req_o.value))
            if task["valid"] and int(dut.task_rsp_i.value) & 1:
                self.tasks.append(task)
                self.written.append((self.cycle + WRITE_DELAY, task))
            status = unpack(STATUS_FIELDS, int(dut.status_o.value))
            if status["err_valid"]:
                self.errors.append((status["err_code"], status["err_slot"],
                                    status["err_group"]))
            for name in ("late_job", "desc_reject", "slot_ready", "dl_swap", "ul_swap"):
                self.counts[name] += status[name]
            rsp = unpack(RSP_FIELDS, int(dut.sym_rsp_o.value))
            if rsp["valid"]:
                self.responses.append((rsp["bank_valid"], rsp["bank"], rsp["stale"]))
            abandon = int(dut.abandon_o.value)
            if abandon >> 8:
                self.abandons.append(abandon & 0xFF)
            word = int(dut.bank_ctrl_o.value)
            for bank in range(2):
                fields = unpack(BANK_FIELDS, word >> (11 * bank))
                self.banks[bank] = fields
                if fields["clear"]:
                    self.clears.append((bank, fields["slot"]))
            for direction, name in ((DL, "dl"), (UL, "ul")):
                if status[f"{name}_bank_valid"]:
                    bank = status[f"{name}_bank"]
                    assert self.banks[bank]["state"] == BANK_COMPLETE, \
                        f"{name} stream served from bank {bank} in state {self.banks[bank]}"

    async def weight_store(self):
        """Writes each dispatched group a few cycles later, if its bank still takes it."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            value = 0
            if self.written and self.written[0][0] <= self.cycle:
                _, task = self.written.popleft()
                bank = self.banks[task["bank"]]
                written = (task["slot"] not in self.held_slots
                           and bank["state"] == BANK_WRITING and bank["slot"] == task["slot"])
                if written:
                    value = 1 << 16 | task["bank"] << 15 | task["slot"] << 7 | task["group"]
            dut.group_done_i.value = value

    async def push(self, word):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.desc_push_i.value = 1 << 512 | word
        await ReadOnly()
        assert (int(dut.desc_push_rsp_o.value) >> 5) & 1, "queue refused a push"
        await RisingEdge(dut.clk)
        dut.desc_push_i.value = 0

    async def symbol(self, direction, slot):
        """One symbol start; returns (bank_valid, bank, stale)."""
        dut = self.dut
        count = len(self.responses)
        await RisingEdge(dut.clk)
        dut.sym_req_i.value = 1 << 9 | direction << 8 | slot
        while True:
            await ReadOnly()
            ready = int(dut.sym_rsp_o.value) >> 4 & 1
            await RisingEdge(dut.clk)
            if ready:
                break
        dut.sym_req_i.value = 0
        for _ in range(10):
            if len(self.responses) > count:
                break
            await RisingEdge(dut.clk)
        assert len(self.responses) == count + 1, "no symbol response"
        return self.responses[-1]

    async def symbol_end(self, direction):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.sym_end_i.value = 2 | direction
        await RisingEdge(dut.clk)
        dut.sym_end_i.value = 0

    async def wait_for(self, condition, what):
        for _ in range(TIMEOUT):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    def bank_of(self, slot):
        holders = [bank for bank in range(2) if self.banks[bank]["slot"] == slot
                   and self.banks[bank]["state"] != BANK_FREE]
        assert len(holders) == 1, f"slot {slot} held by banks {holders}"
        return holders[0]

    async def settle(self, cycles=20):
        await ClockCycles(self.dut.clk, cycles)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def normal_swap(dut):
    """A complete slot swaps in on both streams, with count and stale checks."""
    bench = Bench(dut)
    await bench.start()
    await bench.push(descriptor(1, 0, 3))

    # Every group is written, but the slot is still open
    await bench.settle(40)
    bank = bench.bank_of(1)
    assert bench.banks[bank]["state"] == BANK_WRITING and bench.counts["slot_ready"] == 0

    await bench.push(descriptor(1, 4, 7, eos=True, dl=2, ul=1))
    await bench.wait_for(lambda: bench.counts["slot_ready"] == 1, "slot 1 complete")
    assert bench.bank_of(1) == bank
    assert [(t["slot"], t["group"], t["bank"]) for t in bench.tasks] == \
        [(1, g, bank) for g in range(8)]
    assert bench.clears == [(bank, 1)]

    assert await bench.symbol(DL, 1) == (1, bank, 0)
    assert await bench.symbol(UL, 1) == (1, bank, 0)
    assert await bench.symbol(DL, 1) == (1, bank, 0)
    assert await bench.symbol(UL, 1) == (0, 0, 0)
    assert await bench.symbol(DL, 0) == (0, 0, 1)
    await bench.settle()
    assert bench.counts["dl_swap"] == 1 and bench.counts["ul_swap"] == 1
    assert bench.errors == [(ERR_SYMBOL_COUNT, 1, 0), (ERR_STALE_SLOT, 0, 0)]
    assert bench.counts["late_job"] == 0 and not bench.abandons


@cocotb.test()
async def late_slot_holds_fallback(dut):
    """A late slot runs on the previous bank, which stays held while a stream is in it."""
    bench = Bench(dut)
    await bench.start()
    await bench.push(descriptor(1, 0, 3, eos=True, dl=1, ul=1))
    await bench.wait_for(lambda: bench.counts["slot_ready"] == 1, "slot 1 complete")
    bank_a = bench.bank_of(1)
    assert await bench.symbol(DL, 1) == (1, bank_a, 0)
    assert await bench.symbol(UL, 1) == (1, bank_a, 0)
    await bench.symbol_end(DL)
    await bench.symbol_end(UL)

    # Slot 2 is never written in time
    bench.held_slots.add(2)
    await bench.push(descriptor(2, 0, 3, eos=True, dl=1, ul=2))
    await bench.wait_for(lambda: len(bench.tasks) == 8, "slot 2 dispatched")
    bank_b = bench.bank_of(2)
    assert bank_b != bank_a
    await bench.push(descriptor(3, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle()
    assert bench.banks[bank_b]["slot"] == 2 and bench.banks[bank_b]["state"] == BANK_WRITING

    assert await bench.symbol(DL, 2) == (1, bank_a, 0)
    await bench.settle()
    assert bench.errors == [(ERR_LATE_JOB, 2, 0)]
    assert bench.abandons == [2] and bench.counts["late_job"] == 1

    # The abandoned bank goes to slot 3 at once, and its writes complete
    await bench.wait_for(lambda: bench.counts["slot_ready"] == 2, "slot 3 complete")
    assert bench.bank_of(3) == bank_b
    assert bench.clears[-1] == (bank_b, 3)

    assert await bench.symbol(UL, 2) == (1, bank_a, 0)
    await bench.symbol_end(UL)
    await bench.symbol_end(DL)
    assert await bench.symbol(DL, 3) == (1, bank_b, 0)

    # Both streams began slots later than slot 1, but the uplink has one more
    # symbol of late slot 2 to carry on bank A, so slot 4 must wait.
    await bench.push(descriptor(4, 0, 1, eos=True, dl=1, ul=1))
    await bench.settle(40)
    assert bench.banks[bank_a] == dict(state=BANK_COMPLETE, slot=1, clear=0)
    assert (bank_a, 4) not in bench.clears

    assert await bench.symbol(UL, 2) == (1, bank_a, 0)
    await bench.symbol_end(UL)
    await bench.wait_for(lambda: (bank_a, 4) in bench.clears, "slot 4 in bank A")
    assert bench.counts["late_job"] == 1 and len(bench.errors) == 1


@cocotb.test()
async def late_fallback_after_downlink_only_slot(dut):
    """The fallback is the latest slot either stream started, not the uplink's own."""
    bench = Bench(dut)
    await bench.start()
    await bench.push(descriptor(10, 0, 1, eos=True, dl=1, ul=1))
    await bench.push(descriptor(11, 0, 1, eos=True, dl=1, ul=0))
    await bench.wait_for(lambda: bench.counts["slot_ready"] == 2, "slots 10 and 11 complete")
    bank_b = bench.bank_of(10)
    bank_a = bench.bank_of(11)

    bench.held_slots.add(12)
    await bench.push(descriptor(12, 0, 1, eos=True, dl=1, ul=1))
    assert await bench.symbol(DL, 10) == (1, bank_b, 0)
    assert await bench.symbol(UL, 10) == (1, bank_b, 0)
    await bench.symbol_end(DL)
    await bench.symbol_end(UL)
    assert await bench.symbol(DL, 11) == (1, bank_a, 0)

    # Slot 10 is finished on both streams, so its bank is rewritten for slot 12
    await bench.wait_for(lambda: (bank_b, 12) in bench.clears, "slot 12 in bank B")
    await bench.symbol_end(DL)
    await bench.settle()

    assert await bench.symbol(DL, 12) == (1, bank_a, 0)
    assert await bench.symbol(UL, 12) == (1, bank_a, 0)
    await bench.settle()
    assert bench.errors == [(ERR_LATE_JOB, 12, 0)]
    assert bench.abandons == [12]
    assert bench.banks[bank_b]["state"] == BANK_FREE


@cocotb.test()
async def rejected_end_of_slot_closes(dut):
    """A rejected end-of-slot descriptor closes its slot and gives its counts."""
    bench = Bench(dut)
    await bench.start()
    await bench.push(descriptor(20, 0, 3))
    await bench.push(descriptor(20, 10, 5, eos=True, dl=2, ul=0))
    await bench.wait_for(lambda: bench.counts["slot_ready"] == 1, "slot 20 complete")
    bank = bench.bank_of(20)
    assert [t["group"] for t in bench.tasks] == [0, 1, 2, 3]
    assert bench.counts["desc_reject"] == 1

    assert await bench.symbol(DL, 20) == (1, bank, 0)
    assert await bench.symbol(DL, 20) == (1, bank, 0)
    assert await bench.symbol(DL, 20) == (0, 0, 0)
    assert await bench.symbol(UL, 20) == (0, 0, 0)
    await bench.settle()
    assert bench.errors == [(ERR_DESC_REJECT, 20, 10), (ERR_SYMBOL_COUNT, 20, 0),
                            (ERR_SYMBOL_COUNT, 20, 0)]


@cocotb.test()
async def later_slot_closes_open_slot(dut):
    """An accepted descriptor for a later slot closes the open slot, counts unknown."""
    bench = Bench(dut)
    await bench.start()
    await bench.push(descriptor(30, 0, 1))
    await bench.push(descriptor(31, 0, 1))
    await bench.wait_for(lambda: bench.counts["slot_ready"] == 1, "slot 30 complete")
    bank = bench.bank_of(30)
    assert bench.banks[bench.bank_of(31)]["state"] == BANK_WRITING

    await bench.push(descriptor(29, 5, 6))
    for _ in range(3):
        assert await bench.symbol(DL, 30) == (1, bank, 0)
    await bench.settle()
    assert bench.errors == [(ERR_DESC_REJECT, 29, 5)]


@cocotb.test()
async def on_time_frames(dut):
    """Slots written ahead of their symbols are served from their own bank."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    num_slots = 40
    counts = {}
    begun = {DL: 0, UL: 0}
    port = Lock()

    async def software():
        for slot in range(1, num_slots + 1):
            counts[slot] = (rng.randint(0, 3), rng.randint(0, 3))
            first = 0
            pieces = rng.randint(1, 3)
            for piece in range(pieces):
                last = first + rng.randint(0, 4)
                await bench.wait_for(lambda: int(dut.desc_push_rsp_o.value) & 0x1F < 15, "room")
                await bench.push(descriptor(slot, first, last, eos=piece == pieces - 1,
                                            dl=counts[slot][DL], ul=counts[slot][UL]))
                first = last + 1

    async def stream(direction):
        for slot in range(1, num_slots + 1):
            # The downlink runs at most one slot ahead of the uplink
            if direction == DL:
                await bench.wait_for(lambda: begun[UL] >= slot - 1, "uplink turn")
            else:
                await bench.wait_for(lambda: begun[DL] >= slot, "downlink turn")
            await bench.wait_for(lambda: slot in counts, "descriptors")
            begun[direction] = slot
            if counts[slot][direction]:
                await bench.wait_for(lambda: any(b["slot"] == slot and b["state"] == BANK_COMPLETE
                                                 for b in bench.banks), f"slot {slot} complete")
            for _ in range(counts[slot][direction]):
                async with port:
                    bank_valid, bank, stale = await bench.symbol(direction, slot)
                assert bank_valid and not stale, f"slot {slot} symbol not served"
                assert bench.banks[bank]["slot"] == slot
                await ClockCycles(dut.clk, rng.randint(2, 12))
                async with port:
                    await bench.symbol_end(direction)

    cocotb.start_soon(software())
    uplink = cocotb.start_soon(stream(UL))
    await stream(DL)
    await uplink
    assert bench.errors == [] and bench.counts["late_job"] == 0
    assert bench.counts["slot_ready"] == num_slots
    assert len(bench.responses) == sum(dl + ul for dl, ul in counts.values())


@cocotb.test()
async def field_rejections(dut):
    """Descriptors that ask for nulls or put two users on one lane are rejected."""
    bench = Bench(dut)
    await bench.start()
    await bench.push(descriptor(40, 0, 3, null=0x04))
    await bench.push(descriptor(40, 1, 3, lanes=0x00))
    await bench.push(descriptor(40, 0, 3, eos=True, dl=1, ul=1))
    await bench.wait_for(lambda: bench.counts["slot_ready"] == 1, "slot 40 complete")
    assert [(t["slot"], t["group"], t["null_mask"]) for t in bench.tasks] == \
        [(40, g, 0) for g in range(4)]
    assert bench.counts["desc_reject"] == 2
    await bench.settle()
    assert bench.errors == [(ERR_DESC_REJECT, 40, 0), (ERR_DESC_REJECT, 40, 1)]


@cocotb.test()
async def zero_count_after_release(dut):
    """A stray uplink symbol of a released slot with an uplink count of zero leaves as zeros."""
    bench = Bench(dut)
    await bench.start()
    await bench.push(descriptor(20, 0, 3, eos=True, dl=1, ul=0))
    await bench.push(descriptor(21, 0, 3, eos=True, dl=1, ul=1))
    await bench.wait_for(lambda: bench.counts["slot_ready"] == 2, "slots 20 and 21 complete")
    bank_a = bench.bank_of(20)
    bank_b = bench.bank_of(21)
    assert await bench.symbol(DL, 20) == (1, bank_a, 0)
    await bench.symbol_end(DL)
    assert await bench.symbol(DL, 21) == (1, bank_b, 0)
    await bench.symbol_end(DL)
    await bench.settle()
    assert bench.banks[bank_a]["state"] == BANK_FREE

    # Slot 20 has no bank left, so it is late, and its uplink count of zero still applies
    assert await bench.symbol(UL, 20) == (0, 0, 0)
    assert await bench.symbol(UL, 20) == (0, 0, 0)
    assert await bench.symbol(UL, 21) == (1, bank_b, 0)
    await bench.settle()
    assert bench.errors == [(ERR_LATE_JOB, 20, 0), (ERR_SYMBOL_COUNT, 20, 0),
                            (ERR_SYMBOL_COUNT, 20, 0)]
    assert bench.abandons == [20]


async def one_slot(bench, slot, directions, push=True, dl=1, ul=1):
    """Pushes a slot if asked, then plays one symbol per direction; returns the responses."""
    if push:
        ready = bench.counts["slot_ready"]
        await bench.push(descriptor(slot, 0, 0, eos=True, dl=dl, ul=ul))
        await bench.wait_for(lambda: bench.counts["slot_ready"] == ready + 1, f"slot {slot}")
    responses = []
    for direction in directions:
        responses.append(await bench.symbol(direction, slot % 256))
        await bench.symbol_end(direction)
    return responses


@cocotb.test()
async def idle_uplink_ages_out(dut):
    """The uplink stops after slot 0. Its record leaves the window at slot 64, and the
    downlink runs through the slot number wrap without a rejected descriptor."""
    bench = Bench(dut)
    await bench.start()
    num_slots = 300
    for slot in range(num_slots):
        directions = (DL, UL) if slot == 0 else (DL,)
        responses = await one_slot(bench, slot, directions, ul=int(slot == 0))
        bank = bench.bank_of(slot % 256)
        for response in responses:
            assert response == (1, bank, 0), f"slot {slot}: {response}"
    await bench.settle()
    assert bench.errors == []
    assert bench.counts["dl_swap"] == num_slots and bench.counts["ul_swap"] == 1
    assert bench.counts["slot_ready"] == num_slots


@cocotb.test()
async def descriptor_gap_ages_out(dut):
    """Software skips slots 10 to 149 while both streams run. Slot 9 serves as fallback
    until slot 72 and leaves the window at slot 73, and the last accepted slot 9 no
    longer blocks slot 150."""
    bench = Bench(dut)
    await bench.start()
    fallback = None
    for slot in range(170):
        pushed = slot < 10 or slot >= 150
        responses = await one_slot(bench, slot, (DL, UL), push=pushed)
        if slot == 9:
            fallback = bench.bank_of(9)
        if pushed:
            expected = (1, bench.bank_of(slot % 256), 0)
        elif slot <= 72:
            expected = (1, fallback, 0)
        else:
            expected = (0, 0, 0)
        assert responses == [expected, expected], f"slot {slot}: {responses}"
    await bench.settle()
    assert bench.errors == [(ERR_LATE_JOB, slot, 0) for slot in range(10, 150)]
    assert bench.abandons == list(range(10, 150))
    assert bench.counts["desc_reject"] == 0
    assert bench.counts["slot_ready"] == 30


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("preset", ["full"])
def test_job_seq_smoke(preset):
    runner.run(
        "ivm_job_seq",
        "test_job_seq_smoke",
        SOURCES,
        preset=preset,
        build_name=f"seqfix_smoke_{preset}",
    )
