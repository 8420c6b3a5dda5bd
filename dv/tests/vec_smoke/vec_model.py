# ============================================================================
# vec_model.py
# Vector engine operations and struct layouts for the smoke tests
# ============================================================================

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "common"))

from packed import Array, Layout  # noqa: E402

# ----------------------------------------------------------------------------
# Sizes and op codes
# ----------------------------------------------------------------------------

ELEM_W = 18
DOT_W = 48
POWER_W = 40
ROW_W = 7
SHIFT_W = 6
TAG_W = 8
LANE_Q = 16
NUM_ROW = 72

ROW_BASIS = 0
ROW_OWN0 = 8
ROW_OWN1 = 24
ROW_DL = 40
ROW_UL = 56

VOP_DOT = 0
VOP_UPDATE = 1
VOP_SCALE = 2
VOP_POWER = 3
VOP_WRITE = 4
VOP_READ = 5
VOP_COPY = 6

OP_NAMES = {VOP_DOT: "dot", VOP_UPDATE: "update", VOP_SCALE: "scale",
            VOP_POWER: "power", VOP_WRITE: "write", VOP_READ: "read",
            VOP_COPY: "copy"}

VOP_REQ = Layout("ivm_vop_req_t", [
    ("valid",   1),
    ("op",      3),
    ("row_a",   ROW_W),
    ("row_b",   ROW_W),
    ("coef_re", ELEM_W),
    ("coef_im", ELEM_W),
    ("shift",   SHIFT_W),
    ("first",   1),
    ("last",    1),
    ("quarter", 2),
    ("data",    Array(2 * ELEM_W, LANE_Q)),
    ("tag",     TAG_W),
])

VOP_RSP = Layout("ivm_vop_rsp_t", [
    ("ready",     1),
    ("valid",     1),
    ("op",        3),
    ("tag",       TAG_W),
    ("dot_re",    DOT_W),
    ("dot_im",    DOT_W),
    ("power_max", POWER_W),
    ("data",      Array(2 * ELEM_W, LANE_Q)),
])


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_elem(value):
    re, im = value
    mask = (1 << ELEM_W) - 1
    return ((im & mask) << ELEM_W) | (re & mask)


def unpack_elem(word):
    return (signed(word, ELEM_W), signed(word >> ELEM_W, ELEM_W))


# ----------------------------------------------------------------------------
# Integer operators of the Numerics Specification, section 1.2
# ----------------------------------------------------------------------------

def rnd(x, n):
    return x if n == 0 else (x + (1 << (n - 1))) >> n


def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def cmul(c, a):
    return (c[0] * a[0] - c[1] * a[1], c[0] * a[1] + c[1] * a[0])


# ----------------------------------------------------------------------------
# Operations, Numerics Specification section 3
# ----------------------------------------------------------------------------

class VecModel:
    """Row file and power accumulators, one request at a time in order."""

    def __init__(self, num_ant):
        self.num_ant = num_ant
        self.rows = [[None] * num_ant for _ in range(NUM_ROW)]
        self.acc = [None] * num_ant

    def execute(self, req):
        """Apply one accepted request and return the expected response fields."""
        op = req["op"]
        a = self.rows[req.get("row_a", 0)]
        b = self.rows[req.get("row_b", 0)]
        c = (req.get("coef_re", 0), req.get("coef_im", 0))
        s = req.get("shift", 0)
        quarter = req.get("quarter", 0)
        lanes = range(LANE_Q * quarter, LANE_Q * quarter + LANE_Q)
        result = {"op": op, "tag": req.get("tag", 0)}

        if op == VOP_DOT:
            re = im = 0
            for x, y in zip(a, b):
                re += x[0] * y[0] + x[1] * y[1]
                im += x[1] * y[0] - x[0] * y[1]
            result["dot_re"] = re
            result["dot_im"] = im
        elif op == VOP_UPDATE:
            new = []
            for x, y in zip(a, b):
                p = cmul(c, x)
                new.append((sat(y[0] - rnd(p[0], s), ELEM_W), sat(y[1] - rnd(p[1], s), ELEM_W)))
            self.rows[req["row_b"]] = new
        elif op == VOP_SCALE:
            new = []
            for x in a:
                p = cmul(c, x)
                new.append((sat(rnd(p[0], s), ELEM_W), sat(rnd(p[1], s), ELEM_W)))
            self.rows[req["row_b"]] = new
        elif op == VOP_POWER:
            for lane, x in enumerate(a):
                power = x[0] * x[0] + x[1] * x[1]
                base = 0 if req.get("first", 0) else self.acc[lane]
                self.acc[lane] = (base + power) % (1 << POWER_W)
            if req.get("last", 0):
                result["power_max"] = max(self.acc)
        elif op == VOP_WRITE:
            row = list(b)
            for index, lane in enumerate(lanes):
                row[lane] = unpack_elem(req["data"][index])
            self.rows[req["row_b"]] = row
        elif op == VOP_READ:
            result["data"] = [a[lane] for lane in lanes]
        elif op == VOP_COPY:
            self.rows[req["row_b"]] = list(a)
        return result


def check_response(expected, rsp):
    """Compare the defined fields of one response, return a list of mismatches."""
    errors = []
    if rsp["op"] != expected["op"] or rsp["tag"] != expected["tag"]:
        errors.append(f"op/tag {rsp['op']}/{rsp['tag']} expected "
                      f"{expected['op']}/{expected['tag']}")
    if "dot_re" in expected:
        got = (signed(rsp["dot_re"], DOT_W), signed(rsp["dot_im"], DOT_W))
        if got != (expected["dot_re"], expected["dot_im"]):
            errors.append(f"dot {got} expected {(expected['dot_re'], expected['dot_im'])}")
    if "power_max" in expected and rsp["power_max"] != expected["power_max"]:
        errors.append(f"power_max {rsp['power_max']} expected {expected['power_max']}")
    if "data" in expected:
        got = [unpack_elem(word) for word in rsp["data"]]
        if got != expected["data"]:
            errors.append(f"read data {got[:2]}... expected {expected['data'][:2]}...")
    return errors
