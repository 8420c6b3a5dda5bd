# ============================================================================
# test_weight_engine.py
# Weight engine bit-exact and group rate
# ============================================================================

import os
import pathlib
import random
import sys

import numpy as np

DV = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
for path in (DV, HERE, DV / "tests" / "chol"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer  # noqa: E402

import engine_bench as bench  # noqa: E402
from common import runner  # noqa: E402
from common.packed import CTRL, Layout  # noqa: E402
from model import numerics as num  # noqa: E402
from solve_bench import GROUP, SIDE_WR, WS_WR, GroupCase, compare_writes, \
    expected_writes  # noqa: E402

CLK_PERIOD_PS     = 2713
BUF_READ_LATENCY  = 3
BUF_ENTRIES       = 4
GROUP_TARGET      = 2400
RESET_CTRL = {"enable": 1, "num_group_active": 68, "rank_threshold": 0x100,
              "collapse_ratio": 0x100, "pivot_floor": 0x100, "dl_power_limit": 0x4000,
              "watchdog_limit": 0x4000}

GROUP_REQ = Layout("ivm_group_req_t", [("valid", 1), ("group_info", GROUP)])
BUF_RD_REQ = Layout("ivm_buf_rd_req_t", [("valid", 1), ("buf_index", 2), ("row", 5),
                                         ("beat", 2)])
BUF_RD_RSP = Layout("ivm_buf_rd_rsp_t", [("valid", 1), ("data", 512)])
BUF_RELEASE = Layout("ivm_buf_release_t", [("valid", 1), ("buf_index", 2)])
# Engine unit indices of ivm_pkg
ENG_ORTH = 2
ENG_PROJ = 3

ENGINE_STATUS = Layout("ivm_engine_status_t", [("busy", 1), ("rank_drops", 4),
                                               ("collapsed_layers", 5), ("pivot_hits", 6)])


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class EngineBench:
    """Four-entry channel buffer in front of the engine, weight store behind it."""

    def __init__(self, dut, rng, num_ant):
        self.dut = dut
        self.rng = rng
        self.num_ant = num_ant
        self.entries = [None] * BUF_ENTRIES
        self.free = list(range(BUF_ENTRIES))
        self.handed = []
        self.pending_reads = []
        self.ws_writes = []
        self.side_writes = []
        self.side_cycles = []
        self.pivot_hits = 0
        self.collapsed = 0
        self.errors = []
        self.cycle = 0
        self.request = None
        self.taken = 0
        self.null_cycles = 0

    async def start(self, ctrl):
        dut = self.dut
        dut.ctrl_i.value = CTRL.pack(**ctrl)
        dut.group_req_i.value = 0
        dut.buf_rd_rsp_i.value = 0
        dut.unit_clk_en_i.value = 0
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        self.tasks = [cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps",
                                              period_high=CLK_PERIOD_PS // 2)
                                        .start(start_high=False))]
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        self.tasks.append(cocotb.start_soon(self._loop()))
        await ClockCycles(dut.clk, 2)

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def _loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self._drive()
            await FallingEdge(self.dut.clk)
            self._sample()
            self.cycle += 1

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
            else:
                data = entry.get((read["row"], read["beat"]), 0)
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
        if self.request and int(dut.group_rsp_o.value) & 1:
            self.request = None
            self.taken += 1

    def fill(self, case):
        """Buffer rows of one group: own user u in row 8 + u, 16 antennas per beat."""
        rows = {}
        for user, (re, im) in case.rows.items():
            for beat in range(self.num_ant // 16):
                lanes = slice(16 * beat, 16 * beat + 16)
                rows[(8 + user, beat)] = num_pack16(re[lanes], im[lanes])
        return rows

    async def run(self, cases, limit=40000):
        for index, case in enumerate(cases):
            for _ in range(limit):
                if self.request is None and (case.muted or self.free):
                    break
                await RisingEdge(self.dut.clk)
            else:
                raise AssertionError(f"no buffer entry for group {index}")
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
            if len(self.side_writes) >= len(cases):
                break
            await RisingEdge(self.dut.clk)
        else:
            raise AssertionError(f"{len(self.side_writes)} of {len(cases)} side entries written")
        await ClockCycles(self.dut.clk, 20)

    def check(self, cases, ctrl):
        want_words, want_sides, want_hits = [], [], 0
        for case in cases:
            weights = case.expected(ctrl["pivot_floor"], ctrl["dl_power_limit"])
            words, side = expected_writes(case, weights)
            want_words += words
            want_sides.append(side)
            want_hits += weights.pivot_hits
        errors = list(self.errors)
        errors += compare_writes(self.ws_writes, want_words, self.side_writes, want_sides,
                                 [case.label for case in cases])
        if self.pivot_hits != want_hits:
            errors.append(f"status pivot_hits summed to {self.pivot_hits}, expected {want_hits}")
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
            "own_mask": case.own_mask, "null_mask": 0, "dl_reg": case.dl_reg,
            "ul_noise": case.ul_noise, "layer_map": case.layer_map}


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
    rows, group_exp = num.normalize_group(plan.mantissa, plan.row_exp)
    return GroupCase(slot=7, group=index % 68, bank=index % 2, own_mask=own_mask,
                     dl_reg=plan.dl_reg, ul_noise=plan.ul_noise,
                     group_exp=0 if muted else group_exp,
                     rows={} if muted else dict(zip(plan.users, rows)),
                     layer_map=plan.layer_map, muted=muted, label=label or plan.label)


def random_mask(rng, layers, max_layer):
    return sum(1 << int(u) for u in rng.choice(max_layer, size=layers, replace=False))


async def run_cases(dut, cases, seed, **changes):
    ctrl = dict(RESET_CTRL, **changes)
    engine = EngineBench(dut, random.Random(seed), sizes()[0])
    await engine.start(ctrl)
    try:
        await engine.run(cases)
    finally:
        engine.stop()
    engine.check(cases, ctrl)

    # No case has neighbor rows, so orth and proj never run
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


# ----------------------------------------------------------------------------
# pytest
# ----------------------------------------------------------------------------

def test_weight_engine_full():
    os.environ["VNUM_PRESET"] = "full"
    runner.run("ivm_weight_engine", "test_weight_engine", ["ivm_top.f"], preset="full",
               build_name="vnum_weight_engine_full")
