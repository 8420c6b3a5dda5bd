# ============================================================================
# test_vec_phases.py
# Load and Gram phases against a stalling engine model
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
from packed import Layout  # noqa: E402
from vec_groups import (  # noqa: E402
    BUF_RD_REQ, BUF_READ_LATENCY, BUF_RELEASE, GRAM_ENTRY, GRAM_W, TASK, make_groups,
    scale_term,
)
from vec_model import (  # noqa: E402
    ROW_BASIS, ROW_OWN0, ROW_OWN1, VOP_DOT, VOP_REQ, VOP_RSP, VOP_WRITE, signed, unpack_elem,
)

ENGINE_JOB = Layout("ivm_engine_job_t", [
    ("valid", 1),
    ("group_info", Layout("ivm_group_t", [
        ("task_info", TASK), ("muted", 1), ("buf_index", 2), ("group_exp", 8)])),
    ("copy", 1),
])


def job_word(group, copy):
    task = dict(slot=group["slot"], group=group["group"], bank=group["bank"],
                own_mask=group["own_mask"], null_mask=group["null_mask"],
                dl_reg=group["dl_reg"], ul_noise=group["ul_noise"])
    return ENGINE_JOB.pack(valid=1, copy=copy, group_info=dict(
        task_info=task, muted=group["muted"], buf_index=group["buf_index"],
        group_exp=group["exp"]))


def own_row(copy, user):
    return (ROW_OWN1 if copy else ROW_OWN0) + user


async def start(dut, ports=()):
    dut.job_i.value = 0
    dut.vop_rsp_i.value = 0
    for port in ports:
        getattr(dut, port).value = 0
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2712, unit="ps").start())
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


class StallingEngine:
    """Accepts requests at random, answers each in order after a random delay."""

    def __init__(self, rng, ready_chance):
        self.rng = rng
        self.ready_chance = ready_chance
        self.ready = True
        self.answers = collections.deque()
        self.cycle = 0

    def next_ready(self):
        self.ready = self.rng.random() < self.ready_chance
        return self.ready

    def accept(self, request, result=None):
        due = max(self.cycle + self.rng.randint(1, 10),
                  self.answers[-1][0] + 1 if self.answers else 0)
        self.answers.append((due, request, result or {}))

    def response_word(self):
        word = dict(ready=int(self.ready))
        if self.answers and self.answers[0][0] <= self.cycle:
            _, request, result = self.answers.popleft()
            word.update(valid=1, op=request["op"], tag=request["tag"], **result)
        return VOP_RSP.pack(**word)


# ----------------------------------------------------------------------------
# Load
# ----------------------------------------------------------------------------


def expected_writes(group, copy, num_ant):
    writes = []
    if group["muted"]:
        return writes
    rows = [(row, ROW_BASIS + row) for row in range(8) if group["null_mask"] >> row & 1]
    rows += [(8 + user, own_row(copy, user)) for user in range(16)
             if group["own_mask"] >> user & 1]
    for buffer_row, target in rows:
        for beat in range(num_ant // 16):
            values = group["rows"][buffer_row][16 * beat:16 * beat + 16]
            writes.append((target, beat, [(int(v.real), int(v.imag)) for v in values]))
    return writes


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def load_backpressure(dut):
    """Rows land in the right rows and quarters under a stalling engine."""
    num_ant = 64 if int(dut.CFG.value) >> 160 == 64 else 16
    num_layer = 16 if num_ant == 64 else 4
    rng = random.Random(31 + num_ant)
    await start(dut, ["buf_rd_rsp_i"])
    engine = StallingEngine(rng, 0.6)
    groups = make_groups(rng, 10, num_ant, num_layer, null_full=False, muted_chance=0.2)
    errors = []
    read_pipe = collections.deque([None] * BUF_READ_LATENCY)

    for index, group in enumerate(groups):
        copy = rng.randrange(2)
        want = collections.deque(expected_writes(group, copy, num_ant))
        dut.job_i.value = job_word(group, copy)
        await ReadOnly()
        while not dut.job_ready_o.value:
            await RisingEdge(dut.clk)
            engine.cycle += 1
            await ReadOnly()
        await RisingEdge(dut.clk)
        engine.cycle += 1
        dut.job_i.value = 0
        releases = 0
        done = False
        for _ in range(2000):
            response = read_pipe.popleft()
            if response is None:
                dut.buf_rd_rsp_i.value = 0
            else:
                buf_index, row, beat = response
                if buf_index != group["buf_index"]:
                    errors.append(f"group {index}: read of entry {buf_index}")
                word = 0
                for lane in range(16):
                    value = group["rows"][row][16 * beat + lane]
                    word |= ((int(value.real) & 0xFFFF) | (int(value.imag) & 0xFFFF) << 16) \
                        << (32 * lane)
                dut.buf_rd_rsp_i.value = (1 << 512) | word
            engine.next_ready()
            dut.vop_rsp_i.value = engine.response_word()
            await ReadOnly()
            read = BUF_RD_REQ.unpack(dut.buf_rd_req_o.value)
            read_pipe.append((read["buf_index"], read["row"], read["beat"])
                             if read["valid"] else None)
            request = VOP_REQ.unpack(dut.vop_req_o.value)
            if request["valid"] and engine.ready:
                got = (request["row_b"], request["quarter"],
                       [unpack_elem(word) for word in request["data"]])
                if request["op"] != VOP_WRITE:
                    errors.append(f"group {index}: op {request['op']}")
                if not want:
                    errors.append(f"group {index}: extra write {got[:2]}")
                elif got != want[0]:
                    errors.append(f"group {index}: write {got[:2]} expected {want[0][:2]}")
                if want:
                    want.popleft()
                engine.accept(request)
            release = BUF_RELEASE.unpack(dut.buf_release_o.value)
            if release["valid"]:
                releases += 1
                if release["buf_index"] != group["buf_index"] or want and read["valid"]:
                    errors.append(f"group {index}: early or wrong release {release}")
            if dut.done_o.value:
                done = True
                if want or engine.answers:
                    errors.append(f"group {index}: done with {len(want)} writes and "
                                  f"{len(engine.answers)} answers left")
            await RisingEdge(dut.clk)
            engine.cycle += 1
            if done:
                break
        if not done:
            errors.append(f"group {index}: no done")
        expected_releases = 0 if group["muted"] else 1
        if releases != expected_releases:
            errors.append(f"group {index}: {releases} releases")
        assert not errors, "\n".join(errors[:20])


# ----------------------------------------------------------------------------
# Gram
# ----------------------------------------------------------------------------


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def gram_backpressure(dut):
    """Dot order, entries and header under a stalling engine."""
    num_ant = 64 if int(dut.CFG.value) >> 160 == 64 else 16
    num_layer = 16 if num_ant == 64 else 4
    rng = random.Random(41 + num_ant)
    await start(dut)
    dut.factor_ready_i.value = 0
    engine = StallingEngine(rng, 0.5)
    groups = make_groups(rng, 8, num_ant, num_layer)
    errors = []

    for index, group in enumerate(groups):
        copy = rng.randrange(2)
        users = [u for u in range(16) if group["own_mask"] >> u & 1]
        rows = {own_row(copy, u): group["rows"][8 + u] for u in users}
        dots = collections.deque((k, j) for k in range(len(users))
                                 for j in range(k, len(users)))
        entries = collections.deque(dots)
        hdr = dict(num_layer=len(users), dl_reg=scale_term(group["dl_reg"], group["exp"]),
                   ul_noise=scale_term(group["ul_noise"], group["exp"]))

        dut.job_i.value = job_word(group, copy)
        for _ in range(rng.randint(0, 5)):
            await ReadOnly()
            if dut.job_ready_o.value:
                errors.append("job ready without factor_ready")
            await RisingEdge(dut.clk)
        dut.factor_ready_i.value = 1
        await ReadOnly()
        while not dut.job_ready_o.value:
            await RisingEdge(dut.clk)
            await ReadOnly()
        await RisingEdge(dut.clk)
        dut.job_i.value = 0
        dut.factor_ready_i.value = 0
        done = False
        for _ in range(3000):
            engine.next_ready()
            dut.vop_rsp_i.value = engine.response_word()
            await ReadOnly()
            request = VOP_REQ.unpack(dut.vop_req_o.value)
            if request["valid"] and engine.ready:
                k, j = dots.popleft() if dots else (None, None)
                want = (VOP_DOT, own_row(copy, users[k]) if k is not None else None,
                        own_row(copy, users[j]) if j is not None else None)
                got = (request["op"], request["row_a"], request["row_b"])
                if got != want:
                    errors.append(f"group {index}: request {got} expected {want}")
                a = rows.get(request["row_a"], [0] * num_ant)
                b = rows.get(request["row_b"], [0] * num_ant)
                value = sum(x * y.conjugate() for x, y in zip(a, b))
                engine.accept(request, dict(dot_re=int(value.real), dot_im=int(value.imag)))
            entry = GRAM_ENTRY.unpack(dut.gram_o.value)
            if entry["valid"]:
                k, j = entries.popleft() if entries else (None, None)
                value = sum(x * y.conjugate() for x, y in
                            zip(group["rows"][8 + users[k]], group["rows"][8 + users[j]])) \
                    if k is not None else 0
                want = dict(row=k, col=j, re=int(value.real), im=int(value.imag),
                            first=int(k == 0 and j == 0),
                            last=int(k == j == len(users) - 1), hdr=hdr)
                got = dict(row=entry["row"], col=entry["col"], re=signed(entry["re"], GRAM_W),
                           im=signed(entry["im"], GRAM_W), first=entry["first"],
                           last=entry["last"], hdr=entry["hdr"])
                if got != want:
                    errors.append(f"group {index}: entry {got} expected {want}")
            if dut.done_o.value:
                done = True
                if entries or dots:
                    errors.append(f"group {index}: done with entries left")
            await RisingEdge(dut.clk)
            engine.cycle += 1
            if done:
                break
        if not done:
            errors.append(f"group {index}: no done")
        assert not errors, "\n".join(errors[:20])


# ----------------------------------------------------------------------------
# pytest entry points
# ----------------------------------------------------------------------------

LOAD_SOURCES = ["ivm_pkg.sv", "ivm_fifo.sv", "ivm_load.sv"]
GRAM_SOURCES = ["ivm_pkg.sv", "ivm_gram.sv"]


@pytest.mark.parametrize("preset", ["layout", "full"])
def test_load(preset):
    runner.run("ivm_load", "test_vec_phases", LOAD_SOURCES, preset=preset,
               build_name=f"vec_load_{preset}", testcase="load_backpressure")


@pytest.mark.parametrize("preset", ["layout", "full"])
def test_gram(preset):
    runner.run("ivm_gram", "test_vec_phases", GRAM_SOURCES, preset=preset,
               build_name=f"vec_gram_{preset}", testcase="gram_backpressure")
