# ============================================================================
# test_weight_engine.py
# Weight engine bit-exact and group rate
# ============================================================================

import collections
import os
import pathlib
import random
import sys

import numpy as np
import pytest

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE, DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge  # noqa: E402

import engine_bench as bench  # noqa: E402
import vec_bench as vec  # noqa: E402
from common import runner  # noqa: E402
from common.packed import (BUF_RD_REQ, BUF_RD_RSP, BUF_RELEASE, CTRL,  # noqa: E402
                           ENGINE_JOB, ENGINE_STATUS, GRAM_ENTRY, GROUP_REQ, SIDE_WR,
                           VOP_REQ, WS_WR, signed)
from model import numerics as num  # noqa: E402
from solve_bench import GroupCase, UnitBench, compare_writes, expected_writes  # noqa: E402

BUF_READ_LATENCY  = 3
CAL_ONE_WORD      = 0x0000_4000
BUF_ENTRIES       = 4
GROUP_TARGET      = 2400
RESET_CTRL = {"enable": 1, "num_group_active": 68, "rank_threshold": 0x100,
              "collapse_ratio": 0x100, "pivot_floor": 0x100, "dl_power_limit": 0x4000,
              "watchdog_limit": 0x4000}

# Engine unit indices of ivm_pkg
ENG_ORTH = 2
ENG_PROJ = 3


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class EngineBench(UnitBench):
    """Four-entry channel buffer in front of the engine, weight store behind it."""

    def __init__(self, dut, rng, num_ant):
        self.dut = dut
        self.rng = rng
        self.num_ant = num_ant
        self.empty_buffer()
        self.clear_results()
        self.collapsed = 0
        self.cycle = 0
        self.taken = 0
        self.null_cycles = 0
        self.cal_table = [CAL_ONE_WORD] * num_ant
        self.cal_takes = 0
        self.cal_loaded = 0
        self.cal_hold_cycles = 0

    def empty_buffer(self):
        self.request = None
        self.pending_reads = []
        self.entries = [None] * BUF_ENTRIES
        self.free = list(range(BUF_ENTRIES))
        self.handed = []

    def clear_results(self):
        self.ws_writes = []
        self.side_writes = []
        self.side_cycles = []
        self.pivot_hits = 0
        self.solve_sat = 0
        self.basis_sat = 0
        self.errors = []

    async def start(self, ctrl):
        dut = self.dut
        dut.ctrl_i.value = CTRL.pack(**ctrl)
        dut.group_req_i.value = 0
        dut.buf_rd_rsp_i.value = 0
        dut.unit_clk_en_i.value = 0
        self.drive_cal_table()
        await self.start_clock()

    def drive_cal_table(self):
        word = 0
        for antenna, entry in enumerate(self.cal_table):
            word |= (int(entry) & 0xFFFF_FFFF) << (32 * antenna)
        self.dut.cal_table_i.value = word
        self.dut.cal_shift_i.value = num.cal_table_shift(self.cal_table)

    def _drive(self):
        dut = self.dut
        response = 0
        if self.pending_reads and self.pending_reads[0][0] == self.cycle:
            _, data = self.pending_reads.pop(0)
            response = BUF_RD_RSP.pack(valid=1, data=data)
        dut.buf_rd_rsp_i.value = response
        dut.group_req_i.value = self.request[1] if self.request else 0

    def _sample(self):
        dut = self.dut

        # Clock enables follow the activity, as the top level wires them. The
        # gates latch them while the clock is low.
        active = int(dut.unit_active_o.value)
        dut.unit_clk_en_i.value = active
        if active >> ENG_ORTH & 1 or active >> ENG_PROJ & 1:
            self.null_cycles += 1
        read = BUF_RD_REQ.unpack(dut.buf_rd_req_o.value)
        if read["valid"]:
            entry = self.entries[read["buf_index"]]
            if entry is None:
                self.errors.append(f"cycle {self.cycle}: read of empty entry {read}")
                data = 0
            elif (read["row"], read["beat"]) not in entry:
                self.errors.append(f"cycle {self.cycle}: read of absent row {read}")
                data = 0
            else:
                data = entry[(read["row"], read["beat"])]
            self.pending_reads.append((self.cycle + BUF_READ_LATENCY, data))
        release = BUF_RELEASE.unpack(dut.buf_release_o.value)
        if release["valid"]:
            unreleased = [index for index in self.handed if index is not None]
            if not unreleased or unreleased[0] != release["buf_index"]:
                self.errors.append(f"cycle {self.cycle}: release of entry "
                                   f"{release['buf_index']}, expected {unreleased[:1]}")
            else:
                self.handed[self.handed.index(release["buf_index"])] = None
                self.entries[release["buf_index"]] = None
                self.free.append(release["buf_index"])
        ws = int(dut.ws_wr_o.value)
        if ws >> (WS_WR.width - 1):
            word = WS_WR.unpack(ws)
            del word["valid"]
            self.ws_writes.append(word)
        side = int(dut.side_wr_o.value)
        if side >> (SIDE_WR.width - 1):
            entry = SIDE_WR.unpack(side)
            del entry["valid"]
            self.side_writes.append(entry)
            self.side_cycles.append(self.cycle)
        status = ENGINE_STATUS.unpack(dut.status_o.value)
        self.pivot_hits += status["pivot_hits"]
        self.solve_sat += status["solve_sat"]
        self.basis_sat += status["basis_sat"]
        self.cal_loaded += status["cal_loaded"]
        self.cal_hold_cycles += int(dut.cal_hold.value)
        if self.request and int(dut.group_rsp_o.value) & 1:
            self.request = None
            self.taken += 1

    def fill(self, case):
        """Buffer rows of one group: neighbor n in row n, own user u in row 8 + u."""
        rows = {}
        placed = [(index, row) for index, row in case.neighbors.items()]
        placed += [(8 + user, row) for user, row in case.rows.items()]
        for buffer_row, (re, im) in placed:
            for beat in range(self.num_ant // 16):
                lanes = slice(16 * beat, 16 * beat + 16)
                rows[(buffer_row, beat)] = num_pack16(re[lanes], im[lanes])
        return rows

    async def reset(self, cycles=3):
        """Core reset in mid-traffic; the buffer and the store side start empty."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.empty_buffer()
        await ClockCycles(dut.clk, cycles)
        dut.rst_n.value = 1
        self.clear_results()

    async def run(self, cases, limit=40000, gap_chance=0.0):
        for index, case in enumerate(cases):
            if self.rng.random() < gap_chance:
                await ClockCycles(self.dut.clk, self.rng.randint(1, 400))
            for _ in range(limit):
                if self.request is None and (case.muted or self.free):
                    break
                await RisingEdge(self.dut.clk)
            else:
                raise AssertionError(f"no buffer entry for group {index}")
            # The registers refuse a commit until the previous copy is loaded,
            # and hold the table from the take until its copy is loaded
            if case.cal_take:
                for _ in range(limit):
                    if self.cal_loaded == self.cal_takes:
                        break
                    await RisingEdge(self.dut.clk)
                else:
                    raise AssertionError(f"calibration copy before group {index} never loaded")
                self.cal_table = list(case.cal.table)
                self.drive_cal_table()
                self.cal_takes += 1
            if case.muted:
                buf_index = 0
                self.handed.append(None)
            else:
                buf_index = self.free.pop(0)
                self.entries[buf_index] = self.fill(case)
                self.handed.append(buf_index)
            info = {"task_info": task_fields(case), "muted": int(case.muted),
                    "buf_index": buf_index, "group_exp": case.group_exp}
            self.request = (index, GROUP_REQ.pack(valid=1, group_info=info))
        for _ in range(limit * 4):
            if len(self.side_writes) >= len(cases) and self.cal_loaded >= self.cal_takes:
                break
            await RisingEdge(self.dut.clk)
        else:
            raise AssertionError(f"{len(self.side_writes)} of {len(cases)} side entries written")
        await ClockCycles(self.dut.clk, 20)

    def check(self, cases, ctrl):
        want_words, want_sides, want_hits, want_sat, want_basis_sat = [], [], 0, 0, 0
        for case in cases:
            weights = case.expected(ctrl["pivot_floor"], ctrl["dl_power_limit"],
                                    rank_threshold=ctrl["rank_threshold"],
                                    collapse_ratio=ctrl["collapse_ratio"])
            words, side = expected_writes(case, weights)
            want_words += words
            want_sides.append(side)
            want_hits += weights.pivot_hits
            want_sat += weights.solve_sat
            want_basis_sat += weights.basis_sat
        errors = list(self.errors)
        errors += compare_writes(self.ws_writes, want_words, self.side_writes, want_sides,
                                 [case.label for case in cases])
        if self.pivot_hits != want_hits:
            errors.append(f"status pivot_hits summed to {self.pivot_hits}, expected {want_hits}")
        if self.solve_sat != want_sat:
            errors.append(f"status solve_sat summed to {self.solve_sat}, expected {want_sat}")
        if self.basis_sat != want_basis_sat:
            errors.append(f"status basis_sat summed to {self.basis_sat}, "
                          f"expected {want_basis_sat}")
        takes = sum(int(case.cal_take) for case in cases)
        if self.cal_loaded != takes:
            errors.append(f"status cal_loaded pulsed {self.cal_loaded} times for {takes} takes")
        for line in errors[:12]:
            self.dut._log.error(line)
        assert not errors, f"{len(errors)} mismatches against the model, first: {errors[0]}"


def num_pack16(re, im):
    word = 0
    for lane, (part_re, part_im) in enumerate(zip(re, im)):
        word |= ((int(part_re) & 0xFFFF) | (int(part_im) & 0xFFFF) << 16) << (32 * lane)
    return word


def task_fields(case):
    return {"slot": case.slot, "group": case.group, "bank": case.bank,
            "own_mask": case.own_mask, "null_mask": case.null_mask, "dl_reg": case.dl_reg,
            "ul_noise": case.ul_noise, "layer_map": case.layer_map, "cal": case.cal_bind()}


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------

def sizes():
    if os.environ.get("VNUM_PRESET", "full") == "full":
        return 64, 16
    return 16, 4


def make_case(rng, index, own_mask, num_ant, row_exp=None, muted=False, zero_users=(),
              label=""):
    """Group as the ingest hands it over, from a plan of s_chan rows."""
    plan = bench.plan_group(rng, index, own_mask, rng.permutation(16).tolist(), num_ant,
                            row_exp=row_exp, zero_users=zero_users)

    # Own rows only, where the ingest has a single block
    rows, group_exp = num.normalize_group(plan.mantissa, plan.row_exp)
    return GroupCase(slot=7, group=index % 68, bank=index % 2, own_mask=own_mask,
                     dl_reg=plan.dl_reg, ul_noise=plan.ul_noise,
                     group_exp=0 if muted else group_exp,
                     rows={} if muted else dict(zip(plan.users, rows)),
                     layer_map=plan.layer_map, muted=muted, label=label or plan.label)


def random_mask(rng, layers, max_layer):
    return sum(1 << int(u) for u in rng.choice(max_layer, size=layers, replace=False))


async def run_cases(dut, cases, seed, gap_chance=0.0, interrupted=(), reset_after=0,
                    **changes):
    ctrl = dict(RESET_CTRL, **changes)
    engine = EngineBench(dut, random.Random(seed), sizes()[0])
    await engine.start(ctrl)
    try:
        if interrupted:
            traffic = cocotb.start_soon(engine.run(interrupted))
            await ClockCycles(dut.clk, reset_after)
            traffic.cancel()
            assert len(engine.side_writes) < len(interrupted), "traffic ended before the reset"
            await engine.reset()
        await engine.run(cases, gap_chance=gap_chance)
    finally:
        engine.stop()
    engine.check(cases, ctrl)

    # Orth and proj run only for groups with neighbor rows
    if any(case.neighbors and not case.muted for case in cases):
        assert engine.null_cycles > 0, "orth and proj never ran"
    else:
        assert engine.null_cycles == 0, f"orth or proj active in {engine.null_cycles} cycles"
    return engine


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def weight_engine_mixed(dut):
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(51)
    cases = []
    for index, layers in enumerate([1, max_layer, max_layer // 2, 2, max_layer - 1]):
        cases.append(make_case(rng, index, random_mask(rng, layers, max_layer), num_ant,
                               label=f"K={layers}"))
    cases.append(make_case(rng, 5, random_mask(rng, 3, max_layer), num_ant, muted=True,
                           label="muted"))
    cases.append(make_case(rng, 6, (1 << max_layer) - 1, num_ant, zero_users=[0],
                           label="zero own row"))
    cases.append(make_case(rng, 7, (1 << max_layer) - 1, num_ant, row_exp=[-32] * max_layer,
                           label="row_exp -32"))
    cases.append(make_case(rng, 8, (1 << max_layer) - 1, num_ant, row_exp=[31] * max_layer,
                           label="row_exp 31"))
    await run_cases(dut, cases, seed=51)


@cocotb.test()
async def weight_engine_extremes(dut):
    """Extreme group exponents and terms, so the Gram header saturates or rounds to zero."""
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(53)
    full = (1 << max_layer) - 1
    cases = []
    for index, (group_exp, dl_reg, ul_noise) in enumerate(
            [(-128, 0xFFFFFFFF, 0x1234), (127, 0xFFFFFFFF, 0xFFFFFFFF), (-40, 0, 1),
             (-24, 1, 0xFFFFFFFF), (8, 0x1234, 0)]):
        case = make_case(rng, index, full if index % 2 else random_mask(rng, 3, max_layer),
                         num_ant, label=f"group_exp {group_exp}")
        case.group_exp, case.dl_reg, case.ul_noise = group_exp, dl_reg, ul_noise
        cases.append(case)

    # Collapsed layers without regularization put many floor hits in one group
    case = make_case(rng, 5, full, num_ant, zero_users=(0, 1, 2), label="floor hits")
    case.dl_reg, case.ul_noise = 0, 0
    cases.append(case)
    await run_cases(dut, cases, seed=53)


@cocotb.test()
async def weight_engine_gaps(dut):
    """Random layer counts and muted groups, with long gaps in the ingest offers."""
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(54)
    cases = []
    for index in range(10):
        layers = int(rng.integers(1, max_layer + 1))
        cases.append(make_case(rng, index, random_mask(rng, layers, max_layer), num_ant,
                               muted=bool(rng.random() < 0.25), label=f"K={layers}"))
    await run_cases(dut, cases, seed=54, gap_chance=0.5)


@cocotb.test()
async def weight_engine_reset(dut):
    """A core reset in the middle of a group, then groups from the first cycle after it."""
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(55)
    full = (1 << max_layer) - 1
    interrupted = [make_case(rng, index, full, num_ant) for index in range(3)]
    cases = [make_case(rng, index, full, num_ant) for index in range(3, 6)]
    cases.insert(1, make_case(rng, 6, full, num_ant, muted=True, label="muted"))
    await run_cases(dut, cases, seed=55, interrupted=interrupted,
                    reset_after=int(rng.integers(300, 1500)))


@cocotb.test()
async def weight_engine_rate(dut):
    """Back-to-back groups at the preset maximum of layers."""
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(52)
    count = 24
    cases = [make_case(rng, index, (1 << max_layer) - 1, num_ant, row_exp=[0] * max_layer)
             for index in range(count)]
    engine = await run_cases(dut, cases, seed=52)
    cycles = engine.side_cycles
    steady = (cycles[count - 2] - cycles[8]) / (count - 10)
    dut._log.info("weight engine alone, %d antennas, %d layers: %.0f cycles per group between "
                  "side entries (groups 8 to %d, requirement %d at 64 antennas and 16 layers)",
                  num_ant, max_layer, steady, count - 2, GROUP_TARGET)
    if num_ant == 64:
        assert steady <= GROUP_TARGET, f"{steady:.0f} cycles per group"


@cocotb.test()
async def weight_engine_basis_sat(dut):
    """Neighbor rows at the full 16-bit scale of the buffer, beyond the ingest
    normalization, so that a basis removal clips a lane at 64 antennas."""
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(56)
    full = (1 << max_layer) - 1

    # A spike against a weak flat row as q_0, then a flat full-scale row,
    # whose removal overshoots lane 0 by about 2^17.2
    spike = np.full(num_ant, 32768 // int(np.sqrt(num_ant)), dtype=np.int64)
    spike[0] = -32767
    flat = np.full(num_ant, 32767, dtype=np.int64)
    cases = []
    for index, neighbors in enumerate([{2: (spike, spike), 5: (flat, flat)},
                                       {0: (flat, -flat), 7: (spike, -spike)},
                                       {}]):
        case = make_case(rng, index, full if index else random_mask(rng, 3, max_layer),
                         num_ant, label=f"neighbors {sorted(neighbors)}")
        case.neighbors = neighbors
        cases.append(case)
    expected = sum(case.expected(RESET_CTRL["pivot_floor"], RESET_CTRL["dl_power_limit"],
                                 rank_threshold=RESET_CTRL["rank_threshold"],
                                 collapse_ratio=RESET_CTRL["collapse_ratio"]).basis_sat
                   for case in cases)
    engine = await run_cases(dut, cases, seed=56)
    dut._log.info("%d saturated basis and projection operations, model %d", engine.basis_sat,
                  expected)
    if num_ant == 64:
        assert expected > 0, "no case saturates a basis lane in the model"


# ----------------------------------------------------------------------------
# Reciprocity calibration
# ----------------------------------------------------------------------------

def cal_table(rng, num_ant, phase_only=False):
    """CAL_COEF words with |c| <= 1, the corner values of the range among them."""
    corners = [0x0000_4000, 0x0000_C000, 0x4000_0000, 0xC000_0000, 0x2D41_2D41, 0xD2BF_2D41,
               0x0000_0000]
    words = []
    for antenna in range(num_ant):
        if not phase_only and antenna < len(corners):
            words.append(corners[antenna])
            continue
        magnitude = 1.0 if phase_only else rng.uniform(0.3, 1.0)
        angle = rng.uniform(-np.pi, np.pi)
        coef_re = int(round(magnitude * np.cos(angle) * num.CAL_ONE))
        coef_im = int(round(magnitude * np.sin(angle) * num.CAL_ONE))
        while coef_re * coef_re + coef_im * coef_im > num.CAL_MAG_LIMIT:
            coef_re -= int(np.sign(coef_re))
        words.append(num.cal_word(coef_re, coef_im))
    assert all(num.cal_in_range(word) for word in words)
    return tuple(words)


def scaled_table(rng, num_ant, shift):
    """CAL_COEF words of magnitude 2^-shift or less, with one entry exactly on
    that bound, so that the table scale is shift."""
    edge = [num.cal_word(num.CAL_ONE >> shift, 0), num.cal_word(0, -(num.CAL_ONE >> shift))]
    words = []
    for antenna in range(num_ant):
        if antenna < len(edge):
            words.append(edge[antenna])
            continue
        magnitude = rng.uniform(0.25, 1.0) * 2.0 ** -shift
        angle = rng.uniform(-np.pi, np.pi)
        coef_re = int(magnitude * np.cos(angle) * num.CAL_ONE)
        coef_im = int(magnitude * np.sin(angle) * num.CAL_ONE)
        words.append(num.cal_word(coef_re, coef_im))
    assert num.cal_table_shift(words) == shift
    return tuple(words)


def bind(cases, cal, take_first=True):
    for index, case in enumerate(cases):
        case.cal = cal
        case.cal_take = take_first and index == 0
    return cases


@cocotb.test()
async def weight_engine_cal(dut):
    """Commits taken in turn into both calibration rows, one of them disabled and one by
    a muted group, and a group of an older commit still waiting when the next commit
    rewrites its row. Every weight word against the model."""
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(61)
    draw = random.Random(61)
    full = (1 << max_layer) - 1
    commits = [num.Calibration(enable=True, count=254, row=1, table=cal_table(draw, num_ant)),
               num.Calibration(enable=False, count=255, row=0, table=cal_table(draw, num_ant)),
               num.Calibration(enable=True, count=0, row=1, table=cal_table(draw, num_ant)),
               num.Calibration(enable=True, count=1, row=0, table=cal_table(draw, num_ant))]

    def group(index, mask, **options):
        return make_case(rng, index, mask, num_ant, **options)

    cases = bind([group(0, full), group(1, random_mask(rng, 3, max_layer)),
                  group(2, random_mask(rng, 1, max_layer))], commits[0])
    cases += bind([group(3, full), group(4, random_mask(rng, 2, max_layer))], commits[1])

    # A late group of the first commit sits in the waiting list when the third
    # commit is copied into the same row
    cases += bind([group(5, full)], commits[0], take_first=False)
    cases += bind([group(6, full), group(7, random_mask(rng, max_layer - 1, max_layer))],
                  commits[2])
    cases += bind([group(8, random_mask(rng, 3, max_layer), muted=True),
                   group(9, full), group(10, full, zero_users=[1])], commits[3])
    for case in cases:
        case.label = f"{case.label} commit {case.cal.count}"

    ctrl = dict(RESET_CTRL)
    engine = EngineBench(dut, random.Random(61), num_ant)
    await engine.start(ctrl)
    try:
        await engine.run(cases)
    finally:
        engine.stop()
    engine.check(cases, ctrl)
    dut._log.info("%d copies loaded, copy held for %d cycles", engine.cal_loaded,
                  engine.cal_hold_cycles)
    assert engine.cal_hold_cycles > 0, "no copy met a waiting group of an older commit"

    # The enabled commits change the downlink words, so the check above has
    # compared calibrated weights
    calibrated = [case.expected(ctrl["pivot_floor"], ctrl["dl_power_limit"]).dl_words
                  for case in cases]
    for case in cases:
        case.cal = None
    plain = [case.expected(ctrl["pivot_floor"], ctrl["dl_power_limit"]).dl_words
             for case in cases]
    changed = sum(1 for words, plain_words in zip(calibrated, plain) if words != plain_words)
    dut._log.info("%d of %d groups with changed downlink words", changed, len(cases))
    assert changed > 0, "calibration changed no downlink weight in the model"


@cocotb.test()
async def weight_engine_cal_unit(dut):
    """A committed table of 1.0 on every antenna leaves every word as the plain solve."""
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(67)
    unit = num.Calibration(enable=True, count=1, row=1,
                           table=tuple([CAL_ONE_WORD] * num_ant))
    cases = bind([make_case(rng, index, mask, num_ant)
                  for index, mask in enumerate([(1 << max_layer) - 1,
                                                random_mask(rng, 2, max_layer)])], unit)
    ctrl = dict(RESET_CTRL)
    engine = EngineBench(dut, random.Random(67), num_ant)
    await engine.start(ctrl)
    try:
        await engine.run(cases)
    finally:
        engine.stop()
    engine.check(cases, ctrl)
    got = [word for word in engine.ws_writes]
    for case in cases:
        case.cal = None
    want = []
    for case in cases:
        want += expected_writes(case, case.expected(ctrl["pivot_floor"],
                                                    ctrl["dl_power_limit"]))[0]
    assert got == want, "a unit table changed a weight word"


@cocotb.test()
async def weight_engine_cal_scale(dut):
    """Tables of scale 1 (exactly 0.5 on every antenna), 3 and then 0, each
    copied into a row whose last copy had another scale. Every weight word
    against the model."""
    num_ant, max_layer = sizes()
    rng = np.random.default_rng(71)
    draw = random.Random(71)
    half = tuple(num.cal_word(round(0.5 * num.CAL_ONE * np.cos(angle)),
                              round(0.5 * num.CAL_ONE * np.sin(angle)))
                 for angle in (np.pi / 2 * draw.randrange(4) for _ in range(num_ant)))
    commits = [num.Calibration(enable=True, count=10, row=1, table=half),
               num.Calibration(enable=True, count=11, row=0, table=scaled_table(draw, num_ant, 3)),
               num.Calibration(enable=True, count=12, row=1, table=scaled_table(draw, num_ant, 0)),
               num.Calibration(enable=True, count=13, row=0, table=scaled_table(draw, num_ant, 2))]
    assert [num.cal_table_shift(commit.table) for commit in commits] == [1, 3, 0, 2]
    full = (1 << max_layer) - 1
    cases = []
    for index, commit in enumerate(commits):
        cases += bind([make_case(rng, 2 * index, full, num_ant),
                       make_case(rng, 2 * index + 1, random_mask(rng, 3, max_layer), num_ant)],
                      commit)
    for case in cases:
        case.label = f"{case.label} scale {num.cal_table_shift(case.cal.table)}"

    ctrl = dict(RESET_CTRL)
    engine = EngineBench(dut, random.Random(71), num_ant)
    await engine.start(ctrl)
    try:
        await engine.run(cases)
    finally:
        engine.stop()
    engine.check(cases, ctrl)
    assert engine.cal_loaded == len(commits)

    # The scale must change the calibration rows, or the check above says
    # nothing about it
    rows = [num.cal_row_lanes(commit.table, num_ant) for commit in commits]
    plain = [4 * np.array([num.cal_parts(word)[0] for word in commit.table]) for commit in commits]
    assert [bool(np.array_equal(row[0], base)) for row, base in zip(rows, plain)] == \
        [False, False, True, False]


# ----------------------------------------------------------------------------
# Vector engine, load and Gram phases on their own
# ----------------------------------------------------------------------------

@cocotb.test()
async def vec_random_ops(dut):
    """Random op mix over a few rows, so that most requests meet a hazard."""
    num_ant, _ = sizes()
    rng = random.Random(7 + num_ant)
    await vec.start_clock(dut, ["vop_req_i"])
    driver = vec.VecDriver(dut, num_ant)
    rows = [0, 7, num.ROW_OWN0, num.ROW_OWN0 + 1, num.ROW_OWN1 + 15, num.ROW_DL,
            num.NUM_ROW - 1]
    setup = []
    for row in rows:
        setup += vec.write_row(rng, row, num_ant)
    await driver.run(setup)
    count = 1500 if num_ant == 16 else 600
    await driver.run(vec.random_requests(rng, num_ant, count, rows), idle_chance=0.2, rng=rng)
    await driver.run(vec.random_requests(rng, num_ant, count // 2, rows))
    assert not driver.errors, "\n".join(driver.errors[:20])
    dut._log.info("%d requests in %d cycles", len(driver.accept_cycles), driver.cycle)


@cocotb.test()
async def vec_dot_rate(dut):
    """136 independent dot products issue back to back, then a dependent read waits."""
    num_ant, _ = sizes()
    rng = random.Random(11)
    await vec.start_clock(dut, ["vop_req_i"])
    driver = vec.VecDriver(dut, num_ant)
    setup = []
    for user in range(16):
        setup += vec.write_row(rng, num.ROW_OWN0 + user, num_ant)
    await driver.run(setup)

    dots = [dict(op="VOP_DOT", row_a=num.ROW_OWN0 + k, row_b=num.ROW_OWN0 + j,
                 tag=(k << 4) | j) for k in range(16) for j in range(k, 16)]
    driver.accept_cycles.clear()
    driver.response_cycles.clear()
    await driver.run(dots)
    assert not driver.errors, "\n".join(driver.errors[:20])
    issue_span = driver.accept_cycles[-1] - driver.accept_cycles[0] + 1
    dut._log.info("136 dots: issue span %d cycles, latency %d", issue_span,
                  driver.response_cycles[0] - driver.accept_cycles[0])
    assert issue_span == 136

    chain = [dict(op="VOP_SCALE", row_a=num.ROW_OWN0, row_b=num.ROW_DL, coef_re=1 << 15,
                  coef_im=0, shift=15, tag=1),
             dict(op="VOP_DOT", row_a=num.ROW_DL, row_b=num.ROW_DL, tag=2)]
    await driver.run(chain)
    assert not driver.errors, "\n".join(driver.errors[:20])

    # Idle lanes hold their multiplier operands at zero, probed by instance name
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    for lane in range(num_ant):
        unit = dut.g_lane[lane].u_lane
        operands = [int(reg.value) for reg in (unit.x_re_q, unit.x_im_q, unit.y_re_q,
                                               unit.y_im_q)]
        assert operands == [0, 0, 0, 0], f"lane {lane} operands {operands} while idle"


@cocotb.test()
async def vec_cmul_random(dut):
    """Products mixed into the random op stream, row_w often on a row in flight."""
    num_ant, _ = sizes()
    rng = random.Random(17 + num_ant)
    await vec.start_clock(dut, ["vop_req_i"])
    driver = vec.VecDriver(dut, num_ant)
    rows = [0, num.ROW_OWN0, num.ROW_OWN1 + 3, num.ROW_DL, num.ROW_DL + 1, num.ROW_CAL,
            num.ROW_CAL + 1]
    setup = []
    for row in rows:
        setup += vec.write_row(rng, row, num_ant)
    await driver.run(setup)
    weights = dict(vec.BASE_OP_WEIGHTS, VOP_CMUL=6)
    count = 1200 if num_ant == 16 else 500
    requests = vec.random_requests(rng, num_ant, count, rows, weights)
    await driver.run(requests, idle_chance=0.2, rng=rng)
    await driver.run(vec.random_requests(rng, num_ant, count // 2, rows, weights))
    assert not driver.errors, "\n".join(driver.errors[:20])
    products = sum(request["op"] == "VOP_CMUL" for request in requests)
    dut._log.info("%d requests, %d products, in %d cycles", len(driver.accept_cycles), products,
                  driver.cycle)
    assert products > count // 8


def extreme_row(values, num_ant):
    """Quarter writes of a row that cycles through the given (re, im) lanes."""
    lanes = [values[lane % len(values)] for lane in range(num_ant)]
    return [num.pack_lanes([re for re, _ in lanes[16 * quarter:16 * quarter + 16]],
                           [im for _, im in lanes[16 * quarter:16 * quarter + 16]])
            for quarter in range(num_ant // 16)]


@cocotb.test()
async def vec_cmul_extremes(dut):
    """Full-scale lanes against full-scale and unit calibration elements at every shift."""
    num_ant, _ = sizes()
    await vec.start_clock(dut, ["vop_req_i"])
    driver = vec.VecDriver(dut, num_ant)
    low, high = vec.ELEM_MIN, vec.ELEM_MAX
    one = 1 << 16
    rows = {
        num.ROW_OWN0: [(low, low), (high, high), (low, high), (high, low), (0, low), (low, 0),
                       (1, -1), (0, 0)],
        num.ROW_OWN0 + 1: [(high, 0), (0, high), (-1, -1), (12345, -54321)],
        num.ROW_CAL: [(low, low), (low, high), (high, low), (low, 0), (one, 0), (-one, 0),
                      (0, one), (0, -one), (46341, 46341), (-46341, 46341)],
        num.ROW_CAL + 1: [(one, 0)] * 3 + [(0, 0)],
    }
    setup = []
    for row, values in rows.items():
        setup += [dict(op="VOP_WRITE", row_b=row, quarter=quarter, data=data)
                  for quarter, data in enumerate(extreme_row(values, num_ant))]
    await driver.run(setup)

    requests = []
    for shift in [0, 1, 14, 16, 17, 18, 24, 34, 35, 36, 37, 38, 63]:
        for row_a in (num.ROW_OWN0, num.ROW_OWN0 + 1):
            for row_b in (num.ROW_CAL, num.ROW_CAL + 1, row_a):
                requests.append(dict(op="VOP_CMUL", row_a=row_a, row_b=row_b,
                                     row_w=num.ROW_DL + len(requests) % 16, shift=shift,
                                     tag=len(requests) & 0xFF))
                requests.append(dict(op="VOP_READ", row_a=requests[-1]["row_w"],
                                     quarter=len(requests) % (num_ant // 16),
                                     tag=len(requests) & 0xFF))
    await driver.run(requests)
    assert not driver.errors, "\n".join(driver.errors[:20])
    dut._log.info("%d products, %d saturated in the model", len(requests) // 2,
                  driver.model.saturated)
    assert driver.model.saturated > 0


@cocotb.test()
async def vec_cmul_hazard(dut):
    """Reads of row_w wait for the product, a product waits for its operands, and
    independent products issue every cycle."""
    num_ant, _ = sizes()
    rng = random.Random(23)
    await vec.start_clock(dut, ["vop_req_i"])
    driver = vec.VecDriver(dut, num_ant)
    setup = []
    for row in [num.ROW_OWN0 + user for user in range(16)] + [num.ROW_CAL, num.ROW_CAL + 1]:
        setup += vec.write_row(rng, row, num_ant)
    await driver.run(setup)

    # Read after write of row_w, through the three read forms
    for index, follower in enumerate([
            dict(op="VOP_DOT", row_a=num.ROW_DL, row_b=num.ROW_OWN0 + 1),
            dict(op="VOP_DOT", row_a=num.ROW_OWN0 + 1, row_b=num.ROW_DL),
            dict(op="VOP_CMUL", row_a=num.ROW_OWN0 + 2, row_b=num.ROW_DL, row_w=num.ROW_DL + 1,
                 shift=16),
            dict(op="VOP_CMUL", row_a=num.ROW_DL, row_b=num.ROW_CAL, row_w=num.ROW_DL,
                 shift=16),
            dict(op="VOP_READ", row_a=num.ROW_DL, quarter=0)]):
        driver.accept_cycles.clear()
        await driver.run([dict(op="VOP_CMUL", row_a=num.ROW_OWN0 + index, row_b=num.ROW_CAL,
                               row_w=num.ROW_DL, shift=17, tag=1), dict(follower, tag=2)])
        assert not driver.errors, "\n".join(driver.errors[:20])
        gap = driver.accept_cycles[1] - driver.accept_cycles[0]
        dut._log.info("%s after a product into its row: accepted %d cycles later",
                      follower["op"], gap)
        assert gap >= 4, f"{follower['op']} read row_w {gap} cycles after the product"

    # A product waits for a write of either operand row
    for operand in ("row_a", "row_b"):
        driver.accept_cycles.clear()
        product = dict(op="VOP_CMUL", row_a=num.ROW_OWN0 + 3, row_b=num.ROW_CAL + 1,
                       row_w=num.ROW_UL, shift=16, tag=4)
        await driver.run([dict(op="VOP_SCALE", row_a=num.ROW_OWN0 + 4, row_b=product[operand],
                               coef_re=3 << 14, coef_im=-(1 << 13), shift=15, tag=3), product])
        assert not driver.errors, "\n".join(driver.errors[:20])
        assert driver.accept_cycles[1] - driver.accept_cycles[0] >= 4

    # Independent products into distinct rows, back to back
    products = [dict(op="VOP_CMUL", row_a=num.ROW_OWN0 + k, row_b=num.ROW_CAL + (k & 1),
                     row_w=num.ROW_DL + k, shift=16, tag=k) for k in range(16)]
    driver.accept_cycles.clear()
    await driver.run(products + [dict(op="VOP_DOT", row_a=num.ROW_DL + 15,
                                      row_b=num.ROW_DL + 15, tag=99)])
    assert not driver.errors, "\n".join(driver.errors[:20])
    span = driver.accept_cycles[15] - driver.accept_cycles[0] + 1
    dut._log.info("16 products: issue span %d cycles", span)
    assert span == 16


def load_writes(group, copy, num_ant):
    if group["muted"]:
        return []
    rows = [(row, num.ROW_BASIS + row) for row in range(8) if group["null_mask"] >> row & 1]
    rows += [(8 + user, vec.own_row(copy, user)) for user in range(16)
             if group["own_mask"] >> user & 1]
    writes = []
    for buffer_row, target in rows:
        for beat in range(num_ant // 16):
            values = group["rows"][buffer_row][16 * beat:16 * beat + 16]
            writes.append((target, beat, num.pack_lanes([int(v.real) for v in values],
                                                        [int(v.imag) for v in values])))
    return writes


def buffer_beat(group, row, beat):
    word = 0
    for lane in range(16):
        value = group["rows"][row][16 * beat + lane]
        word |= ((int(value.real) & 0xFFFF) | (int(value.imag) & 0xFFFF) << 16) << (32 * lane)
    return word


@cocotb.test()
async def load_backpressure(dut):
    """Rows land in their rows and quarters under a stalling engine, then one release."""
    num_ant, num_layer = sizes()
    rng = random.Random(31 + num_ant)
    await vec.start_clock(dut, ["job_i", "vop_rsp_i", "buf_rd_rsp_i"])
    engine = vec.StallingEngine(rng, 0.6)
    errors = []
    read_pipe = collections.deque([None] * BUF_READ_LATENCY)
    for index, group in enumerate(vec.phase_groups(rng, 10, num_ant, num_layer, 0.2)):
        copy = rng.randrange(2)
        want = collections.deque(load_writes(group, copy, num_ant))
        dut.job_i.value = ENGINE_JOB.pack(**vec.job_fields(group, copy))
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
                dut.buf_rd_rsp_i.value = BUF_RD_RSP.pack(valid=1,
                                                         data=buffer_beat(group, row, beat))
            engine.next_ready()
            dut.vop_rsp_i.value = engine.response_word()
            await ReadOnly()
            read = BUF_RD_REQ.unpack(dut.buf_rd_req_o.value)
            read_pipe.append((read["buf_index"], read["row"], read["beat"])
                             if read["valid"] else None)
            request = VOP_REQ.unpack(dut.vop_req_o.value)
            if request["valid"] and engine.ready:
                got = (request["row_b"], request["quarter"], request["data"])
                if request["op"] != vec.OP_CODE["VOP_WRITE"]:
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
        if releases != (0 if group["muted"] else 1):
            errors.append(f"group {index}: {releases} releases")
        assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def gram_backpressure(dut):
    """Dot order, entries and header under a stalling engine."""
    num_ant, num_layer = sizes()
    rng = random.Random(41 + num_ant)
    await vec.start_clock(dut, ["job_i", "vop_rsp_i", "factor_ready_i", "ctrl_i"])
    engine = vec.StallingEngine(rng, 0.5)
    errors = []
    for index, group in enumerate(vec.phase_groups(rng, 8, num_ant, num_layer)):
        copy = rng.randrange(2)
        users = num.active_users(group["own_mask"])
        model = num.VectorEngine(num_ant)
        for user in users:
            values = group["rows"][8 + user]
            model.load_row(vec.own_row(copy, user), [int(v.real) for v in values],
                           [int(v.imag) for v in values])
        dots = collections.deque((k, j) for k in range(len(users))
                                 for j in range(k, len(users)))
        entries = collections.deque(num.gram_upper(model, [vec.own_row(copy, u)
                                                           for u in users]))
        header = dict(num_layer=len(users), dl_reg=num.scale_term(group["dl_reg"], group["exp"]),
                      ul_noise=num.scale_term(group["ul_noise"], group["exp"]))

        dut.job_i.value = ENGINE_JOB.pack(**vec.job_fields(group, copy))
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
                want = (vec.OP_CODE["VOP_DOT"],
                        vec.own_row(copy, users[k]) if k is not None else None,
                        vec.own_row(copy, users[j]) if j is not None else None)
                got = (request["op"], request["row_a"], request["row_b"])
                if got != want:
                    errors.append(f"group {index}: request {got} expected {want}")
                engine.accept(request, model.execute("VOP_DOT", row_a=request["row_a"],
                                                     row_b=request["row_b"]))
            entry = GRAM_ENTRY.unpack(dut.gram_o.value)
            if entry["valid"]:
                k, j, re, im = entries.popleft() if entries else (None, None, None, None)
                want = dict(row=k, col=j, re=re, im=im, first=int(k == 0 and j == 0),
                            last=int(k == j == len(users) - 1), hdr=header)
                got = dict(row=entry["row"], col=entry["col"], re=signed(entry["re"], 48),
                           im=signed(entry["im"], 48), first=entry["first"],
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
# pytest
# ----------------------------------------------------------------------------

ENGINE_TESTS = ["weight_engine_mixed", "weight_engine_extremes", "weight_engine_gaps",
                "weight_engine_reset", "weight_engine_rate", "weight_engine_basis_sat",
                "weight_engine_cal", "weight_engine_cal_unit", "weight_engine_cal_scale"]
UNIT_RUNS = {
    "ivm_vec_engine": (["ivm_pkg.sv", "ivm_ram_pkg.sv", "ivm_ram_1r1w.sv", "ivm_vec_row_file.sv",
                        "ivm_vec_adder_tree.sv", "ivm_vec_max_tree.sv", "ivm_vec_lane.sv",
                        "ivm_vec_engine.sv"], ["vec_random_ops", "vec_dot_rate",
                                               "vec_cmul_random", "vec_cmul_extremes",
                                               "vec_cmul_hazard"]),
    "ivm_load": (["ivm_pkg.sv", "ivm_num_pkg.sv", "ivm_fifo.sv", "ivm_load.sv"],
                 ["load_backpressure"]),
    "ivm_gram": (["ivm_pkg.sv", "ivm_gram.sv"], ["gram_backpressure"]),
}


@pytest.mark.parametrize("preset", ["full", "layout"])
def test_weight_engine(preset):
    os.environ["VNUM_PRESET"] = preset
    runner.run("ivm_weight_engine", "test_weight_engine", ["ivm_top.f"], preset=preset,
               build_name=f"vnum_weight_engine_{preset}", testcase=ENGINE_TESTS)


def run_unit(unit, preset):
    os.environ["VNUM_PRESET"] = preset
    sources, tests = UNIT_RUNS[unit]
    runner.run(unit, "test_weight_engine", sources, preset=preset,
               build_name=f"vnum_{unit}_{preset}", testcase=tests)
