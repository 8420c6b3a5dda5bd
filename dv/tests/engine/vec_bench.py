# ============================================================================
# vec_bench.py
# Vector engine driver and stalling engine for the phase units
# ============================================================================

import collections

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from common.packed import TASK, VOP_NAMES, VOP_REQ, VOP_RSP, signed
from model import numerics as num

CLK_PERIOD_PS = 2713
ELEM_MAX      = (1 << (num.VEC_ELEM_W - 1)) - 1
ELEM_MIN      = -(1 << (num.VEC_ELEM_W - 1))
OP_CODE       = {name: code for code, name in enumerate(VOP_NAMES)}
# Op mix of the random runs of release 1.0, kept so that their seeds give the
# same request streams
BASE_OP_WEIGHTS = {"VOP_DOT": 4, "VOP_UPDATE": 4, "VOP_SCALE": 3, "VOP_POWER": 3,
                   "VOP_WRITE": 2, "VOP_READ": 2, "VOP_COPY": 1}


async def start_clock(dut, inputs):
    for name in inputs:
        getattr(dut, name).value = 0

    # Reset is applied by its edge before the first clock, as the random
    # initial state may already hold it low
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps",
                            period_high=CLK_PERIOD_PS // 2).start())
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


# ----------------------------------------------------------------------------
# Requests to the vector engine
# ----------------------------------------------------------------------------

def random_elem(rng):
    pick = rng.random()
    if pick < 0.05:
        return ELEM_MIN, ELEM_MAX
    if pick < 0.1:
        return ELEM_MAX, ELEM_MIN
    return rng.randint(ELEM_MIN, ELEM_MAX), rng.randint(ELEM_MIN, ELEM_MAX)


def random_data(rng):
    lanes = [random_elem(rng) for _ in range(16)]
    return num.pack_lanes([re for re, _ in lanes], [im for _, im in lanes])


def write_row(rng, row, num_ant, tag=0):
    return [dict(op="VOP_WRITE", row_b=row, quarter=quarter, tag=tag, data=random_data(rng))
            for quarter in range(num_ant // 16)]


def random_requests(rng, num_ant, count, rows, op_weights=None):
    """Random op mix over a few rows, so that most requests meet a hazard."""
    op_weights = op_weights or BASE_OP_WEIGHTS
    requests = []
    power_left = 0
    for index in range(count):
        op = rng.choices(list(op_weights), weights=list(op_weights.values()))[0]
        row_a = rng.choice(rows)
        row_b = rng.choice(rows) if rng.random() > 0.1 else row_a
        coef = random_elem(rng) if rng.random() < 0.3 else (
            rng.randint(-(1 << 12), 1 << 12), rng.randint(-(1 << 12), 1 << 12))
        request = dict(op=op, row_a=row_a, row_b=row_b, coef_re=coef[0], coef_im=coef[1],
                       shift=rng.choice([0, 1, 5, 12, 15, 16, 17, 18, 20, 30, 36, 37, 40, 63]),
                       quarter=rng.randrange(num_ant // 16), tag=index & 0xFF)
        if op == "VOP_POWER":
            if power_left == 0:
                power_left = rng.randint(1, 4)
                request["first"] = 1
            power_left -= 1
            request["last"] = int(power_left == 0)
        if op == "VOP_WRITE":
            request["data"] = random_data(rng)
        if op == "VOP_CMUL":
            pick = rng.random()
            request["row_w"] = row_a if pick < 0.15 else row_b if pick < 0.3 else rng.choice(rows)
            request["shift"] = rng.choice([0, 1, 2, 14, 16, 17, 18, 24, 33, 35, 36, 37, 38, 63])
        requests.append(request)
    return requests


# ----------------------------------------------------------------------------
# Vector product, lane by lane from the Numerics Specification
# ----------------------------------------------------------------------------

def spec_cmul(a_re, a_im, b_re, b_im, shift):
    """w = sat(rnd(a conj(b), s), 18) of one lane, in Python integers."""
    def rounded(value):
        return value if shift == 0 else (value + (1 << (shift - 1))) >> shift

    def saturated(value):
        return min(max(value, ELEM_MIN), ELEM_MAX)

    wide_re = rounded(a_re * b_re + a_im * b_im)
    wide_im = rounded(a_im * b_re - a_re * b_im)
    return saturated(wide_re), saturated(wide_im), (saturated(wide_re), saturated(wide_im)) != (
        wide_re, wide_im)


def spec_cmul_row(model, request):
    """Row and saturation flag that the text gives for one VOP_CMUL request."""
    a_re, a_im = model.row(request["row_a"])
    b_re, b_im = model.row(request["row_b"])
    lanes = [spec_cmul(int(a_re[lane]), int(a_im[lane]), int(b_re[lane]), int(b_im[lane]),
                       request.get("shift", 0)) for lane in range(model.num_ant)]
    return ([lane[0] for lane in lanes], [lane[1] for lane in lanes],
            int(any(lane[2] for lane in lanes)))


def expected_response(model, request):
    spec = spec_cmul_row(model, request) if request["op"] == "VOP_CMUL" else None
    fields = model.execute(request["op"], **{key: value for key, value in request.items()
                                             if key not in ("op", "tag")})
    if spec is not None:
        got_re, got_im = model.row(request["row_w"])
        if (list(got_re), list(got_im), fields["sat"]) != spec:
            raise AssertionError(f"model and the text of VOP_CMUL differ for {request}")
    return dict(fields, op=OP_CODE[request["op"]], tag=request.get("tag", 0))


def response_errors(expected, response):
    errors = []
    if (response["op"], response["tag"]) != (expected["op"], expected["tag"]):
        errors.append(f"op/tag {response['op']}/{response['tag']}, expected "
                      f"{expected['op']}/{expected['tag']}")
    if "dot_re" in expected:
        got = (signed(response["dot_re"], 48), signed(response["dot_im"], 48))
        if got != (expected["dot_re"], expected["dot_im"]):
            errors.append(f"dot {got}, expected {(expected['dot_re'], expected['dot_im'])}")
    if "power_max" in expected and response["power_max"] != expected["power_max"]:
        errors.append(f"power_max {response['power_max']}, expected {expected['power_max']}")
    if "data" in expected and response["data"] != expected["data"]:
        errors.append("read data differs")
    if response["sat"] != expected.get("sat", 0):
        errors.append(f"sat {response['sat']}, expected {expected.get('sat', 0)}")
    return errors


class VecDriver:
    """Offers one request at a time, holds it until accepted, checks responses in order."""

    def __init__(self, dut, num_ant):
        self.dut = dut
        self.model = num.VectorEngine(num_ant)
        self.expected = collections.deque()
        self.errors = []
        self.cycle = 0
        self.accept_cycles = []
        self.response_cycles = []

    async def run(self, requests, idle_chance=0.0, rng=None):
        pending = collections.deque(requests)
        current = None
        drain = stall = 0
        while pending or current is not None or self.expected:
            if current is None and pending and (rng is None or rng.random() >= idle_chance):
                current = pending.popleft()
            if current is None:
                self.dut.vop_req_i.value = 0
            else:
                word = dict(current, op=OP_CODE[current["op"]], valid=1)
                self.dut.vop_req_i.value = VOP_REQ.pack(**word)
            await ReadOnly()
            response = VOP_RSP.unpack(self.dut.vop_rsp_o.value)
            if response["valid"]:
                self.response_cycles.append(self.cycle)
                if not self.expected:
                    self.errors.append(f"cycle {self.cycle}: response with none expected")
                else:
                    expected = self.expected.popleft()
                    for error in response_errors(expected, response):
                        self.errors.append(f"cycle {self.cycle} {VOP_NAMES[expected['op']]} "
                                           f"tag {expected['tag']}: {error}")
            if current is not None and response["ready"]:
                self.accept_cycles.append(self.cycle)
                self.expected.append(expected_response(self.model, current))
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


# ----------------------------------------------------------------------------
# Stalling engine for the load and Gram phases
# ----------------------------------------------------------------------------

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


def random_sample(rng):
    pick = rng.random()
    if pick < 0.03:
        return -(1 << 15)
    if pick < 0.06:
        return (1 << 15) - 1
    return rng.randint(-(1 << 15), (1 << 15) - 1)


def phase_groups(rng, count, num_ant, num_layer, muted_chance=0.0):
    """Random buffer contents, masks, terms and exponents of the load and Gram phases."""
    groups = []
    for index in range(count):
        rows = {row: [complex(random_sample(rng), random_sample(rng)) for _ in range(num_ant)]
                for row in range(24)}
        groups.append(dict(
            slot=3, group=index % 68, bank=1, own_mask=rng.randrange(1, 1 << num_layer),
            null_mask=rng.randrange(0, 256),
            dl_reg=rng.choice([0, 1, 0x1234, rng.getrandbits(32), 0xFFFFFFFF]),
            ul_noise=rng.getrandbits(32),
            exp=rng.choice([-40, -24, -8, -1, 0, 1, 3, 8, 20, 127, -128]),
            muted=int(rng.random() < muted_chance), rows=rows, buf_index=index % 4))
    return groups


def job_fields(group, copy):
    task = TASK.pack(slot=group["slot"], group=group["group"], bank=group["bank"],
                     own_mask=group["own_mask"], null_mask=group["null_mask"],
                     dl_reg=group["dl_reg"], ul_noise=group["ul_noise"])
    return dict(valid=1, copy=copy, group_info=dict(
        task_info=task, muted=group["muted"], buf_index=group["buf_index"],
        group_exp=group["exp"]))


def own_row(copy, user):
    return (num.ROW_OWN1 if copy else num.ROW_OWN0) + user
