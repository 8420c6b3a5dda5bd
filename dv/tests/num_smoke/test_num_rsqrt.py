# ============================================================================
# test_num_rsqrt.py
# Reciprocal square root against its integer formula
# ============================================================================

import math
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "common"))

import num_ref  # noqa: E402
import runner  # noqa: E402

IN_W = 48


def stimulus(rng, count):
    edges = [0, 1, 2, 3, 4, 15, 16, 17, (1 << 17) - 1, 1 << 17, (1 << 34) - 1,
             (1 << 47), (1 << 48) - 1]
    edges += [1 << shift for shift in range(IN_W)]
    edges += [(index << 8) for index in range(128, 512, 7)]
    values = list(edges)
    while len(values) < count:
        length = rng.randrange(1, IN_W + 1)
        values.append(rng.randrange(1 << (length - 1), 1 << length))
    return values


@cocotb.test()
async def rsqrt_formula(dut):
    rng = random.Random(5)
    # A falling reset edge before the clock starts clears every flop
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2714, unit="ps").start())
    dut.in_valid_i.value = 0
    dut.in_x_i.value = 0
    dut.in_tag_i.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)

    values = stimulus(rng, 4000)
    issued = []
    results = []
    cycle = 0
    index = 0
    while len(results) < len(values):
        # Random gaps in the input keep the valid pipeline honest
        send = index < len(values) and rng.random() < 0.8
        dut.in_valid_i.value = int(send)
        dut.in_x_i.value = values[index] if send else rng.randrange(1 << IN_W)
        if send:
            issued.append(values[index])
            index += 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.out_valid_o.value):
            results.append((int(dut.out_y_o.value), int(dut.out_k_o.value)))
        await FallingEdge(dut.clk)
        cycle += 1
        assert cycle < 10 * len(values), "results stopped"

    worst = 0.0
    for x, (y, k) in zip(issued, results):
        expected = num_ref.rsqrt(x)
        assert (y, k) == expected, f"x={x:#x}: got {(y, k)}, expected {expected}"
        if x:
            worst = max(worst, abs(y * 2.0 ** (-16 - k) * math.sqrt(x) - 1))
    # Independent float check of the formula itself
    assert worst < 2 ** -14.5, f"relative error {worst}"
    dut._log.info("%d inputs, worst relative error 2^%.2f", len(issued), math.log2(worst))


def test_num_rsqrt():
    runner.run(
        toplevel="ivm_rsqrt",
        test_module="test_num_rsqrt",
        sources=["ivm_pkg.sv", "ivm_rsqrt_table.sv", "ivm_rsqrt.sv"],
        preset="full",
        params={},
        build_name="num_rsqrt",
    )
