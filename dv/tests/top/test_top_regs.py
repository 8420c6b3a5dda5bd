# ============================================================================
# test_top_regs.py
# Register port, error log, interrupts and resets of ivm_top
# ============================================================================

import pathlib
import sys

import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from cocotb.utils import get_sim_time  # noqa: E402

from common import regmap  # noqa: E402
from common.descriptor import Descriptor  # noqa: E402
from common.env import BUS_FAST_PS, BUS_SLOW_PS, OKAY, SLVERR, IvmEnv  # noqa: E402
from model import control  # noqa: E402

UNLISTED = [0x038, 0x03C, 0x0FC, 0x120, 0x13C, 0x1C0, 0x1FC, 0x248,
            0x24C, 0x400, 0xFFC]

RW_VALUES = {
    "CTRL":           0x1,
    "GROUP_ACTIVE":   0x2A,
    "RANK_THRESHOLD": 0xBEEF,
    "COLLAPSE_RATIO": 0x1234,
    "PIVOT_FLOOR":    0xDEADBEEF,
    "DL_POWER_LIMIT": 0x7E57,
    "WATCHDOG":       0xABCDEF,
    "SLOT_TIMEOUT":   0x3C0FFEE5,
    "IRQ_ENABLE":     0xA,
}


def bad_descriptor(slot, first):
    return Descriptor(slot=slot, first_group=first, last_group=first, own_mask=0)


async def check_reset_values(env):
    for name, register in regmap.REGISTERS.items():
        if register.access == regmap.WO:
            continue
        value = await env.read(name)
        expected = regmap.reset_value(name, env.cfg)
        assert value == expected, f"{name} reads {value:#x} after reset, expected {expected:#x}"


async def register_access(dut, bus_period_ps):
    env = IvmEnv(dut, seed=bus_period_ps, bus_period_ps=bus_period_ps)
    await env.start()
    await check_reset_values(env)

    # writable fields, and every bit outside them reads zero
    for name, value in RW_VALUES.items():
        await env.write(name, 0xFFFFFFFF)
        mask = regmap.REGISTERS[name].writable_mask
        assert await env.read(name) == mask, f"{name} does not hold exactly its fields"
        await env.write(name, value)
        assert await env.read(name) == value & mask, f"{name} lost {value:#x}"
    for word in range(16):
        await env.write(f"DESC_DATA[{word}]", 0x01010101 * word ^ 0xA5A55A5A)
    for word in range(16):
        assert await env.read(f"DESC_DATA[{word}]") == 0x01010101 * word ^ 0xA5A55A5A

    # byte strobes
    await env.write("WATCHDOG", 0x112233)
    assert await env.write_resp("WATCHDOG", 0x00990000, strobe_bytes=(2, 1)) == OKAY
    assert await env.read("WATCHDOG") == 0x992233
    assert await env.write_resp("PIVOT_FLOOR", 0x0000AB00, strobe_bytes=(1, 1)) == OKAY
    assert await env.read("PIVOT_FLOOR") == (RW_VALUES["PIVOT_FLOOR"] & ~0xFF00) | 0xAB00
    await env.write("SLOT_TIMEOUT", 0x0123_4567)
    assert await env.write_resp("SLOT_TIMEOUT", 0xFE00_0000, strobe_bytes=(3, 1)) == OKAY
    assert await env.read("SLOT_TIMEOUT") == 0x0E23_4567
    assert await env.write_resp("SLOT_TIMEOUT", 0x0000_9800, strobe_bytes=(0, 2)) == OKAY
    assert await env.read("SLOT_TIMEOUT") == 0x0E23_9800

    # read-only registers ignore writes, unlisted offsets answer SLVERR
    for name in ("ID", "BUILD", "STATUS", "SLOT_STATUS", "ERR_FIRST", "DESC_LEVEL", "SINR[3]"):
        before = await env.read(name)
        assert await env.write_resp(name, 0x5A5A5A5A) == OKAY, f"write to {name}"
        assert await env.read(name) == before, f"{name} changed by a write"
    for offset in UNLISTED:
        value, resp = await env.read_resp(offset)
        assert resp == SLVERR and value == 0, f"read {offset:#x}: {value:#x} resp {resp}"
        assert await env.write_resp(offset, 0xFFFFFFFF) == SLVERR, f"write {offset:#x}"

    # the register file stays usable after the errors
    assert await env.read("ID") == regmap.REGISTERS["ID"].reset


@cocotb.test()
async def register_access_slow_bus(dut):
    await register_access(dut, BUS_SLOW_PS)


@cocotb.test()
async def register_access_fast_bus(dut):
    await register_access(dut, BUS_FAST_PS)


# ----------------------------------------------------------------------------
# Error log and interrupts
# ----------------------------------------------------------------------------

async def irq_level(env, cycles=8):
    await env.core_cycles(cycles)
    return int(env.dut.irq.value)


@cocotb.test()
async def error_log_and_interrupts(dut):
    env = IvmEnv(dut, seed=3)
    await env.start()
    regs = control.RegisterModel()
    model = control.ControlModel(num_group=env.cfg["NUM_GROUP"], num_layer=env.num_layer,
                                 regs=regs)
    await env.write("CTRL", 1)
    model.set_enable(True)

    # two rejected descriptors, the interrupt still masked
    for slot, first in ((7, 3), (7, 9)):
        desc = bad_descriptor(slot, first)
        await env.push_descriptor(desc)
        model.push(desc)
    await env.core_cycles(40)
    assert await env.read("ERR_STATUS") == regs.err_status == 1 << control.ERR_DESC_REJECT
    assert await env.read("ERR_FIRST") == regs.err_first_word == (1 << 31 | 3 << 16 | 7 << 8 | 2)
    assert await env.read("ERR_COUNT") == 2
    assert await env.read("CNT_DESC_REJECT") == 2
    assert await env.read("IRQ_STATUS") == 1
    assert await irq_level(env) == 0

    # enabling the error interrupt raises irq, W1C drops it
    await env.write("IRQ_ENABLE", 1 << control.IRQ_ERROR)
    assert await irq_level(env) == 1
    await env.write("IRQ_STATUS", 1)
    assert await env.read("IRQ_STATUS") == 0
    assert await irq_level(env) == 0

    # counters clear on write, reads leave them
    assert await env.read("CNT_DESC_REJECT") == 2
    await env.write("CNT_DESC_REJECT", 0)
    await env.write("ERR_COUNT", 0x1234)
    assert await env.read("CNT_DESC_REJECT") == 0
    assert await env.read("ERR_COUNT") == 0

    # clearing ERR_STATUS re-arms the first-error record
    await env.write("ERR_STATUS", 1 << control.ERR_DESC_REJECT)
    regs.write_err_status(1 << control.ERR_DESC_REJECT)
    assert await env.read("ERR_STATUS") == 0
    assert await env.read("ERR_FIRST") == 0
    desc = bad_descriptor(8, 20)
    await env.push_descriptor(desc)
    model.push(desc)
    await env.core_cycles(40)
    assert await env.read("ERR_FIRST") == regs.err_first_word == (1 << 31 | 20 << 16 | 8 << 8 | 2)
    assert await irq_level(env) == 1

    # a W1C of a bit that is not set leaves the others
    await env.write("ERR_STATUS", 1 << control.ERR_LATE_JOB)
    assert await env.read("ERR_STATUS") == 1 << control.ERR_DESC_REJECT
    assert await env.read("ERR_FIRST") == regs.err_first_word


@cocotb.test()
async def queue_full(dut):
    env = IvmEnv(dut, seed=4)
    await env.start()
    await env.write("IRQ_ENABLE", 1)
    for group in range(16):
        desc = Descriptor(slot=12, first_group=group, last_group=group, own_mask=1)
        await env.push_descriptor(desc)
    assert await env.read("DESC_LEVEL") == 16
    status = await env.read("STATUS")
    assert regmap.field("STATUS", "QUEUE_LEVEL", status) == 16
    assert regmap.field("STATUS", "QUEUE_FULL", status) == 1

    # the seventeenth push is refused and logged with the staged slot and group
    refused = Descriptor(slot=13, first_group=40, last_group=41, own_mask=1)
    assert await env.push_descriptor(refused, expect_resp=None) == SLVERR
    assert await env.read("DESC_LEVEL") == 16
    assert await env.read("ERR_STATUS") == 1 << control.ERR_QUEUE_FULL
    assert await env.read("ERR_FIRST") == (1 << 31 | 40 << 16 | 13 << 8 | control.ERR_QUEUE_FULL)
    assert await env.read("ERR_COUNT") == 1
    assert await irq_level(env) == 1

    # once enabled the queue drains as far as the ingest takes groups, and pushes work again
    await env.write("CTRL", 1)
    await env.core_cycles(400)
    level = await env.read("DESC_LEVEL")
    assert level < 16, f"queue did not drain, level {level}"
    await env.push_descriptor(Descriptor(slot=12, first_group=50, last_group=50, own_mask=1))
    assert await env.read("DESC_LEVEL") == level + 1
    assert await env.read("ERR_COUNT") == 1


# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------

@cocotb.test()
async def bus_reset_alone(dut):
    env = IvmEnv(dut, seed=5, bus_period_ps=BUS_SLOW_PS)
    await env.start()
    await env.write("GROUP_ACTIVE", 9)

    # a write in flight when the bus reset hits still takes effect in the core
    write = cocotb.start_soon(env.write_resp("RANK_THRESHOLD", 0x4321))
    await env.bus_cycles(2)
    await env.reset_bus(cycles=3, offset_ps=env.rng.randint(1, BUS_SLOW_PS - 1))
    assert await write in (None, OKAY)
    await env.bus_cycles(1)

    # the core kept its registers, the port works again
    value, resp = await env.read_resp("GROUP_ACTIVE")
    assert resp == OKAY and value == 9
    assert await env.read("RANK_THRESHOLD") in (0x4321, 0x0100)

    # a read issued at the first bus edge after the release
    env.dut.s_axil_aresetn.value = 0
    await env.bus_cycles(3)
    env.dut.s_axil_aresetn.value = 1
    await RisingEdge(env.dut.s_axil_aclk)
    start = get_sim_time("ps")
    value, resp = await env.read_resp("GROUP_ACTIVE")
    assert resp == OKAY and value == 9

    # the port is ready within its resynchronization time, plus the access itself
    limit = 12 * 2713 + 4 * BUS_SLOW_PS + 10 * BUS_SLOW_PS + 30 * 2713
    assert get_sim_time("ps") - start <= limit, "first access after the bus reset too slow"


async def ready_delay_ps(env, limit_ps):
    """Time from now until arready and awready are both high."""
    dut = env.dut
    start = get_sim_time("ps")
    while not (int(dut.s_axil_arready.value) and int(dut.s_axil_awready.value)):
        await RisingEdge(dut.s_axil_aclk)
        if get_sim_time("ps") - start > 4 * limit_ps:
            break
    return get_sim_time("ps") - start


@cocotb.test()
async def core_reset_alone(dut):
    env = IvmEnv(dut, seed=6, bus_period_ps=BUS_FAST_PS)
    await env.start()
    await env.write("GROUP_ACTIVE", 9)
    await env.write("IRQ_ENABLE", 5)
    await env.write("SLOT_TIMEOUT", 0x1234)

    # registers return to reset values, the bus side is untouched
    await env.reset_core(cycles=5, offset_ps=env.rng.randint(1, 2700))
    limit = 12 * 2713 + 4 * BUS_FAST_PS + BUS_FAST_PS
    delay = await ready_delay_ps(env, limit)
    assert delay <= limit, f"register port ready {delay} ps after the core reset, limit {limit}"
    value, resp = await env.read_resp("GROUP_ACTIVE")
    assert resp == OKAY and value == 68, f"GROUP_ACTIVE {value} resp {resp} after core reset"
    assert await env.read("IRQ_ENABLE") == 0
    await check_reset_values(env)


@cocotb.test()
async def core_reset_with_accesses_outstanding(dut):
    env = IvmEnv(dut, seed=7, bus_period_ps=BUS_FAST_PS)
    await env.start()

    # a write and a read accepted by the bus half, then the core goes into reset
    results = []
    for attempt in range(6):
        write = cocotb.start_soon(env.write_resp("RANK_THRESHOLD", 0x1111 * (attempt + 1)))
        read = cocotb.start_soon(env.read_resp("ID"))
        await env.bus_cycles(1 + attempt % 3)
        env.dut.rst_n.value = 0
        await env.core_cycles(4)
        env.dut.rst_n.value = 1
        write_resp = await write
        value, read_resp = await read
        results.append((write_resp, read_resp, value))
        assert write_resp in (OKAY, SLVERR) and read_resp in (OKAY, SLVERR)
        if read_resp == SLVERR:
            assert value == 0, f"SLVERR read returned {value:#x}"
        else:
            assert value == regmap.REGISTERS["ID"].reset
        await env.core_cycles(20)
        assert await env.read("RANK_THRESHOLD") in (0x0100, 0x1111 * (attempt + 1))

    # the reset must have caught at least one pair still unanswered
    assert any(w == SLVERR and r == SLVERR for w, r, _ in results), results
    assert await env.read("ID") == regmap.REGISTERS["ID"].reset


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["register_access_slow_bus", "register_access_fast_bus", "error_log_and_interrupts",
         "queue_full", "bus_reset_alone", "core_reset_alone",
         "core_reset_with_accesses_outstanding"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_top_regs(case):
    from common import runner
    runner.run("ivm_top", "test_top_regs", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)
