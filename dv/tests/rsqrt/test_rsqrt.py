# ============================================================================
# test_rsqrt.py
# Reciprocal square root against the numerics model
# ============================================================================

import math
import pathlib
import random
import sys

DV = pathlib.Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge  # noqa: E402

from common import runner  # noqa: E402
from model import numerics as num  # noqa: E402

IN_W = 48
PERIOD_PS = 2713
DRAIN_CYCLES = 64


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------

def directed_inputs():
    values = list(range(0, 300))
    for bit in range(IN_W):
        values += [1 << bit, (1 << bit) + 1, (1 << (bit + 1)) - 1]
    values.append((1 << IN_W) - 1)
    values += [(1 << 34) - 1, 1 << 47, 3 << 46]

    # First and last mantissa of every table index, at an odd and an even exponent
    for index in range(128, 512):
        for low in (index << 8, (index << 8) + 255):
            values.append(low << 1)
            values.append(low << 23)
            values.append(low >> 1 if low & 1 == 0 else low << 3)
    return [v for v in values if 0 <= v < (1 << IN_W)]


def random_inputs(rng, count):
    values = []
    for _ in range(count):
        width = rng.randint(1, IN_W)
        values.append(rng.getrandbits(width) | (1 << (width - 1)))
    return values


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

async def reset(dut):
    dut.in_valid_i.value = 0
    dut.in_x_i.value = 0
    dut.in_tag_i.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


async def monitor(dut, seen):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.out_valid_o.value):
            seen.append((int(dut.out_y_o.value), int(dut.out_k_o.value),
                         int(dut.out_tag_o.value)))


async def run_inputs(dut, values, rng, gap_probability):
    seen = []
    watcher = cocotb.start_soon(monitor(dut, seen))
    tags = []
    for value in values:
        await RisingEdge(dut.clk)

        # Idle cycles carry a random input that must not come out
        while rng.random() < gap_probability:
            dut.in_valid_i.value = 0
            dut.in_x_i.value = rng.getrandbits(IN_W)
            await RisingEdge(dut.clk)
        tag = rng.getrandbits(1)
        tags.append(tag)
        dut.in_valid_i.value = 1
        dut.in_x_i.value = value
        dut.in_tag_i.value = tag
    await RisingEdge(dut.clk)
    dut.in_valid_i.value = 0
    await ClockCycles(dut.clk, DRAIN_CYCLES)
    watcher.cancel()
    return seen, tags


def check(dut, values, seen, tags):
    assert len(seen) == len(values), f"{len(values)} inputs, {len(seen)} results"
    errors = 0
    for value, tag, (y, k, out_tag) in zip(values, tags, seen):
        want_y, want_k = num.rsqrt(value)
        if (y, k, out_tag) != (want_y, want_k, tag):
            errors += 1
            if errors <= 10:
                dut._log.error("x=%d: got y=%d k=%d tag=%d, model y=%d k=%d tag=%d",
                               value, y, k, out_tag, want_y, want_k, tag)
    assert errors == 0, f"{errors} of {len(values)} results differ from the model"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def rsqrt_directed(dut):
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps", period_high=PERIOD_PS // 2).start())
    await reset(dut)
    rng = random.Random(11)
    values = directed_inputs()
    seen, tags = await run_inputs(dut, values, rng, gap_probability=0.0)
    check(dut, values, seen, tags)


@cocotb.test()
async def rsqrt_random_gaps(dut):
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps", period_high=PERIOD_PS // 2).start())
    await reset(dut)
    rng = random.Random(12)
    values = random_inputs(rng, 6000)
    seen, tags = await run_inputs(dut, values, rng, gap_probability=0.3)
    check(dut, values, seen, tags)


@cocotb.test()
async def rsqrt_reset_flush(dut):
    """Inputs in flight at a reset never come out afterwards."""
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps", period_high=PERIOD_PS // 2).start())
    await reset(dut)
    rng = random.Random(13)
    for value in random_inputs(rng, 8):
        await RisingEdge(dut.clk)
        dut.in_valid_i.value = 1
        dut.in_x_i.value = value
    await RisingEdge(dut.clk)
    await reset(dut)
    seen = []
    watcher = cocotb.start_soon(monitor(dut, seen))
    await ClockCycles(dut.clk, DRAIN_CYCLES)
    watcher.cancel()
    assert not seen, f"{len(seen)} results left the pipeline after reset"
    values = random_inputs(rng, 200)
    seen, tags = await run_inputs(dut, values, rng, gap_probability=0.1)
    check(dut, values, seen, tags)


# ----------------------------------------------------------------------------
# Model checks without a simulator
# ----------------------------------------------------------------------------

def test_rsqrt_table_range():
    entries = list(num.RSQRT_TABLE.values())
    assert len(entries) == 384
    assert min(entries) == 65568 and max(entries) == 130817
    for index, entry in num.RSQRT_TABLE.items():
        exact = 2 ** 16 * math.sqrt(512 / (index + 0.5))
        assert abs(entry - exact) <= 0.5


def test_rsqrt_model_accuracy():
    rng = random.Random(14)
    worst = 0.0
    for value in directed_inputs()[1:] + random_inputs(rng, 20000):
        y, k = num.rsqrt(value)
        assert (1 << 16) <= y <= (1 << 17) - 1
        worst = max(worst, abs(y * 2.0 ** (-16 - k) * math.sqrt(value) - 1))
    assert worst < 2 ** -14.5


def test_rsqrt():
    runner.run("ivm_rsqrt", "test_rsqrt", ["ivm_pkg.sv", "ivm_rsqrt_table.sv", "ivm_rsqrt.sv"],
               preset="full", build_name="vnum_rsqrt")
