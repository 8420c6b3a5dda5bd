# ============================================================================
# test_regs_cal.py
# Calibration registers of the register file
# ============================================================================

import os
import pathlib
import sys

import pytest

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "common"))
sys.path.insert(0, str(ROOT / "dv"))

import runner  # noqa: E402
from model import numerics as num  # noqa: E402
from regs_env import (  # noqa: E402
    CAL_COEF_BASE, CAL_MAG_LIMIT, CAL_ONE, ERR, IRQ_ERROR, OKAY, PRESETS, SLVERR, RegsEnv,
    rng_for)

TIMEOUT_US = 400

PENDING = 1 << 0
ENABLE = 1 << 0
COMMIT = 1 << 1


# ----------------------------------------------------------------------------
# Coefficients and expected values, from the Interface Specification
# ----------------------------------------------------------------------------

def coef(re, im):
    return (im & 0xFFFF) << 16 | (re & 0xFFFF)


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def in_range(word):
    re, im = signed16(word & 0xFFFF), signed16(word >> 16)
    return re * re + im * im <= CAL_MAG_LIMIT


def merged(old, value, strobe):
    mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
    return (old & ~mask) | (value & mask)


def random_coef(rng):
    while True:
        word = rng.getrandbits(32)
        if in_range(word):
            return word


def first_value(code, slot, group):
    return code | slot << 8 | group << 16 | 1 << 31


def status_value(pending, count=0, dl_count=0, ul_count=0):
    return int(pending) | count << 8 | dl_count << 16 | ul_count << 24


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class CalBench:
    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.num_ant = PRESETS[env.preset]["NUM_ANT"]
        self.table = [CAL_ONE] * self.num_ant

    def coef_offset(self, antenna):
        return self.env.offset(f"IVM_REG_CAL_COEF({antenna})")

    async def write_coef(self, antenna, value, strobe=0xF):
        return await self.env.write(self.coef_offset(antenna), value, strobe)

    async def read_coef(self, antenna):
        return await self.env.read_ok(self.coef_offset(antenna))

    async def write_model(self, antenna, value, strobe=0xF):
        """Write one coefficient and check the answer that the range rule gives."""
        result = merged(self.table[antenna], value, strobe)
        accepted = in_range(result)
        resp = await self.write_coef(antenna, value, strobe)
        assert resp == (OKAY if accepted else SLVERR), \
            f"CAL_COEF({antenna}) <- {result:#010x}: resp {resp}"
        if accepted:
            self.table[antenna] = result
        return accepted

    def table_port(self):
        value = int(self.dut.cal_table.value)
        return [value >> (32 * antenna) & 0xFFFF_FFFF for antenna in range(self.num_ant)]

    def shift_port(self):
        return int(self.dut.cal_shift.value)

    def ctrl_port(self):
        value = int(self.dut.cal_ctrl.value)
        return {"enable": value >> 1 & 1, "commit": value & 1}

    async def check_table(self):
        for antenna in range(self.num_ant):
            value = await self.read_coef(antenna)
            assert value == self.table[antenna], \
                f"CAL_COEF({antenna}) = {value:#010x}, expected {self.table[antenna]:#010x}"
        assert self.table_port() == self.table
        assert self.shift_port() == num.cal_table_shift(self.table), \
            f"cal_shift {self.shift_port()} for table {[hex(word) for word in self.table]}"

    async def status(self):
        return await self.env.read_ok(self.env.offset("CAL_STATUS"))

    async def take(self, count):
        """The sequencer reports a take with a one-cycle cal_take and the new count."""
        env = self.env
        await FallingEdge(self.dut.clk)
        assert self.ctrl_port()["commit"] == 1
        env.status["seq"].update(cal_take=1, cal_count=count)
        env.drive("seq")
        await FallingEdge(self.dut.clk)
        env.status["seq"].update(cal_take=0)
        env.drive("seq")
        assert self.ctrl_port()["commit"] == 0, "commit still set in the cycle after cal_take"

    async def loaded(self):
        await self.env.pulse(engine=dict(cal_loaded=1))
        await ClockCycles(self.dut.clk, 2)

    async def error_log(self):
        env = self.env
        return (await env.read_ok(env.offset("ERR_STATUS")),
                await env.read_ok(env.offset("ERR_FIRST")),
                await env.read_ok(env.offset("ERR_COUNT")))

    async def clear_log(self):
        env = self.env
        await env.write_ok(env.offset("ERR_STATUS"), 0xFFFF_FFFF)
        await env.write_ok(env.offset("ERR_COUNT"), 0)
        await env.write_ok(env.offset("IRQ_STATUS"), 0xF)


# ----------------------------------------------------------------------------
# Reset values and the window
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cal_window(dut):
    """Reset values, every antenna index read back, byte strobes, window end."""
    env = RegsEnv(dut)
    await env.start()
    bench = CalBench(env)
    rng = rng_for("cal_window")

    assert await env.read_ok(env.offset("CAL_CTRL")) == 0
    assert await bench.status() == 0
    assert bench.ctrl_port() == {"enable": 0, "commit": 0}
    await bench.check_table()

    # A distinct value at every index
    for antenna in range(bench.num_ant):
        assert await bench.write_model(antenna, random_coef(rng))
    await bench.check_table()

    # Byte strobes merge into the stored value before the range check, so
    # some merged words are refused
    refused = 0
    for antenna in (0, bench.num_ant // 2, bench.num_ant - 1):
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0xE, 0x7):
            refused += not await bench.write_model(antenna, random_coef(rng), strobe)
            assert await bench.read_coef(antenna) == bench.table[antenna]
    await bench.check_table()
    assert refused > 0
    status, _, count = await bench.error_log()
    assert status == 1 << ERR["CAL_RANGE"] and count == refused
    await bench.clear_log()

    # The window ends at NUM_ANT, and nothing around it is mapped
    outside = [CAL_COEF_BASE + 4 * bench.num_ant, CAL_COEF_BASE - 4, 0x268]
    if bench.num_ant < 64:
        outside.append(CAL_COEF_BASE + 0xFC)
    for offset in sorted(set(outside)):
        value, resp = await env.read(offset)
        assert resp == SLVERR and value == 0, f"read {offset:#x}: {resp} {value:#x}"
        assert await env.write(offset, CAL_ONE) == SLVERR, f"write {offset:#x}"
    await bench.check_table()
    status, first, count = await bench.error_log()
    assert (status, first, count) == (0, 0, 0), "an accepted write or a decode error was logged"



# ----------------------------------------------------------------------------
# Range check
# ----------------------------------------------------------------------------

RANGE_CASES = [
    # (name, value, accepted by the rule I^2 + Q^2 <= 2^28)
    ("one", coef(0x4000, 0), True),
    ("minus one", coef(-0x4000, 0), True),
    ("j", coef(0, 0x4000), True),
    ("minus j", coef(0, -0x4000), True),
    ("unit diagonal", coef(0x2D41, 0x2D41), True),
    ("negative diagonal", coef(-0x2D41, -0x2D41), True),
    ("zero", 0, True),
    ("limit plus one", coef(0x4000, 1), False),
    ("limit plus one, im", coef(-1, -0x4000), False),
    ("diagonal above", coef(0x2D41, 0x2D42), False),
    ("max re", coef(0x7FFF, 0), False),
    ("max im", coef(0, 0x7FFF), False),
    ("max both", coef(0x7FFF, 0x7FFF), False),
    ("min re", coef(-0x8000, 0), False),
    ("min both", coef(-0x8000, -0x8000), False),
    ("just above one", coef(0x4001, 0), False),
]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cal_range(dut):
    """Exactly 2^28 is accepted, 2^28 + 1 and full-scale parts are refused
    with SLVERR and ERR_CAL_RANGE, and a refused entry keeps its value."""
    env = RegsEnv(dut)
    await env.start()
    bench = CalBench(env)
    rng = rng_for("cal_range")
    errors = 0
    for index, (name, value, accepted) in enumerate(RANGE_CASES):
        assert in_range(value) == accepted, name
        antenna = [0, bench.num_ant - 1, bench.num_ant // 2][index % 3]
        assert await bench.write_model(antenna, random_coef(rng))
        before = bench.table[antenna]
        assert await bench.write_model(antenna, value) == accepted, name
        assert await bench.read_coef(antenna) == (value if accepted else before), name
        status, first, count = await bench.error_log()
        if accepted:
            assert (status, first, count) == (0, 0, 0), name
            continue
        errors += 1
        assert status == 1 << ERR["CAL_RANGE"], f"{name}: ERR_STATUS {status:#x}"
        assert first == first_value(ERR["CAL_RANGE"], 0, antenna), f"{name}: {first:#x}"
        assert count == 1, name
        assert await env.read_ok(env.offset("IRQ_STATUS")) == IRQ_ERROR
        await bench.clear_log()
        assert await env.read_ok(env.offset("ERR_STATUS")) == 0
        assert await env.read_ok(env.offset("ERR_FIRST")) == 0
    assert errors == sum(not case[2] for case in RANGE_CASES)

    # The rule applies to the value after the strobes: a low byte that is in
    # range on its own takes the stored j past the limit
    antenna = 1
    assert await bench.write_model(antenna, coef(0, 0x4000))
    assert not await bench.write_model(antenna, 0x0000_0001, strobe=0x1)
    assert await bench.read_coef(antenna) == coef(0, 0x4000)
    assert not await bench.write_model(antenna, 0x7F00_0000, strobe=0x8)
    assert await bench.write_model(antenna, 0x0000_0000, strobe=0xC)
    assert await bench.read_coef(antenna) == 0
    status, first, count = await bench.error_log()
    assert status == 1 << ERR["CAL_RANGE"]
    assert first == first_value(ERR["CAL_RANGE"], 0, antenna)
    assert count == 2
    await bench.clear_log()

    # Random words at random indices against the rule
    for _ in range(40):
        antenna = rng.randrange(bench.num_ant)
        value = coef(rng.randrange(-0x4800, 0x4800), rng.randrange(-0x4800, 0x4800))
        strobe = rng.choice([0xF, 0x3, 0xC, 0x1, 0x8])
        await bench.write_model(antenna, value, strobe)
    await bench.check_table()


# ----------------------------------------------------------------------------
# Table scale
# ----------------------------------------------------------------------------

def scaled_coef(rng, shift):
    """Random coefficient of magnitude 2^-shift or less."""
    limit = CAL_MAG_LIMIT >> (2 * shift)
    while True:
        word = coef(rng.randrange(-0x4000, 0x4001) >> shift,
                    rng.randrange(-0x4000, 0x4001) >> shift)
        re, im = signed16(word & 0xFFFF), signed16(word >> 16)
        if re * re + im * im <= limit:
            return word


# Entries whose power sits on either side of each step of the scale
SCALE_EDGES = [
    ("half", coef(0x2000, 0), 1),
    ("minus half j", coef(0, -0x2000), 1),
    ("half diagonal", coef(0x16A0, -0x16A0), 1),
    ("just above half", coef(0x2000, 1), 0),
    ("quarter", coef(-0x1000, 0), 2),
    ("just above quarter", coef(1, 0x1000), 1),
    ("eighth", coef(0, 0x0800), 3),
    ("just above eighth", coef(-0x0800, -1), 2),
    ("zero", 0, 3),
]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cal_scale(dut):
    """cal_shift follows the smallest headroom over the table, for every step
    edge, through refused writes, a commit and a core reset."""
    env = RegsEnv(dut)
    await env.start()
    bench = CalBench(env)
    rng = rng_for("cal_scale")
    ctrl = env.offset("CAL_CTRL")
    assert bench.shift_port() == 0

    # Whole tables at each scale
    for shift in (1, 2, 0, 3):
        for antenna in range(bench.num_ant):
            assert await bench.write_model(antenna, scaled_coef(rng, shift))
        await bench.check_table()
        assert bench.shift_port() >= shift

    # With the rest of the table at scale 3, one entry at a step edge sets it
    for name, value, edge_shift in SCALE_EDGES:
        assert num.cal_table_shift([value]) == edge_shift, name
        antenna = rng.randrange(bench.num_ant)
        before = bench.table[antenna]
        assert await bench.write_model(antenna, value), name
        await bench.check_table()
        assert bench.shift_port() == edge_shift, name
        assert await bench.write_model(antenna, before), name
    await bench.check_table()

    # A refused write leaves the scale
    for antenna in range(bench.num_ant):
        assert await bench.write_model(antenna, coef(0x2000, 0))
    assert bench.shift_port() == 1
    assert not await bench.write_model(0, coef(0x4000, 1))
    await bench.check_table()
    assert bench.shift_port() == 1
    await bench.clear_log()

    # Held while pending, and the refused write cannot move it
    await env.write_ok(ctrl, ENABLE | COMMIT)
    assert await bench.write_coef(1, CAL_ONE) == SLVERR
    await bench.take(1)
    for _ in range(8):
        await FallingEdge(dut.clk)
        assert bench.shift_port() == 1
    await bench.loaded()
    await bench.check_table()
    await bench.clear_log()

    # A core reset returns the table of 1.0 and scale 0
    assert await bench.write_model(1, coef(0, 0x0400))
    await FallingEdge(dut.clk)
    dut.core_rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    assert bench.shift_port() == 0
    dut.core_rst_n.value = 1
    bench.table = [CAL_ONE] * bench.num_ant
    await bench.check_table()


# ----------------------------------------------------------------------------
# Commit and pending
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cal_pending(dut):
    """A commit sets PENDING, writes are refused until cal_loaded, and the
    sequencer sees the commit only until its take."""
    env = RegsEnv(dut)
    await env.start()
    bench = CalBench(env)
    rng = rng_for("cal_pending")
    ctrl = env.offset("CAL_CTRL")

    # ENABLE alone commits nothing, reserved bits read zero
    await env.write_ok(ctrl, 0xFFFF_FFFD)
    assert await env.read_ok(ctrl) == ENABLE
    assert await bench.status() == 0
    assert bench.ctrl_port() == {"enable": 0, "commit": 0}
    await env.write_ok(ctrl, 0xFFFF_FFFC)
    assert await env.read_ok(ctrl) == 0

    # COMMIT outside the strobes is not written
    await env.write_ok(ctrl, ENABLE | COMMIT, strobe=0x2)
    assert await env.read_ok(ctrl) == 0
    assert await bench.status() == 0

    values = [random_coef(rng) for _ in range(bench.num_ant)]
    for antenna, value in enumerate(values):
        assert await bench.write_model(antenna, value)

    for round_index, enable in enumerate([1, 0, 1]):
        count = round_index + 1

        # Commit, with the enable written in the same access
        await env.write_ok(ctrl, enable | COMMIT)
        assert await env.read_ok(ctrl) == enable
        assert await bench.status() == status_value(1, count - 1)
        assert bench.ctrl_port() == {"enable": enable, "commit": 1}

        # Window and CAL_CTRL writes are refused, reads still answer
        antenna = rng.randrange(bench.num_ant)
        assert await bench.write_coef(antenna, CAL_ONE) == SLVERR
        assert await env.write(ctrl, 1 - enable) == SLVERR
        assert await env.write(ctrl, (1 - enable) | COMMIT) == SLVERR
        assert await env.read_ok(ctrl) == enable
        status, first, errors = await bench.error_log()
        assert status == 1 << ERR["CAL_PENDING"]
        assert first == first_value(ERR["CAL_PENDING"], 0, antenna)
        assert errors == 3
        await bench.clear_log()

        # CAL_STATUS is read-only and may be written at any time
        await env.write_ok(env.offset("CAL_STATUS"), 0xFFFF_FFFF)
        assert await bench.status() == status_value(1, count - 1)
        await bench.check_table()

        # The take drops the commit, PENDING stays until the copy
        await bench.take(count)
        assert bench.ctrl_port() == {"enable": enable, "commit": 0}
        assert await bench.status() == status_value(1, count)
        assert await bench.write_coef(bench.num_ant - 1, 0) == SLVERR
        assert await env.write(ctrl, 0) == SLVERR
        status, first, errors = await bench.error_log()
        assert status == 1 << ERR["CAL_PENDING"]
        assert first == first_value(ERR["CAL_PENDING"], 0, bench.num_ant - 1)
        assert errors == 2
        await bench.clear_log()
        for _ in range(8):
            await FallingEdge(dut.clk)
            assert bench.table_port() == bench.table
            assert bench.ctrl_port()["commit"] == 0

        await bench.loaded()
        assert await bench.status() == status_value(0, count)
        assert bench.ctrl_port() == {"enable": enable, "commit": 0}

        # Writes are taken again
        antenna = rng.randrange(bench.num_ant)
        assert await bench.write_model(antenna, random_coef(rng))
        await env.write_ok(ctrl, 1 - enable)
        assert await env.read_ok(ctrl) == 1 - enable
        assert bench.ctrl_port() == {"enable": enable, "commit": 0}
        status, first, errors = await bench.error_log()
        assert (status, first, errors) == (0, 0, 0)
    await bench.check_table()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cal_status_counts(dut):
    """COUNT follows the sequencer, DL_COUNT and UL_COUNT read zero without a
    bank in force and in the weights-only build."""
    env = RegsEnv(dut)
    await env.start()
    bench = CalBench(env)
    rng = rng_for("cal_status_counts")
    for _ in range(12):
        seq = dict(cal_count=rng.getrandbits(8), dl_cal_count=rng.getrandbits(8),
                   ul_cal_count=rng.getrandbits(8), dl_bank_valid=rng.getrandbits(1),
                   ul_bank_valid=rng.getrandbits(1))
        env.set_status("seq", **seq)
        await ClockCycles(dut.clk, 3)
        dl_count = seq["dl_cal_count"] if seq["dl_bank_valid"] and not env.weights_only else 0
        ul_count = seq["ul_cal_count"] if seq["ul_bank_valid"] and not env.weights_only else 0
        assert await bench.status() == status_value(0, seq["cal_count"], dl_count, ul_count), seq


# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def cal_resets(dut):
    """A bus reset keeps the table and every calibration field, a core reset
    returns them to their reset values."""
    env = RegsEnv(dut)
    await env.start()
    bench = CalBench(env)
    rng = rng_for("cal_resets")
    ctrl = env.offset("CAL_CTRL")
    for antenna in range(bench.num_ant):
        assert await bench.write_model(antenna, random_coef(rng))
    await env.write_ok(ctrl, ENABLE | COMMIT)
    await bench.take(7)

    # Bus reset alone
    await FallingEdge(dut.s_axil_aclk)
    dut.s_axil_aresetn.value = 0
    await ClockCycles(dut.s_axil_aclk, 5)
    dut.s_axil_aresetn.value = 1
    await ClockCycles(dut.s_axil_aclk, 2)
    assert await env.read_ok(ctrl) == ENABLE
    assert await bench.status() == status_value(1, 7)
    assert bench.ctrl_port() == {"enable": 1, "commit": 0}
    await bench.check_table()

    # Second commit waiting at the core reset
    await bench.loaded()
    assert await bench.write_model(0, coef(0, -0x4000))
    await env.write_ok(ctrl, COMMIT)
    assert bench.ctrl_port() == {"enable": 0, "commit": 1}

    # Core reset, with the sequencer count cleared as the sequencer does
    env.set_status("seq", cal_count=0)
    await FallingEdge(dut.clk)
    dut.core_rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    assert bench.ctrl_port() == {"enable": 0, "commit": 0}
    assert bench.table_port() == [CAL_ONE] * bench.num_ant
    dut.core_rst_n.value = 1
    bench.table = [CAL_ONE] * bench.num_ant
    assert await env.read_ok(ctrl) == 0
    assert await bench.status() == 0
    await bench.check_table()

    # Usable at once: no commit is left to refuse a write
    assert await bench.write_model(2, coef(0x2D41, -0x2D41))
    status, first, count = await bench.error_log()
    assert (status, first, count) == (0, 0, 0)


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

# The two builds of test_regs.py, with their own header folders because the
# cases can run at once
CASES = [
    ("slow_bus", 10000, "full", 0),
    ("fast_bus", 2000, "layout", 1),
]


@pytest.mark.parametrize("name,bus_period_ps,preset,weights_only", CASES,
                         ids=[case[0] for case in CASES])
def test_regs_cal(name, bus_period_ps, preset, weights_only):
    import test_regs
    build_name = f"regs_{name}"
    build_dir = pathlib.Path(os.environ.get("IVM_BUILD_DIR", ROOT / "build")) / "sim" / build_name
    test_regs.header_offsets(build_dir / "header_cal")
    runner.run(
        "ivm_regs_tb",
        "test_regs_cal",
        test_regs.SOURCES,
        preset=preset,
        params={"WEIGHTS_ONLY": weights_only},
        build_name=build_name,
        plusargs=[f"+axil_period_ps={bus_period_ps}", f"+preset={preset}",
                  f"+weights_only={weights_only}"],
    )
