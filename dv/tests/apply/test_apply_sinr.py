# ============================================================================
# test_apply_sinr.py
# SINR estimate unit against the transaction model
# ============================================================================

import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
for path in (HERE.parents[1], HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge  # noqa: E402

from common import runner  # noqa: E402
from model.apply import NUM_LANE, SINR_LIMIT, SINR_NONE, sinr_code  # noqa: E402

GAIN_SUM_W = 32
SINR_W = 8

# Longest wait from start to done: one cycle per lane and the pipeline
DONE_LIMIT = NUM_LANE + 12


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------

def random_sum(rng):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.15:
        return (1 << GAIN_SUM_W) - 1
    width = rng.randint(1, GAIN_SUM_W)
    return rng.getrandbits(width) | (1 << (width - 1))


def pack_sums(gain, error, mixed):
    word = 0
    for lane in range(NUM_LANE):
        word |= gain[lane] << (NUM_LANE + NUM_LANE * GAIN_SUM_W + lane * GAIN_SUM_W)
        word |= error[lane] << (NUM_LANE + lane * GAIN_SUM_W)
        word |= mixed[lane] << lane
    return word


def expected_codes(gain, error, mixed, active, no_estimate):
    codes = [SINR_NONE] * NUM_LANE
    if no_estimate:
        return codes
    for lane in range(NUM_LANE):
        if active >> lane & 1 and not mixed[lane]:
            codes[lane] = sinr_code(gain[lane], error[lane])
    return codes


def lane_codes(word):
    return [(word >> (SINR_W * lane)) & 0xFF for lane in range(NUM_LANE)]


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------

@cocotb.test()
async def estimates_at_done(dut):
    """Random sums, shared lanes, active lanes and symbols without an estimate,
    started back to back: every lane holds the model's code once done is set,
    and done stays low until then."""
    rng = random.Random(211)
    dut.start.value = 0
    dut.no_estimate.value = 0
    dut.gain_sum.value = 0
    dut.lane_active.value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)

    estimates = 0
    for symbol in range(80):
        gain = [random_sum(rng) for _ in range(NUM_LANE)]
        error = [random_sum(rng) for _ in range(NUM_LANE)]
        mixed = [int(rng.random() < 0.1) for _ in range(NUM_LANE)]
        active = rng.getrandbits(NUM_LANE) if rng.random() < 0.8 else (1 << NUM_LANE) - 1
        no_estimate = int(rng.random() < 0.1)

        await FallingEdge(dut.clk)
        dut.gain_sum.value = pack_sums(gain, error, mixed)
        dut.lane_active.value = active
        dut.no_estimate.value = no_estimate
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0

        expected = expected_codes(gain, error, mixed, active, no_estimate)
        for cycle in range(DONE_LIMIT + 1):
            await ReadOnly()
            if int(dut.done.value):
                break
            assert cycle < DONE_LIMIT, f"symbol {symbol}: no done after {DONE_LIMIT} cycles"
            await RisingEdge(dut.clk)
        assert no_estimate or cycle >= NUM_LANE, \
            f"symbol {symbol}: done {cycle} cycles after start, before every lane"
        seen = lane_codes(int(dut.lane_sinr.value))
        assert seen == expected, f"symbol {symbol}: codes {seen}, model {expected}"
        estimates += sum(code not in (SINR_NONE, SINR_LIMIT) for code in expected)

        # the next symbol may start in the cycle after done
        for _ in range(1 + rng.choice([0, 0, 1, 3])):
            await RisingEdge(dut.clk)

    assert estimates > 200, f"only {estimates} lane estimates checked"
    dut._log.info(f"{estimates} lane estimates checked")


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

def test_apply_sinr():
    runner.run("ivm_apply_sinr_tb", "test_apply_sinr",
               ["ivm_pkg.sv", "ivm_apply_log_table.sv", "ivm_apply_sinr.sv",
                str(HERE / "ivm_apply_sinr_tb.sv")],
               preset="layout", build_name="apply_sinr")
