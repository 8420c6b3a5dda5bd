# ============================================================================
# test_vec_engine.py
# Vector engine smoke tests against the operation model
# ============================================================================

import collections
import pathlib
import random
import sys

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402
from vec_model import (  # noqa: E402
    ELEM_W, LANE_Q, NUM_ROW, OP_NAMES, ROW_DL, ROW_OWN0, ROW_OWN1, VOP_COPY, VOP_DOT,
    VOP_POWER, VOP_READ, VOP_REQ, VOP_RSP, VOP_SCALE, VOP_UPDATE, VOP_WRITE, VecModel,
    check_response, pack_elem,
)

SOURCES = [
    "ivm_pkg.sv",
    "ivm_ram_pkg.sv",
    "ivm_ram_1r1w.sv",
    "ivm_vec_row_file.sv",
    "ivm_vec_adder_tree.sv",
    "ivm_vec_max_tree.sv",
    "ivm_vec_lane.sv",
    "ivm_vec_engine.sv",
]

ELEM_MAX = (1 << (ELEM_W - 1)) - 1
ELEM_MIN = -(1 << (ELEM_W - 1))

# ----------------------------------------------------------------------------
# Driver
# ----------------------------------------------------------------------------


class VecDriver:
    """Offers one request at a time, holds it until accepted, checks responses."""

    def __init__(self, dut, num_ant):
        self.dut = dut
        self.model = VecModel(num_ant)
        self.expected = collections.deque()
        self.errors = []
        self.cycle = 0
        self.accept_cycles = []
        self.response_cycles = []

    async def reset(self):
        dut = self.dut
        dut.vop_req_i.value = 0
        # Reset is applied by its edge before the first clock, as the random
        # initial state may already hold it low
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def run(self, requests, idle_chance=0.0, rng=None):
        """Issue the requests in order, then wait for every response."""
        pending = collections.deque(requests)
        current = None
        drain = 0
        stall = 0
        while pending or current is not None or self.expected:
            if current is None and pending:
                if rng is None or rng.random() >= idle_chance:
                    current = pending.popleft()
            if current is None:
                self.dut.vop_req_i.value = 0
            else:
                self.dut.vop_req_i.value = VOP_REQ.pack(valid=1, **current)
            await ReadOnly()
            rsp = VOP_RSP.unpack(self.dut.vop_rsp_o.value)
            if rsp["valid"]:
                self.response_cycles.append(self.cycle)
                if not self.expected:
                    self.errors.append(f"cycle {self.cycle}: response with none expected")
                else:
                    expected = self.expected.popleft()
                    for error in check_response(expected, rsp):
                        self.errors.append(f"cycle {self.cycle} {OP_NAMES[expected['op']]} "
                                           f"tag {expected['tag']}: {error}")
            if current is not None and rsp["ready"]:
                self.accept_cycles.append(self.cycle)
                self.expected.append(self.model.execute(current))
                current = None
                stall = 0
            elif current is not None:
                stall += 1
                if stall > 64:
                    self.errors.append(f"cycle {self.cycle}: request never accepted")
                    break
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if not pending and current is None:
                drain += 1
                if drain > 64:
                    self.errors.append(f"{len(self.expected)} responses missing")
                    break
        self.dut.vop_req_i.value = 0


def random_elem(rng):
    pick = rng.random()
    if pick < 0.05:
        return (ELEM_MIN, ELEM_MAX)
    if pick < 0.1:
        return (ELEM_MAX, ELEM_MIN)
    return (rng.randint(ELEM_MIN, ELEM_MAX), rng.randint(ELEM_MIN, ELEM_MAX))


def write_row(rng, row, num_ant, tag=0):
    return [dict(op=VOP_WRITE, row_b=row, quarter=q, tag=tag,
                 data=[pack_elem(random_elem(rng)) for _ in range(LANE_Q)])
            for q in range(num_ant // LANE_Q)]


# ----------------------------------------------------------------------------
# Random op mix
# ----------------------------------------------------------------------------


def random_requests(rng, num_ant, count, rows):
    requests = []
    quarters = num_ant // LANE_Q
    power_left = 0
    for index in range(count):
        tag = index & 0xFF
        kind = rng.choices(
            [VOP_DOT, VOP_UPDATE, VOP_SCALE, VOP_POWER, VOP_WRITE, VOP_READ, VOP_COPY],
            weights=[4, 4, 3, 3, 2, 2, 1])[0]
        row_a = rng.choice(rows)
        row_b = rng.choice(rows) if rng.random() > 0.1 else row_a
        coef = random_elem(rng) if rng.random() < 0.3 else (
            rng.randint(-(1 << 12), 1 << 12), rng.randint(-(1 << 12), 1 << 12))
        shift = rng.choice([0, 1, 5, 12, 15, 16, 17, 18, 20, 30, 36, 37, 40, 63])
        request = dict(op=kind, row_a=row_a, row_b=row_b, coef_re=coef[0], coef_im=coef[1],
                       shift=shift, quarter=rng.randrange(quarters), tag=tag)
        if kind == VOP_POWER:
            if power_left == 0:
                power_left = rng.randint(1, 4)
                request["first"] = 1
            power_left -= 1
            request["last"] = int(power_left == 0)
        if kind == VOP_WRITE:
            request["data"] = [pack_elem(random_elem(rng)) for _ in range(LANE_Q)]
        requests.append(request)
    return requests


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_ops(dut):
    """Random op mix over a few rows, so that most requests meet a hazard."""
    num_ant = len(dut.u_row_file.data_a_o) // (2 * ELEM_W)
    rng = random.Random(7 + num_ant)
    driver = VecDriver(dut, num_ant)
    await driver.reset()

    rows = [0, 7, ROW_OWN0, ROW_OWN0 + 1, ROW_OWN1 + 15, ROW_DL, NUM_ROW - 1]
    setup = []
    for row in rows:
        setup += write_row(rng, row, num_ant)
    await driver.run((setup))

    count = 1500 if num_ant == 16 else 600
    await driver.run((random_requests(rng, num_ant, count, rows)),
                     idle_chance=0.2, rng=rng)
    await driver.run((random_requests(rng, num_ant, count // 2, rows)))

    assert not driver.errors, "\n".join(driver.errors[:20])
    dut._log.info("random ops: %d requests in %d cycles", len(driver.accept_cycles),
                  driver.cycle)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def dot_throughput(dut):
    """136 independent dot products issue back to back, one per cycle."""
    num_ant = len(dut.u_row_file.data_a_o) // (2 * ELEM_W)
    rng = random.Random(11)
    driver = VecDriver(dut, num_ant)
    await driver.reset()

    setup = []
    for user in range(16):
        setup += write_row(rng, ROW_OWN0 + user, num_ant)
    await driver.run((setup))

    dots = []
    for k in range(16):
        for j in range(k, 16):
            dots.append(dict(op=VOP_DOT, row_a=ROW_OWN0 + k, row_b=ROW_OWN0 + j,
                             tag=(k << 4) | j))
    start = driver.cycle
    driver.accept_cycles.clear()
    driver.response_cycles.clear()
    await driver.run(dots)
    assert not driver.errors, "\n".join(driver.errors[:20])
    issue_span = driver.accept_cycles[-1] - driver.accept_cycles[0] + 1
    latency = driver.response_cycles[0] - driver.accept_cycles[0]
    total = driver.response_cycles[-1] - start + 1
    dut._log.info("136 dots: issue span %d cycles, latency %d, total %d", issue_span,
                  latency, total)
    assert issue_span == 136

    # A read right after a write of the same row waits for the write
    chain = [dict(op=VOP_SCALE, row_a=ROW_OWN0, row_b=ROW_DL, coef_re=1 << 15, shift=15,
                  tag=1),
             dict(op=VOP_DOT, row_a=ROW_DL, row_b=ROW_DL, tag=2)]
    driver.accept_cycles.clear()
    await driver.run(chain)
    assert not driver.errors, "\n".join(driver.errors[:20])
    dut._log.info("write to dependent read: %d cycles",
                  driver.accept_cycles[1] - driver.accept_cycles[0])

    # Idle lanes hold their multiplier operands at zero
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    for lane in range(num_ant):
        unit = dut.g_lane[lane].u_lane
        operands = [int(reg.value) for reg in (unit.x_re_q, unit.x_im_q, unit.y_re_q,
                                               unit.y_im_q)]
        assert operands == [0, 0, 0, 0], f"lane {lane} operands {operands} while idle"


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------


@pytest.mark.parametrize("preset", ["layout", "full"])
def test_vec_engine(preset):
    runner.run("ivm_vec_engine", "test_vec_engine", SOURCES, preset=preset,
               build_name=f"vec_engine_{preset}")
