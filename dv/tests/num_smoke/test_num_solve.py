# ============================================================================
# test_num_solve.py
# Solve unit on a vector engine model, against the integer formula
# ============================================================================

import collections
import math
import pathlib
import random
import sys

import numpy as np
import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "common"))

import num_ref  # noqa: E402
import runner  # noqa: E402

SOURCES = ["ivm_pkg.sv", "ivm_num_pkg.sv", "ivm_fifo.sv", "ivm_ram_pkg.sv", "ivm_ram_1r1w.sv",
           "ivm_rsqrt_table.sv", "ivm_rsqrt.sv", "ivm_chol.sv", "ivm_solve_gram.sv",
           "ivm_solve_post.sv", "ivm_solve_stream.sv", "ivm_solve.sv"]

LANES = 16
ROW_OWN = (8, 24)
ROW_DL = 40
ROW_UL = 56
VOP = {0: "dot", 1: "update", 2: "scale", 3: "power", 4: "write", 5: "read", 6: "copy"}

TASK = [("slot", 8), ("group", 7), ("bank", 1), ("own_mask", 16), ("null_mask", 8),
        ("dl_reg", 32), ("ul_noise", 32), ("layer_map", 64)]
JOB = [("valid", 1)] + TASK + [("muted", 1), ("buf_index", 2), ("group_exp", 8), ("copy", 1)]
GRAM = [("valid", 1), ("first", 1), ("last", 1), ("row", 4), ("col", 4), ("re", 48), ("im", 48),
        ("num_layer", 5), ("dl_reg", 48), ("ul_noise", 48)]
CTRL = [("enable", 1), ("num_group_active", 7), ("rank_threshold", 16), ("collapse_ratio", 16),
        ("pivot_floor", 32), ("dl_power_limit", 16), ("watchdog_limit", 24)]
REQ = [("valid", 1), ("op", 3), ("row_a", 7), ("row_b", 7), ("coef_re", 18), ("coef_im", 18),
       ("shift", 6), ("first", 1), ("last", 1), ("quarter", 2), ("data", 576), ("tag", 8)]
RSP = [("ready", 1), ("valid", 1), ("op", 3), ("tag", 8), ("dot_re", 48), ("dot_im", 48),
       ("power_max", 40), ("data", 576)]
WS = [("valid", 1), ("bank", 1), ("slot", 8), ("dir", 1), ("group", 7), ("layer", 4),
      ("quarter", 2), ("data", 384)]
SIDE = [("valid", 1), ("bank", 1), ("slot", 8), ("group", 7), ("muted", 1), ("own_mask", 16),
        ("layer_map", 64), ("dl_exp", 8), ("ul_exp", 8), ("collapsed", 16), ("rank", 4),
        ("gain", 384), ("error", 384)]
SIGNED = {"coef_re", "coef_im", "dot_re", "dot_im", "re", "im", "group_exp", "dl_exp", "ul_exp"}


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        value = word & ((1 << width) - 1)
        if name in SIGNED and value >> (width - 1):
            value -= 1 << width
        values[name] = value
        word >>= width
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# ----------------------------------------------------------------------------
# Vector engine model
# ----------------------------------------------------------------------------

class Engine:
    """Executes requests in order on acceptance, answers after a latency."""

    def __init__(self, dut, rng, antennas, latency=6, ready_rate=0.85):
        self.dut = dut
        self.rng = rng
        self.antennas = antennas
        self.latency = latency
        self.ready_rate = ready_rate
        self.rows = {row: [(0, 0)] * antennas for row in range(72)}
        self.acc = [0] * antennas
        self.queue = collections.deque()
        self.cycle = 0
        self.accepted = 0

    def execute(self, req):
        op = VOP[req["op"]]
        a = self.rows[req["row_a"]]
        coef = (req["coef_re"], req["coef_im"])
        rsp = {"valid": 1, "op": req["op"], "tag": req["tag"]}
        if op == "dot":
            b = self.rows[req["row_b"]]
            rsp["dot_re"] = sum(x[0] * y[0] + x[1] * y[1] for x, y in zip(a, b))
            rsp["dot_im"] = sum(x[1] * y[0] - x[0] * y[1] for x, y in zip(a, b))
        elif op == "update":
            b = self.rows[req["row_b"]]
            self.rows[req["row_b"]] = [
                tuple(num_ref.sat(old - num_ref.rnd(part, req["shift"]), 18)
                      for old, part in zip(y, num_ref.complex_product(coef, x)))
                for x, y in zip(a, b)]
        elif op == "scale":
            self.rows[req["row_b"]] = [
                tuple(num_ref.sat(num_ref.rnd(part, req["shift"]), 18)
                      for part in num_ref.complex_product(coef, x)) for x in a]
        elif op == "power":
            power = [x[0] ** 2 + x[1] ** 2 for x in a]
            self.acc = power if req["first"] else [s + p for s, p in zip(self.acc, power)]
            assert max(self.acc) < 1 << 40
            if req["last"]:
                rsp["power_max"] = max(self.acc)
        elif op == "read":
            data = 0
            for lane in range(LANES):
                re, im = a[LANES * req["quarter"] + lane]
                data |= ((re & 0x3FFFF) | ((im & 0x3FFFF) << 18)) << (36 * lane)
            rsp["data"] = data
        elif op == "copy":
            self.rows[req["row_b"]] = list(a)
        else:
            raise AssertionError(f"unexpected operation {op}")
        return rsp

    async def run(self):
        # Requests are sampled in the middle of the cycle, and a request
        # with ready high then is taken at the next rising edge
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            req = unpack(REQ, int(dut.vop_req_o.value))
            ready = int(self.rng.random() < self.ready_rate)
            if req["valid"] and ready:
                self.queue.append((self.cycle + self.latency, self.execute(req)))
                self.accepted += 1
            rsp = {"ready": ready}
            if self.queue and self.queue[0][0] <= self.cycle:
                rsp.update(self.queue.popleft()[1])
            dut.vop_rsp_i.value = pack(RSP, rsp)


class RealEngine:
    """Loads own rows into the real vector engine through VOP_WRITE."""

    def __init__(self, dut, antennas):
        self.dut = dut
        self.antennas = antennas
        self.cycle = 0
        self.pending = {}

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    async def load(self):
        dut = self.dut
        dut.load_mode_i.value = 1
        for row, lanes in sorted(self.pending.items()):
            for quarter in range(self.antennas // LANES):
                data = 0
                for lane in range(LANES):
                    re, im = lanes[LANES * quarter + lane]
                    data |= ((re & 0x3FFFF) | ((im & 0x3FFFF) << 18)) << (36 * lane)
                dut.load_req_i.value = pack(REQ, {"valid": 1, "op": 4, "row_b": row,
                                                  "quarter": quarter, "data": data})
                while True:
                    await ReadOnly()
                    ready = int(dut.load_ready_o.value)
                    await FallingEdge(dut.clk)
                    if ready:
                        break
        dut.load_req_i.value = 0
        self.pending = {}
        # Let the write responses drain before the solve owns the engine again
        await ClockCycles(dut.clk, 16)
        await FallingEdge(dut.clk)
        dut.load_mode_i.value = 0


# ----------------------------------------------------------------------------
# Groups
# ----------------------------------------------------------------------------

def random_rows(rng, layers, antennas, peak=None):
    rows = [[(rng.gauss(0, 1), rng.gauss(0, 1)) for _ in range(antennas)] for _ in range(layers)]
    top = max(max(abs(a), abs(b)) for row in rows for a, b in row)
    peak = peak or rng.randrange(1 << 14, 1 << 15)
    return [[(round(a * peak / top), round(b * peak / top)) for a, b in row] for row in rows]


def make_groups(rng, layers, antennas):
    groups = []

    def add(name, rows, own_mask, group_exp=-2, dl_reg=None, ul_noise=None, muted=False):
        power = sum(a * a + b * b for row in rows for a, b in row) / max(1, len(rows) * antennas)
        scale = 2.0 ** (2 * group_exp)
        groups.append({
            "name": name, "rows": rows, "own_mask": own_mask, "group_exp": group_exp,
            "dl_reg": dl_reg if dl_reg is not None else int(len(rows) * power * 0.05 * scale),
            "ul_noise": ul_noise if ul_noise is not None else int(power * 0.01 * scale),
            "muted": muted, "layer_map": rng.randrange(1 << 64)})

    full = (1 << layers) - 1
    add("all layers", random_rows(rng, layers, antennas), full)
    sparse = sorted(rng.sample(range(layers), max(1, layers // 2)))
    add("sparse mask", random_rows(rng, len(sparse), antennas),
        sum(1 << u for u in sparse), group_exp=3)
    add("muted", [], full, muted=True)
    rows = random_rows(rng, layers, antennas)
    rows[layers - 1] = [(0, 0)] * antennas
    add("zero row", rows, full, group_exp=-5)
    add("one layer", random_rows(rng, 1, antennas), 1 << (layers - 1))
    rows = random_rows(rng, layers, antennas)
    rows[1] = list(rows[0])
    add("repeated row", rows, full, dl_reg=0, ul_noise=0)
    add("all layers again", random_rows(rng, layers, antennas), full, group_exp=0)
    return groups


def check_float(dut, group, result, antennas):
    rows = np.array([[complex(a, b) for a, b in row] for row in group["rows"]])
    size = len(rows)
    channel = rows * 2.0 ** group["group_exp"]
    gram = channel @ channel.conj().T
    alpha = num_ref.scale_term(group["dl_reg"], group["group_exp"]) * 2.0 ** (2 * group["group_exp"])
    sigma2 = num_ref.scale_term(group["ul_noise"], group["group_exp"]) * 2.0 ** (2 * group["group_exp"])
    weights = channel.conj().T @ np.linalg.inv(gram + alpha * np.eye(size))
    weights = weights / np.linalg.norm(weights, axis=0)
    peak = (np.abs(weights) ** 2).sum(axis=1).max()
    weights *= min(1.0, math.sqrt(dut_limit(dut) / peak))
    combining = np.linalg.inv(gram + sigma2 * np.eye(size)) @ channel
    dl = np.array([[complex(*w) for w in row] for row in result["dl"]]).T * 2.0 ** (result["dl_exp"] - 11)
    ul = np.array([[complex(*w) for w in row] for row in result["ul"]]) * 2.0 ** (result["ul_exp"] - 11)
    dl_error = np.sum(np.abs(dl - weights) ** 2) / np.sum(np.abs(weights) ** 2)
    ul_error = np.sum(np.abs(ul - combining) ** 2) / np.sum(np.abs(combining) ** 2)
    gain = np.real(np.diag(combining @ channel.conj().T))
    gain_error = np.max(np.abs(np.array(result["gain"]) / 2.0 ** 23 - gain))
    dut._log.info("%s: weight error dl %.1f dB, ul %.1f dB, gain %.1e", group["name"],
                  10 * math.log10(dl_error), 10 * math.log10(ul_error), gain_error)
    assert dl_error < 1e-4 and ul_error < 1e-4 and gain_error < 1e-3, group["name"]


def dut_limit(dut):
    return unpack(CTRL, int(dut.ctrl_i.value))["dl_power_limit"] / 2.0 ** 14


async def interrupt(dut, rng, layers, antennas, engine):
    """Start a full group, then reset the unit in the middle of its solve."""
    rows = random_rows(rng, layers, antennas)
    file = num_ref.Rows()
    for k in range(layers):
        file.rows[k] = rows[k]
        if isinstance(engine, Engine):
            engine.rows[ROW_OWN[0] + k] = list(rows[k])
        else:
            engine.pending[ROW_OWN[0] + k] = list(rows[k])
    if isinstance(engine, RealEngine):
        await engine.load()
    entries = [(k, j) for k in range(layers) for j in range(k, layers)]
    for index, (k, j) in enumerate(entries):
        re, im = file.dot(k, j)
        dut.gram_i.value = pack(GRAM, {
            "valid": 1, "first": index == 0, "last": index == len(entries) - 1, "row": k,
            "col": j, "re": re, "im": 0 if k == j else im, "num_layer": layers,
            "dl_reg": 1 << 20, "ul_noise": 1 << 18})
        await FallingEdge(dut.clk)
    dut.gram_i.value = 0
    dut.job_i.value = pack(JOB, {"valid": 1, "own_mask": (1 << layers) - 1, "copy": 0})
    await ClockCycles(dut.clk, 60 * layers)
    await FallingEdge(dut.clk)
    assert not int(dut.job_ready_o.value), "the interrupted group should still run"
    dut.rst_n.value = 0
    dut.job_i.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def run_groups(dut, layers, antennas, power_limit, seed, real_engine=False,
                     interrupted=False):
    rng = random.Random(seed)
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2714, unit="ps").start())
    dut.ctrl_i.value = pack(CTRL, {"pivot_floor": 0x100, "dl_power_limit": power_limit})
    dut.gram_i.value = 0
    dut.job_i.value = 0
    if real_engine:
        dut.load_mode_i.value = 0
        dut.load_req_i.value = 0
    else:
        dut.vop_rsp_i.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)

    if real_engine:
        engine = RealEngine(dut, antennas)
    else:
        engine = Engine(dut, rng, antennas, ready_rate=float(cocotb.plusargs.get("ready", "0.85")))
    engine_task = cocotb.start_soon(engine.run())
    if interrupted:
        await interrupt(dut, rng, layers, antennas, engine)
        engine_task.cancel()
        if real_engine:
            engine = RealEngine(dut, antennas)
        else:
            engine = Engine(dut, rng, antennas, ready_rate=float(cocotb.plusargs.get("ready", "0.85")))
            dut.vop_rsp_i.value = 0
        cocotb.start_soon(engine.run())
    groups = make_groups(rng, layers, antennas)
    words = collections.defaultdict(list)
    sides = []
    hits = []
    expected_hits = []

    async def monitor():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            ws = unpack(WS, int(dut.ws_wr_o.value))
            if ws["valid"]:
                words[ws["group"]].append(ws)
            side = unpack(SIDE, int(dut.side_wr_o.value))
            if side["valid"]:
                sides.append(side)
            if int(dut.pivot_hits_o.value):
                hits.append(int(dut.pivot_hits_o.value))

    cocotb.start_soon(monitor())

    async def gram_driver():
        for group in groups:
            if group["muted"]:
                continue
            rows = group["rows"]
            size = len(rows)
            file = num_ref.Rows()
            for k in range(size):
                file.rows[k] = rows[k]
            entries = [(k, j) for k in range(size) for j in range(k, size)]
            while not int(dut.factor_ready_o.value):
                await FallingEdge(dut.clk)
            for index, (k, j) in enumerate(entries):
                re, im = file.dot(k, j)
                dut.gram_i.value = pack(GRAM, {
                    "valid": 1, "first": index == 0, "last": index == len(entries) - 1,
                    "row": k, "col": j, "re": re, "im": 0 if k == j else im, "num_layer": size,
                    "dl_reg": num_ref.scale_term(group["dl_reg"], group["group_exp"]),
                    "ul_noise": num_ref.scale_term(group["ul_noise"], group["group_exp"])})
                await FallingEdge(dut.clk)
            dut.gram_i.value = 0
            await FallingEdge(dut.clk)

    cocotb.start_soon(gram_driver())

    for number, group in enumerate(groups):
        copy = number % 2
        users = [u for u in range(16) if group["own_mask"] >> u & 1]
        for k, user in enumerate(users):
            if not group["muted"]:
                if real_engine:
                    engine.pending[ROW_OWN[copy] + user] = list(group["rows"][k])
                else:
                    engine.rows[ROW_OWN[copy] + user] = list(group["rows"][k])
        if real_engine and engine.pending:
            await engine.load()
        dut.job_i.value = pack(JOB, {
            "valid": 1, "slot": 5, "group": number, "bank": 1, "own_mask": group["own_mask"],
            "dl_reg": group["dl_reg"], "ul_noise": group["ul_noise"],
            "layer_map": group["layer_map"], "muted": int(group["muted"]),
            "group_exp": group["group_exp"], "copy": copy})
        # The job is taken at the next rising edge when ready is high before it
        while True:
            await ReadOnly()
            ready = int(dut.job_ready_o.value)
            await RisingEdge(dut.clk)
            if ready:
                break
        start = engine.cycle
        await FallingEdge(dut.clk)
        dut.job_i.value = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.done_o.value):
                break
            assert engine.cycle - start < 20000, f"{group['name']}: no done"
        cycles = engine.cycle - start
        while len(sides) <= number:
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

        side = sides[number]
        assert side["group"] == number and side["slot"] == 5 and side["bank"] == 1
        assert side["muted"] == int(group["muted"])
        assert side["own_mask"] == group["own_mask"] and side["layer_map"] == group["layer_map"]
        assert side["rank"] == 0
        if group["muted"]:
            assert not words[number], "muted group wrote weights"
            assert side["gain"] == 0 and side["error"] == 0 and side["collapsed"] == 0
            dut._log.info("%s: side entry only, %d cycles", group["name"], cycles)
            continue

        expected = num_ref.solve_group(group["rows"], group["group_exp"], group["dl_reg"],
                                       group["ul_noise"], 0x100, power_limit)
        size = len(group["rows"])
        quarters = antennas // 16
        order = [(d, k, q) for d in (0, 1) for k in range(size) for q in range(quarters)]
        got = [(w["dir"], w["layer"], w["quarter"]) for w in words[number]]
        assert got == order, f"{group['name']}: word order"
        for word in words[number]:
            sets = expected["dl"] if word["dir"] == 0 else expected["ul"]
            for lane in range(16):
                antenna = 16 * word["quarter"] + lane
                slot = word["data"] >> (24 * lane)
                value = (signed(slot & 0xFFF, 12), signed((slot >> 12) & 0xFFF, 12))
                assert value == sets[word["layer"]][antenna], \
                    f"{group['name']}: dir {word['dir']} layer {word['layer']} antenna {antenna}"
        assert side["dl_exp"] == expected["dl_exp"], group["name"]
        assert side["ul_exp"] == expected["ul_exp"], group["name"]
        collapsed = sum(1 << k for k in range(size) if expected["collapsed"][k])
        assert side["collapsed"] == collapsed, group["name"]
        for k in range(16):
            gain = (side["gain"] >> (24 * k)) & 0xFFFFFF
            error = (side["error"] >> (24 * k)) & 0xFFFFFF
            want = (expected["gain"][k], expected["error"][k]) if k < size else (0, 0)
            assert (gain, error) == want, f"{group['name']}: gain {k}"
        expected_hits.append(expected["hits"])
        if not any(expected["collapsed"]) and group["dl_reg"] and group["ul_noise"]:
            check_float(dut, group, expected, antennas)
        dut._log.info("%s: K=%d, %d cycles from job to done, %d floor hits", group["name"],
                      size, cycles, expected["hits"])
    assert hits == [count for count in expected_hits if count], f"floor hits {hits}"


@cocotb.test()
async def solve_groups(dut):
    await run_groups(dut, int(cocotb.plusargs["layers"]), int(cocotb.plusargs["antennas"]),
                     int(cocotb.plusargs["limit"]), 11,
                     real_engine=cocotb.plusargs.get("engine") == "real")


@cocotb.test()
async def solve_after_reset(dut):
    await run_groups(dut, int(cocotb.plusargs["layers"]), int(cocotb.plusargs["antennas"]),
                     int(cocotb.plusargs["limit"]), 12,
                     real_engine=cocotb.plusargs.get("engine") == "real", interrupted=True)


@pytest.mark.parametrize("preset,limit,ready", [("layout", 0x4000, 0.85), ("layout", 0x0900, 0.5)])
def test_num_solve(preset, limit, ready):
    antennas, layers = runner.PRESETS[preset][:2]
    runner.run(
        toplevel="ivm_solve",
        test_module="test_num_solve",
        sources=SOURCES,
        preset=preset,
        build_name=f"num_solve_{preset}",
        plusargs=[f"+layers={layers}", f"+antennas={antennas}", f"+limit={limit}",
                  f"+ready={ready}"],
    )


@pytest.mark.parametrize("preset", ["layout", "full"])
def test_num_solve_engine(preset):
    antennas, layers = runner.PRESETS[preset][:2]
    engine_sources = ["ivm_vec_adder_tree.sv", "ivm_vec_max_tree.sv", "ivm_vec_row_file.sv",
                      "ivm_vec_lane.sv", "ivm_vec_engine.sv"]
    runner.run(
        toplevel="ivm_num_solve_tb",
        test_module="test_num_solve",
        sources=SOURCES + engine_sources + [str(HERE / "ivm_num_solve_tb.sv")],
        preset=preset,
        build_name=f"num_solve_engine_{preset}",
        plusargs=[f"+layers={layers}", f"+antennas={antennas}", "+limit=16384", "+engine=real"],
    )
