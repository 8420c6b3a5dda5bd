# ============================================================================
# test_wrappers.py
# FIFO and RAM wrapper tests, flops and macro tiling
# ============================================================================

import pathlib
import random
import sys

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

MACRO_MODELS = sorted(str(p) for p in (HERE.parents[2] / "syn" / "asap7").glob("*.sv"))


async def reset(dut):
    dut.rst_n.value = 0
    for name in ("fifo_in_valid", "fifo_out_ready", "sp_cs", "sp_we", "tp_re", "tp_we",
                 "gate_en", "gate_test_en"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


@cocotb.test()
async def fifo_random(dut):
    """Random push and pop against a queue, with level and full checks."""
    depth = int(dut.FIFO_DEPTH.value)
    await reset(dut)
    rng = random.Random(7)
    expected = []
    sent = 0
    popped = 0
    full_seen = False
    for cycle in range(3000):
        phase = (cycle // 300) % 3
        push_rate, pop_rate = [(0.9, 0.3), (0.3, 0.9), (1.0, 1.0)][phase]
        data = rng.getrandbits(16)
        dut.fifo_in_valid.value = int(rng.random() < push_rate)
        dut.fifo_in_data.value = data
        dut.fifo_out_ready.value = int(rng.random() < pop_rate)
        await ReadOnly()
        level = int(dut.fifo_level.value)
        assert level == len(expected), f"level {level}, model {len(expected)}"
        assert int(dut.fifo_in_ready.value) == int(level < depth)
        assert int(dut.fifo_out_valid.value) == int(level > 0)
        full_seen |= level == depth
        push = int(dut.fifo_in_valid.value) and int(dut.fifo_in_ready.value)
        pop = int(dut.fifo_out_valid.value) and int(dut.fifo_out_ready.value)
        if pop:
            assert int(dut.fifo_out_data.value) == expected[0]
            expected.pop(0)
            popped += 1
        if push:
            expected.append(data)
            sent += 1
        await RisingEdge(dut.clk)
    assert full_seen and popped > 600


@cocotb.test()
async def fifo_full_rate(dut):
    """Push and pop in every cycle keeps the level constant."""
    if int(dut.FIFO_DEPTH.value) < 2:
        return
    await reset(dut)
    dut.fifo_in_valid.value = 1
    dut.fifo_in_data.value = 0
    await RisingEdge(dut.clk)
    dut.fifo_out_ready.value = 1
    for value in range(1, 200):
        dut.fifo_in_data.value = value
        await ReadOnly()
        assert int(dut.fifo_in_ready.value) == 1
        assert int(dut.fifo_out_valid.value) == 1
        assert int(dut.fifo_out_data.value) == value - 1
        await RisingEdge(dut.clk)


@cocotb.test()
async def ram_random(dut):
    """Random reads and writes on both RAMs against a dictionary model."""
    width = int(dut.RAM_WIDTH.value)
    depth = int(dut.RAM_DEPTH.value)
    await reset(dut)
    rng = random.Random(11)
    single = {}
    dual = {}
    for address in range(depth):
        value = rng.getrandbits(width)
        single[address] = value
        dual[address] = value
        dut.sp_cs.value = 1
        dut.sp_we.value = 1
        dut.sp_addr.value = address
        dut.sp_wdata.value = value
        dut.tp_we.value = 1
        dut.tp_waddr.value = address
        dut.tp_wdata.value = value
        await RisingEdge(dut.clk)
    dut.tp_we.value = 0
    sp_expect = None
    tp_expect = None
    checks = 0
    for _ in range(4000):
        sp_cs = rng.random() < 0.7
        sp_we = rng.random() < 0.4
        sp_addr = rng.randrange(depth)
        sp_data = rng.getrandbits(width)
        tp_re = rng.random() < 0.7
        tp_we = rng.random() < 0.5
        tp_raddr = rng.randrange(depth)
        tp_waddr = tp_raddr if rng.random() < 0.2 else rng.randrange(depth)
        tp_data = rng.getrandbits(width)
        dut.sp_cs.value = int(sp_cs)
        dut.sp_we.value = int(sp_we)
        dut.sp_addr.value = sp_addr
        dut.sp_wdata.value = sp_data
        dut.tp_re.value = int(tp_re)
        dut.tp_raddr.value = tp_raddr
        dut.tp_we.value = int(tp_we)
        dut.tp_waddr.value = tp_waddr
        dut.tp_wdata.value = tp_data
        await ReadOnly()
        if sp_expect is not None:
            assert int(dut.sp_rdata.value) == sp_expect
            checks += 1
        if tp_expect is not None:
            assert int(dut.tp_rdata.value) == tp_expect
            checks += 1
        if sp_cs and not sp_we:
            sp_expect = single[sp_addr]
        if sp_cs and sp_we:
            single[sp_addr] = sp_data
        if tp_re:
            tp_expect = dual[tp_raddr]
        if tp_we:
            dual[tp_waddr] = tp_data
        await RisingEdge(dut.clk)
    assert checks > 4000


@cocotb.test()
async def clock_gate(dut):
    """The gated clock gives exactly one edge per cycle with the enable set at
    the rising edge before it, from either enable input."""
    await reset(dut)
    rng = random.Random(5)
    expected = int(dut.gated_count.value)
    await RisingEdge(dut.clk)
    for _ in range(400):
        # Change the enables in the high phase half of the time, where a plain
        # AND gate would cut or add a clock pulse
        if rng.random() < 0.5:
            await Timer(2, unit="ns")
        else:
            await FallingEdge(dut.clk)
        enable = rng.random() < 0.5
        test_enable = rng.random() < 0.2
        dut.gate_en.value = int(enable)
        dut.gate_test_en.value = int(test_enable)
        await RisingEdge(dut.clk)
        await ReadOnly()
        expected += int(enable or test_enable)
        assert int(dut.gated_count.value) == expected & 0xFFFF


CASES = [
    ("flop", 4, 100, 40, ()),
    ("deep", 7, 100, 200, ()),
    ("macro", 2, 100, 200, ("-DIVM_ASAP7_MACROS",)),
    ("macro_wide", 1, 300, 300, ("-DIVM_ASAP7_MACROS",)),
]


@pytest.mark.parametrize("name,fifo_depth,width,depth,defines", CASES,
                         ids=[case[0] for case in CASES])
def test_wrappers(name, fifo_depth, width, depth, defines):
    sources = ["ivm_pkg.sv", "ivm_clock_gate.sv", "ivm_fifo.sv", "ivm_ram_pkg.sv", "ivm_ram_1rw.sv", "ivm_ram_1r1w.sv"]
    if defines:
        sources = MACRO_MODELS + sources
    sources.append(str(HERE / "ivm_wrappers_tb.sv"))
    runner.run(
        "ivm_wrappers_tb",
        "test_wrappers",
        sources,
        params={"FIFO_DEPTH": fifo_depth, "RAM_WIDTH": width, "RAM_DEPTH": depth},
        build_name=f"wrappers_{name}",
        extra_args=defines,
    )
