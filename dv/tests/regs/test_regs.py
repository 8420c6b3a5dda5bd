# ============================================================================
# test_regs.py
# Register bridge and register file tests
# ============================================================================

import json
import os
import pathlib
import sys

import pytest

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402
from regs_env import (  # noqa: E402
    CORE_PERIOD_PS, CTRL_FIELDS, ERR, IRQ_DL_SWAP, IRQ_ERROR, IRQ_SLOT_READY, IRQ_UL_SWAP,
    OKAY, SLVERR, SPEC_CAL, SPEC_FIELDS, SPEC_REGS, UNMAPPED, RegsEnv, build_value, err_fields, rng_for,
    handshake, response, sinr_vector, unpack)
from regs_header import read_header  # noqa: E402

TIMEOUT_US = 400


def counter_names():
    names = ["ERR_COUNT", "CNT_BASIS_SAT", "CNT_LATE_JOB", "CNT_DESC_REJECT", "CNT_GROUP_MALFORMED",
             "CNT_RANK_DROP", "CNT_LAYER_COLLAPSE", "CNT_PIVOT_FLOOR", "CNT_SATURATION",
             "CNT_SOLVE_SAT"]
    names += [f"SAT_ANT({p})" for p in range(8)]
    names += [f"SAT_LANE({i})" for i in range(16)]
    return names


def expected_reset(env, name):
    reset = SPEC_REGS[name][2]
    return build_value(env.preset, env.weights_only) if name == "BUILD" else reset


# ----------------------------------------------------------------------------
# Reset values and decode
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def reset_values(dut):
    """Every register reads its reset value at the header offset."""
    env = RegsEnv(dut)
    await env.start()
    for name, (_, access, _, _) in SPEC_REGS.items():
        value, resp = await env.read(env.offset(name))
        assert resp == OKAY, f"{name} answered {resp}"
        assert value == expected_reset(env, name), f"{name} = 0x{value:08x}"
    for offset in UNMAPPED:
        value, resp = await env.read(offset)
        assert resp == SLVERR and value == 0, f"read 0x{offset:03x}: {resp} 0x{value:x}"
        resp = await env.write(offset, 0xFFFF_FFFF)
        assert resp == SLVERR, f"write 0x{offset:03x}: {resp}"
    assert int(dut.irq.value) == 0


# ----------------------------------------------------------------------------
# Read-write registers, strobes and read-only registers
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def read_write(dut):
    """RW registers keep their defined bits, strobes merge, RO writes are ignored."""
    env = RegsEnv(dut)
    await env.start()
    rng = rng_for("read_write")
    model = {name: expected_reset(env, name) for name in SPEC_REGS}
    rw_names = [name for name, spec in SPEC_REGS.items() if spec[1] == "RW"]
    for _ in range(3):
        for name in rw_names:
            bits = SPEC_REGS[name][3]
            value = rng.getrandbits(32)
            strobe = rng.choice([0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE])
            await env.write_ok(env.offset(name), value, strobe)
            mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            model[name] = (model[name] & ~(mask & bits)) | (value & mask & bits)
        for name in rw_names:
            value = await env.read_ok(env.offset(name))
            assert value == model[name], f"{name} 0x{value:08x} != 0x{model[name]:08x}"

    # Control struct follows the registers
    await ClockCycles(dut.clk, 2)
    ctrl = unpack(CTRL_FIELDS, int(dut.ctrl.value))
    assert ctrl["enable"] == model["CTRL"] & 1
    assert ctrl["num_group_active"] == model["GROUP_ACTIVE"]
    assert ctrl["rank_threshold"] == model["RANK_THRESHOLD"]
    assert ctrl["collapse_ratio"] == model["COLLAPSE_RATIO"]
    assert ctrl["pivot_floor"] == model["PIVOT_FLOOR"]
    assert ctrl["dl_power_limit"] == model["DL_POWER_LIMIT"]
    assert ctrl["watchdog_limit"] == model["WATCHDOG"]

    # Read-only registers ignore writes and answer OKAY
    for name in ["ID", "BUILD", "STATUS", "SLOT_STATUS", "ERR_FIRST", "SINR(3)", "DESC_LEVEL"]:
        await env.write_ok(env.offset(name), 0xFFFF_FFFF)
        value = await env.read_ok(env.offset(name))
        assert value == expected_reset(env, name), f"{name} changed to 0x{value:08x}"

    # DESC_PUSH reads as zero
    assert await env.read_ok(env.offset("DESC_PUSH")) == 0


# ----------------------------------------------------------------------------
# Status registers
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def status_fields(dut):
    """STATUS, SLOT_STATUS and DESC_LEVEL show the unit status at the spec positions."""
    env = RegsEnv(dut)
    await env.start()
    rng = rng_for("status_fields")
    for _ in range(6):
        seq = dict(queue_level=rng.randrange(17), bank_state0=rng.randrange(3),
                   bank_state1=rng.randrange(3), bank_slot0=rng.getrandbits(8),
                   bank_slot1=rng.getrandbits(8), dl_bank_valid=rng.getrandbits(1),
                   dl_bank=rng.getrandbits(1), ul_bank_valid=rng.getrandbits(1),
                   ul_bank=rng.getrandbits(1), dl_slot=rng.getrandbits(8),
                   ul_slot=rng.getrandbits(8))
        busy = rng.getrandbits(1)
        ready = rng.getrandbits(1)
        level = rng.randrange(17)
        env.set_status("seq", **seq)
        env.set_status("engine", busy=busy)
        env.set_status("push_rsp", ready=ready, level=level)
        await ClockCycles(dut.clk, 3)
        # Field positions from the header, itself checked against the spec
        fields = {"QUEUE_LEVEL": seq["queue_level"], "QUEUE_FULL": 1 - ready,
                  "BANK0_STATE": seq["bank_state0"], "BANK1_STATE": seq["bank_state1"],
                  "DL_BANK_VALID": seq["dl_bank_valid"], "DL_BANK": seq["dl_bank"],
                  "UL_BANK_VALID": seq["ul_bank_valid"], "UL_BANK": seq["ul_bank"],
                  "ENGINE_BUSY": busy}
        expected = 0
        for field, value in fields.items():
            expected |= value << env.header[f"IVM_STATUS_{field}_SHIFT"]
        assert await env.read_ok(env.offset("STATUS")) == expected
        fields = {"BANK0_SLOT": seq["bank_slot0"], "BANK1_SLOT": seq["bank_slot1"],
                  "DL_SLOT": seq["dl_slot"], "UL_SLOT": seq["ul_slot"]}
        expected = 0
        for field, value in fields.items():
            expected |= value << env.header[f"IVM_SLOT_STATUS_{field}_SHIFT"]
        assert await env.read_ok(env.offset("SLOT_STATUS")) == expected
        assert await env.read_ok(env.offset("DESC_LEVEL")) == level


# ----------------------------------------------------------------------------
# Interrupts
# ----------------------------------------------------------------------------

async def wait_irq(env, level, cycles=8):
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
    assert int(env.dut.irq.value) == level, f"irq {int(env.dut.irq.value)} != {level}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def interrupts(dut):
    """IRQ_STATUS sets from its sources, irq follows the enables, W1C clears."""
    env = RegsEnv(dut)
    await env.start()
    irq_status = env.offset("IRQ_STATUS")
    irq_enable = env.offset("IRQ_ENABLE")

    await env.pulse(seq=dict(slot_ready=1))
    await env.pulse(seq=dict(ul_swap=1))
    assert await env.read_ok(irq_status) == IRQ_SLOT_READY | IRQ_UL_SWAP
    await wait_irq(env, 0)

    await env.write_ok(irq_enable, IRQ_UL_SWAP)
    await wait_irq(env, 1)
    await env.write_ok(irq_status, IRQ_UL_SWAP)
    assert await env.read_ok(irq_status) == IRQ_SLOT_READY
    await wait_irq(env, 0)

    await env.pulse(seq=dict(dl_swap=1))
    await env.pulse(ingest=err_fields(ERR["GROUP_ORDER"], 3, 4))
    assert await env.read_ok(irq_status) == (IRQ_SLOT_READY | IRQ_DL_SWAP | IRQ_ERROR)
    await env.write_ok(irq_enable, IRQ_ERROR)
    await wait_irq(env, 1)

    # Clear bits only where the strobe covers them, here byte 0
    await env.write_ok(irq_status, 0xFFFF_FF00, strobe=0xE)
    assert await env.read_ok(irq_status) == (IRQ_SLOT_READY | IRQ_DL_SWAP | IRQ_ERROR)
    await env.write_ok(irq_status, IRQ_ERROR | IRQ_DL_SWAP)
    assert await env.read_ok(irq_status) == IRQ_SLOT_READY
    await wait_irq(env, 0)

    # A bit set in the cycle of its clear stays set
    write = cocotb.start_soon(env.write(irq_status, IRQ_SLOT_READY))
    await env.at_core_request(seq=dict(slot_ready=1))
    assert await write == OKAY
    assert await env.read_ok(irq_status) == IRQ_SLOT_READY

    # A different bit set in the cycle of a clear is kept as well
    write = cocotb.start_soon(env.write(irq_status, IRQ_SLOT_READY))
    await env.at_core_request(seq=dict(dl_swap=1))
    assert await write == OKAY
    assert await env.read_ok(irq_status) == IRQ_DL_SWAP


# ----------------------------------------------------------------------------
# Error log
# ----------------------------------------------------------------------------

def first_value(code, slot, group):
    return code | slot << 8 | group << 16 | 1 << 31


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_log(dut):
    """Sticky bits, first-error record, lowest code, event count and re-arm."""
    env = RegsEnv(dut)
    await env.start()
    err_status = env.offset("ERR_STATUS")
    err_first = env.offset("ERR_FIRST")
    err_count = env.offset("ERR_COUNT")

    await env.pulse(seq=err_fields(ERR["LATE_JOB"], 0x21, 0))
    await env.pulse(ingest=err_fields(ERR["GROUP_ORDER"], 0x22, 17))
    assert await env.read_ok(err_status) == (1 << 1 | 1 << 5)
    assert await env.read_ok(err_first) == first_value(1, 0x21, 0)
    assert await env.read_ok(env.offset("IRQ_STATUS")) == IRQ_ERROR

    # Clearing one of two bits keeps the record
    await env.write_ok(err_status, 1 << 1)
    assert await env.read_ok(err_status) == 1 << 5
    await env.pulse(apply=err_fields(ERR["STALE_SLOT"], 0x30, 0))
    assert await env.read_ok(err_first) == first_value(1, 0x21, 0)

    # Clearing the rest re-arms it, and the record reads zero until the next error
    await env.write_ok(err_status, 0xFFF)
    assert await env.read_ok(err_status) == 0
    assert await env.read_ok(err_first) == 0

    # Three sources in one cycle: every event counted, the lowest code recorded
    await env.pulse(seq=err_fields(ERR["SYMBOL_COUNT"], 0x40, 0),
                    ingest=err_fields(ERR["GROUP_MALFORMED"], 0x41, 9),
                    apply=err_fields(ERR["SYMBOL_LENGTH"], 0x42, 33))
    assert await env.read_ok(err_status) == (1 << 9 | 1 << 4 | 1 << 6)
    assert await env.read_ok(err_first) == first_value(4, 0x41, 9)
    assert await env.read_ok(err_count) == 2 + 1 + 3

    # ERR_COUNT is read-to-clear by write
    await env.write_ok(err_count, 0, strobe=0x1)
    assert await env.read_ok(err_count) == 0

    # An error in the cycle of the re-arming write becomes the new record
    write = cocotb.start_soon(env.write(err_status, 0xFFF))
    await env.at_core_request(apply=err_fields(ERR["WATCHDOG"], 0x50, 60))
    assert await write == OKAY
    assert await env.read_ok(err_status) == 1 << 10
    assert await env.read_ok(err_first) == first_value(10, 0x50, 60)
    assert await env.read_ok(err_count) == 1

    # A write that clears nothing of a non-zero log does not re-arm
    await env.write_ok(err_status, 1 << 3)
    await env.pulse(seq=err_fields(ERR["DESC_REJECT"], 0x51, 2))
    assert await env.read_ok(err_first) == first_value(10, 0x50, 60)
    assert await env.read_ok(err_status) == (1 << 10 | 1 << 2)

    # Sticky bit set in the cycle of its own clear stays set
    write = cocotb.start_soon(env.write(err_status, 1 << 2 | 1 << 10))
    await env.at_core_request(seq=err_fields(ERR["DESC_REJECT"], 0x52, 3))
    assert await write == OKAY
    assert await env.read_ok(err_status) == 1 << 2


# ----------------------------------------------------------------------------
# Counters
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def counters(dut):
    """Event counters add their events, clear on any write and saturate."""
    env = RegsEnv(dut)
    await env.start()
    rng = rng_for("counters")
    expected = {name: 0 for name in counter_names()}
    for _ in range(20):
        seq = dict(late_job=rng.getrandbits(1), desc_reject=rng.getrandbits(1))
        ingest = dict(malformed=rng.getrandbits(1))
        engine = dict(rank_drops=rng.randrange(9), collapsed_layers=rng.randrange(17),
                      pivot_hits=rng.randrange(33), solve_sat=rng.getrandbits(1),
                      basis_sat=rng.getrandbits(1))
        apply = dict(sat_ant=rng.getrandbits(8), sat_layer=rng.getrandbits(16))
        await env.pulse(seq=seq, ingest=ingest, engine=engine, apply=apply)
        expected["CNT_LATE_JOB"] += seq["late_job"]
        expected["CNT_DESC_REJECT"] += seq["desc_reject"]
        expected["CNT_GROUP_MALFORMED"] += ingest["malformed"]
        expected["CNT_RANK_DROP"] += engine["rank_drops"]
        expected["CNT_LAYER_COLLAPSE"] += engine["collapsed_layers"]
        expected["CNT_PIVOT_FLOOR"] += engine["pivot_hits"]
        expected["CNT_SOLVE_SAT"] += engine["solve_sat"]
        expected["CNT_BASIS_SAT"] += engine["basis_sat"]
        expected["CNT_SATURATION"] += (bin(apply["sat_ant"]).count("1")
                                       + bin(apply["sat_layer"]).count("1"))
        for port in range(8):
            expected[f"SAT_ANT({port})"] += apply["sat_ant"] >> port & 1
        for lane in range(16):
            expected[f"SAT_LANE({lane})"] += apply["sat_layer"] >> lane & 1
    # A level held over several cycles counts once per cycle
    await env.pulse(cycles=5, seq=dict(late_job=1))
    expected["CNT_LATE_JOB"] += 5
    for name, value in expected.items():
        assert await env.read_ok(env.offset(name)) == value, name

    # Any write clears, whatever its data and strobes
    for index, name in enumerate(counter_names()):
        await env.write_ok(env.offset(name), 0x1234_5678, strobe=1 << (index % 4))
        assert await env.read_ok(env.offset(name)) == 0, name

    # An increment in the cycle of the clear is counted
    await env.pulse(cycles=3, engine=dict(pivot_hits=7))
    write = cocotb.start_soon(env.write(env.offset("CNT_PIVOT_FLOOR"), 0))
    await env.at_core_request(engine=dict(pivot_hits=5))
    assert await write == OKAY
    assert await env.read_ok(env.offset("CNT_PIVOT_FLOOR")) == 5

    # Saturation: preset every counter near the top through the flops
    await FallingEdge(dut.clk)
    dut.u_regs.counter_q.value = sum((0xFFFF_FFF0 << (32 * index))
                                     for index in range(len(counter_names())))
    await env.pulse(cycles=20, seq=dict(late_job=1), engine=dict(pivot_hits=33, basis_sat=1),
                    apply=dict(sat_ant=0xFF, sat_layer=0xFFFF))
    for name in ["CNT_LATE_JOB", "CNT_BASIS_SAT", "CNT_PIVOT_FLOOR", "CNT_SATURATION",
                 "SAT_ANT(7)", "SAT_LANE(0)"]:
        assert await env.read_ok(env.offset(name)) == 0xFFFF_FFFF, name
    assert await env.read_ok(env.offset("CNT_RANK_DROP")) == 0xFFFF_FFF0


# ----------------------------------------------------------------------------
# SINR
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def sinr(dut):
    """SINR registers take the estimate on sinr_valid and keep it."""
    env = RegsEnv(dut)
    await env.start()
    rng = rng_for("sinr")
    values = [rng.getrandbits(8) for _ in range(16)]
    values[5] = 0x80
    await env.pulse(apply=dict(sinr_valid=1, sinr=sinr_vector(values)))
    env.set_status("apply", sinr=sinr_vector([0x11] * 16))
    await ClockCycles(dut.clk, 4)
    for lane in range(16):
        assert await env.read_ok(env.offset(f"SINR({lane})")) == 0x100 | values[lane]


# ----------------------------------------------------------------------------
# Descriptor push
# ----------------------------------------------------------------------------

@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def descriptor_push(dut):
    """Push sends the staged words once, keeps them, and is refused when full."""
    env = RegsEnv(dut)
    await env.start()
    rng = rng_for("descriptor_push")
    words = [rng.getrandbits(32) for _ in range(16)]
    for index, word in enumerate(words):
        await env.write_ok(env.offset(f"DESC_DATA({index})"), word)
    await env.write_ok(env.offset("DESC_PUSH"), 0, strobe=0x1)
    await ClockCycles(dut.clk, 4)
    staged = sum(word << (32 * index) for index, word in enumerate(words))
    assert env.pushes == [staged]

    # Staging is kept, so only word 0 is rewritten for the next push
    for index, word in enumerate(words):
        assert await env.read_ok(env.offset(f"DESC_DATA({index})")) == word
    words[0] = 0x0012_0B07 | 1 << 8
    await env.write_ok(env.offset("DESC_DATA(0)"), words[0])
    await env.write_ok(env.offset("DESC_PUSH"), 0xFFFF_FFFF)
    await ClockCycles(dut.clk, 4)
    staged = sum(word << (32 * index) for index, word in enumerate(words))
    assert env.pushes[1:] == [staged]

    # Queue full: SLVERR, nothing pushed, QUEUE_FULL with staged slot and first group
    env.set_status("push_rsp", ready=0, level=16)
    env.set_status("seq", queue_level=16)
    await ClockCycles(dut.clk, 2)
    assert await env.write(env.offset("DESC_PUSH"), 1) == SLVERR
    await ClockCycles(dut.clk, 4)
    assert len(env.pushes) == 2
    assert await env.read_ok(env.offset("ERR_STATUS")) == 1 << ERR["QUEUE_FULL"]
    assert await env.read_ok(env.offset("ERR_FIRST")) == first_value(3, 0x07, 0x12)
    assert await env.read_ok(env.offset("ERR_COUNT")) == 1
    assert await env.read_ok(env.offset("IRQ_STATUS")) == IRQ_ERROR
    status = await env.read_ok(env.offset("STATUS"))
    assert status & 0x3F == 16 | 1 << 5
    assert await env.read_ok(env.offset("DESC_LEVEL")) == 16

    # Room again
    env.set_status("push_rsp", ready=1, level=15)
    await ClockCycles(dut.clk, 2)
    await env.write_ok(env.offset("DESC_PUSH"), 0)
    await ClockCycles(dut.clk, 4)
    assert env.pushes[2:] == [staged]


# ----------------------------------------------------------------------------
# Resets under traffic
# ----------------------------------------------------------------------------

class BusMonitor:
    """Counts handshakes on the register port and checks the reset rules."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.accepted = {"aw": 0, "w": 0, "ar": 0}
        self.answered = {"b": 0, "r": 0}
        self.core_down_answers = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        b_old = False
        r_old = False
        was_down = False
        down_before = False
        while True:
            await FallingEdge(dut.s_axil_aclk)
            if not int(dut.s_axil_aresetn.value):
                b_old = r_old = False
                self.accepted = {"aw": 0, "w": 0, "ar": 0}
                self.answered = {"b": 0, "r": 0}
                continue
            core_down = not int(dut.rst_n.value)

            # A response raised at a clock edge after two samples with the
            # core down must be an error, as the bridge registers the link state
            b_valid = bool(int(dut.s_axil_bvalid.value))
            r_valid = bool(int(dut.s_axil_rvalid.value))
            for valid, old, resp in ((b_valid, b_old, dut.s_axil_bresp),
                                     (r_valid, r_old, dut.s_axil_rresp)):
                if valid and not old:
                    if was_down and down_before:
                        assert int(resp.value) == SLVERR
                    if core_down and int(resp.value) == SLVERR:
                        self.core_down_answers += 1
            b_old = b_valid and not int(dut.s_axil_bready.value)
            r_old = r_valid and not int(dut.s_axil_rready.value)
            down_before = was_down
            was_down = core_down

            if core_down and down_before:
                for name in ("awready", "wready", "arready"):
                    assert not int(getattr(dut, f"s_axil_{name}").value), \
                        f"{name} high while the core is in reset"
            for name in ("aw", "w", "ar"):
                if int(getattr(dut, f"s_axil_{name}valid").value) and \
                        int(getattr(dut, f"s_axil_{name}ready").value):
                    self.accepted[name] += 1
            if b_valid and int(dut.s_axil_bready.value):
                self.answered["b"] += 1
            if r_valid and int(dut.s_axil_rready.value):
                self.answered["r"] += 1
                if int(dut.s_axil_rresp.value) == SLVERR:
                    assert int(dut.s_axil_rdata.value) == 0

    def balanced(self):
        return (self.accepted["aw"] == self.accepted["w"] == self.answered["b"]
                and self.accepted["ar"] == self.answered["r"])


async def wait_ready(env, released_ps):
    """The port must accept again within the bound of the Interface
    Specification, section 6, after a reset input is released."""
    dut = env.dut
    limit = released_ps + 12 * CORE_PERIOD_PS + 4 * env.bus_period_ps
    while not (int(dut.s_axil_awready.value) or int(dut.s_axil_arready.value)):
        await RisingEdge(dut.s_axil_aclk)
        assert get_sim_time("ps") <= limit + env.bus_period_ps, "ready too late after reset"


async def traffic(env, rng, count, log):
    """Back-to-back writes and reads of the staging words, both channels busy."""
    async def one_write(index, value):
        resp = await env.write(env.offset(f"DESC_DATA({index})"), value)
        log.append(("w", index, value, resp))

    async def one_read(index):
        value, resp = await env.read(env.offset(f"DESC_DATA({index})"))
        log.append(("r", index, value, resp))

    tasks = []
    for _ in range(count):
        tasks.append(cocotb.start_soon(one_write(rng.randrange(8), rng.getrandbits(32))))
        tasks.append(cocotb.start_soon(one_read(rng.randrange(8))))
    return tasks


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def core_reset_under_traffic(dut):
    """Core reset alone: every accepted request answered once, SLVERR while down."""
    env = RegsEnv(dut)
    await env.start()
    monitor = BusMonitor(env)
    rng = rng_for("core_reset")
    opened = []
    failed = 0
    for round_index in range(3):
        log = []
        tasks = await traffic(env, rng, 12, log)

        # Reset while requests are open, a little later in each round
        target = 6 + 4 * round_index
        while monitor.accepted["ar"] + monitor.accepted["aw"] < target + sum(opened):
            await FallingEdge(dut.s_axil_aclk)
        await ClockCycles(dut.clk, round_index, rising=False)
        # Ten core cycles span the two bus edges at which the bus half answers
        # the open requests, so the first answer comes while the core is down
        dut.core_rst_n.value = 0
        await ClockCycles(dut.clk, 10 + 20 * round_index)
        dut.core_rst_n.value = 1
        readiness = cocotb.start_soon(wait_ready(env, get_sim_time("ps")))

        # Access in the first bus cycle after the synchronized core reset ends
        while not int(dut.rst_n.value):
            await RisingEdge(dut.clk)
        await RisingEdge(dut.s_axil_aclk)
        probe = cocotb.start_soon(env.read(env.offset("GROUP_ACTIVE")))
        for task in tasks:
            await task
        value, resp = await probe
        assert resp == OKAY and value == 68
        await readiness
        await ClockCycles(dut.s_axil_aclk, 20)
        assert monitor.balanced(), (monitor.accepted, monitor.answered)
        assert all(entry[3] in (OKAY, SLVERR) for entry in log)
        failed += sum(entry[3] == SLVERR for entry in log)
        opened.append(monitor.accepted["ar"] + monitor.accepted["aw"] - sum(opened))

        # Everything written before the reset is gone; accesses after it stick
        for index in range(8):
            await env.write_ok(env.offset(f"DESC_DATA({index})"), 0)
        for index in range(8):
            assert await env.read_ok(env.offset(f"DESC_DATA({index})")) == 0
    assert failed > 0, "no request met a core reset"
    assert monitor.core_down_answers > 0, "no answer given while the core was in reset"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def bus_reset_under_traffic(dut):
    """Bus reset alone: the core keeps its state and keeps counting."""
    env = RegsEnv(dut)
    await env.start()
    rng = rng_for("bus_reset")
    values = [rng.getrandbits(32) for _ in range(8)]
    for index, value in enumerate(values):
        await env.write_ok(env.offset(f"DESC_DATA({index})"), value)
    await env.write_ok(env.offset("RANK_THRESHOLD"), 0x1234)
    for round_index in range(3):
        log = []
        before = env.core_requests
        targets = []

        async def one_write(index, value):
            targets.append((index, value))
            await env.write(env.offset(f"DESC_DATA({index})"), value)

        tasks = [cocotb.start_soon(one_write(index, rng.getrandbits(32))) for index in range(4)]
        tasks += await traffic(env, rng, 0, log)
        await ClockCycles(dut.s_axil_aclk, 6 + 5 * round_index)
        await FallingEdge(dut.s_axil_aclk)
        dut.s_axil_aresetn.value = 0

        # The core keeps running while the bus half is held
        await env.pulse(cycles=3, seq=dict(late_job=1))
        await ClockCycles(dut.s_axil_aclk, 5)
        assert not int(dut.s_axil_bvalid.value) and not int(dut.s_axil_rvalid.value)
        for name in ("awready", "wready", "arready"):
            assert not int(getattr(dut, f"s_axil_{name}").value)
        for task in tasks:
            task.cancel()
        await FallingEdge(dut.s_axil_aclk)
        dut.s_axil_aresetn.value = 1
        readiness = cocotb.start_soon(wait_ready(env, get_sim_time("ps")))

        # Access in the first bus cycle after the bus reset ends
        await RisingEdge(dut.s_axil_aclk)
        value = await env.read_ok(env.offset("RANK_THRESHOLD"))
        await readiness
        assert value == 0x1234
        assert await env.read_ok(env.offset("CNT_LATE_JOB")) == 3
        await env.write_ok(env.offset("CNT_LATE_JOB"), 0)

        # A write handed over before the reset may have landed, never anything else
        issued = env.core_requests - before
        assert issued <= 4 + 2
        for index in range(4):
            value = await env.read_ok(env.offset(f"DESC_DATA({index})"))
            allowed = {values[index]} | {v for i, v in targets if i == index}
            assert value in allowed, f"DESC_DATA({index}) = 0x{value:08x}"
            values[index] = value
        for index in range(4, 8):
            assert await env.read_ok(env.offset(f"DESC_DATA({index})")) == values[index]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def core_reset_in_flight(dut):
    """A write caught by a core reset at any point of its crossing never lands
    after the reset, whatever the toggle polarity."""
    env = RegsEnv(dut)
    await env.start()
    staging = env.offset("DESC_DATA(5)")
    answers = set()
    for phase in range(16):
        for polarity in range(2):
            if polarity:
                await env.write_ok(env.offset("DESC_DATA(6)"), phase)
            write = cocotb.start_soon(env.write(staging, 0xA5A5_0000 | phase))
            while not int(dut.u_axil_cdc.in_flight_q.value):
                await FallingEdge(dut.s_axil_aclk)
            await ClockCycles(dut.clk, phase, rising=False)
            dut.core_rst_n.value = 0
            await ClockCycles(dut.clk, 2, rising=False)
            dut.core_rst_n.value = 1
            answers.add(await write)
            assert await env.read_ok(staging) == 0, f"phase {phase}"
            assert await env.read_ok(env.offset("DESC_DATA(6)")) == 0
    assert answers == {OKAY, SLVERR}, answers


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def core_reset_half_write(dut):
    """A write with one half accepted before a core reset is answered SLVERR
    once the other half comes, and never reaches the registers."""
    env = RegsEnv(dut)
    await env.start(master=False)
    staging = env.offset("DESC_DATA(2)")
    for first in ("aw", "w"):
        beats = {"aw": dict(awaddr=staging, awprot=0),
                 "w": dict(wdata=0xDEAD_BEEF, wstrb=0xF)}
        second = "w" if first == "aw" else "aw"
        before = env.core_requests
        await handshake(dut, first, **beats[first])
        await ClockCycles(dut.s_axil_aclk, 3, rising=False)
        dut.core_rst_n.value = 0
        await ClockCycles(dut.clk, 4, rising=False)
        dut.core_rst_n.value = 1
        dut.s_axil_bready.value = 0
        await ClockCycles(dut.s_axil_aclk, 30, rising=False)
        assert not int(dut.s_axil_bvalid.value), "answered before the write was complete"
        await handshake(dut, second, **beats[second])
        resp, _ = await response(dut, "b")
        assert resp == SLVERR, f"{first} first: {resp}"
        await FallingEdge(dut.s_axil_aclk)
        dut.s_axil_bready.value = 0
        assert env.core_requests == before, "the write reached the core"
        await handshake(dut, "ar", araddr=staging, arprot=0)
        resp, data = await response(dut, "r")
        assert resp == OKAY and data == 0, (resp, data)
        await FallingEdge(dut.s_axil_aclk)
        dut.s_axil_rready.value = 0


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reset_stress(dut):
    """Random core and bus resets of any length under traffic, then a check of
    every staging word against the writes that can have taken effect."""
    env = RegsEnv(dut)
    await env.start()
    monitor = BusMonitor(env)
    rng = rng_for("reset_stress" + cocotb.plusargs.get("stress_seed", ""))
    model = [0] * 8
    for round_index in range(int(cocotb.plusargs.get("stress_rounds", "24"))):
        log = []
        kind = rng.choice(["core", "core", "bus", "both"])

        async def one_write(index, value):
            resp = await env.write(env.offset(f"DESC_DATA({index})"), value)
            log.append(("w", index, value, resp, get_sim_time("ps")))

        async def one_read(index):
            value, resp = await env.read(env.offset(f"DESC_DATA({index})"))
            log.append(("r", index, value, resp, get_sim_time("ps")))

        tasks = []
        for _ in range(rng.randrange(2, 10)):
            tasks.append(cocotb.start_soon(one_write(rng.randrange(8), rng.getrandbits(32))))
            tasks.append(cocotb.start_soon(one_read(rng.randrange(8))))
        await Timer(rng.randrange(1, 200) * 100, unit="ps")
        await ClockCycles(dut.s_axil_aclk, rng.randrange(0, 12))
        await Timer(rng.randrange(1, 100) * 37, unit="ps")
        core_cycles = rng.choice([1, 1, 2, 3, 5, 12, 30])
        bus_cycles = rng.choice([1, 2, 4, 9])
        reset_start = get_sim_time("ps")
        if kind in ("core", "both"):
            dut.core_rst_n.value = 0
        if kind == "bus":
            dut.s_axil_aresetn.value = 0
        if kind == "both":
            await ClockCycles(dut.clk, rng.randrange(0, 4))
            dut.s_axil_aresetn.value = 0
        if kind in ("core", "both"):
            await Timer(core_cycles * CORE_PERIOD_PS, unit="ps")
            dut.core_rst_n.value = 1
        if kind in ("bus", "both"):
            await Timer(bus_cycles * env.bus_period_ps, unit="ps")
            dut.s_axil_aresetn.value = 1
        while not int(dut.rst_n.value):
            await RisingEdge(dut.clk)
        reset_end = get_sim_time("ps")

        # Access in the first bus cycle after the reset ends
        await RisingEdge(dut.s_axil_aclk)
        probe = cocotb.start_soon(env.read(env.offset("ID")))
        for task in tasks:
            await task
        value, resp = await probe
        assert resp == OKAY and value == 0x4956_0100, f"round {round_index}: {resp} {value}"
        await ClockCycles(dut.s_axil_aclk, 20)
        if kind == "core":
            assert monitor.balanced(), (round_index, monitor.accepted, monitor.answered)

        # Staging words: a core reset wipes them, after which only writes
        # answered OKAY after the reset may have landed. A write answered in the
        # bus cycle that first sees the reset was carried out before it. Without
        # a core reset, any write of the round may have landed.
        settled = max(reset_end, reset_start + 3 * env.bus_period_ps)
        for index in range(8):
            writes = [entry for entry in log if entry[0] == "w" and entry[1] == index]
            if kind == "bus":
                allowed = {model[index]} | {entry[2] for entry in writes}
            else:
                late = [entry for entry in writes if entry[3] == OKAY and entry[4] > settled]
                allowed = {late[-1][2]} if late else {0}
            value = await env.read_ok(env.offset(f"DESC_DATA({index})"))
            assert value in allowed, (round_index, kind, index, hex(value),
                                      [hex(v) for v in allowed])
            model[index] = value


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


SOURCES = ["ivm_pkg.sv", "ivm_sync.sv", "ivm_reset_sync.sv", "ivm_axil_cdc.sv", "ivm_regs_cal.sv",
           "ivm_regs.sv", str(HERE / "ivm_regs_tb.sv")]


def header_offsets(folder):
    """Offsets and fields of the header by their specification names, also
    written to ``folder`` for the cocotb environment."""
    registers = {name: f"IVM_REG_{name}" for name in [*SPEC_REGS, *SPEC_CAL]}
    values = read_header([*registers.values(), *SPEC_FIELDS])
    offsets = {name: values[macro] for name, macro in registers.items()}
    offsets.update((name, values[name]) for name in SPEC_FIELDS)
    folder.mkdir(parents=True, exist_ok=True)
    header_json = folder / "offsets.json"
    header_json.write_text(json.dumps(offsets))
    os.environ["IVM_REGS_HEADER_JSON"] = str(header_json)
    return offsets


# Bus clock of 100 MHz and of 500 MHz against the core clock of 368.64 MHz.
# The fast case also builds the BUILD register of the weights-only build.
CLOCK_CASES = [
    ("slow_bus", 10000, "full", 0),
    ("fast_bus", 2000, "layout", 1),
]


@pytest.mark.parametrize("name,bus_period_ps,preset,weights_only", CLOCK_CASES,
                         ids=[case[0] for case in CLOCK_CASES])
def test_regs(name, bus_period_ps, preset, weights_only):
    build_name = f"regs_{name}"
    build_dir = pathlib.Path(os.environ.get("IVM_BUILD_DIR", ROOT / "build")) / "sim" / build_name
    offsets = header_offsets(build_dir / "header")
    for reg, spec in [*SPEC_REGS.items(), *SPEC_CAL.items()]:
        assert offsets[reg] == spec[0], f"header {reg} 0x{offsets[reg]:03x} != spec 0x{spec[0]:03x}"
    for field, value in SPEC_FIELDS.items():
        assert offsets[field] == value, f"header {field} 0x{offsets[field]:x} != spec 0x{value:x}"
    runner.run(
        "ivm_regs_tb",
        "test_regs",
        SOURCES,
        preset=preset,
        params={"WEIGHTS_ONLY": weights_only},
        build_name=build_name,
        plusargs=[f"+axil_period_ps={bus_period_ps}", f"+preset={preset}",
                  f"+weights_only={weights_only}"],
    )
