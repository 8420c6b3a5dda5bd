# ============================================================================
# test_cal_control.py
# Calibration registers, commits and resets on ivm_top
# ============================================================================

import pathlib
import sys

import pytest

HERE = pathlib.Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import cocotb  # noqa: E402

from cal_bench import UNIT_WORDS, CalBench, expect, expect_binding, random_table  # noqa: E402
from common import regmap  # noqa: E402
from common.env import SLVERR  # noqa: E402
from model.control import DL, UL, ERR_CAL_PENDING, ERR_CAL_RANGE, ERR_LATE_JOB  # noqa: E402
from model.numerics import cal_word  # noqa: E402


async def clear_errors(bench):
    """Clear the error log, its counter and the error interrupt in the design
    and the model."""
    env = bench.env
    await env.write("ERR_STATUS", 0xFFFF)
    await env.write("ERR_COUNT", 0)
    await env.write("IRQ_STATUS", 0x1)
    bench.regs.write_err_status(0xFFFF)
    bench.regs.err_count = 0
    bench.regs.write_irq_status(0x1)


def logged(bench, code):
    return [event for event in bench.regs.log if event.code == code]


async def symbols(bench, slot, order):
    """Symbols of one slot in the order given, for example (DL, UL, DL)."""
    return [await bench.cal_symbol(direction, slot) for direction in order]


# ----------------------------------------------------------------------------
# Range and pending refusals
# ----------------------------------------------------------------------------

@cocotb.test()
async def refusals(dut):
    """Coefficients of magnitude 1.0 are accepted and any larger one is refused
    with CAL_RANGE. While a commit is pending, window and CAL_CTRL writes are
    refused with CAL_PENDING and change nothing. The slot that takes the
    commit is computed with the table as it was committed."""
    bench = CalBench(dut, seed=70)
    await bench.start(enable=False)
    software = bench.software
    num_ant = bench.env.num_ant
    await software.check(table=True, where="after reset")

    # Magnitude 1.0 and just above
    for antenna, word in enumerate(UNIT_WORDS):
        expect(await software.write_coef(antenna, word), f"{word:#010x} refused")
    above = [(5, cal_word(0x4000, 1)), (6, cal_word(0x2D42, 0x2D41)),
             (num_ant - 1, cal_word(0x7FFF, 0)), (8, cal_word(0, -0x4001))]
    for antenna, word in above:
        expect(not await software.write_coef(antenna, word), f"{word:#010x} accepted")

    # Byte strobes, merged value
    await software.write_coef(7, cal_word(0x4000, 0))
    expect(not await software.write_coef(7, 0x0001_0000, strobe_bytes=(2, 1)),
           "Q = 1 beside I = 1.0 accepted")
    expect(await software.write_coef(4, 0x0000_0000, strobe_bytes=(3, 1)),
           "byte 3 clear of (0x2D41, 0x2D41) refused")
    await software.check(table=True, where="after the range writes")
    expect([event.group for event in logged(bench, ERR_CAL_RANGE)] == [5, 6, num_ant - 1, 8, 7],
           f"model range log {bench.regs.log}")
    await bench.check_error_registers()
    await clear_errors(bench)

    # Window entries beyond NUM_ANT are not listed
    for antenna in (num_ant, 63):
        value, resp = await bench.env.read_resp(regmap.cal_coef(antenna))
        expect(resp == SLVERR and value == 0, f"CAL_COEF({antenna}) read {value:#x} resp {resp}")
        resp = await bench.env.write_resp(regmap.cal_coef(antenna), 0x4000)
        expect(resp == SLVERR, f"CAL_COEF({antenna}) write resp {resp}")

    # Reserved bits of CAL_CTRL and the read-only CAL_STATUS
    await software.write_ctrl(0xFFFF_FFF1)
    await bench.env.write("CAL_STATUS", 0xFFFF_FFFF)
    await software.check(where="reserved bits written")
    await software.write_ctrl(0)

    # Commit left pending
    table = random_table(bench.np_rng, num_ant)
    await software.write_table(table)
    await software.commit(enable=True)
    await software.check(where="commit written")
    expect((await software.status())["PENDING"] == 1, "commit not pending")

    # Refused while pending
    for antenna in (3, num_ant - 1):
        expect(not await software.write_coef(antenna, cal_word(0x1000, 0)),
               "window write accepted while pending")
    expect(not await software.write_ctrl(0), "CAL_CTRL write accepted while pending")
    expect(not await software.write_ctrl(0x3), "second commit accepted while pending")
    await software.check(table=True, where="refused while pending")
    expect([(event.slot, event.group) for event in logged(bench, ERR_CAL_PENDING)]
           == [(0, 3), (0, num_ant - 1), (0, 0), (0, 0)], f"model log {bench.regs.log}")
    await bench.check_error_registers()

    # First slot takes the commit
    await bench.configure()
    binding = await bench.ready(3, 1, 1)
    expect_binding(binding, True, 1, 1, table, "slot 3")
    bench.check_weights(3)
    await symbols(bench, 3, (DL, UL))
    expect(await software.write_coef(3, cal_word(0x1000, 0)), "write refused after the copy")
    await software.check(table=True, where="after the copy")
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# Commit in mid-slot
# ----------------------------------------------------------------------------

@cocotb.test()
async def commit_mid_slot(dut):
    """A commit written while a bank is half written waits for the next bank,
    and is taken while both streams run the slot before. Every group of a
    bank uses one table, and each stream count follows the bank in force."""
    bench = CalBench(dut, seed=71)
    await bench.start()
    software = bench.software
    num_ant = bench.env.num_ant
    first = random_table(bench.np_rng, num_ant)
    second = random_table(bench.np_rng, num_ant)

    # Slot 9 takes the first table
    await software.write_table(first)
    await software.commit(enable=True)
    await bench.ready(9, 2, 2)
    bench.check_weights(9)
    await symbols(bench, 9, (DL, UL))

    # Second commit in mid-slot
    bench.plan_slot(10, 1, 2)
    binding = await bench.push_range(10, 0, 0, eos=False)
    bench.send_range(10, 0, 0)
    await bench.wait_written(10, 0)
    await software.check(where="first copy done")
    await software.write_table(second)
    await software.commit(enable=True)
    await software.check(where="second commit written in mid-slot")
    await bench.push_range(10, 1, 1, eos=True)
    bench.send_range(10, 1, 1)
    await bench.env.chan_source.wait_idle()
    await bench.wait_complete(10)
    expect(binding.count == 1 and bench.bindings[10] == binding, f"slot 10 bound {binding}")
    bench.check_weights(10)
    await software.check(where="slot 10 complete, commit still pending")

    # Streams move to slot 10
    await symbols(bench, 9, (DL, UL))
    await symbols(bench, 10, (DL, UL))

    # Take with the uplink in slot 10
    binding = await bench.ready(11, 1, 1)
    expect_binding(binding, True, 2, 0, second, "slot 11")
    bench.check_weights(11)
    await bench.cal_symbol(DL, 11)
    status = await software.status()
    expect((status["DL_COUNT"], status["UL_COUNT"], status["COUNT"]) == (2, 1, 2),
           f"CAL_STATUS {status} with the downlink in slot 11 and the uplink in slot 10")
    await bench.cal_symbol(UL, 10)
    await bench.cal_symbol(UL, 11)
    status = await software.status()
    expect((status["DL_COUNT"], status["UL_COUNT"]) == (2, 2), f"CAL_STATUS {status}")
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# Late slot
# ----------------------------------------------------------------------------

@cocotb.test()
async def commit_late_slot(dut):
    """The slot that takes a commit is late, so both streams run it from the
    fallback bank and show its count. Its bank goes to the next slot with the
    binding of the commit, and the table is copied with that slot's first
    group although the taking job never reached the engine. A second late
    slot hands its bank at once to a queued slot, which takes the commit
    written meanwhile."""
    bench = CalBench(dut, seed=72)
    await bench.start()
    software = bench.software
    num_ant = bench.env.num_ant
    first = random_table(bench.np_rng, num_ant)
    second = random_table(bench.np_rng, num_ant)

    await software.write_table(first)
    await software.commit(enable=True)
    await bench.ready(20, 1, 1)
    bench.check_weights(20)
    await symbols(bench, 20, (DL, UL))

    # Late slot takes the commit
    await software.write_table(second)
    await software.commit(enable=True)
    bench.plan_slot(21, 1, 1)
    binding = await bench.push_range(21, 0, bench.group_active - 1, eos=True)
    expect_binding(binding, True, 2, 0, second, "slot 21")
    for direction in (DL, UL):
        decision = await bench.cal_symbol(direction, 21)
        expect(decision.late == (direction == DL) and decision.serving_slot == 20,
               f"{decision}")
        status = await software.status()
        expect((status["DL_COUNT"], status["UL_COUNT"], status["COUNT"]) == (1, 1, 2),
               f"CAL_STATUS {status} in the late slot")
    expect(len(logged(bench, ERR_LATE_JOB)) == 1, f"model log {bench.regs.log}")

    # Slot 22 keeps the binding
    binding = await bench.ready(22, 1, 1)
    expect_binding(binding, True, 2, 0, second, "slot 22")
    bench.check_weights(22)
    await software.check(where="slot 22 complete")
    await symbols(bench, 22, (DL, UL))
    status = await software.status()
    expect((status["DL_COUNT"], status["UL_COUNT"], status["PENDING"]) == (2, 2, 0),
           f"CAL_STATUS {status} in slot 22")

    # Slot 23 is late too. Its bank goes at once to slot 24, which waits in
    # the queue with a third commit pending.
    bench.plan_slot(23, 1, 1)
    binding = await bench.push_range(23, 0, bench.group_active - 1, eos=True)
    expect_binding(binding, True, 2, 0, second, "slot 23")
    third = random_table(bench.np_rng, num_ant)
    await software.write_table(third)
    await software.commit(enable=True)
    bench.plan_slot(24, 1, 1)
    expect(await bench.push_range(24, 0, bench.group_active - 1, eos=True) is None,
           "slot 24 found a free bank")
    for direction in (DL, UL):
        decision = await bench.cal_symbol(direction, 23)
        expect(decision.serving_slot == 22, f"{decision}")
    status = await software.status()
    expect((status["DL_COUNT"], status["UL_COUNT"], status["COUNT"]) == (2, 2, 3),
           f"CAL_STATUS {status} in the second late slot")
    binding = bench.bind(24)
    expect_binding(binding, True, 3, 1, third, "slot 24")
    bench.send_range(24, 0, bench.group_active - 1)
    await bench.env.chan_source.wait_idle()
    await bench.wait_complete(24)
    bench.check_weights(24)
    await symbols(bench, 24, (DL, UL))
    status = await software.status()
    expect((status["DL_COUNT"], status["UL_COUNT"], status["PENDING"]) == (3, 3, 0),
           f"CAL_STATUS {status} in slot 24")
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# Order restart
# ----------------------------------------------------------------------------

@cocotb.test()
async def commit_order_restart(dut):
    """Both streams jump 128 slots back after a pause, which drops every slot
    record, with a commit pending. The first slot of the new order takes it."""
    bench = CalBench(dut, seed=73)
    await bench.start()
    software = bench.software
    num_ant = bench.env.num_ant
    near, far = 250, (250 + 128) % 256
    after = (far + 1) % 256

    await software.write_table(random_table(bench.np_rng, num_ant))
    await software.commit(enable=True)
    await bench.ready(near, 1, 1)
    bench.check_weights(near)
    await symbols(bench, near, (DL, UL))

    # Pause with a commit pending
    table = random_table(bench.np_rng, num_ant, units=False)
    await software.write_table(table)
    await software.commit(enable=True)
    downlink, uplink = await symbols(bench, far, (DL, UL))
    expect(downlink.late and downlink.zero and uplink.zero, f"{downlink}, {uplink}")

    # Order restart
    binding = await bench.ready(after, 1, 1)
    expect_binding(binding, True, 2, 0, table, f"slot {after}")
    bench.check_weights(after)
    await symbols(bench, after, (DL, UL))
    await software.check(where="after the restart")
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------

@cocotb.test()
async def core_reset_commit(dut):
    """A core reset with a commit pending clears the table, the enable, the
    pending state and the count, and the next slot is uncalibrated. After a
    second core reset, a commit written before the first slot is taken by it.
    The first access after each release sees the reset state or takes effect."""
    bench = CalBench(dut, seed=74)
    await bench.start()
    env = bench.env
    software = bench.software
    num_ant = bench.env.num_ant

    await software.write_table(random_table(bench.np_rng, num_ant))
    await software.commit(enable=True)
    await bench.ready(30, 1, 1)
    bench.check_weights(30)
    await symbols(bench, 30, (DL, UL))

    # Commit pending, sequencer idle
    await software.write_table(random_table(bench.np_rng, num_ant))
    await software.commit(enable=True)
    await software.check(where="before the first core reset")

    # First core reset, read at release
    await env.reset_core(cycles=6, offset_ps=int(bench.rng.randint(1, 2700)))
    bench.core_reset_model()
    value = await env.read("CAL_STATUS")
    expect(value == 0, f"CAL_STATUS {value:#x} at the release")
    await software.check(table=True, where="after the first core reset")
    await bench.configure()
    binding = await bench.ready(31, 1, 1)
    expect_binding(binding, False, 0, 0, (), "slot 31")
    bench.check_weights(31)
    await symbols(bench, 31, (DL, UL))

    # Second core reset, write at release
    await env.reset_core(cycles=6, offset_ps=int(bench.rng.randint(1, 2700)))
    bench.core_reset_model()
    table = random_table(bench.np_rng, num_ant)
    await software.write_coef(0, table[0])
    expect(await env.read(regmap.cal_coef(0)) == table[0], "write at the release lost")
    await software.write_table(table)
    await software.commit(enable=True)
    await software.check(table=True, where="commit before the first slot")
    await bench.configure()
    binding = await bench.ready(32, 1, 1)
    expect_binding(binding, True, 1, 1, table, "slot 32")
    bench.check_weights(32)
    await symbols(bench, 32, (DL, UL))
    await bench.check_error_registers()


@cocotb.test()
async def bus_reset_table(dut):
    """ENABLE written without COMMIT, and COMMIT written without the strobe of
    its byte, change no binding. A bus reset alone leaves the table, the
    enable and the count, and the next commit uses the table written before
    it. A read presented at the release sees the written table."""
    bench = CalBench(dut, seed=75)
    await bench.start()
    env = bench.env
    software = bench.software
    num_ant = bench.env.num_ant

    first = random_table(bench.np_rng, num_ant)
    await software.write_table(first)
    await software.commit(enable=True)
    await bench.ready(40, 1, 1)
    bench.check_weights(40)
    await symbols(bench, 40, (DL, UL))

    # Enable cleared without a commit
    await software.write_ctrl(0)
    binding = await bench.ready(41, 1, 1)
    expect_binding(binding, True, 1, 1, first, "slot 41")
    bench.check_weights(41)
    await symbols(bench, 41, (DL, UL))

    # Commit bit outside the strobes
    await software.write_ctrl(0x3, strobe_bytes=(1, 3))
    await software.check(where="commit written without its byte strobe")

    table = random_table(bench.np_rng, num_ant)
    await software.write_table(table)
    await software.write_ctrl(1)
    await env.reset_bus(cycles=4, offset_ps=int(bench.rng.randint(1, 9999)))
    value = await env.read(regmap.cal_coef(num_ant - 1))
    expect(value == table[-1], f"CAL_COEF({num_ant - 1}) {value:#010x} at the release")
    await software.check(table=True, where="after the bus reset")

    await software.commit(enable=True)
    binding = await bench.ready(42, 1, 1)
    expect_binding(binding, True, 2, 0, table, "slot 42")
    bench.check_weights(42)
    await symbols(bench, 42, (DL, UL))
    await software.check(where="after slot 42")
    await bench.check_error_registers()


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

CASES = ["refusals", "commit_mid_slot", "commit_late_slot", "commit_order_restart",
         "core_reset_commit", "bus_reset_table"]

KNOWN_ISSUES = {}


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
    if case in KNOWN_ISSUES else case for case in CASES])
def test_cal_control(case):
    from common import runner
    runner.run("ivm_top", "test_cal_control", ["ivm_top.f"], preset="layout",
               build_name="vtop_layout", testcase=case)
